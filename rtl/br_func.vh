// FTQ pointer helpers, included inside module bodies

// a is older than b
function br_ptr_older;
  input [`BR_FTQ_PTR_W-1:0] a;
  input [`BR_FTQ_PTR_W-1:0] b;
  begin
    if (a[`BR_FTQ_PTR_W-1] == b[`BR_FTQ_PTR_W-1]) br_ptr_older = a[`BR_FTQ_IDX_W-1:0] < b[`BR_FTQ_IDX_W-1:0];
    else br_ptr_older = a[`BR_FTQ_IDX_W-1:0] > b[`BR_FTQ_IDX_W-1:0];
  end
endfunction

// next pointer, wrapping at the queue depth
function [`BR_FTQ_PTR_W-1:0] br_ptr_inc;
  input [`BR_FTQ_PTR_W-1:0] a;
  begin
    if (a[`BR_FTQ_IDX_W-1:0] == `BR_FTQ_DEPTH - 1) br_ptr_inc = {~a[`BR_FTQ_PTR_W-1], {`BR_FTQ_IDX_W{1'b0}}};
    else br_ptr_inc = a + 1'b1;
  end
endfunction

// work at (p, r) is removed by the squash point (sp, sr, keep)
function br_squashed;
  input [`BR_FTQ_PTR_W-1:0] p;
  input [`BR_REL_W-1:0] r;
  input [`BR_FTQ_PTR_W-1:0] sp;
  input [`BR_REL_W-1:0] sr;
  input keep;
  begin
    if (p == sp) br_squashed = (r > sr) || ((r == sr) && !keep);
    else br_squashed = br_ptr_older(sp, p);
  end
endfunction
