// Bound checker for the criticality unit
`include "br_defs.vh"

module br_crit_checker #(
    parameter int RECORDS = `BR_CRIT_RECORDS
) (
    input logic clk,
    input logic rst,

    input logic                      redirect,
    input logic                      pop,
    input logic [       RECORDS-1:0] push_here,
    input logic                      push_idle,
    input logic [       RECORDS-1:0] rec_valid_reg,
    input logic [       RECORDS-1:0] rec_count_reg,
    input logic [`BR_CRIT_CNT_W-1:0] rec_idle_reg [RECORDS],
    input logic                      uop_valid,
    input logic                      iq_empty,
    input logic                      critical,
    input logic [  `BR_CRIT_CNT_W:0] total,
    input logic                      eval_reg,
    input logic [`BR_CRIT_CNT_W-1:0] eval_cost_reg,

    input logic                              prio_valid,
    input logic                              prio_ready,
    input logic [           `BR_WADDR_W-1:0] prio_win,
    input logic [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_windows,
    input logic [        `BR_UOC_COST_W-1:0] prio_cost
);

  localparam int CNT_W = `BR_CRIT_CNT_W;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  a_prefix :
  assert property (@(posedge clk) disable iff (rst) (rec_valid_reg & (rec_valid_reg + 1'b1)) == '0)
  else br_sva_pkg::fail($sformatf("%m"));
  a_one_counting :
  assert property (@(posedge clk) disable iff (rst) $onehot0(rec_count_reg))
  else br_sva_pkg::fail($sformatf("%m"));
  a_counting_valid :
  assert property (@(posedge clk) disable iff (rst) (rec_count_reg & ~rec_valid_reg) == '0)
  else br_sva_pkg::fail($sformatf("%m"));

  // The idle count of a record that stays in its slot only grows, and
  // stops at its maximum
  genvar i;
  generate
    for (i = 0; i < RECORDS; i++) begin : g_record
      // The previous count is kept in a register, because $past of an
      // element of an unpacked port fails in the coverage build
      logic [`BR_CRIT_CNT_W-1:0] idle_prev;
      logic                      grow_check;

      always @(posedge clk) begin
        idle_prev  <= rec_idle_reg[i];
        grow_check <= !rst && rec_valid_reg[i] && !pop && !redirect;
      end

      // A new record starts with its squash cycle counted, and a squash
      // stops an older record without counting its cycle
      logic pushed;
      logic pushed_idle;
      logic pushed_count;
      logic stop_check;

      always @(posedge clk) begin
        pushed       <= !rst && push_here[i];
        pushed_idle  <= push_idle;
        pushed_count <= !uop_valid;
        stop_check   <= !rst && rec_valid_reg[i] && !pop && redirect && !push_here[i];
      end

      a_push_start :
      assert property (@(posedge clk) disable iff (rst)
          pushed |-> rec_valid_reg[i] && rec_idle_reg[i] == CNT_W'(pushed_idle) &&
          rec_count_reg[i] == pushed_count)
  else br_sva_pkg::fail($sformatf("%m"));
      a_squash_stops :
      assert property (@(posedge clk) disable iff (rst)
          stop_check && rec_valid_reg[i] |-> !rec_count_reg[i] && rec_idle_reg[i] == idle_prev)
  else br_sva_pkg::fail($sformatf("%m"));

      a_idle_grows :
      assert property (@(posedge clk) disable iff (rst) grow_check |-> rec_idle_reg[i] >= idle_prev)
      else br_sva_pkg::fail($sformatf("%m"));
      a_idle_saturates :
      assert property (@(posedge clk) disable iff (rst)
          rec_count_reg[i] && rec_idle_reg[i] == CNT_MAX && !pop && !redirect && iq_empty && !uop_valid
          |=> rec_idle_reg[i] == CNT_MAX)
      else br_sva_pkg::fail($sformatf("%m"));
    end
  endgenerate

  // The cost is the sum, saturated at its maximum
  a_cost :
  assert property (@(posedge clk) disable iff (rst) critical |=> eval_cost_reg == ($past(
      total
  ) > CNT_MAX ? CNT_MAX : $past(
      total[`BR_CRIT_CNT_W-1:0]
  )))
  else br_sva_pkg::fail($sformatf("%m"));

  // Request handshake
  a_prio_hold :
  assert property (@(posedge clk) disable iff (rst)
      prio_valid && !prio_ready |=> prio_valid && $stable(
      prio_win
  ) && $stable(
      prio_windows
  ) && $stable(
      prio_cost
  ))
  else br_sva_pkg::fail($sformatf("%m"));
  a_idle_after_reset :
  assert property (@(posedge clk) rst |=> !prio_valid)
  else br_sva_pkg::fail($sformatf("%m"));

  c_critical :
  cover property (@(posedge clk) disable iff (rst) eval_reg);
  c_saturated :
  cover property (@(posedge clk) disable iff (rst) rec_valid_reg[0] && rec_idle_reg[0] == CNT_MAX);

endmodule

bind br_crit br_crit_checker u_br_crit_checker (.*);
