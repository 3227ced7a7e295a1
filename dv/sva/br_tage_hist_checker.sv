// Bound assertions for the TAGE history: a shadow of the direction and path
// bits, rolled back on every squash, against the buffer, the pointer, the
// path register and every fold
`include "br_defs.vh"

module br_tage_hist_checker (
    input logic clk,
    input logic rst,

    input logic                     enq_fire,
    input logic [`BR_FTQ_IDX_W-1:0] enq_slot,
    input logic [     `BR_VA_W-1:0] enq_start,
    input logic                     enq_br_valid,
    input logic                     enq_taken,

    input logic                     sq_valid,
    input logic [`BR_FTQ_IDX_W-1:0] sq_slot,
    input logic [    `BR_BRT_W-1:0] sq_brtype,
    input logic                     sq_taken,

    // Internals
    input logic [            (1<<`BR_TAGE_HPTR_W)-1:0] hbuf_reg,
    input logic [                 `BR_TAGE_HPTR_W-1:0] hptr_reg,
    input logic [                 `BR_TAGE_PATH_W-1:0] path_reg,
    input logic [`BR_TAGE_TABLES*`BR_TAGE_FOLDS_W-1:0] folds_reg,
    input logic                                        rs_valid_reg
);

  localparam int Depth = `BR_FTQ_DEPTH;
  localparam int Tables = `BR_TAGE_TABLES;
  localparam int HistLen = 1 << `BR_TAGE_HPTR_W;
  localparam int PathW = `BR_TAGE_PATH_W;
  localparam int FoldW = `BR_TAGE_FOLDS_W;
  localparam int Shadow = 1024;
  localparam int Lengths[Tables] = '{5, 10, 20, 40, 80, 160};
  localparam int FoldWidth[3] = '{10, 11, 10};
  localparam int FoldLow[3] = '{0, 10, 21};

  // Shadow history in block order
  int len;
  bit bits[Shadow];
  bit pbits[Shadow];
  int slot_len[Depth];
  bit slot_known[Depth];
  bit slot_pbit[Depth];

  logic rs_pending;
  logic [`BR_FTQ_IDX_W-1:0] rs_slot;
  logic rs_br;
  logic rs_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      rs_pending <= 1'b0;
      len <= 0;
      for (int i = 0; i < Depth; i++) slot_known[i] <= 1'b0;
    end else begin
      rs_pending <= sq_valid;
      if (rs_pending) begin
        if (slot_known[rs_slot]) begin
          if (rs_br) begin
            bits[slot_len[rs_slot]%Shadow] <= rs_taken;
            pbits[slot_len[rs_slot]%Shadow] <= slot_pbit[rs_slot];
            len <= slot_len[rs_slot] + 1;
          end else begin
            len <= slot_len[rs_slot];
          end
        end else begin
          len <= 0;
        end
      end else if (enq_fire) begin
        slot_len[enq_slot]   <= len;
        slot_known[enq_slot] <= 1'b1;
        slot_pbit[enq_slot]  <= enq_start[1] ^ enq_start[5];
        if (enq_br_valid) begin
          bits[len%Shadow] <= enq_taken;
          pbits[len%Shadow] <= enq_start[1] ^ enq_start[5];
          len <= len + 1;
        end
      end
    end
    rs_slot <= sq_slot;
    rs_br <= sq_brtype != `BR_BRT_NONE;
    rs_taken <= sq_taken;
  end

  // Expected contents: bit i counts back from the newest direction
  function automatic bit recent(input int age);
    if (age >= len) return 1'b0;
    return bits[(len-1-age)%Shadow];
  endfunction

  function automatic bit recent_path(input int age);
    if (age >= len) return 1'b0;
    return pbits[(len-1-age)%Shadow];
  endfunction

  bit ptr_ok;
  bit buf_ok;
  bit path_ok;
  bit folds_ok;

  always_comb begin
    ptr_ok = int'(hptr_reg) == (len % HistLen);
    buf_ok = 1'b1;
    for (int age = 0; age < Lengths[Tables-1]; age++) begin
      if (hbuf_reg[(int'(hptr_reg)-1-age+HistLen)%HistLen] != recent(age)) buf_ok = 1'b0;
    end
    path_ok = 1'b1;
    for (int age = 0; age < PathW; age++) begin
      if (path_reg[age] != recent_path(age)) path_ok = 1'b0;
    end
    // A fold is the XOR of the last L bits, bit i of age i placed at i mod W
    folds_ok = 1'b1;
    for (int t = 0; t < Tables; t++) begin
      for (int f = 0; f < 3; f++) begin
        logic [10:0] fold;
        logic [10:0] got;
        fold = '0;
        for (int age = 0; age < Lengths[t]; age++) begin
          fold[age%FoldWidth[f]] ^= hbuf_reg[(int'(hptr_reg)-1-age+HistLen)%HistLen];
        end
        got = '0;
        for (int b = 0; b < FoldWidth[f]; b++) got[b] = folds_reg[t*FoldW+FoldLow[f]+b];
        if (got != fold) folds_ok = 1'b0;
      end
    end
  end

  a_restore_quiet :
  assert property (@(posedge clk) disable iff (rst) rs_valid_reg |-> !enq_fire)
  else br_sva_pkg::fail($sformatf("%m"), "enqueue in the history restore cycle");

  a_pointer :
  assert property (@(posedge clk) disable iff (rst) ptr_ok)
  else br_sva_pkg::fail($sformatf("%m"), "history pointer differs from the shadow");

  a_buffer :
  assert property (@(posedge clk) disable iff (rst) buf_ok)
  else br_sva_pkg::fail($sformatf("%m"), "history buffer differs from the shadow");

  a_path :
  assert property (@(posedge clk) disable iff (rst) path_ok)
  else br_sva_pkg::fail($sformatf("%m"), "path history differs from the shadow");

  a_folds :
  assert property (@(posedge clk) disable iff (rst) folds_ok)
  else br_sva_pkg::fail($sformatf("%m"), "a folded history is not the fold of the buffer");

  c_restore_with_branch :
  cover property (@(posedge clk) disable iff (rst) rs_valid_reg && rs_br);

endmodule

bind br_tage_hist br_tage_hist_checker u_br_tage_hist_checker (.*);
