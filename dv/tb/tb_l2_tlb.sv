// L2 TLB model: walks the program's own page tables
`include "br_defs.vh"

module tb_l2_tlb (
    input wire clk,
    input wire rst,

    input  wire                  m_walk_req_valid,
    output reg                   m_walk_req_ready,
    input  wire [ `BR_VPN_W-1:0] m_walk_req_vpn,
    input  wire [`BR_ASID_W-1:0] m_walk_req_asid,
    input  wire                  m_walk_req_src,
    output reg                   s_walk_resp_valid,
    output reg                   s_walk_resp_src,
    output reg  [ `BR_PPN_W-1:0] s_walk_resp_ppn,
    output reg  [ `BR_LVL_W-1:0] s_walk_resp_level,
    output reg  [`BR_PERM_W-1:0] s_walk_resp_perm,
    output reg                   s_walk_resp_pf,
    output reg                   s_walk_resp_af,

    input wire [`BR_XLEN-1:0] satp
);
  import tb_pkg::*;
  import tb_scoreboard_pkg::*;

  typedef struct packed {
    bit        src;
    bit [31:0] ppn;
    bit [1:0]  level;
    bit [6:0]  perm;
    bit        pf;
    bit        af;
    longint    due;
  } walk_t;

  tb_random rng;
  walk_t walks[$];
  bit busy[2];
  longint walks_done;
  longint walk_faults;
  bit request_waiting;
  longint request_first;
  bit [63:0] satp_seen;
  longint satp_changed;
  longint walks_stale;

  function automatic void accept_walk();
    walk_t w;
    bit [43:0] ppn;
    string seen;
    seen = $sformatf("src %0d vpn %h asid %h", m_walk_req_src, m_walk_req_vpn, m_walk_req_asid);
    board.check(!busy[m_walk_req_src], "second walk from one requester", "one outstanding per requester",
                seen);
    busy[m_walk_req_src] = 1;
    w = '0;
    w.src = m_walk_req_src;

    // We walk with the satp of the accepting cycle. A request already offered
    // when satp changed belongs to the old space, and the front end must drop
    // its answer, so it is walked with the new satp all the same and only
    // counted. Any later request must carry the ASID it is walked with.
    if (request_first > satp_changed) begin
      board.check(m_walk_req_asid == satp[59:44], "walk ASID is not satp.ASID", $sformatf(
                  "asid %h", satp[59:44]), seen);
      board.check(satp[63:60] == 4'd8 || satp[63:60] == 4'd9, "walk with translation off",
                  "satp mode Sv39 or Sv48", $sformatf("satp %h", satp));
    end else begin
      walks_stale++;
    end
    if (satp[63:60] == 4'd8 || satp[63:60] == 4'd9) begin
      page_walk(satp, m_walk_req_vpn, ppn, w.level, w.perm, w.pf, w.af);
    end else begin
      w.pf = 1;
    end
    w.ppn = ppn[31:0];
    if (w.pf || w.af) begin
      w.ppn   = 0;
      w.level = 0;
      w.perm  = 0;
      walk_faults++;
    end
    w.due = cycle + longint'(rng.range(knob_walk_min, knob_walk_max));
    walks.push_back(w);
  endfunction

  always @(posedge clk) begin
    if (rng == null) rng = new(seed, 32'h0000_71b0);
    if (rst) begin
      // The L2 TLB belongs to the core and forgets walks of a reset front end
      walks.delete();
      busy[0] = 0;
      busy[1] = 0;
      request_waiting = 0;
      satp_seen = satp;
      satp_changed = cycle;
      m_walk_req_ready <= 0;
      s_walk_resp_valid <= 0;
      s_walk_resp_src <= 0;
      s_walk_resp_ppn <= 0;
      s_walk_resp_level <= 0;
      s_walk_resp_perm <= 0;
      s_walk_resp_pf <= 0;
      s_walk_resp_af <= 0;
    end else begin
      if (satp != satp_seen) begin
        satp_seen = satp;
        satp_changed = cycle;
      end
      if (m_walk_req_valid && !request_waiting) request_first = cycle;
      request_waiting = m_walk_req_valid && !m_walk_req_ready;
      if (m_walk_req_valid && m_walk_req_ready) accept_walk();
      m_walk_req_ready  <= rng.percent(knob_walk_ready);

      // Any due walk may answer first
      s_walk_resp_valid <= 0;
      if (walks.size() > 0) begin
        int choices[$];
        choices.delete();
        foreach (walks[i]) if (walks[i].due <= cycle) choices.push_back(i);
        if (choices.size() > 0) begin
          int pick;
          walk_t w;
          pick = choices[rng.range(0, choices.size()-1)];
          w = walks[pick];
          walks.delete(pick);
          busy[w.src] = 0;
          walks_done++;
          s_walk_resp_valid <= 1;
          s_walk_resp_src <= w.src;
          s_walk_resp_ppn <= w.ppn;
          s_walk_resp_level <= w.level;
          s_walk_resp_perm <= w.perm;
          s_walk_resp_pf <= w.pf;
          s_walk_resp_af <= w.af;
        end
      end
    end
  end

  final $display("  walks offered before a satp change and walked after it %0d", walks_stale);

endmodule
