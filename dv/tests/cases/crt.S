// M-mode start-up and trap harness for the test programs
#include "harness.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la sp, stack_top
  la t0, trap_entry
  csrw mtvec, t0
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero
  li t0, MSTATUS_FS
  csrs mstatus, t0

  // One NAPOT region over all of memory, so S-mode and U-mode can fetch
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  j test_main

// Traps from every mode come here (medeleg is zero).
// Illegal instructions are skipped, a pending RESUME_AT wins over
// everything, and ecall either exits or returns past itself.
  .balign 4
trap_entry:
  csrw mscratch, t0
  la t0, trap_save
  sd t1, 0(t0)
  sd t2, 8(t0)

  la t0, trap_count
  ld t1, 0(t0)
  addi t1, t1, 1
  sd t1, 0(t0)

  la t0, trap_resume
  ld t2, 0(t0)
  beqz t2, trap_dispatch
  sd zero, 0(t0)
  csrw mepc, t2
  j trap_return

trap_dispatch:
  csrr t1, mcause
  li t2, 2
  beq t1, t2, trap_skip
  li t2, 8
  bltu t1, t2, trap_fail
  li t2, 11
  bgtu t1, t2, trap_fail
  li t2, SYS_EXIT
  beq a7, t2, trap_exit
  csrr t2, mepc
  addi t2, t2, 4
  csrw mepc, t2
  j trap_return

// mtval holds the instruction bits, so the length comes from its low bits
trap_skip:
  csrr t1, mtval
  andi t1, t1, 3
  li t2, 3
  csrr t0, mepc
  addi t0, t0, 2
  bne t1, t2, 1f
  addi t0, t0, 2
1:
  csrw mepc, t0

trap_return:
  la t0, trap_save
  ld t1, 0(t0)
  ld t2, 8(t0)
  csrr t0, mscratch
  mret

trap_fail:
  addi a0, t1, 16
trap_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

// Map one page (a0 root table PA, a1 VA, a2 PA, a3 PTE flags,
// a4 levels: 3 Sv39 or 4 Sv48, a5 leaf level: 0 4K, 1 2M, 2 1G).
// Missing tables come from page_pool, which starts zeroed.
  .globl map_page
map_page:
  addi t0, a4, -1
1:
  slli t1, t0, 3
  add t1, t1, t0
  addi t1, t1, 12
  srl t2, a1, t1
  andi t2, t2, 511
  slli t2, t2, 3
  add t2, t2, a0
  beq t0, a5, 3f
  ld t1, 0(t2)
  andi t3, t1, PTE_V
  bnez t3, 2f
  la t3, page_next
  ld t1, 0(t3)
  bnez t1, 4f
  la t1, page_pool
4:
  li t4, 4096
  add t4, t4, t1
  sd t4, 0(t3)
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, 0(t2)
2:
  srli t1, t1, 10
  slli a0, t1, 12
  addi t0, t0, -1
  j 1b
3:
  srli t1, a2, 12
  slli t1, t1, 10
  or t1, t1, a3
  sd t1, 0(t2)
  ret

// Map every page of the image from _start to page_pool, and the stack
// page, at VA = PA + a1 in the table at a0 (a2 levels, a3 PTE flags).
// Returns the satp value for that table in a0, with ASID a4.
  .globl map_image
map_image:
  addi sp, sp, -64
  sd ra, 0(sp)
  sd s2, 8(sp)
  sd s3, 16(sp)
  sd s4, 24(sp)
  sd s5, 32(sp)
  sd s6, 40(sp)
  sd s7, 48(sp)
  sd s8, 56(sp)
  mv s2, a0
  mv s3, a1
  mv s5, a2
  mv s6, a3
  mv s8, a4
  la s4, _start
  la s7, page_pool
1:
  mv a0, s2
  add a1, s4, s3
  mv a2, s4
  mv a3, s6
  mv a4, s5
  li a5, 0
  call map_page
  li t0, 4096
  add s4, s4, t0
  bltu s4, s7, 1b

  la s4, stack_top
  li t0, -4096
  add s4, s4, t0
  mv a0, s2
  add a1, s4, s3
  mv a2, s4
  mv a3, s6
  mv a4, s5
  li a5, 0
  call map_page

  srli a0, s2, 12
  slli t0, s8, 44
  or a0, a0, t0
  li t0, 8
  addi t1, s5, -3
  add t0, t0, t1
  slli t0, t0, 60
  or a0, a0, t0
  ld ra, 0(sp)
  ld s2, 8(sp)
  ld s3, 16(sp)
  ld s4, 24(sp)
  ld s5, 32(sp)
  ld s6, 40(sp)
  ld s7, 48(sp)
  ld s8, 56(sp)
  addi sp, sp, 64
  ret

// Enter S-mode at a0 with the current satp
  .globl enter_smode
enter_smode:
  csrw mepc, a0
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  mret

  .section .bss
  .balign 4096
  .globl root_table
root_table:
  .skip 4096
  .globl root_table2
root_table2:
  .skip 4096

  .section .data
  .balign 8
  .globl trap_resume
trap_resume:
  .dword 0
  .globl trap_count
trap_count:
  .dword 0
trap_save:
  .dword 0, 0
page_next:
  .dword 0

  .section .tohost, "aw"
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0
