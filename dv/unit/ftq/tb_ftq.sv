// Unit testbench for the fetch target queue
`include "br_defs.vh"

module tb_ftq;

  localparam int DEPTH = `BR_FTQ_DEPTH;
  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int VA_W = `BR_VA_W;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk;

  initial clk = 1'b0;
  logic rst = 1'b1;
  logic rst_last = 1'b0;

  always #5 clk = ~clk;

  // Queue ports
  logic                      enq_valid;
  logic                      enq_ready;
  logic                      enq_room;
  logic [          VA_W-1:0] enq_start;
  logic [     `BR_REL_W-1:0] enq_end_rel;
  logic                      enq_br_valid;
  logic [     `BR_BRT_W-1:0] enq_br_type;
  logic                      enq_br_rvc;
  logic                      enq_taken;
  logic [          VA_W-1:0] enq_target;
  logic [`BR_NPC_META_W-1:0] enq_meta;
  logic [         PTR_W-1:0] tail_ptr;
  logic                      s_redirect_valid;
  logic [         IDX_W-1:0] s_redirect_ftq;
  logic [     `BR_OFF_W-1:0] s_redirect_offset;
  logic                      s_redirect_keep;
  logic [      `BR_XLEN-1:0] s_redirect_target;
  logic                      s_redirect_taken;
  logic [     `BR_BRT_W-1:0] s_redirect_type;
  logic                      s_redirect_rvc;
  logic                      pd_valid;
  logic                      tage_ov_valid;
  logic [         PTR_W-1:0] tage_ov_ptr;
  logic                      tage_ov_taken;
  logic [          VA_W-1:0] tage_ov_target;
  logic                      ind_ov_valid;
  logic [         PTR_W-1:0] ind_ov_ptr;
  logic                      ind_ov_taken;
  logic [          VA_W-1:0] ind_ov_target;
  logic [         PTR_W-1:0] pd_ptr;
  logic [     `BR_REL_W-1:0] pd_rel;
  logic [     `BR_REL_W-1:0] pd_end_rel;
  logic [          VA_W-1:0] pd_target;
  logic                      sq_valid;
  logic [         PTR_W-1:0] sq_ptr;
  logic [     `BR_REL_W-1:0] sq_rel;
  logic                      sq_keep;
  logic                      sq_backend;
  logic [   `BR_SQSRC_W-1:0] sq_src;
  logic [          VA_W-1:0] sq_target;
  logic [     `BR_BRT_W-1:0] sq_brtype;
  logic                      sq_taken;
  logic                      fetch_valid;
  logic [         PTR_W-1:0] fetch_ptr;
  logic [          VA_W-1:0] fetch_start;
  logic [     `BR_REL_W-1:0] fetch_end_rel;
  logic                      fetch_brk;
  logic                      fetch_br_valid;
  logic [     `BR_BRT_W-1:0] fetch_br_type;
  logic                      fetch_br_rvc;
  logic                      fetch_taken;
  logic [          VA_W-1:0] fetch_target;
  logic [   `BR_FAULT_W-1:0] fetch_fault;
  logic                      fetch_present;
  logic [          VA_W-1:0] fetch_uncovered;
  logic                      fetch_adv;
  logic [         PTR_W-1:0] final_ptr;
  logic                      s_commit_valid;
  logic [         IDX_W-1:0] s_commit_ftq;
  logic [     `BR_OFF_W-1:0] s_commit_offset;
  logic                      s_commit_br_valid;
  logic [     `BR_BRT_W-1:0] s_commit_type;
  logic                      s_commit_rvc;
  logic                      s_commit_taken;
  logic [          VA_W-1:0] s_commit_target;
  logic                      s_commit_mispred;
  logic                      tr_valid;
  logic [          VA_W-1:0] tr_start;
  logic                      tr_br_valid;
  logic [     `BR_OFF_W-1:0] tr_br_off;
  logic [     `BR_BRT_W-1:0] tr_br_type;
  logic                      tr_br_rvc;
  logic                      tr_taken;
  logic [          VA_W-1:0] tr_target;
  logic                      tr_mispred;
  logic [`BR_NPC_META_W-1:0] tr_meta;
  logic [         PTR_W-1:0] commit_ptr;
  logic [         IDX_W-1:0] count;
  logic [         PTR_W-1:0] probe_ptr;
  logic [         PTR_W-1:0] prefetch_ptr;
  logic                      prefetch_ready;
  logic                      pr_valid;
  logic [         PTR_W-1:0] pr_ptr;
  logic                      pr_present;
  logic [          VA_W-1:0] pr_uncovered_pc;
  logic [    `BR_PRIV_W-1:0] priv;
  logic [               3:0] satp_mode;
  logic [   `BR_FAULT_W-1:0] probe_fault;
  logic [          VA_W-1:0] probe_start;
  logic [     `BR_REL_W-1:0] probe_end_rel;
  logic                      probe_brk;
  logic [          VA_W-1:0] probe_target;
  logic [          VA_W-1:0] probe_ahead_start;
  logic [     `BR_REL_W-1:0] probe_ahead_end_rel;
  logic                      probe_ahead_brk;
  logic [          VA_W-1:0] probe_ahead_target;
  logic [          VA_W-1:0] sq_ret_pc;
  logic [    `BR_LANES-1:0] uop_valid;
  logic                      uop_ready;
  logic [`BR_LANES*`BR_UOP_W-1:0] uop_data;
  logic [`BR_LANES*IDX_W-1:0] uop_ftq;
  logic [`BR_LANES*VA_W-1:0] uop_pc;

  br_ftq #(
      .DEPTH(DEPTH)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .enq_valid        (enq_valid),
      .enq_ready        (enq_ready),
      .enq_room         (enq_room),
      .enq_start        (enq_start),
      .enq_end_rel      (enq_end_rel),
      .enq_br_valid     (enq_br_valid),
      .enq_br_type      (enq_br_type),
      .enq_br_rvc       (enq_br_rvc),
      .enq_taken        (enq_taken),
      .enq_target       (enq_target),
      .enq_meta         (enq_meta),
      .tail_ptr         (tail_ptr),
      .s_redirect_valid (s_redirect_valid),
      .s_redirect_ftq   (s_redirect_ftq),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_keep  (s_redirect_keep),
      .s_redirect_target(s_redirect_target),
      .s_redirect_taken (s_redirect_taken),
      .s_redirect_type  (s_redirect_type),
      .s_redirect_rvc   (s_redirect_rvc),
      .pd_valid         (pd_valid),
      .pd_ptr           (pd_ptr),
      .pd_rel           (pd_rel),
      .pd_end_rel       (pd_end_rel),
      .pd_target        (pd_target),
      .tage_ov_valid    (tage_ov_valid),
      .tage_ov_ptr      (tage_ov_ptr),
      .tage_ov_taken    (tage_ov_taken),
      .tage_ov_target   (tage_ov_target),
      .ind_ov_valid     (ind_ov_valid),
      .ind_ov_ptr       (ind_ov_ptr),
      .ind_ov_taken     (ind_ov_taken),
      .ind_ov_target    (ind_ov_target),
      .sq_valid         (sq_valid),
      .sq_ptr           (sq_ptr),
      .sq_rel           (sq_rel),
      .sq_keep          (sq_keep),
      .sq_backend       (sq_backend),
      .sq_src           (sq_src),
      .sq_target        (sq_target),
      .sq_brtype        (sq_brtype),
      .sq_taken         (sq_taken),
      .sq_ret_pc        (sq_ret_pc),
      .fetch_valid      (fetch_valid),
      .fetch_ptr        (fetch_ptr),
      .fetch_start      (fetch_start),
      .fetch_end_rel    (fetch_end_rel),
      .fetch_brk        (fetch_brk),
      .fetch_br_valid   (fetch_br_valid),
      .fetch_br_type    (fetch_br_type),
      .fetch_br_rvc     (fetch_br_rvc),
      .fetch_taken      (fetch_taken),
      .fetch_target     (fetch_target),
      .fetch_fault      (fetch_fault),
      .fetch_present    (fetch_present),
      .fetch_uncovered  (fetch_uncovered),
      .fetch_adv        (fetch_adv),
      .final_ptr        (final_ptr),
      .s_commit_valid   (s_commit_valid),
      .s_commit_ftq     (s_commit_ftq),
      .s_commit_offset  (s_commit_offset),
      .s_commit_br_valid(s_commit_br_valid),
      .s_commit_type    (s_commit_type),
      .s_commit_rvc     (s_commit_rvc),
      .s_commit_taken   (s_commit_taken),
      .s_commit_target  (s_commit_target),
      .s_commit_mispred (s_commit_mispred),
      .tr_valid         (tr_valid),
      .tr_start         (tr_start),
      .tr_br_valid      (tr_br_valid),
      .tr_br_off        (tr_br_off),
      .tr_br_type       (tr_br_type),
      .tr_br_rvc        (tr_br_rvc),
      .tr_taken         (tr_taken),
      .tr_target        (tr_target),
      .tr_mispred       (tr_mispred),
      .tr_meta          (tr_meta),
      .commit_ptr       (commit_ptr),
      .count            (count),
      .probe_ptr        (probe_ptr),
      .prefetch_ptr     (prefetch_ptr),
      .prefetch_ready   (prefetch_ready),
      .pr_valid         (pr_valid),
      .pr_ptr           (pr_ptr),
      .pr_present       (pr_present),
      .pr_uncovered_pc  (pr_uncovered_pc),
      .probe_fault        (probe_fault),
      .probe_start        (probe_start),
      .probe_end_rel      (probe_end_rel),
      .probe_brk          (probe_brk),
      .probe_target       (probe_target),
      .probe_ahead_start  (probe_ahead_start),
      .probe_ahead_end_rel(probe_ahead_end_rel),
      .probe_ahead_brk    (probe_ahead_brk),
      .probe_ahead_target (probe_ahead_target),
      .prefetch_start     (),
      .prefetch_end_rel   (),
      .prefetch_present   (),
      .prefetch_uncovered (),
      .prefetch_rewind    (1'b0),
      .prefetch_rewind_ptr('0),
      .lm_valid         (1'b0),
      .lm_ptr           ('0),
      .lm_pc            ('0),
      .uop_valid        (uop_valid),
      .uop_ready        (uop_ready),
      .uop_data         (uop_data),
      .uop_ftq          (uop_ftq),
      .uop_pc           (uop_pc),
      .priv             (priv),
      .satp_mode        (satp_mode)
  );

  // The override the queue takes: br_tage's when valid, otherwise br_ind's
  logic                      ov_valid;
  logic [         PTR_W-1:0] ov_ptr;
  logic                      ov_taken;
  logic [          VA_W-1:0] ov_target;

  assign ov_valid  = tage_ov_valid || ind_ov_valid;
  assign ov_ptr    = tage_ov_valid ? tage_ov_ptr : ind_ov_ptr;
  assign ov_taken  = tage_ov_valid ? tage_ov_taken : ind_ov_taken;
  assign ov_target = tage_ov_valid ? tage_ov_target : ind_ov_target;

  // Reference queue, in sequence numbers that never wrap
  typedef struct {
    logic [VA_W-1:0]           start;
    logic [`BR_REL_W-1:0]      end_rel;
    logic                      br_valid;
    logic [`BR_BRT_W-1:0]      br_type;
    logic                      br_rvc;
    logic                      taken;
    logic [VA_W-1:0]           target;
    logic                      brk;
    logic [`BR_NPC_META_W-1:0] meta;
    logic                      present;
    logic [VA_W-1:0]           uncovered;
    logic [`BR_FAULT_W-1:0]    fault;
    logic                      not_branch;
    logic                      empty;
    logic                      seen;
    logic [`BR_OFF_W-1:0]      first_rel;
  } entry_t;

  // The beat the back end took in the last cycle, which the queue sees a
  // cycle late
  localparam int LANES = `BR_LANES;
  logic [LANES-1:0]          beat_taken;
  logic [IDX_W-1:0]          beat_idx   [LANES];
  logic [`BR_OFF_W-1:0]      beat_offset[LANES];

  entry_t                   model_entry       [DEPTH];
  int                       model_head;
  int                       model_tail;
  int                       model_fetch;
  int                       model_probe;
  int                       model_prefetch;
  int                       model_final;
  bit                       model_p2_valid;
  int                       model_p2_seq;
  bit                       model_p3_valid;
  int                       model_p3_seq;
  logic   [`BR_FAULT_W-1:0] model_fault;
  bit                       model_tr_valid;
  entry_t                   model_tr_entry;
  logic   [  `BR_OFF_W-1:0] model_tr_off;
  logic                     model_tr_br_valid;
  logic   [  `BR_BRT_W-1:0] model_tr_type;
  logic                     model_tr_rvc;
  logic                     model_tr_taken;
  logic   [       VA_W-1:0] model_tr_target;
  logic                     model_tr_mispred;

  // Predecode correction held for a cycle, as the queue registers it
  bit                       held_pd_valid;
  int                       held_pd_seq;
  logic   [      PTR_W-1:0] held_pd_ptr;
  logic   [  `BR_REL_W-1:0] held_pd_rel;
  logic   [  `BR_REL_W-1:0] held_pd_end_rel;
  logic   [       VA_W-1:0] held_pd_target;

  int                       passed = 0;
  int                       failed = 0;
  int                       cycles = 0;
  int                       squash_count = 0;
  int                       skip_count = 0;
  int                       bypass_count = 0;
  int                       full_count = 0;
  int                       drop_count = 0;
  int                       passed_count = 0;
  int                       ov_end_count = 0;
  int                       ov_redirect_count = 0;
  int                       pd_extra_count = 0;

  function automatic logic [PTR_W-1:0] ptr_of(input int seq);
    int wrapped;
    wrapped = ((seq % (2 * DEPTH)) + 2 * DEPTH) % (2 * DEPTH);
    ptr_of  = {1'(wrapped / DEPTH), IDX_W'(wrapped % DEPTH)};
  endfunction

  function automatic int seq_of_idx(input int idx);
    seq_of_idx = model_head + ((idx - (model_head % DEPTH) + DEPTH) % DEPTH);
  endfunction

  function automatic bit seq_live_ptr(input logic [PTR_W-1:0] p, output int seq);
    seq = seq_of_idx(int'(p[IDX_W-1:0]));
    seq_live_ptr = (int'(p[IDX_W-1:0]) < DEPTH) && (ptr_of(seq) == p) && (seq < model_tail);
  endfunction

  function automatic logic [`BR_FAULT_W-1:0] target_fault(
      input logic [63:`BR_PA_W] target, input logic [1:0] mode_priv, input logic [3:0] mode);
    bit translated;
    translated = (mode_priv != `BR_PRIV_M) && (mode == `BR_SATP_SV39 || mode == `BR_SATP_SV48);
    if (translated)
      target_fault = (target[63:47] == '0 || target[63:47] == '1) ? `BR_FAULT_NONE : `BR_FAULT_PAGE;
    else target_fault = (target == '0) ? `BR_FAULT_NONE : `BR_FAULT_ACCESS;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("FAIL at cycle %0d: %s", cycles, what);
    end
  endtask

  task automatic idle_inputs();
    enq_valid = 1'b0;
    enq_start = '0;
    enq_end_rel = '0;
    enq_br_valid = 1'b0;
    enq_br_type = '0;
    enq_br_rvc = 1'b0;
    enq_taken = 1'b0;
    enq_target = '0;
    enq_meta = '0;
    s_redirect_valid = 1'b0;
    s_redirect_ftq = '0;
    s_redirect_offset = '0;
    s_redirect_keep = 1'b0;
    s_redirect_target = '0;
    s_redirect_taken = 1'b0;
    s_redirect_type = '0;
    s_redirect_rvc = 1'b0;
    pd_valid = 1'b0;
    pd_ptr = '0;
    pd_rel = '0;
    pd_end_rel = '0;
    pd_target = '0;
    tage_ov_valid = 1'b0;
    tage_ov_ptr = '0;
    tage_ov_taken = 1'b0;
    tage_ov_target = '0;
    ind_ov_valid = 1'b0;
    ind_ov_ptr = '0;
    ind_ov_taken = 1'b0;
    ind_ov_target = '0;
    fetch_adv = 1'b0;
    s_commit_valid = 1'b0;
    s_commit_ftq = '0;
    s_commit_offset = '0;
    s_commit_br_valid = 1'b0;
    s_commit_type = '0;
    s_commit_rvc = 1'b0;
    s_commit_taken = 1'b0;
    s_commit_target = '0;
    s_commit_mispred = 1'b0;
    prefetch_ready = 1'b0;
    pr_valid = 1'b0;
    pr_ptr = '0;
    pr_present = 1'b0;
    pr_uncovered_pc = '0;
    uop_valid = '0;
    uop_ready = 1'b0;
    uop_data = '0;
    uop_ftq = '0;
    uop_pc = '0;
  endtask

  task automatic model_reset();
    model_head = 0;
    model_tail = 0;
    model_fetch = 0;
    model_probe = 0;
    model_prefetch = 0;
    model_final = 0;
    model_p2_valid = 0;
    model_p3_valid = 0;
    model_fault = `BR_FAULT_NONE;
    model_tr_valid = 0;
    held_pd_valid = 0;
    beat_taken = '0;
  endtask

  // Last cycle's beat: per entry the rel of its oldest lane, then the
  // youngest block of the beat. A block older than that one with no
  // micro-op taken never gets one, so it is empty. A back-end squash decides
  // the bit of its own block.
  task automatic apply_beat(input int squashed_seq);
    bit hit[DEPTH];
    logic [`BR_OFF_W-1:0] rel[DEPTH];
    int last_seq;
    bit last_live;
    for (int entry = 0; entry < DEPTH; entry++) hit[entry] = 1'b0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (beat_taken[lane] && int'(beat_idx[lane]) < DEPTH) begin
        hit[beat_idx[lane]] = 1'b1;
        rel[beat_idx[lane]] = beat_offset[lane] - {model_entry[beat_idx[lane]].start[5], 4'b0};
      end
    end
    last_live = 1'b0;
    last_seq  = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_taken[lane]) begin
        last_seq  = seq_of_idx(int'(beat_idx[lane]));
        last_live = (int'(beat_idx[lane]) < DEPTH) && (last_seq < model_tail);
      end
    end
    if (last_live)
      for (int seq = model_head; seq < last_seq; seq++)
        if (!model_entry[seq%DEPTH].seen && !hit[seq%DEPTH] && (seq != squashed_seq) &&
            !model_entry[seq%DEPTH].empty) begin
          model_entry[seq%DEPTH].empty = 1'b1;
          passed_count++;
        end
    for (int entry = 0; entry < DEPTH; entry++)
      if (hit[entry] && !model_entry[entry].seen) begin
        model_entry[entry].seen = 1'b1;
        model_entry[entry].first_rel = rel[entry];
      end
  endtask

  function automatic int walk(input int seq, input bit adv, input bit enq, input bit squash,
                              input int keep_end, input int head);
    int next;
    next = seq;
    if (adv && ((seq < model_tail) || enq)) next = seq + 1;
    if (squash && next > keep_end) next = keep_end;
    if (next < head) next = head;
    walk = next;
  endfunction

  // Mid-cycle scoring: check what the queue shows against the model, then
  // advance the model by the inputs of this cycle
  task automatic score_cycle();
    bit squash;
    bit backend;
    bit live;
    bit held_live;
    bit redirect_first;
    bit retained;
    bit override;
    bit ov_live;
    int ov_seq;
    bit pd_in_live;
    int pd_in_seq;
    int redirect_seq;
    logic [`BR_REL_W-1:0] redirect_rel;
    bit enq;
    bit commit;
    bit drop;
    int squash_seq;
    int keep_end;
    int commit_seq;
    int pr_seq;
    int head_next;
    int final_next;
    logic [`BR_REL_W-1:0] rel;
    logic [PTR_W-1:0] exp_sq_ptr;
    entry_t e;

    squash = 1'b0;
    backend = 1'b0;
    override = 1'b0;
    live = 1'b0;
    keep_end = model_tail;
    squash_seq = 0;
    rel = '0;
    if (rst) begin
      check(!sq_valid, "no squash in reset");
      // The first reset cycle still shows the flops from before the reset
      if (rst_last)
        check(enq_ready && !fetch_valid, "empty queue after the first reset cycle");
    end else begin
      // Back-end redirect and the held correction, the older wins
      held_live = held_pd_valid && (held_pd_seq >= model_head) && (held_pd_seq < model_tail);
      redirect_first = 1'b1;
      if (s_redirect_valid) begin
        redirect_seq = seq_of_idx(int'(s_redirect_ftq));
        live = (int'(s_redirect_ftq) < DEPTH) && (redirect_seq < model_tail);
        if (live)
          redirect_rel = {
            1'b0, 5'(s_redirect_offset - {model_entry[redirect_seq%DEPTH].start[5], 4'b0})
          };
        else redirect_rel = {1'b0, s_redirect_offset};
        // A held correction older than the redirect is kept for a cycle
        redirect_first = !live || !held_live || (redirect_seq < held_pd_seq) ||
            ((redirect_seq == held_pd_seq) && (redirect_rel <= held_pd_rel));
      end
      if (s_redirect_valid) begin
        squash = 1'b1;
        backend = 1'b1;
        squash_seq = redirect_seq;
        rel = redirect_rel;
        if (live) begin
          keep_end = squash_seq + 1;
          exp_sq_ptr = ptr_of(squash_seq);
        end else begin
          keep_end = model_head;
          exp_sq_ptr = ptr_of(model_head - 1);
        end
      end

      // An override of a block whose end is not a branch, or whose
      // correction is held, is dropped
      ov_live = ov_valid && seq_live_ptr(ov_ptr, ov_seq);
      if (ov_live && (model_entry[ov_seq%DEPTH].not_branch || (held_live && ov_seq == held_pd_seq)))
        ov_live = 1'b0;
      if (!squash && ov_live && (!held_live || ov_seq < held_pd_seq)) begin
        squash = 1'b1;
        override = 1'b1;
        live = 1'b1;
        squash_seq = ov_seq;
        // An override keeps the whole block, taken or not
        rel = model_entry[ov_seq%DEPTH].end_rel - 6'd1;
        keep_end = squash_seq + 1;
        exp_sq_ptr = ov_ptr;
      end else if (!squash && held_live) begin
        squash = 1'b1;
        live = 1'b1;
        squash_seq = held_pd_seq;
        rel = held_pd_rel;
        keep_end = squash_seq + 1;
        exp_sq_ptr = held_pd_ptr;
      end

      if (override && model_entry[squash_seq%DEPTH].end_rel >= 6'd32) ov_end_count++;
      if (backend && ov_valid && seq_live_ptr(ov_ptr, ov_seq)) ov_redirect_count++;

      // Squash bus
      check(sq_valid == squash, "sq_valid");
      if (squash) begin
        squash_count++;
        check(sq_ptr == exp_sq_ptr, $sformatf("sq_ptr %h expected %h", sq_ptr, exp_sq_ptr));
        check(sq_backend == backend, "sq_backend");
        check(sq_src == (backend ? `BR_SQSRC_BACKEND :
                         (override ? `BR_SQSRC_OVERRIDE : `BR_SQSRC_PREDECODE)), "sq_src");
        check(sq_keep == (backend ? s_redirect_keep : 1'b1), "sq_keep");
        check(sq_target == (backend ? s_redirect_target[VA_W-1:0] :
                            (override ? ov_target : held_pd_target)), $sformatf(
              "sq_target %h from source %0d at rel %0d, expected %h", sq_target, sq_src, sq_rel,
              backend ? s_redirect_target[VA_W-1:0] : (override ? ov_target : held_pd_target)));
        if (live) check(sq_rel == rel, $sformatf("sq_rel %0d expected %0d", sq_rel, rel));

        // Rewritten ending branch of the squashed block
        if (live && backend)
          check(sq_brtype == (s_redirect_keep ? s_redirect_type : `BR_BRT_NONE) &&
                    (!s_redirect_keep || sq_taken == s_redirect_taken),
                $sformatf("redirect sq_brtype %0d sq_taken %0d", sq_brtype, sq_taken));
        else if (live && override) begin
          check(sq_taken == ov_taken, $sformatf("override sq_taken %0d expected %0d", sq_taken,
                                                ov_taken));
          if (model_entry[squash_seq%DEPTH].br_valid)
            check(sq_brtype == model_entry[squash_seq%DEPTH].br_type, $sformatf(
                  "override sq_brtype %0d expected %0d", sq_brtype,
                  model_entry[squash_seq%DEPTH].br_type));
        end else if (live)
          check(sq_brtype == `BR_BRT_NONE && !sq_taken, $sformatf(
                "correction sq_brtype %0d sq_taken %0d", sq_brtype, sq_taken));
      end

      // Enqueue handshake
      check(enq_ready == (model_tail - model_head < DEPTH), "enq_ready");
      check(enq_room == (model_tail - model_head < DEPTH - 1), "enq_room");
      if (model_tail - model_head == DEPTH) full_count++;

      // Fetch read port
      check(fetch_valid == (model_fetch < model_tail), "fetch_valid");
      if (model_fetch < model_tail) begin
        e = model_entry[model_fetch%DEPTH];
        check(fetch_start == e.start, "fetch_start");
        check(fetch_end_rel == e.end_rel, $sformatf(
              "fetch_end_rel %0d expected %0d", fetch_end_rel, e.end_rel));
        check(fetch_brk == e.brk, "fetch_brk");
        check(fetch_br_valid == e.br_valid, "fetch_br_valid");
        check(fetch_br_type == e.br_type, "fetch_br_type");
        check(fetch_br_rvc == e.br_rvc, "fetch_br_rvc");
        check(fetch_taken == e.taken, "fetch_taken");
        check(fetch_target == e.target, "fetch_target");
        check(fetch_fault == e.fault, $sformatf("fetch_fault %0d expected %0d", fetch_fault, e.fault
              ));
        check(fetch_present == e.present, "fetch_present");
        check(fetch_uncovered == e.uncovered, "fetch_uncovered");
      end

      // Probe read port and the block one past it
      if (model_probe < model_tail) begin
        e = model_entry[model_probe%DEPTH];
        check(probe_start == e.start && probe_end_rel == e.end_rel && probe_brk == e.brk &&
                  probe_target == e.target && probe_fault == e.fault, $sformatf(
              "probe word: end %0d brk %0d target %h, expected end %0d brk %0d target %h",
              probe_end_rel, probe_brk, probe_target, e.end_rel, e.brk, e.target));
      end
      if (model_probe + 1 < model_tail) begin
        e = model_entry[(model_probe+1)%DEPTH];
        check(probe_ahead_start == e.start && probe_ahead_end_rel == e.end_rel &&
                  probe_ahead_brk == e.brk && probe_ahead_target == e.target, $sformatf(
              "probe ahead word: end %0d brk %0d target %h, expected end %0d brk %0d target %h",
              probe_ahead_end_rel, probe_ahead_brk, probe_ahead_target, e.end_rel, e.brk,
              e.target));
      end
    end

    // Model update
    if (rst) begin
      model_reset();
    end else begin
      enq = enq_valid && !squash && (model_tail - model_head < DEPTH);
      if (fetch_adv && model_fetch == model_tail && enq) bypass_count++;

      // Rewrite of the squashed entry
      if (squash && live) begin
        e = model_entry[squash_seq%DEPTH];
        if (backend && s_redirect_keep) begin
          e.end_rel = rel + (s_redirect_rvc ? 6'd1 : 6'd2);
          e.br_valid = s_redirect_type != `BR_BRT_NONE;
          e.br_type = s_redirect_type;
          e.br_rvc = s_redirect_rvc;
          e.taken = s_redirect_taken;
        end else if (backend) begin
          e.end_rel = rel;
          e.br_valid = 1'b0;
          e.br_type = `BR_BRT_NONE;
          e.br_rvc = 1'b0;
          e.taken = 1'b0;
        end else if (override) begin
          e.taken = ov_taken;
        end else begin
          e.end_rel = held_pd_end_rel;
          e.br_valid = 1'b0;
          e.br_type = `BR_BRT_NONE;
          e.br_rvc = 1'b0;
          e.taken = 1'b0;
        end
        e.target = backend ? s_redirect_target[VA_W-1:0] : (override ? ov_target : held_pd_target);
        e.brk = backend || override;
        e.not_branch = !backend && !override;
        // A redirect without keep empties its block unless the block keeps
        // a taken micro-op older than the named one. A redirect with keep
        // names a micro-op that commits.
        if (backend) e.empty = !s_redirect_keep && !(e.seen && ({1'b0, e.first_rel} < rel));
        model_entry[squash_seq%DEPTH] = e;
      end

      // Commit, releasing any older block that never commits
      commit_seq = seq_of_idx(int'(s_commit_ftq));
      commit = s_commit_valid && (int'(s_commit_ftq) < DEPTH) &&
          commit_seq < (squash ? keep_end : model_tail);
      if (s_commit_valid) check(commit, "commit names a live block");
      model_tr_valid = commit;
      if (commit) begin
        if (commit_seq != model_head) skip_count++;
        model_tr_entry = model_entry[commit_seq%DEPTH];
        model_tr_off = s_commit_offset;
        model_tr_br_valid = s_commit_br_valid;
        model_tr_type = s_commit_type;
        model_tr_rvc = s_commit_rvc;
        model_tr_taken = s_commit_taken;
        model_tr_target = s_commit_target;
        model_tr_mispred = s_commit_mispred;
      end

      // The correction on the port is held unless this squash removes its
      // instruction, which includes the squash of the held copy itself
      pd_in_live = pd_valid && seq_live_ptr(pd_ptr, pd_in_seq);
      if (squash && ((pd_in_seq >= keep_end) ||
                     ((pd_in_seq == squash_seq) && !override && (rel <= pd_rel))))
        pd_in_live = 1'b0;
      retained = backend && held_live && !redirect_first;
      if (retained && !((pd_in_seq < held_pd_seq) ||
                        ((pd_in_seq == held_pd_seq) && (pd_rel < held_pd_rel))))
        pd_in_live = 1'b0;
      held_pd_valid = pd_in_live || retained;
      if (pd_in_live) begin
        if (pd_rel >= 6'd32) pd_extra_count++;
        held_pd_seq = pd_in_seq;
        held_pd_ptr = pd_ptr;
        held_pd_rel = pd_rel;
        held_pd_end_rel = pd_end_rel;
        held_pd_target = pd_target;
        // A correction in the extra window ends the block with its second
        // window, and the next block starts at the extra window
        if (pd_rel >= 6'd32) begin
          held_pd_rel = 6'd31;
          held_pd_end_rel = 6'd32;
          held_pd_target = {model_entry[pd_in_seq%DEPTH].start[VA_W-1:5], 5'b0} + 48'd64;
        end
      end
      // An emptied oldest block retires without a commit in a quiet cycle,
      // once fetch, probe and prefetch have all passed it
      drop = !squash && !commit && (model_head < model_tail) &&
          model_entry[model_head%DEPTH].empty && (model_fetch > model_head) &&
          (model_probe > model_head) && (model_prefetch > model_head);
      if (drop) begin
        drop_count++;
        if (pd_in_live && (pd_in_seq == model_head)) pd_in_live = 1'b0;
        if (held_pd_valid && (held_pd_seq == model_head)) held_pd_valid = 1'b0;
      end
      if (commit) head_next = commit_seq + 1;
      else if (drop) head_next = model_head + 1;
      else head_next = model_head;

      apply_beat((squash && live && backend) ? squash_seq : -1);

      // Probe result for a live block
      if (pr_valid && seq_live_ptr(pr_ptr, pr_seq) && pr_seq < keep_end) begin
        model_entry[pr_seq%DEPTH].present   = pr_present;
        model_entry[pr_seq%DEPTH].uncovered = pr_uncovered_pc;
      end

      // Enqueue
      if (enq) begin
        e.start = enq_start;
        e.end_rel = enq_end_rel;
        e.br_valid = enq_br_valid;
        e.br_type = enq_br_type;
        e.br_rvc = enq_br_rvc;
        e.taken = enq_taken;
        e.target = enq_target;
        e.brk = enq_taken;
        e.meta = enq_meta;
        // A probe result for the block being enqueued goes in with it
        e.present = pr_valid && (pr_ptr == ptr_of(model_tail)) && pr_present;
        e.uncovered = (pr_valid && (pr_ptr == ptr_of(model_tail))) ? pr_uncovered_pc : enq_start;
        e.fault = model_fault;
        e.not_branch = 1'b0;
        e.empty = 1'b0;
        e.seen = 1'b0;
        model_entry[model_tail%DEPTH] = e;
      end

      // Pointers
      // The probe pointer steps on a result for its own block, the prefetch
      // pointer on readiness while it is behind the probe pointer or steps
      // with it
      model_fetch = walk(model_fetch, fetch_adv, enq, squash, keep_end, head_next);
      model_prefetch = walk(model_prefetch, prefetch_ready && ((model_prefetch != model_probe) ||
                            (pr_valid && (pr_ptr == ptr_of(model_probe)))), enq, squash, keep_end,
                            head_next);
      model_probe = walk(model_probe, pr_valid && (pr_ptr == ptr_of(model_probe)), enq, squash,
                         keep_end, head_next);
      final_next = model_final;
      if (model_p3_valid && !(squash && model_p3_seq >= keep_end)) final_next = model_p3_seq + 1;
      if (squash && final_next > keep_end) final_next = keep_end;
      if (final_next < head_next) final_next = head_next;
      model_final = final_next;
      model_p3_valid = model_p2_valid && !(squash && model_p2_seq >= keep_end);
      model_p3_seq = model_p2_seq;
      model_p2_valid = enq;
      model_p2_seq = model_tail;
      if (squash) model_tail = keep_end;
      else if (enq) model_tail = model_tail + 1;
      model_head = head_next;
      if (backend) model_fault = target_fault(s_redirect_target[63:`BR_PA_W], priv, satp_mode);
      beat_taken = uop_valid & {LANES{uop_ready}};
      for (int lane = 0; lane < LANES; lane++) begin
        beat_idx[lane] = uop_ftq[lane*IDX_W+:IDX_W];
        beat_offset[lane] = uop_pc[lane*VA_W+1+:`BR_OFF_W];
      end
    end

  endtask

  // State the queue registered at the last edge
  task automatic score_registered();

    begin
      check(tail_ptr == ptr_of(model_tail), $sformatf(
            "tail_ptr %h expected %h", tail_ptr, ptr_of(model_tail)));
      check(commit_ptr == ptr_of(model_head), "commit_ptr");
      check(fetch_ptr == ptr_of(model_fetch), $sformatf(
            "fetch_ptr %h expected %h", fetch_ptr, ptr_of(model_fetch)));
      check(probe_ptr == ptr_of(model_probe), "probe_ptr");
      check(prefetch_ptr == ptr_of(model_prefetch), "prefetch_ptr");
      check(final_ptr == ptr_of(model_final), $sformatf(
            "final_ptr %h expected %h", final_ptr, ptr_of(model_final)));
      check(int'(count) == model_tail - model_head, "count");
      check(tr_valid == model_tr_valid, "tr_valid");
      if (model_tr_valid) begin
        check(tr_start == model_tr_entry.start, "tr_start");
        check(tr_meta == model_tr_entry.meta, "tr_meta");
        check(
            tr_br_valid == model_tr_br_valid && tr_br_off == model_tr_off &&
                  tr_br_type == model_tr_type && tr_br_rvc == model_tr_rvc &&
                  tr_taken == model_tr_taken && tr_target == model_tr_target &&
                  tr_mispred == model_tr_mispred,
            "training branch fields");
      end
    end
  endtask

  bit scoreboard_armed;

  initial scoreboard_armed = 1'b0;

  always @(negedge clk) begin
    if (scoreboard_armed) score_registered();
    score_cycle();
    scoreboard_armed <= 1'b1;
    rst_last <= rst;
  end

  // Stimulus is driven just after each rising edge
  task automatic step();
    @(posedge clk);
    #1;
    cycles++;
  endtask

  // Cycle watchdog, independent of the stimulus
  int watchdog_count;

  initial watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Stimulus helpers

  // enq_ready and fetch_valid come from flops with no reset gate after
  // them, so they must not move at the moment the reset rises
  task automatic do_reset(input int cycles_in_reset);
    logic [1:0] outputs_before;
    outputs_before = {enq_ready, fetch_valid};
    rst = 1'b1;
    #1;
    check({enq_ready, fetch_valid} === outputs_before, $sformatf(
          "enq_ready, fetch_valid went from %b to %b as reset rose", outputs_before,
          {enq_ready, fetch_valid}));
    repeat (cycles_in_reset) step();
    rst = 1'b0;
  endtask

  task automatic set_block(input int seq);
    enq_start = {16'h0000, 32'(seq * 40 + 32'h8000_0000)} & ~48'h1;
    enq_end_rel = 6'(seq % 33);
    enq_br_valid = seq[0];
    enq_br_type = 3'(seq % 7);
    enq_br_rvc = seq[1];
    enq_taken = seq[2];
    enq_target = {16'h0000, 32'(seq * 1000)};
    enq_meta = 16'(seq * 7 + 3);
  endtask

  task automatic enqueue(input int n);
    for (int i = 0; i < n; i++) begin
      idle_inputs();
      enq_valid = 1'b1;
      set_block(model_tail);
      step();
    end
    idle_inputs();
  endtask

  // P3 override of block seq from br_tage or br_ind
  task automatic send_override(input bit from_tage, input int seq, input bit taken,
                          input logic [VA_W-1:0] target);
    if (from_tage) begin
      tage_ov_valid = 1'b1;
      tage_ov_ptr = ptr_of(seq);
      tage_ov_taken = taken;
      tage_ov_target = target;
    end else begin
      ind_ov_valid = 1'b1;
      ind_ov_ptr = ptr_of(seq);
      ind_ov_taken = taken;
      ind_ov_target = target;
    end
  endtask

  // A probe result for the block at the probe pointer that repeats what the
  // entry holds, so only the pointer moves. A block being enqueued gets the
  // unprobed values.
  task automatic probe_step();
    if (model_probe < model_tail) begin
      pr_valid = 1'b1;
      pr_ptr = ptr_of(model_probe);
      pr_present = model_entry[model_probe%DEPTH].present;
      pr_uncovered_pc = model_entry[model_probe%DEPTH].uncovered;
    end else if (enq_valid) begin
      pr_valid = 1'b1;
      pr_ptr = ptr_of(model_probe);
      pr_present = 1'b0;
      pr_uncovered_pc = enq_start;
    end
  endtask

  task automatic advance_fetch(input int n);
    for (int i = 0; i < n; i++) begin
      idle_inputs();
      fetch_adv = 1'b1;
      prefetch_ready = 1'b1;
      probe_step();
      step();
    end
    idle_inputs();
  endtask

  // Commit of the n oldest blocks, one a cycle
  task automatic commit_oldest(input int n);
    int first;
    first = model_head;
    for (int i = 0; i < n; i++) begin
      idle_inputs();
      s_commit_valid = 1'b1;
      s_commit_ftq = IDX_W'((first + i) % DEPTH);
      s_commit_offset = 5'(i);
      s_commit_br_valid = 1'b1;
      s_commit_type = `BR_BRT_COND;
      s_commit_taken = i[0];
      s_commit_target = 48'h1234_0000 + 48'(i);
      step();
    end
    idle_inputs();
    if (n > 0) step();
  endtask

  task automatic drain();
    idle_inputs();
    advance_fetch(model_tail - model_fetch);
    repeat (3) step();
    commit_oldest(model_tail - model_head);
  endtask

  task automatic redirect(input int seq, input logic [4:0] offset, input bit keep,
                          input logic [2:0] cause, input logic [2:0] brtype, input bit rvc,
                          input bit taken, input logic [63:0] target);
    idle_inputs();
    s_redirect_valid = 1'b1;
    s_redirect_ftq = IDX_W'(seq % DEPTH);
    s_redirect_offset = offset;
    s_redirect_keep = keep;
    s_redirect_target = target;
    s_redirect_type = brtype;
    s_redirect_rvc = rvc;
    s_redirect_taken = taken;
    // cause only selects the test case; the queue treats every cause alike
    if (cause == `BR_RD_EXC) s_redirect_keep = 1'b0;
    step();
    idle_inputs();
  endtask

  // Directed tests

  task automatic test_first_cycle_redirect();
    $display("first-cycle redirect");
    do_reset(3);
    priv = `BR_PRIV_M;
    satp_mode = `BR_SATP_BARE;
    redirect(5, 5'd3, 1'b1, `BR_RD_REPLAY, `BR_BRT_NONE, 1'b0, 1'b0, 64'h0000_1000_0000_0000);
    check(int'(count) == 0 && tail_ptr == 0,
          "queue stays empty after a redirect in the first cycle");
    enqueue(2);
    check(fetch_valid && fetch_fault == `BR_FAULT_ACCESS,
          "bare target above 2^44 tags access fault");
    drain();
    redirect(0, 5'd0, 1'b1, `BR_RD_REPLAY, `BR_BRT_NONE, 1'b0, 1'b0, 64'h0000_0000_8000_0000);
    enqueue(1);
    check(fetch_fault == `BR_FAULT_NONE, "good target clears the fault");
    drain();
  endtask

  task automatic test_full();
    $display("full queue");
    do_reset(2);
    enqueue(DEPTH);
    check(int'(count) == DEPTH && !enq_ready, "queue full");
    enq_valid = 1'b1;
    set_block(999);
    repeat (4) step();
    idle_inputs();
    check(int'(count) == DEPTH, "no enqueue while full");
    advance_fetch(DEPTH);
    repeat (3) step();
    commit_oldest(1);
    enqueue(1);
    check(int'(count) == DEPTH, "refilled one slot");
    commit_oldest(5);
    enqueue(5);
    drain();
  endtask

  // Squash at every position for several wrap positions
  task automatic test_squash_everywhere();
    $display("squash at every position");
    do_reset(2);
    for (int base = 0; base < 2 * DEPTH + 3; base += 7) begin
      for (int fill = 1; fill <= DEPTH; fill += (fill < 4 ? 1 : 5)) begin
        for (int n = 0; n < fill; n++) begin
          enqueue(fill);
          advance_fetch(fill / 2);
          redirect(model_head + n, 5'(n), n[0], `BR_RD_DIR, `BR_BRT_COND, n[1], 1'b1,
                   64'h0000_0000_9000_0000 + 64'(n * 2));
          check(int'(count) == n + 1, $sformatf("squash at %0d of %0d keeps %0d", n, fill, n + 1));
          drain();
        end
      end
      enqueue(7);
      drain();
    end
    // Full queue, squash at every position and one position across the wrap
    for (int n = 0; n < DEPTH; n++) begin
      enqueue(DEPTH);
      advance_fetch(DEPTH);
      repeat (3) step();
      redirect(model_head + n, 5'd31, 1'b1, `BR_RD_TARGET, `BR_BRT_JALR, 1'b0, 1'b1,
               64'hffff_ffff_ffff_f000);
      check(int'(count) == n + 1, "full queue squash");
      drain();
      enqueue(1);
      drain();
    end
  endtask

  // Mid-block redirects of every cause; the fetch pointer is left on the
  // redirected block so its rewritten fields can be read back.
  task automatic test_mid_block_causes();
    logic [2:0] brtype;
    logic [`BR_FAULT_W-1:0] fault_before;
    bit keep;
    $display("mid-block redirects");
    do_reset(2);
    priv = `BR_PRIV_S;
    satp_mode = `BR_SATP_SV48;
    for (int cause = 0; cause <= 6; cause++) begin
      for (int variant = 0; variant < 8; variant++) begin
        keep = (3'(cause) == `BR_RD_EXC) ? 1'b0 : (3'(cause) == `BR_RD_REPLAY) ? variant[0] : 1'b1;
        case (3'(cause))
          `BR_RD_DIR: brtype = `BR_BRT_COND;
          `BR_RD_TARGET: brtype = variant[1] ? `BR_BRT_ICALL : `BR_BRT_JALR;
          `BR_RD_RET: brtype = `BR_BRT_RET;
          `BR_RD_MISFETCH: brtype = variant[1] ? `BR_BRT_JAL : `BR_BRT_NONE;
          default: brtype = `BR_BRT_NONE;
        endcase
        enqueue(3);
        idle_inputs();
        enq_valid = 1'b1;
        set_block(model_tail);
        enq_start = 48'h0000_4000_0000 + 48'(variant * 34);
        step();
        enqueue(2);
        advance_fetch(3);
        fault_before = fetch_fault;
        redirect(model_head + 3, 5'(variant * 5 + cause), keep, 3'(cause), brtype, variant[2],
                 variant[1], variant[0] ? 64'hffff_8000_0000_1000 : 64'h0000_8000_0000_0000);
        check(fetch_valid && fetch_brk, "rewritten block breaks the stream");
        check(fetch_fault == fault_before, "fault of the rewritten block is kept");
        enqueue(1);
        advance_fetch(1);
        check(fetch_fault == (variant[0] ? `BR_FAULT_NONE : `BR_FAULT_PAGE),
              "translated target canonical check");
        drain();
      end
    end
  endtask

  task automatic test_predecode();

    $display("predecode squash");
    do_reset(2);
    priv = `BR_PRIV_U;
    satp_mode = `BR_SATP_SV39;
    redirect(0, 5'd0, 1'b1, `BR_RD_REPLAY, `BR_BRT_NONE, 1'b0, 1'b0, 64'h8000_0000_0000_0000);
    for (int n = 0; n < 6; n++) begin
      enqueue(6);
      advance_fetch(2);
      idle_inputs();
      pd_valid = 1'b1;
      pd_ptr = ptr_of(model_head + n);
      pd_rel = 6'(n + 3);
      pd_end_rel = 6'(n + 5);
      pd_target = 48'h0000_0000_7000 + 48'(n);
      step();
      idle_inputs();
      step();
      check(int'(count) == n + 1, "predecode squash keeps the block");
      enqueue(1);
      check(fetch_fault == `BR_FAULT_PAGE, "predecode squash keeps the target fault");
      drain();
    end
    // A redirect and the held correction in one cycle. The redirect takes
    // the bus, and a correction older than it, which the back end never
    // causes, squashes in the next cycle.
    for (int k = 0; k < 4; k++) begin
      enqueue(8);
      idle_inputs();
      pd_valid = 1'b1;
      pd_ptr = ptr_of(model_head + ((k == 1) ? 5 : 2));
      pd_rel = 6'd6;
      pd_end_rel = 6'd8;
      step();
      idle_inputs();
      s_redirect_valid = 1'b1;
      s_redirect_ftq = IDX_W'((model_head + ((k == 0) ? 5 : 2)) % DEPTH);
      s_redirect_offset = {model_entry[(model_head+2)%DEPTH].start[5], 4'b0} +
          ((k == 2) ? 5'd4 : ((k == 3) ? 5'd6 : 5'd9));
      s_redirect_target = 64'h0000_0000_0000_2000;
      s_redirect_keep = 1'b1;
      dut.u_br_ftq_checker.allow_young_redirect = (k == 0);
      #1;
      check(sq_valid && sq_backend, $sformatf("the redirect takes the bus, case %0d", k));
      step();
      idle_inputs();
      dut.u_br_ftq_checker.allow_young_redirect = 1'b0;
      #1;
      check(sq_valid == (k == 0), $sformatf("an older correction squashes next, case %0d", k));
      step();
      check(int'(count) == 3, "the older squash stands");
      drain();
    end
  endtask

  // Return address of a call found by the back end. A fused auipc and jalr
  // that the back end has taken returns 8 bytes after the auipc, or 6 when
  // the jalr is 16 bits, and a plain jalr 4 bytes after it, whatever the
  // lanes around them carry.
  task automatic test_fused_call();
    logic [VA_W-1:0] call_pc;
    logic [`BR_UOP_W-1:0] uop;
    logic [VA_W-1:0] length;
    int seq;
    int kind;
    $display("return address of fused and plain calls");
    do_reset(2);
    for (int k = 0; k < 12; k++) begin
      kind = k % 3;
      enqueue(4);
      advance_fetch(4);
      repeat (3) step();
      // A plain call goes in a block with no predicted branch, whose end
      // would otherwise stand for the second half of a pair
      seq = model_head + 1 + k % 3;
      if ((kind == 0) && model_entry[seq%DEPTH].br_valid)
        seq = (seq == model_head + 3) ? seq - 1 : seq + 1;
      call_pc = model_entry[seq%DEPTH].start + 48'(2 * (k + 1));
      idle_inputs();
      uop = '0;
      uop[`BR_UOP_KIND] = (kind != 0) ? `BR_KIND_FUSED : `BR_KIND_SINGLE;
      uop[`BR_UOP_FKIND] = (kind != 0) ? `BR_FKIND_AUIPC_JALR : `BR_FKIND_NONE;
      uop[`BR_UOP_BRVC] = (kind == 2);
      uop_ready = 1'b1;
      for (int lane = 0; lane < `BR_LANES; lane++) begin
        uop_valid[lane] = lane <= k % 4 + 1;
        uop_ftq[lane*IDX_W+:IDX_W] = IDX_W'((model_head + (lane == k % 4 ? seq - model_head : 0)) % DEPTH);
        uop_pc[lane*VA_W+:VA_W] = (lane == k % 4) ? call_pc : 48'h1000 + 48'(lane * 4);
        uop_data[lane*`BR_UOP_W+:`BR_UOP_W] = (lane == k % 4) ? uop : '0;
      end
      step();
      idle_inputs();
      step();
      redirect(seq, call_pc[5:1], 1'b1, `BR_RD_TARGET, `BR_BRT_ICALL, 1'b0, 1'b1,
               64'h0000_0000_0000_3000);
      length = (kind == 0) ? 48'd4 : (kind == 1) ? 48'd8 : 48'd6;
      check(sq_ret_pc == call_pc + length,
            $sformatf("call of kind %0d at %h returns to %h", kind, call_pc, sq_ret_pc));
      drain();
    end
  endtask

  // Two fused calls of one block taken in one cycle, one with a 16-bit jalr
  // and one with a 32-bit jalr. The older call sets the mark, so its own
  // length must come back.
  task automatic test_fused_call_pair();
    logic [VA_W-1:0] first_pc;
    logic [`BR_UOP_W-1:0] uop;
    int seq;
    bit first_rvc;
    $display("return address of the first of two fused calls");
    do_reset(2);
    for (int k = 0; k < 4; k++) begin
      first_rvc = k[0];
      enqueue(4);
      advance_fetch(4);
      repeat (3) step();
      seq = model_head + 1 + k % 3;
      first_pc = model_entry[seq%DEPTH].start + 48'(2 * k);
      idle_inputs();
      uop = '0;
      uop[`BR_UOP_KIND] = `BR_KIND_FUSED;
      uop[`BR_UOP_FKIND] = `BR_FKIND_AUIPC_JALR;
      uop_ready = 1'b1;
      for (int lane = 0; lane < `BR_LANES; lane++) begin
        uop_valid[lane] = 1'b1;
        uop_ftq[lane*IDX_W+:IDX_W] = IDX_W'(seq % DEPTH);
        uop_pc[lane*VA_W+:VA_W] = first_pc + 48'(lane * 4);
        uop_data[lane*`BR_UOP_W+:`BR_UOP_W] = '0;
      end
      uop[`BR_UOP_BRVC] = first_rvc;
      uop_data[(k/2)*`BR_UOP_W+:`BR_UOP_W] = uop;
      uop_pc[(k/2)*VA_W+:VA_W] = first_pc;
      uop[`BR_UOP_BRVC] = !first_rvc;
      uop_data[(k/2+2)*`BR_UOP_W+:`BR_UOP_W] = uop;
      uop_pc[(k/2+2)*VA_W+:VA_W] = first_pc + (first_rvc ? 48'd6 : 48'd8);
      step();
      idle_inputs();
      step();
      redirect(seq, first_pc[5:1], 1'b1, `BR_RD_TARGET, `BR_BRT_ICALL, 1'b0, 1'b1,
               64'h0000_0000_0000_3000);
      check(sq_ret_pc == first_pc + (first_rvc ? 48'd6 : 48'd8),
            $sformatf("first call at %h (16-bit jalr %0d) returns to %h", first_pc, first_rvc,
                      sq_ret_pc));
      drain();
    end
  endtask

  // Overrides meeting predecode corrections. An override of a block whose
  // correction is held, or whose end was corrected, is dropped. An override
  // in the cycle a correction arrives is applied and the correction undoes
  // it a cycle later. Across blocks the older squash wins.
  task automatic test_override();
    int seq;
    $display("overrides and predecode corrections");
    do_reset(2);
    for (int k = 0; k < 4; k++) begin
      enqueue(3);
      seq = model_tail - 1;
      idle_inputs();
      pd_valid = 1'b1;
      pd_ptr = ptr_of((k == 2) ? seq - 1 : seq);
      pd_rel = 6'd3;
      pd_end_rel = 6'd5;
      pd_target = 48'h0000_0000_6000;
      if (k == 1 || k == 3) send_override(k == 1, seq, 1'b1, 48'h0000_0000_7000);
      #1;
      if (k == 1) check(sq_valid && sq_src == `BR_SQSRC_OVERRIDE, "override beside a new correction");
      step();
      idle_inputs();
      if (k != 3) send_override(k % 2 == 0, seq, 1'b1, 48'h0000_0000_7000);
      #1;
      check(sq_valid && sq_src == `BR_SQSRC_PREDECODE,
            $sformatf("held correction wins over the override, case %0d", k));
      step();
      idle_inputs();
      check(!fetch_valid || fetch_ptr != ptr_of(seq) || !fetch_brk, "corrected block has no break");
      drain();
    end
  endtask

  // An override of block N is on the squash bus in the same cycle as the
  // first P0 of its new path. The P1 block of that cycle is on the old path
  // and is dropped. The new path's first block is enqueued in the next
  // cycle at N+1, with the probe result of its P0 lookup, not at the old
  // tail N+2. Case 1 also has fetch and probe waiting at the tail.
  task automatic test_override_new_path();
    int n;
    logic [VA_W-1:0] new_start;
    $display("override with the new path's P0 in the squash cycle");
    do_reset(2);
    for (int k = 0; k < 2; k++) begin
      enqueue(2);
      if (k == 1) advance_fetch(model_tail - model_fetch);
      n = model_tail;
      for (int i = 0; i < 2; i++) begin
        idle_inputs();
        enq_valid = 1'b1;
        set_block(model_tail);
        fetch_adv = (k == 1);
        if (k == 1 && model_probe == model_tail) probe_step();
        step();
      end

      // Squash cycle: override of N, old-path block in P1
      idle_inputs();
      send_override(k == 0, n, 1'b1, 48'h0000_0000_9000 + 48'(k * 64));
      enq_valid = 1'b1;
      set_block(n + 2);
      #1;
      check(sq_valid && sq_src == `BR_SQSRC_OVERRIDE && sq_ptr == ptr_of(n),
            "override on the bus in its P0 cycle");
      check(tail_ptr == ptr_of(n + 2), "old tail before the squash");
      step();

      // Next cycle: P1 of the new path's first block, probed in its P0
      idle_inputs();
      check(tail_ptr == ptr_of(n + 1), "new path starts at N+1");
      new_start = 48'h0000_0000_9000 + 48'(k * 64);
      enq_valid = 1'b1;
      set_block(n + 1);
      enq_start = new_start;
      pr_valid = 1'b1;
      pr_ptr = ptr_of(n + 1);
      pr_present = 1'b1;
      pr_uncovered_pc = new_start + 48'h20;
      if (k == 1) begin
        fetch_adv = 1'b0;
        check(fetch_ptr == ptr_of(n + 1) && !fetch_valid, "fetch waits at N+1");
        check(probe_ptr == ptr_of(n + 1), "probe waits at N+1");
      end
      step();
      idle_inputs();
      check(tail_ptr == ptr_of(n + 2), "new block enqueued at N+1");
      if (k == 1) begin
        check(fetch_valid && fetch_ptr == ptr_of(n + 1), "fetch sees the new block");
        check(fetch_start == new_start && fetch_present && fetch_uncovered == new_start + 48'h20,
              "new block with its P0 probe result");
        check(probe_ptr == ptr_of(n + 2), "probe stepped over the new block");
        fetch_adv = 1'b1;
        step();
        idle_inputs();
      end
      drain();
    end
  endtask

  // Overrides of two blocks in one cycle, one from each predictor. br_tage's
  // is taken whether its block is the younger (case 0) or the older (case 1),
  // and br_ind's block keeps what it was enqueued with.
  task automatic test_override_pair();
    int tage_seq;
    int ind_seq;
    $display("overrides from both predictors in one cycle");
    do_reset(2);
    for (int k = 0; k < 2; k++) begin
      enqueue(3);
      tage_seq = (k == 0) ? model_tail - 1 : model_tail - 2;
      ind_seq = (k == 0) ? model_tail - 2 : model_tail - 1;
      idle_inputs();
      send_override(1'b1, tage_seq, 1'b0, 48'h0000_0000_a000 + 48'(k * 64));
      send_override(1'b0, ind_seq, 1'b1, 48'h0000_0000_b000 + 48'(k * 64));
      #1;
      check(sq_valid && sq_src == `BR_SQSRC_OVERRIDE && sq_ptr == ptr_of(tage_seq) &&
                sq_target == 48'h0000_0000_a000 + 48'(k * 64),
            $sformatf("TAGE's override wins, case %0d", k));
      step();
      idle_inputs();
      check(tail_ptr == ptr_of(tage_seq + 1), $sformatf("queue cut behind TAGE's block, case %0d", k));
      if (k == 0) begin
        advance_fetch(ind_seq - model_fetch);
        check(fetch_valid && fetch_ptr == ptr_of(ind_seq) && fetch_taken == 1'(ind_seq >> 2) &&
                  fetch_target == {16'h0000, 32'(ind_seq * 1000)},
              "br_ind's block as enqueued");
      end
      advance_fetch(tage_seq - model_fetch);
      check(fetch_valid && fetch_ptr == ptr_of(tage_seq) && !fetch_taken && fetch_brk &&
                fetch_target == 48'h0000_0000_a000 + 48'(k * 64),
            $sformatf("TAGE's block rewritten not taken, case %0d", k));
      drain();
    end
  endtask

  // Enqueue one block of a given shape. With bypass the fetch pointer steps
  // over it in the same cycle.
  task automatic enqueue_shape(input logic [VA_W-1:0] start, input logic [`BR_REL_W-1:0] end_rel,
                               input logic [`BR_BRT_W-1:0] br_type, input bit rvc, input bit taken,
                               input bit bypass);
    idle_inputs();
    enq_valid = 1'b1;
    set_block(model_tail);
    enq_start = start;
    enq_end_rel = end_rel;
    enq_br_valid = br_type != `BR_BRT_NONE;
    enq_br_type = br_type;
    enq_br_rvc = rvc;
    enq_taken = taken;
    enq_target = 48'h0000_0000_c000 + 48'(model_tail * 64);
    fetch_adv = bypass && (model_fetch == model_tail);
  endtask

  task automatic send_correction(input int seq, input logic [`BR_REL_W-1:0] rel,
                                 input logic [`BR_REL_W-1:0] end_rel);
    pd_valid = 1'b1;
    pd_ptr = ptr_of(seq);
    pd_rel = rel;
    pd_end_rel = end_rel;
    pd_target = {model_entry[seq%DEPTH].start[VA_W-1:5], 5'b0} + 48'(2 * end_rel);
  endtask

  // Overrides on the edge shapes of a block, meeting the other squash
  // sources. Block M is older and has passed P3, block N is overridden in
  // its P3 cycle and N+1 follows it. Variants:
  //   0: fetch and probe wait at N and read the rewrite
  //   1: fetch has passed N and moves back to N+1, probe waits at M and
  //      reads N one ahead
  //   2: a correction of N arrives with the override and undoes it
  //   3: a correction of N arrives a cycle after the override
  //   4: a redirect at M in the override cycle wins
  //   5: a correction of M arrives with the override and squashes next
  //   6: a correction of N+1 arrives with the override and is dropped
  //   7: a held correction of N wins over the override, which is dropped
  //   8: fetch steps over N in the override cycle and stays at N+1
  //   9: a held correction of M wins and the override is dropped
  task automatic override_edge(input int shape, input int variant);
    logic [VA_W-1:0] start;
    logic [`BR_REL_W-1:0] end_rel;
    logic [`BR_BRT_W-1:0] br_type;
    logic [`BR_REL_W-1:0] exp_rel;
    logic [`BR_REL_W-1:0] pd_rel_n;
    logic [`BR_REL_W-1:0] pd_end_n;
    logic [`BR_REL_W-1:0] exp_pd_rel;
    logic [`BR_REL_W-1:0] exp_pd_end;
    logic [VA_W-1:0] exp_pd_target;
    logic [VA_W-1:0] ov_to;
    bit rvc;
    bit taken;
    bit new_taken;
    int m;
    int n;
    string name;

    // start, end, ending branch, its length and both directions
    case (shape)
      0: {start, end_rel, br_type, rvc, taken, new_taken} =
          {48'h0000_8000_1000, 6'd33, `BR_BRT_COND, 1'b0, 1'b1, 1'b0};
      1: {start, end_rel, br_type, rvc, taken, new_taken} =
          {48'h0000_8000_1000, 6'd33, `BR_BRT_COND, 1'b0, 1'b0, 1'b1};
      2: {start, end_rel, br_type, rvc, taken, new_taken} =
          {48'h0000_8000_1024, 6'd33, `BR_BRT_COND, 1'b0, 1'b1, 1'b0};
      3: {start, end_rel, br_type, rvc, taken, new_taken} =
          {48'h0000_8000_1000, 6'd32, `BR_BRT_COND, 1'b1, 1'b1, 1'b0};
      4: {start, end_rel, br_type, rvc, taken, new_taken} =
          {48'h0000_8000_1000, 6'd32, `BR_BRT_COND, 1'b1, 1'b0, 1'b1};
      5: {start, end_rel, br_type, rvc, taken, new_taken} =
          {48'h0000_8000_1032, 6'd32, `BR_BRT_COND, 1'b0, 1'b0, 1'b1};
      6: {start, end_rel, br_type, rvc, taken, new_taken} =
          {48'h0000_8000_1006, 6'd32, `BR_BRT_NONE, 1'b0, 1'b0, 1'b0};
      default: {start, end_rel, br_type, rvc, taken, new_taken} =
          {48'h0000_8000_1022, 6'd2, `BR_BRT_COND, 1'b1, 1'b1, 1'b0};
    endcase
    exp_rel = end_rel - 6'd1;
    ov_to = 48'h0000_0000_d000 + 48'(shape * 256 + variant * 2);
    name = $sformatf("override edge %0d/%0d", shape, variant);
    if ($test$plusargs("trace")) $display("%s from cycle %0d", name, cycles);

    // Correction of N: an instruction that runs past the end, or in the
    // extra window one that starts there
    if (end_rel == 6'd33) begin
      pd_rel_n = 6'd32;
      pd_end_n = (variant == 3) ? 6'd34 : 6'd33;
      exp_pd_rel = 6'd31;
      exp_pd_end = 6'd32;
      exp_pd_target = {start[VA_W-1:5], 5'b0} + 48'd64;
    end else begin
      pd_rel_n = end_rel - 6'd1;
      pd_end_n = end_rel + 6'd1;
      exp_pd_rel = pd_rel_n;
      exp_pd_end = pd_end_n;
      exp_pd_target = {start[VA_W-1:5], 5'b0} + 48'(2 * pd_end_n);
    end

    // M passes P3, and fetch and probe pass it unless the variant keeps
    // probe there
    m = model_tail;
    enqueue_shape(48'h0000_8000_0f00, 6'd12, `BR_BRT_NONE, 1'b0, 1'b0, 1'b1);
    step();
    idle_inputs();
    repeat (3) step();
    if (variant != 1) begin
      probe_step();
      step();
      idle_inputs();
    end

    // N, then N+1 with the held correction of variants 7 to 9
    n = model_tail;
    enqueue_shape(start, end_rel, br_type, rvc, taken, variant == 1);
    step();
    enqueue_shape(48'h0000_8000_2000, 6'd20, `BR_BRT_JAL, 1'b0, 1'b1, variant == 1);
    case (variant)
      7: send_correction(n, pd_rel_n, pd_end_n);
      9: send_correction(m, 6'd2, 6'd4);
      default: ;
    endcase
    step();

    // Override cycle, N in P3
    idle_inputs();
    send_override(variant % 2 == 0, n, new_taken, ov_to);
    case (variant)
      2: send_correction(n, pd_rel_n, pd_end_n);
      4: begin
        s_redirect_valid = 1'b1;
        s_redirect_ftq = IDX_W'(m % DEPTH);
        s_redirect_offset = model_entry[m%DEPTH].start[5:1] + 5'd2;
        s_redirect_keep = 1'b1;
        s_redirect_type = `BR_BRT_COND;
        s_redirect_taken = 1'b1;
        s_redirect_target = 64'h0000_0000_0000_9000;
      end
      5: send_correction(m, 6'd2, 6'd4);
      6: send_correction(n + 1, 6'd3, 6'd5);
      8: fetch_adv = 1'b1;
      default: ;
    endcase
    #1;
    case (variant)
      4: check(sq_valid && sq_backend && sq_ptr == ptr_of(m), {name, ": the redirect wins"});
      7: check(sq_valid && sq_src == `BR_SQSRC_PREDECODE && sq_ptr == ptr_of(n) &&
                   sq_rel == exp_pd_rel, {name, ": the held correction of N wins"});
      9: check(sq_valid && sq_src == `BR_SQSRC_PREDECODE && sq_ptr == ptr_of(m),
               {name, ": the held correction of M wins"});
      default:
      check(sq_valid && sq_src == `BR_SQSRC_OVERRIDE && sq_ptr == ptr_of(n) && sq_keep &&
                sq_rel == exp_rel && sq_taken == new_taken && sq_target == ov_to, $sformatf(
            "%s: override squash rel %0d taken %0d, expected rel %0d taken %0d", name, sq_rel,
            sq_taken, exp_rel, new_taken));
    endcase
    step();

    // Cycle after the override
    idle_inputs();
    if (variant == 3) send_correction(n, pd_rel_n, pd_end_n);
    #1;
    check(tail_ptr == ptr_of((variant == 4 || variant == 9) ? m + 1 : n + 1),
          {name, ": queue cut behind the oldest squash"});
    case (variant)
      0:
      check(fetch_valid && fetch_ptr == ptr_of(n) && fetch_end_rel == end_rel && fetch_brk &&
                fetch_taken == new_taken && fetch_target == ov_to && probe_ptr == ptr_of(n) &&
                probe_end_rel == end_rel && probe_brk && probe_target == ov_to, $sformatf(
            "%s: fetch and probe read end %0d brk %0d taken %0d, %0d %0d", name, fetch_end_rel,
            fetch_brk, fetch_taken, probe_end_rel, probe_brk));
      1:
      check(!fetch_valid && fetch_ptr == ptr_of(n + 1) && probe_ptr == ptr_of(m) &&
                probe_ahead_end_rel == end_rel && probe_ahead_brk && probe_ahead_target == ov_to,
            $sformatf("%s: fetch back at N+1 %0d, probe ahead end %0d brk %0d", name,
                      fetch_ptr == ptr_of(n + 1), probe_ahead_end_rel, probe_ahead_brk));
      2:
      check(sq_valid && sq_src == `BR_SQSRC_PREDECODE && sq_ptr == ptr_of(n) &&
                sq_rel == exp_pd_rel, {name, ": the correction undoes the override"});
      5:
      check(sq_valid && sq_src == `BR_SQSRC_PREDECODE && sq_ptr == ptr_of(m),
            {name, ": the correction of M squashes next"});
      8:
      check(!sq_valid && !fetch_valid && fetch_ptr == ptr_of(n + 1) && probe_ptr == ptr_of(n) &&
                probe_brk && probe_end_rel == end_rel, {name, ": fetch stays past N"});
      default: check(!sq_valid, {name, ": nothing squashes after the winner"});
    endcase
    step();
    idle_inputs();
    #1;
    if (variant == 3)
      check(sq_valid && sq_src == `BR_SQSRC_PREDECODE && sq_ptr == ptr_of(n) &&
                sq_rel == exp_pd_rel, {name, ": the later correction squashes"});
    step();
    idle_inputs();

    // What fetch reads of N in the end
    #1;
    if (variant == 2 || variant == 3 || variant == 7)
      check(fetch_valid && fetch_ptr == ptr_of(n) && fetch_end_rel == exp_pd_end && !fetch_brk &&
                !fetch_taken && fetch_target == exp_pd_target && !probe_brk, $sformatf(
            "%s: corrected end %0d brk %0d target %h, expected end %0d target %h", name,
            fetch_end_rel, fetch_brk, fetch_target, exp_pd_end, exp_pd_target));
    drain();
  endtask

  task automatic test_override_edges();
    $display("overrides on edge shapes");
    do_reset(2);
    priv = `BR_PRIV_M;
    satp_mode = `BR_SATP_BARE;
    for (int shape = 0; shape < 8; shape++)
      for (int variant = 0; variant < 10; variant++) override_edge(shape, variant);
  endtask

  task automatic test_same_index();
    int flags;
    $display("redirect and commit of one index");
    do_reset(2);
    enqueue(5);
    advance_fetch(5);
    repeat (3) step();
    commit_oldest(1);
    flags = dut.u_br_ftq_checker.same_index_count;
    dut.u_br_ftq_checker.allow_same_index = 1'b1;
    idle_inputs();
    s_redirect_valid = 1'b1;
    s_redirect_ftq = IDX_W'(model_head % DEPTH);
    s_redirect_offset = 5'd4;
    s_redirect_keep = 1'b1;
    s_redirect_type = `BR_BRT_COND;
    s_redirect_taken = 1'b1;
    s_redirect_target = 64'h0000_0000_0000_4000;
    s_commit_valid = 1'b1;
    s_commit_ftq = IDX_W'(model_head % DEPTH);
    s_commit_br_valid = 1'b1;
    s_commit_type = `BR_BRT_COND;
    s_commit_taken = 1'b1;
    s_commit_target = 48'h4000;
    step();
    idle_inputs();
    step();
    dut.u_br_ftq_checker.allow_same_index = 1'b0;
    check(int'(count) == 0, "redirect then commit empties the queue");
    check(dut.u_br_ftq_checker.same_index_count == flags + 1, "checker counts the back-end fault");
    enqueue(2);
    drain();
  endtask

  task automatic test_probe_results();
    $display("probe results");
    do_reset(2);
    enqueue(4);
    idle_inputs();
    pr_valid = 1'b1;
    pr_ptr = ptr_of(model_head);
    pr_present = 1'b1;
    pr_uncovered_pc = 48'h0000_0000_abc0;
    step();
    idle_inputs();
    check(fetch_present && fetch_uncovered == 48'habc0, "probe result on the fetch port");
    advance_fetch(1);
    check(!fetch_present && fetch_uncovered == fetch_start,
          "unprobed block is uncovered from its start");
    drain();
  endtask

  // Predecode and probe results naming a block that is not in the queue
  // are dropped
  task automatic test_stale_requests();
    $display("stale predecode and probe results");
    do_reset(2);
    dut.u_br_ftq_checker.allow_stale_requests = 1'b1;
    enqueue(DEPTH - 2);
    advance_fetch(4);
    repeat (3) step();
    commit_oldest(3);
    for (int k = 0; k < 4; k++) begin
      idle_inputs();
      pd_valid = 1'b1;
      pd_rel = 6'd2;
      pd_end_rel = 6'd4;
      pd_target = 48'h5000;
      case (k)
        0: pd_ptr = ptr_of(model_tail);
        1: pd_ptr = ptr_of(model_head - 1);
        2: pd_ptr = ptr_of(model_head + DEPTH);
        default: pd_ptr = {1'b0, 5'd31};
      endcase
      pr_valid = 1'b1;
      pr_ptr = ptr_of(model_tail + k % 2);
      pr_present = 1'b1;
      pr_uncovered_pc = 48'h6000;
      step();
    end
    idle_inputs();
    dut.u_br_ftq_checker.allow_stale_requests = 1'b0;
    check(int'(count) == DEPTH - 5, "stale predecode squashes nothing");
    enqueue(1);
    advance_fetch(model_tail - model_fetch - 1);
    check(fetch_valid && !fetch_present, "stale probe result does not reach a later block");
    drain();
  endtask

  task automatic test_commit_skip();
    $display("commit skipping empty blocks");
    do_reset(2);
    enqueue(6);
    advance_fetch(6);
    repeat (3) step();
    redirect(model_head + 1, 5'd0, 1'b0, `BR_RD_EXC, `BR_BRT_NONE, 1'b0, 1'b0,
             64'h0000_0000_0000_0100);
    enqueue(3);
    advance_fetch(3);
    repeat (3) step();
    idle_inputs();
    s_commit_valid = 1'b1;
    s_commit_ftq   = IDX_W'((model_head + 2) % DEPTH);
    step();
    idle_inputs();
    step();
    check(int'(count) == 2, "commit past an empty block releases it");
    drain();
  endtask

  // One beat taken by the back end, lane i carrying a micro-op of block
  // blocks[i] at pcs[i]
  task automatic take_beat(input int blocks[$], input logic [VA_W-1:0] pcs[$]);
    idle_inputs();
    uop_ready = 1'b1;
    foreach (blocks[lane]) begin
      uop_valid[lane] = 1'b1;
      uop_ftq[lane*IDX_W+:IDX_W] = IDX_W'(blocks[lane] % DEPTH);
      uop_pc[lane*VA_W+:VA_W] = pcs[lane];
    end
    step();
    idle_inputs();
  endtask

  task automatic enqueue_block(input logic [VA_W-1:0] start, input logic [`BR_REL_W-1:0] end_rel);
    idle_inputs();
    enq_valid = 1'b1;
    set_block(model_tail);
    enq_start = start;
    enq_end_rel = end_rel;
    probe_step();
    step();
    idle_inputs();
  endtask

  // Traps on a handler whose first instruction faults. Each trap enqueues
  // the handler's block, the back end takes its first micro-op and then
  // redirects without keep to it. The oldest block commits after trap
  // commit_at, or never when that is -1.
  task automatic trap_handler_loop(input int traps, input logic [63:0] vector,
                                   input int commit_at);
    for (int k = 0; k < traps; k++) begin
      check(enq_ready, $sformatf("trap loop: room for the handler block after trap %0d", k));
      enqueue_block(vector[VA_W-1:0], 6'd20);
      advance_fetch(1);
      repeat (3) step();
      take_beat('{model_tail - 1}, '{vector[VA_W-1:0]});
      step();
      if (k == commit_at) commit_oldest(1);
      redirect(model_tail - 1, vector[5:1], 1'b0, `BR_RD_EXC, `BR_BRT_NONE, 1'b0, 1'b0, vector);
      step();
    end
  endtask

  // A trap loop that starts behind a block that holds no micro-op of its
  // own start, after the block before it has committed:
  //   0: the block begins with the tail of a 32-bit instruction, and its
  //      first own instruction traps
  //   1: a 32-bit instruction covers the whole block, and the first
  //      instruction of the next block traps
  //   2: the block begins with the second half of a fused pair that took
  //      the index of the block before, and the instruction after the pair
  //      traps
  task automatic trap_loop_start(input int shape, input logic [63:0] vector);
    int older;
    int drops_before;
    int traps;
    int emptied;
    older = model_tail;
    drops_before = drop_count;
    traps = DEPTH + 4;
    case (shape)
      0: begin
        enqueue_block(48'h0000_0000_1000, 6'd32);
        enqueue_block(48'h0000_0000_1040, 6'd20);
        advance_fetch(2);
        repeat (3) step();
        take_beat('{older, older, older + 1},
                  '{48'h0000_0000_1000, 48'h0000_0000_103e, 48'h0000_0000_1042});
        step();
        commit_oldest(1);
        redirect(older + 1, 5'h01, 1'b0, `BR_RD_EXC, `BR_BRT_NONE, 1'b0, 1'b0, vector);
        emptied = 1;
      end
      1: begin
        enqueue_block(48'h0000_0000_2000, 6'd31);
        enqueue_block(48'h0000_0000_203e, 6'd16);
        enqueue_block(48'h0000_0000_2040, 6'd20);
        advance_fetch(3);
        repeat (3) step();
        take_beat('{older, older, older + 2},
                  '{48'h0000_0000_2000, 48'h0000_0000_203c, 48'h0000_0000_2040});
        step();
        commit_oldest(1);
        redirect(older + 2, 5'h00, 1'b0, `BR_RD_EXC, `BR_BRT_NONE, 1'b0, 1'b0, vector);
        emptied = 2;
      end
      default: begin
        enqueue_block(48'h0000_0000_3000, 6'd28);
        enqueue_block(48'h0000_0000_3038, 6'd24);
        advance_fetch(2);
        repeat (3) step();
        take_beat('{older, older, older + 1},
                  '{48'h0000_0000_3000, 48'h0000_0000_3034, 48'h0000_0000_303c});
        step();
        commit_oldest(1);
        redirect(older + 1, 5'h1e, 1'b0, `BR_RD_EXC, `BR_BRT_NONE, 1'b0, 1'b0, vector);
        emptied = 1;
      end
    endcase
    step();
    trap_handler_loop(traps, vector, -1);
    repeat (4) step();
    check(int'(count) == 0, $sformatf("trap loop start %0d: every emptied block retired", shape));
    check(drop_count - drops_before == emptied + traps,
          $sformatf("trap loop start %0d: %0d blocks retired without a commit, expected %0d", shape,
                    drop_count - drops_before, emptied + traps));
  endtask

  // One start shape of the trap loop alone
  task automatic test_trap_start(input int shape);
    $display("trap loop start %0d", shape);
    do_reset(2);
    priv = `BR_PRIV_M;
    satp_mode = `BR_SATP_BARE;
    trap_loop_start(shape, 64'h0000_1000_8000_010c);
  endtask

  // A trap handler whose first instruction faults, in M-mode: every trap
  // redirects without keep to the handler's first instruction, whose block
  // then holds nothing and never commits. The loop first starts behind each
  // block shape that gets no micro-op of its own start. Then the block the
  // first trap came from keeps the micro-ops before the trap and commits a
  // few traps later. The queue must keep room for the next handler block
  // after every trap.
  task automatic test_trap_loop();
    logic [63:0] vector;
    int first;
    int drops_before;
    $display("trap loop with no commit");
    do_reset(2);
    priv = `BR_PRIV_M;
    satp_mode = `BR_SATP_BARE;
    vector = 64'h0000_1000_8000_010c;

    for (int shape = 0; shape < 3; shape++) trap_loop_start(shape, vector);

    drops_before = drop_count;
    enqueue(1);
    advance_fetch(1);
    repeat (3) step();
    first = model_head;
    take_beat('{first, first}, '{model_entry[first%DEPTH].start,
                                  model_entry[first%DEPTH].start + 48'd4});
    step();
    redirect(first, model_entry[first%DEPTH].start[5:1] + 5'd2, 1'b0, `BR_RD_EXC, `BR_BRT_NONE,
             1'b0, 1'b0, vector);
    trap_handler_loop(3 * DEPTH, vector, 3);
    repeat (3) step();
    check(int'(count) == 0, "trap loop: every emptied block retired");
    check(drop_count - drops_before == 3 * DEPTH, "trap loop: emptied blocks retired without a commit");
  endtask

  // A REPLAY with keep on the first instruction of the block under the fetch
  // pointer leaves only the fetch step over it, which comes in the next
  // cycle together with the block's commit
  task automatic test_commit_at_fetch();
    int block;
    $display("commit in the cycle fetch leaves a redirected block");
    do_reset(2);
    enqueue(3);
    advance_fetch(1);
    repeat (3) step();
    commit_oldest(1);
    block = model_head;
    check(model_fetch == block, "fetch waits at the block");
    redirect(block, model_entry[block%DEPTH].start[5:1], 1'b1, `BR_RD_REPLAY, `BR_BRT_NONE, 1'b1,
             1'b0, 64'h0000_0000_8000_0100);
    idle_inputs();
    s_commit_valid = 1'b1;
    s_commit_ftq = IDX_W'(block % DEPTH);
    fetch_adv = 1'b1;
    step();
    idle_inputs();
    step();
    check(commit_ptr == ptr_of(block + 1) && fetch_ptr == ptr_of(block + 1),
          "commit and fetch step leave the block together");
    drain();
  endtask

  // A block of the shapes that overrides and corrections meet at the end:
  // the size end with no branch, a branch ending at rel 32 and a 32-bit
  // branch ending in the extra window
  task automatic set_edge_block();
    int start_rel;
    start_rel = $urandom % 16;
    enq_start = 48'h0000_8000_0000 + 48'(($urandom % 8192) * 32) + 48'(2 * start_rel);
    enq_br_rvc = 1'b0;
    enq_taken = 1'($urandom % 2);
    case ($urandom % 4)
      0: begin
        enq_end_rel = 6'd32;
        enq_br_type = `BR_BRT_NONE;
        enq_taken = 1'b0;
      end
      1: begin
        enq_end_rel = 6'd33;
        enq_br_type = `BR_BRT_COND;
      end
      2: begin
        enq_end_rel = 6'd32;
        enq_br_type = `BR_BRT_COND;
        enq_br_rvc = 1'($urandom % 2);
      end
      default: begin
        enq_end_rel = 6'(start_rel + 1 + $urandom % (32 - start_rel));
        enq_br_type = ($urandom % 4 == 0) ? `BR_BRT_JALR : `BR_BRT_COND;
        enq_br_rvc = (enq_end_rel == 6'(start_rel + 1)) || ($urandom % 2 != 0);
      end
    endcase
    enq_br_valid = enq_br_type != `BR_BRT_NONE;
  endtask

  // Random traffic, always legal for the back end and the consumers. With
  // edges the blocks take the edge shapes above, corrections name real
  // positions in them (the extra window included), and an override may meet
  // a redirect of a block that has passed P3.
  task automatic test_random(input int seed, input int length, input bit edges = 1'b0);
    int redirect_at;
    int start_rel;
    int seq;
    int low;
    int high;
    int limit;
    int keep_end;
    int pd_keep;
    int source;
    bit squash;
    bit enq_ok;
    int deliver;
    bit beat_last;
    int lanes;
    void'($urandom(seed));
    deliver = 0;
    beat_last = 1'b0;
    $display("random traffic, seed %0d", seed);
    do_reset(2);
    for (int c = 0; c < length; c++) begin
      idle_inputs();
      priv = ($urandom % 3 == 0) ? `BR_PRIV_M : 2'($urandom % 2);
      satp_mode = ($urandom % 2 != 0) ? `BR_SATP_SV48 :
          (($urandom % 2 != 0) ? `BR_SATP_SV39 : `BR_SATP_BARE);
      squash = 1'b0;
      keep_end = model_tail;

      // Back-end redirect, never older than a commit still held, and a new
      // predecode correction. The held correction squashes in this cycle
      // unless the redirect is older.
      low = model_head;
      if (s_commit_valid && seq_of_idx(int'(s_commit_ftq)) > low)
        low = seq_of_idx(int'(s_commit_ftq));
      if (held_pd_valid && held_pd_seq >= model_head && held_pd_seq < model_tail) begin
        keep_end = held_pd_seq + 1;
        squash = 1'b1;
      end
      high = model_tail;
      if (held_pd_valid && held_pd_seq >= model_head && held_pd_seq < model_tail)
        high = held_pd_seq + 1;
      redirect_at = -1;
      if (edges && high > model_final && $urandom % 2 != 0) high = model_final;
      if (high > low && !beat_last && $urandom % 100 < 4) begin
        seq = low + $urandom % (high - low);
        redirect_at = seq;
        s_redirect_valid = 1'b1;
        s_redirect_ftq = IDX_W'(seq % DEPTH);
        s_redirect_offset = 5'($urandom);
        s_redirect_keep = $urandom % 3 != 0;
        s_redirect_type = 3'($urandom % 7);
        s_redirect_rvc = 1'($urandom % 2);
        s_redirect_taken = 1'($urandom % 2);
        s_redirect_target = ($urandom % 4 == 0) ? {$urandom, $urandom} : 64'($urandom);
        squash = 1'b1;
        if (seq + 1 < keep_end) keep_end = seq + 1;
      end
      pd_keep = model_tail;
      if (model_tail > model_head && $urandom % 100 < 4) begin
        seq = model_head + $urandom % (model_tail - model_head);
        // A redirect may have cut the block before its start, and then it
        // holds no instruction to correct
        if (edges && model_entry[seq%DEPTH].end_rel <= {2'b0, model_entry[seq%DEPTH].start[4:1]})
          seq = -1;
      end else begin
        seq = -1;
      end
      if (seq >= 0) begin
        pd_valid = 1'b1;
        pd_ptr = ptr_of(seq);
        pd_rel = 6'($urandom % 32);
        pd_end_rel = 6'($urandom % 35);
        pd_target = 48'($urandom);
        if (edges) begin
          start_rel = int'(model_entry[seq%DEPTH].start[4:1]);
          if (model_entry[seq%DEPTH].end_rel == 6'd33 && $urandom % 2 != 0) pd_rel = 6'd32;
          else
            pd_rel = 6'(start_rel + $urandom % (int'(model_entry[seq%DEPTH].end_rel) - start_rel));
          pd_end_rel = pd_rel + 6'(1 + $urandom % 2);
          pd_target = {model_entry[seq%DEPTH].start[VA_W-1:5], 5'b0} + 48'(2 * pd_end_rel);
        end
        pd_keep = seq + 1;
      end

      // Override of a block before P3, in a cycle without a redirect, from
      // either predictor and now and then from both. TAGE's then wins.
      if ((!s_redirect_valid || (edges && redirect_at < model_final)) &&
          model_tail > model_final && $urandom % 100 < (edges ? 8 : 4)) begin
        source = $urandom % 10;
        if (source >= 5) begin
          seq = model_final + $urandom % (model_tail - model_final);
          send_override(1'b0, seq, 1'b1, 48'($urandom));
        end
        if (source < 5 || source == 9) begin
          seq = model_final + $urandom % (model_tail - model_final);
          send_override(1'b1, seq, 1'($urandom % 2), 48'($urandom));
        end
        squash = 1'b1;
        if (seq + 1 < keep_end) keep_end = seq + 1;
      end

      // Enqueue
      enq_valid = $urandom % 100 < 70;
      set_block(model_tail + c);
      if (edges) set_edge_block();
      enq_ok = enq_valid && !squash && (model_tail - model_head < DEPTH);

      // Consumers
      fetch_adv = (model_fetch < model_tail || enq_ok) && ($urandom % 100 < 60);
      prefetch_ready = $urandom % 100 < 50;
      if (model_tail > model_head && $urandom % 100 < 20) begin
        seq = model_head + $urandom % (model_tail - model_head);
        if (seq < keep_end) begin
          pr_valid = 1'b1;
          pr_ptr = ptr_of(seq);
          pr_present = 1'($urandom % 2) && (model_entry[seq%DEPTH].fault == `BR_FAULT_NONE);
          pr_uncovered_pc = 48'($urandom);
        end
      end else if ((model_probe < model_tail || enq_ok) && ($urandom % 100 < 70)) begin
        pr_valid = 1'b1;
        pr_ptr = ptr_of(model_probe);
        // The probe never reports a faulting block present
        pr_present = 1'($urandom % 2) && (((model_probe < model_tail) ?
            model_entry[model_probe%DEPTH].fault : model_fault) == `BR_FAULT_NONE);
        pr_uncovered_pc = 48'($urandom);
      end

      // Commit of a fetched block that passed P3, sometimes past empty ones
      limit = model_fetch < model_final ? model_fetch : model_final;
      if (limit > keep_end) limit = keep_end;
      if (s_redirect_valid && limit > keep_end - 1) limit = keep_end - 1;
      if (limit > pd_keep) limit = pd_keep;
      low = s_commit_valid ? seq_of_idx(int'(s_commit_ftq)) + 1 : model_head;
      if (limit > low && $urandom % 100 < 35) begin
        seq = low + (($urandom % 4 == 0) ? $urandom % (limit - low) : 0);
        // The back end holds no micro-op of an empty block
        if (model_entry[seq%DEPTH].empty) seq = -1;
      end else begin
        seq = -1;
      end
      if (seq >= 0) begin
        s_commit_valid = 1'b1;
        s_commit_ftq = IDX_W'(seq % DEPTH);
        s_commit_offset = 5'($urandom);
        s_commit_br_valid = 1'($urandom % 2);
        s_commit_type = 3'($urandom % 7);
        s_commit_rvc = 1'($urandom % 2);
        s_commit_taken = 1'($urandom % 2);
        s_commit_target = 48'($urandom);
        s_commit_mispred = 1'($urandom % 2);
      end

      // A beat the back end takes, in order from where the last one
      // stopped, over blocks that fetch and P3 have passed. Now and then it
      // skips a block, which then never gets a micro-op. No beat is taken in
      // a redirect cycle or in the cycle before one.
      if (deliver < model_head) deliver = model_head;
      if (deliver > keep_end) deliver = keep_end;
      high = model_fetch < model_final ? model_fetch : model_final;
      if (high > keep_end) high = keep_end;
      if (!s_redirect_valid && deliver < high && $urandom % 100 < 30) begin
        uop_ready = 1'b1;
        lanes = 1 + $urandom % 3;
        for (int lane = 0; lane < lanes; lane++) begin
          if (deliver < high) begin
            uop_valid[lane] = 1'b1;
            uop_ftq[lane*IDX_W+:IDX_W] = IDX_W'(deliver % DEPTH);
            uop_pc[lane*VA_W+:VA_W] = model_entry[deliver%DEPTH].start + 48'(2 * ($urandom % 8));
            if ($urandom % 2 != 0) deliver += ($urandom % 4 == 0) ? 2 : 1;
          end
        end
      end
      beat_last = (|uop_valid) && uop_ready;
      step();
    end

    // Reset in mid-traffic, then a redirect in the first cycle after it
    idle_inputs();
    enq_valid = 1'b1;
    fetch_adv = 1'b1;
    s_commit_valid = 1'b1;
    rst = 1'b1;
    step();
    step();
    rst = 1'b0;
    idle_inputs();
    check(int'(count) == 0 && fetch_ptr == 0 && commit_ptr == 0, "reset empties the queue");
    redirect(3, 5'd1, 1'b1, `BR_RD_XRET, `BR_BRT_NONE, 1'b0, 1'b0, 64'h0000_0000_8000_0000);
    enqueue(2);
    drain();
  endtask

  initial begin : main
    string only;
    int edge_seed;
    // Drawn first, so the simulator seed picks the edge traffic
    edge_seed = int'($urandom % 100000);
    void'($value$plusargs("edge_seed=%d", edge_seed));
    priv = `BR_PRIV_M;
    satp_mode = `BR_SATP_BARE;
    idle_inputs();
    model_reset();

    // One directed case alone, for example +case=trap_loop
    if ($value$plusargs("case=%s", only)) begin
      case (only)
        "trap_loop": test_trap_loop();
        "trap_tail": test_trap_start(0);
        "trap_covered": test_trap_start(1);
        "trap_pair": test_trap_start(2);
        "commit_at_fetch": test_commit_at_fetch();
        "override_pair": test_override_pair();
        "override_edges": test_override_edges();
        "random_edges": begin
          test_random(edge_seed, 20000, 1'b1);
          check(ov_end_count > 0 && ov_redirect_count > 0 && pd_extra_count > 0,
                "edge traffic exercised");
          $display("overrides at rel 32 or 33 ends %0d, beside a redirect %0d, extra-window corrections %0d",
                   ov_end_count, ov_redirect_count, pd_extra_count);
        end
        default: $fatal(1, "unknown case %s", only);
      endcase
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_ftq failed");
      $finish;
    end

    test_first_cycle_redirect();
    test_full();
    test_squash_everywhere();
    test_mid_block_causes();
    test_predecode();
    test_same_index();
    test_fused_call();
    test_fused_call_pair();
    test_override();
    test_override_new_path();
    test_override_pair();
    test_override_edges();
    test_probe_results();
    test_commit_skip();
    test_trap_loop();
    test_commit_at_fetch();
    test_stale_requests();
    test_random(1, 20000);
    test_random(7, 20000);
    test_random(12345, 20000);
    $display("edge traffic seed %0d", edge_seed);
    test_random(edge_seed, 20000, 1'b1);
    check(bypass_count > 0, "bypass fetch exercised");
    check(skip_count > 0, "commit skip exercised");
    check(full_count > 0, "full queue exercised");
    check(passed_count > 0, "blocks passed over by delivery exercised");
    check(ov_end_count > 0 && ov_redirect_count > 0 && pd_extra_count > 0,
          "edge traffic exercised");
    $display("cycles %0d, squashes %0d, bypass advances %0d, commit skips %0d, full cycles %0d",
             cycles, squash_count, bypass_count, skip_count, full_count);
    $display("overrides at rel 32 or 33 ends %0d, beside a redirect %0d, extra-window corrections %0d",
             ov_end_count, ov_redirect_count, pd_extra_count);
    $display("blocks retired without a commit %0d, blocks passed over by delivery %0d",
             drop_count, passed_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ftq failed");
    $finish;
  end

endmodule
