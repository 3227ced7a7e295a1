// Brora-IFU top: decoupled predictor, fetch target queue, instruction
// cache with ITLB, decoder and micro-op queue. Units are joined by name.
`include "br_defs.vh"

module br_ifu (
    input wire clk,
    input wire rst,

    // Micro-ops to rename
    output wire [         `BR_LANES-1:0] m_uop_valid,
    output wire [`BR_LANES*`BR_UOP_W-1:0] m_uop_data,
    output wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] m_uop_ftq,
    output wire [`BR_LANES*`BR_VA_W-1:0] m_uop_pc,
    input  wire                          m_uop_ready,
    input  wire                          iq_empty,

    // Redirect
    input wire                      s_redirect_valid,
    input wire [`BR_FTQ_IDX_W-1:0]  s_redirect_ftq,
    input wire [    `BR_OFF_W-1:0]  s_redirect_offset,
    input wire                      s_redirect_keep,
    input wire [     `BR_XLEN-1:0]  s_redirect_target,
    input wire [`BR_CAUSE_RD_W-1:0] s_redirect_cause,
    input wire                      s_redirect_taken,
    input wire [     `BR_BRT_W-1:0] s_redirect_type,
    input wire                      s_redirect_rvc,

    // Commit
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

    // Flush
    input  wire                     s_flush_valid,
    output wire                     s_flush_ready,
    input  wire [  `BR_FLUSH_W-1:0] s_flush_kind,
    input  wire                     s_flush_va_valid,
    input  wire [     `BR_VA_W-1:0] s_flush_va,
    input  wire                     s_flush_asid_valid,
    input  wire [   `BR_ASID_W-1:0] s_flush_asid,

    // AXI4 read master
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [    `BR_AXI_ID_W-1:0] m_axi_arid,
    output wire [       `BR_PA_W-1:0] m_axi_araddr,
    output wire [   `BR_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    input  wire [    `BR_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `BR_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,

    // Line-invalidate probe
    input  wire                     s_probe_valid,
    output wire                     s_probe_ready,
    input  wire [`BR_LADDR_W-1:0]   s_probe_pa,
    output wire                     m_probe_ack,

    // Walk port to the L2 TLB
    output wire                    m_walk_req_valid,
    input  wire                    m_walk_req_ready,
    output wire [  `BR_VPN_W-1:0]  m_walk_req_vpn,
    output wire [ `BR_ASID_W-1:0]  m_walk_req_asid,
    output wire                    m_walk_req_src,
    input  wire                    s_walk_resp_valid,
    input  wire                    s_walk_resp_src,
    input  wire [  `BR_PPN_W-1:0]  s_walk_resp_ppn,
    input  wire [  `BR_LVL_W-1:0]  s_walk_resp_level,
    input  wire [ `BR_PERM_W-1:0]  s_walk_resp_perm,
    input  wire                    s_walk_resp_pf,
    input  wire                    s_walk_resp_af,

    // Privilege and translation
    input wire [`BR_PRIV_W-1:0] priv,
    input wire [  `BR_XLEN-1:0] satp,

    // Register port
    input  wire                       s_reg_valid,
    output wire                       s_reg_ready,
    input  wire                       s_reg_write,
    input  wire [`BR_REG_ADDR_W-1:0]  s_reg_addr,
    input  wire [`BR_REG_DATA_W-1:0]  s_reg_wdata,
    output wire                       s_reg_rvalid,
    output wire [`BR_REG_DATA_W-1:0]  s_reg_rdata
);

endmodule
