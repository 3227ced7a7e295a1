// Port-level handshake and invariant checks of br_ifu, bound by port names
`include "br_defs.vh"

module br_ifu_checker (
    input wire clk,
    input wire rst,

    input wire [              `BR_LANES-1:0] m_uop_valid,
    input wire [    `BR_LANES*`BR_UOP_W-1:0] m_uop_data,
    input wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] m_uop_ftq,
    input wire [     `BR_LANES*`BR_VA_W-1:0] m_uop_pc,
    input wire                               m_uop_ready,
    input wire                               iq_empty,

    input wire                      s_redirect_valid,
    input wire [ `BR_FTQ_IDX_W-1:0] s_redirect_ftq,
    input wire [     `BR_OFF_W-1:0] s_redirect_offset,
    input wire                      s_redirect_keep,
    input wire [      `BR_XLEN-1:0] s_redirect_target,
    input wire [`BR_CAUSE_RD_W-1:0] s_redirect_cause,
    input wire                      s_redirect_taken,
    input wire [     `BR_BRT_W-1:0] s_redirect_type,
    input wire                      s_redirect_rvc,

    input wire                     s_commit_valid,
    input wire [`BR_FTQ_IDX_W-1:0] s_commit_ftq,
    input wire [    `BR_OFF_W-1:0] s_commit_offset,
    input wire                     s_commit_br_valid,
    input wire [    `BR_BRT_W-1:0] s_commit_type,
    input wire                     s_commit_rvc,
    input wire                     s_commit_taken,
    input wire [     `BR_VA_W-1:0] s_commit_target,
    input wire                     s_commit_mispred,
    input wire [              6:0] s_commit_stall,

    input wire                   s_flush_valid,
    input wire                   s_flush_ready,
    input wire [`BR_FLUSH_W-1:0] s_flush_kind,
    input wire                   s_flush_va_valid,
    input wire [   `BR_VA_W-1:0] s_flush_va,
    input wire                   s_flush_asid_valid,
    input wire [ `BR_ASID_W-1:0] s_flush_asid,

    input wire                      m_axi_arvalid,
    input wire                      m_axi_arready,
    input wire [  `BR_AXI_ID_W-1:0] m_axi_arid,
    input wire [      `BR_PA_W-1:0] m_axi_araddr,
    input wire [ `BR_AXI_LEN_W-1:0] m_axi_arlen,
    input wire [               2:0] m_axi_arsize,
    input wire [               1:0] m_axi_arburst,
    input wire                      m_axi_rvalid,
    input wire                      m_axi_rready,
    input wire [  `BR_AXI_ID_W-1:0] m_axi_rid,
    input wire [`BR_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [               1:0] m_axi_rresp,
    input wire                      m_axi_rlast,

    input wire                   s_probe_valid,
    input wire                   s_probe_ready,
    input wire [`BR_LADDR_W-1:0] s_probe_pa,
    input wire                   m_probe_ack,

    input wire                  m_walk_req_valid,
    input wire                  m_walk_req_ready,
    input wire [ `BR_VPN_W-1:0] m_walk_req_vpn,
    input wire [`BR_ASID_W-1:0] m_walk_req_asid,
    input wire                  m_walk_req_src,
    input wire                  s_walk_resp_valid,
    input wire                  s_walk_resp_src,
    input wire [ `BR_PPN_W-1:0] s_walk_resp_ppn,
    input wire [ `BR_LVL_W-1:0] s_walk_resp_level,
    input wire [`BR_PERM_W-1:0] s_walk_resp_perm,
    input wire                  s_walk_resp_pf,
    input wire                  s_walk_resp_af,

    input wire [`BR_PRIV_W-1:0] priv,
    input wire [  `BR_XLEN-1:0] satp,

    input wire                      s_reg_valid,
    input wire                      s_reg_ready,
    input wire                      s_reg_write,
    input wire [`BR_REG_ADDR_W-1:0] s_reg_addr,
    input wire [`BR_REG_DATA_W-1:0] s_reg_wdata,
    input wire                      s_reg_rvalid,
    input wire [`BR_REG_DATA_W-1:0] s_reg_rdata
`ifndef BR_GATE_LEVEL
    ,
    input wire sel_uop_ready
`endif
);

  localparam [15:0] PROBE_ACK_BOUND = 16'd256;

  // Bookkeeping
  reg                                flush_hold;
  reg  [                        1:0] flush_age;
  reg                                probe_taken_1;
  reg                                probe_taken_2;
  reg  [                        7:0] probes_open;
  reg  [                       15:0] probe_age;
  reg  [                        1:0] walks_open                                       [0:1];
  reg                                reg_read_taken;
  reg                                uop_stalled;
  reg                                redirect_seen;
  reg  [              `BR_LANES-1:0] stalled_valid;
  reg  [    `BR_LANES*`BR_UOP_W-1:0] stalled_data;
  reg  [`BR_LANES*`BR_FTQ_IDX_W-1:0] stalled_ftq;
  reg  [     `BR_LANES*`BR_VA_W-1:0] stalled_pc;

  // Instructions the back end holds, by FTQ index and offset
  localparam INDICES = 1 << `BR_FTQ_IDX_W;
  localparam OFFSETS = 1 << `BR_OFF_W;
  localparam [1:0] INSN_NONE = 2'd0;
  localparam [1:0] INSN_HELD = 2'd1;
  localparam [1:0] INSN_REMOVED = 2'd2;

  reg     [              1:0] insn_state    [0:INDICES-1][0:OFFSETS-1];
  longint                     insn_order    [0:INDICES-1][0:OFFSETS-1];
  reg     [    `BR_VA_W-1:0] insn_pc       [0:INDICES-1][0:OFFSETS-1];
  longint                     uop_count;
  reg                         uop_received;
  reg                         block_seen;
  reg     [`BR_FTQ_IDX_W-1:0] block_ftq;

  wire [1:0] redirect_state = insn_state[s_redirect_ftq][s_redirect_offset];

  wire                               probe_take = s_probe_valid && s_probe_ready;
  wire                               walk_take = m_walk_req_valid && m_walk_req_ready;
  wire [              `BR_LANES-1:0] kept_lanes = m_uop_valid & stalled_valid;

  function automatic bit lanes_packed(input [`BR_LANES-1:0] valid);
    return (valid & (valid + 1'b1)) == 0;
  endfunction

  function automatic [`BR_LANES*`BR_UOP_W-1:0] valid_lanes(input [`BR_LANES-1:0] valid,
                                                           input [`BR_LANES*`BR_UOP_W-1:0] data);
    for (int i = 0; i < `BR_LANES; i++) if (!valid[i]) data[i*`BR_UOP_W+:`BR_UOP_W] = 0;
    return data;
  endfunction

  function automatic [`BR_LANES*`BR_VA_W-1:0] valid_lanes_pc(input [`BR_LANES-1:0] valid,
                                                             input [`BR_LANES*`BR_VA_W-1:0] pc);
    for (int i = 0; i < `BR_LANES; i++) if (!valid[i]) pc[i*`BR_VA_W+:`BR_VA_W] = 0;
    return pc;
  endfunction

  function automatic bit ftq_in_range(input [`BR_LANES-1:0] valid, input [`BR_LANES*`BR_FTQ_IDX_W-1:0] ftq);
    for (int i = 0; i < `BR_LANES; i++)
    if (valid[i] && ftq[i*`BR_FTQ_IDX_W+:`BR_FTQ_IDX_W] >= `BR_FTQ_DEPTH) return 0;
    return 1;
  endfunction

  function automatic bit lanes_kept(
      input [`BR_LANES-1:0] held, input [`BR_LANES-1:0] current, input [`BR_LANES*`BR_UOP_W-1:0] data_before,
      input [`BR_LANES*`BR_UOP_W-1:0] data_now, input [`BR_LANES*`BR_FTQ_IDX_W-1:0] ftq_before,
      input [`BR_LANES*`BR_FTQ_IDX_W-1:0] ftq_now, input [`BR_LANES*`BR_VA_W-1:0] pc_before,
      input [`BR_LANES*`BR_VA_W-1:0] pc_now);
    for (int i = 0; i < `BR_LANES; i++) begin
      if (held[i]) begin
        if (!current[i]) return 0;
        if (data_now[i*`BR_UOP_W+:`BR_UOP_W] != data_before[i*`BR_UOP_W+:`BR_UOP_W]) return 0;
        if (ftq_now[i*`BR_FTQ_IDX_W+:`BR_FTQ_IDX_W] != ftq_before[i*`BR_FTQ_IDX_W+:`BR_FTQ_IDX_W]) return 0;
        if (pc_now[i*`BR_VA_W+:`BR_VA_W] != pc_before[i*`BR_VA_W+:`BR_VA_W]) return 0;
      end
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      flush_hold <= 0;
      flush_age <= 0;
      walks_open[0] <= 0;
      walks_open[1] <= 0;
      uop_stalled <= 0;
      redirect_seen <= 0;
    end else begin
      // A flush raised with its redirect keeps the new path out until ready
      if (s_flush_ready) flush_hold <= 0;
      else if (s_flush_valid && s_redirect_valid) flush_hold <= 1;

      // Cycles since the request was raised, saturating
      if (!s_flush_valid || s_flush_ready) flush_age <= 0;
      else if (flush_age != 2'd3) flush_age <= flush_age + 1'b1;

      for (int s = 0; s < 2; s++)
      walks_open[s] <= walks_open[s] + (walk_take && m_walk_req_src == 1'(s)) -
                         (s_walk_resp_valid && s_walk_resp_src == 1'(s));

      uop_stalled <= m_uop_valid[0] && !m_uop_ready;
      redirect_seen <= s_redirect_valid;
      stalled_valid <= m_uop_valid;
      stalled_data <= m_uop_data;
      stalled_ftq <= m_uop_ftq;
      stalled_pc <= m_uop_pc;
    end
  end

  // Probe acknowledgements and read data owed over a reset. They move on
  // only in cycles outside reset, and a reset of more than OWED_RESET cycles
  // drops them.
  localparam int OWED_RESET = 8;
  int reset_run = 0;

  always @(posedge clk) begin
    reset_run <= rst ? reset_run + 1 : 0;
    if (!rst) begin
      probe_taken_1 <= probe_take;
      probe_taken_2 <= probe_taken_1;
      probes_open   <= probes_open + probe_take - m_probe_ack;
      if (probes_open == 0 || m_probe_ack) probe_age <= 0;
      else probe_age <= probe_age + 1'b1;
      reg_read_taken <= s_reg_valid && s_reg_ready && !s_reg_write;
    end else if (reset_run >= OWED_RESET) begin
      probe_taken_1 <= 0;
      probe_taken_2 <= 0;
      probes_open <= 0;
      probe_age <= 0;
      reg_read_taken <= 0;
    end
  end

  // Taken micro-ops and the instructions each redirect removes. Age is the
  // count of micro-ops taken, which needs no compare across the index wrap.
  // An index comes back only after its old block has left the queue, and
  // the first micro-op of the new block clears what the index held.
  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < INDICES; i++) for (int j = 0; j < OFFSETS; j++) insn_state[i][j] = INSN_NONE;
      uop_count = 0;
      uop_received = 0;
      block_seen = 0;
    end else if (s_redirect_valid) begin
      if (redirect_state == INSN_HELD) begin
        longint resolved;
        resolved = insn_order[s_redirect_ftq][s_redirect_offset];
        for (int i = 0; i < INDICES; i++) begin
          for (int j = 0; j < OFFSETS; j++) begin
            if (insn_state[i][j] == INSN_HELD &&
                (insn_order[i][j] > resolved || (!s_redirect_keep && insn_order[i][j] == resolved)))
              insn_state[i][j] = INSN_REMOVED;
          end
        end
      end
      block_seen = 0;
    end else if (m_uop_ready) begin
      for (int lane = 0; lane < `BR_LANES; lane++) begin
        if (m_uop_valid[lane]) begin
          bit [`BR_FTQ_IDX_W-1:0] ftq;
          bit [    `BR_OFF_W-1:0] offset;
          bit [     `BR_VA_W-1:0] pc;
          ftq = m_uop_ftq[lane*`BR_FTQ_IDX_W+:`BR_FTQ_IDX_W];
          pc = m_uop_pc[lane*`BR_VA_W+:`BR_VA_W];
          offset = pc[1+:`BR_OFF_W];
          if (!block_seen || ftq != block_ftq) begin
            for (int j = 0; j < OFFSETS; j++) insn_state[ftq][j] = INSN_NONE;
          end
          // A block spans at most two windows, so its index and an offset
          // name one instruction
          a_offset_unique :
          assert (insn_state[ftq][offset] != INSN_HELD || insn_pc[ftq][offset] == pc)
          else br_sva_pkg::fail($sformatf("%m"));
          block_seen = 1;
          block_ftq = ftq;
          uop_count++;
          insn_state[ftq][offset] = INSN_HELD;
          insn_order[ftq][offset] = uop_count;
          insn_pc[ftq][offset] = pc;
          uop_received = 1;
        end
      end
    end
  end

  // Reset: no valid and no ready while rst is high
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |-> (m_uop_valid == 0 && !s_flush_ready && !m_axi_arvalid && !m_axi_rready && !s_probe_ready &&
               !m_probe_ack && !m_walk_req_valid && !s_reg_ready && !s_reg_rvalid))
  else br_sva_pkg::fail($sformatf("%m"));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {
        m_uop_valid,
        s_flush_ready,
        m_axi_arvalid,
        m_axi_rready,
        s_probe_ready,
        m_probe_ack,
        m_walk_req_valid,
        s_reg_ready,
        s_reg_rvalid
      }
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  a_payload_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      valid_lanes(m_uop_valid, m_uop_data)
  ) && !$isunknown(
      valid_lanes_pc(m_uop_valid, m_uop_pc)
  ) && (!m_axi_arvalid || !$isunknown(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  )) && (!m_walk_req_valid || !$isunknown(
      {m_walk_req_vpn, m_walk_req_asid, m_walk_req_src}
  )) && (!s_reg_rvalid || !$isunknown(
      s_reg_rdata
  )))
  else br_sva_pkg::fail($sformatf("%m"));

  // Micro-op output
  a_uop_lanes_packed :
  assert property (@(posedge clk) disable iff (rst) lanes_packed(m_uop_valid))
  else br_sva_pkg::fail($sformatf("%m"));

  a_uop_ftq_range :
  assert property (@(posedge clk) disable iff (rst) ftq_in_range(m_uop_valid, m_uop_ftq))
  else br_sva_pkg::fail($sformatf("%m"));

  // A reset or a redirect drops the stalled lanes. The edge where a one-cycle
  // reset falls samples rst high while disable iff already sees it low.
  a_uop_stable :
  assert property (@(posedge clk) disable iff (rst) !rst && uop_stalled && !s_redirect_valid |-> lanes_kept(
      stalled_valid, m_uop_valid, stalled_data, m_uop_data, stalled_ftq, m_uop_ftq, stalled_pc, m_uop_pc
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  // Redirect mask
  a_uop_quiet_in_redirect :
  assert property (@(posedge clk) disable iff (rst) s_redirect_valid |-> m_uop_valid == 0)
  else br_sva_pkg::fail($sformatf("%m"));

  a_uop_quiet_after_redirect :
  assert property (@(posedge clk) disable iff (rst) redirect_seen |-> m_uop_valid == 0)
  else br_sva_pkg::fail($sformatf("%m"));

`ifndef BR_GATE_LEVEL
  // Nothing is popped from the micro-op queue while the lanes are masked
  a_queue_held_in_redirect :
  assert property (@(posedge clk) disable iff (rst) s_redirect_valid || redirect_seen |-> !sel_uop_ready)
  else br_sva_pkg::fail($sformatf("%m"));
`endif

  // The beat comes from the queue's output register, which loads only when
  // empty or taken, so a stalled beat is held whole and never grows
  a_uop_beat_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && uop_stalled && !s_redirect_valid |-> m_uop_valid == stalled_valid)
  else br_sva_pkg::fail($sformatf("%m"));

  a_uop_held_by_flush :
  assert property (@(posedge clk) disable iff (rst) flush_hold |-> m_uop_valid == 0)
  else br_sva_pkg::fail($sformatf("%m"));

  // Redirect and commit never name one block in one cycle
  a_commit_redirect_apart :
  assert property (@(posedge clk) disable iff (rst)
      !(s_commit_valid && s_redirect_valid && s_commit_ftq == s_redirect_ftq))
  else br_sva_pkg::fail($sformatf("%m"));

  // A redirect names an instruction the back end holds. The redirect after
  // reset names nothing and is exempt.
  a_redirect_not_removed :
  assert property (@(posedge clk) disable iff (rst) s_redirect_valid |-> redirect_state != INSN_REMOVED)
  else br_sva_pkg::fail($sformatf("%m"));

  a_redirect_received :
  assert property (@(posedge clk) disable iff (rst) s_redirect_valid && uop_received |-> redirect_state != INSN_NONE)
  else br_sva_pkg::fail($sformatf("%m"));

  // Flush
  a_flush_held :
  assert property (@(posedge clk) disable iff (rst)
      s_flush_valid && !s_flush_ready |=> s_flush_valid && $stable(
      s_flush_kind
  ) && $stable(
      s_flush_va_valid
  ) && $stable(
      s_flush_asid_valid
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  // Ready comes from a register of the units' done, so it rises two cycles
  // after the raise at the earliest, and only while the request is valid
  a_flush_ready_valid :
  assert property (@(posedge clk) disable iff (rst) s_flush_ready |-> s_flush_valid)
  else br_sva_pkg::fail($sformatf("%m"));

  a_flush_ready_late :
  assert property (@(posedge clk) disable iff (rst) s_flush_ready |-> flush_age >= 2'd2)
  else br_sva_pkg::fail($sformatf("%m"));

  // AXI read address
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> m_axi_arlen == 8'd1 && m_axi_arsize == `BR_AXI_SIZE_32B &&
                        m_axi_arburst == `BR_AXI_BURST_WRAP && m_axi_araddr[4:0] == 0 &&
                        m_axi_arid < `BR_IC_MSHRS)
  else br_sva_pkg::fail($sformatf("%m"));

  a_r_ready :
  assert property (@(posedge clk) !rst |-> m_axi_rready)
  else br_sva_pkg::fail($sformatf("%m"));

  a_r_held :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rid
  ) && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rlast
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  // Probes: one acknowledgement per accepted probe, within a bound. The
  // held checks here and on the register port sample rst in their
  // antecedents, because disable iff reads its current value, which has
  // already fallen at the last edge of a one-cycle reset. A request that
  // meets reset need not be held.
  a_probe_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_probe_valid && !s_probe_ready |=> s_probe_valid && $stable(
      s_probe_pa
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  a_probe_ack_owed :
  assert property (@(posedge clk) disable iff (rst) m_probe_ack |-> probes_open != 0)
  else br_sva_pkg::fail($sformatf("%m"));

  a_probe_ack_bound :
  assert property (@(posedge clk) disable iff (rst) probe_age < PROBE_ACK_BOUND)
  else br_sva_pkg::fail($sformatf("%m"));

  a_probe_ack_time :
  assert property (@(posedge clk) disable iff (rst) probe_take |-> ##2 m_probe_ack)
  else br_sva_pkg::fail($sformatf("%m"));

  a_probe_ack_taken :
  assert property (@(posedge clk) disable iff (rst) m_probe_ack |-> probe_taken_2)
  else br_sva_pkg::fail($sformatf("%m"));

  // Walks
  a_walk_held :
  assert property (@(posedge clk) disable iff (rst)
      m_walk_req_valid && !m_walk_req_ready |=> m_walk_req_valid && $stable(
      m_walk_req_vpn
  ) && $stable(
      m_walk_req_asid
  ) && $stable(
      m_walk_req_src
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  a_walk_one_each :
  assert property (@(posedge clk) disable iff (rst)
      walk_take |-> walks_open[m_walk_req_src] ==
                    ((s_walk_resp_valid && s_walk_resp_src == m_walk_req_src) ? 2'd1 : 2'd0))
  else br_sva_pkg::fail($sformatf("%m"));

  a_walk_resp_owed :
  assert property (@(posedge clk) disable iff (rst) s_walk_resp_valid |-> walks_open[s_walk_resp_src] != 0)
  else br_sva_pkg::fail($sformatf("%m"));

  // Register port
  a_reg_held :
  assert property (@(posedge clk) disable iff (rst) !rst && s_reg_valid && !s_reg_ready |=> s_reg_valid && $stable(
      s_reg_write
  ) && $stable(
      s_reg_addr
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  a_reg_rvalid :
  assert property (@(posedge clk) disable iff (rst) s_reg_rvalid == reg_read_taken)
  else br_sva_pkg::fail($sformatf("%m"));

  // Cover points
  c_full_beat :
  cover property (@(posedge clk) disable iff (rst) m_uop_ready && m_uop_valid == 8'hff);
  c_stalled_beat :
  cover property (@(posedge clk) disable iff (rst) m_uop_valid[0] && !m_uop_ready);
  c_redirect_dir :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && s_redirect_cause == 0);
  c_redirect_target :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && s_redirect_cause == 1);
  c_redirect_ret :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && s_redirect_cause == 2);
  c_redirect_misfetch :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && s_redirect_cause == 3);
  c_redirect_exc :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && s_redirect_cause == 4);
  c_redirect_xret :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && s_redirect_cause == 5);
  c_redirect_replay :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && s_redirect_cause == 6);
  c_redirect_on_stall :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && uop_stalled);
  c_flush_fence_i :
  cover property (@(posedge clk) disable iff (rst) s_flush_valid && s_flush_ready && s_flush_kind == 0);
  c_flush_sfence :
  cover property (@(posedge clk) disable iff (rst) s_flush_valid && s_flush_ready && s_flush_kind == 1);
  c_flush_satp :
  cover property (@(posedge clk) disable iff (rst) s_flush_valid && s_flush_ready && s_flush_kind == 2);
  c_probe_while_reading :
  cover property (@(posedge clk) disable iff (rst) probe_take && m_axi_rvalid);
  c_probe_while_delivering :
  cover property (@(posedge clk) disable iff (rst) probe_take && m_uop_valid[0]);
  c_read_error :
  cover property (@(posedge clk) disable iff (rst) m_axi_rvalid && m_axi_rresp != 0);
  c_beats_interleaved :
  cover property (@(posedge clk) disable iff (rst)
      m_axi_rvalid && m_axi_rready && !m_axi_rlast ##1 m_axi_rvalid && m_axi_rid != $past(
      m_axi_rid
  ));
  c_walk_fault :
  cover property (@(posedge clk) disable iff (rst) s_walk_resp_valid && (s_walk_resp_pf || s_walk_resp_af));
  c_walks_both :
  cover property (@(posedge clk) disable iff (rst) walks_open[0] != 0 && walks_open[1] != 0);
  c_exception_uop :
  cover property (@(posedge clk) disable iff (rst) m_uop_valid[0] && m_uop_data[57:56] == 2'd3);
  c_fused_uop :
  cover property (@(posedge clk) disable iff (rst) m_uop_valid[0] && m_uop_data[57:56] == 2'd2);

endmodule
