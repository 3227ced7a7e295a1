// A stale taken end on a block that holds only the upper half of an add. The
// loop at 0x80001000 trains the block [0x80001040, 0x80001042) taken at its
// c.j, then two stores turn the c.add at 0x8000103e and the c.j into one add,
// and an ecall restarts fetch after both lines' probes are acknowledged. The
// rewritten loop must go on at 0x80001042.
// #tb: probe_on_store 1
// #tb: count_from @patched
// #tb: count_min SQ_PREDECODE 4
#include "harness.h"
#include "site_alias.h"
#include "stale_tail.h"

#define ROUNDS 4
#define TRAIN 16
#define PATCHED 6
#define TAIL_HEAD 0x80001000

// The link script starts .text on this page, and the loop comes first
  .text
  tail_loop tail_head, tail_second

  .balign 64
  .globl test_main
test_main:
  la t0, tail_head
  li t1, TAIL_HEAD
  bne t0, t1, 2f

  li a7, 0
  li a1, -8
  la s4, tail_second
  lhu s5, 0(s4)
  lhu s6, 2(s4)
  la t0, add_template
  lhu s7, 0(t0)
  lhu s8, 2(t0)
  li s1, ROUNDS
round:
  // The c.add and c.j back, trained taken
  sh s5, 0(s4)
  sh s6, 2(s4)
  ecall
  RESUME_AT(trained)
  li a0, WALK_START(TRAIN)
  j tail_head

  // One add over both lines
trained:
  sh s7, 0(s4)
  sh s8, 2(s4)
  ecall
patched:
  RESUME_AT(ran)
  li a0, WALK_START(PATCHED)
  j tail_head
ran:
  addi s1, s1, -1
  bnez s1, round

  // Two ecalls and two load faults a round
  la t0, trap_count
  ld t0, 0(t0)
  li t1, ROUNDS * 4
  bne t0, t1, 3f
  PASS
2:
  FAIL(2)
3:
  FAIL(1)

  .balign 8
add_template:
  .option push
  .option norvc
  add a3, a4, a5
  .option pop
