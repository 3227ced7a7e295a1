// Resteers into functions whose first eight lines stay in the micro-op cache
// and whose next line can never be cached, for the early-wake share
// #tb: wake_share 95 100
#include "harness.h"

#ifndef CALLS
#define CALLS 200
#endif
#ifndef FUNCTION_MASK
#define FUNCTION_MASK 15
#endif

  .text
  .globl test_main
test_main:
  li s0, 0x5a3c
  li s1, CALLS
  la s3, function_table
  j call_loop

  .balign 64
call_loop:
  // One LFSR step picks the next function
  andi a0, s0, 1
  srli s0, s0, 1
  beqz a0, 1f
  li t1, 0xb400
  xor s0, s0, t1
1:
  andi t0, s0, FUNCTION_MASK
  slli t0, t0, 3
  add t0, t0, s3
  ld t0, 0(t0)
  jalr t0
  addi s1, s1, -1
  bnez s1, call_loop
  PASS

// 32 functions 11 windows apart, so no set holds more than six lines of the
// first 16. The illegal instruction keeps each tail window out of the
// micro-op cache, because a line with an exception micro-op is never written.
  .macro function k
  .balign 32
function_\k:
  .rept 16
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
  .balign 32
  .skip 32
  .endm

  .balign 32
  .option push
  .option norvc
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  function \k
  .endr
  .option pop

  .data
  .balign 8
function_table:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  .dword function_\k
  .endr
