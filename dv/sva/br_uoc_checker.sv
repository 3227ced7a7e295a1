// Bound checker for the micro-op cache
`include "br_defs.vh"

module br_uoc_checker (
    input logic clk,
    input logic rst,

    input logic                              ul_valid,
    input logic                              ul_ready,
    input logic                              ul_hit,
    input logic                              ud_valid,
    input logic [              `BR_VA_W-1:0] ud_pc,
    input logic [       `BR_UOC_COUNT_W-1:0] ud_count,
    input logic [`BR_UOC_UOPS*`BR_UOP_W-1:0] ud_uop,
    input logic                              ud_ready,
    input logic                              ud_flush,
    input logic                              prio_valid,
    input logic                              prio_ready,
    input logic [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_windows,
    input logic                              nocache_all,

    input logic                                 hit_take,
    input logic [            `BR_UOC_SET_W-1:0] ul_set,
    input logic [             `BR_UOC_WAYS-1:0] ul_match,
    input logic [            `BR_UOC_WAY_W-1:0] ul_way,
    input logic                                 fill_we,
    input logic [            `BR_UOC_SET_W-1:0] fh_set,
    input logic [            `BR_UOC_WAY_W-1:0] victim,
    input logic                                 head_kill,
    input logic                                 next_kill,
    input logic [             `BR_UOC_WAYS-1:0] next_pick,
    input logic                                 victim_ok,
    input logic                                 fh_valid,
    input logic                                 fn_valid,
    input logic [            `BR_UOC_SET_W-1:0] fn_set,
    input logic [`BR_UOC_SETS*`BR_UOC_WAYS-1:0] valid_reg,
    input logic                                 u2_valid_reg,
    input logic                                 out_valid_reg,
    input logic [                          1:0] hold_count_reg,
    input logic                                 hold_any_reg,
    input logic [                 `BR_VA_W-1:0] out_pc_reg,
    input logic [                 `BR_VA_W-1:0] hold_pc_head,
    input logic [                          2:0] hold_head_reg,
    input logic [                          2:0] hold_tail_reg,
    input logic [                          3:0] front_reg,
    input logic [                          1:0] pc_slot_reg,
    input logic [               `BR_UOC_UOPS:0] slot_used,
    input logic [             `BR_UOC_SETS-1:0] flush_sets,
    input logic                                 inv_valid,
    input logic                                 inv_done,
    input logic [                          1:0] probe_count_reg,
    input logic                                 flush_every
);

  // ud_valid and prio_ready come from flops with no reset gate, so the
  // properties of running traffic take them with the reset
  logic ud_live;
  logic prio_live;

  assign ud_live   = ud_valid && !rst;
  assign prio_live = prio_valid && prio_ready && !rst;

  // Reset. From the second reset cycle on no line waits in U3 and the
  // prioritization port is free.
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !ul_ready)
  else br_sva_pkg::fail($sformatf("%m"));
  a_reset_empty :
  assert property (@(posedge clk) rst |=> !ud_valid && prio_ready)
  else br_sva_pkg::fail($sformatf("%m"), "U3 or prioritization busy after the first reset cycle");
  a_reset_nocache :
  assert property (@(posedge clk) $past(rst) |-> !nocache_all)
  else br_sva_pkg::fail($sformatf("%m"));
  a_nocache_late :
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) |-> nocache_all == $past(
      inv_done || flush_every
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  // U1 to U3
  a_hit_reaches_u3 :
  assert property (@(posedge clk) disable iff (rst) hit_take ##1 !ud_flush |-> ##1 ud_valid)
  else br_sva_pkg::fail($sformatf("%m"));
  a_u3_held :
  assert property (@(posedge clk) disable iff (rst)
      ud_live && !ud_ready && !ud_flush |=> ud_valid && $stable(
      ud_pc
  ) && $stable(
      ud_count
  ) && $stable(
      ud_uop
  ))
  else br_sva_pkg::fail($sformatf("%m"));
  a_u3_count :
  assert property (@(posedge clk) disable iff (rst) ud_valid |-> ud_count != 0 && ud_count <= `BR_UOC_UOPS)
  else br_sva_pkg::fail($sformatf("%m"));
  a_line_bound :
  assert property (@(posedge clk) disable iff (rst)
      {2'd0, u2_valid_reg} + {2'd0, out_valid_reg} + {1'b0, hold_count_reg} <= 3'd3)
  else br_sva_pkg::fail($sformatf("%m"));
  a_out_has_room :
  assert property (@(posedge clk) disable iff (rst)
      out_valid_reg && !(ud_valid && ud_ready) |-> hold_count_reg != 2'd3)
  else br_sva_pkg::fail($sformatf("%m"));
  a_slots_packed :
  assert property (@(posedge clk) disable iff (rst) out_valid_reg |-> ((slot_used + 1'b1) & slot_used) == 0)
  else br_sva_pkg::fail($sformatf("%m"));
  a_ud_pc :
  assert property (@(posedge clk) disable iff (rst) ud_valid |-> ud_pc == (hold_any_reg ? hold_pc_head : out_pc_reg))
  else br_sva_pkg::fail($sformatf("%m"));
  a_front_source :
  assert property (@(posedge clk) disable iff (rst) front_reg == (hold_any_reg ? {1'b0, hold_head_reg} : 4'b1000))
  else br_sva_pkg::fail($sformatf("%m"));
  a_pc_slot :
  assert property (@(posedge clk) disable iff (rst) front_reg[pc_slot_reg])
  else br_sva_pkg::fail($sformatf("%m"));
  a_hold_ring :
  assert property (@(posedge clk) disable iff (rst) $onehot(
      hold_head_reg
  ) && (hold_tail_reg ==
        ((hold_count_reg == 2'd1) ? {hold_head_reg[1:0], hold_head_reg[2]} :
         (hold_count_reg == 2'd2) ? {hold_head_reg[0], hold_head_reg[2:1]} : hold_head_reg)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_hold_any :
  assert property (@(posedge clk) disable iff (rst) hold_any_reg == (hold_count_reg != 2'd0))
  else br_sva_pkg::fail($sformatf("%m"));

  // Fills: the macro port, the matched way, the flushed sets
  a_fill_port_free :
  assert property (@(posedge clk) disable iff (rst) fill_we |-> !u2_valid_reg)
  else br_sva_pkg::fail($sformatf("%m"));
  a_victim_not_matched :
  assert property (@(posedge clk) disable iff (rst)
      fill_we && hit_take && (ul_set == fh_set) |-> !ul_match[victim])
  else br_sva_pkg::fail($sformatf("%m"));
  a_u2_reads_matched_line :
  assert property (@(posedge clk) disable iff (rst)
      hit_take |-> !(fill_we && (fh_set == ul_set) && (victim == ul_way)))
  else br_sva_pkg::fail($sformatf("%m"));
  a_victim_invalid :
  assert property (@(posedge clk) disable iff (rst) fill_we |-> !valid_reg[{fh_set, victim}])
  else br_sva_pkg::fail($sformatf("%m"));
  a_next_victim_apart :
  assert property (@(posedge clk) disable iff (rst)
      next_kill && victim_ok && (fn_set == fh_set) |-> !next_pick[victim])
  else br_sva_pkg::fail($sformatf("%m"));
  a_one_choice :
  assert property (@(posedge clk) disable iff (rst) !(head_kill && next_kill))
  else br_sva_pkg::fail($sformatf("%m"));
  a_buffer_in_order :
  assert property (@(posedge clk) disable iff (rst) fn_valid |-> fh_valid)
  else br_sva_pkg::fail($sformatf("%m"));
  a_fill_not_flushed :
  assert property (@(posedge clk) disable iff (rst) fill_we |-> !flush_every && !flush_sets[fh_set])
  else br_sva_pkg::fail($sformatf("%m"));

  // Open probes fit the count that poisons the fill builder's beats
  a_probe_count_room :
  assert property (@(posedge clk) disable iff (rst) inv_valid && !inv_done |-> probe_count_reg != 2'd3)
  else br_sva_pkg::fail($sformatf("%m"));

  // Prioritization handshake
  a_prio_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst) prio_live && (prio_windows != 0) |=> !prio_ready)
  else br_sva_pkg::fail($sformatf("%m"));

  c_fill_beside_hit :
  cover property (@(posedge clk) disable iff (rst) fill_we && hit_take);
  c_fills_back_to_back :
  cover property (@(posedge clk) disable iff (rst) fill_we ##1 fill_we);
  c_lookup_after_kill :
  cover property (@(posedge clk) disable iff (rst) head_kill ##1 (ul_valid && (ul_set == $past(
      fh_set
  ))));
  c_u3_backpressure :
  cover property (@(posedge clk) disable iff (rst) hold_count_reg == 2'd3);
  c_fill_behind_held_lines :
  cover property (@(posedge clk) disable iff (rst) fill_we && (hold_count_reg == 2'd3));

endmodule

bind br_uoc br_uoc_checker u_br_uoc_checker (
    .*,
    .hold_pc_head(hold_pc_reg[0] & {`BR_VA_W{hold_head_reg[0]}} | hold_pc_reg[1] & {`BR_VA_W{hold_head_reg[1]}} |
        hold_pc_reg[2] & {`BR_VA_W{hold_head_reg[2]}})
);
