// Code rewritten by stores and made visible with fence.i, several times
// #tb: probe_on_store 1
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s2, 0

  // Rewrite a function that has just run: c.li a0, k and c.jr ra
  la s0, patch_fn
  li s1, 1
1:
  call patch_fn
  add s2, s2, a0
  slli t0, s1, 2
  li t1, 0x80824501
  or t1, t1, t0
  sw t1, 0(s0)
  fence.i
  addi s1, s1, 1
  li t0, 6
  bne s1, t0, 1b
  call patch_fn
  add s2, s2, a0

  // Rewrite an instruction later in the line that is running now
  la s0, self_target
  li s1, 3
  li s3, 0x00190913
2:
  sw s3, 0(s0)
  fence.i
self_target:
  addi s2, s2, 100
  li t0, 1 << 20
  add s3, s3, t0
  addi s1, s1, -1
  bnez s1, 2b

  // A taken jump trained at X, then replaced by a fused pair at X
  li s1, 4
3:
  call stale_fn
  addi s1, s1, -1
  bnez s1, 3b
  la s0, stale_fn
  la t0, pair_template
  lw t1, 0(t0)
  sw t1, 0(s0)
  lw t1, 4(t0)
  sw t1, 4(s0)
  fence.i
  li s1, 3
4:
  call stale_fn
  add s2, s2, a1
  addi s1, s1, -1
  bnez s1, 4b

  // Rewrite only the half of an instruction that lies in the next line
  call line_fn
  la s0, line_fn
  li t0, (50 << 4) | 9
  sh t0, 8(s0)
  fence.i
  call line_fn

  li t0, 0x360e3
  bne s2, t0, 5f
  PASS
5:
  FAIL(1)

  .balign 64
patch_fn:
  c.li a0, 0
  c.jr ra
  c.nop
  c.nop

  .balign 64
  .skip 56
line_fn:
  c.nop
  c.nop
  c.nop
  .option push
  .option norvc
  addi s2, s2, 0
  .option pop
  ret

  .balign 64
  .option push
  .option norvc
stale_fn:
  j 6f
  nop
6:
  ret
  .option pop

  .data
  .balign 4
  .option push
  .option norvc
pair_template:
  lui a1, 0x12
  addi a1, a1, 0x34
  .option pop
