// Replacement choice in one micro-op cache set: an invalid way first, else
// the ordinary line (cost zero) with the highest RRIP value, lowest way
// first. Each score level is a parallel mask, so the choice is two levels of
// OR and a find-first rather than a chain of compares.
`include "br_defs.vh"

module br_uoc_victim (
    input  wire [               `BR_UOC_WAYS-1:0] set_valid,
    input  wire [`BR_UOC_WAYS*`BR_UOC_RRIP_W-1:0] set_rrip,
    input  wire [`BR_UOC_WAYS*`BR_UOC_COST_W-1:0] set_cost,
    input  wire [               `BR_UOC_WAYS-1:0] exclude,
    output wire [               `BR_UOC_WAYS-1:0] pick,
    output wire [                            2:0] score
);

  localparam WAYS = `BR_UOC_WAYS;
  localparam RRW = `BR_UOC_RRIP_W;
  localparam CSW = `BR_UOC_COST_W;

  // Ways at each score: 4 for an invalid way, else the RRIP value
  reg [WAYS-1:0] level[0:4];
  reg ordinary;
  reg [RRW-1:0] rrip;
  integer w;
  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      ordinary = !exclude[w] && set_valid[w] && (set_cost[CSW*w+:CSW] == {CSW{1'b0}});
      rrip = set_rrip[RRW*w+:RRW];
      level[4][w] = !exclude[w] && !set_valid[w];
      level[3][w] = ordinary && (rrip == 2'd3);
      level[2][w] = ordinary && (rrip == 2'd2);
      level[1][w] = ordinary && (rrip == 2'd1);
      level[0][w] = ordinary && (rrip == 2'd0);
    end
  end

  wire [WAYS-1:0] best = (|level[4]) ? level[4] : (|level[3]) ? level[3] :
      (|level[2]) ? level[2] : (|level[1]) ? level[1] : level[0];
  assign score = (|level[4]) ? 3'd4 : (|level[3]) ? 3'd3 : (|level[2]) ? 3'd2 : (|level[1]) ? 3'd1 : 3'd0;
  assign pick = best & ~(best - 1'b1);

endmodule
