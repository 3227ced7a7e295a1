// Decoder: fetch buffer and four stages, six instructions wide.
//
// Demand responses land in the fetch buffer beside their descriptors. D1
// finds instruction starts, D2 expands RVC and decodes, D3 fuses and cracks
// and D4 holds the micro-ops until the queue takes them. The stages run on a
// gated clock that stops when nothing is in flight and restarts in the cycle
// a descriptor, a response or a squash arrives. br_sel hands us each squash
// one cycle after the bus, from its registers, and every stage applies it
// then. D1 also stands still in the bus cycle itself.
`include "br_defs.vh"

module br_dec (
    input wire clk,
    input wire rst,

    // Squash on the bus, and a late miss raised in br_sel: D1 waits
    input wire sq_valid,
    input wire dsq_miss,

    // Decoder squash, the cycle after the bus
    input wire                     dsq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] dsq_ptr,
    input wire [    `BR_REL_W-1:0] dsq_rel,
    input wire                     dsq_keep,
    input wire                     dsq_backend,
    input wire                     dsq_brk,
    input wire                     dsq_taken,

    // Descriptor push
    input  wire                     fb_push,
    output wire [              3:0] fb_space,
    input  wire [`BR_FTQ_PTR_W-1:0] fb_ptr,
    input  wire [  `BR_WADDR_W-1:0] fb_win,
    input  wire                     fb_two,
    input  wire                     fb_stream,
    input  wire [     `BR_VA_W-1:0] fb_start,
    input  wire [    `BR_REL_W-1:0] fb_end_rel,
    input  wire                     fb_brk,
    input  wire                     fb_taken,
    input  wire                     fb_last,
    input  wire                     fb_drop,
    input  wire [  `BR_FAULT_W-1:0] fb_fault,
    input  wire                     fb_bypass,
    input  wire                     fb_shift,

    // Verdict on the bypass read pushed in the last cycle
    input wire                 bv_valid,
    input wire                 bv_drop,
    input wire                 bv_enq,
    input wire [`BR_REL_W-1:0] bv_end_rel,
    input wire                 bv_brk,

    // Demand response
    input wire                     dm_resp_valid,
    input wire [   `BR_LINE_W-1:0] dm_resp_data,
    input wire [2*`BR_FAULT_W-1:0] dm_resp_fault,

    // Micro-ops to the queue
    output wire [              `BR_DEC_WIDTH-1:0] d4_valid,
    output wire [    `BR_DEC_WIDTH*`BR_UOP_W-1:0] d4_uop,
    output wire [     `BR_DEC_WIDTH*`BR_VA_W-1:0] d4_pc,
    output wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] d4_ptr,
    input  wire                                   d4_ready,

    // Predecode correction
    output wire                     pd_valid,
    output wire [`BR_FTQ_PTR_W-1:0] pd_ptr,
    output wire [    `BR_REL_W-1:0] pd_rel,
    output wire [    `BR_REL_W-1:0] pd_end_rel,
    output wire [     `BR_VA_W-1:0] pd_target,

    // Fill builder
    input  wire                               nocache_all,
    output wire [          `BR_DEC_WIDTH-1:0] fbo_valid,
    output wire [`BR_DEC_WIDTH*`BR_UOP_W-1:0] fbo_uop,
    output wire [ `BR_DEC_WIDTH*`BR_VA_W-1:0] fbo_pc,
    output wire [          `BR_DEC_WIDTH-1:0] fbo_taken,
    output wire [          `BR_DEC_WIDTH-1:0] fbo_entry,
    output wire [          `BR_DEC_WIDTH-1:0] fbo_cacheable,

    output wire idle
);

  localparam LANES = `BR_DEC_WIDTH;
  localparam PW = `BR_FTQ_PTR_W;
  localparam RW = `BR_REL_W;
  localparam VW = `BR_VA_W;
  localparam FW = `BR_FAULT_W;
  localparam CW = `BR_CAUSE_W;
  localparam FB_DEPTH = 8;
  localparam FB_CNT_W = 4;

  // Clock gate. The wake inputs enable the clock in the cycle they arrive,
  // so a bypass read pays no cycle for the wake and a squash or a probe
  // mark always reaches the held state.
  wire gclk;
  wire align_busy;
  wire fuse_busy;
  wire [LANES-1:0] d2_valid;
  wire [FB_CNT_W-1:0] fb_count;
  wire stage_busy = (fb_count != {FB_CNT_W{1'b0}}) || fuse_busy || (|d4_valid) || align_busy;
  wire clock_en = stage_busy || rst || fb_push || bv_valid || dm_resp_valid || dsq_valid ||
      nocache_all;

  assign idle = !stage_busy;

  br_clock_gate u_clock_gate (
      .clk    (clk),
      .en     (clock_en),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  // Fetch buffer
  wire                   h0_new;
  wire                   h1_new;
  wire                   h2_new;
  wire                   h0_q_first;
  wire                   h0_q_two;
  wire                   h0_q_stream;
  wire [            1:0] h0_q_roff;
  wire                   h0_q_last;
  wire                   h0_q_use_start;
  wire [            6:0] h0_q_idx;
  wire [            6:0] h0_q_own_end;
  wire                   h0_q_n0_pos;
  wire [           17:0] h0_q_below0;
  wire [           17:0] h0_q_at0;
  wire [           17:0] h0_q_below1;
  wire [           17:0] h0_q_at1;
  wire [           17:0] h0_q_below2;
  wire [           17:0] h0_q_at2;
  wire [            6:0] h0_q_idx1;
  wire [            6:0] h0_q_idx2;
  wire [            6:0] h0_q_own_end1;
  wire [            6:0] h0_q_base1;
  wire [            6:0] h0_q_own_end2;
  wire [            6:0] h0_q_base2;
  wire [            6:1] d1_pos_lo;
  wire                   d1_start_ok;
  wire                   d1_resume;
  wire                   h0_q_brk;
  wire                   h0_q_taken;
  wire                   h0_q_dead;
  wire                   h1_q_first;
  wire [            1:0] h1_q_roff;
  wire                   h1_q_last;
  wire                   h1_q_brk;
  wire                   h1_q_taken;
  wire                   h1_q_dead;
  wire                   h2_q_first;
  wire [            1:0] h2_q_roff;
  wire                   h2_q_last;
  wire                   h2_q_brk;
  wire                   h2_q_taken;
  wire                   h2_q_dead;
  wire                   h0_has_data;
  wire                   h0_cut_valid;
  wire [         RW-1:0] h0_cut_rel;
  wire                   h0_cut_keep;
  wire [         PW-1:0] h0_ptr;
  wire [`BR_WADDR_W-1:0] h0_win;
  wire                   h0_two;
  wire                   h0_stream;
  wire [         VW-1:0] h0_start;
  wire [       2*FW-1:0] h0_fault;
  wire [ `BR_LINE_W-1:0] h0_data;
  wire                   h0_nocache;
  wire                   h0_extra_end;
  wire                   h1_has_data;
  wire                   h1_cut_valid;
  wire [         RW-1:0] h1_cut_rel;
  wire                   h1_cut_keep;
  wire [         PW-1:0] h1_ptr;
  wire [`BR_WADDR_W-1:0] h1_win;
  wire                   h1_two;
  wire                   h1_stream;
  wire [            4:1] h1_start_hw;
  wire [       2*FW-1:0] h1_fault;
  wire [ `BR_LINE_W-1:0] h1_data;
  wire                   h1_nocache;
  wire                   h1_extra_end;
  wire                   h2_has_data;
  wire                   h2_cut_valid;
  wire [         RW-1:0] h2_cut_rel;
  wire                   h2_cut_keep;
  wire [         PW-1:0] h2_ptr;
  wire [`BR_WADDR_W-1:0] h2_win;
  wire                   h2_two;
  wire                   h2_stream;
  wire [            4:1] h2_start_hw;
  wire [       2*FW-1:0] h2_fault;
  wire [ `BR_LINE_W-1:0] h2_data;
  wire                   h2_nocache;
  wire                   h2_extra_end;
  wire [            1:0] pop_count;
  wire [            3:0] pop_sel;
  wire                   bv_last;
  wire                   bv_moved;
  wire                   bv_redo;
  wire                   sq_end_found;
  wire [         RW-1:0] sq_end_rel;

  // Instruction in D3 or D4 at the squash point
  wire                   late_hit;
  wire [         RW-1:0] late_rel;
  wire [         RW-1:0] late_start;
  wire [            2:0] late_size;
  wire [         VW-1:0] late_pc;
  wire                   late_jump;
  wire [      LANES-1:0] d2_keep;
  wire                   ov_superseded;

  br_dec_fetchbuf #(
      .DEPTH(FB_DEPTH),
      .IDX_W(3),
      .CNT_W(FB_CNT_W)
  ) u_fetchbuf (
      .clk           (gclk),
      .rst           (rst),
      .sq_valid      (dsq_valid),
      .sq_ptr        (dsq_ptr),
      .sq_rel        (dsq_rel),
      .sq_keep       (dsq_keep),
      .sq_backend    (dsq_backend),
      .sq_brk        (dsq_brk),
      .sq_taken      (dsq_taken),
      .fb_push       (fb_push),
      .fb_space      (fb_space),
      .fb_ptr        (fb_ptr),
      .fb_win        (fb_win),
      .fb_two        (fb_two),
      .fb_stream     (fb_stream),
      .fb_start      (fb_start),
      .fb_end_rel    (fb_end_rel),
      .fb_brk        (fb_brk),
      .fb_taken      (fb_taken),
      .fb_last       (fb_last),
      .fb_drop       (fb_drop),
      .fb_fault      (fb_fault),
      .fb_bypass     (fb_bypass),
      .fb_shift      (fb_shift),
      .bv_valid      (bv_valid),
      .bv_drop       (bv_drop),
      .bv_enq        (bv_enq),
      .bv_end_rel    (bv_end_rel),
      .bv_brk        (bv_brk),
      .bv_last       (bv_last),
      .bv_moved      (bv_moved),
      .bv_redo       (bv_redo),
      .dm_resp_valid (dm_resp_valid),
      .dm_resp_data  (dm_resp_data),
      .dm_resp_fault (dm_resp_fault),
      .nocache_all   (nocache_all),
      .pop_sel       (pop_sel),
      .pos_lo        (d1_pos_lo),
      .start_ok      (d1_start_ok),
      .resume        (d1_resume),
      .count         (fb_count),
      .h0_new        (h0_new),
      .h1_new        (h1_new),
      .h2_new        (h2_new),
      .h0_q_first    (h0_q_first),
      .h0_q_two      (h0_q_two),
      .h0_q_stream   (h0_q_stream),
      .h0_q_roff     (h0_q_roff),
      .h0_q_use_start(h0_q_use_start),
      .h0_q_idx      (h0_q_idx),
      .h0_q_own_end  (h0_q_own_end),
      .h0_q_n0_pos   (h0_q_n0_pos),
      .h0_q_below0   (h0_q_below0),
      .h0_q_at0      (h0_q_at0),
      .h0_q_below1   (h0_q_below1),
      .h0_q_at1      (h0_q_at1),
      .h0_q_below2   (h0_q_below2),
      .h0_q_at2      (h0_q_at2),
      .h0_q_idx1     (h0_q_idx1),
      .h0_q_idx2     (h0_q_idx2),
      .h0_q_own_end1 (h0_q_own_end1),
      .h0_q_base1    (h0_q_base1),
      .h0_q_own_end2 (h0_q_own_end2),
      .h0_q_base2    (h0_q_base2),
      .h0_q_last     (h0_q_last),
      .h0_q_brk      (h0_q_brk),
      .h0_q_taken    (h0_q_taken),
      .h0_q_dead     (h0_q_dead),
      .h1_q_first    (h1_q_first),
      .h1_q_roff     (h1_q_roff),
      .h1_q_last     (h1_q_last),
      .h1_q_brk      (h1_q_brk),
      .h1_q_taken    (h1_q_taken),
      .h1_q_dead     (h1_q_dead),
      .h2_q_first    (h2_q_first),
      .h2_q_roff     (h2_q_roff),
      .h2_q_last     (h2_q_last),
      .h2_q_brk      (h2_q_brk),
      .h2_q_taken    (h2_q_taken),
      .h2_q_dead     (h2_q_dead),
      .h0_has_data   (h0_has_data),
      .h0_cut_valid  (h0_cut_valid),
      .h0_cut_rel    (h0_cut_rel),
      .h0_cut_keep   (h0_cut_keep),
      .h0_ptr        (h0_ptr),
      .h0_win        (h0_win),
      .h0_two        (h0_two),
      .h0_stream     (h0_stream),
      .h0_start      (h0_start),
      .h0_fault      (h0_fault),
      .h0_data       (h0_data),
      .h0_nocache    (h0_nocache),
      .h0_extra_end      (h0_extra_end),
      .h1_has_data   (h1_has_data),
      .h1_cut_valid  (h1_cut_valid),
      .h1_cut_rel    (h1_cut_rel),
      .h1_cut_keep   (h1_cut_keep),
      .h1_ptr        (h1_ptr),
      .h1_win        (h1_win),
      .h1_two        (h1_two),
      .h1_stream     (h1_stream),
      .h1_start_hw   (h1_start_hw),
      .h1_fault      (h1_fault),
      .h1_data       (h1_data),
      .h1_nocache    (h1_nocache),
      .h1_extra_end      (h1_extra_end),
      .h2_has_data   (h2_has_data),
      .h2_cut_valid  (h2_cut_valid),
      .h2_cut_rel    (h2_cut_rel),
      .h2_cut_keep   (h2_cut_keep),
      .h2_ptr        (h2_ptr),
      .h2_win        (h2_win),
      .h2_two        (h2_two),
      .h2_stream     (h2_stream),
      .h2_start_hw   (h2_start_hw),
      .h2_fault      (h2_fault),
      .h2_data       (h2_data),
      .h2_nocache    (h2_nocache),
      .h2_extra_end      (h2_extra_end),
      .sq_end_found  (sq_end_found),
      .sq_end_rel    (sq_end_rel)
  );

  // D1
  wire                stop_valid;
  wire [      PW-1:0] stop_ptr;
  wire [      RW-1:0] stop_rel;
  wire                d2_take;
  wire [LANES*32-1:0] d2_bits;
  wire [LANES*VW-1:0] d2_pc;
  wire [LANES*PW-1:0] d2_ptr;
  wire [LANES*RW-1:0] d2_rel;
  wire [LANES*FW-1:0] d2_fault;
  wire [   LANES-1:0] d2_hihalf;
  wire [   LANES-1:0] d2_taken;
  wire [   LANES-1:0] d2_entry;
  wire [   LANES-1:0] d2_nocache;

  br_dec_align u_align (
      .clk           (gclk),
      .rst           (rst),
      .sq_arrive     (sq_valid || dsq_miss),
      .sq_valid      (dsq_valid),
      .sq_ptr        (dsq_ptr),
      .sq_rel        (dsq_rel),
      .sq_keep       (dsq_keep),
      .sq_backend    (dsq_backend),
      .sq_brk        (dsq_brk),
      .sq_taken      (dsq_taken),
      .h0_new        (h0_new),
      .h1_new        (h1_new),
      .h2_new        (h2_new),
      .h0_q_first    (h0_q_first),
      .h0_q_two      (h0_q_two),
      .h0_q_stream   (h0_q_stream),
      .h0_q_roff     (h0_q_roff),
      .h0_q_use_start(h0_q_use_start),
      .h0_q_idx      (h0_q_idx),
      .h0_q_own_end  (h0_q_own_end),
      .h0_q_n0_pos   (h0_q_n0_pos),
      .h0_q_below0   (h0_q_below0),
      .h0_q_at0      (h0_q_at0),
      .h0_q_below1   (h0_q_below1),
      .h0_q_at1      (h0_q_at1),
      .h0_q_below2   (h0_q_below2),
      .h0_q_at2      (h0_q_at2),
      .h0_q_idx1     (h0_q_idx1),
      .h0_q_idx2     (h0_q_idx2),
      .h0_q_own_end1 (h0_q_own_end1),
      .h0_q_base1    (h0_q_base1),
      .h0_q_own_end2 (h0_q_own_end2),
      .h0_q_base2    (h0_q_base2),
      .h0_q_last     (h0_q_last),
      .h0_q_brk      (h0_q_brk),
      .h0_q_taken    (h0_q_taken),
      .h0_q_dead     (h0_q_dead),
      .h1_q_first    (h1_q_first),
      .h1_q_roff     (h1_q_roff),
      .h1_q_last     (h1_q_last),
      .h1_q_brk      (h1_q_brk),
      .h1_q_taken    (h1_q_taken),
      .h1_q_dead     (h1_q_dead),
      .h2_q_first    (h2_q_first),
      .h2_q_roff     (h2_q_roff),
      .h2_q_last     (h2_q_last),
      .h2_q_brk      (h2_q_brk),
      .h2_q_taken    (h2_q_taken),
      .h2_q_dead     (h2_q_dead),
      .h0_has_data   (h0_has_data),
      .h0_cut_valid  (h0_cut_valid),
      .h0_cut_rel    (h0_cut_rel),
      .h0_cut_keep   (h0_cut_keep),
      .h0_ptr        (h0_ptr),
      .h0_win        (h0_win),
      .h0_two        (h0_two),
      .h0_stream     (h0_stream),
      .h0_start      (h0_start),
      .h0_fault      (h0_fault),
      .h0_data       (h0_data),
      .h0_nocache    (h0_nocache),
      .h0_extra_end      (h0_extra_end),
      .h1_has_data   (h1_has_data),
      .h1_cut_valid  (h1_cut_valid),
      .h1_cut_rel    (h1_cut_rel),
      .h1_cut_keep   (h1_cut_keep),
      .h1_ptr        (h1_ptr),
      .h1_win        (h1_win),
      .h1_two        (h1_two),
      .h1_stream     (h1_stream),
      .h1_start_hw   (h1_start_hw),
      .h1_fault      (h1_fault),
      .h1_data       (h1_data),
      .h1_nocache    (h1_nocache),
      .h1_extra_end      (h1_extra_end),
      .h2_has_data   (h2_has_data),
      .h2_cut_valid  (h2_cut_valid),
      .h2_cut_rel    (h2_cut_rel),
      .h2_cut_keep   (h2_cut_keep),
      .h2_ptr        (h2_ptr),
      .h2_win        (h2_win),
      .h2_two        (h2_two),
      .h2_stream     (h2_stream),
      .h2_start_hw   (h2_start_hw),
      .h2_fault      (h2_fault),
      .h2_data       (h2_data),
      .h2_nocache    (h2_nocache),
      .h2_extra_end      (h2_extra_end),
      .bv_end_rel    (bv_end_rel),
      .bv_brk        (bv_brk),
      .bv_last       (bv_last),
      .bv_moved      (bv_moved),
      .bv_redo       (bv_redo),
      .nocache_all   (nocache_all),
      .pop_count     (pop_count),
      .pop_sel       (pop_sel),
      .pos_lo        (d1_pos_lo),
      .start_ok      (d1_start_ok),
      .resume        (d1_resume),
      .d2_take       (d2_take),
      .d2_valid      (d2_valid),
      .d2_bits       (d2_bits),
      .d2_pc         (d2_pc),
      .d2_ptr        (d2_ptr),
      .d2_rel        (d2_rel),
      .d2_fault      (d2_fault),
      .d2_hihalf     (d2_hihalf),
      .d2_taken      (d2_taken),
      .d2_entry      (d2_entry),
      .d2_nocache    (d2_nocache),
      .pd_valid      (pd_valid),
      .pd_ptr        (pd_ptr),
      .pd_rel        (pd_rel),
      .pd_end_rel    (pd_end_rel),
      .pd_target     (pd_target),
      .stop_valid    (stop_valid),
      .stop_ptr      (stop_ptr),
      .stop_rel      (stop_rel),
      .late_hit      (late_hit),
      .late_rel      (late_rel),
      .late_start    (late_start),
      .late_size     (late_size),
      .late_pc       (late_pc),
      .late_jump     (late_jump),
      .sq_end_found  (sq_end_found),
      .sq_end_rel    (sq_end_rel),
      .d2_keep       (d2_keep),
      .ov_superseded (ov_superseded),
      .busy          (align_busy)
  );

  // D2: expansion and decode, one slot per lane
  wire [LANES*32-1:0] d3_insn;
  wire [   LANES-1:0] d3_rvc;
  wire [   LANES-1:0] d3_exc;
  wire [LANES*CW-1:0] d3_cause;
  wire [   LANES-1:0] d3_hihalf;
  wire [   LANES-1:0] d3_crack;
  wire [ LANES*2-1:0] d3_head_kind;
  wire [ LANES*3-1:0] d3_tail_kind;
  wire [ LANES*5-1:0] d3_rd;
  wire [ LANES*5-1:0] d3_rs1;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_slot
      wire [31:0] raw = d2_bits[32*g+:32];
      wire [FW-1:0] fault = d2_fault[FW*g+:FW];
      wire is_rvc = (raw[1:0] != 2'b11);
      wire [31:0] expanded;
      wire rvc_illegal;
      wire legal;
      wire [31:0] insn = is_rvc ? expanded : raw;
      wire fetch_fault = (fault != `BR_FAULT_NONE);
      wire illegal = (is_rvc && rvc_illegal) || !legal;

      br_dec_rvc u_rvc (
          .c      (raw[15:0]),
          .insn   (expanded),
          .illegal(rvc_illegal)
      );

      br_dec_decode u_decode (
          .insn     (insn),
          .legal    (legal),
          .crack    (d3_crack[g]),
          .head_kind(d3_head_kind[2*g+:2]),
          .tail_kind(d3_tail_kind[3*g+:3]),
          .rd       (d3_rd[5*g+:5]),
          .rs1      (d3_rs1[5*g+:5])
      );

      // A fetch fault carries no bits, an illegal encoding its bits as fetched
      assign d3_exc[g] = fetch_fault || illegal;
      assign d3_rvc[g] = !fetch_fault && is_rvc;
      assign d3_hihalf[g] = fetch_fault && d2_hihalf[g];
      assign d3_insn[32*g+:32] = fetch_fault ? 32'b0 : (illegal ? raw : insn);
      assign d3_cause[CW*g+:CW] = !fetch_fault ? `BR_CAUSE_ILLEGAL :
          ((fault == `BR_FAULT_PAGE) ? `BR_CAUSE_FETCH_PAGE : `BR_CAUSE_FETCH_ACCESS);
    end
  endgenerate

  // D3 and D4
  wire [LANES-1:0] d4_taken;
  wire [LANES-1:0] d4_entry;
  wire [LANES-1:0] d4_nocache;

  br_dec_fuse u_fuse (
      .clk         (gclk),
      .rst         (rst),
      .sq_valid    (dsq_valid),
      .sq_ptr      (dsq_ptr),
      .sq_rel      (dsq_rel),
      .sq_keep     (dsq_keep),
      .sq_backend  (dsq_backend),
      .sq_brk      (dsq_brk),
      .sq_taken    (dsq_taken),
      .sq_ignore   (ov_superseded),
      .in_keep     (d2_keep),
      .in_valid    (d2_valid),
      .in_take     (d2_take),
      .in_insn     (d3_insn),
      .in_rvc      (d3_rvc),
      .in_pc       (d2_pc),
      .in_ptr      (d2_ptr),
      .in_rel      (d2_rel),
      .in_exc      (d3_exc),
      .in_cause    (d3_cause),
      .in_hihalf   (d3_hihalf),
      .in_crack    (d3_crack),
      .in_head_kind(d3_head_kind),
      .in_tail_kind(d3_tail_kind),
      .in_rd       (d3_rd),
      .in_rs1      (d3_rs1),
      .in_taken    (d2_taken),
      .in_entry    (d2_entry),
      .in_nocache  (d2_nocache),
      .nocache_all (nocache_all),
      .d4_valid    (d4_valid),
      .d4_uop      (d4_uop),
      .d4_pc       (d4_pc),
      .d4_ptr      (d4_ptr),
      .d4_taken    (d4_taken),
      .d4_entry    (d4_entry),
      .d4_nocache  (d4_nocache),
      .d4_ready    (d4_ready),
      .stop_valid  (stop_valid),
      .stop_ptr    (stop_ptr),
      .stop_rel    (stop_rel),
      .late_hit    (late_hit),
      .late_rel    (late_rel),
      .late_start  (late_start),
      .late_size   (late_size),
      .late_pc     (late_pc),
      .late_jump   (late_jump),
      .busy        (fuse_busy)
  );

  // Fill-builder view of each transfer
  genvar f;
  generate
    for (f = 0; f < LANES; f = f + 1) begin : g_fbo
      wire is_exc = (d4_uop[`BR_UOP_W*f+56+:2] == `BR_KIND_EXC);
      assign fbo_valid[f] = d4_valid[f] && d4_ready;
      assign fbo_cacheable[f] = !d4_nocache[f] && !is_exc;
    end
  endgenerate

  assign fbo_uop   = d4_uop;
  assign fbo_pc    = d4_pc;
  assign fbo_taken = d4_taken;
  assign fbo_entry = d4_entry;

endmodule
