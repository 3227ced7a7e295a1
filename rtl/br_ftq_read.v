// Read ports of the fetch target queue. Fetch, probe and prefetch each see
// the entry at their pointer from a register (the probe the entry after it
// too), loaded with the entry the pointer moves to and with any write to
// that entry in the same cycle forwarded. A pointer pulled back by a squash
// lands on the new tail, where nothing is queued, so its word is never used
// and is not built.
`include "br_defs.vh"

module br_ftq_read #(
    parameter DEPTH = `BR_FTQ_DEPTH
) (
    input wire clk,

    // Stored fields
    input wire [   DEPTH*`BR_VA_W-1:0] start_flat,
    input wire [  DEPTH*`BR_REL_W-1:0] end_rel_flat,
    input wire [            DEPTH-1:0] br_valid_flat,
    input wire [  DEPTH*`BR_BRT_W-1:0] br_type_flat,
    input wire [            DEPTH-1:0] br_rvc_flat,
    input wire [            DEPTH-1:0] taken_flat,
    input wire [   DEPTH*`BR_VA_W-1:0] target_flat,
    input wire [            DEPTH-1:0] brk_flat,
    input wire [DEPTH*`BR_FAULT_W-1:0] fault_flat,
    input wire [            DEPTH-1:0] present_flat,
    input wire [   DEPTH*`BR_VA_W-1:0] uncovered_flat,

    // Block at the tail, written in every cycle the tail entry is free
    input wire                     tail_open,
    input wire [`BR_FTQ_IDX_W-1:0] tail_idx,
    input wire [     `BR_VA_W-1:0] enq_start,
    input wire [    `BR_REL_W-1:0] enq_end_rel,
    input wire                     enq_br_valid,
    input wire [    `BR_BRT_W-1:0] enq_br_type,
    input wire                     enq_br_rvc,
    input wire                     enq_taken,
    input wire [     `BR_VA_W-1:0] enq_target,
    input wire [  `BR_FAULT_W-1:0] enq_fault,
    input wire                     enq_present,
    input wire [     `BR_VA_W-1:0] enq_uncovered,

    // Rewrite at the squash point, with its entry worked out per source
    input wire                     redirect_wins,
    input wire                     redirect_live,
    input wire [`BR_FTQ_IDX_W-1:0] redirect_idx,
    input wire                     ov_wins,
    input wire [`BR_FTQ_IDX_W-1:0] ov_idx,
    input wire                     pd_live,
    input wire [`BR_FTQ_IDX_W-1:0] pd_idx,
    input wire [    `BR_REL_W-1:0] rewrite_end_rel,
    input wire                     rewrite_brk,
    input wire                     rewrite_br_valid,
    input wire [    `BR_BRT_W-1:0] rewrite_br_type,
    input wire                     rewrite_br_rvc,
    input wire                     rewrite_taken,
    input wire [     `BR_VA_W-1:0] rewrite_target,

    // Probe result and late miss
    input wire                     pr_write,
    input wire [`BR_FTQ_IDX_W-1:0] pr_idx,
    input wire                     pr_present,
    input wire [     `BR_VA_W-1:0] pr_uncovered_pc,
    input wire                     lm_write,
    input wire [`BR_FTQ_IDX_W-1:0] lm_idx,
    input wire [     `BR_VA_W-1:0] lm_pc,

    // Pointer moves
    input wire [`BR_FTQ_IDX_W-1:0] pull_idx,
    input wire [`BR_FTQ_IDX_W-1:0] fetch_idx,
    input wire                     fetch_can_step,
    input wire                     fetch_adv,
    input wire                     fetch_rewind,
    input wire [`BR_FTQ_IDX_W-1:0] probe_idx,
    input wire                     probe_can_step,
    input wire                     probe_adv,
    input wire                     probe_pull_if_hold,
    input wire                     probe_pull_if_step,
    input wire [`BR_FTQ_IDX_W-1:0] prefetch_idx,
    input wire                     prefetch_can_step,
    input wire                     prefetch_adv,
    input wire                     prefetch_rewind_if_hold,
    input wire                     prefetch_rewind_if_step,
    input wire [`BR_FTQ_IDX_W-1:0] prefetch_rewind_idx,
    input wire                     prefetch_pull_if_hold,
    input wire                     prefetch_pull_if_step,

    // Fetch word
    output wire [   `BR_VA_W-1:0] fetch_start,
    output wire [  `BR_REL_W-1:0] fetch_end_rel,
    output wire                   fetch_brk,
    output wire                   fetch_br_valid,
    output wire [  `BR_BRT_W-1:0] fetch_br_type,
    output wire                   fetch_br_rvc,
    output wire                   fetch_taken,
    output wire [   `BR_VA_W-1:0] fetch_target,
    output wire [`BR_FAULT_W-1:0] fetch_fault,
    output wire                   fetch_present,
    output wire [   `BR_VA_W-1:0] fetch_uncovered,

    // Probe word
    output wire [`BR_FAULT_W-1:0] probe_fault,
    output wire [ `BR_VA_W-1:0] probe_start,
    output wire [`BR_REL_W-1:0] probe_end_rel,
    output wire                 probe_brk,
    output wire [ `BR_VA_W-1:0] probe_target,

    // The block after it
    output wire [`BR_FAULT_W-1:0] probe_ahead_fault,
    output wire [ `BR_VA_W-1:0] probe_ahead_start,
    output wire [`BR_REL_W-1:0] probe_ahead_end_rel,
    output wire                 probe_ahead_brk,
    output wire [ `BR_VA_W-1:0] probe_ahead_target,

    // Prefetch word
    output wire [`BR_FAULT_W-1:0] prefetch_fault,
    output wire [ `BR_VA_W-1:0] prefetch_start,
    output wire [`BR_REL_W-1:0] prefetch_end_rel,
    output wire                 prefetch_present,
    output wire [ `BR_VA_W-1:0] prefetch_uncovered
);

  localparam SEL_W = $clog2(DEPTH);
  localparam SEL_SIZE = 1 << SEL_W;
  localparam VA_W = `BR_VA_W;
  localparam REL_W = `BR_REL_W;


  // Entry sels
  wire [SEL_W-1:0] tail_sel = tail_idx[SEL_W-1:0];
  wire [SEL_W-1:0] redirect_sel = redirect_idx[SEL_W-1:0];
  wire [SEL_W-1:0] ov_sel = ov_idx[SEL_W-1:0];
  wire [SEL_W-1:0] pd_sel = pd_idx[SEL_W-1:0];
  wire [SEL_W-1:0] pr_sel = pr_idx[SEL_W-1:0];
  wire [SEL_W-1:0] lm_sel = lm_idx[SEL_W-1:0];
  wire [SEL_W-1:0] pull_sel = pull_idx[SEL_W-1:0];
  wire [SEL_W-1:0] hold_sel = fetch_idx[SEL_W-1:0];
  wire [SEL_W-1:0] step_sel = (fetch_idx == DEPTH - 1) ? {SEL_W{1'b0}} : hold_sel + 1'b1;
  wire [SEL_W-1:0] probe_sel = probe_idx[SEL_W-1:0];
  wire [SEL_W-1:0] probe_step_sel = (probe_idx == DEPTH - 1) ? {SEL_W{1'b0}} : probe_sel + 1'b1;
  wire [SEL_W-1:0] ahead_step_sel =
      (probe_step_sel == DEPTH - 1) ? {SEL_W{1'b0}} : probe_step_sel + 1'b1;
  wire [SEL_W-1:0] pull_ahead_sel = (pull_sel == DEPTH - 1) ? {SEL_W{1'b0}} : pull_sel + 1'b1;
  wire [SEL_W-1:0] prefetch_sel = prefetch_idx[SEL_W-1:0];
  wire [SEL_W-1:0] prefetch_step_sel =
      (prefetch_idx == DEPTH - 1) ? {SEL_W{1'b0}} : prefetch_sel + 1'b1;
  wire [SEL_W-1:0] rewind_sel = prefetch_rewind_idx[SEL_W-1:0];

  // Rewrite hit of an entry, worked out for each squash source and picked
  // afterwards, which keeps the source select off the compares
  function rewrite_at;
    input [SEL_W-1:0] sel;
    input by_redirect;
    input redirect_hit;
    input [SEL_W-1:0] redirect_at;
    input by_ov;
    input [SEL_W-1:0] ov_at;
    input pd_hit;
    input [SEL_W-1:0] pd_at;
    begin
      if (by_redirect) rewrite_at = redirect_hit && (redirect_at == sel);
      else if (by_ov) rewrite_at = ov_at == sel;
      else rewrite_at = pd_hit && (pd_at == sel);
    end
  endfunction

  wire hold_rw = rewrite_at(
      hold_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire step_rw = rewrite_at(
      step_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire pull_rw = rewrite_at(
      pull_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire lm_rw = rewrite_at(
      lm_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire probe_rw = rewrite_at(
      probe_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire probe_step_rw = rewrite_at(
      probe_step_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire ahead_step_rw = rewrite_at(
      ahead_step_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire pull_ahead_rw = rewrite_at(
      pull_ahead_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire prefetch_rw = rewrite_at(
      prefetch_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire prefetch_step_rw = rewrite_at(
      prefetch_step_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );
  wire rewind_rw = rewrite_at(
      rewind_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
  );

  // Stored word of every entry, in the field order of the fetch word
  localparam RD_W = 3 * VA_W + REL_W + `BR_BRT_W + `BR_FAULT_W + 5;
  localparam RW_W = REL_W + `BR_BRT_W + VA_W + 4;
  localparam PR_W = VA_W + 1;

  localparam PW_W = `BR_FAULT_W + 2 * VA_W + REL_W + 1;
  localparam FW_W = `BR_FAULT_W + 2 * VA_W + REL_W + 1;
  localparam KEEP_W = `BR_FAULT_W + VA_W;

  wire [RD_W-1:0] entry_word[0:SEL_SIZE-1];
  wire [PW_W-1:0] entry_probe[0:SEL_SIZE-1];
  wire [FW_W-1:0] entry_prefetch[0:SEL_SIZE-1];

  genvar entry;
  generate
    for (entry = 0; entry < SEL_SIZE; entry = entry + 1) begin : g_word
      localparam integer SOURCE = (entry < DEPTH) ? entry : 0;
      assign entry_word[entry] = {
        start_flat[SOURCE*VA_W+:VA_W],
        end_rel_flat[SOURCE*REL_W+:REL_W],
        brk_flat[SOURCE],
        br_valid_flat[SOURCE],
        br_type_flat[SOURCE*`BR_BRT_W+:`BR_BRT_W],
        br_rvc_flat[SOURCE],
        taken_flat[SOURCE],
        target_flat[SOURCE*VA_W+:VA_W],
        fault_flat[SOURCE*`BR_FAULT_W+:`BR_FAULT_W],
        present_flat[SOURCE],
        uncovered_flat[SOURCE*VA_W+:VA_W]
      };
      assign entry_probe[entry] = {
        fault_flat[SOURCE*`BR_FAULT_W+:`BR_FAULT_W],
        start_flat[SOURCE*VA_W+:VA_W],
        end_rel_flat[SOURCE*REL_W+:REL_W],
        brk_flat[SOURCE],
        target_flat[SOURCE*VA_W+:VA_W]
      };
      assign entry_prefetch[entry] = {
        fault_flat[SOURCE*`BR_FAULT_W+:`BR_FAULT_W],
        start_flat[SOURCE*VA_W+:VA_W],
        end_rel_flat[SOURCE*REL_W+:REL_W],
        present_flat[SOURCE],
        uncovered_flat[SOURCE*VA_W+:VA_W]
      };
    end
  endgenerate

  // Fetch word
  localparam [RD_W-1:0] REWRITE_MASK = {
    {VA_W{1'b0}}, {RW_W{1'b1}}, {(`BR_FAULT_W + PR_W) {1'b0}}
  };
  localparam [RD_W-1:0] PROBE_MASK = {{(RD_W - PR_W) {1'b0}}, {PR_W{1'b1}}};

  function [RD_W-1:0] forward;
    input [RD_W-1:0] stored;
    input write_hit;
    input probe_hit;
    input [RD_W-1:0] write_word;
    reg [RD_W-1:0] mask;
    begin
      mask = (write_hit ? REWRITE_MASK : {RD_W{1'b0}}) | (probe_hit ? PROBE_MASK : {RD_W{1'b0}});
      forward = (stored & ~mask) | (write_word & mask);
    end
  endfunction

  wire [RD_W-1:0] enq_word = {
    enq_start,
    enq_end_rel,
    enq_taken,
    enq_br_valid,
    enq_br_type,
    enq_br_rvc,
    enq_taken,
    enq_target,
    enq_fault,
    enq_present,
    enq_uncovered
  };
  // Rewrite fields, then the probe fields
  wire [RD_W-1:0] write_word = {
    {VA_W{1'b0}},
    rewrite_end_rel,
    rewrite_brk,
    rewrite_br_valid,
    rewrite_br_type,
    rewrite_br_rvc,
    rewrite_taken,
    rewrite_target,
    {`BR_FAULT_W{1'b0}},
    pr_present,
    pr_uncovered_pc
  };
  // The same with the late miss in the probe fields, which wins
  wire [RD_W-1:0] lm_word = {write_word[RD_W-1:PR_W], 1'b0, lm_pc};

  wire hold_lm = lm_write && (lm_sel == hold_sel);
  wire step_lm = lm_write && (lm_sel == step_sel);
  wire pull_lm = lm_write && (lm_sel == pull_sel);

  reg [RD_W-1:0] fetch_word_reg;
  reg [RD_W-1:0] fetch_word_next;

  wire [RD_W-1:0] hold_word = forward(
      fetch_word_reg,
      hold_rw,
      (pr_write && (pr_sel == hold_sel)) || hold_lm,
      hold_lm ? lm_word : write_word
  );
  wire [RD_W-1:0] step_word = forward(
      entry_word[step_sel],
      step_rw,
      (pr_write && (pr_sel == step_sel)) || step_lm,
      step_lm ? lm_word : write_word
  );
  wire [RD_W-1:0] rewind_word = forward(
      entry_word[lm_sel], lm_rw, 1'b1, lm_word
  );
  // A pull-back leaves the fetch pointer at the new tail, where its word is
  // not used, and a commit never leaves the fetch pointer behind, so only
  // the step picks the word. fetch_adv comes late from the selector, so both
  // outcomes are built and it only drives the last select.
  wire [RD_W-1:0] word_if_adv = fetch_can_step ? step_word : hold_word;

  // The P1 block goes in last, when the pointer lands on the tail entry
  wire hold_enq = tail_open && (tail_sel == hold_sel);
  wire step_enq = tail_open && (tail_sel == step_sel);
  wire enq_if_adv = fetch_can_step ? step_enq : hold_enq;
  wire fetch_take_enq = !fetch_rewind && (fetch_adv ? enq_if_adv : hold_enq);
  reg [RD_W-1:0] fetch_word_stored;

  always @(*) begin
    if (fetch_rewind) fetch_word_stored = rewind_word;
    else fetch_word_stored = fetch_adv ? word_if_adv : hold_word;
    fetch_word_next = fetch_take_enq ? enq_word : fetch_word_stored;
  end

  always @(posedge clk) begin
    fetch_word_reg <= fetch_word_next;
  end

  assign {
    fetch_start,
    fetch_end_rel,
    fetch_brk,
    fetch_br_valid,
    fetch_br_type,
    fetch_br_rvc,
    fetch_taken,
    fetch_target,
    fetch_fault,
    fetch_present,
    fetch_uncovered
  } = fetch_word_reg;

  // Probe word: fault tag, start, end, break and target. A squash never
  // rewrites the fault tag or the start.

  function [PW_W-1:0] probe_forward;
    input [PW_W-1:0] stored;
    input write_hit;
    input [PW_W-KEEP_W-1:0] write_fields;
    begin
      if (write_hit) probe_forward = {stored[PW_W-1:PW_W-KEEP_W], write_fields};
      else probe_forward = stored;
    end
  endfunction

  wire [PW_W-1:0] probe_enq_fields = {enq_fault, enq_start, enq_end_rel, enq_taken, enq_target};
  wire [PW_W-KEEP_W-1:0] probe_write_fields = {rewrite_end_rel, rewrite_brk, rewrite_target};

  reg [PW_W-1:0] probe_word_reg;
  reg [PW_W-1:0] probe_word_next;

  wire [PW_W-1:0] probe_hold_word = probe_forward(
      probe_word_reg,
      probe_rw,
      probe_write_fields
  );
  wire [PW_W-1:0] probe_step_word = probe_forward(
      entry_probe[probe_step_sel],
      probe_step_rw,
      probe_write_fields
  );
  wire [PW_W-1:0] probe_pull_word = probe_forward(
      entry_probe[pull_sel],
      pull_rw,
      probe_write_fields
  );

  wire [PW_W-1:0] probe_word_if_step = probe_pull_if_step ? probe_pull_word : probe_step_word;
  wire [PW_W-1:0] probe_word_if_hold = probe_pull_if_hold ? probe_pull_word : probe_hold_word;

  wire pull_enq = tail_open && (tail_sel == pull_sel);
  wire probe_enq_if_step = probe_pull_if_step ? pull_enq :
      (tail_open && (tail_sel == probe_step_sel));
  wire probe_enq_if_hold = probe_pull_if_hold ? pull_enq : (tail_open && (tail_sel == probe_sel));
  wire probe_stepping = probe_adv && probe_can_step;
  wire probe_take_enq = probe_stepping ? probe_enq_if_step : probe_enq_if_hold;

  always @(*) begin
    if (probe_take_enq) probe_word_next = probe_enq_fields;
    else if (probe_stepping) probe_word_next = probe_word_if_step;
    else probe_word_next = probe_word_if_hold;
  end

  always @(posedge clk) begin
    probe_word_reg <= probe_word_next;
  end

  assign {probe_fault, probe_start, probe_end_rel, probe_brk, probe_target} = probe_word_reg;

  // The block one past the probe pointer, loaded by the same pointer moves.
  // br_pfe reports from a register, so the probe pointer steps a cycle after
  // the report, and in that cycle br_pfe already looks at this word.
  reg [PW_W-1:0] ahead_word_reg;
  reg [PW_W-1:0] ahead_word_next;

  wire [PW_W-1:0] ahead_hold_word = probe_forward(
      ahead_word_reg,
      probe_step_rw,
      probe_write_fields
  );
  wire [PW_W-1:0] ahead_step_word = probe_forward(
      entry_probe[ahead_step_sel],
      ahead_step_rw,
      probe_write_fields
  );
  wire [PW_W-1:0] ahead_pull_word = probe_forward(
      entry_probe[pull_ahead_sel],
      pull_ahead_rw,
      probe_write_fields
  );

  wire [PW_W-1:0] ahead_word_if_step = probe_pull_if_step ? ahead_pull_word : ahead_step_word;
  wire [PW_W-1:0] ahead_word_if_hold = probe_pull_if_hold ? ahead_pull_word : ahead_hold_word;

  wire pull_ahead_enq = tail_open && (tail_sel == pull_ahead_sel);
  wire ahead_enq_if_step = probe_pull_if_step ? pull_ahead_enq :
      (tail_open && (tail_sel == ahead_step_sel));
  wire ahead_enq_if_hold = probe_pull_if_hold ? pull_ahead_enq :
      (tail_open && (tail_sel == probe_step_sel));
  wire ahead_take_enq = probe_stepping ? ahead_enq_if_step : ahead_enq_if_hold;

  always @(*) begin
    if (ahead_take_enq) ahead_word_next = probe_enq_fields;
    else if (probe_stepping) ahead_word_next = ahead_word_if_step;
    else ahead_word_next = ahead_word_if_hold;
  end

  always @(posedge clk) begin
    ahead_word_reg <= ahead_word_next;
  end

  assign {
    probe_ahead_fault, probe_ahead_start, probe_ahead_end_rel, probe_ahead_brk, probe_ahead_target
  } = ahead_word_reg;

  // Prefetch word: fault tag, start, end, present bit and first uncovered PC

  function [FW_W-1:0] prefetch_forward;
    input [FW_W-1:0] stored;
    input write_hit;
    input miss_hit;
    input probe_hit;
    input [REL_W-1:0] write_end_rel;
    input [PR_W-1:0] miss_fields;
    input [PR_W-1:0] probe_result;
    reg [FW_W-1:0] word;
    begin
      word = stored;
      if (write_hit) word[PR_W+REL_W-1:PR_W] = write_end_rel;
      if (miss_hit) word[PR_W-1:0] = miss_fields;
      else if (probe_hit) word[PR_W-1:0] = probe_result;
      prefetch_forward = word;
    end
  endfunction

  wire [FW_W-1:0] prefetch_enq_fields = {
    enq_fault, enq_start, enq_end_rel, enq_present, enq_uncovered
  };
  wire [PR_W-1:0] miss_fields = {1'b0, lm_pc};
  wire [PR_W-1:0] probe_result = {pr_present, pr_uncovered_pc};

  reg [FW_W-1:0] prefetch_word_reg;
  reg [FW_W-1:0] prefetch_word_next;

  wire [FW_W-1:0] prefetch_hold_word = prefetch_forward(
      prefetch_word_reg,
      prefetch_rw,
      lm_write && (lm_sel == prefetch_sel),
      pr_write && (pr_sel == prefetch_sel),
      rewrite_end_rel,
      miss_fields,
      probe_result
  );
  wire [FW_W-1:0] prefetch_step_word = prefetch_forward(
      entry_prefetch[prefetch_step_sel],
      prefetch_step_rw,
      lm_write && (lm_sel == prefetch_step_sel),
      pr_write && (pr_sel == prefetch_step_sel),
      rewrite_end_rel,
      miss_fields,
      probe_result
  );
  wire [FW_W-1:0] prefetch_pull_word = prefetch_forward(
      entry_prefetch[pull_sel],
      pull_rw,
      pull_lm,
      pr_write && (pr_sel == pull_sel),
      rewrite_end_rel,
      miss_fields,
      probe_result
  );
  wire [FW_W-1:0] prefetch_rewind_word = prefetch_forward(
      entry_prefetch[rewind_sel],
      rewind_rw,
      lm_write && (lm_sel == rewind_sel),
      pr_write && (pr_sel == rewind_sel),
      rewrite_end_rel,
      miss_fields,
      probe_result
  );

  wire rewind_enq = tail_open && (tail_sel == rewind_sel);
  reg prefetch_enq_if_step;
  reg prefetch_enq_if_hold;

  always @(*) begin
    if (prefetch_pull_if_step) prefetch_enq_if_step = pull_enq;
    else if (prefetch_rewind_if_step) prefetch_enq_if_step = rewind_enq;
    else prefetch_enq_if_step = tail_open && (tail_sel == prefetch_step_sel);
    if (prefetch_pull_if_hold) prefetch_enq_if_hold = pull_enq;
    else if (prefetch_rewind_if_hold) prefetch_enq_if_hold = rewind_enq;
    else prefetch_enq_if_hold = tail_open && (tail_sel == prefetch_sel);
  end

  wire prefetch_stepping = prefetch_adv && prefetch_can_step;
  wire prefetch_take_enq = prefetch_stepping ? prefetch_enq_if_step : prefetch_enq_if_hold;
  reg [FW_W-1:0] prefetch_word_if_step;
  reg [FW_W-1:0] prefetch_word_if_hold;

  always @(*) begin
    if (prefetch_pull_if_step) prefetch_word_if_step = prefetch_pull_word;
    else if (prefetch_rewind_if_step) prefetch_word_if_step = prefetch_rewind_word;
    else prefetch_word_if_step = prefetch_step_word;
    if (prefetch_pull_if_hold) prefetch_word_if_hold = prefetch_pull_word;
    else if (prefetch_rewind_if_hold) prefetch_word_if_hold = prefetch_rewind_word;
    else prefetch_word_if_hold = prefetch_hold_word;
    if (prefetch_take_enq) prefetch_word_next = prefetch_enq_fields;
    else if (prefetch_stepping) prefetch_word_next = prefetch_word_if_step;
    else prefetch_word_next = prefetch_word_if_hold;
  end

  always @(posedge clk) begin
    prefetch_word_reg <= prefetch_word_next;
  end

  assign {
    prefetch_fault, prefetch_start, prefetch_end_rel, prefetch_present, prefetch_uncovered
  } = prefetch_word_reg;

endmodule
