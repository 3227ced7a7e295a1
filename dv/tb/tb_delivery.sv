// Queue-write sources after each resteer: early wake, criticality, reset
`include "br_defs.vh"

module tb_delivery (
    input wire clk,
    input wire rst,

    input wire [`BR_CNT_NUM*4-1:0] cnt_add,

    input wire                s_redirect_valid,
    input wire [`BR_XLEN-1:0] s_redirect_target,

    input wire [         `BR_LANES-1:0] m_uop_valid,
    input wire [`BR_LANES*`BR_VA_W-1:0] m_uop_pc,
    input wire                          m_uop_ready,

    input wire                m_axi_arvalid,
    input wire                m_axi_arready,
    input wire [`BR_PA_W-1:0] m_axi_araddr,

    input wire [`BR_PRIV_W-1:0] priv,
    input wire [  `BR_XLEN-1:0] satp
);
  import tb_pkg::*;
  import tb_scoreboard_pkg::*;

  localparam int WAKE_UOC_CYCLES = 6;

  localparam int EP_IDLE = 0;
  localparam int EP_FIRST = 1;
  localparam int EP_UOC = 2;
  localparam int EP_RESOLVE = 3;

  // Episode from one back-end redirect to the next
  int ep_state;
  longint ep_start;
  bit [63:0] ep_target;
  int uoc_cycles;
  int uoc_uops;
  int gap;
  int switch_gap;
  int switch_index;
  bit [63:0] delivered_pc[$];
  bit [37:0] lines_read[bit [37:0]];
  bit reading_lines;

  // Episode trace (+wake_trace): one line per resteer, with a mark for
  // every counted cycle (U cache, D decoder, B both, S squash, . empty)
  bit wake_trace;
  string ep_marks;
  longint ep_switch_at;

  // Results
  int resteers = 0;
  int uoc_first = 0;
  int wake_switches = 0;
  int wake_line_missed = 0;
  int wake_interrupted = 0;
  int wake_qualifying = 0;
  int wake_good = 0;
  int source_visits[$];
  int source_checked[$];
  int source_from_uoc[$];
  int wake_in_redirect = 0;
  int override_near_redirect = 0;
  longint last_redirect_at;
  longint last_override_at;
  longint last_wake_at;
  bit reset_pending;
  int reset_checked = 0;

  // Predecode corrections by the source of the last queue write before them
  bit last_write_uoc;
  bit have_last_write;
  int corrections_after_uoc = 0;
  int corrections_after_dec = 0;

  // br_sel registers its queue-write and wake events, so lanes UOPS_UOC,
  // UOPS_DEC and EARLY_WAKES of cnt_add come a cycle after the cycle they
  // count. Every other input is delayed by a cycle here, and each cycle is
  // judged once all of its lanes are in.
  bit                          rst_prev = 1;
  bit [     `BR_CNT_NUM*4-1:0] cnt_add_prev;
  bit                          s_redirect_valid_prev;
  bit [          `BR_XLEN-1:0] s_redirect_target_prev;
  bit [         `BR_LANES-1:0] m_uop_valid_prev;
  bit [`BR_LANES*`BR_VA_W-1:0] m_uop_pc_prev;
  bit                          m_uop_ready_prev;
  bit                          m_axi_arvalid_prev;
  bit                          m_axi_arready_prev;
  bit [          `BR_PA_W-1:0] m_axi_araddr_prev;
  bit [        `BR_PRIV_W-1:0] priv_prev;
  bit [          `BR_XLEN-1:0] satp_prev;

  always @(posedge clk) begin
    rst_prev               <= rst;
    cnt_add_prev           <= cnt_add;
    s_redirect_valid_prev  <= s_redirect_valid;
    s_redirect_target_prev <= s_redirect_target;
    m_uop_valid_prev       <= m_uop_valid;
    m_uop_pc_prev          <= m_uop_pc;
    m_uop_ready_prev       <= m_uop_ready;
    m_axi_arvalid_prev     <= m_axi_arvalid;
    m_axi_arready_prev     <= m_axi_arready;
    m_axi_araddr_prev      <= m_axi_araddr;
    priv_prev              <= priv;
    satp_prev              <= satp;
  end

  function automatic void trace_end(string outcome);
    if (!wake_trace) return;
    if (ep_switch_at >= 0)
      $display("wake trace: resteer at %0d to %h, %0d cycles from the micro-op cache, switch at %0d with %0d empty, %s: %s",
               ep_start, ep_target, uoc_cycles, ep_switch_at, switch_gap, outcome, ep_marks);
    else
      $display("wake trace: resteer at %0d to %h, %0d cycles from the micro-op cache, %s: %s", ep_start,
               ep_target, uoc_cycles, outcome, ep_marks);
  endfunction

  function automatic void new_episode(bit [63:0] target);
    ep_state = EP_FIRST;
    ep_marks = "";
    ep_switch_at = -1;
    ep_start = cycle;
    ep_target = target;
    uoc_cycles = 0;
    uoc_uops = 0;
    gap = 0;
    delivered_pc.delete();
    lines_read.delete();
    reading_lines = 1;
  endfunction

  function automatic void first_write(bit from_uoc);
    string want;
    string seen;
    if (from_uoc) uoc_first++;
    foreach (knob_first_source[i]) begin
      if (knob_first_source[i].pc[47:0] != ep_target[47:0]) continue;
      source_visits[i]++;
      if (source_visits[i] <= knob_first_source[i].skip) continue;
      source_checked[i]++;
      if (from_uoc) source_from_uoc[i]++;
      want = knob_first_source[i].from_uoc ? "micro-op cache" : "decoder";
      seen = from_uoc ? "micro-op cache" : "decoder";
      board.check(from_uoc == knob_first_source[i].from_uoc, $sformatf(
                  "first queue write after resteer %0d to %h", source_visits[i], ep_target), $sformatf(
                  "from the %s", want), $sformatf("from the %s", seen));
    end
  endfunction

  // The switch line hits the instruction cache if no AXI read fetched it
  // between the resteer and the switch.
  function automatic void resolve(bit [63:0] pc);
    bit [43:0] pa;
    ep_state = EP_IDLE;
    if (!fetch_pa(pc, priv_prev, satp_prev, pa) || lines_read.exists(pa[43:6])) begin
      wake_line_missed++;
      trace_end($sformatf("line of %h read from L2", pc));
      return;
    end
    wake_qualifying++;
    if (switch_gap <= 1) wake_good++;
    trace_end($sformatf("qualifying at %h", pc));
    if (verbose)
      $display(
          "cycle %0d: wake switch at %h after %0d cycles from the micro-op cache, %0d empty",
          cycle - 1,
          pc,
          uoc_cycles,
          switch_gap
      );
  endfunction

  // Knobs are read at time zero in another block, so the tallies are sized at the first edge
  function automatic void size_tallies();
    while (source_visits.size() < knob_first_source.size()) begin
      source_visits.push_back(0);
      source_checked.push_back(0);
      source_from_uoc.push_back(0);
    end
  endfunction

  initial wake_trace = $test$plusargs("wake_trace");

  always @(posedge clk) begin
    bit [`BR_CNT_NUM*4-1:0] events;
    size_tallies();
    events = cnt_add_prev;
    events[`BR_CNT_UOPS_UOC*4+:4] = cnt_add[`BR_CNT_UOPS_UOC*4+:4];
    events[`BR_CNT_UOPS_DEC*4+:4] = cnt_add[`BR_CNT_UOPS_DEC*4+:4];
    events[`BR_CNT_EARLY_WAKES*4+:4] = cnt_add[`BR_CNT_EARLY_WAKES*4+:4];
    if (rst_prev) begin
      ep_state = EP_IDLE;
      reset_pending = 1;
      have_last_write = 0;
      last_redirect_at = -100;
      last_override_at = -100;
      last_wake_at = -100;
    end else begin
      bit [3:0] from_uoc;
      bit [3:0] from_dec;
      bit squash;
      from_uoc = events[`BR_CNT_UOPS_UOC*4+:4];
      from_dec = events[`BR_CNT_UOPS_DEC*4+:4];
      squash   = events[`BR_CNT_SQ_OVERRIDE*4+:4] != 0 || events[`BR_CNT_SQ_PREDECODE*4+:4] != 0;

      if (events[`BR_CNT_SQ_PREDECODE*4+:4] != 0 && have_last_write) begin
        if (last_write_uoc) corrections_after_uoc++;
        else corrections_after_dec++;
      end
      if (from_uoc != 0 || from_dec != 0) begin
        have_last_write = 1;
        last_write_uoc  = from_uoc != 0 && from_dec == 0;
      end

      // First queue write after reset
      if (reset_pending && (from_uoc != 0 || from_dec != 0)) begin
        reset_pending = 0;
        if (knob_reset_source >= 0) begin
          reset_checked++;
          board.check(int'(from_uoc != 0) == knob_reset_source, "first queue write after reset", $sformatf(
                      "from the %s", knob_reset_source != 0 ? "micro-op cache" : "decoder"), $sformatf(
                      "%0d micro-ops from the micro-op cache, %0d from the decoder", from_uoc, from_dec));
        end
      end

      // Proximity of overrides, wakes and back-end redirects
      // The decoder takes a cycle to wake, so the cycle after a wake event counts too
      if (events[`BR_CNT_EARLY_WAKES*4+:4] != 0) last_wake_at = cycle;
      if (s_redirect_valid_prev && cycle - last_wake_at <= 1) wake_in_redirect++;
      if (events[`BR_CNT_SQ_OVERRIDE*4+:4] != 0) begin
        if (cycle - last_redirect_at <= 2) override_near_redirect++;
        last_override_at = cycle;
      end
      if (s_redirect_valid_prev && cycle - last_override_at <= 2 && last_override_at != cycle)
        override_near_redirect++;

      // Lines read from L2 while the episode waits for its switch
      if (m_axi_arvalid_prev && m_axi_arready_prev && reading_lines) lines_read[m_axi_araddr_prev[43:6]] = 1;

      // Micro-ops taken by the back end, in order
      if (ep_state != EP_IDLE && !s_redirect_valid_prev && m_uop_ready_prev && m_uop_valid_prev[0]) begin
        for (int lane = 0; lane < `BR_LANES; lane++)
        if (m_uop_valid_prev[lane])
          delivered_pc.push_back({{16{m_uop_pc_prev[lane*`BR_VA_W+47]}}, m_uop_pc_prev[lane*`BR_VA_W+:`BR_VA_W]});
      end

      // Episode trace
      if (wake_trace && (ep_state == EP_FIRST || ep_state == EP_UOC) && cycle > ep_start + 2)
        ep_marks = {ep_marks, squash ? "S" : (from_uoc != 0 && from_dec != 0) ? "B" :
                    (from_uoc != 0) ? "U" : (from_dec != 0) ? "D" : "."};

      // The front end applies the redirect a cycle after the port, so writes
      // counted in the two cycles after it may still come from the squashed path
      if (ep_state != EP_IDLE && cycle > ep_start + 2) begin
        case (ep_state)
          EP_FIRST:
          if (from_uoc != 0 || from_dec != 0) begin
            first_write(from_uoc != 0);
            if (from_uoc != 0 && from_dec == 0) begin
              ep_state   = EP_UOC;
              uoc_cycles = 1;
              uoc_uops   = int'(from_uoc);
            end else begin
              ep_state = EP_IDLE;
              trace_end("first write from the decoder");
            end
          end
          EP_UOC:
          if (squash) begin
            wake_interrupted++;
            ep_state = EP_IDLE;
            trace_end("squashed");
          end else if (from_dec != 0) begin
            switch_gap = (from_uoc != 0) ? 0 : gap;
            if (from_uoc != 0) uoc_cycles++;
            switch_index  = uoc_uops + int'(from_uoc);
            reading_lines = 0;
            ep_switch_at  = cycle - 1;
            if (uoc_cycles >= WAKE_UOC_CYCLES) begin
              wake_switches++;
              ep_state = EP_RESOLVE;
            end else begin
              ep_state = EP_IDLE;
              trace_end("too few cycles from the micro-op cache");
            end
          end else if (from_uoc != 0) begin
            uoc_cycles++;
            uoc_uops += int'(from_uoc);
            gap = 0;
          end else begin
            gap++;
          end
          default: ;
        endcase
      end
      if (ep_state == EP_RESOLVE && delivered_pc.size() > switch_index) resolve(delivered_pc[switch_index]);

      // A new resteer ends the episode before it
      if (s_redirect_valid_prev) begin
        if (ep_state == EP_UOC || ep_state == EP_RESOLVE) wake_interrupted++;
        if (ep_state != EP_IDLE) trace_end("ended by the next redirect");
        resteers++;
        last_redirect_at = cycle;
        new_episode(s_redirect_target_prev);
      end
    end
  end

  // Summary and the end-of-test checks
  task automatic report();
    real share;
    if (corrections_after_uoc + corrections_after_dec > 0)
      $display("  predecode corrections: %0d after a micro-op cache write, %0d after a decoder write",
               corrections_after_uoc, corrections_after_dec);
    if (knob_wake_share > 0 || knob_wake_min > 0) begin
      share = (wake_qualifying > 0) ? 100.0 * real'(wake_good) / real'(wake_qualifying) : 0.0;
      $display(
          "  resteers %0d, %0d starting from the micro-op cache, %0d switching to the decoder after %0d cycles",
          resteers, uoc_first, wake_switches, WAKE_UOC_CYCLES);
      $display("  switches whose line was read from L2 %0d, interrupted %0d", wake_line_missed,
               wake_interrupted);
      $display(
          "early wake: %0d qualifying resteers, %0d with at most one empty cycle at the switch (%0.1f%%)",
          wake_qualifying, wake_good, share);
      board.check(wake_qualifying >= knob_wake_min, "too few qualifying resteers for the early-wake share",
                  $sformatf("at least %0d", knob_wake_min), $sformatf("%0d", wake_qualifying));
      if (wake_qualifying > 0)
        board.check(share >= real'(knob_wake_share), "early-wake share below the target", $sformatf(
                    "at least %0d%%", knob_wake_share), $sformatf("%0.1f%%", share));
    end
    foreach (knob_first_source[i]) begin
      $display("resteers to %h: %0d, %0d checked, %0d starting from the micro-op cache",
               knob_first_source[i].pc, source_visits[i], source_checked[i], source_from_uoc[i]);
      board.check(source_checked[i] >= knob_first_source[i].min_count, $sformatf(
                  "too few resteers to %h", knob_first_source[i].pc), $sformatf(
                  "at least %0d checked", knob_first_source[i].min_count), $sformatf("%0d", source_checked[i]
                  ));
    end
    if (knob_reset_source >= 0) begin
      $display("first writes after reset checked: %0d", reset_checked);
      board.check(reset_checked >= 1 + (knob_reset_at != 0), "first write after a reset not seen", $sformatf(
                  "%0d", 1 + (knob_reset_at != 0)), $sformatf("%0d", reset_checked));
    end
    if (knob_wake_redirects > 0) begin
      $display("back-end redirects in a wake cycle: %0d", wake_in_redirect);
      board.check(wake_in_redirect >= knob_wake_redirects, "too few redirects in a wake cycle", $sformatf(
                  "at least %0d", knob_wake_redirects), $sformatf("%0d", wake_in_redirect));
    end
    if (knob_override_redirects > 0) begin
      $display("overrides within two cycles of a back-end redirect: %0d", override_near_redirect);
      board.check(override_near_redirect >= knob_override_redirects,
                  "too few overrides next to a back-end redirect", $sformatf(
                  "at least %0d", knob_override_redirects), $sformatf("%0d", override_near_redirect));
    end
  endtask

endmodule
