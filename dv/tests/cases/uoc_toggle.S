// The micro-op cache enable bit set and cleared under traffic: resident
// bodies served by lines that span blocks, random branches and calls, so
// toggles land while lines are planned, read, filled and squashed
// #tb: uoc_toggle 30 250 40 8
// #tb: backpressure 15
#include "harness.h"

#define BODY(op) \
  .rept 6; \
  addi a0, a0, 1; \
  add a2, a0, a1; \
  op a1, a1, a2; \
  slli a3, a2, 3; \
  .endr

  .text
  .globl test_main
test_main:
  li s1, 360
  li s3, 0x2545
  li s4, 1103515245
  j round

  .balign 64
round:
  mul s3, s3, s4
  addi s3, s3, 1235
  srli t1, s3, 16
  andi t2, t1, 3
  call body0
  beqz t2, 1f
  call body1
1:
  andi t2, t1, 0x40
  bnez t2, 2f
  call body2
2:
  call body3
  andi t2, t1, 0x300
  beqz t2, 3f
  call body1
3:
  addi s1, s1, -1
  bnez s1, round
  PASS

// Bodies start at odd halfwords so lines never sit on block boundaries
  .balign 64
  nop
body0:
  BODY(xor)
  ret

  .balign 64
  .hword 0x0001
body1:
  BODY(or)
  c.addi a4, 1
  ret

  .balign 64
  .hword 0x0001
  nop
body2:
  BODY(sub)
  andi t2, a0, 1
  beqz t2, 4f
  addi a5, a5, 1
4:
  ret

  .balign 64
body3:
  .rept 5
  c.addi a4, 3
  addi a6, a6, 7
  .endr
  BODY(and)
  ret
