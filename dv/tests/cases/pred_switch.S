// A switch whose next case follows from the two cases before it, in the
// path and in each case's own branch directions
// #tb: count_from @switch_loop 65
// #tb: count_max SQ_TARGET 16
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s1, 320
  li s3, 0
  la s4, pattern
  la s5, cases
  j switch_loop

  .balign 64
switch_loop:
  andi t3, s3, 7
  add t3, t3, s4
  lbu t3, 0(t3)
  slli t3, t3, 3
  add t3, t3, s5
  ld t3, 0(t3)
  jr t3
case0:
  addi a1, a1, 1
  beq zero, zero, 1f
  addi a1, a1, 1
1:
  beq zero, zero, join
case1:
  xor a2, a2, a1
  beq zero, zero, 1f
  addi a2, a2, 1
1:
  bne zero, zero, join
  j join
case2:
  add a3, a3, a2
  bne zero, zero, join
  beq zero, zero, join
case3:
  sub a4, a4, a3
  bne zero, zero, join
  bne zero, zero, join
join:
  addi s3, s3, 1
  addi s1, s1, -1
  bnez s1, switch_loop
  PASS

  .data
pattern:
  .byte 0, 1, 2, 3, 2, 1, 3, 0
  .balign 8
cases:
  .dword case0, case1, case2, case3
