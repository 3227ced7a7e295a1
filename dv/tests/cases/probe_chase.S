// Short blocks that each run across a line boundary and jump through 128 KiB
// of code in a scrambled order, so the probe runs right behind the enqueue
// and the prefetch queue fills, then a resident loop of short blocks whose
// lines the L2 probes just ahead of the committed path
// #tb: probe_ahead 30 128
// #tb: count_from @chase_head 2
#include "harness.h"

#define CELLS 1024
#define CHASE_ROUNDS 3
#define LOOP_ROUNDS 400

  .text
  .globl test_main
test_main:
  li s1, CHASE_ROUNDS
  li s2, 0
  j chase_head

  // Cell i sits 56 bytes into its 128 bytes, so its jump lies in the next
  // line. It jumps to cell (37 i + 11) mod CELLS, which visits every cell
  // before it comes back to cell 0.
  .option push
  .option norvc
  .balign 4096
cells:
  .set cell, 0
  .rept CELLS
  .balign 128
  .rept 14
  nop
  .endr
  .if cell == 0
chase_head:
  addi s1, s1, -1
  beqz s1, chase_done
  .else
  addi s2, s2, 1
  xor a2, a2, s2
  .endif
  j cells + ((cell * 37 + 11) % CELLS) * 128 + 56
  .set cell, cell + 1
  .endr
  .option pop

chase_done:
  li t0, (CELLS - 1) * (CHASE_ROUNDS - 1)
  beq s2, t0, 1f
  FAIL(1)
1:
  li s1, LOOP_ROUNDS
  j ring

  // Sixteen short blocks in a ring over 1 KiB that stays in the micro-op
  // cache between the probes
  .option push
  .option norvc
  .balign 1024
ring:
  .set step, 0
  .rept 15
  addi a3, a3, 1
  add a4, a4, a3
  j ring + (step + 1) * 64
  .balign 64
  .set step, step + 1
  .endr
  addi s1, s1, -1
  bnez s1, ring
  .option pop
  PASS
