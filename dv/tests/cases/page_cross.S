// S-mode code crossing 4K pages, and fetch page faults of several kinds
#include "harness.h"

#define VA_OFFSET 0x1f80000000
#define LONE_VA 0x3000000000

#define MAP(va, pa_label, flags) \
  la a0, root_table; \
  li a1, va; \
  la a2, pa_label; \
  li a3, flags; \
  li a4, 3; \
  li a5, 0; \
  call map_page

  .text
  .globl test_main
test_main:
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 1
  call map_image
  mv s10, a0

  // Pages that must fault: no X, U set, A clear, and a lone page with nothing after it
  MAP(LONE_VA + 0x10000, fault_page, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  MAP(LONE_VA + 0x20000, fault_page, PTE_KERNEL | PTE_U)
  MAP(LONE_VA + 0x30000, fault_page, PTE_V | PTE_R | PTE_W | PTE_X | PTE_D)
  MAP(LONE_VA + 0x40000, edge_page, PTE_KERNEL)

  csrw satp, s10
  sfence.vma
  la a0, s_entry
  li t0, VA_OFFSET
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

s_entry:
  li s2, 0
  call hop0
  call hop0

  RESUME_AT(1f)
  li t0, LONE_VA + 0x50000
  jr t0
1:
  RESUME_AT(2f)
  li t0, LONE_VA + 0x10000
  jalr t0
2:
  RESUME_AT(3f)
  li t0, LONE_VA + 0x20000
  jalr t0
3:
  RESUME_AT(4f)
  li t0, LONE_VA + 0x30000
  jalr t0
4:
  // Run off the end of the lone page
  RESUME_AT(5f)
  li t0, LONE_VA + 0x40ff0
  jr t0
5:
  la t0, trap_count
  ld t0, 0(t0)
  li t1, 5
  bne t0, t1, 6f
  li t0, 12
  bne s2, t0, 6f
  PASS
6:
  FAIL(1)

  // Code runs across three page boundaries
  .balign 4096
  .skip 4080
hop0:
  c.addi s2, 1
  addi s2, s2, 1
  c.addi s2, 1
  addi s2, s2, 0
  addi s2, s2, 0
  addi s2, s2, 0
  j hop1
  .balign 4096
  .skip 4086
hop1:
  addi s2, s2, 1
  c.nop
  addi s2, s2, 1
  c.nop
  c.nop
  c.addi s2, 1
  j hop2
  .balign 4096
  .skip 4092
hop2:
  c.nop
  c.addi s2, 0
  addi s2, s2, 0
  ret

  .balign 4096
fault_page:
  c.addi s2, 10
  ret

  .balign 4096
edge_page:
  .skip 4080
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
