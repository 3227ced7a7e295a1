// Sixteen short blocks 4 KiB apart, so that every line falls into one
// instruction cache set and one micro-op cache set. The first pass runs cold
// and the later ones follow the trained predictor, which sends more lines to
// the set than it has ways.
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s1, 8
  li s2, 0
  j chain

  .balign 4096
chain:
  .rept 15
  addi s2, s2, 1
  xor t1, t1, s2
  add t2, t2, t1
  j 1f
  .balign 4096
1:
  .endr
  addi s2, s2, 1
  addi s1, s1, -1
  beqz s1, 2f
  j chain
2:
  li t0, 128
  bne s2, t0, 3f
  PASS
3:
  FAIL(1)
