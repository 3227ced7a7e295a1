// Statistical corrector tables: a bias table indexed by PC and the TAGE
// direction, and a table indexed by PC and a short global history fold
`include "br_defs.vh"

module br_tage_sc (
    input wire clk,
    input wire rst,

    // P1 read, both bias entries of the PC
    input  wire [`BR_TAGE_SC_IDX_W-1:0] rd_bias_idx,
    input  wire [`BR_TAGE_SC_IDX_W-1:0] rd_hist_idx,
    output wire [    `BR_TAGE_SC_W-1:0] rd_bias_nt,
    output wire [    `BR_TAGE_SC_W-1:0] rd_bias_t,
    output wire [    `BR_TAGE_SC_W-1:0] rd_hist,

    // Training read and write
    input  wire [`BR_TAGE_SC_IDX_W-1:0] tr_bias_idx,
    input  wire                         tr_pred,
    input  wire [`BR_TAGE_SC_IDX_W-1:0] tr_hist_idx,
    output wire [    `BR_TAGE_SC_W-1:0] tr_bias,
    output wire [    `BR_TAGE_SC_W-1:0] tr_hist,
    input  wire                         tr_write,
    input  wire                         tr_taken
);

  localparam W = `BR_TAGE_SC_W;
  localparam IDX_W = `BR_TAGE_SC_IDX_W;
  localparam ENTRIES = 1 << IDX_W;
  localparam [W-1:0] CTR_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam [W-1:0] CTR_MIN = {1'b1, {(W - 1) {1'b0}}};

  // Signed counters, zero after reset
  reg [W-1:0] bias_reg[0:2*ENTRIES-1];
  reg [W-1:0] hist_reg[  0:ENTRIES-1];

  assign rd_bias_nt = bias_reg[{rd_bias_idx, 1'b0}];
  assign rd_bias_t = bias_reg[{rd_bias_idx, 1'b1}];
  assign rd_hist = hist_reg[rd_hist_idx];

  wire [IDX_W:0] tr_bias_sel = {tr_bias_idx, tr_pred};

  assign tr_bias = bias_reg[tr_bias_sel];
  assign tr_hist = hist_reg[tr_hist_idx];

  function [W-1:0] ctr_step;
    input [W-1:0] ctr;
    input up;
    begin
      if (up) ctr_step = (ctr == CTR_MAX) ? ctr : ctr + 1'b1;
      else ctr_step = (ctr == CTR_MIN) ? ctr : ctr - 1'b1;
    end
  endfunction

  integer entry;

  always @(posedge clk) begin
    if (rst) begin
      for (entry = 0; entry < 2 * ENTRIES; entry = entry + 1) bias_reg[entry] <= {W{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) hist_reg[entry] <= {W{1'b0}};
    end else if (tr_write) begin
      bias_reg[tr_bias_sel] <= ctr_step(tr_bias, tr_taken);
      hist_reg[tr_hist_idx] <= ctr_step(tr_hist, tr_taken);
    end
  end

endmodule
