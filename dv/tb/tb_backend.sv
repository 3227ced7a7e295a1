// Back-end model: takes micro-ops, resolves them against the trace, redirects, commits
`include "br_defs.vh"

module tb_backend (
    input wire clk,
    input wire rst,
    input wire rst_last,

    input  wire [              `BR_LANES-1:0] m_uop_valid,
    input  wire [    `BR_LANES*`BR_UOP_W-1:0] m_uop_data,
    input  wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] m_uop_ftq,
    input  wire [     `BR_LANES*`BR_VA_W-1:0] m_uop_pc,
    output reg                                m_uop_ready,
    output reg                                iq_empty,

    output reg                      s_redirect_valid,
    output reg [ `BR_FTQ_IDX_W-1:0] s_redirect_ftq,
    output reg [     `BR_OFF_W-1:0] s_redirect_offset,
    output reg                      s_redirect_keep,
    output reg [      `BR_XLEN-1:0] s_redirect_target,
    output reg [`BR_CAUSE_RD_W-1:0] s_redirect_cause,
    output reg                      s_redirect_taken,
    output reg [     `BR_BRT_W-1:0] s_redirect_type,
    output reg                      s_redirect_rvc,

    output reg                     s_commit_valid,
    output reg [`BR_FTQ_IDX_W-1:0] s_commit_ftq,
    output reg [    `BR_OFF_W-1:0] s_commit_offset,
    output reg                     s_commit_br_valid,
    output reg [    `BR_BRT_W-1:0] s_commit_type,
    output reg                     s_commit_rvc,
    output reg                     s_commit_taken,
    output reg [     `BR_VA_W-1:0] s_commit_target,
    output reg                     s_commit_mispred,
    output reg [              6:0] s_commit_stall,

    output reg                    s_flush_valid,
    input  wire                   s_flush_ready,
    output reg  [`BR_FLUSH_W-1:0] s_flush_kind,
    output reg                    s_flush_va_valid,
    output reg  [   `BR_VA_W-1:0] s_flush_va,
    output reg                    s_flush_asid_valid,
    output reg  [ `BR_ASID_W-1:0] s_flush_asid,

    output reg [`BR_PRIV_W-1:0] priv,
    output reg [  `BR_XLEN-1:0] satp,

    input  wire final_commit,
    output reg  done
);
  import tb_pkg::*;
  import tb_scoreboard_pkg::*;

  typedef struct packed {
    bit [4:0]  ftq;
    bit [31:0] kept;
    bit        br_valid;
    bit [4:0]  offset;
    bit [2:0]  brtype;
    bit        rvc;
    bit        taken;
    bit [47:0] target;
    bit        mispred;
    bit [6:0]  stall;
    longint    ready_at;
  } block_t;

  tb_random rng;

  // Position on the committed path
  int pos;
  int cur_step;
  bit in_step;
  bit [4:0] step_ftq;
  bit [4:0] last_ftq;
  bit have_last_ftq;
  int last_halfwords;
  bit last_fused;
  int covered_single = 0;
  int covered_pair[1:3] = '{0, 0, 0};
  bit [4:0] step_ftqs[$];
  longint step_done_at;
  int resolved_step;
  bit discard;
  bit beyond;

  // Pending redirect
  bit rd_pending;
  bit rd_cancellable;
  int rd_step;
  bit [2:0] rd_cause;
  longint rd_time;
  longint last_redirect_cycle;
  bit flush_busy;
  longint flush_since;
  bit in_reset = 0;
  bit flush_held;
  int flushes_held = 0;
  bit fired;
  bit [4:0] fired_ftq;

  // Blocks
  block_t open_block;
  bit block_open;
  bit stall_pending;
  block_t commit_queue[$];

  // Statistics
  longint redirects_by_cause[8];
  longint uops_received;
  longint uops_total;
  longint uops_committed_path;
  longint uops_wrong_path;
  longint last_progress;
  longint commits;
  int iq_count;

  // Loop measurement
  longint loop_cycles[$];
  longint loop_uops[$];
  longint loop_uop_count;

  // Visits of the counter-window marker
  int marker_visits;

  // Redirects resolved inside the knob's PC range, by cause
  longint range_redirects[8];

  // Instruction chain of everything taken since the last redirect
  bit chain_valid;
  bit chain_in_insn;
  bit chain_jump;
  bit [4:0] chain_ftq;
  bit [47:0] chain_pc;
  bit [47:0] chain_next;

  function automatic bit [63:0] sign_pc(bit [47:0] pc48);
    return {{16{pc48[47]}}, pc48};
  endfunction

  function automatic bit [2:0] cause_for(int step_index, bit delivered, bit [63:0] delivered_pc);
    step_t u;
    bit [63:0] sequential;
    bit [31:0] branch_insn;
    u = steps[step_index];
    sequential = u.pc + 64'(u.len);
    branch_insn = u.fused ? u.insn_b : u.insn;
    case (u.brtype)
      `BR_BRT_NONE, `BR_BRT_JAL: return `BR_RD_MISFETCH;
      `BR_BRT_COND:
      if (u.next_pc != sequential && delivered && delivered_pc[47:0] != sequential[47:0])
        return `BR_RD_MISFETCH;
      else return `BR_RD_DIR;
      `BR_BRT_CALL: return is_direct_jump(branch_insn) ? `BR_RD_MISFETCH : `BR_RD_TARGET;
      `BR_BRT_RET: return `BR_RD_RET;
      default: return `BR_RD_TARGET;
    endcase
  endfunction

  function automatic longint delay_for(bit [2:0] cause);
    return (cause == `BR_RD_MISFETCH) ? 8 : 15;
  endfunction

  function automatic void reset_state();
    pos = 0;
    cur_step = 0;
    in_step = 0;
    have_last_ftq = 0;
    step_ftqs.delete();
    step_done_at = 0;
    resolved_step = -1;
    discard = 0;
    beyond = 0;
    rd_pending = 0;
    flush_busy = 0;
    block_open = 0;
    stall_pending = 0;
    commit_queue.delete();
    foreach (redirects_by_cause[i]) redirects_by_cause[i] = 0;
    uops_received = 0;
    iq_count = 0;
    loop_cycles.delete();
    loop_uops.delete();
    loop_uop_count = 0;
    marker_visits = 0;
    count_marker_hit = 0;
    foreach (range_redirects[i]) range_redirects[i] = 0;
    chain_valid = 0;
    chain_in_insn = 0;
    last_progress = cycle;
    last_redirect_cycle = cycle;
  endfunction

  function automatic void close_block();
    if (!block_open) return;
    block_open = 0;
    if (open_block.kept == 0) return;
    open_block.ready_at = cycle + longint'(rng.range(2, 6));
    commit_queue.push_back(open_block);
  endfunction

  function automatic void schedule(int step_index, bit [2:0] cause, bit cancellable, longint when);
    rd_pending = 1;
    rd_step = step_index;
    rd_cause = cause;
    rd_cancellable = cancellable;
    rd_time = when;
  endfunction

  // Micro-ops that the back end throws away
  function automatic void wrong_path_uop(bit [63:0] pc, bit [63:0] uop);
    if (verbose) $display("cycle %0d: discard pc %h uop %h", cycle, pc, uop);
    uops_wrong_path++;
    board.wrong_path++;
    board.check_fetched_bytes(pc, uop, priv, satp, last_redirect_cycle);
  endfunction

  function automatic void step_complete(bit [4:0] ftq);
    step_t u;
    u = steps[cur_step];
    if (u.kind != STEP_TRAP && u.brtype != `BR_BRT_NONE) begin
      bit [63:0] branch_pc;
      bit branch_rvc;

      // The branch of a fused pair is its second instruction
      branch_rvc = u.fused ? is_rvc(u.insn_b) : u.rvc;
      branch_pc = u.pc + 64'(u.len) - (branch_rvc ? 64'd2 : 64'd4);
      open_block.br_valid = 1;
      open_block.offset = branch_pc[5:1];
      open_block.brtype = u.brtype;
      open_block.rvc = branch_rvc;
      open_block.taken = u.next_pc != u.pc + 64'(u.len);
      open_block.target = u.branch_target[47:0];
    end
    for (int i = 0; i < u.store_count; i++) begin
      store_queue.push_back(stores[u.store_first+i]);
      stores_in_flight++;
    end
    step_done_at = cycle;
    step_ftqs.push_back(ftq);
    if (u.kind != STEP_PLAIN) begin
      longint delay = 15;
      if (u.kind != STEP_TRAP && u.kind != STEP_XRET && (knob_replay_min != 15 || knob_replay_max != 15))
        delay = longint'(rng.range(knob_replay_min, knob_replay_max));
      schedule(cur_step,
               (u.kind == STEP_TRAP) ? `BR_RD_EXC : (u.kind == STEP_XRET) ? `BR_RD_XRET : `BR_RD_REPLAY, 0,
               cycle + delay);
      discard = 1;
    end else if (u.next_pc != u.pc + 64'(u.len)) begin
      schedule(cur_step, cause_for(cur_step, 0, 0), 1, cycle + delay_for(cause_for(cur_step, 0, 0)));
    end
    cur_step++;
    in_step = 0;
  endfunction

  // Every taken micro-op, on any path: instructions of one block are
  // consecutive, and only a jump or branch may be followed by anything but
  // the next instruction. A fused pair ends after its second instruction,
  // whose length BRVC gives.
  function automatic void check_chain(bit [47:0] pc, bit [63:0] uop, bit [4:0] ftq);
    bit [31:0] insn;
    bit [47:0] length;
    bit sequential;
    if (chain_in_insn) begin
      chain_in_insn = !uop[58];
      return;
    end
    sequential = chain_valid && pc == chain_next;
    if (chain_valid && !sequential) begin
      if (ftq == chain_ftq)
        board.fail("instruction is not the next one in its block", $sformatf(
                   "pc %h in ftq %0d after pc %h", chain_next, ftq, chain_pc), $sformatf(
                   "pc %h ftq %0d", pc, ftq));
      else if (!chain_jump)
        board.fail("delivery leaves the instruction chain after an instruction that is not a jump or branch",
                   $sformatf("pc %h after pc %h", chain_next, chain_pc), $sformatf(
                   "pc %h ftq %0d", pc, ftq));
    end

    // Nothing follows an exception micro-op until the next redirect
    if (uop[57:56] == 2'd3) begin
      chain_valid = 0;
      chain_in_insn = 0;
      return;
    end
    insn = uop[31:0];
    length = uop[59] ? 48'd2 : 48'd4;
    chain_valid = 1;
    chain_in_insn = !uop[58];
    chain_ftq = ftq;
    chain_pc = pc;
    chain_next = pc + length;
    chain_jump = insn[6:0] == 7'h6f || insn[6:0] == 7'h67 || insn[6:0] == 7'h63;
    if (uop[57:56] == 2'd2) begin
      chain_next = pc + length + (uop[35] ? 48'd2 : 48'd4);
      chain_jump = uop[53:51] == 3'd4 || uop[53:51] == 3'd5;
    end
  endfunction

  function automatic void take_uop(bit [47:0] pc48, bit [63:0] uop, bit [4:0] ftq);
    bit [63:0] pc;
    bit [63:0] want_pc;
    pc = sign_pc(pc48);
    uops_received++;
    uops_total++;
    check_chain(pc48, uop, ftq);
    if (int'(ftq) >= FTQ_DEPTH) board.fail("FTQ index out of range", "below 24", $sformatf("%0d", ftq));
    if (discard || beyond) begin
      wrong_path_uop(pc, uop);
      return;
    end

    // Start of an instruction: is this the path the trace took?
    if (!in_step) begin
      want_pc = (pos < exp_pc.size()) ? exp_pc[pos] : steps[$].next_pc;
      if (pc[47:0] != want_pc[47:0]) begin
        if (cur_step > 0 && resolved_step != cur_step - 1) begin
          bit [2:0] cause;
          longint when;
          cause = cause_for(cur_step - 1, 1, pc);
          when  = step_done_at + delay_for(cause);
          if (when <= cycle) when = cycle + 1;
          schedule(cur_step - 1, cause, 0, when);
          discard = 1;
          wrong_path_uop(pc, uop);
          return;
        end
        if (pos >= exp_pc.size()) begin
          board.fail("delivery after the last instruction left the resolved path", $sformatf("pc %h", want_pc
                     ), $sformatf("pc %h", pc));
          return;
        end
      end
      if (rd_pending && rd_cancellable) rd_pending = 0;
      if (pos >= exp_pc.size()) begin
        beyond = 1;
        wrong_path_uop(pc, uop);
        return;
      end
    end

    if (verbose) $display("cycle %0d: take pc %h uop %h ftq %0d", cycle, pc, uop, ftq);
    if (!board.compare_uop(pos, pc, uop, ftq)) return;
    last_progress = cycle;
    committed_pc = pc;
    uops_committed_path++;

    // FTQ order. Each halfword of the previous instruction past its first
    // may hold a whole block of its own, which then has no micro-op.
    if (in_step) begin
      board.check(ftq == step_ftq, "micro-ops of one instruction carry different FTQ indices", $sformatf(
                  "ftq %0d", step_ftq), $sformatf("ftq %0d at pc %h", ftq, pc));
    end else begin
      if (have_last_ftq) begin
        int step;
        step = (int'(ftq) + FTQ_DEPTH - int'(last_ftq)) % FTQ_DEPTH;
        board.check(step <= last_halfwords, "FTQ index does not follow block order", $sformatf(
                    "ftq %0d to %0d", last_ftq, (int'(last_ftq) + last_halfwords) % FTQ_DEPTH),
                    $sformatf("ftq %0d at pc %h", ftq, pc));
        if (step >= 2 && step <= last_halfwords) begin
          if (last_fused) covered_pair[step-1]++;
          else covered_single++;
        end
      end
      step_ftq = ftq;
      last_ftq = ftq;
      have_last_ftq = 1;
      last_halfwords = uop[59] ? 1 : 2;
      last_fused = uop[57:56] == 2'd2;
      if (last_fused) last_halfwords += uop[35] ? 1 : 2;
      if (knob_count_from && pc == knob_count_pc && !count_marker_hit) begin
        marker_visits++;
        if (marker_visits == knob_count_visits) begin
          count_marker_hit = 1;
          $display("cycle %0d: counter window opens at %h, visit %0d", cycle, pc, marker_visits);
        end
      end
      if (knob_measure && pc == knob_loop_start) begin
        loop_cycles.push_back(cycle);
        loop_uops.push_back(loop_uop_count);
      end
    end
    if (knob_measure && pc >= knob_loop_start && pc < knob_loop_end) loop_uop_count++;

    // Blocks, in the order the back end receives them
    if (!block_open || open_block.ftq != ftq) begin
      close_block();
      open_block = '0;
      open_block.ftq = ftq;
      if (stall_pending) open_block.stall = 7'(rng.range(knob_stall_min, knob_stall_max));
      stall_pending = 0;
      block_open = 1;
    end
    if (steps[cur_step].kind != STEP_TRAP) open_block.kept++;
    iq_count++;

    pos++;
    in_step = !uop[58];
    if (uop[58]) step_complete(ftq);
  endfunction

  // Redirect for a resolved step, with its flush and the new privilege
  task automatic fire_redirect();
    step_t u;
    bit [63:0] sequential;
    u = steps[rd_step];
    sequential = u.pc + 64'(u.len);
    s_redirect_valid <= 1;
    s_redirect_ftq <= step_ftqs[rd_step];
    s_redirect_offset <= u.pc[5:1];
    s_redirect_keep <= (rd_cause != `BR_RD_EXC);
    s_redirect_target <= u.next_pc;
    s_redirect_cause <= rd_cause;
    s_redirect_taken <= (u.kind == STEP_PLAIN || u.kind == STEP_XRET) && u.next_pc != sequential;
    s_redirect_type <= (u.kind == STEP_TRAP) ? `BR_BRT_NONE : u.brtype;
    s_redirect_rvc <= u.rvc;
    priv <= u.next_priv;
    satp <= u.next_satp;
    if (u.kind == STEP_FENCEI || u.kind == STEP_SFENCE || u.kind == STEP_SATP) begin
      s_flush_valid <= 1;
      s_flush_kind <= (u.kind == STEP_FENCEI) ? `BR_FLUSH_FENCEI :
                      (u.kind == STEP_SFENCE) ? `BR_FLUSH_SFENCE : `BR_FLUSH_SATP;
      s_flush_va_valid <= u.kind == STEP_SFENCE && u.sf_va_valid;
      s_flush_va <= (u.kind == STEP_SFENCE && u.sf_va_valid) ? u.sf_va : 48'd0;
      s_flush_asid_valid <= u.kind == STEP_SFENCE && u.sf_asid_valid;
      s_flush_asid <= (u.kind == STEP_SFENCE && u.sf_asid_valid) ? u.sf_asid : 16'd0;
      flush_busy  = 1;
      flush_since = cycle;
      if (u.kind == STEP_FENCEI) board.note_fence_i(cycle + 1);
      // An sfence.vma of one VA or ASID may leave other translations cached
      else if (u.kind == STEP_SATP || (!u.sf_va_valid && !u.sf_asid_valid)) board.note_translation_flush();
    end
    if (knob_range && (!knob_count_from || count_marker_hit) && u.pc[47:0] >= knob_range_start[47:0] &&
        u.pc[47:0] < knob_range_end[47:0]) begin
      range_redirects[rd_cause]++;
      if (verbose) $display("cycle %0d: redirect cause %0d inside the counted range", cycle, rd_cause);
    end
    if (verbose)
      $display(
          "cycle %0d: redirect cause %0d for pc %h ftq %0d to %h",
          cycle,
          rd_cause,
          u.pc,
          step_ftqs[rd_step],
          u.next_pc
      );
    redirects_by_cause[rd_cause]++;
    fired = 1;
    fired_ftq = step_ftqs[rd_step];
    resolved_step = rd_step;
    rd_pending = 0;
    discard = 0;
    beyond = 0;
    last_redirect_cycle = cycle + 1;
    chain_valid = 0;
    chain_in_insn = 0;
    if (block_open) open_block.mispred = 1;
    stall_pending = 1;
    iq_count = 0;
  endtask

  always @(posedge clk) begin
    if (rng == null) rng = new(seed, 32'h0000_0bac);
    if (rst) begin
      // With reset_on_flush a flush pending when reset rises stays valid
      // through it and is taken as raised in the first cycle after it
      if (!in_reset) begin
        flush_held = knob_reset_on_flush && s_flush_valid;
        if (flush_held) begin
          flushes_held++;
          $display("cycle %0d: flush of kind %0d held valid through reset", cycle, s_flush_kind);
        end
      end
      in_reset = 1;
      reset_state();
      m_uop_ready <= 1;
      iq_empty <= 1;
      s_redirect_valid <= 0;
      s_redirect_ftq <= 0;
      s_redirect_offset <= 0;
      s_redirect_keep <= 0;
      s_redirect_target <= 0;
      s_redirect_cause <= 0;
      s_redirect_taken <= 0;
      s_redirect_type <= 0;
      s_redirect_rvc <= 0;
      s_commit_valid <= 0;
      s_commit_ftq <= 0;
      s_commit_offset <= 0;
      s_commit_br_valid <= 0;
      s_commit_type <= 0;
      s_commit_rvc <= 0;
      s_commit_taken <= 0;
      s_commit_target <= 0;
      s_commit_mispred <= 0;
      s_commit_stall <= 0;
      if (!flush_held) begin
        s_flush_valid <= 0;
        s_flush_kind <= 0;
        s_flush_va_valid <= 0;
        s_flush_va <= 0;
        s_flush_asid_valid <= 0;
        s_flush_asid <= 0;
      end
      done <= 0;
      if (steps.size() > 0) begin
        priv <= steps[0].priv;
        satp <= steps[0].satp;
      end
      if (rst_last && flush_held) begin
        flush_busy  = 1;
        flush_since = cycle;
      end else if (rst_last && knob_reset_redirect != 0) begin
        // Redirect and fence.i in the first cycle after reset
        s_redirect_valid <= 1;
        s_redirect_ftq <= 0;
        s_redirect_offset <= 0;
        s_redirect_keep <= 1;
        s_redirect_target <= RESET_PC;
        s_redirect_cause <= `BR_RD_REPLAY;
        s_redirect_taken <= 0;
        s_redirect_type <= `BR_BRT_NONE;
        s_redirect_rvc <= 0;
        s_flush_valid <= 1;
        s_flush_kind <= `BR_FLUSH_FENCEI;
        s_flush_va_valid <= 0;
        s_flush_asid_valid <= 0;
        flush_busy  = 1;
        flush_since = cycle;
        redirects_by_cause[`BR_RD_REPLAY]++;
        last_redirect_cycle = cycle + 1;
        chain_valid = 0;
        chain_in_insn = 0;
      end
    end else begin
      bit redirect_now;
      in_reset = 0;
      redirect_now = s_redirect_valid;
      fired = 0;
      s_redirect_valid <= 0;
      s_commit_valid   <= 0;

      // Flush handshake
      if (s_flush_valid && s_flush_ready) begin
        s_flush_valid <= 0;
        flush_busy = 0;
      end else if (flush_busy && cycle - flush_since > 2000) begin
        board.fail("flush not completed", "s_flush_ready within 2000 cycles", "none");
        flush_since = cycle;
      end

      // Micro-ops offered in a redirect cycle are removed, never taken
      if (!redirect_now && m_uop_ready && m_uop_valid[0]) begin
        for (int lane = 0; lane < `BR_LANES; lane++) begin
          if (m_uop_valid[lane])
            take_uop(m_uop_pc[lane*`BR_VA_W+:`BR_VA_W], m_uop_data[lane*`BR_UOP_W+:`BR_UOP_W],
                     m_uop_ftq[lane*`BR_FTQ_IDX_W+:`BR_FTQ_IDX_W]);
        end
      end

      // Resolution; a fence waits for older stores to become visible
      if (rd_pending && cycle >= rd_time && !flush_busy &&
          (steps[rd_step].kind == STEP_PLAIN || steps[rd_step].kind == STEP_TRAP ||
           steps[rd_step].kind == STEP_XRET || stores_in_flight == 0))
        fire_redirect();

      // Commit, one block per cycle, never the block a redirect names
      if (commit_queue.size() > 0 && commit_queue[0].ready_at <= cycle &&
          !(fired && commit_queue[0].ftq == fired_ftq)) begin
        block_t b;
        b = commit_queue.pop_front();
        s_commit_valid <= 1;
        s_commit_ftq <= b.ftq;
        s_commit_offset <= b.offset;
        s_commit_br_valid <= b.br_valid;
        s_commit_type <= b.brtype;
        s_commit_rvc <= b.rvc;
        s_commit_taken <= b.taken;
        s_commit_target <= b.target;
        s_commit_mispred <= b.mispred;
        s_commit_stall <= b.stall;
        commits++;
      end

      // Issue queue and rename readiness
      iq_count -= rng.range(3, 8);
      if (iq_count < 0) iq_count = 0;
      iq_empty <= (iq_count == 0);
      // Stop taking micro-ops at the end, so that the counters can be compared
      m_uop_ready <= !rng.percent(knob_backpressure) && !final_commit;

      done <= pos >= exp_pc.size() && !rd_pending && !flush_busy && stores_in_flight == 0 &&
              !in_step && commit_queue.size() == 0;
    end
  end

endmodule
