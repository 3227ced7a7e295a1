// A lui held at a stale taken end while the micro-op cache serves the block
// after it. S-mode code at the same VA ends the block at the lui's end with
// a taken c.bnez. In M-mode the lui's line and the line after the cached
// one are probed before each run, so the decoder corrects the end, the
// cache serves the next block and the decoder resumes after it.
// #tb: probe_on_store 1
// #tb: count_from @first_stale
// #tb: count_min SQ_PREDECODE 8
#include "harness.h"
#include "site_alias.h"

#define ROUNDS 8
#define TRAIN 4

// 32-bit ALU filler of n instructions on s2 and s3
  .macro alu n
  .rept \n
  add s2, s2, s3
  .endr
  .endm

// The site: a block from 0x20 to the line end at 0x40, two lines of ALU
// code from 0x40 and the return in the line at 0x80
  .macro site smode
  .option push
  .option norvc
  .skip 0x20
  alu 7
  .if \smode
  rvc c.nop
  rvc c.bnez a5, 1f
  .else
  lui t5, 0x12345
  .endif
  alu 16
  addi s6, s6, 1
  ret
1:
  addi s7, s7, 1
  ret
  .option pop
  .endm

#define SITE (site_page + 0x20)
#define CACHED (site_page + 0x40)

  .text
  .globl test_main
test_main:
  li s2, 1
  li s3, 2
  li s6, 0
  li s7, 0
  li a5, 1
  csrr s11, mtvec

  map_site_alias
  li a5, 1
  csrw satp, s10
  sfence.vma

  li s1, ROUNDS
round:
  train_in_smode

  // Lines from 0x40 enter the micro-op cache, then the lines on either
  // side are probed, and the probes land before the call
  call CACHED
  la t0, site_page
  lwu t1, 0(t0)
  sw t1, 0(t0)
  lwu t1, 0x80(t0)
  sw t1, 0x80(t0)
  ecall

first_stale:
  call SITE

  addi s1, s1, -1
  bnez s1, round

  // M-mode passed the line at 0x40 twice a round, S-mode took TRAIN
  // branches a round
  li t0, ROUNDS * 2
  bne s6, t0, 1f
  li t0, ROUNDS * TRAIN
  bne s7, t0, 1f
  PASS
1:
  FAIL(1)

  .balign 64
s_train:
  li s8, TRAIN
2:
  call SITE
  addi s8, s8, -1
  bnez s8, 2b
  ecall

  .balign 4096
site_page:
  site 0
  .balign 4096
alt_page:
  site 1
