// Source selector. The probe results split each stream between the micro-op
// cache path (br_sel_uoc, lines up to the first uncovered PC) and the decoder
// path (br_sel_dispatch, from there to the next break), and both run ahead in
// FTQ order. Cache lines pass a register stage (U4, br_sel_u4), and
// br_sel_merge writes the micro-ops of both paths into br_uopq in program
// order. A late cache miss cuts the decoder behind the missing PC and starts
// it again there.
`include "br_defs.vh"

module br_sel (
    input wire clk,
    input wire rst,

    // Squash bus
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire [  `BR_SQSRC_W-1:0] sq_src,
    input wire                     sq_taken,
    input wire [     `BR_VA_W-1:0] sq_target,

    // Source plan. The cache path keeps its copy of the probe results from
    // the report itself, the dispatch reads them from the FTQ.
    input wire [`BR_FTQ_PTR_W-1:0] probe_ptr,
    input wire                     pr_valid,
    input wire [`BR_FTQ_PTR_W-1:0] pr_ptr,
    input wire                     pr_present,
    input wire [     `BR_VA_W-1:0] pr_uncovered_pc,
    input wire                     start_miss,

    // Decoder squash: the squash bus or the cut of a late miss, one cycle
    // late from our registers
    output wire                     dsq_miss,
    output reg                      dsq_valid,
    output reg  [`BR_FTQ_PTR_W-1:0] dsq_ptr,
    output reg  [    `BR_REL_W-1:0] dsq_rel,
    output reg                      dsq_keep,
    output reg                      dsq_backend,
    output reg                      dsq_brk,
    output reg                      dsq_taken,

    // Late miss to the FTQ and the prefetcher
    output wire                     lm_valid,
    output wire [`BR_FTQ_PTR_W-1:0] lm_ptr,
    output wire [     `BR_VA_W-1:0] lm_pc,

    // FTQ fetch port
    input  wire                     fetch_valid,
    input  wire [`BR_FTQ_PTR_W-1:0] fetch_ptr,
    input  wire [     `BR_VA_W-1:0] fetch_start,
    input  wire [    `BR_REL_W-1:0] fetch_end_rel,
    input  wire                     fetch_brk,
    input  wire                     fetch_taken,
    input  wire [  `BR_FAULT_W-1:0] fetch_fault,
    output wire                     fetch_adv,
    input  wire [`BR_FTQ_PTR_W-1:0] final_ptr,

    // The cache path keeps its own copy of the targets
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BR_VA_W-1:0] fetch_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                fetch_present,
    input wire [`BR_VA_W-1:0] fetch_uncovered,

    // Predictor P0, P1 and the registered P2 copy of the enqueue
    input wire                     p0_valid,
    input wire [     `BR_VA_W-1:0] p0_pc,
    input wire [    `BR_REL_W-1:0] p0_guess_end_rel,
    input wire                     p0_guess_taken,
    input wire                     p1_valid,
    input wire [  `BR_FAULT_W-1:0] enq_fault,
    input wire [`BR_FTQ_PTR_W-1:0] tail_ptr,
    input wire                     p2_valid,
    input wire [`BR_FTQ_PTR_W-1:0] p2_ptr,
    input wire [     `BR_VA_W-1:0] p2_start,
    input wire [    `BR_REL_W-1:0] p2_end_rel,
    input wire                     p2_taken,

    // Demand port
    output wire                   dm_req_valid,
    input  wire                   dm_req_ready,
    output wire [`BR_WADDR_W-1:0] dm_req_win,
    output wire                   dm_req_two,
    output wire                   dm_kill,

    // Descriptor push
    output wire                     fb_push,
    input  wire [              3:0] fb_space,
    output wire [`BR_FTQ_PTR_W-1:0] fb_ptr,
    output wire [  `BR_WADDR_W-1:0] fb_win,
    output wire                     fb_two,
    output wire                     fb_stream,
    output wire [     `BR_VA_W-1:0] fb_start,
    output wire [    `BR_REL_W-1:0] fb_end_rel,
    output wire                     fb_brk,
    output wire                     fb_taken,
    output wire                     fb_last,
    output wire                     fb_drop,
    output wire [  `BR_FAULT_W-1:0] fb_fault,
    output wire                     fb_bypass,
    output wire                     fb_shift,

    // Verdict on a bypass read, one cycle after its push
    output wire bv_valid,
    output wire bv_drop,

    // D4
    input  wire [              `BR_DEC_WIDTH-1:0] d4_valid,
    input  wire [    `BR_DEC_WIDTH*`BR_UOP_W-1:0] d4_uop,
    input  wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] d4_pc,
    input  wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] d4_ptr,
    output wire                                   d4_ready,

    // Predecode correction from br_dec, and on to the FTQ
    input  wire                     dec_pd_valid,
    input  wire [`BR_FTQ_PTR_W-1:0] dec_pd_ptr,
    input  wire [    `BR_REL_W-1:0] dec_pd_rel,
    input  wire [    `BR_REL_W-1:0] dec_pd_end_rel,
    input  wire [     `BR_VA_W-1:0] dec_pd_target,
    output wire                     pd_valid,
    output wire [`BR_FTQ_PTR_W-1:0] pd_ptr,
    output wire [    `BR_REL_W-1:0] pd_rel,
    output wire [    `BR_REL_W-1:0] pd_end_rel,
    output wire [     `BR_VA_W-1:0] pd_target,

    // Micro-op cache fetch lookup and line out
    output wire                              ul_valid,
    output wire [              `BR_VA_W-1:0] ul_pc,
    input  wire                              ul_ready,
    input  wire                              ul_hit,
    input  wire [          `BR_UOC_VB_W-1:0] ul_vb,
    input  wire                              ud_valid,
    input  wire [              `BR_VA_W-1:0] ud_pc,
    input  wire [       `BR_UOC_COUNT_W-1:0] ud_count,
    input  wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] ud_uop,
    output wire                              ud_ready,
    output wire                              ud_flush,

    // Micro-ops to rename
    output wire [              `BR_LANES-1:0] m_uop_valid,
    output wire [    `BR_LANES*`BR_UOP_W-1:0] m_uop_data,
    output wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] m_uop_ftq,
    output wire [     `BR_LANES*`BR_VA_W-1:0] m_uop_pc,
    input  wire                               m_uop_ready,
    input  wire                               iq_empty,

    // Event counts
    output wire [3:0] cnt_uops_dec,
    output wire [3:0] cnt_uops_uoc,
    output wire       cnt_early_wake,
    output wire       cnt_empty
);

  `include "br_func.vh"


  localparam LANES = `BR_LANES;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam REL_W = `BR_REL_W;
  localparam WR_COUNT_W = 4;
  localparam BASE_W = 2;
  localparam IDX_W = `BR_FTQ_IDX_W;
  // One copy entry for every index value, so no read passes the end
  localparam COPIES = 1 << IDX_W;
  localparam [REL_W-1:0] REL_WINDOW = 6'd16;
  localparam [3:0] FB_EMPTY_SPACE = 4'd8;

  // Micro-op cache path
  wire [LANES-1:0] u3_valid;
  wire [LANES*`BR_UOP_W-1:0] u3_uop;
  wire [LANES*`BR_VA_W-1:0] u3_pc;
  wire [LANES*PTR_W-1:0] u3_ptr;
  wire u3_ready;
  wire uoc_lm_valid;
  wire [PTR_W-1:0] uoc_lm_ptr;
  wire [`BR_VA_W-1:0] uoc_lm_pc;
  wire uoc_pd_valid;
  wire [PTR_W-1:0] uoc_pd_ptr;
  wire [REL_W-1:0] uoc_pd_rel;
  wire [REL_W-1:0] uoc_pd_end_rel;
  wire [`BR_VA_W-1:0] uoc_pd_target;

  wire [COPIES-1:0] copy_brk;

  br_sel_uoc u_uoc (
      .clk            (clk),
      .rst            (rst),
      .sq_valid       (sq_valid),
      .sq_ptr         (sq_ptr),
      .sq_rel         (sq_rel),
      .sq_keep        (sq_keep),
      .sq_backend     (sq_backend),
      .sq_src         (sq_src),
      .sq_taken       (sq_taken),
      .p0_valid       (p0_valid),
      .p0_pc          (p0_pc),
      .p1_valid       (p1_valid),
      .p2_valid       (p2_valid),
      .p2_ptr         (p2_ptr),
      .p2_start       (p2_start),
      .p2_end_rel     (p2_end_rel),
      .p2_taken       (p2_taken),
      .tail_ptr       (tail_ptr),
      .copy_brk       (copy_brk),
      .probe_ptr      (probe_ptr),
      .pr_valid       (pr_valid),
      .pr_ptr         (pr_ptr),
      .pr_present     (pr_present),
      .pr_uncovered_pc(pr_uncovered_pc),
      .ul_valid       (ul_valid),
      .ul_pc          (ul_pc),
      .ul_ready       (ul_ready),
      .ul_hit         (ul_hit),
      .ul_vb          (ul_vb),
      .ud_valid       (ud_valid),
      .ud_pc          (ud_pc),
      .ud_count       (ud_count),
      .ud_uop         (ud_uop),
      .ud_ready       (ud_ready),
      .ud_flush       (ud_flush),
      .lm_valid       (uoc_lm_valid),
      .lm_ptr         (uoc_lm_ptr),
      .lm_pc          (uoc_lm_pc),
      .pd_valid       (uoc_pd_valid),
      .pd_ptr         (uoc_pd_ptr),
      .pd_rel         (uoc_pd_rel),
      .pd_end_rel     (uoc_pd_end_rel),
      .pd_target      (uoc_pd_target),
      .u3_valid       (u3_valid),
      .u3_uop         (u3_uop),
      .u3_pc          (u3_pc),
      .u3_ptr         (u3_ptr),
      .u3_ready       (u3_ready)
  );

  // Start window bit of every block, for the rel of a late-miss PC
  reg [COPIES-1:0] block_base_reg;

  always @(posedge clk) begin
    if (p2_valid) block_base_reg[p2_ptr[IDX_W-1:0]] <= p2_start[5];
  end

  // A late miss never goes out in a squash cycle. It waits while the
  // squash goes out and leaves in the first cycle without one, unless a
  // squash removes the missing PC itself. br_sel_uoc keeps its PC and block
  // meanwhile. This keeps the squash compare off the lm_* ports, which the
  // FTQ and the prefetcher use in the same cycle.
  reg lm_held_reg;

  wire miss_raised = uoc_lm_valid || (lm_held_reg && !rst);
  wire [PTR_W-1:0] miss_ptr = uoc_lm_ptr;
  wire [`BR_VA_W-1:0] miss_pc = uoc_lm_pc;
  wire [REL_W-1:0] miss_rel = {1'b0, miss_pc[5:1] - {block_base_reg[miss_ptr[IDX_W-1:0]], 4'b0000}};
  wire miss_removed = sq_backend || br_squashed(miss_ptr, miss_rel, sq_ptr, sq_rel, sq_keep);
  wire miss_take = miss_raised && !sq_valid;

  always @(posedge clk) begin
    if (rst) lm_held_reg <= 1'b0;
    else lm_held_reg <= miss_raised && sq_valid && !miss_removed;
  end

  assign lm_valid = miss_take;
  assign lm_ptr = miss_ptr;
  assign lm_pc = miss_pc;

  // Blocks the decoder reads from their second window, because their
  // stream starts there. The decoder counts rel from that window, so every
  // rel that crosses between br_dec and the FTQ is moved by one window.
  reg [COPIES-1:0] shifted_reg;

  always @(posedge clk) begin
    if (fb_push && !fb_drop) shifted_reg[fb_ptr[IDX_W-1:0]] <= fb_shift;
  end

  // The decoder's rel of a cut point. A read of the cut block pushed in the
  // same cycle is cut by br_dec too, in the rel of its own push. The bus and
  // the late miss are worked out side by side, and never meet in one cycle.
  wire bus_pushed = fb_push && !fb_drop && (fb_ptr == sq_ptr);
  wire bus_shifted = bus_pushed ? fb_shift : shifted_reg[sq_ptr[IDX_W-1:0]];
  wire bus_before = bus_shifted && (sq_rel < REL_WINDOW);
  wire [REL_W-1:0] bus_dec_rel = bus_before ? {REL_W{1'b0}} : sq_rel - {1'b0, bus_shifted, 4'b0000};

  wire miss_pushed = fb_push && !fb_drop && (fb_ptr == miss_ptr);
  wire miss_shifted = miss_pushed ? fb_shift : shifted_reg[miss_ptr[IDX_W-1:0]];
  wire miss_before = miss_shifted && (miss_rel < REL_WINDOW);
  wire [REL_W-1:0] miss_dec_rel = miss_before ? {REL_W{1'b0}} :
      miss_rel - {1'b0, miss_shifted, 4'b0000};

  // The decoder applies the squash one cycle after the bus, and only its
  // own D1 waits on the bus itself. A raised or held late miss makes D1
  // wait too, since either its cut or a squash that removes it follows.
  assign dsq_miss = miss_raised;

  always @(posedge clk) begin
    if (rst) dsq_valid <= 1'b0;
    else dsq_valid <= sq_valid || miss_take;
  end

  always @(posedge clk) begin
    if (sq_valid || miss_take) begin
      dsq_ptr     <= miss_take ? miss_ptr : sq_ptr;
      dsq_rel     <= miss_take ? miss_dec_rel : bus_dec_rel;
      dsq_keep    <= !miss_take && sq_keep && !bus_before;
      dsq_backend <= sq_backend && !miss_take;
      dsq_brk     <= (sq_src == `BR_SQSRC_OVERRIDE) && !miss_take;
      dsq_taken   <= sq_taken && (sq_src == `BR_SQSRC_OVERRIDE) && !miss_take;
    end
  end

  // Predecode corrections of both paths, the older one goes to the FTQ
  wire pd_shifted = shifted_reg[dec_pd_ptr[IDX_W-1:0]];
  wire [REL_W-1:0] dec_pd_ftq_rel = dec_pd_rel + {1'b0, pd_shifted, 4'b0000};
  wire [REL_W-1:0] dec_pd_ftq_end = dec_pd_end_rel + {1'b0, pd_shifted, 4'b0000};
  wire pd_from_uoc = uoc_pd_valid && (!dec_pd_valid || br_ptr_older(
      uoc_pd_ptr, dec_pd_ptr
  ) || ((uoc_pd_ptr == dec_pd_ptr) && (uoc_pd_rel < dec_pd_ftq_rel)));

  assign pd_valid = dec_pd_valid || uoc_pd_valid;
  assign pd_ptr = pd_from_uoc ? uoc_pd_ptr : dec_pd_ptr;
  assign pd_rel = pd_from_uoc ? uoc_pd_rel : dec_pd_ftq_rel;
  assign pd_end_rel = pd_from_uoc ? uoc_pd_end_rel : dec_pd_ftq_end;
  assign pd_target = pd_from_uoc ? uoc_pd_target : dec_pd_target;

  // Dispatch. br_dec drops every stored descriptor at the end of the cycle
  // in which it applies a back-end squash, so its whole space is free then.
  wire wake;
  wire [3:0] dec_space = (dsq_valid && dsq_backend) ? FB_EMPTY_SPACE : fb_space;

  // A probe result for the block at the fetch pointer reaches the FTQ's
  // fetch word a cycle late, so the dispatch takes it from br_pfe's flops
  wire fetch_probed = pr_valid && (pr_ptr == fetch_ptr);
  wire [PTR_W-1:0] plan_probe_ptr = fetch_probed ? br_ptr_inc(pr_ptr) : probe_ptr;
  wire plan_present = fetch_probed ? pr_present : fetch_present;
  wire [`BR_VA_W-1:0] plan_uncovered = fetch_probed ? pr_uncovered_pc : fetch_uncovered;

  br_sel_dispatch u_dispatch (
      .clk             (clk),
      .rst             (rst),
      .sq_valid        (sq_valid),
      .sq_ptr          (sq_ptr),
      .sq_backend      (sq_backend),
      .sq_src          (sq_src),
      .sq_target       (sq_target),
      .probe_ptr       (plan_probe_ptr),
      .fetch_present   (plan_present),
      .fetch_uncovered (plan_uncovered),
      .start_miss      (start_miss),
      .lm_valid        (miss_take),
      .lm_ptr          (miss_ptr),
      .fetch_valid     (fetch_valid),
      .fetch_ptr       (fetch_ptr),
      .fetch_start     (fetch_start),
      .fetch_end_rel   (fetch_end_rel),
      .fetch_brk       (fetch_brk),
      .fetch_taken     (fetch_taken),
      .fetch_fault     (fetch_fault),
      .fetch_adv       (fetch_adv),
      .p0_valid        (p0_valid),
      .p0_pc           (p0_pc),
      .p0_guess_end_rel(p0_guess_end_rel),
      .p0_guess_taken  (p0_guess_taken),
      .p1_valid        (p1_valid),
      .p2_valid        (p2_valid),
      .p2_ptr          (p2_ptr),
      .stream_fault    (enq_fault),
      .copy_brk        (copy_brk),
      .tail_ptr        (tail_ptr),
      .dm_req_valid    (dm_req_valid),
      .dm_req_ready    (dm_req_ready),
      .dm_req_win      (dm_req_win),
      .dm_req_two      (dm_req_two),
      .dm_kill         (dm_kill),
      .fb_push         (fb_push),
      .fb_space        (dec_space),
      .fb_ptr          (fb_ptr),
      .fb_win          (fb_win),
      .fb_two          (fb_two),
      .fb_stream       (fb_stream),
      .fb_start        (fb_start),
      .fb_end_rel      (fb_end_rel),
      .fb_brk          (fb_brk),
      .fb_taken        (fb_taken),
      .fb_last         (fb_last),
      .fb_drop         (fb_drop),
      .fb_fault        (fb_fault),
      .fb_bypass       (fb_bypass),
      .fb_shift        (fb_shift),
      .bv_valid        (bv_valid),
      .bv_drop         (bv_drop),
      .wake            (wake)
  );


  // U4: the cut line in registers before the merge
  wire [LANES-1:0] u4_valid;
  wire [LANES*`BR_UOP_W-1:0] u4_uop;
  wire [LANES*`BR_VA_W-1:0] u4_pc;
  wire [LANES*PTR_W-1:0] u4_ptr;
  wire u4_ready;
  wire cut_valid;
  wire [PTR_W-1:0] cut_ptr;
  wire [REL_W-1:0] cut_rel;
  wire cut_keep;
  wire [BASE_W-1:0] cut_base;

  br_sel_u4 u_u4 (
      .clk      (clk),
      .rst      (rst),
      .flush    (sq_valid && sq_backend),
      .cut_valid(cut_valid),
      .cut_ptr  (cut_ptr),
      .cut_rel  (cut_rel),
      .cut_keep (cut_keep),
      .cut_base (cut_base),
      .u3_valid (u3_valid),
      .u3_uop   (u3_uop),
      .u3_pc    (u3_pc),
      .u3_ptr   (u3_ptr),
      .u3_ready (u3_ready),
      .u4_valid (u4_valid),
      .u4_uop   (u4_uop),
      .u4_pc    (u4_pc),
      .u4_ptr   (u4_ptr),
      .u4_ready (u4_ready)
  );

  // Merge
  wire [`BR_UOPQ_PTR_W-1:0] free_count;
  wire [WR_COUNT_W-1:0] wr_count;
  wire [LANES*`BR_UOP_W-1:0] wr_uop;
  wire [LANES*`BR_VA_W-1:0] wr_pc;
  wire [LANES*PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] expect_ptr;
  wire [WR_COUNT_W-1:0] uops_dec_written;
  wire [WR_COUNT_W-1:0] uops_uoc_written;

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
      .enq_start    (p2_start),
      .enq_end_rel  (p2_end_rel),
      .enq_taken    (p2_taken),
      .tail_idx     (p2_ptr[`BR_FTQ_IDX_W-1:0]),
      .d4_squash    (dsq_valid),
      .d4_valid     (d4_valid),
      .d4_uop       (d4_uop),
      .d4_pc        (d4_pc),
      .d4_ptr       (d4_ptr),
      .d4_ready     (d4_ready),
      .u4_valid     (u4_valid),
      .u4_uop       (u4_uop),
      .u4_pc        (u4_pc),
      .u4_ptr       (u4_ptr),
      .u4_ready     (u4_ready),
      .free_count   (free_count),
      .wr_count     (wr_count),
      .wr_uop       (wr_uop),
      .wr_pc        (wr_pc),
      .wr_ptr       (wr_ptr),
      .cut_valid_reg(cut_valid),
      .cut_ptr_reg  (cut_ptr),
      .cut_rel_reg  (cut_rel),
      .cut_keep_reg (cut_keep),
      .cut_base_reg (cut_base),
      .expect_ptr   (expect_ptr),
      .cnt_uops_dec (uops_dec_written),
      .cnt_uops_uoc (uops_uoc_written)
  );

  // Queue
  br_uopq u_uopq (
      .clk       (clk),
      .rst       (rst),
      .flush     (sq_valid && sq_backend),
      .cut_valid (cut_valid),
      .cut_ptr   (cut_ptr),
      .cut_rel   (cut_rel),
      .cut_keep  (cut_keep),
      .cut_base  (cut_base),
      .wr_count  (wr_count),
      .wr_uop    (wr_uop),
      .wr_pc     (wr_pc),
      .wr_ptr    (wr_ptr),
      .free_count(free_count),
      .final_ptr (final_ptr),
      .out_valid (m_uop_valid),
      .out_uop   (m_uop_data),
      .out_pc    (m_uop_pc),
      .out_ftq   (m_uop_ftq),
      .out_ready (m_uop_ready)
  );

  // Events. A wake is early while the merge still waits for code older than
  // the woken block. The events leave through registers, because br_port
  // passes them on to br_regs in the same cycle and has no time left for a
  // chain that starts at the squash bus.
  reg [WR_COUNT_W-1:0] cnt_uops_dec_reg;
  reg [WR_COUNT_W-1:0] cnt_uops_uoc_reg;
  reg                  cnt_early_wake_reg;
  reg                  cnt_empty_reg;

  always @(posedge clk) begin
    if (rst) begin
      cnt_uops_dec_reg   <= {WR_COUNT_W{1'b0}};
      cnt_uops_uoc_reg   <= {WR_COUNT_W{1'b0}};
      cnt_early_wake_reg <= 1'b0;
      cnt_empty_reg      <= 1'b0;
    end else begin
      cnt_uops_dec_reg   <= uops_dec_written;
      cnt_uops_uoc_reg   <= uops_uoc_written;
      cnt_early_wake_reg <= wake && !br_ptr_older(fb_ptr, expect_ptr);
      cnt_empty_reg      <= !m_uop_valid[0] && iq_empty;
    end
  end

  assign cnt_uops_dec   = cnt_uops_dec_reg;
  assign cnt_uops_uoc   = cnt_uops_uoc_reg;
  assign cnt_early_wake = cnt_early_wake_reg;
  assign cnt_empty      = cnt_empty_reg;

endmodule
