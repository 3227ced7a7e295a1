// Predictor front: makes one fetch block per cycle for the FTQ.
// P0 holds the PC, looks the block up in the micro-BTB and picks the next PC
// in the same cycle, while the main BTB macros are read. P1 checks the BTB
// result, enqueues the BTB's block and re-steers P0 (one bubble) when the
// micro-BTB guessed a different next PC. Training writes to the BTB wait in a
// small queue and take the macro port when P0 leaves it free.
`include "br_defs.vh"

module br_npc (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire [  `BR_SQSRC_W-1:0] sq_src,
    input wire [     `BR_VA_W-1:0] sq_target,

    input  wire fetch_hold,
    output wire sweep_busy,

    // Block in P0
    output wire                p0_valid,
    output wire [`BR_VA_W-1:0] p0_pc,
    output wire                p0_dropped,
    output wire                p1_valid,
    output wire                p1_offer,
    output wire [`BR_VA_W-1:0] p1_start,

    // Block to the FTQ
    output wire                      enq_valid,
    input  wire                      enq_ready,
    input  wire                      enq_room,
    output wire [      `BR_VA_W-1:0] enq_start,
    output wire [     `BR_REL_W-1:0] enq_end_rel,
    output wire                      enq_br_valid,
    output wire [     `BR_BRT_W-1:0] enq_br_type,
    output wire                      enq_br_rvc,
    output wire                      enq_taken,
    output wire [      `BR_VA_W-1:0] enq_target,
    output wire [`BR_NPC_META_W-1:0] enq_meta,
    output wire [      `BR_VA_W-1:0] p1_ret_pc,
    input  wire [ `BR_FTQ_PTR_W-1:0] tail_ptr,

    // Micro-BTB guess for the P0 block
    output wire [`BR_REL_W-1:0] p0_guess_end_rel,
    output wire                 p0_guess_taken,

    // The block enqueued in the previous cycle, for the fetch side
    output wire                     p2_valid,
    output wire [`BR_FTQ_PTR_W-1:0] p2_ptr,
    output wire [     `BR_VA_W-1:0] p2_start,
    output wire [    `BR_REL_W-1:0] p2_end_rel,
    output wire                     p2_taken,

    input wire bim_taken,
    input wire tage_steal,

    // Return stack top for a return in the P1 block
    input wire                ras_top_valid,
    input wire [`BR_VA_W-1:0] ras_top,

    // Training from commit
    input wire                      tr_valid,
    input wire [      `BR_VA_W-1:0] tr_start,
    input wire                      tr_br_valid,
    input wire [     `BR_OFF_W-1:0] tr_br_off,
    input wire [     `BR_BRT_W-1:0] tr_br_type,
    input wire                      tr_br_rvc,
    input wire                      tr_taken,
    input wire [      `BR_VA_W-1:0] tr_target,
    input wire                      tr_mispred,
    input wire [`BR_NPC_META_W-1:0] tr_meta
);

  localparam [`BR_VA_W-1:0] RESET_VECTOR = 48'h0000_8000_0000;

  // Window arithmetic
  localparam WIN_LO = 5;
  localparam WIN_W = `BR_VA_W - WIN_LO;
  localparam [WIN_W-1:0] WIN_ONE = 1;
  localparam [WIN_W-1:0] WIN_TWO = 2;

  // BTB geometry and entry layout
  localparam BTB_WAYS = 4;
  localparam BTB_WAY_W = 2;
  localparam BTB_BANKS = 4;
  localparam BTB_BANK_W = 2;
  localparam BTB_ROW_W = 8;
  localparam BTB_SET_W = 10;
  localparam BTB_ENTRY_W = 64;
  localparam BTB_TAG_W = 24;
  localparam BTB_REL_W = 5;
  localparam BTB_VALID = 63;
  localparam BTB_TYPE_HI = 62;
  localparam BTB_TYPE_LO = 60;
  localparam BTB_RVC = 59;
  localparam BTB_REL_HI = 58;
  localparam BTB_REL_LO = 54;
  localparam BTB_TGT_HI = 53;
  localparam BTB_TGT_LO = 24;
  localparam BTB_TAG_HI = 23;
  localparam BTB_TAG_LO = 0;

  // Stored targets keep VA[30:1] and take the bits above from the block start
  localparam TGT_W = 30;
  localparam TGT_HI_LO = TGT_W + 1;

  // Micro-BTB
  localparam UBTB_ENTRIES = 64;
  localparam UBTB_IDX_W = 6;
  localparam UBTB_TAG_W = 16;

  // Meta fields
  localparam META_BTB_HIT = 15;
  localparam META_BTB_WAY_HI = 14;
  localparam META_BTB_WAY_LO = 13;
  localparam META_BTB_REL_HI = 12;
  localparam META_BTB_REL_LO = 8;
  localparam META_UBTB_HIT = 7;

  // Training queue
  localparam TRQ_DEPTH = 4;
  localparam TRQ_PTR_W = 2;
  localparam TRQ_CNT_W = 3;
  localparam TRQ_WAIT_W = 3;
  localparam [TRQ_WAIT_W-1:0] TRQ_MAX_WAIT = 3'd7;
  localparam TRQ_ENTRY_W = BTB_WAY_W + BTB_SET_W + BTB_ENTRY_W;

  localparam VICTIM_LFSR_W = 4;

  // Each hash reads only some of the address bits.
  /* verilator lint_off UNUSEDSIGNAL */

  // BTB set: window bits folded with higher bits and the start halfword
  function [BTB_SET_W-1:0] btb_set;
    input [`BR_VA_W-1:0] pc;
    begin
      btb_set = pc[14:5] ^ pc[24:15] ^ {6'b0, pc[4:1]};
    end
  endfunction

  // BTB tag: start halfword and a fold of the bits above the set
  function [BTB_TAG_W-1:0] btb_tag;
    input [`BR_VA_W-1:0] pc;
    begin
      btb_tag = {pc[4:1], pc[34:15] ^ {7'b0, pc[47:35]}};
    end
  endfunction

  function [UBTB_TAG_W-1:0] ubtb_tag;
    input [`BR_VA_W-1:0] pc;
    begin
      ubtb_tag = pc[16:1] ^ pc[32:17] ^ {1'b0, pc[47:33]};
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // The squash point only matters to units that hold blocks, and bit 0 of a
  // target and meta bits 6:0 carry nothing here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, sq_ptr, sq_rel, sq_keep, sq_backend, sq_src, tr_target[0], tr_meta[6:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // P0: PC and micro-BTB next PC

  reg [`BR_VA_W-1:0] pc_reg;
  reg [`BR_VA_W-1:0] pc_next;

  wire [WIN_W-1:0] p0_win = pc_reg[`BR_VA_W-1:WIN_LO];
  wire [WIN_W-1:0] p0_win_plus1 = p0_win + WIN_ONE;
  wire [WIN_W-1:0] p0_win_plus2 = p0_win + WIN_TWO;

  wire ubtb_hit;
  wire [`BR_REL_W-1:0] ubtb_end_rel;
  wire [`BR_BRT_W-1:0] ubtb_type;
  wire ubtb_ctr_taken;
  wire [TGT_W-1:0] ubtb_target;

  wire ubtb_taken = (ubtb_type != `BR_BRT_COND) || ubtb_ctr_taken;

  reg [WIN_W-1:0] ubtb_end_win;

  always @(*) begin
    case (ubtb_end_rel[5:4])
      2'd0: ubtb_end_win = p0_win;
      2'd1: ubtb_end_win = p0_win_plus1;
      default: ubtb_end_win = p0_win_plus2;
    endcase
  end

  reg [`BR_VA_W-1:0] ubtb_next;

  always @(*) begin
    if (!ubtb_hit) ubtb_next = {p0_win_plus2, {WIN_LO{1'b0}}};
    else if (ubtb_taken) ubtb_next = {pc_reg[`BR_VA_W-1:TGT_HI_LO], ubtb_target, 1'b0};
    else ubtb_next = {ubtb_end_win, ubtb_end_rel[3:0], 1'b0};
  end

  // Macro port: P0 read or a queued training write

  reg p1_valid_reg;
  reg p0_valid_reg;
  wire btb_sweep;

  wire trq_nonempty;
  wire trq_full;
  wire [BTB_WAY_W-1:0] trq_head_way;
  wire [BTB_SET_W-1:0] trq_head_set;
  wire [BTB_ENTRY_W-1:0] trq_head_data;
  reg [TRQ_WAIT_W-1:0] trq_wait_reg;
  reg [TRQ_CNT_W-1:0] trq_count_next;
  reg trq_steal_reg;
  wire btb_sweep_ends;

  wire [BTB_SET_W-1:0] p0_set = btb_set(pc_reg);

  wire predict_on = !rst && !btb_sweep;
  wire predict_on_next = !rst && (!btb_sweep || btb_sweep_ends);
  wire p0_read = p0_valid_reg && !rst;

  // A training write shares a cycle with the P0 read when the banks differ.
  // Because p0_valid is decided a cycle ahead, a write that must go takes
  // the whole port in the next cycle instead: one that has waited too long,
  // or any write while the queue will be full, so that no training is lost.
  // The late write gives way to the first read after a squash.
  wire bank_conflict = p0_read && (trq_head_set[BTB_BANK_W-1:0] == p0_set[BTB_BANK_W-1:0]);
  wire btb_wr_en = predict_on && trq_nonempty && (trq_steal_reg || !bank_conflict);
  wire trq_late = trq_nonempty && (trq_wait_reg == TRQ_MAX_WAIT) && !btb_wr_en;
  wire trq_steal_next = predict_on_next &&
      ((trq_late && !sq_valid) || (trq_count_next == TRQ_DEPTH[TRQ_CNT_W-1:0]));
  wire btb_rd_en = p0_read;

  // P1: BTB check

  reg p1_fresh_reg;
  reg [`BR_VA_W-1:0] p1_pc_reg;
  reg p1_ubtb_hit_reg;
  reg [`BR_REL_W-1:0] p1_ubtb_end_rel_reg;
  reg p1_ubtb_ctr_taken_reg;

  wire [BTB_WAYS*BTB_ENTRY_W-1:0] btb_rd_data;

  wire [WIN_W-1:0] p1_win = p1_pc_reg[`BR_VA_W-1:WIN_LO];
  wire [WIN_W-1:0] p1_win_plus1 = p1_win + WIN_ONE;
  wire [WIN_W-1:0] p1_win_plus2 = p1_win + WIN_TWO;
  // The P1 tag is hashed in P0, which keeps the hash off the way compare
  reg [BTB_TAG_W-1:0] p1_tag_reg;

  // Way match, lowest way first
  reg [BTB_WAYS-1:0] way_valid;
  reg [BTB_WAYS-1:0] way_match;
  integer way;

  always @(*) begin
    for (way = 0; way < BTB_WAYS; way = way + 1) begin
      way_valid[way] = btb_rd_data[way*BTB_ENTRY_W+BTB_VALID];
      way_match[way] = way_valid[way] &&
          (btb_rd_data[way*BTB_ENTRY_W+BTB_TAG_LO+:BTB_TAG_W] == p1_tag_reg);
    end
  end

  reg [BTB_WAY_W-1:0] hit_way;
  reg [BTB_WAY_W-1:0] free_way;
  reg                 free_found;

  always @(*) begin
    hit_way = {BTB_WAY_W{1'b0}};
    free_way = {BTB_WAY_W{1'b0}};
    free_found = 1'b0;
    for (way = BTB_WAYS - 1; way >= 0; way = way - 1) begin
      if (way_match[way]) hit_way = way[BTB_WAY_W-1:0];
      if (!way_valid[way]) begin
        free_way   = way[BTB_WAY_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  reg [VICTIM_LFSR_W-1:0] victim_lfsr_reg;

  // Each way's end and direction are worked out beside the tag compare, so
  // that the hit only selects them: the bypass descriptor carries the block
  // end to D1 in this cycle.
  reg [BTB_WAYS-1:0] way_first;
  reg way_lower;
  reg [BTB_ENTRY_W-1:0] way_entry;
  reg [`BR_REL_W-1:0] way_end_rel;
  reg way_dir;
  reg [BTB_ENTRY_W-1:0] hit_entry;
  reg [`BR_REL_W-1:0] hit_end_rel;
  reg hit_taken;

  always @(*) begin
    hit_entry   = {BTB_ENTRY_W{1'b0}};
    hit_end_rel = {`BR_REL_W{1'b0}};
    hit_taken   = 1'b0;
    way_lower   = 1'b0;
    for (way = 0; way < BTB_WAYS; way = way + 1) begin
      way_first[way] = way_match[way] && !way_lower;
      way_lower = way_lower || way_match[way];
      way_entry = btb_rd_data[way*BTB_ENTRY_W+:BTB_ENTRY_W];
      way_end_rel = {1'b0, way_entry[BTB_REL_HI:BTB_REL_LO]} + (way_entry[BTB_RVC] ? 6'd1 : 6'd2);
      // Fast direction: the micro-BTB counter when it holds the same branch
      way_dir = (p1_ubtb_hit_reg && (p1_ubtb_end_rel_reg == way_end_rel)) ?
          p1_ubtb_ctr_taken_reg : bim_taken;
      if (way_first[way]) begin
        hit_entry   = hit_entry | way_entry;
        hit_end_rel = hit_end_rel | way_end_rel;
        hit_taken   = hit_taken | ((way_entry[BTB_TYPE_HI:BTB_TYPE_LO] != `BR_BRT_COND) || way_dir);
      end
    end
  end

  wire now_hit = |way_match;
  wire [BTB_WAY_W-1:0] now_way = now_hit ? hit_way :
      (free_found ? free_way : victim_lfsr_reg[BTB_WAY_W-1:0]);
  wire [BTB_REL_W-1:0] now_rel = hit_entry[BTB_REL_HI:BTB_REL_LO];
  wire now_rvc = hit_entry[BTB_RVC];
  wire [`BR_BRT_W-1:0] now_type = hit_entry[BTB_TYPE_HI:BTB_TYPE_LO];
  wire [TGT_W-1:0] now_target = hit_entry[BTB_TGT_HI:BTB_TGT_LO];
  wire [`BR_REL_W-1:0] now_end_rel = now_hit ? hit_end_rel : `BR_REL_SIZE_END;
  wire now_taken = hit_taken;

  // The macro output is only good in the first P1 cycle, so keep the result
  // in case the block stalls there.
  reg held_hit_reg;
  reg [BTB_WAY_W-1:0] held_way_reg;
  reg [BTB_REL_W-1:0] held_rel_reg;
  reg held_rvc_reg;
  reg [`BR_BRT_W-1:0] held_type_reg;
  reg [TGT_W-1:0] held_target_reg;
  reg held_taken_reg;
  reg [`BR_REL_W-1:0] held_end_rel_reg;

  always @(posedge clk) begin
    if (p1_fresh_reg) begin
      held_hit_reg    <= now_hit;
      held_way_reg    <= now_way;
      held_rel_reg    <= now_rel;
      held_rvc_reg    <= now_rvc;
      held_type_reg   <= now_type;
      held_target_reg <= now_target;
      held_taken_reg  <= now_taken;
      held_end_rel_reg <= now_end_rel;
    end
  end

  wire p1_hit = p1_fresh_reg ? now_hit : held_hit_reg;
  wire [BTB_WAY_W-1:0] p1_way = p1_fresh_reg ? now_way : held_way_reg;
  wire [BTB_REL_W-1:0] p1_rel = p1_fresh_reg ? now_rel : held_rel_reg;
  wire p1_rvc = p1_fresh_reg ? now_rvc : held_rvc_reg;
  wire [`BR_BRT_W-1:0] p1_type = p1_fresh_reg ? now_type : held_type_reg;
  wire [TGT_W-1:0] p1_target_lo = p1_fresh_reg ? now_target : held_target_reg;
  wire p1_taken = p1_fresh_reg ? now_taken : held_taken_reg;

  // Block and next PC from the BTB's view
  wire [`BR_REL_W-1:0] p1_end_rel = p1_fresh_reg ? now_end_rel : held_end_rel_reg;
  wire p1_return = (p1_type == `BR_BRT_RET) && ras_top_valid;
  wire [`BR_VA_W-1:0] p1_btb_target = {p1_pc_reg[`BR_VA_W-1:TGT_HI_LO], p1_target_lo, 1'b0};
  wire [`BR_VA_W-1:0] p1_target = p1_return ? ras_top : p1_btb_target;

  reg [WIN_W-1:0] p1_end_win;

  always @(*) begin
    case (p1_end_rel[5:4])
      2'd0: p1_end_win = p1_win;
      2'd1: p1_end_win = p1_win_plus1;
      default: p1_end_win = p1_win_plus2;
    endcase
  end

  wire [`BR_VA_W-1:0] p1_fall = {p1_end_win, p1_end_rel[3:0], 1'b0};
  wire [`BR_VA_W-1:0] p1_next = p1_taken ? p1_target : p1_fall;

  // P0 always predicts P1's successor, so a different PC means the
  // micro-BTB was wrong.
  // Each candidate is compared on its own, so that the return stack top,
  // which comes from registers, stays off the BTB's path to the re-steer.
  wire p1_miss_btb = p1_btb_target != pc_reg;
  wire p1_miss_ras = ras_top != pc_reg;
  wire p1_miss_fall = p1_fall != pc_reg;
  wire p1_miss_taken = p1_return ? p1_miss_ras : p1_miss_btb;
  wire p1_resteer = p1_valid_reg && (p1_taken ? p1_miss_taken : p1_miss_fall);

  // Stage control. p0_valid, the BTB read enable, comes straight from a
  // flop. We decide it a cycle ahead from inputs that are flops in their own
  // units: fetch_hold and tage_steal announce the next cycle, and enq_room
  // says the FTQ can take a block in the next cycle. A P0 block that the
  // re-steer or a squash kills is offered and then not enqueued.
  wire p0_advance = p0_read && !sq_valid && !p1_resteer;

  // br_ind and br_tage must not wait for the BTB check, so they see P0 and
  // P1 from flops. p0_dropped says in the next cycle that the re-steer killed
  // the P0 block. p1_offer is enq_valid before the squash, which they apply
  // themselves. The flush hold and the steal act on the offer in the same
  // cycle as on P0, so a block in P1 is never overwritten.
  reg p0_dropped_reg;
  reg p1_offer_reg;

  // p0_valid, enq_valid and sweep_busy have no reset gate behind their flops,
  // which would give the reset port a path into the next unit that can never
  // meet its budget. The reset loads the flops at its first edge, so only the
  // first reset cycle can show an old value, and the consumers are in reset
  // then too.
  assign p0_valid = p0_valid_reg;
  assign p0_pc = pc_reg;
  assign p0_dropped = p0_dropped_reg;
  assign p1_valid = p1_valid_reg;
  assign p1_offer = p1_offer_reg;

  assign enq_valid = p1_offer_reg && !sq_valid;
  // The P2 copy still ignores a block offered in the first reset cycle
  wire enq_fire = enq_valid && enq_ready && !rst;

  // P1 counts as busy in the next cycle whenever P0 reads now, even if the
  // re-steer then kills the block, which keeps the BTB compare off this flop.
  wire p1_busy_next = !sq_valid && (p0_read || (p1_valid_reg && !enq_fire));

  // A squash cancels the TAGE steal and a late training write, so that the
  // new path reads in the next cycle. br_tage drops its steal on the same
  // squash, and its reset sweep ends together with ours.
  wire steal_next = tage_steal && !sq_valid;
  wire p0_valid_next = predict_on_next && !fetch_hold && !steal_next && !trq_steal_next &&
      (!p1_busy_next || enq_room);

  always @(*) begin
    pc_next = pc_reg;
    if (sq_valid) pc_next = sq_target;
    else if (p1_resteer) pc_next = p1_next;
    else if (p0_read) pc_next = ubtb_next;
  end

  reg p1_valid_next;

  always @(*) begin
    p1_valid_next = p1_valid_reg;
    if (sq_valid) p1_valid_next = 1'b0;
    else if (p0_advance) p1_valid_next = 1'b1;
    else if (enq_fire) p1_valid_next = 1'b0;
  end

  always @(posedge clk) begin
    if (rst) begin
      pc_reg          <= RESET_VECTOR;
      p0_valid_reg    <= 1'b0;
      p1_valid_reg    <= 1'b0;
      p1_fresh_reg    <= 1'b0;
      trq_steal_reg   <= 1'b0;
      p0_dropped_reg  <= 1'b0;
      p1_offer_reg    <= 1'b0;
      victim_lfsr_reg <= {{(VICTIM_LFSR_W - 1) {1'b0}}, 1'b1};
    end else begin
      pc_reg <= pc_next;
      p0_valid_reg <= p0_valid_next;
      p1_valid_reg <= p1_valid_next;
      p0_dropped_reg <= p0_read && p1_resteer;
      p1_offer_reg <= p1_valid_next && !fetch_hold && !steal_next;
      p1_fresh_reg <= p0_read;
      trq_steal_reg <= trq_steal_next;
      victim_lfsr_reg <= {
        victim_lfsr_reg[VICTIM_LFSR_W-2:0],
        victim_lfsr_reg[VICTIM_LFSR_W-1] ^ victim_lfsr_reg[VICTIM_LFSR_W-2]
      };
    end
  end

  // A second copy of the P1 start feeds the P2 register and br_tage, which
  // keeps their load off the start on the BTB check's paths
  reg [`BR_VA_W-1:0] p1_start_reg;

  always @(posedge clk) begin
    if (p0_read) begin
      p1_pc_reg             <= pc_reg;
      p1_start_reg          <= pc_reg;
      p1_tag_reg            <= btb_tag(pc_reg);
      p1_ubtb_hit_reg       <= ubtb_hit;
      p1_ubtb_end_rel_reg   <= ubtb_end_rel;
      p1_ubtb_ctr_taken_reg <= ubtb_ctr_taken;
    end
  end

  // Enqueue
  assign enq_start = p1_pc_reg;
  assign enq_end_rel = p1_end_rel;
  assign enq_br_valid = p1_hit;
  assign enq_br_type = p1_hit ? p1_type : `BR_BRT_NONE;
  assign enq_br_rvc = p1_hit && p1_rvc;
  assign enq_taken = p1_taken;
  assign enq_target = p1_hit ? p1_target : {`BR_VA_W{1'b0}};

  reg [`BR_NPC_META_W-1:0] meta;

  always @(*) begin
    meta = {`BR_NPC_META_W{1'b0}};
    meta[META_BTB_HIT] = p1_hit;
    meta[META_BTB_WAY_HI:META_BTB_WAY_LO] = p1_way;
    meta[META_BTB_REL_HI:META_BTB_REL_LO] = p1_hit ? p1_rel : {BTB_REL_W{1'b0}};
    meta[META_UBTB_HIT] = p1_ubtb_hit_reg;
  end

  assign enq_meta = meta;
  assign p1_start = p1_start_reg;
  assign p1_ret_pc = p1_fall;

  assign p0_guess_end_rel = ubtb_hit ? ubtb_end_rel : `BR_REL_SIZE_END;
  assign p0_guess_taken = ubtb_hit && ubtb_taken;

  // P2: the enqueued block again from flops. The fetch side takes the P1
  // result only from here, never from the BTB output in its own cycle.
  reg p2_valid_reg;
  reg [`BR_FTQ_PTR_W-1:0] p2_ptr_reg;
  reg [`BR_VA_W-1:0] p2_start_reg;
  reg [`BR_REL_W-1:0] p2_end_rel_reg;
  reg p2_taken_reg;

  always @(posedge clk) begin
    if (rst) p2_valid_reg <= 1'b0;
    else p2_valid_reg <= enq_fire;
  end

  always @(posedge clk) begin
    if (enq_fire) begin
      p2_ptr_reg     <= tail_ptr;
      p2_start_reg   <= p1_start_reg;
      p2_end_rel_reg <= enq_end_rel;
      p2_taken_reg   <= enq_taken;
    end
  end

  assign p2_valid   = p2_valid_reg;
  assign p2_ptr     = p2_ptr_reg;
  assign p2_start   = p2_start_reg;
  assign p2_end_rel = p2_end_rel_reg;
  assign p2_taken   = p2_taken_reg;

  // Training

  wire tr_meta_btb_hit = tr_meta[META_BTB_HIT];
  wire tr_meta_ubtb_hit = tr_meta[META_UBTB_HIT];
  wire [BTB_WAY_W-1:0] tr_meta_btb_way = tr_meta[META_BTB_WAY_HI:META_BTB_WAY_LO];
  wire [BTB_REL_W-1:0] tr_meta_btb_rel = tr_meta[META_BTB_REL_HI:META_BTB_REL_LO];

  // Branch position relative to the start window base
  wire [BTB_REL_W-1:0] tr_rel = {tr_br_off[4] ^ tr_start[5], tr_br_off[3:0]};
  wire [BTB_REL_W-1:0] tr_start_rel = {1'b0, tr_start[4:1]};
  wire [`BR_REL_W-1:0] tr_end_rel = {1'b0, tr_rel} + (tr_br_rvc ? 6'd1 : 6'd2);

  wire tr_branch = tr_br_valid && (tr_br_type != `BR_BRT_NONE) && (tr_rel >= tr_start_rel);
  wire tr_fits = tr_target[`BR_VA_W-1:TGT_HI_LO] == tr_start[`BR_VA_W-1:TGT_HI_LO];
  wire tr_alloc = tr_branch && tr_taken && tr_fits;
  wire tr_stale = !tr_br_valid && !tr_mispred;

  // A hit on the same branch needs a write only after a mispredict
  wire tr_btb_same = tr_meta_btb_hit && (tr_meta_btb_rel == tr_rel);
  wire tr_btb_update = tr_alloc && (!tr_btb_same || tr_mispred);
  wire tr_btb_clear = tr_meta_btb_hit && tr_stale;
  wire trq_push = tr_valid && (tr_btb_update || tr_btb_clear);

  reg [BTB_ENTRY_W-1:0] tr_entry;

  always @(*) begin
    tr_entry = {BTB_ENTRY_W{1'b0}};
    if (tr_alloc) begin
      tr_entry[BTB_VALID] = 1'b1;
      tr_entry[BTB_TYPE_HI:BTB_TYPE_LO] = tr_br_type;
      tr_entry[BTB_RVC] = tr_br_rvc;
      tr_entry[BTB_REL_HI:BTB_REL_LO] = tr_rel;
      tr_entry[BTB_TGT_HI:BTB_TGT_LO] = tr_target[TGT_W:1];
      tr_entry[BTB_TAG_HI:BTB_TAG_LO] = btb_tag(tr_start);
    end
  end

  // Training queue
  reg [TRQ_ENTRY_W-1:0] trq_entry_reg [0:TRQ_DEPTH-1];
  reg [  TRQ_PTR_W-1:0] trq_head_reg;
  reg [  TRQ_PTR_W-1:0] trq_tail_reg;
  reg [  TRQ_CNT_W-1:0] trq_count_reg;
  reg [ TRQ_WAIT_W-1:0] trq_wait_next;

  assign trq_nonempty = trq_count_reg != {TRQ_CNT_W{1'b0}};
  assign trq_full = trq_count_reg == TRQ_DEPTH[TRQ_CNT_W-1:0];

  wire trq_pop = btb_wr_en;
  wire trq_accept = trq_push && (!trq_full || trq_pop);

  // Training that finds the queue full is lost. Only the sweep can keep a
  // full queue from draining. The bound checker counts the drops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire tr_drop = trq_push && !trq_accept;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [TRQ_ENTRY_W-1:0] trq_head = trq_entry_reg[trq_head_reg];

  assign trq_head_way  = trq_head[TRQ_ENTRY_W-1-:BTB_WAY_W];
  assign trq_head_set  = trq_head[BTB_ENTRY_W+:BTB_SET_W];
  assign trq_head_data = trq_head[BTB_ENTRY_W-1:0];

  always @(*) begin
    trq_count_next = trq_count_reg;
    if (trq_accept && !trq_pop) trq_count_next = trq_count_reg + 1'b1;
    if (!trq_accept && trq_pop) trq_count_next = trq_count_reg - 1'b1;

    trq_wait_next = trq_wait_reg;
    if (!trq_nonempty || trq_pop) trq_wait_next = {TRQ_WAIT_W{1'b0}};
    else if (trq_wait_reg != TRQ_MAX_WAIT) trq_wait_next = trq_wait_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      trq_head_reg  <= {TRQ_PTR_W{1'b0}};
      trq_tail_reg  <= {TRQ_PTR_W{1'b0}};
      trq_count_reg <= {TRQ_CNT_W{1'b0}};
      trq_wait_reg  <= {TRQ_WAIT_W{1'b0}};
    end else begin
      if (trq_pop) trq_head_reg <= trq_head_reg + 1'b1;
      if (trq_accept) trq_tail_reg <= trq_tail_reg + 1'b1;
      trq_count_reg <= trq_count_next;
      trq_wait_reg  <= trq_wait_next;
    end
  end

  always @(posedge clk) begin
    if (trq_accept) trq_entry_reg[trq_tail_reg] <= {tr_meta_btb_way, btb_set(tr_start), tr_entry};
  end

  // uBTB training register. The tag hash, the end add and the allocation
  // checks of a training record are done here, a cycle before the uBTB
  // compares and writes, which keeps them off the counter write path.
  reg ubtb_up_valid_reg;
  reg ubtb_up_hit_reg;
  reg [UBTB_TAG_W-1:0] ubtb_up_tag_reg;
  reg ubtb_up_branch_reg;
  reg [`BR_REL_W-1:0] ubtb_up_end_rel_reg;
  reg [`BR_BRT_W-1:0] ubtb_up_type_reg;
  reg ubtb_up_taken_reg;
  reg ubtb_up_alloc_reg;
  reg ubtb_up_stale_reg;
  reg [TGT_W-1:0] ubtb_up_target_reg;

  always @(posedge clk) begin
    if (rst) ubtb_up_valid_reg <= 1'b0;
    else ubtb_up_valid_reg <= tr_valid;
  end

  always @(posedge clk) begin
    if (tr_valid) begin
      ubtb_up_hit_reg <= tr_meta_ubtb_hit;
      ubtb_up_tag_reg <= ubtb_tag(tr_start);
      ubtb_up_branch_reg <= tr_branch;
      ubtb_up_end_rel_reg <= tr_end_rel;
      ubtb_up_type_reg <= tr_br_type;
      ubtb_up_taken_reg <= tr_taken;
      ubtb_up_alloc_reg <= tr_alloc;
      ubtb_up_stale_reg <= tr_stale;
      ubtb_up_target_reg <= tr_target[TGT_W:1];
    end
  end

  // Arrays

  br_ubtb #(
      .ENTRIES(UBTB_ENTRIES),
      .IDX_W  (UBTB_IDX_W),
      .TAG_W  (UBTB_TAG_W),
      .TGT_W  (TGT_W)
  ) u_ubtb (
      .clk         (clk),
      .rst         (rst),
      .lk_tag      (ubtb_tag(pc_reg)),
      .lk_hit      (ubtb_hit),
      .lk_end_rel  (ubtb_end_rel),
      .lk_type     (ubtb_type),
      .lk_ctr_taken(ubtb_ctr_taken),
      .lk_target   (ubtb_target),
      .up_valid    (ubtb_up_valid_reg),
      .up_hit      (ubtb_up_hit_reg),
      .up_tag      (ubtb_up_tag_reg),
      .up_branch   (ubtb_up_branch_reg),
      .up_end_rel  (ubtb_up_end_rel_reg),
      .up_type     (ubtb_up_type_reg),
      .up_taken    (ubtb_up_taken_reg),
      .up_alloc    (ubtb_up_alloc_reg),
      .up_stale    (ubtb_up_stale_reg),
      .up_target   (ubtb_up_target_reg)
  );

  br_btb #(
      .WAYS   (BTB_WAYS),
      .WAY_W  (BTB_WAY_W),
      .BANKS  (BTB_BANKS),
      .BANK_W (BTB_BANK_W),
      .ROW_W  (BTB_ROW_W),
      .SET_W  (BTB_SET_W),
      .ENTRY_W(BTB_ENTRY_W)
  ) u_btb (
      .clk       (clk),
      .rst       (rst),
      .sweep_busy(btb_sweep),
      .sweep_ends(btb_sweep_ends),
      .rd_en     (btb_rd_en),
      .rd_set    (p0_set),
      .rd_data   (btb_rd_data),
      .wr_en     (btb_wr_en),
      .wr_way    (trq_head_way),
      .wr_set    (trq_head_set),
      .wr_data   (trq_head_data)
  );

  assign sweep_busy = btb_sweep;

endmodule
