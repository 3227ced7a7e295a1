// Demand dispatch for the decoder path. We walk the FTQ at the fetch pointer
// and issue one demand read per cycle (one window, or two in one page), with
// its fetch-buffer descriptor in the same cycle, and advance the fetch pointer
// after a block's last read. When the decoder path is idle the P0 block is
// read at once (bypass read) and its descriptor follows in P1 from the enqueue.
`include "br_defs.vh"

module br_sel_dispatch (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire                     sq_backend,
    input wire [  `BR_SQSRC_W-1:0] sq_src,

    // FTQ fetch port
    input  wire                     fetch_valid,
    input  wire [`BR_FTQ_PTR_W-1:0] fetch_ptr,
    input  wire [     `BR_VA_W-1:0] fetch_start,
    input  wire [    `BR_REL_W-1:0] fetch_end_rel,
    input  wire                     fetch_brk,
    input  wire [  `BR_FAULT_W-1:0] fetch_fault,
    output wire                     fetch_adv,

    // Predictor P0 and P1
    input wire                     p0_valid,
    input wire [  `BR_WADDR_W-1:0] p0_win,
    input wire                     enq_valid,
    input wire                     enq_ready,
    input wire [     `BR_VA_W-1:0] enq_start,
    input wire [    `BR_REL_W-1:0] enq_end_rel,
    input wire                     enq_taken,
    input wire [  `BR_FAULT_W-1:0] enq_fault,
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,

    // Demand port
    output wire                   dm_req_valid,
    input  wire                   dm_req_ready,
    output wire [`BR_WADDR_W-1:0] dm_req_win,
    output wire                   dm_req_two,
    output wire                   dm_kill,

    // Descriptor push
    output wire                     fb_push,
    input  wire [              3:0] fb_space,
    output wire [`BR_FTQ_PTR_W-1:0] fb_ptr,
    output wire [  `BR_WADDR_W-1:0] fb_win,
    output wire                     fb_two,
    output wire                     fb_stream,
    output wire [     `BR_VA_W-1:0] fb_start,
    output wire [    `BR_REL_W-1:0] fb_end_rel,
    output wire                     fb_brk,
    output wire                     fb_last,
    output wire                     fb_drop,
    output wire [  `BR_FAULT_W-1:0] fb_fault
);

  `include "br_func.vh"

  localparam WIDX_W = 2;
  localparam [WIDX_W-1:0] WIDX_FIRST = 2'd0;
  localparam [WIDX_W-1:0] WIDX_SECOND = 2'd1;
  localparam [WIDX_W-1:0] WIDX_THIRD = 2'd2;
  // Nothing left to read: the block only waits for its pointer advance
  localparam [WIDX_W-1:0] WIDX_DONE = 2'd3;

  // Windows per 4 KiB page: VA[11:5]
  localparam PAGE_WIN_W = 7;
  localparam WIN_LSB = 5;
  localparam FB_SPACE_W = 4;
  // The bypass read reserves a slot for its own descriptor and for the one
  // the previous bypass block pushes in the same cycle
  localparam [FB_SPACE_W-1:0] BYPASS_SPACE = 4'd2;

  // Index of the window holding the block's last halfword
  localparam [`BR_REL_W-1:0] REL_ONE_WINDOW = 6'd16;
  localparam [`BR_REL_W-1:0] REL_TWO_WINDOWS = 6'd32;

  function [WIDX_W-1:0] last_window;
    input [`BR_REL_W-1:0] end_rel;
    begin
      if (end_rel > REL_TWO_WINDOWS) last_window = WIDX_THIRD;
      else if (end_rel > REL_ONE_WINDOW) last_window = WIDX_SECOND;
      else last_window = WIDX_FIRST;
    end
  endfunction

  reg [WIDX_W-1:0] widx_reg;
  reg [WIDX_W-1:0] widx_next;
  reg stream_reg;
  reg stream_next;
  reg bypass_pending_reg;
  reg [`BR_WADDR_W-1:0] bypass_win_reg;
  reg bypass_two_reg;

  wire backend_squash = sq_valid && sq_backend;

  // Normal dispatch at the fetch pointer
  wire [WIDX_W-1:0] cur_last = last_window(fetch_end_rel);
  wire cur_skip = widx_reg > cur_last;
  wire [`BR_WADDR_W-1:0] cur_win = fetch_start[`BR_VA_W-1:WIN_LSB] + {{(`BR_WADDR_W - WIDX_W) {1'b0}}, widx_reg};
  wire cur_page_end = &cur_win[PAGE_WIN_W-1:0];
  wire cur_more = widx_reg < cur_last;
  wire cur_two = cur_more && !cur_page_end;
  wire cur_final = !cur_more || (cur_two && ((widx_reg + 1'b1) == cur_last));

  // Only a back-end squash holds the requests back: the cache would answer
  // one issued in its cycle after the decoder path was cleared. A request in
  // a front-end squash cycle is issued and its descriptor dies in br_dec.
  wire dispatch_open = fetch_valid && !backend_squash && !bypass_pending_reg;
  wire normal_valid = dispatch_open && !cur_skip && (fb_space != {FB_SPACE_W{1'b0}});
  wire normal_fire = normal_valid && dm_req_ready;
  wire skip_adv = dispatch_open && cur_skip;

  // P1 half of a bypass read
  wire [WIDX_W-1:0] p1_last = last_window(enq_end_rel);
  wire p1_push = bypass_pending_reg && !backend_squash;
  wire p1_match = enq_valid && enq_ready && !sq_valid && !fetch_valid &&
      (enq_start[`BR_VA_W-1:WIN_LSB] == bypass_win_reg);
  wire p1_covered = bypass_two_reg ? (p1_last <= WIDX_SECOND) : (p1_last == WIDX_FIRST);
  wire p1_keep = p1_push && p1_match;
  wire p1_done = p1_keep && p1_covered;

  // P0 bypass read. It is offered only with dm_req_ready high, because the
  // P0 block moves on at this edge and cannot wait for the cache. It does not
  // wait for the P1 check of the previous bypass block nor for the
  // re-steer: a P0 block that is killed, or that does not directly follow a
  // finished bypass block, fails p1_match next cycle and is dropped.
  wire p0_page_end = &p0_win[PAGE_WIN_W-1:0];
  wire bypass_fire = p0_valid && dm_req_ready && !backend_squash && !fetch_valid &&
      (widx_reg == WIDX_FIRST) && (fb_space >= BYPASS_SPACE) &&
      (bypass_pending_reg || !enq_valid);

  // Demand request
  assign dm_req_valid = normal_valid || bypass_fire;
  assign dm_req_win = fetch_valid ? cur_win : p0_win;
  assign dm_req_two = fetch_valid ? cur_two : !p0_page_end;
  assign dm_kill = backend_squash;

  // Descriptor
  assign fb_push = normal_fire || p1_push;
  assign fb_ptr = bypass_pending_reg ? tail_ptr : fetch_ptr;
  assign fb_win = bypass_pending_reg ? bypass_win_reg : cur_win;
  assign fb_two = bypass_pending_reg ? bypass_two_reg : cur_two;
  assign fb_stream = stream_reg && (bypass_pending_reg || (widx_reg == WIDX_FIRST));
  assign fb_start = bypass_pending_reg ? enq_start : fetch_start;
  assign fb_end_rel = bypass_pending_reg ? enq_end_rel : fetch_end_rel;
  assign fb_brk = bypass_pending_reg ? enq_taken : fetch_brk;
  assign fb_last = bypass_pending_reg ? (!p1_match || p1_covered) : cur_final;
  assign fb_drop = bypass_pending_reg && !p1_match;
  assign fb_fault = bypass_pending_reg ? enq_fault : fetch_fault;

  assign fetch_adv = (normal_fire && cur_final) || skip_adv || p1_done;

  // Window position and stream tracking
  always @* begin
    widx_next   = widx_reg;
    stream_next = stream_reg;

    if (normal_fire) begin
      if (cur_final) begin
        widx_next   = WIDX_FIRST;
        stream_next = fetch_brk;
      end else begin
        widx_next = widx_reg + (cur_two ? 2'd2 : 2'd1);
      end
    end

    if (skip_adv) begin
      widx_next   = WIDX_FIRST;
      stream_next = fetch_brk;
    end

    if (p1_keep) begin
      if (p1_covered) stream_next = enq_taken;
      else widx_next = bypass_two_reg ? WIDX_THIRD : WIDX_SECOND;
    end

    // A back-end squash at the block being read means its remaining windows
    // are past the resolving instruction: only the pointer advance is left.
    if (backend_squash) begin
      widx_next   = (fetch_ptr == sq_ptr) ? WIDX_DONE : WIDX_FIRST;
      stream_next = 1'b1;
    end else if (sq_valid && br_ptr_older(sq_ptr, fetch_ptr)) begin
      widx_next   = WIDX_FIRST;
      stream_next = (sq_src != `BR_SQSRC_PREDECODE);
    end else if (sq_valid && (sq_ptr == fetch_ptr) && ((normal_fire && cur_final) || skip_adv)) begin
      // The block read to its end in the squash cycle takes its new break bit
      stream_next = (sq_src != `BR_SQSRC_PREDECODE);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      widx_reg <= WIDX_FIRST;
      stream_reg <= 1'b1;
      bypass_pending_reg <= 1'b0;
    end else begin
      widx_reg <= widx_next;
      stream_reg <= stream_next;
      bypass_pending_reg <= bypass_fire;
    end
  end

  always @(posedge clk) begin
    if (bypass_fire) begin
      bypass_win_reg <= p0_win;
      bypass_two_reg <= !p0_page_end;
    end
  end

endmodule
