// Indirect jumps and calls whose targets change from one iteration to the next
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s0, 0x1d2b
  li s1, 64
  li s2, 0
  la s3, jump_table
  la s4, call_table
loop:
  // LFSR picks the case
  andi a0, s0, 1
  srli s0, s0, 1
  beqz a0, 1f
  li t1, 0xb400
  xor s0, s0, t1
1:
  andi a6, s0, 3
  slli a6, a6, 3
  add a6, a6, s3
  ld a6, 0(a6)
  jr a6
case0:
  addi s2, s2, 1
  j join
case1:
  addi s2, s2, 2
  j join
case2:
  c.addi s2, 3
  c.j join
case3:
  xori s2, s2, 5
join:
  srli t0, s0, 2
  andi t0, t0, 3
  slli t0, t0, 3
  add t0, t0, s4
  ld t1, 0(t0)
  jalr t1
  c.mv a5, t1
  c.jalr a5
  addi s1, s1, -1
  bnez s1, loop
  PASS

func0:
  addi s2, s2, 7
  ret
func1:
  c.addi s2, 1
  c.jr ra
func2:
  slli s2, s2, 1
  srli s2, s2, 1
  ret
func3:
  lui t2, 0x10
  addi t2, t2, -1
  and s2, s2, t2
  ret

  .data
  .balign 8
jump_table:
  .dword case0, case1, case2, case3
call_table:
  .dword func0, func1, func2, func3
