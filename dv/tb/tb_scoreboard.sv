// Scoreboard: committed-path comparison, fault and stale-line checks, verdict
package tb_scoreboard_pkg;
  import tb_pkg::*;

  class tb_scoreboard;
    longint passed = 0;
    longint failed = 0;
    longint wrong_path = 0;
    longint stale_checked = 0;

    // Per 64-byte line: cycle of the last store, and the cycle from which
    // every new stream must see it. A line with a store that has not been
    // made visible yet has no entry in line_synced.
    longint line_stored[bit [37:0]];
    longint line_synced[bit [37:0]];
    longint stores_since_translation_flush = 0;

    function void pass();
      passed++;
    endfunction

    function void fail(string what, string expected, string seen);
      failed++;
      $display("FAIL %s seed %0d cycle %0d: %s", prog, seed, cycle, what);
      $display("     expected %s", expected);
      $display("     seen     %s", seen);
    endfunction

    function void check(bit condition, string what, string expected, string seen);
      if (condition) pass();
      else fail(what, expected, seen);
    endfunction

    static function string uop_text(bit [63:0] pc, bit [63:0] uop, bit [4:0] ftq);
      return $sformatf("pc %h uop %h ftq %0d (kind %0d last %0d insn %h)", pc, uop, ftq, uop[57:56], uop[58],
                       uop[31:0]);
    endfunction

    // One committed-path micro-op against exp.txt bits 59:0 and PC
    function bit compare_uop(int index, bit [63:0] pc, bit [63:0] uop, bit [4:0] ftq);
      bit [63:0] want;
      string what;
      want = exp_uop[index];
      if (pc[47:0] == exp_pc[index][47:0] && (uop & 64'h0fff_ffff_ffff_ffff) == want) begin
        pass();
        return 1;
      end
      what = $sformatf("committed-path micro-op %0d differs", index);
      if (uop[57:56] == 2'd3 && want[57:56] != 2'd3)
        what = $sformatf("committed-path micro-op %0d is a fault that exp.txt does not have", index);
      fail(what, uop_text(exp_pc[index], want, ftq), uop_text(pc, uop, ftq));
      return 0;
    endfunction

    // Stores become visible in memory here, and in new streams once the
    // probe is acknowledged or a fence.i is redirected.
    function void note_store(bit [43:0] pa, int size);
      bit [37:0] first_line;
      bit [37:0] last_line;
      first_line = pa[43:6];
      last_line  = 38'((pa + 44'(size - 1)) >> 6);
      for (bit [37:0] line_pa = first_line; line_pa <= last_line; line_pa++) begin
        line_stored[line_pa] = cycle;
        line_synced.delete(line_pa);
      end
      stores_since_translation_flush++;
    endfunction

    function void note_probe_ack(bit [37:0] line_pa, longint stored_at);
      if (line_stored.exists(line_pa) && line_stored[line_pa] <= stored_at) line_synced[line_pa] = cycle;
    endfunction

    function void note_fence_i(longint redirect_cycle);
      foreach (line_stored[line_pa]) if (!line_synced.exists(line_pa)) line_synced[line_pa] = redirect_cycle;
    endfunction

    function void note_translation_flush();
      stores_since_translation_flush = 0;
    endfunction

    function void reset();
      line_stored.delete();
      line_synced.delete();
      stores_since_translation_flush = 0;
    endfunction

    // A micro-op that the back end discards must still hold current bytes
    // when its stream started after every change to its lines was made
    // visible. Only 32-bit encodings are compared, because the testbench
    // does not expand RVC.
    function void check_fetched_bytes(bit [63:0] pc, bit [63:0] uop, bit [1:0] priv_value,
                                      bit [63:0] satp_value, longint stream_start);
      bit [43:0] pa_low, pa_high;
      bit [31:0] bytes;
      if (uop[57:56] == 2'd3 || uop[59] || uop[1:0] != 2'b11) return;
      if (priv_value != 2'd3 && satp_value[63:60] != 4'd0 && stores_since_translation_flush != 0) return;
      if (!fetch_pa(pc, priv_value, satp_value, pa_low)) return;
      if (!fetch_pa(pc + 2, priv_value, satp_value, pa_high)) return;
      if (!line_ready(pa_low[43:6], stream_start) || !line_ready(pa_high[43:6], stream_start)) return;
      bytes = {mem_byte(pa_high + 1), mem_byte(pa_high), mem_byte(pa_low + 1), mem_byte(pa_low)};
      stale_checked++;
      if (bytes != uop[31:0])
        fail("micro-op does not hold the bytes in memory (stale line)", $sformatf(
             "insn %h at pa %h", bytes, pa_low), uop_text(pc, uop, 0));
      else pass();
    endfunction

    function bit line_ready(bit [37:0] line_pa, longint stream_start);
      if (!line_stored.exists(line_pa)) return 1;
      if (!line_synced.exists(line_pa)) return 0;
      return line_synced[line_pa] <= stream_start;
    endfunction
  endclass

  tb_scoreboard board;

endpackage
