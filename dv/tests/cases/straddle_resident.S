// A resident loop of two blocks whose head block ends in the lower half of a
// load. The L2 probes the line of the committed path, so the decoder is woken
// in the loop now and then, sometimes more than a queue length of blocks after it
// last delivered an instruction. The loop runs in rounds behind a fence.i.
// #tb: probe_ahead 20 0
#include "harness.h"

#define PASSES 150
#define ROUNDS 16
#include "straddle_loop.h"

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

// The second block runs from the load to the loop branch
  .balign 64
straddle_loop:
  straddle_loop_body 4, 0

  .data
  .balign 8
load_word:
  .dword 1
