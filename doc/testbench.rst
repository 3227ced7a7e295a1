Top-level testbench
===================

The top-level testbench runs one RV64GC program through br_ifu and checks
every micro-op that the front end delivers on the committed path against the
reference model's expansion of the program's commit log. The front end sees
models of everything around it: a back end that resolves branches against the
commit log, an L2 that serves the AXI reads and sends probes, an L2 TLB that
walks the program's own page tables, and an agent on the register port. A
bound checker watches every port of br_ifu. The testbench is written for both
the event simulator and Verilator, so it keeps to classes, queues,
associative arrays and concurrent assertions built from ``|->`` and ``|=>``.

Structure
---------

======================== =====================================================
File                     Contents
======================== =====================================================
dv/tb/tb_top.sv          Clock, reset, br_ifu and the models, watchdogs, the
                         end of the test and the summary.
dv/tb/tb_pkg.sv          Program files, knobs, the L2 memory, the page walk,
                         and a small random generator per model.
dv/tb/tb_scoreboard.sv   Comparison with exp.txt, stale-byte checks, verdict.
dv/tb/tb_backend.sv      Back-end model: micro-op sink, redirects, flushes,
                         commits, priv and satp.
dv/tb/tb_l2_axi.sv       L2 model: AXI4 read slave, committed stores, probes.
dv/tb/tb_l2_tlb.sv       L2 TLB model: Sv39 and Sv48 walks.
dv/tb/tb_regs.sv         Register port agent.
dv/tb/tb_delivery.sv     Queue-write sources after each resteer and reset:
                         early-wake share, criticality and reset checks.
dv/sva/br_ifu_checker.sv Port checker, bound to br_ifu by port names.
dv/sva/br_sva_pkg.sv     Failure count shared by every bound checker.
dv/tb/tb.f               File list of the above.
======================== =====================================================

The design's own file lists come first on the command line, then
``dv/tb/tb.f``. The top is ``tb_top``.

Program files
~~~~~~~~~~~~~

A program is a folder holding ``mem.hex``, ``trace.txt``, ``exp.txt`` and
``cfg.txt``, as the program build writes them. Every file must exist, so a
program without knobs still has an empty ``cfg.txt``. At time zero the
testbench joins the trace with exp.txt: every ``I`` or ``X`` line takes the
exp.txt micro-ops up to the next one with LAST set, and a fused micro-op also
takes the next ``I`` line. If the two files disagree the run stops before the
first clock.

Back end
~~~~~~~~

The back end takes every beat and checks the instruction chain of everything
it takes, on any path, from one redirect to the next. Two instructions in a
row with the same FTQ index must be consecutive (the second starts where the
first ends), and an instruction may be followed by one that does not start
at its end only if it is a jump or branch (for a fused pair, AUIPC_JALR or
AUIPC_JR). A fused pair ends after its second instruction, whose length
BRVC gives, and nothing is checked after an exception micro-op. This catches a block start delivered twice and
a line dropped between two blocks, which the back end would otherwise take
for a mispredict and repair.

The back end then walks the committed path. A micro-op that
starts an instruction is on the committed path if its PC is the previous
instruction's next PC. Otherwise the previous instruction was mispredicted,
and from there on everything is discarded until the back end redirects. Every
committed-path micro-op must equal its exp.txt entry on bits 59:0 and on the
PC. Micro-ops of one instruction must share an FTQ index, and the index of the
next instruction must be the same or the next one (modulo 24). Every halfword
of an instruction past its first may hold a whole block that then carries no
micro-op, so after a 32-bit instruction the index may also move by two, and
after a fused pair by up to one plus its halfwords past the first. The
testbench prints how often the index moved past such blocks.

The redirect names the resolving instruction's FTQ index and offset
(``pc[5:1]``), has ``keep`` set and the trace's next PC as target. Its cause
follows the instruction:

=========================================== ========== ======
Instruction                                 Cause      Delay
=========================================== ========== ======
not a branch, jal, call through jal         MISFETCH   8
conditional branch, direction wrong         DIR        15
conditional branch, taken to a wrong target MISFETCH   8
jalr, indirect call                         TARGET     15
return                                      RET        15
trap (``X`` line)                           EXC        15
mret, sret                                  XRET       15
fence.i, sfence.vma, satp write             REPLAY     15
=========================================== ========== ======

The delay counts from the cycle in which the instruction's last micro-op
arrived. ``replay_delay`` draws the REPLAY delay of fences and satp writes
from a range instead. If the wrong micro-op arrives later than that, the redirect goes out
in the next cycle. When a taken branch or jump has arrived and nothing follows
it within the delay, the back end redirects anyway, because a front end that
stalls on its own prediction would otherwise wait forever. The correct
micro-op arriving in time cancels that redirect. A fused pair resolves as one
instruction: its redirect carries A's offset and RVC flag and B's branch
type, while its commit describes the branch itself, B.

A trap redirects with ``keep`` 0 and the handler as target, after the
instruction's micro-ops or its exception micro-op, and the priv and satp of
the ``X`` line take effect with it. The trap return and the fences redirect
with ``keep`` 1 to the next instruction, and priv and satp change to those of
the next ``I`` line. A fence raises ``s_flush_valid`` in the same cycle and
holds it until ``s_flush_ready``. An sfence.vma carries the VA and ASID of
its ``V`` line, each with its valid bit, so all four operand forms reach the
port. A satp write sends whatever the trace's next satp is, including one
that changes only the ASID. A fence waits until every older store is visible
(see below). No new redirect is sent while a flush is
pending. A beat offered in the cycle of a redirect is never taken.

Blocks commit in the order in which the back end received them, one per cycle
and two to six cycles after the first committed-path micro-op of a younger
block arrived. The commit carries the block's last branch (offset, type, RVC
flag, direction and target, the latter worked out from the encoding for a
conditional branch that fell through), the mispredicted flag if any redirect
named the block, and a stall figure for the first block after each redirect,
drawn from 0 to 127 unless ``commit_stall`` narrows the range. A block whose
only micro-ops belong to a trapping instruction never commits. Neither does
the block that holds the last instruction of the trace, because the front end
goes on fetching past the end of the program and the rest of that block never
arrives. Once the program has ended ``m_uop_ready`` stays low, so that the
counters read at the end can be compared with the micro-ops taken.

With ``redirect_range`` the back end also counts its redirects by cause when
the resolving instruction's PC lies in the range, from the opening of the
counter window on (from reset when there is no ``count_from``), and
``range_max`` bounds one cause. Unlike the counters, this leaves out
redirects from code outside the range, such as the trap handler that PASS
runs through.

``m_uop_ready`` is high unless the backpressure knob takes it low.
``iq_empty`` follows a small issue-queue count that drains three to eight
micro-ops a cycle.

L2 and stores
~~~~~~~~~~~~~

Reads must be WRAP bursts of two 32-byte beats (``arlen`` 1, ``arsize`` 5), on
an ID from 0 to 11 that is not outstanding, for a line that has no read
outstanding, with at most 12 outstanding. The data is taken from memory when
the address is accepted, and the reply starts 13 to 60 cycles later with the
demanded half. Replies of different IDs come in random order and interleave
beat by beat. ``m_axi_arready`` is random.

A line named by ``rresp_error`` replies with an error on one beat or both.
The beats are picked by half of the line (``low`` is bytes 0 to 31, ``high``
bytes 32 to 63, wherever the burst places them), by place in the burst
(``first`` or ``second``), or ``both``, and the response is ``slverr`` or
``decerr``. The other beat replies OKAY, and every beat carries the memory's
data. Without these arguments both beats reply SLVERR. For example,
``rresp_error 100000000 low decerr`` gives DECERR on the beat that holds
bytes 0x1_0000_0000 to 0x1_0000_001F. When two lines of ``cfg.txt`` name one
line, the first one counts.

The stores of each instruction (``W`` lines) are queued when the instruction
completes on the committed path and reach memory one per cycle. With
``probe_on_store`` the L2 then probes every line the store touched, and the
store is complete at the last ``m_probe_ack``. Without it a store is complete
once it is in memory, and only a fence.i makes it visible to the front end.

L2 TLB
~~~~~~

A walk uses the satp that was on the port when the request was raised, must
carry that satp's ASID and must come from a requester with no walk
outstanding. The model reads the page tables from the L2 memory, follows the
privileged specification's walk for Sv39 or Sv48, and returns the leaf's PPN,
level and ``{D, A, G, U, X, W, R}`` bits. An invalid or reserved PTE, a
missing leaf or a misaligned superpage gives ``pf``, and a PTE or leaf beyond
the 44-bit physical space gives ``af``. Responses come 3 to 40 cycles later
(``walk_delay``), in any order between the two requesters.

Register port
~~~~~~~~~~~~~

After every reset the agent reads CTRL, sets PMP entry 0 to NAPOT over the
whole physical space with R, W and X (``pmpaddr0`` all ones, ``pmpcfg0``
0x1F), clears CTRL bit 0 if ``uoc_enable`` is 0, and reads back PMP, CTRL,
the reset values of CRIT_FE_THRESH, CRIT_TOTAL_THRESH, CRIT_WINDOWS,
UOC_PRIO_CAP and UOC_HALF_LIFE, and an unlisted address. It then makes the
writes that ``reg_write`` asks for, each read back. When ``count_from`` names
a marker, the agent reads all 16 counters as soon as the back end takes the
marker's micro-op for the given time, and at the end it reads and prints the
16 counters again, with the events between the two reads as ``window`` lines.

With ``uoc_toggle MIN MAX SHARE COUNT`` the agent inverts CTRL bit 0 every MIN
to MAX cycles while it has nothing else to send, and reads it back. SHARE
percent of the toggles wait for the next back-end redirect and are driven on
the falling edge of its cycle, so that br_ifu accepts the write at the same
edge as the redirect (a toggle that waits 2,000 cycles goes out alone). At
the end the agent prints how many set and cleared writes were accepted, and
how many of them together with a redirect, and fails unless both directions
reach COUNT in a redirect cycle.
The window starts with the read of each counter, a few cycles after the
marker, so a bound on it never counts an event from before the marker. The
counters SQ_DIR to SQ_REPLAY must equal the redirects the back end sent since
reset, UOPS_UOC plus UOPS_DEC must be at least the number of micro-ops taken,
UOC_HITS must not exceed UOC_LOOKUPS, and CYCLES must be within 4 of the
cycles since reset.

Reset
~~~~~

Reset is held for 10 cycles at the start. A probe and a register read are
held valid through reset and must be accepted in the first cycle after it.
On odd seeds, or as ``reset_redirect`` says, the back end also sends a REPLAY
redirect to 0x8000_0000 with a fence.i flush in that first cycle. With
``reset_at`` the testbench asserts reset again for 1 to 8 cycles, at the
first cycle from the given one on in which an AXI read is outstanding (at most
2,000 cycles later). The memory is restored from mem.hex, queued stores and
probes not yet taken are dropped, the TLB model forgets its walks, and the
comparison starts again at the first micro-op of exp.txt. Probes taken before
the reset stay in the L2 model's list and must still be acknowledged, and the
register agent still expects, and ignores, the data of a read taken before
it. Both forget them after a reset of more than 8 cycles, as the front end
does. With ``probe_at_reset`` the L2 sends a probe of a program line in every
cycle from three cycles before ``reset_at`` until that reset, so the reset
always meets acknowledgements in flight. Reads that were outstanding on AXI
are returned a few cycles after reset ends, the first beat sometimes in the
first cycle after it, and ``m_axi_arready`` stays low until they are all
returned, so that no old reply can meet a new read on the same ID.

With ``reset_on_flush`` the ``reset_at`` reset waits instead for a flush that
is valid and not taken in that cycle. The back end keeps ``s_flush_valid`` and
its payload through the reset, so the front end takes the flush as raised in
the first cycle after it, and it sends no redirect then. The run fails if no
reset met a pending flush.

For a random initial state the simulator is asked to start br_ifu's
variables at random values. We pass it the same number as ``+seed``, so the
seed in a report names both the stimulus and the initial state. The testbench
itself sets every variable it uses in reset.

Checks
------

The scoreboard checks these invariants:

* every committed-path micro-op equals exp.txt, and a fault that exp.txt does
  not have is reported as such;
* FTQ indices follow the rules above;
* every instruction taken, on any path, follows the instruction chain as
  above;
* a discarded 32-bit micro-op from a stream that started after the last
  change to its lines was made visible (probe acknowledged, or fence.i
  redirected) holds the bytes now in memory, which catches stale lines and
  stale fills on any path;
* every probe is acknowledged in order, within 1,000 cycles;
* every flush completes within 2,000 cycles;
* the program reaches the end of exp.txt.

The bound checker asserts, at the ports of br_ifu:

* no valid and no ready output is high while ``rst`` is high, and the outputs
  are never unknown after reset;
* ``m_uop`` lanes fill from lane 0 with no hole and carry an FTQ index below
  24;
* no block delivers two instructions at one offset, so an FTQ index and an
  offset name one instruction;
* while ``m_uop_ready`` is low the valid lanes keep their contents and stay
  valid, except in the cycle after a redirect;
* nothing is offered while a flush raised with its redirect is pending;
* ``s_flush``, ``s_probe``, ``m_walk_req``, ``s_reg`` and the AXI read address
  hold their payload until ready outside reset, and the AXI reads have the
  fixed shape;
* ``m_axi_rready`` is high whenever reset is low;
* ``m_probe_ack`` comes exactly two cycles after each accepted probe, not
  counting cycles in reset, and at no other time;
* at most one walk per requester, and no response without a walk;
* ``s_reg_rvalid`` follows exactly one cycle after an accepted read, not
  counting cycles in reset;
* a commit and a redirect never name one FTQ index in one cycle.

Byte checks cover only 32-bit encodings, because the testbench does not
expand RVC, and under translation only while no store has been made since the
last sfence.vma without operands or satp write, because a changed page table
would make the testbench's own walk disagree with the ITLB. An sfence.vma of
one VA or ASID may leave other translations cached, so it does not reopen the
check.

Knobs
-----

Each line of ``cfg.txt`` is a knob name and its arguments, numbers in decimal
and addresses in hex. An unknown knob stops the run.

=================== ==================== ======= ================================
Knob                Arguments            Default Effect
=================== ==================== ======= ================================
backpressure        percent              0       ``m_uop_ready`` low in that share
                                                 of cycles
arready             percent              75      ``m_axi_arready`` high
walk_ready          percent              75      ``m_walk_req_ready`` high
axi_delay           min max              13 60   cycles from address to first beat
walk_delay          min max              3 40    cycles from walk request to response
rresp_error         line PA [beats       none    that line replies with an error
                    [resp]] (repeatable)         (see L2 and stores)
probe_on_store      0 or 1               0       probe every stored line
probe_rate          per mille            0       probe a random program line
probe_ahead         per mille bytes      none    probe the line that many bytes
                                                 past the last committed-path PC
reset_at            cycle                none    reset in mid-traffic once, near
                                                 that cycle
reset_redirect      0 or 1               seed    redirect and fence.i in the
                                                 first cycle after reset
uoc_enable          0 or 1               1       CTRL bit 0
measure_loop        start end [skip]     none    measure delivery from the loop
                                                 [start, end), skipping ``skip``
                                                 iterations (default 4)
min_rate            micro-ops per cycle  none    fail below this measured rate
max_cycles          cycles               400000  cycle cap for the whole run
watchdog            cycles               20000   cap without committed-path
                                                 progress
commit_stall        min max              0 127   range of the stall figure
reg_write           address value        none    register write after reset,
                    (repeatable)                 read back
count_from          PC [visit]           none    open the counter window at that
                                                 visit of PC (default 1)
count_max           counter limit        none    fail if the counter's window
                    (repeatable)                 events are above the limit
count_min           counter limit        none    fail if they are below it
                    (repeatable)
wake_share          percent minimum      none    fail below the early-wake share
                                                 or with fewer qualifying resteers
first_source        PC uoc|dec skip      none    source of the first write after
                    minimum (repeatable)         each resteer to PC past ``skip``;
                                                 fail with fewer checked
reset_source        uoc or dec           none    source of the first write after
                                                 every reset
wake_redirects      minimum              none    fail with fewer redirects in a
                                                 wake cycle
override_redirects  minimum              none    fail with fewer overrides next
                                                 to a back-end redirect
redirect_range      start end            none    count back-end redirects of
                                                 instructions in [start, end)
range_max           cause limit          none    fail if redirects of that cause
                    (repeatable)                 in the range exceed the limit
uoc_toggle          min max share count  none    toggle CTRL bit 0 under traffic
covered_min         count                none    fail with fewer fused pairs whose
                                                 next instruction lies two or more
                                                 blocks further on
replay_delay        min max              15 15   cycles from a fence or satp write
                                                 to its REPLAY redirect (min >= 1)
reset_on_flush      0 or 1               0       the ``reset_at`` reset waits for a
                                                 pending flush and holds it
probe_at_reset      0 or 1               0       a probe in every cycle up to the
                                                 ``reset_at`` reset
=================== ==================== ======= ================================

``probe_ahead`` takes the PC as the physical address, so it suits
programs that run untranslated. It aims at lines that the probe has
usually just found in the micro-op cache, and the testbench prints how
many such probes it sent.

A line listed by ``rresp_error`` must not be fetched on the committed path
unless exp.txt expects the access fault there, because the commit log knows
nothing of the L2's errors.

The delivery rate is the number of committed-path micro-ops with a PC in the
loop range, divided by the cycles between the first micro-op of the loop
head in iteration ``skip`` and in the last iteration. The testbench prints it
as ``delivery rate R micro-ops per cycle over N iterations``.

Queue-write sources
~~~~~~~~~~~~~~~~~~~

Which path wrote the micro-op queue in a cycle is not visible at the ports,
so tb_delivery reads the per-cycle event inputs of the counters inside the
top, ``u_dut.cnt_add`` (four bits per counter, counter i at bits 4i+3 to 4i,
numbered as in the register map). Lane UOPS_UOC counts the micro-ops written
from the micro-op cache in the cycle and lane UOPS_DEC those from the
decoder. This is the only design signal that the testbench reads inside
br_ifu.

br_sel registers lanes UOPS_UOC, UOPS_DEC and EARLY_WAKES, so each comes a
cycle after the cycle whose writes or wake it counts. tb_delivery delays
everything else that it reads (the other lanes, the redirect and micro-op
ports, the AXI read address, ``priv`` and ``satp``) by one cycle and judges
a cycle once all of its lanes are in. The rules below are therefore stated
in the cycles of the ports, and a cycle number printed by the monitor is
that of the ports.

Each back-end redirect starts an episode that lasts until the next one. We
ignore writes counted in the two cycles after the redirect, because the front
end applies it a cycle after the port and they may still come from the
squashed path, and call the first write after that the episode's first
write. A write with any UOPS_UOC micro-op counts as coming
from the micro-op cache.

An episode qualifies for the early-wake share when:

* its first write comes from the micro-op cache only;
* at least six cycles with micro-op cache writes, the first included, come
  before any decoder write, with no override and no predecode correction
  (lanes SQ_OVERRIDE and SQ_PREDECODE) among them;
* then a write with decoder micro-ops comes (the switch), and the
  instruction that the back end takes at the switch position lies in a line
  that no AXI read fetched between the redirect and the switch, so it hit
  the instruction cache.

The empty cycles at the switch are the cycles with no write between the last
micro-op cache write and the switch, and zero when both sources write in the
switch cycle. The testbench prints the result in this form::

    early wake: N qualifying resteers, M with at most one empty cycle at the switch (S%)

``first_source`` checks the first write of every episode whose redirect
target is the given PC, after the skipped ones, and prints how many it
checked. ``reset_source`` checks the first write after every reset.
``wake_redirects`` counts the redirects that arrive in a cycle in which lane
EARLY_WAKES is set, or in the cycle after it, which is the decoder's wake
cycle because the decoder takes one cycle to wake. ``override_redirects``
counts overrides (lane SQ_OVERRIDE) in the two cycles before or after a
back-end redirect. An override that meets a redirect in the same cycle loses
to it and is not counted, so that exact case is not observable here.

At the end the monitor also prints the predecode corrections (lane
SQ_PREDECODE) by the source of the last queue write before each. This tells
roughly whether a stale end was met on the micro-op cache path or on the
decoder path.

Plusargs
--------

=============== ==============================================================
Plusarg         Meaning
=============== ==============================================================
+testdir=DIR    The program folder, relative to the directory the simulator
                runs in (required).
+seed=N         Seed of the testbench's random generators (default 1).
+prog=NAME      Name used in reports (default the folder's last name).
+verbose        Print every redirect and every micro-op taken or discarded.
+wake_trace     Print one line per resteer for the early-wake share: its
                cycle and target, the cycles served from the micro-op cache,
                the switch cycle and its empty cycles, how the episode ended,
                and a mark for each cycle from the third after the redirect
                (U micro-op cache, D decoder, B both, S squash, . empty).
=============== ==============================================================

Reports
-------

A failed check prints the program, seed, cycle, what failed, and the expected
and seen values, for example::

    FAIL smc_fence seed 3 cycle 4127: committed-path micro-op 912 differs
         expected pc 0000000080000a14 uop 0400000000c50533 ftq 7 (kind 0 last 1 insn 00c50533)
         seen     pc 0000000080000a14 uop 0400000000a50533 ftq 7 (kind 0 last 1 insn 00a50533)

The run ends at the first failed check. It always prints the counters (when
it got that far), the number of micro-ops taken, discarded and compared, the
redirects by cause, the L2 and walk statistics and, last, ``N passed, M
failed``, where N and M count checks. A failed check or a failed assertion
makes the simulator exit with a non-zero status. A run that reaches the end
of exp.txt with no failure passes. A run that has drained and read its
counters after the last micro-op prints ``program NAME seed N: reached the
end of the test`` just before the summary, even when a check made at the end
then fails.

Every assertion in dv/sva, in the unit checkers bound inside br_ifu as well
as in the port checker, reports its failure through ``br_sva_pkg::fail``. It
prints the assertion's full name, for example
``tb_top.u_dut.u_pfe.u_queue.u_br_pfe_queue_checker.a_translation_head
failed``, and counts it. The testbench reads the count every cycle, so the
run ends one cycle after the failure with the summary above and the name of
the first failed assertion. Verilator already stops at the failed assertion
itself, because it ends the run at the first error.

A unit testbench needs nothing of its own for this. ``br_sva_pkg::fail``
ends the run with ``$fatal`` at the failed assertion unless the testbench
clears ``br_sva_pkg::stop_at_failure``, which only tb_top does, at time zero.
A unit run therefore stops at its first failed assertion with the
assertion's name, and a new unit testbench gets the same behaviour.

Known issues
~~~~~~~~~~~~

dv/known_issues.txt lists the runs that may fail, each with the check that
it may fail. Each line holds the run's name from dv/tests.list (``cov_NAME``
for a coverage run), the check's text exactly as its FAIL line prints it, in
double quotes, and the reason, for example::

    prog_footprint_s1 "early-wake share below the target" Missed target. ...

A run may have one line for each check it is allowed to fail. The runner
excuses a failed run on the list only when its log shows all of these:

* every FAIL line names a check listed for the run;
* the summary counts no more failures than those lines, so no assertion
  failed;
* the run reached the end of the test;
* the simulator stopped at the testbench's own verdict (``program NAME seed
  N failed``), not at a crash.

Any other failure of a listed run fails the suite and prints why, and so
does a time-out. A listed run that passes outright is reported, so that its
line can be taken off, and does not fail the suite.

``make coverage`` runs every program once in Verilator (seed 1). A run that
fails is named in the output, its coverage data is left out of the report,
and the target fails after the report. A ``cov_NAME`` run that the list
excuses by the rules above is reported with its reason and keeps its data.
We count it because it ran to the end with every micro-op checked against
the reference and lacks only the one listed figure. Verilator
writes no coverage data when it stops at ``$fatal``, so the coverage build
defines ``BR_COVERAGE`` and the testbench then writes the data itself just
before its failed verdict.
