// fence.i, sfence.vma and satp writes back to back in S-mode, with random
// branches and indirect jumps around them, so that flushes follow one another
// and follow back-end redirects as closely as the back end allows
#include "harness.h"

#define VA_OFFSET 0x1f80000000
#define ROUNDS 40

  .text
  .globl test_main
test_main:
  // Two tables with the same mappings under ASIDs 1 and 2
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
  li s0, 0x4d21
  li t1, 0xb400
  li s1, ROUNDS
  li s2, 0
  la s3, patch_fn
  la s4, jump_table
  li s5, 0x00150513

round:
  andi a0, s0, 1
  srli s0, s0, 1
  beqz a0, 1f
  xor s0, s0, t1
1:
  // Back to back, each kind after each kind
  fence.i
  sfence.vma
  csrw satp, s11
  fence.i
  csrw satp, s10
  sfence.vma s3, zero
  li t2, 2
  sfence.vma zero, t2
  li t2, 1
  sfence.vma s3, t2
  fence.i

  // A random branch right behind a flush and another right ahead of one
  sfence.vma
  beqz a0, 2f
  addi s2, s2, 1
2:
  bnez a0, 3f
  addi s2, s2, 2
3:
  csrw satp, s11

  // A random indirect jump whose target starts with a flush
  andi t2, s0, 6
  slli t2, t2, 2
  add t2, t2, s4
  ld t2, 0(t2)
  li t3, VA_OFFSET
  add t2, t2, t3
  jalr t2
  csrw satp, s10

  // Code rewritten, then fetched right after its fence.i
  li t2, 1 << 20
  add s5, s5, t2
  sw s5, 0(s3)
  fence.i
  call patch_fn
  sfence.vma
  call patch_fn

  addi s1, s1, -1
  bnez s1, round

  // Each round adds at least 4
  li t0, ROUNDS * 4
  bge s2, t0, 4f
  FAIL(1)
4:
  PASS

  .balign 64
target0:
  fence.i
  addi s2, s2, 1
  ret
  .balign 64
target1:
  sfence.vma
  addi s2, s2, 1
  ret
  .balign 64
target2:
  csrw satp, s11
  csrw satp, s10
  addi s2, s2, 1
  ret
  .balign 64
target3:
  sfence.vma s3, zero
  fence.i
  addi s2, s2, 1
  ret

  .balign 64
  .option push
  .option norvc
patch_fn:
  addi a0, a0, 1
  add s2, s2, a0
  ret
  .option pop

  .section .data
  .balign 8
jump_table:
  .dword target0
  .dword target1
  .dword target2
  .dword target3

  .section .bss
  .balign 4096
root_table:
  .skip 4096
root_table2:
  .skip 4096
