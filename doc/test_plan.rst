Test plan
=========

Every top-level test runs one program from dv/tests/cases through br_ifu in
the testbench of doc/testbench.rst, which compares each committed-path
micro-op with the reference model's expansion (doc/reference_model.rst) and
checks the invariants listed there. A program is built with
``python3 dv/ref/build_prog.py NAME`` and run under several seeds, so
predictor state, L2 latency and backpressure vary while the expected stream
stays fixed. The decoder, instruction cache, FTQ, selector, ITLB, register
block, next-block predictor and criticality records also have unit
testbenches in dv/unit, and the decoder's is driven by
``dv/ref/gen_dec_vectors.py``.

Status "written" means the program or test exists. It does not say that the
test passes; the known-issues list says that.

Many checks of the micro-op cache, the early wake, criticality and the
predictors are figures rather than exact streams. Each figure follows from
the program's structure, is stated once in the bounds table below, and fails
the test when missed.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 28 24 34 14

   * - Feature or case
     - Program or test
     - Check
     - Status
   * - Reference expansion itself
     - ``expand.py --selftest``
     - Hand-worked case for every RVC form, reserved forms, legality, each
       crack and fusion kind, split pairs, faults
     - written
   * - RVC expansion of every form, hints included
     - straight_rvc; decoder vectors
     - Committed stream equals the expansion
     - written
   * - Legality, illegal 16-bit and 32-bit encodings
     - illegal; decoder vectors (seeds 1 and 2 mod 9)
     - Cause 2 exception micro-op with the bits; trap count in the program
     - written
   * - Cracking: jal and jalr with a link, stores, AMOs
     - calls, uop_overflow; decoder vectors
     - Parts, PART and LAST as expanded
     - written
   * - Fusion, all six kinds and the RVC forms
     - fusion; fused_tail (a 32-bit first instruction with each 16-bit
       second one the table allows); every program through ``la``,
       ``call``, ``tail``
     - One fused micro-op with FIMM, and BRVC when the second instruction is
       16 bits
     - written
   * - Fusion pairs at random offsets against windows, block starts and
       page ends
     - fusion_stress_1, fusion_stress_2, fusion_stress_3: 240 segments of
       random 16-bit and 32-bit filler, each closed by a pair drawn from 18
       kinds (every table row with each length of A and B where the
       encodings allow it, a fused call, a fused tail jump, a near miss, a
       taken jump over 0 to 7 halfwords, and a jump to 2 to 16 bytes before
       a page end). The assembler draws the layout from a seed of its own,
       so the three programs differ. The body runs three times, first from
       the decoder and then largely from the micro-op cache.
     - Committed stream and instruction chain
     - written
   * - A cached line of 8 micro-ops that ends in a fused pair, followed by
       the jump that ends the block
     - fused_line_end: the pair is a fused ``la t0`` at LOFF 15 and the jump
       is ``jr t0``. Twelve functions 4 KiB apart share the jr's micro-op
       cache set and instruction cache set, so between passes the jr leaves
       both caches while the line at its target stays.
     - Committed stream, instruction chain and the merge's block-end
       assertion: the jr is delivered before its target
     - written
   * - Pairs split across a window, not fused
     - fusion (A at the window end, B crossing); decoder vectors
     - Two separate micro-ops
     - written
   * - Instructions crossing windows, blocks and pages
     - decoder vectors; straight_rvc, page_cross, straddle_itlb
     - Committed stream; no upper half decoded as an instruction
     - written
   * - Conditional branches, loops
     - branchy, loops
     - Committed stream under mispredicts
     - written
   * - Calls and returns past the 32-entry return stack, both link registers
     - calls
     - Committed stream; RET redirects repair the stack
     - written
   * - Return after a fused auipc and jalr call that the predictors never
       saw, pushed by the back-end redirect
     - ras_cold_call (``redirect_range``, ``range_max``); ras_cold_ccall,
       where the jalr is ``c.jalr ra`` and the return address is the
       auipc's plus 6
     - Return redirects of the callee, as bounded below
     - written
   * - Indirect jumps and calls with changing targets
     - indirect
     - Committed stream; TARGET redirects
     - written
   * - Sv39 and Sv48, 4K and 2M pages, ITLB misses
     - smode_sv39, smode_sv48, page_cross
     - Committed stream; walk port rules in the bound checker
     - written
   * - Fetch page faults (no X, U set in S-mode, A clear, unmapped, run off
       a page)
     - page_cross
     - Exception micro-op at the faulting PC, cause 12
     - written
   * - 32-bit instruction across a page whose second half misses the ITLB
     - straddle_itlb (cold, warm, and after sfence.vma of the second page
       only; also untranslated)
     - Committed stream
     - written
   * - Trap return to a target that fails its range or sign check while
       the code at its low 48 bits is in the micro-op cache
     - range_target: mret in M-mode with bit 48, 63 or 56 set, and sret
       under Sv48 with bit 48 set or bits 63:48 0x7fff
     - One exception micro-op at the target, cause 1 in M-mode and 12 under
       Sv48; a_fault_not_present, a_fault_uncovered and a_fault_skipped
     - written
   * - Second half on a faulting page (HIHALF)
     - straddle_fault (unmapped, not executable, and an RRESP error past the
       end of memory in M-mode); decoder vectors (seeds 7 and 8 mod 9)
     - HIHALF exception micro-op, cause 12 or 1
     - written
   * - RRESP error on a line that is never committed
     - rresp_squash
     - No fault is delivered on the committed path
     - written
   * - Code changed by stores and fence.i, including the line just run and
       the half of an instruction in the next line
     - smc_fence, smc_stream (``probe_on_store``)
     - Committed stream; stale-byte check on every discarded micro-op
     - written
   * - Probe to a line that is present and streaming
     - probe_stream (``probe_on_store``, ``backpressure 90``)
     - Stale-byte check; acknowledgement within the bound checker's limit
     - written
   * - satp written with fills in flight, sfence.vma of each operand form
     - satp_fills
     - Committed stream; flush completes; dropped walks are retried; the
       VA and ASID of each sfence.vma reach ``s_flush``
     - written
   * - Two address spaces with different code at one VA: satp switches
       between them, a satp write that changes only the ASID, and
       sfence.vma by VA, by ASID and by both after a leaf PTE is rewritten
     - asid_alias (each page runs a small loop, so its lines are in the
       micro-op cache and its translation in the ITLB when the other space
       takes the VA)
     - Committed stream: a line or an ITLB entry of one space used by the
       other delivers the wrong page's code at that PC
     - written
   * - Instruction whose micro-ops overflow the line
     - uop_overflow (7 singles then a store, a call or an AMO; 6 singles
       and a store filling a line; 15 RVC singles)
     - Committed stream; its loop runs 20 times, so the later passes are
       served from the lines the earlier ones built
     - written
   * - Mid-block redirect of every cause
     - mid_block (DIR, TARGET, RET, MISFETCH, EXC by ecall, XRET, REPLAY by
       fence.i, sfence.vma and satp); keep-0 replays come from the back-end
       model. mid_block_uoc runs it with the loop resident in the micro-op
       cache, random probes (``probe_rate 40``) and slow replies
       (``axi_delay 40 60``), so the window after a squash point is often in
       an outstanding MSHR
     - Committed stream; nothing of the block past the offset is delivered
     - written
   * - Redirect applied a cycle after the port: no lanes offered in the
       redirect cycle or the next, and the queue not popped then; a commit,
       a second redirect or a flush in the following cycle
     - branchy, wake_redirect, mid_block and smc_fence, with the br_ifu
       checker bound in every program
     - a_uop_quiet_in_redirect, a_uop_quiet_after_redirect,
       a_queue_held_in_redirect; committed stream
     - written
   * - Taken 32-bit branch past its block's second window
     - branchy (cross_head); decoder vectors
     - Committed stream; the extra window is fetched
     - written
   * - Sustained delivery, 7.5 micro-ops per cycle
     - loop128_a0, loop128_a4, loop128_a8, loop128_a28 (``measure_loop``,
       ``min_rate 7.5``)
     - Measured rate at or above the target
     - written
   * - Fused jumps with a 16-bit jalr at a predicted-taken end, served from
       the micro-op cache
     - fused_tail (``measure_loop``, ``min_rate 7.5``): a loop of four
       128-byte blocks of 32-bit ALU instructions. The second block ends in
       ``auipc ra`` with ``c.jalr ra`` to a function one page ahead, and the
       fourth in ``auipc t0`` with ``c.jr t0`` back to the head one page
       behind. Two more loops jump and call two pages back from odd
       halfwords, and a third runs the pairs in straight code.
     - Committed stream; measured rate at or above the target. The ideal
       rate is 126 micro-ops in 16 lines (7.88), and a loop whose two pair
       lines come from the decoder stays below 7.5.
     - written
   * - Decoder-only delivery, 5.5 micro-ops per cycle
     - loop128_dec (``uoc_enable 0``, ``min_rate 5.5``)
     - Measured rate at or above the target
     - written
   * - Early wake, one empty cycle on 95% of qualifying resteers
     - footprint_wake (``wake_share``)
     - Share and count of qualifying resteers, as bounded below
     - written
   * - Redirect in the decoder's wake cycle
     - wake_redirect (``wake_redirects 1``); wake_redirect_stall adds
       ``backpressure 40``, so the woken decoder often holds its output
       in D4 when the redirect comes
     - Committed stream; at least one redirect in a wake cycle
     - written
   * - Critical resteer target kept, return target not prioritized
     - crit_thrash (``first_source``, ``commit_stall 16 16``)
     - First queue write after each resteer, as bounded below
     - written
   * - Criticality thresholds through the register port
     - crit_fe_thresh (CRIT_FE_THRESH 127), crit_total_thresh
       (CRIT_TOTAL_THRESH 255 with a stall of 127)
     - Register read back; the critical target now comes from the decoder
     - written
   * - Event counters of the fill path: lines finished, dropped with the
       fill buffer full, dropped by a probe; the counter block past the
       last counter
     - Register unit test (``make unit-regs``); micro-op cache unit test
       (``make unit-uoc``); every program
     - Counters against the register model, unmapped slots read zero;
       buffer-full events against the unit model; each program prints the
       three counters read through the register port
     - written
   * - Selector counter events (micro-ops written from each path, early
       wakes, empty cycles) leave br_sel from registers (R7-3)
     - Selector unit test (``make unit-sel``); the wake and delivery
       programs through the delivery monitor
     - Each event equals the unit model's queue write, output and
       ``iq_empty`` of the cycle before, and the delivery monitor aligns
       the late lanes with the ports
     - written
   * - Criticality records: all four taken, a fifth replacing the
       youngest, three commits while the youngest of four still counts
       (V7-10), a return target, a second squash before delivery,
       saturated counts, and both thresholds at their boundary (exactly 10
       and 9 front-end idle cycles, totals of 20 and 21, with the squash
       cycle idle or not)
     - Criticality unit test (``make unit-crit``), which keeps the squash
       pointer and cause random between resteers
     - Requests at the port, with window and cost, as the specification
       gives them
     - written
   * - Prefetch of both lines of a block that spans two
     - pfe_split
     - Cycles of the third pass, as bounded below
     - written
   * - Loop predictor, tagged tables, ITTAGE, return stack
     - pred_loop, pred_corr, pred_switch, pred_calls (``count_from``,
       ``count_max``)
     - Redirect counters after the warm-up, as bounded below
     - written
   * - Cold streaming bytes per cycle
     - cold_stream
     - Bytes per cycle from a cold cache; no knob measures it yet
     - not written (check)
   * - Reset in mid-traffic
     - reset_mid (``reset_at 1500``); every odd seed resets with a redirect
     - Comparison restarts; outputs quiet during reset; the first queue
       write after every reset comes from the decoder
     - written
   * - Reset with the micro-op cache warm, and an access in the first cycle
       after it
     - reset_uoc (footprint_wake reset while the cache streams), reset_smc
       (smc_fence reset after its code was patched, so a surviving line
       would deliver the patched code); both without the redirect and
       fence.i after reset (``reset_redirect 0``). The probe and register
       read held through every reset must be taken in its first cycle
     - Committed stream restarts; the first queue write after every reset
       comes from the decoder (``reset_source dec``)
     - written
   * - An acknowledgement or read data owed when reset rises (V7-9)
     - reset_probe (``probe_at_reset 1``, ``reset_at 1500``), where two
       acknowledgements are owed over the reset on every seed. Instruction
       cache unit test: a probe, then reset from T+1 or T+2 for 1 to 4
       cycles, and for 9 cycles. Register unit test: a read, then reset from
       T+1 for 1 to 4 cycles, and for 9 cycles
     - Each acknowledgement in the second cycle outside reset after its
       probe, in order, counted by the L2 model across the reset; read data
       in the first cycle after reset with the value from before it; nothing
       after a reset of 9 cycles (bound checkers and unit models)
     - written
   * - Micro-op cache enable written under traffic, also in the cycle of a
       redirect
     - uoc_toggle (``uoc_toggle``, ``backpressure 15``)
     - Committed stream and instruction chain: no micro-op dropped or
       repeated; toggles in redirect cycles as bounded below
     - written
   * - More lines in flight to one instruction cache set than it has ways
     - set_stride (16 blocks 4 KiB apart, cold and then 8 passes);
       instruction cache unit test (twelve prefetches and a demand miss to
       one set with slow out-of-order replies)
     - Committed stream; every line's data against the unit test's model;
       a_set_ways_unique and a_set_not_over; proofs set_ways and victim_way
     - written
   * - satp writes with walks in flight
     - satp_walks (60 satp writes between two address spaces, walks of 20
       to 110 cycles); ITLB unit test raised-flush case
     - Committed stream; the L2 TLB model checks that a request's ASID is
       that of the satp it walks with; a_drop_in_flight
     - written
   * - A decoder predecode correction while U1 lags behind the squashed
       block
     - pd_cache_lag (a flushed line whose taken end was turned into an
       add, rename backpressure 90%); selector cache path unit test
       (unit_seluoc_decoder_pd)
     - Committed stream and no-progress watchdog; a_seek_inside_stretch
     - written
   * - Predictor override never removes a taken micro-op
     - pred_override (``backpressure 40``, ``override_redirects 1``)
     - Committed stream, bound checker and FTQ index rules; overrides and
       their meeting with redirects as bounded below
     - written
   * - Registered flush port: ready two cycles after the raise at the
       earliest, fetch of the target held until then
     - smc_fence, satp_walks, satp_fills, smode_sv39, smode_sv48,
       asid_alias; reset_mid, reset_smc and reset_uoc for a flush across
       reset
     - Committed stream; a_flush_ready_late, a_flush_ready_valid,
       a_uop_held_by_flush and a_flush_held in the port checker
     - written
   * - Micro-op output from the queue's output register: a stalled beat held
       whole, emptied by a redirect and by reset
     - Every program with rename backpressure; reset_mid for a reset under
       traffic
     - a_uop_beat_held and a_uop_stable in the port checker; a_offer_load,
       a_offer_takes_head and a_offer_held in the queue checker
     - written
   * - A walk response staged for install in the cycle a satp write or an
       sfence.vma is raised, and one arriving a cycle before it
     - ITLB unit test (responses two and one cycles ahead of the raise,
       with an sfence.vma of another page)
     - The first is installed and hit without another walk, the second is
       dropped and walked again; a_no_fill_on_flush, a_no_walk_in_flush
     - written
   * - A prefetch walk pending behind a held demand request when a satp
       write is raised
     - ITLB unit test (walk port never ready until the flush completes)
     - The prefetch walk is never offered, and its lookup walks again under
       the new ASID; a_cancel_at_raise_prefetch, and the L2 TLB model's ASID
       check at the top level
     - written
   * - An override on the squash bus in the same cycle as its new path's
       first P0 (R5-3), with the fetch and probe pointers waiting at the
       tail or not
     - FTQ unit test (``make unit-ftq``), case "override with the new
       path's P0 in the squash cycle"; pred_override and pred_corr
     - The P1 block of the squash cycle is dropped, the new path's first
       block is enqueued at N+1 with the probe result of its P0 lookup, and
       fetch and probe take it from there
     - written
   * - Overrides from br_tage and br_ind of two different blocks in one
       cycle, with br_tage's block the younger or the older, which the top
       never produces
     - FTQ unit test, case "overrides from both predictors in one cycle"
       (``make unit-ftq PLUSARGS=+case=override_pair``); the random traffic
       sends both now and then
     - As the defined tie-break, br_tage's override takes the bus and
       rewrites its block, br_ind's block keeps what it was enqueued with,
       and a_override_source holds with the select formed in the checker
       from both ports
     - written
   * - A trap loop that commits nothing: every trap redirects without keep
       to the handler's first micro-op, which faults again. The loop first
       starts with the oldest block one that gets no micro-op at its start:
       a block that begins with the tail of a 32-bit instruction and whose
       first own instruction traps, a block that a 32-bit instruction
       covers, and a block that begins with the second half of a fused pair
       delivered with the block before's index. Then the block the first
       trap came from keeps its older micro-ops and commits after three
       traps.
     - FTQ unit test, case "trap loop with no commit" (``make unit-ftq
       PLUSARGS=+case=trap_loop`` runs it alone, and ``trap_tail``,
       ``trap_covered`` and ``trap_pair`` each start shape alone), 28
       traps after each start shape and 72 after the last
     - The queue has room for the handler's block after every trap, each
       emptied block retires without a commit once it is the oldest, the
       number of such blocks is as expected, and the queue is empty at the
       end
     - written
   * - Commit of a block in the cycle in which fetch steps past it, after a
       REPLAY with keep on its first instruction while fetch still waited at
       it
     - FTQ unit test, case "commit in the cycle fetch leaves a redirected
       block" (``PLUSARGS=+case=commit_at_fetch``)
     - a_commit_fetched holds, and the commit and fetch pointers leave the
       block together
     - written
   * - P0 read enable decided a cycle ahead from the FTQ's room, the TAGE
       steal, the training queue and the flush hold, with a squash in the
       cycle of the decision
     - Next-block predictor unit test (FTQ that refuses at random except
       in a cycle after ``enq_room``, random ``tage_steal`` and
       ``fetch_hold``); FTQ unit test and proof; loop128 with the FTQ full,
       branchy, pred_override, pred_corr, smc_fence
     - No block lost or repeated in P1 (a_p1_free, a_p0_progress); P0 and
       the enqueue held in the cycle after a hold or steal (a_hold,
       a_steal_holds, a_steal_holds_p0, a_sweep_holds_p0); ``enq_room``
       against the count and followed by ``enq_ready`` (a_room_exact,
       a_room_ahead, the FTQ proof)
     - written
   * - A squash that the decoder and the micro-op cache path apply a cycle
       after the bus: a back-end redirect or an override while D4 or U3
       offers removed work, a fused pair in D4 in the squash cycle or the
       next, a late miss in the cycle of a bus squash
     - override_dec, override_uoc, pred_override, branchy, fused_cover_ab,
       late_miss_wake; selector unit tests (unit_sel_s1, unit_sel_s2) and
       decoder vectors with squashes (dec_vec_s3, dec_vec_s4)
     - a_no_write_after_squash (nothing reaches the queue in the cycle
       after a squash), a_flush_after_squash and a_flush_no_offer (U3
       offers nothing in the cycle of ``ud_flush``), a_d1_squash_hold,
       a_d4_hold; committed stream. A lookup in the cycle of ``ud_flush``
       is not reached by any test.
     - written

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 24 34 14

   * - Case
     - Program or test
     - Check
     - Status
   * - A late micro-op cache miss flushes only decoder work younger than
       the missing PC (R2-1)
     - late_miss (``probe_rate 50``); late_miss_wake (``probe_rate 100``,
       ``axi_delay 30 60``), whose tails wait on L2 in the decoder while
       probes remove younger heads found present
     - Committed stream completes; watchdog; stale-byte check
     - written
   * - A probe acknowledgement must not wait on rename (R2-2)
     - probe_stream (``backpressure 90``); probe_rename (a three-line
       resident loop probing its own last line, ``backpressure 97``);
       instruction cache unit test
     - Every acknowledgement exactly two cycles after its probe (bound
       checker)
     - written
   * - A TAGE override squashing micro-ops rename already took (R2-3)
     - Selector unit test; pred_override
     - No offered micro-op before its block passed P3; committed stream
     - written
   * - A taken branch crossing its block's last window (R2-4)
     - branchy (cross_head); decoder vectors; selector unit test
     - Committed stream; branch fetched whole
     - written
   * - A false taken prediction splitting a fused pair (R2-5)
     - smc_fence (a taken jump at X trained, then replaced by a fused pair
       at X); decoder unit test
     - Pair delivered fused; predecode correction counted
     - written

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 28 24 34 14

   * - Case
     - Program or test
     - Check
     - Status
   * - A probe while the fill builder's input register holds the probed
       window (R3-1)
     - probe_fill (``probe_on_store``, ``backpressure 25``): ten slots, each
       rewritten by a store 0 to 19 instructions after it runs, in each of
       24 rounds; an ecall between rounds starts the next stream after the
       last acknowledgement. The distances and the backpressure spread the
       probe over the decoder and builder stages, but the program cannot
       see or force the cycle in which the builder holds the window.
     - Committed stream of the next round: a line built from bytes read
       before the probe delivers the old slot
     - written
   * - A stale BTB end on a non-branch, corrected by predecode, that a TAGE
       or ITTAGE override must not make taken again (R3-2)
     - stale_btb: a conditional branch and an indirect jump trained 64
       times, rewritten into adds with fence.i, run once on the decoder
       path right after the fence.i (decoder idle) and 12 more times from
       the lines that run built. The program cannot see whether the BTB
       still holds the old end in the later runs.
     - Instruction chain (the add must be followed by the next
       instruction); committed stream; predecode corrections as bounded
       below
     - written
   * - A predecode correction at block N while N+1 is in the micro-op
       cache, whole or half, and next to a back-end redirect
     - pd_stretch (``probe_on_store``): three sites, each a block N whose
       conditional branch ends the last word of a 64-byte line and an N+1
       in the next line that is also entered directly, so its lines are
       built. Each of 12 rounds trains the taken branches, rewrites them
       into adds, and runs every site once. The store that rewrites N
       probes only N's line, so N is decoded again and finds the stale end
       while N+1 still hits. At site B a second store probes the line after
       N+1, which flushes the set of N+1's second window. At site C random
       branches sit ahead of the stale end and at the head of N+1.
       pd_stretch_near adds a random branch in front of every call and
       narrows ``axi_delay`` to 13 to 20 cycles, so the DIR redirect tends
       to arrive when N's line returns from the L2.
     - Committed stream and instruction chain (every micro-op once and in
       order); predecode corrections as bounded below
     - written
   * - The enable bit written while lines of a block are in U3 and U4
       (R3-3)
     - uoc_toggle
     - As in the features table
     - written

Stale ends, fused pairs and unit runs
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 24 34 14

   * - Case
     - Program or test
     - Check
     - Status
   * - Micro-BTB counters of entries in every slot, each found by its tag
       at training and trained only when the meta says it predicted the
       block
     - Next-block predictor unit test (twelve conditional loops spread over
       the micro-BTB, trained down and up from their own predictions)
     - Direction of every enqueued block against the model; the run prints
       the slots whose counters were checked and fails with fewer than four
     - written
   * - A stale taken end on a plain instruction whose line leaves U3 in a
       squash cycle of a younger block, whose correction request must still
       go out
     - stale_squash: six sites whose S-mode copy ends in a taken branch and
       whose M-mode copy has an add there, at different distances from the
       line entry, and stale targets that end in indirect jumps. Selector
       cache path unit test (unit_seluoc_stale_squash,
       ``+min_stale_in_squash=10``)
     - Instruction chain and committed stream; cover point
       c_stale_end_in_squash, which stale_squash does not reach; it
       counts the cases and fails when a correction does not follow within
       five cycles
     - written
   * - A stale taken end in the extra window (behind two RVC adds, inside a
       fence.i, on an RVC jump) that must end the block with its second
       window, so the instruction there starts the next block
     - stale_extra (``probe_on_store``) and stale_extra_dec (``uoc_enable
       0``): three sites, each a 32-bit bne on the last halfword of its
       block's second window, trained taken and then rewritten in each of
       6 rounds. The fence.i's REPLAY names its own block and offset.
       Selector cache path unit test (unit_seluoc_extra_stale,
       ``+extra_stale_pct=20``), with stale ends at rel 33 behind an
       instruction that ends with the second window.
     - a_offset_unique (one instruction per index and offset between
       redirects), instruction chain and committed stream; a_in_two_windows
       of the cache path checker; in the unit test a correction at the
       instruction that ends with the second window; predecode corrections
       as bounded below
     - written
   * - A stale taken end in the extra window of a block that the decoder
       reads from its second window (c.j on the extra window's first
       halfword), and a fetch fault in the extra window behind a stale
       taken end there, in either frame
     - stale_extra_wake (``probe_on_store``): the site is warmed from the
       window in front of it after each rewrite, and a store of a halfword
       of the extra window's line with its own value drops the second
       window's lines, so the decoder is woken at the second window.
       stale_extra_fault (Sv39): the branch's upper half starts the next
       page, which is moved past the end of memory after the rewrite, and
       ``axi_delay 2 4`` lets the faulting line arrive before the c.jr
       redirects. Decoder unit tests dec_pd_extra_wake and
       dec_pd_extra_wake_slow (the ``W`` directive of the case file wakes
       the decoder at the block's second window, with the first window
       left to the cache path), dec_pd_extra_fault and
       dec_pd_extra_wake_fault (the ``F`` directive faults the extra
       window). The unit testbench moves a correction in the extra window
       to the second window's end, as the FTQ does.
     - a_offset_unique, instruction chain and committed stream; predecode
       corrections as bounded below. In the unit tests no micro-op starts
       in its block's extra window (testbench check), one correction goes
       to the extra window's first PC, and the c.j and the exception
       micro-op come with the next block's index; micro-op stream against
       the reference
     - written
   * - An override at P3 that makes a block's end taken on an instruction
       that is no longer a branch, with the block served from the micro-op
       cache
     - Selector cache path unit test (unit_seluoc_override_taken,
       ``+override_taken_pct=60``): front-end overrides at the end
       instruction of blocks predicted not taken. A program cannot choose
       the cycle in which the override comes.
     - A correction for every stale end that an override makes taken,
       within five cycles
     - written
   * - A taken override on a plain instruction at a block's end, with a
       16-bit or a 32-bit instruction there, also when the override comes in
       the cycle in which the block's read is pushed into the decoder's
       fetch buffer or U3 offers the block's lanes
     - stale_override: under ASID 1 three sites end in a 32-bit bnez or a
       jr, reached on two paths whose histories (stale_paths.h) give TAGE
       and ITTAGE the other direction or target, while the fast prediction
       follows the last outcome. The sites are trained once before the
       rounds start, because the first round's taken run of the last bnez
       site is otherwise predicted not taken. Under ASID 2 the same VAs
       hold a c.li at 0x1000018a, an xor at 0x10000010 and a sub at
       0x1000002c. After
       the switch each site runs on the taken path, on the other and on the
       taken path again, the last time with its lines in the micro-op cache.
       stale_override_rvc does the same with an xor behind a c.add at
       0x10000f82 and at 0x1000137a. stale_override_dec and
       stale_override_rvc_dec run with the micro-op cache off. The programs
       cannot choose the cycle of the override, and the override in the
       cycle U3 offers the block's lanes is not forced by them. Selector
       cache path unit test unit_seluoc_override_u3
       (``+override_u3_pct=90``) covers that timing. It aims taken
       overrides at blocks of the line at U3's head, and many blocks end not
       taken after a plain instruction near their start
       (``+nt_stale_pct=40``).
     - Instruction chain and committed stream; predecode corrections as
       bounded below. In the unit test a correction within five cycles for
       every stale end that a taken override makes in the cycle U3 hands
       its lanes over, and at least 10 such ends with a 32-bit and 10 with a
       16-bit instruction (``+min_own_cycle=10``).
     - written
   * - A taken override on the decoder path that names a plain instruction,
       with the block's data held back after its last push, with its last
       push, and once the instruction that holds the cut has left D1
     - Decoder unit tests dec_ov_short, dec_ov_32, dec_ov_16, dec_ov_pair
       and dec_ov_pair_head, each run as _wait, _push and _late for the
       three timings (``+ov_when``), and as _late3 with the instruction
       already in D4. The override names a 32-bit branch on
       the first of two c.adds, on a 32-bit add, on the addi of a lui pair
       and inside a lui whose addi lies past the cut, and a 16-bit branch on
       a c.add.
     - Exactly one correction, to the PC after the instruction or pair that
       holds the block's last halfword (after the second c.add in
       dec_ov_short); micro-op stream against the reference
     - written
   * - A stale taken end on a block that holds only the upper half of an
       instruction that starts in the block before, with the micro-op cache
       on and off
     - stale_tail (``probe_on_store``): in each of 4 rounds a loop at
       0x80001000 trains the block [0x80001040, 0x80001042) taken at its
       c.j, then two stores turn the c.add at 0x8000103e and the c.j into
       one 32-bit add, and an ecall restarts fetch once both lines' probes
       are acknowledged. stale_tail_sv39 trains the same loop at 0x10001220
       under ASID 1, while ASID 2 holds a 32-bit sd at 0x1000125e that
       covers the block [0x10001260, 0x10001262). stale_tail_dec and
       stale_tail_sv39_dec run with the micro-op cache off. Selector cache
       path unit tests unit_seluoc_tail_taken (``+tail_pct=20``) and
       unit_seluoc_tail_slow (with ``+enq_pct=30``, so the block that holds
       the tail is often not yet enqueued when U3 hands over the
       instruction) end blocks not taken inside a 32-bit instruction, ahead
       of a block of its upper half alone that ends taken. Decoder unit
       tests dec_tail_cover, dec_tail_cover_stored and dec_tail_cover_bypass
       (stored and bypass reads) and dec_tail_cover_pair: the add at rel 31
       of a block S that reads two windows, or the addi of a lui pair there,
       covers the block [S+0x40, S+0x42), which ends taken.
     - Instruction chain, committed stream and watchdog (0x80001042 follows
       the add, 0x10001262 the sd); predecode corrections as bounded below.
       In the selector unit tests a correction within five cycles for every
       instruction across the taken end of a block it covers, at least 50
       of them in unit_seluoc_tail_taken and 30 in unit_seluoc_tail_slow. In
       the decoder unit tests exactly one correction, to S+0x42, and the
       micro-op stream against the reference.
     - written
   * - A not-taken override at a stale 32-bit branch whose first halfword
       is no instruction start, with an instruction that starts on the
       branch's second halfword or a fused pair that runs past it
     - stale_split: under ASID 1 a bnez at 0x10001306 and one at
       0x100012b8 are taken on one path in and not taken on the other, and
       a few runs on the taken path leave the fast direction taken. Under
       ASID 2 a lui at 0x10001304 and an add at 0x10001308 hold the first,
       a fused slli and srli from 0x100012b6 the second, and both sites run
       on the not-taken path, where TAGE still says not taken.
       stale_split_dec runs with the micro-op cache off. The not-taken
       override at the fused pair is not forced by the programs and is
       covered by the unit tests only. Selector cache path unit test
       unit_seluoc_nt_override (``+nt_override_pct=60``,
       ``+pair_stale_pct=30``) makes taken ends not taken, stale ends inside
       fused pairs included. Decoder unit tests dec_nt_cross and
       dec_nt_pair, each run as _wait and _push, make a taken end not taken
       with an add or a lui and addi pair across it, and dec_nt_branch with
       a real branch at it. FTQ unit tests ftq_override_edges,
       ftq_random_edges_s4, unit_ftq_s2 and unit_ftq_s3 override blocks that
       end at rel 32 or 33, blocks that end at the size end with no branch
       and blocks of one halfword, beside corrections in the same and the
       next cycle and redirects of older blocks in the same cycle.
     - Instruction chain and committed stream (0x10001308 after the lui,
       0x100012be after the pair, and no exception micro-op); predecode
       corrections as bounded below. In the selector unit test a correction
       for every instruction that runs past a not-taken override's end, at
       least 5 of them. In the decoder unit tests exactly one correction,
       after the add or the pair, and none in dec_nt_branch, whose branch
       gets no taken mark while the next block starts a stream at the end.
       In the FTQ unit tests a not-taken override names its block's last
       halfword with keep, and the fetch, probe and probe-ahead words carry
       the block's end with the break set.
     - written
   * - A taken override at a stale branch whose first halfword is no
       instruction start of this code, so that the block must go on past the
       override's end to the instruction on the branch's last halfword
     - stale_split_taken: under ASID 1 each site has a bnez that is taken on
       one path in and not taken on the other, and a few runs on the other
       path leave the fast direction not taken. Under ASID 2 the site holds a
       c.addiw, an addi whose upper half is the bnez's first halfword and an
       xor on its last one, and runs on the taken path, where TAGE still says
       taken. In stale_split_taken_rvc the old branch is a jr that an ITTAGE
       override meets, and ASID 2 has a c.bnez on its first halfword and an
       xor on its last one. In stale_split_taken_jalr ASID 2 has a real jalr
       whose upper half is the old bnez's first halfword, with the xor after
       it. A program cannot choose the cycle of the override, so each kind
       has 7 or 26 sites that run 0 to 24 adds before the body and reach the
       decoder at different distances behind the override. stale_override_inside
       puts an addi under the first halfword of a stale bnez at 0x10001c06,
       stale_override_cbnez a c.bnez under a stale 32-bit jr that ITTAGE
       overrides, and stale_override_jalr keeps the upper half of a real jr
       whose target is the add behind it, each behind 1 KiB of straight
       code so that the decoder reads the block after its override. The
       _dec programs run with the micro-op cache off.
     - Instruction chain, committed stream and watchdog (the xor after the
       addi, the c.bnez and the jalr); predecode corrections as bounded below
     - written
   * - A possible pair head (lui or c.slli) that ends on a not-taken break
       end, whose successor lies in a block that the micro-op cache serves,
       in the block's own entry and behind a tail-only block it covers
     - Decoder unit tests dec_nt_lui_pair, dec_nt_lui_alone,
       dec_nt_slli_pair and dec_nt_slli_alone (the successor pairs, or is
       a second head that cannot), and dec_nt_cover_pair and
       dec_nt_cover_alone (a lui crosses its block's end and covers the
       block [W+0xC, W+0xE), which the override makes not taken), each run
       as _wait and _push. The block after the break is marked as served
       elsewhere, so no read of it reaches the decoder. stale_stress_1
       meets the first shape at seed 2.
     - Micro-op stream against the reference within the watchdog. With a
       successor that pairs, exactly one correction, after the pair; with
       one that cannot, none.
     - written
   * - A possible pair head that ends its block at no break, whose
       successor lies on a later entry's stale taken end, in the next
       entry, across a tail-only entry into the third, and behind a
       tail-only entry that a 32-bit head covers
     - Decoder unit tests dec_next_alone and dec_next_alone_bypass (a lui
       ends N, a second lui lies on N+1's stale end), dec_next_pair,
       dec_next_pair_stored and dec_next_pair_bypass (an addi of the same
       register in its place), dec_next_cover_pair (a lui whose upper half
       is the whole block [W+8, W+0xA), its addi on the stale end of
       [W+0xA, W+0xE)), dec_next_cross_pair (an addi across the tail-only
       block [W+0xC, W+0xE) into the stale end of [W+0xE, W+0x10), behind
       two one-window blocks, ``+ready_pct=30``) and dec_next_slli_pair (a
       c.slli and its c.srli).
     - Micro-op stream against the reference within the watchdog. Exactly
       one correction: by N+1 after the second lui (W+0x10), or by N after
       the pair (W+0x10, W+0xE and W+0xA), with the pair fused under N's
       index.
     - written
   * - A taken override of a block whose correction D1 raises in the same
       cycle, or decides on in that cycle, or has already passed to the
       FTQ, with a single instruction and with a pair at the stale end
     - Decoder unit tests dec_ov_hang_load (a stale end on the upper half
       of an xor that is the sixth instruction of its block, with the
       override in the cycle D1 decides on its correction,
       ``+ov_when=load``), dec_ov_hang_late (the same layout pushed not
       taken, with a taken override once the xor is in D2), dec_ov_twice_pd,
       dec_ov_past_cut_pd and dec_ov_past_cut_slow (a c.li on a stale
       32-bit taken end, override in the cycle of D1's correction,
       ``+ov_when=pd``, the last with D4 ready 30% of cycles),
       dec_ov_lui_pair_pd (a lui on a stale end and an ori after it, with a
       not-taken override), dec_ov_slli_held_pd (a held c.slli on a stale
       end and a lui after it), dec_ov_slli_pair_pd (a c.slli and its
       c.srli) and dec_ov_call_pd (lui, auipc ra and jalr, with the
       override keeping the auipc's first halfword). The bench applies an
       override and a correction of one block as the FTQ does: the override
       first, the correction a cycle later. Cover point c_ov_superseded.
     - Exactly one correction (a_pd_once); the ori, the c.srli and the
       jalr are delivered in the corrected block, and the pairs leave
       fused; micro-op stream against the reference
     - written
   * - A block that P2 ends on rel 33 after a predicted not-taken 32-bit
       branch on rel 31, and a not-taken override of such a block, where the
       code has an instruction that starts on rel 32
     - Selector cache path unit test unit_seluoc_nt_extra
       (``+nt_extra_pct=20``), with 16-bit and 32-bit instructions on rel
       32. stale_stress_2 (micro-op cache off) meets the override's break
       and stale_stress_4 the plain not-taken end.
     - a_offset_unique and the cache path checker's a_after_start; in the
       unit test a correction with end rel 32 and the extra window's first
       PC as target for every such instruction, at least 100 of them
       (``+min_nt_extra_cuts=100``)
     - written
   * - Stale ends over code rewritten at a halfword shift, at random
       offsets from block and window edges, by a store and by a satp switch
     - stale_stress_1 to stale_stress_6: 48 rounds of eight 256-byte
       slots. Each slot has a trained site (one of 16 kinds of branch, jump,
       call and fused jump) that ends on a halfword E at a block's or a
       window's first or last halfword or anywhere, and then one of 22
       shifted sequences around E takes its place (a 16-bit or 32-bit plain
       instruction on E, two 16-bit ones, fusable pairs with E on either
       instruction, a real branch, fused jumps, a call and stores). Rounds
       alternate a store rewrite with fence.i in M-mode and a satp switch to
       the other address space, which holds the shifted code at the same
       VAs. Each program draws its layouts at run time from its own seed, so
       Spike's log stays the reference. stale_stress_1 runs with the
       micro-op cache on, stale_stress_2 with it off, stale_stress_3 with
       the enable bit toggled under traffic and stale_stress_4 with
       ``backpressure 35``. stale_stress_5 (``backpressure 35``) and
       stale_stress_6 (micro-op cache off) are further draws. The first
       meets an ITTAGE override and D1's correction of the same stale end in
       one cycle, and the second, at seed 2, an ITTAGE override whose jump
       starts in the upper half of a 32-bit instruction after a store
       rewrite.
     - Instruction chain and committed stream; predecode corrections and
       stale shapes as bounded below
     - written
   * - A predecode correction at block N with the corrected stream running
       into N+1, from the micro-op cache and from the decoder
     - pd_priv_alias (``probe_on_store``): S-mode trains taken ends at three
       sites whose M-mode copy at the same VA has an add there. The M-mode
       lines stay in the micro-op cache between rounds, because privilege
       changes flush nothing. Site A has N+1 inside the line of the add,
       site C starts N+1 with a line of its own, and site B is probed
       before each M-mode run so the decoder meets it.
     - Instruction chain (no micro-op delivered twice) and committed stream;
       predecode corrections as bounded below
     - written
   * - A stale taken end inside the addi of an auipc and addi pair, met by
       a bypass read
     - pd_pair_alias: page A under ASID 2 takes a c.bnez whose end lies
       inside page B's addi at the same VA under ASID 1. Every visit starts
       with an sret to the block's start, so the block is the bypass read
       of the redirect's target.
     - Committed stream (the pair fused, KIND 2 and FKIND 3); predecode
       corrections as bounded below
     - written
   * - A lui held at a stale taken end while the micro-op cache serves the
       block after it
     - pd_held_cached (``probe_on_store``): S-mode trains a taken c.bnez
       that ends where the M-mode lui ends, on a line end. The next line
       enters the micro-op cache from its start, and the lines on either
       side are probed before each M-mode run, so the decoder corrects the
       end, the cache serves the next block and the decoder resumes after
       it.
     - Instruction chain and committed stream; predecode corrections as
       bounded below
     - written
   * - A lui at a stale taken end whose addi, in the same window, heads a
       loop that the micro-op cache holds
     - pd_pair_cached (``probe_on_store``): S-mode trains a taken c.bnez
       that ends where the M-mode lui ends. In M-mode the site's line is
       probed and the loop runs once from its head before each run from the
       window's start, so the decoder corrects the end at the lui while a
       line entered at the addi is cached.
     - Committed stream (the pair fused, KIND 2 and FKIND 1) and progress;
       predecode corrections as bounded below
     - written
   * - A lui that starts its block on a page's last halfword, at a stale
       taken end on its first halfword, with a cached loop head right after
       it
     - pd_upper_cached (``probe_on_store``): as pd_pair_cached, with the
       S-mode c.bnez on the lui's first halfword, so the lui is corrected
       without its upper half and the block after it must still be read by
       the decoder
     - Committed stream (the lui's upper half) and a_carry_upper;
       predecode corrections as bounded below
     - written
   * - A fused pair whose second instruction, or both, wholly cover two or
       three blocks
     - fused_cover_ab, fused_cover_inside, fused_cover_call,
       fused_cover_rvc: S-mode trains 16-bit branches at the pair's
       halfwords, so M-mode meets short blocks predicted not taken inside
       a lui and addi pair, a c.lui and addi pair and a fused auipc and
       jalr call. For the call, the branch on the jalr's last halfword goes
       to the call's target and is trained taken, so the predicted path
       leaves the covered blocks where the call goes. Four sites of each
       program run from the micro-op cache, four are probed first.
       fused_cover_seq keeps those branches but its jalr goes to the next
       instruction, so the predicted target is wrong and the committed
       path goes on sequentially. The back end then sends no redirect when
       nothing follows the pair, as it does after a taken jump, so a front
       end that stalls there hangs. fused_cover_seq_dec runs it with the
       micro-op cache off.
     - Committed stream (the pair fused) and progress; pairs that cover
       two or more blocks as bounded below
     - written
   * - A pair head at the end of a block read before the next block's
       read arrives, from a bypass read and from a stored entry
     - Decoder unit tests dec_fused_cover_split and dec_fused_cover_stored
     - The pair leaves fused with the first block's FTQ index; micro-op
       stream against the reference
     - written
   * - A false taken end in a block that a fused pair covers wholly, and a
       P3 override that makes the end after a pair head taken (decoder
       path, stored and bypass reads)
     - Decoder unit tests dec_pd_fused_cover, dec_pd_override_fused,
       dec_pd_override_bypass and dec_pd_override_cover (the ``O``
       directive of the case files drives the override)
     - The correction names a halfword below its end (a_pd_rel_below_end);
       micro-op stream and progress
     - written
   * - A call (auipc and jalr) whose jalr wholly covers two blocks, the
       second ending taken on the jalr's last halfword to the call's target,
       from a bypass read and from a stored entry
     - Decoder unit tests dec_fused_cover_call and dec_fused_cover_call_stored
     - No predecode correction (a_jump_end_no_pd); the micro-op after the
       pair is the target's, and the stream matches the reference
     - written
   * - A false taken end inside the second instruction of a fusible pair
       (auipc and addi), from a bypass read and from a stored entry
     - Decoder unit tests dec_pd_pair_inside and dec_pd_pair_stored
     - The pair leaves fused (KIND 2, FKIND 3) and the one correction goes
       to the end of the addi; micro-op stream against the reference
     - written
   * - A pair head held at a false taken end while the micro-op cache
       serves the block after the correction
     - Decoder unit test dec_pd_fused_gap (the ``C`` directive of the case
       file marks a block that is never read and whose micro-ops are left
       to the cache path; the block after it starts a stream once the
       fetch buffer is empty). Decoder unit tests dec_pd_fused,
       dec_pd_fused_start and dec_pd_override_fused hold pairs whose next
       block is read, and dec_pd_window a 32-bit add without its upper
       half behind an addi.
     - The correction ends after the addi (after the add's predecessor for
       dec_pd_window), and the pair leaves fused in a D4 beat of its own
       (testbench check, a_carry_whole_first and a_carry_join); micro-op
       stream and entry flags
     - written
   * - A one-cycle reset in whose cycle a bypass push is still driven
     - Decoder unit test dec_reset_short (``mid_reset`` with
       ``reset_short``)
     - No verdict in the cycle after the reset (a_bv_follows_push); the
       stream restarts and matches the reference
     - written
   * - A failed bound checker assertion in a unit testbench
     - Every unit test
     - The run ends at the assertion with its name
     - written

Fifth review
------------

.. list-table::
   :header-rows: 1
   :widths: 28 24 34 14

   * - Case
     - Program or test
     - Check
     - Status
   * - A probe, a fence.i, a demand miss or a prefetch of a line between
       its second beat and its fill write, while its MSHR is already free
       (R5-1)
     - Instruction cache unit test (``unit_icache_s1`` to ``s3``): each
       event in each cycle from the second beat to the fill write, with a
       demand hit to another set in every cycle holding the fill back.
       A miss in F2 holds the port, so the fill never waits in that cycle
       and a second miss meets only the beat and the write cycle. Proofs
       mshr_unique and set_ways with the fill register; cold streaming
       (``icache_bandwidth``)
     - One read of the line; the set holds it in one way at most, with
       data no older than the probe or fence (the testbench's version
       model); each window cycle reached; a_mshr_unique, a_set_ways_unique;
       32 bytes per cycle
     - written
   * - The verdict on a bypass read in the cycle after its push: agreeing,
       moving the end earlier or later, changing the break, replacing the
       size end of a micro-BTB miss, or killing the read (plan dropped or
       block not enqueued)
     - Decoder unit tests dec_verdict_agree, dec_verdict_early,
       dec_verdict_late, dec_verdict_brk, dec_verdict_miss,
       dec_verdict_drop, dec_verdict_mix_s3 and dec_verdict_mix_s4
       (``idle_pct`` holds blocks back until the decoder is idle so they
       come as bypass reads, ``guess_pct`` and ``guess_kind`` pick the
       pushed end and break that the verdict changes)
     - Micro-op stream, FTQ indexes and taken-end flags against the
       reference; a_bv_follows_push, a_d1_verdict_hold
     - written
   * - A correction raised on the micro-BTB's end of a bypass-read block
       whose end the BTB's verdict moves (R5-2)
     - Decoder unit tests dec_pd_verdict_plain (micro-BTB end after an add
       at S+12, BTB end after an add at S+4) and dec_verdict_branch (BTB
       end at a not-taken beq at S+4), each with the decoder idle
     - Exactly one correction, to S+8, in the first, and none in the
       second; micro-op stream; a_pd_not_before_verdict
     - written

Repairs before release
----------------------

.. list-table::
   :header-rows: 1
   :widths: 28 24 34 14

   * - Case
     - Program or test
     - Check
     - Status
   * - A late miss in front of a decoder stream woken on a 32-bit
       instruction at the last halfword of a block's second window, in
       M-mode and under Sv39 (V7-2)
     - late_miss_straddle (seeds 1 and 2, ``probe_ahead 35 4048``), whose
       loop head is cached up to that instruction and whose line the
       L2 probes while the trap handler returns
     - Watchdog; committed stream completes
     - written
   * - A fetch fault in the second half of a 32-bit instruction that starts
       a woken decoder stream at the last halfword of a block's second
       window, the next line answered with an error (V7-3)
     - wake_straddle_fault (seeds 1 and 2): in M-mode at the end of memory,
       and under Sv39 with the next page remapped from code that jumps to a
       cached function to the erroring line, SLVERR on both beats.
       wake_straddle_evict (seeds 1 and 2): the same passes, each followed
       by twelve cached blocks in the instruction cache set of the block's
       first line, so that line often misses too and D1's last delivered
       instruction lies more than a queue length back. DECERR on the beat
       that holds the instruction's second half only.
     - One exception micro-op at the instruction with cause 1 and HIHALF 1
       in every pass; committed stream.
     - written
   * - A back-end redirect without keep on the first instruction of a block
       that starts on a window boundary, while the fetch pointer holds the
       block (V7-13)
     - Selector unit test (unit_sel_s1, unit_sel_s2), phase "emptied
       blocks": demand reads ready in one cycle of ten, and the back end
       empties the block at the fetch pointer once its first instruction
       is delivered
     - a_end_in_range (end between the start's rel and 34); at least one
       such redirect per run
     - written
   * - A reset while the selector checker follows a block whose next read
       is still due, and the first block after reset at the same index
       (V7-14)
     - Selector unit test, which waits until the checker follows block 0,
       holds the demand reads and resets for two cycles
     - a_windows_in_order, a_first_read_at_start on the first reads after
       reset
     - written
   * - A front-end squash while D1 waits at a stream start it entered, more
       than a queue length of blocks after the last instruction it
       delivered (V7-17)
     - straddle_resident (seeds 1 and 2, ``probe_ahead 30 0``), a resident
       loop of two blocks whose head block ends in the lower half of a load.
       Decoder unit tests dec_stale_last_s1 and dec_stale_last_s2: a decoded
       block, 30 cached blocks, then a stream start on an add across a page
       end, with front-end squashes
     - a_drop_head_reach; watchdog; committed stream completes; micro-op
       stream
     - written

Unit boundaries
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 24 34 14

   * - Case
     - Program or test
     - Check
     - Status
   * - A micro-BTB end and a BTB end that disagree on a block read by the
       bypass read, with the micro-BTB end on a non-branch and on a branch
       (R5-2)
     - ubtb_alias_dec (``uoc_enable 0``): three sites S, each with a
       partner at S + 0x200020. The partner flips VA[21] and VA[5], so the
       two share a micro-BTB tag but not a BTB set, and whichever ran last
       leaves its end in the shared entry. A site ends at a beq at S+4 that
       is taken once in eight calls, so the BTB holds that end, while the
       partner's taken jump puts the micro-BTB end at S+12. There the site
       holds an add, a bne that is never taken, or a jump to another
       target. Each of 150 rounds calls every partner twice and then its
       site, and a random indirect call also enters a site from a back-end
       redirect, with the decoder empty.
     - Committed stream and instruction chain: S+8 and S+12 are delivered
       once and in order after the P1 result restarts D1. The testbench
       cannot see which blocks were bypass-read, so the number of
       disagreements is not checked.
     - written
   * - An override whose new path starts its first P0 in the squash cycle,
       with the decoder path idle, with it busy, and on the micro-op cache
       path (R5-3)
     - override_dec (``uoc_enable 0``): the correlated branches of pred_corr
       in short blocks, 200 rounds, where the decoder keeps up and the new
       path is read by the bypass read, then 200 rounds with 24 straight
       instructions ahead of each branch, where the decoder lags the
       predictor and the new path waits for dispatch. override_dec_stall
       adds ``backpressure 40`` and ``override_redirects 1``. override_uoc
       runs both loops with the micro-op cache on. pred_override and
       pred_corr run on seeds 1 to 4.
     - Committed stream, instruction chain and FTQ index rules; overrides
       as bounded below
     - written
   * - Flushes of every kind back to back and right after back-end
       redirects, for a flush port registered like the redirect port
     - flush_burst: S-mode under Sv39 with two address spaces. Each of 40
       rounds runs nine flushes in a row (fence.i, sfence.vma of all four
       operand forms, satp writes to both tables), random branches right
       behind and ahead of a flush, a random indirect jump to targets that
       start with a flush, and a function rewritten by a store and fetched
       right after its fence.i. The back end raises a flush only with the
       REPLAY redirect of its instruction and resolves one instruction at
       a time, so consecutive flushes are at least about 20 cycles apart
       and never follow another redirect in the next cycle.
     - Committed stream; stale-byte check; every flush completes; bound
       checker on the flush handshake and the walk port
     - written
   * - Overrides and back-end redirects while a fused pair sits at the
       decoder's output or in a line that the micro-op cache offers
     - squash_fused: the correlated branches of override_dec with a lui
       and addi pair and an auipc and addi pair right in front of every
       branch and at every target, and a fused call in the middle, 160
       rounds in short blocks and 160 with 12 straight instructions ahead
       of each branch. squash_fused_stall adds ``backpressure 45``, so
       pairs wait in D4 and lines in U3 and U4. squash_fused_dec runs with
       the micro-op cache off.
     - Committed stream (every pair fused), instruction chain and FTQ
       index rules; overrides as bounded below
     - written
   * - Bursts of back-end redirects to alternating targets, also with the
       micro-op queue full and rename stalled
     - redirect_burst: 400 indirect calls to one of two targets picked by
       a random bit without a branch, each target opening with a random
       branch, so TARGET and DIR redirects follow each other a few cycles
       apart. redirect_full_queue adds ``backpressure 80``, which keeps the
       micro-op queue full when the redirects arrive.
     - Committed stream and instruction chain after every redirect;
       redirects as bounded below
     - written
   * - P0 held while the FTQ is full and commit training takes TAGE's
       table port, with a flush in the middle
     - ftq_full_train: 300 rounds of six random branches in short blocks
       with ``backpressure 70``, so the FTQ fills while nearly every round
       commits mispredicted blocks. A fence.i and an sfence.vma come in
       every eighth round, in alternating order.
     - Committed stream and FTQ index rules (no block lost or delivered
       twice); redirects as bounded below
     - written
   * - Probe and prefetch right behind the enqueue in a large footprint,
       and L2 probes of lines the probe has just found present
     - probe_chase: 1,024 blocks of three instructions that each start
       56 bytes into a line and end with a jump in the next line, scattered
       over 128 KiB and visited twice in a scrambled order, so every block
       brings two new lines to the probe and the prefetch queue.
       Then 400 rounds of a ring of 16 blocks over 1 KiB that stays in
       the micro-op cache, while ``probe_ahead 30 128`` probes the line
       128 bytes past the committed path in 3% of cycles. Some of these
       probes remove a line that the probe has already reported present,
       which U1 then meets as a late miss. The testbench cannot see late
       misses, so their number is not checked.
     - Committed stream, stale-byte check, every probe acknowledged in
       order
     - written
   * - Reset in the middle of flush traffic and an access in the first
       cycle after it
     - flush_reset: flush_burst with ``reset_at 20000`` and
       ``reset_redirect 1``, so the REPLAY redirect and its fence.i flush,
       the held probe and the held register read all come in the first
       cycle after the reset on every seed. Whether a flush is pending
       when the reset comes depends on the cycle drawn.
     - Committed stream restarts; outputs quiet during reset; the first
       queue write after the reset comes from the decoder
       (``reset_source dec``)
     - written
   * - br_ind forms the P0 step and the enqueue from registers and the
       squash bus: a P0 read cancelled one cycle later by ``p0_dropped``,
       a P1 block offered while the queue refuses it, and an offer with
       the queue ready in a squash cycle
     - unit_ind: 5% of P0 reads are dropped, a held P1 block is offered
       with ``enq_ready`` low half of the time, and squash cycles offer
       P1 with a random ``enq_ready`` and the tail as ``p1_ptr``
     - Path history, return stack top and overrides against the
       testbench's model; bound checkers a_dropped_after_read,
       a_p0_waits_for_p1, a_late_push_alone and a_late_push_top
     - written
   * - ITTAGE allocation when every candidate table holds a useful entry
     - unit_ind: after a reset and the table clear, every row of all four
       tables is loaded with a valid, useful entry whose tag the lookups
       miss. Eight indirect jumps are looked up and then committed
       mispredicted, each to a target that no table holds.
     - ITTAGE's table write port: the first three commits write no table,
       the fourth writes a new entry (confidence 0, not useful, the
       committed target) into table 0, and the next four repeat that. No
       override is raised.
     - written
   * - br_npc's registered handshakes for br_tage and br_ind
     - unit_npc and every program
     - a_dropped_by_resteer (``p0_dropped`` follows a re-steer of a P0
       read), a_offer_is_enqueue (``p1_offer`` equals ``enq_valid``
       outside a squash), a_offer_start
     - written
   * - The instruction cache's page register and kept translation: a hit
       in the register's page, a hit in another page, a hit at the page of
       a squash target, a hit in the page after a read of a page's last
       window, a hit back in the page of that read, and the same after a
       PMP write
     - Instruction cache unit test (``unit_icache_s1`` to ``s3``), resident
       lines in sets of their own so way prediction never replays; the
       random runs squash with random targets, write PMP now and then and
       mix 14 pages
     - A hit answers 1 cycle after it is taken, 2 in another page, 1 after
       the squash, the page end and back in the kept page, 2 after the PMP
       write; a_retry_finds_page, a_squash_page, a_kept_ends, and
       a_resp_valid_f2 and a_resp_fault_f2 for the response registers
     - written
   * - A demand ITLB lookup without ``dl_valid``, on a cached page, an
       unmapped page and a page whose walk faulted
     - ITLB unit test (``unit_itlb_s1``, ``s2``)
     - The cached page answers, the unmapped one starts no walk, and the
       held fault is hidden until the next lookup with ``dl_valid``, which
       it answers (model's fault) with one walk in all
     - written
   * - Logic of the top that no layout holds, and unit ports behind it
       budgeted as pins of the block (V7-15)
     - ``make lint-crossings``; ``make pnr UNIT=br_port`` and ``make equiv
       UNIT=br_port``; straight_rvc, branchy, reset_mid, flush_burst and
       loop128_a0 on seeds 1 and 2
     - br_ifu instantiates only layout units and has no logic of its own,
       and ``PNR_UNITS`` matches the constraints' unit list. br_port meets
       its budgets at WC and BC and is equivalent to its RTL. The programs
       print the same report as before the move, cycle counts included.
     - written
   * - br_npc's ``p0_valid``, ``enq_valid`` and ``sweep_busy`` from their
       flops alone, with no reset gate after them (V7-16)
     - unit_npc_s1 to s3, which reset at rest and in traffic; ``make pnr
       UNIT=br_npc`` and ``make equiv UNIT=br_npc``; branchy, pred_loop,
       pred_calls, reset_mid, reset_uoc and straight_rvc on seeds 1 and 2
     - None of the three changes in the cycle in which the reset rises, and
       from the second reset cycle on they are quiet (a_reset_quiet).
       br_npc meets its budgets at WC and BC and is equivalent to its RTL.
       The programs print the same report as before, cycle counts included.
     - written
   * - br_pfe's ``pr_valid``, ``pp0_valid``, ``pp1_valid``, ``pl_valid``
       and ``pf_req_valid`` from their flops alone, with no reset gate
       after them (V7-19)
     - The br_pfe checkers in every program; ``make pnr UNIT=br_pfe`` and
       ``make equiv UNIT=br_pfe``; reset_mid, reset_uoc, reset_smc,
       reset_probe, flush_reset, branchy, footprint and straight_rvc on
       seeds 1 and 2
     - In every reset cycle the five equal what their flops give
       (a_valids_ungated), from the second reset cycle on they are low
       (a_idle_in_reset), and br_uoc and br_icache answer nothing in reset
       (a_no_hit_in_reset, a_pf_refused_in_reset). br_pfe meets its budgets
       at WC and BC and is equivalent to its RTL. The programs print the
       same report as before, cycle counts included.
     - written
   * - br_ftq's ``enq_ready`` and ``fetch_valid`` with no reset gate after
       their flops (V7-19)
     - unit_ftq_s1, which resets at rest and after traffic; ``make
       formal-ftq``; the same programs as above
     - Neither changes as the reset rises, and from the second reset cycle
       on the queue shows empty: ``enq_ready`` high, ``fetch_valid`` low
       (a_empty_after_reset). The programs print the same report as before.
     - written
   * - br_uoc's ``ud_valid`` and ``prio_ready`` with no reset gate after
       their flops (V7-19)
     - unit_uoc_s1, which resets at rest and in traffic; the same programs
       as above
     - Neither changes as the reset rises, and from the second reset cycle
       on ``ud_valid`` is low and ``prio_ready`` high (a_reset_empty). The
       programs print the same report as before.
     - written

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 42 34 14

   * - Finding
     - Program or test
     - Check
     - Status
   * - DR-1
     - mid_block, mid_block_uoc; FTQ unit test
     - Nothing past the squash offset delivered
     - written
   * - DR-2
     - smc_fence, probe_stream, satp_fills; smc_stream, where a function is
       decoded into a line right before a stream that the micro-op cache
       serves and that stream's own store rewrites the function before
       fence.i
     - Stale-byte check; committed stream of the rewritten function
     - written
   * - DR-3
     - late_miss, late_miss_wake; uoc_evict (all 32 functions of
       footprint_wake, about twelve lines to a set, ``backpressure 60``);
       progress proof
     - Watchdog; committed stream completes
     - written
   * - DR-4
     - Decoder vectors; straight_rvc, page_cross, straddle_itlb
     - Committed stream
     - written
   * - DR-5
     - smc_fence (the upper half of an instruction that starts in the line
       before is rewritten)
     - Stale-byte check after the acknowledgement
     - written
   * - DR-6
     - Micro-op cache unit test with fills colliding with lookups
     - Bound assertion
     - not written
   * - DR-7
     - footprint_wake
     - Early-wake share
     - written
   * - DR-8
     - loop128_a0 to loop128_a28
     - ``min_rate 7.5``
     - written
   * - DR-9
     - loop128_dec; cold_stream; pfe_split; instruction cache unit test
     - ``min_rate 5.5``; stream cycles as bounded below
     - written
   * - DR-10
     - footprint_wake, loop128 programs
     - As DR-7 and DR-8
     - written
   * - DR-11
     - Every program (micro-op format); synthesis storage report
     - Bits 59:0 of every micro-op; added tag bits per line
     - written for the format, storage report not written

Bounds
------

Each bound below follows from the program and fails the test when missed.
Counter windows open at the marker named (``count_from``) and run to the end
of the program. Seeds 1 and 2 of every program are in the regression.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Program
     - Structure
     - Bound
   * - footprint_wake
     - 200 calls through a random jalr into 16 functions. Each function has
       eight full lines, which stay in the micro-op cache (no set holds more
       than six of them), followed by a window that ends in an illegal
       instruction, which is never cached and stays in the instruction
       cache after the first call. The target predictors cannot follow the
       random choice, and only the first call of each function is cold.
     - At least 100 qualifying resteers, and at least 95% of them with at
       most one empty cycle at the switch.
   * - wake_redirect, wake_redirect_stall
     - 240 random calls into six functions whose heads are 24 to 34 windows
       long, so the wake falls between about 12 and 17 cycles after the
       resteer, where the mispredicted call's redirect arrives.
     - At least one back-end redirect in the decoder's wake cycle.
   * - crit_thrash
     - Eight rounds. mtvec points at the critical target, so each round's
       ecall resteers there with cause EXC. The first time the target misses
       the instruction cache (more than 10 idle cycles, plus a stall of 16).
       Then a return that is always mispredicted goes to one of two return
       targets, and 8 KiB of one-line loops, each run eight times, put eight
       lines that are hit right after their fill in every set, so every set
       ages its other lines eight times a round. The targets lie in sets of
       their own and below all other code.
     - From the second resteer on, all 7 resteers to the critical target
       start with a micro-op cache write, and the 3 later resteers to each
       return target start with a decoder write.
   * - crit_fe_thresh, crit_total_thresh
     - crit_thrash with CRIT_FE_THRESH at 127, which no resteer reaches
       because the L2 replies within 60 cycles, or with CRIT_TOTAL_THRESH at
       255 and the stall at 127, whose sum cannot exceed 254.
     - All 7 later resteers to the critical target start with a decoder
       write.
   * - cold_stream
     - 8 KiB of straight code run once from reset, 128 lines. The window
       opens at the stream's first instruction.
     - CYCLES at most 1,055: 11 rounds of 12 reads of at most 62 cycles
       (682), plus 2,048 instructions at 5.5 per cycle (373).
   * - pfe_split
     - 64 blocks that each start in the upper window of a line and end with
       a taken jump in the next line, run three times, with fence.i before
       the third pass. The window opens at the third pass.
     - CYCLES at most 1,500, between the 776 cycles of 128 prefetched lines
       (682 plus 94 of decoding) and the 2,300 of 64 second lines fetched on
       demand at the L2 model's mean latency.
   * - pred_loop
     - 20 outer iterations of an inner loop of 300. The window opens at the
       ninth outer iteration, so the loop predictor has seen eight exits.
     - DIR redirects of branches inside the loop (``redirect_range`` from
       ``outer`` to ``loop_end``) at most 1, the outer loop's own exit.
   * - ras_cold_call
     - A callee called 40 times from one site, so its return is known, then
       24 fused ``call`` pairs at fresh sites, each at the start of its own
       window. Every cold call is resolved by a TARGET redirect, which must
       push the return address after the pair. The window opens at the
       first cold site.
     - RET redirects of the callee's return at most 0.
   * - ras_cold_ccall
     - 24 callees one page after 24 cold sites, each site an ``auipc ra``
       and ``c.jalr ra`` at the start of its own window. Each callee is
       first called four times from a warm site, so its return is known.
       The window opens at the first cold site.
     - RET redirects of the callees' returns at most 0.
   * - stale_btb
     - The window opens after the rewrite, so every stale end in it is on an
       add.
     - SQ_PREDECODE at least 1.
   * - stale_extra, stale_extra_dec
     - The window opens at the first run after the first rewrite. Each of
       the 6 rounds then runs three sites whose block still ends at a
       trained taken branch that has been rewritten.
     - SQ_PREDECODE at least 18 (3 sites in 6 rounds).
   * - stale_extra_wake
     - The window opens at the first warm run after the first rewrite. In
       each of the 6 rounds the first patched run is woken at the second
       window with the stale end still in the BTB.
     - SQ_PREDECODE at least 6.
   * - stale_extra_fault
     - The window opens after the rewrite and the page move. The first
       patched run reads the faulting extra window behind the stale end.
     - SQ_PREDECODE at least 1.
   * - stale_tail, stale_tail_dec
     - The window opens at the first run after the first rewrite. Each of
       the 4 rounds then runs the rewritten loop with the block
       [0x80001040, 0x80001042) still trained taken at the old c.j.
     - SQ_PREDECODE at least 4.
   * - stale_tail_sv39, stale_tail_sv39_dec
     - The window opens at the first visit after the first satp switch.
       Each of the 6 rounds trains the loop under ASID 1 and then visits the
       ASID 2 code twice, the first time with the block
       [0x10001260, 0x10001262) still ending taken.
     - SQ_PREDECODE at least 6.
   * - stale_split, stale_split_dec
     - The window opens at the first visit after the first satp switch. In
       each of the 6 rounds the first ASID 2 run of each site meets its
       block still ending at the old bnez, inside an instruction.
     - SQ_PREDECODE at least 12 (2 sites in 6 rounds).
   * - stale_override, stale_override_dec
     - The window opens at the first visit after the first satp switch. In
       each of the 6 rounds each of the three sites meets its old branch or
       jr, now a plain instruction, on its first run on the taken path.
     - SQ_PREDECODE at least 18 (3 sites in 6 rounds).
   * - stale_override_rvc, stale_override_rvc_dec
     - As stale_override, with two sites.
     - SQ_PREDECODE at least 12 (2 sites in 6 rounds).
   * - stale_split_taken, stale_split_taken_dec
     - The window opens at the first visit after the first satp switch. Each
       of the 3 rounds trains the 7 sites under ASID 1 and runs each under
       ASID 2 on the taken path first. TAGE does not override on every such
       run, so the bound asks for one correction a site.
     - SQ_PREDECODE at least 7.
   * - stale_split_taken_rvc, stale_split_taken_rvc_dec,
       stale_split_taken_jalr, stale_split_taken_jalr_dec
     - As stale_split_taken, with 26 sites.
     - SQ_PREDECODE at least 26.
   * - stale_stress_1 to stale_stress_6
     - The window opens at the first patched run of the first round. Slot 0
       of every round holds an unconditional jump or an always-taken branch
       whose shift needs a correction. Of its 384 slots, the program counts
       those whose trained site is mostly taken, by the shape that replaces
       the 16 bytes around E.
     - SQ_PREDECODE at least 48 (one a round). The program fails with fewer
       than 128 ends on a 32-bit plain instruction, 128 ends in a fusable
       pair, 256 with no jump or branch around E, or 8 tail-only blocks.
   * - pd_stretch, pd_stretch_near
     - The window opens at the first run after the first rewrite. Each
       round then has three runs whose block N still ends at a trained
       taken branch that is now an add.
     - SQ_PREDECODE at least 36 (3 sites in 12 rounds).
   * - uoc_toggle
     - 360 rounds of four bodies of two to four lines each, entered at odd
       halfwords, with random branches and calls. CTRL bit 0 is inverted
       every 30 to 250 cycles, and 40% of the toggles go with a back-end
       redirect.
     - At least 8 sets and 8 clears accepted in a redirect cycle.
   * - pred_corr
     - 320 iterations of a random branch followed by four branches, each
       reached through a taken jump to one PC: two follow the iteration's
       parity and two the random branch two and four branches back. The
       window opens at iteration 65.
     - SQ_DIR at most 217: half of the 256 random branches, 24 for their
       spread (three standard deviations), one in sixteen of the 1,024 other
       branches, and the loop exit.
   * - pred_switch
     - 320 passes through a four-case jump table in the pattern 0, 1, 2, 3,
       2, 1, 3, 0, where the last case never names the next one and the two
       before it always do. Each case also leaves its own pair of branch
       directions in the global history. The window opens at pass 65.
     - SQ_TARGET at most 16 of the 256 switches.
   * - pred_calls
     - Eight rounds of a recursion 32 calls deep and one 40 deep, whose
       returns alternate between two call sites, then 24 calls in which a
       random branch and a random indirect call squash paths that call and
       return. The window opens at round 3.
     - SQ_RET at most 48: the 8 outer returns of the deep recursion in each
       of the 6 rounds.
   * - pd_priv_alias
     - 12 rounds, each with three sites run once right after S-mode trained
       their taken ends. The window opens at the first such run.
     - SQ_PREDECODE at least 24.
   * - pd_pair_alias
     - 8 rounds, each with one visit of page B right after page A trained
       the taken end. The window opens at the first round.
     - SQ_PREDECODE at least 8.
   * - pd_held_cached, pd_pair_cached, pd_upper_cached
     - 8 rounds, each with one M-mode run right after S-mode trained the
       taken end. The window opens at the first such run.
     - SQ_PREDECODE at least 8.
   * - fused_cover_ab, fused_cover_inside, fused_cover_call,
       fused_cover_rvc, fused_cover_seq, fused_cover_seq_dec
     - 8 rounds of eight sites, each run once right after S-mode trained
       its short blocks.
     - At least 16 fused pairs followed by an instruction two or more
       blocks further on (``covered_min``).
   * - pred_override
     - pred_corr with rename stalled 40% of cycles. The fast prediction is
       wrong on about half of the 1,024 history-predicted branches in the
       window.
     - SQ_OVERRIDE at least 64, and at least one override within two cycles
       of a back-end redirect.
   * - override_dec, override_dec_stall, override_uoc
     - The window opens at visit 33 of the busy loop, so it holds 168
       rounds of four history-predicted branches (672), and the fast
       prediction is wrong on about half of them, as in pred_override.
     - SQ_OVERRIDE at least 42, one in sixteen of the 672.

   * - squash_fused, squash_fused_stall, squash_fused_dec
     - The window opens at visit 17 of the busy loop, so it holds 144
       rounds of three history-predicted branches (432), and the fast
       prediction is wrong on about half of them.
     - SQ_OVERRIDE at least 20, and at least one override within two
       cycles of a back-end redirect.
   * - redirect_burst, redirect_full_queue
     - The window opens at visit 9 of the loop and holds 392 calls. The
       target follows a random bit, which TAGE and ITTAGE see only through
       older history, and each target's branch is random.
     - SQ_TARGET at least 60 and SQ_DIR at least 100.
   * - ftq_full_train
     - The window opens at visit 9 of the loop and holds 292 rounds of six
       random branches (1,752), 36 of them with two flushes each.
     - SQ_DIR at least 200 and SQ_REPLAY at least 72.

Proofs
------

``make formal`` runs every SymbiYosys task in formal/ at small sizes. Each
property is also a concurrent assertion in the unit's bound checker, so every
simulation checks it as well.

.. list-table::
   :header-rows: 1
   :widths: 24 44 20 12

   * - Task
     - Property
     - Size and depth
     - Checker
   * - ftq/br_ftq
     - A squash removes exactly the younger entries, each block goes to
       the fetch side once and in order, and an emptied oldest block
       retires without a commit once every walker has passed it. The
       delivery marks and empty bits follow a reference driven by two free
       micro-op lanes.
     - 4, 5 and 6 entries, k-induction
     - br_ftq_checker
   * - icache/mshr_unique
     - No two MSHRs hold one line, and no MSHR holds the line in the fill
       register
     - 3 MSHRs, k-induction
     - br_icache_checker
   * - sel/sel_dispatch
     - Dispatch reads each block's windows once and in order when every
       block is planned for the decoder from its start
     - 4 live blocks, k-induction
     - br_sel_checker
   * - sel/sel_dispatch_cache
     - Dispatch reads only the windows the plan leaves to the decoder, each
       once and in order, restarts at the missing PC after a late miss, and
       keeps the older reads across a squash
     - 4 live blocks, k-induction
     - br_sel_checker
   * - sel/sel_merge
     - The merge keeps program order with both sources live, also when a
       block's first micro-op is a fused pair
     - bounded, depth 14
     - br_sel_checker
   * - sel/sel_merge_cover
     - The merge keeps program order after a fused pair that covers up to
       three short blocks wholly, and refuses the source holding the next
       micro-op at most once in a row. When the last covered block ends
       taken on the pair's last halfword, a pair ending with a jump is
       followed by the target's block, and any other pair by nothing at the
       stale target (R6-1)
     - bounded, depth 12
     - br_sel_checker (order only)
   * - sel/sel_progress
     - A back-end redirect to decoder code writes the queue within 14 cycles
     - bounded, depth 18
     - br_sel_checker
   * - sel/sel_cache_progress
     - A redirect to a micro-op cache hit writes the queue within 8 cycles
     - bounded, depth 12
     - br_sel_checker

In sel_dispatch_cache the solver plans each block as the probe may: present,
or uncovered from any halfword of its first two windows at or after its start.
We assume only what the probe, U1 and the FTQ guarantee. A block reported not
present is uncovered before its end. A late miss names a live block that the
probe has passed and that starts its own cache stretch, at a PC from the block
start up to its first uncovered PC, or up to its end when the block is
present. A back-end squash comes only after the decoder has read every window
up to the squash point. Code lies in the first two pages to keep the solver
fast. The harness drives the dispatch's ``copy_brk`` as br_sel_uoc does, from
the enqueued break one cycle late and set by every squash. In sel_dispatch
it is free, like the FTQ break bit there.

The reference follows each stream. A block continues the decoder's stretch
when it does not start a stream and the block before it had decoder work.
Otherwise the decoder reads it from its first uncovered PC, unless the block
is present or that PC lies past its end. A block starts a stream after a
taken end and after every squash, whatever the FTQ break bit, because the
probe restarts its walk there. For example, when block N has a line up to
0x1010 and decoder work from there to its end, and block N+1 follows without
a break, the decoder reads N from 0x1010 and then N+1 whole from its start.
The covers reach a block read whole by the decoder, a block served wholly
from the cache, a partial hit read from the second window, and a restart at
a late-miss PC.

Cover points
------------

The cover properties of the bound checkers in dv/sva are the test plan's
cover points. ``make coverage`` runs every program in Verilator with user
coverage on, sums each point over its instances, and fails when a point is
neither hit nor given a reason in the last column, or when the checkers and
this table disagree on the list.

.. list-table::
   :header-rows: 1
   :widths: 22 24 38 16

   * - Checker
     - Cover point
     - Event
     - Reason when not hit
   * - br_crit_checker
     - c_critical
     - A resteer found critical at its block's commit
     -
   * - br_crit_checker
     - c_saturated
     - The oldest record's idle count at its 127 limit
     -
   * - br_dec_checker
     - c_d4_full
     - Six decoder lanes taken in one cycle
     -
   * - br_dec_checker
     - c_d4_short_tail
     - A fused micro-op in D4 whose second instruction is 16 bits
     -
   * - br_dec_checker
     - c_d4_stall
     - D4 holding valid lanes the queue does not take
     -
   * - br_dec_checker
     - c_pd
     - A registered predecode correction
     -
   * - br_dec_checker
     - c_covered_jump_end
     - A head entry passed wholly by a jump or branch that ends on its taken end
     -
   * - br_dec_checker
     - c_pop_two
     - Two fetch-buffer entries popped in one cycle
     -
   * - br_dec_checker
     - c_pop_three
     - Three fetch-buffer entries popped in one cycle
     -
   * - br_dec_checker
     - c_carry_join
     - A held instruction joining the first read of the block after it
     -
   * - br_dec_checker
     - c_carry_pair_out
     - A held pair head leaving with its second instruction, without a read
     -
   * - br_dec_checker
     - c_carry_alone_out
     - A whole held instruction leaving alone, without a read
     -
   * - br_ftq_checker
     - c_full
     - All 24 FTQ entries in use
     -
   * - br_ftq_checker
     - c_empty_drop
     - An emptied block retired without a commit
     -
   * - br_ftq_checker
     - c_commit_skip
     - A commit that releases older blocks without a commit of their own
     -
   * - br_ftq_checker
     - c_bypass_fetch
     - The fetch pointer taking the block being enqueued
     - Not reached by the programs. The selector acts on an enqueue only
       from br_npc's P2 register, so it never advances the fetch pointer
       onto the block being enqueued. The FTQ still allows it.
   * - br_ftq_checker
     - c_override_new_block
     - An override squash followed in the next cycle by the enqueue of its
       new path's first block at N+1
     - Not reached by the programs. An override's squash loads the P0 PC,
       so the new path's first P0 runs in the next cycle and its block is
       enqueued two cycles after the squash. The FTQ unit test's case with
       the new P0 in the squash cycle drives it.
   * - br_icache_checker
     - c_probe_and_fill
     - A probe accepted in a fill cycle
     -
   * - br_icache_checker
     - c_replay
     - A demand lookup replayed
     -
   * - br_ifu_checker
     - c_full_beat
     - Eight micro-ops taken by rename in one cycle
     -
   * - br_ifu_checker
     - c_stalled_beat
     - Micro-ops offered while rename is not ready
     -
   * - br_ifu_checker
     - c_redirect_dir
     - Back-end redirect, cause DIR
     -
   * - br_ifu_checker
     - c_redirect_target
     - Back-end redirect, cause TARGET
     -
   * - br_ifu_checker
     - c_redirect_ret
     - Back-end redirect, cause RET
     -
   * - br_ifu_checker
     - c_redirect_misfetch
     - Back-end redirect, cause MISFETCH
     -
   * - br_ifu_checker
     - c_redirect_exc
     - Back-end redirect, cause EXC
     -
   * - br_ifu_checker
     - c_redirect_xret
     - Back-end redirect, cause XRET
     -
   * - br_ifu_checker
     - c_redirect_replay
     - Back-end redirect, cause REPLAY
     -
   * - br_ifu_checker
     - c_redirect_on_stall
     - A redirect in the cycle after rename stalled an offered beat
     -
   * - br_ifu_checker
     - c_flush_fence_i
     - fence.i flush accepted
     -
   * - br_ifu_checker
     - c_flush_sfence
     - sfence.vma flush accepted
     -
   * - br_ifu_checker
     - c_flush_satp
     - satp write flush accepted
     -
   * - br_ifu_checker
     - c_probe_while_reading
     - A probe accepted while read data arrives
     -
   * - br_ifu_checker
     - c_probe_while_delivering
     - A probe accepted while micro-ops are offered
     -
   * - br_ifu_checker
     - c_read_error
     - An AXI read beat with an error response
     -
   * - br_ifu_checker
     - c_beats_interleaved
     - Beats of two reads interleaved on the R channel
     -
   * - br_ifu_checker
     - c_walk_fault
     - A faulting page walk
     -
   * - br_ifu_checker
     - c_walks_both
     - Demand and prefetch walks outstanding together
     -
   * - br_ifu_checker
     - c_exception_uop
     - An exception micro-op delivered
     -
   * - br_ifu_checker
     - c_fused_uop
     - A fused micro-op delivered
     -
   * - br_ind_checker
     - c_override
     - An ITTAGE or return-stack override
     -
   * - br_ind_checker
     - c_reapply_call
     - A call re-applied to the repaired return stack
     -
   * - br_ind_checker
     - c_empty_return
     - A predicted return with the return stack empty
     -
   * - br_npc_checker
     - c_resteer
     - A P1 resteer of the fast prediction
     -
   * - br_npc_checker
     - c_steal
     - A P0 cycle reserved for a BTB training write
     -
   * - br_npc_checker
     - c_room_short
     - P1 busy while the FTQ has room for its block but not for the next
     -
   * - br_npc_checker
     - c_stall
     - A block held because the FTQ is full
     -
   * - br_pfe_checker
     - c_present
     - A block reported present
     -
   * - br_pfe_checker
     - c_partial
     - A block uncovered from past its start
     -
   * - br_pfe_checker
     - c_disabled
     - A block reported with the micro-op cache disabled
     -
   * - br_pfe_checker
     - c_squash_report
     - A report in a squash cycle
     -
   * - br_pfe_checker
     - c_back_to_back
     - A report while the one before it is on ``pr_*``, so the block comes
       from the FTQ's second probe word
     -
   * - br_pfe_queue_checker
     - c_full
     - All 16 prefetch queue slots in use
     -
   * - br_pfe_queue_checker
     - c_issue_waits
     - A prefetch held by the instruction cache
     -
   * - br_pfe_queue_checker
     - c_translation_miss
     - A prefetch translation that misses the ITLB
     -
   * - br_sel_checker
     - c_bypass
     - A fetch-buffer write bypassing an unpaired window
     -
   * - br_sel_checker
     - c_drop
     - A window dropped at the fetch buffer
     -
   * - br_sel_checker
     - c_skip
     - The fetch pointer passing a block with no window read
     -
   * - br_sel_checker
     - c_plan_partial
     - A block's first read at its second window, after a partial hit
     -
   * - br_sel_checker
     - c_plan_restart
     - The first read after a late miss, at the missing PC
     -
   * - br_sel_checker
     - c_block_end_after_pair
     - A queue write that moves to a younger block right after a fused
       pair
     -
   * - br_tage_checker
     - c_override_taken
     - A TAGE override to taken
     -
   * - br_tage_checker
     - c_override_not_taken
     - A TAGE override to not taken
     -
   * - br_tage_checker
     - c_steal
     - A P0 cycle reserved for TAGE training
     -
   * - br_tage_checker
     - c_train_cond
     - Training of a conditional branch
     -
   * - br_tage_hist_checker
     - c_restore_with_branch
     - A history restore that appends the redirecting branch
     -
   * - br_uoc_checker
     - c_fill_beside_hit
     - A fill written in the cycle of a hit
     -
   * - br_uoc_checker
     - c_u3_backpressure
     - U3 holding three lines behind the queue
     -
   * - br_uoc_checker
     - c_fill_behind_held_lines
     - A fill written while three lines wait in U3
     -
   * - br_uopq_checker
     - c_full_beat
     - Eight micro-ops leaving the queue in one cycle
     -
   * - br_uopq_checker
     - c_cut
     - An override cutting queued micro-ops
     - An override itself cannot reach queued micro-ops: a block's
       micro-ops are written into the queue in its P4 at the earliest (the
       bypass read's D4, or U4 after a lookup in P1), while an override
       names a block in its P3. The point is reached by front-end squashes
       in stale_stress_1, stale_stress_3 and stale_stress_4 (27, 17 and 30
       times in their coverage runs, ``make coverage``), which cut lanes
       of younger blocks that the merge had already written; which squash
       kinds they are was not broken down.
   * - br_dec_checker
     - c_pd_load_squashed
     - A squash in the cycle a predecode correction is loaded
     -
   * - br_dec_checker
     - c_pd_fire_squashed
     - An older squash on the bus while a correction is held
     -
   * - br_dec_checker
     - c_pd_again
     - A block corrected after its earlier correction was dropped on the port
     - Needs a back-end redirect in the cycle a correction reaches the port.
       pd_stretch meets it at seed 4 (prog_pd_stretch_s4), but not at seed 1
       in the simulator, which is the seed of the coverage run.
   * - br_sel_checker
     - c_bypass_end_changed
     - A verdict that changes the micro-BTB's end or break of a kept bypass
       read (R5-2)
     -
   * - br_sel_checker
     - c_bypass_after_override
     - A bypass read of the first block behind an override (R5-3)
     -
   * - br_dec_checker
     - c_verdict_trim
     - A verdict that changes the end or break of a bypass read whose lanes
       are in D2
     - The decoder unit tests (dec_verdict_*) reach it in every run. The
       coverage run takes programs only, and a program reaches it only when
       the micro-BTB and the BTB disagree on a bypass-read block.
   * - br_dec_checker
     - c_verdict_drop
     - A verdict that kills a bypass read whose lanes are in D2
     - As c_verdict_trim
   * - br_dec_checker
     - c_ov_superseded
     - An override of a block whose correction D1 has put on the port and
       whose squash has not yet come
     -
   * - br_icache_checker
     - c_victim_masked
     - A fill victim chosen away from ways other lines in flight hold
     -
   * - br_icache_checker
     - c_pf_refused
     - A prefetch refused at allocation because its line is already held
     -
   * - br_icache_checker
     - c_dm_owed
     - A prefetch held off while a demand miss is owed the next free MSHR
     -
   * - br_icache_checker
     - c_fill_poisoned
     - A poisoned line written invalid from the fill register
     -
   * - br_pfe_queue_checker
     - c_page_wrap
     - A block's second line that starts a new 4 KiB page
     -
   * - br_sel_checker
     - c_u4_full
     - U4 holding two lines while U3 offers a third
     -
   * - br_uoc_checker
     - c_fills_back_to_back
     - Fill writes in two cycles in a row
     -
   * - br_uoc_checker
     - c_lookup_after_kill
     - A U1 lookup of the set whose fill was just dropped
     -
   * - br_sel_uoc_checker
     - c_stale_end_in_squash
     - A plain instruction at a predicted-taken end handed over by U3 in a
       squash cycle of a younger block
     - Reached by stale_stress_1, stale_stress_3 and stale_stress_4 (15, 2
       and 5 times in their coverage runs), not by stale_squash.
       unit_seluoc_stale_squash reaches the case 26 times a run and fails
       with fewer than 10.
