// Core model

class pb_top_core;
  localparam int L1I_SETS = 512;
  localparam int L1I_WAYS = 2;
  localparam int IDS = 32;
  localparam int NEXT_LINES = 2;
  localparam int FETCH_QUEUE_MAX = 8;
  // Random bits for the payload of an idle channel, enough for the widest of them
  localparam int NOISE_W = 320;
  // Lines the stream engine's filter keeps, from Interface rather than the RTL package
  localparam int RECENT_FETCHES = 16;

  typedef struct {
    pb_line_addr_t addr;
    bit next_line;
    bit raw;
  } fetch_ask_t;

  typedef struct {
    pb_line_addr_t addr;
    bit next_line;
    bit raw;
    longint t0;
    longint t_first;
    pb_line_t value;
    bit got_beat0;
    bit streamed;
    bit late;
  } fetch_t;

  typedef struct {
    pb_data_op_e op;
    pb_line_addr_t addr;
    bit store_after;
    longint ready;
  } data_ask_t;

  typedef struct {
    pb_data_op_e op;
    pb_line_addr_t addr;
    bit store_after;
    longint t0;
    longint t_first;
    pb_line_t value;
    bit got_beat0;
    pb_grant_e grant;
    bit late;
  } data_t;

  typedef struct {
    pb_line_t value;
    bit given;
  } wb_entry_t;

  typedef struct {
    pb_snoop_t snoop;
    longint ready;
    bit has_data;
    pb_line_t value;
  } snoop_job_t;

  typedef struct {
    pb_line_addr_t addr;
    bit hit;
    longint ready;
  } retire_job_t;

  typedef struct {
    pb_top_op_e op;
    pb_line_addr_t addr;
  } op_t;

  typedef struct {
    pb_line_addr_t addr;
    bit next_line;
    bit streamed;
    bit fabric_read;
    longint t0;
    int latency;
  } latency_t;

  int index;
  pb_top_cfg cfg;
  pb_top_ref ref_model;
  pb_top_fabric fabric;
  virtual pb_l2_core_if vif;
  longint now;
  bit in_reset;

  // Pins for the next cycle
  bit fetch_valid;
  pb_fetch_req_t fetch_req;
  bit data_valid;
  pb_data_req_t data_req;
  bit snoop_credit;
  bit snoop_rsp_valid;
  pb_snoop_rsp_t snoop_rsp;
  bit retire_valid;
  pb_retire_t retire;

  // Credits and the first request after each reset
  int fetch_credits;
  int data_credits;
  longint first_fetch_credit;
  longint first_data_credit;
  longint first_fetch_sent;
  longint first_data_sent;

  // L1-I, least recently used first in each set
  pb_line_t l1i_value[pb_line_addr_t];
  pb_line_addr_t l1i_order[int][$];
  // Copies that came from the SVB, whose L1-I bit waits for the index update of their report
  bit l1i_streamed[pb_line_addr_t];
  // Cycle at which each line was last given up as a victim, and the victims sent
  longint victim_at[pb_line_addr_t];
  int victims_sent;
  int victim_holds;
  int invalidates_unheld;
  // Lines the L1-I gives up without naming them, as if their notices were dropped
  bit victim_unnamed[pb_line_addr_t];
  bit given_unnamed[pb_line_addr_t];

  // L1-D
  pb_top_mesi_e l1d_state[pb_line_addr_t];
  pb_line_t l1d_value[pb_line_addr_t];
  pb_line_addr_t l1d_order[int][$];
  wb_entry_t wb_buf[pb_line_addr_t];

  // Fetches
  fetch_ask_t fetch_q[$];
  fetch_t fetch_out[int];
  int fetch_by_addr[pb_line_addr_t];
  int fetch_next_id;

  // Data requests
  data_ask_t data_q[$];
  data_t data_out[int];
  bit data_beat1_pending;
  pb_data_req_t data_beat1;
  bit line_busy[pb_line_addr_t];
  pb_top_op_e chained[pb_line_addr_t];
  int data_next_id;

  // Snoop buffer and answers
  snoop_job_t snoop_buf[$];
  pb_snoop_rsp_t answer_q[$];

  // Retire reports
  retire_job_t retire_q[$];

  // Fetch trace
  pb_line_addr_t trace[$];
  int trace_pos;
  int trace_left;
  bit fetch_waiting;
  pb_line_addr_t fetch_wait_addr;
  bit fetch_wait_covered;
  int fetch_think;

  // Random data traffic
  pb_line_addr_t data_pool[$];
  int data_left;
  int data_rate;
  int store_pct = 40;
  int cbo_pct = 5;
  int evict_pct = 5;

  // WriteBacks held in the core, for a random delay or until a test lets them go
  int writeback_delay_max = 0;
  bit writeback_hold;

  // Random payload on every request and answer channel in the cycles its valid is low
  bit scramble_idle;

  // Lines from one next-line fetch to the next, more than one for code laid out in one bank
  int next_line_step = 1;

  // Directed operations
  op_t op_q[$];

  // Results
  int errors;
  int fetches_sent;
  // Lines of the last fetches sent, newest last, as the stream engine's filter keeps them
  pb_line_addr_t recent_fetches[$];
  // Set where an InvalidateI took the line out of the filter, which keeps its slot
  bit recent_removed[$];
  int data_sent;
  int demand_misses;
  int streamed_responses;
  int retire_reports;
  int snoops_seen;
  int writeback_snoops;
  int second_snoops;
  int stores;
  latency_t latencies[$];
  pb_line_t last_fetch[pb_line_addr_t];
  int last_latency[pb_line_addr_t];
  bit last_streamed[pb_line_addr_t];
  pb_grant_e last_grant[pb_line_addr_t];
  pb_data_rsp_kind_e last_kind[pb_line_addr_t];

  function new(int index, pb_top_cfg cfg, pb_top_ref ref_model, virtual pb_l2_core_if vif);
    this.index = index;
    this.cfg = cfg;
    this.ref_model = ref_model;
    this.vif = vif;
    reset();
  endfunction

  function void fail(string text);
    errors++;
    $display("ERROR [core %0d] cycle %0d: %s", index, now, text);
  endfunction

  // Everything a reset clears; the programs carry on from where they were
  function void reset();
    fetch_valid = 0;
    data_valid = 0;
    snoop_credit = 0;
    snoop_rsp_valid = 0;
    retire_valid = 0;
    fetch_req = '0;
    data_req = '0;
    snoop_rsp = '0;
    retire = '0;
    fetch_credits = 0;
    data_credits = 0;
    first_fetch_credit = -1;
    first_data_credit = -1;
    first_fetch_sent = -1;
    first_data_sent = -1;
    l1i_value.delete();
    l1i_order.delete();
    l1i_streamed.delete();
    victim_at.delete();
    given_unnamed.delete();
    l1d_state.delete();
    l1d_value.delete();
    l1d_order.delete();
    wb_buf.delete();
    fetch_q.delete();
    fetch_out.delete();
    fetch_by_addr.delete();
    recent_fetches.delete();
    recent_removed.delete();
    data_q.delete();
    data_out.delete();
    data_beat1_pending = 0;
    line_busy.delete();
    chained.delete();
    snoop_buf.delete();
    answer_q.delete();
    retire_q.delete();
    fetch_waiting = 0;
    fetch_think   = 0;
  endfunction

  // Queries of the reference model
  function pb_top_mesi_e l1d_state_of(pb_line_addr_t addr);
    return l1d_state.exists(addr) ? l1d_state[addr] : MESI_I;
  endfunction

  function bit l1i_holds(pb_line_addr_t addr);
    return l1i_value.exists(addr);
  endfunction

  // The core's L1-I bit of a line in the tags as far as the pins tell: 2 when surely set, 0 when
  // surely clear and 1 when a fetch, a copy from the SVB or a victim notice of the last settle
  // cycles leaves it open. A victim given up at any time leaves it open when notices may drop.
  function int l1i_presence(pb_line_addr_t addr, longint settle, bit notices_lossy);
    if (fetch_by_addr.exists(addr) && fetch_by_addr[addr] >= 0) return 1;
    if (l1i_value.exists(addr)) return l1i_streamed.exists(addr) ? 1 : 2;
    if (given_unnamed.exists(addr)) return 1;
    if (!victim_at.exists(addr)) return 0;
    if (notices_lossy || victim_at[addr] + settle > now) return 1;
    return 0;
  endfunction

  // Nothing outstanding, queued or buffered
  function bit idle();
    return fetch_out.size() == 0 && data_out.size() == 0 && fetch_q.size() == 0 && data_q.size() == 0
        && !data_beat1_pending && snoop_buf.size() == 0 && answer_q.size() == 0 && retire_q.size() == 0
        && op_q.size() == 0 && !fetch_waiting && chained.size() == 0;
  endfunction

  // Traffic still to come from the programs
  function bit programs_done();
    return trace_left <= 0 && data_left <= 0 && op_q.size() == 0;
  endfunction

  function void stop_programs();
    trace_left = 0;
    data_left  = 0;
  endfunction

  // Programs started by a test
  function void start_trace(pb_line_addr_t lines[$], int accesses);
    trace = lines;
    trace_pos = 0;
    trace_left = accesses;
  endfunction

  function void start_data(pb_line_addr_t pool[$], int operations, int rate);
    data_pool = pool;
    data_left = operations;
    data_rate = rate;
  endfunction

  function void push_op(pb_top_op_e op, pb_line_addr_t addr);
    op_t entry;
    entry.op   = op;
    entry.addr = addr;
    op_q.push_back(entry);
  endfunction

  // L1-I contents
  function int l1i_set(pb_line_addr_t addr);
    return int'(addr % pb_line_addr_t'(L1I_SETS));
  endfunction

  function void l1i_touch(pb_line_addr_t addr);
    int set;
    set = l1i_set(addr);
    if (!l1i_order.exists(set)) l1i_order[set] = {};
    for (int i = 0; i < l1i_order[set].size(); i++) begin
      if (l1i_order[set][i] == addr) begin
        l1i_order[set].delete(i);
        break;
      end
    end
    l1i_order[set].push_back(addr);
  endfunction

  // The way was given up when the fetch was sent, so the install never evicts
  function void l1i_install(pb_line_addr_t addr, pb_line_t value, bit streamed);
    int set;
    set = l1i_set(addr);
    if (!l1i_value.exists(addr) && l1i_order.exists(set) && l1i_order[set].size() >= L1I_WAYS) begin
      fail($sformatf("L1-I set %0d has no way for line %0h", set, addr));
    end
    l1i_value[addr] = value;
    given_unnamed.delete(addr);
    if (streamed) l1i_streamed[addr] = 1;
    else l1i_streamed.delete(addr);
    l1i_touch(addr);
  endfunction

  // Fetches sent and unanswered whose line the L1-I does not hold, each with a way kept for it
  function int l1i_kept_ways(int set);
    int kept;
    kept = 0;
    foreach (fetch_out[id]) begin
      if (l1i_set(fetch_out[id].addr) == set && !l1i_value.exists(fetch_out[id].addr)) kept++;
    end
    return kept;
  endfunction

  // Choose the victim of a fetch: none for a line held or a free way, otherwise the least
  // recently used line of the set with no fetch of its own outstanding. Return 0 when every way
  // is kept for a fetch still outstanding, so that the fetch must wait.
  function bit l1i_pick_victim(pb_line_addr_t addr, output bit victim_valid,
                               output pb_line_addr_t victim);
    int set;
    int held;
    victim_valid = 0;
    victim = '0;
    if (l1i_value.exists(addr)) return 1;
    set = l1i_set(addr);
    held = l1i_order.exists(set) ? l1i_order[set].size() : 0;
    if (held + l1i_kept_ways(set) < L1I_WAYS) return 1;
    for (int i = 0; i < held; i++) begin
      pb_line_addr_t line;
      line = l1i_order[set][i];
      if (fetch_by_addr.exists(line) && fetch_by_addr[line] >= 0) continue;
      victim_valid = 1;
      victim = line;
      return 1;
    end
    return 0;
  endfunction

  // Give up the victim as the request goes out
  function void l1i_give_up(pb_line_addr_t victim);
    cfg.note(victim, now, $sformatf("core %0d gives up the line as an L1-I victim", index));
    l1i_drop(victim);
    victim_at[victim] = now + 1;
    victims_sent++;
    ref_model.streams.on_victim(index, victim, now + 1);
  endfunction

  function void l1i_drop(pb_line_addr_t addr);
    int set;
    if (!l1i_value.exists(addr)) return;
    l1i_value.delete(addr);
    l1i_streamed.delete(addr);
    set = l1i_set(addr);
    for (int i = 0; i < l1i_order[set].size(); i++) begin
      if (l1i_order[set][i] == addr) begin
        l1i_order[set].delete(i);
        break;
      end
    end
  endfunction

  // L1-D contents
  function int l1d_set(pb_line_addr_t addr);
    return int'(addr % pb_line_addr_t'(cfg.l1d_sets));
  endfunction

  function void l1d_touch(pb_line_addr_t addr);
    int set;
    set = l1d_set(addr);
    if (!l1d_order.exists(set)) l1d_order[set] = {};
    for (int i = 0; i < l1d_order[set].size(); i++) begin
      if (l1d_order[set][i] == addr) begin
        l1d_order[set].delete(i);
        break;
      end
    end
    l1d_order[set].push_back(addr);
  endfunction

  function void l1d_drop(pb_line_addr_t addr);
    int set;
    if (!l1d_state.exists(addr)) return;
    l1d_state.delete(addr);
    l1d_value.delete(addr);
    set = l1d_set(addr);
    for (int i = 0; i < l1d_order[set].size(); i++) begin
      if (l1d_order[set][i] == addr) begin
        l1d_order[set].delete(i);
        break;
      end
    end
  endfunction

  // Make room in the set of addr, writing back a modified victim
  function void l1d_make_room(pb_line_addr_t addr);
    int set;
    set = l1d_set(addr);
    if (!l1d_order.exists(set) || l1d_order[set].size() < cfg.l1d_ways) return;
    for (int i = 0; i < l1d_order[set].size(); i++) begin
      pb_line_addr_t victim;
      victim = l1d_order[set][i];
      if (line_busy.exists(victim)) continue;
      evict(victim);
      return;
    end
  endfunction

  // Give up a line, with a WriteBack if it is modified
  function void evict(pb_line_addr_t addr);
    wb_entry_t entry;
    data_ask_t ask;
    cfg.note(addr, now, $sformatf("core %0d evicts the line in %s", index, l1d_state_of(addr).name()
             ));
    if (l1d_state_of(addr) == MESI_M) begin
      entry.value = l1d_value[addr];
      entry.given = 0;
      wb_buf[addr] = entry;
      ask.op = DOP_WRITEBACK;
      ask.addr = addr;
      ask.store_after = 0;
      ask.ready = now + longint'($urandom_range(writeback_delay_max));
      data_q.push_back(ask);
      line_busy[addr] = 1;
    end
    l1d_drop(addr);
  endfunction

  function void l1d_install(pb_line_addr_t addr, pb_line_t value, pb_top_mesi_e state);
    if (!l1d_state.exists(addr)) l1d_make_room(addr);
    l1d_state[addr] = state;
    l1d_value[addr] = value;
    l1d_touch(addr);
  endfunction

  // Write one granule of an owned line
  function void store(pb_line_addr_t addr);
    pb_line_t value;
    int granule;
    value = l1d_value[addr];
    granule = $urandom_range(GRANULES_PER_LINE - 1);
    value.data[granule*GRANULE_W+:GRANULE_W] = {$urandom(), $urandom()};
    value.poison[granule] = 1'b0;
    ref_model.store(index, addr, l1d_value[addr], value, now);
    l1d_value[addr] = value;
    l1d_state[addr] = MESI_M;
    l1d_touch(addr);
    stores++;
  endfunction

  function void ask_data(pb_data_op_e op, pb_line_addr_t addr, bit store_after);
    data_ask_t ask;
    cfg.note(addr, now, $sformatf("core %0d asks %s", index, op.name()));
    ask.op = op;
    ask.addr = addr;
    ask.store_after = store_after;
    ask.ready = now;
    data_q.push_back(ask);
    line_busy[addr] = 1;
  endfunction

  function void ask_fetch(pb_line_addr_t addr, bit next_line, bit raw, bit urgent);
    fetch_ask_t ask;
    ask.addr = addr;
    ask.next_line = next_line;
    ask.raw = raw;
    if (urgent) fetch_q.push_front(ask);
    else fetch_q.push_back(ask);
    fetch_by_addr[addr] = -1;
  endfunction

  // Start one operation, or return 0 when its line is busy
  function bit start_op(pb_top_op_e op, pb_line_addr_t addr);
    pb_top_mesi_e state;
    if (op == OP_FETCH || op == OP_NEXT_LINE) begin
      if (fetch_by_addr.exists(addr)) return 0;
      ask_fetch(addr, op == OP_NEXT_LINE, 1, 0);
      return 1;
    end
    if (line_busy.exists(addr)) return 0;
    state = l1d_state_of(addr);
    case (op)
      OP_LOAD: begin
        if (state != MESI_I) begin
          ref_model.check_current(addr, l1d_value[addr], now, $sformatf("core %0d L1-D hit", index
                                  ));
          l1d_touch(addr);
        end else begin
          ask_data(DOP_READ_SHARED, addr, 0);
        end
      end
      OP_STORE: begin
        if (state == MESI_E || state == MESI_M) store(addr);
        else if (state == MESI_S) ask_data(DOP_UPGRADE, addr, 1);
        else ask_data(DOP_READ_UNIQUE, addr, 1);
      end
      OP_EVICT: begin
        evict(addr);
      end
      default: begin
        // A Cbo goes out after the core's own modified copy is written back
        if (state == MESI_M) begin
          evict(addr);
          chained[addr] = op;
        end else begin
          start_cbo(op, addr);
        end
      end
    endcase
    return 1;
  endfunction

  function void start_cbo(pb_top_op_e op, pb_line_addr_t addr);
    case (op)
      OP_CBO_CLEAN: ask_data(DOP_CBO_CLEAN, addr, 0);
      OP_CBO_FLUSH: begin
        l1d_drop(addr);
        ask_data(DOP_CBO_FLUSH, addr, 0);
      end
      default: begin
        l1d_drop(addr);
        if (ref_model.inval_pending.exists(addr)) ref_model.inval_pending[addr]++;
        else ref_model.inval_pending[addr] = 1;
        ask_data(DOP_CBO_INVAL, addr, 0);
      end
    endcase
  endfunction

  // Sample the outputs of the block for this core
  function void sample ();
    if (vif.o_fetch_credit[index]) begin
      fetch_credits++;
      if (first_fetch_credit < 0) first_fetch_credit = now;
    end
    if (vif.o_data_credit[index]) begin
      data_credits++;
      if (first_data_credit < 0) first_data_credit = now;
    end
    if (vif.o_fetch_rsp_valid[index]) on_fetch_beat(vif.o_fetch_rsp[index]);
    if (vif.o_data_rsp_valid[index]) on_data_beat(vif.o_data_rsp[index]);
    if (vif.o_snoop_valid[index]) on_snoop(vif.o_snoop[index]);
  endfunction

  // Fetch response beats
  function void on_fetch_beat(pb_fetch_rsp_t rsp);
    int id;
    id = int'(rsp.id);
    if (!fetch_out.exists(id)) begin
      fail($sformatf(
           "fetch response beat %0d for ID %0d, which has no fetch outstanding", rsp.beat, id));
      return;
    end
    if (!rsp.beat) begin
      if (fetch_out[id].got_beat0) fail($sformatf("second beat 0 for fetch ID %0d", id));
      fetch_out[id].got_beat0 = 1;
      fetch_out[id].t_first   = now;
      fetch_out[id].streamed  = rsp.streamed;
      pb_top_set_beat(fetch_out[id].value, 0, rsp.data, rsp.poison);
    end else begin
      if (!fetch_out[id].got_beat0) begin
        fail($sformatf("fetch beat 1 for ID %0d before its beat 0", id));
        return;
      end
      pb_top_set_beat(fetch_out[id].value, 1, rsp.data, rsp.poison);
      finish_fetch(id);
    end
  endfunction

  function void finish_fetch(int id);
    fetch_t   fetch;
    latency_t record;
    fetch = fetch_out[id];
    fetch_out.delete(id);
    fetch_by_addr.delete(fetch.addr);
    ref_model.check_read(fetch.addr, fetch.value, fetch.t0, fetch.t_first, $sformatf(
                         "core %0d fetch response, ID %0d", index, id));
    record.fabric_read = fabric.read_between(fetch.addr, fetch.t0, fetch.t_first);
    if (fetch.streamed) streamed_responses++;
    ref_model.note_fetch(index, fetch.addr, fetch.next_line, fetch.streamed, fetch.t0, fetch.t_first,
                         record.fabric_read);
    l1i_install(fetch.addr, fetch.value, fetch.streamed);
    ref_model.check_holders(fetch.addr, now, $sformatf("core %0d fetch response", index));

    // Keep the latency and the last answer for the tests
    record.addr = fetch.addr;
    record.next_line = fetch.next_line;
    record.streamed = fetch.streamed;
    record.t0 = fetch.t0;
    record.latency = int'(fetch.t_first - fetch.t0);
    latencies.push_back(record);
    last_fetch[fetch.addr] = fetch.value;
    last_latency[fetch.addr] = record.latency;
    last_streamed[fetch.addr] = fetch.streamed;

    // Let the trace go on past the line it waited for
    if (fetch_waiting && fetch_wait_addr == fetch.addr) begin
      fetch_waiting = 0;
      if (!fetch_wait_covered) begin
        retire_job_t job;
        job.addr  = fetch.addr;
        job.hit   = fetch.streamed;
        job.ready = now + longint'($urandom_range(cfg.retire_delay_max));
        if (retire_q.size() > 0 && retire_q[$].ready > job.ready) job.ready = retire_q[$].ready;
        retire_q.push_back(job);
      end
      trace_pos = (trace_pos + 1) % trace.size();
      trace_left--;
      if (cfg.miss_think_max > 0) fetch_think = $urandom_range(cfg.miss_think_max, cfg.miss_think_min);
    end
  endfunction

  // Data response beats
  function void on_data_beat(pb_data_rsp_t rsp);
    int id;
    id = int'(rsp.id);
    if (!data_out.exists(id)) begin
      fail($sformatf(
           "data response beat %0d for ID %0d, which has no request outstanding", rsp.beat, id));
      return;
    end
    if (rsp.kind == DRSP_ACK) begin
      if (data_out[id].got_beat0)
        fail($sformatf("Ack for data ID %0d in the middle of its data", id));
      data_out[id].t_first = now;
      data_out[id].grant   = rsp.grant;
      finish_data(id, DRSP_ACK);
    end else if (!rsp.beat) begin
      if (data_out[id].got_beat0) fail($sformatf("second beat 0 for data ID %0d", id));
      data_out[id].got_beat0 = 1;
      data_out[id].t_first = now;
      data_out[id].grant = rsp.grant;
      pb_top_set_beat(data_out[id].value, 0, rsp.data, rsp.poison);
    end else begin
      if (!data_out[id].got_beat0) begin
        fail($sformatf("data beat 1 for ID %0d before its beat 0", id));
        return;
      end
      pb_top_set_beat(data_out[id].value, 1, rsp.data, rsp.poison);
      finish_data(id, DRSP_DATA);
    end
  endfunction

  function void finish_data(int id, pb_data_rsp_kind_e kind);
    data_t request;
    string what;
    request = data_out[id];
    data_out.delete(id);
    what = $sformatf("core %0d %s answer, ID %0d, line %0h", index, request.op.name(), id,
                     request.addr);
    cfg.note(request.addr, now, $sformatf(
             "%s: %s %s granule 0 %016h",
             what,
             kind.name(),
             request.grant.name(),
             request.value.data[63:0]
             ));
    last_grant[request.addr] = request.grant;
    last_kind[request.addr]  = kind;
    line_busy.delete(request.addr);
    case (request.op)
      DOP_READ_SHARED: begin
        if (kind != DRSP_DATA || !(request.grant inside {GRANT_SHARED, GRANT_UNIQUE})) begin
          fail($sformatf("%s is %s with %s", what, kind.name(), request.grant.name()));
          return;
        end
        ref_model.check_read(request.addr, request.value, request.t0, request.t_first, what);
        l1d_install(request.addr, request.value, request.grant == GRANT_UNIQUE ? MESI_E : MESI_S);
        if (request.grant == GRANT_UNIQUE) ref_model.note_owner(request.addr, now);
        ref_model.check_holders(request.addr, now, what);
      end
      DOP_READ_UNIQUE, DOP_UPGRADE: begin
        if (request.grant != GRANT_UNIQUE || (request.op == DOP_READ_UNIQUE && kind != DRSP_DATA)) begin
          fail($sformatf("%s is %s with %s", what, kind.name(), request.grant.name()));
          return;
        end
        if (kind == DRSP_ACK) begin
          if (l1d_state_of(request.addr) != MESI_S) begin
            fail($sformatf("%s is an Ack, but the core no longer holds the line", what));
            return;
          end
          l1d_state[request.addr] = MESI_E;
          l1d_touch(request.addr);
        end else begin
          ref_model.check_read(request.addr, request.value, request.t0, request.t_first, what);
          l1d_install(request.addr, request.value, MESI_E);
        end
        ref_model.check_holders(request.addr, now, what);
        ref_model.note_owner(request.addr, now);
        if (request.store_after) store(request.addr);
      end
      DOP_WRITEBACK: begin
        if (kind != DRSP_ACK || request.grant != GRANT_NONE) begin
          fail($sformatf("%s is %s with %s", what, kind.name(), request.grant.name()));
        end
        wb_buf.delete(request.addr);
        ref_model.note_writeback_ack(index, request.addr, now);
        if (chained.exists(request.addr)) begin
          pb_top_op_e op;
          op = chained[request.addr];
          chained.delete(request.addr);
          start_cbo(op, request.addr);
        end
      end
      default: begin
        if (kind != DRSP_ACK || request.grant != GRANT_NONE) begin
          fail($sformatf("%s is %s with %s", what, kind.name(), request.grant.name()));
        end
        if (request.op == DOP_CBO_INVAL && ref_model.inval_pending.exists(request.addr)) begin
          ref_model.inval_pending[request.addr]--;
          if (ref_model.inval_pending[request.addr] == 0)
            ref_model.inval_pending.delete(request.addr);
        end
      end
    endcase
  endfunction

  // Snoops take effect in pin order and are answered from the buffer later
  function void on_snoop(pb_snoop_t snoop);
    snoop_job_t   job;
    pb_top_mesi_e state;
    snoops_seen++;
    if (snoop_buf.size() >= SNOOP_CREDITS) begin
      fail($sformatf(
           "snoop %s for line %0h with the snoop buffer full", snoop.kind.name(), snoop.addr));
    end
    cfg.note(snoop.addr, now, $sformatf(
             "core %0d snoop %s in state %s%s",
             index,
             snoop.kind.name(),
             l1d_state_of(
                 snoop.addr
             ).name(),
             wb_buf.exists(
                 snoop.addr
             ) ? " with a WriteBack" : ""
             ));
    job.snoop = snoop;
    job.has_data = 0;
    job.value = '0;
    state = l1d_state_of(snoop.addr);

    // Count the snoops that meet a WriteBack still held or unacknowledged
    if (snoop.kind != SNP_INVALIDATE_I && state == MESI_I && wb_buf.exists(snoop.addr)) begin
      if (wb_buf[snoop.addr].given) second_snoops++;
      else writeback_snoops++;
    end
    case (snoop.kind)
      SNP_INVALIDATE_I: begin
        if (!l1i_value.exists(snoop.addr)) invalidates_unheld++;
        l1i_drop(snoop.addr);
        foreach (recent_fetches[i]) if (recent_fetches[i] == snoop.addr) recent_removed[i] = 1;
        ref_model.streams.on_invalidate(index, snoop.addr, now);
      end
      SNP_SHARED: begin
        if (state == MESI_M) begin
          job.has_data = 1;
          job.value = l1d_value[snoop.addr];
        end else if (state == MESI_I && wb_buf.exists(
                snoop.addr
            ) && !wb_buf[snoop.addr].given) begin
          job.has_data = 1;
          job.value = wb_buf[snoop.addr].value;
          wb_buf[snoop.addr].given = 1;
        end
        if (state == MESI_M || state == MESI_E) l1d_state[snoop.addr] = MESI_S;
      end
      SNP_INVALIDATE_D: begin
        if (state == MESI_M) begin
          job.has_data = 1;
          job.value = l1d_value[snoop.addr];
        end else if (state == MESI_I && wb_buf.exists(
                snoop.addr
            ) && !wb_buf[snoop.addr].given) begin
          job.has_data = 1;
          job.value = wb_buf[snoop.addr].value;
          wb_buf[snoop.addr].given = 1;
        end
        l1d_drop(snoop.addr);
      end
      default: fail($sformatf("snoop of reserved kind for line %0h", snoop.addr));
    endcase
    if (snoop.kind != SNP_INVALIDATE_I) begin
      ref_model.note_snoop_answer(index, snoop.addr, snoop.kind, job.has_data, job.value, now);
    end
    job.ready = now + longint'($urandom_range(cfg.snoop_delay_max));
    if (snoop_buf.size() > 0 && snoop_buf[$].ready > job.ready) job.ready = snoop_buf[$].ready;
    snoop_buf.push_back(job);
  endfunction

  // Run the fetch trace one access at a time
  function void step_trace();
    pb_line_addr_t addr;
    if (fetch_waiting || trace_left <= 0 || trace.size() == 0) return;
    if (fetch_think > 0) begin
      fetch_think--;
      return;
    end
    addr = trace[trace_pos];
    if (l1i_value.exists(addr)) begin
      ref_model.check_current(addr, l1i_value[addr], now, $sformatf("core %0d L1-I hit", index));
      l1i_touch(addr);
      trace_pos = (trace_pos + 1) % trace.size();
      trace_left--;
      fetch_think = $urandom_range(cfg.fetch_think_max);
    end else begin
      fetch_waiting = 1;
      fetch_wait_addr = addr;
      fetch_wait_covered = fetch_by_addr.exists(addr);
      if (!fetch_wait_covered) begin
        demand_misses++;
        ask_fetch(addr, 0, 0, 1);
      end
    end

    // Next-line prefetch two lines ahead
    for (int step = 1; step <= NEXT_LINES; step++) begin
      pb_line_addr_t next;
      next = pb_top_addr(addr, step * next_line_step);
      if (l1i_value.exists(next) || fetch_by_addr.exists(next) || fetch_q.size() >= FETCH_QUEUE_MAX)
        continue;
      ask_fetch(next, 1, 0, 0);
    end
  endfunction

  // Random data operations over the pool
  function void step_data();
    pb_top_op_e op;
    int pick;
    if (data_left <= 0 || data_pool.size() == 0 || data_q.size() >= 4) return;
    if ($urandom_range(999) >= data_rate) return;
    pick = $urandom_range(99);
    if (pick < cbo_pct) begin
      case ($urandom_range(
          2
      ))
        0: op = OP_CBO_CLEAN;
        1: op = OP_CBO_FLUSH;
        default: op = OP_CBO_INVAL;
      endcase
    end else if (pick < cbo_pct + evict_pct) begin
      op = OP_EVICT;
    end else if (pick < cbo_pct + evict_pct + store_pct) begin
      op = OP_STORE;
    end else begin
      op = OP_LOAD;
    end
    if (start_op(op, data_pool[$urandom_range(data_pool.size()-1)])) data_left--;
  endfunction

  // Directed operations, in order
  function void step_ops();
    if (op_q.size() == 0) return;
    if (start_op(op_q[0].op, op_q[0].addr)) void'(op_q.pop_front());
  endfunction

  // Pick a free request ID
  function int free_fetch_id();
    for (int i = 0; i < IDS; i++) begin
      int id;
      id = (fetch_next_id + i) % IDS;
      if (!fetch_out.exists(id)) begin
        fetch_next_id = id + 1 + $urandom_range(3);
        return id;
      end
    end
    return -1;
  endfunction

  function int free_data_id();
    for (int i = 0; i < IDS; i++) begin
      int id;
      id = (data_next_id + i) % IDS;
      if (!data_out.exists(id)) begin
        data_next_id = id + 1 + $urandom_range(3);
        return id;
      end
    end
    return -1;
  endfunction

  // Oldest data request that may go, passing WriteBacks that are held back
  function int next_data_ask();
    foreach (data_q[i]) begin
      if (data_q[i].op != DOP_WRITEBACK) return i;
      if (!writeback_hold && data_q[i].ready <= now) return i;
    end
    return -1;
  endfunction

  // Only WriteBacks held in the core are left
  function bit idle_but_writebacks();
    foreach (data_q[i]) if (data_q[i].op != DOP_WRITEBACK) return 0;
    return fetch_out.size() == 0 && data_out.size() == 0 && fetch_q.size() == 0 && !data_beat1_pending
        && snoop_buf.size() == 0 && answer_q.size() == 0 && op_q.size() == 0 && !fetch_waiting;
  endfunction

  // Requests for the next cycle
  function void drive_requests();
    fetch_valid = 0;
    data_valid  = 0;
    if (fetch_credits > 0 && fetch_q.size() > 0) begin
      int id;
      bit victim_valid;
      pb_line_addr_t victim;
      id = -1;
      if (l1i_pick_victim(fetch_q[0].addr, victim_valid, victim)) id = free_fetch_id();
      else victim_holds++;
      if (id >= 0) begin
        fetch_ask_t ask;
        fetch_t fetch;
        ask = fetch_q.pop_front();
        fetch.addr = ask.addr;
        fetch.next_line = ask.next_line;
        fetch.raw = ask.raw;
        fetch.t0 = now + 1;
        fetch.t_first = 0;
        fetch.value = '0;
        fetch.got_beat0 = 0;
        fetch.streamed = 0;
        fetch.late = 0;
        fetch_out[id] = fetch;
        fetch_by_addr[ask.addr] = id;
        fetch_valid = 1;
        fetch_req.id = id[FETCH_ID_W-1:0];
        fetch_req.addr = ask.addr;
        fetch_req.next_line = ask.next_line;
        fetch_req.victim_valid = 1'b0;
        fetch_req.victim = '0;
        if (victim_valid) begin
          l1i_give_up(victim);
          if (victim_unnamed.exists(victim)) begin
            victim_unnamed.delete(victim);
            given_unnamed[victim] = 1;
          end else begin
            fetch_req.victim_valid = 1'b1;
            fetch_req.victim = victim;
          end
        end
        fetch_credits--;
        fetches_sent++;
        recent_fetches.push_back(ask.addr);
        recent_removed.push_back(0);
        if (recent_fetches.size() > RECENT_FETCHES) begin
          void'(recent_fetches.pop_front());
          void'(recent_removed.pop_front());
        end
        if (first_fetch_sent < 0) first_fetch_sent = now + 1;
      end
    end
    if (data_beat1_pending) begin
      data_valid = 1;
      data_req = data_beat1;
      data_beat1_pending = 0;
    end else if (data_credits > 0 && next_data_ask() >= 0) begin
      int id;
      id = free_data_id();
      if (id >= 0) begin
        data_ask_t ask;
        data_t request;
        int pick;
        pick = next_data_ask();
        ask = data_q[pick];
        data_q.delete(pick);
        request.op = ask.op;
        request.addr = ask.addr;
        request.store_after = ask.store_after;
        request.t0 = now + 1;
        request.t_first = 0;
        request.value = '0;
        request.got_beat0 = 0;
        request.grant = GRANT_NONE;
        request.late = 0;
        data_out[id] = request;
        data_valid = 1;
        data_req = '0;
        data_req.id = id[DATA_ID_W-1:0];
        data_req.op = ask.op;
        data_req.addr = ask.addr;
        if (ask.op == DOP_WRITEBACK) begin
          data_req.data = pb_top_beat_data(wb_buf[ask.addr].value, 0);
          data_req.poison = pb_top_beat_poison(wb_buf[ask.addr].value, 0);
          data_beat1 = data_req;
          data_beat1.beat = 1;
          data_beat1.data = pb_top_beat_data(wb_buf[ask.addr].value, 1);
          data_beat1.poison = pb_top_beat_poison(wb_buf[ask.addr].value, 1);
          data_beat1_pending = 1;
        end
        data_credits--;
        data_sent++;
        if (first_data_sent < 0) first_data_sent = now + 1;
      end
    end
  endfunction

  // Snoop credits, answers and retire reports for the next cycle
  function void drive_answers();
    snoop_credit = 0;
    if (snoop_buf.size() > 0 && snoop_buf[0].ready <= now) begin
      snoop_job_t job;
      pb_snoop_rsp_t answer;
      job = snoop_buf.pop_front();
      snoop_credit = 1;
      answer = '0;
      answer.tag = job.snoop.tag;
      answer.kind = job.snoop.kind;
      answer.has_data = job.has_data;
      if (job.has_data) begin
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          answer.beat   = beat[0];
          answer.data   = pb_top_beat_data(job.value, beat);
          answer.poison = pb_top_beat_poison(job.value, beat);
          answer_q.push_back(answer);
        end
      end else begin
        answer_q.push_back(answer);
      end
    end
    snoop_rsp_valid = answer_q.size() > 0;
    if (snoop_rsp_valid) snoop_rsp = answer_q.pop_front();

    retire_valid = 0;
    if (retire_q.size() > 0 && retire_q[0].ready <= now) begin
      retire_job_t job;
      job = retire_q.pop_front();
      retire_valid = 1;
      retire.addr = job.addr;
      retire.svb_hit = job.hit;
      retire_reports++;
      ref_model.note_retire(index, job.addr, job.hit, now);
    end
  endfunction

  // Requests outstanding too long
  function void watchdog();
    foreach (fetch_out[id]) begin
      if (!fetch_out[id].late && now - fetch_out[id].t0 > longint'(cfg.watchdog)) begin
        fetch_out[id].late = 1;
        fail($sformatf(
             "fetch ID %0d of line %0h unanswered since cycle %0d",
             id,
             fetch_out[id].addr,
             fetch_out[id].t0
             ));
      end
    end
    foreach (data_out[id]) begin
      if (!data_out[id].late && now - data_out[id].t0 > longint'(cfg.watchdog)) begin
        data_out[id].late = 1;
        fail($sformatf(
             "%s ID %0d of line %0h unanswered since cycle %0d",
             data_out[id].op.name(),
             id,
             data_out[id].addr,
             data_out[id].t0
             ));
      end
    end
  endfunction

  // One clock edge
  function void tick(longint cycle, bit reset_now);
    now = cycle;
    if (reset_now) begin
      if (!in_reset) reset();
      in_reset = 1;
      return;
    end
    in_reset = 0;
    sample ();
    step_ops();
    step_trace();
    step_data();
    drive_requests();
    drive_answers();
    scramble_payloads();
    if (cycle % 256 == 0) watchdog();
  endfunction

  // Fill the payload of each idle channel with random bits, which the block must ignore
  function void scramble_payloads();
    logic [NOISE_W-1:0] noise;
    if (!scramble_idle) return;
    for (int word = 0; word < NOISE_W / 32; word++) noise[word*32+:32] = $urandom();
    if (!fetch_valid) fetch_req = pb_fetch_req_t'(noise[$bits(pb_fetch_req_t)-1:0]);
    if (!data_valid) data_req = pb_data_req_t'(noise[NOISE_W-1-:$bits(pb_data_req_t)]);
    if (!snoop_rsp_valid) snoop_rsp = pb_snoop_rsp_t'(noise[NOISE_W-1-:$bits(pb_snoop_rsp_t)]);
    if (!retire_valid) retire = pb_retire_t'(noise[$bits(pb_retire_t)-1:0]);
  endfunction
endclass
