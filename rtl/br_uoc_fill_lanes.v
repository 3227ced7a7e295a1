// Lane facts of a D4 beat for the micro-op cache fill builder: whether each
// lane follows the one before, splits a fusion pair or starts an
// instruction, and its halfword offsets from every lane and from the entry
// of the open line. They need no walk state beyond the open line and the
// last instruction walked, so they are worked out before the beat register.
`include "br_defs.vh"

module br_uoc_fill_lanes (
    input wire clk,
    input wire rst,

    input wire enable,
    input wire flush_all,
    input wire probe_open,

    // D4 beat
    input wire [          `BR_DEC_WIDTH-1:0] fbo_valid,
    input wire [`BR_DEC_WIDTH*`BR_UOP_W-1:0] fbo_uop,
    input wire [ `BR_DEC_WIDTH*`BR_VA_W-1:0] fbo_pc,
    input wire [          `BR_DEC_WIDTH-1:0] fbo_taken,
    input wire [          `BR_DEC_WIDTH-1:0] fbo_entry,
    input wire [          `BR_DEC_WIDTH-1:0] fbo_cacheable,

    // Open line and the last instruction the walk has seen
    input wire [         5:0] open_low,
    input wire [         3:0] open_count,
    input wire                beat_known,
    input wire [`BR_VA_W-1:1] beat_pc,
    input wire                beat_rvc,
    input wire                beat_fused,
    input wire [         1:0] beat_head,
    input wire [         4:0] beat_rd,

    // Beat register
    output wire [                    `BR_DEC_WIDTH-1:0] in_valid,
    output wire [          `BR_DEC_WIDTH*`BR_UOP_W-1:0] in_uop,
    output wire [           `BR_DEC_WIDTH*`BR_VA_W-1:0] in_pc,
    output wire [                    `BR_DEC_WIDTH-1:0] in_entry,
    output wire                                         in_poison,
    output wire [                    `BR_DEC_WIDTH-1:0] in_first,
    output wire [                    `BR_DEC_WIDTH-1:0] in_two,
    output wire [                    `BR_DEC_WIDTH-1:0] in_fused,
    output wire [                    `BR_DEC_WIDTH-1:0] in_taken,
    output wire [                    `BR_DEC_WIDTH-1:0] in_ok,
    output wire [                  `BR_DEC_WIDTH*2-1:0] in_head,
    output wire                                         in_cont0,
    output wire                                         in_split0,
    output wire [                    `BR_DEC_WIDTH-1:0] in_cont1,
    output wire [                    `BR_DEC_WIDTH-1:0] in_cont2,
    output wire [                    `BR_DEC_WIDTH-1:0] in_split1,
    output wire [                    `BR_DEC_WIDTH-1:0] in_split2,
    output wire [    `BR_DEC_WIDTH*`BR_DEC_WIDTH*6-1:0] in_off,
    output wire [    `BR_DEC_WIDTH*`BR_DEC_WIDTH*6-1:0] in_end,
    output wire [(`BR_DEC_WIDTH+1)*`BR_DEC_WIDTH*6-1:0] in_hoff,
    output wire [(`BR_DEC_WIDTH+1)*`BR_DEC_WIDTH*6-1:0] in_hend,
    output wire [  (`BR_DEC_WIDTH+1)*`BR_DEC_WIDTH-1:0] in_hfar,
    output wire [  (`BR_DEC_WIDTH+1)*`BR_DEC_WIDTH-1:0] in_hend_far,
    output wire [      `BR_DEC_WIDTH*`BR_DEC_WIDTH-1:0] in_far_before,
    output wire [      `BR_DEC_WIDTH*`BR_DEC_WIDTH-1:0] in_far_after
);

  localparam LANES = `BR_DEC_WIDTH;
  localparam UW = `BR_UOP_W;
  localparam VW = `BR_VA_W;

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

  // Lane b follows lane a, whose length counts both halves of a fused pair
  function follows;
    input [VW-1:1] a_pc;
    input a_rvc;
    input a_fused;
    input a_brvc;
    input [VW-1:1] b_pc;
    reg [4:0] step;
    reg [4:0] length;
    reg upper;
    begin
      step = b_pc[5:1] - a_pc[5:1];
      upper = (b_pc[5:1] < a_pc[5:1]) ?
          one_higher(b_pc[VW-1:6], a_pc[VW-1:6]) : (b_pc[VW-1:6] == a_pc[VW-1:6]);
      length = (a_rvc ? 5'd1 : 5'd2) + (!a_fused ? 5'd0 : a_brvc ? 5'd1 : 5'd2);
      follows = upper && (step == length);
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

  // Lane facts
  reg     [   LANES-1:0] in_valid_reg;
  reg     [LANES*VW-1:0] in_pc_reg;
  reg     [   LANES-1:0] cap_first;
  reg     [   LANES-1:0] cap_two;
  reg     [   LANES-1:0] cap_fused;
  reg     [         5:0] cap_len      [0:LANES-1];
  reg     [   LANES-1:0] cap_taken;
  reg     [   LANES-1:0] cap_ok;
  reg     [         1:0] cap_head     [0:LANES-1];
  reg     [   LANES-1:0] cap_cont1;
  reg     [   LANES-1:0] cap_cont2;
  reg     [   LANES-1:0] cap_split1;
  reg     [   LANES-1:0] cap_split2;
  reg     [         5:0] cap_off      [0:LANES-1] [0:LANES-1];
  reg     [         5:0] cap_end      [0:LANES-1] [0:LANES-1];
  reg     [         5:0] cap_hoff     [  0:LANES] [0:LANES-1];
  reg     [         5:0] cap_hend     [  0:LANES] [0:LANES-1];
  reg     [         3:0] cap_count    [  0:LANES];
  reg     [         3:0] walk_lanes;
  reg     [   LANES-1:0] cap_hfar     [  0:LANES];
  reg     [   LANES-1:0] cap_hend_far [  0:LANES];
  reg     [         4:0] cap_fill;
  integer                i;
  integer                j;
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      cap_first[i] = !((fbo_lane_uop[i][`BR_UOP_KIND] == `BR_KIND_CRACK) && (fbo_lane_uop[i][`BR_UOP_PART] != 2'd0));
      cap_two[i] = !fbo_lane_uop[i][`BR_UOP_LAST] && (i < LANES - 1) && fbo_lane_uop[(i+1)%LANES][`BR_UOP_LAST];
      cap_fused[i] = (fbo_lane_uop[i][`BR_UOP_KIND] == `BR_KIND_FUSED);
      cap_len[i] = (fbo_lane_uop[i][`BR_UOP_RVC] ? 6'd1 : 6'd2) +
          (!cap_fused[i] ? 6'd0 : fbo_lane_uop[i][`BR_UOP_BRVC] ? 6'd1 : 6'd2);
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
          fbo_lane_uop[(i+LANES-1)%LANES][`BR_UOP_BRVC],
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
          fbo_lane_uop[(i+LANES-2)%LANES][`BR_UOP_BRVC],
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
        cap_end[j][i] = cap_off[j][i] + cap_len[i];
      end

      // Offsets from each entry the open line may have next
      cap_hoff[0][i] = fbo_lane_pc[i][6:1] - open_low[5:0];
      for (j = 0; j < LANES; j = j + 1)
      cap_hoff[j+1][i] = fbo_lane_pc[i][6:1] - in_pc_reg[VW*j+1+:6];
      for (j = 0; j <= LANES; j = j + 1) cap_hend[j][i] = cap_hoff[j][i] + cap_len[i];
    end

    // Held line counts and size cuts for each source. fbo_valid comes late
    // from the micro-op queue's ready, so only the beat register takes it: a
    // two-part instruction whose second lane is not valid never joins a
    // line, whatever its size.
    walk_lanes = 4'd0;
    for (j = 0; j < LANES; j = j + 1) walk_lanes = walk_lanes + {3'd0, in_valid_reg[j]};
    cap_count[0] = open_count + walk_lanes;
    for (j = 0; j < LANES; j = j + 1) cap_count[j+1] = walk_lanes - j[3:0];
    for (j = 0; j <= LANES; j = j + 1) begin
      for (i = 0; i < LANES; i = i + 1) begin
        cap_fill = {1'b0, cap_count[j]} + i[4:0] + (cap_two[i] ? 5'd2 : 5'd1);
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
  reg     [         1:0] in_head_reg      [0:LANES-1];
  reg     [   LANES-1:0] in_cont1_reg;
  reg     [   LANES-1:0] in_cont2_reg;
  reg     [   LANES-1:0] in_split1_reg;
  reg     [   LANES-1:0] in_split2_reg;
  reg     [         5:0] in_off_reg       [0:LANES-1] [0:LANES-1];
  reg     [   LANES-1:0] in_far_before_reg[0:LANES-1];
  reg     [   LANES-1:0] in_far_after_reg [0:LANES-1];
  reg     [         5:0] in_end_reg       [0:LANES-1] [0:LANES-1];
  reg     [         5:0] in_hoff_reg      [  0:LANES] [0:LANES-1];
  reg     [         5:0] in_hend_reg      [  0:LANES] [0:LANES-1];
  reg     [   LANES-1:0] in_hfar_reg      [  0:LANES];
  reg     [   LANES-1:0] in_hend_far_reg  [  0:LANES];

  // A beat that leaves D4 while a probe is open, in a flush cycle or in the
  // cycle after either may hold bytes read before them that br_dec has not
  // marked yet, so every line it touches is dropped. br_uoc keeps
  // probe_open high for that last cycle.
  integer                r;
  always @(posedge clk) begin
    // Lane starts and the size cuts of a line opened at each lane are
    // registered with the valid bits applied, so most of the walk's cut
    // terms start from a single flop.
    for (j = 0; j < LANES; j = j + 1) begin
      if (rst || flush_all || !enable) begin
        in_far_before_reg[j] <= {LANES{1'b0}};
        in_far_after_reg[j]  <= {LANES{1'b0}};
      end else begin
        for (r = 0; r < LANES; r = r + 1) begin
          in_far_before_reg[j][r] <= fbo_valid[r] && cap_first[r] && (cap_off[j][r][5] || cap_off[j][r][4]);
          in_far_after_reg[j][r] <= fbo_valid[r] && cap_first[r] && !cap_fused[r] &&
              (cap_head[r] == HEAD_NONE) && (cap_end[j][r][5] || cap_end[j][r][4]);
        end
      end
    end
    if (rst || flush_all || !enable) begin
      in_valid_reg <= {LANES{1'b0}};
      in_first_reg <= {LANES{1'b0}};
    end else begin
      in_valid_reg <= fbo_valid;
      in_first_reg <= fbo_valid & cap_first;
    end
    in_uop_reg    <= fbo_uop;
    in_pc_reg     <= fbo_pc;
    in_entry_reg  <= fbo_entry;
    in_poison_reg <= probe_open || flush_all;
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

  // BRVC of the walk's last instruction, picked from the same lanes as the
  // rest of the beat_ inputs
  reg beat_brvc;
  reg last_brvc_reg;
  integer lane;
  always @(*) begin
    beat_brvc = last_brvc_reg;
    for (lane = 0; lane < LANES; lane = lane + 1)
    if (in_first_reg[lane]) beat_brvc = in_uop_reg[UW*lane+`BR_UOP_BRVC];
  end

  always @(posedge clk) last_brvc_reg <= beat_brvc;

  // Lane 0 of the next beat against this beat's last instruction
  wire cap_cont0 = beat_known && follows(
      beat_pc[VW-1:1], beat_rvc, beat_fused, beat_brvc, fbo_lane_pc[0][VW-1:1]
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

  // Beat register out
  assign in_valid  = in_valid_reg;
  assign in_uop    = in_uop_reg;
  assign in_pc     = in_pc_reg;
  assign in_entry  = in_entry_reg;
  assign in_poison = in_poison_reg;
  assign in_first  = in_first_reg;
  assign in_two    = in_two_reg;
  assign in_fused  = in_fused_reg;
  assign in_taken  = in_taken_reg;
  assign in_ok     = in_ok_reg;
  assign in_cont0  = in_cont0_reg;
  assign in_split0 = in_split0_reg;
  assign in_cont1  = in_cont1_reg;
  assign in_cont2  = in_cont2_reg;
  assign in_split1 = in_split1_reg;
  assign in_split2 = in_split2_reg;

  genvar a;
  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_out_lane
      assign in_head[2*b+:2] = in_head_reg[b];
      for (a = 0; a < LANES; a = a + 1) begin : g_from_lane
        assign in_off[6*(LANES*a+b)+:6] = in_off_reg[a][b];
        assign in_far_before[LANES*a+b] = in_far_before_reg[a][b];
        assign in_far_after[LANES*a+b]  = in_far_after_reg[a][b];
        assign in_end[6*(LANES*a+b)+:6] = in_end_reg[a][b];
      end
      for (a = 0; a <= LANES; a = a + 1) begin : g_from_source
        assign in_hoff[6*(LANES*a+b)+:6] = in_hoff_reg[a][b];
        assign in_hend[6*(LANES*a+b)+:6] = in_hend_reg[a][b];
        assign in_hfar[LANES*a+b]        = in_hfar_reg[a][b];
        assign in_hend_far[LANES*a+b]    = in_hend_far_reg[a][b];
      end
    end
  endgenerate

endmodule
