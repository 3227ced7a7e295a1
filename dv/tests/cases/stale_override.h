// Sites whose old branch or jr a P3 override makes taken under ASID 2
#include "harness.h"
#include "site_alias.h"
#include "stale_paths.h"

#define PAGE0 0x10000000
#define PAGE1 0x10001000
#define ROUNDS 6
#define TRAIN 16
#define BIAS 3

// Entries, and the jr sites' two targets
  .equ SITE_A, (PAGE0 + 0x180)
  .equ SITE_B, (PAGE0 + 0x000)
  .equ SITE_C, (PAGE0 + 0x020)
  .equ SITE_D, (PAGE0 + 0xf80)
  .equ SITE_E, (PAGE1 + 0x360)
  .equ SITE_F, (PAGE1 + 0x800)
  .equ SITE_G, (PAGE0 + 0x400)
  .equ SITE_H, (PAGE0 + 0x900)
  .equ FAR_A, (PAGE1 + 0x540)
  .equ NEAR_A, (PAGE1 + 0x526)
  .equ FAR_B, (PAGE1 + 0x0c0)
  .equ NEAR_B, (PAGE1 + 0x0e0)
  .equ FAR_C, 0
  .equ NEAR_C, 0
  .equ FAR_D, 0
  .equ NEAR_D, 0
  .equ FAR_E, 0
  .equ NEAR_E, 0
  .equ FAR_F, 0
  .equ NEAR_F, 0
  .equ FAR_G, (PAGE0 + 0x880)
  .equ NEAR_G, (PAGE0 + 0x8a0)
  .equ FAR_H, 0
  .equ NEAR_H, 0

// A site's target, and other code at its VA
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

// Straight code in front of a site, the same in both spaces. It keeps the
// decoder about twenty cycles behind the predictor, so the site's block is
// read only after its override.
  .macro site_lead count=256
  .rept \count
  add a2, a2, a3
  .endr
  .endm

// The same, ending with t2 at the site's block plus 0xe
  .macro site_jump_lead
  site_lead 254
  auipc t2, 0
  addi t2, t2, 0x16
  .endm

// Every site under one space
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
  csrw satp, s10
  sfence.vma
  la a0, s_entry
  j enter_smode

s_entry:
  // Train every site once before the rounds. Without this pass the last
  // bnez site's first taken run after the switch is predicted not taken in
  // the first round, so no stale end is met there.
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

// The sites under ASID 1, on two pages in a row
  .balign 4096
old_page0:
  .org old_page0 + 0x000
  .rept 4
  add a2, a2, a3
  .endr
  jr t1
  .org old_page0 + 0x020
  .rept 3
  add a2, a2, a3
  .endr
  bnez a0, old_far_c
  site_tail
  .org old_page0 + 0x180
  add a2, a2, a3
  add a2, a2, a3
  rvc c.nop
  rvc c.jr t1
  .org old_page0 + 0x400
  site_lead
  add a2, a2, a3
  add a2, a2, a3
  rvc c.nop
  jr t1
  .org old_page0 + 0x880
  far_end
  .org old_page0 + 0x8a0
  site_tail
  .org old_page0 + 0x900
  site_jump_lead
  .rept 3
  add a2, a2, a3
  .endr
  bnez a0, old_far_h
  site_tail
  .org old_page0 + 0xd40
old_far_h:
  far_end
  .org old_page0 + 0xea0
old_far_c:
  far_end
  .org old_page0 + 0xf80
  rvc c.add a4, a5
  bnez a0, old_far_d
  site_tail
  .org old_page0 + 0xfc0
old_far_d:
  far_end
  .org old_page0 + 0x10c0
  far_end
  .org old_page0 + 0x10e0
  site_tail
  .org old_page0 + 0x1360
  .rept 6
  add a2, a2, a3
  .endr
  rvc c.add a4, a5
  bnez a0, old_far_e
  site_tail
  .org old_page0 + 0x13c0
old_far_e:
  far_end
  .org old_page0 + 0x1526
  site_tail
  .org old_page0 + 0x1540
  far_end
  .org old_page0 + 0x1800
  site_lead
  rvc c.nop
  add a2, a2, a3
  bnez a0, old_far_f
  site_tail
  .org old_page0 + 0x1c40
old_far_f:
  far_end

// The same VAs under ASID 2, with a plain instruction on each stale end and
// other code at the old targets
  .balign 4096
new_page0:
  .org new_page0 + 0x000
  .rept 4
  add a2, a2, a3
  .endr
  xor a2, a2, a4
  site_tail
  .org new_page0 + 0x020
  .rept 3
  add a2, a2, a3
  .endr
  sub a2, a2, a4
  site_tail
  .org new_page0 + 0x180
  add a2, a2, a3
  add a2, a2, a3
  rvc c.nop
  rvc c.li a2, 5
  site_tail
  // Six lanes up to the c.bnez fill one decode group, so the add that runs
  // past the stale end comes in the next group
  .org new_page0 + 0x400
  site_lead
  rvc c.li a5, 0
  .rept 4
  rvc c.nop
  .endr
  rvc c.bnez a5, 1f
  add a2, a2, a4
1:
  site_tail
  .org new_page0 + 0x880
  far_other
  .org new_page0 + 0x8a0
  far_other
  // The same for the jr, whose target is the add right behind it, so that
  // the back end never redirects there
  .org new_page0 + 0x900
  site_jump_lead
  rvc c.addi s6, 1
  .rept 4
  rvc c.nop
  .endr
  jr t2
  add a2, a2, a4
  ret
  .org new_page0 + 0xd40
  far_other
  .org new_page0 + 0xea0
  far_other
  .org new_page0 + 0xf80
  rvc c.add a4, a5
  xor a2, a2, a4
  site_tail
  .org new_page0 + 0xfc0
  far_other
  .org new_page0 + 0x10c0
  far_other
  .org new_page0 + 0x10e0
  far_other
  .org new_page0 + 0x1360
  .rept 6
  add a2, a2, a3
  .endr
  rvc c.add a4, a5
  xor a2, a2, a4
  site_tail
  .org new_page0 + 0x13c0
  far_other
  .org new_page0 + 0x1526
  far_other
  .org new_page0 + 0x1540
  far_other
  .org new_page0 + 0x1800
  site_lead
  rvc c.nop
  rvc c.addiw a2, 1
  addi a2, a2, 1
  add a2, a2, a4
  site_tail
  .org new_page0 + 0x1c40
  far_other
  .balign 4096
  .option pop
