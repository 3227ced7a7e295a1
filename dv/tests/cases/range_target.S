// Trap returns to targets that fail the range or sign check while the code at
// their low 48 bits sits in the micro-op cache
#include "harness.h"

#define VA_OFFSET 0x3f0000000000
#define MSTATUS_MPP_M 0x1800
#define SSTATUS_SPP 0x100

  .text
  .globl test_main
test_main:
  li s2, 0

  // Warm the routine so the probe finds its lines cached
  li s1, 8
1:
  call cached_code
  addi s1, s1, -1
  bnez s1, 1b

  // M-mode: bit 48, bit 63 and bit 56 above the routine
  la s3, cached_code
  li s4, 1
  slli s4, s4, 48
  or a0, s3, s4
  RESUME_AT(2f)
  j m_return
2:
  li s4, 1
  slli s4, s4, 63
  or a0, s3, s4
  RESUME_AT(3f)
  j m_return
3:
  li s4, 1
  slli s4, s4, 56
  or a0, s3, s4
  RESUME_AT(4f)
  j m_return
4:
  // Sv48 with the image mapped at VA_OFFSET
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 4
  li a3, PTE_KERNEL
  li a4, 9
  call map_image
  csrw satp, a0
  sfence.vma
  la a0, s_entry
  li t0, VA_OFFSET
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

m_return:
  li t0, MSTATUS_MPP_M
  csrs mstatus, t0
  csrw mepc, a0
  mret

  .balign 64
s_entry:
  li s1, 8
5:
  call cached_code
  addi s1, s1, -1
  bnez s1, 5b

  // S-mode: bit 48 set, then bits 63:48 0x7fff with bit 47 clear
  la s3, cached_code
  li s4, 1
  slli s4, s4, 48
  or a0, s3, s4
  RESUME_AT(6f)
  j s_return
6:
  li s4, 0x7fff
  slli s4, s4, 48
  or a0, s3, s4
  RESUME_AT(7f)
  j s_return
7:
  la t0, trap_count
  ld t0, 0(t0)
  li t1, 5
  bne t0, t1, 8f
  PASS
8:
  FAIL(1)

s_return:
  li t0, SSTATUS_SPP
  csrs sstatus, t0
  csrw sepc, a0
  sret

  .balign 64
cached_code:
  addi s2, s2, 1
  addi s2, s2, 3
  xori s2, s2, 5
  addi s2, s2, 7
  add s2, s2, s1
  ret
