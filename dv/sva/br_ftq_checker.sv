// Bound checker for the fetch target queue
`include "br_defs.vh"

module br_ftq_checker #(
    parameter DEPTH = `BR_FTQ_DEPTH
) (
    input logic clk,
    input logic rst,

    input logic                     enq_valid,
    input logic                     enq_ready,
    input logic                     enq_room,
    input logic [`BR_FTQ_PTR_W-1:0] tail_ptr,

    input logic                     s_redirect_valid,
    input logic [`BR_FTQ_IDX_W-1:0] s_redirect_ftq,
    input logic [    `BR_OFF_W-1:0] s_redirect_offset,
    input logic                     s_redirect_keep,
    input logic                     pd_valid,
    input logic [`BR_FTQ_PTR_W-1:0] pd_ptr,
    input logic [    `BR_REL_W-1:0] pd_rel,
    input logic                     tage_ov_valid,
    input logic [`BR_FTQ_PTR_W-1:0] tage_ov_ptr,
    input logic                     ind_ov_valid,
    input logic [`BR_FTQ_PTR_W-1:0] ind_ov_ptr,

    input logic                     sq_valid,
    input logic [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input logic [    `BR_REL_W-1:0] sq_rel,
    input logic                     sq_backend,
    input logic [  `BR_SQSRC_W-1:0] sq_src,

    input logic                     fetch_valid,
    input logic [`BR_FTQ_PTR_W-1:0] fetch_ptr,
    input logic                     fetch_adv,
    input logic [`BR_FTQ_PTR_W-1:0] final_ptr,

    input logic                     s_commit_valid,
    input logic [`BR_FTQ_IDX_W-1:0] s_commit_ftq,
    input logic                     tr_valid,
    input logic [`BR_FTQ_PTR_W-1:0] commit_ptr,
    input logic [`BR_FTQ_IDX_W-1:0] count,

    input logic [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input logic [`BR_FTQ_PTR_W-1:0] prefetch_ptr,
    input logic                     probe_adv,
    input logic                     prefetch_adv,
    input logic                     prefetch_rewind,
    input logic [`BR_FTQ_PTR_W-1:0] prefetch_rewind_ptr,
    input logic                     lm_valid,
    input logic [`BR_FTQ_PTR_W-1:0] lm_ptr,
    input logic                     pr_valid,
    input logic [`BR_FTQ_PTR_W-1:0] pr_ptr,

    // Read port words and the stored entries behind them
    input logic [     `BR_VA_W-1:0] fetch_start,
    input logic [    `BR_REL_W-1:0] fetch_end_rel,
    input logic [     `BR_VA_W-1:0] probe_start,
    input logic [    `BR_REL_W-1:0] probe_end_rel,
    input logic [     `BR_VA_W-1:0] probe_ahead_start,
    input logic [    `BR_REL_W-1:0] probe_ahead_end_rel,
    input logic [     `BR_VA_W-1:0] prefetch_start,
    input logic [    `BR_REL_W-1:0] prefetch_end_rel,
    input logic                     prefetch_present,
    input logic [     `BR_VA_W-1:0] prefetch_uncovered,
    input logic [   DEPTH*`BR_VA_W-1:0] start_flat,
    input logic [  DEPTH*`BR_REL_W-1:0] end_rel_flat,
    input logic [            DEPTH-1:0] present_flat,
    input logic [DEPTH*`BR_FAULT_W-1:0] fault_flat,
    input logic [   DEPTH*`BR_VA_W-1:0] uncovered_flat,

    // Micro-ops taken by the back end and the return address they give
    input logic [              `BR_LANES-1:0] uop_valid,
    input logic                               uop_ready,
    input logic [    `BR_LANES*`BR_UOP_W-1:0] uop_data,
    input logic [`BR_LANES*`BR_FTQ_IDX_W-1:0] uop_ftq,
    input logic [     `BR_LANES*`BR_VA_W-1:0] uop_pc,
    input logic                               ret_marked_reg,
    input logic [          $clog2(DEPTH)-1:0] ret_sel_reg,
    input logic [               `BR_VA_W-1:0] sq_ret_pc,

    // Occupancy flops that the squash select and the enqueue use
    input logic             full_reg,
    input logic [DEPTH-1:0] live_reg,
    input logic [DEPTH-1:0] wrap_reg
);

  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;

  // Set by a testbench that drives a redirect and a commit of one index, or a
  // stale predecode or probe result, on purpose. The first case is still
  // counted.
  bit allow_same_index = 1'b0;
  bit allow_stale_requests = 1'b0;
  // Set by a testbench that sends a redirect younger than a held predecode
  // correction on purpose
  bit allow_young_redirect = 1'b0;
  int same_index_count;
  int commit_skip_count;

  function automatic logic [PTR_W-1:0] ptr_of(input int seq);
    ptr_of = {1'(((seq / DEPTH) % 2)), IDX_W'(seq % DEPTH)};
  endfunction

  // Shadow queue in sequence numbers (the n-th block written since reset,
  // rolled back on a squash), so every pointer can be checked against a
  // model that never wraps
  int head_seq;
  int tail_seq;
  int fetch_seq;
  int probe_seq;
  int prefetch_seq;
  int final_seq;
  bit p2_valid;
  int p2_seq;
  bit p3_valid;
  int p3_seq;
  bit delivered[DEPTH];
  bit not_branch[DEPTH];
  // Blocks that will never commit, because the back end holds none of
  // their micro-ops
  bit emptied[DEPTH];

  // Micro-ops taken by the back end: the beat of the last cycle, and per
  // entry whether one was taken and the rel of the first
  localparam int LANES = `BR_LANES;
  logic [LANES-1:0] beat_taken;
  logic [IDX_W-1:0] beat_idx[LANES];
  logic [`BR_OFF_W-1:0] beat_offset[LANES];
  bit seen[DEPTH];
  logic [`BR_OFF_W-1:0] first_rel[DEPTH];

  // Registered correction, as the queue holds it
  bit pd_held;
  int pd_held_seq;
  logic [`BR_REL_W-1:0] pd_held_rel;

  // Sequence number of the entry with index idx counted from the head. The
  // helpers take every state as an argument, because an assertion samples
  // its signals but not what a function reads on its own.
  function automatic int seq_of_idx(input int idx, input int head);
    seq_of_idx = head + ((idx - (head % DEPTH) + DEPTH) % DEPTH);
  endfunction

  function automatic bit ptr_live(input logic [PTR_W-1:0] p, input int head, input int tail);
    int seq;
    seq = seq_of_idx(int'(p[IDX_W-1:0]), head);
    ptr_live = (p[IDX_W-1:0] < DEPTH) && (ptr_of(seq) == p) && (seq < tail);
  endfunction

  // Position of a pointer counted from the commit pointer
  function automatic int pos(input logic [PTR_W-1:0] p, input logic [PTR_W-1:0] base);
    if (p[PTR_W-1] == base[PTR_W-1]) pos = int'(p[IDX_W-1:0]) - int'(base[IDX_W-1:0]);
    else pos = int'(p[IDX_W-1:0]) + DEPTH - int'(base[IDX_W-1:0]);
  endfunction

  // Shadow update, same order as the queue: squash, steps, commit
  bit same_index;
  bit squash_now;
  bit enq_now;
  bit commit_now;
  bit fetch_step_now;
  int keep_end;
  int commit_seq_now;

  bit sq_live_now;
  int sq_seq_now;
  bit drop_now;
  bit sq_empties;
  bit beat_hit[DEPTH];
  logic [`BR_OFF_W-1:0] beat_rel[DEPTH];
  bit beat_last_live;
  int beat_last_seq;
  bit pd_port_live;
  int pd_port_seq;
  bit pd_cut;

  // A correction named in the extra window squashes at the second
  // window's last halfword
  wire [`BR_REL_W-1:0] pd_rel_eff = pd_rel[`BR_REL_W-1] ? `BR_REL_W'(31) : pd_rel;

  always_comb begin
    enq_now = enq_valid && enq_ready && !sq_valid && !rst;
    sq_live_now = ptr_live(sq_ptr, head_seq, tail_seq);
    sq_seq_now = seq_of_idx(int'(sq_ptr[IDX_W-1:0]), head_seq);
    squash_now = sq_valid && !rst;
    keep_end = tail_seq;
    if (squash_now) keep_end = sq_live_now ? sq_seq_now + 1 : head_seq;
    commit_seq_now = seq_of_idx(int'(s_commit_ftq), head_seq);
    commit_now = s_commit_valid && !rst && (s_commit_ftq < DEPTH) &&
        (commit_seq_now < (squash_now ? keep_end : tail_seq));
    fetch_step_now = fetch_adv && ((fetch_seq < tail_seq) || enq_now);

    // A redirect without keep empties its block unless a micro-op of the
    // block older than the named one was taken
    sq_empties = sq_backend && !s_redirect_keep &&
        !(seen[sq_seq_now%DEPTH] && ({1'b0, first_rel[sq_seq_now%DEPTH]} < sq_rel));

    // Entries hit by last cycle's beat, with the rel of the oldest lane
    // for each, and the youngest block of the beat
    for (int entry = 0; entry < DEPTH; entry++) begin
      beat_hit[entry] = 1'b0;
      beat_rel[entry] = '0;
    end
    beat_last_live = 1'b0;
    beat_last_seq = 0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (beat_taken[lane] && (beat_idx[lane] < DEPTH)) begin
        beat_hit[beat_idx[lane]] = 1'b1;
        beat_rel[beat_idx[lane]] = beat_offset[lane] -
            {start_flat[int'(beat_idx[lane])*`BR_VA_W+5], 4'b0000};
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_taken[lane]) begin
        beat_last_seq = seq_of_idx(int'(beat_idx[lane]), head_seq);
        beat_last_live = (beat_idx[lane] < DEPTH) && (beat_last_seq < tail_seq);
      end
    end

    // An emptied oldest block retires on its own in a quiet cycle once
    // every walker has passed it
    drop_now = !rst && !squash_now && !commit_now && (head_seq < tail_seq) &&
        emptied[head_seq%DEPTH] && (fetch_seq > head_seq) && (probe_seq > head_seq) &&
        (prefetch_seq > head_seq) && !lm_valid && !prefetch_rewind;

    // A correction on the port is held for a cycle unless this cycle's
    // squash removes its instruction
    pd_port_live = pd_valid && !rst && ptr_live(pd_ptr, head_seq, tail_seq);
    pd_port_seq = seq_of_idx(int'(pd_ptr[IDX_W-1:0]), head_seq);
    pd_cut = squash_now && ((pd_port_seq >= keep_end) ||
        ((pd_port_seq == sq_seq_now) && (sq_src != `BR_SQSRC_OVERRIDE) && (sq_rel <= pd_rel_eff)));
  end

  function automatic int walk(input int seq, input bit adv, input bit enq, input bit squash,
                              input int keep, input int head);
    int next;
    next = seq;
    if (adv && ((seq < tail_seq) || enq)) next = seq + 1;
    if (squash && (next > keep)) next = keep;
    if (next < head) next = head;
    walk = next;
  endfunction

  // The prefetch pointer also moves back to a live block it has passed
  function automatic int walk_back(input int seq, input bit adv, input bit enq, input bit back,
                                   input logic [PTR_W-1:0] back_ptr, input bit squash,
                                   input int keep, input int head);
    int next;
    int back_seq;
    next = seq;
    if (adv && ((seq < tail_seq) || enq)) next = seq + 1;
    back_seq = seq_of_idx(int'(back_ptr[IDX_W-1:0]), head_seq);
    if (back && ptr_live(back_ptr, head_seq, tail_seq) && (back_seq < next)) next = back_seq;
    if (squash && (next > keep)) next = keep;
    if (next < head) next = head;
    walk_back = next;
  endfunction

  always_ff @(posedge clk) begin
    int head_next;
    int final_next;
    if (rst) begin
      head_seq <= 0;
      tail_seq <= 0;
      fetch_seq <= 0;
      probe_seq <= 0;
      prefetch_seq <= 0;
      final_seq <= 0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      same_index_count <= 0;
      commit_skip_count <= 0;
      pd_held <= 1'b0;
      beat_taken <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        delivered[i] <= 1'b0;
        seen[i] <= 1'b0;
      end
    end else begin
      beat_taken <= uop_valid & {LANES{uop_ready}};
      for (int lane = 0; lane < LANES; lane++) begin
        beat_idx[lane] <= uop_ftq[lane*IDX_W+:IDX_W];
        beat_offset[lane] <= uop_pc[lane*`BR_VA_W+1+:`BR_OFF_W];
      end

      // A held correction older than a redirect is kept for the next cycle
      pd_held <= pd_retain || (pd_port_live && !pd_cut && pd_port_first);
      if (pd_port_live && !pd_cut && pd_port_first) begin
        pd_held_seq <= pd_port_seq;
        pd_held_rel <= pd_rel_eff;
      end

      // Not-a-branch marks: set by a correction, cleared by a new block or a
      // back-end rewrite
      if (enq_now) not_branch[tail_seq%DEPTH] <= 1'b0;
      if (squash_now && sq_live_now) begin
        if (sq_src == `BR_SQSRC_PREDECODE) not_branch[sq_seq_now%DEPTH] <= 1'b1;
        else if (sq_src == `BR_SQSRC_BACKEND) not_branch[sq_seq_now%DEPTH] <= 1'b0;
      end

      // Delivery is in order, so a block older than one with a taken
      // micro-op that had none taken itself never gets one
      for (int seq = head_seq; seq < tail_seq; seq++)
        if (beat_last_live && (seq < beat_last_seq) && !seen[seq%DEPTH] && !beat_hit[seq%DEPTH])
          emptied[seq%DEPTH] <= 1'b1;
      if (enq_now) emptied[tail_seq%DEPTH] <= 1'b0;
      if (squash_now && sq_live_now && sq_backend) emptied[sq_seq_now%DEPTH] <= sq_empties;

      for (int entry = 0; entry < DEPTH; entry++)
        if (beat_hit[entry] && !seen[entry]) begin
          seen[entry] <= 1'b1;
          first_rel[entry] <= beat_rel[entry];
        end
      if (enq_now) seen[tail_seq%DEPTH] <= 1'b0;

      if (commit_now) head_next = commit_seq_now + 1;
      else if (drop_now) head_next = head_seq + 1;
      else head_next = head_seq;
      if (squash_now) tail_seq <= keep_end;
      else if (enq_now) tail_seq <= tail_seq + 1;
      head_seq <= head_next;
      fetch_seq <= walk_back(fetch_seq, fetch_adv, enq_now, lm_valid && !rst, lm_ptr, squash_now,
                             keep_end, head_next);
      probe_seq <= walk(probe_seq, probe_adv, enq_now, squash_now, keep_end, head_next);
      prefetch_seq <= walk_back(prefetch_seq, prefetch_adv, enq_now, prefetch_rewind && !rst,
                                prefetch_rewind_ptr, squash_now, keep_end, head_next);

      // P3 stand-in
      final_next = final_seq;
      if (p3_valid && !(squash_now && (p3_seq >= keep_end))) final_next = p3_seq + 1;
      if (squash_now && (final_next > keep_end)) final_next = keep_end;
      if (final_next < head_next) final_next = head_next;
      final_seq <= final_next;
      p2_valid <= enq_now;
      p2_seq <= tail_seq;
      p3_valid <= p2_valid && !(squash_now && (p2_seq >= keep_end));
      p3_seq <= p2_seq;

      // Delivery marks: set when the fetch pointer steps over a block
      if (enq_now) delivered[tail_seq%DEPTH] <= 1'b0;
      if (fetch_step_now) delivered[fetch_seq%DEPTH] <= 1'b1;
      // A late miss takes the fetch pointer back over blocks it had passed
      if (lm_valid && ptr_live(lm_ptr, head_seq, tail_seq))
        for (int k = 0; k < DEPTH; k++)
          if ((seq_of_idx(int'(lm_ptr[IDX_W-1:0]), head_seq) + k <= fetch_seq) &&
              (seq_of_idx(int'(lm_ptr[IDX_W-1:0]), head_seq) + k < tail_seq))
            delivered[(seq_of_idx(int'(lm_ptr[IDX_W-1:0]), head_seq)+k)%DEPTH] <= 1'b0;

      if (commit_now && (commit_seq_now != head_seq)) commit_skip_count <= commit_skip_count + 1;
      if (same_index) same_index_count <= same_index_count + 1;
    end
  end


  // The override the queue must take: br_tage's when valid, otherwise
  // br_ind's. It is formed here from the two ports, not read from the queue,
  // so that a wrong select fails a_override_source.
  logic ov_valid;
  logic [PTR_W-1:0] ov_ptr;

  assign ov_valid = tage_ov_valid || ind_ov_valid;
  assign ov_ptr = tage_ov_valid ? tage_ov_ptr : ind_ov_ptr;

  // Derived values, sampled by the assertions below
  int pos_tail;
  int pos_fetch;
  int pos_probe;
  int pos_prefetch;
  int pos_final;
  bit sq_live;
  int sq_seq;
  bit pd_live;
  bit ov_live;
  int ov_seq;
  bit pr_live;
  bit redirect_live;
  bit split_ok;
  bit fetch_delivered;
  bit previous_delivered;
  int port_commit_seq;
  int redirect_seq;
  bit pd_held_live;
  bit sq_at_or_before_pd;
  bit redirect_before_pd;
  bit pd_retain;
  bit pd_port_first;
  bit sq_not_branch;

  always_comb begin
    pos_tail = pos(tail_ptr, commit_ptr);
    pos_fetch = pos(fetch_ptr, commit_ptr);
    pos_probe = pos(probe_ptr, commit_ptr);
    pos_prefetch = pos(prefetch_ptr, commit_ptr);
    pos_final = pos(final_ptr, commit_ptr);
    sq_live = ptr_live(sq_ptr, head_seq, tail_seq);
    sq_seq = seq_of_idx(int'(sq_ptr[IDX_W-1:0]), head_seq);
    pd_live = ptr_live(pd_ptr, head_seq, tail_seq);
    ov_live = ptr_live(ov_ptr, head_seq, tail_seq);
    ov_seq = seq_of_idx(int'(ov_ptr[IDX_W-1:0]), head_seq);
    pr_live = ptr_live(pr_ptr, head_seq, tail_seq) || (enq_now && (pr_ptr == tail_ptr));
    redirect_live = (s_redirect_ftq < DEPTH) &&
        (seq_of_idx(int'(s_redirect_ftq), head_seq) < tail_seq);
    same_index = s_redirect_valid && s_commit_valid && (s_redirect_ftq == s_commit_ftq);
    port_commit_seq = seq_of_idx(int'(s_commit_ftq), head_seq);
    redirect_seq = seq_of_idx(int'(s_redirect_ftq), head_seq);
    pd_held_live = pd_held && (pd_held_seq >= head_seq) && (pd_held_seq < tail_seq);
    sq_at_or_before_pd = !sq_live || (sq_seq < pd_held_seq) ||
        ((sq_seq == pd_held_seq) && (sq_src != `BR_SQSRC_OVERRIDE) && (sq_rel <= pd_held_rel));
    redirect_before_pd = !redirect_live || (redirect_seq <= pd_held_seq);
    pd_retain = sq_valid && sq_backend && sq_live && pd_held_live &&
        ((pd_held_seq < sq_seq) || ((pd_held_seq == sq_seq) && (pd_held_rel < sq_rel)));
    pd_port_first = !pd_retain || (pd_port_seq < pd_held_seq) ||
        ((pd_port_seq == pd_held_seq) && (pd_rel_eff < pd_held_rel));
    sq_not_branch = not_branch[sq_ptr[IDX_W-1:0]%DEPTH];
    split_ok = 1'b1;
    for (int seq = head_seq; seq < tail_seq; seq++)
    if (delivered[seq%DEPTH] != (seq < fetch_seq)) split_ok = 1'b0;
    fetch_delivered = delivered[fetch_ptr[IDX_W-1:0]%DEPTH];
    previous_delivered = delivered[(int'(fetch_ptr[IDX_W-1:0])+DEPTH-1)%DEPTH];
  end

  // Occupancy and pointer order
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH)
  else br_sva_pkg::fail($sformatf("%m"));
  // The predictor reads P0 on enq_room, so a block it makes must find room
  a_room_exact :
  assert property (@(posedge clk) disable iff (rst) enq_room == (int'(count) <= DEPTH - 2))
  else br_sva_pkg::fail($sformatf("%m"), "enq_room does not match the count");
  a_room_ahead :
  assert property (@(posedge clk) disable iff (rst) enq_room |=> enq_ready)
  else br_sva_pkg::fail($sformatf("%m"), "queue full after enq_room");
  a_count_tail :
  assert property (@(posedge clk) disable iff (rst) pos_tail == int'(count))
  else br_sva_pkg::fail($sformatf("%m"));
  a_fetch_order :
  assert property (@(posedge clk) disable iff (rst) pos_fetch >= 0 && pos_fetch <= int'(count))
  else br_sva_pkg::fail($sformatf("%m"));
  a_probe_order :
  assert property (@(posedge clk) disable iff (rst) pos_probe >= 0 && pos_probe <= int'(count))
  else br_sva_pkg::fail($sformatf("%m"));
  a_prefetch_order :
  assert property (@(posedge clk) disable iff (rst)
      pos_prefetch >= 0 && pos_prefetch <= int'(count))
  else br_sva_pkg::fail($sformatf("%m"));
  a_final_order :
  assert property (@(posedge clk) disable iff (rst) pos_final >= 0 && pos_final <= int'(count))
  else br_sva_pkg::fail($sformatf("%m"));
  a_fetch_valid :
  assert property (@(posedge clk) disable iff (rst) fetch_valid == (fetch_ptr != tail_ptr))
  else br_sva_pkg::fail($sformatf("%m"));
  // enq_ready and fetch_valid have no reset gate. From the second reset
  // cycle on the queue is empty, so enq_ready is high, and the enqueue
  // itself keeps the reset.
  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> enq_ready && !fetch_valid)
  else br_sva_pkg::fail($sformatf("%m"), "queue not empty after the first reset cycle");

  // Every pointer matches the shadow queue
  a_tail_shadow :
  assert property (@(posedge clk) disable iff (rst) tail_ptr == ptr_of(tail_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  // The full flag, and the liveness and wrap bit of every entry, follow
  // the shadow queue
  function automatic bit entries_follow(input logic [DEPTH-1:0] live, input logic [DEPTH-1:0] wrap,
                                        input int head, input int tail);
    int seq;
    entries_follow = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      seq = seq_of_idx(i, head);
      if (live[i] != (seq < tail)) entries_follow = 1'b0;
      if ((seq < tail) && (ptr_of(seq) != {wrap[i], IDX_W'(i)})) entries_follow = 1'b0;
    end
  endfunction

  a_full_shadow :
  assert property (@(posedge clk) disable iff (rst) full_reg == (tail_seq - head_seq == DEPTH))
  else br_sva_pkg::fail($sformatf("%m"));
  a_live_shadow :
  assert property (@(posedge clk) disable iff (rst)
      entries_follow(live_reg, wrap_reg, head_seq, tail_seq))
  else br_sva_pkg::fail($sformatf("%m"));

  a_commit_shadow :
  assert property (@(posedge clk) disable iff (rst) commit_ptr == ptr_of(head_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  a_fetch_shadow :
  assert property (@(posedge clk) disable iff (rst) fetch_ptr == ptr_of(fetch_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  a_probe_shadow :
  assert property (@(posedge clk) disable iff (rst) probe_ptr == ptr_of(probe_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  a_prefetch_shadow :
  assert property (@(posedge clk) disable iff (rst) prefetch_ptr == ptr_of(prefetch_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  a_final_shadow :
  assert property (@(posedge clk) disable iff (rst) final_ptr == ptr_of(final_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  a_count_shadow :
  assert property (@(posedge clk) disable iff (rst) int'(count) == tail_seq - head_seq)
  else br_sva_pkg::fail($sformatf("%m"));

  // Enqueue handshake
  a_no_enq_full :
  assert property (@(posedge clk) disable iff (rst) (count == DEPTH) |-> !enq_ready)
  else br_sva_pkg::fail($sformatf("%m"));
  a_ready_free :
  assert property (@(posedge clk) disable iff (rst) (!rst && count < DEPTH) |-> enq_ready)
  else br_sva_pkg::fail($sformatf("%m"));

  // A squash keeps exactly the blocks up to and including N
  a_squash_exact :
  assert property (@(posedge clk) disable iff (rst) (sq_valid && sq_live) |=> (tail_ptr == ptr_of(
      $past(sq_seq) + 1
  )))
  else br_sva_pkg::fail($sformatf("%m"));
  a_squash_all :
  assert property (@(posedge clk) disable iff (rst) (sq_valid && !sq_live) |=> (tail_ptr == $past(
      commit_ptr
  )))
  else br_sva_pkg::fail($sformatf("%m"));
  // The back end may hold a redirect through a reset, and the queue ignores
  // it while rst is high. The edge where rst falls samples rst high.
  a_squash_source :
  assert property (@(posedge clk) disable iff (rst)
      sq_valid |-> (s_redirect_valid || pd_held_live || (ov_valid && ov_live)))
  else br_sva_pkg::fail($sformatf("%m"));
  // The redirect register can still hold a redirect from before a reset in
  // the reset cycle, where the queue ignores it
  a_squash_redirect :
  assert property (@(posedge clk) disable iff (rst) !rst && s_redirect_valid |-> sq_valid)
  else br_sva_pkg::fail($sformatf("%m"));

  // A held correction is applied in the next cycle unless an older squash
  // or a redirect takes the bus, and an override never wins over it in the
  // same block
  a_predecode_applied :
  assert property (@(posedge clk) disable iff (rst)
      pd_held_live |-> (sq_valid && (sq_at_or_before_pd || sq_backend)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_predecode_source :
  assert property (@(posedge clk) disable iff (rst)
      (sq_valid && (sq_src == `BR_SQSRC_PREDECODE)) |->
      (pd_held_live && (sq_seq == pd_held_seq) && (sq_rel == pd_held_rel)))
  else br_sva_pkg::fail($sformatf("%m"));
  // A redirect takes the bus, and it is never younger than a held
  // correction, because the decoder and U3 hold back the younger work
  a_redirect_first :
  assert property (@(posedge clk) disable iff (rst) !rst && s_redirect_valid |-> sq_backend)
  else br_sva_pkg::fail($sformatf("%m"));
  a_redirect_oldest :
  assert property (@(posedge clk) disable iff (rst || allow_young_redirect)
      (!rst && s_redirect_valid && pd_held_live) |-> redirect_before_pd)
  else br_sva_pkg::fail($sformatf("%m"));
  // An override of a block whose end is not a branch is never applied
  a_override_not_branch :
  assert property (@(posedge clk) disable iff (rst)
      (sq_valid && (sq_src == `BR_SQSRC_OVERRIDE)) |-> !sq_not_branch)
  else br_sva_pkg::fail($sformatf("%m"));

  // An override names a block that has not passed P3
  a_override_before_final :
  assert property (@(posedge clk) disable iff (rst) (ov_valid && ov_live) |-> (ov_seq >= final_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  a_override_source :
  assert property (@(posedge clk) disable iff (rst)
      (sq_valid && (sq_src == `BR_SQSRC_OVERRIDE)) |-> (ov_valid && !s_redirect_valid && (sq_ptr == ov_ptr)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_squash_backend :
  assert property (@(posedge clk) disable iff (rst) sq_backend |-> (sq_valid && s_redirect_valid))
  else br_sva_pkg::fail($sformatf("%m"));

  // Delivery: each block once and in order. The blocks between the commit
  // and fetch pointers have been handed out, the rest have not.
  a_delivery_split :
  assert property (@(posedge clk) disable iff (rst) split_ok)
  else br_sva_pkg::fail($sformatf("%m"));
  a_deliver_once :
  assert property (@(posedge clk) disable iff (rst)
      (fetch_adv && fetch_valid) |-> !fetch_delivered)
  else br_sva_pkg::fail($sformatf("%m"));
  a_deliver_in_order :
  assert property (@(posedge clk) disable iff (rst)
      (fetch_adv && fetch_valid && (fetch_ptr != commit_ptr)) |-> previous_delivered)
  else br_sva_pkg::fail($sformatf("%m"));

  // Consumers step only over a block that is there
  a_fetch_adv_legal :
  assert property (@(posedge clk) disable iff (rst || sq_valid)
      fetch_adv |-> (fetch_valid || (enq_valid && enq_ready)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_probe_adv_legal :
  assert property (@(posedge clk) disable iff (rst || sq_valid)
      probe_adv |-> ((probe_ptr != tail_ptr) || (enq_valid && enq_ready)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_prefetch_adv_legal :
  assert property (@(posedge clk) disable iff (rst || sq_valid)
      prefetch_adv |-> ((prefetch_ptr != tail_ptr) || (enq_valid && enq_ready)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_probe_result_live :
  assert property (@(posedge clk) disable iff (rst || sq_valid || allow_stale_requests)
      pr_valid |-> pr_live)
  else br_sva_pkg::fail($sformatf("%m"));
  a_predecode_live :
  assert property (@(posedge clk) disable iff (rst || allow_stale_requests) pd_valid |-> pd_live)
  else br_sva_pkg::fail($sformatf("%m"));

  // Back-end order: a redirect names a live block, a commit names a live
  // block that was fetched and passed P3
  a_redirect_live :
  assert property (@(posedge clk) disable iff (rst)
      (!rst && s_redirect_valid && count != 0) |-> redirect_live)
  else br_sva_pkg::fail($sformatf("%m"));
  // disable iff reads the reset after the edge, so at the end of a reset it
  // would check the reset cycle itself. The reset is sampled with the other
  // terms instead.
  a_commit_live :
  assert property (@(posedge clk) (!rst && s_commit_valid) |-> commit_now)
  else br_sva_pkg::fail($sformatf("%m"));
  // A back-end redirect at the block under the fetch pointer leaves only
  // br_sel's step over it, which comes in the next cycle. A commit of that
  // block can arrive in the same cycle, so fetch may pass it as it commits.
  a_commit_fetched :
  assert property (@(posedge clk) disable iff (rst) !rst && s_commit_valid |->
      ((port_commit_seq < fetch_seq) || ((port_commit_seq == fetch_seq) && fetch_step_now)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_commit_final :
  assert property (@(posedge clk) disable iff (rst) !rst && s_commit_valid |-> (port_commit_seq < final_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  a_training :
  assert property (@(posedge clk) disable iff (rst) tr_valid == $past(commit_now))
  else br_sva_pkg::fail($sformatf("%m"));
  // A beat is never taken in the cycle of a redirect or the cycle before,
  // because br_port masks the lanes from the cycle the redirect reaches the
  // port until it leaves br_port's register
  a_beat_redirect :
  assert property (@(posedge clk) disable iff (rst)
      s_redirect_valid |-> !(|(uop_valid & {LANES{uop_ready}})) && !(|beat_taken))
  else br_sva_pkg::fail($sformatf("%m"));
  a_same_index :
  assert property (@(posedge clk) disable iff (rst || allow_same_index) !same_index)
  else br_sva_pkg::fail($sformatf("%m"));

  // Every read port word is the stored entry at its pointer, for a queued
  // block
  function automatic logic [`BR_VA_W-1:0] start_at(input logic [PTR_W-1:0] p,
                                                   input logic [DEPTH*`BR_VA_W-1:0] flat);
    start_at = flat[int'(p[IDX_W-1:0])%DEPTH*`BR_VA_W+:`BR_VA_W];
  endfunction

  function automatic logic [`BR_REL_W-1:0] end_at(input logic [PTR_W-1:0] p,
                                                  input logic [DEPTH*`BR_REL_W-1:0] flat);
    end_at = flat[int'(p[IDX_W-1:0])%DEPTH*`BR_REL_W+:`BR_REL_W];
  endfunction

  a_fetch_word :
  assert property (@(posedge clk) disable iff (rst)
      (pos_fetch < int'(count)) |->
      (fetch_start == start_at(fetch_ptr, start_flat)) &&
      (fetch_end_rel == end_at(fetch_ptr, end_rel_flat)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_probe_word :
  assert property (@(posedge clk) disable iff (rst)
      (pos_probe < int'(count)) |->
      (probe_start == start_at(probe_ptr, start_flat)) &&
      (probe_end_rel == end_at(probe_ptr, end_rel_flat)))
  else br_sva_pkg::fail($sformatf("%m"));
  // The word one past the probe pointer, which br_pfe reads in the cycle the
  // pointer steps on its report
  logic [PTR_W-1:0] probe_ahead_ptr;
  assign probe_ahead_ptr = {1'b0, probe_ptr[IDX_W-1:0] + 1'b1};

  a_probe_ahead_word :
  assert property (@(posedge clk) disable iff (rst)
      (pos_probe + 1 < int'(count)) |->
      (probe_ahead_start == start_at(probe_ahead_ptr, start_flat)) &&
      (probe_ahead_end_rel == end_at(probe_ahead_ptr, end_rel_flat)))
  else br_sva_pkg::fail($sformatf("%m"));
  // A block that faults on every byte is never planned for the micro-op
  // cache
  function automatic bit faulting_present(input logic [DEPTH-1:0] present,
                                          input logic [DEPTH*`BR_FAULT_W-1:0] fault,
                                          input int head, input int tail);
    faulting_present = 1'b0;
    for (int seq = head; seq < tail; seq++)
    if (present[seq%DEPTH] && (fault[seq%DEPTH*`BR_FAULT_W+:`BR_FAULT_W] != `BR_FAULT_NONE))
      faulting_present = 1'b1;
  endfunction

  a_fault_not_present :
  assert property (@(posedge clk) disable iff (rst)
      !faulting_present(present_flat, fault_flat, head_seq, tail_seq))
  else br_sva_pkg::fail($sformatf("%m"));
  a_prefetch_word :
  assert property (@(posedge clk) disable iff (rst)
      (pos_prefetch < int'(count)) |->
      (prefetch_start == start_at(prefetch_ptr, start_flat)) &&
      (prefetch_end_rel == end_at(prefetch_ptr, end_rel_flat)) &&
      (prefetch_present == present_flat[int'(prefetch_ptr[IDX_W-1:0])%DEPTH]) &&
      (prefetch_uncovered == start_at(prefetch_ptr, uncovered_flat)))
  else br_sva_pkg::fail($sformatf("%m"));

  // Fused calls the back end took, by entry and by halfword from the
  // entry's start window, with the length of each jalr. A marked return
  // address must end such a call, 6 bytes after a 16-bit jalr's auipc and
  // 8 bytes after a 32-bit one's.
  localparam int CALL_SPAN = 64;
  logic [CALL_SPAN-1:0] call_at[DEPTH];
  logic [CALL_SPAN-1:0] call_rvc[DEPTH];

  function automatic int half_from_window(input logic [`BR_VA_W-1:0] pc,
                                          input logic [`BR_VA_W-1:0] start);
    logic [`BR_VA_W-1:0] distance;
    distance = pc - {start[`BR_VA_W-1:5], 5'b0};
    half_from_window = (distance < 2 * CALL_SPAN) ? int'(distance[7:1]) : CALL_SPAN + 8;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        call_at[entry]  <= '0;
        call_rvc[entry] <= '0;
      end
    end else begin
      if (enq_now) call_at[int'(tail_ptr[IDX_W-1:0])%DEPTH] <= '0;
      for (int lane = 0; lane < `BR_LANES; lane++) begin
        logic [`BR_UOP_W-1:0] uop;
        logic [`BR_VA_W-1:0] start;
        int entry;
        int half;
        uop   = uop_data[lane*`BR_UOP_W+:`BR_UOP_W];
        entry = int'(uop_ftq[lane*IDX_W+:IDX_W]) % DEPTH;
        start = start_at(PTR_W'(entry), start_flat);
        half  = half_from_window(uop_pc[lane*`BR_VA_W+:`BR_VA_W], start);
        if (uop_valid[lane] && uop_ready && (uop[`BR_UOP_KIND] == `BR_KIND_FUSED) &&
            (uop[`BR_UOP_FKIND] == `BR_FKIND_AUIPC_JALR) && (half < CALL_SPAN)) begin
          call_at[entry][half]  <= 1'b1;
          call_rvc[entry][half] <= uop[`BR_UOP_BRVC];
        end
      end
    end
  end

  function automatic bit ends_call(input int half, input logic [CALL_SPAN-1:0] at,
                                   input logic [CALL_SPAN-1:0] rvc);
    ends_call = ((half >= 3) && (half - 3 < CALL_SPAN) && at[half-3] && rvc[half-3]) ||
        ((half >= 4) && (half - 4 < CALL_SPAN) && at[half-4] && !rvc[half-4]);
  endfunction

  bit pair_return_ok;

  always_comb begin
    int entry;
    int half;
    entry = int'(ret_sel_reg) % DEPTH;
    half = half_from_window(sq_ret_pc, start_at(PTR_W'(entry), start_flat));
    pair_return_ok = ends_call(half, call_at[entry], call_rvc[entry]);
  end

  a_pair_return :
  assert property (@(posedge clk) disable iff (rst) ret_marked_reg |-> pair_return_ok)
  else br_sva_pkg::fail($sformatf("%m"));

  c_full :
  cover property (@(posedge clk) disable iff (rst) count == DEPTH);
  c_empty_drop :
  cover property (@(posedge clk) disable iff (rst) drop_now);
  c_commit_skip :
  cover property (@(posedge clk) disable iff (rst) commit_now && (commit_seq_now != head_seq));
  c_bypass_fetch :
  cover property (@(posedge clk) disable iff (rst) fetch_adv && !fetch_valid && enq_valid && enq_ready);
  // An override whose new path enqueues its first block in the next cycle,
  // so that block's P0 ran in the squash cycle
  c_override_new_block :
  cover property (@(posedge clk) disable iff (rst)
      sq_valid && (sq_src == `BR_SQSRC_OVERRIDE) ##1 enq_valid && enq_ready &&
      (tail_ptr == ptr_of(seq_of_idx(int'($past(sq_ptr[IDX_W-1:0])), head_seq) + 1)));

endmodule

bind br_ftq br_ftq_checker #(.DEPTH(DEPTH)) u_br_ftq_checker (.*);
