// Formal harness for the fetch target queue
`include "br_defs.vh"

// Registers inside the queue that the reference follows
`define FTQ_PD_VALID dut.pd_valid_reg
`define FTQ_PD_PTR dut.pd_ptr_reg

module br_ftq_formal #(
    parameter DEPTH = 4
) (
    input logic clk,
    input logic rst,

    input logic                      enq_valid,
    input logic [      `BR_VA_W-1:0] enq_start,
    input logic [     `BR_REL_W-1:0] enq_end_rel,
    input logic                      enq_br_valid,
    input logic [     `BR_BRT_W-1:0] enq_br_type,
    input logic                      enq_br_rvc,
    input logic                      enq_taken,
    input logic [      `BR_VA_W-1:0] enq_target,
    input logic [`BR_NPC_META_W-1:0] enq_meta,
    input logic                      s_redirect_valid,
    input logic [ `BR_FTQ_IDX_W-1:0] s_redirect_ftq,
    input logic [     `BR_OFF_W-1:0] s_redirect_offset,
    input logic                      s_redirect_keep,
    input logic [      `BR_XLEN-1:0] s_redirect_target,
    input logic                      s_redirect_taken,
    input logic [     `BR_BRT_W-1:0] s_redirect_type,
    input logic                      s_redirect_rvc,
    input logic                      pd_valid,
    input logic [ `BR_FTQ_PTR_W-1:0] pd_ptr,
    input logic [     `BR_REL_W-1:0] pd_rel,
    input logic [     `BR_REL_W-1:0] pd_end_rel,
    input logic [      `BR_VA_W-1:0] pd_target,
    input logic                      fetch_adv,
    input logic                      s_commit_valid,
    input logic [ `BR_FTQ_IDX_W-1:0] s_commit_ftq,
    input logic [     `BR_OFF_W-1:0] s_commit_offset,
    input logic                      s_commit_br_valid,
    input logic [     `BR_BRT_W-1:0] s_commit_type,
    input logic                      s_commit_rvc,
    input logic                      s_commit_taken,
    input logic [      `BR_VA_W-1:0] s_commit_target,
    input logic                      s_commit_mispred,
    input logic                      prefetch_ready,
    input logic                      pr_valid,
    input logic [ `BR_FTQ_PTR_W-1:0] pr_ptr,
    input logic                      pr_present,
    input logic [      `BR_VA_W-1:0] pr_uncovered_pc,
    input logic                      prefetch_rewind,
    input logic [ `BR_FTQ_PTR_W-1:0] prefetch_rewind_ptr,
    // Two lanes of the micro-op output, enough for a beat that spans blocks
    input logic [               1:0] beat_valid,
    input logic                      beat_ready,
    input logic [ `BR_FTQ_IDX_W-1:0] beat_ftq          [2],
    input logic [     `BR_OFF_W-1:0] beat_offset       [2],
    input logic [    `BR_PRIV_W-1:0] priv,
    input logic [               3:0] satp_mode
);

  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int TAG_W = 4;
  localparam [PTR_W-1:0] DEPTH_POS = PTR_W'(DEPTH);
  localparam int LANES = `BR_LANES;
  localparam int OFF_W = `BR_OFF_W;

  logic                      enq_ready;
  logic                      enq_room;
  logic [ `BR_FTQ_PTR_W-1:0] tail_ptr;
  logic                      sq_valid;
  logic [ `BR_FTQ_PTR_W-1:0] sq_ptr;
  logic [     `BR_REL_W-1:0] sq_rel;
  logic                      sq_keep;
  logic                      sq_backend;
  logic [   `BR_SQSRC_W-1:0] sq_src;
  logic [      `BR_VA_W-1:0] sq_target;
  logic                      fetch_valid;
  logic [ `BR_FTQ_PTR_W-1:0] fetch_ptr;
  logic [      `BR_VA_W-1:0] fetch_start;
  logic [     `BR_REL_W-1:0] fetch_end_rel;
  logic                      fetch_brk;
  logic                      fetch_br_valid;
  logic [     `BR_BRT_W-1:0] fetch_br_type;
  logic                      fetch_br_rvc;
  logic                      fetch_taken;
  logic [      `BR_VA_W-1:0] fetch_target;
  logic [   `BR_FAULT_W-1:0] fetch_fault;
  logic                      fetch_present;
  logic [      `BR_VA_W-1:0] fetch_uncovered;
  logic [ `BR_FTQ_PTR_W-1:0] final_ptr;
  logic                      tr_valid;
  logic [      `BR_VA_W-1:0] tr_start;
  logic                      tr_br_valid;
  logic [     `BR_OFF_W-1:0] tr_br_off;
  logic [     `BR_BRT_W-1:0] tr_br_type;
  logic                      tr_br_rvc;
  logic                      tr_taken;
  logic [      `BR_VA_W-1:0] tr_target;
  logic                      tr_mispred;
  logic [`BR_NPC_META_W-1:0] tr_meta;
  logic [ `BR_FTQ_PTR_W-1:0] commit_ptr;
  logic [ `BR_FTQ_IDX_W-1:0] count;
  logic [ `BR_FTQ_PTR_W-1:0] probe_ptr;
  logic [ `BR_FTQ_PTR_W-1:0] prefetch_ptr;

  // The other lanes stay empty
  logic [       LANES-1:0] uop_valid;
  logic [ LANES*IDX_W-1:0] uop_ftq;
  logic [LANES*`BR_VA_W-1:0] uop_pc;

  always_comb begin
    uop_valid = '0;
    uop_ftq = '0;
    uop_pc = '0;
    for (int lane = 0; lane < 2; lane++) begin
      uop_valid[lane] = beat_valid[lane];
      uop_ftq[lane*IDX_W+:IDX_W] = beat_ftq[lane];
      uop_pc[lane*`BR_VA_W+1+:OFF_W] = beat_offset[lane];
    end
  end

  br_ftq #(
      .DEPTH(DEPTH)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .enq_valid        (enq_valid),
      .enq_ready        (enq_ready),
      .enq_room         (enq_room),
      .enq_start        (enq_start),
      .enq_end_rel      (enq_end_rel),
      .enq_br_valid     (enq_br_valid),
      .enq_br_type      (enq_br_type),
      .enq_br_rvc       (enq_br_rvc),
      .enq_taken        (enq_taken),
      .enq_target       (enq_target),
      .enq_meta         (enq_meta),
      .tail_ptr         (tail_ptr),
      .s_redirect_valid (s_redirect_valid),
      .s_redirect_ftq   (s_redirect_ftq),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_keep  (s_redirect_keep),
      .s_redirect_target(s_redirect_target),
      .s_redirect_taken (s_redirect_taken),
      .s_redirect_type  (s_redirect_type),
      .s_redirect_rvc   (s_redirect_rvc),
      .pd_valid         (pd_valid),
      .pd_ptr           (pd_ptr),
      .pd_rel           (pd_rel),
      .pd_end_rel       (pd_end_rel),
      .pd_target        (pd_target),
      .tage_ov_valid    (1'b0),
      .tage_ov_ptr      ({`BR_FTQ_PTR_W{1'b0}}),
      .tage_ov_taken    (1'b0),
      .tage_ov_target   ({`BR_VA_W{1'b0}}),
      .ind_ov_valid     (1'b0),
      .ind_ov_ptr       ({`BR_FTQ_PTR_W{1'b0}}),
      .ind_ov_taken     (1'b0),
      .ind_ov_target    ({`BR_VA_W{1'b0}}),
      .sq_valid         (sq_valid),
      .sq_ptr           (sq_ptr),
      .sq_rel           (sq_rel),
      .sq_keep          (sq_keep),
      .sq_backend       (sq_backend),
      .sq_src           (sq_src),
      .sq_target        (sq_target),
      .sq_brtype        (),
      .sq_taken         (),
      .sq_ret_pc        (),
      .fetch_valid      (fetch_valid),
      .fetch_ptr        (fetch_ptr),
      .fetch_start      (fetch_start),
      .fetch_end_rel    (fetch_end_rel),
      .fetch_brk        (fetch_brk),
      .fetch_br_valid   (fetch_br_valid),
      .fetch_br_type    (fetch_br_type),
      .fetch_br_rvc     (fetch_br_rvc),
      .fetch_taken      (fetch_taken),
      .fetch_target     (fetch_target),
      .fetch_fault      (fetch_fault),
      .fetch_present    (fetch_present),
      .fetch_uncovered  (fetch_uncovered),
      .fetch_adv        (fetch_adv),
      .final_ptr        (final_ptr),
      .s_commit_valid   (s_commit_valid),
      .s_commit_ftq     (s_commit_ftq),
      .s_commit_offset  (s_commit_offset),
      .s_commit_br_valid(s_commit_br_valid),
      .s_commit_type    (s_commit_type),
      .s_commit_rvc     (s_commit_rvc),
      .s_commit_taken   (s_commit_taken),
      .s_commit_target  (s_commit_target),
      .s_commit_mispred (s_commit_mispred),
      .tr_valid         (tr_valid),
      .tr_start         (tr_start),
      .tr_br_valid      (tr_br_valid),
      .tr_br_off        (tr_br_off),
      .tr_br_type       (tr_br_type),
      .tr_br_rvc        (tr_br_rvc),
      .tr_taken         (tr_taken),
      .tr_target        (tr_target),
      .tr_mispred       (tr_mispred),
      .tr_meta          (tr_meta),
      .commit_ptr       (commit_ptr),
      .count            (count),
      .probe_ptr        (probe_ptr),
      .prefetch_ptr     (prefetch_ptr),
      .prefetch_ready   (prefetch_ready),
      .pr_valid         (pr_valid),
      .pr_ptr           (pr_ptr),
      .pr_present       (pr_present),
      .pr_uncovered_pc  (pr_uncovered_pc),
      .probe_start        (),
      .probe_end_rel      (),
      .probe_brk          (),
      .probe_target       (),
      .probe_ahead_start  (),
      .probe_ahead_end_rel(),
      .probe_ahead_brk    (),
      .probe_ahead_target (),
      .prefetch_start     (),
      .prefetch_end_rel   (),
      .prefetch_present   (),
      .prefetch_uncovered (),
      .prefetch_rewind    (prefetch_rewind),
      .prefetch_rewind_ptr(prefetch_rewind_ptr),
      .lm_valid         (1'b0),
      .lm_ptr           ('0),
      .lm_pc            ('0),
      .uop_valid        (uop_valid),
      .uop_ready        (beat_ready),
      .uop_data         ('0),
      .uop_ftq          (uop_ftq),
      .uop_pc           (uop_pc),
      .priv             (priv),
      .satp_mode        (satp_mode)
  );

  // Position of a pointer counted from the reference head
  function automatic logic [PTR_W-1:0] position_of_ptr(
      input logic [PTR_W-1:0] p, input logic [IDX_W-1:0] head, input logic head_wrap);
    if (p[PTR_W-1] == head_wrap) position_of_ptr = {1'b0, p[IDX_W-1:0]} - {1'b0, head};
    else position_of_ptr = {1'b0, p[IDX_W-1:0]} + DEPTH_POS - {1'b0, head};
  endfunction

  // Reset in the first cycle; it may come again at any time
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (rst);

  // Reference queue: head, occupancy and the number of blocks handed to
  // fetch. Each block is tagged through start bits 4:1 with its place in
  // enqueue order, so a block lost, duplicated, reordered or left behind by
  // a squash shows up as a wrong tag or a wrong pointer.
  logic [IDX_W-1:0] head_reg;
  logic             head_wrap_reg;
  logic [PTR_W-1:0] occupancy_reg;
  logic [PTR_W-1:0] fetched_reg;
  logic [TAG_W-1:0] head_tag_reg;
  // Blocks that will never commit, and per block whether a micro-op of it
  // was taken and the rel of the first. The queue sees each beat a cycle
  // late.
  logic [DEPTH-1:0] emptied_reg;
  logic [DEPTH-1:0] seen_reg;
  logic [OFF_W-1:0] first_rel_reg[DEPTH];
  logic [      1:0] beat_taken_reg;
  logic [IDX_W-1:0] beat_ftq_reg[2];
  logic [OFF_W-1:0] beat_offset_reg[2];

  function automatic logic [PTR_W-1:0] pointer_at(
      input logic [PTR_W-1:0] position, input logic [IDX_W-1:0] head, input logic head_wrap);
    logic [PTR_W-1:0] sum;
    sum = {1'b0, head} + position;
    if (sum >= DEPTH_POS) pointer_at = {~head_wrap, IDX_W'(sum - DEPTH_POS)};
    else pointer_at = {head_wrap, IDX_W'(sum)};
  endfunction

  function automatic logic [PTR_W-1:0] position_of(input logic [IDX_W-1:0] idx,
                                                   input logic [IDX_W-1:0] head);
    if (idx >= head) position_of = {1'b0, idx} - {1'b0, head};
    else position_of = {1'b0, idx} + DEPTH_POS - {1'b0, head};
  endfunction

  // Blocks arrive tagged with their position in enqueue order
  logic [TAG_W-1:0] next_tag;

  always_comb next_tag = head_tag_reg + TAG_W'(occupancy_reg);
  always_comb assume (enq_start[TAG_W:1] == next_tag);

  // Squash, in the reference queue's own terms
  logic [PTR_W-1:0] redirect_position;
  logic             redirect_live;
  logic [PTR_W-1:0] pd_position;
  logic             pd_live;
  logic             squash;
  logic [PTR_W-1:0] keep;
  logic             enqueue;
  logic [PTR_W-1:0] fetched_step;
  logic [PTR_W-1:0] occupancy_cut;
  logic [PTR_W-1:0] fetched_cut;
  logic [PTR_W-1:0] commit_position;
  logic             commit_live;
  logic [PTR_W-1:0] released;
  logic [PTR_W-1:0] head_sum;
  logic [PTR_W-1:0] port_commit_position;
  logic             drop;
  logic [PTR_W-1:0] tail_at;
  logic [IDX_W-1:0] tail_index;
  logic [PTR_W-1:0] walker_probe;
  logic [PTR_W-1:0] walker_prefetch;
  logic [IDX_W-1:0] beat_last;
  logic [PTR_W-1:0] beat_last_position;
  logic             beat_last_live;

  always_comb begin
    redirect_position = position_of(s_redirect_ftq, head_reg);
    redirect_live = (s_redirect_ftq < IDX_W'(DEPTH)) && (redirect_position < occupancy_reg);
    // The queue holds a predecode correction for a cycle, and a redirect,
    // never younger than it, wins
    pd_position = position_of(`FTQ_PD_PTR[IDX_W-1:0], head_reg);
    pd_live = `FTQ_PD_VALID && !rst && (`FTQ_PD_PTR[IDX_W-1:0] < IDX_W'(DEPTH)) &&
        (pd_position < occupancy_reg) &&
        (pointer_at(pd_position, head_reg, head_wrap_reg) == `FTQ_PD_PTR);
    squash = s_redirect_valid || pd_live;
    keep = pd_live ? pd_position + 1'b1 : occupancy_reg;
    if (s_redirect_valid && !redirect_live) keep = '0;
    else if (s_redirect_valid && (redirect_position + 1'b1 < keep)) keep = redirect_position + 1'b1;
    enqueue = enq_valid && !squash && (occupancy_reg < DEPTH_POS);
    fetched_step = fetched_reg;
    if (fetch_adv && ((fetched_reg < occupancy_reg) || enqueue)) fetched_step = fetched_reg + 1'b1;
    occupancy_cut = squash ? keep : occupancy_reg + PTR_W'(enqueue);
    fetched_cut = (squash && (fetched_step > keep)) ? keep : fetched_step;
    commit_position = position_of(s_commit_ftq, head_reg);
    commit_live = s_commit_valid && (s_commit_ftq < IDX_W'(DEPTH)) &&
        (commit_position < (squash ? keep : occupancy_reg));
    port_commit_position = position_of(s_commit_ftq, head_reg);
    // An emptied oldest block retires without a commit in a quiet cycle
    // once fetch, probe and prefetch have passed it
    walker_probe = position_of_ptr(probe_ptr, head_reg, head_wrap_reg);
    walker_prefetch = position_of_ptr(prefetch_ptr, head_reg, head_wrap_reg);
    drop = !rst && !squash && !commit_live && (occupancy_reg != '0) && emptied_reg[head_reg] &&
        (fetched_reg != '0) && (walker_probe != '0) && (walker_prefetch != '0) && !prefetch_rewind;
    tail_at = pointer_at(occupancy_reg, head_reg, head_wrap_reg);
    tail_index = tail_at[IDX_W-1:0];
    if (commit_live) released = commit_position + 1'b1;
    else if (drop) released = {{(PTR_W - 1) {1'b0}}, 1'b1};
    else released = '0;
    head_sum = {1'b0, head_reg} + released;
    // Lanes fill in program order, so the last taken lane holds the
    // youngest block of the beat
    beat_last = beat_taken_reg[1] ? beat_ftq_reg[1] : beat_ftq_reg[0];
    beat_last_position = position_of(beat_last, head_reg);
    beat_last_live = (beat_taken_reg != '0) && (beat_last < IDX_W'(DEPTH)) &&
        (beat_last_position < occupancy_reg);
  end

  // Per block: hit by last cycle's beat, the rel of its oldest lane there,
  // and passed over by a younger block's micro-op without one of its own
  logic [DEPTH-1:0] beat_hit;
  logic [OFF_W-1:0] beat_rel[DEPTH];
  logic [DEPTH-1:0] passed_over;
  logic [OFF_W-1:0] slot_base[DEPTH];

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      slot_base[index] = {dut.u_store.start_reg[index][OFF_W], {(OFF_W - 1) {1'b0}}};
      beat_hit[index] = 1'b0;
      beat_rel[index] = '0;
      for (int lane = 1; lane >= 0; lane--)
        if (beat_taken_reg[lane] && (beat_ftq_reg[lane] == IDX_W'(index))) begin
          beat_hit[index] = 1'b1;
          beat_rel[index] = beat_offset_reg[lane] - slot_base[index];
        end
      passed_over[index] = beat_last_live && !seen_reg[index] && !beat_hit[index] &&
          (position_of(IDX_W'(index), head_reg) < beat_last_position);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_reg <= '0;
      head_wrap_reg <= 1'b0;
      occupancy_reg <= '0;
      fetched_reg <= '0;
      head_tag_reg <= '0;
      emptied_reg <= '0;
      seen_reg <= '0;
    end else begin
      // A redirect without keep empties its block unless a micro-op of the
      // block older than the named one was taken. One with keep names a
      // micro-op that commits, and a predecode squash changes nothing.
      emptied_reg <= emptied_reg | passed_over;
      if (enqueue) emptied_reg[tail_index] <= 1'b0;
      if (s_redirect_valid && redirect_live)
        emptied_reg[s_redirect_ftq] <= !s_redirect_keep &&
            !(seen_reg[s_redirect_ftq] && (first_rel_reg[s_redirect_ftq] <
                                           s_redirect_offset - slot_base[s_redirect_ftq]));
      for (int index = 0; index < DEPTH; index++)
        if (beat_hit[index] && !seen_reg[index]) begin
          seen_reg[index] <= 1'b1;
          first_rel_reg[index] <= beat_rel[index];
        end
      if (enqueue) seen_reg[tail_index] <= 1'b0;
      if (head_sum >= DEPTH_POS) begin
        head_reg <= IDX_W'(head_sum - DEPTH_POS);
        head_wrap_reg <= ~head_wrap_reg;
      end else begin
        head_reg <= IDX_W'(head_sum);
      end
      occupancy_reg <= occupancy_cut - released;
      fetched_reg   <= (fetched_cut > released) ? fetched_cut - released : '0;
      head_tag_reg  <= head_tag_reg + TAG_W'(released);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) beat_taken_reg <= '0;
    else beat_taken_reg <= beat_valid & {2{beat_ready}};
    beat_ftq_reg <= beat_ftq;
    beat_offset_reg <= beat_offset;
  end

  // The back end never redirects a block younger than a held correction,
  // because the decoder holds back the work behind it
  always_comb
    if (s_redirect_valid && pd_live && redirect_live) assume (redirect_position <= pd_position);

  // Properties
  logic [PTR_W-1:0] probe_position;
  logic [PTR_W-1:0] prefetch_position;
  logic [PTR_W-1:0] final_position;
  logic [PTR_W-1:0] p2_position;
  logic [PTR_W-1:0] p3_position;

  always_comb begin
    probe_position = position_of_ptr(probe_ptr, head_reg, head_wrap_reg);
    prefetch_position = position_of_ptr(prefetch_ptr, head_reg, head_wrap_reg);
    final_position = position_of_ptr(final_ptr, head_reg, head_wrap_reg);
    p2_position = position_of_ptr(dut.p2_ptr_reg, head_reg, head_wrap_reg);
    p3_position = position_of_ptr(dut.p3_ptr_reg, head_reg, head_wrap_reg);
  end

  // The back end commits only blocks that fetch has passed or leaves in the
  // same cycle and that passed P3, as the bound checker demands
  always_comb
    if (s_commit_valid)
      assume (((port_commit_position < fetched_reg) ||
               ((port_commit_position == fetched_reg) && fetch_adv)) &&
              (port_commit_position < final_position));


  always_comb begin
    if (!init_reg) begin
      // A squash keeps exactly the blocks up to and including N
      assert (commit_ptr == {head_wrap_reg, head_reg});
      assert (tail_ptr == pointer_at(occupancy_reg, head_reg, head_wrap_reg));
      assert ({1'b0, count} == occupancy_reg);
      assert (occupancy_reg <= DEPTH_POS);
      assert (dut.full_reg == (occupancy_reg == DEPTH_POS));
      // A held correction names a live block
      if (`FTQ_PD_VALID)
        assert ((pd_position < occupancy_reg) &&
                (pointer_at(pd_position, head_reg, head_wrap_reg) == `FTQ_PD_PTR));
      if (!rst && squash && (keep != '0))
        assert (sq_ptr == pointer_at(keep - 1'b1, head_reg, head_wrap_reg));

      // Enqueue handshake
      if (!rst) assert (enq_ready == (occupancy_reg < DEPTH_POS));
      assert (enq_room == (occupancy_reg < DEPTH_POS - 1'b1));

      // Fetch hands out every block once, in order
      assert (fetched_reg <= occupancy_reg);
      assert (fetch_ptr == pointer_at(fetched_reg, head_reg, head_wrap_reg));
      if (!rst) assert (fetch_valid == (fetched_reg < occupancy_reg));
      if (!rst && fetch_valid) assert (fetch_start[TAG_W:1] == head_tag_reg + TAG_W'(fetched_reg));

      // Walkers stay between commit and tail
      assert (probe_position <= occupancy_reg);
      assert (prefetch_position <= occupancy_reg);
      assert (final_position <= occupancy_reg);
      assert (probe_ptr[IDX_W-1:0] < IDX_W'(DEPTH));
      assert (prefetch_ptr[IDX_W-1:0] < IDX_W'(DEPTH));
      assert (final_ptr[IDX_W-1:0] < IDX_W'(DEPTH));
      assert (fetch_ptr[IDX_W-1:0] < IDX_W'(DEPTH));
      assert (tail_ptr[IDX_W-1:0] < IDX_W'(DEPTH));

      // P3 stand-in: blocks in P2 and P3 are live, in order, and not yet
      // passed
      if (dut.p2_valid_reg) assert (p2_position < occupancy_reg);
      if (dut.p3_valid_reg) assert (p3_position < occupancy_reg);
      if (dut.p2_valid_reg && dut.p3_valid_reg) assert (p3_position + 1'b1 == p2_position);
      if (dut.p3_valid_reg)
        assert (final_position <= p3_position);
        else if (dut.p2_valid_reg) assert (final_position <= p2_position);

      // The queue holds the same beat
      assert (dut.u_pair.lane_taken_reg == {{(LANES - 2) {1'b0}}, beat_taken_reg});
      for (int lane = 0; lane < 2; lane++) begin
        assert (dut.u_pair.lane_ftq_reg[lane*IDX_W+:IDX_W] == beat_ftq_reg[lane]);
        assert (dut.u_pair.lane_offset_reg[lane*OFF_W+:OFF_W] == beat_offset_reg[lane]);
      end
    end
  end

  // Every live block keeps its own tag; this makes the proof inductive
  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      logic [PTR_W-1:0] slot_position;

      always_comb begin
        slot_position = position_of(IDX_W'(slot), head_reg);
        if (!init_reg && (slot_position < occupancy_reg))
          assert (dut.u_store.start_reg[slot][TAG_W:1] == head_tag_reg + TAG_W'(slot_position));
        // The queue's own liveness and wrap bits agree with the reference
        if (!init_reg) assert (dut.live_reg[slot] == (slot_position < occupancy_reg));
        if (!init_reg && (slot_position < occupancy_reg)) begin
          assert (dut.empty_reg[slot] == emptied_reg[slot]);
          assert (dut.u_pair.seen_reg[slot] == seen_reg[slot]);
          if (seen_reg[slot]) assert (dut.u_pair.first_rel_reg[slot] == first_rel_reg[slot]);
        end
        if (!init_reg && (slot_position < occupancy_reg))
          assert ({dut.wrap_reg[slot], IDX_W'(slot)} ==
                  pointer_at(slot_position, head_reg, head_wrap_reg));
      end
    end
  endgenerate

endmodule
