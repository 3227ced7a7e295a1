// Illegal encodings, 16-bit and 32-bit; the trap handler skips each one
#include "harness.h"

  .text
  .globl test_main
test_main:
  la s0, trap_count
  ld s1, 0(s0)

  // Reserved 16-bit forms
  .hword 0x0000
  c.addi s2, 1
  .hword 0x0004
  .hword 0x8000
  .hword 0x2005
  .hword 0x6101
  .hword 0x6501
  .hword 0x9c41
  .hword 0x9c61
  .hword 0x4012
  .hword 0x6002
  .hword 0x8002
  c.addi s2, 1

  // 32-bit encodings outside RV64GC
  .word 0x08b50533
  .word 0x0000005b
  .word 0x02b55553
  .word 0x04b57553
  .word 0x00004073
  .word 0x00200073
  .word 0x0205151b
  .word 0x0000200f
  .word 0x10b5352f
  c.addi s2, 1

  // An illegal word across a window boundary
  .balign 32
  .rept 15
  c.nop
  .endr
  .word 0x0000007b
  c.addi s2, 1

  ld t0, 0(s0)
  sub t0, t0, s1
  li t1, 21
  bne t0, t1, 1f
  li t1, 4
  bne s2, t1, 1f
  PASS
1:
  FAIL(1)
