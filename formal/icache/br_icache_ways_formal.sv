// Proof harness for the victim ways: no two lines in flight to one set, in the MSHRs or the
// fill register, hold one way
`include "br_defs.vh"

module br_icache_ways_formal (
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
    input logic                      axi_rvalid,
    input logic [  `BR_AXI_ID_W-1:0] axi_rid,
    input logic [`BR_AXI_DATA_W-1:0] axi_rdata,
    input logic [               1:0] axi_rresp,
    input logic                      axi_rlast,

    input logic [`BR_IC_WAY_W-1:0] victim_way
);

  // One more entry than a set has ways, the smallest size at which the
  // set limit matters
  localparam int MSHRS = `BR_IC_WAYS + 1;

  logic                          dm_no_room;
  logic                          pf_room;
  logic                          fill_pending;
  logic                          fill_req;
  logic [       `BR_LADDR_W-1:0] fill_line;
  logic [        `BR_LINE_W-1:0] fill_data;
  logic [      `BR_IC_WAY_W-1:0] fill_way;
  logic [      `BR_IC_SET_W-1:0] victim_set;
  logic [       `BR_IC_WAYS-1:0] victim_mask;
  logic                          drop_valid;
  logic [       `BR_LADDR_W-1:0] drop_line;
  logic                          drop_err;
  logic                          axi_arvalid;
  logic [      `BR_AXI_ID_W-1:0] axi_arid;
  logic [          `BR_PA_W-1:0] axi_araddr;
  logic [     `BR_AXI_LEN_W-1:0] axi_arlen;
  logic [                   2:0] axi_arsize;
  logic [                   1:0] axi_arburst;
  logic                          axi_rready;
  logic [             MSHRS-1:0] mshr_valid;
  logic [             MSHRS-1:0] mshr_poisoned;
  logic [ MSHRS*`BR_LADDR_W-1:0] mshr_lines;
  logic [             MSHRS-1:0] mshr_way_valid;
  logic [MSHRS*`BR_IC_WAY_W-1:0] mshr_ways;
  logic                          way_shared;
  logic                          set_over;
  logic [                   4:0] pf_set_lines;
  logic                          full_unflagged;
  logic                          victim_elsewhere;
  logic                          started = 1'b0;
  logic [      `BR_IC_SET_W-1:0] pf_set_reg;

  br_icache_mshr #(
      .MSHRS      (MSHRS),
      .RESET_QUIET(3),
      .QUIET_W    (2)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .dm0_valid       (dm0_valid),
      .dm0_line        (dm0_line),
      .dm0_half        (dm0_half),
      .dm1_valid       (dm1_valid),
      .dm1_line        (dm1_line),
      .dm1_half        (1'b0),
      .dm_no_room      (dm_no_room),
      .dm_no_room_soon (),
      .pf_valid        (pf_valid && pf_room),
      .pf_line         (pf_line),
      .pf_room         (pf_room),
      .pf_room_soon    (),
      .pf_advance      (pf_advance),
      .pf_next_set     (pf_next_set),
      .pf_set_busy     (),
      .pf_set_busy_soon(),
      .probe_valid     (probe_valid),
      .probe_line      (probe_line),
      .fence_valid     (fence_valid),
      .victim_set      (victim_set),
      .victim_mask     (victim_mask),
      .victim_way      (victim_way),
      .fill_pending    (fill_pending),
      .fill_req        (fill_req),
      .fill_poisoned   (),
      .fill_way        (fill_way),
      .fill_line       (fill_line),
      .fill_array_line (),
      .fill_data       (fill_data),
      .fill_ack        (fill_ack && fill_req),
      .release_valid   (),
      .drop_valid      (drop_valid),
      .drop_line       (drop_line),
      .drop_err        (drop_err),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_arid        (axi_arid),
      .axi_araddr      (axi_araddr),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .mshr_valid      (mshr_valid),
      .mshr_poisoned   (mshr_poisoned),
      .mshr_lines      (mshr_lines),
      .mshr_way_valid  (mshr_way_valid),
      .mshr_ways       (mshr_ways)
  );

  // The victim choice is proved on its own: any way outside a mask that is
  // not full
  a_victim_unmasked :
  assume property (@(posedge clk) (&victim_mask) || !victim_mask[victim_way]);

  // Lines in flight per set, counted for the set of each entry, the fill
  // register included. A set of 8 must have an entry flagged full.
  always_comb begin
    way_shared = 1'b0;
    set_over = 1'b0;
    full_unflagged = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      int   same_set;
      logic flagged;
      same_set = 0;
      flagged  = 1'b0;
      if (mshr_valid[i] && fill_req &&
          (mshr_lines[i*`BR_LADDR_W+:`BR_IC_SET_W] == fill_line[`BR_IC_SET_W-1:0])) begin
        same_set++;
        if (mshr_way_valid[i] && (mshr_ways[i*`BR_IC_WAY_W+:`BR_IC_WAY_W] == fill_way))
          way_shared = 1'b1;
      end
      for (int j = 0; j < MSHRS; j++) begin
        if (dut.entry_full_reg[j] &&
            (mshr_lines[i*`BR_LADDR_W+:`BR_IC_SET_W] == mshr_lines[j*`BR_LADDR_W+:`BR_IC_SET_W]))
          flagged = 1'b1;
        if (mshr_valid[i] && mshr_valid[j] && (mshr_lines[i*`BR_LADDR_W+:`BR_IC_SET_W] ==
                                               mshr_lines[j*`BR_LADDR_W+:`BR_IC_SET_W])) begin
          same_set++;
          if (j > i && mshr_way_valid[i] && mshr_way_valid[j] &&
              (mshr_ways[i*`BR_IC_WAY_W+:`BR_IC_WAY_W] == mshr_ways[j*`BR_IC_WAY_W+:`BR_IC_WAY_W]))
            way_shared = 1'b1;
        end
      end
      if (same_set > `BR_IC_WAYS) set_over = 1'b1;
      if (mshr_valid[i] && (same_set >= `BR_IC_WAYS) && !flagged) full_unflagged = 1'b1;
    end
  end

  // The second demand window is in the set after the first. The prefetch of
  // a cycle is in the set announced the cycle before, of the line that the
  // allocation stage holds or takes over.
  always_ff @(posedge clk) begin
    pf_set_reg <= pf_advance ? pf_next_set : pf_line[`BR_IC_SET_W-1:0];
  end

  // The set of the victim request
  always_comb begin
    victim_elsewhere = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (dut.victim_req_reg[i] && (mshr_lines[i*`BR_LADDR_W+:`BR_IC_SET_W] != victim_set))
        victim_elsewhere = 1'b1;
    end
  end

  // Lines in flight to the announced prefetch set
  always_comb begin
    pf_set_lines = (fill_req && (fill_line[`BR_IC_SET_W-1:0] == pf_set_reg)) ? 5'd1 : 5'd0;
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i] && (mshr_lines[i*`BR_LADDR_W+:`BR_IC_SET_W] == pf_set_reg))
        pf_set_lines = pf_set_lines + 1'b1;
    end
  end

  // Start in reset; every other input is free after that
  always_ff @(posedge clk) started <= 1'b1;

  a_start_in_reset :
  assume property (@(posedge clk) started || rst);
  a_dm1_next_set :
  assume property (@(posedge clk) !started || !dm1_valid ||
      (dm1_line[`BR_IC_SET_W-1:0] == dm0_line[`BR_IC_SET_W-1:0] + 1'b1));
  a_pf_announced :
  assume property (@(posedge clk) !started || (pf_line[`BR_IC_SET_W-1:0] == pf_set_reg));

  // Properties
  a_set_not_over :
  assert property (@(posedge clk) !started || rst || !set_over);
  a_set_ways_unique :
  assert property (@(posedge clk) !started || rst || !way_shared);

  // Invariants that close the induction
  a_way_held_by_entry :
  assert property (@(posedge clk) !started || rst || !(|(mshr_way_valid & ~mshr_valid)));
  a_victim_for_entry :
  assert property (@(posedge clk) !started || rst || !(|(dut.victim_req_reg & ~mshr_valid)));
  a_victim_after_beat :
  assert property (@(posedge clk) !started || rst ||
      !(|(dut.victim_req_reg & (~dut.beat_seen | mshr_way_valid))));
  a_victim_same_set :
  assert property (@(posedge clk) !started || rst || !victim_elsewhere);
  a_victim_one :
  assert property (@(posedge clk) !started || rst ||
      ((dut.victim_req_reg & (dut.victim_req_reg - 1'b1)) == '0));
  a_way_after_beat :
  assert property (@(posedge clk) !started || rst || !(|(mshr_way_valid & ~dut.beat_seen)));
  a_full_flagged :
  assert property (@(posedge clk) !started || rst || !full_unflagged);
  a_done_after_beat :
  assert property (@(posedge clk) !started || rst || !(|(mshr_valid & dut.done & ~dut.beat_seen)));
  a_way_after_first_beat :
  assert property (@(posedge clk) !started || rst ||
      !(|(mshr_valid & dut.beat_seen & ~dut.victim_req_reg & ~mshr_way_valid)));
  a_pf_full_known :
  assert property (@(posedge clk) !started || rst || dut.pf_full_reg || (pf_set_lines < 8));
  a_pf_near_known :
  assert property (@(posedge clk) !started || rst || dut.pf_near_reg || (pf_set_lines < 7));

endmodule
