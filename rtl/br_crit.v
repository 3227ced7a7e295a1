// Criticality of back-end resteers. After each back-end redirect we count
// the cycles in which nothing is delivered while the issue queue is empty,
// and keep the count in a record for the first block of the new path. When
// that block commits, the back-end stall it reports is added, and a resteer
// that starved both ends asks br_uoc to prioritize the lines at its target.
`include "br_defs.vh"

module br_crit (
    input wire clk,
    input wire rst,

    // Squash bus, back-end squashes only
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire                     sq_backend,

    input wire [`BR_CAUSE_RD_W-1:0] s_redirect_cause,
    input wire [     `BR_BRT_W-1:0] s_redirect_type,

    // Delivery and the back end
    input wire uop_valid,
    input wire iq_empty,

    // Commit, and the committed block's start one cycle later
    input wire                     s_commit_valid,
    input wire [`BR_FTQ_IDX_W-1:0] s_commit_ftq,
    input wire [              6:0] s_commit_stall,
    input wire [`BR_FTQ_PTR_W-1:0] commit_ptr,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `BR_VA_W-1:0] tr_start,
    /* verilator lint_on UNUSEDSIGNAL */

    // Registers
    input wire [6:0] crit_fe_thresh,
    input wire [7:0] crit_total_thresh,
    input wire [3:0] crit_windows,

    // Prioritization request
    output wire                              prio_valid,
    input  wire                              prio_ready,
    output wire [           `BR_WADDR_W-1:0] prio_win,
    output wire [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_windows,
    output wire [        `BR_UOC_COST_W-1:0] prio_cost
);

  `include "br_func.vh"

  localparam RECORDS = `BR_CRIT_RECORDS;
  localparam CNT_W = `BR_CRIT_CNT_W;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // Records in age order, head in slot 0, valid slots form a prefix. Only
  // the youngest can still be counting.
  reg [RECORDS-1:0] rec_valid_reg;
  reg [RECORDS-1:0] rec_valid_next;
  reg [RECORDS-1:0] rec_count_reg;
  reg [RECORDS-1:0] rec_count_next;
  reg [PTR_W-1:0] rec_ptr_reg[0:RECORDS-1];
  reg [PTR_W-1:0] rec_ptr_next[0:RECORDS-1];
  reg [CNT_W-1:0] rec_idle_reg[0:RECORDS-1];
  reg [CNT_W-1:0] rec_idle_next[0:RECORDS-1];

  // Back-end redirect: a return target is never prioritized
  wire redirect = sq_valid && sq_backend && !rst;
  wire to_return = (s_redirect_cause == `BR_RD_RET) || (s_redirect_type == `BR_BRT_RET);
  wire [PTR_W-1:0] first_ptr = br_ptr_inc(sq_ptr);

  // The squash comes a cycle after the redirect because of the port
  // register, so a new record counts its squash cycle as well.
  wire push_idle = iq_empty && !uop_valid;

  // Commit of the head record's block, or its release without a commit
  wire head_commits = s_commit_valid && rec_valid_reg[0] &&
      (s_commit_ftq == rec_ptr_reg[0][IDX_W-1:0]);
  wire head_stale = rec_valid_reg[0] && br_ptr_older(rec_ptr_reg[0], commit_ptr);
  wire pop = head_commits || head_stale;

  // Evaluation at commit, with the thresholds as they are now
  wire [CNT_W-1:0] head_idle = rec_idle_reg[0];
  wire [CNT_W:0] total = {1'b0, head_idle} + {1'b0, s_commit_stall};
  wire critical = head_commits && (head_idle >= crit_fe_thresh) && (total > crit_total_thresh);
  wire [CNT_W-1:0] cost = total[CNT_W] ? CNT_MAX : total[CNT_W-1:0];

  reg eval_reg;
  reg [CNT_W-1:0] eval_cost_reg;

  always @(posedge clk) begin
    if (rst) eval_reg <= 1'b0;
    else eval_reg <= critical;
  end

  always @(posedge clk) begin
    if (critical) eval_cost_reg <= cost;
  end

  // Record update: pop, drop or count, push
  integer slot;
  reg [RECORDS-1:0] kept;
  reg [RECORDS-1:0] push_here;

  always @(*) begin
    for (slot = 0; slot < RECORDS; slot = slot + 1) begin
      if (pop && (slot < RECORDS - 1)) begin
        rec_valid_next[slot] = rec_valid_reg[slot+1];
        rec_count_next[slot] = rec_count_reg[slot+1];
        rec_ptr_next[slot]   = rec_ptr_reg[slot+1];
        rec_idle_next[slot]  = rec_idle_reg[slot+1];
      end else begin
        rec_valid_next[slot] = rec_valid_reg[slot] && !(pop && (slot == RECORDS - 1));
        rec_count_next[slot] = rec_count_reg[slot] && !(pop && (slot == RECORDS - 1));
        rec_ptr_next[slot]   = rec_ptr_reg[slot];
        rec_idle_next[slot]  = rec_idle_reg[slot];
      end

      // A squash stops the older record before it counts this cycle, which
      // belongs to the new record.
      if (redirect) begin
        rec_count_next[slot] = 1'b0;
        if (br_ptr_older(sq_ptr, rec_ptr_next[slot])) rec_valid_next[slot] = 1'b0;
      end else if (rec_count_next[slot]) begin
        if (uop_valid) rec_count_next[slot] = 1'b0;
        else if (iq_empty && (rec_idle_next[slot] != CNT_MAX))
          rec_idle_next[slot] = rec_idle_next[slot] + 1'b1;
      end
    end

    // The new record goes into the first free slot, or replaces the
    // youngest when all are taken
    kept = rec_valid_next;
    if (&kept) push_here = {redirect && !to_return, {(RECORDS - 1) {1'b0}}};
    else push_here = {RECORDS{redirect && !to_return}} & ~kept & {kept[RECORDS-2:0], 1'b1};

    for (slot = 0; slot < RECORDS; slot = slot + 1) begin
      if (push_here[slot]) begin
        rec_valid_next[slot] = 1'b1;
        rec_count_next[slot] = !uop_valid;
        rec_ptr_next[slot]   = first_ptr;
        rec_idle_next[slot]  = {{(CNT_W - 1) {1'b0}}, push_idle};
      end
    end

    if (rst) begin
      rec_valid_next = {RECORDS{1'b0}};
      rec_count_next = {RECORDS{1'b0}};
    end
  end

  always @(posedge clk) begin
    rec_valid_reg <= rec_valid_next;
    rec_count_reg <= rec_count_next;
    for (slot = 0; slot < RECORDS; slot = slot + 1) begin
      rec_ptr_reg[slot]  <= rec_ptr_next[slot];
      rec_idle_reg[slot] <= rec_idle_next[slot];
    end
  end

  // Request register. A request that finds the previous one still waiting
  // is dropped.
  reg prio_valid_reg;
  reg [`BR_WADDR_W-1:0] prio_win_reg;
  reg [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_windows_reg;
  reg [`BR_UOC_COST_W-1:0] prio_cost_reg;
  wire prio_load = eval_reg && (!prio_valid_reg || prio_ready);

  always @(posedge clk) begin
    if (rst) prio_valid_reg <= 1'b0;
    else if (prio_load) prio_valid_reg <= 1'b1;
    else if (prio_ready) prio_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (prio_load) begin
      prio_win_reg <= tr_start[`BR_VA_W-1:5];
      prio_windows_reg <= crit_windows;
      prio_cost_reg <= eval_cost_reg;
    end
  end

  // No reset gate after the flop, which would put the reset port on a path
  // to br_uoc. The flop can still be high in the first reset cycle, when
  // br_uoc is in reset as well and ignores it.
  assign prio_valid = prio_valid_reg;
  assign prio_win = prio_win_reg;
  assign prio_windows = prio_windows_reg;
  assign prio_cost = prio_cost_reg;

endmodule
