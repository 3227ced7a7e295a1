// Loop predictor: a few fully associative entries that learn the trip count
// of a conditional branch closing a loop and, once the count has repeated,
// predict its exit. Each FTQ entry records the speculative iteration counts
// from before its block, so a squash puts them back exactly.
`include "br_defs.vh"

module br_tage_loop (
    input wire clk,
    input wire rst,

    // P2 lookup and speculative update
    input  wire                           p2_valid,
    input  wire                           p2_live,
    input  wire                           p2_cond,
    input  wire [      `BR_FTQ_IDX_W-1:0] p2_slot,
    input  wire [`BR_TAGE_LOOP_TAG_W-1:0] p2_tag,
    output wire                           p2_use,
    output wire                           p2_pred,
    input  wire                           p3_final,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_IDX_W-1:0] sq_slot,
    input wire [    `BR_BRT_W-1:0] sq_brtype,
    input wire                     sq_taken,

    // Commit of a conditional branch
    input wire                           tr_valid,
    input wire [`BR_TAGE_LOOP_TAG_W-1:0] tr_tag,
    input wire                           tr_taken,
    input wire                           tr_mispred
);

  localparam WAYS = `BR_TAGE_LOOP_WAYS;
  localparam WAY_W = `BR_TAGE_LOOP_WAY_W;
  localparam TAG_W = `BR_TAGE_LOOP_TAG_W;
  localparam ITER_W = `BR_TAGE_LOOP_ITER_W;
  localparam DEPTH = `BR_FTQ_DEPTH;
  localparam SEL_W = `BR_FTQ_IDX_W;
  localparam REC_W = 1 + WAY_W + WAYS * ITER_W;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [SEL_W-1:0] DEPTH_SEL = DEPTH_WORD[SEL_W-1:0];
  localparam [SEL_W-1:0] SEL_ZERO = {SEL_W{1'b0}};
  localparam [1:0] CONF_MAX = 2'd3;

  // Entries
  reg [WAYS-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:WAYS-1];
  reg [ITER_W-1:0] trip_reg[0:WAYS-1];
  reg [1:0] conf_reg[0:WAYS-1];
  reg dir_reg[0:WAYS-1];
  reg [ITER_W-1:0] commit_iter_reg[0:WAYS-1];
  reg [WAYS*ITER_W-1:0] spec_iter_reg;
  reg [WAY_W-1:0] victim_reg;

  // P2 lookup
  reg [WAYS-1:0] p2_match;
  reg [WAY_W-1:0] p2_way;
  integer way;

  always @(*) begin
    p2_way = {WAY_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      p2_match[way] = valid_reg[way] && (tag_reg[way] == p2_tag);
      if (p2_match[way]) p2_way = way[WAY_W-1:0];
    end
  end

  // The step of the block in P3 is written at the end of P3 and forwarded
  // to the block in P2, so that the final direction reaches only registers.
  reg p3_step_reg;
  reg [WAY_W-1:0] p3_way_reg;
  reg [ITER_W-1:0] p3_iter_reg;

  wire [ITER_W-1:0] p3_new = (p3_final == dir_reg[p3_way_reg]) ? p3_iter_reg + 1'b1 : {ITER_W{1'b0}};

  reg [WAYS*ITER_W-1:0] spec_view;

  always @(*) begin
    spec_view = spec_iter_reg;
    if (p3_step_reg) spec_view[p3_way_reg*ITER_W+:ITER_W] = p3_new;
  end

  wire p2_hit = |p2_match;
  wire [ITER_W-1:0] p2_iter = spec_view[p2_way*ITER_W+:ITER_W];
  wire p2_exit = p2_iter == trip_reg[p2_way];

  assign p2_use  = p2_hit && p2_cond && (conf_reg[p2_way] == CONF_MAX);
  assign p2_pred = p2_exit ? !dir_reg[p2_way] : dir_reg[p2_way];

  // Records, written when a block leaves P2, killed or not
  reg [REC_W-1:0] rec_reg[0:DEPTH-1];
  reg [DEPTH-1:0] rec_valid_reg;
  wire [SEL_W-1:0] p2_sel = p2_slot;

  always @(posedge clk) begin
    if (rst) rec_valid_reg <= {DEPTH{1'b0}};
    else if (p2_valid) rec_valid_reg[p2_sel] <= 1'b1;
  end

  always @(posedge clk) begin
    if (p2_valid) rec_reg[p2_sel] <= {p2_hit && p2_cond, p2_way, spec_view};
  end

  // Restore, one cycle after the squash
  reg rs_valid_reg;
  reg [SEL_W-1:0] rs_sel_reg;
  reg rs_cond_reg;
  reg rs_taken_reg;

  always @(posedge clk) begin
    if (rst) rs_valid_reg <= 1'b0;
    else rs_valid_reg <= sq_valid;
  end

  always @(posedge clk) begin
    rs_sel_reg   <= sq_slot;
    rs_cond_reg  <= sq_brtype == `BR_BRT_COND;
    rs_taken_reg <= sq_taken;
  end

  wire [REC_W-1:0] rs_rec = rec_valid_reg[(rs_sel_reg < DEPTH_SEL) ? rs_sel_reg : SEL_ZERO] ? rec_reg[(rs_sel_reg < DEPTH_SEL) ? rs_sel_reg : SEL_ZERO] : {REC_W{1'b0}};
  wire rs_hit = rs_rec[REC_W-1] && rs_cond_reg;
  wire [WAY_W-1:0] rs_way = rs_rec[REC_W-2-:WAY_W];
  wire [WAYS*ITER_W-1:0] rs_iters = rs_rec[WAYS*ITER_W-1:0];

  // Commit training
  reg [WAYS-1:0] tr_match;
  reg [WAY_W-1:0] tr_way;

  always @(*) begin
    tr_way = {WAY_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      tr_match[way] = valid_reg[way] && (tag_reg[way] == tr_tag);
      if (tr_match[way]) tr_way = way[WAY_W-1:0];
    end
  end

  wire tr_hit = tr_valid && (|tr_match);
  // Only a mispredicted fall-through allocates, as the exit of a loop whose
  // body branch is taken. Taking the direction from any mispredict would
  // teach a mostly taken branch that taken is its exit. A confident victim
  // is not replaced at once, only weakened, so that an unrelated mispredict
  // cannot push a learned loop out.
  wire tr_miss = tr_valid && !(|tr_match) && tr_mispred && !tr_taken;
  wire victim_strong = valid_reg[victim_reg] && (conf_reg[victim_reg] == CONF_MAX);
  wire tr_alloc = tr_miss && !victim_strong;
  wire tr_weaken = tr_miss && victim_strong;
  wire tr_body = tr_taken == dir_reg[tr_way];
  wire [ITER_W-1:0] tr_iter = commit_iter_reg[tr_way];

  // Speculative counts: the restore, else the P3 step, then a new entry.
  // A restore never meets a P3 step, because the block in P2 at the squash
  // is the squashed one or younger.
  reg [WAYS*ITER_W-1:0] spec_next;
  reg [ITER_W-1:0] spec_way;

  always @(*) begin
    spec_next = spec_view;
    spec_way  = {ITER_W{1'b0}};
    if (rs_valid_reg) begin
      spec_next = rs_iters;
      if (rs_hit) begin
        spec_way = rs_iters[rs_way*ITER_W+:ITER_W];
        spec_next[rs_way*ITER_W+:ITER_W] = (rs_taken_reg == dir_reg[rs_way]) ?
            spec_way + 1'b1 : {ITER_W{1'b0}};
      end
    end
    if (tr_alloc) spec_next[victim_reg*ITER_W+:ITER_W] = {ITER_W{1'b0}};
  end

  always @(posedge clk) begin
    if (rst) p3_step_reg <= 1'b0;
    else p3_step_reg <= p2_live && p2_hit && p2_cond;
  end

  always @(posedge clk) begin
    p3_way_reg  <= p2_way;
    p3_iter_reg <= p2_iter;
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {WAYS{1'b0}};
      spec_iter_reg <= {WAYS * ITER_W{1'b0}};
      victim_reg <= {WAY_W{1'b0}};
    end else begin
      spec_iter_reg <= spec_next;
      if (tr_alloc) valid_reg[victim_reg] <= 1'b1;
      if (tr_miss) victim_reg <= victim_reg + 1'b1;
    end
  end

  // A loop exit that repeats the trip count builds confidence, any other
  // exit learns the new count
  always @(posedge clk) begin
    if (tr_alloc) begin
      tag_reg[victim_reg] <= tr_tag;
      dir_reg[victim_reg] <= !tr_taken;
      trip_reg[victim_reg] <= {ITER_W{1'b0}};
      conf_reg[victim_reg] <= 2'd0;
      commit_iter_reg[victim_reg] <= {ITER_W{1'b0}};
    end else if (tr_weaken) begin
      conf_reg[victim_reg] <= CONF_MAX - 1'b1;
    end else if (tr_hit) begin
      if (tr_body) begin
        commit_iter_reg[tr_way] <= tr_iter + 1'b1;
      end else begin
        commit_iter_reg[tr_way] <= {ITER_W{1'b0}};
        if (tr_iter == trip_reg[tr_way]) begin
          if (conf_reg[tr_way] != CONF_MAX) conf_reg[tr_way] <= conf_reg[tr_way] + 1'b1;
        end else begin
          trip_reg[tr_way] <= tr_iter;
          conf_reg[tr_way] <= 2'd0;
        end
      end
    end
  end

endmodule
