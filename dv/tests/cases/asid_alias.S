// Two address spaces with different code at one VA, switched by satp, by a
// satp write that changes only the ASID, and by sfence.vma of a VA, an ASID
// and both
#include "harness.h"

#define VA_OFFSET 0x1f80000000
#define ALIAS_VA 0x10000000

// Each page runs a small loop, so its lines are in the micro-op cache when
// the other space takes the VA, and adds its own mark to s2
#define ALIAS_PAGE(name, op, mark) \
  .balign 4096; \
name: \
  li t0, 6; \
1: \
  .rept 10; \
  op a1, a1, 5; \
  add a2, a2, a1; \
  .endr; \
  addi t0, t0, -1; \
  bnez t0, 1b; \
  li t1, mark; \
  add s2, s2, t1; \
  ret

#define PTE_OF(page, reg) \
  la t0, page; \
  srli t0, t0, 12; \
  slli t0, t0, 10; \
  ori reg, t0, PTE_KERNEL

  .text
  .globl test_main
test_main:
  // Image at VA_OFFSET in both tables, ASIDs 1 and 2
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 1
  call map_image
  mv s10, a0
  la a0, root_table2
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 2
  call map_image
  mv s11, a0

  // ALIAS_VA is page A in the first table and page B in the second; map_page
  // leaves the leaf PTE's address in t2
  la a0, root_table
  li a1, ALIAS_VA
  la a2, page_a
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  mv s4, t2
  la a0, root_table2
  li a1, ALIAS_VA
  la a2, page_b
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  mv s5, t2

  // The tables themselves, so that S-mode can rewrite the leaf PTEs
  la s6, page_pool
  li s7, 16
5:
  la a0, root_table
  li t0, VA_OFFSET
  add a1, s6, t0
  mv a2, s6
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  la a0, root_table2
  li t0, VA_OFFSET
  add a1, s6, t0
  mv a2, s6
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  li t0, 4096
  add s6, s6, t0
  addi s7, s7, -1
  bnez s7, 5b

  PTE_OF(page_c, s6)
  PTE_OF(page_d, s7)
  PTE_OF(page_a, s8)

  // First table under ASID 3
  li t0, 0xffff
  slli t0, t0, 44
  not t0, t0
  and s9, s10, t0
  li t0, 3
  slli t0, t0, 44
  or s9, s9, t0

  li t0, VA_OFFSET
  add s4, s4, t0
  add s5, s5, t0
  csrw satp, s10
  sfence.vma
  la a0, s_entry
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

s_entry:
  li s2, 0
  li s3, ALIAS_VA

  // A under ASID 1, B under ASID 2
  li s1, 4
2:
  jalr s3
  csrw satp, s11
  jalr s3
  csrw satp, s10
  addi s1, s1, -1
  bnez s1, 2b

  // The first table now maps C, taken under the fresh ASID 3 only
  sd s6, 0(s4)
  csrw satp, s9
  jalr s3

  // ASID 1 dropped by ASID, then C under it
  li t1, 1
  sfence.vma zero, t1
  csrw satp, s10
  jalr s3

  // The second table maps D, dropped by address under ASID 2
  csrw satp, s11
  jalr s3
  sd s7, 0(s5)
  sfence.vma s3, zero
  jalr s3

  // The first table maps A again, dropped by address and ASID 1
  csrw satp, s10
  jalr s3
  sd s8, 0(s4)
  li t1, 1
  sfence.vma s3, t1
  jalr s3

  // D under ASID 2, A under ASID 1
  li s1, 3
3:
  csrw satp, s11
  jalr s3
  csrw satp, s10
  jalr s3
  addi s1, s1, -1
  bnez s1, 3b

  li t0, 17240
  bne s2, t0, 4f
  PASS
4:
  FAIL(1)

  ALIAS_PAGE(page_a, addi, 1)
  ALIAS_PAGE(page_b, xori, 16)
  ALIAS_PAGE(page_c, ori, 256)
  ALIAS_PAGE(page_d, andi, 4096)
