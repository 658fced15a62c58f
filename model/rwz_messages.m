const
  NUM_CORES : 2;
  NUM_LINES : 2;
  GENERAL_ENTRIES : 4;          -- requests, sweep BIs and bypass pieces
  MOVE_ENABLED : true;          -- one MOVE of the last core to domain 1
  WINDOW_ENABLED : false;       -- one WINDOW moving the bypass window from OLD_LINE to NEW_LINE
  OLD_LINE : 1;                 -- line of the active window before WINDOW, NUM_LINES for none
  NEW_LINE : 0;                 -- line of the staged window
  WINDOW_CORE_RULE : 1;         -- 0: core requests into the new range may be outstanding at WINDOW
  LIVE_CHECKS : true;           -- check the new range after the copy, with bypass accesses
  STRICT : true;
  RELEASE_MISS_CHECK : 0;       -- 1: a missing release with no ACTIVE BI is an error, 2: with no ACTIVE entry
  TRAFFIC_BI : NUM_CORES;       -- entry keys of the two BIs of a line
  SWEEP_BI : NUM_CORES + 1;
  BYPASS_KEY : NUM_CORES + 2;
  MOVER : NUM_CORES - 1;
  SIDE_LINE : NUM_LINES - 1;    -- used by core 0 alone, to force BIs of line 0
  SIDE_LINE_SHARED : false;     -- both cores use it (window run, where it starts in the window)
  FILTER_WAYS : 1;              -- ways of the one filter set, 2 tracks both lines with no traffic BI
  LLC_ENABLED : false;          -- the bank's LLC slice, one set shared by both lines
  LLC_WAYS : 1;
  LLC_START_HELD : false;       -- both lines held clean at the start
  LLC_ALLOC_OPTIONAL : false;   -- a miss may also allocate nothing (ALLOC_DIS, no writeback slot)

type
  core_t : 0..NUM_CORES-1;
  line_t : 0..NUM_LINES-1;
  key_t : 0..NUM_CORES+2;       -- request of core k, then traffic BI, sweep BI, bypass piece
  rank_t : 0..NUM_CORES+2;
  depth_t : 0..NUM_LINES;
  slot_t : 0..NUM_LINES-1;
  domain_t : 0..1;
  cvec_t : array[core_t] of boolean;

  l1_t : enum { L1_I, L1_S, L1_E, L1_M, L1_IS, L1_IM, L1_SM, L1_MI, L1_CI };
  req_op_t : enum { READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE };
  rel_op_t : enum { WRITE_BACK, EVICT };
  snp_op_t : enum { SNP_SHARED, SNP_INVALID };
  srsp_kind_t : enum { NO_COPY, SHARED, DATA_SHARED, DATA_INVALID, RELEASE_PENDING };
  rsp_op_t : enum { DATA_E, DATA_S, COMP_E, REL_COMP };
  entry_state_t : enum { FREE, WAITING, PARKED, ACTIVE };
  phase_t : enum { MOVE_IDLE, MOVE_DRAIN, MOVE_SWEEP, MOVE_SETTLE, MOVE_DONE };
  window_phase_t : enum { WIN_IDLE, WIN_DRAIN, WIN_SWEEP, WIN_SETTLE, WIN_LIVE };
  bypass_stage_t : enum { BYP_IDLE, BYP_DECODED, BYP_ADMITTED };

  -- MESSAGES
  req_msg_t : record
    op : req_op_t;
    line : line_t;
  end;

  rel_msg_t : record
    op : rel_op_t;
    line : line_t;
    fresh : boolean;            -- WriteBack data is the latest value
  end;

  snp_msg_t : record
    op : snp_op_t;
    line : line_t;
    key : key_t;
  end;

  srsp_msg_t : record
    kind : srsp_kind_t;
    line : line_t;
    key : key_t;
    dirty : boolean;
    fresh : boolean;
  end;

  rsp_msg_t : record
    op : rsp_op_t;
    line : line_t;
    fresh : boolean;
  end;

  req_chan_t : record
    count : depth_t;
    msg : array[slot_t] of req_msg_t;
  end;

  rel_chan_t : record
    count : depth_t;
    msg : array[slot_t] of rel_msg_t;
  end;

  snp_chan_t : record
    count : depth_t;
    msg : array[slot_t] of snp_msg_t;
  end;

  srsp_chan_t : record
    count : depth_t;
    msg : array[slot_t] of srsp_msg_t;
  end;

  rsp_chan_t : record
    count : depth_t;
    msg : array[slot_t] of rsp_msg_t;
  end;

  -- NODE STATE
  filter_t : record
    valid : boolean;
    owned : boolean;
    presence : cvec_t;
  end;

  llc_state_t : enum { LLC_ABSENT, LLC_CLEAN, LLC_DIRTY };

  llc_line_t : record
    state : llc_state_t;
    fresh : boolean;
    filling : boolean;          -- allocated by a read miss, fill not yet written
  end;

  bypass_t : record
    stage : bypass_stage_t;
    line : line_t;
    write : boolean;
    old_window : boolean;       -- decoded before WINDOW started
  end;

  entry_t : record
    state : entry_state_t;
    rank : rank_t;              -- age among the live entries of the line, 0 oldest
    op : req_op_t;
    start_pending : boolean;    -- BI waiting for the ACTIVE request of its line
    targets : cvec_t;           -- BI targets until its snoops start
    expect : cvec_t;            -- snoop responses still to come
    owner_snooped : boolean;    -- the owner's answer or its release is still to come
    owner : core_t;
    relseen : cvec_t;           -- kept only for the owner while its answer is to come
    wait_rel : boolean;         -- owner said release pending before its release op
    rsp : rsp_op_t;
    have_data : boolean;
    fresh : boolean;
    rsp_sent : boolean;
    llc_pin : boolean;          -- the entry pins the way of its line
    llc_keep : boolean;         -- hit at lookup: owner data and later reads use the way
    fill_pending : boolean;
  end;

-- Every line maps to one set of one way. A core has at most one request per
-- line, and a line at most one traffic BI and one sweep BI, so an entry is
-- named by its line and key, which leaves no slot symmetry to explore.
var
  l1 : array[core_t] of array[line_t] of l1_t;
  l1_fresh : array[core_t] of array[line_t] of boolean;
  req_ch : array[core_t] of req_chan_t;
  rel_ch : array[core_t] of rel_chan_t;
  srsp_ch : array[core_t] of srsp_chan_t;
  snp_ch : array[core_t] of snp_chan_t;
  rsp_ch : array[core_t] of rsp_chan_t;
  filter : array[line_t] of filter_t;
  llc : array[line_t] of llc_line_t;
  trk : array[line_t] of array[key_t] of entry_t;
  mem_fresh : array[line_t] of boolean;
  phase : phase_t;
  domain : array[core_t] of domain_t;
  window_phase : window_phase_t;
  bypass : bypass_t;

-- HELPERS
function is_bi(k : key_t) : boolean;
begin
  return k = TRAFFIC_BI | k = SWEEP_BI;
end;

function holds_copy(s : l1_t) : boolean;
begin
  return s = L1_S | s = L1_E | s = L1_M | s = L1_SM;
end;

function filter_hit(l : line_t) : boolean;
begin
  return filter[l].valid;
end;

function filter_owner(l : line_t) : core_t;
var o : core_t;
begin
  o := 0;
  for c : core_t do
    if filter[l].presence[c] then o := c; end;
  end;
  return o;
end;

function presence_empty(l : line_t) : boolean;
begin
  return forall c : core_t do !filter[l].presence[c] end;
end;

function llc_held(l : line_t) : boolean;
begin
  return LLC_ENABLED & llc[l].state != LLC_ABSENT;
end;

-- The slice when it holds the line, else memory.
function store_fresh(l : line_t) : boolean;
begin
  if llc_held(l) then return llc[l].fresh; end;
  return mem_fresh[l];
end;

function filter_used() : 0..NUM_LINES;
var n : 0..NUM_LINES;
begin
  n := 0;
  for l : line_t do
    if filter[l].valid then n := n + 1; end;
  end;
  return n;
end;

procedure clear_filter(l : line_t);
begin
  undefine filter[l];
  filter[l].valid := false;
end;

function count_live(l : line_t) : rank_t;
var n : 0..NUM_CORES+3;
begin
  n := 0;
  for k : key_t do
    if trk[l][k].state != FREE then n := n + 1; end;
  end;
  assert n <= NUM_CORES + 2 "too many entries on one line";
  return n;
end;

function general_used() : 0..NUM_LINES*(NUM_CORES+2);
var n : 0..NUM_LINES*(NUM_CORES+2);
begin
  n := 0;
  for l : line_t do
    for k : key_t do
      if trk[l][k].state != FREE & k != TRAFFIC_BI then n := n + 1; end;
    end;
  end;
  return n;
end;

function active_request(l : line_t) : boolean;
begin
  return exists c : core_t do trk[l][c].state = ACTIVE end;
end;

function active_any(l : line_t) : boolean;
begin
  return exists k : key_t do trk[l][k].state = ACTIVE end;
end;

function active_bi(l : line_t) : boolean;
begin
  return trk[l][TRAFFIC_BI].state = ACTIVE | trk[l][SWEEP_BI].state = ACTIVE;
end;

function older_pending(l : line_t; k : key_t) : boolean;
begin
  return exists j : key_t do
    (trk[l][j].state = WAITING | trk[l][j].state = PARKED) & trk[l][j].rank < trk[l][k].rank
  end;
end;

function uses_line(c : core_t; l : line_t) : boolean;
begin
  return l != SIDE_LINE | c = 0 | SIDE_LINE_SHARED;
end;

function move_closed(c : core_t) : boolean;
begin
  return c = MOVER & (phase = MOVE_DRAIN | phase = MOVE_SWEEP | phase = MOVE_SETTLE);
end;

function move_running() : boolean;
begin
  return phase = MOVE_DRAIN | phase = MOVE_SWEEP | phase = MOVE_SETTLE;
end;

-- WINDOWS
function in_old_range(l : line_t) : boolean;
begin
  return WINDOW_ENABLED & l = OLD_LINE;
end;

function in_new_range(l : line_t) : boolean;
begin
  return WINDOW_ENABLED & l = NEW_LINE;
end;

function window_running() : boolean;
begin
  return window_phase = WIN_DRAIN | window_phase = WIN_SWEEP | window_phase = WIN_SETTLE;
end;

function window_live(l : line_t) : boolean;
begin
  if window_phase = WIN_LIVE then return in_new_range(l); end;
  return in_old_range(l);
end;

function window_held(l : line_t) : boolean;
begin
  return window_running() & (in_old_range(l) | in_new_range(l));
end;

function range_busy() : boolean;
begin
  return exists l : line_t do exists k : key_t do
    (in_old_range(l) | in_new_range(l)) & trk[l][k].state != FREE
  end end;
end;

-- Firmware keeps cores out of an active window and stops their requests into
-- the new range when it writes WINDOW. Requests into the old range may be sent
-- during the command, and wait at the arbiter.
function core_may_request(c : core_t; l : line_t) : boolean;
begin
  return uses_line(c, l) &
    !(window_phase = WIN_IDLE & in_old_range(l)) &
    !(window_phase != WIN_IDLE & in_new_range(l));
end;

function request_outstanding(s : l1_t) : boolean;
begin
  return s = L1_IS | s = L1_IM | s = L1_SM;
end;

-- CHANNELS
procedure push_req(c : core_t; m : req_msg_t);
begin
  assert req_ch[c].count < NUM_LINES "REQ overflow";
  req_ch[c].msg[req_ch[c].count] := m;
  req_ch[c].count := req_ch[c].count + 1;
end;

procedure pop_req(c : core_t);
begin
  for i : slot_t do
    if i + 1 < req_ch[c].count then req_ch[c].msg[i] := req_ch[c].msg[i + 1]; end;
  end;
  req_ch[c].count := req_ch[c].count - 1;
  undefine req_ch[c].msg[req_ch[c].count];
end;

procedure push_rel(c : core_t; m : rel_msg_t);
begin
  assert rel_ch[c].count < NUM_LINES "REL overflow";
  rel_ch[c].msg[rel_ch[c].count] := m;
  rel_ch[c].count := rel_ch[c].count + 1;
end;

procedure pop_rel(c : core_t);
begin
  for i : slot_t do
    if i + 1 < rel_ch[c].count then rel_ch[c].msg[i] := rel_ch[c].msg[i + 1]; end;
  end;
  rel_ch[c].count := rel_ch[c].count - 1;
  undefine rel_ch[c].msg[rel_ch[c].count];
end;

procedure push_snp(c : core_t; m : snp_msg_t);
begin
  assert snp_ch[c].count < NUM_LINES "SNP overflow";
  snp_ch[c].msg[snp_ch[c].count] := m;
  snp_ch[c].count := snp_ch[c].count + 1;
end;

procedure pop_snp(c : core_t);
begin
  for i : slot_t do
    if i + 1 < snp_ch[c].count then snp_ch[c].msg[i] := snp_ch[c].msg[i + 1]; end;
  end;
  snp_ch[c].count := snp_ch[c].count - 1;
  undefine snp_ch[c].msg[snp_ch[c].count];
end;

procedure push_srsp(c : core_t; m : srsp_msg_t);
begin
  assert srsp_ch[c].count < NUM_LINES "SRSP overflow";
  srsp_ch[c].msg[srsp_ch[c].count] := m;
  srsp_ch[c].count := srsp_ch[c].count + 1;
end;

procedure pop_srsp(c : core_t);
begin
  for i : slot_t do
    if i + 1 < srsp_ch[c].count then srsp_ch[c].msg[i] := srsp_ch[c].msg[i + 1]; end;
  end;
  srsp_ch[c].count := srsp_ch[c].count - 1;
  undefine srsp_ch[c].msg[srsp_ch[c].count];
end;

procedure push_rsp(c : core_t; m : rsp_msg_t);
begin
  assert rsp_ch[c].count < NUM_LINES "RSP overflow";
  rsp_ch[c].msg[rsp_ch[c].count] := m;
  rsp_ch[c].count := rsp_ch[c].count + 1;
end;

procedure pop_rsp(c : core_t);
begin
  for i : slot_t do
    if i + 1 < rsp_ch[c].count then rsp_ch[c].msg[i] := rsp_ch[c].msg[i + 1]; end;
  end;
  rsp_ch[c].count := rsp_ch[c].count - 1;
  undefine rsp_ch[c].msg[rsp_ch[c].count];
end;

-- DATA
-- A store makes every other copy of the line stale, wherever it sits.
procedure make_stale(l : line_t; writer : core_t; by_core : boolean);
begin
  mem_fresh[l] := false;
  if llc_held(l) then llc[l].fresh := false; end;
  for c : core_t do
    if (c != writer | !by_core) & !isundefined(l1_fresh[c][l]) then l1_fresh[c][l] := false; end;
    for i : slot_t do
      if i < rel_ch[c].count then
        if rel_ch[c].msg[i].line = l & rel_ch[c].msg[i].op = WRITE_BACK then
          rel_ch[c].msg[i].fresh := false;
        end;
      end;
      if i < srsp_ch[c].count then
        if srsp_ch[c].msg[i].line = l & !isundefined(srsp_ch[c].msg[i].fresh) then
          srsp_ch[c].msg[i].fresh := false;
        end;
      end;
      if i < rsp_ch[c].count then
        if rsp_ch[c].msg[i].line = l & !isundefined(rsp_ch[c].msg[i].fresh) then
          rsp_ch[c].msg[i].fresh := false;
        end;
      end;
    end;
  end;
  for k : key_t do
    if trk[l][k].state != FREE then
      if !isundefined(trk[l][k].fresh) then trk[l][k].fresh := false; end;
    end;
  end;
end;

-- TRACKER
procedure wake_oldest(l : line_t);
var best : key_t;
var found : boolean;
begin
  found := false;
  best := 0;
  for k : key_t do
    if trk[l][k].state = PARKED then
      if !found | trk[l][k].rank < trk[l][best].rank then
        best := k;
        found := true;
      end;
    end;
  end;
  if found then trk[l][best].state := WAITING; end;
end;

procedure free_entry(l : line_t; k : key_t);
var r : rank_t;
begin
  r := trk[l][k].rank;
  undefine trk[l][k];
  trk[l][k].state := FREE;
  for j : key_t do
    if trk[l][j].state != FREE then
      if trk[l][j].rank > r then trk[l][j].rank := trk[l][j].rank - 1; end;
    end;
  end;
  wake_oldest(l);
end;

procedure send_snoops(l : line_t; k : key_t; op : snp_op_t; targets : cvec_t);
var m : snp_msg_t;
begin
  m.op := op;
  m.line := l;
  m.key := k;
  for c : core_t do
    trk[l][k].expect[c] := targets[c];
    if targets[c] then push_snp(c, m); end;
  end;
end;

-- LLC
function llc_pinned(l : line_t) : boolean;
begin
  return exists k : key_t do trk[l][k].state = ACTIVE & trk[l][k].llc_pin end;
end;

function llc_used() : 0..NUM_LINES;
var n : 0..NUM_LINES;
begin
  n := 0;
  for l : line_t do
    if llc_held(l) then n := n + 1; end;
  end;
  return n;
end;

-- A free way, or a held line of the set that is not pinned.
function llc_can_allocate(l : line_t) : boolean;
begin
  return LLC_ENABLED & !llc_held(l) &
    (llc_used() < LLC_WAYS | exists v : line_t do v != l & llc_held(v) & !llc_pinned(v) end);
end;

-- A dirty victim joins its line's memory order at the lookup that chooses it.
procedure llc_allocate(l : line_t; st : llc_state_t; fresh : boolean);
var done : boolean;
begin
  assert llc_can_allocate(l) "allocation with no way to take";
  if llc_used() >= LLC_WAYS then
    done := false;
    for v : line_t do
      if !done & v != l & llc_held(v) & !llc_pinned(v) then
        assert !llc[v].filling "victim whose fill is not written";
        if llc[v].state = LLC_DIRTY then mem_fresh[v] := llc[v].fresh; end;
        undefine llc[v];
        llc[v].state := LLC_ABSENT;
        done := true;
      end;
    end;
  end;
  llc[l].state := st;
  llc[l].fresh := fresh;
  llc[l].filling := false;
end;

-- Dirty data of an entry goes into its pinned way when its lookup hit, else to memory.
procedure write_dirty(l : line_t; k : key_t; fresh : boolean);
begin
  if trk[l][k].llc_keep then
    assert llc_held(l) "dirty data for a way that no longer holds its line";
    llc[l].fresh := fresh;
  else
    mem_fresh[l] := fresh;
  end;
end;

function read_data(l : line_t; k : key_t) : boolean;
begin
  if trk[l][k].llc_keep then
    assert llc_held(l) "read of a way that no longer holds its line";
    assert !llc[l].filling "read of a way whose fill is not written";
    return llc[l].fresh;
  end;
  return mem_fresh[l];
end;

-- The owner answered without data and no release is awaited: a request reads
-- the pinned way after a hit, memory after a miss.
procedure owner_done_without_data(l : line_t; k : key_t);
begin
  if !is_bi(k) then
    assert trk[l][k].rsp != COMP_E "owner snooped for CompE";
    trk[l][k].have_data := true;
    trk[l][k].fresh := read_data(l, k);
  end;
end;

-- Nothing reads the owner or its release-seen bit once the owner has answered,
-- so both are cleared to keep such states from multiplying.
procedure owner_settled(l : line_t; k : key_t);
begin
  trk[l][k].owner_snooped := false;
  undefine trk[l][k].owner;
  for c : core_t do trk[l][k].relseen[c] := false; end;
end;

function owner_awaited(l : line_t; k : key_t; c : core_t) : boolean;
begin
  return trk[l][k].owner_snooped & trk[l][k].owner = c &
    (trk[l][k].expect[c] | trk[l][k].start_pending);
end;

procedure clear_entry_flags(l : line_t; k : key_t);
begin
  for c : core_t do
    trk[l][k].expect[c] := false;
    trk[l][k].relseen[c] := false;
  end;
  trk[l][k].wait_rel := false;
  trk[l][k].owner_snooped := false;
  trk[l][k].start_pending := false;
  trk[l][k].llc_pin := false;
  trk[l][k].llc_keep := false;
  trk[l][k].fill_pending := false;
end;

-- A BI of a held line pins its way and marks it dirty in the lookup that makes it.
procedure create_bi(v : line_t; k : key_t; targets : cvec_t; owned : boolean; owner : core_t);
begin
  assert trk[v][k].state = FREE "second BI of one kind on a line";
  trk[v][k].rank := count_live(v);
  trk[v][k].state := ACTIVE;
  clear_entry_flags(v, k);
  trk[v][k].start_pending := true;
  trk[v][k].targets := targets;
  trk[v][k].owner_snooped := owned;
  if owned then trk[v][k].owner := owner; end;
  if llc_held(v) then
    trk[v][k].llc_pin := true;
    trk[v][k].llc_keep := true;
    llc[v].state := LLC_DIRTY;
  end;
end;

-- LOOKUP OF A REQUEST
procedure lookup(l : line_t; c : core_t; allocate : boolean);
var hit : boolean;
var was_owned : boolean;
var owner : core_t;
var targets : cvec_t;
var skipped : cvec_t;
var any_target : boolean;
var op : req_op_t;
var mem_read : boolean;
var victim : line_t;
begin
  op := trk[l][c].op;

  -- hazard
  if active_any(l) | older_pending(l, c) then
    trk[l][c].state := PARKED;
    return;
  end;

  -- filter victim
  hit := filter_hit(l);
  if !hit & filter_used() >= FILTER_WAYS then
    victim := l;
    for v : line_t do
      if v != l & filter[v].valid then victim := v; end;
    end;
    assert victim != l "filter full with no victim";
    if trk[victim][TRAFFIC_BI].state != FREE then
      error "lookup parked for a BI entry, not reachable at this size";
    end;
    create_bi(victim, TRAFFIC_BI, filter[victim].presence, filter[victim].owned, filter_owner(victim));
    clear_filter(victim);
  end;

  -- outcome
  was_owned := hit & filter[l].owned;
  owner := 0;
  if was_owned then owner := filter_owner(l); end;
  any_target := false;
  for i : core_t do
    targets[i] := hit & filter[l].presence[i] & i != c & (STRICT | domain[i] = domain[c]);
    skipped[i] := hit & filter[l].presence[i] & i != c & !targets[i];
    if targets[i] then any_target := true; end;
  end;
  if hit & filter[l].presence[c] then
    assert op = CLEAN_UNIQUE "ReadShared or ReadUnique with the requester bit set";
  end;
  if !hit then
    undefine filter[l];
    filter[l].valid := true;
    for i : core_t do filter[l].presence[i] := false; end;
  end;

  clear_entry_flags(l, c);
  trk[l][c].state := ACTIVE;
  undefine trk[l][c].op;
  trk[l][c].owner_snooped := false;
  trk[l][c].have_data := false;
  trk[l][c].rsp_sent := false;
  mem_read := false;

  if op = READ_SHARED then
    trk[l][c].rsp := DATA_E;
    if hit then trk[l][c].rsp := DATA_S; end;
    if was_owned & targets[owner] then
      trk[l][c].owner_snooped := true;
      trk[l][c].owner := owner;
      for i : core_t do targets[i] := i = owner; end;
      send_snoops(l, c, SNP_SHARED, targets);
    else
      mem_read := true;
    end;
    filter[l].presence[c] := true;
    filter[l].owned := !hit;
  elsif op = CLEAN_UNIQUE & hit & filter[l].presence[c] then
    trk[l][c].rsp := COMP_E;
    if any_target then send_snoops(l, c, SNP_INVALID, targets); end;
    filter[l].presence := skipped;
    filter[l].presence[c] := true;
    filter[l].owned := true;
  else
    trk[l][c].rsp := DATA_E;
    if was_owned & targets[owner] then
      trk[l][c].owner_snooped := true;
      trk[l][c].owner := owner;
    else
      mem_read := true;
    end;
    if any_target then send_snoops(l, c, SNP_INVALID, targets); end;
    filter[l].presence := skipped;
    filter[l].presence[c] := true;
    filter[l].owned := true;
  end;

  -- slice
  if trk[l][c].owner_snooped & llc_held(l) then
    trk[l][c].llc_pin := true;
    trk[l][c].llc_keep := true;
    llc[l].state := LLC_DIRTY;
  end;
  if mem_read then
    trk[l][c].have_data := true;
    if llc_held(l) then
      assert !llc[l].filling "hit on a way whose fill is not written";
      trk[l][c].fresh := llc[l].fresh;
    else
      trk[l][c].fresh := mem_fresh[l];
      if allocate & llc_can_allocate(l) then
        llc_allocate(l, LLC_CLEAN, mem_fresh[l]);
        llc[l].filling := true;
        trk[l][c].llc_pin := true;
        trk[l][c].fill_pending := true;
      end;
    end;
  end;
end;

-- MOVE
function sweep_pending() : boolean;
begin
  return exists l : line_t do filter[l].valid & filter[l].presence[MOVER] end;
end;

function snoop_to_mover_open() : boolean;
begin
  return snp_ch[MOVER].count > 0 |
    exists l : line_t do exists k : key_t do
      trk[l][k].state = ACTIVE &
      (trk[l][k].expect[MOVER] | (trk[l][k].start_pending & trk[l][k].targets[MOVER]))
    end end;
end;

-- START
startstate
begin
  for c : core_t do
    for l : line_t do
      l1[c][l] := L1_I;
    end;
    undefine req_ch[c];
    req_ch[c].count := 0;
    undefine rel_ch[c];
    rel_ch[c].count := 0;
    undefine srsp_ch[c];
    srsp_ch[c].count := 0;
    undefine snp_ch[c];
    snp_ch[c].count := 0;
    undefine rsp_ch[c];
    rsp_ch[c].count := 0;
    domain[c] := 0;
  end;
  for l : line_t do
    clear_filter(l);
    undefine llc[l];
    llc[l].state := LLC_ABSENT;
    if LLC_ENABLED & LLC_START_HELD then
      llc[l].state := LLC_CLEAN;
      llc[l].fresh := true;
      llc[l].filling := false;
    end;
    mem_fresh[l] := true;
    for k : key_t do
      trk[l][k].state := FREE;
    end;
  end;
  phase := MOVE_IDLE;
  window_phase := WIN_IDLE;
  undefine bypass;
  bypass.stage := BYP_IDLE;
end;

-- CORE RULES
ruleset c : core_t; l : line_t do

  -- Only core 0 uses the side line unless it is shared, so a ReadShared of it
  -- always misses and is served exactly as a ReadUnique. It is left out there.
  rule "core read shared"
    l1[c][l] = L1_I & core_may_request(c, l) & !move_closed(c) & req_ch[c].count < NUM_LINES &
    (l != SIDE_LINE | SIDE_LINE_SHARED)
  ==>
  var m : req_msg_t;
  begin
    m.op := READ_SHARED;
    m.line := l;
    push_req(c, m);
    l1[c][l] := L1_IS;
  end;

  rule "core read unique"
    l1[c][l] = L1_I & core_may_request(c, l) & !move_closed(c) & req_ch[c].count < NUM_LINES
  ==>
  var m : req_msg_t;
  begin
    m.op := READ_UNIQUE;
    m.line := l;
    push_req(c, m);
    l1[c][l] := L1_IM;
  end;

  rule "core clean unique"
    l1[c][l] = L1_S & core_may_request(c, l) & !move_closed(c) & req_ch[c].count < NUM_LINES
  ==>
  var m : req_msg_t;
  begin
    m.op := CLEAN_UNIQUE;
    m.line := l;
    push_req(c, m);
    l1[c][l] := L1_SM;
  end;

  rule "core store"
    l1[c][l] = L1_E & (l != SIDE_LINE | SIDE_LINE_SHARED)
  ==>
  begin
    assert l1_fresh[c][l] "store to a stale copy";
    make_stale(l, c, true);
    l1[c][l] := L1_M;
  end;

  rule "core writeback"
    l1[c][l] = L1_M
  ==>
  var m : rel_msg_t;
  begin
    m.op := WRITE_BACK;
    m.line := l;
    m.fresh := l1_fresh[c][l];
    push_rel(c, m);
    l1[c][l] := L1_MI;
    undefine l1_fresh[c][l];
  end;

  rule "core evict"
    l1[c][l] = L1_S | l1[c][l] = L1_E
  ==>
  var m : rel_msg_t;
  begin
    m.op := EVICT;
    m.line := l;
    push_rel(c, m);
    l1[c][l] := L1_CI;
    undefine l1_fresh[c][l];
  end;

end;

ruleset c : core_t; give : boolean do

  rule "core takes snoop"
    snp_ch[c].count > 0 & srsp_ch[c].count < NUM_LINES &
    (!give | (l1[c][snp_ch[c].msg[0].line] = L1_E & snp_ch[c].msg[0].op = SNP_INVALID))
  ==>
  var s : snp_msg_t;
  var r : srsp_msg_t;
  var st : l1_t;
  begin
    s := snp_ch[c].msg[0];
    pop_snp(c);
    st := l1[c][s.line];
    r.line := s.line;
    r.key := s.key;
    r.dirty := false;
    switch st
    case L1_I, L1_IS, L1_IM:
      r.kind := NO_COPY;
    case L1_S, L1_SM:
      if s.op = SNP_SHARED then
        r.kind := SHARED;
      else
        r.kind := NO_COPY;
        undefine l1_fresh[c][s.line];
        if st = L1_S then l1[c][s.line] := L1_I; else l1[c][s.line] := L1_IM; end;
      end;
    case L1_E, L1_M:
      r.dirty := st = L1_M;
      if s.op = SNP_SHARED then
        r.kind := DATA_SHARED;
        r.fresh := l1_fresh[c][s.line];
        l1[c][s.line] := L1_S;
      else
        if st = L1_M | give then
          r.kind := DATA_INVALID;
          r.fresh := l1_fresh[c][s.line];
        else
          r.kind := NO_COPY;
        end;
        l1[c][s.line] := L1_I;
        undefine l1_fresh[c][s.line];
      end;
    case L1_MI, L1_CI:
      r.kind := RELEASE_PENDING;
    end;
    push_srsp(c, r);
  end;

end;

ruleset c : core_t do

  rule "core takes response"
    rsp_ch[c].count > 0
  ==>
  var m : rsp_msg_t;
  var st : l1_t;
  begin
    m := rsp_ch[c].msg[0];
    pop_rsp(c);
    st := l1[c][m.line];
    switch m.op
    case DATA_E:
      assert st = L1_IS | st = L1_IM "DataE without a request";
      assert m.fresh "DataE carries stale data";
      l1[c][m.line] := L1_E;
      l1_fresh[c][m.line] := true;
    case DATA_S:
      assert st = L1_IS "DataS without a ReadShared";
      assert m.fresh "DataS carries stale data";
      l1[c][m.line] := L1_S;
      l1_fresh[c][m.line] := true;
    case COMP_E:
      assert st = L1_SM "CompE to a core that lost its copy";
      assert l1_fresh[c][m.line] "CompE on a stale copy";
      l1[c][m.line] := L1_E;
    case REL_COMP:
      assert st = L1_MI | st = L1_CI "RelComp without a release";
      l1[c][m.line] := L1_I;
    end;

    -- the request completes when its requester takes the response
    if m.op != REL_COMP then
      assert trk[m.line][c].state = ACTIVE & trk[m.line][c].rsp_sent "response for no entry";
      free_entry(m.line, c);
    end;
  end;

end;

-- NODE RULES
ruleset c : core_t; allocate : boolean do

  rule "node admits request"
    allocate & req_ch[c].count > 0 & general_used() < GENERAL_ENTRIES & !window_held(req_ch[c].msg[0].line)
  ==>
  var m : req_msg_t;
  begin
    m := req_ch[c].msg[0];
    assert trk[m.line][c].state = FREE "two requests of one core for one line";
    pop_req(c);
    trk[m.line][c].rank := count_live(m.line);
    trk[m.line][c].state := WAITING;
    trk[m.line][c].op := m.op;
  end;

  -- A WriteBack that misses the slice allocates only when no entry of its line
  -- is ACTIVE. Otherwise it joins the line's memory order here, at its lookup,
  -- and reaches memory ahead of any later read of the line.
  rule "node release op"
    rel_ch[c].count > 0 & (allocate | LLC_ALLOC_OPTIONAL)
  ==>
  var m : rel_msg_t;
  var hit : boolean;
  var rsp : rsp_msg_t;
  begin
    m := rel_ch[c].msg[0];
    pop_rel(c);

    if m.op = WRITE_BACK then
      if llc_held(m.line) then
        assert !llc[m.line].filling "WriteBack into a way whose fill is not written";
        llc[m.line].state := LLC_DIRTY;
        llc[m.line].fresh := m.fresh;
      elsif allocate & !active_any(m.line) & llc_can_allocate(m.line) then
        llc_allocate(m.line, LLC_DIRTY, m.fresh);
      else
        mem_fresh[m.line] := m.fresh;
      end;
    end;

    hit := filter_hit(m.line) & filter[m.line].presence[c];
    if hit then
      filter[m.line].presence[c] := false;
      if presence_empty(m.line) then clear_filter(m.line); end;
    end;

    -- notify the ACTIVE entries of the line
    for k : key_t do
      if trk[m.line][k].state = ACTIVE then
        if trk[m.line][k].wait_rel & trk[m.line][k].owner = c then
          trk[m.line][k].wait_rel := false;
          owner_settled(m.line, k);
          owner_done_without_data(m.line, k);
        elsif owner_awaited(m.line, k, c) then
          trk[m.line][k].relseen[c] := true;
        end;
      end;
    end;

    if !hit & ((RELEASE_MISS_CHECK = 1 & !active_bi(m.line)) |
               (RELEASE_MISS_CHECK = 2 & !active_any(m.line))) then
      error "legal release logged as a protocol error";
    end;

    rsp.op := REL_COMP;
    rsp.line := m.line;
    push_rsp(c, rsp);
  end;

  rule "node takes snoop response"
    allocate & srsp_ch[c].count > 0
  ==>
  var m : srsp_msg_t;
  var l : line_t;
  var k : key_t;
  begin
    m := srsp_ch[c].msg[0];
    pop_srsp(c);
    l := m.line;
    k := m.key;
    assert trk[l][k].state = ACTIVE "snoop response for an idle entry";
    assert !trk[l][k].start_pending & trk[l][k].expect[c] "unexpected snoop response";
    trk[l][k].expect[c] := false;

    if m.kind = DATA_SHARED | m.kind = DATA_INVALID then
      assert trk[l][k].owner_snooped & trk[l][k].owner = c "data from a core that is not the owner";
      if m.dirty then write_dirty(l, k, m.fresh); end;
      if !is_bi(k) then
        trk[l][k].have_data := true;
        trk[l][k].fresh := m.fresh;
      end;
      owner_settled(l, k);
    elsif trk[l][k].owner_snooped & trk[l][k].owner = c then
      if m.kind = RELEASE_PENDING & !trk[l][k].relseen[c] then
        trk[l][k].wait_rel := true;
      else
        owner_settled(l, k);
        owner_done_without_data(l, k);
      end;
    end;
  end;

end;

ruleset l : line_t; c : core_t; allocate : boolean do

  rule "node lookup"
    trk[l][c].state = WAITING & (allocate | LLC_ALLOC_OPTIONAL)
  ==>
  begin
    lookup(l, c, allocate);
  end;

end;

ruleset l : line_t; c : core_t do

  -- The fill joins the way's queue before the response that lets the requester
  -- write the line, so the model writes it first.
  rule "node writes fill"
    trk[l][c].state = ACTIVE & trk[l][c].fill_pending
  ==>
  begin
    assert llc_held(l) & llc[l].filling "fill for a way that does not hold its line";
    llc[l].filling := false;
    trk[l][c].fill_pending := false;
  end;

  rule "node sends response"
    trk[l][c].state = ACTIVE & !trk[l][c].rsp_sent & !trk[l][c].wait_rel & !trk[l][c].fill_pending &
    (forall i : core_t do !trk[l][c].expect[i] end) &
    (trk[l][c].rsp = COMP_E | trk[l][c].have_data)
  ==>
  var m : rsp_msg_t;
  begin
    m.op := trk[l][c].rsp;
    m.line := l;
    if trk[l][c].rsp != COMP_E then m.fresh := trk[l][c].fresh; end;
    push_rsp(c, m);
    trk[l][c].rsp_sent := true;
    undefine trk[l][c].rsp;
    undefine trk[l][c].have_data;
    undefine trk[l][c].fresh;
  end;

end;

ruleset l : line_t; k : key_t do

  rule "node starts BI snoops"
    is_bi(k) & trk[l][k].state = ACTIVE & trk[l][k].start_pending & !active_request(l)
  ==>
  var t : cvec_t;
  begin
    t := trk[l][k].targets;
    undefine trk[l][k].targets;
    trk[l][k].start_pending := false;
    send_snoops(l, k, SNP_INVALID, t);
  end;

  rule "node completes BI"
    is_bi(k) & trk[l][k].state = ACTIVE & !trk[l][k].start_pending & !trk[l][k].wait_rel &
    (forall i : core_t do !trk[l][k].expect[i] end)
  ==>
  begin
    free_entry(l, k);
  end;

end;

-- RECONFIGURATION
rule "move starts"
  MOVE_ENABLED & phase = MOVE_IDLE & !window_running()
==>
begin
  phase := MOVE_DRAIN;
end;

rule "move drained"
  phase = MOVE_DRAIN & req_ch[MOVER].count = 0 &
  (forall l : line_t do trk[l][MOVER].state = FREE end)
==>
begin
  phase := MOVE_SWEEP;
end;

ruleset l : line_t do
  rule "move sweeps line"
    phase = MOVE_SWEEP & filter_hit(l) & filter[l].presence[MOVER] &
    general_used() < GENERAL_ENTRIES
  ==>
  var t : cvec_t;
  var owned : boolean;
  begin
    owned := filter[l].owned & filter_owner(l) = MOVER;
    for i : core_t do t[i] := i = MOVER; end;
    create_bi(l, SWEEP_BI, t, owned, MOVER);
    filter[l].presence[MOVER] := false;
    if owned then filter[l].owned := false; end;
    if presence_empty(l) then clear_filter(l); end;
  end;
end;

rule "move sweep done"
  phase = MOVE_SWEEP & !sweep_pending()
==>
begin
  phase := MOVE_SETTLE;
end;

rule "move settles and swaps"
  phase = MOVE_SETTLE & !snoop_to_mover_open()
==>
begin
  for l : line_t do
    assert !holds_copy(l1[MOVER][l]) "moving core keeps a copy at the swap";
    assert trk[l][MOVER].state = FREE "moving core has a request at the swap";
  end;
  domain[MOVER] := 1;
  phase := MOVE_DONE;
end;

rule "window starts"
  WINDOW_ENABLED & window_phase = WIN_IDLE & !move_running() &
  (WINDOW_CORE_RULE = 0 |
   forall c : core_t do !request_outstanding(l1[c][NEW_LINE]) end)
==>
begin
  window_phase := WIN_DRAIN;
end;

rule "window drained"
  window_phase = WIN_DRAIN & !range_busy()
==>
begin
  window_phase := WIN_SWEEP;
end;

-- Clean-invalidate: a BI snoops every holder, and dirty data goes to memory.
rule "window sweeps line"
  window_phase = WIN_SWEEP & filter_hit(NEW_LINE) & general_used() < GENERAL_ENTRIES
==>
begin
  create_bi(NEW_LINE, SWEEP_BI, filter[NEW_LINE].presence, filter[NEW_LINE].owned, filter_owner(NEW_LINE));
  clear_filter(NEW_LINE);
end;

rule "window sweep done"
  window_phase = WIN_SWEEP & !filter_hit(NEW_LINE)
==>
begin
  window_phase := WIN_SETTLE;
end;

rule "window goes live"
  window_phase = WIN_SETTLE & !range_busy() &
  !(bypass.stage != BYP_IDLE & bypass.old_window)
==>
begin
  for c : core_t do
    assert !holds_copy(l1[c][NEW_LINE])
      "a core holds a line of the window as it goes live";
  end;
  assert store_fresh(NEW_LINE) "memory and the slice are stale as the window goes live";
  window_phase := WIN_LIVE;
end;

-- BYPASS
-- One access of one line at a time. A burst into a held range waits at decode.
ruleset l : line_t; write : boolean do
  rule "bypass decodes access"
    bypass.stage = BYP_IDLE & window_live(l) & !window_held(l) &
    (LIVE_CHECKS | window_phase != WIN_LIVE)
  ==>
  begin
    bypass.stage := BYP_DECODED;
    bypass.line := l;
    bypass.write := write;
    bypass.old_window := window_phase = WIN_IDLE;
  end;
end;

rule "node admits bypass piece"
  bypass.stage = BYP_DECODED & general_used() < GENERAL_ENTRIES
==>
var l : line_t;
begin
  l := bypass.line;
  assert trk[l][BYPASS_KEY].state = FREE "two bypass pieces of one line";
  trk[l][BYPASS_KEY].rank := count_live(l);
  trk[l][BYPASS_KEY].state := WAITING;
  clear_entry_flags(l, BYPASS_KEY);
  bypass.stage := BYP_ADMITTED;
end;

ruleset l : line_t do

  -- The piece passes the hazard CAM like a request and leaves the filter alone.
  rule "node bypass lookup"
    trk[l][BYPASS_KEY].state = WAITING
  ==>
  begin
    if active_any(l) | older_pending(l, BYPASS_KEY) then
      trk[l][BYPASS_KEY].state := PARKED;
    else
      trk[l][BYPASS_KEY].state := ACTIVE;
      if !bypass.write then
        trk[l][BYPASS_KEY].have_data := true;
        trk[l][BYPASS_KEY].fresh := store_fresh(l);
      elsif llc_held(l) then
        trk[l][BYPASS_KEY].llc_pin := true;
        trk[l][BYPASS_KEY].llc_keep := true;
        llc[l].state := LLC_DIRTY;
      end;
    end;
  end;

  rule "node completes bypass piece"
    trk[l][BYPASS_KEY].state = ACTIVE
  ==>
  begin
    assert bypass.stage = BYP_ADMITTED & bypass.line = l "bypass piece with no access";
    if bypass.write then
      make_stale(l, 0, false);
      write_dirty(l, BYPASS_KEY, true);
    else
      assert trk[l][BYPASS_KEY].fresh "bypass read returns stale data";
    end;
    free_entry(l, BYPASS_KEY);
    undefine bypass;
    bypass.stage := BYP_IDLE;
  end;

end;

-- INVARIANTS
invariant "at most one E or M holder"
  forall l : line_t do forall a : core_t do forall b : core_t do
    (a != b & (l1[a][l] = L1_E | l1[a][l] = L1_M)) -> !holds_copy(l1[b][l])
  end end end;

invariant "every copy holds the latest data"
  forall l : line_t do forall c : core_t do
    holds_copy(l1[c][l]) -> l1_fresh[c][l]
  end end;

-- With no dirty copy outside the node, a held line is latest in the slice, and
-- in memory too unless its way is dirty.
invariant "memory and the slice are latest when no dirty copy exists"
  forall l : line_t do
    ((forall c : core_t do
        l1[c][l] != L1_M &
        (forall i : slot_t do
           (i < rel_ch[c].count -> !(rel_ch[c].msg[i].line = l & rel_ch[c].msg[i].op = WRITE_BACK)) &
           (i < srsp_ch[c].count -> !(srsp_ch[c].msg[i].line = l & srsp_ch[c].msg[i].dirty))
         end)
      end))
    -> (store_fresh(l) & (llc_held(l) -> (llc[l].state = LLC_DIRTY | mem_fresh[l])))
  end;

invariant "a clean way matches memory"
  forall l : line_t do
    (llc_held(l) & llc[l].state = LLC_CLEAN) -> llc[l].fresh = mem_fresh[l]
  end;

invariant "a pinned way holds its line"
  forall l : line_t do forall k : key_t do
    (trk[l][k].state = ACTIVE & trk[l][k].llc_pin) -> llc_held(l)
  end end;

invariant "inclusion"
  forall l : line_t do forall c : core_t do
    holds_copy(l1[c][l]) ->
      ((filter_hit(l) & filter[l].presence[c]) |
       exists k : key_t do
         trk[l][k].state = ACTIVE &
         (trk[l][k].expect[c] | (trk[l][k].start_pending & trk[l][k].targets[c]))
       end)
  end end;

invariant "owned entry has one holder"
  forall l : line_t do
    filter[l].valid -> (!presence_empty(l) &
      (filter[l].owned -> forall a : core_t do forall b : core_t do
         (a != b & filter[l].presence[a]) -> !filter[l].presence[b] end end))
  end;

invariant "filter and slice within their ways"
  filter_used() <= FILTER_WAYS & llc_used() <= LLC_WAYS;

invariant "one ACTIVE request per line and it is the oldest request"
  forall l : line_t do forall a : core_t do
    trk[l][a].state = ACTIVE ->
      forall b : core_t do
        b != a -> (trk[l][b].state != ACTIVE &
                   (trk[l][b].state != FREE -> trk[l][b].rank > trk[l][a].rank))
      end
  end end;

invariant "no core holds a line of the live window"
  (LIVE_CHECKS & window_phase = WIN_LIVE) ->
    forall c : core_t do
      !holds_copy(l1[c][NEW_LINE]) & !request_outstanding(l1[c][NEW_LINE])
    end;

invariant "a bypass piece is ACTIVE alone among the requests of its line"
  forall l : line_t do
    trk[l][BYPASS_KEY].state = ACTIVE ->
      forall c : core_t do
        trk[l][c].state != ACTIVE &
        (trk[l][c].state != FREE -> trk[l][c].rank > trk[l][BYPASS_KEY].rank)
      end
  end;

liveness "tracker and channels drain"
  (forall l : line_t do forall k : key_t do trk[l][k].state = FREE end end) &
  (forall c : core_t do
     req_ch[c].count = 0 & rel_ch[c].count = 0 & snp_ch[c].count = 0 &
     srsp_ch[c].count = 0 & rsp_ch[c].count = 0
   end) &
  bypass.stage = BYP_IDLE;

liveness "move completes"
  phase = MOVE_IDLE | phase = MOVE_DONE;

liveness "window completes"
  window_phase = WIN_IDLE | window_phase = WIN_LIVE;

