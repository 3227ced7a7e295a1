// PMP check of an instruction fetch over an aligned region of pages: one 4 KiB
// page for a lookup, or a whole superpage when the ITLB fills an entry. The
// PMP grain is 4 KiB (G = 10), so every region is a whole number of pages and
// the page check is exact. An entry that covers only part of a superpage
// reports it as partial, and the ITLB then keeps 4 KiB entries for it.
`include "br_defs.vh"

module br_pmp #(
    parameter PMP_CFG_W  = 8,
    parameter PMP_ADDR_W = 42
) (
    input  wire [                     `BR_PRIV_W-1:0] priv,
    input  wire [                      `BR_PPN_W-1:0] ppn,
    input  wire [                      `BR_PPN_W-1:0] ppn_mask,
    input  wire [      `BR_PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg,
    // Bits below the 4 KiB grain only shape the NAPOT masks
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `BR_PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    // From br_pmp_napot, possibly registered
    input  wire [`BR_PMP_ENTRIES*(PMP_ADDR_W-10)-1:0] napot_mask,
    output wire                                       fault,
    output wire                                       partial
);

  // pmpcfg fields
  localparam CFG_X = 2;
  localparam CFG_A_LO = 3;
  localparam CFG_A_W = 2;
  localparam CFG_L = 7;
  localparam [CFG_A_W-1:0] MODE_TOR = 2'd1;
  localparam MODE_NAPOT_BIT = 1;

  // pmpaddr counts 4-byte words, so a page is 2^10 of them
  localparam PAGE_WORD_W = 10;
  localparam PAGE_NUM_W = PMP_ADDR_W - PAGE_WORD_W;

  // First and last page of the region
  wire [`BR_PPN_W-1:0] first_page = ppn & ~ppn_mask;
  wire [`BR_PPN_W-1:0] last_page = ppn | ppn_mask;

  wire [`BR_PMP_ENTRIES-1:0] first_below;
  wire [`BR_PMP_ENTRIES-1:0] last_below;
  wire [`BR_PMP_ENTRIES-1:0] match_any;
  wire [`BR_PMP_ENTRIES-1:0] match_all;
  wire [`BR_PMP_ENTRIES-1:0] entry_allow;

  genvar i;
  generate
    for (i = 0; i < `BR_PMP_ENTRIES; i = i + 1) begin : g_entry
      wire [ PMP_CFG_W-1:0] cfg;
      wire [PAGE_NUM_W-1:0] addr_page;
      wire [   CFG_A_W-1:0] mode;
      wire                  napot;
      wire [PAGE_NUM_W-1:0] entry_mask;
      wire                  napot_any;
      wire                  napot_all;
      wire                  tor_any;
      wire                  tor_all;

      assign cfg = pmp_cfg[i*PMP_CFG_W+:PMP_CFG_W];
      assign mode = cfg[CFG_A_LO+:CFG_A_W];
      assign napot = mode[MODE_NAPOT_BIT];

      // Only pmpaddr bits above the grain take part in a match
      assign addr_page = pmp_addr[i*PMP_ADDR_W+PAGE_WORD_W+:PAGE_NUM_W];

      assign first_below[i] = first_page < addr_page;
      assign last_below[i] = last_page < addr_page;

      // NAPOT: two aligned power-of-two blocks overlap when they agree above
      // both masks
      assign entry_mask = napot_mask[i*PAGE_NUM_W+:PAGE_NUM_W];
      assign napot_any = ((ppn ^ addr_page) & ~(entry_mask | ppn_mask)) == {PAGE_NUM_W{1'b0}};
      assign napot_all = napot_any && ((ppn_mask & ~entry_mask) == {PAGE_NUM_W{1'b0}});

      // TOR: [pmpaddr(i-1), pmpaddr(i)) in whole pages
      if (i == 0) begin : g_tor_first
        assign tor_any = first_below[i];
        assign tor_all = last_below[i];
      end else begin : g_tor_rest
        wire [PAGE_NUM_W-1:0] low_page;
        wire                  range_open;
        assign low_page = pmp_addr[(i-1)*PMP_ADDR_W+PAGE_WORD_W+:PAGE_NUM_W];
        assign range_open = low_page < addr_page;
        assign tor_any = range_open && !last_below[i-1] && first_below[i];
        assign tor_all = !first_below[i-1] && last_below[i];
      end

      assign match_any[i]   = napot ? napot_any : (mode == MODE_TOR) ? tor_any : 1'b0;
      assign match_all[i]   = napot ? napot_all : (mode == MODE_TOR) ? tor_all : 1'b0;

      // Unlocked entries let M-mode through
      assign entry_allow[i] = match_all[i] && (cfg[CFG_X] || (priv == `BR_PRIV_M && !cfg[CFG_L]));
    end
  endgenerate

  // Lowest-numbered match decides. The choice is made by a tree of pairwise
  // picks rather than a chain over all entries, to keep the ITLB fill check
  // within the clock. The entry count must be a power of two.
  reg [`BR_PMP_ENTRIES-1:0] pick_any;
  reg [`BR_PMP_ENTRIES-1:0] pick_allow;
  reg [`BR_PMP_ENTRIES-1:0] pick_part;
  integer width;
  integer pair;

  always @(*) begin
    pick_any   = match_any;
    pick_allow = entry_allow;
    pick_part  = ~match_all;
    for (width = `BR_PMP_ENTRIES; width > 1; width = width / 2) begin
      for (pair = 0; pair < width / 2; pair = pair + 1) begin
        pick_allow[pair] = pick_any[2*pair] ? pick_allow[2*pair] : pick_allow[2*pair+1];
        pick_part[pair]  = pick_any[2*pair] ? pick_part[2*pair] : pick_part[2*pair+1];
        pick_any[pair]   = pick_any[2*pair] | pick_any[2*pair+1];
      end
    end
  end

  wire allow = pick_any[0] ? pick_allow[0] : (priv == `BR_PRIV_M);

  assign fault   = !allow;
  assign partial = pick_any[0] && pick_part[0];

endmodule
