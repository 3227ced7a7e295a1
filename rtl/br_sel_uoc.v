// Micro-op cache path of the selector. U1 walks the stream's line chain in
// br_uoc, one lookup per cycle, and U3 (br_sel_uoc_cut) cuts each returned
// line to its blocks and to the plan the probe left (first uncovered PC per
// block) before it offers the micro-ops to U4. We keep our own copy of the
// FTQ fields and of the plan, which both stages read. The copy is written
// from the predictor's P2 register, so a stream's first lookup goes out in
// P1 on the P0 PC alone and U1 learns the block's end a cycle later.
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
    input wire                     sq_taken,

    // Predictor P0 and P1 state, and the P2 register of the enqueue
    input wire                     p0_valid,
    input wire [     `BR_VA_W-1:0] p0_pc,
    input wire                     p1_valid,
    input wire                     p2_valid,
    input wire [`BR_FTQ_PTR_W-1:0] p2_ptr,
    input wire [     `BR_VA_W-1:0] p2_start,
    input wire [    `BR_REL_W-1:0] p2_end_rel,
    input wire                     p2_taken,
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,

    // Break of every block, also read by the dispatch
    output wire [(1<<`BR_FTQ_IDX_W)-1:0] copy_brk,

    // Probe results
    input wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input wire                     pr_valid,
    input wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input wire                     pr_present,
    // Only PC[8:1] is kept: a plan is compared within its own block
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
    output wire [              `BR_LANES-1:0] u3_valid,
    output wire [    `BR_LANES*`BR_UOP_W-1:0] u3_uop,
    output wire [     `BR_LANES*`BR_VA_W-1:0] u3_pc,
    output wire [`BR_LANES*`BR_FTQ_PTR_W-1:0] u3_ptr,
    input  wire                               u3_ready
);

  `include "br_func.vh"

  localparam DEPTH = `BR_FTQ_DEPTH;
  localparam IDX_W = `BR_FTQ_IDX_W;
  // The block copies have an entry for every index value, so no read can
  // pass their end. Entries past the FTQ depth are never written.
  localparam COPIES = 1 << IDX_W;
  localparam VA_W = `BR_VA_W;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam REL_W = `BR_REL_W;
  localparam VB_W = `BR_UOC_VB_W;
  // PC[8:1]: halfword distances within a block and a line fit in 8 bits
  localparam HW_W = 8;
  localparam HW_LSB = 1;
  // PC[6:5]: the start window bits that turn a PC into a rel
  localparam BASE_W = 2;
  localparam BASE_LSB = 5;

  // PC[5:0] take the halfword add, PC[47:6] only an increment
  localparam LOW_W = 6;
  localparam HIGH_W = VA_W - LOW_W;

  integer level;
  integer bit_index;

  `include "br_sel_uoc_func.vh"

  // Block copies
  reg [COPIES*VA_W-1:0] start_reg;
  reg [COPIES*REL_W-1:0] end_rel_reg;
  reg [COPIES-1:0] brk_reg;
  reg [COPIES-1:0] taken_reg;
  reg [COPIES-1:0] bound_reg;
  reg [COPIES-1:0] extra_reg;
  reg [COPIES-1:0] present_reg;
  reg [COPIES*HW_W-1:0] uncovered_reg;

  wire [IDX_W-1:0] p2_idx = p2_ptr[IDX_W-1:0];
  wire [REL_W-1:0] p2_last_rel = last_rel(p2_end_rel);
  wire [HW_W-1:0] p2_end_hw = end_hw(p2_start[BASE_LSB+:4], p2_last_rel);

  wire [IDX_W-1:0] sq_idx = sq_ptr[IDX_W-1:0];
  wire [REL_W-1:0] sq_end_rel = sq_rel + {{(REL_W - 1) {1'b0}}, sq_keep};
  wire sq_end_taken = sq_taken && (sq_src == `BR_SQSRC_OVERRIDE);

  // br_pfe reports stored blocks only, from a register, so a result never
  // names the block at the tail
  wire pr_live = pr_valid;
  wire [IDX_W-1:0] pr_idx = pr_ptr[IDX_W-1:0];

  // Late miss from U1
  reg lm_valid_reg;
  reg lm_set;
  reg [PTR_W-1:0] lm_set_ptr;
  reg [VA_W-1:0] lm_set_pc;
  wire [IDX_W-1:0] lm_idx = lm_ptr[IDX_W-1:0];

  // A squash rewrites the end of N to just past its kept halfword and
  // marks the break, so lanes past the squash point fall behind a taken end
  // and no line cut needs to be kept per shadow entry. The break also makes
  // N+1 a stream start after a predecode correction, because the probe and
  // the dispatch restart there after every squash and would leave a present
  // N+1 to U1.
  //
  // The end is where lanes stop, and the extra bit puts the taken end one
  // halfword further, where only a jump or branch may end. An end in the
  // extra window is kept as the second window's end plus the extra bit, so
  // U1 never looks past that window within the block. An override keeps
  // the block's last halfword and so its end. A taken one keeps the taken
  // bit, so that U3 still checks the end for staleness.
  //
  // A not-taken override bounds the block instead: an instruction must end
  // there
  wire sq_override = !sq_backend && (sq_src == `BR_SQSRC_OVERRIDE);
  wire sq_bound = sq_override && !sq_taken;
  wire sq_past_window = past_window(sq_rel, sq_keep);
  wire sq_extra_end = sq_override && sq_past_window;

  always @(posedge clk) begin
    if (p2_valid) begin
      start_reg[p2_idx*VA_W+:VA_W] <= p2_start;
      end_rel_reg[p2_idx*REL_W+:REL_W] <= p2_last_rel;
      taken_reg[p2_idx] <= p2_taken;
      bound_reg[p2_idx] <= 1'b0;
      extra_reg[p2_idx] <= extra_end(p2_end_rel);
    end
    if (sq_valid) begin
      end_rel_reg[sq_idx*REL_W+:REL_W] <= sq_past_window ? {1'b1, {(REL_W - 1) {1'b0}}} : sq_end_rel;
      taken_reg[sq_idx] <= sq_end_taken;
      bound_reg[sq_idx] <= sq_bound;
      extra_reg[sq_idx] <= sq_extra_end;
    end
  end

  // Break flags, also read by the dispatch
  always @(posedge clk) begin
    if (rst) begin
      brk_reg <= {COPIES{1'b0}};
    end else begin
      if (p2_valid) brk_reg[p2_idx] <= p2_taken;
      if (sq_valid) brk_reg[sq_idx] <= 1'b1;
    end
  end

  assign copy_brk = brk_reg;

  // Plan copy. Until the probe result lands a block counts as uncovered
  // from its start, as in the FTQ. A late miss uncovers from its PC one
  // cycle later, from the lm outputs, which keeps the U3 decision off the
  // write enables; U1 and U3 have left that block by then.
  always @(posedge clk) begin
    if (p2_valid) begin
      present_reg[p2_idx] <= 1'b0;
      uncovered_reg[p2_idx*HW_W+:HW_W] <= p2_start[HW_LSB+:HW_W];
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
  // been loaded yet because N was not stored. With seek set, N is not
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

  // Start of the block in P1, taken from the P0 PC. The predictor's P1
  // register is set only for a P0 block that moved on, so with it set this
  // is the start of the block the FTQ stores next, at the tail.
  reg [VA_W-1:0] p1_start_reg;

  always @(posedge clk) begin
    if (p0_valid) p1_start_reg <= p0_pc;
  end

  // Candidate blocks N, N+1 and N+2, stored ones with the P2 register
  // bypassed. The bypass leaves out the squash, which only holds the final
  // state.
  wire u1_p2_0 = p2_valid && (p2_ptr == u1_ptr_reg);
  wire u1_p2_1 = p2_valid && (p2_ptr == u1_ptr1);
  wire u1_p2_2 = p2_valid && (p2_ptr == u1_ptr2);
  wire u1_spec0 = p1_valid && (u1_ptr_reg == tail_ptr);
  wire u1_live0 = ahead_of(u1_ptr_reg, tail_ptr);
  wire u1_ready1 = ahead_of(u1_ptr1, tail_ptr);
  wire u1_ready2 = ahead_of(u1_ptr2, tail_ptr);

  wire [VA_W-1:0] u1_start0 = u1_p2_0 ? p2_start : start_reg[u1_idx0*VA_W+:VA_W];
  wire [VA_W-1:0] u1_start1 = u1_p2_1 ? p2_start : start_reg[u1_idx1*VA_W+:VA_W];
  wire [VA_W-1:0] u1_start2 = u1_p2_2 ? p2_start : start_reg[u1_idx2*VA_W+:VA_W];
  wire [HW_W-1:0] u1_end0 = u1_p2_0 ? p2_end_hw : end_hw(
      start_reg[u1_idx0*VA_W+BASE_LSB+:4], end_rel_reg[u1_idx0*REL_W+:REL_W]
  );
  wire [HW_W-1:0] u1_end1 = u1_p2_1 ? p2_end_hw : end_hw(
      start_reg[u1_idx1*VA_W+BASE_LSB+:4], end_rel_reg[u1_idx1*REL_W+:REL_W]
  );
  wire u1_brk0 = u1_p2_0 ? p2_taken : brk_reg[u1_idx0];
  wire u1_brk1 = u1_p2_1 ? p2_taken : brk_reg[u1_idx1];
  wire u1_known0 = ahead_of(u1_ptr_reg, probe_ptr);
  wire u1_present0 = present_reg[u1_idx0];
  wire [HW_W-1:0] u1_uncovered0 = uncovered_reg[u1_idx0*HW_W+:HW_W];

  // The lookup PC is a register, or the start of the block in P1
  wire [VA_W-1:0] u1_cur_pc = u1_start_reg ? p1_start_reg : u1_pc_reg;
  wire [HW_W-1:0] u1_cur_hw = u1_cur_pc[HW_LSB+:HW_W];
  wire [HW_W-1:0] u1_to_end0 = u1_end0 - u1_cur_hw;
  wire [HW_W-1:0] u1_to_end1 = u1_end1 - u1_cur_hw;
  wire [HW_W-1:0] u1_to_uncovered0 = u1_uncovered0 - u1_cur_hw;

  // A block's start lies inside it whatever its end
  wire u1_in0 = u1_start_reg || hw_positive(u1_to_end0);
  wire u1_plan_stop = u1_known0 && !u1_present0 && !hw_positive(u1_to_uncovered0);

  // U1 waits while U3 offers a line that stops the stream or ends at a
  // stale taken end, for the cycle after such a stop, and while a
  // correction waits for its squash.
  wire head_halt;
  reg pd_pending_reg;
  reg stop_pending_reg;
  reg [PTR_W-1:0] stop_ptr_reg;
  wire u1_halt = rst || pd_pending_reg || stop_pending_reg;

  wire u1_at_pos = !u1_seek_reg && (u1_start_reg ? u1_spec0 : u1_live0);
  wire u1_step_seek = !u1_halt && u1_seek_reg && u1_live0;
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
  // before the tag match, so only a 5-bit compare follows ul_vb. A stream's
  // first line is looked up before its block's end is known, so U1 stays in
  // that block at the line's end and steps on a cycle later, from the copy
  // or the P2 register.
  wire [LOW_W:0] u1_low_end = {1'b0, u1_cur_pc[LOW_W-1:0]} + {1'b0, ul_vb, 1'b0};
  wire [HIGH_W-1:0] u1_high = u1_cur_pc[VA_W-1:LOW_W];
  wire [HIGH_W-1:0] u1_high_inc = increment(u1_high);
  wire [VA_W-1:0] u1_line_end = {u1_low_end[LOW_W] ? u1_high_inc : u1_high, u1_low_end[LOW_W-1:0]};
  wire u1_reach0 = !u1_start_reg && at_or_past(ul_vb, u1_to_end0);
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
      u1_seek_next  = !u1_brk0;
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
    end else if (!u1_halt && u1_start_reg && u1_spec0) begin
      u1_pc_next    = p1_start_reg;
      u1_start_next = 1'b0;
    end
  end

  // Squash of U1 and the pending correction
  wire [REL_W-1:0] u1_pos_low = (u1_start_reg || u1_seek_reg) ? u1_start0[HW_LSB+:REL_W] :
      u1_pc_reg[HW_LSB+:REL_W];
  wire [BASE_W-1:0] u1_base0 = u1_start0[BASE_LSB+:BASE_W];
  wire [BASE_W-1:0] u1_push_base = u1_start_reg ? p1_start_reg[BASE_LSB+:BASE_W] : u1_base0;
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

  // A request raised in a squash cycle is held back for one cycle and
  // checked against that squash, kept in registers. A younger squash leaves
  // it to go out, and one at or before its point drops it.
  reg pd_vet_reg;
  reg [PTR_W-1:0] vet_ptr_reg;
  reg [REL_W-1:0] vet_rel_reg;
  reg vet_backend_reg;
  reg vet_bound_reg;
  // A not-taken override keeps the block's end, so it settles a request
  // only for an instruction that ends exactly there
  wire pd_vet_settled = pd_vet_reg && (vet_backend_reg || br_ptr_older(
      vet_ptr_reg, pd_ptr
  ) || ((vet_ptr_reg == pd_ptr) && (vet_bound_reg ? (vet_rel_reg + 1'b1 == pd_end_rel) :
                                    (vet_rel_reg <= pd_rel))));

  // U3
  wire pop_stop;
  wire pop_pd;
  wire [PTR_W-1:0] act_ptr;
  wire [PTR_W-1:0] pd_blk_ptr;
  wire [REL_W-1:0] pd_start_rel;
  wire [REL_W-1:0] pd_end_rel_next;
  wire [VA_W-1:0] pd_target_next;
  wire late_pd;
  wire [PTR_W-1:0] late_ptr;
  wire [REL_W-1:0] late_start_rel;
  wire [REL_W-1:0] late_end_rel;
  wire [VA_W-1:0] late_target;

  br_sel_uoc_cut u_cut (
      .clk            (clk),
      .rst            (rst),
      .sq_valid       (sq_valid),
      .sq_ptr         (sq_ptr),
      .sq_rel         (sq_rel),
      .sq_keep        (sq_keep),
      .sq_backend     (sq_backend),
      .sq_end_taken   (sq_end_taken),
      .sq_bound       (sq_bound),
      .p2_valid       (p2_valid),
      .p2_idx         (p2_idx),
      .p2_start_hw    (p2_start[HW_LSB+:HW_W]),
      .p2_end_rel     (p2_end_rel),
      .p2_taken       (p2_taken),
      .tail_ptr       (tail_ptr),
      .probe_ptr      (probe_ptr),
      .pr_live        (pr_live),
      .pr_ptr         (pr_ptr),
      .pr_present     (pr_present),
      .pr_uncovered_hw(pr_uncovered_pc[HW_LSB+:HW_W]),
      .lm_write       (lm_valid_reg),
      .lm_idx         (lm_idx),
      .lm_hw          (lm_pc[HW_LSB+:HW_W]),
      .copy_start     (start_reg),
      .copy_end_rel   (end_rel_reg),
      .copy_brk       (brk_reg),
      .copy_extra     (extra_reg),
      .copy_taken     (taken_reg),
      .copy_bound     (bound_reg),
      .copy_present   (present_reg),
      .copy_uncovered (uncovered_reg),
      .u1_hit         (u1_hit),
      .u1_ptr         (u1_ptr_reg),
      .u1_hw          (u1_cur_hw),
      .u1_base        (u1_push_base),
      .ul_vb          (ul_vb),
      .ud_valid       (ud_valid),
      .ud_pc          (ud_pc),
      .ud_count       (ud_count),
      .ud_uop         (ud_uop),
      .ud_ready       (ud_ready),
      .ud_flush       (ud_flush),
      .head_halt      (head_halt),
      .pop_stop       (pop_stop),
      .pop_pd         (pop_pd),
      .act_ptr        (act_ptr),
      .pd_blk_ptr     (pd_blk_ptr),
      .pd_start_rel   (pd_start_rel),
      .pd_end_rel_next(pd_end_rel_next),
      .pd_target_next (pd_target_next),
      .late_pd        (late_pd),
      .late_ptr       (late_ptr),
      .late_start_rel (late_start_rel),
      .late_end_rel   (late_end_rel),
      .late_target    (late_target),
      .u3_valid       (u3_valid),
      .u3_uop         (u3_uop),
      .u3_pc          (u3_pc),
      .u3_ptr         (u3_ptr),
      .u3_ready       (u3_ready)
  );

  assign lm_valid = lm_valid_reg && !rst;
  assign pd_valid = pd_pending_reg && !pd_vet_reg && !rst;

  // State
  reg [PTR_W-1:0] u1_ptr_final;
  reg [VA_W-1:0] u1_pc_final;
  reg u1_start_final;
  reg u1_seek_final;
  reg u1_tried_final;

  // U3's halt arrives last, behind the cut of the line, so it only selects
  // between the held state and everything else
  wire u1_keep = (head_halt || late_pd) && !stop_pending_reg && !u1_removed;

  always @* begin
    u1_ptr_final   = u1_ptr_next;
    u1_pc_final    = u1_pc_next;
    u1_start_final = u1_start_next;
    u1_seek_final  = u1_seek_next;
    u1_tried_final = u1_tried_next;
    if (sq_valid) begin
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
    if (u1_keep) begin
      u1_ptr_final   = u1_ptr_reg;
      u1_pc_final    = u1_pc_reg;
      u1_start_final = u1_start_reg;
      u1_seek_final  = u1_seek_reg;
      u1_tried_final = u1_tried_reg;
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
      pd_vet_reg <= 1'b0;
    end else begin
      u1_ptr_reg <= u1_ptr_final;
      u1_start_reg <= u1_start_final;
      u1_seek_reg <= u1_seek_final;
      u1_tried_reg <= u1_tried_final;
      lm_valid_reg <= lm_set && !sq_valid && !head_halt && !late_pd;
      stop_pending_reg <= pop_stop;
      if (pop_pd || late_pd) pd_pending_reg <= 1'b1;
      else if (pd_settled || pd_vet_settled) pd_pending_reg <= 1'b0;
      pd_vet_reg <= (pop_pd || late_pd) && sq_valid;
    end
  end

  always @(posedge clk) begin
    u1_pc_reg <= u1_pc_final;
    stop_ptr_reg <= act_ptr;
    // br_sel holds a late miss over a squash and sends these registers
    // then, so they load only with a miss that can go out
    if (lm_set && !sq_valid) begin
      lm_ptr <= lm_set_ptr;
      lm_pc  <= lm_set_pc;
    end
    vet_ptr_reg <= sq_ptr;
    vet_rel_reg <= sq_rel;
    vet_backend_reg <= sq_backend;
    vet_bound_reg <= sq_bound;
    // A late check names an instruction handed over before any line U3
    // holds now, so it takes the request
    if (late_pd) begin
      pd_ptr     <= late_ptr;
      pd_rel     <= late_start_rel;
      pd_end_rel <= late_end_rel;
      pd_target  <= late_target;
    end else if (!pd_pending_reg) begin
      pd_ptr     <= pd_blk_ptr;
      pd_rel     <= pd_start_rel;
      pd_end_rel <= pd_end_rel_next;
      pd_target  <= pd_target_next;
    end
  end

endmodule
