// S-mode under Sv39: calls, loops and stores running from 4K pages at an alias
#include "harness.h"

#define VA_OFFSET 0x1f80000000

  .text
  .globl test_main
test_main:
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 5
  call map_image
  csrw satp, a0
  sfence.vma
  la a0, s_entry
  li t0, VA_OFFSET
  add a0, a0, t0
  li t0, VA_OFFSET
  add sp, sp, t0
  j enter_smode

  .balign 64
s_entry:
  la s1, s_data
  li s2, 20
  li s3, 0
1:
  mv a0, s2
  call s_work
  add s3, s3, a0
  sd s3, 0(s1)
  addi s2, s2, -1
  bnez s2, 1b

  // Legal at decode, but it traps in S-mode
  mret

  sfence.vma
  ld t0, 0(s1)
  li t1, 1620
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
