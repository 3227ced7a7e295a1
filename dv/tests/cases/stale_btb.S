// A trained conditional branch and a trained indirect jump rewritten into
// adds, so the stale predictor entries end blocks on non-branches while
// TAGE and ITTAGE still vote for the old branch: first on the decoder path
// right after fence.i, then from the micro-op cache lines built by that run
// #tb: count_from @patched
// #tb: count_min SQ_PREDECODE 1
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s2, 0
  li s3, 0
  li s4, 0

  // Train both sites, the indirect one on two targets that follow the
  // parity branch ahead of it
  li s1, 64
1:
  call site_cond
  andi a0, s1, 1
  call site_ind
  addi s1, s1, -1
  bnez s1, 1b

  la t0, stale_cond
  lw t1, add_template
  sw t1, 0(t0)
  la t0, stale_ind
  sw t1, 0(t0)
  fence.i
patched:
  call site_cond
  li a0, 1
  call site_ind

  // Again, with the lines in the micro-op cache
  li s1, 12
2:
  call site_cond
  andi a0, s1, 1
  call site_ind
  addi s1, s1, -1
  bnez s1, 2b

  // 13 rewritten passes through each site, 64 trained passes
  li t0, 26
  bne s2, t0, 3f
  PASS
3:
  FAIL(1)

  .option push
  .option norvc
  .balign 64
site_cond:
  li t3, 1
stale_cond:
  bnez t3, 4f
  addi s2, s2, 1
4:
  addi s3, s3, 1
  ret

  .balign 64
site_ind:
  la t1, target0
  beqz a0, 5f
  la t1, target1
5:
stale_ind:
  jr t1
  addi s2, s2, 1
  ret
target0:
  addi s4, s4, 1
  ret
target1:
  addi s4, s4, 2
  ret

  .balign 8
add_template:
  add t4, t4, t3
  .option pop
