// ITTAGE for indirect targets: four tagged tables of 256 entries, each split
// over two macros by the low row bit, indexed by the block start hashed with
// 2, 4, 8 and 16 symbols of path history. P0 reads all four, P2 matches the
// tags and picks the longest hit, and P3 overrides the fast target when a
// confident provider names another one. Commit trains from a record kept per
// FTQ entry, so a training write never reads the table first.
`include "br_defs.vh"

module br_ind_ittage #(
    parameter HIST_W = 64,
    parameter SYM_W = 4,
    parameter FTQ_DEPTH = `BR_FTQ_DEPTH
) (
    input wire clk,
    input wire rst,

    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,

    // P0 lookup
    input wire                p0_valid,
    input wire [`BR_VA_W-1:0] p0_pc,
    input wire [  HIST_W-1:0] hist,

    // Block leaving P1
    input wire                     p1_fire,
    input wire [`BR_FTQ_PTR_W-1:0] p1_ptr,
    input wire                     p1_br_valid,
    input wire [    `BR_BRT_W-1:0] p1_br_type,
    input wire                     p1_taken,
    input wire [     `BR_VA_W-1:0] p1_target,

    // Override at P3
    output wire                     ov_valid,
    output wire [`BR_FTQ_PTR_W-1:0] ov_ptr,
    output wire                     ov_taken,
    output wire [     `BR_VA_W-1:0] ov_target,

    // Training from commit
    input wire                     tr_valid,
    input wire [`BR_FTQ_PTR_W-1:0] tr_ptr,
    input wire [    `BR_BRT_W-1:0] tr_br_type,
    input wire                     tr_taken,
    input wire [     `BR_VA_W-1:0] tr_target,
    input wire                     tr_mispred
);

  `include "br_func.vh"

  // Geometry
  localparam TABLES = 4;
  localparam TABLE_W = 2;
  localparam ROW_IDX_W = 8;
  localparam BANKS = 2;
  localparam BANK_ROWS = 128;
  localparam BANK_ROW_W = 7;
  localparam TAG_W = 13;
  localparam CONF_W = 2;
  localparam TGT_W = `BR_VA_W - 1;
  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam [31:0] FTQ_DEPTH_WORD = FTQ_DEPTH;
  localparam [IDX_W-1:0] FTQ_SLOTS = FTQ_DEPTH_WORD[IDX_W-1:0];

  // Entry layout, one entry per macro row
  localparam ROW_W = 64;
  localparam ROW_VALID = 63;
  localparam ROW_TAG_HI = 62;
  localparam ROW_TAG_LO = 50;
  localparam ROW_CONF_HI = 49;
  localparam ROW_CONF_LO = 48;
  localparam ROW_USEFUL = 47;
  localparam ROW_TGT_HI = 46;
  localparam ROW_TGT_LO = 0;

  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};
  localparam [BANK_ROW_W-1:0] LAST_BANK_ROW = {BANK_ROW_W{1'b1}};
  localparam [TABLE_W-1:0] LAST_TABLE = {TABLE_W{1'b1}};

  // Failed allocations before one replaces a useful entry
  localparam FAIL_W = 2;

  // Cycles a training write waits for a free bank
  localparam WAIT_W = 2;
  localparam [WAIT_W-1:0] MAX_WAIT = {WAIT_W{1'b1}};

  // Training record per FTQ entry
  localparam RECORD_W = 1 + TABLE_W + ROW_IDX_W + TAG_W + CONF_W + 1 + TGT_W + 1 +
      1 + 1 + TABLE_W + ROW_IDX_W + TAG_W;

  // History bits each table hashes
  function integer hist_bits;
    input integer table_index;
    begin
      hist_bits = (2 << table_index) * SYM_W;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function [ROW_IDX_W-1:0] row_hash;
    input [`BR_VA_W-1:0] pc;
    input [HIST_W-1:0] path;
    input integer length;
    integer bit_index;
    begin
      row_hash = pc[ROW_IDX_W:1] ^ pc[2*ROW_IDX_W:ROW_IDX_W+1];
      for (bit_index = 0; bit_index < HIST_W; bit_index = bit_index + 1)
      if (bit_index < length)
        row_hash[(bit_index+bit_index/ROW_IDX_W)%ROW_IDX_W] =
            row_hash[(bit_index+bit_index/ROW_IDX_W)%ROW_IDX_W] ^ path[bit_index];
    end
  endfunction

  // The tag folds the history a second time, shifted by one, so that two
  // paths that meet in the row hash still differ in the tag.
  function [TAG_W-1:0] tag_hash;
    input [`BR_VA_W-1:0] pc;
    input [HIST_W-1:0] path;
    input integer length;
    integer bit_index;
    begin
      tag_hash = pc[TAG_W+9:10] ^ {pc[4:1], {(TAG_W - 4) {1'b0}}};
      for (bit_index = 0; bit_index < HIST_W; bit_index = bit_index + 1)
      if (bit_index < length) begin
        tag_hash[bit_index%TAG_W] = tag_hash[bit_index%TAG_W] ^ path[bit_index];
        tag_hash[(bit_index+1)%(TAG_W-1)] = tag_hash[(bit_index+1)%(TAG_W-1)] ^ path[bit_index];
      end
    end
  endfunction

  wire unused_ptr_bits = &{1'b0, tr_ptr[`BR_FTQ_PTR_W-1], tr_target[0], p1_target[0]};
  wire unused_taken = tr_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  function is_indirect;
    input [`BR_BRT_W-1:0] brtype;
    begin
      is_indirect = (brtype == `BR_BRT_JALR) || (brtype == `BR_BRT_ICALL);
    end
  endfunction

  // Reset sweep, both banks at once
  reg sweep_busy_reg;
  reg [BANK_ROW_W-1:0] sweep_row_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_busy_reg <= 1'b1;
      sweep_row_reg  <= {BANK_ROW_W{1'b0}};
    end else if (sweep_busy_reg) begin
      sweep_row_reg <= sweep_row_reg + 1'b1;
      if (sweep_row_reg == LAST_BANK_ROW) sweep_busy_reg <= 1'b0;
    end
  end

  // Training writes wait per table for a cycle in which P0 reads the other
  // bank. A write that has waited too long, or that the training of any taken
  // indirect jump may push out, takes the bank and the P0 read there is lost.
  // The push-out test is the training stage's valid alone, without the
  // provider and allocation choice, which are too slow for the macro address.
  wire train_coming;
  wire [TABLES-1:0] train_valid;
  wire [TABLES*ROW_IDX_W-1:0] train_row;
  wire [TABLES*ROW_W-1:0] train_data;

  // P0 lookup
  wire [TABLES*ROW_IDX_W-1:0] p0_row;
  wire [TABLES*TAG_W-1:0] p0_tag;
  wire [TABLES-1:0] p0_read;
  wire [TABLES*BANKS*ROW_W-1:0] bank_data;

  genvar table_index;
  genvar bank;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
      assign p0_row[table_index*ROW_IDX_W+:ROW_IDX_W] = row_hash(
          p0_pc, hist, hist_bits(table_index)
      );
      assign p0_tag[table_index*TAG_W+:TAG_W] = tag_hash(p0_pc, hist, hist_bits(table_index));

      wire [ROW_IDX_W-1:0] read_row = p0_row[table_index*ROW_IDX_W+:ROW_IDX_W];

      reg pending_valid_reg;
      reg [ROW_IDX_W-1:0] pending_row_reg;
      reg [ROW_W-1:0] pending_data_reg;
      reg [WAIT_W-1:0] pending_wait_reg;

      wire pending_urgent = train_coming || (pending_wait_reg == MAX_WAIT);
      wire pending_clash = p0_valid && (read_row[0] == pending_row_reg[0]);
      wire write_now = pending_valid_reg && !sweep_busy_reg && (!pending_clash || pending_urgent);

      assign p0_read[table_index] = p0_valid && !sweep_busy_reg && !(write_now && pending_clash);

      always @(posedge clk) begin
        if (rst) begin
          pending_valid_reg <= 1'b0;
          pending_wait_reg  <= {WAIT_W{1'b0}};
        end else if (train_valid[table_index]) begin
          pending_valid_reg <= 1'b1;
          pending_wait_reg  <= {WAIT_W{1'b0}};
        end else if (write_now) begin
          pending_valid_reg <= 1'b0;
          pending_wait_reg  <= {WAIT_W{1'b0}};
        end else if (pending_valid_reg) begin
          pending_wait_reg <= pending_wait_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (train_valid[table_index]) begin
          pending_row_reg  <= train_row[table_index*ROW_IDX_W+:ROW_IDX_W];
          pending_data_reg <= train_data[table_index*ROW_W+:ROW_W];
        end
      end

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire write_here = write_now && (pending_row_reg[0] == bank);
        wire read_here = p0_read[table_index] && (read_row[0] == bank);
        wire macro_ce = sweep_busy_reg || write_here || read_here;
        wire macro_we = sweep_busy_reg || write_here;
        reg [BANK_ROW_W-1:0] macro_addr;

        always @(*) begin
          if (sweep_busy_reg) macro_addr = sweep_row_reg;
          else if (write_here) macro_addr = pending_row_reg[ROW_IDX_W-1:1];
          else macro_addr = read_row[ROW_IDX_W-1:1];
        end

        br_ram_1p #(
            .DEPTH (BANK_ROWS),
            .WIDTH (ROW_W),
            .ADDR_W(BANK_ROW_W)
        ) u_ram (
            .clk  (clk),
            .ce   (macro_ce),
            .we   (macro_we),
            .addr (macro_addr),
            .wdata(sweep_busy_reg ? {ROW_W{1'b0}} : pending_data_reg),
            .rdata(bank_data[(table_index*BANKS+bank)*ROW_W+:ROW_W])
        );
      end
    end
  endgenerate

  // P1: the rows arrive in the block's first P1 cycle and are held there
  // until its P2 cycle, because no other block can leave P0 before it
  // leaves P1. Every P0 read loads the P1 registers, even one that the
  // re-steer or a squash kills. Nothing reads them then, because P1 stays
  // empty until the next read loads them again.
  reg p1_fresh_reg;
  reg [TABLES-1:0] p1_read_reg;
  reg [TABLES*ROW_IDX_W-1:0] p1_row_reg;
  reg [TABLES*TAG_W-1:0] p1_tag_reg;
  reg [TABLES*ROW_W-1:0] held_data_reg;

  wire p0_take = p0_valid;

  always @(posedge clk) begin
    if (rst) p1_fresh_reg <= 1'b0;
    else p1_fresh_reg <= p0_take;
  end

  // Read data of the bank each table read
  reg [TABLES*ROW_W-1:0] rd_data;
  integer pick;

  always @(*) begin
    for (pick = 0; pick < TABLES; pick = pick + 1) begin
      if (p1_row_reg[pick*ROW_IDX_W])
        rd_data[pick*ROW_W+:ROW_W] = bank_data[(pick*BANKS+1)*ROW_W+:ROW_W];
      else rd_data[pick*ROW_W+:ROW_W] = bank_data[pick*BANKS*ROW_W+:ROW_W];
    end
  end

  always @(posedge clk) begin
    if (p0_take) begin
      p1_read_reg <= p0_read;
      p1_row_reg  <= p0_row;
      p1_tag_reg  <= p0_tag;
    end
    if (p1_fresh_reg) held_data_reg <= rd_data;
  end

  // P2 stage registers
  reg p2_valid_reg;
  reg [`BR_FTQ_PTR_W-1:0] p2_ptr_reg;
  reg p2_indirect_reg;
  reg [TGT_W-1:0] p2_fast_reg;
  reg [TABLES-1:0] p2_read_reg;
  reg [TABLES*ROW_IDX_W-1:0] p2_row_reg;
  reg [TABLES*TAG_W-1:0] p2_tag_reg;

  wire p1_take = p1_fire && !sq_valid;

  always @(posedge clk) begin
    if (rst) p2_valid_reg <= 1'b0;
    else p2_valid_reg <= p1_take;
  end

  always @(posedge clk) begin
    if (p1_take) begin
      p2_ptr_reg      <= p1_ptr;
      p2_indirect_reg <= p1_br_valid && p1_taken && is_indirect(p1_br_type);
      p2_fast_reg     <= p1_target[`BR_VA_W-1:1];
      p2_read_reg     <= p1_read_reg;
      p2_row_reg      <= p1_row_reg;
      p2_tag_reg      <= p1_tag_reg;
    end
  end

  // P2: tag match, longest hit provides, first free longer table allocates
  reg [TABLES-1:0] hit;
  reg [TABLES-1:0] free;
  reg provider_valid;
  reg [TABLE_W-1:0] provider_table;
  reg [ROW_W-1:0] provider_entry;
  reg alloc_valid;
  reg alloc_forced;
  reg [TABLE_W-1:0] alloc_table;
  reg [ROW_W-1:0] table_entry;
  integer probe;

  always @(*) begin
    provider_valid = 1'b0;
    provider_table = {TABLE_W{1'b0}};
    provider_entry = {ROW_W{1'b0}};
    for (probe = 0; probe < TABLES; probe = probe + 1) begin
      table_entry = held_data_reg[probe*ROW_W+:ROW_W];
      hit[probe] = p2_read_reg[probe] && table_entry[ROW_VALID] &&
          (table_entry[ROW_TAG_HI:ROW_TAG_LO] == p2_tag_reg[probe*TAG_W+:TAG_W]);
      // A table whose read lost the port counts as not free
      free[probe] = p2_read_reg[probe] && !(table_entry[ROW_VALID] && table_entry[ROW_USEFUL]);
      if (hit[probe]) begin
        provider_valid = 1'b1;
        provider_table = probe[TABLE_W-1:0];
        provider_entry = table_entry;
      end
    end

    alloc_valid  = 1'b0;
    alloc_forced = 1'b0;
    alloc_table  = {TABLE_W{1'b0}};
    for (probe = TABLES - 1; probe >= 0; probe = probe - 1) begin
      if ((!provider_valid || (probe > provider_table)) && free[probe]) begin
        alloc_valid = 1'b1;
        alloc_table = probe[TABLE_W-1:0];
      end
    end
    if (!alloc_valid && !(provider_valid && (provider_table == LAST_TABLE))) begin
      alloc_valid  = 1'b1;
      alloc_forced = 1'b1;
      alloc_table  = provider_valid ? provider_table + 1'b1 : {TABLE_W{1'b0}};
    end
  end

  wire [TGT_W-1:0] provider_target = provider_entry[ROW_TGT_HI:ROW_TGT_LO];
  wire [CONF_W-1:0] provider_conf = provider_entry[ROW_CONF_HI:ROW_CONF_LO];
  wire provider_confident = provider_valid && (provider_conf != {CONF_W{1'b0}});
  wire fast_same = provider_target == p2_fast_reg;
  wire p2_override = p2_indirect_reg && provider_confident && !fast_same;

  // A squash at or before the P2 block cancels its override. The record is
  // written even for a block that the squash removes, to keep the squash bus
  // off the enables of the record flops. Such a block never commits, and the
  // next block to take its FTQ entry clears the record in P1.
  wire p2_cut = sq_valid && !br_ptr_older(p2_ptr_reg, sq_ptr);

  // P3: the override, from registers only
  reg p3_valid_reg;
  reg [`BR_FTQ_PTR_W-1:0] p3_ptr_reg;
  reg [TGT_W-1:0] p3_target_reg;

  always @(posedge clk) begin
    if (rst) p3_valid_reg <= 1'b0;
    else p3_valid_reg <= p2_valid_reg && p2_override && !p2_cut;
  end

  always @(posedge clk) begin
    p3_ptr_reg    <= p2_ptr_reg;
    p3_target_reg <= provider_target;
  end

  // No reset gate behind the flop, which would put the reset port on a path
  // into the FTQ. The FTQ ignores the request while it is in reset itself.
  assign ov_valid  = p3_valid_reg;
  assign ov_ptr    = p3_ptr_reg;
  assign ov_taken  = 1'b1;
  assign ov_target = {p3_target_reg, 1'b0};

  // Training record
  reg [RECORD_W-1:0] record_reg[0:FTQ_DEPTH-1];
  reg [FTQ_DEPTH-1:0] record_valid_reg;

  wire [IDX_W-1:0] p1_idx = p1_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] p2_idx = p2_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] tr_idx = tr_ptr[IDX_W-1:0];

  wire [ROW_IDX_W-1:0] provider_row = p2_row_reg[provider_table*ROW_IDX_W+:ROW_IDX_W];
  wire [TAG_W-1:0] provider_tag = p2_tag_reg[provider_table*TAG_W+:TAG_W];
  wire [ROW_IDX_W-1:0] alloc_row = p2_row_reg[alloc_table*ROW_IDX_W+:ROW_IDX_W];
  wire [TAG_W-1:0] alloc_tag = p2_tag_reg[alloc_table*TAG_W+:TAG_W];

  wire [RECORD_W-1:0] p2_record = {
    provider_valid,
    provider_table,
    provider_row,
    provider_tag,
    provider_conf,
    provider_entry[ROW_USEFUL],
    provider_target,
    fast_same,
    alloc_valid,
    alloc_forced,
    alloc_table,
    alloc_row,
    alloc_tag
  };

  always @(posedge clk) begin
    if (rst) begin
      record_valid_reg <= {FTQ_DEPTH{1'b0}};
    end else begin
      if (p1_take) record_valid_reg[p1_idx] <= 1'b0;
      if (p2_valid_reg) record_valid_reg[p2_idx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) record_reg[p2_idx] <= p2_record;
  end

  // Training reads the record in the commit cycle and works out the writes
  // in the next one
  reg train_use_reg;
  reg [RECORD_W-1:0] train_record_reg;
  reg [TGT_W-1:0] train_target_reg;
  reg train_mispred_reg;

  wire record_ok = record_valid_reg[(tr_idx<FTQ_SLOTS)?tr_idx : {IDX_W{1'b0}}];

  // An indirect jump to its own fall-through commits as not taken, and
  // tr_target still holds that address. We train on it anyway, because
  // otherwise a case placed right after the jump is never learnt.
  always @(posedge clk) begin
    if (rst) train_use_reg <= 1'b0;
    else train_use_reg <= tr_valid && record_ok && is_indirect(tr_br_type);
  end

  always @(posedge clk) begin
    train_record_reg  <= record_reg[(tr_idx<FTQ_SLOTS)?tr_idx : {IDX_W{1'b0}}];
    train_target_reg  <= tr_target[`BR_VA_W-1:1];
    train_mispred_reg <= tr_mispred;
  end

  wire tr_provider_valid;
  wire [TABLE_W-1:0] tr_provider_table;
  wire [ROW_IDX_W-1:0] tr_provider_row;
  wire [TAG_W-1:0] tr_provider_tag;
  wire [CONF_W-1:0] tr_provider_conf;
  wire tr_provider_useful;
  wire [TGT_W-1:0] tr_provider_target;
  wire tr_fast_same;
  wire tr_alloc_valid;
  wire tr_alloc_forced;
  wire [TABLE_W-1:0] tr_alloc_table;
  wire [ROW_IDX_W-1:0] tr_alloc_row;
  wire [TAG_W-1:0] tr_alloc_tag;

  assign {
    tr_provider_valid,
    tr_provider_table,
    tr_provider_row,
    tr_provider_tag,
    tr_provider_conf,
    tr_provider_useful,
    tr_provider_target,
    tr_fast_same,
    tr_alloc_valid,
    tr_alloc_forced,
    tr_alloc_table,
    tr_alloc_row,
    tr_alloc_tag
  } = train_record_reg;

  wire tr_use = train_use_reg && !sweep_busy_reg;

  assign train_coming = train_use_reg;
  wire tr_correct = tr_provider_target == train_target_reg;

  // Provider update. At zero confidence a wrong target is replaced. The useful
  // bit follows the provider only when the fast target disagreed with it.
  reg [CONF_W-1:0] update_conf;
  reg [TGT_W-1:0] update_target;
  reg update_useful;

  always @(*) begin
    update_conf   = tr_provider_conf;
    update_target = tr_provider_target;
    update_useful = tr_provider_useful;
    if (tr_correct) begin
      if (tr_provider_conf != CONF_MAX) update_conf = tr_provider_conf + 1'b1;
    end else if (tr_provider_conf != {CONF_W{1'b0}}) begin
      update_conf = tr_provider_conf - 1'b1;
    end else begin
      update_target = train_target_reg;
    end
    if (!tr_fast_same) update_useful = tr_correct;
  end

  // Allocation after a wrong final target that the provider did not have.
  // Useful bits cannot be cleared in place without reading the row, so every
  // fourth allocation that finds no free table takes the next one anyway.
  reg [FAIL_W-1:0] fail_count_reg;

  wire want_alloc = tr_use && train_mispred_reg && !(tr_provider_valid && tr_correct) && tr_alloc_valid;
  wire fail_full = &fail_count_reg;
  wire do_alloc = want_alloc && (!tr_alloc_forced || fail_full);

  always @(posedge clk) begin
    if (rst) fail_count_reg <= {FAIL_W{1'b0}};
    else if (want_alloc && tr_alloc_forced)
      fail_count_reg <= fail_full ? {FAIL_W{1'b0}} : fail_count_reg + 1'b1;
  end

  // The provider update and the allocation always name different tables
  reg [TABLES-1:0] train_valid_bits;
  reg [TABLES*ROW_IDX_W-1:0] train_row_bits;
  reg [TABLES*ROW_W-1:0] train_data_bits;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < TABLES; slot = slot + 1) begin
      if (do_alloc && (tr_alloc_table == slot[TABLE_W-1:0])) begin
        train_valid_bits[slot] = 1'b1;
        train_row_bits[slot*ROW_IDX_W+:ROW_IDX_W] = tr_alloc_row;
        train_data_bits[slot*ROW_W+:ROW_W] = {
          1'b1, tr_alloc_tag, {CONF_W{1'b0}}, 1'b0, train_target_reg
        };
      end else begin
        train_valid_bits[slot] = tr_use && tr_provider_valid &&
            (tr_provider_table == slot[TABLE_W-1:0]);
        train_row_bits[slot*ROW_IDX_W+:ROW_IDX_W] = tr_provider_row;
        train_data_bits[slot*ROW_W+:ROW_W] = {
          1'b1, tr_provider_tag, update_conf, update_useful, update_target
        };
      end
    end
  end

  assign train_valid = train_valid_bits;
  assign train_row   = train_row_bits;
  assign train_data  = train_data_bits;

endmodule
