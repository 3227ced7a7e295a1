// Resident loops whose taken ends are fused auipc jumps with a 16-bit jalr
// #tb: measure_loop @loop1_head @loop1_end
// #tb: min_rate 7.5
#include "harness.h"

// 32-bit ALU filler of n instructions on s2 to s9
  .macro alu n
  .if \n >= 8
  add s2, s2, s3
  xor s3, s3, s4
  or s4, s4, s5
  and s5, s5, s6
  sub s6, s6, s7
  addi s7, s7, 3
  xori s8, s8, 5
  sltu s9, s9, s2
  alu (\n - 8)
  .else
  .if \n >= 1
  add s2, s2, s3
  .endif
  .if \n >= 2
  xor s3, s3, s4
  .endif
  .if \n >= 3
  or s4, s4, s5
  .endif
  .if \n >= 4
  and s5, s5, s6
  .endif
  .if \n >= 5
  sub s6, s6, s7
  .endif
  .if \n >= 6
  addi s7, s7, 3
  .endif
  .if \n >= 7
  xori s8, s8, 5
  .endif
  .endif
  .endm

  .macro c16 insn:vararg
  .option push
  .option rvc
  \insn
  .option pop
  .endm

  .text
  .globl test_main
test_main:
  li s0, 151
  li s1, 41
  li s10, 8
  li s11, 0
  li s2, 1
  li s3, 2
  li s4, 3
  li s5, 4
  li s6, 5
  li s7, 6
  li s8, 7
  li s9, 8
  j loop1_head

  // Loop 1 is the measured one. A jumps to B, B calls F through auipc ra
  // and c.jalr ra, F returns into C, and C jumps back to A through auipc t0
  // and c.jr t0. A 16-bit jalr has no offset, so the c.jr pair sits exactly
  // one page after A, and F one page after the call pair.
  .option push
  .option norvc
  .balign 4096
loop1_head:
  addi s0, s0, -1
  beqz s0, loop1_done
  alu 29
  j loop1_b
loop1_done:
  j loop2_head

  .org loop1_head + 3850
loop1_b:
  alu 30
  auipc ra, 1
  c16 c.jalr ra

  .org loop1_head + 3976
loop1_c:
  alu 30
  auipc t0, 0xfffff
  c16 c.jr t0

  // Loop 2 calls this one two pages back
  .org loop1_head + 0x1036
loop2_g:
  addi s11, s11, 0x100
  alu 5
  c16 c.jr ra

  .org loop1_head + 8066
loop1_f:
  addi s11, s11, 1
  alu 30
  ret
loop1_end:

  // Loop 2 has the same shape at odd halfwords, with a call two pages back
  // that returns through c.jr ra and a jump two pages back
  .org loop1_head + 0x3006
loop2_head:
  addi s1, s1, -1
  beqz s1, loop2_done
  alu 10
  auipc ra, 0xffffe
  c16 c.jalr ra
  alu 3
  j loop2_w
loop2_done:
  j loop3_head

  .org loop1_head + 0x5006 - 16
loop2_w:
  alu 4
  auipc t2, 0xffffe
  c16 c.jr t2

  // Loop 3 runs every fused pair with a 16-bit second instruction in
  // straight code, also at the edge of a window and split across it
  .org loop1_head + 0x6000
loop3_head:
  lui a0, 0x12345
  c16 c.addi a0, 7
  lui a1, 0x54321
  c16 c.addiw a1, -3
  auipc a2, 0
  c16 c.addi a2, 12
  slli a4, a5, 32
  c16 c.srli a4, 32
  c16 c.lui a3, 5
  c16 c.addi a3, -1
  c16 c.slli a5, 32
  c16 c.srli a5, 32
  slli a5, a3, 32
  srli a5, a5, 32

  // Pair ending on the window end, then one split across it
  .balign 32
  alu 6
  c16 c.nop
  lui t3, 0x11
  c16 c.addi t3, 1
  alu 7
  lui t4, 0x22
  c16 c.addi t4, 2
  c16 c.nop

  // Jump one page ahead and back with c.jr, then call two pages ahead
  // with c.jalr
  .balign 32
loop3_jump:
  auipc t1, 1
  c16 c.jr t1
  addi s11, s11, 0x10
  auipc ra, 2
  c16 c.jalr ra

  addi s10, s10, -1
  bnez s10, loop3_head
  j check

  .org loop3_jump + 4096
  addi t5, t5, 1
  c16 c.nop
  auipc t1, 0xfffff
  c16 c.jr t1

  .org loop3_jump + 8192 + 10
loop3_h:
  addi s11, s11, 0x400
  alu 2
  ret

  // 150 calls of F, 40 of G, 8 passes of loop 3
check:
  li t0, 0x2000 + 0x80 + 0x2800 + 150
  bne s11, t0, 1f
  PASS
1:
  FAIL(1)
  .option pop
