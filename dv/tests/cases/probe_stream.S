// Stores into the line that is streaming, made visible only after fence.i
// #tb: probe_on_store 1
// #tb: backpressure 90
#include "harness.h"

  .text
  .globl test_main
test_main:
  li a5, 0

  // The loop writes the tail of its own line, which it never executes
  la s0, own_patch
  li s1, 20
  li t1, 0x00078793
  li t2, 1 << 20
  j own_loop

  .balign 64
  .option push
  .option norvc
own_loop:
  add t1, t1, t2
  sw t1, 0(s0)
  addi s1, s1, -1
  bnez s1, own_loop
  j own_done
  nop
  nop
  nop
  nop
  nop
  nop
  nop
own_patch:
  addi a5, a5, 0
  ret
own_done:
  fence.i
  call own_patch

  // The loop writes the next line, which runs after fence.i
  la s0, next_patch
  li s1, 20
  li t1, 0x00078793
  j next_loop

  .balign 64
next_loop:
  add t1, t1, t2
  sw t1, 0(s0)
  addi s1, s1, -1
  bnez s1, next_loop
  fence.i
  .balign 64
next_patch:
  addi a5, a5, 0
  .option pop

  li t0, 40
  bne a5, t0, 1f
  PASS
1:
  FAIL(1)
