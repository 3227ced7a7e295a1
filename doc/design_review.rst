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

Faults found before release
---------------------------

Cases run against the release candidate with the bound checkers on, each
with legal input only, found the faults below, and the runs of the new
tests and layouts found the rest. Each test named here fails on the
earlier RTL or checker unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V7-1
     - A trap handler whose first instruction faults (vector with bits
       47:44 set, a locked PMP entry without X, or an SLVERR line) in
       M-mode. Every trap redirects with keep 0 to the handler's first
       instruction, which empties its block, and the new path starts in the
       next block. The emptied blocks were retired only by a later commit,
       so with nothing committed the FTQ filled, P1 stopped and
       a_redirect_progress fired 512 cycles after the last redirect.
     - critical
     - br_ftq marks a block emptied by a back-end redirect without keep
       whose offset is the block's start (``empty_reg``). When such a block
       is the oldest, fetch, probe and prefetch have all passed it and the
       cycle has no squash, late miss, prefetch rewind or commit, the commit
       pointer steps over it without a training record. The new path still
       takes N+1, as the interface now states under Commit. br_ftq_checker,
       the FTQ unit testbench's model and the ftq/br_ftq proof follow the
       same rule.
     - FTQ unit case trap_loop (72 traps in M-mode, the first trap's block
       committed after three of them), which fails on the earlier RTL
       (commit pointer and count disagree with the model) and passes now;
       proof ftq/br_ftq at 4, 5 and 6 entries; cover c_empty_drop. Passes.
   * - V7-2
     - The micro-op cache serves a block up to a 32-bit instruction at the
       last halfword of its second window, and the decoder is woken there
       with a read of that window alone. U1 then misses in front of the
       woken start (the block's first window, or its second). The cut
       reached the read as rel 0, or the missing PC's rel, without keep.
       The fetch buffer kept the read as a wholly cut entry and killed the
       younger reads, so D1 held the straddling instruction waiting for the
       next entry, and the dispatch waited for an empty fetch buffer before
       restarting at the missing PC. Fetch stopped for good.
     - critical
     - A front-end cut without keep at or in front of an entry's first
       halfword marks the entry dead, like an entry of a younger block.
       D1 skips it and the buffer drains. A squash on the bus in front of a
       woken stream takes the same path.
     - Program late_miss_straddle (seeds 1 and 2, M-mode and Sv39), which
       stopped on the earlier RTL at both seeds. Passes.
   * - V7-3
     - The micro-op cache serves a block up to a 32-bit instruction on the
       last halfword of its second window, whose second half lies in a line
       that the L2 answers with SLVERR or DECERR, and the decoder is woken
       there. When the cache had served more than a queue length of blocks
       since D1's last delivered instruction, a front-end cut in a younger
       block (a TAGE override) looked older than that instruction's wrapped
       pointer. D1 raised ``drop_head`` and popped the entered entry before
       the upper-half read arrived, then popped the faulting read with no
       instruction left to fault. No exception micro-op left D4, and the
       merge waited for the instruction for good. The beat that carries the
       error and the response do not matter, because any error beat marks
       the whole line as faulting.
     - critical
     - Same cause as V7-17. D1 skips the last-instruction compare of a
       front-end squash while it waits at an entered stream start
       (``entry_wait``). A squash that really lies in front of the stream
       start kills the entry in the fetch buffer.
     - Program wake_straddle_evict (seeds 1 and 2), M-mode and Sv39 passes,
       each followed by twelve cached one-line blocks in the instruction
       cache set of the block's first line, DECERR on the beat that holds
       the second half only. It stopped in its Sv39 part on the earlier RTL
       at both seeds, with every ``rresp_error`` form. Passes.
       wake_straddle_fault (seeds 1 and 2) stays as it was.
   * - V7-4
     - With the micro-op cache on, D1 holds a lui at a stale taken end for a
       pair, and the cache serves the corrected block after it. The
       decoder's next read starts a later block, D1 joined the lui with it
       into one group, and the merge, which compares only a beat's first
       lane, wrote the whole beat. The cached block was never delivered.
     - critical
     - D1 registers the FTQ index of the block after the held instruction
       and PC bits 6:1 of its end. The held instruction joins the next read
       only when that read is the first of that block and starts there.
       Otherwise it leaves in a group of its own. The merge is unchanged:
       D1 joins fetch-buffer entries only along the predicted path, a
       stream that does not follow the decoder's last block waits for an
       empty fetch buffer, and D3 never joins groups, so the held
       instruction was the only way a D4 group could span cached code.
       br_dec_checker asserts it (a_carry_join).
     - Program pd_held_cached (seeds 1 and 2) and decoder unit test
       dec_pd_fused_gap, which fail on the earlier RTL and pass.
   * - V7-5
     - A 32-bit branch at 0x8000061E, trained taken to 0x8000064E, is
       patched into an add. The block [0x8000060A, 0x80000622) is predicted
       not taken at P1 and overridden taken at P3, and its lines come from
       the micro-op cache. br_sel_uoc cleared its copy of the block's taken
       bit on every squash, so U3's stale-end check never saw the
       override's taken end and the stale target's code followed the add.
     - critical
     - The copy keeps the taken bit of a taken override (``sq_taken`` with
       an override source) while the end moves to just past the kept
       instruction as for every squash. An extra bit records that the
       overridden branch was 32-bit, so the check compares the lane with
       the real taken end. The other consumers of a squash's taken bit
       (the FTQ entry rewrite, br_sel's ``dsq_taken`` into the fetch
       buffer, and TAGE's history and loop repair) already take the
       squash's own bit.
     - Selector cache path unit test unit_seluoc_override_taken
       (``+override_taken_pct=60``, seed 9), which fails on the earlier
       RTL (no correction for the stale end of a block). A program cannot
       make TAGE overrule the fast prediction on a chosen block. Passes.
   * - V7-6
     - A block starts at 0x80001000 and its 32-bit bne at 0x8000103E,
       whose last halfword is at 0x80001040, is trained taken. Its bytes
       become two c.add. The decoder corrected the end at the c.add at
       0x80001040, so that instruction stayed in the block with offset 0,
       the offset of 0x80001000, and a redirect naming it was taken for
       0x80001000. With the micro-op cache on, the probe planned the block
       uncovered from 0x80001040, and the decoder was started there in the
       block's frame (a_first_read_at_start). U3 likewise offered lanes in
       the extra window with the block's index. A c.j or c.beqz at
       0x80001040 that ends on the taken end was even accepted as the
       block's taken end.
     - critical
     - No instruction of a block starts in the extra window. The FTQ
       registers a correction at rel 32 or more as one at rel 31 with end
       rel 32 and the extra window's first PC as target, so the squash
       removes that instruction and it starts the next block. D1 never
       takes a jump or branch that starts at rel 32 or more as a taken end.
       br_sel_uoc keeps such an end as rel 32 with an extra bit, so U1 and
       U3 place lanes against the second window's end and correct at the
       instruction that ends there. br_pfe counts such a block covered once
       its chain reaches the second window's end. The port checker now
       asserts that an FTQ index and an offset name one instruction
       (a_offset_unique), and the cache path checker that every lane lies
       in its block's two windows.
     - Programs stale_extra and stale_extra_dec (three sites: two c.add, a
       c.add and a fence.i whose REPLAY names it, a c.add and a c.j; seeds
       1 and 2), which fail on the earlier RTL (a_offset_unique, and
       a_first_read_at_start with the cache on), and the unit test
       unit_seluoc_extra_stale (seed 10), which fails there with a lane in
       the extra window delivered with the block's index. Passes. The frame
       of a block that the decoder reads from its second window is V7-18.
   * - V7-7
     - An out-of-range redirect target (bits 63:44 not clear in M-mode, or
       not the sign extension of bit 47 under Sv48) whose low 48 bits are in
       the micro-op cache. br_pfe walked and reported the block by its
       48-bit start, so the cached micro-ops were delivered instead of one
       exception micro-op. Only the decoder's descriptor carried the fault.
     - critical
     - br_ftq's probe, probe-ahead and prefetch words carry the block's
       fault tag. br_pfe reports a faulting block not present and uncovered
       from its start, so neither the dispatch nor the cache path plans it
       for the micro-op cache and the decoder tags it, and br_pfe_queue
       never prefetches it. a_fault_not_present (br_ftq_checker),
       a_fault_uncovered and a_fault_skipped (br_pfe checkers) check it.
     - Program range_target (seeds 1 and 2): mret in M-mode to the cached
       routine with bit 48, 63 or 56 set (cause 1), and sret under Sv48
       with bit 48 set or bits 63:48 0x7fff (cause 12). It fails on the
       earlier RTL (committed-path micro-op 100 differs, a cached addi in
       place of the exception micro-op), and the Sv48 part alone fails there
       too (micro-op 698, cause 12 expected). Passes.
   * - V7-8
     - A stale taken end from another address space ends a block inside
       the addi of an auipc and addi pair. The block came as a bypass read,
       whose end D2 applies a cycle later. D2 removed the addi, which
       crosses the end, but kept the auipc, so the auipc was delivered
       alone (KIND 0) and the correction was raised at the addi.
     - critical
     - D2 also removes a possible pair head whose successor it removes, so
       D1 decodes both again from the stored entry, where the pair leaves
       in one group and fuses and the correction goes to the end of the
       addi.
     - Program pd_pair_alias (seeds 1 and 2) and decoder unit test
       dec_pd_pair_inside, which fail on the earlier RTL and pass, and
       dec_pd_pair_stored.
   * - V7-9
     - A probe is accepted in cycle T and ``rst`` rises in T+1 or T+2 for
       one to four cycles, or a register read is accepted in T and ``rst``
       rises in T+1. br_icache cleared its acknowledgement stages on reset
       and br_regs cleared ``rvalid_reg``, so the L2 never got its
       ``m_probe_ack`` and the register master never got its read data,
       and both waited for good.
     - critical
     - The acknowledgement stages, the probed line and ``rvalid_reg`` hold
       while ``rst`` is high and go on once it falls, so a probe is
       acknowledged in the second cycle outside reset after it and read
       data comes in the first, with the value read before the reset. A
       shift register of the last 8 values of ``rst`` clears them in the
       ninth cycle of a longer reset, which is how they leave the
       power-up state, so the power-up reset must last at least 9 cycles.
       The interface states the rule under Reset.
     - Instruction cache unit test (probe, then reset from T+1 or T+2 for
       1 to 4 cycles, and for 9), register unit test (read, then reset
       from T+1 for 1 to 4 cycles, and for 9), program reset_probe (seeds
       1 and 2, two acknowledgements owed over the reset, counted by the
       L2 model). All fail on the earlier RTL. Passes.
   * - V7-10
     - Commits are held back while four back-end redirects open four
       criticality records, then released while the fourth target is still
       idle. The pop shifted the records down and cleared the last slot's
       valid bit but kept its count bit, so two records counted and
       a_one_counting and a_counting_valid fired.
     - major
     - The count bit of the last slot is cleared with its valid bit.
     - Criticality unit test (four resteers, the fourth counting through
       three commits, then its own commit asks for its target), which
       stops at a_one_counting on the earlier RTL. Passes.
   * - V7-11
     - After a one-cycle reset, a_bv_follows_push compared the verdict with
       a push sampled in the reset cycle, which the selector's state from
       before the reset can still drive. The selector's verdict register
       is cleared by the reset, so the assertion fired on a legal run.
     - minor
     - The assertion expects no verdict in the cycle after a reset cycle.
     - Decoder unit test dec_reset_short (a one-cycle reset with a bypass
       push in its cycle), which fails on the earlier checker and passes.
   * - V7-12
     - REPLAY with keep 1 on the first instruction of the block under the
       fetch pointer, whose second line is still being read, and the
       block's commit one cycle later. br_sel steps over the rest of the
       block in the cycle after the squash, which is the commit's own cycle,
       while a_commit_fetched required the step a cycle earlier.
     - minor
     - The step in the commit cycle is guaranteed: a back-end squash at the
       fetch pointer leaves br_sel only the pointer advance, which it makes
       in the next cycle unless another back-end squash comes, and the
       commit reaches br_ftq in that cycle at the earliest. a_commit_fetched
       now allows a commit of the block that fetch leaves in the same cycle,
       the ftq/br_ftq proof assumes the same, and the br_ftq comments and
       the microarchitecture say so. The fetch pointer is still never
       pulled up.
     - FTQ unit case commit_at_fetch, which fails a_commit_fetched with the
       earlier checker and passes now. Passes.
   * - V7-13
     - A back-end redirect without keep on the first instruction of a block
       that starts on a window boundary, while the fetch pointer still
       holds the block, leaves its end at rel 0 there. The design handles
       the emptied block, but br_sel_checker's a_end_in_range required a
       nonzero end and stopped the run.
     - minor
     - a_end_in_range now requires the end to lie between the block's
       start rel and 34 halfwords, which is what the FTQ writes for a
       redirect without keep (the end just before the resolving
       instruction).
     - Selector unit test (unit_sel_s1, unit_sel_s2), whose FTQ model now
       ends such a block at the resolving instruction as the FTQ does, and
       whose "emptied blocks" phase redirects on the first instruction of
       the block at the fetch pointer. Fails on the earlier checker.
   * - V7-14
     - br_sel_checker kept track_valid_reg through rst, so the first read
       after a reset, of a block at the FTQ index of a block it still
       followed, was checked against that old block's windows
       (a_windows_in_order).
     - minor
     - The reset branch clears track_valid_reg and advanced_valid_reg.
     - Selector unit test, which resets while the checker follows block 0
       with a window left to read. Fails on the earlier checker.
   * - V7-15
     - The top's own logic, written in br_ifu itself, was in no layout: the
       register stage on the redirect, commit, privilege, satp and flush
       ports (293 flops), the micro-op valid mask and ready hold, the flush
       decode and handshake, the probe invalidate, the override select and
       the event counter increments. Unit ports behind it were budgeted as
       pins or as registered crossings. ``s_redirect_valid`` reached br_sel's
       ``m_uop_ready`` through two gates with the pin's 500 ps, br_crit's
       ``uop_valid`` and br_regs' ``cnt_add`` had the registered 550 ps
       behind the same gates, and br_npc's ``fetch_hold`` and br_itlb's
       ``sfence_*`` came from flops of the top but kept the pin budget. The
       block row for ``flush_raise`` was spelled ``flush_raised`` and matched
       no port.
     - major
     - The logic moves unchanged into a unit of its own, br_port, which is
       laid out like the others, and br_ifu only instantiates and wires
       units. Its flops feed registered crossings, and every gate of it on a
       pin or on another unit's port is a listed crossing with producer and
       consumer shares (doc/microarchitecture.rst, Unit boundaries).
       ``make lint-crossings`` fails when the top holds logic or
       instantiates a module that is not a layout unit.
     - ``make lint-crossings``, which fails on the earlier RTL ("'reg' in
       the top"); ``make pnr UNIT=br_port`` meets at WC and BC (setup
       29.8 ps and 91.4 ps, hold 44.8 ps and 33.6 ps, no DRC violation, no
       unrouted net) and ``make equiv UNIT=br_port`` passes; straight_rvc,
       branchy, reset_mid, flush_burst and loop128_a0 on seeds 1 and 2 give
       the same report as before, cycle counts included. The other units
       are not laid out against the new rows (br_ftq's override inputs lose
       450 ps).
   * - V7-16
     - br_npc gated two outputs with the reset after their registers:
       ``p0_valid`` (``p0_valid_reg && !rst``) and ``sweep_busy``
       (``btb_sweep || rst``), and ``enq_valid`` the same way beside its
       squash term. The reset port's 500 ps then met the 2,200 ps budget of
       a registered output, so the layout against the port budgets missed
       setup by 362.3 ps at WC and 287.0 ps at BC on ``p0_valid`` and by
       344.9 ps on ``sweep_busy``. Synthesis alone cannot show it, because
       the reset is untimed there.
     - major
     - The three outputs come from their flops alone, as ``prio_valid`` and
       ``ov_valid`` do. The reset loads the flops at its first edge, so
       only the first reset cycle can show an old value, and every
       consumer is in reset then and ignores it (br_tage and br_ind through
       reset-cleared flops and their reset sweeps, br_sel through
       ``dm_req_ready`` and br_ftq through ``enq_ready``, both low in
       reset). br_npc's own enqueue keeps the reset. The checkers take the
       outputs with the reset in the properties of running traffic.
     - unit_npc_s1 to s3, which check at every reset that none of the three
       moves in the cycle in which the reset rises, and fail on the earlier
       RTL ("p0_valid, enq_valid, sweep_busy went from 110 to 001 as reset
       rose"); ``make pnr UNIT=br_npc`` meets at WC and BC (setup 22.1 ps
       and 86.5 ps, hold 54.7 ps and 22.3 ps, no DRC violation, no unrouted
       net) and ``make equiv UNIT=br_npc`` passes; branchy, pred_loop,
       pred_calls, reset_mid, reset_uoc, straight_rvc, flush_reset,
       reset_probe and reset_smc on seeds 1 and 2 and unit_ind give the
       same report as before, cycle counts included.
   * - V7-17
     - D1 keeps the FTQ pointer of the last instruction it delivered while
       the micro-op cache serves the stream, which can be more than a queue
       length of blocks. When the decoder was woken on a stream start whose
       first instruction runs into the next block, D1 waited there
       (``entry_wait_reg``) and compared a front-end cut in a younger block
       with that wrapped pointer. The cut looked older than the delivered
       instruction, so D1 raised ``drop_head`` and dropped the entered head
       entry. The merge then waited for the dropped instruction and fetch
       stopped.
     - critical
     - D1 skips the last-instruction compare of the squash while
       ``entry_wait_reg`` is set. A squash that removes that older
       instruction also lies in front of the entered entry, so the fetch
       buffer kills the entry and D1 skips it. The held pair flag is
       cleared by a squash only while an instruction is held, so its
       compare no longer meets an old pointer either. New assertion
       a_drop_head_reach (a dropped head entry is never older than the
       squash point).
     - Program straddle_resident (seeds 1 and 2, ``probe_ahead 30 0``),
       which stopped on the earlier RTL at both seeds with
       a_drop_head_reach and then the watchdog, and decoder unit tests
       dec_stale_last_s1 and dec_stale_last_s2 (30 cached blocks in front
       of a stream start across a page end, random front-end squashes),
       which failed on the earlier RTL with a_drop_head_reach and a missing
       micro-op. All pass.
   * - V7-18
     - A block from 0x80001000 whose 32-bit bne at 0x8000103E was trained
       taken is rewritten into a c.add at 0x8000103E and a c.j at
       0x80001040, which ends on the stale taken end at 0x80001042. The
       micro-op cache holds the first window, so the decoder is woken at
       0x80001020 and counts rel from there. D1 checked for the extra
       window only at rel 32, so the c.j at rel 16 was taken as the block's
       end and delivered with the block's index and offset 0. Separately,
       when the extra window's read faulted behind a stale taken end there
       (0x80001040 after a c.add at 0x8000103E, in either frame), D1 turned
       the halfword at 0x80001040 into an exception micro-op with the
       block's index and offset 0, because the predecode check skipped
       exception slots, and the EXC redirect named the block's first
       instruction.
     - critical
     - br_sel sends the dispatch's frame shift with every descriptor
       (``fb_shift``), and each fetch-buffer entry keeps it. The fetch
       buffer flags an entry that is its block's last read and ends on the
       extra window's second halfword (rel 33, or rel 17 when shifted), and
       br_dec_view marks the slot one halfword in front of that end from
       the flag and the stored end masks. Such a slot is neither a jump or
       branch nor an exception. The stale end is then corrected there, the
       FTQ moves the correction to the second window's end, and the
       instruction or the fault comes from the next block with its own
       index. Nothing from the position or the push reaches the mark, so
       the pop and the decode position are unchanged. br_sel_checker asserts that the
       dispatch never starts the decoder past a block's second window,
       which its one-bit shift could not express
       (``a_stream_start_window``), and br_dec_checker that a bypass read
       is never shifted.
     - Programs stale_extra_wake (the site is warmed from the window in
       front after each rewrite and its second window's lines are probed
       away, so the decoder is woken there) and stale_extra_fault (Sv39, the
       branch's upper half on a page moved past the end of memory), seeds 1
       and 2, which fail a_offset_unique on the earlier RTL. Decoder unit
       tests dec_pd_extra_wake, dec_pd_extra_wake_slow, dec_pd_extra_fault
       and dec_pd_extra_wake_fault, which fail there with "micro-op 16 at
       000080001040 starts in the extra window of block 0" (micro-op 32 for
       the unwoken fault). Mutants M43 and M44. Passes.
   * - V7-19
     - Three more units gated outputs with the reset after their registers,
       as br_npc did (V7-16): br_pfe's ``pr_valid``, ``pp0_valid``,
       ``pp1_valid``, ``pl_valid`` and ``pf_req_valid``, br_ftq's
       ``enq_ready`` (``!rst && !full``) and ``fetch_valid``, and br_uoc's
       ``ud_valid`` and ``prio_ready``. The reset port's 500 ps then met a
       registered output's budget, so the layout against the port budgets
       missed setup on br_pfe by 303.0 ps at WC and 250.5 ps at BC
       (``pf_req_valid``) and on br_ftq by 349.4 ps and 275.3 ps
       (``enq_ready``).
     - major
     - The nine outputs come from their flops alone. The reset loads the
       flops at its first edge. br_pfe's valids and ``ud_valid`` can show an
       old value only in the first reset cycle, while ``enq_ready`` and
       ``prio_ready`` are high from the second reset cycle on because the
       queue is empty and the port free. Every consumer ignores them in
       reset: br_uoc answers no lookup, br_itlb starts no walk and loads
       only data behind reset-cleared bits, br_icache holds
       ``pf_req_ready`` low, br_ftq's probe write, enqueue and pointer
       steps keep the reset, br_npc's enqueue keeps it, br_tage and br_ind
       see ``p1_offer`` cleared from the second cycle and load only
       reset-cleared flops or data behind them in the first, br_sel needs
       ``dm_req_ready`` for a read and gates ``ud_valid`` with the reset
       itself, and br_crit's request flag is cleared by the reset.
       br_uoc's take of a prioritization request keeps the reset.
       ``ul_ready`` keeps its gate, because without it br_sel's U1 could
       take a miss in reset into registers that the reset does not clear.
     - The br_pfe checkers (a_valids_ungated, which fails at the first edge
       of every program on the earlier RTL); unit_ftq_s1 and unit_uoc_s1,
       which check that the outputs do not move as the reset rises and fail
       on the earlier RTL ("enq_ready, fetch_valid went from 10 to 00 as
       reset rose", "ud_valid, prio_ready went from 11 to 00 as reset
       rose"); ``make formal-ftq``; ``make pnr UNIT=br_pfe`` meets at WC
       and BC (setup 71.5 ps and 192.3 ps, hold 68.3 ps and 35.7 ps) and
       ``make equiv UNIT=br_pfe`` passes; ``make pnr UNIT=br_ftq`` meets at
       WC and BC (setup 0.2 ps and 152.3 ps, hold 72.9 ps and 33.3 ps);
       reset_mid, reset_uoc, reset_smc, reset_probe, flush_reset, branchy,
       footprint and straight_rvc on seeds 1 and 2 give the same report as
       before, cycle counts included.

Review of the release repairs
-----------------------------

A reviewer who had no part in the repairs took the requirements and the
changed specification and microarchitecture, and worked cases through
them. The findings and their fixes follow.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7-1
     - A trap loop that starts behind a block that never gets a micro-op of its
       own start, with nothing committing. The empty bit was set only by a
       redirect without keep whose offset was the block's start, and head_drop
       looks only at the oldest block. Three such blocks stop it: a block that
       begins with the tail of a 32-bit instruction and whose first own
       instruction traps (EXC at offset 1 of [0x1040, 0x1080) behind a ld at
       0x103E), a block that a 32-bit instruction or a fused pair covers (no
       micro-op has its index), and a block that begins with the second
       instruction of a pair delivered with the first one's index. With that
       block the oldest, every emptied handler block waited behind it until the
       queue was full, and then nothing more was delivered.
     - critical
     - Emptiness now follows delivery. br_ftq_pair registers the taken lanes
       (m_uop_valid and m_uop_ready, which br_port masks while either redirect
       register is set) and keeps per entry whether a micro-op was taken and
       the rel of the first. A redirect without keep empties N when no micro-op
       of N older than the named one was taken, and a redirect with keep clears
       N's bit. When a micro-op of a younger block is taken, every live block
       older than it with none taken is marked empty, because delivery is in
       order. A front-end squash leaves the empty bit, and no squash changes
       the marks. head_drop's conditions are unchanged. The interface (Commit)
       now lists both cases and the N+1 rule, and br_ftq_checker, the unit
       model and the ftq/br_ftq proof follow the new rule (the proof drives two
       free lanes).
     - FTQ unit case trap_loop, now starting with the tail-only block, the
       covered block and the pair's second half (trap_tail, trap_covered and
       trap_pair alone), each of which fails on the earlier RTL (model retires
       the block, the queue does not: "commit_ptr" and "count" at cycle 15, or
       a_live_shadow with the new checker) and passes now; the random traffic
       now takes beats that skip blocks; proof ftq/br_ftq at 4, 5 and 6
       entries. Passes.
   * - R7-2
     - A stale taken end from another address space on a lui at 0x2048,
       whose addi at 0x204C heads a loop that the micro-op cache holds. D1
       corrected the end after the lui and held it for its pair, so the
       block after it started at the addi, a stream start that the probe
       found cached. The addi came from the cache alone and the lui was
       delivered unfused (KIND 0). The held lui was released only by a
       later decoder read, so with the following blocks all cached the
       front end could hang. A held lui without its upper half (a block
       that starts on a page's last halfword) took its upper half from
       whatever read came next when the cache served the block after it.
     - critical
     - D1 decides how the instruction at a corrected end is held on the
       correction's own registered path. A possible pair head takes the
       instruction after it along when that one lies wholly in its window
       and is no pair head, and the correction names it and ends after it,
       as U3 does. A whole held instruction, with its pair if any, leaves
       in a group of its own in the first free cycle after the squash, so
       it never waits for a read. A 32-bit instruction without its upper
       half is sent to the next block by a correction that ends in front of
       it, unless it starts its block. Then it is held, and br_pfe reports
       the block after it uncovered from its start, so that block's first
       read, which holds the upper half, always comes. br_dec_checker
       asserts a_carry_whole_first and a_carry_upper.
     - Programs pd_pair_cached (split pair, "committed-path micro-op 717
       differs", KIND 0 for KIND 2) and pd_upper_cached (wrong upper half
       of the lui), seeds 1 and 2, which fail on the earlier RTL and pass.
       Decoder unit tests dec_pd_fused_gap, dec_pd_fused,
       dec_pd_fused_start, dec_pd_override_fused and dec_pd_window follow
       the new correction ends.
   * - R7-3
     - br_sel built ``cnt_early_wake`` from the squash bus in its own
       cycle, and br_port passed it on in ``cnt_add`` to br_regs. The
       chain ran br_ftq, br_sel, br_port, br_regs and needed at least
       2,600 ps with no logic (squash bus at br_sel 1,500 ps, two routes
       of 250 ps, br_regs' 600 ps). No unit's run saw it, because br_port's
       event inputs were budgeted as registered. ``cnt_uops_dec``,
       ``cnt_uops_uoc`` and ``cnt_empty`` also came from gates.
     - major
     - br_sel registers the four events, and br_port registers its own
       half of EMPTY_CYCLES so that both halves count the same cycle.
       ``cnt_add`` now depends only on flops and the squash bus, as its
       row assumes. UOPS_UOC, UOPS_DEC, EARLY_WAKES and EMPTY_CYCLES see
       their events two cycles late, like the micro-op cache counters.
       The delivery monitor delays its other inputs by a cycle to keep its
       measurements.
     - Selector unit test (seeds 1 and 2), which fails on the earlier RTL
       at seed 1 with "empty-cycle event". br_sel synthesized alone against
       the layout constraints: no counter output among the violators
       (cnt_early_wake was -1,418.5 ps). The wake and delivery programs
       print the same figures as before.
   * - R7-4
     - The interface gave the progress bounds (cycle 15 to the decoder,
       cycle 9 from the micro-op cache) without the proofs' condition on
       the probe report. A cached target whose block spans eight short
       lines of alternating VB is walked one line a cycle, reported in
       cycle 10 and written in cycle 12, so a checker written from the
       interface fires on legal code.
     - minor (document)
     - The interface states that both bounds assume the probe reports the
       target's block in time, and that a long chain of short lines
       delays the first write by as many cycles.
     - Document only. No test or proof runs such a chain against the
       bound.
   * - R7-5
     - The probe and register port tables promised one acknowledgement per
       accepted probe and read data after every accepted read, while the
       Reset section says that a reset of more than 8 cycles drops what is
       owed.
     - minor (document)
     - Both table rows name the exception and point to Reset.
     - Instruction cache and register unit tests, whose 9-cycle resets
       drop the owed acknowledgement and read data. Passes.
   * - R7-6
     - br_ftq's override select picks br_tage's override over br_ind's
       whichever block is older, while the interface says the oldest squash
       wins. The unit case override_pair checked the younger winning.
     - minor (document)
     - None needed in the RTL. Both predictors override only the block in P3,
       enqueued two cycles earlier, and a block ends in either a conditional
       branch or an indirect jump, so the two overrides never meet at the top.
       The microarchitecture (squash bus share, br_ftq) now says so and calls
       br_tage's win a defined tie-break.
     - FTQ unit case override_pair, kept as the check of that tie-break.
       Passes.

Faults found with stale predictor entries
-----------------------------------------

Programs and unit cases that change code under trained predictors, through
the probe port and a replay or through a satp switch to other code at the
same addresses, found the faults below in the released design. All use
legal input only. Each test named here fails on the earlier RTL unless the
row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V8-1
     - A taken override that keeps a plain instruction at its cut was
       checked by the decoder only when the cut kept the block's stored
       end. An override that moved the end earlier, one that came with the
       bypass verdict, and one that reached the decoder after D1 had passed
       the kept instruction left the instruction unchecked, and the stale
       target followed a c.li, an xor or a sub (Sv39, cache on and off).
     - critical
     - br_sel passes the FTQ's taken bit with each push (``fb_taken``) and
       marks an override on the decoder's squash. Every override sets the
       break and taken bit of its block's last read in the fetch buffer,
       over a verdict of the same cycle. (A short flag for a taken override
       at a 32-bit branch was added here and removed by V9-3.) When the squash arrives with the kept instruction
       already in D2 to D4, the decoder finds it there and takes the
       block's end from the stored last read. If it is no jump or branch
       ending on the end, D1 waits and raises the correction from late
       registers in the next cycle. A possible pair head at the cut keeps
       the instruction behind it, so the pair stays fused and the
       correction follows it.
     - Decoder unit tests dec_ov_short, dec_ov_32, dec_ov_16, dec_ov_pair and
       dec_ov_pair_head, each with the override before the push
       (``_wait``), with it (``_push``) and behind D1 (``_late``, and
       ``_late3`` with the instruction in D4). Of the _wait, _push and
       _late runs all but dec_ov_16_wait fail on the earlier RTL (for
       example "micro-op 2: got pc 80009400, expected pc 80008c0a"). The
       _late3 runs were written with the mend and not run on it. Programs stale_override and
       stale_override_rvc with their ``_dec`` variants, seeds 1 and 2,
       which fail on the earlier RTL with "delivery leaves the instruction
       chain after an instruction that is not a jump or branch".
   * - V8-2
     - U3 judged stale ends from block views loaded a cycle ahead, so a
       taken override in the cycle in which U3 handed over the kept
       instruction was never checked on those lanes. A 32-bit add at
       0x800004B4 was followed by the override's target 0x80000502.
     - critical
     - U3 records the lanes it hands over and the squash point, and checks
       them one cycle later from those registers. The lane that holds the
       kept halfword must be a jump or branch ending on the taken end, or
       U3 raises the correction then.
     - Selector cache path unit test unit_seluoc_override_u3, which fails
       on the earlier RTL with "no predecode correction for the stale end
       of block 02".
   * - V8-3
     - A block that holds only the tail of an instruction of the block
       before, such as [0x80001040, 0x80001042) behind an add at
       0x8000103E, kept a stale taken end. Neither the decoder nor U3
       checked it, and the merge waited for a correction that never came
       (hang with the cache on, the stale target with it off).
     - critical
     - D1 checks the head's instruction against the end of a second entry
       that starts a later block, as it does for a later read of its own
       block, and an instruction of the second entry that reaches a
       covered third entry's end waits to be the head. U3 judges an
       instruction that runs past its block's end against the end of the
       block it runs into, waits for that block to be enqueued, and starts
       its next pass at the instruction's own block when the instruction
       runs past the four blocks it looks at.
     - Programs stale_tail (M-mode), stale_tail_sv39 (a 32-bit store at
       0x1000125E after a satp switch) and their ``_dec`` variants, seeds 1
       and 2, which fail on the earlier RTL with "no progress on the
       committed path", "delivery leaves the instruction chain" or
       a_lone_decoder_next. Decoder unit tests dec_tail_cover and its
       ``_stored``, ``_bypass`` and ``_pair`` variants ("predecode target
       80001080, expected 80001042"). Selector cache path unit tests
       unit_seluoc_tail_taken and unit_seluoc_tail_slow ("no predecode
       correction for the stale end"). Programs stale_stress_1 to
       stale_stress_4, which fail on the earlier RTL at their first
       tail-only site.
   * - V8-4
     - A not-taken override named the stale branch's first halfword with
       keep, while the block kept its end past the branch. When no
       instruction started at that halfword, an instruction that started
       between the cut and the end was lost (lui at 0x10001304 followed by
       0x1000130A), or the next block started inside a fused pair's srli
       and delivered an illegal-instruction exception at 0x100012BC.
     - critical
     - A not-taken override names the block's last halfword, so nothing of
       the block is cut, and sets the break. The decoder and U3 correct an
       instruction or pair that runs past a break end, and treat the end as
       taken only with the taken bit (``fb_taken`` with each push, the
       bound bit in U3's copy).
     - Programs stale_split and stale_split_dec (3a, and the fused pair of
       3b), seeds 1 and 2, which pass with the FTQ change alone, because
       their overrides come before the block is fetched. They were not run
       on the RTL before it. Decoder unit tests
       dec_nt_branch ("taken-end flag 1, expected 0" on the earlier RTL),
       dec_nt_cross and dec_nt_pair, which pass there too. Selector cache
       path unit test unit_seluoc_nt_override ("no predecode correction
       for the stale end of block 37"). FTQ unit tests ftq_override_edges
       and ftq_random_edges_s4 check the rewrite against the documents.
   * - V8-5
     - A predicted not-taken 32-bit branch on rel 31 ends its block on rel
       33. When that prediction is stale, an instruction starting on rel 32
       belonged to neither block: U3 gave it the next block's index, whose
       start lies after it, and the decoder gave it its own block's index
       and an offset that another instruction of the block already had.
     - critical
     - U3 keeps a view bit for a not-taken end in the extra window and
       requires the instruction that reaches rel 32 to end on rel 33, or
       raises the correction with end rel 32 and the extra window's first
       PC as target. D1 corrects an instruction that starts in the extra
       window of its block's last read, whatever the end, and one in a
       later entry waits to be the head.
     - Programs stale_stress_2 (a_offset_unique on the RTL before the D1
       change) and stale_stress_4 (a_after_start of the cache path checker
       before the U3 change). Selector cache path unit test
       unit_seluoc_nt_extra ("lane 0: got ptr 11 ..., expected ptr 10" and
       a_after_start on the earlier RTL).
   * - V8-6
     - After a not-taken override, a possible pair head (a c.slli at
       0x10000486) that ended exactly on the block's break end was held by
       D1 for its successor, which lies in the next block. That block
       starts a new stream, and the micro-op cache served it, so no read of
       it reached the decoder, no correction came, and delivery stopped.
       The same held for a head that covers a tail-only block whose end the
       override made not taken.
     - critical
     - D1 judges such a head from its own entry's data past the end, or
       one halfword on for a head that crosses into the covered block. If
       the successor may pair, D1 raises the correction at the head and
       takes the successor along, so the pair stays whole; otherwise the
       head leaves alone.
     - Program stale_stress_1 seed 2, which stops with "no progress on the
       committed path" at cycle 471788 on the earlier RTL. Decoder unit
       tests dec_nt_lui_pair, dec_nt_lui_alone, dec_nt_slli_pair,
       dec_nt_slli_alone, dec_nt_cover_pair and dec_nt_cover_alone, each
       as _wait and _push, which stop on the watchdog there ("2 of 6
       micro-ops after 3013 cycles").
   * - V8-7
     - The routed br_ftq missed its port budget on ``count`` by 34.8 ps,
       because the count was formed from the pointers after their
       registers. The equivalence check of the routed br_ftq and br_dec
       stopped on values that the RTL left open: 24-entry arrays read
       through a 5-bit index, and D1's six chain lanes read through a 3-bit
       index.
     - minor
     - ``count`` comes from a register loaded from the next pointers. The
       FTQ's read arrays are padded to 32 entries with copies of entry 0,
       and each of D1's final lanes picks between two chain lanes read at
       constant indexes.
     - ``make pnr UNIT=br_ftq`` and ``make equiv UNIT=br_ftq`` (Layout and
       sign-off in the README), ``make formal-ftq``, the FTQ unit tests
       and the decoder unit tests. ``make equiv UNIT=br_dec`` now reaches
       the prover.

Faults found with stale predictor entries, second round
-------------------------------------------------------

Further stale-predictor draws and directed cases found the faults below in
the design with V8-1 to V8-7. All are legal cases after a satp write to an
address space with other code at the same VAs. The decoder unit tests named
here fail on the RTL before their mend. Where a later mend in the same round
also clears the fault, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V9-1
     - A taken override reached the decoder in the cycle in which D1 would
       have finished the read that held the kept instruction (an xor that
       had left D1 as the sixth lane of its group). The late check raised
       the correction, D1 took the unpopped read as a stream start after
       the squash and decoded the block again, so the correction came twice
       and the merge waited for the repeated block.
     - critical
     - D1 drops the rest of the head read when the late check fires on the
       override's block, and takes the start of the instruction that holds
       the kept halfword as its squash point. Either change alone clears
       the fault.
     - Decoder unit tests dec_ov_32_late, dec_ov_pair_late,
       dec_ov_32_late3 and dec_ov_hang_late, which fail with a_pd_once on
       the RTL with neither change (dec_ov_hang_late at seeds 1, 2 and 4 of
       four). dec_ov_hang_load brings the override in the cycle in which D1
       decides on its correction.
   * - V9-2
     - D1's correction of a stale end and a taken override of the same end
       reached the FTQ in one cycle. The FTQ applied the override, then the
       correction, and the late check raised the same correction again, so
       the next block was squashed and fetched twice.
     - major
     - br_dec keeps ``pd_out_reg`` from the cycle its correction is on the
       port until the next squash that is not an override of that block.
       While it is set, or while a lane correction waits to leave, an
       override of the correction's block (``ov_superseded``) removes
       nothing from D1 to D4 and raises no late correction, because the
       FTQ applies the correction after the override.
     - Decoder unit tests dec_ov_twice_pd, dec_ov_past_cut_pd and
       dec_ov_past_cut_slow (a_pd_once on the earlier RTL). Program
       stale_stress_5 at seeds 1 and 2, which stops on a_pd_once at cycles
       167685 and 168291 on the earlier RTL.
   * - V9-3
     - A taken override at a stale branch that is no instruction of this
       code (its first halfword the upper half of an addi, a c.bnez under a
       stale 32-bit jr, or a real jr whose upper half was kept). The FTQ
       kept the branch's first halfword and the entry's end, the merge
       ended the block one halfword past the kept one, and the decoder
       guessed the branch's length from P1's end. A correction then
       extended a block that the merge had already closed, and the merge
       never took the next micro-op (hang).
     - critical
     - Every override names its block's last halfword with keep, so every
       unit ends the block where the FTQ holds its end, with no new field
       on the squash bus. U3 keeps its extra bit only for an end in the
       extra window, and the fetch buffer's short flag is gone.
     - Programs stale_override_inside, stale_override_cbnez and
       stale_override_jalr with their ``_dec`` variants, seeds 1 and 2,
       which hang or stop on a_lone_decoder_next on the earlier RTL (all
       but stale_override_inside_dec at seed 2). Programs
       stale_split_taken, stale_split_taken_rvc and stale_split_taken_jalr
       with their ``_dec`` variants, seven of whose twelve runs fail on the
       earlier RTL, and stale_stress_6 at seed 2.
   * - V9-4
     - A possible pair head (lui at 0x10001568) ended its block at no
       break, and its successor (lui at 0x1000156c) lay on the next block's
       stale taken end. The successor waited for its entry to be the head,
       which could not happen before the head left, so nothing was
       delivered from then on.
     - critical
     - D1 works out from the stored ends and the head entry's data whether
       the instruction after the head's block end waits for a later entry:
       on the next entry's break end, across a tail-only entry into the
       third's, or after a tail-only entry that a 32-bit head covers. If so
       the head is judged as at a not-taken break. A successor that may
       pair is taken along under the head's correction, and otherwise the
       head leaves alone.
     - Decoder unit tests dec_next_alone, dec_next_alone_bypass,
       dec_next_pair, dec_next_pair_stored, dec_next_pair_bypass,
       dec_next_cover_pair, dec_next_cross_pair and dec_next_slli_pair,
       which stop on the watchdog on the earlier RTL ("3 of 9 micro-ops
       after 3005 cycles").
   * - V9-5
     - A pair correction (after a lui's ori, a c.slli's c.srli or an
       auipc's jalr) met an override of the same block at the FTQ. The
       decoder applied the override's cut first and dropped the pair's
       second instruction, which the correction named, so the ori was never
       decoded (hang) or the call left split.
     - critical
     - As V9-2: the superseded override removes nothing from D1 to D4, and
       D1 keeps its held pair and its wait.
     - Decoder unit tests dec_ov_lui_pair_pd (the ori is never decoded),
       dec_ov_slli_pair_pd (pair split) and dec_ov_call_pd (auipc alone) on
       the earlier RTL. dec_ov_slli_held_pd passes there, because an
       override that names the block's last halfword never removes a held
       instruction, and is kept as a regression test. stale_stress_5 at seed 1
       split an auipc pair this way while a lane correction waited, before
       the lane wait counted as outstanding.
   * - V9-6
     - The repairs of V8-1 to V8-6 made listed misses worse: the worse
       synthesis draw went from -410.3 ps to -524.7 ps, br_dec's layout
       from -755.3 ps to -782.6 ps, br_sel's from -1,499.2 ps to -1,503.7
       ps, and the footprint early-wake share from 88.9% and 76.9% to
       80.0% and 72.7%.
     - major
     - D1 only decides on a lane correction and forms its fields from the
       D2 register a cycle later, and the fetch buffer takes D1's pops
       one-hot. idle and the decoder's clock enable count the D2 register
       before its masks. br_sel holds a late miss raised in a squash cycle
       in a register, so ``lm_valid`` no longer waits on the squash
       compare. In an idle cycle the instruction cache's page register
       takes the page of the next dispatch read, which removed the parked
       wake reads behind every two-cycle switch in the footprint test.
     - ``make synth`` in both draws, ``make pnr`` of br_dec and br_sel and
       ``make prog-footprint`` (figures in the README). Instruction cache
       unit test checks that a read in the named page answers in the next
       cycle, and the checker's a_next_read_page.
