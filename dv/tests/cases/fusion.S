// Every fusion pair, inside one window and split across a window boundary
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s1, 8
  li s2, 0
  j loop

  .balign 64
  .option push
  .option norvc
loop:
  // In-window pairs
  lui a0, 0x12
  addi a0, a0, 0x34
  lui a1, 0x7ffff
  addiw a1, a1, -1
  auipc a2, 0
  addi a2, a2, 16
  slli a3, a0, 32
  srli a3, a3, 32
  call leaf
  call via_tail
  .option pop

  // Compressed pairs
  .balign 32
  c.lui a4, 3
  c.addi a4, 5
  c.lui a5, 2
  c.addiw a5, -3
  c.slli a3, 32
  c.srli a3, 32
  .option push
  .option norvc

  // A at the end of a window, B at the start of the next
  .balign 32
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  lui t0, 0x11
  addi t0, t0, 1

  // B crossing into the next window
  .balign 32
  nop
  nop
  nop
  nop
  nop
  nop
  .option pop
  c.nop
  .option push
  .option norvc
  auipc t1, 0
  addi t1, t1, 8

  // A compressed A as the last halfword of a window
  .option pop
  .balign 32
  .rept 15
  c.nop
  .endr
  c.lui a4, 4
  c.addi a4, 1
  .option push
  .option norvc

  // Near misses: register mismatch, wrong shift, rd = x0, a gap
  lui t2, 0x22
  addi t3, t2, 1
  slli t4, t3, 31
  srli t4, t4, 32
  lui zero, 1
  addi zero, zero, 1
  lui t5, 0x33
  nop
  addi t5, t5, 2
  .option pop

  add s2, s2, a0
  addi s1, s1, -1
  bnez s1, loop
  PASS

  .balign 32
leaf:
  ret

via_tail:
  .option push
  .option norvc
  tail leaf
  .option pop
