// A stale taken end on the first halfword of a lui that starts its block on
// a page's last halfword, with a cached loop head right after the lui. S-mode
// code at the same VA has a taken c.bnez there. In M-mode the site's line
// is probed and the loop then runs once from its head, so the decoder
// corrects the end without the lui's upper half while the micro-op cache
// holds a line entered after it.
// #tb: probe_on_store 1
// #tb: count_from @first_stale
// #tb: count_min SQ_PREDECODE 8
#include "harness.h"
#include "site_alias.h"

#define ROUNDS 8
#define TRAIN 4

// The site on a page end: the lui at 0xffe and the loop at 0x1002, or the
// S-mode copy of the first page with a taken c.bnez at 0xffe
  .macro site smode
  .option push
  .option norvc
  .skip 0xf00
1:
  addi s7, s7, 1
  ret
  .skip 0xffe - 0xf08
  .if \smode
  rvc c.bnez a5, 1b
  .else
  lui t5, 0x12345
site_loop_\smode:
  addi a5, a5, -1
  rvc c.bnez a5, site_loop_\smode
  addi s6, s6, 1
  ret
  .endif
  .option pop
  .endm

#define SITE (site_page + 0xffe)
#define LOOP (site_page + 0x1002)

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
  csrw satp, s10
  sfence.vma

  li s1, ROUNDS
round:
  train_in_smode

  // Probe the lui's line, let the probe land, then run the loop from its
  // head so that the micro-op cache holds a line entered at 0x1002
  la t0, site_page
  li t1, 0xfc0
  add t0, t0, t1
  lwu t1, 0(t0)
  sw t1, 0(t0)
  ecall
  li a5, 2
  call LOOP
  // Time for the loop's line to be written
  .rept 24
  add s2, s2, s3
  .endr

first_stale:
  li a5, 2
  call SITE

  addi s1, s1, -1
  bnez s1, round

  // M-mode left the loop twice a round, S-mode took TRAIN branches a round
  li t0, ROUNDS * 2
  bne s6, t0, 1f
  li t0, ROUNDS * TRAIN
  bne s7, t0, 1f
  PASS
1:
  FAIL(1)

  .balign 64
s_train:
  li a5, 1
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
  .balign 4096
