// Short blocks of random branches with rename mostly stalled, so that the
// FTQ stays full while commits of mispredicted blocks train TAGE, and a
// fence.i and sfence.vma come every eighth round
// #tb: backpressure 70
// #tb: count_from @train_loop 9
// #tb: count_min SQ_DIR 200
// #tb: count_min SQ_REPLAY 72
#include "harness.h"

#define ROUNDS 300

.macro random_branch bit, tag
  andi a0, s0, \bit
  beqz a0, \tag
  addi a1, a1, 1
\tag:
  addi a2, a2, 1
.endm

  .text
  .globl test_main
test_main:
  li s0, 0x7c91
  li t1, 0xb400
  li s1, ROUNDS
  j train_loop

  .balign 64
train_loop:
  random_branch 1, skip_1
  random_branch 2, skip_2
  random_branch 4, skip_3
  random_branch 8, skip_4
  random_branch 16, skip_5
  random_branch 32, skip_6

  // Step the LFSR six times without a branch
  .rept 6
  andi a0, s0, 1
  srli s0, s0, 1
  neg t2, a0
  and t2, t2, t1
  xor s0, s0, t2
  .endr

  // Flushes in every eighth round, in both orders
  andi t0, s1, 15
  bnez t0, 7f
  fence.i
  sfence.vma
7:
  li t3, 8
  bne t0, t3, 8f
  sfence.vma zero, zero
  fence.i
8:
  addi s1, s1, -1
  bnez s1, train_loop
  PASS
