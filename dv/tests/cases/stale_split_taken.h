// Sites whose old branch or jr a P3 override makes taken under ASID 2, where
// the old branch's first halfword is no instruction start of the new code
#include "harness.h"
#include "site_alias.h"
#include "stale_paths.h"

#define PAGE0 0x10000000
#define PAGE1 0x10001000
#define PAGE2 0x10002000
#define ROUNDS 3
#define TRAIN 16
#define BIAS 3

// The program cannot choose the cycle of the override, so the sites of a
// kind reach the decoder at different distances behind it. Site i starts at
// B = page + SITE_STEP * i, and its body at B + 0x62 (kind P) or B + 0x60
// (kinds Q and R). Site 0 is entered at its body, which is then the first
// block after the back end's TARGET redirect. Site i > 0 is entered at B and
// runs the i-th count of PRELUDE_COUNTS in adds and a jump to the body, or 24
// adds into it. The old branches of a page share their targets at
// page + 0xe00 and page + 0xe40.
#ifndef SITE_STEP
#define SITE_STEP 0x80
#define PRELUDE_COUNTS 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24
#endif
  .equ SITE_P0, (PAGE1 + 0x62)
  .equ SITE_Q0, (PAGE2 + 0x60)
  .equ SITE_R0, (PAGE0 + 0x60)
  .irp i, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25
  .equ SITE_P\i, (PAGE1 + SITE_STEP * \i)
  .equ SITE_Q\i, (PAGE2 + SITE_STEP * \i)
  .equ SITE_R\i, (PAGE0 + SITE_STEP * \i)
  .endr
  .irp i, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25
  .equ FAR_P\i, 0
  .equ NEAR_P\i, 0
  .equ FAR_Q\i, (PAGE2 + 0xe00)
  .equ NEAR_Q\i, (PAGE2 + 0xe40)
  .equ FAR_R\i, 0
  .equ NEAR_R\i, 0
  .endr

  .macro far_end
  addi s7, s7, 1
  ret
  .endm
  .macro far_other
  addi s8, s8, 1
  ret
  .endm

  .macro site_tail
  addi s6, s6, 1
  ret
  .endm

// The sites that the program names in OVERRIDE_SITES, SITE_COUNT of them
  .macro each_site step
  .irp site, OVERRIDE_SITES
  li s3, SITE_\site
  li s4, FAR_\site
  li s5, NEAR_\site
  \step
  .endr
  .endm

  .macro train_step
  train_site TRAIN, path_fall, BIAS, path_taken, path_fall
  .endm

  .macro visit_step
  call path_taken
  call path_fall
  call path_taken
  .endm

  .text
  .globl test_main
test_main:
  map_two_spaces
  map_alias PAGE0, old_page0, new_page0
  map_alias PAGE1, old_page0 + 0x1000, new_page0 + 0x1000
  map_alias PAGE2, old_page0 + 0x2000, new_page0 + 0x2000
  csrw satp, s10
  sfence.vma
  la a0, s_entry
  j enter_smode

s_entry:
  // a1 stays zero for the c.bnez of the Q sites. The sites are trained once
  // before the rounds, as in the other override programs.
  li a1, 0
  csrw satp, s10
  each_site train_step
  li s6, 0
  li s7, 0
  li s8, 0
  li s1, ROUNDS
round:
  csrw satp, s10
  each_site train_step
  csrw satp, s11
switched:
  each_site visit_step
  addi s1, s1, -1
  bnez s1, round

  // Every run but the taken ones of ASID 1 went through a site's tail
  li t0, ROUNDS * SITE_COUNT * (TRAIN + BIAS + 3)
  bne s6, t0, 1f
  li t0, ROUNDS * SITE_COUNT * TRAIN
  bne s7, t0, 1f
  bnez s8, 1f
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

// Adds from the site base, then a jump to the body or, for 24 adds, a
// fall into it (with a c.add in front of a body at B + 0x62)
  .macro prelude base, count, body
  .org (\base)
  .rept \count
  add a2, a2, a3
  .endr
  .if \count == 24
  .if (\body) - (\base) - 0x60
  rvc c.add a4, a5
  .endif
  .else
  j \body
  .endif
  .endm

// Kind P. ASID 1: a bnez at B + 0x66. ASID 2: a c.addiw at B + 0x62, an addi
// from B + 0x64 that holds the bnez's first halfword, and an xor at B + 0x68
// on its last one.
  .macro old_p base, far
  .org (\base) + 0x62
  rvc c.add a4, a5
  rvc c.add a4, a5
  bnez a0, \far
  site_tail
  .endm
  .macro new_p base, far
  .org (\base) + 0x62
  rvc c.addiw a2, 1
  addi a2, a2, 3
  xor a2, a2, a4
  site_tail
  .endm

// Kind Q. ASID 1: a jr at B + 0x64. ASID 2: a c.bnez there that is never
// taken and an xor at B + 0x66 on the jr's last halfword.
  .macro old_q base, far
  .org (\base) + 0x60
  rvc c.add a4, a5
  rvc c.add a4, a5
  jr t1
  .endm
  .macro new_q base, far
  .org (\base) + 0x60
  rvc c.add a4, a5
  rvc c.add a4, a5
  rvc c.bnez a1, . + 6
  xor a2, a2, a4
  site_tail
  .endm

// Kind R. ASID 1: a bnez at B + 0x6e. ASID 2: a jalr at B + 0x6c, whose
// upper half holds the bnez's first halfword, to an xor at B + 0x70 on its
// last one. The auipc and the addi that form the jalr's target have a c.add
// between them, so they do not fuse.
  .macro old_r base, far
  .org (\base) + 0x60
  .rept 3
  add a2, a2, a3
  .endr
  rvc c.add a4, a5
  bnez a0, \far
  site_tail
  .endm
  .macro new_r base, far
  .org (\base) + 0x60
  auipc t2, 0
  rvc c.add a4, a5
  addi t2, t2, 0x10
  rvc c.add a4, a5
  jalr zero, 0(t2)
  xor a2, a2, a4
  site_tail
  .endm

// One kind's sites and the shared targets on one page. The old page's far
// target counts taken runs, its near one falls back to the tail, and the new
// page has other code at both.
  .macro kind_page make, page, body, far, near
  \make \page, \page+0xe00
  .set site_base, SITE_STEP
  .irp count, PRELUDE_COUNTS
  prelude \page+site_base, \count, \page+site_base+\body
  \make \page+site_base, \page+0xe00
  .set site_base, site_base + SITE_STEP
  .endr
  .org (\page) + 0xe00
  \far
  .org (\page) + 0xe40
  \near
  .endm

// The sites under ASID 1, on three pages in a row
  .balign 4096
old_page0:
  kind_page old_r, old_page0, 0x60, far_end, site_tail
  kind_page old_p, old_page0+0x1000, 0x62, far_end, site_tail
  kind_page old_q, old_page0+0x2000, 0x60, far_end, site_tail

// The same VAs under ASID 2
  .balign 4096
new_page0:
  kind_page new_r, new_page0, 0x60, far_other, far_other
  kind_page new_p, new_page0+0x1000, 0x62, far_other, far_other
  kind_page new_q, new_page0+0x2000, 0x60, far_other, far_other
  .balign 4096
  .option pop
