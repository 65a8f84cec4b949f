// Core-side model

class pb_tb_core;
  typedef enum int {
    DS_I,
    DS_S,
    DS_E,
    DS_M
  } dstate_e;

  typedef struct {
    longint due;
    pb_pkg::pb_bank_snoop_rsp_t rsp;
  } snoop_answer_t;

  int core;
  virtual pb_bank_tb_if vif;
  pb_tb_ref refm;
  pb_tb_knobs knobs;

  // L1-D lines and their data
  dstate_e dstate[pb_pkg::pb_line_addr_t];
  pb_pkg::pb_line_t ddata[pb_pkg::pb_line_addr_t];

  // Evicted dirty lines kept until their WriteBack is acknowledged
  pb_pkg::pb_line_t wb_data[pb_pkg::pb_line_addr_t];
  bit wb_stale[pb_pkg::pb_line_addr_t];

  // A WriteBack at the head of the data queue waits while a test holds it
  bit hold_writeback = 0;

  // Instruction side: L1-I lines, valid SVB blocks, prefetches in flight
  bit icache[pb_pkg::pb_line_addr_t];
  bit svb[pb_pkg::pb_line_addr_t];
  bit prefetch_killed[pb_pkg::pb_line_addr_t];

  // Lines with an own request in flight, per channel
  bit fetch_busy[pb_pkg::pb_line_addr_t];
  bit data_busy[pb_pkg::pb_line_addr_t];
  bit log_busy[pb_pkg::pb_log_line_t];

  // Log writes carry ID 0 and are answered in order
  pb_tb_req log_writes[$];
  int log_sequence = 0;

  // Requests waiting for the bank to accept them
  pb_tb_req fetch_queue[$];
  pb_tb_req data_queue[$];
  pb_tb_req low_queue[$];

  // IDs in use per channel (fetch, data, low)
  bit id_used[3][128];
  int fetch_count = 0;
  int data_count = 0;
  int low_count = 0;

  // Lane state: the first beat of a line waiting for its second
  bit lane_mid[pb_pkg::NUM_LANES];
  pb_pkg::pb_lane_beat_t lane_first[pb_pkg::NUM_LANES];
  int lane_stall_left[pb_pkg::NUM_LANES];

  // Snoop answers waiting for their delay
  snoop_answer_t snoop_answers[$];
  int snoops_open = 0;

  // Random traffic
  bit traffic = 0;
  pb_pkg::pb_line_addr_t pool[$];
  pb_pkg::pb_log_line_t log_pool[$];
  bit promote_pending[pb_pkg::pb_line_addr_t];

  // Statistics
  int sent[string];
  int got[string];
  int writeback_snoops = 0;
  pb_tb_req last_fetch[int];
  int second_snoops = 0;
  longint last_fetch_beat0 = -1;

  function new(int core, virtual pb_bank_tb_if vif, pb_tb_ref refm, pb_tb_knobs knobs);
    this.core = core;
    this.vif = vif;
    this.refm = refm;
    this.knobs = knobs;
  endfunction

  // Holdings, for the exclusivity checks of the reference model
  function dstate_e state_of(pb_pkg::pb_line_addr_t addr);
    if (!dstate.exists(addr)) return DS_I;
    return dstate[addr];
  endfunction

  function bit holds_instr(pb_pkg::pb_line_addr_t addr);
    return icache.exists(addr) || svb.exists(addr);
  endfunction

  // A line waiting for its WriteBack acknowledgment can no longer be read, so it is not a copy
  function bit holds_any(pb_pkg::pb_line_addr_t addr);
    if (state_of(addr) != DS_I) return 1;
    return holds_instr(addr);
  endfunction

  function bit holds_writable(pb_pkg::pb_line_addr_t addr);
    return state_of(addr) inside {DS_E, DS_M};
  endfunction

  function string describe(pb_pkg::pb_line_addr_t addr);
    string text;
    text = state_of(addr).name();
    if (wb_data.exists(addr)) text = {text, wb_stale[addr] ? " wb-stale" : " wb-pending"};
    if (icache.exists(addr)) text = {text, " L1-I"};
    if (svb.exists(addr)) text = {text, " SVB"};
    return text;
  endfunction

  function bit prefetch_outstanding(pb_pkg::pb_line_addr_t addr);
    return prefetch_killed.exists(addr);
  endfunction

  function bit idle();
    return fetch_count == 0 && data_count == 0 && low_count == 0 && snoop_answers.size() == 0;
  endfunction

  // Request builders, used by random traffic and by directed tests
  local function int take_id(int channel, int count);
    int start;
    int id;
    start = $urandom_range(count - 1);
    for (int step = 0; step < count; step++) begin
      id = (start + step) % count;
      if (!id_used[channel][id]) begin
        id_used[channel][id] = 1;
        return id;
      end
    end
    return -1;
  endfunction

  local function pb_tb_req make(int lane, pb_pkg::pb_req_op_e op, pb_pkg::pb_line_addr_t addr, int id);
    pb_tb_req r;
    r = new();
    r.core = core;
    r.lane = lane;
    r.req = '0;
    r.req.core = pb_pkg::pb_core_t'(core);
    r.req.op = op;
    r.req.id = pb_pkg::REQ_ID_W'(id);
    r.key_id = id;
    r.req.addr = addr;
    r.line = '0;
    sent[op.name()]++;
    return r;
  endfunction

  function pb_tb_req fetch(pb_pkg::pb_line_addr_t addr, bit demand = 1, bit victim_valid = 0,
                           pb_pkg::pb_line_addr_t victim = '0);
    pb_tb_req r;
    int id;
    id = take_id(0, 32);
    if (id < 0) return null;
    r = make(pb_pkg::LANE_FETCH, pb_pkg::RQ_FETCH, addr, id);
    r.req.demand = demand;
    r.req.victim_valid = victim_valid;
    r.req.victim = victim;
    if (victim_valid) give_up(victim);
    refm.fetch_sent(core, addr);
    fetch_busy[addr] = 1;
    fetch_count++;
    refm.req_queued(r);
    fetch_queue.push_back(r);
    return r;
  endfunction

  // Notice-only transfer of an L1-I victim, sent when a fetch hits the SVB
  function pb_tb_req notice(pb_pkg::pb_line_addr_t victim);
    pb_tb_req r;
    r = make(pb_pkg::LANE_FETCH, pb_pkg::RQ_NOTICE, victim, 0);
    r.notice_only = 1;
    give_up(victim);
    fetch_queue.push_back(r);
    return r;
  endfunction

  // The L1-I gives a line up, so it holds no copy from now on
  function void give_up(pb_pkg::pb_line_addr_t victim);
    if (icache.exists(victim)) icache.delete(victim);
    refm.notices_sent++;
  endfunction

  function pb_tb_req data_op(pb_pkg::pb_req_op_e op, pb_pkg::pb_line_addr_t addr);
    pb_tb_req r;
    int id;
    id = take_id(1, 32);
    if (id < 0) return null;
    r = make(pb_pkg::LANE_DATA, op, addr, id);
    r.req.demand = 1;
    data_busy[addr] = 1;
    data_count++;

    // Move a dirty line to the writeback store
    if (op == pb_pkg::RQ_WRITEBACK) begin
      r.line = ddata[addr];
      wb_data[addr] = ddata[addr];
      wb_stale[addr] = 0;
      dstate.delete(addr);
      ddata.delete(addr);
    end
    if (op inside {pb_pkg::RQ_CBO_CLEAN, pb_pkg::RQ_CBO_FLUSH, pb_pkg::RQ_CBO_INVAL}) r.cmo_mark = refm.fabric.cmo_count(addr);
    refm.req_queued(r);
    data_queue.push_back(r);
    return r;
  endfunction

  function pb_tb_req low_op(pb_pkg::pb_req_op_e op, pb_pkg::pb_line_addr_t addr, pb_pkg::pb_log_line_t log_line = '0,
                            pb_pkg::pb_line_t line = '0, bit stream_start = 0, bit demand = 0);
    pb_tb_req r;
    int id;
    if (op == pb_pkg::RQ_LOG_WRITE) begin
      r = make(pb_pkg::LANE_PREFETCH, op, addr, 0);
      r.key_id = 256 + log_sequence % 256;
      log_sequence++;
      refm.log_writing[log_line] = 1;
      refm.log_written(log_line, line);
      log_writes.push_back(r);
    end else begin
      id = take_id(2, 128);
      if (id < 0) return null;
      r = make(pb_pkg::LANE_PREFETCH, op, addr, id);
      if (op == pb_pkg::RQ_LOG_READ && refm.log_mem.exists(log_line)) r.log_values.push_back(refm.log_mem[log_line]);
    end
    r.req.demand = demand;
    r.req.stream_start = stream_start;
    r.req.log_line = log_line;
    r.line = line;
    low_count++;
    if (op == pb_pkg::RQ_PREFETCH) prefetch_killed[addr] = 0;
    else log_busy[log_line] = 1;
    refm.req_queued(r);
    low_queue.push_back(r);
    return r;
  endfunction

  function pb_tb_req prefetch(pb_pkg::pb_line_addr_t addr, bit stream_start = 0, bit demand = 0);
    return low_op(pb_pkg::RQ_PREFETCH, addr, '0, '0, stream_start, demand);
  endfunction

  function pb_tb_req log_write(pb_pkg::pb_log_line_t log_line, pb_pkg::pb_line_t line);
    return low_op(pb_pkg::RQ_LOG_WRITE, '0, log_line, line);
  endfunction

  function pb_tb_req log_read(pb_pkg::pb_log_line_t log_line, bit stream_start = 0);
    return low_op(pb_pkg::RQ_LOG_READ, '0, log_line, '0, stream_start);
  endfunction

  // Store into an owned line
  function bit write(pb_pkg::pb_line_addr_t addr);
    pb_pkg::pb_line_t line;
    int granule;
    if (!holds_writable(addr)) return 0;
    refm.check_exclusive(core, addr, "store");
    line = ddata[addr];
    granule = $urandom_range(pb_pkg::GRANULES_PER_LINE - 1);
    line.data[granule*64+:64] = {$urandom, $urandom};
    line.poison[granule] = 0;
    ddata[addr] = line;
    dstate[addr] = DS_M;
    refm.set_golden(addr, line, $sformatf("store by core %0d", core));
    sent["store"]++;
    return 1;
  endfunction

  // Silent drop of a clean line
  function void drop_clean(pb_pkg::pb_line_addr_t addr);
    if (state_of(addr) inside {DS_S, DS_E}) begin
      dstate.delete(addr);
      ddata.delete(addr);
    end
  endfunction

  // Random traffic for one cycle
  function void random_step();
    pb_pkg::pb_line_addr_t addr;
    if (!traffic || pool.size() == 0) return;

    // Fetch a line that is not in the L1-I
    if ($urandom_range(99) < knobs.fetch_rate && fetch_count < knobs.fetch_outstanding) begin
      addr = pool[$urandom_range(pool.size() - 1)];
      if (!fetch_busy.exists(addr) && !icache.exists(addr)) begin
        pb_pkg::pb_line_addr_t victim;
        bit victim_valid;
        victim_valid = 0;
        victim = '0;
        // Name no victim whose own fetch is still outstanding, which a real L1-I never holds
        if (icache.size() > 0 && $urandom_range(99) < knobs.victim_rate) begin
          void'(icache.first(victim));
          victim_valid = victim != addr && !fetch_busy.exists(victim);
        end
        void'(fetch(addr, $urandom_range(3) != 0, victim_valid, victim));
      end
    end

    // Load or store miss, upgrade or eviction
    if ($urandom_range(99) < knobs.data_rate && data_count < knobs.data_outstanding) begin
      addr = pool[$urandom_range(pool.size() - 1)];
      if (!data_busy.exists(addr) && !wb_data.exists(addr)) begin
        case (state_of(addr))
          DS_I: void'(data_op($urandom_range(1) != 0 ? pb_pkg::RQ_READ_SHARED : pb_pkg::RQ_READ_UNIQUE, addr));
          DS_S: void'(data_op(pb_pkg::RQ_UPGRADE, addr));
          DS_E: drop_clean(addr);
          DS_M: void'(data_op(pb_pkg::RQ_WRITEBACK, addr));
          default: ;
        endcase
      end
    end

    // Cache-block operation on a line this core does not hold dirty
    if ($urandom_range(999) < knobs.cmo_rate && data_count < knobs.data_outstanding) begin
      addr = pool[$urandom_range(pool.size() - 1)];
      if (!data_busy.exists(addr) && !wb_data.exists(addr) && state_of(addr) != DS_M) begin
        drop_clean(addr);
        case ($urandom_range(2))
          0: void'(data_op(pb_pkg::RQ_CBO_CLEAN, addr));
          1: void'(data_op(pb_pkg::RQ_CBO_FLUSH, addr));
          default: void'(data_op(pb_pkg::RQ_CBO_INVAL, addr));
        endcase
      end
    end

    // Prefetch into the SVB
    if ($urandom_range(99) < knobs.prefetch_rate && low_count < knobs.low_outstanding) begin
      addr = pool[$urandom_range(pool.size() - 1)];
      if (!prefetch_killed.exists(addr) && !svb.exists(addr)) begin
        void'(prefetch(addr, knobs.victim_rate > 0 && $urandom_range(3) == 0));
      end
    end

    // Log write to a line of this core's share, or read of a line already written
    if ($urandom_range(999) < knobs.log_rate && low_count < knobs.low_outstanding && log_pool.size() > 0) begin
      int index;
      pb_pkg::pb_log_line_t log_line;
      index = $urandom_range(log_pool.size() - 1);
      log_line = log_pool[index];
      if (!log_busy.exists(log_line) && !refm.log_writing.exists(log_line)) begin
        if ($urandom_range(1) != 0 && index % pb_pkg::NUM_CORES == core) void'(log_write(log_line, pb_tb_line::random_value()));
        else if (refm.log_mem.exists(log_line) || !refm.log_way_enabled(log_line)) begin
          void'(log_read(log_line, knobs.victim_rate > 0 && $urandom_range(3) == 0));
        end
      end
    end

    // Store into an owned line
    if ($urandom_range(99) < knobs.write_rate) begin
      addr = pool[$urandom_range(pool.size() - 1)];
      if (!data_busy.exists(addr)) void'(write(addr));
    end

    // Silent evictions of clean lines
    if ($urandom_range(99) < knobs.drop_rate) begin
      addr = pool[$urandom_range(pool.size() - 1)];
      case ($urandom_range(2))
        0: if (!data_busy.exists(addr)) drop_clean(addr);
        1: begin
          if (icache.exists(addr) && !fetch_busy.exists(addr) && $urandom_range(1) != 0) begin
            void'(notice(addr));
          end
          else if (icache.exists(addr)) icache.delete(addr);
        end
        default: if (svb.exists(addr)) svb.delete(addr);
      endcase
    end
  endfunction

  // Drive this core's inputs for the next clock edge
  function void drive();
    vif.i_fetch_valid[core] = fetch_queue.size() > 0;
    vif.i_fetch_req[core] = fetch_queue.size() > 0 ? fetch_queue[0].req : '0;
    vif.i_data_valid[core] = data_queue.size() > 0 && !(hold_writeback && data_queue[0].req.op == pb_pkg::RQ_WRITEBACK);
    vif.i_data_req[core] = data_queue.size() > 0 ? data_queue[0].req : '0;
    vif.i_data_line[core] = data_queue.size() > 0 ? data_queue[0].line : '0;
    vif.i_low_valid[core] = low_queue.size() > 0;
    vif.i_low_req[core] = low_queue.size() > 0 ? low_queue[0].req : '0;
    vif.i_low_line[core] = low_queue.size() > 0 ? low_queue[0].line : '0;

    // Lane backpressure in bursts
    for (int lane = 0; lane < pb_pkg::NUM_LANES; lane++) begin
      if (lane_stall_left[lane] > 0) lane_stall_left[lane]--;
      else if ($urandom_range(99) < knobs.lane_stall) lane_stall_left[lane] = $urandom_range(12, 1);
      vif.i_lane_ready[core][lane] = lane_stall_left[lane] == 0;
    end

    // Snoop answers whose delay has passed, one per cycle
    vif.i_snoop_rsp_valid[core] = 0;
    vif.i_snoop_rsp[core] = '0;
    for (int i = 0; i < snoop_answers.size(); i++) begin
      if (snoop_answers[i].due <= pb_tb_log::cycle) begin
        vif.i_snoop_rsp_valid[core] = 1;
        vif.i_snoop_rsp[core] = snoop_answers[i].rsp;
        snoop_answers.delete(i);
        break;
      end
    end
  endfunction

  // Sample this core's handshakes at the coming clock edge
  function void sample();
    if (vif.i_fetch_valid[core] && vif.o_fetch_ready[core] === 1) accept(fetch_queue.pop_front());
    if (vif.i_data_valid[core] && vif.o_data_ready[core] === 1) accept(data_queue.pop_front());
    if (vif.i_low_valid[core] && vif.o_low_ready[core] === 1) accept(low_queue.pop_front());
    for (int lane = 0; lane < pb_pkg::NUM_LANES; lane++) begin
      if (vif.o_lane_valid[core][lane] === 1 && vif.i_lane_ready[core][lane]) lane_beat(lane, vif.o_lane_beat[core][lane]);
      else if (vif.o_lane_valid[core][lane] === 1) begin
        pb_pkg::pb_lane_beat_t held;
        held = vif.o_lane_beat[core][lane];
        pb_tb_log::debug($sformatf("core %0d lane %0d: held %s id %0d line %h tracker %0d grant %0d idx %h bad %0d beat %0d last %0d data %h poison %h",
                                   core, lane, held.kind.name(), held.id, held.addr, held.tracker, held.grant, held.idx_ptr, held.log_bad,
                                   held.beat, held.last, held.data[63:0], held.poison));
      end
    end
  endfunction

  local function void accept(pb_tb_req r);
    pb_tb_log::debug($sformatf("core %0d: %s id %0d line %h log line %0d accepted", core, r.req.op.name(), r.req.id, r.req.addr, r.req.log_line));
    r.accepted = 1;
    r.accepted_at = pb_tb_log::cycle;
  endfunction

  // One beat out of a lane
  function void lane_beat(int lane, pb_pkg::pb_lane_beat_t b);
    pb_tb_req r;
    string where;
    where = $sformatf("core %0d lane %0d", core, lane);
    pb_tb_log::debug($sformatf("%s: %s id %0d line %h beat %0d grant %s tracker %0d poison %h", where, b.kind.name(), b.id, b.addr,
                               b.beat, b.grant.name(), b.tracker, b.poison));

    // Keep the two beats of a line together
    if (lane_mid[lane]) begin
      if (b.beat !== 1'b1 || b.kind != lane_first[lane].kind || b.id != lane_first[lane].id) begin
        pb_tb_log::error($sformatf("%s: beat 1 of %s id %0d expected, %s id %0d beat %0d came", where,
                                   lane_first[lane].kind.name(), lane_first[lane].id, b.kind.name(), b.id, b.beat));
        lane_mid[lane] = 0;
        return;
      end
      lane_mid[lane] = 0;
    end

    // Snoops
    if (b.kind inside {pb_pkg::LB_INVALIDATE_I, pb_pkg::LB_SNOOP_SHARED, pb_pkg::LB_SNOOP_INV_D}) begin
      if ((b.kind == pb_pkg::LB_INVALIDATE_I) != (lane == pb_pkg::LANE_FETCH) ||
          (b.kind != pb_pkg::LB_INVALIDATE_I && lane != pb_pkg::LANE_DATA)) begin
        pb_tb_log::error($sformatf("%s: snoop %s on the wrong lane", where, b.kind.name()));
      end
      if (b.last !== 1'b1) pb_tb_log::error($sformatf("%s: snoop %s without last", where, b.kind.name()));
      snoop(b);
      return;
    end

    // Index pointer sent ahead of a demand fetch's data
    if (b.kind == pb_pkg::LB_POINTER) begin
      if (lane != pb_pkg::LANE_PREFETCH || b.last !== 1'b1 || b.beat !== 1'b0) begin
        pb_tb_log::error($sformatf("%s: early pointer off the prefetch lane or not one beat", where));
      end
      early_pointer(b, where);
      return;
    end

    // Responses
    if (b.kind == pb_pkg::LB_LOG_ACK) r = log_writes.size() > 0 ? log_writes[0] : null;
    else r = refm.req_find(core, lane, int'(b.id));
    if (r == null || !r.accepted) begin
      pb_tb_log::error($sformatf("%s: %s id %0d beat %0d answers no request in flight", where, b.kind.name(), b.id, b.beat));
      return;
    end
    if (!kind_fits(r.req.op, b.kind)) begin
      pb_tb_log::error($sformatf("%s: %s answers %s id %0d", where, b.kind.name(), r.req.op.name(), b.id));
    end
    if (r.req.op != pb_pkg::RQ_LOG_READ && r.req.op != pb_pkg::RQ_LOG_WRITE && b.addr !== r.req.addr) begin
      pb_tb_log::error($sformatf("%s: %s id %0d carries line %h, request was for %h", where, b.kind.name(), b.id, b.addr, r.req.addr));
    end
    if (b.kind inside {pb_pkg::LB_FETCH_DATA, pb_pkg::LB_PREFETCH_DATA, pb_pkg::LB_LOG_DATA, pb_pkg::LB_DATA}) begin
      if (b.beat === 1'b0) begin
        if (b.last !== 1'b0) pb_tb_log::error($sformatf("%s: beat 0 of %s marked last", where, b.kind.name()));
        if (b.kind == pb_pkg::LB_FETCH_DATA) last_fetch_beat0 = pb_tb_log::cycle;
        r.rsp_line.data[255:0] = b.data;
        r.rsp_line.poison[3:0] = b.poison;
        r.rsp_grant = b.grant;
        r.rsp_idx = b.idx_ptr;
        r.rsp_log_bad = b.log_bad;
        lane_mid[lane] = 1;
        lane_first[lane] = b;
        first_beat(r, b);
        return;
      end
      if (b.last !== 1'b1) pb_tb_log::error($sformatf("%s: beat 1 of %s not marked last", where, b.kind.name()));
      r.rsp_line.data[511:256] = b.data;
      r.rsp_line.poison[7:4] = b.poison;
      if (b.log_bad) r.rsp_log_bad = 1;
    end else begin
      if (b.last !== 1'b1 || b.beat !== 1'b0) pb_tb_log::error($sformatf("%s: one-beat %s not beat 0 with last", where, b.kind.name()));
      r.rsp_grant = b.grant;
    end
    complete(r, b.kind);
  endfunction

  // Exactly one of the early beat and the fetch data carries a demand fetch's pointer
  local function void early_pointer(pb_pkg::pb_lane_beat_t b, string where);
    pb_tb_req r;
    r = refm.req_find(core, pb_pkg::LANE_FETCH, int'(b.id));
    if (r != null && (r.req.op != pb_pkg::RQ_FETCH || r.req.addr != b.addr || !r.accepted)) r = null;
    if (r == null && last_fetch.exists(int'(b.id)) && last_fetch[int'(b.id)].req.addr == b.addr) r = last_fetch[int'(b.id)];
    if (r == null) begin
      pb_tb_log::error($sformatf("%s: early pointer id %0d line %h answers no fetch", where, b.id, b.addr));
      return;
    end
    if (!r.req.demand) pb_tb_log::error($sformatf("%s: early pointer of a next-line fetch of line %h", where, b.addr));
    if (r.early_seen) pb_tb_log::error($sformatf("%s: second early pointer of the fetch of line %h", where, b.addr));
    if (!b.idx_ptr.valid || !refm.index_known(b.addr, b.idx_ptr)) begin
      pb_tb_log::error($sformatf("%s: early pointer %h was never sent for line %h", where, b.idx_ptr, b.addr));
    end
    if (r.done_at >= 0 && r.rsp_idx.valid) begin
      pb_tb_log::error($sformatf("%s: both the data and the early beat carried the pointer of line %h", where, b.addr));
    end
    r.early_seen = 1;
    r.early_idx = b.idx_ptr;
    r.early_at = pb_tb_log::cycle;
  endfunction

  local function bit kind_fits(pb_pkg::pb_req_op_e op, pb_pkg::pb_lane_kind_e kind);
    case (op)
      pb_pkg::RQ_FETCH: return kind == pb_pkg::LB_FETCH_DATA;
      pb_pkg::RQ_READ_SHARED, pb_pkg::RQ_READ_UNIQUE: return kind == pb_pkg::LB_DATA;
      pb_pkg::RQ_UPGRADE: return kind inside {pb_pkg::LB_DATA, pb_pkg::LB_ACK};
      pb_pkg::RQ_WRITEBACK, pb_pkg::RQ_CBO_CLEAN, pb_pkg::RQ_CBO_FLUSH, pb_pkg::RQ_CBO_INVAL:
      return kind == pb_pkg::LB_ACK;
      pb_pkg::RQ_PREFETCH: return kind inside {pb_pkg::LB_PREFETCH_DATA, pb_pkg::LB_PREFETCH_DROP, pb_pkg::LB_PREFETCH_SKIP};
      pb_pkg::RQ_LOG_READ: return kind == pb_pkg::LB_LOG_DATA;
      pb_pkg::RQ_LOG_WRITE: return kind == pb_pkg::LB_LOG_ACK;
      default: return 0;
    endcase
  endfunction

  // The bank has decided by the time beat 0 leaves, so presence bookkeeping starts here
  local function void first_beat(pb_tb_req r, pb_pkg::pb_lane_beat_t b);
    r.beat0_at = pb_tb_log::cycle;
    case (b.kind)
      pb_pkg::LB_FETCH_DATA: refm.note_instr(core, r.req.addr);
      pb_pkg::LB_PREFETCH_DATA: refm.note_instr(core, r.req.addr);
      pb_pkg::LB_DATA: refm.note_grant(core, r.req.addr, b.grant);
      default: ;
    endcase
  endfunction

  // Whole answer received
  local function void complete(pb_tb_req r, pb_pkg::pb_lane_kind_e kind);
    pb_pkg::pb_line_addr_t addr;
    string who;
    addr = r.req.addr;
    who = $sformatf("core %0d %s id %0d", core, r.req.op.name(), r.req.id);
    got[kind.name()]++;
    r.rsp_kind = kind;
    r.done_at = pb_tb_log::cycle;
    if (r.beat0_at < 0) r.beat0_at = pb_tb_log::cycle;
    case (r.req.op)
      pb_pkg::RQ_FETCH: begin
        refm.check_value(who, addr, r.rsp_line);
        if (r.rsp_idx.valid && !refm.index_known(addr, r.rsp_idx)) begin
          pb_tb_log::error($sformatf("%s: index pointer %h was never sent for line %h", who, r.rsp_idx, addr));
        end
        if (!r.req.demand && r.rsp_idx.valid) pb_tb_log::error($sformatf("%s: index pointer returned on a next-line fetch", who));
        if (r.early_seen && r.rsp_idx.valid) pb_tb_log::error($sformatf("%s: both the data and the early beat carried the pointer", who));
        last_fetch[int'(r.req.id)] = r;
        icache[addr] = 1;
        fetch_busy.delete(addr);
        id_used[0][int'(r.req.id)] = 0;
        fetch_count--;
      end

      pb_pkg::RQ_READ_SHARED, pb_pkg::RQ_READ_UNIQUE, pb_pkg::RQ_UPGRADE: begin
        if (r.rsp_grant != pb_pkg::GRANT_UNIQUE && !(r.req.op == pb_pkg::RQ_READ_SHARED && r.rsp_grant == pb_pkg::GRANT_SHARED)) begin
          pb_tb_log::error($sformatf("%s: grant %s is not allowed", who, r.rsp_grant.name()));
        end
        if (kind == pb_pkg::LB_ACK) begin
          refm.note_grant(core, addr, r.rsp_grant);
          if (state_of(addr) != DS_S) begin
            pb_tb_log::error($sformatf("%s: acknowledged without data but the core no longer holds the line (%s)", who, state_of(addr).name()));
          end
        end else begin
          refm.check_value(who, addr, r.rsp_line);
          ddata[addr] = r.rsp_line;
        end
        if (r.rsp_grant == pb_pkg::GRANT_UNIQUE) begin
          refm.check_exclusive(core, addr, "Unique grant");
          dstate[addr] = DS_E;
        end else begin
          dstate[addr] = DS_S;
        end
        if (traffic && r.rsp_grant == pb_pkg::GRANT_UNIQUE && $urandom_range(99) < knobs.write_rate * 4) void'(write(addr));
        release_data(r);
      end

      pb_pkg::RQ_WRITEBACK: begin
        if (r.rsp_grant != pb_pkg::GRANT_NONE) pb_tb_log::error($sformatf("%s: grant %s on a WriteBack", who, r.rsp_grant.name()));
        wb_data.delete(addr);
        wb_stale.delete(addr);
        release_data(r);
      end

      pb_pkg::RQ_CBO_CLEAN, pb_pkg::RQ_CBO_FLUSH, pb_pkg::RQ_CBO_INVAL: begin
        if (r.rsp_grant != pb_pkg::GRANT_NONE) pb_tb_log::error($sformatf("%s: grant %s on a CMO", who, r.rsp_grant.name()));
        if (refm.fabric.cmo_count(addr) <= r.cmo_mark) pb_tb_log::error($sformatf("%s: answered before any fabric CMO on the line completed", who));
        release_data(r);
      end

      pb_pkg::RQ_PREFETCH: begin
        if (kind == pb_pkg::LB_PREFETCH_SKIP) refm.check_skip(core, r);
        if (kind == pb_pkg::LB_PREFETCH_DATA) begin
          if (prefetch_killed.exists(addr) && !prefetch_killed[addr]) begin
            refm.check_value(who, addr, r.rsp_line);
            svb[addr] = 1;
          end
        end
        prefetch_killed.delete(addr);
        if (promote_pending.exists(addr)) promote_pending.delete(addr);
        release_low(r);
      end

      pb_pkg::RQ_LOG_WRITE: begin
        refm.log_writing.delete(r.req.log_line);
        refm.log_mem[r.req.log_line] = r.line;
        if (!refm.log_way_enabled(r.req.log_line)) refm.log_mem.delete(r.req.log_line);
        release_low(r);
      end

      pb_pkg::RQ_LOG_READ: begin
        if (!refm.log_way_enabled(r.req.log_line)) begin
          if (!r.rsp_log_bad) pb_tb_log::error($sformatf("%s: log line %0d is not in a log way but log_bad is clear", who, r.req.log_line));
        end else if (r.log_values.size() > 0) begin
          bit matched;
          matched = 0;
          foreach (r.log_values[i]) if (r.rsp_line.data === r.log_values[i].data) matched = 1;
          if (r.rsp_log_bad) pb_tb_log::error($sformatf("%s: log line %0d reported bad", who, r.req.log_line));
          else if (!matched) pb_tb_log::error($sformatf("%s: log line %0d differs from every write it could see", who, r.req.log_line));
        end
        release_low(r);
      end

      default: pb_tb_log::error($sformatf("%s: answer for an operation the testbench never sends", who));
    endcase
    refm.req_done(r);
  endfunction

  local function void release_data(pb_tb_req r);
    data_busy.delete(r.req.addr);
    id_used[1][int'(r.req.id)] = 0;
    data_count--;
  endfunction

  local function void release_low(pb_tb_req r);
    if (r.req.op != pb_pkg::RQ_PREFETCH) log_busy.delete(r.req.log_line);
    if (r.req.op == pb_pkg::RQ_LOG_WRITE) void'(log_writes.pop_front());
    else id_used[2][int'(r.req.id)] = 0;
    low_count--;
  endfunction

  // Snoop from a tracker: apply it in lane order, answer after a delay
  function void snoop(pb_pkg::pb_lane_beat_t b);
    pb_pkg::pb_bank_snoop_rsp_t rsp;
    snoop_answer_t answer;
    pb_pkg::pb_line_addr_t addr;
    addr = b.addr;
    refm.check_snoop(core, b.kind, addr);
    got[b.kind.name()]++;
    rsp = '0;
    rsp.core = pb_pkg::pb_core_t'(core);
    rsp.tracker = b.tracker;
    if (b.kind != pb_pkg::LB_INVALIDATE_I && wb_data.exists(addr)) begin
      if (wb_stale[addr]) second_snoops++;
      else writeback_snoops++;
    end
    case (b.kind)
      pb_pkg::LB_INVALIDATE_I: rsp.kind = pb_pkg::SNP_INVALIDATE_I;
      pb_pkg::LB_SNOOP_SHARED: rsp.kind = pb_pkg::SNP_SHARED;
      default: rsp.kind = pb_pkg::SNP_INVALIDATE_D;
    endcase
    case (b.kind)
      pb_pkg::LB_INVALIDATE_I: begin
        icache.delete(addr);
        svb.delete(addr);
        if (prefetch_killed.exists(addr)) prefetch_killed[addr] = 1;
      end
      pb_pkg::LB_SNOOP_SHARED: begin
        if (wb_data.exists(addr) && !wb_stale[addr]) begin
          rsp.has_data = 1;
          rsp.line = wb_data[addr];
          wb_stale[addr] = 1;
        end else if (state_of(addr) == DS_M) begin
          rsp.has_data = 1;
          rsp.line = ddata[addr];
        end
        if (state_of(addr) inside {DS_E, DS_M}) dstate[addr] = DS_S;
      end
      default: begin
        if (wb_data.exists(addr) && !wb_stale[addr]) begin
          rsp.has_data = 1;
          rsp.line = wb_data[addr];
          wb_stale[addr] = 1;
        end else if (state_of(addr) == DS_M) begin
          rsp.has_data = 1;
          rsp.line = ddata[addr];
        end
        dstate.delete(addr);
        ddata.delete(addr);
      end
    endcase
    answer.due = pb_tb_log::cycle + $urandom_range(knobs.snoop_rsp_max, knobs.snoop_rsp_min);
    pb_tb_log::debug($sformatf("core %0d: answers %s of line %h tracker %0d with data %0d at %0d", core, b.kind.name(), addr, b.tracker,
                               rsp.has_data, answer.due));
    answer.rsp = rsp;
    snoop_answers.push_back(answer);
  endfunction

  // Reset: every copy and every request is gone
  function void on_reset();
    dstate.delete();
    ddata.delete();
    wb_data.delete();
    wb_stale.delete();
    icache.delete();
    svb.delete();
    prefetch_killed.delete();
    fetch_busy.delete();
    data_busy.delete();
    log_busy.delete();
    fetch_queue.delete();
    data_queue.delete();
    low_queue.delete();
    log_writes.delete();
    foreach (id_used[channel, id]) id_used[channel][id] = 0;
    fetch_count = 0;
    data_count = 0;
    low_count = 0;
    foreach (lane_mid[i]) lane_mid[i] = 0;
    snoop_answers.delete();
    promote_pending.delete();
  endfunction
endclass
