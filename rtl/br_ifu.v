// Brora-IFU top: decoupled predictor, fetch target queue, instruction
// cache with ITLB, decoder and micro-op queue, joined by name. The back end's
// requests pass br_port's register stage before any unit sees them.
`include "br_defs.vh"

module br_ifu (
    input wire clk,
    input wire rst,

    // Micro-ops to rename
    output wire [         `BR_LANES-1:0] m_uop_valid,
    output wire [`BR_LANES*`BR_UOP_W-1:0] m_uop_data,
    output wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] m_uop_ftq,
    output wire [`BR_LANES*`BR_VA_W-1:0] m_uop_pc,
    input  wire                          m_uop_ready,
    input  wire                          iq_empty,

    // Redirect
    input wire                      s_redirect_valid,
    input wire [`BR_FTQ_IDX_W-1:0]  s_redirect_ftq,
    input wire [    `BR_OFF_W-1:0]  s_redirect_offset,
    input wire                      s_redirect_keep,
    input wire [     `BR_XLEN-1:0]  s_redirect_target,
    input wire [`BR_CAUSE_RD_W-1:0] s_redirect_cause,
    input wire                      s_redirect_taken,
    input wire [     `BR_BRT_W-1:0] s_redirect_type,
    input wire                      s_redirect_rvc,

    // Commit
    input wire                     s_commit_valid,
    input wire [`BR_FTQ_IDX_W-1:0] s_commit_ftq,
    input wire [    `BR_OFF_W-1:0] s_commit_offset,
    input wire                     s_commit_br_valid,
    input wire [    `BR_BRT_W-1:0] s_commit_type,
    input wire                     s_commit_rvc,
    input wire                     s_commit_taken,
    input wire [     `BR_VA_W-1:0] s_commit_target,
    input wire                     s_commit_mispred,
    input wire [              6:0] s_commit_stall,

    // Flush
    input  wire                     s_flush_valid,
    output wire                     s_flush_ready,
    input  wire [  `BR_FLUSH_W-1:0] s_flush_kind,
    input  wire                     s_flush_va_valid,
    input  wire [     `BR_VA_W-1:0] s_flush_va,
    input  wire                     s_flush_asid_valid,
    input  wire [   `BR_ASID_W-1:0] s_flush_asid,

    // AXI4 read master
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [    `BR_AXI_ID_W-1:0] m_axi_arid,
    output wire [       `BR_PA_W-1:0] m_axi_araddr,
    output wire [   `BR_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    input  wire [    `BR_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `BR_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,

    // Line-invalidate probe
    input  wire                     s_probe_valid,
    output wire                     s_probe_ready,
    input  wire [`BR_LADDR_W-1:0]   s_probe_pa,
    output wire                     m_probe_ack,

    // Walk port to the L2 TLB
    output wire                    m_walk_req_valid,
    input  wire                    m_walk_req_ready,
    output wire [  `BR_VPN_W-1:0]  m_walk_req_vpn,
    output wire [ `BR_ASID_W-1:0]  m_walk_req_asid,
    output wire                    m_walk_req_src,
    input  wire                    s_walk_resp_valid,
    input  wire                    s_walk_resp_src,
    input  wire [  `BR_PPN_W-1:0]  s_walk_resp_ppn,
    input  wire [  `BR_LVL_W-1:0]  s_walk_resp_level,
    input  wire [ `BR_PERM_W-1:0]  s_walk_resp_perm,
    input  wire                    s_walk_resp_pf,
    input  wire                    s_walk_resp_af,

    // Privilege and translation
    input wire [`BR_PRIV_W-1:0] priv,
    input wire [  `BR_XLEN-1:0] satp,

    // Register port
    input  wire                       s_reg_valid,
    output wire                       s_reg_ready,
    input  wire                       s_reg_write,
    input  wire [`BR_REG_ADDR_W-1:0]  s_reg_addr,
    input  wire [`BR_REG_DATA_W-1:0]  s_reg_wdata,
    output wire                       s_reg_rvalid,
    output wire [`BR_REG_DATA_W-1:0]  s_reg_rdata
);

  // Squash bus
  wire                          sq_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   sq_ptr;
  wire [       `BR_REL_W-1:0]   sq_rel;
  wire                          sq_keep;
  wire                          sq_backend;
  wire [     `BR_SQSRC_W-1:0]   sq_src;
  wire [        `BR_VA_W-1:0]   sq_target;
  wire [       `BR_BRT_W-1:0]   sq_brtype;
  wire                          sq_taken;
  wire [        `BR_VA_W-1:0]   sq_ret_pc;

  // Predictor to queue
  wire                          sweep_busy;
  wire                          p0_valid;
  wire [        `BR_VA_W-1:0]   p0_pc;
  wire                          p0_dropped;
  wire [        `BR_VA_W-1:0]   p1_ret_pc;
  wire                          p1_offer;
  wire [        `BR_VA_W-1:0]   p1_start;
  wire                          p1_valid;
  wire                          bim_taken;
  wire                          tage_steal;
  wire                          ras_top_valid;
  wire [        `BR_VA_W-1:0]   ras_top;
  wire                          enq_valid;
  wire                          enq_ready;
  wire                          enq_room;
  wire [        `BR_VA_W-1:0]   enq_start;
  wire [       `BR_REL_W-1:0]   enq_end_rel;
  wire                          enq_br_valid;
  wire [       `BR_BRT_W-1:0]   enq_br_type;
  wire                          enq_br_rvc;
  wire                          enq_taken;
  wire [        `BR_VA_W-1:0]   enq_target;
  wire [  `BR_NPC_META_W-1:0]   enq_meta;
  wire [     `BR_FAULT_W-1:0]   enq_fault;
  wire [   `BR_FTQ_PTR_W-1:0]   tail_ptr;
  wire [       `BR_REL_W-1:0]   p0_guess_end_rel;
  wire                          p0_guess_taken;
  wire                          p2_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   p2_ptr;
  wire [        `BR_VA_W-1:0]   p2_start;
  wire [       `BR_REL_W-1:0]   p2_end_rel;
  wire                          p2_taken;

  // Training
  wire                          tr_valid;
  wire [        `BR_VA_W-1:0]   tr_start;
  wire                          tr_br_valid;
  wire [       `BR_OFF_W-1:0]   tr_br_off;
  wire [       `BR_BRT_W-1:0]   tr_br_type;
  wire                          tr_br_rvc;
  wire                          tr_taken;
  wire [        `BR_VA_W-1:0]   tr_target;
  wire                          tr_mispred;
  wire [  `BR_NPC_META_W-1:0]   tr_meta;
  wire [   `BR_FTQ_PTR_W-1:0]   tr_ptr;

  // P3 overrides, selected in the queue
  wire                          tage_ov_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   tage_ov_ptr;
  wire                          tage_ov_taken;
  wire [        `BR_VA_W-1:0]   tage_ov_target;
  wire                          ind_ov_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   ind_ov_ptr;
  wire                          ind_ov_taken;
  wire [        `BR_VA_W-1:0]   ind_ov_target;

  // Queue fetch port
  wire                          fetch_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   fetch_ptr;
  wire [        `BR_VA_W-1:0]   fetch_start;
  wire [       `BR_REL_W-1:0]   fetch_end_rel;
  wire                          fetch_brk;
  wire                          fetch_br_valid;
  wire [       `BR_BRT_W-1:0]   fetch_br_type;
  wire                          fetch_br_rvc;
  wire                          fetch_taken;
  wire [        `BR_VA_W-1:0]   fetch_target;
  wire [     `BR_FAULT_W-1:0]   fetch_fault;
  wire                          fetch_present;
  wire [        `BR_VA_W-1:0]   fetch_uncovered;
  wire                          fetch_adv;
  wire [   `BR_FTQ_PTR_W-1:0]   final_ptr;
  wire [   `BR_FTQ_PTR_W-1:0]   commit_ptr;
  wire [   `BR_FTQ_IDX_W-1:0]   ftq_count;
  wire [   `BR_FTQ_PTR_W-1:0]   probe_ptr;
  wire [   `BR_FTQ_PTR_W-1:0]   prefetch_ptr;

  // Predecode correction: from br_dec, and the older of both paths to the FTQ
  wire                          dec_pd_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   dec_pd_ptr;
  wire [       `BR_REL_W-1:0]   dec_pd_rel;
  wire [       `BR_REL_W-1:0]   dec_pd_end_rel;
  wire [        `BR_VA_W-1:0]   dec_pd_target;
  wire                          pd_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   pd_ptr;
  wire [       `BR_REL_W-1:0]   pd_rel;
  wire [       `BR_REL_W-1:0]   pd_end_rel;
  wire [        `BR_VA_W-1:0]   pd_target;

  // Demand port
  wire                          dm_req_valid;
  wire                          dm_req_ready;
  wire [     `BR_WADDR_W-1:0]   dm_req_win;
  wire                          dm_req_two;
  wire                          dm_kill;
  wire                          dm_resp_valid;
  wire [      `BR_LINE_W-1:0]   dm_resp_data;
  wire [   2*`BR_FAULT_W-1:0]   dm_resp_fault;

  // Descriptor push
  wire                          fb_push;
  wire [                 3:0]   fb_space;
  wire [   `BR_FTQ_PTR_W-1:0]   fb_ptr;
  wire [     `BR_WADDR_W-1:0]   fb_win;
  wire                          fb_two;
  wire                          fb_stream;
  wire [        `BR_VA_W-1:0]   fb_start;
  wire [       `BR_REL_W-1:0]   fb_end_rel;
  wire                          fb_brk;
  wire                          fb_taken;
  wire                          fb_last;
  wire                          fb_drop;
  wire [     `BR_FAULT_W-1:0]   fb_fault;
  wire                          fb_bypass;
  wire                          fb_shift;
  wire                          bv_valid;
  wire                          bv_drop;

  // Decoder output
  wire [   `BR_DEC_WIDTH-1:0]   d4_valid;
  wire [`BR_DEC_WIDTH*`BR_UOP_W-1:0] d4_uop;
  wire [`BR_DEC_WIDTH*`BR_VA_W-1:0] d4_pc;
  wire [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] d4_ptr;
  wire                          d4_ready;
  wire                          dec_idle;

  // Decoder squash from br_sel's registers, a cycle after the bus
  wire                          dsq_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   dsq_ptr;
  wire [       `BR_REL_W-1:0]   dsq_rel;
  wire                          dsq_keep;
  wire                          dsq_backend;
  wire                          dsq_brk;
  wire                          dsq_taken;
  wire                          dsq_miss;

  // Micro-op cache fetch port, fill builder and counters
  wire                          ul_valid;
  wire [        `BR_VA_W-1:0]   ul_pc;
  wire                          ul_ready;
  wire                          ul_hit;
  wire [     `BR_UOC_VB_W-1:0]  ul_vb;
  wire                          ud_valid;
  wire [        `BR_VA_W-1:0]   ud_pc;
  wire [  `BR_UOC_COUNT_W-1:0]  ud_count;
  wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] ud_uop;
  wire                          ud_ready;
  wire                          ud_flush;
  wire [   `BR_DEC_WIDTH-1:0]   fbo_valid;
  wire [`BR_DEC_WIDTH*`BR_UOP_W-1:0] fbo_uop;
  wire [`BR_DEC_WIDTH*`BR_VA_W-1:0] fbo_pc;
  wire [   `BR_DEC_WIDTH-1:0]   fbo_taken;
  wire [   `BR_DEC_WIDTH-1:0]   fbo_entry;
  wire [   `BR_DEC_WIDTH-1:0]   fbo_cacheable;
  wire                          nocache_all;
  wire [                 3:0]   cnt_uops_uoc;
  wire                          cnt_early_wake;
  wire                          cnt_uoc_lookups;
  wire                          cnt_uoc_hits;
  wire [                   3:0] cnt_uoc_fill_lines;
  wire [                   1:0] cnt_uoc_fill_full;
  wire [                   1:0] cnt_uoc_fill_flushed;

  // ITLB lookups
  wire                          dl_valid;
  wire [       `BR_VPN_W-1:0]   dl_vpn;
  wire                          dl_hit;
  wire [       `BR_PPN_W-1:0]   dl_ppn;
  wire [     `BR_FAULT_W-1:0]   dl_fault;
  wire                          pl_hit;
  wire [       `BR_PPN_W-1:0]   pl_ppn;
  wire [     `BR_FAULT_W-1:0]   pl_fault;

  // Flushes
  wire                          fetch_hold;
  wire                          fencei_valid;
  wire                          fencei_ready;
  wire                          sfence_valid;
  wire                          sfence_ready;
  wire                          sfence_va_valid;
  wire [        `BR_VA_W-1:0]   sfence_va;
  wire                          sfence_asid_valid;
  wire [      `BR_ASID_W-1:0]   sfence_asid;
  wire                          satp_flush_valid;
  wire                          satp_flush_ready;
  wire                          flush_raise;
  wire                          flush_open;
  wire                          inv_valid;

  // Registers
  wire                          ctrl_uoc_enable;
  wire [                 6:0]   crit_fe_thresh;
  wire [                 7:0]   crit_total_thresh;
  wire [                 3:0]   crit_windows;
  wire [                 2:0]   uoc_prio_cap;
  wire [                15:0]   uoc_half_life;
  wire [`BR_PMP_ENTRIES*8-1:0]  pmp_cfg;
  wire [`BR_PMP_ENTRIES*42-1:0] pmp_addr;
  wire [`BR_CNT_NUM*4-1:0]      cnt_add;
  wire                          pmp_update;
  wire [                 3:0]   cnt_uops_dec;
  wire                          cnt_empty;

  // Probe side
  wire                          probe_seen_valid;
  wire [     `BR_LADDR_W-1:0]   probe_seen_pa;

  // Probe and prefetch engine
  wire [     `BR_FAULT_W-1:0]   probe_fault;
  wire [        `BR_VA_W-1:0]   probe_start;
  wire [       `BR_REL_W-1:0]   probe_end_rel;
  wire                          probe_brk;
  wire [        `BR_VA_W-1:0]   probe_target;
  wire [     `BR_FAULT_W-1:0]   probe_ahead_fault;
  wire [        `BR_VA_W-1:0]   probe_ahead_start;
  wire [       `BR_REL_W-1:0]   probe_ahead_end_rel;
  wire                          probe_ahead_brk;
  wire [        `BR_VA_W-1:0]   probe_ahead_target;
  wire                          pr_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   pr_ptr;
  wire                          pr_present;
  wire [        `BR_VA_W-1:0]   pr_uncovered_pc;
  wire                          start_miss;
  wire [     `BR_FAULT_W-1:0]   prefetch_fault;
  wire [        `BR_VA_W-1:0]   prefetch_start;
  wire [       `BR_REL_W-1:0]   prefetch_end_rel;
  wire                          prefetch_present;
  wire [        `BR_VA_W-1:0]   prefetch_uncovered;
  wire                          prefetch_ready;
  wire                          prefetch_rewind;
  wire [   `BR_FTQ_PTR_W-1:0]   prefetch_rewind_ptr;
  wire                          pp0_valid;
  wire [        `BR_VA_W-1:0]   pp0_pc;
  wire                          pp0_hit;
  wire [     `BR_UOC_VB_W-1:0]  pp0_vb;
  wire                          pp1_valid;
  wire [        `BR_VA_W-1:0]   pp1_pc;
  wire                          pp1_hit;
  wire [     `BR_UOC_VB_W-1:0]  pp1_vb;
  wire                          lm_valid;
  wire [   `BR_FTQ_PTR_W-1:0]   lm_ptr;
  wire [        `BR_VA_W-1:0]   lm_pc;
  wire                          pl_valid;
  wire [       `BR_VPN_W-1:0]   pl_vpn;
  wire                          pf_req_valid;
  wire                          pf_req_ready;
  wire [     `BR_LADDR_W-1:0]   pf_req_pa;
  wire                          flush_all;

  // Criticality requests
  wire                          prio_valid;
  wire                          prio_ready;
  wire [     `BR_WADDR_W-1:0]   prio_win;
  wire [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_windows;
  wire [   `BR_UOC_COST_W-1:0]  prio_cost;

  // Registered back-end requests
  wire                          redirect_valid;
  wire [   `BR_FTQ_IDX_W-1:0]   redirect_ftq;
  wire [       `BR_OFF_W-1:0]   redirect_offset;
  wire                          redirect_keep;
  wire [        `BR_XLEN-1:0]   redirect_target;
  wire [  `BR_CAUSE_RD_W-1:0]   redirect_cause;
  wire                          redirect_taken;
  wire [       `BR_BRT_W-1:0]   redirect_type;
  wire                          redirect_rvc;
  wire                          commit_valid;
  wire [   `BR_FTQ_IDX_W-1:0]   commit_ftq;
  wire [       `BR_OFF_W-1:0]   commit_offset;
  wire                          commit_br_valid;
  wire [       `BR_BRT_W-1:0]   commit_type;
  wire                          commit_rvc;
  wire                          commit_taken;
  wire [        `BR_VA_W-1:0]   commit_target;
  wire                          commit_mispred;
  wire [                 6:0]   commit_stall;
  wire [      `BR_PRIV_W-1:0]   unit_priv;
  wire [        `BR_XLEN-1:0]   unit_satp;

  // Micro-op handshake behind the redirect mask
  wire [       `BR_LANES-1:0]   sel_uop_valid;
  wire [       `BR_LANES-1:0]   uop_valid;
  wire                          sel_uop_ready;

  br_port u_port (
      .clk                 (clk),
      .rst                 (rst),
      .s_redirect_valid    (s_redirect_valid),
      .s_redirect_ftq      (s_redirect_ftq),
      .s_redirect_offset   (s_redirect_offset),
      .s_redirect_keep     (s_redirect_keep),
      .s_redirect_target   (s_redirect_target),
      .s_redirect_cause    (s_redirect_cause),
      .s_redirect_taken    (s_redirect_taken),
      .s_redirect_type     (s_redirect_type),
      .s_redirect_rvc      (s_redirect_rvc),
      .s_commit_valid      (s_commit_valid),
      .s_commit_ftq        (s_commit_ftq),
      .s_commit_offset     (s_commit_offset),
      .s_commit_br_valid   (s_commit_br_valid),
      .s_commit_type       (s_commit_type),
      .s_commit_rvc        (s_commit_rvc),
      .s_commit_taken      (s_commit_taken),
      .s_commit_target     (s_commit_target),
      .s_commit_mispred    (s_commit_mispred),
      .s_commit_stall      (s_commit_stall),
      .priv                (priv),
      .satp                (satp),
      .redirect_valid      (redirect_valid),
      .redirect_ftq        (redirect_ftq),
      .redirect_offset     (redirect_offset),
      .redirect_keep       (redirect_keep),
      .redirect_target     (redirect_target),
      .redirect_cause      (redirect_cause),
      .redirect_taken      (redirect_taken),
      .redirect_type       (redirect_type),
      .redirect_rvc        (redirect_rvc),
      .commit_valid        (commit_valid),
      .commit_ftq          (commit_ftq),
      .commit_offset       (commit_offset),
      .commit_br_valid     (commit_br_valid),
      .commit_type         (commit_type),
      .commit_rvc          (commit_rvc),
      .commit_taken        (commit_taken),
      .commit_target       (commit_target),
      .commit_mispred      (commit_mispred),
      .commit_stall        (commit_stall),
      .unit_priv           (unit_priv),
      .unit_satp           (unit_satp),
      .sel_uop_valid       (sel_uop_valid),
      .m_uop_valid         (m_uop_valid),
      .m_uop_ready         (m_uop_ready),
      .uop_valid           (uop_valid),
      .uop_ready           (sel_uop_ready),
      .iq_empty            (iq_empty),
      .s_flush_valid       (s_flush_valid),
      .s_flush_ready       (s_flush_ready),
      .s_flush_kind        (s_flush_kind),
      .s_flush_va_valid    (s_flush_va_valid),
      .s_flush_va          (s_flush_va),
      .s_flush_asid_valid  (s_flush_asid_valid),
      .s_flush_asid        (s_flush_asid),
      .fetch_hold          (fetch_hold),
      .fencei_valid        (fencei_valid),
      .fencei_ready        (fencei_ready),
      .sfence_valid        (sfence_valid),
      .sfence_ready        (sfence_ready),
      .sfence_va_valid     (sfence_va_valid),
      .sfence_va           (sfence_va),
      .sfence_asid_valid   (sfence_asid_valid),
      .sfence_asid         (sfence_asid),
      .satp_flush_valid    (satp_flush_valid),
      .satp_flush_ready    (satp_flush_ready),
      .flush_raise         (flush_raise),
      .flush_open          (flush_open),
      .flush_all           (flush_all),
      .s_probe_valid       (s_probe_valid),
      .probe_ready         (s_probe_ready),
      .inv_valid           (inv_valid),
      .sq_valid            (sq_valid),
      .sq_src              (sq_src),
      .cnt_uops_uoc        (cnt_uops_uoc),
      .cnt_uops_dec        (cnt_uops_dec),
      .cnt_early_wake      (cnt_early_wake),
      .cnt_empty           (cnt_empty),
      .cnt_uoc_lookups     (cnt_uoc_lookups),
      .cnt_uoc_hits        (cnt_uoc_hits),
      .cnt_uoc_fill_lines  (cnt_uoc_fill_lines),
      .cnt_uoc_fill_full   (cnt_uoc_fill_full),
      .cnt_uoc_fill_flushed(cnt_uoc_fill_flushed),
      .cnt_add             (cnt_add)
  );

  br_npc u_npc (
      .clk        (clk),
      .rst        (rst),
      .sq_valid   (sq_valid),
      .sq_ptr     (sq_ptr),
      .sq_rel     (sq_rel),
      .sq_keep    (sq_keep),
      .sq_backend (sq_backend),
      .sq_src     (sq_src),
      .sq_target  (sq_target),
      .fetch_hold (fetch_hold),
      .sweep_busy (sweep_busy),
      .p0_valid   (p0_valid),
      .p0_pc      (p0_pc),
      .p0_dropped (p0_dropped),
      .p1_valid   (p1_valid),
      .p1_offer   (p1_offer),
      .p1_start   (p1_start),
      .enq_valid  (enq_valid),
      .enq_ready  (enq_ready),
      .enq_room   (enq_room),
      .enq_start  (enq_start),
      .enq_end_rel(enq_end_rel),
      .enq_br_valid(enq_br_valid),
      .enq_br_type(enq_br_type),
      .enq_br_rvc (enq_br_rvc),
      .enq_taken  (enq_taken),
      .enq_target (enq_target),
      .enq_meta   (enq_meta),
      .p1_ret_pc  (p1_ret_pc),
      .tail_ptr   (tail_ptr),
      .p0_guess_end_rel(p0_guess_end_rel),
      .p0_guess_taken(p0_guess_taken),
      .p2_valid   (p2_valid),
      .p2_ptr     (p2_ptr),
      .p2_start   (p2_start),
      .p2_end_rel (p2_end_rel),
      .p2_taken   (p2_taken),
      .bim_taken  (bim_taken),
      .tage_steal (tage_steal),
      .ras_top_valid(ras_top_valid),
      .ras_top    (ras_top),
      .tr_valid   (tr_valid),
      .tr_start   (tr_start),
      .tr_br_valid(tr_br_valid),
      .tr_br_off  (tr_br_off),
      .tr_br_type (tr_br_type),
      .tr_br_rvc  (tr_br_rvc),
      .tr_taken   (tr_taken),
      .tr_target  (tr_target),
      .tr_mispred (tr_mispred),
      .tr_meta    (tr_meta)
  );

  br_ind u_ind (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (sq_valid),
      .sq_ptr       (sq_ptr),
      .sq_rel       (sq_rel),
      .sq_keep      (sq_keep),
      .sq_backend   (sq_backend),
      .sq_src       (sq_src),
      .sq_target    (sq_target),
      .sq_brtype    (sq_brtype),
      .sq_ret_pc    (sq_ret_pc),
      .p0_valid     (p0_valid),
      .p0_pc        (p0_pc),
      .p0_dropped   (p0_dropped),
      .p1_offer     (p1_offer),
      .enq_ready    (enq_ready),
      .p1_ptr       (tail_ptr),
      .enq_br_valid (enq_br_valid),
      .enq_br_type  (enq_br_type),
      .enq_taken    (enq_taken),
      .p1_ret_pc    (p1_ret_pc),
      .enq_target   (enq_target),
      .ras_top_valid(ras_top_valid),
      .ras_top      (ras_top),
      .ov_valid     (ind_ov_valid),
      .ov_ptr       (ind_ov_ptr),
      .ov_taken     (ind_ov_taken),
      .ov_target    (ind_ov_target),
      .tr_valid     (tr_valid),
      .tr_ptr       (tr_ptr),
      .tr_br_type   (tr_br_type),
      .tr_taken     (tr_taken),
      .tr_target    (tr_target),
      .tr_mispred   (tr_mispred)
  );

  br_tage u_tage (
      .clk        (clk),
      .rst        (rst),
      .sq_valid   (sq_valid),
      .sq_ptr     (sq_ptr),
      .sq_brtype  (sq_brtype),
      .sq_taken   (sq_taken),
      .p0_valid   (p0_valid),
      .p0_pc      (p0_pc),
      .p1_valid   (p1_valid),
      .p1_offer   (p1_offer),
      .enq_ready  (enq_ready),
      .p1_ptr     (tail_ptr),
      .p1_start   (p1_start),
      .enq_br_valid(enq_br_valid),
      .enq_br_type(enq_br_type),
      .enq_taken  (enq_taken),
      .enq_target (enq_target),
      .p1_ret_pc  (p1_ret_pc),
      .bim_taken  (bim_taken),
      .steal      (tage_steal),
      .ov_valid   (tage_ov_valid),
      .ov_ptr     (tage_ov_ptr),
      .ov_taken   (tage_ov_taken),
      .ov_target  (tage_ov_target),
      .tr_valid   (tr_valid),
      .tr_ptr     (tr_ptr),
      .tr_start   (tr_start),
      .tr_br_valid(tr_br_valid),
      .tr_br_type (tr_br_type),
      .tr_taken   (tr_taken),
      .tr_mispred (tr_mispred)
  );

  br_ftq u_ftq (
      .clk              (clk),
      .rst              (rst),
      .enq_valid        (enq_valid),
      .enq_ready        (enq_ready),
      .enq_room         (enq_room),
      .enq_start        (enq_start),
      .enq_end_rel      (enq_end_rel),
      .enq_br_valid     (enq_br_valid),
      .enq_br_type      (enq_br_type),
      .enq_br_rvc       (enq_br_rvc),
      .enq_taken        (enq_taken),
      .enq_target       (enq_target),
      .enq_meta         (enq_meta),
      .tail_ptr         (tail_ptr),
      .s_redirect_valid (redirect_valid),
      .s_redirect_ftq   (redirect_ftq),
      .s_redirect_offset(redirect_offset),
      .s_redirect_keep  (redirect_keep),
      .s_redirect_target(redirect_target),
      .s_redirect_taken (redirect_taken),
      .s_redirect_type  (redirect_type),
      .s_redirect_rvc   (redirect_rvc),
      .pd_valid         (pd_valid),
      .pd_ptr           (pd_ptr),
      .pd_rel           (pd_rel),
      .pd_end_rel       (pd_end_rel),
      .pd_target        (pd_target),
      .tage_ov_valid    (tage_ov_valid),
      .tage_ov_ptr      (tage_ov_ptr),
      .tage_ov_taken    (tage_ov_taken),
      .tage_ov_target   (tage_ov_target),
      .ind_ov_valid     (ind_ov_valid),
      .ind_ov_ptr       (ind_ov_ptr),
      .ind_ov_taken     (ind_ov_taken),
      .ind_ov_target    (ind_ov_target),
      .sq_valid         (sq_valid),
      .sq_ptr           (sq_ptr),
      .sq_rel           (sq_rel),
      .sq_keep          (sq_keep),
      .sq_backend       (sq_backend),
      .sq_src           (sq_src),
      .sq_target        (sq_target),
      .sq_brtype        (sq_brtype),
      .sq_taken         (sq_taken),
      .sq_ret_pc        (sq_ret_pc),
      .fetch_valid      (fetch_valid),
      .fetch_ptr        (fetch_ptr),
      .fetch_start      (fetch_start),
      .fetch_end_rel    (fetch_end_rel),
      .fetch_brk        (fetch_brk),
      .fetch_br_valid   (fetch_br_valid),
      .fetch_br_type    (fetch_br_type),
      .fetch_br_rvc     (fetch_br_rvc),
      .fetch_taken      (fetch_taken),
      .fetch_target     (fetch_target),
      .fetch_fault      (fetch_fault),
      .enq_fault        (enq_fault),
      .fetch_present    (fetch_present),
      .fetch_uncovered  (fetch_uncovered),
      .fetch_adv        (fetch_adv),
      .final_ptr        (final_ptr),
      .s_commit_valid   (commit_valid),
      .s_commit_ftq     (commit_ftq),
      .s_commit_offset  (commit_offset),
      .s_commit_br_valid(commit_br_valid),
      .s_commit_type    (commit_type),
      .s_commit_rvc     (commit_rvc),
      .s_commit_taken   (commit_taken),
      .s_commit_target  (commit_target),
      .s_commit_mispred (commit_mispred),
      .tr_valid         (tr_valid),
      .tr_start         (tr_start),
      .tr_br_valid      (tr_br_valid),
      .tr_br_off        (tr_br_off),
      .tr_br_type       (tr_br_type),
      .tr_br_rvc        (tr_br_rvc),
      .tr_taken         (tr_taken),
      .tr_target        (tr_target),
      .tr_mispred       (tr_mispred),
      .tr_meta          (tr_meta),
      .tr_ptr           (tr_ptr),
      .commit_ptr       (commit_ptr),
      .count            (ftq_count),
      .probe_ptr        (probe_ptr),
      .prefetch_ptr     (prefetch_ptr),
      .prefetch_ready   (prefetch_ready),
      .pr_valid         (pr_valid),
      .pr_ptr           (pr_ptr),
      .pr_present       (pr_present),
      .pr_uncovered_pc  (pr_uncovered_pc),
      .probe_fault      (probe_fault),
      .probe_start      (probe_start),
      .probe_end_rel    (probe_end_rel),
      .probe_brk        (probe_brk),
      .probe_target     (probe_target),
      .probe_ahead_fault(probe_ahead_fault),
      .probe_ahead_start(probe_ahead_start),
      .probe_ahead_end_rel(probe_ahead_end_rel),
      .probe_ahead_brk  (probe_ahead_brk),
      .probe_ahead_target(probe_ahead_target),
      .prefetch_fault   (prefetch_fault),
      .prefetch_start   (prefetch_start),
      .prefetch_end_rel (prefetch_end_rel),
      .prefetch_present (prefetch_present),
      .prefetch_uncovered(prefetch_uncovered),
      .prefetch_rewind  (prefetch_rewind),
      .prefetch_rewind_ptr(prefetch_rewind_ptr),
      .lm_valid         (lm_valid),
      .lm_ptr           (lm_ptr),
      .lm_pc            (lm_pc),
      .uop_valid        (uop_valid),
      .uop_ready        (sel_uop_ready),
      .uop_data         (m_uop_data),
      .uop_ftq          (m_uop_ftq),
      .uop_pc           (m_uop_pc),
      .priv             (unit_priv),
      .satp_mode        (unit_satp[`BR_SATP_MODE])
  );

  br_sel u_sel (
      .clk            (clk),
      .rst            (rst),
      .sq_valid       (sq_valid),
      .sq_ptr         (sq_ptr),
      .sq_rel         (sq_rel),
      .sq_keep        (sq_keep),
      .sq_backend     (sq_backend),
      .sq_src         (sq_src),
      .sq_taken       (sq_taken),
      .sq_target      (sq_target),
      .probe_ptr      (probe_ptr),
      .pr_valid       (pr_valid),
      .pr_ptr         (pr_ptr),
      .pr_present     (pr_present),
      .pr_uncovered_pc(pr_uncovered_pc),
      .start_miss     (start_miss),
      .dsq_miss       (dsq_miss),
      .dsq_valid      (dsq_valid),
      .dsq_ptr        (dsq_ptr),
      .dsq_rel        (dsq_rel),
      .dsq_keep       (dsq_keep),
      .dsq_backend    (dsq_backend),
      .dsq_brk        (dsq_brk),
      .dsq_taken      (dsq_taken),
      .lm_valid       (lm_valid),
      .lm_ptr         (lm_ptr),
      .lm_pc          (lm_pc),
      .fetch_valid    (fetch_valid),
      .fetch_ptr      (fetch_ptr),
      .fetch_start    (fetch_start),
      .fetch_end_rel  (fetch_end_rel),
      .fetch_brk      (fetch_brk),
      .fetch_taken    (fetch_taken),
      .fetch_fault    (fetch_fault),
      .fetch_adv      (fetch_adv),
      .final_ptr      (final_ptr),
      .fetch_target   (fetch_target),
      .fetch_present  (fetch_present),
      .fetch_uncovered(fetch_uncovered),
      .p0_valid       (p0_valid),
      .p0_pc          (p0_pc),
      .p0_guess_end_rel(p0_guess_end_rel),
      .p0_guess_taken (p0_guess_taken),
      .p1_valid       (p1_valid),
      .enq_fault      (enq_fault),
      .tail_ptr       (tail_ptr),
      .p2_valid       (p2_valid),
      .p2_ptr         (p2_ptr),
      .p2_start       (p2_start),
      .p2_end_rel     (p2_end_rel),
      .p2_taken       (p2_taken),
      .dm_req_valid   (dm_req_valid),
      .dm_req_ready   (dm_req_ready),
      .dm_req_win     (dm_req_win),
      .dm_req_two     (dm_req_two),
      .dm_kill        (dm_kill),
      .fb_push        (fb_push),
      .fb_space       (fb_space),
      .fb_ptr         (fb_ptr),
      .fb_win         (fb_win),
      .fb_two         (fb_two),
      .fb_stream      (fb_stream),
      .fb_start       (fb_start),
      .fb_end_rel     (fb_end_rel),
      .fb_brk         (fb_brk),
      .fb_taken       (fb_taken),
      .fb_last        (fb_last),
      .fb_drop        (fb_drop),
      .fb_fault       (fb_fault),
      .fb_bypass      (fb_bypass),
      .fb_shift       (fb_shift),
      .bv_valid       (bv_valid),
      .bv_drop        (bv_drop),
      .d4_valid       (d4_valid),
      .d4_uop         (d4_uop),
      .d4_pc          (d4_pc),
      .d4_ptr         (d4_ptr),
      .d4_ready       (d4_ready),
      .dec_pd_valid   (dec_pd_valid),
      .dec_pd_ptr     (dec_pd_ptr),
      .dec_pd_rel     (dec_pd_rel),
      .dec_pd_end_rel (dec_pd_end_rel),
      .dec_pd_target  (dec_pd_target),
      .pd_valid       (pd_valid),
      .pd_ptr         (pd_ptr),
      .pd_rel         (pd_rel),
      .pd_end_rel     (pd_end_rel),
      .pd_target      (pd_target),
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
      .m_uop_valid    (sel_uop_valid),
      .m_uop_data     (m_uop_data),
      .m_uop_ftq      (m_uop_ftq),
      .m_uop_pc       (m_uop_pc),
      .m_uop_ready    (sel_uop_ready),
      .iq_empty       (iq_empty),
      .cnt_uops_dec   (cnt_uops_dec),
      .cnt_uops_uoc   (cnt_uops_uoc),
      .cnt_early_wake (cnt_early_wake),
      .cnt_empty      (cnt_empty)
  );

  br_dec u_dec (
      .clk          (clk),
      .rst          (rst),
      .sq_valid     (sq_valid),
      .dsq_miss     (dsq_miss),
      .dsq_valid    (dsq_valid),
      .dsq_ptr      (dsq_ptr),
      .dsq_rel      (dsq_rel),
      .dsq_keep     (dsq_keep),
      .dsq_backend  (dsq_backend),
      .dsq_brk      (dsq_brk),
      .dsq_taken    (dsq_taken),
      .fb_push      (fb_push),
      .fb_space     (fb_space),
      .fb_ptr       (fb_ptr),
      .fb_win       (fb_win),
      .fb_two       (fb_two),
      .fb_stream    (fb_stream),
      .fb_start     (fb_start),
      .fb_end_rel   (fb_end_rel),
      .fb_brk       (fb_brk),
      .fb_taken     (fb_taken),
      .fb_last      (fb_last),
      .fb_drop      (fb_drop),
      .fb_fault     (fb_fault),
      .fb_bypass    (fb_bypass),
      .fb_shift     (fb_shift),
      .bv_valid     (bv_valid),
      .bv_drop      (bv_drop),
      .bv_enq       (p2_valid),
      .bv_end_rel   (p2_end_rel),
      .bv_brk       (p2_taken),
      .dm_resp_valid(dm_resp_valid),
      .dm_resp_data (dm_resp_data),
      .dm_resp_fault(dm_resp_fault),
      .d4_valid     (d4_valid),
      .d4_uop       (d4_uop),
      .d4_pc        (d4_pc),
      .d4_ptr       (d4_ptr),
      .d4_ready     (d4_ready),
      .pd_valid     (dec_pd_valid),
      .pd_ptr       (dec_pd_ptr),
      .pd_rel       (dec_pd_rel),
      .pd_end_rel   (dec_pd_end_rel),
      .pd_target    (dec_pd_target),
      .nocache_all  (nocache_all),
      .fbo_valid    (fbo_valid),
      .fbo_uop      (fbo_uop),
      .fbo_pc       (fbo_pc),
      .fbo_taken    (fbo_taken),
      .fbo_entry    (fbo_entry),
      .fbo_cacheable(fbo_cacheable),
      .idle         (dec_idle)
  );

  br_icache u_icache (
      .clk             (clk),
      .rst             (rst),
      .dm_req_valid    (dm_req_valid),
      .dm_req_ready    (dm_req_ready),
      .dm_req_win      (dm_req_win),
      .dm_req_two      (dm_req_two),
      .dm_kill         (dm_kill),
      .dm_resp_valid   (dm_resp_valid),
      .dm_resp_data    (dm_resp_data),
      .dm_resp_fault   (dm_resp_fault),
      .sq_valid        (sq_valid),
      .sq_target       (sq_target),
      .pmp_update      (pmp_update),
      .fetch_valid     (fetch_valid),
      .fetch_vpn       (fetch_uncovered[`BR_VA_W-1:12]),
      .pr_valid        (pr_valid),
      .pr_vpn          (pr_uncovered_pc[`BR_VA_W-1:12]),
      .dl_valid        (dl_valid),
      .dl_vpn          (dl_vpn),
      .dl_hit          (dl_hit),
      .dl_ppn          (dl_ppn),
      .dl_fault        (dl_fault),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_pa       (pf_req_pa),
      .probe_valid     (s_probe_valid),
      .probe_ready     (s_probe_ready),
      .probe_pa        (s_probe_pa),
      .probe_ack       (m_probe_ack),
      .probe_seen_valid(probe_seen_valid),
      .probe_seen_pa   (probe_seen_pa),
      .fencei_valid    (fencei_valid),
      .fencei_ready    (fencei_ready),
      .axi_arvalid     (m_axi_arvalid),
      .axi_arready     (m_axi_arready),
      .axi_arid        (m_axi_arid),
      .axi_araddr      (m_axi_araddr),
      .axi_arlen       (m_axi_arlen),
      .axi_arsize      (m_axi_arsize),
      .axi_arburst     (m_axi_arburst),
      .axi_rvalid      (m_axi_rvalid),
      .axi_rready      (m_axi_rready),
      .axi_rid         (m_axi_rid),
      .axi_rdata       (m_axi_rdata),
      .axi_rresp       (m_axi_rresp),
      .axi_rlast       (m_axi_rlast)
  );

  br_itlb u_itlb (
      .clk              (clk),
      .rst              (rst),
      .priv             (unit_priv),
      .satp             (unit_satp),
      .dl_valid         (dl_valid),
      .dl_vpn           (dl_vpn),
      .dl_hit           (dl_hit),
      .dl_ppn           (dl_ppn),
      .dl_fault         (dl_fault),
      .pl_valid         (pl_valid),
      .pl_vpn           (pl_vpn),
      .pl_hit           (pl_hit),
      .pl_ppn           (pl_ppn),
      .pl_fault         (pl_fault),
      .m_walk_req_valid (m_walk_req_valid),
      .m_walk_req_ready (m_walk_req_ready),
      .m_walk_req_vpn   (m_walk_req_vpn),
      .m_walk_req_asid  (m_walk_req_asid),
      .m_walk_req_src   (m_walk_req_src),
      .s_walk_resp_valid(s_walk_resp_valid),
      .s_walk_resp_src  (s_walk_resp_src),
      .s_walk_resp_ppn  (s_walk_resp_ppn),
      .s_walk_resp_level(s_walk_resp_level),
      .s_walk_resp_perm (s_walk_resp_perm),
      .s_walk_resp_pf   (s_walk_resp_pf),
      .s_walk_resp_af   (s_walk_resp_af),
      .sfence_valid     (sfence_valid),
      .sfence_ready     (sfence_ready),
      .sfence_va_valid  (sfence_va_valid),
      .sfence_va        (sfence_va),
      .sfence_asid_valid(sfence_asid_valid),
      .sfence_asid      (sfence_asid),
      .satp_flush_valid (satp_flush_valid),
      .satp_flush_ready (satp_flush_ready),
      .flush_raise      (flush_raise),
      .flush_open       (flush_open),
      .pmp_cfg          (pmp_cfg),
      .pmp_addr         (pmp_addr),
      .pmp_update       (pmp_update)
  );

  br_uoc u_uoc (
      .clk          (clk),
      .rst          (rst),
      .priv         (unit_priv),
      .enable       (ctrl_uoc_enable),
      .ul_valid     (ul_valid),
      .ul_pc        (ul_pc),
      .ul_ready     (ul_ready),
      .ul_hit       (ul_hit),
      .ul_vb        (ul_vb),
      .ud_valid     (ud_valid),
      .ud_pc        (ud_pc),
      .ud_count     (ud_count),
      .ud_uop       (ud_uop),
      .ud_ready     (ud_ready),
      .ud_flush     (ud_flush),
      .pp0_valid    (pp0_valid),
      .pp0_pc       (pp0_pc),
      .pp0_hit      (pp0_hit),
      .pp0_vb       (pp0_vb),
      .pp1_valid    (pp1_valid),
      .pp1_pc       (pp1_pc),
      .pp1_hit      (pp1_hit),
      .pp1_vb       (pp1_vb),
      .fbo_valid    (fbo_valid),
      .fbo_uop      (fbo_uop),
      .fbo_pc       (fbo_pc),
      .fbo_taken    (fbo_taken),
      .fbo_entry    (fbo_entry),
      .fbo_cacheable(fbo_cacheable),
      .nocache_all  (nocache_all),
      .inv_valid    (inv_valid),
      .inv_line     (s_probe_pa[`BR_UOC_SET_W-2:0]),
      .inv_done     (probe_seen_valid),
      .flush_all    (flush_all),
      .prio_valid   (prio_valid),
      .prio_ready   (prio_ready),
      .prio_win     (prio_win),
      .prio_windows (prio_windows),
      .prio_cost    (prio_cost),
      .prio_cap     (uoc_prio_cap),
      .half_life    (uoc_half_life),
      .cnt_lookups     (cnt_uoc_lookups),
      .cnt_hits        (cnt_uoc_hits),
      .cnt_fill_lines  (cnt_uoc_fill_lines),
      .cnt_fill_full   (cnt_uoc_fill_full),
      .cnt_fill_flushed(cnt_uoc_fill_flushed)
  );

  br_pfe u_pfe (
      .clk                (clk),
      .rst                (rst),
      .sq_valid           (sq_valid),
      .sq_ptr             (sq_ptr),
      .sq_rel             (sq_rel),
      .sq_src             (sq_src),
      .sq_target          (sq_target),
      .enable             (ctrl_uoc_enable),
      .flush              (flush_all),
      .p2_valid           (p2_valid),
      .p2_ptr             (p2_ptr),
      .tail_ptr           (tail_ptr),
      .probe_ptr          (probe_ptr),
      .probe_fault        (probe_fault),
      .probe_start        (probe_start),
      .probe_end_rel      (probe_end_rel),
      .probe_brk          (probe_brk),
      .probe_target       (probe_target),
      .probe_ahead_fault  (probe_ahead_fault),
      .probe_ahead_start  (probe_ahead_start),
      .probe_ahead_end_rel(probe_ahead_end_rel),
      .probe_ahead_brk    (probe_ahead_brk),
      .probe_ahead_target (probe_ahead_target),
      .pr_valid           (pr_valid),
      .pr_ptr             (pr_ptr),
      .pr_present         (pr_present),
      .pr_uncovered_pc    (pr_uncovered_pc),
      .start_miss         (start_miss),
      .pp0_valid          (pp0_valid),
      .pp0_pc             (pp0_pc),
      .pp0_hit            (pp0_hit),
      .pp0_vb             (pp0_vb),
      .pp1_valid          (pp1_valid),
      .pp1_pc             (pp1_pc),
      .pp1_hit            (pp1_hit),
      .pp1_vb             (pp1_vb),
      .prefetch_ptr       (prefetch_ptr),
      .prefetch_fault     (prefetch_fault),
      .prefetch_start     (prefetch_start),
      .prefetch_end_rel   (prefetch_end_rel),
      .prefetch_present   (prefetch_present),
      .prefetch_uncovered (prefetch_uncovered),
      .prefetch_ready     (prefetch_ready),
      .prefetch_rewind    (prefetch_rewind),
      .prefetch_rewind_ptr(prefetch_rewind_ptr),
      .lm_valid           (lm_valid),
      .lm_ptr             (lm_ptr),
      .pl_valid           (pl_valid),
      .pl_vpn             (pl_vpn),
      .pl_hit             (pl_hit),
      .pl_ppn             (pl_ppn),
      .pl_fault           (pl_fault),
      .pf_req_valid       (pf_req_valid),
      .pf_req_ready       (pf_req_ready),
      .pf_req_pa          (pf_req_pa)
  );

  br_crit u_crit (
      .clk              (clk),
      .rst              (rst),
      .sq_valid         (sq_valid),
      .sq_ptr           (sq_ptr),
      .sq_backend       (sq_backend),
      .s_redirect_cause (redirect_cause),
      .s_redirect_type  (redirect_type),
      .uop_valid        (uop_valid[0]),
      .iq_empty         (iq_empty),
      .s_commit_valid   (commit_valid),
      .s_commit_ftq     (commit_ftq),
      .s_commit_stall   (commit_stall),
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

  br_regs u_regs (
      .clk              (clk),
      .rst              (rst),
      .s_reg_valid      (s_reg_valid),
      .s_reg_ready      (s_reg_ready),
      .s_reg_write      (s_reg_write),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_rvalid     (s_reg_rvalid),
      .s_reg_rdata      (s_reg_rdata),
      .cnt_add          (cnt_add),
      .ctrl_uoc_enable  (ctrl_uoc_enable),
      .crit_fe_thresh   (crit_fe_thresh),
      .crit_total_thresh(crit_total_thresh),
      .crit_windows     (crit_windows),
      .uoc_prio_cap     (uoc_prio_cap),
      .uoc_half_life    (uoc_half_life),
      .pmp_cfg          (pmp_cfg),
      .pmp_addr         (pmp_addr),
      .pmp_update       (pmp_update)
  );

endmodule
