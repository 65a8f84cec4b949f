// Home, memory and another agent on the fabric

class pb_top_fabric;
  localparam int READY_BOUND = 2000;
  typedef enum {
    DIR_I,
    DIR_S,
    DIR_OWNER
  } dir_e;

  // Steps of a transaction from the block
  typedef enum {
    STEP_WAIT,
    STEP_DATA,
    STEP_ACK,
    STEP_WRITE,
    STEP_COMP
  } step_e;

  typedef struct {
    pb_fab_req_t req;
    longint accepted;
    step_e step;
    int beats;
    pb_line_t data;
    bit late;
    longint data_done;
  } txn_t;

  // A write, Evict or maintenance request whose completion the block has taken
  typedef struct {
    pb_line_addr_t addr;
    pb_fab_req_op_e op;
    pb_fab_id_t id;
    longint accepted;
    longint data_done;
    longint completed;
  } closed_t;

  // Operation of the other agent, with its snoop to the block
  typedef struct {
    pb_line_addr_t addr;
    bit write;
    bit poison;
    bit snooped;
    pb_fab_snoop_op_e op;
    dir_e dir_before;
    bit delivered;
    longint sent;
    bit answered;
    bit has_data;
    bit kept_shared;
    int beats;
    pb_line_t data;
    bit late;
  } ext_t;

  typedef struct {
    pb_fab_data_in_t beat;
    longint due;
  } din_job_t;

  typedef struct {
    pb_fab_comp_t comp;
    longint due;
  } comp_job_t;

  typedef struct {
    pb_fab_snoop_t snoop;
    longint due;
  } snoop_job_t;

  // A completion sent a number of cycles before or after one read data beat
  typedef struct {
    pb_fab_id_t din_id;
    bit beat;
    int offset;
    pb_fab_id_t comp_id;
    bit comp_sent;
  } tie_t;

  pb_top_cfg cfg;
  pb_top_ref ref_model;
  virtual pb_l2_fab_if vif;
  longint now;
  bit in_reset;
  bit opened;

  // Home state
  pb_line_t mem[pb_line_addr_t];
  dir_e dir[pb_line_addr_t];
  bit ext_copy[pb_line_addr_t];
  bit locked[pb_line_addr_t];
  longint last_read[pb_line_addr_t];
  longint read_times[pb_line_addr_t][$];
  int prefetch_reads;

  // Operations of the other agent asked for by a test
  pb_line_addr_t ext_asked[$];
  bit ext_asked_write[$];

  // Transactions of the block and of the other agent
  txn_t txns[int];
  int txn_by_line[pb_line_addr_t];
  int wait_list[$];
  ext_t ext[int];
  int ext_next_id;

  // Read data and completions owed for IDs the block no longer has
  int stray_acks[int];
  pb_fab_id_t reset_reads[$];
  pb_fab_id_t reset_writes[$];

  // Channels toward the block
  din_job_t din_q[$];
  comp_job_t comp_q[$];
  snoop_job_t snoop_q[$];
  tie_t ties[$];
  bit din_valid;
  pb_fab_data_in_t din;
  bit comp_valid;
  pb_fab_comp_t comp;
  bit snp_valid;
  pb_fab_snoop_t snp;
  bit req_ready;
  bit dout_ready;
  bit rsp_ready;
  bit hold;

  // Readies held low by a test until these cycles, or from the request of one line on
  longint req_held_until;
  longint dout_held_until;
  longint rsp_held_until;
  bit hold_armed;
  pb_line_addr_t hold_line;
  bit hold_request;
  bit hold_data_out;
  int hold_cycles;

  // Completed transactions, kept only when a test asks for them
  bit keep_closed;
  closed_t closed[$];

  // Cycles with a WriteBack or Evict of the block open, and the longest run without one
  longint write_open_cycles;
  longint write_idle_run;
  longint write_idle_max;

  // Cycles each inbound transfer has waited for the ready of the block
  int din_waited;
  int comp_waited;
  int snp_waited;

  // Counts
  int errors;
  longint cycles_counted;
  longint dout_beats;
  longint din_beats;
  int requests[pb_fab_req_op_e];
  int request_count;
  int ext_ops;
  int ext_snoops;
  int stale_writes;

  function new(pb_top_cfg cfg, pb_top_ref ref_model, virtual pb_l2_fab_if vif);
    this.cfg = cfg;
    this.ref_model = ref_model;
    this.vif = vif;
    reset();
  endfunction

  function void fail(string text);
    errors++;
    $display("ERROR [fabric] cycle %0d: %s", now, text);
  endfunction

  function pb_line_t memory_value(pb_line_addr_t addr);
    return mem.exists(addr) ? mem[addr] : pb_top_initial_line(cfg.seed, addr);
  endfunction

  function int requests_of(pb_fab_req_op_e op);
    return requests.exists(op) ? requests[op] : 0;
  endfunction

  function dir_e dir_of(pb_line_addr_t addr);
    return dir.exists(addr) ? dir[addr] : DIR_I;
  endfunction

  // A fabric read of the line was accepted between t0 and t1
  function bit read_between(pb_line_addr_t addr, longint t0, longint t1);
    return last_read.exists(addr) && last_read[addr] >= t0 && last_read[addr] <= t1;
  endfunction

  // The endpoint is reset with the block and forgets every transaction
  function void reset();
    reset_reads.delete();
    reset_writes.delete();
    foreach (txns[id]) begin
      if (txns[id].req.op inside {FREQ_READ_SHARED, FREQ_READ_UNIQUE}) begin
        if (txns[id].step inside {STEP_WAIT, STEP_DATA}) reset_reads.push_back(pb_fab_id_t'(id));
      end else begin
        reset_writes.push_back(pb_fab_id_t'(id));
      end
    end
    txns.delete();
    txn_by_line.delete();
    wait_list.delete();
    ext.delete();
    ext_asked.delete();
    ext_asked_write.delete();
    locked.delete();
    stray_acks.delete();
    dir.delete();
    ext_copy.delete();
    din_q.delete();
    comp_q.delete();
    snoop_q.delete();
    ties.delete();
    din_valid = 0;
    comp_valid = 0;
    snp_valid = 0;
    din_waited = 0;
    comp_waited = 0;
    snp_waited = 0;
    din = '0;
    comp = '0;
    snp = '0;
    req_ready = 0;
    dout_ready = 0;
    rsp_ready = 0;
  endfunction

  function bit idle();
    return txns.size() == 0 && ext.size() == 0 && ext_asked.size() == 0 && din_q.size() == 0 && comp_q.size() == 0
        && snoop_q.size() == 0 && !din_valid && !comp_valid && !snp_valid && stray_acks.size() == 0
        && ties.size() == 0;
  endfunction

  // Queue an outbound item in order of its due cycle
  function void push_din(pb_fab_data_in_t beat, longint due);
    din_job_t job;
    int at;
    job.beat = beat;
    job.due = due;
    at = din_q.size();
    while (at > 0 && din_q[at-1].due > due) at--;
    din_q.insert(at, job);
  endfunction

  function void push_comp(pb_fab_id_t id, longint due);
    comp_job_t job;
    int at;
    job.comp.id = id;
    job.due = due;
    at = comp_q.size();
    while (at > 0 && comp_q[at-1].due > due) at--;
    comp_q.insert(at, job);
  endfunction

  function longint latency(int low, int high);
    return now + longint'($urandom_range(high, low));
  endfunction

  // Two read data beats for an ID with no live transaction, which the block owes one CompAck
  function void push_stray_read(pb_fab_id_t id, longint due);
    pb_fab_data_in_t beat;
    beat = '0;
    beat.id = id;
    beat.state = FST_SHARED;
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      beat.beat = b[0];
      beat.data = {8{$urandom()}};
      push_din(beat, due);
    end
    if (stray_acks.exists(int'(id))) stray_acks[int'(id)]++;
    else stray_acks[int'(id)] = 1;
  endfunction

  // Send a completion some cycles from the transfer of one read data beat, before it when the
  // offset is negative. The beat's ID is matched when the beat is about to be driven.
  function void tie_comp(pb_fab_id_t din_id, bit beat, int offset, pb_fab_id_t comp_id);
    tie_t tie;
    tie.din_id = din_id;
    tie.beat = beat;
    tie.offset = offset;
    tie.comp_id = comp_id;
    tie.comp_sent = 0;
    ties.push_back(tie);
  endfunction

  function int tie_of(pb_fab_data_in_t beat);
    foreach (ties[i]) begin
      if (ties[i].din_id == beat.id && ties[i].beat == beat.beat) return i;
    end
    return -1;
  endfunction

  // Queue a tied completion, which must name no live transaction
  function void send_tied(int tie, longint due);
    if (txns.exists(int'(ties[tie].comp_id)))
      fail($sformatf("tied completion ID %0h names a live transaction", ties[tie].comp_id));
    push_comp(ties[tie].comp_id, due);
    ties[tie].comp_sent = 1;
  endfunction

  // Read data and completions for IDs that were live before a reset
  function void send_strays();
    foreach (reset_reads[i]) push_stray_read(reset_reads[i], latency(1, 10));
    foreach (reset_writes[i]) push_comp(reset_writes[i], latency(1, 10));
  endfunction

  // A request from the block
  function void accept(pb_fab_req_t req);
    txn_t txn;
    pb_txn_id_t id_fields;
    int id;
    id = int'(req.id);
    id_fields = pb_txn_id_t'(req.id[TXN_ID_W-1:0]);
    if (requests.exists(req.op)) requests[req.op]++;
    else requests[req.op] = 1;
    request_count++;
    if (txns.exists(id))
      fail($sformatf("request %s with ID %0h, which is still live", req.op.name(), req.id));
    if (txn_by_line.exists(req.addr)) begin
      fail($sformatf(
           "request %s for line %0h while ID %0h is still open on it",
           req.op.name(),
           req.addr,
           txn_by_line[req.addr]
           ));
    end
    if (id_fields.bank != pb_addr_bank(req.addr)) begin
      fail($sformatf(
           "request ID %0h names bank %0d for line %0h of bank %0d",
           req.id,
           id_fields.bank,
           req.addr,
           pb_addr_bank(
               req.addr
           )
           ));
    end
    if ((req.op inside {FREQ_WRITEBACK, FREQ_WRITE_CLEAN, FREQ_EVICT}) != (id_fields.slot == TXN_WRITEBACK)) begin
      fail($sformatf("request %s with ID %0h in the wrong slot", req.op.name(), req.id));
    end
    if (req.op inside {FREQ_READ_SHARED, FREQ_READ_UNIQUE}) begin
      last_read[req.addr] = now;
      read_times[req.addr].push_back(now);
    end
    if (req.prefetch) begin
      prefetch_reads++;
      if (req.op != FREQ_READ_SHARED) fail($sformatf("%s of line %0h has prefetch set", req.op.name(), req.addr));
      ref_model.streams.on_fabric_prefetch(req.addr, now);
    end
    cfg.note(
        req.addr, now, $sformatf(
        "fabric accepts %s ID %0h, home records %s", req.op.name(), req.id, dir_of(req.addr).name()
        ));
    txn.req = req;
    txn.accepted = now;
    txn.step = STEP_WAIT;
    txn.beats = 0;
    txn.data = '0;
    txn.late = 0;
    txn.data_done = -1;
    txns[id] = txn;
    txn_by_line[req.addr] = id;
    wait_list.push_back(id);
    if (hold_armed && req.addr == hold_line) begin
      hold_armed = 0;
      hold_ready(hold_request, hold_data_out, hold_cycles);
    end
  endfunction

  // A transaction gets its line and starts
  function void start(int id);
    pb_fab_req_t   req;
    pb_line_addr_t addr;
    req = txns[id].req;
    addr = req.addr;
    locked[addr] = 1;
    case (req.op)
      FREQ_READ_SHARED, FREQ_READ_UNIQUE: begin
        pb_fab_data_in_t beat;
        pb_line_t value;
        longint due;
        value = memory_value(addr);
        if (!ref_model.inval_pending.exists(addr)) begin
          if (!pb_top_line_matches(
                  ref_model.current(addr), value, ref_model.tolerates_poison(addr)
              )) begin
            fail($sformatf(
                 "memory of line %0h is stale when read: %s",
                 addr,
                 pb_top_line_diff(
                     ref_model.current(addr), value
                 )
                 ));
          end
        end
        cfg.note(addr, now, $sformatf(
                 "home serves %s with memory granule 0 %016h", req.op.name(), value.data[63:0]));
        beat = '0;
        beat.id = req.id;
        if (req.op == FREQ_READ_SHARED && (ext_copy.exists(
                addr
            ) || $urandom_range(
                99
            ) >= cfg.grant_unique_pct)) begin
          beat.state = FST_SHARED;
          dir[addr]  = DIR_S;
        end else begin
          beat.state = ($urandom_range(99) < cfg.grant_dirty_pct) ? FST_UNIQUE_DIRTY : FST_UNIQUE;
          dir[addr]  = DIR_OWNER;
          ext_copy.delete(addr);
        end
        due = latency(cfg.read_latency_min, cfg.read_latency_max);
        for (int b = 0; b < BEATS_PER_LINE; b++) begin
          beat.beat   = b[0];
          beat.data   = pb_top_beat_data(value, b);
          beat.poison = pb_top_beat_poison(value, b);
          push_din(beat, due);
          due += longint'(cfg.beat_gap_min) + longint'($urandom_range(cfg.beat_gap_max - cfg.beat_gap_min));
        end
        txns[id].step = STEP_DATA;
      end
      FREQ_WRITEBACK, FREQ_WRITE_CLEAN: begin
        txns[id].step = STEP_WRITE;
      end
      FREQ_EVICT: begin
        dir[addr] = DIR_I;
        complete(id);
      end
      FREQ_CLEAN_SHARED, FREQ_CLEAN_INVALID: begin
        check_memory(addr, $sformatf("memory after %s", req.op.name()));
        if (req.op == FREQ_CLEAN_INVALID) begin
          dir[addr] = DIR_I;
          ext_copy.delete(addr);
        end
        complete(id);
      end
      default: begin
        // MakeInvalid may lose modified data, so memory is the value from now on
        dir[addr] = DIR_I;
        ext_copy.delete(addr);
        if (memory_value(addr) != ref_model.current(addr)) begin
          ref_model.add_version(addr, memory_value(addr), now, "MakeInvalid");
        end
        complete(id);
      end
    endcase
  endfunction

  function void complete(int id);
    txns[id].step = STEP_COMP;
    push_comp(txns[id].req.id, latency(cfg.comp_latency_min, cfg.comp_latency_max));
  endfunction

  // Memory must hold the coherent value once the cluster gave the line up
  function void check_memory(pb_line_addr_t addr, string what);
    if (ref_model.inval_pending.exists(addr)) return;
    ref_model.check_current(addr, memory_value(addr), now, what);
  endfunction

  // Write data has arrived and the line is ours
  function void write(int id);
    pb_fab_req_t req;
    req = txns[id].req;
    cfg.note(req.addr, now, $sformatf(
             "%s data granule 0 %016h, home records %s",
             req.op.name(),
             txns[id].data.data[63:0],
             dir_of(
                 req.addr
             ).name()
             ));
    if (dir_of(req.addr) == DIR_OWNER) begin
      if (!ref_model.inval_pending.exists(req.addr)) begin
        ref_model.check_current(req.addr, txns[id].data, now, $sformatf("%s data", req.op.name()));
      end
      mem[req.addr] = txns[id].data;
      if (req.op == FREQ_WRITEBACK) dir[req.addr] = DIR_I;
    end else begin
      stale_writes++;
    end
    complete(id);
  endfunction

  // Start an operation of the other agent, asked for by a test or at random
  function void start_ext();
    pb_line_addr_t addr;
    if (ext.size() >= cfg.ext_outstanding_max) return;
    if (ext_asked.size() > 0) begin
      if (locked.exists(ext_asked[0])) return;
      launch_ext(ext_asked.pop_front(), ext_asked_write.pop_front(), 0);
      return;
    end
    if (cfg.ext_pool.size() == 0) return;
    if ($urandom_range(999) >= cfg.ext_rate) return;
    addr = cfg.ext_pool[$urandom_range(cfg.ext_pool.size()-1)];
    if (locked.exists(addr)) return;
    launch_ext(addr, $urandom_range(99) < cfg.ext_write_pct, $urandom_range(99) < cfg.ext_poison_pct);
  endfunction

  // A read or write by another cluster, snooping the block when the home records a copy
  function void ask_ext(pb_line_addr_t addr, bit write);
    ext_asked.push_back(addr);
    ext_asked_write.push_back(write);
  endfunction

  function void launch_ext(pb_line_addr_t addr, bit write, bit poison);
    ext_t op;
    int id;
    op.addr = addr;
    op.delivered = 0;
    op.sent = 0;
    op.answered = 0;
    op.has_data = 0;
    op.kept_shared = 0;
    op.beats = 0;
    op.data = '0;
    op.late = 0;
    op.write = write;
    op.poison = poison;
    op.dir_before = dir_of(addr);
    op.snooped = (op.write || op.poison) ? op.dir_before != DIR_I : op.dir_before == DIR_OWNER;
    if (!op.snooped && $urandom_range(99) < cfg.ext_spurious_pct) op.snooped = 1;
    op.op = (op.write || op.poison) ? FSNP_UNIQUE : FSNP_SHARED;
    locked[addr] = 1;
    ext_ops++;
    do begin
      id = ext_next_id;
      ext_next_id = (ext_next_id + 1) % 256;
    end while (ext.exists(
        id
    ));
    ext[id] = op;
    cfg.note(addr, now, $sformatf("agent starts a %s, snooped %0d", op.write ? "write" : "read", op.snooped));
    if (op.snooped) begin
      snoop_job_t job;
      job.snoop.id = id[FAB_ID_W-1:0];
      job.snoop.op = op.op;
      job.snoop.addr = addr;
      job.due = now + longint'($urandom_range(cfg.snoop_latency_max));
      snoop_q.push_back(job);
      ext_snoops++;
    end else begin
      finish_ext(id);
    end
  endfunction

  // The agent gets the line after the answer and its data
  function void finish_ext(int id);
    ext_t op;
    pb_line_addr_t addr;
    op   = ext[id];
    addr = op.addr;
    cfg.note(addr, now, $sformatf(
             "agent %s%s, home recorded %s, answer data %0d kept %0d",
             op.write ? "write" : "read",
             op.snooped ? " after a snoop" : "",
             op.dir_before.name(),
             op.has_data,
             op.kept_shared
             ));
    if (op.snooped) begin
      if (op.has_data) begin
        if (!ref_model.inval_pending.exists(addr)) begin
          ref_model.check_current(addr, op.data, now, "snoop data");
        end
        mem[addr] = op.data;
      end
      dir[addr] = (op.op == FSNP_SHARED && op.kept_shared) ? DIR_S : DIR_I;
    end
    if (op.write || op.poison) begin
      pb_line_t value;
      if (op.poison) begin
        value = memory_value(addr);
        value.poison[$urandom_range(GRANULES_PER_LINE-1)] = 1'b1;
      end else begin
        value = pb_top_random_line();
      end
      mem[addr] = value;
      ext_copy.delete(addr);
      ref_model.add_version(addr, value, now,
                            op.poison ? "poison by another agent" : "write by another agent");
    end else begin
      check_memory(addr, "memory read by another agent");
      ext_copy[addr] = 1;
    end
    locked.delete(addr);
    ext.delete(id);
  endfunction

  // Snoop answers and CompAcks
  function void on_rsp(pb_fab_rsp_out_t rsp);
    int id;
    id = int'(rsp.id);
    if (rsp.kind == FRSP_COMP_ACK) begin
      if (txns.exists(id))
        cfg.note(txns[id].req.addr, now, $sformatf("CompAck for ID %0h", rsp.id));
      if (txns.exists(id) && txns[id].step == STEP_ACK) begin
        locked.delete(txns[id].req.addr);
        txn_by_line.delete(txns[id].req.addr);
        txns.delete(id);
      end else if (stray_acks.exists(id)) begin
        stray_acks[id]--;
        if (stray_acks[id] == 0) stray_acks.delete(id);
      end else begin
        fail($sformatf("CompAck for ID %0h with no read data delivered", rsp.id));
      end
      return;
    end
    if (!ext.exists(id) || !ext[id].snooped || !ext[id].delivered || ext[id].answered) begin
      fail($sformatf("snoop response for ID %0h, which has no snoop outstanding", rsp.id));
      return;
    end
    ext[id].answered = 1;
    ext[id].has_data = rsp.has_data;
    ext[id].kept_shared = rsp.kept_shared;
    if (rsp.kept_shared && ext[id].op == FSNP_UNIQUE) begin
      fail($sformatf("SnoopUnique of line %0h answered with kept_shared", ext[id].addr));
    end
    if (rsp.kept_shared && ext[id].dir_before == DIR_I) begin
      fail($sformatf(
           "snoop of line %0h answered with kept_shared, but the home granted no copy", ext[id].addr
           ));
    end
    if (!rsp.has_data) finish_ext(id);
  endfunction

  // Write data and snoop data
  function void on_dout(pb_fab_data_out_t beat);
    int id;
    id = int'(beat.id);
    dout_beats++;
    if (beat.kind == FDAT_WRITE) begin
      if (!txns.exists(id) || !(txns[id].req.op inside {FREQ_WRITEBACK, FREQ_WRITE_CLEAN})) begin
        fail($sformatf(
             "write data beat %0d for ID %0h, which has no WriteBack or WriteClean",
             beat.beat,
             beat.id
             ));
        return;
      end
      if (txns[id].accepted >= now)
        fail($sformatf("write data of ID %0h in the cycle of its request", beat.id));
      if (int'(beat.beat) != txns[id].beats)
        fail($sformatf("write data beat %0d of ID %0h out of order", beat.beat, beat.id));
      pb_top_set_beat(txns[id].data, int'(beat.beat), beat.data, beat.poison);
      txns[id].beats++;
      if (txns[id].beats == BEATS_PER_LINE) txns[id].data_done = now;
      return;
    end
    if (!ext.exists(id) || !ext[id].answered || !ext[id].has_data) begin
      fail($sformatf(
           "snoop data beat %0d for ID %0h without a response with data", beat.beat, beat.id));
      return;
    end
    if (int'(beat.beat) != ext[id].beats)
      fail($sformatf("snoop data beat %0d of ID %0h out of order", beat.beat, beat.id));
    pb_top_set_beat(ext[id].data, int'(beat.beat), beat.data, beat.poison);
    ext[id].beats++;
    if (ext[id].beats == BEATS_PER_LINE) finish_ext(id);
  endfunction

  // Outbound transfers taken by the block
  function void on_din_taken(pb_fab_data_in_t beat);
    int id;
    id = int'(beat.id);
    din_beats++;
    if (txns.exists(id))
      cfg.note(txns[id].req.addr, now, $sformatf(
               "read data beat %0d of ID %0h taken", beat.beat, beat.id));
    if (beat.beat && txns.exists(id) && txns[id].step == STEP_DATA) txns[id].step = STEP_ACK;
  endfunction

  function void on_comp_taken(pb_fab_comp_t taken);
    int id;
    id = int'(taken.id);
    if (txns.exists(id) && txns[id].step == STEP_COMP) begin
      if (keep_closed) begin
        closed_t entry;
        entry.addr = txns[id].req.addr;
        entry.op = txns[id].req.op;
        entry.id = txns[id].req.id;
        entry.accepted = txns[id].accepted;
        entry.data_done = txns[id].data_done;
        entry.completed = now;
        closed.push_back(entry);
      end
      locked.delete(txns[id].req.addr);
      txn_by_line.delete(txns[id].req.addr);
      txns.delete(id);
    end
  endfunction

  function void watchdog();
    foreach (txns[id]) begin
      if (!txns[id].late && now - txns[id].accepted > longint'(cfg.watchdog)) begin
        txns[id].late = 1;
        fail($sformatf(
             "%s ID %0h of line %0h open since cycle %0d in step %s",
             txns[id].req.op.name(),
             id,
             txns[id].req.addr,
             txns[id].accepted,
             txns[id].step.name()
             ));
      end
    end
    foreach (ext[id]) begin
      if (!ext[id].late && ext[id].delivered && now - ext[id].sent > longint'(cfg.watchdog)) begin
        ext[id].late = 1;
        fail($sformatf(
             "snoop ID %0h of line %0h unanswered since cycle %0d", id, ext[id].addr, ext[id].sent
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
      opened = 0;
      return;
    end
    in_reset = 0;
    cycles_counted++;

    // The readies stay low through the initialization walk, which has no fixed length
    if (vif.o_fab_din_ready || vif.o_fab_comp_ready) opened = 1;

    // Transfers at this edge
    if (vif.i_fab_din_valid && vif.o_fab_din_ready) begin
      on_din_taken(vif.i_fab_din);
      din_valid  = 0;
      din_waited = 0;
    end
    if (vif.i_fab_comp_valid && vif.o_fab_comp_ready) begin
      on_comp_taken(vif.i_fab_comp);
      comp_valid  = 0;
      comp_waited = 0;
    end
    if (vif.i_fab_snp_valid && vif.o_fab_snp_ready) begin
      ext[int'(vif.i_fab_snp.id)].delivered = 1;
      ext[int'(vif.i_fab_snp.id)].sent = now;
      snp_valid = 0;
      snp_waited = 0;
    end
    if (vif.o_fab_rsp_valid && vif.i_fab_rsp_ready) on_rsp(vif.o_fab_rsp);
    if (vif.o_fab_dout_valid && vif.i_fab_dout_ready) on_dout(vif.o_fab_dout);
    if (vif.o_fab_req_valid && vif.i_fab_req_ready) accept(vif.o_fab_req);

    // Transactions that can go on
    for (int i = 0; i < wait_list.size(); i++) begin
      int id;
      id = wait_list[i];
      if (!locked.exists(txns[id].req.addr)) begin
        wait_list.delete(i);
        i--;
        start(id);
      end
    end
    foreach (txns[id]) begin
      if (txns[id].step == STEP_WRITE && txns[id].beats == BEATS_PER_LINE) write(id);
    end
    if (!hold) start_ext();
    if (writes_open() > 0) begin
      write_open_cycles++;
      write_idle_run = 0;
    end else begin
      write_idle_run++;
      if (write_idle_run > write_idle_max) write_idle_max = write_idle_run;
    end

    // Drive the next cycle. A beat with a completion tied before it waits, and the completion
    // goes first.
    if (!din_valid && din_q.size() > 0 && din_q[0].due <= now) begin
      int tie;
      tie = tie_of(din_q[0].beat);
      if (tie >= 0 && ties[tie].offset < 0 && !ties[tie].comp_sent) begin
        send_tied(tie, now);
        din_q[0].due = now - longint'(ties[tie].offset);
      end else begin
        din_valid = 1;
        din = din_q.pop_front().beat;
        if (tie >= 0) begin
          if (!ties[tie].comp_sent) send_tied(tie, now + longint'(ties[tie].offset));
          ties.delete(tie);
        end
      end
    end
    if (!comp_valid && comp_q.size() > 0 && comp_q[0].due <= now) begin
      comp_valid = 1;
      comp = comp_q.pop_front().comp;
    end
    if (!snp_valid && snoop_q.size() > 0 && snoop_q[0].due <= now) begin
      snp_valid = 1;
      snp = snoop_q.pop_front().snoop;
    end
    req_ready  = $urandom_range(99) < cfg.req_ready_pct;
    dout_ready = $urandom_range(99) < cfg.dout_ready_pct;
    rsp_ready  = $urandom_range(99) < cfg.rsp_ready_pct;
    if (now < req_held_until) req_ready = 0;
    if (now < dout_held_until) dout_ready = 0;
    if (now < rsp_held_until) rsp_ready = 0;
    check_ready(din_valid, din_waited, "read data");
    check_ready(comp_valid, comp_waited, "completion");
    check_ready(snp_valid, snp_waited, "snoop");
    if (cycle % 256 == 0) watchdog();
  endfunction

  // Hold the request, data out or response ready low until some cycles from now
  function void hold_ready(bit request, bit data_out, int cycles, bit response = 0);
    if (request) req_held_until = now + longint'(cycles);
    if (data_out) dout_held_until = now + longint'(cycles);
    if (response) rsp_held_until = now + longint'(cycles);
  endfunction

  // End every hold now, including one armed for a line
  function void release_holds();
    hold_armed = 0;
    if (req_held_until > now) req_held_until = now;
    if (dout_held_until > now) dout_held_until = now;
  endfunction

  // WriteBacks and Evicts of the block accepted and not yet completed
  function int writes_open();
    int count;
    count = 0;
    foreach (txns[id]) if (txns[id].req.op inside {FREQ_WRITEBACK, FREQ_EVICT}) count++;
    return count;
  endfunction

  // The same hold, started by the accepted request of one line
  function void hold_ready_after(pb_line_addr_t line, bit request, bit data_out, int cycles);
    hold_armed = 1;
    hold_line = line;
    hold_request = request;
    hold_data_out = data_out;
    hold_cycles = cycles;
  endfunction

  // The block takes read data, completions and snoops within a bound
  function void check_ready(bit valid, ref int waited, input string what);
    if (!valid) begin
      waited = 0;
      return;
    end
    if (!opened) return;
    waited++;
    if (waited == READY_BOUND)
      fail($sformatf("%s offered for %0d cycles without ready", what, READY_BOUND));
  endfunction
endclass
