// Committed conditional branches wait in a short queue with their row
// addresses and tags. One at a time, we read the rows of every table, work
// out the provider, the alternate, the new counters and any allocation, and
// write back the rows that changed, whole. Both accesses wait for a cycle in
// which P0 leaves their bimodal bank alone, or reserve one two cycles ahead
// when the queue is nearly full or has waited too long.
`include "br_defs.vh"

module br_tage_train (
    input wire clk,
    input wire rst,

    // Committed conditional branch
    input wire                                      push,
    input wire [            `BR_TAGE_BIM_ROW_W-1:0] push_bim_row,
    input wire [            `BR_TAGE_BIM_COL_W-1:0] push_bim_col,
    input wire [`BR_TAGE_TABLES*`BR_TAGE_IDX_W-1:0] push_idx,
    input wire [`BR_TAGE_TABLES*`BR_TAGE_TAG_W-1:0] push_tag,
    input wire [             `BR_TAGE_SC_IDX_W-1:0] push_sc_bias,
    input wire [             `BR_TAGE_SC_IDX_W-1:0] push_sc_hist,
    input wire                                      push_taken,

    // Array port
    input  wire                                      p0_valid,
    input  wire                                      p1_valid,
    input  wire                                      p0_bank,
    input  wire                                      sweep_busy,
    input  wire                                      sweep_ahead,
    input  wire                                      squash,
    output wire                                      steal,
    output wire                                      grant,
    output wire                                      write,
    output wire                                      bim_access,
    output wire                                      bim_write,
    output wire [            `BR_TAGE_BIM_ROW_W-1:0] bim_row,
    output wire [`BR_TAGE_TABLES*`BR_TAGE_ROW_W-1:0] rows,
    output wire [                `BR_TAGE_RAM_W-1:0] bim_wdata,
    output wire [`BR_TAGE_TABLES*`BR_TAGE_RAM_W-1:0] wdata,
    input  wire [                `BR_TAGE_RAM_W-1:0] bim_rdata,
    input  wire [`BR_TAGE_TABLES*`BR_TAGE_RAM_W-1:0] tag_rdata,

    output wire use_alt,

    // Statistical corrector
    output wire [`BR_TAGE_SC_IDX_W-1:0] sc_bias_idx,
    output wire                         sc_pred,
    output wire [`BR_TAGE_SC_IDX_W-1:0] sc_hist_idx,
    input  wire [    `BR_TAGE_SC_W-1:0] sc_bias,
    input  wire [    `BR_TAGE_SC_W-1:0] sc_hist,
    output wire                         sc_write,
    output wire                         sc_taken
);

  localparam TABLES = `BR_TAGE_TABLES;
  localparam ROW_W = `BR_TAGE_ROW_W;
  localparam BIM_ROW_W = `BR_TAGE_BIM_ROW_W;
  localparam COL_W = `BR_TAGE_COL_W;
  localparam IDX_W = `BR_TAGE_IDX_W;
  localparam TAG_W = `BR_TAGE_TAG_W;
  localparam ENTRY_W = `BR_TAGE_ENTRY_W;
  localparam RAM_W = `BR_TAGE_RAM_W;
  localparam BCOL_W = `BR_TAGE_BIM_COL_W;
  localparam SC_IDX_W = `BR_TAGE_SC_IDX_W;
  localparam SC_W = `BR_TAGE_SC_W;
  localparam COLS = 1 << COL_W;
  localparam OP_W = BIM_ROW_W + BCOL_W + TABLES * (IDX_W + TAG_W) + 2 * SC_IDX_W + 1;

  localparam Q_DEPTH = 8;
  localparam Q_PTR_W = 3;
  localparam Q_CNT_W = 4;
  localparam Q_HIGH = 6;
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] MAX_WAIT = 4'd15;
  localparam U_EPOCH_W = 13;

  // Phases of the one operation in flight
  localparam PH_W = 2;
  localparam [PH_W-1:0] PH_IDLE = 2'd0;
  localparam [PH_W-1:0] PH_DATA = 2'd1;
  localparam [PH_W-1:0] PH_WRITE = 2'd2;

  // Stored counters are offset so that a swept row reads as weakly taken
  localparam [2:0] CTR_FLIP = 3'b100;
  localparam [1:0] BIM_FLIP = 2'b10;

  // Queue
  reg [OP_W-1:0] q_reg[0:Q_DEPTH-1];
  reg [Q_PTR_W-1:0] q_head_reg;
  reg [Q_PTR_W-1:0] q_tail_reg;
  reg [Q_CNT_W-1:0] q_count_reg;
  reg [WAIT_W-1:0] wait_reg;

  wire q_nonempty = q_count_reg != {Q_CNT_W{1'b0}};
  wire q_full = q_count_reg == Q_DEPTH[Q_CNT_W-1:0];
  wire q_high = q_count_reg >= Q_HIGH[Q_CNT_W-1:0];

  // Operation state
  reg [PH_W-1:0] phase_reg;
  reg [PH_W-1:0] phase_next;
  reg op_sweep_reg;
  reg [OP_W-1:0] op_reg;
  reg [RAM_W-1:0] bim_wdata_reg;
  reg dirty_reg;
  reg [TABLES*RAM_W-1:0] wdata_reg;
  reg u_sweep_reg;
  reg [ROW_W-1:0] u_row_reg;
  reg [U_EPOCH_W-1:0] epoch_reg;
  reg [3:0] use_alt_reg;
  reg steal_ahead_reg;
  reg steal_now_reg;

  // Port requests
  wire start_want = (phase_reg == PH_IDLE) && (q_nonempty || u_sweep_reg);
  wire write_want = phase_reg == PH_WRITE;
  wire want = !sweep_busy && (start_want || write_want);
  wire urgent = q_high || (wait_reg == MAX_WAIT);

  // The tagged port is free when P1 holds no block, since a block that loses
  // its read there would go without tagged hits. Otherwise only the base
  // bank that P0 reads is in the way.
  wire bim_use = start_want ? q_nonempty : (!op_sweep_reg && dirty_reg);
  wire bank_busy = p0_valid && bim_use && (p0_bank == bim_row[0]);
  wire free_grant = want && !bank_busy && !p1_valid && !steal_ahead_reg;

  // An urgent access that finds no free cycle reserves the port for the
  // cycle after next. steal tells the predictor a cycle early, so that it
  // holds P0 off and keeps its P1 block from flops, and the block reads
  // again after the steal. No other grant is taken while the reservation
  // waits, which keeps the access wanted when its cycle comes. A squash
  // cancels the reservation and makes none, so that the first block of the
  // new path is not held. The access then takes a free cycle or reserves
  // again. The sweep holds P0 off the same way.
  wire reserve = want && urgent && !free_grant && !steal_ahead_reg && !steal_now_reg && !squash;

  assign steal = steal_ahead_reg;
  assign grant = free_grant || (steal_now_reg && want);
  assign write = grant && write_want;
  assign bim_access = grant && bim_use;
  assign bim_write = write && bim_use;

  wire start = grant && start_want;
  wire start_queued = start && q_nonempty;
  wire pop = start_queued;
  wire push_fire = push && (!q_full || pop);

  // Queued operation fields
  wire [OP_W-1:0] head_op = q_reg[q_head_reg];
  wire [OP_W-1:0] cur_op = (phase_reg == PH_IDLE) ? head_op : op_reg;

  // Each field reader takes the whole operation word
  /* verilator lint_off UNUSEDSIGNAL */
  function [BIM_ROW_W-1:0] op_bim_row;
    input [OP_W-1:0] op;
    begin
      op_bim_row = op[OP_W-1-:BIM_ROW_W];
    end
  endfunction

  function [BCOL_W-1:0] op_bim_col;
    input [OP_W-1:0] op;
    begin
      op_bim_col = op[OP_W-1-BIM_ROW_W-:BCOL_W];
    end
  endfunction

  function [IDX_W-1:0] op_idx;
    input [OP_W-1:0] op;
    input integer t;
    begin
      op_idx = op[2*SC_IDX_W+1+TABLES*TAG_W+t*IDX_W+:IDX_W];
    end
  endfunction

  function [TAG_W-1:0] op_tag;
    input [OP_W-1:0] op;
    input integer t;
    begin
      op_tag = op[2*SC_IDX_W+1+t*TAG_W+:TAG_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [OP_W-1:0] push_op = {
    push_bim_row, push_bim_col, push_idx, push_tag, push_sc_bias, push_sc_hist, push_taken
  };

  // Addresses: the queue head or the useful-bit sweep row when starting,
  // the operation in flight when writing
  reg [TABLES*ROW_W-1:0] rows_now;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IDX_W-1:0] cur_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  integer t;

  always @(*) begin
    for (t = 0; t < TABLES; t = t + 1) begin
      cur_idx = op_idx(cur_op, t);
      if (phase_reg == PH_IDLE && !q_nonempty) rows_now[t*ROW_W+:ROW_W] = u_row_reg;
      else if (op_sweep_reg && phase_reg != PH_IDLE) rows_now[t*ROW_W+:ROW_W] = u_row_reg;
      else rows_now[t*ROW_W+:ROW_W] = cur_idx[IDX_W-1:COL_W];
    end
  end

  assign rows = rows_now;
  assign bim_row = op_bim_row(cur_op);
  assign bim_wdata = bim_wdata_reg;
  assign wdata = wdata_reg;
  assign use_alt = use_alt_reg[3];

  // Row contents of the operation read in the last cycle
  wire op_taken = op_reg[0];
  wire [BCOL_W-1:0] bim_col = op_bim_col(op_reg);
  wire [1:0] bim_ctr = bim_rdata[bim_col*2+:2] ^ BIM_FLIP;
  wire bim_pred = bim_ctr[1];

  reg [TABLES-1:0] hit;
  reg [ENTRY_W-1:0] entry[0:TABLES-1];
  reg [COL_W-1:0] col[0:TABLES-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IDX_W-1:0] op_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (t = 0; t < TABLES; t = t + 1) begin
      op_index = op_idx(op_reg, t);
      col[t]   = op_index[COL_W-1:0];
      entry[t] = tag_rdata[t*RAM_W+col[t]*ENTRY_W+:ENTRY_W];
      hit[t]   = entry[t][`BR_TAGE_E_TAG] == op_tag(op_reg, t);
    end
  end

  // Provider is the longest hit, alternate the next one
  reg prov_hit;
  reg alt_hit;
  reg [2:0] prov;
  reg [2:0] alt;

  always @(*) begin
    prov_hit = 1'b0;
    alt_hit = 1'b0;
    prov = 3'd0;
    alt = 3'd0;
    for (t = 0; t < TABLES; t = t + 1) begin
      if (hit[t]) begin
        alt_hit = prov_hit;
        alt = prov;
        prov_hit = 1'b1;
        prov = t[2:0];
      end
    end
  end

  wire [2:0] prov_ctr = entry[(prov<TABLES)?prov : 3'd0][`BR_TAGE_E_CTR] ^ CTR_FLIP;
  wire [1:0] prov_u = entry[(prov<TABLES)?prov : 3'd0][`BR_TAGE_E_U];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] alt_ctr = entry[(alt<TABLES)?alt : 3'd0][`BR_TAGE_E_CTR] ^ CTR_FLIP;
  /* verilator lint_on UNUSEDSIGNAL */
  wire prov_pred = prov_ctr[2];
  wire alt_pred = alt_hit ? alt_ctr[2] : bim_pred;
  wire prov_weak = (prov_ctr == 3'd3) || (prov_ctr == 3'd4);
  wire prov_new = prov_hit && prov_weak && (prov_u == 2'd0);
  wire tage_pred = !prov_hit ? bim_pred : ((prov_new && use_alt_reg[3]) ? alt_pred : prov_pred);

  // Allocation above the provider on a wrong direction: the shortest table
  // whose entry is not useful, or, when there is none, every useful count
  // above the provider goes down by one
  reg [TABLES-1:0] above;
  reg [TABLES-1:0] free_above;
  reg alloc_found;
  reg [2:0] alloc;

  always @(*) begin
    alloc_found = 1'b0;
    alloc = 3'd0;
    for (t = TABLES - 1; t >= 0; t = t - 1) begin
      above[t] = !prov_hit || (t[2:0] > prov);
      free_above[t] = above[t] && (entry[t][`BR_TAGE_E_U] == 2'd0);
      if (free_above[t]) begin
        alloc_found = 1'b1;
        alloc = t[2:0];
      end
    end
  end

  wire mispredicted = tage_pred != op_taken;
  wire do_alloc = mispredicted && alloc_found;
  wire do_decay = mispredicted && !alloc_found;

  function [2:0] ctr3_step;
    input [2:0] ctr;
    input up;
    begin
      if (up) ctr3_step = (ctr == 3'd7) ? ctr : ctr + 1'b1;
      else ctr3_step = (ctr == 3'd0) ? ctr : ctr - 1'b1;
    end
  endfunction

  function [1:0] ctr2_step;
    input [1:0] ctr;
    input up;
    begin
      if (up) ctr2_step = (ctr == 2'd3) ? ctr : ctr + 1'b1;
      else ctr2_step = (ctr == 2'd0) ? ctr : ctr - 1'b1;
    end
  endfunction

  // New rows
  reg [TABLES*RAM_W-1:0] new_rows;
  reg [RAM_W-1:0] new_bim_row;
  reg [ENTRY_W-1:0] new_entry;
  reg [1:0] new_u;
  integer c;

  always @(*) begin
    new_rows = tag_rdata;
    new_entry = {ENTRY_W{1'b0}};
    new_u = 2'd0;
    for (t = 0; t < TABLES; t = t + 1) begin
      if (op_sweep_reg) begin
        for (c = 0; c < COLS; c = c + 1) begin
          new_rows[t*RAM_W+c*ENTRY_W+:2] = {1'b0, tag_rdata[t*RAM_W+c*ENTRY_W+1]};
        end
      end else begin
        new_entry = entry[t];
        if (prov_hit && (t[2:0] == prov)) begin
          new_entry[`BR_TAGE_E_CTR] = ctr3_step(prov_ctr, op_taken) ^ CTR_FLIP;
          new_u = prov_u;
          if (prov_pred != alt_pred) new_u = ctr2_step(prov_u, prov_pred == op_taken);
          new_entry[`BR_TAGE_E_U] = new_u;
        end else if (do_alloc && (t[2:0] == alloc)) begin
          new_entry = {op_tag(op_reg, t), (op_taken ? 3'd4 : 3'd3) ^ CTR_FLIP, 2'd0};
        end else if (do_decay && above[t]) begin
          new_entry[`BR_TAGE_E_U] = ctr2_step(entry[t][`BR_TAGE_E_U], 1'b0);
        end
        new_rows[t*RAM_W+col[t]*ENTRY_W+:ENTRY_W] = new_entry;
      end
    end

    new_bim_row = bim_rdata;
    new_bim_row[bim_col*2+:2] = ctr2_step(bim_ctr, op_taken) ^ BIM_FLIP;
  end

  // Statistical corrector update, one cycle after the rows arrive, to keep
  // the TAGE direction off the corrector's write enables. The next update
  // is at least two cycles later, so nothing reads a stale counter.
  reg sc_pending_reg;
  reg sc_pred_reg;
  reg sc_taken_reg;
  reg [SC_IDX_W-1:0] sc_bias_idx_reg;
  reg [SC_IDX_W-1:0] sc_hist_idx_reg;

  wire [SC_W:0] sc_bias_c = {sc_bias, 1'b1};
  wire [SC_W:0] sc_hist_c = {sc_hist, 1'b1};
  wire signed [7:0] sc_sum = $signed(
      {sc_bias_c[SC_W], sc_bias_c}
  ) + $signed(
      {sc_hist_c[SC_W], sc_hist_c}
  );
  wire sc_dir = !sc_sum[7];
  wire sc_weak = (sc_sum < `BR_TAGE_SC_TRAIN) && (sc_sum > -`BR_TAGE_SC_TRAIN);
  wire in_data = (phase_reg == PH_DATA) && !op_sweep_reg;

  always @(posedge clk) begin
    if (rst) sc_pending_reg <= 1'b0;
    else sc_pending_reg <= in_data;
  end

  always @(posedge clk) begin
    if (in_data) begin
      sc_pred_reg <= tage_pred;
      sc_taken_reg <= op_taken;
      sc_bias_idx_reg <= op_reg[2*SC_IDX_W:SC_IDX_W+1];
      sc_hist_idx_reg <= op_reg[SC_IDX_W:1];
    end
  end

  assign sc_bias_idx = sc_bias_idx_reg;
  assign sc_hist_idx = sc_hist_idx_reg;
  assign sc_pred = sc_pred_reg;
  assign sc_write = sc_pending_reg && ((sc_dir != sc_taken_reg) || sc_weak);
  assign sc_taken = sc_taken_reg;

  // A row that comes out unchanged is not written back, which saves the
  // second port cycle for most correct predictions. The change is read off
  // the update decisions rather than by comparing the rows.
  wire prov_ctr_moves = op_taken ? (prov_ctr != 3'd7) : (prov_ctr != 3'd0);
  wire prov_u_moves = (prov_pred != alt_pred) &&
      ((prov_pred == op_taken) ? (prov_u != 2'd3) : (prov_u != 2'd0));
  wire tag_dirty = op_sweep_reg || do_alloc || do_decay ||
      (prov_hit && (prov_ctr_moves || prov_u_moves));
  wire bim_dirty = !op_sweep_reg && (op_taken ? (bim_ctr != 2'd3) : (bim_ctr != 2'd0));
  wire row_dirty = tag_dirty || bim_dirty;

  // Phase sequence
  always @(*) begin
    phase_next = phase_reg;
    case (phase_reg)
      PH_IDLE: if (start) phase_next = PH_DATA;
      PH_DATA: phase_next = row_dirty ? PH_WRITE : PH_IDLE;
      default: if (write) phase_next = PH_IDLE;
    endcase
  end

  wire u_epoch_end = in_data && (epoch_reg == {U_EPOCH_W{1'b1}});
  wire u_row_done = write && op_sweep_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PH_IDLE;
      steal_ahead_reg <= 1'b1;
      steal_now_reg <= 1'b0;
      op_sweep_reg <= 1'b0;
      q_head_reg <= {Q_PTR_W{1'b0}};
      q_tail_reg <= {Q_PTR_W{1'b0}};
      q_count_reg <= {Q_CNT_W{1'b0}};
      wait_reg <= {WAIT_W{1'b0}};
      u_sweep_reg <= 1'b0;
      u_row_reg <= {ROW_W{1'b0}};
      epoch_reg <= {U_EPOCH_W{1'b0}};
      use_alt_reg <= 4'd8;
    end else begin
      phase_reg <= phase_next;
      steal_ahead_reg <= reserve || sweep_ahead;
      steal_now_reg <= steal_ahead_reg && !squash;
      if (start) op_sweep_reg <= !q_nonempty;
      if (pop) q_head_reg <= q_head_reg + 1'b1;
      if (push_fire) q_tail_reg <= q_tail_reg + 1'b1;
      if (push_fire && !pop) q_count_reg <= q_count_reg + 1'b1;
      else if (!push_fire && pop) q_count_reg <= q_count_reg - 1'b1;

      if (!want || grant) wait_reg <= {WAIT_W{1'b0}};
      else if (wait_reg != MAX_WAIT) wait_reg <= wait_reg + 1'b1;

      if (in_data) epoch_reg <= epoch_reg + 1'b1;
      if (u_epoch_end) u_sweep_reg <= 1'b1;
      else if (u_row_done && (u_row_reg == {ROW_W{1'b1}})) u_sweep_reg <= 1'b0;
      if (u_row_done) u_row_reg <= u_row_reg + 1'b1;

      if (in_data && prov_new && (prov_pred != alt_pred))
        use_alt_reg <= (alt_pred == op_taken) ?
            ((use_alt_reg == 4'd15) ? use_alt_reg : use_alt_reg + 1'b1) :
            ((use_alt_reg == 4'd0) ? use_alt_reg : use_alt_reg - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (push_fire) q_reg[q_tail_reg] <= push_op;
    if (start) op_reg <= head_op;
    if (phase_reg == PH_DATA) begin
      wdata_reg <= new_rows;
      bim_wdata_reg <= new_bim_row;
      dirty_reg <= bim_dirty;
    end
  end

endmodule
