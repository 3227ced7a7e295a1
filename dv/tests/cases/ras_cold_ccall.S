// Cold fused calls through auipc ra and c.jalr ra, each followed by a
// return that is trained by then
// #tb: count_from @cold_sites
// #tb: redirect_range @callees @callees_end
// #tb: range_max RET 0
#include "harness.h"

  .macro c16 insn:vararg
  .option push
  .option rvc
  \insn
  .option pop
  .endm

  .text
  .option norvc
  .globl test_main
test_main:
  li s2, 0

  // Each callee called from one warm site, so its return is known
  li s1, 4
1:
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  call callee_\n
  .endr
  addi s1, s1, -1
  bnez s1, 1b
  j cold_sites

  // A c.jalr has no offset, so every cold site in its own window calls the
  // callee exactly one page ahead
  .balign 4096
cold_sites:
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  .balign 32
  auipc ra, 1
  c16 c.jalr ra
  addi s2, s2, 3
  c16 c.nop
  .endr

  li t0, 4 * 24 + 24 * 4
  bne s2, t0, 2f
  PASS
2:
  FAIL(1)

  .org cold_sites + 4096
callees:
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  .org callees + 32 * \n
callee_\n:
  addi s2, s2, 1
  ret
  .endr
callees_end:
