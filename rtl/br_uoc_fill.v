// Micro-op cache fill builder and the two-line fill buffer.
//
// We register each D4 beat, then walk its instructions in one cycle and cut
// them into lines: a line starts at a stream entry or where the last line of
// the stream ended, and it ends at a predicted-taken instruction, at eight
// micro-ops or at 32 bytes from its entry. Up to two lines finish per beat
// and go into the fill buffer, which the cache drains one line per cycle.
`include "br_defs.vh"

module br_uoc_fill (
    input wire clk,
    input wire rst,

    input wire                  enable,
    input wire [`BR_PRIV_W-1:0] priv,

    // D4 beat
    input wire [          `BR_DEC_WIDTH-1:0] fbo_valid,
    input wire [`BR_DEC_WIDTH*`BR_UOP_W-1:0] fbo_uop,
    input wire [ `BR_DEC_WIDTH*`BR_VA_W-1:0] fbo_pc,
    input wire [          `BR_DEC_WIDTH-1:0] fbo_taken,
    input wire [          `BR_DEC_WIDTH-1:0] fbo_entry,
    input wire [          `BR_DEC_WIDTH-1:0] fbo_cacheable,

    // Flushes: sets cleared this cycle, every line, a probe still open
    input wire [`BR_UOC_SETS-1:0] flush_sets,
    input wire                    flush_all,
    input wire                    probe_open,

    // Fill buffer head
    output wire                              fh_valid,
    output wire [              `BR_VA_W-1:0] fh_pc,
    output wire [            `BR_PRIV_W-1:0] fh_priv,
    output wire [          `BR_UOC_VB_W-1:0] fh_vb,
    output wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] fh_uop,
    input  wire                              fh_pop
);

  localparam LANES = `BR_DEC_WIDTH;
  localparam UOPS = `BR_UOC_UOPS;
  localparam UW = `BR_UOP_W;
  localparam VW = `BR_VA_W;
  localparam VBW = `BR_UOC_VB_W;
  localparam PRW = `BR_PRIV_W;
  localparam LINE_W = UOPS * UW;
  // Line ids in a beat: 0 is the line open from earlier beats, 1 + i a line
  // started at lane i
  localparam ID_W = 3;

  // Fusion heads and tails, for the split-pair check
  localparam HEAD_NONE = 2'd0;
  localparam HEAD_LUI = 2'd1;
  localparam HEAD_AUIPC = 2'd2;
  localparam HEAD_SLLI32 = 2'd3;

  function [1:0] head_kind;
    input [11:0] imm;
    input [2:0] funct3;
    input [4:0] rd;
    input [6:0] opcode;
    begin
      head_kind = HEAD_NONE;
      if (rd != 5'd0) begin
        if (opcode == 7'b0110111) head_kind = HEAD_LUI;
        else if (opcode == 7'b0010111) head_kind = HEAD_AUIPC;
        else if ((opcode == 7'b0010011) && (funct3 == 3'b001) && (imm == 12'h020))
          head_kind = HEAD_SLLI32;
      end
    end
  endfunction

  function pairs;
    input [1:0] head;
    input [4:0] head_rd;
    input [31:0] tail;
    reg is_addi;
    reg is_addiw;
    reg is_jalr;
    reg is_srli32;
    reg same;
    begin
      is_addi = (tail[6:0] == 7'b0010011) && (tail[14:12] == 3'b000);
      is_addiw = (tail[6:0] == 7'b0011011) && (tail[14:12] == 3'b000);
      is_jalr = (tail[6:0] == 7'b1100111) && (tail[14:12] == 3'b000);
      is_srli32 = (tail[6:0] == 7'b0010011) && (tail[14:12] == 3'b101) && (tail[31:20] == 12'h020);
      same = (tail[11:7] == head_rd) && (tail[19:15] == head_rd);
      case (head)
        HEAD_LUI: pairs = (is_addi || is_addiw) && same;
        HEAD_AUIPC:
        pairs = (is_addi && same) || (is_jalr && (tail[19:15] == head_rd) &&
            ((tail[11:7] == head_rd) || (tail[11:7] == 5'd0)));
        HEAD_SLLI32: pairs = is_srli32 && same;
        default: pairs = 1'b0;
      endcase
    end
  endfunction

  // Beat register
  reg [   LANES-1:0] in_valid_reg;
  reg [LANES*UW-1:0] in_uop_reg;
  reg [LANES*VW-1:0] in_pc_reg;
  reg [   LANES-1:0] in_taken_reg;
  reg [   LANES-1:0] in_entry_reg;
  reg [   LANES-1:0] in_cacheable_reg;
  reg                in_poison_reg;

  // A beat that leaves D4 while a probe is open, or in a flush cycle, may
  // hold bytes read before the probe that br_dec has not marked yet, so
  // every line it touches is dropped.
  always @(posedge clk) begin
    if (rst || flush_all || !enable) begin
      in_valid_reg <= {LANES{1'b0}};
    end else begin
      in_valid_reg <= fbo_valid;
    end
    in_uop_reg       <= fbo_uop;
    in_pc_reg        <= fbo_pc;
    in_taken_reg     <= fbo_taken;
    in_entry_reg     <= fbo_entry;
    in_cacheable_reg <= fbo_cacheable;
    in_poison_reg    <= probe_open || flush_all;
  end

  // Open line and the last instruction seen
  reg              open_reg;
  reg  [   VW-1:0] open_pc_reg;
  reg  [  PRW-1:0] open_priv_reg;
  reg  [      3:0] open_count_reg;
  reg  [   UW-1:0] open_uop_reg       [ 0:UOPS-1];
  reg              open_bad_reg;
  reg              open_end_known_reg;
  reg  [      5:0] open_end_reg;
  reg              chain_reg;
  reg              last_known_reg;
  reg  [   VW-1:0] last_pc_reg;
  reg              last_rvc_reg;
  reg              last_fused_reg;
  reg  [      1:0] last_head_reg;
  reg  [      4:0] last_rd_reg;

  // Per-lane facts that do not depend on the open line
  reg  [   UW-1:0] lane_uop           [0:LANES-1];
  reg  [   VW-1:0] lane_pc            [0:LANES-1];
  reg  [LANES-1:0] first;
  reg  [LANES-1:0] two_part;
  reg  [LANES-1:0] too_long;
  reg  [LANES-1:0] fused;
  reg  [LANES-1:0] inst_taken;
  reg  [LANES-1:0] inst_ok;
  reg  [LANES-1:0] contig;
  reg  [LANES-1:0] split;
  reg  [      1:0] lane_head          [0:LANES-1];
  reg  [   VW-1:0] prev_pc;
  reg              prev_rvc;
  reg              prev_fused;
  reg  [      1:0] prev_head;
  reg  [      4:0] prev_rd;
  reg              prev_known;
  wire [   VW-1:0] lane_pc_w          [0:LANES-1];
  reg  [   VW-1:0] step_one;
  reg  [   VW-1:0] step_two;
  reg  [   VW-1:0] step_three;
  reg  [   VW-1:0] step_four;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign lane_pc_w[g] = in_pc_reg[VW*g+:VW];
    end
  endgenerate

  integer i;
  always @(*) begin
    prev_pc    = last_pc_reg;
    prev_rvc   = last_rvc_reg;
    prev_fused = last_fused_reg;
    prev_head  = last_head_reg;
    prev_rd    = last_rd_reg;
    prev_known = last_known_reg;
    for (i = 0; i < LANES; i = i + 1) begin
      lane_uop[i] = in_uop_reg[UW*i+:UW];
      lane_pc[i]  = lane_pc_w[i];
    end
    for (i = 0; i < LANES; i = i + 1) begin
      first[i] = in_valid_reg[i] && !((lane_uop[i][`BR_UOP_KIND] == `BR_KIND_CRACK) &&
          (lane_uop[i][`BR_UOP_PART] != 2'd0));
      two_part[i] = !lane_uop[i][`BR_UOP_LAST] && (i < LANES - 1) && in_valid_reg[(i+1)%LANES] &&
          lane_uop[(i+1)%LANES][`BR_UOP_LAST];
      too_long[i] = !lane_uop[i][`BR_UOP_LAST] && !two_part[i];
      fused[i] = (lane_uop[i][`BR_UOP_KIND] == `BR_KIND_FUSED);
      inst_taken[i] = two_part[i] ? in_taken_reg[(i+1)%LANES] : in_taken_reg[i];
      inst_ok[i] = in_cacheable_reg[i] && (!two_part[i] || in_cacheable_reg[(i+1)%LANES]);
      lane_head[i] = (lane_uop[i][`BR_UOP_KIND] == `BR_KIND_SINGLE) ? head_kind(
          lane_uop[i][31:20], lane_uop[i][14:12], lane_uop[i][11:7], lane_uop[i][6:0]) : HEAD_NONE;

      // Continuity with the instruction before. A fused pair's second
      // length is not in the micro-op, so either length is accepted.
      step_one = prev_pc + 48'd2;
      step_two = prev_pc + 48'd4;
      step_three = prev_pc + 48'd6;
      step_four = prev_pc + 48'd8;
      if (!prev_fused) contig[i] = prev_known && (lane_pc[i] == (prev_rvc ? step_one : step_two));
      else if (prev_rvc)
        contig[i] = prev_known && ((lane_pc[i] == step_two) || (lane_pc[i] == step_three));
      else contig[i] = prev_known && ((lane_pc[i] == step_three) || (lane_pc[i] == step_four));

      // An unfused pair that the committed sequence fuses
      split[i] = contig[i] && !prev_fused && (lane_pc[i][VW-1:5] == prev_pc[VW-1:5]) &&
          !(!lane_uop[i][`BR_UOP_RVC] && (lane_pc[i][4:1] == 4'hf)) &&
          ((lane_uop[i][`BR_UOP_KIND] == `BR_KIND_SINGLE) ||
           (lane_uop[i][`BR_UOP_KIND] == `BR_KIND_CRACK)) &&
          pairs(prev_head, prev_rd, lane_uop[i][`BR_UOP_INSN]);

      if (first[i]) begin
        prev_pc    = lane_pc[i];
        prev_rvc   = lane_uop[i][`BR_UOP_RVC];
        prev_fused = fused[i];
        prev_head  = lane_head[i];
        prev_rd    = lane_uop[i][11:7];
        prev_known = !too_long[i];
      end
    end
  end

  // Walk of the beat: line id, slot and offset of every lane, and the lines
  // that finish in it
  reg [ ID_W-1:0] lane_id    [0:LANES-1];
  reg [      2:0] lane_slot  [0:LANES-1];
  reg [      3:0] lane_off   [0:LANES-1];
  reg [LANES-1:0] lane_used;
  reg             open;
  reg [ ID_W-1:0] id;
  reg [      3:0] count;
  reg [      5:0] entry_hw;
  reg             bad;
  reg             end_known;
  reg [      5:0] end_off;
  reg             chain;
  reg [      5:0] off;
  reg [      4:0] need;
  reg [      1:0] closes;
  reg [      1:0] close_good;
  reg [ ID_W-1:0] close_id   [      0:1];
  reg [  VBW-1:0] close_vb   [      0:1];

  // Record a finished line; a third one in a beat is dropped
  task finish_line;
    input good;
    input [VBW-1:0] vb;
    begin
      if (closes != 2'd2) begin
        close_id[closes[0]]   = id;
        close_vb[closes[0]]   = vb;
        close_good[closes[0]] = good;
        closes                = closes + 2'd1;
      end
      open = 1'b0;
    end
  endtask

  integer k;
  always @(*) begin
    open        = open_reg;
    id          = {ID_W{1'b0}};
    count       = open_count_reg;
    entry_hw    = open_pc_reg[6:1];
    bad         = open_bad_reg || (open_priv_reg != priv);
    end_known   = open_end_known_reg;
    end_off     = open_end_reg;
    chain       = chain_reg;
    closes      = 2'd0;
    close_good  = 2'b00;
    close_id[0] = {ID_W{1'b0}};
    close_id[1] = {ID_W{1'b0}};
    close_vb[0] = {VBW{1'b0}};
    close_vb[1] = {VBW{1'b0}};
    lane_used   = {LANES{1'b0}};
    off         = 6'd0;
    need        = 5'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      lane_id[k]   = {ID_W{1'b0}};
      lane_slot[k] = 3'd0;
      lane_off[k]  = 4'd0;
    end

    for (k = 0; k < LANES; k = k + 1) begin
      if (first[k]) begin
        off   = lane_pc[k][6:1] - entry_hw;
        need  = {1'b0, count} + (two_part[k] ? 5'd2 : 5'd1);
        chain = chain && contig[k];

        // Cut in front of this instruction
        if (open && (in_entry_reg[k] || !contig[k] || too_long[k])) begin
          finish_line(!bad && end_known && !split[k], end_off[VBW-1:0]);
        end else if (open && ((off >= 6'd16) || (need > 5'd8))) begin
          finish_line(!bad && !split[k], off[VBW-1:0]);
        end

        // Open a line here at an entry or where the stream's last line ended
        if (!open && !too_long[k] && (in_entry_reg[k] || chain)) begin
          open = 1'b1;
          id = k[ID_W-1:0] + 1'b1;
          count = 4'd0;
          entry_hw = lane_pc[k][6:1];
          off = 6'd0;
          bad = 1'b0;
        end

        // Add it
        if (open) begin
          lane_used[k] = 1'b1;
          lane_id[k]   = id;
          lane_slot[k] = count[2:0];
          lane_off[k]  = off[3:0];
          if (two_part[k]) begin
            lane_used[(k+1)%LANES] = 1'b1;
            lane_id[(k+1)%LANES]   = id;
            lane_slot[(k+1)%LANES] = count[2:0] + 3'd1;
            lane_off[(k+1)%LANES]  = off[3:0];
          end
          count     = count + (two_part[k] ? 4'd2 : 4'd1);
          bad       = bad || !inst_ok[k] || in_poison_reg || (split[k] && !in_entry_reg[k]);
          end_off   = off + (lane_uop[k][`BR_UOP_RVC] ? 6'd1 : 6'd2);
          end_known = !fused[k];
          chain     = 1'b1;

          // Cut after it. A fused pair or a fusion head never ends a line by
          // size: the next instruction gives the pair's end or shows a split.
          if (inst_taken[k]) begin
            finish_line(!bad && !fused[k], end_off[VBW-1:0]);
            chain = 1'b0;
          end else if (!fused[k] && (lane_head[k] == HEAD_NONE) && ((count == 4'd8) || (end_off >= 6'd16))) begin
            finish_line(!bad, end_off[VBW-1:0]);
          end
        end else begin
          chain = 1'b0;
        end
      end
    end
  end

  // Micro-ops of a line id, LOFF in place
  function [LINE_W-1:0] gather;
    input [ID_W-1:0] want;
    input [UOPS*UW-1:0] held;
    input [3:0] held_count;
    input [LANES*UW-1:0] uops;
    input [LANES*ID_W-1:0] ids;
    input [LANES*3-1:0] slots;
    input [LANES*4-1:0] offs;
    input [LANES-1:0] used;
    integer j;
    integer l;
    begin
      gather = {LINE_W{1'b0}};
      for (j = 0; j < UOPS; j = j + 1) begin
        if ((want == {ID_W{1'b0}}) && (j < held_count)) gather[UW*j+:UW] = held[UW*j+:UW];
        for (l = 0; l < LANES; l = l + 1) begin
          if (used[l] && (ids[ID_W*l+:ID_W] == want) && (slots[3*l+:3] == j[2:0])) begin
            gather[UW*j+:UW] = {offs[4*l+:4], uops[UW*l+:UW-4]};
          end
        end
      end
    end
  endfunction

  reg [LANES*ID_W-1:0] ids_flat;
  reg [   LANES*3-1:0] slots_flat;
  reg [   LANES*4-1:0] offs_flat;
  reg [   UOPS*UW-1:0] held_flat;
  integer m;
  always @(*) begin
    for (m = 0; m < LANES; m = m + 1) begin
      ids_flat[ID_W*m+:ID_W] = lane_id[m];
      slots_flat[3*m+:3]     = lane_slot[m];
      offs_flat[4*m+:4]      = lane_off[m];
    end
    for (m = 0; m < UOPS; m = m + 1) held_flat[UW*m+:UW] = open_uop_reg[m];
  end

  wire [LINE_W-1:0] close_line0 = gather(
      close_id[0], held_flat, open_count_reg, in_uop_reg, ids_flat, slots_flat, offs_flat, lane_used
  );
  wire [LINE_W-1:0] close_line1 = gather(
      close_id[1], held_flat, open_count_reg, in_uop_reg, ids_flat, slots_flat, offs_flat, lane_used
  );
  wire [LINE_W-1:0] open_line = gather(
      id, held_flat, open_count_reg, in_uop_reg, ids_flat, slots_flat, offs_flat, lane_used
  );

  function [VW-1:0] entry_of;
    input [ID_W-1:0] want;
    input [VW-1:0] held;
    input [LANES*VW-1:0] pcs;
    integer lane;
    begin
      lane = {29'd0, want};
      if (want == {ID_W{1'b0}}) entry_of = held;
      else entry_of = pcs[VW*(lane-1)+:VW];
    end
  endfunction

  wire    [ VW-1:0] close_pc0 = entry_of(close_id[0], open_pc_reg, in_pc_reg);
  wire    [ VW-1:0] close_pc1 = entry_of(close_id[1], open_pc_reg, in_pc_reg);
  wire    [ VW-1:0] open_pc = entry_of(id, open_pc_reg, in_pc_reg);
  wire    [PRW-1:0] close_priv0 = (close_id[0] == {ID_W{1'b0}}) ? open_priv_reg : priv;
  wire    [PRW-1:0] close_priv1 = (close_id[1] == {ID_W{1'b0}}) ? open_priv_reg : priv;

  // Last instruction of the beat, for the next beat's first one
  reg               beat_any;
  reg     [ VW-1:0] beat_pc;
  reg               beat_rvc;
  reg               beat_fused;
  reg     [    1:0] beat_head;
  reg     [    4:0] beat_rd;
  reg               beat_known;
  integer           n;
  always @(*) begin
    beat_any   = 1'b0;
    beat_pc    = last_pc_reg;
    beat_rvc   = last_rvc_reg;
    beat_fused = last_fused_reg;
    beat_head  = last_head_reg;
    beat_rd    = last_rd_reg;
    beat_known = last_known_reg;
    for (n = 0; n < LANES; n = n + 1) begin
      if (first[n]) begin
        beat_any   = 1'b1;
        beat_pc    = lane_pc[n];
        beat_rvc   = lane_uop[n][`BR_UOP_RVC];
        beat_fused = fused[n];
        beat_head  = lane_head[n];
        beat_rd    = lane_uop[n][11:7];
        beat_known = !too_long[n];
      end
    end
  end

  // Builder state
  integer q;
  always @(posedge clk) begin
    if (rst || flush_all || !enable) begin
      open_reg       <= 1'b0;
      chain_reg      <= 1'b0;
      last_known_reg <= 1'b0;
    end else if (beat_any) begin
      open_reg       <= open;
      chain_reg      <= chain;
      last_known_reg <= beat_known;
    end
    if (beat_any) begin
      open_pc_reg        <= open_pc;
      open_count_reg     <= count;
      open_bad_reg       <= bad || flush_sets[open_pc[9:5]];
      open_end_known_reg <= end_known;
      open_end_reg       <= end_off;
      if (id != {ID_W{1'b0}}) open_priv_reg <= priv;
      for (q = 0; q < UOPS; q = q + 1) open_uop_reg[q] <= open_line[UW*q+:UW];
      last_pc_reg    <= beat_pc;
      last_rvc_reg   <= beat_rvc;
      last_fused_reg <= beat_fused;
      last_head_reg  <= beat_head;
      last_rd_reg    <= beat_rd;
    end else if (flush_sets[open_pc_reg[9:5]]) begin
      open_bad_reg <= 1'b1;
    end
  end

  // Fill buffer: survivors in age order, then this beat's lines
  reg buf_valid_reg[0:1];
  reg [VW-1:0] buf_pc_reg[0:1];
  reg [PRW-1:0] buf_priv_reg[0:1];
  reg [VBW-1:0] buf_vb_reg[0:1];
  reg [LINE_W-1:0] buf_uop_reg[0:1];

  wire keep0 = buf_valid_reg[0] && !fh_pop && !flush_sets[buf_pc_reg[0][9:5]];
  wire keep1 = buf_valid_reg[1] && !flush_sets[buf_pc_reg[1][9:5]];
  wire push0 = (closes != 2'd0) && close_good[0] && !flush_sets[close_pc0[9:5]];
  wire push1 = (closes == 2'd2) && close_good[1] && !flush_sets[close_pc1[9:5]];

  reg [3:0] cand_valid;
  reg [VW-1:0] cand_pc[0:3];
  reg [PRW-1:0] cand_priv[0:3];
  reg [VBW-1:0] cand_vb[0:3];
  reg [LINE_W-1:0] cand_uop[0:3];
  reg [1:0] pick[0:1];
  reg [1:0] found;
  integer c;
  always @(*) begin
    cand_valid   = {push1, push0, keep1, keep0};
    cand_pc[0]   = buf_pc_reg[0];
    cand_priv[0] = buf_priv_reg[0];
    cand_vb[0]   = buf_vb_reg[0];
    cand_uop[0]  = buf_uop_reg[0];
    cand_pc[1]   = buf_pc_reg[1];
    cand_priv[1] = buf_priv_reg[1];
    cand_vb[1]   = buf_vb_reg[1];
    cand_uop[1]  = buf_uop_reg[1];
    cand_pc[2]   = close_pc0;
    cand_priv[2] = close_priv0;
    cand_vb[2]   = close_vb[0];
    cand_uop[2]  = close_line0;
    cand_pc[3]   = close_pc1;
    cand_priv[3] = close_priv1;
    cand_vb[3]   = close_vb[1];
    cand_uop[3]  = close_line1;
    found        = 2'd0;
    pick[0]      = 2'd0;
    pick[1]      = 2'd0;
    for (c = 0; c < 4; c = c + 1) begin
      if (cand_valid[c] && (found != 2'd2)) begin
        pick[found[0]] = c[1:0];
        found = found + 2'd1;
      end
    end
  end

  integer b;
  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      if (rst || flush_all || !enable) buf_valid_reg[b] <= 1'b0;
      else buf_valid_reg[b] <= (found > b[1:0]);
      buf_pc_reg[b]   <= cand_pc[pick[b]];
      buf_priv_reg[b] <= cand_priv[pick[b]];
      buf_vb_reg[b]   <= cand_vb[pick[b]];
      buf_uop_reg[b]  <= cand_uop[pick[b]];
    end
  end

  assign fh_valid = buf_valid_reg[0];
  assign fh_pc    = buf_pc_reg[0];
  assign fh_priv  = buf_priv_reg[0];
  assign fh_vb    = buf_vb_reg[0];
  assign fh_uop   = buf_uop_reg[0];

endmodule
