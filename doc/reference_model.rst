Reference model and test programs
=================================

The reference model turns a committed instruction sequence into the micro-op
stream that br_ifu must deliver on the committed path. It is written from
doc/interface.rst alone, in Python with the standard library only, and it
never looks at the RTL. The same expansion feeds two consumers: the top-level
testbench, through the files that the program build writes for each test
program, and the decoder unit testbench, through randomly generated
instruction streams.

========================= ===================================================
File                      Contents
========================= ===================================================
dv/ref/expand.py          The expansion: RVC, legality, cracking, fusion and
                          exception micro-ops, and its hand-worked self-test.
dv/ref/spike_trace.py     Runs the ISA simulator and turns its commit log into
                          trace records.
dv/ref/build_prog.py      Builds a program and writes its testbench files.
dv/ref/gen_dec_vectors.py Random streams and expected micro-ops for the
                          decoder unit testbench.
dv/tests/cases/           The programs, the linker script, the start-up and
                          trap harness (crt.S) and its macros (harness.h).
========================= ===================================================

Expansion
---------

``expand(sequence)`` takes the committed sequence as ``Fetch`` records (PC,
bits, length, fault kind, HIHALF flag) and returns ``(pc, uop)`` pairs with
LOFF zero. It works in one pass from the oldest instruction:

1. A record with a fault becomes an exception micro-op with cause 12 (page)
   or 1 (access), HIHALF as given, and INSN and RVC zero.
2. Otherwise the instruction is decoded. A 16-bit instruction is expanded to
   its canonical 32-bit form, and a reserved one is illegal. An illegal
   instruction becomes a cause 2 exception micro-op with its bits as fetched
   and its RVC flag.
3. If the next record starts at this PC plus this length, lies in the same
   aligned 32-byte window, is legal and not faulting, and the two match a
   row of the fusion table, both become one fused micro-op and the scan skips
   the second. BRVC is set when the second instruction is 16 bits.
4. Anything else is cracked (jal or jalr with a link, stores, AMOs other than
   lr and sc) into two parts, or stays a single micro-op.

For example, ``c.lui a0, 1`` at 0x80000000 followed by ``c.addi a0, -1`` at
0x80000002 gives one micro-op ``0e08fff800001537``: RVC set, LAST set, KIND
2, FKIND 1, FIMM 0xfff, BRVC set and INSN ``lui a0, 1``. The same pair at 0x8000001e
and 0x80000020 lies in two windows and gives two single micro-ops.

``python3 dv/ref/expand.py --selftest`` runs the hand-worked cases (every RVC
form against its canonical encoding, reserved forms, 32-bit legality, one
case per crack and fusion kind, split pairs, faults) and prints
``N passed, M failed``. The RVC table and the legality rules were also
compared, while the model was written, with the GNU assembler and
disassembler over every 16-bit encoding and 200,000 random 32-bit ones. The
only differences were the rules below, where the specification is stricter
than the disassembler.

Decisions
---------

The specification leaves a few choices open. The model takes these, and the
generated vectors and programs depend on them.

============================== ==============================================
Case                           Model
============================== ==============================================
Length                         Low bits 11 mean 32 bits, whatever bits 6:2
                               say. A 48-bit or longer prefix is an illegal
                               32-bit instruction. The programs avoid these
                               prefixes, because the ISA simulator fetches
                               more parcels for them.
c.addi and c.nop hints         ``addi rd, rd, imm`` for any rd and imm, so
                               c.nop with an immediate of 5 is
                               ``addi x0, x0, 5``.
c.srli and c.srai, shift 0     Hints, expanded with a shift amount of 0.
c.addi16sp, immediate 0        Illegal (the disassembler accepts it).
fence                          Legal with any rd, rs1, fm, pred and succ.
fence.i                        Legal only with imm, rs1 and rd all zero.
CSR instructions               Legal for every CSR number. An access that the
                               hart refuses traps at execution, after the
                               instruction's normal micro-op.
Rounding mode 5 or 6           Illegal for every instruction with an rm
                               field, including fcvt.d.s and fcvt.d.w, which
                               never round.
lr and sc                      One micro-op each.
Fetch fault micro-op           RVC 0 and INSN 0, also for HIHALF.
Fusion                         rd of A must not be x0, B must write and read
                               that same rd (jalr through it for the two jump
                               pairs), and ZEXT_W needs shift amounts of
                               exactly 32.
============================== ==============================================

Commit log to trace
-------------------

build_prog.py compiles ``dv/tests/cases/NAME.S`` (or ``.c``) with crt.S,
using ``-march=rv64gc -mabi=lp64d -mcmodel=medany -mno-relax -nostdlib
-static`` and link.ld, which places the harness at 0x80000000. Linker
relaxation is off so that ``call``, ``tail`` and ``la`` keep their fusable
auipc pairs. The ISA simulator runs with ``--isa=rv64gc --log-commits -l`` and
is found through ``$SPIKE`` or ``PATH``. The files go to ``build/tests/NAME/``
under the repository root, or to ``--out``, and ``--all`` builds every
program.

The log starts in the boot ROM at 0x1000. Everything before the first commit
at 0x80000000 is dropped, and the run ends at the store to ``tohost``, which
is not in the trace. A program that stores anything but 1 there (a failed
self-check) or never stores there is an error, and so is a committed
instruction that the model finds illegal.

================ ============================================================
Field            Source
================ ============================================================
priv             The privilege printed on the commit line.
satp             The value in force when the instruction ran: the last
                 satp write seen in an earlier commit.
brtype           The class of the expanded instruction.
next_pc          The PC of the next commit or trap.
W address        Physical. Stores in M-mode or under Bare are taken as they
                 are. Stores under translation are walked through the
                 program's page tables in a copy of memory that every
                 earlier store has updated. The ISA simulator raises a page
                 fault on a clear A or D bit and never writes a PTE, so the
                 copy stays exact.
X priv_after     The privilege of the next commit (M-mode for every program
                 here, because medeleg is zero).
X bits           For a trap other than a fetch fault, the bits come from the
                 simulator's fetch line, so an ecall or a refused CSR access
                 expands like any other instruction.
V operands       A line after each sfence.vma: whether rs1 and rs2 are
                 nonzero registers, VA[47:0] from rs1 and the ASID from
                 rs2[15:0]. The values come from a copy of the integer
                 registers that follows every register write in the log,
                 boot ROM included.
================ ============================================================

A fetch fault gives HIHALF when tval is PC + 2. PCs in exp.txt are VA[47:0],
the width of ``m_uop_pc``; every program runs below 2^47, so the trace and
exp.txt PCs match.

Program harness
---------------

crt.S starts in M-mode, sets mtvec, clears medeleg, mideleg and mie, turns
on the FPU, and sets PMP entry 0 to NAPOT over all memory with R, W and X
(``pmpaddr0`` all ones, ``pmpcfg0`` 0x1F), which is what the testbench's
register agent writes into br_ifu after reset. It then jumps to
``test_main``.

Every trap goes to M-mode. The handler first honours ``RESUME_AT(label)``,
which a program sets before a fault it expects. Otherwise it skips an
illegal instruction (length from the low bits of mtval), treats an ecall
with a7 = 93 as the end of the test (a0 = 0 passes) and skips any other
ecall. Every other trap ends the test with a failure. ``trap_count`` counts
traps, so programs can check that their faults happened.

S-mode programs call ``map_image``, which maps every page of the image and
the stack at VA = PA + offset with 4K pages, and ``map_page`` for single
pages, 2M and 1G pages and odd permissions. Tables come from a zeroed pool
in .bss, so building them takes a few hundred instructions. The code then
runs at the alias, where ``la`` and ``call`` still work because they are
PC-relative.

Knobs are written in a comment as ``// #tb: knob args`` and copied to
cfg.txt. ``@symbol`` in an argument becomes the symbol's address in hex, as
in ``// #tb: measure_loop @loop_head @loop_end``.

Decoder vectors
---------------

``gen_dec_vectors.py --seed N --out FILE [--insns 400]`` builds one stream of
about 400 instructions. Code is placed in segments in a 256 KiB region at
0x80000000. Each segment is a run of random legal instructions (every RVC
form including the hints, every crack kind, every fusion kind, near misses,
not-taken branches) and ends in a taken jump or branch of one of fourteen kinds
to the next segment. The two ``auipc`` pairs with ``c.jr`` or ``c.jalr`` as
their second half jump a whole number of pages, because the 16-bit jump has
no offset. Some segments sit at the end of a page so that code
crosses it. Fusable pairs are also placed across a window boundary, where
they must not fuse.

Blocks follow the predicted chain. A block starting at S without a taken end
ends at the end of the window after S's window, and the next block starts
there, even inside an instruction. A taken block ends after its jump, which
may lie past the second window when a 32-bit jump starts on its last
halfword. For a block that is not taken the target field repeats the end.

The seed picks how the stream ends (seed mod 9): a taken jump, an illegal
16-bit or 32-bit instruction, a page or access fault on a jump target, a
page or access fault reached sequentially, or a 32-bit instruction whose
second half is in a page or access faulting window (HIHALF). Nothing follows
an exception micro-op, so there is one per file, and a run of seeds 0 to 8
covers every ending. Windows next to taken jumps that the stream never enters
are also marked as faulting, and their faults must never show.

After writing a file the generator reads it back, walks the blocks along the
instruction chain from the M, F and B lines alone, and checks that the
expansion of that walk equals the U lines. ``--check FILE`` runs only that
walk.

Requirements
------------

The program build needs gcc-riscv64-unknown-elf, the ISA simulator from the
PyPI package ``spike`` (on ``PATH`` or named by ``$SPIKE``) and
device-tree-compiler, because the simulator runs ``dtc`` at start-up. A
missing tool is an error.
