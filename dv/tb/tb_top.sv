// br_ifu top-level testbench
`include "br_defs.vh"

module tb_top;
  import tb_pkg::*;
  import tb_scoreboard_pkg::*;

  reg                                clk = 0;
  reg                                rst = 1;
  reg                                rst_last = 0;

  wire [              `BR_LANES-1:0] m_uop_valid;
  wire [    `BR_LANES*`BR_UOP_W-1:0] m_uop_data;
  wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] m_uop_ftq;
  wire [     `BR_LANES*`BR_VA_W-1:0] m_uop_pc;
  wire                               m_uop_ready;
  wire                               iq_empty;

  wire                               s_redirect_valid;
  wire [          `BR_FTQ_IDX_W-1:0] s_redirect_ftq;
  wire [              `BR_OFF_W-1:0] s_redirect_offset;
  wire                               s_redirect_keep;
  wire [               `BR_XLEN-1:0] s_redirect_target;
  wire [         `BR_CAUSE_RD_W-1:0] s_redirect_cause;
  wire                               s_redirect_taken;
  wire [              `BR_BRT_W-1:0] s_redirect_type;
  wire                               s_redirect_rvc;

  wire                               s_commit_valid;
  wire [          `BR_FTQ_IDX_W-1:0] s_commit_ftq;
  wire [              `BR_OFF_W-1:0] s_commit_offset;
  wire                               s_commit_br_valid;
  wire [              `BR_BRT_W-1:0] s_commit_type;
  wire                               s_commit_rvc;
  wire                               s_commit_taken;
  wire [               `BR_VA_W-1:0] s_commit_target;
  wire                               s_commit_mispred;
  wire [                        6:0] s_commit_stall;

  wire                               s_flush_valid;
  wire                               s_flush_ready;
  wire [            `BR_FLUSH_W-1:0] s_flush_kind;
  wire                               s_flush_va_valid;
  wire [               `BR_VA_W-1:0] s_flush_va;
  wire                               s_flush_asid_valid;
  wire [             `BR_ASID_W-1:0] s_flush_asid;

  wire                               m_axi_arvalid;
  wire                               m_axi_arready;
  wire [           `BR_AXI_ID_W-1:0] m_axi_arid;
  wire [               `BR_PA_W-1:0] m_axi_araddr;
  wire [          `BR_AXI_LEN_W-1:0] m_axi_arlen;
  wire [                        2:0] m_axi_arsize;
  wire [                        1:0] m_axi_arburst;
  wire                               m_axi_rvalid;
  wire                               m_axi_rready;
  wire [           `BR_AXI_ID_W-1:0] m_axi_rid;
  wire [         `BR_AXI_DATA_W-1:0] m_axi_rdata;
  wire [                        1:0] m_axi_rresp;
  wire                               m_axi_rlast;

  wire                               s_probe_valid;
  wire                               s_probe_ready;
  wire [            `BR_LADDR_W-1:0] s_probe_pa;
  wire                               m_probe_ack;

  wire                               m_walk_req_valid;
  wire                               m_walk_req_ready;
  wire [              `BR_VPN_W-1:0] m_walk_req_vpn;
  wire [             `BR_ASID_W-1:0] m_walk_req_asid;
  wire                               m_walk_req_src;
  wire                               s_walk_resp_valid;
  wire                               s_walk_resp_src;
  wire [              `BR_PPN_W-1:0] s_walk_resp_ppn;
  wire [              `BR_LVL_W-1:0] s_walk_resp_level;
  wire [             `BR_PERM_W-1:0] s_walk_resp_perm;
  wire                               s_walk_resp_pf;
  wire                               s_walk_resp_af;

  wire [             `BR_PRIV_W-1:0] priv;
  wire [               `BR_XLEN-1:0] satp;

  wire                               s_reg_valid;
  wire                               s_reg_ready;
  wire                               s_reg_write;
  wire [         `BR_REG_ADDR_W-1:0] s_reg_addr;
  wire [         `BR_REG_DATA_W-1:0] s_reg_wdata;
  wire                               s_reg_rvalid;
  wire [         `BR_REG_DATA_W-1:0] s_reg_rdata;

  wire                               final_commit;
  wire                               backend_done;
  wire                               read_counters;
  wire                               counters_done;

  br_ifu u_dut (
      .clk(clk),
      .rst(rst),
      .m_uop_valid(m_uop_valid),
      .m_uop_data(m_uop_data),
      .m_uop_ftq(m_uop_ftq),
      .m_uop_pc(m_uop_pc),
      .m_uop_ready(m_uop_ready),
      .iq_empty(iq_empty),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_ftq(s_redirect_ftq),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_keep(s_redirect_keep),
      .s_redirect_target(s_redirect_target),
      .s_redirect_cause(s_redirect_cause),
      .s_redirect_taken(s_redirect_taken),
      .s_redirect_type(s_redirect_type),
      .s_redirect_rvc(s_redirect_rvc),
      .s_commit_valid(s_commit_valid),
      .s_commit_ftq(s_commit_ftq),
      .s_commit_offset(s_commit_offset),
      .s_commit_br_valid(s_commit_br_valid),
      .s_commit_type(s_commit_type),
      .s_commit_rvc(s_commit_rvc),
      .s_commit_taken(s_commit_taken),
      .s_commit_target(s_commit_target),
      .s_commit_mispred(s_commit_mispred),
      .s_commit_stall(s_commit_stall),
      .s_flush_valid(s_flush_valid),
      .s_flush_ready(s_flush_ready),
      .s_flush_kind(s_flush_kind),
      .s_flush_va_valid(s_flush_va_valid),
      .s_flush_va(s_flush_va),
      .s_flush_asid_valid(s_flush_asid_valid),
      .s_flush_asid(s_flush_asid),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .s_probe_valid(s_probe_valid),
      .s_probe_ready(s_probe_ready),
      .s_probe_pa(s_probe_pa),
      .m_probe_ack(m_probe_ack),
      .m_walk_req_valid(m_walk_req_valid),
      .m_walk_req_ready(m_walk_req_ready),
      .m_walk_req_vpn(m_walk_req_vpn),
      .m_walk_req_asid(m_walk_req_asid),
      .m_walk_req_src(m_walk_req_src),
      .s_walk_resp_valid(s_walk_resp_valid),
      .s_walk_resp_src(s_walk_resp_src),
      .s_walk_resp_ppn(s_walk_resp_ppn),
      .s_walk_resp_level(s_walk_resp_level),
      .s_walk_resp_perm(s_walk_resp_perm),
      .s_walk_resp_pf(s_walk_resp_pf),
      .s_walk_resp_af(s_walk_resp_af),
      .priv(priv),
      .satp(satp),
      .s_reg_valid(s_reg_valid),
      .s_reg_ready(s_reg_ready),
      .s_reg_write(s_reg_write),
      .s_reg_addr(s_reg_addr),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_rvalid(s_reg_rvalid),
      .s_reg_rdata(s_reg_rdata)
  );

  tb_backend u_backend (
      .clk(clk),
      .rst(rst),
      .rst_last(rst_last),
      .m_uop_valid(m_uop_valid),
      .m_uop_data(m_uop_data),
      .m_uop_ftq(m_uop_ftq),
      .m_uop_pc(m_uop_pc),
      .m_uop_ready(m_uop_ready),
      .iq_empty(iq_empty),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_ftq(s_redirect_ftq),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_keep(s_redirect_keep),
      .s_redirect_target(s_redirect_target),
      .s_redirect_cause(s_redirect_cause),
      .s_redirect_taken(s_redirect_taken),
      .s_redirect_type(s_redirect_type),
      .s_redirect_rvc(s_redirect_rvc),
      .s_commit_valid(s_commit_valid),
      .s_commit_ftq(s_commit_ftq),
      .s_commit_offset(s_commit_offset),
      .s_commit_br_valid(s_commit_br_valid),
      .s_commit_type(s_commit_type),
      .s_commit_rvc(s_commit_rvc),
      .s_commit_taken(s_commit_taken),
      .s_commit_target(s_commit_target),
      .s_commit_mispred(s_commit_mispred),
      .s_commit_stall(s_commit_stall),
      .s_flush_valid(s_flush_valid),
      .s_flush_ready(s_flush_ready),
      .s_flush_kind(s_flush_kind),
      .s_flush_va_valid(s_flush_va_valid),
      .s_flush_va(s_flush_va),
      .s_flush_asid_valid(s_flush_asid_valid),
      .s_flush_asid(s_flush_asid),
      .priv(priv),
      .satp(satp),
      .final_commit(final_commit),
      .done(backend_done)
  );

  tb_l2_axi u_l2 (
      .clk(clk),
      .rst(rst),
      .rst_last(rst_last),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .s_probe_valid(s_probe_valid),
      .s_probe_ready(s_probe_ready),
      .s_probe_pa(s_probe_pa),
      .m_probe_ack(m_probe_ack)
  );

  tb_l2_tlb u_tlb (
      .clk(clk),
      .rst(rst),
      .m_walk_req_valid(m_walk_req_valid),
      .m_walk_req_ready(m_walk_req_ready),
      .m_walk_req_vpn(m_walk_req_vpn),
      .m_walk_req_asid(m_walk_req_asid),
      .m_walk_req_src(m_walk_req_src),
      .s_walk_resp_valid(s_walk_resp_valid),
      .s_walk_resp_src(s_walk_resp_src),
      .s_walk_resp_ppn(s_walk_resp_ppn),
      .s_walk_resp_level(s_walk_resp_level),
      .s_walk_resp_perm(s_walk_resp_perm),
      .s_walk_resp_pf(s_walk_resp_pf),
      .s_walk_resp_af(s_walk_resp_af),
      .satp(satp)
  );

  tb_regs u_regs (
      .clk(clk),
      .rst(rst),
      .rst_last(rst_last),
      .s_reg_valid(s_reg_valid),
      .s_reg_ready(s_reg_ready),
      .s_reg_write(s_reg_write),
      .s_reg_addr(s_reg_addr),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_rvalid(s_reg_rvalid),
      .s_reg_rdata(s_reg_rdata),
      .s_redirect_valid(s_redirect_valid),
      .read_counters(read_counters),
      .counters_done(counters_done)
  );

  // The queue's write sources come from the counter events inside the top
  tb_delivery u_delivery (
      .clk(clk),
      .rst(rst),
      .cnt_add(u_dut.cnt_add),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_target(s_redirect_target),
      .m_uop_valid(m_uop_valid),
      .m_uop_pc(m_uop_pc),
      .m_uop_ready(m_uop_ready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr(m_axi_araddr),
      .priv(priv),
      .satp(satp)
  );

  bind br_ifu br_ifu_checker u_checker (.*);

  always #5 clk = ~clk;

  // Program
  tb_random rng;
  initial begin
    br_sva_pkg::stop_at_failure = 1'b0;
    load_program();
    board = new;
    rng   = new(seed, 32'h0000_7070);
    $display("program %s seed %0d: %0d micro-ops, %0d instructions, %0d stores", prog, seed, exp_pc.size(),
             steps.size(), stores.size());
  end

  // Reset, at the start and once in mid-traffic when the knob asks
  int reset_left = 10;
  bit mid_reset_done = 0;
  longint reset_end = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst && rst_last) begin
      mem_restore();
      board.reset();
      reset_end = cycle + 1;
    end
    // Wait for a read in flight, so that the reset meets AXI traffic, or,
    // with reset_on_flush, for a flush that is not taken in this cycle. The
    // reset never comes within the last 50 micro-ops of the run, because a
    // reset after the end would not restart the program.
    if (!mid_reset_done && knob_reset_at != 0 && cycle >= knob_reset_at &&
        ((knob_reset_on_flush ? u_backend.s_flush_valid && !s_flush_ready : u_l2.count_live() > 0) ||
         cycle >= knob_reset_at + 2000 || u_backend.pos + 50 >= exp_pc.size())) begin
      mid_reset_done = 1;
      reset_left = rng.range(1, 8);
      $display("cycle %0d: reset in mid-traffic for %0d cycles, program restarts", cycle, reset_left);
    end
    if (reset_left > 0) begin
      rst <= 1;
      rst_last <= (reset_left == 1);
      reset_left--;
    end else begin
      rst <= 0;
      rst_last <= 0;
    end
  end

  // Watchdogs and the end of the test
  localparam int END_RUN = 0;
  localparam int END_DRAIN = 1;
  localparam int END_COUNTERS = 2;
  localparam int END_REPORT = 3;
  int end_state = END_RUN;
  longint end_since = 0;
  assign final_commit  = (end_state != END_RUN);
  assign read_counters = (end_state == END_COUNTERS);

  always @(posedge clk) begin
    if (!rst) begin
      if (cycle - u_backend.last_progress > knob_watchdog && end_state == END_RUN) begin
        board.fail("no progress on the committed path", $sformatf(
                   "micro-op %0d within %0d cycles", u_backend.pos, knob_watchdog), "nothing");
      end
      if (cycle >= knob_max_cycles) begin
        board.fail("cycle cap reached", $sformatf("end before cycle %0d", knob_max_cycles), $sformatf(
                   "micro-op %0d of %0d", u_backend.pos, exp_pc.size()));
      end
      case (end_state)
        END_RUN:
        if (backend_done) begin
          end_state <= END_DRAIN;
          test_ending = 1;
          end_since   = cycle;
        end
        END_DRAIN:
        if (cycle - end_since > 40 && u_backend.commit_queue.size() == 0 && u_l2.probe_waiting.size() == 0)
          end_state <= END_COUNTERS;
        END_COUNTERS: if (counters_done) end_state <= END_REPORT;
        default: ;
      endcase
    end
    if (board != null && board.failed + br_sva_pkg::failures > 0) finish_test();
    if (end_state == END_REPORT) finish_test();
  end

  task automatic finish_test();
    check_counters();
    check_window();
    check_range();
    if (end_state == END_REPORT) u_regs.report();
    report_rate();
    if (end_state == END_REPORT) u_delivery.report();
    $display(
        "program %s seed %0d: %0d cycles, %0d micro-ops taken, %0d on the committed path, %0d discarded",
        prog, seed, cycle, u_backend.uops_total, u_backend.uops_committed_path, u_backend.uops_wrong_path);
    $display("  redirects DIR %0d TARGET %0d RET %0d MISFETCH %0d EXC %0d XRET %0d REPLAY %0d, commits %0d",
             u_backend.redirects_by_cause[0], u_backend.redirects_by_cause[1],
             u_backend.redirects_by_cause[2], u_backend.redirects_by_cause[3],
             u_backend.redirects_by_cause[4], u_backend.redirects_by_cause[5],
             u_backend.redirects_by_cause[6], u_backend.commits);
    $display(
        "  L2 reads %0d (%0d with errors), probes acknowledged %0d, walks %0d (%0d faulting), stale checks %0d",
        u_l2.reads_done, u_l2.error_replies, u_l2.probes_acked, u_tlb.walks_done, u_tlb.walk_faults,
        board.stale_checked);
    if (knob_probe_ahead_rate > 0) $display("  probes ahead of the committed path %0d", u_l2.probes_ahead);
    if (end_state == END_REPORT)
      $display("  micro-op cache lines finished %0d, dropped with the fill buffer full %0d, dropped by a flush %0d",
               u_regs.counters[`BR_CNT_UOC_FILL_LINES], u_regs.counters[`BR_CNT_UOC_FILL_FULL],
               u_regs.counters[`BR_CNT_UOC_FILL_FLUSHED]);
    $display("  blocks covered wholly by the instruction before: one after a single %0d, after a pair one %0d, two %0d, three %0d",
             u_backend.covered_single, u_backend.covered_pair[1], u_backend.covered_pair[2],
             u_backend.covered_pair[3]);
    if (knob_reset_on_flush)
      board.check(u_backend.flushes_held > 0, "no reset met a pending flush", "at least 1", "0");
    if (knob_covered_min > 0)
      board.check(u_backend.covered_pair[2] + u_backend.covered_pair[3] >= knob_covered_min,
                  "too few fused pairs that cover two or more blocks wholly", $sformatf(
                  "at least %0d", knob_covered_min), $sformatf(
                  "%0d", u_backend.covered_pair[2] + u_backend.covered_pair[3]));
    if (br_sva_pkg::failures > 0)
      $display("  checker assertions failed %0d, the first %s", br_sva_pkg::failures, br_sva_pkg::first_failure);
    if (board.failed + br_sva_pkg::failures == 0 && u_backend.pos < exp_pc.size())
      board.fail("test ended before the end of exp.txt", $sformatf("%0d micro-ops", exp_pc.size()), $sformatf(
                 "%0d", u_backend.pos));
    if (end_state == END_REPORT) $display("program %s seed %0d: reached the end of the test", prog, seed);
    $display("%0d passed, %0d failed", board.passed, board.failed + br_sva_pkg::failures);
    if (board.failed + br_sva_pkg::failures != 0) begin
`ifdef BR_COVERAGE
      // A $fatal in the coverage build exits without writing the coverage
      // data, which a run failing only as the known issues list must keep
      $c("Verilated::threadContextp()->coveragep()->write();");
`endif
      $fatal(1, "program %s seed %0d failed", prog, seed);
    end
    $finish;
  endtask

  // Counters read at the end, checked where the back end knows the answer
  task automatic check_counters();
    string names[`BR_CNT_NUM];
    if (end_state != END_REPORT) return;
    names = counter_names;
    for (int i = 0; i < `BR_CNT_NUM; i++) $display("  counter %s %0d", names[i], u_regs.counters[i]);
    for (int i = 0; i < 7; i++)
      board.check(u_regs.counters[6+i] == 64'(u_backend.redirects_by_cause[i]), $sformatf(
                  "counter %s differs from the redirects sent", names[6+i]), $sformatf(
                  "%0d", u_backend.redirects_by_cause[i]), $sformatf("%0d", u_regs.counters[6+i]));
    board.check(u_regs.counters[0] + u_regs.counters[1] >= 64'(u_backend.uops_received),
                "UOPS_UOC plus UOPS_DEC below the micro-ops delivered", $sformatf(
                "at least %0d", u_backend.uops_received), $sformatf(
                "%0d", u_regs.counters[0] + u_regs.counters[1]));
    board.check(u_regs.counters[3] <= u_regs.counters[2], "UOC_HITS above UOC_LOOKUPS", $sformatf(
                "at most %0d", u_regs.counters[2]), $sformatf("%0d", u_regs.counters[3]));
    board.check(
        u_regs.counters[15] + 4 >= 64'(u_regs.counter_read_at[15] - reset_end) &&
                u_regs.counters[15] <= 64'(u_regs.counter_read_at[15] - reset_end) + 4,
        "CYCLES counter", $sformatf("about %0d", u_regs.counter_read_at[15] - reset_end), $sformatf(
        "%0d", u_regs.counters[15]));
  endtask

  // Counter events from the window marker to the end
  task automatic check_window();
    if (!knob_count_from || end_state != END_REPORT) return;
    if (!u_regs.window_done) begin
      board.fail("counter window never opened", $sformatf("visit %0d of %h", knob_count_visits, knob_count_pc
                 ), $sformatf("%0d visits", u_backend.marker_visits));
      return;
    end
    for (int i = 0; i < `BR_CNT_NUM; i++)
      $display("  window %s %0d", counter_names[i], u_regs.counters[i] - u_regs.window_start[i]);
    foreach (knob_count_rules[i]) begin
      longint events;
      int index;
      index  = knob_count_rules[i].counter;
      events = longint'(u_regs.counters[index] - u_regs.window_start[index]);
      if (knob_count_rules[i].is_max)
        board.check(events <= knob_count_rules[i].limit, $sformatf(
                    "%s events after the warm-up above the bound", counter_names[index]), $sformatf(
                    "at most %0d", knob_count_rules[i].limit), $sformatf("%0d", events));
      else
        board.check(events >= knob_count_rules[i].limit, $sformatf(
                    "%s events after the warm-up below the bound", counter_names[index]), $sformatf(
                    "at least %0d", knob_count_rules[i].limit), $sformatf("%0d", events));
    end
  endtask

  // Redirects resolved inside the knob's PC range
  task automatic check_range();
    if (!knob_range || end_state != END_REPORT) return;
    for (int i = 0; i < 7; i++)
      $display("  range %s %0d", cause_names[i], u_backend.range_redirects[i]);
    foreach (knob_range_rules[i])
      board.check(u_backend.range_redirects[knob_range_rules[i].cause] <= knob_range_rules[i].limit, $sformatf(
                  "%s redirects inside %h to %h above the bound", cause_names[knob_range_rules[i].cause],
                  knob_range_start, knob_range_end), $sformatf("at most %0d", knob_range_rules[i].limit),
                  $sformatf("%0d", u_backend.range_redirects[knob_range_rules[i].cause]));
  endtask

  // Micro-ops per cycle from the loop, over whole iterations after the skipped ones
  task automatic report_rate();
    int  first;
    int  last;
    real rate;
    if (!knob_measure || end_state != END_REPORT) return;
    first = knob_loop_skip;
    last  = u_backend.loop_cycles.size() - 1;
    if (last <= first) begin
      board.fail("loop measurement", $sformatf("more than %0d iterations", first + 1), $sformatf(
                 "%0d", last + 1));
      return;
    end
    rate = real'(u_backend.loop_uops[last] - u_backend.loop_uops[first]) /
           real'(u_backend.loop_cycles[last] - u_backend.loop_cycles[first]);
    $display("delivery rate %0.2f micro-ops per cycle over %0d iterations of %h to %h", rate, last - first,
             knob_loop_start, knob_loop_end);
    if (knob_min_rate > 0.0)
      board.check(rate >= knob_min_rate, "delivery rate below the target", $sformatf("%0.2f", knob_min_rate),
                  $sformatf("%0.2f", rate));
  endtask

endmodule
