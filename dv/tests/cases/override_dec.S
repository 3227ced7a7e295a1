// Correlated branches with the micro-op cache off, so that every override
// restarts the decoder path: first in short blocks that the decoder keeps up
// with, then behind straight runs that leave it far behind the predictor
// #tb: uoc_enable 0
// #tb: count_from @busy_loop 33
// #tb: count_min SQ_OVERRIDE 42
#include "harness.h"

#define ROUNDS 200

// A random branch, then two branches that follow the round's parity and two
// that repeat the random branch, each behind a taken jump so that its block
// always starts at one PC
.macro correlated tag, fill
  andi a0, s0, 1
  srli s0, s0, 1
  andi t2, s1, 1
  beqz a0, \tag\()_0
  xor s0, s0, t1
  j \tag\()_0
\tag\()_0:
  .rept \fill
  addi a6, a6, 1
  .endr
  beqz t2, \tag\()_1
  addi a1, a1, 1
  j \tag\()_1
\tag\()_1:
  .rept \fill
  addi a6, a6, 1
  .endr
  beqz a0, \tag\()_2
  addi a3, a3, 1
  j \tag\()_2
\tag\()_2:
  .rept \fill
  addi a6, a6, 1
  .endr
  bnez t2, \tag\()_3
  addi a4, a4, 1
  j \tag\()_3
\tag\()_3:
  .rept \fill
  addi a6, a6, 1
  .endr
  bnez a0, \tag\()_4
  addi a5, a5, 1
  j \tag\()_4
\tag\()_4:
.endm

  .text
  .globl test_main
test_main:
  li s0, 0x4d21
  li t1, 0xb400
  li s1, ROUNDS
  j idle_loop

  // Decoder idle: a new path's first block is read in its P0
  .balign 64
idle_loop:
  correlated idle, 0
  addi s1, s1, -1
  bnez s1, idle_loop

  // Decoder busy: 24 straight instructions ahead of each branch
  li s1, ROUNDS
  j busy_loop
  .balign 64
busy_loop:
  correlated busy, 24
  addi s1, s1, -1
  bnez s1, busy_loop
  PASS
