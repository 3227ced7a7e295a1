// Branches that repeat the parity or a random branch two or four branches
// back, each entered through a taken jump so that its block start never varies
// #tb: count_from @corr_loop 65
// #tb: count_max SQ_DIR 217
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s0, 0x4d21
  li s1, 320
  li t1, 0xb400
  j corr_loop

  .balign 64
corr_loop:
  andi a0, s0, 1
  srli s0, s0, 1
  andi t2, s1, 1
  beqz a0, join0
  xor s0, s0, t1
  j join0
join0:
  beqz t2, join1
  addi a1, a1, 1
  j join1
join1:
  beqz a0, join2
  addi a3, a3, 1
  j join2
join2:
  bnez t2, join3
  addi a4, a4, 1
  j join3
join3:
  bnez a0, join4
  addi a5, a5, 1
  j join4
join4:
  addi s1, s1, -1
  bnez s1, corr_loop
  PASS
