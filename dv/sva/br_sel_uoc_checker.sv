// Bound assertions for br_sel_uoc: lane order, block bounds, U1 and U3 handshakes
`include "br_defs.vh"

module br_sel_uoc_checker (
    input logic                               clk,
    input logic                               rst,
    input logic                               sq_valid,
    input logic [          `BR_FTQ_PTR_W-1:0] sq_ptr,
    input logic [              `BR_REL_W-1:0] sq_rel,
    input logic                               sq_keep,
    input logic                               p1_valid,
    input logic                               p2_valid,
    input logic [          `BR_FTQ_PTR_W-1:0] p2_ptr,
    input logic [               `BR_VA_W-1:0] p2_start,
    input logic [              `BR_REL_W-1:0] p2_end_rel,
    input logic                               p2_taken,
    input logic [          `BR_FTQ_PTR_W-1:0] tail_ptr,
    input logic                               spec_look,
    input logic [               `BR_VA_W-1:0] ul_pc,
    input logic                               ul_valid,
    input logic                               ud_valid,
    input logic [               `BR_VA_W-1:0] ud_pc,
    input logic                               ud_ready,
    input logic                               ud_flush,
    input logic                               lm_valid,
    input logic                               pd_valid,
    input logic [          `BR_FTQ_PTR_W-1:0] pd_ptr,
    input logic [              `BR_REL_W-1:0] pd_rel,
    input logic [              `BR_LANES-1:0] u3_valid,
    input logic [     `BR_LANES*`BR_VA_W-1:0] u3_pc,
    input logic [`BR_LANES*`BR_FTQ_PTR_W-1:0] u3_ptr,
    input logic [    `BR_LANES*`BR_UOP_W-1:0] u3_uop,
    input logic                               u3_ready,
    input logic                               sh_push,
    input logic                               sh_full,
    input logic                               head_valid,
    input logic                               view_own,
    input logic                               view_behind,
    input logic [                        7:0] head_hw,
    input logic [          `BR_FTQ_PTR_W-1:0] u1_ptr,
    input logic                               u1_seek,
    input logic                               stop_pending
);

  localparam int LANES = `BR_LANES;
  localparam int VA_W = `BR_VA_W;
  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int DEPTH = `BR_FTQ_DEPTH;

  // Our own copy of every block's bounds: start and the PC where the next
  // instruction start falls into the following block. A squash ends the
  // block just past its kept instruction.
  logic [VA_W-1:0] bound_start[DEPTH];
  logic [VA_W-1:0] bound_end[DEPTH];

  // A squash may name the block stored from the P2 register in its cycle
  wire [VA_W-1:0] sq_start = (p2_valid && (p2_ptr == sq_ptr)) ? p2_start :
      bound_start[sq_ptr[IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      bound_start[p2_ptr[IDX_W-1:0]] <= p2_start;
      bound_end[p2_ptr[IDX_W-1:0]]   <= {p2_start[VA_W-1:5], 5'b0} + {p2_end_rel, 1'b0};
    end
    if (sq_valid) begin
      bound_end[sq_ptr[IDX_W-1:0]] <= {sq_start[VA_W-1:5], 5'b0} +
          {sq_rel, 1'b0} + {sq_keep, 1'b0};
    end
  end

  // Stream starts. The probe and the dispatch start a new stream behind
  // every taken end and every squash, whatever its source, and the dispatch
  // then plans that block from the probe result. U1 may seek past a block
  // only when the block before it has neither, because only then does the
  // decoder's stretch carry on into it.
  logic [DEPTH-1:0] break_copy;

  always_ff @(posedge clk) begin
    if (p2_valid) break_copy[p2_ptr[IDX_W-1:0]] <= p2_taken;
    if (sq_valid) break_copy[sq_ptr[IDX_W-1:0]] <= 1'b1;
  end

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    if (ptr[IDX_W-1:0] == DEPTH - 1) return {~ptr[PTR_W-1], {IDX_W{1'b0}}};
    return ptr + 1'b1;
  endfunction

  // The next block, or a later one when a pair crossing its block's end
  // covers every block between wholly (at most three)
  function automatic logic steps_over(logic [PTR_W-1:0] from_ptr, logic [VA_W-1:0] from_pc,
                                      logic [PTR_W-1:0] to_ptr, logic [VA_W-1:0] to_pc);
    logic [PTR_W-1:0] ptr;
    ptr = ptr_inc(from_ptr);
    for (int step = 0; step < 4; step++) begin
      if (ptr == to_ptr) return 1'b1;
      if (!(bound_start[ptr[IDX_W-1:0]] > from_pc && bound_end[ptr[IDX_W-1:0]] <= to_pc))
        return 1'b0;
      ptr = ptr_inc(ptr);
    end
    return 1'b0;
  endfunction

  // A stop moves U1 back to the stopping block, which is not a step
  a_seek_inside_stretch :
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && !$past(
      stop_pending
  ) && u1_seek && (u1_ptr == ptr_inc(
      $past(u1_ptr)
  )) |-> !break_copy[$past(
      u1_ptr[IDX_W-1:0]
  )])
  else br_sva_pkg::fail($sformatf("%m"), $sformatf("U1 seeks past %h, which starts a stream", $sampled(u1_ptr)));

  // Lanes fill from 0
  genvar k;
  generate
    for (k = 1; k < LANES; k++) begin : g_lane
      wire [ VA_W-1:0] pc = u3_pc[k*VA_W+:VA_W];
      wire [ VA_W-1:0] pc_before = u3_pc[(k-1)*VA_W+:VA_W];
      wire [PTR_W-1:0] ptr = u3_ptr[k*PTR_W+:PTR_W];
      wire [PTR_W-1:0] ptr_before = u3_ptr[(k-1)*PTR_W+:PTR_W];

      a_packed :
      assert property (@(posedge clk) disable iff (rst) u3_valid[k] |-> u3_valid[k-1])
      else
        br_sva_pkg::fail($sformatf("%m"), $sformatf("lane %0d valid without lane %0d", k, k - 1));

      // In order: same block and not behind, or a block further on with
      // every block between them covered wholly by the lane before
      a_order :
      assert property (@(posedge clk) disable iff (rst) u3_valid[k] |->
          (pc >= pc_before) && ((ptr == ptr_before) || steps_over(ptr_before, pc_before, ptr, pc)))
      else br_sva_pkg::fail($sformatf("%m"), $sformatf("lane %0d out of order", k));
    end

    // Every lane lies inside its block, so nothing past a taken end
    for (k = 0; k < LANES; k++) begin : g_bound
      wire [ VA_W-1:0] pc = u3_pc[k*VA_W+:VA_W];
      wire [IDX_W-1:0] idx = u3_ptr[k*PTR_W+:IDX_W];

      a_below_end :
      assert property (@(posedge clk) disable iff (rst) u3_valid[k] && !sq_valid |-> pc < bound_end[idx])
      else
        br_sva_pkg::fail($sformatf("%m"), $sformatf(
                         "lane %0d at %h past its block end %h", k, pc, bound_end[idx]));

      a_after_start :
      assert property (@(posedge clk) disable iff (rst) u3_valid[k] && !sq_valid |-> pc >= bound_start[idx])
      else
        br_sva_pkg::fail($sformatf("%m"), $sformatf("lane %0d at %h before its block start", k, pc
                         ));

      // A block spans at most two windows, also behind a taken end in the
      // extra window
      a_in_two_windows :
      assert property (@(posedge clk) disable iff (rst) u3_valid[k] && !sq_valid |->
          (pc[VA_W-1:5] - bound_start[idx][VA_W-1:5]) <= (VA_W - 5)'(1))
      else
        br_sva_pkg::fail($sformatf("%m"), $sformatf(
                         "lane %0d at %h past the second window of its block at %h", k, pc,
                         bound_start[idx]));
    end
  endgenerate

  // Handshakes
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !ul_valid && (u3_valid == '0) && !lm_valid && !pd_valid)
  else br_sva_pkg::fail($sformatf("%m"), "valid driven in reset");

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (rst) ud_ready |-> ud_valid)
  else br_sva_pkg::fail($sformatf("%m"), "ud_ready without a line");

  // A stream's first lookup goes out in P1 at the start of the block that
  // is stored next, and that block is the next P2 at the same pointer
  logic [DEPTH-1:0] spec_pending;
  logic [VA_W-1:0] spec_pc[DEPTH];

  always_ff @(posedge clk) begin
    if (rst || sq_valid) spec_pending <= '0;
    else begin
      if (p2_valid) spec_pending[p2_ptr[IDX_W-1:0]] <= 1'b0;
      if (spec_look) spec_pending[tail_ptr[IDX_W-1:0]] <= 1'b1;
    end
    if (spec_look) spec_pc[tail_ptr[IDX_W-1:0]] <= ul_pc;
  end

  a_spec_start :
  assert property (@(posedge clk) disable iff (rst) p2_valid && spec_pending[p2_ptr[IDX_W-1:0]]
      |-> p2_start == spec_pc[p2_ptr[IDX_W-1:0]])
  else
    br_sva_pkg::fail($sformatf("%m"), $sformatf("P1 lookup at %h, block %h stored at %h",
                     spec_pc[p2_ptr[IDX_W-1:0]], p2_ptr, p2_start));

  a_spec_in_p1 :
  assert property (@(posedge clk) disable iff (rst) spec_look |-> p1_valid)
  else br_sva_pkg::fail($sformatf("%m"), "P1 lookup without a block in P1");

  a_squash_no_lookup :
  assert property (@(posedge clk) disable iff (rst) sq_valid |-> !ul_valid)
  else br_sva_pkg::fail($sformatf("%m"), "lookup in a squash cycle");

  // The flush leaves our register one cycle after its squash, when every
  // line it drops is already dead in the shadow
  a_flush_after_squash :
  assert property (@(posedge clk) disable iff (rst) ud_flush |-> $past(sq_valid))
  else br_sva_pkg::fail($sformatf("%m"), "micro-op cache flush without a squash in the cycle before");

  a_flush_no_offer :
  assert property (@(posedge clk) disable iff (rst) ud_flush |-> u3_valid == '0)
  else br_sva_pkg::fail($sformatf("%m"), "U3 offered a line in a flush cycle");

  a_view_pick_one_hot :
  assert property (@(posedge clk) disable iff (rst) view_own != view_behind)
  else br_sva_pkg::fail($sformatf("%m"), "U3 view pick is not one-hot");

  a_shadow_room :
  assert property (@(posedge clk) disable iff (rst) sh_push |-> !sh_full)
  else br_sva_pkg::fail($sformatf("%m"), "shadow queue overflow");

  a_shadow_line :
  assert property (@(posedge clk) disable iff (rst) ud_valid |-> head_valid && (ud_pc[8:1] == head_hw))
  else
    br_sva_pkg::fail($sformatf("%m"), $sformatf("U3 line %h does not match the shadow head", ud_pc
                     ));

  a_lanes_from_line :
  assert property (@(posedge clk) disable iff (rst) (u3_valid != '0) |-> ud_valid)
  else br_sva_pkg::fail($sformatf("%m"), "lanes offered without a line");

  // The predecode request stays until a squash answers it
  a_pd_held :
  assert property (@(posedge clk) disable iff (rst) pd_valid && !sq_valid |=> pd_valid && $stable(
      pd_ptr
  ) && $stable(
      pd_rel
  ))
  else br_sva_pkg::fail($sformatf("%m"), "predecode request dropped");

  // A plain instruction that reaches a predicted-taken end, handed over in a
  // squash cycle of a younger block. Its predecode request goes out one
  // cycle late, which the unit test and the programs check. A squash that
  // names the block clears our taken copy, so the cover never counts a
  // rewritten end.
  logic [DEPTH-1:0] taken_copy;

  always_ff @(posedge clk) begin
    if (p2_valid) taken_copy[p2_ptr[IDX_W-1:0]] <= p2_taken;
    if (sq_valid) taken_copy[sq_ptr[IDX_W-1:0]] <= 1'b0;
  end

  function automatic logic ptr_older(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    if (a[PTR_W-1] == b[PTR_W-1]) return a[IDX_W-1:0] < b[IDX_W-1:0];
    return a[IDX_W-1:0] > b[IDX_W-1:0];
  endfunction

  function automatic logic plain_at_taken_end(input int lane);
    logic [`BR_UOP_W-1:0] uop;
    logic [VA_W-1:0] pc;
    logic [PTR_W-1:0] ptr;
    logic [6:0] opcode;
    uop = u3_uop[lane*`BR_UOP_W+:`BR_UOP_W];
    pc = u3_pc[lane*VA_W+:VA_W];
    ptr = u3_ptr[lane*PTR_W+:PTR_W];
    opcode = uop[6:0];
    if (!u3_valid[lane] || !uop[`BR_UOP_LAST] || uop[`BR_UOP_KIND] != 2'd0) return 1'b0;
    if (opcode == 7'b1100011 || opcode == 7'b1101111 || opcode == 7'b1100111) return 1'b0;
    return taken_copy[ptr[IDX_W-1:0]] && ptr_older(ptr, sq_ptr) &&
        (pc + (uop[`BR_UOP_RVC] ? 2 : 4) == bound_end[ptr[IDX_W-1:0]]);
  endfunction

  function automatic logic stale_in_squash();
    for (int lane = 0; lane < LANES; lane++) if (plain_at_taken_end(lane)) return 1'b1;
    return 1'b0;
  endfunction

  c_stale_end_in_squash :
  cover property (@(posedge clk) disable iff (rst) sq_valid && u3_ready &&
                  stale_in_squash());

endmodule

bind br_sel_uoc br_sel_uoc_checker u_br_sel_uoc_checker (
    .clk         (clk),
    .rst         (rst),
    .sq_valid    (sq_valid),
    .sq_ptr      (sq_ptr),
    .sq_rel      (sq_rel),
    .sq_keep     (sq_keep),
    .p1_valid    (p1_valid),
    .p2_valid    (p2_valid),
    .p2_ptr      (p2_ptr),
    .p2_start    (p2_start),
    .p2_end_rel  (p2_end_rel),
    .p2_taken    (p2_taken),
    .tail_ptr    (tail_ptr),
    .spec_look   (ul_valid && ul_ready && u1_start_reg),
    .ul_pc       (ul_pc),
    .ul_valid    (ul_valid),
    .ud_valid    (ud_valid),
    .ud_pc       (ud_pc),
    .ud_ready    (ud_ready),
    .ud_flush    (ud_flush),
    .lm_valid    (lm_valid),
    .pd_valid    (pd_valid),
    .pd_ptr      (pd_ptr),
    .pd_rel      (pd_rel),
    .u3_valid    (u3_valid),
    .u3_pc       (u3_pc),
    .u3_ptr      (u3_ptr),
    .u3_uop      (u3_uop),
    .u3_ready    (u3_ready),
    .sh_push     (u_cut.sh_push),
    .sh_full     (u_cut.sh_valid_reg[$high(u_cut.sh_valid_reg)]),
    .head_valid  (u_cut.head_valid),
    .view_own    (u_cut.view_own_reg),
    .view_behind (u_cut.view_behind_reg),
    .head_hw     (u_cut.head_hw),
    .u1_ptr      (u1_ptr_reg),
    .u1_seek     (u1_seek_reg),
    .stop_pending(stop_pending_reg)
);
