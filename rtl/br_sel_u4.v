// U4 register stage of the micro-op cache path. Two line registers sit
// between U3's cut and the merge, so the merge sees each line, its lane PCs
// and FTQ pointers from flops. U3 may hand over a line whenever a register
// is free, which is a flop too, so the merge's choice never reaches back
// into U3 or br_uoc's hold registers. A front-end squash clears the removed
// lanes one cycle later, with the merge's registered cut, and a back-end
// squash empties the stage.
`include "br_defs.vh"

module br_sel_u4 (
    input wire clk,
    input wire rst,

    // Back-end squash
    input wire flush,

    // Front-end squash, registered by the merge
    input wire                     cut_valid,
    input wire [`BR_FTQ_PTR_W-1:0] cut_ptr,
    input wire [    `BR_REL_W-1:0] cut_rel,
    input wire                     cut_keep,
    input wire [              1:0] cut_base,

    // U3 offer
    input  wire [              `BR_LANES-1:0] u3_valid,
    input  wire [    `BR_LANES*`BR_UOP_W-1:0] u3_uop,
    input  wire [     `BR_LANES*`BR_VA_W-1:0] u3_pc,
    input  wire [`BR_LANES*`BR_FTQ_PTR_W-1:0] u3_ptr,
    output wire                               u3_ready,

    // Line for the merge
    output wire [              `BR_LANES-1:0] u4_valid,
    output wire [    `BR_LANES*`BR_UOP_W-1:0] u4_uop,
    output wire [     `BR_LANES*`BR_VA_W-1:0] u4_pc,
    output wire [`BR_LANES*`BR_FTQ_PTR_W-1:0] u4_ptr,
    input  wire                               u4_ready
);

  `include "br_func.vh"

  localparam LANES = `BR_LANES;
  localparam UOP_W = `BR_UOP_W;
  localparam VA_W = `BR_VA_W;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam REL_W = `BR_REL_W;
  localparam ENTRIES = 2;
  localparam COUNT_W = 2;
  localparam LINE_UOP_W = LANES * UOP_W;
  localparam LINE_PC_W = LANES * VA_W;
  localparam LINE_PTR_W = LANES * PTR_W;
  // Halfword address bits that give rel against the start window base
  localparam REL_PC_LSB = 1;
  localparam [COUNT_W-1:0] FULL = 2'd2;

  integer e;
  integer k;

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg read_reg;
  reg write_reg;
  reg [ENTRIES*LANES-1:0] valid_reg;
  reg [ENTRIES*LANES-1:0] valid_next;
  reg [ENTRIES*LINE_UOP_W-1:0] uop_reg;
  reg [ENTRIES*LINE_PC_W-1:0] pc_reg;
  reg [ENTRIES*LINE_PTR_W-1:0] ptr_reg;

  // Head line
  wire head_any = count_reg != {COUNT_W{1'b0}};
  wire [LANES-1:0] head_valid = valid_reg[read_reg*LANES+:LANES];

  assign u4_valid = head_any ? head_valid : {LANES{1'b0}};
  assign u4_uop = uop_reg[read_reg*LINE_UOP_W+:LINE_UOP_W];
  assign u4_pc = pc_reg[read_reg*LINE_PC_W+:LINE_PC_W];
  assign u4_ptr = ptr_reg[read_reg*LINE_PTR_W+:LINE_PTR_W];

  // A line that the cut emptied leaves without a write
  wire pop = head_any && (u4_ready || !head_valid[0]);
  assign u3_ready = !rst && (count_reg != FULL);
  wire push = u3_valid[0] && u3_ready && !flush;

  // Cut of the stored lanes
  reg [REL_W-1:0] lane_rel;

  always @* begin
    valid_next = valid_reg;
    lane_rel = {REL_W{1'b0}};
    if (cut_valid) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        for (k = 0; k < LANES; k = k + 1) begin
          lane_rel = pc_reg[e*LINE_PC_W+k*VA_W+REL_PC_LSB+:REL_W] - {cut_base, 4'b0000};
          if (br_squashed(
                  ptr_reg[e*LINE_PTR_W+k*PTR_W+:PTR_W], lane_rel, cut_ptr, cut_rel, cut_keep
              ))
            valid_next[e*LANES+k] = 1'b0;
        end
      end
    end
    if (push) valid_next[write_reg*LANES+:LANES] = u3_valid;
  end

  always @* begin
    count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      count_reg <= {COUNT_W{1'b0}};
      read_reg  <= 1'b0;
      write_reg <= 1'b0;
      valid_reg <= {(ENTRIES * LANES) {1'b0}};
    end else begin
      count_reg <= count_next;
      valid_reg <= valid_next;
      if (pop) read_reg <= !read_reg;
      if (push) write_reg <= !write_reg;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      uop_reg[write_reg*LINE_UOP_W+:LINE_UOP_W] <= u3_uop;
      pc_reg[write_reg*LINE_PC_W+:LINE_PC_W] <= u3_pc;
      ptr_reg[write_reg*LINE_PTR_W+:LINE_PTR_W] <= u3_ptr;
    end
  end

endmodule
