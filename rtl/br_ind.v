// Indirect target prediction: ITTAGE with its path history, and the return
// stack. Both follow the blocks as they leave P0 and P1, keep a checkpoint
// per FTQ entry and are repaired from it on every squash.
`include "br_defs.vh"

module br_ind (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire [  `BR_SQSRC_W-1:0] sq_src,
    input wire [     `BR_VA_W-1:0] sq_target,
    input wire [    `BR_BRT_W-1:0] sq_brtype,
    input wire [     `BR_VA_W-1:0] sq_ret_pc,

    // P0 block
    input wire                p0_valid,
    input wire [`BR_VA_W-1:0] p0_pc,
    input wire                p0_dropped,

    // P1 block as enqueued
    input wire                     p1_offer,
    input wire                     enq_ready,
    input wire [`BR_FTQ_PTR_W-1:0] p1_ptr,
    input wire                     enq_br_valid,
    input wire [    `BR_BRT_W-1:0] enq_br_type,
    input wire                     enq_taken,
    input wire [     `BR_VA_W-1:0] p1_ret_pc,
    input wire [     `BR_VA_W-1:0] enq_target,

    // Return stack top
    output wire                ras_top_valid,
    output wire [`BR_VA_W-1:0] ras_top,

    // Override at P3
    output wire                     ov_valid,
    output wire [`BR_FTQ_PTR_W-1:0] ov_ptr,
    output wire                     ov_taken,
    output wire [     `BR_VA_W-1:0] ov_target,

    // Training from commit
    input wire                     tr_valid,
    input wire [`BR_FTQ_PTR_W-1:0] tr_ptr,
    input wire [    `BR_BRT_W-1:0] tr_br_type,
    input wire                     tr_taken,
    input wire [     `BR_VA_W-1:0] tr_target,
    input wire                     tr_mispred
);

  localparam SYM_W = 4;
  localparam HIST = 16;

  // Only the squash point matters here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_squash = &{1'b0, sq_rel, sq_backend, sq_src, sq_target};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [HIST*SYM_W-1:0] hist;

  // The FTQ takes the P1 block
  wire p1_go = p1_offer && enq_ready;
  wire p1_fire = p1_go && !sq_valid;

  br_ind_ras #(
      .DEPTH(32),
      .PTR_W(5)
  ) u_ras (
      .clk        (clk),
      .rst        (rst),
      .sq_valid   (sq_valid),
      .sq_ptr     (sq_ptr),
      .sq_keep    (sq_keep),
      .sq_brtype  (sq_brtype),
      .sq_ret_pc  (sq_ret_pc),
      .p1_go      (p1_go),
      .p1_ptr     (p1_ptr),
      .p1_br_valid(enq_br_valid),
      .p1_br_type (enq_br_type),
      .p1_ret_pc  (p1_ret_pc),
      .top_valid  (ras_top_valid),
      .top        (ras_top)
  );

  br_ind_path #(
      .SYM_W(SYM_W),
      .DEPTH(64),
      .PTR_W(6),
      .HIST (HIST)
  ) u_path (
      .clk       (clk),
      .rst       (rst),
      .sq_valid  (sq_valid),
      .sq_ptr    (sq_ptr),
      .p0_valid  (p0_valid),
      .p0_dropped(p0_dropped),
      .p0_pc     (p0_pc),
      .p1_fire   (p1_fire),
      .p1_ptr    (p1_ptr),
      .hist      (hist)
  );

  br_ind_ittage #(
      .HIST_W(HIST * SYM_W),
      .SYM_W (SYM_W)
  ) u_ittage (
      .clk        (clk),
      .rst        (rst),
      .sq_valid   (sq_valid),
      .sq_ptr     (sq_ptr),
      .p0_valid   (p0_valid),
      .p0_pc      (p0_pc),
      .hist       (hist),
      .p1_fire    (p1_fire),
      .p1_ptr     (p1_ptr),
      .p1_br_valid(enq_br_valid),
      .p1_br_type (enq_br_type),
      .p1_taken   (enq_taken),
      .p1_target  (enq_target),
      .ov_valid   (ov_valid),
      .ov_ptr     (ov_ptr),
      .ov_taken   (ov_taken),
      .ov_target  (ov_target),
      .tr_valid   (tr_valid),
      .tr_ptr     (tr_ptr),
      .tr_br_type (tr_br_type),
      .tr_taken   (tr_taken),
      .tr_target  (tr_target),
      .tr_mispred (tr_mispred)
  );

endmodule
