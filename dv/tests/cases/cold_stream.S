// Straight-line code run once from a cold cache, for the streaming rate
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
