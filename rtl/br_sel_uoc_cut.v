// U3 of the micro-op cache path. We keep a shadow of the lines in flight in
// br_uoc and cut the line at the head to its blocks and to the plan the probe
// left (first uncovered PC per block), using block fields read a cycle ahead
// into registers. The longest run of lanes that may go is offered to U4, and
// a line that stops the stream or ends at a stale taken end tells U1 to hold.
`include "br_defs.vh"

module br_sel_uoc_cut (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire                     sq_end_taken,
    input wire                     sq_bound,

    // Block copy writes of this cycle
    input wire                     p2_valid,
    input wire [`BR_FTQ_IDX_W-1:0] p2_idx,
    input wire [              7:0] p2_start_hw,
    input wire [    `BR_REL_W-1:0] p2_end_rel,
    input wire                     p2_taken,
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,
    input wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input wire                     pr_live,
    input wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input wire                     pr_present,
    input wire [              7:0] pr_uncovered_hw,
    input wire                     lm_write,
    input wire [`BR_FTQ_IDX_W-1:0] lm_idx,
    input wire [              7:0] lm_hw,

    // Block copies, an entry for every index value
    input wire [(1<<`BR_FTQ_IDX_W)*`BR_VA_W-1:0] copy_start,
    input wire [(1<<`BR_FTQ_IDX_W)*`BR_REL_W-1:0] copy_end_rel,
    input wire [(1<<`BR_FTQ_IDX_W)-1:0] copy_brk,
    input wire [(1<<`BR_FTQ_IDX_W)-1:0] copy_extra,
    input wire [(1<<`BR_FTQ_IDX_W)-1:0] copy_taken,
    input wire [(1<<`BR_FTQ_IDX_W)-1:0] copy_bound,
    input wire [(1<<`BR_FTQ_IDX_W)-1:0] copy_present,
    input wire [(1<<`BR_FTQ_IDX_W)*8-1:0] copy_uncovered,

    // U1 hit, pushed into the shadow
    input wire                     u1_hit,
    input wire [`BR_FTQ_PTR_W-1:0] u1_ptr,
    input wire [              7:0] u1_hw,
    input wire [              1:0] u1_base,
    input wire [ `BR_UOC_VB_W-1:0] ul_vb,

    // Line from br_uoc
    input  wire                              ud_valid,
    input  wire [              `BR_VA_W-1:0] ud_pc,
    input  wire [       `BR_UOC_COUNT_W-1:0] ud_count,
    input  wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] ud_uop,
    output wire                              ud_ready,
    output reg                               ud_flush,

    // Line actions for U1
    output wire                     head_halt,
    output wire                     pop_stop,
    output wire                     pop_pd,
    output wire [`BR_FTQ_PTR_W-1:0] act_ptr,
    output reg  [`BR_FTQ_PTR_W-1:0] pd_blk_ptr,
    output reg  [    `BR_REL_W-1:0] pd_start_rel,
    output reg  [    `BR_REL_W-1:0] pd_end_rel_next,
    output reg  [     `BR_VA_W-1:0] pd_target_next,
    output wire                     late_pd,
    output reg  [`BR_FTQ_PTR_W-1:0] late_ptr,
    output reg  [    `BR_REL_W-1:0] late_start_rel,
    output reg  [    `BR_REL_W-1:0] late_end_rel,
    output reg  [     `BR_VA_W-1:0] late_target,

    // Offer to U4
    output reg  [              `BR_LANES-1:0] u3_valid,
    output reg  [    `BR_LANES*`BR_UOP_W-1:0] u3_uop,
    output reg  [     `BR_LANES*`BR_VA_W-1:0] u3_pc,
    output reg  [`BR_LANES*`BR_FTQ_PTR_W-1:0] u3_ptr,
    input  wire                               u3_ready
);

  `include "br_func.vh"

  localparam DEPTH = `BR_FTQ_DEPTH;
  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam LANES = `BR_LANES;
  localparam UOP_W = `BR_UOP_W;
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
  localparam LOFF_LSB = 60;
  localparam LOFF_W = 4;
  localparam KIND_LSB = 56;
  localparam FKIND_LSB = 51;
  // Blocks a line is resolved against in one pass
  localparam SPAN = 4;
  localparam BLK_W = 2;
  localparam LANE_IDX_W = `BR_LANE_IDX_W;
  // Lines in flight within br_uoc, at most three, with a spare
  localparam SHADOW = 4;

  // PC[5:0] take the halfword add, PC[47:6] only an increment
  localparam LOW_W = 6;
  localparam HIGH_W = VA_W - LOW_W;

  integer i;
  integer j;
  integer level;
  integer bit_index;

  `include "br_sel_uoc_func.vh"

  wire [HW_W-1:0] p2_end_hw = {p2_start_hw[7:4], 4'b0000} + {2'b00, last_rel(p2_end_rel)};
  wire [IDX_W-1:0] sq_idx = sq_ptr[IDX_W-1:0];
  // A squash may name the block that the P2 register writes in this cycle
  wire sq_on_p2 = p2_valid && (p2_idx == sq_idx);
  wire [3:0] sq_start_bits = sq_on_p2 ? p2_start_hw[7:4] : copy_start[sq_idx*VA_W+BASE_LSB+:4];
  wire [BASE_W-1:0] sq_base = sq_start_bits[BASE_W-1:0];
  wire [IDX_W-1:0] pr_idx = pr_ptr[IDX_W-1:0];
  wire sq_past_window = past_window(sq_rel, sq_keep);

  // Shadow of the lines inside br_uoc, oldest in entry 0. The entries move
  // down when U3 takes a line, so U3 reads its line from fixed registers.
  reg [SHADOW-1:0] sh_valid_reg;
  reg [SHADOW-1:0] sh_dead_reg;
  reg [SHADOW*PTR_W-1:0] sh_ptr_reg;
  // Pointers of the blocks after the line behind the head (entry 1), so
  // that the copy reads for that line start at flops
  reg [SPAN*PTR_W-1:0] behind_after_reg;
  reg [SHADOW*HW_W-1:0] sh_hw_reg;
  reg [SHADOW*VB_W-1:0] sh_vb_reg;
  reg [SHADOW*HW_W-1:0] sh_end_reg;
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
  // into the merge. Both candidate views are registered and the take picks
  // one a cycle later, because the take settles at the end of U3's path and
  // the view fields have a wide fan-out. The pick is kept one-hot in two
  // flops, which share that fan-out.
  reg view_valid_reg;
  reg view_own_reg;
  reg view_behind_reg;
  reg [SPAN*HW_W-1:0] view_to_end_reg[0:1];
  reg [SPAN*HW_W-1:0] view_to_last_reg[0:1];
  reg [SPAN*HW_W-1:0] view_to_uncovered_reg[0:1];
  reg [SPAN-1:0] view_live_reg[0:1];
  reg [SPAN-1:0] view_known_reg[0:1];
  reg [SPAN-1:0] view_brk_reg[0:1];
  reg [SPAN-1:0] view_taken_reg[0:1];
  reg [SPAN-1:0] view_bound_reg[0:1];
  reg [SPAN-1:0] view_open_extra_reg[0:1];
  reg [SPAN-1:0] view_present_reg[0:1];
  reg [SPAN*BASE_W-1:0] view_base_reg[0:1];

  reg [PTR_W-1:0] blk_ptr[0:SPAN];
  reg [SPAN-1:0] blk_live;
  reg [SPAN-1:0] blk_brk;
  reg [SPAN-1:0] blk_taken;
  reg [SPAN-1:0] blk_bound;
  reg [SPAN-1:0] blk_open_extra;
  reg [SPAN-1:0] blk_known;
  reg [SPAN-1:0] blk_present;
  reg [HW_W-1:0] blk_to_end[0:SPAN-1];
  reg [HW_W-1:0] blk_to_last[0:SPAN-1];
  reg [HW_W-1:0] blk_to_uncovered[0:SPAN-1];
  reg [BASE_W-1:0] blk_base[0:SPAN-1];

  // The probe result of this cycle comes from br_pfe's flops, so it is
  // taken into the view here as well. The view alone would see it a cycle
  // later, which costs the first line after a redirect a cycle. A partly
  // covered block is taken only when the head line ends at or before its
  // uncovered PC, and then counts as covered for this line, so no lane
  // compare waits on the report. Otherwise it waits for the view. The line
  // end is kept with the shadow, so only one subtract follows the report.
  // Which view block the report names is worked out with the view, a cycle
  // ahead.
  reg [SPAN-1:0] view_reported_reg[0:1];
  wire [HW_W-1:0] pr_past_end = pr_uncovered_hw - sh_end_reg[HW_W-1:0];
  wire pr_line_covered = pr_present || !pr_past_end[HW_W-1];
  reg blk_probed;

  always @* begin
    for (j = 0; j <= SPAN; j = j + 1) blk_ptr[j] = view_ptr_reg[j*PTR_W+:PTR_W];
    for (j = 0; j < SPAN; j = j + 1) begin
      blk_probed = pr_live && pr_line_covered &&
          ((view_own_reg && view_reported_reg[0][j]) || (view_behind_reg && view_reported_reg[1][j]));
      blk_live[j] = view_valid_reg && ((view_own_reg && view_live_reg[0][j]) ||
                                       (view_behind_reg && view_live_reg[1][j]));
      blk_known[j] = (view_own_reg && view_known_reg[0][j]) ||
          (view_behind_reg && view_known_reg[1][j]) || blk_probed;
      blk_brk[j] = (view_own_reg && view_brk_reg[0][j]) || (view_behind_reg && view_brk_reg[1][j]);
      blk_taken[j] = (view_own_reg && view_taken_reg[0][j]) ||
          (view_behind_reg && view_taken_reg[1][j]);
      blk_bound[j] = (view_own_reg && view_bound_reg[0][j]) ||
          (view_behind_reg && view_bound_reg[1][j]);
      blk_open_extra[j] = (view_own_reg && view_open_extra_reg[0][j]) ||
          (view_behind_reg && view_open_extra_reg[1][j]);
      blk_present[j] = blk_probed || (view_own_reg && view_present_reg[0][j]) ||
          (view_behind_reg && view_present_reg[1][j]);
      blk_to_end[j] = ({HW_W{view_own_reg}} & view_to_end_reg[0][j*HW_W+:HW_W]) |
          ({HW_W{view_behind_reg}} & view_to_end_reg[1][j*HW_W+:HW_W]);
      blk_to_last[j] = ({HW_W{view_own_reg}} & view_to_last_reg[0][j*HW_W+:HW_W]) |
          ({HW_W{view_behind_reg}} & view_to_last_reg[1][j*HW_W+:HW_W]);
      blk_to_uncovered[j] = ({HW_W{view_own_reg}} & view_to_uncovered_reg[0][j*HW_W+:HW_W]) |
          ({HW_W{view_behind_reg}} & view_to_uncovered_reg[1][j*HW_W+:HW_W]);
      blk_base[j] = ({BASE_W{view_own_reg}} & view_base_reg[0][j*BASE_W+:BASE_W]) |
          ({BASE_W{view_behind_reg}} & view_base_reg[1][j*BASE_W+:BASE_W]);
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
  reg [SPAN-1:0] ends_at_last;
  reg [SPAN-1:0] passed;
  reg [SPAN-1:0] in_block;
  reg [SPAN-1:0] runs_into;
  reg [SPAN-1:0] starts_at_end;
  reg [SPAN-1:0] in_gap;
  reg [SPAN-1:0] at_end_before;
  reg [SPAN-1:0] stale_end;
  reg [SPAN*LANES-1:0] lane_runs;
  reg [LANES-1:0] lane_back;
  reg cover_wait;
  reg cover_out;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      for (j = 0; j < SPAN; j = j + 1) begin
        at_end[j] = at_or_past(lane_off[i], blk_to_last[j]);
        at_uncovered[j] = at_or_past(lane_off[i], blk_to_uncovered[j]);
        reaches_end[j] = at_or_past(lane_end[i], blk_to_last[j]);
        ends_at_end[j] = {3'b000, lane_end[i]} == blk_to_end[j];
        ends_at_last[j] = {3'b000, lane_end[i]} == blk_to_last[j];
        starts_at_end[j] = {3'b000, lane_off[i]} == blk_to_end[j];
      end

      // A not-taken end on rel 33 of a block that is no break leaves rel 32
      // to neither block, because a block spans two windows and the next
      // one starts at rel 33. A lane that starts there, or first past it
      // behind an instruction that runs over rel 33, is dropped behind the
      // correction of the instruction before it.
      for (j = 0; j < SPAN; j = j + 1) begin
        if (i == 0) in_gap[j] = blk_open_extra[j] && ({3'b000, lane_off[i]} == blk_to_last[j]);
        else in_gap[j] = blk_open_extra[j] && at_end[j] && !at_end_before[j] && !starts_at_end[j];
      end
      at_end_before = at_end;

      // passed[j]: the lane lies past blocks 0 to j-1, none of them ends taken
      passed[0] = 1'b1;
      for (j = 1; j < SPAN; j = j + 1)
      passed[j] = passed[j-1] && at_end[j-1] && !blk_brk[j-1] && !in_gap[j-1];
      for (j = 0; j < SPAN; j = j + 1) in_block[j] = passed[j] && blk_live[j] && !at_end[j];

      // An instruction that reaches a predicted-taken end must end there
      // and be a jump or branch, else the end is stale. That also holds for
      // the end of a short block that the instruction covers wholly. An
      // instruction must not run past the end a not-taken override leaves,
      // and one that reaches rel 32 of a not-taken end on rel 33 must end
      // on rel 33.
      for (j = 0; j < SPAN; j = j + 1) begin
        if (j == 0) runs_into[j] = in_block[j];
        else
          runs_into[j] = in_block[j] ||
              (runs_into[j-1] && reaches_end[j-1] && !blk_brk[j-1] && blk_live[j]);
        stale_end[j] = runs_into[j] && reaches_end[j] &&
            ((blk_brk[j] && (blk_taken[j] ? !(ends_at_end[j] && lane_jump[i]) :
                             blk_bound[j] && !ends_at_end[j])) ||
             (blk_open_extra[j] && !ends_at_end[j]));
        lane_runs[i*SPAN+j] = runs_into[j];
      end

      // An instruction that runs on into the next block is judged with
      // that block's end, so it waits until the block is enqueued. One
      // that runs out of the view goes in a pass based on its own block.
      cover_wait = 1'b0;
      for (j = 0; j < SPAN - 1; j = j + 1)
      if (runs_into[j] && reaches_end[j] && !ends_at_last[j] && !blk_brk[j] && !blk_live[j+1])
        cover_wait = 1'b1;
      cover_out = runs_into[SPAN-1] && reaches_end[SPAN-1] && !ends_at_last[SPAN-1] &&
          !blk_brk[SPAN-1];
      lane_back[i] = 1'b0;

      lane_over[i] = passed[SPAN-1] && blk_live[SPAN-1] && at_end[SPAN-1] && !blk_brk[SPAN-1] &&
          !in_gap[SPAN-1];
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
          else if (cover_wait) lane_wait[i] = 1'b1;
          else if (cover_out) begin
            lane_over[i] = 1'b1;
            lane_back[i] = 1'b1;
          end else lane_offer[i] = 1'b1;
          lane_pd[i] = blk_known[j] && (blk_present[j] || !at_uncovered[j]) && lane_last[i] &&
              (stale_end != {SPAN{1'b0}});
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
  reg line_back;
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
    line_back = 1'b0;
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
      line_back = line_back || (first_bad[i] && lane_back[i]);
      if (first_bad[i]) act_lane = i[LANE_IDX_W-1:0];
    end
  end

  // Block the next pass starts at
  wire [PTR_W-1:0] over_base = line_back ? blk_ptr[{1'b0, lane_blk[act_lane]}] : blk_ptr[SPAN];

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
      if (line_over && sq_valid && (sq_backend || ahead_of(sq_ptr, over_base)))
        moved_dead_reg <= 1'b1;
    end
  end


  // Line actions, taken when the line leaves U3 unless a squash in the same
  // cycle removes the lane they name
  assign act_ptr = blk_ptr[{1'b0, lane_blk[act_lane]}];
  wire [REL_W-1:0] act_low = lane_pc[act_lane][HW_LSB+:REL_W];

  // Predecode request fields of every lane, picked by the one lane whose
  // instruction reaches a stale end
  reg  [REL_W-1:0] lane_base_rel;
  reg  [  LOW_W:0] lane_end_low;
  reg  [REL_W-1:0] lane_start_rel[0:LANES-1];
  reg  [REL_W-1:0] lane_end_rel[0:LANES-1];

  always @* begin
    pd_blk_ptr = {PTR_W{1'b0}};
    pd_start_rel = {REL_W{1'b0}};
    pd_end_rel_next = {REL_W{1'b0}};
    pd_target_next = {VA_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      lane_base_rel = {blk_base[lane_blk[i]], 4'b0000} - head_hw[REL_W-1:0];
      lane_end_low  = {1'b0, ud_pc[LOW_W-1:0]} + {1'b0, lane_end[i], 1'b0};
      lane_start_rel[i] = {1'b0, lane_last_start[i]} - lane_base_rel;
      lane_end_rel[i] = {1'b0, lane_end[i]} - lane_base_rel;
      if (prefix[i] && lane_pd[i]) begin
        pd_blk_ptr = pd_blk_ptr | blk_ptr[{1'b0, lane_blk[i]}];
        pd_start_rel = pd_start_rel | lane_start_rel[i];
        pd_end_rel_next = pd_end_rel_next | lane_end_rel[i];
        pd_target_next = pd_target_next |
            {lane_end_low[LOW_W] ? ud_high_inc : ud_high, lane_end_low[LOW_W-1:0]};
      end
    end
  end

  wire [REL_W-1:0] act_sq_rel = act_low - {sq_base, 4'b0000};
  wire act_squashed = sq_valid && (sq_backend || br_squashed(
      act_ptr, act_sq_rel, sq_ptr, sq_rel, sq_keep
  ));

  assign pop_stop = head_pop && !head_dead && line_stop && !act_squashed;
  // A correction is raised whenever its line leaves, also in a squash
  // cycle. br_sel_uoc checks it against that squash one cycle later, from
  // registers, which keeps the compare off the long U3 path.
  assign pop_pd   = head_pop && !head_dead && line_pd;
  // The lines behind a stop or a correction are marked dead and drain
  // through U3 rather than being flushed, which keeps this decision off
  // ud_flush and its fan-out. They are dead even when a squash removes the
  // stop or the corrected lane, since they are younger still.
  wire pop_drop = head_pop && !head_dead && (line_stop || line_pd);


  // The flush goes out one cycle after its squash, from this register, and
  // the lines it drops are marked dead in that cycle, so U3 passes none of
  // them on. No line was pushed in the squash cycle, so exactly the lines
  // held at the flush are dropped, while a lookup of the flush cycle stays.
  always @(posedge clk) begin
    if (rst) ud_flush <= 1'b0;
    else
      ud_flush <= sq_valid && (sq_backend || (sh_all_removed && (sh_valid_reg != {SHADOW{1'b0}})));
  end

  // View of the next cycle. Candidate 0 is the head's own blocks and
  // candidate 1 the blocks of the line behind it.
  reg [(SPAN+1)*PTR_W-1:0] cand_ptr[0:1];
  reg [HW_W-1:0] cand_hw[0:1];
  reg [SPAN*HW_W-1:0] cand_to_end[0:1];
  reg [SPAN*HW_W-1:0] cand_to_last[0:1];
  reg [SPAN*HW_W-1:0] cand_to_uncovered[0:1];
  reg [SPAN-1:0] cand_live[0:1];
  reg [SPAN-1:0] cand_known[0:1];
  reg [SPAN-1:0] cand_brk[0:1];
  reg [SPAN-1:0] cand_taken[0:1];
  reg [SPAN-1:0] cand_bound[0:1];
  reg [SPAN-1:0] cand_open_extra[0:1];
  reg [SPAN-1:0] cand_present[0:1];
  reg [SPAN-1:0] cand_reported[0:1];
  reg [SPAN*BASE_W-1:0] cand_base[0:1];
  reg [IDX_W-1:0] cand_idx;
  reg [HW_W-1:0] cand_end;
  reg cand_extra;
  reg [HW_W-1:0] cand_sq_end;
  reg [HW_W-1:0] cand_base_to_hw;
  reg [3:0] cand_start_bits;
  reg cand_squashed;
  integer c;

  // The block br_pfe reports on in this cycle, which is pr_ptr in the next:
  // the one at the probe pointer, or the one after it while the FTQ steps
  // on the current report
  wire pr_stepping = pr_live && (pr_ptr == probe_ptr);
  wire [PTR_W-1:0] report_ptr = pr_stepping ? br_ptr_inc(probe_ptr) : probe_ptr;

  always @* begin
    cand_ptr[0] = view_ptr_reg;
    cand_hw[0]  = head_hw;
    cand_ptr[1] = {behind_after_reg, sh_ptr_reg[PTR_W+:PTR_W]};
    cand_hw[1] = sh_hw_reg[HW_W+:HW_W];
    for (c = 0; c < 2; c = c + 1) begin
      for (j = 0; j < SPAN; j = j + 1) begin
        cand_idx = cand_ptr[c][j*PTR_W+:IDX_W];
        // Stored after this cycle: a squash keeps the blocks up to its own
        cand_live[c][j] = ahead_of(cand_ptr[c][j*PTR_W+:PTR_W], tail_ptr);
        if (sq_valid)
          cand_live[c][j] = cand_live[c][j] && !ahead_of(sq_ptr, cand_ptr[c][j*PTR_W+:PTR_W]);
        // Probed after this cycle: passed by the probe pointer, or reported now
        cand_known[c][j] = ahead_of(cand_ptr[c][j*PTR_W+:PTR_W], probe_ptr) ||
            (pr_live && (cand_ptr[c][j*PTR_W+:PTR_W] == pr_ptr));
        cand_reported[c][j] = cand_ptr[c][j*PTR_W+:PTR_W] == report_ptr;
        cand_start_bits = copy_start[cand_idx*VA_W+BASE_LSB+:4];
        cand_end = end_hw(cand_start_bits, copy_end_rel[cand_idx*REL_W+:REL_W]);
        cand_extra = copy_extra[cand_idx];
        // Distances are taken before the select, because the probe's report
        // arrives late
        cand_to_uncovered[c][j*HW_W+:HW_W] = copy_uncovered[cand_idx*HW_W+:HW_W] - cand_hw[c];
        cand_brk[c][j] = copy_brk[cand_idx];
        cand_taken[c][j] = copy_taken[cand_idx];
        cand_bound[c][j] = copy_bound[cand_idx];
        cand_open_extra[c][j] = copy_extra[cand_idx] && !copy_brk[cand_idx];
        cand_present[c][j] = copy_present[cand_idx];
        cand_base[c][j*BASE_W+:BASE_W] = copy_start[cand_idx*VA_W+BASE_LSB+:BASE_W];
        // Copy writes of this cycle, in the order the copies take them
        if (p2_valid && (cand_idx == p2_idx)) begin
          cand_start_bits = p2_start_hw[7:4];
          cand_end = p2_end_hw;
          cand_extra = extra_end(p2_end_rel);
          cand_to_uncovered[c][j*HW_W+:HW_W] = p2_start_hw - cand_hw[c];
          cand_brk[c][j] = p2_taken;
          cand_taken[c][j] = p2_taken;
          cand_bound[c][j] = 1'b0;
          cand_open_extra[c][j] = cand_extra && !p2_taken;
          cand_present[c][j] = 1'b0;
          cand_base[c][j*BASE_W+:BASE_W] = p2_start_hw[5:4];
        end
        cand_squashed = sq_valid && (cand_idx == sq_idx);
        if (cand_squashed) begin
          cand_brk[c][j] = 1'b1;
          cand_taken[c][j] = sq_end_taken;
          cand_bound[c][j] = sq_bound;
          cand_open_extra[c][j] = 1'b0;
        end
        if (pr_live && (cand_idx == pr_idx)) begin
          cand_present[c][j] = pr_present;
          cand_to_uncovered[c][j*HW_W+:HW_W] = pr_uncovered_hw - cand_hw[c];
        end
        if (lm_write && (cand_idx == lm_idx)) begin
          cand_present[c][j] = 1'b0;
          cand_to_uncovered[c][j*HW_W+:HW_W] = lm_hw - cand_hw[c];
        end
        // Lanes are placed against to_last. The taken end (to_end) lies one
        // halfword further for a 32-bit branch from the second window's last
        // halfword, which only that branch may reach. A squash ends both
        // just past its kept halfword, which for an override is the block's
        // last. The squash's end goes in last, as a single add onto a
        // distance from registers, to keep the squash bus short here.
        cand_base_to_hw = {cand_start_bits, 4'b0000} - cand_hw[c];
        cand_to_end[c][j*HW_W+:HW_W] = cand_end - cand_hw[c] +
            {{(HW_W - 1) {1'b0}}, cand_extra};
        cand_sq_end = cand_base_to_hw + {2'b00, sq_rel} + {{(HW_W - 1) {1'b0}}, sq_keep};
        if (cand_squashed) begin
          cand_to_last[c][j*HW_W+:HW_W] = sq_past_window ? cand_base_to_hw + 8'd32 : cand_sq_end;
          cand_to_end[c][j*HW_W+:HW_W]  = cand_sq_end;
        end else begin
          cand_to_last[c][j*HW_W+:HW_W] = cand_end - cand_hw[c];
        end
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
    for (j = 0; j <= SPAN; j = j + 1) push_ptr[j*PTR_W+:PTR_W] = ptr_add(u1_ptr, j[2:0]);
    if (ud_flush || (head_pop && !sh_valid_reg[1]) || (!sh_valid_reg[0] && !head_pop)) begin
      view_valid_next = 1'b0;
      view_ptr_next   = push_ptr;
    end else if (head_pop) begin
      view_pick = 1'b1;
      view_ptr_next = cand_ptr[1];
    end else if (head_part && line_over) begin
      view_valid_next = 1'b0;
      for (j = 0; j <= SPAN; j = j + 1)
      view_ptr_next[j*PTR_W+:PTR_W] = ptr_add(over_base, j[2:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      view_valid_reg  <= 1'b0;
      view_own_reg    <= 1'b1;
      view_behind_reg <= 1'b0;
    end else begin
      view_valid_reg  <= view_valid_next;
      view_own_reg    <= !view_pick;
      view_behind_reg <= view_pick;
    end
  end

  always @(posedge clk) begin
    view_ptr_reg <= view_ptr_next;
    for (c = 0; c < 2; c = c + 1) begin
      view_to_end_reg[c]       <= cand_to_end[c];
      view_to_last_reg[c]      <= cand_to_last[c];
      view_to_uncovered_reg[c] <= cand_to_uncovered[c];
      view_live_reg[c]         <= cand_live[c];
      view_known_reg[c]        <= cand_known[c];
      view_brk_reg[c]          <= cand_brk[c];
      view_taken_reg[c]        <= cand_taken[c];
      view_bound_reg[c]        <= cand_bound[c];
      view_open_extra_reg[c]   <= cand_open_extra[c];
      view_present_reg[c]      <= cand_present[c];
      view_reported_reg[c]     <= cand_reported[c];
      view_base_reg[c]         <= cand_base[c];
    end
  end

  // Late check of a taken override. The view of the lanes handed over in
  // the squash cycle was read before the squash, so their new taken end is
  // judged a cycle later from registers: the handed instruction that holds
  // the kept halfword, the block's last, must be a jump or branch ending
  // right after it, else we raise its correction then. The compare stays off
  // the squash bus.
  reg rec_valid_reg;
  reg [LANES-1:0] rec_last_reg;
  reg [LANES-1:0] rec_jump_reg;
  reg [LANES*VB_W-1:0] rec_off_reg;
  reg [LANES*VB_W-1:0] rec_end_reg;
  reg [LANES*REL_W-1:0] rec_start_rel_reg;
  reg [LANES*REL_W-1:0] rec_end_rel_reg;
  reg [SPAN*LANES-1:0] rec_runs_reg;
  reg [LANES*BLK_W-1:0] rec_blk_reg;
  reg [SPAN*PTR_W-1:0] rec_ptr_reg;
  reg [VA_W-1:0] rec_pc_reg;
  reg late_sq_reg;
  reg [PTR_W-1:0] late_sq_ptr_reg;
  reg [REL_W-1:0] late_sq_rel_reg;
  reg [3:0] late_sq_bits_reg;

  wire handed = head_offer && u3_ready && prefix_any;

  always @(posedge clk) begin
    if (rst) begin
      rec_valid_reg <= 1'b0;
      late_sq_reg   <= 1'b0;
    end else begin
      rec_valid_reg <= handed;
      late_sq_reg   <= sq_valid && !sq_backend && sq_end_taken && sq_keep;
    end
  end

  always @(posedge clk) begin
    late_sq_ptr_reg <= sq_ptr;
    late_sq_rel_reg <= sq_rel;
    late_sq_bits_reg <= sq_start_bits;
    rec_pc_reg <= ud_pc;
    rec_runs_reg <= lane_runs;
    for (j = 0; j < SPAN; j = j + 1) rec_ptr_reg[j*PTR_W+:PTR_W] <= blk_ptr[j];
    for (i = 0; i < LANES; i = i + 1) begin
      rec_last_reg[i] <= prefix[i] && lane_last[i];
      rec_jump_reg[i] <= lane_jump[i];
      rec_off_reg[i*VB_W+:VB_W] <= lane_off[i];
      rec_end_reg[i*VB_W+:VB_W] <= lane_end[i];
      rec_blk_reg[i*BLK_W+:BLK_W] <= lane_blk[i];
      rec_start_rel_reg[i*REL_W+:REL_W] <= lane_start_rel[i];
      rec_end_rel_reg[i*REL_W+:REL_W] <= lane_end_rel[i];
    end
  end

  // Kept halfword and taken end as distances from the recorded line entry
  wire [HW_W-1:0] late_kept = {late_sq_bits_reg, 4'b0000} + {2'b00, late_sq_rel_reg} -
      rec_pc_reg[HW_LSB+:HW_W];
  wire [HW_W-1:0] late_end = late_kept + 8'd1;
  reg [SPAN-1:0] late_named;
  reg [LANES-1:0] late_lane;
  wire [HIGH_W-1:0] rec_high = rec_pc_reg[VA_W-1:LOW_W];
  wire [HIGH_W-1:0] rec_high_inc = increment(rec_high);
  reg [LOW_W:0] late_low;

  always @* begin
    for (j = 0; j < SPAN; j = j + 1) late_named[j] = rec_ptr_reg[j*PTR_W+:PTR_W] == late_sq_ptr_reg;
    for (i = 0; i < LANES; i = i + 1)
    late_lane[i] = rec_valid_reg && late_sq_reg && rec_last_reg[i] &&
        ((rec_runs_reg[i*SPAN+:SPAN] & late_named) != {SPAN{1'b0}}) && !late_kept[HW_W-1] &&
        ({3'b000, rec_off_reg[i*VB_W+:VB_W]} <= late_kept) &&
        (late_kept < {3'b000, rec_end_reg[i*VB_W+:VB_W]}) &&
        !(rec_jump_reg[i] && ({3'b000, rec_end_reg[i*VB_W+:VB_W]} == late_end));
    late_ptr = {PTR_W{1'b0}};
    late_start_rel = {REL_W{1'b0}};
    late_end_rel = {REL_W{1'b0}};
    late_target = {VA_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      late_low = {1'b0, rec_pc_reg[LOW_W-1:0]} + {1'b0, rec_end_reg[i*VB_W+:VB_W], 1'b0};
      if (late_lane[i]) begin
        late_ptr = late_ptr | rec_ptr_reg[rec_blk_reg[i*BLK_W+:BLK_W]*PTR_W+:PTR_W];
        late_start_rel = late_start_rel | rec_start_rel_reg[i*REL_W+:REL_W];
        late_end_rel = late_end_rel | rec_end_rel_reg[i*REL_W+:REL_W];
        late_target = late_target |
            {late_low[LOW_W] ? rec_high_inc : rec_high, late_low[LOW_W-1:0]};
      end
    end
  end

  assign late_pd = late_lane != {LANES{1'b0}};

  // Shadow entries: squash marks, the move on a take, then the push into
  // the first free entry
  wire sh_push = u1_hit && !sq_valid;

  reg [SHADOW-1:0] sh_valid_next;
  reg [SHADOW-1:0] sh_dead_next;
  reg [SHADOW-1:0] sh_marked;
  reg [SHADOW*PTR_W-1:0] sh_ptr_next;
  reg [SPAN*PTR_W-1:0] behind_after_next;
  reg [SPAN*PTR_W-1:0] third_after;
  reg [SHADOW*HW_W-1:0] sh_hw_next;
  reg [SHADOW*VB_W-1:0] sh_vb_next;
  reg [SHADOW*HW_W-1:0] sh_end_next;
  reg [SHADOW*BASE_W-1:0] sh_base_next;
  wire [HW_W-1:0] u1_end = u1_hw + {{(HW_W - VB_W) {1'b0}}, ul_vb};

  always @* begin
    sh_marked = sh_dead_reg | sh_removed | {{(SHADOW - 1) {1'b0}}, rest_removed} |
        {SHADOW{pop_drop || late_pd}};
    sh_valid_next = sh_valid_reg;
    sh_dead_next = sh_marked;
    sh_ptr_next = sh_ptr_reg;
    for (j = 1; j <= SPAN; j = j + 1)
    third_after[(j-1)*PTR_W+:PTR_W] = ptr_add(sh_ptr_reg[2*PTR_W+:PTR_W], j[2:0]);
    behind_after_next = behind_after_reg;
    sh_hw_next = sh_hw_reg;
    sh_vb_next = sh_vb_reg;
    sh_end_next = sh_end_reg;
    sh_base_next = sh_base_reg;
    if (ud_flush) sh_valid_next = {SHADOW{1'b0}};
    else if (head_pop) begin
      sh_valid_next = {1'b0, sh_valid_reg[SHADOW-1:1]};
      sh_dead_next = {1'b0, sh_marked[SHADOW-1:1]};
      sh_ptr_next = {{PTR_W{1'b0}}, sh_ptr_reg[SHADOW*PTR_W-1:PTR_W]};
      behind_after_next = third_after;
      sh_hw_next = {{HW_W{1'b0}}, sh_hw_reg[SHADOW*HW_W-1:HW_W]};
      sh_vb_next = {{VB_W{1'b0}}, sh_vb_reg[SHADOW*VB_W-1:VB_W]};
      sh_end_next = {{HW_W{1'b0}}, sh_end_reg[SHADOW*HW_W-1:HW_W]};
      sh_base_next = {{BASE_W{1'b0}}, sh_base_reg[SHADOW*BASE_W-1:BASE_W]};
    end
    for (i = SHADOW - 1; i >= 0; i = i - 1) begin
      if (sh_push && !sh_valid_next[i] && ((i == 0) || sh_valid_next[(i>0)?i-1 : 0])) begin
        sh_valid_next[i] = 1'b1;
        sh_dead_next[i] = head_halt || late_pd;
        sh_ptr_next[i*PTR_W+:PTR_W] = u1_ptr;
        if (i == 1) behind_after_next = push_ptr[PTR_W+:SPAN*PTR_W];
        sh_hw_next[i*HW_W+:HW_W] = u1_hw;
        sh_vb_next[i*VB_W+:VB_W] = ul_vb;
        sh_end_next[i*HW_W+:HW_W] = u1_end;
        sh_base_next[i*BASE_W+:BASE_W] = u1_base;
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
    behind_after_reg <= behind_after_next;
    sh_hw_reg   <= sh_hw_next;
    sh_vb_reg   <= sh_vb_next;
    sh_end_reg  <= sh_end_next;
    sh_base_reg <= sh_base_next;
  end

endmodule
