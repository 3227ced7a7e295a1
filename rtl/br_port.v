// The back end's redirect, commit, privilege, satp and flush requests pass
// one register here before any unit sees them, and the flush handshake with
// the units runs from those registers. We also keep the few gates that join
// units at the top: the micro-op valid mask and ready hold around a
// redirect, the probe invalidate and the event counter increments.
`include "br_defs.vh"

module br_port (
    input wire clk,
    input wire rst,

    // Redirect and commit from the back end
    input wire                      s_redirect_valid,
    input wire [ `BR_FTQ_IDX_W-1:0] s_redirect_ftq,
    input wire [     `BR_OFF_W-1:0] s_redirect_offset,
    input wire                      s_redirect_keep,
    input wire [      `BR_XLEN-1:0] s_redirect_target,
    input wire [`BR_CAUSE_RD_W-1:0] s_redirect_cause,
    input wire                      s_redirect_taken,
    input wire [     `BR_BRT_W-1:0] s_redirect_type,
    input wire                      s_redirect_rvc,

    input wire                     s_commit_valid,
    input wire [`BR_FTQ_IDX_W-1:0] s_commit_ftq,
    input wire [    `BR_OFF_W-1:0] s_commit_offset,
    input wire                     s_commit_br_valid,
    input wire [    `BR_BRT_W-1:0] s_commit_type,
    input wire                     s_commit_rvc,
    input wire                     s_commit_taken,
    input wire [     `BR_VA_W-1:0] s_commit_target,
    input wire                     s_commit_mispred,
    input wire [              6:0] s_commit_stall,

    input wire [`BR_PRIV_W-1:0] priv,
    input wire [  `BR_XLEN-1:0] satp,

    // Registered requests for the units
    output wire                      redirect_valid,
    output wire [ `BR_FTQ_IDX_W-1:0] redirect_ftq,
    output wire [     `BR_OFF_W-1:0] redirect_offset,
    output wire                      redirect_keep,
    output wire [      `BR_XLEN-1:0] redirect_target,
    output wire [`BR_CAUSE_RD_W-1:0] redirect_cause,
    output wire                      redirect_taken,
    output wire [     `BR_BRT_W-1:0] redirect_type,
    output wire                      redirect_rvc,

    output wire                     commit_valid,
    output wire [`BR_FTQ_IDX_W-1:0] commit_ftq,
    output wire [    `BR_OFF_W-1:0] commit_offset,
    output wire                     commit_br_valid,
    output wire [    `BR_BRT_W-1:0] commit_type,
    output wire                     commit_rvc,
    output wire                     commit_taken,
    output wire [     `BR_VA_W-1:0] commit_target,
    output wire                     commit_mispred,
    output wire [              6:0] commit_stall,

    output wire [`BR_PRIV_W-1:0] unit_priv,
    output wire [  `BR_XLEN-1:0] unit_satp,

    // Micro-op handshake, for the pins and the units
    input  wire [`BR_LANES-1:0] sel_uop_valid,
    output wire [`BR_LANES-1:0] m_uop_valid,
    input  wire                 m_uop_ready,
    output wire [`BR_LANES-1:0] uop_valid,
    output wire                 uop_ready,
    input  wire                 iq_empty,

    // Flush request from the back end
    input  wire                   s_flush_valid,
    output wire                   s_flush_ready,
    input  wire [`BR_FLUSH_W-1:0] s_flush_kind,
    input  wire                   s_flush_va_valid,
    input  wire [   `BR_VA_W-1:0] s_flush_va,
    input  wire                   s_flush_asid_valid,
    input  wire [ `BR_ASID_W-1:0] s_flush_asid,

    // Flush of the units
    output wire                  fetch_hold,
    output wire                  fencei_valid,
    input  wire                  fencei_ready,
    output wire                  sfence_valid,
    input  wire                  sfence_ready,
    output wire                  sfence_va_valid,
    output wire [  `BR_VA_W-1:0] sfence_va,
    output wire                  sfence_asid_valid,
    output wire [`BR_ASID_W-1:0] sfence_asid,
    output wire                  satp_flush_valid,
    input  wire                  satp_flush_ready,
    output wire                  flush_raise,
    output wire                  flush_open,
    output wire                  flush_all,

    // Probe invalidate
    input  wire s_probe_valid,
    input  wire probe_ready,
    output wire inv_valid,

    // Event counter increments
    input  wire                   sq_valid,
    input  wire [`BR_SQSRC_W-1:0] sq_src,
    input  wire [            3:0] cnt_uops_uoc,
    input  wire [            3:0] cnt_uops_dec,
    input  wire                   cnt_early_wake,
    input  wire                   cnt_empty,
    input  wire                   cnt_uoc_lookups,
    input  wire                   cnt_uoc_hits,
    input  wire [            3:0] cnt_uoc_fill_lines,
    input  wire [            1:0] cnt_uoc_fill_full,
    input  wire [            1:0] cnt_uoc_fill_flushed,
    output wire [`BR_CNT_NUM*4-1:0] cnt_add
);

  // Registered back-end requests
  reg                      redirect_valid_reg;
  reg [ `BR_FTQ_IDX_W-1:0] redirect_ftq_reg;
  reg [     `BR_OFF_W-1:0] redirect_offset_reg;
  reg                      redirect_keep_reg;
  reg [      `BR_XLEN-1:0] redirect_target_reg;
  reg [`BR_CAUSE_RD_W-1:0] redirect_cause_reg;
  reg                      redirect_taken_reg;
  reg [     `BR_BRT_W-1:0] redirect_type_reg;
  reg                      redirect_rvc_reg;
  reg                      commit_valid_reg;
  reg [ `BR_FTQ_IDX_W-1:0] commit_ftq_reg;
  reg [     `BR_OFF_W-1:0] commit_offset_reg;
  reg                      commit_br_valid_reg;
  reg [     `BR_BRT_W-1:0] commit_type_reg;
  reg                      commit_rvc_reg;
  reg                      commit_taken_reg;
  reg [      `BR_VA_W-1:0] commit_target_reg;
  reg                      commit_mispred_reg;
  reg [               6:0] commit_stall_reg;
  reg [    `BR_PRIV_W-1:0] priv_reg;
  reg [      `BR_XLEN-1:0] satp_reg;

  // Registered flush request
  reg                      flush_req_reg;
  reg                      flush_req_next;
  reg                      flush_done_reg;
  reg [   `BR_FLUSH_W-1:0] flush_kind_reg;
  reg                      flush_va_valid_reg;
  reg [      `BR_VA_W-1:0] flush_va_reg;
  reg                      flush_asid_valid_reg;
  reg [    `BR_ASID_W-1:0] flush_asid_reg;
  wire                     flush_unit_done;
  wire                     uop_hold;

  // Redirect and commit ports
  always @(posedge clk) begin
    if (rst) begin
      redirect_valid_reg <= 1'b0;
      commit_valid_reg   <= 1'b0;
    end else begin
      redirect_valid_reg <= s_redirect_valid;
      commit_valid_reg   <= s_commit_valid;
    end
  end

  always @(posedge clk) begin
    redirect_ftq_reg    <= s_redirect_ftq;
    redirect_offset_reg <= s_redirect_offset;
    redirect_keep_reg   <= s_redirect_keep;
    redirect_target_reg <= s_redirect_target;
    redirect_cause_reg  <= s_redirect_cause;
    redirect_taken_reg  <= s_redirect_taken;
    redirect_type_reg   <= s_redirect_type;
    redirect_rvc_reg    <= s_redirect_rvc;
    commit_ftq_reg      <= s_commit_ftq;
    commit_offset_reg   <= s_commit_offset;
    commit_br_valid_reg <= s_commit_br_valid;
    commit_type_reg     <= s_commit_type;
    commit_rvc_reg      <= s_commit_rvc;
    commit_taken_reg    <= s_commit_taken;
    commit_target_reg   <= s_commit_target;
    commit_mispred_reg  <= s_commit_mispred;
    commit_stall_reg    <= s_commit_stall;
  end

  // Privilege and satp change together with a redirect, so they are delayed
  // with it. Otherwise the wrong path would run a cycle under the new mode.
  always @(posedge clk) begin
    priv_reg <= priv;
    satp_reg <= satp;
  end

  assign redirect_valid  = redirect_valid_reg;
  assign redirect_ftq    = redirect_ftq_reg;
  assign redirect_offset = redirect_offset_reg;
  assign redirect_keep   = redirect_keep_reg;
  assign redirect_target = redirect_target_reg;
  assign redirect_cause  = redirect_cause_reg;
  assign redirect_taken  = redirect_taken_reg;
  assign redirect_type   = redirect_type_reg;
  assign redirect_rvc    = redirect_rvc_reg;
  assign commit_valid    = commit_valid_reg;
  assign commit_ftq      = commit_ftq_reg;
  assign commit_offset   = commit_offset_reg;
  assign commit_br_valid = commit_br_valid_reg;
  assign commit_type     = commit_type_reg;
  assign commit_rvc      = commit_rvc_reg;
  assign commit_taken    = commit_taken_reg;
  assign commit_target   = commit_target_reg;
  assign commit_mispred  = commit_mispred_reg;
  assign commit_stall    = commit_stall_reg;
  assign unit_priv       = priv_reg;
  assign unit_satp       = satp_reg;

  // Micro-op output. The queue's output register still holds the squashed
  // path until the registered redirect empties it, so lanes are masked in
  // both cycles, and the beat is not taken then. The mask and the reset are
  // the only logic between the output register and m_uop_valid.
  assign uop_hold    = s_redirect_valid || redirect_valid_reg;
  assign m_uop_valid = sel_uop_valid & {`BR_LANES{!(uop_hold || rst)}};
  assign uop_valid   = m_uop_valid;
  assign uop_ready   = m_uop_ready && !uop_hold;

  // Flush port. The request reaches the units from registers in the cycle
  // after it is raised, so it never completes before the redirect that came
  // with it is applied. The units' done is registered too, and ready rises
  // in the cycle after it, at the earliest two cycles after the raise.
  // flush_req_reg also holds the predictor, a cycle ahead: it is high
  // exactly when the flush will still be waiting in the next cycle. The
  // first cycle of a flush needs no hold, because the redirect that comes
  // with it squashes P0 then.
  always @(*) begin
    flush_req_next = s_flush_valid && !s_flush_ready && !flush_unit_done;
  end

  always @(posedge clk) begin
    if (rst) begin
      flush_req_reg  <= 1'b0;
      flush_done_reg <= 1'b0;
    end else begin
      flush_req_reg  <= flush_req_next;
      flush_done_reg <= flush_unit_done;
    end
  end

  always @(posedge clk) begin
    flush_kind_reg       <= s_flush_kind;
    flush_va_valid_reg   <= s_flush_va_valid;
    flush_va_reg         <= s_flush_va;
    flush_asid_valid_reg <= s_flush_asid_valid;
    flush_asid_reg       <= s_flush_asid;
  end

  assign fencei_valid = flush_req_reg && (flush_kind_reg == `BR_FLUSH_FENCEI);
  assign sfence_valid = flush_req_reg && (flush_kind_reg == `BR_FLUSH_SFENCE);
  assign satp_flush_valid = flush_req_reg && (flush_kind_reg == `BR_FLUSH_SATP);
  assign flush_unit_done = (fencei_valid && fencei_ready) || (sfence_valid && sfence_ready) ||
      (satp_flush_valid && satp_flush_ready);
  assign s_flush_ready = flush_done_reg && s_flush_valid && !rst;
  assign flush_all = flush_done_reg;
  assign fetch_hold = flush_req_reg;

  assign sfence_va_valid   = flush_va_valid_reg;
  assign sfence_va         = flush_va_reg;
  assign sfence_asid_valid = flush_asid_valid_reg;
  assign sfence_asid       = flush_asid_reg;

  // The ITLB stops walks from the raise itself, because the L2 TLB walks
  // with the port's satp from that cycle on. This is the only use of the
  // flush port in its own cycle, and it reaches the walk start flops alone.
  assign flush_raise = s_flush_valid && (s_flush_kind != `BR_FLUSH_FENCEI);
  assign flush_open = (flush_req_reg || flush_done_reg) && (flush_kind_reg != `BR_FLUSH_FENCEI);

  assign inv_valid = s_probe_valid && probe_ready;

  // br_sel registers its empty-cycle event, so the masked cycles of a
  // redirect are registered here too and both halves of EMPTY_CYCLES count
  // the same cycle.
  reg hold_empty_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_empty_reg <= 1'b0;
    end else begin
      hold_empty_reg <= uop_hold && iq_empty;
    end
  end

  // Event counters
  assign cnt_add[`BR_CNT_UOPS_UOC*4+:4] = cnt_uops_uoc;
  assign cnt_add[`BR_CNT_UOPS_DEC*4+:4] = cnt_uops_dec;
  assign cnt_add[`BR_CNT_UOC_LOOKUPS*4+:4] = {3'd0, cnt_uoc_lookups};
  assign cnt_add[`BR_CNT_UOC_HITS*4+:4] = {3'd0, cnt_uoc_hits};
  assign cnt_add[`BR_CNT_EARLY_WAKES*4+:4] = {3'd0, cnt_early_wake};
  assign cnt_add[`BR_CNT_EMPTY_CYCLES*4+:4] = {3'd0, cnt_empty || hold_empty_reg};
  assign cnt_add[`BR_CNT_SQ_DIR*4+:4] = {3'd0, redirect_valid_reg && (redirect_cause_reg == `BR_RD_DIR)};
  assign cnt_add[`BR_CNT_SQ_TARGET*4+:4] = {3'd0, redirect_valid_reg && (redirect_cause_reg == `BR_RD_TARGET)};
  assign cnt_add[`BR_CNT_SQ_RET*4+:4] = {3'd0, redirect_valid_reg && (redirect_cause_reg == `BR_RD_RET)};
  assign cnt_add[`BR_CNT_SQ_MISFETCH*4+:4] = {3'd0, redirect_valid_reg && (redirect_cause_reg == `BR_RD_MISFETCH)};
  assign cnt_add[`BR_CNT_SQ_EXC*4+:4] = {3'd0, redirect_valid_reg && (redirect_cause_reg == `BR_RD_EXC)};
  assign cnt_add[`BR_CNT_SQ_XRET*4+:4] = {3'd0, redirect_valid_reg && (redirect_cause_reg == `BR_RD_XRET)};
  assign cnt_add[`BR_CNT_SQ_REPLAY*4+:4] = {3'd0, redirect_valid_reg && (redirect_cause_reg == `BR_RD_REPLAY)};
  assign cnt_add[`BR_CNT_SQ_OVERRIDE*4+:4] = {3'd0, sq_valid && (sq_src == `BR_SQSRC_OVERRIDE)};
  assign cnt_add[`BR_CNT_SQ_PREDECODE*4+:4] = {3'd0, sq_valid && (sq_src == `BR_SQSRC_PREDECODE)};
  assign cnt_add[`BR_CNT_CYCLES*4+:4] = 4'd0;
  assign cnt_add[`BR_CNT_UOC_FILL_LINES*4+:4] = cnt_uoc_fill_lines;
  assign cnt_add[`BR_CNT_UOC_FILL_FULL*4+:4] = {2'd0, cnt_uoc_fill_full};
  assign cnt_add[`BR_CNT_UOC_FILL_FLUSHED*4+:4] = {2'd0, cnt_uoc_fill_flushed};

endmodule
