// A code footprint larger than the micro-op cache and smaller than the
// instruction cache, entered through frequent mispredicted calls. Most
// resteers meet the next mispredict before they reach a line that the
// micro-op cache lacks, so the early-wake share asks for one qualifying
// resteer per ten of the 80 calls.
// #tb: wake_share 95 8
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s0, 0x3b71
  li s1, 80
  la s3, functions
  j loop

  .balign 64
loop:
  andi a0, s0, 1
  srli s0, s0, 1
  beqz a0, 1f
  li t1, 0xb400
  xor s0, s0, t1
1:
  andi t0, s0, 63
  slli t0, t0, 8
  add t0, t0, s3
  jalr t0
  addi s1, s1, -1
  bnez s1, loop
  PASS

// 64 functions of 256 bytes each, with a data-dependent branch halfway
  .balign 256
functions:
  .rept 64
  .option push
  .option norvc
  .rept 10
  add t1, t1, t2
  xor t2, t2, t3
  .endr
  andi t0, s0, 0x40
  beqz t0, 2f
  .rept 8
  or t3, t3, t1
  .endr
2:
  .rept 10
  sub t4, t4, t1
  and t5, t5, t4
  .endr
  ret
  .option pop
  .balign 256
  .endr
