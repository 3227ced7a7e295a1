// S-mode views of a site page through its alternate copy

// 16-bit instructions in code that is otherwise never compressed
  .macro rvc insn:vararg
  .option push
  .option rvc
  \insn
  .option pop
  .endm

// Identity map for S-mode, except that site_page shows alt_page. The root
// table goes to s10, ready for satp.
  .macro map_site_alias
  la a0, root_table
  li a1, 0
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 7
  call map_image
  mv s10, a0
  la a0, root_table
  la a1, site_page
  la a2, alt_page
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  .endm

// Run s_train in S-mode. Its ecall traps to m_return, which puts back the
// trap vector that was saved in s11.
  .macro train_in_smode
  la t0, m_return
  csrw mtvec, t0
  la a0, s_train
  j enter_smode

  .balign 4
m_return:
  csrw mtvec, s11
  .endm

// The image at VA = PA under two tables, ASID 1 in s10 and ASID 2 in s11
  .macro map_two_spaces
  la a0, root_table
  li a1, 0
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 1
  call map_image
  mv s10, a0
  la a0, root_table2
  li a1, 0
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 2
  call map_image
  mv s11, a0
  .endm

// One page at va, showing first under ASID 1 and second under ASID 2
  .macro map_alias va, first, second
  la a0, root_table
  li a1, \va
  la a2, \first
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  la a0, root_table2
  li a1, \va
  la a2, \second
  li a3, PTE_KERNEL
  li a4, 3
  li a5, 0
  call map_page
  .endm
