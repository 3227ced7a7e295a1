// A counted inner loop of fixed trip count inside an outer loop, and a
// branch that repeats a period-3 pattern, for the loop predictor and the
// tagged tables
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s2, 0
  li s3, 0

  // Inner trip count 11, repeated 80 times
  li s0, 80
outer:
  li s1, 11
inner:
  addi s2, s2, 1
  xor t1, t1, s2
  addi s1, s1, -1
  bnez s1, inner

  // Taken on every third outer iteration
  li t0, 3
  remu t2, s0, t0
  bnez t2, 1f
  addi s3, s3, 1
1:
  addi s0, s0, -1
  bnez s0, outer

  li t0, 880
  bne s2, t0, 9f
  li t0, 26
  bne s3, t0, 9f
  PASS
9:
  FAIL(1)
