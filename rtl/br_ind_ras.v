// Return stack. Calls push and returns pop as their blocks leave P1, and the
// stack wraps when a call finds it full. Each FTQ entry keeps the top pointer,
// depth, and the top entry with its neighbours below and above from before
// its own call or return. A squash restores them one cycle later and re-applies the call or
// return kept at the squash point, which is early enough because P1 is empty
// in that cycle.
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

    // Block offered by P1 to a queue with room. A squash in the same cycle
    // still cancels it.
    input wire                     p1_go,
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
  localparam CHECKPOINT_W = PTR_W + CNT_W + 3 * `BR_VA_W;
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

  wire [IDX_W-1:0] p1_idx = p1_ptr[IDX_W-1:0];
  wire p1_write = p1_go && !restore_reg;

  // State the cycle's push or pop starts from. A squash that names an entry
  // never written since reset restarts from an empty stack.
  wire [CHECKPOINT_W-1:0] checkpoint_word =
      checkpoint_reg[(restore_idx_reg < FTQ_SLOTS) ? restore_idx_reg : {IDX_W{1'b0}}];
  wire checkpoint_good =
      checkpoint_valid_reg[(restore_idx_reg < FTQ_SLOTS) ? restore_idx_reg : {IDX_W{1'b0}}];

  reg [PTR_W-1:0] base_ptr;
  reg [CNT_W-1:0] base_count;
  reg [`BR_VA_W-1:0] base_top;
  reg [`BR_VA_W-1:0] base_above;
  reg [`BR_VA_W-1:0] base_below;

  always @(*) begin
    if (!restore_reg) begin
      base_ptr   = ptr_reg;
      base_count = count_reg;
      base_top   = top_reg;
      base_above = {`BR_VA_W{1'b0}};
      base_below = {`BR_VA_W{1'b0}};
    end else if (checkpoint_good) begin
      {base_ptr, base_count, base_top, base_above, base_below} = checkpoint_word;
    end else begin
      base_ptr   = {PTR_W{1'b0}};
      base_count = {CNT_W{1'b0}};
      base_top   = {`BR_VA_W{1'b0}};
      base_above = {`BR_VA_W{1'b0}};
      base_below = {`BR_VA_W{1'b0}};
    end
  end

  // The restore's own call or return, from flops. A return kept at the
  // squash point pops the saved entry, since the stack copy is only written
  // back at the end of this cycle.
  wire [PTR_W-1:0] ptr_up = base_ptr + 1'b1;
  wire [PTR_W-1:0] ptr_down = base_ptr - 1'b1;
  wire base_empty = base_count == {CNT_W{1'b0}};
  wire base_full = base_count == FULL_COUNT;

  reg [PTR_W-1:0] quiet_ptr;
  reg [CNT_W-1:0] quiet_count;
  reg [`BR_VA_W-1:0] quiet_top;

  always @(*) begin
    quiet_ptr   = base_ptr;
    quiet_count = base_count;
    quiet_top   = base_top;
    if (restore_reg && restore_push_reg) begin
      quiet_ptr = ptr_up;
      quiet_top = sq_ret_pc;
      if (!base_full) quiet_count = base_count + 1'b1;
    end else if (restore_reg && restore_pop_reg && !base_empty) begin
      quiet_ptr   = ptr_down;
      quiet_count = base_count - 1'b1;
      quiet_top   = base_below;
    end
  end

  // The P1 block's call or return selects last, because its branch type
  // arrives late. A pop from an empty stack changes nothing, and the return
  // falls back to the BTB target. The squash stays off this select: in the
  // next cycle the restore replaces the pointer, depth and top, and only the
  // late entry write must be cancelled.
  wire count_empty = count_reg == {CNT_W{1'b0}};
  wire count_full = count_reg == FULL_COUNT;
  wire [PTR_W-1:0] p1_ptr_up = ptr_reg + 1'b1;
  wire [PTR_W-1:0] p1_ptr_down = ptr_reg - 1'b1;
  wire [CNT_W-1:0] count_up = count_full ? count_reg : count_reg + 1'b1;
  wire [CNT_W-1:0] count_down = count_reg - 1'b1;

  wire p1_push = p1_write && p1_br_valid && is_push(p1_br_type);
  wire p1_pop = p1_write && p1_br_valid && (p1_br_type == `BR_BRT_RET) && !count_empty;

  reg [PTR_W-1:0] ptr_next;
  reg [CNT_W-1:0] count_next;
  reg [`BR_VA_W-1:0] top_next;

  always @(*) begin
    if (p1_push) begin
      ptr_next   = p1_ptr_up;
      count_next = count_up;
      top_next   = p1_ret_pc;
    end else if (p1_pop) begin
      ptr_next   = p1_ptr_down;
      count_next = count_down;
      top_next   = stack_reg[p1_ptr_down];
    end else begin
      ptr_next   = quiet_ptr;
      count_next = quiet_count;
      top_next   = quiet_top;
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
      if (p1_write) checkpoint_valid_reg[p1_idx] <= 1'b1;
    end
  end

  // We load this every cycle and use it only after a squash, to keep the
  // late squash valid off its enables.
  always @(posedge clk) begin
    restore_idx_reg <= sq_ptr[IDX_W-1:0];
  end

  // A P1 push writes its entry one cycle late, so that the late branch type
  // does not fan out to every entry's enable. The entry is then the top,
  // which top_reg holds, and nothing reads it from the stack in that cycle: a
  // pop reads the entry below, a checkpoint the two neighbours, and no restore
  // can follow a push directly, since a squash cancels the push.
  reg late_push_reg;
  reg [PTR_W-1:0] late_ptr_reg;
  reg [`BR_VA_W-1:0] late_pc_reg;

  always @(posedge clk) begin
    if (rst) late_push_reg <= 1'b0;
    else late_push_reg <= p1_push && !sq_valid;
  end

  always @(posedge clk) begin
    late_ptr_reg <= p1_ptr_up;
    late_pc_reg  <= p1_ret_pc;
  end

  // Entries. A restore also writes back the saved top and its neighbours,
  // because wrong-path pushes may have overwritten them. On a full stack the
  // entry above the top is the oldest one, which a single wrong-path call at
  // the bottom of a deep recursion would otherwise lose, and the entry below
  // is what a wrong path that returns twice and calls once replaces.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (late_push_reg && (late_ptr_reg == entry)) stack_reg[entry] <= late_pc_reg;
        else if (restore_reg && restore_push_reg && (ptr_up == entry))
          stack_reg[entry] <= sq_ret_pc;
        else if (restore_reg && (base_ptr == entry)) stack_reg[entry] <= base_top;
        else if (restore_reg && (ptr_up == entry)) stack_reg[entry] <= base_above;
        else if (restore_reg && (ptr_down == entry)) stack_reg[entry] <= base_below;
      end
    end
  endgenerate

  wire [PTR_W-1:0] above_ptr = ptr_reg + 1'b1;
  wire [PTR_W-1:0] below_ptr = ptr_reg - 1'b1;

  // The checkpoint is written in a squash cycle too, to keep the squash off
  // its enables. Its entry is then the tail, which the squash cannot name.
  always @(posedge clk) begin
    if (p1_write)
      checkpoint_reg[p1_idx] <= {
        ptr_reg, count_reg, top_reg, stack_reg[above_ptr], stack_reg[below_ptr]
      };
  end

  assign top_valid = count_reg != {CNT_W{1'b0}};
  assign top = top_reg;

endmodule
