// Straddling block woken on a faulting instruction, in M-mode and Sv39
#include "page_move.h"

#define BLOCK_BYTES 52
#define TRAINING 3
#ifndef PASSES
#define PASSES 4
#endif

// Nine 32-bit and seven 16-bit adds, then the first half of addi s2, s2, 1
  .macro block_body
  .option push
  .option norvc
  .rept 9
  addi s3, s3, 1
  .endr
  .option pop
  .rept 7
  c.addi s3, 1
  .endr
  .half 0x0913
  .endm

  .text
  .globl test_main
test_main:
  li s2, 0
  li s3, 0
#ifdef EVICT_LINES
  li s5, 0
#endif

  // Copy the block to the last 52 bytes of memory
  li s0, MEM_END - BLOCK_BYTES
  la t0, block_image
  li t1, BLOCK_BYTES
  mv t2, s0
1:
  lhu t3, 0(t0)
  sh t3, 0(t2)
  addi t0, t0, 2
  addi t2, t2, 2
  addi t1, t1, -2
  bnez t1, 1b
  fence.i

  // The first pass fills the cache with the lines in front of the
  // faulting instruction, the later ones wake the decoder there
  li s1, PASSES
2:
  RESUME_AT(3f)
  jr s0
3:
#ifdef EVICT_LINES
  call evict
#endif
  addi s1, s1, -1
  bnez s1, 2b

  la t0, trap_count
  ld t0, 0(t0)
  li t1, PASSES
  bne t0, t1, fail
  li t1, PASSES * 16
  bne s3, t1, fail
  bnez s2, fail

  map_movable_page straddle_page_b

  csrw satp, s10
  sfence.vma
  li t0, VA_OFFSET
  la s9, straddle_block
  add s9, s9, t0
  la s11, cached_function
  add s11, s11, t0
  la a0, s_entry
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

s_entry:
  li s2, 0
  li s3, 0
  li s4, 0

  // Train the jump behind the straddling instruction
  li s1, TRAINING
1:
  la s6, 2f
  jr s9
2:
  addi s1, s1, -1
  bnez s1, 1b

  // Move the second page past the end of memory
  sd s8, 0(s7)
  sfence.vma

  // Cache the function again, then run the block: once from the decoder,
  // then woken on the straddling instruction
  la s6, 3f
  jr s11
3:
  li s1, PASSES
4:
  RESUME_AT(5f)
  jr s9
5:
#ifdef EVICT_LINES
  call evict
#endif
  addi s1, s1, -1
  bnez s1, 4b

  la t0, trap_count
  ld t0, 0(t0)
  li t1, 2 * PASSES
  bne t0, t1, fail
  li t1, (TRAINING + PASSES) * 16
  bne s3, t1, fail
  li t1, TRAINING
  bne s2, t1, fail
  li t1, (TRAINING + 1) * 8
  bne s4, t1, fail
#ifdef EVICT_LINES
  li t1, 2 * PASSES * EVICT_LINES
  bne s5, t1, fail
#endif
  PASS
fail:
  FAIL(1)

#ifdef EVICT_LINES
// One instruction at offset 0xfc0 of each of twelve pages, all in the
// instruction cache set of the blocks' first line
evict:
  .option push
  .option norvc
  j 1f
  .rept EVICT_LINES
  .balign 4096
  .skip 0xfc0
1:
  addi s5, s5, 1
  j 1f
  .endr
  .balign 64
1:
  ret
  .option pop
#endif

  leaf_pte_pa_routine

// The same block as the M-mode one, at the end of a page. The next page
// holds the second half of addi s2, s2, 1 and a jump to the function.
  .balign 4096
straddle_page_a:
  .skip 4096 - BLOCK_BYTES
straddle_block:
  block_body
straddle_page_b:
  .half 0x0019
  .option push
  .option norvc
  j cached_function
  .option pop
  .balign 4096

cached_function:
  .option push
  .option norvc
  .rept 8
  addi s4, s4, 1
  .endr
  jr s6
  .option pop

  // Two lines of eight micro-ops end at the last halfword, which holds the
  // first half of addi s2, s2, 1
  .data
  .balign 4
block_image:
  block_body
