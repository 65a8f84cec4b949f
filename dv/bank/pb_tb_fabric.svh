// Fabric-side model

// One transaction at the home, ordered per line
class pb_tb_home_txn;
  typedef enum int {
    H_READ,
    H_WRITE,
    H_CMO,
    H_SNOOP
  } kind_e;

  kind_e kind;
  pb_pkg::pb_fab_id_t id;
  pb_pkg::pb_fab_req_op_e op;
  pb_pkg::pb_fab_snoop_op_e snoop_op;
  pb_pkg::pb_line_addr_t addr;
  pb_pkg::pb_line_t line;
  bit prefetch;
  longint arrived;
  longint ready_at;
  longint data_at;
  bit started = 0;
  bit data_sent = 0;
  bit finished = 0;
  pb_pkg::pb_fab_state_e state;
endclass

// One line in the writeback buffer
class pb_tb_wb_entry;
  pb_pkg::pb_txn_id_t txn;
  pb_pkg::pb_fab_req_op_e op;
  pb_pkg::pb_line_addr_t addr;
  pb_pkg::pb_line_t line;
  longint send_at;
  bit sent = 0;
  bit cancelled = 0;
endclass

class pb_tb_fabric;
  typedef enum int {
    DIR_I,
    DIR_S,
    DIR_U
  } dir_e;

  typedef struct {
    longint due;
    pb_pkg::pb_fab_id_t id;
    bit frees_wb;
    bit is_cmo;
    pb_pkg::pb_line_addr_t addr;
  } comp_t;

  virtual pb_bank_tb_if vif;
  pb_tb_ref refm;
  pb_tb_knobs knobs;
  int bank_id;

  // Memory and the home's record of this cluster
  pb_pkg::pb_line_t memory[pb_pkg::pb_line_addr_t];
  dir_e dir[pb_pkg::pb_line_addr_t];
  int cmo_done[pb_pkg::pb_line_addr_t];

  // Transactions at the home, in arrival order
  pb_tb_home_txn home[$];

  // Writeback buffer
  pb_tb_wb_entry wb[$];

  // Outgoing beats, completions and snoops
  pb_pkg::pb_fab_data_in_t data_out[$];
  comp_t comps[$];
  pb_tb_home_txn snoop_drive[$];
  pb_tb_home_txn snoop_open[int];
  int stray_acks[int];

  // Last answer to an external snoop, per line
  pb_pkg::pb_ext_snoop_rsp_t last_answer[pb_pkg::pb_line_addr_t];
  longint last_answer_at[pb_pkg::pb_line_addr_t];

  // Hold the request channel, the writebacks in the buffer or those of some lines, and delay reads and
  // writes at the home
  bit hold_requests = 0;
  bit hold_writebacks = 0;
  bit hold_lines[pb_pkg::pb_line_addr_t];
  int home_read_delay = 0;
  int home_cmo_delay = 0;
  int home_write_delay = 0;

  // Fabric reads per line, and the prefetch flag of the last one
  int reads_of[pb_pkg::pb_line_addr_t];
  bit read_prefetch[pb_pkg::pb_line_addr_t];

  // Other agent
  bit snoops_on = 0;
  bit walking = 0;
  pb_pkg::pb_line_addr_t pool[$];

  // Backpressure bursts
  int stall_left[4];

  // Poison injected into reads of a line
  pb_pkg::pb_line_t poison_reads[pb_pkg::pb_line_addr_t];

  // Statistics, and the cycle in which the last writeback completion was driven
  int count[string];
  longint last_wb_comp_at = -1;

  function new(virtual pb_bank_tb_if vif, pb_tb_ref refm, pb_tb_knobs knobs, int bank_id);
    this.vif = vif;
    this.refm = refm;
    this.knobs = knobs;
    this.bank_id = bank_id;
  endfunction

  // Home state
  function pb_pkg::pb_line_t get_memory(pb_pkg::pb_line_addr_t addr);
    if (!memory.exists(addr)) memory[addr] = pb_tb_line::initial_value(addr);
    return memory[addr];
  endfunction

  function dir_e dir_of(pb_pkg::pb_line_addr_t addr);
    if (!dir.exists(addr)) return DIR_I;
    return dir[addr];
  endfunction

  function string dir_name(pb_pkg::pb_line_addr_t addr);
    return dir_of(addr).name();
  endfunction

  function bit cluster_unique(pb_pkg::pb_line_addr_t addr);
    return dir_of(addr) == DIR_U;
  endfunction

  function int counted(string name);
    if (!count.exists(name)) return 0;
    return count[name];
  endfunction

  function int cmo_count(pb_pkg::pb_line_addr_t addr);
    if (!cmo_done.exists(addr)) return 0;
    return cmo_done[addr];
  endfunction

  function bit wb_holds(pb_pkg::pb_line_addr_t addr);
    foreach (wb[i]) if (wb[i].addr == addr) return 1;
    return 0;
  endfunction

  // Any fabric transaction of the bank still live on the line
  function string live_on(pb_pkg::pb_line_addr_t addr);
    foreach (home[i]) begin
      if (home[i].addr == addr && !home[i].finished && home[i].kind inside {pb_tb_home_txn::H_READ, pb_tb_home_txn::H_CMO}) begin
        return $sformatf("%s id %02h", home[i].op.name(), home[i].id);
      end
    end
    foreach (comps[i]) if (comps[i].is_cmo && comps[i].addr == addr) return $sformatf("maintenance id %02h", comps[i].id);
    foreach (wb[i]) if (wb[i].addr == addr) return $sformatf("%s txn %h", wb[i].op.name(), wb[i].txn);
    return "";
  endfunction

  function bit snoop_pending(pb_pkg::pb_line_addr_t addr);
    foreach (snoop_open[id]) if (snoop_open[id].addr == addr) return 1;
    return 0;
  endfunction

  function bit idle();
    foreach (home[i]) if (!home[i].finished) return 0;
    return wb.size() == 0 && data_out.size() == 0 && comps.size() == 0 && snoop_drive.size() == 0;
  endfunction

  local function int pick(int low, int high);
    if (high <= low) return low;
    return $urandom_range(high, low);
  endfunction

  // Split a fabric ID into the bank's transaction fields
  local function bit id_ok(pb_pkg::pb_fab_id_t id, pb_pkg::pb_txn_slot_e slot, string what);
    pb_pkg::pb_txn_id_t txn;
    txn = id[pb_pkg::TXN_ID_W-1:0];
    if ((id >> pb_pkg::TXN_ID_W) != 0 || int'(txn.bank) != bank_id || txn.slot != slot) begin
      pb_tb_log::error($sformatf("%s: ID %02h is not {bank %0d, MSHR, %s}", what, id, bank_id, slot.name()));
      return 0;
    end
    return 1;
  endfunction

  local function void check_line_bank(pb_pkg::pb_line_addr_t addr, string what);
    if (int'(pb_pkg::pb_addr_bank(addr)) != bank_id) pb_tb_log::error($sformatf("%s: line %h does not belong to bank %0d", what, addr, bank_id));
  endfunction

  // Read or CMO request from the bank
  local function void request(pb_pkg::pb_fab_req_t req);
    pb_tb_home_txn txn;
    string what;
    what = $sformatf("fabric %s id %02h line %h", req.op.name(), req.id, req.addr);
    pb_tb_log::debug({what, $sformatf(" prefetch %0d", req.prefetch)});
    void'(id_ok(req.id, pb_pkg::TXN_READ, what));
    check_line_bank(req.addr, what);
    count[req.op.name()]++;
    foreach (home[i]) begin
      if (home[i].finished || !(home[i].kind inside {pb_tb_home_txn::H_READ, pb_tb_home_txn::H_CMO})) continue;
      if (home[i].id == req.id) pb_tb_log::error($sformatf("%s: MSHR ID still in use by %s of line %h", what, home[i].op.name(), home[i].addr));
    end
    foreach (comps[i]) begin
      if (comps[i].is_cmo && comps[i].id == req.id) pb_tb_log::error($sformatf("%s: MSHR ID still in use by a maintenance request of line %h", what, comps[i].addr));
    end
    if (live_on(req.addr) != "") pb_tb_log::error($sformatf("%s: the line still has %s live", what, live_on(req.addr)));
    if (req.op inside {pb_pkg::FREQ_READ_SHARED, pb_pkg::FREQ_READ_UNIQUE}) begin
      if (!reads_of.exists(req.addr)) reads_of[req.addr] = 0;
      reads_of[req.addr]++;
      read_prefetch[req.addr] = req.prefetch;
      if (req.prefetch && req.op != pb_pkg::FREQ_READ_SHARED) pb_tb_log::error($sformatf("%s: prefetch set on a ReadUnique", what));
    end else if (!(req.op inside {pb_pkg::FREQ_CLEAN_SHARED, pb_pkg::FREQ_CLEAN_INVALID, pb_pkg::FREQ_MAKE_INVALID})) begin
      pb_tb_log::error($sformatf("%s: not a read or CMO on the request channel", what));
      return;
    end
    txn = new();
    txn.kind = req.op inside {pb_pkg::FREQ_READ_SHARED, pb_pkg::FREQ_READ_UNIQUE} ? pb_tb_home_txn::H_READ : pb_tb_home_txn::H_CMO;
    txn.id = req.id;
    txn.op = req.op;
    txn.addr = req.addr;
    txn.prefetch = req.prefetch;
    txn.arrived = pb_tb_log::cycle;
    txn.ready_at = pb_tb_log::cycle + 1 + (txn.kind == pb_tb_home_txn::H_READ ? home_read_delay : home_cmo_delay);
    home.push_back(txn);
  endfunction

  // Line pushed into the writeback buffer
  local function void push_wb(pb_pkg::pb_wb_push_t push);
    pb_tb_wb_entry entry;
    string what;
    what = $sformatf("writeback push %s txn %h line %h", push.op.name(), push.txn, push.addr);
    pb_tb_log::debug(what);
    count[{"push ", push.op.name()}]++;
    if (push.txn.slot != pb_pkg::TXN_WRITEBACK || int'(push.txn.bank) != bank_id) begin
      pb_tb_log::error($sformatf("%s: transaction is not {bank %0d, MSHR, writeback}", what, bank_id));
    end
    check_line_bank(push.addr, what);
    foreach (wb[i]) begin
      if (wb[i].txn == push.txn) pb_tb_log::error($sformatf("%s: transaction already holds line %h", what, wb[i].addr));
    end
    if (live_on(push.addr) != "") pb_tb_log::error($sformatf("%s: the line still has %s live", what, live_on(push.addr)));
    case (push.op)
      pb_pkg::FREQ_WRITEBACK, pb_pkg::FREQ_WRITE_CLEAN: begin
        refm.check_value(what, push.addr, push.line);
        refm.check_no_writer(push.addr, what);
      end
      pb_pkg::FREQ_EVICT: begin
        if (pb_tb_line::same(get_memory(push.addr), refm.expected(push.addr))) begin
        end else if (refm.inval_pending(push.addr)) begin
          refm.set_golden(push.addr, get_memory(push.addr), "CboInval discards modified data");
        end else begin
          pb_tb_log::error($sformatf("%s: Evict of a line whose only current copy is in the cluster", what));
        end
      end
      default: pb_tb_log::error($sformatf("%s: not a writeback, write-clean or evict", what));
    endcase
    if (push.op != pb_pkg::FREQ_WRITE_CLEAN) refm.check_no_copies(push.addr, what);
    entry = new();
    entry.txn = push.txn;
    entry.op = push.op;
    entry.addr = push.addr;
    entry.line = push.line;
    entry.send_at = pb_tb_log::cycle + pick(knobs.wb_send_min, knobs.wb_send_max);
    wb.push_back(entry);
  endfunction

  // Answer to an external snoop
  local function void snoop_answer(pb_pkg::pb_ext_snoop_rsp_t rsp);
    pb_tb_home_txn txn;
    pb_pkg::pb_line_addr_t addr;
    string what;
    if (!snoop_open.exists(int'(rsp.id))) begin
      pb_tb_log::error($sformatf("external snoop answer for ID %02h, which has no snoop open", rsp.id));
      return;
    end
    txn = snoop_open[int'(rsp.id)];
    snoop_open.delete(int'(rsp.id));
    addr = txn.addr;
    last_answer[addr] = rsp;
    last_answer_at[addr] = pb_tb_log::cycle;
    what = $sformatf("answer to %s id %02h line %h (%s)", txn.snoop_op.name(), rsp.id, addr, rsp.src.name());
    pb_tb_log::debug($sformatf("%s kept_shared %0d cancel_wb %0d wb_txn %h", what, rsp.kept_shared, rsp.cancel_wb, rsp.wb_txn));
    count[{"snoop answer ", rsp.src.name()}]++;
    if (rsp.cancel_wb && !(rsp.src == pb_pkg::SNRSP_WB_BUF && txn.snoop_op == pb_pkg::FSNP_UNIQUE)) begin
      pb_tb_log::error($sformatf("%s: cancel_wb set", what));
    end
    if (rsp.src == pb_pkg::SNRSP_WB_BUF && rsp.kept_shared) pb_tb_log::error($sformatf("%s: kept_shared on an answer from the writeback buffer", what));
    if (rsp.kept_shared && dir_of(addr) == DIR_I) pb_tb_log::error($sformatf("%s: kept_shared for a line the home records as not held", what));
    case (rsp.src)
      pb_pkg::SNRSP_DATA: begin
        refm.check_value(what, addr, rsp.line);
        memory[addr] = rsp.line;
      end
      pb_pkg::SNRSP_WB_BUF: begin
        pb_tb_wb_entry entry;
        entry = null;
        foreach (wb[i]) if (wb[i].txn == rsp.wb_txn) entry = wb[i];
        if (entry == null || entry.addr != addr) begin
          pb_tb_log::error($sformatf("%s: writeback buffer holds no line %h under txn %h", what, addr, rsp.wb_txn));
        end else begin
          if (entry.op != pb_pkg::FREQ_EVICT) begin
            refm.check_value(what, addr, entry.line);
            memory[addr] = entry.line;
          end
          if (txn.snoop_op == pb_pkg::FSNP_UNIQUE && !rsp.cancel_wb) begin
            pb_tb_log::error($sformatf("%s: SnoopUnique answered from the buffer without cancel_wb", what));
          end
          if (rsp.cancel_wb && !entry.sent) begin
            entry.op = pb_pkg::FREQ_EVICT;
            entry.cancelled = 1;
            count["writeback cancelled"]++;
          end
        end
      end
      default: begin
        if (pb_tb_line::same(get_memory(addr), refm.expected(addr))) begin
        end else if (refm.inval_pending(addr)) begin
          refm.set_golden(addr, get_memory(addr), "CboInval discards modified data");
        end else begin
          pb_tb_log::error($sformatf("%s: the cluster held the only current copy and returned no data", what));
        end
      end
    endcase

    // Apply the snoop's outcome, then let the other agent write after a SnoopUnique
    if (txn.snoop_op == pb_pkg::FSNP_UNIQUE) begin
      if (rsp.kept_shared) pb_tb_log::error($sformatf("%s: kept_shared after SnoopUnique", what));
      refm.check_no_copies(addr, what);
      dir[addr] = DIR_I;
      memory[addr] = pb_tb_line::random_value();
      refm.set_golden(addr, memory[addr], "write by another agent");
    end else begin
      refm.check_no_writer(addr, what);
      if (!rsp.kept_shared) begin
        refm.check_no_copies(addr, what);
        dir[addr] = DIR_I;
      end else if (dir_of(addr) == DIR_U) begin
        dir[addr] = DIR_S;
      end
    end
    txn.finished = 1;
  endfunction

  // CompAck from the bank
  local function void comp_ack(pb_pkg::pb_fab_id_t id);
    pb_tb_log::debug($sformatf("CompAck id %02h", id));
    foreach (home[i]) begin
      if (home[i].kind == pb_tb_home_txn::H_READ && home[i].id == id && home[i].data_sent && !home[i].finished) begin
        home[i].finished = 1;
        count["CompAck"]++;
        return;
      end
    end
    if (stray_acks.exists(int'(id)) && stray_acks[int'(id)] > 0) begin
      stray_acks[int'(id)]--;
      count["stray CompAck"]++;
      return;
    end
    pb_tb_log::error($sformatf("CompAck for ID %02h, which has no read data outstanding", id));
  endfunction

  // Start a transaction at the home
  local function void start(pb_tb_home_txn txn);
    pb_tb_home_txn::kind_e kind;
    txn.started = 1;
    kind = txn.kind;
    case (kind)
      pb_tb_home_txn::H_READ: begin
        // The home serves a read after the snoops ahead of it, so the directory is checked here
        if (txn.op == pb_pkg::FREQ_READ_SHARED && dir_of(txn.addr) != DIR_I) begin
          pb_tb_log::error($sformatf("fabric %s id %02h line %h: the home records the cluster as %s", txn.op.name(), txn.id, txn.addr, dir_name(txn.addr)));
        end
        if (txn.op == pb_pkg::FREQ_READ_UNIQUE && dir_of(txn.addr) == DIR_U) begin
          pb_tb_log::error($sformatf("fabric %s id %02h line %h: the cluster already holds the line Unique", txn.op.name(), txn.id, txn.addr));
        end
        txn.line = get_memory(txn.addr);
        if (poison_reads.exists(txn.addr)) txn.line.poison = poison_reads[txn.addr].poison;
        if (txn.op == pb_pkg::FREQ_READ_UNIQUE) begin
          txn.state = $urandom_range(99) < knobs.grant_dirty_pct ? pb_pkg::FST_UNIQUE_DIRTY : pb_pkg::FST_UNIQUE;
          dir[txn.addr] = DIR_U;
        end else if ($urandom_range(99) < knobs.grant_unique_pct) begin
          txn.state = $urandom_range(99) < knobs.grant_dirty_pct ? pb_pkg::FST_UNIQUE_DIRTY : pb_pkg::FST_UNIQUE;
          dir[txn.addr] = DIR_U;
        end else begin
          txn.state = pb_pkg::FST_SHARED;
          dir[txn.addr] = DIR_S;
        end
        txn.data_at = pb_tb_log::cycle + pick(knobs.read_latency_min, knobs.read_latency_max);
      end

      pb_tb_home_txn::H_WRITE: begin
        string what;
        what = $sformatf("home %s line %h", txn.op.name(), txn.addr);
        if (txn.op != pb_pkg::FREQ_EVICT) begin
          if (dir_of(txn.addr) == DIR_U) begin
            refm.check_value(what, txn.addr, txn.line);
            memory[txn.addr] = txn.line;
          end else begin
            count["stale writeback ignored"]++;
          end
        end else if (dir_of(txn.addr) == DIR_U && !pb_tb_line::same(get_memory(txn.addr), refm.expected(txn.addr))) begin
          if (refm.inval_pending(txn.addr)) refm.set_golden(txn.addr, get_memory(txn.addr), "CboInval discards modified data");
          else pb_tb_log::error($sformatf("%s: evicts the only current copy", what));
        end
        if (txn.op != pb_pkg::FREQ_WRITE_CLEAN) dir[txn.addr] = DIR_I;
        comps.push_back('{pb_tb_log::cycle + pick(knobs.comp_latency_min, knobs.comp_latency_max), txn.id, 1, 0, txn.addr});
        txn.finished = 1;
      end

      pb_tb_home_txn::H_CMO: begin
        string what;
        what = $sformatf("home %s line %h", txn.op.name(), txn.addr);
        if (txn.op == pb_pkg::FREQ_MAKE_INVALID) begin
          if (!pb_tb_line::same(get_memory(txn.addr), refm.expected(txn.addr))) count["modified data discarded"]++;
          refm.set_golden(txn.addr, get_memory(txn.addr), "MakeInvalid discards modified data");
        end else if (!pb_tb_line::same(get_memory(txn.addr), refm.expected(txn.addr))) begin
          pb_tb_log::error($sformatf("%s: memory is not current when the CMO is performed", what));
        end
        if (txn.op != pb_pkg::FREQ_CLEAN_SHARED) begin
          refm.check_no_copies(txn.addr, what);
          dir[txn.addr] = DIR_I;
        end
        comps.push_back('{pb_tb_log::cycle + pick(knobs.comp_latency_min, knobs.comp_latency_max), txn.id, 0, 1, txn.addr});
        txn.finished = 1;
      end

      default: begin
        pb_tb_log::debug($sformatf("home: %s id %02h line %h", txn.snoop_op.name(), txn.id, txn.addr));
        snoop_drive.push_back(txn);
      end
    endcase
  endfunction

  // Queue a snoop from the other agent; ahead puts it before the line's waiting transactions
  function void add_snoop(pb_pkg::pb_line_addr_t addr, pb_pkg::pb_fab_snoop_op_e op, bit ahead = 0);
    pb_tb_home_txn txn;
    int id;
    int position;
    id = -1;
    for (int tries = 0; tries < 256; tries++) begin
      int candidate;
      candidate = $urandom_range(255);
      if (!snoop_open.exists(candidate)) begin
        id = candidate;
        break;
      end
    end
    if (id < 0) return;
    txn = new();
    txn.kind = pb_tb_home_txn::H_SNOOP;
    txn.id = pb_pkg::pb_fab_id_t'(id);
    txn.snoop_op = op;
    txn.addr = addr;
    txn.arrived = pb_tb_log::cycle;
    txn.ready_at = pb_tb_log::cycle;
    snoop_open[id] = txn;
    count[op.name()]++;
    position = home.size();
    if (ahead) begin
      for (int i = 0; i < home.size(); i++) begin
        if (home[i].addr == addr && !home[i].started) begin
          position = i;
          break;
        end
      end
    end
    home.insert(position, txn);
  endfunction

  // Deliver read data for an ID that no MSHR owns
  function void stray_data(pb_pkg::pb_fab_id_t id);
    pb_pkg::pb_fab_data_in_t beat;
    for (int b = 0; b < 2; b++) begin
      beat = '0;
      beat.id = id;
      beat.beat = b[0];
      beat.state = pb_pkg::FST_UNIQUE;
      beat.data = {8{$urandom}};
      data_out.push_back(beat);
    end
    if (!stray_acks.exists(int'(id))) stray_acks[int'(id)] = 0;
    stray_acks[int'(id)]++;
  endfunction

  function void stray_comp(pb_pkg::pb_fab_id_t id);
    comps.push_back('{pb_tb_log::cycle, id, 0, 0, '0});
  endfunction

  // Home, writeback buffer and other agent for one cycle
  function void step();
    // Start transactions in order per line
    for (int i = 0; i < home.size(); i++) begin
      pb_tb_home_txn txn;
      bit blocked;
      txn = home[i];
      if (txn.started || pb_tb_log::cycle < txn.ready_at) continue;
      blocked = 0;
      for (int j = 0; j < i; j++) begin
        if (home[j].addr == txn.addr && !home[j].finished) blocked = 1;
      end
      if (!blocked) start(txn);
    end

    // Send read data when its latency has passed
    foreach (home[i]) begin
      pb_tb_home_txn txn;
      txn = home[i];
      if (txn.kind == pb_tb_home_txn::H_READ && txn.started && !txn.data_sent && pb_tb_log::cycle >= txn.data_at) begin
        for (int b = 0; b < 2; b++) begin
          pb_pkg::pb_fab_data_in_t beat;
          beat.id = txn.id;
          beat.beat = b[0];
          beat.state = txn.state;
          beat.data = txn.line.data[b*256+:256];
          beat.poison = txn.line.poison[b*4+:4];
          data_out.push_back(beat);
        end
        txn.data_sent = 1;
        pb_tb_log::debug($sformatf("home: read data id %02h line %h state %s", txn.id, txn.addr, txn.state.name()));
      end
    end

    // Drop finished transactions from the front
    while (home.size() > 0 && home[0].finished) void'(home.pop_front());

    // Send writebacks to the home
    foreach (wb[i]) begin
      if (!wb[i].sent && !hold_writebacks && !hold_lines.exists(wb[i].addr) &&
          pb_tb_log::cycle >= wb[i].send_at) begin
        pb_tb_home_txn txn;
        txn = new();
        txn.kind = pb_tb_home_txn::H_WRITE;
        txn.id = pb_pkg::pb_fab_id_t'(wb[i].txn);
        txn.op = wb[i].op;
        txn.addr = wb[i].addr;
        txn.line = wb[i].line;
        txn.arrived = pb_tb_log::cycle;
        txn.ready_at = pb_tb_log::cycle + home_write_delay;
        home.push_back(txn);
        wb[i].sent = 1;
      end
    end

    // Snoops from the other agent
    if (snoops_on && !walking && pool.size() > 0 && $urandom_range(999) < knobs.ext_snoop_rate) begin
      pb_pkg::pb_line_addr_t addr;
      bit busy;
      addr = pool[$urandom_range(pool.size() - 1)];
      busy = 0;
      foreach (snoop_open[id]) if (snoop_open[id].addr == addr) busy = 1;
      if (!busy && (dir_of(addr) != DIR_I || $urandom_range(99) < knobs.ext_snoop_absent)) begin
        add_snoop(addr, $urandom_range(1) != 0 ? pb_pkg::FSNP_UNIQUE : pb_pkg::FSNP_SHARED);
      end
    end
  endfunction

  local function bit stall(int which, int percent);
    if (stall_left[which] > 0) begin
      stall_left[which]--;
      return 1;
    end
    if ($urandom_range(99) < percent) begin
      stall_left[which] = $urandom_range(8);
      return 1;
    end
    return 0;
  endfunction

  // Drive the fabric-side inputs for the next clock edge
  function void drive();
    vif.i_fab_req_ready = !hold_requests && !stall(0, knobs.fab_req_stall);
    vif.i_wb_ready = wb.size() < pb_pkg::WB_LINES && !stall(1, knobs.wb_stall);
    vif.i_ext_snoop_rsp_ready = !stall(2, knobs.ext_rsp_stall);
    vif.i_comp_ack_ready = !stall(3, knobs.comp_ack_stall);

    // Read data, always accepted; beats of different reads may interleave
    vif.i_fab_data_valid = 0;
    vif.i_fab_data = '0;
    if (data_out.size() > 0 && $urandom_range(99) >= knobs.data_gap) begin
      int pick_index;
      pick_index = 0;
      if (knobs.data_interleave && data_out.size() > 1) begin
        pick_index = $urandom_range(data_out.size() - 1);
        for (int i = 0; i < pick_index; i++) begin
          if (data_out[i].id == data_out[pick_index].id) begin
            pick_index = i;
            break;
          end
        end
      end
      vif.i_fab_data_valid = 1;
      vif.i_fab_data = data_out[pick_index];
      data_out.delete(pick_index);
    end

    // Completions, always accepted; a write of a line waits while a snoop of that line is unanswered
    vif.i_fab_comp_valid = 0;
    vif.i_fab_comp = '0;
    for (int i = 0; i < comps.size(); i++) begin
      if (comps[i].due <= pb_tb_log::cycle && !(comps[i].frees_wb && snoop_pending(comps[i].addr))) begin
        vif.i_fab_comp_valid = 1;
        vif.i_fab_comp.id = comps[i].id;
        pb_tb_log::debug($sformatf("completion id %02h line %h", comps[i].id, comps[i].addr));
        if (comps[i].frees_wb) begin
          count["writeback completion"]++;
          last_wb_comp_at = pb_tb_log::cycle;
          for (int w = 0; w < wb.size(); w++) begin
            if (pb_pkg::pb_fab_id_t'(wb[w].txn) == comps[i].id) begin
              wb.delete(w);
              break;
            end
          end
        end
        if (comps[i].is_cmo) begin
          if (!cmo_done.exists(comps[i].addr)) cmo_done[comps[i].addr] = 0;
          cmo_done[comps[i].addr]++;
        end
        comps.delete(i);
        break;
      end
    end

    // External snoop, held until taken and never offered during the initialization walk
    vif.i_ext_snoop_valid = !walking && snoop_drive.size() > 0;
    vif.i_ext_snoop = '0;
    if (snoop_drive.size() > 0) begin
      vif.i_ext_snoop.id = snoop_drive[0].id;
      vif.i_ext_snoop.op = snoop_drive[0].snoop_op;
      vif.i_ext_snoop.addr = snoop_drive[0].addr;
    end
  endfunction

  // Sample the fabric-side handshakes at the coming clock edge
  // Transfers of one cycle are taken in the order the bank must have made them: a request
  // of a line follows that line's CompAck, writeback push and snoop answer
  function void sample();
    if (vif.o_comp_ack_valid === 1 && vif.i_comp_ack_ready) comp_ack(vif.o_comp_ack);
    if (vif.o_wb_valid === 1 && vif.i_wb_ready) push_wb(vif.o_wb);
    if (vif.o_ext_snoop_rsp_valid === 1 && vif.i_ext_snoop_rsp_ready) snoop_answer(vif.o_ext_snoop_rsp);
    if (vif.o_fab_req_valid === 1 && vif.i_fab_req_ready) request(vif.o_fab_req);
    if (vif.i_ext_snoop_valid && vif.o_ext_snoop_ready === 1) void'(snoop_drive.pop_front());
  endfunction

  // Watchdog on the home's own transactions
  function void watchdog();
    foreach (home[i]) begin
      if (!home[i].finished && pb_tb_log::cycle - home[i].arrived > knobs.watchdog) begin
        pb_tb_log::error($sformatf("hang at the home: %s %s id %02h line %h arrived at %0d is not finished (started %0d, data sent %0d)",
                                   home[i].kind.name(), home[i].kind == pb_tb_home_txn::H_SNOOP ? home[i].snoop_op.name() : home[i].op.name(),
                                   home[i].id, home[i].addr, home[i].arrived, home[i].started, home[i].data_sent));
        home[i].arrived = pb_tb_log::cycle;
      end
    end
  endfunction

  // Reset: the fabric endpoint is reset with the bank, memory keeps its contents
  function void on_reset();
    home.delete();
    wb.delete();
    data_out.delete();
    comps.delete();
    snoop_drive.delete();
    snoop_open.delete();
    stray_acks.delete();
    dir.delete();
    foreach (stall_left[i]) stall_left[i] = 0;
  endfunction
endclass
