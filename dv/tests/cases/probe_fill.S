// Code that rewrites an instruction it has just run, a few instructions
// later, while the decoder and the fill builder still hold that window.
// The store's probe meets the builder at different points as the distance
// and the backpressure vary, and the next round must run the new code.
// #tb: probe_on_store 1
// #tb: backpressure 25
#include "harness.h"

// A slot, DIST instructions of filler, then the store that rewrites the
// slot to addi a5, a5, t1's immediate
#define SLOT(name, dist) \
name: \
  addi a5, a5, 1; \
  .rept dist; \
  xor a2, a2, a1; \
  .endr; \
  la t0, name; \
  sw t1, 0(t0)

  .text
  .globl test_main
test_main:
  li s1, 0
  li a5, 0
  li a7, 0
  j round

  .balign 64
round:
  // addi a5, a5, s1 + 2 for the next round
  addi t1, s1, 2
  slli t1, t1, 20
  li t2, 0x78793
  or t1, t1, t2
  call rewrite

  // The trap starts a new stream long after the last acknowledgement, so
  // the next round fetches every slot after its probe
  ecall

  addi s1, s1, 1
  li t0, 24
  bne s1, t0, round
  PASS

  .option push
  .option norvc
  .balign 64
rewrite:
  SLOT(slot0, 0)
  SLOT(slot1, 1)
  SLOT(slot2, 2)
  SLOT(slot3, 3)
  SLOT(slot4, 5)
  SLOT(slot5, 7)
  SLOT(slot6, 9)
  SLOT(slot7, 12)
  SLOT(slot8, 15)
  SLOT(slot9, 19)
  ret
  .option pop
