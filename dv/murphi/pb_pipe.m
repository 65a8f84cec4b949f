-- Phobos-L2 tag pipeline model

const
  NUM_CORES : 2;
  NUM_MSHRS : 2;
  NUM_VALUES : 2;
  LANE_DEPTH : 2;

  -- The T2 match also covers entries allocated by the operation one stage
  -- ahead. run.sh clears this in a copy to show the hazard it closes.
  MATCH_AHEAD : true;

type
  core_t : scalarset(NUM_CORES);
  value_t : scalarset(NUM_VALUES);
  mshr_t : 0 .. NUM_MSHRS - 1;
  count_t : 0 .. LANE_DEPTH;

  l1d_t : enum { D_I, D_S, D_E, D_M, D_WB, D_WB_GONE };
  svb_t : enum { SVB_INV, SVB_PEND, SVB_VALID, SVB_KILLED };
  dreq_t : enum { CORE_NONE, CORE_READ_SHARED, CORE_READ_UNIQUE, CORE_WRITE_BACK };
  grant_t : enum { G_S, G_E, G_M };
  tag_t : enum { T_I, T_E, T_M };

  row_t : record
    state : tag_t;
    val : value_t;
    dsh : array [core_t] of boolean;
    owner : boolean;
    ipres : array [core_t] of boolean;
    spres : array [core_t] of boolean;
  end;

  msg_kind_t : enum {
    FETCH_DATA, INVALIDATE_I,
    FILL_DATA, FILL_DROP,
    READ_DATA, WRITEBACK_ACK, CORE_SNOOP_SHARED, CORE_SNOOP_INVALIDATE
  };
  payload_t : record
    has_data : boolean;
    val : value_t;
  end;
  msg_t : record
    kind : msg_kind_t;
    grant : grant_t;
    val : value_t;
  end;
  lane_t : record
    count : count_t;
    slot : array [0 .. LANE_DEPTH - 1] of msg_t;
  end;

  -- Input queue slot of one core and class: empty, waiting, or in the pipeline
  slot_t : enum { Q_EMPTY, Q_READY, Q_ISSUED };
  class_t : enum { CL_FETCH, CL_DATA, CL_PREFETCH };

  core_r : record
    l1d : l1d_t;
    dval : value_t;
    dreq : dreq_t;
    l1i : boolean;
    ival : value_t;
    fetch_wait : boolean;
    svb : svb_t;
    sval : value_t;
  end;

  op_kind_t : enum { OP_FETCH, OP_DATA, OP_PREFETCH, OP_FILL,
                     OP_COMPLETE, OP_SNOOP, OP_SNOOP_COMPLETE };
  op_r : record
    valid : boolean;
    kind : op_kind_t;
    core : core_t;
    mshr : mshr_t;
    match : boolean;
  end;
  write_op_r : record
    valid : boolean;
    kind : op_kind_t;
    mshr : mshr_t;
    allocated : boolean;
    tracker : boolean;
    row : row_t;
  end;

  trk_op_t : enum { TK_FETCH, TK_READ_SHARED, TK_READ_UNIQUE, TK_SNOOP };
  tracker_r : record
    busy : boolean;
    issued : boolean;
    op : trk_op_t;
    core : core_t;
    ack_d : array [core_t] of boolean;
    ack_i : array [core_t] of boolean;
    dirty : boolean;
    val : value_t;
  end;

  mshr_kind_t : enum { MK_FREE, MK_READ };
  mshr_r : record
    kind : mshr_kind_t;
    op : op_kind_t;
    unique : boolean;
    core : core_t;
    data_in : boolean;
    issued : boolean;
    val : value_t;
  end;

  frsp_r : record
    valid : boolean;
    val : value_t;
  end;
  owner_t : enum { OWN_NONE, OWN_A, OWN_B };
  home_phase_t : enum { H_IDLE, H_SNOOP, H_ACK };
  agent_state_t : enum { B_I, B_M };
  agent_req_t : enum { BR_NONE, BR_READ_UNIQUE };
  home_r : record
    mem : value_t;
    owner : owner_t;
    phase : home_phase_t;
    from_a : boolean;
    id : mshr_t;
  end;
  agent_r : record
    state : agent_state_t;
    val : value_t;
    req : agent_req_t;
  end;
  breq_r : record
    valid : boolean;
  end;

var
  core : array [core_t] of core_r;
  fetch_q : array [core_t] of slot_t;
  data_q : array [core_t] of slot_t;
  data_op : array [core_t] of dreq_t;
  data_val : array [core_t] of value_t;
  pref_q : array [core_t] of slot_t;
  fetch_lane : array [core_t] of lane_t;
  pref_lane : array [core_t] of lane_t;
  data_lane : array [core_t] of lane_t;

  ram : row_t;
  stage_t1 : op_r;
  stage_t2 : op_r;
  stage_t3 : write_op_r;
  trk : tracker_r;
  etrk : tracker_r;
  mshr : array [mshr_t] of mshr_r;

  req_a : array [mshr_t] of boolean;
  rsp_a : array [mshr_t] of frsp_r;
  snp_a : boolean;
  snp_issued : boolean;
  req_b : breq_r;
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

function acks_pending(t : tracker_r) : boolean;
begin
  return exists o : core_t do t.ack_d[o] | t.ack_i[o] end;
end;

function mshr_active() : boolean;
begin
  return exists m : mshr_t do mshr[m].kind != MK_FREE end;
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

-- Hazard match of a core request against the MSHRs and both trackers
function core_match() : boolean;
begin
  return mshr_active() | trk.busy | etrk.busy;
end;

-- An external snoop waits for the coherence tracker only, never for an MSHR
function snoop_match() : boolean;
begin
  return trk.busy;
end;

-- The row an operation in T2 works on: the pending row of the operation in
-- T3 if there is one, otherwise the RAM row. This forwarding is the only
-- bypass of the pipeline.
function current_row() : row_t;
begin
  if stage_t3.valid then
    return stage_t3.row;
  else
    return ram;
  end;
end;

function alone(r : row_t; c : core_t) : boolean;
begin
  return forall o : core_t do
           !r.ipres[o] & !r.spres[o] & (o = c | !r.dsh[o])
         end;
end;

function others_present(r : row_t; c : core_t) : boolean;
begin
  return exists o : core_t do
           (o != c & r.dsh[o]) | r.ipres[o] | r.spres[o]
         end;
end;

function any_copy(r : row_t) : boolean;
begin
  return exists o : core_t do r.dsh[o] | r.ipres[o] | r.spres[o] end;
end;

function pipeline_empty() : boolean;
begin
  return !stage_t1.valid & !stage_t2.valid & !stage_t3.valid;
end;

function can_issue_core(c : core_t) : boolean;
begin
  return !core_match()
         & (fetch_q[c] = Q_READY | data_q[c] = Q_READY | pref_q[c] = Q_READY);
end;

-- A core has one request outstanding at a time in this model
function core_idle(c : core_t) : boolean;
begin
  return core[c].dreq = CORE_NONE & !core[c].fetch_wait
         & core[c].svb != SVB_PEND & core[c].svb != SVB_KILLED;
end;

-- Rows and entries

procedure clear_row(var r : row_t);
begin
  r.state := T_I;
  undefine r.val;
  r.owner := false;
  for o : core_t do
    r.dsh[o] := false;
    r.ipres[o] := false;
    r.spres[o] := false;
  end;
end;

procedure free_tracker(var t : tracker_r);
begin
  undefine t;
  t.busy := false;
end;

procedure start_tracker(var t : tracker_r; op : trk_op_t);
begin
  undefine t;
  t.busy := true;
  t.issued := false;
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

procedure snoop_owner(var t : tracker_r; r : row_t);
begin
  for o : core_t do
    if r.dsh[o] then
      push(data_lane[o], msg(CORE_SNOOP_SHARED));
      t.ack_d[o] := true;
    end;
  end;
end;

procedure invalidate_all(var t : tracker_r; r : row_t);
begin
  for o : core_t do
    if r.dsh[o] then
      push(data_lane[o], msg(CORE_SNOOP_INVALIDATE));
      t.ack_d[o] := true;
    end;
    if r.ipres[o] | r.spres[o] then
      push(fetch_lane[o], msg(INVALIDATE_I));
      t.ack_i[o] := true;
    end;
  end;
end;

-- Every write invalidates the requester's own instruction side as well
procedure invalidate_others(var t : tracker_r; r : row_t; c : core_t);
begin
  for o : core_t do
    if r.dsh[o] & o != c then
      push(data_lane[o], msg(CORE_SNOOP_INVALIDATE));
      t.ack_d[o] := true;
    end;
    if r.ipres[o] | r.spres[o] then
      push(fetch_lane[o], msg(INVALIDATE_I));
      t.ack_i[o] := true;
    end;
  end;
end;

procedure take_dirty(var r : row_t; t : tracker_r);
begin
  if t.dirty then
    assert r.state = T_E | r.state = T_M "dirty data for a line the cluster does not own";
    r.val := t.val;
    r.state := T_M;
  end;
end;

procedure grant_unique(var r : row_t; c : core_t);
begin
  push(data_lane[c], grant_msg(G_M, r.val));
  for o : core_t do
    r.dsh[o] := (o = c);
    r.ipres[o] := false;
    r.spres[o] := false;
  end;
  r.owner := true;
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

-- A core answer reaches the tracker waiting for it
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

-- Home node. The other agent takes its data and answers its snoops at once.

procedure home_idle();
begin
  undefine home.from_a;
  undefine home.id;
  home.phase := H_IDLE;
end;

procedure home_grant();
begin
  if home.from_a then
    assert !rsp_a[home.id].valid "response channel overflow";
    rsp_a[home.id].valid := true;
    rsp_a[home.id].val := home.mem;
    home.owner := OWN_A;
    home.phase := H_ACK;
  else
    assert agent.req = BR_READ_UNIQUE "read data without a read";
    assert home.mem = latest "agent read stale data";
    agent.state := B_M;
    agent.val := next_value(home.mem);
    latest := agent.val;
    agent.req := BR_NONE;
    home.owner := OWN_B;
    home_idle();
  end;
end;

procedure answer_home(p : payload_t);
begin
  assert home.phase = H_SNOOP & !home.from_a "snoop response the home does not expect";
  if p.has_data then
    home.mem := p.val;
  end;
  home.owner := OWN_NONE;
  home_grant();
end;

procedure answer_home_from_row(r : row_t);
begin
  if r.state = T_M then
    answer_home(with_data(r.val));
  else
    answer_home(no_data());
  end;
end;

procedure allocate_mshr(c : core_t; op : op_kind_t; unique : boolean);
var m : mshr_t;
begin
  m := first_free_mshr();
  mshr[m].kind := MK_READ;
  mshr[m].op := op;
  mshr[m].unique := unique;
  mshr[m].core := c;
  mshr[m].data_in := false;
  mshr[m].issued := false;
  req_a[m] := true;
end;

-- Decision stage

-- Decide the operation in T2. w receives the row that it writes in T3 and
-- whether it allocated an MSHR or tracker.
procedure decide(var w : write_op_r);
var r : row_t;
    c : core_t;
    m : mshr_t;
    hit : boolean;
    grant : grant_t;
begin
  r := current_row();
  undefine w;
  w.valid := true;
  w.kind := stage_t2.kind;
  w.allocated := false;
  w.tracker := false;

  -- Merge the registered match with allocations made one stage ahead
  if stage_t2.kind = OP_FETCH | stage_t2.kind = OP_DATA | stage_t2.kind = OP_PREFETCH then
    hit := stage_t2.match;
    if MATCH_AHEAD & stage_t3.valid & stage_t3.allocated then
      hit := true;
    end;
  end;

  switch stage_t2.kind
  case OP_FETCH:
    c := stage_t2.core;
    if hit then
      fetch_q[c] := Q_READY;
    elsif r.state = T_I then
      if mshr_available() then
        allocate_mshr(c, OP_FETCH, false);
        w.allocated := true;
        fetch_q[c] := Q_EMPTY;
      else
        fetch_q[c] := Q_READY;
      end;
    elsif r.owner then
      start_tracker(trk, TK_FETCH);
      trk.core := c;
      snoop_owner(trk, r);
      w.allocated := true;
      w.tracker := true;
      fetch_q[c] := Q_EMPTY;
    else
      push(fetch_lane[c], data_msg(FETCH_DATA, r.val));
      r.ipres[c] := true;
      fetch_q[c] := Q_EMPTY;
    end;

  case OP_PREFETCH:
    c := stage_t2.core;
    if hit then
      pref_q[c] := Q_READY;
    else
      if r.state != T_I & !r.owner then
        push(pref_lane[c], data_msg(FILL_DATA, r.val));
        r.spres[c] := true;
      else
        push(pref_lane[c], msg(FILL_DROP));
      end;
      pref_q[c] := Q_EMPTY;
    end;

  case OP_DATA:
    c := stage_t2.core;
    if hit then
      data_q[c] := Q_READY;
    else
      -- a reader still recorded as owner has dropped a clean copy
      if data_op[c] != CORE_WRITE_BACK & r.owner & r.dsh[c] then
        r.dsh[c] := false;
        r.owner := false;
      end;
      data_q[c] := Q_EMPTY;
      switch data_op[c]
      case CORE_READ_SHARED:
        if r.state = T_I then
          if mshr_available() then
            allocate_mshr(c, OP_DATA, false);
            w.allocated := true;
          else
            data_q[c] := Q_READY;
          end;
        elsif r.owner then
          start_tracker(trk, TK_READ_SHARED);
          trk.core := c;
          snoop_owner(trk, r);
          w.allocated := true;
          w.tracker := true;
        else
          grant := (alone(r, c) ? G_E : G_S);
          push(data_lane[c], grant_msg(grant, r.val));
          r.dsh[c] := true;
          r.owner := (grant = G_E);
        end;
      case CORE_READ_UNIQUE:
        if r.state = T_I then
          if mshr_available() then
            allocate_mshr(c, OP_DATA, true);
            w.allocated := true;
          else
            data_q[c] := Q_READY;
          end;
        elsif others_present(r, c) then
          start_tracker(trk, TK_READ_UNIQUE);
          trk.core := c;
          invalidate_others(trk, r, c);
          w.allocated := true;
          w.tracker := true;
        else
          grant_unique(r, c);
        end;
      case CORE_WRITE_BACK:
        -- a writeback from a core that is no longer the owner is dropped
        if r.owner & r.dsh[c] then
          r.val := data_val[c];
          r.state := T_M;
          r.dsh[c] := false;
          r.owner := false;
        end;
        push(data_lane[c], msg(WRITEBACK_ACK));
        undefine data_val[c];
      end;
      if data_q[c] = Q_EMPTY then
        undefine data_op[c];
      end;
    end;

  case OP_FILL:
    m := stage_t2.mshr;
    w.mshr := m;
    c := mshr[m].core;
    assert r.state = T_I "fill of a line already present";
    assert !any_copy(r) "fill finds copies of the line";
    r.state := T_E;
    r.val := mshr[m].val;
    switch mshr[m].op
    case OP_FETCH:
      push(fetch_lane[c], data_msg(FETCH_DATA, r.val));
      r.ipres[c] := true;
    case OP_DATA:
      if mshr[m].unique then
        grant_unique(r, c);
      else
        push(data_lane[c], grant_msg(G_E, r.val));
        r.dsh[c] := true;
        r.owner := true;
      end;
      undefine data_op[c];
    else
      error "MSHR holds an unexpected operation";
    end;

  case OP_COMPLETE:
    c := trk.core;
    take_dirty(r, trk);
    switch trk.op
    case TK_FETCH:
      r.owner := false;
      push(fetch_lane[c], data_msg(FETCH_DATA, r.val));
      r.ipres[c] := true;
    case TK_READ_SHARED:
      r.owner := false;
      push(data_lane[c], grant_msg(G_S, r.val));
      r.dsh[c] := true;
      undefine data_op[c];
    case TK_READ_UNIQUE:
      grant_unique(r, c);
      undefine data_op[c];
    else
      error "tracker holds an unexpected operation";
    end;

  case OP_SNOOP:
    -- an external snoop never waits for an MSHR, only for the tracker
    hit := stage_t2.match;
    if MATCH_AHEAD & stage_t3.valid & stage_t3.tracker then
      hit := true;
    end;
    if hit then
      snp_issued := false;
    else
      snp_a := false;
      snp_issued := false;
      if r.state != T_I & any_copy(r) then
        start_tracker(etrk, TK_SNOOP);
        invalidate_all(etrk, r);
        w.allocated := true;
      else
        answer_home_from_row(r);
        clear_row(r);
      end;
    end;

  case OP_SNOOP_COMPLETE:
    take_dirty(r, etrk);
    answer_home_from_row(r);
    clear_row(r);
  end;

  w.row := r;
end;

-- Advance the pipeline by one cycle and put the operation chosen in A into
-- T1.
procedure clock(op : op_r);
var next_w : write_op_r;
    match_r : boolean;
begin
  -- Compare the operation in T1 against the entries as they stand at the
  -- start of this cycle
  undefine match_r;
  if stage_t1.valid then
    switch stage_t1.kind
    case OP_FETCH, OP_DATA, OP_PREFETCH:
      match_r := core_match();
    case OP_SNOOP:
      match_r := snoop_match();
    else
    end;
  end;

  -- Decide
  undefine next_w;
  next_w.valid := false;
  if stage_t2.valid then
    decide(next_w);
  end;

  -- Write the row and release the entry that owned it
  if stage_t3.valid then
    ram := stage_t3.row;
    switch stage_t3.kind
    case OP_FILL:
      -- CompAck once the tag is written
      assert home.phase = H_ACK & home.from_a & home.id = stage_t3.mshr "CompAck the home does not expect";
      home_idle();
      free_mshr(stage_t3.mshr);
    case OP_COMPLETE:
      free_tracker(trk);
    case OP_SNOOP_COMPLETE:
      free_tracker(etrk);
    else
    end;
  end;

  -- Shift
  stage_t3 := next_w;
  stage_t2 := stage_t1;
  if !isundefined(match_r) then
    stage_t2.match := match_r;
  end;
  stage_t1 := op;
end;

function core_op(kind : op_kind_t; c : core_t) : op_r;
var s : op_r;
begin
  undefine s;
  s.valid := true;
  s.kind := kind;
  s.core := c;
  return s;
end;

function internal_op(kind : op_kind_t) : op_r;
var s : op_r;
begin
  undefine s;
  s.valid := true;
  s.kind := kind;
  return s;
end;

function no_op() : op_r;
var s : op_r;
begin
  undefine s;
  s.valid := false;
  return s;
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
    core[c].fetch_wait := false;
    core[c].svb := SVB_INV;
    fetch_q[c] := Q_EMPTY;
    data_q[c] := Q_EMPTY;
    undefine data_op[c];
    undefine data_val[c];
    pref_q[c] := Q_EMPTY;
    clear_lane(fetch_lane[c]);
    clear_lane(pref_lane[c]);
    clear_lane(data_lane[c]);
  end;

  undefine ram;
  clear_row(ram);
  undefine stage_t1;
  stage_t1.valid := false;
  undefine stage_t2;
  stage_t2.valid := false;
  undefine stage_t3;
  stage_t3.valid := false;
  free_tracker(trk);
  free_tracker(etrk);
  for m : mshr_t do
    free_mshr(m);
    req_a[m] := false;
    undefine rsp_a[m];
    rsp_a[m].valid := false;
  end;

  snp_a := false;
  snp_issued := false;
  req_b.valid := false;

  undefine home;
  home.mem := v;
  home.owner := OWN_NONE;
  home.phase := H_IDLE;
  undefine agent;
  agent.state := B_I;
  agent.req := BR_NONE;

  latest := v;
end;
end;

-- Cores

ruleset c : core_t do

  rule "core load miss"
    core_idle(c) & core[c].l1d = D_I
  ==>
  begin
    core[c].dreq := CORE_READ_SHARED;
    data_q[c] := Q_READY;
    data_op[c] := CORE_READ_SHARED;
  end;

  -- A store from S drops the shared copy and asks for the line unique
  rule "core store miss"
    core_idle(c) & (core[c].l1d = D_I | core[c].l1d = D_S)
  ==>
  begin
    core[c].l1d := D_I;
    undefine core[c].dval;
    core[c].dreq := CORE_READ_UNIQUE;
    data_q[c] := Q_READY;
    data_op[c] := CORE_READ_UNIQUE;
  end;

  rule "core store to exclusive line"
    core[c].l1d = D_E
  ==>
  begin
    core[c].l1d := D_M;
    core[c].dval := next_value(core[c].dval);
    latest := core[c].dval;
  end;

  rule "core writes back dirty line"
    core_idle(c) & core[c].l1d = D_M
  ==>
  begin
    core[c].l1d := D_WB;
    core[c].dreq := CORE_WRITE_BACK;
    data_q[c] := Q_READY;
    data_op[c] := CORE_WRITE_BACK;
    data_val[c] := core[c].dval;
  end;

  rule "core fetch"
    core_idle(c) & !core[c].l1i
  ==>
  begin
    if core[c].svb = SVB_VALID then
      assert core[c].sval = latest "streamed block consumed stale";
      core[c].l1i := true;
      core[c].ival := core[c].sval;
      core[c].svb := SVB_INV;
      undefine core[c].sval;
    else
      core[c].fetch_wait := true;
      fetch_q[c] := Q_READY;
    end;
  end;

  rule "stream prefetch"
    core_idle(c) & core[c].svb = SVB_INV
  ==>
  begin
    core[c].svb := SVB_PEND;
    pref_q[c] := Q_READY;
  end;

  rule "l1i drops line"
    core[c].l1i
  ==>
  begin
    core[c].l1i := false;
    undefine core[c].ival;
  end;

  rule "port takes fetch lane"
    fetch_lane[c].count > 0
  ==>
  begin
    alias m : fetch_lane[c].slot[0] do
      switch m.kind
      case FETCH_DATA:
        assert core[c].fetch_wait "fetch data without a fetch";
        assert m.val = latest "fetch returned stale data";
        core[c].l1i := true;
        core[c].ival := m.val;
        core[c].fetch_wait := false;
      case INVALIDATE_I:
        switch core[c].svb
        case SVB_VALID:
          core[c].svb := SVB_INV;
          undefine core[c].sval;
        case SVB_PEND:
          core[c].svb := SVB_KILLED;
        else
        end;
        core[c].l1i := false;
        undefine core[c].ival;
        core_answer(c, true, no_data());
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
        case SVB_KILLED:
          core[c].svb := SVB_INV;
        else
          error "fill data for no pending SVB entry";
        end;
      case FILL_DROP:
        if core[c].svb = SVB_PEND | core[c].svb = SVB_KILLED then
          core[c].svb := SVB_INV;
        else
          error "prefetch drop for no pending SVB entry";
        end;
      else
        error "unexpected message on prefetch lane";
      end;
    end;
    pop(pref_lane[c]);
  end;

  rule "core takes data lane"
    data_lane[c].count > 0
  ==>
  begin
    alias m : data_lane[c].slot[0] do
      switch m.kind
      case READ_DATA:
        assert core[c].dreq = CORE_READ_SHARED | core[c].dreq = CORE_READ_UNIQUE "read data without a read";
        assert m.val = latest "read returned stale data";
        core[c].dval := m.val;
        switch m.grant
        case G_S:
          assert core[c].dreq = CORE_READ_SHARED "shared grant for a store";
          core[c].l1d := D_S;
        case G_E:
          assert core[c].dreq = CORE_READ_SHARED "exclusive grant for a store";
          core[c].l1d := D_E;
        case G_M:
          -- store once on gaining M
          assert core[c].dreq = CORE_READ_UNIQUE "modified grant for a load";
          core[c].l1d := D_M;
          core[c].dval := next_value(m.val);
          latest := core[c].dval;
        end;
        core[c].dreq := CORE_NONE;
      case WRITEBACK_ACK:
        assert core[c].dreq = CORE_WRITE_BACK "writeback ack without a writeback";
        core[c].l1d := D_I;
        undefine core[c].dval;
        core[c].dreq := CORE_NONE;
      case CORE_SNOOP_SHARED:
        switch core[c].l1d
        case D_M:
          core_answer(c, false, with_data(core[c].dval));
          core[c].l1d := D_S;
        case D_WB:
          core_answer(c, false, with_data(core[c].dval));
          core[c].l1d := D_WB_GONE;
          undefine core[c].dval;
        case D_E:
          core_answer(c, false, no_data());
          core[c].l1d := D_S;
        else
          core_answer(c, false, no_data());
        end;
      case CORE_SNOOP_INVALIDATE:
        switch core[c].l1d
        case D_M:
          core_answer(c, false, with_data(core[c].dval));
          core[c].l1d := D_I;
          undefine core[c].dval;
        case D_WB:
          core_answer(c, false, with_data(core[c].dval));
          core[c].l1d := D_WB_GONE;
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

-- Tag pipeline: one cycle per rule. Arbitration picks any eligible
-- operation or none, which covers every order that the priority classes,
-- the aging rule and the data slot allow.

ruleset c : core_t do
  ruleset k : class_t do
    rule "cycle issues core request"
      can_issue_core(c)
      & ((k = CL_FETCH & fetch_q[c] = Q_READY)
         | (k = CL_DATA & data_q[c] = Q_READY)
         | (k = CL_PREFETCH & pref_q[c] = Q_READY))
    ==>
    begin
      switch k
      case CL_FETCH:
        fetch_q[c] := Q_ISSUED;
        clock(core_op(OP_FETCH, c));
      case CL_DATA:
        data_q[c] := Q_ISSUED;
        clock(core_op(OP_DATA, c));
      case CL_PREFETCH:
        pref_q[c] := Q_ISSUED;
        clock(core_op(OP_PREFETCH, c));
      end;
    end;
  end;
end;

rule "cycle issues external snoop"
  snp_a & !snp_issued & !snoop_match()
==>
begin
  snp_issued := true;
  clock(internal_op(OP_SNOOP));
end;

ruleset m : mshr_t do
  rule "cycle issues fill"
    mshr[m].kind != MK_FREE & mshr[m].data_in & !mshr[m].issued
  ==>
  var s : op_r;
  begin
    mshr[m].issued := true;
    s := internal_op(OP_FILL);
    s.mshr := m;
    clock(s);
  end;
end;

rule "cycle issues coherence completion"
  trk.busy & !trk.issued & !acks_pending(trk)
==>
begin
  trk.issued := true;
  clock(internal_op(OP_COMPLETE));
end;

rule "cycle issues snoop completion"
  etrk.busy & !etrk.issued & !acks_pending(etrk)
==>
begin
  etrk.issued := true;
  clock(internal_op(OP_SNOOP_COMPLETE));
end;

rule "cycle issues nothing"
  !pipeline_empty()
==>
begin
  clock(no_op());
end;

-- Fabric side of the cluster

ruleset m : mshr_t do
  rule "read data arrives"
    rsp_a[m].valid
  ==>
  begin
    assert mshr[m].kind = MK_READ & !mshr[m].data_in "read data for no read";
    mshr[m].data_in := true;
    mshr[m].val := rsp_a[m].val;
    undefine rsp_a[m];
    rsp_a[m].valid := false;
  end;

  -- The home serves one request at a time, in any order
  rule "home takes read from the cluster"
    home.phase = H_IDLE & req_a[m]
  ==>
  begin
    assert home.owner != OWN_A "cluster reads a line it owns";
    req_a[m] := false;
    home.from_a := true;
    home.id := m;
    if home.owner = OWN_B then
      assert agent.state = B_M "home owner without the line";
      home.mem := agent.val;
      agent.state := B_I;
      undefine agent.val;
      home.owner := OWN_NONE;
    end;
    home_grant();
  end;
end;

rule "home takes request from the other agent"
  home.phase = H_IDLE & req_b.valid
==>
begin
  home.from_a := false;
  if home.owner = OWN_A then
    snp_a := true;
    home.phase := H_SNOOP;
  else
    home_grant();
  end;
  req_b.valid := false;
end;

-- Other cluster, which stores once on gaining the line and keeps it until
-- the cluster reads it again

rule "agent reads unique"
  agent.state = B_I & agent.req = BR_NONE
==>
begin
  agent.req := BR_READ_UNIQUE;
  req_b.valid := true;
end;

-- Properties

function quiet() : boolean;
begin
  return (forall c : core_t do
            core_idle(c) & fetch_q[c] = Q_EMPTY & data_q[c] = Q_EMPTY
            & pref_q[c] = Q_EMPTY
            & fetch_lane[c].count = 0 & pref_lane[c].count = 0
            & data_lane[c].count = 0
          end)
         & pipeline_empty() & !trk.busy & !etrk.busy
         & (forall m : mshr_t do mshr[m].kind = MK_FREE & !req_a[m] & !rsp_a[m].valid end)
         & home.phase = H_IDLE & agent.req = BR_NONE & !snp_a & !req_b.valid;
end;

-- Guards of the protocol steps, taken from the rules
function progress_possible() : boolean;
begin
  return (exists c : core_t do
            fetch_lane[c].count > 0 | pref_lane[c].count > 0
            | data_lane[c].count > 0 | can_issue_core(c)
          end)
         | !pipeline_empty()
         | (snp_a & !snp_issued & !snoop_match())
         | (trk.busy & !trk.issued & !acks_pending(trk))
         | (etrk.busy & !etrk.issued & !acks_pending(etrk))
         | (exists m : mshr_t do
              rsp_a[m].valid
              | (mshr[m].kind != MK_FREE & mshr[m].data_in & !mshr[m].issued)
              | (home.phase = H_IDLE & req_a[m])
            end)
         | (home.phase = H_IDLE & req_b.valid);
end;

invariant "one writer in the cluster"
  forall c1 : core_t do forall c2 : core_t do
    (c1 != c2 & d_exclusive(core[c1].l1d)) -> !d_valid(core[c2].l1d)
  end end;

invariant "E and M only with no instruction-side copy"
  forall c : core_t do forall o : core_t do
    d_exclusive(core[c].l1d) -> (!core[o].l1i & core[o].svb != SVB_VALID)
  end end;

function agent_excludes_cluster() : boolean;
var r : row_t;
begin
  r := current_row();
  return r.state = T_I
         & forall c : core_t do
             !d_valid(core[c].l1d) & !core[c].l1i & core[c].svb != SVB_VALID
           end;
end;

function directory_complete() : boolean;
var r : row_t;
begin
  r := current_row();
  return forall c : core_t do
           (d_valid(core[c].l1d) -> r.dsh[c])
           & (d_exclusive(core[c].l1d) -> r.owner)
           & (core[c].l1i -> (r.ipres[c] | r.spres[c]))
           & (core[c].svb = SVB_VALID -> r.spres[c])
         end;
end;

invariant "agent ownership excludes the cluster"
  agent.state = B_M -> agent_excludes_cluster();

invariant "every copy is current"
  (forall c : core_t do
     (d_valid(core[c].l1d) -> core[c].dval = latest)
     & (core[c].l1i -> core[c].ival = latest)
     & (core[c].svb = SVB_VALID -> core[c].sval = latest)
   end)
  & (agent.state = B_M -> agent.val = latest);

invariant "directory records every copy"
  directory_complete();

function owner_names_one_sharer() : boolean;
var r : row_t;
begin
  r := current_row();
  return !r.owner
         | exists c : core_t do
             r.dsh[c] & forall o : core_t do o = c | !r.dsh[o] end
           end;
end;

function row_data_current() : boolean;
var r : row_t;
begin
  r := current_row();
  return r.state = T_I | r.owner | r.val = latest;
end;

invariant "owner flag names one sharer"
  owner_names_one_sharer();

invariant "tag data is current without an owner"
  row_data_current();

invariant "one MSHR per line"
  forall m1 : mshr_t do forall m2 : mshr_t do
    (m1 != m2 & mshr[m1].kind != MK_FREE) -> mshr[m2].kind = MK_FREE
  end end;

invariant "one tracker per line"
  !(trk.busy & etrk.busy);

invariant "outstanding work can progress"
  quiet() | progress_possible();

-- Cases that a clean run must reach

cover "request decides right behind an MSHR allocation"
  stage_t2.valid & stage_t2.kind = OP_DATA
  & stage_t3.valid & stage_t3.allocated & !stage_t3.tracker;

cover "prefetch decides right behind a tracker allocation"
  stage_t2.valid & stage_t2.kind = OP_PREFETCH & stage_t3.valid & stage_t3.tracker;

cover "external snoop decides right behind a tracker allocation"
  stage_t2.valid & stage_t2.kind = OP_SNOOP & stage_t3.valid & stage_t3.tracker;

-- A fill's own row is never forwarded, because everything that could follow
-- it waits for its MSHR, which is released when the fill writes the row
cover "operation decides on a pending row that differs from the RAM row"
  stage_t2.valid & stage_t3.valid & stage_t3.row != ram;

cover "three operations in the pipeline"
  stage_t1.valid & stage_t2.valid & stage_t3.valid;
