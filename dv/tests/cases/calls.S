// Calls and returns: deep recursion past the return stack, both link registers, tail calls
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s2, 0

  // Recursion 40 deep, deeper than the return stack
  li a0, 40
  call depth
  add s2, s2, a0

  // Fibonacci, many short calls
  li a0, 9
  call fib
  add s2, s2, a0

  // Link through t0 (x5)
  li s1, 10
1:
  jal t0, leaf_t0
  addi s1, s1, -1
  bnez s1, 1b

  // Compressed calls and returns
  la s3, leaf_c
  li s1, 10
2:
  c.jalr s3
  c.addi s1, -1
  c.bnez s1, 2b

  // Tail call: the callee returns to our caller
  li a0, 5
  call tail_head
  add s2, s2, a0

  li t0, 116
  bne s2, t0, 3f
  PASS
3:
  FAIL(1)

depth:
  addi sp, sp, -16
  sd ra, 8(sp)
  beqz a0, 4f
  addi a0, a0, -1
  call depth
  addi a0, a0, 1
4:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

fib:
  li t0, 2
  blt a0, t0, 6f
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  mv s0, a0
  addi a0, s0, -1
  call fib
  mv s1, a0
  addi a0, s0, -2
  call fib
  add a0, a0, s1
  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
6:
  ret

leaf_t0:
  addi s2, s2, 1
  jr t0

leaf_c:
  c.addi s2, 2
  c.jr ra

tail_head:
  c.addi a0, 1
  tail tail_body

tail_body:
  slli a0, a0, 1
  ret
