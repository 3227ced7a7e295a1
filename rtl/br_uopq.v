// Micro-op queue: 64 entries in program order, up to 8 written and 8 read per
// cycle. The entries sit in 8 banks of 8 rows, so a write lane or a read lane
// only passes one 8-way rotation and one 8-way row select, never a shifter.
// A front-end squash cuts the tail at the first removed entry, a back-end
// squash empties the queue.
`include "br_defs.vh"

module br_uopq (
    input wire clk,
    input wire rst,

    // Back-end squash: empty the queue
    input wire flush,

    // Front-end squash, registered by the selector
    input wire                     cut_valid,
    input wire [`BR_FTQ_PTR_W-1:0] cut_ptr,
    input wire [    `BR_REL_W-1:0] cut_rel,
    input wire                     cut_keep,
    input wire [              1:0] cut_base,

    // Write lanes, filled from lane 0
    input  wire [                        3:0] wr_count,
    input  wire [    `BR_LANES*`BR_UOP_W-1:0] wr_uop,
    input  wire [     `BR_LANES*`BR_VA_W-1:0] wr_pc,
    input  wire [`BR_LANES*`BR_FTQ_PTR_W-1:0] wr_ptr,
    output wire [         `BR_UOPQ_PTR_W-1:0] free_count,

    // Read lanes, from the output register
    input  wire [          `BR_FTQ_PTR_W-1:0] final_ptr,
    output wire [              `BR_LANES-1:0] out_valid,
    output wire [    `BR_LANES*`BR_UOP_W-1:0] out_uop,
    output wire [     `BR_LANES*`BR_VA_W-1:0] out_pc,
    output wire [`BR_LANES*`BR_FTQ_IDX_W-1:0] out_ftq,
    input  wire                               out_ready
);

  `include "br_func.vh"

  localparam DEPTH = `BR_UOPQ_DEPTH;
  localparam COUNT_W = `BR_UOPQ_PTR_W;
  localparam INDEX_W = COUNT_W - 1;
  localparam LANES = `BR_LANES;
  localparam LANE_W = `BR_LANE_IDX_W;
  localparam ROWS = DEPTH / LANES;
  localparam ROW_W = INDEX_W - LANE_W;
  localparam WR_CHOICES = 16;
  localparam UOP_W = `BR_UOP_W;
  localparam VA_W = `BR_VA_W;
  localparam PTR_W = `BR_FTQ_PTR_W;
  localparam IDX_W = `BR_FTQ_IDX_W;
  localparam REL_W = `BR_REL_W;
  // Halfword address bits that give rel against the start window base
  localparam REL_PC_LSB = 1;

  // The block has passed P3. With a full FTQ whose every block has passed,
  // final_ptr is the oldest block's pointer with the other wrap, which the
  // plain age compare does not take as older.
  function passed_final;
    input [`BR_FTQ_PTR_W-1:0] ptr;
    input [`BR_FTQ_PTR_W-1:0] final_ptr_in;
    begin
      passed_final = br_ptr_older(ptr, final_ptr_in) ||
          (ptr == {~final_ptr_in[`BR_FTQ_PTR_W-1], final_ptr_in[`BR_FTQ_IDX_W-1:0]});
    end
  endfunction

  // Entry storage, entry e in bank e[2:0], row e[5:3]. The entries are flat
  // vectors so that the read logic is sensitive to every write.
  reg [DEPTH*UOP_W-1:0] uop_reg;
  reg [DEPTH*VA_W-1:0] pc_reg;
  reg [DEPTH*PTR_W-1:0] ptr_reg;

  reg [INDEX_W-1:0] head_reg;
  reg [INDEX_W-1:0] head_next;
  reg [INDEX_W-1:0] tail_reg;
  reg [INDEX_W-1:0] tail_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  integer b;
  integer k;
  integer n;
  integer e;

  assign free_count = DEPTH[COUNT_W-1:0] - count_reg;

  // Write rotation: bank b takes write lane (b - tail) mod 8
  reg [LANE_W-1:0] wr_bank_lane[0:LANES-1];
  reg [ ROW_W-1:0] wr_bank_row [0:LANES-1];
  reg [ LANES-1:0] wr_bank_en;
  reg [ UOP_W-1:0] wr_bank_uop [0:LANES-1];
  reg [  VA_W-1:0] wr_bank_pc  [0:LANES-1];
  reg [ PTR_W-1:0] wr_bank_ptr [0:LANES-1];

  always @* begin
    for (b = 0; b < LANES; b = b + 1) begin
      wr_bank_lane[b] = b[LANE_W-1:0] - tail_reg[LANE_W-1:0];
      wr_bank_row[b] = tail_reg[INDEX_W-1:LANE_W] + {{(ROW_W - 1) {1'b0}}, (b[LANE_W-1:0] < tail_reg[LANE_W-1:0])};
      wr_bank_en[b] = {1'b0, wr_bank_lane[b]} < wr_count;
      wr_bank_uop[b] = wr_uop[wr_bank_lane[b]*UOP_W+:UOP_W];
      wr_bank_pc[b] = wr_pc[wr_bank_lane[b]*VA_W+:VA_W];
      wr_bank_ptr[b] = wr_ptr[wr_bank_lane[b]*PTR_W+:PTR_W];
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (wr_bank_en[e[LANE_W-1:0]] && (wr_bank_row[e[LANE_W-1:0]] == e[INDEX_W-1:LANE_W])) begin
        uop_reg[e*UOP_W+:UOP_W] <= wr_bank_uop[e[LANE_W-1:0]];
        pc_reg[e*VA_W+:VA_W] <= wr_bank_pc[e[LANE_W-1:0]];
        ptr_reg[e*PTR_W+:PTR_W] <= wr_bank_ptr[e[LANE_W-1:0]];
      end
    end
  end

  // Per-entry state, judged before the read rotation so that a lane only
  // selects one bit: squashed by the cut, and older than final_ptr
  reg [DEPTH-1:0] entry_squashed;
  reg [DEPTH-1:0] entry_passed;
  reg [REL_W-1:0] entry_rel;

  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      entry_rel = pc_reg[e*VA_W+REL_PC_LSB+:REL_W] - {cut_base, 4'b0000};
      entry_squashed[e] =
          br_squashed(ptr_reg[e*PTR_W+:PTR_W], entry_rel, cut_ptr, cut_rel, cut_keep);
      entry_passed[e] = passed_final(ptr_reg[e*PTR_W+:PTR_W], final_ptr);
    end
  end

  // Read rotation: lane k comes from bank (head + k) mod 8
  reg [ROW_W-1:0] rd_bank_row[0:LANES-1];
  reg [INDEX_W-1:0] rd_entry;
  reg [UOP_W-1:0] rd_bank_uop[0:LANES-1];
  reg [VA_W-1:0] rd_bank_pc[0:LANES-1];
  reg [PTR_W-1:0] rd_bank_ptr[0:LANES-1];
  reg [LANES-1:0] rd_bank_passed;
  reg [LANE_W-1:0] rd_lane_bank;
  reg [LANES-1:0] lane_present;
  reg [LANES*PTR_W-1:0] lane_ptr;
  reg [LANES:0] valid_end;
  reg [LANES:0] read_sel;

  // Head lanes, as the queue could offer them in this cycle
  reg [LANES-1:0] head_valid;
  reg [LANES*UOP_W-1:0] head_uop;
  reg [LANES*VA_W-1:0] head_pc;
  reg [LANES*IDX_W-1:0] head_ftq;

  // Output register. It takes the head lanes whenever it is empty or its
  // beat is taken, so the block's micro-op output comes from flops. It
  // takes nothing in a cut cycle, which keeps the cut off the head lanes and
  // the read count off the kept count.
  reg [LANES-1:0] offer_valid_reg;
  reg [LANES*UOP_W-1:0] offer_uop_reg;
  reg [LANES*VA_W-1:0] offer_pc_reg;
  reg [LANES*IDX_W-1:0] offer_ftq_reg;
  wire offer_taken = offer_valid_reg[0] && out_ready;
  wire offer_load = (!offer_valid_reg[0] || out_ready) && !cut_valid;

  always @* begin
    for (b = 0; b < LANES; b = b + 1) begin
      rd_bank_row[b] = head_reg[INDEX_W-1:LANE_W] + {{(ROW_W - 1) {1'b0}}, (b[LANE_W-1:0] < head_reg[LANE_W-1:0])};
      rd_entry = {rd_bank_row[b], b[LANE_W-1:0]};
      rd_bank_uop[b] = uop_reg[rd_entry*UOP_W+:UOP_W];
      rd_bank_pc[b] = pc_reg[rd_entry*VA_W+:VA_W];
      rd_bank_ptr[b] = ptr_reg[rd_entry*PTR_W+:PTR_W];
      rd_bank_passed[b] = entry_passed[rd_entry];
    end

    // Lanes in order, offered while their block is older than final_ptr. In
    // a cut cycle final_ptr may already be past the squashed block, but the
    // output register takes nothing then.
    for (k = 0; k < LANES; k = k + 1) begin
      rd_lane_bank = head_reg[LANE_W-1:0] + k[LANE_W-1:0];
      head_uop[k*UOP_W+:UOP_W] = rd_bank_uop[rd_lane_bank];
      head_pc[k*VA_W+:VA_W] = rd_bank_pc[rd_lane_bank];
      lane_ptr[k*PTR_W+:PTR_W] = rd_bank_ptr[rd_lane_bank];
      head_ftq[k*IDX_W+:IDX_W] = lane_ptr[k*PTR_W+:IDX_W];
      lane_present[k] = count_reg > k[COUNT_W-1:0];
      head_valid[k] = lane_present[k] && !rst && rd_bank_passed[rd_lane_bank];
      if (k > 0) head_valid[k] = head_valid[k] && head_valid[k-1];
    end

    // Lanes read, one-hot by count. The valid lanes fill from lane 0, so
    // the count is where they end.
    valid_end   = {1'b0, head_valid};
    read_sel[0] = !offer_load || !valid_end[0];
    for (k = 1; k <= LANES; k = k + 1) read_sel[k] = offer_load && valid_end[k-1] && !valid_end[k];
  end

  // A back-end squash empties the output register with the queue. A
  // front-end cut never reaches it, because its lanes have passed P3 and
  // were not being cut when they were loaded.
  always @(posedge clk) begin
    if (rst || flush) offer_valid_reg <= {LANES{1'b0}};
    else if (offer_load) offer_valid_reg <= head_valid;
    else if (offer_taken) offer_valid_reg <= {LANES{1'b0}};
  end

  always @(posedge clk) begin
    if (offer_load) begin
      offer_uop_reg <= head_uop;
      offer_pc_reg  <= head_pc;
      offer_ftq_reg <= head_ftq;
    end
  end

  assign out_valid = offer_valid_reg;
  assign out_uop   = offer_uop_reg;
  assign out_pc    = offer_pc_reg;
  assign out_ftq   = offer_ftq_reg;

  // Front-end cut. Removed entries form a suffix of the queue because it is
  // in program order, so the kept entries are counted instead of searched.
  reg [LANES*ROWS-1:0] occupied;
  reg [LANES*ROWS-1:0] removed;
  reg [INDEX_W-1:0] entry_offset;
  reg [COUNT_W-1:0] removed_count;
  reg [COUNT_W-1:0] kept_count;

  always @* begin
    removed_count = {COUNT_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      entry_offset = e[INDEX_W-1:0] - head_reg;
      occupied[e] = {1'b0, entry_offset} < count_reg;
      removed[e] = occupied[e] && entry_squashed[e];
      removed_count = removed_count + {{(COUNT_W - 1) {1'b0}}, removed[e]};
    end
    kept_count = count_reg - removed_count;
  end

  // Pointers. Every possible read count is applied beforehand and the
  // one-hot read select picks one, because the select arrives late, after
  // the head lanes' valid chain. The write count comes from the merge's
  // source choice, about as late, so the count is worked out for every pair
  // of counts from a table of count_reg - LANES to count_reg + LANES. The
  // write count picks one entry per read count first, and the read select
  // picks last, as it would from a plain add. Nothing is read in a cut
  // cycle.
  reg [COUNT_W-1:0] count_step[0:2*LANES];
  reg [COUNT_W-1:0] count_read[0:LANES];
  reg [INDEX_W-1:0] tail_written[0:WR_CHOICES-1];

  always @* begin
    for (k = 0; k <= 2 * LANES; k = k + 1)
    count_step[k] = count_reg + k[COUNT_W-1:0] - LANES[COUNT_W-1:0];
    // Write counts above LANES never occur
    for (n = 0; n < WR_CHOICES; n = n + 1) begin
      if (n <= LANES) tail_written[n] = tail_reg + n[INDEX_W-1:0];
      else tail_written[n] = {INDEX_W{1'b0}};
    end
    for (k = 0; k <= LANES; k = k + 1) begin
      count_read[k] = {COUNT_W{1'b0}};
      for (n = 0; n <= LANES; n = n + 1)
      count_read[k] = count_read[k] | ({COUNT_W{wr_count == n[3:0]}} & count_step[n-k+LANES]);
    end

    tail_next  = tail_written[wr_count];
    count_next = {COUNT_W{1'b0}};
    for (k = 0; k <= LANES; k = k + 1)
    count_next = count_next | ({COUNT_W{read_sel[k]}} & count_read[k]);
    head_next = {INDEX_W{1'b0}};
    for (k = 0; k <= LANES; k = k + 1)
    head_next = head_next | ({INDEX_W{read_sel[k]}} & (head_reg + k[INDEX_W-1:0]));
    if (cut_valid) begin
      tail_next  = head_reg + kept_count[INDEX_W-1:0];
      count_next = kept_count;
    end
    if (flush) begin
      head_next  = {INDEX_W{1'b0}};
      tail_next  = {INDEX_W{1'b0}};
      count_next = {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {INDEX_W{1'b0}};
      tail_reg  <= {INDEX_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
    end
  end

endmodule
