// Micro-op cache path of the selector. U1 walks the stream's line chain in
// br_uoc, one lookup per cycle, and U3 cuts each returned line to its blocks
// and to the plan the probe left (first uncovered PC per block) before it
// offers the micro-ops to the merge. We keep our own copy of the FTQ fields
// we need and a small queue that shadows the lines in_block br_uoc.
`include "br_defs.vh"

module br_sel_uoc (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire [  `BR_SQSRC_W-1:0] sq_src,

    // FTQ enqueue
    input wire                     enq_valid,
    input wire                     enq_ready,
    input wire [     `BR_VA_W-1:0] enq_start,
    input wire [    `BR_REL_W-1:0] enq_end_rel,
    input wire                     enq_taken,
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,

    // Probe results
    input wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input wire                     pr_valid,
    input wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input wire                     pr_present,
    // Only PC[8:1] is kept: a plan is compared in_block its own block
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `BR_VA_W-1:0] pr_uncovered_pc,
    /* verilator lint_on UNUSEDSIGNAL */

    // U1 lookup
    output wire                    ul_valid,
    output wire [    `BR_VA_W-1:0] ul_pc,
    input  wire                    ul_ready,
    input  wire                    ul_hit,
    input  wire [`BR_UOC_VB_W-1:0] ul_vb,

    // U3 line
    input  wire                              ud_valid,
    input  wire [              `BR_VA_W-1:0] ud_pc,
    input  wire [       `BR_UOC_COUNT_W-1:0] ud_count,
    input  wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] ud_uop,
    output wire                              ud_ready,
    output wire                              ud_flush,

    // Late miss
    output wire                     lm_valid,
    output reg  [`BR_FTQ_PTR_W-1:0] lm_ptr,
    output reg  [     `BR_VA_W-1:0] lm_pc,

    // Predecode correction request
    output wire                     pd_valid,
    output reg  [`BR_FTQ_PTR_W-1:0] pd_ptr,
    output reg  [    `BR_REL_W-1:0] pd_rel,
    output reg  [    `BR_REL_W-1:0] pd_end_rel,
    output reg  [     `BR_VA_W-1:0] pd_target,

    // Micro-ops for the merge
    output reg  [              `BR_LANES-1:0] u3_valid,
    output reg  [    `BR_LANES*`BR_UOP_W-1:0] u3_uop,
    output reg  [     `BR_LANES*`BR_VA_W-1:0] u3_pc,
    output reg  [`BR_LANES*`BR_FTQ_PTR_W-1:0] u3_ptr,
    input  wire                               u3_ready
);

  `include "br_func.vh"

  localparam DEPTH = `BR_FTQ_DEPTH;
  localparam IDX_W = `BR_FTQ_IDX_W;
  // The block copies have an entry for every index value, so no read can
  // pass their end. Entries past the FTQ depth are never written.
  localparam COPIES = 1 << IDX_W;
  localparam LANES = `BR_LANES;
  localparam UOP_W = `BR_UOP_W;
  localparam VA_W = `BR_VA_W;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam REL_W = `BR_REL_W;
  localparam VB_W = `BR_UOC_VB_W;
  // PC[8:1]: halfword distances in_block a block and a line fit in 8 bits
  localparam HW_W = 8;
  localparam HW_LSB = 1;
  // PC[6:5]: the start window bits that turn a PC into a rel
  localparam BASE_W = 2;
  localparam BASE_LSB = 5;
  localparam LOFF_LSB = 60;
  localparam LOFF_W = 4;
  localparam KIND_LSB = 56;
  localparam FKIND_LSB = 51;
  // Blocks a line is resolved against in one U3 pass
  localparam SPAN = 4;
  localparam BLK_W = 2;
  localparam LANE_IDX_W = `BR_LANE_IDX_W;
  // Lines in flight in_block br_uoc, at most three, with a spare
  localparam SHADOW = 4;

  // PC[5:0] take the halfword add, PC[47:6] only an increment
  localparam LOW_W = 6;
  localparam HIGH_W = VA_W - LOW_W;

  integer i;
  integer j;
  integer level;
  integer bit_index;

  // Increment with a log-depth carry. Written out because synthesis maps a
  // plain "+ 1" on these paths to a ripple chain that misses the clock.
  function [HIGH_W-1:0] increment;
    input [HIGH_W-1:0] value;
    reg [HIGH_W-1:0] ones;
    begin
      ones = value;
      for (level = 1; level < HIGH_W; level = level * 2)
      for (bit_index = HIGH_W - 1; bit_index >= level; bit_index = bit_index - 1)
      ones[bit_index] = ones[bit_index] & ones[bit_index-level];
      increment = value ^ {ones[HIGH_W-2:0], 1'b1};
    end
  endfunction

  // Halfword compares on 8-bit distances taken modulo 256

  function hw_positive;
    input [HW_W-1:0] d;
    begin
      hw_positive = (d != {HW_W{1'b0}}) && !d[HW_W-1];
    end
  endfunction

  // Offset s from the line entry is at or past the signed distance d
  function at_or_past;
    input [VB_W-1:0] s;
    input [HW_W-1:0] d;
    begin
      at_or_past = d[HW_W-1] || ({{(HW_W - VB_W) {1'b0}}, s} >= d);
    end
  endfunction

  // p lies before limit. In a full FTQ the oldest block has the tail's
  // index with the other wrap, which the plain age compare does not order.
  function ahead_of;
    input [PTR_W-1:0] p;
    input [PTR_W-1:0] limit;
    begin
      ahead_of = br_ptr_older(p, limit) || (p == {~limit[PTR_W-1], limit[IDX_W-1:0]});
    end
  endfunction

  // Pointer plus a small step, all steps side by side rather than chained
  function [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] p;
    input [2:0] step;
    reg [IDX_W:0] sum;
    begin
      sum = {1'b0, p[IDX_W-1:0]} + {{(IDX_W - 2) {1'b0}}, step};
      if (sum >= DEPTH) ptr_add = {~p[PTR_W-1], sum[IDX_W-1:0] - DEPTH[IDX_W-1:0]};
      else ptr_add = {p[PTR_W-1], sum[IDX_W-1:0]};
    end
  endfunction

  // Block copies
  reg [COPIES*VA_W-1:0] start_reg;
  reg [COPIES*REL_W-1:0] end_rel_reg;
  reg [COPIES-1:0] brk_reg;
  reg [COPIES-1:0] taken_reg;
  reg [COPIES-1:0] stream_reg;
  reg [COPIES-1:0] present_reg;
  reg [COPIES*HW_W-1:0] uncovered_reg;

  // The copy keeps a block's end as a rel, so a squash writes it without
  // reading the block's start
  function [HW_W-1:0] end_hw;
    input [3:0] start_bits;
    input [REL_W-1:0] end_rel;
    begin
      end_hw = {start_bits, 4'b0000} + {2'b00, end_rel};
    end
  endfunction

  wire enq_fire = enq_valid && enq_ready && !sq_valid;
  wire [IDX_W-1:0] tail_idx = tail_ptr[IDX_W-1:0];
  wire [HW_W-1:0] enq_end_hw = {enq_start[BASE_LSB+3:BASE_LSB], 4'b0000} + {2'b00, enq_end_rel};

  wire [IDX_W-1:0] sq_idx = sq_ptr[IDX_W-1:0];
  wire [REL_W-1:0] sq_end_rel = sq_rel + {{(REL_W - 1) {1'b0}}, sq_keep};
  wire [BASE_W-1:0] sq_base = start_reg[sq_idx*VA_W+BASE_LSB+:BASE_W];

  // The probe may report the block being enqueued in its enqueue cycle
  wire pr_live = pr_valid && (ahead_of(pr_ptr, tail_ptr) || (enq_fire && (pr_ptr == tail_ptr)));
  wire [IDX_W-1:0] pr_idx = pr_ptr[IDX_W-1:0];

  // Late miss from U1
  reg lm_valid_reg;
  reg lm_set;
  reg [PTR_W-1:0] lm_set_ptr;
  reg [VA_W-1:0] lm_set_pc;
  wire [IDX_W-1:0] lm_idx = lm_ptr[IDX_W-1:0];

  // A squash rewrites the end of N to just past its kept instruction and
  // marks the break, so lanes past the squash point fall behind a taken end
  // and no line cut needs to be kept per shadow entry.
  always @(posedge clk) begin
    if (enq_fire) begin
      start_reg[tail_idx*VA_W+:VA_W] <= enq_start;
      end_rel_reg[tail_idx*REL_W+:REL_W] <= enq_end_rel;
      brk_reg[tail_idx] <= enq_taken;
      taken_reg[tail_idx] <= enq_taken;
      stream_reg[tail_idx] <= enq_taken;
    end
    if (sq_valid) begin
      end_rel_reg[sq_idx*REL_W+:REL_W] <= sq_end_rel;
      brk_reg[sq_idx] <= 1'b1;
      taken_reg[sq_idx] <= 1'b0;
      stream_reg[sq_idx] <= sq_src != `BR_SQSRC_PREDECODE;
    end
  end

  // Plan copy. Until the probe result lands a block counts as uncovered
  // from its start, as in the FTQ. A late miss uncovers from its PC one
  // cycle later, from the lm outputs, which keeps the U3 decision off the
  // write enables; U1 and U3 have left that block by then.
  always @(posedge clk) begin
    if (enq_fire) begin
      present_reg[tail_idx] <= 1'b0;
      uncovered_reg[tail_idx*HW_W+:HW_W] <= enq_start[HW_LSB+:HW_W];
    end
    if (pr_live) begin
      present_reg[pr_idx] <= pr_present;
      uncovered_reg[pr_idx*HW_W+:HW_W] <= pr_uncovered_pc[HW_LSB+:HW_W];
    end
    if (lm_valid_reg) begin
      present_reg[lm_idx] <= 1'b0;
      uncovered_reg[lm_idx*HW_W+:HW_W] <= lm_pc[HW_LSB+:HW_W];
    end
  end

  // U1 position: PC X in block N. With start set, X is N's start and has not
  // been loaded yet because N was not enqueued. With seek set, N is not
  // served at all and we look for the next stream start after it.
  reg [PTR_W-1:0] u1_ptr_reg;
  reg [PTR_W-1:0] u1_ptr_next;
  reg [VA_W-1:0] u1_pc_reg;
  reg [VA_W-1:0] u1_pc_next;
  reg u1_start_reg;
  reg u1_start_next;
  reg u1_seek_reg;
  reg u1_seek_next;
  reg u1_tried_reg;
  reg u1_tried_next;

  wire [PTR_W-1:0] u1_ptr1 = br_ptr_inc(u1_ptr_reg);
  wire [PTR_W-1:0] u1_ptr2 = ptr_add(u1_ptr_reg, 3'd2);
  wire [IDX_W-1:0] u1_idx0 = u1_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] u1_idx1 = u1_ptr1[IDX_W-1:0];
  wire [IDX_W-1:0] u1_idx2 = u1_ptr2[IDX_W-1:0];

  // Candidate blocks N, N+1 and N+2, the block being enqueued bypassed.
  // The bypass leaves out the squash, which only holds the final state.
  wire enq_offer = enq_valid && enq_ready;
  wire u1_byp0 = enq_offer && (u1_ptr_reg == tail_ptr);
  wire u1_byp1 = enq_offer && (u1_ptr1 == tail_ptr);
  wire u1_byp2 = enq_offer && (u1_ptr2 == tail_ptr);
  wire u1_live0 = ahead_of(u1_ptr_reg, tail_ptr);
  wire u1_ready1 = ahead_of(u1_ptr1, tail_ptr) || u1_byp1;
  wire u1_ready2 = ahead_of(u1_ptr2, tail_ptr) || u1_byp2;

  wire [VA_W-1:0] u1_start0 = u1_byp0 ? enq_start : start_reg[u1_idx0*VA_W+:VA_W];
  wire [VA_W-1:0] u1_start1 = u1_byp1 ? enq_start : start_reg[u1_idx1*VA_W+:VA_W];
  wire [VA_W-1:0] u1_start2 = u1_byp2 ? enq_start : start_reg[u1_idx2*VA_W+:VA_W];
  wire [HW_W-1:0] u1_end0 = u1_byp0 ? enq_end_hw : end_hw(
      start_reg[u1_idx0*VA_W+BASE_LSB+:4], end_rel_reg[u1_idx0*REL_W+:REL_W]
  );
  wire [HW_W-1:0] u1_end1 = u1_byp1 ? enq_end_hw : end_hw(
      start_reg[u1_idx1*VA_W+BASE_LSB+:4], end_rel_reg[u1_idx1*REL_W+:REL_W]
  );
  wire u1_brk0 = u1_byp0 ? enq_taken : brk_reg[u1_idx0];
  wire u1_brk1 = u1_byp1 ? enq_taken : brk_reg[u1_idx1];
  wire u1_stream0 = u1_byp0 ? enq_taken : stream_reg[u1_idx0];
  wire u1_known0 = ahead_of(u1_ptr_reg, probe_ptr);
  wire u1_present0 = present_reg[u1_idx0];
  wire [HW_W-1:0] u1_uncovered0 = uncovered_reg[u1_idx0*HW_W+:HW_W];

  // The lookup PC is a register, or the start of the block being enqueued
  wire [VA_W-1:0] u1_cur_pc = u1_start_reg ? enq_start : u1_pc_reg;
  wire [HW_W-1:0] u1_cur_hw = u1_cur_pc[HW_LSB+:HW_W];
  wire [HW_W-1:0] u1_to_end0 = u1_end0 - u1_cur_hw;
  wire [HW_W-1:0] u1_to_end1 = u1_end1 - u1_cur_hw;
  wire [HW_W-1:0] u1_to_uncovered0 = u1_uncovered0 - u1_cur_hw;

  wire u1_in0 = hw_positive(u1_to_end0);
  wire u1_plan_stop = u1_known0 && !u1_present0 && !hw_positive(u1_to_uncovered0);

  // U1 waits while U3 offers a line that stops the stream or ends at a
  // stale taken end, for the cycle after such a stop, and while a
  // correction waits for its squash.
  wire head_halt;
  reg pd_pending_reg;
  reg stop_pending_reg;
  reg [PTR_W-1:0] stop_ptr_reg;
  wire u1_halt = rst || pd_pending_reg || stop_pending_reg;

  wire u1_at_pos = !u1_seek_reg && (u1_start_reg ? u1_byp0 : (u1_live0 || u1_byp0));
  wire u1_step_seek = !u1_halt && u1_seek_reg && (u1_live0 || u1_byp0);
  wire u1_step_load = !u1_halt && !u1_seek_reg && u1_start_reg && u1_live0;
  wire u1_step_norm = !u1_halt && u1_at_pos && !u1_in0;
  wire u1_step_stop = !u1_halt && u1_at_pos && u1_in0 && u1_plan_stop;
  wire u1_plan_wait = u1_tried_reg && !u1_known0;

  // No lookup in a squash cycle. The squash and the U3 halt only select the
  // final U1 state, off the next-line path. A lookup taken during the halt
  // repeats once the halt ends, so its line is kept as dead: the halt stays
  // off ul_valid, which br_uoc uses deep in its tag update.
  wire u1_want = !u1_halt && u1_at_pos && u1_in0 && !u1_plan_stop && !u1_plan_wait;
  assign ul_valid = u1_want && !sq_valid;
  assign ul_pc = u1_cur_pc;

  wire u1_look = u1_want && ul_ready;
  wire u1_hit = u1_look && ul_hit;
  wire u1_miss = u1_look && !ul_hit;

  // Next line: entry + 2*VB, or the start of the block after a taken end
  // that the line reaches. The end compares use distances that are ready
  // before the tag match, so only a 5-bit compare follows ul_vb.
  wire [LOW_W:0] u1_low_end = {1'b0, u1_cur_pc[LOW_W-1:0]} + {1'b0, ul_vb, 1'b0};
  wire [HIGH_W-1:0] u1_high = u1_cur_pc[VA_W-1:LOW_W];
  wire [HIGH_W-1:0] u1_high_inc = increment(u1_high);
  wire [VA_W-1:0] u1_line_end = {u1_low_end[LOW_W] ? u1_high_inc : u1_high, u1_low_end[LOW_W-1:0]};
  wire u1_reach0 = at_or_past(ul_vb, u1_to_end0);
  wire u1_reach1 = u1_ready1 && at_or_past(ul_vb, u1_to_end1);

  always @* begin
    u1_ptr_next   = u1_ptr_reg;
    u1_pc_next    = u1_pc_reg;
    u1_start_next = u1_start_reg;
    u1_seek_next  = u1_seek_reg;
    u1_tried_next = u1_tried_reg;
    lm_set        = 1'b0;
    lm_set_ptr    = u1_ptr_reg;
    lm_set_pc     = u1_cur_pc;

    if (u1_step_seek || u1_step_stop || (u1_miss && u1_known0)) begin
      // Leave N: the next block is looked at only if it starts a stream
      lm_set        = u1_miss;
      u1_ptr_next   = u1_ptr1;
      u1_seek_next  = !u1_stream0;
      u1_tried_next = 1'b0;
      u1_pc_next    = u1_start1;
      u1_start_next = !u1_ready1;
    end else if (u1_step_load) begin
      u1_pc_next    = u1_start0;
      u1_start_next = 1'b0;
    end else if (u1_step_norm) begin
      u1_ptr_next = u1_ptr1;
      if (u1_brk0) begin
        u1_pc_next    = u1_start1;
        u1_start_next = !u1_ready1;
      end
    end else if (u1_hit) begin
      u1_tried_next = 1'b0;
      if (u1_reach0 && u1_brk0) begin
        u1_ptr_next   = u1_ptr1;
        u1_pc_next    = u1_start1;
        u1_start_next = !u1_ready1;
      end else if (u1_reach0 && u1_reach1 && u1_brk1) begin
        u1_ptr_next   = u1_ptr2;
        u1_pc_next    = u1_start2;
        u1_start_next = !u1_ready2;
      end else begin
        // A line that runs past N+1 leaves N tentative, U1 steps it later
        u1_ptr_next   = u1_reach0 ? (u1_reach1 ? u1_ptr2 : u1_ptr1) : u1_ptr_reg;
        u1_pc_next    = u1_line_end;
        u1_start_next = 1'b0;
      end
    end else if (u1_miss) begin
      // The plan is not known yet: wait for it before looking again
      u1_tried_next = 1'b1;
      u1_pc_next    = u1_cur_pc;
      u1_start_next = 1'b0;
    end else if (!u1_halt && u1_start_reg && u1_byp0) begin
      u1_pc_next    = enq_start;
      u1_start_next = 1'b0;
    end
  end

  // Shadow of the lines inside br_uoc, oldest in entry 0. The entries move
  // down when U3 takes a line, so U3 reads its line from fixed registers.
  reg [SHADOW-1:0] sh_valid_reg;
  reg [SHADOW-1:0] sh_dead_reg;
  reg [SHADOW*PTR_W-1:0] sh_ptr_reg;
  reg [SHADOW*HW_W-1:0] sh_hw_reg;
  reg [SHADOW*VB_W-1:0] sh_vb_reg;
  reg [SHADOW*BASE_W-1:0] sh_base_reg;

  wire [HW_W-1:0] head_hw = sh_hw_reg[HW_W-1:0];
  wire [VB_W-1:0] head_vb = sh_vb_reg[VB_W-1:0];
  wire head_valid = sh_valid_reg[0];

  // The rest of a line taken in passes is dead when a squash removes its
  // base block, as the block copies past that point no longer belong to it
  reg base_moved_reg;
  reg moved_dead_reg;
  reg [(SPAN+1)*PTR_W-1:0] view_ptr_reg;
  wire rest_removed = base_moved_reg && sq_valid && (sq_backend || ahead_of(
      sq_ptr, view_ptr_reg[PTR_W-1:0]
  ));
  wire head_dead = sh_dead_reg[0] || moved_dead_reg;

  // Squash of shadow entries: a line is dead when its entry is removed
  reg [SHADOW-1:0] sh_removed;
  reg [REL_W-1:0] sh_rel;
  reg sh_all_removed;

  always @* begin
    sh_all_removed = 1'b1;
    for (i = 0; i < SHADOW; i = i + 1) begin
      sh_rel = sh_hw_reg[i*HW_W+:REL_W] - {sh_base_reg[i*BASE_W+:BASE_W], 4'b0000};
      sh_removed[i] = sq_valid &&
          (sq_backend || br_squashed(sh_ptr_reg[i*PTR_W+:PTR_W], sh_rel, sq_ptr, sq_rel, sq_keep));
      if (sh_valid_reg[i] && !sh_removed[i] && !sh_dead_reg[i]) sh_all_removed = 1'b0;
    end
  end

  // U3 looks at blocks N to N+3 of the head line. A line that runs past
  // them is taken in passes, the next one starting at the block after them.
  // The blocks' fields sit in registers (the view), read from the block
  // copies one cycle ahead with that cycle's copy writes forwarded, for the
  // head of the next cycle: the same line, or the next one when U3 takes
  // the head. A line that becomes head otherwise, or starts a new pass,
  // waits one cycle for its view. This keeps the copy reads off U3's path
  // into the merge.
  reg view_valid_reg;
  reg [SPAN*HW_W-1:0] view_to_end_reg;
  reg [SPAN*HW_W-1:0] view_to_uncovered_reg;
  reg [SPAN-1:0] view_live_reg;
  reg [SPAN-1:0] view_known_reg;
  reg [SPAN-1:0] view_brk_reg;
  reg [SPAN-1:0] view_taken_reg;
  reg [SPAN-1:0] view_present_reg;
  reg [SPAN*BASE_W-1:0] view_base_reg;

  reg [PTR_W-1:0] blk_ptr[0:SPAN];
  reg [SPAN-1:0] blk_live;
  reg [SPAN-1:0] blk_brk;
  reg [SPAN-1:0] blk_taken;
  reg [SPAN-1:0] blk_known;
  reg [SPAN-1:0] blk_present;
  reg [HW_W-1:0] blk_to_end[0:SPAN-1];
  reg [HW_W-1:0] blk_to_uncovered[0:SPAN-1];
  reg [BASE_W-1:0] blk_base[0:SPAN-1];

  always @* begin
    for (j = 0; j <= SPAN; j = j + 1) blk_ptr[j] = view_ptr_reg[j*PTR_W+:PTR_W];
    for (j = 0; j < SPAN; j = j + 1) begin
      blk_live[j] = view_valid_reg && view_live_reg[j];
      blk_known[j] = view_known_reg[j];
      blk_brk[j] = view_brk_reg[j];
      blk_taken[j] = view_taken_reg[j];
      blk_present[j] = view_present_reg[j];
      blk_to_end[j] = view_to_end_reg[j*HW_W+:HW_W];
      blk_to_uncovered[j] = view_to_uncovered_reg[j*HW_W+:HW_W];
      blk_base[j] = view_base_reg[j*BASE_W+:BASE_W];
    end
  end

  // Lane fields
  reg [VB_W-1:0] lane_off[0:LANES-1];
  reg [VB_W-1:0] lane_end[0:LANES-1];
  reg [VB_W-1:0] lane_last_start[0:LANES-1];
  reg [LANES-1:0] lane_in;
  reg [LANES-1:0] lane_last;
  reg [LANES-1:0] lane_jump;
  reg [`BR_KIND_W-1:0] lane_kind;
  reg [`BR_FKIND_W-1:0] lane_fkind;
  reg [6:0] lane_opcode;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_off[i] = {1'b0, ud_uop[i*UOP_W+LOFF_LSB+:LOFF_W]};
      lane_in[i] = i < ud_count;
      lane_last[i] = ud_uop[i*UOP_W+`BR_UOP_LAST];
      lane_kind = ud_uop[i*UOP_W+KIND_LSB+:`BR_KIND_W];
      lane_fkind = ud_uop[i*UOP_W+FKIND_LSB+:`BR_FKIND_W];
      lane_opcode = ud_uop[i*UOP_W+:7];
      // A fused pair ends with its second instruction, which starts where
      // the first one ends
      if (lane_kind == `BR_KIND_FUSED) begin
        lane_jump[i] = (lane_fkind == `BR_FKIND_AUIPC_JALR) || (lane_fkind == `BR_FKIND_AUIPC_JR);
        lane_last_start[i] = lane_off[i] + (ud_uop[i*UOP_W+`BR_UOP_RVC] ? 5'd1 : 5'd2);
      end else begin
        lane_jump[i] = (lane_kind != `BR_KIND_EXC) &&
            ((lane_opcode == 7'b1100011) || (lane_opcode == 7'b1101111) || (lane_opcode == 7'b1100111));
        lane_last_start[i] = lane_off[i];
      end
    end
    // An instruction ends where the next one starts, the line's last at VB
    for (i = 0; i < LANES; i = i + 1) begin
      if ((i < LANES - 1) && (i + 1 < ud_count)) lane_end[i] = lane_off[i+1];
      else lane_end[i] = head_vb;
    end
  end

  // Lane status. A lane is offered when its block is resolved, enqueued,
  // probed and covers it. The first lane that is not offered decides the
  // line: wait for the FTQ, drop behind a taken end, stop at the plan's
  // uncovered PC, or take the rest in a pass that starts SPAN blocks on.
  reg [LANES-1:0] lane_offer;
  reg [LANES-1:0] lane_wait;
  reg [LANES-1:0] lane_stop;
  reg [LANES-1:0] lane_over;
  reg [LANES-1:0] lane_pd;
  reg [BLK_W-1:0] lane_blk[0:LANES-1];

  // Every compare of a lane against every block runs side by side, and the
  // block the lane falls in only picks the results.
  reg [SPAN-1:0] at_end;
  reg [SPAN-1:0] at_uncovered;
  reg [SPAN-1:0] reaches_end;
  reg [SPAN-1:0] ends_at_end;
  reg [SPAN-1:0] passed;
  reg [SPAN-1:0] in_block;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      for (j = 0; j < SPAN; j = j + 1) begin
        at_end[j] = at_or_past(lane_off[i], blk_to_end[j]);
        at_uncovered[j] = at_or_past(lane_off[i], blk_to_uncovered[j]);
        reaches_end[j] = at_or_past(lane_end[i], blk_to_end[j]);
        ends_at_end[j] = {3'b000, lane_end[i]} == blk_to_end[j];
      end

      // passed[j]: the lane lies past blocks 0 to j-1, none of them ends taken
      passed[0] = 1'b1;
      for (j = 1; j < SPAN; j = j + 1) passed[j] = passed[j-1] && at_end[j-1] && !blk_brk[j-1];
      for (j = 0; j < SPAN; j = j + 1) in_block[j] = passed[j] && blk_live[j] && !at_end[j];

      lane_over[i] = passed[SPAN-1] && blk_live[SPAN-1] && at_end[SPAN-1] && !blk_brk[SPAN-1];
      lane_wait[i] = 1'b0;
      lane_stop[i] = 1'b0;
      lane_offer[i] = 1'b0;
      lane_pd[i] = 1'b0;
      lane_blk[i] = {BLK_W{1'b0}};
      for (j = 0; j < SPAN; j = j + 1) begin
        if (passed[j] && !blk_live[j]) lane_wait[i] = 1'b1;
        if (in_block[j]) begin
          lane_blk[i] = j[BLK_W-1:0];
          if (!blk_known[j]) lane_wait[i] = 1'b1;
          else if (!blk_present[j] && at_uncovered[j]) lane_stop[i] = 1'b1;
          else lane_offer[i] = 1'b1;
          // An instruction that reaches a predicted-taken end must end
          // there and be a jump or branch, else the end is stale
          lane_pd[i] = blk_known[j] && (blk_present[j] || !at_uncovered[j]) && lane_last[i] &&
              blk_brk[j] && blk_taken[j] && reaches_end[j] && !(ends_at_end[j] && lane_jump[i]);
        end
      end
    end
  end

  // Offered prefix and the lane that ends it. Lanes before first_lane were
  // taken in an earlier cycle: a line whose later blocks are not enqueued
  // or probed yet offers its resolved lanes and keeps the rest, so the first
  // micro-ops after a redirect do not wait for the next block.
  reg [LANE_IDX_W-1:0] first_lane_reg;
  reg [LANES-1:0] prefix;
  reg [LANE_IDX_W:0] prefix_count;
  reg line_wait;
  reg line_stop;
  reg line_over;
  reg line_pd;
  reg [LANE_IDX_W-1:0] act_lane;

  // A lane ends the offer when it is in the line, not before first_lane and
  // not offered. Every lane looks at all lanes before it at once.
  reg [LANES-1:0] lane_bad;
  reg [LANES-1:0] bad_before;
  reg [LANES-1:0] first_bad;

  always @* begin
    for (i = 0; i < LANES; i = i + 1)
    lane_bad[i] = lane_in[i] && (i >= first_lane_reg) && !lane_offer[i];
    bad_before[0] = 1'b0;
    for (i = 1; i < LANES; i = i + 1) bad_before[i] = |(lane_bad & ((1 << i) - 1));
    line_wait = 1'b0;
    line_stop = 1'b0;
    line_over = 1'b0;
    line_pd = 1'b0;
    act_lane = {LANE_IDX_W{1'b0}};
    prefix_count = {(LANE_IDX_W + 1) {1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      prefix[i] = lane_in[i] && (i >= first_lane_reg) && lane_offer[i] && !bad_before[i];
      first_bad[i] = lane_bad[i] && !bad_before[i];
      prefix_count = prefix_count + {{LANE_IDX_W{1'b0}}, prefix[i]};
      line_pd = line_pd || (prefix[i] && lane_pd[i]);
      line_wait = line_wait || (first_bad[i] && lane_wait[i]);
      line_stop = line_stop || (first_bad[i] && lane_stop[i]);
      line_over = line_over || (first_bad[i] && lane_over[i]);
      if (first_bad[i]) act_lane = i[LANE_IDX_W-1:0];
    end
  end

  wire head_here = ud_valid && head_valid && !rst;
  wire head_offer = head_here && !head_dead;
  wire prefix_any = prefix != {LANES{1'b0}};
  assign head_halt = head_offer && !line_wait && !line_over && (line_stop || line_pd);

  wire head_pop = head_here && (head_dead || (!line_wait && !line_over && (!prefix_any || u3_ready)));
  wire head_part = head_offer && ((line_wait && prefix_any && u3_ready) ||
      (line_over && (!prefix_any || u3_ready)));
  assign ud_ready = head_pop;

  wire [HIGH_W-1:0] ud_high = ud_pc[VA_W-1:LOW_W];
  wire [HIGH_W-1:0] ud_high_inc = increment(ud_high);
  reg [LOW_W:0] lane_low;
  reg [VA_W-1:0] lane_pc[0:LANES-1];
  reg [LANE_IDX_W:0] from_lane;

  // Lanes move down by first_lane so the offer fills from lane 0
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_low   = {1'b0, ud_pc[LOW_W-1:0]} + {1'b0, lane_off[i], 1'b0};
      lane_pc[i] = {lane_low[LOW_W] ? ud_high_inc : ud_high, lane_low[LOW_W-1:0]};
    end
    for (i = 0; i < LANES; i = i + 1) begin
      from_lane = {1'b0, first_lane_reg} + i[LANE_IDX_W:0];
      u3_valid[i] = head_offer && !from_lane[LANE_IDX_W] && prefix[from_lane[LANE_IDX_W-1:0]];
      u3_uop[i*UOP_W+:UOP_W] = ud_uop[from_lane[LANE_IDX_W-1:0]*UOP_W+:UOP_W];
      u3_pc[i*VA_W+:VA_W] = lane_pc[from_lane[LANE_IDX_W-1:0]];
      u3_ptr[i*PTR_W+:PTR_W] = blk_ptr[{1'b0, lane_blk[from_lane[LANE_IDX_W-1:0]]}];
    end
  end

  always @(posedge clk) begin
    if (rst || ud_flush || head_pop) begin
      first_lane_reg <= {LANE_IDX_W{1'b0}};
      base_moved_reg <= 1'b0;
      moved_dead_reg <= 1'b0;
    end else if (head_part) begin
      first_lane_reg <= first_lane_reg + prefix_count[LANE_IDX_W-1:0];
      if (line_over) base_moved_reg <= 1'b1;
      if (line_over && sq_valid && (sq_backend || ahead_of(sq_ptr, blk_ptr[SPAN])))
        moved_dead_reg <= 1'b1;
    end
  end


  // Line actions, taken when the line leaves U3 unless a squash in the same
  // cycle removes the lane they name
  wire [PTR_W-1:0] act_ptr = blk_ptr[{1'b0, lane_blk[act_lane]}];
  wire [REL_W-1:0] act_low = lane_pc[act_lane][HW_LSB+:REL_W];

  // Predecode request fields of every lane, picked by the one lane whose
  // instruction reaches a stale end
  reg  [PTR_W-1:0] pd_blk_ptr;
  reg  [REL_W-1:0] pd_start_rel;
  reg  [REL_W-1:0] pd_end_rel_next;
  reg  [ VA_W-1:0] pd_target_next;
  reg  [REL_W-1:0] lane_base_rel;
  reg  [  LOW_W:0] lane_end_low;

  always @* begin
    pd_blk_ptr = {PTR_W{1'b0}};
    pd_start_rel = {REL_W{1'b0}};
    pd_end_rel_next = {REL_W{1'b0}};
    pd_target_next = {VA_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      lane_base_rel = {blk_base[lane_blk[i]], 4'b0000} - head_hw[REL_W-1:0];
      lane_end_low  = {1'b0, ud_pc[LOW_W-1:0]} + {1'b0, lane_end[i], 1'b0};
      if (prefix[i] && lane_pd[i]) begin
        pd_blk_ptr = pd_blk_ptr | blk_ptr[{1'b0, lane_blk[i]}];
        pd_start_rel = pd_start_rel | ({1'b0, lane_last_start[i]} - lane_base_rel);
        pd_end_rel_next = pd_end_rel_next | ({1'b0, lane_end[i]} - lane_base_rel);
        pd_target_next = pd_target_next |
            {lane_end_low[LOW_W] ? ud_high_inc : ud_high, lane_end_low[LOW_W-1:0]};
      end
    end
  end

  wire [REL_W-1:0] act_sq_rel = act_low - {sq_base, 4'b0000};
  wire act_squashed = sq_valid && (sq_backend || br_squashed(
      act_ptr, act_sq_rel, sq_ptr, sq_rel, sq_keep
  ));

  wire pop_stop = head_pop && !head_dead && line_stop && !act_squashed;
  // A correction whose line leaves in a squash cycle is dropped rather than
  // checked against the squash, which keeps the request off the long U3
  // path. The stale end then resolves as a misfetch at the back end.
  wire pop_pd = head_pop && !head_dead && line_pd && !sq_valid;
  // The lines behind a stop or a correction are marked dead and drain
  // through U3 rather than being flushed, which keeps this decision off
  // ud_flush and its fan-out. Behind a stop they are dead even when a squash
  // removes the stop lane, since they are younger still.
  wire pop_drop = head_pop && !head_dead && (line_stop || (line_pd && !sq_valid));

  // Squash of U1 and the pending correction
  wire [REL_W-1:0] u1_pos_low = (u1_start_reg || u1_seek_reg) ? u1_start0[HW_LSB+:REL_W] :
      u1_pc_reg[HW_LSB+:REL_W];
  wire [BASE_W-1:0] u1_base0 = u1_start0[BASE_LSB+:BASE_W];
  wire [REL_W-1:0] u1_pos_rel = u1_pos_low - {u1_base0, 4'b0000};
  wire u1_pos_in0 = u1_start_reg || u1_seek_reg || u1_in0;
  // A stop taken in the cycle before moves U1 back to the stop's block, and
  // a squash is then judged against that position
  wire stop_removed = sq_valid && (sq_backend || ahead_of(
      sq_ptr, stop_ptr_reg
  ) || (sq_ptr == stop_ptr_reg));
  wire u1_removed = stop_pending_reg ? stop_removed : sq_valid && (sq_backend || ahead_of(
      sq_ptr, u1_ptr_reg
  ) || ((sq_ptr == u1_ptr_reg) && (u1_seek_reg || !u1_pos_in0 || (u1_pos_rel > sq_rel) ||
                                   ((u1_pos_rel == sq_rel) && !sq_keep))));

  // A squash at or before the requested point settles the request
  wire pd_settled = sq_valid && (sq_backend || br_ptr_older(
      sq_ptr, pd_ptr
  ) || ((sq_ptr == pd_ptr) && (sq_rel <= pd_rel)));

  assign lm_valid = lm_valid_reg && !rst;
  assign pd_valid = pd_pending_reg && !rst;

  assign ud_flush = !rst && ((sq_valid && sh_all_removed && (sh_valid_reg != {SHADOW{1'b0}})) ||
      (sq_valid && sq_backend));

  // State
  reg [PTR_W-1:0] u1_ptr_final;
  reg [VA_W-1:0] u1_pc_final;
  reg u1_start_final;
  reg u1_seek_final;
  reg u1_tried_final;

  always @* begin
    u1_ptr_final   = u1_ptr_next;
    u1_pc_final    = u1_pc_next;
    u1_start_final = u1_start_next;
    u1_seek_final  = u1_seek_next;
    u1_tried_final = u1_tried_next;
    if (sq_valid || head_halt) begin
      u1_ptr_final   = u1_ptr_reg;
      u1_pc_final    = u1_pc_reg;
      u1_start_final = u1_start_reg;
      u1_seek_final  = u1_seek_reg;
      u1_tried_final = u1_tried_reg;
    end
    if (stop_pending_reg) begin
      u1_ptr_final   = stop_ptr_reg;
      u1_seek_final  = 1'b1;
      u1_start_final = 1'b0;
      u1_tried_final = 1'b0;
    end
    if (u1_removed) begin
      u1_ptr_final   = br_ptr_inc(sq_ptr);
      u1_seek_final  = 1'b0;
      u1_start_final = 1'b1;
      u1_tried_final = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      u1_ptr_reg <= {PTR_W{1'b0}};
      u1_start_reg <= 1'b1;
      u1_seek_reg <= 1'b0;
      u1_tried_reg <= 1'b0;
      lm_valid_reg <= 1'b0;
      stop_pending_reg <= 1'b0;
      pd_pending_reg <= 1'b0;
    end else begin
      u1_ptr_reg <= u1_ptr_final;
      u1_start_reg <= u1_start_final;
      u1_seek_reg <= u1_seek_final;
      u1_tried_reg <= u1_tried_final;
      lm_valid_reg <= lm_set && !sq_valid && !head_halt;
      stop_pending_reg <= pop_stop;
      if (pop_pd) pd_pending_reg <= 1'b1;
      else if (pd_settled) pd_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    u1_pc_reg <= u1_pc_final;
    stop_ptr_reg <= act_ptr;
    lm_ptr <= lm_set_ptr;
    lm_pc <= lm_set_pc;
    if (!pd_pending_reg) begin
      pd_ptr     <= pd_blk_ptr;
      pd_rel     <= pd_start_rel;
      pd_end_rel <= pd_end_rel_next;
      pd_target  <= pd_target_next;
    end
  end

  // View of the next cycle. Candidate 0 is the head's own blocks and
  // candidate 1 the blocks of the line behind it.
  reg [(SPAN+1)*PTR_W-1:0] cand_ptr[0:1];
  reg [HW_W-1:0] cand_hw[0:1];
  reg [SPAN*HW_W-1:0] cand_to_end[0:1];
  reg [SPAN*HW_W-1:0] cand_to_uncovered[0:1];
  reg [SPAN-1:0] cand_live[0:1];
  reg [SPAN-1:0] cand_known[0:1];
  reg [SPAN-1:0] cand_brk[0:1];
  reg [SPAN-1:0] cand_taken[0:1];
  reg [SPAN-1:0] cand_present[0:1];
  reg [SPAN*BASE_W-1:0] cand_base[0:1];
  reg [IDX_W-1:0] cand_idx;
  reg [HW_W-1:0] cand_end;
  reg [HW_W-1:0] cand_uncovered;
  integer c;

  always @* begin
    cand_ptr[0] = view_ptr_reg;
    cand_hw[0]  = head_hw;
    for (j = 0; j <= SPAN; j = j + 1)
    cand_ptr[1][j*PTR_W+:PTR_W] = ptr_add(sh_ptr_reg[PTR_W+:PTR_W], j[2:0]);
    cand_hw[1] = sh_hw_reg[HW_W+:HW_W];
    for (c = 0; c < 2; c = c + 1) begin
      for (j = 0; j < SPAN; j = j + 1) begin
        cand_idx = cand_ptr[c][j*PTR_W+:IDX_W];
        // Enqueued after this cycle: a squash keeps the blocks up to its own
        cand_live[c][j] = ahead_of(cand_ptr[c][j*PTR_W+:PTR_W], tail_ptr);
        if (sq_valid)
          cand_live[c][j] = cand_live[c][j] && !ahead_of(sq_ptr, cand_ptr[c][j*PTR_W+:PTR_W]);
        else if (enq_fire && (cand_ptr[c][j*PTR_W+:PTR_W] == tail_ptr)) cand_live[c][j] = 1'b1;
        // Probed after this cycle: passed by the probe pointer, or reported now
        cand_known[c][j] = ahead_of(cand_ptr[c][j*PTR_W+:PTR_W], probe_ptr) ||
            (pr_live && (cand_ptr[c][j*PTR_W+:PTR_W] == pr_ptr));
        cand_end = end_hw(start_reg[cand_idx*VA_W+BASE_LSB+:4], end_rel_reg[cand_idx*REL_W+:REL_W]);
        cand_uncovered = uncovered_reg[cand_idx*HW_W+:HW_W];
        cand_brk[c][j] = brk_reg[cand_idx];
        cand_taken[c][j] = taken_reg[cand_idx];
        cand_present[c][j] = present_reg[cand_idx];
        cand_base[c][j*BASE_W+:BASE_W] = start_reg[cand_idx*VA_W+BASE_LSB+:BASE_W];
        // Copy writes of this cycle, in the order the copies take them
        if (enq_fire && (cand_idx == tail_idx)) begin
          cand_end = enq_end_hw;
          cand_uncovered = enq_start[HW_LSB+:HW_W];
          cand_brk[c][j] = enq_taken;
          cand_taken[c][j] = enq_taken;
          cand_present[c][j] = 1'b0;
          cand_base[c][j*BASE_W+:BASE_W] = enq_start[BASE_LSB+:BASE_W];
        end
        if (sq_valid && (cand_idx == sq_idx)) begin
          cand_end = end_hw(start_reg[cand_idx*VA_W+BASE_LSB+:4], sq_end_rel);
          cand_brk[c][j] = 1'b1;
          cand_taken[c][j] = 1'b0;
        end
        if (pr_live && (cand_idx == pr_idx)) begin
          cand_present[c][j] = pr_present;
          cand_uncovered = pr_uncovered_pc[HW_LSB+:HW_W];
        end
        if (lm_valid_reg && (cand_idx == lm_idx)) begin
          cand_present[c][j] = 1'b0;
          cand_uncovered = lm_pc[HW_LSB+:HW_W];
        end
        cand_to_end[c][j*HW_W+:HW_W] = cand_end - cand_hw[c];
        cand_to_uncovered[c][j*HW_W+:HW_W] = cand_uncovered - cand_hw[c];
      end
    end
  end

  // The next head: the line behind after a take, the same line, or a line
  // or pass whose view is read in the next cycle
  reg view_valid_next;
  reg view_pick;
  reg [(SPAN+1)*PTR_W-1:0] view_ptr_next;
  reg [(SPAN+1)*PTR_W-1:0] push_ptr;

  always @* begin
    view_pick = 1'b0;
    view_valid_next = 1'b1;
    view_ptr_next = view_ptr_reg;
    for (j = 0; j <= SPAN; j = j + 1) push_ptr[j*PTR_W+:PTR_W] = ptr_add(u1_ptr_reg, j[2:0]);
    if (ud_flush || (head_pop && !sh_valid_reg[1]) || (!sh_valid_reg[0] && !head_pop)) begin
      view_valid_next = 1'b0;
      view_ptr_next   = push_ptr;
    end else if (head_pop) begin
      view_pick = 1'b1;
      view_ptr_next = cand_ptr[1];
    end else if (head_part && line_over) begin
      view_valid_next = 1'b0;
      for (j = 0; j <= SPAN; j = j + 1)
      view_ptr_next[j*PTR_W+:PTR_W] = ptr_add(blk_ptr[SPAN], j[2:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) view_valid_reg <= 1'b0;
    else view_valid_reg <= view_valid_next;
  end

  always @(posedge clk) begin
    view_ptr_reg <= view_ptr_next;
    view_to_end_reg <= cand_to_end[view_pick];
    view_to_uncovered_reg <= cand_to_uncovered[view_pick];
    view_live_reg <= cand_live[view_pick];
    view_known_reg <= cand_known[view_pick];
    view_brk_reg <= cand_brk[view_pick];
    view_taken_reg <= cand_taken[view_pick];
    view_present_reg <= cand_present[view_pick];
    view_base_reg <= cand_base[view_pick];
  end

  // Shadow entries: squash marks, the move on a take, then the push into
  // the first free entry
  wire sh_push = u1_hit && !sq_valid;

  reg [SHADOW-1:0] sh_valid_next;
  reg [SHADOW-1:0] sh_dead_next;
  reg [SHADOW-1:0] sh_marked;
  reg [SHADOW*PTR_W-1:0] sh_ptr_next;
  reg [SHADOW*HW_W-1:0] sh_hw_next;
  reg [SHADOW*VB_W-1:0] sh_vb_next;
  reg [SHADOW*BASE_W-1:0] sh_base_next;

  always @* begin
    sh_marked = sh_dead_reg | sh_removed | {{(SHADOW - 1) {1'b0}}, rest_removed} | {SHADOW{pop_drop}};
    sh_valid_next = sh_valid_reg;
    sh_dead_next = sh_marked;
    sh_ptr_next = sh_ptr_reg;
    sh_hw_next = sh_hw_reg;
    sh_vb_next = sh_vb_reg;
    sh_base_next = sh_base_reg;
    if (head_pop) begin
      sh_valid_next = {1'b0, sh_valid_reg[SHADOW-1:1]};
      sh_dead_next = {1'b0, sh_marked[SHADOW-1:1]};
      sh_ptr_next = {{PTR_W{1'b0}}, sh_ptr_reg[SHADOW*PTR_W-1:PTR_W]};
      sh_hw_next = {{HW_W{1'b0}}, sh_hw_reg[SHADOW*HW_W-1:HW_W]};
      sh_vb_next = {{VB_W{1'b0}}, sh_vb_reg[SHADOW*VB_W-1:VB_W]};
      sh_base_next = {{BASE_W{1'b0}}, sh_base_reg[SHADOW*BASE_W-1:BASE_W]};
    end
    // br_uoc keeps a line looked up in its flush cycle
    if (ud_flush) sh_valid_next = {SHADOW{1'b0}};
    for (i = SHADOW - 1; i >= 0; i = i - 1) begin
      if (sh_push && !sh_valid_next[i] && ((i == 0) || sh_valid_next[(i>0)?i-1 : 0])) begin
        sh_valid_next[i] = 1'b1;
        sh_dead_next[i] = head_halt;
        sh_ptr_next[i*PTR_W+:PTR_W] = u1_ptr_reg;
        sh_hw_next[i*HW_W+:HW_W] = u1_cur_hw;
        sh_vb_next[i*VB_W+:VB_W] = ul_vb;
        sh_base_next[i*BASE_W+:BASE_W] = u1_base0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) sh_valid_reg <= {SHADOW{1'b0}};
    else sh_valid_reg <= sh_valid_next;
  end

  always @(posedge clk) begin
    sh_dead_reg <= sh_dead_next;
    sh_ptr_reg  <= sh_ptr_next;
    sh_hw_reg   <= sh_hw_next;
    sh_vb_reg   <= sh_vb_next;
    sh_base_reg <= sh_base_next;
  end

endmodule
