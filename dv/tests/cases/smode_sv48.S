// S-mode under Sv48: 4K pages high in the address space, plus a 2M megapage alias
#include "harness.h"

#define VA_OFFSET 0x3f0000000000
#define MEGA_VA 0x0000200000000000

  .text
  .globl test_main
test_main:
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 4
  li a3, PTE_KERNEL
  li a4, 9
  call map_image
  mv s10, a0

  // Same image again as one 2M page
  la a0, root_table
  li a1, MEGA_VA
  li a2, 0x80000000
  li a3, PTE_KERNEL
  li a4, 4
  li a5, 1
  call map_page

  csrw satp, s10
  sfence.vma
  la a0, s_entry
  li t0, VA_OFFSET
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

  .balign 64
s_entry:
  la s1, s_data
  la s4, s_work
  li t0, VA_OFFSET
  sub s4, s4, t0
  li t0, 0x80000000
  sub s4, s4, t0
  li t0, MEGA_VA
  add s4, s4, t0
  li s2, 16
  li s3, 0
1:
  mv a0, s2
  call s_work
  add s3, s3, a0
  mv a0, s2
  jalr s4
  add s3, s3, a0
  sd s3, 0(s1)
  addi s2, s2, -1
  bnez s2, 1b

  ld t0, 0(s1)
  li t1, 1760
  bne t0, t1, 2f
  PASS
2:
  FAIL(1)

s_work:
  c.li a1, 0
  c.mv a2, a0
3:
  c.add a1, a2
  c.addi a2, -1
  c.bnez a2, 3b
  c.mv a0, a1
  c.addi a0, 4
  ret

  .data
  .balign 8
s_data:
  .dword 0
