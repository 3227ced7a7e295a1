`include "br_defs.vh"

// The 32 KiB 8-way instruction cache. We compare both tag sets and read the
// predicted ways' data in F1 and answer in F2. The ITLB is looked up in the
// same cycle from a page register that guesses the request's page a cycle
// ahead, and the page that the last request used is kept beside it. A
// request in neither page parks for a cycle while the register takes it. A wrong way is read again and answers in F3, and a TLB or cache
// miss parks the request until it can look up again. Probes clear valid
// bits and poison MSHRs at once, and the acknowledgement follows two cycles
// later, when no read that hit before the probe remains.
module br_icache #(
    parameter MSHRS = `BR_IC_MSHRS,
    parameter RESET_QUIET = 128,
    parameter FILL_WAIT = 1
) (
    input wire clk,
    input wire rst,

    // Demand port
    input  wire                   dm_req_valid,
    output wire                   dm_req_ready,
    input  wire [`BR_WADDR_W-1:0] dm_req_win,
    input  wire                   dm_req_two,
    input  wire                   dm_kill,
    output wire                   dm_resp_valid,
    output wire [ `BR_LINE_W-1:0] dm_resp_data,
    output wire [            3:0] dm_resp_fault,

    // Squash bus, for the page of its target
    input wire                sq_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BR_VA_W-1:0] sq_target,
    /* verilator lint_on UNUSEDSIGNAL */

    // A PMP write, which ends every kept translation
    input wire pmp_update,

    // Page of the first uncovered PC of the block at the FTQ's fetch
    // pointer, and of br_pfe's newest report
    input wire                 fetch_valid,
    input wire [`BR_VPN_W-1:0] fetch_vpn,
    input wire                 pr_valid,
    input wire [`BR_VPN_W-1:0] pr_vpn,

    // ITLB demand lookup
    output wire                   dl_valid,
    output wire [  `BR_VPN_W-1:0] dl_vpn,
    input  wire                   dl_hit,
    input  wire [  `BR_PPN_W-1:0] dl_ppn,
    input  wire [`BR_FAULT_W-1:0] dl_fault,

    // Prefetch port
    input  wire                   pf_req_valid,
    output wire                   pf_req_ready,
    input  wire [`BR_LADDR_W-1:0] pf_req_pa,

    // Line-invalidate probe
    input  wire                   probe_valid,
    output wire                   probe_ready,
    input  wire [`BR_LADDR_W-1:0] probe_pa,
    output wire                   probe_ack,
    output wire                   probe_seen_valid,
    output wire [`BR_LADDR_W-1:0] probe_seen_pa,

    // fence.i
    input  wire fencei_valid,
    output wire fencei_ready,

    // AXI read master
    output wire                      axi_arvalid,
    input  wire                      axi_arready,
    output wire [  `BR_AXI_ID_W-1:0] axi_arid,
    output wire [      `BR_PA_W-1:0] axi_araddr,
    output wire [ `BR_AXI_LEN_W-1:0] axi_arlen,
    output wire [               2:0] axi_arsize,
    output wire [               1:0] axi_arburst,
    input  wire                      axi_rvalid,
    output wire                      axi_rready,
    input  wire [  `BR_AXI_ID_W-1:0] axi_rid,
    input  wire [`BR_AXI_DATA_W-1:0] axi_rdata,
    input  wire [               1:0] axi_rresp,
    input  wire                      axi_rlast
);

  // A completed line lets at most FILL_WAIT demand lookups go first and
  // then holds them off for one cycle to take the data macros.
  localparam WAIT_W = 2;
  localparam [WAIT_W-1:0] FILL_WAIT_LIMIT = FILL_WAIT;
  localparam MSHR_WAYS_W = MSHRS * `BR_IC_WAY_W;
  localparam PAGE_LSB = `BR_IC_SET_W + 1;
  localparam VA_PAGE_LSB = `BR_VA_W - `BR_VPN_W;
  // The next-page guess only counts up in the low VPN bits, which keeps the
  // carry chain short on the request's path. A stream that carries past
  // them loses a cycle every 256 KiB.
  localparam GUESS_W = 6;

  // Request registers
  reg                          req_two_reg;
  reg  [      `BR_WADDR_W-1:0] req_win_reg;
  reg  [     `BR_IC_SET_W-1:0] req_set0_reg;
  reg  [     `BR_IC_SET_W-1:0] req_set1_reg;
  reg  [                  1:0] req_err_reg;
  reg  [                  1:0] req_err_next;

  // F2 lookup result
  reg                          f2_valid_reg;
  reg                          f2_tlb_hit_reg;
  reg  [      `BR_FAULT_W-1:0] f2_fault_reg;
  reg  [        `BR_PPN_W-1:0] f2_ppn_reg;
  reg  [     `BR_IC_WAY_W-1:0] f2_way0_reg;
  reg  [     `BR_IC_WAY_W-1:0] f2_way1_reg;
  reg                          f2_ok0_reg;
  reg                          f2_ok1_reg;
  reg                          f2_pred_ok_reg;
  reg  [                  1:0] f2_err_reg;

  // Response, one cycle after its lookup or replay
  reg                          resp_valid_reg;
  reg  [                  3:0] resp_fault_reg;

  // ITLB lookup, launched from the page register
  reg  [        `BR_VPN_W-1:0] look_vpn_reg;
  reg  [        `BR_VPN_W-1:0] look_vpn_next;
  reg                          look_count_reg;
  reg                          look_count_next;

  // Translation of the page that the last request used
  reg                          kept_valid_reg;
  reg  [        `BR_VPN_W-1:0] kept_vpn_reg;
  reg  [        `BR_PPN_W-1:0] kept_ppn_reg;
  reg                          kept_new_reg;

  // The parked request
  reg                          hold_valid_reg;
  reg                          hold_valid_next;
  reg                          hold_wait_reg;
  reg                          hold_wait_next;
  reg                          hold_miss_reg;
  reg                          hold_miss_next;
  reg                          hold_any_reg;
  reg                          hold_any_next;
  reg                          dm_owed_reg;

  // Fills
  reg  [           WAIT_W-1:0] fill_wait_reg;

  // Probe acknowledgement
  reg                          ack1_reg;
  reg                          ack2_reg;
  reg  [      `BR_LADDR_W-1:0] ack1_pa_reg;
  reg  [      `BR_LADDR_W-1:0] ack2_pa_reg;

  wire                         f1_port;
  wire                         f1_retry;
  wire                         f1_valid;
  wire                         f2_load;
  wire [      `BR_WADDR_W-1:0] f1_win;
  wire                         f1_two;
  wire [                  1:0] f1_err;
  wire [        `BR_VPN_W-1:0] f1_vpn;
  wire                         f1_look_ok;
  wire                         f1_kept_ok;
  wire                         f1_page_ok;
  wire                         f1_tlb_hit;
  wire [        `BR_PPN_W-1:0] f1_ppn;
  wire [      `BR_FAULT_W-1:0] f1_tlb_fault;
  wire                         kept_load;
  wire                         kept_valid;
  wire [        `BR_VPN_W-1:0] kept_vpn;
  wire [        `BR_PPN_W-1:0] kept_ppn;
  wire [      `BR_IC_WAYS-1:0] look_hitv0;
  wire [      `BR_IC_WAYS-1:0] look_hitv1;
  wire [      `BR_IC_WAYS-1:0] kept_hitv0;
  wire [      `BR_IC_WAYS-1:0] kept_hitv1;
  wire                         f1_lookup;
  wire                         f1_repage;
  wire                         kept_next;
  wire                         f1_faulted;
  wire                         f1_respond;
  wire [                  3:0] f1_fault;
  wire [                  3:0] f1_err_fault;
  wire                         f1_keep0;
  wire                         f1_keep1;
  wire [        `BR_VPN_W-1:0] park_vpn;
  wire [        `BR_VPN_W-1:0] next_read_vpn;
  wire                         next_read_new;
  wire [          GUESS_W-1:0] guess_low;
  wire                         guess_next;
  wire [     `BR_IC_SET_W-1:0] f1_set0;
  wire [     `BR_IC_SET_W-1:0] f1_set1;
  wire [      `BR_IC_WAYS-1:0] f1_hitv0;
  wire [      `BR_IC_WAYS-1:0] f1_hitv1;
  wire [     `BR_IC_WAY_W-1:0] pred_way0;
  wire [     `BR_IC_WAY_W-1:0] pred_way1;
  wire                         f1_hit0;
  wire                         f1_hit1;
  wire                         f1_ok0;
  wire                         f1_ok1;
  wire                         f1_pred_ok;

  wire [     `BR_IC_SET_W-1:0] port_set0;
  wire [     `BR_IC_SET_W-1:0] req_set0;
  wire [     `BR_IC_SET_W-1:0] req_set1;
  wire                         req_half0;
  wire [      `BR_LADDR_W-1:0] req_line0;
  wire [      `BR_LADDR_W-1:0] req_line1;
  wire                         f2_faulted;
  wire                         f2_all_ok;
  wire                         f2_respond;
  wire                         f2_replay;
  wire                         f2_tlb_miss;
  wire                         f2_miss;
  wire                         replay;
  wire [                  3:0] f2_err_fault;
  wire                         rd_keep0;
  wire                         rd_keep1;

  wire                         rd_valid;
  wire [     `BR_IC_SET_W-1:0] rd_set0;
  wire [     `BR_IC_SET_W-1:0] rd_set1;
  wire [     `BR_IC_WAY_W-1:0] rd_way0;
  wire [     `BR_IC_WAY_W-1:0] rd_way1;
  wire                         rd_half0;
  wire                         rd_two;
  wire [        `BR_WIN_W-1:0] rd_data0;
  wire [        `BR_WIN_W-1:0] rd_data1;

  wire                         pf_fire;
  wire                         pf_present;
  wire                         pf_room;
  wire                         pf_room_soon;
  wire                         pf_set_busy;
  wire                         pf_set_busy_soon;

  wire                         probe_fire;
  wire                         fencei_fire;

  wire                         fill_pending;
  wire                         fill_req;
  wire                         fill_poisoned;
  wire [      `BR_LADDR_W-1:0] fill_line;
  wire [      `BR_LADDR_W-1:0] fill_array_line;
  wire [       `BR_LINE_W-1:0] fill_data;
  wire                         fill_force;
  wire                         fill_go;
  wire                         fill_set_valid;
  wire [     `BR_IC_SET_W-1:0] fill_set;
  wire [     `BR_IC_WAY_W-1:0] fill_way;
  wire [     `BR_IC_SET_W-1:0] victim_set;
  wire [      `BR_IC_WAYS-1:0] victim_valid;
  wire [      `BR_IC_WAYS-1:0] victim_mask;
  wire [     `BR_IC_WAY_W-1:0] victim_way;
  wire                         drop_valid;
  wire [      `BR_LADDR_W-1:0] drop_line;
  wire                         drop_err;
  wire                         release_valid;
  wire                         retire_any;
  wire                         retire_mine;
  wire                         fill_mine;
  wire                         drop_mine;
  wire                         wake;
  wire                         dm_no_room;
  wire                         dm_no_room_soon;

  wire                         dm0_valid;
  wire                         dm1_valid;

  // The poisoned bits are read only by the bound checker
  wire [            MSHRS-1:0] mshr_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            MSHRS-1:0] mshr_poisoned;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MSHRS*`BR_LADDR_W-1:0] mshr_lines;
  // The victim ways are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            MSHRS-1:0] mshr_way_valid;
  wire [      MSHR_WAYS_W-1:0] mshr_ways;
  /* verilator lint_on UNUSEDSIGNAL */

  function [`BR_IC_WAY_W-1:0] way_encode;
    input [`BR_IC_WAYS-1:0] onehot;
    integer i;
    begin
      way_encode = {`BR_IC_WAY_W{1'b0}};
      for (i = 0; i < `BR_IC_WAYS; i = i + 1) begin
        if (onehot[i]) way_encode = way_encode | i[`BR_IC_WAY_W-1:0];
      end
    end
  endfunction

  // F1 request select
  assign dm_req_ready = !rst && !hold_valid_reg && !(f2_valid_reg && !f2_respond) && !fill_force;
  assign f1_port = dm_req_valid && dm_req_ready;
  assign f1_retry = hold_valid_reg && !hold_wait_reg && !fill_force && !dm_kill;
  assign f1_valid = f1_port || f1_retry;
  // Only a parked request can retry, and the port is not ready then, so the
  // lookup address is chosen by the parked bit rather than by the late valid
  assign f1_win = hold_valid_reg ? req_win_reg : dm_req_win;
  assign f1_two = hold_valid_reg ? req_two_reg : dm_req_two;
  assign f1_err = hold_valid_reg ? req_err_reg : 2'b00;

  // The second window is in the next set when the first is an upper half
  assign f1_set0 = f1_win[`BR_IC_SET_W:1];
  assign f1_set1 = f1_set0 + {{(`BR_IC_SET_W - 1) {1'b0}}, f1_win[0]};

  // F1 translation. The lookup's page comes from a register, so the request
  // only compares its page with it and with the kept page.
  assign dl_valid = look_count_reg;
  assign dl_vpn = look_vpn_reg;

  assign f1_vpn = f1_win[`BR_WADDR_W-1:PAGE_LSB];
  assign f1_look_ok = f1_vpn == look_vpn_reg;
  assign f1_kept_ok = kept_valid && (f1_vpn == kept_vpn);
  assign f1_page_ok = f1_look_ok || f1_kept_ok;

  // A kept translation never holds a fault, and the tags are compared with
  // both pages, so the page compare only picks the hit vectors
  assign f1_tlb_hit = f1_look_ok ? dl_hit : 1'b1;
  assign f1_ppn = f1_look_ok ? dl_ppn : kept_ppn;
  assign f1_tlb_fault = f1_look_ok ? dl_fault : `BR_FAULT_NONE;
  assign f1_hitv0 = f1_look_ok ? look_hitv0 : kept_hitv0;
  assign f1_hitv1 = f1_look_ok ? look_hitv1 : kept_hitv1;
  assign f1_lookup = f1_valid && f1_page_ok;
  assign f1_repage = f1_valid && !f1_page_ok;

  // F1 tag compare
  assign f1_hit0 = |f1_hitv0;
  assign f1_hit1 = |f1_hitv1;
  assign f1_ok0 = f1_err[0] || f1_hit0;
  assign f1_ok1 = !f1_two || f1_err[1] || f1_hit1;
  assign f1_pred_ok = (f1_err[0] || f1_hitv0[pred_way0]) &&
      (!f1_two || f1_err[1] || f1_hitv1[pred_way1]);

  // F2's answer is worked out here, so the response leaves from registers
  assign f1_faulted = f1_tlb_hit && (f1_tlb_fault != `BR_FAULT_NONE);
  // A hit in the predicted ways implies a hit in the sets
  assign f1_respond = f1_lookup && (f1_faulted || (f1_tlb_hit && f1_pred_ok));
  assign f1_err_fault = {
    (f1_two && f1_err[1]) ? `BR_FAULT_ACCESS : `BR_FAULT_NONE,
    f1_err[0] ? `BR_FAULT_ACCESS : `BR_FAULT_NONE
  };
  assign f1_fault = f1_faulted ? {f1_two ? f1_tlb_fault : `BR_FAULT_NONE, f1_tlb_fault} : f1_err_fault;
  assign f1_keep0 = !f1_faulted && !f1_err[0];
  assign f1_keep1 = f1_two && !f1_faulted && !f1_err[1];

  always @(posedge clk) begin
    if (rst) f2_valid_reg <= 1'b0;
    else f2_valid_reg <= f1_lookup;
  end

  // The F2 and request registers load whenever the port is ready, with or
  // without a request, to keep dm_req_valid off their enables. F2 reads them
  // only behind f2_valid_reg, and a parked request stops the loads.
  assign f2_load = dm_req_ready || f1_retry;

  always @(posedge clk) begin
    if (f2_load) begin
      f2_tlb_hit_reg <= f1_tlb_hit;
      f2_fault_reg   <= f1_tlb_fault;
      f2_ppn_reg     <= f1_ppn;
      f2_way0_reg    <= way_encode(f1_hitv0);
      f2_way1_reg    <= way_encode(f1_hitv1);
      f2_ok0_reg     <= f1_ok0;
      f2_ok1_reg     <= f1_ok1;
      f2_pred_ok_reg <= f1_pred_ok;
      f2_err_reg     <= f1_err;
    end
  end

  // The sets are kept in registers of their own to spare the F2 logic the
  // adder and the fanout of the window register
  assign port_set0 = dm_req_win[`BR_IC_SET_W:1];

  always @(posedge clk) begin
    if (dm_req_ready) begin
      req_win_reg  <= dm_req_win;
      req_two_reg  <= dm_req_two;
      req_set0_reg <= port_set0;
      req_set1_reg <= port_set0 + {{(`BR_IC_SET_W - 1) {1'b0}}, dm_req_win[0]};
    end
  end

  // F2 outcome
  assign req_half0 = req_win_reg[0];
  assign req_set0 = req_set0_reg;
  assign req_set1 = req_set1_reg;
  assign req_line0 = {f2_ppn_reg, req_set0};
  assign req_line1 = {f2_ppn_reg, req_set1};

  assign f2_faulted = f2_tlb_hit_reg && (f2_fault_reg != `BR_FAULT_NONE);
  assign f2_all_ok = f2_tlb_hit_reg && !f2_faulted && f2_ok0_reg && f2_ok1_reg;
  assign f2_tlb_miss = f2_valid_reg && !f2_tlb_hit_reg;
  assign f2_respond = f2_valid_reg && (f2_faulted || (f2_all_ok && f2_pred_ok_reg));
  assign f2_replay = f2_valid_reg && f2_all_ok && !f2_pred_ok_reg;
  assign f2_miss = f2_valid_reg && f2_tlb_hit_reg && !f2_faulted && !(f2_ok0_reg && f2_ok1_reg);
  assign replay = f2_replay && !dm_kill;
  assign f2_err_fault = {
    (req_two_reg && f2_err_reg[1]) ? `BR_FAULT_ACCESS : `BR_FAULT_NONE,
    f2_err_reg[0] ? `BR_FAULT_ACCESS : `BR_FAULT_NONE
  };

  // Responses. A lookup and a replay never meet, because the port is not
  // ready while F2 replays. The data macros zero the windows that fault.
  always @(posedge clk) begin
    if (rst) resp_valid_reg <= 1'b0;
    else resp_valid_reg <= f1_respond || replay;
  end

  always @(posedge clk) begin
    if (rst) resp_fault_reg <= 4'd0;
    else resp_fault_reg <= replay ? f2_err_fault : f1_fault;
  end

  assign dm_resp_valid = resp_valid_reg && !rst;
  assign dm_resp_fault = resp_fault_reg;
  assign dm_resp_data = {rd_data1, rd_data0};

  // Parked request. A miss waits until the fill or drop of one of its lines,
  // or until any MSHR frees when none was free for it, and then looks up
  // again. A retirement in the cycle of the miss itself counts.
  assign retire_any = fill_go || drop_valid || release_valid;
  assign fill_mine = (fill_line == req_line0) || (req_two_reg && (fill_line == req_line1));
  assign drop_mine = (drop_line == req_line0) || (req_two_reg && (drop_line == req_line1));
  assign retire_mine = (fill_go && fill_mine) || (drop_valid && drop_mine);

  always @* begin
    hold_valid_next = hold_valid_reg;
    hold_wait_next  = hold_wait_reg;
    hold_miss_next  = hold_miss_reg;
    hold_any_next   = hold_any_reg;
    if (dm_kill) begin
      hold_valid_next = f1_repage;
      hold_wait_next  = 1'b0;
      hold_miss_next  = 1'b0;
      hold_any_next   = 1'b0;
    end else if (f1_repage) begin
      hold_valid_next = 1'b1;
      hold_wait_next  = 1'b0;
      hold_miss_next  = 1'b0;
      hold_any_next   = 1'b0;
    end else if (f1_retry) begin
      hold_valid_next = 1'b0;
      hold_wait_next  = 1'b0;
    end else if (f2_tlb_miss) begin
      hold_valid_next = 1'b1;
      hold_wait_next  = 1'b0;
      hold_miss_next  = 1'b0;
    end else if (f2_miss) begin
      hold_valid_next = 1'b1;
      hold_wait_next  = !(retire_mine || (dm_no_room && retire_any));
      hold_miss_next  = 1'b1;
      hold_any_next   = dm_no_room;
    end else if (wake) begin
      hold_wait_next = 1'b0;
    end
  end

  assign wake = retire_mine || (hold_any_reg && retire_any);

  // Page register. A parked request keeps its page there, so its retry
  // always finds it. Otherwise the squash target's page is taken, because the
  // predictor starts there in the next cycle. Else a request's page goes to
  // the register, or the next page once the kept translation holds its own.
  // With no request, the page of the next dispatch read is loaded unless
  // either page already holds it, because the cache path can stream into a
  // new page while the decoder is idle and the read that wakes the decoder
  // there would park. Only the retry and the squash target count as lookups
  // for the ITLB's walks and held faults. While a request is in F1 nothing
  // else can park, so the page compare only picks between the request's own
  // page and the choice made without it.
  assign kept_next = (f1_kept_ok || (f1_look_ok && dl_hit && (dl_fault == `BR_FAULT_NONE))) &&
      !pmp_update;
  assign guess_low = f1_vpn[GUESS_W-1:0] + 1'b1;
  assign guess_next = kept_next && (guess_low != {GUESS_W{1'b0}});
  assign park_vpn = req_win_reg[`BR_WADDR_W-1:PAGE_LSB];

  // Next dispatch read. The probe reports blocks in order at or past the
  // fetch pointer, so its newest report usually names the next read's page a
  // cycle before the FTQ's word does. It is taken without a pointer compare,
  // which keeps another load off the fetch and probe pointers, where D1's
  // worst paths start.
  assign next_read_vpn = pr_valid ? pr_vpn : fetch_vpn;
  assign next_read_new = fetch_valid && (next_read_vpn != look_vpn_reg) &&
      !(kept_valid && (next_read_vpn == kept_vpn));

  always @* begin
    look_vpn_next   = look_vpn_reg;
    look_count_next = sq_valid;
    if (f1_valid) begin
      if (sq_valid) look_vpn_next = sq_target[`BR_VA_W-1:VA_PAGE_LSB];
      else if (guess_next) look_vpn_next = {f1_vpn[`BR_VPN_W-1:GUESS_W], guess_low};
      else look_vpn_next = f1_vpn;
      if (!f1_page_ok) begin
        look_vpn_next   = f1_vpn;
        look_count_next = 1'b1;
      end
    end else if (hold_valid_next) begin
      look_vpn_next   = park_vpn;
      look_count_next = !hold_wait_next;
    end else if (sq_valid) begin
      look_vpn_next = sq_target[`BR_VA_W-1:VA_PAGE_LSB];
    end else if (next_read_new) begin
      look_vpn_next = next_read_vpn;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      look_vpn_reg   <= {`BR_VPN_W{1'b0}};
      look_count_reg <= 1'b0;
    end else begin
      look_vpn_reg   <= look_vpn_next;
      look_count_reg <= look_count_next;
    end
  end

  // Kept translation. A request that used the ITLB's answer without a fault
  // leaves its page here. A squash ends it, because every change of
  // privilege, satp or mapping comes with one, and so does a PMP write,
  // which empties the ITLB without one. The page and PPN are taken from the
  // request's F2 registers, so the port's page compare only reaches one
  // flop. In that cycle the F2 copy stands in for the registers.
  assign kept_load  = f1_lookup && f1_look_ok && dl_hit && (dl_fault == `BR_FAULT_NONE);
  assign kept_valid = kept_new_reg || kept_valid_reg;
  assign kept_vpn   = kept_new_reg ? req_win_reg[`BR_WADDR_W-1:PAGE_LSB] : kept_vpn_reg;
  assign kept_ppn   = kept_new_reg ? f2_ppn_reg : kept_ppn_reg;

  always @(posedge clk) begin
    if (rst || sq_valid || pmp_update) begin
      kept_new_reg   <= 1'b0;
      kept_valid_reg <= 1'b0;
    end else begin
      kept_new_reg <= kept_load;
      if (kept_new_reg) kept_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (kept_new_reg) begin
      kept_vpn_reg <= kept_vpn;
      kept_ppn_reg <= kept_ppn;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
      hold_wait_reg  <= 1'b0;
      hold_miss_reg  <= 1'b0;
      hold_any_reg   <= 1'b0;
    end else begin
      hold_valid_reg <= hold_valid_next;
      hold_wait_reg  <= hold_wait_next;
      hold_miss_reg  <= hold_miss_next;
      hold_any_reg   <= hold_any_next;
    end
  end

  // A miss that found every MSHR busy is owed the first one to free, so
  // prefetches wait until its lookup comes round again. The prefetch port's
  // ready takes a guess that leaves the line compares out.
  reg dm_owed_next;
  reg dm_owed_soon;

  always @* begin
    if (rst || dm_kill) dm_owed_next = 1'b0;
    else if (f2_valid_reg) dm_owed_next = f2_miss && dm_no_room;
    else dm_owed_next = dm_owed_reg;
  end

  always @(posedge clk) begin
    dm_owed_reg <= dm_owed_next;
  end

  always @* begin
    if (rst || dm_kill) dm_owed_soon = 1'b0;
    else if (f2_valid_reg) dm_owed_soon = f2_miss && dm_no_room_soon;
    else dm_owed_soon = dm_owed_reg;
  end

  // A failed line answers the waiting window with an access fault
  always @* begin
    req_err_next = req_err_reg;
    if (dm_req_ready) begin
      req_err_next = 2'b00;
    end else if ((f2_miss || (hold_valid_reg && hold_miss_reg)) && drop_valid && drop_err) begin
      if (drop_line == req_line0) req_err_next[0] = 1'b1;
      if (req_two_reg && (drop_line == req_line1)) req_err_next[1] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) req_err_reg <= 2'b00;
    else req_err_reg <= req_err_next;
  end

  // Misses to the MSHRs. Window 1 needs an entry of its own only in the next
  // line. A miss in the cycle of a kill still allocates, as a prefetch would,
  // which keeps the redirect off the read address channel.
  assign dm0_valid = f2_miss && !f2_ok0_reg;
  assign dm1_valid = f2_miss && !f2_ok1_reg && req_two_reg && req_half0;

  // Data read: the replay uses the ways found in F1
  assign rd_valid = replay || f1_valid;
  assign rd_keep0 = replay ? !f2_err_reg[0] : f1_keep0;
  assign rd_keep1 = replay ? (req_two_reg && !f2_err_reg[1]) : f1_keep1;
  assign rd_two = replay ? req_two_reg : f1_two;
  assign rd_half0 = replay ? req_half0 : f1_win[0];
  assign rd_set0 = replay ? req_set0 : f1_set0;
  assign rd_set1 = replay ? req_set1 : f1_set1;
  assign rd_way0 = replay ? f2_way0_reg : pred_way0;
  assign rd_way1 = replay ? f2_way1_reg : pred_way1;

  // Fill arbitration. The wait counts from the cycle the line completes, one
  // cycle before it leaves the stage, so staging adds no wait under demand.
  assign fill_force = fill_req && (fill_wait_reg == FILL_WAIT_LIMIT);
  assign fill_go = fill_req && !replay && (fill_force || !f1_valid);
  assign fill_set = fill_array_line[`BR_IC_SET_W-1:0];

  // A probe or fence.i in the fill cycle is ordered after the fill, and a
  // poisoned line is written invalid
  assign fill_set_valid = !fill_poisoned && !fencei_fire && !(probe_fire && (probe_pa == fill_line));

  always @(posedge clk) begin
    if (rst || fill_go || !fill_pending) fill_wait_reg <= {WAIT_W{1'b0}};
    else if (fill_wait_reg != FILL_WAIT_LIMIT) fill_wait_reg <= fill_wait_reg + 1'b1;
  end

  // Prefetch, in two stages. The first checks the line against the tags, the
  // MSHRs and the fill register. A line that is filled in that cycle is not
  // in the tags yet but is still in the fill register, so it is dropped. The
  // second allocates, and the MSHR file refuses a line that an entry or the
  // fill register took in the meantime. A line whose set has no way left
  // waits in the second stage, and leaves it when its line is filled. The port's ready is
  // a register of its own, loaded from the next state of the stages, the
  // room, the owed miss and a cautious guess at the set limit, so the
  // prefetch queue's pop sees a flop.
  reg                       pf_check_valid_reg;
  reg     [`BR_LADDR_W-1:0] pf_check_pa_reg;
  reg                       pf_alloc_valid_reg;
  reg     [`BR_LADDR_W-1:0] pf_alloc_pa_reg;
  reg                       pf_held;
  reg                       pf_ready_reg;
  reg                       pf_check_valid_next;
  reg                       pf_alloc_valid_next;
  reg                       pf_alloc_valid_guess;
  wire                      pf_alloc_go = pf_alloc_valid_reg && !dm_owed_reg;
  wire                      pf_alloc_filled = fill_req && (fill_line == pf_alloc_pa_reg);
  wire                      pf_alloc_ok = pf_room && !dm_owed_reg && !pf_set_busy;
  wire                      pf_alloc_free = !pf_alloc_valid_reg || pf_alloc_ok;
  wire                      pf_check_done = pf_check_valid_reg && pf_alloc_free;
  wire                      pf_check_keep = pf_check_done && !pf_present && !pf_held;
  integer                   entry;

  always @* begin
    pf_held = fill_req && (fill_line == pf_check_pa_reg);
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      if (mshr_valid[entry] && (mshr_lines[entry*`BR_LADDR_W+:`BR_LADDR_W] == pf_check_pa_reg))
        pf_held = 1'b1;
    end
  end

  assign pf_req_ready = !rst && pf_ready_reg;
  assign pf_fire = pf_req_valid && pf_req_ready;

  always @* begin
    if (rst) pf_check_valid_next = 1'b0;
    else if (pf_fire) pf_check_valid_next = 1'b1;
    else if (pf_check_done) pf_check_valid_next = 1'b0;
    else pf_check_valid_next = pf_check_valid_reg;
  end

  always @* begin
    if (rst) pf_alloc_valid_next = 1'b0;
    else if (pf_alloc_free) pf_alloc_valid_next = pf_check_keep;
    else if (pf_alloc_filled) pf_alloc_valid_next = 1'b0;
    else pf_alloc_valid_next = pf_alloc_valid_reg;
  end

  // The ready's view of the second stage leaves the fill out
  always @* begin
    if (rst) pf_alloc_valid_guess = 1'b0;
    else if (pf_alloc_free) pf_alloc_valid_guess = pf_check_keep;
    else pf_alloc_valid_guess = pf_alloc_valid_reg;
  end

  always @(posedge clk) begin
    pf_check_valid_reg <= pf_check_valid_next;
    pf_alloc_valid_reg <= pf_alloc_valid_next;
    pf_ready_reg <= !pf_check_valid_next || !pf_alloc_valid_guess ||
        (pf_room_soon && !dm_owed_soon && !pf_set_busy_soon);
  end

  always @(posedge clk) begin
    if (pf_fire) pf_check_pa_reg <= pf_req_pa;
  end


  always @(posedge clk) begin
    if (pf_check_keep) pf_alloc_pa_reg <= pf_check_pa_reg;
  end

  // Probe and fence.i
  assign probe_ready  = !rst;
  assign probe_fire   = probe_valid && probe_ready;
  assign fencei_ready = !rst;
  assign fencei_fire  = fencei_valid && fencei_ready;

  // A lookup in the probe cycle reads its data in the next cycle and a
  // replay one cycle after that, so the acknowledgement comes two cycles on.
  // The stages hold while rst is high, so an acknowledgement owed when reset
  // rises is given once it falls, because the L2 keeps its state over our
  // reset. Only a reset longer than OWED_RESET cycles clears them, which is
  // how the power-up reset gives them a known value.
  localparam OWED_RESET = 8;
  reg [OWED_RESET-1:0] reset_history_reg;
  wire reset_long = &reset_history_reg;

  always @(posedge clk) begin
    reset_history_reg <= {reset_history_reg[OWED_RESET-2:0], rst};
  end

  always @(posedge clk) begin
    if (!rst) begin
      ack1_reg <= probe_fire;
      ack2_reg <= ack1_reg;
    end else if (reset_long) begin
      ack1_reg <= 1'b0;
      ack2_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      ack1_pa_reg <= probe_pa;
      ack2_pa_reg <= ack1_pa_reg;
    end
  end

  assign probe_ack = ack2_reg && !rst;
  assign probe_seen_valid = ack2_reg && !rst;
  assign probe_seen_pa = ack2_pa_reg;

  // Arrays
  br_icache_tags u_tags (
      .clk           (clk),
      .rst           (rst),
      .dm_set0       (f1_set0),
      .dm_set1       (f1_set1),
      .dm_tag        (dl_ppn),
      .dm_hit0       (look_hitv0),
      .dm_hit1       (look_hitv1),
      .dm_alt_tag    (kept_ppn),
      .dm_alt_hit0   (kept_hitv0),
      .dm_alt_hit1   (kept_hitv1),
      .pf_set        (pf_check_pa_reg[`BR_IC_SET_W-1:0]),
      .pf_tag        (pf_check_pa_reg[`BR_LADDR_W-1:`BR_IC_SET_W]),
      .pf_present    (pf_present),
      .probe_valid   (probe_fire),
      .probe_set     (probe_pa[`BR_IC_SET_W-1:0]),
      .probe_tag     (probe_pa[`BR_LADDR_W-1:`BR_IC_SET_W]),
      .fence_valid   (fencei_fire),
      .victim_set    (victim_set),
      .victim_valid  (victim_valid),
      .stage_valid   (fill_req),
      .fill_valid    (fill_go),
      .fill_set_valid(fill_set_valid),
      .fill_set      (fill_set),
      .fill_way      (fill_way),
      .fill_tag      (fill_array_line[`BR_LADDR_W-1:`BR_IC_SET_W])
  );

  // Both tables learn a fill while it is staged, from registers, so a lookup
  // of that set in the meantime may replay once. The victim is chosen in the
  // MSHR file's victim stage, a cycle after the line's first beat.
  br_icache_repl u_repl (
      .clk         (clk),
      .rst         (rst),
      .pred_set0   (f1_set0),
      .pred_set1   (f1_set1),
      .pred_way0   (pred_way0),
      .pred_way1   (pred_way1),
      .hit0_valid  (f2_valid_reg && f2_all_ok && !f2_err_reg[0]),
      .hit0_set    (req_set0),
      .hit0_way    (f2_way0_reg),
      .hit1_valid  (f2_valid_reg && f2_all_ok && req_two_reg && !f2_err_reg[1]),
      .hit1_set    (req_set1),
      .hit1_way    (f2_way1_reg),
      .victim_set  (victim_set),
      .victim_valid(victim_valid),
      .victim_mask (victim_mask),
      .victim_way  (victim_way),
      .fill_valid  (fill_req),
      .fill_set    (fill_set),
      .fill_way    (fill_way)
  );

  br_icache_data u_data (
      .clk       (clk),
      .rd_valid  (rd_valid),
      .rd_two    (rd_two),
      .rd_half0  (rd_half0),
      .rd_set0   (rd_set0),
      .rd_way0   (rd_way0),
      .rd_set1   (rd_set1),
      .rd_way1   (rd_way1),
      .rd_keep0  (rd_keep0),
      .rd_keep1  (rd_keep1),
      .rd_data0  (rd_data0),
      .rd_data1  (rd_data1),
      .fill_valid(fill_go),
      .fill_set  (fill_set),
      .fill_way  (fill_way),
      .fill_data (fill_data)
  );

  br_icache_mshr #(
      .MSHRS      (MSHRS),
      .RESET_QUIET(RESET_QUIET)
  ) u_mshr (
      .clk             (clk),
      .rst             (rst),
      .dm0_valid       (dm0_valid),
      .dm0_line        (req_line0),
      .dm0_half        (req_half0),
      .dm1_valid       (dm1_valid),
      .dm1_line        (req_line1),
      .dm1_half        (1'b0),
      .dm_no_room      (dm_no_room),
      .dm_no_room_soon (dm_no_room_soon),
      .pf_valid        (pf_alloc_go),
      .pf_line         (pf_alloc_pa_reg),
      .pf_room         (pf_room),
      .pf_room_soon    (pf_room_soon),
      .pf_advance      (pf_check_keep),
      .pf_next_set     (pf_check_pa_reg[`BR_IC_SET_W-1:0]),
      .pf_set_busy     (pf_set_busy),
      .pf_set_busy_soon(pf_set_busy_soon),
      .probe_valid     (probe_fire),
      .probe_line      (probe_pa),
      .fence_valid     (fencei_fire),
      .victim_set      (victim_set),
      .victim_mask     (victim_mask),
      .victim_way      (victim_way),
      .fill_pending    (fill_pending),
      .fill_req        (fill_req),
      .fill_poisoned   (fill_poisoned),
      .fill_way        (fill_way),
      .fill_line       (fill_line),
      .fill_array_line (fill_array_line),
      .fill_data       (fill_data),
      .fill_ack        (fill_go),
      .release_valid   (release_valid),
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

endmodule
