// Probe and prefetch engine. A walker follows the micro-op cache line chain
// of the current stream, two chained lookups a cycle from a registered
// cursor, and runs ahead of the blocks where it can. The probe pointer
// reports each FTQ block as covered or uncovered from what the walker has
// found so far, and br_pfe_queue turns the uncovered part into prefetches.
`include "br_defs.vh"

module br_pfe (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [     `BR_VA_W-1:0] sq_target,

    input wire enable,
    input wire flush,

    // Predictor P1 stage
    input wire                     enq_valid,
    input wire                     enq_ready,
    input wire [     `BR_VA_W-1:0] enq_start,
    input wire [    `BR_REL_W-1:0] enq_end_rel,
    input wire                     enq_taken,
    input wire [     `BR_VA_W-1:0] enq_target,
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,

    // Block at the probe pointer
    input  wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input  wire [     `BR_VA_W-1:0] probe_start,
    input  wire [    `BR_REL_W-1:0] probe_end_rel,
    input  wire                     probe_brk,
    input  wire [     `BR_VA_W-1:0] probe_target,
    output wire                     probe_adv,

    // Probe result
    output wire                     pr_valid,
    output wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    output wire                     pr_present,
    output wire [     `BR_VA_W-1:0] pr_uncovered_pc,

    // Micro-op cache probe lookups
    output wire                    pp0_valid,
    output wire [    `BR_VA_W-1:0] pp0_pc,
    input  wire                    pp0_hit,
    input  wire [`BR_UOC_VB_W-1:0] pp0_vb,
    output wire                    pp1_valid,
    output wire [    `BR_VA_W-1:0] pp1_pc,
    input  wire                    pp1_hit,
    input  wire [`BR_UOC_VB_W-1:0] pp1_vb,

    // Block at the prefetch pointer
    input  wire [`BR_FTQ_PTR_W-1:0] prefetch_ptr,
    input  wire [     `BR_VA_W-1:0] prefetch_start,
    input  wire [    `BR_REL_W-1:0] prefetch_end_rel,
    input  wire                     prefetch_present,
    input  wire [     `BR_VA_W-1:0] prefetch_uncovered,
    output wire                     prefetch_adv,
    output wire                     prefetch_rewind,
    output wire [`BR_FTQ_PTR_W-1:0] prefetch_rewind_ptr,

    // Late micro-op cache miss
    input wire                     lm_valid,
    input wire [`BR_FTQ_PTR_W-1:0] lm_ptr,

    // ITLB prefetch lookup
    output wire                   pl_valid,
    output wire [  `BR_VPN_W-1:0] pl_vpn,
    input  wire                   pl_hit,
    input  wire [  `BR_PPN_W-1:0] pl_ppn,
    input  wire [`BR_FAULT_W-1:0] pl_fault,

    // Instruction cache prefetch port
    output wire                   pf_req_valid,
    input  wire                   pf_req_ready,
    output wire [`BR_LADDR_W-1:0] pf_req_pa
);

  `include "br_func.vh"

  localparam VA_W = `BR_VA_W;
  localparam HI_W = VA_W - 10;
  // The walker stops four lookup cycles ahead while no block waits
  localparam LEAD_W = 3;
  localparam [LEAD_W-1:0] LEAD_STEPS = 3'd4;

  // Walker state: the stream start it walks from, the first PC it has not
  // found covered, and whether the lookup there missed
  reg walk_valid_reg;
  reg walk_valid_next;
  reg [VA_W-1:0] walk_start_reg;
  reg [VA_W-1:0] walk_start_next;
  reg [VA_W-1:0] walk_pc_reg;
  reg [VA_W-1:0] walk_pc_next;
  reg walk_miss_reg;
  reg walk_miss_next;
  reg [LEAD_W-1:0] walk_lead_reg;
  reg [LEAD_W-1:0] walk_lead_next;

  // The block at the probe pointer starts a stream
  reg stream_reg;
  reg stream_next;

  // Block at the probe pointer, stored or being enqueued
  wire enq_fire = enq_valid && enq_ready && !sq_valid;
  wire stored = probe_ptr != tail_ptr;
  wire block_valid = !rst && (stored || enq_fire);
  wire [VA_W-1:0] block_start = stored ? probe_start : enq_start;
  wire [`BR_REL_W-1:0] block_end_rel = stored ? probe_end_rel : enq_end_rel;
  wire block_brk = stored ? probe_brk : enq_taken;
  wire [VA_W-1:0] block_target = stored ? probe_target : enq_target;
  wire [VA_W-1:0] block_base = {block_start[VA_W-1:5], 5'd0};
  wire [VA_W-1:0] block_end = block_base + {{(VA_W - 7) {1'b0}}, block_end_rel, 1'b0};

  // Walker position against the block's first window. Only the 128-byte
  // chunks are compared in full, against the walker's own chunk and the
  // one before it, so no wide subtract waits on the block fields. Past 63
  // halfwords the walker is beyond any block end.
  wire [VA_W-8:0] walk_chunk = walk_pc_reg[VA_W-1:7];
  wire [VA_W-8:0] walk_chunk_prev = walk_chunk - 1'b1;
  wire [VA_W-8:0] block_chunk = block_start[VA_W-1:7];
  wire same_chunk = walk_chunk == block_chunk;
  wire next_chunk = walk_chunk_prev == block_chunk;
  wire later_chunk = walk_chunk > block_chunk;
  wire [7:0] near_delta = {1'b0, next_chunk, walk_pc_reg[6:1]} - {2'b00, block_start[6:5], 4'd0};
  wire walk_near = same_chunk || next_chunk;
  wire walk_behind = walk_near ? near_delta[7] : !later_chunk;
  wire walk_far = walk_near ? near_delta[6] : later_chunk;
  wire [`BR_REL_W-1:0] walk_rel = near_delta[5:0];
  wire walk_covers = !walk_behind && (walk_far || (walk_rel >= block_end_rel));
  wire walk_in_block = !walk_behind && (walk_far || (walk_rel >= {2'b00, block_start[4:1]}));

  // Report
  wire walk_matches = walk_valid_reg && (!stream_reg || (walk_start_reg == block_start));
  wire block_done = block_valid && walk_matches && (walk_covers || walk_miss_reg);

  assign probe_adv = block_done;
  assign pr_valid = block_done;
  assign pr_ptr = probe_ptr;
  assign pr_present = walk_covers;
  assign pr_uncovered_pc = walk_covers ? block_end : walk_in_block ? walk_pc_reg : block_start;

  // Chained lookups from the cursor. The window index of the second lookup
  // comes out of a 9-bit add, and the upper bits only pick a precomputed
  // increment, to keep the chain short.
  wire walk_pause = !block_valid && (walk_lead_reg >= LEAD_STEPS);
  wire look = !rst && walk_valid_reg && !walk_miss_reg && !walk_pause;
  wire hit0 = pp0_hit && enable;
  wire hit1 = pp1_hit && enable;

  wire [HI_W-1:0] walk_hi = walk_pc_reg[VA_W-1:10];
  wire [HI_W-1:0] walk_hi_one = walk_hi + 1'b1;
  wire [HI_W-1:0] walk_hi_two = walk_hi + {{(HI_W - 2) {1'b0}}, 2'd2};
  wire [9:0] first_sum = {1'b0, walk_pc_reg[9:1]} + {5'd0, pp0_vb};
  wire [9:0] second_sum = {1'b0, first_sum[8:0]} + {5'd0, pp1_vb};
  wire [HI_W-1:0] first_hi = first_sum[9] ? walk_hi_one : walk_hi;
  reg [HI_W-1:0] second_hi;

  always @(*) begin
    case ({
      first_sum[9], second_sum[9]
    })
      2'b00:   second_hi = walk_hi;
      2'b11:   second_hi = walk_hi_two;
      default: second_hi = walk_hi_one;
    endcase
  end

  wire [VA_W-1:0] first_pc = {first_hi, first_sum[8:0], 1'b0};
  wire [VA_W-1:0] second_pc = {second_hi, second_sum[8:0], 1'b0};

  assign pp0_valid = look;
  assign pp0_pc = walk_pc_reg;
  assign pp1_valid = look && hit0;
  assign pp1_pc = first_pc;

  // A squash that cuts the probe pointer, or a reported block that ends a
  // stream, restarts the walker at the next stream start for the next
  // cycle. A stream start that still does not match restarts it at once.
  // A taken end back to the walker's own stream start (a loop) keeps the
  // walk, because the chain from one start is always the same. A walk that
  // missed inside the loop starts again, since the line may have been
  // filled since.
  wire [`BR_FTQ_PTR_W-1:0] probe_stepped = block_done ? br_ptr_inc(probe_ptr) : probe_ptr;
  wire cut = sq_valid && !br_ptr_older(probe_stepped, br_ptr_inc(sq_ptr));
  wire restart_mismatch = block_valid && stream_reg && !walk_matches;
  wire target_walked = walk_valid_reg && (block_target == walk_start_reg) &&
      (!walk_miss_reg || walk_covers);
  reg restart;
  reg [VA_W-1:0] restart_pc;

  always @(*) begin
    restart = 1'b1;
    if (cut) restart_pc = sq_target;
    else if (block_done && block_brk && !target_walked) restart_pc = block_target;
    else if (restart_mismatch) restart_pc = block_start;
    else begin
      restart = 1'b0;
      restart_pc = block_start;
    end
  end

  always @(*) begin
    if (cut) stream_next = 1'b1;
    else if (block_done) stream_next = block_brk;
    else stream_next = stream_reg;
  end

  always @(*) begin
    walk_valid_next = walk_valid_reg;
    walk_start_next = walk_start_reg;
    walk_pc_next = walk_pc_reg;
    walk_miss_next = walk_miss_reg;
    walk_lead_next = block_done ? {LEAD_W{1'b0}} : walk_lead_reg;

    if (restart) begin
      walk_valid_next = 1'b1;
      walk_start_next = restart_pc;
      walk_pc_next = restart_pc;
      walk_miss_next = 1'b0;
      walk_lead_next = {LEAD_W{1'b0}};
    end else if (look) begin
      if (!hit0) walk_miss_next = 1'b1;
      else if (!hit1) begin
        walk_pc_next   = first_pc;
        walk_miss_next = 1'b1;
      end else walk_pc_next = second_pc;
      if (!block_done && (walk_lead_reg < LEAD_STEPS)) walk_lead_next = walk_lead_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_valid_reg <= 1'b0;
      walk_miss_reg <= 1'b0;
      walk_lead_reg <= {LEAD_W{1'b0}};
      stream_reg <= 1'b1;
    end else begin
      walk_valid_reg <= walk_valid_next;
      walk_miss_reg <= walk_miss_next;
      walk_lead_reg <= walk_lead_next;
      stream_reg <= stream_next;
    end
  end

  always @(posedge clk) begin
    walk_start_reg <= walk_start_next;
    walk_pc_reg <= walk_pc_next;
  end

  br_pfe_queue u_queue (
      .clk                (clk),
      .rst                (rst),
      .sq_valid           (sq_valid),
      .sq_ptr             (sq_ptr),
      .flush              (flush),
      .probe_ptr          (probe_ptr),
      .prefetch_ptr       (prefetch_ptr),
      .prefetch_start     (prefetch_start),
      .prefetch_end_rel   (prefetch_end_rel),
      .prefetch_present   (prefetch_present),
      .prefetch_uncovered (prefetch_uncovered),
      .prefetch_adv       (prefetch_adv),
      .prefetch_rewind    (prefetch_rewind),
      .prefetch_rewind_ptr(prefetch_rewind_ptr),
      .lm_valid           (lm_valid),
      .lm_ptr             (lm_ptr),
      .pl_valid           (pl_valid),
      .pl_vpn             (pl_vpn),
      .pl_hit             (pl_hit),
      .pl_ppn             (pl_ppn),
      .pl_fault           (pl_fault),
      .pf_req_valid       (pf_req_valid),
      .pf_req_ready       (pf_req_ready),
      .pf_req_pa          (pf_req_pa)
  );

endmodule
