// FTQ pointer arithmetic for a queue of DEPTH entries, included inside the
// br_ftq modules after their PTR_W, IDX_W, WRAP, LAST_IDX and DEPTH_POS
// parameters

function [PTR_W-1:0] ptr_inc;
  input [PTR_W-1:0] p;
  begin
    if (p[IDX_W-1:0] == LAST_IDX) ptr_inc = {~p[WRAP], {IDX_W{1'b0}}};
    else ptr_inc = p + 1'b1;
  end
endfunction

function [PTR_W-1:0] ptr_dec;
  input [PTR_W-1:0] p;
  begin
    if (p[IDX_W-1:0] == {IDX_W{1'b0}}) ptr_dec = {~p[WRAP], LAST_IDX};
    else ptr_dec = p - 1'b1;
  end
endfunction

// Distance of p from base, 0 to DEPTH for a pointer between them. A stale
// pointer behind base comes out above DEPTH, so "pos < count" is a full
// liveness test.
function [PTR_W-1:0] ptr_pos;
  input [PTR_W-1:0] p;
  input [PTR_W-1:0] base;
  begin
    if (p[WRAP] == base[WRAP]) ptr_pos = {1'b0, p[IDX_W-1:0]} - {1'b0, base[IDX_W-1:0]};
    else ptr_pos = {1'b0, p[IDX_W-1:0]} + DEPTH_POS - {1'b0, base[IDX_W-1:0]};
  end
endfunction

// The live pointer with index idx, taking base as the oldest entry
function [PTR_W-1:0] idx_to_ptr;
  input [IDX_W-1:0] idx;
  input [PTR_W-1:0] base;
  begin
    if (idx >= base[IDX_W-1:0]) idx_to_ptr = {base[WRAP], idx};
    else idx_to_ptr = {~base[WRAP], idx};
  end
endfunction

// a is older than b. Both must lie between the commit pointer and the tail
// and less than a queue apart, which holds for any two live entries.
function ptr_before;
  input [PTR_W-1:0] a;
  input [PTR_W-1:0] b;
  begin
    if (a[WRAP] == b[WRAP]) ptr_before = a[IDX_W-1:0] < b[IDX_W-1:0];
    else ptr_before = a[IDX_W-1:0] > b[IDX_W-1:0];
  end
endfunction
