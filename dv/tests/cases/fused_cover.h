// Fused pairs that wholly cover blocks of their own. S-mode code at the
// same VA trains short blocks on 16-bit branches, and M-mode code there is
// a fused pair. Eight sites of one kind: four run from the micro-op cache,
// four are probed first so that the decoder meets them. Kinds:
//   1  lui and addi, a block end after the lui, two blocks inside the addi
//   2  lui and addi, a block end inside the lui, three blocks covered
//   3  auipc and jalr (a call through t1), ends as in kind 1
//      The S-mode branch on the jalr's last halfword goes to the call's
//      target and is trained taken, so that the predicted path leaves the
//      covered blocks where the call goes.
//   4  c.lui and addi, a block end after the c.lui, two blocks in the addi
//   5  auipc and jalr to the next instruction, with the S-mode branches
//      of kind 3, so the predicted target is wrong and the committed path
//      goes on sequentially
#define ROUNDS 8
#define QUIET 8

#if KIND == 2
#define BRANCHES 4
#else
#define BRANCHES 3
#endif
#if KIND == 3
#define CALLS 1
#define TAKEN_PASSES (4 + QUIET)
#elif KIND == 5
#define CALLS 0
#define TAKEN_PASSES (4 + QUIET)
#else
#define CALLS 0
#define TAKEN_PASSES BRANCHES
#endif

// Pair bytes: M-mode has the pair, S-mode the branches that cut it into
// blocks (branch k tests a(2+k), and every branch goes to 9f)
  .macro body kind, smode
  .if \smode
  .option rvc
  .if \kind == 1
  c.nop
  c.bnez a2, 9f
  c.bnez a3, 9f
  c.bnez a4, 9f
  .elseif \kind == 3 || \kind == 5
  c.nop
  c.bnez a2, 9f
  c.bnez a3, 9f
  c.bnez a4, 8f
  .elseif \kind == 2
  c.bnez a2, 9f
  c.bnez a3, 9f
  c.bnez a4, 9f
  c.bnez a5, 9f
  .else
  c.bnez a2, 9f
  c.bnez a3, 9f
  c.bnez a4, 9f
  .endif
  .option norvc
  .else
  .if \kind == 1 || \kind == 2
  lui t0, 0x12345
  addi t0, t0, 0x678
  .elseif \kind == 3
7:
  auipc t1, %pcrel_hi(8f)
  jalr t1, %pcrel_lo(7b)(t1)
  .elseif \kind == 5
7:
  auipc t1, %pcrel_hi(6f)
  jalr t1, %pcrel_lo(7b)(t1)
  .else
  .option rvc
  c.lui t0, 1
  .option norvc
  addi t0, t0, 0x23
  .endif
  .endif
  .endm

// A site: its entry 4 bytes into a window, so the pair lies in one window
  .macro site kind, smode
  add s2, s2, s3
  body \kind, \smode
6:
  addi s6, s6, 1
  ret
9:
  addi s7, s7, 1
  ret
8:
  .if \smode && (\kind == 3 || \kind == 5)
  addi s7, s7, 1
  ret
  .else
  addi s5, s5, 1
  jr t1
  .endif
  .endm

  .macro sites smode
  .option push
  .option norvc
0:
  .org 0b + 4
  site KIND, \smode
  .org 0b + 256 + 4
  site KIND, \smode
  .org 0b + 512 + 4
  site KIND, \smode
  .org 0b + 768 + 4
  site KIND, \smode
  .org 0b + 1024 + 4
  site KIND, \smode
  .org 0b + 1280 + 4
  site KIND, \smode
  .org 0b + 1536 + 4
  site KIND, \smode
  .org 0b + 1792 + 4
  site KIND, \smode
  .option pop
  .endm

  .text
  .globl test_main
test_main:
  li s2, 1
  li s3, 2
  li s5, 0
  li s6, 0
  li s7, 0
  csrr s11, mtvec

  // Identity map for S-mode, except that the site page shows its S copy
  la a0, root_table
  li a1, 0
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 9
  call map_image
  mv s10, a0
  la a0, root_table
  la a1, site_page
  la a2, alt_page
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  csrw satp, s10
  sfence.vma

  // M-mode lines of every site
  call run_sites

  li s1, ROUNDS
round:
  la t0, m_return
  csrw mtvec, t0
  la a0, s_train
  j enter_smode

  .balign 4
m_return:
  csrw mtvec, s11

  // Probe the second copy of each kind, so that the decoder meets it
  li t2, 4
  la t0, site_page + 1024 + 4
1:
  lwu t1, 0(t0)
  sw t1, 0(t0)
  addi t0, t0, 256
  addi t2, t2, -1
  bnez t2, 1b
  ecall

  call run_sites
  call run_sites
  addi s1, s1, -1
  bnez s1, round

  // Each S-mode round takes every branch once and falls through in the
  // other passes (kinds 3 and 5 take their last branch from then on), and
  // M-mode
  // runs every site 1 + 2 * ROUNDS times
  li t0, 8 * TAKEN_PASSES * ROUNDS
  bne s7, t0, 2f
  li t0, 8 * (QUIET + 4 - TAKEN_PASSES) * ROUNDS + 8 * (1 + 2 * ROUNDS)
  bne s6, t0, 2f
  li t0, CALLS * 8 * (1 + 2 * ROUNDS)
  bne s5, t0, 2f
  PASS
2:
  FAIL(1)

run_sites:
  addi sp, sp, -16
  sd ra, 0(sp)
  call site_page + 4
  call site_page + 256 + 4
  call site_page + 512 + 4
  call site_page + 768 + 4
  call site_page + 1024 + 4
  call site_page + 1280 + 4
  call site_page + 1536 + 4
  call site_page + 1792 + 4
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  // Branch k taken in pass k allocates the block that starts at it, then
  // QUIET passes with every branch not taken train the directions
  .balign 64
s_train:
  li s8, 0
3:
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li t0, 0
  bne s8, t0, 4f
  li a2, 1
4:
  li t0, 1
  bne s8, t0, 4f
  li a3, 1
4:
  li t0, 2
  bne s8, t0, 4f
  li a4, 1
4:
  li t0, 3
  bne s8, t0, 4f
  li a5, 1
4:
#if KIND == 3 || KIND == 5
  li t0, 2
  blt s8, t0, 4f
  li a4, 1
4:
#endif
  call run_sites
  addi s8, s8, 1
  li t0, 4 + QUIET
  bne s8, t0, 3b
  ecall

  .balign 4096
site_page:
  sites 0
  .balign 4096
alt_page:
  sites 1
