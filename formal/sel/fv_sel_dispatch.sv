// Proof harness: br_sel_dispatch against an abstract FTQ of at most four live
// blocks. Every FTQ field is free, held stable while its block is at the fetch
// pointer, and changed only by the squash rules. The probe has reported every
// stored block with nothing present and its start uncovered, as it does with
// the micro-op cache off, so every block is read whole. The cache path's
// break copy is free like the FTQ's break bit. A bypass read counts
// from its verdict, when the block it names is at the fetch pointer.
`include "br_defs.vh"

module fv_sel_dispatch (
    input logic clk,

    // Free inputs
    input logic                   rst_in,
    input logic                   sq_valid,
    input logic [            2:0] sq_back_dist,
    input logic                   sq_backend,
    input logic [`BR_SQSRC_W-1:0] sq_src,
    input logic [   `BR_VA_W-1:0] fetch_start,
    input logic [  `BR_REL_W-1:0] fetch_end_rel,
    input logic                   fetch_brk,
    input logic [(1<<`BR_FTQ_IDX_W)-1:0] copy_brk,
    input logic [`BR_FAULT_W-1:0] fetch_fault,
    input logic [   `BR_VA_W-1:0] sq_target,
    input logic                   p0_valid,
    input logic [   `BR_VA_W-1:0] p0_pc,
    input logic [  `BR_REL_W-1:0] p0_guess_end_rel,
    input logic                   p0_guess_taken,
    input logic                   p1_valid,
    input logic                   enq_valid,
    input logic                   enq_ready,
    input logic [`BR_FAULT_W-1:0] stream_fault,
    input logic                   start_miss,
    input logic                   dm_req_ready,
    input logic [            3:0] fb_space
);

  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int DEPTH = 4;

  function automatic logic [PTR_W-1:0] inc(input logic [PTR_W-1:0] a);
    if (a[IDX_W-1:0] == `BR_FTQ_DEPTH - 1) return {~a[PTR_W-1], {IDX_W{1'b0}}};
    return a + 1'b1;
  endfunction

  function automatic logic older(input logic [PTR_W-1:0] a, input logic [PTR_W-1:0] b);
    if (a[PTR_W-1] == b[PTR_W-1]) return a[IDX_W-1:0] < b[IDX_W-1:0];
    return a[IDX_W-1:0] > b[IDX_W-1:0];
  endfunction

  function automatic logic [PTR_W-1:0] dec(input logic [PTR_W-1:0] a);
    if (a[IDX_W-1:0] == '0) return {~a[PTR_W-1], IDX_W'(`BR_FTQ_DEPTH - 1)};
    return a - 1'b1;
  endfunction

  function automatic logic [IDX_W:0] distance(input logic [PTR_W-1:0] from,
                                              input logic [PTR_W-1:0] to);
    logic [IDX_W:0] d;
    d = {1'b0, to[IDX_W-1:0]} - {1'b0, from[IDX_W-1:0]};
    if (from[PTR_W-1] != to[PTR_W-1]) d = d + (IDX_W + 1)'(`BR_FTQ_DEPTH);
    return d;
  endfunction

  function automatic logic [1:0] last_window(input logic [`BR_REL_W-1:0] end_rel);
    if (end_rel > 6'd32) return 2'd2;
    if (end_rel > 6'd16) return 2'd1;
    return 2'd0;
  endfunction

  // Reset in the first cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  wire rst = init_reg || rst_in;

  // Abstract FTQ pointers
  logic [PTR_W-1:0] tail_reg;
  logic [PTR_W-1:0] fetch_reg;
  logic [PTR_W-1:0] oldest_reg;
  wire fetch_valid = fetch_reg != tail_reg;
  logic [PTR_W-1:0] sq_ptr;
  always_comb begin
    sq_ptr = dec(tail_reg);
    for (int i = 0; i < 3; i++) if (i < int'(sq_back_dist[1:0])) sq_ptr = dec(sq_ptr);
  end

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
  wire [`BR_VA_W-1:0] fb_start;
  wire [`BR_REL_W-1:0] fb_end_rel;
  wire fb_brk;
  wire fb_last;
  wire fb_drop;
  wire [`BR_FAULT_W-1:0] fb_fault;
  wire fb_bypass;
  wire fb_shift;
  wire bv_valid;
  wire bv_drop;
  wire wake;

  // The predictor's P2 register
  logic p2_valid_reg;
  logic [PTR_W-1:0] p2_ptr_reg;

  br_sel_dispatch dut (
      .clk             (clk),
      .rst             (rst),
      .sq_valid        (sq_valid),
      .sq_ptr          (sq_ptr),
      .sq_backend      (sq_backend),
      .sq_src          (sq_src),
      .sq_target       (sq_target),
      .probe_ptr       (tail_reg),
      .fetch_present   (1'b0),
      .fetch_uncovered (fetch_start),
      .start_miss      (start_miss),
      .lm_valid        (1'b0),
      .lm_ptr          ({PTR_W{1'b0}}),
      .fetch_valid     (fetch_valid),
      .fetch_ptr       (fetch_reg),
      .fetch_start     (fetch_start),
      .fetch_end_rel   (fetch_end_rel),
      .fetch_brk       (fetch_brk),
      .fetch_taken     (fetch_brk),
      .fetch_fault     (fetch_fault),
      .fetch_adv       (fetch_adv),
      .p0_valid        (p0_valid),
      .p0_pc           (p0_pc),
      .p0_guess_end_rel(p0_guess_end_rel),
      .p0_guess_taken  (p0_guess_taken),
      .p1_valid        (p1_valid),
      .p2_valid        (p2_valid_reg),
      .p2_ptr          (p2_ptr_reg),
      .stream_fault    (stream_fault),
      .copy_brk        (copy_brk),
      .tail_ptr        (tail_reg),
      .dm_req_valid    (dm_req_valid),
      .dm_req_ready    (dm_req_ready),
      .dm_req_win      (dm_req_win),
      .dm_req_two      (dm_req_two),
      .dm_kill         (dm_kill),
      .fb_push         (fb_push),
      .fb_space        (fb_space),
      .fb_ptr          (fb_ptr),
      .fb_win          (fb_win),
      .fb_two          (fb_two),
      .fb_stream       (fb_stream),
      .fb_start        (fb_start),
      .fb_end_rel      (fb_end_rel),
      .fb_brk          (fb_brk),
      .fb_taken        (),
      .fb_last         (fb_last),
      .fb_drop         (fb_drop),
      .fb_fault        (fb_fault),
      .fb_bypass       (fb_bypass),
      .fb_shift        (fb_shift),
      .bv_valid        (bv_valid),
      .bv_drop         (bv_drop),
      .wake            (wake)
  );


  wire enq_fire = enq_valid && enq_ready && !sq_valid;
  wire req_fire = dm_req_valid && dm_req_ready;

  // Harness state: windows already handed out for the fetch block
  logic unpaired_reg;
  logic [2:0] done_reg;
  logic [2:0] done_next;
  logic squash_at_fetch_reg;
  logic backend_at_fetch_reg;
  logic moved_reg;
  logic [`BR_VA_W-1:0] start_hold_reg;
  logic [`BR_REL_W-1:0] end_hold_reg;
  // Bypass read in flight: fired, pushed, waiting for its verdict
  logic [`BR_VA_W-1:0] fire_pc_reg;
  logic verdict_reg;
  logic [PTR_W-1:0] bypass_ptr_reg;
  logic [2:0] bypass_windows_reg;
  logic [`BR_VA_W-1:0] bypass_start_reg;

  wire bypass_push = fb_push && unpaired_reg;
  wire normal_push = fb_push && !unpaired_reg;
  wire [2:0] push_windows = fb_two ? 3'd2 : 3'd1;
  wire kept = verdict_reg && !bv_drop && p2_valid_reg;
  wire [2:0] done_now = kept ? bypass_windows_reg : done_reg;
  wire [2:0] covered = normal_push ? done_now + push_windows : done_now;

  always_comb begin
    done_next = covered;
    if (fetch_adv) done_next = 3'd0;
    if (sq_valid && older(sq_ptr, fetch_reg)) done_next = 3'd0;
    if (sq_valid && sq_backend && sq_ptr == fetch_reg) done_next = done_now;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tail_reg <= '0;
      fetch_reg <= '0;
      oldest_reg <= '0;
      unpaired_reg <= 1'b0;
      done_reg <= '0;
      squash_at_fetch_reg <= 1'b0;
      backend_at_fetch_reg <= 1'b0;
      moved_reg <= 1'b1;
      verdict_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
    end else begin
      unpaired_reg <= !dm_kill && req_fire && !normal_push;
      verdict_reg <= bypass_push;
      p2_valid_reg <= enq_fire;
      done_reg <= done_next;
      squash_at_fetch_reg <= sq_valid && sq_ptr == fetch_reg;
      backend_at_fetch_reg <= sq_valid && sq_backend && sq_ptr == fetch_reg;
      moved_reg <= fetch_adv || (sq_valid && older(sq_ptr, fetch_reg)) || !fetch_valid;
      start_hold_reg <= fetch_start;
      end_hold_reg <= fetch_end_rel;
      if (sq_valid) begin
        tail_reg <= inc(sq_ptr);
        if (older(sq_ptr, fetch_reg)) fetch_reg <= inc(sq_ptr);
      end else begin
        if (enq_fire) tail_reg <= inc(tail_reg);
        if (fetch_adv) fetch_reg <= inc(fetch_reg);
      end
      // Commit is abstract: the oldest live block follows the fetch pointer
      if (distance(oldest_reg, fetch_reg) != '0 && !sq_valid) oldest_reg <= inc(oldest_reg);
    end
  end

  always_ff @(posedge clk) begin
    p2_ptr_reg <= tail_reg;
    if (req_fire && !normal_push) fire_pc_reg <= p0_pc;
    if (bypass_push) begin
      bypass_ptr_reg <= fb_ptr;
      bypass_windows_reg <= push_windows;
      bypass_start_reg <= fb_start;
    end
  end

  // Environment
  always_comb begin
    // At most DEPTH live blocks, squash names a live block
    assume (distance(oldest_reg, tail_reg) <= DEPTH);
    if (distance(oldest_reg, tail_reg) == DEPTH) assume (!enq_ready);
    if (sq_valid) assume (distance(oldest_reg, tail_reg) > (IDX_W + 1)'(sq_back_dist[1:0]));
    if (sq_valid) assume (sq_back_dist[2] == 1'b0);
    // The back end redirects only on a block the decoder path has read
    if (sq_valid && sq_backend) assume (!older(fetch_reg, sq_ptr));
    if (sq_valid && sq_backend && sq_ptr == fetch_reg) assume (done_reg != 3'd0);
    // Block fields
    if (fetch_valid) assume (fetch_end_rel > {2'b0, fetch_start[4:1]} && fetch_end_rel <= 6'd34);
    // Blocks are enqueued from P1, and a bypass read's P0 block is in P1
    // in its push cycle
    if (enq_valid) assume (p1_valid);
    if (unpaired_reg) assume (p1_valid);
    if (fetch_valid && !moved_reg) assume (fetch_start == start_hold_reg);
    if (fetch_valid && !moved_reg && !squash_at_fetch_reg) assume (fetch_end_rel == end_hold_reg);
    if (fetch_valid && squash_at_fetch_reg) assume (fetch_end_rel <= end_hold_reg);
    if (fetch_valid && backend_at_fetch_reg) assume ({1'b0, last_window(fetch_end_rel)} < done_reg);
    // The block a bypass read named starts at the P0 PC
    if (verdict_reg && p2_valid_reg && fetch_valid && fetch_reg == bypass_ptr_reg)
      assume (fetch_start == bypass_start_reg);
  end

  // Properties
  always_comb begin
    if (!rst) begin
      // One descriptor per request
      if (fb_push) assert (req_fire || unpaired_reg);
      if (unpaired_reg && !dm_kill) assert (fb_push);
      if (dm_kill) assert (!req_fire && !fb_push);

      // Reads of the fetch block: at the block, in window order, each once
      if (fb_push) assert (!fb_drop && fb_bypass == unpaired_reg);
      if (normal_push) assert (fetch_valid && fb_ptr == fetch_reg);
      if (normal_push) assert (fb_win == fetch_start[`BR_VA_W-1:5] + 43'(done_now));
      if (normal_push) assert ({1'b0, last_window(fetch_end_rel)} >= done_now);
      if (normal_push)
        assert (fb_last == ({1'b0, last_window(fetch_end_rel)} < done_now + push_windows));

      // A bypass read names the tail and reads its P0 block from its start
      if (bypass_push) assert (!fetch_valid && fb_ptr == tail_reg && fb_start == fire_pc_reg);
      if (bypass_push) assert (fb_win == fb_start[`BR_VA_W-1:5]);
      // Its verdict follows, and a kept read is the first read of the block
      // enqueued behind it, which is then at the fetch pointer
      assert (bv_valid == verdict_reg);
      if (kept) assert (p2_ptr_reg == bypass_ptr_reg && fetch_valid && fetch_reg == bypass_ptr_reg);

      // The pointer passes a block only once all its windows were read
      if (fetch_adv) assert (fetch_valid && {1'b0, last_window(fetch_end_rel)} < covered);
    end
  end

  // Invariants that close the induction
  always_comb begin
    if (!rst) begin
      assert (unpaired_reg == dut.bypass_pending_reg);
      assert (verdict_reg == dut.verdict_valid_reg);
      assert (dut.plan_off_reg == (dut.owned_reg || dut.bypassed_reg));
      assert (tail_reg[IDX_W-1:0] < `BR_FTQ_DEPTH && fetch_reg[IDX_W-1:0] < `BR_FTQ_DEPTH);
      assert (oldest_reg[IDX_W-1:0] < `BR_FTQ_DEPTH);
      assert (distance(oldest_reg, fetch_reg) <= distance(oldest_reg, tail_reg));
      assert (distance(oldest_reg, tail_reg) <= DEPTH);
      // A bypass read in its push cycle: nothing at the fetch pointer
      if (unpaired_reg)
        assert (!p2_valid_reg && !fetch_valid && dut.widx_reg == 2'd0 && !dut.bypassed_reg && done_reg == 3'd0 &&
                dut.bypass_ptr_reg == tail_reg && !verdict_reg &&
                dut.bypass_win_reg == dut.bypass_start_reg[`BR_VA_W-1:5] &&
                dut.bypass_start_reg == fire_pc_reg &&
                dut.bypass_two_reg == !(&dut.bypass_win_reg[6:0]));
      // In its verdict cycle the block is at the fetch pointer if enqueued
      if (verdict_reg) assert (done_reg == 3'd0);
      if (verdict_reg && p2_valid_reg)
        assert (fetch_valid && p2_ptr_reg == fetch_reg && bypass_ptr_reg == fetch_reg);
      if (verdict_reg && p2_valid_reg && !dut.verdict_drop_reg)
        assert (dut.bypassed_reg && {1'b0, dut.widx_reg} == bypass_windows_reg);
      if (verdict_reg && !p2_valid_reg) assert (!fetch_valid);
      if (verdict_reg && dut.bypassed_reg) assert ({1'b0, dut.widx_reg} == bypass_windows_reg);
      if (verdict_reg && !dut.bypassed_reg) assert (dut.widx_reg == 2'd0);
      if (!verdict_reg && dut.bypassed_reg) assert (fetch_valid);
      if (!verdict_reg && dut.widx_reg == 2'd3) assert (done_reg != 3'd0 && fetch_valid);
      if (!verdict_reg && dut.widx_reg == 2'd3)
        assert ({1'b0, last_window(fetch_end_rel)} < done_reg);
      if (!verdict_reg && dut.widx_reg != 2'd3) assert (done_reg == {1'b0, dut.widx_reg});
      if (!verdict_reg && dut.widx_reg != 2'd0) assert (fetch_valid);
    end
  end

  // Reachability of the interesting cases
  always_comb begin
    if (!rst) begin
      cover (kept && !fetch_adv);
      cover (kept && fetch_adv);
      cover (verdict_reg && !kept);
      cover (normal_push && done_reg == 3'd2);
      cover (fetch_adv && !fb_push);
      cover (normal_push && fb_stream);
      if (fb_push) assert (!fb_shift);
    end
  end

endmodule
