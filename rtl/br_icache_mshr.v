`include "br_defs.vh"

// Miss status holding registers and the AXI read master of the instruction
// cache. Entry i owns AXI ID i and sends its read in the cycle it allocates,
// when no older read is waiting. It collects the two beats of its line and
// then either offers the line for a fill or, when poisoned or failed, retires
// on its own. The fill's victim way is chosen in the cycle after the first
// beat, away from the ways that other lines in flight to that set have
// taken. At most as many lines as a set has ways are in flight to one set,
// so a way is always left. A line enters the fill stage as its last beat
// arrives, or later when the stage is busy, and the entry frees with the fill
// write. Up to two demand misses and one prefetch allocate per cycle, demand
// first, and each of them first checks that no entry already holds its line
// and that its set has room.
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

    // Prefetch
    input  wire                   pf_valid,
    input  wire [`BR_LADDR_W-1:0] pf_line,
    output wire                   pf_room,
    output wire                   pf_room_next,

    // Set occupancy for the next cycle's misses
    input  wire [`BR_IC_SET_W-1:0] dm_next_set,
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

    // Completed line for the arrays
    output wire                    fill_pending,
    output wire                    fill_req,
    output wire [`BR_IC_WAY_W-1:0] fill_way,
    output wire [ `BR_LADDR_W-1:0] fill_line,
    output reg  [  `BR_LINE_W-1:0] fill_data,
    input  wire                    fill_ack,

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

  reg [MSHRS-1:0] stage_reg;
  reg [`BR_LADDR_W-1:0] stage_line_reg;
  reg [`BR_IC_WAY_W-1:0] fill_way_reg;
  reg [MSHRS-1:0] victim_req_reg;
  reg [`BR_IC_SET_W-1:0] victim_set_reg;
  reg [`BR_IC_WAY_W-1:0] stage_way;
  reg ar_hold_reg;
  reg [`BR_AXI_ID_W-1:0] ar_id_reg;
  reg [`BR_PA_W-1:0] ar_addr_reg;
  reg [QUIET_W-1:0] quiet_reg;
  reg room_reg;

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
  wire [MSHRS-1:0] stay;
  wire [MSHRS-1:0] entry_full;
  wire [MSHRS-1:0] entry_near;
  wire [MSHRS-1:0] dm0_next_match;
  wire [MSHRS-1:0] dm1_next_match;
  wire [MSHRS-1:0] pf_hold_match;
  wire [MSHRS-1:0] pf_next_match;
  wire [`BR_IC_SET_W-1:0] dm0_set;
  wire [`BR_IC_SET_W-1:0] dm1_set;
  wire [`BR_IC_SET_W-1:0] pf_set;
  wire pf_full_next;
  wire pf_near_next;
  reg dm0_full_reg;
  reg dm1_full_reg;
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
  wire ar_direct;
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
  wire stage_live;
  wire stage_load;
  wire [MSHRS-1:0] drop_cand;
  wire [MSHRS-1:0] drop_sel;
  reg [`BR_LADDR_W-1:0] fill_line_mux;
  reg [`BR_LADDR_W-1:0] pending_line;
  reg [`BR_LADDR_W-1:0] arrive_line;
  reg [`BR_LADDR_W-1:0] drop_line_mux;
  reg [`BR_LADDR_W-1:0] ar_line;

  integer entry;

  function [MSHRS-1:0] lowest;
    input [MSHRS-1:0] bits;
    begin
      lowest = bits & (~bits + 1'b1);
    end
  endfunction

  // Entries and the three misses of a cycle
  function [COUNT_W-1:0] count_ones;
    input [MSHRS+2:0] bits;
    integer i;
    begin
      count_ones = {COUNT_W{1'b0}};
      for (i = 0; i < MSHRS + 3; i = i + 1) begin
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

  // Line matches
  genvar idx;
  generate
    for (idx = 0; idx < MSHRS; idx = idx + 1) begin : g_match
      assign dm0_match[idx] = valid[idx] && (lines[idx*`BR_LADDR_W+:`BR_LADDR_W] == dm0_line);
      assign dm1_match[idx] = valid[idx] && (lines[idx*`BR_LADDR_W+:`BR_LADDR_W] == dm1_line);
      assign pf_match[idx] = valid[idx] && (lines[idx*`BR_LADDR_W+:`BR_LADDR_W] == pf_line);
      assign probe_match[idx] = valid[idx] && (lines[idx*`BR_LADDR_W+:`BR_LADDR_W] == probe_line);
    end
  endgenerate

  // Set occupancy, judged a cycle ahead. For the set of every entry we count
  // the entries that stay and every miss that may allocate in this cycle,
  // which is never less than the lines in flight to that set in the next
  // cycle. An entry that retires with its fill write counts as staying,
  // because the fill's cycle depends on the demand port, which arrives late.
  // A set with fewer than five entries never counts 8, so the late set of
  // the lookup in F1 is only compared with the entries' own sets, and the
  // demand misses in F2 read a register. The prefetch flags are for the line
  // that the allocation stage holds next. A demand miss counts against a
  // prefetch of the same cycle whether or not it allocates.
  assign stay = valid & ~drop_sel;
  assign dm0_set = dm0_line[`BR_IC_SET_W-1:0];
  assign dm1_set = dm1_line[`BR_IC_SET_W-1:0];
  assign pf_set = pf_line[`BR_IC_SET_W-1:0];

  generate
    for (idx = 0; idx < MSHRS; idx = idx + 1) begin : g_set_count
      wire [`BR_IC_SET_W-1:0] entry_set = lines[idx*`BR_LADDR_W+:`BR_IC_SET_W];
      wire [`BR_IC_SET_W-1:0] entry_prev_set = entry_set - 1'b1;
      wire [MSHRS-1:0] same_set;
      wire [2:0] arrive;
      wire [COUNT_W-1:0] count;
      genvar other;

      for (other = 0; other < MSHRS; other = other + 1) begin : g_other
        assign same_set[other] = stay[other] &&
            (lines[other*`BR_LADDR_W+:`BR_IC_SET_W] == entry_set);
      end

      assign arrive = {
        dm0_valid && (dm0_set == entry_set),
        dm1_valid && (dm1_set == entry_set),
        pf_valid && (pf_set == entry_set)
      };
      assign count = count_ones({same_set, arrive});
      assign entry_full[idx] = stay[idx] && (count >= SET_LIMIT);
      assign entry_near[idx] = stay[idx] && (count >= SET_LIMIT - 1'b1);

      assign dm0_next_match[idx] = (entry_set == dm_next_set);
      assign dm1_next_match[idx] = (entry_prev_set == dm_next_set);
      assign pf_hold_match[idx] = (entry_set == pf_set);
      assign pf_next_match[idx] = (entry_set == pf_next_set);
    end
  endgenerate

  assign pf_full_next = pf_advance ? |(entry_full & pf_next_match) : |(entry_full & pf_hold_match);
  assign pf_near_next = pf_advance ? |(entry_near & pf_next_match) : |(entry_near & pf_hold_match);

  always @(posedge clk) begin
    if (rst) begin
      dm0_full_reg <= 1'b0;
      dm1_full_reg <= 1'b0;
      pf_full_reg  <= 1'b0;
      pf_near_reg  <= 1'b0;
    end else begin
      dm0_full_reg <= |(entry_full & dm0_next_match);
      dm1_full_reg <= |(entry_full & dm1_next_match);
      pf_full_reg  <= pf_full_next;
      pf_near_reg  <= pf_near_next;
    end
  end

  assign dm0_set_full = dm0_full_reg;
  assign dm1_set_full = dm1_full_reg;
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

  assign dm0_take = dm0_valid && !(|dm0_match) && free_any && !dm0_set_full;
  assign dm0_slot = free_first;
  assign dm1_take = dm1_valid && !(|dm1_match) && !(dm0_valid && (dm1_line == dm0_line)) &&
      !dm1_set_full && (dm0_take ? free_two : free_any);
  assign dm1_slot = dm0_take ? free_second : free_first;
  assign dm_no_room = (dm0_valid && !(|dm0_match) && !dm0_take) ||
      (dm1_valid && !(|dm1_match) && !(dm0_valid && (dm1_line == dm0_line)) && !dm1_take);
  assign pf_slot = (dm0_take && dm1_take) ? free_third :
      (dm0_take || dm1_take) ? free_second : free_first;
  assign pf_take = pf_valid && !(|pf_match) && !(dm0_valid && (pf_line == dm0_line)) &&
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

  always @(posedge clk) begin
    room_reg <= pf_room_next;
  end

  assign pf_room = room_reg;

  // Read address channel. With no older read waiting, the first requester
  // of this cycle offers its read directly, which always allocates the
  // lowest free entry. Every other read goes out from the hold registers: a
  // direct read that was not taken, or the oldest entry still to send, loaded
  // as the registers free up.
  assign quiet_done = (quiet_reg == RESET_QUIET);
  assign new_line = dm0_valid ? dm0_line : dm1_valid ? dm1_line : pf_line;
  assign new_half = dm0_valid ? dm0_half : dm1_valid ? dm1_half : 1'b0;
  assign new_take = dm0_valid ? dm0_take : dm1_valid ? dm1_take : pf_take;
  assign ar_pending = valid & ~sent;
  assign ar_waiting = |ar_pending;
  assign ar_pick = lowest(ar_pending);
  assign ar_direct = quiet_done && !ar_hold_reg && !ar_waiting && new_take;
  assign ar_load = quiet_done && ar_waiting && (!ar_hold_reg || axi_arready);
  assign ar_sel = ar_direct ? free_first : ar_load ? ar_pick : {MSHRS{1'b0}};

  // We issue no read for RESET_QUIET cycles after reset, so that replies to
  // reads from before the reset drain before their IDs are used again. The
  // predictor's sweep after reset is longer, so demand never waits for it.
  always @(posedge clk) begin
    if (rst) quiet_reg <= {QUIET_W{1'b0}};
    else if (!quiet_done) quiet_reg <= quiet_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (rst) ar_hold_reg <= 1'b0;
    else if (ar_direct) ar_hold_reg <= !axi_arready;
    else if (ar_load) ar_hold_reg <= 1'b1;
    else if (axi_arready) ar_hold_reg <= 1'b0;
  end

  // The hold registers load whenever they may change, picked by registers
  // alone, so the allocation decision reaches only their valid bit
  always @(posedge clk) begin
    if (!ar_hold_reg || axi_arready) begin
      ar_id_reg <= ar_waiting ? encode(ar_pick) : encode(free_first);
      ar_addr_reg <= ar_waiting ? {ar_line, |(ar_pick & half), {OFFSET_W{1'b0}}} :
          {new_line, new_half, {OFFSET_W{1'b0}}};
    end
  end

  assign axi_arvalid = (ar_hold_reg || ar_direct) && !rst;
  assign axi_arid = ar_hold_reg ? ar_id_reg : encode(free_first);
  assign axi_araddr = ar_hold_reg ? ar_addr_reg : {new_line, new_half, {OFFSET_W{1'b0}}};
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

  // Completion. The staged entry is offered until it fills, or leaves the
  // stage when a probe or fence.i poisons it and then retires as a drop.
  assign fill_cand = valid & done & ~poisoned & ~err;
  assign fill_sel = lowest(fill_cand);
  assign arrive_cand = beat_hit & ~poisoned & ~err & {MSHRS{axi_rlast}};
  assign stage_pick = (|fill_cand) ? fill_sel : arrive_cand;
  assign stage_live = |(stage_reg & valid & ~poisoned & ~err);
  assign fill_pending = |fill_cand;
  assign stage_load = !stage_live && (|stage_pick);
  assign fill_req = stage_live;
  assign drop_cand = valid & done & (poisoned | err);
  assign drop_sel = lowest(drop_cand);
  assign drop_valid = |drop_cand;
  assign drop_err = |(drop_sel & err & ~poisoned);

  // The arriving line is selected by the beat's ID alone, so the victim
  // search does not wait for the rest of the beat checks
  always @* begin
    pending_line = {`BR_LADDR_W{1'b0}};
    arrive_line = {`BR_LADDR_W{1'b0}};
    fill_data = {`BR_LINE_W{1'b0}};
    drop_line_mux = {`BR_LADDR_W{1'b0}};
    ar_line = {`BR_LADDR_W{1'b0}};
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      if (fill_sel[entry]) pending_line = lines[entry*`BR_LADDR_W+:`BR_LADDR_W];
      if (axi_rid == entry[`BR_AXI_ID_W-1:0]) arrive_line = lines[entry*`BR_LADDR_W+:`BR_LADDR_W];
      if (stage_reg[entry]) fill_data = datas[entry*`BR_LINE_W+:`BR_LINE_W];
      if (drop_sel[entry]) drop_line_mux = lines[entry*`BR_LADDR_W+:`BR_LADDR_W];
      if (ar_pick[entry]) ar_line = lines[entry*`BR_LADDR_W+:`BR_LADDR_W];
    end
    fill_line_mux = (|fill_cand) ? pending_line : arrive_line;
  end

  assign fill_line = stage_line_reg;
  assign fill_way  = fill_way_reg;
  assign drop_line = drop_line_mux;

  // Fill stage, loaded only while empty
  always @(posedge clk) begin
    if (rst) stage_reg <= {MSHRS{1'b0}};
    else if (!stage_live) stage_reg <= stage_pick;
    else if (fill_ack) stage_reg <= {MSHRS{1'b0}};
  end

  always @(posedge clk) begin
    if (stage_load) stage_line_reg <= fill_line_mux;
  end

  // Victim choice from registers: the set of the line whose first beat came
  // in the last cycle, masked by the ways that other entries have taken in
  // it. A line whose last beat follows its first at once takes the way as it
  // is chosen.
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
  end

  always @(posedge clk) begin
    if (stage_load) fill_way_reg <= (|(stage_pick & victim_req_reg)) ? victim_way : stage_way;
  end

  // Entries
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
      wire alloc_dm0;
      wire alloc_dm1;
      wire alloc_pf;
      wire poison;
      wire beat_half;

      assign alloc_dm0 = dm0_take && dm0_slot[idx];
      assign alloc_dm1 = dm1_take && dm1_slot[idx];
      assign alloc_pf = pf_take && pf_slot[idx];
      assign retire[idx] = (fill_ack && stage_reg[idx]) || drop_sel[idx];
      assign poison = (probe_valid && probe_match[idx]) || (fence_valid && valid_reg);
      assign beat_half = half_reg ^ beat_reg;

      always @(posedge clk) begin
        if (rst || retire[idx]) begin
          valid_reg  <= 1'b0;
          sent_reg   <= 1'b0;
          beat_reg   <= 1'b0;
          done_reg   <= 1'b0;
          poison_reg <= 1'b0;
          err_reg    <= 1'b0;
        end else if (alloc_dm0 || alloc_dm1 || alloc_pf) begin
          valid_reg  <= 1'b1;
          sent_reg   <= ar_sel[idx];
          beat_reg   <= 1'b0;
          done_reg   <= 1'b0;
          poison_reg <= 1'b0;
          err_reg    <= 1'b0;
        end else begin
          if (ar_sel[idx]) sent_reg <= 1'b1;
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
        if (alloc_dm0) begin
          line_reg <= dm0_line;
          half_reg <= dm0_half;
        end else if (alloc_dm1) begin
          line_reg <= dm1_line;
          half_reg <= dm1_half;
        end else if (alloc_pf) begin
          line_reg <= pf_line;
          half_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (beat_hit[idx]) begin
          if (beat_half) data_reg[`BR_LINE_W-1:`BR_WIN_W] <= axi_rdata;
          else data_reg[`BR_WIN_W-1:0] <= axi_rdata;
        end
      end

      // Victim way, held until the entry retires
      always @(posedge clk) begin
        if (rst || retire[idx] || alloc[idx]) way_valid_reg <= 1'b0;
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
