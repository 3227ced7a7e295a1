// Speculative global and path history for TAGE-SC-L. Direction bits go into
// a circular buffer, and each table keeps its index and tag folds of the last
// L bits up to date one block at a time. Every FTQ entry records the buffer
// pointer, path and folds from before its own block, so a squash restores
// them exactly and then replays the squashed block's rewritten branch.
`include "br_defs.vh"

module br_tage_hist (
    input wire clk,
    input wire rst,

    // Block written into the FTQ
    input wire                     enq_fire,
    input wire [`BR_FTQ_IDX_W-1:0] enq_slot,
    input wire [     `BR_VA_W-1:0] enq_start,
    input wire                     enq_br_valid,
    input wire                     enq_taken,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_IDX_W-1:0] sq_slot,
    input wire [    `BR_BRT_W-1:0] sq_brtype,
    input wire                     sq_taken,

    // Table hashes of the P1 block
    output wire [`BR_TAGE_TABLES*`BR_TAGE_IDX_W-1:0] p1_idx,
    output wire [`BR_TAGE_TABLES*`BR_TAGE_TAG_W-1:0] p1_tag,
    output wire [             `BR_TAGE_SC_IDX_W-1:0] p1_sc_idx,

    // Table hashes of a committed block
    input  wire [                 `BR_FTQ_IDX_W-1:0] tr_slot,
    input  wire [                      `BR_VA_W-1:0] tr_start,
    output wire [`BR_TAGE_TABLES*`BR_TAGE_IDX_W-1:0] tr_idx,
    output wire [`BR_TAGE_TABLES*`BR_TAGE_TAG_W-1:0] tr_tag,
    output wire [             `BR_TAGE_SC_IDX_W-1:0] tr_sc_idx
);

  localparam TABLES = `BR_TAGE_TABLES;
  localparam DEPTH = `BR_FTQ_DEPTH;
  localparam SEL_W = `BR_FTQ_IDX_W;
  localparam HPTR_W = `BR_TAGE_HPTR_W;
  localparam HIST_LEN = 1 << HPTR_W;
  localparam PATH_W = `BR_TAGE_PATH_W;
  localparam FOLD_W = `BR_TAGE_FOLDS_W;
  localparam FOLDS_W = TABLES * FOLD_W;
  localparam STATE_W = HPTR_W + PATH_W + FOLDS_W;
  localparam IDX_W = `BR_TAGE_IDX_W;
  localparam TAG_W = `BR_TAGE_TAG_W;
  localparam SC_IDX_W = `BR_TAGE_SC_IDX_W;

  // Fold layout inside a table's FOLD_W bits
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [SEL_W-1:0] DEPTH_SEL = DEPTH_WORD[SEL_W-1:0];
  localparam [SEL_W-1:0] SEL_ZERO = {SEL_W{1'b0}};

  localparam IF_W = 10;
  localparam T1_W = 11;
  localparam T2_W = 10;
  localparam IF_LO = 0;
  localparam T1_LO = IF_W;
  localparam T2_LO = IF_W + T1_W;

  // Geometric history lengths. The buffer is longer than the longest one by
  // more than the blocks in flight, so a restore still finds its bits.
  function integer table_len;
    input integer t;
    begin
      case (t)
        0: table_len = 5;
        1: table_len = 10;
        2: table_len = 20;
        3: table_len = 40;
        4: table_len = 80;
        default: table_len = 160;
      endcase
    end
  endfunction

  // Hashes read only some of the PC bits
  /* verilator lint_off UNUSEDSIGNAL */
  // The top index bit, used by the 2,048-entry tables only, takes PC bits
  // beyond the fold's reach
  function [IDX_W-1:0] hash_idx;
    input [`BR_VA_W-1:0] pc;
    input [IF_W-1:0] fold;
    input [PATH_W-1:0] path;
    input [IDX_W-1:0] path_mask;
    begin
      hash_idx = {pc[21] ^ pc[32], pc[10:1] ^ pc[20:11] ^ fold} ^ (path[IDX_W-1:0] & path_mask);
    end
  endfunction

  function [TAG_W-1:0] hash_tag;
    input [`BR_VA_W-1:0] pc;
    input [T1_W-1:0] fold1;
    input [T2_W-1:0] fold2;
    begin
      hash_tag = pc[11:1] ^ pc[22:12] ^ fold1 ^ {fold2, 1'b0};
    end
  endfunction

  function [SC_IDX_W-1:0] hash_sc;
    input [`BR_VA_W-1:0] pc;
    input [IF_W-1:0] fold;
    begin
      hash_sc = pc[6:1] ^ fold[SC_IDX_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // History state
  reg [HIST_LEN-1:0] hbuf_reg;
  reg [  HPTR_W-1:0] hptr_reg;
  reg [  PATH_W-1:0] path_reg;
  reg [ FOLDS_W-1:0] folds_reg;

  // Checkpoints, one per FTQ entry, not reset. Each table's folds sit in an
  // array of their own to keep every array small. The valid bits keep a
  // squash from restoring a slot that no block has written since reset.
  localparam HEAD_W = HPTR_W + PATH_W;

  reg [HEAD_W-1:0] ckpt_head_reg[0:DEPTH-1];
  reg ckpt_pbit_reg[0:DEPTH-1];
  reg [TABLES-1:0] ckpt_out_reg[0:DEPTH-1];
  reg [DEPTH-1:0] ckpt_valid_reg;
  wire [FOLDS_W-1:0] rs_ckpt_folds;
  wire [FOLDS_W-1:0] tr_ckpt_folds;

  // Restore, one cycle after the squash
  reg rs_valid_reg;
  reg [SEL_W-1:0] rs_sel_reg;
  reg rs_br_reg;
  reg rs_taken_reg;

  always @(posedge clk) begin
    if (rst) rs_valid_reg <= 1'b0;
    else rs_valid_reg <= sq_valid;
  end

  always @(posedge clk) begin
    rs_sel_reg <= sq_slot;
    rs_br_reg <= sq_brtype != `BR_BRT_NONE;
    rs_taken_reg <= sq_taken;
  end

  wire rs_known = ckpt_valid_reg[(rs_sel_reg<DEPTH_SEL)?rs_sel_reg : SEL_ZERO];
  wire [STATE_W-1:0] rs_state = rs_known ? {ckpt_head_reg[(rs_sel_reg < DEPTH_SEL) ? rs_sel_reg : SEL_ZERO], rs_ckpt_folds} :
      {STATE_W{1'b0}};

  // One update path serves both the enqueue and the restore, which never
  // meet because nothing is enqueued in or just after a squash cycle.
  wire enq_pbit = enq_start[1] ^ enq_start[5];
  wire [STATE_W-1:0] base_state = rs_valid_reg ? rs_state : {hptr_reg, path_reg, folds_reg};
  wire [HPTR_W-1:0] base_hptr = base_state[STATE_W-1-:HPTR_W];
  wire [PATH_W-1:0] base_path = base_state[FOLDS_W+:PATH_W];
  wire [FOLDS_W-1:0] base_folds = base_state[FOLDS_W-1:0];
  wire step = rs_valid_reg ? (rs_known && rs_br_reg) : (enq_fire && enq_br_valid);
  wire step_bit = rs_valid_reg ? rs_taken_reg : enq_taken;
  wire step_pbit = rs_valid_reg ? ckpt_pbit_reg[(rs_sel_reg < DEPTH_SEL) ? rs_sel_reg : SEL_ZERO] : enq_pbit;

  // The bits that leave each window. A checkpoint keeps the ones its own
  // enqueue read, which are still in the buffer at the restore because the
  // pointer moves by fewer than 96 blocks in between, so the restore does
  // not read the buffer through the checkpoint's pointer.
  wire [TABLES-1:0] enq_out;
  wire [TABLES-1:0] rs_out = rs_known ? ckpt_out_reg[(rs_sel_reg < DEPTH_SEL) ? rs_sel_reg : SEL_ZERO] :
      {TABLES{1'b0}};

  wire [FOLDS_W-1:0] stepped_folds;

  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_fold
      localparam integer LEN = table_len(t);
      localparam [31:0] LEN_WORD = LEN;
      localparam [HPTR_W-1:0] LEN_PTR = LEN_WORD[HPTR_W-1:0];
      localparam integer IF_POS = LEN % IF_W;
      localparam integer T1_POS = LEN % T1_W;
      localparam integer T2_POS = LEN % T2_W;

      wire [  IF_W-1:0] fold_i = base_folds[t*FOLD_W+IF_LO+:IF_W];
      wire [  T1_W-1:0] fold_1 = base_folds[t*FOLD_W+T1_LO+:T1_W];
      wire [  T2_W-1:0] fold_2 = base_folds[t*FOLD_W+T2_LO+:T2_W];

      wire [HPTR_W-1:0] out_ptr = hptr_reg - LEN_PTR;
      assign enq_out[t] = hbuf_reg[out_ptr];
      wire out_bit = rs_valid_reg ? rs_out[t] : enq_out[t];

      wire [IF_W-1:0] next_i = {fold_i[IF_W-2:0], fold_i[IF_W-1] ^ step_bit} ^
          ({{(IF_W - 1) {1'b0}}, out_bit} << IF_POS);
      wire [T1_W-1:0] next_1 = {fold_1[T1_W-2:0], fold_1[T1_W-1] ^ step_bit} ^
          ({{(T1_W - 1) {1'b0}}, out_bit} << T1_POS);
      wire [T2_W-1:0] next_2 = {fold_2[T2_W-2:0], fold_2[T2_W-1] ^ step_bit} ^
          ({{(T2_W - 1) {1'b0}}, out_bit} << T2_POS);

      assign stepped_folds[t*FOLD_W+:FOLD_W] = {next_2, next_1, next_i};
    end
  endgenerate

  wire [HPTR_W-1:0] stepped_hptr = base_hptr + 1'b1;
  wire [PATH_W-1:0] stepped_path = {base_path[PATH_W-2:0], step_pbit};

  // The free slot at the pointer is written in every cycle, which keeps the
  // late enqueue off the buffer's enables. No window reads that slot, and a
  // step writes it again before it joins the history.
  always @(posedge clk) begin
    if (rst) hbuf_reg <= {HIST_LEN{1'b0}};
    else hbuf_reg[base_hptr] <= step_bit;
  end

  always @(posedge clk) begin
    if (rst) begin
      hptr_reg  <= {HPTR_W{1'b0}};
      path_reg  <= {PATH_W{1'b0}};
      folds_reg <= {FOLDS_W{1'b0}};
    end else if (rs_valid_reg || enq_fire) begin
      if (step) begin
        hptr_reg  <= stepped_hptr;
        path_reg  <= stepped_path;
        folds_reg <= stepped_folds;
      end else begin
        hptr_reg  <= base_hptr;
        path_reg  <= base_path;
        folds_reg <= base_folds;
      end
    end
  end

  // Checkpoint write at enqueue
  wire [SEL_W-1:0] enq_sel = enq_slot;

  always @(posedge clk) begin
    if (rst) ckpt_valid_reg <= {DEPTH{1'b0}};
    else if (enq_fire) ckpt_valid_reg[enq_sel] <= 1'b1;
  end

  always @(posedge clk) begin
    if (enq_fire) begin
      ckpt_head_reg[enq_sel] <= {hptr_reg, path_reg};
      ckpt_pbit_reg[enq_sel] <= enq_pbit;
      ckpt_out_reg[enq_sel]  <= enq_out;
    end
  end

  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_ckpt
      reg [FOLD_W-1:0] fold_reg[0:DEPTH-1];

      always @(posedge clk) begin
        if (enq_fire) fold_reg[enq_sel] <= folds_reg[t*FOLD_W+:FOLD_W];
      end

      assign rs_ckpt_folds[t*FOLD_W+:FOLD_W] = fold_reg[(rs_sel_reg < DEPTH_SEL) ? rs_sel_reg : SEL_ZERO];
      assign tr_ckpt_folds[t*FOLD_W+:FOLD_W] = fold_reg[(tr_slot<DEPTH_SEL)?tr_slot : SEL_ZERO];
    end
  endgenerate

  // Hashes
  wire [ HEAD_W-1:0] tr_head = ckpt_head_reg[(tr_slot<DEPTH_SEL)?tr_slot : SEL_ZERO];
  wire [ PATH_W-1:0] tr_path = tr_head[PATH_W-1:0];
  wire [FOLDS_W-1:0] tr_folds = tr_ckpt_folds;

  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_hash
      localparam integer LEN = table_len(t);
      localparam [IDX_W-1:0] PATH_MASK = (LEN >= IDX_W) ? {IDX_W{1'b1}} :
          ({{(IDX_W - 1) {1'b0}}, 1'b1} << LEN) - 1'b1;

      assign p1_idx[t*IDX_W+:IDX_W] = hash_idx(
          enq_start, folds_reg[t*FOLD_W+IF_LO+:IF_W], path_reg, PATH_MASK
      );
      assign p1_tag[t*TAG_W+:TAG_W] = hash_tag(
          enq_start, folds_reg[t*FOLD_W+T1_LO+:T1_W], folds_reg[t*FOLD_W+T2_LO+:T2_W]
      );
      assign tr_idx[t*IDX_W+:IDX_W] = hash_idx(
          tr_start, tr_folds[t*FOLD_W+IF_LO+:IF_W], tr_path, PATH_MASK
      );
      assign tr_tag[t*TAG_W+:TAG_W] = hash_tag(
          tr_start, tr_folds[t*FOLD_W+T1_LO+:T1_W], tr_folds[t*FOLD_W+T2_LO+:T2_W]
      );
    end
  endgenerate

  assign p1_sc_idx = hash_sc(enq_start, folds_reg[FOLD_W+IF_LO+:IF_W]);
  assign tr_sc_idx = hash_sc(tr_start, tr_folds[FOLD_W+IF_LO+:IF_W]);

  // The training read ignores the pointer field
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HPTR_W-1:0] unused_tr_hptr = tr_head[HEAD_W-1-:HPTR_W];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
