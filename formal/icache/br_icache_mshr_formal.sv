// Proof harness for the MSHR file: no two MSHRs, nor an MSHR and the fill register, hold one line
`include "br_defs.vh"

module br_icache_mshr_formal (
    input logic clk,
    input logic rst,

    input logic                      dm0_valid,
    input logic [   `BR_LADDR_W-1:0] dm0_line,
    input logic                      dm0_half,
    input logic                      dm1_valid,
    input logic [   `BR_LADDR_W-1:0] dm1_line,
    input logic                      pf_valid,
    input logic [   `BR_LADDR_W-1:0] pf_line,
    input logic                      pf_advance,
    input logic [  `BR_IC_SET_W-1:0] pf_next_set,
    input logic                      probe_valid,
    input logic [   `BR_LADDR_W-1:0] probe_line,
    input logic                      fence_valid,
    input logic                      fill_ack,
    input logic                      axi_arready,
    input logic [    `BR_IC_WAY_W-1:0] victim_way,
    input logic                      axi_rvalid,
    input logic [  `BR_AXI_ID_W-1:0] axi_rid,
    input logic [`BR_AXI_DATA_W-1:0] axi_rdata,
    input logic [               1:0] axi_rresp,
    input logic                      axi_rlast
);

  localparam int MSHRS = 3;

  logic                         dm_no_room;
  logic                         pf_room;
  logic                         fill_pending;
  logic                         fill_req;
  logic [      `BR_LADDR_W-1:0] fill_line;
  logic [       `BR_LINE_W-1:0] fill_data;
  logic                         drop_valid;
  logic [      `BR_LADDR_W-1:0] drop_line;
  logic                         drop_err;
  logic                         axi_arvalid;
  logic [     `BR_AXI_ID_W-1:0] axi_arid;
  logic [         `BR_PA_W-1:0] axi_araddr;
  logic [    `BR_AXI_LEN_W-1:0] axi_arlen;
  logic [                  2:0] axi_arsize;
  logic [                  1:0] axi_arburst;
  logic                         axi_rready;
  logic [            MSHRS-1:0] mshr_valid;
  logic [            MSHRS-1:0] mshr_poisoned;
  logic [MSHRS*`BR_LADDR_W-1:0] mshr_lines;
  logic                         duplicate;
  logic                         started = 1'b0;

  br_icache_mshr #(
      .MSHRS      (MSHRS),
      .RESET_QUIET(3),
      .QUIET_W    (2)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .dm0_valid      (dm0_valid),
      .dm0_line       (dm0_line),
      .dm0_half       (dm0_half),
      .dm1_valid      (dm1_valid),
      .dm1_line       (dm1_line),
      .dm1_half       (1'b0),
      .dm_no_room     (dm_no_room),
      .dm_no_room_soon (),
      .pf_valid       (pf_valid && pf_room),
      .pf_line        (pf_line),
      .pf_room        (pf_room),
      .pf_room_soon    (),
      .pf_advance     (pf_advance),
      .pf_next_set    (pf_next_set),
      .pf_set_busy    (),
      .pf_set_busy_soon(),
      .probe_valid    (probe_valid),
      .probe_line     (probe_line),
      .fence_valid    (fence_valid),
      .victim_set     (),
      .victim_mask    (),
      .victim_way     (victim_way),
      .fill_pending   (fill_pending),
      .fill_req       (fill_req),
      .fill_poisoned   (),
      .fill_way       (),
      .fill_line      (fill_line),
      .fill_array_line (),
      .fill_data      (fill_data),
      .fill_ack       (fill_ack && fill_req),
      .release_valid   (),
      .drop_valid     (drop_valid),
      .drop_line      (drop_line),
      .drop_err       (drop_err),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .mshr_valid     (mshr_valid),
      .mshr_poisoned  (mshr_poisoned),
      .mshr_lines     (mshr_lines),
      .mshr_way_valid (),
      .mshr_ways      ()
  );

  // The fill register holds a line in flight like an entry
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

  // Start in reset; every input is free after that
  always_ff @(posedge clk) started <= 1'b1;

  a_start_in_reset :
  assume property (@(posedge clk) started || rst);
  a_mshr_unique :
  assert property (@(posedge clk) !started || rst || !duplicate);

endmodule
