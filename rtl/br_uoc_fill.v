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
    input  wire                              fh_pop,

    // Entry behind the head, and how close the buffer is to overflowing
    output wire                  fn_valid,
    output wire [  `BR_VA_W-1:0] fn_pc,
    output wire [`BR_PRIV_W-1:0] fn_priv,
    output wire                  fill_full,
    output wire                  fill_near,

    // Fill line events
    output wire [3:0] cnt_lines,
    output wire [1:0] cnt_full,
    output wire [1:0] cnt_flushed
);

  localparam LANES = `BR_DEC_WIDTH;
  localparam UW = `BR_UOP_W;
  localparam VW = `BR_VA_W;
  localparam VBW = `BR_UOC_VB_W;
  localparam PRW = `BR_PRIV_W;
  // Line sources in a beat, one-hot: bit 0 is the line open from earlier
  // beats, bit 1 + i a line started at lane i
  localparam SRC_W = `BR_UOC_SRC_W;
  localparam SOURCES = LANES + 1;
  localparam HEAD_NONE = 2'd0;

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

  // Lane facts and the beat register
  wire [          LANES-1:0] in_valid_reg;
  wire [       LANES*UW-1:0] in_uop_reg;
  wire [       LANES*VW-1:0] in_pc_reg;
  wire [          LANES-1:0] in_entry_reg;
  wire                       in_poison_reg;
  wire [          LANES-1:0] in_first_reg;
  wire [          LANES-1:0] in_two_reg;
  wire [          LANES-1:0] in_fused_reg;
  wire [          LANES-1:0] in_taken_reg;
  wire [          LANES-1:0] in_ok_reg;
  wire [        LANES*2-1:0] in_head_flat;
  wire                       in_cont0_reg;
  wire                       in_split0_reg;
  wire [          LANES-1:0] in_cont1_reg;
  wire [          LANES-1:0] in_cont2_reg;
  wire [          LANES-1:0] in_split1_reg;
  wire [          LANES-1:0] in_split2_reg;
  wire [  LANES*LANES*6-1:0] in_off_flat;
  wire [  LANES*LANES*6-1:0] in_end_flat;
  wire [SOURCES*LANES*6-1:0] in_hoff_flat;
  wire [SOURCES*LANES*6-1:0] in_hend_flat;
  wire [  SOURCES*LANES-1:0] in_hfar_flat;
  wire [  SOURCES*LANES-1:0] in_hend_far_flat;
  wire [    LANES*LANES-1:0] in_far_before;
  wire [    LANES*LANES-1:0] in_far_after;
  reg  [                8:0] open_low_reg;
  reg  [            LANES:0] open_source_reg;
  reg  [                3:0] open_count_reg;
  reg                        beat_any;
  reg  [             VW-1:0] beat_pc;
  reg                        beat_rvc;
  reg                        beat_fused;
  reg  [                1:0] beat_head;
  reg  [                4:0] beat_rd;
  reg                        beat_known;

  br_uoc_fill_lanes u_lanes (
      .clk          (clk),
      .rst          (rst),
      .enable       (enable),
      .flush_all    (flush_all),
      .probe_open   (probe_open),
      .fbo_valid    (fbo_valid),
      .fbo_uop      (fbo_uop),
      .fbo_pc       (fbo_pc),
      .fbo_taken    (fbo_taken),
      .fbo_entry    (fbo_entry),
      .fbo_cacheable(fbo_cacheable),
      .open_low     (open_low_reg[5:0]),
      .open_count   (open_count_reg),
      .beat_known   (beat_known),
      .beat_pc      (beat_pc[VW-1:1]),
      .beat_rvc     (beat_rvc),
      .beat_fused   (beat_fused),
      .beat_head    (beat_head),
      .beat_rd      (beat_rd),
      .in_valid     (in_valid_reg),
      .in_uop       (in_uop_reg),
      .in_pc        (in_pc_reg),
      .in_entry     (in_entry_reg),
      .in_poison    (in_poison_reg),
      .in_first     (in_first_reg),
      .in_two       (in_two_reg),
      .in_fused     (in_fused_reg),
      .in_taken     (in_taken_reg),
      .in_ok        (in_ok_reg),
      .in_head      (in_head_flat),
      .in_cont0     (in_cont0_reg),
      .in_split0    (in_split0_reg),
      .in_cont1     (in_cont1_reg),
      .in_cont2     (in_cont2_reg),
      .in_split1    (in_split1_reg),
      .in_split2    (in_split2_reg),
      .in_off       (in_off_flat),
      .in_end       (in_end_flat),
      .in_hoff      (in_hoff_flat),
      .in_hend      (in_hend_flat),
      .in_hfar      (in_hfar_flat),
      .in_hend_far  (in_hend_far_flat),
      .in_far_before(in_far_before),
      .in_far_after (in_far_after)
  );

  wire [      1:0] in_head_reg    [0:LANES-1];
  wire [      5:0] in_off_reg     [0:LANES-1] [0:LANES-1];
  wire [      5:0] in_end_reg     [0:LANES-1] [0:LANES-1];
  wire [      5:0] in_hoff_reg    [  0:LANES] [0:LANES-1];
  wire [      5:0] in_hend_reg    [  0:LANES] [0:LANES-1];
  wire [LANES-1:0] in_hfar_reg    [  0:LANES];
  wire [LANES-1:0] in_hend_far_reg[  0:LANES];

  genvar a;
  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_in_lane
      assign in_head_reg[b] = in_head_flat[2*b+:2];
      for (a = 0; a < LANES; a = a + 1) begin : g_from_lane
        assign in_off_reg[a][b] = in_off_flat[6*(LANES*a+b)+:6];
        assign in_end_reg[a][b] = in_end_flat[6*(LANES*a+b)+:6];
      end
      for (a = 0; a <= LANES; a = a + 1) begin : g_from_source
        assign in_hoff_reg[a][b] = in_hoff_flat[6*(LANES*a+b)+:6];
        assign in_hend_reg[a][b] = in_hend_flat[6*(LANES*a+b)+:6];
        assign in_hfar_reg[a][b] = in_hfar_flat[LANES*a+b];
        assign in_hend_far_reg[a][b] = in_hend_far_flat[LANES*a+b];
      end
    end
  endgenerate

  // Walk state: the open line and the last instruction seen
  reg                 open_reg;
  reg     [  PRW-1:0] open_priv_reg;
  reg                 open_bad_reg;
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
  integer             j;
  integer             l;
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      lane_uop[l] = in_uop_reg[UW*l+:UW];
      lane_pc[l]  = in_pc_reg[VW*l+:VW];
    end
    for (l = 0; l < LANES; l = l + 1) begin
      first[l] = in_first_reg[l];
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
    // that starts an instruction. A line opened in this beat has them from
    // the beat register.
    for (x = 0; x < LANES; x = x + 1) begin
      breaks[x] = in_entry_reg[x] || !contig[x] || too_long[x];
      for (y = 0; y <= LANES; y = y + 1) begin
        if (y == 0) begin
          size_before[x][y] = first[x] && held_far[x];
          size_after[x][y]  = first[x] && !in_fused_reg[x] && (in_head_reg[x] == HEAD_NONE) && held_end_far[x];
        end else begin
          size_before[x][y] = in_far_before[LANES*(y-1)+x];
          size_after[x][y]  = in_far_after[LANES*(y-1)+x];
        end
      end
    end
  end

  // Sources of a finished line's VB
  localparam FROM_END = `BR_UOC_FROM_END;
  localparam FROM_OFF = `BR_UOC_FROM_OFF;
  localparam FROM_HELD = `BR_UOC_FROM_HELD;
  localparam EVENTS = 2 * LANES;

  wire held_bad = open_bad_reg || (open_priv_reg != priv);

  // Line starts that need no walk state. A lane index is one-hot here, zero
  // for none. A line opens at lane m when the chain holds (open_at), or at
  // a stream entry whatever the chain (at_entry).
  reg [LANES-1:0] open_at;
  reg [LANES-1:0] at_entry;
  reg [LANES-1:0] next_entry[0:LANES];
  reg [LANES-1:0] next_first[0:LANES];
  reg [LANES-1:0] prev_first[0:LANES-1];
  reg [LANES-1:0] after_event[0:EVENTS-1];
  reg [LANES-1:0] upto_event[0:EVENTS-1];
  integer i;
  integer t;
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      open_at[i] = first[i] && !too_long[i] && (in_entry_reg[i] || contig[i]);
      at_entry[i] = first[i] && !too_long[i] && in_entry_reg[i];
    end
    next_entry[LANES] = {LANES{1'b0}};
    next_first[LANES] = {LANES{1'b0}};
    for (i = LANES - 1; i >= 0; i = i - 1) begin
      next_entry[i] = at_entry[i] ? ({{(LANES - 1) {1'b0}}, 1'b1} << i) : next_entry[i+1];
      next_first[i] = first[i] ? ({{(LANES - 1) {1'b0}}, 1'b1} << i) : next_first[i+1];
    end
    prev_first[0] = {LANES{1'b0}};
    for (i = 1; i < LANES; i = i + 1)
    prev_first[i] = first[i-1] ? ({{(LANES - 1) {1'b0}}, 1'b1} << (i - 1)) : prev_first[i-1];

    // Where the next line opens after a cut. In front of lane k the chain
    // is lane k's contiguity. After a taken end it is broken, after a size
    // cut it carries to the next instruction.
    for (i = 0; i < LANES; i = i + 1) begin
      after_event[2*i]   = open_at[i] ? ({{(LANES - 1) {1'b0}}, 1'b1} << i) : next_entry[i+1];
      after_event[2*i+1] = next_entry[i+1];
      if (!in_taken_reg[i]) begin
        for (t = i + 1; t < LANES; t = t + 1) begin
          if (next_first[i+1][t])
            after_event[2*i+1] = open_at[t] ? ({{(LANES - 1) {1'b0}}, 1'b1} << t) : next_entry[t+1];
        end
      end
      upto_event[2*i]   = ~({LANES{1'b1}} << i);
      upto_event[2*i+1] = ~({LANES{1'b1}} << (i + 1));
    end
  end

  // For each source of a line: its first cut, the lanes it holds and the
  // line that opens after it. Source 0 is the line held from earlier beats,
  // source 1 + s a line opened at lane s.
  reg [EVENTS-1:0] cut_of[0:LANES];
  reg [LANES-1:0] lanes_of[0:LANES];
  reg [LANES-1:0] next_of[0:LANES];
  reg [EVENTS-1:0] cuts;
  integer z;
  always @(*) begin
    for (z = 0; z <= LANES; z = z + 1) begin
      for (t = 0; t < LANES; t = t + 1) begin
        cuts[2*t] = ((first[t] && breaks[t]) || size_before[t][z]) && ((z == 0) || (t >= z));
        cuts[2*t+1] = ((first[t] && in_taken_reg[t]) || size_after[t][z]) && ((z == 0) || (t >= z - 1));
      end
      cut_of[z]   = cuts & ~(cuts - 1'b1);
      lanes_of[z] = (z == 0) ? {LANES{1'b1}} : ({LANES{1'b1}} << (z - 1));
      next_of[z]  = {LANES{1'b0}};
      if (cuts != {EVENTS{1'b0}}) begin
        for (t = 0; t < EVENTS; t = t + 1) begin
          if (cut_of[z][t]) begin
            lanes_of[z] = lanes_of[z] & upto_event[t];
            next_of[z]  = after_event[t];
          end
        end
      end
    end
  end

  // Every line start the beat reaches from one start, by doubling: reach1
  // holds the starts up to one step on, reach2 up to two, reach4 up to four
  // and reach up to eight, more than a beat can hold
  reg [LANES-1:0] step1 [0:LANES-1];
  reg [LANES-1:0] step2 [0:LANES-1];
  reg [LANES-1:0] step4 [0:LANES-1];
  reg [LANES-1:0] reach1[0:LANES-1];
  reg [LANES-1:0] reach2[0:LANES-1];
  reg [LANES-1:0] reach4[0:LANES-1];
  reg [LANES-1:0] reach [0:LANES-1];
  always @(*) begin
    for (z = 0; z < LANES; z = z + 1) begin
      step1[z]  = next_of[z+1];
      reach1[z] = ({{(LANES - 1) {1'b0}}, 1'b1} << z) | step1[z];
    end
    for (z = 0; z < LANES; z = z + 1) begin
      step2[z]  = {LANES{1'b0}};
      reach2[z] = reach1[z];
      for (t = 0; t < LANES; t = t + 1) begin
        if (step1[z][t]) begin
          step2[z]  = step2[z] | step1[t];
          reach2[z] = reach2[z] | reach1[t];
        end
      end
    end
    for (z = 0; z < LANES; z = z + 1) begin
      step4[z]  = {LANES{1'b0}};
      reach4[z] = reach2[z];
      for (t = 0; t < LANES; t = t + 1) begin
        if (step2[z][t]) begin
          step4[z]  = step4[z] | step2[t];
          reach4[z] = reach4[z] | reach2[t];
        end
      end
    end
    for (z = 0; z < LANES; z = z + 1) begin
      reach[z] = reach4[z];
      for (t = 0; t < LANES; t = t + 1) if (step4[z][t]) reach[z] = reach[z] | reach4[t];
    end
  end

  // The walk: the held line, then the lines it leads to
  reg [LANES-1:0] start_first;
  reg [LANES-1:0] starts;
  reg [LANES:0] line_on;
  reg [LANES:0] line_bad;
  reg [LANES:0] lane_line[0:LANES-1];
  reg [LANES-1:0] lane_used;
  reg [SRC_W-1:0] lane_src[0:LANES-1];
  reg [2*LANES-1:0] event_cut;
  reg [SRC_W-1:0] event_src[0:2*LANES-1];
  reg [4:0] event_from[0:2*LANES-1];
  reg [2*LANES-1:0] event_good;
  reg [VBW-1:0] lane_vb_off[0:LANES-1];
  reg [VBW-1:0] lane_vb_end[0:LANES-1];
  reg open;
  reg chain;
  reg bad;
  reg [5:0] end_off;
  reg [LANES:0] source;
  reg cut_bad;
  reg [LANES:0] line_open;
  integer k;
  always @(*) begin
    // First line of the beat when none is held
    start_first = {LANES{1'b0}};
    for (t = 0; t < LANES; t = t + 1) begin
      if (next_first[0][t])
        start_first = (!too_long[t] && (in_entry_reg[t] || (chain_reg && contig[t]))) ?
            ({{(LANES - 1) {1'b0}}, 1'b1} << t) : next_entry[t+1];
    end
    starts = {LANES{1'b0}};
    for (t = 0; t < LANES; t = t + 1) begin
      if (open_reg ? next_of[0][t] : start_first[t]) starts = starts | reach[t];
    end
    line_on = {starts, open_reg};
    for (y = 0; y <= LANES; y = y + 1)
    line_bad[y] = ((y == 0) && held_bad) || |(lanes_of[y] & first & lane_bad);

    // Lanes of each line; the second part of a two-part instruction goes
    // with its first
    for (k = 0; k < LANES; k = k + 1) begin
      for (y = 0; y <= LANES; y = y + 1) lane_line[k][y] = line_on[y] && first[k] && lanes_of[y][k];
    end
    for (k = 0; k < LANES; k = k + 1) begin
      lane_src[k] = lane_line[k];
      if ((k >= 1) && two_part[(k+LANES-1)%LANES])
        lane_src[k] = lane_src[k] | lane_line[(k+LANES-1)%LANES];
      lane_used[k]   = |lane_src[k];
      lane_vb_end[k] = {VBW{1'b0}};
      for (y = 0; y <= LANES; y = y + 1)
      if (lane_line[k][y]) lane_vb_end[k] = lane_vb_end[k] | src_end[y][k][VBW-1:0];
    end

    // Cut events and whether each finished line is written
    for (k = 0; k < 2 * LANES; k = k + 1) begin
      event_cut[k] = 1'b0;
      event_src[k] = {SRC_W{1'b0}};
      cut_bad = 1'b0;
      for (y = 0; y <= LANES; y = y + 1) begin
        if (line_on[y] && cut_of[y][k]) begin
          event_cut[k] = 1'b1;
          event_src[k] = event_src[k] | ({{LANES{1'b0}}, 1'b1} << y);
          cut_bad = cut_bad | line_bad[y];
        end
      end
      if (k % 2 == 0) begin
        event_good[k] = !cut_bad && !split[k/2];
        if (breaks[k/2]) begin
          event_from[k] = {(prev_first[k/2] != {LANES{1'b0}}) ? FROM_END : FROM_HELD, 3'd0};
          for (t = 0; t < LANES; t = t + 1)
          if (prev_first[k/2][t]) event_from[k] = {FROM_END, t[2:0]};
        end else begin
          event_from[k] = {FROM_OFF, k[3:1]};
        end
      end else begin
        event_good[k] = !cut_bad;
        event_from[k] = {FROM_END, k[3:1]};
      end
    end
    for (k = 0; k < LANES; k = k + 1) begin
      lane_vb_off[k] = {VBW{1'b0}};
      for (y = 0; y <= LANES; y = y + 1)
      if (line_on[y] && cut_of[y][2*k]) lane_vb_off[k] = lane_vb_off[k] | src_off[y][k][VBW-1:0];
    end

    // State for the next beat. A line without a cut is the last of the
    // beat and stays open; the state of a closed line is never read.
    for (y = 0; y <= LANES; y = y + 1) line_open[y] = line_on[y] && (cut_of[y] == {EVENTS{1'b0}});
    open = |line_open;
    source = open ? line_open : {{LANES{1'b0}}, 1'b1};
    bad = |(line_open & line_bad);
    chain = open;
    for (k = 0; k < LANES; k = k + 1) begin
      if (event_cut[2*k+1] && !in_taken_reg[k] && (next_first[k+1] == {LANES{1'b0}})) chain = 1'b1;
    end
    end_off   = open_end_reg;
    for (k = 0; k < LANES; k = k + 1) begin
      if (first[k] && (next_first[k+1] == {LANES{1'b0}})) begin
        end_off   = 6'd0;
        for (y = 0; y <= LANES; y = y + 1) if (line_open[y]) end_off = end_off | src_end[y][k];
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

  // A beat in the walk. This copy of any in_valid_reg bit keeps the fill
  // buffer's look-ahead off the walk's own start signals, which are the
  // builder's tightest paths.
  reg walk_busy_reg;
  always @(posedge clk) begin
    if (rst || flush_all || !enable) walk_busy_reg <= 1'b0;
    else walk_busy_reg <= |fbo_valid;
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
      .walk_busy        (walk_busy_reg),
      .fh_valid         (fh_valid),
      .fh_pc            (fh_pc),
      .fh_priv          (fh_priv),
      .fh_vb            (fh_vb),
      .fh_uop           (fh_uop),
      .fh_pop           (fh_pop),
      .fn_valid         (fn_valid),
      .fn_pc            (fn_pc),
      .fn_priv          (fn_priv),
      .fill_full        (fill_full),
      .fill_near        (fill_near),
      .cnt_lines        (cnt_lines),
      .cnt_full         (cnt_full),
      .cnt_flushed      (cnt_flushed)
  );

endmodule
