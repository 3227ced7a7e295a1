// Port lookup in the micro-op cache. Every line's tag is compared with the
// PC at once and the PC's set then picks its eight results and VB, so the
// set decode runs beside the compares instead of in front of them.
`include "br_defs.vh"

module br_uoc_lookup (
    input  wire [               `BR_UOC_SETS*`BR_UOC_WAYS-1:0] live_all,
    input  wire [ `BR_UOC_SETS*`BR_UOC_WAYS*`BR_UOC_TAG_W-1:0] tag_all,
    input  wire [`BR_UOC_SETS*`BR_UOC_WAYS*`BR_UOC_EOFF_W-1:0] eoff_all,
    input  wire [  `BR_UOC_SETS*`BR_UOC_WAYS*`BR_UOC_VB_W-1:0] vb_all,
    input  wire [                                `BR_VA_W-1:1] pc,
    output reg  [                            `BR_UOC_WAYS-1:0] match,
    output reg  [                            `BR_UOC_VB_W-1:0] vb
);

  localparam SETS = `BR_UOC_SETS;
  localparam WAYS = `BR_UOC_WAYS;
  localparam LINES = SETS * WAYS;
  localparam TW = `BR_UOC_TAG_W;
  localparam EW = `BR_UOC_EOFF_W;
  localparam VBW = `BR_UOC_VB_W;

  wire    [`BR_UOC_SET_W-1:0] set = pc[9:5];

  reg     [        LINES-1:0] line_match;
  reg     [         SETS-1:0] set_hot;
  reg     [          VBW-1:0] set_vb        [0:WAYS-1];
  integer                     l;
  integer                     s;
  integer                     w;
  always @(*) begin
    for (l = 0; l < LINES; l = l + 1) begin
      line_match[l] = live_all[l] && (tag_all[TW*l+:TW] == pc[47:10]) && (eoff_all[EW*l+:EW] == pc[4:1]);
    end
    for (s = 0; s < SETS; s = s + 1) set_hot[s] = set == s[`BR_UOC_SET_W-1:0];

    // VB of each way of the set is read beside the compares, so only the
    // way select follows the match
    match = {WAYS{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      set_vb[w] = {VBW{1'b0}};
      for (s = 0; s < SETS; s = s + 1) begin
        match[w]  = match[w] | (set_hot[s] && line_match[s*WAYS+w]);
        set_vb[w] = set_vb[w] | ({VBW{set_hot[s]}} & vb_all[VBW*(s*WAYS+w)+:VBW]);
      end
    end
    vb = {VBW{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) vb = vb | ({VBW{match[w]}} & set_vb[w]);
  end

endmodule
