// A resident three-line loop probes its own last line while rename is
// stalled in almost every cycle
// #tb: probe_on_store 1
// #tb: backpressure 97
#include "harness.h"

  .text
  .globl test_main
test_main:
  la s0, patch_slot
  li s1, 120
  li t1, 0x00000013
  j stream_loop

  .balign 64
  .option push
  .option norvc
stream_loop:
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  add a5, a5, a6
  xor a6, a6, a1
  add t3, t3, a1
  xor t4, t4, a2
  or t5, t5, a3
  sub t6, t6, a4
  add a1, a1, t3
  xor a2, a2, t4
  or a3, a3, t5
  sub a4, a4, t6
  add a5, a5, a1
  xor a6, a6, a2
  sw t1, 0(s0)
  add a1, a1, a2
  xor a2, a2, a3
  addi s1, s1, -1
  bnez s1, stream_loop
  j stream_done
patch_slot:
  nop
  nop
stream_done:
  .option pop
  PASS
