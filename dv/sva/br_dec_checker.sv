// Decoder checker: output hold, lane order, fetch-buffer bounds, predecode
`include "br_defs.vh"

module br_dec_checker #(
    parameter int LANES = `BR_DEC_WIDTH,
    parameter int FB_DEPTH = 8,
    parameter int CNT_W = 4,
    parameter int SLOTS = 18
) (
    input logic clk,
    input logic rst,

    // Squash or late miss on its way in, then the squash that the decoder
    // applies one cycle later
    input logic                     sq_arrive,
    input logic                     sq_valid,
    input logic [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input logic [    `BR_REL_W-1:0] sq_rel,
    input logic                     sq_keep,
    input logic                     sq_backend,
    input logic                     d1_run,
    input logic                     d1_pd_load,
    input logic                     d1_active,
    input logic                     d1_passed_brk,
    input logic                     d1_jump_end,
    input logic [        LANES-1:0] d1_ready,
    input logic [        LANES-1:0] d1_is32,
    input logic [(LANES+1)*SLOTS-1:0] d1_start,
    input logic                     d1_carry_chain,
    input logic [`BR_FTQ_PTR_W-1:0] d1_carry_ptr,
    input logic [     `BR_VA_W-1:0] d1_carry_end,
    input logic [`BR_FTQ_PTR_W-1:0] d1_head_ptr,
    input logic [     `BR_VA_W-1:0] d1_head_start,
    input logic                     d1_carry_leaves,
    input logic                     d1_carry_whole,
    input logic                     d1_carry_out,
    input logic                     d1_carry_pair,
    input logic                     d1_drop_raise,
    input logic                     d1_pd_out,
    input logic                     d1_superseded,

    input logic                     fb_push,
    input logic [`BR_FTQ_PTR_W-1:0] fb_ptr,
    input logic                     fb_drop,
    input logic                     fb_bypass,
    input logic                     fb_shift,
    input logic [              3:0] fb_space,
    input logic                     bv_valid,
    input logic                     bv_dead,
    input logic                     bv_moved,
    input logic [        LANES-1:0] d2_new,
    input logic                     dm_resp_valid,

    input logic [              LANES-1:0] d4_valid,
    input logic [    LANES*`BR_UOP_W-1:0] d4_uop,
    input logic [     LANES*`BR_VA_W-1:0] d4_pc,
    input logic [LANES*`BR_FTQ_PTR_W-1:0] d4_ptr,
    input logic                           d4_ready,

    input logic                     pd_valid,
    input logic [`BR_FTQ_PTR_W-1:0] pd_ptr,
    input logic [    `BR_REL_W-1:0] pd_rel,
    input logic [    `BR_REL_W-1:0] pd_end_rel,

    input logic [CNT_W-1:0] fb_count,
    input logic [CNT_W-1:0] fb_data_count,
    input logic [$clog2(FB_DEPTH)-1:0] fb_rd_ptr,
    input logic [FB_DEPTH-1:0] fb_head_sel,
    input logic [FB_DEPTH-1:0] fb_second_sel,
    input logic [FB_DEPTH-1:0] fb_third_sel,
    input logic [2:0] fb_stored,
    input logic [2:0] fb_held,
    input logic [      1:0] pop_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  `include "br_func.vh"

  // D4 holds its lanes until they are taken or squashed
  property p_d4_hold;
    // A reset sampled in the stall cycle clears D4 at the next edge
    !rst && (|d4_valid) && !d4_ready && !sq_valid |=> (d4_valid == $past(
        d4_valid
    )) && (d4_uop == $past(
        d4_uop
    )) && (d4_pc == $past(
        d4_pc
    )) && (d4_ptr == $past(
        d4_ptr
    ));
  endproperty
  a_d4_hold :
  assert property (p_d4_hold)
  else br_sva_pkg::fail($sformatf("%m"), "D4 changed while stalled");

  // Lanes fill from lane 0 with no hole
  a_d4_contiguous :
  assert property (((d4_valid + 1'b1) & d4_valid) == '0)
  else br_sva_pkg::fail($sformatf("%m"), $sformatf("D4 lanes not contiguous: %b", d4_valid));

  // Micro-op fields outside their kind. A compressed second instruction of
  // a pair can only be c.addi, c.addiw, c.srli, c.jr or c.jalr, so its FIMM
  // is a 6-bit immediate, a shift by 32 or zero.
  function automatic logic uop_fields_ok(input logic [`BR_UOP_W-1:0] uop);
    logic fused;
    logic [11:0] imm;
    fused = (uop[`BR_UOP_KIND] == `BR_KIND_FUSED);
    imm = uop[`BR_UOP_FIMM];
    if (uop[`BR_UOP_RSVD] != '0) return 1'b0;
    if (!fused) return !uop[`BR_UOP_BRVC];
    if (!uop[`BR_UOP_BRVC]) return 1'b1;
    case (uop[`BR_UOP_FKIND])
      `BR_FKIND_AUIPC_JR: return imm == 12'd0;
      `BR_FKIND_AUIPC_JALR: return (imm == 12'd0) && (uop[11:7] == 5'd1);
      `BR_FKIND_ZEXT_W: return (imm == 12'h020) && (uop[11:10] == 2'b01);
      default: return (imm[11:5] == '0) || (imm[11:5] == '1);
    endcase
  endfunction

  function automatic logic lanes_fields_ok(input logic [LANES-1:0] valid,
                                           input logic [LANES*`BR_UOP_W-1:0] uops);
    for (int k = 0; k < LANES; k++)
      if (valid[k] && !uop_fields_ok(uops[`BR_UOP_W*k+:`BR_UOP_W])) return 1'b0;
    return 1'b1;
  endfunction

  a_d4_fields :
  assert property (lanes_fields_ok(d4_valid, d4_uop))
  else br_sva_pkg::fail($sformatf("%m"), "D4 micro-op with a reserved bit or a BRVC its pair cannot have");

  function automatic logic any_short_tail(input logic [LANES-1:0] valid,
                                          input logic [LANES*`BR_UOP_W-1:0] uops);
    logic [`BR_UOP_W-1:0] uop;
    for (int k = 0; k < LANES; k++) begin
      uop = uops[`BR_UOP_W*k+:`BR_UOP_W];
      if (valid[k] && (uop[`BR_UOP_KIND] == `BR_KIND_FUSED) && uop[`BR_UOP_BRVC]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Descriptor FIFO bounds
  a_fb_overflow :
  assert property (fb_push |-> fb_space != 4'd0 || (sq_valid && sq_backend))
  else br_sva_pkg::fail($sformatf("%m"), "descriptor pushed into a full fetch buffer");

  a_fb_space :
  assert property (fb_space <= FB_DEPTH)
  else
    br_sva_pkg::fail($sformatf("%m"), $sformatf("fetch buffer space out of range: %0d", fb_space));

  a_fb_underflow :
  assert property (pop_count <= fb_count + fb_push)
  else br_sva_pkg::fail($sformatf("%m"), "fetch buffer popped past its last entry");

  // The one-hot read positions follow the read pointer
  function automatic logic [FB_DEPTH-1:0] position(input logic [$clog2(FB_DEPTH)-1:0] rd_ptr,
                                                    input int step);
    logic [FB_DEPTH-1:0] one_hot;
    one_hot = '0;
    one_hot[(int'(rd_ptr)+step)%FB_DEPTH] = 1'b1;
    return one_hot;
  endfunction

  a_fb_head_sel :
  assert property (fb_head_sel == position(fb_rd_ptr, 0) && fb_second_sel == position(fb_rd_ptr, 1) &&
                   fb_third_sel == position(fb_rd_ptr, 2))
  else br_sva_pkg::fail($sformatf("%m"), "one-hot read positions differ from the read pointer");

  a_fb_fill_flags :
  assert property (fb_stored == {fb_count > 2, fb_count > 1, fb_count != 0} &&
                   fb_held == {fb_data_count > 2, fb_data_count > 1, fb_data_count != 0})
  else br_sva_pkg::fail($sformatf("%m"), "stored or data flags differ from the counts");

  a_fb_pop_data :
  assert property (pop_count <= fb_data_count + dm_resp_valid)
  else br_sva_pkg::fail($sformatf("%m"), "fetch buffer entry popped before its data arrived");

  // Every response finds its descriptor, which is never pushed later. A
  // back-end squash on the bus is seen here one cycle later, so the check
  // looks at the cycle before.
  logic resp_last;
  logic resp_found_last;
  logic backend_last;

  always_ff @(posedge clk) begin
    resp_last       <= !rst && dm_resp_valid;
    resp_found_last <= (fb_data_count < fb_count) || fb_push;
    backend_last    <= sq_valid && sq_backend;
  end

  a_resp_has_desc :
  assert property (resp_last && !(sq_valid && sq_backend) && !backend_last |-> resp_found_last)
  else br_sva_pkg::fail($sformatf("%m"), "demand response with no descriptor waiting");

  // Behind a back-end squash only the new path's own read is answered
  a_resp_after_flush :
  assert property (dm_resp_valid && sq_valid && sq_backend |-> fb_push)
  else
    br_sva_pkg::fail($sformatf("%m"),
                     "demand response in the cycle after a back-end squash with no push");

  // D1 stands still while a squash is on its way in
  a_d1_squash_hold :
  assert property (sq_arrive || sq_valid |-> !d1_run)
  else br_sva_pkg::fail($sformatf("%m"), "D1 ran in a squash cycle or the one after");

  // A correction is never loaded in a squash cycle or the one after, so an
  // older squash always cancels it before it reaches the FTQ
  a_pd_not_in_squash :
  assert property (sq_arrive || sq_valid |=> !pd_valid)
  else br_sva_pkg::fail($sformatf("%m"), "predecode correction loaded while a squash was applied");

  // Predecode correction: a one-cycle request, at most once per block.
  // The FTQ drops a correction whose instruction the squash of the same
  // cycle removes, and a back-end redirect at the corrected instruction
  // drops it too. We count only the corrections it takes, because D1 finds
  // the same false end again on the block enqueued after such a squash.
  // The squash of a correction's cycle reaches us one cycle later, so the
  // bookkeeping runs one cycle behind the port.
  logic pd_last_valid;
  logic [`BR_FTQ_PTR_W-1:0] pd_last_ptr;
  logic [`BR_REL_W-1:0] pd_last_rel;
  logic push_last;
  logic [`BR_FTQ_PTR_W-1:0] push_last_ptr;

  always_ff @(posedge clk) begin
    pd_last_valid <= !rst && pd_valid;
    pd_last_ptr   <= pd_ptr;
    pd_last_rel   <= pd_rel;
    push_last     <= !rst && fb_push && !fb_drop;
    push_last_ptr <= fb_ptr;
  end

  logic pd_seen;
  logic [`BR_FTQ_PTR_W-1:0] pd_seen_ptr;
  logic [`BR_REL_W-1:0] pd_seen_rel;
  wire pd_dropped = sq_valid && br_squashed(
      pd_last_ptr, pd_last_rel, sq_ptr, sq_rel, sq_keep && !sq_backend
  );
  wire pd_taken = pd_last_valid && !pd_dropped;

  // The corrected block leaves with any squash that removes its
  // instruction. A push of an older block also ends it, because the
  // pointer only looks older once the queue has wrapped past the block.
  wire seen_squashed = sq_valid && br_squashed(
      pd_seen_ptr, pd_seen_rel, sq_ptr, sq_rel, sq_keep && !sq_backend
  );
  wire seen_passed = push_last && br_ptr_older(push_last_ptr, pd_seen_ptr);

  always_ff @(posedge clk) begin
    if (rst) pd_seen <= 1'b0;
    else if (pd_taken) begin
      pd_seen     <= 1'b1;
      pd_seen_ptr <= pd_last_ptr;
      pd_seen_rel <= pd_last_rel;
    end else if (seen_squashed || seen_passed) pd_seen <= 1'b0;
  end

  // Last correction dropped on the port, for the cover of its repeat
  logic pd_lost;
  logic [`BR_FTQ_PTR_W-1:0] pd_lost_ptr;
  always_ff @(posedge clk) begin
    if (rst) pd_lost <= 1'b0;
    else if (pd_last_valid && pd_dropped) begin
      pd_lost     <= 1'b1;
      pd_lost_ptr <= pd_last_ptr;
    end else if (pd_taken) pd_lost <= 1'b0;
  end

  a_pd_pulse :
  assert property (pd_valid |=> !pd_valid)
  else br_sva_pkg::fail($sformatf("%m"), "predecode request held for two cycles");

  // The squash keeps the named halfword, so it lies inside the new end
  a_pd_rel_below_end :
  assert property (pd_valid |-> pd_rel < pd_end_rel)
  else
    br_sva_pkg::fail($sformatf("%m"), $sformatf("predecode rel %0d not below its end %0d", pd_rel, pd_end_rel));

  // Lane starts are one-hot slot vectors. Up to the first lane that cannot
  // leave, each one lies one or two slots past the one in front of it.
  function automatic logic starts_follow(input logic [LANES-1:0] ready,
                                         input logic [LANES-1:0] is32,
                                         input logic [(LANES+1)*SLOTS-1:0] start);
    logic ok;
    ok = $onehot(start[0+:SLOTS]);
    for (int k = 0; k < LANES; k++) begin
      if (!ready[k]) break;
      if (start[SLOTS*(k+1)+:SLOTS] != start[SLOTS*k+:SLOTS] << (is32[k] ? 2 : 1)) ok = 1'b0;
      if (!$onehot(start[SLOTS*(k+1)+:SLOTS])) ok = 1'b0;
    end
    return ok;
  endfunction

  a_lane_starts :
  assert property (d1_run && d1_active |-> starts_follow(d1_ready, d1_is32, d1_start))
  else br_sva_pkg::fail($sformatf("%m"), "D1 lane start does not follow the instruction in front");

  // An instruction held across a correction leaves in one group with the
  // next read only when that read starts the block right after it, at its
  // end. The merge takes a D4 group whole, so a group that jumped over the
  // block after the held instruction would skip the cache path's code.
  a_carry_join :
  assert property (d1_carry_chain |-> d1_head_ptr == br_ptr_inc(d1_carry_ptr) &&
                   d1_head_start == d1_carry_end)
  else br_sva_pkg::fail($sformatf("%m"), "held instruction joined a read that does not follow it");

  // A held instruction without its upper half takes it from the read in
  // front of which it leaves, so that read must be the one that follows it
  a_carry_upper :
  assert property (d1_carry_leaves && !d1_carry_whole |-> d1_head_ptr == br_ptr_inc(d1_carry_ptr) &&
                   d1_head_start == d1_carry_end)
  else br_sva_pkg::fail($sformatf("%m"), "held instruction left without the read that holds its upper half");

  // A whole held instruction leaves on its own before D1 runs again
  a_carry_whole_first :
  assert property (d1_run |-> !d1_carry_whole)
  else br_sva_pkg::fail($sformatf("%m"), "D1 ran while a whole held instruction waited");

  a_pd_once :
  assert property (pd_last_valid |-> !(pd_seen && (pd_seen_ptr == pd_last_ptr)))
  else
    br_sva_pkg::fail($sformatf("%m"), $sformatf(
                     "second predecode correction for block %0d", pd_last_ptr));

  // The verdict comes exactly one cycle after each bypass push. A push seen
  // in a reset cycle comes from the selector's state before the reset, so
  // the cycle after a reset has no verdict.
  a_bv_follows_push :
  assert property (bv_valid == ($past(rst) ? 1'b0 : $past(fb_push && fb_bypass)))
  else br_sva_pkg::fail($sformatf("%m"), "bypass verdict without a bypass push in the cycle before");

  // Only a bypass read is answered in its push cycle, and it is never
  // pushed dead
  a_bypass_answer :
  assert property (fb_push && dm_resp_valid && ((fb_data_count == fb_count) ||
                   (sq_valid && sq_backend)) |-> fb_bypass)
  else br_sva_pkg::fail($sformatf("%m"), "a read answered in its push cycle is not a bypass read");

  a_bypass_live :
  assert property (fb_push && fb_bypass |-> !fb_drop)
  else br_sva_pkg::fail($sformatf("%m"), "bypass read pushed dead");

  // The fetch buffer shows a pushed head without its frame shift
  a_bypass_unshifted :
  assert property (fb_push && fb_bypass |-> !fb_shift)
  else br_sva_pkg::fail($sformatf("%m"), "bypass read pushed with a frame shift");

  // D1 never raises a correction on a bypass entry before its verdict is
  // in, and stands still in a cycle whose verdict changes the entry
  a_pd_not_before_verdict :
  assert property (pd_valid && $past(fb_push && fb_bypass) |-> pd_ptr != $past(fb_ptr))
  else br_sva_pkg::fail($sformatf("%m"), "correction on a bypass entry raised before its verdict");

  a_d1_verdict_hold :
  assert property (bv_moved |-> !d1_run)
  else br_sva_pkg::fail($sformatf("%m"), "D1 ran on a bypass entry that its verdict changed");

  // A head entry that the last instruction passed wholly and that ends taken
  // exactly where that jump or branch ends is a real taken end
  a_jump_end_no_pd :
  assert property (d1_run && d1_passed_brk && d1_jump_end |-> !d1_pd_load)
  else br_sva_pkg::fail($sformatf("%m"), "correction raised on a taken end at the end of a jump");

  // A front-end squash that drops the rest of the entered head entry lies
  // in that entry or in front of it. A younger squash point means that D1
  // judged its last instruction by a pointer that has wrapped.
  a_drop_head_reach :
  assert property (d1_drop_raise && fb_stored[0] |-> !br_ptr_older(d1_head_ptr, sq_ptr))
  else br_sva_pkg::fail($sformatf("%m"), $sformatf(
      "head entry %0d dropped by the younger squash at %0d", $sampled(d1_head_ptr), $sampled(sq_ptr)));

  // The decoder judges an override against the pointer of its outstanding
  // correction, which only holds while D1 stands still
  a_pd_out_still :
  assert property (d1_pd_out |-> !d1_run)
  else br_sva_pkg::fail($sformatf("%m"), "D1 ran while its correction was out");

  // Covers
  c_ov_superseded :
  cover property (d1_superseded);
  c_verdict_trim :
  cover property (bv_moved && !bv_dead && (|d2_new));
  c_verdict_drop :
  cover property (bv_dead && (|d2_new));
  c_d4_full :
  cover property (d4_valid == {LANES{1'b1}} && d4_ready);
  c_d4_short_tail :
  cover property (any_short_tail(d4_valid, d4_uop));
  c_d4_stall :
  cover property ((|d4_valid) && !d4_ready);
  c_pd :
  cover property (pd_valid);
  c_pop_two :
  cover property (pop_count == 2'd2);
  c_pop_three :
  cover property (pop_count == 2'd3);
  c_pd_load_squashed :
  cover property (sq_arrive && d1_pd_load);
  c_pd_fire_squashed :
  cover property (pd_last_valid && sq_valid &&
                  (sq_backend || (sq_ptr != pd_last_ptr) || (sq_rel != pd_last_rel)));
  c_pd_again :
  cover property (pd_taken && pd_lost && (pd_lost_ptr == pd_last_ptr));
  c_covered_jump_end :
  cover property (d1_run && d1_passed_brk && d1_jump_end);
  c_carry_join :
  cover property (d1_carry_chain);
  c_carry_pair_out :
  cover property (d1_carry_out && d1_carry_pair);
  c_carry_alone_out :
  cover property (d1_carry_out && !d1_carry_pair);

endmodule

bind br_dec br_dec_checker u_br_dec_checker (
    .clk          (clk),
    .rst          (rst),
    .sq_arrive    (sq_valid || dsq_miss),
    .sq_valid     (dsq_valid),
    .sq_ptr       (dsq_ptr),
    .sq_rel       (dsq_rel),
    .sq_keep      (dsq_keep),
    .sq_backend   (dsq_backend),
    .d1_run       (u_align.run),
    .d1_pd_load   (u_align.pd_load),
    .d1_active    (u_align.h0_active),
    .d1_passed_brk(u_align.h0_active && !u_align.n0_pos && !u_align.carry_valid_reg && u_align.brk_last0),
    .d1_jump_end  (u_align.last_jump_reg && u_align.h0_q_at0[0]),
    .d1_ready     (u_align.c_ready),
    .d1_is32      (u_align.c_is32),
    .d1_carry_chain(u_align.run && u_align.carry_valid_reg && u_align.grp_valid[1]),
    .d1_carry_ptr (u_align.carry_ptr_reg),
    .d1_carry_end (u_align.carry_pc_reg + ((u_align.carry_lo_reg[1:0] == 2'b11) ? 48'd4 : 48'd2)),
    .d1_head_ptr  (u_align.h0_ptr),
    .d1_head_start(u_align.h0_start),
    .d1_carry_leaves(u_align.run && u_align.carry_valid_reg && u_align.grp_valid[0]),
    .d1_carry_whole(u_align.carry_valid_reg && u_align.carry_full_reg),
    .d1_carry_out (u_align.carry_out),
    .d1_carry_pair(u_align.pd_pair_reg),
    .d1_drop_raise(u_align.drop_head_next && !u_align.drop_head_reg),
    .d1_pd_out    (u_align.pd_out_reg),
    .d1_superseded(u_align.ov_superseded),
    .d1_start     ({
      u_align.u_view.st_oh[6],
      u_align.u_view.st_oh[5],
      u_align.u_view.st_oh[4],
      u_align.u_view.st_oh[3],
      u_align.u_view.st_oh[2],
      u_align.u_view.st_oh[1],
      u_align.u_view.st_oh[0]
    }),
    .fb_push      (fb_push),
    .fb_ptr       (fb_ptr),
    .fb_drop      (fb_drop),
    .fb_bypass    (fb_bypass),
    .fb_shift     (fb_shift),
    .fb_space     (fb_space),
    .bv_valid     (bv_valid),
    .bv_dead      (u_fetchbuf.bv_redo),
    .bv_moved     (bv_moved),
    .d2_new       (u_align.d2_new_reg & u_align.d2_valid_reg),
    .dm_resp_valid(dm_resp_valid),
    .d4_valid     (d4_valid),
    .d4_uop       (d4_uop),
    .d4_pc        (d4_pc),
    .d4_ptr       (d4_ptr),
    .d4_ready     (d4_ready),
    .pd_valid     (pd_valid),
    .pd_ptr       (pd_ptr),
    .pd_rel       (pd_rel),
    .pd_end_rel   (pd_end_rel),
    .fb_count     (fb_count),
    .fb_data_count(u_fetchbuf.data_count_reg),
    .fb_rd_ptr    (u_fetchbuf.rd_ptr_reg),
    .fb_head_sel  (u_fetchbuf.head_sel_reg),
    .fb_second_sel(u_fetchbuf.second_sel_reg),
    .fb_third_sel (u_fetchbuf.third_sel_reg),
    .fb_stored    (u_fetchbuf.stored_reg),
    .fb_held      (u_fetchbuf.held_reg),
    .pop_count    (pop_count)
);
