// Fused auipc and jalr calls that the predictors never saw, each met cold
// and followed by the callee's return, which is trained by then
// #tb: count_from @cold_sites
// #tb: redirect_range @callee @callee_end
// #tb: range_max RET 0
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s2, 0

  // One call site, many times, so the return is known as a return
  li s1, 40
1:
  call callee
  addi s1, s1, -1
  bnez s1, 1b
  j cold_sites

  // Each site is a fresh fused pair at the start of its own window
  .balign 64
cold_sites:
  .rept 24
  .balign 32
  call callee
  addi s2, s2, 3
  .endr

  li t0, 136
  bne s2, t0, 2f
  PASS
2:
  FAIL(1)

  .balign 64
callee:
  addi s2, s2, 1
  ret
callee_end:
