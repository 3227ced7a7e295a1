// D3 and D4: fusion, cracking and the micro-op output register.
//
// D3 holds one decoded group. Each cycle it pairs fusible neighbours, gives
// every remaining instruction its micro-op count and moves the longest
// prefix that fits in six lanes into D4, so a group of cracked instructions
// takes two cycles and no instruction is split. D4 holds its lanes until
// the queue takes them, and D3 and everything before it wait behind it.
`include "br_defs.vh"

module br_dec_fuse (
    input wire clk,
    input wire rst,

    // Squash, one cycle after the bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire                     sq_brk,
    input wire                     sq_taken,

    // Override that removes nothing here, as a correction of its block follows
    input wire sq_ignore,

    // D2 lanes that a taken override keeps behind a pair head
    input wire [`BR_DEC_WIDTH-1:0] in_keep,

    // Decoded group from D2
    input  wire [              `BR_DEC_WIDTH-1:0] in_valid,
    output wire                                   in_take,
    input  wire [           `BR_DEC_WIDTH*32-1:0] in_insn,
    input  wire [              `BR_DEC_WIDTH-1:0] in_rvc,
    input  wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] in_pc,
    input  wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] in_ptr,
    input  wire [    `BR_DEC_WIDTH*`BR_REL_W-1:0] in_rel,
    input  wire [              `BR_DEC_WIDTH-1:0] in_exc,
    input  wire [  `BR_DEC_WIDTH*`BR_CAUSE_W-1:0] in_cause,
    input  wire [              `BR_DEC_WIDTH-1:0] in_hihalf,
    input  wire [              `BR_DEC_WIDTH-1:0] in_crack,
    input  wire [            `BR_DEC_WIDTH*2-1:0] in_head_kind,
    input  wire [            `BR_DEC_WIDTH*3-1:0] in_tail_kind,
    input  wire [            `BR_DEC_WIDTH*5-1:0] in_rd,
    input  wire [            `BR_DEC_WIDTH*5-1:0] in_rs1,
    input  wire [              `BR_DEC_WIDTH-1:0] in_taken,
    input  wire [              `BR_DEC_WIDTH-1:0] in_entry,
    input  wire [              `BR_DEC_WIDTH-1:0] in_nocache,

    // Windows read before a probe or flush
    input wire nocache_all,

    // D4 output
    output reg  [              `BR_DEC_WIDTH-1:0] d4_valid,
    output reg  [    `BR_DEC_WIDTH*`BR_UOP_W-1:0] d4_uop,
    output reg  [     `BR_DEC_WIDTH*`BR_VA_W-1:0] d4_pc,
    output reg  [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] d4_ptr,
    output reg  [              `BR_DEC_WIDTH-1:0] d4_taken,
    output reg  [              `BR_DEC_WIDTH-1:0] d4_entry,
    output reg  [              `BR_DEC_WIDTH-1:0] d4_nocache,
    input  wire                                   d4_ready,

    // Exception handed to D4: the stream stops behind it
    output wire                     stop_valid,
    output reg  [`BR_FTQ_PTR_W-1:0] stop_ptr,
    output reg  [    `BR_REL_W-1:0] stop_rel,

    // Instruction in D3 or D4 that holds the squash point
    output reg                 late_hit,
    output reg [`BR_REL_W-1:0] late_rel,
    output reg [`BR_REL_W-1:0] late_start,
    output reg [          2:0] late_size,
    output reg [ `BR_VA_W-1:0] late_pc,
    output reg                 late_jump,

    output wire busy
);

  `include "br_func.vh"

  localparam LANES = `BR_DEC_WIDTH;
  localparam PW = `BR_FTQ_PTR_W;
  localparam RW = `BR_REL_W;
  localparam VW = `BR_VA_W;
  localparam UW = `BR_UOP_W;
  localparam CW = `BR_CAUSE_W;

  localparam [1:0] HEAD_LUI = 2'd1;
  localparam [1:0] HEAD_AUIPC = 2'd2;
  localparam [1:0] HEAD_SLLI32 = 2'd3;
  localparam [2:0] TAIL_ADDI = 3'd1;
  localparam [2:0] TAIL_ADDIW = 3'd2;
  localparam [2:0] TAIL_JALR = 3'd3;
  localparam [2:0] TAIL_SRLI32 = 3'd4;

  // D3 register
  reg [LANES-1:0] g_valid;
  reg [LANES-1:0] g_valid_next;
  reg [     31:0] g_insn       [0:LANES-1];
  reg [LANES-1:0] g_rvc;
  reg [   VW-1:0] g_pc         [0:LANES-1];
  reg [   PW-1:0] g_ptr        [0:LANES-1];
  reg [   RW-1:0] g_rel        [0:LANES-1];
  reg [LANES-1:0] g_exc;
  reg [   CW-1:0] g_cause      [0:LANES-1];
  reg [LANES-1:0] g_hihalf;
  reg [LANES-1:0] g_crack;
  reg [      1:0] g_head_kind  [0:LANES-1];
  reg [      2:0] g_tail_kind  [0:LANES-1];
  reg [LANES-1:0] g_rd_match;
  reg [LANES-1:0] g_link;
  reg [LANES-1:0] g_rd_zero;
  reg [LANES-1:0] g_taken;
  reg [LANES-1:0] g_entry;
  reg [LANES-1:0] g_nocache;
  reg [LANES-1:0] g_adjacent;

  // Rel of each output lane, kept for the squash compare
  reg [   RW-1:0] d4_rel       [0:LANES-1];

  // Stream stopped behind a delivered exception
  reg             halt_reg;
  reg             halt_next;
  reg [   PW-1:0] halt_ptr_reg;
  reg [   RW-1:0] halt_rel_reg;

  assign busy = |g_valid;

  // Output stage flow
  wire                d4_hold = (|d4_valid) && !d4_ready;
  wire                d4_load = !d4_hold && !sq_valid;

  // Nothing after an exception in the group is delivered
  reg     [LANES-1:0] live;
  reg                 exc_before;
  integer             i;
  always @(*) begin
    exc_before = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      live[i] = g_valid[i] && !exc_before;
      if (g_valid[i] && g_exc[i]) exc_before = 1'b1;
    end
  end

  // Fused pairs
  reg     [LANES-1:0] pair;
  reg     [      2:0] pair_kind[0:LANES-1];
  reg                 same_reg;
  integer             k;
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      pair[k]      = 1'b0;
      pair_kind[k] = `BR_FKIND_NONE;
      same_reg     = 1'b0;
      if (k < LANES - 1) begin
        same_reg = g_rd_match[k] && g_link[k];
        case (g_head_kind[k])
          HEAD_LUI: begin
            if ((g_tail_kind[k+1] == TAIL_ADDI) && same_reg) pair_kind[k] = `BR_FKIND_LUI_ADDI;
            else if ((g_tail_kind[k+1] == TAIL_ADDIW) && same_reg)
              pair_kind[k] = `BR_FKIND_LUI_ADDIW;
          end
          HEAD_AUIPC: begin
            if ((g_tail_kind[k+1] == TAIL_ADDI) && same_reg) pair_kind[k] = `BR_FKIND_AUIPC_ADDI;
            else if ((g_tail_kind[k+1] == TAIL_JALR) && same_reg)
              pair_kind[k] = `BR_FKIND_AUIPC_JALR;
            else if ((g_tail_kind[k+1] == TAIL_JALR) && g_rd_zero[k+1] && g_link[k])
              pair_kind[k] = `BR_FKIND_AUIPC_JR;
          end
          HEAD_SLLI32: begin
            if ((g_tail_kind[k+1] == TAIL_SRLI32) && same_reg) pair_kind[k] = `BR_FKIND_ZEXT_W;
          end
          default: pair_kind[k] = `BR_FKIND_NONE;
        endcase

        pair[k] = live[k] && live[k+1] && !g_exc[k] && !g_exc[k+1] &&
            (pair_kind[k] != `BR_FKIND_NONE) && g_adjacent[k];
      end
    end
  end

  // Micro-op counts and the prefix that fits. Each lane's first slot is
  // kept one-hot and saturates at LANES + 1, so the prefix is a chain of
  // small shifts rather than adders.
  localparam SLOTS = LANES + 2;
  reg [LANES-1:0] is_tail;
  reg [      1:0] cnt     [0:LANES-1];
  reg [SLOTS-1:0] slot    [  0:LANES];
  reg [LANES-1:0] take;
  always @(*) begin
    slot[0] = {{(SLOTS - 1) {1'b0}}, 1'b1};
    for (k = 0; k < LANES; k = k + 1) begin
      is_tail[k] = (k > 0) ? pair[(k+LANES-1)%LANES] : 1'b0;
      if (!live[k] || is_tail[k]) cnt[k] = 2'd0;
      else if (pair[k] || g_exc[k] || !g_crack[k]) cnt[k] = 2'd1;
      else cnt[k] = 2'd2;
      case (cnt[k])
        2'd1: slot[k+1] = {slot[k][SLOTS-1] | slot[k][SLOTS-2], slot[k][SLOTS-3:0], 1'b0};
        2'd2: slot[k+1] = {|slot[k][SLOTS-1:SLOTS-3], slot[k][SLOTS-4:0], 2'b0};
        default: slot[k+1] = slot[k];
      endcase
      take[k] = live[k] && !slot[k+1][SLOTS-1];
    end
  end

  // Micro-ops of each instruction, first and second part
  reg [UW-1:0] src_uop[0:2*LANES-1];
  reg [LANES-1:0] src_taken;
  reg [LANES-1:0] src_nocache;
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      src_uop[2*k] = {UW{1'b0}};
      src_uop[2*k][`BR_UOP_INSN] = g_insn[k];
      src_uop[2*k][`BR_UOP_RVC] = g_rvc[k];
      src_uop[2*k][`BR_UOP_LAST] = 1'b1;
      if (g_exc[k]) begin
        src_uop[2*k][`BR_UOP_KIND]   = `BR_KIND_EXC;
        src_uop[2*k][`BR_UOP_CAUSE]  = g_cause[k];
        src_uop[2*k][`BR_UOP_HIHALF] = g_hihalf[k];
      end else if (pair[k]) begin
        src_uop[2*k][`BR_UOP_KIND]  = `BR_KIND_FUSED;
        src_uop[2*k][`BR_UOP_FKIND] = pair_kind[k];
        src_uop[2*k][`BR_UOP_FIMM]  = g_insn[(k+1)%LANES][31:20];
        src_uop[2*k][`BR_UOP_BRVC]  = g_rvc[(k+1)%LANES];
      end else if (g_crack[k]) begin
        src_uop[2*k][`BR_UOP_KIND] = `BR_KIND_CRACK;
        src_uop[2*k][`BR_UOP_LAST] = 1'b0;
      end else begin
        src_uop[2*k][`BR_UOP_KIND] = `BR_KIND_SINGLE;
      end

      src_uop[2*k+1] = src_uop[2*k];
      src_uop[2*k+1][`BR_UOP_PART] = 2'd1;
      src_uop[2*k+1][`BR_UOP_LAST] = 1'b1;

      // The taken end of a fused pair sits on its second instruction
      src_taken[k] = g_taken[k] || (pair[k] && g_taken[(k+1)%LANES]);
      src_nocache[k] = g_nocache[k] || (pair[k] && g_nocache[(k+1)%LANES]);
    end
  end

  integer l;

  // Lane assembly: output lane l takes the instruction whose first slot is
  // l, or the second part of a cracked one whose first slot is l - 1
  reg [LANES-1:0] pick_first[0:LANES-1];
  reg [LANES-1:0] pick_second[0:LANES-1];
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      for (k = 0; k < LANES; k = k + 1) begin
        pick_first[l][k]  = take[k] && (cnt[k] != 2'd0) && slot[k][l];
        pick_second[l][k] = take[k] && (cnt[k] == 2'd2) && (l > 0) && slot[k][(l+SLOTS-1)%SLOTS];
      end
    end
  end

  reg [LANES-1:0] lane_valid;
  reg [   UW-1:0] lane_uop     [0:LANES-1];
  reg [   VW-1:0] lane_pc      [0:LANES-1];
  reg [   PW-1:0] lane_ptr     [0:LANES-1];
  reg [   RW-1:0] lane_rel     [0:LANES-1];
  reg [LANES-1:0] lane_taken;
  reg [LANES-1:0] lane_entry;
  reg [LANES-1:0] lane_nocache;
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      lane_valid[l]   = |(pick_first[l] | pick_second[l]);
      lane_uop[l]     = {UW{1'b0}};
      lane_pc[l]      = {VW{1'b0}};
      lane_ptr[l]     = {PW{1'b0}};
      lane_rel[l]     = {RW{1'b0}};
      lane_taken[l]   = 1'b0;
      lane_entry[l]   = 1'b0;
      lane_nocache[l] = 1'b0;
      for (k = 0; k < LANES; k = k + 1) begin
        if (pick_first[l][k] || pick_second[l][k]) begin
          lane_pc[l]      = lane_pc[l] | g_pc[k];
          lane_ptr[l]     = lane_ptr[l] | g_ptr[k];
          lane_rel[l]     = lane_rel[l] | g_rel[k];
          lane_nocache[l] = lane_nocache[l] | src_nocache[k];
        end
        if (pick_first[l][k]) begin
          lane_uop[l]   = lane_uop[l] | src_uop[2*k];
          lane_taken[l] = lane_taken[l] | (src_taken[k] && (!g_crack[k] || pair[k]));
          lane_entry[l] = lane_entry[l] | g_entry[k];
        end
        if (pick_second[l][k]) begin
          lane_uop[l]   = lane_uop[l] | src_uop[2*k+1];
          lane_taken[l] = lane_taken[l] | src_taken[k];
        end
      end
    end
  end

  // Exception taken into D4 this cycle
  reg exc_taken;
  always @(*) begin
    exc_taken = 1'b0;
    stop_ptr  = {PW{1'b0}};
    stop_rel  = {RW{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (take[k] && g_exc[k]) begin
        exc_taken = 1'b1;
        stop_ptr  = g_ptr[k];
        stop_rel  = g_rel[k];
      end
    end
  end
  assign stop_valid = d4_load && exc_taken;

  // Instruction that holds the halfword a taken override keeps last. When
  // it may head a fused pair, the override also keeps the instruction right
  // behind it, so the two still fuse, and that one is checked instead. A
  // fused pair in D4 is one lane, named by its second instruction. An
  // exception holds no instruction to check.
  function is_jump;
    input [6:0] opcode;
    begin
      is_jump = (opcode == 7'b1100011) || (opcode == 7'b1101111) || (opcode == 7'b1100111);
    end
  endfunction

  wire             ov_keep = sq_valid && !sq_backend && sq_brk && sq_taken && sq_keep;

  reg  [LANES-1:0] g_cover;
  reg  [LANES-1:0] g_keep;
  reg  [      2:0] hold_size;
  reg  [      2:0] first_size;
  reg  [   RW-1:0] hold_name;
  reg              hold_jump;
  reg  [      6:0] hold_end;
  reg              hold_fused;
  reg  [      1:0] hold_kind;
  reg  [      2:0] hold_fkind;
  reg  [      6:0] hold_opcode;
  reg              hold_rvc;
  reg              hold_brvc;
  reg  [   RW-1:0] next_rel;
  reg  [      6:0] cover_end;
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      cover_end = {1'b0, g_rel[k]} + (g_rvc[k] ? 7'd1 : 7'd2);
      g_cover[k] = g_valid[k] && !g_exc[k] && (g_ptr[k] == sq_ptr) && (g_rel[k] <= sq_rel) &&
          (cover_end > {1'b0, sq_rel});
    end
    g_keep[0] = 1'b0;
    for (k = 1; k < LANES; k = k + 1) begin
      next_rel = g_rel[k-1] + (g_rvc[k-1] ? 6'd1 : 6'd2);
      g_keep[k] = ov_keep && g_cover[k-1] && (g_head_kind[k-1] != 2'd0) && g_valid[k] &&
          !g_exc[k] && (g_ptr[k] == sq_ptr) && (g_rel[k] == next_rel);
    end
  end

  always @(*) begin
    late_hit   = 1'b0;
    late_rel   = {RW{1'b0}};
    late_start = {RW{1'b0}};
    late_size  = 3'd0;
    late_pc    = {VW{1'b0}};
    late_jump  = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      if ((g_cover[k] && !((k < LANES - 1) && g_keep[(k+1)%LANES])) || g_keep[k]) begin
        late_hit   = 1'b1;
        late_rel   = late_rel | g_rel[k];
        late_start = late_start | g_rel[k];
        late_size  = late_size | (g_rvc[k] ? 3'd1 : 3'd2);
        late_pc    = late_pc | g_pc[k];
        late_jump  = late_jump | is_jump(g_insn[k][6:0]);
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      hold_kind = d4_uop[UW*l+56+:2];
      hold_fkind = d4_uop[UW*l+51+:3];
      hold_opcode = d4_uop[UW*l+:7];
      hold_rvc = d4_uop[UW*l+59];
      hold_brvc = d4_uop[UW*l+35];
      hold_fused = (hold_kind == `BR_KIND_FUSED);
      first_size = hold_rvc ? 3'd1 : 3'd2;
      hold_size = first_size + (hold_fused ? (hold_brvc ? 3'd1 : 3'd2) : 3'd0);
      hold_name = d4_rel[l] + (hold_fused ? {{(RW - 3) {1'b0}}, first_size} : {RW{1'b0}});
      hold_jump   = hold_fused ?
          ((hold_fkind == `BR_FKIND_AUIPC_JALR) || (hold_fkind == `BR_FKIND_AUIPC_JR)) :
          is_jump(hold_opcode);
      hold_end = {1'b0, d4_rel[l]} + {4'd0, hold_size};
      if (d4_valid[l] && (hold_kind != `BR_KIND_EXC) &&
          (d4_ptr[PW*l+:PW] == sq_ptr) && (d4_rel[l] <= sq_rel) && (hold_end > {1'b0, sq_rel})) begin
        late_hit   = 1'b1;
        late_rel   = late_rel | hold_name;
        late_start = late_start | d4_rel[l];
        late_size  = late_size | hold_size;
        late_pc    = late_pc | d4_pc[VW*l+:VW];
        late_jump  = late_jump | hold_jump;
      end
    end
  end

  // Neighbours both wholly inside one window, the second right after the
  // first. This is found in D2 so that the PC compare stays off D3.
  reg [LANES-1:0] in_adjacent;
  reg [      4:0] a_end;
  always @(*) begin
    in_adjacent = {LANES{1'b0}};
    a_end = 5'd0;
    for (k = 0; k < LANES - 1; k = k + 1) begin
      a_end = {1'b0, in_pc[VW*k+1+:4]} + (in_rvc[k] ? 5'd1 : 5'd2);
      in_adjacent[k] = (in_pc[VW*k+5+:VW-5] == in_pc[VW*(k+1)+5+:VW-5]) &&
          (a_end == {1'b0, in_pc[VW*(k+1)+1+:4]}) &&
          !(!in_rvc[k+1] && (in_pc[VW*(k+1)+1+:4] == 4'hf));
    end
  end

  // Register compares of neighbours, also done in D2 to keep them off D3
  reg [LANES-1:0] in_rd_match;
  reg [LANES-1:0] in_link;
  always @(*) begin
    in_rd_match = {LANES{1'b0}};
    in_link = {LANES{1'b0}};
    for (k = 0; k < LANES - 1; k = k + 1) begin
      in_rd_match[k] = (in_rd[5*(k+1)+:5] == in_rd[5*k+:5]);
      in_link[k] = (in_rs1[5*(k+1)+:5] == in_rd[5*k+:5]);
    end
  end

  // D3 register update
  wire [LANES-1:0] left = live & ~take;
  wire g_done = !(|g_valid) || (d4_load && !(|left));
  assign in_take = g_done;

  always @(*) begin
    halt_next = halt_reg;
    if (stop_valid) halt_next = 1'b1;
    if (sq_valid && (sq_backend || br_squashed(
            halt_ptr_reg, halt_rel_reg, sq_ptr, sq_rel, sq_keep
        )))
      halt_next = 1'b0;
  end

  always @(posedge clk) begin
    if (rst) halt_reg <= 1'b0;
    else halt_reg <= halt_next;
    if (stop_valid) begin
      halt_ptr_reg <= stop_ptr;
      halt_rel_reg <= stop_rel;
    end
  end

  always @(*) begin
    g_valid_next = g_valid;
    if (d4_load) g_valid_next = left;
    if (g_done) g_valid_next = (halt_reg || stop_valid) ? {LANES{1'b0}} : in_valid;
    if (sq_valid) begin
      for (k = 0; k < LANES; k = k + 1) begin
        if (g_done) begin
          if (!sq_ignore && (sq_backend || br_squashed(
                  in_ptr[PW*k+:PW], in_rel[RW*k+:RW], sq_ptr, sq_rel, sq_keep
              )))
            g_valid_next[k] = 1'b0;
          if (in_keep[k] && !(halt_reg || stop_valid)) g_valid_next[k] = 1'b1;
        end else begin
          if (!sq_ignore && (sq_backend || br_squashed(
                  g_ptr[k], g_rel[k], sq_ptr, sq_rel, sq_keep
              )) && !g_keep[k])
            g_valid_next[k] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) g_valid <= {LANES{1'b0}};
    else g_valid <= g_valid_next;
  end

  always @(posedge clk) begin
    if (g_done && (|in_valid)) begin
      for (k = 0; k < LANES; k = k + 1) begin
        g_insn[k]      <= in_insn[32*k+:32];
        g_rvc[k]       <= in_rvc[k];
        g_pc[k]        <= in_pc[VW*k+:VW];
        g_ptr[k]       <= in_ptr[PW*k+:PW];
        g_rel[k]       <= in_rel[RW*k+:RW];
        g_exc[k]       <= in_exc[k];
        g_cause[k]     <= in_cause[CW*k+:CW];
        g_hihalf[k]    <= in_hihalf[k];
        g_crack[k]     <= in_crack[k];
        g_head_kind[k] <= in_head_kind[2*k+:2];
        g_tail_kind[k] <= in_tail_kind[3*k+:3];
        g_rd_match[k]  <= in_rd_match[k];
        g_link[k]      <= in_link[k];
        g_rd_zero[k]   <= (in_rd[5*k+:5] == 5'd0);
        g_taken[k]     <= in_taken[k];
        g_entry[k]     <= in_entry[k];
        g_nocache[k]   <= in_nocache[k] || nocache_all;
        g_adjacent[k]  <= in_adjacent[k];
      end
    end else if (nocache_all) begin
      g_nocache <= {LANES{1'b1}};
    end
  end

  // D4 register
  reg [LANES-1:0] d4_valid_next;
  always @(*) begin
    d4_valid_next = d4_valid;
    if (!d4_hold) d4_valid_next = d4_load ? lane_valid : {LANES{1'b0}};
    if (sq_valid) begin
      for (k = 0; k < LANES; k = k + 1)
      if (!sq_ignore && (sq_backend || br_squashed(
              d4_ptr[PW*k+:PW], d4_rel[k], sq_ptr, sq_rel, sq_keep
          )))
        d4_valid_next[k] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) d4_valid <= {LANES{1'b0}};
    else d4_valid <= d4_valid_next;
  end

  always @(posedge clk) begin
    if (d4_load) begin
      for (l = 0; l < LANES; l = l + 1) begin
        d4_uop[UW*l+:UW] <= lane_uop[l];
        d4_pc[VW*l+:VW]  <= lane_pc[l];
        d4_ptr[PW*l+:PW] <= lane_ptr[l];
        d4_taken[l]      <= lane_taken[l];
        d4_entry[l]      <= lane_entry[l];
        d4_nocache[l]    <= lane_nocache[l] || nocache_all;
      end
    end else if (nocache_all) begin
      d4_nocache <= {LANES{1'b1}};
    end
  end

  always @(posedge clk) begin
    if (d4_load) for (l = 0; l < LANES; l = l + 1) d4_rel[l] <= lane_rel[l];
  end

endmodule
