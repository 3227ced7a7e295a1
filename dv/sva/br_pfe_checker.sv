// Bound checkers for the probe walker and the prefetch queue
`include "br_defs.vh"

module br_pfe_checker (
    input logic clk,
    input logic rst,

    input logic                     sq_valid,
    input logic                     enable,
    input logic [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input logic [`BR_FTQ_PTR_W-1:0] tail_ptr,
    input logic [`BR_FTQ_PTR_W-1:0] tail_view,
    input logic                     pr_valid,
    input logic [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input logic                     pr_present,
    input logic [     `BR_VA_W-1:0] pr_uncovered_pc,
    input logic                     pend,
    input logic                     start_miss,
    input logic [`BR_FTQ_PTR_W-1:0] block_ptr,
    input logic                     block_done,
    input logic                     cut_held,
    input logic [     `BR_VA_W-1:0] block_start,
    input logic [     `BR_VA_W-1:0] block_end,
    input logic                     block_faults,
    input logic                     pp0_valid,
    input logic                     pp0_hit,
    input logic                     pp1_hit,
    input logic                     pp1_valid,
    input logic                     early,
    input logic [     `BR_VA_W-1:0] early_target_reg,
    input logic                     block_valid,
    input logic                     block_brk,
    input logic [     `BR_VA_W-1:0] block_target,
    input logic                     walk_valid,
    input logic                     walk_miss,
    input logic                     pr_valid_reg,
    input logic                     look
);

  `include "br_func.vh"

  // The valid outputs as the consumers take them. They have no reset gate,
  // so the first reset cycle can still show the values from before it.
  logic pr_live;
  logic pp0_live;
  logic pp1_live;

  assign pr_live  = pr_valid && !rst;
  assign pp0_live = pp0_valid && !rst;
  assign pp1_live = pp1_valid && !rst;

  // The tail rebuilt from the predictor's P2 register is the FTQ's
  a_tail_view :
  assert property (@(posedge clk) disable iff (rst) !rst |-> tail_view == tail_ptr)
  else br_sva_pkg::fail($sformatf("%m"));

  // A start miss follows a lookup at a squash target
  a_start_miss_after_restart :
  assert property (@(posedge clk) disable iff (rst) start_miss |-> $past(pend && pp0_live && !(pp0_hit && enable)))
  else br_sva_pkg::fail($sformatf("%m"));

  // Probe results, registered a cycle after the block was done. The FTQ
  // pointer is then at the block, or past it after a commit pulled it up.
  a_report_registered :
  assert property (@(posedge clk) disable iff (rst)
      pr_live |-> $past(block_done && !cut_held) && pr_ptr == $past(block_ptr))
  else br_sva_pkg::fail($sformatf("%m"));
  a_report_at_pointer :
  assert property (@(posedge clk) disable iff (rst)
      pr_live |-> pr_ptr == probe_ptr || br_ptr_older(pr_ptr, probe_ptr))
  else br_sva_pkg::fail($sformatf("%m"));
  a_report_stored :
  assert property (@(posedge clk) disable iff (rst) pr_live |-> br_ptr_older(pr_ptr, tail_ptr))
  else br_sva_pkg::fail($sformatf("%m"));
  a_no_report_lost :
  assert property (@(posedge clk) disable iff (rst) !rst && block_done && !cut_held |=> pr_live)
  else br_sva_pkg::fail($sformatf("%m"));
  a_present_ends_at_end :
  assert property (@(posedge clk) disable iff (rst)
      pr_live && pr_present |-> pr_uncovered_pc == $past(block_end))
  else br_sva_pkg::fail($sformatf("%m"));
  // The start is always a legal answer, also for a block a squash emptied
  a_uncovered_in_block :
  assert property (@(posedge clk) disable iff (rst)
      pr_live && !pr_present |-> pr_uncovered_pc == $past(block_start) ||
      (pr_uncovered_pc > $past(block_start) && pr_uncovered_pc < $past(block_end)))
  else br_sva_pkg::fail($sformatf("%m"));
  // A block that faults on every byte goes to the decoder whole
  a_fault_uncovered :
  assert property (@(posedge clk) disable iff (rst)
      pr_live && $past(block_faults) |-> !pr_present && pr_uncovered_pc == $past(block_start))
  else br_sva_pkg::fail($sformatf("%m"));

  // Lookups
  a_chain :
  assert property (@(posedge clk) disable iff (rst) pp1_live && !early |-> pp0_live)
  else br_sva_pkg::fail($sformatf("%m"));
  // The registered stream end is still the block at the probe pointer
  a_early_matches_block :
  assert property (@(posedge clk) disable iff (rst)
      early |-> block_valid && block_brk && block_target == early_target_reg)
  else br_sva_pkg::fail($sformatf("%m"));
  a_no_lookup_after_miss :
  assert property (@(posedge clk) disable iff (rst) pp0_live |-> walk_valid && !walk_miss)
  else br_sva_pkg::fail($sformatf("%m"));
  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> !pr_valid && !pp0_valid && !pp1_valid)
  else br_sva_pkg::fail($sformatf("%m"));
  // No reset gate after the flops: the first reset cycle shows what they
  // held, so the reset port has no path out of the unit
  a_valids_ungated :
  assert property (@(posedge clk) rst |->
      pr_valid == pr_valid_reg && pp0_valid == look && pp1_valid == (early || look))
  else br_sva_pkg::fail($sformatf("%m"), "reset gate on a valid output");
  // br_uoc answers no lookup in reset, so a stale lookup in the first reset
  // cycle changes nothing there
  a_no_hit_in_reset :
  assert property (@(posedge clk) rst |-> !pp0_hit && !pp1_hit)
  else br_sva_pkg::fail($sformatf("%m"));

  c_present :
  cover property (@(posedge clk) disable iff (rst) pr_live && pr_present);
  c_partial :
  cover property (@(posedge clk) disable iff (rst)
      pr_live && !pr_present && pr_uncovered_pc != $past(block_start));
  c_disabled :
  cover property (@(posedge clk) disable iff (rst) pr_live && !enable);
  c_squash_report :
  cover property (@(posedge clk) disable iff (rst) pr_live && sq_valid);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) pr_live && block_done);

endmodule

module br_pfe_queue_checker #(
    parameter int DEPTH = `BR_PFQ_DEPTH
) (
    input logic clk,
    input logic rst,

    input logic                   kill_valid_reg,
    input logic                   flush,
    input logic                   rewind,
    input logic                   a_present,
    input logic                   a_faults,
    input logic                   a_take,
    input logic                   ready_reg,
    input logic                   b_valid_reg,
    input logic                   b_valid_next,
    input logic                   b_drains,
    input logic                   b_two_reg,
    input logic                   b_wrap_reg,
    input logic [   `BR_VA_W-7:0] b_line0_reg,
    input logic [   `BR_VA_W-7:0] b_line1_reg,
    input logic [      DEPTH-1:0] q_valid_reg,
    input logic [   `BR_VA_W-7:0] q_line_reg      [DEPTH],
    input logic                   iss_valid_reg,
    input logic [   `BR_VA_W-7:0] iss_line_reg,
    input logic                   tr_valid_reg,
    input logic                   look_valid,
    input logic                   pl_valid,
    input logic                   pl_hit,
    input logic [  `BR_VPN_W-1:0] pl_vpn,
    input logic                   pf_req_valid,
    input logic                   pf_req_ready,
    input logic [`BR_LADDR_W-1:0] pf_req_pa
);

  logic pl_live;
  logic pf_req_live;

  assign pl_live     = pl_valid && !rst;
  assign pf_req_live = pf_req_valid && !rst;

  // Valid slots form a prefix from the head
  a_prefix :
  assert property (@(posedge clk) disable iff (rst) (q_valid_reg & (q_valid_reg + 1'b1)) == '0)
  else br_sva_pkg::fail($sformatf("%m"));

  // No line is held twice, in the queue or between the queue and the issue
  // register
  genvar i, j;
  generate
    for (i = 0; i < DEPTH; i++) begin : g_slot
      a_not_issued :
      assert property (@(posedge clk) disable iff (rst)
          q_valid_reg[i] && iss_valid_reg |-> q_line_reg[i] != iss_line_reg)
      else br_sva_pkg::fail($sformatf("%m"));
      for (j = i + 1; j < DEPTH; j++) begin : g_other
        a_unique :
        assert property (@(posedge clk) disable iff (rst)
            q_valid_reg[i] && q_valid_reg[j] |-> q_line_reg[i] != q_line_reg[j])
        else br_sva_pkg::fail($sformatf("%m"));
      end
    end
  endgenerate

  // The registered translation always belongs to a queued head
  a_translation_head :
  assert property (@(posedge clk) disable iff (rst) tr_valid_reg |-> q_valid_reg[0])
  else br_sva_pkg::fail($sformatf("%m"));

  // Stage A takes a block only when B is free
  a_ready_free :
  assert property (@(posedge clk) disable iff (rst) ready_reg |-> (!b_valid_reg || b_drains) && !rewind)
  else br_sva_pkg::fail($sformatf("%m"));

  // A present block never reaches the queue
  a_present_skipped :
  assert property (@(posedge clk) disable iff (rst) a_take && b_valid_next |-> !a_present)
  else br_sva_pkg::fail($sformatf("%m"));
  // Nor does a faulting one
  a_fault_skipped :
  assert property (@(posedge clk) disable iff (rst) a_take && b_valid_next |-> !a_faults)
  else br_sva_pkg::fail($sformatf("%m"));

  // A second line is complete before stage B drains
  a_second_line :
  assert property (@(posedge clk) disable iff (rst)
      b_drains && b_two_reg |-> !b_wrap_reg && b_line1_reg == b_line0_reg + 1'b1)
  else br_sva_pkg::fail($sformatf("%m"));

  // Handshakes hold until taken, unless the work is dropped
  a_pf_hold :
  assert property (@(posedge clk) disable iff (rst)
      pf_req_live && !pf_req_ready && !kill_valid_reg && !flush && !rewind
      |=> pf_req_valid && $stable(
      pf_req_pa
  ))
  else br_sva_pkg::fail($sformatf("%m"));
  a_pl_repeat :
  assert property (@(posedge clk) disable iff (rst)
      pl_live && !pl_hit && !kill_valid_reg && !flush && !rewind
      |=> pl_valid && $stable(
      pl_vpn
  ))
  else br_sva_pkg::fail($sformatf("%m"));
  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> !pf_req_valid && !pl_valid)
  else br_sva_pkg::fail($sformatf("%m"));
  a_valids_ungated :
  assert property (@(posedge clk) rst |-> pl_valid == look_valid && pf_req_valid == iss_valid_reg)
  else br_sva_pkg::fail($sformatf("%m"), "reset gate on a valid output");
  // The cache takes no prefetch in reset, whatever the first reset cycle
  // shows on pf_req_valid
  a_pf_refused_in_reset :
  assert property (@(posedge clk) rst |-> !pf_req_ready)
  else br_sva_pkg::fail($sformatf("%m"));
  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> q_valid_reg == '0 && !iss_valid_reg)
  else br_sva_pkg::fail($sformatf("%m"));

  c_full :
  cover property (@(posedge clk) disable iff (rst) &q_valid_reg);
  c_issue_waits :
  cover property (@(posedge clk) disable iff (rst) pf_req_live && !pf_req_ready);
  c_page_wrap :
  cover property (@(posedge clk) disable iff (rst) b_wrap_reg && b_valid_next);
  c_translation_miss :
  cover property (@(posedge clk) disable iff (rst) pl_live && !pl_hit);

endmodule

bind br_pfe br_pfe_checker u_br_pfe_checker (.*);
bind br_pfe_queue br_pfe_queue_checker u_br_pfe_queue_checker (.*);
