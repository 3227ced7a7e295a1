// A 32-bit instruction whose second half is on a page that faults
// #tb: rresp_error 100000000
#include "harness.h"

#define VA_OFFSET 0x1f80000000
#define LONE_VA 0x3000000000
#define MEM_END 0x100000000

  .text
  .globl test_main
test_main:
  li s2, 0

  // M-mode: the second half lies past the end of memory
  li s0, MEM_END - 8
  li t0, 0x00010001
  sw t0, 0(s0)
  sh t0, 4(s0)
  li t0, 0x0913
  sh t0, 6(s0)
  fence.i
  RESUME_AT(1f)
  jr s0
1:
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 4
  call map_image
  mv s10, a0

  // First page mapped, second unmapped
  la a0, root_table
  li a1, LONE_VA
  la a2, straddle_page
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page

  // First page mapped, second without execute permission
  la a0, root_table
  li a1, LONE_VA + 0x10000
  la a2, straddle_page
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  la a0, root_table
  li a1, LONE_VA + 0x11000
  la a2, straddle_page
  li a3, PTE_V | PTE_R | PTE_A | PTE_D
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
  RESUME_AT(2f)
  li t0, LONE_VA + 0xff8
  jr t0
2:
  RESUME_AT(3f)
  li t0, LONE_VA + 0x10ff8
  jr t0
3:
  la t0, trap_count
  ld t0, 0(t0)
  li t1, 3
  bne t0, t1, 4f
  PASS
4:
  FAIL(1)

  .balign 4096
straddle_page:
  .skip 4088
  c.nop
  c.nop
  c.nop
  .option push
  .option norvc
  addi s2, s2, 1
  .option pop
