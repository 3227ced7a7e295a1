// Sv39 set-up for programs that move a code page past the end of memory

#define MEM_END 0x100000000
#define VA_OFFSET 0x1f80000000
#define TABLE_VA 0x3000000000

// Map the image at VA_OFFSET and the page table page holding the leaf
// entry of page at TABLE_VA. Leaves satp in s10, the entry's VA in s7 and
// a leaf entry that points past the end of memory in s8.
  .macro map_movable_page page
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 1
  call map_image
  mv s10, a0

  la t0, \page
  li t1, VA_OFFSET
  add a0, t0, t1
  call leaf_pte_pa
  mv s7, a0
  la a0, root_table
  li a1, TABLE_VA
  li t0, -4096
  and a2, s7, t0
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  li t0, 4095
  and s7, s7, t0
  li t0, TABLE_VA
  add s7, s7, t0
  li s8, ((MEM_END >> 12) << 10) | PTE_KERNEL
  .endm

// Physical address of the Sv39 leaf entry of the VA in a0
  .macro leaf_pte_pa_routine
leaf_pte_pa:
  la t0, root_table
  srli t1, a0, 30
  andi t1, t1, 511
  slli t1, t1, 3
  add t1, t1, t0
  ld t2, 0(t1)
  srli t2, t2, 10
  slli t2, t2, 12
  srli t1, a0, 21
  andi t1, t1, 511
  slli t1, t1, 3
  add t1, t1, t2
  ld t2, 0(t1)
  srli t2, t2, 10
  slli t2, t2, 12
  srli t1, a0, 12
  andi t1, t1, 511
  slli t1, t1, 3
  add a0, t1, t2
  ret
  .endm
