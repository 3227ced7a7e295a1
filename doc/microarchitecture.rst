Brora-IFU microarchitecture
===========================

A decoupled predictor (br_npc) writes one block per cycle into the 24-entry
fetch target queue (br_ftq). The selector (br_sel) walks the queue with the
fetch pointer and sends the blocks to the decoder path: the instruction cache
(br_icache, with br_itlb) reads each block's windows, the decoder (br_dec)
turns them into micro-ops, and br_sel writes those into the 64-entry micro-op
queue that drives ``m_uop``. When the decoder path is idle, the block in the
predictor's P0 stage is read from the instruction cache in the same cycle
(the bypass read), so a redirect reaches the micro-op queue in six cycles.
The probe (br_pfe) looks each new block up in the micro-op cache (br_uoc),
which then serves present code eight micro-ops per cycle while the decoder
is woken for the first code it does not hold. br_pfe also prefetches that
code into the instruction cache. TAGE-SC-L (br_tage) and ITTAGE with the
return stack (br_ind) override the fast prediction at P3, and br_crit asks
br_uoc to keep the lines of critical resteer targets.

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
         block on the values registered in P0.
P2       TAGE tag match, corrector sum and loop lookup. br_npc's P2
         register holds the enqueued block for the fetch side, and the
         verdict on a bypass read reaches br_dec.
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

A redirect received in cycle 0 is registered and squashes in cycle 1, which
loads the P0 PC, so P0 runs in cycle 2, the bypass data reaches D1 in cycle 3,
D4 writes the micro-op queue in cycle 6 and the queue's output register
offers the micro-ops from cycle 8.

Unit boundaries
---------------

Each unit is laid out on its own (``make pnr``), so the cycle has to be
shared out between units before either is built. A signal that one unit uses
in the same cycle as another unit produces it comes from a flop in the
producer. Such a registered crossing gives the producer 300 ps from its clock
to the port and the consumer 1,950 ps from the port to its flop. The
crossings in the tables below are the only exceptions. Each has a producer
share (from the producer's clock to its port) and a consumer share (from the
consumer's port to its flop), and the two add up to at most 2,250 ps. Every
crossing therefore leaves at least 250 ps of the 2,500 ps cycle for the route
between two separately laid-out units and their clock skew. Apart from
the chains through br_port (below), no same-cycle chain runs through more
than two units.

A lookup port is one crossing with both legs in its budget. The requester
launches an address from a flop, the responder turns it into a result, and
the requester captures the result in the same cycle, so the three shares
(launch, responder, capture) add up to at most 2,250 ps. For example, U1's
tag lookup gives br_sel 450 ps to put ``ul_pc`` on its port, br_uoc
1,000 ps from ``ul_pc`` to ``ul_hit`` and ``ul_vb``, and br_sel 800 ps from
there to its flops, which leaves 250 ps for the two routes.

The U3 handshake has the same shape with br_uoc as the requester. br_uoc
offers a line from the data macro or a hold slot (``ud_pc``, ``ud_count``
and ``ud_uop``, which the patterns ``ud_*o*`` and ``ud_p*`` name), br_sel
works out ``ud_ready`` from the line's contents, and br_uoc's hold ring
takes the answer at the end of the cycle. The launch share holds the
macro's clock-to-output of about 220 ps and the source select behind it.
``ud_valid`` and ``ud_flush`` come from flops, so both keep the registered
budget.

br_dec takes ``sq_valid`` straight from the bus, only to stop D1 in the
squash cycle. The squash itself reaches br_dec from br_sel's registers
(``dsq_*``) one cycle later.

The P1 block reaches br_tage and br_ind in the cycle that br_npc enqueues it,
because the history, the return stack and their checkpoints must take it
before the next block leaves P1. They get the enqueue's branch fields and
``p1_ret_pc`` at the enqueue's own 1,650 ps, and they form the enqueue
themselves from ``p1_offer`` and ``enq_ready`` (both registers) and the
squash bus, so no chain runs from br_ftq through br_npc into them. The
bimodal direction goes the other way. br_tage selects it from the macro
output with its own copy of the P0 PC, and br_npc needs most of the cycle
after it for the BTB check and the next PC.

``pmp_update`` is listed because the ITLB must drop its entries at the edge
where new PMP values land, and the instruction cache its kept translation.
It starts at the register port, so its producer share holds the port's own
500 ps.

br_port holds the back end's register stage and the few gates that used to
sit between the units at the top (section br_port below). Its flops feed
registered crossings like any unit's, but several of its outputs are gates
on a pin of the block or on another unit's port, and those are listed:

* ``uop_ready`` (br_sel takes it as ``m_uop_ready``) and ``flush_raise``
  start at pins of the block, so their 700 ps hold the pin's 500 ps and two
  gates.
* ``uop_valid`` is br_sel's output register masked by the redirect pin, so
  it starts at a registered crossing (550 ps at br_port's port).
* ``inv_valid`` waits for br_icache's ``probe_ready``, and ``cnt_add`` for
  the squash bus (``sq_valid``, ``sq_src``), so each share holds the row
  before it, the route and a gate.
* The readys of the flush and the probe (``probe_ready``, ``fencei_ready``,
  ``sfence_ready``, ``satp_flush_ready``) come from the reset pin through an
  inverter in br_icache and br_itlb, so their producers get 700 ps.

These chains pass three units, for example from br_sel's output register
through br_port's mask into br_ftq's fused call marks. The P3 override
select is not one of them. br_ftq takes the override registers of br_tage
and br_ind on two sets of ports (``tage_ov_*`` and ``ind_ov_*``) and selects
inside, so both are registered crossings and reach br_ftq at 550 ps like
the other squash sources.

The layout constraints (flow/constraint.sdc) take every port's budget from
these tables. The ports of a row are port names of both units, which br_ifu
connects name to name, and patterns may use ``*``. The one exception is
br_sel's ``m_uop_ready``, which takes br_port's ``uop_ready``, so that row
names both. A row selects the producer's outputs and the consumer's
inputs. In a lookup the requester's outputs are its addresses and
its inputs the results, so a ready that comes back on a crossing (for
example ``enq_ready``) keeps the registered budget. A row must fit on one
line, because flow/crossings.py copies the tables into the constraints:
run ``python3 flow/crossings.py`` after an edit, and ``--check`` fails while
the constraints are out of date. ``--check`` (``make lint-crossings``) also
fails when br_ifu holds logic of its own (an always block, an assign, a
register or an expression in a port connection), when it instantiates a
module that is not a layout unit, and when the Makefile's ``PNR_UNITS``
differs from the unit list of the constraints. The constraints stop
synthesis and layout with an error when a row names no port of its unit in
the right direction, when two rows claim one port, or when a row is
malformed or over budget.

.. crossing table: crossings

========== ========== ======================================== ======== ========
Producer   Consumer   Ports                                    Producer Consumer
                                                               share    share
========== ========== ======================================== ======== ========
br_npc     br_ftq     enq_*                                       1,650      600
br_npc     br_sel     p0_guess_*                                  1,700      300
br_npc     br_tage    enq_br_* enq_taken enq_target p1_ret_pc     1,650      600
br_npc     br_ind     enq_br_* enq_taken enq_target p1_ret_pc     1,650      600
br_tage    br_npc     bim_taken                                     600    1,650
br_ftq     br_npc     sq_*                                        1,250    1,000
br_ftq     br_tage    sq_*                                        1,250    1,000
br_ftq     br_ind     sq_*                                        1,250    1,000
br_ftq     br_sel     sq_*                                        1,250    1,000
br_ftq     br_dec     sq_valid                                    1,250    1,000
br_ftq     br_pfe     sq_*                                        1,250    1,000
br_ftq     br_crit    sq_*                                        1,250    1,000
br_ftq     br_icache  sq_*                                        1,250    1,000
br_ftq     br_port    sq_*                                        1,250    1,000
br_sel     br_dec     fb_*                                        1,200    1,050
br_sel     br_icache  dm_req_*                                    1,250    1,000
br_icache  br_dec     dm_resp_*                                     400    1,800
br_regs    br_itlb    pmp_update                                    900    1,350
br_regs    br_icache  pmp_update                                    900    1,350
br_icache  br_port    probe_ready fencei_ready                      700    1,550
br_itlb    br_port    sfence_ready satp_flush_ready                 700    1,550
br_port    br_sel     uop_ready m_uop_ready                         700    1,550
br_port    br_ftq     uop_valid uop_ready                           700    1,550
br_port    br_crit    uop_valid                                     700    1,550
br_port    br_itlb    flush_raise                                   700    1,550
br_port    br_uoc     inv_valid                                   1,100    1,150
br_port    br_regs    cnt_add                                     1,650      600
========== ========== ======================================== ======== ========

.. crossing table: lookups

========== ========== ====================== ======== ========= ========
Requester  Responder  Ports                  Launch   Responder Capture
========== ========== ====================== ======== ========= ========
br_sel     br_uoc     ul_*                        450     1,000      800
br_pfe     br_uoc     pp0_* pp1_*                 500     1,000      750
br_uoc     br_sel     ud_*o* ud_p* ud_r*          500     1,300      450
br_icache  br_itlb    dl_*                        200     1,250      600
br_pfe     br_itlb    pl_*                        800     1,000      450
========== ========== ====================== ======== ========= ========

Same-cycle paths that do not follow the rule yet, and that no row lists:
br_sel builds ``dm_kill`` (for br_icache), ``fetch_adv`` (br_ftq),
``fb_push`` (br_dec), ``dm_req_valid`` (br_icache), ``lm_valid`` (br_ftq
and br_pfe, masked by ``sq_valid`` alone) and ``ul_valid`` (br_uoc) from
the squash bus in its own cycle, and passes
the decoder's correction (``pd_*``) from br_dec straight on to br_ftq. Its
dispatch also forms ``fb_*`` and ``dm_req_*`` from
the probe result (``pr_*``, from br_pfe's flops) and the FTQ's fetch word in
the cycle they arrive, so those chains run from a flop of br_pfe or br_ftq
through br_sel into br_dec or br_icache. The shares in the rows are budgets
from each owner's estimate. Every unit has been synthesized alone against
them, br_ftq, br_sel, br_port and br_regs with the rows as they stand and
the others before br_port's rows were added. The demand response
(``dm_resp_*``) is listed because D1 decodes a response in the cycle it
arrives. Its producer share holds the
data macro's clock-to-output of about 220 ps and the way select behind it.

The constraints turn the budgets into port delays as follows. The route of a
lookup is what its three shares leave of the cycle, and the responder gets
half of it on each side. Ports of the block keep the block's own 500 ps
budget, and every data port has a minimum delay of 50 ps (inputs) or -20 ps
(outputs).

=========================== ============================= ===========================
Port                        Input delay (ps)              Output delay (ps)
=========================== ============================= ===========================
Registered crossing         550                           2,200
Listed crossing             2,500 - consumer share        2,500 - producer share
Lookup, requester           2,500 - capture               2,500 - launch
Lookup, responder           launch + half the route       capture + half the route
Port of the block           500                           500
=========================== ============================= ===========================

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

Redirect port
-------------

The back end's requests reach the units through one register stage in
br_port. The redirect, the commit port, ``priv``, ``satp`` and the flush
request all pass it, so the units see the back end's requests in the order
and spacing in which they were sent, one cycle later, and the squash bus
starts from flops. The stage is there for timing: straight from the port,
the squash select into the decoder's D1 position and the FTQ read words
missed the clock by about 1.2 ns, and the flush port reached U1's PC through
the predictor's P0 hold and missed by 193 ps.

====================== ================ =========================================
Register               Port             Used by
====================== ================ =========================================
redirect_*_reg         s_redirect_*     br_ftq, br_crit (cause and type), the SQ_*
                                        event counters
commit_*_reg           s_commit_*       br_ftq, br_crit
priv_reg, satp_reg     priv, satp       br_ftq, br_itlb, br_uoc
flush_req_reg,         s_flush_*        Flush request to br_icache (fence.i) and
flush_kind_reg,                         br_itlb (sfence.vma with its operands,
flush_va*_reg,                          satp write). ``flush_req_reg`` is also
flush_asid*_reg                         br_npc's fetch hold for the next cycle.
flush_done_reg         (units' ready)   ``s_flush_ready``, the flush of br_uoc and
                                        br_pfe (``flush_all``)
====================== ================ =========================================

The outputs come from flops as well. The micro-op lanes come from the output
register of the micro-op queue (br_uopq), which takes the head lanes whenever
it is empty or its beat is taken, so a stalled beat is held whole. It takes
nothing in a cycle in which a front-end squash cuts the queue, which keeps
the cut and the queue's kept count off the read count. The walk
request comes from its own registers in br_itlb. The valid and ready outputs
are also forced low while ``rst`` is high, because a synchronous reset
clears the flops only at the end of the first reset cycle. Beyond that, only
two outputs have logic after their flop: ``m_uop_valid`` is masked by the
redirect (below), and ``s_flush_ready`` is ``flush_done_reg`` ANDed with
``s_flush_valid``.

Say the redirect arrives in cycle 0. The back end drops whatever is offered
in cycle 0, and in cycle 1 the output register and the queue still hold the
squashed path, because the registered squash empties them only at the end of
cycle 1. br_port masks ``m_uop_valid`` in both cycles and holds the queue's
ready low, so no beat is taken, nothing reaches br_ftq_pair or br_crit as
delivered, and EMPTY_CYCLES counts both cycles as empty while ``iq_empty``
is high. Between the port and the squash the front end runs one more cycle
on the wrong path. All of that work is younger than the resolving
instruction, so the squash in cycle 1 removes it like any other.

A flush follows the same pattern. Take a satp write raised in cycle 0 with
its REPLAY redirect:

* cycle 0: the ITLB starts no walk (``flush_raise``). Everything else runs on.
* cycle 1: ``flush_req_reg`` shows the flush to br_itlb, which drops the walks
  in flight and completes at once. It also tells br_npc to hold P0 in
  cycle 2, and the squash loads the target into P0.
* cycle 2: ``flush_done_reg`` raises ``s_flush_ready`` and flushes br_uoc and
  br_pfe.
* cycle 3: P0 runs on the target.

A fence.i completes in br_icache the same way, as soon as it is shown. A unit
that takes longer keeps ``flush_req_reg`` up, and everything moves by as many
cycles.

The cases where the register stage meets other events:

* Latency. A target that hits either cache is written into the micro-op
  queue in cycle 6 at the earliest and offered from cycle 8, because the
  output register adds a cycle after the queue. Every proof bound counted
  from the squash gains the cycle at the port.
* Commit in the cycle after the redirect. The back end may commit block N in
  cycle 1 after a redirect into N in cycle 0. The commit is delayed with the
  redirect, so br_ftq applies the squash in cycle 1 and the commit in cycle
  2. A commit of N in the redirect cycle itself stays a back-end fault,
  flagged at the ports by the br_ifu checker and inside by the br_ftq
  checker. br_ftq then applies the squash and the commit in the same cycle,
  the squash first.
* A second redirect in cycle 1 squashes in cycle 2 and keeps the output
  masked through cycle 2. An older one cuts further back and rewrites its own
  block, as two redirects in consecutive cycles did before the register. A
  younger one would name an instruction that the first one removed, which
  the interface rules out and the br_ifu checker flags. We cannot drop it
  here, because nothing at the port tells it from a live one. In block N it
  would find N still live and rewrite it again. In a younger block it would
  find no live entry, and br_ftq would then empty the queue, N and the older
  blocks waiting for their commits included, and restart at its target. From
  cycle 3 the indices after N are reused, so a later stale redirect would
  squash a block of the new path.
* Predecode correction or P3 override near the redirect. Either may still
  fire in cycle 0 on the wrong path and rewrite a younger block or load the
  correction register. The squash in cycle 1 is older than both, so it wins
  the bus, clears a correction that it removes and rewrites N last. An
  override cannot name N, because N has passed P3.
* Wake cycle. A wake in cycle 0 or 1 starts the decoder on wrong-path code,
  which the squash in cycle 1 removes. The woken decoder then starts on the
  target only, as for a redirect in the wake cycle before the register.
* FTQ filling in the gap. P1 may write a wrong-path block in cycle 0 or 1,
  and the queue may even fill. Block N stays live because it is not
  committed before the redirect, and its pointer is unchanged, so the
  registered index names the same entry in cycle 1.
* Flushes. The units see a flush no earlier than the squash of its redirect,
  so it completes after it. Otherwise a flush that completed in cycle 0 would
  be followed by a cycle of wrong-path decode whose bytes were read before
  it, and D4 could hand them to the fill builder after it was cleared. P0
  and the enqueue are not held in cycle 0, which is harmless because the
  squash in cycle 1 removes that work. br_uoc and br_pfe flush a cycle after
  the ITLB and the instruction cache did. Fetch is still held then, and the
  old path was squashed in cycle 1, so nothing reads either cache between.
* ITLB. The L2 TLB walks with the port's ``satp`` from the raise on, so a
  walk started in cycle 0 would carry the old ASID and be walked under the
  new one. ``flush_raise`` is the one use of the flush port in its own cycle
  and reaches only the walk start flops. The rest of the ITLB's flush window
  (no install, no fault, walks in flight dropped) opens from
  ``flush_translation`` in cycle 1. A walk response staged for install in
  cycle 0 is therefore installed, with the ASID of the old satp it was
  walked under, and an sfence.vma that covers it removes it again in cycle
  1. Keeping the raise off the install is what lets the fill enables of the
  48 entries meet the clock.
* Privilege and satp. They change with the redirect, so they are registered
  with it. The wrong-path cycle runs under the old mode and the new path
  under the new one, as before.
* Criticality. br_crit opens its record at the squash in cycle 1 and counts
  that cycle too, so the count still starts in the cycle after the redirect.
  The output register makes every resteer one cycle longer as br_crit sees
  it. A later squash stops the older record before its own cycle, which the
  new record counts instead.
* Reset. The valid registers, ``flush_req_reg``, ``flush_done_reg`` and
  the output register are reset, and every unit
  ignores requests while ``rst`` is high. A redirect in the last reset cycle
  is dropped as before. One in the first cycle after reset is applied a cycle
  later, during the predictor's sweep, and is held by br_npc. A flush still
  valid when reset ends is taken as raised in the first cycle after reset.

br_port (port stage)
--------------------

br_port holds the register stage above and every gate that used to sit
between the units at the top, so that br_ifu only instantiates and wires
units and every piece of logic is placed in some unit's layout. Its outputs
to the units are these:

======================= =================================== ======================
Output                  Logic                               Taken by
======================= =================================== ======================
redirect_*, commit_*,   The registers                       br_ftq, br_crit,
unit_priv, unit_satp                                        br_itlb, br_uoc
fetch_hold,             The flush registers and their kind  br_npc, br_icache,
fencei_valid, sfence_*, decode                              br_itlb, br_uoc,
satp_flush_valid,                                           br_pfe
flush_open, flush_all
uop_valid, uop_ready    br_sel's output register and        br_ftq, br_crit
                        ``m_uop_ready``, masked as above    (lane 0), br_sel
flush_raise             ``s_flush_valid`` of a kind other   br_itlb
                        than fence.i
inv_valid               ``s_probe_valid`` and br_icache's   br_uoc
                        ``probe_ready``
cnt_add                 The event increments (the SQ_*      br_regs
                        counts, EMPTY_CYCLES and the
                        units' own events)
======================= =================================== ======================

Every event that br_port adds into ``cnt_add`` starts at a flop, except
the squash bus (``sq_valid`` and ``sq_src``), so the ``cnt_add`` row only has
to hold the squash bus row, a route and a gate. br_sel registers its
queue-write, wake and empty-cycle events (``cnt_uops_dec``,
``cnt_uops_uoc``, ``cnt_early_wake`` and ``cnt_empty``) for that reason.
br_port registers its own half of EMPTY_CYCLES, the masked cycles of a
redirect while ``iq_empty`` is high (``hold_empty_reg``), so that both
halves of that count stay in the same cycle. UOPS_UOC, UOPS_DEC,
EARLY_WAKES and EMPTY_CYCLES thus see their events two cycles late, like
the micro-op cache counters.

=================== ============================== ===========================
Signal              Source                         Lane of cnt_add
=================== ============================== ===========================
sq_valid, sq_src    br_ftq squash bus (listed)     SQ_OVERRIDE, SQ_PREDECODE
cnt_uops_uoc,       br_sel event registers         UOPS_UOC, UOPS_DEC
cnt_uops_dec
cnt_early_wake      br_sel event register          EARLY_WAKES
cnt_empty           br_sel event register          EMPTY_CYCLES
cnt_uoc_*           br_uoc event registers         UOC_LOOKUPS to
                                                   UOC_FILL_FLUSHED
redirect_*_reg      br_port's own registers        SQ_DIR to SQ_REPLAY
hold_empty_reg      br_port's own register         EMPTY_CYCLES
=================== ============================== ===========================

``m_uop_valid`` and ``uop_valid`` are the same signal on two ports, because
the pin and the units have different budgets. The testbench reads
``cnt_add`` and the br_ifu checker reads ``sel_uop_ready``, and both stay
wires of br_ifu with those names. The unit has about 290 flops and 720 port
bits, so its die is sized for the pins (flow/config.mk).

The squash bus
--------------

br_ftq drives one squash broadcast per cycle, combinationally from the
registered redirect, from the P3 override (flops in br_tage and br_ind) and from
the predecode correction, which br_ftq takes into a register first, so no
decoder or micro-op cache state reaches the bus in the cycle it is found.
Every unit removes each
piece of work that is younger than the squash point: any block younger than
``sq_ptr``, and the work of block ``sq_ptr`` whose rel is above ``sq_rel``
(or equal to it when ``sq_keep`` is low). A back-end squash
(``sq_backend``) also clears the micro-op queue and the whole decoder path,
because everything in them is younger than a delivered instruction. The
oldest of several squash requests in one cycle wins, by block and then by
rel, and the younger ones are dropped (see br_ftq below).

============= ======= ========================================================
Signal        Width   Meaning
============= ======= ========================================================
sq_valid      1       Squash this cycle.
sq_ptr        6       Block N.
sq_rel        6       Position of the resolving instruction in N, or N's
                      last halfword for an override.
sq_keep       1       The instruction there survives.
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
fetch_hold              in    1      Hold P0 and the enqueue in the next
                                     cycle (a flush is still waiting then).
sweep_busy              out   1      Macros are being swept after reset
                                     (register).
p0_valid                out   1      P0 holds a block start and reads the
                                     BTB (register). A re-steer or squash
                                     in the same cycle can still kill the
                                     block, which then does not enqueue.
p0_dropped              out   1      The block read in P0 in the previous
                                     cycle was killed by the P1 re-steer
                                     (register).
p0_pc                   out   48     Its start PC, straight from pc_reg.
enq_valid               out   1      P1 block for the FTQ.
enq_ready               in    1      The FTQ takes it (not full).
enq_room                in    1      The FTQ can take a block in the next
                                     cycle (from a flop).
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
tage_steal              in    1      Keep P0 off and hold the P1 block in
                                     the next cycle (br_tage sweeps or must
                                     train). A squash cancels it.
ras_top_valid, ras_top  in    1, 48  Return stack top (br_ind). A return in
                                     the P1 block takes it as its target.
p1_valid                out   1      P1 holds a block (a register).
p1_offer                out   1      P1 offers its block to the FTQ in
                                     this cycle unless a squash comes
                                     (register). enq_valid is p1_offer
                                     with sq_valid low.
p1_start                out   48     Start of the P1 block, a register copy
                                     of enq_start for br_tage.
tail_ptr                in    6      FTQ tail, recorded with the enqueue.
p0_guess_end_rel,       out   6, 1   Micro-BTB end and taken bit of the P0
p0_guess_taken                       block (size end, not taken on a miss).
p2_valid                out   1      The block enqueued in the previous
                                     cycle, from flops. The fetch side takes
                                     the P1 result only from here.
p2_ptr, p2_start,       out          Its FTQ index, start, end and taken bit.
p2_end_rel, p2_taken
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

``p0_valid``, ``enq_valid`` and ``sweep_busy`` have no reset gate after
their flops, so the reset port has no path through br_npc into another
unit. The reset loads the flops at its first edge. In the first reset cycle
the outputs can still show the state from before the reset, for example
``p0_valid`` high for a block that P0 was reading when the reset rose. From
the second reset cycle on ``p0_valid`` and ``enq_valid`` are low and
``sweep_busy`` is high. Every consumer is in reset in the first cycle too
and ignores them there:

========== ================================================================
Consumer   Why the first reset cycle does not matter
========== ================================================================
br_tage    The flops that ``p0_valid`` loads are cleared by the reset, or
           hold data that is read only behind such a flop. A base read in
           that cycle is never used, and a training write that it lets
           through is overwritten by the reset sweep.
br_ind     The same for the ITTAGE and the path history. A pending training
           write in that cycle is overwritten by the ITTAGE's reset sweep.
br_sel     The bypass read needs ``dm_req_ready``, which br_icache holds
           low in reset. The copy of the P0 PC is read only while
           ``p1_valid`` is high.
br_ftq     The enqueue keeps the reset, so nothing is enqueued, and the
           walker steps that look at ``enq_valid`` lose to the reset.
========== ================================================================

Nothing in the block reads ``sweep_busy``. The unit testbench and the
checker do.

br_ftq (fetch target queue)
---------------------------

Holds the blocks from P1 until commit. Entry fields: start, end_rel, branch
valid, type, RVC, taken, target, break (the next block starts a new stream:
a predicted-taken end, a back-end redirect or a taken override), meta, the
present bit, first uncovered PC, fault tag and not-a-branch (a predecode
correction found the end). Pointers: tail, fetch, commit, probe, prefetch
and final (every block older than it has passed P3).

The queue is built from five modules. br_ftq holds the pointers, resolves
the squash sources and registers the predecode correction. br_ftq_store
holds the entries and writes them, br_ftq_read serves the fetch, probe and
prefetch ports from registers, br_ftq_commit takes the commit request and
builds the training record, and br_ftq_pair keeps the marks that come from
the micro-ops the back end takes (the fused call marks used for return
addresses, and the delivery marks described below). rtl/br_ftq_ptr.vh
holds their pointer arithmetic.

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
enq_*                   in           From br_npc.
enq_ready               out   1      Not full (the full flag alone, so it
                                     is high in reset). Nothing is taken in
                                     a squash or reset cycle.
enq_room                out   1      At most DEPTH-2 blocks are held, so a
                                     block can be taken in the next cycle
                                     (``room_reg``).
tail_ptr                out   6      Pointer the next enqueue gets.
s_redirect_*            in           Redirect port, registered in br_port.
pd_valid                in    1      Predecode correction from br_dec or
                                     br_sel. It is registered and squashes
                                     one cycle later.
pd_ptr                  in    6      Block N.
pd_rel                  in    6      Start of the instruction at the false end.
pd_end_rel              in    6      Its exclusive end. N is rewritten to end
                                     here with no branch and no break.
pd_target               in    48     Its end address: prediction restarts here.
tage_ov_valid           in    1      P3 override of block tage_ov_ptr from
                                     br_tage.
tage_ov_ptr             in    6
tage_ov_taken           in    1      New direction of its ending branch.
tage_ov_target          in    48     Where prediction restarts.
ind_ov_*                in           The same from br_ind.
enq_fault               out   2      Fault tag the enqueuing block gets.
sq_*                    out          Squash bus.
sq_brtype               out   3      Type of the rewritten ending branch of
                                     sq_ptr when keep is set, else
                                     BR_BRT_NONE.
sq_taken                out   1      Its rewritten direction.
sq_ret_pc               out   48     PC after it (the return address of a
                                     call), in the cycle after the squash.
fetch_valid             out   1      fetch_ptr names a queued block
                                     (register).
fetch_ptr               out   6
fetch_start             out   48     Fields of that block.
fetch_end_rel           out   6
fetch_brk               out   1
fetch_taken             out   1      The block's end is predicted taken.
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
s_commit_*              in           Commit port, registered in br_port.
tr_*                    out          Training to br_npc, br_tage and
                                     br_ind.
tr_ptr                  out   6      Pointer of the committed block.
commit_ptr              out   6
count                   out   5      Occupancy, for checkers.
probe_ptr, prefetch_ptr out   6      Pointers walked by br_pfe.
pr_valid                in    1      Probe result for block pr_ptr: present
pr_ptr                  in    6      bit and first uncovered PC. Until it is
pr_present              in    1      written a block is uncovered from its
pr_uncovered_pc         in    48     start. A result for the block being
                                     enqueued is written with it. The probe
                                     pointer steps when pr_ptr names its
                                     block.
prefetch_ready          in    1      The prefetch pointer steps while it is
                                     behind the probe pointer, or with it.
probe_fault,            out          Fault tag, start, end, break and target
probe_start,                         of the block at probe_ptr, from flops
probe_end_rel,                       like the fetch port, with an enqueue or
probe_brk, probe_target              rewrite of that block forwarded.
probe_ahead_*           out          The same for the block one past
                                     probe_ptr, which br_pfe reports in the
                                     cycle the pointer steps.
prefetch_fault,         out          Fault tag, start, end, present bit and
prefetch_start,                      first uncovered PC of the block at
prefetch_end_rel,                    prefetch_ptr, from flops like the probe
prefetch_present,                    port, with every write to that block
prefetch_uncovered                   forwarded.
prefetch_rewind         in    1      Move the prefetch pointer back to
prefetch_rewind_ptr     in    6      this live block (a late miss) when the
                                     pointer has passed it.
lm_valid                in    1      Late miss from br_sel: block lm_ptr
lm_ptr                  in    6      becomes uncovered from lm_pc (present
lm_pc                   in    48     cleared), and the fetch pointer moves
                                     back to it unless it has not reached it.
uop_*                   in           Micro-ops taken by the back end
                                     (m_uop_valid, ready, data, ftq, pc).
priv, satp_mode         in           For the redirect target check.
======================= ===== ====== ==========================================

``enq_ready`` and ``fetch_valid`` have no reset gate after their flops, so
the reset port has no path through br_ftq into another unit. The reset
clears the full flag and the pointers at its first edge. In the first reset
cycle both outputs can still show the queue from before the reset, and from
the second cycle on ``fetch_valid`` is low and ``enq_ready`` is high,
because the empty queue is not full. The enqueue inside br_ftq keeps the
reset, so no block is taken in reset. The consumers ignore both outputs
while the reset is high:

========== ================================================================
Consumer   Why the reset does not matter
========== ================================================================
br_npc     Its enqueue (``enq_fire``) keeps the reset, so the P2 copy does
           not change.
br_tage    The enqueue it forms from ``p1_offer`` and ``enq_ready`` is low
           from the second reset cycle, because br_npc's ``p1_offer`` flop
           is cleared then. In the first cycle it loads only flops that the
           reset clears (the P2 valid, the history pointers and the
           checkpoint valid bits) or data read only behind them.
br_ind     The same for the return stack, the path history and the ITTAGE
           record. Stack entries written in that cycle are never read,
           because the stack is empty after the reset.
br_sel     ``fetch_valid`` opens a demand read only with ``dm_req_ready``,
           which br_icache holds low in reset. A skip that it allows steps
           the dispatch state and the FTQ's fetch pointer, and the reset
           wins over both. The fetch word it picks in br_ftq is loaded
           again in every cycle, and the demand address it selects is not
           used without a request.
========== ================================================================

The commit port is registered once, in br_port. A commit moves the commit
pointer in the cycle after the back end sends it, and the training record
reaches the predictors a cycle later.

The queue depth is a parameter (DEPTH, 24 in the design) so the proofs can
run at 4 to 6 entries.

``sq_ret_pc`` is read from the rewritten entry one cycle after the squash,
because the window add behind it is too slow after the redirect inputs and
the entry select. A back-end redirect of a fused auipc and jalr names the
auipc, so the rewritten entry ends after the auipc. br_ftq_pair therefore
watches the micro-ops that the back end takes and marks, per entry, the rel
of the first fused auipc and jalr call together with the micro-op's BRVC bit.
When a redirect names that rel, ``sq_ret_pc`` is the auipc's address plus 8,
or plus 6 when BRVC says the jalr is a c.jalr. For example, a cold call pair
at 0x1010 that the BTB never saw returns to 0x1018, and the same auipc
followed by c.jalr ra at 0x1014 returns to 0x1016. The taken lanes are
registered before they mark an entry, so a mark is set in the cycle after
its micro-op is taken, which is long before the back end can redirect on
the pair. A mark is cleared when its entry is enqueued again or squashed at
or before the pair, and a squash in the marking cycle that cuts the pair
keeps the mark from being set. Without a mark,
when the entry had predicted a branch that starts right where the resolved
instruction ends (the jalr of a pair the BTB knows), ``sq_ret_pc`` takes the
end of that branch.

A squash at N sets tail to N+1 and rewrites N: a back-end squash with keep
ends N after the resolving instruction with that branch's outcome, without
keep ends N just before it. Break is set in both cases and by every
override. A predecode correction clears it,
because the block after N continues on the sequential path. If the fetch
pointer is past N it moves back to N+1. A late miss wins over a probe result
for the same block in the same cycle.

br_ftq_pair also keeps delivery marks for the blocks that never commit. Per
entry it notes whether a micro-op of the block was taken (``seen_reg``) and
the rel of the first one (``first_rel_reg``), both cleared when the entry is
written as the tail. A lane is taken in a cycle with ``uop_valid`` and
``uop_ready``, which br_port holds low in the cycle a redirect arrives and
in the next, while it sits in br_port's register, so the lanes of a squashed
path are never counted. The lanes are registered first like the call lanes,
so a micro-op taken in cycle t is counted from cycle t+2, the first cycle in
which a redirect naming it can reach us.

A block that the back end holds no micro-op of gets its bit in
``empty_reg``:

* A back-end squash without keep at N sets N's bit when no micro-op of N
  older than the named one was taken, which means the named one was N's
  first. Otherwise it clears the bit.
* A back-end squash with keep clears N's bit, because the named instruction
  commits.
* When the registered lanes are applied, every live entry older than the
  youngest block of the beat (its last lane) that has no taken micro-op,
  and none in the beat, gets its bit set. Delivery is in order, so such a
  block never gets one. This covers a block that holds only the tail of a
  32-bit instruction, a block that a fused pair covers, and the block that
  begins with the second instruction of a pair delivered with the first
  one's index. For example, the tail-only block [0x1040, 0x1042) is marked
  from cycle t+2 when the first micro-op of the block after it is taken in
  cycle t.

A front-end squash leaves the bit and the marks as they are, because it
never removes a taken micro-op. No squash changes the marks: what a
back-end squash removes is younger than the first taken micro-op, or the
squash empties the block, which the empty bit records.

The back end never commits an empty block, so we retire it ourselves
(``head_drop``): when the block at the commit pointer is live and empty, the
fetch, probe and prefetch pointers have all passed it, and the cycle has no
squash, late miss, prefetch rewind or commit, the commit pointer steps over
it without a training record. Because every walker has already left the
block, none of them is pulled up, and a correction that arrives for it in
that cycle is dropped. Without this, a trap handler whose first instruction
faults would leave one empty block behind per trap and fill the queue when
nothing commits. For example, a trap loop at a vector that faults empties
N, N+1, N+2 and so on, and each is retired a few cycles after its redirect,
once br_sel has stepped over it. A block older than the first trap's block
that never got a micro-op of its own is marked when the trapping micro-op is
taken, and it is retired the same way.

A squash removes only what the queue holds at the start of its cycle. The
P1 block of the squash cycle is on the old path and is never enqueued, and
the new path's first block is enqueued in the next cycle at N+1, which is
what ``sq_ptr`` + 1 names in the squash cycle. For example, when P3
overrides block N while N+1 is queued, the override is on the bus in the
same cycle as the new path's first P0. ``tail_ptr`` is N+2 in that cycle and
N+1 in the next, when the new block is written together with the probe
result of its P0 lookup. Fetch and probe pointers that waited at the tail
move back to N+1 and take the new block from there.

Timing at the unit boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The enqueue from br_npc arrives late in the cycle, so it only drives the
last select of everything it touches. The tail entry is written with the P1
block in every cycle in which the queue is not full, whether br_npc
enqueues it or not, because an entry at or past the tail is never read as a
queued block. The read words likewise take the P1 block whenever their
pointer lands on the tail entry, and such a word is used only once the
block there is enqueued. The handshake then moves only the tail, the three
walkers and the liveness bits, each through a final two-way select between
results worked out for both outcomes. A squash gives a walker at the tail
the same place whether it steps or not, so the walker steps leave the squash
out. A probe or late-miss write to an entry that a squash of the same cycle
removes lands in a dead entry, which the next enqueue there overwrites, so
those writes ignore the squash too.

The full flag and a liveness and wrap bit per entry are kept in flops
(``full_reg``, ``live_reg``, ``wrap_reg``). ``enq_ready`` comes from the full
flag, ``enq_room`` from its own flop (``room_reg``), and each squash source
finds its entry with one select, without the commit pointer arithmetic.
The registered correction is kept only while its
block stays live, so ``pd_valid_reg`` needs no check on the bus. The age
compare between an override and the correction uses the wrap bits directly,
which is exact for any two live entries. The walkers compare their
positions with the cut point of every source at once, and the winning
source picks the result. The fetch pointer is never pulled up to the
commit pointer, because a commit names a block that fetch has passed or
leaves in the same cycle (the checker's a_commit_fetched). The second case
comes from a back-end redirect at the block under the fetch pointer. br_sel
then steps over what is left of the block in the next cycle, and that is
also the first cycle in which a commit sent right after the redirect
reaches the queue, so both pointers move past the block together.

The squash bus is one level of age selection among the registered
requests: the redirect register in br_port, the override registers of
br_tage and br_ind, and the correction register here.
The enqueue and the bus are crossings of br_ftq in the crossing table, and
so is ``sq_ret_pc``, which br_ind takes in the cycle after the squash
through the entry select and the window add described above. Every other output that another unit
uses in the same cycle comes from a flop. ``fetch_valid`` is registered as
well, from the next fetch and tail pointers.

.. list-table::
   :header-rows: 1
   :widths: 40 14 12 22 12

   * - Crossing
     - Producer
     - Share (ps)
     - Consumer
     - Share (ps)
   * - ``enq_*`` into the tail entry, the read words and the pointers
     - br_npc
     - 1,650
     - br_ftq
     - 600
   * - ``sq_*``, the squash bus
     - br_ftq
     - 1,250
     - every unit on the bus
     - 1,000
   * - ``sq_ret_pc``
     - br_ftq
     - 1,250
     - br_ind
     - 1,000

The squash bus share counts from the clock edge at the request registers,
so it holds their 550 ps to the br_ftq port and 700 ps of selection. The
override registers of br_tage and br_ind arrive on ports of their own, and
the first step of that selection picks br_tage's override when it is valid
and br_ind's otherwise, without an age compare. This does not break the
rule that the oldest squash wins, because the two never meet at the top.
Both predictors override only the block in P3, which was enqueued two
cycles earlier, and a block ends with either a conditional branch or an
indirect jump. The tie-break is still defined. br_tage's override wins
whichever block is older and br_ind's is dropped, and the FTQ unit test
drives both ports at once on different blocks to check it.

br_sel (dispatch, merge and micro-op queue)
-------------------------------------------

Walks the FTQ at the fetch pointer and issues demand reads. Each read covers
one or two windows of one block, never crossing a 4 KiB page; a block needs
one to three reads. For each read it pushes a descriptor into br_dec's fetch
buffer in the same cycle. When the decoder path is idle and br_npc offers a
P0 block, it issues the bypass read for the block's first two windows (one
if the second lies on the next page), described below. Only a back-end
squash, with ``dm_kill``, holds requests back; a request in a front-end
squash cycle is issued and br_dec marks its descriptor dead or cut.

br_sel writes the output of D4 and U4 into the micro-op queue and drives
``m_uop`` from the queue's output register. A lane enters that register only
when its block is older than final_ptr.

Source plan and early wake
~~~~~~~~~~~~~~~~~~~~~~~~~~

The probe result of each block splits its stream between the two paths.
br_sel_uoc serves a block from where the line chain enters it up to its
first uncovered PC, and the decoder serves from there to the next break or
squash point. The dispatch follows this plan with the fetch pointer, which
is the decoder position:

* A block is not read before its probe result is in: the probe pointer
  has passed it, or ``pr_*`` reports it in this cycle, which the dispatch
  takes from br_pfe's flops because the FTQ's fetch word gets it a cycle
  later. Inside a stretch the
  decoder already serves (the block before ended without a break, no squash
  has named it since it was enqueued, and it was decoded to its end) the
  result is not needed, and the block is read whole as before.
* A present block is skipped without a read, one block per cycle. So is a
  block whose end a squash has moved to or before its first uncovered PC.
* Any other block is decoded as a new stream from its first uncovered PC X:
  ``fb_stream`` is high, ``fb_start`` is X and the first read is X's window.

The FTQ sets the break bit only for a back-end redirect and an override,
but every squash restarts the probe and the cache path at the block after
the squash point, so the decoder's stretch must end there too.
The dispatch therefore reads a block's break from br_sel_uoc's block copy
(``copy_brk``), which takes the predicted break from ``p2_*`` and is set by
every squash that names the block. In the cycle right after the enqueue the
copy is not written yet, and the FTQ's break bit alone decides. The dispatch
keeps one bit per FTQ index of its own, set when the last squash of the
block was a predecode correction. The next block then does not start a new
stream, because the correction continues on the sequential path, so a
decoder start in the next block still counts as an early wake.
For example, when an override that keeps N not taken arrives while the
decoder is inside N, the decoder stops at N's end and takes its plan for
the new N+1 from the probe, which restarts its walk there.

The fetch pointer may run ahead of the cache path up to the probe pointer,
which is the wake: the decoder starts on uncovered code while U3 and U4
still stream the older lines, and D4 holds its output until the merge
reaches it. The wake is always on.

The CTRL enable bit never reaches the selector. br_pfe applies it when it
plans a block: with the bit clear its lookups find nothing, so the block is
reported uncovered from its start, or from the point where the line chain
of an older block planned with the bit set ends inside it. Every selector
decision on a block (skip, new stream, wait for the fetch buffer, the
bypass read) follows that recorded plan, so the bit may change at any time,
also in a redirect cycle. A block already planned for the cache keeps its
plan, and its lines are looked up and delivered as before. With the bit
clear from reset every block is decoded from its start, as in a front end
without the cache. The dispatch then still waits for each block's probe
result, and a stream start that does not follow the decoder's last block
waits for the fetch buffer to drain (after a front-end squash, for example).

For example, take a taken branch to 0x1000 with lines at 0x1000 (VB 16) and
0x1020 (VB 16) and no line at 0x1040, and a size-limited block N from 0x1000
to 0x1040 followed by block N+1 at 0x1040. The probe reports N present and
N+1 uncovered from 0x1040. The dispatch skips N and sends the decoder to
0x1040 as soon as N+1's result is in, while U1 still looks up 0x1020.

X lies in the block's first or second window. br_dec counts rel from the
window of ``fb_start``, so a block decoded from its second window gets
``fb_end_rel`` one window lower and ``fb_shift`` set, and br_sel moves every
rel that crosses between br_dec and the FTQ by one window for that block (a
24-bit table written at each push). The shift compares only PC bit 5 of X and
the block start, so it cannot express an X in the extra window. br_pfe never
plans one there, and br_sel_checker asserts that every pushed start lies in
the first or second window with ``fb_shift`` to match
(``a_stream_start_window``). A squash point in front of X becomes rel 0 with
keep low for the decoder. Predecode corrections of both paths go to the FTQ
through br_sel, the older of the two in a cycle.

Bypass read
~~~~~~~~~~~

The bypass read is launched in P0 from the P0 PC, and nothing that br_npc
works out in P1 reaches br_sel or br_dec in the same cycle. The dispatch
fires it when the fetch pointer is at the tail with no window read, no block
waits in P1 (``p1_valid``, a register) and br_dec has two free slots. Then
the P0 block is enqueued at the tail in the next cycle or not at all. Two
plans are taken:

* The decoder owns the stream (the last block it read ended without a
  break), and the block continues it. It is read whole from its start.
* The block is the target of a squash in the cycle before, the decoder path
  holds nothing older (``start_free``), and the probe looks the target up in
  this cycle. It starts a new decoder stream at its start.

Everything the push needs is registered at the end of P0: the index (the
tail), the windows, the start, the stream bit, the FTQ's stream fault tag
and the micro-BTB guess of the end and the taken bit, which are pushed as
provisional fields. The push in P1 comes from these registers alone, with
``fb_bypass`` high. In P2 the verdict follows from flops. br_sel registers
``bv_drop`` in P1 from what it knows in flops (the probe's lookup at the
squash target hit, or a late miss in the fire or push cycle cut the decoder
behind the read), and br_ifu wires br_npc's P2 register to br_dec as
``bv_enq``, ``bv_end_rel`` and ``bv_brk``. br_dec drops the read unless the
block was enqueued and br_sel keeps it, and takes the block's end and break
from the verdict.

The dispatch treats a kept read as the first read of the block: once the
block is stored, the fetch pointer finds it with its first windows read and
reads a third window normally or steps over it. A dropped read leaves the
block to the normal dispatch. A block whose read started in P0 does not wait
for the probe at the fetch pointer, because the probe will report it
uncovered from its start: the walker missed there in P0, and it keeps the
miss. br_sel_checker asserts that report.

For example, after a back-end squash in cycle 1 the target block is in P0 in
cycle 2, where the probe looks it up and the bypass read is issued. If the
lookup misses, the descriptor is pushed in cycle 3, D1 starts on it, and in
cycle 4 the verdict gives its end from the BTB. If the lookup hit, the
verdict drops the read and the cache path serves the block.

D1 joins a taken end with the stream start behind it into one group, and
the merge takes a D4 group whole. A decoder stream whose code does not follow
the decoder's last block directly (the cache path serves something between
them) therefore waits until D1 has taken every older read: the fetch buffer
is empty (``fb_space`` is 8), or it holds only dropped reads since a back-end
redirect. Older micro-ops may still sit in D2 to D4, in groups of their own,
and so may an instruction that D1 holds across a predecode correction
(see br_dec).
A stream that continues the decoder's last block at a break, with X at the
block start, is pushed at once.

EARLY_WAKES counts the decoder streams started at an uncovered PC inside a
stream while the merge still waits for older code. This event and the
others of br_sel (the micro-ops written from each path and the empty
cycles) leave br_sel from registers, one cycle after the cycle they count.

Micro-op cache path
~~~~~~~~~~~~~~~~~~~

br_sel_uoc runs U1 of the cache path and keeps the block and plan copies,
its child br_sel_uoc_cut runs U3, U2 is br_uoc's data read, and br_sel_u4
is the U4 register stage in front of the merge.
U1 holds the stream position, a PC X in block N, and looks X up on ``ul_*``
once per cycle. After a hit the next PC is X + 2*VB, or the start of the
next block when the line reaches a predicted-taken end of N or of N+1. We
compare the two block ends as halfword distances from X, which are ready
before the tag match, so only a 5-bit compare and a select follow
``ul_vb``. PC bits 47:6 only pick a precomputed increment. A line that runs
past the end of N+1 leaves U1 one block short, and U1 steps N without a
lookup in the next cycle.

The stream follows the plan. At a stream start U1 looks the block's start up
while the block is still in the predictor's P1, before its end and its probe
result are known, which is what lets a back-end squash whose target hits
write the queue five cycles later. The start comes from our own register of
the P0 PC (``p0_valid``, ``p0_pc``), and the lookup goes out only while the
predictor's P1 register is set (``p1_valid``) and U1 waits at the FTQ tail,
because only then is that register the next block to be stored, at the
tail. A P0 block that a P1 re-steer or a squash kills never sets
``p1_valid``, and a P1 block is always stored at the tail unless a squash
removes it. The P0 PC is registered in a squash cycle too, so a new path
whose first P0 meets its squash keeps its start, and U1 takes the pointer
N+1 from the squash and meets that block at the tail. After such a lookup U1 moves to the line's end and stays in the
block, and in the next cycle it takes the block's end and break bit from
the predictor's P2 register (``p2_*``) and steps on as usual. So U1 never
uses what the BTB works out in P1, and the cost is a cycle without a lookup
when the first line already reaches the block's end.

For example, a redirect to 0x4010 puts the block [0x4010, 0x4016) in P1 in
cycle t, and U1 looks up 0x4010 and hits a line with VB 11 (up to 0x4026).
In t+1 the P2 register says the block ends taken at 0x4016, so U1 steps to
the next block's start and looks it up in t+2, while U3 cuts the first line
at 0x4016 from the copy.

Once the probe result is in, U1 stops at the block's first uncovered PC and skips blocks up
to the next stream start, and a stream start whose start is uncovered is
skipped too. U1 takes a block as a stream start when the block before it has
its break bit set or was cut by any squash, a predecode correction
included, which is the rule the dispatch and the probe follow. A miss
before the result is in waits for it and is looked up again. A miss at a PC that the plan gives to the cache is a late miss
(below).

U3 cuts each line that br_uoc returns on ``ud_*``. A lane's PC is
``ud_pc + 2*LOFF``, and its block is found by comparing LOFF with the ends of
N to N+3. A lane is offered when its block is enqueued and probed and the
lane lies below the block's first uncovered PC. Lanes behind a taken end are
dropped. The offer is the longest run of such lanes from the first lane not
yet taken, moved down to start at lane 0. A line whose next block is not
enqueued yet therefore offers its first lanes now and the rest later, and a
line that spans more than four blocks is taken in passes. The first lane at
or past the uncovered PC ends the stream: the younger lines in br_uoc are
marked dead and dropped as they reach U3, and U1 skips to the next stream
start.

The block copies and the plan copy are written from the predictor's P2
register, a cycle after the enqueue, and U1 and U3 read the block in that
cycle from the register itself. A squash that names the block in that cycle
takes the block's start from the register too, because the squash rewrites
the end in the copy from the start.

U3 takes its block fields from registers rather than from the block copy.
They are read one cycle ahead for the line that will be at the head, with
that cycle's copy writes forwarded, so the copy reads stay off the path into
the merge. Both candidates (the head line's blocks and those of the line
behind it) are registered, and whether U3 took the head picks one of them in
the next cycle, so the take, which settles last, drives two flops (a
one-hot pick that splits the select's fan-out) rather than every field of
the view. A block counts for this view once the FTQ tail has
passed it. Only a line that starts a new pass waits one cycle for them.
A probe result of the current cycle comes from br_pfe's flops, so U3 takes
it from ``pr_*`` beside the view, and the first line after a redirect does
not wait for the view to catch up. It takes a reported block that is not
present only when the head line ends at or before the block's uncovered PC,
against a line end kept with each shadow entry, so the lane compares never
wait on the report. Such a block then counts as covered for this line. A
line that runs past the uncovered PC waits a cycle for the view.
While U3 offers a line that stops the stream or ends at a stale end, U1
keeps its position, and a lookup it makes in that time comes back as a dead
line that U3 drops.

For example, take a line at 0x2008 with VB 10 (instructions at 0x2008,
0x200c, 0x2010, 0x2014 and 0x2018, each 32 bits), block N from 0x2000 to
0x2010 without a taken end and block N+1 from 0x2010. The first two lanes
get N's pointer and the last three N+1's. If the probe found N+1 uncovered
from 0x2014 (it saw a shorter line at 0x2008), U3 offers three lanes, drops
the rest and stops the stream, and the decoder starts at 0x2014.

The instruction that reaches a predicted-taken end must end there and be a
jump or branch (a fused auipc and jalr counts). Otherwise the end is stale:
U3 offers that instruction, drops the lanes behind it and holds a request on
``pd_*`` until its squash arrives, with U1 stopped. The request ends the
block after that instruction, or after the second instruction of a fused
pair, so the pair stays whole. The same holds for the end of a short block
that the instruction covers wholly, such as a taken end at 0x2010 of the
block [0x200E, 0x2010) inside an addi at 0x200C. The request still names the
instruction in its own block.

A taken end in the extra window (rel 33) is real only for a 32-bit branch
on the second window's last halfword, and no instruction of the block
starts past that window. Our block copy therefore keeps such an end as the
second window's end (rel 32) with an extra bit. Lanes are placed against
rel 32, so a lane in the extra window falls behind the taken end, and an
instruction that reaches rel 32 must be that branch and end at rel 33.
Take a block from 0x1000 whose bne at 0x103E has become two c.add: the
c.add at 0x103E reaches 0x1040 and is corrected with end rel 32 and target
0x1040, and the c.add at 0x1040 is dropped and comes back with the next
block. U1 steps to the next block at rel 32 as well, so it never looks up a
line in the extra window within the block.

A not-taken end in the extra window (P2's block after a predicted 32-bit
branch on rel 31) is kept the same way, but the next block starts at rel 33,
so a lane on rel 32 would belong to neither block. U3 therefore requires the
instruction that reaches rel 32 to end at rel 33, or raises the correction
with end rel 32 and the extra window's first PC as target and drops the
lane on rel 32 behind it.

An override names its block's last halfword, so the squash leaves the
block's end in our copy where the FTQ holds it, and an end in the extra
window keeps its extra bit. One that makes the end taken sets the taken bit,
so the stale-end check sees that end. For example, with an add at 0x061E in
the block [0x060A, 0x0622) overridden taken, U3 raises the correction at the
add, and 0x0622 follows it.

A taken override can come in the cycle in which U3 hands over lanes of its
block. U3 judges those lanes from a view loaded a cycle earlier, which does
not hold the new taken end, so it records the handed lanes (offsets, ends,
jump bits and blocks) and the squash point and checks them one cycle later
from those registers. The lane whose instruction holds the kept halfword
must be a jump or branch that ends right after it. Otherwise U3 raises the
correction for that instruction then, marks the lines behind dead and keeps
U1 stopped, and the compare stays off the squash bus. For example, a 32-bit
add at 0x800004B4 is handed over from the block [0x800004A6, 0x800004B8) in
the cycle of a taken override at rel 11 (0x800004B6). In the next cycle U3
raises the correction at the add, and 0x800004B8 follows it.

An instruction that runs past its block's end is judged with the end of the
block it runs into, so it waits in U3 until that block is enqueued. One
that runs past the last block of the view ends the pass, and the next pass
starts at the instruction's own block rather than at the block after the
view, so the blocks it covers are judged together with it. For example,
an add at 0x8000103E ends the block [0x80001000, 0x80001040) and covers the
block [0x80001040, 0x80001042), which ends taken at a c.j that is no longer
there. If that block is not enqueued when the line reaches U3, the add
waits. Once it is, U3 finds that the add reaches the taken end without
being a jump and raises the correction, and 0x80001042 follows the add.

A not-taken override leaves the block's end and break bit in the same way,
and the next block starts there. Because
the predicted branch may be stale, our copy also sets a bound bit, which
follows from the squash alone (not taken, from an override). An instruction
that reaches a bound end must end exactly on it, or U3 raises the
correction for it (after the second instruction of a fused pair), as for a
stale taken end. No micro-op is marked taken there. A bound end in the
extra window is kept like a taken one, as rel 32 with the extra bit, and
the instruction that reaches rel 32 must end at rel 33. The ends that a
back-end redirect or a predecode correction leaves lie after an instruction
and are not checked. For example, after a not-taken override of the block
[0x100012A0, 0x100012BC) at rel 13, the fused slli at 0x100012B6 and srli at
0x100012BA run to 0x100012BE, so U3 ends the block there with a correction,
and the next block starts at 0x100012BE.

A line with a stale end can leave U3 in the cycle of a squash of a younger
block, and the request must not be lost then, or the instruction is followed
by the stale target's code. We do not compare the request with the squash in
that cycle, because both arrive late on the U3 path. Instead the request and
the squash point are registered, and the request is held off ``pd_valid``
for one cycle while the registered copies are compared. A squash at or
before the stale end drops it, and a younger one lets it go out a cycle
later than usual. A not-taken override of the request's own block drops it
only when the instruction ends on the override's end. The lines behind are marked dead either way, and U1 stays
stopped.

U4 holds two cut lines, each with its lane PCs and FTQ pointers, so the
merge compares and writes from flops. U3 hands a line over whenever a
register is free, which the register count tells, so neither the merge's
choice nor a full queue reaches back into U3 or br_uoc's hold registers.
The merge's ready into D4 and into U4 is then worked out from registers
alone (D4's and U4's heads, the expectation and the queue count) through
one level of compares.
Two registers let U3 hand over a line in every cycle while the merge takes
one. The stage adds one cycle between a hit and the queue write. A
front-end squash clears the U4 lanes it removes one cycle later, with the
merge's registered cut, in the cycle in which the merge writes nothing, and
a line left without lanes leaves U4 without a write. A back-end squash
empties U4.

The merge writes only the micro-op it expects next, from whichever source
holds it. A fused pair counts as one instruction as long as both its halves
(from RVC and BRVC), so the expectation after a pair is exact. Like a 32-bit
instruction, a pair can cover short following blocks wholly, and those
blocks then have no micro-op. A block holds at least one halfword and a
pair reaches at most three halfwords past its own block, so at most three
blocks are covered (a 32-bit instruction covers at most one). The first
covered block is found in the cycle it is needed, from the length of the
block after the expected one. The second and third are counted from
registers and used a cycle later, which keeps three block copy reads and
their adds off the ready into D4 and U4. When a write leaves two or more
halfwords past the block end and the next block is covered, the merge
therefore waits one cycle. Counting stops behind a covered block with its
break set. For example, a lui at 0x2008 in a block that ends at 0x200A,
followed by blocks [0x200A, 0x200C), [0x200C, 0x200E) and [0x200E, 0x2010),
and an addi at 0x200C, covers all three blocks, so the next micro-op at
0x2010 belongs to the fourth block after the lui's.

When the last covered block ends taken, the next micro-op starts the block
after it, at the predicted target, but only if the instruction that covers
it is a jump or branch (or a fused call) that ends exactly on that block's
end. Only then is the end real, and neither the decoder nor U3 corrects it.
Behind any other instruction the end is stale and a correction will come,
so the merge keeps expecting the chain PC. It must not take the stale
target's lanes from U4 in the meantime, because the decoder finds a stale
end in a wholly covered entry only when that entry becomes D1's head, which
a slow read can delay well past the write of the covering instruction
(design review R6-1). For example, a fused auipc and jalr at 0x2008 whose
jalr wholly covers [0x200E, 0x2010), which ends taken to 0x2020, continues
at 0x2020, while an addi in its place waits for the correction and then
continues at 0x2010.

An empty source may still owe older code. For example, the decoder delivers
a fused call that ends block N and has not yet delivered N+1 and N+2, while
U4 already holds the line of N+3, which must wait.

A block is left only once the micro-ops written reach its end. Take a
cached line of 8 micro-ops that ends in a fused ``la t0`` at LOFF 15, in a
block that ends with ``jr t0`` behind it. The jr comes from the decoder and
the line at the jr's target is already in U4, so U4 must wait until D4 has
delivered the jr. The bound checker keeps its own copy of every block's end
and checks this at each write that moves to a younger block.

A squash that removes U1's position restarts U1 at the start of block
``sq_ptr`` + 1 under the plan. No lookup is issued in a squash cycle. Lines
in br_uoc whose entry is removed are marked dead in our shadow of them at
the end of the squash cycle and dropped when they reach U3. When no older
line is left, br_uoc drops them all at once with ``ud_flush``, which comes
from our register one cycle after the squash, as does the flush of a
back-end squash. A lookup in that cycle is kept by br_uoc and becomes the
first line of the shadow. A line that is only partly removed needs no cut
of its own, because the squash rewrites the end and break bit of its block
in our block copy and the removed lanes fall behind that end. The taken bit
stays set only for a taken override, and the bound bit only for a not-taken
one. The squash
bus is a crossing with a 1,000 ps share on our side, so U3 adds the
squash's end to a distance computed from registers in one add.

A line at the head of U3 in the squash cycle is still offered in that
cycle, and U4 removes its lanes behind the squash point later:

====== ================================================================
Cycle  Squash on the bus in cycle c
====== ================================================================
c      U1 makes no lookup and takes its new position. The shadow marks
       the removed lines dead. U3 may hand U4 lanes of a removed line,
       and the merge may write lanes of U4 or D4 that the squash removes.
       A back-end squash empties U4 and the micro-op queue.
c+1    br_uoc applies ``ud_flush`` if it was raised, and U3 drops every
       dead line. The merge applies its registered cut to the queue and
       to U4 after a front-end squash and writes nothing. D3 and D4 apply
       the squash from ``dsq_*``, and the merge takes nothing from D4,
       whose lanes are removed only at the end of this cycle. U1 may look
       up the new position.
c+2    Both paths deliver the new stream.
====== ================================================================

The merge cannot rely on its expectation alone in c+1, because a back-end
redirect's target can match a lane that D4 still holds. For example, a
branch at 0x1100 that ends block N is predicted taken to 0x10F0 and resolves
not taken. The wrong path's block N+1 runs from 0x10F0 through 0x1104, and a
D4 group of it that starts at 0x1104 is exactly what the merge expects
after the redirect (N+1 at 0x1104).

======================= ====== ====== ==========================================
Signal (br_sel_uoc)     Dir    Width  Meaning
======================= ====== ====== ==========================================
ul_*, ud_*              out/in        br_uoc's fetch lookup and U3 line.
p0_valid, p0_pc         in     1, 48  The predictor's P0 read and PC, from
                                      its registers. The PC is registered
                                      here and looked up in P1.
p1_valid                in     1      The predictor's P1 register holds a
                                      block.
p2_valid, p2_ptr,       in            The predictor's P2 register: the block
p2_start, p2_end_rel,                 enqueued in the cycle before, for U1
p2_taken                              and the copies.
tail_ptr                in     6      FTQ tail. Blocks before it are stored.
probe_ptr, pr_*         in            Probe results. A block's plan is known
                                      once the probe pointer has passed it.
                                      The probe reports stored blocks only.
lm_valid                out    1      Late miss, from a register.
lm_ptr, lm_pc           out    6, 48  Block and PC of the miss.
pd_valid                out    1      Stale taken end, held until a squash at
                                      or before the requested point. Raised
                                      in a squash cycle, it goes out one
                                      cycle later.
pd_ptr, pd_rel,         out           As br_dec's ``pd_*``.
pd_end_rel, pd_target
u3_valid                out    8      Lanes for the merge, from lane 0.
u3_uop, u3_pc, u3_ptr   out           Micro-op, PC and FTQ pointer per lane.
u3_ready                in     1      U4 takes every valid lane (a U4
                                      register is free).
======================= ====== ====== ==========================================

``make unit-seluoc`` runs the path against models of the FTQ, predictor,
probe, br_uoc and merge, with lines replaced after their fetch and filled
after their probe, squashes of every kind, stale ends and resets in traffic.
The regression runs it as the ``unit_seluoc_*`` tests.

In ``make synth`` of the whole design (slow corner, 400 MHz) the U4
registers take every path that ran from br_uoc's hold registers and data
macros through U3 into the merge, the queue write and D4. Before U4 those
paths missed the clock by up to 109 ps into D4, 74 ps into the merge's
expectation and 61 ps into the queue. With U4 the worst endpoints of the
merge and of the queue have +59 ps and +82 ps, every U4 register has more
than +400 ps, and no path into D4 within 400 ps of failing starts in
br_uoc. With U1 off the P1 enqueue, no path from the BTB's P1 result, the
FTQ's commit pointer or the squash bus fails in the cache path in either
draw. The one failing group left is U1's PC reached from br_uoc's data
macro through U3's halt, at -158 ps in the default draw (none fail in the
draw with ``SYNTH_SEED=1``). These figures move by up to about 200 ps
between runs with unrelated changes, so they are a guide rather than a
bound.

Since the decoder squash and ``ud_flush`` come from our registers, no path
from the squash bus fails in br_sel, in br_dec's D3 and D4 or in br_uoc in
either draw (``make synth`` and ``make synth SYNTH_SEED=1``). On the RTL
of this release a few paths of ours still miss: U3's pick of its two view
candidates into the view registers (-132.0 ps in the default draw, -63.5 ps
with ``SYNTH_SEED=1``) and U1's next PC from ``u1_ptr_reg`` (-53.9 ps in the
default draw).

=========================================== ========================== ===================================
Result                                      Measured                   Measured by
=========================================== ========================== ===================================
Resident 128-byte loop, 32-bit ALU code,    8.00 micro-ops per cycle   ``unit_seluoc_loop_a0`` (a4, a8,
cache path alone, head 0, 4, 8, 28 bytes    at every alignment         a28)
into a window
Back-end redirect to first U3 lane when the 4 cycles (333 redirects)   ``unit_seluoc_latency``
target line hits
=========================================== ========================== ===================================

Late miss
~~~~~~~~~

U1 decides, not the present bit. When U1 misses at a PC X that the plan gave
to the cache (the line was evicted since the probe), br_sel_uoc raises
``lm_*`` for one cycle and stops its stream at X. br_sel then:

#. cuts the decoder behind X: ``dsq_*`` carries a squash at (N, rel of X)
   with keep low, one cycle later.
#. records X in the FTQ (present cleared, first uncovered PC X) and rewinds
   the fetch pointer to N, unless the dispatch has not reached N yet. br_pfe
   flushes its prefetch queue and rewinds its own pointer.
#. restarts the decoder at X as a new stream once the fetch buffer is empty,
   behind the older decoder work, which is delivered first. The decoder then
   serves the rest of the stream up to its next break.

A late miss never goes out in a squash cycle. One raised then waits while
the squash goes out (br_sel keeps it raised, and br_sel_uoc keeps its block
and PC in the ``lm_*`` registers), and D1 waits with it (``dsq_miss``). It
leaves in the first cycle without a squash, unless a squash removes X
itself, which drops it. The decoder then takes the squash first and the cut
after it. This keeps the squash compare off ``lm_valid``, which the FTQ and
br_pfe use in the cycle it arrives.

Decoder squash (br_sel to br_dec). Every field but ``dsq_miss`` is a
register loaded in the cycle of the squash or late miss and valid in the
next one:

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
dsq_miss                out   1      A late miss is raised (``lm_valid`` of
                                     br_sel_uoc) or held over a squash, both
                                     from registers, so D1 waits.
dsq_valid               out   1      Squash bus or late-miss cut, one cycle
                                     later.
dsq_ptr                 out   6
dsq_rel                 out   6      In br_dec's own rel, see above.
dsq_keep                out   1      Low for a late-miss cut.
dsq_backend             out   1      Back-end squash, never with a cut.
dsq_brk                 out   1      A P3 override of ``dsq_ptr``, which
                                     keeps the block's end and makes it a
                                     break.
dsq_taken               out   1      The override made that end taken.
======================= ===== ====== ==========================================

Verification of the selector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench (``make unit-sel``) drives br_sel with models of the FTQ,
the predictor, the probe, br_uoc, the instruction cache and D4. The probe
model walks a line chain over a set of resident lines, and the testbench
evicts lines it has just found, so U1 misses them later. The D4 model works
in the decoder's own rel and applies ``dsq_*`` when it arrives, to what it
held before that cycle's push, and it never joins reads into one group that
D1 would not hold together. Expected micro-ops come from the
block list alone, whichever path delivers them. Its FTQ model ends a block
just before the resolving instruction of a back-end redirect without keep,
so one phase slows the demand reads and has the back end empty the block at
the fetch pointer through its first instruction. Another resets the unit
while the bound checker still follows a block at index 0 with a read to
come. In its last phase the testbench flips the enable bit every few
hundred cycles and in about a quarter of the squash cycles. Its probe model
sees lines only with the bit set, while its br_uoc model finds every
resident line, and every check follows the plan of each block.

The bound checker asserts program order at every queue write with both
sources live (the expected micro-op, or a younger block once the block is
done) and progress after a redirect: the queue is written within 512 cycles
of a back-end squash unless another redirect comes first, and that nothing
is written in the cycle after a squash, while D4 applies it. It also counts
cache-to-decoder switches after a redirect and their empty cycles. For U4 it
asserts at most two lines, a ready to U3 that follows the line count alone,
lanes that fill from lane 0 also after a cut, an empty stage after a
back-end squash, and no cache write from an empty stage.

The proofs in formal/sel run at small sizes. The merge keeps program order
with D4 and U4 heads chosen freely by the solver within their in-order rules,
in blocks whose first micro-op may be a fused pair with a 16-bit or 32-bit
second half (bounded, depth 14). The dispatch reads every block's windows
once and in order when the probe plans every block uncovered from its start,
as it does with the cache off (``sel_dispatch``, k-induction). With the cache
on (``sel_dispatch_cache``) the solver plans each block as the probe may, and
the dispatch reads only the windows the plan leaves to the decoder, once and
in order, restarts at the missing PC after a late miss and keeps the older
reads across a squash. That proof runs with four live blocks and code in the
first two pages (k-induction, depth 4). There a bypass read counts in its
push cycle when its verdict will keep it, and the solver's probe must report
such a block uncovered from its start. After a back-end squash, the
target's first micro-op is written into the queue within 14 cycles when the
plan gives the block to the decoder, the instruction cache takes a request
at least every other cycle and answers within four, and the probe reports
the block at most one cycle after it is stored (``sel_progress``, bounded,
depth 18; covers show that 14 cycles are reached and that a kept bypass
read writes in cycle 7). The bound was 11 while the probe could report the
block in its enqueue cycle and the dispatch took that report at once. The
harness drives the dispatch's plan inputs directly. br_pfe's registered
report reaches br_sel a cycle later than the harness's ``pr_valid``, and
br_sel passes it to the dispatch in that cycle, so the dispatch sees each
plan in the same cycle as in the proof.
When the plan gives the block to the cache and a U3 model offers its line 4
to 7 cycles after the squash,
U4 and the merge write the first micro-op within 8 cycles, also with a
wrong-path line and a front-end squash just before the redirect
(``sel_cache_progress``, bounded, depth 12; covers reach the fastest write
in cycle 5 and the bound). In simulation the bound checker asserts the
queue write within 512 cycles of a redirect, because the testbench's memory
has no bounded latency, and that a first line handed to an empty U4 after
a redirect, with the expected head, is written in the next cycle.

Other ports added to br_sel: ``probe_ptr``, the snooped ``pr_*`` (for
br_sel_uoc only) and ``start_miss`` from br_pfe, ``p0_guess_*``,
``p1_valid`` and ``p2_*`` from br_npc, ``lm_valid``/``lm_ptr``/``lm_pc``
(out), ``ul_*`` and ``ud_*`` to br_uoc, ``dec_pd_*`` from br_dec and
``pd_*`` to the FTQ, and the counters ``cnt_uops_uoc`` and
``cnt_early_wake``. br_sel sees the enqueue only through ``p2_*`` (the
block copies, br_sel_merge and the late-miss block bases) and takes
``enq_fault`` for the stream's fault tag. The bound checker models the
source plan from the P1 enqueue itself, so it is bound to br_ifu, and the
unit testbench places it next to the selector.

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
fb_space                in    4      Free descriptor slots in br_dec, from
                                     its count register. br_sel counts all
                                     eight as free while br_dec applies a
                                     back-end squash.
fb_ptr                  out   6      Block of this read.
fb_win                  out   43     First window.
fb_two                  out   1      Two windows.
fb_stream               out   1      The block starts a new stream: decoding
                                     starts at fb_start (else it continues on
                                     the instruction chain).
fb_start                out   48     Block start.
fb_end_rel              out   6      Block end.
fb_brk                  out   1      A new stream follows the block.
fb_taken                out   1      The block's end is predicted taken
                                     (the FTQ's ``fetch_taken``, the
                                     micro-BTB guess on a bypass read). A
                                     not-taken override leaves fb_brk
                                     without it.
fb_last                 out   1      Last read of the block.
fb_drop                 out   1      Always low. A bypass read is dropped by
                                     its verdict.
fb_fault                out   2      Fault tag of the whole block.
fb_bypass               out   1      Bypass read. Its fb_end_rel, fb_brk and
                                     fb_last are the micro-BTB guess.
fb_shift                out   1      The block is decoded from its second
                                     window, and rel counts from there. Never
                                     set on a bypass read.
bv_valid                out   1      Verdict on the bypass read pushed in the
                                     previous cycle, from a flop.
bv_drop                 out   1      The plan did not hold, from a flop.
bv_enq, bv_end_rel,     in    1, 6,  At br_dec, from br_npc's P2 register:
bv_brk                        1      the block was enqueued, its end and
                                     taken bit.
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

The demand port is above. Both ITLB lookups are combinational and answer in
their own cycle. The cache launches its lookup from its page register
(below), so ``dl_vpn`` and ``dl_valid`` come from flops:

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
dl_valid / pl_valid     in    1      Demand / prefetch lookup that counts: it
                                     may start a walk and takes the held fault.
dl_vpn / pl_vpn         in    36     VA[47:12].
dl_hit / pl_hit         out   1      A translation or a fault is known.
                                     ``dl_hit`` answers from the entries
                                     whatever ``dl_valid`` says, and from the
                                     held fault only with it.
dl_ppn / pl_ppn         out   32
dl_fault / pl_fault     out   2      BR_FAULT_* (valid with hit).
======================= ===== ====== ==========================================

A valid lookup that misses starts a walk for its requester (one outstanding
each) and is repeated by the cache until it hits. For an sfence.vma or a satp
write br_port drives ``flush_raise`` straight from ``s_flush_valid``, and
``flush_open`` from its flush registers, from the cycle after the raise
through the completion. The ITLB starts no walk while either is high,
because a walk started in the raise cycle would carry the ASID of the
registered satp, which is already stale at the port. It installs nothing,
records no fault and drops the walks in flight while ``flush_open`` is high.
The install's fill enables see only registered state: the fill's page-size
mask is registered with the PMP split, so the overlap compare starts from
flops. The PMP check of a staged walk response takes the NAPOT masks from a
register (br_pmp_napot computes them from pmpaddr). They lag pmpaddr only in
the cycle after a PMP write, and a response checked then is already marked
stale and fills nothing. The walk request leaves from registers, loaded with the request that
is offered next: one held until taken, else a pending one (demand first),
else a walk started in this cycle. A new prefetch walk is offered a cycle
later when a demand lookup could have started one in the same cycle, which
keeps the lookup CAM off the payload select. A walk still pending and not
offered when a flush is raised is cancelled, because offered later it would
carry the old ASID. PMP entries come from the register block as
``pmp_cfg[16x8]`` and ``pmp_addr[16x42]``, as written. br_pmp applies
the 4 KiB grain itself: TOR compares pmpaddr bits 41:10, NAPOT takes bits 8:0
as ones, and A = NA4 (which the register block never stores) is taken as
NAPOT, so a region is always whole pages and the per-page check is exact.

br_icache also has the prefetch port (``pf_req_valid``, ``pf_req_ready``,
``pf_req_pa``, best effort, below demand), the probe port, the fence.i flush
(``fencei_valid``, ``fencei_ready``), and the AXI master.

br_pfe (probe and prefetch)
---------------------------

br_pfe owns the micro-op cache's two probe ports. It has a walker, which
follows the line chain of one stream, and a reporter at the FTQ probe
pointer, which turns what the walker has found into a present bit and a
first uncovered PC for each block.

The walker keeps a cursor: the start PC of the stream it walks, the first PC
not yet found covered, a miss flag, and the cursor's distance in halfwords
from the first window of the next block to report. Every cycle it looks the
cursor up on ``pp0`` and, at the same time, looks up the line after it on
``pp1``, at ``cursor + 2*G`` where G is a guess of the first line's VB (the
last VB it walked, 16 after a restart). When ``pp0`` hits with VB equal to G
the two lookups form a chain of two lines, and the cursor moves to the end
of the second. Otherwise it moves one line. A miss stops the walk at that
PC. For example, a stream of 32-bit instructions has full lines of VB 16, so
the walker covers 64 bytes a cycle. ``pp1`` is sent in every cycle that
``pp0`` is, and its answer is simply not used when ``pp0`` misses or returns
another VB. The cursor and G are registers, so both lookups launch their
valid and address from flops and neither waits on the FTQ or on the other
lookup. ``pp1_pc`` carries no increment above bit 9, so a guess that
crosses a 1 KiB boundary looks up the wrong line. Its answer is dropped, as
is a second line that ends past such a boundary, and the walk moves one
line in that cycle.

A block whose taken end lies in the extra window counts as covered once the
chain reaches the end of its second window, because no instruction of the
block starts past it. Either the chain holds the 32-bit branch, or the end
is stale and U3 corrects it.

The walker moves to a new stream in three cases: a squash that cuts the
probe pointer restarts it at ``sq_target``, a reported block with its
break bit set restarts it at that block's target, and a stream-start block
whose start is not the walker's stream start restarts it at that start. A
taken end back to the walker's own stream start (a loop) keeps the walk,
because the chain from one start never changes while the lines stay. A walk
that missed before the loop's taken end starts again, because the missing
line may have been filled since. The walker pauses while its distance is 256
halfwords or more.

Two cases save a cycle at a stream start. After a squash that cuts the probe
pointer in cycle 0, the walker looks up the first two lines in cycle 1,
which is the new block's P0. The outcome of the first lookup is registered
as ``start_miss`` for the selector's bypass read, and the block's report is
made one cycle after its enqueue whenever those lines cover it. And when a
block that ends its stream waits at the probe pointer, ``pp1`` looks up its
target instead of chaining from the block's second cycle there on, so the
next stream's first block can be reported in the cycle after the block's own
report. The target is taken from a copy that br_pfe registers from the probe
word, because the FTQ's word itself arrives too late to launch a lookup. The
copy is dropped when the block is reported and on any squash, which may
rewrite the entry. A stream end that is reported in its first cycle at the
probe pointer restarts the walk at its target in the next cycle instead.

The reporter looks at the block at the probe pointer once the FTQ holds it.
It never takes the block being enqueued, because nothing of P1 reaches the
fetch side in its own cycle. The FTQ forwards an enqueued block to its probe
read words in the next cycle. br_pfe rebuilds the FTQ tail from a local
register and br_npc's P2 register (``sq_ptr`` + 1 after a squash, the P2
index + 1 after an enqueue), so this choice starts from registers rather
than from the FTQ's widely loaded one. The bound checker compares it with
``tail_ptr`` every cycle. For a stream start it needs the
walker on that stream. It reports the block when the walker's distance
reaches the block's end_rel (present, uncovered PC at the end) or when the
walk has missed (not present, uncovered PC at the cursor if the cursor lies
in the block, else at the block start). Otherwise the block waits. The
report compares only the distance with end_rel, so no address compare waits
on the FTQ read, and a report moves the distance back by whole windows. The walk crosses
sequential block boundaries, so a line that runs past a block end covers the
start of the next block. For example, blocks A [0x1000, 0x1010) and B
[0x1010, 0x1040) with a line at 0x1000 of VB 16 and nothing at 0x1020 give A
present and B uncovered from 0x1020, and every later block of that stream is
uncovered from its start. With the CTRL enable bit low every lookup counts
as a miss, so every block is reported uncovered from its start.

A block whose fault tag is set (``probe_fault``, from a redirect target that
failed its range or sign check) is reported not present and uncovered from
its start, whatever the walker found. The walker looks up only the low 48
bits of the target, so a hit there says nothing about the bytes the back end
asked for. The block then goes to the decoder whole, where br_sel_dispatch
tags every byte with the fault. For example, an mret to
0x0001_0000_8000_1180 in M-mode, with the line at 0x8000_1180 cached, gives
one exception micro-op with cause 1 at that PC. The prefetch side skips such
a block too (``prefetch_fault``).

The block right after a predecode correction at a 32-bit instruction on a
window's last halfword is also reported not present and uncovered from its
start. br_pfe recognises such a correction on the squash bus (``sq_src``
PREDECODE, ``sq_rel`` bits 3:0 equal to 15, ``sq_target`` at halfword 1 of
its window) and registers ``sq_ptr``. The decoder may hold that instruction
without its upper half, and only the first read of the block after it
brings that half (see br_dec). For example, a lui at 0x2FFE whose block was
predicted taken at 0x2FFE is corrected to end at 0x3002, and the block from
0x3002 goes to the decoder even when a line entered there is cached. A
later front-end squash of the corrected block or a younger one keeps the
mark, because the held instruction stays. A back-end squash or a squash of
an older block clears it. The prefetch side is not changed. A U3
correction of the same shape marks the block too, which costs one decoder
read.

The report leaves br_pfe from a register (``pr_*``), so the probe result
never passes more than two units in a cycle. The FTQ steps its probe
pointer on ``pr_valid`` when ``pr_ptr`` names the block at the pointer,
one cycle after the report was made. In that cycle br_pfe already looks
at the next block, which the FTQ keeps in a second read word
(``probe_ahead_*``, the block one past the probe pointer), so one block a
cycle is still reported. br_pfe picks the second word with the FTQ's own
step term, a report in its register whose pointer equals the probe
pointer, and every compare with the block runs for both words before that
pick. So a commit that pulls the probe pointer in the report cycle leaves
br_pfe on the pulled block, like the FTQ. A squash that removes the reported block drops the report, and
one that names it keeps it, because the rewrite and the result land in
different fields. A commit that pulls the probe pointer past the block in
the report cycle leaves the report without a step.

For example, after a back-end squash in cycle 1 the walker looks up the
target's first lines in cycle 2 (P0), the block is enqueued in cycle 3 (P1),
and br_pfe reports it in cycle 4. The FTQ and br_sel see the result in cycle
5, and the FTQ writes the present bit and steps the probe pointer at the end
of cycle 5. br_sel takes the result from ``pr_*`` in cycle 5 where it used
to read its plan copy and the FTQ's fetch word, in U3's block view and in
the dispatch, so a target that hits is still written into the micro-op queue
in cycle 6 and the decoder is still woken in the same cycle as before.

The prefetch side follows the probe pointer. Stage A takes the block at the
prefetch pointer when ``prefetch_ready``, a flop, says that stage B will be
free, and the pointer is behind the probe pointer or br_pfe reports the
block in this cycle. The result of such a block comes from br_pfe's report
register, because the FTQ writes it at the end of the cycle, so the prefetch
side starts on each block in the same cycle as it did while the report was
combinational. The FTQ steps the pointer on the same terms, each unit with
its own copy of the pointer compare. The readiness counts the queue slot
that decides B's drain as taken whenever B may write it, which keeps the
duplicate filter off the flop and costs a cycle only when the queue is
nearly full. For a block that is not present it takes the 64-byte lines from
the first uncovered PC to the block end (one or two) and, one cycle later,
writes those that the queue and the issue register do not hold into the
16-line queue. Only the line offset of the second line is added in the cycle
of the FTQ read. When the second line lies in the next 4 KiB page, its upper
bits are added in the stage register one cycle later, and the lines wait
there for that cycle. The queue head is translated on the ITLB prefetch
port, repeated until it hits (a miss starts a prefetch walk). The ITLB
answer is registered before the queue acts on it, and the next line is
looked up in the meantime, so a line can leave every cycle. Once the head's
answer is registered, the lookup moves to the line behind it whether or not
the head leaves in that cycle, and the head's answer is held until it does.
The lookup address thus waits only on registers, not on the issue handshake.
A fault drops the line. The physical line then waits in an issue register
until ``pf_req_ready``, and the instruction cache drops it there if its tags
or an MSHR hold it. The queue keeps its lines in block order, so a squash
removes everything from the first entry of a block younger than ``sq_ptr``
to the tail. It does so one cycle after the squash, from registers, so a
line of a squashed block can still be issued in that cycle. The squash
compare looks at the queued entries only, because the lines written in that
cycle are never squashed (a killed stage B writes nothing), and the
duplicate filter decides only the valid bits of the free slots. This keeps
the filter's compares and the squash compare in separate paths. A late miss
(``lm_valid``) at a block that the prefetch pointer has reached or passed is
registered, and in the next cycle it flushes the queue, the issue register
and the staged lines and moves the pointer back to that block, whose
uncovered PC br_ftq has updated. The register keeps the rewind off the path
from br_sel to br_ftq. A squash in the miss cycle that removes the block
drops the rewind, and lines taken from the FTQ in the miss cycle are flushed
with the rest. fence.i, sfence.vma and a satp write flush them too.

========================= ===== ====== ========================================
Signal                    Dir   Width  Meaning
========================= ===== ====== ========================================
sq_valid, sq_ptr,         in           Squash bus.
sq_rel, sq_src,
sq_target
enable                    in    1      CTRL bit 0.
flush                     in    1      A fence.i, sfence.vma or satp write is
                                       accepted.
p2_valid, p2_ptr          in    1, 6   br_npc's P2 register, for the tail.
tail_ptr                  in    6      Read by the bound checker only.
probe_ptr, probe_*        in           Block at the probe pointer.
probe_ahead_*             in           Block after it.
pr_valid, pr_ptr,         out          Probe result, from flops. The FTQ
pr_present,                            steps its probe pointer on it and
pr_uncovered_pc                        writes it, and br_sel takes it in the
                                       same cycle. ``pr_valid`` has no
                                       reset gate.
start_miss                out   1      The lookup at a squash target in the
                                       previous cycle missed (a flop).
pp0_valid, pp0_pc         out   1, 48  First lookup, from the cursor register
                                       (no reset gate).
pp0_hit, pp0_vb           in    1, 5
pp1_valid, pp1_pc         out   1, 48  Second lookup, with pp0 at pp0_pc +
                                       2*G (no carry past bit 9), or at the
                                       registered target of a stream end
                                       waiting at the probe pointer. From
                                       flops, with no reset gate.
pp1_hit, pp1_vb           in    1, 5
prefetch_ptr,             in           Block at the prefetch pointer.
prefetch_*
prefetch_ready            out   1      Stage A can take a block (a flop).
prefetch_rewind,          out   1, 6   Late-miss rewind, from flops one
prefetch_rewind_ptr                    cycle after lm_valid.
lm_valid, lm_ptr          in    1, 6   Late miss from br_sel.
pl_valid, pl_vpn          out   1, 36  ITLB prefetch lookup of the queue head
                                       (from the queue flops alone).
pl_hit, pl_ppn, pl_fault  in
pf_req_valid, pf_req_pa   out   1, 38  Prefetch of PA[43:6] (issue register).
pf_req_ready              in    1
========================= ===== ====== ========================================

The five valid outputs above have no reset gate, so the reset port has no
path through br_pfe into another unit. The walker, report, queue and issue
flops are cleared at the first reset edge. In the first reset cycle the
outputs can still show the state from before the reset, for example
``pp0_valid`` high for a walk that was running. From the second reset cycle
on all five are low. The consumers ignore them in the first cycle:

========== ================================================================
Consumer   Why the first reset cycle does not matter
========== ================================================================
br_uoc     ``pp0_hit`` and ``pp1_hit`` are low in reset, and a probe hit
           sets RRIP state only through a reset-cleared flop a cycle later,
           so a lookup in that cycle changes nothing.
br_itlb    A prefetch lookup can load the prefetch requester's walk VPN,
           which is read only behind the reset-cleared pending and fault
           bits, and a walk never starts in reset. The ITLB has no
           replacement state that a lookup updates.
br_icache  ``pf_req_ready`` is low in reset, so no prefetch is taken.
br_ftq     The probe write keeps the reset, and the probe pointer step
           loses to it. A result for the tail entry goes into data that the
           next enqueue there writes again.
br_sel     The probe result writes the plan copy of an entry that is
           written again when a block is enqueued there after the reset.
           The view flags it feeds are loaded in every cycle and are read
           only behind ``view_valid_reg``, which the reset clears.
========== ================================================================

Two tag lookups chained in one cycle, with a VB add between them, missed
the clock by 100 to 270 ps when br_pfe and br_uoc were synthesized
together, so the second lookup runs on the guessed VB instead. The guess
costs a line of walk in a cycle where a line is shorter or longer than the
one before. Against the chained version, the share of blocks reported within
one cycle of their enqueue stayed within 2 points on footprint, branchy and
late_miss and fell from 100% to 89% on loop128_a0 (``make prog-NAME
SEED=1``), where the probe only leads the micro-op cache path. A copy of
the cursor's set bits drives ``pp0_pc`` alone, so the set decode in br_uoc
does not share the cursor's other loads. A squash that cuts the probe
pointer loads the cursor registers with its target through a last 2:1 mux,
and a pending flag only holds the report back in the next cycle, so the
walker's lookups and adds start from plain registers. With the flag
selecting the target at the walker's inputs, that path missed the clock by
up to 194 ps (``make synth``, both draws).

``pp1_valid`` used to be raised only when ``pp0`` had hit with VB equal to
G. That made the second lookup's request depend on the first lookup's
answer in the same cycle, a chain through br_uoc twice, and br_pfe alone
missed its port budgets by 1,426 ps on it. The stream-end lookup launched
``pp1_pc`` from the FTQ's probe word (422 ps over), and the late-miss rewind
passed ``lm_ptr`` straight through to br_ftq (535 ps over). All three now
start from br_pfe flops. The returned VBs go into the low five bits of each
sum, and the bits above pick a ready increment by the carry, so that no
adder ripples from a lookup port into the cursor's wide selects. The carry
itself is a compare of the VB with the complement of the other five bits,
and the choice of the second line is the last select of the cursor and
distance registers.

============================================ ========= ======= ============ =======
Synthesis alone at 400 MHz, slow corner      Cells     Flops   Area (um2)   Worst
                                                                            slack
============================================ ========= ======= ============ =======
br_pfe against its port budgets              8,094     1,250   1,083        -38.8 ps
br_crit (``make synth SYNTH_TOP=br_crit``)   604       123     80           +849 ps
============================================ ========= ======= ============ =======

br_pfe is run with ``make synth SYNTH_TOP=br_pfe
SYNTH_SDC=flow/constraint.sdc``, which gives each port its budget from the
crossing tables. br_crit was run with 500 ps on every port. The two outputs
that missed before, ``probe_adv`` (-511 ps), which equalled the
combinational probe result, and ``prefetch_adv`` (-374 ps), which compared
the FTQ's prefetch and probe pointers, are gone: the FTQ steps on
``pr_valid`` and ``prefetch_ready``, which both leave br_pfe from flops.
Three endpoints still miss in this timing, which repeats the netlist with
long wires and little repair: the FTQ's probe pointer into the walk position
(-38.8 ps), the squash bus through the cut into the cursor (-23.9 ps) and
``pp1_vb`` into the cursor (-4.6 ps). In the synthesis's own layout estimate
these pass by 120 ps and more, and only four paths from a register to an
output port miss, by 5 to 16 ps. In br_ifu the probe pointer and the block
fields come from FTQ flops. A static timing run on the synthesized br_ifu
netlist (``make synth``, then OpenSTA without wire loads) gave these worst
paths into br_pfe and br_crit:

====================================================================== ========
Path                                                                   Slack
====================================================================== ========
Issue register through the ITLB prefetch lookup into the translation   +340 ps
register
Pending squash restart into the cursor                                 +127 ps
Into the prefetch queue                                                +565 ps
Into br_crit                                                           +849 ps
====================================================================== ========

Paths that start in br_pfe and run through ``pr_*`` into br_sel's dispatch
and the decoder's fetch buffer were 728 ps over in an earlier run, when the
probe result was combinational. They now start at br_pfe's report register.
The whole design misses the clock elsewhere, so the synthesis slack of
br_ifu says little about these paths.

With prefetch the cold_stream program (``make prog-cold_stream SEED=1``)
takes 1,004 cycles. Before br_pfe was connected it took 6,303.

br_crit (criticality)
---------------------

br_crit implements the criticality rule of the interface specification
(section Criticality). On a back-end squash at N it opens a record for block
N+1, the first block of the new path, unless the redirect was to a return
target (cause RET or branch type RET). The squash comes a cycle after the
redirect reached the port, so the squash cycle is the first one to count.
The new record starts at 1 when ``iq_empty`` is high and lane 0 of ``m_uop``
is not valid (br_port masks the lanes in that cycle), and at 0 otherwise. It
goes on counting in its 7-bit saturating counter until the first valid lane
or the next back-end squash, whose own cycle it leaves to the new record.

When block N+1 commits, br_crit sees it on the registered commit port, adds
``s_commit_stall`` and compares both figures with the thresholds. A critical
resteer sends br_uoc a prioritization request two cycles later, once
``tr_start`` holds the block's start: the block's window, CRIT_WINDOWS
windows and the saturated sum as the cost.

Records wait in a four-entry queue in age order. A back-end squash drops the
records of blocks younger than its own block. A record whose block leaves
the FTQ without a commit of its own (a commit of a younger block released it)
is dropped when the commit pointer passes it. When all four are taken a new
record replaces the youngest. A request that finds the previous one still
waiting for ``prio_ready`` is dropped.

``prio_valid`` comes straight from its register, with no reset gate after
it, so the reset port has no path to br_uoc. In the first reset cycle it can
still show a request from before the reset, which br_uoc ignores because it
is in reset too. It is low from the second reset cycle on.

========================= ===== ====== ========================================
Signal                    Dir   Width  Meaning
========================= ===== ====== ========================================
sq_valid, sq_ptr,         in           Squash bus, back-end squashes only.
sq_backend
s_redirect_cause,         in    3, 3   To find returns.
s_redirect_type
uop_valid                 in    1      m_uop_valid[0].
iq_empty                  in    1
s_commit_valid,           in           Commit port and its stall figure.
s_commit_ftq,
s_commit_stall
commit_ptr                in    6      Releases records without a commit.
tr_start                  in    48     Start of the block committed in the
                                       previous cycle.
crit_fe_thresh,           in    7, 8,  Registers.
crit_total_thresh,              4
crit_windows
prio_valid                out   1      Request to br_uoc, held until taken.
prio_ready                in    1
prio_win                  out   43     VA[47:5] of the first window.
prio_windows              out   4
prio_cost                 out   7
========================= ===== ====== ========================================

br_uoc (micro-op cache)
-----------------------

The micro-op cache holds 32 sets of 8 lines. A line holds up to 8 micro-ops
of consecutive instructions that start within 32 bytes of its entry PC, and
its set is VA[9:5] of that entry. The cache is virtually indexed and tagged
and is not inclusive of the instruction cache. Tags sit in flops. The
micro-ops sit in two 256x256 macros behind br_ram_1p, both addressed by
``{set, way}``: the first holds micro-ops 0 to 3 of a line and the second
4 to 7, so a line is read in one cycle and always written whole.

=============== ===== ========================================================
Tag field       Bits  Meaning
=============== ===== ========================================================
valid           1     Kept as a 32x8 flop array that reset clears in one
                      cycle.
tag             38    VA[47:10] of the entry.
entry offset    4     VA[4:1] of the entry.
privilege       2     Privilege the line was built at. A hit needs the
                      current privilege.
RRIP            2     0 is most recent, 3 is the first to go.
VB              5     Halfwords from the entry to the end of the last
                      instruction.
cost            7     Priority cost, zero for an ordinary line.
=============== ===== ========================================================

VB and cost are the only tag bits added for this design. Their widths are
``BR_UOC_VB_W`` and ``BR_UOC_COST_W`` in rtl/br_defs.vh, and the storage
report of ``make synth`` sums these two defines (12 bits per line). The
micro-op count of a line is not stored. A line fills its slots from slot 0,
unused slots are written as zero, and a cached micro-op always has
INSN[1:0] = 11 because exception micro-ops are never cached. Bit 0 of the
eight slots is therefore a thermometer code, and U3 takes the count from
the position of its last one, two gate levels behind the macro output. For
example, a line of five micro-ops reads 00011111 and gives a count of 5.

Fetch lookups
~~~~~~~~~~~~~

U1 looks for a line entered at ``ul_pc`` in set ``ul_pc[9:5]`` (valid, tag,
entry offset and privilege) and drives ``ul_hit`` and ``ul_vb`` straight from
the tag flops. Each of the three port lookups (br_uoc_lookup) compares the
PC with the tag and entry offset of all 256 lines at once, and the PC's set
then picks its eight results and their VB. The set decode thus runs beside
the compares instead of in front of them, and the PC's tag bits drive 256
comparators each instead of the set bits driving a 32-way mux of every tag.
Valid and the privilege compare do not depend on the PC, so they are worked
out once for all three ports.

A hit taken in cycle t reads both macros in t+1 (U2) and is offered on
``ud_*`` from t+2 (U3). Three hold slots behind the macro output keep lines
that br_sel has not taken yet. They form a ring with one-hot head and tail
pointers. The line at the macro output is written into the tail slot in
every cycle it is there, whether br_sel takes it or not, and the tail moves
on only when it stays. ``ud_ready`` therefore moves only the pointers and
never reaches the 1,692 hold flops. ``front_reg``, one-hot from flops,
selects the head slot or the macro output for ``ud_count`` and ``ud_uop``.
``ud_pc`` has its own select, ``pc_slot_reg``, in binary, because synthesis
merges an identical copy of ``front_reg`` with the original and its 516
loads would then slow the PC as well. A line at the macro output that br_sel does not take in that
cycle is always held, so it never keeps the macros from a fill. With three
lines held, a line can only be at the macro output if the head leaves in
the same cycle, so the tail slot it is written into is free or being
emptied.

``ul_ready`` comes from registers only. It is high while U2, the macro
output and the hold slots together hold at most two lines, and the fill
buffer does not claim the macros (see the fill buffer below). A taken hit
therefore always finds room by the time it is read, and a lookup never
waits between match and read. With ``ud_ready`` high and no fill waiting,
the pipeline takes one lookup per cycle. ``ud_flush`` drops U2 and U3, while
a lookup taken in the same cycle is kept. br_sel raises it from a register
in the cycle after the squash that removes those lines, so a lookup that
br_sel makes in that cycle for the new path is not lost. The old lines still
count against ``ul_ready`` in that cycle.

The probe ports ``pp0`` and ``pp1`` make the same compare without a data
read. A probe hit and a taken fetch hit set the line's RRIP to 0 one cycle
later, to keep the tag compares off the RRIP flops.

A set that is flushed in the current cycle, by a probe or by ``flush_all``,
already misses on all three lookups. A hit taken one cycle before the flush
reads its data in the flush cycle, so it is ordered before the probe. No
lookup is ever left matched but unread in a flushed set, and the probe
acknowledgement does not depend on U3, the micro-op queue or rename.

Fill builder
~~~~~~~~~~~~

The builder takes br_dec's D4 output (``fbo_*``). Each beat is registered
together with the lane facts that need no builder state (instruction starts,
continuity between neighbours, offsets and fusion checks). In the next cycle
the walk cuts the beat into lines, and in the cycle after that the micro-ops
of the finished lines are gathered into the fill buffer. A line starts at an instruction marked ``fbo_entry`` (a stream
start) or at the instruction right after the previous line of the same
stream. It ends at a predicted-taken instruction (``fbo_taken``), at 8
micro-ops, or in front of an instruction that starts 32 bytes or more after
the entry. An instruction whose micro-ops do not fit starts the next line.
The builder writes LOFF of every micro-op as its halfword offset from the
entry.

Offsets, ends, micro-op counts and size cuts are worked out at the beat
register (br_uoc_fill_lanes) for every source a line can have: the line held
from earlier beats, or a line opened at one of the six lanes. The size cuts
of a line opened in the beat are registered together with the start bit of
the lane they belong to. The walk
(br_uoc_fill) does no arithmetic and no lane-by-lane search. For each source
it finds the first cut event in parallel, where a cut event sits in front of
or after a lane, and from the cut it knows where the next line opens. A line
opened at a lane depends only on the beat, so the lines a beat holds follow
from the held line's cut, or from the first start when no line is held,
through a table of which starts lead to which, closed by doubling (one,
two, four and eight steps). Every lane then takes the one line that holds
it. The gather stage takes the first two cut events of the beat as its
finished lines.

For example, ten 32-bit instructions from 0x1000 that end with a taken branch
give a line at 0x1000 with 8 micro-ops and VB 16, and a line at 0x1020 with
2 micro-ops and VB 4. Sixteen RVC instructions from 0x2004 give lines at
0x2004 and 0x2014, each of 8 micro-ops and VB 8.

A line never ends by size after a fused pair or after an instruction that
can head a fused pair. It is cut in front of the next instruction instead,
which also shows whether a pair was split. At a taken end a fused pair has
no next instruction, and the line ends at A's PC plus both lengths, taken
from RVC and BRVC. For example, auipc at 0x1008 and c.jr at 0x100C at a
taken end close the line entered at 0x1000 with VB 7.

These lines are dropped and never written:

* a line holding an exception micro-op or a micro-op with ``fbo_cacheable``
  low (bytes read before a probe),
* a line touched by a beat that left D4 between ``inv_valid`` and the cycle
  after the matching ``inv_done``, or in a ``flush_all`` cycle or the cycle
  after it, because br_dec marks the windows it holds only when
  ``nocache_all`` arrives (see below),
* a line in a set that a probe flushes while the line is built, every line
  in the fill buffer or gathered in a probe's cycle, and every line at
  ``flush_all``,
* a line holding an unfused pair that the fusion table fuses (a split pair),
  and the line that starts with the second instruction of such a pair,
* a line whose entry is present when it reaches the head of the fill
  buffer, or whose privilege differs from the current one then,
* a third line finished in one beat, or a line that finds the fill buffer
  full. The buffer only fills up when the builder finishes more than one
  line per cycle for several cycles, or two lines in one beat just as a new
  stream starts reading the micro-op cache.

The fill buffer holds three lines, kept in age order. Lines leave from the
head and the survivors and new lines are packed behind it by one-hot
selects. A line gets its duplicate check and its victim once, either as the
head or, in the cycle the head is written or dropped, as the entry behind
it, and is written in a later cycle in which U2 does not read. Fills can
therefore go back to back. The entry behind the head never takes the head's
way, and a line equal to the head is dropped as a duplicate. A probe clears
the whole buffer and the lines gathered in its cycle, whatever their sets,
and no line is written in that cycle: the probe's set compare then stays off
the buffer's wide selects, and probes are rare.

U2 reads come before fills, except when the buffer is about to overflow.
The gather stage raises ``fill_full`` when the buffer holds three lines and
``fill_near`` when it holds two while a beat is in the walk or the gather
stage, both from registers. br_uoc holds ``ul_ready`` low on ``fill_full``,
and on ``fill_near`` while U2 or U3 hold a line, so U2 is idle in the next
cycle and the head is written. The first lookup after U2 and U3 have
drained, such as the target of a redirect, therefore waits only for a full
buffer, and otherwise a held lookup always has a line ahead of it. A held
lookup is taken one cycle later and reads the set as it is then, so the
order of reads and writes in one set does not change. For example, in the
unit test 24 full lines arrive in 32 beats while br_sel asks for a hit in
each of 44 cycles: all 24 lines are written and U1 takes 21 lookups. U1
can wait for several cycles in a row while the decoder keeps finishing
about a line per cycle.

The gather stage reports its lines to the register block's counters
UOC_FILL_LINES, UOC_FILL_FULL and UOC_FILL_FLUSHED (doc/interface.rst). In
each cycle it counts the lines of the gathered beat (up to 12), those of the
first two that a probe drops, and those that find the buffer full, and it
sends the three counts from registers (``cnt_fill_lines``,
``cnt_fill_full`` and ``cnt_fill_flushed`` on br_uoc). Lines after the second
of a beat are counted as finished and nowhere else. A head dropped as a
duplicate or for its privilege (``fill_drop``) is not counted.

``nocache_all`` comes from a flop, one cycle after ``inv_done`` or
``flush_all``. Windows that br_icache delivers up to the acknowledgement
cycle count as read before the probe, and at the end of that cycle they are
in br_dec's fetch buffer or decode stages. br_dec marks everything it holds
at the end of the next cycle, when ``nocache_all`` is high. Between the two
edges the only way out of br_dec is D4's output, so br_uoc keeps the probe
open for that cycle and the builder drops every line it touches. For
example, a window delivered in the acknowledgement cycle t whose beat leaves
D4 in t+1 is poisoned at the beat register, and one still in D3 at the end
of t+1 is marked by br_dec.

Replacement and priority
~~~~~~~~~~~~~~~~~~~~~~~~

The victim is an invalid way, or else the ordinary line with the highest
RRIP value, the lowest way on a tie. Priority lines (cost above zero) are
never victims. The choice (br_uoc_victim) builds one mask of ways per score
and takes the lowest way of the highest mask. Every set makes its choice in
each cycle, once as it is and once without the head's way, so clearing the
chosen valid bit needs no set mux.

The chosen way loses its valid bit in the cycle of the choice, unless the
line is a duplicate or has the wrong privilege. A U1 lookup from the next
cycle on misses that way and takes the late-miss path, and a U1 hit in the
cycle of the choice reads the old line in the next cycle, when the macro
port is busy and the write must wait. So U2 never reads a way written after
its U1 match, and a victim is never a way that U1 has matched and U2 has not
read yet (DR-6, R3-1).

A new line starts with RRIP 2 and cost 0. When it replaces a valid line, every other ordinary line of the set ages by 3 minus the
victim's RRIP, saturating at 3, which is the usual RRIP search done in one
step. On one line in one cycle a flush wins over a fill, a fill over a hit,
and a hit over aging.

A taken fetch hit on a priority line doubles its cost, saturating at 127.
Every taken fetch lookup counts against its set, and when the set's 16-bit
count reaches ``half_life`` the count restarts and every cost in the set is
halved. A ``half_life`` of 0 or 1 ages at every lookup. The doubling and the
count happen one cycle after U1, and the halving one cycle after the count,
so the count's compare never reaches the cost flops.

A prioritization request is taken when ``prio_ready`` is high and walks the
windows ``prio_win`` to ``prio_win + prio_windows - 1``. Each step takes two
cycles. The first matches the window's tag (VA[47:10], any entry offset and
privilege) against its set and makes every choice from the set's valid bits
and costs in that cycle. The second applies them: every priority line of the
window is raised to ``prio_cost`` if its cost is lower, and the first
ordinary line of the window becomes a priority line with cost
``prio_cost``. That promotion needs a set with fewer than
``prio_cap`` priority lines, or else a priority line outside the window with
a lower cost, and the lowest of those becomes ordinary. After a promotion the
walk stays on the window, and otherwise it moves on. A fill or a victim
choice in the set between the two cycles repeats the match. A ``prio_cost`` of zero changes
nothing. For example, with the cap at 2, a request of cost 9 over a window
that holds three ordinary lines promotes two of them and leaves the third
ordinary.

Flushes, enable and reset
~~~~~~~~~~~~~~~~~~~~~~~~~

============== ===============================================================
Event          Effect
============== ===============================================================
inv_valid      With L = ``inv_line`` (PA[9:6] of the probed line), sets
               ``{L, 0}``, ``{L, 1}`` and ``{L-1, 1}`` (windows W, W+1 and
               W-1) lose every line at the end of the cycle and miss in it.
               Builder lines of those sets and every fill-buffer line are
               dropped.
inv_done       ``nocache_all`` to br_dec in the next cycle, which ends the
               probe's window for beats.
flush_all      Every valid bit, the builder and the fill buffer are cleared,
               and ``nocache_all`` is raised in the next cycle.
enable low     Lookups go on, so lines planned before the bit was cleared are
               still read. The builder and fill buffer are cleared at once
               and nothing is written.
rst            Valid bits, U2 and U3, builder, fill buffer, walk and aging
               counts are cleared. ``ul_ready`` stays low. ``ud_valid`` is
               low and ``prio_ready`` high from the second reset cycle on
               (see below), and ``nocache_all`` is low from the second cycle
               of reset to the first cycle after it.
============== ===============================================================

Ports
~~~~~

============================ ====== ====== =====================================
Signal                       Dir    Width  Meaning
============================ ====== ====== =====================================
priv, enable                 in     2, 1   Current privilege, CTRL bit 0.
ul_valid, ul_pc              in     1, 48  U1 fetch lookup.
ul_ready                     out    1      From registers only.
ul_hit, ul_vb                out    1, 5   Combinational from the tag flops.
ud_valid, ud_pc              out    1, 48  U3 line, held until taken.
                                           ``ud_valid`` has no reset gate.
ud_count, ud_uop             out    4, 512 Micro-op count and micro-ops,
                                           from the macro or a hold slot.
ud_ready, ud_flush           in     1, 1
pp0_*, pp1_*                 in/out        Probe lookups, as U1.
fbo_*                        in            br_dec's D4 output.
nocache_all                  out    1      From a flop.
inv_valid, inv_line          in     1, 4   Probe and PA[9:6] of its line.
inv_done, flush_all          in     1, 1
prio_valid, prio_win         in     1, 43  Prioritization request.
prio_windows, prio_cost      in     4, 7
prio_cap, half_life          in     3, 16  UOC_PRIO_CAP and UOC_HALF_LIFE.
prio_ready                   out    1      Not busy (register, no reset
                                           gate).
cnt_lookups, cnt_hits        out    1, 1   Taken fetch lookups and taken
                                           hits, a cycle late.
cnt_fill_lines               out    4      Lines finished by the builder.
cnt_fill_full                out    2      Lines dropped with the fill
                                           buffer full.
cnt_fill_flushed             out    2      Lines dropped by a probe.
============================ ====== ====== =====================================

``ud_valid`` and ``prio_ready`` have no reset gate after their flops, so
the reset port has no path through them into another unit. The reset clears
U3, the hold slots and the prioritization busy flag at its first edge. In
the first reset cycle the two outputs can still show the state from before
the reset. From the second cycle on ``ud_valid`` is low and ``prio_ready``
is high. The take of a prioritization request inside br_uoc keeps the
reset, so no walk starts in reset. The consumers ignore both outputs while
the reset is high:

========== ================================================================
Consumer   Why the reset does not matter
========== ================================================================
br_sel     It gates ``ud_valid`` with the reset itself (``head_here``), so
           ``ud_ready`` is low and no line is taken in reset.
br_crit    Its request flag ``prio_valid_reg`` is cleared by the reset
           whatever ``prio_ready`` shows, and the request fields it loads
           are read only behind that flag.
========== ================================================================

``ul_ready`` keeps its reset gate. Without it, it would be high from the
second reset cycle on, not only in the first, and a U1 lookup that br_sel
offers in reset would be taken as a miss (``ul_hit`` is low in reset). That
loads U1's PC and late-miss registers, which the reset does not clear.
Whether U1 always reloads them before use depends on br_sel's restart
rules, so the gate stays until br_sel is changed with it.

Verification and synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make unit-uoc`` runs dv/unit/uoc, whose testbench keeps its own model of
the tags, the data, replacement, prioritization, the fill builder and the
fill buffer. Every cycle it checks the lookups, the U3 lines, the timing,
entry, data, VB and victim of each fill, and the valid bits, costs and RRIP
of every line. Directed cases cover the line ends, the lines that are never
written, probes of W-1, W and W+1, a probe in the cycle of a lookup,
``flush_all`` during a fill, ``enable`` low for one cycle while a line
waits in the fill buffer, prioritization with doubling and aging, a U1
lookup of a victim chosen one cycle earlier, which must miss (R3-1), and a U1
hit on a victim in the cycle of its choice, whose U3 line must be the old
one, and full lines arriving while br_sel asks for a hit in every cycle,
none of which may be dropped for want of room. Random traffic with
``ud_ready`` backpressure, ``ud_flush``, probes, full flushes,
prioritization, privilege changes and ``enable`` low follows, then reset in
mid-traffic and a lookup and a fill in the first cycles after reset.
dv/sva/br_uoc_checker.sv holds the U3 handshake, the bound of three lines
in U2 and U3, room in the hold slots for the line at the macro output, the
hold ring and the source of the U3 line, the packed slots behind the count,
the macro port rule, the reset rules, ``nocache_all`` one cycle after
``inv_done`` or ``flush_all``, and the victim rules: U2 never reads a way
written after its U1 match, a written way was invalid since its choice, and
the entry behind the head never takes the head's way.

========================================== =================================
Run                                        Result
========================================== =================================
``make unit-uoc SEED=1``                   144,667 checks passed, 0 failed
                                           (11,251 lookups, 4,235 hits,
                                           1,951 fills of which 414 right
                                           after another, 12 lookups of a
                                           victim chosen one cycle earlier)
``make unit-uoc`` seeds 2, 3, 5, 7 and 9   0 failed
========================================== =================================

``make synth SYNTH_TOP=br_uoc SYNTH_SDC=flow/constraint.sdc`` synthesizes
the unit alone at the slow corner, with every port timed against its share
from the unit-boundary tables.

=============================== ==============================================
Figure                          Value
=============================== ==============================================
Worst setup slack at 400 MHz    +18.6 ps (``ul_vb``), and -12.7 ps with
                                ``SYNTH_SEED=1`` (``ul_vb`` and
                                ``cnt_hits``, two endpoints)
Cells                           160,223
Area                            27,070 um2
Flip-flops                      22,344
Data macros                     2 fakeram7_256x256 (131,072 bits)
Storage                         153,416 bits
Added tag bits per line         12 of 12
=============================== ==============================================

The three port lookups take 950 to 1,013 ps of their 1,000 ps share,
depending on the draw, and about 400 ps of that is the buffer tree that
spreads each PC bit to 256 comparators. The VB of each way of the set is
selected beside the compares, so only an eight-way select follows the match.
``cnt_hits`` can miss because synthesis merges its flop with
``u2_valid_reg`` and ``hq_valid_reg``, which hold the same value, and the
merged flop also drives the fill write enable. The U3 launch takes about 420
ps of its 500 and the capture of ``ud_ready`` about 330 ps of its 450.
Comparing every line at once costs about 2,600 um2 over the set mux it
replaced.

The fill builder's walk from the beat register to the open line's state
(``open_end_reg``, ``open_low_reg`` and ``open_priv_reg``) meets the clock
in both draws. Its slack used to move by more than 100 ps with the draw,
mostly in the fan-out of the lane start flops, and the size cuts are now
registered with their lane's start so that the cut terms start from one flop
each.

The unit has not been through the router.

Unit notes
----------

br_npc
~~~~~~

The micro-BTB holds 64 entries with 16-bit partial tags (VA[16:1] ^
VA[32:17] ^ VA[47:33]). Training looks the committed block up by its tag
and allocates a round-robin victim only when no entry holds that tag, so at
most one entry matches a lookup and the read is a plain AND-OR mux. br_npc
registers each training record for the micro-BTB with its tag, end and
allocation checks worked out, and the micro-BTB applies it in the next cycle
from the tag match one-hot to the counter write. The main BTB is 16 macros of 256 x 64 bits: 4 ways by 4 banks,
1,024 sets, one entry per row, so a training write never needs a
read-modify-write. The set is VA[14:5] ^ VA[24:15] ^ VA[4:1] (bank set[1:0],
row set[9:2]) and the tag {VA[4:1], VA[34:15] ^ VA[47:35]}. An entry holds
valid, type, RVC, the branch start rel, target VA[30:1] and the tag; the
target's upper bits come from the block start, and a branch whose target
lies outside that 2 GiB region is not allocated. enq_meta carries the BTB
hit, way and branch rel, so commit trains the BTB without a lookup, and
the micro-BTB hit. A micro-BTB counter keeps its history only when its
entry predicted the block. Training waits in a four-entry queue and writes
when P0 reads another bank or does not read. A write that must go takes the
whole port in the next cycle (``trq_steal_reg``), which keeps P0 off then:
any write while the queue will be full, so that no training is dropped, and
one whose head has waited 7 cycles, unless a squash comes in the same
cycle.

The P0 read enable ``p0_valid`` comes from ``p0_valid_reg``, so br_tage,
br_ind and br_sel see it from a flop. We decide it a cycle ahead: P0
reads in the next cycle unless the BTB sweep still runs then, br_port raises
``fetch_hold``, br_tage raises ``tage_steal`` (a squash in the same cycle
cancels it), the training queue takes the port, or P1 will still hold a
block that the FTQ cannot take. For the last check P1 counts as busy
whenever P0 reads now, even if the re-steer then kills the block, and the
FTQ's answer is ``enq_room``, which is conservative by one entry. For
example, while 23 blocks are queued and P1 is busy, P0 does not read in the
next cycle, although the FTQ could still take one more block. A squash never
waits for room, because it empties P1. The flush hold and the steal act on
the enqueue in the same cycle as on P0, because ``p1_offer_reg`` is loaded
with them a cycle ahead, so a block in P1 is never overwritten (the
checker's a_p1_free).

br_tage and br_ind never see the re-steer or the squash through br_npc.
Each forms the P0 to P1 step and the enqueue from registers and the squash
bus:

================ ======================================================
Step             Formed in br_tage and br_ind as
================ ======================================================
P0 to P1         ``p0_valid`` and no ``sq_valid`` in the P0 cycle, and
                 no ``p0_dropped`` in the cycle after
Enqueue          ``p1_offer`` and ``enq_ready`` and no ``sq_valid``
================ ======================================================

``p0_dropped_reg`` is set when P0 reads and the re-steer kills the block. For
example, when the block at 0x80001000 in P1 re-steers to 0x80002000 in cycle
t, the block read at 0x80001040 in cycle t is dropped. br_ind has already
registered its path symbol then and cancels the push in t+1, before the new
block at 0x80002000 looks up ITTAGE with that history. A squash kills the P0
block of its own cycle, which still holds the old path, and the new path's
first P0 follows in the next cycle, so work begun in the squash cycle is
never dropped.

br_ftq
~~~~~~

A redirect into an empty queue still raises the squash and restarts
prediction. enq_ready is simply not full, and nothing is taken in a squash cycle. A block enqueued in cycle
t reaches P3 in cycle t+2 and is older than final_ptr from cycle t+3. A
predecode correction, override or probe result that names a block no longer
in the queue is ignored.

An override at block N becomes a squash with ``sq_src`` OVERRIDE and keep
set at N's last halfword (``sq_rel`` is N's end minus one), whether it makes
the end taken or not taken. N keeps its end, branch type and RVC bit, and
takes ``ov_taken``, the new target and the break bit. Nothing of N is cut,
because the predicted branch may be stale. Its first halfword can lie inside
an instruction of this code, and an instruction can start on its second
halfword. Every unit ends a squashed block just past its kept halfword, so
the merge's block copy, U3's copy and the decoder's fetch buffer all end N
where the FTQ holds its end, and the squash bus needs no field for it. The
decoder and U3 check that end.
An instruction that runs past it is corrected, and one that ends on a taken
end is corrected unless it is a jump or branch. For example, take a block
from 0x1162 whose stale 32-bit bne at 0x1166 is overridden taken (end
0x116A, ``sq_rel`` 4), with a c.addiw at 0x1162, an addi at 0x1164 and an
add at 0x1168 in this code. The addi and the add belong to N, and the
correction after the add ends N at 0x116C.

A predecode correction is held in a register for one cycle and then
squashes at N with keep set, rewrites N to end at ``pd_end_rel`` with no
branch and no break, and sets N's not-a-branch bit. An override of a block
whose not-a-branch bit is set, or whose correction waits in the register, is
dropped, so P3 never makes a non-branch end taken again. The bit is cleared
when the entry is enqueued or rewritten by the back end.

When several squashes meet in one cycle, the oldest wins and the others are
dropped:

* A back-end redirect always takes the bus. It is older than any override,
  because it names a block that has passed P3, and it is never younger than
  the registered correction, because the decoder and U3 hold back all work
  younger than an instruction they correct. A redirect at the corrected
  instruction or before it drops the correction. Taking the bus without a
  compare keeps the redirect port off a deeper select.
* Between an override and the registered correction the older block wins.
  In one block the correction wins.

Should a redirect ever arrive younger than the registered correction (a
back-end fault, which the FTQ checker flags), the correction is kept and
squashes in the next cycle, so the older squash still stands.

A correction arriving on the port is dropped when the squash of that cycle
removes its instruction (an older block, or the same block at a lower or
equal rel). The squash of its own registered copy counts, so a correction
that br_sel holds on the port until it is answered is taken once. An override
of the same block does not drop it, and the correction then undoes the
override one cycle later.

A correction that names an instruction in the extra window (rel 32 or more)
is registered as one at rel 31 with end rel 32 and the extra window's first
PC as target. The block then ends with its second window, the squash
removes that instruction from the decoder, and it starts the next block.
The decoder names rel 32 or more only for an instruction that starts there,
since an instruction that covers the extra window's entry from rel 31 has
been checked against the taken end already.

br_icache
~~~~~~~~~

A hit answers one cycle after the request, a way replay one cycle later, a
miss two cycles after its line is filled. dm_kill drops the responses of
requests accepted before it; a request accepted in the kill cycle is kept.
fence.i comes with dm_kill, and no demand request is issued in its cycle. A
completed fill waits for at most two demand reads. Windows delivered up to
the cycle of a probe acknowledgement count as read before the probe.

The two acknowledgement stages and the probed line beside them hold while
``rst`` is high, so an acknowledgement owed when reset rises is given after
it. br_uoc then sees an ``inv_done`` with no probe counted, which only raises
``nocache_all`` for a cycle. br_regs holds ``rvalid_reg`` in the same way.
Both units keep the last 8 values of ``rst`` in a shift register and clear
what they hold in the ninth cycle of a longer reset, which is also how these
flops leave their unknown power-up state.

The ITLB is looked up in F1 from a page register of the cache, not from the
request, so the request's path runs through two units only (br_sel into the
tag compare and the F2 registers), and the lookup is a crossing of its own
that starts at a flop. The register guesses the page of the next request
and is loaded at the end of every cycle with, in this order:

* the page of a parked request, so that its retry always finds it;
* the page of the squash target while ``sq_valid`` is high, because P0 reads
  that address in the next cycle (br_icache takes ``sq_valid`` and
  ``sq_target`` from the squash bus for this alone);
* the page of the request in F1, or the next page once the kept translation
  (below) holds the request's page and the low six VPN bits do not wrap;
* with no request in F1, the page of the next read that the dispatch will
  issue, unless the register or the kept translation holds it already. This
  is the page of br_pfe's newest report (``pr_vpn``, the first uncovered PC)
  while ``pr_valid`` is high, and otherwise that of the first uncovered PC
  in the FTQ's fetch word (``fetch_vpn``). The probe reports blocks in order
  at or past the fetch pointer, so its newest report usually names the page
  a cycle before the FTQ's word does. No pointer is compared, which keeps
  the fetch and probe pointers, where D1's worst paths start, free of
  another load. br_icache takes these ports for this alone.

Beside the register we keep the translation that the last request took
from the ITLB without a fault (``kept_vpn_reg``, ``kept_ppn_reg``). The
tags are compared with both PPNs, and the request's page compare only picks
one of the two hit vectors. Any squash ends the kept translation, because
every change of privilege, satp or page tables reaches fetch with one, and
so does ``pmp_update``, because a PMP write empties the ITLB without one.
The end wins over a load in the same cycle, so a request that takes the
ITLB's answer in the cycle of a PMP write keeps nothing.

A request in neither page parks for one cycle. The register takes its page,
the port is not ready in that cycle, and the request looks up again in the
next, so it answers one cycle later than a hit. For example, a read in page
0x95 that takes the ITLB's answer keeps 0x95 and loads 0x96, so a read of
either page in the next cycle answers at once, whether the stream runs on
past the page end or jumps to the next page. A decoder stream that reaches
any other page through a taken branch pays the cycle, and after a redirect
the bypass read finds the target's page ready. When the micro-op cache
streams into a new page while the decoder is idle, the read that wakes the
decoder there finds its page ready as well, because the fetch pointer reaches
its block, or a covered block before it, at least a cycle earlier. For
example, after a resteer to 0x1052 the decoder reads page 0x1, the cache
serves a call to 0x4800, and the read of the call's uncovered tail at 0x48a0
answers at once, because the fetch pointer has named page 0x4 while it
skipped the covered blocks from 0x4800. Only the retry of a parked request
and the squash target's lookup drive ``dl_valid``, so a guessed page
never starts a walk or takes a held fault. A request that misses the ITLB on
a guessed page therefore parks and starts its walk on the retry, two cycles
later than the lookup.

The response leaves from registers. F1 works out whether F2 will answer,
with the fault tags of both windows, and the replay does the same for F3,
so ``dm_resp_valid`` and ``dm_resp_fault`` are flops (``dm_resp_valid`` is
held low in reset). The data macros' output select is kept one-hot per
window with the keep bit folded in, so a faulting or unread window is zero
and ``dm_resp_data`` is one AND-OR behind the macro outputs.

The read address channel is driven from a register. In the cycle an MSHR is
allocated, the register takes its read when no older read is waiting and
the register is free or its read is taken; otherwise the register takes the
lowest entry still to send as soon as it can. A read therefore leaves one
cycle after its allocation at the earliest. The line's second beat moves it
into the fill register, and its MSHR and AXI ID free in that cycle. The fill
register writes the line in the next cycle unless a demand read holds the
macros. At a 20-cycle L2 an MSHR is thus held for the register cycle, the
latency and the two beats, 23.5 cycles on average in the unit testbench's
cold stream (``make unit-icache PLUSARGS=+perf``, seeds 1 to 3), the same
as when reads left in the allocation cycle and the MSHR waited for the fill
write. When the fill register is still busy, a
completed line waits in its MSHR and enters the register when it empties,
the lowest-numbered waiting MSHR first. The victim way is chosen in the cycle after the
line's first beat, from registers, and it leaves out the ways that other
lines in flight to the same set have taken, the fill register's included.
A miss found in the cycle of ``dm_kill`` still allocates its MSHR and fills
its line, as a prefetch would, so the kill does not reach the read address
channel.

Until its write, a line in the fill register counts as in flight exactly
like one in an MSHR. The demand-miss filter and both prefetch stages match
it, so a lookup that finds neither a valid way nor an MSHR for the line
waits for the fill write instead of taking a second MSHR. A probe of its
line or a fence.i poisons it, also in the cycle it is loaded, and a
poisoned line is still written, with its valid bit left clear, so a miss
waiting on it wakes as usual. It counts against its set's limit of eight
lines and keeps its way. A prefetch that waits in the allocation stage
leaves it as soon as the fill register holds its line. For example, a probe of line X that
arrives one cycle after X's second beat finds no valid way and no MSHR, but
poisons the fill register, and the later fill write leaves X invalid.

At most eight lines, one per way, are in flight to one set, so a way is
always left for the victim and no two fills of a set share one. The MSHR
file judges the sets one cycle ahead. For the set of each entry it counts
the entries that stay, the fill register and every miss that may allocate
in the cycle, and flags the entry when its set reaches 8 (full) or 7
(nearly full). Only a drop counts as leaving, because the cycle of a fill
write depends on the demand port, which arrives late. The count is
therefore never below the lines in flight to that set in the next cycle.
The misses in F2 compare their sets with the entries flagged full, whose
lines cannot change in between, and the prefetch allocation stage reads a
flag picked for its next line. A full set always has an entry of its own,
because at most three of its count are misses of the cycle and one the fill
register.

A demand miss to a full set parks as if every MSHR were busy, so it looks
up again after the next retirement and keeps prefetches off the MSHRs until
then. A prefetch to a full set stays in the allocation stage. For example,
with eight prefetches to set 33 in flight, a demand miss to a ninth line of
set 33 takes the first entry of that set to retire, and a ninth prefetch to
the set allocates only after it. A set that only looks full (a miss counted
that did not allocate, or a line filled in the cycle) costs a lookup, not a
deadlock, because a count of 8 leaves at least four lines of the set in
MSHRs, and the parked miss looks up again when one of them retires.

A prefetch passes two registers. In the first it is checked against the
tags, the MSHRs and the fill register, and a line that any of them holds is
dropped (a line being filled in that cycle is still in the fill register).
In the second it is offered to the MSHR file, after the demand misses of the
cycle, and it may take the last free MSHR. The file drops it if an entry or
the fill register took the line in the meantime or a demand miss took the
last free entry. It waits in the second register while all MSHRs are busy,
while its set has no way left, and while a demand miss that found no MSHR
waits for one, so that miss gets the first MSHR to free. ``pf_req_ready``
comes from these registers and from guesses made a cycle ahead: that the
line in the second register may find its set full (allowing for one more
demand miss to the set), that no MSHR may be left (counting every miss of
the cycle as allocating and only a drop as freeing), and that a demand miss
may be owed the next MSHR. The guesses leave the F2 line compares out and
only ever drop the ready early.

Timing. A free MSHR keeps its flags clear, so the F2 line compare reaches
only the valid, sent and line registers of the entries. The entries and the
fill register hold the two beats in arrival order, and the line is put in
address order behind the fill register, so the beat's ID selects a single
256-bit half. An empty fill register loads every cycle and only its valid
bit waits for the beat checks. The arrays take the filled line from a
register copy that loads with a line alone (so synthesis cannot merge it
with the compare copy), which keeps the 512-flop tag write off the miss
compares. The F2 and request registers load whenever the port is ready,
and the data macros' read address does not wait for the read's valid bit,
so ``dm_req_valid`` reaches few flops.

The unit synthesis against the layout constraints (``make synth
SYNTH_TOP=br_icache SYNTH_SDC=flow/constraint.sdc
SYNTH_DIR=build/synth_icache``) meets the budgets of ``dm_resp_*``,
``dl_*``, ``sq_*`` and ``pmp_update``. It misses the 1,000 ps consumer share
of ``dm_req_*`` by 343 ps, on 19 endpoints from ``dm_req_win`` through the
set select and the tag compare to ``resp_valid_reg``, the F2 way and hit
registers, the page register and the data macros' enables. The buffering
that synthesis picks for the set select moves that figure by about 250 ps
between runs of equivalent logic, and the runs made for this change missed
by 104 to 371 ps. We
measured the cache's own shares with scratch constraints that shrink the
rows of its outputs (``dm_resp_*`` to 100 ps, the ``dl_*`` launch to 100 ps
and capture to 300 ps): 353 to 370 ps from the clock to ``dm_resp_data``
(the macros' clock-to-output and one AND-OR), 121 to 133 ps to ``dl_vpn``
and 486 to 535 ps from ``dl_ppn`` to ``resp_valid_reg``. The rows give 400,
200 and 600 ps, and the ITLB's share of the lookup grows to 1,250 ps with
the time the launch and capture leave. br_itlb alone (``make synth
SYNTH_TOP=br_itlb SYNTH_SDC=flow/constraint.sdc
SYNTH_DIR=build/synth_itlb``) misses by 3 ps on ``dl_fault`` and 5 ps on
``pl_fault``.

br_dec
~~~~~~

The fetch buffer holds 8 descriptors with their windows; response data is
written at the read pointer plus the data count and descriptors go into the
free tail slot every cycle, so neither write waits on the push. D1 sees three
entries, so a group runs through a short block that ends taken and on into the
target stream. Every field of those three entries, the window data included,
is read through one-hot copies of the three read positions, kept in flops
beside the read pointer, so no D1 path waits for a decoded pointer. Which of
the first three entries are stored and which hold their data is also kept in
flops beside the two counts, and the options for every pop count are formed
before D1's pops, which arrive one-hot (``pop_sel``), pick one. Each entry's
end and start slot, in halfwords from its first window, are worked out when
the entry is written or its verdict lands and are stored with it. From these the fetch buffer works out,
for every entry as a possible head, the decode index from D1's position and
stream state, the ends of the two entries behind it and the halfwords from
the index to each end. It then compares those three counts with the 18 view
slots, so the one-hot select hands D1 masks of the slots below and at each
end (``h0_q_below*``, ``h0_q_at*``) instead of sums, and only the index waits
for the stage state.

D1 is three modules. br_dec_view lays the halfwords of those entries out
along the instruction chain from the decode position and gives the first six
instructions on it. br_dec_group puts a held instruction in front of them,
finds the group and the entries it finishes, and br_dec_align keeps the
decode position and the stage state, applies the late fields of a bypass
entry and loads the D2 register. We work out as much as possible before the
chain is known, and let the chain and the group only steer one-hot selects:

* Each entry's halfwords are rotated by the index bits, so view slot j holds
  the halfword at the index plus j and no slot waits for an adder.
* The lane starts are one-hot slot vectors. Each lane's start is its
  predecessor's shifted by one slot, or by two for a 32-bit instruction, so a
  lane costs one AND-OR level.
* Every view slot gets the checks of an instruction starting there (ready,
  predecode mismatch at a taken end, taken branch, fault, fused-pair head,
  window end and bits), and a lane takes its slot's results. The
  flags are picked by the one-hot start and the wide fields (bits, PC, FTQ
  index and offset) by a binary copy of it, so their load stays off the
  chain.
* The group stops at the first lane that cannot leave. For every possible
  stop lane we work out the group size, the chain lanes used, the pop count,
  the entries finished and the next position, and the stop lane picks among
  them last.
* The next position is the start PC of the first unused lane, so the window
  address needs no decode after the group size is known.

These steps change where the logic sits, not what it computes: every
register of the decoder loads the same value as before.

The last instruction of a group and an instruction that stops the stream
are recorded as a one-hot lane (``last_lane_reg``, ``halt_lane_reg``). Their
FTQ index and offset are read from the D2 register in the next cycle, while
those lanes still hold the group, and written into ``last_*_reg`` and
``halt_*_reg`` only then, so the group's end select stays off those
registers.

The decoder's worst paths in ``make synth`` run from the head entry's stored
fields (``own_end_mem``, ``net_mem``) through the index
arithmetic, the chain and the stop lane into the fetch buffer's pop
(``head_sel_reg``, ``stored_reg``, ``count_reg``) and D1's ``fresh_reg`` and
``pos_reg``. They miss the clock by 349.5 ps in the default draw and by
235.0 ps with ``SYNTH_SEED=1``, a spread that synthesis shows for equivalent
logic as the rest of the design changes. The correction's fields and the
last and stopping instruction are formed from the D2 register in the cycle
after the group, so they lie on none of these paths. From the demand
response ports (the ``dm_resp_*`` row) D1 needs about 2,110 ps to its flops,
so it misses its 1,800 ps share by 309.1 ps. That figure comes from
``make synth SYNTH_TOP=br_dec`` with every other input and every register
start cut by false paths, because the bypass push (``fb_*``) fails first at
the same endpoints and hides it. On the producer side,
``make synth SYNTH_TOP=br_icache SYNTH_SDC=flow/constraint.sdc`` put
``dm_resp_data`` on the port after 518 ps before the cache registered its
response tags, and after 353 to 370 ps since, against its 400 ps share.

A bypass entry (pushed in the cycle its response arrives) is decoded in that
cycle only when it starts a stream, from its start and windows alone. One that
continues a stream waits a cycle in the buffer like any other entry, and so
does a bypass entry behind a stored head, so the pushed fields only reach D1's
position arithmetic through the head's start. The pushed stream bit only gates
the head. The decode position is chosen by the stored head's stream bit,
because a pushed head is only taken when it starts a stream. A response or a
bypass push that carries a fault tag is not decoded in the cycle it arrives.
It waits a cycle in the buffer, so the tags reach D1's lanes from flops only,
and only a faulting read loses that cycle. D1 takes a bypass entry to hold two
windows and to have no end. Its size is registered from the push, and its end
and break come one cycle later with the verdict (below), as the BTB found them
in P1. Both are applied one stage later, when lanes past the end, lanes that
reach into a window the read did not fetch (a one-window read at a page end)
or lanes of a dead read leave D2 and D1 rewinds to the first removed lane. For
example, a 4-byte instruction at halfword 15 of a one-window read is removed
in D2 and decoded again from the stored entry, where it waits for the next
read. D1 cuts a group in front of a possible fused-pair head whose successor
it cannot see yet. A bypass entry is decoded before its end is known, so D2
also removes a possible head that reaches the verdict's end, and D1 then holds
it on the stored entry. For example, take N = [0x2404, 0x240C) ending right
after a lui at 0x2408 and an addi at 0x240C. The lui waits until the entry of
the next block is in the buffer and then leaves with the addi, fused and with
N's index. D2 also removes a possible head whose successor it removes. With
a taken end inside the addi of an auipc at 0x2404 and an addi at 0x2408, the
stored entry then raises the correction at the addi, and both leave in one
group and fuse.

At a predecode correction D1 holds back the instruction at the false end (A)
when it may head a fused pair or when its upper half was never fetched. When A
is a lane of the group, D1 only decides on the correction in its cycle and
records A's lane (``carry_at_reg``). In the next cycle D1 waits and the D2
register still holds A's lane, so A is copied from it, and the correction's
fields (block, rel, end rel, target and how A is held) are formed from the
lane there, with the bits after the end and the head's start halfword that D1
registered beside the lanes (``next_bits*_reg``, ``start_hw_reg``). The
correction is on the port in the cycle after that, so the group's stop select
reaches neither the correction nor the holding registers. The group that
raises the correction is the same in every case. A correction at the head
entry's start, which the chain has already passed, needs no lane and is loaded
in the cycle D1 decides on it. A is held in one of these ways:

* A may head a pair, and the instruction after it (B) lies wholly in A's
  window and is not a possible pair head itself. D1 takes B's bits from the
  head entry's own data past the end (``next_bits*`` of br_dec_view, read at
  the stored end) and holds them with A. The correction names B and ends
  after it, as U3 does. Fusion needs A and B in one window, so D1 has B's
  bytes whenever they can fuse. B that does not fuse with A costs nothing,
  because the correction continues on the sequential path anyway.
* A is whole but cannot pair (it ends on its window's last halfword, or B is
  a possible pair head or crosses the window end). The correction ends after
  A, and B starts the next block.
* A's upper half was never fetched and A does not start its block. The
  correction ends in front of A, with the halfword before A as rel and A's
  PC as target, so nothing is held and A starts the next block.
* A's upper half was never fetched and A starts its block. The correction
  ends after A, and A waits for the first read of the block after it, which
  holds the upper half on the halfword in front of its start. br_pfe reports
  that block uncovered from its start, so the read always comes.

For example, with a stale taken end after a lui at 0x2008 and an addi at
0x200C, the correction goes to 0x2010 and the pair leaves fused with the
lui's index, even when the micro-op cache holds a line entered at 0x200C.

A whole held instruction (the first two cases) leaves with B, if any, in a
D4 group of its own in the first cycle after the squash in which the D2
register is free (``carry_out``). D1 keeps waiting until then
(``carry_go_reg``), so it needs no read. An instruction without its upper
half joins the group of the next read only when that read is the first of
the block after it and starts at that block's start (its FTQ index and PC
bits 6:1 match values registered with the held instruction). If no such read
comes, it leaves only with a squash that removes it, such as a back-end
redirect. br_dec_checker asserts both rules (``a_carry_whole_first``,
``a_carry_upper`` and ``a_carry_join``, the last with a full PC compare). A
squash that removes B but not A sends A alone. A squash that names the
first instruction of a fused pair with keep set would drop the second one
inside the decoder, so a front-end squash on a fused pair names the second
instruction.

An instruction that starts in the block's extra window never ends the block
taken and never raises a fetch fault in it. Only the upper half of a 32-bit
branch on the second window's last halfword belongs to the block there. A
taken end such an instruction reaches is therefore corrected at that
instruction, and the FTQ moves the correction to the second window's end. A
halfword there that faults is corrected the same way, and the next block,
which starts at the extra window, raises the fault with its own index. The
extra window starts at rel 32 in the decoder's count, or at rel 16 for a
block that the decoder reads from its second window. Each fetch-buffer entry
keeps ``fb_shift`` for this. The fetch buffer flags an entry that is its
block's last read and ends on the extra window's second halfword (rel 33, or
rel 17 when shifted), from stored fields only. An owned slot can lie in the
extra window only one halfword in front of such an end, so br_dec_view finds
it from the flag and the stored end masks, without the slot's rel or owner.
A pushed head never has the flag. The mark only gates the slot's branch and
fault flags, and nothing from the position or the push reaches it.
For example, take a block from 0x1000 whose first window the micro-op cache
holds, with a c.add at 0x103E and a c.j at 0x1040 that ends on a stale taken
end at 0x1042. The decoder is woken at 0x1020 and the c.j lies at rel 16. D1
raises the correction at the c.j, and the c.j starts the next block.

An override keeps its block's end and reaches the decoder only as a squash
(``dsq_brk``). The fetch buffer then sets the break of the block's last read
and takes its taken bit from ``dsq_taken``, so D1 checks that end like any
other. Only a taken break is a predicted-taken end: an instruction that ends
there gets the taken mark when it is a jump or branch, and is corrected when
it is not. An instruction that runs past a break is corrected whether the end
is taken or not. For example, take a not-taken override on a block that a
stale 32-bit branch at 0x1306 ends at 0x130A. A lui at 0x1304 leaves as
usual, an add at 0x1308 runs past the end and is corrected to 0x130C, and a
beq at 0x1306 leaves without a taken mark and without a correction. When the
lui and the add pair, the correction comes after the add and the two leave
fused. A possible pair head that ends exactly on a not-taken break does not
wait for the next block's entry, which starts a new stream and may be served
by the micro-op cache. D1 reads the successor from the head's own data past
the end. When it may pair, the head is corrected as at a stale taken end and
the correction comes after the successor, otherwise the head leaves alone.
The same holds for a 32-bit head whose upper half is the whole of the next
block when that block ends at a not-taken break (a lui at 0x130A with the
block [0x130C, 0x130E) made not taken). Its successor then starts one
halfword past the head's own block end. The verdict on a bypass read can
land in the cycle of the override, and then the override's break and taken
bit win.

The rule also applies to a head whose block ends at no break when its
successor lies on a later entry's break end (it ends there and is no jump or
branch, or it runs past the end). Such a successor leaves only once its
entry is the head, and that cannot happen before the head itself leaves. D1 checks the next block and, when that block
is a single halfword with no break, the one after it, and also the block
after a tail-only block that a 32-bit head covers. The check uses the stored
ends and the head entry's data at its end, so it needs neither the decode
position nor the push. For example, take N = [0x1560, 0x156C) ending after a
lui at 0x1568 and N+1 = [0x156C, 0x1570) with a stale taken end at 0x156E.
With a second lui at 0x156C the first lui leaves alone, and N+1's false end
is corrected once N+1 is the head. With an addi of the same register at
0x156C the head is corrected after the addi, so N ends at 0x1570, N+1 goes
with the squash and the pair leaves fused with N's index.

A taken override can also reach the decoder after D1 has passed the
instruction that holds its kept halfword, N's last (I). A bypass block is
decoded in P1 and its override is on the bus in P3, so when ``dsq_*``
arrives I is in D2, D3 or D4, and the merge takes nothing from D4 in that
cycle. br_dec then finds I among the lanes of D2 to D4 and takes the block's
end from its last read, which stays stored in the fetch buffer after the pop
and is among the three newest entries. When I is not a jump or branch that
ends exactly there (a fused pair in D4 counts as one instruction, with the
jalr of an auipc pair as the jump), D1 keeps the correction that it would
have raised in its late registers and loads it in the next cycle without a
squash. D1 waits from the squash cycle on, as for any correction. The check
reads only the squash, the stage registers and the stored ends, so no D1
position path sees it. When I may head a fused pair, the squash keeps the
instruction right behind it in D2 and D3, the two fuse as usual, and the
correction comes after the second one, as D1 raises it at a stale taken end.
For example, take a stale 32-bit branch at 0x2008 ending at 0x200C. If the
override arrives with c.adds at 0x2008 and 0x200A in D3, both stay, the one
at 0x200A holds the kept halfword, and the correction goes to 0x200C. With a
lui at 0x200A and its addi at 0x200E under a stale branch at 0x200C, the
addi holds the kept halfword, the two stay fused and the correction goes to
0x2012.

D1 may still hold the read that I came from, when the override arrives in
the cycle in which D1 would have finished that read. All of the read behind
I, or behind the instruction kept with I, lies past N's end. D1 therefore
drops it (``drop_head_reg``) along with the late correction, and takes I's
start as the squash point for its last instruction. Otherwise D1 would take
the block's first read as a stream start after the squash and decode the
block again. For example, take the block [0x2004, 0x200C) pushed not taken,
with adds at 0x2004 and 0x2008, and a taken override that arrives with the
add at 0x2008 in D2. The late correction goes to 0x200C, and the next
micro-op comes from there.

D1's own correction can also meet an override of its block at the FTQ. The
FTQ then applies the override first and the correction one cycle later, and
the correction sets the block's end. An override of a block whose correction
the FTQ has already registered is dropped. br_dec therefore keeps a bit
(``pd_out_reg``) from the cycle in which its correction is on the port until
the next squash that is not an override of that block. While it is set, an
override of the correction's block (``ov_superseded``) removes nothing from
D1 to D4. D1 keeps its held instruction, with B, and goes on waiting for the
correction's own squash, and no late correction is raised. For example, take
a lui at 0x2008 on a stale end at 0x200C and an ori at 0x200C, with a
not-taken override of the block in the cycle in which D1 corrects after the
ori. The override alone would cut behind 0x200A and drop the ori, but the
lui and the ori leave as usual, and the next micro-op comes from 0x2010.
Likewise, with a c.li at 0x200A on a stale end at 0x200C, D1 corrects after
the c.li in the cycle in which a taken override of that end arrives. The
c.li stays in D2 to D4, and the late check raises no second correction at
it.

A taken end can also lie in an entry that the last instruction covered
wholly, such as [0x200E, 0x2010) behind an addi at 0x200C. D1 finds it when
the entry becomes the head with the decode position already past it. The
correction then names that entry, with the halfword in front of the decode
position as rel and the decode position as its end, so the squash keeps the
whole entry and the merge still counts it as covered. When the covered entry
is a later block in D1's view behind the head, as the tail-only block
[0x1040, 0x1042) behind an add at rel 31 of [0x1000, 0x1040), the head's
instruction is checked against its end like the end of a later read of its
own block, and the correction names that instruction, ending after it. An
instruction of the second entry that reaches the end of a covered third
entry waits until its entry is the head.

Such an end is often real, though. When the last instruction is a jump or
branch and ends exactly on the entry's end, the entry is finished like any
predicted-taken end and the next entry starts the stream at the predicted
target, with no correction. Take the call ``auipc t1; jalr t1`` at 0x2008,
where the jalr covers [0x200C, 0x200E) and [0x200E, 0x2010), the second
predicted taken to the call's target: the pair leaves fused with the first
block's index, and the next micro-op comes from the target's entry. D1 keeps
two flags for this with its last instruction. ``last_jump_reg`` is set when
the last lane of a group is a jump or branch after RVC expansion (for a
fused pair, the jalr), and it is restored with the other last-instruction
state when D2 removes lanes. The entry end at the decode position comes from
the fetch buffer's slot mask (``h0_q_at0[0]``), so both join the correction
decision with one gate, behind the position arithmetic. A taken end on a
non-branch, or on a jump that ends a halfword past the entry's end, is still
corrected. A held instruction counts as a non-branch here, which at worst
costs a correction.

D2 checks that each pair of neighbours lies in one window, the
second right after the first, and also compares their destination and source
registers, so D3 pairs them from these flags and the decoded kinds without a
register compare. D3 then places each instruction's micro-ops with a one-hot
slot vector, which moves by zero, one or two places per lane and saturates
past the sixth lane, instead of a running sum. An output lane takes the
instruction whose first slot it is, or the second part of a cracked one that
starts one lane lower.

The bypass descriptor is pushed in P1 with the fields known at the end of
P0, every one of them from a flop in br_sel. Its end and break are the
micro-BTB's (the size end on a micro-BTB miss), its drop bit is low, and its
fault tag is final. A bypass read is always its block's first read. The
verdict follows in P2, from flops in br_sel and in br_npc's P2 register:

=========== ===== ====== ==================================================
Signal      Dir   Width  Meaning
=========== ===== ====== ==================================================
fb_bypass   in    1      The push is a bypass read, answered in this cycle.
bv_valid    in    1      Verdict on the bypass read pushed in the cycle
                         before, high exactly one cycle after each one.
bv_drop     in    1      The selector's plan for the read did not hold.
bv_enq      in    1      The block was enqueued in P1, at the pushed index.
bv_end_rel  in    6      The block's end (the BTB's).
bv_brk      in    1      The block ends taken, so a new stream follows.
=========== ===== ====== ==================================================

The read is dead when ``bv_drop`` is high or ``bv_enq`` is low. Otherwise it
takes ``bv_end_rel`` and ``bv_brk``, and it is the block's last read when
``bv_end_rel`` is at most 16 halfwords for a one-window read or 32 for a two-
window read. The verdict is written into the stored entry at the end of its
cycle. When it differs from the pushed fields in any way, D1 stands still for
that cycle, because the stored entry still holds the pushed fields. A block
on which P0 and P1 agree therefore loses no cycle, and one on which they
disagree loses one. The verdict reaches only the D2 fixup, the stage enable
and the entry write, never D1's position arithmetic.

D1 never checks a predicted-taken end on the lanes of a bypass read in its
push cycle, because the end is not known yet, and in the verdict cycle it
either decodes on fields equal to the verdict or stands still. A predecode
correction on a bypass block is thus only ever raised on the BTB's end, and
no correction raised on the micro-BTB's end is left for the verdict to clear
(design review R5-2). Say the micro-BTB ends block k taken after an add at
S+12 and the BTB ends it at a not-taken beq at S+4. The lanes from S+8 on
are removed in D2, D1 restarts at S+8 from the stored entry, which now ends
there with no break, and no correction is raised. If the BTB's end is an add
too, the restarted decode raises the correction at that add. The checker
asserts that a correction on the bus in the cycle after a bypass push never
names the pushed block, and that D1 does not run in a cycle whose verdict
changes the entry, and that only a bypass read is answered in its push
cycle, so every lane that D1 takes from a new entry has a verdict behind it.

The squash bus settles late in the cycle, after the FTQ has chosen among the
redirect, the override and the correction, so br_dec never applies it in its
own cycle. br_sel registers it, or the cut of a late miss, and hands it over
on ``dsq_*`` one cycle later, when every stage applies it: the fetch buffer
marks its entries dead or cut (and drops every stored entry for a back-end
squash), D1 resets its stage state, D2 hides the lanes that the squash
removes, and D3 and D4 drop theirs. Only ``sq_valid`` from the bus and
``dsq_miss`` from br_sel arrive in the squash cycle itself, and both only
stop D1. D2 to D4 run on in that cycle, so D3 may pass lanes behind the
squash point into D4, where they stay until the end of the next cycle. The
merge takes nothing from D4 in that cycle, and what it took in the squash
cycle is removed from the micro-op queue by its own cut (see br_sel). A
descriptor or a response in the cycle after a back-end squash belongs to the
new path and is kept. The new path of a back-end redirect loses no cycle,
because its bypass data reaches D1 two cycles after the redirect.

====== ====================================== ==================================
Cycle  Squash on the bus in cycle c           D1 decides on a lane correction
                                              in cycle c
====== ====================================== ==================================
c      D1 waits. D2 to D4 run on.             D1 starts to wait. Its group
                                              and the lane load D2.
c+1    Every stage applies ``dsq_*``. D1      The correction register is
       waits, and the merge takes nothing     loaded from the D2 lane. D2
       from D4.                               holds its lanes.
c+2    D1 runs.                               The correction is on the port,
                                              and the FTQ registers it. D3
                                              takes the group.
c+3                                           The correction is on the squash
                                              bus.
c+4                                           The decoder applies the squash.
c+5                                           D1 decodes the corrected stream.
====== ====================================== ==================================

A correction at the head entry's start loads the correction register in the
cycle D1 decides on it, so each of its steps comes one cycle sooner.

For example, take an override of block N on the bus in cycle c while D3
holds a group of N+1 and D4 one of N. In c the merge may write N's group and
D3 passes N+1's group into D4. In c+1 D4 still offers N+1's lanes, the merge
leaves them, and D4 drops them at the end of the cycle. A fused pair is one
lane with the rel of its first instruction, so a squash that names its
second instruction with keep set keeps the pair whole on either side of
the gap.

An entry dies when its block is younger than the squash point, and also
when a cut without keep lies at or in front of its first halfword, because
nothing of it is left. This happens when a late miss or a squash in a
block's first window meets a decoder stream woken in its second window.
Kept as a cut, such an entry would hold D1 at an instruction that runs into
the next entry, which the same squash killed, and the fetch buffer would
never drain for the stream that restarts at the squash point. For example,
when the cache serves a block from 0x1a to 0x3e and the decoder is woken at
a 32-bit load at 0x3e, a late miss at 0x1a reaches the read of window 0x20
as a cut at rel 0 without keep, and that read dies.

D1 compares a front-end squash with the last instruction it delivered
(``last_ptr_reg``, ``last_rel_reg``). When the squash removes that
instruction, D1 leaves the stream, and if it is inside an entry it drops the
rest of it (``drop_head_reg``). A pointer compare only holds within a queue
length, and while the micro-op cache serves the stream the last instruction
can lie much further back. D1 therefore skips the compare while it waits at
a stream start it has entered without an instruction leaving
(``entry_wait_reg``). A squash that removes the older instruction also lies
in front of the entered entry, so the fetch buffer kills that entry and D1
skips it. For example, take a resident loop of two blocks whose head block
ends in the lower half of a load, and a decoder woken on the head block
more than a queue length of blocks after it last delivered anything.
Without the rule a cut in a younger block would look older than that
instruction, and D1 would drop the head entry with the load that the merge
waits for. br_dec_checker asserts that a dropped head entry is never older
than the squash point (``a_drop_head_reach``).
The same rule keeps a woken decoder stream that starts on a 32-bit
instruction whose next line faults: an override further down the path must
not drop the entry before the upper-half read arrives, or no exception
micro-op is delivered.

A predecode correction therefore costs one cycle more than a correction taken
straight from D1, which the timing of the squash bus does not allow, and a
correction of a lane costs one more, for forming its fields from the D2
register. D1 decides on a correction only in a cycle in which it runs, so a
squash in that cycle cancels it, and D1 finds the false end again behind a
younger squash. In the cycle the correction is on the bus the FTQ resolves it
against a back-end redirect or an override by age, and the register holds it
for that cycle only, so an older squash always wins over it.

A lane correction that D1 has decided on leaves in the first cycle with no
squash on its way in or being applied (``pd_lane_wait_reg``), and D1 keeps
waiting until then. A squash that holds it back drops it when it is a back-end
redirect, when it removes the lane's instruction, or when it is not an
override and lies in the same block at or in front of the rel that the
correction names, which is the rule of the FTQ's port. A squash that removes
only the second instruction of a pair taken along makes it a correction of A
alone, and a late correction drops it. The lanes of its group stay in D2 until
it leaves, so they reach D4 in the cycle in which its squash is applied, and
the merge never takes one that the squash removes. That matters for an
instruction in the extra window, which leaves with its group and which the
FTQ's move of the correction to rel 31 removes (see br_ftq).

A correction that reaches the FTQ's port in the cycle of an older squash is
dropped there (see br_ftq), and D1 raises it again when it reaches the same
false end on the path behind the squash, often in a block enqueued again at
the same index. In pd_stretch, for example, a back-end redirect at block 34
to 0x1410 meets the correction of block 35 (the add at 0x143C) on the port,
and the block 35 enqueued after it is corrected four cycles later. The
decoder checker therefore counts a correction only when the squash of its
cycle neither removes its instruction nor is a back-end redirect at that
instruction. It forgets the correction when a squash removes the corrected
instruction or a descriptor of an older block is pushed, which happens once
the index has wrapped. A second correction of that index in between is an
error.

br_sel
~~~~~~

The bypass read is offered only while dm_req_ready is high and br_dec has
two free descriptor slots, and reads two windows whenever the page allows. No
request or descriptor is issued in a back-end squash cycle. The merge adds
the length of each source's youngest instruction before it chooses the
source, so the expected-PC register does not wait on the head compare. The
micro-op queue is a circular buffer of 8 banks by 8 rows. A lane whose pointer equals final_ptr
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
p1_offer, enq_ready     in    1, 1   The P1 block is enqueued at p1_ptr
                                     when both are high and sq_valid is low.
p1_ptr                  in    6      The FTQ tail.
p1_start                in    48
enq_br_valid            in    1      Its ending branch, as enqueued.
enq_br_type             in    3
enq_taken               in    1      The fast direction.
enq_target              in    48
p1_ret_pc               in    48     PC after the ending branch.
bim_taken               out   1      Bimodal direction of the P1 block.
steal                   out   1      Keep P0 off and hold the P1 block in
                                     the next cycle (sweep or urgent
                                     training). A squash cancels it.
ov_valid                out   1      Override of block ov_ptr (register).
ov_ptr                  out   6
ov_taken                out   1      Final direction.
ov_target               out   48     enq_target when taken, else p1_ret_pc.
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
  conditional branch, the final direction differs from ``enq_taken``, and it
  is confident: the loop predictor or the corrector decided, the provider's
  counter is not weak, or, with no provider, the bimodal counter is
  saturated. A squash of the block while it is in P2 cancels its override.

Training
~~~~~~~~

Commits of conditional branches go into an 8-entry queue with their rows,
counter positions and tags, computed from the block's checkpoint and
``tr_start`` in the commit cycle. A block is skipped when its outcome
matches what P2 found settled: a saturated provider that agreed with its
alternate and with a saturated bimodal counter, or no provider and a
saturated bimodal counter. In both cases a right outcome would change no
counter and allocate nothing. One queued branch at a time, we read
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
ahead in a cycle in which P1 holds no block and P0 does not read that bank,
which leaves the tagged read of every enqueued block alone. Such cycles
come after every squash and re-steer. When six branches are queued, or an
access has waited 15 cycles, and no such cycle is free, br_tage reserves
the port for the cycle after next and raises ``steal`` for one cycle.
br_npc keeps P0 off and holds the P1 block in the reserved cycle, the
access takes the port, and the block reads its rows again in the next
cycle, so prediction loses one cycle per access. No other grant is taken
while the reservation waits, so the access is still wanted when its cycle
comes. A squash cancels a reservation and makes none in its own cycle,
because the first block of the new path should not wait. The access then
takes a free cycle or reserves again. A commit that finds all eight entries
taken is not trained, which happens only in tight loops that leave no free
cycle.

After reset the macros are swept to zero for 256 cycles. ``steal`` stays
raised until two cycles before the sweep ends, so P0 reads in the first
cycle after it, together with the BTB, whose sweep ends in the same cycle.

Storage
~~~~~~~

br_tage alone (``make synth SYNTH_TOP=br_tage``) counts 190,471 bits, 23.3
KiB: 180,224 in macros (16,384 bimodal and 163,840 tagged) and 10,247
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
P0 reads nor the tagged read of a block leaving P1. The other keeps a shadow
of the direction and path bits, rolled back on every squash, and checks the
history pointer, the buffer, the path and every fold against it in every
cycle. The program ``pred_loop_sc``
exercises the loop predictor and the tagged tables.

br_ind (indirect targets and return stack)
------------------------------------------

br_ind predicts the targets of indirect jumps with an ITTAGE and the targets
of returns with a 32-entry return stack. Both follow the blocks as they leave
P0 and P1, keep a small checkpoint per FTQ entry and are repaired from it on
every squash. br_ftq takes the ITTAGE override on ports of its own
(``ind_ov_*``) beside the TAGE override. Like br_crit's request,
``ov_valid`` comes straight from its register, so it may show an override
from before a reset in the first reset cycle. br_ftq ignores it while it is
in reset.

======================= ===== ====== ==========================================
Signal                  Dir   Width  Meaning
======================= ===== ====== ==========================================
sq_*                    in           Squash bus.
sq_brtype               in    3      Branch type at the squash point when keep
                                     is set, else BR_BRT_NONE.
sq_ret_pc               in    48     PC after that instruction, in the
                                     cycle after the squash.
p0_valid, p0_pc         in    1, 48  P0 block start; the ITTAGE read starts.
p0_dropped              in    1      The block read in P0 in the previous
                                     cycle did not move to P1.
p1_offer, enq_ready     in    1, 1   The P1 block is enqueued at p1_ptr
                                     when both are high and sq_valid is low.
p1_ptr                  in    6      Its FTQ pointer (the FTQ tail).
enq_br_valid            in    1      Its ending branch, as enqueued.
enq_br_type             in    3
enq_taken               in    1
p1_ret_pc               in    48     PC after the ending branch.
enq_target              in    48     Target the block was enqueued with.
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

Every enqueued block saves the top pointer, the depth, and the top entry with
its neighbours below and above from before its own push or pop in its FTQ
entry's checkpoint (155 bits). A squash at block N restores N's checkpoint,
writes the three saved entries back into the stack, and then applies N's
call or return again when ``sq_keep`` is set and ``sq_brtype`` names one. A
return applied again takes the saved entry below the top as its new top,
because the written-back copy is not in the stack until the end of that
cycle. We apply the restore in the cycle after the squash, which is safe
because P1 is always empty then.

The two neighbours cover the common wrong paths. On a full stack the entry
above the top is the oldest one. At the bottom of a recursion 32 calls deep,
a mispredicted exit branch sends the wrong path into one more call, whose
push would otherwise replace the return address of the outermost call. A
wrong path that returns twice and then calls once replaces the entry below
the top. Entries further away that a wrong path overwrote stay wrong, as
after three returns and a call.

ITTAGE
~~~~~~

Four tagged tables of 256 entries hash the block start with 2, 4, 8 and 16
symbols of path history. The row index folds the history in 8-bit pieces,
each rotated by one bit more than the one before, so that a symbol that
repeats two places later does not cancel itself. Each table is two macros of 128 x 64 bits split by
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

In the P0 cycle ``p0_pc`` is only registered (PC bits 16:1), together with
``p0_valid`` and no squash. In the next cycle the symbol is hashed from
those flops, shifted into the history that the lookup sees and written into
the buffer, and the write position steps, so every lookup and checkpoint
sees the same history and position as if the push had been applied at once.
br_npc's ``p0_dropped`` arrives in that cycle from a flop and cancels the
push of a block that the P1 re-steer killed. We never wait for the re-steer
itself, because it comes from the BTB compare late in the P0 cycle. A squash
never needs a symbol that is still pending, because a push in the squash
cycle is dropped and the one before it lands ahead of the rebuild.

ITTAGE loads its P1 registers on every P0 read, also for a block that is
killed. P1 is empty after such a read, so nothing uses the values before the
next read replaces them.

The pipeline:

* P0 reads the row of each table with ``p0_pc`` and the history.
* P1 holds the rows, since no other block can leave P0 until this one leaves
  P1.
* P2 matches the tags. The longest hitting table provides, and the first
  longer table whose entry is not useful is marked for an allocation.
* P3 raises ``ov_valid`` when the block was enqueued with a taken JALR or
  ICALL, the provider's confidence is not zero and its target differs from
  ``enq_target``.

A squash at or before the block in P2 cancels its override. P2 also writes
the block's training record (100 bits per FTQ entry: the provider's table,
row, tag, confidence, useful bit and target, whether it matched
``enq_target``, and the allocation candidate), so commit never reads a table.

Training takes commits of JALR and ICALL blocks that have a record, taken or
not. A jump to its own fall-through PC commits as not taken, with that PC as
its target, and it must still train (a switch case placed right after the
jump is an example). The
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
seen, would be wrong for about three quarters of them. Last, after another
reset, it fills every table with useful entries and commits eight mispredicted
jumps that no table provides, and only the fourth and the eighth may write a
table (table 0).

Rules across units
------------------

These rules tie the micro-op cache and the predictors to the contracts above.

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
