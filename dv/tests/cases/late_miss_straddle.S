// A loop whose head block is cached up to its last halfword, where a load
// runs into the next line, so the decoder is woken on the load in every
// pass. The L2 probes the head's line while the trap handler returns. The
// cache path first serves the code behind the trap, so the dispatch has
// often started the woken read when U1 misses at the head. The probe
// distance takes the handler's return (0x800000bc to 0x800000d3) to the
// head's line (0x80001080). The loop runs in M-mode, then under Sv39.
// #tb: probe_ahead 35 4048
#include "harness.h"

#define VA_OFFSET 0x1f80000000
#define PASSES 150
#include "straddle_loop.h"

  .text
  .globl test_main
test_main:
  li s2, 0
  la s4, load_word
  call straddle_loop
  bnez s1, 1f

  la a0, root_table
  li a1, VA_OFFSET
  li a2, 3
  li a3, PTE_KERNEL
  li a4, 1
  call map_image
  csrw satp, a0
  sfence.vma
  la a0, s_entry
  li t0, VA_OFFSET
  add a0, a0, t0
  add sp, sp, t0
  add s4, s4, t0
  j enter_smode

s_entry:
  call straddle_loop
  bnez s1, 1f
  li t0, 2 * PASSES
  bne s2, t0, 1f
  PASS
1:
  FAIL(1)

// The head, 0x1a into its line, opens two lines of eight micro-ops, which
// end in front of the load at 0x3e. The line entered at the load holds the illegal
// instruction after it, so it is never written.
  .balign 64
straddle_loop:
  straddle_loop_body 6, 1

  .data
  .balign 8
load_word:
  .dword 1
