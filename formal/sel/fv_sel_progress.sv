// Proof harness: after a back-end redirect the target's first micro-op is
// written into the micro-op queue within PROGRESS_BOUND cycles, given that
// the instruction cache answers and the probe reports in time. The FTQ,
// predictor, probe, cache and D4 are small models around the dispatch and
// the merge. The plan leaves the block to the decoder, so the micro-op cache
// path stays idle.
`include "br_defs.vh"

module fv_sel_progress (
    input logic clk,

    // Free choices
    input logic [ `BR_VA_W-1:0] target_any,
    input logic [`BR_REL_W-1:0] end_any,
    input logic                 taken_any,
    input logic                 dm_ready_any,
    input logic [          1:0] resp_delay_any,
    input logic                 probe_go_any,
    input logic                 start_miss_any,
    input logic                 uop_ready_any
);

  localparam int PTR_W = `BR_FTQ_PTR_W;
  localparam int VA_W = `BR_VA_W;
  localparam int UOP_W = `BR_UOP_W;
  localparam int REL_W = `BR_REL_W;
  localparam int STEP_W = 5;
  // Cycles from the redirect to the first write into the micro-op queue
  localparam int PROGRESS_BOUND = 14;
  localparam int D4_LATENCY = 3;

  // Reset in cycle 0, the redirect in cycle 1, P0 in 2 and P1 in 3
  logic [STEP_W-1:0] step_reg = '0;
  always_ff @(posedge clk) if (step_reg != '1) step_reg <= step_reg + 1'b1;
  wire rst = step_reg == 5'd0;
  wire redirect = step_reg == 5'd1;
  wire p0_valid = step_reg == 5'd2;
  wire enq_valid = step_reg == 5'd3;
  wire p1_valid = step_reg == 5'd3;
  wire p2_valid = step_reg == 5'd4;

  logic [VA_W-1:0] target_c;
  logic [REL_W-1:0] end_c;
  logic taken_c;

  always_ff @(posedge clk) begin
    if (rst) begin
      target_c <= target_any;
      end_c <= end_any;
      taken_c <= taken_any;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (target_c[VA_W-1:40] == '0 && target_c[0] == 1'b0);
      assume (end_c > {2'b00, target_c[4:1]} && end_c <= 6'd32);
    end
  end

  // FTQ of the one block after the redirect: the squash names block 5 and
  // the target block is enqueued as block 6
  localparam [PTR_W-1:0] SQUASH_PTR = 6'd5;
  localparam [PTR_W-1:0] BLOCK_PTR = 6'd6;
  localparam [PTR_W-1:0] AFTER_PTR = 6'd7;

  wire sq_valid = redirect;
  wire [PTR_W-1:0] sq_ptr = SQUASH_PTR;
  wire [REL_W-1:0] sq_rel = '0;
  wire sq_keep = 1'b0;
  wire sq_backend = 1'b1;
  wire [`BR_SQSRC_W-1:0] sq_src = `BR_SQSRC_BACKEND;
  wire [VA_W-1:0] sq_target = target_c;

  wire enq_ready = 1'b1;
  wire [`BR_FAULT_W-1:0] enq_fault = `BR_FAULT_NONE;
  logic enqueued_reg;
  logic fetched_reg;
  logic probed_reg;
  logic present_reg;
  logic [VA_W-1:0] uncovered_reg;
  wire fetch_adv;
  wire pr_valid;

  wire [PTR_W-1:0] tail_ptr = enqueued_reg ? AFTER_PTR : BLOCK_PTR;
  wire fetch_valid = !rst && !redirect && enqueued_reg && !fetched_reg;
  wire [PTR_W-1:0] fetch_ptr = fetch_valid ? BLOCK_PTR : tail_ptr;
  wire [PTR_W-1:0] probe_ptr = probed_reg ? AFTER_PTR : BLOCK_PTR;

  always_ff @(posedge clk) begin
    if (rst || redirect) begin
      enqueued_reg <= 1'b0;
      fetched_reg <= 1'b0;
      probed_reg <= 1'b0;
      present_reg <= 1'b0;
      uncovered_reg <= target_c;
    end else begin
      if (enq_valid) enqueued_reg <= 1'b1;
      if (fetch_adv) fetched_reg <= 1'b1;
      if (pr_valid) probed_reg <= 1'b1;
    end
  end

  wire fetch_present = present_reg;
  wire [VA_W-1:0] fetch_uncovered = uncovered_reg;
  wire [VA_W-1:0] fetch_start = target_c;
  wire [REL_W-1:0] fetch_end_rel = end_c;
  wire fetch_brk = taken_c;

  // The cache path's break copy
  logic [(1<<`BR_FTQ_IDX_W)-1:0] copy_brk_reg;

  always_ff @(posedge clk) begin
    if (p2_valid) copy_brk_reg[BLOCK_PTR[`BR_FTQ_IDX_W-1:0]] <= taken_c;
    if (sq_valid) copy_brk_reg[SQUASH_PTR[`BR_FTQ_IDX_W-1:0]] <= 1'b1;
  end
  wire [`BR_FAULT_W-1:0] fetch_fault = `BR_FAULT_NONE;

  // Probe: looks the target up in P0, which may miss, and reports the one
  // block, with its start uncovered, at most one cycle after it is stored
  wire probe_has = !probed_reg && enqueued_reg;
  logic probe_waited_reg;
  assign pr_valid = !rst && probe_has && (probe_go_any || probe_waited_reg);

  always_ff @(posedge clk) begin
    if (rst) probe_waited_reg <= 1'b0;
    else probe_waited_reg <= probe_has && !pr_valid;
  end

  // Instruction cache: ready at least every other cycle, answers in order
  // one to four cycles after a request
  logic dm_ready_low_reg;
  wire dm_req_ready = dm_ready_any || dm_ready_low_reg;
  wire dm_req_valid;
  wire [`BR_WADDR_W-1:0] dm_req_win;
  wire dm_req_two;
  wire dm_kill;
  wire dm_req_fire = dm_req_valid && dm_req_ready;

  logic [STEP_W-1:0] resp_due_reg[4];
  logic [2:0] resp_count_reg;
  wire resp_now = resp_count_reg != 3'd0 && resp_due_reg[0] <= step_reg;
  logic [2:0] desc_count_reg;
  wire pop = resp_now && desc_count_reg != 3'd0;

  always_ff @(posedge clk) begin
    if (rst || dm_kill) begin
      resp_count_reg   <= '0;
      dm_ready_low_reg <= 1'b0;
    end else begin
      dm_ready_low_reg <= !dm_req_ready;
      if (pop) begin
        for (int i = 0; i < 3; i++) resp_due_reg[i] <= resp_due_reg[i+1];
        if (dm_req_fire) begin
          resp_due_reg[resp_count_reg-1'b1] <= step_reg + 5'd1 + 5'(resp_delay_any);
        end else begin
          resp_count_reg <= resp_count_reg - 1'b1;
        end
      end else if (dm_req_fire) begin
        resp_due_reg[resp_count_reg[1:0]] <= step_reg + 5'd1 + 5'(resp_delay_any);
        resp_count_reg <= resp_count_reg + 1'b1;
      end
    end
  end

  always_comb if (!rst) assume (resp_count_reg < 3'd4);

  // Decoder: descriptors pair with responses in order. The first live read
  // of a block leaves D4 as one micro-op D4_LATENCY cycles after its data.
  wire fb_push;
  wire [PTR_W-1:0] fb_ptr;
  wire [VA_W-1:0] fb_start;
  wire fb_drop;
  wire fb_stream;

  logic desc_live_reg[4];
  logic [PTR_W-1:0] desc_ptr_reg[4];
  logic [VA_W-1:0] desc_start_reg[4];
  logic d4_busy_reg;
  logic [STEP_W-1:0] d4_due_reg;
  logic [PTR_W-1:0] d4_ptr_reg;
  logic [VA_W-1:0] d4_pc_reg;
  logic d4_done_reg;
  wire d4_ready;
  wire bv_valid;
  wire bv_drop;
  // The verdict on a bypass read removes it when the plan did not hold
  wire verdict_dead = bv_valid && (bv_drop || !p2_valid);
  wire [1:0] last_slot = desc_count_reg[1:0] - 2'd1;
  wire d4_show = d4_busy_reg && d4_due_reg <= step_reg;
  wire d4_take = d4_show && d4_ready;

  always_ff @(posedge clk) begin
    if (rst || (sq_valid && sq_backend)) begin
      desc_count_reg <= '0;
      d4_busy_reg <= 1'b0;
      d4_done_reg <= 1'b0;
    end else begin
      if (pop) begin
        for (int i = 0; i < 3; i++) begin
          desc_live_reg[i]  <= desc_live_reg[i+1];
          desc_ptr_reg[i]   <= desc_ptr_reg[i+1];
          desc_start_reg[i] <= desc_start_reg[i+1];
        end
        if (desc_live_reg[0] && !(verdict_dead && desc_count_reg == 3'd1) && !d4_busy_reg &&
            !d4_done_reg) begin
          d4_busy_reg <= 1'b1;
          d4_due_reg  <= step_reg + 5'(D4_LATENCY);
          d4_ptr_reg  <= desc_ptr_reg[0];
          d4_pc_reg   <= desc_start_reg[0];
        end
      end
      if (verdict_dead && !pop && desc_count_reg != 3'd0) desc_live_reg[last_slot] <= 1'b0;
      if (fb_push) begin
        desc_live_reg[pop?desc_count_reg[1:0]-1'b1 : desc_count_reg[1:0]]  <= !fb_drop && fb_stream;
        desc_ptr_reg[pop?desc_count_reg[1:0]-1'b1 : desc_count_reg[1:0]]   <= fb_ptr;
        desc_start_reg[pop?desc_count_reg[1:0]-1'b1 : desc_count_reg[1:0]] <= fb_start;
      end
      desc_count_reg <= desc_count_reg + (fb_push ? 3'd1 : 3'd0) - (pop ? 3'd1 : 3'd0);
      if (d4_take) begin
        d4_busy_reg <= 1'b0;
        d4_done_reg <= 1'b1;
      end
    end
  end

  always_comb if (!rst) assume (desc_count_reg < 3'd4);

  logic [`BR_DEC_WIDTH-1:0] d4_valid;
  logic [`BR_DEC_WIDTH*UOP_W-1:0] d4_uop;
  logic [`BR_DEC_WIDTH*VA_W-1:0] d4_pc;
  logic [`BR_DEC_WIDTH*PTR_W-1:0] d4_ptr;

  always_comb begin
    d4_valid = '0;
    d4_uop = '0;
    d4_pc = '0;
    d4_ptr = '0;
    if (d4_show) begin
      d4_valid[0] = 1'b1;
      d4_uop[`BR_UOP_LAST] = 1'b1;
      d4_pc[0+:VA_W] = d4_pc_reg;
      d4_ptr[0+:PTR_W] = d4_ptr_reg;
    end
  end


  // Selector parts
  br_sel_dispatch u_dispatch (
      .clk             (clk),
      .rst             (rst),
      .sq_valid        (sq_valid),
      .sq_ptr          (sq_ptr),
      .sq_backend      (sq_backend),
      .sq_src          (sq_src),
      .sq_target       (sq_target),
      .probe_ptr       (probe_ptr),
      .fetch_present   (fetch_present),
      .fetch_uncovered (fetch_uncovered),
      .start_miss      (start_miss_any),
      .lm_valid        (1'b0),
      .lm_ptr          ({PTR_W{1'b0}}),
      .fetch_valid     (fetch_valid),
      .fetch_ptr       (fetch_ptr),
      .fetch_start     (fetch_start),
      .fetch_end_rel   (fetch_end_rel),
      .fetch_brk       (fetch_brk),
      .fetch_taken     (fetch_brk),
      .fetch_fault     (fetch_fault),
      .fetch_adv       (fetch_adv),
      .p0_valid        (p0_valid),
      .p0_pc           (target_c),
      .p0_guess_end_rel(end_c),
      .p0_guess_taken  (taken_c),
      .p1_valid        (p1_valid),
      .p2_valid        (p2_valid),
      .p2_ptr          (BLOCK_PTR),
      .stream_fault    (enq_fault),
      .copy_brk        (copy_brk_reg),
      .tail_ptr        (tail_ptr),
      .dm_req_valid    (dm_req_valid),
      .dm_req_ready    (dm_req_ready),
      .dm_req_win      (dm_req_win),
      .dm_req_two      (dm_req_two),
      .dm_kill         (dm_kill),
      .fb_push         (fb_push),
      .fb_space        (4'd8 - {1'b0, desc_count_reg}),
      .fb_ptr          (fb_ptr),
      .fb_win          (),
      .fb_two          (),
      .fb_stream       (fb_stream),
      .fb_start        (fb_start),
      .fb_end_rel      (),
      .fb_brk          (),
      .fb_taken        (),
      .fb_last         (),
      .fb_drop         (fb_drop),
      .fb_fault        (),
      .fb_bypass       (),
      .fb_shift        (),
      .bv_valid        (bv_valid),
      .bv_drop         (bv_drop),
      .wake            ()
  );


  wire [3:0] wr_count;
  wire [`BR_LANES*UOP_W-1:0] wr_uop;
  wire [`BR_LANES*VA_W-1:0] wr_pc;
  wire [`BR_LANES*PTR_W-1:0] wr_ptr;
  wire cut_valid;
  wire [PTR_W-1:0] cut_ptr;
  wire [REL_W-1:0] cut_rel;
  wire cut_keep;
  wire [1:0] cut_base;

  // The decoder takes each squash one cycle after the bus
  logic squash_last_reg;

  always_ff @(posedge clk) squash_last_reg <= !rst && sq_valid;

  br_sel_merge u_merge (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (sq_valid),
      .sq_ptr       (sq_ptr),
      .sq_rel       (sq_rel),
      .sq_keep      (sq_keep),
      .sq_backend   (sq_backend),
      .sq_target    (sq_target),
      .enq_valid    (p2_valid),
      .enq_ready    (1'b1),
      .enq_start    (target_c),
      .enq_end_rel  (end_c),
      .enq_taken    (taken_c),
      .tail_idx     (BLOCK_PTR[`BR_FTQ_IDX_W-1:0]),
      .d4_squash    (squash_last_reg),
      .d4_valid     (d4_valid),
      .d4_uop       (d4_uop),
      .d4_pc        (d4_pc),
      .d4_ptr       (d4_ptr),
      .d4_ready     (d4_ready),
      .u4_valid     ({`BR_LANES{1'b0}}),
      .u4_uop       ({`BR_LANES * UOP_W{1'b0}}),
      .u4_pc        ({`BR_LANES * VA_W{1'b0}}),
      .u4_ptr       ({`BR_LANES * PTR_W{1'b0}}),
      .u4_ready     (),
      .free_count   (7'd64),
      .wr_count     (wr_count),
      .wr_uop       (wr_uop),
      .wr_pc        (wr_pc),
      .wr_ptr       (wr_ptr),
      .cut_valid_reg(cut_valid),
      .cut_ptr_reg  (cut_ptr),
      .cut_rel_reg  (cut_rel),
      .cut_keep_reg (cut_keep),
      .cut_base_reg (cut_base),
      .expect_ptr   (),
      .cnt_uops_dec (),
      .cnt_uops_uoc ()
  );

  // Progress: the redirect target's first micro-op is written into the
  // micro-op queue within the bound, counted from the redirect cycle
  logic written_reg;

  always_ff @(posedge clk) begin
    if (rst) written_reg <= 1'b0;
    else if (wr_count != 4'd0) written_reg <= 1'b1;
  end

  always_comb begin
    if (!rst) begin
      if (step_reg == 5'(1 + PROGRESS_BOUND)) assert (written_reg || wr_count != 4'd0);
      if (wr_count != 4'd0) assert (wr_ptr[PTR_W-1:0] == BLOCK_PTR && wr_pc[VA_W-1:0] == target_c);
      // The bound is reached, and so is the fastest first write of the models
      cover (wr_count != 4'd0 && !written_reg && step_reg == 5'(1 + PROGRESS_BOUND));
      cover (wr_count != 4'd0 && !written_reg && step_reg == 5'd7);
    end
  end

endmodule
