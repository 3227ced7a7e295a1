// Demand dispatch for the decoder path. We walk the FTQ at the fetch pointer,
// skip what the micro-op cache serves and start the decoder at each block's
// first uncovered PC as soon as the probe has reported the block, so the
// decoder wakes while the cache path still streams older code. Each cycle
// issues one demand read (one window, or two in one page) with its
// descriptor. When the decoder path is idle the P0 block is read at once
// (bypass read): its descriptor is pushed in P1 from registers, and the
// verdict follows in P2 from registers, once the predictor's P1 result and
// the probe's first lookup are in flops.
`include "br_defs.vh"

module br_sel_dispatch (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire                     sq_backend,
    input wire [  `BR_SQSRC_W-1:0] sq_src,
    input wire [     `BR_VA_W-1:0] sq_target,

    // Source plan: probe results through the FTQ, and the probe's lookup at
    // a squash target
    input wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input wire                     fetch_present,
    input wire [     `BR_VA_W-1:0] fetch_uncovered,
    input wire                     start_miss,

    // Late miss, already checked against the squash of the same cycle
    input wire                     lm_valid,
    input wire [`BR_FTQ_PTR_W-1:0] lm_ptr,

    // FTQ fetch port
    input  wire                     fetch_valid,
    input  wire [`BR_FTQ_PTR_W-1:0] fetch_ptr,
    input  wire [     `BR_VA_W-1:0] fetch_start,
    input  wire [    `BR_REL_W-1:0] fetch_end_rel,
    input  wire                     fetch_brk,
    input  wire                     fetch_taken,
    input  wire [  `BR_FAULT_W-1:0] fetch_fault,
    output wire                     fetch_adv,

    // Predictor: the P0 block with its micro-BTB guess, P1 occupancy from
    // its register, and the block enqueued in the cycle before
    input wire                     p0_valid,
    input wire [     `BR_VA_W-1:0] p0_pc,
    input wire [    `BR_REL_W-1:0] p0_guess_end_rel,
    input wire                     p0_guess_taken,
    input wire                     p1_valid,
    input wire                     p2_valid,
    input wire [`BR_FTQ_PTR_W-1:0] p2_ptr,
    input wire [  `BR_FAULT_W-1:0] stream_fault,
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,

    // Break of every block, from the cache path
    input wire [(1<<`BR_FTQ_IDX_W)-1:0] copy_brk,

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
    output wire                     fb_taken,
    output wire                     fb_last,
    output wire                     fb_drop,
    output wire [  `BR_FAULT_W-1:0] fb_fault,
    output wire                     fb_bypass,
    output wire                     fb_shift,

    // Verdict on the bypass read pushed in the cycle before
    output wire bv_valid,
    output wire bv_drop,

    output wire wake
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
  // The bypass read is fired with two free descriptor slots, so the read of
  // a third window of its block finds room behind it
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
  // The decoder serves the stream up to its next break
  reg owned_reg;
  reg owned_next;
  // The decoder read the block before the fetch pointer to its end
  reg adjacent_reg;
  reg adjacent_next;
  // br_dec holds no live work: nothing was pushed since a back-end squash
  reg clear_reg;
  // The block at the fetch pointer was started by a bypass read, so the
  // decoder owns it from its start
  reg bypassed_reg;
  reg bypassed_next;
  // Either of the two, kept in one register for the demand request's path
  reg plan_off_reg;

  // Bypass read: the descriptor registered in P0 and pushed in P1
  reg bypass_pending_reg;
  reg [`BR_FTQ_PTR_W-1:0] bypass_ptr_reg;
  reg [`BR_WADDR_W-1:0] bypass_win_reg;
  reg bypass_two_reg;
  reg [`BR_VA_W-1:0] bypass_start_reg;
  reg bypass_stream_reg;
  reg bypass_new_reg;
  reg [`BR_REL_W-1:0] bypass_end_rel_reg;
  reg bypass_brk_reg;
  reg bypass_last_reg;
  reg [`BR_FAULT_W-1:0] bypass_fault_reg;

  // Verdict in P2, and whether the position at the fetch pointer is still
  // the one the bypass read set up
  reg verdict_valid_reg;
  reg verdict_drop_reg;
  reg verdict_here_reg;

  // A squash in the cycle before, whose target the probe looks up in this
  // cycle
  reg squash_seen_reg;
  reg [`BR_VA_W-1:0] squash_target_reg;
  // A late miss in the cycle before
  reg miss_seen_reg;

  // The break of every block comes from the cache path's copy (copy_brk),
  // which is set by a taken end or by any squash of the block. The FTQ keeps
  // its break bit only for a back-end redirect and an override, but
  // every squash restarts the probe and the cache path at the next block, so
  // the decoder's stretch must end there too. A predecode correction ends
  // the stretch without starting a new stream, which is recorded here.
  reg [COPIES-1:0] pd_cut_reg;

  wire backend_squash = sq_valid && sq_backend;

  // The position at the fetch pointer. A bypass read that br_sel drops in
  // P1 never sets it, so the verdict stays off the demand request.
  wire [WIDX_W-1:0] widx_now = widx_reg;
  wire bypassed_now = bypassed_reg;

  // Break and stream bit of the block at the fetch pointer. A block
  // enqueued in the cycle before still finds the copies of an older block
  // at its index, which are written at the end of this cycle.
  wire fetch_fresh = p2_valid && (p2_ptr == fetch_ptr);
  wire fetch_copy_brk = copy_brk[fetch_ptr[`BR_FTQ_IDX_W-1:0]] && !fetch_fresh;
  wire fetch_pd_cut = pd_cut_reg[fetch_ptr[`BR_FTQ_IDX_W-1:0]] && !fetch_fresh;
  wire fetch_break = fetch_brk || fetch_copy_brk;
  wire fetch_stream = fetch_fresh ? fetch_brk : fetch_copy_brk && !fetch_pd_cut;

  // Plan of the block at the fetch pointer. Inside a stretch the decoder
  // already serves, the block is read whole from its start. Otherwise the
  // probe result decides: a present block is skipped, any other one is
  // decoded as a new stream from its first uncovered PC, which lies in its
  // first or second window. The cache enable bit never enters here: the
  // probe applies it when it plans a block, so a block keeps the plan it
  // got whenever the bit changes.
  wire plan_off = plan_off_reg;
  // A probe pointer one whole queue ahead (same index, other wrap) has
  // passed every block of a full FTQ
  wire probe_lapped = (fetch_ptr[`BR_FTQ_IDX_W-1:0] == probe_ptr[`BR_FTQ_IDX_W-1:0]) &&
      (fetch_ptr[`BR_FTQ_PTR_W-1] != probe_ptr[`BR_FTQ_PTR_W-1]);
  // A block left with only its pointer advance needs no plan: a bypass read
  // may have started it before the probe reported it
  wire plan_known = plan_off || br_ptr_older(fetch_ptr, probe_ptr) || probe_lapped ||
      (widx_reg == WIDX_DONE);
  wire [`BR_VA_W-1:0] cur_from = plan_off ? fetch_start : fetch_uncovered;

  // A squash can end the block before the PC the probe left, and then the
  // cache serves all that is left of it
  wire [`BR_OFF_W-1:0] cur_from_off = cur_from[WIN_LSB:1] - {fetch_start[WIN_LSB], {(`BR_OFF_W - 1) {1'b0}}};
  wire cur_past = {1'b0, cur_from_off} >= fetch_end_rel;
  wire cur_present = !plan_off && (fetch_present || cur_past);
  wire cur_shift = cur_from[WIN_LSB] ^ fetch_start[WIN_LSB];
  wire cur_first = widx_now == WIDX_FIRST;

  // D1 joins a taken end with the stream start behind it in one group, and
  // the merge takes a group whole. A decoder stream that does not follow
  // the decoder's last block directly therefore waits until D1 has taken
  // every older read (the fetch buffer is empty, or only dropped reads are
  // left since a back-end redirect), or the group would carry younger code
  // past the cache path's part between them.
  wire start_free = (fb_space == FB_EMPTY_SPACE) || clear_reg;
  wire cur_wait = cur_first && !plan_off && !start_free && !(adjacent_reg && (cur_from == fetch_start));
  wire [WIDX_W-1:0] cur_widx = cur_first ? {1'b0, cur_shift} : widx_now;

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

  // A skip needs neither the demand port nor the descriptor
  wire skip_open = fetch_valid && !backend_squash && plan_known;
  wire skip_adv = skip_open && cur_skip;

  // P0 bypass read. The decoder path must hold nothing of the stream: the
  // fetch pointer is at the tail with no window read, and no block waits in
  // P1, so the P0 block is enqueued at the tail. Two plans are taken: the
  // decoder continues the stream it owns with the whole block, or the block
  // is the squash target and starts a new decoder stream, which holds only
  // if the probe's lookup at it in this cycle misses. The read is offered
  // only with dm_req_ready high, because the P0 block moves on at this edge.
  wire p0_page_end = &p0_pc[WIN_LSB+PAGE_WIN_W-1:WIN_LSB];
  wire bypass_idle = !fetch_valid && (widx_reg == WIDX_FIRST) && !bypassed_reg && !p1_valid &&
      !bypass_pending_reg && !verdict_valid_reg;
  wire bypass_new = !owned_reg && squash_seen_reg && (p0_pc == squash_target_reg) && start_free;
  wire bypass_fire = p0_valid && dm_req_ready && !sq_valid && bypass_idle &&
      (owned_reg || bypass_new) && (fb_space >= BYPASS_SPACE);
  wire [`BR_REL_W-1:0] bypass_read_end = p0_page_end ? REL_ONE_WINDOW : REL_TWO_WINDOWS;

  // P1: push from the registers. br_sel's part of the verdict is decided
  // here and registered: a new stream whose first lookup hit belongs to the
  // cache path, and a late miss in the fire or push cycle cuts the decoder
  // behind this descriptor's back. br_dec adds the predictor's own P2
  // register.
  wire bypass_push = bypass_pending_reg && !backend_squash;
  wire bypass_drop = (bypass_new_reg && !start_miss) || lm_valid || miss_seen_reg;

  // Demand request. A bypass read fires only with nothing at the fetch
  // pointer, so the fetch valid bit picks the window and the plan stays off
  // the address.
  assign dm_req_valid = normal_valid || bypass_fire;
  assign dm_req_win = fetch_valid ? cur_win : p0_pc[`BR_VA_W-1:WIN_LSB];
  assign dm_req_two = fetch_valid ? cur_two : !p0_page_end;
  assign dm_kill = backend_squash;

  // Descriptor
  assign fb_push = normal_fire || bypass_push;
  assign fb_bypass = bypass_pending_reg;
  assign fb_ptr = bypass_pending_reg ? bypass_ptr_reg : fetch_ptr;
  assign fb_win = bypass_pending_reg ? bypass_win_reg : cur_win;
  assign fb_two = bypass_pending_reg ? bypass_two_reg : cur_two;
  assign fb_stream = bypass_pending_reg ? bypass_stream_reg : (cur_first && (stream_reg || !plan_off));
  assign fb_start = bypass_pending_reg ? bypass_start_reg : cur_from;

  // A stream that starts in the block's second window is decoded with that
  // window as its base, so the block end moves down by one window
  assign fb_shift = !bypass_pending_reg && cur_shift;
  assign fb_end_rel = bypass_pending_reg ? bypass_end_rel_reg : fetch_end_rel - {fb_shift, 4'b0000};
  assign fb_brk = bypass_pending_reg ? bypass_brk_reg : fetch_brk;
  // A bypass read's break is the micro-BTB's taken guess
  assign fb_taken = bypass_pending_reg ? bypass_brk_reg : fetch_taken;
  assign fb_last = bypass_pending_reg ? bypass_last_reg : cur_final;
  assign fb_drop = 1'b0;
  assign fb_fault = bypass_pending_reg ? bypass_fault_reg : fetch_fault;

  assign bv_valid = verdict_valid_reg;
  assign bv_drop = verdict_drop_reg;

  assign fetch_adv = (normal_fire && cur_final) || skip_adv;

  // A decoder stream that starts where the cache path leaves the stream
  assign wake = normal_fire && cur_first && !plan_off && (!stream_reg || (cur_from != fetch_start));

  // The decoder position goes back to the block of a late miss unless it
  // has not reached it yet
  wire rewind = lm_valid && !br_ptr_older(fetch_ptr, lm_ptr);

  // Window position and stream tracking
  always @* begin
    widx_next = widx_now;
    stream_next = stream_reg;
    owned_next = owned_reg;
    adjacent_next = adjacent_reg;
    bypassed_next = bypassed_now;

    if (normal_fire) begin
      if (cur_final) begin
        widx_next = WIDX_FIRST;
        stream_next = fetch_stream;
        owned_next = !fetch_break;
        adjacent_next = 1'b1;
        bypassed_next = 1'b0;
      end else begin
        widx_next = cur_widx + (cur_two ? 2'd2 : 2'd1);
      end
    end

    if (skip_adv) begin
      widx_next = WIDX_FIRST;
      stream_next = fetch_stream;
      owned_next = bypassed_now && !fetch_break;
      adjacent_next = bypassed_now;
      bypassed_next = 1'b0;
    end

    // The bypass read covers the block's first windows. What the block
    // holds beyond them is read at the fetch pointer once it is stored.
    if (bypass_push && !bypass_drop) begin
      widx_next = bypass_two_reg ? WIDX_THIRD : WIDX_SECOND;
      bypassed_next = 1'b1;
    end

    // A bypass block that was not enqueued is read from the FTQ if it comes
    if (verdict_here_reg && !p2_valid) begin
      widx_next = WIDX_FIRST;
      bypassed_next = 1'b0;
    end

    // A back-end squash at the block being read means its remaining windows
    // are past the resolving instruction: only the pointer advance is left.
    if (backend_squash) begin
      widx_next = (fetch_ptr == sq_ptr) ? WIDX_DONE : WIDX_FIRST;
      stream_next = 1'b1;
      owned_next = 1'b0;
      adjacent_next = 1'b0;
      bypassed_next = 1'b0;
    end else if (sq_valid && br_ptr_older(sq_ptr, fetch_ptr)) begin
      widx_next = WIDX_FIRST;
      stream_next = (sq_src != `BR_SQSRC_PREDECODE);
      owned_next = 1'b0;
      adjacent_next = 1'b0;
      bypassed_next = 1'b0;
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
      bypassed_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      widx_reg <= WIDX_FIRST;
      stream_reg <= 1'b1;
      owned_reg <= 1'b0;
      adjacent_reg <= 1'b0;
      clear_reg <= 1'b1;
      bypassed_reg <= 1'b0;
      plan_off_reg <= 1'b0;
      bypass_pending_reg <= 1'b0;
      verdict_valid_reg <= 1'b0;
      verdict_here_reg <= 1'b0;
      squash_seen_reg <= 1'b0;
      miss_seen_reg <= 1'b0;
    end else begin
      widx_reg <= widx_next;
      stream_reg <= stream_next;
      owned_reg <= owned_next;
      adjacent_reg <= adjacent_next;
      bypassed_reg <= bypassed_next;
      plan_off_reg <= owned_next || bypassed_next;
      clear_reg <= backend_squash || (clear_reg && !(fb_push && !fb_drop));
      bypass_pending_reg <= bypass_fire;
      verdict_valid_reg <= bypass_push;
      verdict_here_reg <= bypass_push && !bypass_drop && !sq_valid;
      squash_seen_reg <= sq_valid;
      miss_seen_reg <= lm_valid;
    end
  end

  always @(posedge clk) begin
    if (bypass_push) verdict_drop_reg <= bypass_drop;
  end

  always @(posedge clk) begin
    if (sq_valid) squash_target_reg <= sq_target;
  end

  always @(posedge clk) begin
    if (rst) begin
      pd_cut_reg <= {COPIES{1'b0}};
    end else begin
      if (p2_valid) pd_cut_reg[p2_ptr[`BR_FTQ_IDX_W-1:0]] <= 1'b0;
      if (sq_valid) pd_cut_reg[sq_ptr[`BR_FTQ_IDX_W-1:0]] <= sq_src == `BR_SQSRC_PREDECODE;
    end
  end

  // The P0 block takes the tail, which no P1 block or squash moves in this
  // cycle when the read fires
  always @(posedge clk) begin
    if (bypass_fire) begin
      bypass_ptr_reg <= tail_ptr;
      bypass_win_reg <= p0_pc[`BR_VA_W-1:WIN_LSB];
      bypass_two_reg <= !p0_page_end;
      bypass_start_reg <= p0_pc;
      bypass_stream_reg <= !owned_reg || stream_reg;
      bypass_new_reg <= !owned_reg;
      bypass_end_rel_reg <= p0_guess_end_rel;
      bypass_brk_reg <= p0_guess_taken;
      bypass_last_reg <= (p0_guess_end_rel <= bypass_read_end);
      bypass_fault_reg <= stream_fault;
    end
  end

endmodule
