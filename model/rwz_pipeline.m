const
  NUM_CORES : 2;
  NUM_LINES : 3;
  NUM_WAYS : 2;
  GENERAL_ENTRIES : 2;
  BI_ENTRIES : 1;
  BI_FREE_WAKES_WAITER : true;  -- a BI free makes the oldest entry parked for a BI entry ready
  BI_KEPT_WHILE_REPLAYING : true;  -- a waiter keeps its claim while its replay is in flight
  BI_CLAIM_PASSES : true;       -- a waiter that proceeds without a BI entry makes the next one ready
  SWEEP_PASSES : 0;             -- second-lane sweep passes in a run, each a clean-invalidate of one core
  OWN_OPS_OVERLAP : false;      -- a core may have a request and a release outstanding together

type
  core_t : scalarset(NUM_CORES);
  line_t : scalarset(NUM_LINES);
  way_t : 0..NUM_WAYS-1;
  rank_t : 0..GENERAL_ENTRIES-1;
  cvec_t : array[core_t] of boolean;
  wvec_t : array[way_t] of boolean;

  req_op_t : enum { READ_SHARED, READ_UNIQUE };
  op_kind_t : enum { OP_REQ, OP_REL, OP_SWP };
  entry_state_t : enum { FREE, WAITING, PARKED, ACTIVE };

  way_rec_t : record
    valid : boolean;
    line : line_t;
    owned : boolean;
    presence : cvec_t;
  end;

  set_t : record
    way : array[way_t] of way_rec_t;
    lru : way_t;                -- way replaced next
  end;

  write_t : record
    mask : wvec_t;
    way : array[way_t] of way_rec_t;
    lru_we : boolean;
    lru : way_t;
  end;

  -- a sweep pass carries its scope core in core and learns its line in S3
  op_t : record
    valid : boolean;
    kind : op_kind_t;
    core : core_t;
    line : line_t;
    note : boolean;             -- a free of its line or a BI free was seen in flight
    view : set_t;
  end;

  s4_t : record
    valid : boolean;
    kind : op_kind_t;
    core : core_t;
    line : line_t;
    note : boolean;
    park : boolean;
    park_bi : boolean;
    targets : cvec_t;
    owner_snooped : boolean;
    owner : core_t;
    bi_valid : boolean;
    bi_line : line_t;
    bi_targets : cvec_t;
    bi_owner_snooped : boolean;
    bi_owner : core_t;
    bi_sweep : boolean;         -- the BI takes a general entry
    wr : write_t;
  end;

  entry_t : record
    state : entry_state_t;
    rank : rank_t;              -- age among pending request entries, 0 oldest
    op : req_op_t;
    ready : boolean;            -- PARKED and queued for replay
    wants_bi : boolean;         -- parked for a BI entry and not yet served
    targets : cvec_t;           -- cores this entry invalidates
    owner_snooped : boolean;
    owner : core_t;
    owner_relseen : boolean;
  end;

  golden_t : record
    tracked : boolean;
    owned : boolean;
    presence : cvec_t;
  end;

var
  ram : set_t;
  lastwr : write_t;             -- the S4 write of the previous cycle
  s1 : op_t;
  s2 : op_t;
  s3 : op_t;
  s4 : s4_t;
  rq : array[line_t] of array[core_t] of entry_t;
  bi : array[line_t] of entry_t;
  sbi : array[line_t] of entry_t;  -- sweep BIs, in general entries
  scope_core : core_t;          -- the sweep's scope, fixed by its first pass
  pass_gap : boolean;           -- a pass went in the cycle before
  passes_left : 0..SWEEP_PASSES;
  golden : array[line_t] of golden_t;
  holds : array[core_t] of array[line_t] of boolean;
  rel_pend : array[core_t] of array[line_t] of boolean;

-- HELPERS
-- general entries in use, by requests and sweep BIs
function live_requests() : 0..GENERAL_ENTRIES;
var n : 0..NUM_LINES*(NUM_CORES+1);
begin
  n := 0;
  for l : line_t do
    for c : core_t do
      if rq[l][c].state != FREE then n := n + 1; end;
    end;
    if sbi[l].state != FREE then n := n + 1; end;
  end;
  assert n <= GENERAL_ENTRIES "general entries overrun";
  return n;
end;

function pending_request_entries() : 0..GENERAL_ENTRIES;
var n : 0..NUM_LINES*NUM_CORES;
begin
  n := 0;
  for l : line_t do
    for c : core_t do
      if rq[l][c].state = WAITING | rq[l][c].state = PARKED then n := n + 1; end;
    end;
  end;
  return n;
end;

function live_bis() : 0..BI_ENTRIES;
var n : 0..NUM_LINES;
begin
  n := 0;
  for l : line_t do
    if bi[l].state != FREE then n := n + 1; end;
  end;
  assert n <= BI_ENTRIES "BI entries overrun";
  return n;
end;

function active_request(l : line_t) : boolean;
begin
  return exists c : core_t do rq[l][c].state = ACTIVE end;
end;

function active_any(l : line_t) : boolean;
begin
  return bi[l].state = ACTIVE | sbi[l].state = ACTIVE | active_request(l);
end;

function older_pending(l : line_t; c : core_t) : boolean;
begin
  return exists j : core_t do
    j != c & (rq[l][j].state = WAITING | rq[l][j].state = PARKED) & rq[l][j].rank < rq[l][c].rank
  end;
end;

function older_bi_waiter(l : line_t; c : core_t; parked_only : boolean) : boolean;
begin
  return exists m : line_t do exists j : core_t do
    !(m = l & j = c) & rq[m][j].state != FREE & rq[m][j].wants_bi &
    rq[m][j].rank < rq[l][c].rank & (!parked_only | rq[m][j].state = PARKED)
  end end;
end;

function owner_answered(l : line_t; e : entry_t) : boolean;
begin
  return !e.owner_snooped | holds[e.owner][l] | e.owner_relseen;
end;

procedure empty_write(var w : write_t);
begin
  undefine w;
  for i : way_t do w.mask[i] := false; end;
  w.lru_we := false;
end;

procedure apply_write(var s : set_t; w : write_t);
begin
  for i : way_t do
    if w.mask[i] then s.way[i] := w.way[i]; end;
  end;
  if w.lru_we then s.lru := w.lru; end;
end;

procedure invalidate_way(var s : set_t; i : way_t);
begin
  undefine s.way[i];
  s.way[i].valid := false;
end;

function empty_op() : op_t;
var o : op_t;
begin
  undefine o;
  o.valid := false;
  return o;
end;

-- TRACKER
procedure wake_oldest(l : line_t);
var best : core_t;
var found : boolean;
begin
  found := false;
  for c : core_t do
    if rq[l][c].state = PARKED then
      if !found | rq[l][c].rank < rq[l][best].rank then
        best := c;
        found := true;
      end;
    end;
  end;
  if found then rq[l][best].ready := true; end;
end;

procedure wake_bi_waiter();
var bl : line_t;
var bc : core_t;
var found : boolean;
begin
  found := false;
  for l : line_t do
    for c : core_t do
      if rq[l][c].state = PARKED & rq[l][c].wants_bi then
        if !found | rq[l][c].rank < rq[bl][bc].rank then
          bl := l;
          bc := c;
          found := true;
        end;
      end;
    end;
  end;
  if found then rq[bl][bc].ready := true; end;
end;

procedure note_free(l : line_t; is_bi : boolean);
begin
  if s1.valid & s1.kind = OP_REQ & (is_bi | s1.line = l) then s1.note := true; end;
  if s2.valid & s2.kind = OP_REQ & (is_bi | s2.line = l) then s2.note := true; end;
  if s3.valid & s3.kind = OP_REQ & (is_bi | s3.line = l) then s3.note := true; end;
  if s4.valid & s4.kind = OP_REQ & (is_bi | s4.line = l) then
    if s4.park then s4.note := true; end;
  end;
end;

-- Only the order of WAITING and PARKED entries is ever compared, so an entry
-- drops its rank when it turns ACTIVE and the younger ones close the gap.
procedure drop_rank(l : line_t; c : core_t);
var r : rank_t;
begin
  r := rq[l][c].rank;
  undefine rq[l][c].rank;
  for m : line_t do
    for j : core_t do
      if !(m = l & j = c) & (rq[m][j].state = WAITING | rq[m][j].state = PARKED) then
        if rq[m][j].rank > r then rq[m][j].rank := rq[m][j].rank - 1; end;
      end;
    end;
  end;
end;

procedure free_request(l : line_t; c : core_t);
begin
  for t : core_t do
    if rq[l][c].targets[t] then holds[t][l] := false; end;
  end;
  holds[c][l] := true;
  undefine rq[l][c];
  rq[l][c].state := FREE;
  note_free(l, false);
  wake_oldest(l);
end;

procedure free_sweep_bi(l : line_t);
begin
  for t : core_t do
    if sbi[l].targets[t] then holds[t][l] := false; end;
  end;
  undefine sbi[l];
  sbi[l].state := FREE;
  note_free(l, false);
  wake_oldest(l);
end;

procedure free_bi(l : line_t);
begin
  for t : core_t do
    if bi[l].targets[t] then holds[t][l] := false; end;
  end;
  undefine bi[l];
  bi[l].state := FREE;
  note_free(l, true);
  wake_oldest(l);
  if BI_FREE_WAKES_WAITER then wake_bi_waiter(); end;
end;

-- S3 CHECK AGAINST THE GOLDEN STATE
procedure check_view(v : set_t);
var n : 0..NUM_WAYS;
begin
  for l : line_t do
    n := 0;
    for i : way_t do
      if v.way[i].valid then
        if v.way[i].line = l then
          n := n + 1;
          assert golden[l].tracked "S3 sees a line that is not tracked";
          assert v.way[i].owned = golden[l].owned & v.way[i].presence = golden[l].presence
            "S3 sees stale presence or owned";
        end;
      end;
    end;
    assert n <= 1 "line held in two ways";
    assert golden[l].tracked -> n = 1 "S3 lost a tracked line";
  end;
end;

-- S3 DECISION
procedure decide(o : op_t; var v : set_t; var d : s4_t);
var hit : boolean;
var hw : way_t;
var iw : way_t;
var have_invalid : boolean;
var w : way_t;
var owner : core_t;
var was_owned : boolean;
var rec : way_rec_t;
var op : req_op_t;
var found : boolean;
begin
  undefine d;
  d.valid := true;
  d.kind := o.kind;
  d.core := o.core;
  if o.kind != OP_SWP then d.line := o.line; end;
  if o.kind = OP_REQ then d.note := o.note; end;
  d.park := false;
  d.park_bi := false;
  d.bi_valid := false;
  d.bi_sweep := false;
  d.owner_snooped := false;
  for t : core_t do d.targets[t] := false; end;
  empty_write(d.wr);

  -- sweep pass: the first way holding the scope core loses it, with one BI in a general entry
  if o.kind = OP_SWP then
    found := false;
    for i : way_t do
      if !found & v.way[i].valid then
        if v.way[i].presence[o.core] then
          found := true;
          w := i;
        end;
      end;
    end;
    if !found | live_requests() = GENERAL_ENTRIES then
      return;
    end;
    d.line := v.way[w].line;
    assert sbi[d.line].state = FREE "second sweep BI for one line";
    d.bi_valid := true;
    d.bi_sweep := true;
    d.bi_line := v.way[w].line;
    for t : core_t do d.bi_targets[t] := (t = o.core); end;
    d.bi_owner_snooped := v.way[w].owned;
    d.bi_owner := o.core;
    v.way[w].presence[o.core] := false;
    v.way[w].owned := false;
    if forall t : core_t do !v.way[w].presence[t] end then
      invalidate_way(v, w);
    end;
    d.wr.mask[w] := true;
    d.wr.way[w] := v.way[w];
    return;
  end;

  hit := false;
  hw := 0;
  have_invalid := false;
  iw := 0;
  for i : way_t do
    if v.way[i].valid then
      if v.way[i].line = o.line then
        hit := true;
        hw := i;
      end;
    elsif !have_invalid then
      have_invalid := true;
      iw := i;
    end;
  end;

  -- release
  if o.kind = OP_REL then
    if hit then
      if v.way[hw].presence[o.core] then
        v.way[hw].presence[o.core] := false;
        v.way[hw].owned := false;
        if forall t : core_t do !v.way[hw].presence[t] end then
          invalidate_way(v, hw);
        end;
        d.wr.mask[hw] := true;
        d.wr.way[hw] := v.way[hw];
      end;
    end;
    return;
  end;

  -- hazard
  op := rq[o.line][o.core].op;
  if active_any(o.line) | older_pending(o.line, o.core) then
    d.park := true;
    return;
  end;

  -- victim
  if hit then
    w := hw;
  elsif have_invalid then
    w := iw;
  else
    w := v.lru;
    if live_bis() = BI_ENTRIES | older_bi_waiter(o.line, o.core, !BI_KEPT_WHILE_REPLAYING) then
      d.park := true;
      d.park_bi := true;
      return;
    end;
    assert !older_bi_waiter(o.line, o.core, false) "BI entry taken ahead of an older waiter";
    d.bi_valid := true;
    d.bi_line := v.way[w].line;
    d.bi_targets := v.way[w].presence;
    d.bi_owner_snooped := v.way[w].owned;
    if v.way[w].owned then
      for t : core_t do
        if v.way[w].presence[t] then d.bi_owner := t; end;
      end;
    end;
  end;

  -- outcome
  if hit then
    rec := v.way[w];
    assert !rec.presence[o.core] "requester bit already set";
  else
    undefine rec;
    rec.valid := true;
    rec.line := o.line;
    rec.owned := false;
    for t : core_t do rec.presence[t] := false; end;
  end;
  was_owned := hit & rec.owned;
  if was_owned then
    for t : core_t do
      if rec.presence[t] then owner := t; end;
    end;
    d.owner_snooped := true;
    d.owner := owner;
  end;
  if op = READ_SHARED then
    rec.owned := !hit;
  else
    for t : core_t do d.targets[t] := rec.presence[t]; end;
    for t : core_t do rec.presence[t] := false; end;
    rec.owned := true;
  end;
  rec.presence[o.core] := true;

  v.way[w] := rec;
  d.wr.mask[w] := true;
  d.wr.way[w] := rec;
  d.wr.lru_we := true;
  if NUM_WAYS = 2 then d.wr.lru := 1 - w; else d.wr.lru := 0; end;
  v.lru := d.wr.lru;
end;

procedure update_golden(d : s4_t);
begin
  for i : way_t do
    if d.wr.mask[i] then
      if d.wr.way[i].valid then
        golden[d.line].tracked := true;
        golden[d.line].owned := d.wr.way[i].owned;
        golden[d.line].presence := d.wr.way[i].presence;
      else
        undefine golden[d.line];
        golden[d.line].tracked := false;
      end;
    end;
  end;
  if d.bi_valid & !d.bi_sweep then
    undefine golden[d.bi_line];
    golden[d.bi_line].tracked := false;
  end;
end;

-- START
startstate
begin
  undefine ram;
  undefine scope_core;
  pass_gap := false;
  passes_left := SWEEP_PASSES;
  for i : way_t do ram.way[i].valid := false; end;
  ram.lru := 0;
  empty_write(lastwr);
  s1 := empty_op();
  s2 := empty_op();
  s3 := empty_op();
  undefine s4;
  s4.valid := false;
  for l : line_t do
    for c : core_t do rq[l][c].state := FREE; end;
    bi[l].state := FREE;
    sbi[l].state := FREE;
    undefine golden[l];
    golden[l].tracked := false;
  end;
  for c : core_t do
    for l : line_t do
      holds[c][l] := false;
      rel_pend[c][l] := false;
    end;
  end;
end;

-- COMPLETIONS
-- Snoops and memory are abstract, so an ACTIVE entry may complete in any cycle
-- once its owner has answered or the owner's release op has been seen.
ruleset c : core_t; l : line_t do
  rule "request completes"
    rq[l][c].state = ACTIVE & owner_answered(l, rq[l][c])
  ==>
  begin
    free_request(l, c);
  end;
end;

ruleset l : line_t do
  rule "sweep BI completes"
    sbi[l].state = ACTIVE & !active_request(l) & owner_answered(l, sbi[l])
  ==>
  begin
    free_sweep_bi(l);
  end;
end;

ruleset l : line_t do
  rule "BI completes"
    bi[l].state = ACTIVE & !active_request(l) & owner_answered(l, bi[l])
  ==>
  begin
    free_bi(l);
  end;
end;

-- CLOCK
-- The cores offer at most one release or one request to stage A in each cycle,
-- which is stage A's arbitration seen from one winner.
function replay_ready() : boolean;
begin
  return exists m : line_t do exists j : core_t do
    rq[m][j].state = PARKED & rq[m][j].ready
  end end;
end;

-- A sweep BI promised in S3 holds its general entry until it is born in S4.
function credit() : boolean;
begin
  return live_requests() + ((s4.valid & s4.kind = OP_SWP & s4.bi_valid) ? 1 : 0) < GENERAL_ENTRIES;
end;

function may_request(c : core_t; l : line_t) : boolean;
begin
  return !holds[c][l] & !rel_pend[c][l] & (forall m : line_t do rq[m][c].state = FREE end) &
    (OWN_OPS_OVERLAP | forall m : line_t do !rel_pend[c][m] end);
end;

function may_release(c : core_t; l : line_t) : boolean;
begin
  return holds[c][l] & (forall m : line_t do !rel_pend[c][m] end) &
    (OWN_OPS_OVERLAP | forall m : line_t do rq[m][c].state = FREE end);
end;

procedure cycle(src : 0..3; pick : core_t; pl : line_t; pop : req_op_t);
var a : op_t;
var n2 : op_t;
var n3 : op_t;
var n4 : s4_t;
var found : boolean;
var rl : line_t;
var rc : core_t;
var l : line_t;
begin
  a := empty_op();

  -- STAGE A: release, then replay, then new request
  found := false;
  for m : line_t do
    for j : core_t do
      if rq[m][j].state = PARKED & rq[m][j].ready then
        if !found | rq[m][j].rank < rq[rl][rc].rank then
          rl := m;
          rc := j;
          found := true;
        end;
      end;
    end;
  end;
  if src = 1 then
    holds[pick][pl] := false;
    rel_pend[pick][pl] := true;
    a.valid := true;
    a.kind := OP_REL;
    a.core := pick;
    a.line := pl;
  elsif src = 3 then
    a.valid := true;
    a.kind := OP_SWP;
    a.core := pick;
  elsif found then
    rq[rl][rc].state := WAITING;
    rq[rl][rc].ready := false;
    a.valid := true;
    a.kind := OP_REQ;
    a.core := rc;
    a.line := rl;
    a.note := false;
  elsif src = 2 then
    assert rq[pl][pick].state = FREE "second request of a core for a line";
    rq[pl][pick].rank := pending_request_entries();
    rq[pl][pick].state := WAITING;
    rq[pl][pick].op := pop;
    rq[pl][pick].ready := false;
    rq[pl][pick].wants_bi := false;
    a.valid := true;
    a.kind := OP_REQ;
    a.core := pick;
    a.line := pl;
    a.note := false;
  end;

  -- S4: tracker update, seen by S3 in the same cycle
  if s4.valid then
    if s4.kind != OP_SWP | s4.bi_valid then l := s4.line; end;
    if s4.kind = OP_SWP then
      if s4.bi_valid then
        sbi[s4.bi_line].state := ACTIVE;
        sbi[s4.bi_line].targets := s4.bi_targets;
        sbi[s4.bi_line].owner_snooped := s4.bi_owner_snooped;
        if s4.bi_owner_snooped then sbi[s4.bi_line].owner := s4.bi_owner; end;
        sbi[s4.bi_line].owner_relseen := false;
      end;
    elsif s4.kind = OP_REQ then
      assert rq[l][s4.core].state = WAITING "S4 update for an entry that is not in flight";
      if s4.park then
        rq[l][s4.core].state := PARKED;
        rq[l][s4.core].ready := s4.note;
        if s4.park_bi then rq[l][s4.core].wants_bi := true; end;
      else
        drop_rank(l, s4.core);
        rq[l][s4.core].state := ACTIVE;
        rq[l][s4.core].ready := false;
        undefine rq[l][s4.core].op;
        if rq[l][s4.core].wants_bi & !s4.bi_valid & BI_CLAIM_PASSES then
          rq[l][s4.core].wants_bi := false;
          wake_bi_waiter();
        end;
        rq[l][s4.core].wants_bi := false;
        rq[l][s4.core].targets := s4.targets;
        rq[l][s4.core].owner_snooped := s4.owner_snooped;
        if s4.owner_snooped then rq[l][s4.core].owner := s4.owner; end;
        rq[l][s4.core].owner_relseen := false;
        if s4.bi_valid then
          assert bi[s4.bi_line].state = FREE "second BI for one line";
          assert live_bis() < BI_ENTRIES "BI promised without a free entry";
          bi[s4.bi_line].state := ACTIVE;
          bi[s4.bi_line].targets := s4.bi_targets;
          bi[s4.bi_line].owner_snooped := s4.bi_owner_snooped;
          if s4.bi_owner_snooped then bi[s4.bi_line].owner := s4.bi_owner; end;
          bi[s4.bi_line].owner_relseen := false;
        end;
      end;
    else
      rel_pend[s4.core][l] := false;
      for c : core_t do
        if rq[l][c].state = ACTIVE then
          if rq[l][c].owner_snooped then
            if rq[l][c].owner = s4.core then rq[l][c].owner_relseen := true; end;
          end;
        end;
      end;
      if bi[l].state = ACTIVE then
        if bi[l].owner_snooped then
          if bi[l].owner = s4.core then bi[l].owner_relseen := true; end;
        end;
      end;
      if sbi[l].state = ACTIVE then
        if sbi[l].owner_snooped then
          if sbi[l].owner = s4.core then sbi[l].owner_relseen := true; end;
        end;
      end;
    end;
  end;

  -- S3: merge the op ahead from its S4 register, check, decide
  undefine n4;
  n4.valid := false;
  if s3.valid then
    if s4.valid then apply_write(s3.view, s4.wr); end;
    check_view(s3.view);
    decide(s3, s3.view, n4);
    if !n4.park then
      update_golden(n4);
      if n4.kind = OP_REQ then undefine n4.note; end;
    end;
  end;

  -- S2: forward the op that wrote last cycle, then the op in S4
  n3 := s2;
  if s2.valid then
    apply_write(n3.view, lastwr);
    if s4.valid then apply_write(n3.view, s4.wr); end;
  end;

  -- S1: RAM read returns the data before this cycle's write
  n2 := s1;
  if s1.valid then n2.view := ram; end;

  -- RAM write
  if s4.valid then apply_write(ram, s4.wr); end;
  if s4.valid & s1.valid then
    lastwr := s4.wr;
  else
    empty_write(lastwr);
  end;

  pass_gap := src = 3;
  s1 := a;
  s2 := n2;
  s3 := n3;
  s4 := n4;
end;

rule "clock"
  true
==>
var c : core_t;
var l : line_t;
begin
  undefine c;
  undefine l;
  cycle(0, c, l, READ_SHARED);
end;

ruleset c : core_t; l : line_t do
  rule "clock with a release"
    may_release(c, l)
  ==>
  begin
    cycle(1, c, l, READ_SHARED);
  end;
end;

ruleset c : core_t do
  rule "clock with a sweep pass"
    passes_left > 0 & !pass_gap & (isundefined(scope_core) | scope_core = c)
  ==>
  var l : line_t;
  begin
    undefine l;
    scope_core := c;
    passes_left := passes_left - 1;
    cycle(3, c, l, READ_SHARED);
  end;
end;

ruleset c : core_t; l : line_t; op : req_op_t do
  rule "clock with a request"
    !replay_ready() & may_request(c, l) & credit()
  ==>
  begin
    cycle(2, c, l, op);
  end;
end;

-- INVARIANTS
invariant "inclusion"
  forall l : line_t do forall c : core_t do
    holds[c][l] ->
      ((golden[l].tracked & golden[l].presence[c]) |
       (bi[l].state = ACTIVE & bi[l].targets[c]) |
       (sbi[l].state = ACTIVE & sbi[l].targets[c]) |
       (exists j : core_t do rq[l][j].state = ACTIVE & rq[l][j].targets[c] end) |
       (s4.valid & s4.kind = OP_REQ & !s4.park &
        ((s4.line = l & s4.targets[c]) | (s4.bi_valid & s4.bi_line = l & s4.bi_targets[c]))) |
       (s4.valid & s4.kind = OP_SWP & s4.bi_valid & s4.bi_line = l & s4.bi_targets[c]))
  end end;

invariant "RAM equals golden when the pipeline is empty"
  (!s1.valid & !s2.valid & !s3.valid & !s4.valid) ->
    forall l : line_t do
      golden[l].tracked ->
        exists i : way_t do
          ram.way[i].valid & ram.way[i].line = l &
          ram.way[i].presence = golden[l].presence & ram.way[i].owned = golden[l].owned
        end
    end;

invariant "one ACTIVE request per line"
  forall l : line_t do forall a : core_t do forall b : core_t do
    (a != b & rq[l][a].state = ACTIVE) -> rq[l][b].state != ACTIVE
  end end end;

invariant "only PARKED entries are queued for replay"
  forall l : line_t do forall c : core_t do
    (rq[l][c].state != FREE & rq[l][c].ready) -> rq[l][c].state = PARKED
  end end;

invariant "an op in flight is WAITING"
  (s1.valid & s1.kind = OP_REQ -> rq[s1.line][s1.core].state = WAITING) &
  (s2.valid & s2.kind = OP_REQ -> rq[s2.line][s2.core].state = WAITING) &
  (s3.valid & s3.kind = OP_REQ -> rq[s3.line][s3.core].state = WAITING) &
  (s4.valid & s4.kind = OP_REQ -> rq[s4.line][s4.core].state = WAITING);

invariant "no entry in flight twice"
  forall l : line_t do forall c : core_t do
    (((s1.valid & s1.kind = OP_REQ & s1.line = l & s1.core = c) ? 1 : 0) +
     ((s2.valid & s2.kind = OP_REQ & s2.line = l & s2.core = c) ? 1 : 0) +
     ((s3.valid & s3.kind = OP_REQ & s3.line = l & s3.core = c) ? 1 : 0) +
     ((s4.valid & s4.kind = OP_REQ & s4.line = l & s4.core = c) ? 1 : 0)) <=
    ((rq[l][c].state = WAITING) ? 1 : 0)
  end end;

-- An environment that answers every snoop frees every ACTIVE entry, so a
-- PARKED entry that is not queued for replay must be behind one of these.
invariant "every parked entry has a wake-up coming"
  forall l : line_t do forall c : core_t do
    (rq[l][c].state = PARKED & !rq[l][c].ready) ->
      (active_any(l) | older_pending(l, c) |
       (rq[l][c].wants_bi & (live_bis() = BI_ENTRIES | older_bi_waiter(l, c, false))))
  end end;

-- Requests and sweep BIs share the general entries, so a credit given while a
-- sweep BI is promised must not overrun them.
invariant "general entries never overrun"
  live_requests() <= GENERAL_ENTRIES;
