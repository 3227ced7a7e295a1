// TAGE-SC-L arrays: the bimodal base in two banks of 128 x 64, two tagged
// tables of one 256 x 64 macro and four of two, banked on the top row bit.
// The base is read for P0 and the tagged tables for P1. Training takes every
// tagged port and one base bank at once for a row read or a row write.
// After reset every row is written with zero for 256 cycles.
`include "br_defs.vh"

module br_tage_tables (
    input wire clk,
    input wire rst,

    output wire sweep_busy,
    output wire sweep_ahead,

    // Bimodal read for the P0 block
    input  wire                          p0_read,
    input  wire [`BR_TAGE_BIM_ROW_W-1:0] p0_row,
    output wire [    `BR_TAGE_RAM_W-1:0] bim_rdata,

    // Tagged read for the P1 block
    input  wire                                      p1_read,
    input  wire [`BR_TAGE_TABLES*`BR_TAGE_ROW_W-1:0] p1_rows,
    output wire [`BR_TAGE_TABLES*`BR_TAGE_RAM_W-1:0] tag_rdata,

    // Training access
    input  wire                                      tr_grant,
    input  wire                                      tr_write,
    input  wire                                      tr_bim_access,
    input  wire                                      tr_bim_write,
    output wire [                `BR_TAGE_RAM_W-1:0] tr_bim_rdata,
    input  wire [            `BR_TAGE_BIM_ROW_W-1:0] tr_bim_row,
    input  wire [`BR_TAGE_TABLES*`BR_TAGE_ROW_W-1:0] tr_rows,
    input  wire [                `BR_TAGE_RAM_W-1:0] tr_bim_wdata,
    input  wire [`BR_TAGE_TABLES*`BR_TAGE_RAM_W-1:0] tr_wdata
);

  localparam TABLES = `BR_TAGE_TABLES;
  localparam SMALL = `BR_TAGE_SMALL_TABLES;
  localparam ROW_W = `BR_TAGE_ROW_W;
  localparam BIM_ROW_W = `BR_TAGE_BIM_ROW_W;
  localparam RAM_W = `BR_TAGE_RAM_W;
  localparam MACRO_ROW_W = 8;
  localparam MACRO_ROWS = 1 << MACRO_ROW_W;
  localparam [MACRO_ROW_W-1:0] LAST_ROW = MACRO_ROWS - 1;

  // Reset sweep
  reg sweep_busy_reg;
  reg [MACRO_ROW_W-1:0] sweep_row_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_busy_reg <= 1'b1;
      sweep_row_reg  <= {MACRO_ROW_W{1'b0}};
    end else if (sweep_busy_reg) begin
      sweep_row_reg <= sweep_row_reg + 1'b1;
      if (sweep_row_reg == LAST_ROW) sweep_busy_reg <= 1'b0;
    end
  end

  assign sweep_busy  = sweep_busy_reg;

  // The sweep still runs two cycles from now
  assign sweep_ahead = sweep_busy_reg && (sweep_row_reg < LAST_ROW - 1'b1);

  // Bimodal base, banked on row bit 0. Training never takes the bank that
  // P0 reads in the same cycle, so each bank output stays with its reader
  // until that reader has used it.
  localparam BANK_ROW_W = BIM_ROW_W - 1;

  reg p0_bank_reg;
  reg tr_bank_reg;
  wire [RAM_W-1:0] bank_rdata[0:1];

  always @(posedge clk) begin
    if (p0_read) p0_bank_reg <= p0_row[0];
    if (tr_bim_access) tr_bank_reg <= tr_bim_row[0];
  end

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bim
      wire tr_here = tr_bim_access && (tr_bim_row[0] == b);
      wire p0_here = p0_read && (p0_row[0] == b);
      wire bank_ce = sweep_busy_reg || tr_here || p0_here;
      wire bank_we = sweep_busy_reg || (tr_here && tr_bim_write);
      wire [BANK_ROW_W-1:0] bank_addr = sweep_busy_reg ? sweep_row_reg[BANK_ROW_W-1:0] :
          (tr_here ? tr_bim_row[BIM_ROW_W-1:1] : p0_row[BIM_ROW_W-1:1]);
      wire [RAM_W-1:0] bank_wdata = sweep_busy_reg ? {RAM_W{1'b0}} : tr_bim_wdata;

      br_ram_1p #(
          .DEPTH (MACRO_ROWS / 2),
          .WIDTH (RAM_W),
          .ADDR_W(BANK_ROW_W)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_ce),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  assign bim_rdata = bank_rdata[p0_bank_reg];
  assign tr_bim_rdata = bank_rdata[tr_bank_reg];

  // Tagged tables
  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_table
      wire table_ce = sweep_busy_reg || tr_grant || p1_read;
      wire table_we = sweep_busy_reg || (tr_grant && tr_write);
      wire [ROW_W-1:0] table_row = tr_grant ? tr_rows[t*ROW_W+:ROW_W] : p1_rows[t*ROW_W+:ROW_W];
      wire [MACRO_ROW_W-1:0] macro_addr = sweep_busy_reg ? sweep_row_reg :
          table_row[MACRO_ROW_W-1:0];
      wire [RAM_W-1:0] table_wdata = sweep_busy_reg ? {RAM_W{1'b0}} : tr_wdata[t*RAM_W+:RAM_W];

      if (t < SMALL) begin : g_small
        // The top row bit only matters to the two-macro tables
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_top = table_row[ROW_W-1];
        /* verilator lint_on UNUSEDSIGNAL */

        br_ram_1p #(
            .DEPTH (MACRO_ROWS),
            .WIDTH (RAM_W),
            .ADDR_W(MACRO_ROW_W)
        ) u_ram (
            .clk  (clk),
            .ce   (table_ce),
            .we   (table_we),
            .addr (macro_addr),
            .wdata(table_wdata),
            .rdata(tag_rdata[t*RAM_W+:RAM_W])
        );
      end else begin : g_large
        reg top_reg;
        wire [RAM_W-1:0] half_rdata[0:1];

        always @(posedge clk) begin
          if (table_ce && !sweep_busy_reg) top_reg <= table_row[ROW_W-1];
        end

        for (b = 0; b < 2; b = b + 1) begin : g_half
          wire half_ce = sweep_busy_reg || (table_ce && (table_row[ROW_W-1] == b));

          br_ram_1p #(
              .DEPTH (MACRO_ROWS),
              .WIDTH (RAM_W),
              .ADDR_W(MACRO_ROW_W)
          ) u_ram (
              .clk  (clk),
              .ce   (half_ce),
              .we   (table_we),
              .addr (macro_addr),
              .wdata(table_wdata),
              .rdata(half_rdata[b])
          );
        end

        assign tag_rdata[t*RAM_W+:RAM_W] = half_rdata[top_reg];
      end
    end
  endgenerate

endmodule
