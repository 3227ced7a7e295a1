// Bound assertions for br_ind
`include "br_defs.vh"

module br_ind_checker (
    input logic clk,
    input logic rst,

    input logic                     sq_valid,
    input logic [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input logic                     sq_keep,
    input logic [    `BR_BRT_W-1:0] sq_brtype,
    input logic [     `BR_VA_W-1:0] sq_ret_pc,

    input logic                     p0_valid,
    input logic                     p0_dropped,
    input logic                     p1_fire,
    input logic [`BR_FTQ_PTR_W-1:0] p1_ptr,
    input logic                     enq_br_valid,
    input logic                     enq_taken,
    input logic [     `BR_VA_W-1:0] enq_target,
    input logic [    `BR_BRT_W-1:0] enq_br_type,
    input logic [     `BR_VA_W-1:0] p1_ret_pc,

    input logic                ras_top_valid,
    input logic [`BR_VA_W-1:0] ras_top,

    input logic                     ov_valid,
    input logic [`BR_FTQ_PTR_W-1:0] ov_ptr,
    input logic                     ov_taken,
    input logic [     `BR_VA_W-1:0] ov_target
);

  `include "br_func.vh"

  function automatic bit is_call(input logic [`BR_BRT_W-1:0] kind);
    return (kind == `BR_BRT_CALL) || (kind == `BR_BRT_ICALL);
  endfunction

  logic p1_live;
  logic call_enq;
  logic call_reapply;
  logic p1_held;
  logic p1_held_reg;

  // P1 occupancy as the P0 and P1 handshakes show it. A block that the
  // re-steer kills is known only from p0_dropped in its first P1 cycle.
  assign p1_held = p1_held_reg && !p0_dropped;

  always_ff @(posedge clk) begin
    if (rst || sq_valid) p1_held_reg <= 1'b0;
    else if (p0_valid) p1_held_reg <= 1'b1;
    else if (p1_fire) p1_held_reg <= 1'b0;
    else p1_held_reg <= p1_held;
  end

  // br_ftq's enq_ready has no reset gate, so p1_fire can rise in the first
  // reset cycle, where the return stack and the ITTAGE ignore it
  assign p1_live = p1_fire && !rst;

  assign call_enq = p1_live && !sq_valid && enq_br_valid && is_call(enq_br_type);
  assign call_reapply = sq_valid && sq_keep && is_call(sq_brtype);

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |=> !ov_valid)
  else br_sva_pkg::fail($sformatf("%m"), "override during reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown({ov_valid, ras_top_valid}))
  else br_sva_pkg::fail($sformatf("%m"), "unknown override or return stack valid");

  // Override timing: a block enqueued two cycles earlier that no squash has
  // reached since
  a_override_taken :
  assert property (@(posedge clk) disable iff (rst) ov_valid |-> ov_taken)
  else br_sva_pkg::fail($sformatf("%m"), "override not taken");

  a_override_p3 :
  assert property (@(posedge clk) disable iff (rst) ov_valid |-> $past(
      p1_live && !sq_valid, 2
  ) && (ov_ptr == $past(
      p1_ptr, 2
  )))
  else
    br_sva_pkg::fail($sformatf("%m"),
                     "override does not name the block enqueued two cycles earlier");

  a_override_indirect :
  assert property (@(posedge clk) disable iff (rst) ov_valid |-> $past(
      enq_br_valid && enq_taken && ((enq_br_type == `BR_BRT_JALR) || (enq_br_type == `BR_BRT_ICALL)), 2
  ) && (ov_target != $past(
      enq_target, 2
  )))
  else
    br_sva_pkg::fail($sformatf("%m"),
                     "override of a block without a taken indirect jump, or to its own target");

  a_override_live :
  assert property (@(posedge clk) disable iff (rst) ov_valid |-> !$past(
      sq_valid && !br_ptr_older(ov_ptr, sq_ptr)
  ))
  else br_sva_pkg::fail($sformatf("%m"), "override for a block that a squash reached");

  // The return stack restores one cycle after a squash, so P1 must not
  // enqueue in that cycle.
  a_no_enq_after_squash :
  assert property (@(posedge clk) disable iff (rst) $past(sq_valid) |-> !p1_live)
  else br_sva_pkg::fail($sformatf("%m"), "block enqueued in the cycle after a squash");

  // ITTAGE holds the rows of the P1 block in one register, so no block may
  // leave P0 while another waits in P1. p0_valid comes from br_npc's flop
  // without the reset, so a one-cycle reset is left out by hand.
  a_p0_waits_for_p1 :
  assert property (@(posedge clk) disable iff (rst) !rst && p0_valid && !sq_valid |->
      !p1_held || p1_live)
  else br_sva_pkg::fail($sformatf("%m"), "block left P0 while P1 held another");

  a_dropped_after_read :
  assert property (@(posedge clk) disable iff (rst) p0_dropped |-> $past(p0_valid))
  else br_sva_pkg::fail($sformatf("%m"), "P0 block dropped that was never read");

  a_p1_from_p0 :
  assert property (@(posedge clk) disable iff (rst) p1_live && !sq_valid |-> p1_held)
  else br_sva_pkg::fail($sformatf("%m"), "block enqueued that never left P0");

  // Return stack updates
  a_push_top :
  assert property (@(posedge clk) disable iff (rst) call_enq |=> ras_top_valid && (ras_top == $past(
      p1_ret_pc
  )))
  else br_sva_pkg::fail($sformatf("%m"), "call did not put its return address on top");

  // A reset edge inside the window is left out: some simulators let the
  // attempt run when the reset is high only in its first cycle.
  a_reapply_top :
  assert property (@(posedge clk) disable iff (rst) call_reapply ##1 (!sq_valid && !rst) |=>
      ras_top_valid && (ras_top == $past(
      sq_ret_pc, 1
  )))
  else
    br_sva_pkg::fail($sformatf("%m"),
                     "kept call at a squash did not put its return address on top");

  a_top_stable :
  assert property (@(posedge clk) disable iff (rst) !rst && !p1_live && !sq_valid && !$past(
      sq_valid
  ) |=> $stable(
      ras_top_valid
  ) && $stable(
      ras_top
  ))
  else br_sva_pkg::fail($sformatf("%m"), "return stack top changed without a block or a squash");

  // Covers
  c_override :
  cover property (@(posedge clk) disable iff (rst) ov_valid);
  c_reapply_call :
  cover property (@(posedge clk) disable iff (rst) call_reapply);
  c_empty_return :
  cover property (@(posedge clk) disable iff (rst)
      p1_live && enq_br_valid && (enq_br_type == `BR_BRT_RET) && !ras_top_valid);

endmodule

bind br_ind br_ind_checker u_br_ind_checker (.*);

module br_ind_ras_checker #(
    parameter PTR_W = 5
) (
    input logic             clk,
    input logic             rst,
    input logic             late_push_reg,
    input logic [PTR_W-1:0] late_ptr_reg,
    input logic [PTR_W-1:0] ptr_reg,
    input logic             restore_reg
);

  // The late push write relies on nothing else writing or reading its entry
  a_late_push_alone :
  assert property (@(posedge clk) disable iff (rst) late_push_reg |-> !restore_reg)
  else br_sva_pkg::fail($sformatf("%m"), "late push write in a restore cycle");

  a_late_push_top :
  assert property (@(posedge clk) disable iff (rst) late_push_reg |-> late_ptr_reg == ptr_reg)
  else br_sva_pkg::fail($sformatf("%m"), "late push write below or above the top");

endmodule

bind br_ind_ras br_ind_ras_checker #(.PTR_W(PTR_W)) u_br_ind_ras_checker (.*);
