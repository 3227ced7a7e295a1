// An inner loop of 300 iterations, too long for any global history, whose
// exit only the loop predictor can foresee
// #tb: count_from @outer 9
// #tb: redirect_range @outer @loop_end
// #tb: range_max DIR 1
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s1, 20
  j outer

  .balign 64
outer:
  li s2, 300
inner:
  addi a1, a1, 1
  xor a2, a2, a1
  addi s2, s2, -1
  bnez s2, inner
  addi s1, s1, -1
  bnez s1, outer
loop_end:
  PASS
