// Proof harness: br_sel_merge keeps program order across source switches.
// A free program of three blocks of two micro-ops, the first of which may be
// a fused pair, is split micro-op by micro-op between the decoder path and
// the micro-op cache path. Each source offers its own micro-ops in order,
// one or two lanes at a time, whenever it likes. Block starts vary in
// VA[11:1] only, to keep the solver fast.
`include "br_defs.vh"

module fv_sel_merge (
    input logic clk,

    // Free choices
    input logic [`BR_VA_W-1:0] block_start_any[3],
    input logic                block_brk_any  [3],
    input logic                block_fused_any[3],
    input logic                block_brvc_any [3],
    input logic                insn_owner_any [6],
    input logic                d4_offer,
    input logic                d4_two,
    input logic                u4_offer,
    input logic                u4_two,
    input logic [         6:0] free_count
);

  localparam int BLOCKS = 3;
  localparam int INSNS = 2;
  localparam int UOPS = BLOCKS * INSNS;
  localparam int VA_W = `BR_VA_W;
  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int UOP_W = `BR_UOP_W;
  localparam int G_W = 5;

  // Reset in the first cycle, blocks enqueued in the next three
  logic [2:0] step_reg = 3'd0;
  always_ff @(posedge clk) if (step_reg != 3'd7) step_reg <= step_reg + 3'd1;
  wire rst = step_reg == 3'd0;
  wire enq_valid = step_reg >= 3'd1 && step_reg <= 3'd3;
  wire [1:0] enq_block = 2'(step_reg - 3'd1);

  // The program is fixed for the whole run
  logic [VA_W-1:0] block_start_c[BLOCKS];
  logic block_brk_c[BLOCKS];
  logic block_fused_c[BLOCKS];
  logic block_brvc_c[BLOCKS];
  logic insn_owner_c[BLOCKS*INSNS];

  always_ff @(posedge clk) begin
    if (rst) begin
      block_start_c <= block_start_any;
      block_brk_c   <= block_brk_any;
      block_fused_c <= block_fused_any;
      block_brvc_c  <= block_brvc_any;
      insn_owner_c  <= insn_owner_any;
    end
  end

  // Blocks inside the first window, sequential unless the block before ends
  // with a break. The first micro-op is a 32-bit instruction or a fused pair
  // whose second half may be 16 bits, and the second is a 32-bit
  // instruction, such as the jr after a fused la.
  function automatic logic [`BR_REL_W-1:0] first_span(input int b);
    if (!block_fused_c[b]) return 6'd2;
    return block_brvc_c[b] ? 6'd3 : 6'd4;
  endfunction

  function automatic logic [`BR_REL_W-1:0] end_rel(input int b);
    return 6'(block_start_c[b][4:1]) + first_span(b) + 6'd2;
  endfunction

  always_comb begin
    if (!rst) begin
      for (int b = 0; b < BLOCKS; b++) begin
        assume (block_start_c[b][0] == 1'b0);
        assume (block_start_c[b][VA_W-1:12] == 36'h0000_8000_0);
        assume (end_rel(b) <= 6'd16);
        if (b > 0 && !block_brk_c[b-1])
          assume (block_start_c[b] == {block_start_c[b-1][VA_W-1:5], 5'b0} + 48'(2 * end_rel(
              b - 1
          )));
      end
    end
  end

  // Micro-op table in program order
  logic [PTR_W-1:0] uop_ptr[UOPS];
  logic [VA_W-1:0] uop_pc[UOPS];
  logic [UOP_W-1:0] uop_word[UOPS];
  logic uop_owner[UOPS];
  logic [G_W-1:0] uop_count;

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      for (int i = 0; i < INSNS; i++) begin
        uop_ptr[b*INSNS+i] = PTR_W'(b);
        uop_pc[b*INSNS+i] = block_start_c[b] + ((i == 0) ? 48'd0 : 48'(2 * first_span(b)));
        uop_word[b*INSNS+i] = '0;
        uop_word[b*INSNS+i][`BR_UOP_LAST] = 1'b1;
        if (i == 0 && block_fused_c[b]) begin
          uop_word[b*INSNS+i][`BR_UOP_KIND] = `BR_KIND_FUSED;
          uop_word[b*INSNS+i][`BR_UOP_BRVC] = block_brvc_c[b];
        end
        uop_owner[b*INSNS+i] = insn_owner_c[b*INSNS+i];
      end
    end
    uop_count = G_W'(UOPS);
  end

  // Sources. Each offers its next micro-ops from its own position, and a
  // second lane only while the program order stays with it.
  logic [G_W-1:0] d4_pos_reg;
  logic [G_W-1:0] u4_pos_reg;
  logic [G_W-1:0] written_reg;
  logic [G_W-1:0] d4_cur;
  logic [G_W-1:0] u4_cur;

  always_comb begin
    d4_cur = uop_count;
    for (int k = UOPS - 1; k >= 0; k--)
    if (G_W'(k) >= d4_pos_reg && G_W'(k) < uop_count && !uop_owner[k]) d4_cur = G_W'(k);
    u4_cur = uop_count;
    for (int k = UOPS - 1; k >= 0; k--)
    if (G_W'(k) >= u4_pos_reg && G_W'(k) < uop_count && uop_owner[k]) u4_cur = G_W'(k);
  end

  wire tables_ready = step_reg >= 3'd4;
  wire d4_has = tables_ready && d4_cur < uop_count;
  wire u4_has = tables_ready && u4_cur < uop_count;
  wire d4_has_two = d4_has && d4_two && (d4_cur + 1'b1 < uop_count) && !uop_owner[d4_cur+1'b1];
  wire u4_has_two = u4_has && u4_two && (u4_cur + 1'b1 < uop_count) && uop_owner[u4_cur+1'b1];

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
      if (d4_has_two) begin
        d4_valid[1] = 1'b1;
        d4_uop[UOP_W+:UOP_W] = uop_word[d4_cur+1'b1];
        d4_pc[VA_W+:VA_W] = uop_pc[d4_cur+1'b1];
        d4_ptr[PTR_W+:PTR_W] = uop_ptr[d4_cur+1'b1];
      end
    end
    if (u4_offer && u4_has) begin
      u4_valid[0] = 1'b1;
      u4_uop[0+:UOP_W] = uop_word[u4_cur];
      u4_pc[0+:VA_W] = uop_pc[u4_cur];
      u4_ptr[0+:PTR_W] = uop_ptr[u4_cur];
      if (u4_has_two) begin
        u4_valid[1] = 1'b1;
        u4_uop[UOP_W+:UOP_W] = uop_word[u4_cur+1'b1];
        u4_pc[VA_W+:VA_W] = uop_pc[u4_cur+1'b1];
        u4_ptr[PTR_W+:PTR_W] = uop_ptr[u4_cur+1'b1];
      end
    end
  end

  wire d4_ready;
  wire u4_ready;
  wire [3:0] wr_count;
  wire [`BR_LANES*UOP_W-1:0] wr_uop;
  wire [`BR_LANES*VA_W-1:0] wr_pc;
  wire [`BR_LANES*PTR_W-1:0] wr_ptr;
  wire cut_valid;
  wire [PTR_W-1:0] cut_ptr;
  wire [`BR_REL_W-1:0] cut_rel;
  wire cut_keep;
  wire [1:0] cut_base;
  wire [3:0] cnt_uops_dec;
  wire [PTR_W-1:0] expect_ptr;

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
      .enq_start    (block_start_c[enq_block]),
      .enq_end_rel  (end_rel(int'(enq_block))),
      .enq_taken    (block_brk_c[enq_block]),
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
      .wr_uop       (wr_uop),
      .wr_pc        (wr_pc),
      .wr_ptr       (wr_ptr),
      .cut_valid_reg(cut_valid),
      .cut_ptr_reg  (cut_ptr),
      .cut_rel_reg  (cut_rel),
      .cut_keep_reg (cut_keep),
      .cut_base_reg (cut_base),
      .expect_ptr   (expect_ptr),
      .cnt_uops_dec (cnt_uops_dec),
      .cnt_uops_uoc ()
  );

  wire d4_write = d4_valid[0] && d4_ready;
  wire u4_write = u4_valid[0] && u4_ready;
  wire [G_W-1:0] d4_lanes = d4_valid[1] ? 5'd2 : 5'd1;
  wire [G_W-1:0] u4_lanes = u4_valid[1] ? 5'd2 : 5'd1;

  always_ff @(posedge clk) begin
    if (rst) begin
      d4_pos_reg  <= '0;
      u4_pos_reg  <= '0;
      written_reg <= '0;
    end else begin
      if (d4_write) begin
        d4_pos_reg  <= d4_cur + d4_lanes;
        written_reg <= written_reg + d4_lanes;
      end
      if (u4_write) begin
        u4_pos_reg  <= u4_cur + u4_lanes;
        written_reg <= written_reg + u4_lanes;
      end
    end
  end

  always_comb begin
    assume (free_count <= 7'd64);
    if (!rst) begin
      // Every write is the next micro-op of the program
      assert (!(d4_write && u4_write));
      if (d4_write) assert (d4_cur == written_reg);
      if (u4_write) assert (u4_cur == written_reg);

      // The source holding the next micro-op is never refused for order
      if (d4_valid[0] && d4_cur == written_reg && free_count >= 7'd6) assert (d4_ready);
      if (u4_valid[0] && u4_cur == written_reg && free_count >= 7'd8) assert (u4_ready);
    end
  end

  always_comb begin
    if (!rst) begin
      cover (written_reg == uop_count);
      cover (u4_write && written_reg != 5'd0 && !uop_owner[written_reg-1'b1]);
      cover (d4_write && written_reg != 5'd0 && uop_owner[written_reg-1'b1] && block_brk_c[0]);
      cover (u4_write && written_reg == 5'd2 && block_fused_c[0] && block_brk_c[0] &&
             !uop_owner[1]);
    end
  end

endmodule
