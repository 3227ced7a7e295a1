// A line built just before a cached stream whose own store rewrites that
// line's code ahead of fence.i
// #tb: probe_on_store 1
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s1, 1
  li s2, 0
  la s3, patch_fn
  la s4, scratch
  li t1, 0
  j round

  .balign 64
round:
  // The first run builds the stream's lines and stores into scratch
  mv s5, s4
  call hot_run
  call patch_fn
  add s2, s2, a0

  // The second run comes from the micro-op cache and rewrites patch_fn to
  // c.li a0, k+1 and c.jr ra
  addi t2, s1, 1
  slli t2, t2, 2
  li t1, 0x80824501
  or t1, t1, t2
  mv s5, s3
  call hot_run
  fence.i

  addi s1, s1, 1
  li t0, 13
  bne s1, t0, round
  li t0, 78
  bne s2, t0, 1f
  PASS
1:
  FAIL(1)

  .balign 64
  .option push
  .option norvc
hot_run:
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  add a5, a5, a6
  xor a6, a6, a1
  add a1, a1, a3
  sw t1, 0(s5)
  .rept 30
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  .endr
  ret
  .option pop

  .balign 32
patch_fn:
  .hword 0x4505
  .hword 0x8082

  .data
  .balign 8
scratch:
  .dword 0
