// Straight-line code with a dense mix of 16-bit and 32-bit instructions
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s0, 0
  la s1, scratch
  li a0, 12
  c.addi a0, 3
  c.li a1, -7
  add a2, a0, a1
  c.mv a3, a2
  c.slli a3, 5
  c.srli a3, 2
  lui a4, 0x12345
  addiw a4, a4, 0x678
  c.andi a4, 15
  c.sw a4, 0(s1)
  c.sd a3, 8(s1)
  c.lw a5, 0(s1)
  c.ld a5, 8(s1)
  sub a5, a5, a4
  c.xor a5, a4
  c.or a5, a3
  c.and a5, a2
  c.addw a5, a4
  c.subw a5, a3
  c.addiw a5, 1
  mul a6, a5, a4
  c.nop
  c.addi16sp sp, -32
  c.addi4spn a0, sp, 16
  c.sdsp a6, 8(sp)
  c.ldsp a7, 8(sp)
  c.swsp a6, 4(sp)
  c.lwsp a7, 4(sp)
  c.addi16sp sp, 32
  c.srai a5, 3
  c.lui a0, 0x1f
  c.add a0, a1
  fcvt.d.l fa0, a0
  c.fsd fa0, 16(s1)
  c.fld fa1, 16(s1)
  c.fsdsp fa1, 24(sp)
  c.fldsp fa2, 24(sp)
  fadd.d fa3, fa1, fa2
  fsd fa3, 24(s1)
  .rept 8
  c.addi s0, 1
  addi s0, s0, 2
  c.mv t0, s0
  xor t1, t0, s0
  .endr
  li t0, 24
  bne s0, t0, 1f
  PASS
1:
  FAIL(1)

  .data
  .balign 8
scratch:
  .dword 0, 0, 0, 0
