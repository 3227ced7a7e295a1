// satp written while fetch runs ahead into cold lines, and sfence.vma of each form
#include "harness.h"

#define VA_OFFSET 0x1f80000000

  .text
  .globl test_main
test_main:
  // Two tables with the same mappings under different ASIDs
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

  csrw satp, s10
  sfence.vma
  la a0, s_entry
  li t0, VA_OFFSET
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

s_entry:
  li s2, 0
  call cold0
  call cold1
  call cold2
  call cold3
  call cold0

  la t0, cold1
  sfence.vma t0, zero
  call cold1
  li t1, 2
  sfence.vma zero, t1
  call cold2
  la t0, cold3
  li t1, 1
  sfence.vma t0, t1
  call cold3

  li t0, 40
  bne s2, t0, 1f
  PASS
1:
  FAIL(1)

// Each one switches satp as its first act and runs on into lines not yet fetched
  .balign 4096
cold0:
  csrw satp, s11
  c.addi s2, 1
  .rept 12
  addi t3, t3, 1
  .endr
  c.addi s2, 1
  ret

  .balign 4096
cold1:
  csrw satp, s10
  c.addi s2, 2
  .rept 20
  c.addi t4, 1
  .endr
  c.addi s2, 2
  ret

  .balign 4096
cold2:
  csrw satp, s11
  sfence.vma
  c.addi s2, 3
  .rept 16
  xori t5, t5, 1
  .endr
  c.addi s2, 3
  ret

  .balign 4096
cold3:
  csrw satp, s10
  c.addi s2, 4
  .rept 16
  add t6, t6, s2
  .endr
  c.addi s2, 4
  ret
