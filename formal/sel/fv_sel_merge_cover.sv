// Proof harness: br_sel_merge steps over the blocks that a fused pair covers
// wholly. Block 0 holds a 32-bit instruction and a lui and addi pair that
// runs past its end, blocks 1 to 3 are one to three halfwords long and
// block 4 is longer, and one 32-bit instruction follows the pair in
// whichever block holds its start. A covered block that ends on the pair's
// last halfword may end taken. When the pair ends with a jump, the
// instruction after it then starts the next block at the target. When it
// does not, the end is stale and the merge must wait for its correction,
// which never comes here. The solver picks the split of the pair, the block
// lengths, the taken block, the pair's kind, the start and which source
// holds each micro-op.
`include "br_defs.vh"

module fv_sel_merge_cover (
    input logic clk,

    // Free choices
    input logic [`BR_VA_W-1:0] start_any,
    input logic [         1:0] inside_any,
    input logic [         1:0] length_any[3],
    input logic                owner_any [3],
    input logic [         1:0] taken_any,
    input logic                jump_any,
    input logic                d4_offer,
    input logic                u4_offer,
    input logic [         6:0] free_count
);

  localparam int BLOCKS = 5;
  localparam int UOPS = 3;
  localparam int VA_W = `BR_VA_W;
  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int UOP_W = `BR_UOP_W;
  localparam int G_W = 3;
  localparam int LAST_LENGTH = 4;

  // Reset in the first cycle, blocks enqueued in the next five
  logic [2:0] step_reg = 3'd0;
  always_ff @(posedge clk) if (step_reg != 3'd7) step_reg <= step_reg + 3'd1;
  wire rst = step_reg == 3'd0;
  wire enq_valid = step_reg >= 3'd1 && step_reg <= 3'd5;
  wire [2:0] enq_block = step_reg - 3'd1;

  // The program is fixed for the whole run
  logic [VA_W-1:0] start_c;
  logic [1:0] inside_c;
  logic [1:0] length_c[3];
  logic owner_c[3];
  logic [1:0] taken_c;
  logic jump_c;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_c  <= start_any;
      inside_c <= inside_any;
      length_c <= length_any;
      owner_c  <= owner_any;
      taken_c  <= taken_any;
      jump_c   <= jump_any;
    end
  end

  // Halfword positions from the window of block 0. The pair starts two
  // halfwords in and has inside_c halfwords in block 0. Blocks behind a
  // taken one count from the target's window.
  logic [5:0] block_begin[BLOCKS];
  logic [5:0] block_end[BLOCKS];
  logic [VA_W-1:0] block_pc[BLOCKS];
  logic [`BR_REL_W-1:0] block_end_rel[BLOCKS];
  logic [BLOCKS-1:0] block_base;
  wire taken = taken_c != 2'd0;
  wire [VA_W-1:0] target_pc = {start_c[VA_W-1:12], 12'h800};

  always_comb begin
    block_begin[0] = 6'(start_c[4:1]);
    block_end[0]   = 6'(start_c[4:1]) + 6'd2 + 6'(inside_c);
    block_base[0]  = 1'b0;
    for (int b = 1; b < BLOCKS; b++) begin
      block_base[b]  = block_base[b-1] || (taken && b == int'(taken_c) + 1);
      block_begin[b] = (taken && b == int'(taken_c) + 1) ? 6'd0 : block_end[b-1];
      block_end[b]   = block_begin[b] + ((b <= 3) ? 6'(length_c[b-1]) : 6'(LAST_LENGTH));
    end
    // The end rel counts from the window of the block's own start
    for (int b = 0; b < BLOCKS; b++) begin
      block_pc[b] = (block_base[b] ? target_pc : {start_c[VA_W-1:5], 5'b0}) +
          VA_W'({block_begin[b], 1'b0});
      block_end_rel[b] = block_end[b] - ((block_begin[b] >= 6'd16) ? 6'd16 : 6'd0);
    end
  end

  logic [VA_W-1:0] after_pc;
  logic [2:0] after_block;

  always_comb begin
    after_block = 3'(BLOCKS - 1);
    for (int b = BLOCKS - 2; b >= 1; b--)
    if (block_end[b] > 6'(start_c[4:1]) + 6'd6) after_block = 3'(b);
    after_pc = start_c + VA_W'(12);
    if (taken) begin
      after_block = 3'(taken_c) + 3'd1;
      after_pc = target_pc;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (start_c[0] == 1'b0);
      assume (start_c[VA_W-1:12] == 36'h0000_8000_0);
      assume (start_c[4:1] <= 4'd2);
      assume (inside_c != 2'd0);
      for (int k = 0; k < 3; k++) assume (length_c[k] != 2'd0);
      // A taken block ends on the pair's last halfword
      if (taken) assume (block_end[taken_c] == 6'(start_c[4:1]) + 6'd6);
    end
  end

  // Micro-op table in program order: the instruction before the pair, the
  // pair, and the instruction after it
  logic [PTR_W-1:0] uop_ptr [UOPS];
  logic [ VA_W-1:0] uop_pc  [UOPS];
  logic [UOP_W-1:0] uop_word[UOPS];

  always_comb begin
    for (int i = 0; i < UOPS; i++) begin
      uop_word[i] = '0;
      uop_word[i][`BR_UOP_LAST] = 1'b1;
    end
    uop_ptr[0] = '0;
    uop_pc[0] = start_c;
    uop_ptr[1] = '0;
    uop_pc[1] = start_c + VA_W'(4);
    uop_word[1][`BR_UOP_KIND] = `BR_KIND_FUSED;
    uop_word[1][`BR_UOP_FKIND] = jump_c ? `BR_FKIND_AUIPC_JALR : `BR_FKIND_LUI_ADDI;
    uop_ptr[2] = PTR_W'(after_block);
    uop_pc[2] = after_pc;
  end

  // Sources, one micro-op at a time from their own position
  logic [G_W-1:0] d4_pos_reg;
  logic [G_W-1:0] u4_pos_reg;
  logic [G_W-1:0] written_reg;
  logic [G_W-1:0] d4_cur;
  logic [G_W-1:0] u4_cur;

  always_comb begin
    d4_cur = G_W'(UOPS);
    for (int k = UOPS - 1; k >= 0; k--) if (G_W'(k) >= d4_pos_reg && !owner_c[k]) d4_cur = G_W'(k);
    u4_cur = G_W'(UOPS);
    for (int k = UOPS - 1; k >= 0; k--) if (G_W'(k) >= u4_pos_reg && owner_c[k]) u4_cur = G_W'(k);
  end

  wire tables_ready = step_reg >= 3'd6;
  wire d4_has = tables_ready && d4_cur < G_W'(UOPS);
  wire u4_has = tables_ready && u4_cur < G_W'(UOPS);

  logic [`BR_DEC_WIDTH-1:0] d4_valid;
  logic [`BR_DEC_WIDTH*UOP_W-1:0] d4_uop;
  logic [`BR_DEC_WIDTH*VA_W-1:0] d4_pc;
  logic [`BR_DEC_WIDTH*PTR_W-1:0] d4_ptr;
  logic [`BR_LANES-1:0] u4_valid;
  logic [`BR_LANES*UOP_W-1:0] u4_uop;
  logic [`BR_LANES*VA_W-1:0] u4_pc;
  logic [`BR_LANES*PTR_W-1:0] u4_ptr;

  always_comb begin
    d4_valid = '0;
    d4_uop = '0;
    d4_pc = '0;
    d4_ptr = '0;
    u4_valid = '0;
    u4_uop = '0;
    u4_pc = '0;
    u4_ptr = '0;
    if (d4_offer && d4_has) begin
      d4_valid[0] = 1'b1;
      d4_uop[0+:UOP_W] = uop_word[d4_cur];
      d4_pc[0+:VA_W] = uop_pc[d4_cur];
      d4_ptr[0+:PTR_W] = uop_ptr[d4_cur];
    end
    if (u4_offer && u4_has) begin
      u4_valid[0] = 1'b1;
      u4_uop[0+:UOP_W] = uop_word[u4_cur];
      u4_pc[0+:VA_W] = uop_pc[u4_cur];
      u4_ptr[0+:PTR_W] = uop_ptr[u4_cur];
    end
  end

  wire d4_ready;
  wire u4_ready;
  wire [3:0] wr_count;

  br_sel_merge dut (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (1'b0),
      .sq_ptr       ({PTR_W{1'b0}}),
      .sq_rel       ({`BR_REL_W{1'b0}}),
      .sq_keep      (1'b0),
      .sq_backend   (1'b0),
      .sq_target    ({VA_W{1'b0}}),
      .enq_valid    (enq_valid),
      .enq_ready    (1'b1),
      .enq_start    (block_pc[enq_block]),
      .enq_end_rel  (block_end_rel[enq_block]),
      .enq_taken    (taken && enq_block == 3'(taken_c)),
      .tail_idx     (5'(enq_block)),
      .d4_squash    (1'b0),
      .d4_valid     (d4_valid),
      .d4_uop       (d4_uop),
      .d4_pc        (d4_pc),
      .d4_ptr       (d4_ptr),
      .d4_ready     (d4_ready),
      .u4_valid     (u4_valid),
      .u4_uop       (u4_uop),
      .u4_pc        (u4_pc),
      .u4_ptr       (u4_ptr),
      .u4_ready     (u4_ready),
      .free_count   (free_count),
      .wr_count     (wr_count),
      .wr_uop       (),
      .wr_pc        (),
      .wr_ptr       (),
      .cut_valid_reg(),
      .cut_ptr_reg  (),
      .cut_rel_reg  (),
      .cut_keep_reg (),
      .cut_base_reg (),
      .expect_ptr   (),
      .cnt_uops_dec (),
      .cnt_uops_uoc ()
  );

  wire d4_write = d4_valid[0] && d4_ready;
  wire u4_write = u4_valid[0] && u4_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      d4_pos_reg  <= '0;
      u4_pos_reg  <= '0;
      written_reg <= '0;
    end else begin
      if (d4_write) begin
        d4_pos_reg  <= d4_cur + 1'b1;
        written_reg <= written_reg + 1'b1;
      end
      if (u4_write) begin
        u4_pos_reg  <= u4_cur + 1'b1;
        written_reg <= written_reg + 1'b1;
      end
    end
  end

  // A source that holds the next micro-op and offers it with room is
  // refused at most once in a row, the cycle in which the merge counts the
  // second and third covered blocks
  wire next_offered = (d4_valid[0] && d4_cur == written_reg) ||
      (u4_valid[0] && u4_cur == written_reg);
  wire refused = !rst && next_offered && free_count >= 7'd8 && !d4_write && !u4_write;
  logic refused_reg = 1'b0;
  always_ff @(posedge clk) refused_reg <= refused;

  always_comb begin
    assume (free_count <= 7'd64);
    if (!rst) begin
      assert (!(d4_write && u4_write));
      if (d4_write) assert (d4_cur == written_reg);
      if (u4_write) assert (u4_cur == written_reg);
      if (!(taken && !jump_c)) assert (!(refused_reg && refused));
      // A stale taken end: nothing at the stale target before its correction
      if (taken && !jump_c) assert (written_reg <= G_W'(2));
    end
  end

  always_comb begin
    if (!rst) begin
      cover (written_reg == G_W'(UOPS) && after_block == 3'd2);
      cover (written_reg == G_W'(UOPS) && after_block == 3'd3);
      cover (written_reg == G_W'(UOPS) && after_block == 3'd4);
      cover (written_reg == G_W'(UOPS) && after_block == 3'd4 && owner_c[1] && !owner_c[2]);
      cover (written_reg == G_W'(UOPS) && taken_c == 2'd1);
      cover (written_reg == G_W'(UOPS) && taken_c == 2'd2);
      cover (written_reg == G_W'(UOPS) && taken_c == 2'd3);
      cover (taken && !jump_c && written_reg == G_W'(2) && next_offered);
    end
  end

endmodule
