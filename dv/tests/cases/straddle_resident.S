// A resident loop of two blocks whose head block ends in the lower half of a
// load. The L2 probes the line of the committed path, so the decoder is woken
// in the loop now and then, sometimes more than a queue length of blocks after it
// last delivered an instruction. The loop runs in rounds behind a fence.i.
// #tb: probe_ahead 20 0
#include "harness.h"

#define PASSES 150
#define ROUNDS 16

  .text
  .globl test_main
test_main:
  li s2, 0
  li s3, ROUNDS
  la s4, load_word
2:
  fence.i
  call straddle_loop
  bnez s1, 1f
  addi s3, s3, -1
  bnez s3, 2b
  li t0, ROUNDS * PASSES
  bne s2, t0, 1f
  PASS
1:
  FAIL(1)

// The head sits 0x1a into its line, so its block ends at the line end, in
// the middle of the load at 0x3e. The second block runs from there to the
// loop branch.
  .balign 64
straddle_loop:
  .option push
  .option norvc
  addi s1, zero, PASSES
  .option pop
  .rept 11
  c.nop
  .endr
head:
  .option push
  .option norvc
  add a1, a1, a2
  xor a2, a2, a3
  .option pop
  .rept 3
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a6, 1
  .endr
  c.addi a3, 1
  c.addi a4, 1
  .option push
  .option norvc
  ld t1, 0(s4)
  add s2, s2, t1
  .rept 4
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  .endr
  addi s1, s1, -1
  bnez s1, head
  .option pop
  ret

  .data
  .balign 8
load_word:
  .dword 1
