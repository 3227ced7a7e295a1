// Unit testbench for br_sel_uoc with behavioural FTQ, predictor, probe,
// micro-op cache and merge
`include "br_defs.vh"

module tb_seluoc;

  localparam int DEPTH = `BR_FTQ_DEPTH;
  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int REL_W = `BR_REL_W;
  localparam int VA_W = `BR_VA_W;
  localparam int UOP_W = `BR_UOP_W;
  localparam int LANES = `BR_LANES;
  localparam longint CODE_BASE = 64'h0000_7a40_1000;
  localparam int STALL_LIMIT = 3000;
  localparam logic [59:0] CMP_MASK = 60'hfff_ffff_ffff_ffff;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // Knobs
  int seed = 1;
  int cycles = 20000;
  int enq_pct = 80;
  int probe_pct = 70;
  int ul_ready_pct = 90;
  int ready_pct = 70;
  int line_pct = 88;
  int squash_rate = 4;  // per thousand cycles, front end
  int decoder_pd_pct = 40;  // front-end squashes that are decoder corrections
  int override_taken_pct = 0;  // other front-end squashes that make a block's end taken
  int extra_stale_pct = 0;  // blocks with a stale taken end in the extra window
  int extra_stale;
  int nt_extra_pct = 0;  // not-taken ends on rel 33 with an instruction on rel 32
  int nt_extra_blocks;
  int nt_extra_cuts;
  int min_nt_extra_cuts = 0;
  int taken_overrides;
  int override_u3_pct = 0;  // front-end squashes aimed at a block of the line at U3's head
  int nt_override_pct = 0;  // front-end squashes that make a taken end not taken
  int pair_stale_pct = 0;  // blocks with a stale taken end inside a fused pair
  int nt_stale_pct = 0;  // blocks that end not taken after an instruction that is no branch
  int tail_pct = 0;  // blocks that end inside an instruction, before a block of its tail alone
  int tail_taken_pct = 100;  // tail-only blocks that end taken
  int min_own_cycle = 0;
  int min_past_break = 0;
  int min_tail_cover = 0;
  int own_cycle_long;
  int own_cycle_short;
  int past_break;
  int tail_cover;
  int backend_rate = 2;  // per thousand cycles
  int evict_rate = 6;  // per thousand cycles
  int jump_pct = 12;
  int end_pct = 50;
  int stale_pct = 5;
  int fill_pct = 40;
  int steal_rate = 10;  // per thousand hits
  int latency_mode = 0;
  int loop_mode = 0;
  int commit_pct = 60;
  int fuse_pct = 8;
  int min_uops = -1;
  int lookups;
  int junk_p0_pct = 30;  // P0 reads that never reach P1
  int junk_p0s;
  int p1_lookups;
  int hits;
  int loop_align = 0;
  int min_rate = 0;  // micro-ops per 100 cycles in loop mode
  int loop_from;
  int loop_base_count;
  int debug = 0;
  int taken_pct = 75;
  int mid_reset = 0;
  int resets;
  bit release_reset;
  int trace_from = -1;

  // DUT ports
  logic sq_valid;
  logic [PTR_W-1:0] sq_ptr;
  logic [REL_W-1:0] sq_rel;
  logic sq_keep;
  logic sq_backend;
  logic [`BR_SQSRC_W-1:0] sq_src;
  logic sq_taken;
  logic enq_valid;
  logic enq_ready;
  logic p0_valid;
  logic [VA_W-1:0] p0_pc;
  logic p1_valid;
  logic p2_valid;
  logic [PTR_W-1:0] p2_ptr;
  logic [VA_W-1:0] p2_start;
  logic [REL_W-1:0] p2_end_rel;
  logic p2_taken;
  logic [PTR_W-1:0] tail_ptr;
  logic [PTR_W-1:0] probe_ptr;
  logic pr_valid;
  logic [PTR_W-1:0] pr_ptr;
  logic pr_present;
  logic [VA_W-1:0] pr_uncovered_pc;
  logic ul_ready;
  logic ul_hit;
  logic [`BR_UOC_VB_W-1:0] ul_vb;
  logic ud_valid;
  logic [VA_W-1:0] ud_pc;
  logic [`BR_UOC_COUNT_W-1:0] ud_count;
  logic [LANES*UOP_W-1:0] ud_uop;
  logic u3_ready;

  wire ul_valid;
  wire [VA_W-1:0] ul_pc;
  wire ud_ready;
  wire ud_flush;
  wire lm_valid;
  wire [PTR_W-1:0] lm_ptr;
  wire [VA_W-1:0] lm_pc;
  wire pd_valid;
  wire [PTR_W-1:0] pd_ptr;
  wire [REL_W-1:0] pd_rel;
  wire [REL_W-1:0] pd_end_rel;
  wire [VA_W-1:0] pd_target;
  wire [LANES-1:0] u3_valid;
  wire [LANES*UOP_W-1:0] u3_uop;
  wire [LANES*VA_W-1:0] u3_pc;
  wire [LANES*PTR_W-1:0] u3_ptr;

  br_sel_uoc dut (
      .clk            (clk),
      .rst            (rst),
      .sq_valid       (sq_valid),
      .sq_ptr         (sq_ptr),
      .sq_rel         (sq_rel),
      .sq_keep        (sq_keep),
      .sq_backend     (sq_backend),
      .sq_src         (sq_src),
      .sq_taken       (sq_taken),
      .p0_valid       (p0_valid),
      .p0_pc          (p0_pc),
      .p1_valid       (p1_valid),
      .p2_valid       (p2_valid),
      .p2_ptr         (p2_ptr),
      .p2_start       (p2_start),
      .p2_end_rel     (p2_end_rel),
      .p2_taken       (p2_taken),
      .tail_ptr       (tail_ptr),
      .probe_ptr      (probe_ptr),
      .pr_valid       (pr_valid),
      .pr_ptr         (pr_ptr),
      .pr_present     (pr_present),
      .pr_uncovered_pc(pr_uncovered_pc),
      .ul_valid       (ul_valid),
      .ul_pc          (ul_pc),
      .ul_ready       (ul_ready),
      .ul_hit         (ul_hit),
      .ul_vb          (ul_vb),
      .ud_valid       (ud_valid),
      .ud_pc          (ud_pc),
      .ud_count       (ud_count),
      .ud_uop         (ud_uop),
      .ud_ready       (ud_ready),
      .ud_flush       (ud_flush),
      .lm_valid       (lm_valid),
      .lm_ptr         (lm_ptr),
      .lm_pc          (lm_pc),
      .pd_valid       (pd_valid),
      .pd_ptr         (pd_ptr),
      .pd_rel         (pd_rel),
      .pd_end_rel     (pd_end_rel),
      .pd_target      (pd_target),
      .u3_valid       (u3_valid),
      .u3_uop         (u3_uop),
      .u3_pc          (u3_pc),
      .u3_ptr         (u3_ptr),
      .u3_ready       (u3_ready)
  );

  // ---------------------------------------------------------------------
  // Pointer helpers, as the FTQ defines them
  // ---------------------------------------------------------------------

  function automatic logic older(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    if (a[PTR_W-1] == b[PTR_W-1]) return a[IDX_W-1:0] < b[IDX_W-1:0];
    return a[IDX_W-1:0] > b[IDX_W-1:0];
  endfunction

  function automatic logic [PTR_W-1:0] inc(logic [PTR_W-1:0] a);
    if (a[IDX_W-1:0] == DEPTH - 1) return {~a[PTR_W-1], {IDX_W{1'b0}}};
    return a + 1'b1;
  endfunction

  // rel of pc against the start window base of a block starting at start
  function automatic int rel_of(longint pc, longint start);
    return int'(((pc >> 1) - ((start >> 5) << 4)) & 63);
  endfunction

  function automatic logic removed_by(logic [PTR_W-1:0] p, int r, logic [PTR_W-1:0] sp, int sr,
                                      logic keep);
    if (p == sp) return (r > sr) || ((r == sr) && !keep);
    return older(sp, p);
  endfunction

  // ---------------------------------------------------------------------
  // Program: straight code with 16- and 32-bit instructions, some jumps,
  // some cracked into two micro-ops
  // ---------------------------------------------------------------------

  // A fused pair is two entries: the first (pair 1) carries the pair's
  // micro-op, the second (pair 2) has none of its own
  typedef struct {
    longint pc;
    int len;
    int uops;
    bit jump;
    int pair;
    logic [2:0] fkind;
    logic [31:0] insn;
  } insn_t;

  insn_t prog[$];
  int index_of[longint];
  longint code_end;

  function automatic logic [63:0] uop_of(int k, int part, int loff);
    logic [63:0] u;
    u = '0;
    u[`BR_UOP_LOFF] = loff[3:0];
    u[`BR_UOP_RVC] = prog[k].len == 2;
    u[`BR_UOP_LAST] = part == prog[k].uops - 1;
    u[`BR_UOP_KIND] = (prog[k].uops > 1) ? `BR_KIND_CRACK : `BR_KIND_SINGLE;
    u[`BR_UOP_PART] = part[1:0];
    u[`BR_UOP_INSN] = prog[k].insn;
    if (prog[k].pair == 1) begin
      u[`BR_UOP_KIND]  = `BR_KIND_FUSED;
      u[`BR_UOP_FKIND] = prog[k].fkind;
      u[`BR_UOP_FIMM]  = prog[k+1].insn[31:20];
      u[`BR_UOP_BRVC]  = prog[k+1].len == 2;
    end
    return u;
  endfunction

  // End of an instruction, or of the pair it starts
  function automatic longint span_end(int k);
    if (prog[k].pair == 1) return prog[k+1].pc + prog[k+1].len;
    return prog[k].pc + prog[k].len;
  endfunction

  // A target or stream start never lands inside a pair
  function automatic longint random_target();
    int k = $urandom_range(0, prog.size() - 80);
    while (prog[k].pair == 2) k++;
    return prog[k].pc;
  endfunction

  task automatic build_program(int count);
    longint pc = CODE_BASE;
    for (int k = 0; k < count; k++) begin
      insn_t ins;
      ins.pc = pc;
      ins.len = ($urandom_range(0, 99) < 45) ? 2 : 4;
      ins.jump = $urandom_range(0, 99) < jump_pct;
      ins.uops = ins.jump ? 1 : (($urandom_range(0, 99) < 15) ? 2 : 1);
      // jal for jumps, addi otherwise; the index keeps micro-ops distinct
      ins.insn = {k[19:0], 5'd1, ins.jump ? 7'b1101111 : 7'b0010011};
      ins.pair = 0;
      ins.fkind = `BR_FKIND_NONE;
      index_of[pc] = k;
      prog.push_back(ins);
      pc += ins.len;
    end
    code_end = pc;
    // Fused pairs lie inside one 32-byte window; a jump as the second
    // instruction makes an auipc and jalr pair
    for (int k = 0; k + 1 < count; k++) begin
      if (!prog[k].jump && prog[k].uops == 1 && prog[k+1].uops == 1 &&
          ((prog[k].pc >> 5) == ((prog[k+1].pc + prog[k+1].len - 1) >> 5)) &&
          $urandom_range(
              0, 99
          ) < fuse_pct) begin
        prog[k].pair = 1;
        prog[k+1].pair = 2;
        prog[k].fkind = prog[k+1].jump ?
            ($urandom_range(0, 1) ? `BR_FKIND_AUIPC_JALR : `BR_FKIND_AUIPC_JR) : `BR_FKIND_LUI_ADDI;
        k++;
      end
    end
  endtask

  // Resident loop: 32-bit ALU instructions with a taken jal every 128
  // bytes, the head loop_align bytes into a window
  task automatic build_loop();
    longint pc = CODE_BASE + loop_align;
    for (int k = 0; k < 32 + 96; k++) begin
      insn_t ins;
      ins.pc = pc;
      ins.len = 4;
      ins.jump = k == 31;
      ins.uops = 1;
      ins.insn = {k[19:0], 5'd1, ins.jump ? 7'b1101111 : 7'b0010011};
      ins.pair = 0;
      ins.fkind = `BR_FKIND_NONE;
      index_of[pc] = k;
      prog.push_back(ins);
      pc += ins.len;
    end
    code_end = pc;
  endtask

  function automatic int first_at_or_after(longint pc);
    longint p = pc;
    while (p < code_end) begin
      if (index_of.exists(p)) return index_of[p];
      p += 2;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------
  // Micro-op cache contents: one line per entry PC, decided on first use
  // ---------------------------------------------------------------------

  typedef struct {
    int vb;
    int count;
    logic [63:0] uop[LANES];
  } line_t;

  line_t lines[longint];
  bit decided[longint];
  int evictions;
  int fills;
  int steals;
  longint fill_pc[$];
  int fill_due[$];

  function automatic void build_line(longint entry);
    line_t line;
    int k;
    int used = 0;
    longint last_end = entry;
    line.count = 0;
    line.vb = 0;
    for (int lane = 0; lane < LANES; lane++) line.uop[lane] = '0;
    k = index_of[entry];
    while (k < prog.size() && prog[k].pc < entry + 32 && used + prog[k].uops <= LANES) begin
      for (int part = 0; part < prog[k].uops; part++) begin
        line.uop[used] = uop_of(k, part, int'((prog[k].pc - entry) >> 1));
        used++;
      end
      last_end = span_end(k);
      if (prog[k].pair == 1) k++;
      // A line built while this jump was predicted taken ends here
      if (prog[k].jump && (loop_mode || $urandom_range(0, 1))) break;
      k++;
    end
    line.count = used;
    line.vb = int'((last_end - entry) >> 1);
    lines[entry] = line;
  endfunction

  function automatic bit line_at(longint entry);
    if (!decided.exists(entry)) begin
      decided[entry] = 1'b1;
      if (index_of.exists(entry) && ($urandom_range(0, 99) < line_pct)) build_line(entry);
    end
    return lines.exists(entry);
  endfunction

  // ---------------------------------------------------------------------
  // FTQ model
  // ---------------------------------------------------------------------

  longint b_start[DEPTH];
  longint b_end[DEPTH];  // first PC whose instruction start lies past the block
  bit b_brk[DEPTH];
  bit b_taken[DEPTH];
  // Not-taken end of an override, which must be an instruction end
  bit b_bound[DEPTH];
  // Taken end in the extra window, one halfword past b_end
  bit b_extra[DEPTH];
  // The instruction that crosses the end must be corrected, whatever the
  // blocks after it hold: the block before a stale tail-only block
  bit b_due[DEPTH];
  bit b_first[DEPTH];  // starts a stream
  int b_stream[DEPTH];
  bit b_present[DEPTH];
  longint b_uncovered[DEPTH];

  logic [PTR_W-1:0] tail;
  logic [PTR_W-1:0] commit;
  logic [PTR_W-1:0] probe;
  int stream_count;

  // Position from the commit pointer, which orders a full queue too
  function automatic int pos(logic [PTR_W-1:0] p);
    if (p[PTR_W-1] == commit[PTR_W-1]) return p[IDX_W-1:0] - commit[IDX_W-1:0];
    return DEPTH - commit[IDX_W-1:0] + p[IDX_W-1:0];
  endfunction

  function automatic int live_count();
    if (tail[PTR_W-1] == commit[PTR_W-1]) return tail[IDX_W-1:0] - commit[IDX_W-1:0];
    return DEPTH - commit[IDX_W-1:0] + tail[IDX_W-1:0];
  endfunction

  // Predictor
  longint pred_pc;
  bit pred_first;
  int pred_delay;

  typedef struct {
    longint start;
    int end_rel;
    bit taken;
    bit stale;
    bit due;
    longint next_pc;
  } block_t;

  // The block in P1 and the one P0 sends there in this cycle
  block_t offer;
  bit offer_valid;
  bit p0_real;
  block_t p2_next;
  bit p2_next_valid;
  logic [PTR_W-1:0] p2_next_ptr;
  // The tail-only block that the predictor makes next, when tail_from is set
  longint tail_from;
  longint tail_to;
  bit tail_taken;

  function automatic block_t make_block(longint pc);
    block_t b;
    longint base = (pc >> 5) << 5;
    longint size_end = base + 64;
    int k = first_at_or_after(pc);
    b.due = 1'b0;
    if (loop_mode) begin
      b.start   = pc;
      b.stale   = 1'b0;
      b.taken   = 1'b0;
      b.end_rel = 32;
      b.next_pc = size_end;
      while (k < prog.size() && prog[k].pc < size_end) begin
        if (prog[k].jump) begin
          b.taken   = 1'b1;
          b.end_rel = int'((prog[k].pc + prog[k].len - base) >> 1);
          b.next_pc = prog[0].pc;
          break;
        end
        k++;
      end
      return b;
    end
    b.start   = pc;
    b.taken   = 1'b0;
    b.stale   = 1'b0;
    b.end_rel = 32;
    b.next_pc = size_end;
    if (tail_from != 0 && pc == tail_from) begin
      // The upper half of the instruction that the block before ends in
      b.end_rel = int'((tail_to - base) >> 1);
      b.taken   = tail_taken;
      b.stale   = tail_taken;
      b.next_pc = tail_taken ? random_target() : tail_to;
      tail_from = 0;
      return b;
    end
    if (k < 0 || pc + 128 >= code_end) begin
      // Near the end of the code: back to the start, a stale end too
      b.taken   = 1'b1;
      b.stale   = 1'b1;
      b.end_rel = 32;
      b.next_pc = CODE_BASE;
      return b;
    end
    if (extra_stale_pct > 0 && $urandom_range(0, 99) < extra_stale_pct) begin
      // Stale taken end in the extra window, behind an instruction that
      // ends with the second window
      int last = k;
      while (last + 1 < prog.size() && prog[last+1].pc < size_end) last++;
      if (prog[last].pc + prog[last].len == size_end && prog[last].pair == 0) begin
        b.taken   = 1'b1;
        b.stale   = 1'b1;
        b.end_rel = 33;
        b.next_pc = random_target();
        extra_stale++;
        return b;
      end
    end
    if (nt_extra_pct > 0 && index_of.exists(size_end) && $urandom_range(0, 99) < nt_extra_pct) begin
      // Stale 32-bit branch on rel 31, predicted not taken, where an
      // instruction ends on rel 32 and the next one starts there
      b.stale   = 1'b1;
      b.end_rel = 33;
      b.next_pc = size_end + 2;
      nt_extra_blocks++;
      return b;
    end
    if (tail_pct > 0 && $urandom_range(0, 99) < tail_pct) begin
      // Not-taken end inside a 32-bit instruction, whose upper half the next
      // block holds alone
      int pick = k + $urandom_range(0, 3);
      if (pick < prog.size() && prog[pick].len == 4 && !prog[pick].jump && prog[pick].pair != 2 &&
          prog[pick].pc + 2 <= size_end) begin
        tail_from = prog[pick].pc + 2;
        tail_to = prog[pick].pc + 4;
        tail_taken = $urandom_range(0, 99) < tail_taken_pct;
        b.end_rel = int'((tail_from - base) >> 1);
        b.due = tail_taken;
        b.next_pc = tail_from;
        return b;
      end
    end
    if (nt_stale_pct > 0 && $urandom_range(0, 99) < nt_stale_pct) begin
      // A branch the predictor still holds, now another instruction, close
      // to the start so that the block's first line reaches it
      int pick = k + $urandom_range(0, 3);
      if (pick < prog.size() && !prog[pick].jump && prog[pick].pair == 0 &&
          prog[pick].pc + prog[pick].len <= size_end) begin
        b.end_rel = int'((prog[pick].pc + prog[pick].len - base) >> 1);
        b.next_pc = prog[pick].pc + prog[pick].len;
        return b;
      end
    end
    if (pair_stale_pct > 0 && $urandom_range(0, 99) < pair_stale_pct) begin
      // Stale taken end inside a fused pair: after its first instruction or
      // in the middle of its second
      int pick = k;
      while (pick < k + 8 && pick + 1 < prog.size() && prog[pick].pair != 1) pick++;
      if (pick + 1 < prog.size() && prog[pick].pair == 1 && prog[pick+1].pc + 2 <= size_end) begin
        longint e = (prog[pick+1].len == 4 && $urandom_range(
            0, 1
        )) ? prog[pick+1].pc + 2 : prog[pick+1].pc;
        b.taken   = 1'b1;
        b.stale   = 1'b1;
        b.end_rel = int'((e - base) >> 1);
        b.next_pc = random_target();
        return b;
      end
    end
    if ($urandom_range(0, 99) < stale_pct) begin
      // Stale taken end on an instruction that is not a jump, or inside one
      int pick = k + $urandom_range(0, 3);
      if (pick < prog.size() && prog[pick].pc < size_end && !prog[pick].jump) begin
        longint e = ($urandom_range(
            0, 1
        ) && prog[pick].len == 4) ? prog[pick].pc + 2 : prog[pick].pc + prog[pick].len;
        b.taken   = 1'b1;
        b.stale   = 1'b1;
        b.end_rel = int'((e - base) >> 1);
        b.next_pc = random_target();
        return b;
      end
    end
    while (k < prog.size() && prog[k].pc < size_end) begin
      if (prog[k].jump && $urandom_range(0, 99) < end_pct) begin
        b.end_rel = int'((prog[k].pc + prog[k].len - base) >> 1);
        b.taken   = $urandom_range(0, 99) < taken_pct;
        b.next_pc = b.taken ? random_target() : prog[k].pc + prog[k].len;
        return b;
      end
      k++;
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------
  // Probe model: walks each stream's line chain, block by block
  // ---------------------------------------------------------------------

  longint chain_pc;
  bit chain_missed;
  bit killed_stream[int];

  typedef struct {
    logic [PTR_W-1:0] ptr;
    longint pc;
    logic [59:0] uop;
    int stream;
  } item_t;

  item_t expected[$];
  int delivered;
  int lanes_seen;
  int late_misses;
  int corrections;
  int stale_in_squash;
  int min_stale_in_squash = 0;
  bit pd_due;
  logic [PTR_W-1:0] pd_due_ptr;
  int pd_due_rel;
  int pd_due_cycle;
  int squashes;
  int failed;
  int cycle;
  logic [PTR_W-1:0] last_ptr;
  longint last_pc;
  longint last_end;
  bit last_valid;

  // Last micro-ops of the instructions handed over in this cycle, judged
  // once the cycle's squash is applied
  typedef struct {
    logic [PTR_W-1:0] ptr;
    int k;
  } handed_t;

  handed_t handed[$];

  task automatic fail(string what);
    failed++;
    if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // The plan: the cache serves a block from where the chain enters it up to
  // its first uncovered PC
  task automatic probe_block(logic [PTR_W-1:0] p);
    int i = p[IDX_W-1:0];
    longint limit;
    // No instruction of a block starts past its second window, so the chain
    // covers a block once it reaches that window's end
    longint cover_end = b_end[i];
    if (cover_end > ((b_start[i] >> 5) << 5) + 64) cover_end = ((b_start[i] >> 5) << 5) + 64;
    if (b_first[i]) begin
      chain_pc = b_start[i];
      chain_missed = 1'b0;
    end
    if (chain_missed) begin
      b_present[i]   = 1'b0;
      b_uncovered[i] = b_start[i];
    end else begin
      b_present[i]   = 1'b1;
      b_uncovered[i] = b_end[i];
      while (chain_pc < cover_end) begin
        if (line_at(chain_pc)) begin
          chain_pc += 2 * lines[chain_pc].vb;
        end else begin
          b_present[i]   = 1'b0;
          b_uncovered[i] = chain_pc;
          chain_missed   = 1'b1;
          // The decoder's fill may write this line after the probe
          if (index_of.exists(chain_pc) && $urandom_range(0, 99) < fill_pct) begin
            fill_pc.push_back(chain_pc);
            fill_due.push_back(cycle + $urandom_range(1, 12));
          end
          break;
        end
      end
    end
    limit = b_present[i] ? b_end[i] : b_uncovered[i];
    if (!killed_stream.exists(b_stream[i])) begin
      int k = first_at_or_after(b_start[i]);
      while (k >= 0 && k < prog.size() && prog[k].pc < limit) begin
        if (prog[k].pair != 2)
          for (int part = 0; part < prog[k].uops; part++) begin
            item_t it;
            it.ptr = p;
            it.pc = prog[k].pc;
            it.uop = uop_of(k, part, 0);
            it.stream = b_stream[i];
            expected.push_back(it);
          end
        k++;
      end
    end
  endtask

  // Remove expected work younger than a squash point
  task automatic squash_expected(logic [PTR_W-1:0] sp, int sr, logic keep);
    item_t kept[$];
    foreach (expected[n]) begin
      int r = rel_of(expected[n].pc, b_start[expected[n].ptr[IDX_W-1:0]]);
      if (!removed_by(expected[n].ptr, r, sp, sr, keep)) kept.push_back(expected[n]);
    end
    expected = kept;
  endtask

  // Instruction that ends exactly at the end of block i and is not part of
  // a pair, or -1
  function automatic int end_insn(int i);
    int k = first_at_or_after(b_start[i]);
    while (k >= 0 && k < prog.size() && prog[k].pc + prog[k].len < b_end[i]) k++;
    if (k < 0 || k >= prog.size() || prog[k].pc + prog[k].len != b_end[i] || prog[k].pair != 0)
      return -1;
    return k;
  endfunction

  // Instruction that starts before block i and covers its last halfword,
  // or -1
  function automatic int cover_insn(int i);
    for (longint a = b_start[i] - 2; a >= b_start[i] - 6; a -= 2)
    if (index_of.exists(a)) begin
      int k = index_of[a];
      if (prog[k].pair == 2) k--;
      return (span_end(k) >= b_end[i]) ? k : -1;
    end
    return -1;
  endfunction

  // A taken override of block i names its last halfword. It needs an
  // instruction that ends the block, or one from before it that covers the
  // block wholly.
  function automatic bit override_point(int i, output int rel);
    int k = end_insn(i);
    rel = rel_of(b_end[i] - 2, b_start[i]);
    // The branch an override is about never starts in the extra window
    if (k >= 0 && prog[k].pc >= ((b_start[i] >> 5) << 5) + 64) return 1'b0;
    return k >= 0 || cover_insn(i) >= 0;
  endfunction

  // Why the instruction k, delivered in block p, must be followed by a
  // correction: 0 for no correction, 1 for a taken end it reaches without
  // being a jump that ends there, 2 for one of a block it covers wholly, 3
  // for a not-taken override's end it runs past, 4 for rel 32 of a
  // not-taken end on rel 33 that it reaches without ending on rel 33. It is
  // followed through the stored blocks it covers, and at names the block
  // whose end decides.
  function automatic int needs_pd(logic [PTR_W-1:0] p, int k, output logic [PTR_W-1:0] at);
    longint e = span_end(k);
    int last = (prog[k].pair == 1) ? k + 1 : k;
    logic [PTR_W-1:0] q = p;
    at = p;
    if (b_due[p[IDX_W-1:0]] && e > b_end[p[IDX_W-1:0]]) return 2;
    for (int step = 0; step < 4; step++) begin
      int i = q[IDX_W-1:0];
      longint real_end = b_end[i] + (b_extra[i] ? 2 : 0);
      longint window_end = ((b_start[i] >> 5) << 5) + 64;
      if (pos(q) >= live_count()) return 0;
      if (!b_brk[i] && b_end[i] > window_end && e >= window_end) begin
        at = q;
        return (e == b_end[i]) ? 0 : 4;
      end
      if (e < b_end[i]) return 0;
      at = q;
      if (b_brk[i]) begin
        if (b_taken[i]) return (prog[last].jump && e == real_end) ? 0 : (step == 0) ? 1 : 2;
        if (b_bound[i]) return (e == real_end) ? 0 : 3;
        return 0;
      end
      if (e == b_end[i]) return 0;
      q = inc(q);
    end
    return 0;
  endfunction

  // A taken override keeps the block's end, which is stale unless a jump
  // ends there. Any other squash ends the block just past the kept
  // halfword, and a not-taken override's end must be an instruction end.
  task automatic apply_squash(logic [PTR_W-1:0] sp, int sr, logic keep, logic backend,
                              longint target, bit continue_stream, bit taken_end, bit bound);
    int i = sp[IDX_W-1:0];
    squash_expected(sp, sr, keep);
    if (!taken_end) begin
      b_end[i]   = ((b_start[i] >> 5) << 5) + 2 * (sr + keep);
      b_extra[i] = 1'b0;
      if (sr + keep > 32) begin
        b_end[i]   = ((b_start[i] >> 5) << 5) + 64;
        b_extra[i] = 1'b1;
      end
    end
    b_brk[i] = 1'b1;
    b_taken[i] = taken_end;
    b_bound[i] = bound;
    b_due[i] = 1'b0;
    // A tail-only block whose end is no longer taken leaves the covering
    // instruction to the usual rules
    if (!taken_end) b_due[(i == 0) ? DEPTH - 1 : i - 1] = 1'b0;
    tail_from = 0;
    tail = inc(sp);
    if (pos(probe) > pos(tail)) probe = tail;
    pred_pc = target;
    pred_first = 1'b1;
    pred_delay = 2;
    offer_valid = 1'b0;
    squashes++;
  endtask

  // ---------------------------------------------------------------------
  // Micro-op cache model: U2 and U3 registers behind the lookup
  // ---------------------------------------------------------------------

  // Lines behind the lookup: a hit taken in cycle t is offered from t+2,
  // and up to three lines are in flight
  typedef struct {
    longint pc;
    line_t line;
    int due;
  } stage_t;

  stage_t inflight[$];

  // A squash never names a block that an instruction handed over reaches
  // into, because the block's P3 is over before U3 may offer that
  // instruction
  function automatic bit reached(logic [PTR_W-1:0] p);
    int i = p[IDX_W-1:0];
    return last_valid && (pos(last_ptr) >= pos(p) || (last_pc < b_start[i] && b_start[i] < last_end));
  endfunction

  // A block of the line at U3's head for a taken override, whose branch lies
  // in that line and whose micro-ops are not handed over yet
  function automatic bit aim_at_head(output logic [PTR_W-1:0] pick, output int rel);
    longint low;
    longint high;
    logic [PTR_W-1:0] p = commit;
    pick = commit;
    rel  = 0;
    if (inflight.size() == 0 || inflight[0].due > cycle) return 1'b0;
    low  = inflight[0].pc;
    high = low + 2 * inflight[0].line.vb;
    for (int n = 0; n < live_count(); n++) begin
      int i;
      int k;
      if (n > 0) p = inc(p);
      i = p[IDX_W-1:0];
      if (b_brk[i] || reached(p) || b_end[i] <= low || b_start[i] >= high ||
          !override_point(i, rel))
        continue;
      k = end_insn(i);
      if (k < 0) k = cover_insn(i);
      if (prog[k].pc >= low && prog[k].pc < high) begin
        pick = p;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------

  int last_accept;
  int since_squash;
  bit measuring;
  int latency_min;
  int latency_max;
  int latency_count;
  int squash_wait;
  longint squash_target;
  int decoder_corrections;

  // The block being enqueued goes into the FTQ model, once
  task automatic record_offer();
    int i = tail[IDX_W-1:0];
    b_start[i] = offer.start;
    b_end[i]   = ((offer.start >> 5) << 5) + 2 * offer.end_rel;
    // No instruction of a block starts past its second window. A not-taken
    // end keeps rel 33, because the next block starts there.
    if (offer.stale && offer.taken && offer.end_rel > 32) b_end[i] = ((offer.start >> 5) << 5) + 64;
    b_brk[i]   = offer.taken;
    b_taken[i] = offer.taken;
    b_bound[i] = 1'b0;
    b_extra[i] = offer.stale && offer.taken && offer.end_rel > 32;
    b_due[i]   = offer.due;
    b_first[i] = pred_first;
    if (pred_first) stream_count++;
    b_stream[i] = stream_count;
  endtask

  task automatic drive_inputs();
    int roll;
    // P2 register of the block enqueued in the cycle before
    p2_valid = !rst && p2_next_valid;
    p2_ptr = p2_next_ptr;
    p2_start = p2_next.start[VA_W-1:0];
    p2_end_rel = p2_next.end_rel[REL_W-1:0];
    p2_taken = p2_next.taken;

    // Squash: the correction the DUT asks for, or a random one
    sq_valid = 1'b0;
    sq_backend = 1'b0;
    sq_keep = 1'b1;
    sq_src = `BR_SQSRC_OVERRIDE;
    sq_taken = 1'b0;
    sq_ptr = '0;
    sq_rel = '0;
    if (!rst && pd_valid && pos(pd_ptr) < live_count()) begin
      sq_valid = 1'b1;
      sq_ptr   = pd_ptr;
      sq_rel   = pd_rel;
      sq_src   = `BR_SQSRC_PREDECODE;
    end else if (!rst && !pd_valid) begin
      roll = $urandom_range(0, 999);
      if (latency_mode) begin
        if (squash_wait == 0 && last_valid) begin
          sq_valid = 1'b1;
          sq_backend = 1'b1;
          sq_src = `BR_SQSRC_BACKEND;
          sq_ptr = last_ptr;
          sq_rel = rel_of(last_pc, b_start[last_ptr[IDX_W-1:0]]);
        end
      end else if (roll < backend_rate && last_valid && pos(last_ptr) < live_count()) begin
        sq_valid = 1'b1;
        sq_backend = 1'b1;
        sq_keep = $urandom_range(0, 1);
        sq_src = `BR_SQSRC_BACKEND;
        sq_ptr = last_ptr;
        sq_rel = rel_of(last_pc, b_start[last_ptr[IDX_W-1:0]]);
      end else if (roll < backend_rate + squash_rate && live_count() > 1) begin
        // Front-end squash at an instruction of a queued block
        logic [PTR_W-1:0] p = commit;
        int k;
        int i;
        int rel;
        int aim_rel;
        logic [PTR_W-1:0] aim_ptr;
        bit ok;
        bit decoder_pd;
        int steps = $urandom_range(0, live_count() - 1);
        for (int n = 0; n < steps; n++) p = inc(p);
        i = p[IDX_W-1:0];

        // The decoder corrects a stale end in the part of a probed block
        // that it serves, and the stream goes on right after the kept
        // instruction. U1 may still be short of that part.
        decoder_pd = pos(p) < pos(probe) && !b_present[i] && $urandom_range(0, 99) < decoder_pd_pct;
        if (!decoder_pd && override_u3_pct > 0 && $urandom_range(0, 99) < override_u3_pct &&
            aim_at_head(aim_ptr, aim_rel)) begin
          p = aim_ptr;
          i = p[IDX_W-1:0];
          rel = aim_rel;
          sq_taken = 1'b1;
        end
        k = first_at_or_after(decoder_pd ? b_uncovered[i] : b_start[i]);
        if (decoder_pd && k >= 0 && prog[k].pair == 1) k++;
        ok = k >= 0 && prog[k].pc < b_end[i];

        if (decoder_pd) begin
          if (ok) rel = rel_of(prog[k].pc, b_start[i]);
        end else if (sq_taken) begin
          ok = 1'b1;
        end else if (override_taken_pct > 0 && !b_brk[i] && override_point(
                i, rel
            ) && $urandom_range(
                0, 99
            ) < override_taken_pct) begin
          // An override that makes a not-taken end taken names the block's
          // last halfword, as if the instruction at the end were the branch
          ok = 1'b1;
          sq_taken = 1'b1;
        end else if (nt_override_pct > 0 && b_brk[i] && b_taken[i] &&
                     $urandom_range(0, 99) < nt_override_pct) begin
          // A not-taken override keeps the whole block
          ok  = 1'b1;
          rel = b_extra[i] ? rel_of(b_end[i], b_start[i]) : rel_of(b_end[i] - 2, b_start[i]);
        end else if (b_brk[i] && b_taken[i]) begin
          // Or an override as the FTQ makes it: a taken end turns not taken
          ok  = 1'b1;
          rel = b_extra[i] ? rel_of(b_end[i], b_start[i]) : rel_of(b_end[i] - 2, b_start[i]);
        end else if (!b_brk[i] && override_point(i, rel)) begin
          // and a not-taken end turns taken at its branch
          ok = 1'b1;
          sq_taken = 1'b1;
        end else begin
          ok = 1'b0;
        end

        // An override comes in the block's P3, after its P2 write
        if (!decoder_pd && p2_valid && p2_ptr == p) ok = 1'b0;

        if (ok && !reached(p)) begin
          sq_valid = 1'b1;
          sq_ptr   = p;
          sq_rel   = rel;
          if (sq_taken) taken_overrides++;
          if (decoder_pd) begin
            sq_src = `BR_SQSRC_PREDECODE;
            squash_target = prog[k].pc + prog[k].len;
            decoder_corrections++;
          end
        end else begin
          sq_taken = 1'b0;
        end
      end
    end

    // Predictor: the block in P1 is enqueued or held, and P0 sends the
    // next one into P1 once it is free. Some P0 reads die on the way, like
    // those a P1 re-steer kills.
    p1_valid = !rst && offer_valid;
    enq_valid = p1_valid && !sq_valid && (latency_mode || ($urandom_range(0, 99) < enq_pct));
    enq_ready = !rst && live_count() < DEPTH;
    p0_real = !rst && !sq_valid && pred_delay <= 1 && (!offer_valid || (enq_valid && enq_ready));
    p0_valid = p0_real;
    p0_pc = (offer_valid && enq_valid && enq_ready) ? offer.next_pc[VA_W-1:0] : pred_pc[VA_W-1:0];
    if (!rst && !p0_real && (sq_valid || !offer_valid || (enq_valid && enq_ready)) && !latency_mode && !loop_mode &&
        $urandom_range(0, 99) < junk_p0_pct) begin
      p0_valid = 1'b1;
      p0_pc = random_target()[VA_W-1:0];
      junk_p0s++;
    end
    tail_ptr  = tail;
    probe_ptr = probe;

    // Probe result for the stored block at the probe pointer
    pr_valid = 1'b0;
    pr_ptr = probe;
    pr_present = 1'b0;
    pr_uncovered_pc = '0;
    if (!rst && !sq_valid && (latency_mode || $urandom_range(0, 99) < probe_pct)) begin
      if (pos(probe) < live_count()) pr_valid = 1'b1;
    end
    if (pr_valid) begin
      probe_block(probe);
      pr_present = b_present[probe[IDX_W-1:0]];
      pr_uncovered_pc = b_uncovered[probe[IDX_W-1:0]][VA_W-1:0];
    end

    // Micro-op cache
    ul_ready = !rst && inflight.size() < 3 &&
        (latency_mode || $urandom_range(0, 99) < ul_ready_pct);
    ud_valid = 1'b0;
    ud_pc = '0;
    ud_count = '0;
    ud_uop = '0;
    if (!rst && inflight.size() > 0 && inflight[0].due <= cycle) begin
      ud_valid = 1'b1;
      ud_pc = inflight[0].pc[VA_W-1:0];
      ud_count = inflight[0].line.count[`BR_UOC_COUNT_W-1:0];
      for (int lane = 0; lane < LANES; lane++)
      ud_uop[lane*UOP_W+:UOP_W] = inflight[0].line.uop[lane];
    end
    u3_ready = latency_mode ? 1'b1 : ($urandom_range(0, 99) < ready_pct);
  endtask

  task automatic respond_lookup();
    ul_hit = 1'b0;
    ul_vb  = '0;
    if (ul_valid && line_at(longint'(ul_pc))) begin
      ul_hit = 1'b1;
      ul_vb  = lines[longint'(ul_pc)].vb[`BR_UOC_VB_W-1:0];
    end
  endtask

  // Lanes the merge takes; a lane cut by this cycle's squash is dropped
  task automatic check_lanes();
    if (!(u3_ready && u3_valid[0])) return;
    last_accept = cycle;
    if (measuring) begin
      if (since_squash < latency_min) latency_min = since_squash;
      if (since_squash > latency_max) latency_max = since_squash;
      latency_count++;
      measuring = 1'b0;
      if (latency_mode && since_squash != 4)
        fail($sformatf(
             "redirect to first U3 lane took %0d cycles (block %h to %h, line vb %0d)",
             since_squash,
             b_start[u3_ptr[IDX_W-1:0]],
             b_end[u3_ptr[IDX_W-1:0]],
             lines.exists(
                 b_start[u3_ptr[IDX_W-1:0]]
             ) ? lines[b_start[u3_ptr[IDX_W-1:0]]].vb : -1
             ));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (u3_valid[lane]) begin
        logic [PTR_W-1:0] p = u3_ptr[lane*PTR_W+:PTR_W];
        longint pc = longint'(u3_pc[lane*VA_W+:VA_W]);
        logic [59:0] u = u3_uop[lane*UOP_W+:60];
        lanes_seen++;
        if (sq_valid && (sq_backend || removed_by(
                p, rel_of(pc, b_start[p[IDX_W-1:0]]), sq_ptr, sq_rel, sq_keep
            )))
          continue;
        if (expected.size() == 0) begin
          fail($sformatf("lane %0d: unexpected micro-op ptr %h pc %h", lane, p, pc));
        end else if (expected[0].ptr != p || expected[0].pc != pc || (expected[0].uop & CMP_MASK) != (u & CMP_MASK)) begin
          fail($sformatf(
               "lane %0d: got ptr %h pc %h uop %h, expected ptr %h pc %h uop %h",
               lane,
               p,
               pc,
               u,
               expected[0].ptr,
               expected[0].pc,
               expected[0].uop
               ));
          expected.pop_front();
        end else begin
          expected.pop_front();
          delivered++;
          last_ptr = p;
          last_pc = pc;
          last_valid = 1'b1;
          if (index_of.exists(pc)) begin
            handed_t h;
            h.ptr = p;
            h.k = index_of[pc];
            last_end = span_end(h.k);
            if (u[`BR_UOP_LAST]) handed.push_back(h);
          end
        end
      end
    end
  endtask

  // An instruction handed over that reaches a stale end must be followed by
  // a correction for it, also when a squash comes in the same cycle. We
  // count those that a younger squash leaves, and those whose end a taken
  // override of this cycle makes stale, by the length of the instruction
  // at that end.
  task automatic judge_handed();
    foreach (handed[n]) begin
      logic [PTR_W-1:0] p = handed[n].ptr;
      logic [PTR_W-1:0] at;
      int k = handed[n].k;
      int last = (prog[k].pair == 1) ? k + 1 : k;
      int why;
      if (pos(p) >= live_count()) continue;
      why = needs_pd(p, k, at);
      if (why == 0) continue;
      if (trace_from >= 0 && cycle >= trace_from) $display("%0d judge ptr %h k %0d pc %h len %0d pair %0d e %h why %0d at %h end %h brk %0d taken %0d bound %0d", cycle, p, k, prog[k].pc, prog[k].len, prog[k].pair, span_end(k), why, at, b_end[at[IDX_W-1:0]], b_brk[at[IDX_W-1:0]], b_taken[at[IDX_W-1:0]], b_bound[at[IDX_W-1:0]]);
      if (sq_valid && sq_taken && sq_src == `BR_SQSRC_OVERRIDE && at == sq_ptr) begin
        if (prog[last].len == 4) own_cycle_long++;
        else own_cycle_short++;
      end else if (sq_valid) begin
        stale_in_squash++;
      end
      if (why == 2) tail_cover++;
      if (why == 3) past_break++;
      if (why == 4) nt_extra_cuts++;
      pd_due = 1'b1;
      pd_due_ptr = p;
      pd_due_rel = rel_of(prog[last].pc, b_start[p[IDX_W-1:0]]);
      pd_due_cycle = cycle + (sq_valid ? 5 : 4);
    end
    handed.delete();
  endtask

  // A late miss must name a PC the plan gave to the cache and that has no
  // line now; the decoder then serves the rest of that stream
  task automatic check_late_miss();
    int at = -1;
    int stream;
    item_t kept[$];
    if (!lm_valid) return;
    late_misses++;
    foreach (expected[n])
      if (at < 0 && expected[n].ptr == lm_ptr && expected[n].pc == longint'(lm_pc)) at = n;
    if (at < 0) begin
      fail($sformatf("late miss at ptr %h pc %h names no expected micro-op", lm_ptr, lm_pc));
      return;
    end
    if (lines.exists(longint'(lm_pc))) fail($sformatf("late miss at %h, which has a line", lm_pc));
    stream = expected[at].stream;
    foreach (expected[n]) if (n < at || expected[n].stream != stream) kept.push_back(expected[n]);
    expected = kept;
    killed_stream[stream] = 1'b1;
    b_present[lm_ptr[IDX_W-1:0]] = 1'b0;
    b_uncovered[lm_ptr[IDX_W-1:0]] = longint'(lm_pc);
  endtask

  // A predecode request must name the instruction that reaches a stale end
  task automatic check_correction();
    int i;
    longint base;
    longint e;
    int k;
    int first;
    logic [PTR_W-1:0] at;
    // Only a squash at or before the stale end answers it
    if (pd_due && sq_valid && !(sq_src == `BR_SQSRC_PREDECODE && pd_valid && pd_ptr == pd_due_ptr) &&
        (sq_backend || pos(sq_ptr) < pos(pd_due_ptr) ||
         (sq_ptr == pd_due_ptr && int'(sq_rel) <= pd_due_rel)))
      pd_due = 1'b0;
    if (pd_due && cycle > pd_due_cycle) begin
      fail($sformatf("no predecode correction for the stale end of block %h", pd_due_ptr));
      pd_due = 1'b0;
    end
    if (!(pd_valid && sq_valid && sq_src == `BR_SQSRC_PREDECODE)) return;
    pd_due = 1'b0;
    corrections++;
    i = pd_ptr[IDX_W-1:0];
    base = (b_start[i] >> 5) << 5;
    e = b_end[i];
    // The instruction that reaches rel 32 of a not-taken end on rel 33
    if (!b_brk[i] && e > base + 64) e = base + 64;
    k = first_at_or_after(b_start[i]);
    while (k >= 0 && prog[k].pc + prog[k].len < e) k++;
    first = (k >= 0 && prog[k].pair == 2) ? k - 1 : k;
    // The request names the second instruction of a pair
    if (k >= 0 && prog[k].pair == 1) k++;
    if (first < 0 || needs_pd(pd_ptr, first, at) == 0)
      fail($sformatf(
           "predecode request for block %h [%h, %h) brk %0d, whose end is not stale: rel %0d end %0d target %h",
           pd_ptr,
           b_start[i],
           b_end[i],
           b_brk[i],
           pd_rel,
           pd_end_rel,
           pd_target
           ));
    else if (k < 0 || pd_rel != rel_of(
            prog[k].pc, b_start[i]
        ) || pd_end_rel != int'((prog[k].pc + prog[k].len - base) >> 1) ||
            longint'(pd_target) != prog[k].pc + prog[k].len)
      fail($sformatf(
           "predecode request rel %0d end %0d target %h does not match the instruction at %h",
           pd_rel,
           pd_end_rel,
           pd_target,
           (k < 0) ? 0 : prog[k].pc
           ));
  endtask

  task automatic trace_cycle();
    if (sq_valid)
      $display(
          "%0d sq ptr %h rel %0d keep %0d be %0d src %0d taken %0d block [%h, %h)",
          cycle,
          sq_ptr,
          sq_rel,
          sq_keep,
          sq_backend,
          sq_src,
          sq_taken,
          b_start[sq_ptr[IDX_W-1:0]],
          b_end[sq_ptr[IDX_W-1:0]]
      );
    if (enq_valid && enq_ready && !sq_valid)
      $display(
          "%0d enq %h start %h end_rel %0d taken %0d stale %0d",
          cycle,
          tail,
          offer.start,
          offer.end_rel,
          offer.taken,
          offer.stale
      );
    if (p0_valid) $display("%0d p0 %h real %0d", cycle, p0_pc, p0_real);
    if (pr_valid && !sq_valid)
      $display("%0d pr %h present %0d unc %h", cycle, pr_ptr, pr_present, pr_uncovered_pc);
    if (ul_valid && ul_ready)
      $display("%0d lookup %h ptr %h hit %0d vb %0d", cycle, ul_pc, dut.u1_ptr_reg, ul_hit, ul_vb);
    if (ud_valid)
      $display(
          "%0d ud %h count %0d ready %0d flush %0d first %0d",
          cycle,
          ud_pc,
          ud_count,
          ud_ready,
          ud_flush,
          dut.u_cut.first_lane_reg
      );
    if (u3_ready && u3_valid[0])
      for (int l = 0; l < LANES; l++)
        if (u3_valid[l])
          $display(
              "%0d   lane %0d ptr %h pc %h", cycle, l, u3_ptr[l*PTR_W+:PTR_W], u3_pc[l*VA_W+:VA_W]
          );
    if (lm_valid) $display("%0d lm %h %h", cycle, lm_ptr, lm_pc);
  endtask

  task automatic update_state();
    if (trace_from >= 0 && cycle >= trace_from) trace_cycle();
    // Transactions of this cycle, in the order the hardware sees them
    check_lanes();
    check_late_miss();
    check_correction();

    // Micro-op cache pipeline
    if (ul_valid && ul_ready) begin
      lookups++;
      if (ul_hit) hits++;
      if (dut.u1_start_reg) p1_lookups++;
    end
    // A flush drops the lines in flight but not a lookup of the same cycle
    begin
      if (ud_flush) inflight.delete();
      else if (ud_ready) void'(inflight.pop_front());
      if (ul_valid && ul_ready && ul_hit) begin
        stage_t taken;
        taken.pc   = longint'(ul_pc);
        taken.line = lines[longint'(ul_pc)];
        taken.due  = cycle + 2;
        inflight.push_back(taken);
        // A line replaced right after its fetch, possibly before its probe
        if ($urandom_range(0, 999) < steal_rate) begin
          lines.delete(longint'(ul_pc));
          steals++;
        end
      end
    end

    // FTQ
    if (sq_valid) begin
      apply_squash(sq_ptr, sq_rel, sq_keep, sq_backend,
                   (sq_src != `BR_SQSRC_PREDECODE) ?
                   random_target() : pd_valid ? longint'(pd_target) : squash_target,
                   sq_src == `BR_SQSRC_PREDECODE, sq_taken,
                   !sq_backend && sq_src == `BR_SQSRC_OVERRIDE && !sq_taken);
      if (sq_backend) begin
        expected.delete();
        measuring = 1'b1;
        since_squash = 0;
        squash_wait = 60;
      end
    end else begin
      if (enq_valid && enq_ready) begin
        record_offer();
        p2_next.start = offer.start;
        p2_next.end_rel = offer.end_rel;
        p2_next.taken = offer.taken;
        p2_next_ptr = tail;
        pred_first = offer.taken;
        pred_pc = offer.next_pc;
        offer_valid = 1'b0;
        tail = inc(tail);
      end
      if (pr_valid) probe = inc(probe);
      if (p0_real) begin
        offer = make_block(pred_pc);
        offer_valid = 1'b1;
      end
    end
    judge_handed();

    // P2 register of the enqueue, seen from the next cycle
    p2_next_valid = !rst && enq_valid && enq_ready && !sq_valid;
    if (pred_delay > 0) pred_delay--;
    if (squash_wait > 0) squash_wait--;
    since_squash++;

    while (fill_due.size() > 0 && fill_due[0] <= cycle) begin
      if (!lines.exists(fill_pc[0])) begin
        build_line(fill_pc[0]);
        fills++;
      end
      void'(fill_pc.pop_front());
      void'(fill_due.pop_front());
    end

    // Evict a line of a probed block that the cache path has not fetched yet
    if (!latency_mode && $urandom_range(0, 999) < evict_rate && expected.size() > 4) begin
      item_t it = expected[$urandom_range(2, expected.size()-1)];
      if (lines.exists(it.pc)) begin
        lines.delete(it.pc);
        evictions++;
      end
    end

    // Commit the oldest block once the DUT has left it and its micro-ops
    // are delivered. A skipped micro-op shows as a lane mismatch instead. A
    // correction held back for a cycle behind a squash still holds the block.
    begin
      bit pending = 1'b0;
      logic [PTR_W-1:0] head = dut.u_cut.sh_ptr_reg[PTR_W-1:0];
      bit left = live_count() > 0 && pos(
          probe
      ) > 0 && pos(
          dut.u1_ptr_reg
      ) > 0 && !dut.stop_pending_reg && (dut.u_cut.sh_valid_reg == '0 || pos(
          head
      ) > 0) && !(dut.pd_pending_reg && pos(
          pd_ptr
      ) == 0);
      foreach (expected[n]) if (expected[n].ptr == commit) pending = 1'b1;
      if (left && !pending && $urandom_range(0, 99) < commit_pct) begin
        if (last_valid && last_ptr == commit) last_valid = 1'b0;
        commit = inc(commit);
      end
    end
  endtask

  // Reset in mid-traffic: every model starts over with the DUT, and the
  // predictor offers a block in the first cycle after reset
  task automatic reset_mid_traffic();
    rst = 1'b1;
    repeat (3) begin
      @(negedge clk);
      drive_inputs();
    end
    tail   = '0;
    commit = '0;
    probe  = '0;
    expected.delete();
    inflight.delete();
    handed.delete();
    tail_from = 0;
    pd_due = 1'b0;
    pred_pc = random_target();
    pred_first = 1'b1;
    pred_delay = 0;
    offer_valid = 1'b0;
    p2_next_valid = 1'b0;
    last_valid = 1'b0;
    measuring = 1'b0;
    fill_pc.delete();
    fill_due.delete();
    resets++;
    last_accept   = cycle;
    release_reset = 1'b1;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("enq_pct=%d", enq_pct));
    void'($value$plusargs("probe_pct=%d", probe_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("line_pct=%d", line_pct));
    void'($value$plusargs("squash_rate=%d", squash_rate));
    void'($value$plusargs("decoder_pd_pct=%d", decoder_pd_pct));
    void'($value$plusargs("override_taken_pct=%d", override_taken_pct));
    void'($value$plusargs("extra_stale_pct=%d", extra_stale_pct));
    void'($value$plusargs("nt_extra_pct=%d", nt_extra_pct));
    void'($value$plusargs("min_nt_extra_cuts=%d", min_nt_extra_cuts));
    void'($value$plusargs("backend_rate=%d", backend_rate));
    void'($value$plusargs("evict_rate=%d", evict_rate));
    void'($value$plusargs("jump_pct=%d", jump_pct));
    void'($value$plusargs("end_pct=%d", end_pct));
    void'($value$plusargs("stale_pct=%d", stale_pct));
    void'($value$plusargs("fill_pct=%d", fill_pct));
    void'($value$plusargs("steal_rate=%d", steal_rate));
    void'($value$plusargs("latency=%d", latency_mode));
    void'($value$plusargs("loop=%d", loop_mode));
    void'($value$plusargs("loop_align=%d", loop_align));
    void'($value$plusargs("min_rate=%d", min_rate));
    void'($value$plusargs("fuse_pct=%d", fuse_pct));
    void'($value$plusargs("min_uops=%d", min_uops));
    void'($value$plusargs("junk_p0_pct=%d", junk_p0_pct));
    void'($value$plusargs("debug=%d", debug));
    void'($value$plusargs("taken_pct=%d", taken_pct));
    void'($value$plusargs("mid_reset=%d", mid_reset));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("min_stale_in_squash=%d", min_stale_in_squash));
    void'($value$plusargs("override_u3_pct=%d", override_u3_pct));
    void'($value$plusargs("nt_override_pct=%d", nt_override_pct));
    void'($value$plusargs("pair_stale_pct=%d", pair_stale_pct));
    void'($value$plusargs("nt_stale_pct=%d", nt_stale_pct));
    void'($value$plusargs("tail_pct=%d", tail_pct));
    void'($value$plusargs("tail_taken_pct=%d", tail_taken_pct));
    void'($value$plusargs("min_own_cycle=%d", min_own_cycle));
    void'($value$plusargs("min_past_break=%d", min_past_break));
    void'($value$plusargs("min_tail_cover=%d", min_tail_cover));
    if (latency_mode) begin
      line_pct   = 100;
      stale_pct  = 0;
      steal_rate = 0;
    end

    if (loop_mode) begin
      line_pct = 100;
      stale_pct = 0;
      steal_rate = 0;
      evict_rate = 0;
      squash_rate = 0;
      backend_rate = 0;
      enq_pct = 100;
      probe_pct = 100;
      ready_pct = 100;
      ul_ready_pct = 100;
      commit_pct = 100;
      build_loop();
    end else begin
      build_program(3000);
    end
    tail = '0;
    commit = '0;
    probe = '0;
    pred_pc = prog[0].pc;
    pred_first = 1'b1;
    pred_delay = 0;
    offer_valid = 1'b0;
    p2_next_valid = 1'b0;
    inflight.delete();
    latency_min = 1000;
    latency_max = 0;
    squash_wait = 40;
    ul_hit = 1'b0;
    ul_vb = '0;

    rst = 1'b1;
    repeat (4) begin
      @(negedge clk);
      drive_inputs();
    end
    @(negedge clk);
    rst = 1'b0;
    last_accept = 0;

    for (cycle = 0; cycle < cycles; cycle++) begin
      if (mid_reset != 0 && cycle != 0 && (cycle % (cycles / (mid_reset + 1)) == 0))
        reset_mid_traffic();
      @(negedge clk);
      if (release_reset) rst = 1'b0;
      release_reset = 1'b0;
      drive_inputs();
      #1;
      respond_lookup();
      #3;
      update_state();
      if (cycle == 200) loop_base_count = delivered;
      if (debug && cycle % debug == 0)
        $display(
            "cycle %0d: delivered %0d expected %0d tail %h commit %h probe %h u1 %h seek %0d start %0d tried %0d halt %0d sh %b",
            cycle,
            delivered,
            expected.size(),
            tail,
            commit,
            probe,
            dut.u1_ptr_reg,
            dut.u1_seek_reg,
            dut.u1_start_reg,
            dut.u1_tried_reg,
            dut.u1_halt,
            dut.u_cut.sh_valid_reg
        );
      if (expected.size() == 0) last_accept = cycle;
      if (cycle - last_accept > STALL_LIMIT) begin
        fail($sformatf(
             "no micro-op taken for %0d cycles, %0d expected", STALL_LIMIT, expected.size()));
        break;
      end
    end

    $display("tb_seluoc: %0d micro-ops delivered in %0d cycles, %0d lanes offered, %0d squashes,",
             delivered, cycles, lanes_seen, squashes);
    $display(
        "  %0d late misses after %0d evictions, %0d lines replaced after their fetch, %0d filled after their probe,",
        late_misses, evictions, steals, fills);
    $display(
        "  %0d predecode corrections from U3 and %0d from the decoder, %0d resets in traffic, %0d lookups with %0d hits",
        corrections, decoder_corrections, resets, lookups, hits);
    $display("  %0d lookups in P1 at a stream start, %0d P0 reads that died before P1", p1_lookups,
             junk_p0s);
    $display("  %0d stale ends handed over in a squash cycle that kept them", stale_in_squash);
    $display("  %0d overrides that made a block's end taken, %0d stale ends in the extra window",
             taken_overrides, extra_stale);
    $display(
        "  %0d stale ends made by a taken override in the cycle U3 handed them over (%0d 32-bit, %0d 16-bit)",
        own_cycle_long + own_cycle_short, own_cycle_long, own_cycle_short);
    $display(
        "  %0d instructions past a not-taken override's end, %0d across a taken end of a block they cover",
        past_break, tail_cover);
    $display(
        "  %0d not-taken ends on rel 33 with an instruction on rel 32, %0d instructions corrected there",
        nt_extra_blocks, nt_extra_cuts);
    if (stale_in_squash < min_stale_in_squash)
      fail($sformatf("only %0d stale ends handed over in a squash cycle", stale_in_squash));
    if (own_cycle_long < min_own_cycle || own_cycle_short < min_own_cycle)
      fail($sformatf("too few stale ends made in the cycle U3 handed them over"));
    if (past_break < min_past_break)
      fail($sformatf("only %0d instructions past a not-taken override's end", past_break));
    if (nt_extra_cuts < min_nt_extra_cuts)
      fail($sformatf("only %0d instructions that reach rel 32 of a not-taken end on rel 33",
                     nt_extra_cuts));
    if (tail_cover < min_tail_cover)
      fail($sformatf("only %0d instructions across a taken end of a block they cover", tail_cover));
    $display("  redirect to first lane %0d to %0d cycles over %0d back-end squashes", latency_min,
             latency_max, latency_count);
    if (min_uops < 0) min_uops = cycles / 4;
    if (delivered < min_uops) fail($sformatf("only %0d micro-ops delivered", delivered));
    if (loop_mode) begin
      automatic int rate = (delivered - loop_base_count) * 100 / (cycles - 201);
      $display("loop head %0d bytes into a window: %0d.%02d micro-ops per cycle", loop_align,
               rate / 100, rate % 100);
      if (rate < min_rate)
        fail($sformatf("loop rate below %0d.%02d", min_rate / 100, min_rate % 100));
    end
    if (failed != 0) $fatal(1, "tb_seluoc failed");
    $display("PASS tb_seluoc");
    $finish;
  end

endmodule
