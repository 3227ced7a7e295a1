// Synthesized netlist from X: control outputs known once reset ends
`include "br_defs.vh"

module tb_reset_x;
  localparam int RESET_CYCLES = 10;
  localparam int CHECK_CYCLES = 400;

  reg clk = 0;
  reg rst = 1;

  wire [`BR_LANES-1:0] m_uop_valid;
  wire [`BR_LANES*`BR_UOP_W-1:0] m_uop_data;
  wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] m_uop_ftq;
  wire [`BR_LANES*`BR_VA_W-1:0] m_uop_pc;
  wire s_flush_ready;
  wire m_axi_arvalid;
  wire [`BR_AXI_ID_W-1:0] m_axi_arid;
  wire [`BR_PA_W-1:0] m_axi_araddr;
  wire [`BR_AXI_LEN_W-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_rready;
  wire s_probe_ready;
  wire m_probe_ack;
  wire m_walk_req_valid;
  wire [`BR_VPN_W-1:0] m_walk_req_vpn;
  wire [`BR_ASID_W-1:0] m_walk_req_asid;
  wire m_walk_req_src;
  wire s_reg_ready;
  wire s_reg_rvalid;
  wire [`BR_REG_DATA_W-1:0] s_reg_rdata;

  // Every input idle and known, rename and the L2 ready
  br_ifu u_dut (
      .clk(clk),
      .rst(rst),
      .m_uop_valid(m_uop_valid),
      .m_uop_data(m_uop_data),
      .m_uop_ftq(m_uop_ftq),
      .m_uop_pc(m_uop_pc),
      .m_uop_ready(1'b1),
      .iq_empty(1'b1),
      .s_redirect_valid(1'b0),
      .s_redirect_ftq({`BR_FTQ_IDX_W{1'b0}}),
      .s_redirect_offset({`BR_OFF_W{1'b0}}),
      .s_redirect_keep(1'b0),
      .s_redirect_target({`BR_XLEN{1'b0}}),
      .s_redirect_cause({`BR_CAUSE_RD_W{1'b0}}),
      .s_redirect_taken(1'b0),
      .s_redirect_type({`BR_BRT_W{1'b0}}),
      .s_redirect_rvc(1'b0),
      .s_commit_valid(1'b0),
      .s_commit_ftq({`BR_FTQ_IDX_W{1'b0}}),
      .s_commit_offset({`BR_OFF_W{1'b0}}),
      .s_commit_br_valid(1'b0),
      .s_commit_type({`BR_BRT_W{1'b0}}),
      .s_commit_rvc(1'b0),
      .s_commit_taken(1'b0),
      .s_commit_target({`BR_VA_W{1'b0}}),
      .s_commit_mispred(1'b0),
      .s_commit_stall(7'd0),
      .s_flush_valid(1'b0),
      .s_flush_ready(s_flush_ready),
      .s_flush_kind({`BR_FLUSH_W{1'b0}}),
      .s_flush_va_valid(1'b0),
      .s_flush_va({`BR_VA_W{1'b0}}),
      .s_flush_asid_valid(1'b0),
      .s_flush_asid({`BR_ASID_W{1'b0}}),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid({`BR_AXI_ID_W{1'b0}}),
      .m_axi_rdata({`BR_AXI_DATA_W{1'b0}}),
      .m_axi_rresp(2'b00),
      .m_axi_rlast(1'b0),
      .s_probe_valid(1'b0),
      .s_probe_ready(s_probe_ready),
      .s_probe_pa({`BR_LADDR_W{1'b0}}),
      .m_probe_ack(m_probe_ack),
      .m_walk_req_valid(m_walk_req_valid),
      .m_walk_req_ready(1'b1),
      .m_walk_req_vpn(m_walk_req_vpn),
      .m_walk_req_asid(m_walk_req_asid),
      .m_walk_req_src(m_walk_req_src),
      .s_walk_resp_valid(1'b0),
      .s_walk_resp_src(1'b0),
      .s_walk_resp_ppn({`BR_PPN_W{1'b0}}),
      .s_walk_resp_level({`BR_LVL_W{1'b0}}),
      .s_walk_resp_perm({`BR_PERM_W{1'b0}}),
      .s_walk_resp_pf(1'b0),
      .s_walk_resp_af(1'b0),
      .priv(`BR_PRIV_M),
      .satp({`BR_XLEN{1'b0}}),
      .s_reg_valid(1'b0),
      .s_reg_ready(s_reg_ready),
      .s_reg_write(1'b0),
      .s_reg_addr({`BR_REG_ADDR_W{1'b0}}),
      .s_reg_wdata({`BR_REG_DATA_W{1'b0}}),
      .s_reg_rvalid(s_reg_rvalid),
      .s_reg_rdata(s_reg_rdata)
  );

  always #5 clk = ~clk;

  // Valid, ready and the handshake controls of the AXI, walk and probe ports
  wire [`BR_LANES+7:0] controls = {
    m_uop_valid,
    s_flush_ready,
    m_axi_arvalid,
    m_axi_rready,
    s_probe_ready,
    m_probe_ack,
    m_walk_req_valid,
    s_reg_ready,
    s_reg_rvalid
  };

  int unknown_cycles = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 0;

    // The first cycle after reset counts too
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        if (unknown_cycles == 0) $display("cycle after reset with unknown controls: %b", controls);
        unknown_cycles++;
      end
    end

    if (unknown_cycles != 0) $fatal(1, "control outputs unknown in %0d of %0d cycles after reset", unknown_cycles, CHECK_CYCLES);
    $display("control outputs known in all %0d cycles after reset", CHECK_CYCLES);
    $finish;
  end
endmodule
