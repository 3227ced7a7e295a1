// Return stack. Calls push and returns pop as their blocks leave P1, and the
// stack wraps when a call finds it full. Each FTQ entry keeps the top pointer,
// depth and top entry from before its own call or return. A squash restores
// them one cycle later and re-applies the call or return kept at the squash
// point, which is early enough because P1 is empty in that cycle.
`include "br_defs.vh"

module br_ind_ras #(
    parameter DEPTH = 32,
    parameter PTR_W = 5,
    parameter FTQ_DEPTH = `BR_FTQ_DEPTH
) (
    input wire clk,
    input wire rst,

    // Squash point
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire                     sq_keep,
    input wire [    `BR_BRT_W-1:0] sq_brtype,
    input wire [     `BR_VA_W-1:0] sq_ret_pc,

    // Block leaving P1
    input wire                     p1_fire,
    input wire [`BR_FTQ_PTR_W-1:0] p1_ptr,
    input wire                     p1_br_valid,
    input wire [    `BR_BRT_W-1:0] p1_br_type,
    input wire [     `BR_VA_W-1:0] p1_ret_pc,

    output wire                top_valid,
    output wire [`BR_VA_W-1:0] top
);

  localparam CNT_W = PTR_W + 1;
  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH;
  localparam CHECKPOINT_W = PTR_W + CNT_W + `BR_VA_W;
  localparam [31:0] FTQ_DEPTH_WORD = FTQ_DEPTH;
  localparam [IDX_W-1:0] FTQ_SLOTS = FTQ_DEPTH_WORD[IDX_W-1:0];

  function is_push;
    input [`BR_BRT_W-1:0] brtype;
    begin
      is_push = (brtype == `BR_BRT_CALL) || (brtype == `BR_BRT_ICALL);
    end
  endfunction

  // The wrap bit of the squash point does not matter here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ptr_bits = &{1'b0, sq_ptr[`BR_FTQ_PTR_W-1], p1_ptr[`BR_FTQ_PTR_W-1]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Stack state
  reg [`BR_VA_W-1:0] stack_reg[0:DEPTH-1];
  reg [PTR_W-1:0] ptr_reg;
  reg [CNT_W-1:0] count_reg;
  reg [`BR_VA_W-1:0] top_reg;

  reg [CHECKPOINT_W-1:0] checkpoint_reg[0:FTQ_DEPTH-1];
  reg [FTQ_DEPTH-1:0] checkpoint_valid_reg;

  // Squash waiting for its restore
  reg restore_reg;
  reg [IDX_W-1:0] restore_idx_reg;
  reg restore_push_reg;
  reg restore_pop_reg;
  reg [`BR_VA_W-1:0] restore_pc_reg;

  wire [IDX_W-1:0] p1_idx = p1_ptr[IDX_W-1:0];
  wire p1_take = p1_fire && !sq_valid && !restore_reg;

  // State the cycle's push or pop starts from. A squash that names an entry
  // never written since reset restarts from an empty stack.
  wire [CHECKPOINT_W-1:0] checkpoint_word =
      checkpoint_reg[(restore_idx_reg < FTQ_SLOTS) ? restore_idx_reg : {IDX_W{1'b0}}];
  wire checkpoint_good =
      checkpoint_valid_reg[(restore_idx_reg < FTQ_SLOTS) ? restore_idx_reg : {IDX_W{1'b0}}];

  reg [PTR_W-1:0] base_ptr;
  reg [CNT_W-1:0] base_count;
  reg [`BR_VA_W-1:0] base_top;

  always @(*) begin
    if (!restore_reg) begin
      base_ptr   = ptr_reg;
      base_count = count_reg;
      base_top   = top_reg;
    end else if (checkpoint_good) begin
      {base_ptr, base_count, base_top} = checkpoint_word;
    end else begin
      base_ptr   = {PTR_W{1'b0}};
      base_count = {CNT_W{1'b0}};
      base_top   = {`BR_VA_W{1'b0}};
    end
  end

  // Push or pop
  reg do_push;
  reg do_pop;
  reg [`BR_VA_W-1:0] push_pc;

  always @(*) begin
    if (restore_reg) begin
      do_push = restore_push_reg;
      do_pop  = restore_pop_reg;
      push_pc = restore_pc_reg;
    end else begin
      do_push = p1_take && p1_br_valid && is_push(p1_br_type);
      do_pop  = p1_take && p1_br_valid && (p1_br_type == `BR_BRT_RET);
      push_pc = p1_ret_pc;
    end
  end

  // A pop from an empty stack changes nothing, and the return falls back to
  // the BTB target.
  wire pop_live = do_pop && (base_count != {CNT_W{1'b0}});
  wire [PTR_W-1:0] ptr_up = base_ptr + 1'b1;
  wire [PTR_W-1:0] ptr_down = base_ptr - 1'b1;

  reg [PTR_W-1:0] ptr_next;
  reg [CNT_W-1:0] count_next;
  reg [`BR_VA_W-1:0] top_next;

  always @(*) begin
    ptr_next   = base_ptr;
    count_next = base_count;
    top_next   = base_top;
    if (do_push) begin
      ptr_next = ptr_up;
      top_next = push_pc;
      if (base_count != FULL_COUNT) count_next = base_count + 1'b1;
    end else if (pop_live) begin
      ptr_next   = ptr_down;
      count_next = base_count - 1'b1;
      top_next   = stack_reg[ptr_down];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ptr_reg              <= {PTR_W{1'b0}};
      count_reg            <= {CNT_W{1'b0}};
      top_reg              <= {`BR_VA_W{1'b0}};
      restore_reg          <= 1'b0;
      restore_push_reg     <= 1'b0;
      restore_pop_reg      <= 1'b0;
      checkpoint_valid_reg <= {FTQ_DEPTH{1'b0}};
    end else begin
      ptr_reg          <= ptr_next;
      count_reg        <= count_next;
      top_reg          <= top_next;
      restore_reg      <= sq_valid;
      restore_push_reg <= sq_valid && sq_keep && is_push(sq_brtype);
      restore_pop_reg  <= sq_valid && sq_keep && (sq_brtype == `BR_BRT_RET);
      if (p1_take) checkpoint_valid_reg[p1_idx] <= 1'b1;
    end
  end

  // We load these every cycle and use them only after a squash, to keep the
  // late squash valid off their enables.
  always @(posedge clk) begin
    restore_idx_reg <= sq_ptr[IDX_W-1:0];
    restore_pc_reg  <= sq_ret_pc;
  end

  // Entries. A restore also writes the saved top back, because wrong-path
  // pushes may have overwritten it.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (do_push && (ptr_up == entry)) stack_reg[entry] <= push_pc;
        else if (restore_reg && (base_ptr == entry)) stack_reg[entry] <= base_top;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (p1_take) checkpoint_reg[p1_idx] <= {ptr_reg, count_reg, top_reg};
  end

  assign top_valid = count_reg != {CNT_W{1'b0}};
  assign top = top_reg;

endmodule
