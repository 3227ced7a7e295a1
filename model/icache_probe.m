-- Instruction cache probes, MSHRs, fills, fence.i and the fill builder

const
  LINES: 2;
  MSHRS: 2;
  MAX_VER: 2;
  -- Set to true to acknowledge probes (and mark decoder bytes) at
  -- acceptance instead of after the in-flight data read.
  EARLY_ACK: false;
  -- Set to true to let a demand miss allocate beside a poisoned MSHR.
  ALLOC_BESIDE_POISON: false;
  -- Set to true to let a data read in flight survive fence.i.
  FENCE_KEEPS_READ: false;
  -- Set to true to hide the fill register from the miss filters, probes
  -- and fence.i once its MSHR has freed.
  FILL_UNSEEN: false;

type
  line_t: 0..LINES-1;
  mshr_t: 0..MSHRS-1;
  ver_t: 0..MAX_VER;

  mshr_state_t: enum { M_FREE, M_REQ, M_RESP, M_DONE };
  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    poisoned: boolean;
    ver: ver_t;
    err: boolean;
  end;

  req_state_t: enum { R_IDLE, R_LOOKUP, R_READ, R_WAIT };
  req_rec_t: record
    state: req_state_t;
    line: line_t;
    min_ver: ver_t;
  end;

  bytes_rec_t: record
    valid: boolean;
    line: line_t;
    ver: ver_t;
    cacheable: boolean;
  end;

  -- A completed line waits here for its write; its MSHR is already free
  fill_rec_t: record
    valid: boolean;
    line: line_t;
    ver: ver_t;
    poisoned: boolean;
  end;

  probe_state_t: enum { P_NONE, P_SENT, P_ACCEPTED };
  probe_rec_t: record
    state: probe_state_t;
    line: line_t;
    ver: ver_t;
  end;

var
  mem: array [line_t] of ver_t;
  acked: array [line_t] of ver_t;
  writes: 0..MAX_VER;
  ic_valid: array [line_t] of boolean;
  ic_ver: array [line_t] of ver_t;
  mshr: array [mshr_t] of mshr_rec_t;
  fill: fill_rec_t;
  req: req_rec_t;
  -- A demand miss that found every MSHR busy is owed the next free one
  owed: boolean;
  decoder: bytes_rec_t;
  builder: bytes_rec_t;
  uoc_valid: array [line_t] of boolean;
  uoc_ver: array [line_t] of ver_t;
  probe: probe_rec_t;

function max_ver(a: ver_t; b: ver_t): ver_t;
begin
  if a > b then return a; else return b; endif;
end;

function fill_holds(l: line_t): boolean;
begin
  return !FILL_UNSEEN & fill.valid & fill.line = l;
end;

function mshr_holds(l: line_t): boolean;
begin
  for i: mshr_t do
    if mshr[i].state != M_FREE & mshr[i].line = l then return true; endif;
  endfor;
  return fill_holds(l);
end;

-- A demand miss waits on any MSHR of its line, poisoned or not, and on the
-- fill register.
function mshr_blocks(l: line_t): boolean;
begin
  if fill_holds(l) then return true; endif;
  for i: mshr_t do
    if mshr[i].state != M_FREE & mshr[i].line = l &
       !(ALLOC_BESIDE_POISON & mshr[i].poisoned) then
      return true;
    endif;
  endfor;
  return false;
end;

function free_count(): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for i: mshr_t do
    if mshr[i].state = M_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

procedure allocate(l: line_t);
var done: boolean;
begin
  done := false;
  for i: mshr_t do
    if !done & mshr[i].state = M_FREE then
      mshr[i].state := M_REQ;
      mshr[i].line := l;
      mshr[i].poisoned := false;
      undefine mshr[i].ver;
      mshr[i].err := false;
      done := true;
    endif;
  endfor;
  assert done "allocation without a free MSHR";
end;

procedure free_mshr(i: mshr_t);
begin
  mshr[i].state := M_FREE;
  undefine mshr[i].line;
  mshr[i].poisoned := false;
  undefine mshr[i].ver;
  mshr[i].err := false;
end;

procedure clear_fill();
begin
  fill.valid := false;
  undefine fill.line;
  undefine fill.ver;
  fill.poisoned := false;
end;

-- A retirement sends the waiting demand back to its lookup
procedure wake();
begin
  if req.state = R_WAIT then req.state := R_LOOKUP; endif;
end;

procedure clear_bytes(var b: bytes_rec_t);
begin
  b.valid := false;
  undefine b.line;
  undefine b.ver;
  undefine b.cacheable;
end;

procedure serve(l: line_t; v: ver_t);
begin
  assert v >= req.min_ver "stale data served after an acknowledged probe or fence.i";
end;

-- Bytes read before a probe of their line are delivered but never cached.
procedure mark_probed(l: line_t);
begin
  if decoder.valid & decoder.line = l then decoder.cacheable := false; endif;
  if builder.valid & builder.line = l then builder.cacheable := false; endif;
  uoc_valid[l] := false;
  undefine uoc_ver[l];
end;

procedure finish_probe();
begin
  acked[probe.line] := max_ver(acked[probe.line], probe.ver);
  if !EARLY_ACK then mark_probed(probe.line); endif;
  probe.state := P_NONE;
  undefine probe.line;
  undefine probe.ver;
end;

startstate
begin
  for l: line_t do
    mem[l] := 0;
    acked[l] := 0;
    ic_valid[l] := false;
    undefine ic_ver[l];
    uoc_valid[l] := false;
    undefine uoc_ver[l];
  endfor;
  writes := 0;
  for i: mshr_t do
    mshr[i].state := M_FREE;
    undefine mshr[i].line;
    mshr[i].poisoned := false;
    undefine mshr[i].ver;
    mshr[i].err := false;
  endfor;
  clear_fill();
  req.state := R_IDLE;
  undefine req.line;
  undefine req.min_ver;
  owed := false;
  clear_bytes(decoder);
  clear_bytes(builder);
  probe.state := P_NONE;
  undefine probe.line;
  undefine probe.ver;
end;

-- L2: a code write that the L2 follows with a probe
ruleset l: line_t do
  rule "l2 write and probe"
    writes < MAX_VER & probe.state = P_NONE
  ==>
  begin
    writes := writes + 1;
    mem[l] := mem[l] + 1;
    probe.state := P_SENT;
    probe.line := l;
    probe.ver := mem[l];
  end;
endruleset;

-- Core: a store seen by no probe, followed by fence.i with its redirect
ruleset l: line_t do
  rule "store and fence.i"
    writes < MAX_VER
  ==>
  var snapshot: array [line_t] of ver_t;
  begin
    writes := writes + 1;
    mem[l] := mem[l] + 1;
    for k: line_t do snapshot[k] := mem[k]; endfor;
    for k: line_t do
      ic_valid[k] := false;
      uoc_valid[k] := false;
      undefine uoc_ver[k];
    endfor;
    for i: mshr_t do
      if mshr[i].state != M_FREE then mshr[i].poisoned := true; endif;
    endfor;
    if fill.valid & !FILL_UNSEEN then fill.poisoned := true; endif;
    -- The redirect that comes with the flush kills the demand path.
    if !(FENCE_KEEPS_READ & req.state = R_READ) then
      req.state := R_IDLE;
      undefine req.line;
      undefine req.min_ver;
      owed := false;
    endif;
    clear_bytes(decoder);
    clear_bytes(builder);
    for k: line_t do acked[k] := max_ver(acked[k], snapshot[k]); endfor;
  end;
endruleset;

-- Cache: accept the probe
rule "probe accept"
  probe.state = P_SENT
==>
begin
  -- Only the valid bit is cleared: the data array keeps the old bytes.
  ic_valid[probe.line] := false;
  for i: mshr_t do
    if mshr[i].state != M_FREE & mshr[i].line = probe.line then
      mshr[i].poisoned := true;
    endif;
  endfor;
  if fill_holds(probe.line) then fill.poisoned := true; endif;
  if EARLY_ACK then
    mark_probed(probe.line);
    finish_probe();
  else
    probe.state := P_ACCEPTED;
  endif;
end;

-- Cache: acknowledge once no lookup that hit the line can still read it
rule "probe ack"
  probe.state = P_ACCEPTED & !(req.state = R_READ & req.line = probe.line)
==>
begin
  finish_probe();
end;

-- Replacement may drop any line
ruleset l: line_t do
  rule "evict"
    ic_valid[l]
  ==>
  begin
    ic_valid[l] := false;
  end;
endruleset;

-- Demand requester
ruleset l: line_t do
  rule "demand issue"
    req.state = R_IDLE
  ==>
  begin
    req.state := R_LOOKUP;
    req.line := l;
    req.min_ver := acked[l];
  end;
endruleset;

rule "demand lookup"
  req.state = R_LOOKUP
==>
begin
  owed := false;
  if uoc_valid[req.line] then
    serve(req.line, uoc_ver[req.line]);
    req.state := R_IDLE;
    undefine req.line;
    undefine req.min_ver;
  elsif ic_valid[req.line] then
    req.state := R_READ;
  elsif mshr_blocks(req.line) then
    req.state := R_WAIT;
  elsif free_count() > 0 then
    allocate(req.line);
    req.state := R_WAIT;
  else
    req.state := R_WAIT;
    owed := true;
  endif;
end;

-- The data read one cycle after the tag hit
rule "demand read"
  req.state = R_READ & !decoder.valid
==>
begin
  serve(req.line, ic_ver[req.line]);
  decoder.valid := true;
  decoder.line := req.line;
  decoder.ver := ic_ver[req.line];
  decoder.cacheable := true;
  req.state := R_IDLE;
  undefine req.line;
  undefine req.min_ver;
end;

-- Prefetch: any free MSHR unless a demand miss is owed one, dropped if
-- present or held
ruleset l: line_t do
  rule "prefetch"
    !ic_valid[l] & !mshr_holds(l) & free_count() >= 1 & !owed
  ==>
  begin
    allocate(l);
  end;
endruleset;

-- L2 serves a read with the data it holds at that moment
ruleset i: mshr_t do
  rule "l2 serve"
    mshr[i].state = M_REQ
  ==>
  begin
    mshr[i].state := M_RESP;
    mshr[i].ver := mem[mshr[i].line];
    mshr[i].err := false;
  end;

  rule "l2 serve with error"
    mshr[i].state = M_REQ
  ==>
  begin
    mshr[i].state := M_RESP;
    undefine mshr[i].ver;
    mshr[i].err := true;
  end;

  -- The second beat moves a good line into an empty fill register and
  -- frees the MSHR and its ID at once. Otherwise the line waits in its
  -- MSHR.
  rule "beats arrive"
    mshr[i].state = M_RESP
  ==>
  begin
    if !mshr[i].poisoned & !mshr[i].err & !fill.valid then
      fill.valid := true;
      fill.line := mshr[i].line;
      fill.ver := mshr[i].ver;
      fill.poisoned := false;
      free_mshr(i);
      wake();
    else
      mshr[i].state := M_DONE;
    endif;
  end;

  -- A waiting line enters the fill register when it empties, and a
  -- poisoned or failed one retires without a fill
  rule "retire"
    mshr[i].state = M_DONE & (mshr[i].poisoned | mshr[i].err | !fill.valid)
  ==>
  var l: line_t;
  begin
    l := mshr[i].line;
    if !mshr[i].poisoned & !mshr[i].err then
      fill.valid := true;
      fill.line := l;
      fill.ver := mshr[i].ver;
      fill.poisoned := false;
    elsif req.state = R_WAIT & req.line = l & mshr[i].err & !mshr[i].poisoned then
      -- The failed line answers its demand with a fault
      req.state := R_IDLE;
      undefine req.line;
      undefine req.min_ver;
    endif;
    free_mshr(i);
    wake();
  end;
endruleset;

-- Fill write, after any number of demand reads
rule "fill write"
  fill.valid
==>
begin
  if !fill.poisoned then
    assert !ic_valid[fill.line] "fill of a line that is already present";
    ic_valid[fill.line] := true;
    ic_ver[fill.line] := fill.ver;
  endif;
  clear_fill();
  wake();
end;

-- Decoder hands its bytes to the fill builder
rule "decode"
  decoder.valid & !builder.valid
==>
begin
  builder := decoder;
  clear_bytes(decoder);
end;

-- Fill builder writes its line into the micro-op cache
rule "uoc write"
  builder.valid
==>
begin
  if builder.cacheable then
    uoc_valid[builder.line] := true;
    uoc_ver[builder.line] := builder.ver;
  endif;
  clear_bytes(builder);
end;

invariant "no two MSHRs hold one line"
  forall i: mshr_t do forall j: mshr_t do
    (i != j & mshr[i].state != M_FREE & mshr[j].state != M_FREE)
      -> mshr[i].line != mshr[j].line
  endforall endforall;

invariant "cached lines are at least as new as the acknowledgement"
  forall l: line_t do
    (ic_valid[l] -> ic_ver[l] >= acked[l]) &
    (uoc_valid[l] -> uoc_ver[l] >= acked[l])
  endforall;

invariant "no MSHR holds the line in the fill register"
  forall i: mshr_t do
    (fill.valid & mshr[i].state != M_FREE) -> mshr[i].line != fill.line
  endforall;

invariant "a free MSHR holds nothing"
  forall i: mshr_t do
    mshr[i].state = M_FREE -> !mshr[i].poisoned
  endforall;

liveness "every demand completes"
  req.state = R_IDLE;
