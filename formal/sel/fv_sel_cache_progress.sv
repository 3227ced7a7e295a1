// Proof harness: after a back-end redirect whose target the plan gives to
// the micro-op cache, the target's first micro-op is written into the
// micro-op queue within CACHE_BOUND cycles. A U3 model offers the target's
// line 4 to 7 cycles after the redirect, with front-end squashes and queue
// room chosen freely before the redirect, and U4 and the merge carry it to
// the queue.
`include "br_defs.vh"

module fv_sel_cache_progress (
    input logic clk,

    // Free choices
    input logic [ `BR_VA_W-1:0] target_any,
    input logic [          1:0] u3_delay_any,
    input logic [          1:0] lanes_any,
    input logic                 early_any,
    input logic                 early_squash_any,
    input logic [`BR_REL_W-1:0] early_rel_any
);

  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int VA_W = `BR_VA_W;
  localparam int UOP_W = `BR_UOP_W;
  localparam int REL_W = `BR_REL_W;
  localparam int LANES = `BR_LANES;
  localparam int STEP_W = 4;
  // U3's first lane comes in cycle 4 at the earliest (lookup in P1, U2,
  // U3), U4 takes one more cycle, and the model's U3 may be three cycles late
  localparam int U3_EARLIEST = 4;
  localparam int CACHE_BOUND = U3_EARLIEST + 3 + 1;

  // Reset in cycle 0, wrong-path traffic in 1 and 2, the redirect in 3.
  // Cycles are counted from the redirect.
  localparam int REDIRECT_STEP = 3;
  logic [STEP_W-1:0] step_reg = '0;
  always_ff @(posedge clk) if (step_reg != '1) step_reg <= step_reg + 1'b1;
  wire rst = step_reg == 4'd0;
  wire redirect = step_reg == 4'(REDIRECT_STEP);
  wire [STEP_W-1:0] since = step_reg - 4'(REDIRECT_STEP);

  logic [VA_W-1:0] target_c;
  logic [1:0] u3_delay_c;
  logic [1:0] lanes_c;

  always_ff @(posedge clk) begin
    if (rst) begin
      target_c   <= target_any;
      u3_delay_c <= u3_delay_any;
      lanes_c    <= lanes_any;
    end
  end

  always_comb begin
    if (!rst) assume (target_c[VA_W-1:40] == '0 && target_c[1:0] == 2'b00);
  end

  // Squash bus: a front-end squash of block 3 may come before the redirect,
  // which names block 5; the target's block is 6
  localparam [PTR_W-1:0] EARLY_PTR = 6'd3;
  localparam [PTR_W-1:0] SQUASH_PTR = 6'd5;
  localparam [PTR_W-1:0] BLOCK_PTR = 6'd6;

  wire early_squash = early_squash_any && step_reg == 4'd2;
  wire sq_valid = redirect || early_squash;
  wire [PTR_W-1:0] sq_ptr = redirect ? SQUASH_PTR : EARLY_PTR;
  wire [REL_W-1:0] sq_rel = redirect ? '0 : early_rel_any;
  wire sq_keep = !redirect;
  wire sq_backend = redirect;
  wire [VA_W-1:0] sq_target = target_c;

  // Block 6 enters the FTQ two cycles after the redirect
  wire enq_valid = since == 4'd2;
  wire [PTR_W-1:0] tail_ptr = (since >= 4'd3 && step_reg >= 4'(REDIRECT_STEP)) ? 6'd7 : BLOCK_PTR;

  // U3: a wrong-path line for block 4 before the redirect, then the
  // target's line of one to four sequential 32-bit instructions, offered
  // until taken
  logic target_done_reg;
  wire early_show = early_any && step_reg == 4'd2;
  wire target_show = !target_done_reg && step_reg >= 4'(REDIRECT_STEP) &&
      since >= 4'(U3_EARLIEST) + 4'(u3_delay_c);
  wire [LANES-1:0] u3_valid;
  logic [LANES*UOP_W-1:0] u3_uop;
  logic [LANES*VA_W-1:0] u3_pc;
  logic [LANES*PTR_W-1:0] u3_ptr;
  wire u3_ready;

  always_comb begin
    u3_uop = '0;
    u3_pc  = '0;
    u3_ptr = '0;
    for (int k = 0; k < 4; k++) begin
      u3_uop[k*UOP_W+`BR_UOP_LAST] = 1'b1;
      u3_pc[k*VA_W+:VA_W] = early_show ? target_c + VA_W'(4 * k) + VA_W'(64) :
          target_c + VA_W'(4 * k);
      u3_ptr[k*PTR_W+:PTR_W] = early_show ? 6'd4 : BLOCK_PTR;
    end
  end

  assign u3_valid = (early_show || target_show) ?
      LANES'((16'hF >> (2'd3 - lanes_c)) & 16'hF) : '0;

  always_ff @(posedge clk) begin
    if (rst || redirect) target_done_reg <= 1'b0;
    else if (target_show && u3_ready) target_done_reg <= 1'b1;
  end

  // U4 and the merge
  wire cut_valid;
  wire [PTR_W-1:0] cut_ptr;
  wire [REL_W-1:0] cut_rel;
  wire cut_keep;
  wire [1:0] cut_base;
  wire [LANES-1:0] u4_valid;
  wire [LANES*UOP_W-1:0] u4_uop;
  wire [LANES*VA_W-1:0] u4_pc;
  wire [LANES*PTR_W-1:0] u4_ptr;
  wire u4_ready;

  br_sel_u4 u_u4 (
      .clk      (clk),
      .rst      (rst),
      .flush    (sq_valid && sq_backend),
      .cut_valid(cut_valid),
      .cut_ptr  (cut_ptr),
      .cut_rel  (cut_rel),
      .cut_keep (cut_keep),
      .cut_base (cut_base),
      .u3_valid (u3_valid),
      .u3_uop   (u3_uop),
      .u3_pc    (u3_pc),
      .u3_ptr   (u3_ptr),
      .u3_ready (u3_ready),
      .u4_valid (u4_valid),
      .u4_uop   (u4_uop),
      .u4_pc    (u4_pc),
      .u4_ptr   (u4_ptr),
      .u4_ready (u4_ready)
  );

  wire [3:0] wr_count;
  wire [LANES*UOP_W-1:0] wr_uop;
  wire [LANES*VA_W-1:0] wr_pc;
  wire [LANES*PTR_W-1:0] wr_ptr;

  // The decoder takes each squash one cycle after the bus
  logic squash_last_reg;

  always_ff @(posedge clk) squash_last_reg <= !rst && sq_valid;

  br_sel_merge u_merge (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (sq_valid),
      .sq_ptr       (sq_ptr),
      .sq_rel       (sq_rel),
      .sq_keep      (sq_keep),
      .sq_backend   (sq_backend),
      .sq_target    (sq_target),
      .enq_valid    (enq_valid),
      .enq_ready    (1'b1),
      .enq_start    (target_c),
      .enq_end_rel  (6'd32),
      .enq_taken    (1'b0),
      .tail_idx     (tail_ptr[`BR_FTQ_IDX_W-1:0]),
      .d4_squash    (squash_last_reg),
      .d4_valid     ({`BR_DEC_WIDTH{1'b0}}),
      .d4_uop       ({`BR_DEC_WIDTH * UOP_W{1'b0}}),
      .d4_pc        ({`BR_DEC_WIDTH * VA_W{1'b0}}),
      .d4_ptr       ({`BR_DEC_WIDTH * PTR_W{1'b0}}),
      .d4_ready     (),
      .u4_valid     (u4_valid),
      .u4_uop       (u4_uop),
      .u4_pc        (u4_pc),
      .u4_ptr       (u4_ptr),
      .u4_ready     (u4_ready),
      .free_count   (7'd64),
      .wr_count     (wr_count),
      .wr_uop       (wr_uop),
      .wr_pc        (wr_pc),
      .wr_ptr       (wr_ptr),
      .cut_valid_reg(cut_valid),
      .cut_ptr_reg  (cut_ptr),
      .cut_rel_reg  (cut_rel),
      .cut_keep_reg (cut_keep),
      .cut_base_reg (cut_base),
      .expect_ptr   (),
      .cnt_uops_dec (),
      .cnt_uops_uoc ()
  );

  // The first write after the redirect is the target's first micro-op, and
  // it comes within the bound
  logic written_reg;

  always_ff @(posedge clk) begin
    if (rst || redirect) written_reg <= 1'b0;
    else if (wr_count != 4'd0) written_reg <= 1'b1;
  end

  always_comb begin
    if (!rst && step_reg > 4'(REDIRECT_STEP)) begin
      if (since == 4'(CACHE_BOUND)) assert (written_reg || wr_count != 4'd0);
      if (wr_count != 4'd0 && !written_reg)
        assert (wr_ptr[PTR_W-1:0] == BLOCK_PTR && wr_pc[VA_W-1:0] == target_c);
      cover (wr_count != 4'd0 && !written_reg && since == 4'(U3_EARLIEST + 1));
      cover (wr_count != 4'd0 && !written_reg && since == 4'(CACHE_BOUND));
    end
  end

endmodule
