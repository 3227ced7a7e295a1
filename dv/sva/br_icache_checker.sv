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

    input logic pf_req_ready,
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
    input logic                         rd_valid,
    input logic                         replay,
    input logic                         fill_go,
    input logic                         fill_force,
    input logic [      `BR_LADDR_W-1:0] fill_line,
    input logic [            MSHRS-1:0] mshr_valid,
    input logic [            MSHRS-1:0] mshr_poisoned,
    input logic [MSHRS*`BR_LADDR_W-1:0] mshr_lines
);

  localparam int IDS = 1 << `BR_AXI_ID_W;

  logic [IDS-1:0] outstanding_reg;
  logic [IDS-1:0] second_beat_reg;
  logic [1:0] pending_reg;
  logic duplicate;
  logic fill_poisoned;
  logic fill_held;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire  = axi_rvalid && axi_rready;

  // Line ownership
  always_comb begin
    duplicate = 1'b0;
    fill_poisoned = 1'b0;
    fill_held = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (mshr_valid[i] && mshr_valid[j] &&
            (mshr_lines[i*`BR_LADDR_W+:`BR_LADDR_W] == mshr_lines[j*`BR_LADDR_W+:`BR_LADDR_W]))
          duplicate = 1'b1;
      end
      if (mshr_valid[i] && mshr_poisoned[i] &&
          (mshr_lines[i*`BR_LADDR_W+:`BR_LADDR_W] == fill_line))
        fill_poisoned = 1'b1;
      if (mshr_valid[i] && !mshr_poisoned[i] && (mshr_lines[i*`BR_LADDR_W+:`BR_LADDR_W] == fill_line))
        fill_held = 1'b1;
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
          !fencei_ready && !axi_arvalid && !axi_rready);

  // Demand port
  a_resp_has_request :
  assert property (@(posedge clk) disable iff (rst) dm_resp_valid |-> pending_reg != 0);
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (rst) pending_reg <= 2'd1);
  a_parked_not_ready :
  assert property (@(posedge clk) disable iff (rst) hold_valid_reg |-> !dm_req_ready);
  a_two_same_page :
  assert property (@(posedge clk) disable iff (rst)
      dm_req_valid && dm_req_two |-> dm_req_win[6:0] != 7'h7f);

  // AXI read address
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ));
  a_ar_fields :
  assert property (@(posedge clk) disable iff (rst)
      axi_arvalid |-> axi_arlen == 8'd1 && axi_arsize == `BR_AXI_SIZE_32B &&
          axi_arburst == `BR_AXI_BURST_WRAP && axi_araddr[4:0] == 5'd0 && axi_arid < MSHRS);
  a_ar_id_unique :
  assert property (@(posedge clk) disable iff (rst) ar_fire |-> !outstanding_reg[axi_arid]);
  a_rready_high :
  assert property (@(posedge clk) !rst |-> axi_rready);
  a_rlast_second :
  assert property (@(posedge clk) disable iff (rst)
      r_fire && outstanding_reg[axi_rid] |-> axi_rlast == second_beat_reg[axi_rid]);

  // MSHRs and fills
  a_mshr_unique :
  assert property (@(posedge clk) disable iff (rst) !duplicate);
  a_fill_not_poisoned :
  assert property (@(posedge clk) disable iff (rst) fill_go |-> !fill_poisoned);
  a_fill_held :
  assert property (@(posedge clk) disable iff (rst) fill_go |-> fill_held);
  a_fill_owns_macros :
  assert property (@(posedge clk) disable iff (rst) fill_go |-> !rd_valid);
  a_fill_bounded :
  assert property (@(posedge clk) disable iff (rst) fill_force && !replay |-> fill_go);

  // Probes
  a_probe_ack_two :
  assert property (@(posedge clk) disable iff (rst) probe_valid && probe_ready |-> ##2 probe_ack);
  a_probe_ack_caused :
  assert property (@(posedge clk) disable iff (rst) probe_ack |-> $past(
      probe_valid && probe_ready, 2
  ));

  c_probe_and_fill :
  cover property (@(posedge clk) disable iff (rst) probe_valid && probe_ready && fill_go);
  c_replay :
  cover property (@(posedge clk) disable iff (rst) replay);

endmodule

bind br_icache br_icache_checker #(.MSHRS(MSHRS)) u_br_icache_checker (.*);
