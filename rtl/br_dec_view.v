// D1 view: the halfwords of the three oldest fetch-buffer entries laid out
// along the instruction chain, and the first six instructions on it.
//
// The view starts at the decode position: the head's own halfwords first,
// then each next entry's, from its start when it opens a new stream and on
// the sequential path otherwise. For each lane we give the instruction bits,
// its place in the FTQ and the checks that decide whether it may leave.
`include "br_defs.vh"

module br_dec_view (
    // Entry i is the one being pushed
    input wire h0_new,
    input wire h1_new,
    input wire h2_new,

    // Stored fields of entry i, for the paths that do not wait for the push
    input wire        h0_q_first,
    input wire        h0_q_two,
    input wire        h0_q_stream,
    input wire [ 1:0] h0_q_roff,
    input wire        h0_q_last,
    input wire        h0_q_use_start,
    input wire [ 6:0] h0_q_idx,
    input wire [ 6:0] h0_q_own_end,
    input wire        h0_q_n0_pos,
    input wire [17:0] h0_q_below0,
    input wire [17:0] h0_q_at0,
    input wire [17:0] h0_q_below1,
    input wire [17:0] h0_q_at1,
    input wire [17:0] h0_q_below2,
    input wire [17:0] h0_q_at2,
    input wire [ 6:0] h0_q_idx1,
    input wire [ 6:0] h0_q_idx2,
    input wire [ 6:0] h0_q_own_end1,
    input wire [ 6:0] h0_q_base1,
    input wire [ 6:0] h0_q_own_end2,
    input wire [ 6:0] h0_q_base2,
    input wire        h0_q_brk,
    input wire        h0_q_taken,
    input wire        h0_q_dead,
    input wire        h1_q_first,
    input wire [ 1:0] h1_q_roff,
    input wire        h1_q_last,
    input wire        h1_q_brk,
    input wire        h1_q_taken,
    input wire        h1_q_dead,
    input wire        h2_q_first,
    input wire [ 1:0] h2_q_roff,
    input wire        h2_q_last,
    input wire        h2_q_brk,
    input wire        h2_q_taken,
    input wire        h2_q_dead,

    // Oldest fetch-buffer entry
    input wire                     h0_has_data,
    input wire                     h0_cut_valid,
    input wire [    `BR_REL_W-1:0] h0_cut_rel,
    input wire                     h0_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h0_ptr,
    input wire [  `BR_WADDR_W-1:0] h0_win,
    input wire                     h0_stream,
    input wire [     `BR_VA_W-1:0] h0_start,
    input wire [2*`BR_FAULT_W-1:0] h0_fault,
    input wire [   `BR_LINE_W-1:0] h0_data,
    input wire                     h0_nocache,
    input wire                     h0_extra_end,

    // Second entry
    input wire                     h1_has_data,
    input wire                     h1_cut_valid,
    input wire [    `BR_REL_W-1:0] h1_cut_rel,
    input wire                     h1_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h1_ptr,
    input wire [  `BR_WADDR_W-1:0] h1_win,
    input wire                     h1_two,
    input wire                     h1_stream,
    input wire [              4:1] h1_start_hw,
    input wire [2*`BR_FAULT_W-1:0] h1_fault,
    input wire [   `BR_LINE_W-1:0] h1_data,
    input wire                     h1_nocache,
    input wire                     h1_extra_end,

    // Third entry
    input wire                     h2_has_data,
    input wire                     h2_cut_valid,
    input wire [    `BR_REL_W-1:0] h2_cut_rel,
    input wire                     h2_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h2_ptr,
    input wire [  `BR_WADDR_W-1:0] h2_win,
    input wire                     h2_two,
    input wire                     h2_stream,
    input wire [              4:1] h2_start_hw,
    input wire [2*`BR_FAULT_W-1:0] h2_fault,
    input wire [   `BR_LINE_W-1:0] h2_data,
    input wire                     h2_nocache,
    input wire                     h2_extra_end,

    // Stage state
    input wire                sync,
    input wire                fresh,
    input wire [`BR_VA_W-1:0] pos,
    input wire                resume,
    input wire                halt,
    input wire                drop_head,
    input wire                entry_wait,
    input wire                carry_valid,

    // Head entry
    output wire                 use_start_q,
    output wire                 entry0,
    output wire [ `BR_VA_W-1:0] pos_eff,
    output wire [`BR_REL_W-1:0] pos_rel,
    output wire                 n0_pos,
    output wire                 h0_skip,
    output wire                 h0_active,
    output wire                 brk_last0,
    output wire                 h1_ok,
    output wire                 h2_ok,

    // Halfword before the stream start
    output wire                   pre_ok,
    output wire [           15:0] pre_hw,
    output wire [`BR_FAULT_W-1:0] pre_fault,

    // Instruction after the head's taken end, starting at the end (0) or
    // one halfword on (1)
    output wire [31:0] next_bits0,
    output wire [31:0] next_bits1,
    output wire        next_pair0,
    output wire        next_pair1,
    output wire        next_jump0,
    output wire        next_jump1,
    output wire        next_odd,

    // First six instructions on the chain
    output reg  [              `BR_DEC_WIDTH-1:0] c_ready,
    output reg  [              `BR_DEC_WIDTH-1:0] c_is32,
    output reg  [              `BR_DEC_WIDTH-1:0] c_hi_ok,
    output reg  [              `BR_DEC_WIDTH-1:0] c_exc,
    output reg  [              `BR_DEC_WIDTH-1:0] c_hihalf,
    output wire [  `BR_DEC_WIDTH*`BR_FAULT_W-1:0] lane_cause,
    output reg  [              `BR_DEC_WIDTH-1:0] c_cut,
    output reg  [              `BR_DEC_WIDTH-1:0] c_pd,
    output reg  [              `BR_DEC_WIDTH-1:0] c_taken,
    output reg  [              `BR_DEC_WIDTH-1:0] c_head,
    output reg  [              `BR_DEC_WIDTH-1:0] c_branch,
    output reg  [              `BR_DEC_WIDTH-1:0] c_win_end,
    output wire [           `BR_DEC_WIDTH*32-1:0] lane_bits,
    output wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] lane_pc,
    output wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] lane_ptr,
    output wire [    `BR_DEC_WIDTH*`BR_REL_W-1:0] lane_rel,
    output reg  [              `BR_DEC_WIDTH-1:0] c_entry,
    output reg  [              `BR_DEC_WIDTH-1:0] c_nocache,
    output reg  [              `BR_DEC_WIDTH-1:0] c_new,

    // Lane starts against each entry end, and their PCs
    output reg  [               `BR_DEC_WIDTH:0] st_ge0,
    output reg  [               `BR_DEC_WIDTH:0] st_ge1,
    output reg  [               `BR_DEC_WIDTH:0] st_ge2,
    output wire [(`BR_DEC_WIDTH+1)*`BR_VA_W-1:0] st_pc
);

  `include "br_func.vh"

  localparam LANES = `BR_DEC_WIDTH;
  localparam VS = 16;
  localparam NPC = VS + 2;
  localparam SI_W = 7;
  localparam HW = 16;
  localparam PW = `BR_FTQ_PTR_W;
  localparam RW = `BR_REL_W;
  localparam FW = `BR_FAULT_W;
  localparam VW = `BR_VA_W;
  localparam WW = `BR_WADDR_W;
  localparam OWN_H0 = 2'd0;
  localparam OWN_H1 = 2'd1;
  localparam OWN_H2 = 2'd2;
  localparam OWN_NONE = 2'd3;

  // Halfwords and window faults of the entries
  wire [HW-1:0] h0_hw[0:31];
  wire [HW-1:0] h1_hw[0:31];
  wire [HW-1:0] h2_hw[0:31];
  genvar g;
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_hw
      assign h0_hw[g] = h0_data[HW*g+:HW];
      assign h1_hw[g] = h1_data[HW*g+:HW];
      assign h2_hw[g] = h2_data[HW*g+:HW];
    end
  endgenerate

  wire [FW-1:0] h0_wfault0 = h0_fault[FW-1:0];
  wire [FW-1:0] h0_wfault1 = h0_fault[2*FW-1:FW];
  wire [FW-1:0] h1_wfault0 = h1_fault[FW-1:0];
  wire [FW-1:0] h1_wfault1 = h1_fault[2*FW-1:FW];
  wire [FW-1:0] h2_wfault0 = h2_fault[FW-1:0];
  wire [FW-1:0] h2_wfault1 = h2_fault[2*FW-1:FW];

  wire [WW-1:0] h0_win_p1 = h0_win + 1'b1;
  wire [WW-1:0] h0_win_p2 = h0_win + {{(WW - 2) {1'b0}}, 2'd2};
  wire [WW-1:0] h1_win_p1 = h1_win + 1'b1;
  wire [WW-1:0] h1_win_p2 = h1_win + {{(WW - 2) {1'b0}}, 2'd2};
  wire [WW-1:0] h2_win_p1 = h2_win + 1'b1;
  wire [WW-1:0] h2_win_p2 = h2_win + {{(WW - 2) {1'b0}}, 2'd2};

  // A block's later reads continue its chain even when it opens a stream
  wire h0_first = (h0_start[6:5] == h0_win[1:0]);
  // The selector sends the block after a predecode correction as a
  // continuation, but D1 has left the chain at the false end, so that
  // block's first read restarts decoding from its start.
  // A new entry is taken only as a block's first read, so everything but
  // that check assumes it is one, and the push stays off the chain. The
  // position and the held instruction use the stored head's stream start,
  // and the pushed stream bit only gates the head.
  wire h1_first_a = h1_q_first;
  wire h2_first_a = h2_q_first;
  wire h0_stream_start_q = (h0_q_stream || resume) && h0_q_first;
  wire h0_stream_start = h0_new ? (h0_stream || resume) : h0_stream_start_q;
  wire h1_stream_start = h1_stream && h1_first_a;
  wire h2_stream_start = h2_stream && h2_first_a;

  // Late fields of an entry pushed this cycle are not used here. Its data
  // implies its push, so the push itself is not looked at either.
  wire h0_dead_known = !h0_new && h0_q_dead;
  wire h0_last_known = !h0_new && h0_q_last;
  wire h0_brk_known = !h0_new && h0_q_brk;
  wire h1_dead_known = h1_q_dead;
  wire h1_last_known = h1_q_last;
  wire h1_brk_known = h1_q_brk;
  wire h2_dead_known = h2_q_dead;
  wire h2_last_known = h2_q_last;
  wire h2_brk_known = h2_q_brk;

  // Head entry and decode position
  wire use_start0 = h0_stream_start && (!sync || fresh);
  // The fetch buffer works out the stored head's start test, index and end
  // from the same stage state
  assign use_start_q = h0_q_use_start;
  assign entry0 = use_start0 && h0_stream;

  // An entry pushed in this cycle is decoded at once only when it starts a
  // stream, and otherwise from the next cycle on. Its late stream bit then
  // only gates the stage, and the position starts from its start offset.
  wire new_taken = !h0_new || use_start0;
  wire from_start = h0_new || use_start_q;
  assign pos_eff = from_start ? h0_start : pos;

  // The pushed start passes one select on its way to the index. A pushed
  // entry is taken to hold two windows and to have no end, because its size
  // arrives too late for the chain. D2 removes the lanes it had past one
  // window.
  wire [SI_W-1:0] new_idx0 = {3'b000, h0_start[4:1]};
  wire [SI_W-1:0] idx0 = h0_new ? new_idx0 : h0_q_idx;
  wire [  RW-1:0] roff0 = {h0_new ? 2'd0 : h0_q_roff, 4'b0};
  assign pos_rel = idx0[RW-1:0] + roff0;
  wire [SI_W-1:0] data_end0 = (h0_new || h0_q_two) ? 7'd32 : 7'd16;
  wire [SI_W-1:0] own_end0 = h0_new ? 7'd32 : h0_q_own_end;
  wire [SI_W-1:0] new_n0 = 7'd32 - new_idx0;
  assign n0_pos = h0_new ? !new_n0[SI_W-1] && (new_n0 != {SI_W{1'b0}}) : h0_q_n0_pos;

  // View slots below and at each entry end, from the fetch buffer's masks
  wire [NPC-1:0] new_below0;
  wire [NPC-1:0] new_at0;
  generate
    for (g = 0; g < NPC; g = g + 1) begin : g_new_end
      assign new_below0[g] = (g < new_n0);
      assign new_at0[g]    = (g == new_n0);
    end
  endgenerate
  wire [NPC-1:0] below0 = h0_new ? new_below0 : h0_q_below0;
  wire [NPC-1:0] at_end0 = h0_new ? new_at0 : h0_q_at0;
  wire [NPC-1:0] below1 = h0_q_below1;
  wire [NPC-1:0] at_end1 = h0_q_at1;
  wire [NPC-1:0] below2 = h0_q_below2;
  wire [NPC-1:0] at_end2 = h0_q_at2;

  // A new head is taken only as a block's first read, with no held
  // instruction in front of it and with its start ahead of the position
  wire h0_ready = h0_has_data && new_taken && (!h0_new || (h0_first && !carry_valid && n0_pos));
  assign h0_skip = h0_ready && (h0_dead_known || halt || drop_head || (!sync && !h0_stream_start));
  assign h0_active = h0_ready && !h0_skip;
  assign brk_last0 = h0_brk_known && h0_last_known;

  // Second entry: continues the chain, or opens the stream after a taken end
  assign h1_ok = h1_has_data && !h1_new && !h1_dead_known && (brk_last0 ? h1_stream_start : !h1_stream_start);
  wire [SI_W-1:0] s1 = h1_first_a ? {3'b0, h1_start_hw[4:1]} : {SI_W{1'b0}};
  wire [RW-1:0] roff1 = {h1_q_roff, 4'b0};
  wire [SI_W-1:0] data_end1 = h1_two ? 7'd32 : 7'd16;
  wire [SI_W-1:0] own_end1 = h0_q_own_end1;
  wire brk_last1 = h1_brk_known && h1_last_known;
  wire [SI_W-1:0] base1 = h0_q_base1;

  // The head's block goes on in the second entry and ends there taken
  wire cont_brk1 = !h0_last_known && h1_ok && brk_last1;

  // Third entry, after a short second entry
  assign h2_ok = h1_ok && h2_has_data && !h2_new && !h2_dead_known && (brk_last1 ? h2_stream_start : !h2_stream_start);
  wire [SI_W-1:0] s2 = h2_first_a ? {3'b0, h2_start_hw[4:1]} : {SI_W{1'b0}};
  wire [RW-1:0] roff2 = {h2_q_roff, 4'b0};
  wire [SI_W-1:0] data_end2 = h2_two ? 7'd32 : 7'd16;
  wire [SI_W-1:0] own_end2 = h0_q_own_end2;
  wire brk_last2 = h2_brk_known && h2_last_known;
  wire [SI_W-1:0] base2 = h0_q_base2;
  wire cont_brk2 = !h1_last_known && h2_ok && brk_last2;

  // A break end is checked as a taken one only when it is predicted taken
  wire taken0 = h0_q_taken;
  wire taken1 = h1_q_taken;
  wire taken2 = h2_q_taken;

  // The second entry starts a block that ends at a break, and the head's
  // block does not, so an instruction of the head that reaches the second
  // entry's end is checked against it: the head's block continues there, or
  // the second entry holds only the tail of that instruction
  wire end_in1 = h1_ok && brk_last1 && !brk_last0;
  // The same for the second and third entries, where the instruction waits
  // until its own entry is the head
  wire end_in2 = h2_ok && brk_last2 && !brk_last1;

  // Halfword after a taken end, for an instruction that crosses it
  wire alt_ok = (own_end0 < data_end0);
  wire [HW-1:0] alt_hw = h0_hw[own_end0[4:0]];
  wire [FW-1:0] alt_fault = own_end0[4] ? h0_wfault1 : h0_wfault0;

  // Instruction after a pair head at the taken end. It may pair only when
  // it is no pair head itself and lies wholly in the window. Its checks use
  // the stored end alone, so they stay off the chain.
  wire [4:0] own_end0_p1 = own_end0[4:0] + 5'd1;
  wire [4:0] own_end0_p2 = own_end0[4:0] + 5'd2;
  assign next_bits0 = {h0_hw[own_end0_p1], alt_hw};
  assign next_bits1 = {h0_hw[own_end0_p2], h0_hw[own_end0_p1]};
  assign next_pair0 = !is_fuse_head(next_bits0[15:0]) &&
      !((next_bits0[1:0] == 2'b11) && (own_end0[3:0] == 4'hf));
  assign next_pair1 = !is_fuse_head(next_bits1[15:0]) &&
      !((next_bits1[1:0] == 2'b11) && (own_end0[3:0] == 4'he));
  assign next_jump0 = is_branch(next_bits0[15:0]);
  assign next_jump1 = is_branch(next_bits1[15:0]);
  assign next_odd = own_end0[0];

  // Entry lengths in halfwords, from the stored ends alone
  wire [SI_W-1:0] end1_in0 = h0_q_own_end1 - h0_q_base1;
  wire [SI_W-1:0] len1 = end1_in0 - h0_q_own_end;
  wire [SI_W-1:0] len2 = h0_q_own_end2 - h0_q_base2 - end1_in0;

  // An instruction that starts a later entry of len halfwords with a break
  // end waits there until that entry is the head (the p_ready waits below)
  function waits_at_end;
    input is32;
    input jump;
    input [SI_W-1:0] len;
    begin
      case (len)
        7'd1: waits_at_end = is32 || !jump;
        7'd2: waits_at_end = is32 && !jump;
        default: waits_at_end = 1'b0;
      endcase
    end
  endfunction

  // The instruction after the head's block end waits so, in the second
  // entry or across a tail-only second entry into the third. After a
  // 32-bit head that covers a tail-only second entry, it starts the third.
  // These flags read the successor from the head's own data at the stored
  // end, as the pair check does, so they need neither the position nor the
  // push.
  wire next_is32_0 = (next_bits0[1:0] == 2'b11);
  wire next_is32_1 = (next_bits1[1:0] == 2'b11);
  wire next_stops1 = waits_at_end(next_is32_0, next_jump0, len1);
  wire next_stops2 = waits_at_end(1'b0, next_jump0, len2);
  wire cover_stops2 = waits_at_end(next_is32_1, next_jump1, len2);
  wire open_end0 = h0_last_known && !h0_brk_known && h1_ok;
  wire tail1 = h2_ok && (len1 == 7'd1);
  wire next_waits0 = open_end0 && (brk_last1 ? next_stops1 : (tail1 && brk_last2 && next_is32_0 && next_stops2));
  wire next_waits1 = open_end0 && h1_last_known && !h1_brk_known && tail1 && brk_last2 && cover_stops2;

  // A possible pair head at the head entry's end needs no successor from a
  // later entry at a not-taken break or where that successor waits
  wire free_end0 = (brk_last0 && !taken0) || next_waits0;
  wire free_end1 = end_in1 && !taken1;

  // Halfword before the stream start, for a held crossing instruction
  wire [4:0] idx0_m1 = idx0[4:0] - 1'b1;
  assign pre_ok = (idx0 != {SI_W{1'b0}}) && !idx0[5];
  assign pre_hw = h0_hw[idx0_m1[4:0]];
  assign pre_fault = idx0_m1[4] ? h0_wfault1 : h0_wfault0;

  // Halfwords of each entry, with their window's fault tag, rotated so
  // that slot j holds the halfword at the slot's index. The rotation is
  // steered by the index bits directly, so no slot waits for an adder.
  localparam TW = HW + FW;
  function [32*TW-1:0] rotate_down;
    input [32*TW-1:0] value;
    input [4:0] amount;
    reg [64*TW-1:0] both;
    integer b;
    begin
      rotate_down = value;
      for (b = 0; b < 5; b = b + 1) begin
        both = {rotate_down, rotate_down};
        if (amount[b]) rotate_down = both[TW*(1<<b)+:32*TW];
      end
    end
  endfunction

  wire [32*TW-1:0] h0_tagged;
  wire [32*TW-1:0] h1_tagged;
  wire [32*TW-1:0] h2_tagged;
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_tag
      assign h0_tagged[TW*g+:TW] = {(g < 16) ? h0_wfault0 : h0_wfault1, h0_hw[g]};
      assign h1_tagged[TW*g+:TW] = {(g < 16) ? h1_wfault0 : h1_wfault1, h1_hw[g]};
      assign h2_tagged[TW*g+:TW] = {(g < 16) ? h2_wfault0 : h2_wfault1, h2_hw[g]};
    end
  endgenerate
  wire [4:0] rot1 = h0_new ? new_idx0[4:0] + base1[4:0] : h0_q_idx1[4:0];
  wire [4:0] rot2 = h0_new ? new_idx0[4:0] + base2[4:0] : h0_q_idx2[4:0];
  wire [32*TW-1:0] h0_rot = rotate_down(h0_tagged, idx0[4:0]);
  wire [32*TW-1:0] h1_rot = rotate_down(h1_tagged, rot1);
  wire [32*TW-1:0] h2_rot = rotate_down(h2_tagged, rot2);

  // View slots
  reg [VS-1:0] slot_dv;
  reg [HW-1:0] slot_hw[0:VS-1];
  reg [FW-1:0] slot_fault[0:VS-1];
  reg [1:0] slot_own[0:VS-1];
  reg [PW-1:0] slot_ptr[0:VS-1];
  reg [RW-1:0] slot_rel[0:VS-1];
  reg [VS-1:0] slot_cut;
  reg [VS-1:0] slot_entry;
  reg [VS-1:0] slot_nocache;
  reg [VS-1:0] slot_new;
  reg [VW-1:0] slot_pc[0:NPC-1];
  reg [VW-1:0] slot_pc0[0:NPC-1];

  reg [SI_W-1:0] idx_a;
  reg [SI_W-1:0] idx_b;
  reg [SI_W-1:0] idx_c;
  reg [SI_W-1:0] jj;
  reg in0;
  reg in1;
  reg from0;
  reg from1;
  reg b_ok;
  reg c_ok;
  reg [WW-1:0] win_a;
  reg [WW-1:0] win_b;
  reg [WW-1:0] win_c;
  integer j;

  always @(*) begin
    for (j = 0; j < NPC; j = j + 1) begin
      jj    = j[SI_W-1:0];
      idx_a = idx0 + jj;
      idx_b = h0_new ? new_idx0 + (base1 + jj) : h0_q_idx1 + jj;
      idx_c = h0_new ? new_idx0 + (base2 + jj) : h0_q_idx2 + jj;
      in0   = n0_pos && below0[j];
      in1   = below1[j];
      case (idx_a[5:4])
        2'd0: win_a = h0_win;
        2'd1: win_a = h0_win_p1;
        default: win_a = h0_win_p2;
      endcase
      case (idx_b[5:4])
        2'd0: win_b = h1_win;
        2'd1: win_b = h1_win_p1;
        default: win_b = h1_win_p2;
      endcase
      case (idx_c[5:4])
        2'd0: win_c = h2_win;
        2'd1: win_c = h2_win_p1;
        default: win_c = h2_win_p2;
      endcase
      slot_pc0[j] = {win_a, idx_a[3:0], 1'b0};
      if (in0 || !h1_ok) begin
        slot_pc[j] = slot_pc0[j];
      end else if (in1 || !h2_ok) begin
        slot_pc[j] = {win_b, idx_b[3:0], 1'b0};
      end else begin
        slot_pc[j] = {win_c, idx_c[3:0], 1'b0};
      end

      if (j < VS) begin
        // Past a taken end the third entry's halfwords follow, else the
        // earlier entry's own sequential halfwords
        from0 = (idx_a < data_end0) && (in0 || (!brk_last0 && (in1 || !brk_last1 || !h2_ok)));
        b_ok = h1_ok && !in0 && !idx_b[SI_W-1] && (idx_b < data_end1);
        from1 = b_ok && (in1 || !brk_last1 || !h2_ok);
        c_ok = h2_ok && !in0 && !in1 && !idx_c[SI_W-1] && (idx_c < data_end2);
        slot_dv[j] = h0_active && (from0 || from1 || c_ok);
        if (from0) {slot_fault[j], slot_hw[j]} = h0_rot[TW*j+:TW];
        else if (from1) {slot_fault[j], slot_hw[j]} = h1_rot[TW*j+:TW];
        else {slot_fault[j], slot_hw[j]} = h2_rot[TW*j+:TW];
        if (from0) slot_nocache[j] = h0_nocache;
        else if (from1) slot_nocache[j] = h1_nocache;
        else slot_nocache[j] = h2_nocache;

        if (in0) slot_own[j] = OWN_H0;
        else if (h1_ok && !idx_b[SI_W-1] && (idx_b < own_end1)) slot_own[j] = OWN_H1;
        else if (h2_ok && !idx_c[SI_W-1] && (idx_c < own_end2)) slot_own[j] = OWN_H2;
        else slot_own[j] = OWN_NONE;

        if (slot_own[j] == OWN_H0) begin
          slot_ptr[j] = h0_ptr;
          slot_rel[j] = idx_a[RW-1:0] + roff0;
          slot_cut[j] = h0_cut_valid &&
              br_squashed(h0_ptr, slot_rel[j], h0_ptr, h0_cut_rel, h0_cut_keep);
        end else if (slot_own[j] == OWN_H2) begin
          slot_ptr[j] = h2_ptr;
          slot_rel[j] = idx_c[RW-1:0] + roff2;
          slot_cut[j] = h2_cut_valid &&
              br_squashed(h2_ptr, slot_rel[j], h2_ptr, h2_cut_rel, h2_cut_keep);
        end else begin
          slot_ptr[j] = h1_ptr;
          slot_rel[j] = idx_b[RW-1:0] + roff1;
          slot_cut[j] = h1_cut_valid &&
              br_squashed(h1_ptr, slot_rel[j], h1_ptr, h1_cut_rel, h1_cut_keep);
        end

        slot_new[j] = (slot_own[j] == OWN_H0) && h0_new;

        slot_entry[j] = ((j == 0) && (entry0 || entry_wait)) ||
            (!in0 && h1_ok && h1_stream_start && (idx_b == s1)) ||
            (!in0 && !in1 && h2_ok && h2_stream_start && (idx_c == s2));
      end
    end
  end

  // Instruction chain through the view, kept one-hot. Each lane's start is
  // one or two slots past the one before, so a lane costs one AND-OR level
  // and no start passes slot 12.
  reg     [ VS-1:0] slot_is32;
  reg     [NPC-1:0] st_oh     [0:LANES];
  integer           k;
  integer           m;
  always @(*) begin
    for (k = 0; k < VS; k = k + 1) slot_is32[k] = (slot_hw[k][1:0] == 2'b11);
    st_oh[0] = {{(NPC - 1) {1'b0}}, 1'b1};
    for (k = 1; k <= LANES; k = k + 1) begin
      st_oh[k] = {NPC{1'b0}};
      for (m = 0; m < VS; m = m + 1) begin
        if (slot_is32[m]) st_oh[k][m+2] = st_oh[k][m+2] | st_oh[k-1][m];
        else st_oh[k][m+1] = st_oh[k][m+1] | st_oh[k-1][m];
      end
    end
  end

  // Slots past each entry end
  reg [NPC-1:0] past_end0;
  reg [NPC-1:0] past_end1;
  reg [NPC-1:0] past_end2;
  always @(*) begin
    for (m = 0; m < NPC; m = m + 1) begin
      past_end0[m] = !below0[m] && !at_end0[m];
      past_end1[m] = !below1[m] && !at_end1[m];
      past_end2[m] = !below2[m] && !at_end2[m];
    end
  end

  // Jump or branch predecode. Bit 12 is not needed because c.jr and c.jalr
  // are both jumps.
  /* verilator lint_off UNUSEDSIGNAL */
  function is_branch;
    input [15:0] bits;
    begin
      if (bits[1:0] == 2'b11)
        is_branch = (bits[6:0] == 7'b1100011) || (bits[6:0] == 7'b1101111) || (bits[6:0] == 7'b1100111);
      else
        is_branch = ((bits[1:0] == 2'b01) && (bits[15:13] == 3'b101)) ||
            ((bits[1:0] == 2'b01) && (bits[15:14] == 2'b11)) ||
            ((bits[1:0] == 2'b10) && (bits[15:13] == 3'b100) && (bits[6:2] == 5'd0) && (bits[11:7] != 5'd0));
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Possible first instruction of a fused pair. It matches more than the
  // fusion rule does, but never an instruction that can be the second of a
  // pair (hence no c.addi16sp), so a group cut before it splits no pair.
  /* verilator lint_off UNUSEDSIGNAL */
  function is_fuse_head;
    input [15:0] half;
    begin
      if (half[1:0] == 2'b11)
        is_fuse_head = (half[6:0] == 7'b0110111) || (half[6:0] == 7'b0010111) ||
            ((half[6:0] == 7'b0010011) && (half[14:12] == 3'b001));
      else
        is_fuse_head = ((half[1:0] == 2'b01) && (half[15:13] == 3'b011) && (half[11:7] != 5'd2)) ||
            ((half[1:0] == 2'b10) && (half[15:13] == 3'b000));
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Instruction at each slot, worked out as if the chain started there. A
  // lane then takes its slot's outcome with one AND-OR, so the chain only
  // steers selects and none of the checks below wait for it.
  reg [FW-1:0] p_cause   [0:VS-1];
  reg [  31:0] p_bits    [0:VS-1];
  reg [VS-1:0] p_ready;
  reg [VS-1:0] p_hi_ok;
  reg [VS-1:0] p_exc;
  reg [VS-1:0] p_hihalf;
  reg [VS-1:0] p_pd;
  reg [VS-1:0] p_taken;
  reg [VS-1:0] p_head;
  reg [VS-1:0] p_branch;
  reg [VS-1:0] p_win_end;

  reg [HW-1:0] lo;
  reg [HW-1:0] hi;
  reg [FW-1:0] lo_fault;
  reg [FW-1:0] hi_fault;
  reg          hi_dv;
  reg          cross_brk;
  reg          own0;
  reg          own1;
  reg          own2;
  reg          ends_at0;
  reg          ends_at1;
  reg          ends_at2;
  reg          past0;
  reg          past1;
  reg          past2;
  reg          lo_branch;
  reg          extra;
  reg          win_end;
  reg          nt_head0;
  reg          nt_head1;

  always @(*) begin
    for (m = 0; m < VS; m = m + 1) begin
      lo       = slot_hw[m];
      lo_fault = slot_fault[m];
      own0     = (slot_own[m] == OWN_H0);
      own1     = (slot_own[m] == OWN_H1);
      own2     = (slot_own[m] == OWN_H2);
      if (m + 1 < VS) begin
        hi       = slot_hw[m+1];
        hi_fault = slot_fault[m+1];
        hi_dv    = slot_dv[m+1];
      end else begin
        hi       = {HW{1'b0}};
        hi_fault = {FW{1'b0}};
        hi_dv    = 1'b0;
      end

      // The instruction ends one or two slots on
      if (slot_is32[m]) begin
        ends_at0    = at_end0[m+2];
        ends_at1    = at_end1[m+2];
        ends_at2    = at_end2[m+2];
        past0       = past_end0[m+2];
        past1       = past_end1[m+2];
        past2       = past_end2[m+2];
      end else begin
        ends_at0    = at_end0[m+1];
        ends_at1    = at_end1[m+1];
        ends_at2    = at_end2[m+1];
        past0       = past_end0[m+1];
        past1       = past_end1[m+1];
        past2       = past_end2[m+1];
      end

      cross_brk = own0 && brk_last0 && slot_is32[m] && at_end0[m+1];
      if (cross_brk) begin
        p_hi_ok[m] = alt_ok;
        hi         = alt_hw;
        hi_fault   = alt_fault;
      end else begin
        p_hi_ok[m] = hi_dv;
      end

      p_bits[m] = slot_is32[m] ? {hi, lo} : {16'b0, lo};
      win_end = (slot_pc[m][4:1] == 4'hf) || (slot_is32[m] && (slot_pc[m][4:1] == 4'he));
      // No instruction of a block starts in its extra window, so one there
      // neither ends the block nor faults in it. It is corrected whether the
      // end is taken, a not-taken break or no break, and a fault comes from
      // the next block.
      // A slot lies in the extra window only when its entry ends one
      // halfword past it there. The entry flag and the stored end masks find
      // it without the slot's rel or owner, and a pushed head never has the
      // flag, so nothing here waits for the position or the push.
      extra = (h0_extra_end && h0_q_at0[m+1]) || (h1_extra_end && h1_ok && h0_q_at1[m+1]) ||
          (h2_extra_end && h2_ok && h0_q_at2[m+1]);
      p_exc[m] = !extra && ((lo_fault != `BR_FAULT_NONE) ||
          (slot_is32[m] && p_hi_ok[m] && (hi_fault != `BR_FAULT_NONE)));
      p_hihalf[m] = (lo_fault == `BR_FAULT_NONE);
      p_cause[m] = (lo_fault != `BR_FAULT_NONE) ? lo_fault : hi_fault;
      lo_branch = is_branch(lo) && !extra;

      p_ready[m] = slot_dv[m] && (own0 || own1 || own2) &&
          ((lo_fault != `BR_FAULT_NONE) || !slot_is32[m] || p_hi_ok[m] || cross_brk);

      // An instruction at a later entry's taken end waits until that entry
      // is the head, where the predecode check runs. One that crosses the
      // second entry's taken end also waits when the third entry follows,
      // since its upper half would come from the new stream.
      if (own1 && brk_last1 && !p_exc[m] && (past1 || (ends_at1 && !lo_branch)))
        p_ready[m] = 1'b0;
      if (own1 && brk_last1 && h2_ok && past1) p_ready[m] = 1'b0;
      if ((own2 || (own1 && end_in2)) && brk_last2 && !p_exc[m] &&
          (past2 || (ends_at2 && !lo_branch)))
        p_ready[m] = 1'b0;
      if ((own1 || own2) && extra) p_ready[m] = 1'b0;

      // A possible pair head at the end of the head entry's block does not
      // wait for a successor that never reaches D1 (after a not-taken break,
      // where the cache may serve the next block) or that waits itself for
      // its entry to be the head, which the head's own entry holds up. When
      // the successor in the head's own data may pair, the head is corrected
      // as at a stale taken end, so the pair ends the block and the later
      // entries go with the squash. Otherwise the head leaves alone. A
      // 32-bit head whose upper half is the whole second entry has its
      // successor a halfword on. nt_head1 leaves out the owner: a head of
      // the second entry is never ready at that entry's break, and never
      // 32-bit at the end of a tail-only second entry.
      nt_head0 = own0 && free_end0 && ends_at0 && is_fuse_head(lo) && !win_end;
      nt_head1 = (free_end1 || (next_waits1 && slot_is32[m])) && ends_at1 && is_fuse_head(lo) &&
          !win_end;

      p_pd[m] = !p_exc[m] &&
          ((own0 && extra) ||
           (nt_head0 && next_pair0) ||
           (nt_head1 && next_pair1) ||
           (own0 && brk_last0 && (past0 || (ends_at0 && !lo_branch && taken0))) ||
           (own0 && end_in1 && (past1 || (ends_at1 && !lo_branch && taken1))));
      p_taken[m] = (own0 && brk_last0 && taken0 && ends_at0 && lo_branch) ||
          ((own1 || (own0 && cont_brk1)) && brk_last1 && taken1 && ends_at1 && lo_branch) ||
          ((own2 || (own1 && cont_brk2)) && brk_last2 && taken2 && ends_at2 && lo_branch);
      p_head[m] = is_fuse_head(lo) && !(nt_head0 && !next_pair0) && !(nt_head1 && !next_pair1);
      p_branch[m] = lo_branch;
      p_win_end[m] = win_end;
    end
  end

  // Chain instructions
  reg [ FW-1:0] c_cause [0:LANES-1];
  reg [   31:0] c_bits  [0:LANES-1];
  reg [ VW-1:0] c_pc    [0:LANES-1];
  reg [ PW-1:0] c_ptr   [0:LANES-1];
  reg [ RW-1:0] c_rel   [0:LANES-1];
  reg [NPC-1:0] s_oh;
  reg [    3:0] s_bin;

  // The lane flags are picked by the one-hot start. The wide fields only
  // load D2 and the group's late selects, so they are picked through a
  // binary copy of the start to keep their load off the chain.
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      s_oh  = st_oh[k];
      s_bin = 4'd0;
      for (m = 0; m < VS; m = m + 1) s_bin = s_bin | ({4{s_oh[m]}} & m[3:0]);
      c_is32[k]    = 1'b0;
      c_ready[k]   = 1'b0;
      c_hi_ok[k]   = 1'b0;
      c_exc[k]     = 1'b0;
      c_hihalf[k]  = 1'b0;
      c_pd[k]      = 1'b0;
      c_taken[k]   = 1'b0;
      c_head[k]    = 1'b0;
      c_branch[k]  = 1'b0;
      c_win_end[k] = 1'b0;
      c_cut[k]     = 1'b0;
      c_entry[k]   = 1'b0;
      c_nocache[k] = 1'b0;
      c_new[k]     = 1'b0;
      for (m = 0; m < VS; m = m + 1) begin
        c_is32[k]    = c_is32[k] | (s_oh[m] & slot_is32[m]);
        c_ready[k]   = c_ready[k] | (s_oh[m] & p_ready[m]);
        c_hi_ok[k]   = c_hi_ok[k] | (s_oh[m] & p_hi_ok[m]);
        c_exc[k]     = c_exc[k] | (s_oh[m] & p_exc[m]);
        c_hihalf[k]  = c_hihalf[k] | (s_oh[m] & p_hihalf[m]);
        c_pd[k]      = c_pd[k] | (s_oh[m] & p_pd[m]);
        c_taken[k]   = c_taken[k] | (s_oh[m] & p_taken[m]);
        c_head[k]    = c_head[k] | (s_oh[m] & p_head[m]);
        c_branch[k]  = c_branch[k] | (s_oh[m] & p_branch[m]);
        c_win_end[k] = c_win_end[k] | (s_oh[m] & p_win_end[m]);
        c_cut[k]     = c_cut[k] | (s_oh[m] & slot_cut[m]);
        c_entry[k]   = c_entry[k] | (s_oh[m] & slot_entry[m]);
        c_nocache[k] = c_nocache[k] | (s_oh[m] & slot_nocache[m]);
        c_new[k]     = c_new[k] | (s_oh[m] & slot_new[m]);
      end
      c_cause[k] = p_cause[s_bin];
      c_bits[k]  = p_bits[s_bin];
      c_pc[k]    = slot_pc[{1'b0, s_bin}];
      c_ptr[k]   = slot_ptr[s_bin];
      c_rel[k]   = slot_rel[s_bin];
    end
  end

  // Lane starts against the entry ends, and the PC of each start
  reg [VW-1:0] st_pc_oh[0:LANES];
  always @(*) begin
    for (k = 0; k <= LANES; k = k + 1) begin
      st_ge0[k]   = 1'b0;
      st_ge1[k]   = 1'b0;
      st_ge2[k]   = 1'b0;
      st_pc_oh[k] = {VW{1'b0}};
      for (m = 0; m < NPC; m = m + 1) begin
        st_ge0[k]   = st_ge0[k] | (st_oh[k][m] & (at_end0[m] | past_end0[m]));
        st_ge1[k]   = st_ge1[k] | (st_oh[k][m] & (at_end1[m] | past_end1[m]));
        st_ge2[k]   = st_ge2[k] | (st_oh[k][m] & (at_end2[m] | past_end2[m]));
        st_pc_oh[k] = st_pc_oh[k] | ({VW{st_oh[k][m]}} & slot_pc[m]);
      end
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign lane_cause[FW*g+:FW] = c_cause[g];
      assign lane_bits[32*g+:32]  = c_bits[g];
      assign lane_pc[VW*g+:VW]    = c_pc[g];
      assign lane_ptr[PW*g+:PW]   = c_ptr[g];
      assign lane_rel[RW*g+:RW]   = c_rel[g];
    end
    for (g = 0; g <= LANES; g = g + 1) begin : g_start_pc
      assign st_pc[VW*g+:VW] = st_pc_oh[g];
    end
  endgenerate

endmodule
