// Straight-line code run once from a cold cache, for the streaming rate.
// The stream is 128 lines. With prefetch, 12 MSHRs hold reads of at most 60
// cycles plus two beats in the L2 model, so the lines arrive within
// 11 * 62 = 682 cycles, and 2,048 instructions at the decoder's 5.5 per cycle
// take 373 more at worst. Fetch on demand alone waits a full L2 return for
// most lines and takes several times as long.
// #tb: count_from @stream_start
// #tb: count_max CYCLES 1055
#include "harness.h"

  .text
  .globl test_main
test_main:
  j stream_start

  .balign 64
  .option push
  .option norvc
stream_start:
  .rept 512
  add t1, t1, t2
  xor t2, t2, t3
  or t3, t3, t4
  sub t4, t4, t1
  .endr
stream_end:
  .option pop
  PASS
