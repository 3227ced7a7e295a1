// Proof harness: br_sel_dispatch with the micro-op cache on. The probe
// reports stored blocks only. A bypass read counts in its push cycle when its
// verdict will keep it, and the probe must then report its block uncovered
// from the start, as br_pfe does after a missed lookup at a squash target.
`include "br_defs.vh"

module fv_sel_dispatch_cache (
    input logic clk,

    // Free inputs
    input logic                   rst_in,
    input logic                   sq_valid,
    input logic [            1:0] sq_back_dist,
    input logic                   sq_backend,
    input logic [`BR_SQSRC_W-1:0] sq_src,
    input logic [  `BR_REL_W-1:0] sq_end_rel,
    input logic                   sq_taken,
    input logic                   p0_valid,
    input logic [           12:0] p0_pc,
    input logic [  `BR_REL_W-1:0] p0_guess_end_rel,
    input logic                   p0_guess_taken,
    input logic                   p1_valid,
    input logic                   start_miss,
    input logic                   enq_valid,
    input logic                   enq_ready,
    input logic [           12:0] enq_pc,
    input logic [  `BR_REL_W-1:0] enq_end_rel,
    input logic                   enq_taken,
    input logic [`BR_FAULT_W-1:0] stream_fault,
    input logic                   probe_valid,
    input logic                   probe_present,
    input logic [            4:0] probe_rel,
    input logic                   miss_valid,
    input logic [            1:0] miss_dist,
    input logic [            4:0] miss_rel,
    input logic                   commit,
    input logic [`BR_FAULT_W-1:0] fetch_fault,
    input logic                   dm_req_ready,
    input logic [            3:0] fb_space
);

  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int WADDR_W = `BR_WADDR_W;
  localparam int DEPTH = 4;
  // Code lies in the first two pages: the logic above bit 12 is carries
  // only, and narrow addresses keep the solver fast
  localparam int PC_W = 13;

  function automatic logic [PTR_W-1:0] inc(input logic [PTR_W-1:0] a);
    if (a[IDX_W-1:0] == `BR_FTQ_DEPTH - 1) return {~a[PTR_W-1], {IDX_W{1'b0}}};
    return a + 1'b1;
  endfunction

  function automatic logic [PTR_W-1:0] dec(input logic [PTR_W-1:0] a);
    if (a[IDX_W-1:0] == '0) return {~a[PTR_W-1], IDX_W'(`BR_FTQ_DEPTH - 1)};
    return a - 1'b1;
  endfunction

  function automatic logic older(input logic [PTR_W-1:0] a, input logic [PTR_W-1:0] b);
    if (a[PTR_W-1] == b[PTR_W-1]) return a[IDX_W-1:0] < b[IDX_W-1:0];
    return a[IDX_W-1:0] > b[IDX_W-1:0];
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

  // PC of a rel in the first two windows of a block
  function automatic logic [`BR_VA_W-1:0] rel_pc(input logic [`BR_VA_W-1:0] start,
                                                 input logic [4:0] rel);
    logic [WADDR_W-1:0] win;
    win = start[`BR_VA_W-1:5] + WADDR_W'(rel[4]);
    return {win, rel[3:0], 1'b0};
  endfunction

  // Reset in the first cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  wire rst = init_reg || rst_in;

  // Abstract FTQ: pointers and a copy of each live block. A block lives in
  // slot index mod 4, which is safe because 24 is a multiple of 4, so four
  // consecutive pointers never share a slot.
  logic [PTR_W-1:0] tail_reg;
  logic [PTR_W-1:0] fetch_reg;
  logic [PTR_W-1:0] oldest_reg;
  logic [PTR_W-1:0] probe_reg;

  logic [PC_W-1:0] start_low_reg[DEPTH];
  logic [`BR_REL_W-1:0] end_reg[DEPTH];
  logic brk_reg[DEPTH];
  logic present_reg[DEPTH];
  logic [4:0] uncovered_reg[DEPTH];
  // A kept bypass read decoded the block from its start before the report
  logic pinned_reg[DEPTH];

  // Plan state: the block starts a stream of its own, and what the decoder
  // has read of it (a read at all, next window)
  logic fresh_reg[DEPTH];
  logic read_any_reg[DEPTH];
  logic [1:0] read_next_reg[DEPTH];

  // The block before the tail ends a stream, and the block before the
  // oldest one had decoder work up to its end
  logic tail_break_reg;
  logic carry_reg;

  wire [IDX_W:0] count = distance(oldest_reg, tail_reg);
  wire fetch_valid = fetch_reg != tail_reg;
  wire [`BR_VA_W-1:0] enq_start = `BR_VA_W'(enq_pc);
  wire [`BR_VA_W-1:0] start_reg[DEPTH];
  for (genvar i = 0; i < DEPTH; i++) begin : g_start
    assign start_reg[i] = `BR_VA_W'(start_low_reg[i]);
  end
  wire enq_fire = enq_valid && enq_ready && !sq_valid;

  function automatic logic [1:0] slot(input logic [PTR_W-1:0] p);
    return p[1:0];
  endfunction

  logic [PTR_W-1:0] squash_ptr;
  always_comb begin
    squash_ptr = dec(tail_reg);
    for (int i = 0; i < 3; i++) if (i < int'(sq_back_dist)) squash_ptr = dec(squash_ptr);
  end

  logic [PTR_W-1:0] miss_ptr;
  always_comb begin
    miss_ptr = oldest_reg;
    for (int i = 0; i < 3; i++) if (i < int'(miss_dist)) miss_ptr = inc(miss_ptr);
  end

  // Probe: the block at the probe pointer once stored
  wire probe_stored = probe_reg != tail_reg;
  wire pr_valid = probe_valid && probe_stored;
  wire [`BR_VA_W-1:0] probe_start = start_reg[slot(probe_reg)];
  wire [`BR_REL_W-1:0] probe_end = end_reg[slot(probe_reg)];

  // Reference plan, walked from the oldest live block. A block continues
  // the decoder's stretch when it does not start a stream and the block
  // before it had decoder work, which then runs to that block's end.
  // Otherwise the decoder reads from the first uncovered PC, if it lies
  // before the end and the block is not present.
  logic live_at[DEPTH];
  logic [PTR_W-1:0] ptr_at[DEPTH];
  logic [1:0] slot_at[DEPTH];
  logic cont_at[DEPTH];
  logic decoded_at[DEPTH];
  logic done_at[DEPTH];
  logic [1:0] first_at[DEPTH];
  logic [1:0] last_at[DEPTH];
  logic cont_tail;

  // A probe result counts in its own cycle, as the dispatch takes it
  logic present_at[DEPTH];
  logic [4:0] uncovered_at[DEPTH];

  always_comb begin
    logic prior_decoded;
    prior_decoded = carry_reg;
    for (int k = 0; k < DEPTH; k++) begin
      logic [1:0] s;
      s = 2'(oldest_reg[1:0] + 2'(k));
      ptr_at[k] = (k == 0) ? oldest_reg : inc(ptr_at[k-1]);
      slot_at[k] = s;
      live_at[k] = k < int'(count);
      present_at[k] = present_reg[s];
      uncovered_at[k] = uncovered_reg[s];
      if (pr_valid && probe_stored && slot(probe_reg) == s) begin
        present_at[k]   = probe_present;
        uncovered_at[k] = probe_rel;
      end
      cont_at[k] = !fresh_reg[s] && prior_decoded;
      decoded_at[k] = cont_at[k] || (!present_at[k] && ({1'b0, uncovered_at[k]} < end_reg[s]));
      first_at[k] = cont_at[k] ? 2'd0 : {1'b0, uncovered_at[k][4]};
      last_at[k] = last_window(end_reg[s]);
      done_at[k] = !decoded_at[k] || (read_any_reg[s] && read_next_reg[s] > last_at[k]);
      prior_decoded = decoded_at[k];
    end
    cont_tail = !tail_break_reg && (count == 0 ? carry_reg : decoded_at[count-1]);
  end

  wire fetch_adv;
  wire dm_req_valid;
  wire [WADDR_W-1:0] dm_req_win;
  wire dm_req_two;
  wire dm_kill;
  wire fb_push;
  wire [PTR_W-1:0] fb_ptr;
  wire [WADDR_W-1:0] fb_win;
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

  wire [1:0] fetch_slot = slot(fetch_reg);

  // The predictor's P2 register and the cache path's break copy, which
  // takes the enqueued break in P2 and is set by every squash
  logic p2_valid_reg;
  logic [PTR_W-1:0] p2_ptr_reg;
  logic p2_taken_reg;
  logic [(1<<IDX_W)-1:0] copy_brk_reg;

  br_sel_dispatch dut (
      .clk             (clk),
      .rst             (rst),
      .sq_valid        (sq_valid),
      .sq_ptr          (squash_ptr),
      .sq_backend      (sq_backend),
      .sq_src          (sq_src),
      .sq_target       (`BR_VA_W'(p0_pc)),
      .probe_ptr       (probe_reg),
      .fetch_present   (present_reg[fetch_slot]),
      .fetch_uncovered (rel_pc(start_reg[fetch_slot], uncovered_reg[fetch_slot])),
      .start_miss      (start_miss),
      .lm_valid        (miss_valid),
      .lm_ptr          (miss_ptr),
      .fetch_valid     (fetch_valid),
      .fetch_ptr       (fetch_reg),
      .fetch_start     (start_reg[fetch_slot]),
      .fetch_end_rel   (end_reg[fetch_slot]),
      .fetch_brk       (brk_reg[fetch_slot]),
      .fetch_taken     (brk_reg[fetch_slot]),
      .fetch_fault     (fetch_fault),
      .fetch_adv       (fetch_adv),
      .p0_valid        (p0_valid),
      .p0_pc           (`BR_VA_W'(p0_pc)),
      .p0_guess_end_rel(p0_guess_end_rel),
      .p0_guess_taken  (p0_guess_taken),
      .p1_valid        (p1_valid),
      .p2_valid        (p2_valid_reg),
      .p2_ptr          (p2_ptr_reg),
      .stream_fault    (stream_fault),
      .copy_brk        (copy_brk_reg),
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


  wire req_fire = dm_req_valid && dm_req_ready;

  // A bypass descriptor follows its request by one cycle. It counts when
  // the verdict will keep it: the selector's own drop is known in the push
  // cycle, and the block must be enqueued then.
  logic unpaired_reg;
  logic [PC_W-1:0] fire_pc_reg;
  wire bypass_push = fb_push && unpaired_reg;
  wire normal_push = fb_push && !unpaired_reg;
  wire bypass_kept = bypass_push && !dut.bypass_drop && enq_fire;
  wire real_push = normal_push || bypass_kept;

  // The block a read names: the fetch block, or the one being enqueued
  wire [1:0] push_slot = slot(fb_ptr);
  wire [IDX_W:0] push_age = distance(oldest_reg, fb_ptr);
  logic push_live;
  logic push_cont;
  logic push_decoded;
  logic push_known;
  logic push_any;
  logic [1:0] push_next;
  logic [1:0] push_first;
  logic [1:0] push_last;
  logic [`BR_VA_W-1:0] push_block_start;
  logic [`BR_VA_W-1:0] push_from;
  logic push_older_done;

  always_comb begin
    push_live = 1'b0;
    push_cont = cont_tail;
    push_known = 1'b1;
    push_any = 1'b0;
    push_next = 2'd0;
    push_block_start = enq_start;
    push_last = last_window(enq_end_rel);
    push_first = 2'd0;
    push_decoded = 1'b1;
    push_from = enq_start;
    push_older_done = 1'b1;
    for (int k = 0; k < DEPTH; k++)
    if (live_at[k] && k < int'(push_age)) push_older_done = push_older_done && done_at[k];
    if (!bypass_push) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (live_at[k] && k == int'(push_age)) begin
          push_live = 1'b1;
          push_cont = cont_at[k];
          // A later read of a block that a bypass read started needs no report
          push_known = cont_at[k] || older(fb_ptr, probe_reg) || (pr_valid && fb_ptr == probe_reg) ||
              read_any_reg[push_slot];
          push_decoded = decoded_at[k];
          push_first = first_at[k];
          push_last = last_at[k];
        end
      end
      push_any = read_any_reg[push_slot];
      push_next = read_next_reg[push_slot];
      push_block_start = start_reg[push_slot];
      push_from = start_reg[push_slot];
      for (int k = 0; k < DEPTH; k++)
      if (live_at[k] && k == int'(push_age) && !push_cont)
        push_from = rel_pc(start_reg[push_slot], uncovered_at[k]);
    end
  end

  wire [WADDR_W-1:0] push_offset = fb_win - push_block_start[`BR_VA_W-1:5];
  wire [1:0] push_window = push_offset[1:0];
  wire [1:0] push_count = fb_two ? 2'd2 : 2'd1;
  wire [2:0] push_end = {1'b0, push_window} + {1'b0, push_count};

  // Progress of the fetch block after this cycle's read
  wire [IDX_W:0] fetch_age = distance(oldest_reg, fetch_reg);
  logic fetch_done;
  always_comb begin
    fetch_done = 1'b1;
    for (int k = 0; k < DEPTH; k++) begin
      if (live_at[k] && k == int'(fetch_age)) begin
        fetch_done = done_at[k] || (normal_push && fb_ptr == fetch_reg && !fb_drop &&
                                    push_end > {1'b0, last_at[k]});
      end
    end
  end

  // Late miss and squash effects
  wire miss_rewind = miss_valid && !older(fetch_reg, miss_ptr);
  wire backend_squash = sq_valid && sq_backend;
  wire [1:0] squash_slot = slot(squash_ptr);
  wire [IDX_W:0] squash_age = distance(oldest_reg, squash_ptr);

  // Restart check after a late miss
  logic restart_reg;
  logic [PTR_W-1:0] restart_ptr_reg;
  logic [4:0] restart_rel_reg;

  // Pointer moves as in the FTQ: rewind or step, cut back to the squash
  logic [PTR_W-1:0] fetch_moved;
  logic [PTR_W-1:0] probe_moved;
  always_comb begin
    fetch_moved = miss_rewind ?
        miss_ptr : ((fetch_adv && (fetch_valid || enq_fire)) ? inc(fetch_reg) : fetch_reg);
    if (sq_valid && distance(oldest_reg, fetch_moved) > squash_age + 1'b1)
      fetch_moved = inc(squash_ptr);
    probe_moved = pr_valid ? inc(probe_reg) : probe_reg;
    if (sq_valid && distance(oldest_reg, probe_moved) > squash_age + 1'b1)
      probe_moved = inc(squash_ptr);
  end

  wire commit_step = commit && fetch_reg != oldest_reg && !sq_valid && !miss_valid;
  wire [PTR_W-1:0] oldest_next = commit_step ? inc(oldest_reg) : oldest_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      tail_reg <= '0;
      fetch_reg <= '0;
      oldest_reg <= '0;
      probe_reg <= '0;
      tail_break_reg <= 1'b1;
      carry_reg <= 1'b0;
      unpaired_reg <= 1'b0;
      restart_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
    end else begin

      unpaired_reg <= !dm_kill && req_fire && !normal_push;
      p2_valid_reg <= enq_fire;

      // Enqueue, uncovered from the start until the probe reports
      if (enq_fire) begin
        start_low_reg[slot(tail_reg)] <= enq_pc;
        end_reg[slot(tail_reg)] <= enq_end_rel;
        brk_reg[slot(tail_reg)] <= enq_taken;
        fresh_reg[slot(tail_reg)] <= tail_break_reg;
        present_reg[slot(tail_reg)] <= 1'b0;
        uncovered_reg[slot(tail_reg)] <= {1'b0, enq_start[4:1]};
        pinned_reg[slot(tail_reg)] <= bypass_kept && !cont_tail;
        read_any_reg[slot(tail_reg)] <= 1'b0;
        read_next_reg[slot(tail_reg)] <= 2'd0;
        tail_reg <= inc(tail_reg);
        tail_break_reg <= enq_taken;
      end

      if (pr_valid && probe_stored && !(sq_valid && older(squash_ptr, probe_reg))) begin
        present_reg[slot(probe_reg)]   <= probe_present;
        uncovered_reg[slot(probe_reg)] <= probe_rel;
        pinned_reg[slot(probe_reg)]    <= 1'b0;
      end

      // Reads
      if (real_push) begin
        read_any_reg[push_slot]  <= 1'b1;
        read_next_reg[push_slot] <= push_end[2] ? 2'd3 : push_end[1:0];
      end

      // A late miss uncovers its block from the missing PC, and br_dec
      // drops every read from there on
      if (miss_valid) begin
        present_reg[slot(miss_ptr)]   <= 1'b0;
        uncovered_reg[slot(miss_ptr)] <= miss_rel;
        for (int k = 0; k < DEPTH; k++) begin
          if (live_at[k] && k >= int'(distance(oldest_reg, miss_ptr))) begin
            read_any_reg[slot_at[k]]  <= 1'b0;
            read_next_reg[slot_at[k]] <= 2'd0;
            pinned_reg[slot_at[k]]    <= 1'b0;
          end
        end
      end

      // Squash: rewrite the block, drop the younger ones. The FTQ sets the
      // break bit for a back-end redirect and a taken override only, but
      // every squash restarts the probe's walk at the next block.
      if (sq_valid) begin
        end_reg[squash_slot] <= sq_end_rel;
        brk_reg[squash_slot] <= sq_backend || (sq_src == `BR_SQSRC_OVERRIDE && sq_taken);
        tail_reg <= inc(squash_ptr);
        tail_break_reg <= 1'b1;
      end

      fetch_reg <= fetch_moved;
      oldest_reg <= oldest_next;
      probe_reg <= (distance(
          oldest_reg, probe_moved
      ) < distance(
          oldest_reg, oldest_next
      )) ? oldest_next : probe_moved;
      if (commit_step) carry_reg <= decoded_at[0];

      if (miss_rewind) begin
        restart_reg <= 1'b1;
        restart_ptr_reg <= miss_ptr;
        restart_rel_reg <= miss_rel;
      end else if (sq_valid || real_push) begin
        restart_reg <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    p2_ptr_reg <= tail_reg;
    p2_taken_reg <= enq_taken;
    if (req_fire && !normal_push) fire_pc_reg <= p0_pc;
    if (p2_valid_reg) copy_brk_reg[p2_ptr_reg[IDX_W-1:0]] <= p2_taken_reg;
    if (sq_valid) copy_brk_reg[squash_ptr[IDX_W-1:0]] <= 1'b1;
  end

  // Environment
  always_comb begin
    // Blocks are enqueued from P1. A bypass read's P0 block is in P1 in
    // the push cycle, and it starts at the P0 PC.
    if (enq_valid) assume (p1_valid);
    if (unpaired_reg) assume (p1_valid);
    if (unpaired_reg && enq_valid) assume (enq_pc == fire_pc_reg);
    // A block that a kept bypass read decoded from its start is reported
    // uncovered from there
    if (pr_valid && pinned_reg[slot(probe_reg)])
      assume (!probe_present && probe_rel == {1'b0, probe_start[4:1]});
    // At most four live blocks, and a squash names a live block
    assume (count <= DEPTH);
    if (count == DEPTH) assume (!enq_ready);
    if (sq_valid) assume (int'(sq_back_dist) < int'(count));
    // Squash sources as the FTQ encodes them
    assume (sq_src != 2'd3);
    if (sq_valid) assume (sq_backend == (sq_src == `BR_SQSRC_BACKEND));
    // The rewritten end never grows and keeps the block's first halfword
    if (sq_valid) assume (sq_end_rel > {2'b0, start_reg[squash_slot][4:1]});
    if (sq_valid) assume (sq_end_rel <= end_reg[squash_slot]);
    // The back end resolves only delivered code, so the decoder has read
    // every window up to the new end
    if (backend_squash) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (live_at[k] && k < int'(squash_age)) assume (done_at[k]);
        if (live_at[k] && k == int'(squash_age) && decoded_at[k] &&
            (cont_at[k] || {1'b0, uncovered_reg[slot_at[k]]} < sq_end_rel))
          assume (read_any_reg[slot_at[k]] && read_next_reg[slot_at[k]] > last_window(sq_end_rel));
      end
    end
    // The predictor ends a block after its start and within 34 halfwords,
    // and starts it on a halfword
    if (enq_valid) assume (enq_end_rel > {2'b0, enq_start[4:1]} && enq_end_rel <= 6'd34);
    if (enq_valid) assume (!enq_start[0]);
    // br_dec never reports more than its eight descriptor slots
    assume (fb_space <= 4'd8);
    // The probe reports a PC in the block's first two windows, at or after
    // its start
    if (pr_valid) assume (probe_rel[3:0] >= probe_start[4:1] || probe_rel[4]);
    // A block the walk covers to its end is reported present
    if (pr_valid && !probe_present) assume ({1'b0, probe_rel} < probe_end);
    // A late miss is taken only at a live block that the probe has passed
    // and whose plan gives the missing PC to the cache: the block starts
    // its own cache stretch, and the PC lies between its start, its end
    // and its first uncovered PC
    if (miss_valid) begin
      assume (int'(miss_dist) < int'(count));
      assume (older(miss_ptr, probe_reg));
      for (int k = 0; k < DEPTH; k++) begin
        if (k == int'(miss_dist)) begin
          assume (!cont_at[k]);
          assume (miss_rel[3:0] >= start_reg[slot_at[k]][4:1] || miss_rel[4]);
          assume ({1'b0, miss_rel} < end_reg[slot_at[k]]);
          assume (present_reg[slot_at[k]] || miss_rel < uncovered_reg[slot_at[k]]);
        end
      end
      // br_sel forgets a miss that a squash of the same cycle removes
      if (sq_valid) assume (!sq_backend && !older(squash_ptr, miss_ptr));
      if (sq_valid && squash_ptr == miss_ptr) assume (sq_end_rel > {1'b0, miss_rel});
    end
  end

  // Properties
  always_comb begin
    if (!rst) begin
      // One descriptor per request
      if (fb_push) assert (req_fire || unpaired_reg);
      if (unpaired_reg && !dm_kill) assert (fb_push);
      if (dm_kill) assert (!req_fire && !fb_push);

      // A read names the fetch block, or the P1 block behind a bypass read
      if (fb_push) assert (!fb_drop && fb_bypass == unpaired_reg);
      if (real_push && normal_push) assert (fetch_valid && fb_ptr == fetch_reg && push_live);
      if (bypass_push) assert (fb_ptr == tail_reg && fb_start == `BR_VA_W'(fire_pc_reg));
      if (bypass_kept) assert (!fetch_valid);
      assert (bv_valid == dut.verdict_valid_reg);

      // Only windows the plan leaves to the decoder, once each and in order:
      // every older block is finished, and the read is the block's next
      // window from its first decoder window up to its last one
      if (real_push) begin
        assert (push_known && push_decoded);
        assert (push_older_done);
        assert (push_offset == WADDR_W'(push_any ? push_next : push_first));
        assert (push_window <= push_last);
        // The bypass read takes both windows of P0 whatever the block's end
        if (normal_push) assert (push_end <= {1'b0, push_last} + 3'd1);
        if (normal_push) assert (fb_last == (push_end > {1'b0, push_last}));
      end

      // A block's first read starts at its first decoder PC
      if (real_push && !push_any) assert (fb_start == push_from);
      if (real_push && !push_any) assert (fb_stream == !push_cont);

      // The pointer passes a block only once its decoder windows are read
      if (fetch_adv && fetch_valid && !miss_rewind && !(sq_valid && older(squash_ptr, fetch_reg)))
        assert (fetch_done);
      if (fetch_adv) assert (fetch_valid);

      // After a late miss the decoder starts again at the missing PC
      if (restart_reg && real_push) begin
        assert (fb_ptr == restart_ptr_reg);
        assert (fb_start == rel_pc(start_reg[slot(restart_ptr_reg)], restart_rel_reg));
        assert (fb_stream);
      end
    end
  end

  // Invariants that close the induction. The break copy of a block is
  // written in the cycle after its enqueue.
  wire [PTR_W-1:0] tail_before = dec(tail_reg);

  function automatic logic copy_now(input logic [PTR_W-1:0] p);
    return copy_brk_reg[p[IDX_W-1:0]] && !(p2_valid_reg && p2_ptr_reg == p);
  endfunction

  always_comb begin
    if (!rst) begin
      assert (unpaired_reg == dut.bypass_pending_reg);
      assert (dut.plan_off_reg == (dut.owned_reg || dut.bypassed_reg));
      assert (tail_reg[IDX_W-1:0] < `BR_FTQ_DEPTH && fetch_reg[IDX_W-1:0] < `BR_FTQ_DEPTH);
      assert (oldest_reg[IDX_W-1:0] < `BR_FTQ_DEPTH && probe_reg[IDX_W-1:0] < `BR_FTQ_DEPTH);
      assert (count <= DEPTH);
      assert (fetch_age <= count);
      assert (distance(oldest_reg, probe_reg) <= count);
      if (unpaired_reg)
        assert (!p2_valid_reg && !dut.verdict_valid_reg && dut.bypass_ptr_reg == tail_reg &&
                dut.bypass_start_reg == `BR_VA_W'(fire_pc_reg) &&
                dut.bypass_win_reg == dut.bypass_start_reg[`BR_VA_W-1:5] &&
                dut.bypass_stream_reg == dut.bypass_new_reg);
      if (unpaired_reg && !dut.miss_seen_reg)
        assert (!fetch_valid && dut.widx_reg == 2'd0 && !dut.bypassed_reg &&
                dut.bypass_new_reg == !dut.owned_reg);
      if (dut.verdict_here_reg) assert (dut.verdict_valid_reg);
      if (dut.verdict_here_reg && !p2_valid_reg && !dut.verdict_drop_reg) assert (!fetch_valid);
      if (dut.verdict_valid_reg && p2_valid_reg && !dut.verdict_drop_reg)
        assert (fetch_valid && fetch_reg == p2_ptr_reg);
      if (dut.verdict_valid_reg && p2_valid_reg && !dut.verdict_drop_reg)
        assert (dut.bypassed_reg && read_any_reg[fetch_slot]);
      if ((dut.widx_now != 2'd0 || dut.bypassed_now) && !(dut.verdict_here_reg && !p2_valid_reg))
        assert (fetch_valid);
      if (dut.bypassed_now) assert (dut.widx_now == 2'd1 || dut.widx_now == 2'd2);
      // Only a back-end squash leaves a block done
      if (dut.widx_now == 2'd3) assert (dut.fetch_break);
      if (dut.owned_reg) assert (!dut.stream_reg);
      if (!fetch_valid) assert (dut.owned_reg == cont_tail);
      if (unpaired_reg) assert (dut.bypass_two_reg == !(&dut.bypass_win_reg[6:0]));
      if (count != 0)
        assert (tail_break_reg == (brk_reg[slot(dec(tail_reg))] || copy_now(tail_before)));
      for (int k = 0; k < DEPTH; k++) begin
        if (live_at[k]) begin
          logic [1:0] s;
          s = slot_at[k];
          assert (uncovered_reg[s][4] || uncovered_reg[s][3:0] >= start_reg[s][4:1]);
          assert (end_reg[s] > {2'b0, start_reg[s][4:1]} && end_reg[s] <= 6'd34);
          if (read_any_reg[s]) assert (read_next_reg[s] != 2'd0);
          if (!older(ptr_at[k], probe_reg))
            assert (!present_reg[s] && uncovered_reg[s] == {1'b0, start_reg[s][4:1]});
          if (older(ptr_at[k], probe_reg)) assert (!pinned_reg[s]);
          if (pinned_reg[s]) assert (!cont_at[k] && read_any_reg[s]);
          if (k < int'(fetch_age)) assert (done_at[k]);
          if (k < int'(fetch_age)) assert (cont_at[k] || older(ptr_at[k], probe_reg) || pinned_reg[s]);
          if (k > int'(fetch_age)) assert (!read_any_reg[s]);
          if (k == int'(fetch_age)) begin
            if (dut.widx_now == 2'd0) assert (!read_any_reg[s]);
            if (dut.widx_now == 2'd1 || dut.widx_now == 2'd2)
              assert (read_any_reg[s] && read_next_reg[s] == dut.widx_now);
            if (dut.widx_now == 2'd3) assert (done_at[k]);
            // Normal reads stop short of a block's end only when more is left,
            // unless a squash cut the block since
            if (!dut.bypassed_now && dut.widx_now != 2'd0 && dut.widx_now != 2'd3)
              assert (last_at[k] >= dut.widx_now || dut.fetch_break);
            if (dut.widx_now != 2'd0)
              assert (cont_at[k] || older(ptr_at[k], probe_reg) ||
                      (pinned_reg[s] && (dut.bypassed_now || dut.widx_now == 2'd3)));
            if (dut.bypassed_now && !cont_at[k])
              assert (pinned_reg[s] || (older(ptr_at[k], probe_reg) && !present_reg[s] &&
                                        uncovered_reg[s] == {1'b0, start_reg[s][4:1]}));
            if (dut.widx_now != 2'd3) assert (dut.owned_reg == cont_at[k]);
          end
          if (k + 1 < int'(count))
            assert (fresh_reg[slot_at[k+1]] == (brk_reg[s] || copy_now(ptr_at[k])));
        end
      end
      if (restart_reg) begin
        assert (fetch_valid && fetch_reg == restart_ptr_reg && dut.widx_reg == 2'd0);
        assert (older(restart_ptr_reg, probe_reg));
        assert (!present_reg[fetch_slot] && uncovered_reg[fetch_slot] == restart_rel_reg);
        assert ({1'b0, restart_rel_reg} < end_reg[fetch_slot]);
        for (int k = 0; k < DEPTH; k++) if (k == int'(fetch_age)) assert (!cont_at[k]);
      end
    end
  end

  // Reachability
  always_comb begin
    if (!rst) begin
      // A block read whole by the decoder, two windows or more
      cover (real_push && fb_last && push_any && push_first == 2'd0 && push_cont);
      cover (real_push && fb_last && !push_cont && push_first == 2'd0 && push_last != 2'd0 &&
             fb_start[4:1] == push_block_start[4:1] && push_any);
      // A block served wholly from the cache: skipped, never read
      cover (fetch_adv && fetch_valid && !fb_push && present_reg[fetch_slot] && !dut.bypassed_now);
      // A partial hit: the decoder reads only the tail
      cover (real_push && !push_any && !push_cont && push_first == 2'd1);
      cover (real_push && !push_any && !push_cont && push_first == 2'd0 &&
             fb_start[4:1] != push_block_start[4:1]);
      // A late miss and the restart at its PC
      cover (restart_reg && real_push && restart_rel_reg[4]);
      cover (restart_reg && real_push && !restart_rel_reg[4] && dut.widx_reg == 2'd0);
      // A kept bypass read, on a new stream and in the decoder's stretch,
      // and one the probe's lookup drops
      cover (bypass_kept && !cont_tail);
      cover (bypass_kept && cont_tail);
      cover (bv_valid && bv_drop);
    end
  end

endmodule
