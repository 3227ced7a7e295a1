// Fetch target queue: pointer and squash control. Blocks from the
// predictor's P1 stage wait in br_ftq_store until the back end commits them,
// while fetch, probe and prefetch walk the queue with their own pointers and
// read it through br_ftq_read. Every squash is resolved here by age into one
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
    output wire                      enq_room,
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

    // P3 overrides of br_tage and br_ind
    input wire                     tage_ov_valid,
    input wire [`BR_FTQ_PTR_W-1:0] tage_ov_ptr,
    input wire                     tage_ov_taken,
    input wire [     `BR_VA_W-1:0] tage_ov_target,
    input wire                     ind_ov_valid,
    input wire [`BR_FTQ_PTR_W-1:0] ind_ov_ptr,
    input wire                     ind_ov_taken,
    input wire [     `BR_VA_W-1:0] ind_ov_target,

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

    // Probe and prefetch walkers. The probe pointer steps on a probe result
    // for its block and the prefetch pointer on the prefetch side's
    // readiness while it is behind the probe pointer.
    output wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    output wire [`BR_FTQ_PTR_W-1:0] prefetch_ptr,
    input  wire                     prefetch_ready,
    input  wire                     pr_valid,
    input  wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input  wire                     pr_present,
    input  wire [     `BR_VA_W-1:0] pr_uncovered_pc,
    output wire [  `BR_FAULT_W-1:0] probe_fault,
    output wire [     `BR_VA_W-1:0] probe_start,
    output wire [    `BR_REL_W-1:0] probe_end_rel,
    output wire                     probe_brk,
    output wire [     `BR_VA_W-1:0] probe_target,
    output wire [  `BR_FAULT_W-1:0] probe_ahead_fault,
    output wire [     `BR_VA_W-1:0] probe_ahead_start,
    output wire [    `BR_REL_W-1:0] probe_ahead_end_rel,
    output wire                     probe_ahead_brk,
    output wire [     `BR_VA_W-1:0] probe_ahead_target,
    output wire [  `BR_FAULT_W-1:0] prefetch_fault,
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

    // Micro-ops taken by the back end, for the fused call marks
    input wire [              `BR_LANES-1:0] uop_valid,
    input wire                               uop_ready,
    input wire [    `BR_LANES*`BR_UOP_W-1:0] uop_data,
    input wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] uop_ftq,
    input wire [     `BR_LANES*`BR_VA_W-1:0] uop_pc,

    // Translation mode for the redirect target check
    input wire [`BR_PRIV_W-1:0] priv,
    input wire [           3:0] satp_mode
);

  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam WRAP = PTR_W - 1;
  localparam SEL_W = $clog2(DEPTH);
  localparam SEL_SIZE = 1 << SEL_W;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [PTR_W-1:0] DEPTH_POS = DEPTH_WORD[PTR_W-1:0];
  localparam [IDX_W-1:0] LAST_IDX = LAST_WORD[IDX_W-1:0];
  localparam [IDX_W-1:0] DEPTH_IDX = DEPTH_WORD[IDX_W-1:0];
  localparam [SEL_W:0] DEPTH_SEL = DEPTH_WORD[SEL_W:0];

  `include "br_ftq_ptr.vh"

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
  reg pd_valid_reg;
  reg pd_valid_next;

  // Registered predecode correction, not reset
  reg [PTR_W-1:0] pd_ptr_reg;
  reg [`BR_REL_W-1:0] pd_rel_reg;
  reg [`BR_REL_W-1:0] pd_end_rel_reg;
  reg [`BR_VA_W-1:0] pd_target_reg;

  // P3 override select. A block ends with either a conditional branch or an
  // indirect jump, so the two predictors never override one block in one
  // cycle, and TAGE wins if they ever do. The select is made here, next to
  // the squash select, so that both override registers reach it through one
  // registered crossing.
  wire ov_valid = tage_ov_valid || ind_ov_valid;
  wire [PTR_W-1:0] ov_ptr = tage_ov_valid ? tage_ov_ptr : ind_ov_ptr;
  wire ov_taken = tage_ov_valid ? tage_ov_taken : ind_ov_taken;
  wire [`BR_VA_W-1:0] ov_target = tage_ov_valid ? tage_ov_target : ind_ov_target;

  // Stored fields
  wire [DEPTH*`BR_VA_W-1:0] start_flat;
  wire [DEPTH*`BR_REL_W-1:0] end_rel_flat;
  wire [DEPTH-1:0] br_valid_flat;
  wire [DEPTH*`BR_BRT_W-1:0] br_type_flat;
  wire [DEPTH-1:0] br_rvc_flat;
  wire [DEPTH-1:0] taken_flat;
  wire [DEPTH*`BR_VA_W-1:0] target_flat;
  wire [DEPTH-1:0] brk_flat;
  wire [DEPTH*`BR_NPC_META_W-1:0] meta_flat;
  wire [DEPTH*`BR_FAULT_W-1:0] fault_flat;
  wire [DEPTH-1:0] present_flat;
  wire [DEPTH*`BR_VA_W-1:0] uncovered_flat;
  wire [DEPTH-1:0] not_branch_flat;

  // Entry fields read by a queue index. The read arrays are padded to the
  // index range with copies of entry 0, so that no read leaves a value open. The override's
  // not-a-branch bit is picked one-hot instead, which keeps the read off its
  // path to the squash select. An override past the queue then picks no
  // entry, but ov_in_queue drops it.
  wire [`BR_VA_W-1:0] entry_start[0:SEL_SIZE-1];
  wire [`BR_REL_W-1:0] entry_end_rel[0:SEL_SIZE-1];
  wire entry_br_valid[0:SEL_SIZE-1];
  wire [`BR_BRT_W-1:0] entry_br_type[0:SEL_SIZE-1];
  wire entry_br_rvc[0:SEL_SIZE-1];
  wire [DEPTH-1:0] ov_hit;

  genvar entry;
  generate
    for (entry = 0; entry < SEL_SIZE; entry = entry + 1) begin : g_field
      localparam integer SOURCE = (entry < DEPTH) ? entry : 0;
      assign entry_start[entry] = start_flat[SOURCE*`BR_VA_W+:`BR_VA_W];
      assign entry_end_rel[entry] = end_rel_flat[SOURCE*`BR_REL_W+:`BR_REL_W];
      assign entry_br_valid[entry] = br_valid_flat[SOURCE];
      assign entry_br_type[entry] = br_type_flat[SOURCE*`BR_BRT_W+:`BR_BRT_W];
      assign entry_br_rvc[entry] = br_rvc_flat[SOURCE];
    end
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_ov_hit
      assign ov_hit[entry] = ov_ptr[SEL_W-1:0] == entry;
    end
  endgenerate

  // Commit request
  wire commit_req_valid;
  wire [IDX_W-1:0] commit_req_ftq;

  // Occupancy. The full flag and the liveness and wrap bit of every entry
  // are kept in flops, so the enqueue handshake and every squash source find
  // their answer with one select and stay off the commit pointer arithmetic.
  wire [PTR_W-1:0] count_pos = ptr_pos(tail_reg, commit_reg);
  wire [PTR_W-1:0] pd_pos = ptr_pos(pd_ptr_reg, commit_reg);
  reg full_reg;
  reg full_next;
  reg [DEPTH-1:0] live_reg;
  wire [DEPTH-1:0] live_next;
  reg [DEPTH-1:0] wrap_reg;
  wire [SEL_SIZE-1:0] live_read = {{(SEL_SIZE - DEPTH) {live_reg[0]}}, live_reg};
  wire [SEL_SIZE-1:0] wrap_read = {{(SEL_SIZE - DEPTH) {wrap_reg[0]}}, wrap_reg};
  wire full = full_reg;
  wire tail_open = !full_reg;

  function entry_live;
    input [PTR_W-1:0] p;
    input [SEL_SIZE-1:0] live;
    input [SEL_SIZE-1:0] wrap;
    reg [SEL_W-1:0] sel;
    begin
      sel = p[SEL_W-1:0];
      entry_live = (p[IDX_W-1:0] < DEPTH_IDX) && live[sel] && (wrap[sel] == p[WRAP]);
    end
  endfunction

  // Back-end redirect: find the live entry with the named index
  wire redirect_valid = s_redirect_valid && !rst;
  wire [SEL_W-1:0] redirect_sel = s_redirect_ftq[SEL_W-1:0];
  wire [PTR_W-1:0] redirect_ptr = {wrap_read[redirect_sel], s_redirect_ftq};
  wire [PTR_W-1:0] redirect_pos = ptr_pos(redirect_ptr, commit_reg);
  wire redirect_live = (s_redirect_ftq < DEPTH_IDX) && live_read[redirect_sel];
  wire redirect_window_hi = ({1'b0, redirect_sel} < DEPTH_SEL) &&
      entry_start[redirect_sel][`BR_OFF_W];
  wire [`BR_OFF_W-1:0] redirect_window_base = {redirect_window_hi, {(`BR_OFF_W - 1) {1'b0}}};
  wire [`BR_REL_W-1:0] redirect_rel;

  // A redirect that names no live entry (the queue is empty after reset)
  // still restarts the predictor, and then cuts the whole queue.
  assign redirect_rel = redirect_live ? {1'b0, s_redirect_offset - redirect_window_base} :
      {1'b0, s_redirect_offset};

  // Registered predecode correction. pd_valid_reg is set only when its
  // block stays live (a squash or a commit in the load cycle would remove
  // it), so the squash select takes it straight from the flop.
  wire pd_live = pd_valid_reg && !rst;

  // Override from P3. It is dropped for a block whose end was found not to
  // be a branch, or whose correction waits in the register, so that P3 never
  // makes that end taken again.
  wire [PTR_W-1:0] ov_pos = ptr_pos(ov_ptr, commit_reg);
  wire [SEL_W-1:0] ov_sel = ov_ptr[SEL_W-1:0];
  wire ov_hit_live = |(live_reg & ~(wrap_reg ^ {DEPTH{ov_ptr[WRAP]}}) & ~not_branch_flat & ov_hit);
  wire ov_in_queue = ov_valid && !rst && (ov_ptr[IDX_W-1:0] < DEPTH_IDX) && ov_hit_live;
  wire ov_live = ov_in_queue && !(pd_live && (ov_ptr == pd_ptr_reg));
  wire [`BR_REL_W-1:0] ov_end_rel = entry_end_rel[ov_sel];

  // An override keeps the block's last halfword, taken or not, so the block
  // keeps its end. The predicted branch may be stale, and an instruction of
  // this code may start on its second halfword.
  wire [`BR_REL_W-1:0] ov_rel = ov_end_rel - 6'd1;

  // Squash select by age. A back-end redirect is the oldest request: it
  // names a block that has passed P3, so it is older than any override, and
  // the decoder and U3 hold back everything younger than an instruction they
  // correct, so it is never younger than the registered correction. It takes
  // the bus without a compare, which keeps the port off a deeper select. The
  // override and the correction are compared by block.
  wire redirect_wins = redirect_valid;
  wire ov_wins = !redirect_wins && ov_live && (!pd_live || ptr_before(ov_ptr, pd_ptr_reg));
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
  // Cut point of each source, so that the walkers compare against all three
  // while the select is still settling
  wire [PTR_W-1:0] redirect_keep = redirect_live ? redirect_pos + 1'b1 : {PTR_W{1'b0}};
  wire [PTR_W-1:0] ov_keep = ov_pos + 1'b1;
  wire [PTR_W-1:0] pd_keep = pd_pos + 1'b1;
  wire [PTR_W-1:0] redirect_tail = redirect_live ? ptr_inc(redirect_ptr) : commit_reg;

  assign squash_tail = redirect_wins ? redirect_tail : (ov_wins ? ptr_inc(ov_ptr) :
      ptr_inc(pd_ptr_reg));

  // A pointer at position at lies past the squash point
  function past_squash;
    input [PTR_W-1:0] at;
    input by_redirect;
    input [PTR_W-1:0] redirect_at;
    input by_ov;
    input [PTR_W-1:0] ov_at;
    input by_pd;
    input [PTR_W-1:0] pd_at;
    begin
      past_squash = (by_redirect && (at > redirect_at)) || (by_ov && (at > ov_at)) ||
          (by_pd && (at > pd_at));
    end
  endfunction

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

  // No instruction of a block starts past its second window. A correction
  // that names one in the extra window (behind a stale end there) ends the
  // block at the second window's end instead, and that instruction starts
  // the next block. The squash then removes it from the decoder too.
  wire pd_in_extra = pd_rel[`BR_REL_W-1];
  wire [`BR_REL_W-1:0] pd_rel_in = pd_in_extra ? 6'd31 : pd_rel;
  wire [`BR_REL_W-1:0] pd_end_rel_in = pd_in_extra ? 6'd32 : pd_end_rel;
  wire [`BR_VA_W-1:0] pd_target_in = pd_in_extra ? {pd_target[`BR_VA_W-1:5], 5'b00000} : pd_target;

  wire pd_in_live = pd_valid && !rst && entry_live(pd_ptr, live_read, wrap_read);
  wire pd_in_cut = sq_valid && ((pd_in_pos >= keep_count) ||
      ((pd_in_pos == squash_pos) && !ov_wins && (sq_rel <= pd_rel_in)));

  // A registered correction older than a redirect of the same cycle would be
  // a back-end fault (the checker flags it). It is then kept and squashes in
  // the next cycle, so the older squash still takes effect.
  wire pd_before_redirect = redirect_wins && redirect_live && pd_live &&
      ((pd_pos < redirect_pos) || ((pd_pos == redirect_pos) && (pd_rel_reg < redirect_rel)));
  wire pd_in_first = !pd_before_redirect || (pd_in_pos < pd_pos) ||
      ((pd_in_pos == pd_pos) && (pd_rel_in < pd_rel_reg));
  wire pd_load = pd_in_live && !pd_in_cut && pd_in_first;

  // The fields load on the port's valid alone, so the decoder's late
  // correction reaches them through one gate. A correction that is not
  // taken leaves pd_valid_reg clear, except when the held one stays for a
  // redirect, and then only pd_load may replace it.
  wire pd_write = pd_before_redirect ? pd_load : pd_valid;

  always @(posedge clk) begin
    if (pd_write) begin
      pd_ptr_reg <= pd_ptr;
      pd_rel_reg <= pd_rel_in;
      pd_end_rel_reg <= pd_end_rel_in;
      pd_target_reg <= pd_target_in;
    end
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
  wire rewrite_br_valid = front_ov ? entry_br_valid[ov_sel] :
      (resolved_keep && (s_redirect_type != `BR_BRT_NONE));
  wire [`BR_BRT_W-1:0] rewrite_br_type = front_ov ? entry_br_type[ov_sel] :
      (resolved_keep ? s_redirect_type : `BR_BRT_NONE);
  wire rewrite_br_rvc = front_ov ? entry_br_rvc[ov_sel] :
      (resolved_keep && s_redirect_rvc);
  wire rewrite_taken = front_ov ? ov_taken : (resolved_keep && s_redirect_taken);
  wire rewrite_brk = redirect_wins || front_ov;

  assign sq_brtype = (sq_keep && rewrite_br_valid) ? rewrite_br_type : `BR_BRT_NONE;
  assign sq_taken  = rewrite_taken;

  // Return address of the instruction at the squash point, for the return
  // stack. It is read from the rewritten entry in the cycle after the squash,
  // which keeps the redirect inputs off the window add. A back-end redirect
  // of a fused auipc and jalr names the auipc. When the pair was delivered
  // its mark gives the jalr's length. Otherwise, when the entry predicted a
  // branch that starts right where the resolved instruction ends, we take
  // the end of that branch. The start window is captured in the squash cycle
  // (a squash never rewrites it) to keep the entry select off the carry.
  wire redirect_pair;
  wire redirect_brvc;
  reg [SEL_W-1:0] ret_sel_reg;
  reg ret_pair_reg;
  reg ret_marked_reg;
  reg ret_marked_rvc_reg;
  reg ret_old_br_reg;
  reg ret_old_rvc_reg;
  reg [`BR_REL_W-1:0] ret_old_end_reg;
  reg [`BR_WADDR_W-1:0] ret_start_win_reg;

  wire [SEL_W-1:0] squash_sel = squash_ptr[SEL_W-1:0];

  always @(posedge clk) begin
    ret_sel_reg <= squash_sel;
    ret_pair_reg <= resolved_keep && !s_redirect_rvc;
    ret_marked_reg <= resolved_keep && !s_redirect_rvc && redirect_pair;
    ret_marked_rvc_reg <= redirect_brvc;
    ret_old_br_reg <= entry_br_valid[squash_sel];
    ret_old_rvc_reg <= entry_br_rvc[squash_sel];
    ret_old_end_reg <= entry_end_rel[squash_sel];
    ret_start_win_reg <= entry_start[squash_sel][5+:`BR_WADDR_W];
  end

  wire [`BR_REL_W-1:0] ret_new_end = entry_end_rel[ret_sel_reg];
  wire [`BR_REL_W-1:0] ret_old_start = ret_old_end_reg - (ret_old_rvc_reg ? 6'd1 : 6'd2);
  wire ret_fused = ret_pair_reg && ret_old_br_reg && (ret_old_start == ret_new_end);
  reg [`BR_REL_W-1:0] ret_end;

  always @(*) begin
    if (ret_marked_reg) ret_end = ret_new_end + (ret_marked_rvc_reg ? 6'd1 : 6'd2);
    else if (ret_fused) ret_end = ret_old_end_reg;
    else ret_end = ret_new_end;
  end

  // Window add split at bit 2, so only the select waits for ret_end
  wire [2:0] ret_low_sum = {1'b0, ret_start_win_reg[1:0]} + {1'b0, ret_end[5:4]};
  wire [`BR_WADDR_W-3:0] ret_high = ret_start_win_reg[`BR_WADDR_W-1:2];
  wire [`BR_WADDR_W-3:0] ret_high_next = ret_high + 1'b1;
  wire [`BR_WADDR_W-3:0] ret_high_end = ret_low_sum[2] ? ret_high_next : ret_high;
  wire [`BR_WADDR_W-1:0] ret_end_win = {ret_high_end, ret_low_sum[1:0]};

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
  wire enq_fire = enq_valid && enq_ready && !rst && !sq_valid;
  wire [IDX_W-1:0] tail_idx = tail_reg[IDX_W-1:0];

  // enq_ready and fetch_valid carry no reset gate, which would give the
  // reset port a path into the predictor and the selector that cannot meet
  // its budget. The enqueue above keeps the reset, so nothing is taken in
  // reset, and the consumers ignore both outputs while the reset is high.
  assign enq_ready = !full;

  // Emptied blocks. A block from which the back end holds no micro-op never
  // commits: a redirect without keep removed its first taken micro-op, or a
  // younger block had a micro-op taken while it had none, and delivery is in
  // order. Once such a block is the oldest and every walker has passed it, we
  // retire it here without a training record. Otherwise a trap handler whose
  // first instruction faults would leave one such block per trap and fill
  // the queue. The retirement waits for a quiet cycle (no squash, late miss
  // or prefetch rewind), so no walker or correction can name the block as it
  // goes.
  reg [DEPTH-1:0] empty_reg;
  wire [SEL_SIZE-1:0] empty_read = {{(SEL_SIZE - DEPTH) {empty_reg[0]}}, empty_reg};
  wire [DEPTH-1:0] empty_next;
  wire redirect_older_taken;
  wire [DEPTH-1:0] taken_seen;
  wire [DEPTH-1:0] taken_hit;
  wire taken_last_valid;
  wire [IDX_W-1:0] taken_last_idx;
  wire redirect_empties = !s_redirect_keep && !redirect_older_taken;
  wire [SEL_W-1:0] taken_last_sel = taken_last_idx[SEL_W-1:0];
  wire [PTR_W-1:0] taken_last_ptr = {wrap_read[taken_last_sel], taken_last_idx};
  wire taken_last_live = taken_last_valid && (taken_last_idx < DEPTH_IDX) &&
      live_read[taken_last_sel];
  wire [SEL_W-1:0] head_sel = commit_reg[SEL_W-1:0];
  wire head_empty = live_read[head_sel] && empty_read[head_sel];
  wire head_passed = (fetch_reg != commit_reg) && (probe_reg != commit_reg) &&
      (prefetch_reg != commit_reg);
  wire head_drop = head_empty && head_passed && !sq_valid && !lm_valid && !prefetch_rewind &&
      !rst;

  // Commit of a live entry, which also releases the older entries that
  // never commit because all their micro-ops were squashed
  wire [PTR_W-1:0] commit_named_ptr = idx_to_ptr(commit_req_ftq, commit_reg);
  wire [PTR_W-1:0] commit_named_pos = ptr_pos(commit_named_ptr, commit_reg);
  wire [PTR_W-1:0] live_count = sq_valid ? keep_count : count_pos;
  wire commit_fire = commit_req_valid && !rst && (commit_req_ftq < DEPTH_IDX) &&
      (commit_named_pos < live_count);
  reg [PTR_W-1:0] commit_next_pos;

  always @(*) begin
    if (commit_fire) begin
      commit_next = ptr_inc(commit_named_ptr);
      commit_next_pos = commit_named_pos + 1'b1;
    end else if (head_drop) begin
      commit_next = ptr_inc(commit_reg);
      commit_next_pos = {{(PTR_W - 1) {1'b0}}, 1'b1};
    end else begin
      commit_next = commit_reg;
      commit_next_pos = {PTR_W{1'b0}};
    end
  end

  always @(*) begin
    if (sq_valid) tail_next = squash_tail;
    else if (enq_fire) tail_next = ptr_inc(tail_reg);
    else tail_next = tail_reg;
  end

  // Next full flag and liveness, worked out for both enqueue outcomes
  wire [PTR_W-1:0] tail_if_hold = sq_valid ? squash_tail : tail_reg;
  wire [PTR_W-1:0] tail_if_enq = ptr_inc(tail_reg);
  wire full_if_hold = (tail_if_hold[IDX_W-1:0] == commit_next[IDX_W-1:0]) &&
      (tail_if_hold[WRAP] != commit_next[WRAP]);
  wire full_if_enq = (tail_if_enq[IDX_W-1:0] == commit_next[IDX_W-1:0]) &&
      (tail_if_enq[WRAP] != commit_next[WRAP]);

  always @(*) begin
    full_next = enq_fire ? full_if_enq : full_if_hold;
  end

  // Occupancy for the checkers, from a flop so that the port has no logic
  // after its register
  reg [IDX_W-1:0] count_reg;
  wire [PTR_W-1:0] count_next = ptr_pos(tail_next, commit_next);
  wire unused_count_wrap = count_next[WRAP];

  // Room for the predictor one cycle ahead. enq_room is high while the
  // queue holds at most DEPTH-2 blocks, so a block that P0 reads now finds
  // the queue open in P1 even if one is enqueued in between. We compare the
  // next tail with the pointer just behind the next commit pointer, which
  // keeps the add off the late enqueue and squash selects.
  reg room_reg;
  wire [PTR_W-1:0] commit_last_next = commit_fire ? commit_named_ptr :
      (head_drop ? commit_reg : ptr_dec(commit_reg));
  wire last_if_hold = (tail_if_hold[IDX_W-1:0] == commit_last_next[IDX_W-1:0]) &&
      (tail_if_hold[WRAP] != commit_last_next[WRAP]);
  wire last_if_enq = (tail_if_enq[IDX_W-1:0] == commit_last_next[IDX_W-1:0]) &&
      (tail_if_enq[WRAP] != commit_last_next[WRAP]);
  wire room_next = enq_fire ? !(full_if_enq || last_if_enq) : !(full_if_hold || last_if_hold);

  assign enq_room = room_reg;

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_live
      localparam [IDX_W-1:0] ENTRY_IDX = entry;
      localparam [SEL_W-1:0] ENTRY_SEL = entry;
      wire [PTR_W-1:0] entry_ptr = {wrap_reg[entry], ENTRY_IDX};
      wire cut = sq_valid && (!squash_live || ptr_before(squash_ptr, entry_ptr));
      wire freed = (commit_fire && !ptr_before(commit_named_ptr, entry_ptr)) ||
          (head_drop && (head_sel == ENTRY_SEL));
      wire written = enq_fire && (tail_idx == ENTRY_IDX);
      assign live_next[entry] = written || (live_reg[entry] && !cut && !freed);

      // The tail entry is written in every cycle it is free, so its empty
      // bit clears with it. A back-end squash decides the bit of its block,
      // and a front-end squash leaves it, because it never removes a taken
      // micro-op.
      wire passed_over = taken_last_live && live_reg[entry] && !taken_seen[entry] &&
          !taken_hit[entry] && ptr_before(entry_ptr, taken_last_ptr);
      assign empty_next[entry] = (squash_live && redirect_wins && (squash_sel == ENTRY_SEL)) ?
          redirect_empties : (!(tail_open && (tail_idx == ENTRY_IDX)) &&
          (empty_reg[entry] || passed_over));
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {IDX_W{1'b0}};
      full_reg <= 1'b0;
      room_reg <= 1'b1;
      live_reg <= {DEPTH{1'b0}};
      empty_reg <= {DEPTH{1'b0}};
    end else begin
      count_reg <= count_next[IDX_W-1:0];
      full_reg <= full_next;
      room_reg <= room_next;
      live_reg <= live_next;
      empty_reg <= empty_next;
    end
  end

  // The wrap bit goes in with the tail entry, in every cycle it is free
  integer wrap_index;

  always @(posedge clk) begin
    for (wrap_index = 0; wrap_index < DEPTH; wrap_index = wrap_index + 1) begin
      if (tail_open && (tail_idx == wrap_index[IDX_W-1:0])) wrap_reg[wrap_index] <= tail_reg[WRAP];
    end
  end

  // Consumer pointers. Each steps over a stored block, or over the block
  // written in this cycle when it sits at the tail, then is cut back to
  // the squash point and pulled up to the commit pointer. The enqueue and
  // the advance requests come late, so every pointer is worked out for a
  // step and for a hold, and they drive only the last select.
  wire [PTR_W-1:0] fetch_pos = ptr_pos(fetch_reg, commit_reg);
  wire [PTR_W-1:0] probe_pos = ptr_pos(probe_reg, commit_reg);
  wire [PTR_W-1:0] prefetch_pos = ptr_pos(prefetch_reg, commit_reg);
  wire fetch_at_tail = fetch_reg == tail_reg;
  wire probe_at_tail = probe_reg == tail_reg;
  wire prefetch_at_tail = prefetch_reg == tail_reg;
  // A squash gives a pointer at the tail the same place whether it steps or
  // not, so the steps leave the squash out of the enqueue
  wire enq_offered = enq_valid && tail_open;
  wire probe_adv = pr_valid && (pr_ptr == probe_reg);
  wire prefetch_adv = prefetch_ready && ((prefetch_reg != probe_reg) || probe_adv);
  wire probe_step = probe_adv && (!probe_at_tail || enq_offered);
  wire prefetch_step = prefetch_adv && (!prefetch_at_tail || enq_offered);
  wire [PTR_W-1:0] lm_pos = ptr_pos(lm_ptr, commit_reg);
  wire lm_live = lm_valid && !rst && entry_live(lm_ptr, live_read, wrap_read);
  wire fetch_rewind = lm_live && (lm_pos <= fetch_pos);

  // A pointer at position at lies past the squash point after a step
  function past_squash_stepped;
    input [PTR_W-1:0] at;
    input by_redirect;
    input [PTR_W-1:0] redirect_at;
    input by_ov;
    input [PTR_W-1:0] ov_at;
    input by_pd;
    input [PTR_W-1:0] pd_at;
    begin
      past_squash_stepped = (by_redirect && (at >= redirect_at)) || (by_ov && (at >= ov_at)) ||
          (by_pd && (at >= pd_at));
    end
  endfunction

  // Cut and pull-up of each walker for a hold and for a step, written out
  // apart so that the step stays the last select
  wire fetch_cut_if_hold = past_squash(
      fetch_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep
  );
  wire fetch_cut_if_step = past_squash_stepped(
      fetch_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep
  );
  wire lm_cut = past_squash(lm_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep);
  wire probe_cut_if_hold = past_squash(
      probe_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep
  );
  wire probe_cut_if_step = past_squash_stepped(
      probe_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep
  );
  wire probe_up_if_hold = commit_fire && (probe_pos <= commit_named_pos);
  wire probe_up_if_step = commit_fire && (probe_pos < commit_named_pos);

  // Fetch pointer. It is never pulled up to the commit pointer, because a
  // commit names a block that fetch has passed or leaves in the same cycle.
  // The latter happens when a back-end redirect named the block at the
  // fetch pointer: br_sel then steps over the rest of it in the next cycle,
  // which is the earliest cycle in which the commit can reach us.
  wire [PTR_W-1:0] fetch_rewound = lm_cut ? squash_tail : lm_ptr;
  wire [PTR_W-1:0] fetch_next_if_step = fetch_rewind ? fetch_rewound :
      (fetch_cut_if_step ? squash_tail : ptr_inc(fetch_reg));
  wire [PTR_W-1:0] fetch_next_if_hold = fetch_rewind ? fetch_rewound :
      (fetch_cut_if_hold ? squash_tail : fetch_reg);

  // Probe pointer
  reg [PTR_W-1:0] probe_next_if_step;
  reg [PTR_W-1:0] probe_next_if_hold;

  always @(*) begin
    if (probe_cut_if_step) probe_next_if_step = squash_tail;
    else if (probe_up_if_step) probe_next_if_step = commit_next;
    else probe_next_if_step = ptr_inc(probe_reg);
    if (probe_cut_if_hold) probe_next_if_hold = squash_tail;
    else if (probe_up_if_hold) probe_next_if_hold = commit_next;
    else probe_next_if_hold = probe_reg;
  end

  // br_pfe moves the prefetch pointer back to a late-miss block it has
  // passed
  wire [PTR_W-1:0] rewind_pos = ptr_pos(prefetch_rewind_ptr, commit_reg);
  wire rewind_ok = prefetch_rewind && !rst && (prefetch_rewind_ptr[IDX_W-1:0] < DEPTH_IDX) &&
      (rewind_pos < count_pos);
  wire rewind_if_hold = rewind_ok && (rewind_pos < prefetch_pos);
  wire rewind_if_step = rewind_ok && (rewind_pos <= prefetch_pos);
  wire rewind_cut = past_squash(
      rewind_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep
  );
  wire rewind_up = commit_fire && (rewind_pos <= commit_named_pos);
  wire prefetch_cut_if_hold = past_squash(
      prefetch_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep
  );
  wire prefetch_cut_if_step = past_squash_stepped(
      prefetch_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep
  );
  wire prefetch_up_if_hold = commit_fire && (prefetch_pos <= commit_named_pos);
  wire prefetch_up_if_step = commit_fire && (prefetch_pos < commit_named_pos);
  reg [PTR_W-1:0] prefetch_rewound;
  reg [PTR_W-1:0] prefetch_next_if_step;
  reg [PTR_W-1:0] prefetch_next_if_hold;

  always @(*) begin
    if (rewind_cut) prefetch_rewound = squash_tail;
    else if (rewind_up) prefetch_rewound = commit_next;
    else prefetch_rewound = prefetch_rewind_ptr;
    if (rewind_if_step) prefetch_next_if_step = prefetch_rewound;
    else if (prefetch_cut_if_step) prefetch_next_if_step = squash_tail;
    else if (prefetch_up_if_step) prefetch_next_if_step = commit_next;
    else prefetch_next_if_step = ptr_inc(prefetch_reg);
    if (rewind_if_hold) prefetch_next_if_hold = prefetch_rewound;
    else if (prefetch_cut_if_hold) prefetch_next_if_hold = squash_tail;
    else if (prefetch_up_if_hold) prefetch_next_if_hold = commit_next;
    else prefetch_next_if_hold = prefetch_reg;
  end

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

  // fetch_valid is a flop too, so both fetch outcomes are compared with
  // every tail outcome ahead of the late selects
  wire fetch_go = fetch_adv && (!fetch_at_tail || enq_offered);
  wire [PTR_W-1:0] tail_stepped = ptr_inc(tail_reg);
  wire [PTR_W-1:0] tail_cut = sq_valid ? squash_tail : tail_reg;
  wire step_apart_if_enq = fetch_next_if_step != tail_stepped;
  wire step_apart_if_hold = fetch_next_if_step != tail_cut;
  wire hold_apart_if_enq = fetch_next_if_hold != tail_stepped;
  wire hold_apart_if_hold = fetch_next_if_hold != tail_cut;
  reg fetch_valid_reg;
  reg fetch_valid_next;

  always @(*) begin
    if (fetch_go) fetch_valid_next = enq_fire ? step_apart_if_enq : step_apart_if_hold;
    else fetch_valid_next = enq_fire ? hold_apart_if_enq : hold_apart_if_hold;
  end

  always @(*) begin
    fetch_next = fetch_go ? fetch_next_if_step : fetch_next_if_hold;
    probe_next = probe_step ? probe_next_if_step : probe_next_if_hold;
    prefetch_next = prefetch_step ? prefetch_next_if_step : prefetch_next_if_hold;

    if (past_squash(
            final_stepped_pos, redirect_wins, redirect_keep, ov_wins, ov_keep, pd_wins, pd_keep
        ))
      final_next = squash_tail;
    else if (final_stepped_pos < commit_next_pos) final_next = commit_next;
    else final_next = final_stepped;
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
      pd_valid_reg <= 1'b0;
      fetch_valid_reg <= 1'b0;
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
      pd_valid_reg <= pd_valid_next;
      fetch_valid_reg <= fetch_valid_next;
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
  wire pr_live = pr_valid && !rst && entry_live(pr_ptr, live_read, wrap_read);

  // The tail entry is written with the P1 block in every cycle in which it
  // is free, whether or not the block is taken, so the enqueue handshake
  // stays off the entry enables. An entry past the tail is never read as a
  // queued block. The probe may report a block in its enqueue cycle.
  wire pr_at_tail = pr_valid && (pr_ptr == tail_reg);
  wire enq_present = pr_at_tail && pr_present;
  wire [`BR_VA_W-1:0] enq_uncovered = pr_at_tail ? pr_uncovered_pc : enq_start;

  // Read port moves. The word logic leaves the squash, the reset and the
  // enqueue handshake out wherever they make the word dead: after a reset
  // the pointers sit at the tail, a squash leaves a pointer past the squash
  // point at the new tail, and a pointer at the tail reads a word that is
  // used only once the block there is enqueued.
  wire word_pr = pr_valid && (pr_ptr[IDX_W-1:0] < DEPTH_IDX) && (pr_pos < count_pos);
  wire word_lm = lm_valid && (lm_ptr[IDX_W-1:0] < DEPTH_IDX) && (lm_pos < count_pos);
  wire word_rewind = word_lm && (lm_pos <= fetch_pos);
  wire [IDX_W-1:0] pull_idx = (commit_req_ftq == LAST_IDX) ? {IDX_W{1'b0}} : commit_req_ftq + 1'b1;

  // The pull-up ignores a squash in the same cycle: a commit names a block
  // that has passed P3, so a squash that cuts it also pulls every walker
  // past it back.
  wire commit_raw = commit_req_valid && (commit_req_ftq < DEPTH_IDX) &&
      (commit_named_pos < count_pos);
  wire probe_pull_if_hold = commit_raw && (probe_pos <= commit_named_pos);
  wire probe_pull_if_step = commit_raw && (probe_pos < commit_named_pos);
  // The correction stays only while its block does
  wire pd_in_stays = !(commit_raw && !ptr_before(commit_named_ptr, pd_ptr)) &&
      !(head_drop && (pd_ptr == commit_reg));
  wire pd_held_stays = !(commit_raw && !ptr_before(commit_named_ptr, pd_ptr_reg));

  always @(*) begin
    pd_valid_next = pd_load ? pd_in_stays : (pd_before_redirect && pd_held_stays);
  end

  wire [PTR_W-1:0] prefetch_at_if_hold = rewind_if_hold ? rewind_pos : prefetch_pos;
  wire [PTR_W-1:0] prefetch_at_if_step = rewind_if_step ? rewind_pos : prefetch_pos + 1'b1;
  wire prefetch_pull_if_hold = commit_raw && (prefetch_at_if_hold <= commit_named_pos);
  wire prefetch_pull_if_step = commit_raw && (prefetch_at_if_step <= commit_named_pos);

  br_ftq_store #(
      .DEPTH(DEPTH)
  ) u_store (
      .clk               (clk),
      .enq_write         (tail_open),
      .enq_idx           (tail_idx),
      .enq_start         (enq_start),
      .enq_end_rel       (enq_end_rel),
      .enq_br_valid      (enq_br_valid),
      .enq_br_type       (enq_br_type),
      .enq_br_rvc        (enq_br_rvc),
      .enq_taken         (enq_taken),
      .enq_target        (enq_target),
      .enq_meta          (enq_meta),
      .enq_fault         (fault_reg),
      .enq_present       (enq_present),
      .enq_uncovered     (enq_uncovered),
      .rewrite_write     (squash_live),
      .rewrite_idx       (squash_idx),
      .rewrite_end_rel   (rewrite_end_rel),
      .rewrite_br_valid  (rewrite_br_valid),
      .rewrite_br_type   (rewrite_br_type),
      .rewrite_br_rvc    (rewrite_br_rvc),
      .rewrite_taken     (rewrite_taken),
      .rewrite_target    (sq_target),
      .rewrite_brk       (rewrite_brk),
      .rewrite_not_branch(pd_wins),
      .probe_write       (pr_live),
      .probe_idx         (pr_ptr[IDX_W-1:0]),
      .probe_present     (pr_present),
      .probe_uncovered   (pr_uncovered_pc),
      .miss_write        (lm_live),
      .miss_idx          (lm_ptr[IDX_W-1:0]),
      .miss_pc           (lm_pc),
      .start_flat        (start_flat),
      .end_rel_flat      (end_rel_flat),
      .br_valid_flat     (br_valid_flat),
      .br_type_flat      (br_type_flat),
      .br_rvc_flat       (br_rvc_flat),
      .taken_flat        (taken_flat),
      .target_flat       (target_flat),
      .brk_flat          (brk_flat),
      .meta_flat         (meta_flat),
      .fault_flat        (fault_flat),
      .present_flat      (present_flat),
      .uncovered_flat    (uncovered_flat),
      .not_branch_flat   (not_branch_flat)
  );

  br_ftq_read #(
      .DEPTH(DEPTH)
  ) u_read (
      .clk                (clk),
      .start_flat         (start_flat),
      .end_rel_flat       (end_rel_flat),
      .br_valid_flat      (br_valid_flat),
      .br_type_flat       (br_type_flat),
      .br_rvc_flat        (br_rvc_flat),
      .taken_flat         (taken_flat),
      .target_flat        (target_flat),
      .brk_flat           (brk_flat),
      .fault_flat         (fault_flat),
      .present_flat       (present_flat),
      .uncovered_flat     (uncovered_flat),
      .tail_open          (tail_open),
      .tail_idx           (tail_idx),
      .enq_start          (enq_start),
      .enq_end_rel        (enq_end_rel),
      .enq_br_valid       (enq_br_valid),
      .enq_br_type        (enq_br_type),
      .enq_br_rvc         (enq_br_rvc),
      .enq_taken          (enq_taken),
      .enq_target         (enq_target),
      .enq_fault          (fault_reg),
      .enq_present        (enq_present),
      .enq_uncovered      (enq_uncovered),
      .redirect_wins      (redirect_wins),
      .redirect_live      (redirect_live),
      .redirect_idx       (s_redirect_ftq),
      .ov_wins            (ov_wins),
      .ov_idx             (ov_ptr[IDX_W-1:0]),
      .pd_live            (pd_live),
      .pd_idx             (pd_ptr_reg[IDX_W-1:0]),
      .rewrite_end_rel    (rewrite_end_rel),
      .rewrite_brk        (rewrite_brk),
      .rewrite_br_valid   (rewrite_br_valid),
      .rewrite_br_type    (rewrite_br_type),
      .rewrite_br_rvc     (rewrite_br_rvc),
      .rewrite_taken      (rewrite_taken),
      .rewrite_target     (sq_target),
      .pr_write           (word_pr),
      .pr_idx             (pr_ptr[IDX_W-1:0]),
      .pr_present         (pr_present),
      .pr_uncovered_pc    (pr_uncovered_pc),
      .lm_write           (word_lm),
      .lm_idx             (lm_ptr[IDX_W-1:0]),
      .lm_pc              (lm_pc),
      .pull_idx           (pull_idx),
      .fetch_idx          (fetch_reg[IDX_W-1:0]),
      .fetch_can_step     (!fetch_at_tail),
      .fetch_adv          (fetch_adv),
      .fetch_rewind       (word_rewind),
      .probe_idx          (probe_reg[IDX_W-1:0]),
      .probe_can_step     (!probe_at_tail),
      .probe_adv          (probe_adv),
      .probe_pull_if_hold (probe_pull_if_hold),
      .probe_pull_if_step (probe_pull_if_step),
      .prefetch_idx       (prefetch_reg[IDX_W-1:0]),
      .prefetch_can_step  (!prefetch_at_tail),
      .prefetch_adv       (prefetch_adv),
      .prefetch_rewind_if_hold(rewind_if_hold),
      .prefetch_rewind_if_step(rewind_if_step),
      .prefetch_rewind_idx(prefetch_rewind_ptr[IDX_W-1:0]),
      .prefetch_pull_if_hold(prefetch_pull_if_hold),
      .prefetch_pull_if_step(prefetch_pull_if_step),
      .fetch_start        (fetch_start),
      .fetch_end_rel      (fetch_end_rel),
      .fetch_brk          (fetch_brk),
      .fetch_br_valid     (fetch_br_valid),
      .fetch_br_type      (fetch_br_type),
      .fetch_br_rvc       (fetch_br_rvc),
      .fetch_taken        (fetch_taken),
      .fetch_target       (fetch_target),
      .fetch_fault        (fetch_fault),
      .fetch_present      (fetch_present),
      .fetch_uncovered    (fetch_uncovered),
      .probe_fault        (probe_fault),
      .probe_start        (probe_start),
      .probe_end_rel      (probe_end_rel),
      .probe_brk          (probe_brk),
      .probe_target       (probe_target),
      .probe_ahead_fault  (probe_ahead_fault),
      .probe_ahead_start  (probe_ahead_start),
      .probe_ahead_end_rel(probe_ahead_end_rel),
      .probe_ahead_brk    (probe_ahead_brk),
      .probe_ahead_target (probe_ahead_target),
      .prefetch_fault     (prefetch_fault),
      .prefetch_start     (prefetch_start),
      .prefetch_end_rel   (prefetch_end_rel),
      .prefetch_present   (prefetch_present),
      .prefetch_uncovered (prefetch_uncovered)
  );

  br_ftq_commit #(
      .DEPTH(DEPTH)
  ) u_commit (
      .clk              (clk),
      .rst              (rst),
      .s_commit_valid   (s_commit_valid),
      .s_commit_ftq     (s_commit_ftq),
      .s_commit_offset  (s_commit_offset),
      .s_commit_br_valid(s_commit_br_valid),
      .s_commit_type    (s_commit_type),
      .s_commit_rvc     (s_commit_rvc),
      .s_commit_taken   (s_commit_taken),
      .s_commit_target  (s_commit_target),
      .s_commit_mispred (s_commit_mispred),
      .commit_valid     (commit_req_valid),
      .commit_ftq       (commit_req_ftq),
      .commit_fire      (commit_fire),
      .commit_named_ptr (commit_named_ptr),
      .start_flat       (start_flat),
      .meta_flat        (meta_flat),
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
      .tr_ptr           (tr_ptr)
  );

  // Bit 5 of every entry start, for the fused call marks
  wire [DEPTH-1:0] start_half;

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_half
      assign start_half[entry] = start_flat[entry*`BR_VA_W+`BR_OFF_W];
    end
  endgenerate

  br_ftq_pair #(
      .DEPTH(DEPTH)
  ) u_pair (
      .clk                 (clk),
      .rst                 (rst),
      .uop_valid           (uop_valid),
      .uop_ready           (uop_ready),
      .uop_data            (uop_data),
      .uop_ftq             (uop_ftq),
      .uop_pc              (uop_pc),
      .start_half          (start_half),
      .enq_write           (tail_open),
      .enq_idx             (tail_idx),
      .sq_write            (squash_live),
      .sq_idx              (squash_idx),
      .sq_rel              (sq_rel),
      .sq_keep             (sq_keep),
      .redirect_idx        (s_redirect_ftq),
      .redirect_rel        (redirect_rel),
      .redirect_pair       (redirect_pair),
      .redirect_brvc       (redirect_brvc),
      .redirect_older_taken(redirect_older_taken),
      .taken_seen          (taken_seen),
      .taken_hit           (taken_hit),
      .taken_last_valid    (taken_last_valid),
      .taken_last_idx      (taken_last_idx)
  );

  // Outputs
  assign tail_ptr = tail_reg;
  assign commit_ptr = commit_reg;
  assign probe_ptr = probe_reg;
  assign prefetch_ptr = prefetch_reg;
  assign final_ptr = final_reg;
  assign count = count_reg;

  assign fetch_valid = fetch_valid_reg;
  assign fetch_ptr = fetch_reg;
  assign enq_fault = fault_reg;

endmodule
