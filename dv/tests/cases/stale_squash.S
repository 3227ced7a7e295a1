// Stale taken ends on plain instructions in micro-op cache lines. Each
// stale target ends in an indirect jump whose target alternates, so that
// squashes of younger blocks come while U3 still holds the stale line.
// #tb: count_from @first_stale
// #tb: backpressure 30
#include "harness.h"
#include "site_alias.h"

#define ROUNDS 16
#define TRAIN 4

  .macro alu n
  .rept \n
  add s2, s2, s3
  .endr
  .endm

// A site: n instructions, then the end that S-mode takes to its far block
// and M-mode runs as an add, then N+1
  .macro site n, far, smode
  alu \n
  .if \smode
  bnez t3, \far
  .else
  add t4, t4, t3
  .endif
  addi s6, s6, 1
  alu 3
  ret
  .endm

// A far block: S-mode jumps through t2, whose target alternates, so the
// indirect predictor overrides the BTB's target
  .macro far smode
  .if \smode
  jr t2
  .else
  addi s9, s9, 1
  ret
  .endif
  .endm

  .macro sites smode
  .option push
  .option norvc
0:
  .org 0b + 128
  site 4, 20f, \smode
  .org 0b + 256
  site 7, 21f, \smode
  .org 0b + 384 + 12
  site 9, 22f, \smode
  .org 0b + 512
  site 12, 23f, \smode
  .org 0b + 640 + 8
  site 14, 24f, \smode
  .org 0b + 768
  site 20, 25f, \smode

  .balign 1024
20:
  far \smode
  .balign 64
21:
  far \smode
  .balign 64
22:
  far \smode
  .balign 64
23:
  far \smode
  .balign 64
24:
  far \smode
  .balign 64
25:
  far \smode
  .balign 64
  .if \smode
26:
  addi s7, s7, 1
  ret
27:
  addi s7, s7, 2
  ret
  .endif
  .option pop
  .endm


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

  call run_sites

  li s1, ROUNDS
round:
  train_in_smode
first_stale:
  call run_sites
  addi s1, s1, -1
  bnez s1, round

  li t0, 6 * (ROUNDS + 1)
  bne s6, t0, 1f
  bnez s9, 1f
  PASS
1:
  FAIL(1)

run_sites:
  addi sp, sp, -16
  sd ra, 0(sp)
  call site_page + 128
  call site_page + 256
  call site_page + 384 + 12
  call site_page + 512
  call site_page + 640 + 8
  call site_page + 768
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .balign 64
s_train:
  li s8, TRAIN
2:
  la t2, site_page + 1024 + 6 * 64
  andi t0, s8, 1
  beqz t0, 3f
  addi t2, t2, 8
3:
  call run_sites
  addi s8, s8, -1
  bnez s8, 2b
  ecall

  .balign 4096
site_page:
  sites 0
  .balign 4096
alt_page:
  sites 1
