// Fusion pairs at random offsets against windows, block starts and page ends

#define SEGMENTS 240
#define PASSES 3

  // The assembler draws the layout, one fixed program per seed
  .set rnd, LAYOUT_SEED

  .macro next_rnd
  .set rnd, (rnd * 1103515245 + 12345) & 0x7fffffff
  .endm

  .macro c16 insn:vararg
  .option push
  .option rvc
  \insn
  .option pop
  .endm

// One filler instruction of either length, never a fusion head
  .macro filler_one
  next_rnd
  .if ((rnd >> 12) & 7) == 0
  c16 c.add s2, s3
  .elseif ((rnd >> 12) & 7) == 1
  c16 c.xor a4, a5
  .elseif ((rnd >> 12) & 7) == 2
  c16 c.addi s4, 3
  .elseif ((rnd >> 12) & 7) == 3
  c16 c.mv s5, s2
  .elseif ((rnd >> 12) & 7) == 4
  xor s2, s2, s5
  .elseif ((rnd >> 12) & 7) == 5
  addi s3, s3, 7
  .elseif ((rnd >> 12) & 7) == 6
  or s4, s4, s3
  .else
  sub s5, s5, s4
  .endif
  .endm

  .macro filler n
  .rept \n
  filler_one
  .endr
  .endm

// One pair of the fusion table with each length of A and B, or a near miss
  .macro pair
  next_rnd
  .set kind, (rnd >> 10) % 18
  .if kind == 0
  lui a0, 0x12345
  addi a0, a0, -5
  .elseif kind == 1
  lui a0, 0x23456
  c16 c.addi a0, 9
  .elseif kind == 2
  c16 c.lui a0, 7
  c16 c.addi a0, -3
  .elseif kind == 3
  c16 c.lui a0, 9
  addi a0, a0, 0x123
  .elseif kind == 4
  lui a1, 0x34567
  addiw a1, a1, 0x7ff
  .elseif kind == 5
  lui a1, 0x45678
  c16 c.addiw a1, -1
  .elseif kind == 6
  c16 c.lui a1, 3
  c16 c.addiw a1, 5
  .elseif kind == 7
  auipc a2, 0x1
  addi a2, a2, -0x80
  .elseif kind == 8
  auipc a2, 0x2
  c16 c.addi a2, 4
  .elseif kind == 9
  slli a3, a4, 32
  srli a3, a3, 32
  .elseif kind == 10
  slli a3, a5, 32
  c16 c.srli a3, 32
  .elseif kind == 11
  c16 c.slli a3, 32
  c16 c.srli a3, 32
  .elseif kind == 12
  c16 c.slli a3, 32
  srli a3, a3, 32
  .elseif kind == 13
  call stress_leaf
  .elseif kind == 14
  tail 1f
1:
  .elseif kind == 15
  // Near miss: B writes another register
  lui a0, 0x11
  c16 c.addi a1, 1
  .elseif kind == 16
  // Taken jump over a few halfwords, so the next block starts anywhere
  next_rnd
  j 2f
  .rept (rnd >> 8) & 7
  c16 c.nop
  .endr
2:
  .else
  // Jump to a random distance before the end of a page
  next_rnd
  j 3f
  .balign 4096
  .skip 4096 - 2 * (1 + ((rnd >> 8) & 7))
3:
  .endif
  .endm

  .text
  .option norvc
  .globl test_main
test_main:
  li s1, PASSES
  li s2, 1
  li s3, 2
  li s4, 3
  li s5, 4
  li s6, 0

stress_pass:
  .rept SEGMENTS
  next_rnd
  filler (rnd >> 9) & 15
  pair
  .endr

  addi s1, s1, -1
  beqz s1, 4f
  la t0, stress_pass
  jr t0
4:
  PASS

stress_leaf:
  addi s6, s6, 1
  ret
