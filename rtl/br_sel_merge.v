// Merge of the two micro-op sources into br_uopq. The decoder path (D4) and
// the micro-op cache path (U4) each deliver their own part of the stream in
// FTQ order, and either may run ahead. We keep the FTQ pointer and PC of the
// micro-op expected next and write only from the source whose head is that
// micro-op, so the path that is ahead waits. Block boundaries are resolved
// from a small copy of each FTQ block's start, end and break bit.
`include "br_defs.vh"

module br_sel_merge (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire [     `BR_VA_W-1:0] sq_target,

    // FTQ enqueue
    input wire                     enq_valid,
    input wire                     enq_ready,
    input wire [     `BR_VA_W-1:0] enq_start,
    input wire [    `BR_REL_W-1:0] enq_end_rel,
    input wire                     enq_taken,
    input wire [`BR_FTQ_IDX_W-1:0] tail_idx,

    // D4, and the decoder squash that D3 and D4 apply in this cycle
    input  wire                                   d4_squash,
    input  wire [              `BR_DEC_WIDTH-1:0] d4_valid,
    input  wire [    `BR_DEC_WIDTH*`BR_UOP_W-1:0] d4_uop,
    input  wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] d4_pc,
    input  wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] d4_ptr,
    output wire                                   d4_ready,

    // U4
    input  wire [              `BR_LANES-1:0] u4_valid,
    input  wire [    `BR_LANES*`BR_UOP_W-1:0] u4_uop,
    input  wire [     `BR_LANES*`BR_VA_W-1:0] u4_pc,
    input  wire [`BR_LANES*`BR_FTQ_PTR_W-1:0] u4_ptr,
    output wire                               u4_ready,

    // Queue write and cut
    input  wire [         `BR_UOPQ_PTR_W-1:0] free_count,
    output reg  [                        3:0] wr_count,
    output reg  [    `BR_LANES*`BR_UOP_W-1:0] wr_uop,
    output reg  [     `BR_LANES*`BR_VA_W-1:0] wr_pc,
    output reg  [`BR_LANES*`BR_FTQ_PTR_W-1:0] wr_ptr,
    output reg                                cut_valid_reg,
    output reg  [          `BR_FTQ_PTR_W-1:0] cut_ptr_reg,
    output reg  [              `BR_REL_W-1:0] cut_rel_reg,
    output reg                                cut_keep_reg,
    output reg  [                        1:0] cut_base_reg,

    // Block of the micro-op expected next
    output wire [`BR_FTQ_PTR_W-1:0] expect_ptr,

    // Micro-ops written this cycle from each source
    output wire [3:0] cnt_uops_dec,
    output wire [3:0] cnt_uops_uoc
);

  `include "br_func.vh"

  localparam LANES = `BR_LANES;
  localparam DEC_LANES = `BR_DEC_WIDTH;
  localparam DEPTH = `BR_FTQ_DEPTH;
  localparam UOP_W = `BR_UOP_W;
  localparam VA_W = `BR_VA_W;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam IDX_W = `BR_FTQ_IDX_W;
  // One copy entry for every index value, so no read passes the end
  localparam COPIES = 1 << IDX_W;
  localparam REL_W = `BR_REL_W;
  localparam COUNT_W = `BR_UOPQ_PTR_W;
  localparam WR_COUNT_W = 4;
  localparam BASE_W = 2;
  // Start window bits VA[6:5] give a PC's rel, VA[4:1] the start's own rel
  localparam BASE_LSB = 5;
  localparam REL_PC_LSB = 1;
  localparam START_REL_W = 4;
  // Low bit of the micro-op KIND field
  localparam UOP_KIND_LSB = 56;
  // Low bit of its FKIND field
  localparam UOP_FKIND_LSB = 51;
  // PC[5:0] take the instruction length, PC[47:6] only an increment
  localparam LOW_W = 6;
  localparam HIGH_W = VA_W - LOW_W;
  // Halfwords of an instruction or fused pair, 1 to 4
  localparam SPAN_W = 3;
  // Halfwords an instruction or fused pair can reach past its block's end
  localparam OVER_W = 2;
  // Blocks it can then cover wholly: a block holds at least one halfword,
  // and a pair reaches at most 3 halfwords past its own block
  localparam COVER_MAX = 3;

  integer i;

  // Length of a micro-op's instruction, both halves for a fused pair
  function [SPAN_W-1:0] span_of;
    input [`BR_KIND_W-1:0] kind;
    input rvc;
    input brvc;
    begin
      span_of = (rvc ? 3'd1 : 3'd2) + ((kind != `BR_KIND_FUSED) ? 3'd0 : brvc ? 3'd1 : 3'd2);
    end
  endfunction

  // The micro-op ends with a jump or branch: its expanded encoding, or the
  // jalr or jr of a fused call
  function ends_cti;
    input [`BR_KIND_W-1:0] kind;
    input [`BR_FKIND_W-1:0] fkind;
    input [6:0] opcode;
    begin
      if (kind == `BR_KIND_FUSED)
        ends_cti = (fkind == `BR_FKIND_AUIPC_JALR) || (fkind == `BR_FKIND_AUIPC_JR);
      else
        ends_cti = (kind != `BR_KIND_EXC) &&
            ((opcode == 7'b1101111) || (opcode == 7'b1100111) || (opcode == 7'b1100011));
    end
  endfunction

  // PC of the instruction after the one at pc. The upper bits take a
  // log-depth increment, because synthesis made a ripple chain of a plain
  // 48-bit add here, which missed the clock behind the D4 lanes.
  function [VA_W-1:0] next_pc;
    input [VA_W-1:0] pc;
    input [SPAN_W-1:0] span;
    reg [LOW_W:0] low;
    reg [HIGH_W-1:0] ones;
    integer level;
    integer bit_index;
    begin
      low  = {1'b0, pc[LOW_W-1:0]} + {{(LOW_W - SPAN_W) {1'b0}}, span, 1'b0};
      ones = pc[VA_W-1:LOW_W];
      for (level = 1; level < HIGH_W; level = level * 2)
      for (bit_index = HIGH_W - 1; bit_index >= level; bit_index = bit_index - 1)
      ones[bit_index] = ones[bit_index] & ones[bit_index-level];
      next_pc = {
        low[LOW_W] ? pc[VA_W-1:LOW_W] ^ {ones[HIGH_W-2:0], 1'b1} : pc[VA_W-1:LOW_W],
        low[LOW_W-1:0]
      };
    end
  endfunction

  // Pointer just before entry 0, where the FTQ tail starts out of reset
  localparam [IDX_W-1:0] LAST_IDX = DEPTH - 1;

  // Copy of every FTQ block's start, end and break bit. A front-end squash
  // at N ends N just past the start of its kept instruction and marks the
  // break, so the block after N is expected at its own start.
  reg [COPIES*VA_W-1:0] block_start_reg;
  reg [COPIES*REL_W-1:0] block_end_reg;
  reg [COPIES-1:0] block_brk_reg;

  always @(posedge clk) begin
    if (enq_valid && enq_ready) begin
      block_start_reg[tail_idx*VA_W+:VA_W] <= enq_start;
      block_end_reg[tail_idx*REL_W+:REL_W] <= enq_end_rel;
      block_brk_reg[tail_idx] <= enq_taken;
    end
    if (sq_valid) begin
      block_end_reg[sq_ptr[IDX_W-1:0]*REL_W+:REL_W] <= sq_keep ? sq_rel + 1'b1 : sq_rel;
      block_brk_reg[sq_ptr[IDX_W-1:0]] <= 1'b1;
    end
  end

  // Front-end squash, applied to the queue and to the expectation one cycle
  // later. Nothing is written in that cycle, and the entries written in the
  // squash cycle are cut with the rest.
  wire [BASE_W-1:0] sq_block_base = block_start_reg[sq_ptr[IDX_W-1:0]*VA_W+BASE_LSB+:BASE_W];

  always @(posedge clk) begin
    if (rst) cut_valid_reg <= 1'b0;
    else cut_valid_reg <= sq_valid && !sq_backend;
  end

  always @(posedge clk) begin
    if (sq_valid) begin
      cut_ptr_reg  <= sq_ptr;
      cut_rel_reg  <= sq_rel;
      cut_keep_reg <= sq_keep;
      cut_base_reg <= sq_block_base;
    end
  end

  // Source heads
  reg [WR_COUNT_W-1:0] d4_count;
  reg [WR_COUNT_W-1:0] u4_count;

  always @* begin
    d4_count = {WR_COUNT_W{1'b0}};
    for (i = 0; i < DEC_LANES; i = i + 1)
    d4_count = d4_count + {{(WR_COUNT_W - 1) {1'b0}}, d4_valid[i]};
    u4_count = {WR_COUNT_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1)
    u4_count = u4_count + {{(WR_COUNT_W - 1) {1'b0}}, u4_valid[i]};
  end

  wire [PTR_W-1:0] d4_head_ptr = d4_ptr[PTR_W-1:0];
  wire [VA_W-1:0] d4_head_pc = d4_pc[VA_W-1:0];
  wire [PTR_W-1:0] u4_head_ptr = u4_ptr[PTR_W-1:0];
  wire [VA_W-1:0] u4_head_pc = u4_pc[VA_W-1:0];

  // Expectation. Inside a block it is (ptr, pc) of the next micro-op. Once
  // the block's last instruction is written (done), the next micro-op is the
  // first of the following block: at that block's start after a break, else
  // at the chain PC. An instruction or fused pair that crosses the block end
  // can cover up to COVER_MAX short following blocks wholly, which then have
  // no micro-op. For example, a lui and addi pair at 0x1008 in a block that
  // ends at 0x100C, followed by blocks [0x100C, 0x100E) and [0x100E, 0x1010),
  // leaves the next micro-op at 0x1010 in the third block after its own.
  reg expect_done_reg;
  reg expect_done_next;
  reg expect_brk_reg;
  reg expect_brk_next;
  reg expect_cti_reg;
  reg expect_cti_next;
  reg [OVER_W-1:0] expect_over_reg;
  reg [OVER_W-1:0] expect_over_next;
  reg [PTR_W-1:0] expect_ptr_reg;
  reg [PTR_W-1:0] expect_ptr_next;
  reg [VA_W-1:0] expect_pc_reg;
  reg [VA_W-1:0] expect_pc_next;

  // Pointers after expect_ptr, kept in flops to select the following block
  // and the one after it
  reg [PTR_W-1:0] following_ptr_reg;
  reg [PTR_W-1:0] skip_ptr_reg;
  wire [PTR_W-1:0] following_ptr_next = br_ptr_inc(expect_ptr_next);

  wire [PTR_W-1:0] following_ptr = following_ptr_reg;
  wire [VA_W-1:0] following_start = block_start_reg[following_ptr[IDX_W-1:0]*VA_W+:VA_W];
  wire [REL_W-1:0] following_end = block_end_reg[following_ptr[IDX_W-1:0]*REL_W+:REL_W];
  wire [REL_W-1:0] following_length = following_end - {{(REL_W - START_REL_W) {1'b0}},
      following_start[REL_PC_LSB+START_REL_W-1:REL_PC_LSB]};
  wire following_empty = !expect_brk_reg && (expect_over_reg != {OVER_W{1'b0}}) &&
      ({{(REL_W - OVER_W) {1'b0}}, expect_over_reg} >= following_length);
  wire [PTR_W-1:0] skip_ptr = skip_ptr_reg;

  // Second and third covered blocks. They are counted from registers and
  // used in the next cycle, which keeps the copy reads off the ready path.
  // After a write that can reach them the merge therefore waits a cycle.
  // A count from a block copy written in the same cycle can only make the
  // merge wait, since a block is enqueued before any micro-op names a later
  // one.
  wire [PTR_W-1:0] cover3_ptr = br_ptr_inc(skip_ptr);
  wire [PTR_W-1:0] cover4_ptr = br_ptr_inc(cover3_ptr);
  reg [COVER_MAX-1:0] covered;
  reg [COVER_MAX-1:0] covered_exact;
  reg [OVER_W:0] covered_length;
  reg [IDX_W-1:0] cover_idx;
  reg [START_REL_W-1:0] cover_start_rel;
  reg [REL_W-1:0] cover_length;
  reg cover_go;

  always @* begin
    covered_length = {(OVER_W + 1) {1'b0}};
    cover_go = !expect_brk_reg && (expect_over_reg != {OVER_W{1'b0}});
    for (i = 0; i < COVER_MAX; i = i + 1) begin
      cover_idx = (i == 0) ? following_ptr[IDX_W-1:0] :
          (i == 1) ? skip_ptr[IDX_W-1:0] : cover3_ptr[IDX_W-1:0];
      cover_start_rel = block_start_reg[cover_idx*VA_W+REL_PC_LSB+:START_REL_W];
      cover_length = block_end_reg[cover_idx*REL_W+:REL_W] -
          {{(REL_W - START_REL_W) {1'b0}}, cover_start_rel};
      // Lengths past the reach of a pair saturate
      if (cover_length > {{(REL_W - OVER_W) {1'b0}}, {OVER_W{1'b1}}})
        covered_length = covered_length + {1'b0, {OVER_W{1'b1}}};
      else covered_length = covered_length + {1'b0, cover_length[OVER_W-1:0]};
      covered[i] = cover_go && ({1'b0, expect_over_reg} >= covered_length);
      covered_exact[i] = {1'b0, expect_over_reg} == covered_length;
      cover_go   = covered[i] && !block_brk_reg[cover_idx];
    end
  end

  reg far_valid_reg;
  reg far_cover_reg;
  reg [PTR_W-1:0] far_ptr_reg;

  reg far_brk_reg;
  reg far_exact_reg;

  always @(posedge clk) begin
    far_cover_reg <= covered[1];
    far_ptr_reg   <= covered[2] ? cover4_ptr : cover3_ptr;
    far_brk_reg   <= covered[2] ? block_brk_reg[cover3_ptr[IDX_W-1:0]] :
        block_brk_reg[skip_ptr[IDX_W-1:0]];
    far_exact_reg <= covered[2] ? covered_exact[2] : covered_exact[1];
  end

  // The head is compared with every candidate at once, and the block
  // boundary only picks a result: the expected micro-op itself, the first of
  // the following block, or the one after the covered blocks.
  wire target_at_start = !following_empty && expect_brk_reg;
  wire far_possible = expect_over_reg[OVER_W-1];
  wire covered_known = !far_possible || far_valid_reg;
  wire far_pick = far_possible && far_cover_reg;

  wire d4_at_following = following_empty ? (covered_known &&
      (far_pick ? (d4_head_ptr == far_ptr_reg) : (d4_head_ptr == skip_ptr))) :
      (d4_head_ptr == following_ptr);
  wire u4_at_following = following_empty ? (covered_known &&
      (far_pick ? (u4_head_ptr == far_ptr_reg) : (u4_head_ptr == skip_ptr))) :
      (u4_head_ptr == following_ptr);

  // A covered block can end taken, for example on the last halfword of a
  // jalr fused with its auipc. The next micro-op then starts the block after
  // the covered ones, at the predicted target and not at the chain PC. Only
  // a jump or branch that ends exactly there makes that end real. Any other
  // taken end there is stale, and the decoder or U3 corrects it, but the
  // decoder may find it only several cycles later, so until then we keep
  // waiting at the chain PC rather than take the stale target's lanes.
  wire following_brk = block_brk_reg[following_ptr[IDX_W-1:0]];
  wire following_exact = covered_exact[0];
  wire cover_brk = far_pick ? far_brk_reg : following_brk;
  wire cover_exact = far_pick ? far_exact_reg : following_exact;
  wire cover_at_start = following_empty && cover_brk && cover_exact && expect_cti_reg;
  wire [VA_W-1:0] skip_start = block_start_reg[skip_ptr[IDX_W-1:0]*VA_W+:VA_W];
  wire [VA_W-1:0] far_start = block_start_reg[far_ptr_reg[IDX_W-1:0]*VA_W+:VA_W];

  wire d4_at_expect = d4_head_pc == expect_pc_reg;
  wire d4_at_start = d4_head_pc == following_start;
  wire d4_at_cover = far_pick ? (d4_head_pc == far_start) : (d4_head_pc == skip_start);
  wire d4_at_pc = !expect_done_reg ? d4_at_expect : target_at_start ? d4_at_start :
      cover_at_start ? d4_at_cover : d4_at_expect;
  wire d4_at_ptr = !expect_done_reg ? (d4_head_ptr == expect_ptr_reg) : d4_at_following;

  wire u4_at_expect = u4_head_pc == expect_pc_reg;
  wire u4_at_start = u4_head_pc == following_start;
  wire u4_at_cover = far_pick ? (u4_head_pc == far_start) : (u4_head_pc == skip_start);
  wire u4_at_pc = !expect_done_reg ? u4_at_expect : target_at_start ? u4_at_start :
      cover_at_start ? u4_at_cover : u4_at_expect;
  wire u4_at_ptr = !expect_done_reg ? (u4_head_ptr == expect_ptr_reg) : u4_at_following;

  wire d4_next = d4_at_ptr && d4_at_pc;
  wire u4_next = u4_at_ptr && u4_at_pc;

  wire dec_select = d4_valid[0] && d4_next;
  wire uoc_select = u4_valid[0] && !dec_select && u4_next;

  // Room and handshakes
  wire write_open = !rst && !cut_valid_reg;
  wire dec_room = (free_count >= DEC_LANES[COUNT_W-1:0]) ||
      (free_count >= {{(COUNT_W - WR_COUNT_W) {1'b0}}, d4_count});
  wire uoc_room = (free_count >= LANES[COUNT_W-1:0]) ||
      (free_count >= {{(COUNT_W - WR_COUNT_W) {1'b0}}, u4_count});

  // D4 applies each squash a cycle after the bus, so in that cycle its lanes
  // may still lie behind the squash point. A back-end redirect's target can
  // match such a lane when the wrong path ran through it, so D4 waits.
  wire dec_open = write_open && !d4_squash;

  assign d4_ready = dec_open && dec_room && dec_select;
  assign u4_ready = write_open && uoc_room && uoc_select;

  wire dec_write = d4_valid[0] && d4_ready;
  wire uoc_write = u4_valid[0] && u4_ready;

  // Write lanes
  always @* begin
    wr_count = {WR_COUNT_W{1'b0}};
    wr_uop   = u4_uop;
    wr_pc    = u4_pc;
    wr_ptr   = u4_ptr;
    if (dec_write) begin
      wr_count = d4_count;
      wr_uop   = {{((LANES - DEC_LANES) * UOP_W) {1'b0}}, d4_uop};
      wr_pc    = {{((LANES - DEC_LANES) * VA_W) {1'b0}}, d4_pc};
      wr_ptr   = {{((LANES - DEC_LANES) * PTR_W) {1'b0}}, d4_ptr};
    end else if (uoc_write) begin
      wr_count = u4_count;
    end
  end

  // Youngest micro-op of each source, worked out before the source is
  // chosen
  wire [LANES*VA_W-1:0] d4_pc_lanes = {{((LANES - DEC_LANES) * VA_W) {1'b0}}, d4_pc};
  wire [LANES*PTR_W-1:0] d4_ptr_lanes = {{((LANES - DEC_LANES) * PTR_W) {1'b0}}, d4_ptr};
  wire [LANES*UOP_W-1:0] d4_uop_lanes = {{((LANES - DEC_LANES) * UOP_W) {1'b0}}, d4_uop};

  wire [`BR_LANE_IDX_W-1:0] d4_last_lane = d4_count[`BR_LANE_IDX_W-1:0] - 1'b1;
  wire [REL_W-1:0] d4_last_hw = d4_pc_lanes[d4_last_lane*VA_W+REL_PC_LSB+:REL_W];
  wire [PTR_W-1:0] d4_last_ptr = d4_ptr_lanes[d4_last_lane*PTR_W+:PTR_W];
  wire d4_last_end = d4_uop_lanes[d4_last_lane*UOP_W+`BR_UOP_LAST];
  wire d4_last_cti = ends_cti(
      d4_uop_lanes[d4_last_lane*UOP_W+UOP_KIND_LSB+:`BR_KIND_W],
      d4_uop_lanes[d4_last_lane*UOP_W+UOP_FKIND_LSB+:`BR_FKIND_W],
      d4_uop_lanes[d4_last_lane*UOP_W+:7]
  );

  wire [`BR_LANE_IDX_W-1:0] u4_last_lane = u4_count[`BR_LANE_IDX_W-1:0] - 1'b1;
  wire [PTR_W-1:0] u4_last_ptr = u4_ptr[u4_last_lane*PTR_W+:PTR_W];
  wire u4_last_end = u4_uop[u4_last_lane*UOP_W+`BR_UOP_LAST];
  wire u4_last_cti = ends_cti(
      u4_uop[u4_last_lane*UOP_W+UOP_KIND_LSB+:`BR_KIND_W],
      u4_uop[u4_last_lane*UOP_W+UOP_FKIND_LSB+:`BR_FKIND_W],
      u4_uop[u4_last_lane*UOP_W+:7]
  );

  // PC the stream resumes at after each lane, added for every lane before
  // the lane count and the source are known, which keeps the adders off the
  // source choice
  reg [LANES*SPAN_W-1:0] d4_span_lanes;
  reg [LANES*SPAN_W-1:0] u4_span_lanes;
  reg [LANES*VA_W-1:0] d4_resume_lanes;
  reg [LANES*VA_W-1:0] u4_resume_lanes;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      d4_span_lanes[i*SPAN_W+:SPAN_W] = span_of(
          d4_uop_lanes[i*UOP_W+UOP_KIND_LSB+:`BR_KIND_W],
          d4_uop_lanes[i*UOP_W+`BR_UOP_RVC],
          d4_uop_lanes[i*UOP_W+`BR_UOP_BRVC]
      );
      u4_span_lanes[i*SPAN_W+:SPAN_W] = span_of(
          u4_uop[i*UOP_W+UOP_KIND_LSB+:`BR_KIND_W],
          u4_uop[i*UOP_W+`BR_UOP_RVC],
          u4_uop[i*UOP_W+`BR_UOP_BRVC]
      );
      if (d4_uop_lanes[i*UOP_W+`BR_UOP_LAST])
        d4_resume_lanes[i*VA_W+:VA_W] = next_pc(
            d4_pc_lanes[i*VA_W+:VA_W], d4_span_lanes[i*SPAN_W+:SPAN_W]
        );
      else d4_resume_lanes[i*VA_W+:VA_W] = d4_pc_lanes[i*VA_W+:VA_W];
      if (u4_uop[i*UOP_W+`BR_UOP_LAST])
        u4_resume_lanes[i*VA_W+:VA_W] = next_pc(
            u4_pc[i*VA_W+:VA_W], u4_span_lanes[i*SPAN_W+:SPAN_W]
        );
      else u4_resume_lanes[i*VA_W+:VA_W] = u4_pc[i*VA_W+:VA_W];
    end
  end

  wire [VA_W-1:0] d4_resume_pc = d4_resume_lanes[d4_last_lane*VA_W+:VA_W];
  wire [VA_W-1:0] u4_resume_pc = u4_resume_lanes[u4_last_lane*VA_W+:VA_W];
  wire [VA_W-1:0] resume_pc = dec_write ? d4_resume_pc : u4_resume_pc;

  wire [PTR_W-1:0] last_ptr = dec_write ? d4_last_ptr : u4_last_ptr;
  wire last_end = dec_write ? d4_last_end : u4_last_end;
  wire last_cti = dec_write ? d4_last_cti : u4_last_cti;

  // Position of each source's youngest micro-op against its block end
  wire [BASE_W-1:0] d4_block_base = block_start_reg[d4_last_ptr[IDX_W-1:0]*VA_W+BASE_LSB+:BASE_W];
  wire [REL_W-1:0] d4_block_end = block_end_reg[d4_last_ptr[IDX_W-1:0]*REL_W+:REL_W];
  wire d4_block_brk = block_brk_reg[d4_last_ptr[IDX_W-1:0]];
  wire [REL_W-1:0] d4_rel = d4_last_hw - {d4_block_base, 4'b0000};
  wire [SPAN_W-1:0] d4_last_span = d4_span_lanes[d4_last_lane*SPAN_W+:SPAN_W];
  wire [REL_W:0] d4_rel_end = {1'b0, d4_rel} + {{(REL_W + 1 - SPAN_W) {1'b0}}, d4_last_span};
  wire [OVER_W-1:0] d4_over = d4_rel_end[OVER_W-1:0] - d4_block_end[OVER_W-1:0];
  wire d4_reaches_end = d4_rel_end >= {1'b0, d4_block_end};
  wire d4_past_end = d4_rel_end > {1'b0, d4_block_end};

  // U4 does the same for every lane, then picks the last one
  reg [LANES-1:0] u4_brk_lanes;
  reg [LANES-1:0] u4_reaches_lanes;
  reg [LANES-1:0] u4_past_lanes;
  reg [LANES*OVER_W-1:0] u4_over_lanes;
  reg [BASE_W-1:0] lane_base;
  reg [REL_W-1:0] lane_end;
  reg [REL_W-1:0] lane_rel;
  reg [REL_W:0] lane_rel_end;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_base = block_start_reg[u4_ptr[i*PTR_W+:IDX_W]*VA_W+BASE_LSB+:BASE_W];
      lane_end = block_end_reg[u4_ptr[i*PTR_W+:IDX_W]*REL_W+:REL_W];
      u4_brk_lanes[i] = block_brk_reg[u4_ptr[i*PTR_W+:IDX_W]];
      lane_rel = u4_pc[i*VA_W+REL_PC_LSB+:REL_W] - {lane_base, 4'b0000};
      lane_rel_end = {1'b0, lane_rel} +
          {{(REL_W + 1 - SPAN_W) {1'b0}}, u4_span_lanes[i*SPAN_W+:SPAN_W]};
      u4_over_lanes[i*OVER_W+:OVER_W] = lane_rel_end[OVER_W-1:0] - lane_end[OVER_W-1:0];
      u4_reaches_lanes[i] = lane_rel_end >= {1'b0, lane_end};
      u4_past_lanes[i] = lane_rel_end > {1'b0, lane_end};
    end
  end

  wire u4_block_brk = u4_brk_lanes[u4_last_lane];
  wire [OVER_W-1:0] u4_over = u4_over_lanes[u4_last_lane*OVER_W+:OVER_W];
  wire u4_reaches_end = u4_reaches_lanes[u4_last_lane];
  wire u4_past_end = u4_past_lanes[u4_last_lane];

  wire last_block_brk = dec_write ? d4_block_brk : u4_block_brk;
  wire last_reaches_end = dec_write ? d4_reaches_end : u4_reaches_end;
  wire last_past_end = dec_write ? d4_past_end : u4_past_end;
  wire [OVER_W-1:0] last_over = dec_write ? d4_over : u4_over;

  // The squash point as seen by the expectation, one cycle after the squash
  wire [BASE_W-1:0] cut_block_base = block_start_reg[cut_ptr_reg[IDX_W-1:0]*VA_W+BASE_LSB+:BASE_W];
  wire [REL_W-1:0] expect_rel = expect_pc_reg[REL_PC_LSB+REL_W-1:REL_PC_LSB] -
      {cut_block_base, 4'b0000};
  // A finished block can lie a whole queue behind the squash point when the
  // FTQ is full, so the compare uses the live block after it
  wire expect_past_cut = expect_done_reg ? br_ptr_older(
      cut_ptr_reg, following_ptr_reg
  ) : br_squashed(
      expect_ptr_reg, expect_rel, cut_ptr_reg, cut_rel_reg, cut_keep_reg
  );

  always @* begin
    expect_done_next  = expect_done_reg;
    expect_brk_next   = expect_brk_reg;
    expect_cti_next   = expect_cti_reg;
    expect_over_next  = expect_over_reg;
    expect_ptr_next   = expect_ptr_reg;
    expect_pc_next    = expect_pc_reg;

    if (wr_count != {WR_COUNT_W{1'b0}}) begin
      expect_ptr_next = last_ptr;
      expect_brk_next = last_block_brk;
      expect_cti_next = last_cti;
      if (!last_end) begin
        expect_done_next = 1'b0;
        expect_over_next = {OVER_W{1'b0}};
        expect_pc_next   = resume_pc;
      end else begin
        expect_done_next = last_reaches_end;
        expect_over_next = last_past_end ? last_over : {OVER_W{1'b0}};
        expect_pc_next = resume_pc;
      end
    end

    // After a front-end squash the next micro-op is either still the one
    // expected, or the first of the block after N
    if (cut_valid_reg && expect_past_cut) begin
      expect_done_next = 1'b1;
      expect_brk_next  = 1'b1;
      expect_over_next = {OVER_W{1'b0}};
      expect_ptr_next  = cut_ptr_reg;
    end

    if (sq_valid && sq_backend) begin
      expect_done_next  = 1'b0;
      expect_brk_next   = 1'b0;
      expect_over_next  = {OVER_W{1'b0}};
      expect_ptr_next   = br_ptr_inc(sq_ptr);
      expect_pc_next    = sq_target;
    end
  end

  // Out of reset the first block is FTQ entry 0, expected at its start
  always @(posedge clk) begin
    if (rst) begin
      expect_done_reg   <= 1'b1;
      expect_brk_reg    <= 1'b1;
      expect_cti_reg    <= 1'b0;
      expect_over_reg   <= {OVER_W{1'b0}};
      expect_ptr_reg    <= {1'b1, LAST_IDX};
      following_ptr_reg <= {PTR_W{1'b0}};
      skip_ptr_reg      <= {{(PTR_W - 1) {1'b0}}, 1'b1};
      far_valid_reg     <= 1'b0;
    end else begin
      expect_done_reg   <= expect_done_next;
      expect_brk_reg    <= expect_brk_next;
      expect_cti_reg    <= expect_cti_next;
      expect_over_reg   <= expect_over_next;
      expect_ptr_reg    <= expect_ptr_next;
      following_ptr_reg <= following_ptr_next;
      skip_ptr_reg      <= br_ptr_inc(following_ptr_next);
      far_valid_reg     <= (wr_count == {WR_COUNT_W{1'b0}}) && !cut_valid_reg && !sq_valid;
    end
  end

  always @(posedge clk) expect_pc_reg <= expect_pc_next;

  assign cnt_uops_dec = dec_write ? d4_count : {WR_COUNT_W{1'b0}};
  assign cnt_uops_uoc = uoc_write ? u4_count : {WR_COUNT_W{1'b0}};
  assign expect_ptr   = expect_ptr_reg;

endmodule
