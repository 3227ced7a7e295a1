// TAGE-SC-L direction predictor. The bimodal base is read in P0 and gives the
// fast direction in P1. The tagged tables are read when the block is written
// into the FTQ, so their history already holds every older block, and P2
// matches tags, adds the corrector and consults the loop predictor. When the
// final direction of a conditional branch differs from the fast one, P3
// asks the FTQ to override the block.
`include "br_defs.vh"

module br_tage (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_BRT_W-1:0] sq_brtype,
    input wire                     sq_taken,

    // P0 and P1 of br_npc
    input  wire                     p0_valid,
    input  wire [     `BR_VA_W-1:0] p0_pc,
    input  wire                     p1_valid,
    input  wire                     p1_offer,
    input  wire                     enq_ready,
    input  wire [`BR_FTQ_PTR_W-1:0] p1_ptr,
    input  wire [     `BR_VA_W-1:0] p1_start,
    input  wire                     enq_br_valid,
    input  wire [    `BR_BRT_W-1:0] enq_br_type,
    input  wire                     enq_taken,
    input  wire [     `BR_VA_W-1:0] enq_target,
    input  wire [     `BR_VA_W-1:0] p1_ret_pc,
    output wire                     bim_taken,
    output wire                     steal,

    // Override at P3
    output wire                     ov_valid,
    output wire [`BR_FTQ_PTR_W-1:0] ov_ptr,
    output wire                     ov_taken,
    output wire [     `BR_VA_W-1:0] ov_target,

    // Training at commit
    input wire                     tr_valid,
    input wire [`BR_FTQ_PTR_W-1:0] tr_ptr,
    input wire [     `BR_VA_W-1:0] tr_start,
    input wire                     tr_br_valid,
    input wire [    `BR_BRT_W-1:0] tr_br_type,
    input wire                     tr_taken,
    input wire                     tr_mispred
);

  `include "br_func.vh"

  localparam TABLES = `BR_TAGE_TABLES;
  localparam ROW_W = `BR_TAGE_ROW_W;
  localparam BIM_ROW_W = `BR_TAGE_BIM_ROW_W;
  localparam COL_W = `BR_TAGE_COL_W;
  localparam IDX_W = `BR_TAGE_IDX_W;
  localparam TAG_W = `BR_TAGE_TAG_W;
  localparam ENTRY_W = `BR_TAGE_ENTRY_W;
  localparam RAM_W = `BR_TAGE_RAM_W;
  localparam BCOL_W = `BR_TAGE_BIM_COL_W;
  localparam SC_W = `BR_TAGE_SC_W;
  localparam SC_IDX_W = `BR_TAGE_SC_IDX_W;
  localparam LOOP_TAG_W = `BR_TAGE_LOOP_TAG_W;
  localparam [2:0] CTR_FLIP = 3'b100;
  localparam [1:0] BIM_FLIP = 2'b10;

  // Hashes read only some of the PC bits
  /* verilator lint_off UNUSEDSIGNAL */
  function [BIM_ROW_W-1:0] bim_row_of;
    input [`BR_VA_W-1:0] pc;
    begin
      bim_row_of = pc[13:6] ^ pc[21:14];
    end
  endfunction

  function [SC_IDX_W-1:0] sc_bias_of;
    input [`BR_VA_W-1:0] pc;
    begin
      sc_bias_of = pc[6:1] ^ pc[12:7];
    end
  endfunction

  function [LOOP_TAG_W-1:0] loop_tag_of;
    input [`BR_VA_W-1:0] pc;
    begin
      loop_tag_of = pc[12:1] ^ pc[24:13];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The FTQ takes the P1 block
  wire p1_fire = p1_offer && enq_ready && !sq_valid;

  // History and the P1 hashes
  wire [TABLES*IDX_W-1:0] p1_idx;
  wire [TABLES*TAG_W-1:0] p1_tag;
  wire [SC_IDX_W-1:0] p1_sc_idx;
  wire [TABLES*IDX_W-1:0] tr_idx;
  wire [TABLES*TAG_W-1:0] tr_tag;
  wire [SC_IDX_W-1:0] tr_sc_idx;

  br_tage_hist u_hist (
      .clk         (clk),
      .rst         (rst),
      .enq_fire    (p1_fire),
      .enq_slot    (p1_ptr[`BR_FTQ_IDX_W-1:0]),
      .enq_start   (p1_start),
      .enq_br_valid(enq_br_valid),
      .enq_taken   (enq_taken),
      .sq_valid    (sq_valid),
      .sq_slot     (sq_ptr[`BR_FTQ_IDX_W-1:0]),
      .sq_brtype   (sq_brtype),
      .sq_taken    (sq_taken),
      .p1_idx      (p1_idx),
      .p1_tag      (p1_tag),
      .p1_sc_idx   (p1_sc_idx),
      .tr_slot     (tr_ptr[`BR_FTQ_IDX_W-1:0]),
      .tr_start    (tr_start),
      .tr_idx      (tr_idx),
      .tr_tag      (tr_tag),
      .tr_sc_idx   (tr_sc_idx)
  );

  // Arrays
  wire sweep_busy;
  wire sweep_ahead;
  wire [RAM_W-1:0] bim_rdata;
  wire [TABLES*RAM_W-1:0] tag_rdata;
  wire [TABLES*ROW_W-1:0] p1_rows;
  wire tr_grant;
  wire tr_write;
  wire tr_bim_access;
  wire tr_bim_write;
  wire [RAM_W-1:0] tr_bim_rdata;
  wire [BIM_ROW_W-1:0] tr_bim_row;
  wire [TABLES*ROW_W-1:0] tr_rows;
  wire [RAM_W-1:0] tr_bim_wdata;
  wire [TABLES*RAM_W-1:0] tr_wdata;
  wire train_steal;

  wire [BIM_ROW_W-1:0] p0_bim_row = bim_row_of(p0_pc);

  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_rows
      assign p1_rows[t*ROW_W+:ROW_W] = p1_idx[t*IDX_W+COL_W+:ROW_W];
    end
  endgenerate

  br_tage_tables u_tables (
      .clk          (clk),
      .rst          (rst),
      .sweep_busy   (sweep_busy),
      .sweep_ahead  (sweep_ahead),
      .p0_read      (p0_valid),
      .p0_row       (p0_bim_row),
      .bim_rdata    (bim_rdata),
      .p1_read      (p1_valid),
      .p1_rows      (p1_rows),
      .tag_rdata    (tag_rdata),
      .tr_grant     (tr_grant),
      .tr_write     (tr_write),
      .tr_bim_access(tr_bim_access),
      .tr_bim_write (tr_bim_write),
      .tr_bim_rdata (tr_bim_rdata),
      .tr_bim_row   (tr_bim_row),
      .tr_rows      (tr_rows),
      .tr_bim_wdata (tr_bim_wdata),
      .tr_wdata     (tr_wdata)
  );

  // P0 stays off the arrays in the cycle after steal, while they are swept
  // or training must go ahead
  assign steal = train_steal;

  // P1: bimodal direction. The macro output is only good in the first P1
  // cycle, so it is held for a block that waits there. The column comes from
  // our own copy of the P0 PC, which keeps br_npc's start register off the
  // path back into br_npc.
  reg p1_fresh_reg;
  reg [1:0] bim_held_reg;
  reg [BCOL_W-1:0] p1_bim_col_reg;

  always @(posedge clk) begin
    if (p0_valid) p1_bim_col_reg <= p0_pc[BCOL_W:1];
  end

  wire [1:0] bim_now = bim_rdata[p1_bim_col_reg*2+:2] ^ BIM_FLIP;
  wire [1:0] p1_bim = p1_fresh_reg ? bim_now : bim_held_reg;

  always @(posedge clk) begin
    if (rst) p1_fresh_reg <= 1'b0;
    else p1_fresh_reg <= p0_valid;
  end

  always @(posedge clk) begin
    if (p1_fresh_reg) bim_held_reg <= bim_now;
  end

  assign bim_taken = p1_bim[1];

  // Corrector tables
  wire [SC_W-1:0] sc_bias_nt;
  wire [SC_W-1:0] sc_bias_t;
  wire [SC_W-1:0] sc_hist;
  wire [SC_IDX_W-1:0] tr_sc_bias_idx;
  wire tr_sc_pred;
  wire [SC_IDX_W-1:0] tr_sc_hist_idx;
  wire [SC_W-1:0] tr_sc_bias;
  wire [SC_W-1:0] tr_sc_hist;
  wire tr_sc_write;
  wire tr_sc_taken;

  br_tage_sc u_sc (
      .clk        (clk),
      .rst        (rst),
      .rd_bias_idx(sc_bias_of(p1_start)),
      .rd_hist_idx(p1_sc_idx),
      .rd_bias_nt (sc_bias_nt),
      .rd_bias_t  (sc_bias_t),
      .rd_hist    (sc_hist),
      .tr_bias_idx(tr_sc_bias_idx),
      .tr_pred    (tr_sc_pred),
      .tr_hist_idx(tr_sc_hist_idx),
      .tr_bias    (tr_sc_bias),
      .tr_hist    (tr_sc_hist),
      .tr_write   (tr_sc_write),
      .tr_taken   (tr_sc_taken)
  );

  // P2 registers, loaded when the block is written into the FTQ
  reg p2_valid_reg;
  reg [`BR_FTQ_PTR_W-1:0] p2_ptr_reg;
  reg p2_cond_reg;
  reg p2_fast_reg;
  reg [`BR_VA_W-1:0] p2_target_reg;
  reg [`BR_VA_W-1:0] p2_fall_reg;
  reg [TABLES*IDX_W-1:0] p2_idx_reg;
  reg [TABLES*TAG_W-1:0] p2_tag_reg;
  reg [1:0] p2_bim_ctr_reg;
  reg [SC_W-1:0] p2_sc_nt_reg;
  reg [SC_W-1:0] p2_sc_t_reg;
  reg [SC_W-1:0] p2_sc_hist_reg;
  reg [LOOP_TAG_W-1:0] p2_loop_tag_reg;

  always @(posedge clk) begin
    if (rst) p2_valid_reg <= 1'b0;
    else p2_valid_reg <= p1_fire;
  end

  always @(posedge clk) begin
    if (p1_fire) begin
      p2_ptr_reg <= p1_ptr;
      p2_cond_reg <= enq_br_valid && (enq_br_type == `BR_BRT_COND);
      p2_fast_reg <= enq_taken;
      p2_target_reg <= enq_target;
      p2_fall_reg <= p1_ret_pc;
      p2_idx_reg <= p1_idx;
      p2_tag_reg <= p1_tag;
      p2_bim_ctr_reg <= p1_bim;
      p2_sc_nt_reg <= sc_bias_nt;
      p2_sc_t_reg <= sc_bias_t;
      p2_sc_hist_reg <= sc_hist;
      p2_loop_tag_reg <= loop_tag_of(p1_start);
    end
  end

  // P2: tag match. Training never takes the tagged port in the cycle a block
  // leaves P1, so every block has its own rows.
  reg [TABLES-1:0] p2_hit;
  reg [ENTRY_W-1:0] p2_entry[0:TABLES-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IDX_W-1:0] p2_index;
  /* verilator lint_on UNUSEDSIGNAL */
  integer k;

  always @(*) begin
    for (k = 0; k < TABLES; k = k + 1) begin
      p2_index = p2_idx_reg[k*IDX_W+:IDX_W];
      p2_entry[k] = tag_rdata[k*RAM_W+p2_index[COL_W-1:0]*ENTRY_W+:ENTRY_W];
      p2_hit[k] = p2_entry[k][`BR_TAGE_E_TAG] == p2_tag_reg[k*TAG_W+:TAG_W];
    end
  end

  reg prov_hit;
  reg alt_hit;
  reg [2:0] prov;
  reg [2:0] alt;

  always @(*) begin
    prov_hit = 1'b0;
    alt_hit = 1'b0;
    prov = 3'd0;
    alt = 3'd0;
    for (k = 0; k < TABLES; k = k + 1) begin
      if (p2_hit[k]) begin
        alt_hit = prov_hit;
        alt = prov;
        prov_hit = 1'b1;
        prov = k[2:0];
      end
    end
  end

  wire use_alt;
  wire [2:0] prov_ctr = p2_entry[(prov<TABLES)?prov : 3'd0][`BR_TAGE_E_CTR] ^ CTR_FLIP;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] alt_ctr = p2_entry[(alt<TABLES)?alt : 3'd0][`BR_TAGE_E_CTR] ^ CTR_FLIP;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] prov_u = p2_entry[(prov<TABLES)?prov : 3'd0][`BR_TAGE_E_U];
  wire prov_weak = (prov_ctr == 3'd3) || (prov_ctr == 3'd4);
  wire p2_bim = p2_bim_ctr_reg[1];
  wire alt_pred = alt_hit ? alt_ctr[2] : p2_bim;
  wire prov_new = prov_weak && (prov_u == 2'd0);
  wire tage_pred = !prov_hit ? p2_bim : ((prov_new && use_alt) ? alt_pred : prov_ctr[2]);
  wire tage_weak = !prov_hit || prov_weak;

  // Corrector: flips a weak TAGE direction when its sum is strong enough.
  // Both sums are formed from registers, and the TAGE direction only picks
  // one at the end.
  wire [SC_W:0] sc_t_c = {p2_sc_t_reg, 1'b1};
  wire [SC_W:0] sc_nt_c = {p2_sc_nt_reg, 1'b1};
  wire [SC_W:0] sc_hist_c = {p2_sc_hist_reg, 1'b1};
  wire signed [7:0] sc_sum_t = $signed(
      {sc_t_c[SC_W], sc_t_c}
  ) + $signed(
      {sc_hist_c[SC_W], sc_hist_c}
  );
  wire signed [7:0] sc_sum_nt = $signed(
      {sc_nt_c[SC_W], sc_nt_c}
  ) + $signed(
      {sc_hist_c[SC_W], sc_hist_c}
  );
  wire sc_flip_t = sc_sum_t <= -`BR_TAGE_SC_FLIP;
  wire sc_flip_nt = sc_sum_nt >= `BR_TAGE_SC_FLIP;
  wire sc_flip = tage_weak && (tage_pred ? sc_flip_t : sc_flip_nt);
  wire sc_pred = tage_pred ^ sc_flip;

  // P3 registers
  reg ov_valid_reg;
  reg [`BR_FTQ_PTR_W-1:0] ov_ptr_reg;
  reg ov_taken_reg;
  reg [`BR_VA_W-1:0] ov_target_reg;

  // Loop predictor wins when it is confident
  wire p2_killed = sq_valid && !br_ptr_older(p2_ptr_reg, sq_ptr);
  wire p2_live = p2_valid_reg && !p2_killed;
  wire loop_use;
  wire loop_pred;
  wire final_pred = loop_use ? loop_pred : sc_pred;

  // Only a confident direction overrides. A weak counter is right about as
  // often as the fast direction, and a wrong override costs a redirect.
  wire bim_strong = p2_bim_ctr_reg == 2'd0 || p2_bim_ctr_reg == 2'd3;
  wire tage_strong = prov_hit ? !prov_weak : bim_strong;
  wire final_strong = loop_use || sc_flip || tage_strong;

  br_tage_loop u_loop (
      .clk       (clk),
      .rst       (rst),
      .p2_valid  (p2_valid_reg),
      .p2_live   (p2_live),
      .p2_cond   (p2_cond_reg),
      .p2_slot   (p2_ptr_reg[`BR_FTQ_IDX_W-1:0]),
      .p2_tag    (p2_loop_tag_reg),
      .p2_use    (loop_use),
      .p2_pred   (loop_pred),
      .p3_final  (ov_taken_reg),
      .sq_valid  (sq_valid),
      .sq_slot   (sq_ptr[`BR_FTQ_IDX_W-1:0]),
      .sq_brtype (sq_brtype),
      .sq_taken  (sq_taken),
      .tr_valid  (tr_valid && tr_br_valid && (tr_br_type == `BR_BRT_COND)),
      .tr_tag    (loop_tag_of(tr_start)),
      .tr_taken  (tr_taken),
      .tr_mispred(tr_mispred)
  );

  // P3: the override request, from registers

  always @(posedge clk) begin
    if (rst) ov_valid_reg <= 1'b0;
    else ov_valid_reg <= p2_live && p2_cond_reg && final_strong && (final_pred != p2_fast_reg);
  end

  always @(posedge clk) begin
    ov_ptr_reg <= p2_ptr_reg;
    ov_taken_reg <= final_pred;
    ov_target_reg <= final_pred ? p2_target_reg : p2_fall_reg;
  end

  assign ov_valid = ov_valid_reg;
  assign ov_ptr = ov_ptr_reg;
  assign ov_taken = ov_taken_reg;
  assign ov_target = ov_target_reg;

  // Settled blocks: every counter that a correct outcome would train is
  // already saturated that way, so such a commit needs no array access.
  // The record is written when the block leaves P2, killed or not.
  reg settled_reg[0:`BR_FTQ_DEPTH-1];
  reg settled_dir_reg[0:`BR_FTQ_DEPTH-1];

  // A block with no provider is settled on a saturated bimodal counter alone,
  // because a right outcome then neither moves it nor allocates. The loop
  // predictor trains from its own flops, so it does not unsettle a block.
  wire prov_saturated = (prov_ctr == 3'd0) || (prov_ctr == 3'd7);
  wire prov_settled = prov_saturated && !prov_new && (alt_pred == prov_ctr[2]);
  wire settled_dir = prov_hit ? prov_ctr[2] : p2_bim;
  wire p2_settled = (!prov_hit || prov_settled) && bim_strong && (p2_bim == settled_dir) &&
      !sc_flip;

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      settled_reg[p2_ptr_reg[`BR_FTQ_IDX_W-1:0]] <= p2_settled;
      settled_dir_reg[p2_ptr_reg[`BR_FTQ_IDX_W-1:0]] <= settled_dir;
    end
  end

  // Training. The record slot is the FTQ index, so the wrap bit is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_tr_wrap = tr_ptr[`BR_FTQ_PTR_W-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BR_FTQ_IDX_W-1:0] tr_slot = tr_ptr[`BR_FTQ_IDX_W-1:0];
  wire tr_cond = tr_valid && tr_br_valid && (tr_br_type == `BR_BRT_COND);
  wire tr_settled = (tr_slot < `BR_FTQ_DEPTH) ?
      (settled_reg[tr_slot] && (settled_dir_reg[tr_slot] == tr_taken)) : 1'b0;

  br_tage_train u_train (
      .clk         (clk),
      .rst         (rst),
      .push        (tr_cond && !tr_settled),
      .push_bim_row(bim_row_of(tr_start)),
      .push_bim_col(tr_start[BCOL_W:1]),
      .push_idx    (tr_idx),
      .push_tag    (tr_tag),
      .push_sc_bias(sc_bias_of(tr_start)),
      .push_sc_hist(tr_sc_idx),
      .push_taken  (tr_taken),
      .p0_valid    (p0_valid),
      .p1_valid    (p1_valid),
      .p0_bank     (p0_bim_row[0]),
      .sweep_busy  (sweep_busy),
      .sweep_ahead (sweep_ahead),
      .squash      (sq_valid),
      .steal       (train_steal),
      .grant       (tr_grant),
      .write       (tr_write),
      .bim_access  (tr_bim_access),
      .bim_write   (tr_bim_write),
      .bim_row     (tr_bim_row),
      .rows        (tr_rows),
      .bim_wdata   (tr_bim_wdata),
      .wdata       (tr_wdata),
      .bim_rdata   (tr_bim_rdata),
      .tag_rdata   (tag_rdata),
      .use_alt     (use_alt),
      .sc_bias_idx (tr_sc_bias_idx),
      .sc_pred     (tr_sc_pred),
      .sc_hist_idx (tr_sc_hist_idx),
      .sc_bias     (tr_sc_bias),
      .sc_hist     (tr_sc_hist),
      .sc_write    (tr_sc_write),
      .sc_taken    (tr_sc_taken)
  );

endmodule
