// Bound assertions for br_itlb
`include "br_defs.vh"

module br_itlb_checker #(
    parameter ENTRIES = 48,
    parameter LEVELS  = 3
) (
    input logic clk,
    input logic rst,

    input logic [`BR_XLEN-1:0] satp,

    input logic                 dl_valid,
    input logic [`BR_VPN_W-1:0] dl_vpn,
    input logic                 dl_hit,
    input logic                 pl_valid,
    input logic [`BR_VPN_W-1:0] pl_vpn,
    input logic                 pl_hit,

    input logic                  m_walk_req_valid,
    input logic                  m_walk_req_ready,
    input logic [ `BR_VPN_W-1:0] m_walk_req_vpn,
    input logic [`BR_ASID_W-1:0] m_walk_req_asid,
    input logic                  m_walk_req_src,
    input logic                  s_walk_resp_valid,
    input logic                  s_walk_resp_src,

    input logic sfence_ready,
    input logic pmp_update,
    input logic satp_flush_ready,
    input logic flush,
    input logic flush_raised,
    input logic flush_window,

    input logic [           ENTRIES-1:0] dl_match,
    input logic [           ENTRIES-1:0] pl_match,
    input logic [           ENTRIES-1:0] entry_valid_reg,
    input logic [ ENTRIES*`BR_VPN_W-1:0] entry_vpn_reg,
    input logic [    ENTRIES*LEVELS-1:0] entry_ignore_reg,
    input logic [ENTRIES*`BR_ASID_W-1:0] entry_asid_reg,
    input logic [           ENTRIES-1:0] entry_global_reg,
    input logic [           ENTRIES-1:0] entry_sv48_reg,

    input logic [            1:0] pend_reg,
    input logic [            1:0] out_reg,
    input logic [            1:0] drop_reg,
    input logic [            1:0] fault_valid_reg,
    input logic [            1:0] lookup_walk,
    input logic [2*`BR_VPN_W-1:0] walk_vpn_reg,
    input logic                   fill,
    input logic                   fault_set,
    input logic                   resp_src
);

  localparam PART_W = 9;
  localparam TOP_LO = PART_W * LEVELS;

  // Failures, read by the testbench for its summary line
  int unsigned failures = 0;

  // Walks outstanding, counted from the ports alone
  logic [1:0] outstanding;
  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= 2'b00;
    end else begin
      if (m_walk_req_valid && m_walk_req_ready) outstanding[m_walk_req_src] <= 1'b1;
      if (s_walk_resp_valid) outstanding[s_walk_resp_src] <= 1'b0;
    end
  end

  // Walk request handshake
  a_req_stable :
  assert property (@(posedge clk) disable iff (rst)
    m_walk_req_valid && !m_walk_req_ready |=> m_walk_req_valid && $stable(
      m_walk_req_vpn
  ) && $stable(
      m_walk_req_asid
  ) && $stable(
      m_walk_req_src
  ))
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_one_walk_each :
  assert property (@(posedge clk) disable iff (rst) m_walk_req_valid |-> !outstanding[m_walk_req_src])
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_resp_expected :
  assert property (@(posedge clk) disable iff (rst) s_walk_resp_valid |-> outstanding[s_walk_resp_src])
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !m_walk_req_valid && !sfence_ready && !satp_flush_ready)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // A miss with no walk of its own starts one
  a_miss_walks_demand :
  assert property (@(posedge clk) disable iff (rst)
    lookup_walk[0] && !pend_reg[0] && !out_reg[0] && !flush_window |=> pend_reg[0])
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_miss_walks_prefetch :
  assert property (@(posedge clk) disable iff (rst)
    lookup_walk[1] && !pend_reg[1] && !out_reg[1] && !flush_window |=> pend_reg[1])
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // Once a walk is answered the same lookup hits in the next cycle
  a_answer_hits_demand :
  assert property (@(posedge clk) disable iff (rst)
    (fill || fault_set) && resp_src == 1'b0 ##1
      dl_valid && dl_vpn == $past(
      walk_vpn_reg[0+:`BR_VPN_W]
  ) && $stable(
      satp
  ) |-> dl_hit)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_answer_hits_prefetch :
  assert property (@(posedge clk) disable iff (rst)
    (fill || fault_set) && resp_src == 1'b1 ##1
      pl_valid && pl_vpn == $past(
      walk_vpn_reg[`BR_VPN_W+:`BR_VPN_W]
  ) && $stable(
      satp
  ) |-> pl_hit)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // Internal walk state
  a_fault_idle :
  assert property (@(posedge clk) disable iff (rst)
    ((fault_valid_reg & (pend_reg | out_reg)) == 2'b00) && ((drop_reg & ~(pend_reg | out_reg)) == 2'b00) &&
      ((pend_reg & out_reg) == 2'b00))
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_no_fill_on_flush :
  assert property (@(posedge clk) disable iff (rst) flush_window |-> !fill && !fault_set)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // No walk starts from the raise of a flush until it completes
  a_no_walk_in_flush :
  assert property (@(posedge clk) disable iff (rst) flush_window |=> (pend_reg & ~$past(pend_reg)) == 2'b00)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // Walks in flight at a raise, followed from the ports and pend_reg. Their
  // responses must fill nothing and set no fault, two cycles after arrival.
  logic [1:0] stale;
  logic [1:0] stale_now;
  logic       stale_arrive;
  logic       stale_resp;
  assign stale_now = stale | ({2{flush_raised || flush}} & (pend_reg | outstanding));

  always_ff @(posedge clk) begin
    if (rst) begin
      stale        <= 2'b00;
      stale_arrive <= 1'b0;
      stale_resp   <= 1'b0;
    end else begin
      stale <= stale_now;
      if (s_walk_resp_valid) stale[s_walk_resp_src] <= 1'b0;
      stale_arrive <= s_walk_resp_valid && stale_now[s_walk_resp_src];
      stale_resp   <= stale_arrive;
    end
  end

  a_drop_in_flight :
  assert property (@(posedge clk) disable iff (rst) stale_resp |-> !fill && !fault_set)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_pmp_update_clears :
  assert property (@(posedge clk) disable iff (rst) pmp_update |-> !fill ##1 entry_valid_reg == '0)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // No multi-hit on either port
  a_onehot_demand :
  assert property (@(posedge clk) disable iff (rst) $onehot0(dl_match))
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_onehot_prefetch :
  assert property (@(posedge clk) disable iff (rst) $onehot0(pl_match))
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // No two valid entries overlap under one ASID
  logic overlap_found;
  always_comb begin
    overlap_found = 1'b0;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        logic [`BR_VPN_W-1:0] va;
        logic [`BR_VPN_W-1:0] vb;
        logic [   LEVELS-1:0] ignore;
        logic                 region;
        va = entry_vpn_reg[a*`BR_VPN_W+:`BR_VPN_W];
        vb = entry_vpn_reg[b*`BR_VPN_W+:`BR_VPN_W];
        ignore = entry_ignore_reg[a*LEVELS+:LEVELS] | entry_ignore_reg[b*LEVELS+:LEVELS];
        region = va[`BR_VPN_W-1:TOP_LO] == vb[`BR_VPN_W-1:TOP_LO];
        for (int p = 0; p < LEVELS; p++) begin
          if (!ignore[p] && va[p*PART_W+:PART_W] != vb[p*PART_W+:PART_W]) region = 1'b0;
        end
        if (entry_valid_reg[a] && entry_valid_reg[b] && region && entry_sv48_reg[a] == entry_sv48_reg[b] &&
            (entry_global_reg[a] || entry_global_reg[b] ||
             entry_asid_reg[a*`BR_ASID_W+:`BR_ASID_W] == entry_asid_reg[b*`BR_ASID_W+:`BR_ASID_W])) begin
          overlap_found = 1'b1;
        end
      end
    end
  end

  a_no_overlap :
  assert property (@(posedge clk) disable iff (rst) !overlap_found)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

endmodule

bind br_itlb br_itlb_checker u_br_itlb_checker (.*);
