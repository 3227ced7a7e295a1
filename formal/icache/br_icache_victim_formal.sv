// Proof harness for the victim choice: a way outside the mask whenever one is left
`include "br_defs.vh"

module br_icache_victim_formal (
    input logic clk,
    input logic rst,

    input logic [`BR_IC_SET_W-1:0] pred_set0,
    input logic [`BR_IC_SET_W-1:0] pred_set1,
    input logic                    hit0_valid,
    input logic [`BR_IC_SET_W-1:0] hit0_set,
    input logic [`BR_IC_WAY_W-1:0] hit0_way,
    input logic                    hit1_valid,
    input logic [`BR_IC_SET_W-1:0] hit1_set,
    input logic [`BR_IC_WAY_W-1:0] hit1_way,
    input logic [`BR_IC_SET_W-1:0] victim_set,
    input logic [ `BR_IC_WAYS-1:0] victim_valid,
    input logic [ `BR_IC_WAYS-1:0] victim_mask,
    input logic                    fill_valid,
    input logic [`BR_IC_SET_W-1:0] fill_set,
    input logic [`BR_IC_WAY_W-1:0] fill_way
);

  logic [`BR_IC_WAY_W-1:0] victim_way;

  br_icache_repl u_repl (
      .clk         (clk),
      .rst         (rst),
      .pred_set0   (pred_set0),
      .pred_set1   (pred_set1),
      .pred_way0   (),
      .pred_way1   (),
      .hit0_valid  (hit0_valid),
      .hit0_set    (hit0_set),
      .hit0_way    (hit0_way),
      .hit1_valid  (hit1_valid),
      .hit1_set    (hit1_set),
      .hit1_way    (hit1_way),
      .victim_set  (victim_set),
      .victim_valid(victim_valid),
      .victim_mask (victim_mask),
      .victim_way  (victim_way),
      .fill_valid  (fill_valid),
      .fill_set    (fill_set),
      .fill_way    (fill_way)
  );

  // Any replacement state, from any start
  a_victim_unmasked :
  assert property (@(posedge clk) (&victim_mask) || !victim_mask[victim_way]);

endmodule
