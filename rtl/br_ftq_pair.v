// Marks kept from the micro-ops that the back end takes. Per entry we note
// the offset of the first fused auipc and jalr call and whether its jalr is
// 16 bits, so a redirect of the auipc gets the return address 6 or 8 bytes on
// even when the predictor never saw the call. We also note whether any
// micro-op of the entry was taken and the rel of the first one, which tells
// br_ftq which blocks will never commit.
`include "br_defs.vh"

module br_ftq_pair #(
    parameter DEPTH = `BR_FTQ_DEPTH
) (
    input wire clk,
    input wire rst,

    // Micro-ops taken by the back end
    input wire [              `BR_LANES-1:0] uop_valid,
    input wire                               uop_ready,
    input wire [    `BR_LANES*`BR_UOP_W-1:0] uop_data,
    input wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] uop_ftq,
    input wire [     `BR_LANES*`BR_VA_W-1:0] uop_pc,

    // Entry start windows, bit 5 of each start address
    input wire [DEPTH-1:0] start_half,

    // Enqueue and squash
    input wire                     enq_write,
    input wire [`BR_FTQ_IDX_W-1:0] enq_idx,
    input wire                     sq_write,
    input wire [`BR_FTQ_IDX_W-1:0] sq_idx,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,

    // Lookup for a back-end redirect
    input  wire [`BR_FTQ_IDX_W-1:0] redirect_idx,
    input  wire [    `BR_REL_W-1:0] redirect_rel,
    output wire                     redirect_pair,
    output wire                     redirect_brvc,
    output wire                     redirect_older_taken,

    // Delivery marks: entries with a taken micro-op, the entries hit by the
    // registered beat, and the youngest block of that beat
    output wire [        DEPTH-1:0] taken_seen,
    output wire [        DEPTH-1:0] taken_hit,
    output wire                     taken_last_valid,
    output wire [`BR_FTQ_IDX_W-1:0] taken_last_idx
);

  localparam LANES = `BR_LANES;
  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam OFF_W = `BR_OFF_W;
  localparam SEL_W = $clog2(DEPTH);

  reg [DEPTH-1:0] mark_valid_reg;
  reg [OFF_W-1:0] mark_rel_reg[0:DEPTH-1];
  reg [DEPTH-1:0] mark_rvc_reg;

  // Lanes that carry a fused call. Only the kind fields and the length of
  // the second instruction are looked at. The lanes are registered before
  // they mark an entry, because the handshake comes late from the selector
  // and the back end, and a redirect of the call is many cycles away.
  reg [LANES-1:0] lane_call;
  reg [LANES-1:0] lane_rvc;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BR_UOP_W-1:0] lane_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  integer lane;

  always @(*) begin
    lane_uop = {`BR_UOP_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_uop = uop_data[lane*`BR_UOP_W+:`BR_UOP_W];
      lane_call[lane] = uop_valid[lane] && uop_ready &&
          (lane_uop[`BR_UOP_KIND] == `BR_KIND_FUSED) &&
          (lane_uop[`BR_UOP_FKIND] == `BR_FKIND_AUIPC_JALR);
      lane_rvc[lane] = lane_uop[`BR_UOP_BRVC];
    end
  end

  reg [LANES-1:0] call_reg;
  reg [LANES-1:0] lane_taken_reg;
  reg [LANES-1:0] call_rvc_reg;
  reg [LANES*IDX_W-1:0] lane_ftq_reg;
  reg [LANES*OFF_W-1:0] lane_offset_reg;

  always @(posedge clk) begin
    if (rst) begin
      call_reg <= {LANES{1'b0}};
      lane_taken_reg <= {LANES{1'b0}};
    end else begin
      call_reg <= lane_call;
      lane_taken_reg <= uop_valid & {LANES{uop_ready}};
    end
  end

  always @(posedge clk) begin
    call_rvc_reg <= lane_rvc;
    lane_ftq_reg <= uop_ftq;
    for (lane = 0; lane < LANES; lane = lane + 1)
    lane_offset_reg[lane*OFF_W+:OFF_W] <= uop_pc[lane*`BR_VA_W+1+:OFF_W];
  end

  // Per entry, the first lane in program order that marks it
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      reg hit;
      reg hit_rvc;
      reg [OFF_W-1:0] hit_offset;
      integer k;

      always @(*) begin
        hit = 1'b0;
        hit_rvc = 1'b0;
        hit_offset = {OFF_W{1'b0}};
        for (k = LANES - 1; k >= 0; k = k - 1) begin
          if (call_reg[k] && (lane_ftq_reg[k*IDX_W+:IDX_W] == entry)) begin
            hit = 1'b1;
            hit_rvc = call_rvc_reg[k];
            hit_offset = lane_offset_reg[k*OFF_W+:OFF_W];
          end
        end
      end

      // Offset from the start window, as the squash counts it
      wire [OFF_W-1:0] hit_rel = hit_offset - {start_half[entry], {(OFF_W - 1) {1'b0}}};
      wire cut = sq_write && (sq_idx == entry) &&
          (({1'b0, mark_rel_reg[entry]} > sq_rel) ||
           (({1'b0, mark_rel_reg[entry]} == sq_rel) && !sq_keep));
      wire hit_cut = sq_write && (sq_idx == entry) &&
          (({1'b0, hit_rel} > sq_rel) || (({1'b0, hit_rel} == sq_rel) && !sq_keep));

      always @(posedge clk) begin
        if (rst) mark_valid_reg[entry] <= 1'b0;
        else if (enq_write && (enq_idx == entry)) mark_valid_reg[entry] <= 1'b0;
        else if (mark_valid_reg[entry] && cut) mark_valid_reg[entry] <= 1'b0;
        else if (!mark_valid_reg[entry] && hit && !hit_cut) mark_valid_reg[entry] <= 1'b1;
      end

      always @(posedge clk) begin
        if (!mark_valid_reg[entry] && hit) begin
          mark_rel_reg[entry] <= hit_rel;
          mark_rvc_reg[entry] <= hit_rvc;
        end
      end
    end
  endgenerate

  // Delivery marks. Lanes fill from lane 0 in program order, so the last
  // taken lane holds the youngest block of the beat.
  reg [DEPTH-1:0] seen_reg;
  reg [OFF_W-1:0] first_rel_reg[0:DEPTH-1];
  reg last_valid;
  reg [IDX_W-1:0] last_idx;
  integer taken_lane;

  always @(*) begin
    last_valid = 1'b0;
    last_idx   = {IDX_W{1'b0}};
    for (taken_lane = 0; taken_lane < LANES; taken_lane = taken_lane + 1) begin
      if (lane_taken_reg[taken_lane]) begin
        last_valid = 1'b1;
        last_idx   = lane_ftq_reg[taken_lane*IDX_W+:IDX_W];
      end
    end
  end

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_taken
      reg hit;
      reg [OFF_W-1:0] hit_offset;
      integer k;

      always @(*) begin
        hit = 1'b0;
        hit_offset = {OFF_W{1'b0}};
        for (k = LANES - 1; k >= 0; k = k - 1) begin
          if (lane_taken_reg[k] && (lane_ftq_reg[k*IDX_W+:IDX_W] == entry)) begin
            hit = 1'b1;
            hit_offset = lane_offset_reg[k*OFF_W+:OFF_W];
          end
        end
      end

      wire [OFF_W-1:0] hit_rel = hit_offset - {start_half[entry], {(OFF_W - 1) {1'b0}}};

      // A squash leaves the marks alone. Whatever it removes is younger than
      // the first taken micro-op, or it empties the block, and br_ftq keeps
      // that in its own bit.
      always @(posedge clk) begin
        if (rst) seen_reg[entry] <= 1'b0;
        else if (enq_write && (enq_idx == entry)) seen_reg[entry] <= 1'b0;
        else if (hit) seen_reg[entry] <= 1'b1;
      end

      always @(posedge clk) begin
        if (!seen_reg[entry] && hit) first_rel_reg[entry] <= hit_rel;
      end

      assign taken_hit[entry] = hit;
    end
  endgenerate

  assign taken_seen = seen_reg;
  assign taken_last_valid = last_valid;
  assign taken_last_idx = last_idx;

  // Mark fields by entry, padded to the index range with copies of entry 0,
  // so that the redirect's lookup leaves no value open
  localparam SEL_SIZE = 1 << SEL_W;
  wire read_valid[0:SEL_SIZE-1];
  wire [OFF_W-1:0] read_rel[0:SEL_SIZE-1];
  wire read_rvc[0:SEL_SIZE-1];
  wire read_seen[0:SEL_SIZE-1];
  wire [OFF_W-1:0] read_first_rel[0:SEL_SIZE-1];

  generate
    for (entry = 0; entry < SEL_SIZE; entry = entry + 1) begin : g_mark
      localparam integer SOURCE = (entry < DEPTH) ? entry : 0;
      assign read_valid[entry] = mark_valid_reg[SOURCE];
      assign read_rel[entry] = mark_rel_reg[SOURCE];
      assign read_rvc[entry] = mark_rvc_reg[SOURCE];
      assign read_seen[entry] = seen_reg[SOURCE];
      assign read_first_rel[entry] = first_rel_reg[SOURCE];
    end
  endgenerate

  wire [SEL_W-1:0] lookup = redirect_idx[SEL_W-1:0];

  assign redirect_pair = read_valid[lookup] && ({1'b0, read_rel[lookup]} == redirect_rel);
  assign redirect_brvc = read_rvc[lookup];

  // The redirected block keeps a taken micro-op older than the named one
  assign redirect_older_taken = read_seen[lookup] && ({1'b0, read_first_rel[lookup]} < redirect_rel);

endmodule
