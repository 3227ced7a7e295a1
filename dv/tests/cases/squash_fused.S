// Correlated and random branches with fused pairs right in front of each
// branch and at each target, so that overrides and back-end redirects meet
// a pair at the decoder's output or in a line the micro-op cache offers
// #tb: count_from @busy_loop 17
// #tb: count_min SQ_OVERRIDE 20
// #tb: override_redirects 1
#include "harness.h"

#define ROUNDS 160

// Two fused pairs: lui and addi, auipc and addi
.macro pairs
  lui t3, 0x12345
  addi t3, t3, 0x678
  auipc t4, 0
  addi t4, t4, 16
.endm

// A random branch, then branches that repeat it or follow the round's
// parity, each target opening with a pair
.macro correlated tag, fill
  andi a0, s0, 1
  srli s0, s0, 1
  andi t2, s1, 1
  pairs
  beqz a0, \tag\()_0
  xor s0, s0, t1
  j \tag\()_0
\tag\()_0:
  pairs
  .rept \fill
  addi a6, a6, 1
  .endr
  beqz t2, \tag\()_1
  addi a1, a1, 1
  j \tag\()_1
\tag\()_1:
  pairs
  call leaf
  beqz a0, \tag\()_2
  addi a3, a3, 1
  j \tag\()_2
\tag\()_2:
  pairs
  .rept \fill
  addi a6, a6, 1
  .endr
  bnez a0, \tag\()_3
  addi a5, a5, 1
  j \tag\()_3
\tag\()_3:
  pairs
.endm

  .text
  .globl test_main
test_main:
  li s0, 0x6b35
  li t1, 0xb400
  li s1, ROUNDS
  j idle_loop

  // Short blocks: the decoder is often idle when a new path starts
  .balign 64
idle_loop:
  correlated idle, 0
  addi s1, s1, -1
  bnez s1, idle_loop

  // Straight runs between the branches keep D4 and U3 full
  li s1, ROUNDS
  j busy_loop
  .balign 64
busy_loop:
  correlated busy, 12
  addi s1, s1, -1
  bnez s1, busy_loop
  PASS

  // A fused call and return in the middle of the correlated blocks
  .balign 32
leaf:
  lui t5, 0x2
  addi t5, t5, 0x44
  add a7, a7, t5
  ret
