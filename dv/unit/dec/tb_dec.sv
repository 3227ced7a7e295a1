// Decoder unit testbench: the selector, cache and FTQ around br_dec
`include "br_defs.vh"

module tb_dec;

  localparam int LANES = `BR_DEC_WIDTH;
  localparam int PW = `BR_FTQ_PTR_W;
  localparam int RW = `BR_REL_W;
  localparam int VW = `BR_VA_W;
  localparam int UW = `BR_UOP_W;
  localparam int WATCHDOG_IDLE = 3000;
  localparam int MAX_CYCLES = 400000;
  localparam longint unsigned PAGE_WINDOWS = 128;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // Squash bus
  logic sq_valid, sq_keep, sq_backend, sq_taken, sq_override;
  logic [PW-1:0] sq_ptr;
  logic [RW-1:0] sq_rel;

  // Squash chosen by the bench, merged with the one the FTQ makes from pd
  logic tb_sq_valid, tb_sq_keep, tb_sq_backend, tb_sq_taken, tb_sq_override;
  logic [PW-1:0] tb_sq_ptr;
  logic [RW-1:0] tb_sq_rel;

  // Descriptor push and demand response
  logic fb_push, fb_two, fb_stream, fb_brk, fb_taken, fb_last, fb_drop;
  logic [3:0] fb_space;
  logic [PW-1:0] fb_ptr;
  logic [`BR_WADDR_W-1:0] fb_win;
  logic [VW-1:0] fb_start;
  logic [RW-1:0] fb_end_rel;
  logic [`BR_FAULT_W-1:0] fb_fault;
  logic fb_bypass;
  logic fb_shift;
  logic bv_valid, bv_drop, bv_enq, bv_brk;
  logic [RW-1:0] bv_end_rel;
  logic dm_resp_valid;
  logic [`BR_LINE_W-1:0] dm_resp_data;
  logic [2*`BR_FAULT_W-1:0] dm_resp_fault;

  // Outputs
  logic [LANES-1:0] d4_valid;
  logic [LANES*UW-1:0] d4_uop;
  logic [LANES*VW-1:0] d4_pc;
  logic [LANES*PW-1:0] d4_ptr;
  logic d4_ready;
  logic pd_valid;
  logic [PW-1:0] pd_ptr;
  logic [RW-1:0] pd_rel, pd_end_rel;
  logic [VW-1:0] pd_target;
  logic nocache_all;
  logic [LANES-1:0] fbo_valid, fbo_taken, fbo_entry, fbo_cacheable;
  logic [LANES*UW-1:0] fbo_uop;
  logic [LANES*VW-1:0] fbo_pc;
  logic idle;

  // Read frame of each FTQ index: the first window read, and whether that is
  // the block's second window
  bit frame_known[1<<PW];
  bit frame_shift[1<<PW];
  longint unsigned frame_win[1<<PW];
  int frame_blk[1<<PW];

  // A correction that meets an override of its own block is applied by the
  // FTQ one cycle after the override, so the bench holds it for a cycle
  bit pd_defer;
  logic pd_late_valid;
  logic [PW-1:0] pd_late_ptr;
  logic [RW-1:0] pd_late_rel, pd_late_end_rel;
  logic [VW-1:0] pd_late_target;

  always_ff @(posedge clk) begin
    pd_late_valid <= !rst && pd_defer;
    if (pd_defer) begin
      pd_late_ptr     <= pd_ptr;
      pd_late_rel     <= pd_rel;
      pd_late_end_rel <= pd_end_rel;
      pd_late_target  <= pd_target;
    end
  end

  // Correction the FTQ takes in this cycle
  logic cor_valid;
  logic [PW-1:0] cor_ptr;
  logic [RW-1:0] cor_rel, cor_end_rel;
  logic [VW-1:0] cor_target;
  assign cor_valid = pd_late_valid || pd_valid;
  assign cor_ptr = pd_late_valid ? pd_late_ptr : pd_ptr;
  assign cor_rel = pd_late_valid ? pd_late_rel : pd_rel;
  assign cor_end_rel = pd_late_valid ? pd_late_end_rel : pd_end_rel;
  assign cor_target = pd_late_valid ? pd_late_target : pd_target;

  // The FTQ registers a correction in the extra window as one that keeps
  // the second window's last halfword
  logic [RW-1:0] pd_extra_rel;
  logic pd_extra;
  always_comb begin
    pd_extra_rel = frame_shift[cor_ptr] ? RW'(16) : RW'(32);
    pd_extra = cor_valid && (cor_rel >= pd_extra_rel);
    if (pd_late_valid || (pd_valid && !tb_sq_valid)) begin
      sq_valid   = 1'b1;
      sq_ptr     = cor_ptr;
      sq_rel     = pd_extra ? pd_extra_rel - 1'b1 : cor_rel;
      sq_keep    = 1'b1;
      sq_backend = 1'b0;
      sq_taken   = 1'b0;
      sq_override = 1'b0;
    end else begin
      sq_valid   = tb_sq_valid;
      sq_ptr     = tb_sq_ptr;
      sq_rel     = tb_sq_rel;
      sq_keep    = tb_sq_keep;
      sq_backend = tb_sq_backend;
      sq_taken   = tb_sq_taken;
      sq_override = tb_sq_override;
    end
  end

  // The selector hands the decoder each squash from its registers, one
  // cycle after the bus
  logic dsq_valid, dsq_keep, dsq_backend, dsq_taken, dsq_brk;
  logic [PW-1:0] dsq_ptr;
  logic [RW-1:0] dsq_rel;

  always_ff @(posedge clk) begin
    dsq_valid <= !rst && sq_valid;
    if (sq_valid) begin
      dsq_ptr     <= sq_ptr;
      dsq_rel     <= sq_rel;
      dsq_keep    <= sq_keep;
      dsq_backend <= sq_backend;
      dsq_taken   <= sq_taken && sq_override;
      dsq_brk     <= sq_override;
    end
  end

  br_dec dut (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (sq_valid),
      .dsq_miss     (1'b0),
      .dsq_valid    (dsq_valid),
      .dsq_ptr      (dsq_ptr),
      .dsq_rel      (dsq_rel),
      .dsq_keep     (dsq_keep),
      .dsq_backend  (dsq_backend),
      .dsq_brk      (dsq_brk),
      .dsq_taken    (dsq_taken),
      .fb_push      (fb_push),
      .fb_space     (fb_space),
      .fb_ptr       (fb_ptr),
      .fb_win       (fb_win),
      .fb_two       (fb_two),
      .fb_stream    (fb_stream),
      .fb_start     (fb_start),
      .fb_end_rel   (fb_end_rel),
      .fb_brk       (fb_brk),
      .fb_taken     (fb_taken),
      .fb_last      (fb_last),
      .fb_drop      (fb_drop),
      .fb_fault     (fb_fault),
      .fb_bypass    (fb_bypass),
      .fb_shift     (fb_shift),
      .bv_valid     (bv_valid),
      .bv_drop      (bv_drop),
      .bv_enq       (bv_enq),
      .bv_end_rel   (bv_end_rel),
      .bv_brk       (bv_brk),
      .dm_resp_valid(dm_resp_valid),
      .dm_resp_data (dm_resp_data),
      .dm_resp_fault(dm_resp_fault),
      .d4_valid     (d4_valid),
      .d4_uop       (d4_uop),
      .d4_pc        (d4_pc),
      .d4_ptr       (d4_ptr),
      .d4_ready     (d4_ready),
      .pd_valid     (pd_valid),
      .pd_ptr       (pd_ptr),
      .pd_rel       (pd_rel),
      .pd_end_rel   (pd_end_rel),
      .pd_target    (pd_target),
      .nocache_all  (nocache_all),
      .fbo_valid    (fbo_valid),
      .fbo_uop      (fbo_uop),
      .fbo_pc       (fbo_pc),
      .fbo_taken    (fbo_taken),
      .fbo_entry    (fbo_entry),
      .fbo_cacheable(fbo_cacheable),
      .idle         (idle)
  );

  // Vector contents
  bit [255:0] mem[longint unsigned];
  int unsigned win_fault[longint unsigned];
  longint unsigned blk_start[$];
  longint unsigned blk_end[$];
  longint unsigned blk_target[$];
  bit blk_brk[$];
  // Micro-BTB end of a block, by its start, where it differs from the BTB's
  longint unsigned guess_end[longint unsigned];
  bit guess_brk[longint unsigned];
  // Blocks that the micro-op cache serves: never read, and their micro-ops
  // are not in the decoder's stream
  bit cached_block[longint unsigned];
  // Blocks whose end an override changes, by start: 1 makes it taken at a
  // one-halfword branch, 2 at a two-halfword branch, and 0 makes a block
  // pushed taken not taken. 3 and 4 are taken overrides at a one- and a
  // two-halfword branch of a block pushed taken, as when P3 agrees with a
  // stale P1 end. Every override names the block's last halfword, keeps the
  // block's end and marks it a break.
  int override_kind[longint unsigned];
  // Blocks whose decoder stream is woken at a PC in their second window,
  // behind the micro-op cache's lines
  longint unsigned wake_pc[longint unsigned];
  bit override_armed = 1'b0;
  int override_ptr;
  int override_rel;
  bit override_taken;
  int override_count = 0;
  // When the override comes: with the block's last push (push), after that
  // push with the block's data held back (wait), once the kept instruction
  // is in D2 (late) or D3 (late3), in the cycle D1 would raise a correction
  // of the block (load) or in the cycle that correction is on the port
  // (pd), or else after the last push
  string ov_when = "";
  longint unsigned exp_pc[$];
  bit [63:0] exp_uop[$];
  int exp_blk[$];
  int exp_ptr[$];
  int exp_rel[$];
  int blk_first[$];
  // A cached block lies between this micro-op and the one before it
  bit exp_gap[$];

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Vector file reader
  task automatic read_vectors(input string path);
    int fd;
    string line;
    string tag;
    longint unsigned a, b, c;
    bit [255:0] raw;
    bit [63:0] u;
    int brk;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 2) continue;
      tag = line.substr(0, 0);
      if (tag == "M") begin
        n = $sscanf(line, "M %h %h", a, raw);
        // The file lists byte 0 first; the bus has byte 0 in bits 7:0
        for (int i = 0; i < 32; i++) mem[a>>5][8*i+:8] = raw[255-8*i-:8];
      end else if (tag == "B") begin
        n = $sscanf(line, "B %h %h %d %h", a, b, brk, c);
        blk_start.push_back(a);
        blk_end.push_back(b);
        blk_brk.push_back(brk != 0);
        blk_target.push_back(c);
      end else if (tag == "P") begin
        n = $sscanf(line, "P %h %h %d", a, b, brk);
        guess_end[a] = b;
        guess_brk[a] = (brk != 0);
      end else if (tag == "C") begin
        n = $sscanf(line, "C %h", a);
        cached_block[a] = 1'b1;
      end else if (tag == "O") begin
        n = $sscanf(line, "O %h %d", a, brk);
        override_kind[a] = (n >= 2) ? brk : 1;
      end else if (tag == "W") begin
        n = $sscanf(line, "W %h %h", a, b);
        wake_pc[a] = b;
      end else if (tag == "F") begin
        n = $sscanf(line, "F %h %d", a, brk);
        win_fault[a>>5] = brk;
      end else if (tag == "U") begin
        n = $sscanf(line, "U %h %h", a, u);
        exp_pc.push_back(a);
        exp_uop.push_back(u);
      end
    end
    $fclose(fd);
  endtask

  // Block of each expected micro-op: the one holding its first halfword
  task automatic map_blocks();
    int b = 0;
    for (int i = 0; i < blk_start.size(); i++) blk_first.push_back(-1);
    foreach (exp_pc[j]) begin
      while (b < blk_start.size() && !(exp_pc[j] >= blk_start[b] && exp_pc[j] < blk_end[b])) b++;
      if (b >= blk_start.size()) $fatal(1, "micro-op at %h lies in no block", exp_pc[j]);
      exp_blk.push_back(b);
      exp_ptr.push_back(-1);
      exp_rel.push_back(0);
      exp_gap.push_back(1'b0);
      if (blk_first[b] < 0) blk_first[b] = j;
    end
  endtask

  function automatic bit [PW-1:0] ptr_inc(input bit [PW-1:0] p);
    if (p[PW-2:0] == `BR_FTQ_DEPTH - 1) return {~p[PW-1], {(PW - 1) {1'b0}}};
    return p + 1'b1;
  endfunction

  // Pointers from a to b
  function automatic int ptr_distance(input bit [PW-1:0] a, input bit [PW-1:0] b);
    int from = int'(a[PW-1]) * `BR_FTQ_DEPTH + int'(a[PW-2:0]);
    int to = int'(b[PW-1]) * `BR_FTQ_DEPTH + int'(b[PW-2:0]);
    return (to - from + 2 * `BR_FTQ_DEPTH) % (2 * `BR_FTQ_DEPTH);
  endfunction

  // Selector model
  typedef struct packed {
    bit [PW-1:0] ptr;
    bit [63:0] win;
    bit two;
    bit stream;
    bit [63:0] start;
    bit [31:0] end_rel;
    bit brk;
    bit taken;
    bit last;
    bit drop;
    bit block_fault;
    bit shift;
  } read_t;

  read_t reads[$];
  int idle_pct = 0;
  bit block_waits = 1'b0;
  int block_wait_cycles = 0;
  read_t resp_q[$];
  int resp_due[$];
  int next_blk = 0;
  longint unsigned restart_pc = 0;
  bit restart = 1'b0;
  bit restart_stream = 1'b1;
  bit [PW-1:0] next_ptr = '0;
  int cur_blk = -1;
  bit cur_done = 1'b1;
  // The next block follows a cached one: it starts a stream and, as in the
  // selector, waits for an empty fetch buffer
  bit gap_next = 1'b0;
  bit gap_wait = 1'b0;

  // Split the next block into reads of one or two windows inside a page
  task automatic open_block();
    longint unsigned start, first_win, last_win, w;
    read_t r;
    int j;
    bit overridden;
    bit woken;
    while (next_blk < blk_start.size() && cached_block.exists(blk_start[next_blk]) &&
           (!restart || restart_pc == blk_start[next_blk]) && !queue_full()) begin
      next_ptr = ptr_inc(next_ptr);
      next_blk++;
      restart  = 1'b0;
      gap_next = 1'b1;
    end
    if (next_blk >= blk_start.size() || queue_full()) return;
    start = restart ? restart_pc : blk_start[next_blk];
    overridden = !restart && override_kind.exists(start) && blk_brk[next_blk];
    // A woken stream follows cached code and counts rel from its own window
    woken = !restart && wake_pc.exists(start);
    if (woken) begin
      start    = wake_pc[start];
      gap_next = 1'b1;
    end
    first_win = start >> 5;
    frame_known[next_ptr] = 1'b1;
    frame_shift[next_ptr] = woken && (first_win != (blk_start[next_blk] >> 5));
    frame_win[next_ptr] = first_win;
    frame_blk[next_ptr] = next_blk;
    last_win = (blk_end[next_blk] - 1) >> 5;
    w = first_win;
    while (w <= last_win) begin
      r.ptr = next_ptr;
      r.win = w;
      r.two = (w + 1 <= last_win) && ((w + 1) / PAGE_WINDOWS == w / PAGE_WINDOWS);
      r.stream = restart ? restart_stream : ((next_blk == 0) || blk_brk[next_blk-1] || gap_next);
      // Later reads of a block sometimes carry the flag too; both forms are legal
      if (w != first_win && $urandom_range(1) == 0) r.stream = 1'b0;
      r.start = start;
      r.end_rel = int'((blk_end[next_blk] >> 1) - (first_win << 4));
      r.brk = blk_brk[next_blk] &&
          !(overridden && (override_kind[start] == 1 || override_kind[start] == 2));
      // A block that an override makes not taken keeps its break
      r.taken = r.brk && (overridden || !override_kind.exists(blk_start[next_blk]) ||
                          override_kind[blk_start[next_blk]] != 0);
      w = w + (r.two ? 2 : 1);
      r.last = (w > last_win);
      r.drop = 1'b0;
      r.block_fault = 1'b0;
      r.shift = frame_shift[next_ptr];
      reads.push_back(r);
    end

    if (overridden) begin
      override_armed = 1'b1;
      override_ptr   = next_ptr;
      override_rel   = int'((blk_end[next_blk] >> 1) - (first_win << 4)) - 1;
      override_taken = (override_kind[start] != 0);
    end

    // Expected pointers and rels of the block's micro-ops
    j = blk_first[next_blk];
    if (j >= 0) begin
      while (j < exp_pc.size() && exp_blk[j] == next_blk) begin
        if (exp_pc[j] >= start) begin
          exp_ptr[j] = next_ptr;
          exp_rel[j] = int'(((exp_pc[j] >> 1) - (first_win << 4)) & 63);
        end
        j++;
      end
    end
    if (gap_next && blk_first[next_blk] >= 0) exp_gap[blk_first[next_blk]] = 1'b1;
    gap_wait = gap_next;
    gap_next = 1'b0;
    // Some blocks wait for an idle decoder and come as a bypass read, as
    // after a redirect
    block_waits = (idle_pct != 0) && ($urandom_range(99) < idle_pct);
    block_wait_cycles = 0;
    cur_blk  = next_blk;
    cur_done = 1'b0;
    restart  = 1'b0;
    next_ptr = ptr_inc(next_ptr);
    next_blk++;
  endtask

  function automatic bit [`BR_LINE_W-1:0] window_data(input read_t r);
    bit [`BR_LINE_W-1:0] d;
    d = '0;
    if (mem.exists(r.win)) d[255:0] = mem[r.win];
    if (r.two && mem.exists(r.win + 1)) d[511:256] = mem[r.win+1];
    return d;
  endfunction

  function automatic bit [3:0] window_fault(input read_t r);
    bit [3:0] f;
    f = '0;
    if (win_fault.exists(r.win)) f[1:0] = win_fault[r.win][1:0];
    if (r.two && win_fault.exists(r.win + 1)) f[3:2] = win_fault[r.win+1][1:0];
    return f;
  endfunction

  // Run state
  int rcv = 0;
  int last_progress = 0;
  int ready_pct = 70;
  int squash_rate = 0;
  int push_pct = 85;
  bit check_latency = 0;
  int latency_t0 = -1;
  bit latency_seen = 0;
  bit wake_squash = 0;
  longint unsigned pd_expect = 0;
  bit pd_expected = 0;
  int pd_count = 0;
  int squash_count = 0;
  int quiet = 0;
  int drop_pct = 0;
  int drop_count = 0;
  int block_fault_count = 0;
  longint unsigned stream_start[int];
  int stage_hits[4];
  bit stage_check = 0;
  bit nocache_seen = 0;
  int nocache_pct = 0;
  int nocache_cycle = -1;
  int read_cycle[int];
  int reset_at = -1;
  bit reset_short = 1'b0;
  int reset_count = 0;
  int first_out = -1;
  int last_out = 0;
  int min_rate = 0;
  string pd_race = "";
  int race_count = 0;
  int bypass_pct = -1;
  int guess_pct = 0;
  int guess_kind = -1;
  int bypass_count = 0;
  int moved_count = 0;

  // The FTQ holds a queue length of blocks from the oldest one not yet
  // delivered, cached blocks included
  function automatic bit queue_full();
    if (rcv >= exp_pc.size() || exp_ptr[rcv] < 0) return 1'b0;
    return ptr_distance(PW'(exp_ptr[rcv]), next_ptr) >= `BR_FTQ_DEPTH;
  endfunction

  // Verdict due in the next cycle, on the bypass read pushed in this one
  bit verdict_due = 1'b0;
  bit verdict_due_next = 1'b0;
  read_t verdict_read;

  // Latest squash of this cycle, for the transfer filter
  bit cyc_sq;
  bit cyc_sq_backend;
  int cyc_sq_last;

  task automatic drive_idle();
    fb_push       = 1'b0;
    fb_ptr        = '0;
    fb_win        = '0;
    fb_two        = 1'b0;
    fb_stream     = 1'b0;
    fb_start      = '0;
    fb_end_rel    = '0;
    fb_brk        = 1'b0;
    fb_taken      = 1'b0;
    fb_last       = 1'b0;
    fb_drop       = 1'b0;
    fb_fault      = '0;
    fb_bypass     = 1'b0;
    fb_shift      = 1'b0;
    bv_valid      = 1'b0;
    bv_drop       = 1'b0;
    bv_enq        = 1'b0;
    bv_end_rel    = '0;
    bv_brk        = 1'b0;
    dm_resp_valid = 1'b0;
    dm_resp_data  = '0;
    dm_resp_fault = '0;
    tb_sq_valid   = 1'b0;
    tb_sq_ptr     = '0;
    tb_sq_rel     = '0;
    tb_sq_keep    = 1'b0;
    tb_sq_backend = 1'b0;
    tb_sq_taken   = 1'b0;
    tb_sq_override = 1'b0;
    nocache_all   = 1'b0;
    pd_defer      = 1'b0;
  endtask

  // Restart the stream at expected micro-op j
  task automatic restart_at(input int j);
    reads.delete();
    if (j >= exp_pc.size()) begin
      next_blk = blk_start.size();
      return;
    end
    next_blk       = exp_blk[j];
    restart_pc     = exp_pc[j];
    restart        = 1'b1;
    restart_stream = 1'b1;
    // Cached blocks taken before a full queue stopped the walk are behind us
    gap_next       = 1'b0;
  endtask

  // Last micro-op of the instruction at expected index j
  function automatic int inst_last(input int j);
    int i = j;
    while (i + 1 < exp_pc.size() && exp_pc[i+1] == exp_pc[j] && !exp_uop[i][`BR_UOP_LAST]) i++;
    return i;
  endfunction

  task automatic pick_squash();
    int i;
    int lo;
    bit backend;
    cyc_sq = 1'b0;
    if (squash_rate == 0 || rcv + 3 >= exp_pc.size()) return;
    if ($urandom_range(squash_rate - 1) != 0) return;
    backend = $urandom_range(1);
    if (backend) begin
      if (rcv == 0) return;
      i = rcv - 1;
    end else begin
      lo = (rcv == 0) ? 0 : rcv - 1;
      i  = lo + $urandom_range(8);
      if (i >= exp_pc.size() - 2) return;
      i = inst_last(i);
      if (i >= exp_pc.size() - 2 || exp_ptr[i] < 0) return;
      // The whole block must have been handed over
      if (exp_blk[i] == cur_blk && !cur_done) return;
      if (exp_blk[i] > cur_blk) return;
      if (!exp_uop[i][`BR_UOP_LAST]) return;
    end
    if (exp_uop[i][`BR_UOP_KIND] == `BR_KIND_EXC) return;
    // A block a queue length behind the next one has left the FTQ, and no
    // squash can name it. Cached blocks take pointers without a read, so
    // the gap can be that long here. We count blocks, because the pointer
    // may have wrapped.
    if (exp_ptr[i] < 0 || next_blk - exp_blk[i] > `BR_FTQ_DEPTH) return;
    squash_at(i, backend);
  endtask

  // Squash after expected micro-op i, which stays
  task automatic squash_at(input int i, input bit backend);
    tb_sq_valid = 1'b1;
    tb_sq_ptr   = exp_ptr[i];
    tb_sq_rel   = exp_rel[i];
    // A predictor squash on a fused pair names its second instruction
    if (!backend && exp_uop[i][`BR_UOP_KIND] == `BR_KIND_FUSED)
      tb_sq_rel = exp_rel[i] + (exp_uop[i][`BR_UOP_RVC] ? 1 : 2);
    tb_sq_keep     = 1'b1;
    tb_sq_backend  = backend;
    cyc_sq         = 1'b1;
    cyc_sq_backend = backend;
    cyc_sq_last    = i;
    squash_count++;
    count_stage_hits();
    next_ptr = ptr_inc(exp_ptr[i]);
    if (backend) begin
      resp_q.delete();
      resp_due.delete();
    end
    // Blocks past the squash point are fetched again under new pointers
    for (int j = i + 1; j < exp_pc.size(); j++) exp_ptr[j] = -1;
    restart_at(i + 1);
  endtask

  // Transfers out of D4
  task automatic take_lanes();
    bit [UW-1:0] u;
    bit [VW-1:0] pc;
    bit [PW-1:0] p;
    if (!(d4_ready && d4_valid[0])) return;
    for (int l = 0; l < LANES; l++) begin
      if (!d4_valid[l]) continue;
      u  = d4_uop[UW*l+:UW];
      pc = d4_pc[VW*l+:VW];
      p  = d4_ptr[PW*l+:PW];
      if (check_latency && !latency_seen) begin
        latency_seen = 1'b1;
        check(cycle == latency_t0 + 3, $sformatf(
              "bypass block left D4 in cycle %0d, expected %0d", cycle, latency_t0 + 3));
      end
      // Lanes younger than a squash in this cycle are dropped by the queue
      if (cyc_sq && (cyc_sq_backend || rcv > cyc_sq_last)) continue;
      if (rcv >= exp_pc.size()) begin
        check(1'b0, $sformatf("micro-op past the end of the stream: pc %h uop %h", pc, u));
        continue;
      end
      check(
          (u & `BR_UOP_CMP_MASK) == (exp_uop[rcv] & `BR_UOP_CMP_MASK) && pc == exp_pc[rcv][VW-1:0],
          $sformatf(
          "micro-op %0d: got pc %h uop %h, expected pc %h uop %h",
          rcv,
          pc,
          u,
          exp_pc[rcv],
          exp_uop[rcv]
          ));
      check(exp_ptr[rcv] == int'(p), $sformatf(
            "micro-op %0d at %h: ptr %0d, expected %0d", rcv, pc, p, exp_ptr[rcv]));
      if (frame_known[p])
        check((pc >> 5) < frame_win[p] + (frame_shift[p] ? 1 : 2), $sformatf(
              "micro-op %0d at %h starts in the extra window of block %0d", rcv, pc, p));
      // The merge takes a beat whole, so no beat may reach past cached code
      check(l == 0 || !exp_gap[rcv], $sformatf(
            "micro-op %0d at %h shares a D4 beat with code before a cached block", rcv, pc));
      check_fill(l, rcv, u, pc, p);
      rcv++;
      last_progress = cycle;
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
    end
  endtask

  // Fill-builder view of one transferred lane
  task automatic check_fill(input int l, input int j, input bit [UW-1:0] u, input bit [VW-1:0] pc,
                            input bit [PW-1:0] p);
    bit exp_taken;
    bit exp_entry;
    bit [6:0] opcode;
    longint unsigned len;
    check(fbo_uop[UW*l+:UW] == u && fbo_pc[VW*l+:VW] == pc && d4_ptr[PW*l+:PW] == p, $sformatf(
          "fill-builder lane %0d differs from D4", l));
    if (!nocache_seen)
      check(fbo_cacheable[l] == (u[`BR_UOP_KIND] != `BR_KIND_EXC), $sformatf(
            "micro-op %0d: cacheable flag %0d", j, fbo_cacheable[l]));
    // Every read of the block came before the last probe mark
    else if (read_cycle.exists(int'(p)) && read_cycle[int'(p)] <= nocache_cycle)
      check(!fbo_cacheable[l], $sformatf("micro-op %0d at %h: cacheable after a probe mark", j, pc
            ));
    opcode = u[6:0];
    len = u[`BR_UOP_RVC] ? 2 : 4;
    exp_taken = u[`BR_UOP_LAST] && (u[`BR_UOP_KIND] != `BR_KIND_EXC) &&
        (u[`BR_UOP_KIND] != `BR_KIND_FUSED) && blk_brk[exp_blk[j]] &&
        !(override_kind.exists(blk_start[exp_blk[j]]) && override_kind[blk_start[exp_blk[j]]] == 0) &&
        (exp_pc[j] + len == blk_end[exp_blk[j]]) &&
        (opcode == 7'b1100011 || opcode == 7'b1101111 || opcode == 7'b1100111);
    if (u[`BR_UOP_KIND] != `BR_KIND_FUSED)
      check(fbo_taken[l] == exp_taken, $sformatf(
            "micro-op %0d at %h: taken-end flag %0d, expected %0d", j, pc, fbo_taken[l], exp_taken
            ));
    exp_entry = (u[`BR_UOP_PART] == 2'd0) && stream_start.exists(int'(p)) &&
        (stream_start[int'(p)] == exp_pc[j]);
    check(fbo_entry[l] == exp_entry, $sformatf(
          "micro-op %0d at %h: stream-entry flag %0d, expected %0d", j, pc, fbo_entry[l], exp_entry
          ));
  endtask

  // The fill builder sees exactly the lanes the queue takes
  always @(posedge clk)
    if (!rst)
      check(fbo_valid == (d4_valid & {LANES{d4_ready}}), $sformatf(
            "fill-builder valid %b with D4 valid %b ready %0d", fbo_valid, d4_valid, d4_ready));

  // Work at (p, r) removed by the squash on the bus this cycle
  function automatic bit removed(input bit [PW-1:0] p, input bit [RW-1:0] r);
    if (tb_sq_backend) return 1'b1;
    if (p == tb_sq_ptr) return (r > tb_sq_rel) || ((r == tb_sq_rel) && !tb_sq_keep);
    if (p[PW-1] == tb_sq_ptr[PW-1]) return tb_sq_ptr[PW-2:0] < p[PW-2:0];
    return tb_sq_ptr[PW-2:0] > p[PW-2:0];
  endfunction

  // Stages that held removed work at a squash
  task automatic count_stage_hits();
    bit hit;
    if (dut.fb_count != 0) stage_hits[0]++;
    hit = 1'b0;
    for (int k = 0; k < LANES; k++)
      if (dut.d2_valid[k] && removed(dut.d2_ptr[PW*k+:PW], dut.d2_rel[RW*k+:RW])) hit = 1'b1;
    if (hit) stage_hits[1]++;
    hit = 1'b0;
    for (int k = 0; k < LANES; k++)
      if (dut.u_fuse.g_valid[k] && removed(dut.u_fuse.g_ptr[k], dut.u_fuse.g_rel[k])) hit = 1'b1;
    if (hit) stage_hits[2]++;
    hit = 1'b0;
    for (int k = 0; k < LANES; k++)
      if (d4_valid[k] && !d4_ready && removed(d4_ptr[PW*k+:PW], dut.u_fuse.d4_rel[k])) hit = 1'b1;
    if (hit) stage_hits[3]++;
  endtask

  // The kept instruction of the armed override has left D1
  // Block of the correction that D1 decides on in this cycle. A lane
  // correction takes its fields from the D2 register a cycle later, so its
  // block is the chosen lane's.
  function automatic bit load_names_override();
    for (int k = 0; k < LANES; k++)
      if (dut.u_align.pd_at[k] && dut.u_align.list_ptr[PW*k+:PW] == PW'(override_ptr)) return 1'b1;
    return dut.u_align.pd_ptr_next == PW'(override_ptr);
  endfunction

  function automatic bit kept_in_d2();
    int rel;
    int len;
    for (int k = 0; k < LANES; k++) begin
      rel = int'(dut.d2_rel[RW*k+:RW]);
      len = (dut.d2_bits[32*k+:2] == 2'b11) ? 2 : 1;
      if (dut.u_align.d2_valid_reg[k] && dut.d2_ptr[PW*k+:PW] == PW'(override_ptr) &&
          rel <= override_rel &&
          rel + len > override_rel)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The kept instruction of the armed override is in D3
  function automatic bit kept_in_d3();
    int rel;
    int len;
    for (int k = 0; k < LANES; k++) begin
      rel = int'(dut.u_fuse.g_rel[k]);
      len = dut.u_fuse.g_rvc[k] ? 1 : 2;
      if (dut.u_fuse.g_valid[k] && dut.u_fuse.g_ptr[k] == PW'(override_ptr) &&
          rel <= override_rel && rel + len > override_rel)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Override of a block once all its reads are pushed, and the next block
  // is not pushed before the squash
  task automatic fire_override(input bit at_push = 1'b0, input bit at_pd = 1'b0);
    if (!override_armed || !cur_done || tb_sq_valid || pd_late_valid) return;
    if ((ov_when == "push") != at_push) return;
    if ((ov_when == "load" || ov_when == "pd") != at_pd) return;
    if (ov_when == "pd" ? !(pd_valid && pd_ptr == PW'(override_ptr)) : pd_valid) return;
    if (ov_when == "late" && !kept_in_d2()) return;
    if (ov_when == "late3" && !kept_in_d3()) return;
    tb_sq_valid    = 1'b1;
    tb_sq_ptr      = override_ptr[PW-1:0];
    tb_sq_rel      = override_rel[RW-1:0];
    tb_sq_keep     = 1'b1;
    tb_sq_backend  = 1'b0;
    tb_sq_taken    = override_taken;
    tb_sq_override = 1'b1;
    override_armed = 1'b0;
    override_count++;
  endtask

  // Predecode correction seen by the FTQ
  task automatic handle_pd();
    int b;
    bit [VW-1:0] target;
    if (!cor_valid || (tb_sq_valid && !pd_late_valid)) return;
    pd_count++;
    target = pd_extra ? VW'((frame_win[cor_ptr] + (frame_shift[cor_ptr] ? 1 : 2)) << 5) :
        cor_target;
    check(pd_expected, $sformatf("unexpected predecode correction to %h", target));
    if (pd_expected)
      check(target == pd_expect[VW-1:0], $sformatf(
            "predecode target %h, expected %h", target, pd_expect));
    // The squash keeps the named halfword, so it must lie in the block
    check(cor_rel < cor_end_rel, $sformatf("predecode rel %0d not below its end %0d", cor_rel,
          cor_end_rel));
    // The FTQ drops an override of a block whose correction it has taken
    if (override_armed && cor_ptr == PW'(override_ptr)) override_armed = 1'b0;
    // Continue the stream at the block that starts there. The corrected
    // block ends with no break, so the selector sends the next one without
    // the stream flag.
    reads.delete();
    for (b = 0; b < blk_start.size(); b++) if (blk_start[b] == target) break;
    // An instruction at or past the target now starts in the block there, as
    // when the correction ends in front of an instruction without its upper
    // half
    for (int j = rcv; j < exp_pc.size(); j++) begin
      if (b < blk_start.size() && exp_blk[j] < b && exp_pc[j] >= target &&
          exp_pc[j] < blk_end[exp_blk[j]]) begin
        exp_blk[j] = b;
        if (blk_first[b] < 0 || blk_first[b] > j) blk_first[b] = j;
      end
    end
    // An instruction between the corrected block's old end and the target
    // now ends that block, as the second one of a pair that does not fuse
    for (int j = rcv; j < exp_pc.size(); j++) begin
      if (b < blk_start.size() && frame_known[cor_ptr] && exp_blk[j] > frame_blk[cor_ptr] &&
          exp_blk[j] < b && exp_pc[j] < target) begin
        exp_blk[j] = frame_blk[cor_ptr];
        exp_ptr[j] = cor_ptr;
        exp_rel[j] = int'(((exp_pc[j] >> 1) - (frame_win[cor_ptr] << 4)) & 63);
      end
    end
    // Blocks from the target on are fetched again under new pointers, also
    // when a late correction comes after they were pushed
    for (int j = rcv; j < exp_pc.size(); j++) if (exp_blk[j] >= b) exp_ptr[j] = -1;
    next_ptr       = ptr_inc(cor_ptr);
    next_blk       = b;
    restart        = 1'b1;
    restart_stream = 1'b0;
    restart_pc     = target;
  endtask

  // Push and answer
  task automatic drive_fetch();
    read_t r;
    bit push_now;
    bit bypass;
    bit [3:0] wf;
    bit [`BR_FAULT_W-1:0] tag;
    if (reads.size() == 0 && next_blk < blk_start.size() && !cyc_sq_backend_now() && !override_armed)
      open_block();
    push_now = (reads.size() != 0) && (fb_space != 0) && ($urandom_range(99) < push_pct);
    if (check_latency && latency_t0 < 0 && !idle) push_now = 1'b0;
    // The new path is pushed from the cycle after its squash
    if (tb_sq_valid || cor_valid) push_now = 1'b0;
    if (gap_wait && fb_space != 4'd8) push_now = 1'b0;
    // The decoder may itself wait for this block's bytes, so the wait for
    // idle is given up after a few cycles
    if (block_waits && !idle && push_now) begin
      if (block_wait_cycles < 12) begin
        push_now = 1'b0;
        block_wait_cycles++;
      end else block_waits = 1'b0;
    end
    bypass = 1'b0;
    tag = '0;
    if (push_now) begin
      if (!check_latency && ($urandom_range(99) < drop_pct)) begin
        // A bypass read that the predictor did not enqueue
        r      = reads[0];
        r.drop = 1'b1;
        r.win  = r.win + 64'($urandom_range(3));
        drop_count++;
      end else begin
        r = reads.pop_front();
        if (reads.size() == 0) cur_done = 1'b1;
        gap_wait = 1'b0;
        // A fault over the whole read may come as the block's tag instead
        wf = window_fault(r);
        if (wf[1:0] != 2'b0 && (!r.two || wf[3:2] == wf[1:0]) && $urandom_range(1) == 0) begin
          r.block_fault = 1'b1;
          tag           = wf[1:0];
          block_fault_count++;
        end
        if (r.win == (r.start >> 5)) begin
          if (r.stream) stream_start[int'(r.ptr)] = r.start;
          else if (stream_start.exists(int'(r.ptr))) stream_start.delete(int'(r.ptr));
        end
      end
      // The read is answered in its push cycle when nothing else is in flight.
      // Only a block's first read can be a bypass read.
      if (resp_q.size() == 0 && r.win == (r.start >> 5) && !r.shift) begin
        if (bypass_pct < 0) bypass = ($urandom_range(2) == 0);
        else bypass = ($urandom_range(99) < bypass_pct);
        if (check_latency && latency_t0 < 0) bypass = 1'b1;
        if (block_waits) bypass = 1'b1;
      end
      if (ov_when == "wait" && override_armed && r.ptr == PW'(override_ptr)) bypass = 1'b0;
      block_waits = 1'b0;
      fb_push    = 1'b1;
      fb_drop    = r.drop;
      fb_ptr     = r.ptr;
      fb_win     = r.win[`BR_WADDR_W-1:0];
      fb_two     = r.two;
      fb_stream  = r.stream;
      fb_start   = r.start[VW-1:0];
      fb_end_rel = r.end_rel[RW-1:0];
      fb_brk     = r.brk;
      fb_taken   = r.taken;
      fb_last    = r.last;
      fb_fault   = tag;
      fb_shift   = r.shift;
      if (bypass) begin
        fb_bypass        = 1'b1;
        verdict_due_next = 1'b1;
        verdict_read     = r;
        bypass_count++;
        guess_fields(r);
        if (r.drop || fb_end_rel != r.end_rel[RW-1:0] || fb_brk != r.brk || fb_last != r.last)
          moved_count++;
      end
      if (!r.drop) begin
        if (r.win == (r.start >> 5)) read_cycle[int'(r.ptr)] = cycle;
        else if (read_cycle.exists(int'(r.ptr))) read_cycle[int'(r.ptr)] = cycle;
      end
      resp_q.push_back(r);
      if (ov_when == "wait" && override_armed && r.ptr == PW'(override_ptr))
        resp_due.push_back(cycle + 8);
      else resp_due.push_back(bypass ? cycle : cycle + $urandom_range(1, 4));
      if (check_latency && latency_t0 < 0) latency_t0 = cycle;
    end
    if (resp_q.size() != 0 && resp_due[0] <= cycle && !(tb_sq_valid && tb_sq_backend)) begin
      r = resp_q.pop_front();
      void'(resp_due.pop_front());
      dm_resp_valid = 1'b1;
      dm_resp_data  = window_data(r);
      dm_resp_fault = r.block_fault ? 4'b0 : window_fault(r);
    end
  endtask

  // What P0 knew of a bypass read: the micro-BTB's end, never a drop. The
  // block's end from the case file wins, then a random guess. The read is
  // the block's last when that end lies in its windows. The verdict in the
  // next cycle gives the BTB's end, and the fault tag pushed is final.
  task automatic guess_fields(input read_t r);
    int start_rel;
    int span;
    int pick;
    start_rel = int'((r.start >> 1) - ((r.start >> 5) << 4));
    span = r.two ? 32 : 16;
    fb_drop = 1'b0;
    if (int'(r.end_rel) <= span) check(r.last, "block end inside a read that is not its last");
    if (r.win == (r.start >> 5) && guess_end.exists(r.start)) begin
      fb_end_rel = RW'((guess_end[r.start] >> 1) - ((r.start >> 5) << 4));
      fb_brk     = guess_brk[r.start];
    end else if (r.win == (r.start >> 5) && guess_pct != 0 && $urandom_range(99) < guess_pct) begin
      pick = (guess_kind >= 0) ? guess_kind : $urandom_range(3);
      case (pick)
        // An earlier taken end
        0: begin
          if (int'(r.end_rel) > start_rel + 1) begin
            fb_end_rel = RW'($urandom_range(int'(r.end_rel) - 1, start_rel + 1));
            fb_brk     = 1'b1;
          end else fb_brk = !r.brk;
        end
        // A later end, in this read or past it
        1: begin
          fb_end_rel = RW'($urandom_range(int'(r.end_rel) + 8, int'(r.end_rel) + 1));
          fb_brk     = $urandom_range(1);
        end
        2: fb_brk = !r.brk;
        // A micro-BTB miss: the size end after the start window
        default: begin
          fb_end_rel = RW'(32);
          fb_brk     = 1'b0;
        end
      endcase
    end
    fb_last = (int'(fb_end_rel) <= span);
    fb_taken = fb_brk;
  endtask

  // Verdict on the bypass read of the last cycle
  task automatic drive_verdict();
    if (!verdict_due) return;
    bv_valid = 1'b1;
    // A dead read comes as a broken plan or as a block never enqueued
    if (verdict_read.drop) begin
      case ($urandom_range(2))
        0: bv_drop = 1'b1;
        1: begin
          bv_drop = 1'b1;
          bv_enq  = 1'b1;
        end
        default: bv_enq = 1'b0;
      endcase
    end else bv_enq = 1'b1;
    bv_end_rel = verdict_read.end_rel[RW-1:0];
    bv_brk     = verdict_read.brk;
  endtask

  function automatic bit cyc_sq_backend_now();
    return tb_sq_valid && tb_sq_backend;
  endfunction

  // Probe marks on the windows in flight
  task automatic drive_nocache();
    if (nocache_pct != 0 && $urandom_range(99) < nocache_pct) begin
      nocache_all   = 1'b1;
      nocache_seen  = 1'b1;
      nocache_cycle = cycle;
    end
  endtask

  // One bench cycle, evaluated at the falling edge
  bit trace = 0;
  always @(posedge clk)
    if (trace && !rst) begin
      if (fb_push)
        $display(
            "[%0d] push ptr %0d win %h two %0d stream %0d start %h end_rel %0d brk %0d last %0d",
            cycle,
            fb_ptr,
            fb_win,
            fb_two,
            fb_stream,
            fb_start,
            fb_end_rel,
            fb_brk,
            fb_last
        );
      if (dm_resp_valid) $display("[%0d] resp fault %h", cycle, dm_resp_fault);
      if (nocache_all) $display("[%0d] probe mark", cycle);
      if (trace)
        $display(
            "[%0d]   f ready %b head %b winend %b cut %b exc %b pd %b run %0d go %b",
            cycle,
            dut.u_align.u_group.f_ready,
            dut.u_align.f_head,
            dut.u_align.u_group.f_win_end,
            dut.u_align.u_group.f_cut,
            dut.u_align.f_exc,
            dut.u_align.u_group.f_pd,
            dut.u_align.run,
            dut.u_align.u_group.go
        );
      if (trace)
        $display(
            "[%0d]   nc d2 %b/%b g %b/%b d4 %b/%b",
            cycle,
            dut.d2_nocache,
            dut.d2_valid,
            dut.u_fuse.g_nocache,
            dut.u_fuse.g_valid,
            dut.d4_nocache,
            d4_valid
        );
      if (sq_valid)
        $display(
            "[%0d] squash ptr %0d rel %0d keep %0d backend %0d",
            cycle,
            sq_ptr,
            sq_rel,
            sq_keep,
            sq_backend
        );
      for (int l = 0; l < LANES; l++)
      if (d4_valid[l] && d4_ready)
        $display(
            "[%0d] out lane %0d pc %h uop %h ptr %0d",
            cycle,
            l,
            d4_pc[VW*l+:VW],
            d4_uop[UW*l+:UW],
            d4_ptr[PW*l+:PW]
        );
      if (dut.u_align.h0_has_data)
        $display(
            "[%0d]   d1 h0 ptr %0d data %0d skip %0d act %0d below0 %h h1 ptr %0d ok %0d m %b used %b stnext %0d below1 %h pop %0d sync %0d fresh %0d pos %h",
            cycle,
            dut.u_align.h0_ptr,
            dut.u_align.h0_has_data,
            dut.u_align.h0_skip,
            dut.u_align.h0_active,
            dut.u_align.u_view.below0,
            dut.u_align.h1_ptr,
            dut.u_align.h1_ok,
            dut.u_align.u_group.m_oh,
            dut.u_align.u_group.used_oh,
            dut.u_align.used_pc[6:1],
            dut.u_align.u_view.below1,
            dut.u_align.pop_count,
            dut.u_align.sync_reg,
            dut.u_align.fresh_reg,
            dut.u_align.pos_eff
        );
      if (pd_valid)
        $display(
            "[%0d] pd ptr %0d rel %0d end %0d target %h",
            cycle,
            pd_ptr,
            pd_rel,
            pd_end_rel,
            pd_target
        );
    end

  // Reset in mid-traffic: the stream starts again from its first block, and
  // the first descriptor arrives in the first cycle after reset.
  task automatic mid_reset();
    drive_idle();
    rst = 1'b1;
    verdict_due_next = 1'b0;
    if (reset_short) begin
      // One reset cycle, in which the selector's state from before the
      // reset still drives a bypass push. No verdict follows it.
      fb_push   = 1'b1;
      fb_bypass = 1'b1;
      fb_ptr    = next_ptr;
      fb_win    = blk_start[0] >> 5;
      fb_start  = blk_start[0];
      fb_stream = 1'b1;
      @(negedge clk);
      drive_idle();
    end else begin
      @(negedge clk);
      for (int i = 0; i < 3; i++) begin
        check(d4_valid == '0 && !pd_valid && fb_space == 4'd8, "outputs not cleared in reset");
        @(negedge clk);
      end
    end
    rst = 1'b0;
    reads.delete();
    resp_q.delete();
    resp_due.delete();
    stream_start.delete();
    read_cycle.delete();
    foreach (exp_ptr[j]) exp_ptr[j] = -1;
    next_blk      = 0;
    restart       = 1'b0;
    next_ptr      = '0;
    cur_blk       = -1;
    cur_done      = 1'b1;
    rcv           = 0;
    first_out     = -1;
    last_progress = cycle;
    push_pct      = 100;
    reset_count++;
  endtask

  // An older squash against a registered correction, in the cycle D1 would
  // load it or in the cycle it is on the bus. The oldest micro-op not yet
  // delivered names the squash point: a back-end redirect at the last one
  // delivered, or before any is delivered a front-end squash that keeps the
  // first instruction.
  task automatic race_squash();
    int i;
    if (rcv > 0) squash_at(rcv - 1, 1'b1);
    else begin
      i = inst_last(0);
      if (exp_ptr[i] < 0) return;
      squash_at(i, 1'b0);
    end
    race_count++;
  endtask

  task automatic step();
    drive_idle();
    verdict_due      = verdict_due_next;
    verdict_due_next = 1'b0;
    drive_verdict();
    d4_ready = ($urandom_range(99) < ready_pct);
    if (check_latency && !latency_seen) d4_ready = 1'b1;
    // The selector takes nothing from D4 while D4 applies a squash
    if (dsq_valid) d4_ready = 1'b0;
    cyc_sq = 1'b0;
    if (!cor_valid) pick_squash();
    take_lanes();
    if (pd_race == "fire" && race_count == 0 && pd_valid) race_squash();
    if (ov_when == "pd") fire_override(1'b0, 1'b1);
    // The FTQ keeps a correction that an override of its own or a younger
    // block meets, and takes it in the next cycle
    if (pd_valid && tb_sq_valid && tb_sq_override &&
        (pd_ptr == tb_sq_ptr || !removed(pd_ptr, pd_rel)))
      pd_defer = 1'b1;
    handle_pd();
    fire_override();
    drive_fetch();
    if (fb_push) fire_override(1'b1);
    drive_nocache();
    // D1 decides to load a correction late in the cycle, so the bench looks
    // once the inputs have settled
    if (pd_race == "load" && race_count == 0 && !tb_sq_valid) begin
      #1;
      if (dut.u_align.run_base && dut.u_align.pd_load) race_squash();
    end
    if (ov_when == "load" && override_armed && !tb_sq_valid && !cor_valid) begin
      #1;
      if (dut.u_align.run && dut.u_align.pd_load && load_names_override()) fire_override(1'b0, 1'b1);
    end
  endtask

  initial begin
    string path;
    int seed;
    drive_idle();
    d4_ready = 1'b0;
    // Stimulus
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("push_pct=%d", push_pct));
    void'($value$plusargs("drop_pct=%d", drop_pct));
    void'($value$plusargs("nocache_pct=%d", nocache_pct));
    // One squash in squash_rate cycles on average
    void'($value$plusargs("squash_rate=%d", squash_rate));
    if ($test$plusargs("mid_reset")) reset_at = $urandom_range(150, 30);
    reset_short = $test$plusargs("reset_short");
    wake_squash = $test$plusargs("wake_squash");
    void'($value$plusargs("pd_race=%s", pd_race));
    // Share of reads answered in their push cycle, and of those whose
    // pushed end or fault the verdict changes
    void'($value$plusargs("bypass_pct=%d", bypass_pct));
    void'($value$plusargs("guess_pct=%d", guess_pct));
    void'($value$plusargs("idle_pct=%d", idle_pct));
    // Force one kind of change: 0 an earlier taken end, 1 a later end, 2
    // the break bit, 3 a micro-BTB miss
    void'($value$plusargs("guess_kind=%d", guess_kind));

    // Checks beyond the micro-op stream
    stage_check = $test$plusargs("stage_check");
    foreach (stage_hits[s]) stage_hits[s] = 0;
    // Delivery rate floor in micro-ops per hundred cycles
    void'($value$plusargs("min_rate=%d", min_rate));
    check_latency = $test$plusargs("latency");
    if ($value$plusargs("pd_check=%h", pd_expect)) pd_expected = 1'b1;
    trace = $test$plusargs("trace");
    void'($value$plusargs("ov_when=%s", ov_when));
    read_vectors(path);
    map_blocks();
    $display("vectors: %0d blocks, %0d micro-ops", blk_start.size(), exp_pc.size());

    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (3) @(negedge clk);
    check(idle, "decoder not idle after reset");

    // A stale block pushed with its data in the wake cycle of a squash
    if (wake_squash) begin
      fb_push = 1'b1;
      fb_ptr = 6'd9;
      fb_win = blk_start[0] >> 5;
      fb_stream = 1'b1;
      fb_start = blk_start[0];
      fb_end_rel = 6'd32;
      fb_last = 1'b1;
      dm_resp_valid = 1'b1;
      dm_resp_data = {
        mem.exists((blk_start[0] >> 5) + 1) ? mem[(blk_start[0]>>5)+1] : 256'b0,
        mem.exists(blk_start[0] >> 5) ? mem[blk_start[0]>>5] : 256'b0
      };
      fb_two = 1'b1;
      fb_bypass = 1'b1;
      tb_sq_valid = 1'b1;
      tb_sq_backend = 1'b1;
      tb_sq_ptr = 6'd3;
      @(negedge clk);
      drive_idle();
      bv_valid = 1'b1;
      bv_end_rel = 6'd32;
      @(negedge clk);
      drive_idle();
      check(idle, "work left after a squash in the wake cycle");
      next_ptr = 6'd4;
    end

    forever begin
      cycle++;
      if (cycle == reset_at) mid_reset();
      step();
      @(negedge clk);
      if (rcv >= exp_pc.size()) begin
        quiet++;
        if (quiet > 50) break;
      end
      if (cycle - last_progress > WATCHDOG_IDLE || cycle > MAX_CYCLES) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog: %0d of %0d micro-ops after %0d cycles", rcv, exp_pc.size(), cycle);
      end
    end

    drive_idle();
    repeat (20) @(negedge clk);
    check(rcv == exp_pc.size(), $sformatf("received %0d of %0d micro-ops", rcv, exp_pc.size()));
    check(idle, "decoder not idle at the end");
    if (pd_expected)
      check(pd_count == 1, $sformatf("%0d predecode corrections, expected 1", pd_count));
    if (override_kind.size() != 0) check(override_count != 0, "no override was issued");
    $display("squashes %0d, predecode corrections %0d, cycles %0d", squash_count, pd_count, cycle);
    $display("dropped reads %0d, block fault tags %0d, resets %0d", drop_count, block_fault_count,
             reset_count);
    $display("bypass reads %0d, %0d of them changed by the verdict", bypass_count, moved_count);
    if (guess_pct != 0 || guess_end.size() != 0)
      check(moved_count > 0, "no verdict changed a bypass read");
    if (reset_at > 0) check(reset_count == 1, "reset in mid-traffic did not happen");
    if (pd_race != "") check(race_count == 1, $sformatf("no older squash met a %s correction", pd_race));
    $display("squashes removing work from the fetch buffer %0d, D2 %0d, D3 %0d, D4 %0d",
             stage_hits[0], stage_hits[1], stage_hits[2], stage_hits[3]);
    if (stage_check)
      foreach (stage_hits[s])
      check(stage_hits[s] > 0, $sformatf("no squash removed work from stage %0d", s));
    if (first_out >= 0)
      $display(
          "delivery: %0d micro-ops in %0d cycles, %0d per hundred cycles",
          rcv,
          last_out - first_out + 1,
          100 * rcv / (last_out - first_out + 1)
      );
    if (min_rate != 0 && first_out >= 0)
      check(100 * rcv / (last_out - first_out + 1) >= min_rate, $sformatf(
            "delivery rate below %0d micro-ops per hundred cycles", min_rate));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "decoder test failed");
    $finish;
  end

endmodule
