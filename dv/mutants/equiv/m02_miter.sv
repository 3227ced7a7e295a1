// M02: the micro-BTB victim pointer steps down instead of up. Both orders
// visit every entry in one fixed cycle, so the mutant holds in entry -i what
// the original holds in entry i, and its pointer is the original's negated.
// Both properties are proved by induction.
`include "br_defs.vh"

module m02_miter (
    input logic                 clk,
    input logic                 rst,
    input logic [         15:0] lk_tag,
    input logic                 up_valid,
    input logic                 up_hit,
    input logic [         15:0] up_tag,
    input logic                 up_branch,
    input logic [`BR_REL_W-1:0] up_end_rel,
    input logic [`BR_BRT_W-1:0] up_type,
    input logic                 up_taken,
    input logic                 up_alloc,
    input logic                 up_stale,
    input logic [         29:0] up_target
);

  localparam int Entries = 64;

  logic gold_hit, gate_hit;
  logic [`BR_REL_W-1:0] gold_end_rel, gate_end_rel;
  logic [`BR_BRT_W-1:0] gold_type, gate_type;
  logic gold_ctr_taken, gate_ctr_taken;
  logic [29:0] gold_target, gate_target;

  br_ubtb_gold gold (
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

  br_ubtb_gate gate (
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

  // Reset in the first cycle, checks from the second
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // Valid tags of the original are unique
  logic [Entries-1:0] unique_entry;
  logic tags_unique;

  // At most one entry of the original holds the training tag
  logic [Entries:0] match_seen;
  logic [Entries-1:0] match_again;
  assign match_seen[0] = 1'b0;

  // Entry i of the original is entry -i of the mutant, and the mutant's
  // pointer is the original's negated
  logic [Entries-1:0] mirrored;
  logic related;

  genvar i, j;
  generate
    for (i = 0; i < Entries; i++) begin : g_entry
      localparam int Mirror = (Entries - i) % Entries;
      logic [Entries-1:0] differs;
      for (j = 0; j < Entries; j++) begin : g_other
        if (j > i) begin : g_pair
          assign differs[j] = !gold.valid_reg[j] || (gold.tag_reg[i] != gold.tag_reg[j]);
        end else begin : g_none
          assign differs[j] = 1'b1;
        end
      end
      assign unique_entry[i] = !gold.valid_reg[i] || (&differs);
      assign match_seen[i+1] = match_seen[i] || gold.up_match[i];
      assign match_again[i] = match_seen[i] && gold.up_match[i];
      assign mirrored[i] = (gold.valid_reg[i] == gate.valid_reg[Mirror]) && (!gold.valid_reg[i] ||
          ((gold.tag_reg[i] == gate.tag_reg[Mirror]) && (gold.end_rel_reg[i] == gate.end_rel_reg[Mirror]) &&
           (gold.type_reg[i] == gate.type_reg[Mirror]) && (gold.ctr_reg[i] == gate.ctr_reg[Mirror]) &&
           (gold.target_reg[i] == gate.target_reg[Mirror])));
    end
  endgenerate

  assign tags_unique = &unique_entry;
  assign related = (&mirrored) && (gate.victim_reg == 6'(-gold.victim_reg));

  wire outputs_equal = (gold_hit == gate_hit) && (gold_end_rel == gate_end_rel) && (gold_type == gate_type) &&
      (gold_ctr_taken == gate_ctr_taken) && (gold_target == gate_target);

  // The unique task proves the uniqueness on the original alone. The miter
  // task takes from it only that at most one entry holds the training tag,
  // and proves the relation and equal outputs.
  always @(*) begin
    if (started) begin
`ifdef UNIQUE_PROVED
      assume (!(|match_again));
      assert (related && outputs_equal);
`else
      assert (tags_unique);
`endif
    end
  end

endmodule
