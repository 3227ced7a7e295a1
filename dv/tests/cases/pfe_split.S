// A chain of blocks that each start in the upper window of one line and end
// with a taken jump in the next line, run a third time after fence.i has
// emptied the caches. The predictor then knows every block, so both lines of
// each block are prefetched well ahead of fetch.
//
// The third pass reads 128 lines. With every MSHR busy, 12 reads of at most
// 60 cycles plus two beats in the L2 model bring them in 11 * 62 = 682
// cycles, and 512 instructions at the decoder's 5.5 per cycle add 94.
// Without the prefetch of second lines, every block waits a whole L2 return
// for its second line, 64 returns at the model's mean of 36 cycles, or
// 2,300 cycles. The bound of 1,500 lies between the two and leaves room for
// the AXI handshakes.
// #tb: count_from @chain 3
// #tb: count_max CYCLES 1500
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s1, 3
  j chain

  .option push
  .option norvc
  .balign 64
chain:
  j 1f

  .rept 64
  .balign 128
  .skip 40
1:
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  add a5, a5, a1
  xor a1, a1, a5
  add a2, a2, a3
  j 1f
  .endr

  .balign 64
1:
  addi s1, s1, -1
  beqz s1, done
  li t0, 1
  bne s1, t0, chain
  fence.i
  j chain
done:
  PASS
  .option pop
