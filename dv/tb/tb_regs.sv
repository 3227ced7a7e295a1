// Register port agent: PMP set-up after every reset, counters at the end
`include "br_defs.vh"

module tb_regs (
    input wire clk,
    input wire rst,
    input wire rst_last,

    output reg                       s_reg_valid,
    input  wire                      s_reg_ready,
    output reg                       s_reg_write,
    output reg  [`BR_REG_ADDR_W-1:0] s_reg_addr,
    output reg  [`BR_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                      s_reg_rvalid,
    input  wire [`BR_REG_DATA_W-1:0] s_reg_rdata,

    input wire s_redirect_valid,

    input  wire read_counters,
    output reg  counters_done
);
  import tb_pkg::*;
  import tb_scoreboard_pkg::*;

  typedef struct packed {
    bit        write;
    bit [11:0] addr;
    bit [63:0] data;
    bit        check;
    int        counter;
  } access_t;

  access_t accesses[$];
  access_t reads_waiting[$];
  localparam int OWED_RESET = 8;
  int reset_run = 0;
  bit [63:0] counters[`BR_CNT_NUM];
  longint counter_read_at[`BR_CNT_NUM];

  // Counters read when the counter window opens; -2 tags those reads
  bit [63:0] window_start[`BR_CNT_NUM];
  bit window_asked;
  int window_left;
  bit window_done;
  bit first_cycle;
  bit counters_asked;
  int counters_left;

  // CTRL enable toggles: [new value][accepted with a redirect]
  tb_random rng;
  bit enable_value;
  longint toggle_at;
  bit armed;
  longint armed_since;
  longint toggles[2][2];

  function automatic access_t make(bit write, bit [11:0] addr, bit [63:0] data, bit check, int counter);
    access_t a;
    a.write = write;
    a.addr = addr;
    a.data = data;
    a.check = check;
    a.counter = counter;
    return a;
  endfunction

  // PMP entry 0 is NAPOT over the whole space with RWX, so S and U fetch work
  function automatic void setup_after_reset();
    accesses.delete();
    accesses.push_back(make(0, `BR_REG_CTRL, 64'h1, 1, -1));
    if (knob_pmp) begin
      bit [63:0] cfg0, cfg2;
      for (int i = 0; i < 8; i++) begin
        cfg0[8*i+:8] = knob_pmp_cfg[i];
        cfg2[8*i+:8] = knob_pmp_cfg[8+i];
      end
      for (int i = 0; i < 16; i++) accesses.push_back(make(1, `BR_REG_PMPADDR0 + 12'(8 * i), knob_pmp_addr[i], 0, -1));
      accesses.push_back(make(1, `BR_REG_PMPCFG0, cfg0, 0, -1));
      accesses.push_back(make(1, `BR_REG_PMPCFG2, cfg2, 0, -1));
    end else begin
      accesses.push_back(make(1, `BR_REG_PMPADDR0, 64'h3ff_ffff_ffff, 0, -1));
      accesses.push_back(make(1, `BR_REG_PMPCFG0, 64'h1f, 0, -1));
    end
    if (!knob_uoc_enable) accesses.push_back(make(1, `BR_REG_CTRL, 64'h0, 0, -1));
    if (!knob_pmp) begin
      accesses.push_back(make(0, `BR_REG_PMPADDR0, 64'h3ff_ffff_ffff, 1, -1));
      accesses.push_back(make(0, `BR_REG_PMPCFG0, 64'h1f, 1, -1));
    end
    accesses.push_back(make(0, `BR_REG_CRIT_FE_THRESH, 64'd10, 1, -1));
    accesses.push_back(make(0, `BR_REG_CRIT_TOTAL_THRESH, 64'd20, 1, -1));
    accesses.push_back(make(0, `BR_REG_CRIT_WINDOWS, 64'd4, 1, -1));
    accesses.push_back(make(0, `BR_REG_UOC_PRIO_CAP, 64'd2, 1, -1));
    accesses.push_back(make(0, `BR_REG_UOC_HALF_LIFE, 64'd256, 1, -1));
    accesses.push_back(make(0, `BR_REG_CTRL, 64'(knob_uoc_enable), 1, -1));
    accesses.push_back(make(0, 12'h038, 64'h0, 1, -1));
    foreach (knob_reg_writes[i]) begin
      accesses.push_back(make(1, knob_reg_writes[i].addr, knob_reg_writes[i].data, 0, -1));
      accesses.push_back(make(0, knob_reg_writes[i].addr, knob_reg_writes[i].data, 1, -1));
    end
  endfunction

  function automatic void push_toggle(bit at_front);
    enable_value = !enable_value;
    if (at_front) begin
      accesses.push_front(make(0, `BR_REG_CTRL, 64'(enable_value), 1, -1));
      accesses.push_front(make(1, `BR_REG_CTRL, 64'(enable_value), 0, -1));
    end else begin
      accesses.push_back(make(1, `BR_REG_CTRL, 64'(enable_value), 0, -1));
      accesses.push_back(make(0, `BR_REG_CTRL, 64'(enable_value), 1, -1));
    end
  endfunction

  // Toggles wait for a queue with nothing else in it, and the armed ones for
  // a redirect, which they join in its cycle by driving on the falling edge.
  task automatic falling_edge();
    if (!rst && armed && s_redirect_valid && !s_reg_valid) begin
      armed = 0;
      push_toggle(1);
      drive_head();
    end
  endtask

  task automatic toggle_step();
    if (!knob_toggle || test_ending || accesses.size() != 0) return;
    if (armed) begin
      if (cycle - armed_since > 2000) begin
        armed = 0;
        push_toggle(0);
      end
      return;
    end
    if (cycle < toggle_at) return;
    toggle_at = cycle + longint'(rng.range(knob_toggle_min, knob_toggle_max));
    if (rng.percent(knob_toggle_redirect_pct)) begin
      armed = 1;
      armed_since = cycle;
    end else begin
      push_toggle(0);
    end
  endtask

  function automatic void report();
    if (!knob_toggle) return;
    $display("  enable toggles: %0d set and %0d cleared, of which %0d and %0d in a redirect cycle",
             toggles[1][0] + toggles[1][1], toggles[0][0] + toggles[0][1], toggles[1][1], toggles[0][1]);
    for (int value = 0; value < 2; value++)
      board.check(toggles[value][1] >= knob_toggle_redirect_min, $sformatf(
                  "enable %s in a redirect cycle too rarely", value ? "set" : "cleared"), $sformatf(
                  "at least %0d", knob_toggle_redirect_min), $sformatf("%0d", toggles[value][1]));
  endfunction

  task automatic drive_head();
    if (accesses.size() > 0) begin
      s_reg_valid <= 1;
      s_reg_write <= accesses[0].write;
      s_reg_addr  <= accesses[0].addr;
      s_reg_wdata <= accesses[0].data;
    end else begin
      s_reg_valid <= 0;
    end
  endtask

  task automatic rising_edge();
    if (rng == null) rng = new(seed, 32'h0000_4e61);
    if (rst) begin
      // Reads taken before the reset are still answered after a reset of up
      // to OWED_RESET cycles, but their data is no longer wanted
      reset_run++;
      foreach (reads_waiting[i]) begin
        reads_waiting[i].check = 0;
        reads_waiting[i].counter = -1;
      end
      if (reset_run > OWED_RESET) reads_waiting.delete();

      // The first access waits through reset and must be taken right after it
      setup_after_reset();
      enable_value = knob_uoc_enable;
      armed = 0;
      toggle_at = cycle + longint'(knob_toggle_max);
      foreach (toggles[i, j]) toggles[i][j] = 0;
      counters_done <= 0;
      counters_asked = 0;
      window_asked = 0;
      window_done = 0;
      first_cycle = rst_last;
      drive_head();
    end else begin
      reset_run = 0;
      if (first_cycle)
        board.check(s_reg_ready, "register port not ready in the first cycle after reset", "s_reg_ready 1",
                    "s_reg_ready 0");
      first_cycle = 0;

      if (s_reg_rvalid) begin
        if (reads_waiting.size() == 0) begin
          board.fail("register read data with no read", "no s_reg_rvalid", "s_reg_rvalid");
        end else begin
          access_t a;
          a = reads_waiting.pop_front();
          if (a.check)
            board.check(s_reg_rdata == a.data, $sformatf("register %h reads back wrong", a.addr), $sformatf(
                        "%h", a.data), $sformatf("%h", s_reg_rdata));
          if (a.counter <= -2) begin
            window_start[-2-a.counter] = s_reg_rdata;
            window_left--;
            if (window_left == 0) window_done = 1;
          end
          if (a.counter >= 0) begin
            counters[a.counter] = s_reg_rdata;
            counters_left--;
            if (counters_left == 0) counters_done <= 1;
          end
        end
      end

      if (s_reg_valid && s_reg_ready) begin
        access_t a;
        a = accesses.pop_front();
        if (!a.write) reads_waiting.push_back(a);
        if (a.write && a.addr == `BR_REG_CTRL && knob_toggle) begin
          toggles[a.data[0]][s_redirect_valid]++;
          if (verbose)
            $display("cycle %0d: CTRL enable %0d accepted%s", cycle, a.data[0], s_redirect_valid ?
                     " with a redirect" : "");
        end
        if (a.counter >= 0) counter_read_at[a.counter] = cycle;
      end

      if (count_marker_hit && !window_asked) begin
        window_asked = 1;
        window_left  = `BR_CNT_NUM;
        for (int i = 0; i < `BR_CNT_NUM; i++) accesses.push_back(make(0, `BR_REG_CNT_BASE + 12'(8 * i), 0, 0, -2 - i));
      end

      toggle_step();

      if (read_counters && !counters_asked) begin
        counters_asked = 1;
        counters_left  = `BR_CNT_NUM;
        for (int i = 0; i < `BR_CNT_NUM; i++) accesses.push_back(make(0, `BR_REG_CNT_BASE + 12'(8 * i), 0, 0, i));
      end
      drive_head();
    end
  endtask

  // One process drives the port on both edges
  always @(posedge clk or negedge clk) begin
    if (clk) rising_edge();
    else falling_edge();
  end

endmodule
