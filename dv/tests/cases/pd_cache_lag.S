// A stale taken end corrected by the decoder while the cache path still
// streams a long resident run ahead of it, with the next block resident
// #tb: probe_on_store 1
// #tb: backpressure 90
// #tb: count_from @first_stale
// #tb: count_min SQ_PREDECODE 8
#include "harness.h"

#define ROUNDS 8
#define TRAIN 6

// 32-bit ALU instructions on s2 to s5, four at a time
  .macro alu_quad count
  .rept \count
  add s2, s2, s3
  xor s3, s3, s4
  or s4, s4, s5
  sub s5, s5, s2
  .endr
  .endm

  .text
  .globl test_main
test_main:
  li s1, ROUNDS
  li s2, 1
  li s3, 2
  li s4, 3
  li s5, 4
  li s6, 0
  li s7, 0
  li t3, 1

  // The branch word at the stale end, and the add written over it
  la t0, stale_end
  lwu a0, 0(t0)
  lwu a1, add_word
  j round

  .balign 64
round:
  // Put the branch back. The store's probe flushes the lines of the
  // corrected block, and the ecall starts fetch again behind it.
  la t0, stale_end
  sw a0, 0(t0)
  ecall

  // Teach the predictor the taken end, and build the next block's line by
  // calling it directly
  li s0, TRAIN
1:
  call run_head
  call next_block
  addi s0, s0, -1
  bnez s0, 1b

  la t0, stale_end
  sw a1, 0(t0)
  ecall

first_stale:
  call run_head

  addi s1, s1, -1
  bnez s1, round

  // The taken end was followed TRAIN times a round, the next block entered
  // TRAIN + 1 times
  li t0, ROUNDS * TRAIN
  bne s7, t0, 2f
  li t0, ROUNDS * (TRAIN + 1)
  bne s6, t0, 2f
  PASS
2:
  FAIL(1)

  // The run fills 20 lines in sets 2 to 21 and ends in a jump to the
  // corrected block, which is a stream start. The store's probe flushes
  // sets 23 to 25 and the next block's line sits in sets 26 and 27. The
  // trap handler's own stores flush sets 31, 0 and 1, so we keep out of them.
  .option push
  .option norvc
  .balign 1024
run_area:
  .skip 64
run_head:
  alu_quad 40
  j stale_block

  .org run_area + 800
stale_block:
  alu_quad 1
  add s2, s2, s3
  xor s3, s3, s4
  or s4, s4, s5
stale_end:
  bnez t3, far_block
next_block:
  addi s6, s6, 1
  alu_quad 3
  ret
far_block:
  addi s7, s7, 1
  ret

  .balign 8
add_word:
  add t4, t4, t3
  .option pop
