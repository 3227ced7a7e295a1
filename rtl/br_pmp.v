// PMP check of an instruction fetch over an aligned region of pages: one 4 KiB
// page for a lookup, or a whole superpage when the ITLB fills an entry. The
// lookup port carries only the page number, so the page is the access: an
// entry that covers part of it decides it and fails it, which is exact for
// page-aligned regions and conservative for smaller ones.
`include "br_defs.vh"

module br_pmp #(
    parameter PMP_CFG_W  = 8,
    parameter PMP_ADDR_W = 42
) (
    input  wire [                `BR_PRIV_W-1:0] priv,
    input  wire [                 `BR_PPN_W-1:0] ppn,
    input  wire [                 `BR_PPN_W-1:0] ppn_mask,
    input  wire [ `BR_PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg,
    input  wire [`BR_PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr,
    output wire                                  fault,
    output wire                                  partial
);

  // pmpcfg fields
  localparam CFG_X = 2;
  localparam CFG_A_LO = 3;
  localparam CFG_A_W = 2;
  localparam CFG_L = 7;
  localparam [CFG_A_W-1:0] MODE_TOR = 2'd1;
  localparam [CFG_A_W-1:0] MODE_NA4 = 2'd2;
  localparam [CFG_A_W-1:0] MODE_NAPOT = 2'd3;

  // pmpaddr counts 4-byte words, so a page is 2^10 of them
  localparam PAGE_WORD_W = 10;
  localparam PAGE_NUM_W = PMP_ADDR_W - PAGE_WORD_W;

  // Bit k is set when every address bit below k is set. Built as a prefix
  // tree, because an incrementer here was the longest path of the check.
  function [PMP_ADDR_W-1:0] trailing_ones_mask;
    input [PMP_ADDR_W-2:0] value;
    reg [PMP_ADDR_W-1:0] prefix;
    integer step;
    begin
      prefix = {value, 1'b1};
      for (step = 1; step < PMP_ADDR_W; step = step * 2) begin
        prefix = prefix & ((prefix << step) | ~({PMP_ADDR_W{1'b1}} << step));
      end
      trailing_ones_mask = prefix;
    end
  endfunction

  // First and last page of the region
  wire [`BR_PPN_W-1:0] first_page = ppn & ~ppn_mask;
  wire [`BR_PPN_W-1:0] last_page = ppn | ppn_mask;

  wire [`BR_PMP_ENTRIES-1:0] first_below;
  wire [`BR_PMP_ENTRIES-1:0] first_equal;
  wire [`BR_PMP_ENTRIES-1:0] last_below;
  wire [`BR_PMP_ENTRIES-1:0] word_offset_zero;
  wire [`BR_PMP_ENTRIES-1:0] match_any;
  wire [`BR_PMP_ENTRIES-1:0] match_all;
  wire [`BR_PMP_ENTRIES-1:0] entry_allow;

  genvar i;
  generate
    for (i = 0; i < `BR_PMP_ENTRIES; i = i + 1) begin : g_entry
      wire [ PMP_CFG_W-1:0] cfg;
      wire [PMP_ADDR_W-1:0] addr;
      wire [PAGE_NUM_W-1:0] addr_page;
      wire [   CFG_A_W-1:0] mode;
      wire [PMP_ADDR_W-1:0] napot_mask;
      wire [PAGE_NUM_W-1:0] napot_page_mask;
      wire                  napot_any;
      wire                  napot_all;
      wire                  na4_any;
      wire                  tor_any;
      wire                  tor_all;

      assign cfg = pmp_cfg[i*PMP_CFG_W+:PMP_CFG_W];
      assign addr = pmp_addr[i*PMP_ADDR_W+:PMP_ADDR_W];
      assign addr_page = addr[PMP_ADDR_W-1:PAGE_WORD_W];
      assign mode = cfg[CFG_A_LO+:CFG_A_W];

      // Region against this entry's address
      assign first_below[i] = first_page < addr_page;
      assign first_equal[i] = first_page == addr_page;
      assign last_below[i] = last_page < addr_page;
      assign word_offset_zero[i] = addr[PAGE_WORD_W-1:0] == {PAGE_WORD_W{1'b0}};

      // NAPOT: trailing ones plus the first zero are the size mask. Two
      // aligned power-of-two blocks overlap when they agree above both masks.
      assign napot_mask = trailing_ones_mask(addr[PMP_ADDR_W-2:0]);
      assign napot_page_mask = napot_mask[PMP_ADDR_W-1:PAGE_WORD_W];
      assign napot_any = ((ppn ^ addr_page) & ~(napot_page_mask | ppn_mask)) == {PAGE_NUM_W{1'b0}};
      assign napot_all = napot_any && napot_mask[PAGE_WORD_W-1] && ((ppn_mask & ~napot_page_mask) == {PAGE_NUM_W{1'b0}});

      // NA4 never covers a whole page
      assign na4_any = ((ppn ^ addr_page) & ~ppn_mask) == {PAGE_NUM_W{1'b0}};

      // TOR: [pmpaddr(i-1), pmpaddr(i)) against the region
      if (i == 0) begin : g_tor_first
        assign tor_any = (addr != {PMP_ADDR_W{1'b0}}) && (first_below[i] || (first_equal[i] && !word_offset_zero[i]));
        assign tor_all = last_below[i];
      end else begin : g_tor_rest
        wire [PMP_ADDR_W-1:0] addr_low;
        wire                  range_open;
        assign addr_low = pmp_addr[(i-1)*PMP_ADDR_W+:PMP_ADDR_W];
        assign range_open = addr_low < addr;
        assign tor_any = range_open && !last_below[i-1] && (first_below[i] || (first_equal[i] && !word_offset_zero[i]));
        assign tor_all = !first_below[i-1] && (!first_equal[i-1] || word_offset_zero[i-1]) && last_below[i];
      end

      assign match_any[i] = (mode == MODE_TOR) ? tor_any :
                            (mode == MODE_NA4) ? na4_any :
                            (mode == MODE_NAPOT) ? napot_any : 1'b0;
      assign match_all[i] = (mode == MODE_TOR) ? tor_all : (mode == MODE_NAPOT) ? napot_all : 1'b0;

      // Unlocked entries let M-mode through
      assign entry_allow[i] = match_all[i] && (cfg[CFG_X] || (priv == `BR_PRIV_M && !cfg[CFG_L]));
    end
  endgenerate

  // Lowest-numbered match decides
  reg [`BR_PMP_ENTRIES-1:0] lower_match;
  integer k;
  always @(*) begin
    lower_match[0] = 1'b0;
    for (k = 1; k < `BR_PMP_ENTRIES; k = k + 1) begin
      lower_match[k] = lower_match[k-1] | match_any[k-1];
    end
  end

  wire [`BR_PMP_ENTRIES-1:0] winner = match_any & ~lower_match;
  wire                       no_match = ~|match_any;
  wire                       allow = |(winner & entry_allow) || (no_match && priv == `BR_PRIV_M);

  assign fault   = !allow;
  assign partial = |(winner & ~match_all);

endmodule
