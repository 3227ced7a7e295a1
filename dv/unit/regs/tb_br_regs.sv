// Unit testbench for br_regs
`timescale 1ns / 1ps
`include "br_defs.vh"

module tb_br_regs;

  localparam CNT_ADD_W = 4;
  localparam PMP_CFG_W = 8;
  localparam PMP_ADDR_W = 42;
  localparam WATCHDOG_CYCLES = 200000;
  localparam logic [63:0] CNT_MASK = (64'd1 << `BR_CNT_W) - 1;
  localparam int COUNTERS = 19;
  localparam logic [11:0] COUNTER_END = 12'h400 + 12'(8 * COUNTERS);
  localparam logic [63:0] ADDR_MASK = (64'd1 << PMP_ADDR_W) - 1;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                                  s_reg_valid = 1'b0;
  logic                                  s_reg_ready;
  logic                                  s_reg_write = 1'b0;
  logic [            `BR_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic [            `BR_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                                  s_reg_rvalid;
  logic [            `BR_REG_DATA_W-1:0] s_reg_rdata;
  logic [     `BR_CNT_NUM*CNT_ADD_W-1:0] cnt_add = '0;
  logic                                  ctrl_uoc_enable;
  logic [                           6:0] crit_fe_thresh;
  logic [                           7:0] crit_total_thresh;
  logic [                           3:0] crit_windows;
  logic [                           2:0] uoc_prio_cap;
  logic [                          15:0] uoc_half_life;
  logic [ `BR_PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg;
  logic [`BR_PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr;
  logic                                  pmp_update;

  br_regs dut (
      .clk              (clk),
      .rst              (rst),
      .s_reg_valid      (s_reg_valid),
      .s_reg_ready      (s_reg_ready),
      .s_reg_write      (s_reg_write),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_rvalid     (s_reg_rvalid),
      .s_reg_rdata      (s_reg_rdata),
      .cnt_add          (cnt_add),
      .ctrl_uoc_enable  (ctrl_uoc_enable),
      .crit_fe_thresh   (crit_fe_thresh),
      .crit_total_thresh(crit_total_thresh),
      .crit_windows     (crit_windows),
      .uoc_prio_cap     (uoc_prio_cap),
      .uoc_half_life    (uoc_half_life),
      .pmp_cfg          (pmp_cfg),
      .pmp_addr         (pmp_addr),
      .pmp_update       (pmp_update)
  );

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // Reference model of the register file
  logic [63:0] m_ctrl, m_fe, m_total, m_windows, m_prio_cap, m_half_life;
  logic [ 7:0] m_cfg  [16];
  logic [63:0] m_addr [16];
  logic [63:0] m_count[COUNTERS];

  function automatic void model_reset();
    m_ctrl = 64'd1;
    m_fe = 64'd10;
    m_total = 64'd20;
    m_windows = 64'd4;
    m_prio_cap = 64'd2;
    m_half_life = 64'd256;
    for (int i = 0; i < 16; i++) begin
      m_cfg[i]  = 8'h00;
      m_addr[i] = 64'd0;
    end
    for (int i = 0; i < COUNTERS; i++) m_count[i] = 64'd0;
  endfunction

  function automatic logic [63:0] model_read(input logic [11:0] addr);
    logic [63:0] v;
    v = 64'd0;
    if (addr[2:0] != 3'd0) return 64'd0;
    case (addr)
      12'h000: v = m_ctrl;
      12'h008: v = m_fe;
      12'h010: v = m_total;
      12'h018: v = m_windows;
      12'h020: v = m_prio_cap;
      12'h028: v = m_half_life;
      12'h100: for (int i = 0; i < 8; i++) v[8*i+:8] = m_cfg[i];
      12'h108: for (int i = 0; i < 8; i++) v[8*i+:8] = m_cfg[8+i];
      default: begin
        if (addr >= 12'h180 && addr < 12'h200) begin
          int e = (addr - 12'h180) >> 3;
          // 4 KiB grain: bits 8:0 read as ones in NAPOT, bits 9:0 as zeros otherwise
          v = m_addr[e];
          if (m_cfg[e][4]) v[8:0] = 9'h1ff;
          else v[9:0] = 10'h000;
        end
        else if (addr >= 12'h400 && addr < COUNTER_END) v = m_count[(addr-12'h400)>>3];
      end
    endcase
    return v;
  endfunction

  function automatic logic [7:0] cfg_legal(input logic [7:0] b);
    logic [7:0] c;
    c = b & 8'h9f;
    if (!c[0]) c[1] = 1'b0;
    // NA4 is not selectable with a 4 KiB grain and becomes NAPOT
    if (c[4:3] == 2'd2) c[4:3] = 2'd3;
    return c;
  endfunction

  // Returns the counter written, or -1
  function automatic int model_write(input logic [11:0] addr, input logic [63:0] d);
    if (addr[2:0] != 3'd0) return -1;
    case (addr)
      12'h000: m_ctrl = {63'd0, d[0]};
      12'h008: m_fe = {57'd0, d[6:0]};
      12'h010: m_total = {56'd0, d[7:0]};
      12'h018: m_windows = {60'd0, d[3:0]};
      12'h020: m_prio_cap = {61'd0, d[2:0]};
      12'h028: m_half_life = {48'd0, d[15:0]};
      12'h100, 12'h108: begin
        for (int i = 0; i < 8; i++) begin
          int e = (addr == 12'h100) ? i : 8 + i;
          if (!m_cfg[e][7]) m_cfg[e] = cfg_legal(d[8*i+:8]);
        end
      end
      default: begin
        if (addr >= 12'h180 && addr < 12'h200) begin
          int e = (addr - 12'h180) >> 3;
          bit locked = m_cfg[e][7];
          if (e < 15 && m_cfg[e+1][7] && m_cfg[e+1][4:3] == 2'd1) locked = 1'b1;
          if (!locked) m_addr[e] = d & ADDR_MASK;
        end else if (addr >= 12'h400 && addr < COUNTER_END) begin
          return (addr - 12'h400) >> 3;
        end
      end
    endcase
    return -1;
  endfunction

  // Model follows the port at every edge
  localparam int OWED_RESET = 8;
  int reset_run = 0;
  logic [63:0] expected_q  [$];
  // Events are counted a cycle after they happen
  logic [COUNTERS*CNT_ADD_W-1:0] events_seen;
  always @(posedge clk) begin
    int written;
    written = -1;
    if (rst) begin
      // Read data owed when reset rises is still given after a reset of up
      // to OWED_RESET cycles
      reset_run++;
      model_reset();
      events_seen = '0;
      if (reset_run > OWED_RESET) expected_q.delete();
    end else begin
      reset_run = 0;
      if (s_reg_rvalid) begin
        if (expected_q.size() == 0) begin
          check(0, "read data with no read outstanding");
        end else begin
          automatic logic [63:0] e = expected_q.pop_front();
          check(s_reg_rdata === e, $sformatf("read data %h, expected %h", s_reg_rdata, e));
        end
      end
      check(
          pmp_update === (s_reg_valid && s_reg_ready && s_reg_write && s_reg_addr[2:0] == 3'd0 &&
                            (s_reg_addr == 12'h100 || s_reg_addr == 12'h108 ||
                             (s_reg_addr >= 12'h180 && s_reg_addr < 12'h200))),
          "pmp_update");
      if (s_reg_valid && s_reg_ready) begin
        if (s_reg_write) written = model_write(s_reg_addr, s_reg_wdata);
        else expected_q.push_back(model_read(s_reg_addr));
      end
      for (int c = 0; c < COUNTERS; c++) begin
        if (c == written) m_count[c] = s_reg_wdata & CNT_MASK;
        else if (c == 15) m_count[c] = (m_count[c] + 1) & CNT_MASK;
        else m_count[c] = (m_count[c] + events_seen[4*c+:4]) & CNT_MASK;
      end
      events_seen = cnt_add;
    end
  end

  // Outputs against the model after every edge
  always @(negedge clk) begin
    if (!rst) begin
      logic ok;
      ok = ctrl_uoc_enable === m_ctrl[0] && crit_fe_thresh === m_fe[6:0] && crit_total_thresh === m_total[7:0] &&
           crit_windows === m_windows[3:0] && uoc_prio_cap === m_prio_cap[2:0] &&
           uoc_half_life === m_half_life[15:0];
      for (int i = 0; i < 16; i++) begin
        ok = ok && pmp_cfg[8*i+:8] === m_cfg[i] && pmp_addr[42*i+:42] === m_addr[i][41:0];
      end
      if (!ok) check(0, "setting outputs differ from the model");
    end
  end

  // Port drivers, changing on the falling edge
  task automatic idle();
    s_reg_valid = 1'b0;
    s_reg_write = 1'b0;
  endtask

  task automatic access (input bit write, input logic [11:0] addr, input logic [63:0] data);
    @(negedge clk);
    s_reg_valid = 1'b1;
    s_reg_write = write;
    s_reg_addr  = addr;
    s_reg_wdata = data;
    @(posedge clk);
    while (!s_reg_ready) @(posedge clk);
    @(negedge clk);
    idle();
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [63:0] data);
    access (1'b1, addr, data);
  endtask

  task automatic read_reg(input logic [11:0] addr);
    access (1'b0, addr, 64'd0);
  endtask

  task automatic drain();
    repeat (3) @(posedge clk);
    check(expected_q.size() == 0, "reads left unanswered");
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    idle();
    repeat (cycles) begin
      @(posedge clk);
      #0.1;
      check(!s_reg_ready && !s_reg_rvalid, "port active in reset");
    end
    @(negedge clk);
    rst = 1'b0;
  endtask

  logic [11:0] mapped[$];

  task automatic read_all();
    foreach (mapped[i]) read_reg(mapped[i]);
    drain();
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog expired");
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "watchdog");
  end

  initial begin
    int seed;
    // The simulator's own seed unless one is given here
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    foreach (m_cfg[i]) m_cfg[i] = 8'h00;
    for (int a = 0; a < 6; a++) mapped.push_back(12'(8 * a));
    mapped.push_back(12'h100);
    mapped.push_back(12'h108);
    for (int i = 0; i < 16; i++) mapped.push_back(12'h180 + 12'(8 * i));
    for (int i = 0; i < COUNTERS; i++) mapped.push_back(12'h400 + 12'(8 * i));

    // Access in the first cycle after a power-up reset, which must be
    // longer than the reset that owed read data survives
    do_reset(OWED_RESET + 2);
    s_reg_valid = 1'b1;
    s_reg_write = 1'b0;
    s_reg_addr  = 12'h028;
    @(posedge clk);
    check(s_reg_ready === 1'b1, "not ready in the first cycle after reset");
    @(negedge clk);
    s_reg_write = 1'b1;
    s_reg_addr  = 12'h008;
    s_reg_wdata = 64'h55;
    @(posedge clk);
    @(negedge clk);
    idle();
    drain();

    // Reset values
    do_reset(3);
    read_all();

    // Read back and field masks
    for (int n = 0; n < 200; n++) begin
      automatic logic [11:0] a = mapped[$urandom_range(mapped.size()-1)];
      automatic logic [63:0] d = {$urandom, $urandom};
      write_reg(a, d);
      read_reg(a);
    end
    drain();
    read_all();

    // Unmapped and unaligned addresses
    for (int n = 0; n < 300; n++) begin
      automatic logic [11:0] a = 12'($urandom);
      write_reg(a, {$urandom, $urandom});
      read_reg(a);
    end
    drain();
    read_all();

    // Counter block past the last counter
    for (logic [11:0] a = COUNTER_END; a < 12'h508; a += 12'd8) begin
      write_reg(a, {$urandom, $urandom});
      read_reg(a);
    end
    drain();

    // PMP legal values: bits 6:5 zero, W only with R
    do_reset(2);
    write_reg(12'h100, 64'hff_e2_62_02_01_03_60_1f);
    read_reg(12'h100);
    drain();

    // Locking: entry 3 NAPOT locked, entry 5 TOR locked, entry 15 TOR locked
    do_reset(2);
    for (int i = 0; i < 16; i++) write_reg(12'h180 + 12'(8 * i), 64'h1111_0000 + i);
    write_reg(12'h100, {8'h00, 8'h00, 8'h89, 8'h00, 8'h9c, 8'h00, 8'h00, 8'h00});
    write_reg(12'h108, {8'h8d, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00});
    read_reg(12'h100);
    read_reg(12'h108);
    for (int i = 0; i < 16; i++) write_reg(12'h180 + 12'(8 * i), 64'hffff_ffff_ffff_0000 + i);
    write_reg(12'h100, 64'h0f0f_0f0f_0f0f_0f0f);
    write_reg(12'h108, 64'h0f0f_0f0f_0f0f_0f0f);
    read_all();
    check(
        m_addr[3] == 64'h1111_0003 && m_addr[4] == 64'h1111_0004 && m_addr[5] == 64'h1111_0005 &&
          m_addr[14] == 64'h1111_000e && m_addr[15] == 64'h1111_000f && m_addr[6][41:16] != 0 &&
          m_cfg[3] == 8'h9c && m_cfg[5] == 8'h89 && m_cfg[15] == 8'h8d && m_cfg[4] == 8'h0f,
        "model lock scenario not reached");
    // Locks survive until reset only
    do_reset(2);
    write_reg(12'h180 + 12'(8 * 3), 64'h42);
    read_reg(12'h180 + 12'(8 * 3));
    drain();

    // Counters count, take writes and wrap at 48 bits
    do_reset(2);
    for (int n = 0; n < 2000; n++) begin
      @(negedge clk);
      for (int c = 0; c < COUNTERS; c++) cnt_add[4*c+:4] = 4'($urandom_range(8));
      if ($urandom_range(3) == 0) begin
        s_reg_valid = 1'b1;
        s_reg_write = ($urandom_range(3) == 0);
        s_reg_addr = 12'h400 + 12'(8 * $urandom_range(COUNTERS - 1));
        s_reg_wdata = ($urandom_range(1) == 0) ?
            {$urandom, $urandom} : (CNT_MASK - $urandom_range(20));
      end else begin
        idle();
      end
    end
    @(negedge clk);
    idle();
    for (int c = 0; c < COUNTERS; c++) write_reg(12'h400 + 12'(8 * c), CNT_MASK - 3);
    repeat (5) @(posedge clk);
    read_all();
    check(m_count[15] < 64'd1000, "cycle counter did not wrap in the model");
    cnt_add = '0;

    // Read accepted in cycle T and reset from T+1 for 1 to 4 cycles: its
    // data comes in the first cycle after reset, with the values from
    // before it
    for (int len = 1; len <= 4; len++) begin
      write_reg(12'h010, 64'(8'h40 + len));
      @(negedge clk);
      s_reg_valid = 1'b1;
      s_reg_write = 1'b0;
      s_reg_addr  = 12'h010;
      @(posedge clk);
      check(s_reg_ready === 1'b1, "read taken before the reset");
      @(negedge clk);
      idle();
      rst = 1'b1;
      repeat (len) @(negedge clk);
      rst = 1'b0;
      #1;
      check(s_reg_rvalid === 1'b1 && s_reg_rdata === 64'(8'h40 + len), $sformatf(
            "read before a reset of %0d cycles: rvalid %b data %h in the first cycle after it, expected data %h",
            len, s_reg_rvalid, s_reg_rdata, 64'(8'h40 + len)));
      @(negedge clk);
      #1;
      check(s_reg_rvalid === 1'b0, "one read data beat per read");
    end

    // A reset longer than OWED_RESET cycles drops it
    @(negedge clk);
    s_reg_valid = 1'b1;
    s_reg_write = 1'b0;
    s_reg_addr  = 12'h010;
    @(negedge clk);
    idle();
    rst = 1'b1;
    repeat (OWED_RESET + 1) @(negedge clk);
    rst = 1'b0;
    #1;
    check(s_reg_rvalid === 1'b0, "read data after a reset longer than the owed limit");
    drain();

    // Reset in mid-traffic
    fork
      begin
        for (int n = 0; n < 200; n++) begin
          @(negedge clk);
          s_reg_valid = $urandom_range(1);
          s_reg_write = $urandom_range(1);
          s_reg_addr  = mapped[$urandom_range(mapped.size()-1)];
          s_reg_wdata = {$urandom, $urandom};
          for (int c = 0; c < COUNTERS; c++) cnt_add[4*c+:4] = 4'($urandom_range(8));
        end
      end
      begin
        repeat (77) @(posedge clk);
        @(negedge clk);
        rst = 1'b1;
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst = 1'b0;
      end
    join
    @(negedge clk);
    idle();
    cnt_add = '0;
    drain();
    read_all();

    failed += dut.u_br_regs_checker.failures;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "br_regs unit test failed");
    $finish;
  end

endmodule
