// Redirects in the middle of size-limited blocks: branches, indirect jumps,
// returns, ecall, fence.i, sfence.vma and satp writes
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s0, 0x6a3d
  li s1, 40
  li s2, 0
  la s3, targets
  j loop

  .balign 64
  .option push
  .option norvc
loop:
  // LFSR bit decides a branch in the middle of the first block
  andi a0, s0, 1
  srli s0, s0, 1
  beqz a0, 1f
  li t1, 0xb400
  xor s0, s0, t1
1:
  add t2, t2, s0
  andi a1, s0, 1
  bnez a1, 2f
  addi s2, s2, 1
  addi s2, s2, 1
2:
  xor t3, t3, t2
  or t4, t4, t3
  and t5, t5, t4

  // Indirect jump with a changing target, mid-block. Its register is not
  // x1 or x5, which would make it a return.
  andi a6, s0, 6
  slli a6, a6, 2
  add a6, a6, s3
  ld a6, 0(a6)
  jr a6
back:
  // Return and call inside one block
  jal ra, short_leaf
  add t6, t6, t5

  // Traps and fences in the middle of a block
  andi a2, s1, 3
  bnez a2, 3f
  li a7, 0
  ecall
  fence.i
  sfence.vma
  csrw satp, zero
3:
  addi s1, s1, -1
  bnez s1, loop
  .option pop
  PASS

target0:
  addi s2, s2, 2
  j back
target1:
  addi s2, s2, 3
  j back
target2:
  c.addi s2, 4
  c.j back
target3:
  xori s2, s2, 1
  j back

short_leaf:
  ret

  .data
  .balign 8
targets:
  .dword target0, target0, target1, target1, target2, target2, target3, target3
