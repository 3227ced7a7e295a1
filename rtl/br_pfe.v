// Probe and prefetch engine. A walker follows the micro-op cache line chain
// of the current stream from a registered cursor, up to two lines a cycle,
// and runs ahead of the blocks where it can. Each FTQ block is reported as
// covered or uncovered from what the walker has found so far, from a
// register, and br_pfe_queue turns the uncovered part into prefetches.
`include "br_defs.vh"

module br_pfe (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    // Only the halfword within its window is looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `BR_REL_W-1:0] sq_rel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `BR_SQSRC_W-1:0] sq_src,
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
    input wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input wire [  `BR_FAULT_W-1:0] probe_fault,
    input wire [     `BR_VA_W-1:0] probe_start,
    input wire [    `BR_REL_W-1:0] probe_end_rel,
    input wire                     probe_brk,
    input wire [     `BR_VA_W-1:0] probe_target,

    // The block after it
    input wire [`BR_FAULT_W-1:0] probe_ahead_fault,
    input wire [ `BR_VA_W-1:0] probe_ahead_start,
    input wire [`BR_REL_W-1:0] probe_ahead_end_rel,
    input wire                 probe_ahead_brk,
    input wire [ `BR_VA_W-1:0] probe_ahead_target,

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
    input  wire [  `BR_FAULT_W-1:0] prefetch_fault,
    input  wire [     `BR_VA_W-1:0] prefetch_start,
    input  wire [    `BR_REL_W-1:0] prefetch_end_rel,
    input  wire                     prefetch_present,
    input  wire [     `BR_VA_W-1:0] prefetch_uncovered,
    output wire                     prefetch_ready,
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

  // Block to report. The FTQ steps its probe pointer on our registered
  // report, a cycle after we made it, so in that cycle the block is the one
  // after the probe pointer. A commit that pulled the pointer past the
  // reported block leaves the report without a step. Only stored blocks are
  // probed: the FTQ forwards a block enqueued in the cycle before onto its
  // probe words.
  reg pr_valid_reg;
  reg [`BR_FTQ_PTR_W-1:0] pr_ptr_reg;
  reg pr_present_reg;
  reg pr_faults_reg;
  reg [VA_W-1:0] pr_uncovered_reg;

  wire stepped = pr_valid_reg && (pr_ptr_reg == probe_ptr);
  wire [`BR_FTQ_PTR_W-1:0] ahead_ptr = br_ptr_inc(probe_ptr);
  wire [`BR_FTQ_PTR_W-1:0] block_ptr = stepped ? ahead_ptr : probe_ptr;
  wire [VA_W-1:0] block_start = stepped ? probe_ahead_start : probe_start;
  wire [1:0] block_end_windows = stepped ? probe_ahead_end_rel[5:4] : probe_end_rel[5:4];
  wire block_brk = stepped ? probe_ahead_brk : probe_brk;
  // A block whose redirect target failed its range or sign check was
  // walked at the target's low 48 bits. It must fault on every byte, so it
  // is never reported covered and goes to the decoder whole.
  wire block_faults = (stepped ? probe_ahead_fault : probe_fault) != `BR_FAULT_NONE;

  // A predecode correction at a 32-bit instruction on a window's last
  // halfword may leave it in the decoder without its upper half, which only
  // the first read of the block after it brings. That block is reported
  // uncovered from its start, so the read always comes.
  reg upper_valid_reg;
  reg [`BR_FTQ_PTR_W-1:0] upper_ptr_reg;
  wire upper_here = upper_valid_reg && (block_ptr == br_ptr_inc(upper_ptr_reg));
  wire block_decodes = block_faults || upper_here;
  wire [VA_W-1:0] block_target = stepped ? probe_ahead_target : probe_target;

  // The block end as a short add and a carry into a ready increment
  function [VA_W-1:0] end_of;
    input [VA_W-6:0] start_window;
    input [`BR_REL_W-1:0] end_rel;
    reg [8:0] low;
    begin
      low = {1'b0, start_window[2:0], 5'd0} + {2'b00, end_rel, 1'b0};
      end_of = {low[8] ? start_window[VA_W-6:3] + 1'b1 : start_window[VA_W-6:3], low[7:0]};
    end
  endfunction

  // No instruction of a block starts past its second window, so a chain
  // that reaches that window's end covers a block whose taken end lies in
  // the extra window. Either the 32-bit branch there is in the chain, or the
  // end is stale and U3 corrects it.
  function [`BR_REL_W-1:0] cover_rel;
    input [`BR_REL_W-1:0] end_rel;
    begin
      cover_rel = (end_rel[5] && (end_rel[4:0] != 5'd0)) ? 6'd32 : end_rel;
    end
  endfunction

  // Report. Every compare with a block runs for both words, and the step
  // picks the results, because it waits on the FTQ's probe pointer.
  wire walk_negative = walk_pos[POS_W-1];
  wire [VA_W-1:0] end_here = end_of(probe_start[VA_W-1:5], probe_end_rel);
  wire [VA_W-1:0] end_ahead = end_of(probe_ahead_start[VA_W-1:5], probe_ahead_end_rel);
  wire valid_here = probe_ptr != tail_view;
  wire valid_ahead = ahead_ptr != tail_view;
  wire behind_here = walk_pos < {{(POS_W - 4) {1'b0}}, probe_start[4:1]};
  wire behind_ahead = walk_pos < {{(POS_W - 4) {1'b0}}, probe_ahead_start[4:1]};
  wire covers_here = walk_pos >= {{(POS_W - `BR_REL_W) {1'b0}}, cover_rel(probe_end_rel)};
  wire covers_ahead = walk_pos >= {{(POS_W - `BR_REL_W) {1'b0}}, cover_rel(probe_ahead_end_rel)};
  wire matches_here = walk_start == probe_start;
  wire matches_ahead = walk_start == probe_ahead_start;

  wire [VA_W-1:0] block_end = stepped ? end_ahead : end_here;
  wire block_valid = stepped ? valid_ahead : valid_here;
  wire walk_behind = walk_negative || (stepped ? behind_ahead : behind_here);
  wire walk_covers = !walk_negative && (stepped ? covers_ahead : covers_here);
  wire walk_matches = walk_valid && (!stream_reg || (stepped ? matches_ahead : matches_here));
  wire block_done = block_valid && !pend && walk_matches && (walk_covers || walk_miss);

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
  wire [9:0] guess_sum = {1'b0, walk_pc[9:1]} + {5'd0, guess_vb};
  wire [HI_W-1:0] guess_hi = guess_sum[9] ? walk_hi_one : walk_hi;
  // pp1 is launched without the increment, which does not fit the launch
  // share. A guess past a 1 KiB boundary thus looks up the wrong line, and
  // its answer is not used.
  wire [VA_W-1:0] guess_lookup_pc = {walk_hi, guess_sum[8:0], 1'b0};
  wire guess_right = hit0 && (pp0_vb == guess_vb);

  // Sums with a returned VB. Only the low five bits wait for the VB, and
  // the bits above pick a precomputed increment by its carry, because a
  // plain adder here was built as a ripple from the port into the wide
  // selects. The carry is a compare with the other operand's complement,
  // which is shallower than the adder's own carry chain.
  wire [4:0] first_low = walk_pc[5:1] + pp0_vb;
  wire first_carry = pp0_vb > ~walk_pc[5:1];
  wire [3:0] walk_mid = walk_pc[9:6];
  wire [3:0] walk_mid_one = walk_mid + 1'b1;
  wire [VA_W-1:0] first_pc = {
    (first_carry && (&walk_mid)) ? walk_hi_one : walk_hi,
    first_carry ? walk_mid_one : walk_mid,
    first_low[4:0],
    1'b0
  };

  // A second line that ends past a 1 KiB boundary is left for the next
  // cycle, so the upper bits after a right guess are always the guess's own
  // and pp1 never selects them.
  wire [4:0] second_low = guess_sum[4:0] + pp1_vb;
  wire second_carry = pp1_vb > ~guess_sum[4:0];
  wire [3:0] guess_mid = guess_sum[8:5];
  wire [3:0] guess_mid_one = guess_mid + 1'b1;
  wire second_fits = !guess_sum[9] && !(second_carry && (&guess_mid));
  wire [9:0] second_low_pc = {second_carry ? guess_mid_one : guess_mid, second_low[4:0], 1'b0};

  // A stored block that ends its stream and waits at the probe pointer has
  // its target looked up on pp1 from the second cycle on, so the next
  // stream's first block can be reported one cycle after this one. The
  // target comes from a register because the FTQ's probe word arrives too
  // late to launch a lookup. The current walk gets only pp0 then.
  reg early_reg;
  reg [VA_W-1:0] early_target_reg;
  wire early = early_reg;
  wire [4:0] target_low = early_target_reg[5:1] + pp1_vb;
  wire [3:0] target_mid = early_target_reg[9:6];
  wire [3:0] target_mid_one = target_mid + 1'b1;
  wire target_carry = pp1_vb > ~early_target_reg[5:1];
  wire target_wraps = target_carry && (&target_mid);
  wire [9:0] target_next_low = {target_carry ? target_mid_one : target_mid, target_low[4:0], 1'b0};

  // The target's first line is taken from the early lookup unless it ends
  // past a 1 KiB boundary, which would need a wide increment of the target
  // in this cycle. The walk then starts again from the target.
  wire early_hit = hit1 && !target_wraps;

  // The lookup and report valids carry no reset gate, which would give the
  // reset port a path into br_uoc, br_ftq and br_sel that cannot meet its
  // budget. Their flops clear at the first reset edge, and every consumer
  // ignores them in that first cycle.
  assign pp0_valid = look;
  assign pp0_pc = {walk_pc[VA_W-1:10], walk_set, walk_pc[4:0]};
  // pp1 is sent whenever the walk or the stream end wants it, and its
  // answer is ignored when pp0 shows that the guess was wrong. Its valid
  // then comes from flops like its address.
  assign pp1_valid = early || look;
  assign pp1_pc = early ? early_target_reg : guess_lookup_pc;

  // A reported block that ends a stream restarts the walker at its target
  // for the next cycle. A stream start that still does not match restarts
  // it at once. A taken end back to the walker's own stream start (a loop)
  // keeps the walk, because the chain from one start is always the same. A
  // walk that missed inside the loop starts again, since the line may have
  // been filled since.
  // The squash cuts the probe pointer when the pointer, after its step,
  // lies past sq_ptr. Comparing with sq_ptr itself keeps the increment off
  // the late squash path. A probe pointer a full queue ahead of sq_ptr has
  // the same index with the other wrap, which the age compare alone does
  // not call younger.
  // The block after the probe pointer is cut by any squash at or before
  // the pointer, so one age compare serves both blocks
  wire cut_at_here = sq_ptr == probe_ptr;
  wire cut_at_ahead = sq_ptr == ahead_ptr;
  wire probe_before_squash = br_ptr_older(probe_ptr, sq_ptr);
  wire cut_at = sq_valid && (stepped ? cut_at_ahead : cut_at_here);
  wire cut_held = sq_valid && !probe_before_squash && (stepped || !cut_at_here);
  wire cut = cut_held || (cut_at && block_done);
  wire restart_mismatch = block_valid && !pend && stream_reg && !walk_matches;
  wire target_here = probe_target == walk_start;
  wire target_ahead = probe_ahead_target == walk_start;
  wire target_walked = walk_valid && (stepped ? target_ahead : target_here) &&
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
    walk_pos[POS_W-1:4] - {{(POS_W - 6) {1'b0}}, block_end_windows}, walk_pos[3:0]
  };
  // Sums with a returned VB, split as in the PC sums
  function [POS_W-1:0] pos_plus;
    input [POS_W-1:0] base;
    input [`BR_UOC_VB_W-1:0] vb;
    reg [4:0] low;
    reg [POS_W-6:0] high_one;
    begin
      low = base[4:0] + vb;
      high_one = base[POS_W-1:5] + 1'b1;
      pos_plus = {(vb > ~base[4:0]) ? high_one : base[POS_W-1:5], low[4:0]};
    end
  endfunction

  // The base is picked before the VB arrives. Two lines are taken only when
  // the first VB equals the guess, so the two-line sums add the guess rather
  // than pp0_vb.
  wire [POS_W-1:0] guess_wide = {{(POS_W - 5) {1'b0}}, guess_vb};
  wire dist_held = walk_dist[POS_W-1];
  wire [POS_W-1:0] dist_one = dist_held ? walk_dist : pos_plus(walk_dist, pp0_vb);
  wire [POS_W-1:0] dist_two = dist_held ? walk_dist : pos_plus(walk_dist + guess_wide, pp1_vb);
  wire use_dist = block_done && block_brk;
  wire use_after = block_done && !block_brk && !far_behind;
  wire pos_held = use_dist && dist_held;
  wire [POS_W-1:0] pos_zero = use_dist ? walk_dist : use_after ? pos_after : walk_pos;
  wire [POS_W-1:0] pos_one = pos_held ? walk_dist : pos_plus(pos_zero, pp0_vb);
  wire [POS_W-1:0] pos_two = pos_held ? walk_dist : pos_plus(pos_zero + guess_wide, pp1_vb);

  // Cursor for the next cycle. pp1 selects only the low ten bits, in one 2:1
  // mux ahead of the squash select.
  reg [VA_W-1:0] other_pc;
  wire chain_two = !restart && look && guess_right && !early;
  wire take_second = chain_two && hit1 && second_fits;

  // The target's upper bits come from the restart PC, so that pp1 selects
  // only the low ten bits there too
  always @(*) begin
    if (restart) other_pc = restart_pc;
    else if (look && hit0) other_pc = first_pc;
    else other_pc = walk_pc;
    if (restart && early && block_done && early_hit) other_pc[9:0] = target_next_low;
  end

  wire [VA_W-1:0] walk_pc_next = {
    chain_two ? guess_hi : other_pc[VA_W-1:10], take_second ? second_low_pc : other_pc[9:0]
  };
  wire [VA_W-1:0] walk_pc_load = cut ? sq_target : walk_pc_next;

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
        walk_pos_next  = pos_plus({{(POS_W - 4) {1'b0}}, restart_pc[4:1]}, pp1_vb);
        walk_dist_next = walk_pos_next;
      end
    end else if (look) begin
      if (!hit0 || (!early && guess_right && !hit1)) walk_miss_next = 1'b1;
      if (hit0) begin
        guess_vb_next  = pp0_vb;
        walk_pos_next  = pos_one;
        walk_dist_next = dist_one;
      end
    end

    // The second line settles last, so it picks last
    if (take_second) begin
      guess_vb_next  = pp1_vb;
      walk_pos_next  = pos_two;
      walk_dist_next = dist_two;
    end
  end

  always @(posedge clk) begin
    if (rst) squash_pending_reg <= 1'b0;
    else squash_pending_reg <= cut;
  end

  // The stream end stays at the probe pointer next cycle unless it is
  // reported or any squash may rewrite its entry
  always @(posedge clk) begin
    if (rst) early_reg <= 1'b0;
    else early_reg <= block_valid && block_brk && !block_done && !sq_valid;
    early_target_reg <= block_target;
  end

  // A later front-end squash at or past the corrected block keeps the mark,
  // since the held instruction and the block's index stay
  wire upper_new = (sq_src == `BR_SQSRC_PREDECODE) && (sq_rel[3:0] == 4'hf) && (sq_target[4:1] == 4'h1);
  wire upper_lost = (sq_src == `BR_SQSRC_BACKEND) || br_ptr_older(sq_ptr, upper_ptr_reg);
  always @(posedge clk) begin
    if (rst) upper_valid_reg <= 1'b0;
    else if (sq_valid && upper_new) upper_valid_reg <= 1'b1;
    else if (sq_valid && upper_lost) upper_valid_reg <= 1'b0;
    else if (!sq_valid && block_done && upper_here) upper_valid_reg <= 1'b0;
    if (sq_valid && upper_new) upper_ptr_reg <= sq_ptr;
  end

  // Report. A squash that removes the block drops it. One that names the
  // block keeps it, as the rewrite of the block's end and the result land
  // in different fields.
  always @(posedge clk) begin
    if (rst) pr_valid_reg <= 1'b0;
    else pr_valid_reg <= block_done && !cut_held;
  end

  always @(posedge clk) begin
    pr_ptr_reg <= block_ptr;
    pr_present_reg <= walk_covers && !block_decodes;
    pr_faults_reg <= block_faults;
    if (block_decodes) pr_uncovered_reg <= block_start;
    else if (walk_covers) pr_uncovered_reg <= block_end;
    else if (walk_behind) pr_uncovered_reg <= block_start;
    else pr_uncovered_reg <= walk_pc;
  end

  assign pr_valid = pr_valid_reg;
  assign pr_ptr = pr_ptr_reg;
  assign pr_present = pr_present_reg;
  assign pr_uncovered_pc = pr_uncovered_reg;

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
    walk_pc_reg <= walk_pc_load;
    walk_set_reg <= walk_pc_load[9:5];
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
      .prefetch_fault     (prefetch_fault),
      .prefetch_start     (prefetch_start),
      .prefetch_end_rel   (prefetch_end_rel),
      .prefetch_present   (prefetch_present),
      .prefetch_uncovered (prefetch_uncovered),
      .prefetch_ready     (prefetch_ready),
      .prefetch_rewind    (prefetch_rewind),
      .prefetch_rewind_ptr(prefetch_rewind_ptr),
      .lm_valid           (lm_valid),
      .lm_ptr             (lm_ptr),
      .pr_valid           (pr_valid_reg),
      .pr_ptr             (pr_ptr_reg),
      .pr_present         (pr_present_reg),
      .pr_faults          (pr_faults_reg),
      .pr_uncovered_pc    (pr_uncovered_reg),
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
