// Three 32-bit branches, each on the last halfword of its block's second
// window, trained taken and then rewritten, so that the stale taken end lies
// in the extra window: at A behind two RVC adds, at B inside a fence.i whose
// REPLAY names it, at C on an RVC jump. First on the decoder path right
// after the rewrite, then from the micro-op cache lines that the decoder
// built.
// #tb: probe_on_store 1
// #tb: count_from @patched
// #tb: count_min SQ_PREDECODE 18
#include "harness.h"
#include "stale_extra.h"

#define ROUNDS 6
#define TRAIN 8
#define PATCHED 6

// 31 RVC adds up to the last halfword of the second window
  .macro site_head
  .rept 31
  c.addi a6, 1
  .endr
  .endm

  .text
  .globl test_main
test_main:
  li s1, ROUNDS
  li s2, 0
  li s5, 0
  li t3, 1
  li a4, 0
  li a5, 3
  la s4, site_a_end
  la s6, site_b_end
  la s9, site_c_end
  lhu a0, 0(s4)
  lhu a1, 2(s4)
  lhu t4, 0(s6)
  lhu t5, 2(s6)
  lhu a3, 4(s6)
  lhu s10, 0(s9)
  lhu s11, 2(s9)
  li a2, C_ADD
  // fence.i, low and high halves
  li s7, 0x100f
  li s8, 0x0000
  j round

  .balign 64
round:
  // Put the branches back and train them taken
  sh a0, 0(s4)
  sh a1, 2(s4)
  sh t4, 0(s6)
  sh t5, 2(s6)
  sh a3, 4(s6)
  sh s10, 0(s9)
  sh s11, 2(s9)
  fence.i
  li s3, TRAIN
1:
  call site_a
  call site_b
  call site_c
  addi s3, s3, -1
  bnez s3, 1b

  sh a2, 0(s4)
  sh a2, 2(s4)
  sh a2, 0(s6)
  sh s7, 2(s6)
  sh s8, 4(s6)
  sh a2, 0(s9)
  li t0, C_J4
  sh t0, 2(s9)
  fence.i
patched:
  li s3, PATCHED
2:
  call site_a
  call site_b
  call site_c
  addi s3, s3, -1
  bnez s3, 2b
  addi s1, s1, -1
  bnez s1, round

  // Every trained pass took the three branches, and every patched one ran
  // the four adds
  li t0, ROUNDS * TRAIN * 3
  bne s2, t0, 3f
  li t0, ROUNDS * PATCHED * 3
  bne s5, t0, 3f
  li t0, ROUNDS * PATCHED * 12
  bne a4, t0, 3f
  PASS
3:
  FAIL(1)

  .balign 64
site_a:
  site_head
site_a_end:
  .option push
  .option norvc
  bne t3, zero, site_far
  addi s5, s5, 1
  ret
  .option pop

  .balign 64
site_b:
  site_head
site_b_end:
  branch_over_nops

  .balign 64
site_c:
  site_head
site_c_end:
  branch_over_nops
  .option push
  .option norvc
site_far:
  addi s2, s2, 1
  ret
  .option pop
