// Probe and prefetch engine. A walker follows the micro-op cache line chain
// of the current stream from a registered cursor, up to two lines a cycle,
// and runs ahead of the blocks where it can. The probe pointer
// reports each FTQ block as covered or uncovered from what the walker has
// found so far, and br_pfe_queue turns the uncovered part into prefetches.
`include "br_defs.vh"

module br_pfe (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [     `BR_VA_W-1:0] sq_target,

    input wire enable,
    input wire flush,

    // Block enqueued in the previous cycle
    input wire                     p2_valid,
    input wire [`BR_FTQ_PTR_W-1:0] p2_ptr,
    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Block at the probe pointer
    input  wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input  wire [     `BR_VA_W-1:0] probe_start,
    input  wire [    `BR_REL_W-1:0] probe_end_rel,
    input  wire                     probe_brk,
    input  wire [     `BR_VA_W-1:0] probe_target,
    output wire                     probe_adv,

    // Probe result
    output wire                     pr_valid,
    output wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    output wire                     pr_present,
    output wire [     `BR_VA_W-1:0] pr_uncovered_pc,

    // The lookup at a squash target missed in the previous cycle
    output wire start_miss,

    // Micro-op cache probe lookups
    output wire                    pp0_valid,
    output wire [    `BR_VA_W-1:0] pp0_pc,
    input  wire                    pp0_hit,
    input  wire [`BR_UOC_VB_W-1:0] pp0_vb,
    output wire                    pp1_valid,
    output wire [    `BR_VA_W-1:0] pp1_pc,
    input  wire                    pp1_hit,
    input  wire [`BR_UOC_VB_W-1:0] pp1_vb,

    // Block at the prefetch pointer
    input  wire [`BR_FTQ_PTR_W-1:0] prefetch_ptr,
    input  wire [     `BR_VA_W-1:0] prefetch_start,
    input  wire [    `BR_REL_W-1:0] prefetch_end_rel,
    input  wire                     prefetch_present,
    input  wire [     `BR_VA_W-1:0] prefetch_uncovered,
    output wire                     prefetch_adv,
    output wire                     prefetch_rewind,
    output wire [`BR_FTQ_PTR_W-1:0] prefetch_rewind_ptr,

    // Late micro-op cache miss
    input wire                     lm_valid,
    input wire [`BR_FTQ_PTR_W-1:0] lm_ptr,

    // ITLB prefetch lookup
    output wire                   pl_valid,
    output wire [  `BR_VPN_W-1:0] pl_vpn,
    input  wire                   pl_hit,
    input  wire [  `BR_PPN_W-1:0] pl_ppn,
    input  wire [`BR_FAULT_W-1:0] pl_fault,

    // Instruction cache prefetch port
    output wire                   pf_req_valid,
    input  wire                   pf_req_ready,
    output wire [`BR_LADDR_W-1:0] pf_req_pa
);

  `include "br_func.vh"

  localparam VA_W = `BR_VA_W;
  localparam HI_W = VA_W - 10;

  // Walker distances are in halfwords from a window base. The walker
  // pauses once it is this far past the first window of the next block to
  // report.
  localparam POS_W = 12;
  localparam [POS_W-1:0] LEAD_LIMIT = 12'd256;
  localparam [`BR_UOC_VB_W-1:0] FULL_LINE_VB = 5'd16;

  // Walker state: the stream start it walks from, the first PC it has not
  // found covered, whether the lookup there missed, and the cursor's
  // distance from the first window of the next block to report (signed)
  // and from the first window of the stream start
  reg walk_valid_reg;
  reg walk_valid_next;
  reg [VA_W-1:0] walk_start_reg;
  reg [VA_W-1:0] walk_start_next;
  reg [VA_W-1:0] walk_pc_reg;
  reg [VA_W-1:0] walk_pc_next;
  // The cursor's set bits again, driving pp0 alone so the set decode in
  // br_uoc does not share the cursor's other loads
  reg [4:0] walk_set_reg;
  reg walk_miss_reg;
  reg walk_miss_next;
  reg [`BR_UOC_VB_W-1:0] guess_vb_reg;
  reg [`BR_UOC_VB_W-1:0] guess_vb_next;
  reg [POS_W-1:0] walk_pos_reg;
  reg [POS_W-1:0] walk_pos_next;
  reg [POS_W-1:0] walk_dist_reg;
  reg [POS_W-1:0] walk_dist_next;

  // The block at the probe pointer starts a stream
  reg stream_reg;
  reg stream_next;

  // A squash that cuts the probe pointer loads the walker with its target,
  // and the walker starts from there in the next cycle, which is the P0 of
  // the new stream's first block. The cut only picks the registers' inputs
  // at the end, and the flag only holds the report back in that cycle, so
  // the walker's muxes start from plain registers.
  reg squash_pending_reg;
  wire pend = squash_pending_reg;
  wire walk_valid = walk_valid_reg;
  wire [VA_W-1:0] walk_start = walk_start_reg;
  wire [VA_W-1:0] walk_pc = walk_pc_reg;
  wire [4:0] walk_set = walk_set_reg;
  wire walk_miss = walk_miss_reg;
  wire [`BR_UOC_VB_W-1:0] guess_vb = guess_vb_reg;
  wire [POS_W-1:0] walk_pos = walk_pos_reg;
  wire [POS_W-1:0] walk_dist = walk_dist_reg;

  // The FTQ tail, kept here by the FTQ's own rule so that the stored check
  // starts from a local register rather than the FTQ's widely loaded one.
  // The predictor's P2 register says what the FTQ took in the cycle before.
  reg [`BR_FTQ_PTR_W-1:0] tail_copy_reg;
  wire [`BR_FTQ_PTR_W-1:0] tail_view = p2_valid ? br_ptr_inc(p2_ptr) : tail_copy_reg;

  always @(posedge clk) begin
    if (rst) tail_copy_reg <= {`BR_FTQ_PTR_W{1'b0}};
    else if (sq_valid) tail_copy_reg <= br_ptr_inc(sq_ptr);
    else tail_copy_reg <= tail_view;
  end

  // Block at the probe pointer. Only stored blocks are probed: the FTQ
  // forwards a block enqueued in the cycle before onto the probe port.
  wire block_valid = probe_ptr != tail_view;
  wire [VA_W-1:0] block_start = probe_start;
  wire [`BR_REL_W-1:0] block_end_rel = probe_end_rel;
  wire block_brk = probe_brk;
  wire [VA_W-1:0] block_target = probe_target;
  wire [VA_W-1:0] block_base = {block_start[VA_W-1:5], 5'd0};
  wire [VA_W-1:0] block_end = block_base + {{(VA_W - 7) {1'b0}}, block_end_rel, 1'b0};

  // Report
  wire walk_negative = walk_pos[POS_W-1];
  wire walk_behind = walk_negative || (walk_pos < {{(POS_W - 4) {1'b0}}, probe_start[4:1]});
  wire walk_covers = !walk_negative && (walk_pos >= {{(POS_W - `BR_REL_W) {1'b0}}, probe_end_rel});
  wire walk_matches = walk_valid && (!stream_reg || (walk_start == probe_start));
  wire block_done = block_valid && !pend && walk_matches && (walk_covers || walk_miss);

  // The reset is left out of the walker's logic, whose state resets anyway,
  // and only quiets its outputs
  assign probe_adv = block_done && !rst;
  assign pr_valid = block_done && !rst;
  assign pr_ptr = probe_ptr;
  assign pr_present = walk_covers;
  assign pr_uncovered_pc = walk_covers ? block_end : walk_behind ? block_start : walk_pc;


  // Lookups from the cursor. pp1 looks up the line after the cursor's line
  // on a guess of its VB (the last VB walked, a full line after a restart),
  // so the two lookups run side by side instead of in a chain, and the
  // second line counts only when the guess was right. Two chained tag
  // lookups with their adds did not fit the clock.
  wire walk_pause = !walk_negative && (walk_pos >= LEAD_LIMIT);
  wire look = walk_valid && !walk_miss && !walk_pause;
  wire hit0 = pp0_hit && enable;
  wire hit1 = pp1_hit && enable;

  wire [HI_W-1:0] walk_hi = walk_pc[VA_W-1:10];
  wire [HI_W-1:0] walk_hi_one = walk_hi + 1'b1;
  wire [HI_W-1:0] walk_hi_two = walk_hi + {{(HI_W - 2) {1'b0}}, 2'd2};
  wire [9:0] first_sum = {1'b0, walk_pc[9:1]} + {5'd0, pp0_vb};
  wire [9:0] guess_sum = {1'b0, walk_pc[9:1]} + {5'd0, guess_vb};
  wire [9:0] second_sum = {1'b0, guess_sum[8:0]} + {5'd0, pp1_vb};
  wire [HI_W-1:0] first_hi = first_sum[9] ? walk_hi_one : walk_hi;
  wire guess_right = hit0 && (pp0_vb == guess_vb);
  reg [HI_W-1:0] second_hi;

  always @(*) begin
    case ({
      guess_sum[9], second_sum[9]
    })
      2'b00:   second_hi = walk_hi;
      2'b11:   second_hi = walk_hi_two;
      default: second_hi = walk_hi_one;
    endcase
  end

  wire [VA_W-1:0] first_pc = {first_hi, first_sum[8:0], 1'b0};
  wire [VA_W-1:0] guess_pc = {guess_sum[9] ? walk_hi_one : walk_hi, guess_sum[8:0], 1'b0};
  wire [VA_W-1:0] second_pc = {second_hi, second_sum[8:0], 1'b0};

  // A stored block that ends its stream has its target looked up on pp1 in
  // the same cycle, so the next stream's first block can be reported one
  // cycle later. The current walk gets only pp0 then.
  wire early = block_valid && probe_brk;
  wire [HI_W-1:0] target_hi = probe_target[VA_W-1:10];
  wire [9:0] target_sum = {1'b0, probe_target[9:1]} + {5'd0, pp1_vb};
  wire [VA_W-1:0] target_next_pc = {target_hi, target_sum[8:0], 1'b0};

  // The target's first line is taken from the early lookup unless it ends
  // past a 1 KiB boundary, which would need a wide increment of the target
  // in this cycle. The walk then starts again from the target.
  wire early_hit = hit1 && !target_sum[9];

  assign pp0_valid = look && !rst;
  assign pp0_pc = {walk_pc[VA_W-1:10], walk_set, walk_pc[4:0]};
  assign pp1_valid = (early || (look && guess_right)) && !rst;
  assign pp1_pc = early ? probe_target : guess_pc;

  // A reported block that ends a stream restarts the walker at its target
  // for the next cycle. A stream start that still does not match restarts
  // it at once. A taken end back to the walker's own stream start (a loop)
  // keeps the walk, because the chain from one start is always the same. A
  // walk that missed inside the loop starts again, since the line may have
  // been filled since.
  wire [`BR_FTQ_PTR_W-1:0] squash_tail = br_ptr_inc(sq_ptr);
  wire cut_held = sq_valid && !br_ptr_older(probe_ptr, squash_tail);
  wire cut_stepped = sq_valid && !br_ptr_older(br_ptr_inc(probe_ptr), squash_tail);
  wire cut = block_done ? cut_stepped : cut_held;
  wire restart_mismatch = block_valid && !pend && stream_reg && !walk_matches;
  wire target_walked = walk_valid && (probe_target == walk_start) &&
      !walk_dist[POS_W-1] && (!walk_miss || walk_covers);
  reg restart;
  reg [VA_W-1:0] restart_pc;

  always @(*) begin
    restart = 1'b1;
    if (block_done && block_brk && !target_walked) restart_pc = block_target;
    else if (restart_mismatch) restart_pc = block_start;
    else begin
      restart = 1'b0;
      restart_pc = block_start;
    end
  end

  always @(*) begin
    if (cut) stream_next = 1'b1;
    else if (block_done) stream_next = block_brk;
    else stream_next = stream_reg;
  end

  // Distances for the next cycle. A report moves the base to the next
  // block's first window, which lies 0, 1 or 2 windows on, and a kept loop
  // walk moves it back to the stream start's window. Each line's VB is
  // added on its own, so only one short add follows pp1. A walk that missed
  // stays put, and once it is 1,024 halfwords behind its distance is held
  // there, so it can never wrap to a positive value. The stream distance
  // stops growing at 2,048, which only turns the loop case off.
  // The adds run for the held and the moved base side by side, and the
  // report picks one at the end, because it settles late.
  wire far_behind = walk_pos[POS_W-1:POS_W-2] == 2'b10;
  wire [POS_W-1:0] pos_after = {
    walk_pos[POS_W-1:4] - {{(POS_W - 6) {1'b0}}, block_end_rel[5:4]}, walk_pos[3:0]
  };
  wire [POS_W-1:0] vb0_wide = {{(POS_W - 5) {1'b0}}, pp0_vb};
  wire [POS_W-1:0] vb1_wide = {{(POS_W - 5) {1'b0}}, pp1_vb};
  wire [POS_W-1:0] hold_one = walk_pos + vb0_wide;
  wire [POS_W-1:0] hold_two = hold_one + vb1_wide;
  wire [POS_W-1:0] after_one = pos_after + vb0_wide;
  wire [POS_W-1:0] after_two = after_one + vb1_wide;
  wire dist_held = walk_dist[POS_W-1];
  wire [POS_W-1:0] dist_one = dist_held ? walk_dist : walk_dist + vb0_wide;
  wire [POS_W-1:0] dist_two = dist_held ? walk_dist : dist_one + vb1_wide;
  wire use_dist = block_done && block_brk;
  wire use_after = block_done && !block_brk && !far_behind;
  wire [POS_W-1:0] pos_zero = use_dist ? walk_dist : use_after ? pos_after : walk_pos;
  wire [POS_W-1:0] pos_one = use_dist ? dist_one : use_after ? after_one : hold_one;
  wire [POS_W-1:0] pos_two = use_dist ? dist_two : use_after ? after_two : hold_two;

  // Cursor for the next cycle. Every case but the end of a second chained
  // line settles before pp1 answers, so the last step is one 2:1 mux.
  reg [VA_W-1:0] other_pc;
  wire chain_two = !restart && look && guess_right && !early;

  always @(*) begin
    if (restart && early && block_done && early_hit) other_pc = target_next_pc;
    else if (restart) other_pc = restart_pc;
    else if (look && hit0) other_pc = first_pc;
    else other_pc = walk_pc;
    walk_pc_next = (chain_two && hit1) ? second_pc : other_pc;
  end

  always @(*) begin
    walk_valid_next = walk_valid;
    walk_start_next = walk_start;
    walk_miss_next  = walk_miss;
    guess_vb_next   = guess_vb;
    walk_dist_next  = walk_dist;
    walk_pos_next   = pos_zero;

    if (restart) begin
      walk_valid_next = 1'b1;
      walk_start_next = restart_pc;
      walk_miss_next  = 1'b0;
      guess_vb_next   = FULL_LINE_VB;
      walk_pos_next   = {{(POS_W - 4) {1'b0}}, restart_pc[4:1]};
      walk_dist_next  = walk_pos_next;
      if (early && block_done && !hit1) walk_miss_next = 1'b1;
      if (early && block_done && early_hit) begin
        guess_vb_next  = pp1_vb;
        walk_pos_next  = {{(POS_W - 4) {1'b0}}, restart_pc[4:1]} + vb1_wide;
        walk_dist_next = walk_pos_next;
      end
    end else if (look) begin
      if (!hit0 || (!early && guess_right && !hit1)) walk_miss_next = 1'b1;
      if (guess_right && !early && hit1) guess_vb_next = pp1_vb;
      else if (hit0) guess_vb_next = pp0_vb;
      if (guess_right && !early && hit1) begin
        walk_pos_next  = pos_two;
        walk_dist_next = dist_two;
      end else if (hit0) begin
        walk_pos_next  = pos_one;
        walk_dist_next = dist_one;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) squash_pending_reg <= 1'b0;
    else squash_pending_reg <= cut;
  end

  // The first lookup of a new stream, at the squash target, is made in the
  // P0 of that block. The selector plans a bypass read on its outcome.
  reg start_miss_reg;

  always @(posedge clk) begin
    if (rst) start_miss_reg <= 1'b0;
    else start_miss_reg <= pend && !hit0;
  end

  assign start_miss = start_miss_reg;

  wire [POS_W-1:0] squash_pos = {{(POS_W - 4) {1'b0}}, sq_target[4:1]};

  always @(posedge clk) begin
    if (rst) begin
      walk_valid_reg <= 1'b0;
      walk_miss_reg <= 1'b0;
      stream_reg <= 1'b1;
    end else begin
      walk_valid_reg <= cut || walk_valid_next;
      walk_miss_reg <= !cut && walk_miss_next;
      stream_reg <= stream_next;
    end
  end

  always @(posedge clk) begin
    walk_start_reg <= cut ? sq_target : walk_start_next;
    walk_pc_reg <= cut ? sq_target : walk_pc_next;
    walk_set_reg <= cut ? sq_target[9:5] : walk_pc_next[9:5];
    guess_vb_reg <= cut ? FULL_LINE_VB : guess_vb_next;
    walk_pos_reg <= cut ? squash_pos : walk_pos_next;
    walk_dist_reg <= cut ? squash_pos : walk_dist_next;
  end

  br_pfe_queue u_queue (
      .clk                (clk),
      .rst                (rst),
      .sq_valid           (sq_valid),
      .sq_ptr             (sq_ptr),
      .flush              (flush),
      .probe_ptr          (probe_ptr),
      .prefetch_ptr       (prefetch_ptr),
      .prefetch_start     (prefetch_start),
      .prefetch_end_rel   (prefetch_end_rel),
      .prefetch_present   (prefetch_present),
      .prefetch_uncovered (prefetch_uncovered),
      .prefetch_adv       (prefetch_adv),
      .prefetch_rewind    (prefetch_rewind),
      .prefetch_rewind_ptr(prefetch_rewind_ptr),
      .lm_valid           (lm_valid),
      .lm_ptr             (lm_ptr),
      .pl_valid           (pl_valid),
      .pl_vpn             (pl_vpn),
      .pl_hit             (pl_hit),
      .pl_ppn             (pl_ppn),
      .pl_fault           (pl_fault),
      .pf_req_valid       (pf_req_valid),
      .pf_req_ready       (pf_req_ready),
      .pf_req_pa          (pf_req_pa)
  );

endmodule
