// Data-dependent conditional branches of every kind, 16-bit and 32-bit
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s0, 0xace1
  li s1, 120
  li s2, 0
  li s3, 0
loop:
  // 16-bit Galois LFSR
  andi a0, s0, 1
  srli s0, s0, 1
  c.beqz a0, 1f
  li t1, 0xb400
  xor s0, s0, t1
1:
  andi a0, s0, 7
  andi a1, s0, 0x38
  srli a1, a1, 3
  beq a0, a1, 2f
  addi s2, s2, 1
2:
  blt a0, a1, 3f
  addi s2, s2, 2
3:
  bgeu a1, a0, 4f
  addi s2, s2, 3
4:
  andi a2, s0, 0x40
  c.bnez a2, 5f
  addi s3, s3, 1
5:
  andi a3, s0, 0x80
  bnez a3, 6f
  c.addi s3, 2
6:
  slli a4, s0, 48
  bge a4, zero, 7f
  c.addi s3, 3
7:
  andi a5, s0, 0x300
  bltu a5, a0, 8f
  xor s2, s2, s3
8:
  c.addi s1, -1
  bnez s1, loop

  // A taken 32-bit branch whose last half lies past its block's second window
  li s4, 3
  j cross_head
  .balign 32
cross_head:
  .option push
  .option norvc
  addi s4, s4, -1
  .option pop
  .rept 29
  c.addi s3, 1
  .endr
  .option push
  .option norvc
  bnez s4, cross_head
  .option pop
  PASS
