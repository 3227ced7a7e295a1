// Unit testbench for the micro-op cache
`include "br_defs.vh"

module tb_uoc;

  localparam int SETS = `BR_UOC_SETS;
  localparam int WAYS = `BR_UOC_WAYS;
  localparam int LANES = `BR_DEC_WIDTH;
  localparam int UOPS = `BR_UOC_UOPS;
  localparam int CYCLE_LIMIT = 400000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Design ports
  logic [`BR_PRIV_W-1:0] priv = `BR_PRIV_U;
  logic enable = 1'b1;
  logic ul_valid = 1'b0;
  logic [`BR_VA_W-1:0] ul_pc = '0;
  logic ul_ready;
  logic ul_hit;
  logic [`BR_UOC_VB_W-1:0] ul_vb;
  logic ud_valid;
  logic [`BR_VA_W-1:0] ud_pc;
  logic [`BR_UOC_COUNT_W-1:0] ud_count;
  logic [UOPS*64-1:0] ud_uop;
  logic ud_ready = 1'b0;
  logic ud_flush = 1'b0;
  logic pp0_valid = 1'b0;
  logic [`BR_VA_W-1:0] pp0_pc = '0;
  logic pp0_hit;
  logic [`BR_UOC_VB_W-1:0] pp0_vb;
  logic pp1_valid = 1'b0;
  logic [`BR_VA_W-1:0] pp1_pc = '0;
  logic pp1_hit;
  logic [`BR_UOC_VB_W-1:0] pp1_vb;
  logic [LANES-1:0] fbo_valid = '0;
  logic [LANES*64-1:0] fbo_uop = '0;
  logic [LANES*48-1:0] fbo_pc = '0;
  logic [LANES-1:0] fbo_taken = '0;
  logic [LANES-1:0] fbo_entry = '0;
  logic [LANES-1:0] fbo_cacheable = '0;
  logic nocache_all;
  logic inv_valid = 1'b0;
  logic [`BR_LADDR_W-1:0] inv_pa = '0;
  logic inv_done = 1'b0;
  logic flush_all = 1'b0;
  logic prio_valid = 1'b0;
  logic prio_ready;
  logic [`BR_WADDR_W-1:0] prio_win = '0;
  logic [3:0] prio_windows = '0;
  logic [6:0] prio_cost = '0;
  logic [2:0] prio_cap = `BR_UOC_PRIO_CAP_RST;
  logic [15:0] half_life = `BR_UOC_HALF_LIFE_RST;
  logic cnt_lookups;
  logic cnt_hits;
  logic [3:0] cnt_fill_lines;
  logic [1:0] cnt_fill_full;
  logic [1:0] cnt_fill_flushed;

  br_uoc dut (
      .clk          (clk),
      .rst          (rst),
      .priv         (priv),
      .enable       (enable),
      .ul_valid     (ul_valid),
      .ul_pc        (ul_pc),
      .ul_ready     (ul_ready),
      .ul_hit       (ul_hit),
      .ul_vb        (ul_vb),
      .ud_valid     (ud_valid),
      .ud_pc        (ud_pc),
      .ud_count     (ud_count),
      .ud_uop       (ud_uop),
      .ud_ready     (ud_ready),
      .ud_flush     (ud_flush),
      .pp0_valid    (pp0_valid),
      .pp0_pc       (pp0_pc),
      .pp0_hit      (pp0_hit),
      .pp0_vb       (pp0_vb),
      .pp1_valid    (pp1_valid),
      .pp1_pc       (pp1_pc),
      .pp1_hit      (pp1_hit),
      .pp1_vb       (pp1_vb),
      .fbo_valid    (fbo_valid),
      .fbo_uop      (fbo_uop),
      .fbo_pc       (fbo_pc),
      .fbo_taken    (fbo_taken),
      .fbo_entry    (fbo_entry),
      .fbo_cacheable(fbo_cacheable),
      .nocache_all  (nocache_all),
      .inv_valid    (inv_valid),
      .inv_line     (inv_pa[`BR_UOC_SET_W-2:0]),
      .inv_done     (inv_done),
      .flush_all    (flush_all),
      .prio_valid   (prio_valid),
      .prio_ready   (prio_ready),
      .prio_win     (prio_win),
      .prio_windows (prio_windows),
      .prio_cost    (prio_cost),
      .prio_cap     (prio_cap),
      .half_life    (half_life),
      .cnt_lookups     (cnt_lookups),
      .cnt_hits        (cnt_hits),
      .cnt_fill_lines  (cnt_fill_lines),
      .cnt_fill_full   (cnt_fill_full),
      .cnt_fill_flushed(cnt_fill_flushed)
  );

  // Results
  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int lookups = 0;
  int hits = 0;
  int lines_out = 0;
  int fills = 0;
  int fills_dropped = 0;
  int fill_meets_lookup = 0;
  int fills_in_lookup_set = 0;
  int fills_full = 0;
  int fills_back_to_back = 0;
  int last_fill_cycle = -10;
  int victim_lookups = 0;
  int probe_flushes = 0;
  int full_flushes = 0;
  int promotions = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Model of tags, data and replacement
  // -------------------------------------------------------------------------
  bit m_valid[SETS][WAYS];
  logic [47:0] m_entry[SETS][WAYS];
  logic [1:0] m_priv[SETS][WAYS];
  int m_rrip[SETS][WAYS];
  int m_vb[SETS][WAYS];
  int m_cost[SETS][WAYS];
  logic [63:0] m_data[SETS][WAYS][UOPS];
  int m_access[SETS];

  function automatic int set_of(input logic [47:0] pc);
    return int'(pc[9:5]);
  endfunction

  // Way that holds a line entered at pc, or -1
  function automatic int m_find(input logic [47:0] pc, input logic [1:0] at_priv);
    int s = set_of(pc);
    for (int w = 0; w < WAYS; w++) begin
      if (m_valid[s][w] && (m_entry[s][w][47:1] == pc[47:1]) && (m_priv[s][w] == at_priv)) return w;
    end
    return -1;
  endfunction

  // Sets cleared by a probe of a PA line
  function automatic bit probe_hits_set(input logic [37:0] pa, input int s);
    int line = int'(pa[3:0]);
    return ((s >> 1) == line) || (((s >> 1) == ((line + 15) % 16)) && (s % 2 == 1));
  endfunction

  // Expected U3 lines: PC, micro-ops and the cycle the hit was taken
  typedef struct {
    logic [47:0] pc;
    logic [63:0] uop[UOPS];
    int count;
    int taken_cycle;
  } line_t;
  line_t u3_queue[$];

  // Hits taken one cycle earlier read the macro in this cycle
  bit m_read_now = 1'b0;

  // -------------------------------------------------------------------------
  // Model of the fill builder and the fill buffer
  // -------------------------------------------------------------------------
  typedef struct {
    logic [47:0] entry;
    logic [1:0] priv;
    int vb;
    logic [63:0] uop[UOPS];
  } fill_t;

  fill_t m_buffer[$];

  // Beat captured at the end of the last cycle
  typedef struct {
    bit valid[LANES];
    logic [63:0] uop[LANES];
    logic [47:0] pc[LANES];
    bit taken[LANES];
    bit entry[LANES];
    bit cacheable[LANES];
    bit poison;
  } beat_t;
  beat_t m_beat;

  bit b_open = 0;
  logic [47:0] b_entry;
  logic [1:0] b_priv;
  int b_count;
  logic [63:0] b_uop[UOPS];
  bit b_bad;
  int b_end;
  bit b_chain = 0;
  bit p_known = 0;
  logic [47:0] p_pc;
  bit p_rvc;
  bit p_fused;
  bit p_brvc;
  logic [31:0] p_insn;
  bit p_single;
  int m_probe_count = 0;

  function automatic bit is_head(input logic [31:0] insn);
    if (insn[11:7] == 5'd0) return 0;
    if (insn[6:0] == 7'b0110111 || insn[6:0] == 7'b0010111) return 1;
    return (insn[6:0] == 7'b0010011) && (insn[14:12] == 3'b001) && (insn[31:20] == 12'h020);
  endfunction

  // The fusion table of the interface, for a head A and the next instruction B
  function automatic bit fuses(input logic [31:0] a, input logic [31:0] b);
    logic [4:0] rd = a[11:7];
    bit same = (b[11:7] == rd) && (b[19:15] == rd);
    bit addi = (b[6:0] == 7'b0010011) && (b[14:12] == 3'b000);
    bit addiw = (b[6:0] == 7'b0011011) && (b[14:12] == 3'b000);
    bit jalr = (b[6:0] == 7'b1100111) && (b[14:12] == 3'b000);
    bit srli = (b[6:0] == 7'b0010011) && (b[14:12] == 3'b101) && (b[31:20] == 12'h020);
    if (!is_head(a)) return 0;
    case (a[6:0])
      7'b0110111: return (addi || addiw) && same;
      7'b0010111:
      return (addi && same) || (jalr && (b[19:15] == rd) && ((b[11:7] == rd) || (b[11:7] == 0)));
      default: return srli && same;
    endcase
  endfunction

  fill_t closed[$];
  int closes_in_beat;

  function automatic void finish(input bit good, input int vb);
    fill_t line;
    if (closes_in_beat < 2) begin
      if (good) begin
        line.entry = b_entry;
        line.priv = b_priv;
        line.vb = vb;
        for (int j = 0; j < UOPS; j++) line.uop[j] = (j < b_count) ? b_uop[j] : 64'd0;
        closed.push_back(line);
      end
      closes_in_beat++;
    end
    b_open = 0;
  endfunction

  // One beat, instruction by instruction
  function automatic void build(input beat_t beat, input logic [1:0] now_priv);
    int lane = 0;
    closed.delete();
    closes_in_beat = 0;
    if (b_open && (b_priv != now_priv)) b_bad = 1;
    while (lane < LANES) begin
      logic [63:0] u;
      int parts;
      bit first;
      bit contiguous;
      bit split;
      bit fused;
      int length;
      bit taken;
      bit ok;
      int off;
      int pc_step;
      if (!beat.valid[lane]) begin
        lane++;
        continue;
      end
      u = beat.uop[lane];
      first = !((u[57:56] == `BR_KIND_CRACK) && (u[55:54] != 0));
      if (!first) begin
        lane++;
        continue;
      end
      if (u[58]) parts = 1;
      else if (lane + 1 < LANES && beat.valid[lane+1] && beat.uop[lane+1][58]) parts = 2;
      else parts = 0;
      fused = (u[57:56] == `BR_KIND_FUSED);
      length = (u[59] ? 1 : 2) + (!fused ? 0 : u[35] ? 1 : 2);
      taken = (parts == 2) ? beat.taken[lane+1] : beat.taken[lane];
      ok = beat.cacheable[lane] && (parts != 2 || beat.cacheable[lane+1]);

      // Continuity with the instruction before
      pc_step = int'(beat.pc[lane] - p_pc);
      if (!p_known) contiguous = 0;
      else contiguous = (pc_step == 2 * ((p_rvc ? 1 : 2) + (!p_fused ? 0 : p_brvc ? 1 : 2)));
      split = contiguous && !p_fused && p_single && (beat.pc[lane][47:5] == p_pc[47:5]) &&
          !(!u[59] && beat.pc[lane][4:1] == 4'hf) && (u[57:56] == `BR_KIND_SINGLE || u[57:56] == `BR_KIND_CRACK) &&
          fuses(p_insn, u[31:0]);
      b_chain = b_chain && contiguous;

      off = int'(beat.pc[lane][6:1] - b_entry[6:1]) & 63;
      if (b_open && (beat.entry[lane] || !contiguous || parts == 0))
        finish(!b_bad && !split, b_end);
      else if (b_open && (off >= 16 || b_count + parts > 8)) finish(!b_bad && !split, off);

      if (!b_open && parts != 0 && (beat.entry[lane] || b_chain)) begin
        b_open = 1;
        b_entry = beat.pc[lane];
        b_priv = now_priv;
        b_count = 0;
        b_bad = 0;
        off = 0;
      end

      if (b_open) begin
        for (int p = 0; p < parts; p++) begin
          b_uop[b_count] = {off[3:0], beat.uop[lane+p][59:0]};
          b_count++;
        end
        b_bad = b_bad || !ok || beat.poison || (split && !beat.entry[lane]);
        b_end = off + length;
        b_chain = 1;
        if (taken) begin
          finish(!b_bad, b_end);
          b_chain = 0;
        end else if (!fused && !is_head_single(u) && (b_count == 8 || b_end >= 16)) begin
          finish(!b_bad, b_end);
        end
      end else begin
        b_chain = 0;
      end

      p_known = (parts != 0);
      p_pc = beat.pc[lane];
      p_rvc = u[59];
      p_fused = fused;
      p_brvc = u[35];
      p_insn = u[31:0];
      p_single = (u[57:56] == `BR_KIND_SINGLE);
      lane += (parts == 0) ? 1 : parts;
    end
  endfunction

  function automatic bit is_head_single(input logic [63:0] u);
    return (u[57:56] == `BR_KIND_SINGLE) && is_head(u[31:0]);
  endfunction

  // -------------------------------------------------------------------------
  // Model step at every clock edge: checks on the outputs, then the update
  // -------------------------------------------------------------------------
  logic [1:0] seen_inv_count;
  bit m_prio_busy = 0;
  logic [42:0] m_prio_win;
  int m_prio_left;
  int m_prio_cost;
  beat_t pending_beat;
  bit pending_any = 0;
  int m_new_cost[SETS][WAYS];

  function automatic int rrip_victim(input int s, input int skip_way, output int best_score);
    int best = -1;
    best_score = -1;
    for (int w = 0; w < WAYS; w++) begin
      int score;
      if (w == skip_way) continue;
      if (m_valid[s][w] && m_cost[s][w] != 0) continue;
      score = m_valid[s][w] ? m_rrip[s][w] : 4;
      if (score > best_score) begin
        best = w;
        best_score = score;
      end
    end
    return best;
  endfunction

  // Model state that follows the design's registered decisions
  bit m_prep_ok = 0;
  bit m_prep_drop;
  bit m_age_valid = 0;
  bit m_pq0_valid = 0;
  int m_pq0_set;
  int m_pq0_way;
  bit m_pq1_valid = 0;
  int m_pq1_set;
  int m_pq1_way;
  int m_age_set;
  logic [47:0] m_killed_entry;
  int m_killed_cycle = -10;
  int m_prep_first;
  int m_prep_first_score;
  bit m_hq_valid = 0;
  int m_hq_set;
  int m_hq_way;
  bit m_aq_valid = 0;
  int m_aq_set;
  bit m_prio_decide = 0;
  bit m_rst_last = 0;
  bit m_prio_match[WAYS];
  bit m_prio_valid[WAYS];
  int m_prio_costs[WAYS];
  fill_t gathered[$];
  bit m_lookup_event;
  bit m_nocache;
  bit m_hit_event;

  always @(posedge clk) begin
    int ul_way;
    int p0_way;
    int p1_way;
    bit hit_take;
    bit flush_set[SETS];
    bit probe_any;
    bit do_fill;
    bit fill_drop;
    int fill_set;
    int fill_way;
    int fill_score;
    int arrived;
    bit age_set;
    bit seen[SETS][WAYS];
    bit next_prep_ok;
    bit next_prep_drop;
    bit choose;
    int target;
    int kill_way;
    int kill_set;
    int next_first;
    int next_first_score;
    bit next_match[WAYS];
    bit next_valid[WAYS];
    int next_costs[WAYS];
    bit next_decide;
    cycle++;

    for (int s = 0; s < SETS; s++) begin
      flush_set[s] = !rst && (flush_all || (inv_valid && probe_hits_set(inv_pa, s)));
    end
    probe_any = !rst && (flush_all || inv_valid);

    if (rst) begin
      check(!ul_ready, "no lookup taken in reset");
      // ud_valid and prio_ready come from flops, which the reset loads at
      // its first edge
      if (m_rst_last)
        check(!ud_valid && prio_ready, "U3 and prioritization idle after the first reset cycle");
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) m_valid[s][w] = 0;
        m_access[s] = 0;
      end
      u3_queue.delete();
      m_buffer.delete();
      gathered.delete();
      b_open = 0;
      b_chain = 0;
      p_known = 0;
      pending_any = 0;
      m_prio_busy = 0;
      m_prio_decide = 0;
      m_probe_count = 0;
      m_read_now = 0;
      m_prep_ok = 0;
      m_age_valid = 0;
      m_pq0_valid = 0;
      m_pq1_valid = 0;
      m_hq_valid = 0;
      m_aq_valid = 0;
      m_lookup_event = 0;
      m_hit_event = 0;
      m_nocache = 0;
    end else begin
      // Tag state left by the last edge
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          automatic int line = s * WAYS + w;
          if (dut.valid_reg[line] != m_valid[s][w])
            check(0, $sformatf("valid of set %0d way %0d", s, w));
          else if (m_valid[s][w] && (int'(dut.cost_reg[7*line+:7]) != m_cost[s][w] ||
                                     int'(dut.rrip_reg[2*line+:2]) != m_rrip[s][w]))
            check(0, $sformatf(
                  "cost or RRIP of set %0d way %0d: %0d %0d, model %0d %0d",
                  s,
                  w,
                  dut.cost_reg[7*line+:7],
                  dut.rrip_reg[2*line+:2],
                  m_cost[s][w],
                  m_rrip[s][w]
                  ));
        end
      end

      // U1 and the probe ports against the model tags
      ul_way = m_find(ul_pc, priv);
      if (ul_way >= 0 && flush_set[set_of(ul_pc)]) ul_way = -1;
      if (ul_valid) begin
        check(ul_hit == (ul_way >= 0), $sformatf("ul_hit at %h", ul_pc));
        if (ul_way >= 0)
          check(ul_vb == m_vb[set_of(ul_pc)][ul_way], $sformatf("ul_vb at %h", ul_pc));
      end
      p0_way = m_find(pp0_pc, priv);
      if (p0_way >= 0 && flush_set[set_of(pp0_pc)]) p0_way = -1;
      p1_way = m_find(pp1_pc, priv);
      if (p1_way >= 0 && flush_set[set_of(pp1_pc)]) p1_way = -1;
      if (pp0_valid) begin
        check(pp0_hit == (p0_way >= 0), $sformatf("pp0_hit at %h", pp0_pc));
        if (p0_way >= 0) check(pp0_vb == m_vb[set_of(pp0_pc)][p0_way], "pp0_vb");
      end
      if (pp1_valid) begin
        check(pp1_hit == (p1_way >= 0), $sformatf("pp1_hit at %h", pp1_pc));
        if (p1_way >= 0) check(pp1_vb == m_vb[set_of(pp1_pc)][p1_way], "pp1_vb");
      end
      hit_take = ul_valid && ul_ready && (ul_way >= 0);
      // Counter events come from registers, a cycle after the lookup
      check(cnt_lookups == m_lookup_event, "lookup counter");
      check(cnt_hits == m_hit_event, "hit counter");
      m_lookup_event = ul_valid && ul_ready;
      m_hit_event = hit_take;
      // br_dec is told from a flop, a cycle after the acknowledgement or flush
      check(nocache_all == m_nocache, "nocache_all");

      // U3 in order, each line from two cycles after its hit
      arrived = 0;
      foreach (u3_queue[i]) if (u3_queue[i].taken_cycle + 2 <= cycle) arrived++;
      check(ud_valid == (arrived != 0), "ud_valid offers the oldest arrived line");
      if (ud_valid && u3_queue.size() != 0) begin
        automatic bit same = (ud_pc == u3_queue[0].pc) && (ud_count == u3_queue[0].count);
        for (int j = 0; j < UOPS; j++) same = same && (ud_uop[64*j+:64] == u3_queue[0].uop[j]);
        check(same, $sformatf("U3 line at %h", u3_queue[0].pc));
        if (ud_ready) begin
          void'(u3_queue.pop_front());
          lines_out++;
        end
      end
      if (ud_flush) begin
        while (u3_queue.size() != 0 && u3_queue[0].taken_cycle < cycle) void'(u3_queue.pop_front());
      end

      // Fill head, with the victim prepared in the last cycle
      do_fill = 0;
      fill_drop = 0;
      fill_way = -1;
      fill_score = 0;
      fill_set = (m_buffer.size() != 0) ? set_of(m_buffer[0].entry) : 0;
      if (m_buffer.size() != 0 && m_prep_ok) begin
        fill_drop = m_prep_drop || (m_buffer[0].priv != priv);
        if (!fill_drop && enable && !probe_any && !m_read_now && m_prep_first >= 0) begin
          fill_way = m_prep_first;
          fill_score = m_prep_first_score;
          do_fill = 1;
          if (hit_take) fill_meets_lookup++;
          if (hit_take && set_of(ul_pc) == fill_set) fills_in_lookup_set++;
        end
      end
      if (ul_valid && cycle == m_killed_cycle + 1 && ul_pc == m_killed_entry) victim_lookups++;
      check(dut.fill_we == do_fill, "fill write when the macro is free");
      if (do_fill && dut.fill_we) begin
        automatic
        bit
        same = (dut.fh_pc == m_buffer[0].entry) && (dut.victim == fill_way[2:0]) &&
            (dut.fh_vb == m_buffer[0].vb);
        for (int j = 0; j < UOPS; j++) same = same && (dut.fh_uop[64*j+:64] == m_buffer[0].uop[j]);
        check(same, $sformatf("fill of %h into way %0d", m_buffer[0].entry, fill_way));
      end

      // Choices the design registers this cycle, from the state before the edge
      // A head keeps its victim until written or dropped. When the head
      // leaves, the entry behind it chooses in the same cycle, never taking
      // the head's way. A new choice invalidates the way it takes.
      target = -1;
      if (do_fill || fill_drop) begin
        if (m_buffer.size() >= 2 && enable && !probe_any) target = 1;
      end else if (m_buffer.size() != 0 && enable && !probe_any) begin
        target = 0;
      end
      next_prep_ok = (target >= 0);
      choose = (target == 1) || ((target == 0) && !(m_prep_ok && m_prep_first >= 0 && !m_prep_drop));
      kill_way = -1;
      kill_set = 0;
      next_prep_drop = m_prep_drop;
      next_first = m_prep_first;
      next_first_score = m_prep_first_score;
      if (choose) begin
        automatic fill_t t = m_buffer[target];
        kill_set = set_of(t.entry);
        next_prep_drop = (m_find(t.entry, t.priv) >= 0) || (t.priv != priv) ||
            ((target == 1) && (t.entry == m_buffer[0].entry) && (t.priv == m_buffer[0].priv));
        next_first = rrip_victim(kill_set, ((target == 1) && (kill_set == fill_set)) ?
                                 m_prep_first : -1, next_first_score);
        if (next_first >= 0 && !next_prep_drop) kill_way = next_first;
      end
      for (int w = 0; w < WAYS; w++) begin
        next_match[w] = (m_entry[m_prio_win[4:0]][w][47:10] == m_prio_win[42:5]);
        next_valid[w] = m_valid[m_prio_win[4:0]][w];
        next_costs[w] = m_cost[m_prio_win[4:0]][w];
      end
      next_decide = m_prio_busy && !m_prio_decide && !(do_fill && fill_set == int'(m_prio_win[4:0])) &&
          !(kill_way >= 0 && kill_set == int'(m_prio_win[4:0]));

      // Costs: a hit from the last cycle doubles, aging halves, the walk
      // raises and clears
      // Aging halves the costs one cycle after the count reaches the half-life
      age_set = 0;
      if (m_aq_valid) begin
        if (m_access[m_aq_set] + 1 >= half_life) begin
          age_set = 1;
          m_access[m_aq_set] = 0;
        end else begin
          m_access[m_aq_set]++;
        end
      end
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          automatic int c = m_cost[s][w];
          if (m_hq_valid && s == m_hq_set && w == m_hq_way) c = (c * 2 > 127) ? 127 : c * 2;
          if (m_age_valid && s == m_age_set) c = c / 2;
          m_new_cost[s][w] = c;
        end
      end
      if (m_prio_busy && m_prio_decide) begin
        automatic int ps = int'(m_prio_win[4:0]);
        automatic int total = 0;
        automatic int promote = -1;
        automatic int lowest = -1;
        for (int w = 0; w < WAYS; w++) begin
          automatic bit match = m_prio_valid[w] && m_prio_match[w];
          automatic bit is_prio = m_prio_valid[w] && (m_prio_costs[w] != 0);
          if (is_prio) total++;
          if (match && !is_prio && promote < 0) promote = w;
          if (is_prio && !match && m_prio_costs[w] < m_prio_cost && (lowest < 0 || m_prio_costs[w] < m_prio_costs[lowest]))
            lowest = w;
          if (match && is_prio && m_prio_costs[w] < m_prio_cost) m_new_cost[ps][w] = m_prio_cost;
        end
        if (promote >= 0 && m_prio_cost != 0 && (total < prio_cap || lowest >= 0)) begin
          m_new_cost[ps][promote] = m_prio_cost;
          if (total >= prio_cap) m_new_cost[ps][lowest] = 0;
          promotions++;
        end else begin
          m_prio_win = m_prio_win + 1;
          m_prio_left--;
          if (m_prio_left == 0) m_prio_busy = 0;
        end
      end
      m_prio_match  = next_match;
      m_prio_valid  = next_valid;
      m_prio_costs  = next_costs;
      m_prio_decide = next_decide;

      // RRIP: a fill, else a hit, else the fill's aging step
      for (int s = 0; s < SETS; s++) for (int w = 0; w < WAYS; w++) seen[s][w] = 0;
      if (m_hq_valid) seen[m_hq_set][m_hq_way] = 1;
      if (m_pq0_valid) seen[m_pq0_set][m_pq0_way] = 1;
      if (m_pq1_valid) seen[m_pq1_set][m_pq1_way] = 1;
      if (do_fill) begin
        automatic int step = (fill_score == 4) ? 0 : 3 - fill_score;
        for (int w = 0; w < WAYS; w++) begin
          if (!seen[fill_set][w] && m_cost[fill_set][w] == 0)
            m_rrip[fill_set][w] = (m_rrip[fill_set][w] + step > 3) ? 3 : m_rrip[fill_set][w] + step;
        end
      end
      for (int s = 0; s < SETS; s++)
      for (int w = 0; w < WAYS; w++) if (seen[s][w]) m_rrip[s][w] = 0;

      // Flushes, then the fill
      for (int s = 0; s < SETS; s++) begin
        if (flush_set[s]) begin
          for (int w = 0; w < WAYS; w++) begin
            m_valid[s][w] = 0;
            m_new_cost[s][w] = 0;
          end
        end
      end
      if (kill_way >= 0) begin
        m_killed_entry = m_entry[kill_set][kill_way];
        m_killed_cycle = m_valid[kill_set][kill_way] ? cycle : -10;
        m_valid[kill_set][kill_way] = 0;
      end
      if (flush_all) full_flushes++;
      if (inv_valid) probe_flushes++;
      if (do_fill) begin
        m_valid[fill_set][fill_way] = 1;
        m_entry[fill_set][fill_way] = m_buffer[0].entry;
        m_priv[fill_set][fill_way] = m_buffer[0].priv;
        m_vb[fill_set][fill_way] = m_buffer[0].vb;
        m_rrip[fill_set][fill_way] = 2;
        m_new_cost[fill_set][fill_way] = 0;
        for (int j = 0; j < UOPS; j++) m_data[fill_set][fill_way][j] = m_buffer[0].uop[j];
        fills++;
        if (last_fill_cycle == cycle - 1) fills_back_to_back++;
        last_fill_cycle = cycle;
      end
      for (int s = 0; s < SETS; s++) for (int w = 0; w < WAYS; w++) m_cost[s][w] = m_new_cost[s][w];

      if (prio_valid && prio_ready) begin
        m_prio_busy = (prio_windows != 0);
        m_prio_decide = 0;
        m_prio_win = prio_win;
        m_prio_left = prio_windows;
        m_prio_cost = prio_cost;
      end
      m_prep_ok = next_prep_ok;
      m_prep_drop = next_prep_drop;
      m_prep_first = next_first;
      m_prep_first_score = next_first_score;

      // U2 and U3, and the delayed effects of this cycle's lookup
      m_read_now = hit_take;
      m_hq_valid = hit_take;
      m_hq_set = set_of(ul_pc);
      m_hq_way = ul_way;
      m_pq0_valid = pp0_valid && p0_way >= 0;
      m_pq0_set = set_of(pp0_pc);
      m_pq0_way = p0_way;
      m_pq1_valid = pp1_valid && p1_way >= 0;
      m_pq1_set = set_of(pp1_pc);
      m_pq1_way = p1_way;
      m_age_valid = age_set;
      m_age_set = m_aq_set;
      m_aq_valid = ul_valid && ul_ready;
      m_aq_set = set_of(ul_pc);
      if (hit_take) begin
        line_t l;
        automatic int s = set_of(ul_pc);
        l.pc = ul_pc;
        l.taken_cycle = cycle;
        l.count = 0;
        for (int j = 0; j < UOPS; j++) begin
          l.uop[j] = m_data[s][ul_way][j];
          if (l.uop[j][0]) l.count++;
        end
        u3_queue.push_back(l);
        hits++;
      end
      if (ul_valid && ul_ready) lookups++;

      // Fill buffer: head out, flushed lines out, then the lines gathered
      // this cycle (walked in the last one)
      if (m_buffer.size() != 0 && (do_fill || fill_drop)) begin
        if (fill_drop) fills_dropped++;
        void'(m_buffer.pop_front());
      end
      // A probe clears the whole buffer and the lines gathered with it
      if (probe_any) m_buffer.delete();
      foreach (gathered[i]) begin
        if (probe_any) fills_dropped++;
        else if (m_buffer.size() < 3) m_buffer.push_back(gathered[i]);
        else fills_full++;
      end
      gathered.delete();

      // Walk of the beat captured in the last cycle
      if (pending_any) begin
        build(pending_beat, priv);
        foreach (closed[i]) begin
          if (!flush_set[set_of(closed[i].entry)]) gathered.push_back(closed[i]);
          else fills_dropped++;
        end
      end
      if (b_open && flush_set[set_of(b_entry)]) b_bad = 1;
      if (flush_all || !enable) begin
        m_buffer.delete();
        gathered.delete();
        b_open  = 0;
        b_chain = 0;
        p_known = 0;
      end

      // Beat for the next cycle
      pending_any = 0;
      for (int l = 0; l < LANES; l++) begin
        pending_beat.valid[l] = fbo_valid[l] && !flush_all && enable;
        pending_beat.uop[l] = fbo_uop[64*l+:64];
        pending_beat.pc[l] = fbo_pc[48*l+:48];
        pending_beat.taken[l] = fbo_taken[l];
        pending_beat.entry[l] = fbo_entry[l];
        pending_beat.cacheable[l] = fbo_cacheable[l];
        if (pending_beat.valid[l]) pending_any = 1;
      end
      pending_beat.poison = inv_valid || inv_done || (m_probe_count != 0) || flush_all || m_nocache;
      m_probe_count = m_probe_count + int'(inv_valid) - int'(inv_done && m_probe_count != 0);
      m_nocache = inv_done || flush_all;
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus helpers: instructions, beats, lookups
  // -------------------------------------------------------------------------
  typedef struct {
    logic [47:0] pc;
    int parts;
    bit rvc;
    bit fused;
    bit brvc;
    bit taken;
    bit entry;
    bit cacheable;
    bit exc;
    logic [2:0] fkind;
    logic [11:0] fimm;
    logic [31:0] insn;
  } inst_t;

  inst_t prog[$];

  // An ALU instruction that heads no fused pair: add or c.add forms
  function automatic logic [31:0] plain_insn(input int seed);
    logic [4:0] rd = 5'(1 + seed % 30);
    return {7'b0000000, 5'(seed % 31), 5'(seed % 29), 3'b000, rd, 7'b0110011};
  endfunction

  function automatic void add_inst(input logic [47:0] pc, input int parts, input bit rvc,
                                   input bit taken, input bit entry);
    inst_t i;
    i.pc = pc;
    i.parts = parts;
    i.rvc = rvc;
    i.fused = 0;
    i.brvc = 0;
    i.taken = taken;
    i.entry = entry;
    i.cacheable = 1;
    i.exc = 0;
    i.fkind = `BR_FKIND_LUI_ADDI;
    i.fimm = 0;
    i.insn = plain_insn($urandom);
    prog.push_back(i);
  endfunction

  // Micro-ops of one instruction, as D4 formats them (LOFF zero)
  function automatic void uops_of(input inst_t i, output logic [63:0] u[2]);
    for (int p = 0; p < 2; p++) begin
      u[p] = '0;
      u[p][31:0] = i.insn;
      u[p][59] = i.rvc;
      if (i.exc) begin
        u[p][57:56] = `BR_KIND_EXC;
        u[p][58] = 1;
        u[p][31:0] = 0;
        u[p][53:49] = `BR_CAUSE_FETCH_PAGE;
      end else if (i.fused) begin
        u[p][57:56] = `BR_KIND_FUSED;
        u[p][58] = 1;
        u[p][53:51] = i.fkind;
        u[p][47:36] = i.fimm;
        u[p][35] = i.brvc;
      end else if (i.parts == 2) begin
        u[p][57:56] = `BR_KIND_CRACK;
        u[p][55:54] = 2'(p);
        u[p][58] = (p == 1);
      end else begin
        u[p][58] = 1;
      end
    end
  endfunction

  // Drive the program through the fill-builder port, whole instructions per
  // beat, up to max_lanes lanes a beat
  task automatic drive_prog(input int max_lanes);
    int k = 0;
    while (k < prog.size()) begin
      int lane = 0;
      @(negedge clk);
      fbo_valid = '0;
      fbo_taken = '0;
      fbo_entry = '0;
      fbo_cacheable = '0;
      while (k < prog.size() && (lane == 0 || lane + prog[k].parts <= max_lanes)) begin
        logic [63:0] u[2];
        uops_of(prog[k], u);
        for (int p = 0; p < prog[k].parts; p++) begin
          fbo_valid[lane] = 1;
          fbo_uop[64*lane+:64] = u[p];
          fbo_pc[48*lane+:48] = prog[k].pc;
          fbo_taken[lane] = prog[k].taken && (p == prog[k].parts - 1);
          fbo_entry[lane] = prog[k].entry && (p == 0);
          fbo_cacheable[lane] = prog[k].cacheable && !prog[k].exc;
          lane++;
        end
        k++;
      end
    end
    @(negedge clk);
    fbo_valid = '0;
    prog.delete();
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One U1 lookup held until taken, then its line taken at once
  task automatic lookup(input logic [47:0] pc);
    @(negedge clk);
    ul_valid = 1;
    ul_pc = pc;
    ud_ready = 1;
    do @(posedge clk); while (!ul_ready);
    @(negedge clk);
    ul_valid = 0;
    idle(3);
  endtask

  // A stream of n sequential ALU instructions from pc, entry on the first
  task automatic stream(input logic [47:0] pc, input int n, input bit rvc, input bit last_taken);
    logic [47:0] at = pc;
    for (int i = 0; i < n; i++) begin
      add_inst(at, 1, rvc, last_taken && (i == n - 1), i == 0);
      at += rvc ? 2 : 4;
    end
  endtask

  always @(posedge clk) m_rst_last <= rst;

  // No reset gate after the flops of ud_valid and prio_ready, so they must
  // not move when the reset rises at a falling edge. The outputs are taken
  // in the middle of the high phase, where nothing else moves them.
  logic [1:0] outputs_mid;
  logic rst_mid = 1'b1;

  always @(posedge clk) begin
    #0.5;
    outputs_mid = {ud_valid, prio_ready};
    rst_mid = rst;
  end

  always @(negedge clk) begin
    #0.1;
    if (rst && !rst_mid)
      check({ud_valid, prio_ready} === outputs_mid, $sformatf(
            "ud_valid, prio_ready went from %b to %b as reset rose", outputs_mid,
            {ud_valid, prio_ready}));
  end

  task automatic reset_for(input int cycles);
    @(negedge clk);
    rst = 1;
    ul_valid = 0;
    pp0_valid = 0;
    pp1_valid = 0;
    fbo_valid = '0;
    inv_valid = 0;
    inv_done = 0;
    flush_all = 0;
    prio_valid = 0;
    ud_flush = 0;
    repeat (cycles) @(negedge clk);
    rst = 0;
  endtask

  function automatic bit present(input logic [47:0] pc);
    return m_find(pc, priv) >= 0;
  endfunction

  // -------------------------------------------------------------------------
  // Directed tests
  // -------------------------------------------------------------------------

  // Lines end at a taken branch, at eight micro-ops and 32 bytes from entry
  task automatic test_line_ends();
    // 10 plain 32-bit instructions: a line of 8, then a line of 2 ending taken
    stream(48'h1000, 10, 0, 1);
    drive_prog(6);
    idle(6);
    check(present(48'h1000), "first line of a long stream");
    check(present(48'h1020), "second line starts where the first ended");
    check(m_vb[set_of(48'h1000)][m_find(48'h1000, priv)] == 16, "VB of a full line");
    lookup(48'h1000);
    lookup(48'h1020);

    // 20 RVC instructions from 0x2004: the 32-byte limit ends the first at 16
    stream(48'h2004, 20, 1, 1);
    drive_prog(6);
    idle(6);
    check(present(48'h2004) && present(48'h2014), "RVC stream cut at 8 micro-ops");
    lookup(48'h2004);
    lookup(48'h2014);

    // A cracked instruction that does not fit starts the next line
    for (int i = 0; i < 7; i++) add_inst(48'h3000 + 4 * i, 1, 0, 0, i == 0);
    add_inst(48'h301c, 2, 0, 0, 0);
    add_inst(48'h3020, 1, 0, 1, 0);
    drive_prog(6);
    idle(6);
    check(present(48'h3000) && present(48'h301c), "crack that does not fit starts a line");
    lookup(48'h301c);

    // RVC and 32-bit instructions mixed, entry off a window boundary
    add_inst(48'h4002, 1, 1, 0, 1);
    for (int i = 0; i < 7; i++) add_inst(48'h4004 + 4 * i, 1, 0, 0, 0);
    add_inst(48'h4020, 1, 1, 1, 0);
    drive_prog(4);
    idle(6);
    check(present(48'h4002), "line entered off a halfword boundary");
    lookup(48'h4002);

    // Six lines in one beat: five taken RVC jumps, each its own stream, then
    // a stream that goes on into the next beat
    for (int i = 0; i < 5; i++) add_inst(48'h6000 + 48'(i) * 48'h400, 1, 1, 1, 1);
    add_inst(48'h7010, 1, 0, 0, 1);
    for (int i = 1; i < 4; i++) add_inst(48'h7010 + 48'(i) * 4, 1, 0, i == 3, 0);
    drive_prog(6);
    idle(6);
    check(present(48'h6000) && present(48'h6400), "first two lines of a beat");
    check(present(48'h7010), "line opened by the sixth line start of a beat");
  endtask

  // Lines that are never written
  task automatic test_never_written();
    inst_t i;
    // Exception micro-op in the line
    stream(48'h5000, 3, 0, 0);
    prog[2].exc = 1;
    drive_prog(6);
    idle(6);
    check(!present(48'h5000), "line with an exception micro-op");

    // Bytes read before a probe
    stream(48'h5100, 4, 0, 1);
    prog[1].cacheable = 0;
    drive_prog(6);
    idle(6);
    check(!present(48'h5100), "line with bytes read before a probe");

    // A fused pair at a taken end closes the line after its second
    // instruction, 16 or 32 bits long
    stream(48'h5200, 2, 0, 0);
    i = prog[1];
    i.pc = 48'h5208;
    i.fused = 1;
    i.brvc = 1;
    i.taken = 1;
    i.entry = 0;
    prog.push_back(i);
    drive_prog(6);
    idle(6);
    check(present(48'h5200), "fused pair with a 16-bit addi at a taken end");
    if (present(48'h5200))
      check(m_vb[set_of(48'h5200)][m_find(48'h5200, priv)] == 7,
            "VB of a fused pair with a 16-bit addi at a taken end");
    lookup(48'h5200);

    stream(48'h5600, 2, 0, 0);
    i = prog[1];
    i.pc = 48'h5608;
    i.fused = 1;
    i.fkind = `BR_FKIND_AUIPC_JALR;
    i.fimm = 12'h010;
    i.taken = 1;
    i.entry = 0;
    prog.push_back(i);
    drive_prog(6);
    idle(6);
    check(present(48'h5600), "fused jump at a taken end");
    if (present(48'h5600))
      check(m_vb[set_of(48'h5600)][m_find(48'h5600, priv)] == 8,
            "VB of a fused jump at a taken end");
    lookup(48'h5600);

    // auipc and c.jr, then a line that starts right after the pair
    stream(48'h5700, 2, 0, 0);
    i = prog[1];
    i.pc = 48'h5708;
    i.fused = 1;
    i.brvc = 1;
    i.fkind = `BR_FKIND_AUIPC_JR;
    i.fimm = 12'h000;
    i.taken = 1;
    i.entry = 0;
    prog.push_back(i);
    add_inst(48'h570e, 1, 1, 0, 1);
    add_inst(48'h5710, 1, 0, 1, 0);
    drive_prog(6);
    idle(6);
    check(present(48'h5700), "auipc and c.jr at a taken end");
    if (present(48'h5700))
      check(m_vb[set_of(48'h5700)][m_find(48'h5700, priv)] == 7,
            "VB of auipc and c.jr at a taken end");
    lookup(48'h5700);

    // lui and c.addi inside a line: the next instruction follows at six bytes
    stream(48'h5800, 2, 0, 0);
    i = prog[1];
    i.pc = 48'h5808;
    i.fused = 1;
    i.brvc = 1;
    i.fimm = 12'hfff;
    i.taken = 0;
    i.entry = 0;
    prog.push_back(i);
    add_inst(48'h580e, 1, 1, 0, 0);
    add_inst(48'h5810, 1, 0, 1, 0);
    drive_prog(6);
    idle(6);
    check(present(48'h5800), "line holding lui and c.addi");
    if (present(48'h5800))
      check(m_vb[set_of(48'h5800)][m_find(48'h5800, priv)] == 10,
            "VB of a line holding lui and c.addi");
    lookup(48'h5800);

    // A fused pair inside a line is kept; the next instruction gives its end
    stream(48'h5300, 2, 0, 0);
    i = prog[1];
    i.pc = 48'h5308;
    i.fused = 1;
    prog.push_back(i);
    add_inst(48'h5310, 1, 0, 1, 0);
    drive_prog(6);
    idle(6);
    check(present(48'h5300), "line holding a fused pair");

    // A split lui/addi pair: the line is dropped
    stream(48'h5400, 2, 0, 0);
    prog[1].insn = {20'h12345, 5'd7, 7'b0110111};
    add_inst(48'h5408, 1, 0, 1, 0);
    prog[2].insn = {12'h010, 5'd7, 3'b000, 5'd7, 7'b0010011};
    drive_prog(6);
    idle(6);
    check(!present(48'h5400), "line with a split fusion pair");

    // enable low for one cycle while a line waits in the fill buffer: the
    // buffer is cleared and nothing is written from it afterwards
    stream(48'h5500, 3, 0, 1);
    fork
      drive_prog(6);
      begin
        idle(4);
        enable = 0;
        @(negedge clk);
        enable = 1;
      end
    join
    idle(6);
    check(!present(48'h5500), "line cleared by a one-cycle enable low");

    // Already present: not written twice
    stream(48'h1000, 10, 0, 1);
    drive_prog(6);
    idle(6);
  endtask

  // Probes flush the sets of W-1, W and W+1; flush_all clears everything
  task automatic test_flushes();
    stream(48'h0_83e0, 4, 0, 1);  // set 31
    drive_prog(6);
    stream(48'h0_8400, 4, 0, 1);  // set 0
    drive_prog(6);
    stream(48'h0_8420, 4, 0, 1);  // set 1
    drive_prog(6);
    stream(48'h0_8440, 4, 0, 1);  // set 2
    drive_prog(6);
    idle(6);
    check(present(48'h83e0) && present(48'h8400) && present(48'h8420) && present(48'h8440),
          "four lines");

    // Probe of PA line 0x...8400: sets 31, 0 and 1 go, set 2 stays
    @(negedge clk);
    inv_valid = 1;
    inv_pa = 38'h210;
    @(negedge clk);
    inv_valid = 0;
    @(negedge clk);
    inv_done = 1;
    @(negedge clk);
    inv_done = 0;
    idle(2);
    check(!present(48'h83e0) && !present(48'h8400) && !present(48'h8420),
          "sets of W-1, W, W+1 flushed");
    check(present(48'h8440), "set W+2 kept");

    // A builder line in a probed set is dropped
    stream(48'h8400, 4, 0, 1);
    fork
      drive_prog(6);
      begin
        @(negedge clk);
        inv_valid = 1;
        @(negedge clk);
        inv_valid = 0;
        @(negedge clk);
        inv_done = 1;
        @(negedge clk);
        inv_done = 0;
      end
    join
    idle(6);
    check(!present(48'h8400), "builder line in a probed set");

    // A probe in the cycle of a lookup that would hit: the lookup misses
    lookup(48'h8440);
    @(negedge clk);
    inv_pa = 38'h211;
    inv_valid = 1;
    ul_valid = 1;
    ul_pc = 48'h8440;
    @(negedge clk);
    ul_valid  = 0;
    inv_valid = 0;
    @(negedge clk);
    inv_done = 1;
    @(negedge clk);
    inv_done = 0;
    idle(3);

    // flush_all clears the lines, the builder and the buffer
    stream(48'h9000, 12, 0, 1);
    fork
      drive_prog(6);
      begin
        idle(2);
        flush_all = 1;
        @(negedge clk);
        flush_all = 0;
      end
    join
    idle(6);
    check(!present(48'h9000), "flush_all during a fill");
  endtask

  // Fills meeting lookups in the same set (DR-6)
  task automatic test_fill_meets_lookup();
    logic [47:0] base = 48'h1_0000;
    // Fill all 8 ways of set 4
    for (int w = 0; w < WAYS; w++) begin
      stream(base + 48'h80 + (48'(w) << 10), 3, 0, 1);
      drive_prog(6);
    end
    idle(8);
    // The victim is chosen one cycle before a U1 lookup of its old line: the
    // way is already invalid, so the lookup misses (R3-1)
    for (int r = 0; r < 8; r++) begin
      int seen_before = victim_lookups;
      stream(base + 48'h80 + (48'(8 + r) << 10), 3, 0, 1);
      fork
        drive_prog(6);
        begin
          int waited = 0;
          do begin
            @(negedge clk);
            waited++;
          end while (m_killed_cycle != cycle && waited < 40);
          ul_valid = 1;
          ul_pc = m_killed_entry;
          @(negedge clk);
          ul_valid = 0;
        end
      join
      idle(6);
      check(victim_lookups > seen_before, "U1 lookup of a victim chosen one cycle earlier");
    end

    // U1 hits the victim in the cycle of its choice: U2 reads the old line,
    // and the write waits for the macro port
    for (int r = 0; r < 4; r++) begin
      stream(base + 48'h80 + (48'(24 + r) << 10), 3, 0, 1);
      fork
        drive_prog(6);
        begin
          int score;
          int way;
          int waited = 0;
          do begin
            @(negedge clk);
            waited++;
          end while (!(dut.fh_valid && !dut.prep_ok_reg) && waited < 40);
          way = rrip_victim(4, -1, score);
          ul_valid = 1;
          ul_pc = m_entry[4][way];
          @(negedge clk);
          ul_valid = 0;
        end
      join
      idle(6);
    end

    // Then random collisions with backpressure
    for (int r = 0; r < 12; r++) begin
      stream(base + 48'h80 + (48'(32 + r) << 10), 3, 0, 1);
      fork
        drive_prog(6);
        begin
          for (int c = 0; c < 6; c++) begin
            @(negedge clk);
            ud_ready = ($urandom % 2);
            ul_valid = ($urandom % 2);
            ul_pc = base + 48'h80 + (48'($urandom % (32 + r)) << 10);
          end
          @(negedge clk);
          ul_valid = 0;
          ud_ready = 1;
        end
      join
      idle(6);
    end
    ud_ready = 1;
    idle(10);
  endtask

  // Full lines keep coming from the builder while U1 asks for a hit in every
  // cycle. The fill buffer must take the macro port before it overflows.
  task automatic test_fill_under_reads();
    logic [47:0] base = 48'h3_0000;
    logic [47:0] read_pc = 48'h3_1000;
    int lines = 24;
    int full_before;
    int fills_before;
    int hits_before;
    stream(read_pc, 4, 0, 1);
    drive_prog(6);
    idle(6);
    check(present(read_pc), "line read during the fills");
    full_before  = fills_full;
    fills_before = fills;
    hits_before  = hits;

    // One stream of 32-bit instructions gives a line of 8 every 32 bytes
    stream(base, 8 * lines, 0, 1);
    fork
      drive_prog(6);
      begin
        @(negedge clk);
        ud_ready = 1;
        ul_valid = 1;
        ul_pc = read_pc;
        repeat (8 * lines / 6 + 12) @(negedge clk);
        ul_valid = 0;
      end
    join
    idle(8);
    check(fills_full == full_before, "no line dropped with the fill buffer full under U2 reads");
    check(fills - fills_before == lines, $sformatf(
          "%0d of %0d lines written under U2 reads", fills - fills_before, lines));
    for (int k = 0; k < lines; k++)
      check(present(base + 48'(k) * 48'h20), $sformatf("line %0d written under U2 reads", k));
    check(hits > hits_before + lines / 4, "U1 still reads while the fills go in");
    $display("fills under reads: %0d lines written, %0d hits taken", fills - fills_before,
             hits - hits_before);
  endtask

  // Prioritization, doubling and aging
  task automatic test_prioritize();
    logic [47:0] base = 48'h2_0000;
    half_life = 16'd20;
    prio_cap  = 3'd2;
    // Three lines with entries in window 0x20040 (set 2) and one more set
    for (int w = 0; w < 3; w++) begin
      add_inst(base + 48'h40 + 4 * w, 1, 0, 1, 1);
    end
    drive_prog(1);
    idle(6);
    @(negedge clk);
    prio_valid = 1;
    prio_win = (base + 48'h40) >> 5;
    prio_windows = 4'd2;
    prio_cost = 7'd9;
    do @(posedge clk); while (!prio_ready);
    @(negedge clk);
    prio_valid = 0;
    idle(10);
    // A hit doubles, then aging halves after half_life lookups
    for (int i = 0; i < 30; i++) lookup(base + 48'h40);
    @(negedge clk);
    prio_valid = 1;
    prio_cost  = 7'd50;
    do @(posedge clk); while (!prio_ready);
    @(negedge clk);
    prio_valid = 0;
    idle(10);
    half_life = `BR_UOC_HALF_LIFE_RST;
  endtask

  // -------------------------------------------------------------------------
  // Random traffic
  // -------------------------------------------------------------------------
  logic [47:0] entries[$];
  int ready_pct = 70;

  task automatic random_builder(input int streams);
    for (int s = 0; s < streams; s++) begin
      logic [47:0] at = (48'($urandom % 40) << 10) | (48'($urandom % 6) << 5) | (48'($urandom % 16) << 1);
      int n = 1 + $urandom % 14;
      for (int i = 0; i < n; i++) begin
        int kind = $urandom % 10;
        bit rvc = ($urandom % 3 == 0);
        inst_t x;
        x.pc = at;
        x.rvc = rvc;
        x.parts = (kind == 0) ? 2 : 1;
        x.fused = (kind == 1) && !rvc;
        x.brvc = x.fused && ($urandom % 2);
        x.taken = (i == n - 1) && ($urandom % 2);
        x.entry = (i == 0);
        x.cacheable = ($urandom % 40 != 0);
        x.exc = ($urandom % 60 == 0);
        x.fkind = ($urandom % 2) ? `BR_FKIND_LUI_ADDI : 3'(`BR_FKIND_AUIPC_JALR + $urandom % 2);
        x.fimm = ($urandom % 2) ? 12'($urandom) : 12'd0;
        x.insn = plain_insn($urandom);
        prog.push_back(x);
        at += x.fused ? (x.brvc ? 6 : 8) : (rvc ? 2 : 4);
      end
      entries.push_back(prog[0].pc);
      if (entries.size() > 64) void'(entries.pop_front());
      drive_prog(1 + $urandom % LANES);
      if ($urandom % 3 == 0) idle($urandom % 4);
    end
  endtask

  task automatic random_lookups(input int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      ud_ready = ($urandom % 100) < ready_pct;
      ud_flush = ($urandom % 200 == 0);
      ul_valid = ($urandom % 4 != 0) && entries.size() != 0;
      ul_pc = (entries.size() != 0) ? entries[$urandom%entries.size()] : '0;
      if ($urandom % 8 == 0) ul_pc[4:1] = 4'($urandom);
      pp0_valid = ($urandom % 3 == 0) && entries.size() != 0;
      pp0_pc = (entries.size() != 0) ? entries[$urandom%entries.size()] : '0;
      pp1_valid = ($urandom % 4 == 0) && entries.size() != 0;
      pp1_pc = (entries.size() != 0) ? entries[$urandom%entries.size()] : '0;
      inv_valid = ($urandom % 300 == 0);
      inv_pa = 38'($urandom % 64);
      inv_done = ack_due();
      flush_all = ($urandom % 2000 == 0);
      if (prio_ready && ($urandom % 100 == 0)) begin
        prio_valid = 1;
        prio_win = (entries.size() != 0) ? entries[$urandom%entries.size()][47:5] : '0;
        prio_windows = 4'($urandom % 5);
        prio_cost = 7'($urandom);
      end else begin
        prio_valid = 0;
      end
      if ($urandom % 3000 == 0) priv = ($urandom % 2) ? `BR_PRIV_S : `BR_PRIV_U;
    end
    @(negedge clk);
    ul_valid   = 0;
    pp0_valid  = 0;
    pp1_valid  = 0;
    inv_valid  = 0;
    ud_flush   = 0;
    flush_all  = 0;
    prio_valid = 0;
    // Acknowledge the probes of the last cycles
    inv_done   = ack_due();
    repeat (2) begin
      @(negedge clk);
      inv_done = ack_due();
    end
    @(negedge clk);
    inv_done = 0;
    ud_ready = 1;
    idle(8);
  endtask

  // Probe acknowledgements two cycles after the probe, as the cache gives them
  bit inv_history[2] = '{0, 0};
  always @(posedge clk) begin
    inv_history[1] <= inv_history[0];
    inv_history[0] <= inv_valid && !rst;
  end
  function automatic bit ack_due();
    return inv_history[1];
  endfunction

  task automatic run_random(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      fork
        random_builder(6);
        random_lookups(60);
      join
    end
  endtask

  // Reset in mid-traffic, then an access in the first cycle after reset
  task automatic test_reset_in_traffic();
    fork
      random_builder(4);
      random_lookups(25);
      begin
        idle(12);
        rst = 1;
        idle(2);
        rst = 0;
      end
    join
    reset_for(3);
    ul_valid = 1;
    ul_pc = 48'h1000;
    pp0_valid = 1;
    pp0_pc = 48'h1000;
    stream(48'h1000, 3, 0, 1);
    drive_prog(6);
    ul_valid  = 0;
    pp0_valid = 0;
    idle(6);
    check(present(48'h1000), "fill right after reset");
    lookup(48'h1000);
  endtask

  // Lines dropped with the fill buffer full, from the counter port. The port
  // is registered, so it trails the model by a cycle.
  int full_events = 0;
  always @(posedge clk) begin
    if (!rst) full_events += int'(cnt_fill_full);
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: cycle limit");
      $fatal(1, "uoc unit test stopped");
    end
  end

  initial begin
    reset_for(4);
    ud_ready = 1;
    test_line_ends();
    $display("%0d: test_line_ends done, %0d passed, %0d failed", cycle, passed, failed);
    test_never_written();
    $display("%0d: test_never_written done, %0d passed, %0d failed", cycle, passed, failed);
    test_flushes();
    $display("%0d: test_flushes done, %0d passed, %0d failed", cycle, passed, failed);
    test_fill_meets_lookup();
    $display("%0d: test_fill_meets_lookup done, %0d passed, %0d failed", cycle, passed, failed);
    test_prioritize();
    $display("%0d: test_prioritize done, %0d passed, %0d failed", cycle, passed, failed);
    test_fill_under_reads();
    $display("%0d: test_fill_under_reads done, %0d passed, %0d failed", cycle, passed, failed);
    run_random(150);
    ready_pct = 30;
    run_random(100);
    enable = 0;
    run_random(5);
    enable = 1;
    ready_pct = 70;
    test_reset_in_traffic();
    $display("%0d: test_reset_in_traffic done, %0d passed, %0d failed", cycle, passed, failed);
    run_random(20);

    check(full_events == fills_full, $sformatf("fill buffer full events %0d against %0d in the model", full_events,
                                               fills_full));
    $display("lookups %0d, hits %0d, lines out %0d, fills %0d (%0d right after another)", lookups,
             hits, lines_out, fills, fills_back_to_back);
    $display("lines dropped: %0d flushed, duplicate or privilege, %0d with the fill buffer full",
             fills_dropped, fills_full);
    $display(
        "fills beside a hit %0d, in the hit's set %0d, lookups of a victim chosen one cycle earlier %0d",
        fill_meets_lookup, fills_in_lookup_set, victim_lookups);
    $display("probe flushes %0d, full flushes %0d, promotions %0d", probe_flushes, full_flushes,
             promotions);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "uoc unit test failed");
    $finish;
  end

endmodule
