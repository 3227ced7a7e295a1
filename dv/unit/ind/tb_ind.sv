// Unit testbench for br_ind: return stack against a model, ITTAGE on a switch
// and on allocations that find no free table
`include "br_defs.vh"

module tb_ind;

  localparam int FtqDepth = `BR_FTQ_DEPTH;
  localparam int RasDepth = 32;
  localparam int SweepCycles = `BR_SWEEP_CYCLES;
  localparam int RasCycles = 20000;
  localparam int SwitchIterations = 1500;
  localparam int LearnWindow = 300;
  localparam int BackendDelay = 12;
  localparam int CommitAge = 6;

  logic clk = 1'b0;
  logic rst;

  always #5 clk = ~clk;

  // DUT ports
  logic                     sq_valid;
  logic [`BR_FTQ_PTR_W-1:0] sq_ptr;
  logic [    `BR_REL_W-1:0] sq_rel;
  logic                     sq_keep;
  logic                     sq_backend;
  logic [  `BR_SQSRC_W-1:0] sq_src;
  logic [     `BR_VA_W-1:0] sq_target;
  logic [    `BR_BRT_W-1:0] sq_brtype;
  logic [     `BR_VA_W-1:0] sq_ret_pc;
  logic [     `BR_VA_W-1:0] late_ret_pc = '0;
  logic                     p0_valid;
  logic [     `BR_VA_W-1:0] p0_pc;
  logic                     p0_dropped = 1'b0;
  logic                     drop_next = 1'b0;
  logic                     p1_offer;
  logic                     enq_ready;
  logic [`BR_FTQ_PTR_W-1:0] p1_ptr;
  logic                     p1_br_valid;
  logic [    `BR_BRT_W-1:0] p1_br_type;
  logic                     p1_taken;
  logic [     `BR_VA_W-1:0] p1_ret_pc;
  logic [     `BR_VA_W-1:0] p1_target;
  logic                     ras_top_valid;
  logic [     `BR_VA_W-1:0] ras_top;
  logic                     ov_valid;
  logic [`BR_FTQ_PTR_W-1:0] ov_ptr;
  logic                     ov_taken;
  logic [     `BR_VA_W-1:0] ov_target;
  logic                     tr_valid;
  logic [`BR_FTQ_PTR_W-1:0] tr_ptr;
  logic [    `BR_BRT_W-1:0] tr_br_type;
  logic                     tr_taken;
  logic [     `BR_VA_W-1:0] tr_target;
  logic                     tr_mispred;

  br_ind u_dut (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (sq_valid),
      .sq_ptr       (sq_ptr),
      .sq_rel       (sq_rel),
      .sq_keep      (sq_keep),
      .sq_backend   (sq_backend),
      .sq_src       (sq_src),
      .sq_target    (sq_target),
      .sq_brtype    (sq_brtype),
      .sq_ret_pc    (sq_ret_pc),
      .p0_valid     (p0_valid),
      .p0_pc        (p0_pc),
      .p0_dropped   (p0_dropped),
      .p1_offer     (p1_offer),
      .enq_ready    (enq_ready),
      .p1_ptr       (p1_ptr),
      .enq_br_valid (p1_br_valid),
      .enq_br_type  (p1_br_type),
      .enq_taken    (p1_taken),
      .p1_ret_pc    (p1_ret_pc),
      .enq_target   (p1_target),
      .ras_top_valid(ras_top_valid),
      .ras_top      (ras_top),
      .ov_valid     (ov_valid),
      .ov_ptr       (ov_ptr),
      .ov_taken     (ov_taken),
      .ov_target    (ov_target),
      .tr_valid     (tr_valid),
      .tr_ptr       (tr_ptr),
      .tr_br_type   (tr_br_type),
      .tr_taken     (tr_taken),
      .tr_target    (tr_target),
      .tr_mispred   (tr_mispred)
  );

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // The predictor reports a re-steer kill from a flop in the cycle after the
  // read. The history depends on it at once, so it must settle before the
  // checks that run after each edge.
  always @(posedge clk) p0_dropped <= drop_next;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  task automatic finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ind failed");
    $finish;
  endtask

  function automatic bit is_call(input logic [`BR_BRT_W-1:0] kind);
    return (kind == `BR_BRT_CALL) || (kind == `BR_BRT_ICALL);
  endfunction

  function automatic bit is_indirect(input logic [`BR_BRT_W-1:0] kind);
    return (kind == `BR_BRT_JALR) || (kind == `BR_BRT_ICALL);
  endfunction

  function automatic logic [`BR_FTQ_PTR_W-1:0] ptr_inc(input logic [`BR_FTQ_PTR_W-1:0] p);
    if (p[`BR_FTQ_IDX_W-1:0] == FtqDepth - 1) return {~p[`BR_FTQ_PTR_W-1], {`BR_FTQ_IDX_W{1'b0}}};
    return p + 1'b1;
  endfunction

  // Return stack model: top pointer, depth, and the top entry with its
  // neighbours below and above saved per FTQ entry

  logic [`BR_VA_W-1:0] ras_stack[RasDepth];
  int ras_ptr;
  int ras_count;
  logic [`BR_VA_W-1:0] ras_top_model;

  typedef struct {
    bit valid;
    int ptr;
    int count;
    logic [`BR_VA_W-1:0] top;
    logic [`BR_VA_W-1:0] above;
    logic [`BR_VA_W-1:0] below;
  } ras_ckpt_t;

  ras_ckpt_t ras_ckpt[FtqDepth];

  int overflows;
  int underflows;
  int reapplied_calls;
  int reapplied_returns;
  int ras_checks;

  function automatic void ras_reset();
    ras_ptr = 0;
    ras_count = 0;
    ras_top_model = '0;
    foreach (ras_ckpt[i]) ras_ckpt[i].valid = 1'b0;
  endfunction

  function automatic void ras_push(input logic [`BR_VA_W-1:0] pc);
    if (ras_count == RasDepth) overflows++;
    ras_ptr = (ras_ptr + 1) % RasDepth;
    ras_stack[ras_ptr] = pc;
    ras_top_model = pc;
    if (ras_count < RasDepth) ras_count++;
  endfunction

  function automatic void ras_pop();
    if (ras_count == 0) begin
      underflows++;
      return;
    end
    ras_ptr = (ras_ptr + RasDepth - 1) % RasDepth;
    ras_count--;
    ras_top_model = ras_stack[ras_ptr];
  endfunction

  function automatic void ras_apply(input bit br_valid, input logic [`BR_BRT_W-1:0] kind,
                                    input logic [`BR_VA_W-1:0] ret_pc);
    if (!br_valid) return;
    if (is_call(kind)) ras_push(ret_pc);
    else if (kind == `BR_BRT_RET) ras_pop();
  endfunction

  function automatic void ras_save(input int idx);
    ras_ckpt[idx].valid = 1'b1;
    ras_ckpt[idx].ptr   = ras_ptr;
    ras_ckpt[idx].count = ras_count;
    ras_ckpt[idx].top   = ras_top_model;
    ras_ckpt[idx].above = ras_stack[(ras_ptr+1)%RasDepth];
    ras_ckpt[idx].below = ras_stack[(ras_ptr+RasDepth-1)%RasDepth];
  endfunction

  function automatic void ras_restore(input int idx);
    if (ras_ckpt[idx].valid) begin
      ras_ptr = ras_ckpt[idx].ptr;
      ras_count = ras_ckpt[idx].count;
      ras_top_model = ras_ckpt[idx].top;
      ras_stack[(ras_ptr+1)%RasDepth] = ras_ckpt[idx].above;
      ras_stack[(ras_ptr+RasDepth-1)%RasDepth] = ras_ckpt[idx].below;
    end else begin
      ras_ptr = 0;
      ras_count = 0;
      ras_top_model = '0;
      ras_stack[1] = '0;
      ras_stack[RasDepth-1] = '0;
    end
    ras_stack[ras_ptr] = ras_top_model;
  endfunction

  // Blocks and the queue model

  typedef struct {
    logic [`BR_VA_W-1:0] pc;
    bit br_valid;
    logic [`BR_BRT_W-1:0] kind;
    bit taken;
    logic [`BR_VA_W-1:0] target;
    logic [`BR_VA_W-1:0] fall;
    logic [`BR_VA_W-1:0] actual;
    bit on_path;
    logic [`BR_FTQ_PTR_W-1:0] ptr;
    longint enq_cycle;
    logic [`BR_VA_W-1:0] final_target;
    bit resolved;
    int path_len;
  } block_t;

  block_t ftq[$];
  logic [`BR_FTQ_PTR_W-1:0] tail;

  bit p1_has;
  block_t p1_block;
  logic [`BR_VA_W-1:0] next_pc;
  bit next_on_path;

  // Path history model: block starts that left P0 and survived. The DUT
  // history must be the 4-bit folds of the last 16, newest first.
  localparam int HistSymbols = 16;
  logic [`BR_VA_W-1:0] path_pcs[$];
  int path_checks;

  function automatic logic [3:0] path_symbol(input logic [`BR_VA_W-1:0] pc);
    logic [3:0] s;
    s = '0;
    for (int b = 1; b <= 16; b++) s[(b-1)%4] ^= pc[b];
    return s;
  endfunction

  function automatic logic [4*HistSymbols-1:0] path_expected();
    logic [4*HistSymbols-1:0] h;
    h = '0;
    for (int k = 0; k < HistSymbols && k < path_pcs.size(); k++)
    h[4*k+:4] = path_symbol(path_pcs[path_pcs.size()-1-k]);
    return h;
  endfunction

  // Back-end squash waiting for its block
  bit backend_pending;
  logic [`BR_FTQ_PTR_W-1:0] backend_ptr;
  longint backend_due;

  function automatic logic [`BR_VA_W-1:0] predicted_next(input block_t b);
    return (b.br_valid && b.taken) ? b.target : b.fall;
  endfunction

  // Test mode: 0 random return-stack traffic, 1 the switch program
  int mode;
  int call_pct;
  int ret_pct;
  int squash_pct;

  // Switch program: a two-level decision picks a case, three common blocks
  // follow, and the dispatch block jumps through the table to the case.
  localparam logic [`BR_VA_W-1:0] PcHead = 48'h0000_1000_0100;
  localparam logic [`BR_VA_W-1:0] PcA0 = 48'h0000_1000_0220;
  localparam logic [`BR_VA_W-1:0] PcA1 = 48'h0000_1000_0340;
  localparam logic [`BR_VA_W-1:0] PcC0 = 48'h0000_1000_0460;
  localparam logic [`BR_VA_W-1:0] PcC1 = 48'h0000_1000_0580;
  localparam logic [`BR_VA_W-1:0] PcF1 = 48'h0000_1000_0700;
  localparam logic [`BR_VA_W-1:0] PcF2 = 48'h0000_1000_0740;
  localparam logic [`BR_VA_W-1:0] PcF3 = 48'h0000_1000_0780;
  localparam logic [`BR_VA_W-1:0] PcDispatch = 48'h0000_1000_07c0;
  // Case 0 sits right after the dispatch jump, which then commits as not
  // taken
  localparam logic [`BR_VA_W-1:0] PcCase[4] = '{
      48'h0000_1000_0900,
      48'h0000_1000_0a20,
      48'h0000_1000_0b40,
      48'h0000_1000_0c60
  };

  int cur_case;
  logic [`BR_VA_W-1:0] btb_dispatch_target;

  // Switch statistics
  int dispatch_commits;
  int dispatch_wrong;
  int window_wrong;
  int overrides_seen;
  int iterations_done;

  function automatic block_t make_block(input logic [`BR_VA_W-1:0] pc, input bit on_path);
    block_t b;
    int roll;
    b = '{default: '0};
    b.pc = pc;
    b.on_path = on_path;
    if (mode == 0) begin
      roll = $urandom_range(99);
      b.br_valid = 1'b1;
      b.taken = 1'b1;
      if (roll < call_pct) b.kind = ($urandom_range(1) != 0) ? `BR_BRT_CALL : `BR_BRT_ICALL;
      else if (roll < call_pct + ret_pct) b.kind = `BR_BRT_RET;
      else begin
        case ($urandom_range(
            3
        ))
          0: begin
            b.br_valid = 1'b0;
            b.kind = `BR_BRT_NONE;
            b.taken = 1'b0;
          end
          1: begin
            b.kind  = `BR_BRT_COND;
            b.taken = $urandom_range(1);
          end
          2: b.kind = `BR_BRT_JAL;
          default: b.kind = `BR_BRT_JALR;
        endcase
      end
      b.target = {$urandom(), $urandom_range(65535), 1'b0};
      b.fall   = {$urandom(), $urandom_range(65535), 1'b0};
      b.actual = predicted_next(b);
      return b;
    end

    b.br_valid = 1'b1;
    b.taken = 1'b1;
    case (pc)
      PcHead: begin
        if (on_path) cur_case = $urandom_range(3);
        b.kind   = `BR_BRT_COND;
        b.target = PcA1;
        b.fall   = PcA0;
        b.taken  = on_path ? cur_case[0] : $urandom_range(1);
      end
      PcA0, PcA1: begin
        b.kind   = `BR_BRT_COND;
        b.target = PcC1;
        b.fall   = PcC0;
        b.taken  = on_path ? cur_case[1] : $urandom_range(1);
      end
      PcC0, PcC1: begin
        b.kind   = `BR_BRT_JAL;
        b.target = PcF1;
        b.fall   = pc + 48'h10;
      end
      PcF1, PcF2, PcF3: begin
        b.br_valid = 1'b0;
        b.kind = `BR_BRT_NONE;
        b.taken = 1'b0;
        b.fall = pc + 48'h40;
      end
      PcDispatch: begin
        b.kind   = `BR_BRT_JALR;
        b.target = btb_dispatch_target;
        b.fall   = pc + 48'h4;
      end
      default: begin
        // A case block, or any other address reached on a wrong path
        b.kind   = `BR_BRT_JAL;
        b.target = PcHead;
        b.fall   = pc + 48'h8;
      end
    endcase
    b.actual = (pc == PcDispatch) ? PcCase[cur_case] : predicted_next(b);
    return b;
  endfunction

  // One cycle of the pipeline model. Inputs change one time unit after the
  // clock edge, when the registered outputs of the DUT are settled.

  task automatic idle_inputs();
    sq_valid = 1'b0;
    sq_ptr = '0;
    sq_rel = '0;
    sq_keep = 1'b0;
    sq_backend = 1'b0;
    sq_src = `BR_SQSRC_BACKEND;
    sq_target = '0;
    sq_brtype = `BR_BRT_NONE;
    // The return address follows its squash by one cycle
    sq_ret_pc = late_ret_pc;
    late_ret_pc = '0;
    p0_valid = 1'b0;
    p0_pc = '0;
    drop_next = 1'b0;
    p1_offer = 1'b0;
    enq_ready = 1'b1;
    p1_ptr = '0;
    p1_br_valid = 1'b0;
    p1_br_type = `BR_BRT_NONE;
    p1_taken = 1'b0;
    p1_ret_pc = '0;
    p1_target = '0;
    tr_valid = 1'b0;
    tr_ptr = '0;
    tr_br_type = `BR_BRT_NONE;
    tr_taken = 1'b0;
    tr_target = '0;
    tr_mispred = 1'b0;
  endtask

  function automatic int ftq_find(input logic [`BR_FTQ_PTR_W-1:0] ptr);
    foreach (ftq[i]) if (ftq[i].ptr == ptr) return i;
    return -1;
  endfunction

  // Squash at queue position pos
  task automatic squash(input int pos, input bit keep, input logic [`BR_BRT_W-1:0] kind,
                        input logic [`BR_VA_W-1:0] ret_pc, input logic [`BR_VA_W-1:0] target,
                        input bit backend, input bit restart_on_path);
    int idx;
    idx = int'(ftq[pos].ptr[`BR_FTQ_IDX_W-1:0]);
    sq_valid = 1'b1;
    sq_ptr = ftq[pos].ptr;
    sq_rel = 6'($urandom_range(31));
    sq_keep = keep;
    sq_backend = backend;
    sq_src = backend ? `BR_SQSRC_BACKEND : `BR_SQSRC_OVERRIDE;
    sq_target = target;
    sq_brtype = keep ? kind : `BR_BRT_NONE;
    late_ret_pc = ret_pc;

    ras_restore(idx);
    if (keep && is_call(kind)) reapplied_calls++;
    if (keep && kind == `BR_BRT_RET) reapplied_returns++;
    if (keep) ras_apply(1'b1, kind, ret_pc);

    while (ftq.size() > pos + 1) void'(ftq.pop_back());
    while (path_pcs.size() > ftq[pos].path_len) void'(path_pcs.pop_back());
    tail = ptr_inc(ftq[pos].ptr);
    ftq[pos].final_target = target;
    if (backend) ftq[pos].resolved = 1'b1;
    if (backend_pending && ftq_find(backend_ptr) < 0) backend_pending = 1'b0;

    p1_has = 1'b0;
    next_pc = target;
    next_on_path = restart_on_path;
  endtask

  task automatic step();
    int ov_pos;
    int be_pos;
    int pick;
    bit stall;
    bit squashed;

    @(posedge clk);
    #1;
    idle_inputs();
    squashed = 1'b0;

    path_checks++;
    check(u_dut.hist == path_expected(), $sformatf(
          "path history %h, model %h", u_dut.hist, path_expected()));

    // Override from P3: a live block that entered the queue two cycles ago
    ov_pos = -1;
    if (ov_valid) begin
      overrides_seen++;
      ov_pos = ftq_find(ov_ptr);
      check(ov_pos >= 0, $sformatf("override names a block not in the queue (%0d)", ov_ptr));
      if (ov_pos >= 0) begin
        check(ftq[ov_pos].enq_cycle == cycle - 2, "override not two cycles after the enqueue");
        check(is_indirect(ftq[ov_pos].kind), "override of a block without an indirect jump");
        check(ov_taken, "override not taken");
        check(ov_target != ftq[ov_pos].target, "override repeats the fast target");
      end
    end

    be_pos = -1;
    if (backend_pending && cycle >= backend_due) be_pos = ftq_find(backend_ptr);

    if (be_pos >= 0 && (ov_pos < 0 || be_pos <= ov_pos)) begin
      squash(be_pos, 1'b1, ftq[be_pos].kind, ftq[be_pos].fall, ftq[be_pos].actual, 1'b1, 1'b1);
      backend_pending = 1'b0;
      squashed = 1'b1;
    end else if (ov_pos >= 0) begin
      block_t b;
      b = ftq[ov_pos];
      squash(ov_pos, 1'b1, b.kind, b.fall, ov_target, 1'b0, b.on_path && (ov_target == b.actual));
      if (b.on_path && ov_target != b.actual && !backend_pending) begin
        backend_pending = 1'b1;
        backend_ptr = b.ptr;
        backend_due = cycle + BackendDelay;
      end else if (b.on_path && ov_target == b.actual && backend_pending && backend_ptr == b.ptr) begin
        backend_pending = 1'b0;
      end
      squashed = 1'b1;
    end else if (mode == 0 && ftq.size() > 0 && $urandom_range(99) < squash_pct) begin
      logic [`BR_BRT_W-1:0] kind;
      pick = $urandom_range(ftq.size() - 1);
      case ($urandom_range(
          5
      ))
        0: kind = `BR_BRT_CALL;
        1: kind = `BR_BRT_ICALL;
        2: kind = `BR_BRT_RET;
        3: kind = `BR_BRT_JALR;
        4: kind = `BR_BRT_COND;
        default: kind = `BR_BRT_NONE;
      endcase
      squash(pick, $urandom_range(1), kind, {$urandom(), $urandom_range(65535), 1'b0}, {
             $urandom(), $urandom_range(65535), 1'b0}, 1'b1, 1'b0);
      squashed = 1'b1;
    end

    // The killed P0 and P1 blocks are still offered in a squash cycle
    if (squashed) begin
      p0_valid = $urandom_range(1);
      p0_pc = {$urandom(), $urandom_range(65535), 1'b0};
      p1_offer = $urandom_range(1);
      enq_ready = $urandom_range(1);
      p1_ptr = tail;
    end else begin
      // P1 enqueues unless the queue is full or a random hold applies
      stall = (ftq.size() >= FtqDepth) || ($urandom_range(99) < 8);
      if (p1_has && !stall) begin
        block_t b;
        b = p1_block;
        ras_checks++;
        check(ras_top_valid == (ras_count != 0), $sformatf(
              "return stack valid %0b, model depth %0d", ras_top_valid, ras_count));
        if (ras_count != 0)
          check(ras_top == ras_top_model, $sformatf(
                "return stack top %h, model %h", ras_top, ras_top_model));
        p1_offer = 1'b1;
        p1_ptr = tail;
        p1_br_valid = b.br_valid;
        p1_br_type = b.kind;
        p1_taken = b.taken;
        p1_ret_pc = b.fall;
        p1_target = b.target;
        ras_save(int'(tail[`BR_FTQ_IDX_W-1:0]));
        ras_apply(b.br_valid, b.kind, b.fall);
        b.ptr = tail;
        b.enq_cycle = cycle;
        b.final_target = predicted_next(b);
        ftq.push_back(b);
        tail = ptr_inc(tail);
        if (b.on_path && b.final_target != b.actual && !backend_pending) begin
          backend_pending = 1'b1;
          backend_ptr = b.ptr;
          backend_due = cycle + BackendDelay;
        end
        p1_has = 1'b0;
      end else if (p1_has) begin
        // A full queue refuses the offer, a flush hold or a steal withdraws it
        if (ftq.size() >= FtqDepth || $urandom_range(1)) begin
          p1_offer  = 1'b1;
          enq_ready = 1'b0;
        end
        check(ras_top_valid == (ras_count != 0), "return stack valid changed in a P1 hold");
        if (ras_count != 0)
          check(ras_top == ras_top_model, "return stack top changed in a P1 hold");
      end

      // P0 moves on when P1 is free; sometimes it is read and killed instead
      if (!p1_has && $urandom_range(99) < 90) begin
        p0_valid = 1'b1;
        p0_pc = next_pc;
        drop_next = 1'b1;
        if ($urandom_range(99) < 95) begin
          block_t b;
          drop_next = 1'b0;
          b = make_block(next_pc, next_on_path);
          path_pcs.push_back(next_pc);
          b.path_len = path_pcs.size();
          p1_block = b;
          p1_has = 1'b1;
          next_pc = predicted_next(b);
          next_on_path = b.on_path && (predicted_next(b) == b.actual);
        end
      end
    end

    // Commit the oldest block once it is old enough and resolved
    if (!squashed && ftq.size() > 0 && cycle - ftq[0].enq_cycle >= CommitAge &&
        ftq[0].on_path == (mode != 0) && !(backend_pending && backend_ptr == ftq[0].ptr) &&
        $urandom_range(
            99
        ) < 80) begin
      block_t b;
      b = ftq.pop_front();
      tr_valid = 1'b1;
      tr_ptr = b.ptr;
      tr_br_type = b.br_valid ? b.kind : `BR_BRT_NONE;
      tr_taken = b.br_valid && ((b.kind == `BR_BRT_COND) ? b.taken : (b.actual != b.fall));
      tr_target = b.actual;
      tr_mispred = b.resolved || (b.final_target != b.actual);
      if (mode == 0) tr_mispred = $urandom_range(1);
      if (mode != 0 && b.pc == PcDispatch) begin
        dispatch_commits++;
        iterations_done++;
        if (tr_mispred) begin
          dispatch_wrong++;
          if (iterations_done > SwitchIterations - LearnWindow) window_wrong++;
        end
        btb_dispatch_target = b.actual;
      end
    end
  endtask

  task automatic pipeline_reset();
    ftq.delete();
    tail = '0;
    p1_has = 1'b0;
    backend_pending = 1'b0;
    path_pcs.delete();
    ras_reset();
  endtask

  task automatic apply_reset(input int cycles);
    @(posedge clk);
    #1;
    idle_inputs();
    rst = 1'b1;
    repeat (cycles) @(posedge clk);
    #1;
    rst = 1'b0;
    pipeline_reset();
  endtask

  // Random return-stack traffic in phases that overflow, underflow and mix
  task automatic run_ras();
    mode = 0;
    squash_pct = 4;
    next_pc = PcHead;
    next_on_path = 1'b0;
    for (int i = 0; i < RasCycles; i++) begin
      case ((i / 600) % 3)
        0: begin
          call_pct = 70;
          ret_pct  = 10;
        end
        1: begin
          call_pct = 10;
          ret_pct  = 70;
        end
        default: begin
          call_pct = 30;
          ret_pct  = 30;
        end
      endcase
      step();

      // Reset in mid-traffic, with a block offered in the first cycle after it
      if (i == RasCycles / 2) apply_reset(3);
    end
    check(overflows > 0, "no return stack overflow was exercised");
    check(underflows > 0, "no return stack underflow was exercised");
    check(reapplied_calls > 0, "no squash re-applied a kept call");
    check(reapplied_returns > 0, "no squash re-applied a kept return");
    $display("return stack: %0d checks, %0d overflows, %0d underflows", ras_checks, overflows,
             underflows);
    $display("return stack: %0d calls and %0d returns re-applied at squashes", reapplied_calls,
             reapplied_returns);
  endtask

  // The switch: learning shows as dispatch blocks that commit without a
  // mispredict once the tables have seen every path
  task automatic run_switch();
    apply_reset(3);
    repeat (SweepCycles + 2) begin
      @(posedge clk);
      #1;
      idle_inputs();
    end
    mode = 1;
    cur_case = 0;
    btb_dispatch_target = PcCase[0];
    next_pc = PcHead;
    next_on_path = 1'b1;
    while (iterations_done < SwitchIterations) step();
    $display("path history: %0d checks", path_checks);
    $display("switch: %0d dispatches, %0d mispredicted, %0d in the last %0d, %0d overrides",
             dispatch_commits, dispatch_wrong, window_wrong, LearnWindow, overrides_seen);
    check(overrides_seen > 0, "ITTAGE never overrode the fast target");
    check(window_wrong == 0, $sformatf(
          "%0d of the last %0d dispatches mispredicted", window_wrong, LearnWindow));
  endtask

  // Failed allocations. Every row of every table is loaded with a valid,
  // useful entry, so a mispredicted jump without a provider finds no free
  // table. Counting from reset, the first three such allocations must write
  // nothing and the fourth must take table 0, and so on.
  localparam int AllocBlocks = 8;
  localparam int AllocEvery = 4;
  localparam int BankRows = 128;
  localparam logic [`BR_VA_W-1:0] PcAlloc = 48'h0000_2000_0040;
  localparam logic [`BR_VA_W-1:0] FastAlloc = 48'h0000_2000_4000;
  localparam logic [`BR_VA_W-1:0] FillTarget = 48'h0000_2000_8000;
  localparam logic [`BR_VA_W-1:0] ActualAlloc = 48'h0000_2001_0000;
  localparam logic [12:0] FillTag = 13'h1555;

  typedef struct packed {
    logic valid;
    logic [12:0] tag;
    logic [1:0] conf;
    logic useful;
    logic [`BR_VA_W-2:0] target;
  } ittage_entry_t;

  int alloc_writes;
  int alloc_checks;

  // The fill has the highest confidence and names neither target, so a fill
  // entry that hit would show as an override.
  task automatic fill_useful();
    ittage_entry_t entry;
    entry = '{
        valid: 1'b1,
        tag: FillTag,
        conf: 2'd3,
        useful: 1'b1,
        target: FillTarget[`BR_VA_W-1:1]
    };
    for (int row = 0; row < BankRows; row++) begin
      u_dut.u_ittage.g_table[0].g_bank[0].u_ram.g_128x64.u_macro.u_model.mem[row] = entry;
      u_dut.u_ittage.g_table[0].g_bank[1].u_ram.g_128x64.u_macro.u_model.mem[row] = entry;
      u_dut.u_ittage.g_table[1].g_bank[0].u_ram.g_128x64.u_macro.u_model.mem[row] = entry;
      u_dut.u_ittage.g_table[1].g_bank[1].u_ram.g_128x64.u_macro.u_model.mem[row] = entry;
      u_dut.u_ittage.g_table[2].g_bank[0].u_ram.g_128x64.u_macro.u_model.mem[row] = entry;
      u_dut.u_ittage.g_table[2].g_bank[1].u_ram.g_128x64.u_macro.u_model.mem[row] = entry;
      u_dut.u_ittage.g_table[3].g_bank[0].u_ram.g_128x64.u_macro.u_model.mem[row] = entry;
      u_dut.u_ittage.g_table[3].g_bank[1].u_ram.g_128x64.u_macro.u_model.mem[row] = entry;
    end
  endtask

  task automatic alloc_cycle();
    @(posedge clk);
    #1;
    idle_inputs();
    check(!ov_valid, "a fill entry hit and overrode");
  endtask

  function automatic logic [`BR_VA_W-1:0] alloc_actual(input int index);
    return ActualAlloc + 48'(index * 'h100);
  endfunction

  task automatic run_alloc_fail();
    logic [`BR_FTQ_PTR_W-1:0] ptr;
    ittage_entry_t entry;
    bit expect_write;

    apply_reset(3);
    repeat (SweepCycles + 2) alloc_cycle();
    fill_useful();

    // Look up and enqueue every block before the first commit
    ptr = '0;
    for (int i = 0; i < AllocBlocks; i++) begin
      alloc_cycle();
      p0_valid = 1'b1;
      p0_pc = PcAlloc + 48'(i * 'h40);

      alloc_cycle();
      p1_offer = 1'b1;
      p1_ptr = ptr;
      p1_br_valid = 1'b1;
      p1_br_type = `BR_BRT_JALR;
      p1_taken = 1'b1;
      p1_ret_pc = PcAlloc + 48'(i * 'h40 + 4);
      p1_target = FastAlloc;
      ptr = ptr_inc(ptr);
    end
    repeat (4) alloc_cycle();

    // Commit each one mispredicted to a target no table holds
    ptr = '0;
    for (int i = 0; i < AllocBlocks; i++) begin
      alloc_cycle();
      tr_valid = 1'b1;
      tr_ptr = ptr;
      tr_br_type = `BR_BRT_JALR;
      tr_taken = 1'b1;
      tr_target = alloc_actual(i);
      tr_mispred = 1'b1;
      ptr = ptr_inc(ptr);

      alloc_cycle();
      expect_write = ((i + 1) % AllocEvery) == 0;
      alloc_checks++;
      check(u_dut.u_ittage.train_valid == (expect_write ? 4'b0001 : 4'b0000), $sformatf(
            "failed allocation %0d writes tables %b", i + 1, u_dut.u_ittage.train_valid));
      if (expect_write && u_dut.u_ittage.train_valid[0]) begin
        alloc_writes++;
        entry = u_dut.u_ittage.train_data[63:0];
        check(entry.valid && entry.conf == 2'd0 && !entry.useful, $sformatf(
              "allocation %0d writes entry %h, not a new one", i + 1, entry));
        check({entry.target, 1'b0} == alloc_actual(i), $sformatf(
              "allocation %0d writes target %h", i + 1, {entry.target, 1'b0}));
      end
      repeat (2) alloc_cycle();
    end
    $display("failed allocations: %0d committed, %0d took table 0", alloc_checks, alloc_writes);
  endtask

  initial begin
    idle_inputs();
    pipeline_reset();
    overflows = 0;
    underflows = 0;
    reapplied_calls = 0;
    reapplied_returns = 0;
    ras_checks = 0;
    path_checks = 0;
    dispatch_commits = 0;
    dispatch_wrong = 0;
    window_wrong = 0;
    overrides_seen = 0;
    iterations_done = 0;
    alloc_writes = 0;
    alloc_checks = 0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    rst = 1'b0;
    run_ras();
    run_switch();
    run_alloc_fail();
    finish();
  end

endmodule
