// Shared state of the br_ifu testbench: program files, knobs, memory
`include "br_defs.vh"
package tb_pkg;

  // Committed-path steps
  localparam bit [2:0] STEP_PLAIN = 3'd0;
  localparam bit [2:0] STEP_TRAP = 3'd1;
  localparam bit [2:0] STEP_XRET = 3'd2;
  localparam bit [2:0] STEP_FENCEI = 3'd3;
  localparam bit [2:0] STEP_SFENCE = 3'd4;
  localparam bit [2:0] STEP_SATP = 3'd5;

  localparam bit [63:0] RESET_PC = 64'h8000_0000;
  localparam int FTQ_DEPTH = 24;

  // One exp.txt group: an instruction, a fused pair or an exception micro-op
  typedef struct packed {
    bit [63:0] pc;
    bit [31:0] insn;
    bit [31:0] insn_b;
    bit [7:0]  len;
    bit [2:0]  brtype;
    bit [2:0]  kind;
    bit        rvc;
    bit        fused;
    bit [1:0]  priv;
    bit [63:0] satp;
    bit [1:0]  next_priv;
    bit [63:0] next_satp;
    bit [63:0] next_pc;
    bit [63:0] branch_target;
    bit [31:0] uop_first;
    bit [31:0] uop_count;
    bit [31:0] store_first;
    bit [31:0] store_count;
    bit        sf_va_valid;
    bit [47:0] sf_va;
    bit        sf_asid_valid;
    bit [15:0] sf_asid;
  } step_t;

  typedef struct packed {
    bit [43:0] pa;
    bit [3:0]  size;
    bit [63:0] data;
  } store_t;

  // Program and run
  string testdir = "";
  string prog = "";
  int unsigned seed = 1;
  longint cycle = 0;
  bit test_ending = 0;
  bit verbose = 0;

  // Knobs from cfg.txt
  int knob_backpressure = 0;
  int knob_arready = 75;
  int knob_walk_ready = 75;
  longint knob_max_cycles = 400000;
  longint knob_watchdog = 20000;
  bit knob_probe_on_store = 0;
  // Erroring lines. Bit i of beats is half i of the line (bytes 32i to
  // 32i+31), or with by_order set the i-th beat of the burst.
  typedef struct packed {
    bit [37:0] line_pa;
    bit        by_order;
    bit [1:0]  beats;
    bit [1:0]  resp;
  } rresp_rule_t;

  rresp_rule_t knob_rresp_rules[$];
  bit knob_measure = 0;
  bit [63:0] knob_loop_start = 0;
  bit [63:0] knob_loop_end = 0;
  int knob_loop_skip = 4;
  real knob_min_rate = 0.0;
  longint knob_reset_at = 0;
  bit knob_uoc_enable = 1;
  // PMP entries the register agent writes after reset: {index, cfg, pmpaddr}
  bit [63:0] knob_pmp_addr[16];
  bit [7:0] knob_pmp_cfg[16];
  bit knob_pmp = 0;
  int knob_probe_rate = 0;
  int knob_probe_ahead_rate = 0;
  int knob_probe_ahead_bytes = 0;
  // Latest committed-path PC, which the probe_ahead knob probes beyond
  bit [63:0] committed_pc = 0;
  int knob_reset_redirect = -1;
  int knob_axi_min = 13;
  int knob_axi_max = 60;
  int knob_walk_min = 3;
  int knob_walk_max = 40;
  int knob_stall_min = 0;
  int knob_stall_max = 127;

  // Delivery checks from the queue's write sources
  typedef struct packed {
    bit [63:0] pc;
    bit        from_uoc;
    int        skip;
    int        min_count;
  } source_rule_t;

  int knob_wake_share = 0;
  int knob_wake_min = 0;
  source_rule_t knob_first_source[$];
  int knob_reset_source = -1;
  int knob_wake_redirects = 0;
  int knob_covered_min = 0;
  int knob_replay_min = 15;
  int knob_replay_max = 15;
  bit knob_reset_on_flush = 0;
  bit knob_probe_at_reset = 0;
  int knob_override_redirects = 0;

  // Back-end redirects resolved inside one PC range, from the counter window on
  typedef struct packed {
    bit [2:0] cause;
    longint   limit;
  } range_rule_t;

  bit knob_range = 0;
  bit [63:0] knob_range_start = 0;
  bit [63:0] knob_range_end = 0;
  range_rule_t knob_range_rules[$];

  // CTRL enable toggled under traffic, some toggles in a redirect cycle
  bit knob_toggle = 0;
  int knob_toggle_min = 0;
  int knob_toggle_max = 0;
  int knob_toggle_redirect_pct = 0;
  int knob_toggle_redirect_min = 0;

  string cause_names[7] = '{"DIR", "TARGET", "RET", "MISFETCH", "EXC", "XRET", "REPLAY"};

  function automatic int cause_index(string name);
    foreach (cause_names[i]) if (cause_names[i] == name) return i;
    return -1;
  endfunction

  // Register writes after reset, counter windows from a marker instruction
  typedef struct packed {
    bit [11:0] addr;
    bit [63:0] data;
  } reg_write_t;

  typedef struct packed {
    int counter;
    bit is_max;
    longint limit;
  } count_rule_t;

  reg_write_t knob_reg_writes[$];
  bit knob_count_from = 0;
  bit [63:0] knob_count_pc = 0;
  int knob_count_visits = 1;
  count_rule_t knob_count_rules[$];
  bit count_marker_hit = 0;

  string counter_names[19] = '{
      "UOPS_UOC",
      "UOPS_DEC",
      "UOC_LOOKUPS",
      "UOC_HITS",
      "EARLY_WAKES",
      "EMPTY_CYCLES",
      "SQ_DIR",
      "SQ_TARGET",
      "SQ_RET",
      "SQ_MISFETCH",
      "SQ_EXC",
      "SQ_XRET",
      "SQ_REPLAY",
      "SQ_OVERRIDE",
      "SQ_PREDECODE",
      "CYCLES",
      "UOC_FILL_LINES",
      "UOC_FILL_FULL",
      "UOC_FILL_FLUSHED"
  };

  function automatic int counter_index(string name);
    foreach (counter_names[i]) if (counter_names[i] == name) return i;
    return -1;
  endfunction

  // Expected stream and trace
  bit [63:0] exp_pc[$];
  bit [63:0] exp_uop[$];
  step_t steps[$];
  store_t stores[$];

  // L2 memory, one 64-bit word per key (PA[43:3])
  bit [63:0] mem[bit [40:0]];
  bit [63:0] mem_init[bit [40:0]];
  bit [37:0] code_lines[$];

  // Stores from the back end to the L2 model
  store_t store_queue[$];
  int stores_in_flight = 0;

  // Small random generator, one per user, so that the order in which
  // always blocks run never changes another block's sequence.
  class tb_random;
    bit [63:0] state;

    function new(int unsigned seed_value, int unsigned salt);
      state = {32'h9E37_79B9 ^ salt, seed_value ^ (salt * 32'h85EB_CA6B)} | 64'h1;
      repeat (8) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % 64'(longint'(high) - longint'(low) + 1));
    endfunction

    function bit percent(int value);
      return range(0, 99) < value;
    endfunction
  endclass

  // Memory access
  function automatic bit [7:0] mem_byte(bit [43:0] pa);
    bit [63:0] word;
    word = mem.exists(pa[43:3]) ? mem[pa[43:3]] : 64'h0;
    return word[pa[2:0]*8+:8];
  endfunction

  function automatic bit [63:0] mem_read64(bit [43:0] pa);
    return mem.exists(pa[43:3]) ? mem[pa[43:3]] : 64'h0;
  endfunction

  function automatic void mem_write(bit [43:0] pa, int size, bit [63:0] data);
    for (int i = 0; i < size; i++) begin
      bit [43:0] a;
      bit [63:0] word;
      a = pa + 44'(i);
      word = mem.exists(a[43:3]) ? mem[a[43:3]] : 64'h0;
      word[a[2:0]*8+:8] = data[i*8+:8];
      mem[a[43:3]] = word;
    end
  endfunction

  function automatic bit [255:0] mem_half(bit [43:0] pa);
    bit [255:0] half;
    for (int i = 0; i < 4; i++) half[i*64+:64] = mem_read64({pa[43:5], 5'd0} + 44'(i * 8));
    return half;
  endfunction

  function automatic void mem_restore();
    mem = mem_init;
  endfunction

  // Sv39 and Sv48 walk, as the L2 TLB does it
  function automatic void page_walk(input bit [63:0] satp_value, input bit [35:0] vpn, output bit [43:0] ppn,
                                    output bit [1:0] level, output bit [6:0] perm, output bit pf,
                                    output bit af);
    int levels;
    bit [63:0] table_pa;
    ppn = 0;
    level = 0;
    perm = 0;
    pf = 0;
    af = 0;
    levels = (satp_value[63:60] == 4'd9) ? 4 : 3;
    table_pa = {8'd0, satp_value[43:0], 12'd0};
    for (int i = levels - 1; i >= 0; i--) begin
      bit [63:0] pte_pa;
      bit [63:0] pte;
      pte_pa = table_pa + 64'(vpn[i*9+:9]) * 8;
      if (pte_pa[63:44] != 0) begin
        af = 1;
        return;
      end
      pte = mem_read64(pte_pa[43:0]);
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 0) begin
        pf = 1;
        return;
      end
      if (pte[1] || pte[3]) begin
        bit [43:0] leaf_ppn;
        leaf_ppn = pte[53:10];
        if (i > 0 && (leaf_ppn & ((44'd1 << (9 * i)) - 1)) != 0) begin
          pf = 1;
          return;
        end
        ppn   = leaf_ppn;
        level = 2'(i);
        perm  = pte[7:1];
        if (leaf_ppn[43:32] != 0) af = 1;
        return;
      end
      table_pa = {8'd0, pte[53:10], 12'd0};
    end
    pf = 1;
  endfunction

  // VA to PA of a fetch, as far as the testbench can tell. Returns 0 when
  // the fetch would fault or the answer is unknown.
  function automatic bit fetch_pa(input bit [63:0] va, input bit [1:0] priv_value,
                                  input bit [63:0] satp_value, output bit [43:0] pa);
    bit [43:0] ppn;
    bit [ 1:0] level;
    bit [ 6:0] perm;
    bit pf, af;
    bit [43:0] offset_mask;
    pa = 0;
    if (priv_value == 2'd3 || satp_value[63:60] == 4'd0) begin
      if (va[63:44] != 0) return 0;
      pa = va[43:0];
      return 1;
    end
    page_walk(satp_value, va[47:12], ppn, level, perm, pf, af);
    if (pf || af || !perm[2]) return 0;
    offset_mask = (44'd1 << (12 + 9 * level)) - 44'd1;
    pa = (44'({ppn, 12'd0}) & ~offset_mask) | (va[43:0] & offset_mask);
    return 1;
  endfunction

  // Instruction classes
  function automatic bit is_rvc(bit [31:0] insn);
    return insn[1:0] != 2'b11;
  endfunction

  function automatic bit is_direct_jump(bit [31:0] insn);
    if (is_rvc(insn)) return insn[1:0] == 2'b01 && insn[15:13] == 3'b101;
    return insn[6:0] == 7'h6f;
  endfunction

  function automatic bit [63:0] cond_target(bit [63:0] pc, bit [31:0] insn);
    bit [63:0] offset;
    if (is_rvc(insn)) offset = {{56{insn[12]}}, insn[6:5], insn[2], insn[11:10], insn[4:3], 1'b0};
    else offset = {{52{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
    return pc + offset;
  endfunction

  function automatic bit [2:0] step_kind(bit [31:0] insn);
    bit [2:0] funct3;
    if (is_rvc(insn)) return STEP_PLAIN;
    funct3 = insn[14:12];
    if (insn == 32'h3020_0073 || insn == 32'h1020_0073) return STEP_XRET;
    if ((insn & 32'h0000_707f) == 32'h0000_100f) return STEP_FENCEI;
    if ((insn & 32'hfe00_7fff) == 32'h1200_0073) return STEP_SFENCE;
    if (insn[6:0] == 7'h73 && funct3 != 0 && funct3 != 3'd4 && insn[31:20] == 12'h180) begin
      if (funct3 == 3'd1 || funct3 == 3'd5 || insn[19:15] != 0) return STEP_SATP;
    end
    return STEP_PLAIN;
  endfunction

  // Knobs
  function automatic void read_cfg(string path);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      string name;
      bit [63:0] a, b;
      int count;
      if (line.len() == 0 || line[0] == "\n" || line[0] == "#") continue;
      count = $sscanf(line, "%s", name);
      if (count < 1) continue;
      case (name)
        "backpressure": void'($sscanf(line, "%s %d", name, knob_backpressure));
        "arready": void'($sscanf(line, "%s %d", name, knob_arready));
        "walk_ready": void'($sscanf(line, "%s %d", name, knob_walk_ready));
        "max_cycles": void'($sscanf(line, "%s %d", name, knob_max_cycles));
        "watchdog": void'($sscanf(line, "%s %d", name, knob_watchdog));
        "probe_on_store": void'($sscanf(line, "%s %d", name, knob_probe_on_store));
        "probe_rate": void'($sscanf(line, "%s %d", name, knob_probe_rate));
        "probe_ahead":
        void'($sscanf(line, "%s %d %d", name, knob_probe_ahead_rate, knob_probe_ahead_bytes));
        "reset_at": void'($sscanf(line, "%s %d", name, knob_reset_at));
        "reset_redirect": void'($sscanf(line, "%s %d", name, knob_reset_redirect));
        "uoc_enable": void'($sscanf(line, "%s %d", name, knob_uoc_enable));
        "min_rate": void'($sscanf(line, "%s %f", name, knob_min_rate));
        "axi_delay": void'($sscanf(line, "%s %d %d", name, knob_axi_min, knob_axi_max));
        "walk_delay": void'($sscanf(line, "%s %d %d", name, knob_walk_min, knob_walk_max));
        "pmp": begin
          // pmp INDEX CFG BASE SIZE: NAPOT over SIZE bytes at BASE (SIZE 0 is
          // all memory), else pmpaddr = BASE >> 2
          bit [63:0] size;
          int index;
          bit [7:0] cfg;
          if ($sscanf(line, "%s %d %h %h %h", name, index, cfg, a, size) != 5 || index > 15)
            $fatal(1, "pmp needs an index, a cfg byte, a base and a size");
          knob_pmp = 1;
          knob_pmp_cfg[index] = cfg;
          if (cfg[4:3] != 2'd3) knob_pmp_addr[index] = a >> 2;
          else if (size == 0) knob_pmp_addr[index] = 64'h3ff_ffff_ffff;
          else knob_pmp_addr[index] = (a | ((size >> 1) - 1)) >> 2;
        end
        "commit_stall": void'($sscanf(line, "%s %d %d", name, knob_stall_min, knob_stall_max));
        "wake_share": begin
          if ($sscanf(line, "%s %d %d", name, knob_wake_share, knob_wake_min) != 3)
            $fatal(1, "wake_share needs a percentage and a minimum count");
        end
        "first_source": begin
          source_rule_t rule;
          string source;
          int skip, min_count;
          if ($sscanf(
                  line, "%s %h %s %d %d", name, a, source, skip, min_count
              ) != 5 || (source != "uoc" && source != "dec"))
            $fatal(1, "first_source needs a PC, uoc or dec, a skip count and a minimum count");
          rule.pc = a;
          rule.from_uoc = (source == "uoc");
          rule.skip = skip;
          rule.min_count = min_count;
          knob_first_source.push_back(rule);
        end
        "reset_source": begin
          string source;
          void'($sscanf(line, "%s %s", name, source));
          if (source != "uoc" && source != "dec") $fatal(1, "reset_source needs uoc or dec");
          knob_reset_source = int'(source == "uoc");
        end
        "wake_redirects": void'($sscanf(line, "%s %d", name, knob_wake_redirects));
        "covered_min": void'($sscanf(line, "%s %d", name, knob_covered_min));
        "replay_delay": begin
          if ($sscanf(line, "%s %d %d", name, knob_replay_min, knob_replay_max) != 3 || knob_replay_min < 1 ||
              knob_replay_max < knob_replay_min)
            $fatal(1, "replay_delay needs a minimum of at least 1 and a maximum");
        end
        "reset_on_flush": void'($sscanf(line, "%s %d", name, knob_reset_on_flush));
        "probe_at_reset": void'($sscanf(line, "%s %d", name, knob_probe_at_reset));
        "override_redirects": void'($sscanf(line, "%s %d", name, knob_override_redirects));
        "reg_write": begin
          reg_write_t write;
          if ($sscanf(line, "%s %h %d", name, a, b) != 3) $fatal(1, "reg_write needs an address and a value");
          write.addr = a[11:0];
          write.data = b;
          knob_reg_writes.push_back(write);
        end
        "count_from": begin
          if ($sscanf(line, "%s %h", name, a) != 2) $fatal(1, "count_from needs a PC");
          if ($sscanf(line, "%s %h %d", name, a, count) == 3) knob_count_visits = count;
          knob_count_from = 1;
          knob_count_pc   = a;
        end
        "count_max", "count_min": begin
          count_rule_t rule;
          string counter;
          longint limit;
          if ($sscanf(line, "%s %s %d", name, counter, limit) != 3 || counter_index(counter) < 0)
            $fatal(1, "%s needs a counter name and a limit", name);
          rule.counter = counter_index(counter);
          rule.is_max  = (name == "count_max");
          rule.limit   = limit;
          knob_count_rules.push_back(rule);
        end
        "redirect_range": begin
          if ($sscanf(line, "%s %h %h", name, a, b) != 3 || b <= a)
            $fatal(1, "redirect_range needs a start and an end PC");
          knob_range = 1;
          knob_range_start = a;
          knob_range_end = b;
        end
        "range_max": begin
          range_rule_t rule;
          string cause;
          longint limit;
          if ($sscanf(line, "%s %s %d", name, cause, limit) != 3 || cause_index(cause) < 0)
            $fatal(1, "range_max needs a redirect cause and a limit");
          rule.cause = 3'(cause_index(cause));
          rule.limit = limit;
          knob_range_rules.push_back(rule);
        end
        "uoc_toggle": begin
          if ($sscanf(
                  line,
                  "%s %d %d %d %d",
                  name,
                  knob_toggle_min,
                  knob_toggle_max,
                  knob_toggle_redirect_pct,
                  knob_toggle_redirect_min
              ) != 5 || knob_toggle_min < 1 || knob_toggle_max < knob_toggle_min)
            $fatal(1, "uoc_toggle needs a cycle range, a redirect share and a minimum count");
          knob_toggle = 1;
        end
        "rresp_error": begin
          rresp_rule_t rule;
          string beats, resp, beats_field, resp_field;
          beats = "both";
          resp = "slverr";
          // Each form is read on its own, because a scan that runs out of
          // input returns -1 in one simulator and the count so far in another
          if ($sscanf(line, "%s %h", name, a) != 2) $fatal(1, "rresp_error needs a line PA");
          if ($sscanf(line, "%s %h %s %s", name, a, beats_field, resp_field) == 4) begin
            beats = beats_field;
            resp  = resp_field;
          end else if ($sscanf(line, "%s %h %s", name, a, beats_field) == 3) begin
            beats = beats_field;
          end
          rule.line_pa = a[43:6];
          rule.by_order = (beats == "first" || beats == "second");
          case (beats)
            "both": rule.beats = 2'b11;
            "low", "first": rule.beats = 2'b01;
            "high", "second": rule.beats = 2'b10;
            default: $fatal(1, "rresp_error beats must be both, low, high, first or second");
          endcase
          case (resp)
            "slverr": rule.resp = `BR_AXI_RESP_SLVERR;
            "decerr": rule.resp = `BR_AXI_RESP_DECERR;
            default: $fatal(1, "rresp_error response must be slverr or decerr");
          endcase
          knob_rresp_rules.push_back(rule);
        end
        "measure_loop": begin
          if ($sscanf(line, "%s %h %h", name, a, b) != 3)
            $fatal(1, "measure_loop needs a start and an end PC");
          if ($sscanf(line, "%s %h %h %d", name, a, b, count) == 4) knob_loop_skip = count;
          knob_measure = 1;
          knob_loop_start = a;
          knob_loop_end = b;
        end
        default: $fatal(1, "unknown knob '%s' in %s", name, path);
      endcase
    end
    $fclose(fd);
    if (knob_axi_min < 1 || knob_axi_max < knob_axi_min)
      $fatal(1, "axi_delay %0d %0d is not a range", knob_axi_min, knob_axi_max);
    if (knob_walk_min < 1 || knob_walk_max < knob_walk_min)
      $fatal(1, "walk_delay %0d %0d is not a range", knob_walk_min, knob_walk_max);
    if (knob_stall_min < 0 || knob_stall_max > 127 || knob_stall_max < knob_stall_min)
      $fatal(1, "commit_stall %0d %0d is not a range within 0 to 127", knob_stall_min, knob_stall_max);
    if (knob_count_rules.size() > 0 && !knob_count_from) $fatal(1, "count_max and count_min need count_from");
    if (knob_range_rules.size() > 0 && !knob_range) $fatal(1, "range_max needs redirect_range");
  endfunction

  function automatic void read_mem(string path);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      bit [63:0] pa, data;
      if ($sscanf(line, "%h %h", pa, data) != 2) continue;
      if (pa[2:0] != 0 || pa[63:44] != 0) $fatal(1, "%s: bad address %h", path, pa);
      mem_init[pa[43:3]] = data;
    end
    $fclose(fd);
    mem = mem_init;
    foreach (mem_init[key]) begin
      bit [37:0] line_pa;
      line_pa = key[40:3];
      if (code_lines.size() == 0 || code_lines[$] != line_pa) code_lines.push_back(line_pa);
    end
  endfunction

  function automatic void read_exp(string path);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      bit [63:0] pc, uop;
      if ($sscanf(line, "%h %h", pc, uop) != 2) continue;
      exp_pc.push_back(pc);
      exp_uop.push_back(uop & 64'h0fff_ffff_ffff_ffff);
    end
    $fclose(fd);
    if (exp_pc.size() == 0) $fatal(1, "%s holds no micro-op", path);
  endfunction

  // Trace records are joined with the exp.txt groups: every I or X line
  // takes one group, except the second instruction of a fused pair.
  function automatic void read_trace(string path);
    int fd;
    string line;
    int position;
    bit pending_b;
    bit [1:0] run_priv;
    bit [63:0] run_satp;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    position  = 0;
    pending_b = 0;
    run_priv  = 2'd3;
    run_satp  = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      bit [63:0] pc, insn, next_pc, satp_value, tval, cause, pa, data;
      int len, priv_value, brtype, size;
      step_t step;
      if (line.len() < 2) continue;
      if (line[0] == "W") begin
        store_t store;
        if ($sscanf(line, "W %h %d %h", pa, size, data) != 3) $fatal(1, "%s: bad line %s", path, line);
        if (steps.size() == 0) $fatal(1, "%s: store before any instruction", path);
        store.pa   = pa[43:0];
        store.size = 4'(size);
        store.data = data;
        stores.push_back(store);
        steps[$].store_count++;
        continue;
      end
      if (line[0] == "V") begin
        bit [63:0] va_valid, va, asid_valid, asid;
        if ($sscanf(line, "V %h %h %h %h", va_valid, va, asid_valid, asid) != 4)
          $fatal(1, "%s: bad line %s", path, line);
        if (steps.size() == 0 || steps[$].kind != STEP_SFENCE)
          $fatal(1, "%s: sfence.vma operands without an sfence.vma", path);
        steps[$].sf_va_valid = va_valid[0];
        steps[$].sf_va = va[47:0];
        steps[$].sf_asid_valid = asid_valid[0];
        steps[$].sf_asid = asid[15:0];
        continue;
      end
      if (line[0] == "I") begin
        if ($sscanf(
                line, "I %h %h %d %d %h %d %h", pc, insn, len, priv_value, satp_value, brtype, next_pc
            ) != 7)
          $fatal(1, "%s: bad line %s", path, line);
        run_priv = 2'(priv_value);
        run_satp = satp_value;
        if (steps.size() > 0) begin
          steps[$].next_priv = run_priv;
          steps[$].next_satp = run_satp;
        end
        if (pending_b) begin
          // second half of a fused pair
          pending_b = 0;
          if (pc != steps[$].pc + 64'(steps[$].len)) $fatal(1, "%s: fused pair broken at %h", path, pc);
          steps[$].insn_b = insn[31:0];
          steps[$].len += 8'(len);
          steps[$].brtype = 3'(brtype);
          steps[$].next_pc = next_pc;
          steps[$].branch_target = next_pc;
          continue;
        end
        step = '0;
        step.pc = pc;
        step.insn = insn[31:0];
        step.len = 8'(len);
        step.brtype = 3'(brtype);
        step.rvc = (len == 2);
        step.priv = run_priv;
        step.satp = run_satp;
        step.next_priv = run_priv;
        step.next_satp = run_satp;
        step.next_pc = next_pc;
        step.kind = step_kind(insn[31:0]);
        if (brtype == 1 && next_pc == pc + 64'(len)) step.branch_target = cond_target(pc, insn[31:0]);
        else step.branch_target = next_pc;
      end else if (line[0] == "X") begin
        if ($sscanf(line, "X %h %h %h %h %d %h", pc, cause, tval, next_pc, priv_value, satp_value) != 6)
          $fatal(1, "%s: bad line %s", path, line);
        if (pending_b) $fatal(1, "%s: trap inside a fused pair at %h", path, pc);
        if (steps.size() > 0) begin
          steps[$].next_priv = run_priv;
          steps[$].next_satp = run_satp;
        end
        step = '0;
        step.pc = pc;
        step.kind = STEP_TRAP;
        step.priv = run_priv;
        step.satp = run_satp;
        step.next_priv = 2'(priv_value);
        step.next_satp = satp_value;
        step.next_pc = next_pc;
        run_priv = 2'(priv_value);
        run_satp = satp_value;
      end else begin
        $fatal(1, "%s: bad line %s", path, line);
      end

      // Attach the exp.txt group
      if (position >= exp_pc.size()) $fatal(1, "exp.txt ends before the trace at %h", pc);
      // A trap at a target that failed its range or sign check keeps all 64
      // bits in the trace, while exp.txt holds the delivered 48
      if (exp_pc[position][47:0] != pc[47:0])
        $fatal(1, "exp.txt micro-op %0d at %h, trace expects %h", position, exp_pc[position], pc);
      step.uop_first = position;
      while (1) begin
        if (position >= exp_pc.size() || exp_pc[position][47:0] != pc[47:0])
          $fatal(1, "exp.txt group at %h has no last micro-op", pc);
        position++;
        step.uop_count++;
        if (exp_uop[position-1][58]) break;
      end
      step.rvc = exp_uop[step.uop_first][59];
      if (exp_uop[step.uop_first][57:56] == 2'd2) begin
        step.fused = 1;
        pending_b  = 1;
      end
      step.store_first = stores.size();
      steps.push_back(step);
    end
    $fclose(fd);
    if (pending_b) $fatal(1, "%s ends inside a fused pair", path);
    if (position != exp_pc.size())
      $fatal(1, "exp.txt has %0d micro-ops, the trace accounts for %0d", exp_pc.size(), position);
  endfunction

  function automatic void load_program();
    int last;
    if (!$value$plusargs("testdir=%s", testdir)) $fatal(1, "+testdir=<program folder> is missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    last = testdir.len() - 1;
    while (last > 0 && testdir[last] == "/") last--;
    prog = testdir.substr(0, last);
    for (int i = 0; i < last; i++) if (testdir[i] == "/") prog = testdir.substr(i + 1, last);
    void'($value$plusargs("prog=%s", prog));
    read_cfg({testdir, "/cfg.txt"});
    read_mem({testdir, "/mem.hex"});
    read_exp({testdir, "/exp.txt"});
    read_trace({testdir, "/trace.txt"});
    if (knob_reset_redirect < 0) knob_reset_redirect = seed % 2;
  endfunction

endpackage
