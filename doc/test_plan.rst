Test plan
=========

Every top-level test runs one program from dv/tests/cases through br_ifu in
the testbench of doc/testbench.rst, which compares each committed-path
micro-op with the reference model's expansion (doc/reference_model.rst) and
checks the invariants listed there. A program is built with
``python3 dv/ref/build_prog.py NAME`` and run under several seeds, so
predictor state, L2 latency and backpressure vary while the expected stream
stays fixed. The decoder, instruction cache, FTQ, selector, ITLB, register
block and next-block predictor also have unit testbenches in dv/unit, and
the decoder's is driven by ``dv/ref/gen_dec_vectors.py``.

Status "written" means the program or test exists. It does not say that the
test passes; the known-issues list says that.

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
     - fusion; every program through ``la``, ``call``, ``tail``
     - One fused micro-op with FIMM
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
     - smc_fence (``probe_on_store``)
     - Committed stream; stale-byte check on every discarded micro-op
     - written
   * - Probe to a line that is present and streaming
     - probe_stream (``probe_on_store``, ``backpressure 90``)
     - Stale-byte check; acknowledgement within the bound checker's limit
     - written
   * - satp written with fills in flight, sfence.vma of each operand form
     - satp_fills
     - Committed stream; flush completes; dropped walks are retried
     - written
   * - Instruction whose micro-ops overflow the line
     - uop_overflow (7 singles then a store, a call or an AMO; 6 singles
       and a store filling a line; 15 RVC singles)
     - Committed stream; micro-op cache lines checked once the cache exists
     - written
   * - Mid-block redirect of every cause
     - mid_block (DIR, TARGET, RET, MISFETCH, EXC by ecall, XRET, REPLAY by
       fence.i, sfence.vma and satp); keep-0 replays come from the back-end
       model
     - Committed stream; nothing of the block past the offset is delivered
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
   * - Decoder-only delivery, 5.5 micro-ops per cycle
     - loop128_dec (``uoc_enable 0``, ``min_rate 5.5``)
     - Measured rate at or above the target
     - written
   * - Early wake, one empty cycle on 95% of qualifying resteers
     - footprint
     - The share of qualifying resteers; the testbench does not measure it
       yet
     - not written (check)
   * - Cold streaming bytes per cycle
     - cold_stream
     - Bytes per cycle from a cold cache; no knob measures it yet
     - not written (check)
   * - Reset in mid-traffic
     - reset_mid (``reset_at 1500``); every odd seed resets with a redirect
     - Comparison restarts; outputs quiet during reset
     - written
   * - Predictor override never removes a taken micro-op
     - branchy, indirect under TAGE-SC-L
     - Bound checker and FTQ index rules
     - not written (needs TAGE-SC-L)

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
     - late_miss (``probe_rate 50``); directed micro-op cache test
     - Committed stream completes; watchdog
     - program written, directed test not written
   * - A probe acknowledgement must not wait on rename (R2-2)
     - probe_stream (``backpressure 90``); instruction cache unit test
     - Every probe acknowledged within the limit while ready is low
     - written for the instruction cache, not written for the micro-op
       cache
   * - A TAGE override squashing micro-ops rename already took (R2-3)
     - Selector unit test; branchy and indirect once TAGE-SC-L exists
     - No offered micro-op before its block passed P3
     - unit test written, top level not written
   * - A taken branch crossing its block's last window (R2-4)
     - branchy (cross_head); decoder vectors; selector unit test
     - Committed stream; branch fetched whole
     - written
   * - A false taken prediction splitting a fused pair (R2-5)
     - smc_fence (a taken jump at X trained, then replaced by a fused pair
       at X); decoder unit test
     - Pair delivered fused; predecode correction counted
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
     - mid_block; FTQ unit test
     - Nothing past the squash offset delivered
     - written
   * - DR-2
     - smc_fence, probe_stream, satp_fills with the fill buffer held full
     - Stale-byte check
     - written for the instruction cache, not written for the micro-op
       cache
   * - DR-3
     - late_miss; directed eviction test; progress proof
     - Watchdog; committed stream completes
     - program written, directed test not written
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
     - footprint
     - Early-wake share
     - not written (check)
   * - DR-8
     - loop128_a0 to loop128_a28
     - ``min_rate 7.5``
     - written
   * - DR-9
     - loop128_dec; cold_stream; instruction cache unit test
     - ``min_rate 5.5``; bytes per cycle
     - written, cold-stream check not written
   * - DR-10
     - footprint, loop128 programs
     - As DR-7 and DR-8
     - not written (check)
   * - DR-11
     - Every program (micro-op format); synthesis storage report
     - Bits 59:0 of every micro-op; added tag bits per line
     - written for the format, storage report not written
