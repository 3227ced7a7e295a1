`include "br_defs.vh"

// Instruction cache data in four 256x256 macros. Macro {way[2], half} row
// {set, way[1:0]} holds one 32-byte half, so a fill writes both halves of a
// line into two macros at once and the two windows of a demand read, which
// are always of opposite halves, come from two different macros.
module br_icache_data (
    input wire clk,

    // Demand read, data out in the next cycle
    input wire                    rd_valid,
    input wire                    rd_two,
    input wire                    rd_half0,
    input wire [`BR_IC_SET_W-1:0] rd_set0,
    input wire [`BR_IC_WAY_W-1:0] rd_way0,
    input wire [`BR_IC_SET_W-1:0] rd_set1,
    input wire [`BR_IC_WAY_W-1:0] rd_way1,
    input wire                    rd_keep0,
    input wire                    rd_keep1,

    output reg [`BR_WIN_W-1:0] rd_data0,
    output reg [`BR_WIN_W-1:0] rd_data1,

    // Line write
    input wire                    fill_valid,
    input wire [`BR_IC_SET_W-1:0] fill_set,
    input wire [`BR_IC_WAY_W-1:0] fill_way,
    input wire [  `BR_LINE_W-1:0] fill_data
);

  localparam MACROS = 4;
  localparam MACRO_W = 2;
  localparam ROW_W = 8;
  localparam ROWS = 256;

  wire [MACRO_W-1:0] read_macro0;
  wire [MACRO_W-1:0] read_macro1;
  reg [MACROS-1:0] out_sel0_reg;
  reg [MACROS-1:0] out_sel1_reg;
  wire [`BR_WIN_W-1:0] macro_rdata[0:MACROS-1];

  assign read_macro0 = {rd_way0[2], rd_half0};
  assign read_macro1 = {rd_way1[2], ~rd_half0};

  genvar macro;
  generate
    for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_macro
      localparam HALF = ((macro & 1) != 0);
      localparam WAY_HIGH = ((macro & 2) != 0);
      reg ce;
      reg we;
      reg [ROW_W-1:0] addr;
      wire [`BR_WIN_W-1:0] wdata;

      assign wdata = HALF ? fill_data[`BR_LINE_W-1:`BR_WIN_W] : fill_data[`BR_WIN_W-1:0];

      // Port select, the fill first. The read address does not wait for the
      // read's valid bit, which comes late from the demand port.
      always @* begin
        ce   = 1'b0;
        we   = 1'b0;
        addr = (read_macro0 == macro) ? {rd_set0, rd_way0[1:0]} : {rd_set1, rd_way1[1:0]};
        if (fill_valid && (fill_way[2] == WAY_HIGH)) begin
          ce   = 1'b1;
          we   = 1'b1;
          addr = {fill_set, fill_way[1:0]};
        end else if (rd_valid && (read_macro0 == macro)) begin
          ce = 1'b1;
        end else if (rd_valid && rd_two && (read_macro1 == macro)) begin
          ce = 1'b1;
        end
      end

      br_ram_1p #(
          .DEPTH (ROWS),
          .WIDTH (`BR_WIN_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(macro_rdata[macro])
      );
    end
  endgenerate

  // Output steering follows the read. The selects are one-hot and already
  // hold the keep bits, so a window leaves the macros through one AND-OR.
  // They load in every cycle, because only the cycle after a read is used.
  integer m;
  integer n;
  always @(posedge clk) begin
    for (m = 0; m < MACROS; m = m + 1) begin
      out_sel0_reg[m] <= rd_keep0 && (read_macro0 == m[MACRO_W-1:0]);
      out_sel1_reg[m] <= rd_keep1 && (read_macro1 == m[MACRO_W-1:0]);
    end
  end

  always @* begin
    rd_data0 = {`BR_WIN_W{1'b0}};
    rd_data1 = {`BR_WIN_W{1'b0}};
    for (n = 0; n < MACROS; n = n + 1) begin
      rd_data0 = rd_data0 | ({`BR_WIN_W{out_sel0_reg[n]}} & macro_rdata[n]);
      rd_data1 = rd_data1 | ({`BR_WIN_W{out_sel1_reg[n]}} & macro_rdata[n]);
    end
  end

endmodule
