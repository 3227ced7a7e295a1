// Stale predictor ends over code rewritten at a halfword shift, by store or by satp

#define VA_OFFSET 0x1f80000000
#define ALIAS_VA 0x10000000

#define SLOTS 8
#define SLOT_BYTES 256
#define LEAF_OFF 248
#define ROUNDS 48
#define TRAIN 6
#define PATCHED 3
#define FLIPS 2
#define TRAIN_KINDS 16
#define SHIFT_KINDS 22
#define MIN_WIDE 128
#define MIN_PAIR 128
#define MIN_PLAIN 256
#define MIN_TAIL 8

// The layouts are drawn at run time, so Spike's log stays the reference.
// Slot code writes only a0 to a3, a6, a7, t4, t5 and ra, and returns
// through t0. a4 steers the trained conditional branches and a5 is 1.

  .macro c16 insn:vararg
  .option push
  .option rvc
  \insn
  .option pop
  .endm

// xorshift64 step
  .macro next_random
  slli t1, s0, 13
  xor s0, s0, t1
  srli t1, s0, 7
  xor s0, s0, t1
  slli t1, s0, 17
  xor s0, s0, t1
  .endm

// Store a halfword at a0 and at its mirror a0 + t6, then step a0
  .macro put_hw reg
  sh \reg, 0(a0)
  add a3, a0, t6
  sh \reg, 0(a3)
  addi a0, a0, 2
  .endm

// Table entry: halfword count, first halfword relative to the site end E,
// and the halfword (plus one) of a word whose immediate gets the distance
// from the entry to the slot's leaf, or 0
  .macro entry count, start, fix
  .balign 16
  .byte \count, \start, \fix, 0
  .endm

// Add 1 to shape counter \index when the class in t2 has \mask
  .macro count_if mask, index
  andi a1, t2, \mask
  snez a1, a1
  ld a2, 8 * \index(a3)
  add a2, a2, a1
  sd a2, 8 * \index(a3)
  .endm

  .text
  .option norvc
  .globl test_main
test_main:
  // Image at VA_OFFSET under ASIDs 1 and 2, ALIAS_VA on slots_x and slots_y
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 1
  call map_image
  mv s3, a0
  la a0, root_table2
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 2
  call map_image
  mv s4, a0
  la a0, root_table
  li a1, ALIAS_VA
  la a2, slots_x
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  la a0, root_table2
  li a1, ALIAS_VA
  la a2, slots_y
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  csrw satp, s3
  sfence.vma

  csrr s5, mtvec
  li s6, VA_OFFSET
  li s0, STRESS_SEED
  li s1, ROUNDS
  li t3, 0
  li a5, 1

round:
  andi t1, s1, 1
  bnez t1, satp_round

  // Rewrite: train the sites, then store the shifted code over them
  la a0, slots_m
  mv a1, a0
  call build_slots
  fence.i
  la s10, slots_m
  li s7, TRAIN
  call run_slots
  la a0, slots_m
  call rewrite_slots
  fence.i
stale_first:
  la s10, slots_m
  li s7, PATCHED
  call run_slots
  j round_end

  // Address spaces: trained code under ASID 1, shifted code under ASID 2
satp_round:
  la a0, slots_x
  la a1, slots_y
  call build_slots
  la a0, slots_y
  call rewrite_slots
  fence.i
  csrw satp, s3
  la t1, m_back
  csrw mtvec, t1
  la a0, s_phase
  add a0, a0, s6
  add sp, sp, s6
  j enter_smode

s_phase:
  li s10, ALIAS_VA
  li s7, TRAIN
  call run_slots
  li s2, FLIPS
1:
  csrw satp, s4
  li s7, PATCHED
  call run_slots
  csrw satp, s3
  li s7, 1
  call run_slots
  addi s2, s2, -1
  bnez s2, 1b
  ecall

  .balign 4
m_back:
  csrw mtvec, s5
  sub sp, sp, s6

round_end:
  addi s1, s1, -1
  bnez s1, round

  // Every stale shape must have been set up often enough
  la t1, shape_counts
  ld t2, 0(t1)
  li t4, MIN_WIDE
  bltu t2, t4, 1f
  ld t2, 8(t1)
  li t4, MIN_PAIR
  bltu t2, t4, 2f
  ld t2, 16(t1)
  li t4, MIN_PLAIN
  bltu t2, t4, 3f
  ld t2, 24(t1)
  li t4, MIN_TAIL
  bltu t2, t4, 4f
  PASS
1:
  FAIL(2)
2:
  FAIL(3)
3:
  FAIL(4)
4:
  FAIL(5)

// Run every slot s7 times from s10, in the current address space
run_slots:
  mv s9, ra
1:
  li s8, 0
2:
  la t1, entry_off
  slli t2, s8, 3
  add t1, t1, t2
  ld t1, 0(t1)
  slli t2, s8, 8
  add t2, t2, s10
  add t1, t1, t2
  addi s11, t2, LEAF_OFF
  addi t3, t3, 1
  andi a4, t3, 7
  jalr t0, 0(t1)
  addi s8, s8, 1
  li t2, SLOTS
  bne s8, t2, 2b
  addi s7, s7, -1
  bnez s7, 1b
  mv ra, s9
  ret

// Fill [a0, a1) with random 16-bit and 32-bit fillers. Leaves a0 = a1.
emit_filler:
1:
  bgeu a0, a1, 4f
  next_random
  sub t1, a1, a0
  li t2, 2
  beq t1, t2, 2f
  andi t2, s0, 1
  bnez t2, 3f
2:
  srli t1, s0, 8
  andi t1, t1, 7
  slli t1, t1, 1
  la t2, filler16
  add t2, t2, t1
  lhu a2, 0(t2)
  put_hw a2
  j 1b
3:
  srli t1, s0, 8
  andi t1, t1, 7
  slli t1, t1, 2
  la t2, filler32
  add t2, t2, t1
  lhu a2, 0(t2)
  put_hw a2
  lhu a2, 2(t2)
  put_hw a2
  j 1b
4:
  ret

// Write the 16-byte region at a0 around its site end E = a0 + 8: fillers,
// then the entry at a1, then fillers. a3 is the slot's leaf. Leaves a0 at
// the region's end.
emit_region:
  addi sp, sp, -16
  sd ra, 0(sp)
  mv s9, a0
  mv s10, a1
  mv s11, a3
  lb t1, 1(s10)
  slli t1, t1, 1
  addi a1, s9, 8
  add a1, a1, t1
  sd a1, 8(sp)
  call emit_filler

  lbu t1, 0(s10)
  addi t2, s10, 4
1:
  lhu a2, 0(t2)
  put_hw a2
  addi t2, t2, 2
  addi t1, t1, -1
  bnez t1, 1b

  // Call distance to the leaf, into the upper half of the marked word
  lbu t1, 2(s10)
  beqz t1, 2f
  ld t2, 8(sp)
  sub a2, s11, t2
  slli a2, a2, 4
  addi t1, t1, -1
  slli t1, t1, 1
  add t1, t1, t2
  lhu t2, 2(t1)
  or t2, t2, a2
  sh t2, 2(t1)
  add t1, t1, t6
  sh t2, 2(t1)
2:
  addi a1, s9, 16
  call emit_filler
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

// Build every slot at a0 with a trained site, and the same bytes at a1
build_slots:
  addi sp, sp, -32
  sd ra, 0(sp)
  sub t6, a1, a0
  mv s8, a0
  li s7, 0
1:
  // Entry S at halfword 0 to 31 of the slot
  next_random
  srli t1, s0, 20
  andi t1, t1, 31
  slli t1, t1, 1
  la t2, entry_off
  slli a2, s7, 3
  add t2, t2, a2
  sd t1, 0(t2)
  add a0, s8, t1

  // Site end E from the window of S: the last halfword of a block, the
  // first halfword of the next block or of the extra window, the last
  // halfword of a block's first window, a second window's first halfword,
  // or anywhere
  andi a1, a0, -32
  srli t1, s0, 30
  andi t1, t1, 1
  addi t1, t1, 1
  slli t1, t1, 6
  add a1, a1, t1
  srli t1, s0, 32
  andi t1, t1, 7
  sd t1, 16(sp)
  li t2, 6
  bgeu t1, t2, 2f
  la t2, geometry
  add t2, t2, t1
  lb t1, 0(t2)
  j 3f
2:
  srli t1, s0, 40
  andi t1, t1, 31
  slli t1, t1, 1
  addi t1, t1, -30
3:
  add a1, a1, t1
4:
  addi t1, a1, -8
  bgeu t1, a0, 5f
  addi a1, a1, 64
  j 4b
5:
  // Region P = E - 8, the shift that replaces it, and the prefix S to P
  addi a1, a1, -8
  sd a1, 8(sp)
  sub t1, a1, s8
  la t2, region_off
  slli a2, s7, 3
  add t2, t2, a2
  sd t1, 0(t2)
  srli t1, s0, 45
  andi t1, t1, 31
  li t2, SHIFT_KINDS
  remu t1, t1, t2
  bnez s7, 6f
  andi t1, t1, 3
6:
  la t2, shift_kind
  add t2, t2, a2
  sd t1, 0(t2)
  call emit_filler

  // Trained site. Slot 0 always gets an unconditional jump or an
  // always-taken branch and a shift that needs a correction, so every
  // round has at least one.
  next_random
  srli t1, s0, 10
  andi t1, t1, TRAIN_KINDS - 1
  bnez s7, 7f
  andi t1, t1, 3
  la t2, sure_taken
  add t2, t2, t1
  lbu t1, 0(t2)
7:
  sd t1, 24(sp)
  slli t1, t1, 4
  la a1, train_sites
  add a1, a1, t1
  ld a0, 8(sp)
  addi a3, s8, LEAF_OFF
  call emit_region

  // Suffix of 0 to 30 bytes, the return and the leaf
  next_random
  srli t1, s0, 24
  andi t1, t1, 15
  slli t1, t1, 1
  add a1, a0, t1
  call emit_filler
  srli t1, s0, 50
  andi t1, t1, 1
  la t2, return_code
  lhu a2, 0(t2)
  beqz t1, 8f
  lhu a2, 2(t2)
  put_hw a2
  lhu a2, 4(t2)
8:
  put_hw a2
  addi a0, s8, LEAF_OFF
  la t2, leaf_code
  lhu a2, 0(t2)
  put_hw a2
  lhu a2, 2(t2)
  put_hw a2

  ld a0, 16(sp)
  ld a1, 24(sp)
  slli t1, s7, 3
  la t2, shift_kind
  add t2, t2, t1
  ld a2, 0(t2)
  call count_shape

  addi s8, s8, SLOT_BYTES
  addi s7, s7, 1
  li t1, SLOTS
  bne s7, t1, 1b
  ld ra, 0(sp)
  addi sp, sp, 32
  ret

// Count the stale shapes of one slot: geometry a0, trained kind a1 and
// shift kind a2. Only a trained site that is mostly taken counts.
count_shape:
  la t1, train_class
  add t1, t1, a1
  lbu t1, 0(t1)
  andi a1, t1, 1
  beqz a1, 1f
  la t2, shift_class
  add t2, t2, a2
  lbu t2, 0(t2)

  // Tail-only block: E opens a block, the trained site is 16-bit and a
  // 32-bit instruction from E - 2 covers it
  addi a0, a0, -2
  sltiu a0, a0, 2
  srli t1, t1, 1
  and a0, a0, t1
  srli a1, t2, 2
  and a0, a0, a1
  andi a0, a0, 1

  la a3, shape_counts
  count_if 1, 0
  count_if 2, 1
  count_if 8, 2
  ld a2, 24(a3)
  add a2, a2, a0
  sd a2, 24(a3)
1:
  ret

// Store each slot's shift over its site region at a0
rewrite_slots:
  addi sp, sp, -32
  sd ra, 0(sp)
  li t6, 0
  mv s8, a0
  li s7, 0
1:
  slli t2, s7, 3
  la t1, region_off
  add t1, t1, t2
  ld t1, 0(t1)
  add a0, s8, t1
  la t1, shift_kind
  add t1, t1, t2
  ld t1, 0(t1)
  slli t1, t1, 4
  la a1, shift_sites
  add a1, a1, t1
  addi a3, s8, LEAF_OFF
  call emit_region
  addi s8, s8, SLOT_BYTES
  addi s7, s7, 1
  li t1, SLOTS
  bne s7, t1, 1b
  ld ra, 0(sp)
  addi sp, sp, 32
  ret

  // Slot pages: M-mode rewrites, and the two spaces at ALIAS_VA
  .balign 4096
slots_m:
  .skip 4096
slots_x:
  .skip 4096
slots_y:
  .skip 4096

  .section .rodata
  .option norvc

// Site end offsets from the window of S plus 64 or 128
geometry:
  .byte -2, -2, 0, 0, -34, 32
  .balign 8

sure_taken:
  .byte 1, 3, 11, 12

// Per trained kind: bit 0 mostly taken, bit 1 a 16-bit instruction on E
train_class:
  .byte 3, 3, 1, 1, 3, 1, 1, 3, 1, 1, 3, 3, 1, 1, 2, 0

// Per shift kind: bit 0 a 32-bit plain instruction holds E, bit 1 a fusable
// pair holds E, bit 2 a 32-bit instruction from E - 2 covers E, bit 3 no
// jump or branch in the region
shift_class:
  .byte 8, 13, 9, 8, 15, 11, 15, 10, 11, 11, 15, 10, 15, 10, 0, 10
  .byte 2, 7, 7, 8, 9, 13

// Trained sites, each ending on E. Taken ends go to E + 8, the region's end.
  .balign 16
train_sites:
  entry 1, 0, 0
  c16 c.bnez a4, . + 8
  entry 1, 0, 0
  c16 c.j . + 8
  entry 2, -1, 0
  bne a4, zero, . + 10
  entry 2, -1, 0
  jal zero, . + 10
  entry 1, 0, 0
  c16 c.jr t0
  entry 2, -1, 0
  jalr zero, 0(t0)
  // jal ra to the leaf
  entry 2, -1, 1
  .word 0x000000ef
  entry 1, 0, 0
  c16 c.jalr s11
  // Fused call to the leaf
  entry 4, -3, 3
  auipc ra, 0
  jalr ra, 0(ra)
  // Fused jump to E + 8
  entry 4, -3, 0
  auipc a0, 0
  jalr zero, 14(a0)
  // Fused auipc and addi, then an indirect jump to E + 8
  entry 5, -4, 0
  auipc a0, 0
  addi a0, a0, 16
  c16 c.jr a0
  entry 1, 0, 0
  c16 c.bnez a5, . + 8
  entry 2, -1, 0
  bltu zero, a5, . + 10
  entry 2, -1, 0
  jalr ra, 0(s11)
  entry 1, 0, 0
  c16 c.beqz a4, . + 8
  entry 2, -1, 0
  bge zero, a4, . + 10

// Shifted code around E: a 16-bit or 32-bit plain instruction on it, two
// 16-bit ones, pairs with E on A or B, a real branch, fused jumps, a call
// and stores
  .balign 16
shift_sites:
  entry 1, 0, 0
  c16 c.add a6, a7
  entry 2, -1, 0
  xor t4, t4, a6
  entry 2, 0, 0
  add t5, t5, a7
  entry 2, -1, 0
  c16 c.addi a6, 1
  c16 c.addi a7, 2
  entry 4, -1, 0
  lui a0, 0x12345
  addi a0, a0, -5
  entry 4, -2, 0
  lui a0, 0x2345
  addi a0, a0, 0x77
  entry 4, -3, 0
  lui a1, 0x345
  addiw a1, a1, 9
  entry 2, 0, 0
  c16 c.lui a0, 7
  c16 c.addi a0, -3
  entry 3, -1, 0
  c16 c.lui a0, 9
  addi a0, a0, 0x123
  entry 4, -2, 0
  slli a3, a4, 32
  srli a3, a3, 32
  entry 3, -1, 0
  slli a3, a5, 32
  c16 c.srli a3, 32
  entry 3, 0, 0
  c16 c.slli a3, 32
  srli a3, a3, 32
  entry 4, -1, 0
  auipc a2, 1
  addi a2, a2, -0x80
  entry 3, -2, 0
  auipc a2, 2
  c16 c.addi a2, 4
  entry 1, 0, 0
  c16 c.beqz a4, . + 8
  entry 3, -2, 0
  lui a1, 0x4567
  c16 c.addiw a1, -1
  entry 4, -2, 0
  auipc a0, 0
  jalr zero, 12(a0)
  entry 4, -1, 0
  auipc a0, 0
  jalr zero, 10(a0)
  entry 4, -1, 3
  auipc ra, 0
  jalr ra, 0(ra)
  entry 4, -3, 0
  slli a3, a4, 32
  c16 c.srli a3, 32
  c16 c.addi a6, 1
  // Stores, two micro-ops each, below the stack pointer
  entry 2, 0, 0
  sd a6, -64(sp)
  entry 2, -1, 0
  sw t4, -72(sp)

// Fillers write only a6, a7, t4 and t5, and none is a fusion head
  .balign 16
filler16:
  c16 c.addi a6, 1
  c16 c.add a7, a6
  c16 c.mv t4, a6
  c16 c.addi t5, -3
  c16 c.slli a6, 3
  c16 c.add t5, t4
  c16 c.nop
  c16 c.addi a7, 5
filler32:
  add a6, a6, a7
  xor t4, t4, a6
  addi t5, t5, 9
  sub a7, a7, t5
  or a6, a6, t4
  slli t4, a7, 2
  andi t5, a6, 0xff
  addiw a7, a7, 1
return_code:
  c16 c.jr t0
  jalr zero, 0(t0)
leaf_code:
  c16 c.addi a7, 1
  c16 c.jr ra

  .data
  .balign 8
entry_off:
  .skip 8 * SLOTS
region_off:
  .skip 8 * SLOTS
shift_kind:
  .skip 8 * SLOTS
shape_counts:
  .skip 8 * 4
