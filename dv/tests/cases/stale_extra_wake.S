// A 32-bit branch on the last halfword of its block's second window, trained
// taken and then rewritten into a c.add and a c.j that ends on the stale
// taken end. Before the site runs again, its first window is put back into
// the micro-op cache from the window in front of it and its second window is
// taken out by a probe, so the decoder is woken at the second window and
// finds the c.j on the first halfword of the extra window.
// #tb: probe_on_store 1
// #tb: count_from @patched
// #tb: count_min SQ_PREDECODE 6
#include "harness.h"
#include "stale_extra.h"

#define ROUNDS 6
#define TRAIN 8
#define PATCHED 4
#define DELAY 60

  .text
  .globl test_main
test_main:
  li s1, ROUNDS
  li s2, 0
  li s5, 0
  li t3, 1
  li a4, 0
  li a5, 3
  la s4, site_end
  la s6, site_tail
  lhu a0, 0(s4)
  lhu a1, 2(s4)
  li a2, C_ADD
  li a3, C_J4
  j round

  .balign 64
round:
  // Put the branch back and train it taken
  sh a0, 0(s4)
  sh a1, 2(s4)
  fence.i
  li s3, TRAIN
1:
  call site
  addi s3, s3, -1
  bnez s3, 1b

  sh a2, 0(s4)
  sh a3, 2(s4)
  fence.i
patched:
  // Entered from the window in front, the site builds lines from its start
  // without a block that starts there, so the stale end stays in the BTB
  call site_warm

  // Storing a halfword of the extra window's line with its own value probes
  // that line. The probe also drops the lines of the window in front of it,
  // which is the site's second window, and keeps those of the first.
  lhu t0, 0(s6)
  sh t0, 0(s6)

  // The loop's exit is mispredicted, so the site is fetched only after the
  // store and its probe are done
  li t1, DELAY
2:
  addi t1, t1, -1
  bnez t1, 2b

  li s3, PATCHED
3:
  call site
  addi s3, s3, -1
  bnez s3, 3b
  addi s1, s1, -1
  bnez s1, round

  // Every trained pass took the branch, and every patched one, the warm one
  // included, ran the c.add
  li t0, ROUNDS * TRAIN
  bne s2, t0, 4f
  li t0, ROUNDS * (PATCHED + 1)
  bne s5, t0, 4f
  li t0, ROUNDS * (PATCHED + 1) * 3
  bne a4, t0, 4f
  PASS
4:
  FAIL(1)

  // 16 RVC adds in the window in front of the site, and 31 up to the last
  // halfword of its second window
  .balign 64
  .skip 32
site_warm:
  .rept 16
  c.addi a6, 1
  .endr
site:
  .rept 31
  c.addi a6, 1
  .endr
site_end:
  branch_over_nops
  .option push
  .option norvc
site_far:
  addi s2, s2, 1
  ret
  .option pop
site_tail:
  c.nop
