// satp switched between two address spaces with walks in flight
// Long walks keep both requesters busy across each satp write
// #tb: walk_delay 20 110
// #tb: walk_ready 100
#include "harness.h"

#define VA_OFFSET 0x1f80000000
#define ROUNDS 30
#define PAGES 16

  .text
  .globl test_main
test_main:
  // One image at VA_OFFSET in two tables, ASIDs 1 and 2
  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 1
  call map_image
  mv s10, a0
  la a0, root_table2
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 2
  call map_image
  mv s11, a0

  csrw satp, s10
  sfence.vma
  la a0, s_entry
  li t0, VA_OFFSET
  add a0, a0, t0
  add sp, sp, t0
  j enter_smode

// Each round empties the running ASID's entries, so the chain's pages are
// walked again under it while the satp write halfway along commits. That write
// ends its page, so fetch runs on into the next one.
s_entry:
  li s2, 0
  li s3, ROUNDS
round:
  li t1, 1
  sfence.vma zero, t1
  mv a0, s11
  call chain
  li t1, 2
  sfence.vma zero, t1
  mv a0, s10
  call chain
  addi s3, s3, -1
  bnez s3, round

  li t0, ROUNDS * 2 * PAGES
  bne s2, t0, 1f
  PASS
1:
  FAIL(1)

// Pages joined by jumps, so the predictor runs ahead across pages
#define CHAIN_PAGE(name, next) \
  .balign 4096; \
name: \
  addi s2, s2, 1; \
  .rept 6; \
  xori t5, t5, 3; \
  .endr; \
  j next

  .balign 4096
chain:
  addi s2, s2, 1
  j chain_1
  CHAIN_PAGE(chain_1, chain_2)
  CHAIN_PAGE(chain_2, chain_3)
  CHAIN_PAGE(chain_3, chain_4)
  CHAIN_PAGE(chain_4, chain_5)
  CHAIN_PAGE(chain_5, chain_6)
  CHAIN_PAGE(chain_6, chain_7)
  CHAIN_PAGE(chain_7, chain_8)
  .balign 4096
  .skip 4096 - 8
chain_8:
  csrw satp, a0
  addi s2, s2, 1
  CHAIN_PAGE(chain_9, chain_10)
  CHAIN_PAGE(chain_10, chain_11)
  CHAIN_PAGE(chain_11, chain_12)
  CHAIN_PAGE(chain_12, chain_13)
  CHAIN_PAGE(chain_13, chain_14)
  CHAIN_PAGE(chain_14, chain_15)
  .balign 4096
chain_15:
  addi s2, s2, 1
  ret
