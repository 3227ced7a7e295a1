// Nested, tight and early-exit loops with varied trip counts
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s2, 0

  // Nested loop, inner trip count grows with the outer index
  li s0, 1
outer:
  mv s1, s0
inner:
  c.addi s2, 1
  c.addi s1, -1
  c.bnez s1, inner
  addi s0, s0, 1
  li t0, 13
  bne s0, t0, outer

  // Tight two-instruction loop
  li a0, 60
1:
  c.addi a0, -1
  c.bnez a0, 1b

  // Loop body of exactly two windows
  li a1, 12
  j 2f
  .balign 32
2:
  .option push
  .option norvc
  add t1, t1, a1
  xor t2, t2, t1
  or t3, t3, t2
  and t4, t4, t3
  sub t5, t5, t4
  add t6, t6, t5
  sltu a2, t6, t1
  add a3, a3, a2
  xor a4, a4, a3
  or a5, a5, a4
  add t1, t1, a5
  xor t2, t2, t1
  add t3, t3, t2
  add t4, t4, t3
  addi a1, a1, -1
  bnez a1, 2b
  .option pop

  // Early exit from a counted loop
  li a0, 100
  li a1, 0
3:
  addi a1, a1, 1
  li t0, 37
  beq a1, t0, 4f
  addi a0, a0, -1
  bnez a0, 3b
4:
  add s2, s2, a1

  // Backward and forward branches in one loop
  li a0, 40
5:
  andi t0, a0, 1
  beqz t0, 6f
  addi s2, s2, 1
  j 7f
6:
  addi s2, s2, 2
7:
  addi a0, a0, -1
  bgtz a0, 5b

  li t0, 175
  bne s2, t0, 8f
  PASS
8:
  FAIL(1)
