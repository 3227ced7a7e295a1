// One tag lookup in the micro-op cache: the ways of a PC's set that hold a
// line entered at that PC
`include "br_defs.vh"

module br_uoc_match (
    input  wire [               `BR_UOC_SETS*`BR_UOC_WAYS-1:0] valid_all,
    input  wire [ `BR_UOC_SETS*`BR_UOC_WAYS*`BR_UOC_TAG_W-1:0] tag_all,
    input  wire [`BR_UOC_SETS*`BR_UOC_WAYS*`BR_UOC_EOFF_W-1:0] eoff_all,
    input  wire [    `BR_UOC_SETS*`BR_UOC_WAYS*`BR_PRIV_W-1:0] priv_all,
    input  wire [                                `BR_VA_W-1:1] pc,
    input  wire [                              `BR_PRIV_W-1:0] priv,
    output reg  [                            `BR_UOC_WAYS-1:0] match
);

  localparam WAYS = `BR_UOC_WAYS;
  localparam TW = `BR_UOC_TAG_W;
  localparam EW = `BR_UOC_EOFF_W;
  localparam PRW = `BR_PRIV_W;

  wire [`BR_UOC_SET_W-1:0] set = pc[9:5];

  integer w;
  integer line;
  always @(*) begin
    match = {WAYS{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      line = set * WAYS + w;
      match[w] = valid_all[line] && (tag_all[TW*line+:TW] == pc[47:10]) &&
          (eoff_all[EW*line+:EW] == pc[4:1]) && (priv_all[PRW*line+:PRW] == priv);
    end
  end

endmodule
