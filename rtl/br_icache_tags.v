`include "br_defs.vh"

// Instruction cache tags and valid bits, one flop array per way. Every read
// port compares all eight ways of its set at once and returns a one-hot hit
// vector. A probe clears the valid bit of each way that holds its line, and
// fence.i clears them all. A staged fill writes its tag and clears the
// victim's valid bit while it waits for the data macros, and sets the bit in
// the cycle it writes the data, unless the caller says otherwise.
module br_icache_tags (
    input wire clk,
    input wire rst,

    // Demand lookup, two sets
    input  wire [`BR_IC_SET_W-1:0] dm_set0,
    input  wire [`BR_IC_SET_W-1:0] dm_set1,
    input  wire [`BR_IC_TAG_W-1:0] dm_tag,
    output wire [ `BR_IC_WAYS-1:0] dm_hit0,
    output wire [ `BR_IC_WAYS-1:0] dm_hit1,

    // The same two sets against a second tag
    input  wire [`BR_IC_TAG_W-1:0] dm_alt_tag,
    output wire [ `BR_IC_WAYS-1:0] dm_alt_hit0,
    output wire [ `BR_IC_WAYS-1:0] dm_alt_hit1,

    // Prefetch filter
    input  wire [`BR_IC_SET_W-1:0] pf_set,
    input  wire [`BR_IC_TAG_W-1:0] pf_tag,
    output wire                    pf_present,

    // Probe invalidate
    input wire                    probe_valid,
    input wire [`BR_IC_SET_W-1:0] probe_set,
    input wire [`BR_IC_TAG_W-1:0] probe_tag,

    // fence.i
    input wire fence_valid,

    // Victim choice
    input  wire [`BR_IC_SET_W-1:0] victim_set,
    output wire [ `BR_IC_WAYS-1:0] victim_valid,

    // Fill write
    input wire                    stage_valid,
    input wire                    fill_valid,
    input wire                    fill_set_valid,
    input wire [`BR_IC_SET_W-1:0] fill_set,
    input wire [`BR_IC_WAY_W-1:0] fill_way,
    input wire [`BR_IC_TAG_W-1:0] fill_tag
);

  wire [`BR_IC_WAYS-1:0] pf_hit;
  wire [`BR_IC_WAYS-1:0] probe_hit;

  genvar way;
  generate
    for (way = 0; way < `BR_IC_WAYS; way = way + 1) begin : g_way
      reg [`BR_IC_TAG_W-1:0] tag_mem[0:`BR_IC_SETS-1];
      reg [`BR_IC_SETS-1:0] valid_reg;
      reg [`BR_IC_SETS-1:0] valid_next;
      wire stage_here;
      wire fill_here;

      assign stage_here = stage_valid && (fill_way == way);
      assign fill_here  = fill_valid && (fill_way == way);

      // Tag write from the stage registers alone
      always @(posedge clk) begin
        if (stage_here) tag_mem[fill_set] <= fill_tag;
      end

      // Compares
      assign dm_hit0[way] = valid_reg[dm_set0] && (tag_mem[dm_set0] == dm_tag);
      assign dm_hit1[way] = valid_reg[dm_set1] && (tag_mem[dm_set1] == dm_tag);
      assign dm_alt_hit0[way] = valid_reg[dm_set0] && (tag_mem[dm_set0] == dm_alt_tag);
      assign dm_alt_hit1[way] = valid_reg[dm_set1] && (tag_mem[dm_set1] == dm_alt_tag);
      assign pf_hit[way] = valid_reg[pf_set] && (tag_mem[pf_set] == pf_tag);
      assign probe_hit[way] = valid_reg[probe_set] && (tag_mem[probe_set] == probe_tag);
      assign victim_valid[way] = valid_reg[victim_set];

      // Valid bits
      always @* begin
        valid_next = valid_reg;
        if (probe_valid && probe_hit[way]) valid_next[probe_set] = 1'b0;
        if (fence_valid) valid_next = {`BR_IC_SETS{1'b0}};
        if (stage_here) valid_next[fill_set] = 1'b0;
        if (fill_here && fill_set_valid) valid_next[fill_set] = 1'b1;
      end

      always @(posedge clk) begin
        if (rst) valid_reg <= {`BR_IC_SETS{1'b0}};
        else valid_reg <= valid_next;
      end
    end
  endgenerate

  assign pf_present = |pf_hit;

endmodule
