// Bound assertions for br_uopq
`include "br_defs.vh"

module br_uopq_checker (
    input logic                               clk,
    input logic                               rst,
    input logic                               flush,
    input logic                               cut_valid,
    input logic [                        3:0] wr_count,
    input logic [         `BR_UOPQ_PTR_W-1:0] free_count,
    input logic [         `BR_UOPQ_PTR_W-1:0] count_reg,
    input logic [         `BR_UOPQ_PTR_W-1:0] kept_count,
    input logic [              `BR_LANES-1:0] out_valid,
    input logic [    `BR_LANES*`BR_UOP_W-1:0] out_uop,
    input logic [     `BR_LANES*`BR_VA_W-1:0] out_pc,
    input logic [`BR_LANES*`BR_FTQ_PTR_W-1:0] lane_ptr,
    input logic [              `BR_LANES-1:0] head_valid,
    input logic                               offer_load,
    input logic                               out_ready
);

  localparam int LANES = `BR_LANES;
  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int IDX_W = `BR_FTQ_IDX_W;
  localparam int UOP_W = `BR_UOP_W;
  localparam int VA_W = `BR_VA_W;

  function automatic bit older(input logic [PTR_W-1:0] a, input logic [PTR_W-1:0] b);
    if (a[PTR_W-1] == b[PTR_W-1]) return a[IDX_W-1:0] < b[IDX_W-1:0];
    return a[IDX_W-1:0] > b[IDX_W-1:0];
  endfunction

  // FTQ pointers of the offered lanes, kept here as the output register
  // holds only their indices
  logic [LANES*PTR_W-1:0] offer_ptr;

  always_ff @(posedge clk) begin
    if (offer_load) offer_ptr <= lane_ptr;
  end

  // Output register: it loads the head lanes when empty or taken, except in
  // a cut cycle, and holds a stalled beat whole. The edge where a one-cycle reset falls samples rst
  // high while disable iff already sees it low, hence the !rst terms.
  a_offer_load :
  assert property (@(posedge clk) disable iff (rst) offer_load == ((!out_valid[0] || out_ready) && !cut_valid))
  else br_sva_pkg::fail($sformatf("%m"));

  a_offer_takes_head :
  assert property (@(posedge clk) disable iff (rst) !rst && offer_load && !flush |=> out_valid == $past(head_valid))
  else br_sva_pkg::fail($sformatf("%m"));

  a_offer_taken_in_cut :
  assert property (@(posedge clk) disable iff (rst)
      !rst && cut_valid && out_valid[0] && out_ready && !flush |=> out_valid == '0)
  else br_sva_pkg::fail($sformatf("%m"));

  a_offer_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && out_valid[0] && !out_ready && !flush |=> $stable(out_valid))
  else br_sva_pkg::fail($sformatf("%m"));

  // Occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (rst) count_reg <= `BR_UOPQ_DEPTH)
  else br_sva_pkg::fail($sformatf("%m"));

  a_free :
  assert property (@(posedge clk) disable iff (rst) free_count == `BR_UOPQ_DEPTH - count_reg)
  else br_sva_pkg::fail($sformatf("%m"));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !flush |-> {3'b000, wr_count} <= free_count)
  else br_sva_pkg::fail($sformatf("%m"));

  a_no_write_in_cut :
  assert property (@(posedge clk) disable iff (rst) cut_valid |-> wr_count == 4'd0)
  else br_sva_pkg::fail($sformatf("%m"));

  a_cut_shrinks :
  assert property (@(posedge clk) disable iff (rst) cut_valid |-> kept_count <= count_reg)
  else br_sva_pkg::fail($sformatf("%m"));

  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> out_valid == '0)
  else br_sva_pkg::fail($sformatf("%m"));

  a_withdraw :
  assert property (@(posedge clk) disable iff (rst) flush |=> out_valid == '0)
  else br_sva_pkg::fail($sformatf("%m"));

  // Lanes
  genvar k;
  generate
    for (k = 0; k < LANES; k++) begin : g_lane
      if (k > 0) begin : g_fill
        a_contiguous :
        assert property (@(posedge clk) disable iff (rst) out_valid[k] |-> out_valid[k-1])
        else br_sva_pkg::fail($sformatf("%m"));

        a_lane_order :
        assert property (@(posedge clk) disable iff (rst) out_valid[k] |-> !older(
            offer_ptr[k*PTR_W+:PTR_W], offer_ptr[(k-1)*PTR_W+:PTR_W]
        ))
        else br_sva_pkg::fail($sformatf("%m"));
      end

      a_stable :
      assert property (@(posedge clk) disable iff (rst)
          !rst && out_valid[k] && !out_ready && !flush |=>
          out_valid[k] && $stable(
          out_uop[k*UOP_W+:UOP_W]
      ) && $stable(
          out_pc[k*VA_W+:VA_W]
      ) && $stable(
          offer_ptr[k*PTR_W+:PTR_W]
      ))
      else br_sva_pkg::fail($sformatf("%m"));
    end
  endgenerate

  // Pointer order across beats, between back-end squashes
  logic delivered_valid_reg;
  logic [PTR_W-1:0] delivered_ptr_reg;
  logic [PTR_W-1:0] beat_last_ptr;

  always_comb begin
    beat_last_ptr = offer_ptr[PTR_W-1:0];
    for (int i = 1; i < LANES; i++) if (out_valid[i]) beat_last_ptr = offer_ptr[i*PTR_W+:PTR_W];
  end

  always_ff @(posedge clk) begin
    if (rst || flush) delivered_valid_reg <= 1'b0;
    else if (out_valid[0] && out_ready) begin
      delivered_valid_reg <= 1'b1;
      delivered_ptr_reg   <= beat_last_ptr;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (rst)
      out_valid[0] && out_ready && delivered_valid_reg |-> !older(
      offer_ptr[PTR_W-1:0], delivered_ptr_reg
  ))
  else br_sva_pkg::fail($sformatf("%m"));

  c_full_beat :
  cover property (@(posedge clk) disable iff (rst) out_valid == '1 && out_ready);

  c_cut :
  cover property (@(posedge clk) disable iff (rst) cut_valid && kept_count < count_reg);

endmodule

bind br_uopq br_uopq_checker u_br_uopq_checker (
    .clk       (clk),
    .rst       (rst),
    .flush     (flush),
    .cut_valid (cut_valid),
    .wr_count  (wr_count),
    .free_count(free_count),
    .count_reg (count_reg),
    .kept_count(kept_count),
    .out_valid (out_valid),
    .out_uop   (out_uop),
    .out_pc    (out_pc),
    .lane_ptr  (lane_ptr),
    .head_valid(head_valid),
    .offer_load(offer_load),
    .out_ready (out_ready)
);
