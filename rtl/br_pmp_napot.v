// NAPOT masks of the PMP entries, in whole pages
`include "br_defs.vh"

module br_pmp_napot #(
    parameter PMP_ADDR_W = 42
) (
    // pmpaddr bits 8:0 read as ones, and the top bit never ends a mask
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `BR_PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`BR_PMP_ENTRIES*(PMP_ADDR_W-10)-1:0] napot_mask
);

  // pmpaddr counts 4-byte words, so a page is 2^10 of them
  localparam PAGE_WORD_W = 10;
  localparam PAGE_NUM_W = PMP_ADDR_W - PAGE_WORD_W;

  // Bit k is set when bits k down to 0 are all set. Built as a prefix tree,
  // because an incrementer here was the longest path.
  function [PAGE_NUM_W-1:0] prefix_and;
    input [PAGE_NUM_W-1:0] value;
    reg [PAGE_NUM_W-1:0] prefix;
    integer step;
    begin
      prefix = value;
      for (step = 1; step < PAGE_NUM_W; step = step * 2) begin
        prefix = prefix & ((prefix << step) | ~({PAGE_NUM_W{1'b1}} << step));
      end
      prefix_and = prefix;
    end
  endfunction

  // Bit 9 of pmpaddr keeps its value and the eight below read as ones, so
  // the smallest region is one page
  genvar i;
  generate
    for (i = 0; i < `BR_PMP_ENTRIES; i = i + 1) begin : g_entry
      assign napot_mask[i*PAGE_NUM_W+:PAGE_NUM_W] = prefix_and(pmp_addr[i*PMP_ADDR_W+PAGE_WORD_W-1+:PAGE_NUM_W]);
    end
  endgenerate

endmodule
