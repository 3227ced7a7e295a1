// Loop whose head block ends in the lower half of a load

// Define PASSES before including this file, because the preprocessor
// expands it in the macro body here.

// The head sits 0x1a into its line, so its block ends at the line end, in
// the middle of the load at 0x3e. With illegal set, an illegal instruction
// follows the load, so the line entered at the load is never cached.
  .macro straddle_loop_body groups, illegal
  .option push
  .option norvc
  addi s1, zero, PASSES
  .option pop
  .rept 11
  c.nop
  .endr
head:
  .option push
  .option norvc
  add a1, a1, a2
  xor a2, a2, a3
  .option pop
  .rept 3
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a6, 1
  .endr
  c.addi a3, 1
  c.addi a4, 1
  .option push
  .option norvc
  ld t1, 0(s4)
  .if \illegal
  .word 0x0000007b
  .endif
  add s2, s2, t1
  .rept \groups
  add a1, a1, a2
  xor a2, a2, a3
  or a3, a3, a4
  sub a4, a4, a5
  .endr
  addi s1, s1, -1
  bnez s1, head
  .option pop
  ret
  .endm
