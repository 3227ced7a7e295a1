// The tail-only stale end under Sv39 after a satp switch. Under ASID 1 the
// loop at 0x10001220 trains the block [0x10001260, 0x10001262) taken at its
// c.j. Under ASID 2 the same VAs hold a 32-bit sd at 0x1000125e, so that
// block holds only the store's upper half and 0x10001262 must follow it.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 6
#include "harness.h"
#include "site_alias.h"
#include "stale_tail.h"

#define ALIAS_VA 0x10001000
#define TAIL_OFFSET 0x220
#define ROUNDS 6
#define TRAIN 16
#define VISITS 2

  .text
  .globl test_main
test_main:
  map_two_spaces
  map_alias ALIAS_VA, loop_page, store_page
  csrw satp, s10
  sfence.vma
  la a0, s_entry
  j enter_smode

s_entry:
  li a7, 0
  li a1, -8
  li s3, ALIAS_VA + TAIL_OFFSET
  la s9, scratch
  li s1, ROUNDS
round:
  csrw satp, s10
  RESUME_AT(trained)
  li a0, WALK_START(TRAIN)
  jr s3

trained:
  csrw satp, s11
switched:
  li s2, VISITS
1:
  jalr s3
  addi s2, s2, -1
  bnez s2, 1b
  addi s1, s1, -1
  bnez s1, round

  // One load fault a round, and the last store of the ASID 2 code
  la t0, trap_count
  ld t0, 0(t0)
  li t1, ROUNDS
  bne t0, t1, 2f
  ld t0, 0(s9)
  bne t0, a4, 2f
  PASS
2:
  FAIL(1)

  .option push
  .option norvc
  .balign 4096
loop_page:
  .skip TAIL_OFFSET
  tail_loop loop_head, loop_second

  // Fifteen adds, c.add, the sd across the window end, eight adds
  .balign 4096
store_page:
  .skip TAIL_OFFSET
  .rept 15
  add a2, a2, a3
  .endr
  rvc c.add a4, a5
  sd a4, 0(s9)
  .rept 8
  add a6, a6, a2
  .endr
  ret
  .option pop

  .data
  .balign 8
scratch:
  .dword 0
