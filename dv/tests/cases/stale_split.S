// P3 overrides that make a stale 32-bit branch not taken where its first
// halfword is no instruction start. Under ASID 1 the bnez at 0x10001306 and
// the one at 0x100012b8 are taken on one path in and not taken on the other
// (stale_paths.h), and a few runs on the taken path leave the fast direction
// taken. Under ASID 2 a lui at 0x10001304 and an add at 0x10001308 cover the
// first, and a fused slli and srli from 0x100012b6 the second, and the sites
// are run on the not-taken path, where TAGE still says not taken.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 12
#include "harness.h"
#include "site_alias.h"
#include "stale_paths.h"

#define PAGE1 0x10001000
#define ROUNDS 6
#define TRAIN 16
#define BIAS 2

  .equ SITE_F, (PAGE1 + 0x300)
  .equ SITE_G, (PAGE1 + 0x2a0)

  .macro site_tail
  addi s6, s6, 1
  ret
  .endm

  .macro far_end
  addi s7, s7, 1
  ret
  .endm

  .macro each_site step
  .irp site, F, G
  li s3, SITE_\site
  \step
  .endr
  .endm

  .macro train_step
  train_site TRAIN, path_taken, BIAS, path_taken, path_fall, path_fall
  .endm

  .macro visit_step
  call path_fall
  call path_taken
  call path_fall
  .endm

  .text
  .globl test_main
test_main:
  map_two_spaces
  map_alias PAGE1, old_page, new_page
  csrw satp, s10
  sfence.vma
  la a0, s_entry
  j enter_smode

s_entry:
  li s6, 0
  li s7, 0
  li s1, ROUNDS
round:
  csrw satp, s10
  each_site train_step
  csrw satp, s11
switched:
  each_site visit_step
  addi s1, s1, -1
  bnez s1, round

  // The taken runs of ASID 1 reached the targets, all others the tails
  li t0, ROUNDS * 2 * (2 * TRAIN + 3)
  bne s6, t0, 1f
  li t0, ROUNDS * 2 * (TRAIN + BIAS)
  bne s7, t0, 1f
  PASS
1:
  FAIL(1)

  .balign 64
path_taken:
  path_taken_body
  .balign 64
path_fall:
  path_fall_body

  .option push
  .option norvc
  .balign 4096
old_page:
  .org old_page + 0x2a0
  .rept 5
  add a2, a2, a3
  .endr
  rvc c.add a4, a5
  rvc c.add a4, a5
  bnez a0, old_far_g
  site_tail
  .org old_page + 0x2e0
old_far_g:
  far_end
  .org old_page + 0x300
  add a2, a2, a3
  rvc c.add a4, a5
  bnez a0, old_far_f
  site_tail
  .org old_page + 0x340
old_far_f:
  far_end

  .balign 4096
new_page:
  .org new_page + 0x2a0
  .rept 5
  add a2, a2, a3
  .endr
  rvc c.add a4, a5
  slli a2, a3, 32
  srli a2, a2, 32
  site_tail
  .org new_page + 0x2e0
  far_end
  .org new_page + 0x300
  add a2, a2, a3
  lui a2, 5
  add a3, a3, a4
  site_tail
  .org new_page + 0x340
  far_end
  .balign 4096
  .option pop
