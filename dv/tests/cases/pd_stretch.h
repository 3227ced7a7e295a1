// Stale taken ends corrected by predecode in front of cached code

#define ROUNDS 12
#define TRAIN 6

// 32-bit ALU filler of n instructions on s2 to s5
  .macro alu n
  .rept \n / 4
  add s2, s2, s3
  xor s3, s3, s4
  or s4, s4, s5
  sub s5, s5, s2
  .endr
  .if \n % 4 >= 1
  add s2, s2, s3
  .endif
  .if \n % 4 >= 2
  xor s3, s3, s4
  .endif
  .if \n % 4 >= 3
  or s4, s4, s5
  .endif
  .endm

// Next pseudo-random value in s8
  .macro step_random
  mul s8, s8, s10
  addi s8, s8, 0x135
  .endm

// With NEAR, a random branch right in front of each call, so its DIR
// redirect comes about when the line of N returns from the L2
  .macro near_branch shift
#ifdef NEAR
  step_random
  srli t5, s8, \shift
  andi t5, t5, 1
  add s11, s11, t5
  beqz t5, 5f
  addi s9, s9, 1
5:
#endif
  .endm

  .text
  .globl test_main
test_main:
  li s1, ROUNDS
  li s2, 1
  li s3, 2
  li s4, 3
  li s5, 4
  li s6, 0
  li s7, 0
  li s8, 0x2545
  li s9, 0
  li s10, 0x5851f42d
  li s11, 0
  li t3, 1

  // Original branch words, and the add that replaces them
  la t0, site_a_end
  lwu a0, 0(t0)
  la t0, site_b_end
  lwu a1, 0(t0)
  la t0, site_c_end
  lwu a2, 0(t0)
  la t0, site_b_far
  lwu a3, 0(t0)
  lwu a4, add_template
  j round

  .balign 64
round:
  // Put the branches back, and start a new stream after the probes
  la t0, site_a_end
  sw a0, 0(t0)
  la t0, site_b_end
  sw a1, 0(t0)
  la t0, site_c_end
  sw a2, 0(t0)
  ecall

  // Teach the predictor the taken ends, and build lines at N+1 by
  // entering there directly
  li s0, TRAIN
1:
  call site_a
  call site_a_next
  call site_b
  call site_b_next
  step_random
  call site_c
  step_random
  call site_c_next
  addi s0, s0, -1
  bnez s0, 1b

  // Turn the taken ends into adds. The store to site B's far line probes
  // the window in front of it, which holds the second half of B's N+1.
  la t0, site_a_end
  sw a4, 0(t0)
  la t0, site_b_end
  sw a4, 0(t0)
  la t0, site_c_end
  sw a4, 0(t0)
  la t0, site_b_far
  sw a3, 0(t0)
  ecall

first_stale:
  near_branch 29
  call site_a
  near_branch 31
  call site_b
  step_random
  near_branch 27
  call site_c

  addi s1, s1, -1
  bnez s1, round

  // Each round and site takes the branch TRAIN times and runs N+1 TRAIN + 1
  // times, and s9 must match the falls through counted in s11
  li t0, ROUNDS * TRAIN * 3
  bne s7, t0, 2f
  li t0, ROUNDS * (TRAIN + 1) * 3
  bne s6, t0, 2f
  bne s9, s11, 2f
  PASS
2:
  FAIL(1)

  // Each site is N, ending at the last word of a 64-byte line, then N+1,
  // the next line, ending in ret. The sites sit 256 bytes apart, so no
  // probe of one site flushes the sets of another site's N+1.
  .option push
  .option norvc
  .balign 1024
site_a_line:
  .skip 16
site_a:
  alu 11
site_a_end:
  bnez t3, site_a_far
site_a_next:
  addi s6, s6, 1
  alu 14
  ret
site_a_far:
  addi s7, s7, 1
  ret

  .org site_a_line + 256 + 16
site_b:
  alu 11
site_b_end:
  bnez t3, site_b_far
site_b_next:
  addi s6, s6, 1
  alu 14
  ret
site_b_far:
  addi s7, s7, 1
  ret

  // The random branches: one in N ahead of the stale end, one at the head
  // of N+1. s11 counts the expected falls through.
  .org site_a_line + 512 + 4
site_c:
  srli t5, s8, 17
  andi t5, t5, 1
  add s11, s11, t5
  beqz t5, 3f
  addi s9, s9, 1
3:
  alu 9
site_c_end:
  bnez t3, site_c_far
site_c_next:
  addi s6, s6, 1
  srli t5, s8, 23
  andi t5, t5, 1
  add s11, s11, t5
  beqz t5, 4f
  addi s9, s9, 1
4:
  alu 9
  ret
site_c_far:
  addi s7, s7, 1
  ret

  .balign 8
add_template:
  add t4, t4, t3
  .option pop
