// Unit testbench for the predictor front
`include "br_defs.vh"

module tb_npc;

  localparam logic [`BR_VA_W-1:0] ResetVector = 48'h0000_8000_0000;
  localparam int WatchdogCycles = 100000;
  localparam int SweepCycles = 256;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  // DUT ports
  logic                      sq_valid;
  logic [ `BR_FTQ_PTR_W-1:0] sq_ptr;
  logic [     `BR_REL_W-1:0] sq_rel;
  logic                      sq_keep;
  logic                      sq_backend;
  logic [   `BR_SQSRC_W-1:0] sq_src;
  logic [      `BR_VA_W-1:0] sq_target;
  logic                      fetch_hold;
  logic                      sweep_busy;
  logic                      p0_valid;
  logic [      `BR_VA_W-1:0] p0_pc;
  logic                      enq_valid;
  logic                      enq_ready;
  logic                      enq_room;
  logic                      tage_steal;
  logic [ `BR_FTQ_PTR_W-1:0] tail_ptr;
  logic [      `BR_VA_W-1:0] enq_start;
  logic [     `BR_REL_W-1:0] enq_end_rel;
  logic                      enq_br_valid;
  logic [     `BR_BRT_W-1:0] enq_br_type;
  logic                      enq_br_rvc;
  logic                      enq_taken;
  logic [      `BR_VA_W-1:0] enq_target;
  logic [`BR_NPC_META_W-1:0] enq_meta;
  logic                      bim_taken;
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

  br_npc u_dut (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (sq_valid),
      .sq_ptr       (sq_ptr),
      .sq_rel       (sq_rel),
      .sq_keep      (sq_keep),
      .sq_backend   (sq_backend),
      .sq_src       (sq_src),
      .sq_target    (sq_target),
      .fetch_hold   (fetch_hold),
      .sweep_busy   (sweep_busy),
      .p0_valid     (p0_valid),
      .p0_pc        (p0_pc),
      .p0_dropped   (),
      .p1_valid     (),
      .p1_offer     (),
      .p1_start     (),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq_room     (enq_room),
      .enq_start    (enq_start),
      .enq_end_rel  (enq_end_rel),
      .enq_br_valid (enq_br_valid),
      .enq_br_type  (enq_br_type),
      .enq_br_rvc   (enq_br_rvc),
      .enq_taken    (enq_taken),
      .enq_target   (enq_target),
      .enq_meta     (enq_meta),
      .p1_ret_pc    (),
      .tail_ptr     (tail_ptr),
      .p0_guess_end_rel(),
      .p0_guess_taken(),
      .p2_valid     (),
      .p2_ptr       (),
      .p2_start     (),
      .p2_end_rel   (),
      .p2_taken     (),
      .bim_taken    (bim_taken),
      .tage_steal   (tage_steal),
      .ras_top_valid(1'b0),
      .ras_top      ({`BR_VA_W{1'b0}}),
      .tr_valid     (tr_valid),
      .tr_start     (tr_start),
      .tr_br_valid  (tr_br_valid),
      .tr_br_off    (tr_br_off),
      .tr_br_type   (tr_br_type),
      .tr_br_rvc    (tr_br_rvc),
      .tr_taken     (tr_taken),
      .tr_target    (tr_target),
      .tr_mispred   (tr_mispred),
      .tr_meta      (tr_meta)
  );

  // FTQ side. The queue may refuse a block at will, except in a cycle after
  // it offered room.
  logic ready_wish;
  logic room_last;
  logic hold_last;
  logic steal_last;

  assign enq_ready = ready_wish || room_last;

  always @(posedge clk) begin
    room_last  <= !rst && enq_room;
    hold_last  <= fetch_hold;
    steal_last <= tage_steal && !sq_valid;
  end

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  task automatic finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_npc failed");
    $finish;
  endtask

  // Reference model of the two arrays, with the BTB kept by set and way and
  // the micro-BTB as 64 slots filled in turn

  localparam int UbtbSlots = 64;

  typedef struct {
    int unsigned rel;
    logic [`BR_BRT_W-1:0] kind;
    bit rvc;
    logic [`BR_VA_W-1:0] target;
    int slot;
  } branch_t;

  typedef struct {
    int unsigned end_rel;
    int ctr;
  } counter_t;

  typedef struct {
    int unsigned end_rel;
    bit br_valid;
    logic [`BR_BRT_W-1:0] kind;
    bit rvc;
    bit taken;
    logic [`BR_VA_W-1:0] target;
  } block_t;

  branch_t btb_model[logic [`BR_VA_W-1:0]];
  logic [`BR_VA_W-1:0] btb_owner[int];
  logic [15:0] ubtb_tag_of_slot[UbtbSlots];
  counter_t ubtb_slot[UbtbSlots];
  bit ubtb_used[UbtbSlots];
  int ubtb_next_slot = 0;
  bit ubtb_slot_predicted[UbtbSlots];
  bit ubtb_slot_trained[UbtbSlots];
  int ubtb_counter_checks = 0;
  logic [`BR_NPC_META_W-1:0] meta_seen[logic [`BR_VA_W-1:0]];

  function automatic int set_of(input logic [`BR_VA_W-1:0] start);
    return int'(start[14:5] ^ start[24:15] ^ {6'b0, start[4:1]});
  endfunction

  function automatic logic [15:0] ubtb_tag(input logic [`BR_VA_W-1:0] pc);
    return pc[16:1] ^ pc[32:17] ^ {1'b0, pc[47:33]};
  endfunction

  // Slot holding the tag of a block start, or -1
  function automatic int ubtb_find(input logic [`BR_VA_W-1:0] start);
    for (int i = 0; i < UbtbSlots; i++) begin
      if (ubtb_used[i] && ubtb_tag_of_slot[i] == ubtb_tag(start)) return i;
    end
    return -1;
  endfunction

  function automatic int slots_set(input bit marks[UbtbSlots]);
    int n = 0;
    foreach (marks[i]) n += marks[i];
    return n;
  endfunction

  function automatic void model_clear();
    btb_model.delete();
    btb_owner.delete();
    meta_seen.delete();
    foreach (ubtb_used[i]) ubtb_used[i] = 1'b0;
    ubtb_next_slot = 0;
  endfunction

  function automatic void btb_remove_slot(input int slot);
    if (btb_owner.exists(slot)) begin
      if (btb_model.exists(btb_owner[slot]) && btb_model[btb_owner[slot]].slot == slot) begin
        btb_model.delete(btb_owner[slot]);
      end
      btb_owner.delete(slot);
    end
  endfunction

  function automatic block_t predict(input logic [`BR_VA_W-1:0] start);
    block_t b;
    if (btb_model.exists(start)) begin
      b.end_rel = btb_model[start].rel + (btb_model[start].rvc ? 1 : 2);
      b.br_valid = 1'b1;
      b.kind = btb_model[start].kind;
      b.rvc = btb_model[start].rvc;
      b.target = btb_model[start].target;
      if (b.kind != `BR_BRT_COND) b.taken = 1'b1;
      else if (ubtb_find(start) >= 0 && ubtb_slot[ubtb_find(start)].end_rel == b.end_rel) begin
        b.taken = ubtb_slot[ubtb_find(start)].ctr >= 2;
        ubtb_slot_predicted[ubtb_find(start)] = 1'b1;
        ubtb_counter_checks++;
      end else b.taken = bim_taken;
    end else begin
      b.end_rel = 32;
      b.br_valid = 1'b0;
      b.kind = `BR_BRT_NONE;
      b.rvc = 1'b0;
      b.taken = 1'b0;
      b.target = '0;
    end
    return b;
  endfunction

  // Next block start after a block
  function automatic logic [`BR_VA_W-1:0] successor(input logic [`BR_VA_W-1:0] start,
                                                    input int unsigned end_rel, input bit taken,
                                                    input logic [`BR_VA_W-1:0] target);
    logic [`BR_VA_W-1:0] base;
    base = {start[`BR_VA_W-1:5], 5'b0};
    if (taken) return target;
    return base + `BR_VA_W'(end_rel * 2);
  endfunction

  // Monitor

  logic [`BR_VA_W-1:0] expect_start = ResetVector;
  bit expect_known = 1'b1;
  bit model_on = 1'b1;
  bit check_p0_after_squash = 1'b1;
  bit squash_last = 1'b0;
  logic [`BR_VA_W-1:0] squash_last_target;

  int enq_count = 0;
  int drop_count = 0;
  int resteer_count = 0;
  int since_reset = 0;
  int sweep_len = 0;
  int first_p0_cycle = -1;
  logic rst_last = 1'b0;
  logic [`BR_VA_W-1:0] first_p0_pc;
  logic [`BR_VA_W-1:0] log_start[$];
  longint log_cycle[$];

  always @(posedge clk) begin
    rst_last <= rst;
    if (rst) begin
      if (rst_last && (enq_valid || p0_valid || !sweep_busy))
        check(1'b0, "outputs not quiet after the first reset cycle");
      since_reset <= 0;
      sweep_len <= 0;
      first_p0_cycle <= -1;
      squash_last <= 1'b0;
      tail_ptr <= '0;
    end else begin
      since_reset <= since_reset + 1;
      if (sweep_busy) begin
        sweep_len <= sweep_len + 1;
        if (enq_valid || p0_valid) check(1'b0, "block offered during the sweep");
      end
      // The first P0 block that moves on: one offered in a squash dies there
      if (p0_valid && !sq_valid && !u_dut.p1_resteer && first_p0_cycle < 0) begin
        first_p0_cycle <= since_reset;
        first_p0_pc <= p0_pc;
      end
      if (u_dut.tr_drop) drop_count <= drop_count + 1;
      if (u_dut.p1_resteer) resteer_count <= resteer_count + 1;

      // First P0 cycle after a squash starts at its target
      if (squash_last && check_p0_after_squash && !sq_valid && !hold_last && !steal_last &&
          !u_dut.trq_steal_reg && !sweep_busy) begin
        check(p0_valid && p0_pc == squash_last_target, $sformatf(
              "P0 after squash: valid %0b pc %h, expected %h", p0_valid, p0_pc, squash_last_target
              ));
      end
      squash_last <= sq_valid;
      squash_last_target <= sq_target;
      if (enq_valid && enq_ready) tail_ptr <= tail_ptr + 1'b1;

      if (sq_valid) begin
        if (enq_valid) check(1'b0, "enqueue in a squash cycle");
        expect_start = sq_target;
        expect_known = 1'b1;
      end else if (enq_valid && enq_ready) begin
        block_t b;
        enq_count <= enq_count + 1;
        if (expect_known) begin
          check(enq_start == expect_start, $sformatf(
                "block start %h, expected %h", enq_start, expect_start));
        end
        if (model_on) begin
          b = predict(enq_start);
          check(
              enq_end_rel == b.end_rel && enq_br_valid == b.br_valid &&
                    enq_br_type == b.kind && enq_br_rvc == b.rvc && enq_taken == b.taken &&
                    (!b.br_valid || enq_target == b.target),
              $sformatf(
              "block %h: end %0d br %0b type %0d rvc %0b taken %0b target %h, expected end %0d br %0b type %0d rvc %0b taken %0b target %h",
              enq_start,
              enq_end_rel,
              enq_br_valid,
              enq_br_type,
              enq_br_rvc,
              enq_taken,
              enq_target,
              b.end_rel,
              b.br_valid,
              b.kind,
              b.rvc,
              b.taken,
              b.target
              ));
        end
        meta_seen[enq_start] = enq_meta;
        expect_start = successor(enq_start, enq_end_rel, enq_taken, enq_target);
        expect_known = 1'b1;
        log_start.push_back(enq_start);
        log_cycle.push_back(cycle);
      end
    end

    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      check(1'b0, "watchdog expired");
      finish();
    end
  end

  // Stimulus, driven on the falling edge

  task automatic step(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic idle_inputs();
    sq_valid = 1'b0;
    sq_ptr = '0;
    sq_rel = '0;
    sq_keep = 1'b0;
    sq_backend = 1'b0;
    sq_src = '0;
    sq_target = '0;
    tr_valid = 1'b0;
    tr_start = '0;
    tr_br_valid = 1'b0;
    tr_br_off = '0;
    tr_br_type = '0;
    tr_br_rvc = 1'b0;
    tr_taken = 1'b0;
    tr_target = '0;
    tr_mispred = 1'b0;
    tr_meta = '0;
  endtask

  // The valid outputs come from flops, so a reset shows on them only after
  // the next edge. A reset gate behind a flop would make them change here.
  task automatic do_reset(input int cycles);
    logic [2:0] outputs_before;
    @(negedge clk);
    outputs_before = {p0_valid, enq_valid, sweep_busy};
    rst = 1'b1;
    #1;
    check({p0_valid, enq_valid, sweep_busy} == outputs_before, $sformatf(
          "p0_valid, enq_valid, sweep_busy went from %b to %b as reset rose", outputs_before,
          {p0_valid, enq_valid, sweep_busy}));
    idle_inputs();
    step(cycles);
    rst = 1'b0;
    model_clear();
    expect_start = ResetVector;
    expect_known = 1'b1;
  endtask

  // Squash with no change to fetch_hold
  task automatic squash(input logic [`BR_VA_W-1:0] target);
    sq_valid = 1'b1;
    sq_target = target;
    sq_ptr = 6'($urandom_range(0, 23));
    sq_rel = 6'($urandom_range(0, 33));
    sq_keep = 1'($urandom);
    sq_backend = 1'($urandom);
    step(1);
    sq_valid = 1'b0;
  endtask

  // Stop prediction: a squash with fetch_hold, as a flush does
  task automatic freeze();
    fetch_hold = 1'b1;
    squash(ResetVector);
  endtask

  task automatic restart(input logic [`BR_VA_W-1:0] target);
    fetch_hold = 1'b0;
    squash(target);
  endtask

  // Train one block with a branch at halfword rel from its start window base
  task automatic train(input logic [`BR_VA_W-1:0] start, input int unsigned rel,
                       input logic [`BR_BRT_W-1:0] kind, input bit rvc, input bit taken,
                       input logic [`BR_VA_W-1:0] target, input bit mispred,
                       input int meta_in = -1);
    logic [4:0] off;
    bit fits;
    off = 5'({start[5], 4'b0} + rel);
    fits = target[47:31] == start[47:31];
    tr_valid = 1'b1;
    tr_start = start;
    tr_br_valid = 1'b1;
    tr_br_off = off;
    tr_br_type = kind;
    tr_br_rvc = rvc;
    tr_taken = taken;
    tr_target = target;
    tr_mispred = mispred;
    if (meta_in >= 0) tr_meta = 16'(meta_in);
    else tr_meta = meta_seen.exists(start) ? meta_seen[start] : '0;
    step(1);
    tr_valid = 1'b0;
    model_train(start, 1'b1, rel, kind, rvc, taken, target, mispred, tr_meta);
  endtask

  // Commit of a block that holds no branch
  task automatic train_no_branch(input logic [`BR_VA_W-1:0] start, input bit mispred);
    tr_valid = 1'b1;
    tr_start = start;
    tr_br_valid = 1'b0;
    tr_br_off = '0;
    tr_br_type = `BR_BRT_NONE;
    tr_br_rvc = 1'b0;
    tr_taken = 1'b0;
    tr_target = '0;
    tr_mispred = mispred;
    tr_meta = meta_seen.exists(start) ? meta_seen[start] : '0;
    step(1);
    tr_valid = 1'b0;
    model_train(start, 1'b0, 0, `BR_BRT_NONE, 1'b0, 1'b0, '0, mispred, tr_meta);
  endtask

  function automatic void model_train(
      input logic [`BR_VA_W-1:0] start, input bit br_valid, input int unsigned rel,
      input logic [`BR_BRT_W-1:0] kind, input bit rvc, input bit taken,
      input logic [`BR_VA_W-1:0] target, input bit mispred, input logic [`BR_NPC_META_W-1:0] meta);
    bit alloc;
    bit stale;
    bit predicted;
    int unsigned end_rel;
    int idx;
    int slot;
    alloc = br_valid && taken && (target[47:31] == start[47:31]);
    stale = !br_valid && !mispred;
    end_rel = rel + (rvc ? 1 : 2);

    // Micro-BTB: the entry is found by its tag, and meta[7] says whether it
    // predicted the block. Only then does its counter keep its history.
    idx = ubtb_find(start);
    predicted = meta[7] && idx >= 0;
    if (predicted && br_valid && ubtb_slot[idx].end_rel == end_rel) begin
      if (taken && ubtb_slot[idx].ctr < 3) ubtb_slot[idx].ctr++;
      if (!taken && ubtb_slot[idx].ctr > 0) ubtb_slot[idx].ctr--;
      ubtb_slot_trained[idx] = 1'b1;
    end else if (idx >= 0 && alloc) begin
      ubtb_slot[idx] = '{end_rel: end_rel, ctr: 2};
    end else if (predicted && stale) begin
      ubtb_used[idx] = 1'b0;
    end else if (idx < 0 && alloc) begin
      ubtb_tag_of_slot[ubtb_next_slot] = ubtb_tag(start);
      ubtb_used[ubtb_next_slot] = 1'b1;
      ubtb_slot[ubtb_next_slot] = '{end_rel: end_rel, ctr: 2};
      ubtb_next_slot = (ubtb_next_slot + 1) % UbtbSlots;
    end

    // BTB: written unless it already holds this branch and nothing was wrong
    slot = set_of(start) * 4 + int'(meta[14:13]);
    if (alloc && !(meta[15] && meta[12:8] == rel && !mispred)) begin
      btb_remove_slot(slot);
      if (btb_model.exists(start)) btb_remove_slot(btb_model[start].slot);
      btb_model[start] = '{rel: rel, kind: kind, rvc: rvc, target: target, slot: slot};
      btb_owner[slot]  = start;
    end
    if (meta[15] && stale) btb_remove_slot(slot);
  endfunction

  // Cycles from the first enqueue of start (from log index on) to the next
  function automatic int gap_after(input logic [`BR_VA_W-1:0] start, input int from);
    for (int i = from; i + 1 < log_start.size(); i++) begin
      if (log_start[i] == start) return int'(log_cycle[i+1] - log_cycle[i]);
    end
    return -1;
  endfunction

  function automatic int enq_between(input longint first, input longint last);
    int n = 0;
    foreach (log_cycle[i]) if (log_cycle[i] >= first && log_cycle[i] <= last) n++;
    return n;
  endfunction

  // Tests

  // Sweep length, reset vector and cold sequential blocks
  task automatic test_reset_vector();
    int start_count;
    $display("test: reset sweep and reset vector");
    ready_wish = 1'b1;
    enq_room = 1'b1;
    tage_steal = 1'b0;
    fetch_hold = 1'b0;
    bim_taken  = 1'b0;
    do_reset(4);
    start_count = log_start.size();
    step(SweepCycles + 4);
    check(sweep_len == SweepCycles, $sformatf("sweep lasted %0d cycles", sweep_len));
    check(first_p0_cycle == SweepCycles, $sformatf("first P0 block in cycle %0d", first_p0_cycle));
    check(first_p0_pc == ResetVector, $sformatf("first P0 block at %h", first_p0_pc));
    step(40);
    check(log_start.size() - start_count >= 40, "cold sequential blocks, one per cycle");
    check(log_start[start_count] == ResetVector, "first block at the reset vector");
  endtask

  // A squash in the first cycle after reset, or during the sweep, is held
  task automatic test_held_squash();
    logic [`BR_VA_W-1:0] first_target;
    logic [`BR_VA_W-1:0] late_target;
    int base;
    $display("test: squash held over the sweep");
    first_target = 48'h0000_8000_4002;
    do_reset(3);
    squash(first_target);
    step(SweepCycles + 4);
    check(first_p0_cycle == SweepCycles, $sformatf("first P0 block in cycle %0d", first_p0_cycle));
    check(first_p0_pc == first_target, $sformatf("held squash: P0 started at %h", first_p0_pc));

    // Two squashes during the sweep, the last one in its final cycle
    first_target = 48'h0000_8000_5000;
    late_target  = 48'h0000_8000_6016;
    do_reset(2);
    step(100);
    squash(first_target);
    step(SweepCycles - 102);
    check(sweep_busy, "sweep still busy in its last cycle");
    base = log_start.size();
    squash(late_target);
    step(6);
    check(first_p0_pc == late_target, $sformatf("last held squash: P0 started at %h", first_p0_pc));
    check(log_start.size() > base && log_start[base] == late_target,
          "first block at the late squash");

    // A squash in the first cycle after the sweep
    do_reset(2);
    step(SweepCycles);
    check(!sweep_busy, "sweep ended");
    squash(48'h0000_8000_7004);
    step(4);
    check(first_p0_pc == 48'h0000_8000_7004, $sformatf(
          "squash after the sweep: P0 started at %h", first_p0_pc));
  endtask

  // Training while the sweep owns the macros is queued, and overflow drops
  task automatic test_sweep_training();
    logic [`BR_VA_W-1:0] start;
    int drops_before;
    $display("test: training during the sweep");
    do_reset(2);
    drops_before = drop_count;
    for (int i = 0; i < 6; i++) begin
      train(48'h0000_8001_0000 + 48'(i * 64), 4, `BR_BRT_JAL, 1'b0, 1'b1,
            48'h0000_8001_8000 + 48'(i * 64), 1'b0);
    end
    step(SweepCycles);
    check(drop_count - drops_before == 2, $sformatf(
          "training dropped while the queue was full: %0d", drop_count - drops_before));

    // The last two reached the micro-BTB only
    for (int i = 4; i < 6; i++) begin
      start = 48'h0000_8001_0000 + 48'(i * 64);
      btb_remove_slot(btb_model[start].slot);
    end

    // The queue keeps working after the drops
    train(48'h0000_8001_0000 + 48'(6 * 64), 4, `BR_BRT_JAL, 1'b0, 1'b1,
          48'h0000_8001_8000 + 48'(6 * 64), 1'b0);
    step(4);
    for (int i = 0; i < 7; i++) begin
      squash(48'h0000_8001_0000 + 48'(i * 64));
      step(4);
    end
    do_reset(2);
    step(SweepCycles + 2);
  endtask

  // A block trained again keeps one micro-BTB entry, which takes the last
  // training, while the BTB holds two ways and the lowest wins. The repeated
  // first training, as a commit of the loop would give, makes them agree.
  task automatic test_duplicates();
    logic [`BR_VA_W-1:0] block;
    int base;
    bit all_loop;
    $display("test: duplicate entries");
    block = 48'h0000_8000_2800;
    model_on = 1'b0;
    freeze();
    train(block, 4, `BR_BRT_JAL, 1'b0, 1'b1, block, 1'b1, 0);
    train(48'h0000_8000_2a00, 4, `BR_BRT_JAL, 1'b0, 1'b1, 48'h0000_8000_2c00, 1'b1, 0);
    train(block, 6, `BR_BRT_JAL, 1'b0, 1'b1, 48'h0000_8000_2900, 1'b1, 16'h2000);
    train(block, 4, `BR_BRT_JAL, 1'b0, 1'b1, block, 1'b1, 16'h2000);
    step(6);
    base = log_start.size();
    restart(block);
    step(40);
    all_loop = log_start.size() >= base + 32;
    for (int i = 0; i < 32 && all_loop; i++) begin
      if (log_start[base+i] != block) all_loop = 1'b0;
    end
    check(all_loop, "the last micro-BTB training and the lowest way predict the loop");
    check(int'(log_cycle[base+31] - log_cycle[base]) == 31, "duplicate entries: no bubble");

    // What the arrays now give for the block
    btb_remove_slot(btb_model[block].slot);
    btb_model[block] = '{
        rel: 4,
        kind: `BR_BRT_JAL,
        rvc: 1'b0,
        target: block,
        slot: set_of(block) * 4
    };
    btb_owner[set_of(block)*4] = block;
    model_on = 1'b1;
  endtask

  // A trained loop predicts one block per cycle
  task automatic test_zero_bubble();
    logic [`BR_VA_W-1:0] loop_start;
    logic [`BR_VA_W-1:0] first_block;
    logic [`BR_VA_W-1:0] second_block;
    longint start_cycle;
    int base;
    int blocks;
    $display("test: zero-bubble taken loop");
    loop_start = 48'h0000_8000_1000;
    freeze();
    train(loop_start, 8, `BR_BRT_COND, 1'b0, 1'b1, loop_start, 1'b1);
    step(8);
    base = log_start.size();
    restart(loop_start);
    step(4);
    start_cycle = cycle;
    step(64);
    blocks = enq_between(start_cycle, start_cycle + 63);
    check(blocks == 64, $sformatf("one-block loop: %0d blocks in 64 cycles", blocks));
    check(gap_after(loop_start, base) == 1, "no bubble after the loop branch");

    // Two-block loop: c.j at rel 3 to a mid-window block whose beq returns
    first_block  = 48'h0000_8000_1100;
    second_block = 48'h0000_8000_1226;
    freeze();
    train(first_block, 3, `BR_BRT_JAL, 1'b1, 1'b1, second_block, 1'b1);
    train(second_block, 20, `BR_BRT_COND, 1'b0, 1'b1, first_block, 1'b1);
    step(8);
    restart(first_block);
    step(4);
    start_cycle = cycle;
    step(64);
    blocks = enq_between(start_cycle, start_cycle + 63);
    check(blocks == 64, $sformatf("two-block loop: %0d blocks in 64 cycles", blocks));

    // Strongly taken survives one not-taken commit, the second turns it
    freeze();
    train(loop_start, 8, `BR_BRT_COND, 1'b0, 1'b1, loop_start, 1'b0);
    train(loop_start, 8, `BR_BRT_COND, 1'b0, 1'b0, loop_start, 1'b1);
    step(4);
    base = log_start.size();
    restart(loop_start);
    step(8);
    check(log_start.size() > base + 1 && log_start[base+1] == loop_start,
          "counter keeps the loop taken");
    freeze();
    train(loop_start, 8, `BR_BRT_COND, 1'b0, 1'b0, loop_start, 1'b1);
    step(8);
    base = log_start.size();
    restart(loop_start);
    step(8);
    check(log_start.size() > base + 1 && log_start[base+1] == loop_start + 48'd20,
          "counter predicts the loop exit");
    check(gap_after(loop_start, base) == 1, "no bubble after a not-taken branch");
  endtask

  // The micro-BTB lost the block but the BTB has it: one bubble
  task automatic test_disagreement();
    logic [`BR_VA_W-1:0] block;
    logic [`BR_VA_W-1:0] target;
    logic [`BR_VA_W-1:0] alias_block;
    int base;
    int resteers;
    $display("test: BTB and micro-BTB disagree");
    block  = 48'h0000_8000_3000;
    target = 48'h0000_8000_5010;
    freeze();
    train(block, 6, `BR_BRT_JAL, 1'b0, 1'b1, target, 1'b1);

    // 64 newer blocks push it out of the micro-BTB
    for (int i = 0; i < 64; i++) begin
      train(48'h0000_8000_8000 + 48'(i * 64), 0, `BR_BRT_JAL, 1'b0, 1'b1,
            48'h0000_8002_0000 + 48'(i * 64), 1'b1);
    end
    step(8);
    base = log_start.size();
    resteers = resteer_count;
    restart(block);
    step(8);
    check(log_start.size() > base + 1 && log_start[base] == block && log_start[base+1] == target,
          "BTB block and its target enqueued");
    check(gap_after(block, base) == 2, $sformatf(
          "micro-BTB miss, BTB hit costs one bubble: gap %0d", gap_after(block, base)));
    check(resteer_count - resteers == 1, "one re-steer");

    // Now the reverse: a block in the set's way 0 replaces the entry in
    // the BTB only, so the micro-BTB hits and the BTB misses.
    block = 48'h0000_8000_3400;
    alias_block = block ^ 48'h8020;
    freeze();
    train(block, 10, `BR_BRT_JAL, 1'b0, 1'b1, target, 1'b1);
    train(alias_block, 12, `BR_BRT_JAL, 1'b0, 1'b1, target, 1'b1);
    step(8);
    base = log_start.size();
    resteers = resteer_count;
    restart(block);
    step(8);
    check(
        log_start.size() > base + 1 && log_start[base] == block &&
              log_start[base+1] == block + 48'd64,
        "BTB miss gives a size-limited block");
    check(gap_after(block, base) == 2, $sformatf(
          "micro-BTB hit, BTB miss costs one bubble: gap %0d", gap_after(block, base)));
    check(resteer_count - resteers == 1, "one re-steer");

    // A block that commits with no branch clears its stale entries
    block = 48'h0000_8000_3800;
    freeze();
    train(block, 5, `BR_BRT_JAL, 1'b0, 1'b1, 48'h0000_8000_3a00, 1'b1);
    step(4);
    restart(block);
    step(4);
    check(meta_seen.exists(block) && meta_seen[block][15] && meta_seen[block][7],
          "block predicted from both arrays");
    freeze();
    train_no_branch(block, 1'b0);
    step(4);
    base = log_start.size();
    resteers = resteer_count;
    restart(block);
    step(6);
    check(log_start.size() > base + 1 && log_start[base+1] == block + 48'd64,
          "cleared block is size-limited");
    check(resteer_count == resteers, "no re-steer once both arrays are cleared");
  endtask

  // FTQ full: P1 and P0 hold, nothing is lost or repeated
  task automatic test_backpressure();
    int blocks_before;
    $display("test: FTQ backpressure");
    // The micro-BTB lost both loop blocks to the previous test
    freeze();
    train(48'h0000_8000_1100, 3, `BR_BRT_JAL, 1'b1, 1'b1, 48'h0000_8000_1226, 1'b0);
    train(48'h0000_8000_1226, 20, `BR_BRT_COND, 1'b0, 1'b1, 48'h0000_8000_1100, 1'b0);
    step(4);
    restart(48'h0000_8000_1100);
    blocks_before = enq_count;
    for (int i = 0; i < 400; i++) begin
      ready_wish = ($urandom_range(0, 99) < 45);
      enq_room = ($urandom_range(0, 99) < 45);
      step(1);
    end
    ready_wish = 1'b1;
    enq_room = 1'b1;
    tage_steal = 1'b0;
    check(enq_count - blocks_before > 100, $sformatf(
          "blocks under backpressure: %0d", enq_count - blocks_before));
    restart(48'h0000_8000_9002);
    for (int i = 0; i < 200; i++) begin
      ready_wish = ($urandom_range(0, 99) < 30);
      enq_room = ($urandom_range(0, 99) < 30);
      step(1);
    end
    ready_wish = 1'b1;
    enq_room = 1'b1;
    tage_steal = 1'b0;
    step(4);
  endtask

  // Squashes at random times, with and without backpressure and hold
  task automatic test_squash();
    logic [`BR_VA_W-1:0] targets[$];
    logic [`BR_VA_W-1:0] target;
    int hold_base;
    $display("test: squash restarts");
    targets = '{
        48'h0000_8000_1000,
        48'h0000_8000_1100,
        48'h0000_8000_1226,
        48'h0000_8000_3000,
        48'h0000_8000_8040
    };
    for (int i = 0; i < 300; i++) begin
      ready_wish = ($urandom_range(0, 99) < 80);
      enq_room = ($urandom_range(0, 99) < 60);
      tage_steal = ($urandom_range(0, 99) < 5);
      if ($urandom_range(0, 99) < 15) begin
        if ($urandom_range(0, 1) == 0) target = targets[$urandom_range(0, targets.size()-1)];
        else target = {16'h0000, 16'h8000, 4'h0, 11'($urandom), 1'b0};
        squash(target);
      end else begin
        step(1);
      end
    end
    ready_wish = 1'b1;
    enq_room = 1'b1;
    tage_steal = 1'b0;

    // Held while a flush runs
    fetch_hold = 1'b1;
    squash(48'h0000_8000_1100);
    hold_base = enq_count;
    step(12);
    check(enq_count == hold_base, "no block while fetch_hold is high");
    fetch_hold = 1'b0;
    step(1);
    check(p0_valid && p0_pc == 48'h0000_8000_1100, "P0 resumes at the target after the hold");
    step(4);

    // Hold raised with a block waiting in P1
    ready_wish = 1'b0;
    enq_room = 1'b0;
    step(3);
    fetch_hold = 1'b1;
    step(1);
    ready_wish = 1'b1;
    enq_room = 1'b1;
    step(5);
    fetch_hold = 1'b0;
    step(8);
  endtask

  // Training writes meet a loop reading the same macros
  task automatic test_training_pressure();
    logic [`BR_VA_W-1:0] loop_start;
    longint start_cycle;
    int blocks;
    int drops_before;
    $display("test: training queue under load");
    drops_before = drop_count;
    check_p0_after_squash = 1'b0;

    // The two-block loop reads banks 0 and 2 and the writes go to bank 0
    restart(48'h0000_8000_1100);
    step(4);
    start_cycle = cycle;
    for (int i = 0; i < 24; i++) begin
      train(48'h0000_8004_4000 + 48'(i * 128), 2, `BR_BRT_JAL, 1'b0, 1'b1,
            48'h0000_8007_0000 + 48'(i * 128), 1'b1);
      step(1);
    end
    blocks = enq_between(start_cycle, start_cycle + 47);
    $display("  two-block loop with a write every other cycle: %0d blocks in 48 cycles", blocks);
    check(blocks == 48, $sformatf("writes fit beside the two-block loop: %0d of 48", blocks));

    // A one-block loop in bank 0 leaves no free cycle, so a burst steals
    loop_start = 48'h0000_8000_1800;
    freeze();
    train(loop_start, 30, `BR_BRT_COND, 1'b1, 1'b1, loop_start, 1'b1);
    step(8);
    restart(loop_start);
    step(4);
    start_cycle = cycle;
    for (int i = 0; i < 16; i++) begin
      train(48'h0000_8006_4000 + 48'(i * 128), 2, `BR_BRT_JAL, 1'b0, 1'b1,
            48'h0000_8007_0000 + 48'(i * 128), 1'b1);
    end
    step(64);
    blocks = enq_between(start_cycle, start_cycle + 79);
    $display("  one-block loop over 16 back-to-back writes: %0d blocks in 80 cycles", blocks);
    check(blocks == 64, $sformatf("each write costs the loop one block: %0d of 80", blocks));
    start_cycle = cycle;
    step(32);
    blocks = enq_between(start_cycle, start_cycle + 31);
    check(blocks == 32, $sformatf("loop back to full rate after the burst: %0d of 32", blocks));
    check(drop_count == drops_before, "no training dropped after the sweep");
    check_p0_after_squash = 1'b1;

    // The trained blocks are now predicted from both arrays
    freeze();
    step(4);
    restart(48'h0000_8004_4000 + 48'(5 * 128));
    step(6);
  endtask

  // Reset in the middle of traffic clears everything the arrays learned
  task automatic test_reset_in_traffic();
    int base;
    $display("test: reset during traffic");
    restart(48'h0000_8000_1000);
    step(5);
    train(48'h0000_8000_2000, 4, `BR_BRT_JAL, 1'b0, 1'b1, 48'h0000_8000_2200, 1'b1);
    train(48'h0000_8000_2040, 4, `BR_BRT_JAL, 1'b0, 1'b1, 48'h0000_8000_2200, 1'b1);
    do_reset(3);
    step(SweepCycles + 2);
    check(first_p0_pc == ResetVector, "after reset P0 starts at the reset vector");
    base = log_start.size();
    squash(48'h0000_8000_1000);
    step(6);
    check(log_start.size() > base && log_start[base] == 48'h0000_8000_1000,
          "block after reset enqueued");
  endtask

  // Conditional loops spread over the micro-BTB, each trained down and up
  // from commits that carry the meta of its last prediction
  task automatic test_counter_slots();
    logic [`BR_VA_W-1:0] block;
    int trained_before;
    $display("test: micro-BTB counters in many slots");
    trained_before = slots_set(ubtb_slot_trained);
    freeze();
    for (int k = 0; k < 12; k++) begin
      block = 48'h0000_8000_4000 + 48'(k * 'h140);
      train(block, 6 + 2 * (k % 4), `BR_BRT_COND, 1'b0, 1'b1, block, 1'b1);
    end
    step(4);
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 12; k++) begin
        block = 48'h0000_8000_4000 + 48'(k * 'h140);
        restart(block);
        step(5);
        freeze();
        train(block, 6 + 2 * (k % 4), `BR_BRT_COND, 1'b0, (round + k) % 3 == 0, block, 1'b1);
        step(2);
      end
    end
    $display("  slots with trained counters: %0d before, %0d after", trained_before,
             slots_set(ubtb_slot_trained));
    check(slots_set(ubtb_slot_trained) >= trained_before + 8,
          "counters trained in the slots of the twelve loops");
  endtask

  // Random training, squashes, hold and backpressure. Only the block chain
  // and the checker are checked here, not the exact prediction.
  task automatic test_random();
    logic [`BR_VA_W-1:0] starts[16];
    int unsigned rels[16];
    logic [`BR_BRT_W-1:0] kinds[16];
    bit rvcs[16];
    logic [`BR_VA_W-1:0] targets[16];
    int pick;
    int blocks_before;
    $display("test: random traffic");
    model_on = 1'b0;
    check_p0_after_squash = 1'b0;
    for (int i = 0; i < 16; i++) begin
      starts[i] = 48'h0000_8010_0000 + 48'($urandom_range(0, 4095) * 2);
      rels[i] = $urandom_range(starts[i][4:1], 31);
      kinds[i] = 3'($urandom_range(1, 6));
      rvcs[i] = 1'($urandom);
      targets[i] = 48'h0000_8010_0000 + 48'($urandom_range(0, 4095) * 2);
    end
    blocks_before = enq_count;
    for (int i = 0; i < 3000; i++) begin
      ready_wish = ($urandom_range(0, 99) < 85);
      enq_room = ($urandom_range(0, 99) < 70);
      tage_steal = ($urandom_range(0, 99) < 4);
      bim_taken = 1'($urandom);
      fetch_hold = ($urandom_range(0, 99) < 3);
      pick = $urandom_range(0, 15);
      if ($urandom_range(0, 99) < 20) begin
        tr_valid = 1'b1;
        tr_start = starts[pick];
        tr_br_valid = 1'b1;
        tr_br_off = 5'({starts[pick][5], 4'b0} + rels[pick]);
        tr_br_type = kinds[pick];
        tr_br_rvc = rvcs[pick];
        tr_taken = (kinds[pick] != `BR_BRT_COND) || ($urandom_range(0, 99) < 70);
        tr_target = targets[pick];
        tr_mispred = 1'($urandom);
        tr_meta = meta_seen.exists(starts[pick]) ? meta_seen[starts[pick]] : 16'($urandom);
      end else if ($urandom_range(0, 99) < 5) begin
        tr_valid = 1'b1;
        tr_start = starts[pick];
        tr_br_valid = 1'b0;
        tr_taken = 1'b0;
        tr_mispred = 1'b0;
        tr_meta = meta_seen.exists(starts[pick]) ? meta_seen[starts[pick]] : '0;
      end
      if ($urandom_range(0, 99) < 4) begin
        sq_valid  = 1'b1;
        sq_target = ($urandom_range(0, 1) == 0) ? starts[$urandom_range(0, 15)] : targets[pick];
      end
      step(1);
      tr_valid = 1'b0;
      sq_valid = 1'b0;
    end
    fetch_hold = 1'b0;
    ready_wish = 1'b1;
    enq_room = 1'b1;
    tage_steal = 1'b0;
    step(20);
    check(enq_count - blocks_before > 1000, $sformatf(
          "random traffic blocks: %0d", enq_count - blocks_before));
    model_on = 1'b1;
    check_p0_after_squash = 1'b1;
  endtask

  initial begin
    idle_inputs();
    ready_wish = 1'b1;
    enq_room = 1'b1;
    tage_steal = 1'b0;
    fetch_hold = 1'b0;
    bim_taken  = 1'b0;

    test_reset_vector();
    test_held_squash();
    test_sweep_training();
    test_zero_bubble();
    test_duplicates();
    test_disagreement();
    test_backpressure();
    test_squash();
    test_training_pressure();
    test_reset_in_traffic();
    test_counter_slots();
    test_random();

    $display("training drops outside the sweep test: %0d, re-steers: %0d", drop_count - 2,
             resteer_count);

    // The counter model must follow entries beyond the first slot
    $display("micro-BTB counters: %0d directions checked from %0d slots, counters trained in %0d slots",
             ubtb_counter_checks, slots_set(ubtb_slot_predicted), slots_set(ubtb_slot_trained));
    check(slots_set(ubtb_slot_predicted) >= 4 && slots_set(ubtb_slot_trained) >= 4,
          "micro-BTB counter model follows several slots");
    finish();
  end

endmodule
