-- Slice messages: requests, MSHRs, write-back and replay queue, commit atomic

const
  FIX_O2: true;        -- install closes the MSHR to new matches

  LINES: 2;            -- two lines of one set
  WAYS: 2;
  REQUESTERS: 2;
  MSHRS: 2;
  WBS: 1;
  REPLAYS: 2;
  TARGETS: 2;
  OPS: 3;              -- ops per requester
  MAXVER: REQUESTERS * OPS;
  MAXTICKET: REQUESTERS * OPS;

type
  line_t: 0..LINES-1;
  way_t: 0..WAYS-1;
  wayopt_t: 0..WAYS;
  req_t: 0..REQUESTERS-1;
  mshr_t: 0..MSHRS-1;
  mshropt_t: 0..MSHRS;
  wb_t: 0..WBS-1;
  wbopt_t: 0..WBS;
  slot_t: 0..REPLAYS-1;
  slotopt_t: 0..REPLAYS;
  target_t: 0..TARGETS-1;
  count_t: 0..TARGETS;
  ver_t: 0..MAXVER;
  ticket_t: 0..MAXTICKET;
  budget_t: 0..OPS;

  kind_t: enum { READ, READ_NA, WRITE_PART, WRITE_FULL, WRITE_NA };

  op_t: record
    req: req_t;
    kind: kind_t;
    line: line_t;
    ticket: ticket_t;
  end;

  tagway_t: record
    valid: boolean;
    pending: boolean;  -- new tag written at miss commit, fill not installed
    dirty: boolean;
    line: line_t;
    ver: ver_t;
  end;

  mshrstate_t: enum { M_FREE, M_OPEN, M_CLOSED };

  mshr_rec_t: record
    state: mshrstate_t;
    line: line_t;
    noalloc: boolean;
    way: way_t;
    filled: boolean;
    fill: ver_t;
    merged: boolean;
    buffer: ver_t;
    base: ver_t;
    count: count_t;
    target: array [target_t] of req_t;
    expect: array [target_t] of ver_t;
  end;

  wbstate_t: enum { W_FREE, W_READING, W_SENT, W_WRITTEN };

  wb_rec_t: record
    state: wbstate_t;
    line: line_t;
    ver: ver_t;
    whole: boolean;    -- victim line, not a write-around
  end;

  wait_t: enum { WAIT_ANY_MSHR, WAIT_MSHR, WAIT_WB, WAIT_LINE };

  replay_rec_t: record
    valid: boolean;
    woken: boolean;
    op: op_t;
    wait: wait_t;
    mshr: mshr_t;
    wb: wb_t;
  end;

  requester_t: record
    budget: budget_t;
    busy: boolean;
  end;

var
  tags: array [way_t] of tagway_t;
  plru: way_t;
  mshr: array [mshr_t] of mshr_rec_t;
  wb: array [wb_t] of wb_rec_t;
  replay: array [slot_t] of replay_rec_t;
  requester: array [req_t] of requester_t;
  mem: array [line_t] of ver_t;
  latest: array [line_t] of ver_t;
  next_ticket: ticket_t;
  tick: boolean;

-- HELPERS

function in_mask(r: req_t; w: way_t): boolean;
begin
  -- requester 0 owns way 0, requester 1 ways 0 and 1
  return r = 1 | w = 0;
end;

function is_read(k: kind_t): boolean;
begin
  return k = READ | k = READ_NA;
end;

function mshr_matches(m: mshr_t; l: line_t): boolean;
begin
  if mshr[m].state = M_OPEN then
    return mshr[m].line = l;
  elsif mshr[m].state = M_CLOSED & !FIX_O2 then
    return mshr[m].line = l;
  else
    return false;
  endif;
end;

function mshr_match(l: line_t): mshropt_t;
begin
  for m: mshr_t do
    if mshr_matches(m, l) then return m; endif;
  endfor;
  return MSHRS;
end;

function wb_match(l: line_t): wbopt_t;
begin
  for b: wb_t do
    if wb[b].state != W_FREE then
      if wb[b].line = l then return b; endif;
    endif;
  endfor;
  return WBS;
end;

function hit_way(l: line_t): wayopt_t;
begin
  for w: way_t do
    if tags[w].valid then
      if tags[w].line = l then return w; endif;
    endif;
  endfor;
  return WAYS;
end;

function free_mshr(): mshropt_t;
begin
  for m: mshr_t do
    if mshr[m].state = M_FREE then return m; endif;
  endfor;
  return MSHRS;
end;

function free_wb(): wbopt_t;
begin
  for b: wb_t do
    if wb[b].state = W_FREE then return b; endif;
  endfor;
  return WBS;
end;

function busy_wb(): wb_t;
begin
  for b: wb_t do
    if wb[b].state != W_FREE then return b; endif;
  endfor;
  error "no busy write-back entry";
  return 0;
end;

function free_slot(): slotopt_t;
begin
  for s: slot_t do
    if !replay[s].valid then return s; endif;
  endfor;
  return REPLAYS;
end;

function free_slots(): slotopt_t;
var n: slotopt_t;
begin
  n := 0;
  for s: slot_t do
    if !replay[s].valid then n := n + 1; endif;
  endfor;
  return n;
end;

-- Invalid first, then PLRU, among mask ways that are not fill-pending
function victim(r: req_t): wayopt_t;
begin
  for w: way_t do
    if in_mask(r, w) & !tags[w].valid then return w; endif;
  endfor;
  if in_mask(r, plru) & !tags[plru].pending then return plru; endif;
  for w: way_t do
    if in_mask(r, w) & !tags[w].pending then return w; endif;
  endfor;
  return WAYS;
end;

-- MSHR holding a fill-pending way of the mask
function pending_mshr(r: req_t): mshr_t;
begin
  for m: mshr_t do
    if mshr[m].state = M_OPEN & !mshr[m].noalloc then
      if in_mask(r, mshr[m].way) then return m; endif;
    endif;
  endfor;
  error "no MSHR holds a way of the mask";
  return 0;
end;

function older_parked(o: op_t): boolean;
begin
  for s: slot_t do
    if replay[s].valid then
      if replay[s].op.line = o.line & replay[s].op.ticket < o.ticket then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure touch(w: way_t);
begin
  plru := (w + 1) % WAYS;
end;

procedure wake_mshr(m: mshr_t);
begin
  for s: slot_t do
    if replay[s].valid & !replay[s].woken then
      if replay[s].wait = WAIT_ANY_MSHR then
        replay[s].woken := true;
      elsif replay[s].wait = WAIT_MSHR then
        if replay[s].mshr = m then replay[s].woken := true; endif;
      endif;
    endif;
  endfor;
end;

procedure wake_wb(b: wb_t);
begin
  for s: slot_t do
    if replay[s].valid & !replay[s].woken & replay[s].wait = WAIT_WB then
      if replay[s].wb = b then replay[s].woken := true; endif;
    endif;
  endfor;
end;

procedure wake_line(l: line_t);
begin
  for s: slot_t do
    if replay[s].valid & !replay[s].woken & replay[s].wait = WAIT_LINE then
      if replay[s].op.line = l then replay[s].woken := true; endif;
    endif;
  endfor;
end;

procedure respond(r: req_t; got: ver_t; expect: ver_t);
begin
  assert got = expect "read returned a stale version";
  requester[r].busy := false;
end;

procedure clear_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

procedure clear_wb(b: wb_t);
begin
  undefine wb[b];
  wb[b].state := W_FREE;
end;

procedure clear_slot(s: slot_t);
begin
  undefine replay[s];
  replay[s].valid := false;
end;

-- COMMIT

procedure park(o: op_t; replaying: boolean; s: slot_t; why: wait_t; m: mshr_t; b: wb_t);
var t: slotopt_t;
begin
  if replaying then
    t := s;
  else
    t := free_slot();
    if t = REPLAYS then error "replay queue overflow"; endif;
  endif;
  cover "park on any MSHR" why = WAIT_ANY_MSHR;
  cover "park on one MSHR" why = WAIT_MSHR;
  cover "park on a write-back" why = WAIT_WB;
  cover "park behind an older op" why = WAIT_LINE;
  cover "park again" replaying;
  undefine replay[t];
  replay[t].valid := true;
  replay[t].woken := false;
  replay[t].op := o;
  replay[t].wait := why;
  if why = WAIT_MSHR then replay[t].mshr := m; endif;
  if why = WAIT_WB then replay[t].wb := b; endif;
end;

procedure committed(o: op_t; replaying: boolean; s: slot_t);
begin
  for t: slot_t do
    if replay[t].valid & !(replaying & t = s) then
      assert !(replay[t].op.line = o.line & replay[t].op.ticket < o.ticket)
        "op committed ahead of an older op to the same line";
    endif;
  endfor;
  cover "replay commits" replaying;
  if replaying then
    clear_slot(s);
    wake_line(o.line);
  endif;
end;

procedure write_ack(o: op_t);
begin
  requester[o.req].busy := false;
end;

procedure commit(o: op_t; replaying: boolean; s: slot_t);
var
  l: line_t;
  m: mshropt_t;
  b: wbopt_t;
  w: wayopt_t;
  n: count_t;
begin
  l := o.line;

  -- older parked op on the line
  if older_parked(o) then
    park(o, replaying, s, WAIT_LINE, 0, 0);
    return;
  endif;

  -- secondary miss
  m := mshr_match(l);
  if m != MSHRS then
    if is_read(o.kind) then
      if mshr[m].count < TARGETS then
        n := mshr[m].count;
        mshr[m].target[n] := o.req;
        mshr[m].expect[n] := latest[l];
        mshr[m].count := n + 1;
        cover "read joins an MSHR" n > 0;
        committed(o, replaying, s);
      else
        park(o, replaying, s, WAIT_MSHR, m, 0);
      endif;
    elsif mshr[m].count = 0 then
      latest[l] := latest[l] + 1;
      mshr[m].merged := true;
      mshr[m].buffer := latest[l];
      if !mshr[m].noalloc then
        tags[mshr[m].way].dirty := true;
      endif;
      write_ack(o);
      cover "write merges into an MSHR" true;
      committed(o, replaying, s);
    else
      park(o, replaying, s, WAIT_MSHR, m, 0);
    endif;
    return;
  endif;

  -- pending write-back
  b := wb_match(l);
  if b != WBS then
    if is_read(o.kind) & wb[b].whole & wb[b].state != W_READING then
      respond(o.req, wb[b].ver, latest[l]);
      cover "read forwarded from a write-back" true;
      committed(o, replaying, s);
    else
      park(o, replaying, s, WAIT_WB, 0, b);
    endif;
    return;
  endif;

  -- hit
  w := hit_way(l);
  if w != WAYS then
    assert !tags[w].pending "fill-pending way without an open MSHR";
    if is_read(o.kind) then
      respond(o.req, tags[w].ver, latest[l]);
    else
      latest[l] := latest[l] + 1;
      tags[w].ver := latest[l];
      tags[w].dirty := true;
      write_ack(o);
    endif;
    touch(w);
    committed(o, replaying, s);
    return;
  endif;

  -- write-around
  if o.kind = WRITE_NA then
    b := free_wb();
    if b = WBS then
      park(o, replaying, s, WAIT_WB, 0, busy_wb());
      return;
    endif;
    latest[l] := latest[l] + 1;
    wb[b].state := W_SENT;
    wb[b].line := l;
    wb[b].ver := latest[l];
    wb[b].whole := false;
    write_ack(o);
    committed(o, replaying, s);
    return;
  endif;

  -- MSHR needed
  m := MSHRS;
  if o.kind != WRITE_FULL then
    m := free_mshr();
    if m = MSHRS then
      park(o, replaying, s, WAIT_ANY_MSHR, 0, 0);
      return;
    endif;
  endif;

  -- no-allocate read
  if o.kind = READ_NA then
    mshr[m].state := M_OPEN;
    mshr[m].line := l;
    mshr[m].noalloc := true;
    mshr[m].filled := false;
    mshr[m].merged := false;
    mshr[m].base := latest[l];
    mshr[m].count := 1;
    mshr[m].target[0] := o.req;
    mshr[m].expect[0] := latest[l];
    committed(o, replaying, s);
    return;
  endif;

  -- victim
  w := victim(o.req);
  if w = WAYS then
    park(o, replaying, s, WAIT_MSHR, pending_mshr(o.req), 0);
    return;
  endif;
  b := WBS;
  if tags[w].valid & tags[w].dirty then
    b := free_wb();
    if b = WBS then
      park(o, replaying, s, WAIT_WB, 0, busy_wb());
      return;
    endif;
    wb[b].state := W_READING;
    wb[b].line := tags[w].line;
    wb[b].ver := tags[w].ver;
    wb[b].whole := true;
    cover "dirty victim evicted" true;
  endif;

  -- set write
  undefine tags[w];
  tags[w].valid := true;
  tags[w].line := l;
  touch(w);
  if o.kind = WRITE_FULL then
    latest[l] := latest[l] + 1;
    tags[w].pending := false;
    tags[w].dirty := true;
    tags[w].ver := latest[l];
    write_ack(o);
  else
    tags[w].pending := true;
    tags[w].dirty := o.kind = WRITE_PART;
    mshr[m].state := M_OPEN;
    mshr[m].line := l;
    mshr[m].noalloc := false;
    mshr[m].way := w;
    mshr[m].filled := false;
    mshr[m].base := latest[l];
    mshr[m].count := 0;
    if o.kind = READ then
      mshr[m].merged := false;
      mshr[m].count := 1;
      mshr[m].target[0] := o.req;
      mshr[m].expect[0] := latest[l];
    else
      latest[l] := latest[l] + 1;
      mshr[m].merged := true;
      mshr[m].buffer := latest[l];
      write_ack(o);
    endif;
  endif;
  committed(o, replaying, s);
end;

-- REQUESTS

ruleset r: req_t; k: kind_t; l: line_t do
  rule "request"
    requester[r].budget > 0 & !requester[r].busy & free_slots() > 0
  ==>
  var o: op_t;
  begin
    o.req := r;
    o.kind := k;
    o.line := l;
    o.ticket := next_ticket;
    next_ticket := next_ticket + 1;
    requester[r].budget := requester[r].budget - 1;
    requester[r].busy := true;
    commit(o, false, 0);
  end;
endruleset;

-- REPLAY, OLDEST WOKEN FIRST

ruleset s: slot_t do
  rule "replay"
    replay[s].valid & replay[s].woken &
    forall t: slot_t do
      (replay[t].valid & replay[t].woken & t != s) -> replay[t].op.ticket > replay[s].op.ticket
    endforall
  ==>
  var o: op_t;
  begin
    o := replay[s].op;
    commit(o, true, s);
  end;
endruleset;

-- MEMORY AND MSHRS

ruleset m: mshr_t do
  rule "fill"
    mshr[m].state = M_OPEN & !mshr[m].filled
  ==>
  begin
    assert mem[mshr[m].line] = mshr[m].base "fill returned a stale line";
    mshr[m].filled := true;
    mshr[m].fill := mem[mshr[m].line];
  end;

  rule "install"
    mshr[m].state = M_OPEN & mshr[m].filled & !mshr[m].noalloc
  ==>
  var data: ver_t; w: way_t;
  begin
    if mshr[m].merged then data := mshr[m].buffer; else data := mshr[m].fill; endif;
    w := mshr[m].way;
    assert tags[w].valid & tags[w].pending & tags[w].line = mshr[m].line "install way lost";
    tags[w].pending := false;
    tags[w].ver := data;
    for t: target_t do
      if t < mshr[m].count then
        respond(mshr[m].target[t], data, mshr[m].expect[t]);
      endif;
    endfor;
    mshr[m].count := 0;
    undefine mshr[m].target;
    undefine mshr[m].expect;
    mshr[m].state := M_CLOSED;
  end;

  rule "retire"
    (mshr[m].state = M_CLOSED) | (mshr[m].state = M_OPEN & mshr[m].filled & mshr[m].noalloc)
  ==>
  var data: ver_t;
  begin
    if mshr[m].merged then data := mshr[m].buffer; else data := mshr[m].fill; endif;
    for t: target_t do
      if t < mshr[m].count then
        respond(mshr[m].target[t], data, mshr[m].expect[t]);
      endif;
    endfor;
    clear_mshr(m);
    wake_mshr(m);
  end;
endruleset;

ruleset b: wb_t do
  rule "victim read"
    wb[b].state = W_READING
  ==>
  begin
    wb[b].state := W_SENT;
  end;

  rule "memory write"
    wb[b].state = W_SENT
  ==>
  begin
    mem[wb[b].line] := wb[b].ver;
    wb[b].state := W_WRITTEN;
  end;

  rule "write response"
    wb[b].state = W_WRITTEN
  ==>
  begin
    clear_wb(b);
    wake_wb(b);
  end;
endruleset;

rule "quiescent"
  forall r: req_t do requester[r].budget = 0 & !requester[r].busy endforall &
  forall m: mshr_t do mshr[m].state = M_FREE endforall &
  forall b: wb_t do wb[b].state = W_FREE endforall
==>
begin
  tick := !tick;
end;

startstate
begin
  for w: way_t do
    undefine tags[w];
    tags[w].valid := false;
    tags[w].pending := false;
  endfor;
  plru := 0;
  for m: mshr_t do clear_mshr(m); endfor;
  for b: wb_t do clear_wb(b); endfor;
  for s: slot_t do clear_slot(s); endfor;
  for r: req_t do
    requester[r].budget := OPS;
    requester[r].busy := false;
  endfor;
  for l: line_t do
    mem[l] := 0;
    latest[l] := 0;
  endfor;
  next_ticket := 0;
  tick := false;
end;

-- OWNERSHIP

invariant "line in two ways"
  forall w: way_t do forall v: way_t do
    (w < v & tags[w].valid & tags[v].valid) -> tags[w].line != tags[v].line
  endforall endforall;

invariant "line in two open MSHRs"
  forall m: mshr_t do forall n: mshr_t do
    (m < n & mshr[m].state = M_OPEN & mshr[n].state = M_OPEN) -> mshr[m].line != mshr[n].line
  endforall endforall;

invariant "fill-pending way matches an open MSHR"
  forall w: way_t do
    (tags[w].valid & tags[w].pending) ->
      exists m: mshr_t do
        mshr[m].state = M_OPEN & !mshr[m].noalloc & mshr[m].way = w & mshr[m].line = tags[w].line
      endexists
  endforall;

-- MEMORY ORDER

invariant "read and write or two writes to one line at memory"
    (forall b: wb_t do forall c: wb_t do
      (b < c & wb[b].state != W_FREE & wb[c].state != W_FREE) -> wb[b].line != wb[c].line
    endforall endforall)
    &
    (forall b: wb_t do forall m: mshr_t do
      (wb[b].state != W_FREE & mshr[m].state = M_OPEN & !mshr[m].filled) -> wb[b].line != mshr[m].line
    endforall endforall);

-- DATA

invariant "latest write held by the owning copy"
  forall l: line_t do
    exists w: way_t do tags[w].valid & !tags[w].pending & tags[w].line = l endexists
    ->
    forall w: way_t do
      (tags[w].valid & !tags[w].pending & tags[w].line = l) -> tags[w].ver = latest[l]
    endforall
  endforall;

invariant "latest write held by memory or the line buffer"
  forall l: line_t do
    !(exists w: way_t do tags[w].valid & !tags[w].pending & tags[w].line = l endexists) ->
    (
      (exists m: mshr_t do mshr[m].state = M_OPEN & mshr[m].line = l & mshr[m].merged endexists)
      ->
      forall m: mshr_t do
        (mshr[m].state = M_OPEN & mshr[m].line = l & mshr[m].merged) -> mshr[m].buffer = latest[l]
      endforall
    )
    &
    (
      !(exists m: mshr_t do mshr[m].state = M_OPEN & mshr[m].line = l & mshr[m].merged endexists)
      ->
      (
        (exists b: wb_t do wb[b].state != W_FREE & wb[b].line = l endexists)
        ->
        forall b: wb_t do
          (wb[b].state != W_FREE & wb[b].line = l) -> wb[b].ver = latest[l]
        endforall
      )
      &
      (
        !(exists b: wb_t do wb[b].state != W_FREE & wb[b].line = l endexists) ->
        mem[l] = latest[l]
      )
    )
  endforall;
