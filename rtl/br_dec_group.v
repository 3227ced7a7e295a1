// D1 group: the instructions that leave D1 together in this cycle.
//
// The held instruction of a predecode correction, if any, goes in front of
// the chain's six lanes. We find the first lane that cannot leave with the
// ones before it, the group size as a one-hot mask, the next decode position
// and how many fetch-buffer entries the group finishes.
`include "br_defs.vh"

module br_dec_group (
    input wire run,
    input wire fix_end,

    // Instruction held across a predecode correction
    input wire                     carry_valid,
    input wire                     carry_full,
    input wire [             15:0] carry_lo,
    input wire [             15:0] carry_hi,
    input wire [     `BR_VA_W-1:0] carry_pc,
    input wire [`BR_FTQ_PTR_W-1:0] carry_ptr,
    input wire [    `BR_REL_W-1:0] carry_rel,
    input wire                     carry_nocache,
    input wire                     carry_entry,
    input wire                     carry_head,
    input wire                     carry_join,

    // Head entry
    input wire                   h0_new,
    input wire                   h1_new,
    input wire                   h2_new,
    input wire                   h0_skip,
    input wire                   h0_active,
    input wire                   n0_pos,
    input wire                   brk_last0,
    input wire                   last_jump,
    input wire                   pos_at_end,
    input wire                   h1_ok,
    input wire                   h2_ok,
    input wire                   use_start_q,
    input wire                   pre_ok,
    input wire [           15:0] pre_hw,
    input wire [`BR_FAULT_W-1:0] pre_fault,

    // First six instructions on the chain
    input wire [              `BR_DEC_WIDTH-1:0] c_ready,
    input wire [              `BR_DEC_WIDTH-1:0] c_is32,
    input wire [              `BR_DEC_WIDTH-1:0] c_hi_ok,
    input wire [              `BR_DEC_WIDTH-1:0] c_exc,
    input wire [              `BR_DEC_WIDTH-1:0] c_hihalf,
    input wire [  `BR_DEC_WIDTH*`BR_FAULT_W-1:0] lane_cause,
    input wire [              `BR_DEC_WIDTH-1:0] c_cut,
    input wire [              `BR_DEC_WIDTH-1:0] c_pd,
    input wire [              `BR_DEC_WIDTH-1:0] c_taken,
    input wire [              `BR_DEC_WIDTH-1:0] c_head,
    input wire [              `BR_DEC_WIDTH-1:0] c_branch,
    input wire [              `BR_DEC_WIDTH-1:0] c_win_end,
    input wire [           `BR_DEC_WIDTH*32-1:0] lane_bits,
    input wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] lane_pc,
    input wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] lane_ptr,
    input wire [    `BR_DEC_WIDTH*`BR_REL_W-1:0] lane_rel,
    input wire [              `BR_DEC_WIDTH-1:0] c_entry,
    input wire [              `BR_DEC_WIDTH-1:0] c_nocache,
    input wire [              `BR_DEC_WIDTH-1:0] c_new,

    // Lane starts against each entry end, and their PCs
    input wire [               `BR_DEC_WIDTH:0] st_ge0,
    input wire [               `BR_DEC_WIDTH:0] st_ge1,
    input wire [               `BR_DEC_WIDTH:0] st_ge2,
    input wire [(`BR_DEC_WIDTH+1)*`BR_VA_W-1:0] st_pc,

    // Final list, held instruction first
    output wire [           `BR_DEC_WIDTH*32-1:0] list_bits,
    output wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] list_pc,
    output wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] list_ptr,
    output wire [    `BR_DEC_WIDTH*`BR_REL_W-1:0] list_rel,
    output wire [  `BR_DEC_WIDTH*`BR_FAULT_W-1:0] list_cause,
    output reg  [              `BR_DEC_WIDTH-1:0] f_exc,
    output reg  [              `BR_DEC_WIDTH-1:0] f_hihalf,
    output reg  [              `BR_DEC_WIDTH-1:0] f_full,
    output reg  [              `BR_DEC_WIDTH-1:0] f_taken,
    output reg  [              `BR_DEC_WIDTH-1:0] f_head,
    output reg  [              `BR_DEC_WIDTH-1:0] f_branch,
    output reg  [              `BR_DEC_WIDTH-1:0] f_entry,
    output reg  [              `BR_DEC_WIDTH-1:0] f_nocache,
    output reg  [              `BR_DEC_WIDTH-1:0] f_new,

    // Group events
    output reg                      ev_cut,
    output reg                      ev_exc,
    output reg                      ev_pd,
    output reg                      ev_hold,
    output reg                      ev_exc_new,
    output reg  [`BR_DEC_WIDTH-1:0] pd_at,
    output wire                     pd_load,
    output reg                      skip_pd,

    // Group size, next position and entry pops
    output wire                     m_none,
    output wire                     used_none,
    output reg  [     `BR_VA_W-1:0] used_pc,
    output reg                      ge0_last,
    output reg                      ge1_last,
    output reg                      pop0,
    output reg                      pop1,
    output reg                      pop2,
    output reg  [              1:0] pop_count,
    output reg  [              3:0] pop_sel,
    output wire [`BR_DEC_WIDTH-1:0] end_lane,
    output reg                      end_jump,
    output reg  [`BR_DEC_WIDTH-1:0] grp_valid
);

  localparam LANES = `BR_DEC_WIDTH;
  localparam HW = 16;
  localparam PW = `BR_FTQ_PTR_W;
  localparam RW = `BR_REL_W;
  localparam FW = `BR_FAULT_W;
  localparam VW = `BR_VA_W;

  integer k;

  reg [LANES:0] m_oh;
  reg [LANES:0] used_oh;

  wire [FW-1:0] c_cause[0:LANES-1];
  wire [31:0] c_bits[0:LANES-1];
  wire [VW-1:0] c_pc[0:LANES-1];
  wire [PW-1:0] c_ptr[0:LANES-1];
  wire [RW-1:0] c_rel[0:LANES-1];
  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign c_cause[g] = lane_cause[FW*g+:FW];
      assign c_bits[g]  = lane_bits[32*g+:32];
      assign c_pc[g]    = lane_pc[VW*g+:VW];
      assign c_ptr[g]   = lane_ptr[PW*g+:PW];
      assign c_rel[g]   = lane_rel[RW*g+:RW];
    end
  endgenerate

  // Held instruction in front of the new stream
  wire k_hi_ok = carry_full || (use_start_q && pre_ok);
  wire [HW-1:0] k_hi = carry_full ? carry_hi : pre_hw;
  wire k_is32 = (carry_lo[1:0] == 2'b11);
  wire k_exc = !carry_full && k_is32 && (pre_fault != `BR_FAULT_NONE);
  wire k_win_end = (carry_pc[4:1] == 4'hf) || (k_is32 && (carry_pc[4:1] == 4'he));

  // A held instruction leaves alone when the head does not continue its
  // block, because the merge takes a decoder beat whole and the path between
  // them comes from the cache
  wire carry_alone = carry_valid && !carry_join;

  // Final list: the held instruction, if any, goes first
  reg [LANES-1:0] f_ready;
  reg [FW-1:0] f_cause[0:LANES-1];
  reg [LANES-1:0] f_cut;
  reg [LANES-1:0] f_pd;
  reg [LANES-1:0] f_win_end;
  reg [31:0] f_bits[0:LANES-1];
  reg [VW-1:0] f_pc[0:LANES-1];
  reg [PW-1:0] f_ptr[0:LANES-1];
  reg [RW-1:0] f_rel[0:LANES-1];
  reg [2:0] src;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      if (carry_valid && (k == 0)) begin
        f_ready[k]   = use_start_q && (!k_is32 || k_hi_ok);
        f_exc[k]     = k_exc;
        f_hihalf[k]  = 1'b1;
        f_cause[k]   = pre_fault;
        f_cut[k]     = 1'b0;
        f_pd[k]      = 1'b0;
        f_full[k]    = 1'b1;
        f_taken[k]   = 1'b0;
        f_head[k]    = carry_head;
        f_branch[k]  = 1'b0;
        f_win_end[k] = k_win_end;
        f_bits[k]    = k_is32 ? {k_hi, carry_lo} : {16'b0, carry_lo};
        f_pc[k]      = carry_pc;
        f_ptr[k]     = carry_ptr;
        f_rel[k]     = carry_rel;
        f_entry[k]   = carry_entry;
        f_nocache[k] = carry_nocache;
        f_new[k]     = 1'b0;
      end else begin
        // Behind a held instruction each lane takes the chain lane before it.
        // Both candidates are read at constant indexes, because a 3-bit index
        // into the six lanes leaves codes 6 and 7 open (x) to the equivalence
        // check.
        src          = (k == 0) ? 3'd0 : k[2:0] - 3'd1;
        f_ready[k]   = (carry_valid ? c_ready[src] : c_ready[k]) && !carry_alone;
        f_exc[k]     = carry_valid ? c_exc[src] : c_exc[k];
        f_hihalf[k]  = carry_valid ? c_hihalf[src] : c_hihalf[k];
        f_cause[k]   = carry_valid ? c_cause[src] : c_cause[k];
        f_cut[k]     = carry_valid ? c_cut[src] : c_cut[k];
        f_pd[k]      = carry_valid ? c_pd[src] : c_pd[k];
        f_full[k]    = carry_valid ? (!c_is32[src] || c_hi_ok[src]) : (!c_is32[k] || c_hi_ok[k]);
        f_taken[k]   = carry_valid ? c_taken[src] : c_taken[k];
        f_head[k]    = carry_valid ? c_head[src] : c_head[k];
        f_branch[k]  = carry_valid ? c_branch[src] : c_branch[k];
        f_win_end[k] = carry_valid ? c_win_end[src] : c_win_end[k];
        f_bits[k]    = carry_valid ? c_bits[src] : c_bits[k];
        f_pc[k]      = carry_valid ? c_pc[src] : c_pc[k];
        f_ptr[k]     = carry_valid ? c_ptr[src] : c_ptr[k];
        f_rel[k]     = carry_valid ? c_rel[src] : c_rel[k];
        f_entry[k]   = carry_valid ? c_entry[src] : c_entry[k];
        f_nocache[k] = carry_valid ? c_nocache[src] : c_nocache[k];
        f_new[k]     = carry_valid ? c_new[src] : c_new[k];
      end
    end
  end

  // Group events. The group stops at the first lane that cannot leave with
  // the ones before it. What follows from the stop is worked out for every
  // possible stop lane from that lane's own flags, and the stop lane picks
  // among those outcomes last, so the prefix of clean lanes only steers
  // AND-OR selects.
  reg [LANES-1:0] clean;
  reg [  LANES:0] go;
  reg [  LANES:0] stop;
  reg             pd_found;
  always @(*) begin
    go[0]    = 1'b1;
    pd_at    = {LANES{1'b0}};
    pd_found = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      clean[k] = f_ready[k] && !f_cut[k] && !f_exc[k] && !f_pd[k];
      go[k+1]  = go[k] && clean[k];
      stop[k]  = go[k] && !clean[k];
      // The lane that raises the correction is the first with a mismatch,
      // so its select does not wait for the lanes in front of it
      pd_at[k] = f_pd[k] && !pd_found;
      pd_found = pd_found || f_pd[k];
    end
    stop[LANES] = go[LANES];
  end

  // Outcome of each stop lane: the group size one-hot (fused-pair cut
  // included), the chain lanes used, the entries finished and the next
  // position
  reg     [  LANES:0] adj;
  reg     [  LANES:0] s_cut;
  reg     [  LANES:0] s_exc;
  reg     [  LANES:0] s_exc_new;
  reg     [  LANES:0] s_pd;
  reg     [  LANES:0] s_hold;
  reg     [  LANES:0] s_m        [0:LANES];
  reg     [  LANES:0] s_used     [0:LANES];
  reg     [  LANES:0] s_less;
  reg     [  LANES:0] s_ge0;
  reg     [  LANES:0] s_ge1;
  reg     [  LANES:0] s_ge2;
  reg     [  LANES:0] s_ge0_last;
  reg     [  LANES:0] s_ge1_last;
  reg     [  LANES:0] s_pop0;
  reg     [  LANES:0] s_pop1;
  reg     [  LANES:0] s_pop2;
  reg     [      1:0] s_pop_count[0:LANES];
  reg     [      3:1] s_pop_sel  [0:LANES];
  reg     [   VW-1:0] s_pc       [0:LANES];
  reg     [  LANES:0] s_end_jump;
  reg     [LANES-1:0] s_grp      [0:LANES];
  reg                 s_above;
  integer             j;
  always @(*) begin
    adj[0] = 1'b0;
    for (k = 1; k <= LANES; k = k + 1) adj[k] = f_head[k-1] && !f_win_end[k-1] && !carry_alone;

    for (j = 0; j <= LANES; j = j + 1) begin
      s_m[j]       = {LANES + 1{1'b0}};
      s_cut[j]     = 1'b0;
      s_exc[j]     = 1'b0;
      s_exc_new[j] = 1'b0;
      s_pd[j]      = 1'b0;
      s_hold[j]    = 1'b0;
      if (j == LANES) begin
        if (adj[LANES]) s_m[j][LANES-1] = 1'b1;
        else s_m[j][LANES] = 1'b1;
      end else if (!f_ready[j]) begin
        if (adj[j] && (j > 0)) s_m[j][j-1] = 1'b1;
        else s_m[j][j] = 1'b1;
      end else if (f_cut[j]) begin
        s_cut[j]  = 1'b1;
        s_m[j][j] = 1'b1;
      end else if (f_exc[j]) begin
        s_exc[j]     = 1'b1;
        s_exc_new[j] = f_new[j];
        s_m[j][j+1]  = 1'b1;
      end else if (f_pd[j]) begin
        // The instruction at a false taken end is held when its upper half
        // is missing or when it may head a fused pair, so that it meets its
        // successor from the corrected stream.
        s_pd[j]   = 1'b1;
        s_hold[j] = !f_full[j] || f_head[j];
        if (f_full[j] && !f_head[j]) s_m[j][j+1] = 1'b1;
        else s_m[j][j] = 1'b1;
      end

      // Less one for a held instruction that leaves, plus one for one held back
      s_used[j] = s_m[j];
      if (carry_valid) s_used[j] = {1'b0, s_m[j][LANES:2], s_m[j][1] | s_m[j][0]};
      if (s_hold[j]) s_used[j] = {s_used[j][LANES-1:0], 1'b0};
      s_less        = {1'b0, s_used[j][LANES:1]};

      s_ge0[j]      = 1'b0;
      s_ge1[j]      = 1'b0;
      s_ge2[j]      = 1'b0;
      s_ge0_last[j] = 1'b0;
      s_ge1_last[j] = 1'b0;
      s_pc[j]       = {VW{1'b0}};
      for (k = 0; k <= LANES; k = k + 1) begin
        s_ge0[j]      = s_ge0[j] | (s_used[j][k] & st_ge0[k]);
        s_ge1[j]      = s_ge1[j] | (s_used[j][k] & st_ge1[k]);
        s_ge2[j]      = s_ge2[j] | (s_used[j][k] & st_ge2[k]);
        s_ge0_last[j] = s_ge0_last[j] | (s_less[k] & st_ge0[k]);
        s_ge1_last[j] = s_ge1_last[j] | (s_less[k] & st_ge1[k]);
        s_pc[j]       = s_pc[j] | ({VW{s_used[j][k]}} & st_pc[VW*k+:VW]);
      end

      s_pop0[j] = 1'b0;
      s_pop1[j] = 1'b0;
      s_pop2[j] = 1'b0;
      if (run) begin
        if (h0_skip || (h0_active && !n0_pos)) s_pop0[j] = 1'b1;
        else if (h0_active && !h0_new && (s_ge0[j] || s_pd[j] || s_cut[j])) s_pop0[j] = 1'b1;
        if (h0_active && n0_pos && h1_ok && !h1_new && s_ge1[j] && !s_used[j][0]) s_pop1[j] = 1'b1;
        // A cut inside the second entry ends it as well
        if (h0_active && n0_pos && h1_ok && s_cut[j] && s_ge0[j]) s_pop1[j] = 1'b1;
        if (s_pop1[j] && h2_ok && !h2_new && s_ge2[j]) s_pop2[j] = 1'b1;
        if (s_pop1[j] && h2_ok && s_cut[j] && s_ge1[j]) s_pop2[j] = 1'b1;
      end
      if (fix_end) s_pop_count[j] = 2'd1;
      else if (s_pop2[j]) s_pop_count[j] = 2'd3;
      else if (s_pop1[j]) s_pop_count[j] = 2'd2;
      else if (s_pop0[j]) s_pop_count[j] = 2'd1;
      else s_pop_count[j] = 2'd0;
      s_pop_sel[j]  = {s_pop2[j], s_pop1[j] && !s_pop2[j], s_pop0[j] && !s_pop1[j] && !s_pop2[j]};

      // Last lane of the group, and the lanes in it
      s_end_jump[j] = 1'b0;
      s_above       = 1'b0;
      for (k = LANES - 1; k >= 0; k = k - 1) begin
        s_end_jump[j] = s_end_jump[j] | (s_m[j][k+1] & f_branch[k]);
        s_above       = s_above || s_m[j][k+1];
        s_grp[j][k]   = s_above;
      end
    end
  end

  // Outcome of the stop lane
  reg [LANES-1:0] grp_above;
  reg [      3:1] pop_run;
  always @(*) begin
    m_oh       = {LANES + 1{1'b0}};
    used_oh    = {LANES + 1{1'b0}};
    ev_cut     = 1'b0;
    ev_exc     = 1'b0;
    ev_exc_new = 1'b0;
    ev_pd      = 1'b0;
    ev_hold    = 1'b0;
    ge0_last   = 1'b0;
    ge1_last   = 1'b0;
    pop0       = 1'b0;
    pop1       = 1'b0;
    pop2       = 1'b0;
    pop_count  = 2'd0;
    pop_run    = 3'b000;
    used_pc    = {VW{1'b0}};
    end_jump   = 1'b0;
    grp_above  = {LANES{1'b0}};
    for (j = 0; j <= LANES; j = j + 1) begin
      m_oh       = m_oh | ({LANES + 1{stop[j]}} & s_m[j]);
      used_oh    = used_oh | ({LANES + 1{stop[j]}} & s_used[j]);
      ev_cut     = ev_cut | (stop[j] & s_cut[j]);
      ev_exc     = ev_exc | (stop[j] & s_exc[j]);
      ev_exc_new = ev_exc_new | (stop[j] & s_exc_new[j]);
      ev_pd      = ev_pd | (stop[j] & s_pd[j]);
      ev_hold    = ev_hold | (stop[j] & s_hold[j]);
      ge0_last   = ge0_last | (stop[j] & s_ge0_last[j]);
      ge1_last   = ge1_last | (stop[j] & s_ge1_last[j]);
      pop0       = pop0 | (stop[j] & s_pop0[j]);
      pop1       = pop1 | (stop[j] & s_pop1[j]);
      pop2       = pop2 | (stop[j] & s_pop2[j]);
      pop_count  = pop_count | ({2{stop[j]}} & s_pop_count[j]);
      pop_run    = pop_run | ({3{stop[j]}} & s_pop_sel[j]);
      used_pc    = used_pc | ({VW{stop[j]}} & s_pc[j]);
      end_jump   = end_jump | (stop[j] & s_end_jump[j]);
      grp_above  = grp_above | ({LANES{stop[j]}} & s_grp[j]);
    end
    // The fixup cycle pops the fixed entry and nothing else, and D1 does
    // not run then, so no stop lane counts
    pop_sel = fix_end ? 4'b0010 : {pop_run, !(|pop_run)};
    // A taken end that the last instruction reaches exactly is a real one
    // when that instruction is a jump or branch, and needs no correction
    skip_pd = h0_active && !n0_pos && brk_last0 && !(last_jump && pos_at_end);
  end

  assign m_none    = m_oh[0];
  assign end_lane  = m_oh[LANES:1];
  assign used_none = used_oh[0];

  // Emitted group
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1)
    grp_valid[k] = run && h0_active && (n0_pos || carry_valid) && grp_above[k];
  end

  // A correction is raised at the entry or from the group
  assign pd_load = h0_active && ((!n0_pos && !carry_valid) ? skip_pd : ev_pd);

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_list
      assign list_bits[32*g+:32]  = f_bits[g];
      assign list_pc[VW*g+:VW]    = f_pc[g];
      assign list_ptr[PW*g+:PW]   = f_ptr[g];
      assign list_rel[RW*g+:RW]   = f_rel[g];
      assign list_cause[FW*g+:FW] = f_cause[g];
    end
  endgenerate

endmodule
