// Halfword and pointer helpers of the micro-op cache path, included inside
// br_sel_uoc and br_sel_uoc_cut

// Increment with a log-depth carry. Written out because synthesis maps a
// plain "+ 1" on these paths to a ripple chain that misses the clock.
function [HIGH_W-1:0] increment;
  input [HIGH_W-1:0] value;
  reg [HIGH_W-1:0] ones;
  begin
    ones = value;
    for (level = 1; level < HIGH_W; level = level * 2)
    for (bit_index = HIGH_W - 1; bit_index >= level; bit_index = bit_index - 1)
    ones[bit_index] = ones[bit_index] & ones[bit_index-level];
    increment = value ^ {ones[HIGH_W-2:0], 1'b1};
  end
endfunction

// Halfword compares on 8-bit distances taken modulo 256

function hw_positive;
  input [HW_W-1:0] d;
  begin
    hw_positive = (d != {HW_W{1'b0}}) && !d[HW_W-1];
  end
endfunction

// Offset s from the line entry is at or past the signed distance d
function at_or_past;
  input [VB_W-1:0] s;
  input [HW_W-1:0] d;
  begin
    at_or_past = d[HW_W-1] || ({{(HW_W - VB_W) {1'b0}}, s} >= d);
  end
endfunction

// p lies before limit. In a full FTQ the oldest block has the tail's
// index with the other wrap, which the plain age compare does not order.
function ahead_of;
  input [PTR_W-1:0] p;
  input [PTR_W-1:0] limit;
  begin
    ahead_of = br_ptr_older(p, limit) || (p == {~limit[PTR_W-1], limit[IDX_W-1:0]});
  end
endfunction

// Pointer plus a small step, all steps side by side rather than chained
function [PTR_W-1:0] ptr_add;
  input [PTR_W-1:0] p;
  input [2:0] step;
  reg [IDX_W:0] sum;
  begin
    sum = {1'b0, p[IDX_W-1:0]} + {{(IDX_W - 2) {1'b0}}, step};
    if (sum >= DEPTH) ptr_add = {~p[PTR_W-1], sum[IDX_W-1:0] - DEPTH[IDX_W-1:0]};
    else ptr_add = {p[PTR_W-1], sum[IDX_W-1:0]};
  end
endfunction

// The copy keeps a block's end as a rel, so a squash writes it without
// reading the block's start
function [HW_W-1:0] end_hw;
  input [3:0] start_bits;
  input [REL_W-1:0] end_rel;
  begin
    end_hw = {start_bits, 4'b0000} + {2'b00, end_rel};
  end
endfunction

// A taken end in the extra window (rel 33) belongs to a 32-bit branch on
// the second window's last halfword. No instruction of the block starts
// past that window, so the copies keep the window end (rel 32) and a flag.
function extra_end;
  input [REL_W-1:0] end_rel;
  begin
    extra_end = end_rel[REL_W-1] && (end_rel[REL_W-2:0] != {(REL_W - 1) {1'b0}});
  end
endfunction

function [REL_W-1:0] last_rel;
  input [REL_W-1:0] end_rel;
  begin
    last_rel = extra_end(end_rel) ? {1'b1, {(REL_W - 1) {1'b0}}} : end_rel;
  end
endfunction

// A squash end rel + keep in the extra window, from the bits of rel, so the
// clamp to the window end waits on no add
function past_window;
  input [REL_W-1:0] rel;
  input keep;
  begin
    past_window = rel[REL_W-1] && ((rel[REL_W-2:0] != {(REL_W - 1) {1'b0}}) || keep);
  end
endfunction
