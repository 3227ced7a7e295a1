// A line that answers with an error lies right behind taken jumps and is
// never executed, so its fault must never show
// #tb: rresp_error @bad_line
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s1, 30
  li s2, 0
  j loop

  .balign 64
  .option push
  .option norvc
loop:
  addi s2, s2, 1
  addi s1, s1, -1
  beqz s1, done
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  j loop
bad_line:
  addi s2, s2, 100
  addi s2, s2, 100
  .balign 64
  .option pop
done:
  li t0, 30
  bne s2, t0, 1f
  PASS
1:
  FAIL(1)
