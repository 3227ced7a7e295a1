// Bound assertions for br_regs
`include "br_defs.vh"

module br_regs_checker #(
    parameter PMP_CFG_W  = 8,
    parameter PMP_ADDR_W = 42
) (
    input logic clk,
    input logic rst,

    input logic                      s_reg_valid,
    input logic                      s_reg_ready,
    input logic                      s_reg_write,
    input logic [`BR_REG_ADDR_W-1:0] s_reg_addr,
    input logic                      s_reg_rvalid,
    input logic [`BR_REG_DATA_W-1:0] s_reg_rdata,

    input logic [ `BR_PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg,
    input logic [`BR_PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr
);

  localparam CFG_L = 7;

  // Failures, read by the testbench for its summary line
  int unsigned failures = 0;

  // Port handshake
  a_reset_not_ready :
  assert property (@(posedge clk) rst |-> !s_reg_ready && !s_reg_rvalid)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_ready_after_reset :
  assert property (@(posedge clk) !rst |-> s_reg_ready)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  a_read_returns :
  assert property (@(posedge clk) disable iff (rst)
    s_reg_valid && s_reg_ready && !s_reg_write |=> s_reg_rvalid)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // Read data is owed in the first cycle outside reset after its read, and a
  // reset of more than OWED_RESET cycles drops it
  localparam int OWED_RESET = 8;
  int   reset_run = 0;
  logic read_owed = 1'b0;

  always_ff @(posedge clk) begin
    reset_run <= rst ? reset_run + 1 : 0;
    if (!rst) read_owed <= s_reg_valid && s_reg_ready && !s_reg_write;
    else if (reset_run >= OWED_RESET) read_owed <= 1'b0;
  end

  a_rvalid_only_after_read :
  assert property (@(posedge clk) !rst |-> s_reg_rvalid == read_owed)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // Counter slots past the last counter are unmapped and read as zero
  localparam COUNTER_BLOCK_LO = `BR_CNT_IDX_W + 3;
  wire counter_block = s_reg_addr[`BR_REG_ADDR_W-1:COUNTER_BLOCK_LO] ==
      `BR_REG_CNT_BASE >> COUNTER_BLOCK_LO;
  wire unmapped_counter = counter_block && (s_reg_addr[COUNTER_BLOCK_LO-1:3] >= `BR_CNT_NUM);

  a_unmapped_counter_zero :
  assert property (@(posedge clk) disable iff (rst)
    s_reg_valid && s_reg_ready && !s_reg_write && unmapped_counter |=> s_reg_rdata == '0)
  else begin
    failures++;
    br_sva_pkg::fail($sformatf("%m"));
  end

  // Locked PMP entries hold their settings until reset
  for (genvar e = 0; e < `BR_PMP_ENTRIES; e++) begin : g_lock
    a_cfg_locked :
    assert property (@(posedge clk) disable iff (rst) pmp_cfg[e*PMP_CFG_W+CFG_L] |=> rst || $stable(
        pmp_cfg[e*PMP_CFG_W+:PMP_CFG_W]
    ))
    else begin
      failures++;
      br_sva_pkg::fail($sformatf("%m"));
    end

    a_addr_locked :
    assert property (@(posedge clk) disable iff (rst) pmp_cfg[e*PMP_CFG_W+CFG_L] |=> rst || $stable(
        pmp_addr[e*PMP_ADDR_W+:PMP_ADDR_W]
    ))
    else begin
      failures++;
      br_sva_pkg::fail($sformatf("%m"));
    end
  end

endmodule

bind br_regs br_regs_checker u_br_regs_checker (.*);
