// Unit testbench for br_crit: directed resteers checked against the
// criticality rules of the specification
`include "br_defs.vh"

module tb_crit;

  localparam int Records = 4;
  localparam int FeThresh = 10;
  localparam int TotalThresh = 20;
  localparam int Windows = 4;

  logic clk = 1'b0;
  logic rst;

  always #5 clk = ~clk;

  // DUT ports
  logic                              sq_valid;
  logic [         `BR_FTQ_PTR_W-1:0] sq_ptr;
  logic                              sq_backend;
  logic [        `BR_CAUSE_RD_W-1:0] s_redirect_cause;
  logic [             `BR_BRT_W-1:0] s_redirect_type;
  logic                              uop_valid;
  logic                              iq_empty;
  logic                              s_commit_valid;
  logic [         `BR_FTQ_IDX_W-1:0] s_commit_ftq;
  logic [                       6:0] s_commit_stall;
  logic [         `BR_FTQ_PTR_W-1:0] commit_ptr;
  logic [              `BR_VA_W-1:0] tr_start;
  logic [                       6:0] crit_fe_thresh;
  logic [                       7:0] crit_total_thresh;
  logic [                       3:0] crit_windows;
  logic                              prio_valid;
  logic                              prio_ready;
  logic [           `BR_WADDR_W-1:0] prio_win;
  logic [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_windows;
  logic [        `BR_UOC_COST_W-1:0] prio_cost;

  br_crit u_dut (
      .clk              (clk),
      .rst              (rst),
      .sq_valid         (sq_valid),
      .sq_ptr           (sq_ptr),
      .sq_backend       (sq_backend),
      .s_redirect_cause (s_redirect_cause),
      .s_redirect_type  (s_redirect_type),
      .uop_valid        (uop_valid),
      .iq_empty         (iq_empty),
      .s_commit_valid   (s_commit_valid),
      .s_commit_ftq     (s_commit_ftq),
      .s_commit_stall   (s_commit_stall),
      .commit_ptr       (commit_ptr),
      .tr_start         (tr_start),
      .crit_fe_thresh   (crit_fe_thresh),
      .crit_total_thresh(crit_total_thresh),
      .crit_windows     (crit_windows),
      .prio_valid       (prio_valid),
      .prio_ready       (prio_ready),
      .prio_win         (prio_win),
      .prio_windows     (prio_windows),
      .prio_cost        (prio_cost)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int seed = 1;
  logic [`BR_FTQ_PTR_W-1:0] sweep_ptr;
  logic [`BR_FTQ_PTR_W-1:0] first_block[4];

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  // Requests seen at the port, in order
  typedef struct {
    logic [`BR_WADDR_W-1:0] win;
    int                     windows;
    int                     cost;
  } request_t;
  request_t seen[$];

  always @(posedge clk) begin
    if (!rst && prio_valid && prio_ready)
      seen.push_back('{prio_win, int'(prio_windows), int'(prio_cost)});
  end

  // Between events the squash pointer carries a value no record may take
  task automatic idle_bus();
    sq_valid <= 1'b0;
    sq_backend <= 1'b0;
    sq_ptr <= 6'($urandom_range(0, 63));
    s_redirect_cause <= 3'($urandom_range(0, 7));
    s_redirect_type <= 3'($urandom_range(0, 7));
  endtask

  task automatic cycles(int count);
    repeat (count) begin
      @(posedge clk);
      idle_bus();
      s_commit_valid <= 1'b0;
    end
  endtask

  // Back-end squash at block ptr. The squash cycle is the first cycle after
  // the back end's redirect, and idle gives the front-end idle cycles from
  // there to the first delivered micro-op. With busy_first the issue queue
  // is not empty in the squash cycle, which then does not count. Without
  // deliver the task returns in the last idle cycle.
  task automatic redirect(logic [`BR_FTQ_PTR_W-1:0] ptr, logic [2:0] cause, int idle,
                          bit busy_first = 1'b0, bit deliver = 1'b1);
    int rest;
    rest = busy_first ? idle : idle - 1;
    @(posedge clk);
    sq_valid <= 1'b1;
    sq_backend <= 1'b1;
    sq_ptr <= ptr;
    s_redirect_cause <= cause;
    s_redirect_type <= `BR_BRT_NONE;
    s_commit_valid <= 1'b0;
    uop_valid <= 1'b0;
    iq_empty <= !busy_first;
    cycles(1);
    iq_empty <= 1'b1;
    if (!deliver) begin
      cycles(rest - 1);
      return;
    end
    cycles(rest);
    uop_valid <= 1'b1;
    cycles(1);
    iq_empty <= 1'b0;
  endtask

  function automatic logic [`BR_FTQ_PTR_W-1:0] next_ptr(logic [`BR_FTQ_PTR_W-1:0] ptr);
    if (ptr[`BR_FTQ_IDX_W-1:0] == `BR_FTQ_DEPTH - 1)
      return {~ptr[`BR_FTQ_PTR_W-1], {`BR_FTQ_IDX_W{1'b0}}};
    return ptr + 1'b1;
  endfunction

  // Expected request of one resteer: the front-end count must reach its
  // threshold and the sum must exceed the total threshold
  function automatic bit critical(int idle, int stall);
    int count;
    count = idle > 127 ? 127 : idle;
    return count >= FeThresh && count + stall > TotalThresh;
  endfunction

  function automatic int cost(int idle, int stall);
    int count;
    count = idle > 127 ? 127 : idle;
    return count + stall > 127 ? 127 : count + stall;
  endfunction

  // Commit of block ptr with its stall figure. The FTQ moves its commit
  // pointer and loads the block's start into tr_start in the commit cycle.
  task automatic commit(logic [`BR_FTQ_PTR_W-1:0] ptr, int stall, logic [`BR_VA_W-1:0] start);
    @(posedge clk);
    idle_bus();
    commit_ptr <= ptr;
    s_commit_valid <= 1'b1;
    s_commit_ftq <= ptr[`BR_FTQ_IDX_W-1:0];
    s_commit_stall <= 7'(stall);
    @(posedge clk);
    idle_bus();
    s_commit_valid <= 1'b0;
    tr_start <= start;
    commit_ptr <= next_ptr(ptr);
    cycles(4);
  endtask

  // Resteer at sweep_ptr and commit of its new path's first block, checked
  // against the expected request
  task automatic resteer(string name, int idle, int stall, bit busy_first);
    logic [`BR_VA_W-1:0] start;
    start = `BR_VA_W'(idle * 256 + stall) << 5;
    redirect(sweep_ptr, `BR_RD_DIR, idle, busy_first);
    sweep_ptr = next_ptr(sweep_ptr);
    commit(sweep_ptr, stall, start);
    sweep_ptr = next_ptr(sweep_ptr);
    expect_request(name, critical(idle, stall), start, cost(idle, stall));
  endtask

  // The requests seen since the last check: none, or one at start with cost
  task automatic expect_request(string name, bit any, logic [`BR_VA_W-1:0] start = '0,
                                int cost = 0);
    check(seen.size() == int'(any), $sformatf(
          "%s: %0d requests, expected %0d", name, seen.size(), any));
    if (any && seen.size() > 0)
      check(
          seen[0].win == start[`BR_VA_W-1:5] && seen[0].windows == Windows && seen[0].cost == cost,
          $sformatf(
          "%s: win %h windows %0d cost %0d, expected win %h windows %0d cost %0d",
          name,
          seen[0].win,
          seen[0].windows,
          seen[0].cost,
          start[`BR_VA_W-1:5],
          Windows,
          cost
          ));
    seen.delete();
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst = 1'b1;
    idle_bus();
    uop_valid = 1'b1;
    iq_empty = 1'b0;
    s_commit_valid = 1'b0;
    s_commit_ftq = '0;
    s_commit_stall = '0;
    commit_ptr = '0;
    tr_start = '0;
    crit_fe_thresh = 7'(FeThresh);
    crit_total_thresh = 8'(TotalThresh);
    crit_windows = 4'(Windows);
    prio_ready = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    cycles(2);

    // Thresholds: 12 idle and 9 stall cycles ask, 12 and 8 do not, and a
    // return target never does
    redirect(6'd3, `BR_RD_DIR, 12);
    commit(6'd4, 9, 48'h1000);
    expect_request("cost 21", 1, 48'h1000, 21);
    redirect(6'd5, `BR_RD_DIR, 12);
    commit(6'd6, 8, 48'h2000);
    expect_request("cost 20", 0);
    redirect(6'd7, `BR_RD_RET, 30);
    commit(6'd8, 30, 48'h3000);
    expect_request("return target", 0);
    redirect(6'd9, `BR_RD_DIR, 9);
    commit(6'd10, 60, 48'h3400);
    expect_request("front-end threshold", 0);

    // Every record taken: resteers inside each new path's first block open
    // records for blocks 12 to 15, and only the youngest starves
    redirect(6'd11, `BR_RD_DIR, 1);
    redirect(6'd12, `BR_RD_TARGET, 2);
    redirect(6'd13, `BR_RD_DIR, 1);
    redirect(6'd14, `BR_RD_DIR, 15);
    cycles(20);
    commit(6'd12, 0, 48'h4000);
    commit(6'd13, 0, 48'h4040);
    commit(6'd14, 0, 48'h4080);
    commit(6'd15, 10, 48'h5000);
    expect_request("youngest of four", 1, 48'h5000, 25);

    // A fifth record, opened by a resteer inside the youngest record's
    // block, replaces that record
    redirect(6'd16, `BR_RD_DIR, 1);
    redirect(6'd17, `BR_RD_DIR, 1);
    redirect(6'd18, `BR_RD_DIR, 1);
    redirect(6'd19, `BR_RD_DIR, 11);
    redirect(6'd20, `BR_RD_DIR, 14);
    commit(6'd17, 0, 48'h6000);
    commit(6'd18, 0, 48'h6040);
    commit(6'd19, 0, 48'h6080);
    commit(6'd20, 40, 48'h60c0);
    commit(6'd21, 40, 48'h7000);
    expect_request("replaced youngest", 1, 48'h7000, 54);

    // Front-end threshold boundary, with the squash cycle idle or not
    sweep_ptr = 6'd22;
    resteer("10 idle, stall 11", 10, 11, 1'b0);
    resteer("9 idle, stall 60", 9, 60, 1'b0);
    resteer("10 idle, busy squash cycle", 10, 11, 1'b1);
    resteer("9 idle, busy squash cycle", 9, 60, 1'b1);
    resteer("10 idle, stall 10", 10, 10, 1'b0);

    // A second squash before any delivery ends the first count, and its
    // squash cycle counts only for the new record
    redirect(sweep_ptr, `BR_RD_DIR, 9, 1'b0, 1'b0);
    sweep_ptr = next_ptr(sweep_ptr);
    redirect(sweep_ptr, `BR_RD_DIR, 4);
    commit(sweep_ptr, 60, 48'ha000);
    sweep_ptr = next_ptr(sweep_ptr);
    commit(sweep_ptr, 60, 48'ha040);
    sweep_ptr = next_ptr(sweep_ptr);
    expect_request("stopped by a second squash", 0);

    // Both thresholds around their boundary
    for (int idle = 8; idle <= 12; idle++) begin
      for (int stall = 18 - idle; stall <= 22 - idle; stall++) begin
        for (int busy = 0; busy < 2; busy++) begin
          resteer($sformatf("%0d idle, stall %0d, busy %0d", idle, stall, busy), idle, stall,
                  1'(busy));
        end
      end
    end

    // Saturation of the idle count and of the cost
    redirect(sweep_ptr, `BR_RD_DIR, 140);
    commit(next_ptr(sweep_ptr), 100, 48'h8000);
    expect_request("saturated", 1, 48'h8000, 127);

    // Commits held back while four resteers open records, then released
    // while the youngest is still counting, so each commit shifts it down
    sweep_ptr = next_ptr(next_ptr(sweep_ptr));
    for (int r = 0; r < 4; r++) begin
      first_block[r] = next_ptr(sweep_ptr);
      redirect(sweep_ptr, `BR_RD_DIR, r < 3 ? 1 : 130, 1'b0, r < 3);
      sweep_ptr = next_ptr(sweep_ptr);
    end
    for (int r = 0; r < 3; r++) commit(first_block[r], 0, 48'h9000 + 48'(r * 64));
    uop_valid <= 1'b1;
    cycles(1);
    iq_empty <= 1'b0;
    commit(first_block[3], 10, 48'h9100);
    expect_request("youngest counting through three pops", 1, 48'h9100, 127);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_crit failed");
    $finish;
  end

endmodule
