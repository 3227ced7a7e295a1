// Training record of the fetch target queue. A commit request moves the
// queue in the cycle it arrives, and the cycle after that the training
// record hands the block's start, predictor metadata and committed branch to
// the predictors.
`include "br_defs.vh"

module br_ftq_commit #(
    parameter DEPTH = `BR_FTQ_DEPTH
) (
    input wire clk,
    input wire rst,

    // Commit port
    input wire                     s_commit_valid,
    input wire [`BR_FTQ_IDX_W-1:0] s_commit_ftq,
    input wire [    `BR_OFF_W-1:0] s_commit_offset,
    input wire                     s_commit_br_valid,
    input wire [    `BR_BRT_W-1:0] s_commit_type,
    input wire                     s_commit_rvc,
    input wire                     s_commit_taken,
    input wire [     `BR_VA_W-1:0] s_commit_target,
    input wire                     s_commit_mispred,

    // Request, and whether the queue took it
    output wire                     commit_valid,
    output wire [`BR_FTQ_IDX_W-1:0] commit_ftq,
    input  wire                     commit_fire,
    input  wire [`BR_FTQ_PTR_W-1:0] commit_named_ptr,

    // Stored fields of the committed block
    input wire [      DEPTH*`BR_VA_W-1:0] start_flat,
    input wire [DEPTH*`BR_NPC_META_W-1:0] meta_flat,

    // Training record
    output wire                      tr_valid,
    output wire [      `BR_VA_W-1:0] tr_start,
    output wire                      tr_br_valid,
    output wire [     `BR_OFF_W-1:0] tr_br_off,
    output wire [     `BR_BRT_W-1:0] tr_br_type,
    output wire                      tr_br_rvc,
    output wire                      tr_taken,
    output wire [      `BR_VA_W-1:0] tr_target,
    output wire                      tr_mispred,
    output wire [`BR_NPC_META_W-1:0] tr_meta,
    output wire [ `BR_FTQ_PTR_W-1:0] tr_ptr
);

  localparam SEL_W = $clog2(DEPTH);
  localparam SEL_SIZE = 1 << SEL_W;


  // Stored fields by entry
  wire [`BR_VA_W-1:0] entry_start[0:SEL_SIZE-1];
  wire [`BR_NPC_META_W-1:0] entry_meta[0:SEL_SIZE-1];

  genvar entry;
  generate
    for (entry = 0; entry < SEL_SIZE; entry = entry + 1) begin : g_field
      localparam integer SOURCE = (entry < DEPTH) ? entry : 0;
      assign entry_start[entry] = start_flat[SOURCE*`BR_VA_W+:`BR_VA_W];
      assign entry_meta[entry] = meta_flat[SOURCE*`BR_NPC_META_W+:`BR_NPC_META_W];
    end
  endgenerate

  // The port is registered in br_ifu, so the request moves the queue in the
  // cycle it arrives here
  assign commit_valid = s_commit_valid;
  assign commit_ftq = s_commit_ftq;

  // Training record. It loads on every request and tr_valid
  // qualifies it, which keeps the squash and the reset off the enables.
  reg tr_valid_reg;
  reg [`BR_VA_W-1:0] tr_start_reg;
  reg tr_br_valid_reg;
  reg [`BR_OFF_W-1:0] tr_br_off_reg;
  reg [`BR_BRT_W-1:0] tr_br_type_reg;
  reg tr_br_rvc_reg;
  reg tr_taken_reg;
  reg [`BR_VA_W-1:0] tr_target_reg;
  reg tr_mispred_reg;
  reg [`BR_NPC_META_W-1:0] tr_meta_reg;
  reg [`BR_FTQ_PTR_W-1:0] tr_ptr_reg;

  wire [SEL_W-1:0] commit_sel = s_commit_ftq[SEL_W-1:0];

  always @(posedge clk) begin
    if (rst) tr_valid_reg <= 1'b0;
    else tr_valid_reg <= commit_fire;
  end

  always @(posedge clk) begin
    if (s_commit_valid) begin
      tr_start_reg <= entry_start[commit_sel];
      tr_meta_reg <= entry_meta[commit_sel];
      tr_ptr_reg <= commit_named_ptr;
      tr_br_valid_reg <= s_commit_br_valid;
      tr_br_off_reg <= s_commit_offset;
      tr_br_type_reg <= s_commit_type;
      tr_br_rvc_reg <= s_commit_rvc;
      tr_taken_reg <= s_commit_taken;
      tr_target_reg <= s_commit_target;
      tr_mispred_reg <= s_commit_mispred;
    end
  end

  assign tr_valid = tr_valid_reg;
  assign tr_start = tr_start_reg;
  assign tr_br_valid = tr_br_valid_reg;
  assign tr_br_off = tr_br_off_reg;
  assign tr_br_type = tr_br_type_reg;
  assign tr_br_rvc = tr_br_rvc_reg;
  assign tr_taken = tr_taken_reg;
  assign tr_target = tr_target_reg;
  assign tr_mispred = tr_mispred_reg;
  assign tr_meta = tr_meta_reg;
  assign tr_ptr = tr_ptr_reg;

endmodule
