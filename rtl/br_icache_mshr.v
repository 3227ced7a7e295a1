`include "br_defs.vh"

// Miss status holding registers, the fill register and the AXI read master
// of the instruction cache. Entry i owns AXI ID i. Its read goes into the
// read address register in the cycle it allocates, when no older read is
// waiting, and its line moves into the fill register with the second beat,
// which frees the entry and its ID. A poisoned or failed line retires from
// its entry instead. The fill register counts as a line in flight until its
// write: misses match it, probes and fence.i poison it, and its set and way
// stay taken. Up to two demand misses and one prefetch allocate per cycle,
// demand first, each into a free entry, never into a line already held.
module br_icache_mshr #(
    parameter MSHRS = `BR_IC_MSHRS,
    parameter RESET_QUIET = 128,
    parameter QUIET_W = 8
) (
    input wire clk,
    input wire rst,

    // Demand misses
    input  wire                   dm0_valid,
    input  wire [`BR_LADDR_W-1:0] dm0_line,
    input  wire                   dm0_half,
    input  wire                   dm1_valid,
    input  wire [`BR_LADDR_W-1:0] dm1_line,
    input  wire                   dm1_half,
    output wire                   dm_no_room,
    output wire                   dm_no_room_soon,

    // Prefetch
    input  wire                   pf_valid,
    input  wire [`BR_LADDR_W-1:0] pf_line,
    output wire                   pf_room,
    output wire                   pf_room_soon,

    // Set occupancy for the next prefetch
    input  wire                    pf_advance,
    input  wire [`BR_IC_SET_W-1:0] pf_next_set,
    output wire                    pf_set_busy,
    output wire                    pf_set_busy_soon,

    // Probe and fence.i
    input wire                   probe_valid,
    input wire [`BR_LADDR_W-1:0] probe_line,
    input wire                   fence_valid,

    // Victim choice
    output wire [`BR_IC_SET_W-1:0] victim_set,
    output reg  [ `BR_IC_WAYS-1:0] victim_mask,
    input  wire [`BR_IC_WAY_W-1:0] victim_way,

    // Fill register
    output wire                    fill_pending,
    output wire                    fill_req,
    output wire                    fill_poisoned,
    output wire [`BR_IC_WAY_W-1:0] fill_way,
    output wire [ `BR_LADDR_W-1:0] fill_line,
    output wire [ `BR_LADDR_W-1:0] fill_array_line,
    output wire [  `BR_LINE_W-1:0] fill_data,
    input  wire                    fill_ack,

    // An entry freed into the fill register
    output wire release_valid,

    // Retirement without a fill
    output wire                   drop_valid,
    output wire [`BR_LADDR_W-1:0] drop_line,
    output wire                   drop_err,

    // AXI read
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
    input  wire                      axi_rlast,

    // State for checkers
    output wire [             MSHRS-1:0] mshr_valid,
    output wire [             MSHRS-1:0] mshr_poisoned,
    output wire [ MSHRS*`BR_LADDR_W-1:0] mshr_lines,
    output wire [             MSHRS-1:0] mshr_way_valid,
    output wire [MSHRS*`BR_IC_WAY_W-1:0] mshr_ways
);

  localparam OFFSET_W = 5;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] SET_LIMIT = `BR_IC_WAYS;

  wire [MSHRS-1:0] valid;
  wire [MSHRS-1:0] sent;
  wire [MSHRS-1:0] done;
  wire [MSHRS-1:0] poisoned;
  wire [MSHRS-1:0] err;
  wire [MSHRS-1:0] half;
  wire [MSHRS-1:0] beat_seen;
  wire [MSHRS-1:0] way_valid;
  wire [MSHRS*`BR_IC_WAY_W-1:0] ways;
  wire [MSHRS*`BR_LADDR_W-1:0] lines;
  wire [MSHRS*`BR_LINE_W-1:0] datas;

  reg fill_valid_reg;
  reg fill_poison_reg;
  reg [`BR_LADDR_W-1:0] fill_line_reg;
  reg [`BR_LADDR_W-1:0] fill_array_line_reg;
  reg [`BR_IC_WAY_W-1:0] fill_way_reg;
  reg [`BR_LINE_W-1:0] fill_data_reg;
  reg fill_half_reg;
  reg [MSHRS-1:0] victim_req_reg;
  reg [`BR_IC_SET_W-1:0] victim_set_reg;
  reg [`BR_IC_WAY_W-1:0] stage_way;
  reg ar_valid_reg;
  reg [`BR_AXI_ID_W-1:0] ar_id_reg;
  reg [`BR_PA_W-1:0] ar_addr_reg;
  reg [QUIET_W-1:0] quiet_reg;
  reg room_reg;
  wire pf_room_next;
  reg [MSHRS-1:0] entry_full_reg;

  wire [MSHRS-1:0] free;
  wire [MSHRS-1:0] free_first;
  wire [MSHRS-1:0] free_second;
  wire [MSHRS-1:0] free_third;
  wire free_any;
  reg free_two;
  wire [MSHRS-1:0] dm0_match;
  wire [MSHRS-1:0] dm1_match;
  wire [MSHRS-1:0] pf_match;
  wire [MSHRS-1:0] probe_match;
  wire dm0_held;
  wire dm1_held;
  wire pf_held;
  wire fill_probed;
  wire [MSHRS-1:0] stay;
  wire [MSHRS-1:0] entry_full;
  wire [MSHRS-1:0] entry_near;
  wire [MSHRS-1:0] dm0_set_match;
  wire [MSHRS-1:0] dm1_set_match;
  wire [MSHRS-1:0] pf_hold_match;
  wire [MSHRS-1:0] pf_next_match;
  wire [`BR_IC_SET_W-1:0] dm0_set;
  wire [`BR_IC_SET_W-1:0] dm1_set;
  wire [`BR_IC_SET_W-1:0] pf_set;
  wire [`BR_IC_SET_W-1:0] fill_set;
  wire pf_full_next;
  wire pf_near_next;
  reg pf_full_reg;
  reg pf_near_reg;
  wire dm0_set_full;
  wire dm1_set_full;
  wire dm0_take;
  wire dm1_take;
  wire pf_take;
  wire [MSHRS-1:0] dm0_slot;
  wire [MSHRS-1:0] dm1_slot;
  wire [MSHRS-1:0] pf_slot;
  wire [MSHRS-1:0] alloc;
  wire [MSHRS-1:0] retire;

  wire [MSHRS-1:0] ar_pending;
  wire [MSHRS-1:0] ar_pick;
  wire [MSHRS-1:0] ar_sel;
  wire ar_waiting;
  wire ar_free;
  wire ar_new;
  wire ar_load;
  wire [`BR_LADDR_W-1:0] new_line;
  wire new_half;
  wire new_take;
  wire quiet_done;

  wire beat_fire;
  wire beat_error;
  wire [MSHRS-1:0] beat_hit;

  wire [MSHRS-1:0] fill_cand;
  wire [MSHRS-1:0] fill_sel;
  wire [MSHRS-1:0] arrive_cand;
  wire [MSHRS-1:0] stage_pick;
  wire [MSHRS-1:0] source_sel;
  wire fill_load;
  wire fill_from_beat;
  wire [MSHRS-1:0] drop_cand;
  wire [MSHRS-1:0] drop_sel;
  reg [`BR_LADDR_W-1:0] fill_line_mux;
  reg [`BR_LADDR_W-1:0] pending_line;
  reg [`BR_LADDR_W-1:0] arrive_line;
  reg [`BR_LADDR_W-1:0] drop_line_mux;
  reg [`BR_LADDR_W-1:0] ar_line;
  reg [`BR_WIN_W-1:0] source_first;
  reg source_half;
  reg [`BR_WIN_W-1:0] pending_second;

  integer entry;

  function [MSHRS-1:0] lowest;
    input [MSHRS-1:0] bits;
    begin
      lowest = bits & (~bits + 1'b1);
    end
  endfunction

  // Entries, the fill register and the three misses of a cycle
  function [COUNT_W-1:0] count_ones;
    input [MSHRS+3:0] bits;
    integer i;
    begin
      count_ones = {COUNT_W{1'b0}};
      for (i = 0; i < MSHRS + 4; i = i + 1) begin
        count_ones = count_ones + {{(COUNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  function [`BR_AXI_ID_W-1:0] encode;
    input [MSHRS-1:0] onehot;
    integer i;
    begin
      encode = {`BR_AXI_ID_W{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (onehot[i]) encode = encode | i[`BR_AXI_ID_W-1:0];
      end
    end
  endfunction

  // Line matches, the fill register included
  genvar idx;
  generate
    for (idx = 0; idx < MSHRS; idx = idx + 1) begin : g_match
      assign dm0_match[idx] = valid[idx] && (lines[idx*`BR_LADDR_W+:`BR_LADDR_W] == dm0_line);
      assign dm1_match[idx] = valid[idx] && (lines[idx*`BR_LADDR_W+:`BR_LADDR_W] == dm1_line);
      assign pf_match[idx] = valid[idx] && (lines[idx*`BR_LADDR_W+:`BR_LADDR_W] == pf_line);
      assign probe_match[idx] = valid[idx] && (lines[idx*`BR_LADDR_W+:`BR_LADDR_W] == probe_line);
    end
  endgenerate

  assign dm0_held = (|dm0_match) || (fill_valid_reg && (fill_line_reg == dm0_line));
  assign dm1_held = (|dm1_match) || (fill_valid_reg && (fill_line_reg == dm1_line));
  assign pf_held = (|pf_match) || (fill_valid_reg && (fill_line_reg == pf_line));
  assign fill_probed = probe_valid && (fill_line_reg == probe_line);

  // Set occupancy, judged a cycle ahead. For the set of every entry we count
  // the entries that stay, the fill register and every miss that may
  // allocate in this cycle, which is never less than the lines in flight to
  // that set in the next cycle. The fill register counts until it is gone,
  // because its write depends on the demand port, which arrives late. A set
  // with fewer than four entries never counts 8, so a full set always has an
  // entry to carry its flag. The demand misses of the next cycle compare
  // their sets with the flagged entries, whose lines cannot change in
  // between. The prefetch flags are for the line that the allocation stage
  // holds next. A demand miss counts against a prefetch of the same cycle
  // whether or not it allocates.
  assign stay = valid & ~drop_sel;
  assign dm0_set = dm0_line[`BR_IC_SET_W-1:0];
  assign dm1_set = dm1_line[`BR_IC_SET_W-1:0];
  assign pf_set = pf_line[`BR_IC_SET_W-1:0];
  assign fill_set = fill_line_reg[`BR_IC_SET_W-1:0];

  generate
    for (idx = 0; idx < MSHRS; idx = idx + 1) begin : g_set_count
      wire [`BR_IC_SET_W-1:0] entry_set = lines[idx*`BR_LADDR_W+:`BR_IC_SET_W];
      wire [MSHRS-1:0] same_set;
      wire [3:0] arrive;
      wire [COUNT_W-1:0] count;
      genvar other;

      for (other = 0; other < MSHRS; other = other + 1) begin : g_other
        assign same_set[other] = stay[other] &&
            (lines[other*`BR_LADDR_W+:`BR_IC_SET_W] == entry_set);
      end

      assign arrive = {
        fill_valid_reg && (fill_set == entry_set),
        dm0_valid && (dm0_set == entry_set),
        dm1_valid && (dm1_set == entry_set),
        pf_valid && (pf_set == entry_set)
      };
      assign count = count_ones({same_set, arrive});
      assign entry_full[idx] = stay[idx] && (count >= SET_LIMIT);
      assign entry_near[idx] = stay[idx] && (count >= SET_LIMIT - 1'b1);

      assign dm0_set_match[idx] = (entry_set == dm0_set);
      assign dm1_set_match[idx] = (entry_set == dm1_set);
      assign pf_hold_match[idx] = (entry_set == pf_set);
      assign pf_next_match[idx] = (entry_set == pf_next_set);
    end
  endgenerate

  assign pf_full_next = pf_advance ? |(entry_full & pf_next_match) : |(entry_full & pf_hold_match);
  assign pf_near_next = pf_advance ? |(entry_near & pf_next_match) : |(entry_near & pf_hold_match);

  always @(posedge clk) begin
    if (rst) begin
      entry_full_reg <= {MSHRS{1'b0}};
      pf_full_reg <= 1'b0;
      pf_near_reg <= 1'b0;
    end else begin
      entry_full_reg <= entry_full;
      pf_full_reg <= pf_full_next;
      pf_near_reg <= pf_near_next;
    end
  end

  assign dm0_set_full = |(entry_full_reg & dm0_set_match);
  assign dm1_set_full = |(entry_full_reg & dm1_set_match);
  assign pf_set_busy = pf_full_reg ||
      (pf_near_reg && ((dm0_valid && (dm0_set == pf_set)) || (dm1_valid && (dm1_set == pf_set))));

  // For the port's registered ready: the prefetch held next may find its
  // set full if one more demand miss goes there
  assign pf_set_busy_soon = pf_near_next;

  // Allocation: demand window 0, demand window 1, then the prefetch, each
  // into the lowest entry left free. A prefetch may take the last entry.
  assign free = ~valid;
  assign free_first = lowest(free);
  assign free_second = lowest(free & ~free_first);
  assign free_third = lowest(free & ~free_first & ~free_second);

  // The take decisions count free entries in parallel rather than through
  // the lowest-bit chains, which only steer the slots
  assign free_any = |free;

  always @* begin
    free_two = 1'b0;
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      if (free[entry] && |(free & ~({MSHRS{1'b1}} >> (MSHRS - 1 - entry)))) free_two = 1'b1;
    end
  end

  assign dm0_take = dm0_valid && !dm0_held && free_any && !dm0_set_full;
  assign dm0_slot = free_first;
  assign dm1_take = dm1_valid && !dm1_held && !(dm0_valid && (dm1_line == dm0_line)) &&
      !dm1_set_full && (dm0_take ? free_two : free_any);
  assign dm1_slot = dm0_take ? free_second : free_first;
  assign dm_no_room = (dm0_valid && !dm0_held && !dm0_take) ||
      (dm1_valid && !dm1_held && !(dm0_valid && (dm1_line == dm0_line)) && !dm1_take);
  assign pf_slot = (dm0_take && dm1_take) ? free_third :
      (dm0_take || dm1_take) ? free_second : free_first;
  assign pf_take = pf_valid && !pf_held && !(dm0_valid && (pf_line == dm0_line)) &&
      !(dm1_valid && (pf_line == dm1_line)) && !pf_set_busy &&
      ((dm0_take && dm1_take) ? (|free_third) : (dm0_take || dm1_take) ? free_two : free_any);

  generate
    for (idx = 0; idx < MSHRS; idx = idx + 1) begin : g_alloc
      assign alloc[idx] = (dm0_take && dm0_slot[idx]) || (dm1_take && dm1_slot[idx]) ||
          (pf_take && pf_slot[idx]);
    end
  endgenerate

  // The prefetch side sees a registered copy of the free-entry check, which
  // keeps the entry state off its queue. A prefetch that loses the last
  // entry to a demand miss in the same cycle is dropped.
  assign pf_room_next = rst || !(&((valid & ~retire) | alloc));

  // For the port's registered ready, guesses that leave the line compares
  // out: every miss of the cycle is taken to allocate, only a drop frees an
  // MSHR, and a demand miss misses its room whenever it might. Each guess
  // only ever errs towards a full file.
  wire free_many = |lowest(free & ~free_first & ~free_second & ~free_third);
  wire [1:0] asks = {1'b0, dm0_valid} + {1'b0, dm1_valid} + {1'b0, pf_valid};

  assign pf_room_soon = rst || (|drop_sel) ||
      ((asks == 2'd0) ? free_any : (asks == 2'd1) ? free_two :
       (asks == 2'd2) ? (|free_third) : free_many);
  assign dm_no_room_soon = (dm0_valid && (dm0_set_full || !free_any)) ||
      (dm1_valid && (dm1_set_full || !(dm0_valid ? free_two : free_any)));

  always @(posedge clk) begin
    room_reg <= pf_room_next;
  end

  assign pf_room = room_reg;

  // Read address register. With no older read waiting, it takes the first
  // requester of this cycle, which always allocates the lowest free entry.
  // Otherwise it takes the lowest entry still to send. An entry counts as
  // sent once its read is in the register.
  assign quiet_done = (quiet_reg == RESET_QUIET);
  assign new_line = dm0_valid ? dm0_line : dm1_valid ? dm1_line : pf_line;
  assign new_half = dm0_valid ? dm0_half : dm1_valid ? dm1_half : 1'b0;
  assign new_take = dm0_valid ? dm0_take : dm1_valid ? dm1_take : pf_take;
  assign ar_pending = valid & ~sent;
  assign ar_waiting = |ar_pending;
  assign ar_pick = lowest(ar_pending);
  assign ar_free = !ar_valid_reg || axi_arready;
  assign ar_load = quiet_done && ar_free && ar_waiting;
  assign ar_new = quiet_done && ar_free && !ar_waiting && new_take;
  assign ar_sel = ar_load ? ar_pick : ar_new ? free_first : {MSHRS{1'b0}};

  // We issue no read for RESET_QUIET cycles after reset, so that replies to
  // reads from before the reset drain before their IDs are used again. The
  // predictor's sweep after reset is longer, so demand never waits for it.
  always @(posedge clk) begin
    if (rst) quiet_reg <= {QUIET_W{1'b0}};
    else if (!quiet_done) quiet_reg <= quiet_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (rst) ar_valid_reg <= 1'b0;
    else if (ar_free) ar_valid_reg <= ar_load || ar_new;
  end

  // ID and address load whenever the register may change, picked by
  // registers alone, so the allocation decision reaches only the valid bit
  always @(posedge clk) begin
    if (ar_free) begin
      ar_id_reg <= ar_waiting ? encode(ar_pick) : encode(free_first);
      ar_addr_reg <= ar_waiting ? {ar_line, |(ar_pick & half), {OFFSET_W{1'b0}}} :
          {new_line, new_half, {OFFSET_W{1'b0}}};
    end
  end

  assign axi_arvalid = ar_valid_reg && !rst;
  assign axi_arid = ar_id_reg;
  assign axi_araddr = ar_addr_reg;
  assign axi_arlen = 8'd1;
  assign axi_arsize = `BR_AXI_SIZE_32B;
  assign axi_arburst = `BR_AXI_BURST_WRAP;

  // Read data channel. Beats for an ID that no entry is waiting on are
  // taken and dropped, such as replies to reads issued before a reset.
  assign axi_rready = !rst;
  assign beat_fire = axi_rvalid && axi_rready;
  assign beat_error = (axi_rresp == `BR_AXI_RESP_SLVERR) || (axi_rresp == `BR_AXI_RESP_DECERR);

  generate
    for (idx = 0; idx < MSHRS; idx = idx + 1) begin : g_beat
      assign beat_hit[idx] = beat_fire && (axi_rid == idx) && valid[idx] && sent[idx] && !done[idx];
    end
  endgenerate

  // Completion. An empty fill register takes the oldest waiting line, else
  // the line whose second beat arrives, and its entry frees in that cycle. A
  // line that cannot enter waits in its entry. Poisoned and failed lines
  // retire from their entries as drops.
  assign fill_cand = valid & done & ~poisoned & ~err;
  assign fill_sel = lowest(fill_cand);
  assign arrive_cand = beat_hit & beat_seen & ~poisoned & ~err & {MSHRS{axi_rlast && !beat_error}};
  assign stage_pick = (|fill_cand) ? fill_sel : arrive_cand;
  assign fill_load = !fill_valid_reg && (|stage_pick);
  assign fill_from_beat = !(|fill_cand);
  assign fill_pending = fill_valid_reg || (|fill_cand);
  assign fill_req = fill_valid_reg;
  assign fill_poisoned = fill_poison_reg;
  assign release_valid = fill_load;
  assign drop_cand = valid & done & (poisoned | err);
  assign drop_sel = lowest(drop_cand);
  assign drop_valid = |drop_cand;
  assign drop_err = |(drop_sel & err & ~poisoned);

  // The arriving line is selected by the beat's ID alone, so the victim
  // search does not wait for the rest of the beat checks
  generate
    for (idx = 0; idx < MSHRS; idx = idx + 1) begin : g_source
      assign source_sel[idx] = fill_from_beat ? (axi_rid == idx) : fill_sel[idx];
    end
  endgenerate

  always @* begin
    pending_line = {`BR_LADDR_W{1'b0}};
    arrive_line = {`BR_LADDR_W{1'b0}};
    source_first = {`BR_WIN_W{1'b0}};
    source_half = 1'b0;
    pending_second = {`BR_WIN_W{1'b0}};
    drop_line_mux = {`BR_LADDR_W{1'b0}};
    ar_line = {`BR_LADDR_W{1'b0}};
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      if (fill_sel[entry]) begin
        pending_line   = lines[entry*`BR_LADDR_W+:`BR_LADDR_W];
        pending_second = datas[entry*`BR_LINE_W+`BR_WIN_W+:`BR_WIN_W];
      end
      if (axi_rid == entry[`BR_AXI_ID_W-1:0]) arrive_line = lines[entry*`BR_LADDR_W+:`BR_LADDR_W];
      if (source_sel[entry]) begin
        source_first = datas[entry*`BR_LINE_W+:`BR_WIN_W];
        source_half  = half[entry];
      end
      if (drop_sel[entry]) drop_line_mux = lines[entry*`BR_LADDR_W+:`BR_LADDR_W];
      if (ar_pick[entry]) ar_line = lines[entry*`BR_LADDR_W+:`BR_LADDR_W];
    end
    fill_line_mux = fill_from_beat ? arrive_line : pending_line;
  end

  assign fill_line = fill_line_reg;
  assign fill_array_line = fill_array_line_reg;
  assign fill_way = fill_way_reg;

  // Entries and the fill register keep their beats in arrival order, and the
  // line is put in address order behind the fill register
  assign fill_data = fill_half_reg ?
      {fill_data_reg[`BR_WIN_W-1:0], fill_data_reg[`BR_LINE_W-1:`BR_WIN_W]} : fill_data_reg;
  assign drop_line = drop_line_mux;

  // Fill register, loaded only while empty. A probe of its line or fence.i
  // poisons it, also in the cycle it loads, and a poisoned line is still
  // written but left invalid.
  always @(posedge clk) begin
    if (rst) fill_valid_reg <= 1'b0;
    else if (fill_load) fill_valid_reg <= 1'b1;
    else if (fill_ack) fill_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst) fill_poison_reg <= 1'b0;
    else if (fill_load)
      fill_poison_reg <= fence_valid || (probe_valid && |(stage_pick & probe_match));
    else fill_poison_reg <= fill_poison_reg || fence_valid || fill_probed;
  end

  // An empty fill register loads every cycle, so the beat checks reach only
  // its valid bit. The arrays take the line from a copy that loads with the
  // line alone, which keeps the tag write's large load off the miss
  // compares.
  always @(posedge clk) begin
    if (!fill_valid_reg) begin
      fill_line_reg <= fill_line_mux;
      fill_half_reg <= source_half;
      fill_data_reg <= {fill_from_beat ? axi_rdata : pending_second, source_first};
    end
  end

  always @(posedge clk) begin
    if (fill_load) fill_array_line_reg <= fill_line_mux;
  end

  // Victim choice from registers: the set of the line whose first beat came
  // in the last cycle, masked by the ways that other lines in flight to it
  // have taken. A line whose last beat follows its first at once takes the
  // way as it is chosen.
  always @(posedge clk) begin
    if (rst) victim_req_reg <= {MSHRS{1'b0}};
    else victim_req_reg <= beat_hit & ~beat_seen;
  end

  always @(posedge clk) begin
    if (rst) victim_set_reg <= {`BR_IC_SET_W{1'b0}};
    else victim_set_reg <= arrive_line[`BR_IC_SET_W-1:0];
  end

  assign victim_set = victim_set_reg;

  always @* begin
    victim_mask = {`BR_IC_WAYS{1'b0}};
    stage_way   = {`BR_IC_WAY_W{1'b0}};
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      if (way_valid[entry] && (lines[entry*`BR_LADDR_W+:`BR_IC_SET_W] == victim_set_reg))
        victim_mask = victim_mask |
            ({{(`BR_IC_WAYS - 1) {1'b0}}, 1'b1} << ways[entry*`BR_IC_WAY_W+:`BR_IC_WAY_W]);
      if (stage_pick[entry]) stage_way = stage_way | ways[entry*`BR_IC_WAY_W+:`BR_IC_WAY_W];
    end
    if (fill_valid_reg && (fill_set == victim_set_reg))
      victim_mask = victim_mask | ({{(`BR_IC_WAYS - 1) {1'b0}}, 1'b1} << fill_way_reg);
  end

  always @(posedge clk) begin
    if (fill_load) fill_way_reg <= (|(stage_pick & victim_req_reg)) ? victim_way : stage_way;
  end

  // Entries. A free entry keeps its flags clear, so of the entry state only
  // the valid and sent bits and the line wait for the allocation decision.
  generate
    for (idx = 0; idx < MSHRS; idx = idx + 1) begin : g_entry
      reg valid_reg;
      reg sent_reg;
      reg beat_reg;
      reg done_reg;
      reg poison_reg;
      reg err_reg;
      reg half_reg;
      reg way_valid_reg;
      reg [`BR_IC_WAY_W-1:0] way_reg;
      reg [`BR_LADDR_W-1:0] line_reg;
      reg [`BR_LINE_W-1:0] data_reg;
      wire poison;

      assign retire[idx] = (fill_load && stage_pick[idx]) || drop_sel[idx];
      assign poison = (probe_valid && probe_match[idx]) || (fence_valid && valid_reg);

      always @(posedge clk) begin
        if (rst) valid_reg <= 1'b0;
        else if (valid_reg) valid_reg <= !retire[idx];
        else valid_reg <= alloc[idx];
      end

      always @(posedge clk) begin
        if (rst) sent_reg <= 1'b0;
        else if (!valid_reg) sent_reg <= ar_sel[idx];
        else if (ar_sel[idx]) sent_reg <= 1'b1;
      end

      always @(posedge clk) begin
        if (rst || !valid_reg) begin
          beat_reg   <= 1'b0;
          done_reg   <= 1'b0;
          poison_reg <= 1'b0;
          err_reg    <= 1'b0;
        end else begin
          if (beat_hit[idx]) begin
            beat_reg <= 1'b1;
            if (axi_rlast) done_reg <= 1'b1;
            if (beat_error) err_reg <= 1'b1;
          end
          if (poison) poison_reg <= 1'b1;
        end
      end

      // Line and data are not reset
      always @(posedge clk) begin
        if (dm0_take && dm0_slot[idx]) begin
          line_reg <= dm0_line;
          half_reg <= dm0_half;
        end else if (dm1_take && dm1_slot[idx]) begin
          line_reg <= dm1_line;
          half_reg <= dm1_half;
        end else if (pf_take && pf_slot[idx]) begin
          line_reg <= pf_line;
          half_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (beat_hit[idx]) begin
          if (beat_reg) data_reg[`BR_LINE_W-1:`BR_WIN_W] <= axi_rdata;
          else data_reg[`BR_WIN_W-1:0] <= axi_rdata;
        end
      end

      // Victim way, held until the entry retires
      always @(posedge clk) begin
        if (rst || retire[idx] || !valid_reg) way_valid_reg <= 1'b0;
        else if (victim_req_reg[idx]) way_valid_reg <= 1'b1;
      end

      always @(posedge clk) begin
        if (victim_req_reg[idx]) way_reg <= victim_way;
      end

      assign valid[idx] = valid_reg;
      assign sent[idx] = sent_reg;
      assign done[idx] = done_reg;
      assign poisoned[idx] = poison_reg;
      assign err[idx] = err_reg;
      assign half[idx] = half_reg;
      assign beat_seen[idx] = beat_reg;
      assign way_valid[idx] = way_valid_reg;
      assign ways[idx*`BR_IC_WAY_W+:`BR_IC_WAY_W] = way_reg;
      assign lines[idx*`BR_LADDR_W+:`BR_LADDR_W] = line_reg;
      assign datas[idx*`BR_LINE_W+:`BR_LINE_W] = data_reg;
    end
  endgenerate

  assign mshr_valid = valid;
  assign mshr_poisoned = poisoned;
  assign mshr_lines = lines;
  assign mshr_way_valid = way_valid;
  assign mshr_ways = ways;

endmodule
