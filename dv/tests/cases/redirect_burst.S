// Indirect jumps to two targets picked at random, each target opening with
// another random branch, so that back-end redirects come in bursts and
// alternate between two paths
// #tb: count_min SQ_TARGET 60
// #tb: count_min SQ_DIR 100
// #tb: count_from @burst_loop 9
#include "harness.h"

#define ROUNDS 400

  .text
  .globl test_main
test_main:
  li s0, 0x5a3c
  li t1, 0xb400
  li s1, ROUNDS
  la s2, target_a
  la s3, target_b
  sub s4, s3, s2
  j burst_loop

// Target A or B at random, without a branch that the predictors could
// correlate the target with
  .balign 64
burst_loop:
  andi a0, s0, 1
  srli s0, s0, 1
  neg t2, a0
  and t3, t2, t1
  xor s0, s0, t3
  and t3, t2, s4
  add t0, s2, t3
  jalr t0
  addi s1, s1, -1
  bnez s1, burst_loop
  PASS

  // Each target takes a random branch at once and returns from either side
  .balign 64
target_a:
  andi a2, s0, 2
  bnez a2, 3f
  addi a3, a3, 1
  ret
3:
  addi a4, a4, 1
  ret

  .balign 64
  .rept 8
  nop
  .endr
target_b:
  andi a2, s0, 4
  beqz a2, 4f
  addi a5, a5, 1
  ret
4:
  addi a6, a6, 1
  .rept 40
  addi a7, a7, 1
  .endr
  ret
