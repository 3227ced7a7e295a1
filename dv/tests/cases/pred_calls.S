// Recursion 32 and 40 calls deep with alternating return sites, then calls
// and returns on paths squashed by a random branch or indirect call
// #tb: count_from @round 3
// #tb: count_max SQ_RET 48
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s0, 0x2b6d
  li s1, 8
  li t1, 0xb400
  la s4, leaves
  j round

  .balign 64
round:
  li a0, 31
  jal ra, recurse
  li a0, 39
  jal ra, recurse

  li s2, 24
shadow_loop:
  jal ra, shadow
  addi s2, s2, -1
  bnez s2, shadow_loop

  addi s1, s1, -1
  bnez s1, round
  PASS

// a0 more levels below this one; odd levels call from site_b
recurse:
  addi sp, sp, -16
  sd ra, 0(sp)
  beqz a0, recurse_done
  addi a0, a0, -1
  andi t2, a0, 1
  bnez t2, site_b
  jal ra, recurse
  j recurse_done
site_b:
  jal ra, recurse
recurse_done:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

// A random branch guards an early return and a call, and a random indirect
// call picks one of two leaves that call further, so the wrong paths push and
// pop the return stack before the squash.
shadow:
  addi sp, sp, -16
  sd ra, 0(sp)
  andi a0, s0, 1
  srli s0, s0, 1
  beqz a0, 1f
  xor s0, s0, t1
  jal ra, leaf_c
  j 2f
1:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
2:
  andi t2, s0, 8
  add t2, t2, s4
  ld t2, 0(t2)
  jalr ra, 0(t2)
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

leaf_a:
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, leaf_c
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

leaf_b:
  addi a2, a2, 1
  ret

leaf_c:
  addi a3, a3, 1
  ret

  .data
  .balign 8
leaves:
  .dword leaf_a, leaf_b
