Brora-IFU interface specification
=================================

br_ifu is the instruction front end of an RV64GC core. The back end sees it as
a source of micro-ops in program order, tagged with the fetch target queue
(FTQ) index of the block that holds each instruction's start and with the
instruction's PC. The back end steers it with redirects, trains it with
commits and orders it with flushes. Memory is reached through an AXI4 read
master, translation through a walk port to the L2 TLB, and the L2 keeps the
instruction cache coherent with line-invalidate probes.

Everything runs on one clock, ``clk``, rising edge. ``rst`` is synchronous and
active high. All inputs are sampled at the rising edge. Every output is driven
by a flop, except that the valid and ready outputs and ``m_probe_ack`` are
also forced low while ``rst`` is high, and that two outputs have one gate of
their own handshake after the flop: ``m_uop_valid`` is forced low by
``s_redirect_valid`` and ``s_flush_ready`` is ANDed with ``s_flush_valid``. A
table row says where an output depends on an input in the same cycle.

Terms
-----

======== ===================================================================
Term     Meaning
======== ===================================================================
window   32-byte aligned span of code (VA[47:5]).
block    What the predictor makes in one cycle: a start PC, an exclusive end
         and the type, direction and target of the ending branch. A block
         starts on any halfword and ends at its branch or at the end of the
         window after its start window.
stream   The instructions from a start point (a redirect target or a
         predicted-taken target) up to the next predicted-taken end.
offset   VA[5:1] of an instruction's first halfword. It names an
         instruction uniquely within its block, because a block spans at
         most two windows.
======== ===================================================================

An instruction belongs to the block in which its first halfword lies, even
when its last halfword lies in the next block. Block boundaries inside a
stream are nominal: the front end always follows the instruction chain.

Ports
-----

Micro-op output
~~~~~~~~~~~~~~~

====================== ===== ======= ==========================================
Signal                 Dir   Width   Meaning
====================== ===== ======= ==========================================
m_uop_valid            out   8       Lane valid. Lanes fill from lane 0 with
                                     no hole; lane i is older than lane i+1.
                                     Forced low while s_redirect_valid is
                                     high, through a combinational path from
                                     input to output. Otherwise from a
                                     flop.
m_uop_data             out   8x64    Micro-op, lane i in bits [64i+63:64i].
m_uop_ftq              out   8x5     FTQ index of the block holding the
                                     instruction's start.
m_uop_pc               out   8x48    Instruction PC (VA[47:0]).
m_uop_ready            in    1       The back end takes every valid lane of
                                     the beat when ready is high.
iq_empty               in    1       The back end's issue queue is empty.
====================== ===== ======= ==========================================

A beat transfers when ``m_uop_ready`` is high and ``m_uop_valid[0]`` is high.
While ready is low the valid lanes and their contents stay unchanged, except
that a redirect withdraws them in the cycle it is received. A stalled beat
is held whole: its lanes neither shrink nor grow until it is taken.

Because a redirect withdraws the lanes in its own cycle, the integrator must
time the path from the back end's redirect flop through ``m_uop_valid`` to
the flops that take the beat. The block's constraints give it the same input
and output delays as every other port.

A micro-op is offered only after its block and every older block have passed
the predictor's final stage (P3), so no later override can remove a micro-op
that the back end has taken.

Redirect
~~~~~~~~

===================== ===== ====== ===========================================
Signal                Dir   Width  Meaning
===================== ===== ====== ===========================================
s_redirect_valid      in    1      A redirect. There is no ready: it is taken
                                   in the cycle it is valid.
s_redirect_ftq        in    5      FTQ index N of the resolving instruction.
s_redirect_offset     in    5      Offset (VA[5:1]) of the resolving
                                   instruction.
s_redirect_keep       in    1      The resolving instruction commits (branch
                                   outcome, trap return, fence), as opposed to
                                   being replayed or trapping.
s_redirect_target     in    64     Where fetch resumes.
s_redirect_cause      in    3      See the cause table.
s_redirect_taken      in    1      The resolving branch was taken.
s_redirect_type       in    3      Branch type of the resolving instruction,
                                   coded as in the type table (0 if it is
                                   not a jump or branch).
s_redirect_rvc        in    1      The resolving instruction is 16 bits.
===================== ===== ====== ===========================================

==== ============= ============================================================
Code Type          Instructions
==== ============= ============================================================
0    none          not a jump or branch
1    conditional   beq, bne, blt, bge, bltu, bgeu (c.beqz, c.bnez)
2    direct jump   jal with rd other than x1 and x5 (j, c.j)
3    indirect jump jalr that is neither a call nor a return (jr a0, c.jr a0)
4    direct call   jal with rd x1 or x5
5    indirect call jalr with rd x1 or x5, whatever rs1 is (c.jalr)
6    return        jalr with rd x0 and rs1 x1 or x5 (ret, c.jr ra)
==== ============= ============================================================

A jalr that both pops and pushes (rd and rs1 are different link registers)
is coded 5. The front end treats it as a call: the return address stack
pushes its return address and pops nothing.

======== ========= ======= ====================================================
Code     Cause     keep    Use
======== ========= ======= ====================================================
0        DIR       1       Conditional branch direction wrong.
1        TARGET    1       Indirect jump target wrong.
2        RET       1       Return target wrong.
3        MISFETCH  1       Decode-time: a direct jump or branch the predictor
                           missed, or a wrong direct target.
4        EXC       0       The instruction traps; target is the trap vector.
5        XRET      1       Trap return; target is the return address.
6        REPLAY    0/1     keep 0: the instruction is fetched again (target is
                           its own PC). keep 1: fetch resumes after a kept
                           instruction, as after fence.i, sfence.vma or a satp
                           write.
======== ========= ======= ====================================================

A redirect removes every micro-op that is younger than the resolving
instruction (and the instruction itself when keep is 0), wherever it is inside
the front end, and the micro-ops offered on ``m_uop`` in the same cycle.

The back end sends a redirect only for an instruction that it has received
and that no earlier redirect has removed. A later redirect may name any older
instruction, or the same instruction again when the earlier one had keep 1.
The front end cannot filter a redirect that breaks this rule, because the
block it names may still be in the queue or its index may already belong to
a new block. For example, take a redirect for the branch at 0x1008 (offset 4)
in block N, followed in the next cycle by one for the instruction at 0x1014
(offset 10), which the first redirect removed. N is still in the queue, so
the front end would end N a second time, after 0x1014, and fetch from a
target on a path that the back end has already dropped. The port checker
flags a redirect for a removed instruction or for one never received. A
redirect sent before any micro-op has been received since reset names no
instruction and is exempt.

No micro-op is offered in the cycle of a redirect or in the cycle after it.
Call the redirect cycle 0. The first micro-op of the new path is written into
the micro-op queue in cycle 6 at the earliest and offered from cycle 8. That
takes a target whose first line hits the micro-op cache, or one that hits the
ITLB and the predicted way of the instruction cache while the decoder path is
idle and no fill write holds the data macros. A hit in another way is read
again and adds a cycle, and so does each cycle of a fill write. Nothing is
fetched while a flush raised with the redirect is in progress.

Verification checks two bounds on the first write into the micro-op queue.
It comes by cycle 15 when the block goes to the decoder, given an instruction
cache that accepts a demand read at least every other cycle and returns it
within four cycles, and by cycle 9 when the target hits the micro-op cache
and the cache returns its line by cycle 8. These are the bounds of the
progress proofs, which count from the squash in cycle 1. Both assume that
the probe reports the target's block in time: at most one cycle after the
block is stored for the first bound, and before the line is due for the
second. A block whose walk follows a chain of many short micro-op cache
lines is reported later, and its first write comes later by as many
cycles. Simulation has no
bound on memory latency, so there the checker only requires a write within
512 cycles of the squash unless another redirect comes first.

Commit
~~~~~~

===================== ===== ====== ===========================================
Signal                Dir   Width  Meaning
===================== ===== ====== ===========================================
s_commit_valid        in    1      One block commits. Blocks commit in FTQ
                                   order, one per cycle at most, and only
                                   after every micro-op of the block has been
                                   received. No ready.
s_commit_ftq          in    5      Index of the committing block.
s_commit_offset       in    5      Offset of the block's last committed
                                   branch, if any.
s_commit_br_valid     in    1      The block contains a committed branch.
s_commit_type         in    3      Its branch type (type table).
s_commit_rvc          in    1      It is 16 bits.
s_commit_taken        in    1      It was taken.
s_commit_target       in    48     Its target. For a conditional branch
                                   the taken target, also when it was not
                                   taken.
s_commit_mispred      in    1      The block was redirected by the back end.
s_commit_stall        in    7      Back-end stall cycles of the resteer whose
                                   target this block is (saturating).
===================== ===== ====== ===========================================

A block whose every micro-op was squashed never commits (for example a
block that holds only the tail of an instruction from the block before), so
the commit of block N also retires every older block still in the queue. A
block that was redirected commits once, with the resolved outcome.

The front end retires such a block itself, without a commit, once it knows
that the back end holds none of the block's micro-ops and every older block
has retired. A micro-op counts as taken in a beat with ``m_uop_valid`` and
``m_uop_ready`` high. Block N is known to be empty in two cases:

* A redirect with keep 0 names N's first taken micro-op. N ends before that
  instruction and keeps nothing the back end has received.
* A micro-op of a younger block is taken while none of N has been. Delivery
  is in order, so N never gets one. This is the case for a block that holds
  only the tail of an instruction from the block before, for a block that a
  32-bit instruction or a fused pair covers wholly, and for a block that
  begins with the second instruction of a pair delivered with the first
  one's index.

The back end must not commit an empty block. After a redirect at N the new
path starts at N+1 whether N is empty or not, and an empty N that is the
oldest block is retired a few cycles later. For example, block 7 = [0x1040,
0x1080) begins with the last halfword of a 32-bit ld at 0x103E, which
belongs to block 6, and its first own instruction is an ecall at 0x1042.
Block 6 commits, and the EXC redirect for the ecall (keep 0, offset 1)
empties block 7. The handler's first block takes index 8, and block 7 is
retired without a commit. If the handler's first instruction traps too, its
redirect empties block 8 and the next attempt takes index 9. The queue thus
never fills with such blocks, even when nothing commits.

A commit takes effect in the cycle after it arrives. A redirect received in
the same cycle takes effect with it and is applied first, and one received
in the previous cycle takes effect a cycle earlier. The commit of block N and
a redirect naming N can arrive in the same cycle only if the redirect's
instruction is in N and N is the commit block, which the back end never does:
it redirects before it commits the resolving instruction. The front end still
applies the redirect first and the commit second if both name N, and the
FTQ checker flags it.

Flush
~~~~~

===================== ===== ====== ===========================================
Signal                Dir   Width  Meaning
===================== ===== ====== ===========================================
s_flush_valid         in    1      A flush request. Held until ready.
s_flush_ready         out   1      The flush completes at this edge. A
                                   flop ANDed with s_flush_valid
                                   (combinational, input to output).
s_flush_kind          in    2      0 fence.i, 1 sfence.vma, 2 satp write.
s_flush_va_valid      in    1      sfence.vma names a VA (rs1 != x0).
s_flush_va            in    48     That VA.
s_flush_asid_valid    in    1      sfence.vma names an ASID (rs2 != x0).
s_flush_asid          in    16     That ASID.
===================== ===== ====== ===========================================

The back end raises a flush in the same cycle as the REPLAY redirect (keep 1)
past the fencing instruction. No block from the redirect target is fetched
before the flush completes, so every byte after the fence is read under the
new state. ``s_flush_ready`` rises two cycles after the request at the
earliest: a flush raised in cycle 0 is applied from cycle 1 and completes in
cycle 2, and fetch from the target starts in cycle 3.

=========== ==================== ================ =============== =====================================
Flush       Instruction cache    Micro-op cache   ITLB            In flight
=========== ==================== ================ =============== =====================================
fence.i     every line invalid   all lines        none            every MSHR and the fill register
                                                                  poisoned, prefetch queue flushed,
                                                                  fill builder cleared
sfence.vma  none                 all lines        by VA and ASID  walks dropped, fill builder cleared
satp write  none                 all lines        none            walks dropped, fill builder cleared
=========== ==================== ================ =============== =====================================

sfence.vma follows the privileged specification: with neither operand it
removes every entry, with a VA only the entries that map it (global ones
too), with an ASID only the non-global entries of that ASID, and with both
the non-global entries of that ASID that map the VA.

AXI4 read master
~~~~~~~~~~~~~~~~

================ ===== ====== ==================================================
Signal           Dir   Width  Meaning
================ ===== ====== ==================================================
m_axi_arvalid    out   1
m_axi_arready    in    1
m_axi_arid       out   4      Each of the 12 MSHRs owns one ID, 0 to 11.
m_axi_araddr     out   44     PA of the demanded 32-byte half.
m_axi_arlen      out   8      Always 1 (two beats).
m_axi_arsize     out   3      Always 5 (32 bytes).
m_axi_arburst    out   2      Always WRAP.
m_axi_rvalid     in    1
m_axi_rready     out   1      Always high once reset has ended.
m_axi_rid        in    4
m_axi_rdata      in    256
m_axi_rresp      in    2      SLVERR or DECERR marks the line as faulting.
m_axi_rlast      in    1
================ ===== ====== ==================================================

The first beat carries the demanded half and the second the other half.
Replies to different IDs may come in any order and interleave beat by beat.
At most 12 reads are outstanding and no two of them are for one line. At
most 8 of them are for lines of one instruction cache set (PA[11:6]). The
read address channel is driven from flops, so a read is offered one cycle
after its miss is found at the earliest. Once offered, a read is held
unchanged until m_axi_arready. An ID is offered again only after both beats
of its last read have been taken.

Line-invalidate probe
~~~~~~~~~~~~~~~~~~~~~

================ ===== ====== ==================================================
Signal           Dir   Width  Meaning
================ ===== ====== ==================================================
s_probe_valid    in    1      Invalidate the 64-byte line.
s_probe_ready    out   1      The probe is accepted at this edge.
s_probe_pa       in    38     PA[43:6] of the line.
m_probe_ack      out   1      One pulse per accepted probe, in order,
                              unless a reset of more than 8 cycles comes
                              first (see Reset).
================ ===== ====== ==================================================

The acknowledgement comes two cycles after the probe is accepted: a lookup
in the cycle of the probe, and its one way replay, have read their data by
then. Cycles with ``rst`` high are not counted (see Reset). After ``m_probe_ack`` no byte of the line read before the probe is delivered
in any later micro-op of a stream fetched after the acknowledgement, from
either cache or from a fill in flight. The acknowledgement never waits for
``m_uop_ready``, for the back end or for a flush.

Walk port
~~~~~~~~~

==================== ===== ====== =============================================
Signal               Dir   Width  Meaning
==================== ===== ====== =============================================
m_walk_req_valid     out   1      A walk request. Held until ready.
m_walk_req_ready     in    1
m_walk_req_vpn       out   36     VA[47:12].
m_walk_req_asid      out   16     ASID of the translation (see below).
m_walk_req_src       out   1      0 demand, 1 prefetch. At most one
                                  outstanding walk per requester.
s_walk_resp_valid    in    1      A walk response, in any order.
s_walk_resp_src      in    1      Requester of this response.
s_walk_resp_ppn      in    32     PPN of the leaf.
s_walk_resp_level    in    2      0 4K, 1 2M, 2 1G, 3 512G.
s_walk_resp_perm     in    7      Leaf bits {D, A, G, U, X, W, R}.
s_walk_resp_pf       in    1      Page fault during the walk.
s_walk_resp_af       in    1      Access fault during the walk.
==================== ===== ====== =============================================

The L2 TLB returns the leaf as it found it. The ITLB applies the checks of
the privileged specification for an instruction fetch: X must be set, U must
be set in U-mode and clear in S-mode, and A must be set (the front end never
sets A). A failed check or a response with ``pf`` gives an instruction page
fault, ``af`` an instruction access fault. Faulting translations are not kept
in the ITLB: the fault is handed to the lookup that asked for it, and a later
fetch of the page walks again. A leaf with W set and R clear, a misaligned
superpage, or a 512G leaf under Sv39 gives a page fault, and when both ``af``
and ``pf`` are set the access fault wins.

The ITLB translates with ``satp`` as it was in the cycle before, because the
port passes a register stage, and a walk request carries the ASID of that
registered value in the cycle of the lookup that started it. The request
leaves from registers and is offered from the cycle after that lookup, a
prefetch walk one cycle later when a demand lookup could have started a walk
in the same cycle. The L2 TLB walks with the ``satp`` that is current at the
port in the cycle in which it accepts the request.

A satp write or an sfence.vma is seen on ``s_flush_valid`` from the cycle in
which it is raised. From that cycle through the cycle in which the flush
completes, the ITLB starts no walk. From the cycle after the raise through
the completion it installs no translation and records no fault. The response
of every walk requested before the raise is dropped, whenever it arrives,
and also when it arrives in the raise cycle itself. A response that arrived
in the cycle before the raise is dropped too, because it has not been
installed yet. One that arrived two cycles before the raise is installed in
the raise cycle, under the ASID of the satp it was walked with, and an
sfence.vma removes it again if it covers it. A walk that is pending but not
yet offered on ``m_walk_req`` in the raise cycle is never offered. A dropped
response answers no lookup, the lookup walks again once the flush has
completed, and the next walk of that requester waits for the dropped one's
response. The lookup of a walk that was never offered walks again too.

Hence every request first offered after the cycle in which ``satp`` changes
carries the ASID of the new value, and the L2 TLB walks it with that value. A
request first offered in or before that cycle stays offered until ready, as
the handshake requires, and may be accepted and walked under the new
``satp``. It was requested before the raise, so its response is dropped.

For example, a satp write from ASID 1 to ASID 2 is raised in cycle 0 and
completes at the end of cycle 2. A prefetch lookup that misses in cycle 0
starts no walk. A demand walk requested in cycle -5 with ASID 1 and answered
in cycle 1 is dropped. Both lookups walk again from cycle 3, with ASID 2.

Privilege and satp
~~~~~~~~~~~~~~~~~~

============ ===== ====== =====================================================
Signal       Dir   Width  Meaning
============ ===== ====== =====================================================
priv         in    2      Current privilege: 0 U, 1 S, 3 M.
satp         in    64     MODE (0 Bare, 8 Sv39, 9 Sv48), ASID, PPN.
============ ===== ====== =====================================================

Both may change only together with a redirect (a trap, a trap return or a
satp write with its flush), and the front end applies the change with that
redirect. In M-mode and in Bare mode fetch is not
translated, and a VA with any of bits 47:44 set raises an instruction access
fault. Under Sv39, VA[47:39] must all equal VA[38], otherwise the fetch
raises an instruction page fault. The 64-bit redirect target must be the sign
extension of its bit 47 under Sv48 and Sv39 and have bits 63:44 clear
otherwise; a target that fails is treated as if every byte fetched from it
faulted in the same way. A predicted target is VA[47:0], zero-extended in
M-mode and Bare mode and sign-extended under Sv39 and Sv48. A jump whose
64-bit target differs from it is mispredicted, and the back end redirects it
to that target.

Register port
~~~~~~~~~~~~~

=============== ===== ====== ==================================================
Signal          Dir   Width  Meaning
=============== ===== ====== ==================================================
s_reg_valid     in    1      An access.
s_reg_ready     out   1      Accepted at this edge. Low during reset.
s_reg_write     in    1      Write (1) or read (0).
s_reg_addr      in    12     Byte address, 8-byte aligned.
s_reg_wdata     in    64
s_reg_rvalid    out   1      Read data, in the first cycle after the
                             accepted read with ``rst`` low, unless a reset
                             of more than 8 cycles comes first (see Reset).
s_reg_rdata     out   64
=============== ===== ====== ==================================================

Reset
-----

While ``rst`` is high every valid and every ready output and ``m_probe_ack``
are low, and the
block's own state is cleared: the valid bits of both caches and of the ITLB,
every queue, every pointer and every MSHR. A read that was outstanding on AXI
when reset was asserted may still return after reset; its beats are taken and dropped, because no MSHR owns the ID, and no new
read is issued for 128 cycles after reset so that such replies drain before
an ID is used again. The L2 TLB must not answer, after reset, a walk
requested before it; such a response is ignored. The L2 keeps its own state.

An acknowledgement or read data that is owed when ``rst`` rises is given
after the reset, because the L2 and the register master keep their state.
Cycles with ``rst`` high are not counted in these delays. For example, a probe accepted in
cycle T with ``rst`` high from T+1 to T+3 is acknowledged in T+5, the second
cycle after reset, and with ``rst`` high from T+2 to T+4 in T+5, the first
cycle after reset. A read accepted in cycle T with ``rst`` high from T+1
returns its data, as read in cycle T, in the first cycle after reset. The
acknowledgements keep their order, and one owed over a reset comes ahead of
any for a probe accepted after it. A reset of more than 8 cycles drops
whatever is owed. The owed state is known only after such a reset, so the
reset at power-up must last at least 9 cycles.

Redirects and commits that are valid while ``rst`` is high are ignored, also
in the last reset cycle. A flush is not accepted while ``rst`` is high. If
the back end still holds it valid when reset ends, it is taken as a request
raised in the first cycle after reset.

After ``rst`` falls the predictor sweeps its arrays to zero for 256 cycles.
The register port and ``s_probe`` are ready from the first cycle after reset,
``s_flush`` from the first cycle with no flush in progress. A redirect received
during the sweep or in the first cycle after reset is held (the last one, if
several arrive) and prediction starts from its target when the sweep ends.
With no redirect, fetch starts at the reset vector 0x8000_0000.

Micro-op format
---------------

Every micro-op is 64 bits. Most micro-ops carry the 32-bit encoding of their
instruction, after RVC expansion, and a few fields that say how the
instruction was split or joined.

======== ========= ===========================================================
Bits     Field     Meaning
======== ========= ===========================================================
63:60    LOFF      Halfword offset of the instruction start from the entry of
                   the micro-op cache line that holds it (0 from the decoder
                   when no line is being built). It is not part of the
                   delivered stream's comparison.
59       RVC       The instruction (for a fused pair, the first one) is 16 bits.
58       LAST      Last micro-op of its instruction.
57:56    KIND      0 single, 1 cracked part, 2 fused pair, 3 exception.
55:54    PART      Part number of a cracked instruction, else 0.
53:51    FKIND     Pair kind of a fused micro-op (KIND 2), else 0.
53:49    CAUSE     Exception cause of an exception micro-op (KIND 3).
48       HIHALF    Exception micro-op: the fault is on the second half of a
                   32-bit instruction whose first half lies in the page or
                   line before. The faulting address is PC + 2.
47:36    FIMM      Fused micro-op: bits 31:20 of the second instruction.
35       BRVC      Fused micro-op: the second instruction is 16 bits.
34:32    zero
31:0     INSN      Expanded 32-bit encoding. For an illegal instruction, its
                   bits as fetched (a 16-bit one zero-extended). Zero for a
                   fetch fault.
======== ========= ===========================================================

Fields not used by a kind are zero. The delivered stream is compared on bits
59:0 and on the PC and FTQ index of each micro-op.

RVC expansion
~~~~~~~~~~~~~

A 16-bit instruction is expanded to the 32-bit instruction that the RVC
chapter of the unprivileged specification names as its expansion, encoded
with every field as that instruction's standard encoding gives it. The
choices this leaves are fixed as follows:

* c.nop is ``addi x0, x0, 0``, c.mv is ``add rd, x0, rs2``, c.li is
  ``addi rd, x0, imm``, c.addi16sp is ``addi x2, x2, imm``, c.addi4spn is
  ``addi rd', x2, imm``, c.j is ``jal x0, imm``, c.jr is ``jalr x0, 0(rs1)``,
  c.jalr is ``jalr x1, 0(rs1)``, c.ebreak is ``ebreak``.
* Hint forms (c.nop with a nonzero immediate, c.li, c.lui, c.mv, c.add,
  c.addi, c.slli with rd = x0, c.slli64) expand like their non-hint forms, so
  c.nop and c.addi with any immediate are ``addi rd, rd, imm``, and c.srli64
  and c.srai64 are shifts by 0.
* Reserved encodings are illegal: the all-zero halfword, c.addi4spn with a
  zero immediate, c.lw/c.ld/c.flw family with none reserved, c.addi16sp with
  a zero immediate, c.lui with a zero immediate, c.jr with rs1 = x0, c.lwsp
  and c.ldsp with rd = x0, c.addiw with rd = x0, the reserved c.srli/c.srai/
  c.andi/c.sub group encodings (funct6 100111 with funct2 10 or 11), and
  any encoding of quadrant 0, 1 or 2 that the chapter lists as reserved or
  as RV32-only or RV128-only (c.flw, c.fsw, c.flwsp, c.fswsp, c.lq, c.sq).

Legal instructions
~~~~~~~~~~~~~~~~~~

Legal are the encodings of RV64I, M, A, F, D, Zicsr, Zifencei, the C
extension as above, and the privileged instructions ecall, ebreak, mret,
sret, wfi and sfence.vma. Every field that the specifications fix must have
its fixed value (funct7, funct3, funct5, the zero register fields of fence.i,
ecall and friends, shift amounts below 64, fmt and rs2 selector fields). Every instruction with a rounding-mode field is illegal with a static
rounding mode of 5 or 6, including conversions whose result is exact. fence
takes any fm, pred, succ, rd and rs1, while fence.i needs its immediate, rs1
and rd to be zero. Every CSR number is legal at decode: an access the back
end refuses traps after its normal micro-op. A halfword whose low bits are 11
starts a 32-bit instruction, so the 48-bit and longer prefixes are illegal
32-bit instructions. Every other encoding is illegal and gives
an exception micro-op with cause 2 and the bits as fetched.

Cracking
~~~~~~~~

============================================== ===== ==========================
Instruction                                    Parts Parts in order
============================================== ===== ==========================
jal with rd != x0                              2     jump, link
jalr with rd != x0 (not fused)                 2     jump, link
sb, sh, sw, sd, fsw, fsd (and their C forms)   2     address, data
AMO other than lr and sc                       2     load, store
every other legal instruction                  1
============================================== ===== ==========================

Each part of a cracked instruction has KIND 1, PART its number from 0, and
LAST set on the last part. Every part carries the same INSN, RVC, PC and FTQ
index. No instruction has more than 8 micro-ops, so every instruction can be
held by one micro-op cache line.

Fusion
~~~~~~

Two instructions A and B fuse into one micro-op when, in the committed
instruction sequence, B is the instruction right after A, B starts at A's PC
plus A's length, both lie wholly inside one aligned 32-byte window, neither is
illegal or faulting, and the pair matches a row below (after RVC expansion).
The sequence is scanned from the oldest instruction, and an instruction that
was fused as B is never the A of another pair.

===== ============== ============================== ==============================
FKIND Name           A                              B
===== ============== ============================== ==============================
1     LUI_ADDI       lui rd, imm (rd != x0)         addi rd, rd, imm
2     LUI_ADDIW      lui rd, imm (rd != x0)         addiw rd, rd, imm
3     AUIPC_ADDI     auipc rd, imm (rd != x0)       addi rd, rd, imm
4     AUIPC_JALR     auipc rd, imm (rd != x0)       jalr rd, imm(rd)
5     AUIPC_JR       auipc rd, imm (rd != x0)       jalr x0, imm(rd)
6     ZEXT_W         slli rd, rs1, 32 (rd != x0)    srli rd, rd, 32
===== ============== ============================== ==============================

The fused micro-op has KIND 2, LAST 1, INSN and RVC of A, FKIND, FIMM
equal to bits 31:20 of B's expanded encoding, and BRVC set when B is 16 bits.
Its PC is A's PC and its FTQ index A's, and the pair ends at A's PC plus both
lengths (auipc and c.jr at 0x1008 end at 0x100E). A fused jalr is not
cracked.

The back end resolves a fused pair as one instruction, but the redirect and
the commit describe it differently:

* A redirect names A. ``s_redirect_offset`` and ``s_redirect_rvc`` are A's,
  while ``s_redirect_type`` and ``s_redirect_taken`` are B's (none and not
  taken when B is not a jump).
* The commit describes B. ``s_commit_offset`` and ``s_commit_rvc`` are B's,
  with B's type, direction and target, because the predictor learns the
  block end from them. An end recorded on A would never be predicted, since
  the decoder ignores a taken end inside a pair.

For example, for ``auipc ra`` at 0x1010 and ``jalr ra`` at 0x1014, a
redirect carries offset 8, RVC 0 and type call, and the commit carries
offset 10, RVC 0 and type call.

The rule depends only on the committed sequence. The decoder must therefore
never split a pair that it can see, whatever the decode groups, block
boundaries, line boundaries or predictions are: a predicted-taken end on A is
ignored (see predecode correction), and a micro-op cache line never ends
between A and B. The back end takes interrupts only between micro-ops.

Exception micro-ops
~~~~~~~~~~~~~~~~~~~

The first instruction that touches a faulting byte becomes a single exception
micro-op with KIND 3, LAST 1 and the cause of the fault: 12 for a page fault,
1 for an access fault (PMP, a walk's access fault, an address out of range or
an RRESP error on the line). For a 32-bit instruction whose first half is
good and second half faults, HIHALF is 1. RVC is 0 for every fetch fault,
HIHALF included. An illegal instruction gives
cause 2 with the instruction bits and its RVC flag. Nothing is fetched after an
exception micro-op in its stream, so it is the last micro-op until the next
redirect. The front end never raises anything; the back end traps only if the
micro-op commits.

Delivery rules
--------------

* Micro-ops are delivered in program order of the predicted path, each once.
* The FTQ index of a micro-op is that of the block holding its instruction's
  first halfword.
* Every micro-op on the committed path equals the expansion above, whatever
  the predictors do.
* A block ends at a predicted-taken end only on the last halfword of a jump
  or branch. When the decoder finds a predicted-taken end that is not the end
  of a jump or branch (a stale predictor entry, or an end inside an
  instruction), it ignores the end, removes the younger blocks and continues
  on the sequential path (predecode correction). The instruction at that end
  is delivered exactly as on the sequential path, so fused pairs stay fused.
  The final predictor stage never makes that end taken again.
* A predicted-taken 32-bit branch whose last halfword lies past the block's
  second window is still fetched whole: the front end reads the extra window.
  No instruction of a block whose end lies in the extra window starts there,
  whether the end is taken or not. When such an end is stale, the block ends
  with its second window and the instruction on the extra window's first
  halfword starts the next block. For example,
  take a block from 0x80001000 whose taken end is a bne at 0x8000103e. If
  its four bytes become two c.add, the block ends at 0x80001040, and the
  c.add at 0x80001040 is delivered with the next block's FTQ index and
  offset 0, as are a c.j or a fence.i there.

Criticality
-----------

The front end measures how long each back-end redirect starves the core and
keeps the micro-op cache lines at the target of a costly one. A redirect
received in cycle r is measured unless its cause is RET or its branch type is
RET. Its front-end idle count is the number of cycles from r+1 on in which
``m_uop_valid[0]`` is low while ``iq_empty`` is high. Counting ends before
the first cycle after r in which ``m_uop_valid[0]`` is high, or after cycle
r' if the back end sends another redirect in cycle r' first, and the count
saturates at 127. Cycle r+1 counts whenever ``iq_empty`` is high in it,
because no micro-op is offered then.

The count belongs to the first block of the new path (the block after N).
When that block commits, its ``s_commit_stall`` is added. The redirect is
critical when the count is at least CRIT_FE_THRESH and the sum is greater
than CRIT_TOTAL_THRESH, with both registers as they are in the cycle after
the commit arrives. The micro-op cache lines whose entry lies in the
CRIT_WINDOWS windows from the window of the block's start then become
priority lines, which replacement passes over, with the sum (saturated at
127) as their cost and at most UOC_PRIO_CAP of them in a set. The front end
tracks four redirects whose blocks have not committed. A fifth replaces the youngest of them, and a block that
leaves the FTQ without a commit of its own is not measured.

For example, with the default thresholds, take a redirect in cycle 100 with
``iq_empty`` high throughout and the first micro-op offered in cycle 111.
Cycles 101 to 110 count, so the count is 10. A commit that reports 11 stall
cycles makes the redirect critical with a cost of 21. A report of 10 stall
cycles does not, and neither does a first micro-op in cycle 110 (count 9)
with any stall.

Meeting requests
----------------

================================== ============================================
Pair                               Outcome
================================== ============================================
redirect and commit of index N in  redirect first, then commit (the checker
one cycle                          flags it as a back-end fault)
redirect and a flush in one cycle  the flush completes before the redirect
                                   target is fetched
redirect while a flush is held     the flush completes as usual. Fetch from
valid                              the later target may or may not wait for
                                   it.
two squash sources in one cycle    the oldest squash point wins, by block and
                                   then by offset; a back-end redirect is
                                   always the oldest
probe and an MSHR of the line      the MSHR is poisoned: its data is written
                                   nowhere and served to nobody, and a new miss
                                   to the line waits until it retires
probe, fence.i, a miss or a        the line still counts as in flight: a probe
prefetch and a line between its    or fence.i leaves it invalid when it is
last beat and its fill write       written, a demand miss waits for the write,
                                   and a prefetch is dropped
probe and a fill writing the line  the probe is ordered after the fill: the
in the same cycle                  line is written and then invalidated
probe and a line being streamed    the stream's bytes read before the probe
to the decoder                     are delivered (they are older than the
                                   probe) but never cached; bytes read after
                                   are fetched again
probe and a fill-builder line      the line is dropped
micro-op cache fill and a fetch    the lookup is ordered before the fill, so
lookup of its set in one cycle     a line being replaced is either read whole
                                   before the write or missed and decoded
                                   again. While the fill buffer holds three
                                   lines, or two with a third being built
                                   and a line read, fetch lookups wait until
                                   the buffer's head line is written.
probe in the same cycle as a       the lookup is ordered before the probe; the
demand lookup hitting the line     acknowledgement waits until its data read
                                   has finished, which takes one cycle and
                                   never depends on the back end
fence.i and walks or fills         fills in flight are poisoned; walks go on
sfence.vma or satp and walks       walks in flight are dropped
sfence.vma or satp and fills       fills go on (caches are physically tagged)
redirect in the decoder's wake     the woken decoder starts on the redirect
cycle                              target only; nothing from before the
                                   redirect is decoded
demand and prefetch for one line   the demand waits on the prefetch MSHR
demand and prefetch for the last   the demand gets it and the prefetch is
free MSHR in one cycle             dropped
demand miss with all 12 MSHRs      the miss takes the first MSHR to free; no
busy                               prefetch allocates before it
miss to a set with 8 lines in      the miss waits until one of them retires
flight                             (fill written, or last beat of a poisoned
                                   or failed line). A demand miss takes the
                                   freed way before any prefetch of the set.
                                   From the cycle after a demand miss finds
                                   no room until its next lookup, no prefetch
                                   of any set takes an MSHR, so an MSHR that
                                   retires in that time stays free for it.
two prefetches for one line        the second is dropped
================================== ============================================

Register map
------------

All registers are 64 bits. Unlisted addresses, and the bits above a
register's field, read as zero and ignore writes.

======== ==================== ====== ======= ====================================
Address  Name                 Access Reset   Meaning
======== ==================== ====== ======= ====================================
0x000    CTRL                 RW     0x1     bit 0: micro-op cache enable
0x008    CRIT_FE_THRESH       RW     10      front-end idle threshold, 7 bits
0x010    CRIT_TOTAL_THRESH    RW     20      total idle threshold, 8 bits
0x018    CRIT_WINDOWS         RW     4       windows prioritized per request, 4 bits
0x020    UOC_PRIO_CAP         RW     2       priority lines per set, 3 bits
0x028    UOC_HALF_LIFE        RW     256     set accesses per aging step, 16 bits
0x100    PMPCFG0              RW     0       pmp0cfg to pmp7cfg
0x108    PMPCFG2              RW     0       pmp8cfg to pmp15cfg
0x180+8i PMPADDRi             RW     0       i = 0..15, PA[43:2] in bits 41:0
0x400+8i COUNTERi             RW     0       48-bit event counters, below
======== ==================== ====== ======= ====================================

Writes take effect in the cycle after they are accepted. Addresses that are
not 8-byte aligned are unmapped. A PMP write empties the ITLB but not the
micro-op cache, so code already held there is delivered under the old PMP
state until a flush empties the cache. Software must follow a PMP change
with an sfence.vma with neither operand, as the privileged specification
requires.

The micro-op cache enable bit (CTRL bit 0) may be written at any time, also
in the cycle of a redirect, and a change never drops or repeats a micro-op.
It applies to the blocks that the probe plans after the write. A block
planned with the bit clear is served by the decoder from its start, or from
the point where the cache lines of an older block planned with the bit set
end inside it. Code already planned for the micro-op cache is still
delivered once and in order. Fills stop in the cycle the bit is cleared, and
the lines already in the cache stay valid, so setting the bit again finds
them.

A PMP entry with L set ignores writes, and a locked TOR entry also protects
the pmpaddr below it. pmpcfg bits 6:5 read as
zero and W is cleared when R is clear. The PMP grain is 4 KiB (G = 10 in the
privileged specification), so every region is a whole number of pages: in
NAPOT mode pmpaddr bits 8:0 read as ones, in OFF and TOR mode bits 9:0 read
as zeros, and those bits keep the value written. NA4 is not selectable, and
a write of NA4 sets NAPOT. The rest of the PMP rules (TOR, NAPOT, lowest entry
wins, M-mode checked only against locked entries, no match in S or U mode
faults) follow the privileged specification. Counters see their events one
cycle late, wrap at 48 bits, and a write replaces the events of its cycle.
UOPS_UOC, UOPS_DEC, EARLY_WAKES, EMPTY_CYCLES and the micro-op cache
counters (UOC_LOOKUPS, UOC_HITS and UOC_FILL_LINES to UOC_FILL_FLUSHED) see
their events two cycles late, because the selector and the micro-op cache
register them before the counter block. Counters 19 to 31 of the counter
block are unmapped.

=== =================== =====================================================
i   Counter             Counts
=== =================== =====================================================
0   UOPS_UOC            micro-ops written to the queue from the micro-op cache
1   UOPS_DEC            micro-ops written to the queue from the decoder
2   UOC_LOOKUPS         fetch-time micro-op cache lookups
3   UOC_HITS            fetch-time micro-op cache hits
4   EARLY_WAKES         decoder wakes ahead of a micro-op cache miss
5   EMPTY_CYCLES        cycles with no valid lane while iq_empty is high
6   SQ_DIR              back-end redirects, cause DIR. SQ_DIR to
                        SQ_REPLAY see a redirect two cycles after it
                        arrives, one cycle later than other events,
                        because the port is registered first.
7   SQ_TARGET           cause TARGET
8   SQ_RET              cause RET
9   SQ_MISFETCH         cause MISFETCH
10  SQ_EXC              cause EXC
11  SQ_XRET             cause XRET
12  SQ_REPLAY           cause REPLAY
13  SQ_OVERRIDE         predictor overrides
14  SQ_PREDECODE        predecode corrections
15  CYCLES              cycles since reset. A read accepted in the
                        first cycle after reset returns 0, and one
                        accepted k cycles later returns k.
16  UOC_FILL_LINES      micro-op cache lines finished by the fill builder
17  UOC_FILL_FULL       finished lines dropped because the fill buffer
                        was full
18  UOC_FILL_FLUSHED    finished lines that a probe dropped on their way
                        into the fill buffer
=== =================== =====================================================

The C header sw/br_ifu_regs.h gives the same map.
