// Micro-op cache gather stage and two-line fill buffer: the micro-ops of the
// lines the builder's walk finished, with LOFF in place, join the buffer
// behind the lines still waiting there.
`include "br_defs.vh"

module br_uoc_gather (
    input wire clk,
    input wire rst,

    input wire                  enable,
    input wire [`BR_PRIV_W-1:0] priv,
    input wire                  flush_all,
    input wire                  probe_valid,
    input wire [           3:0] probe_line,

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
  localparam SRC_W = `BR_UOC_SRC_W;
  localparam FROM_END = `BR_UOC_FROM_END;
  localparam FROM_OFF = `BR_UOC_FROM_OFF;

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

  // Walk results, registered
  reg                         gather_valid_reg;
  reg     [        LANES-1:0] gather_used_reg;
  reg     [  LANES*SRC_W-1:0] gather_src_reg;
  reg     [      LANES*3-1:0] gather_slot_reg;
  reg     [      LANES*4-1:0] gather_off_reg;
  reg     [     LANES*UW-1:0] gather_uop_reg;
  reg     [     LANES*VW-1:0] gather_pc_reg;
  reg     [              3:0] gather_held_reg;
  reg     [        SRC_W-1:0] gather_open_src_reg;
  reg     [      2*LANES-1:0] gather_cut_reg;
  reg     [      2*LANES-1:0] gather_cut_good_reg;
  reg     [2*LANES*SRC_W-1:0] gather_cut_src_reg;
  reg     [    2*LANES*5-1:0] gather_cut_from_reg;
  reg     [    LANES*VBW-1:0] gather_vb_off_reg;
  reg     [    LANES*VBW-1:0] gather_vb_end_reg;
  reg     [          VBW-1:0] gather_held_end_reg;
  reg     [        LANES-1:0] gather_flushed_reg;
  reg                         gather_held_flushed_reg;
  reg     [          PRW-1:0] gather_held_priv_reg;
  reg     [          PRW-1:0] gather_priv_reg;

  integer                     q;
  always @(posedge clk) begin
    if (rst || flush_all || !enable) gather_valid_reg <= 1'b0;
    else gather_valid_reg <= walk_valid;
    gather_used_reg         <= walk_used;
    gather_uop_reg          <= walk_uop;
    gather_pc_reg           <= walk_pc;
    gather_held_reg         <= walk_held_count;
    gather_open_src_reg     <= walk_open_src;
    gather_cut_reg          <= walk_cut;
    gather_cut_good_reg     <= walk_cut_good;
    gather_cut_src_reg      <= walk_cut_src;
    gather_cut_from_reg     <= walk_cut_from;
    gather_held_end_reg     <= walk_held_end;
    gather_held_priv_reg    <= walk_held_priv;
    gather_priv_reg         <= priv;
    gather_flushed_reg      <= walk_flushed;
    gather_held_flushed_reg <= walk_held_flushed;
    for (q = 0; q < 2; q = q + 1) begin
    end
    gather_src_reg <= walk_src;
    gather_slot_reg   <= walk_slot;
    gather_off_reg    <= walk_off;
    gather_vb_off_reg <= walk_vb_off;
    gather_vb_end_reg <= walk_vb_end;
  end

  // The first two cuts of the beat are its finished lines
  reg [1:0] close_push;
  reg [SRC_W-1:0] close_src[0:1];
  reg [4:0] close_from[0:1];
  reg [1:0] taken_cuts;
  integer e;
  always @(*) begin
    taken_cuts = 2'd0;
    close_push = 2'b00;
    for (e = 0; e < 2; e = e + 1) begin
      close_src[e]  = {SRC_W{1'b0}};
      close_from[e] = 5'd0;
    end
    for (e = 0; e < 2 * LANES; e = e + 1) begin
      if (gather_cut_reg[e] && (taken_cuts != 2'd2)) begin
        close_src[taken_cuts[0]]  = gather_cut_src_reg[SRC_W*e+:SRC_W];
        close_from[taken_cuts[0]] = gather_cut_from_reg[5*e+:5];
        close_push[taken_cuts[0]] = gather_cut_good_reg[e];
        taken_cuts                = taken_cuts + 2'd1;
      end
    end
  end

  // Micro-ops of a line, LOFF in place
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
            gather[UW*s+:UW] = {offs[4*t+:4], uops[UW*t+:UW-4]};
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
  // VB of a finished line, and whether the walk's cycle flushed its set
  function flushed_of;
    input [SRC_W-1:0] want;
    input held;
    input [LANES-1:0] lanes;
    begin
      flushed_of = (want[0] && held) || |(want[SRC_W-1:1] & lanes);
    end
  endfunction

  function [VBW-1:0] vb_of;
    input [4:0] from;
    input [VBW-1:0] held_vb;
    input [LANES*VBW-1:0] offs;
    input [LANES*VBW-1:0] ends;
    integer m;
    begin
      vb_of = held_vb;
      for (m = 0; m < LANES; m = m + 1) begin
        if (from[2:0] == m[2:0]) begin
          if (from[4:3] == FROM_OFF) vb_of = offs[VBW*m+:VBW];
          else if (from[4:3] == FROM_END) vb_of = ends[VBW*m+:VBW];
        end
      end
    end
  endfunction

  wire [VBW-1:0] close_vb0 = vb_of(
      close_from[0], gather_held_end_reg, gather_vb_off_reg, gather_vb_end_reg
  );
  wire [VBW-1:0] close_vb1 = vb_of(
      close_from[1], gather_held_end_reg, gather_vb_off_reg, gather_vb_end_reg
  );
  wire close_flushed0 = flushed_of(close_src[0], gather_held_flushed_reg, gather_flushed_reg);
  wire close_flushed1 = flushed_of(close_src[1], gather_held_flushed_reg, gather_flushed_reg);

  wire [VW-1:0] close_pc0 = entry_of(close_src[0], held_pc_reg, gather_pc_reg);
  wire [VW-1:0] close_pc1 = entry_of(close_src[1], held_pc_reg, gather_pc_reg);
  wire [VW-1:0] open_pc = entry_of(gather_open_src_reg, held_pc_reg, gather_pc_reg);

  always @(posedge clk) begin
    if (gather_valid_reg) begin
      held_line_reg <= open_line;
      held_pc_reg   <= open_pc;
    end
  end

  // Fill buffer: survivors in age order, then the lines gathered this cycle
  reg buf_valid_reg[0:1];
  reg [VW-1:0] buf_pc_reg[0:1];
  reg [PRW-1:0] buf_priv_reg[0:1];
  reg [VBW-1:0] buf_vb_reg[0:1];
  reg [LINE_W-1:0] buf_uop_reg[0:1];

  wire keep0 = buf_valid_reg[0] && !fh_pop && !probed(
      buf_pc_reg[0][9:5], probe_valid, probe_line, probe_before
  );
  wire keep1 = buf_valid_reg[1] && !probed(
      buf_pc_reg[1][9:5], probe_valid, probe_line, probe_before
  );
  wire push0 = gather_valid_reg && close_push[0] && !close_flushed0 && !probed(
      close_pc0[9:5], probe_valid, probe_line, probe_before
  );
  wire push1 = gather_valid_reg && close_push[1] && !close_flushed1 && !probed(
      close_pc1[9:5], probe_valid, probe_line, probe_before
  );

  reg [3:0] cand_valid;
  reg [VW-1:0] cand_pc[0:3];
  reg [PRW-1:0] cand_priv[0:3];
  reg [VBW-1:0] cand_vb[0:3];
  reg [LINE_W-1:0] cand_uop[0:3];
  reg [1:0] pick[0:1];
  reg [1:0] found;
  integer c;
  always @(*) begin
    cand_valid = {push1, push0, keep1, keep0};
    cand_pc[0] = buf_pc_reg[0];
    cand_priv[0] = buf_priv_reg[0];
    cand_vb[0] = buf_vb_reg[0];
    cand_uop[0] = buf_uop_reg[0];
    cand_pc[1] = buf_pc_reg[1];
    cand_priv[1] = buf_priv_reg[1];
    cand_vb[1] = buf_vb_reg[1];
    cand_uop[1] = buf_uop_reg[1];
    cand_pc[2] = close_pc0;
    cand_priv[2] = close_src[0][0] ? gather_held_priv_reg : gather_priv_reg;
    cand_vb[2] = close_vb0;
    cand_uop[2] = close_line0;
    cand_pc[3] = close_pc1;
    cand_priv[3] = close_src[1][0] ? gather_held_priv_reg : gather_priv_reg;
    cand_vb[3] = close_vb1;
    cand_uop[3] = close_line1;
    found = 2'd0;
    pick[0] = 2'd0;
    pick[1] = 2'd0;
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
