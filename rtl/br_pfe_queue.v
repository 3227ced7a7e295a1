// Prefetch side of br_pfe. The prefetch pointer follows the probe pointer and
// turns the uncovered part of each block into at most two 64-byte lines,
// which enter a 16-line queue unless it holds them already. The queue head is
// translated on the ITLB prefetch port and the physical line waits in an
// issue register for the instruction cache, which filters it against its
// tags and MSHRs.
`include "br_defs.vh"

module br_pfe_queue (
    input wire clk,
    input wire rst,

    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire                     flush,

    // Block at the prefetch pointer
    input  wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input  wire [`BR_FTQ_PTR_W-1:0] prefetch_ptr,
    input  wire [  `BR_FAULT_W-1:0] prefetch_fault,
    // The block's window base is all we need of its start
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `BR_VA_W-1:0] prefetch_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `BR_REL_W-1:0] prefetch_end_rel,
    input  wire                     prefetch_present,
    input  wire [     `BR_VA_W-1:0] prefetch_uncovered,
    output wire                     prefetch_ready,
    output wire                     prefetch_rewind,
    output wire [`BR_FTQ_PTR_W-1:0] prefetch_rewind_ptr,

    input wire                     lm_valid,
    input wire [`BR_FTQ_PTR_W-1:0] lm_ptr,

    // Probe result register
    input wire                     pr_valid,
    input wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input wire                     pr_present,
    input wire                     pr_faults,
    input wire [     `BR_VA_W-1:0] pr_uncovered_pc,

    // ITLB prefetch lookup
    output wire                   pl_valid,
    output wire [  `BR_VPN_W-1:0] pl_vpn,
    input  wire                   pl_hit,
    input  wire [  `BR_PPN_W-1:0] pl_ppn,
    input  wire [`BR_FAULT_W-1:0] pl_fault,

    // Instruction cache prefetch port
    output wire                   pf_req_valid,
    input  wire                   pf_req_ready,
    output wire [`BR_LADDR_W-1:0] pf_req_pa
);

  `include "br_func.vh"

  localparam VA_W = `BR_VA_W;
  localparam LINE_W = `BR_VA_W - 6;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam DEPTH = `BR_PFQ_DEPTH;

  // Late miss: when the prefetch pointer has reached the missing block, the
  // queue is flushed and the pointer goes back to that block. The decision
  // is registered and acts a cycle later, so the rewind leaves this unit
  // from flops. A squash in the miss cycle that removes the block drops it.
  reg rewind_reg;
  reg [PTR_W-1:0] rewind_ptr_reg;
  wire lm_reached = lm_valid && !br_ptr_older(prefetch_ptr, lm_ptr);
  wire lm_squashed = sq_valid && br_ptr_older(sq_ptr, lm_ptr);
  wire rewind_next = lm_reached && !lm_squashed;

  always @(posedge clk) begin
    if (rst) rewind_reg <= 1'b0;
    else rewind_reg <= rewind_next;
    rewind_ptr_reg <= lm_ptr;
  end

  wire rewind = rewind_reg;
  wire drop_all = rst || flush || rewind;

  assign prefetch_rewind = rewind;
  assign prefetch_rewind_ptr = rewind_ptr_reg;

  // Stage A: lines of the block at the prefetch pointer. The FTQ steps the
  // pointer on the same terms from its own flops and our readiness flop. A
  // block reported in this cycle is taken with its result from our report
  // register, since the FTQ writes the result at the end of the cycle.
  reg ready_reg;
  wire a_reported = pr_valid && (pr_ptr == prefetch_ptr);
  wire a_valid = ((prefetch_ptr != probe_ptr) || a_reported) && !rst;
  wire a_present = a_reported ? pr_present : prefetch_present;
  // A faulting block is never prefetched, because its 48-bit start is not
  // the address the back end asked for
  wire a_faults = a_reported ? pr_faults : (prefetch_fault != `BR_FAULT_NONE);
  wire [VA_W-1:0] a_uncovered = a_reported ? pr_uncovered_pc : prefetch_uncovered;
  // Offsets in bytes from the block's first window. The uncovered PC lies
  // in the block, so 8 bits of it are enough.
  wire [7:0] a_first_off = a_uncovered[7:0] - {prefetch_start[7:5], 5'd0};
  wire [7:0] a_last_off = {1'b0, prefetch_end_rel, 1'b0} - 1'b1;
  wire [7:0] a_first_pos = {2'b00, prefetch_start[5], 5'd0} + a_first_off;
  wire [7:0] a_last_pos = {2'b00, prefetch_start[5], 5'd0} + a_last_off;
  wire [LINE_W-1:0] a_first_line = a_uncovered[VA_W-1:6];
  wire a_any = !a_present && !a_faults && (a_first_off <= a_last_off);
  wire a_two = (a_first_pos < 8'd64) && (a_last_pos >= 8'd64);

  // Stage B register: lines waiting to enter the queue
  reg b_valid_reg;
  reg b_valid_next;
  reg b_two_reg;
  reg [LINE_W-1:0] b_line0_reg;
  reg [LINE_W-1:0] b_line1_reg;
  reg b_wrap_reg;
  reg [PTR_W-1:0] b_ptr_reg;

  // Queue, head in slot 0, valid slots form a prefix
  reg [DEPTH-1:0] q_valid_reg;
  reg [DEPTH-1:0] q_valid_next;
  reg [LINE_W-1:0] q_line_reg[0:DEPTH-1];
  reg [PTR_W-1:0] q_ptr_reg[0:DEPTH-1];

  // Issue register
  reg iss_valid_reg;
  reg iss_valid_next;
  reg [`BR_LADDR_W-1:0] iss_pa_reg;
  reg [LINE_W-1:0] iss_line_reg;
  reg [PTR_W-1:0] iss_ptr_reg;

  // Squash of queued work: blocks younger than the squash point
  // A squash reaches the queued work one cycle late, from registers, to
  // keep the redirect port off the queue. At worst a line of a squashed
  // block is issued in that cycle, which is only a wasted prefetch.
  reg kill_valid_reg;
  reg [PTR_W-1:0] kill_ptr_reg;

  always @(posedge clk) begin
    if (rst) kill_valid_reg <= 1'b0;
    else kill_valid_reg <= sq_valid;
  end

  always @(posedge clk) begin
    kill_ptr_reg <= sq_ptr;
  end

  wire b_killed = kill_valid_reg && br_ptr_older(kill_ptr_reg, b_ptr_reg);
  wire iss_killed = kill_valid_reg && br_ptr_older(kill_ptr_reg, iss_ptr_reg);

  // Duplicate filter against the queue and the issue register
  reg b_held0;
  reg b_held1;
  integer slot;

  always @(*) begin
    b_held0 = iss_valid_reg && (iss_line_reg == b_line0_reg);
    b_held1 = iss_valid_reg && (iss_line_reg == b_line1_reg);
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (q_valid_reg[slot] && (q_line_reg[slot] == b_line0_reg)) b_held0 = 1'b1;
      if (q_valid_reg[slot] && (q_line_reg[slot] == b_line1_reg)) b_held1 = 1'b1;
    end
  end

  wire b_push0 = b_valid_reg && !b_held0;
  wire b_push1 = b_valid_reg && b_two_reg && !b_held1;

  // Translation. The ITLB answers in the cycle of the lookup, and the
  // answer is registered before the queue acts on it, because the lookup is
  // deep. While the registered answer for the head is used, the next line
  // is already looked up, so a line can leave every cycle. A miss is looked
  // up again until the ITLB walk fills the entry.
  reg tr_valid_reg;
  reg tr_valid_next;
  reg tr_hit_reg;
  reg [`BR_PPN_W-1:0] tr_ppn_reg;
  reg [`BR_FAULT_W-1:0] tr_fault_reg;

  // Once the head is translated we look up the line behind it, whether or
  // not the head leaves in this cycle. The registered answer is kept until
  // the head leaves, so the issue handshake stays off the lookup address.
  wire iss_leaves = iss_valid_reg && pf_req_ready;
  wire head_ok = tr_fault_reg == `BR_FAULT_NONE;
  wire head_known = tr_valid_reg && tr_hit_reg && q_valid_reg[0];
  wire pop = head_known && (!head_ok || !iss_valid_reg || iss_leaves);
  wire tr_load = !head_known || pop;
  wire look_valid = head_known ? q_valid_reg[1] : q_valid_reg[0];
  // No reset gate on pl_valid and pf_req_valid. The queue and the issue
  // register clear at the first reset edge, and neither br_itlb nor
  // br_icache acts on them in reset.
  assign pl_valid = look_valid;
  assign pl_vpn = head_known ? q_line_reg[1][LINE_W-1:6] : q_line_reg[0][LINE_W-1:6];

  assign pf_req_valid = iss_valid_reg;
  assign pf_req_pa = iss_pa_reg;

  // Room: B drains when two slots are free before this cycle's pop, which
  // keeps the cache's ready off the room check
  wire [DEPTH-1:0] after_pop_valid = pop ? {1'b0, q_valid_reg[DEPTH-1:1]} : q_valid_reg;
  wire b_drains = b_valid_reg && !b_wrap_reg && !q_valid_reg[DEPTH-2];
  wire a_take = a_valid && ready_reg;

  assign prefetch_ready = ready_reg;

  always @(*) begin
    if (drop_all) b_valid_next = 1'b0;
    else if (a_take) b_valid_next = a_any;
    else if (b_drains || b_killed) b_valid_next = 1'b0;
    else b_valid_next = b_valid_reg;
  end

  // The page of the second line is incremented from its own copy of the
  // first line's page, away from the filter's fan-out
  reg [LINE_W-7:0] b_page_reg;

  always @(posedge clk) begin
    if (a_take) begin
      b_two_reg   <= a_two;
      b_line0_reg <= a_first_line;
      b_line1_reg <= {a_first_line[LINE_W-1:6], a_first_line[5:0] + 6'd1};
      b_page_reg  <= a_first_line[LINE_W-1:6];
      b_ptr_reg   <= prefetch_ptr;
    end else if (b_wrap_reg) b_line1_reg[LINE_W-1:6] <= b_page_reg + 1'b1;
  end

  // Queue update: pop shifts toward the head, then B writes the first free
  // slots. Entries are in block order, so a squash drops everything from
  // the first squashed entry on. The cut is made a suffix explicitly,
  // because the age compare of an entry whose block has long committed can
  // come out either way.
  reg [DEPTH-1:0] kill_here;
  wire [DEPTH-1:0] free_first = after_pop_valid ^ {after_pop_valid[DEPTH-2:0], 1'b1};
  wire [DEPTH-1:0] free_second = {free_first[DEPTH-2:0], 1'b0};
  reg [DEPTH-1:0] q_killed;
  reg [LINE_W-1:0] q_line_next[0:DEPTH-1];
  reg [PTR_W-1:0] q_ptr_next[0:DEPTH-1];
  reg [DEPTH-1:0] q_write;

  // Free slots take B's lines whether or not B pushes them, because only
  // the valid bits need the duplicate filter. A written line is never
  // squashed here (B is not written when killed), so the squash compare
  // looks at the queued entries alone and the filter stays off it.
  wire [LINE_W-1:0] b_first_line = b_push0 ? b_line0_reg : b_line1_reg;
  wire b_write = b_drains && !b_killed;
  wire b_write_first = b_write && (b_push0 || b_push1);
  wire b_write_second = b_write && b_push0 && b_push1;

  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (pop && (slot < DEPTH - 1)) begin
        q_line_next[slot] = q_line_reg[slot+1];
        q_ptr_next[slot]  = q_ptr_reg[slot+1];
      end else begin
        q_line_next[slot] = q_line_reg[slot];
        q_ptr_next[slot]  = q_ptr_reg[slot];
      end
      kill_here[slot] = after_pop_valid[slot] && kill_valid_reg &&
          br_ptr_older(kill_ptr_reg, q_ptr_next[slot]);
      if (free_first[slot]) begin
        q_line_next[slot] = b_first_line;
        q_ptr_next[slot]  = b_ptr_reg;
      end
      if (free_second[slot]) begin
        q_line_next[slot] = b_line1_reg;
        q_ptr_next[slot]  = b_ptr_reg;
      end
      q_write[slot] = (b_write_first && free_first[slot]) || (b_write_second && free_second[slot]);
    end

    // Each slot looks at every slot up to its own, as a tree rather than a
    // chain, because the squash pointer comes late
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      q_killed[slot] = |(kill_here & ({DEPTH{1'b1}} >> (DEPTH - 1 - slot)));
      q_valid_next[slot] = !drop_all && (after_pop_valid[slot] || q_write[slot]) && !q_killed[slot];
    end
  end

  always @(posedge clk) begin
    q_valid_reg <= q_valid_next;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      q_line_reg[slot] <= q_line_next[slot];
      q_ptr_reg[slot]  <= q_ptr_next[slot];
    end
  end

  // The line looked up now is the head in the next cycle unless the queue
  // loses it. A held answer stays with its head.
  always @(*) begin
    if (tr_load) tr_valid_next = look_valid && q_valid_next[0];
    else tr_valid_next = tr_valid_reg && q_valid_next[0];
  end

  always @(posedge clk) begin
    if (rst) tr_valid_reg <= 1'b0;
    else tr_valid_reg <= tr_valid_next;
  end

  always @(posedge clk) begin
    if (tr_load) begin
      tr_hit_reg   <= pl_hit;
      tr_ppn_reg   <= pl_ppn;
      tr_fault_reg <= pl_fault;
    end
  end

  // Issue register. Faulting translations are dropped.
  wire head_killed = kill_valid_reg && br_ptr_older(kill_ptr_reg, q_ptr_reg[0]);
  wire iss_load = pop && head_ok && !drop_all && !head_killed;

  always @(*) begin
    if (drop_all) iss_valid_next = 1'b0;
    else if (iss_load) iss_valid_next = 1'b1;
    else if (iss_leaves || iss_killed) iss_valid_next = 1'b0;
    else iss_valid_next = iss_valid_reg;
  end

  always @(posedge clk) begin
    if (iss_load) begin
      iss_pa_reg   <= {tr_ppn_reg, q_line_reg[0][5:0]};
      iss_line_reg <= q_line_reg[0];
      iss_ptr_reg  <= q_ptr_reg[0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg   <= 1'b0;
      iss_valid_reg <= 1'b0;
    end else begin
      b_valid_reg   <= b_valid_next;
      iss_valid_reg <= iss_valid_next;
    end
  end

  // Stage B takes only the line offset's add from the FTQ read. A second
  // line in the next page gets its upper bits a cycle later, and B waits
  // for them.
  wire b_wrap_next = a_take && a_two && (&a_first_line[5:0]);

  always @(posedge clk) begin
    if (rst) b_wrap_reg <= 1'b0;
    else b_wrap_reg <= b_wrap_next;
  end

  // Readiness for the next cycle: B will be free or drain. The queue slot
  // that decides the drain is counted as taken whenever B may write it,
  // whatever the duplicate filter and the squash say, which keeps the
  // filter off this flop at the cost of a rare cycle's wait.
  wire slot_busy_next = !drop_all && (after_pop_valid[DEPTH-2] ||
      (b_valid_reg && (free_first[DEPTH-2] || free_second[DEPTH-2])));
  wire ready_next = !rewind_next && (!b_valid_next || (!b_wrap_next && !slot_busy_next));

  always @(posedge clk) begin
    if (rst) ready_reg <= 1'b0;
    else ready_reg <= ready_next;
  end

endmodule
