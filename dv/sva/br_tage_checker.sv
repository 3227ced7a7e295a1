// Bound assertions for br_tage: override timing, the array port and training
`include "br_defs.vh"

module br_tage_checker (
    input logic clk,
    input logic rst,

    input logic                     sq_valid,
    input logic [`BR_FTQ_PTR_W-1:0] sq_ptr,

    input logic                     p0_valid,
    input logic                     p1_fire,
    input logic [`BR_FTQ_PTR_W-1:0] p1_ptr,
    input logic                     enq_br_valid,
    input logic [    `BR_BRT_W-1:0] enq_br_type,
    input logic                     enq_taken,
    input logic [     `BR_VA_W-1:0] enq_target,
    input logic [     `BR_VA_W-1:0] p1_ret_pc,
    input logic                     steal,

    input logic                     ov_valid,
    input logic [`BR_FTQ_PTR_W-1:0] ov_ptr,
    input logic                     ov_taken,
    input logic [     `BR_VA_W-1:0] ov_target,

    input logic                 tr_valid,
    input logic                 tr_br_valid,
    input logic [`BR_BRT_W-1:0] tr_br_type,

    // Internals
    input logic                          sweep_busy,
    input logic                          tr_grant,
    input logic                          tr_write,
    input logic                          tr_bim_access,
    input logic [`BR_TAGE_BIM_ROW_W-1:0] tr_bim_row,
    input logic [`BR_TAGE_BIM_ROW_W-1:0] p0_bim_row,
    input logic                          p2_valid_reg,
    input logic [     `BR_FTQ_PTR_W-1:0] p2_ptr_reg
);

  `include "br_func.vh"

  // Shadow of the block two cycles back, killed by a squash that removes it
  logic                     s2_valid;
  logic [`BR_FTQ_PTR_W-1:0] s2_ptr;
  logic                     s2_cond;
  logic                     s2_taken;
  logic [     `BR_VA_W-1:0] s2_target;
  logic [     `BR_VA_W-1:0] s2_fall;
  logic                     s3_valid;
  logic [`BR_FTQ_PTR_W-1:0] s3_ptr;
  logic                     s3_cond;
  logic                     s3_taken;
  logic [     `BR_VA_W-1:0] s3_target;
  logic [     `BR_VA_W-1:0] s3_fall;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s2_valid <= p1_fire;
      s3_valid <= s2_valid && !(sq_valid && !br_ptr_older(s2_ptr, sq_ptr));
    end
    s2_ptr <= p1_ptr;
    s2_cond <= enq_br_valid && (enq_br_type == `BR_BRT_COND);
    s2_taken <= enq_taken;
    s2_target <= enq_target;
    s2_fall <= p1_ret_pc;
    s3_ptr <= s2_ptr;
    s3_cond <= s2_cond;
    s3_taken <= s2_taken;
    s3_target <= s2_target;
    s3_fall <= s2_fall;
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |=> !ov_valid)
  else br_sva_pkg::fail($sformatf("%m"), "override right after reset");

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown({ov_valid, steal, tr_grant}))
  else br_sva_pkg::fail($sformatf("%m"), "unknown override, steal or grant");

  // An override names the conditional block enqueued two cycles earlier,
  // flips its direction and restarts at the matching target
  a_override_block :
  assert property (@(posedge clk) disable iff (rst)
      ov_valid |-> s3_valid && s3_cond && (ov_ptr == s3_ptr))
  else br_sva_pkg::fail($sformatf("%m"), "override for a block that is not in P3");

  a_override_flips :
  assert property (@(posedge clk) disable iff (rst) ov_valid |-> ov_taken != s3_taken)
  else br_sva_pkg::fail($sformatf("%m"), "override keeps the fast direction");

  a_override_target :
  assert property (@(posedge clk) disable iff (rst)
      ov_valid |-> ov_target == (ov_taken ? s3_target : s3_fall))
  else
    br_sva_pkg::fail($sformatf("%m"),
                     "override target is neither the branch target nor the fall-through");

  a_p2_shadow :
  assert property (@(posedge clk) disable iff (rst)
      (p2_valid_reg == s2_valid) && (!s2_valid || (p2_ptr_reg == s2_ptr)))
  else br_sva_pkg::fail($sformatf("%m"), "P2 does not hold the block enqueued last cycle");

  // Array port: nothing during the reset sweep, never the base bank P0
  // reads nor the tagged read of a block leaving P1, and P0 stays off in
  // the cycle after we raise steal unless a squash cancels it
  a_no_grant_in_sweep :
  assert property (@(posedge clk) disable iff (rst) sweep_busy |-> !tr_grant)
  else br_sva_pkg::fail($sformatf("%m"), "training access during the sweep");

  a_bank_free :
  assert property (@(posedge clk) disable iff (rst)
      (tr_grant && tr_bim_access && p0_valid) |-> (tr_bim_row[0] != p0_bim_row[0]))
  else br_sva_pkg::fail($sformatf("%m"), "training takes the base bank that P0 reads");

  a_steal_holds_p0 :
  assert property (@(posedge clk) disable iff (rst) steal && !sq_valid |=> !p0_valid)
  else br_sva_pkg::fail($sformatf("%m"), "P0 reads while the arrays are taken");

  a_sweep_holds_p0 :
  assert property (@(posedge clk) disable iff (rst) sweep_busy |-> !p0_valid)
  else br_sva_pkg::fail($sformatf("%m"), "P0 reads while the arrays are swept");

  a_p1_keeps_read :
  assert property (@(posedge clk) disable iff (rst) tr_grant |-> !p1_fire)
  else br_sva_pkg::fail($sformatf("%m"), "training takes the tagged port from a block leaving P1");

  a_write_granted :
  assert property (@(posedge clk) disable iff (rst) tr_write |-> tr_grant)
  else br_sva_pkg::fail($sformatf("%m"), "array write without the port");

  // Covers
  c_override_taken :
  cover property (@(posedge clk) disable iff (rst) ov_valid && ov_taken);
  c_override_not_taken :
  cover property (@(posedge clk) disable iff (rst) ov_valid && !ov_taken);
  c_steal :
  cover property (@(posedge clk) disable iff (rst) steal && !sweep_busy);
  c_train_cond :
  cover property (@(posedge clk) disable iff (rst)
      tr_valid && tr_br_valid && (tr_br_type == `BR_BRT_COND));

endmodule

bind br_tage br_tage_checker u_br_tage_checker (.*);
