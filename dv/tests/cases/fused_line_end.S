// A jr behind a cached line of eight micro-ops that ends in a fused la
#include "harness.h"

  .macro c16 insn:vararg
  .option push
  .option rvc
  \insn
  .option pop
  .endm

  .text
  .option norvc
  .globl test_main
test_main:
  li s1, 60
  li s6, 0
  li s7, 0
  j loop

  .balign 1024
loop:
  addi s6, s6, 1
  j entry
  .balign 32
  .skip 22
entry:
  c16 c.addi a4, 1
  lui a0, 0x12345
  addi a0, a0, -5
  c16 c.lui a1, 3
  c16 c.addiw a1, 5
  addi s3, s3, 7
  c16 c.slli a3, 32
  c16 c.srli a3, 32
  addi s1, s1, -1
  beqz s1, done
  la t0, thrash
  jr t0

done:
  li t0, 60
  bne s6, t0, 1f
  li t0, 59 * 12
  bne s7, t0, 1f
  PASS
1:
  FAIL(1)

  // Twelve calls to code 4 KiB apart evict the jr from both caches, so the
  // next pass reads it from the L2 while the line at its target stays
  .balign 64
thrash:
  .irp n, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  call set_fill_\n
  .endr
  j loop

  .irp n, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  .org loop + 4096 * \n + 0x40
set_fill_\n:
  addi s7, s7, 1
  ret
  .endr
