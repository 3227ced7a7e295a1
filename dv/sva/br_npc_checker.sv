// Bound assertions for br_npc
`include "br_defs.vh"

module br_npc_checker (
    input logic clk,
    input logic rst,

    input logic                      sq_valid,
    input logic [      `BR_VA_W-1:0] sq_target,
    input logic                      fetch_hold,
    input logic                      tage_steal,
    input logic                      sweep_busy,
    input logic                      p0_valid,
    input logic [      `BR_VA_W-1:0] p0_pc,
    input logic                      enq_valid,
    input logic                      enq_ready,
    input logic                      enq_room,
    input logic                      p1_valid,
    input logic                      p0_dropped,
    input logic                      p1_offer,
    input logic [      `BR_VA_W-1:0] p1_start,
    input logic [      `BR_VA_W-1:0] enq_start,
    input logic [     `BR_REL_W-1:0] enq_end_rel,
    input logic                      enq_br_valid,
    input logic [     `BR_BRT_W-1:0] enq_br_type,
    input logic                      enq_br_rvc,
    input logic                      enq_taken,
    input logic [      `BR_VA_W-1:0] enq_target,
    input logic [`BR_NPC_META_W-1:0] enq_meta,
    input logic [ `BR_FTQ_PTR_W-1:0] tail_ptr,
    input logic                      p2_valid,
    input logic [ `BR_FTQ_PTR_W-1:0] p2_ptr,
    input logic [      `BR_VA_W-1:0] p2_start,
    input logic [     `BR_REL_W-1:0] p2_end_rel,
    input logic                      p2_taken,

    // Internals
    input logic        p1_resteer,
    input logic        trq_steal,
    input logic        btb_rd_en,
    input logic        btb_wr_en,
    input logic [ 9:0] p0_set,
    input logic [ 9:0] trq_head_set,
    input logic [ 2:0] trq_count_reg,
    input logic        trq_pop,
    input logic        tr_drop,
    input logic [63:0] ubtb_match
);

  localparam int SweepCycles = `BR_SWEEP_CYCLES;
  localparam int TrqDepth = 4;
  localparam int BankBits = 2;

  // Start halfword of the block inside its first window
  logic [`BR_REL_W-1:0] start_rel;
  logic [`BR_REL_W-1:0] branch_rel;

  assign start_rel  = {2'b00, enq_start[4:1]};
  assign branch_rel = enq_end_rel - (enq_br_rvc ? 6'd1 : 6'd2);

  // The valid outputs as the consumers take them. They come from flops
  // without the reset, and disable iff does not cover a one-cycle reset in
  // every simulator, so the properties of running traffic use these, and
  // those on sweep_busy leave the reset out by hand.
  logic p0_live;
  logic enq_live;

  assign p0_live  = p0_valid && !rst;
  assign enq_live = enq_valid && !rst;

  // Reset and sweep. The first reset cycle may still show the flops'
  // values from before the reset.
  a_reset_quiet :
  assert property (@(posedge clk) rst |=> !enq_valid && !p0_valid && sweep_busy)
  else br_sva_pkg::fail($sformatf("%m"), "valid output after the first reset cycle");

  a_sweep_quiet :
  assert property (@(posedge clk) disable iff (rst) sweep_busy |-> !enq_live && !p0_live)
  else br_sva_pkg::fail($sformatf("%m"), "prediction during the sweep");

  a_sweep_length :
  assert property (@(posedge clk) disable iff (rst) $fell(
      rst
  ) |-> sweep_busy [* SweepCycles] ##1 !sweep_busy)
  else br_sva_pkg::fail($sformatf("%m"), $sformatf("sweep is not %0d cycles", SweepCycles));

  a_sweep_once :
  assert property (@(posedge clk) disable iff (rst) !rst && !sweep_busy |=> !sweep_busy)
  else br_sva_pkg::fail($sformatf("%m"), "sweep restarted without reset");

  // Squash and hold
  a_squash_no_enq :
  assert property (@(posedge clk) sq_valid |-> !enq_valid)
  else br_sva_pkg::fail($sformatf("%m"), "block offered in a squash cycle");

  // P0 may be offered in a squash or re-steer cycle, and then dies there
  a_killed_p0 :
  assert property (@(posedge clk) disable iff (rst) p0_live && (sq_valid || p1_resteer) |=> !enq_valid)
  else br_sva_pkg::fail($sformatf("%m"), "killed P0 block reached P1");

  a_squash_restart :
  assert property (@(posedge clk) disable iff (rst) sq_valid |=> p0_pc == $past(sq_target))
  else br_sva_pkg::fail($sformatf("%m"), "P0 did not restart at the squash target");

  // fetch_hold and tage_steal act in the cycle after they are raised, and a
  // squash cancels the steal
  a_hold :
  assert property (@(posedge clk) fetch_hold |=> !p0_valid && !enq_valid)
  else br_sva_pkg::fail($sformatf("%m"), "block offered after fetch_hold");

  a_steal_holds :
  assert property (@(posedge clk) tage_steal && !sq_valid |=> !p0_valid && !enq_valid)
  else br_sva_pkg::fail($sformatf("%m"), "block offered while TAGE takes the arrays");

  // P0 reads only when P1 will be free, so the P1 block is never
  // overwritten and the FTQ is never asked for a block it cannot take
  a_p1_free :
  assert property (@(posedge clk) disable iff (rst) p0_live && p1_valid |->
      (enq_valid && enq_ready) || sq_valid)
  else br_sva_pkg::fail($sformatf("%m"), "P0 read while the P1 block stays");

  // A block leaving P0 is offered next cycle unless squashed or held. TAGE
  // may hold it in P1 for training, and it is offered later.
  a_p0_progress :
  assert property (@(posedge clk) disable iff (rst) p0_live && !sq_valid && !p1_resteer |=>
      ((enq_valid || $past(
      tage_steal
  )) && enq_start == $past(
      p0_pc
  )) || sq_valid || $past(
      fetch_hold
  ))
  else br_sva_pkg::fail($sformatf("%m"), "P0 block lost");

  // br_ind and br_tage rebuild the P0 and P1 handshakes from these flops
  a_dropped_by_resteer :
  assert property (@(posedge clk) disable iff (rst) !sq_valid |=>
      p0_dropped == $past(p0_live && p1_resteer))
  else br_sva_pkg::fail($sformatf("%m"), "p0_dropped does not follow the re-steer of a P0 read");

  a_offer_is_enqueue :
  assert property (@(posedge clk) disable iff (rst) !sq_valid |-> p1_offer == enq_valid)
  else br_sva_pkg::fail($sformatf("%m"), "p1_offer differs from enq_valid outside a squash");

  a_offer_start :
  assert property (@(posedge clk) disable iff (rst) p1_offer |-> p1_start == enq_start)
  else br_sva_pkg::fail($sformatf("%m"), "p1_start differs from enq_start");

  // The micro-BTB read mux relies on at most one matching entry
  a_ubtb_unique :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ubtb_match))
  else br_sva_pkg::fail($sformatf("%m"), "two micro-BTB entries match one PC");

  // A re-steer happens once per block
  a_resteer_once :
  assert property (@(posedge clk) disable iff (rst) p1_resteer |=> !p1_resteer)
  else br_sva_pkg::fail($sformatf("%m"), "repeated re-steer");

  // Enqueue handshake
  a_enq_stable :
  assert property (@(posedge clk) disable iff (rst) enq_live && !enq_ready |=> sq_valid || $past(
      fetch_hold
  ) || ((enq_valid || $past(
      tage_steal
  )) && $stable(
      {
        enq_start,
        enq_end_rel,
        enq_br_valid,
        enq_br_type,
        enq_br_rvc,
        enq_taken,
        enq_target,
        enq_meta
      }
  )))
  else br_sva_pkg::fail($sformatf("%m"), "enqueue changed while stalled");

  a_enq_known :
  assert property (@(posedge clk) disable iff (rst) enq_live |-> !$isunknown(
      {
        enq_start,
        enq_end_rel,
        enq_br_valid,
        enq_br_type,
        enq_br_rvc,
        enq_taken,
        enq_target,
        enq_meta
      }
  ))
  else br_sva_pkg::fail($sformatf("%m"), "unknown enqueue field");

  a_control_known :
  assert property (@(posedge clk) !rst |-> !$isunknown({enq_valid, p0_valid, sweep_busy}))
  else br_sva_pkg::fail($sformatf("%m"), "unknown control output");

  // Block fields
  a_size_block :
  assert property (@(posedge clk) disable iff (rst) enq_live && !enq_br_valid |->
      enq_end_rel == `BR_REL_SIZE_END && enq_br_type == `BR_BRT_NONE && !enq_br_rvc && !enq_taken)
  else br_sva_pkg::fail($sformatf("%m"), "size-limited block with branch fields");

  a_branch_block :
  assert property (@(posedge clk) disable iff (rst) enq_live && enq_br_valid |->
      enq_br_type != `BR_BRT_NONE && enq_end_rel <= 6'd33 && enq_end_rel > start_rel &&
      branch_rel >= start_rel && branch_rel < 6'd32)
  else br_sva_pkg::fail($sformatf("%m"), "branch block end out of range");

  a_uncond_taken :
  assert property (@(posedge clk) disable iff (rst)
      enq_live && enq_br_valid && enq_br_type != `BR_BRT_COND |->
      enq_taken)
  else br_sva_pkg::fail($sformatf("%m"), "unconditional branch predicted not taken");

  // Macro port and training queue
  a_port_split :
  assert property (@(posedge clk) disable iff (rst) btb_rd_en && btb_wr_en |->
      p0_set[BankBits-1:0] != trq_head_set[BankBits-1:0])
  else br_sva_pkg::fail($sformatf("%m"), "read and write on one bank");

  a_steal_stalls :
  assert property (@(posedge clk) disable iff (rst) trq_steal |-> !p0_valid && btb_wr_en)
  else br_sva_pkg::fail($sformatf("%m"), "reserved cycle not given to the training write");

  a_trq_bound :
  assert property (@(posedge clk) disable iff (rst) trq_count_reg <= TrqDepth)
  else br_sva_pkg::fail($sformatf("%m"), "training queue over depth");

  a_trq_pop_nonempty :
  assert property (@(posedge clk) disable iff (rst) trq_pop |-> trq_count_reg != 0)
  else br_sva_pkg::fail($sformatf("%m"), "training queue popped while empty");

  a_no_drop_after_sweep :
  assert property (@(posedge clk) disable iff (rst) !rst && !sweep_busy |-> !tr_drop)
  else br_sva_pkg::fail($sformatf("%m"), "training dropped outside the sweep");

  // The P2 register is the enqueue of the cycle before, at the tail it took
  a_p2_is_enqueue :
  assert property (@(posedge clk) disable iff (rst) p2_valid == $past(
      enq_valid && enq_ready && !rst
  ))
  else br_sva_pkg::fail($sformatf("%m"));
  a_p2_fields :
  assert property (@(posedge clk) disable iff (rst) p2_valid |-> p2_ptr == $past(
      tail_ptr
  ) && p2_start == $past(
      enq_start
  ) && p2_end_rel == $past(
      enq_end_rel
  ) && p2_taken == $past(
      enq_taken
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  c_resteer :
  cover property (@(posedge clk) p1_resteer);
  c_steal :
  cover property (@(posedge clk) trq_steal);
  c_room_short :
  cover property (@(posedge clk) p1_valid && !enq_room && enq_ready);
  c_stall :
  cover property (@(posedge clk) disable iff (rst) enq_live && !enq_ready);

endmodule

bind br_npc br_npc_checker u_br_npc_checker (
    .clk          (clk),
    .rst          (rst),
    .sq_valid     (sq_valid),
    .sq_target    (sq_target),
    .fetch_hold   (fetch_hold),
    .tage_steal   (tage_steal),
    .sweep_busy   (sweep_busy),
    .p0_valid     (p0_valid),
    .p0_pc        (p0_pc),
    .enq_valid    (enq_valid),
    .enq_ready    (enq_ready),
    .enq_room     (enq_room),
    .p1_valid     (p1_valid),
    .p0_dropped   (p0_dropped),
    .p1_offer     (p1_offer),
    .p1_start     (p1_start),
    .enq_start    (enq_start),
    .enq_end_rel  (enq_end_rel),
    .enq_br_valid (enq_br_valid),
    .enq_br_type  (enq_br_type),
    .enq_br_rvc   (enq_br_rvc),
    .enq_taken    (enq_taken),
    .enq_target   (enq_target),
    .enq_meta     (enq_meta),
    .tail_ptr     (tail_ptr),
    .p2_valid     (p2_valid),
    .p2_ptr       (p2_ptr),
    .p2_start     (p2_start),
    .p2_end_rel   (p2_end_rel),
    .p2_taken     (p2_taken),
    .p1_resteer   (p1_resteer),
    .trq_steal    (trq_steal_reg),
    .btb_rd_en    (btb_rd_en),
    .btb_wr_en    (btb_wr_en),
    .p0_set       (p0_set),
    .trq_head_set (trq_head_set),
    .trq_count_reg(trq_count_reg),
    .trq_pop      (trq_pop),
    .tr_drop      (tr_drop),
    .ubtb_match   (u_ubtb.match)
);
