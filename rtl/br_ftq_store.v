// Entry storage of the fetch target queue. The enqueue, the rewrite at the
// squash point, probe results and late micro-op cache misses write the
// entries, and every field leaves as a flat vector for the readers to index.
`include "br_defs.vh"

module br_ftq_store #(
    parameter DEPTH = `BR_FTQ_DEPTH
) (
    input wire clk,

    // Enqueue at the tail
    input wire                      enq_write,
    input wire [ `BR_FTQ_IDX_W-1:0] enq_idx,
    input wire [      `BR_VA_W-1:0] enq_start,
    input wire [     `BR_REL_W-1:0] enq_end_rel,
    input wire                      enq_br_valid,
    input wire [     `BR_BRT_W-1:0] enq_br_type,
    input wire                      enq_br_rvc,
    input wire                      enq_taken,
    input wire [      `BR_VA_W-1:0] enq_target,
    input wire [`BR_NPC_META_W-1:0] enq_meta,
    input wire [   `BR_FAULT_W-1:0] enq_fault,
    input wire                      enq_present,
    input wire [      `BR_VA_W-1:0] enq_uncovered,

    // Rewrite of the squashed entry
    input wire                     rewrite_write,
    input wire [`BR_FTQ_IDX_W-1:0] rewrite_idx,
    input wire [    `BR_REL_W-1:0] rewrite_end_rel,
    input wire                     rewrite_br_valid,
    input wire [    `BR_BRT_W-1:0] rewrite_br_type,
    input wire                     rewrite_br_rvc,
    input wire                     rewrite_taken,
    input wire [     `BR_VA_W-1:0] rewrite_target,
    input wire                     rewrite_brk,
    input wire                     rewrite_not_branch,

    // Probe result and late miss
    input wire                     probe_write,
    input wire [`BR_FTQ_IDX_W-1:0] probe_idx,
    input wire                     probe_present,
    input wire [     `BR_VA_W-1:0] probe_uncovered,
    input wire                     miss_write,
    input wire [`BR_FTQ_IDX_W-1:0] miss_idx,
    input wire [     `BR_VA_W-1:0] miss_pc,

    // Stored fields, entry e at [e*W +: W]
    output wire [      DEPTH*`BR_VA_W-1:0] start_flat,
    output wire [     DEPTH*`BR_REL_W-1:0] end_rel_flat,
    output wire [               DEPTH-1:0] br_valid_flat,
    output wire [     DEPTH*`BR_BRT_W-1:0] br_type_flat,
    output wire [               DEPTH-1:0] br_rvc_flat,
    output wire [               DEPTH-1:0] taken_flat,
    output wire [      DEPTH*`BR_VA_W-1:0] target_flat,
    output wire [               DEPTH-1:0] brk_flat,
    output wire [DEPTH*`BR_NPC_META_W-1:0] meta_flat,
    output wire [   DEPTH*`BR_FAULT_W-1:0] fault_flat,
    output wire [               DEPTH-1:0] present_flat,
    output wire [      DEPTH*`BR_VA_W-1:0] uncovered_flat,
    output wire [               DEPTH-1:0] not_branch_flat
);

  // Entry storage, not reset: an entry is written at its enqueue before any
  // reader takes it
  reg [`BR_VA_W-1:0] start_reg[0:DEPTH-1];
  reg [`BR_REL_W-1:0] end_rel_reg[0:DEPTH-1];
  reg br_valid_reg[0:DEPTH-1];
  reg [`BR_BRT_W-1:0] br_type_reg[0:DEPTH-1];
  reg br_rvc_reg[0:DEPTH-1];
  reg taken_reg[0:DEPTH-1];
  reg [`BR_VA_W-1:0] target_reg[0:DEPTH-1];
  reg brk_reg[0:DEPTH-1];
  reg [`BR_NPC_META_W-1:0] meta_reg[0:DEPTH-1];
  reg present_reg[0:DEPTH-1];
  reg [`BR_VA_W-1:0] uncovered_reg[0:DEPTH-1];
  reg [`BR_FAULT_W-1:0] fault_reg[0:DEPTH-1];
  reg not_branch_reg[0:DEPTH-1];

  // An enqueue never meets a rewrite. A late miss wins over a probe result
  // for the same block.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire enq_here = enq_write && (enq_idx == entry);
      wire rewrite_here = rewrite_write && (rewrite_idx == entry);
      wire probe_here = probe_write && (probe_idx == entry);
      wire miss_here = miss_write && (miss_idx == entry);

      always @(posedge clk) begin
        if (enq_here) begin
          start_reg[entry] <= enq_start;
          meta_reg[entry] <= enq_meta;
          fault_reg[entry] <= enq_fault;
          end_rel_reg[entry] <= enq_end_rel;
          br_valid_reg[entry] <= enq_br_valid;
          br_type_reg[entry] <= enq_br_type;
          br_rvc_reg[entry] <= enq_br_rvc;
          taken_reg[entry] <= enq_taken;
          target_reg[entry] <= enq_target;
          brk_reg[entry] <= enq_taken;
          not_branch_reg[entry] <= 1'b0;
        end else if (rewrite_here) begin
          end_rel_reg[entry] <= rewrite_end_rel;
          br_valid_reg[entry] <= rewrite_br_valid;
          br_type_reg[entry] <= rewrite_br_type;
          br_rvc_reg[entry] <= rewrite_br_rvc;
          taken_reg[entry] <= rewrite_taken;
          target_reg[entry] <= rewrite_target;
          brk_reg[entry] <= rewrite_brk;
          not_branch_reg[entry] <= rewrite_not_branch;
        end

        if (enq_here) begin
          present_reg[entry]   <= enq_present;
          uncovered_reg[entry] <= enq_uncovered;
        end else if (miss_here) begin
          present_reg[entry]   <= 1'b0;
          uncovered_reg[entry] <= miss_pc;
        end else if (probe_here) begin
          present_reg[entry]   <= probe_present;
          uncovered_reg[entry] <= probe_uncovered;
        end
      end

      assign start_flat[entry*`BR_VA_W+:`BR_VA_W] = start_reg[entry];
      assign end_rel_flat[entry*`BR_REL_W+:`BR_REL_W] = end_rel_reg[entry];
      assign br_valid_flat[entry] = br_valid_reg[entry];
      assign br_type_flat[entry*`BR_BRT_W+:`BR_BRT_W] = br_type_reg[entry];
      assign br_rvc_flat[entry] = br_rvc_reg[entry];
      assign taken_flat[entry] = taken_reg[entry];
      assign target_flat[entry*`BR_VA_W+:`BR_VA_W] = target_reg[entry];
      assign brk_flat[entry] = brk_reg[entry];
      assign meta_flat[entry*`BR_NPC_META_W+:`BR_NPC_META_W] = meta_reg[entry];
      assign fault_flat[entry*`BR_FAULT_W+:`BR_FAULT_W] = fault_reg[entry];
      assign present_flat[entry] = present_reg[entry];
      assign uncovered_flat[entry*`BR_VA_W+:`BR_VA_W] = uncovered_reg[entry];
      assign not_branch_flat[entry] = not_branch_reg[entry];
    end
  endgenerate

endmodule
