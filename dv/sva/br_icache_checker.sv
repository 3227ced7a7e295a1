// Bound checker for the instruction cache
`include "br_defs.vh"

module br_icache_checker #(
    parameter int MSHRS = `BR_IC_MSHRS
) (
    input logic clk,
    input logic rst,

    input logic                   dm_req_valid,
    input logic                   dm_req_ready,
    input logic [`BR_WADDR_W-1:0] dm_req_win,
    input logic                   dm_req_two,
    input logic                   dm_kill,
    input logic                   dm_resp_valid,

    input logic                   pf_req_valid,
    input logic                   pf_req_ready,
    input logic [`BR_LADDR_W-1:0] pf_req_pa,
    input logic probe_valid,
    input logic probe_ready,
    input logic probe_ack,
    input logic fencei_ready,

    input logic                     axi_arvalid,
    input logic                     axi_arready,
    input logic [ `BR_AXI_ID_W-1:0] axi_arid,
    input logic [     `BR_PA_W-1:0] axi_araddr,
    input logic [`BR_AXI_LEN_W-1:0] axi_arlen,
    input logic [              2:0] axi_arsize,
    input logic [              1:0] axi_arburst,
    input logic                     axi_rvalid,
    input logic                     axi_rready,
    input logic [ `BR_AXI_ID_W-1:0] axi_rid,
    input logic                     axi_rlast,

    input logic                         hold_valid_reg,
    input logic                         hold_valid_next,
    input logic                         hold_wait_reg,
    input logic [      `BR_WADDR_W-1:0] req_win_reg,
    input logic                         req_two_reg,
    input logic                         sq_valid,
    input logic [         `BR_VA_W-1:0] sq_target,
    input logic [        `BR_VPN_W-1:0] look_vpn_reg,
    input logic                         f1_valid,
    input logic                         next_read_new,
    input logic [        `BR_VPN_W-1:0] next_read_vpn,
    input logic                         pmp_update,
    input logic                         kept_valid_reg,
    input logic                         kept_new_reg,
    input logic                         f1_port,
    input logic                         f1_repage,
    input logic                         f2_respond,
    input logic                         f2_faulted,
    input logic [      `BR_FAULT_W-1:0] f2_fault_reg,
    input logic [                  3:0] f2_err_fault,
    input logic                         resp_valid_reg,
    input logic [                  3:0] resp_fault_reg,
    input logic                         f2_valid_reg,
    input logic                         f2_miss,
    input logic                         dm0_valid,
    input logic                         dm1_valid,
    input logic                         dm_no_room,
    input logic                         dm_owed_reg,
    input logic                         pf_check_valid_reg,
    input logic                         pf_alloc_valid_reg,
    input logic                         pf_alloc_go,
    input logic [      `BR_LADDR_W-1:0] pf_alloc_pa_reg,
    input logic                         pf_alloc_filled,
    input logic                         pf_room,
    input logic                         pf_set_busy,
    input logic [      `BR_IC_WAYS-1:0] victim_mask,
    input logic [     `BR_IC_WAY_W-1:0] victim_way,
    input logic                         rd_valid,
    input logic                         replay,
    input logic                         fill_go,
    input logic                         fill_force,
    input logic                         fill_req,
    input logic                         fill_poisoned,
    input logic                         fill_set_valid,
    input logic [      `BR_LADDR_W-1:0] fill_line,
    input logic [     `BR_IC_WAY_W-1:0] fill_way,
    input logic [            MSHRS-1:0] mshr_valid,
    input logic [            MSHRS-1:0] mshr_poisoned,
    input logic [MSHRS*`BR_LADDR_W-1:0] mshr_lines,
    input logic [            MSHRS-1:0] mshr_way_valid,
    input logic [MSHRS*`BR_IC_WAY_W-1:0] mshr_ways
);

  localparam int IDS = 1 << `BR_AXI_ID_W;

  logic [IDS-1:0] outstanding_reg;
  logic [IDS-1:0] second_beat_reg;
  logic [1:0] pending_reg;
  logic duplicate;
  logic ar_fire;
  logic r_fire;
  logic pf_alloc_held;
  logic way_shared;
  logic set_over;
  int set_most;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire  = axi_rvalid && axi_rready;

  // Line ownership, the fill register counting as one more holder
  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (mshr_valid[i] && mshr_valid[j] &&
            (mshr_lines[i*`BR_LADDR_W+:`BR_LADDR_W] == mshr_lines[j*`BR_LADDR_W+:`BR_LADDR_W]))
          duplicate = 1'b1;
      end
      if (mshr_valid[i] && fill_req && (mshr_lines[i*`BR_LADDR_W+:`BR_LADDR_W] == fill_line))
        duplicate = 1'b1;
    end
  end

  // Ways and sets of the lines in flight
  always_comb begin
    way_shared = 1'b0;
    set_over = 1'b0;
    set_most = 0;
    for (int i = 0; i < MSHRS; i++) begin
      int same_set;
      same_set = 0;
      if (mshr_valid[i] && fill_req &&
          (mshr_lines[i*`BR_LADDR_W+:`BR_IC_SET_W] == fill_line[`BR_IC_SET_W-1:0])) begin
        same_set++;
        if (mshr_way_valid[i] && (mshr_ways[i*`BR_IC_WAY_W+:`BR_IC_WAY_W] == fill_way))
          way_shared = 1'b1;
      end
      for (int j = 0; j < MSHRS; j++) begin
        if (mshr_valid[i] && mshr_valid[j] && (mshr_lines[i*`BR_LADDR_W+:`BR_IC_SET_W] ==
                                               mshr_lines[j*`BR_LADDR_W+:`BR_IC_SET_W])) begin
          same_set++;
          if (j > i && mshr_way_valid[i] && mshr_way_valid[j] &&
              (mshr_ways[i*`BR_IC_WAY_W+:`BR_IC_WAY_W] == mshr_ways[j*`BR_IC_WAY_W+:`BR_IC_WAY_W]))
            way_shared = 1'b1;
        end
      end
      if (same_set > `BR_IC_WAYS) set_over = 1'b1;
      if (same_set > set_most) set_most = same_set;
    end
  end

  always_comb begin
    pf_alloc_held = fill_req && (fill_line == pf_alloc_pa_reg);
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i] && (mshr_lines[i*`BR_LADDR_W+:`BR_LADDR_W] == pf_alloc_pa_reg))
        pf_alloc_held = 1'b1;
    end
  end

  // Outstanding reads and their beats, forgotten at reset
  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= '0;
      second_beat_reg <= '0;
    end else begin
      if (r_fire && outstanding_reg[axi_rid]) begin
        if (axi_rlast) begin
          outstanding_reg[axi_rid] <= 1'b0;
          second_beat_reg[axi_rid] <= 1'b0;
        end else begin
          second_beat_reg[axi_rid] <= 1'b1;
        end
      end
      if (ar_fire) outstanding_reg[axi_arid] <= 1'b1;
    end
  end

  // Demand requests without a response yet
  always_ff @(posedge clk) begin
    if (rst) pending_reg <= '0;
    else if (dm_kill) pending_reg <= {1'b0, dm_req_valid && dm_req_ready};
    else pending_reg <= pending_reg + (dm_req_valid && dm_req_ready) - dm_resp_valid;
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |-> !dm_req_ready && !dm_resp_valid && !pf_req_ready && !probe_ready && !probe_ack &&
          !fencei_ready && !axi_arvalid && !axi_rready)
  else br_sva_pkg::fail($sformatf("%m"));

  // Demand port
  a_resp_has_request :
  assert property (@(posedge clk) disable iff (rst) dm_resp_valid |-> pending_reg != 0)
  else br_sva_pkg::fail($sformatf("%m"));
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (rst) pending_reg <= 2'd1)
  else br_sva_pkg::fail($sformatf("%m"));
  a_parked_not_ready :
  assert property (@(posedge clk) disable iff (rst) hold_valid_reg |-> !dm_req_ready)
  else br_sva_pkg::fail($sformatf("%m"));
  a_two_same_page :
  assert property (@(posedge clk) disable iff (rst)
      dm_req_valid && dm_req_two |-> dm_req_win[6:0] != 7'h7f)
  else br_sva_pkg::fail($sformatf("%m"));

  // Response registers against F2's own decode
  a_resp_valid_f2 :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> resp_valid_reg == (f2_respond || $past(
      replay
  )))
  else br_sva_pkg::fail($sformatf("%m"));
  a_resp_fault_f2 :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && f2_respond |-> resp_fault_reg ==
      (f2_faulted ? {req_two_reg ? f2_fault_reg : `BR_FAULT_NONE, f2_fault_reg} : f2_err_fault))
  else br_sva_pkg::fail($sformatf("%m"));

  // Page register
  a_retry_finds_page :
  assert property (@(posedge clk) disable iff (rst)
      hold_valid_reg && !hold_wait_reg |-> look_vpn_reg == req_win_reg[`BR_WADDR_W-1:7])
  else br_sva_pkg::fail($sformatf("%m"));
  a_squash_page :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $past(
      sq_valid && !hold_valid_next
  ) |-> look_vpn_reg == $past(
      sq_target[`BR_VA_W-1:12]
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  a_next_read_page :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $past(
      !f1_valid && !hold_valid_next && !sq_valid && next_read_new
  ) |-> look_vpn_reg == $past(
      next_read_vpn
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  a_kept_ends :
  assert property (@(posedge clk) disable iff (rst)
      $past(sq_valid || pmp_update) |-> !kept_valid_reg && !kept_new_reg)
  else br_sva_pkg::fail($sformatf("%m"));

  // AXI read address
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ))
  else br_sva_pkg::fail($sformatf("%m"));
  a_ar_fields :
  assert property (@(posedge clk) disable iff (rst)
      axi_arvalid |-> axi_arlen == 8'd1 && axi_arsize == `BR_AXI_SIZE_32B &&
          axi_arburst == `BR_AXI_BURST_WRAP && axi_araddr[4:0] == 5'd0 && axi_arid < MSHRS)
  else br_sva_pkg::fail($sformatf("%m"));
  a_ar_id_unique :
  assert property (@(posedge clk) disable iff (rst) ar_fire |-> !outstanding_reg[axi_arid])
  else br_sva_pkg::fail($sformatf("%m"));
  a_rready_high :
  assert property (@(posedge clk) !rst |-> axi_rready)
  else br_sva_pkg::fail($sformatf("%m"));
  a_rlast_second :
  assert property (@(posedge clk) disable iff (rst)
      r_fire && outstanding_reg[axi_rid] |-> axi_rlast == second_beat_reg[axi_rid])
  else br_sva_pkg::fail($sformatf("%m"));

  // Every read names an entry that holds its line
  a_ar_names_entry :
  assert property (@(posedge clk) disable iff (rst) ar_fire |=> mshr_valid[$past(axi_arid)])
  else br_sva_pkg::fail($sformatf("%m"));

  // Prefetch: the port's ready and the room flag come from registers, the
  // room flag is exact, and a prefetch waits while a demand miss is owed or
  // its set has no way left. Ready is high whenever a stage is free, and with
  // both stages full only when the second can allocate.
  a_pf_room_exact :
  assert property (@(posedge clk) disable iff (rst) pf_room == !(&mshr_valid))
  else br_sva_pkg::fail($sformatf("%m"));
  a_pf_waits_for_demand :
  assert property (@(posedge clk) disable iff (rst) dm_owed_reg |-> !pf_alloc_go)
  else br_sva_pkg::fail($sformatf("%m"));
  a_pf_ready_free_stage :
  assert property (@(posedge clk) disable iff (rst)
      !rst && (!pf_check_valid_reg || !pf_alloc_valid_reg) |-> pf_req_ready)
  else br_sva_pkg::fail($sformatf("%m"));
  a_pf_ready_full_stages :
  assert property (@(posedge clk) disable iff (rst)
      pf_req_ready && pf_check_valid_reg && pf_alloc_valid_reg |->
          pf_room && !dm_owed_reg && !pf_set_busy)
  else br_sva_pkg::fail($sformatf("%m"));
  // The antecedent samples rst too. disable iff reads its current value, which
  // has already fallen at the last edge of a one-cycle reset.
  a_pf_alloc_kept :
  assert property (@(posedge clk) disable iff (rst)
      !rst && pf_alloc_valid_reg && !(pf_room && !dm_owed_reg && !pf_set_busy) &&
          !pf_alloc_filled |=>
          pf_alloc_valid_reg && $stable(pf_alloc_pa_reg))
  else br_sva_pkg::fail($sformatf("%m"));

  // A victim is never a way that another line in flight to the set has
  // taken, while a way is left
  a_victim_unmasked :
  assert property (@(posedge clk) disable iff (rst) !rst && !$isunknown(
      {victim_mask, victim_way}
  ) && !(&victim_mask) |-> !victim_mask[victim_way])
  else br_sva_pkg::fail($sformatf("%m"));

  // MSHRs and fills
  a_mshr_unique :
  assert property (@(posedge clk) disable iff (rst) !duplicate)
  else br_sva_pkg::fail($sformatf("%m"));
  a_set_ways_unique :
  assert property (@(posedge clk) disable iff (rst) !way_shared)
  else br_sva_pkg::fail($sformatf("%m"));
  a_set_not_over :
  assert property (@(posedge clk) disable iff (rst) !set_over)
  else br_sva_pkg::fail($sformatf("%m"));
  a_fill_poisoned_invalid :
  assert property (@(posedge clk) disable iff (rst) fill_go && fill_poisoned |-> !fill_set_valid)
  else br_sva_pkg::fail($sformatf("%m"));
  a_fill_held :
  assert property (@(posedge clk) disable iff (rst) fill_go |-> fill_req)
  else br_sva_pkg::fail($sformatf("%m"));
  a_fill_kept :
  assert property (@(posedge clk) disable iff (rst)
      fill_req && !fill_go |=> fill_req && $stable(fill_line) && $stable(fill_way))
  else br_sva_pkg::fail($sformatf("%m"));
  a_fill_owns_macros :
  assert property (@(posedge clk) disable iff (rst) fill_go |-> !rd_valid)
  else br_sva_pkg::fail($sformatf("%m"));
  a_fill_bounded :
  assert property (@(posedge clk) disable iff (rst) fill_force && !replay |-> fill_go)
  else br_sva_pkg::fail($sformatf("%m"));

  // Probes
  a_probe_ack_two :
  assert property (@(posedge clk) disable iff (rst) probe_valid && probe_ready |-> ##2 probe_ack)
  else br_sva_pkg::fail($sformatf("%m"));

  // An acknowledgement is owed in the second cycle outside reset after its
  // probe, and a reset of more than OWED_RESET cycles drops it
  localparam int OWED_RESET = 8;
  int   reset_run = 0;
  logic owed_1 = 1'b0;
  logic owed_2 = 1'b0;

  always_ff @(posedge clk) begin
    reset_run <= rst ? reset_run + 1 : 0;
    if (!rst) begin
      owed_1 <= probe_valid && probe_ready;
      owed_2 <= owed_1;
    end else if (reset_run >= OWED_RESET) begin
      owed_1 <= 1'b0;
      owed_2 <= 1'b0;
    end
  end

  a_probe_ack_caused :
  assert property (@(posedge clk) !rst |-> probe_ack == owed_2)
  else br_sva_pkg::fail($sformatf("%m"));

  c_victim_masked :
  cover property (@(posedge clk) disable iff (rst) victim_mask != '0);
  c_pf_refused :
  cover property (@(posedge clk) disable iff (rst) pf_alloc_go && pf_room && pf_alloc_held);
  c_dm_owed :
  cover property (@(posedge clk) disable iff (rst) dm_owed_reg && pf_alloc_valid_reg);
  c_fill_poisoned :
  cover property (@(posedge clk) disable iff (rst) fill_go && fill_poisoned);
  c_probe_and_fill :
  cover property (@(posedge clk) disable iff (rst) probe_valid && probe_ready && fill_go);
  c_replay :
  cover property (@(posedge clk) disable iff (rst) replay);

  // MSHR wait of the first demand miss after each resteer: cycles from the
  // F2 cycle that found every MSHR busy to the F2 cycle of the lookup that
  // got one, or to the kill that ended it
  longint cycle_count = 0;
  logic after_resteer_reg = 1'b0;
  logic room_wait_reg = 1'b0;
  longint room_wait_start = 0;
  int resteer_misses = 0;
  int resteer_waits = 0;
  longint resteer_wait_sum = 0;
  longint resteer_wait_max = 0;

  function automatic void record_wait(longint length);
    resteer_wait_sum += length;
    if (length > resteer_wait_max) resteer_wait_max = length;
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (rst) begin
      after_resteer_reg <= 1'b0;
      room_wait_reg <= 1'b0;
    end else if (dm_kill) begin
      if (room_wait_reg) record_wait(cycle_count - room_wait_start);
      after_resteer_reg <= 1'b1;
      room_wait_reg <= 1'b0;
    end else if (f2_valid_reg) begin
      if (room_wait_reg && !(f2_miss && dm_no_room)) begin
        record_wait(cycle_count - room_wait_start);
        room_wait_reg <= 1'b0;
      end else if (after_resteer_reg && (dm0_valid || dm1_valid)) begin
        resteer_misses++;
        after_resteer_reg <= 1'b0;
        if (dm_no_room) begin
          resteer_waits++;
          room_wait_reg <= 1'b1;
          room_wait_start <= cycle_count;
        end
      end
    end
  end

  // Lines in flight to one set, and the misses that waited for a full set
  int set_peak = 0;
  longint pf_set_wait = 0;
  int dm_set_waits = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (set_most > set_peak) set_peak <= set_most;
      if (pf_alloc_valid_reg && pf_set_busy) pf_set_wait <= pf_set_wait + 1;
      if (f2_miss && dm_no_room && !(&mshr_valid)) dm_set_waits <= dm_set_waits + 1;
    end
  end

  // Demand requests held a cycle for their page
  int requests = 0;
  int repages = 0;
  always_ff @(posedge clk) begin
    if (!rst && f1_port) begin
      requests <= requests + 1;
      if (f1_repage) repages <= repages + 1;
    end
  end

  final begin
    if (requests > 0)
      $display("demand requests: %0d, %0d held a cycle for their page", requests, repages);
    if (set_peak >= `BR_IC_WAYS)
      $display(
          "%s: %0d lines in flight to one set, prefetches held %0d cycles, %0d %s",
          "instruction cache set limit",
          set_peak,
          pf_set_wait,
          dm_set_waits,
          "demand lookups refused with an MSHR free"
      );
    if (resteer_misses > 0)
      $display(
          "demand misses after a resteer: %0d, %0d waited for an MSHR, %0d cycles in all, at most %0d",
          resteer_misses,
          resteer_waits,
          resteer_wait_sum,
          resteer_wait_max
      );
  end

endmodule

bind br_icache br_icache_checker #(.MSHRS(MSHRS)) u_br_icache_checker (.*);
