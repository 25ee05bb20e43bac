-- Slice tag pipeline T0-T4, cycle by cycle, with MSHRs, write-back and replay queue

const
  FIX_O1: true;        -- younger ops see write-back allocations made at T4
  FIX_O2: true;        -- install closes the MSHR to new matches
  FIX_O3: true;        -- younger ops see parks made at T4
  FIX_L2: true;        -- park admission by credit at T0

  -- The set hold of rule 1 is what makes every T4 decision visible. With O1
  -- or O3 removed it is replaced by forwarding of every T4 result except the
  -- one the finding is about.
  HOLD: FIX_O1 & FIX_O3;

  SETS: 2;
  LINES: 3;            -- lines 0 and 1 in set 0, line 2 in set 1
  WAYS: 2;
  REQUESTERS: 2;
  OUTSTANDING: 2;      -- ops in flight for requester 1, requester 0 has one
  MSHRS: 2;
  WBS: 1;
  REPLAYS: 2;
  TARGETS: 2;
  OPS: 2;              -- ops per requester
  MAXVER: REQUESTERS * OPS;
  MAXTICKET: REQUESTERS * OPS;

type
  set_t: 0..SETS-1;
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
  inflight_t: 0..OUTSTANDING;
  stage_t: 1..4;
  stagecount_t: 0..4;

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

  tagset_t: array [way_t] of tagway_t;

  mshrstate_t: enum { M_FREE, M_OPEN, M_CLOSED };

  mshr_rec_t: record
    state: mshrstate_t;
    line: line_t;
    noalloc: boolean;
    way: way_t;
    filled: boolean;
    install: boolean;  -- install op issued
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
    issued: boolean;   -- replaying in T1-T4
    op: op_t;
    wait: wait_t;
    mshr: mshr_t;
    wb: wb_t;
  end;

  requester_t: record
    budget: budget_t;
    inflight: inflight_t;
  end;

  -- T1 read
  snapshot_t: record
    ways: tagset_t;
    plru: way_t;
    mshr: mshropt_t;
    wb: wbopt_t;
    parked: boolean;
  end;

  stagekind_t: enum { S_NEW, S_REPLAY, S_INSTALL };

  stage_rec_t: record
    valid: boolean;
    kind: stagekind_t;
    set: set_t;
    op: op_t;
    slot: slot_t;
    mshr: mshr_t;
    snap: snapshot_t;
  end;

var
  tags: array [set_t] of tagset_t;
  plru: array [set_t] of way_t;
  mshr: array [mshr_t] of mshr_rec_t;
  wb: array [wb_t] of wb_rec_t;
  replay: array [slot_t] of replay_rec_t;
  requester: array [req_t] of requester_t;
  mem: array [line_t] of ver_t;
  latest: array [line_t] of ver_t;
  pipe: array [stage_t] of stage_rec_t;
  set_write_due: boolean;
  next_ticket: ticket_t;
  tick: boolean;

-- HELPERS

function set_of(l: line_t): set_t;
begin
  if l = LINES - 1 then return 1; else return 0; endif;
end;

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

function wb_holds(b: wb_t; l: line_t): boolean;
begin
  if wb[b].state != W_FREE then return wb[b].line = l; endif;
  return false;
end;

function wb_match(l: line_t): wbopt_t;
begin
  for b: wb_t do
    if wb_holds(b, l) then return b; endif;
  endfor;
  return WBS;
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

function hit_way(ways: tagset_t; l: line_t): wayopt_t;
begin
  for w: way_t do
    if ways[w].valid then
      if ways[w].line = l then return w; endif;
    endif;
  endfor;
  return WAYS;
end;

-- Invalid first, then PLRU, among mask ways that are not fill-pending
function victim(ways: tagset_t; lru: way_t; r: req_t): wayopt_t;
begin
  for w: way_t do
    if in_mask(r, w) & !ways[w].valid then return w; endif;
  endfor;
  if in_mask(r, lru) & !ways[lru].pending then return lru; endif;
  for w: way_t do
    if in_mask(r, w) & !ways[w].pending then return w; endif;
  endfor;
  return WAYS;
end;

-- Lowest open MSHR holding a fill-pending way of the mask in this set
function pending_mshr(r: req_t; s: set_t): mshropt_t;
begin
  for m: mshr_t do
    if mshr[m].state = M_OPEN then
      if !mshr[m].noalloc & set_of(mshr[m].line) = s & in_mask(r, mshr[m].way) then
        return m;
      endif;
    endif;
  endfor;
  return MSHRS;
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

function same_way(a: tagway_t; b: tagway_t): boolean;
begin
  if a.valid != b.valid then return false; endif;
  if !a.valid then return true; endif;
  if a.line != b.line | a.pending != b.pending | a.dirty != b.dirty then return false; endif;
  if a.pending then return true; endif;
  return a.ver = b.ver;
end;

function held(s: set_t): boolean;
begin
  if !HOLD then return false; endif;
  for st: stage_t do
    if pipe[st].valid then
      if pipe[st].set = s then return true; endif;
    endif;
  endfor;
  return false;
end;

function new_in_pipe(): stagecount_t;
var n: stagecount_t;
begin
  n := 0;
  for st: stage_t do
    if pipe[st].valid then
      if pipe[st].kind = S_NEW then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function admitted(): boolean;
begin
  if FIX_L2 then
    return free_slots() > new_in_pipe();
  else
    return free_slots() > 0;
  endif;
end;

procedure wake_mshr(m: mshr_t);
begin
  for s: slot_t do
    if replay[s].valid & !replay[s].woken & !replay[s].issued then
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
    if replay[s].valid & !replay[s].woken & !replay[s].issued then
      if replay[s].wait = WAIT_WB & replay[s].wb = b then replay[s].woken := true; endif;
    endif;
  endfor;
end;

procedure wake_line(l: line_t);
begin
  for s: slot_t do
    if replay[s].valid & !replay[s].woken & !replay[s].issued then
      if replay[s].wait = WAIT_LINE & replay[s].op.line = l then replay[s].woken := true; endif;
    endif;
  endfor;
end;

procedure respond(r: req_t; got: ver_t; expect: ver_t);
begin
  assert got = expect "read returned a stale version";
  requester[r].inflight := requester[r].inflight - 1;
end;

procedure write_ack(o: op_t);
begin
  requester[o.req].inflight := requester[o.req].inflight - 1;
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

procedure clear_stage(st: stage_t);
begin
  undefine pipe[st];
  pipe[st].valid := false;
end;

-- T4 COMMIT

procedure park(o: op_t; replaying: boolean; s: slot_t; why: wait_t; m: mshr_t; b: wb_t; woken: boolean);
var t: slotopt_t;
begin
  cover "park on any MSHR" why = WAIT_ANY_MSHR;
  cover "park on one MSHR" why = WAIT_MSHR;
  cover "park on a write-back" why = WAIT_WB;
  cover "park behind an older op" why = WAIT_LINE;
  cover "park again" replaying;
  cover "park already woken" woken;
  if replaying then
    t := s;
  else
    t := free_slot();
    if t = REPLAYS then error "replay queue overflow"; endif;
  endif;
  undefine replay[t];
  replay[t].valid := true;
  replay[t].woken := woken;
  replay[t].issued := false;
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

procedure commit(o: op_t; replaying: boolean; s: slot_t; snap: snapshot_t);
var
  l: line_t;
  set: set_t;
  ways: tagset_t;
  lru: way_t;
  vm: mshropt_t;
  vb: wbopt_t;
  parked: boolean;
  m: mshropt_t;
  b: wbopt_t;
  w: wayopt_t;
  n: count_t;
begin
  l := o.line;
  set := set_of(l);

  -- view of the state
  if HOLD then
    ways := snap.ways;
    lru := snap.plru;
    vm := snap.mshr;
    vb := snap.wb;
    parked := snap.parked;
    for x: way_t do
      assert same_way(ways[x], tags[set][x]) "tag read at T1 is stale at T4";
    endfor;
    assert lru = plru[set] "PLRU read at T1 is stale at T4";
    assert mshr_match(l) = vm | (mshr_match(l) = MSHRS & vm != MSHRS) "MSHR CAM at T1 is stale at T4";
    assert wb_match(l) = vb | (wb_match(l) = WBS & vb != WBS) "write-back CAM at T1 is stale at T4";
    assert older_parked(o) = parked "replay CAM at T1 is stale at T4";
  else
    ways := tags[set];
    lru := plru[set];
    vm := mshr_match(l);
    if FIX_O1 then vb := wb_match(l); else vb := snap.wb; endif;
    if FIX_O3 then parked := older_parked(o); else parked := snap.parked; endif;
  endif;

  -- MSHR match re-checked live
  if vm != MSHRS then
    if !mshr_matches(vm, l) then
      cover "MSHR retired between T1 and T4" true;
      vm := MSHRS;
    endif;
  endif;

  -- older parked op on the line
  if parked then
    park(o, replaying, s, WAIT_LINE, 0, 0, false);
    return;
  endif;

  -- secondary miss
  if vm != MSHRS then
    m := vm;
    if is_read(o.kind) then
      if mshr[m].count < TARGETS then
        n := mshr[m].count;
        mshr[m].target[n] := o.req;
        mshr[m].expect[n] := latest[l];
        mshr[m].count := n + 1;
        cover "read joins an MSHR" n > 0;
        committed(o, replaying, s);
      else
        park(o, replaying, s, WAIT_MSHR, m, 0, false);
      endif;
    elsif mshr[m].count = 0 then
      latest[l] := latest[l] + 1;
      mshr[m].merged := true;
      mshr[m].buffer := latest[l];
      if !mshr[m].noalloc then
        if !ways[mshr[m].way].dirty then
          ways[mshr[m].way].dirty := true;
          tags[set] := ways;
          set_write_due := true;
        endif;
      endif;
      write_ack(o);
      cover "write merges into an MSHR" true;
      committed(o, replaying, s);
    else
      park(o, replaying, s, WAIT_MSHR, m, 0, false);
    endif;
    return;
  endif;

  -- pending write-back, re-checked live
  if vb != WBS then
    b := vb;
    if !wb_holds(b, l) then
      park(o, replaying, s, WAIT_WB, 0, b, true);
    elsif is_read(o.kind) & wb[b].whole & wb[b].state != W_READING then
      respond(o.req, wb[b].ver, latest[l]);
      cover "read forwarded from a write-back" true;
      committed(o, replaying, s);
    else
      park(o, replaying, s, WAIT_WB, 0, b, false);
    endif;
    return;
  endif;

  -- hit
  w := hit_way(ways, l);
  if w != WAYS then
    assert !ways[w].pending "fill-pending way without an open MSHR";
    if is_read(o.kind) then
      respond(o.req, tags[set][w].ver, latest[l]);
    else
      latest[l] := latest[l] + 1;
      tags[set][w].ver := latest[l];
      if !ways[w].dirty then
        ways[w].dirty := true;
        ways[w].ver := latest[l];
        tags[set] := ways;
        set_write_due := true;
      endif;
      write_ack(o);
    endif;
    plru[set] := (w + 1) % WAYS;
    committed(o, replaying, s);
    return;
  endif;

  -- write-around
  if o.kind = WRITE_NA then
    b := free_wb();
    if b = WBS then
      park(o, replaying, s, WAIT_WB, 0, busy_wb(), false);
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
      park(o, replaying, s, WAIT_ANY_MSHR, 0, 0, false);
      return;
    endif;
  endif;

  -- no-allocate read
  if o.kind = READ_NA then
    mshr[m].state := M_OPEN;
    mshr[m].line := l;
    mshr[m].noalloc := true;
    mshr[m].filled := false;
    mshr[m].install := false;
    mshr[m].merged := false;
    mshr[m].base := latest[l];
    mshr[m].count := 1;
    mshr[m].target[0] := o.req;
    mshr[m].expect[0] := latest[l];
    committed(o, replaying, s);
    return;
  endif;

  -- victim
  w := victim(ways, lru, o.req);
  if w = WAYS then
    m := pending_mshr(o.req, set);
    if m = MSHRS then
      park(o, replaying, s, WAIT_ANY_MSHR, 0, 0, true);
    else
      park(o, replaying, s, WAIT_MSHR, m, 0, false);
    endif;
    return;
  endif;
  b := WBS;
  if ways[w].valid & ways[w].dirty then
    b := free_wb();
    if b = WBS then
      park(o, replaying, s, WAIT_WB, 0, busy_wb(), false);
      return;
    endif;
    wb[b].state := W_READING;
    wb[b].line := ways[w].line;
    wb[b].ver := tags[set][w].ver;
    wb[b].whole := true;
    cover "dirty victim evicted" true;
  endif;

  -- set write
  undefine ways[w];
  ways[w].valid := true;
  ways[w].line := l;
  if o.kind = WRITE_FULL then
    latest[l] := latest[l] + 1;
    ways[w].pending := false;
    ways[w].dirty := true;
    ways[w].ver := latest[l];
    write_ack(o);
  else
    ways[w].pending := true;
    ways[w].dirty := o.kind = WRITE_PART;
    mshr[m].state := M_OPEN;
    mshr[m].line := l;
    mshr[m].noalloc := false;
    mshr[m].way := w;
    mshr[m].filled := false;
    mshr[m].install := false;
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
  tags[set] := ways;
  plru[set] := (w + 1) % WAYS;
  set_write_due := true;
  committed(o, replaying, s);
end;

procedure install(m: mshr_t);
var data: ver_t; w: way_t; set: set_t;
begin
  if mshr[m].merged then data := mshr[m].buffer; else data := mshr[m].fill; endif;
  w := mshr[m].way;
  set := set_of(mshr[m].line);
  assert tags[set][w].valid & tags[set][w].pending & tags[set][w].line = mshr[m].line "install way lost";
  tags[set][w].pending := false;
  tags[set][w].ver := data;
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

-- ONE CLOCK EDGE

procedure take_snapshot(var snap: snapshot_t; o: op_t);
var l: line_t;
begin
  l := o.line;
  snap.ways := tags[set_of(l)];
  snap.plru := plru[set_of(l)];
  snap.mshr := mshr_match(l);
  snap.wb := wb_match(l);
  snap.parked := older_parked(o);
end;

function install_ready(m: mshr_t): boolean;
begin
  if mshr[m].state = M_OPEN then
    if mshr[m].filled & !mshr[m].noalloc & !mshr[m].install then
      return !held(set_of(mshr[m].line));
    endif;
  endif;
  return false;
end;

function replay_ready(s: slot_t): boolean;
begin
  if replay[s].valid then
    if replay[s].woken & !replay[s].issued then
      return !held(set_of(replay[s].op.line));
    endif;
  endif;
  return false;
end;

-- Installs first, then the oldest woken replay whose set is not held
function issue_install(): mshropt_t;
begin
  for m: mshr_t do
    if install_ready(m) then return m; endif;
  endfor;
  return MSHRS;
end;

function issue_replay(): slotopt_t;
var best: slotopt_t;
begin
  best := REPLAYS;
  for s: slot_t do
    if replay_ready(s) then
      if best = REPLAYS then
        best := s;
      elsif replay[s].op.ticket < replay[best].op.ticket then
        best := s;
      endif;
    endif;
  endfor;
  return best;
end;

function internal_issue(): boolean;
begin
  return !set_write_due & (issue_install() != MSHRS | issue_replay() != REPLAYS);
end;

procedure clock(has_new: boolean; o_new: op_t);
var
  m: mshropt_t;
  s: slotopt_t;
  entry: stage_rec_t;
  last: stage_rec_t;
  o: op_t;
begin
  -- T0
  undefine entry;
  entry.valid := false;
  if set_write_due then
    set_write_due := false;
  else
    m := issue_install();
    s := issue_replay();
    if m != MSHRS then
      entry.valid := true;
      entry.kind := S_INSTALL;
      entry.set := set_of(mshr[m].line);
      entry.mshr := m;
      mshr[m].install := true;
    elsif s != REPLAYS then
      entry.valid := true;
      entry.kind := S_REPLAY;
      entry.set := set_of(replay[s].op.line);
      entry.op := replay[s].op;
      entry.slot := s;
      replay[s].issued := true;
      replay[s].woken := false;
    elsif has_new then
      entry.valid := true;
      entry.kind := S_NEW;
      entry.set := set_of(o_new.line);
      entry.op := o_new;
      entry.op.ticket := next_ticket;
      next_ticket := next_ticket + 1;
      requester[o_new.req].budget := requester[o_new.req].budget - 1;
      requester[o_new.req].inflight := requester[o_new.req].inflight + 1;
    endif;
  endif;

  -- T4
  last := pipe[4];
  if last.valid then
    if last.kind = S_INSTALL then
      install(last.mshr);
    else
      o := last.op;
      commit(o, last.kind = S_REPLAY, last.slot, last.snap);
    endif;
  endif;

  -- advance
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  pipe[1] := entry;
  if entry.valid & entry.kind != S_INSTALL then
    take_snapshot(pipe[1].snap, entry.op);
  endif;
  cover "two ops in the pipe"
    exists x: stage_t do exists y: stage_t do
      x < y & pipe[x].valid & pipe[y].valid
    endexists endexists;
  cover "install and request in the pipe"
    exists x: stage_t do exists y: stage_t do
      pipe[x].valid & pipe[y].valid & pipe[x].kind = S_INSTALL & pipe[y].kind = S_NEW
    endexists endexists;
end;

ruleset r: req_t; k: kind_t; l: line_t do
  rule "clock with a new request"
    requester[r].budget > 0 & (requester[r].inflight = 0 | (r = 1 & requester[r].inflight < OUTSTANDING)) &
    !set_write_due & !internal_issue() & !held(set_of(l)) & admitted()
  ==>
  var o: op_t;
  begin
    o.req := r;
    o.kind := k;
    o.line := l;
    o.ticket := 0;
    clock(true, o);
  end;
endruleset;

rule "clock"
  set_write_due | internal_issue() |
  exists st: stage_t do pipe[st].valid endexists
==>
var o: op_t;
begin
  undefine o;
  clock(false, o);
end;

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
  forall r: req_t do requester[r].budget = 0 & requester[r].inflight = 0 endforall &
  forall m: mshr_t do mshr[m].state = M_FREE endforall &
  forall b: wb_t do wb[b].state = W_FREE endforall &
  forall st: stage_t do !pipe[st].valid endforall &
  !set_write_due
==>
begin
  tick := !tick;
end;

startstate
begin
  for s: set_t do
    for w: way_t do
      undefine tags[s][w];
      tags[s][w].valid := false;
      tags[s][w].pending := false;
    endfor;
    plru[s] := 0;
  endfor;
  for m: mshr_t do clear_mshr(m); endfor;
  for b: wb_t do clear_wb(b); endfor;
  for s: slot_t do clear_slot(s); endfor;
  for st: stage_t do clear_stage(st); endfor;
  for r: req_t do
    requester[r].budget := OPS;
    requester[r].inflight := 0;
  endfor;
  for l: line_t do
    mem[l] := 0;
    latest[l] := 0;
  endfor;
  set_write_due := false;
  next_ticket := 0;
  tick := false;
end;

-- OWNERSHIP

invariant "line in two ways"
  forall s: set_t do forall w: way_t do forall v: way_t do
    (w < v & tags[s][w].valid & tags[s][v].valid) -> tags[s][w].line != tags[s][v].line
  endforall endforall endforall;

invariant "line in two open MSHRs"
  forall m: mshr_t do forall n: mshr_t do
    (m < n & mshr[m].state = M_OPEN & mshr[n].state = M_OPEN) -> mshr[m].line != mshr[n].line
  endforall endforall;

invariant "fill-pending way matches an open MSHR"
  forall s: set_t do forall w: way_t do
    (tags[s][w].valid & tags[s][w].pending) ->
      exists m: mshr_t do
        mshr[m].state = M_OPEN & !mshr[m].noalloc & mshr[m].way = w & mshr[m].line = tags[s][w].line
      endexists
  endforall endforall;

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
  forall s: set_t do forall w: way_t do
    (tags[s][w].valid & !tags[s][w].pending) -> tags[s][w].ver = latest[tags[s][w].line]
  endforall endforall;

invariant "latest write held by memory or the line buffer"
  forall l: line_t do
    !(exists w: way_t do
        tags[set_of(l)][w].valid & !tags[set_of(l)][w].pending & tags[set_of(l)][w].line = l
      endexists) ->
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
        (exists b: wb_t do wb_holds(b, l) endexists)
        ->
        forall b: wb_t do wb_holds(b, l) -> wb[b].ver = latest[l] endforall
      )
      &
      (
        !(exists b: wb_t do wb_holds(b, l) endexists) -> mem[l] = latest[l]
      )
    )
  endforall;
