// D1: instruction starts across windows, blocks and one taken end.
//
// We lay the halfwords of the three oldest fetch-buffer entries out as one
// view that starts at the decode position and follows the instruction chain:
// the head's own halfwords first, then each next entry's, from its start when
// it opens a new stream and on the sequential path otherwise. Up to six
// instructions leave per cycle into the D2 register. The stage also checks
// predicted-taken ends (predecode correction), turns faulting bytes into
// exception slots and stops the stream behind an exception. An entry pushed
// in this cycle (a bypass read) is decoded from its start and windows alone;
// its end, break and drop arrive late, so they are applied to the D2 register
// in the next cycle, which trims the group and rewinds the stage if needed.
`include "br_defs.vh"

module br_dec_align (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,

    // Entry i is the one being pushed
    input wire h0_new,
    input wire h1_new,
    input wire h2_new,

    // Stored fields of entry i, for the paths that do not wait for the push
    input wire                 h0_q_first,
    input wire [          1:0] h0_q_win_lo,
    input wire [          1:0] h0_q_roff,
    input wire [`BR_REL_W-1:0] h0_q_end_rel,
    input wire                 h0_q_last,
    input wire                 h0_q_brk,
    input wire                 h0_q_dead,
    input wire                 h1_q_first,
    input wire [          1:0] h1_q_roff,
    input wire [`BR_REL_W-1:0] h1_q_end_rel,
    input wire                 h1_q_last,
    input wire                 h1_q_brk,
    input wire                 h1_q_dead,
    input wire                 h2_q_first,
    input wire [          1:0] h2_q_roff,
    input wire [`BR_REL_W-1:0] h2_q_end_rel,
    input wire                 h2_q_last,
    input wire                 h2_q_brk,
    input wire                 h2_q_dead,

    // Oldest fetch-buffer entry
    input wire                     h0_has_data,
    input wire                     h0_dead,
    input wire                     h0_cut_valid,
    input wire [    `BR_REL_W-1:0] h0_cut_rel,
    input wire                     h0_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h0_ptr,
    input wire [  `BR_WADDR_W-1:0] h0_win,
    input wire                     h0_two,
    input wire                     h0_stream,
    input wire [     `BR_VA_W-1:0] h0_start,
    input wire [    `BR_REL_W-1:0] h0_end_rel,
    input wire                     h0_brk,
    input wire                     h0_last,
    input wire [2*`BR_FAULT_W-1:0] h0_fault,
    input wire [   `BR_LINE_W-1:0] h0_data,
    input wire                     h0_nocache,

    // Second entry
    input wire                     h1_has_data,
    input wire                     h1_dead,
    input wire                     h1_cut_valid,
    input wire [    `BR_REL_W-1:0] h1_cut_rel,
    input wire                     h1_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h1_ptr,
    input wire [  `BR_WADDR_W-1:0] h1_win,
    input wire                     h1_two,
    input wire                     h1_stream,
    input wire [              6:1] h1_start_hw,
    input wire [    `BR_REL_W-1:0] h1_end_rel,
    input wire                     h1_brk,
    input wire                     h1_last,
    input wire [2*`BR_FAULT_W-1:0] h1_fault,
    input wire [   `BR_LINE_W-1:0] h1_data,
    input wire                     h1_nocache,

    // Third entry
    input wire                     h2_has_data,
    input wire                     h2_dead,
    input wire                     h2_cut_valid,
    input wire [    `BR_REL_W-1:0] h2_cut_rel,
    input wire                     h2_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h2_ptr,
    input wire [  `BR_WADDR_W-1:0] h2_win,
    input wire                     h2_two,
    input wire                     h2_stream,
    input wire [              6:1] h2_start_hw,
    input wire [    `BR_REL_W-1:0] h2_end_rel,
    input wire                     h2_brk,
    input wire                     h2_last,
    input wire [2*`BR_FAULT_W-1:0] h2_fault,
    input wire [   `BR_LINE_W-1:0] h2_data,
    input wire                     h2_nocache,

    // Windows read before a probe or flush
    input wire nocache_all,

    output reg [1:0] pop_count,

    // D2 register
    input  wire                                   d2_take,
    output wire [              `BR_DEC_WIDTH-1:0] d2_valid,
    output reg  [           `BR_DEC_WIDTH*32-1:0] d2_bits,
    output reg  [     `BR_DEC_WIDTH*`BR_VA_W-1:0] d2_pc,
    output reg  [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] d2_ptr,
    output reg  [    `BR_DEC_WIDTH*`BR_REL_W-1:0] d2_rel,
    output reg  [  `BR_DEC_WIDTH*`BR_FAULT_W-1:0] d2_fault,
    output reg  [              `BR_DEC_WIDTH-1:0] d2_hihalf,
    output wire [              `BR_DEC_WIDTH-1:0] d2_taken,
    output reg  [              `BR_DEC_WIDTH-1:0] d2_entry,
    output reg  [              `BR_DEC_WIDTH-1:0] d2_nocache,

    // Predecode correction
    output reg                     pd_valid,
    output reg [`BR_FTQ_PTR_W-1:0] pd_ptr,
    output reg [    `BR_REL_W-1:0] pd_rel,
    output reg [    `BR_REL_W-1:0] pd_end_rel,
    output reg [     `BR_VA_W-1:0] pd_target,

    // Exception delivered by D3
    input wire                     stop_valid,
    input wire [`BR_FTQ_PTR_W-1:0] stop_ptr,
    input wire [    `BR_REL_W-1:0] stop_rel,

    output wire busy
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

  // Stage state
  reg          sync_reg;
  reg          sync_next;
  reg          fresh_reg;
  reg          fresh_next;
  reg [VW-1:0] pos_reg;
  reg [VW-1:0] pos_next;
  reg          halt_reg;
  reg          halt_next;
  reg [PW-1:0] halt_ptr_reg;
  reg [PW-1:0] halt_ptr_next;
  reg [RW-1:0] halt_rel_reg;
  reg [RW-1:0] halt_rel_next;
  reg          pd_wait_reg;
  reg          pd_wait_next;
  reg          drop_head_reg;
  reg          drop_head_next;
  reg          entry_wait_reg;
  reg          entry_wait_next;
  reg          resume_reg;
  reg          resume_next;
  reg          last_valid_reg;
  reg          last_valid_next;
  reg [PW-1:0] last_ptr_reg;
  reg [PW-1:0] last_ptr_next;
  reg [RW-1:0] last_rel_reg;
  reg [RW-1:0] last_rel_next;

  // D2 register control
  reg [LANES-1:0] d2_valid_reg;
  reg [LANES-1:0] d2_taken_reg;
  reg [LANES-1:0] d2_new_reg;

  // Late fields of the entry that was new in the last cycle
  reg [RW-1:0] late_end_rel_reg;
  reg          late_brk_reg;
  reg          late_last_reg;
  reg          late_dead_reg;
  reg          late_halt_reg;

  // Stage state in front of the last group
  reg          before_sync_reg;
  reg          before_fresh_reg;
  reg [VW-1:0] before_pos_reg;
  reg          before_entry_wait_reg;
  reg          before_resume_reg;
  reg          before_last_valid_reg;
  reg [PW-1:0] before_last_ptr_reg;
  reg [RW-1:0] before_last_rel_reg;

  // Stage state after the fixup of the D2 register
  reg          sync_cur;
  reg          fresh_cur;
  reg [VW-1:0] pos_cur;
  reg          halt_cur;
  reg          entry_wait_cur;
  reg          resume_cur;
  reg          last_valid_cur;
  reg [PW-1:0] last_ptr_cur;
  reg [RW-1:0] last_rel_cur;
  reg          fix_end;
  reg          fix_any;

  // Instruction held across a predecode correction
  reg          carry_valid_reg;
  reg          carry_valid_next;
  reg          carry_full_reg;
  reg          carry_full_next;
  reg [HW-1:0] carry_lo_reg;
  reg [HW-1:0] carry_lo_next;
  reg [HW-1:0] carry_hi_reg;
  reg [HW-1:0] carry_hi_next;
  reg [VW-1:0] carry_pc_reg;
  reg [VW-1:0] carry_pc_next;
  reg [PW-1:0] carry_ptr_reg;
  reg [PW-1:0] carry_ptr_next;
  reg [RW-1:0] carry_rel_reg;
  reg [RW-1:0] carry_rel_next;
  reg          carry_nocache_reg;
  reg          carry_nocache_next;
  reg          carry_entry_reg;
  reg          carry_entry_next;

  reg          pd_valid_next;
  reg [PW-1:0] pd_ptr_next;
  reg [RW-1:0] pd_rel_next;
  reg [RW-1:0] pd_end_rel_next;
  reg [VW-1:0] pd_target_next;

  assign busy = pd_valid;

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

  // Stage enable: nothing moves in a squash cycle or while the D2
  // register is blocked, and nothing moves until a requested correction
  // has come back as a squash. A cycle that fixes up new lanes only loads
  // the fixed state, so that the fixup stays off the D1 paths.
  wire d2_free = !(|d2_valid) || d2_take;
  wire run = !sq_valid && !pd_wait_reg && d2_free && !fix_any;

  // A block's later reads continue its chain even when it opens a stream
  wire h0_first = (h0_start[6:5] == h0_win[1:0]);
  wire h1_first = (h1_start_hw[6:5] == h1_win[1:0]);
  wire h2_first = (h2_start_hw[6:5] == h2_win[1:0]);
  // The selector sends the block after a predecode correction as a
  // continuation, but D1 has left the chain at the false end, so that
  // block's first read restarts decoding from its start.
  // A new entry is taken only as a block's first read, so everything but
  // that check assumes it is one, and the push stays off the chain.
  wire h0_first_a = h0_new || h0_q_first;
  wire h1_first_a = h1_new || h1_q_first;
  wire h2_first_a = h2_new || h2_q_first;
  wire h0_stream_start = (h0_stream || resume_reg) && h0_first_a;
  wire h1_stream_start = h1_stream && h1_first_a;
  wire h2_stream_start = h2_stream && h2_first_a;

  // Late fields of an entry pushed this cycle are not used here. Its data
  // implies its push, so the push itself is not looked at either.
  wire h0_dead_known = !h0_new && h0_q_dead;
  wire h0_last_known = !h0_new && h0_q_last;
  wire h0_brk_known = !h0_new && h0_q_brk;
  wire h1_dead_known = !h1_new && h1_q_dead;
  wire h1_last_known = !h1_new && h1_q_last;
  wire h1_brk_known = !h1_new && h1_q_brk;
  wire h2_dead_known = !h2_new && h2_q_dead;
  wire h2_last_known = !h2_new && h2_q_last;
  wire h2_brk_known = !h2_new && h2_q_brk;

  // Head entry and decode position
  wire use_start0 = h0_stream_start && (!sync_reg || fresh_reg);
  wire entry0 = use_start0 && h0_stream;
  wire [VW-1:0] pos_eff = use_start0 ? h0_start : pos_reg;

  wire [1:0] h0_win_lo = h0_new ? h0_start[6:5] : h0_q_win_lo;
  wire [1:0] pos_wdiff = use_start0 ? 2'd0 : pos_reg[6:5] - h0_win_lo;
  wire [SI_W-1:0] idx0 = {1'b0, pos_wdiff, pos_eff[4:1]};
  wire [RW-1:0] roff0 = {h0_new ? 2'd0 : h0_q_roff, 4'b0};
  wire [SI_W-1:0] data_end0 = h0_two ? 7'd32 : 7'd16;
  wire [SI_W-1:0] end_idx0 = {1'b0, h0_q_end_rel} - {1'b0, roff0};
  wire [SI_W-1:0] own_end0 = !h0_last_known ? data_end0 : (end_idx0[SI_W-1] ? {SI_W{1'b0}} : end_idx0);
  wire [SI_W-1:0] n0 = own_end0 - idx0;
  wire n0_pos = !n0[SI_W-1] && (n0 != {SI_W{1'b0}});

  // A new head is taken only as a block's first read, with no held
  // instruction in front of it and with its start ahead of the position
  wire h0_ready = h0_has_data && (!h0_new || (h0_first && !carry_valid_reg && n0_pos));
  wire h0_skip = h0_ready && (h0_dead_known || halt_reg || drop_head_reg || (!sync_reg && !h0_stream_start));
  wire h0_active = h0_ready && !h0_skip;
  wire brk_last0 = h0_brk_known && h0_last_known;

  // Second entry: continues the chain, or opens the stream after a taken end
  wire h1_ok = h1_has_data && (!h1_new || h1_first) && !h1_dead_known && (brk_last0 ? h1_stream_start : !h1_stream_start);
  wire [SI_W-1:0] s1 = h1_first_a ? {3'b0, h1_start_hw[4:1]} : {SI_W{1'b0}};
  wire [RW-1:0] roff1 = {h1_new ? 2'd0 : h1_q_roff, 4'b0};
  wire [SI_W-1:0] data_end1 = h1_two ? 7'd32 : 7'd16;
  wire [SI_W-1:0] end_idx1 = {1'b0, h1_q_end_rel} - {1'b0, roff1};
  wire [SI_W-1:0] own_end1 = !h1_last_known ? data_end1 : (end_idx1[SI_W-1] ? {SI_W{1'b0}} : end_idx1);
  wire brk_last1 = h1_brk_known && h1_last_known;
  wire [SI_W-1:0] n1_end = n0 + own_end1 - s1;

  // The head's block goes on in the second entry and ends there taken
  wire cont_brk1 = !h0_last_known && h1_ok && brk_last1;

  // Third entry, after a short second entry
  wire h2_ok = h1_ok && h2_has_data && (!h2_new || h2_first) && !h2_dead_known && (brk_last1 ? h2_stream_start : !h2_stream_start);
  wire [SI_W-1:0] s2 = h2_first_a ? {3'b0, h2_start_hw[4:1]} : {SI_W{1'b0}};
  wire [RW-1:0] roff2 = {h2_new ? 2'd0 : h2_q_roff, 4'b0};
  wire [SI_W-1:0] data_end2 = h2_two ? 7'd32 : 7'd16;
  wire [SI_W-1:0] end_idx2 = {1'b0, h2_q_end_rel} - {1'b0, roff2};
  wire [SI_W-1:0] own_end2 = !h2_last_known ? data_end2 : (end_idx2[SI_W-1] ? {SI_W{1'b0}} : end_idx2);
  wire brk_last2 = h2_brk_known && h2_last_known;
  wire [SI_W-1:0] n2_end = n1_end + own_end2 - s2;
  wire cont_brk2 = !h1_last_known && h2_ok && brk_last2;

  // Halfword after a taken end, for an instruction that crosses it
  wire alt_ok = (own_end0 < data_end0);
  wire [HW-1:0] alt_hw = h0_hw[own_end0[4:0]];
  wire [FW-1:0] alt_fault = own_end0[4] ? h0_wfault1 : h0_wfault0;

  // Halfword before the stream start, for a held crossing instruction
  wire [4:0] idx0_m1 = idx0[4:0] - 1'b1;
  wire pre_ok = (idx0 != {SI_W{1'b0}}) && !idx0[5];
  wire [HW-1:0] pre_hw = h0_hw[idx0_m1[4:0]];
  wire [FW-1:0] pre_fault = idx0_m1[4] ? h0_wfault1 : h0_wfault0;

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
      idx_b = s1 + jj - n0;
      idx_c = s2 + jj - n1_end;
      in0   = n0_pos && (jj < n0);
      in1   = (jj < n1_end);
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
      if (in0 || !h1_ok) slot_pc[j] = slot_pc0[j];
      else if (in1 || !h2_ok) slot_pc[j] = {win_b, idx_b[3:0], 1'b0};
      else slot_pc[j] = {win_c, idx_c[3:0], 1'b0};

      if (j < VS) begin
        // Past a taken end the third entry's halfwords follow, else the
        // earlier entry's own sequential halfwords
        from0 = (idx_a < data_end0) && (in0 || (!brk_last0 && (in1 || !brk_last1 || !h2_ok)));
        b_ok = h1_ok && !in0 && !idx_b[SI_W-1] && (idx_b < data_end1);
        from1 = b_ok && (in1 || !brk_last1 || !h2_ok);
        c_ok = h2_ok && !in0 && !in1 && !idx_c[SI_W-1] && (idx_c < data_end2);
        slot_dv[j] = h0_active && (from0 || from1 || c_ok);
        if (from0) slot_hw[j] = h0_hw[idx_a[4:0]];
        else if (from1) slot_hw[j] = h1_hw[idx_b[4:0]];
        else slot_hw[j] = h2_hw[idx_c[4:0]];
        if (from0) slot_fault[j] = idx_a[4] ? h0_wfault1 : h0_wfault0;
        else if (from1) slot_fault[j] = idx_b[4] ? h1_wfault1 : h1_wfault0;
        else slot_fault[j] = idx_c[4] ? h2_wfault1 : h2_wfault0;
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

        slot_new[j] = ((slot_own[j] == OWN_H0) && h0_new) || ((slot_own[j] == OWN_H1) && h1_new) ||
            ((slot_own[j] == OWN_H2) && h2_new);

        slot_entry[j] = ((j == 0) && (entry0 || entry_wait_reg)) ||
            (!in0 && h1_ok && h1_stream_start && (idx_b == s1)) ||
            (!in0 && !in1 && h2_ok && h2_stream_start && (idx_c == s2));
      end
    end
  end

  // Instruction chain through the view. Every slot's start one and two
  // instructions on is known at once, so lane k's start takes k/2 lookups
  // instead of k.
  reg     [   4:0] st        [0:LANES];
  reg     [   4:0] st_nx1    [0:NPC-1];
  reg     [   4:0] st_nx2    [0:NPC-1];
  reg     [VS-1:0] slot_is32;
  integer          k;
  always @(*) begin
    for (k = 0; k < VS; k = k + 1) slot_is32[k] = (slot_hw[k][1:0] == 2'b11);
    for (k = 0; k < NPC; k = k + 1) begin
      if (k < VS) st_nx1[k] = k[4:0] + (slot_is32[k] ? 5'd2 : 5'd1);
      else st_nx1[k] = k[4:0];
    end
    for (k = 0; k < NPC; k = k + 1) begin
      if (k < VS) st_nx2[k] = slot_is32[k] ? st_nx1[k+2] : st_nx1[k+1];
      else st_nx2[k] = k[4:0];
    end
    st[0] = 5'd0;
    for (k = 1; k <= LANES; k = k + 1) begin
      if (k[0]) st[k] = st_nx1[st[k-1]];
      else st[k] = st_nx2[st[k-2]];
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

  // Fixup of the lanes that came from a new entry, now that its end, break
  // and drop are known. A lane past the end, every lane of a dropped read
  // and a lane that fails the predecode check are removed with all lanes
  // behind them, and the stage goes back to the first removed lane. A
  // branch at the taken end gets its taken flag, and the entry is popped.
  // The stage does not decode in a fixup cycle.
  reg [LANES-1:0] fix_bad;
  reg [LANES-1:0] fix_kill;
  reg [LANES-1:0] fix_taken;
  reg [   RW:0] fix_start;
  reg [   RW:0] fix_stop;
  reg           fix_exc;
  reg           fix_at_end;
  reg           fix_found;
  integer       x;
  always @(*) begin
    for (x = 0; x < LANES; x = x + 1) begin
      fix_start = {1'b0, d2_rel[RW*x+:RW]};
      fix_stop = fix_start + ((d2_bits[32*x+:2] == 2'b11) ? 7'd2 : 7'd1);
      fix_exc = (d2_fault[FW*x+:FW] != `BR_FAULT_NONE);
      fix_at_end = late_last_reg && late_brk_reg && (fix_stop == {1'b0, late_end_rel_reg});
      fix_taken[x] = d2_new_reg[x] && d2_valid_reg[x] && fix_at_end && is_branch(d2_bits[32*x+:16]);
      fix_bad[x] = d2_new_reg[x] && d2_valid_reg[x] &&
          (late_dead_reg || (late_last_reg && (fix_start >= {1'b0, late_end_rel_reg})) ||
           (late_last_reg && late_brk_reg && !fix_exc && (fix_stop > {1'b0, late_end_rel_reg})) ||
           (fix_at_end && !fix_exc && !is_branch(d2_bits[32*x+:16])));
    end
    fix_kill[0] = fix_bad[0];
    for (x = 1; x < LANES; x = x + 1) fix_kill[x] = fix_kill[x-1] || fix_bad[x];
    fix_end = |(fix_taken & ~fix_kill);
    fix_any = fix_end || fix_kill[LANES-1];

    sync_cur       = sync_reg;
    fresh_cur      = fresh_reg;
    pos_cur        = pos_reg;
    entry_wait_cur = entry_wait_reg;
    resume_cur     = resume_reg;
    last_valid_cur = last_valid_reg;
    last_ptr_cur   = last_ptr_reg;
    last_rel_cur   = last_rel_reg;
    halt_cur       = halt_reg && !((|fix_bad) && late_halt_reg);
    fix_found      = fix_bad[0];
    if (fix_bad[0]) begin
      sync_cur       = before_sync_reg;
      fresh_cur      = before_fresh_reg;
      pos_cur        = before_pos_reg;
      entry_wait_cur = before_entry_wait_reg;
      resume_cur     = before_resume_reg;
      last_valid_cur = before_last_valid_reg;
      last_ptr_cur   = before_last_ptr_reg;
      last_rel_cur   = before_last_rel_reg;
    end
    for (x = 1; x < LANES; x = x + 1) begin
      if (!fix_found && fix_bad[x]) begin
        fix_found      = 1'b1;
        sync_cur       = 1'b1;
        fresh_cur      = !d2_new_reg[x-1];
        pos_cur        = d2_pc[VW*x+:VW];
        entry_wait_cur = 1'b0;
        last_valid_cur = 1'b1;
        last_ptr_cur   = d2_ptr[PW*(x-1)+:PW];
        last_rel_cur   = d2_rel[RW*(x-1)+:RW];
      end
    end
    if (fix_end) begin
      sync_cur       = 1'b1;
      fresh_cur      = 1'b1;
      entry_wait_cur = 1'b0;
    end
  end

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

  // Chain instructions
  reg [LANES-1:0] c_ready;
  reg [LANES-1:0] c_is32;
  reg [LANES-1:0] c_hi_ok;
  reg [LANES-1:0] c_exc;
  reg [LANES-1:0] c_hihalf;
  reg [   FW-1:0] c_cause   [0:LANES-1];
  reg [LANES-1:0] c_cut;
  reg [LANES-1:0] c_pd;
  reg [LANES-1:0] c_taken;
  reg [LANES-1:0] c_head;
  reg [LANES-1:0] c_win_end;
  reg [     31:0] c_bits    [0:LANES-1];
  reg [   VW-1:0] c_pc      [0:LANES-1];
  reg [   VW-1:0] c_end_pc  [0:LANES-1];
  reg [   PW-1:0] c_ptr     [0:LANES-1];
  reg [   RW-1:0] c_rel     [0:LANES-1];
  reg [LANES-1:0] c_entry;
  reg [LANES-1:0] c_nocache;
  reg [LANES-1:0] c_new;

  reg [      4:0] s;
  reg [      3:0] s_p1;
  reg [      4:0] e;
  reg [   HW-1:0] lo;
  reg [   HW-1:0] hi;
  reg [   FW-1:0] hi_fault;
  reg             cross_brk;
  reg             own0;
  reg             own1;
  reg             own2;
  reg             ends_at0;
  reg             ends_at1;
  reg             ends_at2;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      s = st[k];
      s_p1 = s[3:0] + 1'b1;
      lo = slot_hw[s[3:0]];
      c_is32[k] = (s < VS) && slot_is32[s[3:0]];
      e = s + (c_is32[k] ? 5'd2 : 5'd1);
      own0 = (s < VS) && (slot_own[s[3:0]] == OWN_H0);
      own1 = (s < VS) && (slot_own[s[3:0]] == OWN_H1);
      own2 = (s < VS) && (slot_own[s[3:0]] == OWN_H2);
      ends_at0 = ({2'b0, e} == n0);
      ends_at1 = ({2'b0, e} == n1_end);
      ends_at2 = ({2'b0, e} == n2_end);

      cross_brk = own0 && brk_last0 && c_is32[k] && ({2'b0, s} + 1'b1 == n0);
      if (cross_brk) begin
        c_hi_ok[k] = alt_ok;
        hi         = alt_hw;
        hi_fault   = alt_fault;
      end else begin
        c_hi_ok[k] = (s + 1 < VS) && slot_dv[s_p1];
        hi         = slot_hw[s_p1];
        hi_fault   = slot_fault[s_p1];
      end

      c_bits[k] = c_is32[k] ? {hi, lo} : {16'b0, lo};
      c_exc[k] = (slot_fault[s[3:0]] != `BR_FAULT_NONE) || (c_is32[k] && c_hi_ok[k] && (hi_fault != `BR_FAULT_NONE));
      c_hihalf[k] = (slot_fault[s[3:0]] == `BR_FAULT_NONE);
      c_cause[k] = (slot_fault[s[3:0]] != `BR_FAULT_NONE) ? slot_fault[s[3:0]] : hi_fault;

      c_ready[k] = (s < VS) && slot_dv[s[3:0]] && (own0 || own1 || own2) &&
          ((slot_fault[s[3:0]] != `BR_FAULT_NONE) || !c_is32[k] || c_hi_ok[k] || cross_brk);

      // An instruction at a later entry's taken end waits until that entry
      // is the head, where the predecode check runs. One that crosses the
      // second entry's taken end also waits when the third entry follows,
      // since its upper half would come from the new stream.
      if (own1 && brk_last1 && !c_exc[k] && ({2'b0, e} > n1_end || (ends_at1 && !is_branch(
              c_bits[k][15:0]
          ))))
        c_ready[k] = 1'b0;
      if (own1 && brk_last1 && h2_ok && ({2'b0, e} > n1_end)) c_ready[k] = 1'b0;
      if ((own2 || (own1 && cont_brk2)) && brk_last2 && !c_exc[k] &&
          ({2'b0, e} > n2_end || (ends_at2 && !is_branch(c_bits[k][15:0]))))
        c_ready[k] = 1'b0;

      c_pd[k] = !c_exc[k] &&
          ((own0 && brk_last0 && (({2'b0, e} > n0) || (ends_at0 && !is_branch(c_bits[k][15:0])))) ||
           (own0 && cont_brk1 &&
            (({2'b0, e} > n1_end) || (ends_at1 && !is_branch(c_bits[k][15:0])))));
      c_taken[k] = (own0 && brk_last0 && ends_at0 && is_branch(c_bits[k][15:0])) ||
          ((own1 || (own0 && cont_brk1)) && brk_last1 && ends_at1 && is_branch(c_bits[k][15:0])) ||
          ((own2 || (own1 && cont_brk2)) && brk_last2 && ends_at2 && is_branch(c_bits[k][15:0]));
      c_cut[k] = slot_cut[s[3:0]];
      c_head[k] = is_fuse_head(lo);
      c_pc[k] = slot_pc[s];
      c_end_pc[k] = slot_pc0[e];
      c_win_end[k] = (c_pc[k][4:1] == 4'hf) || (c_is32[k] && (c_pc[k][4:1] == 4'he));
      c_ptr[k] = slot_ptr[s[3:0]];
      c_rel[k] = slot_rel[s[3:0]];
      c_entry[k] = slot_entry[s[3:0]];
      c_nocache[k] = slot_nocache[s[3:0]];
      c_new[k] = slot_new[s[3:0]];
    end
  end

  // Held instruction in front of the new stream
  wire k_hi_ok = carry_full_reg || (use_start0 && pre_ok);
  wire [HW-1:0] k_hi = carry_full_reg ? carry_hi_reg : pre_hw;
  wire k_is32 = (carry_lo_reg[1:0] == 2'b11);
  wire k_exc = !carry_full_reg && k_is32 && (pre_fault != `BR_FAULT_NONE);
  wire k_win_end = (carry_pc_reg[4:1] == 4'hf) || (k_is32 && (carry_pc_reg[4:1] == 4'he));

  // Final list: the held instruction, if any, goes first
  reg [LANES-1:0] f_ready;
  reg [LANES-1:0] f_exc;
  reg [LANES-1:0] f_hihalf;
  reg [FW-1:0] f_cause[0:LANES-1];
  reg [LANES-1:0] f_cut;
  reg [LANES-1:0] f_pd;
  reg [LANES-1:0] f_full;
  reg [LANES-1:0] f_taken;
  reg [LANES-1:0] f_head;
  reg [LANES-1:0] f_win_end;
  reg [31:0] f_bits[0:LANES-1];
  reg [VW-1:0] f_pc[0:LANES-1];
  reg [VW-1:0] f_end_pc[0:LANES-1];
  reg [PW-1:0] f_ptr[0:LANES-1];
  reg [RW-1:0] f_rel[0:LANES-1];
  reg [LANES-1:0] f_entry;
  reg [LANES-1:0] f_nocache;
  reg [LANES-1:0] f_new;
  reg [HW-1:0] f_hi[0:LANES-1];
  reg [2:0] src;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      if (carry_valid_reg && (k == 0)) begin
        f_ready[k]   = h0_active && use_start0 && (!k_is32 || k_hi_ok);
        f_exc[k]     = k_exc;
        f_hihalf[k]  = 1'b1;
        f_cause[k]   = pre_fault;
        f_cut[k]     = 1'b0;
        f_pd[k]      = 1'b0;
        f_full[k]    = 1'b1;
        f_taken[k]   = 1'b0;
        f_head[k]    = is_fuse_head(carry_lo_reg);
        f_win_end[k] = k_win_end;
        f_bits[k]    = k_is32 ? {k_hi, carry_lo_reg} : {16'b0, carry_lo_reg};
        f_hi[k]      = k_hi;
        f_pc[k]      = carry_pc_reg;
        f_end_pc[k]  = carry_pc_reg;
        f_ptr[k]     = carry_ptr_reg;
        f_rel[k]     = carry_rel_reg;
        f_entry[k]   = carry_entry_reg;
        f_nocache[k] = carry_nocache_reg;
        f_new[k]     = 1'b0;
      end else begin
        src          = carry_valid_reg ? k[2:0] - 3'd1 : k[2:0];
        f_ready[k]   = c_ready[src];
        f_exc[k]     = c_exc[src];
        f_hihalf[k]  = c_hihalf[src];
        f_cause[k]   = c_cause[src];
        f_cut[k]     = c_cut[src];
        f_pd[k]      = c_pd[src];
        f_full[k]    = !c_is32[src] || c_hi_ok[src];
        f_taken[k]   = c_taken[src];
        f_head[k]    = c_head[src];
        f_win_end[k] = c_win_end[src];
        f_bits[k]    = c_bits[src];
        f_hi[k]      = c_bits[src][31:16];
        f_pc[k]      = c_pc[src];
        f_end_pc[k]  = c_end_pc[src];
        f_ptr[k]     = c_ptr[src];
        f_rel[k]     = c_rel[src];
        f_entry[k]   = c_entry[src];
        f_nocache[k] = c_nocache[src];
        f_new[k]     = c_new[src];
      end
    end
  end

  // Group selection
  reg       stop;
  reg       ev_cut;
  reg       ev_exc;
  reg       ev_pd;
  reg       ev_hold;
  reg       ev_exc_new;
  reg [2:0] m;
  reg [2:0] pd_at;
  always @(*) begin
    stop    = 1'b0;
    ev_cut  = 1'b0;
    ev_exc  = 1'b0;
    ev_pd   = 1'b0;
    ev_hold = 1'b0;
    ev_exc_new = 1'b0;
    m       = 3'd0;
    pd_at   = 3'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      if (!stop) begin
        if (!f_ready[k]) begin
          stop = 1'b1;
        end else if (f_cut[k]) begin
          stop   = 1'b1;
          ev_cut = 1'b1;
        end else if (f_exc[k]) begin
          stop   = 1'b1;
          ev_exc = 1'b1;
          ev_exc_new = f_new[k];
          m      = k[2:0] + 3'd1;
        end else if (f_pd[k]) begin
          // The instruction at a false taken end is held when its upper
          // half is missing or when it may head a fused pair, so that it
          // meets its successor from the corrected stream.
          stop  = 1'b1;
          ev_pd = 1'b1;
          pd_at = k[2:0];
          if (f_full[k] && !f_head[k]) m = k[2:0] + 3'd1;
          else ev_hold = 1'b1;
        end else begin
          m = k[2:0] + 3'd1;
        end
      end
    end

    // Never end a group on a possible pair head whose successor is unseen
    if (!ev_exc && !ev_pd && (m != 3'd0) && f_head[m-1] && !f_win_end[m-1] &&
        ((m == LANES) || !f_ready[m]))
      m = m - 1'b1;
  end

  // Chain consumption and entry pops
  reg [     2:0] c_used;
  reg [ LANES:0] st_ge0;
  reg [ LANES:0] st_ge1;
  reg [ LANES:0] st_ge2;
  reg [  VW-1:0] st_pc    [0:LANES];
  reg            ge0_next;
  reg            ge1_next;
  reg            ge2_next;
  reg            ge0_last;
  reg            ge1_last;
  reg            pop0;
  reg            pop1;
  reg            pop2;
  reg            skip_pd;
  always @(*) begin
    c_used = (carry_valid_reg && (m != 3'd0)) ? m - 1'b1 : m;
    if (ev_hold) c_used = c_used + 1'b1;
    // Every lane's end is compared before the group size is known
    for (k = 0; k <= LANES; k = k + 1) begin
      st_ge0[k] = ({2'b0, st[k]} >= n0);
      st_ge1[k] = ({2'b0, st[k]} >= n1_end);
      st_ge2[k] = ({2'b0, st[k]} >= n2_end);
      st_pc[k]  = slot_pc[st[k]];
    end
    ge0_next = st_ge0[c_used];
    ge1_next = st_ge1[c_used];
    ge2_next = st_ge2[c_used];
    ge0_last = (c_used != 3'd0) && st_ge0[c_used-1'b1];
    ge1_last = (c_used != 3'd0) && st_ge1[c_used-1'b1];
    skip_pd = h0_active && !n0_pos && brk_last0;
    pop0 = 1'b0;
    pop1 = 1'b0;
    pop2 = 1'b0;
    if (run) begin
      if (h0_skip || (h0_active && !n0_pos)) pop0 = 1'b1;
      else if (h0_active && !h0_new && (ge0_next || ev_pd || ev_cut)) pop0 = 1'b1;
      if (h0_active && n0_pos && h1_ok && !h1_new && ge1_next && (c_used != 3'd0))
        pop1 = 1'b1;
      // A cut inside the second entry ends it as well
      if (h0_active && n0_pos && h1_ok && ev_cut && ge0_next) pop1 = 1'b1;
      if (pop1 && h2_ok && !h2_new && ge2_next) pop2 = 1'b1;
      if (pop1 && h2_ok && ev_cut && ge1_next) pop2 = 1'b1;
    end
    if (fix_end) pop_count = 2'd1;
    else if (pop2) pop_count = 2'd3;
    else if (pop1) pop_count = 2'd2;
    else if (pop0) pop_count = 2'd1;
    else pop_count = 2'd0;
  end

  // Emitted group
  reg [LANES-1:0] grp_valid;
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) grp_valid[k] = run && h0_active && n0_pos && (k < m);
    if (carry_valid_reg)
      for (k = 0; k < LANES; k = k + 1) grp_valid[k] = run && h0_active && (k < m);
  end
  wire grp_any = |grp_valid;

  // State update
  always @(*) begin
    sync_next       = sync_cur;
    fresh_next      = fresh_cur;
    pos_next        = pos_cur;
    halt_next       = halt_cur;
    halt_ptr_next   = halt_ptr_reg;
    halt_rel_next   = halt_rel_reg;
    pd_wait_next    = pd_wait_reg;
    drop_head_next  = drop_head_reg && !(run && h0_skip);
    entry_wait_next = entry_wait_cur;
    resume_next     = resume_cur && !(run && h0_active);
    // A stream start entered without an instruction leaving yet
    if (run && h0_skip) entry_wait_next = 1'b0;
    else if (run && h0_active)
      entry_wait_next = (entry0 || entry_wait_reg) && (c_used == 3'd0) && !pop0 && !carry_valid_reg;
    last_valid_next    = last_valid_cur;
    last_ptr_next      = last_ptr_cur;
    last_rel_next      = last_rel_cur;
    carry_valid_next   = carry_valid_reg;
    carry_full_next    = carry_full_reg;
    carry_lo_next      = carry_lo_reg;
    carry_hi_next      = carry_hi_reg;
    carry_pc_next      = carry_pc_reg;
    carry_ptr_next     = carry_ptr_reg;
    carry_rel_next     = carry_rel_reg;
    carry_nocache_next = carry_nocache_reg || nocache_all;
    carry_entry_next   = carry_entry_reg;
    pd_valid_next      = 1'b0;
    pd_ptr_next        = pd_ptr;
    pd_rel_next        = pd_rel;
    pd_end_rel_next    = pd_end_rel;
    pd_target_next     = pd_target;

    if (run && h0_skip) begin
      fresh_next = 1'b1;
    end else if (run && h0_active && !n0_pos && !carry_valid_reg) begin
      // The chain has already passed this entry
      fresh_next = 1'b1;
      pos_next   = pos_eff;
      sync_next  = 1'b1;
      if (skip_pd) begin
        pd_valid_next   = 1'b1;
        pd_ptr_next     = h0_ptr;
        pd_rel_next     = idx0[RW-1:0] + roff0;
        pd_end_rel_next = idx0[RW-1:0] + roff0;
        pd_target_next  = pos_eff;
        pd_wait_next    = 1'b1;
        resume_next     = 1'b1;
        sync_next       = 1'b0;
      end
    end else if (run && h0_active) begin
      sync_next = 1'b1;
      pos_next  = st_pc[c_used];
      if (pop2) fresh_next = 1'b1;
      else if (pop1) fresh_next = !ge1_last;
      else if (pop0) fresh_next = !ge0_last;
      else fresh_next = 1'b0;

      if (carry_valid_reg && (m != 3'd0)) carry_valid_next = 1'b0;

      if (m != 3'd0) begin
        last_valid_next = 1'b1;
        last_ptr_next   = f_ptr[m-1];
        last_rel_next   = f_rel[m-1];
      end

      if (ev_cut) sync_next = 1'b0;

      if (ev_exc) begin
        halt_next     = 1'b1;
        halt_ptr_next = f_ptr[m-1];
        halt_rel_next = f_rel[m-1];
      end

      if (ev_pd) begin
        pd_valid_next   = 1'b1;
        pd_ptr_next     = f_ptr[pd_at];
        pd_rel_next     = f_rel[pd_at];
        pd_end_rel_next = f_rel[pd_at] + (f_bits[pd_at][1:0] == 2'b11 ? 6'd2 : 6'd1);
        pd_target_next  = f_end_pc[pd_at];
        pd_wait_next    = 1'b1;
        resume_next     = 1'b1;
        sync_next       = 1'b0;
        if (ev_hold) begin
          carry_valid_next   = 1'b1;
          carry_full_next    = f_full[pd_at];
          carry_lo_next      = f_bits[pd_at][15:0];
          carry_hi_next      = f_hi[pd_at];
          carry_pc_next      = f_pc[pd_at];
          carry_ptr_next     = f_ptr[pd_at];
          carry_rel_next     = f_rel[pd_at];
          carry_nocache_next = f_nocache[pd_at] || nocache_all;
          carry_entry_next   = f_entry[pd_at];
        end
      end
    end

    // An illegal encoding found in D2 stops the stream from D3
    if (stop_valid) begin
      halt_next     = 1'b1;
      halt_ptr_next = stop_ptr;
      halt_rel_next = stop_rel;
    end

    // Squash
    if (sq_valid) begin
      pd_wait_next = 1'b0;
      if (sq_backend) begin
        entry_wait_next  = 1'b0;
        resume_next      = 1'b0;
        drop_head_next   = 1'b0;
        sync_next        = 1'b0;
        fresh_next       = 1'b1;
        halt_next        = 1'b0;
        carry_valid_next = 1'b0;
        last_valid_next  = 1'b0;
      end else begin
        // The rest of an entry already entered lies past the squash point
        if (last_valid_cur && br_squashed(last_ptr_cur, last_rel_cur, sq_ptr, sq_rel, 1'b0)) begin
          sync_next       = 1'b0;
          last_valid_next = 1'b0;
          entry_wait_next = 1'b0;
          if (sync_cur && !fresh_cur) drop_head_next = 1'b1;
        end
        if (halt_cur && br_squashed(halt_ptr_reg, halt_rel_reg, sq_ptr, sq_rel, sq_keep))
          halt_next = 1'b0;
        if (carry_valid_reg && br_squashed(carry_ptr_reg, carry_rel_reg, sq_ptr, sq_rel, sq_keep))
          carry_valid_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sync_reg        <= 1'b0;
      fresh_reg       <= 1'b1;
      halt_reg        <= 1'b0;
      pd_wait_reg     <= 1'b0;
      drop_head_reg   <= 1'b0;
      entry_wait_reg  <= 1'b0;
      resume_reg      <= 1'b0;
      last_valid_reg  <= 1'b0;
      carry_valid_reg <= 1'b0;
      pd_valid        <= 1'b0;
    end else begin
      sync_reg        <= sync_next;
      fresh_reg       <= fresh_next;
      halt_reg        <= halt_next;
      pd_wait_reg     <= pd_wait_next;
      drop_head_reg   <= drop_head_next;
      entry_wait_reg  <= entry_wait_next;
      resume_reg      <= resume_next;
      last_valid_reg  <= last_valid_next;
      carry_valid_reg <= carry_valid_next;
      pd_valid        <= pd_valid_next;
    end
  end

  always @(posedge clk) begin
    late_end_rel_reg      <= h0_new ? h0_end_rel : (h1_new ? h1_end_rel : h2_end_rel);
    late_brk_reg          <= h0_new ? h0_brk : (h1_new ? h1_brk : h2_brk);
    late_last_reg         <= h0_new ? h0_last : (h1_new ? h1_last : h2_last);
    late_dead_reg         <= h0_new ? h0_dead : (h1_new ? h1_dead : h2_dead);
    late_halt_reg         <= ev_exc_new;
    before_sync_reg       <= sync_reg;
    before_fresh_reg      <= fresh_reg;
    before_pos_reg        <= pos_reg;
    before_entry_wait_reg <= entry_wait_reg;
    before_resume_reg     <= resume_reg;
    before_last_valid_reg <= last_valid_reg;
    before_last_ptr_reg   <= last_ptr_reg;
    before_last_rel_reg   <= last_rel_reg;
  end

  always @(posedge clk) begin
    pos_reg           <= pos_next;
    halt_ptr_reg      <= halt_ptr_next;
    halt_rel_reg      <= halt_rel_next;
    last_ptr_reg      <= last_ptr_next;
    last_rel_reg      <= last_rel_next;
    carry_full_reg    <= carry_full_next;
    carry_lo_reg      <= carry_lo_next;
    carry_hi_reg      <= carry_hi_next;
    carry_pc_reg      <= carry_pc_next;
    carry_ptr_reg     <= carry_ptr_next;
    carry_rel_reg     <= carry_rel_next;
    carry_nocache_reg <= carry_nocache_next;
    carry_entry_reg   <= carry_entry_next;
    pd_ptr            <= pd_ptr_next;
    pd_rel            <= pd_rel_next;
    pd_end_rel        <= pd_end_rel_next;
    pd_target         <= pd_target_next;
  end

  // D2 register
  assign d2_valid = d2_valid_reg & ~fix_kill;
  assign d2_taken = d2_taken_reg | fix_taken;

  reg [LANES-1:0] d2_valid_next;
  always @(*) begin
    d2_valid_next = d2_take ? {LANES{1'b0}} : d2_valid;
    if (grp_any) d2_valid_next = grp_valid;
    if (sq_valid) begin
      for (k = 0; k < LANES; k = k + 1)
      if (sq_backend || br_squashed(d2_ptr[PW*k+:PW], d2_rel[RW*k+:RW], sq_ptr, sq_rel, sq_keep))
        d2_valid_next[k] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      d2_valid_reg <= {LANES{1'b0}};
      d2_new_reg   <= {LANES{1'b0}};
    end else begin
      d2_valid_reg <= d2_valid_next;
      d2_new_reg   <= grp_any ? (grp_valid & f_new) : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (grp_any) begin
      for (k = 0; k < LANES; k = k + 1) begin
        d2_bits[32*k+:32]  <= f_bits[k];
        d2_pc[VW*k+:VW]    <= f_pc[k];
        d2_ptr[PW*k+:PW]   <= f_ptr[k];
        d2_rel[RW*k+:RW]   <= f_rel[k];
        d2_fault[FW*k+:FW] <= f_exc[k] ? f_cause[k] : `BR_FAULT_NONE;
        d2_hihalf[k]       <= f_exc[k] && f_hihalf[k];
        d2_taken_reg[k]    <= f_taken[k];
        d2_entry[k]        <= f_entry[k];
        d2_nocache[k]      <= f_nocache[k] || nocache_all;
      end
    end else begin
      d2_taken_reg <= d2_taken;
      if (nocache_all) d2_nocache <= {LANES{1'b1}};
    end
  end

endmodule
