// Source selector: br_sel_dispatch sends the FTQ blocks to the decoder path,
// br_sel_merge writes the micro-ops of D4 and U3 in program order, and
// br_uopq drives m_uop.
`include "br_defs.vh"

module br_sel (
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

    // FTQ fetch port
    input  wire                     fetch_valid,
    input  wire [`BR_FTQ_PTR_W-1:0] fetch_ptr,
    input  wire [     `BR_VA_W-1:0] fetch_start,
    input  wire [    `BR_REL_W-1:0] fetch_end_rel,
    input  wire                     fetch_brk,
    input  wire [  `BR_FAULT_W-1:0] fetch_fault,
    output wire                     fetch_adv,
    input  wire [`BR_FTQ_PTR_W-1:0] final_ptr,

    // Micro-op cache fields of the fetch block, used once that path lands
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BR_VA_W-1:0] fetch_target,
    input wire                fetch_present,
    input wire [`BR_VA_W-1:0] fetch_uncovered,
    /* verilator lint_on UNUSEDSIGNAL */

    // Predictor P0 and P1
    input wire                     p0_valid,
    // Only the window of the P0 start is read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `BR_VA_W-1:0] p0_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     enq_valid,
    input wire                     enq_ready,
    input wire [     `BR_VA_W-1:0] enq_start,
    input wire [    `BR_REL_W-1:0] enq_end_rel,
    input wire                     enq_taken,
    input wire [  `BR_FAULT_W-1:0] enq_fault,
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,

    // Demand port
    output wire                   dm_req_valid,
    input  wire                   dm_req_ready,
    output wire [`BR_WADDR_W-1:0] dm_req_win,
    output wire                   dm_req_two,
    output wire                   dm_kill,

    // Descriptor push
    output wire                     fb_push,
    input  wire [              3:0] fb_space,
    output wire [`BR_FTQ_PTR_W-1:0] fb_ptr,
    output wire [  `BR_WADDR_W-1:0] fb_win,
    output wire                     fb_two,
    output wire                     fb_stream,
    output wire [     `BR_VA_W-1:0] fb_start,
    output wire [    `BR_REL_W-1:0] fb_end_rel,
    output wire                     fb_brk,
    output wire                     fb_last,
    output wire                     fb_drop,
    output wire [  `BR_FAULT_W-1:0] fb_fault,

    // D4
    input  wire [              `BR_DEC_WIDTH-1:0] d4_valid,
    input  wire [    `BR_DEC_WIDTH*`BR_UOP_W-1:0] d4_uop,
    input  wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] d4_pc,
    input  wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] d4_ptr,
    output wire                                   d4_ready,

    // U3
    input  wire [              `BR_LANES-1:0] u3_valid,
    input  wire [    `BR_LANES*`BR_UOP_W-1:0] u3_uop,
    input  wire [     `BR_LANES*`BR_VA_W-1:0] u3_pc,
    input  wire [`BR_LANES*`BR_FTQ_PTR_W-1:0] u3_ptr,
    output wire                               u3_ready,

    // Micro-ops to rename
    output wire [              `BR_LANES-1:0] m_uop_valid,
    output wire [    `BR_LANES*`BR_UOP_W-1:0] m_uop_data,
    output wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] m_uop_ftq,
    output wire [     `BR_LANES*`BR_VA_W-1:0] m_uop_pc,
    input  wire                               m_uop_ready,
    input  wire                               iq_empty,

    // Event counts
    output wire [3:0] cnt_uops_dec,
    output wire       cnt_empty
);

  localparam LANES = `BR_LANES;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam REL_W = `BR_REL_W;
  localparam WR_COUNT_W = 4;
  localparam BASE_W = 2;

  // Dispatch
  br_sel_dispatch u_dispatch (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (sq_valid),
      .sq_ptr       (sq_ptr),
      .sq_backend   (sq_backend),
      .sq_src       (sq_src),
      .fetch_valid  (fetch_valid),
      .fetch_ptr    (fetch_ptr),
      .fetch_start  (fetch_start),
      .fetch_end_rel(fetch_end_rel),
      .fetch_brk    (fetch_brk),
      .fetch_fault  (fetch_fault),
      .fetch_adv    (fetch_adv),
      .p0_valid     (p0_valid),
      .p0_win       (p0_pc[`BR_VA_W-1:5]),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq_start    (enq_start),
      .enq_end_rel  (enq_end_rel),
      .enq_taken    (enq_taken),
      .enq_fault    (enq_fault),
      .tail_ptr     (tail_ptr),
      .dm_req_valid (dm_req_valid),
      .dm_req_ready (dm_req_ready),
      .dm_req_win   (dm_req_win),
      .dm_req_two   (dm_req_two),
      .dm_kill      (dm_kill),
      .fb_push      (fb_push),
      .fb_space     (fb_space),
      .fb_ptr       (fb_ptr),
      .fb_win       (fb_win),
      .fb_two       (fb_two),
      .fb_stream    (fb_stream),
      .fb_start     (fb_start),
      .fb_end_rel   (fb_end_rel),
      .fb_brk       (fb_brk),
      .fb_last      (fb_last),
      .fb_drop      (fb_drop),
      .fb_fault     (fb_fault)
  );

  // Merge
  wire [`BR_UOPQ_PTR_W-1:0] free_count;
  wire [WR_COUNT_W-1:0] wr_count;
  wire [LANES*`BR_UOP_W-1:0] wr_uop;
  wire [LANES*`BR_VA_W-1:0] wr_pc;
  wire [LANES*PTR_W-1:0] wr_ptr;
  wire cut_valid;
  wire [PTR_W-1:0] cut_ptr;
  wire [REL_W-1:0] cut_rel;
  wire cut_keep;
  wire [BASE_W-1:0] cut_base;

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
      .enq_ready    (enq_ready),
      .enq_start    (enq_start),
      .enq_end_rel  (enq_end_rel),
      .enq_taken    (enq_taken),
      .tail_idx     (tail_ptr[`BR_FTQ_IDX_W-1:0]),
      .d4_valid     (d4_valid),
      .d4_uop       (d4_uop),
      .d4_pc        (d4_pc),
      .d4_ptr       (d4_ptr),
      .d4_ready     (d4_ready),
      .u3_valid     (u3_valid),
      .u3_uop       (u3_uop),
      .u3_pc        (u3_pc),
      .u3_ptr       (u3_ptr),
      .u3_ready     (u3_ready),
      .free_count   (free_count),
      .wr_count     (wr_count),
      .wr_uop       (wr_uop),
      .wr_pc        (wr_pc),
      .wr_ptr       (wr_ptr),
      .cut_valid_reg(cut_valid),
      .cut_ptr_reg  (cut_ptr),
      .cut_rel_reg  (cut_rel),
      .cut_keep_reg (cut_keep),
      .cut_base_reg (cut_base),
      .cnt_uops_dec (cnt_uops_dec)
  );

  // Queue
  br_uopq u_uopq (
      .clk       (clk),
      .rst       (rst),
      .flush     (sq_valid && sq_backend),
      .cut_valid (cut_valid),
      .cut_ptr   (cut_ptr),
      .cut_rel   (cut_rel),
      .cut_keep  (cut_keep),
      .cut_base  (cut_base),
      .wr_count  (wr_count),
      .wr_uop    (wr_uop),
      .wr_pc     (wr_pc),
      .wr_ptr    (wr_ptr),
      .free_count(free_count),
      .final_ptr (final_ptr),
      .out_valid (m_uop_valid),
      .out_uop   (m_uop_data),
      .out_pc    (m_uop_pc),
      .out_ftq   (m_uop_ftq),
      .out_ready (m_uop_ready)
  );

  // Events
  assign cnt_empty = !m_uop_valid[0] && iq_empty;

endmodule
