// Unit testbench for the instruction cache
`include "br_defs.vh"

module tb_icache;

  localparam int MSHRS = `BR_IC_MSHRS;
  localparam int IDS = 1 << `BR_AXI_ID_W;
  localparam int STALL_LIMIT = 3000;
  localparam int CYCLE_LIMIT = 600000;
  localparam logic [35:0] FAULT_VPN = 36'h20;
  localparam logic [35:0] ERROR_VPN = 36'h21;
  localparam logic [31:0] PPN_OFFSET = 32'h300;

  // Modes of the traffic generators
  localparam int MODE_DIRECTED = 0;
  localparam int MODE_RANDOM = 1;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Design ports
  logic                      dm_req_valid = 1'b0;
  logic                      dm_req_ready;
  logic [   `BR_WADDR_W-1:0] dm_req_win = '0;
  logic                      dm_req_two = 1'b0;
  logic                      dm_kill = 1'b0;
  logic                      dm_resp_valid;
  logic [    `BR_LINE_W-1:0] dm_resp_data;
  logic [               3:0] dm_resp_fault;
  logic                      sq_valid = 1'b0;
  logic [      `BR_VA_W-1:0] sq_target = '0;
  logic                      pmp_update = 1'b0;
  logic                      fetch_valid = 1'b0;
  logic [     `BR_VPN_W-1:0] fetch_vpn = '0;
  logic                      pr_valid = 1'b0;
  logic [     `BR_VPN_W-1:0] pr_vpn = '0;
  logic                      dl_valid;
  logic [     `BR_VPN_W-1:0] dl_vpn;
  logic                      dl_hit;
  logic [     `BR_PPN_W-1:0] dl_ppn;
  logic [   `BR_FAULT_W-1:0] dl_fault;
  logic                      pf_req_valid = 1'b0;
  logic                      pf_req_ready;
  logic [   `BR_LADDR_W-1:0] pf_req_pa = '0;
  logic                      probe_valid = 1'b0;
  logic                      probe_ready;
  logic [   `BR_LADDR_W-1:0] probe_pa = '0;
  logic                      probe_ack;
  logic                      probe_seen_valid;
  logic [   `BR_LADDR_W-1:0] probe_seen_pa;
  logic                      fencei_valid = 1'b0;
  logic                      fencei_ready;
  logic                      axi_arvalid;
  logic                      axi_arready = 1'b0;
  logic [  `BR_AXI_ID_W-1:0] axi_arid;
  logic [      `BR_PA_W-1:0] axi_araddr;
  logic [ `BR_AXI_LEN_W-1:0] axi_arlen;
  logic [               2:0] axi_arsize;
  logic [               1:0] axi_arburst;
  logic                      axi_rvalid = 1'b0;
  logic                      axi_rready;
  logic [  `BR_AXI_ID_W-1:0] axi_rid = '0;
  logic [`BR_AXI_DATA_W-1:0] axi_rdata = '0;
  logic [               1:0] axi_rresp = '0;
  logic                      axi_rlast = 1'b0;

  br_icache dut (
      .clk             (clk),
      .rst             (rst),
      .dm_req_valid    (dm_req_valid),
      .dm_req_ready    (dm_req_ready),
      .dm_req_win      (dm_req_win),
      .dm_req_two      (dm_req_two),
      .dm_kill         (dm_kill),
      .dm_resp_valid   (dm_resp_valid),
      .dm_resp_data    (dm_resp_data),
      .dm_resp_fault   (dm_resp_fault),
      .sq_valid        (sq_valid),
      .sq_target       (sq_target),
      .pmp_update      (pmp_update),
      .fetch_valid     (fetch_valid),
      .fetch_vpn       (fetch_vpn),
      .pr_valid        (pr_valid),
      .pr_vpn          (pr_vpn),
      .dl_valid        (dl_valid),
      .dl_vpn          (dl_vpn),
      .dl_hit          (dl_hit),
      .dl_ppn          (dl_ppn),
      .dl_fault        (dl_fault),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_pa       (pf_req_pa),
      .probe_valid     (probe_valid),
      .probe_ready     (probe_ready),
      .probe_pa        (probe_pa),
      .probe_ack       (probe_ack),
      .probe_seen_valid(probe_seen_valid),
      .probe_seen_pa   (probe_seen_pa),
      .fencei_valid    (fencei_valid),
      .fencei_ready    (fencei_ready),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_arid        (axi_arid),
      .axi_araddr      (axi_araddr),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast)
  );

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // Address map and memory contents
  function automatic logic [31:0] ppn_of(logic [35:0] vpn);
    return vpn[31:0] + PPN_OFFSET;
  endfunction

  function automatic logic [37:0] line_of_win(logic [42:0] win);
    return {ppn_of(win[42:7]), win[6:1]};
  endfunction

  function automatic logic [42:0] win_at(logic [35:0] vpn, logic [5:0] set, bit half);
    return {vpn, set, half};
  endfunction

  function automatic bit error_line(logic [37:0] line);
    return line[37:6] == ppn_of(ERROR_VPN);
  endfunction

  int unsigned mem_ver  [logic [37:0]];
  int unsigned acked_ver[logic [37:0]];

  function automatic int unsigned ver_of(logic [37:0] line);
    return mem_ver.exists(line) ? mem_ver[line] : 0;
  endfunction

  function automatic int unsigned acked_of(logic [37:0] line);
    return acked_ver.exists(line) ? acked_ver[line] : 0;
  endfunction

  function automatic void raise_acked(logic [37:0] line, int unsigned ver);
    if (ver > acked_of(line)) acked_ver[line] = ver;
  endfunction

  function automatic logic [255:0] window_data(logic [37:0] line, bit half, int unsigned ver);
    logic [255:0] data;
    logic [ 31:0] x;
    for (int k = 0; k < 8; k++) begin
      x = line[31:0] ^ {line[37:32], 26'd0} ^ (ver * 32'h9e3779b9) ^ (k * 32'h85ebca6b) ^
          (half ? 32'hc2b2ae35 : 32'h0);
      x = x ^ (x >> 15);
      x = x * 32'h2c1b3c6d;
      x = x ^ (x >> 12);
      data[k*32+:32] = x;
    end
    return data;
  endfunction

  // ITLB stub: a fixed offset map, one faulting page, random misses
  bit   tlb_miss_enable = 1'b0;
  logic tlb_miss_now = 1'b0;

  always_comb begin
    dl_hit   = !tlb_miss_now;
    dl_ppn   = ppn_of(dl_vpn);
    dl_fault = (dl_vpn == FAULT_VPN) ? `BR_FAULT_PAGE : `BR_FAULT_NONE;
  end

  always @(negedge clk) tlb_miss_now <= tlb_miss_enable && ($urandom_range(0, 7) == 0);

  // L2 model
  typedef struct {
    bit active;
    bit stale;
    logic [37:0] line;
    bit half;
    int unsigned ver;
    bit [1:0] err_beats;
    int beats;
    longint ready;
  } txn_t;

  txn_t txn[IDS];
  int lat_min = 13;
  int lat_max = 60;
  int beat_gap_max = 0;
  int arready_pct = 75;
  bit r_taken = 1'b0;
  int reads = 0;
  int stale_beats = 0;
  logic [37:0] read_order[$];

  always @(negedge clk) axi_arready <= ($urandom_range(0, 99) < arready_pct);

  // Beats of every ready read in random order, so replies interleave
  always @(negedge clk) begin
    int choice[$];
    int id;
    if (!axi_rvalid || r_taken) begin
      r_taken = 1'b0;
      axi_rvalid <= 1'b0;
      choice.delete();
      for (int i = 0; i < IDS; i++) begin
        if (txn[i].active && (txn[i].ready <= cycle)) choice.push_back(i);
      end
      if (choice.size() > 0) begin
        id = choice[$urandom_range(0, choice.size()-1)];
        axi_rvalid <= 1'b1;
        axi_rid <= id[`BR_AXI_ID_W-1:0];
        axi_rdata <= window_data(txn[id].line, txn[id].half ^ (txn[id].beats == 1), txn[id].ver);
        axi_rresp <= txn[id].err_beats[txn[id].beats] ? `BR_AXI_RESP_SLVERR : `BR_AXI_RESP_OKAY;
        axi_rlast <= (txn[id].beats == 1);
      end
    end
  end

  // Scoreboard
  typedef struct {
    logic [42:0] win;
    bit two;
    int unsigned min0;
    int unsigned min1;
  } req_t;

  typedef struct {
    logic [37:0] line;
    int unsigned ver;
  } probe_t;

  req_t expq[$];
  probe_t probeq[$];
  localparam int OWED_RESET = 8;
  int reset_run = 0;
  int unsigned fence_snapshot[logic [37:0]];
  int unsigned probe_raise_ver;
  longint last_resp_cycle = 0;
  longint last_ack_cycle = 0;
  int responses = 0;
  int windows_checked = 0;
  int kills = 0;
  int probes = 0;
  int fences = 0;
  int fault_windows = 0;

  function automatic void check_window(req_t r, int w);
    logic [42:0] win;
    logic [37:0] line;
    logic [1:0] fault;
    logic [1:0] want_fault;
    logic [255:0] data;
    int unsigned lo;
    int unsigned hi;
    bit found;
    win = r.win + w;
    line = line_of_win(win);
    fault = dm_resp_fault[2*w+:2];
    want_fault = (win[42:7] == FAULT_VPN) ? `BR_FAULT_PAGE :
        error_line(line) ? `BR_FAULT_ACCESS : `BR_FAULT_NONE;
    check(fault == want_fault, $sformatf("window %h fault %0d, not %0d", win, fault, want_fault));
    if (want_fault != `BR_FAULT_NONE) begin
      fault_windows++;
      return;
    end
    data = dm_resp_data[256*w+:256];
    lo = (w == 0) ? r.min0 : r.min1;
    hi = ver_of(line);
    found = 1'b0;
    for (int unsigned v = lo; v <= hi; v++) begin
      if (data == window_data(line, win[0], v)) found = 1'b1;
    end
    windows_checked++;
    check(found, $sformatf("window %h line %h: data is not version %0d to %0d", win, line, lo, hi));
  endfunction

  always @(posedge clk) begin
    req_t r;
    logic [37:0] line;
    cycle <= cycle + 1;

    if (rst) begin
      // Reset clears the cache, so outstanding probes count as done for the
      // data. Their acknowledgements are still owed unless the reset runs
      // past OWED_RESET cycles.
      reset_run++;
      expq.delete();
      foreach (probeq[i]) raise_acked(probeq[i].line, probeq[i].ver);
      if (reset_run > OWED_RESET) probeq.delete();
      for (int i = 0; i < IDS; i++) if (txn[i].active) txn[i].stale = 1'b1;
    end else begin
      reset_run = 0;

      // Responses in request order
      if (dm_resp_valid) begin
        responses++;
        last_resp_cycle = cycle;
        if (expq.size() == 0) begin
          check(1'b0, "response without a request");
        end else begin
          r = expq.pop_front();
          check_window(r, 0);
          if (r.two) check_window(r, 1);
          else check(dm_resp_fault[3:2] == `BR_FAULT_NONE, "fault on an unused window");
        end
      end

      // Acknowledgements, in probe order
      if (probe_ack) begin
        last_ack_cycle = cycle;
        if (probeq.size() == 0) begin
          check(1'b0, "acknowledge without a probe");
        end else begin
          check(probe_seen_valid && (probe_seen_pa == probeq[0].line), "probe_seen with the ack");
          raise_acked(probeq[0].line, probeq[0].ver);
          void'(probeq.pop_front());
        end
      end

      if (dm_kill) begin
        kills++;
        expq.delete();
      end

      // New requests see every acknowledgement up to this edge
      if (dm_req_valid && dm_req_ready) begin
        r.win  = dm_req_win;
        r.two  = dm_req_two;
        r.min0 = acked_of(line_of_win(dm_req_win));
        r.min1 = acked_of(line_of_win(dm_req_win + 1));
        expq.push_back(r);
      end

      if (probe_valid && probe_ready) begin
        probes++;
        probeq.push_back('{line: probe_pa, ver: probe_raise_ver});
      end

      // fence.i completes at this edge: requests from the next one on see it
      if (fencei_valid && fencei_ready) begin
        fences++;
        foreach (fence_snapshot[key]) raise_acked(key, fence_snapshot[key]);
      end

      // Read address channel
      if (axi_arvalid && axi_arready) begin
        int id;
        id   = axi_arid;
        line = axi_araddr[43:6];
        reads++;
        read_order.push_back(line);
        check(
            axi_arlen == 8'd1 && axi_arsize == 3'd5 && axi_arburst == `BR_AXI_BURST_WRAP &&
                  axi_araddr[4:0] == 5'd0,
            "read address fields");
        check(id < MSHRS, "read ID in range");
        check(!txn[id].active, $sformatf(
              "read ID %0d reused while outstanding (stale %0d)", id, txn[id].stale));
        check(line[37:6] != ppn_of(FAULT_VPN), "read of a page that faulted in the ITLB");
        for (int i = 0; i < IDS; i++) begin
          if (txn[i].active && !txn[i].stale && txn[i].line == line)
            check(1'b0, $sformatf("two reads outstanding for line %h", line));
        end
        txn[id].active = 1'b1;
        txn[id].stale = 1'b0;
        txn[id].line = line;
        txn[id].half = axi_araddr[5];
        txn[id].ver = ver_of(line);
        txn[id].err_beats = error_line(line) ? 2'($urandom_range(1, 3)) : 2'b00;
        txn[id].beats = 0;
        txn[id].ready = cycle + $urandom_range(lat_min, lat_max);
      end
    end

    // Read data channel, also during reset
    if (axi_rvalid && axi_rready) begin
      int id;
      id = axi_rid;
      r_taken = 1'b1;
      if (txn[id].stale) stale_beats++;
      txn[id].beats++;
      if (beat_gap_max > 0) txn[id].ready = cycle + $urandom_range(1, beat_gap_max);
      if (txn[id].beats == 2) begin
        txn[id].active = 1'b0;
        txn[id].stale  = 1'b0;
      end
    end
  end

  // Events worth seeing in the random runs
  int replays = 0;
  int probe_hit_meets = 0;
  int fills_with_probe = 0;
  always @(posedge clk) begin
    if (!rst) begin
      if (dut.replay) replays++;
      if (probe_valid && probe_ready && dut.f2_valid_reg) probe_hit_meets++;
      if (probe_valid && probe_ready && dut.fill_go) fills_with_probe++;
    end
  end

  // Watchdog
  longint stall_count = 0;
  always @(posedge clk) begin
    if (rst || expq.size() == 0 || dm_resp_valid) stall_count <= 0;
    else stall_count <= stall_count + 1;
    if (stall_count > STALL_LIMIT) begin
      $error("watchdog: no response for %0d cycles", STALL_LIMIT);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: cycle limit");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Traffic
  int mode = MODE_DIRECTED;
  int req_pct = 70;
  int pf_pct = 20;
  int probe_per_mille = 15;
  int fence_per_mille = 2;
  int kill_per_mille = 10;
  int store_per_mille = 5;
  int hot_pct = 60;
  bit dm_taken = 1'b0;

  bit pf_taken = 1'b0;

  always @(posedge clk) if (dm_req_valid && dm_req_ready) dm_taken <= 1'b1;
  always @(posedge clk) if (pf_req_valid && pf_req_ready) pf_taken <= 1'b1;

  function automatic logic [35:0] random_vpn();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 3) return FAULT_VPN;
    if (pick < 6) return ERROR_VPN;
    return 36'h10 + $urandom_range(0, 11);
  endfunction

  // Most requests go to a few hot lines, which share sets, so hits, way
  // replays and probes of resident lines are common
  function automatic logic [42:0] random_win();
    if ($urandom_range(0, 99) < hot_pct)
      return win_at(
          36'h10 + $urandom_range(0, 2), 6'($urandom_range(0, 5)), 1'($urandom_range(0, 1))
      );
    return win_at(random_vpn(), 6'($urandom_range(0, 15)), 1'($urandom_range(0, 1)));
  endfunction

  function automatic void silent_store(logic [37:0] line);
    mem_ver[line] = ver_of(line) + 1;
  endfunction

  // Random demand, prefetch, probe, fence.i and kill
  always @(negedge clk) begin
    logic [42:0] win;
    logic [37:0] line;
    if (mode == MODE_RANDOM) begin
      if (!dm_req_valid || dm_taken) begin
        dm_req_valid = 1'b0;
        if ($urandom_range(0, 99) < req_pct) begin
          win = random_win();
          dm_req_valid = 1'b1;
          dm_req_win = win;
          dm_req_two = (win[6:0] != 7'h7f) && $urandom_range(0, 1);
        end
      end
      dm_taken = 1'b0;

      // The prefetcher never asks for a page that faulted in translation
      if (!pf_req_valid || pf_taken) begin
        pf_taken = 1'b0;
        win = random_win();
        pf_req_valid = ($urandom_range(0, 99) < pf_pct) && (win[42:7] != FAULT_VPN);
        pf_req_pa = line_of_win(win);
      end

      if (probe_valid && probe_ready) probe_valid = 1'b0;
      if (!probe_valid && ($urandom_range(0, 999) < probe_per_mille)) begin
        line = line_of_win(random_win());
        mem_ver[line] = ver_of(line) + 1;
        probe_raise_ver = mem_ver[line];
        probe_valid = 1'b1;
        probe_pa = line;
      end

      if ($urandom_range(0, 999) < store_per_mille) silent_store(line_of_win(random_win()));

      // fence.i comes with the redirect, which kills the demand path
      fencei_valid = 1'b0;
      dm_kill = 1'b0;
      sq_valid = 1'b0;
      if ($urandom_range(0, 999) < fence_per_mille) begin
        silent_store(line_of_win(random_win()));
        fence_snapshot = mem_ver;
        fencei_valid = 1'b1;
        dm_kill = 1'b1;
      end else if ($urandom_range(0, 999) < kill_per_mille) begin
        dm_kill = 1'b1;
      end

      pmp_update = ($urandom_range(0, 999) < kill_per_mille);

      // A squash names the page of the next request, or a page of its own
      // when it comes from the front end
      if (dm_kill || ($urandom_range(0, 999) < kill_per_mille)) begin
        sq_valid  = 1'b1;
        sq_target = {random_win(), 5'd0};
      end
    end
  end

  // Directed helpers
  task automatic dm_issue(input logic [42:0] win, input bit two);
    @(negedge clk);
    dm_req_valid = 1'b1;
    dm_req_win   = win;
    dm_req_two   = two;
    forever begin
      @(posedge clk);
      if (dm_req_ready) break;
    end
  endtask

  task automatic dm_stop();
    @(negedge clk);
    dm_req_valid = 1'b0;
  endtask

  task automatic wait_quiet();
    int guard;
    guard = 0;
    dm_stop();
    while ((expq.size() != 0 || dut.mshr_valid != '0 || dut.fill_req || probeq.size() != 0) &&
           guard < STALL_LIMIT) begin
      @(posedge clk);
      guard++;
    end
    check(guard < STALL_LIMIT, "quiet within the limit");
    repeat (3) @(posedge clk);
  endtask

  task automatic prefetch(input logic [37:0] line);
    @(negedge clk);
    pf_req_valid = 1'b1;
    pf_req_pa = line;
    forever begin
      @(posedge clk);
      if (pf_req_ready) break;
    end
    @(negedge clk);
    pf_req_valid = 1'b0;
  endtask

  task automatic fetch(input logic [42:0] win, input bit two);
    dm_issue(win, two);
    wait_quiet();
  endtask

  task automatic fence_all();
    @(negedge clk);
    fence_snapshot = mem_ver;
    fencei_valid = 1'b1;
    dm_kill = 1'b1;
    @(negedge clk);
    fencei_valid = 1'b0;
    dm_kill = 1'b0;
    wait_quiet();
  endtask

  // Raise a probe at the next falling edge, after a code write
  task automatic probe_now(input logic [37:0] line);
    mem_ver[line] = ver_of(line) + 1;
    probe_raise_ver = mem_ver[line];
    probe_valid = 1'b1;
    probe_pa = line;
  endtask

  task automatic reset_for(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  // Make line b's way the predicted one for its set, so line a mispredicts
  task automatic make_mispredict(input logic [42:0] win_a, input logic [42:0] win_b);
    fetch(win_a, 1'b0);
    fetch(win_b, 1'b0);
    fetch(win_b, 1'b0);
  endtask

  // Tests
  task automatic test_first_cycle_after_reset();
    logic [42:0] win;
    win = win_at(36'h10, 6'd1, 1'b0);
    // Longer than the reset that owed acknowledgements survive, as power-up
    // must be
    rst = 1'b1;
    repeat (OWED_RESET + 2) @(negedge clk);
    rst = 1'b0;
    dm_req_valid = 1'b1;
    dm_req_win = win;
    dm_req_two = 1'b1;
    probe_now(line_of_win(win_at(36'h11, 6'd2, 1'b0)));
    @(posedge clk);
    check(dm_req_ready && probe_ready && pf_req_ready && fencei_ready,
          "ready in the first cycle after reset");
    @(negedge clk);
    probe_valid  = 1'b0;
    dm_req_valid = 1'b0;
    wait_quiet();
  endtask

  // The probe meets a lookup that hits the line in the same cycle: the
  // lookup's data, also when it replays, comes no later than the ack.
  task automatic test_probe_meets_hit(input bit with_replay);
    logic [42:0] win_a;
    logic [42:0] win_b;
    longint accept_cycle;
    longint ack_cycle;
    int responses_before;
    win_a = win_at(36'h12, 6'd5, 1'b0);
    win_b = win_at(36'h13, 6'd5, 1'b0);
    if (with_replay) make_mispredict(win_a, win_b);
    else fetch(win_a, 1'b1);
    responses_before = responses;

    // A squash names win_a's page, so the lookup is not held for it
    @(negedge clk);
    sq_valid  = 1'b1;
    sq_target = {win_a, 5'd0};
    @(negedge clk);
    sq_valid     = 1'b0;
    dm_req_valid = 1'b1;
    dm_req_win   = win_a;
    dm_req_two   = 1'b1;
    probe_now(line_of_win(win_a));
    @(posedge clk);
    check(dm_req_ready && probe_ready, "hit and probe accepted together");
    accept_cycle = cycle;
    @(negedge clk);
    dm_req_valid = 1'b0;
    probe_valid  = 1'b0;
    wait_quiet();
    ack_cycle = last_ack_cycle;
    check(responses == responses_before + 1, "the lookup answered");
    check(last_resp_cycle <= ack_cycle, "lookup data before the acknowledgement");
    check(ack_cycle == accept_cycle + 2, "acknowledged two cycles after the probe");
    fetch(win_a, 1'b1);
  endtask

  // A demand miss waits on a poisoned MSHR of its line instead of
  // allocating a second one.
  task automatic test_poisoned_mshr();
    logic [42:0] win;
    int reads_before;
    win = win_at(36'h14, 6'd9, 1'b1);
    lat_min = 60;
    lat_max = 60;
    dm_issue(win, 1'b0);
    dm_stop();
    repeat (8) @(posedge clk);
    @(negedge clk);
    probe_now(line_of_win(win));
    dm_kill = 1'b1;
    @(negedge clk);
    probe_valid = 1'b0;
    dm_kill = 1'b0;
    repeat (3) @(posedge clk);
    reads_before = reads;
    dm_issue(win, 1'b0);
    dm_stop();
    repeat (20) @(posedge clk);
    check(reads == reads_before, "no second read while the poisoned MSHR is out");
    wait_quiet();
    check(reads == reads_before + 1, "one new read after the poisoned MSHR retired");
    lat_min = 13;
    lat_max = 60;
  endtask

  // fence.i with its kill while a read replays: the replay never answers,
  // and the next fetch sees the store.
  task automatic test_fence_kills_read();
    logic [42:0] win_a;
    logic [42:0] win_b;
    int responses_before;
    win_a = win_at(36'h15, 6'd12, 1'b0);
    win_b = win_at(36'h16, 6'd12, 1'b0);
    make_mispredict(win_a, win_b);
    silent_store(line_of_win(win_a));
    responses_before = responses;
    dm_issue(win_a, 1'b1);
    @(negedge clk);
    dm_req_valid = 1'b0;
    fence_snapshot = mem_ver;
    fencei_valid = 1'b1;
    dm_kill = 1'b1;
    @(negedge clk);
    fencei_valid = 1'b0;
    dm_kill = 1'b0;
    wait_quiet();
    check(responses == responses_before, "no answer after the kill");
    responses_before = responses;
    fetch(win_a, 1'b1);
    check(responses == responses_before + 1, "fetch after fence.i answered");
  endtask

  // A probe lands in the middle of back-to-back hits to the same line
  task automatic test_probe_streaming_line();
    logic [42:0] win;
    win = win_at(36'h17, 6'd20, 1'b0);
    fetch(win, 1'b1);
    for (int i = 0; i < 24; i++) begin
      @(negedge clk);
      if (probe_valid) probe_valid = 1'b0;
      if (i == 6) probe_now(line_of_win(win));
      dm_req_valid = 1'b1;
      dm_req_win   = win + (i & 1);
      dm_req_two   = (i & 1) == 0;
      forever begin
        @(posedge clk);
        if (dm_req_ready) break;
        @(negedge clk);
        if (probe_valid) probe_valid = 1'b0;
      end
    end
    dm_stop();
    probe_valid = 1'b0;
    wait_quiet();
  endtask

  // Page register: a hit answers in the next cycle when the register or the
  // kept translation holds its page, and one cycle later otherwise. A squash
  // names the page of its target and ends the kept one, a read whose page is
  // kept names the next page, a PMP write ends the kept page, and an idle
  // cycle names the page of the next dispatch read. The windows sit in sets
  // of their own, so way prediction never replays.
  task automatic timed_issue(input logic [42:0] win, input bit two, output longint latency);
    longint accepted;
    int responses_before;
    responses_before = responses;
    dm_issue(win, two);
    accepted = cycle;
    dm_stop();
    while (responses == responses_before) @(posedge clk);
    latency = last_resp_cycle - accepted;
  endtask

  task automatic test_page_register();
    logic [42:0] win_a;
    logic [42:0] win_b;
    logic [42:0] win_end;
    logic [42:0] win_c;
    longint latency;
    win_a   = win_at(36'h95, 6'd1, 1'b0);
    win_b   = win_at(36'h96, 6'd2, 1'b0);
    win_end = win_at(36'h95, 6'd63, 1'b0);
    win_c   = win_at(36'h97, 6'd4, 1'b0);
    fetch(win_c, 1'b1);
    fetch(win_a, 1'b1);
    fetch(win_end, 1'b1);
    fetch(win_b, 1'b1);

    timed_issue(win_b, 1'b1, latency);
    check(latency == 1, $sformatf("hit in the register's page answered after %0d cycles", latency));
    timed_issue(win_a, 1'b1, latency);
    check(latency == 2, $sformatf("hit in another page answered after %0d cycles", latency));

    @(negedge clk);
    sq_valid  = 1'b1;
    sq_target = {win_b, 5'd0};
    @(negedge clk);
    sq_valid = 1'b0;
    timed_issue(win_b, 1'b1, latency);
    check(latency == 1, $sformatf("hit at the squash page answered after %0d cycles", latency));

    timed_issue(win_end, 1'b1, latency);
    timed_issue(win_b, 1'b1, latency);
    check(latency == 1, $sformatf("hit in the next page answered after %0d cycles", latency));

    // Back into the kept page, once as it is and once after a PMP write
    timed_issue(win_end, 1'b1, latency);
    timed_issue(win_a, 1'b1, latency);
    check(latency == 1, $sformatf("hit in the kept page answered after %0d cycles", latency));
    timed_issue(win_end, 1'b1, latency);
    @(negedge clk);
    pmp_update = 1'b1;
    @(negedge clk);
    pmp_update = 1'b0;
    timed_issue(win_a, 1'b1, latency);
    check(latency == 2, $sformatf("hit after a PMP write answered after %0d cycles", latency));

    // Next dispatch read, from the FTQ's word and from the probe report
    timed_issue(win_a, 1'b1, latency);
    @(negedge clk);
    fetch_valid = 1'b1;
    fetch_vpn   = win_c[42:7];
    @(negedge clk);
    fetch_valid = 1'b0;
    timed_issue(win_c, 1'b1, latency);
    check(latency == 1, $sformatf(
          "hit in the next dispatch read's page answered after %0d cycles", latency));
    timed_issue(win_a, 1'b1, latency);
    @(negedge clk);
    fetch_valid = 1'b1;
    fetch_vpn   = 36'h98;
    pr_valid    = 1'b1;
    pr_vpn      = win_c[42:7];
    @(negedge clk);
    fetch_valid = 1'b0;
    pr_valid    = 1'b0;
    timed_issue(win_c, 1'b1, latency);
    check(latency == 1, $sformatf("hit in the reported page answered after %0d cycles", latency));
    wait_quiet();
  endtask

  // Faults: ITLB fault, RRESP error on demand, prefetch of a failing line
  task automatic test_faults();
    int reads_before;
    reads_before = reads;
    fetch(win_at(FAULT_VPN, 6'd3, 1'b0), 1'b1);
    check(reads == reads_before, "an ITLB fault reads nothing");
    fetch(win_at(ERROR_VPN, 6'd4, 1'b1), 1'b1);
    prefetch(line_of_win(win_at(ERROR_VPN, 6'd7, 1'b0)));
    wait_quiet();
    fetch(win_at(ERROR_VPN, 6'd7, 1'b0), 1'b1);
  endtask

  // Tags, valid bits and data of one set, read from the arrays
  localparam logic [5:0] VIEW_SET = 6'd33;
  logic [31:0] view_tag[8];
  logic view_valid[8];
  logic [255:0] view_data[4][4];

  for (genvar w = 0; w < 8; w++) begin : g_view_way
    assign view_tag[w]   = dut.u_tags.g_way[w].tag_mem[VIEW_SET];
    assign view_valid[w] = dut.u_tags.g_way[w].valid_reg[VIEW_SET];
  end

  for (genvar m = 0; m < 4; m++) begin : g_view_macro
    for (genvar k = 0; k < 4; k++) begin : g_view_row
      localparam logic [7:0] ROW = {VIEW_SET, 2'(k)};
      assign view_data[m][k] = dut.u_data.g_macro[m].u_ram.g_256x256.u_macro.u_model.mem[ROW];
    end
  end

  // Every valid way of the set holds its own line's data, and no line sits
  // in two ways
  task automatic check_view_set(input int want_valid);
    logic [37:0] line;
    logic [37:0] seen[$];
    int valid_ways;
    valid_ways = 0;
    for (int w = 0; w < 8; w++) begin
      if (!view_valid[w]) continue;
      valid_ways++;
      line = {view_tag[w], VIEW_SET};
      foreach (seen[i]) check(seen[i] != line, $sformatf("line %h in two ways", line));
      seen.push_back(line);
      for (int half = 0; half < 2; half++) begin
        check(view_data[{w[2], half[0]}][w[1:0]] == window_data(line, half[0], ver_of(line)),
              $sformatf("way %0d half %0d holds the data of line %h", w, half, line));
      end
    end
    if (want_valid >= 0)
      check(valid_ways == want_valid, $sformatf("%0d valid ways, not %0d", valid_ways, want_valid));
  endtask

  // Twelve prefetches and then a demand miss to one set, with slow replies
  // in random order. Eight lines take the set's ways, the ninth prefetch
  // waits, and the demand miss goes ahead of it when the first line fills.
  task automatic test_set_overflow(input logic [35:0] vpn_base, input bit cold);
    logic [37:0] lines[13];
    logic [42:0] demand_win;
    int first_read;
    int demand_pos;
    int pf_pos[12];
    for (int i = 0; i < 13; i++) lines[i] = line_of_win(win_at(vpn_base + i, VIEW_SET, 1'b0));
    demand_win = win_at(vpn_base + 12, VIEW_SET, 1'b1);
    lat_min = 40;
    lat_max = 60;
    beat_gap_max = 40;
    if (cold) fence_all();
    first_read = read_order.size();
    fork
      for (int i = 0; i < 12; i++) prefetch(lines[i]);
      begin
        wait (read_order.size() >= first_read + 8);
        repeat (4) @(posedge clk);
        dm_issue(demand_win, 1'b0);
        dm_stop();
      end
    join
    wait_quiet();
    lat_min = 13;
    lat_max = 60;
    beat_gap_max = 0;

    // Read order: eight prefetches, the demand miss, then the rest
    demand_pos = -1;
    foreach (pf_pos[i]) pf_pos[i] = -1;
    for (int k = first_read; k < read_order.size(); k++) begin
      if (read_order[k] == lines[12]) demand_pos = k - first_read;
      for (int i = 0; i < 12; i++) if (read_order[k] == lines[i]) pf_pos[i] = k - first_read;
    end
    check(demand_pos == 8, $sformatf("demand miss read %0d of the set, not 8", demand_pos));
    for (int i = 8; i < 12; i++) check(pf_pos[i] > demand_pos, "waiting prefetch after the demand");

    check_view_set(8);
    for (int i = 0; i < 13; i++) fetch(win_at(vpn_base + i, VIEW_SET, 1'b0), 1'b1);
    check_view_set(8);
  endtask

  // A line between its second beat and its fill write sits in the fill
  // register, not in an MSHR. A probe, a fence.i or a second demand miss to
  // the line lands in each cycle of that window while demand hits to another
  // line hold the fill back. Afterwards the set holds the line at most once
  // and only with data no older than the probe or fence allows.
  localparam int EVENT_PROBE = 0;
  localparam int EVENT_FENCE = 1;
  localparam int EVENT_MISS = 2;
  localparam int EVENT_PREFETCH = 3;
  localparam int WHEN_BEAT = 0;
  localparam int WHEN_WAITING = 1;
  localparam int WHEN_WRITE = 2;
  int window_hits[4][3];

  function automatic int when_in_window(logic [37:0] line);
    if (axi_rvalid && axi_rlast && txn[axi_rid].active && txn[axi_rid].line == line)
      return WHEN_BEAT;
    if (dut.fill_req && dut.fill_line == line) return dut.fill_go ? WHEN_WRITE : WHEN_WAITING;
    return -1;
  endfunction

  function automatic int reads_of(logic [37:0] line, int from);
    int count;
    count = 0;
    for (int k = from; k < read_order.size(); k++) if (read_order[k] == line) count++;
    return count;
  endfunction

  task automatic test_fill_window(input int kind, input int offset, input logic [35:0] vpn);
    logic [42:0] win_x;
    logic [42:0] win_y;
    logic [37:0] line_x;
    int first_read;
    int when;
    bit x_sent;
    bit x_taken;
    // Both windows share a page, so the miss never waits for the page register
    win_x  = win_at(vpn, VIEW_SET, 1'b0);
    win_y  = win_at(vpn, 6'd5, 1'b0);
    line_x = line_of_win(win_x);
    fetch(win_y, 1'b1);
    lat_min = 20;
    lat_max = 20;
    arready_pct = 100;
    first_read = read_order.size();

    // A prefetch starts the line, so no demand miss is parked on it
    prefetch(line_x);

    // The code changes once the read is out, so the L2 returns the old bytes
    wait (reads_of(line_x, first_read) == 1);
    if (kind == EVENT_FENCE) silent_store(line_x);

    // The cycle of the first beat
    x_sent = 1'b0;
    while (!x_sent) begin
      @(negedge clk);
      #0.2;
      x_sent = axi_rvalid && !axi_rlast && txn[axi_rid].active && txn[axi_rid].line == line_x;
    end

    // From the first beat's cycle on, one demand hit per cycle keeps the
    // fill waiting, and the event comes offset cycles after the second
    // beat. The second demand miss is a lookup whose F2 falls in that cycle.
    x_taken = 1'b0;
    for (int t = -1; t < 8; t++) begin
      if (t >= 0) begin
        @(negedge clk);
        #0.2;
      end
      probe_valid = 1'b0;
      fencei_valid = 1'b0;
      dm_kill = 1'b0;
      when = when_in_window(line_x);
      dm_req_two = 1'b1;
      if (kind == EVENT_PREFETCH) begin
        if (dut.pf_check_valid_reg && dut.pf_check_pa_reg == line_x && when >= 0)
          window_hits[kind][when]++;
        if (pf_taken) pf_req_valid = 1'b0;
        pf_taken = 1'b0;
        if (t + 1 == offset) begin
          pf_req_valid = 1'b1;
          pf_req_pa = line_x;
        end
        dm_req_valid = 1'b1;
        dm_req_win   = win_y;
      end else if (kind == EVENT_MISS) begin
        if (dut.f2_valid_reg && dut.f2_miss && dut.req_win_reg == win_x && when >= 0)
          window_hits[kind][when]++;
        dm_req_valid = 1'b1;
        dm_req_win   = (t + 1 >= offset && !x_taken) ? win_x : win_y;
        if (dm_req_win == win_x && dm_req_ready) x_taken = 1'b1;
      end else begin
        if (t == offset) begin
          if (when >= 0) window_hits[kind][when]++;
          if (kind == EVENT_PROBE) begin
            probe_now(line_x);
          end else begin
            fence_snapshot = mem_ver;
            fencei_valid = 1'b1;
            dm_kill = 1'b1;
          end
        end
        dm_req_valid = (kind == EVENT_PROBE || t != offset);
        dm_req_win   = win_y;
      end
    end
    @(negedge clk);
    probe_valid = 1'b0;
    fencei_valid = 1'b0;
    dm_kill = 1'b0;
    pf_req_valid = 1'b0;
    wait_quiet();

    // One read of the line, one way at most, and no stale bytes
    check(reads_of(line_x, first_read) == 1, $sformatf(
          "line %h read %0d times in the window", line_x, reads_of(line_x, first_read)));
    check_view_set(-1);
    fetch(win_x, 1'b1);
    check_view_set(-1);
    lat_min = 13;
    lat_max = 60;
    arready_pct = 75;
  endtask

  task automatic test_fill_windows();
    int run;
    run = 0;
    foreach (window_hits[kind, when]) window_hits[kind][when] = 0;
    for (int kind = EVENT_PROBE; kind <= EVENT_PREFETCH; kind++) begin
      for (int offset = 0; offset < 5; offset++) begin
        test_fill_window(kind, offset, 36'h70 + run);
        run++;
      end
    end
    for (int kind = EVENT_PROBE; kind <= EVENT_PREFETCH; kind++) begin
      $display("fill window, event %0d: %0d in the beat cycle, %0d waiting, %0d in the write cycle",
               kind, window_hits[kind][WHEN_BEAT], window_hits[kind][WHEN_WAITING],
               window_hits[kind][WHEN_WRITE]);
      // A miss in F2 holds the port, so the fill is never kept waiting in that
      // cycle and a second miss can only meet the beat or the write
      for (int when = WHEN_BEAT; when <= WHEN_WRITE; when++)
      if (kind != EVENT_MISS || when != WHEN_WAITING)
        check(window_hits[kind][when] > 0, $sformatf(
              "event %0d reached window cycle %0d", kind, when));
    end
  endtask

  // Random traffic with everything enabled
  task automatic run_random(input int cycles);
    mode = MODE_RANDOM;
    tlb_miss_enable = 1'b1;
    repeat (cycles) @(negedge clk);
    mode = MODE_DIRECTED;
    tlb_miss_enable = 1'b0;
    @(negedge clk);
    dm_req_valid = 1'b0;
    pf_req_valid = 1'b0;
    dm_kill = 1'b0;
    fencei_valid = 1'b0;
    while (probe_valid) begin
      @(posedge clk);
      if (probe_ready) begin
        @(negedge clk);
        probe_valid = 1'b0;
      end
    end
    wait_quiet();
  endtask

  // Probe accepted in cycle T, then reset from T+1 or T+2 for 1 to 4
  // cycles. The acknowledgement is owed in the second cycle outside reset
  // after T, so the first or the second cycle after reset.
  task automatic test_probe_over_reset();
    logic [37:0] line;
    int ack_at[$];
    for (int start = 1; start <= 2; start++) begin
      for (int len = 1; len <= 4; len++) begin
        line = line_of_win(win_at(36'h70, 6'(4 * start + len), 1'b0));
        @(negedge clk);
        probe_now(line);
        @(posedge clk);
        check(probe_ready, "probe taken before the reset");
        @(negedge clk);
        probe_valid = 1'b0;
        if (start == 2) @(negedge clk);
        rst = 1'b1;
        repeat (len) @(negedge clk);
        rst = 1'b0;
        ack_at.delete();
        for (int c = 0; c < 4; c++) begin
          #1;
          if (probe_ack) ack_at.push_back(c);
          @(negedge clk);
        end
        check(ack_at.size() == 1 && ack_at[0] == 2 - start, $sformatf(
              "probe with reset from T+%0d for %0d cycles: %0d acknowledgements after reset, expected one in cycle %0d",
              start, len, ack_at.size(), 2 - start));
      end
    end

    // A reset longer than OWED_RESET cycles drops the acknowledgement
    @(negedge clk);
    probe_now(line_of_win(win_at(36'h70, 6'd20, 1'b0)));
    @(posedge clk);
    @(negedge clk);
    probe_valid = 1'b0;
    rst = 1'b1;
    repeat (OWED_RESET + 1) @(negedge clk);
    rst = 1'b0;
    ack_at.delete();
    for (int c = 0; c < 4; c++) begin
      #1;
      if (probe_ack) ack_at.push_back(c);
      @(negedge clk);
    end
    check(ack_at.size() == 0, "acknowledgement after a reset longer than the owed limit");
    wait_quiet();
  endtask

  task automatic test_reset_in_traffic();
    mode = MODE_RANDOM;
    tlb_miss_enable = 1'b1;
    repeat (1500) @(negedge clk);
    rst = 1'b1;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    // The random generator keeps driving, so a request is waiting in the
    // first cycle after reset; make sure of it.
    dm_req_valid = 1'b1;
    dm_req_win = win_at(36'h18, 6'd2, 1'b1);
    dm_req_two = 1'b1;
    @(posedge clk);
    check(dm_req_ready, "demand ready in the first cycle after a reset in traffic");
    run_random(4000);
  endtask

  // MSHR occupancy: busy entry-cycles over allocations
  longint mshr_busy_cycles = 0;
  longint mshr_allocs = 0;
  logic [MSHRS-1:0] mshr_valid_prev = '0;
  always @(posedge clk) begin
    mshr_valid_prev <= dut.mshr_valid;
    if (!rst) begin
      mshr_busy_cycles <= mshr_busy_cycles + $countones(dut.mshr_valid);
      mshr_allocs <= mshr_allocs + $countones(dut.mshr_valid & ~mshr_valid_prev);
    end
  end

  // Cold stream: consecutive lines, prefetched ahead, with a 20-cycle L2
  real stream_bytes_per_cycle;
  real stream_steady_bytes_per_cycle;
  real stream_mshr_hold;
  task automatic measure_cold_stream(input int lines, input int distance);
    longint start;
    longint finish;
    longint steady_start;
    int demand_line;
    int prefetch_line;
    int responses_start;
    longint busy_start;
    longint allocs_start;
    lat_min = 20;
    lat_max = 20;
    arready_pct = 100;
    fence_all();
    demand_line = 0;
    prefetch_line = 1;
    start = -1;
    responses_start = responses;
    busy_start = mshr_busy_cycles;
    allocs_start = mshr_allocs;
    fork
      begin
        wait (responses == responses_start + lines / 4);
        steady_start = last_resp_cycle;
      end
      begin
        while (demand_line < lines) begin
          dm_issue(win_at(36'h80 + (demand_line >> 6), 6'(demand_line), 1'b0), 1'b1);
          if (start < 0) start = cycle;
          demand_line++;
        end
        dm_stop();
      end
      begin
        pf_taken = 1'b0;
        while (prefetch_line < lines) begin
          @(negedge clk);
          if (!pf_req_valid || pf_taken) begin
            pf_taken = 1'b0;
            pf_req_valid = 1'b0;
            if (prefetch_line < demand_line + distance) begin
              pf_req_valid = 1'b1;
              pf_req_pa =
                  line_of_win(win_at(36'h80 + (prefetch_line >> 6), 6'(prefetch_line), 1'b0));
              prefetch_line++;
            end
          end
        end
        while (pf_req_valid && !pf_taken) @(negedge clk);
        pf_req_valid = 1'b0;
      end
    join
    wait_quiet();
    finish = last_resp_cycle;
    stream_bytes_per_cycle = (64.0 * lines) / (finish - start + 1);
    stream_steady_bytes_per_cycle = (64.0 * (lines - lines / 4)) / (finish - steady_start);
    $display(
        "cold stream: %0d lines in %0d cycles, %0.2f bytes per cycle, %0.2f %s %0d (sizing 32)",
        lines, finish - start + 1, stream_bytes_per_cycle, stream_steady_bytes_per_cycle,
        "after the first", lines / 4);
    stream_mshr_hold = real'(mshr_busy_cycles - busy_start) / (mshr_allocs - allocs_start);
    $display("cold stream: MSHR held %0.2f cycles per line over %0d lines", stream_mshr_hold,
             mshr_allocs - allocs_start);
    lat_min = 13;
    lat_max = 60;
    arready_pct = 75;
  endtask

  // Demand-port bandwidth on resident code: back-to-back two-window hits
  real hit_requests_per_cycle;
  task automatic measure_hit_bandwidth(input int requests);
    longint start;
    longint finish;
    logic [42:0] win;
    fence_all();
    for (int s = 0; s < 64; s++) dm_issue(win_at(36'h90, 6'(s), 1'b0), 1'b1);
    wait_quiet();
    start = -1;
    for (int i = 0; i < requests; i++) begin
      win = win_at(36'h90, 6'($urandom_range(0, 63)), 1'($urandom_range(0, 1)));
      dm_issue(win, win[6:0] != 7'h7f);
      if (start < 0) start = cycle;
    end
    wait_quiet();
    finish = last_resp_cycle;
    hit_requests_per_cycle = real'(requests) / (finish - start);
    $display("resident two-window hits: %0d requests in %0d cycles, %0.3f per cycle (target 1)",
             requests, finish - start, hit_requests_per_cycle);
  endtask

  initial begin
    for (int i = 0; i < IDS; i++) begin
      txn[i].active = 1'b0;
      txn[i].stale  = 1'b0;
    end
    test_first_cycle_after_reset();
    if ($test$plusargs("perf")) begin
      // Bandwidth runs, with their targets
      measure_hit_bandwidth(256);
      measure_cold_stream(256, 16);
      check(hit_requests_per_cycle >= 1.0, "two-window hits one per cycle");
      check(stream_steady_bytes_per_cycle >= 32.0,
            "cold stream at the sizing of 32 bytes per cycle");
    end else begin
      test_probe_meets_hit(1'b0);
      test_probe_meets_hit(1'b1);
      test_poisoned_mshr();
      test_fence_kills_read();
      test_probe_streaming_line();
      test_faults();
      test_page_register();
      test_set_overflow(36'h40, 1'b1);
      test_set_overflow(36'h50, 1'b0);
      test_fill_windows();
      test_probe_over_reset();
      run_random(12000);
      // Calmer traffic keeps more lines resident between probes
      probe_per_mille = 3;
      fence_per_mille = 0;
      kill_per_mille = 2;
      hot_pct = 90;
      run_random(12000);
      hot_pct = 60;
      probe_per_mille = 15;
      fence_per_mille = 2;
      kill_per_mille = 10;
      test_reset_in_traffic();
    end

    $display("responses %0d, windows checked %0d, fault windows %0d, reads %0d, stale beats %0d",
             responses, windows_checked, fault_windows, reads, stale_beats);
    $display(
        "probes %0d, fences %0d, kills %0d, replays %0d, probes meeting a lookup %0d, a fill %0d",
        probes, fences, kills, replays, probe_hit_meets, fills_with_probe);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "icache unit test failed");
    $finish;
  end

endmodule
