Brora-IFU microarchitecture
===========================

A decoupled predictor (br_npc) writes one block per cycle into the 24-entry
fetch target queue (br_ftq). The selector (br_sel) walks the queue with the
fetch pointer and sends the blocks to the decoder path: the instruction cache
(br_icache, with br_itlb) reads each block's windows, the decoder (br_dec)
turns them into micro-ops, and br_sel writes those into the 64-entry micro-op
queue that drives ``m_uop``. When the decoder path is idle, the block in the
predictor's P0 stage is read from the instruction cache in the same cycle
(the bypass read), so a redirect reaches the micro-op queue in five cycles.
The micro-op cache (br_uoc), the prefetcher (br_pfe), TAGE-SC-L (br_tage),
ITTAGE with the return stack (br_ind) and br_crit plug into the same
interfaces later.

This page gives the contracts between the units. Widths and encodings are the
macros of rtl/br_defs.vh; a signal written ``x[N]`` below is a flat vector of
N elements, element i in the i-th slice.

Pipelines
---------

======== ==================================================================
Stage    Work
======== ==================================================================
P0       PC register, micro-BTB lookup and next PC (one-cycle loop). BTB,
         bimodal and ITTAGE reads start. The bypass read of the block's
         windows starts.
P1       BTB result with the bimodal direction and the return stack top;
         re-steer P0 with one bubble on disagreement. Block written into
         the FTQ, and the TAGE tagged tables are read. D1 of a bypass-read
         block.
P2       TAGE tag match, corrector sum and loop lookup.
P3       Override request from TAGE or ITTAGE. A block that has passed P3
         may be delivered.
F1       Demand read dispatched from the FTQ: ITLB lookup, tag compare and
         the predicted way's data read in parallel. A wrong way replays once.
D1       Instruction starts, up to 6 per cycle across windows, blocks,
         pages and one predicted-taken end. Predecode check.
D2       RVC expansion and decode.
D3       Cracking and fusion.
D4       Micro-op formatting. Holds its output while the queue does not
         take it, and stalls D1 to D3 behind it.
======== ==================================================================

A redirect received in cycle 0 loads the P0 PC, so P0 runs in cycle 1, the
bypass data reaches D1 in cycle 2 and D4 writes the micro-op queue in cycle 5.

FTQ pointers and ages
---------------------

An FTQ pointer is ``{wrap, index}`` with index 0 to 23. Pointer a is older
than pointer b when the wraps are equal and a's index is lower, or when they
differ and a's index is higher. rtl/br_func.vh holds the compare and the
increment as functions for module bodies.

Inside a block, the position of an instruction is its halfword distance from
the block's start window base, ``rel = (VA[5:1] - {start[5], 4'b0}) mod 32``,
extended to six bits for the halfwords of a crossing instruction past the
second window (32 to 34).

The squash bus
--------------

br_ftq drives one squash broadcast per cycle, combinationally from
``s_redirect`` and from the units' squash requests. Every unit removes each
piece of work that is younger than the squash point: any block younger than
``sq_ptr``, and the work of block ``sq_ptr`` whose rel is above ``sq_rel``
(or equal to it when ``sq_keep`` is low). A back-end squash
(``sq_backend``) also clears the micro-op queue and the whole decoder path,
because everything in them is younger than a delivered instruction. The
oldest of several squash requests in one cycle wins.

============= ======= ========================================================
Signal        Width   Meaning
============= ======= ========================================================
sq_valid      1       Squash this cycle.
sq_ptr        6       Block N.
sq_rel        6       Position of the resolving instruction in N.
sq_keep       1       That instruction survives.
sq_backend    1       Back-end redirect.
sq_src        2       BR_SQSRC_*.
sq_target     48      Where prediction restarts (block N+1's start).
============= ======= ========================================================

br_npc (predictor front)
------------------------

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
sq_*                    in           Squash bus; restart P0 at sq_target.
fetch_hold              in    1      Hold P0 (a flush is in progress).
sweep_busy              out   1      Macros are being swept after reset.
p0_valid                out   1      P0 holds a block start. It comes from
                                     registers only, so a re-steer or squash
                                     in the same cycle can still kill the
                                     block, which then does not enqueue.
p0_pc                   out   48     Its start PC.
enq_valid               out   1      P1 block for the FTQ.
enq_ready               in    1      The FTQ takes it (not full).
enq_start               out   48
enq_end_rel             out   6      Exclusive end, rel of the first halfword
                                     after the block (32 when size-limited).
enq_br_valid            out   1      The block ends at a known branch.
enq_br_type             out   3
enq_br_rvc              out   1
enq_taken               out   1      Predicted taken.
enq_target              out   48     Predicted target when taken.
enq_meta                out   16     Predictor state for training.
bim_taken               in    1      Bimodal base direction for the P1 block
                                     (from br_tage).
tage_steal              in    1      Keep P0 off for this cycle (br_tage
                                     sweeps or must train).
ras_top_valid, ras_top  in    1, 48  Return stack top (br_ind). A return in
                                     the P1 block takes it as its target.
p0_fire                 out   1      The P0 block moves to P1.
p1_valid                out   1      P1 holds a block.
p1_ret_pc               out   48     PC after the P1 block's ending branch.
tr_valid                in    1      Training from commit.
tr_start                in    48     Block start.
tr_br_valid             in    1
tr_br_off               in    5      VA[5:1] of the branch start.
tr_br_type              in    3
tr_br_rvc               in    1
tr_taken                in    1
tr_target               in    48
tr_mispred              in    1
tr_meta                 in    16
======================= ===== ====== ==========================================

br_ftq (fetch target queue)
---------------------------

Holds the blocks from P1 until commit. Entry fields: start, end_rel, branch
valid, type, RVC, taken, target, break (the next block starts a new stream:
a predicted-taken end or a squash), meta, and later the present bit, first
uncovered PC and fault tag. Pointers: tail, fetch, commit (probe and prefetch
later) and final (every block older than it has passed P3).

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
enq_*                   in           From br_npc.
enq_ready               out   1      Not full. Nothing is taken in a squash
                                     cycle.
tail_ptr                out   6      Pointer the next enqueue gets.
s_redirect_*            in           Top-level redirect port.
pd_valid                in    1      Predecode correction from br_dec.
pd_ptr                  in    6      Block N.
pd_rel                  in    6      Start of the instruction at the false end.
pd_end_rel              in    6      Its exclusive end. N is rewritten to end
                                     here with no branch and no break.
pd_target               in    48     Its end address: prediction restarts here.
ov_valid                in    1      P3 override of block ov_ptr (br_tage OR
ov_ptr                  in    6      br_ind).
ov_taken                in    1      New direction of its ending branch.
ov_target               in    48     Where prediction restarts.
enq_fault               out   2      Fault tag the enqueuing block gets.
sq_*                    out          Squash bus.
sq_brtype               out   3      Type of the rewritten ending branch of
                                     sq_ptr when keep is set, else
                                     BR_BRT_NONE.
sq_taken                out   1      Its rewritten direction.
sq_ret_pc               out   48     PC after it (the return address of a
                                     call).
fetch_valid             out   1      fetch_ptr names a queued block.
fetch_ptr               out   6
fetch_start             out   48     Fields of that block.
fetch_end_rel           out   6
fetch_brk               out   1
fetch_target            out   48
fetch_fault             out   2      BR_FAULT_* for every byte of the block
                                     (a redirect target that failed the
                                     canonical or range check).
fetch_present           out   1      Present bit (written by br_pfe).
fetch_uncovered         out   48     First uncovered PC.
fetch_adv               in    1      Advance the fetch pointer. Also allowed
                                     when fetch_ptr equals tail and an enqueue
                                     happens in the same cycle (bypass).
final_ptr               out   6      Blocks older than this passed P3.
s_commit_*              in           Top-level commit port.
tr_*                    out          Training to br_npc, br_tage and
                                     br_ind.
tr_ptr                  out   6      Pointer of the committed block.
commit_ptr              out   6
count                   out   5      Occupancy, for checkers.
probe_ptr, prefetch_ptr out   6      Pointers walked by br_pfe.
probe_adv, prefetch_adv in    1
pr_valid                in    1      Probe result for block pr_ptr: present
pr_ptr                  in    6      bit and first uncovered PC. Until it is
pr_present              in    1      written a block is uncovered from its
pr_uncovered_pc         in    48     start.
priv, satp_mode         in           For the redirect target check.
======================= ===== ====== ==========================================

The queue depth is a parameter (DEPTH, 24 in the design) so the proofs can
run at 4 to 6 entries.

A squash at N sets tail to N+1 and rewrites N: a back-end squash with keep
ends N after the resolving instruction with that branch's outcome, without
keep ends N just before it; break is set in both cases. If the fetch pointer
is past N it moves back to N+1.

br_sel (dispatch, merge and micro-op queue)
-------------------------------------------

Walks the FTQ at the fetch pointer and issues demand reads. Each read covers
one or two windows of one block, never crossing a 4 KiB page; a block needs
one to three reads. For each read it pushes a descriptor into br_dec's fetch
buffer in the same cycle. When the decoder path is idle (fetch pointer at the tail, nothing
outstanding, no back-end squash) and br_npc offers a P0 block, it issues the
bypass read for the block's first two windows (one if the second lies on the
next page), without waiting for the previous block's P1 check, and pushes
the descriptor in the next cycle from the P1 enqueue. The descriptor has
``drop`` set when P1 does not enqueue that block right behind the blocks
already read (a re-steer or squash killed it, the previous block still has
windows to read, or the queue is full or held). Only a back-end squash, with
``dm_kill``, holds requests back; a request in a front-end squash cycle is
issued and br_dec marks its descriptor dead or cut.

br_sel writes D4's output into the micro-op queue and drives ``m_uop``. A
lane is offered only when its block is older than final_ptr.

Demand port (br_sel to br_icache):

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
dm_req_valid            out   1
dm_req_ready            in    1
dm_req_win              out   43     VA[47:5] of the first window.
dm_req_two              out   1      Read the next window too (same page).
dm_kill                 out   1      Drop every outstanding demand response.
dm_resp_valid           in    1      Responses come in request order.
dm_resp_data            in    512    Window 0 in [255:0], window 1 above.
dm_resp_fault           in    4      BR_FAULT_* for each window.
======================= ===== ====== ==========================================

Descriptor push (br_sel to br_dec):

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
fb_push                 out   1
fb_space                in    4      Free descriptor slots in br_dec.
fb_ptr                  out   6      Block of this read.
fb_win                  out   43     First window.
fb_two                  out   1      Two windows.
fb_stream               out   1      The block starts a new stream: decoding
                                     starts at fb_start (else it continues on
                                     the instruction chain).
fb_start                out   48     Block start.
fb_end_rel              out   6      Block end.
fb_brk                  out   1      A new stream follows the block.
fb_last                 out   1      Last read of the block.
fb_drop                 out   1      Bypass read whose block P1 did not
                                     enqueue right behind the blocks read.
fb_fault                out   2      Fault tag of the whole block.
======================= ===== ====== ==========================================

br_dec output (D4 to br_sel):

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
d4_valid                out   6      Lanes valid from 0.
d4_uop                  out   6x64
d4_pc                   out   6x48
d4_ptr                  out   6x6
d4_ready                in    1      The queue takes every valid lane.
======================= ===== ====== ==========================================

br_dec also drives ``pd_*`` to br_ftq and the fill-builder port for br_uoc.

br_icache and br_itlb
---------------------

The demand port is above. The ITLB lookup is combinational inside F1:

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
dl_valid / pl_valid     in    1      Demand / prefetch lookup.
dl_vpn / pl_vpn         in    36     VA[47:12].
dl_hit / pl_hit         out   1      A translation or a fault is known.
dl_ppn / pl_ppn         out   32
dl_fault / pl_fault     out   2      BR_FAULT_* (valid with hit).
======================= ===== ====== ==========================================

A lookup that misses starts a walk for its requester (one outstanding each)
and is repeated by the cache until it hits. PMP entries come from the register
block as ``pmp_cfg[16x8]`` and ``pmp_addr[16x42]``, as written. br_pmp applies
the 4 KiB grain itself: TOR compares pmpaddr bits 41:10, NAPOT takes bits 8:0
as ones, and A = NA4 (which the register block never stores) is taken as
NAPOT, so a region is always whole pages and the per-page check is exact.

br_icache also has the prefetch port (``pf_req_valid``, ``pf_req_ready``,
``pf_req_pa``, best effort, below demand), the probe port, the fence.i flush
(``fencei_valid``, ``fencei_ready``), and the AXI master.

Unit notes
----------

br_npc
~~~~~~

The micro-BTB holds 64 entries with 16-bit partial tags (VA[16:1] ^
VA[32:17] ^ VA[47:33]); the lowest matching entry wins and allocation is
round-robin. The main BTB is 16 macros of 256 x 64 bits: 4 ways by 4 banks,
1,024 sets, one entry per row, so a training write never needs a
read-modify-write. The set is VA[14:5] ^ VA[24:15] ^ VA[4:1] (bank set[1:0],
row set[9:2]) and the tag {VA[4:1], VA[34:15] ^ VA[47:35]}. An entry holds
valid, type, RVC, the branch start rel, target VA[30:1] and the tag; the
target's upper bits come from the block start, and a branch whose target
lies outside that 2 GiB region is not allocated. enq_meta carries the BTB
hit and way and the micro-BTB hit and index, so commit trains without a
lookup. Training waits in a four-entry queue and writes when P0 reads
another bank or is stalled, or takes a P0 cycle when the queue is full.

br_ftq
~~~~~~

A redirect into an empty queue still raises the squash and restarts
prediction. enq_ready is simply not full, and nothing is taken in a squash cycle. A block enqueued in cycle
t reaches P3 in cycle t+2 and is older than final_ptr from cycle t+3. A
predecode correction, override or probe result that names a block no longer
in the queue is ignored.

An override at block N becomes a squash with ``sq_src`` OVERRIDE and keep
set at N's ending branch (``sq_rel`` is N's end minus the branch length).
N keeps its end, branch type and RVC bit, and takes ``ov_taken``, the new
target and a break bit equal to ``ov_taken``. Between an override and a
predecode correction in one cycle the older block wins, and the correction
wins on the same block, because it says that the overridden branch is not
there.

br_icache
~~~~~~~~~

A hit answers one cycle after the request, a way replay one cycle later, a
miss two cycles after its line is filled. dm_kill drops the responses of
requests accepted before it; a request accepted in the kill cycle is kept.
fence.i comes with dm_kill, and no demand request is issued in its cycle. A
completed fill waits for at most two demand reads. A prefetch is taken into
a stage register and filtered against the tags and MSHRs in the next cycle.
The stage holds while fewer than two MSHRs are free (pf_req_ready is then
low), and a line that is present or already held is dropped. Windows delivered up to the cycle of a
probe acknowledgement count as read before the probe.

br_dec
~~~~~~

The fetch buffer holds 8 descriptors with their windows; response data is
written at the read pointer plus the data count and descriptors go into the
free tail slot every cycle, so neither write waits on the push. D1 sees
three entries, so a group runs through a short block that ends taken and on
into the target stream. D1 is two modules. br_dec_view lays the halfwords of
those entries out along the instruction chain from the decode position and
gives the first six instructions on it, and br_dec_align picks the group,
pops entries and loads the D2 register. The group size is kept one-hot, so
it only steers the selects of the pop count and the next position, which are
compared for every lane in parallel. The next position is kept as its low
bits and a small code that names its window, and the window address is
picked last. A bypass entry (pushed in the cycle its response arrives) is
decoded in that cycle only when it starts a stream, from its start and
windows alone. One that continues a stream waits a cycle in the buffer like
any other entry, and so does a bypass entry behind a stored head, so the
pushed fields only reach D1's position arithmetic through the head's start.
The pushed stream bit only gates the head. The decode position is chosen by
the stored head's stream bit, because a pushed head is only taken when it
starts a stream. D1 takes a bypass entry to hold two windows. Its size, end,
break and drop bits are registered and applied one stage later, when lanes
past the end, lanes that reach into a window the read did not fetch (a
one-window read at a page end) or lanes of a dropped read leave D2 and D1
rewinds to the first removed lane. For example, a 4-byte instruction at
halfword 15 of a one-window read is removed in D2 and decoded again from the
stored entry, where it waits for the next read. D1 cuts a group in front of
a possible fused-pair head whose successor it cannot see yet. At a predecode
correction the instruction at the false end is held back when its upper half
was never fetched or when it may head a fused pair, and is delivered with
the corrected stream. It is copied from its D2 lane in the cycle after the
correction is raised, while D1 waits for the squash, so the select of the
correcting lane stays off the holding registers. A squash that names the
first instruction of a fused pair with keep set would drop the second one
inside the decoder, so a front-end squash on a fused pair names the second
instruction. D2 checks that each pair of neighbours lies in one window, the
second right after the first, and D3 pairs them from that flag and the
decoded kinds.

br_sel
~~~~~~

The bypass read is offered only while dm_req_ready is high and br_dec has
two free descriptor slots, and reads two windows whenever the page allows. No request or descriptor is issued in a back-end squash cycle. The micro-op queue is a
circular buffer of 8 banks by 8 rows. A lane whose pointer equals final_ptr
with the other wrap bit is offered too: that is a full queue in which every
block has passed P3.

br_tage (TAGE-SC-L)
-------------------

br_tage predicts the direction of the conditional branch that ends a block.
Its bimodal base answers in P1, where br_npc uses it for every BTB way that
the micro-BTB has no counter for. The six tagged tables are read when the
block is written into the FTQ, because only then does the speculative
history hold every older block. P2 matches the tags and adds the statistical
corrector and the loop predictor, and P3 asks br_ftq to override the block
when the final direction differs from the fast one and is confident. The
override costs three bubbles, against the full redirect that it saves when
it is right.

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
sq_valid, sq_ptr        in    1, 6   Squash bus.
sq_brtype, sq_taken     in    3, 1   Rewritten ending branch of sq_ptr (from
                                     br_ftq).
p0_valid, p0_pc         in    1, 48  P0 read: the bimodal row is read.
p1_valid                in    1      P1 holds a block: the tagged rows are
                                     read.
p1_fire                 in    1      The P1 block is enqueued at p1_ptr.
p1_ptr                  in    6
p1_start                in    48
p1_br_valid             in    1      Its ending branch, as enqueued.
p1_br_type              in    3
p1_taken                in    1      The fast direction.
p1_target               in    48
p1_ret_pc               in    48     PC after the ending branch.
bim_taken               out   1      Bimodal direction of the P1 block.
steal                   out   1      Keep P0 off (sweep or urgent training).
ov_valid                out   1      Override of block ov_ptr (register).
ov_ptr                  out   6
ov_taken                out   1      Final direction.
ov_target               out   48     p1_target when taken, else p1_ret_pc.
tr_valid, tr_ptr        in    1, 6   Commit of block tr_ptr.
tr_start                in    48
tr_br_valid, tr_br_type in    1, 3
tr_taken, tr_mispred    in    1, 1
======================= ===== ====== ==========================================

Tables
~~~~~~

=============== ============================ ============ ==================
Table           Macros                       Entries      History (blocks)
=============== ============================ ============ ==================
Bimodal         2 x 128 x 64, banked by row  8,192 x 2 b  none
T1, T2          1 x 256 x 64 each            1,024 x 16 b 5, 10
T3 to T6        2 x 256 x 64 each, banked by 2,048 x 16 b 20, 40, 80, 160
                the top row bit
Corrector       flops                        192 x 6 b    10 (one table)
Loop            flops                        4 entries    none
=============== ============================ ============ ==================

A tagged entry is ``{tag[10:0], ctr[2:0], u[1:0]}`` and a row holds four of
them. The bimodal row holds 32 two-bit counters. Both kinds of counter are
stored with the top bit inverted, so a row cleared by the reset sweep reads
as weakly taken. The bimodal row is ``PC[13:6] ^ PC[21:14]`` and its counter
``PC[5:1]``. Table t is indexed by ``{PC[21] ^ PC[32], PC[10:1] ^ PC[20:11]
^ fold_t} ^ path`` (path bits limited to the table's length, and the top bit
used by T3 to T6 only) and tagged with ``PC[11:1] ^ PC[22:12] ^ fold1_t ^
(fold2_t << 1)``, with 10-, 11- and 10-bit folds. The two low index bits
pick the entry in the row.

The provider is the longest hitting table and the alternate the next one,
or the bimodal base. A provider whose counter is weak (3 or 4) and whose
useful count is zero counts as new, and a global 4-bit counter decides
whether a new provider or its alternate is used. The corrector sums two
6-bit signed counters, one indexed by ``PC[6:1] ^ PC[12:7]`` and the TAGE
direction, one by ``PC[6:1]`` and table 2's fold. It flips a weak TAGE
direction (weak provider, or no provider) when the sum is 8 or more against
it. The loop predictor wins when its entry has seen the same trip count
three times in a row.

History and checkpoints
~~~~~~~~~~~~~~~~~~~~~~~

Every block with an ending branch shifts its direction into a 256-bit
circular buffer and the bit ``PC[1] ^ PC[5]`` of its start into a 16-bit path
register. Each fold is updated from the new bit and the bit that leaves its
window, which is read from the buffer at ``pointer - L``. The enqueue of a
block applies its own update, so the tagged read of the next block sees it.

Each FTQ entry keeps the state from before its own update: the buffer
pointer, the path and the 18 folds (210 bits), plus the block's path bit and
the six bits that left the windows at its enqueue. A squash at N restores
N's state in the cycle after the squash and replays N's rewritten branch
(``sq_brtype``, ``sq_taken``), so a back-end redirect, an override and a
predecode correction all leave exactly the history of the surviving blocks.
The replay takes the leaving bits from the checkpoint rather than from the
buffer, which keeps the 256-to-1 buffer read off the restore path. They are
still the buffer's bits at that point, because fewer than 96 blocks can
follow a live checkpoint. Nothing is enqueued in the squash cycle or the one
after it, so the restore never meets an enqueue. The loop predictor
keeps its speculative iteration counts the same way, written when a block
leaves P2.

Pipeline
~~~~~~~~

* P0 reads the bimodal row. P1 picks the counter (held if the block waits in
  P1) and drives ``bim_taken``.
* In P1 the tagged rows and the corrector counters are read with the current
  history.
* P2 compares the tags and works out the provider, the alternate, the
  corrector and the loop prediction. The loop predictor's own step of the
  block is written at the end of P3 and forwarded to the block then in P2.
* P3 raises ``ov_valid`` from a register when the block ends with a
  conditional branch, the final direction differs from ``p1_taken``, and it
  is confident: the loop predictor or the corrector decided, the provider's
  counter is not weak, or, with no provider, the bimodal counter is
  saturated. A squash of the block while it is in P2 cancels its override.

Training
~~~~~~~~

Commits of conditional branches go into an 8-entry queue with their rows,
counter positions and tags, computed from the block's checkpoint and
``tr_start`` in the commit cycle. A block whose P2 found a saturated
provider that agreed with its alternate and with a saturated bimodal counter
is skipped when its outcome matches. One queued branch at a time, we read
its rows in every table, update the provider's counter and useful count,
allocate on a wrong TAGE direction (in the shortest longer table with a zero
useful count, or lower every longer useful count when there is none), step
the bimodal counter, and write back the rows that changed. The corrector
is updated in the cycle after the read, when its sum is wrong or below 12.
The loop predictor trains in the commit cycle from its own flops. A
committed branch that misses the loop table allocates an entry only when it
was mispredicted and fell through, because that is the exit of a loop whose
body branch is taken. Every 8,192 trainings a sweep halves every useful
count, one row of all six tables per read and write (512 rows).

A training access takes all six tagged ports and one bimodal bank. It goes
ahead in any cycle in which P0 does not read that bank, and the tagged read
of a P1 block in the same cycle is lost, so that block sees no tagged hit
and keeps its fast direction. When the queue is full, or an access has
waited three cycles, br_tage raises ``steal`` and P0 does not read in that
cycle, so prediction loses one cycle. A commit that finds the queue full is
not trained.

After reset the macros are swept to zero for 256 cycles with ``steal``
raised.

Storage
~~~~~~~

br_tage alone (``make synth SYNTH_TOP=br_tage``) counts 190,470 bits, 23.3
KiB: 180,224 in macros (16,384 bimodal and 163,840 tagged) and 10,246
flops, mostly the history checkpoints (5,232), the corrector (1,152), the
loop records (1,056) and the training queue and write-back rows (about
2,000).

Verification
~~~~~~~~~~~~

br_tage has no unit testbench. The top-level programs check that the
committed stream is right whatever it predicts, and two bound checkers run
in them. One checks that an override names the conditional block enqueued
two cycles earlier that no squash has removed, flips its direction and
carries the matching target, and that training never takes the bimodal bank
P0 reads. The other keeps a shadow of the direction and path bits, rolled
back on every squash, and checks the history pointer, the buffer, the path
and every fold against it in every cycle. The program ``pred_loop_sc``
exercises the loop predictor and the tagged tables.

br_ind (indirect targets and return stack)
------------------------------------------

br_ind predicts the targets of indirect jumps with an ITTAGE and the targets
of returns with a 32-entry return stack. Both follow the blocks as they leave
P0 and P1, keep a small checkpoint per FTQ entry and are repaired from it on
every squash. br_ftq takes the ITTAGE override on the same port as the TAGE
override.

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
sq_*                    in           Squash bus.
sq_brtype               in    3      Branch type at the squash point when keep
                                     is set, else BR_BRT_NONE.
sq_ret_pc               in    48     PC after that instruction.
p0_valid, p0_pc         in    1, 48  P0 block start; the ITTAGE read starts.
p0_fire                 in    1      The P0 block moves to P1.
p1_fire                 in    1      The P1 block is enqueued at p1_ptr.
p1_ptr                  in    6      Its FTQ pointer.
p1_br_valid             in    1      Its ending branch, as enqueued.
p1_br_type              in    3
p1_taken                in    1
p1_ret_pc               in    48     PC after the ending branch.
p1_target               in    48     Target the block was enqueued with.
ras_top_valid           out   1      The return stack is not empty (register).
ras_top                 out   48     Return target for a return in the P1
                                     block (register).
ov_valid                out   1      Override of block ov_ptr at P3.
ov_ptr                  out   6
ov_taken                out   1      Always 1.
ov_target               out   48     ITTAGE target.
tr_valid                in    1      Training from commit of block tr_ptr.
tr_ptr                  in    6
tr_br_type              in    3
tr_taken                in    1
tr_target               in    48
tr_mispred              in    1      The block's final prediction was wrong.
======================= ===== ====== ==========================================

Return stack
~~~~~~~~~~~~

The stack holds 32 return addresses in flops. When a block leaves P1, a call
(BR_BRT_CALL or BR_BRT_ICALL) pushes ``p1_ret_pc`` and a return pops.
``ras_top`` is the top before the P1 block's own push or pop, so a return in
P1 uses it as its target. A push onto a full stack wraps and overwrites the
oldest entry, and the depth stays at 32. A pop from an empty stack changes
nothing, and ``ras_top_valid`` low tells br_npc to keep the BTB target.

Every enqueued block saves the top pointer, the depth and the top entry from
before its own push or pop in its FTQ entry's checkpoint (59 bits). A squash
at block N restores N's checkpoint, writes the saved top entry back into the
stack, and then applies N's call or return again when ``sq_keep`` is set and
``sq_brtype`` names one. We apply the restore in the cycle after the squash,
which is safe because P1 is always empty then. Entries below the top that a
wrong path overwrote stay wrong. For example, a wrong path that pops twice and
pushes once leaves the entry under the restored top replaced.

ITTAGE
~~~~~~

Four tagged tables of 256 entries hash the block start with 2, 4, 8 and 16
symbols of path history. Each table is two macros of 128 x 64 bits split by
the low row bit, with one entry per row:

====== ======= ===================================================
Bits   Field   Meaning
====== ======= ===================================================
63     VALID   Entry in use.
62:50  TAG     13-bit tag.
49:48  CONF    Confidence, 0 to 3.
47     USEFUL  The entry was right where the fast target was not.
46:0   TARGET  Target VA[47:1].
====== ======= ===================================================

The path history has one 4-bit symbol per block that leaves P0, the XOR fold
of its start PC bits 16:1 (symbol bit i is the XOR of PC bits i+1, i+5, i+9
and i+13). A P0 lookup uses the 16 symbols written before its own, newest in
the low bits, so the block just ahead in P1 is already included. Symbols go
into a 64-entry circular buffer, and each FTQ entry saves only the write
position after its own symbol. A squash at N moves the position back to N's
value and the history register is rebuilt from the buffer in the next cycle.
The buffer is deep enough because at most 26 blocks are in flight behind a
checkpoint.

The pipeline:

* P0 reads the row of each table with ``p0_pc`` and the history.
* P1 holds the rows, since no other block can leave P0 until this one leaves
  P1.
* P2 matches the tags. The longest hitting table provides, and the first
  longer table whose entry is not useful is marked for an allocation.
* P3 raises ``ov_valid`` when the block was enqueued with a taken JALR or
  ICALL, the provider's confidence is not zero and its target differs from
  ``p1_target``.

A squash at or before the block in P2 cancels its override. P2 also writes
the block's training record (100 bits per FTQ entry: the provider's table,
row, tag, confidence, useful bit and target, whether it matched
``p1_target``, and the allocation candidate), so commit never reads a table.

Training takes commits of taken JALR and ICALL blocks that have a record. The
provider's confidence goes up when its target was right and down when it was
wrong. At zero the target is replaced. The useful bit follows the provider
whenever its target differed from the fast one. When ``tr_mispred`` is set
and the provider did not have the right target, a new entry with confidence
0 is written in the candidate table. If every longer table was useful, every
fourth such allocation takes the next longer table anyway, because clearing
useful bits in place would need a read of the row.

A training write waits in a one-entry slot per table until P0 reads the other
bank of that table. After three cycles of waiting, or when another taken
indirect jump commits, it takes its bank, and the P0 read of that bank is
lost (that table then misses for the block). After reset the macros are
cleared for 128 cycles and lookups miss until then.

The unit testbench (``make unit-ind``) compares the return stack and the path
history against a model at every enqueue and P0 cycle, with random squashes,
kept calls and returns at the squash point, overflow, underflow and a reset in
mid-traffic. It then runs a switch whose case follows from the path through a
two-level decision and three common blocks. After 1,200 dispatches the last
300 must all be predicted right, and the fast target alone, the last target
seen, would be wrong for about three quarters of them.

Rules for the units that come later
-----------------------------------

These rules are fixed now so the units that land later keep the contracts
above.

* A fetch-time micro-op cache miss on code that the probe found present
  flushes only the decoder work that is younger than the missing PC. Older
  decoder work that has not been delivered finishes first, and the decoder
  restarts at the missing PC behind it.
* A probe cancels every micro-op cache lookup that has matched in U1 but not
  yet read its data in U2 in the flushed sets, and repeats it from U1. The
  probe acknowledgement therefore never waits for U3, the micro-op queue or
  rename.
* A TAGE-SC-L or ITTAGE override can only hit blocks that have not passed
  P3. Since no micro-op of such a block has been offered on ``m_uop``, the
  override removes micro-ops from the queue by FTQ pointer and rel, and the
  back end never sees them.
* Victim choice in the micro-op cache never takes a way that U1 has matched
  and U2 has not yet read.
