// A 32-bit branch on the last halfword of its block's second window, at the
// end of a page, trained taken under Sv39. Its lower half is then rewritten
// into c.jr ra and the next page, which holds the upper half, is moved past
// the end of memory. The block still ends at the stale taken end on the next
// page, so its extra window is read and faults, and no instruction of the
// block may start there.
// #tb: rresp_error 100000000
// #tb: axi_delay 2 4
// #tb: walk_delay 1 2
// #tb: count_from @patched_va
// #tb: count_min SQ_PREDECODE 1
#include "harness.h"
#include "page_move.h"

#define TRAIN 8
#define PASSES 4

// c.jr ra
#define C_RET 0x8082

  .text
  .globl test_main
test_main:
  map_movable_page site_page_b

  csrw satp, s10
  sfence.vma
  li t0, VA_OFFSET
  la a0, s_entry
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

s_entry:
  li s2, 0
  li t3, 1
  li a6, 0
  la s9, site

  // Train the branch taken
  li s1, TRAIN
1:
  jalr s9
  addi s1, s1, -1
  bnez s1, 1b

  // Rewrite the branch and move the next page past the end of memory
  li t0, C_RET
  sh t0, 62(s9)
  sd s8, 0(s7)
  fence.i
  sfence.vma
patched:
  .equ patched_va, patched + VA_OFFSET
  li s1, PASSES
2:
  jalr s9
  addi s1, s1, -1
  bnez s1, 2b

  li t0, TRAIN
  bne s2, t0, fail
  li t0, (TRAIN + PASSES) * 31
  bne a6, t0, fail
  PASS
fail:
  FAIL(1)

  leaf_pte_pa_routine

  // The branch target at the start of the page, 31 RVC adds up to the
  // last halfword of the second window at its end, and the branch, whose
  // upper half starts the next page. Nothing else may lie on that page,
  // because it is moved.
  .balign 4096
  .option push
  .option norvc
site_far:
  addi s2, s2, 1
  ret
  .option pop
  .balign 64
  .skip 4096 - 64 - 64
site:
  .rept 31
  c.addi a6, 1
  .endr
  .option push
  .option norvc
  bne t3, zero, site_far
  .option pop
  .balign 4096
  .equ site_page_b, site + 64
