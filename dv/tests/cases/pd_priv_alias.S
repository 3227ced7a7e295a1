// Stale taken ends that S-mode code trains and M-mode code meets at the same
// VA, on the micro-op cache path and on the decoder path
// #tb: probe_on_store 1
// #tb: count_from @first_stale
// #tb: count_min SQ_PREDECODE 24
#include "harness.h"
#include "site_alias.h"

#define ROUNDS 12
#define TRAIN 4

// 32-bit ALU filler of n instructions on s2 to s5
  .macro alu n
  .rept \n
  add s2, s2, s3
  .endr
  .endm

// One page of sites. The S-mode copy takes a branch at each site's end,
// the M-mode copy has an add there, so the predictor trained in S-mode
// ends M-mode blocks on the add. Site A has the add inside its first
// line, site C as the last instruction of a full line, so that N+1 starts
// a line of its own, and site B is probed before each M-mode run.
  .macro sites smode
  .option push
  .option norvc
  .skip 64
1:
  alu 4
  .if \smode
  bnez t3, 4f
  .else
  add t4, t4, t3
  .endif
  addi s6, s6, 1
  alu 3
  ret

  .balign 256
  .skip 8
2:
  alu 4
  .if \smode
  bnez t3, 5f
  .else
  add t4, t4, t3
  .endif
  addi s6, s6, 1
  alu 3
  ret

  .balign 256
  .skip 4
3:
  alu 7
  .if \smode
  bnez t3, 6f
  .else
  add t4, t4, t3
  .endif
  addi s6, s6, 1
  alu 9
  ret

  // Taken targets: S-mode counts in s7, and M-mode never gets here on the
  // committed path
  .balign 256
4:
  .if \smode
  addi s7, s7, 1
  .else
  addi s9, s9, 1
  .endif
  ret
5:
  .if \smode
  addi s7, s7, 1
  .else
  addi s9, s9, 1
  .endif
  ret
6:
  .if \smode
  addi s7, s7, 1
  .else
  addi s9, s9, 1
  .endif
  ret
  .option pop
  .endm

#define SITE_A (site_page + 64)
#define SITE_B (site_page + 256 + 8)
#define SITE_C (site_page + 512 + 4)
#define SITE_B_END (SITE_B + 16)

  .text
  .globl test_main
test_main:
  li s2, 1
  li s3, 2
  li s6, 0
  li s7, 0
  li s9, 0
  li t3, 1
  csrr s11, mtvec

  map_site_alias
  csrw satp, s10
  sfence.vma

  // M-mode lines of every site before anything is trained
  call SITE_A
  call SITE_B
  call SITE_C

  li s1, ROUNDS
round:
  train_in_smode

  // Probe site B's line, and let the probe land before the calls
  la t0, SITE_B_END
  lwu t1, 0(t0)
  sw t1, 0(t0)
  ecall

first_stale:
  call SITE_A
  call SITE_B
  call SITE_C
  call SITE_A
  call SITE_C

  addi s1, s1, -1
  bnez s1, round

  // M-mode ran N+1 of each site 3 times before the rounds and 5 in each
  // round, S-mode took TRAIN branches at each site in each round
  li t0, 3 + ROUNDS * 5
  bne s6, t0, 1f
  li t0, ROUNDS * TRAIN * 3
  bne s7, t0, 1f
  bnez s9, 1f
  PASS
1:
  FAIL(1)

  .balign 64
s_train:
  li s8, TRAIN
2:
  call SITE_A
  call SITE_B
  call SITE_C
  addi s8, s8, -1
  bnez s8, 2b
  ecall

  .balign 4096
site_page:
  sites 0
  .balign 4096
alt_page:
  sites 1
