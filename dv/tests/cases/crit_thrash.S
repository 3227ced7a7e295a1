// A cold resteer target that must keep its micro-op cache lines through a
// thrash of every set, and two return targets that must not
// #tb: commit_stall 16 16
// #tb: first_source @crit_target uoc 1 7
// #tb: first_source @return_a dec 1 3
// #tb: first_source @return_b dec 1 3
#include "harness.h"

#define ROUNDS 8

  .macro alu_lines count
  .rept \count
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  .endr
  .endm

  .text
  .option push
  .option norvc

// The targets sit below all other code, so no wrong path running on
// sequentially warms them early. fake_return replaces ra, so the returns to
// return_a and return_b are always mispredicted.
  .balign 1024
return_a:
  alu_lines 4
  j thrash

  .balign 128
return_b:
  alu_lines 4
  j thrash

  .balign 1024
  .skip 0x140
  .balign 4
crit_target:
  alu_lines 4
  jal ra, fake_return
  FAIL(2)

  .balign 1024
  .skip 0x280
fake_return:
  andi t0, s2, 1
  addi s2, s2, 1
  la t1, return_a
  la t2, return_b
  sub t2, t2, t1
  neg t0, t0
  and t2, t2, t0
  add ra, t1, t2
  ret

  .balign 1024
  .globl test_main
test_main:
  li s1, ROUNDS
  li s2, 0
  // Each round's ecall traps straight to crit_target, a resteer with cause
  // EXC and never a return
  csrr s6, mtvec
  la t0, crit_target
  csrw mtvec, t0

round:
  li a7, 0
  ecall
  FAIL(1)

// One-line loops run eight times each, so every line is hit right after its
// fill and no set keeps a line that is not prioritized
thrash:
  li s7, 8
  j thrash_run

  .balign 1024
  .skip 0x300
thrash_run:
  .rept 256
1:
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  add a5, a5, a6
  addi s7, s7, -1
  bnez s7, 1b
  li s7, 8
  .endr

  addi s1, s1, -1
  bnez s1, round
  csrw mtvec, s6
  PASS
  .option pop
