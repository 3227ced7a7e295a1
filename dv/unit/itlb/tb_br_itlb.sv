// Unit testbench for br_itlb with a page-table and walker model
`timescale 1ns / 1ps
`include "br_defs.vh"

module tb_br_itlb;

  localparam PMP_CFG_W = 8;
  localparam PMP_ADDR_W = 42;
  localparam WATCHDOG_CYCLES = 400000;
  localparam LOOKUP_BOUND = 400;
  localparam DEMAND = 0;
  localparam PREFETCH = 1;

  localparam logic [1:0] PRIV_U = 2'd0;
  localparam logic [1:0] PRIV_S = 2'd1;
  localparam logic [1:0] PRIV_M = 2'd3;
  localparam logic [3:0] BARE = 4'd0;
  localparam logic [3:0] SV39 = 4'd8;
  localparam logic [3:0] SV48 = 4'd9;
  localparam logic [1:0] F_NONE = 2'd0;
  localparam logic [1:0] F_PAGE = 2'd1;
  localparam logic [1:0] F_ACCESS = 2'd2;

  // Leaf permissions {D, A, G, U, X, W, R}
  localparam logic [6:0] P_RX = 7'b0100101;
  localparam logic [6:0] P_URX = 7'b0101101;
  localparam logic [6:0] P_GRX = 7'b0110101;
  localparam logic [6:0] P_X = 7'b0100100;

  // PMP cfg bytes
  localparam logic [7:0] CFG_TOR_X = 8'h0c;
  localparam logic [7:0] CFG_NAPOT_X = 8'h1c;
  localparam logic [7:0] CFG_NAPOT_R = 8'h19;
  localparam logic [7:0] CFG_L = 8'h80;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [              1:0] priv = PRIV_M;
  logic [             63:0] satp = 64'd0;
  logic                     dl_valid = 1'b0;
  logic [             35:0] dl_vpn = '0;
  logic                     dl_hit;
  logic [             31:0] dl_ppn;
  logic [              1:0] dl_fault;
  logic                     pl_valid = 1'b0;
  logic [             35:0] pl_vpn = '0;
  logic                     pl_hit;
  logic [             31:0] pl_ppn;
  logic [              1:0] pl_fault;
  logic                     m_walk_req_valid;
  logic                     m_walk_req_ready = 1'b0;
  logic [             35:0] m_walk_req_vpn;
  logic [             15:0] m_walk_req_asid;
  logic                     m_walk_req_src;
  logic                     s_walk_resp_valid = 1'b0;
  logic                     s_walk_resp_src = 1'b0;
  logic [             31:0] s_walk_resp_ppn = '0;
  logic [              1:0] s_walk_resp_level = '0;
  logic [              6:0] s_walk_resp_perm = '0;
  logic                     s_walk_resp_pf = 1'b0;
  logic                     s_walk_resp_af = 1'b0;
  logic                     sfence_valid = 1'b0;
  logic                     sfence_ready;
  logic                     sfence_va_valid = 1'b0;
  logic [             47:0] sfence_va = '0;
  logic                     sfence_asid_valid = 1'b0;
  logic [             15:0] sfence_asid = '0;
  logic                     satp_flush_valid = 1'b0;
  logic                     satp_flush_ready;
  logic                     flush_raise = 1'b0;
  logic                     flush_open = 1'b0;
  logic [ 16*PMP_CFG_W-1:0] pmp_cfg = '0;
  logic [16*PMP_ADDR_W-1:0] pmp_addr = '0;
  logic                     pmp_update = 1'b0;

  br_itlb dut (
      .clk              (clk),
      .rst              (rst),
      .priv             (priv),
      .satp             (satp),
      .dl_valid         (dl_valid),
      .dl_vpn           (dl_vpn),
      .dl_hit           (dl_hit),
      .dl_ppn           (dl_ppn),
      .dl_fault         (dl_fault),
      .pl_valid         (pl_valid),
      .pl_vpn           (pl_vpn),
      .pl_hit           (pl_hit),
      .pl_ppn           (pl_ppn),
      .pl_fault         (pl_fault),
      .m_walk_req_valid (m_walk_req_valid),
      .m_walk_req_ready (m_walk_req_ready),
      .m_walk_req_vpn   (m_walk_req_vpn),
      .m_walk_req_asid  (m_walk_req_asid),
      .m_walk_req_src   (m_walk_req_src),
      .s_walk_resp_valid(s_walk_resp_valid),
      .s_walk_resp_src  (s_walk_resp_src),
      .s_walk_resp_ppn  (s_walk_resp_ppn),
      .s_walk_resp_level(s_walk_resp_level),
      .s_walk_resp_perm (s_walk_resp_perm),
      .s_walk_resp_pf   (s_walk_resp_pf),
      .s_walk_resp_af   (s_walk_resp_af),
      .sfence_valid     (sfence_valid),
      .sfence_ready     (sfence_ready),
      .sfence_va_valid  (sfence_va_valid),
      .sfence_va        (sfence_va),
      .sfence_asid_valid(sfence_asid_valid),
      .sfence_asid      (sfence_asid),
      .satp_flush_valid (satp_flush_valid),
      .satp_flush_ready (satp_flush_ready),
      .flush_raise      (flush_raise),
      .flush_open       (flush_open),
      .pmp_cfg          (pmp_cfg),
      .pmp_addr         (pmp_addr),
      .pmp_update       (pmp_update)
  );

  // br_ifu shows a raised flush to the ITLB as open from the next cycle
  always @(posedge clk) flush_open <= flush_raise && !rst;

  int passed = 0;
  int failed = 0;

  // Lookup results by fault code
  int outcomes[3];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // Page tables: a list of leaves, the latest matching one wins
  typedef struct {
    logic [15:0] asid;
    bit          is_global;
    bit          sv48;
    logic [35:0] vpn;
    logic [1:0]  level;
    logic [31:0] ppn;
    logic [6:0]  perm;
    bit          pf;
    bit          af;
  } leaf_t;

  leaf_t leaves[$];

  function automatic bit same_page(input logic [35:0] a, input logic [35:0] b,
                                   input logic [1:0] level);
    logic [35:0] mask;
    mask = ~((36'd1 << (9 * level)) - 36'd1);
    return ((a ^ b) & mask) == 36'd0;
  endfunction

  function automatic void map(input logic [15:0] asid, input bit sv48, input logic [35:0] vpn,
                              input logic [1:0] level, input logic [31:0] ppn,
                              input logic [6:0] perm, input bit pf = 0, input bit af = 0);
    leaf_t l;
    l.asid = asid;
    l.is_global = perm[4];
    l.sv48 = sv48;
    l.vpn = vpn;
    l.level = level;
    l.ppn = ppn;
    l.perm = perm;
    l.pf = pf;
    l.af = af;
    leaves.push_back(l);
  endfunction

  function automatic bit walk_model(input logic [15:0] asid, input bit sv48, input logic [35:0] vpn,
                                    output leaf_t leaf);
    for (int i = leaves.size() - 1; i >= 0; i--) begin
      if (leaves[i].sv48 == sv48 && (leaves[i].is_global || leaves[i].asid == asid) && same_page(
              vpn, leaves[i].vpn, leaves[i].level
          )) begin
        leaf = leaves[i];
        return 1'b1;
      end
    end
    leaf = '{default: '0};
    leaf.pf = 1'b1;
    return 1'b0;
  endfunction

  // PMP reference, whole 4 KiB page as the access, with a 4 KiB grain:
  // TOR ignores pmpaddr bits 9:0, NAPOT reads bits 8:0 as ones, and NA4
  // is taken as NAPOT
  function automatic bit pmp_allows(input logic [1:0] p, input logic [31:0] ppn);
    logic [63:0] page_lo, page_hi, lo, hi, a, size;
    logic [7:0] cfg;
    page_lo = {20'd0, ppn, 12'd0};
    page_hi = page_lo + 64'd4096;
    for (int i = 0; i < 16; i++) begin
      cfg = pmp_cfg[8*i+:8];
      a   = {22'd0, pmp_addr[42*i+:42]};
      case (cfg[4:3])
        2'd1: begin
          lo = (i == 0) ? 64'd0 : ({22'd0, pmp_addr[42*(i-1)+:42]} >> 10) << 12;
          hi = (a >> 10) << 12;
        end
        2'd2, 2'd3: begin
          int t;
          a = a | 64'h1ff;
          t = 0;
          while (t < 42 && a[t]) t++;
          size = 64'd8 << t;
          lo   = (a << 2) & ~(size - 64'd1);
          hi   = lo + size;
        end
        default: begin
          lo = 64'd0;
          hi = 64'd0;
        end
      endcase
      if (lo < hi && lo < page_hi && page_lo < hi) begin
        if (!(lo <= page_lo && page_hi <= hi)) return 1'b0;
        if (p == PRIV_M && !cfg[7]) return 1'b1;
        return cfg[2];
      end
    end
    return p == PRIV_M;
  endfunction

  // Expected lookup result under the current state
  function automatic void expect_lookup(input logic [35:0] vpn, output logic [31:0] ppn,
                                        output logic [1:0] fault);
    logic [3:0] mode;
    leaf_t leaf;
    logic [35:0] low_mask;
    mode = satp[63:60];
    if (priv == PRIV_M || (mode != SV39 && mode != SV48)) begin
      ppn   = vpn[31:0];
      fault = (vpn[35:32] != 4'd0 || !pmp_allows(priv, ppn)) ? F_ACCESS : F_NONE;
      return;
    end
    ppn = '0;
    if (mode == SV39 && vpn[35:27] != {9{vpn[26]}}) begin
      fault = F_PAGE;
      return;
    end
    void'(walk_model(satp[59:44], mode == SV48, vpn, leaf));
    low_mask = (36'd1 << (9 * leaf.level)) - 36'd1;
    if (leaf.af) fault = F_ACCESS;
    else if (leaf.pf || !leaf.perm[2] || !leaf.perm[5] || (leaf.perm[1] && !leaf.perm[0]) ||
             ({4'd0, leaf.ppn} & low_mask) != 36'd0 || (leaf.level == 2'd3 && mode == SV39))
      fault = F_PAGE;
    else if ((priv == PRIV_U) != leaf.perm[3]) fault = F_PAGE;
    else begin
      ppn   = (leaf.ppn & ~low_mask[31:0]) | (vpn[31:0] & low_mask[31:0]);
      fault = pmp_allows(priv, ppn) ? F_NONE : F_ACCESS;
    end
  endfunction

  // Walker model: random ready, random delay, one response a cycle
  typedef struct {
    bit          busy;
    logic [35:0] vpn;
    logic [15:0] asid;
    bit          sv48;
    int          delay;
  } walk_t;

  walk_t walks[2];
  int walk_count[2];
  int ready_pct = 70;
  int delay_max = 12;
  bit walker_hold = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      walks[0].busy = 1'b0;
      walks[1].busy = 1'b0;
    end else begin
      if (s_walk_resp_valid) walks[s_walk_resp_src].busy = 1'b0;
      if (m_walk_req_valid && m_walk_req_ready) begin
        int s;
        s = m_walk_req_src;
        check(!walks[s].busy, "walk request while the requester has one outstanding");
        walks[s].busy  = 1'b1;
        walks[s].vpn   = m_walk_req_vpn;
        walks[s].asid  = m_walk_req_asid;
        walks[s].sv48  = satp[63:60] == SV48;
        walks[s].delay = $urandom_range(delay_max);
        walk_count[s]++;
      end
    end
    #0.2;
    s_walk_resp_valid = 1'b0;
    m_walk_req_ready  = !rst && ($urandom_range(99) < ready_pct);
    if (!rst && !walker_hold) begin
      int order;
      order = $urandom_range(1);
      for (int k = 0; k < 2; k++) begin
        int s;
        s = k ^ order;
        if (walks[s].busy && walks[s].delay > 0) walks[s].delay--;
      end
      for (int k = 0; k < 2; k++) begin
        int s;
        s = k ^ order;
        if (!s_walk_resp_valid && walks[s].busy && walks[s].delay == 0) begin
          leaf_t leaf;
          void'(walk_model(walks[s].asid, walks[s].sv48, walks[s].vpn, leaf));
          s_walk_resp_valid = 1'b1;
          s_walk_resp_src = s[0];
          s_walk_resp_ppn = leaf.ppn;
          s_walk_resp_level = leaf.level;
          s_walk_resp_perm = leaf.perm;
          s_walk_resp_pf = leaf.pf;
          s_walk_resp_af = leaf.af;
        end
      end
    end
  end

  // Lookup drivers
  task automatic lookup(input int port, input logic [35:0] vpn, output logic [31:0] ppn,
                        output logic [1:0] fault, output bit timed_out);
    int n;
    @(negedge clk);
    if (port == DEMAND) begin
      dl_valid = 1'b1;
      dl_vpn   = vpn;
    end else begin
      pl_valid = 1'b1;
      pl_vpn   = vpn;
    end
    n = 0;
    timed_out = 1'b0;
    forever begin
      @(posedge clk);
      if (port == DEMAND && dl_hit === 1'b1) begin
        ppn   = dl_ppn;
        fault = dl_fault;
        break;
      end
      if (port == PREFETCH && pl_hit === 1'b1) begin
        ppn   = pl_ppn;
        fault = pl_fault;
        break;
      end
      n++;
      if (n > LOOKUP_BOUND) begin
        timed_out = 1'b1;
        break;
      end
    end
    #0.5;
    if (port == DEMAND) dl_valid = 1'b0;
    else pl_valid = 1'b0;
  endtask

  // Look up and compare with the model
  task automatic probe(input int port, input logic [35:0] vpn, input string what = "");
    logic [31:0] ppn, ppn_expected;
    logic [1:0] fault, fault_expected;
    bit timed_out;
    lookup(port, vpn, ppn, fault, timed_out);
    expect_lookup(vpn, ppn_expected, fault_expected);
    if (!timed_out && fault < 3) outcomes[fault]++;
    check(!timed_out, $sformatf("%s lookup of %h on port %0d never hit", what, vpn, port));
    if (!timed_out) begin
      check(fault === fault_expected && (fault != F_NONE || ppn === ppn_expected), $sformatf(
            "%s vpn %h port %0d: got ppn %h fault %0d, expected ppn %h fault %0d",
            what,
            vpn,
            port,
            ppn,
            fault,
            ppn_expected,
            fault_expected
            ));
    end
  endtask

  // Look up with a given expectation, for cached-entry checks
  task automatic probe_expect(input int port, input logic [35:0] vpn,
                              input logic [31:0] ppn_expected, input logic [1:0] fault_expected,
                              input string what);
    logic [31:0] ppn;
    logic [1:0] fault;
    bit timed_out;
    lookup(port, vpn, ppn, fault, timed_out);
    check(!timed_out && fault === fault_expected && (fault != F_NONE || ppn === ppn_expected),
          $sformatf(
          "%s vpn %h: got ppn %h fault %0d, expected ppn %h fault %0d",
          what,
          vpn,
          ppn,
          fault,
          ppn_expected,
          fault_expected
          ));
  endtask

  // Look up, compare with the model and with the fault the test expects
  task automatic probe_fault(input int port, input logic [35:0] vpn, input logic [1:0] fault_wanted,
                             input string what);
    logic [31:0] ppn, ppn_expected;
    logic [1:0] fault, fault_expected;
    bit timed_out;
    lookup(port, vpn, ppn, fault, timed_out);
    expect_lookup(vpn, ppn_expected, fault_expected);
    check(
        !timed_out && fault === fault_expected && fault === fault_wanted &&
          (fault != F_NONE || ppn === ppn_expected),
        $sformatf(
        "%s vpn %h: got ppn %h fault %0d, model ppn %h fault %0d, wanted fault %0d",
        what,
        vpn,
        ppn,
        fault,
        ppn_expected,
        fault_expected,
        fault_wanted
        ));
  endtask

  task automatic probe_both(input logic [35:0] vpn_demand, input logic [35:0] vpn_prefetch,
                            input string what);
    fork
      probe(DEMAND, vpn_demand, what);
      probe(PREFETCH, vpn_prefetch, what);
    join
  endtask

  // State changes
  task automatic set_priv(input logic [1:0] p);
    @(negedge clk);
    priv = p;
  endtask

  task automatic write_satp(input logic [3:0] mode, input logic [15:0] asid);
    @(negedge clk);
    satp = {mode, asid, 44'h123};
    satp_flush_valid = 1'b1;
    flush_raise = 1'b1;
    @(posedge clk);
    while (!satp_flush_ready) @(posedge clk);
    #0.5;
    satp_flush_valid = 1'b0;
    flush_raise = 1'b0;
  endtask

  task automatic sfence(input bit va_valid, input logic [47:0] va, input bit asid_valid,
                        input logic [15:0] asid);
    @(negedge clk);
    sfence_valid = 1'b1;
    flush_raise = 1'b1;
    sfence_va_valid = va_valid;
    sfence_va = va;
    sfence_asid_valid = asid_valid;
    sfence_asid = asid;
    @(posedge clk);
    while (!sfence_ready) @(posedge clk);
    #0.5;
    sfence_valid = 1'b0;
    flush_raise = 1'b0;
  endtask

  // PMP registers change at an edge with pmp_update high in the cycle before
  task automatic set_pmp(input int i, input logic [7:0] cfg, input logic [41:0] addr);
    @(negedge clk);
    pmp_update = 1'b1;
    @(posedge clk);
    #0.1;
    pmp_cfg[8*i+:8] = cfg;
    pmp_addr[42*i+:42] = addr;
    pmp_update = 1'b0;
  endtask

  task automatic clear_pmp();
    @(negedge clk);
    pmp_update = 1'b1;
    @(posedge clk);
    #0.1;
    pmp_cfg = '0;
    pmp_addr = '0;
    pmp_update = 1'b0;
  endtask

  // NAPOT pmpaddr for a power-of-two region
  function automatic logic [41:0] napot(input logic [43:0] base, input logic [43:0] size);
    return 42'((base | ((size >> 1) - 44'd1)) >> 2);
  endfunction

  // A few random regions below 4 GiB over a background region with X

  task automatic random_pmp();
    clear_pmp();
    set_pmp(15, CFG_NAPOT_X, napot(44'h0, 44'h1_0000_0000));
    for (int e = 0; e < 6; e++) begin
      logic [7:0] cfg;
      logic [43:0] size, base;
      cfg  = {$urandom_range(7) == 0, 4'b0000, 1'b0, $urandom_range(1) == 1, 1'b1};
      size = 44'd1 << $urandom_range(12, 24);
      base = (44'($urandom) & 44'hffff_ffff) & ~(size - 1);
      case ($urandom_range(
          3
      ))
        0: set_pmp(e, cfg | 8'h18, napot(base, size));
        1: set_pmp(e, cfg | 8'h08, 42'((base + 44'($urandom_range(4095))) >> 2));
        2: set_pmp(e, cfg | 8'h10, 42'((base + 44'($urandom_range(8191))) >> 2));
        default: set_pmp(e, 8'h00, 42'(base >> 2));
      endcase
    end
  endtask

  task automatic open_pmp();
    clear_pmp();
    set_pmp(15, CFG_NAPOT_X, {42{1'b1}});
  endtask

  // The demand port looked up ahead of its request (dl_valid low) answers from
  // the entries alone. It starts no walk, and a held fault waits for the next
  // lookup with dl_valid.
  task automatic demand_ahead();
    logic [31:0] ppn_expected;
    logic [ 1:0] fault_expected;
    int walks_before;
    int n;
    walks_before = walk_count[0];
    @(negedge clk);
    dl_valid = 1'b0;
    dl_vpn   = 36'h8_0000_0123;
    @(posedge clk);
    expect_lookup(36'h8_0000_0123, ppn_expected, fault_expected);
    check(dl_hit === 1'b1 && dl_ppn === ppn_expected && dl_fault === fault_expected,
          "a cached page answers without dl_valid");
    @(negedge clk);
    dl_vpn = 36'h7_7777_7000;
    repeat (40) @(posedge clk);
    check(dl_hit === 1'b0 && walk_count[0] == walks_before, "a page looked up ahead walked");

    // One counted lookup starts the walk of a faulting page
    @(negedge clk);
    dl_vpn   = 36'h0_0000_1002;
    dl_valid = 1'b1;
    @(negedge clk);
    dl_valid = 1'b0;
    n = 0;
    while (!dut.fault_valid_reg[0] && n < LOOKUP_BOUND) begin
      @(posedge clk);
      n++;
    end
    repeat (3) @(posedge clk);
    check(dut.fault_valid_reg[0] && dl_hit === 1'b0, "a held fault answered a lookup ahead");
    @(negedge clk);
    dl_valid = 1'b1;
    @(posedge clk);
    expect_lookup(36'h0_0000_1002, ppn_expected, fault_expected);
    check(dl_hit === 1'b1 && dl_fault === fault_expected && fault_expected != F_NONE,
          "the held fault answers the next counted lookup");
    #0.5;
    dl_valid = 1'b0;
    check(walk_count[0] == walks_before + 1, "one walk for the faulting page");
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(posedge clk);
    #0.5;
    rst = 1'b0;
  endtask

  task automatic wait_idle();
    int n;
    n = 0;
    while ((walks[0].busy || walks[1].busy || m_walk_req_valid) && n < 2000) begin
      @(posedge clk);
      n++;
    end
    repeat (3) @(posedge clk);
  endtask

  function automatic logic [35:0] rand_vpn();
    return {$urandom, $urandom} & 36'hf_ffff_ffff;
  endfunction

  function automatic logic [35:0] sv39_vpn(input logic [26:0] low);
    return {{9{low[26]}}, low};
  endfunction

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    failed++;
    $display("FAIL watchdog expired");
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "watchdog");
  end

  initial begin
    int seed;
    int walks_before[2];
    logic [35:0] v;
    // The simulator's own seed unless one is given here
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    walk_count[0] = 0;
    walk_count[1] = 0;

    do_reset(4);

    // M-mode bypass, every PMP entry off
    $display("test: bypass");
    for (int n = 0; n < 40; n++) begin
      v = rand_vpn();
      if (n % 2 == 0) v[35:32] = 4'd0;
      probe(n % 2, v, "M bypass");
    end
    // Bare mode in S and U needs a PMP match
    write_satp(BARE, 16'd0);
    set_priv(PRIV_S);
    probe(DEMAND, 36'h0_8000_0, "bare S no PMP");
    set_priv(PRIV_U);
    probe(PREFETCH, 36'h0_8000_1, "bare U no PMP");
    open_pmp();
    for (int n = 0; n < 20; n++) begin
      v = rand_vpn();
      if (n % 3 != 0) v[35:32] = 4'd0;
      probe(n % 2, v, "bare U");
    end
    check(walk_count[0] == 0 && walk_count[1] == 0, "walks in bypass modes");

    // Sv39 pages of every size
    $display("test: sv39");
    write_satp(SV39, 16'd1);
    set_priv(PRIV_S);
    map(16'd1, 0, sv39_vpn(27'h0000123), 2'd0, 32'h0004_5678, P_RX);
    map(16'd1, 0, sv39_vpn(27'h0000400), 2'd1, 32'h0000_0a00, P_RX);
    map(16'd1, 0, sv39_vpn(27'h4000000), 2'd2, 32'h0008_0000, P_RX);
    map(16'd1, 0, sv39_vpn(27'h7fff000), 2'd0, 32'h0001_0001, P_RX);
    probe_both(sv39_vpn(27'h0000123), sv39_vpn(27'h0000477), "sv39 4K/2M");
    probe_both(sv39_vpn(27'h4012345), sv39_vpn(27'h7fff000), "sv39 1G/high");
    probe(DEMAND, sv39_vpn(27'h0000401), "sv39 2M second page");
    walks_before = walk_count;
    probe_both(sv39_vpn(27'h0000123), sv39_vpn(27'h403ffff), "sv39 cached");
    check(walk_count == walks_before, "cached sv39 pages walked again");

    // Sv39 range check
    probe(DEMAND, 36'h1_0000_0123, "sv39 non-canonical");
    probe(PREFETCH, {9'h0ff, 27'h4000000}, "sv39 non-canonical high");
    check(walk_count == walks_before, "non-canonical lookups walked");

    // Sv48 pages of every size, 512G among them
    $display("test: sv48");
    write_satp(SV48, 16'd2);
    map(16'd2, 1, 36'h8_0000_0123, 2'd0, 32'h0000_1234, P_RX);
    map(16'd2, 1, 36'h0_1234_5600, 2'd1, 32'h0002_3400, P_RX);
    map(16'd2, 1, 36'h0_0400_0000, 2'd2, 32'h0004_0000, P_RX);
    map(16'd2, 1, 36'h3_0000_0000, 2'd3, 32'h0800_0000, P_RX);
    probe_both(36'h8_0000_0123, 36'h0_1234_5777, "sv48 4K/2M");
    probe_both(36'h0_0403_ffff, 36'h3_0555_5555, "sv48 1G/512G");
    probe_both(36'h3_07ff_ffff, 36'h0_1234_5600, "sv48 512G end/2M base");
    // The Sv39 entries stay out of Sv48 lookups
    probe(DEMAND, sv39_vpn(27'h0000123), "sv48 unmapped");

    // Leaf checks and walk faults
    $display("test: faults");
    map(16'd2, 1, 36'h0_0000_1001, 2'd0, 32'h11, P_RX & ~7'b0000100);
    map(16'd2, 1, 36'h0_0000_1002, 2'd0, 32'h12, P_RX & ~7'b0100000);
    map(16'd2, 1, 36'h0_0000_1003, 2'd0, 32'h13, 7'b0100110);
    map(16'd2, 1, 36'h0_0000_1004, 2'd0, 32'h14, P_RX, 1, 0);
    map(16'd2, 1, 36'h0_0000_1005, 2'd0, 32'h15, P_RX, 0, 1);
    map(16'd2, 1, 36'h0_0020_0000, 2'd1, 32'h201, P_RX);
    map(16'd2, 1, 36'h0_0000_1006, 2'd0, 32'h16, P_URX);
    map(16'd2, 1, 36'h0_0000_1007, 2'd0, 32'h17, P_X);
    for (int k = 1; k <= 7; k++) probe(k % 2, 36'h0_0000_1000 + k, "leaf check");
    probe(DEMAND, 36'h0_0020_0003, "misaligned 2M");
    probe(DEMAND, 36'h7_7777_7777, "unmapped");
    // A fault is handed out once, so the same page walks again
    walks_before = walk_count;
    probe(DEMAND, 36'h0_0000_1001, "fault again");
    check(walk_count[0] == walks_before[0] + 1, "fault was cached");
    demand_ahead();
    // U pages in S-mode and S pages in U-mode fault from a cached entry
    probe(PREFETCH, 36'h0_0000_1006, "U page in S");
    set_priv(PRIV_U);
    walks_before = walk_count;
    probe(PREFETCH, 36'h0_0000_1006, "U page in U");
    probe(PREFETCH, 36'h8_0000_0123, "S page in U");
    check(walk_count == walks_before, "permission fault walked again");
    set_priv(PRIV_S);
    probe(DEMAND, 36'h8_0000_0123, "S page in S");

    // A 512G leaf under Sv39 is malformed
    write_satp(SV39, 16'd3);
    map(16'd3, 0, sv39_vpn(27'h0000000), 2'd3, 32'h0, P_RX);
    probe(DEMAND, sv39_vpn(27'h0000005), "512G under sv39");

    // ASIDs and the global bit
    $display("test: asid");
    write_satp(SV48, 16'd5);
    map(16'd5, 1, 36'h0_0000_5000, 2'd0, 32'h5005, P_RX);
    map(16'd6, 1, 36'h0_0000_5000, 2'd0, 32'h6006, P_RX);
    map(16'd0, 1, 36'h0_0000_7000, 2'd0, 32'h7007, P_GRX);
    probe_both(36'h0_0000_5000, 36'h0_0000_7000, "asid 5");
    write_satp(SV48, 16'd6);
    walks_before = walk_count;
    probe_both(36'h0_0000_5000, 36'h0_0000_7000, "asid 6");
    check(walk_count[0] == walks_before[0] + 1 && walk_count[1] == walks_before[1], "asid 6 walks");
    write_satp(SV48, 16'd5);
    walks_before = walk_count;
    probe_both(36'h0_0000_5000, 36'h0_0000_7000, "asid 5 again");
    check(walk_count == walks_before, "asid-tagged entries were not kept");

    // sfence.vma forms. Remap every page, then see which old entries remain.
    $display("test: sfence");
    begin
      logic [35:0] pages[5];
      logic [15:0] asids[5];
      bit glob[5];
      logic [31:0] old_ppn[5];
      logic [47:0] va_target;
      for (int form = 0; form < 4; form++) begin
        sfence(0, 0, 0, 0);
        pages = '{
            36'h0_0001_0000,
            36'h0_0001_0001,
            36'h0_0001_0000,
            36'h0_0001_0002,
            36'h0_0040_0000
        };
        asids = '{16'd9, 16'd9, 16'd10, 16'd0, 16'd9};
        glob = '{0, 0, 0, 1, 0};
        for (int e = 0; e < 5; e++) begin
          old_ppn[e] = 32'h9000 + 32'(e * 16 + form) + ((e == 4) ? 32'h400 : 32'h0);
          if (e == 4) old_ppn[e] = 32'h0020_0000;
          map(asids[e], 1, pages[e], (e == 4) ? 2'd2 : 2'd0, old_ppn[e], glob[e] ? P_GRX : P_RX);
        end
        // ASID 10's own page first, then ASID 9's
        write_satp(SV48, 16'd10);
        probe(DEMAND, pages[2], "sfence setup asid 10");
        write_satp(SV48, 16'd9);
        probe_both(pages[0], pages[1], "sfence setup");
        probe_both(pages[3], 36'h0_0040_1234, "sfence setup");
        for (int e = 0; e < 5; e++) begin
          map(asids[e], 1, pages[e], (e == 4) ? 2'd2 : 2'd0, old_ppn[e] + 32'h0100_0000,
              glob[e] ? P_GRX : P_RX);
        end
        va_target = {36'h0_0001_0000, 12'habc};
        case (form)
          0: sfence(0, 0, 0, 0);
          1: sfence(1, va_target, 0, 0);
          2: sfence(0, 0, 1, 16'd9);
          default: sfence(1, va_target, 1, 16'd9);
        endcase
        // Which of the five entries must be gone
        begin
          bit gone[5];
          gone[0] = 1;
          gone[1] = (form == 0) || (form == 2);
          gone[2] = (form == 0) || (form == 1);
          gone[3] = (form == 0);
          gone[4] = (form == 0) || (form == 2);
          check(sfence_ready === 1'b1, "sfence not ready");
          write_satp(SV48, 16'd9);
          for (int e = 0; e < 5; e++) begin
            if (e == 2) continue;
            probe_expect(e % 2, (e == 4) ? 36'h0_0040_1234 : pages[e],
                         gone[e] ? old_ppn[e] + 32'h0100_0000 + ((e == 4) ? 32'h1234 : 0) :
                                   old_ppn[e] + ((e == 4) ? 32'h1234 : 0),
                         F_NONE, $sformatf("sfence form %0d entry %0d", form, e));
          end
          // A satp write keeps entries, so ASID 10's page shows what the fence did
          write_satp(SV48, 16'd10);
          probe_expect(DEMAND, pages[2], gone[2] ? old_ppn[2] + 32'h0100_0000 : old_ppn[2], F_NONE,
                       $sformatf("sfence form %0d asid 10", form));
          write_satp(SV48, 16'd9);
        end
      end
      // An sfence by a VA inside a superpage removes it
      sfence(0, 0, 0, 0);
      map(16'd9, 1, 36'h0_0080_0000, 2'd1, 32'h0000_4000, P_RX);
      probe(DEMAND, 36'h0_0080_0010, "2M before sfence");
      map(16'd9, 1, 36'h0_0080_0000, 2'd1, 32'h0000_8000, P_RX);
      sfence(1, {36'h0_0080_01ff, 12'h0}, 0, 0);
      probe(DEMAND, 36'h0_0080_0010, "2M after sfence by VA");
    end

    // Flushes drop walks in flight
    $display("test: dropped walks");
    for (int kind = 0; kind < 4; kind++) begin
      logic [31:0] got_ppn;
      logic [1:0] got_fault;
      bit timed_out;
      sfence(0, 0, 0, 0);
      write_satp(SV48, 16'd20);
      map(16'd20, 1, 36'h0_0002_0000, 2'd0, 32'h2_0000, P_RX);
      map(16'd21, 1, 36'h0_0002_0000, 2'd0, 32'h2_1111, P_RX);
      walker_hold  = 1'b1;
      walks_before = walk_count;
      fork
        lookup(DEMAND, 36'h0_0002_0000, got_ppn, got_fault, timed_out);
        begin
          if (kind == 3) begin
            // Flush while the request still waits for ready
            ready_pct = 0;
            repeat (4) @(posedge clk);
          end else begin
            while (walk_count[0] == walks_before[0]) @(posedge clk);
            repeat (2) @(posedge clk);
          end
          if (kind == 0 || kind == 3) write_satp(SV48, 16'd21);
          else if (kind == 1) begin
            map(16'd20, 1, 36'h0_0002_0000, 2'd0, 32'h2_2222, P_RX);
            sfence(1, {36'h0_0002_0000, 12'h0}, 0, 0);
          end else begin
            map(16'd20, 1, 36'h0_0002_0000, 2'd0, 32'h2_3333, P_RX);
            sfence(0, 0, 1, 16'd20);
          end
          ready_pct = 70;
          // The stale answer comes back under the old state
          @(negedge clk);
          if (walks[0].busy) begin
            @(negedge clk);
            s_walk_resp_valid = 1'b1;
            s_walk_resp_src = 1'b0;
            s_walk_resp_ppn = 32'h0dead;
            s_walk_resp_level = 2'd0;
            s_walk_resp_perm = P_RX;
            s_walk_resp_pf = 1'b0;
            s_walk_resp_af = 1'b0;
          end
          walker_hold = 1'b0;
        end
      join
      begin
        logic [31:0] ppn_expected;
        logic [ 1:0] fault_expected;
        expect_lookup(36'h0_0002_0000, ppn_expected, fault_expected);
        check(
            !timed_out && got_fault == F_NONE && fault_expected == F_NONE && got_ppn == ppn_expected,
            $sformatf(
            "dropped walk kind %0d: ppn %h fault %0d, expected %h",
            kind,
            got_ppn,
            got_fault,
            ppn_expected
            ));
      end
      check(walk_count[0] == walks_before[0] + 2, $sformatf(
            "dropped walk kind %0d: %0d walks", kind, walk_count[0] - walks_before[0]));
      probe(DEMAND, 36'h0_0002_0000, "after dropped walk");
    end

    // A walk response in the same cycle as an sfence.vma is dropped
    begin
      logic [31:0] got_ppn;
      logic [ 1:0] got_fault;
      bit          timed_out;
      sfence(0, 0, 0, 0);
      write_satp(SV48, 16'd20);
      map(16'd20, 1, 36'h0_0002_0000, 2'd0, 32'h2_4444, P_RX);
      walker_hold  = 1'b1;
      walks_before = walk_count;
      fork
        lookup(DEMAND, 36'h0_0002_0000, got_ppn, got_fault, timed_out);
        begin
          while (!walks[0].busy) @(posedge clk);
          map(16'd20, 1, 36'h0_0002_0000, 2'd0, 32'h2_5555, P_RX);
          @(negedge clk);
          s_walk_resp_valid = 1'b1;
          s_walk_resp_src = 1'b0;
          s_walk_resp_ppn = 32'h2_4444;
          s_walk_resp_level = 2'd0;
          s_walk_resp_perm = P_RX;
          s_walk_resp_pf = 1'b0;
          s_walk_resp_af = 1'b0;
          sfence_valid = 1'b1;
          sfence_va_valid = 1'b0;
          sfence_asid_valid = 1'b0;
          @(posedge clk);
          #0.5;
          sfence_valid = 1'b0;
          walker_hold  = 1'b0;
        end
      join
      check(
          !timed_out && got_fault == F_NONE && got_ppn == 32'h2_5555 && walk_count[0] == walks_before[0] + 2,
          $sformatf(
          "walk answer with sfence: ppn %h after %0d walks",
          got_ppn,
          walk_count[0] - walks_before[0]
          ));
    end

    // The flush is raised at the port a cycle before it and the new satp
    // reach the ITLB, as in br_ifu, and here it is accepted six cycles late
    $display("test: raised flush");
    begin
      bit early_walk;
      sfence(0, 0, 0, 0);
      write_satp(SV48, 16'd22);
      map(16'd22, 1, 36'h0_0003_0000, 2'd0, 32'h3_2222, P_RX);
      map(16'd23, 1, 36'h0_0003_0000, 2'd0, 32'h3_3333, P_RX);
      ready_pct = 100;
      walker_hold = 1'b1;

      // Raise cycle, with a prefetch miss
      @(negedge clk);
      flush_raise = 1'b1;
      pl_valid = 1'b1;
      pl_vpn = 36'h0_0003_0000;

      // satp reaches the ITLB
      @(negedge clk);
      pl_valid = 1'b0;
      satp = {SV48, 16'd23, 44'h123};
      early_walk = m_walk_req_valid;

      // An L2 TLB walking with the new satp answers
      @(negedge clk);
      if (walks[1].busy) begin
        s_walk_resp_valid = 1'b1;
        s_walk_resp_src = 1'b1;
        s_walk_resp_ppn = 32'h3_3333;
        s_walk_resp_level = 2'd0;
        s_walk_resp_perm = P_RX;
        s_walk_resp_pf = 1'b0;
        s_walk_resp_af = 1'b0;
      end

      // Late acceptance
      repeat (4) @(negedge clk);
      satp_flush_valid = 1'b1;
      @(negedge clk);
      satp_flush_valid = 1'b0;
      flush_raise = 1'b0;
      walker_hold = 1'b0;
      ready_pct = 70;
      check(!early_walk, "raised satp flush: a walk started in the raise cycle");
      probe(PREFETCH, 36'h0_0003_0000, "raised satp flush, new ASID");
      write_satp(SV48, 16'd22);
      probe(PREFETCH, 36'h0_0003_0000, "raised satp flush, old ASID again");
    end

    // A walk answered in the raise cycle of an sfence.vma fills nothing, and
    // the lookup walks again once the flush is done
    begin
      logic [31:0] got_ppn;
      logic [ 1:0] got_fault;
      bit          timed_out;
      sfence(0, 0, 0, 0);
      map(16'd22, 1, 36'h0_0003_1000, 2'd0, 32'h3_5555, P_RX);
      walker_hold  = 1'b1;
      walks_before = walk_count;
      fork
        lookup(DEMAND, 36'h0_0003_1000, got_ppn, got_fault, timed_out);
        begin
          while (!walks[0].busy) @(posedge clk);
          map(16'd22, 1, 36'h0_0003_1000, 2'd0, 32'h3_6666, P_RX);
          @(negedge clk);
          flush_raise = 1'b1;
          s_walk_resp_valid = 1'b1;
          s_walk_resp_src = 1'b0;
          s_walk_resp_ppn = 32'h3_5555;
          s_walk_resp_level = 2'd0;
          s_walk_resp_perm = P_RX;
          s_walk_resp_pf = 1'b0;
          s_walk_resp_af = 1'b0;
          repeat (5) @(negedge clk);
          sfence_valid = 1'b1;
          sfence_va_valid = 1'b0;
          sfence_asid_valid = 1'b0;
          @(negedge clk);
          sfence_valid = 1'b0;
          flush_raise = 1'b0;
          walker_hold  = 1'b0;
        end
      join
      check(
          !timed_out && got_fault == F_NONE && got_ppn == 32'h3_6666 && walk_count[0] == walks_before[0] + 2,
          $sformatf(
          "walk answered in the sfence raise cycle: ppn %h after %0d walks",
          got_ppn,
          walk_count[0] - walks_before[0]
          ));
    end

    // br_ifu shows the raise to the install a cycle late. A response that
    // arrived two cycles before the raise is installed in the raise cycle and
    // kept by an sfence.vma of another page. One that arrived a cycle before
    // is dropped, and the lookup walks again after the flush.
    for (int lead = 2; lead >= 1; lead--) begin
      logic [31:0] got_ppn;
      logic [ 1:0] got_fault;
      bit          timed_out;
      logic [35:0] vpn;
      logic [31:0] ppn;
      vpn = 36'h0_0003_2000 + lead;
      ppn = 32'h3_7000 + lead;
      sfence(0, 0, 0, 0);
      map(16'd22, 1, vpn, 2'd0, ppn, P_RX);
      walker_hold  = 1'b1;
      walks_before = walk_count;
      fork
        lookup(DEMAND, vpn, got_ppn, got_fault, timed_out);
        begin
          while (!walks[0].busy) @(posedge clk);
          @(negedge clk);
          s_walk_resp_valid = 1'b1;
          s_walk_resp_src = 1'b0;
          s_walk_resp_ppn = ppn;
          s_walk_resp_level = 2'd0;
          s_walk_resp_perm = P_RX;
          s_walk_resp_pf = 1'b0;
          s_walk_resp_af = 1'b0;
          repeat (lead) @(negedge clk);
          flush_raise = 1'b1;
          repeat (3) @(negedge clk);
          sfence_valid = 1'b1;
          sfence_va_valid = 1'b1;
          sfence_va = {12'h0, 36'h0_0009_0000} << 12;
          sfence_asid_valid = 1'b0;
          @(negedge clk);
          sfence_valid = 1'b0;
          sfence_va_valid = 1'b0;
          flush_raise = 1'b0;
          walker_hold = 1'b0;
        end
      join
      check(!timed_out && got_fault == F_NONE && got_ppn == ppn &&
                walk_count[0] == walks_before[0] + ((lead == 2) ? 1 : 2),
            $sformatf("walk answered %0d cycles before the raise: ppn %h after %0d walks", lead, got_ppn,
                      walk_count[0] - walks_before[0]));
    end

    // A prefetch walk that waits behind a held demand request when a satp
    // write is raised is never offered, since it carries the old ASID. Its
    // lookup walks again after the flush, under the new ASID.
    begin
      bit prefetch_offered;
      bit pending_at_raise;
      write_satp(SV48, 16'd40);
      map(16'd40, 1, 36'h0_0004_0000, 2'd0, 32'h4_0000, P_RX);
      map(16'd40, 1, 36'h0_0004_1000, 2'd0, 32'h4_1000, P_RX);
      map(16'd41, 1, 36'h0_0004_1000, 2'd0, 32'h4_2000, P_RX);
      ready_pct = 0;
      repeat (3) @(negedge clk);
      dl_valid = 1'b1;
      dl_vpn   = 36'h0_0004_0000;
      pl_valid = 1'b1;
      pl_vpn   = 36'h0_0004_1000;
      @(negedge clk);
      dl_valid = 1'b0;
      pl_valid = 1'b0;
      repeat (2) @(negedge clk);
      pending_at_raise = m_walk_req_valid && !m_walk_req_src && dut.pend_reg[1];
      if (!pending_at_raise)
        $display("setup: req %b src %b pend %b out %b", m_walk_req_valid, m_walk_req_src, dut.pend_reg, dut.out_reg);
      satp = {SV48, 16'd41, 44'h123};
      flush_raise = 1'b1;
      prefetch_offered = 1'b0;
      repeat (3) begin
        @(negedge clk);
        if (m_walk_req_valid && m_walk_req_src) prefetch_offered = 1'b1;
      end
      satp_flush_valid = 1'b1;
      @(negedge clk);
      if (m_walk_req_valid && m_walk_req_src) prefetch_offered = 1'b1;
      satp_flush_valid = 1'b0;
      flush_raise = 1'b0;
      ready_pct = 70;
      repeat (4) begin
        @(negedge clk);
        if (m_walk_req_valid && m_walk_req_src) prefetch_offered = 1'b1;
      end
      check(pending_at_raise, "held demand walk with a prefetch walk pending behind it");
      check(!prefetch_offered, "prefetch walk pending at a satp raise was offered");
      probe(PREFETCH, 36'h0_0004_1000, "prefetch walk cancelled at a raise, new ASID");
    end

    // PMP modes on translated and bypassed pages. Page p maps to PA
    // 0x8000_0000 + p * 4 KiB.
    $display("test: pmp");
    write_satp(SV48, 16'd30);
    set_priv(PRIV_S);
    sfence(0, 0, 0, 0);
    for (int p = 0; p < 17; p++) map(16'd30, 1, 36'h0_0030_0000 + p, 2'd0, 32'h0008_0000 + p, P_RX);
    clear_pmp();
    // TOR [0x8000_0000, 0x8000_4000) with X, then [.., 0x8000_6000) without
    set_pmp(0, 8'h00, 42'(44'h0_8000_0000 >> 2));
    set_pmp(1, CFG_TOR_X, 42'(44'h0_8000_4000 >> 2));
    set_pmp(2, 8'h09, 42'(44'h0_8000_6000 >> 2));
    for (int p = 0; p < 8; p++)
    probe_fault(p % 2, 36'h0_0030_0000 + p, (p < 4) ? F_NONE : F_ACCESS, "TOR");
    // A TOR top inside a page rounds down to the page, and so does the
    // bottom, which is also the next entry's top
    set_pmp(1, CFG_TOR_X, 42'(44'h0_8000_4800 >> 2));
    probe_fault(DEMAND, 36'h0_0030_0004, F_ACCESS, "TOR top rounds down");
    probe_fault(PREFETCH, 36'h0_0030_0003, F_NONE, "TOR below top");
    set_pmp(0, 8'h00, 42'(44'h0_8000_1800 >> 2));
    probe_fault(DEMAND, 36'h0_0030_0001, F_NONE, "TOR bottom rounds down");
    probe_fault(PREFETCH, 36'h0_0030_0000, F_ACCESS, "TOR below bottom");
    probe_fault(PREFETCH, 36'h0_0030_0002, F_NONE, "TOR inside");
    // TOR in entry 0 starts at zero
    clear_pmp();
    set_pmp(0, CFG_TOR_X, 42'(44'h0_8000_0800 >> 2));
    set_pmp(1, CFG_TOR_X, 42'(44'h0_8000_3000 >> 2));
    probe_fault(DEMAND, 36'h0_0030_0000, F_NONE, "TOR entry 0 top rounds down");
    probe_fault(PREFETCH, 36'h0_0030_0001, F_NONE, "TOR entry 1");
    set_pmp(0, CFG_TOR_X, 42'(44'h0_8000_1000 >> 2));
    probe_fault(DEMAND, 36'h0_0030_0000, F_NONE, "TOR entry 0 full");
    set_pmp(0, CFG_TOR_X, 42'd0);
    probe_fault(DEMAND, 36'h0_0030_0000, F_NONE, "TOR entry 0 empty");
    // An empty TOR range matches nothing
    set_pmp(0, 8'h00, 42'(44'h0_8000_5000 >> 2));
    probe_fault(DEMAND, 36'h0_0030_0002, F_ACCESS, "TOR empty range");
    // NA4 acts as a one-page NAPOT; without X it hides the NAPOT below
    clear_pmp();
    set_pmp(3, 8'h11, 42'(44'h0_8000_2010 >> 2));
    set_pmp(4, CFG_NAPOT_X, napot(44'h0_8000_0000, 44'h10000));
    probe_fault(DEMAND, 36'h0_0030_0002, F_ACCESS, "NA4 page");
    probe_fault(PREFETCH, 36'h0_0030_0003, F_NONE, "NA4 next page");
    probe_fault(PREFETCH, 36'h0_0030_0001, F_NONE, "NA4 page before");
    // NAPOT without X ahead of one with X
    clear_pmp();
    set_pmp(0, CFG_NAPOT_R, napot(44'h0_8000_4000, 44'h2000));
    set_pmp(1, CFG_NAPOT_X, napot(44'h0_8000_0000, 44'h10000));
    for (int p = 2; p < 8; p++) begin
      probe_fault(p % 2, 36'h0_0030_0000 + p, (p == 4 || p == 5) ? F_ACCESS : F_NONE,
                  "NAPOT priority");
    end
    probe_fault(DEMAND, 36'h0_0030_0010, F_ACCESS, "NAPOT outside");
    // NAPOT regions smaller than a page grow to the page
    set_pmp(0, CFG_NAPOT_X, napot(44'h0_8000_5100, 44'h100));
    probe_fault(DEMAND, 36'h0_0030_0005, F_NONE, "NAPOT small");
    probe_fault(DEMAND, 36'h0_0030_0006, F_NONE, "NAPOT small next page");
    set_pmp(0, CFG_NAPOT_R, napot(44'h0_8000_4000, 44'h800));
    probe_fault(PREFETCH, 36'h0_0030_0004, F_ACCESS, "NAPOT half page");
    probe_fault(PREFETCH, 36'h0_0030_0003, F_NONE, "NAPOT half page edge");
    // A superpage that PMP splits is entered page by page
    map(16'd30, 1, 36'h0_0031_0000, 2'd1, 32'h0008_0200, P_RX);
    map(16'd30, 1, 36'h0_4000_0000, 2'd2, 32'h0008_0000, P_RX);
    clear_pmp();
    set_pmp(0, CFG_NAPOT_X, napot(44'h0_8020_0000, 44'h10000));
    set_pmp(1, CFG_NAPOT_R, napot(44'h0_8021_0000, 44'h10000));
    set_pmp(2, CFG_NAPOT_X, napot(44'h0_8000_0000, 44'h20_0000));
    probe_fault(DEMAND, 36'h0_0031_0003, F_NONE, "split 2M low");
    probe_fault(PREFETCH, 36'h0_0031_0013, F_ACCESS, "split 2M no X");
    probe_fault(DEMAND, 36'h0_0031_0021, F_ACCESS, "split 2M no match");
    probe_fault(PREFETCH, 36'h0_0031_000f, F_NONE, "split 2M top of region");
    probe_fault(DEMAND, 36'h0_4000_0105, F_NONE, "split 1G low");
    probe_fault(PREFETCH, 36'h0_4000_0205, F_NONE, "split 1G region");
    probe_fault(DEMAND, 36'h0_4000_0405, F_ACCESS, "split 1G no match");
    walks_before = walk_count;
    probe_fault(DEMAND, 36'h0_0031_0003, F_NONE, "split 2M again");
    probe_fault(PREFETCH, 36'h0_4000_0105, F_NONE, "split 1G again");
    check(walk_count[0] == walks_before[0] && walk_count[1] == walks_before[1],
          "split pages were not kept");
    // One region over the whole superpage keeps it whole
    set_pmp(0, CFG_NAPOT_X, napot(44'h0_8020_0000, 44'h20_0000));
    probe_fault(DEMAND, 36'h0_0031_0003, F_NONE, "whole 2M");
    walks_before = walk_count;
    probe_fault(PREFETCH, 36'h0_0031_01f0, F_NONE, "whole 2M other page");
    check(walk_count[1] == walks_before[1], "uniform 2M page was split");
    // A PMP write drops the results kept in the entries
    set_pmp(0, CFG_NAPOT_R, napot(44'h0_8020_0000, 44'h20_0000));
    probe_fault(DEMAND, 36'h0_0031_0003, F_ACCESS, "2M after PMP write");

    // M-mode sees locked entries only
    clear_pmp();
    set_pmp(0, CFG_NAPOT_R, napot(44'h0_8000_0000, 44'h4000));
    set_priv(PRIV_M);
    probe_fault(DEMAND, 36'h0_0008_0000, F_NONE, "M unlocked");
    probe_fault(PREFETCH, 36'h0_0008_0004, F_NONE, "M no match");
    set_pmp(0, CFG_NAPOT_R | CFG_L, napot(44'h0_8000_0000, 44'h4000));
    probe_fault(DEMAND, 36'h0_0008_0000, F_ACCESS, "M locked no X");
    probe_fault(PREFETCH, 36'h0_0008_0004, F_NONE, "M outside locked");
    set_pmp(0, CFG_NAPOT_X | CFG_L, napot(44'h0_8000_0000, 44'h4000));
    probe_fault(DEMAND, 36'h0_0008_0003, F_NONE, "M locked X");
    set_pmp(1, CFG_TOR_X | CFG_L, 42'(44'h0_8000_6000 >> 2));
    set_pmp(0, 8'h80, 42'(44'h0_8000_5000 >> 2));
    probe_fault(DEMAND, 36'h0_0008_0005, F_NONE, "M locked TOR");
    set_pmp(1, 8'h89, 42'(44'h0_8000_6000 >> 2));
    probe_fault(PREFETCH, 36'h0_0008_0005, F_ACCESS, "M locked TOR no X");
    probe_fault(DEMAND, 36'h0_0008_0006, F_NONE, "M above TOR");
    set_priv(PRIV_S);
    probe_fault(DEMAND, 36'h0_0030_0005, F_ACCESS, "S locked TOR no X");
    probe_fault(DEMAND, 36'h0_0030_0009, F_ACCESS, "S no match");
    // Bare mode in U
    write_satp(BARE, 16'd0);
    set_priv(PRIV_U);
    set_pmp(1, CFG_TOR_X | CFG_L, 42'(44'h0_8000_6000 >> 2));
    probe_fault(DEMAND, 36'h0_0008_0005, F_NONE, "bare U TOR");
    probe_fault(PREFETCH, 36'h0_0008_0006, F_ACCESS, "bare U no match");
    write_satp(SV48, 16'd30);
    set_priv(PRIV_S);
    open_pmp();

    // A PMP write in the cycle a walk answers leaves the page unfilled, so the
    // result is taken under the new PMP
    $display("test: pmp write at walk response");
    write_satp(SV48, 16'd30);
    set_priv(PRIV_S);
    open_pmp();
    sfence(0, 0, 0, 0);
    begin
      logic [31:0] got_ppn;
      logic [ 1:0] got_fault;
      bit          timed_out;
      walks_before = walk_count;
      walker_hold  = 1'b1;
      fork
        lookup(DEMAND, 36'h0_0030_0001, got_ppn, got_fault, timed_out);
        begin
          while (!walks[0].busy) @(posedge clk);
          @(negedge clk);
          s_walk_resp_valid = 1'b1;
          s_walk_resp_src = 1'b0;
          s_walk_resp_ppn = 32'h0008_0001;
          s_walk_resp_level = 2'd0;
          s_walk_resp_perm = P_RX;
          s_walk_resp_pf = 1'b0;
          s_walk_resp_af = 1'b0;
          pmp_update = 1'b1;
          @(posedge clk);
          #0.1;
          pmp_cfg[0+:8] = CFG_NAPOT_R;
          pmp_addr[0+:42] = napot(44'h0_8000_0000, 44'h1_0000);
          pmp_update = 1'b0;
          walker_hold = 1'b0;
        end
      join
      check(!timed_out && got_fault == F_ACCESS && walk_count[0] == walks_before[0] + 2, $sformatf(
            "PMP write at walk response: fault %0d after %0d walks",
            got_fault,
            walk_count[0] - walks_before[0]
            ));
    end
    open_pmp();

    // A prefetch walk waiting for ready keeps the port when a demand walk starts
    $display("test: arbitration");
    write_satp(SV48, 16'd60);
    for (int p = 0; p < 8; p++) map(16'd60, 1, 36'h0_0060_0000 + p, 2'd0, 32'h0_6000 + p, P_RX);
    for (int n = 0; n < 4; n++) begin
      sfence(0, 0, 0, 0);
      ready_pct = 0;
      fork
        probe(PREFETCH, 36'h0_0060_0000 + 2 * n, "arbitration");
        begin
          repeat (2 + n) @(posedge clk);
          probe(DEMAND, 36'h0_0060_0001 + 2 * n, "arbitration");
        end
        begin
          repeat (8) @(posedge clk);
          ready_pct = 100;
        end
      join
    end
    ready_pct = 70;

    // More distinct pages than entries
    $display("test: capacity");
    write_satp(SV48, 16'd40);
    sfence(0, 0, 0, 0);
    for (int p = 0; p < 70; p++)
    map(16'd40, 1, 36'h0_0100_0000 + 36'(p * 3), 2'd0, 32'h0_4000 + 32'(p * 7), P_RX);
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < 70; p += 2)
      probe_both(36'h0_0100_0000 + 36'(p * 3), 36'h0_0100_0000 + 36'((p + 1) * 3), "capacity");
    end

    // Two walks that fill overlapping pages
    $display("test: overlap");
    sfence(0, 0, 0, 0);
    map(16'd40, 1, 36'h0_0200_0000, 2'd1, 32'h0_0600, P_RX);
    map(16'd40, 1, 36'h0_0200_0200, 2'd1, 32'h0_0a00, P_RX);
    for (int n = 0; n < 8; n++) begin
      probe_both(36'h0_0200_0000 + 36'($urandom_range(511)), 36'h0_0200_0000 + 36'($urandom_range(
                 511)), "overlap");
      probe_both(36'h0_0200_0000 + 36'($urandom_range(1023)), 36'h0_0200_0000 + 36'($urandom_range(
                 1023)), "overlap");
      if (n % 2 == 1) sfence(0, 0, 0, 0);
    end
    // A global page over an ASID page
    map(16'd40, 1, 36'h0_0300_0000, 2'd0, 32'h0_0700, P_RX);
    probe(DEMAND, 36'h0_0300_0000, "asid page");
    map(16'd0, 1, 36'h0_0300_0000, 2'd1, 32'h0_0800, P_GRX);
    probe(PREFETCH, 36'h0_0300_0001, "global 2M over it");

    // Reset in mid-walk, then a lookup in the first cycle after reset
    $display("test: reset");
    for (int kind = 0; kind < 3; kind++) begin
      logic [31:0] got_ppn;
      logic [1:0] got_fault;
      bit timed_out;
      walks_before = walk_count;
      ready_pct = (kind == 2) ? 0 : 70;
      delay_max = 30;
      fork
        lookup(DEMAND, 36'h0_0100_0000 + 36'(100 + kind), got_ppn, got_fault, timed_out);
        lookup(PREFETCH, 36'h0_0100_0000 + 36'(200 + kind), got_ppn, got_fault, timed_out);
        begin
          repeat (3 + kind) @(posedge clk);
          @(negedge clk);
          rst = 1'b1;
        end
      join_any
      repeat (2) @(posedge clk);
      #0.5;
      ready_pct = 70;
      rst = 1'b0;
      wait fork;
      @(negedge clk);
      // First cycle after the next reset: a bypass lookup hits at once
      rst = 1'b1;
      repeat (2) @(posedge clk);
      #0.5;
      rst = 1'b0;
      priv = PRIV_M;
      dl_valid = 1'b1;
      dl_vpn = 36'h0_8000_0;
      @(posedge clk);
      check(dl_hit === 1'b1 && dl_fault === F_NONE && dl_ppn === 32'h8000_0,
            "lookup in the first cycle after reset");
      #0.5;
      dl_valid = 1'b0;
      priv = PRIV_S;
      open_pmp();
      delay_max = 12;
      walks_before = walk_count;
      probe_both(36'h0_0100_0000 + 36'(3 * kind), 36'h0_0100_0000 + 36'(3 * kind + 3),
                 "after reset");
      check(walk_count[0] == walks_before[0] + 1 && walk_count[1] == walks_before[1] + 1,
            "entries survived reset");
    end

    // Replacement after reset: free entries first, then round robin from entry 0
    $display("test: replacement");
    do_reset(2);
    write_satp(SV48, 16'd40);
    set_priv(PRIV_S);
    for (int p = 0; p < 50; p++) probe(DEMAND, 36'h0_0100_0000 + 36'(p * 3), "replacement fill");
    walks_before = walk_count;
    probe(DEMAND, 36'h0_0100_0000 + 36'(2 * 3), "replacement kept");
    probe(DEMAND, 36'h0_0100_0000 + 36'(48 * 3), "replacement kept");
    check(walk_count[0] == walks_before[0], "round robin replaced the wrong entry");
    probe(DEMAND, 36'h0_0100_0000 + 36'(1 * 3), "replacement evicted");
    check(walk_count[0] == walks_before[0] + 1,
          "round robin kept an entry it should have replaced");

    // Random traffic on both ports with flushes and mode changes
    $display("test: random");
    leaves.delete();
    sfence(0, 0, 0, 0);
    for (int a = 0; a < 3; a++) begin
      for (int p = 0; p < 40; p++) begin
        logic [ 1:0] level;
        logic [35:0] vpn;
        logic [31:0] ppn;
        logic [ 6:0] perm;
        level = ($urandom_range(9) < 7) ? 2'd0 : 2'($urandom_range(1, 3));
        // Every leaf has a 512G region of its own, so no two leaves overlap
        vpn   = {9'(a * 64 + p), 27'($urandom)};
        vpn   = vpn & ~((36'd1 << (9 * level)) - 1);
        ppn   = {$urandom} & 32'h000f_ffff;
        ppn   = ppn & ~((32'd1 << (9 * level)) - 1);
        if ($urandom_range(19) == 0) ppn[0] = 1'b1;
        perm = P_RX;
        if ($urandom_range(15) == 0) perm[2] = 1'b0;
        if ($urandom_range(15) == 0) perm[3] = 1'b1;
        if ($urandom_range(15) == 0) perm[4] = 1'b1;
        if ($urandom_range(31) == 0) perm[5] = 1'b0;
        map(16'(50 + a), 1, vpn, level, ppn, perm, $urandom_range(31) == 0, $urandom_range(31
            ) == 0);
      end
    end
    random_pmp();
    outcomes = '{0, 0, 0};
    for (int n = 0; n < 1500; n++) begin
      int action;
      action = $urandom_range(99);
      if (action < 1) random_pmp();
      else if (action < 3) write_satp(SV48, 16'(50 + $urandom_range(2)));
      else if (action < 5)
        sfence(1, {rand_vpn(), 12'h0}, $urandom_range(1), 16'(50 + $urandom_range(2)));
      else if (action < 7) set_priv($urandom_range(1) ? PRIV_U : PRIV_S);
      else if (action < 8) set_priv(PRIV_M);
      else begin
        logic [35:0] vd, vp;
        int pick_d, pick_p;
        pick_d = $urandom_range(leaves.size() - 1);
        pick_p = $urandom_range(leaves.size() - 1);
        vd = leaves[pick_d].vpn | (36'($urandom) & ((36'd1 << (9 * leaves[pick_d].level)) - 1));
        vp = leaves[pick_p].vpn;
        if ($urandom_range(9) == 0) vp = rand_vpn();
        ready_pct = $urandom_range(20, 100);
        probe_both(vd, vp, "random");
      end
    end

    wait_idle();
    $display("random outcomes: %0d none, %0d page, %0d access", outcomes[F_NONE], outcomes[F_PAGE],
             outcomes[F_ACCESS]);
    check(outcomes[F_NONE] > 100 && outcomes[F_PAGE] > 100 && outcomes[F_ACCESS] > 100, $sformatf(
          "random outcomes too narrow: %0d none, %0d page, %0d access",
          outcomes[F_NONE],
          outcomes[F_PAGE],
          outcomes[F_ACCESS]
          ));
    failed += dut.u_br_itlb_checker.failures;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "br_itlb unit test failed");
    $finish;
  end

endmodule
