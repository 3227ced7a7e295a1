// Micro-op cache: 32 sets of 8 lines of 8 micro-ops, virtually indexed and
// tagged, with tags in flops and micro-ops in two data macros. A fetch
// lookup matches in U1, reads both macros in U2 and offers the line in U3,
// where three hold registers wait for br_sel. Lines from the fill builder are
// written when U2 does not read, over the RRIP victim among ordinary lines.
`include "br_defs.vh"

module br_uoc (
    input wire clk,
    input wire rst,

    input wire [`BR_PRIV_W-1:0] priv,
    input wire                  enable,

    // U1 fetch lookup
    input  wire                    ul_valid,
    input  wire [    `BR_VA_W-1:0] ul_pc,
    output wire                    ul_ready,
    output wire                    ul_hit,
    output wire [`BR_UOC_VB_W-1:0] ul_vb,

    // U3 line out
    output wire                              ud_valid,
    output wire [              `BR_VA_W-1:0] ud_pc,
    output wire [       `BR_UOC_COUNT_W-1:0] ud_count,
    output wire [`BR_UOC_UOPS*`BR_UOP_W-1:0] ud_uop,
    input  wire                              ud_ready,
    input  wire                              ud_flush,

    // Probe lookups
    input  wire                    pp0_valid,
    input  wire [    `BR_VA_W-1:0] pp0_pc,
    output wire                    pp0_hit,
    output wire [`BR_UOC_VB_W-1:0] pp0_vb,
    input  wire                    pp1_valid,
    input  wire [    `BR_VA_W-1:0] pp1_pc,
    output wire                    pp1_hit,
    output wire [`BR_UOC_VB_W-1:0] pp1_vb,

    // Fill builder input from D4
    input  wire [          `BR_DEC_WIDTH-1:0] fbo_valid,
    input  wire [`BR_DEC_WIDTH*`BR_UOP_W-1:0] fbo_uop,
    input  wire [ `BR_DEC_WIDTH*`BR_VA_W-1:0] fbo_pc,
    input  wire [          `BR_DEC_WIDTH-1:0] fbo_taken,
    input  wire [          `BR_DEC_WIDTH-1:0] fbo_entry,
    input  wire [          `BR_DEC_WIDTH-1:0] fbo_cacheable,
    output wire                               nocache_all,

    // Invalidation and flushes
    input wire                     inv_valid,
    input wire [`BR_UOC_SET_W-2:0] inv_line,
    input wire                     inv_done,
    input wire                     flush_all,

    // Prioritization
    input  wire                              prio_valid,
    output wire                              prio_ready,
    input  wire [           `BR_WADDR_W-1:0] prio_win,
    input  wire [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_windows,
    input  wire [        `BR_UOC_COST_W-1:0] prio_cost,
    input  wire [    `BR_UOC_PRIO_CAP_W-1:0] prio_cap,
    input  wire [   `BR_UOC_HALF_LIFE_W-1:0] half_life,

    // Event counters
    output wire       cnt_lookups,
    output wire       cnt_hits,
    output wire [3:0] cnt_fill_lines,
    output wire [1:0] cnt_fill_full,
    output wire [1:0] cnt_fill_flushed
);

  localparam SETS = `BR_UOC_SETS;
  localparam WAYS = `BR_UOC_WAYS;
  localparam LINES = SETS * WAYS;
  localparam SW = `BR_UOC_SET_W;
  localparam WW = `BR_UOC_WAY_W;
  localparam TW = `BR_UOC_TAG_W;
  localparam EW = `BR_UOC_EOFF_W;
  localparam PRW = `BR_PRIV_W;
  localparam RRW = `BR_UOC_RRIP_W;
  localparam VBW = `BR_UOC_VB_W;
  localparam CSW = `BR_UOC_COST_W;
  localparam UW = `BR_UOP_W;
  localparam VW = `BR_VA_W;
  localparam CNTW = `BR_UOC_COUNT_W;
  localparam LINE_W = `BR_UOC_LINE_W;
  localparam HALF_W = LINE_W / 2;
  localparam HOLDS = 3;

  // Tags
  reg     [    LINES-1:0] valid_reg;
  reg     [ LINES*TW-1:0] tag_reg;
  reg     [ LINES*EW-1:0] eoff_reg;
  reg     [LINES*PRW-1:0] priv_reg;
  reg     [LINES*RRW-1:0] rrip_reg;
  reg     [LINES*VBW-1:0] vb_reg;
  reg     [LINES*CSW-1:0] cost_reg;

  // Sets cleared this cycle. A probe of line L clears the sets of its two
  // windows and of the window before, whose lines can run into L.
  wire    [       SW-2:0] inv_before = inv_line - 1'b1;
  reg     [     SETS-1:0] flush_sets;
  integer                 f;
  always @(*) begin
    for (f = 0; f < SETS; f = f + 1) begin
      flush_sets[f] = !rst && inv_valid && ((f[SW-1:1] == inv_line) || ((f[SW-1:1] == inv_before) && f[0]));
    end
  end
  wire flush_every = !rst && flush_all;
  wire probe_now = !rst && inv_valid;

  // Probe test for one set
  function probed;
    input [SW-1:0] set;
    input valid;
    input [3:0] line;
    input [3:0] below;
    begin
      probed = valid && ((set[SW-1:1] == line) || ((set[SW-1:1] == below) && set[0]));
    end
  endfunction

  // br_dec marks every window it holds one cycle after an acknowledgement
  // or a flush, because the mark comes from a flop. Beats that leave D4 in
  // that cycle are not marked yet, so the probe stays open for one more
  // cycle and the builder drops what they touch.
  reg        nocache_reg;
  reg  [1:0] probe_count_reg;
  wire       probe_open = inv_valid || inv_done || (probe_count_reg != 2'd0) || nocache_reg;
  always @(posedge clk) begin
    if (rst) begin
      nocache_reg     <= 1'b0;
      probe_count_reg <= 2'd0;
    end else begin
      nocache_reg <= inv_done || flush_all;
      probe_count_reg <= probe_count_reg + {1'b0, inv_valid} - {1'b0, inv_done && (probe_count_reg != 2'd0)};
    end
  end

  assign nocache_all = nocache_reg;

  // Lookups
  wire [  WAYS-1:0] ul_match;
  wire [  WAYS-1:0] pp0_match;
  wire [  WAYS-1:0] pp1_match;
  wire [  WAYS-1:0] fill_match;
  wire              fh_valid;
  wire [    VW-1:0] fh_pc;
  wire [   PRW-1:0] fh_priv;
  wire [   VBW-1:0] fh_vb;
  wire [LINE_W-1:0] fh_uop;
  wire              fh_pop;
  wire              fn_valid;
  wire [    VW-1:0] fn_pc;
  wire [   PRW-1:0] fn_priv;
  wire              fill_full;
  wire              fill_near;
  wire [  WAYS-1:0] next_match;
  wire [   VBW-1:0] ul_line_vb;
  wire [   VBW-1:0] pp0_line_vb;
  wire [   VBW-1:0] pp1_line_vb;

  // Lines valid at the current privilege, shared by the three port lookups
  wire [ LINES-1:0] live;
  genvar lv;
  generate
    for (lv = 0; lv < LINES; lv = lv + 1) begin : g_live
      assign live[lv] = valid_reg[lv] && (priv_reg[PRW*lv+:PRW] == priv);
    end
  endgenerate

  br_uoc_lookup u_lookup_ul (
      .live_all(live),
      .tag_all (tag_reg),
      .eoff_all(eoff_reg),
      .vb_all  (vb_reg),
      .pc      (ul_pc[VW-1:1]),
      .match   (ul_match),
      .vb      (ul_line_vb)
  );

  br_uoc_lookup u_lookup_pp0 (
      .live_all(live),
      .tag_all (tag_reg),
      .eoff_all(eoff_reg),
      .vb_all  (vb_reg),
      .pc      (pp0_pc[VW-1:1]),
      .match   (pp0_match),
      .vb      (pp0_line_vb)
  );

  br_uoc_lookup u_lookup_pp1 (
      .live_all(live),
      .tag_all (tag_reg),
      .eoff_all(eoff_reg),
      .vb_all  (vb_reg),
      .pc      (pp1_pc[VW-1:1]),
      .match   (pp1_match),
      .vb      (pp1_line_vb)
  );

  br_uoc_match u_match_fill (
      .valid_all(valid_reg),
      .tag_all  (tag_reg),
      .eoff_all (eoff_reg),
      .priv_all (priv_reg),
      .pc       (fh_pc[VW-1:1]),
      .priv     (fh_priv),
      .match    (fill_match)
  );

  br_uoc_match u_match_next (
      .valid_all(valid_reg),
      .tag_all  (tag_reg),
      .eoff_all (eoff_reg),
      .priv_all (priv_reg),
      .pc       (fn_pc[VW-1:1]),
      .priv     (fn_priv),
      .match    (next_match)
  );

  wire [SW-1:0] ul_set = ul_pc[9:5];
  wire [SW-1:0] pp0_set = pp0_pc[9:5];
  wire [SW-1:0] pp1_set = pp1_pc[9:5];
  wire [SW-1:0] fh_set = fh_pc[9:5];
  wire [SW-1:0] fn_set = fn_pc[9:5];

  // A set cleared this cycle already misses, so no lookup matches a line
  // that is gone before U2 reads it. The enable bit does not gate lookups,
  // because lines planned before it was cleared must still be read.
  wire lookup_on = !rst;
  assign ul_hit = lookup_on && (|ul_match) && !flush_every && !probed(
      ul_set, probe_now, inv_line, inv_before
  );
  assign ul_vb = ul_line_vb;
  assign pp0_hit = lookup_on && (|pp0_match) && !flush_every && !probed(
      pp0_set, probe_now, inv_line, inv_before
  );
  assign pp0_vb = pp0_line_vb;
  assign pp1_hit = lookup_on && (|pp1_match) && !flush_every && !probed(
      pp1_set, probe_now, inv_line, inv_before
  );
  assign pp1_vb = pp1_line_vb;

  // U1 to U3
  reg u2_valid_reg;
  reg [SW-1:0] u2_set_reg;
  reg [WW-1:0] u2_way_reg;
  reg [VW-1:0] u2_pc_reg;
  reg out_valid_reg;
  reg [VW-1:0] out_pc_reg;
  reg [1:0] hold_count_reg;
  reg hold_any_reg;

  // Held lines sit in a ring of three slots with one-hot head and tail. The
  // line at the macro output is written into the tail slot in every cycle
  // it is there, taken or not, so ud_ready moves only the pointers and
  // never reaches the hold flops.
  reg [HOLDS-1:0] hold_head_reg;
  reg [HOLDS-1:0] hold_tail_reg;
  reg [VW-1:0] hold_pc_reg[0:HOLDS-1];
  reg [CNTW-1:0] hold_count_uops_reg[0:HOLDS-1];
  reg [LINE_W-1:0] hold_uop_reg[0:HOLDS-1];

  // Source of the U3 line, one-hot from flops: a hold slot, or the macro
  // output in the top bit
  reg [HOLDS:0] front_reg;
  wire [LINE_W-1:0] ram_rdata;

  // Lines in U2 and U3. With at most two of them when U1 takes a line, every
  // line fits in the hold registers, so none waits at the macro output.
  wire [1:0] occupancy = {1'b0, u2_valid_reg} + {1'b0, out_valid_reg} + hold_count_reg;
  wire lines_room = occupancy != 2'd3;

  // A fill buffer about to overflow takes the macro port first: U1 waits a
  // cycle, so U2 is idle in the next one. Unless the buffer is full, the
  // first lookup after U2 and U3 have drained goes ahead, so a redirect to a
  // hit is not held up.
  assign ul_ready = !rst && lines_room && !fill_full && !(fill_near && (occupancy != 2'd0));

  wire ul_take = ul_valid && ul_ready;
  wire hit_take = ul_take && ul_hit;

  reg [WW-1:0] ul_way;
  integer e;
  always @(*) begin
    ul_way = {WW{1'b0}};
    for (e = 0; e < WAYS; e = e + 1) begin
      if (ul_match[e]) ul_way = e[WW-1:0];
    end
  end

  // A line fills its slots from 0, unused slots are zero, and a cached
  // micro-op always has INSN[1:0] = 2'b11. Bit 0 of the slots is therefore a
  // thermometer code, and the count is the position of its last one, which
  // keeps an adder off the macro output.
  wire [`BR_UOC_UOPS:0] slot_used;
  genvar su;
  generate
    for (su = 0; su < `BR_UOC_UOPS; su = su + 1) begin : g_slot
      assign slot_used[su] = ram_rdata[UW*su];
    end
  endgenerate
  assign slot_used[`BR_UOC_UOPS] = 1'b0;

  reg [CNTW-1:0] out_count;
  integer o;
  always @(*) begin
    out_count = {CNTW{1'b0}};
    for (o = 0; o < `BR_UOC_UOPS; o = o + 1) begin
      if (slot_used[o] && !slot_used[o+1]) out_count = out_count | (o[CNTW-1:0] + 1'b1);
    end
  end

  // The U3 line, from the head slot or the macro output. The PC has its own
  // select, binary coded so that synthesis keeps it apart from front_reg and
  // its 516 loads.
  localparam [1:0] SLOT_OUT = 2'd3;
  reg [1:0] pc_slot_reg;
  reg [VW-1:0] front_pc;
  reg [CNTW-1:0] front_count;
  reg [LINE_W-1:0] front_uop;
  integer h;
  always @(*) begin
    front_pc    = {VW{pc_slot_reg == SLOT_OUT}} & out_pc_reg;
    front_count = {CNTW{front_reg[HOLDS]}} & out_count;
    front_uop   = {LINE_W{front_reg[HOLDS]}} & ram_rdata;
    for (h = 0; h < HOLDS; h = h + 1) begin
      front_pc    = front_pc | ({VW{pc_slot_reg == h[1:0]}} & hold_pc_reg[h]);
      front_count = front_count | ({CNTW{front_reg[h]}} & hold_count_uops_reg[h]);
      front_uop   = front_uop | ({LINE_W{front_reg[h]}} & hold_uop_reg[h]);
    end
  end

  // No reset gate on ud_valid, which would put the reset port on a path
  // into br_sel. Its flops clear at the first reset edge, and br_sel takes
  // no line in reset, so ud_ready is low then.
  assign ud_valid = hold_any_reg || out_valid_reg;
  assign ud_pc    = front_pc;
  assign ud_count = front_count;
  assign ud_uop   = front_uop;
  wire ud_take = ud_valid && ud_ready;

  // The line at the macro output is held unless it leaves now. It never
  // stays there, so the macro port is free for a fill whenever U2 does not
  // read.
  wire hold_pop = ud_take && hold_any_reg;
  wire out_direct = ud_take && !hold_any_reg;
  wire [1:0] hold_left = hold_count_reg - {1'b0, hold_pop};
  wire out_move = out_valid_reg && !out_direct;
  wire [1:0] hold_count_next = hold_left + {1'b0, out_move};
  wire hold_stays = hold_count_reg[1] || (hold_count_reg[0] && !hold_pop);
  wire hold_any_next = hold_stays || out_move;

  wire [HOLDS-1:0] head_step = {hold_head_reg[HOLDS-2:0], hold_head_reg[HOLDS-1]};
  wire [HOLDS-1:0] tail_step = {hold_tail_reg[HOLDS-2:0], hold_tail_reg[HOLDS-1]};
  wire [HOLDS-1:0] head_next = hold_pop ? head_step : hold_head_reg;

  reg [1:0] head_next_slot;
  always @(*) begin
    head_next_slot = 2'd0;
    for (h = 0; h < HOLDS; h = h + 1) if (head_next[h]) head_next_slot = head_next_slot | h[1:0];
  end

  always @(posedge clk) begin
    if (rst || ud_flush) begin
      u2_valid_reg   <= 1'b0;
      out_valid_reg  <= 1'b0;
      hold_count_reg <= 2'd0;
      hold_any_reg   <= 1'b0;
      hold_head_reg  <= {{(HOLDS - 1) {1'b0}}, 1'b1};
      hold_tail_reg  <= {{(HOLDS - 1) {1'b0}}, 1'b1};
      front_reg      <= {1'b1, {HOLDS{1'b0}}};
      pc_slot_reg    <= SLOT_OUT;
    end else begin
      u2_valid_reg   <= 1'b0;
      out_valid_reg  <= u2_valid_reg;
      hold_count_reg <= hold_count_next;
      hold_any_reg   <= hold_any_next;
      hold_head_reg  <= head_next;
      if (out_move) hold_tail_reg <= tail_step;
      front_reg   <= hold_any_next ? {1'b0, head_next} : {1'b1, {HOLDS{1'b0}}};
      pc_slot_reg <= hold_any_next ? head_next_slot : SLOT_OUT;
    end
    if (!rst && hit_take) u2_valid_reg <= 1'b1;
    if (hit_take) begin
      u2_set_reg <= ul_set;
      u2_way_reg <= ul_way;
      u2_pc_reg  <= ul_pc;
    end
    if (u2_valid_reg) out_pc_reg <= u2_pc_reg;

    // With three lines held the line at the macro output is only there if
    // the head leaves now, so the tail slot is always free or being taken.
    for (h = 0; h < HOLDS; h = h + 1) begin
      if (out_valid_reg && hold_tail_reg[h]) begin
        hold_pc_reg[h]         <= out_pc_reg;
        hold_count_uops_reg[h] <= out_count;
        hold_uop_reg[h]        <= ram_rdata;
      end
    end
  end

  // Fill builder
  br_uoc_fill u_fill (
      .clk          (clk),
      .rst          (rst),
      .enable       (enable),
      .priv         (priv),
      .fbo_valid    (fbo_valid),
      .fbo_uop      (fbo_uop),
      .fbo_pc       (fbo_pc),
      .fbo_taken    (fbo_taken),
      .fbo_entry    (fbo_entry),
      .fbo_cacheable(fbo_cacheable),
      .probe_valid  (probe_now),
      .probe_line   (inv_line),
      .flush_all    (flush_every),
      .probe_open   (probe_open),
      .fh_valid     (fh_valid),
      .fh_pc        (fh_pc),
      .fh_priv      (fh_priv),
      .fh_vb        (fh_vb),
      .fh_uop       (fh_uop),
      .fh_pop       (fh_pop),
      .fn_valid     (fn_valid),
      .fn_pc        (fn_pc),
      .fn_priv      (fn_priv),
      .fill_full    (fill_full),
      .fill_near    (fill_near),
      .cnt_lines    (cnt_fill_lines),
      .cnt_full     (cnt_fill_full),
      .cnt_flushed  (cnt_fill_flushed)
  );

  // Victim for a fill: an invalid way first, else the ordinary line with the
  // highest RRIP value, lowest way first. It is chosen once per line, for
  // the head or, in the cycle the head leaves, for the entry behind it, so
  // fills can go back to back. The chosen way is invalidated in the cycle of
  // the choice: a U1 lookup from the next cycle on misses it, so no U2 read
  // meets the write of the new line under the old tag.
  reg  [  WW-1:0] victim;
  reg             victim_ok;

  // Every set makes its choice, once as it is and once without the head's
  // way, for the entry behind the head. A kill then needs no set mux.
  wire [WAYS-1:0] set_pick       [0:SETS-1];
  wire [     2:0] set_score      [0:SETS-1];
  wire [WAYS-1:0] set_pick_apart [0:SETS-1];
  wire [     2:0] set_score_apart[0:SETS-1];

  genvar vs;
  generate
    for (vs = 0; vs < SETS; vs = vs + 1) begin : g_victim
      wire [WAYS-1:0] head_way = {{(WAYS - 1) {1'b0}}, victim_ok && (fh_set == vs)} << victim;

      br_uoc_victim u_any (
          .set_valid(valid_reg[vs*WAYS+:WAYS]),
          .set_rrip (rrip_reg[RRW*WAYS*vs+:RRW*WAYS]),
          .set_cost (cost_reg[CSW*WAYS*vs+:CSW*WAYS]),
          .exclude  ({WAYS{1'b0}}),
          .pick     (set_pick[vs]),
          .score    (set_score[vs])
      );

      br_uoc_victim u_apart (
          .set_valid(valid_reg[vs*WAYS+:WAYS]),
          .set_rrip (rrip_reg[RRW*WAYS*vs+:RRW*WAYS]),
          .set_cost (cost_reg[CSW*WAYS*vs+:CSW*WAYS]),
          .exclude  (head_way),
          .pick     (set_pick_apart[vs]),
          .score    (set_score_apart[vs])
      );
    end
  endgenerate

  wire [WAYS-1:0] head_pick = set_pick[fh_set];
  wire [2:0] head_score = set_score[fh_set];
  wire [WAYS-1:0] next_pick = set_pick_apart[fn_set];
  wire [2:0] next_score = set_score_apart[fn_set];

  reg prep_ok_reg;
  reg prep_drop_reg;
  reg [2:0] victim_score;

  // A prepared head keeps its victim until it is written or dropped
  wire fill_drop = prep_ok_reg && fh_valid && (prep_drop_reg || (fh_priv != priv));
  wire head_prep = fh_valid && !fh_pop && enable && !flush_every && !probe_now;
  wire next_prep = fn_valid && fh_pop && enable && !flush_every && !probe_now;
  wire prep_held = prep_ok_reg && victim_ok && !prep_drop_reg;
  wire choose_head = !rst && head_prep && !prep_held;
  wire choose_next = !rst && next_prep;
  wire head_drop = (|fill_match) || (fh_priv != priv);
  wire next_drop = (|next_match) || (fn_priv != priv) || ((fn_pc == fh_pc) && (fn_priv == fh_priv));
  wire head_take = choose_head && !head_drop;
  wire next_take = choose_next && !next_drop;
  wire head_kill = head_take && (|head_pick);
  wire next_kill = next_take && (|next_pick);

  function [WW-1:0] way_of;
    input [WAYS-1:0] onehot;
    integer i;
    begin
      way_of = {WW{1'b0}};
      for (i = 0; i < WAYS; i = i + 1) if (onehot[i]) way_of = way_of | i[WW-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (rst) prep_ok_reg <= 1'b0;
    else prep_ok_reg <= head_prep || next_prep;
    if (choose_next) begin
      prep_drop_reg <= next_drop;
      victim        <= way_of(next_pick);
      victim_score  <= next_score;
      victim_ok     <= |next_pick;
    end else if (choose_head) begin
      prep_drop_reg <= head_drop;
      victim        <= way_of(head_pick);
      victim_score  <= head_score;
      victim_ok     <= |head_pick;
    end
  end

  wire [RRW-1:0] age_step = victim_score[2] ? {RRW{1'b0}} : (`BR_UOC_RRIP_FAR - victim_score[RRW-1:0]);

  // The write needs the macro port, which a U2 read holds
  wire macro_free = !u2_valid_reg;
  // A probe clears the whole fill buffer, so no line is written in its cycle
  wire fill_we = !rst && prep_ok_reg && fh_valid && enable && !fill_drop && !flush_every && !probe_now &&
      macro_free && victim_ok;
  assign fh_pop = fill_we || fill_drop;

  // Data macros: micro-ops 0 to 3 and 4 to 7 of a line share one row
  wire ram_ce = u2_valid_reg || fill_we;
  wire [7:0] ram_addr = u2_valid_reg ? {u2_set_reg, u2_way_reg} : {fh_set, victim};

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_data
      br_ram_1p #(
          .DEPTH (256),
          .WIDTH (HALF_W),
          .ADDR_W(8)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce),
          .we   (fill_we),
          .addr (ram_addr),
          .wdata(fh_uop[HALF_W*g+:HALF_W]),
          .rdata(ram_rdata[HALF_W*g+:HALF_W])
      );
    end
  endgenerate

  // Prioritization: each step matches and chooses in one cycle and applies
  // in the next. A fill or a victim choice in the set between the two
  // repeats the match.
  reg                              prio_busy_reg;
  reg                              prio_decide_reg;
  reg [           `BR_WADDR_W-1:0] prio_win_reg;
  reg [`BR_UOC_PRIO_WINDOWS_W-1:0] prio_left_reg;
  reg [                   CSW-1:0] prio_cost_reg;
  reg [                  WAYS-1:0] prio_raise_reg;
  reg [                       3:0] prio_total_reg;
  reg [                    WW-1:0] promote_way_reg;
  reg                              promote_any_reg;
  reg [                  WAYS-1:0] prio_spare_reg;
  reg [             WAYS*WAYS-1:0] prio_beats_reg;

  // prio_ready is the busy flop alone, so it is high in reset. br_crit's
  // request flag clears in reset whatever it shows, and the take here keeps
  // the reset.
  assign prio_ready = !prio_busy_reg;
  wire prio_take = prio_valid && prio_ready && !rst;

  wire    [       SW-1:0] prio_set = prio_win_reg[SW-1:0];
  reg     [     WAYS-1:0] prio_hit;
  reg     [     WAYS-1:0] prio_lines;
  reg     [     WAYS-1:0] prio_raise;
  reg     [     WAYS-1:0] prio_spare;
  reg     [WAYS*WAYS-1:0] prio_beats;
  reg     [          3:0] prio_total;
  reg     [       WW-1:0] promote_way;
  reg                     promote_any;
  reg     [      CSW-1:0] ps_cost                         [0:WAYS-1];
  integer                 p;
  integer                 q;
  always @(*) begin
    prio_total  = 4'd0;
    promote_way = {WW{1'b0}};
    promote_any = 1'b0;
    for (p = 0; p < WAYS; p = p + 1) begin
      ps_cost[p] = cost_reg[CSW*(prio_set*WAYS+p)+:CSW];
      prio_hit[p] = valid_reg[prio_set*WAYS+p] &&
          (tag_reg[TW*(prio_set*WAYS+p)+:TW] == prio_win_reg[`BR_WADDR_W-1:SW]);
      prio_lines[p] = valid_reg[prio_set*WAYS+p] && (ps_cost[p] != {CSW{1'b0}});
      prio_raise[p] = prio_hit[p] && prio_lines[p] && (ps_cost[p] < prio_cost_reg);
      prio_spare[p] = prio_lines[p] && !prio_hit[p] && (ps_cost[p] < prio_cost_reg);
      prio_total = prio_total + {3'd0, prio_lines[p]};
      if (prio_hit[p] && !prio_lines[p] && !promote_any) begin
        promote_way = p[WW-1:0];
        promote_any = 1'b1;
      end
    end
    // Way p is below way q: a lower cost, or the same cost and a lower way
    for (p = 0; p < WAYS; p = p + 1) begin
      for (q = 0; q < WAYS; q = q + 1) begin
        prio_beats[WAYS*p+q] = (ps_cost[p] < ps_cost[q]) || ((ps_cost[p] == ps_cost[q]) && (p < q));
      end
    end
  end

  // The lowest-cost priority line outside the window, below the request
  reg [WAYS-1:0] lowest;
  integer c;
  integer d;
  always @(*) begin
    for (c = 0; c < WAYS; c = c + 1) begin
      lowest[c] = prio_spare_reg[c];
      for (d = 0; d < WAYS; d = d + 1) begin
        if ((d != c) && prio_spare_reg[d] && !prio_beats_reg[WAYS*c+d]) lowest[c] = 1'b0;
      end
    end
  end
  wire lowest_any = |prio_spare_reg;

  wire prio_step = prio_busy_reg && prio_decide_reg;
  wire prio_try = prio_step && promote_any_reg && (prio_cost_reg != {CSW{1'b0}});
  wire prio_room = (prio_total_reg < {1'b0, prio_cap});
  wire prio_promote = prio_try && (prio_room || lowest_any);
  wire prio_evict = prio_try && !prio_room && lowest_any;
  wire prio_next = prio_step && !prio_promote;

  always @(posedge clk) begin
    if (rst) begin
      prio_busy_reg <= 1'b0;
    end else if (prio_take) begin
      prio_busy_reg <= (prio_windows != {`BR_UOC_PRIO_WINDOWS_W{1'b0}});
    end else if (prio_next && (prio_left_reg == 4'd1)) begin
      prio_busy_reg <= 1'b0;
    end
    if (rst || !prio_busy_reg || prio_decide_reg) prio_decide_reg <= 1'b0;
    else
      prio_decide_reg <= !((fill_we || head_kill) && (fh_set == prio_set)) && !(next_kill && (fn_set == prio_set));
    prio_raise_reg  <= prio_raise;
    prio_total_reg  <= prio_total;
    promote_way_reg <= promote_way;
    promote_any_reg <= promote_any;
    prio_spare_reg  <= prio_spare;
    prio_beats_reg  <= prio_beats;
    if (prio_take) begin
      prio_win_reg  <= prio_win;
      prio_left_reg <= prio_windows;
      prio_cost_reg <= prio_cost;
    end else if (prio_next) begin
      prio_win_reg  <= prio_win_reg + 1'b1;
      prio_left_reg <= prio_left_reg - 1'b1;
    end
  end

  // Fetch hits update RRIP, cost and aging one cycle after U1, to keep U1's
  // match off the tag update paths.
  reg            hq_valid_reg;
  reg [  SW-1:0] hq_set_reg;
  reg [  WW-1:0] hq_way_reg;
  reg            aq_valid_reg;
  reg [  SW-1:0] aq_set_reg;

  // Probe hits set RRIP one cycle later too, which keeps the probe's tag
  // compare off the RRIP flops
  reg            pq0_valid_reg;
  reg [  SW-1:0] pq0_set_reg;
  reg [WAYS-1:0] pq0_match_reg;
  reg            pq1_valid_reg;
  reg [  SW-1:0] pq1_set_reg;
  reg [WAYS-1:0] pq1_match_reg;

  always @(posedge clk) begin
    if (rst) begin
      hq_valid_reg  <= 1'b0;
      aq_valid_reg  <= 1'b0;
      pq0_valid_reg <= 1'b0;
      pq1_valid_reg <= 1'b0;
    end else begin
      hq_valid_reg  <= hit_take;
      aq_valid_reg  <= ul_take;
      pq0_valid_reg <= pp0_valid && pp0_hit;
      pq1_valid_reg <= pp1_valid && pp1_hit;
    end
    hq_set_reg    <= ul_set;
    hq_way_reg    <= ul_way;
    aq_set_reg    <= ul_set;
    pq0_set_reg   <= pp0_set;
    pq0_match_reg <= pp0_match;
    pq1_set_reg   <= pp1_set;
    pq1_match_reg <= pp1_match;
  end

  // Aging: every taken fetch lookup counts against its set
  reg [`BR_UOC_HALF_LIFE_W-1:0] access_reg[0:SETS-1];
  wire [`BR_UOC_HALF_LIFE_W-1:0] access_next = access_reg[aq_set_reg] + 1'b1;
  wire age_now = aq_valid_reg && (access_next >= half_life);

  // Costs are halved one cycle after the count reaches the half-life, to
  // keep the counter compare off the cost registers.
  reg age_reg;
  reg [SW-1:0] age_set_reg;
  always @(posedge clk) begin
    if (rst) age_reg <= 1'b0;
    else age_reg <= age_now;
    age_set_reg <= aq_set_reg;
  end

  integer a;
  always @(posedge clk) begin
    for (a = 0; a < SETS; a = a + 1) begin
      if (rst) access_reg[a] <= {`BR_UOC_HALF_LIFE_W{1'b0}};
      else if (aq_valid_reg && (aq_set_reg == a[SW-1:0]))
        access_reg[a] <= age_now ? {`BR_UOC_HALF_LIFE_W{1'b0}} : access_next;
    end
  end

  // Tag updates, line by line
  genvar t;
  generate
    for (t = 0; t < LINES; t = t + 1) begin : g_line
      localparam [31:0] INDEX = t;
      localparam [SW-1:0] LINE_SET = INDEX[WW+SW-1:WW];
      localparam [WW-1:0] LINE_WAY = INDEX[WW-1:0];
      wire [RRW-1:0] rrip = rrip_reg[RRW*t+:RRW];
      wire [CSW-1:0] cost = cost_reg[CSW*t+:CSW];
      wire flush = flush_every || flush_sets[LINE_SET];
      wire fill = fill_we && (fh_set == LINE_SET) && (victim == LINE_WAY);
      wire kill = (head_take && (fh_set == LINE_SET) && set_pick[LINE_SET][LINE_WAY]) ||
          (next_take && (fn_set == LINE_SET) && set_pick_apart[LINE_SET][LINE_WAY]);
      wire hit = hq_valid_reg && (hq_set_reg == LINE_SET) && (hq_way_reg == LINE_WAY);
      wire seen = hit || (pq0_valid_reg && (pq0_set_reg == LINE_SET) && pq0_match_reg[LINE_WAY]) ||
          (pq1_valid_reg && (pq1_set_reg == LINE_SET) && pq1_match_reg[LINE_WAY]);
      wire age_rrip = fill_we && (fh_set == LINE_SET) && (cost == {CSW{1'b0}});
      wire [RRW:0] rrip_sum = {1'b0, rrip} + {1'b0, age_step};

      // A hit doubles a priority cost and aging halves it after that
      wire [CSW:0] doubled = {cost, 1'b0};
      wire [CSW-1:0] after_hit = !hit ? cost : (doubled[CSW] ? {CSW{1'b1}} : doubled[CSW-1:0]);
      wire [CSW-1:0] after_age = (age_reg && (age_set_reg == LINE_SET)) ? (after_hit >> 1) : after_hit;
      wire in_walk = prio_step && (prio_set == LINE_SET);
      wire raise = in_walk && (prio_raise_reg[LINE_WAY] || (prio_promote && (promote_way_reg == LINE_WAY)));
      wire demote = in_walk && prio_evict && lowest[LINE_WAY];

      always @(posedge clk) begin
        if (rst || flush || kill) valid_reg[t] <= 1'b0;
        else if (fill) valid_reg[t] <= 1'b1;

        if (fill) begin
          tag_reg[TW*t+:TW]    <= fh_pc[VW-1:10];
          eoff_reg[EW*t+:EW]   <= fh_pc[4:1];
          priv_reg[PRW*t+:PRW] <= fh_priv;
          vb_reg[VBW*t+:VBW]   <= fh_vb;
        end

        if (fill) rrip_reg[RRW*t+:RRW] <= `BR_UOC_RRIP_FILL;
        else if (seen) rrip_reg[RRW*t+:RRW] <= `BR_UOC_RRIP_HIT;
        else if (age_rrip)
          rrip_reg[RRW*t+:RRW] <= rrip_sum[RRW] ? `BR_UOC_RRIP_FAR : rrip_sum[RRW-1:0];

        if (flush || fill || demote) cost_reg[CSW*t+:CSW] <= {CSW{1'b0}};
        else if (raise) cost_reg[CSW*t+:CSW] <= prio_cost_reg;
        else cost_reg[CSW*t+:CSW] <= after_age;
      end
    end
  endgenerate

  // Counter events, registered because the register block counts them in
  // the next cycle
  reg lookup_event_reg;
  reg hit_event_reg;
  always @(posedge clk) begin
    if (rst) begin
      lookup_event_reg <= 1'b0;
      hit_event_reg    <= 1'b0;
    end else begin
      lookup_event_reg <= ul_take;
      hit_event_reg    <= hit_take;
    end
  end

  assign cnt_lookups = lookup_event_reg;
  assign cnt_hits    = hit_event_reg;

endmodule
