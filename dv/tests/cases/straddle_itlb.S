// A 32-bit instruction across a page boundary, with the second page missing
// from the ITLB, in M-mode and in S-mode
#include "harness.h"

#define VA_OFFSET 0x1f80000000
#define LONE_VA 0x3000000000

  .text
  .globl test_main
test_main:
  li s2, 0

  // Untranslated first
  call straddle_entry
  call straddle_entry

  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 3
  call map_image
  mv s10, a0
  la a0, root_table
  li a1, LONE_VA
  la a2, straddle_page
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  la a0, root_table
  li a1, LONE_VA + 0x1000
  la a2, straddle_page
  li t0, 0x1000
  add a2, a2, t0
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page

  csrw satp, s10
  sfence.vma
  la a0, s_entry
  li t0, VA_OFFSET
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

s_entry:
  li s3, LONE_VA + 0xff8

  // Both pages cold, then both warm
  jalr s3
  jalr s3

  // Drop only the second page, so the second half misses
  li t0, LONE_VA + 0x1000
  sfence.vma t0, zero
  jalr s3
  li t0, LONE_VA + 0x1000
  sfence.vma t0, zero
  jalr s3

  li t0, 6
  bne s2, t0, 1f
  PASS
1:
  FAIL(1)

  .balign 4096
straddle_page:
  .skip 4088
straddle_entry:
  c.nop
  c.nop
  c.nop
  .option push
  .option norvc
  addi s2, s2, 1
  .option pop
  c.nop
  ret
