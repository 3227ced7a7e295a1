// Demand dispatch for the decoder path. We walk the FTQ at the fetch pointer,
// skip what the micro-op cache serves and start the decoder at each block's
// first uncovered PC as soon as the probe has reported the block, so the
// decoder wakes while the cache path still streams older code. Each cycle
// issues one demand read (one window, or two in one page) with its
// descriptor. When the decoder path is idle the P0 block is read at once
// (bypass read) and P1 decides from the probe result whether its bytes are
// used.
`include "br_defs.vh"

module br_sel_dispatch (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire                     sq_backend,
    input wire [  `BR_SQSRC_W-1:0] sq_src,

    // Source plan: probe results
    input wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input wire                     fetch_present,
    input wire [     `BR_VA_W-1:0] fetch_uncovered,
    input wire                     pr_valid,
    input wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input wire                     pr_present,
    input wire [     `BR_VA_W-1:0] pr_uncovered_pc,

    // Late miss, already checked against the squash of the same cycle
    input wire                     lm_valid,
    input wire [`BR_FTQ_PTR_W-1:0] lm_ptr,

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
    output wire [  `BR_FAULT_W-1:0] fb_fault,
    output wire                     fb_shift,
    output wire                     wake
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
  // Every descriptor slot free: the fetch buffer is empty
  localparam [FB_SPACE_W-1:0] FB_EMPTY_SPACE = 4'd8;
  // One flag per index value, so no read passes the end
  localparam COPIES = 1 << `BR_FTQ_IDX_W;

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
  // The decoder serves the stream up to its next break
  reg owned_reg;
  reg owned_next;
  // The decoder read the block before the fetch pointer to its end
  reg adjacent_reg;
  reg adjacent_next;
  // br_dec holds no live work: nothing was pushed since a back-end squash
  reg clear_reg;
  // The block at the fetch pointer was read whole by a bypass read while
  // the pointer still stepped over the block before it
  reg done_full_reg;
  reg done_full_next;

  // Blocks whose end a squash has rewritten, and whether the squash starts
  // a new stream behind them. The FTQ keeps the break bit only for a
  // back-end redirect and a taken override, but every squash restarts the
  // probe and the cache path at the next block, so the decoder's stretch
  // must end there too.
  reg [COPIES-1:0] cut_reg;
  reg [COPIES-1:0] cut_stream_reg;

  wire backend_squash = sq_valid && sq_backend;

  // Break and stream bit of the block at the fetch pointer
  wire fetch_cut = cut_reg[fetch_ptr[`BR_FTQ_IDX_W-1:0]];
  wire fetch_break = fetch_brk || fetch_cut;
  wire fetch_stream = fetch_cut ? cut_stream_reg[fetch_ptr[`BR_FTQ_IDX_W-1:0]] : fetch_brk;

  // Plan of the block at the fetch pointer. Inside a stretch the decoder
  // already serves, the block is read whole from its start. Otherwise the
  // probe result decides: a present block is skipped, any other one is
  // decoded as a new stream from its first uncovered PC, which lies in its
  // first or second window. The cache enable bit never enters here: the
  // probe applies it when it plans a block, so a block keeps the plan it
  // got whenever the bit changes.
  wire plan_off = owned_reg;
  // A probe pointer one whole queue ahead (same index, other wrap) has
  // passed every block of a full FTQ
  wire probe_lapped = (fetch_ptr[`BR_FTQ_IDX_W-1:0] == probe_ptr[`BR_FTQ_IDX_W-1:0]) &&
      (fetch_ptr[`BR_FTQ_PTR_W-1] != probe_ptr[`BR_FTQ_PTR_W-1]);
  // A result for the fetch block in this cycle is used at once rather than
  // one cycle later from the FTQ, so the pointer keeps pace with the probe
  wire pr_here = pr_valid && (pr_ptr == fetch_ptr);
  wire plan_known = plan_off || br_ptr_older(fetch_ptr, probe_ptr) || probe_lapped || pr_here;
  wire [`BR_VA_W-1:0] plan_uncovered = pr_here ? pr_uncovered_pc : fetch_uncovered;
  wire [`BR_VA_W-1:0] cur_from = plan_off ? fetch_start : plan_uncovered;

  // A squash can end the block before the PC the probe left, and then the
  // cache serves all that is left of it
  wire [`BR_OFF_W-1:0] cur_from_off = cur_from[WIN_LSB:1] - {fetch_start[WIN_LSB], {(`BR_OFF_W - 1) {1'b0}}};
  wire cur_past = {1'b0, cur_from_off} >= fetch_end_rel;
  wire cur_present = !plan_off && ((pr_here ? pr_present : fetch_present) || cur_past);
  wire cur_shift = cur_from[WIN_LSB] ^ fetch_start[WIN_LSB];
  wire cur_first = widx_reg == WIDX_FIRST;

  // D1 joins a taken end with the stream start behind it in one group, and
  // the merge takes a group whole. A decoder stream that does not follow
  // the decoder's last block directly therefore waits until D1 has taken
  // every older read (the fetch buffer is empty, or only dropped reads are
  // left since a back-end redirect), or the group would carry younger code
  // past the cache path's part between them.
  wire start_free = (fb_space == FB_EMPTY_SPACE) || clear_reg;
  wire cur_wait = cur_first && !plan_off && !start_free && !(adjacent_reg && (cur_from == fetch_start));
  wire [WIDX_W-1:0] cur_widx = cur_first ? {1'b0, cur_shift} : widx_reg;

  // Normal dispatch at the fetch pointer
  wire [WIDX_W-1:0] cur_last = last_window(fetch_end_rel);
  wire cur_skip = (cur_widx > cur_last) || cur_present;
  wire [`BR_WADDR_W-1:0] cur_win = fetch_start[`BR_VA_W-1:WIN_LSB] + {{(`BR_WADDR_W - WIDX_W) {1'b0}}, cur_widx};
  wire cur_page_end = &cur_win[PAGE_WIN_W-1:0];
  wire cur_more = cur_widx < cur_last;
  wire cur_two = cur_more && !cur_page_end;
  wire cur_final = !cur_more || (cur_two && ((cur_widx + 1'b1) == cur_last));

  // Only a back-end squash holds the requests back: the cache would answer
  // one issued in its cycle after the decoder path was cleared. A request in
  // a front-end squash cycle is issued and its descriptor dies in br_dec.
  wire dispatch_open = fetch_valid && !backend_squash && !bypass_pending_reg && plan_known;
  wire normal_valid = dispatch_open && !cur_skip && !cur_wait && (fb_space != {FB_SPACE_W{1'b0}});
  wire normal_fire = normal_valid && dm_req_ready;

  // A skip needs neither the demand port nor the descriptor, so it also
  // runs beside the P1 half of a bypass read
  wire skip_open = fetch_valid && !backend_squash && plan_known;
  wire skip_adv = skip_open && cur_skip;

  // The fetch pointer steps over a cache-served block onto the tail, so the
  // block P1 enqueues now is the next one the decoder reads. This lets the
  // bypass read serve a stream whose first blocks the cache delivers.
  wire follow_skip = skip_adv && (br_ptr_inc(fetch_ptr) == tail_ptr);

  // P1 half of a bypass read. The probe reports the P1 block in this cycle
  // or the read is dropped and the normal dispatch takes the block once its
  // result is in the FTQ. A first uncovered PC in the second window is read
  // again from there, because the decoder starts a stream only in the first
  // window of its read.
  wire [WIDX_W-1:0] p1_last = last_window(enq_end_rel);
  wire p1_push = bypass_pending_reg && !backend_squash;
  wire p1_enq = enq_valid && enq_ready && !sq_valid && !lm_valid && (!fetch_valid || follow_skip) &&
      (enq_start[`BR_VA_W-1:WIN_LSB] == bypass_win_reg);
  // The block stepped over may also be one that an earlier bypass read
  // whole, and then the P1 block continues the decoder's stretch
  wire p1_owned = follow_skip ? (done_full_reg && !fetch_break) : owned_reg;
  wire p1_stream = follow_skip ? fetch_stream : stream_reg;
  wire p1_adjacent = follow_skip ? done_full_reg : adjacent_reg;
  wire p1_plan_off = p1_owned;
  wire p1_known = p1_plan_off || (pr_valid && (pr_ptr == tail_ptr));
  wire p1_present = !p1_plan_off && pr_present;
  wire [`BR_VA_W-1:0] p1_from = p1_plan_off ? enq_start : pr_uncovered_pc;
  wire p1_shift = p1_from[WIN_LSB] ^ enq_start[WIN_LSB];
  wire p1_open = start_free || (p1_adjacent && (pr_uncovered_pc == enq_start));
  wire p1_match = p1_enq && p1_known && !p1_present && !p1_shift && (p1_plan_off || p1_open);
  wire p1_covered = bypass_two_reg ? (p1_last <= WIDX_SECOND) : (p1_last == WIDX_FIRST);
  wire p1_keep = p1_push && p1_match;
  wire p1_done = p1_keep && p1_covered;
  wire p1_skip = p1_push && p1_enq && p1_known && p1_present;

  // P0 bypass read. It is offered only with dm_req_ready high, because the
  // P0 block moves on at this edge and cannot wait for the cache. It does not
  // wait for the P1 check of the previous bypass block nor for the
  // re-steer: a P0 block that is killed, or that does not directly follow a
  // finished bypass block, fails p1_match next cycle and is dropped.
  wire p0_page_end = &p0_win[PAGE_WIN_W-1:0];
  wire enq_skips = pr_valid && (pr_ptr == tail_ptr) && pr_present;
  wire p0_lands = (!fetch_valid && (widx_reg == WIDX_FIRST)) || follow_skip;
  wire bypass_fire = p0_valid && dm_req_ready && !backend_squash && !normal_valid && p0_lands &&
      (fb_space >= BYPASS_SPACE) && (bypass_pending_reg || !enq_valid || enq_skips);

  // Demand request
  assign dm_req_valid = normal_valid || bypass_fire;
  assign dm_req_win = normal_valid ? cur_win : p0_win;
  assign dm_req_two = normal_valid ? cur_two : !p0_page_end;
  assign dm_kill = backend_squash;

  // Descriptor
  assign fb_push = normal_fire || p1_push;
  assign fb_ptr = bypass_pending_reg ? tail_ptr : fetch_ptr;
  assign fb_win = bypass_pending_reg ? bypass_win_reg : cur_win;
  assign fb_two = bypass_pending_reg ? bypass_two_reg : cur_two;
  assign fb_stream = bypass_pending_reg ? (p1_stream || !p1_plan_off) : (cur_first && (stream_reg || !plan_off));
  assign fb_start = bypass_pending_reg ? p1_from : cur_from;

  // A stream that starts in the block's second window is decoded with that
  // window as its base, so the block end moves down by one window
  assign fb_shift = !bypass_pending_reg && cur_shift;
  assign fb_end_rel = bypass_pending_reg ? enq_end_rel : fetch_end_rel - {fb_shift, 4'b0000};
  assign fb_brk = bypass_pending_reg ? enq_taken : fetch_brk;
  assign fb_last = bypass_pending_reg ? (!p1_match || p1_covered) : cur_final;
  assign fb_drop = bypass_pending_reg && !p1_match;
  assign fb_fault = bypass_pending_reg ? enq_fault : fetch_fault;

  assign fetch_adv = (normal_fire && cur_final) || skip_adv || ((p1_done || p1_skip) && !fetch_valid);

  // A decoder stream that starts where the cache path leaves the stream
  assign wake = (normal_fire && cur_first && !plan_off && (!stream_reg ||
      (cur_from != fetch_start))) ||
      (p1_keep && !p1_plan_off && (!p1_stream || (pr_uncovered_pc != enq_start)));

  // The decoder position goes back to the block of a late miss unless it
  // has not reached it yet
  wire rewind = lm_valid && !br_ptr_older(fetch_ptr, lm_ptr);

  // Window position and stream tracking
  always @* begin
    widx_next = widx_reg;
    stream_next = stream_reg;
    owned_next = owned_reg;
    adjacent_next = adjacent_reg;
    done_full_next = done_full_reg;

    if (normal_fire) begin
      if (cur_final) begin
        widx_next = WIDX_FIRST;
        stream_next = fetch_stream;
        owned_next = !fetch_break;
        adjacent_next = 1'b1;
      end else begin
        widx_next = cur_widx + (cur_two ? 2'd2 : 2'd1);
      end
    end

    if (skip_adv) begin
      widx_next = WIDX_FIRST;
      stream_next = fetch_stream;
      owned_next = done_full_reg && !fetch_break;
      adjacent_next = done_full_reg;
      done_full_next = 1'b0;
    end

    if (p1_keep) begin
      if (p1_covered) begin
        stream_next = enq_taken;
        owned_next = !enq_taken;
        adjacent_next = 1'b1;
        if (follow_skip) begin
          widx_next = WIDX_DONE;
          done_full_next = 1'b1;
        end
      end else begin
        widx_next = bypass_two_reg ? WIDX_THIRD : WIDX_SECOND;
      end
    end

    if (p1_skip && !fetch_valid) begin
      stream_next = enq_taken;
      owned_next = 1'b0;
      adjacent_next = 1'b0;
    end

    // A back-end squash at the block being read means its remaining windows
    // are past the resolving instruction: only the pointer advance is left.
    if (backend_squash) begin
      widx_next = (fetch_ptr == sq_ptr) ? WIDX_DONE : WIDX_FIRST;
      stream_next = 1'b1;
      owned_next = 1'b0;
      adjacent_next = 1'b0;
      done_full_next = 1'b0;
    end else if (sq_valid && br_ptr_older(sq_ptr, fetch_ptr)) begin
      widx_next = WIDX_FIRST;
      stream_next = (sq_src != `BR_SQSRC_PREDECODE);
      owned_next = 1'b0;
      adjacent_next = 1'b0;
      done_full_next = 1'b0;
    end else if (sq_valid && (sq_ptr == fetch_ptr) && ((normal_fire && cur_final) || skip_adv)) begin
      // The block read to its end in the squash cycle takes its new break bit
      stream_next = (sq_src != `BR_SQSRC_PREDECODE);
      owned_next  = 1'b0;
    end

    // Late miss: the block is read again as a new stream from the missing PC
    if (rewind) begin
      widx_next = WIDX_FIRST;
      stream_next = 1'b1;
      owned_next = 1'b0;
      adjacent_next = 1'b0;
      done_full_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      widx_reg <= WIDX_FIRST;
      stream_reg <= 1'b1;
      owned_reg <= 1'b0;
      adjacent_reg <= 1'b0;
      clear_reg <= 1'b1;
      done_full_reg <= 1'b0;
      bypass_pending_reg <= 1'b0;
    end else begin
      widx_reg <= widx_next;
      stream_reg <= stream_next;
      owned_reg <= owned_next;
      adjacent_reg <= adjacent_next;
      done_full_reg <= done_full_next;
      clear_reg <= backend_squash || (clear_reg && !(fb_push && !fb_drop));
      bypass_pending_reg <= bypass_fire;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cut_reg <= {COPIES{1'b0}};
    end else begin
      if (enq_valid && enq_ready && !sq_valid) cut_reg[tail_ptr[`BR_FTQ_IDX_W-1:0]] <= 1'b0;
      if (sq_valid) cut_reg[sq_ptr[`BR_FTQ_IDX_W-1:0]] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sq_valid) cut_stream_reg[sq_ptr[`BR_FTQ_IDX_W-1:0]] <= sq_src != `BR_SQSRC_PREDECODE;
  end

  always @(posedge clk) begin
    if (bypass_fire) begin
      bypass_win_reg <= p0_win;
      bypass_two_reg <= !p0_page_end;
    end
  end

endmodule
