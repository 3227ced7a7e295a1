// Micro-BTB: 64 fully associative flop entries keyed by a partial tag of the
// block start. The lookup sits in the P0 next-PC loop, so it is only a tag
// compare and an AND-OR mux. Training looks the committed block up by its
// tag and allocates a round-robin victim only when no entry holds that tag,
// so at most one entry ever matches and the lookup needs no priority pick.
`include "br_defs.vh"

module br_ubtb #(
    parameter ENTRIES = 64,
    parameter IDX_W   = 6,
    parameter TAG_W   = 16,
    parameter TGT_W   = 30
) (
    input wire clk,
    input wire rst,

    // Lookup
    input  wire [    TAG_W-1:0] lk_tag,
    output wire                 lk_hit,
    output reg  [`BR_REL_W-1:0] lk_end_rel,
    output reg  [`BR_BRT_W-1:0] lk_type,
    output reg                  lk_ctr_taken,
    output reg  [    TGT_W-1:0] lk_target,

    // Training
    input wire                 up_valid,
    input wire                 up_hit,
    input wire [    TAG_W-1:0] up_tag,
    input wire                 up_branch,
    input wire [`BR_REL_W-1:0] up_end_rel,
    input wire [`BR_BRT_W-1:0] up_type,
    input wire                 up_taken,
    input wire                 up_alloc,
    input wire                 up_stale,
    input wire [    TGT_W-1:0] up_target
);

  localparam [1:0] CTR_WEAK_TAKEN = 2'b10;
  localparam [1:0] CTR_MAX = 2'b11;
  localparam [1:0] CTR_MIN = 2'b00;

  // Entry storage
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] valid_next;
  reg [TAG_W-1:0] tag_reg[0:ENTRIES-1];
  reg [`BR_REL_W-1:0] end_rel_reg[0:ENTRIES-1];
  reg [`BR_BRT_W-1:0] type_reg[0:ENTRIES-1];
  reg [1:0] ctr_reg[0:ENTRIES-1];
  reg [TGT_W-1:0] target_reg[0:ENTRIES-1];
  reg [IDX_W-1:0] victim_reg;
  reg [IDX_W-1:0] victim_next;

  // Tag match
  wire [ENTRIES-1:0] match;

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_match
      assign match[i] = valid_reg[i] && (tag_reg[i] == lk_tag);
    end
  endgenerate

  assign lk_hit = |match;

  // One-hot read mux
  integer entry;

  always @(*) begin
    lk_end_rel   = {`BR_REL_W{1'b0}};
    lk_type      = {`BR_BRT_W{1'b0}};
    lk_ctr_taken = 1'b0;
    lk_target    = {TGT_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      lk_end_rel   = lk_end_rel | ({`BR_REL_W{match[entry]}} & end_rel_reg[entry]);
      lk_type      = lk_type | ({`BR_BRT_W{match[entry]}} & type_reg[entry]);
      lk_ctr_taken = lk_ctr_taken | (match[entry] & ctr_reg[entry][1]);
      lk_target    = lk_target | ({TGT_W{match[entry]}} & target_reg[entry]);
    end
  end

  // Training: the entry that holds this block's tag, if any. Everything
  // below stays one-hot, so no entry number is encoded and decoded again on
  // the way from the tag compare to the counter write.
  reg [ENTRIES-1:0] up_match;
  reg [ENTRIES-1:0] up_same_end;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      up_match[entry] = valid_reg[entry] && (tag_reg[entry] == up_tag);
      up_same_end[entry] = end_rel_reg[entry] == up_end_rel;
    end
  end

  // The counter keeps its history only when this entry predicted the block
  wire entry_ok = |up_match;
  wire same_branch = up_hit && up_branch && |(up_match & up_same_end);

  // Write targets: the matching entry, or the victim for a new tag
  reg [ENTRIES-1:0] victim_onehot;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1)
      victim_onehot[entry] = victim_reg == entry[IDX_W-1:0];
  end

  wire write_fields = up_valid && up_alloc;
  wire clear_entry = up_valid && entry_ok && up_hit && up_stale && !up_alloc;
  wire advance_victim = up_valid && up_alloc && !entry_ok;
  wire [ENTRIES-1:0] write_onehot = entry_ok ? up_match : victim_onehot;
  wire [ENTRIES-1:0] field_write = write_fields ? write_onehot : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] ctr_write = (up_valid && up_alloc) ? write_onehot :
      ((up_valid && same_branch) ? up_match : {ENTRIES{1'b0}});

  always @(*) begin
    valid_next  = valid_reg | field_write;
    victim_next = victim_reg;
    if (clear_entry) valid_next = valid_next & ~up_match;
    if (advance_victim) victim_next = victim_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {IDX_W{1'b0}};
    end else begin
      valid_reg  <= valid_next;
      victim_reg <= victim_next;
    end
  end

  // Every entry works out its own next counter
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      reg [1:0] ctr_new;

      always @(*) begin
        ctr_new = CTR_WEAK_TAKEN;
        if (same_branch) begin
          ctr_new = ctr_reg[i];
          if (up_taken && ctr_reg[i] != CTR_MAX) ctr_new = ctr_reg[i] + 1'b1;
          if (!up_taken && ctr_reg[i] != CTR_MIN) ctr_new = ctr_reg[i] - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (field_write[i]) begin
          tag_reg[i]     <= up_tag;
          end_rel_reg[i] <= up_end_rel;
          type_reg[i]    <= up_type;
          target_reg[i]  <= up_target;
        end
        if (ctr_write[i]) ctr_reg[i] <= ctr_new;
      end
    end
  endgenerate

endmodule
