// Main BTB arrays: 4 ways by 4 banks of 256-row macros, one entry per row.
// A lookup reads the four ways of one bank and returns them the next cycle.
// After reset every row is written with zero for 256 cycles (sweep_busy),
// and lookups and writes are ignored until the sweep ends.
`include "br_defs.vh"

module br_btb #(
    parameter WAYS    = 4,
    parameter WAY_W   = 2,
    parameter BANKS   = 4,
    parameter BANK_W  = 2,
    parameter ROW_W   = 8,
    parameter SET_W   = 10,
    parameter ENTRY_W = 64
) (
    input wire clk,
    input wire rst,

    output wire sweep_busy,
    output wire sweep_ends,

    // Lookup
    input  wire                    rd_en,
    input  wire [       SET_W-1:0] rd_set,
    output wire [WAYS*ENTRY_W-1:0] rd_data,

    // Entry write
    input wire               wr_en,
    input wire [  WAY_W-1:0] wr_way,
    input wire [  SET_W-1:0] wr_set,
    input wire [ENTRY_W-1:0] wr_data
);

  localparam ROWS = 1 << ROW_W;
  localparam [ROW_W-1:0] LAST_ROW = ROWS - 1;

  // Set index split: low bits pick the bank, the rest the row
  wire [BANK_W-1:0] rd_bank = rd_set[BANK_W-1:0];
  wire [ ROW_W-1:0] rd_row = rd_set[SET_W-1:BANK_W];
  wire [BANK_W-1:0] wr_bank = wr_set[BANK_W-1:0];
  wire [ ROW_W-1:0] wr_row = wr_set[SET_W-1:BANK_W];

  // Reset sweep
  reg               sweep_busy_reg;
  reg               sweep_busy_next;
  reg  [ ROW_W-1:0] sweep_row_reg;
  reg  [ ROW_W-1:0] sweep_row_next;

  always @(*) begin
    sweep_busy_next = sweep_busy_reg;
    sweep_row_next  = sweep_row_reg;
    if (sweep_busy_reg) begin
      sweep_row_next = sweep_row_reg + 1'b1;
      if (sweep_row_reg == LAST_ROW) sweep_busy_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sweep_busy_reg <= 1'b1;
      sweep_row_reg  <= {ROW_W{1'b0}};
    end else begin
      sweep_busy_reg <= sweep_busy_next;
      sweep_row_reg  <= sweep_row_next;
    end
  end

  assign sweep_busy = sweep_busy_reg;
  assign sweep_ends = sweep_busy_reg && !sweep_busy_next;

  // Bank of the last lookup selects the read data. It is kept one-hot, a
  // copy per way, because the select fans out to every read data bit and
  // the P1 compare waits on it.
  reg [BANKS-1:0] rd_bank_sel_reg[0:WAYS-1];
  integer copy;

  always @(posedge clk) begin
    if (rd_en && !sweep_busy_reg) begin
      for (copy = 0; copy < WAYS; copy = copy + 1)
      rd_bank_sel_reg[copy] <= {{(BANKS - 1) {1'b0}}, 1'b1} << rd_bank;
    end
  end

  // Macros
  genvar way;
  genvar bank;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [ENTRY_W-1:0] bank_rdata[0:BANKS-1];

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire write_hit = wr_en && (wr_way == way) && (wr_bank == bank);
        wire read_hit = rd_en && (rd_bank == bank);
        wire macro_ce = sweep_busy_reg || write_hit || read_hit;
        wire macro_we = sweep_busy_reg || write_hit;
        wire [ROW_W-1:0] macro_addr = sweep_busy_reg ? sweep_row_reg : (write_hit ? wr_row : rd_row);
        wire [ENTRY_W-1:0] macro_wdata = sweep_busy_reg ? {ENTRY_W{1'b0}} : wr_data;

        br_ram_1p #(
            .DEPTH (ROWS),
            .WIDTH (ENTRY_W),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk  (clk),
            .ce   (macro_ce),
            .we   (macro_we),
            .addr (macro_addr),
            .wdata(macro_wdata),
            .rdata(bank_rdata[bank])
        );
      end

      reg [ENTRY_W-1:0] way_rdata;
      integer pick;

      always @(*) begin
        way_rdata = {ENTRY_W{1'b0}};
        for (pick = 0; pick < BANKS; pick = pick + 1)
        way_rdata = way_rdata | (bank_rdata[pick] & {ENTRY_W{rd_bank_sel_reg[way][pick]}});
      end

      assign rd_data[way*ENTRY_W+:ENTRY_W] = way_rdata;
    end
  endgenerate

endmodule
