// Path history for ITTAGE. Every block that leaves P0 writes a small hash of
// its start PC into a circular buffer, and the last HIST symbols before the
// write position form the history that the next P0 lookup hashes with its PC.
// Each FTQ entry keeps only the write position after its own symbol. A squash
// moves the position back, and the history register is rebuilt from the
// buffer in the next cycle, since the buffer is deep enough that no block
// still in flight has lost its symbols.
`include "br_defs.vh"

module br_ind_path #(
    parameter SYM_W = 4,
    parameter DEPTH = 64,
    parameter PTR_W = 6,
    parameter HIST = 16,
    parameter FTQ_DEPTH = `BR_FTQ_DEPTH
) (
    input wire clk,
    input wire rst,

    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,

    input wire                p0_valid,
    input wire                p0_dropped,
    input wire [`BR_VA_W-1:0] p0_pc,

    input wire                     p1_fire,
    input wire [`BR_FTQ_PTR_W-1:0] p1_ptr,

    // Newest symbol in the low bits
    output wire [HIST*SYM_W-1:0] hist
);

  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam HIST_W = HIST * SYM_W;
  localparam BUF_W = DEPTH * SYM_W;
  localparam [31:0] FTQ_DEPTH_WORD = FTQ_DEPTH;
  localparam [IDX_W-1:0] FTQ_SLOTS = FTQ_DEPTH_WORD[IDX_W-1:0];

  // Symbol of a block start: halfword bits folded to SYM_W
  /* verilator lint_off UNUSEDSIGNAL */
  function [SYM_W-1:0] symbol;
    input [`BR_VA_W-1:0] pc;
    integer bit_index;
    begin
      symbol = {SYM_W{1'b0}};
      for (bit_index = 1; bit_index <= 4 * SYM_W; bit_index = bit_index + 1)
      symbol[(bit_index-1)%SYM_W] = symbol[(bit_index-1)%SYM_W] ^ pc[bit_index];
    end
  endfunction

  wire unused_bits = &{1'b0, sq_ptr[`BR_FTQ_PTR_W-1], p1_ptr[`BR_FTQ_PTR_W-1], p0_pc};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [BUF_W-1:0] buf_reg;
  reg [PTR_W-1:0] ptr_reg;
  reg [HIST_W-1:0] hist_reg;
  reg rebuild_reg;

  reg [PTR_W-1:0] checkpoint_reg[0:FTQ_DEPTH-1];
  reg [FTQ_DEPTH-1:0] checkpoint_valid_reg;

  wire [IDX_W-1:0] sq_idx = sq_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] p1_idx = p1_ptr[IDX_W-1:0];

  // History rebuilt from the buffer after a squash
  reg [HIST_W-1:0] hist_rebuilt;
  reg [PTR_W-1:0] read_pos;
  integer age;

  always @(*) begin
    for (age = 0; age < HIST; age = age + 1) begin
      read_pos = ptr_reg - 1'b1 - age[PTR_W-1:0];
      hist_rebuilt[age*SYM_W+:SYM_W] = buf_reg[read_pos*SYM_W+:SYM_W];
    end
  end

  // Pending symbol. The P0 PC is only registered in its P0 cycle, and the
  // symbol joins the history and the buffer in the next cycle unless
  // p0_dropped says that the re-steer killed the block. A squash never meets
  // a pending symbol that the rebuild needs: a push in the squash cycle is
  // dropped, and the previous push lands before the rebuild reads the buffer.
  localparam PC_BITS = 4 * SYM_W;

  reg fire_reg;
  reg [PC_BITS-1:0] pend_pc_reg;

  wire pend_valid = fire_reg && !p0_dropped && !rebuild_reg;
  wire [SYM_W-1:0] pend_sym = symbol({{(`BR_VA_W - PC_BITS - 1) {1'b0}}, pend_pc_reg, 1'b0});
  wire [HIST_W-1:0] hist_base = rebuild_reg ? hist_rebuilt : hist_reg;
  wire [HIST_W-1:0] hist_now = pend_valid ? {hist_base[HIST_W-SYM_W-1:0], pend_sym} : hist_base;

  reg [PTR_W-1:0] ptr_next;

  // The write position moves on a cycle late too. ptr_now counts the
  // pending symbol and is the position that P0 and P1 see.
  wire [PTR_W-1:0] ptr_now = ptr_reg + {{(PTR_W - 1) {1'b0}}, pend_valid};

  always @(*) begin
    if (sq_valid)
      ptr_next = checkpoint_valid_reg[(sq_idx < FTQ_SLOTS) ? sq_idx : {IDX_W{1'b0}}] ?
        checkpoint_reg[(sq_idx < FTQ_SLOTS) ? sq_idx : {IDX_W{1'b0}}] : {PTR_W{1'b0}};
    else ptr_next = ptr_now;
  end

  always @(posedge clk) begin
    if (rst) begin
      buf_reg              <= {BUF_W{1'b0}};
      ptr_reg              <= {PTR_W{1'b0}};
      hist_reg             <= {HIST_W{1'b0}};
      rebuild_reg          <= 1'b0;
      fire_reg             <= 1'b0;
      checkpoint_valid_reg <= {FTQ_DEPTH{1'b0}};
    end else begin
      ptr_reg <= ptr_next;
      rebuild_reg <= sq_valid;
      fire_reg <= p0_valid && !sq_valid;
      hist_reg <= hist_now;
      if (pend_valid) buf_reg[ptr_reg*SYM_W+:SYM_W] <= pend_sym;
      if (p1_fire && !sq_valid) checkpoint_valid_reg[p1_idx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    pend_pc_reg <= p0_pc[PC_BITS:1];
  end

  // The block leaving P1 left P0 earlier, and nothing behind it has been
  // pushed yet, so the current position is the one after its own symbol.
  always @(posedge clk) begin
    if (p1_fire && !sq_valid) checkpoint_reg[p1_idx] <= ptr_now;
  end

  assign hist = hist_now;

endmodule
