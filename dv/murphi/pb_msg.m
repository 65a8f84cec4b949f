-- Phobos-L2 coherence message model

const
  NUM_CORES : 2;
  NUM_MSHRS : 2;
  NUM_VALUES : 2;
  LANE_DEPTH : 3;

  -- Checked whole, the model takes too long, so run.sh checks it in three
  -- scopes. The data scope has no fetches or prefetches. The instruction
  -- scope has no CMOs and no silent L1-D drops, and the other agent only
  -- reads unique there. The notice scope adds L1-I victims and index
  -- updates to the instruction scope, and leaves out the other agent and
  -- the loads, upgrades and writebacks of the cores.
  SCOPE_DATA : 1;
  SCOPE_INST : 2;
  SCOPE_NOTICE : 3;
  SCOPE : SCOPE_DATA;

  -- What a fabric CMO holds while it is outstanding
  HOLD_MSHR : 0;
  HOLD_TRACKER : 1;
  HOLD_NONE : 2;

  -- Protocol rules under test. The shipped values are the design. run.sh
  -- changes one of them in a copy to show the counterexample it closes.
  VICTIM_MATCH : true;
  HOME_OWNER_CHECK : true;
  SNOOP_KILLS_WB : true;
  ORDERED_IQUEUE : true;
  CMO_HOLD : HOLD_MSHR;
  NOTICE_CANCEL : true;
  NOTICE_AT_ARRIVAL : true;
  PROMOTION_NOTICE_ORDERED : true;
  PROMOTED_NEVER_SKIPPED : true;
  SKIP_CLAIMED_DROPS : true;
  SVB_BIT_KEPT : true;
  RETRY_NAMES_VICTIM : false;

type
  core_t : scalarset(NUM_CORES);
  value_t : scalarset(NUM_VALUES);
  mshr_t : 0 .. NUM_MSHRS - 1;
  count_t : 0 .. LANE_DEPTH;

  l1d_t : enum { D_I, D_S, D_E, D_M, D_WB, D_WB_GONE };
  svb_t : enum { SVB_INV, SVB_PEND, SVB_CLAIMED, SVB_VALID, SVB_KILLED };
  fetch_t : enum { F_IDLE, F_WAIT, F_CLAIM };
  route_t : enum { NOTICE_QUEUED, NOTICE_DROPPED, NOTICE_WITH_FETCH,
                   NOTICE_WITH_PROMOTION, NOTICE_WITH_RETRY };
  dreq_t : enum { CORE_NONE, CORE_READ_SHARED, CORE_READ_UNIQUE, CORE_UPGRADE,
                  CORE_WRITE_BACK, CORE_CLEAN, CORE_FLUSH, CORE_INVAL };
  grant_t : enum { G_S, G_E, G_M };
  tag_t : enum { T_I, T_S, T_E, T_M };

  msg_kind_t : enum {
    FETCH_DATA, INVALIDATE_I,
    FILL_DATA, FILL_DROP, PREFETCH_SKIP,
    READ_DATA, UPGRADE_ACK, WRITEBACK_ACK, CMO_ACK,
    CORE_SNOOP_SHARED, CORE_SNOOP_INVALIDATE
  };
  payload_t : record
    has_data : boolean;
    val : value_t;
  end;

  -- promoted marks a skip of a promoted prefetch for the check at the port
  -- and is no field of the design
  msg_t : record
    kind : msg_kind_t;
    grant : grant_t;
    val : value_t;
    promoted : boolean;
  end;
  lane_t : record
    count : count_t;
    slot : array [0 .. LANE_DEPTH - 1] of msg_t;
  end;

  data_req_t : record
    valid : boolean;
    op : dreq_t;
    val : value_t;
  end;

  core_r : record
    l1d : l1d_t;
    dval : value_t;
    dreq : dreq_t;
    l1i : boolean;
    ival : value_t;
    fetch : fetch_t;
    svb : svb_t;
    sval : value_t;
  end;

  dir_r : record
    state : tag_t;
    val : value_t;
    dsh : array [core_t] of boolean;
    owner : boolean;
    ipres : array [core_t] of boolean;
    spres : array [core_t] of boolean;
  end;

  op_t : enum { OP_FETCH, OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE,
                OP_CLEAN, OP_FLUSH, OP_INVAL, OP_EVICT,
                OP_SNOOP_SHARED, OP_SNOOP_UNIQUE };

  tracker_r : record
    busy : boolean;
    held : boolean;
    op : op_t;
    core : core_t;
    mshr : mshr_t;
    ack_d : array [core_t] of boolean;
    ack_i : array [core_t] of boolean;
    dirty : boolean;
    val : value_t;
  end;

  mshr_kind_t : enum { MK_FREE, MK_READ, MK_VICTIM, MK_CMO };
  mshr_phase_t : enum { MP_READ, MP_LOCAL, MP_WB_SEND, MP_WB_WAIT,
                        MP_CMO_SEND, MP_CMO_WAIT };
  mshr_r : record
    kind : mshr_kind_t;
    phase : mshr_phase_t;
    op : op_t;
    core : core_t;
  end;

  wb_r : record
    valid : boolean;
    has_data : boolean;
    sent : boolean;
    val : value_t;
  end;

  fop_t : enum { READ_SHARED, READ_UNIQUE, WRITE_BACK, WRITE_CLEAN, EVICT,
                 CLEAN_SHARED, CLEAN_INVALID, MAKE_INVALID };
  freq_r : record
    valid : boolean;
    op : fop_t;
    val : value_t;
  end;
  frsp_kind_t : enum { COMP_DATA, COMP };
  frsp_r : record
    valid : boolean;
    kind : frsp_kind_t;
    grant : grant_t;
    val : value_t;
  end;
  fsnp_kind_t : enum { SNOOP_SHARED, SNOOP_UNIQUE };
  fsnp_r : record
    valid : boolean;
    kind : fsnp_kind_t;
  end;

  owner_t : enum { OWN_NONE, OWN_A, OWN_B };
  home_phase_t : enum { H_IDLE, H_SNOOP, H_ACK };
  home_r : record
    mem : value_t;
    owner : owner_t;
    sh_a : boolean;
    sh_b : boolean;
    phase : home_phase_t;
    from_a : boolean;
    op : fop_t;
    id : mshr_t;
  end;

  agent_state_t : enum { B_I, B_S, B_E, B_M, B_WB, B_WB_GONE };
  agent_req_t : enum { BR_NONE, BR_READ_SHARED, BR_READ_UNIQUE, BR_WRITE_BACK };
  agent_r : record
    state : agent_state_t;
    val : value_t;
    req : agent_req_t;
  end;

var
  core : array [core_t] of core_r;
  fetch_req : array [core_t] of boolean;
  pref_req : array [core_t] of boolean;
  notice : array [core_t] of boolean;
  notice_carried : array [core_t] of boolean;
  notice_late : array [core_t] of boolean;
  data_req : array [core_t] of data_req_t;
  fetch_lane : array [core_t] of lane_t;
  pref_lane : array [core_t] of lane_t;
  data_lane : array [core_t] of lane_t;
  iqueue : array [core_t] of lane_t;

  dir : dir_r;
  trk : tracker_r;
  etrk : tracker_r;
  mshr : array [mshr_t] of mshr_r;
  wb : wb_r;

  req_a : array [mshr_t] of freq_r;
  rsp_a : array [mshr_t] of frsp_r;
  snp_a : fsnp_r;
  req_b : freq_r;
  home : home_r;
  agent : agent_r;

  latest : value_t;

-- Messages and lanes

function msg(kind : msg_kind_t) : msg_t;
var m : msg_t;
begin
  undefine m;
  m.kind := kind;
  return m;
end;

function data_msg(kind : msg_kind_t; val : value_t) : msg_t;
var m : msg_t;
begin
  undefine m;
  m.kind := kind;
  m.val := val;
  return m;
end;

function grant_msg(grant : grant_t; val : value_t) : msg_t;
var m : msg_t;
begin
  undefine m;
  m.kind := READ_DATA;
  m.grant := grant;
  m.val := val;
  return m;
end;

procedure push(var q : lane_t; m : msg_t);
begin
  assert q.count < LANE_DEPTH "lane overflow";
  q.slot[q.count] := m;
  q.count := q.count + 1;
end;

procedure pop(var q : lane_t);
begin
  for i := 0 to LANE_DEPTH - 2 do
    if i + 1 < q.count then
      q.slot[i] := q.slot[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.slot[q.count];
end;

procedure clear_lane(var q : lane_t);
begin
  undefine q;
  q.count := 0;
end;

-- Predicates

function d_valid(s : l1d_t) : boolean;
begin
  return s = D_S | s = D_E | s = D_M;
end;

function d_exclusive(s : l1d_t) : boolean;
begin
  return s = D_E | s = D_M;
end;

function b_valid(s : agent_state_t) : boolean;
begin
  return s = B_S | s = B_E | s = B_M;
end;

-- A store writes the other value, which is an increment modulo two
function next_value(v : value_t) : value_t;
begin
  for w : value_t do
    if w != v then
      return w;
    end;
  end;
  error "one data value only";
  return v;
end;

function no_data() : payload_t;
var p : payload_t;
begin
  undefine p;
  p.has_data := false;
  return p;
end;

function with_data(v : value_t) : payload_t;
var p : payload_t;
begin
  p.has_data := true;
  p.val := v;
  return p;
end;

-- A core has its data side or its instruction side busy, never both
function data_side_idle(c : core_t) : boolean;
begin
  return core[c].dreq = CORE_NONE;
end;

function inst_side_idle(c : core_t) : boolean;
begin
  return core[c].fetch = F_IDLE
         & (core[c].svb = SVB_INV | core[c].svb = SVB_VALID);
end;

function notices_modelled() : boolean;
begin
  return SCOPE = SCOPE_NOTICE;
end;

-- How the victim of a fetch of another line reaches the notice queue
function route_modelled(route : route_t) : boolean;
begin
  switch route
  case NOTICE_QUEUED, NOTICE_DROPPED:
    return true;
  case NOTICE_WITH_FETCH:
    return !NOTICE_AT_ARRIVAL;
  case NOTICE_WITH_PROMOTION:
    return !PROMOTION_NOTICE_ORDERED;
  case NOTICE_WITH_RETRY:
    return RETRY_NAMES_VICTIM;
  end;
  return false;
end;

function skip_message(promoted : boolean) : msg_t;
var m : msg_t;
begin
  undefine m;
  m.kind := PREFETCH_SKIP;
  m.promoted := promoted;
  return m;
end;

function acks_pending(t : tracker_r) : boolean;
begin
  return exists o : core_t do t.ack_d[o] | t.ack_i[o] end;
end;

function mshr_holds_line(m : mshr_t) : boolean;
begin
  switch mshr[m].kind
  case MK_FREE:
    return false;
  case MK_READ:
    return true;
  case MK_VICTIM:
    return VICTIM_MATCH;
  case MK_CMO:
    return CMO_HOLD = HOLD_MSHR
         | mshr[m].phase = MP_LOCAL
         | mshr[m].phase = MP_WB_SEND
         | mshr[m].phase = MP_WB_WAIT;
  end;
  return false;
end;

function line_busy() : boolean;
begin
  return trk.busy | etrk.busy | exists m : mshr_t do mshr_holds_line(m) end;
end;

function mshr_available() : boolean;
begin
  return exists m : mshr_t do mshr[m].kind = MK_FREE end;
end;

function first_free_mshr() : mshr_t;
begin
  for m : mshr_t do
    if mshr[m].kind = MK_FREE then
      return m;
    end;
  end;
  error "no free MSHR";
  return 0;
end;

-- True when the requester may take E: no other L1-D, L1-I or SVB copy
-- in the cluster, and the requester's own instruction side is empty too.
function alone(c : core_t) : boolean;
begin
  return forall o : core_t do
           !dir.ipres[o] & !dir.spres[o] & (o = c | !dir.dsh[o])
         end;
end;

function others_present(c : core_t) : boolean;
begin
  return exists o : core_t do
           (o != c & dir.dsh[o]) | dir.ipres[o] | dir.spres[o]
         end;
end;

function any_copy() : boolean;
begin
  return exists o : core_t do dir.dsh[o] | dir.ipres[o] | dir.spres[o] end;
end;

procedure send_fetch(c : core_t);
begin
  assert !fetch_req[c] "second fetch request";
  fetch_req[c] := true;
  core[c].fetch := F_WAIT;
end;

-- Bank state changes

procedure clear_tag();
begin
  dir.state := T_I;
  undefine dir.val;
  dir.owner := false;
  for o : core_t do
    dir.dsh[o] := false;
    dir.ipres[o] := false;
    dir.spres[o] := false;
  end;
end;

procedure free_tracker(var t : tracker_r);
begin
  undefine t;
  t.busy := false;
  t.held := false;
end;

procedure start_tracker(var t : tracker_r; op : op_t);
begin
  undefine t;
  t.busy := true;
  t.held := false;
  t.op := op;
  t.dirty := false;
  for o : core_t do
    t.ack_d[o] := false;
    t.ack_i[o] := false;
  end;
end;

procedure free_mshr(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].kind := MK_FREE;
end;

procedure free_wb();
begin
  undefine wb;
  wb.valid := false;
end;

procedure snoop_owner(var t : tracker_r; kind : msg_kind_t);
begin
  for o : core_t do
    if dir.dsh[o] then
      push(data_lane[o], msg(kind));
      t.ack_d[o] := true;
    end;
  end;
end;

procedure invalidate_all(var t : tracker_r);
begin
  for o : core_t do
    if dir.dsh[o] then
      push(data_lane[o], msg(CORE_SNOOP_INVALIDATE));
      t.ack_d[o] := true;
    end;
    if dir.ipres[o] | dir.spres[o] then
      push(fetch_lane[o], msg(INVALIDATE_I));
      t.ack_i[o] := true;
    end;
  end;
end;

-- Every write invalidates the requester's own instruction side as well,
-- because the L1-I and SVB are not updated by its stores.
procedure invalidate_others(var t : tracker_r; c : core_t);
begin
  for o : core_t do
    if o != c & dir.dsh[o] then
      push(data_lane[o], msg(CORE_SNOOP_INVALIDATE));
      t.ack_d[o] := true;
    end;
    if dir.ipres[o] | dir.spres[o] then
      push(fetch_lane[o], msg(INVALIDATE_I));
      t.ack_i[o] := true;
    end;
  end;
end;

procedure take_dirty(t : tracker_r);
begin
  if t.dirty then
    assert dir.state = T_E | dir.state = T_M "dirty data for a line the cluster does not own";
    dir.val := t.val;
    dir.state := T_M;
  end;
end;

procedure grant_unique(c : core_t; op : op_t);
begin
  if op = OP_UPGRADE & dir.dsh[c] then
    push(data_lane[c], msg(UPGRADE_ACK));
  else
    push(data_lane[c], grant_msg(G_M, dir.val));
  end;
  for o : core_t do
    dir.dsh[o] := (o = c);
    dir.ipres[o] := false;
    dir.spres[o] := false;
  end;
  dir.owner := true;
end;

procedure send_request(m : mshr_t; op : fop_t);
begin
  assert !req_a[m].valid "second request on one transaction ID";
  undefine req_a[m];
  req_a[m].valid := true;
  req_a[m].op := op;
end;

procedure take_answer(var t : tracker_r; c : core_t; inst : boolean; p : payload_t);
begin
  if inst then
    assert t.ack_i[c] "unexpected InvalidateI ack";
    t.ack_i[c] := false;
  else
    assert t.ack_d[c] "unexpected L1-D snoop answer";
    t.ack_d[c] := false;
    if p.has_data then
      t.dirty := true;
      t.val := p.val;
    end;
  end;
end;

-- A core answer reaches the tracker waiting for it. At most one tracker
-- per line collects answers at a time.
procedure core_answer(c : core_t; inst : boolean; p : payload_t);
begin
  if trk.busy & acks_pending(trk) then
    take_answer(trk, c, inst, p);
  elsif etrk.busy & acks_pending(etrk) then
    take_answer(etrk, c, inst, p);
  else
    error "core answer with no tracker waiting";
  end;
end;

-- Home node

function req_is_owner() : boolean;
begin
  return (home.from_a & home.owner = OWN_A) | (!home.from_a & home.owner = OWN_B);
end;

function other_is_owner() : boolean;
begin
  return (home.from_a & home.owner = OWN_B) | (!home.from_a & home.owner = OWN_A);
end;

function other_is_sharer() : boolean;
begin
  if home.from_a then
    return home.sh_b;
  else
    return home.sh_a;
  end;
end;

procedure clear_requester();
begin
  if req_is_owner() then
    home.owner := OWN_NONE;
  end;
  if home.from_a then
    home.sh_a := false;
  else
    home.sh_b := false;
  end;
end;

procedure clear_other(keep_sharer : boolean);
begin
  if other_is_owner() then
    home.owner := OWN_NONE;
  end;
  if home.from_a then
    home.sh_b := keep_sharer;
  else
    home.sh_a := keep_sharer;
  end;
end;

procedure home_idle();
begin
  undefine home.from_a;
  undefine home.op;
  undefine home.id;
  home.phase := H_IDLE;
end;

-- The other agent takes its completion at once
procedure home_done();
var r : frsp_r;
begin
  if home.from_a then
    assert !rsp_a[home.id].valid "response channel overflow";
    undefine r;
    r.valid := true;
    r.kind := COMP;
    rsp_a[home.id] := r;
  else
    assert agent.req = BR_WRITE_BACK "completion without a writeback";
    agent.state := B_I;
    undefine agent.val;
    agent.req := BR_NONE;
  end;
  home_idle();
end;

-- The other agent takes its data and returns CompAck at once. The home
-- waits for the cluster's CompAck before it serves the line again.
procedure home_grant();
var grant : grant_t;
    r : frsp_r;
begin
  if home.op = READ_UNIQUE | (!other_is_sharer() & home.owner = OWN_NONE) then
    grant := G_E;
    home.owner := (home.from_a ? OWN_A : OWN_B);
  else
    grant := G_S;
    if home.from_a then
      home.sh_a := true;
    else
      home.sh_b := true;
    end;
  end;
  if home.from_a then
    assert !rsp_a[home.id].valid "response channel overflow";
    undefine r;
    r.valid := true;
    r.kind := COMP_DATA;
    r.grant := grant;
    r.val := home.mem;
    rsp_a[home.id] := r;
    home.phase := H_ACK;
  else
    assert agent.req = BR_READ_SHARED | agent.req = BR_READ_UNIQUE "read data without a read";
    assert home.mem = latest "agent read stale data";
    agent.state := (grant = G_E ? B_E : B_S);
    agent.val := home.mem;
    if agent.req = BR_READ_UNIQUE then
      agent.state := B_M;
      agent.val := next_value(home.mem);
      latest := agent.val;
    end;
    agent.req := BR_NONE;
    home_idle();
  end;
end;

procedure home_snoop_done(p : payload_t);
begin
  switch home.op
  case READ_SHARED:
    if p.has_data then
      home.mem := p.val;
    end;
    clear_other(true);
    home_grant();
  case READ_UNIQUE:
    if p.has_data then
      home.mem := p.val;
    end;
    clear_other(false);
    home_grant();
  case CLEAN_SHARED:
    if p.has_data then
      home.mem := p.val;
    end;
    clear_other(true);
    home_done();
  case CLEAN_INVALID:
    if p.has_data then
      home.mem := p.val;
    end;
    clear_other(false);
    home_done();
  case MAKE_INVALID:
    clear_other(false);
    latest := home.mem;
    home_done();
  else
    error "snoop response for a request that sends no snoop";
  end;
end;

-- The other agent answers a snoop at once
procedure snoop_agent(kind : fsnp_kind_t);
var p : payload_t;
begin
  if agent.state = B_M | agent.state = B_WB then
    p := with_data(agent.val);
  else
    p := no_data();
  end;
  switch agent.state
  case B_M, B_E:
    if kind = SNOOP_SHARED then
      agent.state := B_S;
    else
      agent.state := B_I;
      undefine agent.val;
    end;
  case B_S:
    if kind = SNOOP_UNIQUE then
      agent.state := B_I;
      undefine agent.val;
    end;
  case B_WB:
    agent.state := B_WB_GONE;
    undefine agent.val;
  else
  end;
  home_snoop_done(p);
end;

procedure send_snoop(kind : fsnp_kind_t);
begin
  home.phase := H_SNOOP;
  if home.from_a then
    snoop_agent(kind);
  else
    assert !snp_a.valid "snoop channel overflow";
    snp_a.valid := true;
    snp_a.kind := kind;
  end;
end;

-- Start one request at the home. Requests are served one at a time in
-- any order, which models an unordered mesh.
procedure home_start(from_a : boolean; id : mshr_t; op : fop_t);
begin
  home.from_a := from_a;
  home.op := op;
  if from_a then
    home.id := id;
  end;

  switch op
  case READ_SHARED:
    -- a reader still recorded as owner has dropped a clean copy
    clear_requester();
    if other_is_owner() then
      send_snoop(SNOOP_SHARED);
    else
      home_grant();
    end;
  case READ_UNIQUE:
    clear_requester();
    if other_is_owner() | other_is_sharer() then
      send_snoop(SNOOP_UNIQUE);
    else
      home_grant();
    end;
  case EVICT:
    clear_requester();
    home_done();
  case CLEAN_SHARED:
    if other_is_owner() then
      send_snoop(SNOOP_SHARED);
    else
      home_done();
    end;
  case CLEAN_INVALID, MAKE_INVALID:
    clear_requester();
    if other_is_owner() | other_is_sharer() then
      send_snoop(SNOOP_UNIQUE);
    else
      if op = MAKE_INVALID then
        latest := home.mem;
      end;
      home_done();
    end;
  else
    error "data request started without data";
  end;
end;

procedure home_write(from_a : boolean; id : mshr_t; op : fop_t; val : value_t);
begin
  home.from_a := from_a;
  home.op := op;
  if from_a then
    home.id := id;
  end;
  if req_is_owner() | !HOME_OWNER_CHECK then
    home.mem := val;
  end;
  if op = WRITE_BACK then
    clear_requester();
  end;
  home_done();
end;

-- Guards of the protocol steps, shared with the progress check

function can_take_fetch(c : core_t) : boolean;
begin
  return fetch_req[c] & !line_busy() & (dir.state != T_I | mshr_available());
end;

function can_take_prefetch(c : core_t) : boolean;
begin
  return pref_req[c] & !line_busy();
end;

function can_take_data(c : core_t) : boolean;
begin
  return data_req[c].valid & !line_busy()
         & (mshr_available()
            | data_req[c].op = CORE_WRITE_BACK
            | (data_req[c].op = CORE_READ_SHARED & dir.state != T_I)
            | ((data_req[c].op = CORE_READ_UNIQUE | data_req[c].op = CORE_UPGRADE)
               & (dir.state = T_E | dir.state = T_M)));
end;

function can_complete_tracker() : boolean;
begin
  return trk.busy & !trk.held & !acks_pending(trk);
end;

-- An external snoop waits for the coherence tracker, which depends only on
-- core answers, and never for an MSHR. It is answered from the present state.
function can_take_snoop() : boolean;
begin
  return snp_a.valid & !etrk.busy & !trk.busy;
end;

function can_complete_snoop() : boolean;
begin
  return etrk.busy & !acks_pending(etrk);
end;

function can_send_writeback(m : mshr_t) : boolean;
begin
  return mshr[m].kind != MK_FREE & mshr[m].phase = MP_WB_SEND & !req_a[m].valid;
end;

function can_send_cmo(m : mshr_t) : boolean;
begin
  return mshr[m].kind != MK_FREE & mshr[m].phase = MP_CMO_SEND & !req_a[m].valid;
end;

function progress_possible() : boolean;
begin
  return (exists c : core_t do
            fetch_lane[c].count > 0 | pref_lane[c].count > 0
            | data_lane[c].count > 0 | iqueue[c].count > 0
            | notice[c] | notice_carried[c] | notice_late[c]
            | can_take_fetch(c) | can_take_prefetch(c) | can_take_data(c)
          end)
         | can_complete_tracker() | can_take_snoop() | can_complete_snoop()
         | (exists m : mshr_t do
              rsp_a[m].valid | can_send_writeback(m) | can_send_cmo(m)
              | (home.phase = H_IDLE & req_a[m].valid)
            end)
         | (home.phase = H_IDLE & req_b.valid);
end;

function quiet() : boolean;
begin
  return (forall c : core_t do
            core[c].dreq = CORE_NONE & core[c].fetch = F_IDLE
            & core[c].svb != SVB_PEND & core[c].svb != SVB_CLAIMED
            & core[c].svb != SVB_KILLED
            & !fetch_req[c] & !pref_req[c] & !data_req[c].valid
            & fetch_lane[c].count = 0 & pref_lane[c].count = 0
            & data_lane[c].count = 0 & iqueue[c].count = 0
            & !notice[c] & !notice_carried[c] & !notice_late[c]
          end)
         & !trk.busy & !etrk.busy & !wb.valid
         & (forall m : mshr_t do
              mshr[m].kind = MK_FREE & !req_a[m].valid & !rsp_a[m].valid
            end)
         & home.phase = H_IDLE & agent.req = BR_NONE
         & !snp_a.valid & !req_b.valid;
end;

-- Start state

ruleset v : value_t do
startstate "reset"
begin
  for c : core_t do
    undefine core[c];
    core[c].l1d := D_I;
    core[c].dreq := CORE_NONE;
    core[c].l1i := false;
    core[c].fetch := F_IDLE;
    core[c].svb := SVB_INV;
    fetch_req[c] := false;
    pref_req[c] := false;
    notice[c] := false;
    notice_carried[c] := false;
    notice_late[c] := false;
    undefine data_req[c];
    data_req[c].valid := false;
    clear_lane(fetch_lane[c]);
    clear_lane(pref_lane[c]);
    clear_lane(data_lane[c]);
    clear_lane(iqueue[c]);
  end;

  undefine dir;
  clear_tag();
  free_tracker(trk);
  free_tracker(etrk);
  for m : mshr_t do
    free_mshr(m);
    undefine req_a[m];
    req_a[m].valid := false;
    undefine rsp_a[m];
    rsp_a[m].valid := false;
  end;
  free_wb();

  undefine snp_a;
  snp_a.valid := false;
  undefine req_b;
  req_b.valid := false;

  undefine home;
  home.mem := v;
  home.owner := OWN_NONE;
  home.sh_a := false;
  home.sh_b := false;
  home.phase := H_IDLE;

  undefine agent;
  agent.state := B_I;
  agent.req := BR_NONE;

  latest := v;
end;
end;

-- Cores and their ports

ruleset c : core_t do

  rule "core load miss"
    SCOPE != SCOPE_NOTICE
    & core[c].l1d = D_I & data_side_idle(c) & inst_side_idle(c)
  ==>
  begin
    core[c].dreq := CORE_READ_SHARED;
    data_req[c].valid := true;
    data_req[c].op := CORE_READ_SHARED;
  end;

  rule "core store miss"
    (core[c].l1d = D_I | (core[c].l1d = D_S & SCOPE != SCOPE_NOTICE))
    & data_side_idle(c) & inst_side_idle(c)
  ==>
  begin
    core[c].dreq := (core[c].l1d = D_S ? CORE_UPGRADE : CORE_READ_UNIQUE);
    data_req[c].valid := true;
    data_req[c].op := core[c].dreq;
  end;

  -- A core stores once when it gains M, and once more on a silent
  -- upgrade from E
  rule "core store to exclusive line"
    core[c].l1d = D_E
  ==>
  begin
    core[c].l1d := D_M;
    core[c].dval := next_value(core[c].dval);
    latest := core[c].dval;
  end;

  rule "core drops clean line"
    SCOPE = SCOPE_DATA
    & (core[c].l1d = D_S | core[c].l1d = D_E) & core[c].dreq = CORE_NONE
  ==>
  begin
    core[c].l1d := D_I;
    undefine core[c].dval;
  end;

  rule "core writes back dirty line"
    SCOPE != SCOPE_NOTICE
    & core[c].l1d = D_M & data_side_idle(c) & inst_side_idle(c)
  ==>
  begin
    core[c].l1d := D_WB;
    core[c].dreq := CORE_WRITE_BACK;
    data_req[c].valid := true;
    data_req[c].op := CORE_WRITE_BACK;
    data_req[c].val := core[c].dval;
  end;

  ruleset op : dreq_t do
    rule "core cache block operation"
      (op = CORE_CLEAN | op = CORE_FLUSH | op = CORE_INVAL)
      & SCOPE = SCOPE_DATA
      & data_side_idle(c) & inst_side_idle(c)
    ==>
    begin
      core[c].dreq := op;
      data_req[c].valid := true;
      data_req[c].op := op;
    end;
  end;

  -- Look the fetch up in the SVB at the port
  rule "core fetch"
    SCOPE != SCOPE_DATA & !core[c].l1i & core[c].fetch = F_IDLE & data_side_idle(c)
  ==>
  begin
    switch core[c].svb
    case SVB_VALID:
      assert core[c].sval = latest "streamed block consumed stale";
      push(iqueue[c], data_msg(FETCH_DATA, core[c].sval));
      core[c].svb := SVB_INV;
      undefine core[c].sval;
      core[c].fetch := F_WAIT;
      if notices_modelled() & !SVB_BIT_KEPT then
        dir.spres[c] := false;
      end;
    case SVB_PEND:
      core[c].svb := SVB_CLAIMED;
      core[c].fetch := F_CLAIM;
      -- Apply the promotion at once. It drops a waiting notice of the line.
      notice[c] := false;
    else
      send_fetch(c);
    end;
  end;

  -- Give the line up as the victim of a fetch of another line
  ruleset route : route_t do
    rule "L1-I gives up the line"
      notices_modelled() & core[c].l1i & route_modelled(route)
    ==>
    begin
      core[c].l1i := false;
      undefine core[c].ival;
      switch route
      case NOTICE_QUEUED:
        notice[c] := true;
      case NOTICE_WITH_FETCH:
        notice_carried[c] := true;
      case NOTICE_WITH_PROMOTION:
        notice_late[c] := true;
      case NOTICE_WITH_RETRY:
        notice[c] := true;
        notice_late[c] := true;
      else
      end;
    end;
  end;

  rule "stream prefetch"
    SCOPE != SCOPE_DATA & core[c].svb = SVB_INV & data_side_idle(c)
  ==>
  begin
    assert !pref_req[c] "second prefetch request";
    core[c].svb := SVB_PEND;
    pref_req[c] := true;
  end;

  rule "port takes fetch lane"
    fetch_lane[c].count > 0
  ==>
  begin
    alias m : fetch_lane[c].slot[0] do
      switch m.kind
      case FETCH_DATA:
        assert core[c].fetch = F_WAIT "fetch data without a fetch";
        assert m.val = latest "fetch returned stale data";
        core[c].l1i := true;
        core[c].ival := m.val;
        core[c].fetch := F_IDLE;
      case INVALIDATE_I:
        -- kill the SVB entry as the invalidation passes
        switch core[c].svb
        case SVB_VALID:
          core[c].svb := SVB_INV;
          undefine core[c].sval;
        case SVB_PEND:
          core[c].svb := SVB_KILLED;
        case SVB_CLAIMED:
          core[c].svb := SVB_KILLED;
          assert core[c].fetch = F_CLAIM "claimed entry without its fetch";
          send_fetch(c);
        else
        end;
        if ORDERED_IQUEUE then
          push(iqueue[c], m);
        else
          core[c].l1i := false;
          undefine core[c].ival;
          core_answer(c, true, no_data());
        end;
      else
        error "unexpected message on fetch lane";
      end;
    end;
    pop(fetch_lane[c]);
  end;

  rule "port takes prefetch lane"
    pref_lane[c].count > 0
  ==>
  begin
    alias m : pref_lane[c].slot[0] do
      switch m.kind
      case FILL_DATA:
        switch core[c].svb
        case SVB_PEND:
          core[c].svb := SVB_VALID;
          core[c].sval := m.val;
        case SVB_CLAIMED:
          assert m.val = latest "streamed block consumed stale";
          push(iqueue[c], data_msg(FETCH_DATA, m.val));
          core[c].svb := SVB_INV;
          core[c].fetch := F_WAIT;
        case SVB_KILLED:
          core[c].svb := SVB_INV;
        else
          error "fill data for no pending SVB entry";
        end;
      case FILL_DROP:
        switch core[c].svb
        case SVB_PEND, SVB_KILLED:
          core[c].svb := SVB_INV;
        case SVB_CLAIMED:
          core[c].svb := SVB_INV;
          send_fetch(c);
        else
          error "prefetch drop for no pending SVB entry";
        end;
      case PREFETCH_SKIP:
        switch core[c].svb
        case SVB_PEND, SVB_KILLED:
          core[c].svb := SVB_INV;
        case SVB_CLAIMED:
          assert !m.promoted "claimed fetch sent as demand after its promotion";
          core[c].svb := SVB_INV;
          if SKIP_CLAIMED_DROPS then
            send_fetch(c);
          end;
        else
          error "prefetch skip for no pending SVB entry";
        end;
      else
        error "unexpected message on prefetch lane";
      end;
    end;
    pop(pref_lane[c]);
  end;

  -- Retire a streamed line. Its index update is applied at once or
  -- dropped, as chosen by update.
  ruleset update : boolean do
  rule "core takes instruction queue"
    iqueue[c].count > 0
    & (!update | (notices_modelled() & iqueue[c].slot[0].kind = FETCH_DATA))
  ==>
  begin
    alias m : iqueue[c].slot[0] do
      switch m.kind
      case FETCH_DATA:
        assert core[c].fetch = F_WAIT "fetch data without a fetch";
        assert m.val = latest "fetch returned stale data";
        core[c].l1i := true;
        core[c].ival := m.val;
        core[c].fetch := F_IDLE;
        if update & dir.state != T_I then
          dir.ipres[c] := true;
        end;
      case INVALIDATE_I:
        core[c].l1i := false;
        undefine core[c].ival;
        core_answer(c, true, no_data());
      else
        error "unexpected message in instruction queue";
      end;
    end;
    pop(iqueue[c]);
  end;
  end;

  rule "core takes data lane"
    data_lane[c].count > 0
  ==>
  begin
    alias m : data_lane[c].slot[0] do
      switch m.kind
      case READ_DATA:
        assert core[c].dreq = CORE_READ_SHARED | core[c].dreq = CORE_READ_UNIQUE
             | core[c].dreq = CORE_UPGRADE "read data without a read";
        assert m.val = latest "read returned stale data";
        switch m.grant
        case G_S:
          assert core[c].dreq = CORE_READ_SHARED "shared grant for a store";
          core[c].l1d := D_S;
        case G_E:
          assert core[c].dreq = CORE_READ_SHARED "exclusive grant for a store";
          core[c].l1d := D_E;
        case G_M:
          assert core[c].dreq != CORE_READ_SHARED "modified grant for a load";
          core[c].l1d := D_M;
        end;
        core[c].dval := m.val;
        if core[c].l1d = D_M then
          core[c].dval := next_value(m.val);
          latest := core[c].dval;
        end;
        core[c].dreq := CORE_NONE;
      case UPGRADE_ACK:
        assert core[c].dreq = CORE_UPGRADE & core[c].l1d = D_S "upgrade ack without a shared copy";
        core[c].l1d := D_M;
        core[c].dval := next_value(core[c].dval);
        latest := core[c].dval;
        core[c].dreq := CORE_NONE;
      case WRITEBACK_ACK:
        assert core[c].dreq = CORE_WRITE_BACK "writeback ack without a writeback";
        core[c].l1d := D_I;
        undefine core[c].dval;
        core[c].dreq := CORE_NONE;
      case CMO_ACK:
        assert core[c].dreq = CORE_CLEAN | core[c].dreq = CORE_FLUSH
             | core[c].dreq = CORE_INVAL "CMO ack without a CMO";
        core[c].dreq := CORE_NONE;
      case CORE_SNOOP_SHARED:
        switch core[c].l1d
        case D_M:
          core_answer(c, false, with_data(core[c].dval));
          core[c].l1d := D_S;
        case D_E:
          core_answer(c, false, no_data());
          core[c].l1d := D_S;
        case D_WB:
          core_answer(c, false, with_data(core[c].dval));
          core[c].l1d := D_WB_GONE;
          undefine core[c].dval;
        else
          core_answer(c, false, no_data());
        end;
      case CORE_SNOOP_INVALIDATE:
        switch core[c].l1d
        case D_M, D_WB:
          core_answer(c, false, with_data(core[c].dval));
          core[c].l1d := (core[c].l1d = D_M ? D_I : D_WB_GONE);
          undefine core[c].dval;
        case D_E, D_S:
          core_answer(c, false, no_data());
          core[c].l1d := D_I;
          undefine core[c].dval;
        else
          core_answer(c, false, no_data());
        end;
      else
        error "unexpected message on data lane";
      end;
    end;
    pop(data_lane[c]);
  end;

end;

-- Bank: requests from the cores

ruleset c : core_t do

  rule "bank takes fetch"
    can_take_fetch(c)
  ==>
  var m : mshr_t;
  begin
    fetch_req[c] := false;
    if NOTICE_CANCEL then
      notice[c] := false;
    end;
    if dir.state != T_I then
      if dir.owner then
        start_tracker(trk, OP_FETCH);
        trk.core := c;
        snoop_owner(trk, CORE_SNOOP_SHARED);
      else
        push(fetch_lane[c], data_msg(FETCH_DATA, dir.val));
        dir.ipres[c] := true;
      end;
    else
      m := first_free_mshr();
      mshr[m].kind := MK_READ;
      mshr[m].phase := MP_READ;
      mshr[m].op := OP_FETCH;
      mshr[m].core := c;
      send_request(m, READ_SHARED);
    end;
  end;

  -- Memory fills are disabled, so a prefetch that misses is dropped
  rule "bank takes prefetch"
    can_take_prefetch(c)
  ==>
  var promoted : boolean;
  begin
    pref_req[c] := false;
    promoted := (core[c].svb = SVB_CLAIMED);
    if dir.ipres[c] & !(PROMOTED_NEVER_SKIPPED & promoted) then
      push(pref_lane[c], skip_message(promoted));
    elsif dir.state != T_I & !dir.owner then
      push(pref_lane[c], data_msg(FILL_DATA, dir.val));
      dir.spres[c] := true;
    else
      push(pref_lane[c], msg(FILL_DROP));
    end;
  end;

  -- Tag-only operations, which wait for no MSHR or tracker

  rule "bank applies victim notice"
    notice[c]
  ==>
  begin
    if dir.state != T_I then
      dir.ipres[c] := false;
    end;
    notice[c] := false;
  end;

  rule "bank decides the fetch that carries a victim"
    notice_carried[c]
  ==>
  begin
    notice[c] := true;
    notice_carried[c] := false;
  end;

  -- Queue a victim that a promotion or a retry brings out of fetch order
  rule "bank takes a late victim"
    notice_late[c]
  ==>
  begin
    notice[c] := true;
    notice_late[c] := false;
  end;


  rule "bank takes data request"
    can_take_data(c)
  ==>
  var m : mshr_t;
      op : op_t;
      grant : grant_t;
  begin
    -- a reader still recorded as owner has dropped a clean copy
    if (data_req[c].op = CORE_READ_SHARED | data_req[c].op = CORE_READ_UNIQUE)
       & dir.owner & dir.dsh[c] then
      dir.dsh[c] := false;
      dir.owner := false;
    end;

    switch data_req[c].op
    case CORE_READ_SHARED:
      if dir.state != T_I then
        if dir.owner then
          start_tracker(trk, OP_READ_SHARED);
          trk.core := c;
          snoop_owner(trk, CORE_SNOOP_SHARED);
        else
          grant := ((dir.state = T_E | dir.state = T_M) & alone(c) ? G_E : G_S);
          push(data_lane[c], grant_msg(grant, dir.val));
          dir.dsh[c] := true;
          dir.owner := (grant = G_E);
        end;
      else
        m := first_free_mshr();
        mshr[m].kind := MK_READ;
        mshr[m].phase := MP_READ;
        mshr[m].op := OP_READ_SHARED;
        mshr[m].core := c;
        send_request(m, READ_SHARED);
      end;

    case CORE_READ_UNIQUE, CORE_UPGRADE:
      op := (data_req[c].op = CORE_UPGRADE ? OP_UPGRADE : OP_READ_UNIQUE);
      if dir.state = T_E | dir.state = T_M then
        if others_present(c) then
          start_tracker(trk, op);
          trk.core := c;
          invalidate_others(trk, c);
        else
          grant_unique(c, op);
        end;
      else
        m := first_free_mshr();
        mshr[m].kind := MK_READ;
        mshr[m].phase := MP_READ;
        mshr[m].op := op;
        mshr[m].core := c;
        send_request(m, READ_UNIQUE);
      end;

    case CORE_WRITE_BACK:
      -- a writeback from a core that is no longer the owner is dropped
      if dir.owner & dir.dsh[c] then
        assert dir.state = T_E | dir.state = T_M "owner without an exclusive tag";
        dir.val := data_req[c].val;
        dir.state := T_M;
        dir.dsh[c] := false;
        dir.owner := false;
      end;
      push(data_lane[c], msg(WRITEBACK_ACK));

    case CORE_CLEAN, CORE_FLUSH, CORE_INVAL:
      switch data_req[c].op
      case CORE_CLEAN:
        op := OP_CLEAN;
      case CORE_FLUSH:
        op := OP_FLUSH;
      else
        op := OP_INVAL;
      end;
      m := first_free_mshr();
      mshr[m].kind := MK_CMO;
      mshr[m].op := op;
      mshr[m].core := c;
      if dir.state != T_I | CMO_HOLD = HOLD_TRACKER then
        mshr[m].phase := MP_LOCAL;
        start_tracker(trk, op);
        trk.core := c;
        trk.mshr := m;
        if op = OP_CLEAN then
          if dir.owner then
            snoop_owner(trk, CORE_SNOOP_SHARED);
          end;
        else
          invalidate_all(trk);
        end;
      else
        mshr[m].phase := MP_CMO_SEND;
      end;

    else
      error "unexpected data request";
    end;
    undefine data_req[c];
    data_req[c].valid := false;
  end;

end;

-- Bank: coherence completion

rule "tracker completes"
  can_complete_tracker()
==>
var m : mshr_t;
    c : core_t;
begin
  switch trk.op
  case OP_FETCH:
    c := trk.core;
    take_dirty(trk);
    dir.owner := false;
    push(fetch_lane[c], data_msg(FETCH_DATA, dir.val));
    dir.ipres[c] := true;
    free_tracker(trk);

  case OP_READ_SHARED:
    c := trk.core;
    take_dirty(trk);
    dir.owner := false;
    push(data_lane[c], grant_msg(G_S, dir.val));
    dir.dsh[c] := true;
    free_tracker(trk);

  case OP_READ_UNIQUE, OP_UPGRADE:
    take_dirty(trk);
    grant_unique(trk.core, trk.op);
    free_tracker(trk);

  case OP_EVICT:
    m := trk.mshr;
    take_dirty(trk);
    undefine wb;
    wb.valid := true;
    wb.sent := false;
    wb.has_data := (dir.state = T_M);
    if wb.has_data then
      wb.val := dir.val;
    end;
    clear_tag();
    mshr[m].phase := MP_WB_SEND;
    free_tracker(trk);

  case OP_CLEAN, OP_FLUSH, OP_INVAL:
    m := trk.mshr;
    take_dirty(trk);
    switch trk.op
    case OP_CLEAN:
      dir.owner := false;
      mshr[m].phase := (dir.state = T_M ? MP_WB_SEND : MP_CMO_SEND);
    case OP_FLUSH:
      if dir.state = T_M then
        undefine wb;
        wb.valid := true;
        wb.sent := false;
        wb.has_data := true;
        wb.val := dir.val;
        mshr[m].phase := MP_WB_SEND;
      else
        mshr[m].phase := MP_CMO_SEND;
      end;
      clear_tag();
    else
      -- A cluster that owned the line discards it, so the value falls back
      -- to memory. A shared copy is clean, and its dirty data may still be
      -- on its way to the home in a snoop response.
      if dir.state = T_E | dir.state = T_M then
        latest := home.mem;
      end;
      clear_tag();
      mshr[m].phase := MP_CMO_SEND;
    end;
    if CMO_HOLD = HOLD_TRACKER then
      trk.held := true;
      trk.dirty := false;
      undefine trk.val;
    else
      free_tracker(trk);
    end;

  else
    error "tracker holds an unexpected operation";
  end;
end;

-- Bank: victim eviction for a miss to another line of the set

rule "bank evicts line"
  dir.state != T_I & !line_busy() & mshr_available() & !wb.valid
==>
var m : mshr_t;
begin
  m := first_free_mshr();
  mshr[m].kind := MK_VICTIM;
  mshr[m].phase := MP_LOCAL;
  start_tracker(trk, OP_EVICT);
  trk.mshr := m;
  invalidate_all(trk);
end;

-- Bank: fabric side

-- The snoop response reaches the home at once
procedure answer_home(p : payload_t);
begin
  assert home.phase = H_SNOOP & !home.from_a "snoop response the home does not expect";
  home_snoop_done(p);
end;

-- Answer with the tag's data when the cluster holds it dirty
procedure answer_home_from_tag();
begin
  if dir.state = T_M then
    answer_home(with_data(dir.val));
  else
    answer_home(no_data());
  end;
end;

rule "external snoop arrives"
  can_take_snoop()
==>
begin
  if dir.state != T_I then
    if snp_a.kind = SNOOP_SHARED then
      if dir.owner then
        start_tracker(etrk, OP_SNOOP_SHARED);
        snoop_owner(etrk, CORE_SNOOP_SHARED);
      else
        answer_home_from_tag();
        dir.state := T_S;
      end;
    else
      if any_copy() then
        start_tracker(etrk, OP_SNOOP_UNIQUE);
        invalidate_all(etrk);
      else
        answer_home_from_tag();
        clear_tag();
      end;
    end;
  elsif wb.valid then
    -- answer from the writeback buffer
    if wb.has_data then
      answer_home(with_data(wb.val));
    else
      answer_home(no_data());
    end;
    -- turn an unsent WriteBack into an Evict
    if snp_a.kind = SNOOP_UNIQUE & !wb.sent & wb.has_data & SNOOP_KILLS_WB then
      wb.has_data := false;
      undefine wb.val;
    end;
  else
    answer_home(no_data());
  end;
  undefine snp_a;
  snp_a.valid := false;
end;

rule "external tracker completes"
  can_complete_snoop()
==>
begin
  take_dirty(etrk);
  answer_home_from_tag();
  if etrk.op = OP_SNOOP_SHARED then
    dir.owner := false;
    dir.state := T_S;
  else
    clear_tag();
  end;
  free_tracker(etrk);
end;

ruleset m : mshr_t do

  rule "fill"
    rsp_a[m].valid & rsp_a[m].kind = COMP_DATA
  ==>
  var c : core_t;
      grant : grant_t;
  begin
    assert mshr[m].kind = MK_READ & mshr[m].phase = MP_READ "read data for no read";
    assert !etrk.busy & !trk.busy "read data while a tracker is active on the line";
    c := mshr[m].core;
    dir.state := (rsp_a[m].grant = G_E ? T_E : T_S);
    dir.val := rsp_a[m].val;
    switch mshr[m].op
    case OP_FETCH:
      push(fetch_lane[c], data_msg(FETCH_DATA, dir.val));
      dir.ipres[c] := true;
    case OP_READ_SHARED:
      grant := (dir.state = T_E & alone(c) ? G_E : G_S);
      push(data_lane[c], grant_msg(grant, dir.val));
      dir.dsh[c] := true;
      dir.owner := (grant = G_E);
    case OP_READ_UNIQUE, OP_UPGRADE:
      assert dir.state = T_E "shared grant for ReadUnique";
      if others_present(c) then
        start_tracker(trk, mshr[m].op);
        trk.core := c;
        invalidate_others(trk, c);
      else
        grant_unique(c, mshr[m].op);
      end;
    else
      error "MSHR read for an unexpected operation";
    end;
    assert home.phase = H_ACK & home.from_a & home.id = m "CompAck the home does not expect";
    home_idle();
    free_mshr(m);
    undefine rsp_a[m];
    rsp_a[m].valid := false;
  end;

  rule "MSHR sends writeback"
    can_send_writeback(m)
  ==>
  begin
    if mshr[m].kind = MK_CMO & mshr[m].op = OP_CLEAN then
      if dir.state = T_M then
        send_request(m, WRITE_CLEAN);
        req_a[m].val := dir.val;
        mshr[m].phase := MP_WB_WAIT;
      else
        -- an external snoop has taken the dirty data already
        mshr[m].phase := MP_CMO_SEND;
      end;
    else
      assert wb.valid "writeback without a buffer entry";
      if wb.has_data then
        send_request(m, WRITE_BACK);
        req_a[m].val := wb.val;
      else
        send_request(m, EVICT);
      end;
      wb.sent := true;
      mshr[m].phase := MP_WB_WAIT;
    end;
  end;

  rule "MSHR sends CMO"
    can_send_cmo(m)
  ==>
  begin
    switch mshr[m].op
    case OP_CLEAN:
      send_request(m, CLEAN_SHARED);
    case OP_FLUSH:
      send_request(m, CLEAN_INVALID);
    else
      send_request(m, MAKE_INVALID);
    end;
    mshr[m].phase := MP_CMO_WAIT;
  end;

  rule "completion"
    rsp_a[m].valid & rsp_a[m].kind = COMP
  ==>
  begin
    switch mshr[m].phase
    case MP_WB_WAIT:
      if mshr[m].kind = MK_CMO & mshr[m].op = OP_CLEAN then
        if dir.state = T_M then
          dir.state := T_E;
        end;
      else
        free_wb();
      end;
      if mshr[m].kind = MK_VICTIM then
        free_mshr(m);
      else
        mshr[m].phase := MP_CMO_SEND;
      end;
    case MP_CMO_WAIT:
      push(data_lane[mshr[m].core], msg(CMO_ACK));
      if trk.held then
        free_tracker(trk);
      end;
      free_mshr(m);
    else
      error "completion for no outstanding request";
    end;
    undefine rsp_a[m];
    rsp_a[m].valid := false;
  end;

end;

-- Home node

ruleset m : mshr_t do
  rule "home takes request from the cluster"
    home.phase = H_IDLE & req_a[m].valid
  ==>
  begin
    if req_a[m].op = WRITE_BACK | req_a[m].op = WRITE_CLEAN then
      home_write(true, m, req_a[m].op, req_a[m].val);
    else
      home_start(true, m, req_a[m].op);
    end;
    undefine req_a[m];
    req_a[m].valid := false;
  end;
end;

rule "home takes request from the other agent"
  home.phase = H_IDLE & req_b.valid
==>
begin
  if req_b.op = WRITE_BACK then
    home_write(false, 0, WRITE_BACK, req_b.val);
  else
    home_start(false, 0, req_b.op);
  end;
  undefine req_b;
  req_b.valid := false;
end;

-- Other cluster

rule "agent reads shared"
  SCOPE = SCOPE_DATA & agent.state = B_I & agent.req = BR_NONE
==>
begin
  agent.req := BR_READ_SHARED;
  undefine req_b;
  req_b.valid := true;
  req_b.op := READ_SHARED;
end;

rule "agent reads unique"
  SCOPE != SCOPE_NOTICE
  & (agent.state = B_I | agent.state = B_S) & agent.req = BR_NONE
==>
begin
  agent.req := BR_READ_UNIQUE;
  undefine req_b;
  req_b.valid := true;
  req_b.op := READ_UNIQUE;
end;

rule "agent stores to exclusive line"
  agent.state = B_E
==>
begin
  agent.state := B_M;
  agent.val := next_value(agent.val);
  latest := agent.val;
end;

rule "agent writes back"
  agent.state = B_M & agent.req = BR_NONE
==>
begin
  agent.state := B_WB;
  agent.req := BR_WRITE_BACK;
  undefine req_b;
  req_b.valid := true;
  req_b.op := WRITE_BACK;
  req_b.val := agent.val;
end;

-- Properties

invariant "one writer in the cluster"
  forall c1 : core_t do forall c2 : core_t do
    (c1 != c2 & d_exclusive(core[c1].l1d)) -> !d_valid(core[c2].l1d)
  end end;

invariant "E and M only with no instruction-side copy"
  forall c : core_t do forall o : core_t do
    d_exclusive(core[c].l1d) -> (!core[o].l1i & core[o].svb != SVB_VALID)
  end end;

invariant "one writer across clusters"
  ((exists c : core_t do d_exclusive(core[c].l1d) end)
     | dir.state = T_E | dir.state = T_M)
    -> !b_valid(agent.state);

invariant "agent ownership excludes the cluster"
  (agent.state = B_E | agent.state = B_M)
    -> (dir.state = T_I
        & forall c : core_t do
            !d_valid(core[c].l1d) & !core[c].l1i & core[c].svb != SVB_VALID
          end);

invariant "every copy is current"
  (forall c : core_t do
     (d_valid(core[c].l1d) -> core[c].dval = latest)
     & (core[c].l1i -> core[c].ival = latest)
     & (core[c].svb = SVB_VALID -> core[c].sval = latest)
   end)
  & (b_valid(agent.state) -> agent.val = latest);

invariant "directory records every copy"
  forall c : core_t do
    (d_valid(core[c].l1d) -> dir.dsh[c])
    & (d_exclusive(core[c].l1d) -> dir.owner)
    & (core[c].svb = SVB_VALID -> dir.spres[c])
  end;

invariant "every L1-I copy is covered"
  forall c : core_t do
    core[c].l1i -> (dir.ipres[c] | dir.spres[c])
  end;

invariant "presence implies a valid tag"
  any_copy() -> dir.state != T_I;

invariant "owner flag names one sharer"
  dir.owner -> exists c : core_t do
                 dir.dsh[c] & forall o : core_t do o = c | !dir.dsh[o] end
               end;

invariant "tag data is current without an owner"
  (dir.state != T_I & !dir.owner) -> dir.val = latest;

invariant "outstanding work can progress"
  quiet() | progress_possible();

-- Cases that a clean run must reach, each in its own scope

cover "WriteBack from a former owner"
  SCOPE != SCOPE_DATA
  | exists c : core_t do
      core[c].l1d = D_WB_GONE & data_req[c].valid
    end;

cover "Upgrade from a former sharer"
  SCOPE != SCOPE_DATA
  | exists c : core_t do
      core[c].dreq = CORE_UPGRADE & core[c].l1d = D_I & data_req[c].valid
    end;

cover "request waits for a victim writeback"
  SCOPE != SCOPE_DATA
  | ((exists c : core_t do data_req[c].valid end)
     & exists m : mshr_t do
         mshr[m].kind = MK_VICTIM & mshr[m].phase = MP_WB_WAIT
       end);

cover "SnoopUnique meets an unsent WriteBack"
  SCOPE != SCOPE_DATA
  | (snp_a.valid & snp_a.kind = SNOOP_UNIQUE & dir.state = T_I
     & wb.valid & wb.has_data & !wb.sent);

cover "WriteBack from a cluster that is no longer owner"
  SCOPE != SCOPE_DATA
  | exists m : mshr_t do
      req_a[m].valid & req_a[m].op = WRITE_BACK & home.owner != OWN_A
    end;

cover "external snoop during a fabric CMO"
  SCOPE != SCOPE_DATA
  | (snp_a.valid
     & exists m : mshr_t do
         mshr[m].kind = MK_CMO & mshr[m].phase = MP_CMO_WAIT
       end);

cover "external snoop meets an outstanding read"
  SCOPE = SCOPE_NOTICE
  | (snp_a.valid & exists m : mshr_t do mshr[m].kind = MK_READ end);

cover "WriteClean"
  SCOPE != SCOPE_DATA
  | exists m : mshr_t do req_a[m].valid & req_a[m].op = WRITE_CLEAN end;

cover "CleanShared"
  SCOPE != SCOPE_DATA
  | exists m : mshr_t do req_a[m].valid & req_a[m].op = CLEAN_SHARED end;

cover "CleanInvalid"
  SCOPE != SCOPE_DATA
  | exists m : mshr_t do req_a[m].valid & req_a[m].op = CLEAN_INVALID end;

cover "MakeInvalid"
  SCOPE != SCOPE_DATA
  | exists m : mshr_t do req_a[m].valid & req_a[m].op = MAKE_INVALID end;

cover "fetch claims a pending SVB entry"
  SCOPE != SCOPE_INST
  | exists c : core_t do core[c].svb = SVB_CLAIMED end;

cover "claimed SVB entry killed"
  SCOPE != SCOPE_INST
  | exists c : core_t do core[c].svb = SVB_KILLED & fetch_req[c] end;

cover "late fill for a killed SVB entry"
  SCOPE != SCOPE_INST
  | exists c : core_t do
      core[c].svb = SVB_KILLED & pref_lane[c].count > 0
      & pref_lane[c].slot[0].kind = FILL_DATA
    end;

cover "SVB-hit data queued ahead of InvalidateI"
  SCOPE != SCOPE_INST
  | exists c : core_t do
      iqueue[c].count = 2 & iqueue[c].slot[0].kind = FETCH_DATA
      & iqueue[c].slot[1].kind = INVALIDATE_I
    end;

cover "store invalidates a valid SVB copy"
  SCOPE != SCOPE_INST
  | exists c : core_t do
      trk.busy & (trk.op = OP_READ_UNIQUE | trk.op = OP_UPGRADE)
      & trk.ack_i[c] & core[c].svb = SVB_VALID
    end;

cover "store meets an in-flight prefetch"
  SCOPE != SCOPE_INST
  | exists c : core_t do
      trk.busy & (trk.op = OP_READ_UNIQUE | trk.op = OP_UPGRADE)
      & trk.ack_i[c] & core[c].svb = SVB_PEND
    end;

cover "external snoop invalidates an SVB copy"
  SCOPE != SCOPE_INST
  | exists c : core_t do
      etrk.busy & etrk.ack_i[c]
      & (core[c].svb = SVB_VALID | core[c].svb = SVB_PEND)
    end;

cover "eviction back-invalidates an SVB copy"
  SCOPE != SCOPE_INST
  | exists c : core_t do
      trk.busy & trk.op = OP_EVICT & trk.ack_i[c] & core[c].svb = SVB_VALID
    end;

cover "notice meets a fetch of its line"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do notice[c] & fetch_req[c] end;

cover "notice waits for a claim of its line"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do
      notice[c] & core[c].svb = SVB_PEND & pref_req[c]
      & core[c].fetch = F_IDLE & data_side_idle(c)
    end;

cover "notice meets an InvalidateI"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do notice[c] & trk.busy & trk.ack_i[c] end;

cover "notice meets an eviction"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do notice[c] & trk.busy & trk.op = OP_EVICT end;

cover "InvalidateI to a core without the line"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do
      fetch_lane[c].count > 0 & fetch_lane[c].slot[0].kind = INVALIDATE_I
      & !core[c].l1i & core[c].fetch = F_IDLE & core[c].svb = SVB_INV
      & iqueue[c].count = 0
    end;

cover "prefetch skipped"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do
      pref_lane[c].count > 0 & pref_lane[c].slot[0].kind = PREFETCH_SKIP
      & core[c].svb = SVB_PEND
    end;

cover "skip finds its entry claimed"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do
      pref_lane[c].count > 0 & pref_lane[c].slot[0].kind = PREFETCH_SKIP
      & core[c].svb = SVB_CLAIMED
    end;

cover "skip finds its entry killed"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do
      pref_lane[c].count > 0 & pref_lane[c].slot[0].kind = PREFETCH_SKIP
      & core[c].svb = SVB_KILLED
    end;

cover "promoted prefetch fills its claimed entry"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do
      pref_lane[c].count > 0 & pref_lane[c].slot[0].kind = FILL_DATA
      & core[c].svb = SVB_CLAIMED
    end;

cover "stale L1-I bit skips a prefetch"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do
      pref_req[c] & dir.ipres[c] & !core[c].l1i & !notice[c]
      & core[c].fetch = F_IDLE
    end;

cover "L1-I copy covered by its SVB bit alone"
  SCOPE != SCOPE_NOTICE
  | exists c : core_t do core[c].l1i & !dir.ipres[c] & dir.spres[c] end;
