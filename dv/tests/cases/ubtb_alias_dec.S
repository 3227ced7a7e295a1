// Micro-BTB and BTB that disagree on the end of a block read by the bypass
// read, with the micro-op cache off so that every block goes through the decoder
// #tb: uoc_enable 0
#include "harness.h"

// Each site S has a partner at S + 0x200020. The partner's VA[21] and VA[5]
// are both flipped, so the two share a micro-BTB tag (VA[16:1] ^ VA[32:17] ^
// VA[47:33]) but not a BTB set. Whichever of the pair committed last leaves
// its end in the shared micro-BTB entry, and the other one then starts with
// the wrong end in P0 and its own end from the BTB in P1. A site ends at a
// beq at S+4 that is taken once in eight calls, so the BTB holds that end.
// Its micro-BTB end at S+12 is an add (site_add), a conditional branch that
// is never taken (site_bne), or a jump to another target (site_jump).

#define SEED 0x4d21
#define TAPS 0xb400
#define ROUNDS 150

  .text
  .globl test_main
test_main:
  li s0, SEED
  li t1, TAPS
  li s1, ROUNDS
  li s2, 0
  li s3, 0
  li t6, 0

  // Partners, own sites and random entries through a register
round:
  andi t5, s0, 7
  srli s0, s0, 1
  andi t0, s0, 1
  beqz t0, 1f
  xor s0, s0, t1
1:
  call partner_add
  call partner_add
  call site_add
  call partner_bne
  call partner_bne
  call site_bne
  call partner_jump
  call partner_jump
  call site_jump

  // The random pick of four targets mostly misses the target predictor, so
  // the site is also entered from a back-end redirect with the decoder empty
  andi t0, s0, 6
  la t2, entry_table
  add t2, t2, t0
  add t2, t2, t0
  add t2, t2, t0
  add t2, t2, t0
  ld t2, 0(t2)
  jalr t2
  addi s1, s1, -1
  bnez s1, round

  // Every call counts once
  li t0, ROUNDS * 10
  bne s2, t0, 2f
  PASS
2:
  FAIL(1)

  .option push
  .option norvc

  .balign 64
site_add:
  addi s3, s3, 1
  beq t5, zero, add_taken
  addi s2, s2, 1
  add s3, s3, t6
  addi s3, s3, 2
  ret
add_taken:
  addi s2, s2, 1
  addi s3, s3, 3
  ret

  .balign 64
site_bne:
  addi s3, s3, 1
  beq t5, zero, bne_taken
  addi s2, s2, 1
  bne s3, s3, bne_never
  addi s3, s3, 2
  ret
bne_taken:
  addi s2, s2, 1
bne_never:
  addi s3, s3, 3
  ret

  .balign 64
site_jump:
  addi s3, s3, 1
  beq t5, zero, jump_taken
  addi s2, s2, 1
  j jump_next
  addi s3, s3, 7
jump_next:
  addi s3, s3, 2
  ret
jump_taken:
  addi s2, s2, 1
  addi s3, s3, 3
  ret

  .balign 8
entry_table:
  .dword site_add
  .dword site_bne
  .dword site_jump
  .dword partner_add

  // Partners: three instructions and a taken jump at S+12, so the shared
  // micro-BTB entry ends there and is taken
  .org site_add + 0x200020
partner_add:
  addi s2, s2, 1
  addi s3, s3, 1
  addi s3, s3, 1
  j partner_add_next
  addi s3, s3, 5
partner_add_next:
  ret

  .org site_bne + 0x200020
partner_bne:
  addi s2, s2, 1
  addi s3, s3, 1
  addi s3, s3, 1
  j partner_bne_next
  addi s3, s3, 5
partner_bne_next:
  ret

  .org site_jump + 0x200020
partner_jump:
  addi s2, s2, 1
  addi s3, s3, 1
  addi s3, s3, 1
  j partner_jump_next
  addi s3, s3, 5
  addi s3, s3, 5
partner_jump_next:
  ret

  .option pop
