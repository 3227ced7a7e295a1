// PMP region edges at the 4 KiB grain, fetched in M-mode and in S-mode
// #tb: pmp 0 99 @m_deny 1000
// #tb: pmp 1 19 @s_deny 1000
// #tb: pmp 2 00 @tor_low 0
// #tb: pmp 3 09 @tor_high 0
// #tb: pmp 4 1f 0 0
#include "harness.h"

  .text
  .globl test_main
test_main:
  li s2, 0

  // The testbench gives the front end the same regions from reset
  la t0, m_deny
  srli t0, t0, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr0, t0
  la t0, s_deny
  srli t0, t0, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr1, t0
  la t0, tor_low
  srli t0, t0, 2
  csrw pmpaddr2, t0
  la t0, tor_high
  srli t0, t0, 2
  csrw pmpaddr3, t0
  li t0, -1
  csrw pmpaddr4, t0
  li t0, 0x1f09001999
  csrw pmpcfg0, t0

  // M-mode: run up to a locked region, then straddle into it
  RESUME_AT(1f)
  la t0, m_edge
  jr t0
1:
  // M-mode: the first byte of the locked region
  RESUME_AT(2f)
  la t0, m_deny
  jr t0
2:
  // M-mode: the page after it, and an unlocked region
  call m_after
  call s_deny

  la a0, s_entry
  j enter_smode

s_entry:
  // S-mode: the unlocked region now applies
  RESUME_AT(3f)
  la t0, s_deny
  jr t0
3:
  // S-mode: up to the region from below
  RESUME_AT(4f)
  la t0, s_edge
  jr t0
4:
  // S-mode: straddle into the TOR region, then its first page after the top
  RESUME_AT(5f)
  la t0, tor_edge
  jr t0
5:
  call tor_high
  RESUME_AT(6f)
  la t0, tor_low + 0x800
  jr t0
6:
  la t0, trap_count
  ld t0, 0(t0)
  li t1, 6
  bne t0, t1, 7f
  li t1, 6
  bne s2, t1, 7f
  PASS
7:
  FAIL(1)

  .option push
  .option norvc

// Locked region without X: M-mode fetches fault here
  .balign 4096
  .skip 4096 - 8
m_edge:
  addi s2, s2, 1
  .option rvc
  c.nop
  .option norvc
  addi s2, s2, 16
  .set m_deny, m_edge + 8
  .balign 4096
m_after:
  addi s2, s2, 1
  ret

// Unlocked region without X: S-mode fetches fault here
  .balign 4096
  .skip 4096 - 4
s_edge:
  addi s2, s2, 1
s_deny:
  addi s2, s2, 1
  ret

// TOR region without X over two pages
  .balign 4096
  .skip 4096 - 4
tor_edge:
  .option rvc
  c.addi s2, 1
  .option norvc
  addi s2, s2, 16
  .set tor_low, tor_edge + 4
  .balign 4096
  .skip 4096
tor_high:
  addi s2, s2, 1
  ret
  .option pop
