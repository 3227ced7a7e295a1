// Micro-op cache fill builder. Each D4 beat is registered with the lane
// facts that need no builder state, then walked in one cycle that cuts its
// instructions into lines: a line starts at a stream entry or where the
// last line of the stream ended, and ends at a predicted-taken instruction,
// at eight micro-ops or 32 bytes from its entry. Up to two finished lines
// per beat go on to the gather stage and the fill buffer.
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

    // Flushes: a probe of PA line bits 9:6 this cycle, every line, a probe
    // still waiting for its acknowledgement
    input wire       probe_valid,
    input wire [3:0] probe_line,
    input wire       flush_all,
    input wire       probe_open,

    // Fill buffer head
    output wire                              fh_valid,
    output wire [              `BR_VA_W-1:0] fh_pc,
    output wire [            `BR_PRIV_W-1:0] fh_priv,
    output wire [          `BR_UOC_VB_W-1:0] fh_vb,
    output wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] fh_uop,
    input  wire                              fh_pop
);

  localparam LANES = `BR_DEC_WIDTH;
  localparam UW = `BR_UOP_W;
  localparam VW = `BR_VA_W;
  localparam VBW = `BR_UOC_VB_W;
  localparam PRW = `BR_PRIV_W;
  // Line sources in a beat, one-hot: bit 0 is the line open from earlier
  // beats, bit 1 + i a line started at lane i
  localparam SRC_W = `BR_UOC_SRC_W;

  // A probe clears the sets of its line's two windows and the window before
  wire [3:0] probe_before = probe_line - 4'd1;

  function probed;
    input [`BR_UOC_SET_W-1:0] set;
    input valid;
    input [3:0] line;
    input [3:0] below;
    begin
      probed = valid && ((set[`BR_UOC_SET_W-1:1] == line) || ((set[`BR_UOC_SET_W-1:1] == below) && set[0]));
    end
  endfunction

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

  // Lane facts known at the D4 output
  wire [UW-1:0] fbo_lane_uop[0:LANES-1];
  wire [VW-1:0] fbo_lane_pc [0:LANES-1];

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_fbo_lane
      assign fbo_lane_uop[g] = fbo_uop[UW*g+:UW];
      assign fbo_lane_pc[g]  = fbo_pc[VW*g+:VW];
    end
  endgenerate

  // Upper PC bits one higher: x ^ y must be a mask of low bits, with y
  // holding ones and x zeros below its top bit. This needs no carry chain.
  function one_higher;
    input [VW-1:6] x;
    input [VW-1:6] y;
    reg [VW-1:6] t;
    integer i;
    begin
      t = x ^ y;
      one_higher = t[6];
      for (i = 6; i < VW; i = i + 1) begin
        if (i < VW - 1) begin
          if (t[i+1] && !t[i]) one_higher = 1'b0;
          if (t[i] && t[i+1] && !(y[i] && !x[i])) one_higher = 1'b0;
          if (t[i] && !t[i+1] && !(!y[i] && x[i])) one_higher = 1'b0;
        end else if (t[i] && !(!y[i] && x[i])) begin
          one_higher = 1'b0;
        end
      end
    end
  endfunction

  // Lane b follows lane a. A fused pair's second length is not in the
  // micro-op, so either length is accepted.
  function follows;
    input [VW-1:1] a_pc;
    input a_rvc;
    input a_fused;
    input [VW-1:1] b_pc;
    reg [4:0] step;
    reg upper;
    begin
      step = b_pc[5:1] - a_pc[5:1];
      upper = (b_pc[5:1] < a_pc[5:1]) ?
          one_higher(b_pc[VW-1:6], a_pc[VW-1:6]) : (b_pc[VW-1:6] == a_pc[VW-1:6]);
      if (!a_fused) follows = upper && (step == (a_rvc ? 5'd1 : 5'd2));
      else if (a_rvc) follows = upper && ((step == 5'd2) || (step == 5'd3));
      else follows = upper && ((step == 5'd3) || (step == 5'd4));
    end
  endfunction

  // An unfused pair that the committed sequence fuses, B right after A
  function splits;
    input [VW-1:5] a_win;
    input a_fused;
    input [1:0] a_head;
    input [4:0] a_rd;
    input [VW-1:1] b_pc;
    input b_rvc;
    input [1:0] b_kind;
    input [31:0] b_insn;
    begin
      splits = !a_fused && (b_pc[VW-1:5] == a_win) && !(!b_rvc && (b_pc[4:1] == 4'hf)) &&
          ((b_kind == `BR_KIND_SINGLE) || (b_kind == `BR_KIND_CRACK)) && pairs(a_head, a_rd,
                                                                               b_insn);
    end
  endfunction


  // Beat PCs and the open line's entry bits, which the lane facts also use
  reg     [   LANES-1:0] in_valid_reg;
  reg     [LANES*VW-1:0] in_pc_reg;
  reg     [         8:0] open_low_reg;
  reg     [     LANES:0] open_source_reg;
  reg     [         3:0] open_count_reg;
  reg     [   LANES-1:0] cap_first;
  reg     [   LANES-1:0] cap_two;
  reg     [   LANES-1:0] cap_fused;
  reg     [   LANES-1:0] cap_taken;
  reg     [   LANES-1:0] cap_ok;
  reg     [         1:0] cap_head        [0:LANES-1];
  reg     [   LANES-1:0] cap_cont1;
  reg     [   LANES-1:0] cap_cont2;
  reg     [   LANES-1:0] cap_split1;
  reg     [   LANES-1:0] cap_split2;
  reg     [         5:0] cap_off         [0:LANES-1] [0:LANES-1];
  reg     [         5:0] cap_end         [0:LANES-1] [0:LANES-1];
  reg     [         5:0] cap_hoff        [  0:LANES] [0:LANES-1];
  reg     [         5:0] cap_hend        [  0:LANES] [0:LANES-1];
  reg     [         3:0] cap_count       [  0:LANES];
  reg     [         3:0] walk_lanes;
  reg     [   LANES-1:0] cap_hfar        [  0:LANES];
  reg     [   LANES-1:0] cap_hend_far    [  0:LANES];
  reg     [         4:0] cap_fill;
  integer                i;
  integer                j;
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      cap_first[i] = !((fbo_lane_uop[i][`BR_UOP_KIND] == `BR_KIND_CRACK) && (fbo_lane_uop[i][`BR_UOP_PART] != 2'd0));
      cap_two[i] = !fbo_lane_uop[i][`BR_UOP_LAST] && (i < LANES - 1) && fbo_lane_uop[(i+1)%LANES][`BR_UOP_LAST];
      cap_fused[i] = (fbo_lane_uop[i][`BR_UOP_KIND] == `BR_KIND_FUSED);
      cap_taken[i] = cap_two[i] ? fbo_taken[(i+1)%LANES] : fbo_taken[i];
      cap_ok[i] = fbo_cacheable[i] && (!cap_two[i] || fbo_cacheable[(i+1)%LANES]);
      cap_head[i] = (fbo_lane_uop[i][`BR_UOP_KIND] == `BR_KIND_SINGLE) ?
          head_kind(fbo_lane_uop[i][31:20], fbo_lane_uop[i][14:12], fbo_lane_uop[i][11:7],
                    fbo_lane_uop[i][6:0]) : HEAD_NONE;
    end
    for (i = 0; i < LANES; i = i + 1) begin
      cap_cont1[i]  = 1'b0;
      cap_cont2[i]  = 1'b0;
      cap_split1[i] = 1'b0;
      cap_split2[i] = 1'b0;
      if (i >= 1) begin
        cap_cont1[i] = follows(
          fbo_lane_pc[(i+LANES-1)%LANES][VW-1:1],
          fbo_lane_uop[(i+LANES-1)%LANES][`BR_UOP_RVC],
          cap_fused[(i+LANES-1)%LANES],
          fbo_lane_pc[i][VW-1:1]
        );
        cap_split1[i] = splits(
          fbo_lane_pc[(i+LANES-1)%LANES][VW-1:5],
          cap_fused[(i+LANES-1)%LANES],
          cap_head[(i+LANES-1)%LANES],
          fbo_lane_uop[(i+LANES-1)%LANES][11:7],
          fbo_lane_pc[i][VW-1:1],
          fbo_lane_uop[i][`BR_UOP_RVC],
          fbo_lane_uop[i][`BR_UOP_KIND],
          fbo_lane_uop[i][`BR_UOP_INSN]
        );
      end
      if (i >= 2) begin
        cap_cont2[i] = follows(
          fbo_lane_pc[(i+LANES-2)%LANES][VW-1:1],
          fbo_lane_uop[(i+LANES-2)%LANES][`BR_UOP_RVC],
          cap_fused[(i+LANES-2)%LANES],
          fbo_lane_pc[i][VW-1:1]
        );
        cap_split2[i] = splits(
          fbo_lane_pc[(i+LANES-2)%LANES][VW-1:5],
          cap_fused[(i+LANES-2)%LANES],
          cap_head[(i+LANES-2)%LANES],
          fbo_lane_uop[(i+LANES-2)%LANES][11:7],
          fbo_lane_pc[i][VW-1:1],
          fbo_lane_uop[i][`BR_UOP_RVC],
          fbo_lane_uop[i][`BR_UOP_KIND],
          fbo_lane_uop[i][`BR_UOP_INSN]
        );
      end
      for (j = 0; j < LANES; j = j + 1) begin
        cap_off[j][i] = fbo_lane_pc[i][6:1] - fbo_lane_pc[j][6:1];
        cap_end[j][i] = cap_off[j][i] + (fbo_lane_uop[i][`BR_UOP_RVC] ? 6'd1 : 6'd2);
      end

      // Offsets from each entry the open line may have next
      cap_hoff[0][i] = fbo_lane_pc[i][6:1] - open_low_reg[5:0];
      for (j = 0; j < LANES; j = j + 1)
      cap_hoff[j+1][i] = fbo_lane_pc[i][6:1] - in_pc_reg[VW*j+1+:6];
      for (j = 0; j <= LANES; j = j + 1)
      cap_hend[j][i] = cap_hoff[j][i] + (fbo_lane_uop[i][`BR_UOP_RVC] ? 6'd1 : 6'd2);
    end

    // Held line counts and size cuts for each source
    walk_lanes = 4'd0;
    for (j = 0; j < LANES; j = j + 1) walk_lanes = walk_lanes + {3'd0, in_valid_reg[j]};
    cap_count[0] = open_count_reg + walk_lanes;
    for (j = 0; j < LANES; j = j + 1) cap_count[j+1] = walk_lanes - j[3:0];
    for (j = 0; j <= LANES; j = j + 1) begin
      for (i = 0; i < LANES; i = i + 1) begin
        cap_fill = {1'b0, cap_count[j]} + i[4:0] + ((cap_two[i] && fbo_valid[(i+1)%LANES]) ? 5'd2 : 5'd1);
        cap_hfar[j][i] = cap_hoff[j][i][5] || cap_hoff[j][i][4] || (cap_fill > 5'd8);
        cap_hend_far[j][i] = cap_hend[j][i][5] || cap_hend[j][i][4] || (cap_fill == 5'd8);
      end
    end
  end

  // Beat register
  reg                    in_cont0_reg;
  reg                    in_split0_reg;
  reg     [LANES*UW-1:0] in_uop_reg;
  reg     [   LANES-1:0] in_entry_reg;
  reg                    in_poison_reg;
  reg     [   LANES-1:0] in_first_reg;
  reg     [   LANES-1:0] in_two_reg;
  reg     [   LANES-1:0] in_fused_reg;
  reg     [   LANES-1:0] in_taken_reg;
  reg     [   LANES-1:0] in_ok_reg;
  reg     [         1:0] in_head_reg    [0:LANES-1];
  reg     [   LANES-1:0] in_cont1_reg;
  reg     [   LANES-1:0] in_cont2_reg;
  reg     [   LANES-1:0] in_split1_reg;
  reg     [   LANES-1:0] in_split2_reg;
  reg     [         5:0] in_off_reg     [0:LANES-1] [0:LANES-1];
  reg     [         5:0] in_end_reg     [0:LANES-1] [0:LANES-1];
  reg     [         5:0] in_hoff_reg    [  0:LANES] [0:LANES-1];
  reg     [         5:0] in_hend_reg    [  0:LANES] [0:LANES-1];
  reg     [   LANES-1:0] in_hfar_reg    [  0:LANES];
  reg     [   LANES-1:0] in_hend_far_reg[  0:LANES];

  // A beat that leaves D4 while a probe is open, or in a flush cycle, may
  // hold bytes read before the probe that br_dec has not marked yet, so
  // every line it touches is dropped.
  integer                r;
  always @(posedge clk) begin
    if (rst || flush_all || !enable) in_valid_reg <= {LANES{1'b0}};
    else in_valid_reg <= fbo_valid;
    in_uop_reg    <= fbo_uop;
    in_pc_reg     <= fbo_pc;
    in_entry_reg  <= fbo_entry;
    in_poison_reg <= probe_open || flush_all;
    in_first_reg  <= cap_first;
    in_two_reg    <= cap_two;
    in_fused_reg  <= cap_fused;
    in_taken_reg  <= cap_taken;
    in_ok_reg     <= cap_ok;
    in_cont1_reg  <= cap_cont1;
    in_cont2_reg  <= cap_cont2;
    in_split1_reg <= cap_split1;
    in_split2_reg <= cap_split2;
    for (r = 0; r < LANES; r = r + 1) begin
      in_head_reg[r] <= cap_head[r];
      for (j = 0; j < LANES; j = j + 1) begin
        in_off_reg[j][r] <= cap_off[j][r];
        in_end_reg[j][r] <= cap_end[j][r];
      end
      for (j = 0; j <= LANES; j = j + 1) begin
        in_hoff_reg[j][r] <= cap_hoff[j][r];
        in_hend_reg[j][r] <= cap_hend[j][r];
        in_hfar_reg[j][r] <= cap_hfar[j][r];
        in_hend_far_reg[j][r] <= cap_hend_far[j][r];
      end
    end
  end

  // Walk state: the open line and the last instruction seen
  reg                 open_reg;
  reg     [  PRW-1:0] open_priv_reg;
  reg                 open_bad_reg;
  reg                 open_end_known_reg;
  reg     [      5:0] open_end_reg;
  reg                 chain_reg;
  reg                 last_known_reg;
  reg     [   VW-1:0] last_pc_reg;
  reg                 last_rvc_reg;
  reg                 last_fused_reg;
  reg     [      1:0] last_head_reg;
  reg     [      4:0] last_rd_reg;

  reg     [   UW-1:0] lane_uop           [0:LANES-1];
  reg     [   VW-1:0] lane_pc            [0:LANES-1];
  reg     [LANES-1:0] first;
  reg     [LANES-1:0] two_part;
  reg     [LANES-1:0] too_long;
  reg     [LANES-1:0] contig;
  reg     [LANES-1:0] split;
  reg     [      5:0] held_off           [0:LANES-1];
  reg     [      5:0] held_end           [0:LANES-1];
  reg     [LANES-1:0] lane_flushed;
  integer             l;
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      lane_uop[l] = in_uop_reg[UW*l+:UW];
      lane_pc[l]  = in_pc_reg[VW*l+:VW];
    end
    for (l = 0; l < LANES; l = l + 1) begin
      first[l] = in_valid_reg[l] && in_first_reg[l];
      two_part[l] = in_two_reg[l] && in_valid_reg[(l+1)%LANES];
      too_long[l] = first[l] && !lane_uop[l][`BR_UOP_LAST] && !two_part[l];
      held_off[l] = 6'd0;
      held_end[l] = 6'd0;
      for (j = 0; j <= LANES; j = j + 1) begin
        if (open_source_reg[j]) begin
          held_off[l] = held_off[l] | in_hoff_reg[j][l];
          held_end[l] = held_end[l] | in_hend_reg[j][l];
        end
      end
      lane_flushed[l] = probed(lane_pc[l][9:5], probe_valid, probe_line, probe_before);
    end
    contig[0] = in_cont0_reg;
    split[0]  = in_split0_reg;
    for (l = 1; l < LANES; l = l + 1) begin
      if (first[l-1]) begin
        contig[l] = in_cont1_reg[l] && !too_long[l-1];
        split[l]  = in_cont1_reg[l] && in_split1_reg[l];
      end else begin
        contig[l] = (l >= 2) && in_cont2_reg[l] && !too_long[(l+LANES-2)%LANES];
        split[l]  = (l >= 2) && in_cont2_reg[l] && in_split2_reg[l];
      end
    end
  end

  // Walk of the beat. A line holds every lane from its source on, so the
  // walk only picks values worked out for each source.
  reg [5:0] src_off[0:LANES][0:LANES-1];
  reg [5:0] src_end[0:LANES][0:LANES-1];
  reg [LANES-1:0] held_far;
  reg [LANES:0] size_before[0:LANES-1];
  reg [LANES:0] size_after[0:LANES-1];
  reg [LANES-1:0] breaks;
  reg [LANES-1:0] held_end_far;
  reg [LANES-1:0] lane_bad;
  reg [3:0] lanes_in;
  integer x;
  integer y;
  always @(*) begin
    lanes_in = 4'd0;
    for (x = 0; x < LANES; x = x + 1) begin
      src_off[0][x] = held_off[x];
      src_end[0][x] = held_end[x];
      for (y = 0; y < LANES; y = y + 1) begin
        src_off[y+1][x] = in_off_reg[y][x];
        src_end[y+1][x] = in_end_reg[y][x];
      end
      held_far[x] = 1'b0;
      held_end_far[x] = 1'b0;
      for (y = 0; y <= LANES; y = y + 1) begin
        held_far[x] = held_far[x] || (open_source_reg[y] && in_hfar_reg[y][x]);
        held_end_far[x] = held_end_far[x] || (open_source_reg[y] && in_hend_far_reg[y][x]);
      end
      lane_bad[x] = !in_ok_reg[x] || in_poison_reg || (split[x] && !in_entry_reg[x]);
      lanes_in = lanes_in + {3'd0, in_valid_reg[x]};
    end

    // Cuts by size for each source of the line, before and after a lane
    for (x = 0; x < LANES; x = x + 1) begin
      breaks[x] = in_entry_reg[x] || !contig[x] || too_long[x];
      for (y = 0; y <= LANES; y = y + 1) begin
        if (y == 0) begin
          size_before[x][y] = held_far[x];
          size_after[x][y]  = !in_fused_reg[x] && (in_head_reg[x] == HEAD_NONE) && held_end_far[x];
        end else begin
          size_before[x][y] = src_off[y][x][5] || src_off[y][x][4];
          size_after[x][y] = !in_fused_reg[x] && (in_head_reg[x] == HEAD_NONE) && (src_end[y][x][5] || src_end[y][x][4]);
        end
      end
    end
  end

  reg [LANES-1:0] lane_used;
  reg [SRC_W-1:0] lane_src[0:LANES-1];
  reg open;
  reg chain;
  reg bad;
  reg end_known;
  reg [5:0] end_off;
  reg [VBW-1:0] off;
  reg [5:0] end_here;
  reg [LANES:0] source;
  reg has_last;
  reg [2:0] last;
  reg [VBW-1:0] lane_vb_off[0:LANES-1];
  reg [VBW-1:0] lane_vb_end[0:LANES-1];

  // Sources of a finished line's VB
  localparam FROM_END = `BR_UOC_FROM_END;
  localparam FROM_OFF = `BR_UOC_FROM_OFF;
  localparam FROM_HELD = `BR_UOC_FROM_HELD;

  // Cut events in front of and after each lane
  reg [2*LANES-1:0] event_cut;
  reg [SRC_W-1:0] event_src[0:2*LANES-1];
  reg [4:0] event_from[0:2*LANES-1];
  reg [2*LANES-1:0] event_good;

  wire held_bad = open_bad_reg || (open_priv_reg != priv);

  integer k;
  always @(*) begin
    open       = open_reg;
    source     = {{LANES{1'b0}}, 1'b1};
    chain      = chain_reg;
    bad        = held_bad;
    end_known  = open_end_known_reg;
    end_off    = open_end_reg;
    off        = {VBW{1'b0}};
    end_here   = 6'd0;
    event_cut  = {2 * LANES{1'b0}};
    event_good = {2 * LANES{1'b0}};
    for (k = 0; k < 2 * LANES; k = k + 1) begin
      event_src[k]  = {SRC_W{1'b0}};
      event_from[k] = 5'd0;
    end
    lane_used = {LANES{1'b0}};
    has_last  = 1'b0;
    last      = 3'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      lane_src[k]    = {SRC_W{1'b0}};
      lane_vb_off[k] = {VBW{1'b0}};
      lane_vb_end[k] = {VBW{1'b0}};
    end

    for (k = 0; k < LANES; k = k + 1) begin
      if (first[k]) begin
        off = {VBW{1'b0}};
        for (y = 0; y <= LANES; y = y + 1) if (source[y]) off = off | src_off[y][k][VBW-1:0];
        chain = chain && contig[k];
        lane_vb_off[k] = off;

        // Cut in front of this instruction
        event_src[2*k] = source;
        if (open && breaks[k]) begin
          event_cut[2*k]  = 1'b1;
          event_good[2*k] = !bad && end_known && !split[k];
          event_from[2*k] = {has_last ? FROM_END : FROM_HELD, last};
          open            = 1'b0;
        end else if (open && |(source & size_before[k])) begin
          event_cut[2*k]  = 1'b1;
          event_good[2*k] = !bad && !split[k];
          event_from[2*k] = {FROM_OFF, k[2:0]};
          open            = 1'b0;
        end

        // Open a line here at an entry or where the stream's last line ended
        if (!open && !too_long[k] && (in_entry_reg[k] || chain)) begin
          open     = 1'b1;
          source   = {{LANES{1'b0}}, 1'b1} << (k + 1);
          bad      = 1'b0;
          has_last = 1'b0;
        end

        // Add it and cut after it. A fused pair or a fusion head never ends
        // a line by size, because the next instruction gives the pair's end
        // or shows a split.
        end_here = 6'd0;
        for (y = 0; y <= LANES; y = y + 1) if (source[y]) end_here = end_here | src_end[y][k];
        lane_vb_end[k] = end_here[VBW-1:0];
        event_src[2*k+1] = source;
        event_from[2*k+1] = {FROM_END, k[2:0]};
        if (open) begin
          lane_used[k] = 1'b1;
          lane_src[k]  = source;
          if (two_part[k]) begin
            lane_used[(k+1)%LANES] = 1'b1;
            lane_src[(k+1)%LANES]  = source;
          end
          bad       = bad || lane_bad[k];
          end_known = !in_fused_reg[k];
          end_off   = end_here;
          chain     = 1'b1;
          has_last  = 1'b1;
          last      = k[2:0];
          if (in_taken_reg[k]) begin
            event_cut[2*k+1]  = 1'b1;
            event_good[2*k+1] = !bad && !in_fused_reg[k];
            open              = 1'b0;
            chain             = 1'b0;
          end else if (|(source & size_after[k])) begin
            event_cut[2*k+1]  = 1'b1;
            event_good[2*k+1] = !bad;
            open              = 1'b0;
          end
        end else begin
          chain = 1'b0;
        end
      end
    end
  end

  reg [2*LANES*SRC_W-1:0] event_src_flat;
  reg [2*LANES*5-1:0] event_from_flat;
  integer ev;
  always @(*) begin
    for (ev = 0; ev < 2 * LANES; ev = ev + 1) begin
      event_src_flat[SRC_W*ev+:SRC_W] = event_src[ev];
      event_from_flat[5*ev+:5]        = event_from[ev];
    end
  end

  // Micro-ops of the line left open
  reg [3:0] count;
  integer v;
  always @(*) begin
    count = source[0] ? (open_count_reg + lanes_in) : 4'd0;
    for (v = 0; v < LANES; v = v + 1) begin
      if (source[v+1]) count = count | (lanes_in - v[3:0]);
    end
  end

  // Slot and LOFF of every lane in its line
  reg [2:0] lane_slot[0:LANES-1];
  reg [3:0] lane_off[0:LANES-1];
  integer u;
  always @(*) begin
    for (u = 0; u < LANES; u = u + 1) begin
      lane_slot[u] = lane_src[u][0] ? (open_count_reg[2:0] + u[2:0]) : 3'd0;
      lane_off[u]  = lane_src[u][0] ? src_off[0][u][3:0] : 4'd0;
      for (v = 0; v < LANES; v = v + 1) begin
        if (lane_src[u][v+1]) begin
          lane_slot[u] = lane_slot[u] | (u[2:0] - v[2:0]);
          lane_off[u]  = lane_off[u] | src_off[v+1][u][3:0];
        end
      end
    end
  end


  // Set and low PC bits of a line source
  function [8:0] low_of;
    input [SRC_W-1:0] want;
    input [8:0] held;
    input [LANES*VW-1:0] pcs;
    integer m;
    begin
      low_of = want[0] ? held : 9'd0;
      for (m = 0; m < LANES; m = m + 1) begin
        if (want[m+1]) low_of = low_of | pcs[VW*m+1+:9];
      end
    end
  endfunction

  function flushed_of;
    input [SRC_W-1:0] want;
    input held;
    input [LANES-1:0] lanes;
    begin
      flushed_of = (want[0] && held) || |(want[SRC_W-1:1] & lanes);
    end
  endfunction

  wire [8:0] open_low = low_of(source, open_low_reg, in_pc_reg);
  wire open_flushed = flushed_of(
      source, probed(open_low_reg[8:4], probe_valid, probe_line, probe_before), lane_flushed
  );

  // Last instruction of the beat, for the next beat's first one
  reg beat_any;
  reg [VW-1:0] beat_pc;
  reg beat_rvc;
  reg beat_fused;
  reg [1:0] beat_head;
  reg [4:0] beat_rd;
  reg beat_known;
  integer n;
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
        beat_fused = in_fused_reg[n];
        beat_head  = in_head_reg[n];
        beat_rd    = lane_uop[n][11:7];
        beat_known = !too_long[n];
      end

    end
  end

  // Lane 0 of the next beat against this beat's last instruction
  wire cap_cont0 = beat_known && follows(
      beat_pc[VW-1:1], beat_rvc, beat_fused, fbo_lane_pc[0][VW-1:1]
  );
  wire cap_split0 = cap_cont0 && splits(
      beat_pc[VW-1:5],
      beat_fused,
      beat_head,
      beat_rd,
      fbo_lane_pc[0][VW-1:1],
      fbo_lane_uop[0][`BR_UOP_RVC],
      fbo_lane_uop[0][`BR_UOP_KIND],
      fbo_lane_uop[0][`BR_UOP_INSN]
  );

  always @(posedge clk) begin
    in_cont0_reg  <= cap_cont0;
    in_split0_reg <= cap_split0;
  end

  always @(posedge clk) begin
    if (rst || !beat_any) begin
      open_source_reg <= {{LANES{1'b0}}, 1'b1};
    end else begin
      open_source_reg <= source;
    end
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
      open_low_reg       <= open_low;
      open_count_reg     <= count;
      open_bad_reg       <= bad || open_flushed;
      open_end_known_reg <= end_known;
      open_end_reg       <= end_off;
      if (!source[0]) open_priv_reg <= priv;
      last_pc_reg    <= beat_pc;
      last_rvc_reg   <= beat_rvc;
      last_fused_reg <= beat_fused;
      last_head_reg  <= beat_head;
      last_rd_reg    <= beat_rd;
    end else if (probed(open_low_reg[8:4], probe_valid, probe_line, probe_before)) begin
      open_bad_reg <= 1'b1;
    end
  end

  // Gather stage and fill buffer
  reg [LANES*SRC_W-1:0] walk_src;
  reg [LANES*3-1:0] walk_slot;
  reg [LANES*4-1:0] walk_off;
  reg [LANES*VBW-1:0] walk_vb_off;
  reg [LANES*VBW-1:0] walk_vb_end;
  integer q;
  always @(*) begin
    for (q = 0; q < LANES; q = q + 1) begin
      walk_src[SRC_W*q+:SRC_W] = lane_src[q];
      walk_slot[3*q+:3]        = lane_slot[q];
      walk_off[4*q+:4]         = lane_off[q];
      walk_vb_off[VBW*q+:VBW]  = lane_vb_off[q];
      walk_vb_end[VBW*q+:VBW]  = lane_vb_end[q];
    end
  end

  br_uoc_gather u_gather (
      .clk              (clk),
      .rst              (rst),
      .enable           (enable),
      .priv             (priv),
      .flush_all        (flush_all),
      .probe_valid      (probe_valid),
      .probe_line       (probe_line),
      .walk_valid       (beat_any),
      .walk_used        (lane_used),
      .walk_src         (walk_src),
      .walk_slot        (walk_slot),
      .walk_off         (walk_off),
      .walk_uop         (in_uop_reg),
      .walk_pc          (in_pc_reg),
      .walk_held_count  (open_count_reg),
      .walk_open_src    (source),
      .walk_cut         (event_cut),
      .walk_cut_good    (event_good),
      .walk_cut_src     (event_src_flat),
      .walk_cut_from    (event_from_flat),
      .walk_vb_off      (walk_vb_off),
      .walk_vb_end      (walk_vb_end),
      .walk_held_end    (open_end_reg[VBW-1:0]),
      .walk_held_priv   (open_priv_reg),
      .walk_flushed     (lane_flushed),
      .walk_held_flushed(probed(open_low_reg[8:4], probe_valid, probe_line, probe_before)),
      .fh_valid         (fh_valid),
      .fh_pc            (fh_pc),
      .fh_priv          (fh_priv),
      .fh_vb            (fh_vb),
      .fh_uop           (fh_uop),
      .fh_pop           (fh_pop)
  );

endmodule
