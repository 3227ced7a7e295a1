// L2 model: AXI4 read slave over the program memory, committed stores, probes
`include "br_defs.vh"

module tb_l2_axi (
    input wire clk,
    input wire rst,
    input wire rst_last,

    input  wire                      m_axi_arvalid,
    output reg                       m_axi_arready,
    input  wire [  `BR_AXI_ID_W-1:0] m_axi_arid,
    input  wire [      `BR_PA_W-1:0] m_axi_araddr,
    input  wire [ `BR_AXI_LEN_W-1:0] m_axi_arlen,
    input  wire [               2:0] m_axi_arsize,
    input  wire [               1:0] m_axi_arburst,
    output reg                       m_axi_rvalid,
    input  wire                      m_axi_rready,
    output reg  [  `BR_AXI_ID_W-1:0] m_axi_rid,
    output reg  [`BR_AXI_DATA_W-1:0] m_axi_rdata,
    output reg  [               1:0] m_axi_rresp,
    output reg                       m_axi_rlast,

    output reg                    s_probe_valid,
    input  wire                   s_probe_ready,
    output reg  [`BR_LADDR_W-1:0] s_probe_pa,
    input  wire                   m_probe_ack
);
  import tb_pkg::*;
  import tb_scoreboard_pkg::*;

  typedef struct packed {
    bit [3:0]   id;
    bit [43:0]  addr;
    bit [255:0] first;
    bit [255:0] second;
    bit [1:0]   resp_first;
    bit [1:0]   resp_second;
    longint     due;
    bit         beat;
    bit         stale;
  } read_t;

  typedef struct packed {
    bit [37:0] line_pa;
    bit        from_store;
    longint    stored_at;
  } probe_t;

  tb_random rng;
  read_t reads[$];
  int active;
  probe_t probe_queue[$];
  probe_t probe_waiting[$];
  localparam int OWED_RESET = 8;
  int reset_run = 0;
  int resets_done = 0;
  longint probe_sent_at[$];
  longint reads_done;
  longint beats_sent;
  longint probes_acked;
  longint probes_ahead;
  longint error_replies;
  bit first_cycle;

  // RRESP of both beats of a read: first rule of the line wins
  function automatic void line_errors(input bit [43:0] pa, output bit [1:0] resp_first,
                                      output bit [1:0] resp_second);
    resp_first  = `BR_AXI_RESP_OKAY;
    resp_second = `BR_AXI_RESP_OKAY;
    foreach (knob_rresp_rules[i]) begin
      rresp_rule_t rule;
      bit first_bad, second_bad;
      rule = knob_rresp_rules[i];
      if (rule.line_pa != pa[43:6]) continue;
      if (rule.by_order) begin
        first_bad  = rule.beats[0];
        second_bad = rule.beats[1];
      end else begin
        first_bad  = rule.beats[pa[5]];
        second_bad = rule.beats[!pa[5]];
      end
      if (first_bad) resp_first = rule.resp;
      if (second_bad) resp_second = rule.resp;
      return;
    end
  endfunction

  function automatic bit [1:0] beat_resp(read_t r);
    return r.beat ? r.resp_second : r.resp_first;
  endfunction

  function automatic int count_live();
    int count;
    count = 0;
    foreach (reads[i]) if (!reads[i].stale) count++;
    return count;
  endfunction

  function automatic bit stale_left();
    foreach (reads[i]) if (reads[i].stale) return 1;
    return 0;
  endfunction

  // New read: AXI rules of the specification, then a snapshot of the line
  function automatic void accept_read();
    read_t r;
    string seen;
    seen = $sformatf(
        "id %0d addr %h len %0d size %0d burst %0d",
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst
    );
    board.check(m_axi_arlen == 8'd1 && m_axi_arsize == 3'd5 && m_axi_arburst == `BR_AXI_BURST_WRAP,
                "AXI read shape", "len 1 size 5 burst WRAP", seen);
    board.check(m_axi_araddr[4:0] == 0, "AXI address not on a 32-byte half", "addr[4:0] zero", seen);
    board.check(m_axi_arid < 4'd12, "AXI ID beyond the MSHRs", "id 0 to 11", seen);
    foreach (reads[i]) begin
      if (!reads[i].stale && reads[i].id == m_axi_arid)
        board.fail("AXI ID reused while outstanding", "a free ID", seen);
      if (!reads[i].stale && reads[i].addr[43:6] == m_axi_araddr[43:6])
        board.fail("two outstanding reads for one line", $sformatf("no read of line %h", m_axi_araddr[43:6]),
                   seen);
    end
    board.check(count_live() < 12, "more than 12 reads outstanding", "at most 12", seen);
    r = '0;
    r.id = m_axi_arid;
    r.addr = m_axi_araddr;
    r.first = mem_half(m_axi_araddr);
    r.second = mem_half(m_axi_araddr ^ 44'h20);
    line_errors(m_axi_araddr, r.resp_first, r.resp_second);
    r.due = cycle + longint'(rng.range(knob_axi_min, knob_axi_max));
    reads.push_back(r);
  endfunction

  // Beats of different IDs interleave; beats of one ID stay in order
  function automatic int pick_read();
    int choices[$];
    foreach (reads[i]) begin
      bit older_same_id;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older_same_id = 1;
      if (reads[i].due <= cycle && !older_same_id) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[rng.range(0, choices.size()-1)];
  endfunction

  function automatic void apply_store(store_t store);
    bit [37:0] first_line, last_line;
    mem_write(store.pa, int'(store.size), store.data);
    board.note_store(store.pa, int'(store.size));
    first_line = store.pa[43:6];
    last_line  = 38'((store.pa + 44'(store.size - 1)) >> 6);
    if (!knob_probe_on_store) begin
      stores_in_flight--;
      return;
    end
    // The store completes at the acknowledgement of its last probe
    for (bit [37:0] line_pa = first_line; line_pa <= last_line; line_pa++) begin
      probe_t p;
      p.line_pa = line_pa;
      p.from_store = (line_pa == last_line);
      p.stored_at = cycle;
      probe_queue.push_back(p);
    end
  endfunction

  always @(posedge clk) begin
    if (rng == null) rng = new(seed, 32'h0000_a71e);
    if (rst) begin
      // Reads in flight survive the reset and are returned soon after it
      foreach (reads[i]) begin
        reads[i].stale = 1;
        reads[i].due   = cycle + longint'(rng.range(2, 12));
      end
      m_axi_arready <= 0;
      probe_queue.delete();
      // Probes taken before the reset are still acknowledged after a reset
      // of up to OWED_RESET cycles. Their stores are gone with the reset.
      reset_run++;
      if (reset_run == 1 && probe_waiting.size() > 0)
        $display("cycle %0d: %0d probes owed an acknowledgement over the reset", cycle, probe_waiting.size());
      foreach (probe_waiting[i]) probe_waiting[i].from_store = 0;
      if (reset_run > OWED_RESET) begin
        probe_waiting.delete();
        probe_sent_at.delete();
      end
      store_queue.delete();
      stores_in_flight = 0;
      // A beat already offered stays offered
      if (m_axi_rvalid !== 1'b1) begin
        active = -1;
        m_axi_rvalid <= 0;
        m_axi_rid <= 0;
        m_axi_rdata <= 0;
        m_axi_rresp <= 0;
        m_axi_rlast <= 0;
      end
      if (rst_last && m_axi_rvalid !== 1'b1 && reads.size() > 0 && rng.percent(50)) begin
        // Old beat in the first cycle after reset
        active = 0;
        m_axi_rvalid <= 1;
        m_axi_rid <= reads[0].id;
        m_axi_rdata <= reads[0].beat ? reads[0].second : reads[0].first;
        m_axi_rresp <= beat_resp(reads[0]);
        m_axi_rlast <= reads[0].beat;
      end

      // A probe waits through reset and must be taken in the first cycle after it
      probe_queue.push_back('{line_pa: RESET_PC[43:6], from_store: 1'b0, stored_at: 0});
      s_probe_valid <= 1;
      s_probe_pa <= RESET_PC[43:6];
      first_cycle = rst_last;
    end else begin
      if (reset_run != 0) resets_done++;
      reset_run = 0;

      // Probes: accept, acknowledge in order
      if (first_cycle)
        board.check(s_probe_ready, "probe not ready in the first cycle after reset", "s_probe_ready 1",
                    "s_probe_ready 0");
      first_cycle = 0;
      if (s_probe_valid && s_probe_ready) begin
        probe_waiting.push_back(probe_queue.pop_front());
        probe_sent_at.push_back(cycle);
      end
      if (m_probe_ack) begin
        if (probe_waiting.size() == 0) begin
          board.fail("probe acknowledged with no probe outstanding", "no m_probe_ack", "m_probe_ack");
        end else begin
          probe_t p;
          p = probe_waiting.pop_front();
          void'(probe_sent_at.pop_front());
          probes_acked++;
          board.note_probe_ack(p.line_pa, p.stored_at);
          if (p.from_store) stores_in_flight--;
        end
      end
      if (probe_sent_at.size() > 0 && cycle - probe_sent_at[0] > 1000) begin
        board.fail("probe not acknowledged", "m_probe_ack within 1000 cycles", "none");
        probe_sent_at[0] = cycle;
      end

      // Committed stores reach memory one per cycle
      if (store_queue.size() > 0) apply_store(store_queue.pop_front());

      // Spontaneous probes of program lines
      if (knob_probe_rate > 0 && !test_ending && code_lines.size() > 0 && rng.range(
              0, 999
          ) < knob_probe_rate) begin
        probe_t p;
        p.line_pa = code_lines[rng.range(0, code_lines.size()-1)];
        p.from_store = 0;
        p.stored_at = cycle;
        probe_queue.push_back(p);
      end

      // Probes of the line a little ahead of the committed path, which the
      // front end has usually just looked up. Untranslated programs only.
      if (knob_probe_ahead_rate > 0 && !test_ending && committed_pc != 0 && rng.range(0, 999) <
          knob_probe_ahead_rate) begin
        probe_t p;
        p.line_pa = 38'((committed_pc + 64'(knob_probe_ahead_bytes)) >> 6);
        p.from_store = 0;
        p.stored_at = cycle;
        probe_queue.push_back(p);
        probes_ahead++;
      end
      // From a few cycles before reset_at until that reset, a probe in every
      // cycle, so the reset meets acknowledgements in flight
      if (knob_probe_at_reset && resets_done == 1 && cycle + 3 >= knob_reset_at && code_lines.size() > 0)
        probe_queue.push_back('{line_pa: code_lines[rng.range(0, code_lines.size()-1)], from_store: 1'b0,
                                stored_at: cycle});

      s_probe_valid <= probe_queue.size() > 0;
      if (probe_queue.size() > 0) s_probe_pa <= probe_queue[0].line_pa;

      // Read address
      if (m_axi_arvalid && m_axi_arready) accept_read();
      m_axi_arready <= rng.percent(knob_arready) && !stale_left();

      // Read data
      if (m_axi_rvalid && m_axi_rready) begin
        beats_sent++;
        if (reads[active].beat) begin
          if (reads[active].resp_first != 0 || reads[active].resp_second != 0) error_replies++;
          reads.delete(active);
          reads_done++;
        end else begin
          reads[active].beat = 1;
        end
        active = -1;
        m_axi_rvalid <= 0;
      end
      if (!(m_axi_rvalid && !m_axi_rready)) begin
        active = pick_read();
        if (active >= 0) begin
          m_axi_rvalid <= 1;
          m_axi_rid <= reads[active].id;
          m_axi_rdata <= reads[active].beat ? reads[active].second : reads[active].first;
          m_axi_rresp <= beat_resp(reads[active]);
          m_axi_rlast <= reads[active].beat;
        end else begin
          m_axi_rvalid <= 0;
        end
      end
    end
  end

endmodule
