// Taken ends that go stale in the extra window

// c.add a4, a5, and c.j to the halfword after the next
#define C_ADD 0x973e
#define C_J4 0xa011

// The trained branch to site_far, two RVC nops, and the fall-through count
  .macro branch_over_nops
  .option push
  .option norvc
  bne t3, zero, site_far
  .option pop
  c.nop
  c.nop
  .option push
  .option norvc
  addi s5, s5, 1
  ret
  .option pop
  .endm
