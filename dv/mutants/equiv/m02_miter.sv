// M02: the micro-BTB victim pointer steps down instead of up
`include "br_defs.vh"

module m02_miter #(
    parameter int Entries = 64,
    parameter int IndexWidth = 6,
    parameter int TagWidth = 16,
    parameter int TargetWidth = 30
) (
    input logic                   clk,
    input logic                   rst,
    input logic [   TagWidth-1:0] lk_tag,
    input logic                   up_valid,
    input logic                   up_hit,
    input logic [   TagWidth-1:0] up_tag,
    input logic                   up_branch,
    input logic [  `BR_REL_W-1:0] up_end_rel,
    input logic [  `BR_BRT_W-1:0] up_type,
    input logic                   up_taken,
    input logic                   up_alloc,
    input logic                   up_stale,
    input logic [TargetWidth-1:0] up_target
);

  logic gold_hit, gate_hit;
  logic [`BR_REL_W-1:0] gold_end_rel, gate_end_rel;
  logic [`BR_BRT_W-1:0] gold_type, gate_type;
  logic gold_ctr_taken, gate_ctr_taken;
  logic [TargetWidth-1:0] gold_target, gate_target;

  br_ubtb_gold #(
      .ENTRIES(Entries),
      .IDX_W  (IndexWidth),
      .TAG_W  (TagWidth),
      .TGT_W  (TargetWidth)
  ) gold (
      .clk         (clk),
      .rst         (rst),
      .lk_tag      (lk_tag),
      .lk_hit      (gold_hit),
      .lk_end_rel  (gold_end_rel),
      .lk_type     (gold_type),
      .lk_ctr_taken(gold_ctr_taken),
      .lk_target   (gold_target),
      .up_valid    (up_valid),
      .up_hit      (up_hit),
      .up_tag      (up_tag),
      .up_branch   (up_branch),
      .up_end_rel  (up_end_rel),
      .up_type     (up_type),
      .up_taken    (up_taken),
      .up_alloc    (up_alloc),
      .up_stale    (up_stale),
      .up_target   (up_target)
  );

  br_ubtb_gate #(
      .ENTRIES(Entries),
      .IDX_W  (IndexWidth),
      .TAG_W  (TagWidth),
      .TGT_W  (TargetWidth)
  ) gate (
      .clk         (clk),
      .rst         (rst),
      .lk_tag      (lk_tag),
      .lk_hit      (gate_hit),
      .lk_end_rel  (gate_end_rel),
      .lk_type     (gate_type),
      .lk_ctr_taken(gate_ctr_taken),
      .lk_target   (gate_target),
      .up_valid    (up_valid),
      .up_hit      (up_hit),
      .up_tag      (up_tag),
      .up_branch   (up_branch),
      .up_end_rel  (up_end_rel),
      .up_type     (up_type),
      .up_taken    (up_taken),
      .up_alloc    (up_alloc),
      .up_stale    (up_stale),
      .up_target   (up_target)
  );

  // Reset first
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // Entry i of the original is entry -i of the mutant. An invalid entry's
  // fields are left out because they are never reset and never read.
  logic [Entries-1:0] mirrored;

  genvar i;
  generate
    for (i = 0; i < Entries; i++) begin : g_entry
      localparam int Mirror = (Entries - i) % Entries;
      assign mirrored[i] = (gold.valid_reg[i] == gate.valid_reg[Mirror]) && (!gold.valid_reg[i] ||
          ((gold.tag_reg[i] == gate.tag_reg[Mirror]) && (gold.end_rel_reg[i] == gate.end_rel_reg[Mirror]) &&
           (gold.type_reg[i] == gate.type_reg[Mirror]) && (gold.ctr_reg[i] == gate.ctr_reg[Mirror]) &&
           (gold.target_reg[i] == gate.target_reg[Mirror])));
    end
  endgenerate

  // Victim pointers negated
  wire [IndexWidth-1:0] gold_victim_negated = -gold.victim_reg;
  wire related = (&mirrored) && (gate.victim_reg == gold_victim_negated);
  wire outputs_equal = (gold_hit == gate_hit) && (gold_end_rel == gate_end_rel) && (gold_type == gate_type) &&
      (gold_ctr_taken == gate_ctr_taken) && (gold_target == gate_target);

  // Relation and ports
  always @(*) begin
    if (started) assert (related && outputs_equal);
  end

endmodule
