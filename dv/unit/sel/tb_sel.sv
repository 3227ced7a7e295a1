// Unit testbench for br_sel with behavioural FTQ, predictor, probe, caches and D4
`include "br_defs.vh"

module tb_sel;

  localparam int FTQ_DEPTH = `BR_FTQ_DEPTH;
  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int VA_W = `BR_VA_W;
  localparam int UOP_W = `BR_UOP_W;
  localparam int LANES = `BR_LANES;
  localparam int DEC_LANES = `BR_DEC_WIDTH;
  localparam int FB_SLOTS = 8;
  localparam int MAX_CYCLES = 200000;
  localparam int STALL_LIMIT = 3000;
  localparam logic [VA_W-1:0] RESET_VECTOR = 48'h0000_8000_0000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // DUT inputs, driven with nonblocking assignments at the clock edge
  logic sq_valid;
  logic [PTR_W-1:0] sq_ptr;
  logic [`BR_REL_W-1:0] sq_rel;
  logic sq_keep;
  logic sq_backend;
  logic [`BR_SQSRC_W-1:0] sq_src;
  logic sq_taken;
  logic [VA_W-1:0] sq_target;
  logic fetch_valid;
  logic [PTR_W-1:0] fetch_ptr;
  logic [VA_W-1:0] fetch_start;
  logic [`BR_REL_W-1:0] fetch_end_rel;
  logic fetch_brk;
  logic [`BR_FAULT_W-1:0] fetch_fault;
  logic [PTR_W-1:0] final_ptr;
  logic p0_valid;
  logic [VA_W-1:0] p0_pc;
  logic enq_valid;
  logic enq_ready;
  logic [VA_W-1:0] enq_start;
  logic [`BR_REL_W-1:0] enq_end_rel;
  logic enq_taken;
  logic [`BR_FAULT_W-1:0] enq_fault;
  logic [PTR_W-1:0] tail_ptr;
  logic [`BR_REL_W-1:0] p0_guess_end_rel;
  logic p0_guess_taken;
  logic p1_valid;
  logic p2_valid;
  logic [PTR_W-1:0] p2_ptr;
  logic [VA_W-1:0] p2_start;
  logic [`BR_REL_W-1:0] p2_end_rel;
  logic p2_taken;
  logic start_miss;
  logic dm_req_ready;
  logic [3:0] fb_space;
  logic [DEC_LANES-1:0] d4_valid;
  logic [DEC_LANES*UOP_W-1:0] d4_uop;
  logic [DEC_LANES*VA_W-1:0] d4_pc;
  logic [DEC_LANES*PTR_W-1:0] d4_ptr;
  logic m_uop_ready;
  logic iq_empty;
  logic [PTR_W-1:0] probe_ptr;
  logic pr_valid;
  logic [PTR_W-1:0] pr_ptr;
  logic pr_present;
  logic [VA_W-1:0] pr_uncovered_pc;
  logic fetch_present;
  logic [VA_W-1:0] fetch_uncovered;
  logic ul_ready;
  logic ul_hit;
  logic [`BR_UOC_VB_W-1:0] ul_vb;
  logic ud_valid;
  logic [VA_W-1:0] ud_pc;
  logic [`BR_UOC_COUNT_W-1:0] ud_count;
  logic [LANES*UOP_W-1:0] ud_uop;

  // DUT outputs
  wire fetch_adv;
  wire dm_req_valid;
  wire [`BR_WADDR_W-1:0] dm_req_win;
  wire dm_req_two;
  wire dm_kill;
  wire fb_push;
  wire [PTR_W-1:0] fb_ptr;
  wire [`BR_WADDR_W-1:0] fb_win;
  wire fb_two;
  wire fb_stream;
  wire [VA_W-1:0] fb_start;
  wire [`BR_REL_W-1:0] fb_end_rel;
  wire fb_brk;
  wire fb_last;
  wire fb_drop;
  wire [`BR_FAULT_W-1:0] fb_fault;
  wire fb_bypass;
  wire fb_shift;
  wire bv_valid;
  wire bv_drop;
  wire d4_ready;
  wire dsq_valid;
  wire [PTR_W-1:0] dsq_ptr;
  wire [`BR_REL_W-1:0] dsq_rel;
  wire dsq_keep;
  wire dsq_backend;
  wire lm_valid;
  wire [PTR_W-1:0] lm_ptr;
  wire [VA_W-1:0] lm_pc;
  wire pd_valid;
  wire [PTR_W-1:0] pd_ptr;
  wire [`BR_REL_W-1:0] pd_rel;
  wire [`BR_REL_W-1:0] pd_end_rel;
  wire [VA_W-1:0] pd_target;
  wire ul_valid;
  wire [VA_W-1:0] ul_pc;
  wire ud_ready;
  wire ud_flush;
  wire [LANES-1:0] m_uop_valid;
  wire [LANES*UOP_W-1:0] m_uop_data;
  wire [LANES*IDX_W-1:0] m_uop_ftq;
  wire [LANES*VA_W-1:0] m_uop_pc;
  wire [3:0] cnt_uops_dec;
  wire [3:0] cnt_uops_uoc;
  wire cnt_early_wake;
  wire cnt_empty;

  br_sel dut (
      .clk            (clk),
      .rst            (rst),
      .sq_valid       (sq_valid),
      .sq_ptr         (sq_ptr),
      .sq_rel         (sq_rel),
      .sq_keep        (sq_keep),
      .sq_backend     (sq_backend),
      .sq_src         (sq_src),
      .sq_taken       (sq_taken),
      .sq_target      (sq_target),
      .probe_ptr      (probe_ptr),
      .pr_valid       (pr_valid),
      .pr_ptr         (pr_ptr),
      .pr_present     (pr_present),
      .pr_uncovered_pc(pr_uncovered_pc),
      .start_miss     (start_miss),
      .dsq_valid      (dsq_valid),
      .dsq_ptr        (dsq_ptr),
      .dsq_rel        (dsq_rel),
      .dsq_keep       (dsq_keep),
      .dsq_backend    (dsq_backend),
      .lm_valid       (lm_valid),
      .lm_ptr         (lm_ptr),
      .lm_pc          (lm_pc),
      .fetch_valid    (fetch_valid),
      .fetch_ptr      (fetch_ptr),
      .fetch_start    (fetch_start),
      .fetch_end_rel  (fetch_end_rel),
      .fetch_brk      (fetch_brk),
      .fetch_taken    (fetch_brk),
      .fetch_fault    (fetch_fault),
      .fetch_adv      (fetch_adv),
      .final_ptr      (final_ptr),
      .fetch_target   ({VA_W{1'b0}}),
      .fetch_present  (fetch_present),
      .fetch_uncovered(fetch_uncovered),
      .p0_valid       (p0_valid),
      .p0_pc          (p0_pc),
      .p0_guess_end_rel(p0_guess_end_rel),
      .p0_guess_taken (p0_guess_taken),
      .p1_valid       (p1_valid),
      .enq_fault      (enq_fault),
      .tail_ptr       (tail_ptr),
      .p2_valid       (p2_valid),
      .p2_ptr         (p2_ptr),
      .p2_start       (p2_start),
      .p2_end_rel     (p2_end_rel),
      .p2_taken       (p2_taken),
      .dm_req_valid   (dm_req_valid),
      .dm_req_ready   (dm_req_ready),
      .dm_req_win     (dm_req_win),
      .dm_req_two     (dm_req_two),
      .dm_kill        (dm_kill),
      .fb_push        (fb_push),
      .fb_space       (fb_space),
      .fb_ptr         (fb_ptr),
      .fb_win         (fb_win),
      .fb_two         (fb_two),
      .fb_stream      (fb_stream),
      .fb_start       (fb_start),
      .fb_end_rel     (fb_end_rel),
      .fb_brk         (fb_brk),
      .fb_taken       (),
      .fb_last        (fb_last),
      .fb_drop        (fb_drop),
      .fb_fault       (fb_fault),
      .fb_bypass      (fb_bypass),
      .fb_shift       (fb_shift),
      .bv_valid       (bv_valid),
      .bv_drop        (bv_drop),
      .d4_valid       (d4_valid),
      .d4_uop         (d4_uop),
      .d4_pc          (d4_pc),
      .d4_ptr         (d4_ptr),
      .d4_ready       (d4_ready),
      .dec_pd_valid   (1'b0),
      .dec_pd_ptr     ({PTR_W{1'b0}}),
      .dec_pd_rel     ({`BR_REL_W{1'b0}}),
      .dec_pd_end_rel ({`BR_REL_W{1'b0}}),
      .dec_pd_target  ({VA_W{1'b0}}),
      .pd_valid       (pd_valid),
      .pd_ptr         (pd_ptr),
      .pd_rel         (pd_rel),
      .pd_end_rel     (pd_end_rel),
      .pd_target      (pd_target),
      .ul_valid       (ul_valid),
      .ul_pc          (ul_pc),
      .ul_ready       (ul_ready),
      .ul_hit         (ul_hit),
      .ul_vb          (ul_vb),
      .ud_valid       (ud_valid),
      .ud_pc          (ud_pc),
      .ud_count       (ud_count),
      .ud_uop         (ud_uop),
      .ud_ready       (ud_ready),
      .ud_flush       (ud_flush),
      .m_uop_valid    (m_uop_valid),
      .m_uop_data     (m_uop_data),
      .m_uop_ftq      (m_uop_ftq),
      .m_uop_pc       (m_uop_pc),
      .m_uop_ready    (m_uop_ready),
      .iq_empty       (iq_empty),
      .cnt_uops_dec   (cnt_uops_dec),
      .cnt_uops_uoc   (cnt_uops_uoc),
      .cnt_early_wake (cnt_early_wake),
      .cnt_empty      (cnt_empty)
  );

  // Bound to br_ifu in the full testbench
  br_sel_checker u_br_sel_checker (
      .clk            (dut.clk),
      .rst            (dut.rst),
      .lm_valid       (dut.lm_valid),
      .lm_ptr         (dut.lm_ptr),
      .lm_pc          (dut.lm_pc),
      .sq_valid       (dut.sq_valid),
      .sq_backend     (dut.sq_backend),
      .sq_ptr         (dut.sq_ptr),
      .sq_rel         (dut.sq_rel),
      .sq_keep        (dut.sq_keep),
      .probe_ptr      (dut.probe_ptr),
      .pr_valid       (dut.pr_valid),
      .pr_ptr         (dut.pr_ptr),
      .pr_present     (dut.pr_present),
      .pr_uncovered_pc(dut.pr_uncovered_pc),
      .enq_valid      (enq_valid),
      .enq_ready      (enq_ready),
      .enq_start      (enq_start),
      .enq_end_rel    (enq_end_rel),
      .enq_taken      (enq_taken),
      .tail_ptr       (dut.tail_ptr),
      .fetch_valid    (dut.fetch_valid),
      .fetch_ptr      (dut.fetch_ptr),
      .fetch_start    (dut.fetch_start),
      .fetch_end_rel  (dut.fetch_end_rel),
      .fetch_present  (dut.fetch_present),
      .fetch_uncovered(dut.fetch_uncovered),
      .fetch_adv      (dut.fetch_adv),
      .dm_req_valid   (dut.dm_req_valid),
      .dm_req_ready   (dut.dm_req_ready),
      .dm_kill        (dut.dm_kill),
      .fb_push        (dut.fb_push),
      .fb_space       (dut.dec_space),
      .fb_ptr         (dut.fb_ptr),
      .fb_win         (dut.fb_win),
      .fb_two         (dut.fb_two),
      .fb_stream      (dut.fb_stream),
      .fb_start       (dut.fb_start),
      .fb_end_rel     (dut.fb_end_rel),
      .fb_last        (dut.fb_last),
      .fb_drop        (dut.fb_drop),
      .bypass_pending (dut.u_dispatch.bypass_pending_reg),
      .bypass_drop    (dut.u_dispatch.bypass_drop),
      .fb_bypass      (dut.fb_bypass),
      .fb_shift       (dut.fb_shift),
      .bv_valid       (dut.bv_valid),
      .bv_drop        (dut.bv_drop),
      .p2_valid       (dut.p2_valid),
      .p2_ptr         (dut.p2_ptr),
      .p2_end_rel     (dut.p2_end_rel),
      .p2_taken       (dut.p2_taken),
      .fb_brk         (dut.fb_brk),
      .sq_src         (dut.sq_src),
      .d4_ready       (dut.d4_ready),
      .u4_ready       (dut.u4_ready),
      .u3_head_valid  (dut.u3_valid[0]),
      .u3_ready       (dut.u3_ready),
      .u4_valid       (dut.u4_valid),
      .u4_count       (dut.u_u4.count_reg),
      .u4_head_ptr    (dut.u4_ptr[`BR_FTQ_PTR_W-1:0]),
      .u4_head_pc     (dut.u4_pc[`BR_VA_W-1:0]),
      .dec_write      (dut.u_merge.dec_write),
      .uoc_write      (dut.u_merge.uoc_write),
      .wr_head_ptr    (dut.wr_ptr[`BR_FTQ_PTR_W-1:0]),
      .wr_head_pc     (dut.wr_pc[`BR_VA_W-1:0]),
      .wr_count       (dut.wr_count),
      .wr_uop         (dut.wr_uop),
      .wr_pc          (dut.wr_pc),
      .wr_ptr         (dut.wr_ptr),
      .expect_done    (dut.u_merge.expect_done_reg),
      .d4_head_valid  (dut.d4_valid[0]),
      .u4_head_valid  (dut.u4_valid[0]),
      .dec_open       (dut.u_merge.dec_open),
      .dec_select     (dut.u_merge.dec_select),
      .expect_ptr     (dut.u_merge.expect_ptr_reg),
      .expect_pc      (dut.u_merge.expect_pc_reg)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Pointer helpers, written from the pointer rules
  function automatic logic [PTR_W-1:0] p_inc(input logic [PTR_W-1:0] a);
    if (int'(a[IDX_W-1:0]) == FTQ_DEPTH - 1) return {~a[PTR_W-1], {IDX_W{1'b0}}};
    return a + 1'b1;
  endfunction

  function automatic bit p_older(input logic [PTR_W-1:0] a, input logic [PTR_W-1:0] b);
    if (a[PTR_W-1] == b[PTR_W-1]) return a[IDX_W-1:0] < b[IDX_W-1:0];
    return a[IDX_W-1:0] > b[IDX_W-1:0];
  endfunction

  function automatic int p_dist(input logic [PTR_W-1:0] from, input logic [PTR_W-1:0] to);
    int d = int'(to[IDX_W-1:0]) - int'(from[IDX_W-1:0]);
    if (from[PTR_W-1] != to[PTR_W-1]) d += FTQ_DEPTH;
    return d;
  endfunction

  function automatic int start_rel(input logic [VA_W-1:0] start);
    return int'(start[4:1]);
  endfunction

  // Instructions are 32 bits on a 4-byte grid, so a sequential block that
  // starts inside one has its first instruction one halfword later
  function automatic int first_rel(input logic [VA_W-1:0] start, input bit phase);
    int s = start_rel(start);
    return s + ((s % 2 != int'(phase)) ? 1 : 0);
  endfunction

  function automatic int last_win(input int end_rel);
    return (end_rel - 1) / 16;
  endfunction

  function automatic logic [VA_W-1:0] win_base(input logic [VA_W-1:0] start);
    return {start[VA_W-1:5], 5'b0};
  endfunction

  // Micro-ops of the instruction at pc: one, or two parts when cracked
  function automatic int uop_parts(input logic [VA_W-1:0] pc);
    return ((pc[5:2] ^ pc[9:6]) % 3 == 0) ? 2 : 1;
  endfunction

  // Every instruction is a jal, so a predicted-taken end is never stale
  function automatic logic [UOP_W-1:0] make_uop(input logic [VA_W-1:0] pc, input int part,
                                                input int parts);
    logic [UOP_W-1:0] u = '0;
    u[`BR_UOP_LAST] = (part == parts - 1);
    u[`BR_UOP_KIND] = (parts > 1) ? `BR_KIND_CRACK : `BR_KIND_SINGLE;
    u[`BR_UOP_PART] = part[1:0];
    u[`BR_UOP_INSN] = {pc[31:7], 7'b1101111};
    return u;
  endfunction

  // Models
  typedef struct {
    logic [VA_W-1:0] start;
    bit phase;
    int end_rel;
    bit brk;
    logic [1:0] fault;
    bit stream;
    // Its end was set by a back-end redirect or a predecode correction, so
    // the block is past P3 and no override names it
    bit resolved;
    int widx;
    bit reported;
    // Probed with the cache on: the plan may give code to the cache
    bit planned;
    bit present;
    logic [VA_W-1:0] uncovered;
    logic [VA_W-1:0] dec_from;
    logic [VA_W-1:0] read_start;
    // The probe's lookup at this squash target missed in its P0
    bit start_missed;
    // A bypass read decoded the block from this PC before the probe
    // reported it
    bit bypass_check;
    logic [VA_W-1:0] bypass_from;
  } block_t;

  typedef struct {
    logic [PTR_W-1:0] ptr;
    logic [VA_W-1:0] pc;
    logic [UOP_W-1:0] uop;
    int rel;
    int frel;
    int ready_cycle;
    int batch;
  } uop_t;

  // A read as the decoder sees it: instructions from `from` up to the block
  // end, in the windows read, with rel counted from the window of `base`
  typedef struct {
    logic [PTR_W-1:0] ptr;
    logic [VA_W-1:0] from;
    logic [VA_W-1:0] base;
    logic [VA_W-1:0] block_base;
    int end_rel;
    logic [`BR_WADDR_W-1:0] win;
    int nwin;
    int limit;
    bit drop;
    int batch;
  } desc_t;

  typedef struct {
    logic [`BR_WADDR_W-1:0] win;
    bit two;
    int due;
  } read_t;

  typedef struct {
    logic [VA_W-1:0] pc;
    int count;
    logic [LANES*UOP_W-1:0] uops;
    int due;
  } line_t;

  block_t ftq[FTQ_DEPTH];
  logic [PTR_W-1:0] m_tail, m_fetch, m_commit, m_final, m_probe;
  bit stream_pending;

  uop_t expect_q[$];
  uop_t d4_pending[$];
  desc_t desc_q[$];
  read_t read_q[$];
  line_t uoc_pipe[$];
  int responses_ready;
  int d4_group;
  // Reads pushed into an empty fetch buffer start a new batch, and a D4
  // group never mixes batches, as D1 only joins reads it holds together
  int fb_batch;

  // Probe chain: the next PC of the stream's line chain, and whether the
  // chain has missed
  logic [VA_W-1:0] chain_pc;
  bit chain_missed;
  bit chain_restart;

  // Lines the testbench evicts behind the probe's back, and when
  int evicted[logic [VA_W-1:0]];
  logic [VA_W-1:0] evict_next[$];
  logic [VA_W-1:0] probed_lines[$];
  int uoc_epoch;

  // Predictor model
  bit npc_on;
  bit p0_has;
  logic [VA_W-1:0] p0_pc_m;
  bit p0_phase_m;
  bit p1_has;
  block_t p1_blk;
  // Fault tag of the current stream, set at each squash target as in the FTQ
  logic [1:0] stream_fault_m;
  // P2 register of the enqueue
  bit p2_has;
  logic [PTR_W-1:0] p2_ptr_m;
  block_t p2_blk;
  // Squash of the cycle before, and whether it restarted the probe
  bit squash_prev;
  // An override chosen for the block in its P2 cycle comes a cycle later
  bit override_wait;
  logic [PTR_W-1:0] override_wait_ptr;
  bit squash_cut;
  bit cut_pending;
  bit start_miss_next;


  // Bypass descriptor waiting for its verdict
  typedef struct {
    bit valid;
    bit enq_ok;
    logic [PTR_W-1:0] ptr;
    logic [`BR_WADDR_W-1:0] win;
    bit two;
    bit stream;
    logic [VA_W-1:0] start;
    logic [1:0] fault;
  } bypass_t;
  bypass_t bypass_wait;

  // Pairing of requests and descriptors
  bit req_unpaired;
  bit req_unpaired_before;
  bit rst_prev;
  logic [`BR_WADDR_W-1:0] unpaired_win;
  bit unpaired_two;

  // Output history
  logic [LANES-1:0] prev_valid;
  logic [LANES*UOP_W-1:0] prev_data;
  logic [LANES*VA_W-1:0] prev_pc;
  bit prev_stalled;
  bit prev_backend;
  bit prev_empty_event;
  logic [3:0] prev_dec_written;
  int last_delivery;
  bit have_last;
  logic [PTR_W-1:0] last_ptr;
  int last_rel;

  // Knobs
  int p0_rate;
  int ready_rate;
  int dm_ready_rate;
  int be_rate;
  // Share of the chances to empty the block at the fetch pointer
  int empty_rate;
  // Share of the random targets at the start of a page's last window
  int page_end_pct;
  int fe_rate;
  int final_rate;
  int d4_rate;
  int probe_rate;
  int evict_rate;
  int toggle_rate;
  // Enable bit seen by the probe result on pr_*
  bit pr_planned;
  bit hold_ready_until_full;
  bit draining;
  bit cache_on;

  // Coverage of the interesting cases
  int
      n_bypass,
      n_drop,
      n_skip,
      n_three,
      n_page_split,
      n_full_beats,
      n_backend,
      n_frontend,
      n_cut_uops;
  int n_uops;
  int n_queue_cuts;
  int n_wakes, n_early, n_late, n_rewinds, n_second_window, n_uoc_uops, n_present;
  int n_toggles, n_toggles_squash;
  int n_emptied;

  function automatic bit ftq_full();
    return p_dist(m_commit, m_tail) >= FTQ_DEPTH;
  endfunction

  function automatic logic [VA_W-1:0] random_target();
    int r;
    logic [VA_W-1:0] t;
    if (page_end_pct > 0 && $urandom_range(0, 99) < page_end_pct)
      return 48'h0000_8000_0FE0 + 48'($urandom_range(0, 15) * 4096);
    r = $urandom_range(0, 99);
    if (r < 50) t = RESET_VECTOR + 48'($urandom_range(0, 32767) * 4);
    else if (r < 80)
      t = 48'h0000_8000_0FC0 + 48'($urandom_range(0, 15) * 4) + 48'($urandom_range(0, 15) * 4096);
    else if (r < 95) t = 48'h0000_9000_0000 + 48'($urandom_range(0, 511) * 4);
    else t = 48'h7FFF_FFFF_FF80 + 48'($urandom_range(0, 23) * 4);
    return t + 48'($urandom_range(0, 1) * 2);
  endfunction

  // Block the predictor makes at start. Its ends lie on instruction ends,
  // except the size limit, which may split an instruction.
  function automatic block_t make_block(input logic [VA_W-1:0] start, input bit phase);
    block_t b;
    int f = first_rel(start, phase);
    int r = $urandom_range(0, 99);
    b.start = start;
    b.phase = phase;
    if (r < 8 && phase && f <= 31) begin
      b.end_rel = 33;
      b.brk = 1'b1;
    end else if (r < 40 || f + 2 > 32) begin
      b.end_rel = 32;
      b.brk = !phase && ($urandom_range(0, 3) == 0);
    end else begin
      b.end_rel = f + 2 + 2 * $urandom_range(0, (32 - f - 2) / 2);
      b.brk = ($urandom_range(0, 99) < 35);
    end
    b.fault = stream_fault_m;
    b.stream = 1'b0;
    b.resolved = 1'b0;
    b.widx = 0;
    b.reported = 1'b0;
    b.planned = 1'b0;
    b.present = 1'b0;
    b.uncovered = start;
    b.dec_from = start;
    b.read_start = start;
    b.start_missed = 1'b0;
    b.bypass_check = 1'b0;
    b.bypass_from = start;
    return b;
  endfunction

  function automatic logic [VA_W-1:0] next_start(input block_t b);
    if (b.brk) return random_target();
    return win_base(b.start) + 48'(b.end_rel * 2);
  endfunction

  function automatic logic [VA_W-1:0] block_end_pc(input block_t b);
    return win_base(b.start) + 48'(b.end_rel * 2);
  endfunction

  // Micro-op cache contents: a line at every instruction start of the hot
  // regions, most of them resident, minus the ones evicted lately
  function automatic int line_pct(input logic [VA_W-1:0] e);
    if (e[47:12] == 36'h0_0009_0000) return 95;
    if (e[47:16] == 32'h0000_8000) return 80;
    if (e[47:20] == 28'h000_0800) return 45;
    return 0;
  endfunction

  // The lookup finds a line whatever the enable bit, and the probe sees one
  // only with the cache on, as br_pfe gates its hits
  function automatic bit line_held(input logic [VA_W-1:0] e);
    int h;
    if (evicted.exists(e) && cycle - evicted[e] < 400) return 1'b0;
    h = int'((e[31:1] * 32'h9E37_79B1) >> 7) % 100;
    return h < line_pct(e);
  endfunction

  function automatic bit line_resident(input logic [VA_W-1:0] e);
    return cache_on && line_held(e);
  endfunction

  // Instructions in the line at e: 32 bytes or 8 micro-ops
  function automatic int line_insns(input logic [VA_W-1:0] e);
    int n = 0;
    int u = 0;
    while (n < 8 && u + uop_parts(
        e + 48'(4 * n)
    ) <= LANES) begin
      u += uop_parts(e + 48'(4 * n));
      n++;
    end
    return n;
  endfunction

  // Probe result of block b, walking the chain as br_pfe does
  task automatic probe_block(inout block_t b, input bit stream);
    logic [VA_W-1:0] end_pc = block_end_pc(b);
    if (stream || chain_restart) begin
      chain_pc = b.start;
      chain_missed = !cache_on || b.start_missed;
      chain_restart = 1'b0;
    end
    b.reported = 1'b1;
    b.planned = cache_on;
    if (chain_missed) begin
      b.present   = 1'b0;
      b.uncovered = b.start;
    end else begin
      while (chain_pc < end_pc && line_resident(
          chain_pc
      )) begin
        probed_lines.push_back(chain_pc);
        if (probed_lines.size() > 16) void'(probed_lines.pop_front());
        chain_pc += 48'(4 * line_insns(chain_pc));
      end
      chain_missed = chain_pc < end_pc;
      b.present = !chain_missed;
      b.uncovered = chain_pc;
      if (b.present) n_present++;
    end
    if (b.brk) chain_restart = 1'b1;
  endtask

  // Expected micro-ops of a block
  task automatic block_uops(input logic [PTR_W-1:0] ptr, input logic [VA_W-1:0] start,
                            input bit phase, input int end_rel, input int due, ref uop_t q[$]);
    for (int r = first_rel(start, phase); r < end_rel; r += 2) begin
      logic [VA_W-1:0] pc = win_base(start) + 48'(r * 2);
      int parts = uop_parts(pc);
      for (int p = 0; p < parts; p++) begin
        uop_t u;
        u.ptr = ptr;
        u.pc = pc;
        u.uop = make_uop(pc, p, parts);
        u.rel = r;
        u.frel = r;
        u.ready_cycle = due;
        q.push_back(u);
      end
    end
  endtask

  // Micro-ops the decoder makes from one read
  task automatic desc_uops(input desc_t d, input int due, ref uop_t q[$]);
    logic [VA_W-1:0] end_pc = d.block_base + 48'(d.end_rel * 2);
    for (logic [VA_W-1:0] pc = d.from; pc < end_pc; pc += 4) begin
      int w = int'(pc[VA_W-1:5] - d.win);
      int frel = int'((pc - d.base) >> 1);
      if (w >= 0 && w < d.nwin && frel < d.limit) begin
        int parts = uop_parts(pc);
        for (int p = 0; p < parts; p++) begin
          uop_t u;
          u.ptr = d.ptr;
          u.pc = pc;
          u.uop = make_uop(pc, p, parts);
          u.rel = int'((pc - d.block_base) >> 1);
          u.frel = frel;
          u.ready_cycle = due;
          u.batch = d.batch;
          q.push_back(u);
        end
      end
    end
  endtask

  // Work at (ptr, rel) is removed by a squash at (sp, sr) with keep
  function automatic bit squashed(input logic [PTR_W-1:0] ptr, input int rel,
                                  input logic [PTR_W-1:0] sp, input int sr, input bit keep);
    if (ptr == sp) return (rel > sr) || (rel == sr && !keep);
    return p_older(sp, ptr);
  endfunction

  task automatic model_reset();
    m_tail = '0;
    m_fetch = '0;
    m_commit = '0;
    m_final = '0;
    m_probe = '0;
    stream_pending = 1'b1;
    expect_q.delete();
    d4_pending.delete();
    desc_q.delete();
    read_q.delete();
    uoc_pipe.delete();
    responses_ready = 0;
    d4_group = 1;
    fb_batch = 0;
    p0_has = 1'b1;
    p0_pc_m = RESET_VECTOR;
    p0_phase_m = 1'b0;
    p1_has = 1'b0;
    p2_has = 1'b0;
    stream_fault_m = 2'd0;
    squash_prev = 1'b0;
    override_wait = 1'b0;
    squash_cut = 1'b0;
    cut_pending = 1'b0;
    start_miss_next = 1'b0;
    bypass_wait.valid = 1'b0;
    req_unpaired = 1'b0;
    prev_valid = '0;
    prev_stalled = 1'b0;
    prev_backend = 1'b0;
    prev_empty_event = 1'b0;
    prev_dec_written = 4'd0;
    have_last = 1'b0;
    last_delivery = cycle;
    chain_restart = 1'b1;
    chain_missed = 1'b0;
  endtask

  // Drive every DUT input from the model state for the next cycle
  bit rst_next;
  bit sq_next;
  logic [PTR_W-1:0] sq_ptr_n;
  int sq_rel_n;
  bit sq_keep_n, sq_backend_n, sq_taken_n;
  logic [1:0] sq_src_n;
  logic [VA_W-1:0] sq_target_n;
  int sq_new_end;
  bit sq_new_brk;
  bit enq_next;
  block_t probed_blk;

  task automatic drive_inputs();
    block_t fb;
    int nd;
    fb = ftq[m_fetch[IDX_W-1:0]];
    fetch_valid <= !rst_next && (m_fetch != m_tail);
    fetch_ptr <= m_fetch;
    fetch_start <= fb.start;
    fetch_end_rel <= 6'(fb.end_rel);
    fetch_brk <= fb.brk;
    fetch_fault <= fb.fault;
    fetch_present <= fb.present;
    fetch_uncovered <= fb.uncovered;
    final_ptr <= m_final;
    tail_ptr <= m_tail;
    probe_ptr <= m_probe;
    enq_next = !rst_next && p1_has && !sq_next;
    enq_valid <= enq_next;
    enq_ready <= !ftq_full();
    enq_start <= p1_blk.start;
    enq_end_rel <= 6'(p1_blk.end_rel);
    enq_taken <= p1_blk.brk;
    enq_fault <= stream_fault_m;
    // P0 is offered in a squash cycle too, and the squash then kills it
    p0_valid <= !rst_next && p0_has && !(p1_has && ftq_full());
    p0_pc <= p0_pc_m;
    // The micro-BTB guess only fills the provisional fields of a bypass read
    p0_guess_end_rel <= 6'($urandom_range(1, 34));
    p0_guess_taken <= 1'($urandom_range(0, 1));
    p1_valid <= !rst_next && p1_has;
    p2_valid <= !rst_next && p2_has;
    p2_ptr <= p2_ptr_m;
    p2_start <= p2_blk.start;
    p2_end_rel <= 6'(p2_blk.end_rel);
    p2_taken <= p2_blk.brk;
    start_miss <= !rst_next && start_miss_next;
    dm_req_ready <= ($urandom_range(0, 99) < dm_ready_rate);
    fb_space <= 4'(FB_SLOTS - desc_q.size());
    sq_valid <= !rst_next && sq_next;
    sq_ptr <= sq_ptr_n;
    sq_rel <= 6'(sq_rel_n);
    sq_keep <= sq_keep_n;
    sq_backend <= sq_backend_n;
    sq_src <= sq_src_n;
    sq_taken <= sq_taken_n;
    sq_target <= sq_target_n;
    iq_empty <= ($urandom_range(0, 1) == 0);
    // The enable bit flips under traffic, also with a squash on the bus
    if (toggle_rate > 0 && !draining && ($urandom_range(0, 9999) < toggle_rate ||
                                         (sq_next && $urandom_range(0, 3) == 0))) begin
      cache_on = !cache_on;
      n_toggles++;
      if (sq_next) n_toggles_squash++;
    end

    // Probe: the block at the probe pointer once it is stored
    pr_valid <= 1'b0;
    if (!rst_next && !sq_next && $urandom_range(0, 99) < probe_rate && m_probe != m_tail) begin
      probed_blk = ftq[m_probe[IDX_W-1:0]];
      probe_block(probed_blk, probed_blk.stream);
      pr_valid <= 1'b1;
    end
    pr_ptr <= m_probe;
    pr_present <= probed_blk.present;
    pr_planned <= probed_blk.planned;
    pr_uncovered_pc <= probed_blk.uncovered;

    // Micro-op cache: U1 room and the U3 line
    ul_ready <= !rst_next && uoc_pipe.size() < 3 && ($urandom_range(0, 99) < 90);
    if (uoc_pipe.size() > 0 && uoc_pipe[0].due <= cycle + 1) begin
      ud_valid <= 1'b1;
      ud_pc <= uoc_pipe[0].pc;
      ud_count <= 4'(uoc_pipe[0].count);
      ud_uop <= uoc_pipe[0].uops;
    end else begin
      ud_valid <= 1'b0;
    end

    // D4 presents ready micro-ops from the head
    nd = 0;
    while (nd < d4_group && nd < d4_pending.size() && d4_pending[nd].ready_cycle <= cycle &&
           d4_pending[nd].batch == d4_pending[0].batch)
      nd++;
    for (int k = 0; k < DEC_LANES; k++) begin
      if (k < nd) begin
        d4_valid[k] <= 1'b1;
        d4_uop[k*UOP_W+:UOP_W] <= d4_pending[k].uop;
        d4_pc[k*VA_W+:VA_W] <= d4_pending[k].pc;
        d4_ptr[k*PTR_W+:PTR_W] <= d4_pending[k].ptr;
      end else begin
        d4_valid[k] <= 1'b0;
        d4_uop[k*UOP_W+:UOP_W] <= '0;
        d4_pc[k*VA_W+:VA_W] <= '0;
        d4_ptr[k*PTR_W+:PTR_W] <= '0;
      end
    end

    if (hold_ready_until_full && !draining)
      m_uop_ready <= (m_uop_valid == 8'hFF) || ($urandom_range(0, 99) < 3);
    else m_uop_ready <= ($urandom_range(0, 99) < ready_rate);
  endtask

  // U1 hit and VB, combinational on the lookup PC
  always @(ul_pc, ul_valid, uoc_epoch) begin
    ul_hit = ul_valid && line_held(ul_pc);
    ul_vb  = 5'(2 * line_insns(ul_pc));
  end

  // Evictions land between clock edges, so a lookup never races them
  always @(negedge clk) begin
    while (evict_next.size() > 0) evicted[evict_next.pop_front()] = cycle;
    uoc_epoch++;
  end

  // Checks of one read against the block it names, and the read as the
  // decoder sees it. A bypass read carries provisional end fields, which
  // are not checked, and its plan may be reported by the probe later.
  task automatic check_read(input logic [PTR_W-1:0] ptr, input logic [`BR_WADDR_W-1:0] win,
                            input bit two_in, input bit stream, input logic [VA_W-1:0] start,
                            input logic [`BR_REL_W-1:0] end_rel, input bit brk, input bit last_in,
                            input logic [1:0] fault, input bit bypass, output desc_t d,
                            output bit ok);
    block_t b = ftq[ptr[IDX_W-1:0]];
    int last = last_win(b.end_rel);
    int shift;
    bit page_end;
    bit two;
    ok = 1'b1;
    // A stream starts at the block's first uncovered PC once the probe
    // has reported the block. A block probed with the cache off is
    // uncovered from its start, or from where the chain of a block
    // planned before the bit was cleared ends. A bypass read starts a
    // stream at the block's start before the report, which must agree.
    if (stream) begin
      check(b.widx == 0, "stream only on a block's first read");
      if (bypass && !b.reported) begin
        check(start == b.start, "bypass stream from the block's start");
        b.bypass_check = 1'b1;
        b.bypass_from  = start;
      end else begin
        check(b.reported && !b.present && start == b.uncovered, $sformatf(
              "stream starts at the first uncovered PC %h, not %h", b.uncovered, start));
      end
      if (b.planned && (start != b.start || !b.stream)) n_wakes++;
      b.dec_from = start;
      b.read_start = start;
      b.widx = int'(start[VA_W-1:5] - b.start[VA_W-1:5]);
      if (b.widx == 1) n_second_window++;
    end else if (b.widx == 0) begin
      check(start == b.start, "a continued block is read from its start");
      b.read_start = start;
      b.dec_from   = win_base(b.start) + 48'(2 * first_rel(b.start, b.phase));
    end else begin
      check(start == b.read_start, "later reads keep the first read's start");
    end
    shift = int'(start[VA_W-1:5] - b.start[VA_W-1:5]);
    page_end = &(b.start[11:5] + 7'(b.widx));
    // The bypass read always takes the second window when the page allows
    two = bypass ? !page_end : (b.widx < last) && !page_end;
    if (bypass) check(fault == b.fault, "bypass descriptor carries the stream fault");
    else
      check(int'(end_rel) == b.end_rel - 16 * shift && brk == b.brk && fault == b.fault,
            "descriptor carries the block fields");
    check(b.widx <= last, "no window read twice");
    check(win == b.start[VA_W-1:5] + 43'(b.widx), $sformatf("read in order: window %h", win));
    check(two_in == two, "two windows when needed and in one page");
    if (!bypass) check(last_in == (b.widx + 1 + int'(two) > last), "last read flagged");
    if (b.widx < last && page_end) n_page_split++;
    if (last == 2 && b.widx == 0) n_three++;
    d = '{ptr: ptr, from : b.dec_from, base: win_base(start), block_base: win_base(b.start),
          end_rel: b.end_rel, win: win, nwin: 1 + int'(two), limit: 64, drop: 1'b0, batch: 0};
    b.widx += 1 + int'(two);
    ftq[ptr[IDX_W-1:0]] = b;
  endtask

  // One clock edge of every model
  task automatic step();
    bit enq_fire;
    bit req_fire;
    logic [PTR_W-1:0] enq_ptr;
    enq_fire = enq_valid && enq_ready;
    req_fire = dm_req_valid && dm_req_ready;
    enq_ptr  = m_tail;

    // Reset behaviour, once the DUT has seen one reset edge
    if (rst && !rst_prev) return;
    if (rst) begin
      check(m_uop_valid == '0, "no lane valid in reset");
      check(!d4_ready && !ul_valid && !ud_ready, "no ready or lookup in reset");
      check(!fb_push && !dm_req_valid && !fetch_adv && !lm_valid, "no request in reset");
      return;
    end

    // Every predicted-taken end is a jal's and every not-taken override
    // keeps an instruction end, so the cache path never finds a stale end
    check(!pd_valid, $sformatf("no predecode correction from the cache path, block %h rel %0d",
                               pd_ptr, pd_rel));

    // Output checks
    for (int k = 1; k < LANES; k++)
      if (m_uop_valid[k]) check(m_uop_valid[k-1], "lanes fill from lane 0");
    if (prev_backend) check(m_uop_valid == '0, "lanes withdrawn after a back-end squash");
    if (prev_stalled && !prev_backend) begin
      for (int k = 0; k < LANES; k++) begin
        if (prev_valid[k]) begin
          check(
              m_uop_valid[k] && m_uop_data[k*UOP_W+:UOP_W] == prev_data[k*UOP_W+:UOP_W] &&
                    m_uop_pc[k*VA_W+:VA_W] == prev_pc[k*VA_W+:VA_W],
              "lane stable while not ready");
        end
      end
    end
    for (int k = 0; k < LANES; k++) begin
      if (m_uop_valid[k] && k < expect_q.size())
        check(p_dist(expect_q[k].ptr, final_ptr) >= 1, "offered lane older than final_ptr");
    end
    // Counter events leave from registers, a cycle after the cycle they count
    check(cnt_empty == prev_empty_event, "empty-cycle event");
    check(cnt_uops_dec == prev_dec_written, "decoder micro-op count");
    check(!(prev_dec_written != 0 && cnt_uops_uoc != 0), "one source written per cycle");
    n_uoc_uops += int'(cnt_uops_uoc);
    if (cnt_early_wake) n_early++;

    if (dut.u_uopq.cut_valid && dut.u_uopq.kept_count != dut.u_uopq.count_reg) n_queue_cuts++;

    // Delivery, compared on every bit but the line offset
    if (m_uop_ready && m_uop_valid[0] && !(sq_valid && sq_backend)) begin
      if (m_uop_valid == 8'hFF) n_full_beats++;
      for (int k = 0; k < LANES; k++) begin
        if (m_uop_valid[k]) begin
          if (expect_q.size() == 0) check(1'b0, "delivery with nothing expected");
          else begin
            uop_t e = expect_q.pop_front();
            check(
                m_uop_ftq[k*IDX_W+:IDX_W] == e.ptr[IDX_W-1:0] && m_uop_pc[k*VA_W+:VA_W] == e.pc &&
                      (m_uop_data[k*UOP_W+:UOP_W] & `BR_UOP_CMP_MASK) == e.uop,
                $sformatf(
                "lane %0d delivers %h/%h, expected %h/%h",
                k,
                m_uop_ftq[k*IDX_W+:IDX_W],
                m_uop_pc[k*VA_W+:VA_W],
                e.ptr,
                e.pc
                ));
            have_last = 1'b1;
            last_ptr  = e.ptr;
            last_rel  = e.rel;
            n_uops++;
          end
        end
      end
      last_delivery = cycle;
    end
    prev_valid = m_uop_valid;
    prev_data = m_uop_data;
    prev_pc = m_uop_pc;
    prev_stalled = m_uop_valid[0] && !m_uop_ready;
    prev_backend = sq_valid && sq_backend;
    prev_empty_event = !m_uop_valid[0] && iq_empty;
    prev_dec_written = (d4_valid[0] && d4_ready) ? 4'($countones(d4_valid)) : 4'd0;

    // D4 hand-over
    if (d4_valid[0] && d4_ready) begin
      int n = $countones(d4_valid);
      for (int k = 0; k < n; k++) void'(d4_pending.pop_front());
      d4_group = $urandom_range(1, DEC_LANES);
    end

    // Micro-op cache: U3 hand-over, flush, then the U1 lookup
    if (ud_valid && ud_ready) void'(uoc_pipe.pop_front());
    if (ud_flush) uoc_pipe.delete();
    if (ul_valid && ul_ready && ul_hit) begin
      line_t l;
      int n = line_insns(ul_pc);
      int lane = 0;
      l.pc   = ul_pc;
      l.uops = '0;
      l.due  = cycle + 2;
      for (int i = 0; i < n; i++) begin
        logic [VA_W-1:0] pc = ul_pc + 48'(4 * i);
        int parts = uop_parts(pc);
        for (int p = 0; p < parts; p++) begin
          logic [UOP_W-1:0] u = make_uop(pc, p, parts);
          u[`BR_UOP_LOFF] = 4'(2 * i);
          l.uops[lane*UOP_W+:UOP_W] = u;
          lane++;
        end
      end
      l.count = lane;
      uoc_pipe.push_back(l);
    end

    // Enqueue from P1, and the predictor's P2 register of it
    p2_has = enq_fire;
    if (enq_fire) begin
      block_t b = p1_blk;
      b.stream = stream_pending;
      b.widx = 0;
      ftq[m_tail[IDX_W-1:0]] = b;
      stream_pending = b.brk;
      block_uops(m_tail, b.start, b.phase, b.end_rel, 0, expect_q);
      p2_ptr_m = m_tail;
      p2_blk = b;
      m_tail = p_inc(m_tail);
    end

    // Probe result, the enqueued block included
    if (pr_valid) begin
      block_t b = ftq[pr_ptr[IDX_W-1:0]];
      check(pr_ptr == m_probe, "probe model in step");
      b.reported = 1'b1;
      b.planned = pr_planned;
      b.present = pr_present;
      b.uncovered = pr_uncovered_pc;
      if (b.bypass_check)
        check(!b.present && b.uncovered == b.bypass_from, $sformatf(
              "probe agrees with the bypass read from %h, reports %h", b.bypass_from, b.uncovered));
      b.bypass_check = 1'b0;
      ftq[pr_ptr[IDX_W-1:0]] = b;
      m_probe = p_inc(m_probe);
    end

    // Verdict on the bypass read pushed in the cycle before. It keeps the
    // read when the block was enqueued behind it and the plan held, and the
    // read is then checked like any other.
    check(bv_valid == bypass_wait.valid, "verdict one cycle after a bypass push");
    if (bv_valid && bypass_wait.valid) begin
      bypass_t w = bypass_wait;
      bit kept = !bv_drop && p2_valid;
      if (kept) begin
        check(w.enq_ok && p2_ptr == w.ptr, "bypass read kept only for the block enqueued with it");
        check(desc_q.size() > 0 && desc_q[$].ptr == w.ptr, "bypass descriptor still held");
        if (desc_q.size() > 0) begin
          desc_t d = desc_q[$];
          bit ok;
          check_read(w.ptr, w.win, w.two, w.stream, w.start, 6'd0, 1'b0, 1'b0, w.fault, 1'b1, d, ok);
          if (ok) begin
            d.drop = desc_q[$].drop;
            d.limit = desc_q[$].limit;
            d.batch = desc_q[$].batch;
            desc_q[$] = d;
          end
        end
        n_bypass++;
      end else begin
        n_drop++;
        if (desc_q.size() > 0 && desc_q[$].ptr == w.ptr) desc_q[$].drop = 1'b1;
      end
    end
    bypass_wait.valid = 1'b0;

    // The decoder's squash, in the decoder's own rel. It comes a cycle after
    // the bus and removes only what the decoder held before this cycle's push.
    if (dsq_valid) apply_decoder_squash();

    // Requests and descriptors
    req_unpaired_before = req_unpaired;
    if (dm_kill) check(!req_fire && !fb_push, "nothing issued with dm_kill");
    if (fb_push) begin
      bit bypass = req_unpaired;
      logic [`BR_WADDR_W-1:0] rwin = bypass ? unpaired_win : dm_req_win;
      bit rtwo = bypass ? unpaired_two : dm_req_two;
      if (desc_q.size() == 0) fb_batch++;
      check(bypass || req_fire, "descriptor has its own request");
      check(fb_win == rwin && fb_two == rtwo, "descriptor window matches its request");
      check(fb_bypass == bypass, "bypass descriptor marked");
      check(!fb_drop, "no descriptor dropped at its push");
      if (bypass) begin
        // Held until the verdict, dead unless it keeps the read
        bypass_wait = '{valid: 1'b1, enq_ok: enq_fire && fb_ptr == enq_ptr, ptr: fb_ptr,
                        win: fb_win, two: fb_two, stream: fb_stream, start: fb_start,
                        fault: fb_fault};
        desc_q.push_back('{ptr: fb_ptr, from : fb_start, base: fb_start, block_base: fb_start,
                         end_rel: 0, win: fb_win, nwin: 0, limit: 64, drop: 1'b0, batch: fb_batch});
      end else begin
        desc_t d;
        bit ok;
        check(fb_ptr == m_fetch && m_fetch != m_tail, "descriptor names the fetch block");
        check_read(fb_ptr, fb_win, fb_two, fb_stream, fb_start, fb_end_rel, fb_brk, fb_last, fb_fault,
                   1'b0, d, ok);
        d.batch = fb_batch;
        desc_q.push_back(d);
      end
    end else begin
      check(!req_unpaired || dm_kill, "bypass read gets its descriptor in P1");
    end
    // A request is paired in its own cycle, or by the next push when it is a
    // bypass read
    req_unpaired = req_fire && !(fb_push && !req_unpaired_before);
    unpaired_win = dm_req_win;
    unpaired_two = dm_req_two;
    if (req_fire)
      read_q.push_back('{win: dm_req_win, two: dm_req_two, due: cycle + $urandom_range(1, 6)});

    // Fetch pointer
    if (fetch_adv) begin
      block_t b = ftq[m_fetch[IDX_W-1:0]];
      bit covered = b.reported && (b.present || b.uncovered >= block_end_pc(b));
      check(m_fetch != m_tail, "advance names a queued block");
      check(b.widx > last_win(b.end_rel) || covered,
            "advance only after every window was read or the cache serves the rest");
      if (!fb_push) n_skip++;
      m_fetch = p_inc(m_fetch);
    end

    // Late miss: the block is uncovered from the missing PC, and the fetch
    // pointer moves back to it
    if (lm_valid) begin
      block_t b = ftq[lm_ptr[IDX_W-1:0]];
      n_late++;
      check(b.planned && b.reported && (b.present || lm_pc < b.uncovered),
            "late miss on code the probe gave to the cache");
      b.present = 1'b0;
      b.uncovered = lm_pc;
      ftq[lm_ptr[IDX_W-1:0]] = b;
      if (!p_older(m_fetch, lm_ptr)) begin
        n_rewinds++;
        for (logic [PTR_W-1:0] p = lm_ptr; p != m_tail; p = p_inc(p)) ftq[p[IDX_W-1:0]].widx = 0;
        m_fetch = lm_ptr;
      end
    end

    // Cache responses in order
    if (read_q.size() > 0 && read_q[0].due <= cycle) begin
      void'(read_q.pop_front());
      responses_ready++;
    end

    // D4 takes one descriptor with its data per cycle
    // A bypass read waits for its verdict
    if (responses_ready > 0 && desc_q.size() > 0 && !(bypass_wait.valid && desc_q.size() == 1) &&
        d4_pending.size() < 16 && $urandom_range(
            0, 99
        ) < d4_rate) begin
      desc_t d = desc_q.pop_front();
      responses_ready--;
      if (!d.drop) desc_uops(d, cycle + 2, d4_pending);
    end

    // Squash of this cycle
    if (sq_valid) apply_squash();

    // Commit and final
    if (m_commit != m_fetch && !(expect_q.size() > 0 && expect_q[0].ptr == m_commit) &&
        $urandom_range(
            0, 99
        ) < 70)
      m_commit = p_inc(m_commit);
    // A probe pointer behind the commit pointer (a whole queue behind, too)
    // is pulled up to it, as in the FTQ
    if (p_dist(m_commit, m_probe) > p_dist(m_commit, m_tail)) begin
      m_probe = m_commit;
      chain_restart = 1'b1;
    end
    if (m_final != m_tail && $urandom_range(0, 99) < final_rate) m_final = p_inc(m_final);
    if (draining) m_final = m_tail;

    // The probe looks up a squash target in the P0 after the squash that
    // restarted it, and the selector sees the outcome a cycle later
    start_miss_next = squash_prev && squash_cut && p0_valid && !sq_valid && !line_resident(p0_pc);

    // Predictor
    if (!sq_valid) begin
      if (enq_fire || !p1_has) p1_has = 1'b0;
      if (p0_valid) begin
        p1_blk = make_block(p0_pc_m, p0_phase_m);
        p1_blk.start_missed = start_miss_next;
        // Now and then P1 kills its block and P0 starts it again
        p1_has = ($urandom_range(0, 99) >= 3);
        if (p1_has) begin
          p0_pc_m = next_start(p1_blk);
          p0_phase_m = p1_blk.brk ? p0_pc_m[1] : p1_blk.phase;
        end
      end
      // A drain stops the predictor behind a taken end only. U3 holds an
      // instruction that runs past a block's end until the next block is
      // enqueued, and a predictor that stops there never sends one.
      if (draining && p1_has && p1_blk.brk) npc_on = 1'b0;
      p0_has = npc_on && ($urandom_range(0, 99) < p0_rate);
    end

    // Evict a line the probe found lately, so that U1 may miss it
    if (cache_on && !draining && probed_lines.size() > 0 && $urandom_range(0, 9999) < evict_rate)
      evict_next.push_back(probed_lines[$urandom_range(0, probed_lines.size()-1)]);

    if (cycle - last_delivery > STALL_LIMIT && expect_q.size() > 0) begin
      check(1'b0, "delivery stalled");
      last_delivery = cycle;
    end

    squash_prev = sq_valid;
    squash_cut = cut_pending;
    cut_pending = 1'b0;

    choose_squash();
  endtask

  task automatic apply_decoder_squash();
    if (dsq_backend) begin
      d4_pending.delete();
      desc_q.delete();
      return;
    end
    for (int i = d4_pending.size() - 1; i >= 0; i--)
      if (squashed(d4_pending[i].ptr, d4_pending[i].frel, dsq_ptr, int'(dsq_rel), dsq_keep))
        d4_pending.delete(i);
    foreach (desc_q[i]) begin
      if (desc_q[i].ptr == dsq_ptr) begin
        int lim = int'(dsq_rel) + int'(dsq_keep);
        if (lim < desc_q[i].limit) desc_q[i].limit = lim;
      end else if (p_older(dsq_ptr, desc_q[i].ptr)) begin
        desc_q[i].drop = 1'b1;
      end
    end
  endtask

  task automatic apply_squash();
    logic [PTR_W-1:0] n = sq_ptr;
    block_t b = ftq[n[IDX_W-1:0]];
    if (sq_backend) begin
      n_backend++;
      expect_q.delete();
      read_q.delete();
      responses_ready = 0;
      req_unpaired = 1'b0;
      b.brk = 1'b1;
      // N now ends after the resolving instruction, or in front of it
      // without keep, which empties N when it is N's first instruction
      b.end_rel = sq_keep ? int'(sq_rel) + 1 : int'(sq_rel);
      b.resolved = 1'b1;
    end else begin
      n_frontend++;
      while (expect_q.size() > 0 && squashed(
          expect_q[$].ptr, expect_q[$].rel, n, int'(sq_rel), sq_keep
      )) begin
        void'(expect_q.pop_back());
        n_cut_uops++;
      end
      b.end_rel = sq_new_end;
      b.brk = sq_new_brk;
      if (sq_src == `BR_SQSRC_PREDECODE) b.resolved = 1'b1;
    end
    ftq[n[IDX_W-1:0]] = b;
    stream_pending = b.brk;
    m_tail = p_inc(n);
    if (p_older(n, m_fetch)) m_fetch = m_tail;
    cut_pending = !p_older(m_probe, m_tail);
    if (p_older(n, m_probe)) begin
      m_probe = m_tail;
      chain_restart = 1'b1;
    end
    if (p_older(m_tail, m_final)) m_final = m_tail;
    p1_has = 1'b0;
    if (draining && !b.brk) npc_on = 1'b1;
    p0_has = npc_on;
    p0_pc_m = sq_target;
    p0_phase_m = sq_target[1];
    stream_fault_m = ($urandom_range(0, 9) == 0) ? 2'($urandom_range(1, 2)) : 2'd0;
  endtask

  function automatic bit in_p2(input logic [PTR_W-1:0] p);
    return p2_has && p2_ptr_m == p;
  endfunction

  // A block takes an override when it has an instruction start, is not
  // resolved, and ends taken or after an instruction. The override comes in
  // the block's P3, so never in the cycle of its P2 write.
  function automatic bit override_ok(input logic [PTR_W-1:0] p);
    block_t b = ftq[p[IDX_W-1:0]];
    int f = first_rel(b.start, b.phase);
    if (in_p2(p)) return 1'b0;
    return !b.resolved && f < b.end_rel && (b.brk || (b.end_rel - f) % 2 == 0);
  endfunction

  task automatic choose_squash();
    bit retry = override_wait;
    override_wait = 1'b0;
    sq_next = 1'b0;
    sq_ptr_n = '0;
    sq_rel_n = 0;
    sq_keep_n = 1'b1;
    sq_backend_n = 1'b0;
    sq_taken_n = 1'b0;
    sq_src_n = `BR_SQSRC_BACKEND;
    sq_target_n = '0;
    if (draining || rst_next) return;
    // A back-end squash without keep on the first instruction of the block
    // at the fetch pointer, once that instruction has been delivered. A
    // block that starts on a window boundary is left with its end at rel 0.
    if (have_last && last_ptr == m_fetch && m_fetch != m_tail && !p_older(
            last_ptr, m_commit
        ) && first_rel(
            ftq[m_fetch[IDX_W-1:0]].start, ftq[m_fetch[IDX_W-1:0]].phase
        ) == 0 && $urandom_range(
            0, 99
        ) < empty_rate) begin
      sq_next = 1'b1;
      sq_ptr_n = last_ptr;
      sq_rel_n = 0;
      sq_keep_n = 1'b0;
      sq_backend_n = 1'b1;
      sq_src_n = `BR_SQSRC_BACKEND;
      sq_target_n = random_target();
      have_last = 1'b0;
      n_emptied++;
    end else if (have_last && $urandom_range(
            0, 9999
        ) < be_rate && !p_older(
            last_ptr, m_commit
        ) && p_older(
            last_ptr, m_tail
        )) begin
      sq_next = 1'b1;
      sq_ptr_n = last_ptr;
      sq_rel_n = last_rel;
      sq_keep_n = 1'($urandom_range(0, 1));
      sq_backend_n = 1'b1;
      sq_src_n = `BR_SQSRC_BACKEND;
      sq_target_n = random_target();
      have_last = 1'b0;
    end else if (($urandom_range(
            0, 9999
        ) < fe_rate || retry) && m_final != m_tail && !p_older(
            m_final, m_commit
        )) begin
      int span = p_dist(m_final, m_tail);
      logic [PTR_W-1:0] n = m_final;
      block_t b;
      int s, k, r;
      // The oldest block that has not passed P3 is the one an override hits,
      // and final_ptr may pass it in the next cycle
      if ($urandom_range(0, 99) < 60)
        for (int i = $urandom_range(0, span - 1); i > 0; i--) n = p_inc(n);
      // Now and then squash the block being read, at its first instruction,
      // so that the windows already read cover the new end
      if (m_fetch != m_tail && ftq[m_fetch[IDX_W-1:0]].widx > 0 && !p_older(
              m_fetch, m_final
          ) && $urandom_range(
              0, 1
          ) == 0)
        n = m_fetch;
      if (retry && !p_older(override_wait_ptr, m_final) && p_older(override_wait_ptr, m_tail))
        n = override_wait_ptr;
      // With the cache on, a predecode correction comes from the paths
      // themselves, so the testbench only overrides. So it does while the
      // enable bit flips, because the bit may be set again before the
      // blocks behind the correction are planned.
      if (retry || cache_on || toggle_rate > 0 || $urandom_range(0, 2) == 0) begin
        // An override keeps the block's end and makes it a break, naming
        // the block's last halfword. A taken end becomes not taken and the
        // stream goes on at the end. A not-taken end becomes taken at the
        // branch that ends the block. A block whose end splits an
        // instruction has no such branch, so the override moves on to the
        // next block that has one, from the tail back to final_ptr.
        for (int i = 1; i < span && !override_ok(n) && !in_p2(n); i++)
          n = (p_inc(n) == m_tail) ? m_final : p_inc(n);
        if (in_p2(n)) begin
          override_wait = 1'b1;
          override_wait_ptr = n;
        end
        if (!override_ok(n)) return;
        b = ftq[n[IDX_W-1:0]];
        sq_src_n = `BR_SQSRC_OVERRIDE;
        sq_taken_n = !b.brk;
        sq_new_end = b.end_rel;
        sq_new_brk = 1'b1;
        sq_rel_n = b.end_rel - 1;
        sq_target_n = b.brk ? block_end_pc(b) : random_target();
      end else begin
        b = ftq[n[IDX_W-1:0]];
        s = first_rel(b.start, b.phase);
        // A block with no instruction start has no squash point
        if (s >= b.end_rel) return;
        k = (n == m_fetch) ? 0 : $urandom_range(0, (b.end_rel - 1 - s) / 2);
        r = s + 2 * k;
        sq_rel_n = r;
        sq_new_end = (r + 2 <= b.end_rel) ? r + 2 : b.end_rel;
        sq_src_n = `BR_SQSRC_PREDECODE;
        sq_new_brk = 1'b0;
        sq_target_n = win_base(b.start) + 48'(sq_new_end * 2);
      end
      sq_ptr_n = n;
      sq_keep_n = 1'b1;
      sq_backend_n = 1'b0;
      sq_next = 1'b1;
    end
  endtask

  // Main loop. The reset request is counted here so the models know the
  // reset value of the next cycle.
  int reset_request = 0;
  int trace_from = 0;
  int trace_to = 0;
  bit tracing;

  initial begin
    if ($test$plusargs("trace")) trace_to = 200;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  always @(posedge clk) tracing <= (cycle + 1 >= trace_from) && (cycle + 1 < trace_to);

  always @(posedge clk) begin
    cycle++;
    rst_next = (reset_request > 0);
    if (reset_request > 0) reset_request--;
    rst <= rst_next;
    if (cycle > MAX_CYCLES) begin
      $display("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
    if (tracing)
      $display(
          "%0d rst=%b p0=%b/%h enq=%b%b fetch=%b/%h tail=%h adv=%b req=%b%b/%h two=%b push=%b ptr=%h win=%h last=%b drop=%b d4=%b/%b q=%b rdy=%b exp=%0d fin=%h",
          cycle,
          rst,
          p0_valid,
          p0_pc,
          enq_valid,
          enq_ready,
          fetch_valid,
          fetch_ptr,
          tail_ptr,
          fetch_adv,
          dm_req_valid,
          dm_req_ready,
          dm_req_win,
          dm_req_two,
          fb_push,
          fb_ptr,
          fb_win,
          fb_last,
          fb_drop,
          d4_valid,
          d4_ready,
          m_uop_valid,
          m_uop_ready,
          expect_q.size(),
          final_ptr
      );
    if (tracing)
      $display(
          "   lane0 ptr=%h pc=%h exp0=%h/%h count=%0d head=%0d tail=%0d wr=%0d cut=%b",
          dut.u_uopq.lane_ptr[5:0],
          m_uop_pc[47:0],
          (expect_q.size() != 0) ? expect_q[0].ptr : 6'd0,
          (expect_q.size() != 0) ? expect_q[0].pc : 48'd0,
          dut.u_uopq.count_reg,
          dut.u_uopq.head_reg,
          dut.u_uopq.tail_reg,
          dut.wr_count,
          dut.u_merge.cut_valid_reg
      );
    if (tracing)
      $display(
          "   probe=%h pr=%b/%h/%b/%h ul=%b%b%b/%h ud=%b%b flush=%b lm=%b/%h/%h dsq=%b/%h/%0d/%b",
          probe_ptr,
          pr_valid,
          pr_ptr,
          pr_present,
          pr_uncovered_pc,
          ul_valid,
          ul_ready,
          ul_hit,
          ul_pc,
          ud_valid,
          ud_ready,
          ud_flush,
          lm_valid,
          lm_ptr,
          lm_pc,
          dsq_valid,
          dsq_ptr,
          dsq_rel,
          dsq_keep
      );
    if (tracing)
      $display(
          "   chk track=%b/%h/%h adv=%b/%h unpaired=%b",
          u_br_sel_checker.track_valid_reg,
          u_br_sel_checker.track_ptr_reg,
          u_br_sel_checker.track_next_win_reg,
          u_br_sel_checker.advanced_valid_reg,
          u_br_sel_checker.advanced_ptr_reg,
          u_br_sel_checker.unpaired_reg
      );
    if (tracing)
      $display(
          "   dec desc=%0d resp=%0d reads=%0d pend=%0d wait=%b open=%b known=%b from=%h",
          desc_q.size(),
          responses_ready,
          read_q.size(),
          d4_pending.size(),
          dut.u_dispatch.cur_wait,
          dut.u_dispatch.dispatch_open,
          dut.u_dispatch.plan_known,
          dut.u_dispatch.cur_from
      );
    if (tracing)
      $display(
          "   merge u4=%b/%h/%h rdy=%b d4h=%h/%h done=%b brk=%b exp=%h/%h fol=%h/%h empty=%b d4n=%b u4n=%b",
          dut.u4_valid,
          dut.u4_ptr[5:0],
          dut.u4_pc[47:0],
          dut.u4_ready,
          d4_ptr[5:0],
          d4_pc[47:0],
          dut.u_merge.expect_done_reg,
          dut.u_merge.expect_brk_reg,
          dut.u_merge.expect_ptr_reg,
          dut.u_merge.expect_pc_reg,
          dut.u_merge.following_ptr,
          dut.u_merge.following_start,
          dut.u_merge.following_empty,
          dut.u_merge.d4_next,
          dut.u_merge.u4_next
      );
    step();
    rst_prev = rst;
    if (rst) model_reset();
    drive_inputs();
  end

  task automatic run_phase(input string name, input int cycles, input int p0r, input int rdy,
                           input int dmr, input int be, input int fe, input int fin, input int d4r,
                           input bit hold_full);
    probe_rate = cache_on ? 85 : 100;
    p0_rate = p0r;
    ready_rate = rdy;
    dm_ready_rate = dmr;
    be_rate = be;
    fe_rate = fe;
    final_rate = fin;
    d4_rate = d4r;
    hold_ready_until_full = hold_full;
    draining = 1'b0;
    npc_on = 1'b1;
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d micro-ops delivered so far", name, n_uops);
  endtask

  task automatic drain(input string name);
    int waited = 0;
    draining = 1'b1;
    ready_rate = 100;
    dm_ready_rate = 100;
    d4_rate = 100;
    probe_rate = 100;
    while ((expect_q.size() > 0 || m_fetch != m_tail || desc_q.size() > 0) && waited < STALL_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(expect_q.size() == 0, {name, ": every expected micro-op delivered"});
    check(m_fetch == m_tail && desc_q.size() == 0, {name, ": dispatch drained"});
    repeat (4) @(posedge clk);
    check(m_uop_valid == '0, {name, ": nothing left in the queue"});
  endtask

  task automatic do_reset(input int cycles);
    reset_request = cycles;
    repeat (cycles + 1) @(posedge clk);
  endtask

  // Reset while the checker follows a block at FTQ index 0 that has a window
  // left to read. The first block after reset takes index 0 again, and the
  // checker must not hold its windows against the old block's. Demand reads
  // are stopped first, and the block must still be followed two cycles
  // later, so that its last read cannot slip in before the reset.
  task automatic reset_while_tracking();
    int waited = 0;
    int rate = dm_ready_rate;
    bit held = 1'b0;
    while (!held && waited < 20 * STALL_LIMIT) begin
      @(posedge clk);
      waited++;
      if (u_br_sel_checker.track_valid_reg && u_br_sel_checker.track_ptr_reg == '0) begin
        dm_ready_rate = 0;
        repeat (2) @(posedge clk);
        held = u_br_sel_checker.track_valid_reg && u_br_sel_checker.track_ptr_reg == '0;
        if (!held) dm_ready_rate = rate;
      end
    end
    check(held, "the checker follows block 0 before a reset");
    $display("reset at cycle %0d while the checker follows block 0", cycle);
    do_reset(2);
  endtask

  initial begin
    n_bypass = 0;
    n_drop = 0;
    n_skip = 0;
    n_three = 0;
    n_page_split = 0;
    n_full_beats = 0;
    n_backend = 0;
    n_frontend = 0;
    n_cut_uops = 0;
    n_uops = 0;
    n_queue_cuts = 0;
    n_wakes = 0;
    n_early = 0;
    n_late = 0;
    n_rewinds = 0;
    n_second_window = 0;
    n_uoc_uops = 0;
    n_present = 0;
    n_toggles = 0;
    n_toggles_squash = 0;
    n_emptied = 0;
    empty_rate = 0;
    page_end_pct = 0;
    toggle_rate = 0;
    uoc_epoch = 0;
    cache_on = 1'b0;
    probe_rate = 100;
    evict_rate = 0;
    npc_on = 1'b0;
    draining = 1'b0;
    hold_ready_until_full = 1'b0;
    p0_rate = 0;
    ready_rate = 100;
    dm_ready_rate = 100;
    be_rate = 0;
    fe_rate = 0;
    final_rate = 100;
    d4_rate = 100;
    sq_next = 1'b0;
    model_reset();
    rst_next = 1'b1;

    do_reset(5);
    run_phase("stream", 3000, 95, 100, 100, 0, 0, 80, 100, 1'b0);
    drain("stream");

    run_phase("sparse predictor", 3000, 30, 90, 90, 0, 0, 80, 100, 1'b0);
    drain("sparse predictor");

    run_phase("full queue", 3000, 95, 100, 100, 0, 0, 90, 100, 1'b1);
    drain("full queue");

    run_phase("back-end squashes", 6000, 80, 60, 80, 150, 0, 60, 80, 1'b0);
    drain("back-end squashes");

    run_phase("front-end squashes", 6000, 80, 50, 80, 0, 200, 20, 80, 1'b0);
    drain("front-end squashes");

    // Slow demand reads keep the fetch pointer at a block whose first
    // window has already been delivered, where the back end empties it.
    // That takes a block whose first instruction is at rel 0, and such a
    // block is read in two parts only when it crosses a page, so many
    // targets start at a page's last window.
    empty_rate = 100;
    page_end_pct = 30;
    run_phase("emptied blocks", 6000, 95, 100, 10, 0, 0, 80, 100, 1'b0);
    drain("emptied blocks");
    empty_rate = 0;
    page_end_pct = 0;

    run_phase("mixed", 4000, 60, 50, 70, 80, 120, 40, 60, 1'b0);
    // Reset in mid-traffic, then traffic from the first cycle after it
    do_reset(3);
    run_phase("after reset", 6000, 70, 60, 70, 80, 120, 40, 70, 1'b0);
    drain("after reset");

    run_phase("before tracked reset", 500, 95, 100, 100, 0, 0, 80, 100, 1'b0);
    reset_while_tracking();
    run_phase("after tracked reset", 3000, 95, 100, 100, 0, 0, 80, 100, 1'b0);
    drain("after tracked reset");

    // Micro-op cache on: the wake, then late misses from evictions
    cache_on = 1'b1;
    run_phase("cache stream", 6000, 95, 100, 100, 0, 0, 80, 100, 1'b0);
    drain("cache stream");

    run_phase("cache squashes", 6000, 80, 60, 80, 100, 120, 50, 80, 1'b0);
    drain("cache squashes");

    evict_rate = 400;
    run_phase("late misses", 8000, 90, 80, 90, 0, 0, 70, 70, 1'b0);
    drain("late misses");

    run_phase("late misses and squashes", 8000, 80, 60, 80, 80, 100, 50, 70, 1'b0);
    do_reset(3);
    run_phase("cache after reset", 4000, 80, 60, 80, 80, 100, 50, 70, 1'b0);
    drain("cache after reset");

    // Enable bit flipped every few hundred cycles and in redirect cycles,
    // with late misses and squashes of both kinds
    toggle_rate = 40;
    run_phase("enable toggles", 8000, 85, 70, 85, 60, 80, 60, 75, 1'b0);
    toggle_rate = 0;
    drain("enable toggles");
    cache_on = 1'b1;

    $display("bypass %0d drop %0d skip %0d three-window %0d page-split %0d full-beats %0d",
             n_bypass, n_drop, n_skip, n_three, n_page_split, n_full_beats);
    $display("back-end %0d front-end %0d cut micro-ops %0d queue cuts %0d delivered %0d",
             n_backend, n_frontend, n_cut_uops, n_queue_cuts, n_uops);
    $display(
        "present %0d wakes %0d early %0d second-window %0d late misses %0d rewinds %0d cache micro-ops %0d",
        n_present, n_wakes, n_early, n_second_window, n_late, n_rewinds, n_uoc_uops);
    $display("enable toggles %0d, %0d of them in squash cycles", n_toggles, n_toggles_squash);
    $display("blocks emptied at the fetch pointer %0d", n_emptied);
    check(n_bypass > 0, "bypass reads seen");
    check(n_drop > 0, "dropped bypass descriptors seen");
    check(n_three > 0, "three-window blocks seen");
    check(n_page_split > 0, "page-split reads seen");
    check(n_full_beats > 0, "beats of 8 micro-ops seen");
    check(n_backend > 0 && n_frontend > 0, "squashes seen");
    check(n_cut_uops > 0, "front-end cuts seen");
    check(n_queue_cuts > 0, "front-end cuts of queue entries seen");
    check(n_skip > 0, "pointer advances without a read seen");
    check(n_wakes > 0 && n_early > 0, "early wakes seen");
    check(n_second_window > 0, "streams from a second window seen");
    check(n_late > 0 && n_rewinds > 0, "late misses with a rewind seen");
    check(n_uoc_uops > 0, "micro-ops from the cache path seen");
    check(n_toggles > 0 && n_toggles_squash > 0, "enable toggles, also in squash cycles, seen");
    check(n_emptied > 0, "blocks emptied at the fetch pointer seen");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sel failed");
    $finish;
  end

endmodule
