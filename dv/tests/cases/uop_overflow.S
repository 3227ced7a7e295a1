// Instructions whose micro-ops do not fit in the rest of a micro-op cache line
#include "harness.h"

  .text
  .globl test_main
test_main:
  la s0, scratch
  li s1, 20
  li s2, 0
  j loop

  .balign 64
  .option push
  .option norvc
loop:
  // Seven single micro-ops, then a two-part store
  addi t0, t0, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  addi t5, t5, 1
  addi t6, t6, 1
  sd t0, 0(s0)

  // Six singles and a compressed store fill a line exactly
  .option pop
  .balign 32
  c.addi a1, 1
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
  addi a6, a6, 1
  c.sd a1, 8(s0)
  .option push
  .option norvc

  // Seven singles, then a call that cracks into two
  .balign 32
  addi t0, t0, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  addi t5, t5, 1
  addi t6, t6, 1
  jal ra, leaf

  // Seven singles, then an AMO
  .balign 32
  addi t0, t0, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  addi t5, t5, 1
  addi t6, t6, 1
  amoadd.d a7, t0, (s0)
  .option pop

  // Fifteen compressed singles in one window
  .balign 32
  .rept 15
  c.addi s2, 1
  .endr

  addi s1, s1, -1
  bnez s1, loop

  li t0, 300
  bne s2, t0, 1f
  PASS
1:
  FAIL(1)

leaf:
  ret

  .data
  .balign 8
scratch:
  .dword 0, 0
