// Fetch target queue. Blocks from the predictor's P1 stage wait here in flops
// until the back end commits them, while fetch, probe and prefetch walk the
// queue with their own pointers. Every squash is resolved here into one
// broadcast that cuts the queue back to the squashed block and rewrites it.
// We compare pointers as distances from the commit pointer, so the wrap is
// handled in one place and any DEPTH up to 31 works.
`include "br_defs.vh"

module br_ftq #(
    parameter DEPTH = `BR_FTQ_DEPTH
) (
    input wire clk,
    input wire rst,

    // Enqueue from the predictor
    input  wire                      enq_valid,
    output wire                      enq_ready,
    input  wire [      `BR_VA_W-1:0] enq_start,
    input  wire [     `BR_REL_W-1:0] enq_end_rel,
    input  wire                      enq_br_valid,
    input  wire [     `BR_BRT_W-1:0] enq_br_type,
    input  wire                      enq_br_rvc,
    input  wire                      enq_taken,
    input  wire [      `BR_VA_W-1:0] enq_target,
    input  wire [`BR_NPC_META_W-1:0] enq_meta,
    output wire [ `BR_FTQ_PTR_W-1:0] tail_ptr,

    // Back-end redirect
    input wire                     s_redirect_valid,
    input wire [`BR_FTQ_IDX_W-1:0] s_redirect_ftq,
    input wire [    `BR_OFF_W-1:0] s_redirect_offset,
    input wire                     s_redirect_keep,
    input wire [     `BR_XLEN-1:0] s_redirect_target,
    input wire                     s_redirect_taken,
    input wire [    `BR_BRT_W-1:0] s_redirect_type,
    input wire                     s_redirect_rvc,

    // Predecode correction
    input wire                     pd_valid,
    input wire [`BR_FTQ_PTR_W-1:0] pd_ptr,
    input wire [    `BR_REL_W-1:0] pd_rel,
    input wire [    `BR_REL_W-1:0] pd_end_rel,
    input wire [     `BR_VA_W-1:0] pd_target,

    // P3 override
    input wire                     ov_valid,
    input wire [`BR_FTQ_PTR_W-1:0] ov_ptr,
    input wire                     ov_taken,
    input wire [     `BR_VA_W-1:0] ov_target,

    // Squash bus
    output wire                     sq_valid,
    output wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    output wire [    `BR_REL_W-1:0] sq_rel,
    output wire                     sq_keep,
    output wire                     sq_backend,
    output wire [  `BR_SQSRC_W-1:0] sq_src,
    output wire [     `BR_VA_W-1:0] sq_target,
    output wire [    `BR_BRT_W-1:0] sq_brtype,
    output wire                     sq_taken,
    output wire [     `BR_VA_W-1:0] sq_ret_pc,

    // Fetch read port
    output wire                     fetch_valid,
    output wire [`BR_FTQ_PTR_W-1:0] fetch_ptr,
    output wire [     `BR_VA_W-1:0] fetch_start,
    output wire [    `BR_REL_W-1:0] fetch_end_rel,
    output wire                     fetch_brk,
    output wire                     fetch_br_valid,
    output wire [    `BR_BRT_W-1:0] fetch_br_type,
    output wire                     fetch_br_rvc,
    output wire                     fetch_taken,
    output wire [     `BR_VA_W-1:0] fetch_target,
    output wire [  `BR_FAULT_W-1:0] fetch_fault,
    output wire [  `BR_FAULT_W-1:0] enq_fault,
    output wire                     fetch_present,
    output wire [     `BR_VA_W-1:0] fetch_uncovered,
    input  wire                     fetch_adv,
    output wire [`BR_FTQ_PTR_W-1:0] final_ptr,

    // Commit
    input wire                     s_commit_valid,
    input wire [`BR_FTQ_IDX_W-1:0] s_commit_ftq,
    input wire [    `BR_OFF_W-1:0] s_commit_offset,
    input wire                     s_commit_br_valid,
    input wire [    `BR_BRT_W-1:0] s_commit_type,
    input wire                     s_commit_rvc,
    input wire                     s_commit_taken,
    input wire [     `BR_VA_W-1:0] s_commit_target,
    input wire                     s_commit_mispred,

    // Training to the predictor
    output wire                      tr_valid,
    output wire [      `BR_VA_W-1:0] tr_start,
    output wire                      tr_br_valid,
    output wire [     `BR_OFF_W-1:0] tr_br_off,
    output wire [     `BR_BRT_W-1:0] tr_br_type,
    output wire                      tr_br_rvc,
    output wire                      tr_taken,
    output wire [      `BR_VA_W-1:0] tr_target,
    output wire                      tr_mispred,
    output wire [`BR_NPC_META_W-1:0] tr_meta,
    output wire [ `BR_FTQ_PTR_W-1:0] tr_ptr,
    output wire [ `BR_FTQ_PTR_W-1:0] commit_ptr,
    output wire [ `BR_FTQ_IDX_W-1:0] count,

    // Probe and prefetch walkers
    output wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    output wire [`BR_FTQ_PTR_W-1:0] prefetch_ptr,
    input  wire                     probe_adv,
    input  wire                     prefetch_adv,
    input  wire                     pr_valid,
    input  wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input  wire                     pr_present,
    input  wire [     `BR_VA_W-1:0] pr_uncovered_pc,
    output wire [     `BR_VA_W-1:0] probe_start,
    output wire [    `BR_REL_W-1:0] probe_end_rel,
    output wire                     probe_brk,
    output wire [     `BR_VA_W-1:0] probe_target,
    output wire [     `BR_VA_W-1:0] prefetch_start,
    output wire [    `BR_REL_W-1:0] prefetch_end_rel,
    output wire                     prefetch_present,
    output wire [     `BR_VA_W-1:0] prefetch_uncovered,
    input  wire                     prefetch_rewind,
    input  wire [`BR_FTQ_PTR_W-1:0] prefetch_rewind_ptr,

    // Late micro-op cache miss: block lm_ptr is uncovered from lm_pc, and
    // the fetch pointer goes back to it
    input wire                     lm_valid,
    input wire [`BR_FTQ_PTR_W-1:0] lm_ptr,
    input wire [     `BR_VA_W-1:0] lm_pc,

    // Translation mode for the redirect target check
    input wire [`BR_PRIV_W-1:0] priv,
    input wire [           3:0] satp_mode
);

  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam WRAP = PTR_W - 1;
  localparam SEL_W = $clog2(DEPTH);
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [PTR_W-1:0] DEPTH_POS = DEPTH_WORD[PTR_W-1:0];
  localparam [IDX_W-1:0] LAST_IDX = LAST_WORD[IDX_W-1:0];
  localparam [IDX_W-1:0] DEPTH_IDX = DEPTH_WORD[IDX_W-1:0];
  localparam [SEL_W:0] DEPTH_SEL = DEPTH_WORD[SEL_W:0];

  // Entry index clamped to the queue, so that no read can pass its end
  function [SEL_W-1:0] queue_sel;
    input [SEL_W-1:0] sel;
    begin
      queue_sel = ({1'b0, sel} < DEPTH_SEL) ? sel : {SEL_W{1'b0}};
    end
  endfunction

  // Pointer arithmetic for a queue of DEPTH entries

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] p;
    begin
      if (p[IDX_W-1:0] == LAST_IDX) ptr_inc = {~p[WRAP], {IDX_W{1'b0}}};
      else ptr_inc = p + 1'b1;
    end
  endfunction

  function [PTR_W-1:0] ptr_dec;
    input [PTR_W-1:0] p;
    begin
      if (p[IDX_W-1:0] == {IDX_W{1'b0}}) ptr_dec = {~p[WRAP], LAST_IDX};
      else ptr_dec = p - 1'b1;
    end
  endfunction

  // Distance of p from base, 0 to DEPTH for a pointer between them. A stale
  // pointer behind base comes out above DEPTH, so "pos < count" is a full
  // liveness test.
  function [PTR_W-1:0] ptr_pos;
    input [PTR_W-1:0] p;
    input [PTR_W-1:0] base;
    begin
      if (p[WRAP] == base[WRAP]) ptr_pos = {1'b0, p[IDX_W-1:0]} - {1'b0, base[IDX_W-1:0]};
      else ptr_pos = {1'b0, p[IDX_W-1:0]} + DEPTH_POS - {1'b0, base[IDX_W-1:0]};
    end
  endfunction

  // The live pointer with index idx, taking base as the oldest entry
  function [PTR_W-1:0] idx_to_ptr;
    input [IDX_W-1:0] idx;
    input [PTR_W-1:0] base;
    begin
      if (idx >= base[IDX_W-1:0]) idx_to_ptr = {base[WRAP], idx};
      else idx_to_ptr = {~base[WRAP], idx};
    end
  endfunction

  // Control state
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] tail_next;
  reg [PTR_W-1:0] commit_reg;
  reg [PTR_W-1:0] commit_next;
  reg [PTR_W-1:0] fetch_reg;
  reg [PTR_W-1:0] fetch_next;
  reg [PTR_W-1:0] probe_reg;
  reg [PTR_W-1:0] probe_next;
  reg [PTR_W-1:0] prefetch_reg;
  reg [PTR_W-1:0] prefetch_next;
  reg [PTR_W-1:0] final_reg;
  reg [PTR_W-1:0] final_next;
  reg p2_valid_reg;
  reg p2_valid_next;
  reg [PTR_W-1:0] p2_ptr_reg;
  reg p3_valid_reg;
  reg p3_valid_next;
  reg [PTR_W-1:0] p3_ptr_reg;
  reg [`BR_FAULT_W-1:0] fault_reg;
  reg [`BR_FAULT_W-1:0] fault_next;
  reg tr_valid_reg;
  reg tr_valid_next;
  reg pd_valid_reg;
  reg pd_valid_next;
  reg commit_valid_reg;

  // Registered predecode correction and commit request, not reset
  reg [PTR_W-1:0] pd_ptr_reg;
  reg [`BR_REL_W-1:0] pd_rel_reg;
  reg [`BR_REL_W-1:0] pd_end_rel_reg;
  reg [`BR_VA_W-1:0] pd_target_reg;
  reg [IDX_W-1:0] commit_ftq_reg;
  reg [`BR_OFF_W-1:0] commit_offset_reg;
  reg commit_br_valid_reg;
  reg [`BR_BRT_W-1:0] commit_type_reg;
  reg commit_rvc_reg;
  reg commit_taken_reg;
  reg [`BR_VA_W-1:0] commit_target_reg;
  reg commit_mispred_reg;

  // Entry storage, not reset
  reg [`BR_VA_W-1:0] start_reg[0:DEPTH-1];
  reg [`BR_REL_W-1:0] end_rel_reg[0:DEPTH-1];
  reg br_valid_reg[0:DEPTH-1];
  reg [`BR_BRT_W-1:0] br_type_reg[0:DEPTH-1];
  reg br_rvc_reg[0:DEPTH-1];
  reg taken_reg[0:DEPTH-1];
  reg [`BR_VA_W-1:0] target_reg[0:DEPTH-1];
  reg brk_reg[0:DEPTH-1];
  reg [`BR_NPC_META_W-1:0] meta_reg[0:DEPTH-1];
  reg present_reg[0:DEPTH-1];
  reg [`BR_VA_W-1:0] uncovered_reg[0:DEPTH-1];
  reg [`BR_FAULT_W-1:0] entry_fault_reg[0:DEPTH-1];
  reg not_branch_reg[0:DEPTH-1];

  // Training record, not reset
  reg [`BR_VA_W-1:0] tr_start_reg;
  reg tr_br_valid_reg;
  reg [`BR_OFF_W-1:0] tr_br_off_reg;
  reg [`BR_BRT_W-1:0] tr_br_type_reg;
  reg tr_br_rvc_reg;
  reg tr_taken_reg;
  reg [`BR_VA_W-1:0] tr_target_reg;
  reg tr_mispred_reg;
  reg [`BR_NPC_META_W-1:0] tr_meta_reg;
  reg [PTR_W-1:0] tr_ptr_reg;

  // Occupancy
  wire [PTR_W-1:0] count_pos = ptr_pos(tail_reg, commit_reg);
  wire full = count_pos == DEPTH_POS;
  wire [PTR_W-1:0] pd_pos = ptr_pos(pd_ptr_reg, commit_reg);

  // Liveness of every index, from registers only, so that the redirect
  // finds its entry with one lookup
  localparam SEL_N = 1 << SEL_W;
  wire [SEL_N-1:0] idx_live;
  wire [SEL_N-1:0] idx_before_pd;

  genvar slot;
  generate
    for (slot = 0; slot < SEL_N; slot = slot + 1) begin : g_live
      if (slot < DEPTH) begin : g_entry
        localparam [IDX_W-1:0] SLOT_IDX = slot;
        assign idx_live[slot] = ptr_pos(idx_to_ptr(SLOT_IDX, commit_reg), commit_reg) < count_pos;
        assign idx_before_pd[slot] = ptr_pos(idx_to_ptr(SLOT_IDX, commit_reg), commit_reg) < pd_pos;
      end else begin : g_none
        assign idx_live[slot] = 1'b0;
        assign idx_before_pd[slot] = 1'b0;
      end
    end
  endgenerate

  // Back-end redirect: find the live entry with the named index
  wire redirect_valid = s_redirect_valid && !rst;
  wire [PTR_W-1:0] redirect_ptr = idx_to_ptr(s_redirect_ftq, commit_reg);
  wire [PTR_W-1:0] redirect_pos = ptr_pos(redirect_ptr, commit_reg);
  wire redirect_live = (s_redirect_ftq < DEPTH_IDX) && idx_live[s_redirect_ftq[SEL_W-1:0]];
  wire redirect_window_hi = ({1'b0, s_redirect_ftq[SEL_W-1:0]} < DEPTH_SEL) &&
      start_reg[s_redirect_ftq[SEL_W-1:0]][`BR_OFF_W];
  wire [`BR_OFF_W-1:0] redirect_window_base = {redirect_window_hi, {(`BR_OFF_W - 1) {1'b0}}};
  wire [`BR_REL_W-1:0] redirect_rel;

  // A redirect that names no live entry (the queue is empty after reset)
  // still restarts the predictor, and then cuts the whole queue.
  assign redirect_rel = redirect_live ? {1'b0, s_redirect_offset - redirect_window_base} :
      {1'b0, s_redirect_offset};

  // Registered predecode correction
  wire pd_live = pd_valid_reg && !rst && (pd_pos < count_pos);
  wire [SEL_W-1:0] pd_sel = pd_ptr_reg[SEL_W-1:0];

  // Override from P3. It is dropped for a block whose end was found not to
  // be a branch, or whose correction waits in the register, so that P3 never
  // makes that end taken again.
  wire [PTR_W-1:0] ov_pos = ptr_pos(ov_ptr, commit_reg);
  wire [SEL_W-1:0] ov_sel = ov_ptr[SEL_W-1:0];
  wire ov_in_queue = ov_valid && !rst && (ov_ptr[IDX_W-1:0] < DEPTH_IDX) && (ov_pos < count_pos);
  wire ov_not_branch = not_branch_reg[queue_sel(ov_sel)] || (pd_live && (ov_ptr == pd_ptr_reg));
  wire ov_live = ov_in_queue && !ov_not_branch;
  wire [`BR_REL_W-1:0] ov_end_rel = end_rel_reg[queue_sel(ov_sel)];
  wire [`BR_REL_W-1:0] ov_rel = ov_end_rel - (br_rvc_reg[queue_sel(ov_sel)] ? 6'd1 : 6'd2);

  // Squash select by age. A back-end redirect is older than any override,
  // because it names a block that has passed P3. Against the registered
  // correction it is compared by entry and then by offset, from a vector
  // built from registers, and it wins a tie because the back end resolved
  // that very instruction.
  wire redirect_at_pd = s_redirect_ftq == pd_ptr_reg[IDX_W-1:0];
  wire redirect_first = !redirect_live || !pd_live || idx_before_pd[s_redirect_ftq[SEL_W-1:0]] ||
      (redirect_at_pd && (redirect_rel <= pd_rel_reg));
  wire redirect_wins = redirect_valid && redirect_first;
  wire ov_wins = !redirect_wins && ov_live && (!pd_live || (ov_pos < pd_pos));
  wire pd_wins = !redirect_wins && !ov_wins && pd_live;

  wire squash_live = redirect_wins ? redirect_live : (ov_live || pd_live);
  wire [PTR_W-1:0] squash_ptr;
  wire [PTR_W-1:0] squash_pos = redirect_wins ? redirect_pos : (ov_wins ? ov_pos : pd_pos);
  wire [PTR_W-1:0] squash_tail;
  wire [PTR_W-1:0] keep_count = squash_live ? squash_pos + 1'b1 : {PTR_W{1'b0}};
  wire [IDX_W-1:0] squash_idx = squash_ptr[IDX_W-1:0];

  wire [PTR_W-1:0] front_ptr = ov_wins ? ov_ptr : pd_ptr_reg;

  assign squash_ptr = !redirect_wins ? front_ptr : redirect_live ? redirect_ptr : ptr_dec(
      commit_reg
  );
  assign squash_tail = ptr_inc(squash_ptr);

  reg [`BR_SQSRC_W-1:0] squash_src;

  always @(*) begin
    if (redirect_wins) squash_src = `BR_SQSRC_BACKEND;
    else if (ov_wins) squash_src = `BR_SQSRC_OVERRIDE;
    else squash_src = `BR_SQSRC_PREDECODE;
  end

  assign sq_valid = redirect_valid || ov_live || pd_live;
  assign sq_ptr = squash_ptr;
  assign sq_rel = redirect_wins ? redirect_rel : (ov_wins ? ov_rel : pd_rel_reg);
  assign sq_keep = redirect_wins ? s_redirect_keep : 1'b1;
  assign sq_backend = redirect_wins;
  assign sq_src = squash_src;
  assign sq_target = redirect_wins ? s_redirect_target[`BR_VA_W-1:0] :
      (ov_wins ? ov_target : pd_target_reg);

  // Correction register. A correction is dropped when a squash in this cycle
  // removes its instruction: an older block, or an earlier or equal offset
  // in the same block. The squash of the registered copy itself counts, so a
  // correction held on the port is taken once. An override of the same block
  // does not drop it, because the branch it is about is not there.
  wire [PTR_W-1:0] pd_in_pos = ptr_pos(pd_ptr, commit_reg);
  wire pd_in_live = pd_valid && !rst && (pd_ptr[IDX_W-1:0] < DEPTH_IDX) && (pd_in_pos < count_pos);
  wire pd_in_cut = sq_valid && ((pd_in_pos >= keep_count) ||
      ((pd_in_pos == squash_pos) && !ov_wins && (sq_rel <= pd_rel)));

  always @(*) begin
    pd_valid_next = pd_in_live && !pd_in_cut;
  end

  always @(posedge clk) begin
    pd_ptr_reg <= pd_ptr;
    pd_rel_reg <= pd_rel;
    pd_end_rel_reg <= pd_end_rel;
    pd_target_reg <= pd_target;
  end

  // Rewrite of the squashed entry
  wire resolved_keep = redirect_wins && s_redirect_keep;
  wire [`BR_REL_W-1:0] resolved_length = s_redirect_rvc ? 6'd1 : 6'd2;
  reg [`BR_REL_W-1:0] rewrite_end_rel;

  wire front_ov = ov_wins;

  always @(*) begin
    if (front_ov) rewrite_end_rel = ov_end_rel;
    else if (!redirect_wins) rewrite_end_rel = pd_end_rel_reg;
    else if (s_redirect_keep) rewrite_end_rel = redirect_rel + resolved_length;
    else rewrite_end_rel = redirect_rel;
  end

  // An override keeps the block's branch and changes only its direction
  wire rewrite_br_valid = front_ov ? br_valid_reg[queue_sel(
      ov_sel
  )] : (resolved_keep && (s_redirect_type != `BR_BRT_NONE));
  wire [`BR_BRT_W-1:0] rewrite_br_type = front_ov ? br_type_reg[queue_sel(
      ov_sel
  )] : (resolved_keep ? s_redirect_type : `BR_BRT_NONE);
  wire rewrite_br_rvc = front_ov ? br_rvc_reg[queue_sel(
      ov_sel
  )] : (resolved_keep && s_redirect_rvc);
  wire rewrite_taken = front_ov ? ov_taken : (resolved_keep && s_redirect_taken);
  wire rewrite_brk = redirect_wins || (front_ov && ov_taken);

  assign sq_brtype = (sq_keep && rewrite_br_valid) ? rewrite_br_type : `BR_BRT_NONE;
  assign sq_taken  = rewrite_taken;

  // Return address of the instruction at the squash point, for the return
  // stack. It is read from the rewritten entry in the cycle after the squash,
  // which keeps the redirect inputs off the window add. A back-end redirect
  // of a fused auipc and jalr names the auipc, so when the entry predicted a
  // branch that starts right where the resolved instruction ends, we take
  // the end of that branch instead.
  reg [SEL_W-1:0] ret_sel_reg;
  reg ret_pair_reg;
  reg ret_old_br_reg;
  reg ret_old_rvc_reg;
  reg [`BR_REL_W-1:0] ret_old_end_reg;

  always @(posedge clk) begin
    ret_sel_reg <= squash_ptr[SEL_W-1:0];
    ret_pair_reg <= resolved_keep && !s_redirect_rvc;
    ret_old_br_reg <= br_valid_reg[queue_sel(squash_ptr[SEL_W-1:0])];
    ret_old_rvc_reg <= br_rvc_reg[queue_sel(squash_ptr[SEL_W-1:0])];
    ret_old_end_reg <= end_rel_reg[queue_sel(squash_ptr[SEL_W-1:0])];
  end

  wire [`BR_REL_W-1:0] ret_new_end = end_rel_reg[queue_sel(ret_sel_reg)];
  wire [`BR_REL_W-1:0] ret_old_start = ret_old_end_reg - (ret_old_rvc_reg ? 6'd1 : 6'd2);
  wire ret_fused = ret_pair_reg && ret_old_br_reg && (ret_old_start == ret_new_end);
  wire [`BR_REL_W-1:0] ret_end = ret_fused ? ret_old_end_reg : ret_new_end;
  wire [`BR_WADDR_W-1:0] ret_start_win = start_reg[queue_sel(ret_sel_reg)][`BR_VA_W-1:5];
  wire [`BR_WADDR_W-1:0] ret_end_win = ret_start_win + {{(`BR_WADDR_W - 2) {1'b0}}, ret_end[5:4]};

  assign sq_ret_pc = {ret_end_win, ret_end[3:0], 1'b0};

  // Redirect target check. Translated fetch needs a sign-extended bit 47
  // (the Sv39 bits 47:38 are left to the ITLB), bare and M-mode fetch needs
  // the address below 2^44.
  wire translated = (priv != `BR_PRIV_M) &&
      ((satp_mode == `BR_SATP_SV39) || (satp_mode == `BR_SATP_SV48));
  wire [`BR_XLEN-1:`BR_VA_W-1] target_upper = s_redirect_target[`BR_XLEN-1:`BR_VA_W-1];
  wire target_canonical = (&target_upper) || !(|target_upper);
  wire target_in_range = !(|s_redirect_target[`BR_XLEN-1:`BR_PA_W]);
  reg [`BR_FAULT_W-1:0] target_fault;

  always @(*) begin
    if (translated) target_fault = target_canonical ? `BR_FAULT_NONE : `BR_FAULT_PAGE;
    else target_fault = target_in_range ? `BR_FAULT_NONE : `BR_FAULT_ACCESS;
  end

  always @(*) begin
    if (redirect_wins) fault_next = target_fault;
    else fault_next = fault_reg;
  end

  // Enqueue, never in a squash cycle because the P1 block is then younger
  // than the squash point. enq_ready leaves the squash out so that the
  // predictor's P0 stall comes from registers.
  wire enq_fire = enq_valid && enq_ready && !sq_valid;
  wire [IDX_W-1:0] tail_idx = tail_reg[IDX_W-1:0];

  assign enq_ready = !rst && !full;

  // Commit of a live entry, which also releases the older entries that
  // never commit because all their micro-ops were squashed
  wire [PTR_W-1:0] commit_named_ptr = idx_to_ptr(commit_ftq_reg, commit_reg);
  wire [PTR_W-1:0] commit_named_pos = ptr_pos(commit_named_ptr, commit_reg);
  wire [PTR_W-1:0] live_count = sq_valid ? keep_count : count_pos;
  wire commit_fire = commit_valid_reg && !rst && (commit_ftq_reg < DEPTH_IDX) &&
      (commit_named_pos < live_count);
  wire [PTR_W-1:0] commit_next_pos = commit_fire ? commit_named_pos + 1'b1 : {PTR_W{1'b0}};

  always @(*) begin
    if (commit_fire) commit_next = ptr_inc(commit_named_ptr);
    else commit_next = commit_reg;
  end

  always @(*) begin
    if (sq_valid) tail_next = squash_tail;
    else if (enq_fire) tail_next = ptr_inc(tail_reg);
    else tail_next = tail_reg;
  end

  // Consumer pointers. Each steps over a stored block, or over the block
  // written in this cycle when it sits at the tail, then is cut back to
  // the squash point and pulled up to the commit pointer.
  wire [PTR_W-1:0] fetch_pos = ptr_pos(fetch_reg, commit_reg);
  wire [PTR_W-1:0] probe_pos = ptr_pos(probe_reg, commit_reg);
  wire [PTR_W-1:0] prefetch_pos = ptr_pos(prefetch_reg, commit_reg);
  wire fetch_step = fetch_adv && ((fetch_reg != tail_reg) || enq_fire);
  wire probe_step = probe_adv && ((probe_reg != tail_reg) || enq_fire);
  wire prefetch_step = prefetch_adv && ((prefetch_reg != tail_reg) || enq_fire);
  wire [PTR_W-1:0] lm_pos = ptr_pos(lm_ptr, commit_reg);
  wire lm_live = lm_valid && !rst && (lm_ptr[IDX_W-1:0] < DEPTH_IDX) && (lm_pos < live_count);
  wire fetch_rewind = lm_live && (lm_pos <= fetch_pos);
  wire [PTR_W-1:0] fetch_stepped = fetch_rewind ? lm_ptr : fetch_step ? ptr_inc(fetch_reg) : fetch_reg;
  wire [PTR_W-1:0] probe_stepped = probe_step ? ptr_inc(probe_reg) : probe_reg;
  wire [PTR_W-1:0] prefetch_stepped = prefetch_step ? ptr_inc(prefetch_reg) : prefetch_reg;
  wire [PTR_W-1:0] fetch_stepped_pos = fetch_rewind ? lm_pos : fetch_pos + {{(PTR_W - 1) {1'b0}}, fetch_step};
  wire [PTR_W-1:0] probe_stepped_pos = probe_pos + {{(PTR_W - 1) {1'b0}}, probe_step};
  wire [PTR_W-1:0] prefetch_stepped_pos = prefetch_pos + {{(PTR_W - 1) {1'b0}}, prefetch_step};

  // br_pfe moves the prefetch pointer back to a late-miss block
  wire [PTR_W-1:0] rewind_pos = ptr_pos(prefetch_rewind_ptr, commit_reg);
  wire rewind_live = prefetch_rewind && !rst && (prefetch_rewind_ptr[IDX_W-1:0] < DEPTH_IDX) &&
      (rewind_pos < count_pos) && (rewind_pos < prefetch_stepped_pos);
  wire [PTR_W-1:0] prefetch_moved = rewind_live ? prefetch_rewind_ptr : prefetch_stepped;
  wire [PTR_W-1:0] prefetch_moved_pos = rewind_live ? rewind_pos : prefetch_stepped_pos;

  // P3 stand-in: a block passes P3 two cycles after its enqueue
  wire [PTR_W-1:0] final_pos = ptr_pos(final_reg, commit_reg);
  wire [PTR_W-1:0] p2_pos = ptr_pos(p2_ptr_reg, commit_reg);
  wire [PTR_W-1:0] p3_pos = ptr_pos(p3_ptr_reg, commit_reg);
  wire p2_survives = p2_valid_reg && (p2_pos < live_count);
  // A P3 block cut by the squash steps final_ptr past the squash point,
  // where the pull-back below catches it, so the squash is left out here.
  wire p3_passes = p3_valid_reg && (p3_pos < count_pos);
  wire [PTR_W-1:0] final_stepped = p3_passes ? ptr_inc(p3_ptr_reg) : final_reg;
  wire [PTR_W-1:0] final_stepped_pos = p3_passes ? p3_pos + 1'b1 : final_pos;

  always @(*) begin
    p2_valid_next = enq_fire;
    p3_valid_next = p2_survives;
  end

  always @(*) begin
    if (sq_valid && (fetch_stepped_pos > keep_count)) fetch_next = squash_tail;
    else if (fetch_stepped_pos < commit_next_pos) fetch_next = commit_next;
    else fetch_next = fetch_stepped;

    if (sq_valid && (probe_stepped_pos > keep_count)) probe_next = squash_tail;
    else if (probe_stepped_pos < commit_next_pos) probe_next = commit_next;
    else probe_next = probe_stepped;

    if (sq_valid && (prefetch_moved_pos > keep_count)) prefetch_next = squash_tail;
    else if (prefetch_moved_pos < commit_next_pos) prefetch_next = commit_next;
    else prefetch_next = prefetch_moved;

    if (sq_valid && (final_stepped_pos > keep_count)) final_next = squash_tail;
    else if (final_stepped_pos < commit_next_pos) final_next = commit_next;
    else final_next = final_stepped;
  end

  always @(*) begin
    tr_valid_next = commit_fire;
  end

  always @(posedge clk) begin
    if (rst) begin
      tail_reg <= {PTR_W{1'b0}};
      commit_reg <= {PTR_W{1'b0}};
      fetch_reg <= {PTR_W{1'b0}};
      probe_reg <= {PTR_W{1'b0}};
      prefetch_reg <= {PTR_W{1'b0}};
      final_reg <= {PTR_W{1'b0}};
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      fault_reg <= `BR_FAULT_NONE;
      tr_valid_reg <= 1'b0;
      pd_valid_reg <= 1'b0;
      commit_valid_reg <= 1'b0;
    end else begin
      tail_reg <= tail_next;
      commit_reg <= commit_next;
      fetch_reg <= fetch_next;
      probe_reg <= probe_next;
      prefetch_reg <= prefetch_next;
      final_reg <= final_next;
      p2_valid_reg <= p2_valid_next;
      p3_valid_reg <= p3_valid_next;
      fault_reg <= fault_next;
      tr_valid_reg <= tr_valid_next;
      pd_valid_reg <= pd_valid_next;
      commit_valid_reg <= s_commit_valid;
    end
  end

  always @(posedge clk) begin
    p2_ptr_reg <= tail_reg;
    p3_ptr_reg <= p2_ptr_reg;
  end

  // Entry writes: enqueue at the tail, rewrite at the squash point, probe
  // results and late misses anywhere live. An enqueue never meets a rewrite.
  // A probe result for the block being enqueued goes in with it, and a late
  // miss wins over a probe result for the same block.
  wire [PTR_W-1:0] pr_pos = ptr_pos(pr_ptr, commit_reg);
  wire pr_live = pr_valid && !rst && (pr_ptr[IDX_W-1:0] < DEPTH_IDX) && (pr_pos < live_count);

  // The probe may report a block in its enqueue cycle
  wire pr_at_tail = pr_valid && enq_fire && (pr_ptr == tail_reg);
  wire enq_present = pr_at_tail && pr_present;
  wire [`BR_VA_W-1:0] enq_uncovered = pr_at_tail ? pr_uncovered_pc : enq_start;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire enq_here = enq_fire && (tail_idx == entry);
      wire rewrite_here = squash_live && (squash_idx == entry);
      wire probe_here = pr_live && (pr_ptr[IDX_W-1:0] == entry);
      wire lm_here = lm_live && (lm_ptr[IDX_W-1:0] == entry);

      always @(posedge clk) begin
        if (enq_here) begin
          start_reg[entry] <= enq_start;
          meta_reg[entry] <= enq_meta;
          entry_fault_reg[entry] <= fault_reg;
          end_rel_reg[entry] <= enq_end_rel;
          br_valid_reg[entry] <= enq_br_valid;
          br_type_reg[entry] <= enq_br_type;
          br_rvc_reg[entry] <= enq_br_rvc;
          taken_reg[entry] <= enq_taken;
          target_reg[entry] <= enq_target;
          brk_reg[entry] <= enq_taken;
          not_branch_reg[entry] <= 1'b0;
        end else if (rewrite_here) begin
          end_rel_reg[entry] <= rewrite_end_rel;
          br_valid_reg[entry] <= rewrite_br_valid;
          br_type_reg[entry] <= rewrite_br_type;
          br_rvc_reg[entry] <= rewrite_br_rvc;
          taken_reg[entry] <= rewrite_taken;
          target_reg[entry] <= sq_target;
          brk_reg[entry] <= rewrite_brk;
          not_branch_reg[entry] <= pd_wins;
        end

        if (enq_here) begin
          present_reg[entry]   <= enq_present;
          uncovered_reg[entry] <= enq_uncovered;
        end else if (lm_here) begin
          present_reg[entry]   <= 1'b0;
          uncovered_reg[entry] <= lm_pc;
        end else if (probe_here) begin
          present_reg[entry]   <= pr_present;
          uncovered_reg[entry] <= pr_uncovered_pc;
        end
      end
    end
  endgenerate

  // Training record, one cycle after the commit. It loads on every commit
  // request and tr_valid qualifies it, which keeps the redirect compare and
  // the reset off the enables of these flops.
  wire [SEL_W-1:0] commit_sel = commit_ftq_reg[SEL_W-1:0];

  always @(posedge clk) begin
    if (commit_valid_reg) begin
      tr_start_reg <= start_reg[queue_sel(commit_sel)];
      tr_meta_reg <= meta_reg[queue_sel(commit_sel)];
      tr_ptr_reg <= commit_named_ptr;
      tr_br_valid_reg <= commit_br_valid_reg;
      tr_br_off_reg <= commit_offset_reg;
      tr_br_type_reg <= commit_type_reg;
      tr_br_rvc_reg <= commit_rvc_reg;
      tr_taken_reg <= commit_taken_reg;
      tr_target_reg <= commit_target_reg;
      tr_mispred_reg <= commit_mispred_reg;
    end
  end

  // Commit port register. Commit is off every latency path, so its request
  // waits a cycle here before it reaches the pointer and fetch word logic.
  always @(posedge clk) begin
    if (s_commit_valid) begin
      commit_ftq_reg <= s_commit_ftq;
      commit_offset_reg <= s_commit_offset;
      commit_br_valid_reg <= s_commit_br_valid;
      commit_type_reg <= s_commit_type;
      commit_rvc_reg <= s_commit_rvc;
      commit_taken_reg <= s_commit_taken;
      commit_target_reg <= s_commit_target;
      commit_mispred_reg <= s_commit_mispred;
    end
  end

  // Fetch read port, driven from flops. The next entry at the fetch pointer
  // is read from register-indexed candidates (the same entry, the following
  // one, or the one after a commit pull-up), and a write to it in this cycle
  // is forwarded. After a pull-back to the new tail nothing is queued there,
  // so any candidate will do.
  localparam RD_W = 3 * `BR_VA_W + `BR_REL_W + `BR_BRT_W + `BR_FAULT_W + 5;
  localparam RW_W = `BR_REL_W + `BR_BRT_W + `BR_VA_W + 4;
  localparam PR_W = `BR_VA_W + 1;
  localparam [RD_W-1:0] REWRITE_MASK = {
    {`BR_VA_W{1'b0}}, {RW_W{1'b1}}, {(`BR_FAULT_W + PR_W) {1'b0}}
  };
  localparam [RD_W-1:0] PROBE_MASK = {{(RD_W - PR_W) {1'b0}}, {PR_W{1'b1}}};

  function [RD_W-1:0] forward;
    input [RD_W-1:0] stored;
    input enq_hit;
    input rewrite_hit;
    input probe_hit;
    input [RD_W-1:0] enq_word;
    input [RD_W-1:0] write_word;
    reg [RD_W-1:0] mask;
    begin
      mask = (rewrite_hit ? REWRITE_MASK : {RD_W{1'b0}}) | (probe_hit ? PROBE_MASK : {RD_W{1'b0}});
      if (enq_hit) forward = enq_word;
      else forward = (stored & ~mask) | (write_word & mask);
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
    fault_reg,
    enq_present,
    enq_uncovered
  };
  // Rewrite fields, then the probe fields
  wire [RD_W-1:0] write_word = {
    {`BR_VA_W{1'b0}},
    rewrite_end_rel,
    rewrite_brk,
    rewrite_br_valid,
    rewrite_br_type,
    rewrite_br_rvc,
    rewrite_taken,
    sq_target,
    {`BR_FAULT_W{1'b0}},
    pr_present,
    pr_uncovered_pc
  };
  // The same with the late miss in the probe fields, which wins
  wire [RD_W-1:0] lm_word = {write_word[RD_W-1:PR_W], 1'b0, lm_pc};

  reg [RD_W-1:0] fetch_word_reg;
  reg [RD_W-1:0] fetch_word_next;

  wire [IDX_W-1:0] fetch_idx = fetch_reg[IDX_W-1:0];
  wire [IDX_W-1:0] step_idx = (fetch_idx == LAST_IDX) ? {IDX_W{1'b0}} : fetch_idx + 1'b1;
  wire [SEL_W-1:0] hold_sel = fetch_idx[SEL_W-1:0];
  wire [SEL_W-1:0] step_sel = step_idx[SEL_W-1:0];
  wire [IDX_W-1:0] pull_idx = (commit_ftq_reg == LAST_IDX) ? {IDX_W{1'b0}} : commit_ftq_reg + 1'b1;
  wire [SEL_W-1:0] pull_sel = pull_idx[SEL_W-1:0];
  wire [SEL_W-1:0] tail_sel = tail_reg[SEL_W-1:0];
  wire [SEL_W-1:0] pr_sel = pr_ptr[SEL_W-1:0];
  wire [SEL_W-1:0] lm_sel = lm_ptr[SEL_W-1:0];

  // Stored word of an entry, in the field order of write_word
  function [RD_W-1:0] stored_word;
    input [SEL_W-1:0] sel;
    begin
      stored_word = {
        start_reg[queue_sel(sel)],
        end_rel_reg[queue_sel(sel)],
        brk_reg[queue_sel(sel)],
        br_valid_reg[queue_sel(sel)],
        br_type_reg[queue_sel(sel)],
        br_rvc_reg[queue_sel(sel)],
        taken_reg[queue_sel(sel)],
        target_reg[queue_sel(sel)],
        entry_fault_reg[queue_sel(sel)],
        present_reg[queue_sel(sel)],
        uncovered_reg[queue_sel(sel)]
      };
    end
  endfunction

  wire [RD_W-1:0] step_stored = stored_word(step_sel);
  wire [RD_W-1:0] pull_stored = stored_word(pull_sel);

  // The word logic leaves the squash and the reset out wherever they make the
  // word dead. After a reset the fetch pointer sits at the tail. The squash
  // leaves an entry past the squash point either at the new tail or behind
  // a pulled-back fetch pointer, and neither word is used. Only the rewrite
  // of the squashed entry itself must be forwarded, and its hit is worked
  // out for each squash source and picked afterwards.
  wire word_enq = enq_valid && enq_ready;
  wire word_can_step = (fetch_reg != tail_reg) || word_enq;
  wire word_pr = pr_valid && (pr_ptr[IDX_W-1:0] < DEPTH_IDX) && (pr_pos < count_pos);
  wire word_lm = lm_valid && (lm_ptr[IDX_W-1:0] < DEPTH_IDX) && (lm_pos < count_pos);
  wire word_rewind = word_lm && (lm_pos <= fetch_pos);
  wire [SEL_W-1:0] redirect_sel = s_redirect_ftq[SEL_W-1:0];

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

  wire [RD_W-1:0] rewind_stored = stored_word(lm_sel);

  wire [RD_W-1:0] hold_word = forward(
      fetch_word_reg,
      word_enq && (tail_sel == hold_sel),
      rewrite_at(
          hold_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
      ),
      (word_pr && (pr_sel == hold_sel)) || (word_lm && (lm_sel == hold_sel)),
      enq_word,
      (word_lm && (lm_sel == hold_sel)) ? lm_word : write_word
  );
  wire [RD_W-1:0] step_word = forward(
      step_stored,
      word_enq && (tail_sel == step_sel),
      rewrite_at(
          step_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
      ),
      (word_pr && (pr_sel == step_sel)) || (word_lm && (lm_sel == step_sel)),
      enq_word,
      (word_lm && (lm_sel == step_sel)) ? lm_word : write_word
  );
  wire [RD_W-1:0] pull_word = forward(
      pull_stored,
      word_enq && (tail_sel == pull_sel),
      rewrite_at(
          pull_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
      ),
      (word_pr && (pr_sel == pull_sel)) || (word_lm && (lm_sel == pull_sel)),
      enq_word,
      (word_lm && (lm_sel == pull_sel)) ? lm_word : write_word
  );

  wire [RD_W-1:0] rewind_word = forward(
      rewind_stored,
      1'b0,
      rewrite_at(
          lm_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
      ),
      1'b1,
      enq_word,
      lm_word
  );

  // A pull-back leaves the fetch pointer at the new tail, where nothing is
  // queued and any word will do, so only the pull-up and the step pick it.
  // The pull-up ignores a squash in the same cycle: a commit names a fetched
  // block, so a squash that cuts it also pulls the fetch pointer back.
  // fetch_adv comes late from the selector, so both outcomes are built
  // and it only drives the last select.
  wire commit_raw = commit_valid_reg && (commit_ftq_reg < DEPTH_IDX) && (commit_named_pos < count_pos);
  wire pull_if_hold = commit_raw && (fetch_pos <= commit_named_pos);
  wire pull_if_step = commit_raw && (fetch_pos < commit_named_pos);

  reg [RD_W-1:0] word_if_adv;
  reg [RD_W-1:0] word_if_idle;

  always @(*) begin
    if (!word_can_step) word_if_adv = pull_if_hold ? pull_word : hold_word;
    else word_if_adv = pull_if_step ? pull_word : step_word;
    word_if_idle = pull_if_hold ? pull_word : hold_word;
    // A rewind never meets a pull-up: commit names a delivered block, and
    // the late-miss block is not delivered yet
    if (word_rewind) fetch_word_next = rewind_word;
    else fetch_word_next = fetch_adv ? word_if_adv : word_if_idle;
  end

  always @(posedge clk) begin
    fetch_word_reg <= fetch_word_next;
  end

  // Probe read port, driven from flops like the fetch port and built the
  // same way, with the four fields the probe needs. br_pfe takes a block in
  // its enqueue cycle from the enqueue port itself.
  localparam PW_W = 2 * `BR_VA_W + `BR_REL_W + 1;

  function [PW_W-1:0] probe_forward;
    input [PW_W-1:0] stored;
    input enq_hit;
    input rewrite_hit;
    input [PW_W-1:0] enq_fields;
    input [PW_W-`BR_VA_W-1:0] rewrite_fields;
    begin
      if (enq_hit) probe_forward = enq_fields;
      else if (rewrite_hit)
        probe_forward = {stored[PW_W-1:PW_W-`BR_VA_W], rewrite_fields};
      else probe_forward = stored;
    end
  endfunction

  reg [PW_W-1:0] probe_word_reg;
  reg [PW_W-1:0] probe_word_next;

  wire [PW_W-1:0] probe_enq_fields = {enq_start, enq_end_rel, enq_taken, enq_target};
  wire [PW_W-`BR_VA_W-1:0] probe_rewrite_fields = {rewrite_end_rel, rewrite_brk, sq_target};
  wire [IDX_W-1:0] probe_idx = probe_reg[IDX_W-1:0];
  wire [IDX_W-1:0] probe_step_idx = (probe_idx == LAST_IDX) ? {IDX_W{1'b0}} : probe_idx + 1'b1;
  wire [SEL_W-1:0] probe_sel = probe_idx[SEL_W-1:0];
  wire [SEL_W-1:0] probe_step_sel = probe_step_idx[SEL_W-1:0];

  wire [PW_W-1:0] probe_hold_word = probe_forward(
      probe_word_reg,
      enq_fire && (tail_sel == probe_sel),
      rewrite_at(
          probe_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
      ),
      probe_enq_fields,
      probe_rewrite_fields
  );
  wire [PW_W-1:0] probe_step_word = probe_forward(
      {
        start_reg[queue_sel(probe_step_sel)],
        end_rel_reg[queue_sel(probe_step_sel)],
        brk_reg[queue_sel(probe_step_sel)],
        target_reg[queue_sel(probe_step_sel)]
      },
      enq_fire && (tail_sel == probe_step_sel),
      rewrite_at(
          probe_step_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
      ),
      probe_enq_fields,
      probe_rewrite_fields
  );
  wire [PW_W-1:0] probe_pull_word = probe_forward(
      {
        start_reg[queue_sel(pull_sel)], end_rel_reg[queue_sel(pull_sel)], brk_reg[queue_sel(pull_sel)], target_reg[queue_sel(pull_sel)]
      },
      enq_fire && (tail_sel == pull_sel),
      rewrite_at(
          pull_sel, redirect_wins, redirect_live, redirect_sel, ov_wins, ov_sel, pd_live, pd_sel
      ),
      probe_enq_fields,
      probe_rewrite_fields
  );

  wire probe_pulled_back = sq_valid && (probe_stepped_pos > keep_count);
  wire probe_pulled_up = !probe_pulled_back && (probe_stepped_pos < commit_next_pos);

  always @(*) begin
    if (probe_pulled_up) probe_word_next = probe_pull_word;
    else if (probe_step) probe_word_next = probe_step_word;
    else probe_word_next = probe_hold_word;
  end

  always @(posedge clk) begin
    probe_word_reg <= probe_word_next;
  end

  assign {probe_start, probe_end_rel, probe_brk, probe_target} = probe_word_reg;

  // Prefetch read port
  wire [SEL_W-1:0] prefetch_sel = prefetch_reg[SEL_W-1:0];

  assign prefetch_start = start_reg[queue_sel(prefetch_sel)];
  assign prefetch_end_rel = end_rel_reg[queue_sel(prefetch_sel)];
  assign prefetch_present = present_reg[queue_sel(prefetch_sel)];
  assign prefetch_uncovered = uncovered_reg[queue_sel(prefetch_sel)];

  // Outputs
  assign tail_ptr = tail_reg;
  assign commit_ptr = commit_reg;
  assign probe_ptr = probe_reg;
  assign prefetch_ptr = prefetch_reg;
  assign final_ptr = final_reg;
  assign count = count_pos[IDX_W-1:0];

  assign fetch_valid = !rst && (fetch_reg != tail_reg);
  assign fetch_ptr = fetch_reg;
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
  assign enq_fault = fault_reg;

  assign tr_valid = tr_valid_reg;
  assign tr_start = tr_start_reg;
  assign tr_br_valid = tr_br_valid_reg;
  assign tr_br_off = tr_br_off_reg;
  assign tr_br_type = tr_br_type_reg;
  assign tr_br_rvc = tr_br_rvc_reg;
  assign tr_taken = tr_taken_reg;
  assign tr_target = tr_target_reg;
  assign tr_mispred = tr_mispred_reg;
  assign tr_meta = tr_meta_reg;
  assign tr_ptr = tr_ptr_reg;

endmodule
