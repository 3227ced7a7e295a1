// Register block behind the register port: control and tuning registers,
// the PMP copy used by the ITLB, and 19 event counters of 48 bits that wrap.
// Accesses are taken every cycle outside reset and read data returns in the
// next cycle outside reset.
`include "br_defs.vh"

module br_regs #(
    parameter CRIT_FE_W    = 7,
    parameter CRIT_TOTAL_W = 8,
    parameter CRIT_WIN_W   = 4,
    parameter PRIO_CAP_W   = 3,
    parameter HALF_LIFE_W  = 16,
    parameter CNT_ADD_W    = 4,
    parameter PMP_CFG_W    = 8,
    parameter PMP_ADDR_W   = 42
) (
    input wire clk,
    input wire rst,

    // Register port
    input  wire                      s_reg_valid,
    output wire                      s_reg_ready,
    input  wire                      s_reg_write,
    input  wire [`BR_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BR_REG_DATA_W-1:0] s_reg_wdata,
    output wire                      s_reg_rvalid,
    output wire [`BR_REG_DATA_W-1:0] s_reg_rdata,

    // Event inputs
    input wire [`BR_CNT_NUM*CNT_ADD_W-1:0] cnt_add,

    // Settings
    output wire                                  ctrl_uoc_enable,
    output wire [                 CRIT_FE_W-1:0] crit_fe_thresh,
    output wire [              CRIT_TOTAL_W-1:0] crit_total_thresh,
    output wire [                CRIT_WIN_W-1:0] crit_windows,
    output wire [                PRIO_CAP_W-1:0] uoc_prio_cap,
    output wire [               HALF_LIFE_W-1:0] uoc_half_life,
    output wire [ `BR_PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg,
    output wire [`BR_PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr,
    output wire                                  pmp_update
);

  localparam DATA_W = `BR_REG_DATA_W;
  localparam WORD_W = `BR_REG_ADDR_W - 3;
  localparam PMP_PER_REG = DATA_W / PMP_CFG_W;
  localparam INDEX_W = 4;
  localparam BLOCK_LO = INDEX_W + 3;
  localparam COUNTER_INDEX_W = `BR_CNT_IDX_W;
  localparam COUNTER_BLOCK_LO = COUNTER_INDEX_W + 3;

  // Word addresses
  localparam [`BR_REG_ADDR_W-1:0] ADDR_CTRL = `BR_REG_CTRL;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_FE = `BR_REG_CRIT_FE_THRESH;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_TOTAL = `BR_REG_CRIT_TOTAL_THRESH;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_WINDOWS = `BR_REG_CRIT_WINDOWS;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_PRIO_CAP = `BR_REG_UOC_PRIO_CAP;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_HALF_LIFE = `BR_REG_UOC_HALF_LIFE;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_PMPCFG0 = `BR_REG_PMPCFG0;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_PMPCFG2 = `BR_REG_PMPCFG2;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_PMPADDR = `BR_REG_PMPADDR0;
  localparam [`BR_REG_ADDR_W-1:0] ADDR_COUNTER = `BR_REG_CNT_BASE;

  // pmpcfg fields
  localparam CFG_R = 0;
  localparam CFG_W = 1;
  localparam CFG_A_LO = 3;
  localparam CFG_A_W = 2;
  localparam CFG_RSVD_LO = 5;
  localparam CFG_RSVD_W = 2;
  localparam CFG_L = 7;
  localparam [CFG_A_W-1:0] MODE_TOR = 2'd1;
  localparam [CFG_A_W-1:0] MODE_NA4 = 2'd2;
  localparam [CFG_A_W-1:0] MODE_NAPOT = 2'd3;
  localparam CFG_A_NAPOT_BIT = CFG_A_LO + 1;

  // PMP grain of 4 KiB (G = 10): pmpaddr bits below it read as ones in NAPOT
  // and as zeros in OFF and TOR, and keep the value written
  localparam PMP_GRAIN = 10;

  // Access decode
  wire accept = s_reg_valid && !rst;
  wire write = accept && s_reg_write;
  wire read = accept && !s_reg_write;
  wire aligned = s_reg_addr[2:0] == 3'd0;
  wire [WORD_W-1:0] word = s_reg_addr[`BR_REG_ADDR_W-1:3];
  wire [INDEX_W-1:0] index = s_reg_addr[BLOCK_LO-1:3];
  wire [COUNTER_INDEX_W-1:0] counter_index = s_reg_addr[COUNTER_BLOCK_LO-1:3];
  wire sel_ctrl = aligned && (word == ADDR_CTRL[`BR_REG_ADDR_W-1:3]);
  wire sel_fe = aligned && (word == ADDR_FE[`BR_REG_ADDR_W-1:3]);
  wire sel_total = aligned && (word == ADDR_TOTAL[`BR_REG_ADDR_W-1:3]);
  wire sel_windows = aligned && (word == ADDR_WINDOWS[`BR_REG_ADDR_W-1:3]);
  wire sel_prio_cap = aligned && (word == ADDR_PRIO_CAP[`BR_REG_ADDR_W-1:3]);
  wire sel_half_life = aligned && (word == ADDR_HALF_LIFE[`BR_REG_ADDR_W-1:3]);
  wire sel_cfg0 = aligned && (word == ADDR_PMPCFG0[`BR_REG_ADDR_W-1:3]);
  wire sel_cfg2 = aligned && (word == ADDR_PMPCFG2[`BR_REG_ADDR_W-1:3]);
  wire                 sel_pmpaddr = aligned &&
                                     (s_reg_addr[`BR_REG_ADDR_W-1:BLOCK_LO] == ADDR_PMPADDR[`BR_REG_ADDR_W-1:BLOCK_LO]);
  wire                 sel_counter = aligned &&
                                     (s_reg_addr[`BR_REG_ADDR_W-1:COUNTER_BLOCK_LO] ==
                                      ADDR_COUNTER[`BR_REG_ADDR_W-1:COUNTER_BLOCK_LO]);

  assign s_reg_ready = !rst;

  // Control and tuning registers
  reg                    ctrl_reg;
  reg                    ctrl_next;
  reg [   CRIT_FE_W-1:0] fe_reg;
  reg [   CRIT_FE_W-1:0] fe_next;
  reg [CRIT_TOTAL_W-1:0] total_reg;
  reg [CRIT_TOTAL_W-1:0] total_next;
  reg [  CRIT_WIN_W-1:0] windows_reg;
  reg [  CRIT_WIN_W-1:0] windows_next;
  reg [  PRIO_CAP_W-1:0] prio_cap_reg;
  reg [  PRIO_CAP_W-1:0] prio_cap_next;
  reg [ HALF_LIFE_W-1:0] half_life_reg;
  reg [ HALF_LIFE_W-1:0] half_life_next;

  always @(*) begin
    ctrl_next = (write && sel_ctrl) ? s_reg_wdata[0] : ctrl_reg;
    fe_next = (write && sel_fe) ? s_reg_wdata[CRIT_FE_W-1:0] : fe_reg;
    total_next = (write && sel_total) ? s_reg_wdata[CRIT_TOTAL_W-1:0] : total_reg;
    windows_next = (write && sel_windows) ? s_reg_wdata[CRIT_WIN_W-1:0] : windows_reg;
    prio_cap_next = (write && sel_prio_cap) ? s_reg_wdata[PRIO_CAP_W-1:0] : prio_cap_reg;
    half_life_next = (write && sel_half_life) ? s_reg_wdata[HALF_LIFE_W-1:0] : half_life_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg      <= 1'b1;
      fe_reg        <= `BR_CRIT_FE_THRESH_RST;
      total_reg     <= `BR_CRIT_TOTAL_THRESH_RST;
      windows_reg   <= `BR_CRIT_WINDOWS_RST;
      prio_cap_reg  <= `BR_UOC_PRIO_CAP_RST;
      half_life_reg <= `BR_UOC_HALF_LIFE_RST;
    end else begin
      ctrl_reg      <= ctrl_next;
      fe_reg        <= fe_next;
      total_reg     <= total_next;
      windows_reg   <= windows_next;
      prio_cap_reg  <= prio_cap_next;
      half_life_reg <= half_life_next;
    end
  end

  assign ctrl_uoc_enable = ctrl_reg;
  assign crit_fe_thresh = fe_reg;
  assign crit_total_thresh = total_reg;
  assign crit_windows = windows_reg;
  assign uoc_prio_cap = prio_cap_reg;
  assign uoc_half_life = half_life_reg;

  // PMP entries. A locked entry ignores writes to its pmpcfg and pmpaddr,
  // and a locked TOR entry also protects the pmpaddr below it. Bits 6:5 read
  // as zero, and W is cleared unless R is set because R=0 W=1 is reserved.
  reg     [ `BR_PMP_ENTRIES*PMP_CFG_W-1:0] cfg_reg;
  reg     [ `BR_PMP_ENTRIES*PMP_CFG_W-1:0] cfg_next;
  reg     [`BR_PMP_ENTRIES*PMP_ADDR_W-1:0] addr_reg;
  reg     [`BR_PMP_ENTRIES*PMP_ADDR_W-1:0] addr_next;
  reg     [           `BR_PMP_ENTRIES-1:0] addr_locked;

  integer                                  e;
  always @(*) begin
    cfg_next  = cfg_reg;
    addr_next = addr_reg;
    for (e = 0; e < `BR_PMP_ENTRIES; e = e + 1) begin
      addr_locked[e] = cfg_reg[e*PMP_CFG_W+CFG_L];
      if (e < `BR_PMP_ENTRIES - 1) begin
        addr_locked[e] = addr_locked[e] ||
                         (cfg_reg[(e+1)*PMP_CFG_W+CFG_L] &&
                          (cfg_reg[(e+1)*PMP_CFG_W+CFG_A_LO+:CFG_A_W] == MODE_TOR));
      end
    end

    for (e = 0; e < `BR_PMP_ENTRIES; e = e + 1) begin
      if (write && ((sel_cfg0 && (e < PMP_PER_REG)) || (sel_cfg2 && (e >= PMP_PER_REG))) &&
          !cfg_reg[e*PMP_CFG_W+CFG_L]) begin
        cfg_next[e*PMP_CFG_W+:PMP_CFG_W] = s_reg_wdata[(e%PMP_PER_REG)*PMP_CFG_W+:PMP_CFG_W];
        cfg_next[e*PMP_CFG_W+CFG_RSVD_LO+:CFG_RSVD_W] = {CFG_RSVD_W{1'b0}};
        // NA4 is not selectable with this grain; it becomes NAPOT
        if (s_reg_wdata[(e%PMP_PER_REG)*PMP_CFG_W+CFG_A_LO+:CFG_A_W] == MODE_NA4) begin
          cfg_next[e*PMP_CFG_W+CFG_A_LO+:CFG_A_W] = MODE_NAPOT;
        end
        cfg_next[e*PMP_CFG_W+CFG_W] = s_reg_wdata[(e%PMP_PER_REG)*PMP_CFG_W+CFG_W] &&
                                      s_reg_wdata[(e%PMP_PER_REG)*PMP_CFG_W+CFG_R];
      end
      if (write && sel_pmpaddr && (index == e[INDEX_W-1:0]) && !addr_locked[e]) begin
        addr_next[e*PMP_ADDR_W+:PMP_ADDR_W] = s_reg_wdata[PMP_ADDR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_reg  <= {`BR_PMP_ENTRIES * PMP_CFG_W{1'b0}};
      addr_reg <= {`BR_PMP_ENTRIES * PMP_ADDR_W{1'b0}};
    end else begin
      cfg_reg  <= cfg_next;
      addr_reg <= addr_next;
    end
  end

  assign pmp_cfg = cfg_reg;
  assign pmp_addr = addr_reg;

  // The ITLB keeps PMP results in its entries and drops them all when this is
  // high, at the same edge as the new PMP values land.
  assign pmp_update = write && (sel_cfg0 || sel_cfg2 || sel_pmpaddr);

  // Event counters. Events are registered first, so each is counted a cycle
  // after it happens, and a counter write replaces the events that land in
  // its cycle.
  reg [`BR_CNT_NUM*CNT_ADD_W-1:0] event_reg;
  reg [`BR_CNT_NUM*`BR_CNT_W-1:0] count_reg;
  reg [`BR_CNT_NUM*`BR_CNT_W-1:0] count_next;
  reg [            CNT_ADD_W-1:0] amount;

  // The counter adds in 12-bit chunks. A chunk above the lowest takes the
  // low add's carry only when every chunk between is all ones, so no carry
  // ripples through the whole 48 bits.
  localparam CHUNK_W = 12;
  localparam CHUNKS = `BR_CNT_W / CHUNK_W;
  reg     [  CHUNK_W:0] low_sum;
  reg                   carry_in;
  reg     [CHUNK_W-1:0] chunk;

  integer               c;
  integer               k;
  always @(*) begin
    for (c = 0; c < `BR_CNT_NUM; c = c + 1) begin
      if (c[`BR_CNT_IDX_W-1:0] == `BR_CNT_CYCLES) begin
        amount = {{(CNT_ADD_W - 1) {1'b0}}, 1'b1};
      end else begin
        amount = event_reg[c*CNT_ADD_W+:CNT_ADD_W];
      end
      low_sum = {1'b0, count_reg[c*`BR_CNT_W+:CHUNK_W]} + {{(CHUNK_W + 1 - CNT_ADD_W) {1'b0}}, amount};
      carry_in = low_sum[CHUNK_W];
      chunk = {CHUNK_W{1'b0}};
      if (write && sel_counter && (counter_index == c[COUNTER_INDEX_W-1:0])) begin
        count_next[c*`BR_CNT_W+:`BR_CNT_W] = s_reg_wdata[`BR_CNT_W-1:0];
      end else begin
        count_next[c*`BR_CNT_W+:CHUNK_W] = low_sum[CHUNK_W-1:0];
        for (k = 1; k < CHUNKS; k = k + 1) begin
          chunk = count_reg[c*`BR_CNT_W+k*CHUNK_W+:CHUNK_W];
          count_next[c*`BR_CNT_W+k*CHUNK_W+:CHUNK_W] = chunk + {{(CHUNK_W - 1) {1'b0}}, carry_in};
          carry_in = carry_in && (&chunk);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      event_reg <= {`BR_CNT_NUM * CNT_ADD_W{1'b0}};
      count_reg <= {`BR_CNT_NUM * `BR_CNT_W{1'b0}};
    end else begin
      event_reg <= cnt_add;
      count_reg <= count_next;
    end
  end

  // Read data
  reg     [DATA_W-1:0] rdata_reg;
  reg     [DATA_W-1:0] rdata_next;
  reg                  rvalid_reg;
  integer              r;

  always @(*) begin
    rdata_next = {DATA_W{1'b0}};
    if (sel_ctrl) begin
      rdata_next[0] = ctrl_reg;
    end
    if (sel_fe) begin
      rdata_next[CRIT_FE_W-1:0] = fe_reg;
    end
    if (sel_total) begin
      rdata_next[CRIT_TOTAL_W-1:0] = total_reg;
    end
    if (sel_windows) begin
      rdata_next[CRIT_WIN_W-1:0] = windows_reg;
    end
    if (sel_prio_cap) begin
      rdata_next[PRIO_CAP_W-1:0] = prio_cap_reg;
    end
    if (sel_half_life) begin
      rdata_next[HALF_LIFE_W-1:0] = half_life_reg;
    end
    if (sel_cfg0) begin
      rdata_next = cfg_reg[0+:DATA_W];
    end
    if (sel_cfg2) begin
      rdata_next = cfg_reg[DATA_W+:DATA_W];
    end
    if (sel_pmpaddr) begin
      rdata_next[PMP_ADDR_W-1:0] = addr_reg[index*PMP_ADDR_W+:PMP_ADDR_W];
      if (cfg_reg[index*PMP_CFG_W+CFG_A_NAPOT_BIT]) begin
        rdata_next[PMP_GRAIN-2:0] = {(PMP_GRAIN - 1) {1'b1}};
      end else begin
        rdata_next[PMP_GRAIN-1:0] = {PMP_GRAIN{1'b0}};
      end
    end
    for (r = 0; r < `BR_CNT_NUM; r = r + 1) begin
      if (sel_counter && (counter_index == r[COUNTER_INDEX_W-1:0])) begin
        rdata_next[`BR_CNT_W-1:0] = count_reg[r*`BR_CNT_W+:`BR_CNT_W];
      end
    end
  end

  // Read data owed when reset rises is held and given in the first cycle
  // after it, because the register master is outside the block. A reset
  // longer than OWED_RESET cycles drops it, which is how the power-up reset
  // gives rvalid_reg a known value.
  localparam OWED_RESET = 8;
  reg [OWED_RESET-1:0] reset_history_reg;
  wire reset_long = &reset_history_reg;

  always @(posedge clk) begin
    reset_history_reg <= {reset_history_reg[OWED_RESET-2:0], rst};
  end

  always @(posedge clk) begin
    if (!rst) begin
      rvalid_reg <= read;
    end else if (reset_long) begin
      rvalid_reg <= 1'b0;
    end
    if (read) begin
      rdata_reg <= rdata_next;
    end
  end

  assign s_reg_rvalid = rvalid_reg && !rst;
  assign s_reg_rdata  = rdata_reg;

endmodule
