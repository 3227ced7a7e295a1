// Micro-op cache: 32 sets of 8 lines, 8 micro-ops each, virtually indexed
// and tagged.
`include "br_defs.vh"

module br_uoc (
    input wire clk,
    input wire rst,

    input wire [`BR_PRIV_W-1:0] priv,
    input wire                  enable,

    // U1 fetch lookup
    input  wire                    ul_valid,
    input  wire [    `BR_VA_W-1:0] ul_pc,
    output wire                    ul_ready,
    output wire                    ul_hit,
    output wire [`BR_UOC_VB_W-1:0] ul_vb,

    // U3 line out
    output wire                              ud_valid,
    output wire [              `BR_VA_W-1:0] ud_pc,
    output wire [       `BR_UOC_COUNT_W-1:0] ud_count,
    output wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] ud_uop,
    input  wire                              ud_ready,
    input  wire                              ud_flush,

    // Probe lookups
    input  wire                    pp0_valid,
    input  wire [    `BR_VA_W-1:0] pp0_pc,
    output wire                    pp0_hit,
    output wire [`BR_UOC_VB_W-1:0] pp0_vb,
    input  wire                    pp1_valid,
    input  wire [    `BR_VA_W-1:0] pp1_pc,
    output wire                    pp1_hit,
    output wire [`BR_UOC_VB_W-1:0] pp1_vb,

    // Fill builder input from D4
    input  wire [              `BR_DEC_WIDTH-1:0] fbo_valid,
    input  wire [    `BR_DEC_WIDTH*`BR_UOP_W-1:0] fbo_uop,
    input  wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] fbo_pc,
    input  wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] fbo_ptr,
    input  wire [              `BR_DEC_WIDTH-1:0] fbo_taken,
    input  wire [              `BR_DEC_WIDTH-1:0] fbo_entry,
    input  wire [              `BR_DEC_WIDTH-1:0] fbo_cacheable,
    output wire                                   nocache_all,

    // Invalidation and flushes
    input wire                   inv_valid,
    input wire [`BR_LADDR_W-1:0] inv_pa,
    input wire                   inv_done,
    input wire                   flush_all,

    // Prioritization
    input  wire                              prio_valid,
    output wire                              prio_ready,
    input  wire [           `BR_WADDR_W-1:0] prio_win,
    input  wire [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_windows,
    input  wire [        `BR_UOC_COST_W-1:0] prio_cost,
    input  wire [    `BR_UOC_PRIO_CAP_W-1:0] prio_cap,
    input  wire [   `BR_UOC_HALF_LIFE_W-1:0] half_life,

    // Event counters
    output wire cnt_lookups,
    output wire cnt_hits
);

  assign ul_ready    = 1'b0;
  assign ul_hit      = 1'b0;
  assign ul_vb       = {`BR_UOC_VB_W{1'b0}};
  assign ud_valid    = 1'b0;
  assign ud_pc       = {`BR_VA_W{1'b0}};
  assign ud_count    = {`BR_UOC_COUNT_W{1'b0}};
  assign ud_uop      = {`BR_UOC_UOPS * `BR_UOP_W{1'b0}};
  assign pp0_hit     = 1'b0;
  assign pp0_vb      = {`BR_UOC_VB_W{1'b0}};
  assign pp1_hit     = 1'b0;
  assign pp1_vb      = {`BR_UOC_VB_W{1'b0}};
  assign nocache_all = inv_done || flush_all;
  assign prio_ready  = 1'b0;
  assign cnt_lookups = 1'b0;
  assign cnt_hits    = 1'b0;

endmodule
