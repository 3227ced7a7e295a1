Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was worked through a concrete
case, and the plan was changed before the RTL was written. Later reviews of
the plan are added in the same form. The last column names the test or run
that shows the fix holds; "not written" means the test does not exist yet and
the case is in doc/test_plan.rst.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A taken branch in the middle of a size-limited block is resolved
       late. The squash named only younger blocks, so the block's own
       micro-ops after the branch, still in the decoder or waiting on an
       MSHR, reached the cleared queue ahead of the target.
     - critical
     - The squash carries the FTQ index, the halfword offset and a keep
       flag. Every unit drops the block's work past the offset as well as
       younger blocks.
     - FTQ unit test (unit_ftq_s1: mid-block redirects of every cause);
       programs mid_block and branchy at the top level. Passes.
   * - DR-2
     - A micro-op cache line built from old bytes waits in the fill buffer
       while the cache streams. A probe and then fence.i drop only the
       builder line, and the fill buffer writes the stale line later.
     - critical
     - Every flush clears the fill builder and the fill buffer. A probe
       drops lines in the flushed sets and marks every window already read
       as not cacheable.
     - Programs smc_fence, smc_stream, probe_stream and satp_fills, with the
       micro-op cache on. The micro-op cache unit test (unit_uoc_s1, s3, s5)
       drops builder and fill-buffer lines on every flush kind and checks
       each fill against its own model. Pass.
   * - DR-3
     - Blocks E1 to E4 are present and the decoder is woken for E5. An
       eviction removes E3's line, U1 misses on E3 and sends it to the
       decoder, which holds E5: deadlock.
     - critical
     - A miss at fetch on code found present flushes the decoder path and
       restarts it at that PC, re-runs the wake and rewinds the prefetch
       queue and pointer. Older undelivered decoder work is kept (see R2-1).
     - Programs late_miss, late_miss_wake and uoc_evict (a present line
       evicted or probed between probe and fetch while the decoder holds
       younger work); selector unit test (unit_sel_s1, s2: late misses and
       rewinds against a probe and cache model); micro-op cache path test
       (unit_seluoc_s1 to stress); dispatch proof sel_dispatch_cache (the
       decoder restarts at the missing PC and reads no window twice). Pass.
   * - DR-4
     - A 32-bit instruction crossing a window or a size-limited block end
       was split: the next window or block started at its nominal start
       and decoded the upper half as an instruction.
     - critical
     - Every fetch path follows the instruction chain across sequential
       block boundaries. A crossing instruction belongs to the block where
       it starts.
     - Decoder unit test with generated vectors (dec_vec_s1 to dec_vec_s9:
       window, block and page crossings); programs straight_rvc, page_cross,
       straddle_itlb and straddle_fault; dispatch proof sel_dispatch_cache
       (a block behind a decoder stretch continues it and is not restarted
       at its start). Pass.
   * - DR-5
     - An instruction whose line starts in the window before a probed line
       reached into it; the probe flushed only the line's two sets, so the
       old instruction was served after the acknowledgement.
     - major
     - A probe flushes the sets of the window before the line too.
     - Program smc_fence rewrites the upper half of an instruction that starts
       in the line before, with the stale-byte check on. The micro-op cache
       unit test probes lines and checks that the sets of W-1, W and W+1 are
       flushed. Pass.
   * - DR-6
     - U1 hits a line while a fill picks the same way as its victim, and U2
       reads the new line's micro-ops as the old line's.
     - critical
     - Victim choice never takes a way that U1 has matched and U2 has not
       yet read.
     - Micro-op cache unit test: fills meeting lookups in one set, against
       its own model, and the bound assertion of br_uoc_checker. Pass.
   * - DR-7
     - After a resteer onto one-line blocks, the probe never led the cache
       path, so a missing line was found late and the switch to the
       decoder left 3 to 5 empty cycles.
     - critical
     - The probe starts in P0 and walks two lines per cycle, and the bypass
       read takes a block's windows from the instruction cache in P0, so the
       decoder path is one cycle longer than the cache path.
     - Program footprint_wake measures the share of qualifying resteers with
       at most one empty delivery cycle at the switch (figure in the
       README). The probe runs its second lookup on a guessed VB instead of
       chaining it, because two chained lookups did not fit the clock.
   * - DR-8
     - Lines bounded by the 32-byte window gave 6.4 micro-ops per cycle on a
       128-byte loop whose head is 4 bytes past a window boundary.
     - critical
     - Lines end only at a predicted-taken branch, a full line or 32 bytes
       from their entry.
     - Programs loop128_a0, a4, a8 and a28 check 7.5 and reach 8.00 at
       every alignment; the decoder alone gives 5.99 (loop128_dec). Pass.
   * - DR-9
     - One single-port tag macro gave 5.33 micro-ops per cycle in the
       decoder-only loop, cold streaming needed 1.5 to 2 tag accesses per
       cycle, and an 8-MSHR prefetch cap limited a 20-cycle L2 to 25.6 bytes
       per cycle.
     - major
     - Tags are in 8 per-way flop arrays with separate read ports for
       demand, prefetch and probe. An MSHR sends its read in its allocation
       cycle and frees with the fill write, and prefetches may hold every
       MSHR, with a demand miss allocated first.
     - Program loop128_dec (5.99 against 5.5, passes); instruction cache unit
       test icache_bandwidth: one two-window hit per cycle, and cold
       streaming at 32.00 to 32.08 bytes per cycle against 32 (passes).
   * - DR-10
     - A block covers two windows but the probe had one tag port, so two-window
       blocks were probed at half a block per cycle.
     - major
     - Two chained probe lookups per cycle (with DR-7).
     - Program footprint_wake (with DR-7). The second lookup runs on a
       guessed VB, which loses a line when consecutive lines differ in VB.
   * - DR-11
     - Per-micro-op offset and flags kept beside the 64-bit micro-op needed
       280 bits per 256-bit row, and aging needed a thirteenth tag bit.
     - major
     - The micro-op format carries the offset from the line entry, the RVC
       flag and the last-of-instruction flag. Aging halves every priority
       line of a set at each half-life event.
     - The micro-op format is checked on every delivered micro-op of every
       program. make synth counts the storage and the 12 added tag bits per
       micro-op cache line from the tag layout.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - Stream S1 misses the micro-op cache and waits on the instruction
       cache, while the cache path runs ahead into S2. A line of S2 is
       evicted and U1 misses on it; flushing the decoder path throws away S1,
       which is older and not yet delivered, so the merge waits forever.
     - critical
     - A late miss flushes only decoder work younger than the missing PC.
       Older decoder work finishes, and the restart PC is queued behind it.
     - Programs late_miss_wake and uoc_evict, and the selector unit test,
       where late misses meet older undelivered decoder work. Dispatch
       proof sel_dispatch_cache: older reads are kept and the restart
       comes after them. Pass.
   * - R2-2
     - A store to code line L stalls rename behind it, the micro-op queue
       fills and U3 holds. A probe of L must wait for a matched but unread
       lookup, which waits for U3, rename and the store: the core hangs.
     - critical
     - A probe cancels matched but unread lookups in the flushed sets and
       repeats them from U1. The acknowledgement never depends on U3, the
       micro-op queue or rename.
     - Program probe_rename (rename stalled while a probe hits a streaming
       line) with the port checker bound on the acknowledgement; the micro-op
       cache unit test, where a lookup in the probe cycle misses. Pass.
   * - R2-3
     - Four one-instruction blocks come from one cached line and rename
       takes their micro-ops before TAGE overrides an older block. The
       override squashes micro-ops the back end holds, and one FTQ index then
       names two blocks.
     - critical
     - A micro-op is offered on the output only after its block and every
       older block have passed P3 (the FTQ's final pointer). An override can
       then only remove micro-ops still in the queue.
     - Selector unit test (unit_sel_s1, unit_sel_s2: final-pointer gating)
       and program pred_override (overrides with younger micro-ops queued and
       back-end redirects next to them). Pass.
   * - R2-4
     - A 32-bit branch at 0x103E in a block starting at 0x1000 is trained as
       taken. Its second half lies in the window at 0x1040, which no block
       covers any more, so the decoder waits forever or joins the wrong
       halfwords.
     - major
     - The decoder path fetches every window that holds a byte of a block,
       up to a third window for a crossing branch, before it moves to the
       target.
     - Selector unit test (three-window block) and program branchy, whose
       cross_head branch crosses its block's second window. Pass.
   * - R2-5
     - A stale BTB entry predicts a taken end right after the first
       instruction of a fused pair. The decoder delivers it unfused, the back
       end redirects to the second one, and the committed stream no longer
       equals the expansion.
     - major
     - Predecode correction: D1 ignores a predicted-taken end that is not the
       end of a jump or branch, squashes the younger blocks and continues on
       the sequential path, so the pair stays fused.
     - Decoder cases dec_pd_fused and dec_pd_fused_start, and program
       smc_fence, where a trained jump is rewritten into a fused pair. On the
       micro-op cache side the unit test checks that a split pair is never
       written, and the cache path test covers stale ends inside and after a
       pair. Pass.

Third review
------------

The third review covered the timing changes made after the first synthesis
of the complete design: the registered predecode correction, the register
after U3, the pipelined fill builder, MSHR sharing and the enable bit at any
time. One reviewer had the requirements and the changed plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - A pipelined fill builder picks way w, which holds line C, in cycle t.
       In t+1 U1 matches C in way w while the new line is written, and U2 in
       t+2 reads the new line's micro-ops under C's tag and VB. Likewise a
       probe drops builder and buffer lines but not the builder's input
       register, whose micro-ops from the probed window then start a line
       written after the acknowledgement.
     - critical
     - The victim is invalidated in the cycle it is chosen, so a U1 lookup
       in the next cycle misses and takes the late-miss path. Every register
       of the fill path counts as the builder for probes and flushes, and a
       probe clears the whole fill buffer.
     - Micro-op cache unit test (make unit-uoc, seeds 1, 3 and 5): a U1
       lookup one cycle after the victim choice must miss, a hit in the
       choice cycle returns the old line, and the bound assertion
       a_u2_reads_matched_line checks that U2 never reads a way written
       after its U1 match. Program probe_fill stores into code just run
       while the decoder fills it; it cannot force the exact cycle in which
       the input register holds the probed window.
   * - R3-2
     - Block N has a stale BTB end on an add at 0x2010. D1 finds it, the
       registered correction squashes at 0x2010 with the add kept and
       rewrites N as sequential, and at P3 ITTAGE gives another target,
       overrides, and makes the add's end taken again.
     - critical
     - The entry records that its end is not a branch, and a P3 override of
       such an entry, or of one whose correction is still held, is dropped.
       An older squash clears the held correction in the cycle it loads or
       fires. A back-end redirect is always older than a held correction,
       which the FTQ checker asserts (a_redirect_oldest).
     - FTQ unit test (make unit-ftq: overrides against held corrections,
       directed and random), decoder cases dec_pd_race_load and
       dec_pd_race_fire, and program stale_btb, where a trained branch and a
       trained indirect jump are rewritten into adds.
   * - R3-3
     - Block N from 0x1000 to 0x1040 is served by lines at 0x1000 and
       0x1020. The enable bit is cleared while the first line is written
       into the micro-op queue and the second is in U3. A refetch from N
       repeats 0x1000 to 0x101C, and one from N+1 drops the second line.
     - major
     - The bit applies to blocks that the probe plans after the write.
       Lines already planned are still read, because the lookup no longer
       depends on the bit, and fills stop at once. The selector follows the
       plan recorded for each block.
     - Selector unit test (make unit-sel: an enable-toggle phase with flips
       in squash cycles) and program uoc_toggle, which flips the bit every
       30 to 250 cycles under traffic, 40% of the flips in a redirect cycle.
       Dispatch proof sel_dispatch_cache, where the solver plans every block
       freely: the decoder reads only what the recorded plan leaves it.

Fourth review
-------------

The fourth review took the requirements, the plan and the specification
after four changes: the register stage on the back end's redirect, commit,
privilege and satp ports, the limit of one line in flight per way of an
instruction cache set, the BRVC bit of fused micro-ops, and the fill buffer's
priority over fetch lookups. Rows RV-5 to RV-10 were errors in the documents
only, so they are fixed in the text and have no test of their own.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-1
     - Two redirects in consecutive cycles, the younger one second, such as
       (N, rel 4) and then (N, rel 10). The second names an instruction the
       first removed, and with the port register both reach the FTQ, which
       rewrites N a second time or empties the whole queue.
     - major
     - The interface states that the back end never sends a redirect for an
       instruction that an earlier redirect removed. The port checker flags
       one from the ports alone (a_redirect_not_removed,
       a_redirect_received).
     - Every program runs the port checker, and none has fired it. A
       standalone run of the checker with ten legal and illegal sequences
       was made once and is not kept.
   * - RV-2
     - A satp write from ASID A to B arrives with its redirect. A walk
       raised in that cycle still carries A, the L2 TLB walks B's table, and
       the response lands before the flush is accepted. The ITLB keeps
       {A, X to B's page}, and a later switch back to A fetches B's code.
       sfence.vma has the same gap.
     - critical
     - From the cycle a satp or sfence.vma flush is raised until it is
       accepted, the ITLB starts no walk and drops the response of every
       walk in flight at the raise. The interface states which ASID a
       request carries and which satp the L2 TLB walks with, and the L2 TLB
       model checks it.
     - Program satp_walks (60 satp writes with walks of 20 to 110 cycles in
       flight), which fails on the earlier RTL, and the ITLB unit test's
       raised-flush case with a late acceptance (make unit-itlb).
   * - RV-3
     - A redirect in cycle 100 with the first micro-op offered in cycle 111
       leaves 10 idle cycles, but br_crit opens its record at the
       registered squash in cycle 101 and counts 9, so every threshold is
       one higher than stated.
     - minor
     - A record counts its own squash cycle when the issue queue is empty,
       since nothing can be delivered then.
     - Criticality unit test (make unit-crit) with exactly 9 and 10
       front-end idle cycles and totals of 20 and 21.
   * - RV-4
     - A cold fused call auipc ra at 0x1010 with c.jalr ra at 0x1014
       returns to 0x1016, but the FTQ gives the return stack auipc + 8.
     - minor
     - The fused-call mark carries BRVC, and the return address is
       auipc + 6 or auipc + 8.
     - Program ras_cold_ccall.
   * - RV-5
     - The interface stated six cycles from redirect to the first queue
       write as exact. A wrong-way hit or a fill write holding the data
       macros adds a cycle.
     - minor
     - Six cycles is the earliest, and the bound that verification checks is
       given.
     - Document only.
   * - RV-6
     - m_uop_valid is masked from s_redirect_valid in the same cycle, a path
       from input to output that the interface did not name.
     - minor
     - The m_uop_valid row names the input and the path.
     - Document only.
   * - RV-7
     - The redirect event counters run two cycles behind the port, not one.
     - minor
     - The counter table states it.
     - Document only.
   * - RV-8
     - The README still listed two fills of one set choosing one way.
     - minor
     - The item is gone, and the limit is a feature.
     - Document only.
   * - RV-9
     - The fill priority was said to hold lookups for a cycle, while the
       design holds them until the fill buffer's head is written.
     - minor
     - The interface gives the rule.
     - Document only.
   * - RV-10
     - The testbench description said a fused pair's second length is
       unknown, while BRVC now gives it.
     - minor
     - The back-end model's chain check and its text use RVC and BRVC.
     - Document only.

Fifth review
------------

The fifth review took the requirements and the plan after the unit-boundary
rule was written: every signal that one unit uses in the same cycle as
another comes from a flop unless the crossing table lists it, the fetch side
sees nothing of P1 to P3 in the same cycle, the squash bus comes from one
level of age selection among registered requests, and the AXI read address
is registered. Rows R5-1 to R5-4 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - With AR registered, MSHR m for line X frees when the second beat
       enters a fill register, and the fill write waits behind demand
       reads. In that gap a probe or fence.i of X finds no valid way and no
       MSHR to poison and is acknowledged, and the fill then makes the old
       bytes valid. A demand miss that waited on m finds neither and takes
       a second MSHR, so X fills two ways.
     - critical
     - Only the MSHR slot and its AXI ID free at the second beat. Until its
       write, the fill register is matched by the demand-miss filter and
       both prefetch stages, counts toward its set's limit and keeps its
       way, and probes and fence.i poison it, also in its load cycle. A
       prefetch waiting in the allocation stage is dropped once the fill
       register holds its line.
     - Instruction cache unit test (unit_icache_s1 to s3): a probe, a
       fence.i, a demand miss and a prefetch of the line in each cycle from
       the second beat to the fill write, with demand hits holding the fill
       back. Proofs mshr_unique and set_ways with the fill register, make
       model (its FILL_UNSEEN switch gives the counterexample), and
       icache_bandwidth for 32 bytes per cycle. Passes.
   * - R5-2
     - A stale micro-BTB end says block k ends taken on an add at S+12,
       the BTB says k ends at a not-taken beq at S+4. D1 decodes the bypass
       read in P1 on the micro-BTB end and registers a correction at S+12.
       The registered P1 result restarts D1 at S+8, but the correction
       still fires, so S+8 and S+12 are never delivered.
     - critical
     - D1 never checks a predicted-taken end on the lanes of a bypass read
       in its push cycle, and it stands still in the verdict cycle whenever
       the verdict (the BTB's end and break from br_npc's P2 register, drop,
       enqueue) differs from the pushed micro-BTB fields. A correction on a
       bypass-read block is therefore raised only on the BTB's end.
     - Decoder unit cases dec_pd_verdict_plain (one correction, at S+8) and
       dec_verdict_branch (none), the dec_verdict_* rows, a_pd_not_before_verdict
       and a_d1_verdict_hold in every run, and program ubtb_alias_dec, whose
       partner code makes the two predictors disagree on bypass-read blocks.
       Passes.
   * - R5-3
     - P3 overrides block N in cycle t. The registered override is on the
       squash bus in t+1, the cycle of the new path's first P0. If the
       squash drops what that P0 starts, the probe never walks the new
       stream and the front end hangs, and if that work takes its index
       from the old tail it is labelled N+3 while the block is enqueued at
       N+1.
     - critical
     - A squash removes only work held at the start of its cycle. The FTQ
       drops the squash cycle's P1 block, moves the tail to N+1 and
       enqueues the new path's first block there with its P0 probe result,
       and every unit gives work begun in the squash cycle the index N+1.
     - FTQ unit case "override with the new path's P0 in the squash cycle"
       (make unit-ftq), cover c_override_new_block, programs pred_override
       and pred_corr on seeds 1 to 4, override_dec, override_dec_stall and
       override_uoc, and the bounded-delivery proof. Passes.
   * - R5-4
     - A registered crossing had a 300 ps input delay on the consumer and a
       2,200 ps output delay on the producer. That adds up to the whole
       2,500 ps and leaves nothing for the route between two separately
       laid-out units or their clock skew, so both unit layouts pass and
       the joined path fails.
     - major
     - A port fed from another unit's flop gets a 550 ps input delay and a
       registered output a 2,200 ps output delay. Each listed crossing gets
       its two shares from the crossing table in doc/microarchitecture.rst,
       at most 2,250 ps together. flow/crossings.py copies the table into
       flow/constraint.sdc, make lint checks the copy, and a malformed,
       stale or over-budget row stops synthesis and layout.
     - make pnr of all twelve units with the budgeted constraints: not run
       in full, because make synth still misses the clock. br_regs meets
       and br_crit misses by 271.5 ps (make pnr UNIT=br_regs, UNIT=br_crit).

Faults found by the new programs
--------------------------------

The programs written for this round found the faults below in logic that
the fifth review did not change. Each row names its program.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V5-1
     - A plain instruction with a stale predicted-taken end leaves U3 in
       the squash cycle of a younger block. Its correction request was
       dropped, and the stale target's code followed the instruction.
     - critical
     - U3 always raises the request. br_sel_uoc registers it with that
       cycle's squash point and lets it out a cycle later unless a squash
       at or before its point settled it.
     - Program stale_squash (seeds 1 and 2) and unit_seluoc_stale_squash,
       which requires the correction and fails on the earlier RTL. Passes.
   * - V5-2
     - A lui and addi pair (or c.lui and addi) wholly covers two or three
       short blocks. The merge stepped over one covered block and then
       waited forever for a micro-op of the second.
     - critical
     - The merge steps over up to three covered blocks, the bound for a
       pair, the second and third a cycle later from registers. U3
       corrects a false end inside a covered block.
     - Programs fused_cover_ab, fused_cover_inside and fused_cover_rvc on
       the micro-op cache path, and the proof sel_merge_cover.
   * - V5-3
     - A prefetch walk waits behind a demand walk that is offered and held
       when a satp write is raised. The prefetch request was first offered
       after the raise with the old ASID and walked under the new satp.
     - major
     - A walk that is pending but not yet offered in the raise cycle is
       cancelled, and its lookup walks again after the flush.
     - ITLB unit case with the walk port not ready across the raise,
       a_cancel_at_raise_prefetch, and the L2 TLB model's ASID check in
       satp_walks. Passes.
   * - V5-4
     - A lui, auipc or c.lui ends a block decoded from a bypass read, and
       the next block's descriptor arrives a cycle later, as after a
       back-end redirect. D2 removed only the pair's second instruction
       when the verdict trimmed the read, so the first left alone and the
       pair was split.
     - critical
     - D2 also removes a possible pair head that reaches the verdict's end
       (unless it sits at a window end), and D1 holds it on the stored
       entry until the next block's entry is there.
     - Decoder unit cases dec_fused_cover_split and dec_fused_cover_stored,
       programs fused_cover_ab and fused_cover_rvc (seeds 1 and 2). Passes.
   * - V5-5
     - A decoder correction on an entry that a fused pair covers wholly
       named the halfword after the entry, so the squash kept it and the
       merge stopped counting the block as covered, and waited forever.
     - critical
     - The correction names the halfword before the decode position, with
       the end unchanged. The decrement sits behind the correction register.
     - Decoder unit case dec_pd_fused_cover, a_pd_rel_below_end, program
       fused_cover_inside (seeds 1 and 2). Passes.
   * - V5-6
     - A P3 override makes a non-branch end taken right after a pair's
       first instruction. The decoder saw it only as a cut, held the pair
       head and raised no correction, so delivery stopped.
     - critical
     - The override's taken bit (sq_taken, override squashes only) sets the
       break of the block's last read in the fetch buffer, so D1 checks
       that end like any predicted-taken end and raises the correction.
     - Decoder unit cases dec_pd_override_fused, dec_pd_override_bypass and
       dec_pd_override_cover. Program fused_cover_call reaches the site and,
       since the fix of V6-2, passes its own count of covering pairs.

Faults found by the programs of the second unit-boundary round
--------------------------------------------------------------

The programs written from the specification for the second round at the
unit-boundary rule found the faults below in logic that the round did not
change.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V6-1
     - A fused auipc and jalr wholly covers two short blocks, and the
       predictor ends the second taken on the jalr's last halfword. The
       merge expected the instruction after the pair at its chain PC, but
       the block after the covered ones starts at the predicted target, so
       nothing more was written and the front end hung with the FTQ full.
     - critical
     - When the last covered block ends taken, the merge expects the start
       of the block after it, read by a registered pointer like the other
       covered-block counts, if a jump or branch ends exactly there (see
       R6-1 for why only then).
     - Programs fused_cover_seq and fused_cover_seq_dec (seeds 1 and 2),
       which hung on the earlier RTL and now run to their end, program
       fused_cover_call (seeds 1 and 2), and the proof sel_merge_cover,
       which now lets a covered block end taken and fails on the earlier
       RTL. Passes, except the pair count of fused_cover_seq (V6-2).
   * - V6-2
     - The same pair with the jalr going to the call's target. The decoder
       raises a predecode correction on the taken end in the covered block,
       although it is the last halfword of a jump, and goes on at the
       sequential PC until the back end redirects.
     - minor
     - D1 keeps with its last instruction whether it is a jump or branch
       (the jalr of a pair). When the head entry was passed wholly and its
       taken end lies exactly at the decode position behind such an
       instruction, the entry is finished without a correction and the next
       entry starts the stream at the target.
     - Decoder unit cases dec_fused_cover_call and
       dec_fused_cover_call_stored, which fail on the earlier RTL, and
       program fused_cover_call (seeds 1 and 2, 64 covering pairs). Passes.
       Program fused_cover_seq counted its pairs through the old correction
       and now fails that count (dv/known_issues.txt).

Review of the second unit-boundary round
----------------------------------------

Two reviewers who had no part in the round worked cases through the
documented design of its changes (squash timing, P0 read enable, covered
blocks, the instruction cache's page register, the registered probe
result). They read the documents, not the RTL. Rows R6-2 to R6-4 were then
checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - An addi covers block K+1 wholly, and K+1 holds a stale taken end to
       a target whose line waits in U4. The merge, since V6-1, expects the
       target after a covered taken end, so it wrote the target's lanes.
       D1 checks K+1's end only when K+1 becomes its head, which a slow
       read of K+1 delays past the write, and its correction keeps the
       wrong-path micro-ops that rename has taken.
     - critical
     - The merge resumes at the block after a covered taken end only behind
       a jump or branch (or fused call) that ends exactly there, the one
       case in which the decoder and U3 keep the end. Behind anything else
       it waits at the chain PC for the correction.
     - Proof sel_merge_cover, where the pair now ends with a jump or not:
       with a plain pair nothing at the stale target is written, which
       fails on the earlier RTL. No program delays K+1's read on purpose.
   * - R6-2
     - The document said that br_pfe picks the FTQ's second probe word with
       its own report register. A commit that pulls the probe pointer in
       the report cycle would then make it skip the pulled block for good.
     - critical
     - None needed in the RTL, which picks the word with the FTQ's own step
       term (the report's pointer equals the probe pointer). The document
       now says so.
     - No test pulls the probe pointer in a report cycle on purpose.
   * - R6-3
     - The squash target's lookup starts a walk with no request behind it.
       Its page fault would be held and given to a later lookup of the
       page, after a satp write or sfence.vma that maps it.
     - major
     - None needed in the RTL: the ITLB drops a held fault in the flush
       window of every satp write and sfence.vma, and at the next demand
       lookup that drives ``dl_valid``, whatever its page.
     - ITLB unit test and the satp and sfence programs (satp_walks,
       smode_sv39, smode_sv48); the exact case is not forced.
   * - R6-4
     - A PMP write in the cycle a request takes the ITLB's answer. If the
       kept translation loaded then, later requests in that page would
       skip the PMP check until the next squash.
     - major
     - None needed in the RTL, where the end wins over the load. The
       document now says so.
     - Instruction cache unit test with PMP writes among the requests; the
       same-cycle case is not forced.
   * - R6-5
     - A request killed by a front-end squash can park and start a walk
       for its squashed page, and an override ends the kept translation,
       so the next read of the decoder's own page parks a cycle.
     - minor
     - None yet. Ending the kept translation and loading the squash
       target only on a back-end squash would avoid both.
     - Counted by the cache's checker (parks per program).
   * - R6-6
     - After sfence.vma or a satp write the squash target's lookup falls
       inside the flush window, so the target's walk starts a cycle later
       than a request's would.
     - minor
     - None yet.
     - Not measured.
   * - R6-7
     - The return stack writes a P1 push a cycle late, and the document
       does not say how the pending entry is forwarded to the next block's
       top and checkpoint or ordered against a restore.
     - minor (document)
     - Not written yet. The unit checker asserts a_late_push_alone and
       a_late_push_top.
     - Return stack unit test (``make unit-ind``) and the ras programs.
