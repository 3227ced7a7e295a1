// Instruction TLB: 48 fully associative entries in flops for Sv39 and Sv48,
// looked up by the demand and prefetch ports in the same cycle. A miss starts
// a walk for its requester. The response is registered as it arrives, checked
// against PMP in the next cycle and fills an entry in the cycle after that,
// replacing every entry it overlaps so a VA never hits twice. Entries keep
// their PMP result until a PMP write drops them all. Faulting walks are not
// cached: the fault waits in a register of the requester and answers only
// that requester's next lookup.
`include "br_defs.vh"

module br_itlb #(
    parameter PMP_CFG_W  = 8,
    parameter PMP_ADDR_W = 42
) (
    input wire clk,
    input wire rst,

    // Translation state. The ITLB reads MODE and ASID of satp only.
    input wire [`BR_PRIV_W-1:0] priv,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `BR_XLEN-1:0] satp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Demand lookup
    input  wire                   dl_valid,
    input  wire [  `BR_VPN_W-1:0] dl_vpn,
    output wire                   dl_hit,
    output wire [  `BR_PPN_W-1:0] dl_ppn,
    output wire [`BR_FAULT_W-1:0] dl_fault,

    // Prefetch lookup
    input  wire                   pl_valid,
    input  wire [  `BR_VPN_W-1:0] pl_vpn,
    output wire                   pl_hit,
    output wire [  `BR_PPN_W-1:0] pl_ppn,
    output wire [`BR_FAULT_W-1:0] pl_fault,

    // Walk port
    output wire                  m_walk_req_valid,
    input  wire                  m_walk_req_ready,
    output wire [ `BR_VPN_W-1:0] m_walk_req_vpn,
    output wire [`BR_ASID_W-1:0] m_walk_req_asid,
    output wire                  m_walk_req_src,
    input  wire                  s_walk_resp_valid,
    input  wire                  s_walk_resp_src,
    input  wire [ `BR_PPN_W-1:0] s_walk_resp_ppn,
    input  wire [ `BR_LVL_W-1:0] s_walk_resp_level,
    input  wire [`BR_PERM_W-1:0] s_walk_resp_perm,
    input  wire                  s_walk_resp_pf,
    input  wire                  s_walk_resp_af,

    // sfence.vma
    input  wire                  sfence_valid,
    output wire                  sfence_ready,
    input  wire                  sfence_va_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `BR_VA_W-1:0] sfence_va,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  sfence_asid_valid,
    input  wire [`BR_ASID_W-1:0] sfence_asid,

    // satp write
    input  wire satp_flush_valid,
    output wire satp_flush_ready,

    // sfence.vma or satp write: raised at the port in this cycle, and in
    // progress from the cycle after the raise through its completion
    input wire flush_raise,
    input wire flush_open,

    // PMP registers
    input wire [ `BR_PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg,
    input wire [`BR_PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr,
    input wire                                  pmp_update
);

  localparam ENTRIES = 48;
  localparam PTR_W = 6;
  localparam [PTR_W-1:0] LAST_ENTRY = ENTRIES - 1;
  localparam LEVELS = 3;
  localparam PART_W = 9;
  localparam TOP_LO = PART_W * LEVELS;
  localparam REQUESTERS = 2;
  localparam PAGE_OFFSET_W = 12;
  localparam SATP_MODE_W = 4;

  // Translation state
  wire [           SATP_MODE_W-1:0] satp_mode = satp[`BR_SATP_MODE];
  wire [            `BR_ASID_W-1:0] satp_asid = satp[`BR_SATP_ASID];
  wire                              mode_sv39 = satp_mode == `BR_SATP_SV39;
  wire                              mode_sv48 = satp_mode == `BR_SATP_SV48;
  wire                              translate = (priv != `BR_PRIV_M) && (mode_sv39 || mode_sv48);

  // Entries
  reg  [               ENTRIES-1:0] entry_valid_reg;
  reg  [               ENTRIES-1:0] entry_valid_next;
  reg  [     ENTRIES*`BR_VPN_W-1:0] entry_vpn_reg;
  reg  [        ENTRIES*LEVELS-1:0] entry_ignore_reg;
  reg  [    ENTRIES*`BR_ASID_W-1:0] entry_asid_reg;
  reg  [               ENTRIES-1:0] entry_global_reg;
  reg  [               ENTRIES-1:0] entry_sv48_reg;
  reg  [               ENTRIES-1:0] entry_user_reg;
  reg  [               ENTRIES-1:0] entry_pmp_fault_reg;
  reg  [     ENTRIES*`BR_PPN_W-1:0] entry_ppn_reg;
  reg  [                 PTR_W-1:0] victim_ptr_reg;
  reg  [                 PTR_W-1:0] victim_ptr_next;

  // Walks, one per requester
  reg  [            REQUESTERS-1:0] pend_reg;
  reg  [            REQUESTERS-1:0] pend_next;
  reg  [            REQUESTERS-1:0] out_reg;
  reg  [            REQUESTERS-1:0] out_next;
  reg  [            REQUESTERS-1:0] drop_reg;
  reg  [            REQUESTERS-1:0] drop_next;
  reg  [  REQUESTERS*`BR_VPN_W-1:0] walk_vpn_reg;
  reg  [ REQUESTERS*`BR_ASID_W-1:0] walk_asid_reg;
  reg  [            REQUESTERS-1:0] walk_sv48_reg;
  reg                               req_valid_reg;
  reg                               req_valid_next;
  reg                               req_src_reg;
  reg                               req_src_next;
  reg  [             `BR_VPN_W-1:0] req_vpn_reg;
  reg  [             `BR_VPN_W-1:0] req_vpn_next;
  reg  [            `BR_ASID_W-1:0] req_asid_reg;
  reg  [            `BR_ASID_W-1:0] req_asid_next;

  // Fault registers, one per requester
  reg  [            REQUESTERS-1:0] fault_valid_reg;
  reg  [            REQUESTERS-1:0] fault_valid_next;
  reg  [REQUESTERS*`BR_FAULT_W-1:0] fault_code_reg;

  // Arrival stage
  reg                               arrive_valid_reg;
  reg                               arrive_src_reg;
  reg  [             `BR_PPN_W-1:0] arrive_ppn_reg;
  reg  [             `BR_LVL_W-1:0] arrive_level_reg;
  reg  [                TOP_LO-1:0] arrive_mask_reg;
  reg  [             `BR_PPN_W-1:0] arrive_page_ppn_reg;
  reg  [            `BR_PERM_W-1:0] arrive_perm_reg;
  reg                               arrive_pf_reg;
  reg                               arrive_af_reg;
  reg  [             `BR_VPN_W-1:0] arrive_vpn_reg;
  reg  [            `BR_ASID_W-1:0] arrive_asid_reg;
  reg                               arrive_sv48_reg;
  reg                               arrive_pmp_fresh_reg;

  // Response stage
  reg                               resp_valid_reg;
  reg                               resp_src_reg;
  reg  [             `BR_PPN_W-1:0] resp_ppn_reg;
  reg  [             `BR_PPN_W-1:0] resp_page_ppn_reg;
  reg                               resp_split_reg;
  reg  [                LEVELS-1:0] resp_fill_ignore_reg;
  reg                               resp_region_fault_reg;
  reg                               resp_page_fault_reg;
  reg                               resp_pmp_fresh_reg;
  reg  [             `BR_LVL_W-1:0] resp_level_reg;
  // D is not needed for a fetch
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [            `BR_PERM_W-1:0] resp_perm_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                               resp_pf_reg;
  reg                               resp_af_reg;
  reg  [             `BR_VPN_W-1:0] resp_vpn_reg;
  reg  [            `BR_ASID_W-1:0] resp_asid_reg;
  reg                               resp_sv48_reg;

  // Flushes
  wire                              sfence_fire = sfence_valid && !rst;
  wire                              satp_fire = satp_flush_valid && !rst;
  wire                              flush = sfence_fire || satp_fire;
  wire                              flush_window = flush || (flush_open && !rst);

  assign sfence_ready = !rst;
  assign satp_flush_ready = !rst;

  // PMP NAPOT masks. The fill check of a staged walk response takes them a
  // cycle late from a register, to shorten its path. They only lag pmpaddr
  // in the cycle after a PMP write, and a response checked in that cycle is
  // stale anyway and fills nothing.
  localparam NAPOT_W = `BR_PMP_ENTRIES * (PMP_ADDR_W - 10);
  wire [NAPOT_W-1:0] napot_mask;
  reg  [NAPOT_W-1:0] napot_mask_reg;

  br_pmp_napot #(
      .PMP_ADDR_W(PMP_ADDR_W)
  ) u_napot (
      .pmp_addr  (pmp_addr),
      .napot_mask(napot_mask)
  );

  always @(posedge clk) begin
    napot_mask_reg <= napot_mask;
  end

  // Lookup ports
  wire [REQUESTERS-1:0] lookup_valid = {pl_valid, dl_valid};
  wire                  pl_found;
  wire [REQUESTERS-1:0] lookup_walk;
  // Match vectors feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   ENTRIES-1:0] dl_match;
  wire [   ENTRIES-1:0] pl_match;
  /* verilator lint_on UNUSEDSIGNAL */

  br_itlb_lookup #(
      .ENTRIES   (ENTRIES),
      .PMP_CFG_W (PMP_CFG_W),
      .PMP_ADDR_W(PMP_ADDR_W)
  ) u_demand (
      .priv           (priv),
      .translate      (translate),
      .sv48           (mode_sv48),
      .asid           (satp_asid),
      .valid          (dl_valid),
      .vpn            (dl_vpn),
      .entry_valid    (entry_valid_reg),
      .entry_vpn      (entry_vpn_reg),
      .entry_ignore   (entry_ignore_reg),
      .entry_asid     (entry_asid_reg),
      .entry_global   (entry_global_reg),
      .entry_sv48     (entry_sv48_reg),
      .entry_user     (entry_user_reg),
      .entry_pmp_fault(entry_pmp_fault_reg),
      .entry_ppn      (entry_ppn_reg),
      .fault_valid    (fault_valid_reg[`BR_WALK_DEMAND]),
      .fault_vpn      (walk_vpn_reg[`BR_WALK_DEMAND*`BR_VPN_W+:`BR_VPN_W]),
      .fault_code     (fault_code_reg[`BR_WALK_DEMAND*`BR_FAULT_W+:`BR_FAULT_W]),
      .pmp_cfg        (pmp_cfg),
      .pmp_addr       (pmp_addr),
      .napot_mask     (napot_mask),
      .hit            (dl_hit),
      .ppn            (dl_ppn),
      .fault          (dl_fault),
      .match          (dl_match),
      .walk           (lookup_walk[`BR_WALK_DEMAND])
  );

  br_itlb_lookup #(
      .ENTRIES   (ENTRIES),
      .PMP_CFG_W (PMP_CFG_W),
      .PMP_ADDR_W(PMP_ADDR_W)
  ) u_prefetch (
      .priv           (priv),
      .translate      (translate),
      .sv48           (mode_sv48),
      .asid           (satp_asid),
      .valid          (pl_valid),
      .vpn            (pl_vpn),
      .entry_valid    (entry_valid_reg),
      .entry_vpn      (entry_vpn_reg),
      .entry_ignore   (entry_ignore_reg),
      .entry_asid     (entry_asid_reg),
      .entry_global   (entry_global_reg),
      .entry_sv48     (entry_sv48_reg),
      .entry_user     (entry_user_reg),
      .entry_pmp_fault(entry_pmp_fault_reg),
      .entry_ppn      (entry_ppn_reg),
      .fault_valid    (fault_valid_reg[`BR_WALK_PREFETCH]),
      .fault_vpn      (walk_vpn_reg[`BR_WALK_PREFETCH*`BR_VPN_W+:`BR_VPN_W]),
      .fault_code     (fault_code_reg[`BR_WALK_PREFETCH*`BR_FAULT_W+:`BR_FAULT_W]),
      .pmp_cfg        (pmp_cfg),
      .pmp_addr       (pmp_addr),
      .napot_mask     (napot_mask),
      .hit            (pl_found),
      .ppn            (pl_ppn),
      .fault          (pl_fault),
      .match          (pl_match),
      .walk           (lookup_walk[`BR_WALK_PREFETCH])
  );

  assign pl_hit = pl_valid && pl_found;

  // PMP checks of a registered walk response, over the whole leaf and over
  // the page that was asked for. A PMP write in the arrival cycle or in the
  // check cycle makes both stale, and the staged response then fills nothing.
  // The superpage mask and the page are formed before the arrival register.
  wire port_level_1 = s_walk_resp_level != `BR_LVL_4K;
  wire port_level_2 = (s_walk_resp_level == `BR_LVL_1G) || (s_walk_resp_level == `BR_LVL_512G);
  wire port_level_3 = s_walk_resp_level == `BR_LVL_512G;
  wire [`BR_PPN_W-1:0] port_mask = {
    {(`BR_PPN_W - TOP_LO) {1'b0}},
    {PART_W{port_level_3}},
    {PART_W{port_level_2}},
    {PART_W{port_level_1}}
  };
  wire [`BR_PPN_W-1:0] port_vpn_low = walk_vpn_reg[s_walk_resp_src*`BR_VPN_W+:`BR_PPN_W];
  wire [`BR_PPN_W-1:0] port_page_ppn = (s_walk_resp_ppn & ~port_mask) | (port_vpn_low & port_mask);
  // The superpage mask is registered whole, because three level bits
  // fanning out to every PMP comparator made the region check miss the clock
  wire [`BR_PPN_W-1:0] arrive_mask = {{(`BR_PPN_W - TOP_LO) {1'b0}}, arrive_mask_reg};
  wire [LEVELS-1:0] arrive_ignore = {
    arrive_mask_reg[2*PART_W], arrive_mask_reg[PART_W], arrive_mask_reg[0]
  };
  wire arrive_region_fault;
  wire arrive_region_partial;
  wire arrive_page_fault;
  /* verilator lint_off UNUSEDSIGNAL */
  wire arrive_page_partial;
  /* verilator lint_on UNUSEDSIGNAL */

  br_pmp #(
      .PMP_CFG_W (PMP_CFG_W),
      .PMP_ADDR_W(PMP_ADDR_W)
  ) u_pmp_region (
      .priv      (`BR_PRIV_S),
      .ppn       (arrive_ppn_reg),
      .ppn_mask  (arrive_mask),
      .pmp_cfg   (pmp_cfg),
      .pmp_addr  (pmp_addr),
      .napot_mask(napot_mask_reg),
      .fault     (arrive_region_fault),
      .partial   (arrive_region_partial)
  );

  br_pmp #(
      .PMP_CFG_W (PMP_CFG_W),
      .PMP_ADDR_W(PMP_ADDR_W)
  ) u_pmp_page (
      .priv      (`BR_PRIV_S),
      .ppn       (arrive_page_ppn_reg),
      .ppn_mask  ({`BR_PPN_W{1'b0}}),
      .pmp_cfg   (pmp_cfg),
      .pmp_addr  (pmp_addr),
      .napot_mask(napot_mask_reg),
      .fault     (arrive_page_fault),
      .partial   (arrive_page_partial)
  );

  // Staged walk response
  wire resp_src = resp_src_reg;
  wire resp_owned = resp_valid_reg && out_reg[resp_src];
  wire resp_live = resp_owned && !drop_reg[resp_src] && !flush_window;
  wire perm_read = resp_perm_reg[`BR_PERM_R];
  wire perm_write = resp_perm_reg[`BR_PERM_W_BIT];
  wire perm_exec = resp_perm_reg[`BR_PERM_X];
  wire perm_access = resp_perm_reg[`BR_PERM_A];
  wire level_1 = resp_level_reg != `BR_LVL_4K;
  wire level_2 = (resp_level_reg == `BR_LVL_1G) || (resp_level_reg == `BR_LVL_512G);
  wire level_3 = resp_level_reg == `BR_LVL_512G;
  wire resp_sv48 = resp_sv48_reg;

  // A superpage leaf must be aligned to its size
  wire                   misaligned = (level_1 && (resp_ppn_reg[0+:PART_W] != {PART_W{1'b0}})) ||
                                      (level_2 && (resp_ppn_reg[PART_W+:PART_W] != {PART_W{1'b0}})) ||
                                      (level_3 && (resp_ppn_reg[2*PART_W+:PART_W] != {PART_W{1'b0}}));
  wire                   bad_leaf = !perm_exec || !perm_access || (perm_write && !perm_read) || misaligned ||
                                    (level_3 && !resp_sv48);
  wire [`BR_FAULT_W-1:0] resp_code = resp_af_reg ? `BR_FAULT_ACCESS :
                                     (resp_pf_reg || bad_leaf) ? `BR_FAULT_PAGE : `BR_FAULT_NONE;
  wire fill = resp_live && (resp_code == `BR_FAULT_NONE) && resp_pmp_fresh_reg && !pmp_update;
  wire fault_set = resp_live && (resp_code != `BR_FAULT_NONE);

  wire [`BR_VPN_W-1:0] fill_vpn = resp_vpn_reg;
  wire [`BR_ASID_W-1:0] fill_asid = resp_asid_reg;
  wire fill_global = resp_perm_reg[`BR_PERM_G];
  wire fill_user = resp_perm_reg[`BR_PERM_U];

  // A superpage that PMP does not treat alike throughout is entered as the
  // 4 KiB page that was asked for, so every entry has one PMP result.
  wire [LEVELS-1:0] fill_ignore = resp_fill_ignore_reg;
  wire [`BR_PPN_W-1:0] fill_ppn = resp_split_reg ? resp_page_ppn_reg : resp_ppn_reg;
  wire fill_pmp_fault = resp_split_reg ? resp_page_fault_reg : resp_region_fault_reg;

  // Entries hit by sfence.vma, and entries that the fill overlaps. The fill
  // compare starts from flops only, so it has its own comparators rather than
  // sharing the sfence ones behind a mux on the flush input.
  wire [`BR_VPN_W-1:0] sfence_vpn = sfence_va[`BR_VA_W-1:PAGE_OFFSET_W];
  wire [ENTRIES-1:0] sfence_kill;
  wire [ENTRIES-1:0] fill_overlap;

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_inval
      wire [ `BR_VPN_W-1:0] tag = entry_vpn_reg[i*`BR_VPN_W+:`BR_VPN_W];
      wire [`BR_ASID_W-1:0] asid = entry_asid_reg[i*`BR_ASID_W+:`BR_ASID_W];
      wire [    LEVELS-1:0] ignore = entry_ignore_reg[i*LEVELS+:LEVELS];
      wire [    LEVELS-1:0] overlap_ignore = ignore | fill_ignore;
      wire                  sfence_region;
      wire                  fill_region;

      assign sfence_region = (sfence_vpn[`BR_VPN_W-1:TOP_LO] == tag[`BR_VPN_W-1:TOP_LO]) &&
                             (ignore[0] || (sfence_vpn[0+:PART_W] == tag[0+:PART_W])) &&
                             (ignore[1] || (sfence_vpn[PART_W+:PART_W] == tag[PART_W+:PART_W])) &&
                             (ignore[2] || (sfence_vpn[2*PART_W+:PART_W] == tag[2*PART_W+:PART_W]));
      assign sfence_kill[i] = entry_valid_reg[i] && (!sfence_va_valid || sfence_region) &&
                              (!sfence_asid_valid || (!entry_global_reg[i] && (asid == sfence_asid)));

      assign fill_region = (fill_vpn[`BR_VPN_W-1:TOP_LO] == tag[`BR_VPN_W-1:TOP_LO]) &&
                           (overlap_ignore[0] || (fill_vpn[0+:PART_W] == tag[0+:PART_W])) &&
                           (overlap_ignore[1] || (fill_vpn[PART_W+:PART_W] == tag[PART_W+:PART_W])) &&
                           (overlap_ignore[2] || (fill_vpn[2*PART_W+:PART_W] == tag[2*PART_W+:PART_W]));
      assign fill_overlap[i] = entry_valid_reg[i] && (entry_sv48_reg[i] == resp_sv48) &&
                               (fill_global || entry_global_reg[i] || (asid == fill_asid)) && fill_region;
    end
  endgenerate

  // Lowest set bit, found in groups of eight to keep the chains short
  localparam GROUP_W = 8;
  localparam GROUPS = ENTRIES / GROUP_W;

  function [ENTRIES-1:0] lowest_one;
    input [ENTRIES-1:0] bits;
    reg [GROUPS-1:0] group_any;
    reg [GROUPS-1:0] group_lower;
    reg [GROUP_W-1:0] member_lower;
    integer g;
    integer m;
    begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_any[g] = |bits[g*GROUP_W+:GROUP_W];
      end
      group_lower[0] = 1'b0;
      for (g = 1; g < GROUPS; g = g + 1) begin
        group_lower[g] = group_lower[g-1] | group_any[g-1];
      end
      for (g = 0; g < GROUPS; g = g + 1) begin
        member_lower[0] = 1'b0;
        for (m = 1; m < GROUP_W; m = m + 1) begin
          member_lower[m] = member_lower[m-1] | bits[g*GROUP_W+m-1];
        end
        lowest_one[g*GROUP_W+:GROUP_W] = bits[g*GROUP_W+:GROUP_W] & ~member_lower & {GROUP_W{!group_lower[g]}};
      end
    end
  endfunction

  // Victim: an overlapped entry, else the lowest free one, else round robin
  wire [ENTRIES-1:0] entry_free = ~entry_valid_reg;
  wire               overlap_any = |fill_overlap;
  wire               free_any = |entry_free;
  wire [ENTRIES-1:0] overlap_first = lowest_one(fill_overlap);
  wire [ENTRIES-1:0] free_first = lowest_one(entry_free);
  wire [ENTRIES-1:0] pointer_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << victim_ptr_reg;
  wire [ENTRIES-1:0] victim = overlap_any ? overlap_first : free_any ? free_first : pointer_onehot;
  wire               use_pointer = fill && !overlap_any && !free_any;

  always @(*) begin
    if (pmp_update) begin
      entry_valid_next = {ENTRIES{1'b0}};
    end else if (sfence_fire) begin
      entry_valid_next = entry_valid_reg & ~sfence_kill;
    end else if (fill) begin
      entry_valid_next = (entry_valid_reg & ~fill_overlap) | victim;
    end else begin
      entry_valid_next = entry_valid_reg;
    end

    if (use_pointer) begin
      victim_ptr_next = (victim_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : victim_ptr_reg + 1'b1;
    end else begin
      victim_ptr_next = victim_ptr_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
      victim_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
      victim_ptr_reg  <= victim_ptr_next;
    end
  end

  // Entry contents
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      always @(posedge clk) begin
        if (fill && victim[i]) begin
          entry_vpn_reg[i*`BR_VPN_W+:`BR_VPN_W]    <= fill_vpn;
          entry_ignore_reg[i*LEVELS+:LEVELS]       <= fill_ignore;
          entry_asid_reg[i*`BR_ASID_W+:`BR_ASID_W] <= fill_asid;
          entry_global_reg[i]                      <= fill_global;
          entry_sv48_reg[i]                        <= resp_sv48;
          entry_user_reg[i]                        <= fill_user;
          entry_pmp_fault_reg[i]                   <= fill_pmp_fault;
          entry_ppn_reg[i*`BR_PPN_W+:`BR_PPN_W]    <= fill_ppn;
        end
      end
    end
  endgenerate

  // Walk request port, driven from its own registers. An offered request is
  // held until taken. Otherwise a pending request goes first, demand ahead of
  // prefetch, then a walk started in this cycle. A new prefetch walk waits a
  // cycle when a demand lookup could also have started one, so the lookup
  // CAM only reaches the valid bit, never the payload select.
  wire req_accept = req_valid_reg && m_walk_req_ready;
  wire [REQUESTERS-1:0] busy = pend_reg | out_reg;
  wire [REQUESTERS-1:0] walk_start = lookup_walk & ~busy & {REQUESTERS{!rst && !flush_window && !flush_raise}};
  // An idle requester records every lookup, so the CAM result does not reach
  // the payload enables. A held fault is compared before that edge, and the
  // lookup that overwrites its VPN clears it anyway.
  wire [REQUESTERS-1:0] walk_load = lookup_valid & ~busy;
  wire [REQUESTERS-1:0] req_taken = {req_accept && req_src_reg, req_accept && !req_src_reg};
  wire [REQUESTERS-1:0] req_offered = {req_valid_reg && req_src_reg, req_valid_reg && !req_src_reg};

  // A pending walk not yet offered at a raise is cancelled, because offered
  // later it would carry the old ASID into a walk under the new satp. Its
  // lookup walks again after the flush.
  wire [REQUESTERS-1:0] req_cancel = pend_reg & ~req_offered & {REQUESTERS{flush_raise}};
  wire [REQUESTERS-1:0] pend_stay = pend_reg & ~req_taken & ~req_cancel;
  wire                  demand_may_start = dl_valid && !busy[`BR_WALK_DEMAND] && !rst && !flush_window && !flush_raise;

  always @(*) begin
    req_valid_next = req_valid_reg;
    req_src_next   = req_src_reg;
    req_vpn_next   = req_vpn_reg;
    req_asid_next  = req_asid_reg;
    if (!req_valid_reg || m_walk_req_ready) begin
      if (pend_stay[`BR_WALK_DEMAND]) begin
        req_valid_next = 1'b1;
        req_src_next   = `BR_WALK_DEMAND;
        req_vpn_next   = walk_vpn_reg[`BR_WALK_DEMAND*`BR_VPN_W+:`BR_VPN_W];
        req_asid_next  = walk_asid_reg[`BR_WALK_DEMAND*`BR_ASID_W+:`BR_ASID_W];
      end else if (pend_stay[`BR_WALK_PREFETCH]) begin
        req_valid_next = 1'b1;
        req_src_next   = `BR_WALK_PREFETCH;
        req_vpn_next   = walk_vpn_reg[`BR_WALK_PREFETCH*`BR_VPN_W+:`BR_VPN_W];
        req_asid_next  = walk_asid_reg[`BR_WALK_PREFETCH*`BR_ASID_W+:`BR_ASID_W];
      end else if (demand_may_start) begin
        req_valid_next = walk_start[`BR_WALK_DEMAND];
        req_src_next   = `BR_WALK_DEMAND;
        req_vpn_next   = dl_vpn;
        req_asid_next  = satp_asid;
      end else begin
        req_valid_next = walk_start[`BR_WALK_PREFETCH];
        req_src_next   = `BR_WALK_PREFETCH;
        req_vpn_next   = pl_vpn;
        req_asid_next  = satp_asid;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) req_valid_reg <= 1'b0;
    else req_valid_reg <= req_valid_next;
  end

  always @(posedge clk) begin
    req_src_reg  <= req_src_next;
    req_vpn_reg  <= req_vpn_next;
    req_asid_reg <= req_asid_next;
  end

  assign m_walk_req_valid = req_valid_reg && !rst;
  assign m_walk_req_vpn   = req_vpn_reg;
  assign m_walk_req_asid  = req_asid_reg;
  assign m_walk_req_src   = req_src_reg;

  integer r;
  always @(*) begin
    for (r = 0; r < REQUESTERS; r = r + 1) begin
      pend_next[r] = pend_reg[r];
      out_next[r]  = out_reg[r];
      drop_next[r] = drop_reg[r];

      if (walk_start[r]) begin
        pend_next[r] = 1'b1;
      end else if (req_taken[r] || req_cancel[r]) begin
        pend_next[r] = 1'b0;
      end

      if (req_taken[r]) begin
        out_next[r] = 1'b1;
      end else if (resp_owned && (resp_src == r[0])) begin
        out_next[r] = 1'b0;
      end

      // Our satp lags the port by a cycle, and the L2 TLB walks with the port's
      // from the raise on. So we start no walk from the raise until the flush
      // completes, and drop every walk in flight when the window opens in the
      // next cycle, even one answered in the raise cycle. No walk starts in
      // the window, so pend_reg stands in for pend_next and keeps the lookup
      // CAM off this path.
      if (flush_window) begin
        drop_next[r] = pend_reg[r] || out_next[r];
      end else if (resp_owned && (resp_src == r[0])) begin
        drop_next[r] = 1'b0;
      end

      // The fault answers only the requester's next lookup
      if (fault_set && (resp_src == r[0])) begin
        fault_valid_next[r] = 1'b1;
      end else if (flush_window || lookup_valid[r]) begin
        fault_valid_next[r] = 1'b0;
      end else begin
        fault_valid_next[r] = fault_valid_reg[r];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_reg         <= {REQUESTERS{1'b0}};
      out_reg          <= {REQUESTERS{1'b0}};
      drop_reg         <= {REQUESTERS{1'b0}};
      fault_valid_reg  <= {REQUESTERS{1'b0}};
      arrive_valid_reg <= 1'b0;
      resp_valid_reg   <= 1'b0;
    end else begin
      pend_reg         <= pend_next;
      out_reg          <= out_next;
      drop_reg         <= drop_next;
      fault_valid_reg  <= fault_valid_next;
      arrive_valid_reg <= s_walk_resp_valid;
      resp_valid_reg   <= arrive_valid_reg;
    end
  end

  // Walk and fault payloads
  always @(posedge clk) begin
    if (walk_load[`BR_WALK_DEMAND]) begin
      walk_vpn_reg[`BR_WALK_DEMAND*`BR_VPN_W+:`BR_VPN_W]    <= dl_vpn;
      walk_asid_reg[`BR_WALK_DEMAND*`BR_ASID_W+:`BR_ASID_W] <= satp_asid;
      walk_sv48_reg[`BR_WALK_DEMAND]                        <= mode_sv48;
    end
    if (walk_load[`BR_WALK_PREFETCH]) begin
      walk_vpn_reg[`BR_WALK_PREFETCH*`BR_VPN_W+:`BR_VPN_W]    <= pl_vpn;
      walk_asid_reg[`BR_WALK_PREFETCH*`BR_ASID_W+:`BR_ASID_W] <= satp_asid;
      walk_sv48_reg[`BR_WALK_PREFETCH]                        <= mode_sv48;
    end
    if (fault_set) begin
      fault_code_reg[resp_src*`BR_FAULT_W+:`BR_FAULT_W] <= resp_code;
    end
    if (s_walk_resp_valid) begin
      arrive_src_reg       <= s_walk_resp_src;
      arrive_ppn_reg       <= s_walk_resp_ppn;
      arrive_level_reg     <= s_walk_resp_level;
      arrive_mask_reg      <= port_mask[TOP_LO-1:0];
      arrive_page_ppn_reg  <= port_page_ppn;
      arrive_perm_reg      <= s_walk_resp_perm;
      arrive_pf_reg        <= s_walk_resp_pf;
      arrive_af_reg        <= s_walk_resp_af;
      arrive_vpn_reg       <= walk_vpn_reg[s_walk_resp_src*`BR_VPN_W+:`BR_VPN_W];
      arrive_asid_reg      <= walk_asid_reg[s_walk_resp_src*`BR_ASID_W+:`BR_ASID_W];
      arrive_sv48_reg      <= walk_sv48_reg[s_walk_resp_src];
      arrive_pmp_fresh_reg <= !pmp_update;
    end
    if (arrive_valid_reg) begin
      resp_src_reg          <= arrive_src_reg;
      resp_ppn_reg          <= arrive_ppn_reg;
      resp_page_ppn_reg     <= arrive_page_ppn_reg;
      resp_split_reg        <= arrive_region_partial;
      resp_fill_ignore_reg  <= arrive_ignore & {LEVELS{!arrive_region_partial}};
      resp_region_fault_reg <= arrive_region_fault;
      resp_page_fault_reg   <= arrive_page_fault;
      resp_pmp_fresh_reg    <= arrive_pmp_fresh_reg && !pmp_update;
      resp_level_reg        <= arrive_level_reg;
      resp_perm_reg         <= arrive_perm_reg;
      resp_pf_reg           <= arrive_pf_reg;
      resp_af_reg           <= arrive_af_reg;
      resp_vpn_reg          <= arrive_vpn_reg;
      resp_asid_reg         <= arrive_asid_reg;
      resp_sv48_reg         <= arrive_sv48_reg;
    end
  end

endmodule
