// A stale taken end from another address space inside the addi of an auipc
// and addi pair. Each visit starts with an sret to 0x1e of the aliased page,
// so the block there comes as the bypass read of the redirect's target.
// #tb: count_from @round
// #tb: count_min SQ_PREDECODE 8
#include "harness.h"
#include "site_alias.h"

#define ALIAS_VA 0x10000000
#define ENTRY (ALIAS_VA + 0x1e)
#define ROUNDS 8
#define TRAIN 4

  .text
  .globl test_main
test_main:
  li s7, 0
  li s8, 0
  li s9, 0
  li a5, 1

  // Identity image under ASIDs 1 and 2, ALIAS_VA on page B under ASID 1
  // and on page A under ASID 2
  la a0, root_table
  li a1, 0
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 1
  call map_image
  mv s10, a0
  la a0, root_table2
  li a1, 0
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 2
  call map_image
  mv s11, a0
  la a0, root_table2
  li a1, ALIAS_VA
  la a2, page_a
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  la a0, root_table
  li a1, ALIAS_VA
  la a2, page_b
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  li a5, 1

  csrw satp, s10
  sfence.vma
  la a0, s_entry
  j enter_smode

s_entry:
  li s3, ENTRY
  // sstatus.SPP, so that sret stays in S-mode
  li s4, 0x100
  li s5, ALIAS_VA
  li s1, ROUNDS
round:
  // Page A under ASID 2 takes its c.bnez at 0x28, so the block from 0x1e
  // ends there
  csrw satp, s11
  li s2, TRAIN
1:
  jal visit
  addi s2, s2, -1
  bnez s2, 1b

  // Page B under ASID 1 has the pair there. A visit to the ret at the
  // start of its line first moves the cache's way guess for the line to
  // page B, so that the pair's block is read in one cycle as in page A.
  csrw satp, s10
  mv t0, s3
  mv s3, s5
  jal visit
  mv s3, t0
  jal visit

  addi s1, s1, -1
  bnez s1, round

  li t0, ROUNDS * TRAIN
  bne s7, t0, 2f
  li t0, ROUNDS
  bne s8, t0, 2f
  bnez s9, 2f
  PASS
2:
  FAIL(1)

// sret to the aliased page in S-mode, which returns to ra
visit:
  csrw sepc, s3
  csrs sstatus, s4
  sret

  .option push
  .option norvc
  .balign 4096
page_a:
  ret
  .skip 0x1a
  addi t4, t4, 1
  addi t4, t4, 1
  rvc c.nop
  rvc c.bnez a5, 3f
  addi s9, s9, 1
  ret
3:
  addi s7, s7, 1
  ret

  .balign 4096
page_b:
  ret
  .skip 0x1a
  rvc c.nop
  addi t4, t4, 1
  auipc a2, 0
  addi a2, a2, 8
  addi s8, s8, 1
  ret
  .option pop
