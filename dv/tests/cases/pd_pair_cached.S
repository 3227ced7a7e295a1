// A stale taken end on a lui whose addi is a cached loop head in the same
// window. S-mode code at the same VA ends the block at the lui's end with a
// taken c.bnez. In M-mode the site's line is probed and the loop then runs
// once from its head, so the decoder corrects the end at the lui while the
// micro-op cache holds a line entered at the addi.
// #tb: probe_on_store 1
// #tb: count_from @first_stale
// #tb: count_min SQ_PREDECODE 8
#include "harness.h"
#include "site_alias.h"

#define ROUNDS 8
#define TRAIN 4

// The site: a window from 0x40 with the lui at 0x48 and the loop at 0x4c,
// or the S-mode copy with a taken c.bnez at 0x4a
  .macro site smode
  .option push
  .option norvc
  .skip 0x40
  add s2, s2, s3
  add s2, s2, s3
  .if \smode
  rvc c.nop
  rvc c.bnez a5, 1f
  .else
  lui a5, 1
  .endif
site_loop_\smode:
  addi a5, a5, -1024
  rvc c.bnez a5, site_loop_\smode
  addi s6, s6, 1
  ret
1:
  addi s7, s7, 1
  ret
  .option pop
  .endm

#define SITE (site_page + 0x40)
#define LOOP (site_page + 0x4c)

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

  // Probe the site's line, let the probe land, then run the loop from its
  // head so that the micro-op cache holds a line entered at 0x4c
  la t0, site_page
  lwu t1, 0x40(t0)
  sw t1, 0x40(t0)
  ecall
  li a5, 2048
  call LOOP
  // Time for the loop's line to be written
  .rept 24
  add s2, s2, s3
  .endr

first_stale:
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
