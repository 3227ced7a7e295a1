// Resident loop: 31 32-bit ALU instructions and a taken branch, 128 bytes,
// with its head HEAD_OFFSET bytes past a window boundary

  .text
  .globl test_main
test_main:
  li s0, 150
  li t1, 1
  li t2, 2
  li t3, 3
  li t4, 4
  li a1, 5
  li a2, 6
  li a3, 7
  li a4, 8
  j loop_head

  .balign 64
  .if HEAD_OFFSET
  .skip HEAD_OFFSET
  .endif
  .option push
  .option norvc
  .globl loop_head
loop_head:
  add t1, t1, t2
  xor t2, t2, t3
  or t3, t3, t4
  and t4, t4, a1
  sub a1, a1, a2
  add a2, a2, a3
  xor a3, a3, a4
  sltu a4, a4, t1
  add t5, t1, a1
  xor t6, t2, a2
  or a5, t3, a3
  add a6, t4, a4
  sub a7, t5, t6
  addi t1, t1, 3
  xori t2, t2, 5
  ori t3, t3, 6
  andi t4, t4, 0x7f
  add a1, a1, t5
  sub a2, a2, t6
  xor a3, a3, a5
  or a4, a4, a6
  add t5, t5, a7
  sltu t6, t6, t5
  add a5, a5, t6
  xor a6, a6, a5
  addi a7, a7, 9
  add t1, t1, a6
  xor t2, t2, a7
  or t3, t3, t1
  and t4, t4, t2
  addi s0, s0, -1
  bnez s0, loop_head
  .globl loop_end
loop_end:
  .option pop
  PASS
