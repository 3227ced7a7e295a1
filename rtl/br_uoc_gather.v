// Micro-op cache gather stage and three-line fill buffer. The first two lines
// that the builder's walk finished in a beat are gathered with LOFF in
// place and join the buffer behind the lines still waiting there. Every
// selection here is a one-hot AND-OR, so no serial count sits in front of the
// buffer's wide data muxes.
`include "br_defs.vh"

module br_uoc_gather (
    input wire clk,
    input wire rst,

    input wire                  enable,
    input wire [`BR_PRIV_W-1:0] priv,
    input wire                  flush_all,
    input wire                  probe_valid,

    // Walk results of one beat
    input wire                                     walk_valid,
    input wire [                `BR_DEC_WIDTH-1:0] walk_used,
    input wire [  `BR_DEC_WIDTH*`BR_UOC_SRC_W-1:0] walk_src,
    input wire [              `BR_DEC_WIDTH*3-1:0] walk_slot,
    input wire [              `BR_DEC_WIDTH*4-1:0] walk_off,
    input wire [      `BR_DEC_WIDTH*`BR_UOP_W-1:0] walk_uop,
    input wire [       `BR_DEC_WIDTH*`BR_VA_W-1:0] walk_pc,
    input wire [                              3:0] walk_held_count,
    input wire [                `BR_UOC_SRC_W-1:0] walk_open_src,
    input wire [              2*`BR_DEC_WIDTH-1:0] walk_cut,
    input wire [              2*`BR_DEC_WIDTH-1:0] walk_cut_good,
    input wire [2*`BR_DEC_WIDTH*`BR_UOC_SRC_W-1:0] walk_cut_src,
    input wire [            2*`BR_DEC_WIDTH*5-1:0] walk_cut_from,
    input wire [   `BR_DEC_WIDTH*`BR_UOC_VB_W-1:0] walk_vb_off,
    input wire [   `BR_DEC_WIDTH*`BR_UOC_VB_W-1:0] walk_vb_end,
    input wire [                 `BR_UOC_VB_W-1:0] walk_held_end,
    input wire [                   `BR_PRIV_W-1:0] walk_held_priv,
    input wire [                `BR_DEC_WIDTH-1:0] walk_flushed,
    input wire                                     walk_held_flushed,
    input wire                                     walk_busy,

    // Fill buffer head and the entry behind it
    output wire                              fh_valid,
    output wire [              `BR_VA_W-1:0] fh_pc,
    output wire [            `BR_PRIV_W-1:0] fh_priv,
    output wire [          `BR_UOC_VB_W-1:0] fh_vb,
    output wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] fh_uop,
    input  wire                              fh_pop,
    output wire                              fn_valid,
    output wire [              `BR_VA_W-1:0] fn_pc,
    output wire [            `BR_PRIV_W-1:0] fn_priv,
    output wire                              fill_full,
    output wire                              fill_near,

    // Fill line events
    output wire [3:0] cnt_lines,
    output wire [1:0] cnt_full,
    output wire [1:0] cnt_flushed
);

  localparam LANES = `BR_DEC_WIDTH;
  localparam EVENTS = 2 * LANES;
  localparam UOPS = `BR_UOC_UOPS;
  localparam UW = `BR_UOP_W;
  localparam VW = `BR_VA_W;
  localparam VBW = `BR_UOC_VB_W;
  localparam PRW = `BR_PRIV_W;
  localparam LINE_W = UOPS * UW;
  localparam SRC_W = `BR_UOC_SRC_W;
  localparam FROM_END = `BR_UOC_FROM_END;
  localparam FROM_OFF = `BR_UOC_FROM_OFF;
  localparam DEPTH = 3;
  localparam CANDS = DEPTH + 2;

  // Walk results, registered
  reg                    gather_valid_reg;
  reg [       LANES-1:0] gather_used_reg;
  reg [ LANES*SRC_W-1:0] gather_src_reg;
  reg [     LANES*3-1:0] gather_slot_reg;
  reg [     LANES*4-1:0] gather_off_reg;
  reg [    LANES*UW-1:0] gather_uop_reg;
  reg [    LANES*VW-1:0] gather_pc_reg;
  reg [             3:0] gather_held_reg;
  reg [       SRC_W-1:0] gather_open_src_reg;
  reg [      EVENTS-1:0] gather_cut_reg;
  reg [      EVENTS-1:0] gather_cut_good_reg;
  reg [EVENTS*SRC_W-1:0] gather_cut_src_reg;
  reg [    EVENTS*5-1:0] gather_cut_from_reg;
  reg [   LANES*VBW-1:0] gather_vb_off_reg;
  reg [   LANES*VBW-1:0] gather_vb_end_reg;
  reg [         VBW-1:0] gather_held_end_reg;
  reg [       LANES-1:0] gather_flushed_reg;
  reg                    gather_held_flushed_reg;
  reg [         PRW-1:0] gather_held_priv_reg;
  reg [         PRW-1:0] gather_priv_reg;

  always @(posedge clk) begin
    if (rst || flush_all || !enable) gather_valid_reg <= 1'b0;
    else gather_valid_reg <= walk_valid;
    gather_used_reg         <= walk_used;
    gather_src_reg          <= walk_src;
    gather_slot_reg         <= walk_slot;
    gather_off_reg          <= walk_off;
    gather_uop_reg          <= walk_uop;
    gather_pc_reg           <= walk_pc;
    gather_held_reg         <= walk_held_count;
    gather_open_src_reg     <= walk_open_src;
    gather_cut_reg          <= walk_cut;
    gather_cut_good_reg     <= walk_cut_good;
    gather_cut_src_reg      <= walk_cut_src;
    gather_cut_from_reg     <= walk_cut_from;
    gather_vb_off_reg       <= walk_vb_off;
    gather_vb_end_reg       <= walk_vb_end;
    gather_held_end_reg     <= walk_held_end;
    gather_held_priv_reg    <= walk_held_priv;
    gather_priv_reg         <= priv;
    gather_flushed_reg      <= walk_flushed;
    gather_held_flushed_reg <= walk_held_flushed;
  end

  // First and second cut of the beat, one-hot over the events
  reg [EVENTS-1:0] cut_first;
  reg [EVENTS-1:0] cut_second;
  reg [EVENTS-1:0] none_before;
  integer e;
  integer f;
  always @(*) begin
    for (e = 0; e < EVENTS; e = e + 1) begin
      none_before[e] = 1'b1;
      for (f = 0; f < e; f = f + 1) if (gather_cut_reg[f]) none_before[e] = 1'b0;
      cut_first[e] = gather_cut_reg[e] && none_before[e];
    end
    for (e = 0; e < EVENTS; e = e + 1) begin
      cut_second[e] = 1'b0;
      for (f = 0; f < e; f = f + 1) begin
        if (cut_first[f] && ((gather_cut_reg >> (f + 1)) & ~({EVENTS{1'b1}} << (e - f - 1))) == {EVENTS{1'b0}})
          cut_second[e] = gather_cut_reg[e];
      end
    end
  end

  // Finished lines, each as its source and where its VB comes from
  reg [SRC_W-1:0] close_src[0:1];
  reg [4:0] close_from[0:1];
  reg [1:0] close_push;
  integer c;
  always @(*) begin
    close_src[0] = {SRC_W{1'b0}};
    close_src[1] = {SRC_W{1'b0}};
    close_from[0] = 5'd0;
    close_from[1] = 5'd0;
    close_push = 2'b00;
    for (c = 0; c < EVENTS; c = c + 1) begin
      if (cut_first[c]) begin
        close_src[0]  = close_src[0] | gather_cut_src_reg[SRC_W*c+:SRC_W];
        close_from[0] = close_from[0] | gather_cut_from_reg[5*c+:5];
        close_push[0] = close_push[0] | gather_cut_good_reg[c];
      end
      if (cut_second[c]) begin
        close_src[1]  = close_src[1] | gather_cut_src_reg[SRC_W*c+:SRC_W];
        close_from[1] = close_from[1] | gather_cut_from_reg[5*c+:5];
        close_push[1] = close_push[1] | gather_cut_good_reg[c];
      end
    end
  end

  // Micro-ops of a line, LOFF in place. At most one lane fills a slot.
  reg [LINE_W-1:0] held_line_reg;
  reg [    VW-1:0] held_pc_reg;

  function [LINE_W-1:0] gather;
    input [SRC_W-1:0] want;
    input [LINE_W-1:0] held;
    input [3:0] held_count;
    input [LANES*UW-1:0] uops;
    input [LANES*SRC_W-1:0] sources;
    input [LANES*3-1:0] slots;
    input [LANES*4-1:0] offs;
    input [LANES-1:0] used;
    integer s;
    integer t;
    begin
      gather = {LINE_W{1'b0}};
      for (s = 0; s < UOPS; s = s + 1) begin
        if (want[0] && (s < held_count)) gather[UW*s+:UW] = held[UW*s+:UW];
        for (t = 0; t < LANES; t = t + 1) begin
          if (used[t] && |(sources[SRC_W*t+:SRC_W] & want) && (slots[3*t+:3] == s[2:0])) begin
            gather[UW*s+:UW] = gather[UW*s+:UW] | {offs[4*t+:4], uops[UW*t+:UW-4]};
          end
        end
      end
    end
  endfunction

  function [VW-1:0] entry_of;
    input [SRC_W-1:0] want;
    input [VW-1:0] held;
    input [LANES*VW-1:0] pcs;
    integer m;
    begin
      entry_of = want[0] ? held : {VW{1'b0}};
      for (m = 0; m < LANES; m = m + 1) begin
        if (want[m+1]) entry_of = entry_of | pcs[VW*m+:VW];
      end
    end
  endfunction

  function [VBW-1:0] vb_of;
    input [4:0] from;
    input [VBW-1:0] held_vb;
    input [LANES*VBW-1:0] offs;
    input [LANES*VBW-1:0] ends;
    integer m;
    begin
      vb_of = ((from[4:3] != FROM_OFF) && (from[4:3] != FROM_END)) ? held_vb : {VBW{1'b0}};
      for (m = 0; m < LANES; m = m + 1) begin
        if (from[2:0] == m[2:0]) begin
          if (from[4:3] == FROM_OFF) vb_of = vb_of | offs[VBW*m+:VBW];
          else if (from[4:3] == FROM_END) vb_of = vb_of | ends[VBW*m+:VBW];
        end
      end
    end
  endfunction

  // A source's set was flushed in the walk's cycle
  wire [SRC_W-1:0] source_flushed = {gather_flushed_reg, gather_held_flushed_reg};

  wire [LINE_W-1:0] close_line0 = gather(
      close_src[0],
      held_line_reg,
      gather_held_reg,
      gather_uop_reg,
      gather_src_reg,
      gather_slot_reg,
      gather_off_reg,
      gather_used_reg
  );
  wire [LINE_W-1:0] close_line1 = gather(
      close_src[1],
      held_line_reg,
      gather_held_reg,
      gather_uop_reg,
      gather_src_reg,
      gather_slot_reg,
      gather_off_reg,
      gather_used_reg
  );
  wire [LINE_W-1:0] open_line = gather(
      gather_open_src_reg,
      held_line_reg,
      gather_held_reg,
      gather_uop_reg,
      gather_src_reg,
      gather_slot_reg,
      gather_off_reg,
      gather_used_reg
  );

  wire [VBW-1:0] close_vb0 = vb_of(
      close_from[0], gather_held_end_reg, gather_vb_off_reg, gather_vb_end_reg
  );
  wire [VBW-1:0] close_vb1 = vb_of(
      close_from[1], gather_held_end_reg, gather_vb_off_reg, gather_vb_end_reg
  );
  wire [VW-1:0] close_pc0 = entry_of(close_src[0], held_pc_reg, gather_pc_reg);
  wire [VW-1:0] close_pc1 = entry_of(close_src[1], held_pc_reg, gather_pc_reg);
  wire [VW-1:0] open_pc = entry_of(gather_open_src_reg, held_pc_reg, gather_pc_reg);

  always @(posedge clk) begin
    if (gather_valid_reg) begin
      held_line_reg <= open_line;
      held_pc_reg   <= open_pc;
    end
  end

  // Fill buffer: survivors in age order, then the lines gathered this cycle.
  // A probe in this cycle clears the buffer and the gathered lines, whatever
  // their sets, so the probe's set compare stays off the wide data selects.
  reg                  buf_valid_reg                                              [0:DEPTH-1];
  reg     [    VW-1:0] buf_pc_reg                                                 [0:DEPTH-1];
  reg     [   PRW-1:0] buf_priv_reg                                               [0:DEPTH-1];
  reg     [   VBW-1:0] buf_vb_reg                                                 [0:DEPTH-1];
  reg     [LINE_W-1:0] buf_uop_reg                                                [0:DEPTH-1];

  wire                 close_good0 = gather_valid_reg && close_push[0];
  wire                 close_good1 = gather_valid_reg && close_push[1];
  wire                 push0 = close_good0 && !(|(close_src[0] & source_flushed));
  wire                 push1 = close_good1 && !(|(close_src[1] & source_flushed));

  reg     [ CANDS-1:0] cand_valid;
  reg     [    VW-1:0] cand_pc                                                    [0:CANDS-1];
  reg     [   PRW-1:0] cand_priv                                                  [0:CANDS-1];
  reg     [   VBW-1:0] cand_vb                                                    [0:CANDS-1];
  reg     [LINE_W-1:0] cand_uop                                                   [0:CANDS-1];
  reg     [       2:0] rank                                                       [0:CANDS-1];
  reg     [ CANDS-1:0] place                                                      [0:DEPTH-1];
  integer              k;
  integer              b;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      cand_valid[k] = buf_valid_reg[k] && !((k == 0) && fh_pop);
      cand_pc[k] = buf_pc_reg[k];
      cand_priv[k] = buf_priv_reg[k];
      cand_vb[k] = buf_vb_reg[k];
      cand_uop[k] = buf_uop_reg[k];
    end
    cand_valid[DEPTH] = push0;
    cand_pc[DEPTH] = close_pc0;
    cand_priv[DEPTH] = close_src[0][0] ? gather_held_priv_reg : gather_priv_reg;
    cand_vb[DEPTH] = close_vb0;
    cand_uop[DEPTH] = close_line0;
    cand_valid[DEPTH+1] = push1;
    cand_pc[DEPTH+1] = close_pc1;
    cand_priv[DEPTH+1] = close_src[1][0] ? gather_held_priv_reg : gather_priv_reg;
    cand_vb[DEPTH+1] = close_vb1;
    cand_uop[DEPTH+1] = close_line1;

    // Each candidate goes to the slot given by the candidates before it
    for (k = 0; k < CANDS; k = k + 1) begin
      rank[k] = 3'd0;
      for (b = 0; b < k; b = b + 1) rank[k] = rank[k] + {2'd0, cand_valid[b]};
    end
    for (b = 0; b < DEPTH; b = b + 1) begin
      for (k = 0; k < CANDS; k = k + 1)
      place[b][k] = cand_valid[k] && (rank[k] == b[2:0]) && (k >= b);
    end
  end

  reg [    VW-1:0] next_pc  [0:DEPTH-1];
  reg [   PRW-1:0] next_priv[0:DEPTH-1];
  reg [   VBW-1:0] next_vb  [0:DEPTH-1];
  reg [LINE_W-1:0] next_uop [0:DEPTH-1];
  always @(*) begin
    for (b = 0; b < DEPTH; b = b + 1) begin
      next_pc[b]   = {VW{1'b0}};
      next_priv[b] = {PRW{1'b0}};
      next_vb[b]   = {VBW{1'b0}};
      next_uop[b]  = {LINE_W{1'b0}};
      for (k = 0; k < CANDS; k = k + 1) begin
        if (place[b][k]) begin
          next_pc[b]   = next_pc[b] | cand_pc[k];
          next_priv[b] = next_priv[b] | cand_priv[k];
          next_vb[b]   = next_vb[b] | cand_vb[k];
          next_uop[b]  = next_uop[b] | cand_uop[k];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < DEPTH; b = b + 1) begin
      if (rst || flush_all || !enable || probe_valid) buf_valid_reg[b] <= 1'b0;
      else buf_valid_reg[b] <= |place[b];
      buf_pc_reg[b]   <= next_pc[b];
      buf_priv_reg[b] <= next_priv[b];
      buf_vb_reg[b]   <= next_vb[b];
      buf_uop_reg[b]  <= next_uop[b];
    end
  end

  assign fh_valid = buf_valid_reg[0];
  assign fh_pc = buf_pc_reg[0];
  assign fh_priv = buf_priv_reg[0];
  assign fh_vb = buf_vb_reg[0];
  assign fh_uop = buf_uop_reg[0];
  assign fn_valid = buf_valid_reg[1];
  assign fn_pc = buf_pc_reg[1];
  assign fn_priv = buf_priv_reg[1];

  // The buffer may overflow in the next cycle: it is full, or it holds two
  // lines while a beat is walked or gathered. br_uoc then holds U1 for a
  // cycle so that the head can take the macro port. Registers only.
  assign fill_full = buf_valid_reg[DEPTH-1];
  assign fill_near = buf_valid_reg[DEPTH-2] && (gather_valid_reg || walk_busy);

  // Fill line events: lines finished in a beat, and those of the first two
  // that a probe drops or that find the buffer full. They leave from
  // registers, because the register block counts them a cycle later.
  reg [3:0] lines_finished;
  always @(*) begin
    lines_finished = 4'd0;
    for (e = 0; e < EVENTS; e = e + 1)
    lines_finished = lines_finished + {3'd0, gather_valid_reg && gather_cut_reg[e] && gather_cut_good_reg[e]};
  end
  wire [1:0] lines_flushed = {1'b0, close_good0 && (!push0 || probe_valid)} +
      {1'b0, close_good1 && (!push1 || probe_valid)};
  wire [1:0] lines_full = {1'b0, push0 && !probe_valid && (rank[DEPTH] >= DEPTH)} +
      {1'b0, push1 && !probe_valid && (rank[DEPTH+1] >= DEPTH)};

  reg [3:0] cnt_lines_reg;
  reg [1:0] cnt_full_reg;
  reg [1:0] cnt_flushed_reg;
  always @(posedge clk) begin
    if (rst) begin
      cnt_lines_reg   <= 4'd0;
      cnt_full_reg    <= 2'd0;
      cnt_flushed_reg <= 2'd0;
    end else begin
      cnt_lines_reg   <= lines_finished;
      cnt_full_reg    <= lines_full;
      cnt_flushed_reg <= lines_flushed;
    end
  end

  assign cnt_lines   = cnt_lines_reg;
  assign cnt_full    = cnt_full_reg;
  assign cnt_flushed = cnt_flushed_reg;

endmodule
