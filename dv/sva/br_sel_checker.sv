// Bound assertions for br_sel: requests, descriptors, dispatch order, merge
`include "br_defs.vh"

module br_sel_checker (
    input logic                               clk,
    input logic                               rst,
    input logic                               lm_valid,
    input logic [          `BR_FTQ_PTR_W-1:0] lm_ptr,
    input logic [               `BR_VA_W-1:0] lm_pc,
    input logic                               sq_valid,
    input logic                               sq_backend,
    input logic [          `BR_FTQ_PTR_W-1:0] sq_ptr,
    input logic [              `BR_REL_W-1:0] sq_rel,
    input logic                               sq_keep,
    input logic [          `BR_FTQ_PTR_W-1:0] probe_ptr,
    input logic                               pr_valid,
    input logic [          `BR_FTQ_PTR_W-1:0] pr_ptr,
    input logic                               pr_present,
    input logic [               `BR_VA_W-1:0] pr_uncovered_pc,
    input logic                               enq_valid,
    input logic                               enq_ready,
    input logic [               `BR_VA_W-1:0] enq_start,
    input logic [              `BR_REL_W-1:0] enq_end_rel,
    input logic                               enq_taken,
    input logic [          `BR_FTQ_PTR_W-1:0] tail_ptr,
    input logic                               fetch_valid,
    input logic [          `BR_FTQ_PTR_W-1:0] fetch_ptr,
    input logic [               `BR_VA_W-1:0] fetch_start,
    input logic [              `BR_REL_W-1:0] fetch_end_rel,
    input logic                               fetch_present,
    input logic [               `BR_VA_W-1:0] fetch_uncovered,
    input logic                               fetch_adv,
    input logic                               dm_req_valid,
    input logic                               dm_req_ready,
    input logic                               dm_kill,
    input logic                               fb_push,
    input logic [                        3:0] fb_space,
    input logic [          `BR_FTQ_PTR_W-1:0] fb_ptr,
    input logic [            `BR_WADDR_W-1:0] fb_win,
    input logic                               fb_two,
    input logic                               fb_stream,
    input logic [               `BR_VA_W-1:0] fb_start,
    input logic [              `BR_REL_W-1:0] fb_end_rel,
    input logic                               fb_last,
    input logic                               fb_drop,
    input logic                               bypass_pending,
    input logic                               bypass_drop,
    input logic                               fb_bypass,
    input logic                               fb_shift,
    input logic                               bv_valid,
    input logic                               bv_drop,
    input logic                               p2_valid,
    input logic [          `BR_FTQ_PTR_W-1:0] p2_ptr,
    input logic [              `BR_REL_W-1:0] p2_end_rel,
    input logic                               p2_taken,
    input logic                               fb_brk,
    input logic [            `BR_SQSRC_W-1:0] sq_src,
    input logic                               d4_ready,
    input logic                               u4_ready,
    input logic                               u3_head_valid,
    input logic                               u3_ready,
    input logic [              `BR_LANES-1:0] u4_valid,
    input logic [                        1:0] u4_count,
    input logic [          `BR_FTQ_PTR_W-1:0] u4_head_ptr,
    input logic [               `BR_VA_W-1:0] u4_head_pc,
    input logic                               dec_write,
    input logic                               uoc_write,
    input logic [          `BR_FTQ_PTR_W-1:0] wr_head_ptr,
    input logic [               `BR_VA_W-1:0] wr_head_pc,
    input logic [                        3:0] wr_count,
    input logic [    `BR_LANES*`BR_UOP_W-1:0] wr_uop,
    input logic [     `BR_LANES*`BR_VA_W-1:0] wr_pc,
    input logic [`BR_LANES*`BR_FTQ_PTR_W-1:0] wr_ptr,
    input logic                               expect_done,
    input logic                               d4_head_valid,
    input logic                               u4_head_valid,
    input logic                               dec_open,
    input logic                               dec_select,
    input logic [          `BR_FTQ_PTR_W-1:0] expect_ptr,
    input logic [               `BR_VA_W-1:0] expect_pc
);

  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int PROGRESS_LIMIT = 512;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int WADDR_W = `BR_WADDR_W;

  function automatic bit older(input logic [PTR_W-1:0] a, input logic [PTR_W-1:0] b);
    if (a[PTR_W-1] == b[PTR_W-1]) return a[IDX_W-1:0] < b[IDX_W-1:0];
    return a[IDX_W-1:0] > b[IDX_W-1:0];
  endfunction

  function automatic int last_window(input logic [`BR_REL_W-1:0] end_rel);
    return (int'(end_rel) - 1) / 16;
  endfunction

  wire  req_fire = dm_req_valid && dm_req_ready;

  // One descriptor per request: in the same cycle, or in the next one for a
  // bypass read
  logic unpaired_reg;

  always_ff @(posedge clk) begin
    if (rst || dm_kill) unpaired_reg <= 1'b0;
    else unpaired_reg <= req_fire && !(fb_push && !unpaired_reg);
  end

  a_push_has_request :
  assert property (@(posedge clk) disable iff (rst) fb_push |-> req_fire || unpaired_reg)
  else br_sva_pkg::fail($sformatf("%m"));

  a_bypass_pushed :
  assert property (@(posedge clk) disable iff (rst) unpaired_reg && !dm_kill |-> fb_push)
  else br_sva_pkg::fail($sformatf("%m"));

  a_one_unpaired :
  assert property (@(posedge clk) disable iff (rst) unpaired_reg && req_fire |-> fb_push)
  else br_sva_pkg::fail($sformatf("%m"));

  a_unpaired_is_bypass :
  assert property (@(posedge clk) disable iff (rst) unpaired_reg == bypass_pending || dm_kill)
  else br_sva_pkg::fail($sformatf("%m"));

  a_space :
  assert property (@(posedge clk) disable iff (rst) fb_push && !unpaired_reg |-> fb_space != 4'd0)
  else br_sva_pkg::fail($sformatf("%m"));

  a_kill_quiet :
  assert property (@(posedge clk) disable iff (rst) dm_kill |-> !dm_req_valid && !fb_push)
  else br_sva_pkg::fail($sformatf("%m"));

  // A bypass read is never issued in a squash cycle, its descriptor comes
  // marked, and its verdict follows exactly one cycle later
  a_bypass_not_in_squash :
  assert property (@(posedge clk) disable iff (rst) unpaired_reg |-> !$past(sq_valid))
  else br_sva_pkg::fail($sformatf("%m"));

  a_bypass_marked :
  assert property (@(posedge clk) disable iff (rst) fb_push |-> fb_bypass == unpaired_reg)
  else br_sva_pkg::fail($sformatf("%m"));

  a_no_push_drop :
  assert property (@(posedge clk) disable iff (rst) fb_push |-> !fb_drop)
  else br_sva_pkg::fail($sformatf("%m"));

  a_verdict_follows :
  assert property (@(posedge clk) disable iff (rst) bv_valid == $past(fb_push && fb_bypass && !rst))
  else br_sva_pkg::fail($sformatf("%m"));

  // The block of a bypass read is enqueued at its pointer or not at all
  a_verdict_index :
  assert property (@(posedge clk) disable iff (rst) bv_valid && p2_valid |-> p2_ptr == $past(fb_ptr))
  else br_sva_pkg::fail($sformatf("%m"));


  a_last_advances :
  assert property (@(posedge clk) disable iff (rst) fb_push && !unpaired_reg && fb_last |-> fetch_adv)
  else br_sva_pkg::fail($sformatf("%m"));

  a_advance_names_block :
  assert property (@(posedge clk) disable iff (rst) fetch_adv |-> fetch_valid)
  else br_sva_pkg::fail($sformatf("%m"));

  // A squash without keep on a block's first instruction empties the block
  // and leaves its end at its start, also at the fetch pointer
  a_end_in_range :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid |-> fetch_end_rel >= {2'b00, fetch_start[4:1]} && fetch_end_rel <= 6'd34)
  else br_sva_pkg::fail($sformatf("%m"));

  a_backend_not_behind :
  assert property (@(posedge clk) disable iff (rst)
      sq_valid && sq_backend && fetch_valid |-> !older(
      fetch_ptr, sq_ptr
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  // Each block's windows once and in order, between squashes
  logic track_valid_reg;
  logic [PTR_W-1:0] track_ptr_reg;
  logic [WADDR_W-1:0] track_next_win_reg;
  logic [WADDR_W-1:0] track_start_win_reg;
  logic advanced_valid_reg;
  logic [PTR_W-1:0] advanced_ptr_reg;

  // A bypass read counts in its push cycle if the verdict will keep it: the
  // selector's own drop is known then, and the block must be enqueued in
  // that cycle
  wire enq_now = enq_valid && enq_ready && !sq_valid;
  wire bypass_kept = unpaired_reg && !bypass_drop && enq_now;
  wire real_push = fb_push && !fb_drop && (!unpaired_reg || bypass_kept);
  wire [PTR_W-1:0] advance_ptr = fetch_ptr;
  wire same_block = track_valid_reg && fb_ptr == track_ptr_reg;
  wire track_push;

  // A read of a block that a front-end squash keeps counts in the squash
  // cycle too
  wire push_survives = (!sq_valid || (!sq_backend && !older(
      sq_ptr, fb_ptr
  ))) && (!lm_valid || older(
      fb_ptr, lm_ptr
  ));

  assign track_push = real_push && (!(sq_valid || lm_valid) || push_survives);

  // A late miss sends the decoder back to its block, which is read again
  always_ff @(posedge clk) begin
    if (rst) begin
      track_valid_reg <= 1'b0;
      advanced_valid_reg <= 1'b0;
    end else if (sq_valid || lm_valid) begin
      // The tracked block survives a front-end squash at or after it
      track_valid_reg <= track_valid_reg && (!sq_valid || (!sq_backend && !older(
          sq_ptr, track_ptr_reg
      ))) && (!lm_valid || older(
          track_ptr_reg, lm_ptr
      ));
      advanced_valid_reg <= 1'b0;
      if (real_push && push_survives) begin
        track_valid_reg <= 1'b1;
        track_ptr_reg <= fb_ptr;
        track_start_win_reg <= fb_start[`BR_VA_W-1:5];
        track_next_win_reg <= fb_win + (fb_two ? 2 : 1);
      end
    end else begin
      if (real_push) begin
        track_valid_reg <= 1'b1;
        track_ptr_reg <= fb_ptr;
        track_start_win_reg <= fb_start[`BR_VA_W-1:5];
        track_next_win_reg <= fb_win + (fb_two ? 2 : 1);
      end
      if (fetch_adv) begin
        advanced_valid_reg <= 1'b1;
        advanced_ptr_reg   <= advance_ptr;
      end
    end

    // The track ends with its block's advance. Pointers repeat every two
    // queue lengths, and a stretch served from the micro-op cache can pass
    // that many blocks without a push.
    if (!rst && fetch_adv && advance_ptr == (track_push ? fb_ptr : track_ptr_reg))
      track_valid_reg <= 1'b0;
  end

  a_first_read_at_start :
  assert property (@(posedge clk) disable iff (rst)
      real_push && !same_block |-> fb_win == fb_start[`BR_VA_W-1:5])
  else br_sva_pkg::fail($sformatf("%m"));

  // The dispatch's frame shift covers one window only, so the decoder's
  // stream never starts past the block's second window
  a_stream_start_window :
  assert property (@(posedge clk) disable iff (rst)
      fb_push && !fb_bypass |-> (fb_start[`BR_VA_W-1:5] - fetch_start[`BR_VA_W-1:5] <= 43'd1) &&
      (fb_shift == (fb_start[`BR_VA_W-1:5] != fetch_start[`BR_VA_W-1:5])))
  else br_sva_pkg::fail($sformatf("%m"));

  a_windows_in_order :
  assert property (@(posedge clk) disable iff (rst)
      real_push && same_block && !unpaired_reg |-> fb_win == track_next_win_reg)
  else br_sva_pkg::fail($sformatf("%m"));

  a_window_in_block :
  assert property (@(posedge clk) disable iff (rst)
      real_push |-> fb_win - fb_start[`BR_VA_W-1:5] <= 43'(last_window(
      fb_end_rel
  )))
  else br_sva_pkg::fail($sformatf("%m"));

  a_block_once :
  assert property (@(posedge clk) disable iff (rst) real_push && advanced_valid_reg |-> older(
      advanced_ptr_reg, fb_ptr
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  a_advance_covers :
  assert property (@(posedge clk) disable iff (rst)
      fetch_adv && !unpaired_reg && track_valid_reg && track_ptr_reg == fetch_ptr && !(real_push && fb_last) |->
      track_next_win_reg - track_start_win_reg > 43'(last_window(
      fetch_end_rel
  )))
  else br_sva_pkg::fail($sformatf("%m"));

  // Source plan. A block continues the decoder's stretch when it does not
  // start a stream (the block before it had a break or a squash) and the
  // block before it had decoder work. Otherwise the decoder reads it from
  // its first uncovered PC, unless it is present or that PC lies past its
  // end. The reads of a block come in window order, each once, and a late
  // miss drops the reads of its block and every younger one.
  localparam int ENTRIES = 1 << IDX_W;

  function automatic logic [PTR_W-1:0] ptr_dec(input logic [PTR_W-1:0] a);
    if (a[IDX_W-1:0] == '0) return {~a[PTR_W-1], IDX_W'(`BR_FTQ_DEPTH - 1)};
    return a - 1'b1;
  endfunction

  // rel of a PC in the block's first two windows
  function automatic logic [`BR_REL_W-1:0] pc_rel(input logic [`BR_VA_W-1:0] start,
                                                  input logic [`BR_VA_W-1:0] pc);
    return {1'b0, pc[5:1] - {start[5], 4'b0000}};
  endfunction

  logic fresh_reg[ENTRIES];
  logic passed_decoded_reg[ENTRIES];
  logic read_any_reg[ENTRIES];
  logic [1:0] read_next_reg[ENTRIES];
  logic tail_break_reg;
  logic restart_reg;
  logic [PTR_W-1:0] restart_ptr_reg;
  logic [`BR_VA_W-1:0] restart_pc_reg;

  wire enq_fire = enq_valid && enq_ready && !sq_valid;
  wire [IDX_W-1:0] fetch_idx = fetch_ptr[IDX_W-1:0];
  wire miss_rewind = lm_valid && !older(fetch_ptr, lm_ptr);

  // Plan of the fetch block, with a probe result of this cycle
  wire fetch_probed = pr_valid && pr_ptr == fetch_ptr;
  wire fetch_known = older(
      fetch_ptr, probe_ptr
  ) || fetch_probed ||
      (fetch_idx == probe_ptr[IDX_W-1:0] && fetch_ptr[PTR_W-1] != probe_ptr[PTR_W-1]);
  wire fetch_is_present = fetch_probed ? pr_present : fetch_present;
  wire [`BR_VA_W-1:0] fetch_from_pc = fetch_probed ? pr_uncovered_pc : fetch_uncovered;
  wire [PTR_W-1:0] fetch_before = ptr_dec(fetch_ptr);
  wire [PTR_W-1:0] tail_before = ptr_dec(tail_ptr);
  wire fetch_cont = !fresh_reg[fetch_idx] && passed_decoded_reg[fetch_before[IDX_W-1:0]];
  wire fetch_decoded = fetch_cont || (!fetch_is_present && pc_rel(
      fetch_start, fetch_from_pc
  ) < fetch_end_rel);

  // Plan of the P1 block behind a bypass read
  wire tail_probed = pr_valid && pr_ptr == tail_ptr;
  wire tail_cont = !tail_break_reg && (fetch_valid ? fetch_decoded :
      passed_decoded_reg[tail_before[IDX_W-1:0]]);
  wire tail_decoded = 1'b1;

  // The block a read names
  wire plan_bypass = unpaired_reg;
  wire [IDX_W-1:0] plan_idx = fb_ptr[IDX_W-1:0];
  wire plan_cont = plan_bypass ? tail_cont : fetch_cont;
  // A later read of a block that a bypass read started needs no report
  wire plan_known = plan_cont || plan_bypass || fetch_known || read_any_reg[plan_idx];
  wire plan_decoded = plan_bypass ? tail_decoded : fetch_decoded;
  wire [`BR_VA_W-1:0] plan_start = plan_bypass ? enq_start : fetch_start;
  wire [`BR_VA_W-1:0] plan_from = (plan_cont || plan_bypass) ? plan_start : fetch_from_pc;
  wire [1:0] plan_first = plan_cont ? 2'd0 : 2'(pc_rel(plan_start, plan_from) >> 4);
  wire plan_any = !plan_bypass && read_any_reg[plan_idx];
  wire [1:0] plan_window = 2'(fb_win - plan_start[`BR_VA_W-1:5]);
  wire [2:0] plan_end = {1'b0, plan_window} + (fb_two ? 3'd2 : 3'd1);
  wire [1:0] plan_last = 2'(last_window(plan_bypass ? enq_end_rel : fetch_end_rel));

  // The fetch block is finished once its last decoder window is read
  wire fetch_done = !fetch_decoded || (read_any_reg[fetch_idx] &&
      read_next_reg[fetch_idx] > 2'(last_window(
      fetch_end_rel
  ))) || (real_push && !plan_bypass && plan_end > {1'b0, plan_last});
  wire fetch_moves = fetch_adv && fetch_valid && !miss_rewind && !(sq_valid && older(
      sq_ptr, fetch_ptr
  ));

  always_ff @(posedge clk) begin
    if (rst) begin
      tail_break_reg <= 1'b1;
      restart_reg <= 1'b0;
    end else begin
      if (enq_fire) begin
        fresh_reg[tail_ptr[IDX_W-1:0]] <= tail_break_reg;
        read_any_reg[tail_ptr[IDX_W-1:0]] <= 1'b0;
        tail_break_reg <= enq_taken;
      end
      if (sq_valid) tail_break_reg <= 1'b1;

      if (real_push) begin
        read_any_reg[plan_idx]  <= 1'b1;
        read_next_reg[plan_idx] <= plan_end[2] ? 2'd3 : plan_end[1:0];
      end
      if (lm_valid) begin
        for (int e = 0; e < ENTRIES; e++) begin
          logic [PTR_W-1:0] p;
          p = {(e < int'(lm_ptr[IDX_W-1:0])) ? ~lm_ptr[PTR_W-1] : lm_ptr[PTR_W-1], IDX_W'(e)};
          if (e < `BR_FTQ_DEPTH && !older(p, lm_ptr) && older(p, tail_ptr)) read_any_reg[e] <= 1'b0;
        end
      end

      if (fetch_moves) passed_decoded_reg[fetch_idx] <= fetch_decoded;

      if (miss_rewind) begin
        restart_reg <= 1'b1;
        restart_ptr_reg <= lm_ptr;
        restart_pc_reg <= lm_pc;
      end else if (sq_valid || real_push) begin
        restart_reg <= 1'b0;
      end
    end
  end

  // A new stream read by bypass is decoded from its start, so the probe
  // must report the block uncovered from there
  logic expect_valid_reg[ENTRIES];
  logic [`BR_VA_W-1:0] expect_from_reg[ENTRIES];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int e = 0; e < ENTRIES; e++) expect_valid_reg[e] <= 1'b0;
    end else begin
      if (pr_valid) expect_valid_reg[pr_ptr[IDX_W-1:0]] <= 1'b0;
      if (real_push && plan_bypass && !plan_cont) begin
        expect_valid_reg[plan_idx] <= 1'b1;
        expect_from_reg[plan_idx]  <= enq_start;
      end
      if (sq_valid || lm_valid) begin
        for (int e = 0; e < ENTRIES; e++) expect_valid_reg[e] <= 1'b0;
      end
    end
  end

  a_probe_agrees :
  assert property (@(posedge clk) disable iff (rst)
      pr_valid && expect_valid_reg[pr_ptr[IDX_W-1:0]] && !sq_valid && !lm_valid |->
      !pr_present && pr_uncovered_pc == expect_from_reg[pr_ptr[IDX_W-1:0]])
  else br_sva_pkg::fail($sformatf("%m"));

  // Only what the plan leaves to the decoder, from its first decoder
  // window, in order and once
  a_plan_decoder_only :
  assert property (@(posedge clk) disable iff (rst) real_push |-> plan_known && plan_decoded)
  else br_sva_pkg::fail($sformatf("%m"));

  a_plan_window :
  assert property (@(posedge clk) disable iff (rst)
      real_push |-> plan_window == (plan_any ? read_next_reg[plan_idx] : plan_first) &&
      plan_window <= plan_last)
  else br_sva_pkg::fail($sformatf("%m"));

  a_plan_first_read :
  assert property (@(posedge clk) disable iff (rst)
      real_push && !plan_any |-> fb_start == plan_from && fb_stream == !plan_cont)
  else br_sva_pkg::fail($sformatf("%m"));

  a_plan_advance :
  assert property (@(posedge clk) disable iff (rst) fetch_moves |-> fetch_done)
  else br_sva_pkg::fail($sformatf("%m"));

  // After a late miss the decoder starts again at the missing PC
  a_miss_restart :
  assert property (@(posedge clk) disable iff (rst)
      restart_reg && real_push |-> fb_ptr == restart_ptr_reg && fb_start == restart_pc_reg &&
      fb_stream)
  else br_sva_pkg::fail($sformatf("%m"));

  c_plan_partial :
  cover property (@(posedge clk) disable iff (rst)
      real_push && !plan_any && !plan_cont && plan_first == 2'd1);

  c_plan_restart :
  cover property (@(posedge clk) disable iff (rst) restart_reg && real_push);

  // Merge
  a_one_source :
  assert property (@(posedge clk) disable iff (rst) !(dec_write && uoc_write))
  else br_sva_pkg::fail($sformatf("%m"));

  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !d4_ready && !u4_ready)
  else br_sva_pkg::fail($sformatf("%m"));

  // Program order at the queue write: the next micro-op of the block, or a
  // younger block once the block is done
  a_expected_next :
  assert property (@(posedge clk) disable iff (rst)
      (dec_write || uoc_write) && !expect_done |->
      wr_head_ptr == expect_ptr && wr_head_pc == expect_pc)
  else br_sva_pkg::fail($sformatf("%m"));

  a_block_finished :
  assert property (@(posedge clk) disable iff (rst)
      (dec_write || uoc_write) && expect_done |-> older(
      expect_ptr, wr_head_ptr
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  // A write may move to a younger block only once the older one is written
  // up to its end, from our own copy of the block ends. The end is taken at
  // the write because the entry can commit and be reused before the next
  // write, and a squash skips one check because its cut moves the end.
  logic [`BR_VA_W-1:0] end_pc_reg[1 << IDX_W];
  logic [`BR_VA_W-1:0] start_base_reg[1 << IDX_W];
  logic written_valid_reg;
  logic [PTR_W-1:0] written_ptr_reg;
  logic [`BR_VA_W-1:0] written_end_reg;
  logic [`BR_VA_W-1:0] written_block_end_reg;
  logic written_whole_reg;
  logic written_fused_reg;

  function automatic logic [`BR_VA_W-1:0] window_base(input logic [`BR_VA_W-1:0] pc);
    return {pc[`BR_VA_W-1:5], 5'b00000};
  endfunction

  function automatic logic [`BR_VA_W-1:0] insn_end(input logic [`BR_VA_W-1:0] pc,
                                                   input logic [`BR_UOP_W-1:0] uop);
    logic [`BR_VA_W-1:0] bytes;
    bytes = uop[`BR_UOP_RVC] ? 2 : 4;
    if (uop[`BR_UOP_KIND] == `BR_KIND_FUSED) bytes = bytes + (uop[`BR_UOP_BRVC] ? 2 : 4);
    return pc + bytes;
  endfunction

  wire [3:0] last_lane = wr_count - 4'd1;
  wire [`BR_UOP_W-1:0] last_uop = wr_uop[last_lane*`BR_UOP_W+:`BR_UOP_W];
  wire [`BR_VA_W-1:0] last_pc = wr_pc[last_lane*`BR_VA_W+:`BR_VA_W];
  wire [PTR_W-1:0] last_ptr = wr_ptr[last_lane*PTR_W+:PTR_W];
  wire any_write = dec_write || uoc_write;

  wire [`BR_REL_W:0] sq_end_rel = {1'b0, sq_rel} + {{`BR_REL_W{1'b0}}, sq_keep};

  always_ff @(posedge clk) begin
    if (enq_valid && enq_ready) begin
      start_base_reg[tail_ptr[IDX_W-1:0]] <= window_base(enq_start);
      end_pc_reg[tail_ptr[IDX_W-1:0]] <= window_base(enq_start) + (`BR_VA_W'(enq_end_rel) << 1);
    end
    if (sq_valid && !sq_backend)
      end_pc_reg[sq_ptr[IDX_W-1:0]] <= start_base_reg[sq_ptr[IDX_W-1:0]] +
          (`BR_VA_W'(sq_end_rel) << 1);
  end

  always_ff @(posedge clk) begin
    if (rst || sq_valid) begin
      written_valid_reg <= 1'b0;
    end else if (any_write) begin
      written_valid_reg <= 1'b1;
      written_ptr_reg <= last_ptr;
      written_end_reg <= insn_end(last_pc, last_uop);
      written_block_end_reg <= end_pc_reg[last_ptr[IDX_W-1:0]];
      written_whole_reg <= last_uop[`BR_UOP_LAST] || last_uop[`BR_UOP_KIND] == `BR_KIND_EXC;
      written_fused_reg <= last_uop[`BR_UOP_KIND] == `BR_KIND_FUSED;
    end
  end

  wire moves_on = any_write && written_valid_reg && older(written_ptr_reg, wr_head_ptr);

  a_block_end_reached :
  assert property (@(posedge clk) disable iff (rst)
      moves_on |-> written_whole_reg && written_end_reg >= written_block_end_reg)
  else br_sva_pkg::fail($sformatf("%m"));

  c_block_end_after_pair :
  cover property (@(posedge clk) disable iff (rst) moves_on && written_fused_reg);

  // While the cache path has served nothing since reset (the cache is off or
  // cold), the decoder head is always the next micro-op, so a mismatch here
  // is a stall that never clears. Otherwise the woken decoder may wait for
  // lines that U4 has not offered yet. After a write that may cover two or
  // three blocks the merge counts them for a cycle, so the take may come one
  // cycle late, unless a squash closes the merge in that cycle.
  logic cache_used_reg;

  always_ff @(posedge clk) begin
    if (rst) cache_used_reg <= 1'b0;
    else if (u3_head_valid || lm_valid) cache_used_reg <= 1'b1;
  end

  a_lone_decoder_next :
  assert property (@(posedge clk) disable iff (rst)
      !cache_used_reg && !u3_head_valid && d4_head_valid && !u4_head_valid && dec_open |->
      ##[0:1] (dec_select || !dec_open))
  else br_sva_pkg::fail($sformatf("%m"));

  // D3 and D4 apply a squash one cycle after the bus, so in that cycle
  // neither source may reach the queue: U4 is empty after a back-end squash
  // and cut after a front-end one, and D4 is held
  a_no_write_after_squash :
  assert property (@(posedge clk) disable iff (rst) $past(sq_valid) |-> !dec_write && !uoc_write)
  else br_sva_pkg::fail($sformatf("%m"));

  a_write_order :
  assert property (@(posedge clk) disable iff (rst) (dec_write || uoc_write) |-> !older(
      wr_head_ptr, expect_ptr
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  // U4 line registers. Their ready to U3 is a flop and their lanes fill
  // from lane 0, also after a cut.
  a_u4_count :
  assert property (@(posedge clk) disable iff (rst) u4_count <= 2'd2)
  else br_sva_pkg::fail($sformatf("%m"));

  a_u4_ready_from_count :
  assert property (@(posedge clk) u3_ready == (!rst && u4_count != 2'd2))
  else br_sva_pkg::fail($sformatf("%m"));

  a_u4_lanes_from_zero :
  assert property (@(posedge clk) disable iff (rst)
      (u4_valid & ~(u4_valid << 1) & ~`BR_LANES'(1)) == '0)
  else br_sva_pkg::fail($sformatf("%m"));

  a_u4_empty_after_backend :
  assert property (@(posedge clk) disable iff (rst) $past(
      sq_valid && sq_backend
  ) |-> u4_count == '0)
  else br_sva_pkg::fail($sformatf("%m"));

  a_u4_no_write_from_empty :
  assert property (@(posedge clk) disable iff (rst) uoc_write |-> u4_valid[0] && u4_count != '0)
  else br_sva_pkg::fail($sformatf("%m"));

  c_u4_full :
  cover property (@(posedge clk) disable iff (rst) u4_count == 2'd2 && u3_head_valid);

  c_bypass :
  cover property (@(posedge clk) disable iff (rst) bv_valid && !bv_drop && p2_valid);

  c_drop :
  cover property (@(posedge clk) disable iff (rst) bv_valid && (bv_drop || !p2_valid));

  // The verdict changes the micro-BTB's end or break of a kept read
  c_bypass_end_changed :
  cover property (@(posedge clk) disable iff (rst) bv_valid && !bv_drop && p2_valid && (p2_end_rel != $past(
      fb_end_rel
  ) || p2_taken != $past(
      fb_brk
  )));

  // A bypass read of the first block behind an override
  c_bypass_after_override :
  cover property (@(posedge clk) disable iff (rst) $past(
      sq_valid && sq_src == `BR_SQSRC_OVERRIDE
  ) && dm_req_valid && dm_req_ready && !fetch_valid);

  c_skip :
  cover property (@(posedge clk) disable iff (rst) fetch_adv && !fb_push);

  // Redirect to first queue write, counted from the redirect cycle
  int since_squash = -1;
  int latency_min = 0;
  int latency_five = 0;
  int latency_count = 0;
  always @(posedge clk) begin
    if (rst) begin
      since_squash <= -1;
    end else if (sq_valid && sq_backend) begin
      since_squash <= 0;
    end else if (since_squash >= 0) begin
      if (dec_write || uoc_write) begin
        latency_count++;
        if (latency_min == 0 || since_squash + 1 < latency_min) latency_min = since_squash + 1;
        if (since_squash + 1 == 5) latency_five++;
        since_squash <= -1;
      end else begin
        since_squash <= since_squash + 1;
      end
    end
  end

  // Progress: after a back-end redirect the queue is written again within
  // PROGRESS_LIMIT cycles unless another redirect comes first. The limit
  // covers an L2 miss, a walk and the decoder, and assumes memory answers.
  a_redirect_progress :
  assert property (@(posedge clk) disable iff (rst) since_squash < PROGRESS_LIMIT)
  else br_sva_pkg::fail($sformatf("%m"));

  // Twin of the cache-path delivery proof: after a back-end redirect, a line
  // that U3 hands to an empty U4 before anything is written, and whose head
  // is the expected micro-op, is written in the next cycle unless a squash
  // comes between. U4 adds exactly one cycle.
  a_u4_first_line_next :
  assert property (@(posedge clk) disable iff (rst)
      since_squash >= 0 && u3_head_valid && u3_ready && u4_count == '0 && !sq_valid ##1
      !sq_valid && !expect_done && u4_head_ptr == expect_ptr &&
      u4_head_pc == expect_pc |-> uoc_write)
  else br_sva_pkg::fail($sformatf("%m"));

  // Switch gap: after a redirect whose first micro-ops came from the cache
  // path for at least six cycles, the empty write cycles before the first
  // decoder write. Switches whose line also missed the instruction cache
  // are counted too, so the share is a lower bound.
  localparam int SWITCH_MIN_RUN = 6;
  int uoc_run = -1;
  int switch_gap = 0;
  int switch_count = 0;
  int switch_fast = 0;
  always @(posedge clk) begin
    if (rst || (sq_valid && sq_backend)) begin
      uoc_run <= 0;
      switch_gap <= 0;
    end else if (uoc_run >= 0) begin
      if (uoc_write) begin
        uoc_run <= uoc_run + 1 + switch_gap;
        switch_gap <= 0;
      end else if (dec_write) begin
        if (uoc_run >= SWITCH_MIN_RUN) begin
          switch_count++;
          if (switch_gap <= 1) switch_fast++;
        end
        uoc_run <= -1;
      end else if (uoc_run > 0) begin
        switch_gap <= switch_gap + 1;
      end
    end
  end

  final begin
    if (switch_count > 0)
      $display(
          "cache-to-decoder switches after a redirect: %0d, %0d with at most one empty cycle",
          switch_count,
          switch_fast
      );
    if (latency_count > 0)
      $display(
          "redirect to queue write: %0d redirects, fastest %0d cycles, %0d in 5 cycles",
          latency_count,
          latency_min,
          latency_five
      );
  end

endmodule
