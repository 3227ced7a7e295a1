// Decoder fetch buffer: read descriptors with their window data.
//
// Each entry holds one demand-read descriptor and, once its response has
// arrived, the one or two windows it read. Responses come in request order,
// so the entries that hold data are always the oldest ones and a single
// count tracks them. The first three entries are shown to D1, and an entry
// being pushed or a response arriving in this cycle is shown at once, so a
// bypass read reaches D1 in the cycle it arrives. The entry being pushed is
// marked new: D1 leaves its late fields (size, end, break, drop) to the next
// cycle, when the verdict on a bypass push replaces the pushed ones here.
// The stored fields that D1's position arithmetic needs are also given
// without the pushed entry, so that those paths start at registers. The
// squash bus comes in one cycle late from br_dec's register, so it applies to
// what was stored up to its own cycle and never to this cycle's push.
`include "br_defs.vh"

module br_dec_fetchbuf #(
    parameter DEPTH = 8,
    parameter IDX_W = 3,
    parameter CNT_W = 4
) (
    input wire clk,
    input wire rst,

    // Squash bus, one cycle late
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire                     sq_brk,
    input wire                     sq_taken,

    // Descriptor push
    input  wire                     fb_push,
    output wire [              3:0] fb_space,
    input  wire [`BR_FTQ_PTR_W-1:0] fb_ptr,
    input  wire [  `BR_WADDR_W-1:0] fb_win,
    input  wire                     fb_two,
    input  wire                     fb_stream,
    input  wire [     `BR_VA_W-1:0] fb_start,
    input  wire [    `BR_REL_W-1:0] fb_end_rel,
    input  wire                     fb_brk,
    input  wire                     fb_taken,
    input  wire                     fb_last,
    input  wire                     fb_drop,
    input  wire [  `BR_FAULT_W-1:0] fb_fault,
    input  wire                     fb_bypass,
    input  wire                     fb_shift,

    // Verdict on the bypass read pushed in the last cycle
    input  wire                 bv_valid,
    input  wire                 bv_drop,
    input  wire                 bv_enq,
    input  wire [`BR_REL_W-1:0] bv_end_rel,
    input  wire                 bv_brk,
    output wire                 bv_last,
    output wire                 bv_moved,
    output wire                 bv_redo,

    // Demand response
    input wire                     dm_resp_valid,
    input wire [   `BR_LINE_W-1:0] dm_resp_data,
    input wire [2*`BR_FAULT_W-1:0] dm_resp_fault,

    // Windows read before a probe or flush
    input wire nocache_all,

    // Entries taken by D1, one-hot
    input wire [3:0] pop_sel,

    // D1 position, for the head's index arithmetic
    input wire [6:1] pos_lo,
    input wire       start_ok,
    input wire       resume,

    output wire [CNT_W-1:0] count,

    // Entry i is the one being pushed
    output wire h0_new,
    output wire h1_new,
    output wire h2_new,

    // Stored fields of entry i, without the entry being pushed
    output wire        h0_q_first,
    output wire        h0_q_two,
    output wire        h0_q_stream,
    output wire [ 1:0] h0_q_roff,
    output wire        h0_q_last,
    output reg         h0_q_use_start,
    output reg  [ 6:0] h0_q_idx,
    output reg  [ 6:0] h0_q_own_end,
    output reg         h0_q_n0_pos,
    output reg  [17:0] h0_q_below0,
    output reg  [17:0] h0_q_at0,
    output reg  [17:0] h0_q_below1,
    output reg  [17:0] h0_q_at1,
    output reg  [17:0] h0_q_below2,
    output reg  [17:0] h0_q_at2,
    output reg  [ 6:0] h0_q_idx1,
    output reg  [ 6:0] h0_q_idx2,
    output reg  [ 6:0] h0_q_own_end1,
    output reg  [ 6:0] h0_q_base1,
    output reg  [ 6:0] h0_q_own_end2,
    output reg  [ 6:0] h0_q_base2,
    output wire        h0_q_brk,
    output wire        h0_q_taken,
    output wire        h0_q_dead,
    output wire        h1_q_first,
    output wire [ 1:0] h1_q_roff,
    output wire        h1_q_last,
    output wire        h1_q_brk,
    output wire        h1_q_taken,
    output wire        h1_q_dead,
    output wire        h2_q_first,
    output wire [ 1:0] h2_q_roff,
    output wire        h2_q_last,
    output wire        h2_q_brk,
    output wire        h2_q_taken,
    output wire        h2_q_dead,

    // Oldest entry
    output wire                     h0_has_data,
    output wire                     h0_cut_valid,
    output wire [    `BR_REL_W-1:0] h0_cut_rel,
    output wire                     h0_cut_keep,
    output wire [`BR_FTQ_PTR_W-1:0] h0_ptr,
    output wire [  `BR_WADDR_W-1:0] h0_win,
    output wire                     h0_two,
    output wire                     h0_stream,
    output wire [     `BR_VA_W-1:0] h0_start,
    output wire [2*`BR_FAULT_W-1:0] h0_fault,
    output wire [   `BR_LINE_W-1:0] h0_data,
    output wire                     h0_nocache,
    output wire                     h0_extra_end,

    // Second entry
    output wire                     h1_has_data,
    output wire                     h1_cut_valid,
    output wire [    `BR_REL_W-1:0] h1_cut_rel,
    output wire                     h1_cut_keep,
    output wire [`BR_FTQ_PTR_W-1:0] h1_ptr,
    output wire [  `BR_WADDR_W-1:0] h1_win,
    output wire                     h1_two,
    output wire                     h1_stream,
    output wire [              4:1] h1_start_hw,
    output wire [2*`BR_FAULT_W-1:0] h1_fault,
    output wire [   `BR_LINE_W-1:0] h1_data,
    output wire                     h1_nocache,
    output wire                     h1_extra_end,

    // Third entry
    output wire                     h2_has_data,
    output wire                     h2_cut_valid,
    output wire [    `BR_REL_W-1:0] h2_cut_rel,
    output wire                     h2_cut_keep,
    output wire [`BR_FTQ_PTR_W-1:0] h2_ptr,
    output wire [  `BR_WADDR_W-1:0] h2_win,
    output wire                     h2_two,
    output wire                     h2_stream,
    output wire [              4:1] h2_start_hw,
    output wire [2*`BR_FAULT_W-1:0] h2_fault,
    output wire [   `BR_LINE_W-1:0] h2_data,
    output wire                     h2_nocache,
    output wire                     h2_extra_end,

    // End of the squashed block, from its newest last read
    output reg                 sq_end_found,
    output reg [`BR_REL_W-1:0] sq_end_rel
);

  `include "br_func.vh"

  localparam FW = `BR_FAULT_W;

  // Entry storage
  reg  [`BR_FTQ_PTR_W-1:0] ptr_mem                                                  [0:DEPTH-1];
  reg  [  `BR_WADDR_W-1:0] win_mem                                                  [0:DEPTH-1];
  reg                      two_mem                                                  [0:DEPTH-1];
  reg                      stream_mem                                               [0:DEPTH-1];
  reg  [     `BR_VA_W-1:0] start_mem                                                [0:DEPTH-1];
  reg  [    `BR_REL_W-1:0] end_rel_mem                                              [0:DEPTH-1];
  reg                      brk_mem                                                  [0:DEPTH-1];
  // The break is a predicted-taken end
  reg                      taken_mem                                                [0:DEPTH-1];
  reg                      last_mem                                                 [0:DEPTH-1];
  reg  [  `BR_FAULT_W-1:0] bfault_mem                                               [0:DEPTH-1];
  reg  [         2*FW-1:0] wfault_mem                                               [0:DEPTH-1];
  reg  [   `BR_LINE_W-1:0] data_mem                                                 [0:DEPTH-1];
  // The read counts rel from its block's second window
  reg                      shift_mem                                                [0:DEPTH-1];

  // Entry end and start slot in halfwords from the entry's first window,
  // kept beside the fields they come from
  reg  [              6:0] own_end_mem                                              [0:DEPTH-1];
  reg  [              3:0] slot_mem                                                 [0:DEPTH-1];
  reg  [              6:0] net_mem                                                  [0:DEPTH-1];

  // Per-entry control
  reg  [        DEPTH-1:0] dead_reg;
  reg  [        DEPTH-1:0] dead_next;
  reg  [        DEPTH-1:0] cut_valid_reg;
  reg  [        DEPTH-1:0] cut_valid_next;
  reg  [    `BR_REL_W-1:0] cut_rel_reg                                              [0:DEPTH-1];
  reg  [    `BR_REL_W-1:0] cut_rel_next                                             [0:DEPTH-1];
  reg  [        DEPTH-1:0] cut_keep_reg;
  reg  [        DEPTH-1:0] cut_keep_next;
  reg  [        DEPTH-1:0] nocache_reg;
  reg  [        DEPTH-1:0] nocache_next;

  reg  [        IDX_W-1:0] rd_ptr_reg;
  reg  [        IDX_W-1:0] rd_ptr_next;
  reg  [        IDX_W-1:0] wr_ptr_reg;
  reg  [        IDX_W-1:0] wr_ptr_next;
  reg  [        CNT_W-1:0] count_reg;
  reg  [        CNT_W-1:0] count_next;
  reg  [        CNT_W-1:0] data_count_reg;
  reg  [        CNT_W-1:0] data_count_next;

  // Bit k is set when entry k is stored or holds its data, which is what
  // the counts above would give. The wide selects take these flags from
  // flops instead of compares on the counts.
  reg  [              2:0] stored_reg;
  reg  [              2:0] stored_next;
  reg  [              2:0] held_reg;
  reg  [              2:0] held_next;

  // Fields of the last bypass push, for its verdict
  reg  [        IDX_W-1:0] bypass_idx_reg;
  reg  [    `BR_REL_W-1:0] bypass_end_rel_reg;
  reg                      bypass_brk_reg;
  reg                      bypass_last_reg;
  reg                      bypass_two_reg;
  reg  [              1:0] bypass_roff_reg;

  // One-hot copies of the first three read positions. They select the small
  // fields that D1's position arithmetic starts from, so that those paths do
  // not wait for a decoded read pointer.
  reg  [        DEPTH-1:0] head_sel_reg;
  reg  [        DEPTH-1:0] head_sel_next;
  reg  [        DEPTH-1:0] second_sel_reg;
  reg  [        DEPTH-1:0] third_sel_reg;

  wire [        IDX_W-1:0] rd_ptr_plus1 = rd_ptr_reg + 1'b1;
  wire [        IDX_W-1:0] resp_idx_stored = rd_ptr_reg + data_count_reg[IDX_W-1:0];

  wire                     flush = sq_valid && sq_backend;

  // The space comes from the count register alone. A back-end squash
  // empties the buffer at the next edge, and br_sel, which registered that
  // squash itself, counts the space as free in that cycle.
  assign count    = count_reg;
  assign fb_space = DEPTH[3:0] - count_reg;

  // A descriptor pushed now was sent after the squash that is applied now
  wire push_live = fb_push;
  wire push_dead = fb_drop;

  // The verdict replaces the late fields of the bypass entry, and the read
  // is the block's last when the end lies in its windows. A read whose
  // block was not enqueued behind the blocks read is dead, and any change
  // at all keeps D1 off the entry for this cycle.
  wire [6:0] bypass_span = bypass_two_reg ? 7'd32 : 7'd16;
  assign bv_last = ({1'b0, bv_end_rel} <= bypass_span);
  assign bv_redo = bv_valid && (bv_drop || !bv_enq);
  assign bv_moved = bv_redo || (bv_valid && ((bv_end_rel != bypass_end_rel_reg) ||
      (bv_brk != bypass_brk_reg) || (bv_last != bypass_last_reg)));

  // Response lands in the oldest entry without data, possibly the new one.
  // Behind a back-end squash it can only be the answer to this cycle's push.
  wire resp_live = dm_resp_valid;
  wire [IDX_W-1:0] resp_idx = flush ? wr_ptr_reg : resp_idx_stored;

  // A dead second entry leaves at once: the head moves one slot up into its
  // place, or leaves with it when D1 pops the head. This is decided from
  // registered state only, so that the window writes below never wait for D1.
  wire second_gone = stored_reg[1] && held_reg[1] && dead_reg[rd_ptr_plus1] && !flush;

  // A bypass entry that was dead at its push may be overwritten by the head
  // in the verdict cycle, and then the verdict has nothing left to change.
  wire verdict_write = bv_valid && !(second_gone && (bypass_idx_reg == rd_ptr_plus1));

  // Descriptor fields are written into the free slot at the tail in every
  // cycle, so that the late push only moves the pointer.
  wire tail_free = (count_reg != DEPTH[CNT_W-1:0]) || flush;

  // Pointers and counts before D1's pops
  wire [IDX_W-1:0] rd_ptr_base = rd_ptr_reg + {{(IDX_W - 1) {1'b0}}, second_gone};
  wire [CNT_W-1:0] count_base = count_reg + {{(CNT_W - 1) {1'b0}}, push_live} -
      {{(CNT_W - 1) {1'b0}}, second_gone};
  wire [CNT_W-1:0] data_count_base = data_count_reg + {{(CNT_W - 1) {1'b0}}, resp_live} -
      {{(CNT_W - 1) {1'b0}}, second_gone};

  // One-hot positions
  function [DEPTH-1:0] rotate_sel;
    input [DEPTH-1:0] sel;
    input [1:0] amount;
    begin
      case (amount)
        2'd0: rotate_sel = sel;
        2'd1: rotate_sel = {sel[DEPTH-2:0], sel[DEPTH-1]};
        2'd2: rotate_sel = {sel[DEPTH-3:0], sel[DEPTH-1:DEPTH-2]};
        default: rotate_sel = {sel[DEPTH-4:0], sel[DEPTH-1:DEPTH-3]};
      endcase
    end
  endfunction

  wire [DEPTH-1:0] base_sel = second_gone ? rotate_sel(head_sel_reg, 2'd1) : head_sel_reg;
  wire [DEPTH-1:0] tail_sel = {{(DEPTH - 1) {1'b0}}, 1'b1} << wr_ptr_reg;

  // Entry end in halfwords from the entry's first window: the window size
  // unless the block ends here, and then the end less the windows in front
  function [6:0] entry_end;
    input last;
    input two;
    input [`BR_REL_W-1:0] end_rel;
    input [1:0] roff;
    reg [6:0] end_idx;
    begin
      end_idx = {1'b0, end_rel} - {1'b0, roff, 4'b0000};
      if (!last) entry_end = two ? 7'd32 : 7'd16;
      else entry_end = end_idx[6] ? 7'd0 : end_idx;
    end
  endfunction

  // Start slot, for a block's first read only
  function [3:0] entry_slot;
    input [6:1] start;
    input [1:0] win_lo;
    begin
      entry_slot = (start[6:5] == win_lo) ? start[4:1] : 4'd0;
    end
  endfunction

  wire [1:0] push_roff = fb_win[1:0] - fb_start[6:5];
  wire [6:0] push_end = entry_end(fb_last, fb_two, fb_end_rel, push_roff);
  wire [3:0] push_slot = entry_slot(fb_start[6:1], fb_win[1:0]);
  wire [6:0] verdict_end = entry_end(bv_last, bypass_two_reg, bv_end_rel, bypass_roff_reg);

  function [2:0] above;
    input [CNT_W-1:0] value;
    begin
      above = {value > 2, value > 1, value != {CNT_W{1'b0}}};
    end
  endfunction

  // Control update
  integer i;
  reg cut_older;
  reg [`BR_REL_W-1:0] first_rel;
  always @(*) begin
    cut_older      = 1'b0;
    first_rel      = {`BR_REL_W{1'b0}};
    dead_next      = dead_reg;
    cut_valid_next = cut_valid_reg;
    cut_keep_next  = cut_keep_reg;
    nocache_next   = nocache_reg | {DEPTH{nocache_all}};
    for (i = 0; i < DEPTH; i = i + 1) cut_rel_next[i] = cut_rel_reg[i];

    // Mark squashed entries. A cut without keep at or in front of an
    // entry's first halfword leaves nothing of it, and the entry dies like
    // a younger one. Kept as a cut, it would hold D1 at an instruction that
    // runs into the next entry, which is dead, and the buffer never drains.
    if (sq_valid && !sq_backend) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (br_ptr_older(sq_ptr, ptr_mem[i])) dead_next[i] = 1'b1;
        first_rel = {win_mem[i][1:0] - start_mem[i][6:5], slot_mem[i]};
        if ((sq_ptr == ptr_mem[i]) && !sq_keep && (sq_rel <= first_rel)) dead_next[i] = 1'b1;
        cut_older = !cut_valid_reg[i] || (sq_rel < cut_rel_reg[i]) ||
            ((sq_rel == cut_rel_reg[i]) && !sq_keep);
        if ((sq_ptr == ptr_mem[i]) && cut_older) begin
          cut_valid_next[i] = 1'b1;
          cut_rel_next[i]   = sq_rel;
          cut_keep_next[i]  = sq_keep;
        end
      end
    end

    if (verdict_write && bv_redo) dead_next[bypass_idx_reg] = 1'b1;

    // New entry
    if (push_live) begin
      dead_next[wr_ptr_reg]      = push_dead;
      cut_valid_next[wr_ptr_reg] = 1'b0;
      nocache_next[wr_ptr_reg]   = nocache_all;
    end

    if (second_gone) begin
      dead_next[rd_ptr_plus1]      = dead_next[rd_ptr_reg];
      cut_valid_next[rd_ptr_plus1] = cut_valid_next[rd_ptr_reg];
      cut_rel_next[rd_ptr_plus1]   = cut_rel_next[rd_ptr_reg];
      cut_keep_next[rd_ptr_plus1]  = cut_keep_next[rd_ptr_reg];
      nocache_next[rd_ptr_plus1]   = nocache_next[rd_ptr_reg];
    end

    // Pointers and counts. D1's pops arrive last, so they only select
    // among the four outcomes.
    wr_ptr_next = wr_ptr_reg + {{(IDX_W - 1) {1'b0}}, push_live};
    rd_ptr_next = {IDX_W{1'b0}};
    count_next = {CNT_W{1'b0}};
    data_count_next = {CNT_W{1'b0}};
    stored_next = 3'b000;
    held_next = 3'b000;
    head_sel_next = {DEPTH{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      rd_ptr_next = rd_ptr_next | ({IDX_W{pop_sel[i]}} & (rd_ptr_base + i[IDX_W-1:0]));
      count_next = count_next | ({CNT_W{pop_sel[i]}} & (count_base - i[CNT_W-1:0]));
      data_count_next = data_count_next | ({CNT_W{pop_sel[i]}} & (data_count_base - i[CNT_W-1:0]));
      stored_next = stored_next | ({3{pop_sel[i]}} & above(count_base - i[CNT_W-1:0]));
      held_next = held_next | ({3{pop_sel[i]}} & above(data_count_base - i[CNT_W-1:0]));
      head_sel_next = head_sel_next | ({DEPTH{pop_sel[i]}} & rotate_sel(base_sel, i[1:0]));
    end
    // Everything stored is dropped, and this cycle's push and answer stay
    if (flush) begin
      rd_ptr_next     = wr_ptr_reg;
      count_next      = {{(CNT_W - 1) {1'b0}}, push_live};
      data_count_next = {{(CNT_W - 1) {1'b0}}, resp_live};
      stored_next     = {2'b00, push_live};
      held_next       = {2'b00, resp_live};
      head_sel_next   = tail_sel;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_ptr_reg     <= {IDX_W{1'b0}};
      head_sel_reg   <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      second_sel_reg <= {{(DEPTH - 2) {1'b0}}, 2'b10};
      third_sel_reg  <= {{(DEPTH - 3) {1'b0}}, 3'b100};
      wr_ptr_reg     <= {IDX_W{1'b0}};
      count_reg      <= {CNT_W{1'b0}};
      data_count_reg <= {CNT_W{1'b0}};
      stored_reg     <= 3'b000;
      held_reg       <= 3'b000;
      dead_reg       <= {DEPTH{1'b0}};
      cut_valid_reg  <= {DEPTH{1'b0}};
      cut_keep_reg   <= {DEPTH{1'b0}};
      nocache_reg    <= {DEPTH{1'b0}};
    end else begin
      rd_ptr_reg     <= rd_ptr_next;
      head_sel_reg   <= head_sel_next;
      second_sel_reg <= rotate_sel(head_sel_next, 2'd1);
      third_sel_reg  <= rotate_sel(head_sel_next, 2'd2);
      wr_ptr_reg     <= wr_ptr_next;
      count_reg      <= count_next;
      data_count_reg <= data_count_next;
      stored_reg     <= stored_next;
      held_reg       <= held_next;
      dead_reg       <= dead_next;
      cut_valid_reg  <= cut_valid_next;
      cut_keep_reg   <= cut_keep_next;
      nocache_reg    <= nocache_next;
    end
  end

  // Every override keeps its block's end and makes it a break, taken or not,
  // so the block's last read gets the break here. The verdict on a bypass
  // entry may land in the same cycle, and then its last bit counts and the
  // override's mark wins.
  reg [DEPTH-1:0] override_mark;
  reg [DEPTH-1:0] verdict_here;
  reg entry_last;
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      verdict_here[i] = verdict_write && (bypass_idx_reg == i[IDX_W-1:0]);
      entry_last = verdict_here[i] ? bv_last : last_mem[i];
      override_mark[i] = sq_valid && !sq_backend && sq_brk && (ptr_mem[i] == sq_ptr) && entry_last;
    end
  end

  // The override's taken end for instructions that D1 has already passed.
  // Their reads are popped but still stored. The block was enqueued two
  // cycles before the override, so its last read is among the three newest
  // entries, and the newest match wins.
  reg [IDX_W-1:0] age_idx;
  integer j;
  always @(*) begin
    sq_end_found = 1'b0;
    sq_end_rel   = {`BR_REL_W{1'b0}};
    for (j = 3; j > 0; j = j - 1) begin
      age_idx = wr_ptr_reg - j[IDX_W-1:0];
      if ((ptr_mem[age_idx] == sq_ptr) &&
          (verdict_here[age_idx] ? bv_last : last_mem[age_idx])) begin
        sq_end_found = 1'b1;
        sq_end_rel   = verdict_here[age_idx] ? bv_end_rel : end_rel_mem[age_idx];
      end
    end
  end

  // Mark of the head that moves up one slot, and of the verdict's entry
  wire head_marked = override_mark[rd_ptr_reg];
  wire head_taken = head_marked ? sq_taken : taken_mem[rd_ptr_reg];
  wire verdict_marked = override_mark[bypass_idx_reg];
  wire verdict_taken = verdict_marked ? sq_taken : bv_brk;

  // Datapath storage, unreset
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      cut_rel_reg[i] <= cut_rel_next[i];
      if (override_mark[i]) begin
        brk_mem[i]   <= 1'b1;
        taken_mem[i] <= sq_taken;
      end
    end
    if (tail_free) begin
      ptr_mem[wr_ptr_reg]     <= fb_ptr;
      win_mem[wr_ptr_reg]     <= fb_win;
      two_mem[wr_ptr_reg]     <= fb_two;
      stream_mem[wr_ptr_reg]  <= fb_stream;
      start_mem[wr_ptr_reg]   <= fb_start;
      end_rel_mem[wr_ptr_reg] <= fb_end_rel;
      brk_mem[wr_ptr_reg]     <= fb_brk;
      taken_mem[wr_ptr_reg]   <= fb_taken;
      last_mem[wr_ptr_reg]    <= fb_last;
      bfault_mem[wr_ptr_reg]  <= fb_fault;
      shift_mem[wr_ptr_reg]   <= fb_shift;
      own_end_mem[wr_ptr_reg] <= push_end;
      slot_mem[wr_ptr_reg]    <= push_slot;
      net_mem[wr_ptr_reg]     <= push_end - {3'b000, push_slot};
    end
    if (second_gone) begin
      ptr_mem[rd_ptr_plus1]     <= ptr_mem[rd_ptr_reg];
      win_mem[rd_ptr_plus1]     <= win_mem[rd_ptr_reg];
      two_mem[rd_ptr_plus1]     <= two_mem[rd_ptr_reg];
      stream_mem[rd_ptr_plus1]  <= stream_mem[rd_ptr_reg];
      start_mem[rd_ptr_plus1]   <= start_mem[rd_ptr_reg];
      end_rel_mem[rd_ptr_plus1] <= end_rel_mem[rd_ptr_reg];
      brk_mem[rd_ptr_plus1]     <= brk_mem[rd_ptr_reg] || head_marked;
      taken_mem[rd_ptr_plus1]   <= head_taken;
      last_mem[rd_ptr_plus1]    <= last_mem[rd_ptr_reg];
      bfault_mem[rd_ptr_plus1]  <= bfault_mem[rd_ptr_reg];
      shift_mem[rd_ptr_plus1]   <= shift_mem[rd_ptr_reg];
      data_mem[rd_ptr_plus1]    <= data_mem[rd_ptr_reg];
      wfault_mem[rd_ptr_plus1]  <= wfault_mem[rd_ptr_reg];
      own_end_mem[rd_ptr_plus1] <= own_end_mem[rd_ptr_reg];
      slot_mem[rd_ptr_plus1]    <= slot_mem[rd_ptr_reg];
      net_mem[rd_ptr_plus1]     <= net_mem[rd_ptr_reg];
    end
    if (resp_live) begin
      data_mem[resp_idx]   <= dm_resp_data;
      wfault_mem[resp_idx] <= dm_resp_fault;
    end
    if (verdict_write) begin
      end_rel_mem[bypass_idx_reg] <= bv_end_rel;
      brk_mem[bypass_idx_reg]     <= bv_brk || verdict_marked;
      taken_mem[bypass_idx_reg]   <= verdict_taken;
      last_mem[bypass_idx_reg]    <= bv_last;
      own_end_mem[bypass_idx_reg] <= verdict_end;
      net_mem[bypass_idx_reg]     <= verdict_end - {3'b000, slot_mem[bypass_idx_reg]};
    end
    if (fb_push && fb_bypass) begin
      bypass_idx_reg     <= wr_ptr_reg;
      bypass_end_rel_reg <= fb_end_rel;
      bypass_brk_reg     <= fb_brk;
      bypass_last_reg    <= fb_last;
      bypass_two_reg     <= fb_two;
      bypass_roff_reg    <= push_roff;
    end
  end

  // Visible entries: stored ones first, then the one being pushed
  wire h0_stored = stored_reg[0];
  wire h1_stored = stored_reg[1];

  wire h0_data_stored = held_reg[0];
  wire h1_data_stored = held_reg[1];

  // D1 does not run while a squash is on its way in, so the entries it is
  // shown leave the squash out. A response or a push with a fault tag waits
  // a cycle here, so that the tags reach D1's lanes from flops only. Faults
  // are rare, and the cycle lost on them is cheaper than the tags' fan-out
  // into every lane's checks.
  wire resp_clean = (dm_resp_fault == {2{`BR_FAULT_NONE}});
  wire push_clean = (fb_fault == `BR_FAULT_NONE);
  wire h0_data_resp = dm_resp_valid && resp_clean && (h0_stored || push_clean) && !held_reg[0];
  wire h1_data_resp = dm_resp_valid && resp_clean && held_reg[0] && !held_reg[1];

  // Block fault tag takes priority over the window tags
  function [2*FW-1:0] merge_fault;
    input [FW-1:0] block_fault;
    input [2*FW-1:0] window_fault;
    begin
      if (block_fault != `BR_FAULT_NONE) merge_fault = {block_fault, block_fault};
      else merge_fault = window_fault;
    end
  endfunction

  assign h0_new = !h0_stored;
  assign h1_new = stored_reg[0] && !stored_reg[1];
  assign h2_new = stored_reg[1] && !stored_reg[2];

  // Small fields of each entry, read through the one-hot positions
  localparam SW = 35;
  reg [SW-1:0] small_word[0:DEPTH-1];
  integer e;
  reg [SW-1:0] h0_word;
  reg [SW-1:0] h1_word;
  reg [SW-1:0] h2_word;
  always @(*) begin
    h0_word = {SW{1'b0}};
    h1_word = {SW{1'b0}};
    h2_word = {SW{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      small_word[e] = {
        taken_mem[e],
        shift_mem[e],
        ptr_mem[e],
        cut_keep_reg[e],
        cut_rel_reg[e],
        cut_valid_reg[e],
        dead_reg[e],
        brk_mem[e],
        last_mem[e],
        end_rel_mem[e],
        stream_mem[e],
        two_mem[e],
        win_mem[e][1:0],
        start_mem[e][6:1]
      };
      h0_word = h0_word | ({SW{head_sel_reg[e]}} & small_word[e]);
      h1_word = h1_word | ({SW{second_sel_reg[e]}} & small_word[e]);
      h2_word = h2_word | ({SW{third_sel_reg[e]}} & small_word[e]);
    end
  end

  // The entry is its block's last read and the block ends on the extra
  // window's second halfword: rel 33, or rel 17 in a shifted frame
  function extra_end;
    input last;
    input [`BR_REL_W-1:0] end_rel;
    input shift;
    begin
      extra_end = last && (end_rel == (shift ? 6'd17 : 6'd33));
    end
  endfunction

  wire [              5:0] h0_w_start = h0_word[5:0];
  wire [              1:0] h0_w_win_lo = h0_word[7:6];
  wire                     h0_w_two = h0_word[8];
  wire                     h0_w_stream = h0_word[9];
  wire                     h0_w_last = h0_word[16];
  wire                     h0_w_brk = h0_word[17];
  wire                     h0_w_dead = h0_word[18];
  wire                     h0_w_cut_valid = h0_word[19];
  wire [    `BR_REL_W-1:0] h0_w_cut_rel = h0_word[25:20];
  wire                     h0_w_cut_keep = h0_word[26];
  wire [`BR_FTQ_PTR_W-1:0] h0_w_ptr = h0_word[32:27];
  // Index arithmetic of each entry as the head: the decode position's
  // offset in the entry, the entry's end and the halfwords between them.
  // The two entries behind each one add their ends and start slots, and the
  // head's index is taken off those sums as well. The halfword counts to
  // the three ends are then turned into masks of the view slots below and
  // at each end, so the one-hot select hands D1 finished compares. Ends and
  // slots are stored with the entries, so only the index waits for the
  // stage state. When the head itself is new these are wrong, but then
  // neither entry behind it can be used.
  localparam SLOTS = 18;
  reg     [      6:0] math_idx;
  reg                 math_use;
  reg     [      6:0] math_end1;
  reg     [      6:0] math_end2;
  reg     [      6:0] math_n0;
  reg     [      6:0] math_n1;
  reg     [      6:0] math_n2;
  reg     [      6:0] math_base1;
  reg     [      6:0] math_base2;
  reg     [IDX_W-1:0] math_next1;
  reg     [IDX_W-1:0] math_next2;
  reg     [SLOTS-1:0] math_below0;
  reg     [SLOTS-1:0] math_below1;
  reg     [SLOTS-1:0] math_below2;
  reg     [SLOTS-1:0] math_at0;
  reg     [SLOTS-1:0] math_at1;
  reg     [SLOTS-1:0] math_at2;
  integer             slot;
  always @(*) begin
    h0_q_use_start = 1'b0;
    h0_q_idx       = 7'd0;
    h0_q_own_end   = 7'd0;
    h0_q_n0_pos    = 1'b0;
    h0_q_below0    = {SLOTS{1'b0}};
    h0_q_at0       = {SLOTS{1'b0}};
    h0_q_own_end1  = 7'd0;
    h0_q_below1    = {SLOTS{1'b0}};
    h0_q_at1       = {SLOTS{1'b0}};
    h0_q_base1     = 7'd0;
    h0_q_idx1      = 7'd0;
    h0_q_own_end2  = 7'd0;
    h0_q_below2    = {SLOTS{1'b0}};
    h0_q_at2       = {SLOTS{1'b0}};
    h0_q_base2     = 7'd0;
    h0_q_idx2      = 7'd0;
    for (e = 0; e < DEPTH; e = e + 1) begin
      math_use = (stream_mem[e] || resume) && (start_mem[e][6:5] == win_mem[e][1:0]) && start_ok;
      math_idx = math_use ? {3'b000, start_mem[e][4:1]} :
          {1'b0, pos_lo[6:5] - win_mem[e][1:0], pos_lo[4:1]};
      math_next1 = e[IDX_W-1:0] + 1'b1;
      math_next2 = e[IDX_W-1:0] + 2'd2;
      math_end1 = own_end_mem[e] + net_mem[math_next1];
      math_end2 = math_end1 + net_mem[math_next2];
      math_n0 = own_end_mem[e] - math_idx;
      math_n1 = math_end1 - math_idx;
      math_n2 = math_end2 - math_idx;
      math_base1 = {3'b000, slot_mem[math_next1]} - own_end_mem[e];
      math_base2 = {3'b000, slot_mem[math_next2]} - math_end1;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        math_below0[slot] = (slot[6:0] < math_n0);
        math_below1[slot] = (slot[6:0] < math_n1);
        math_below2[slot] = (slot[6:0] < math_n2);
        math_at0[slot]    = (slot[6:0] == math_n0);
        math_at1[slot]    = (slot[6:0] == math_n1);
        math_at2[slot]    = (slot[6:0] == math_n2);
      end

      h0_q_use_start = h0_q_use_start | (head_sel_reg[e] & math_use);
      h0_q_idx       = h0_q_idx | ({7{head_sel_reg[e]}} & math_idx);
      h0_q_own_end   = h0_q_own_end | ({7{head_sel_reg[e]}} & own_end_mem[e]);
      h0_q_n0_pos    = h0_q_n0_pos | (head_sel_reg[e] & !math_n0[6] & (math_n0 != 7'd0));
      h0_q_below0    = h0_q_below0 | ({SLOTS{head_sel_reg[e]}} & math_below0);
      h0_q_at0       = h0_q_at0 | ({SLOTS{head_sel_reg[e]}} & math_at0);
      h0_q_own_end1  = h0_q_own_end1 | ({7{head_sel_reg[e]}} & own_end_mem[math_next1]);
      h0_q_below1    = h0_q_below1 | ({SLOTS{head_sel_reg[e]}} & math_below1);
      h0_q_at1       = h0_q_at1 | ({SLOTS{head_sel_reg[e]}} & math_at1);
      h0_q_base1     = h0_q_base1 | ({7{head_sel_reg[e]}} & math_base1);
      h0_q_idx1      = h0_q_idx1 | ({7{head_sel_reg[e]}} & (math_idx + math_base1));
      h0_q_own_end2  = h0_q_own_end2 | ({7{head_sel_reg[e]}} & own_end_mem[math_next2]);
      h0_q_below2    = h0_q_below2 | ({SLOTS{head_sel_reg[e]}} & math_below2);
      h0_q_at2       = h0_q_at2 | ({SLOTS{head_sel_reg[e]}} & math_at2);
      h0_q_base2     = h0_q_base2 | ({7{head_sel_reg[e]}} & math_base2);
      h0_q_idx2      = h0_q_idx2 | ({7{head_sel_reg[e]}} & (math_idx + math_base2));
    end
  end

  wire [5:0] h1_w_start = h1_word[5:0];
  wire [1:0] h1_w_win_lo = h1_word[7:6];
  wire [5:0] h2_w_start = h2_word[5:0];
  wire [1:0] h2_w_win_lo = h2_word[7:6];

  // Stored fields for the D1 paths that must not wait for the push
  wire [1:0] h0_q_start_lo = h0_w_start[5:4];
  wire [1:0] h1_q_start_lo = h1_w_start[5:4];
  wire [1:0] h2_q_start_lo = h2_w_start[5:4];
  wire [1:0] h1_q_win_lo = h1_w_win_lo;
  wire [1:0] h2_q_win_lo = h2_w_win_lo;

  assign h0_q_two = h0_w_two;
  assign h0_q_stream = h0_w_stream;
  assign h0_q_first = (h0_q_start_lo == h0_w_win_lo);
  assign h0_q_roff = h0_w_win_lo - h0_q_start_lo;
  assign h0_q_last = h0_w_last;
  assign h0_q_brk = h0_w_brk;
  assign h0_q_taken = h0_word[34];
  assign h0_q_dead = h0_w_dead;
  assign h1_q_first = (h1_q_start_lo == h1_q_win_lo);
  assign h1_q_roff = h1_q_win_lo - h1_q_start_lo;
  assign h1_q_last = h1_word[16];
  assign h1_q_brk = h1_word[17];
  assign h1_q_taken = h1_word[34];
  assign h1_q_dead = h1_word[18];
  assign h2_q_first = (h2_q_start_lo == h2_q_win_lo);
  assign h2_q_roff = h2_q_win_lo - h2_q_start_lo;
  assign h2_q_last = h2_word[16];
  assign h2_q_brk = h2_word[17];
  assign h2_q_taken = h2_word[34];
  assign h2_q_dead = h2_word[18];

  // Window data and wide fields of the first three entries, read through
  // the one-hot positions like the small fields
  localparam SIDE_W = 1 + FW + 2 * FW + (`BR_VA_W - 7) + `BR_WADDR_W;
  reg [    SIDE_W-1:0] side_word [0:DEPTH-1];
  reg [`BR_LINE_W-1:0] h0_data_q;
  reg [`BR_LINE_W-1:0] h1_data_q;
  reg [`BR_LINE_W-1:0] h2_data_q;
  reg [    SIDE_W-1:0] h0_side;
  reg [    SIDE_W-1:0] h1_side;
  reg [    SIDE_W-1:0] h2_side;
  always @(*) begin
    h0_data_q = {`BR_LINE_W{1'b0}};
    h1_data_q = {`BR_LINE_W{1'b0}};
    h2_data_q = {`BR_LINE_W{1'b0}};
    h0_side   = {SIDE_W{1'b0}};
    h1_side   = {SIDE_W{1'b0}};
    h2_side   = {SIDE_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      h0_data_q = h0_data_q | ({`BR_LINE_W{head_sel_reg[e]}} & data_mem[e]);
      h1_data_q = h1_data_q | ({`BR_LINE_W{second_sel_reg[e]}} & data_mem[e]);
      h2_data_q = h2_data_q | ({`BR_LINE_W{third_sel_reg[e]}} & data_mem[e]);
      side_word[e] = {
        nocache_reg[e], bfault_mem[e], wfault_mem[e], start_mem[e][`BR_VA_W-1:7], win_mem[e]
      };
      h0_side = h0_side | ({SIDE_W{head_sel_reg[e]}} & side_word[e]);
      h1_side = h1_side | ({SIDE_W{second_sel_reg[e]}} & side_word[e]);
      h2_side = h2_side | ({SIDE_W{third_sel_reg[e]}} & side_word[e]);
    end
  end

  localparam SIDE_START = `BR_WADDR_W;
  localparam SIDE_WFAULT = SIDE_START + `BR_VA_W - 7;
  localparam SIDE_BFAULT = SIDE_WFAULT + 2 * FW;
  localparam SIDE_NOCACHE = SIDE_BFAULT + FW;

  assign h0_has_data = h0_data_stored || h0_data_resp;
  assign h0_cut_valid = h0_stored && h0_w_cut_valid;
  assign h0_cut_rel = h0_w_cut_rel;
  assign h0_cut_keep = h0_w_cut_keep;
  assign h0_ptr = h0_stored ? h0_w_ptr : fb_ptr;
  assign h0_win = h0_stored ? h0_side[`BR_WADDR_W-1:0] : fb_win;
  assign h0_two = h0_stored ? h0_w_two : fb_two;
  assign h0_stream = h0_stored ? h0_w_stream : fb_stream;
  assign h0_start = h0_stored ? {h0_side[SIDE_WFAULT-1:SIDE_START], h0_w_start, 1'b0} : fb_start;
  assign h0_nocache = h0_stored ? h0_side[SIDE_NOCACHE] : nocache_all;
  // A pushed head with data is a bypass read, which never ends past its
  // two windows
  assign h0_extra_end = h0_stored && extra_end(h0_word[16], h0_word[15:10], h0_word[33]);
  assign h0_data = h0_data_stored ? h0_data_q : dm_resp_data;
  assign h0_fault = merge_fault(
      h0_stored ? h0_side[SIDE_NOCACHE-1:SIDE_BFAULT] : `BR_FAULT_NONE,
      h0_data_stored ? h0_side[SIDE_BFAULT-1:SIDE_WFAULT] : {2{`BR_FAULT_NONE}}
  );

  assign h1_has_data = h1_data_stored || h1_data_resp;
  assign h1_cut_valid = h1_stored && h1_word[19];
  assign h1_cut_rel = h1_word[25:20];
  assign h1_cut_keep = h1_word[26];
  assign h1_ptr = h1_word[32:27];
  assign h1_win = h1_side[`BR_WADDR_W-1:0];
  assign h1_two = h1_word[8];
  assign h1_stream = h1_word[9];
  assign h1_start_hw = h1_w_start[3:0];
  assign h1_nocache = h1_side[SIDE_NOCACHE];
  assign h1_extra_end = extra_end(h1_word[16], h1_word[15:10], h1_word[33]);
  assign h1_data = h1_data_stored ? h1_data_q : dm_resp_data;
  assign h1_fault = merge_fault(
      h1_side[SIDE_NOCACHE-1:SIDE_BFAULT],
      h1_data_stored ? h1_side[SIDE_BFAULT-1:SIDE_WFAULT] : {2{`BR_FAULT_NONE}}
  );

  wire h2_stored = stored_reg[2];
  wire h2_data_stored = held_reg[2];
  wire h2_data_resp = dm_resp_valid && resp_clean && held_reg[1] && !held_reg[2];

  assign h2_has_data = h2_data_stored || h2_data_resp;
  assign h2_cut_valid = h2_stored && h2_word[19];
  assign h2_cut_rel = h2_word[25:20];
  assign h2_cut_keep = h2_word[26];
  assign h2_ptr = h2_word[32:27];
  assign h2_win = h2_side[`BR_WADDR_W-1:0];
  assign h2_two = h2_word[8];
  assign h2_stream = h2_word[9];
  assign h2_start_hw = h2_w_start[3:0];
  assign h2_nocache = h2_side[SIDE_NOCACHE];
  assign h2_extra_end = extra_end(h2_word[16], h2_word[15:10], h2_word[33]);
  assign h2_data = h2_data_stored ? h2_data_q : dm_resp_data;
  assign h2_fault = merge_fault(
      h2_side[SIDE_NOCACHE-1:SIDE_BFAULT],
      h2_data_stored ? h2_side[SIDE_BFAULT-1:SIDE_WFAULT] : {2{`BR_FAULT_NONE}}
  );

endmodule
