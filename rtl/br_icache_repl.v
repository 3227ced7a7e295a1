`include "br_defs.vh"

// Way prediction and tree-PLRU state of the instruction cache, one entry per
// set in flops. Both tables learn from every demand hit and every fill. The
// fill's victim is the lowest invalid way, else the PLRU way, leaving out the
// ways that other lines in flight to the set have taken. The MSHR file keeps
// one way free of them whenever it asks for a victim.
// Hits reach the PLRU state a cycle late, through registers of their own.
module br_icache_repl (
    input wire clk,
    input wire rst,

    // Prediction for the two demand sets
    input  wire [`BR_IC_SET_W-1:0] pred_set0,
    input  wire [`BR_IC_SET_W-1:0] pred_set1,
    output wire [`BR_IC_WAY_W-1:0] pred_way0,
    output wire [`BR_IC_WAY_W-1:0] pred_way1,

    // Demand hits
    input wire                    hit0_valid,
    input wire [`BR_IC_SET_W-1:0] hit0_set,
    input wire [`BR_IC_WAY_W-1:0] hit0_way,
    input wire                    hit1_valid,
    input wire [`BR_IC_SET_W-1:0] hit1_set,
    input wire [`BR_IC_WAY_W-1:0] hit1_way,

    // Victim for the fill set
    input  wire [`BR_IC_SET_W-1:0] victim_set,
    input  wire [ `BR_IC_WAYS-1:0] victim_valid,
    input  wire [ `BR_IC_WAYS-1:0] victim_mask,
    output reg  [`BR_IC_WAY_W-1:0] victim_way,

    // Fill
    input wire                    fill_valid,
    input wire [`BR_IC_SET_W-1:0] fill_set,
    input wire [`BR_IC_WAY_W-1:0] fill_way
);

  localparam PLRU_W = `BR_IC_WAYS - 1;
  localparam PRED_BITS = `BR_IC_SETS * `BR_IC_WAY_W;
  localparam PLRU_BITS = `BR_IC_SETS * PLRU_W;

  reg [PRED_BITS-1:0] pred_reg;
  reg [PRED_BITS-1:0] pred_next;
  reg [PLRU_BITS-1:0] plru_reg;
  reg [PLRU_BITS-1:0] plru_next;
  reg touch0_valid_reg;
  reg [`BR_IC_SET_W-1:0] touch0_set_reg;
  reg [`BR_IC_WAY_W-1:0] touch0_way_reg;
  reg touch1_valid_reg;
  reg [`BR_IC_SET_W-1:0] touch1_set_reg;
  reg [`BR_IC_WAY_W-1:0] touch1_way_reg;
  reg [PLRU_W-1:0] victim_plru;
  reg [`BR_IC_WAY_W-1:0] plru_way;
  reg victim_found;
  integer way;

  // Node 0 is the root, then node 1 + w[2], then node 3 + w[2:1]. A node bit
  // of one sends the victim search to the upper half.
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] state;
    input [`BR_IC_WAY_W-1:0] used;
    reg [PLRU_W-1:0] result;
    begin
      result = state;
      result[0] = ~used[2];
      result[1+used[2]] = ~used[1];
      result[3+used[2:1]] = ~used[0];
      plru_touch = result;
    end
  endfunction

  function [`BR_IC_WAY_W-1:0] plru_victim;
    input [PLRU_W-1:0] state;
    reg upper;
    reg middle;
    reg lower;
    begin
      upper = state[0];
      middle = state[1+upper];
      lower = state[3+{upper, middle}];
      plru_victim = {upper, middle, lower};
    end
  endfunction

  assign pred_way0 = pred_reg[pred_set0*`BR_IC_WAY_W+:`BR_IC_WAY_W];
  assign pred_way1 = pred_reg[pred_set1*`BR_IC_WAY_W+:`BR_IC_WAY_W];

  // Victim choice
  always @* begin
    victim_plru  = plru_reg[victim_set*PLRU_W+:PLRU_W];
    plru_way     = plru_victim(victim_plru);
    victim_way   = plru_way;
    victim_found = 1'b0;
    for (way = 0; way < `BR_IC_WAYS; way = way + 1) begin
      if (!victim_found && !victim_valid[way] && !victim_mask[way]) begin
        victim_way   = way[`BR_IC_WAY_W-1:0];
        victim_found = 1'b1;
      end
    end
    if (!victim_found && victim_mask[plru_way]) begin
      for (way = 0; way < `BR_IC_WAYS; way = way + 1) begin
        if (!victim_found && !victim_mask[way]) begin
          victim_way   = way[`BR_IC_WAY_W-1:0];
          victim_found = 1'b1;
        end
      end
    end
  end

  // Updates, the fill last
  always @* begin
    pred_next = pred_reg;
    plru_next = plru_reg;
    if (hit0_valid) pred_next[hit0_set*`BR_IC_WAY_W+:`BR_IC_WAY_W] = hit0_way;
    if (hit1_valid) pred_next[hit1_set*`BR_IC_WAY_W+:`BR_IC_WAY_W] = hit1_way;
    if (touch0_valid_reg) begin
      plru_next[touch0_set_reg*PLRU_W+:PLRU_W] =
          plru_touch(plru_next[touch0_set_reg*PLRU_W+:PLRU_W], touch0_way_reg);
    end
    if (touch1_valid_reg) begin
      plru_next[touch1_set_reg*PLRU_W+:PLRU_W] =
          plru_touch(plru_next[touch1_set_reg*PLRU_W+:PLRU_W], touch1_way_reg);
    end
    if (fill_valid) begin
      pred_next[fill_set*`BR_IC_WAY_W+:`BR_IC_WAY_W] = fill_way;
      plru_next[fill_set*PLRU_W+:PLRU_W] = plru_touch(plru_next[fill_set*PLRU_W+:PLRU_W], fill_way);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pred_reg <= {PRED_BITS{1'b0}};
      plru_reg <= {PLRU_BITS{1'b0}};
      touch0_valid_reg <= 1'b0;
      touch1_valid_reg <= 1'b0;
    end else begin
      pred_reg <= pred_next;
      plru_reg <= plru_next;
      touch0_valid_reg <= hit0_valid;
      touch1_valid_reg <= hit1_valid;
    end
  end

  // Hit touches
  always @(posedge clk) begin
    touch0_set_reg <= hit0_set;
    touch0_way_reg <= hit0_way;
    touch1_set_reg <= hit1_set;
    touch1_way_reg <= hit1_way;
  end

endmodule
