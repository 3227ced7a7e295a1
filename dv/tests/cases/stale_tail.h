// A loop whose c.j is alone in its block, and the add that covers that block

// Lowest address that the loop's load reads before it faults
#define WALK_BASE 0x80000000

// a0 for a loop of n passes: the load walks down by 8 (a1 = -8) and faults
// below WALK_BASE in pass n + 1, which ends the loop without a branch
#define WALK_START(n) (WALK_BASE + 8 * (n))

// From a window start: add and ld, 13 adds, c.add, then the c.add at \second
// and a c.j back on the next window's first halfword. The 8 adds and the jal
// back behind the c.j only run once \second holds a 32-bit add.
  .macro tail_loop head, second
  .option push
  .option norvc
\head:
  add a0, a0, a1
  ld t0, 0(a0)
  .rept 13
  add a2, a2, a3
  .endr
  rvc c.add a4, a5
\second:
  rvc c.add a4, a5
  rvc c.j \head
  .rept 8
  add a6, a6, a2
  .endr
  j \head
  .option pop
  .endm
