// Mispredicted calls into heads of 24 to 34 windows, so that the wake for
// the window after a head meets the call's redirect
// #tb: wake_redirects 1
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s0, 0x3c5a
  li s1, 240
  la s3, function_table
  li t1, 0xb400
  j call_loop

  .balign 64
call_loop:
  andi a0, s0, 1
  srli s0, s0, 1
  beqz a0, 1f
  xor s0, s0, t1
1:
  andi t0, s0, 7
  slli t0, t0, 3
  add t0, t0, s3
  ld t0, 0(t0)
  jalr t0
  addi s1, s1, -1
  bnez s1, call_loop
  PASS

  .macro function k, windows
  .balign 32
function_\k:
  .rept \windows * 2
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  .endr
  add a5, a5, a6
  xor a6, a6, a1
  add t3, t3, a1
  xor t4, t4, a2
  or t5, t5, a3
  sub t6, t6, a4
  add a1, a1, t3
  .word 0x0000007b
  ret
  .endm

  .option push
  .option norvc
  function 0, 24
  function 1, 26
  function 2, 28
  function 3, 30
  function 4, 32
  function 5, 34
  .option pop

  .data
  .balign 8
function_table:
  .dword function_0, function_1, function_2, function_3
  .dword function_4, function_5, function_0, function_3
