// Bank reference model

typedef class pb_tb_core;
typedef class pb_tb_fabric;

class pb_tb_ref;
  typedef logic [pb_pkg::CORE_W+pb_pkg::LINE_ADDR_W-1:0] core_line_t;
  typedef logic [pb_pkg::LINE_ADDR_W+$bits(pb_pkg::pb_idx_ptr_t)-1:0] line_ptr_t;

  pb_tb_core cores[pb_pkg::NUM_CORES];
  pb_tb_fabric fabric;
  pb_tb_knobs knobs;
  int bank_id;

  // Coherent memory image: the last value written anywhere
  pb_pkg::pb_line_t golden[pb_pkg::pb_line_addr_t];

  // Log lines whose last write was acknowledged, and lines with a write in flight
  pb_pkg::pb_line_t log_mem[pb_pkg::pb_log_line_t];
  bit log_writing[pb_pkg::pb_log_line_t];
  int log_ways = 0;

  // Index pointers sent for each line since the last reset
  bit index_sent[line_ptr_t];

  // Granule poison the bank is known to return for a line
  pb_pkg::pb_line_t expect_override[pb_pkg::pb_line_addr_t];

  // What the bank may believe each core holds, for snoop necessity
  bit instr_given[core_line_t];
  bit sharer_given[core_line_t];
  bit owner_given[core_line_t];

  // Requests in flight, keyed by core, lane and ID
  pb_tb_req outstanding[int];

  // L1-I bits the bank may hold: set from a core's fetch or an index update of a
  // line it was served from its SVB, kept when a notice may have dropped, and
  // cleared by an InvalidateI unless a later fetch or update can set it again
  longint l1i_may[core_line_t];
  longint l1i_cleared[core_line_t];
  bit svb_hit_seen[core_line_t];
  int notices_sent = 0;

  // Own-core instruction copies count as other copies for a writer
  bit writer_own_instr = 1;

  // Statistics
  int answered = 0;
  int fetch_hits_timed = 0;
  longint latency_sum[pb_pkg::NUM_LANES];
  int latency_count[pb_pkg::NUM_LANES];
  int latency_max[pb_pkg::NUM_LANES];

  function new(pb_tb_knobs knobs, int bank_id);
    this.knobs = knobs;
    this.bank_id = bank_id;
  endfunction

  function void fetch_sent(int core, pb_pkg::pb_line_addr_t addr);
    l1i_may[key(core, addr)] = pb_tb_log::cycle;
  endfunction

  // An update may wait in the bank's index queue past a later InvalidateI and set
  // the bit again, so the line keeps its mark from then on
  function void svb_hit_sent(int core, pb_pkg::pb_line_addr_t addr);
    l1i_may[key(core, addr)] = pb_tb_log::cycle;
    svb_hit_seen[key(core, addr)] = 1;
  endfunction

  // A skip needs the core's L1-I bit and is never the answer to a promoted prefetch
  function void check_skip(int core, pb_tb_req r);
    if (r.req.demand) begin
      pb_tb_log::error($sformatf("core %0d prefetch id %0d line %h was promoted at its push and skipped", core, r.req.id, r.req.addr));
    end
    // The prefetch and fetch lanes are not ordered with each other, so a skip
    // decided before a write may arrive after that write's InvalidateI
    if (!l1i_may.exists(key(core, r.req.addr)) &&
        !(l1i_cleared.exists(key(core, r.req.addr)) && pb_tb_log::cycle - l1i_cleared[key(core, r.req.addr)] < 100)) begin
      pb_tb_log::error($sformatf("core %0d prefetch id %0d line %h skipped, but no fetch or SVB-hit update of the core set its L1-I bit",
                                 core, r.req.id, r.req.addr));
    end
  endfunction

  static function core_line_t key(int core, pb_pkg::pb_line_addr_t addr);
    return {pb_pkg::pb_core_t'(core), addr};
  endfunction

  static function int req_key(int core, int lane, int key_id);
    return core * 4096 + lane * 512 + key_id;
  endfunction

  // Coherent value of a line
  function pb_pkg::pb_line_t get_golden(pb_pkg::pb_line_addr_t addr);
    if (!golden.exists(addr)) golden[addr] = pb_tb_line::initial_value(addr);
    return golden[addr];
  endfunction

  function void set_golden(pb_pkg::pb_line_addr_t addr, pb_pkg::pb_line_t line, string why);
    golden[addr] = line;
    if (expect_override.exists(addr)) expect_override.delete(addr);
    pb_tb_log::debug($sformatf("golden %h <- %s (%s)", addr, pb_tb_line::show(line), why));
  endfunction

  // Value the bank must return for a line now
  function pb_pkg::pb_line_t expected(pb_pkg::pb_line_addr_t addr);
    if (expect_override.exists(addr)) return expect_override[addr];
    return get_golden(addr);
  endfunction

  // Check a returned line against the coherent value
  function void check_value(string who, pb_pkg::pb_line_addr_t addr, pb_pkg::pb_line_t seen);
    pb_pkg::pb_line_t want;
    want = expected(addr);
    if (!pb_tb_line::same(seen, want)) begin
      pb_tb_log::error($sformatf("%s line %h: stale or wrong data\n    seen     %s\n    expected %s",
                                 who, addr, pb_tb_line::show(seen), pb_tb_line::show(want)));
    end
  endfunction

  // A core may write or hold Unique only when no other copy exists
  function void check_exclusive(int core, pb_pkg::pb_line_addr_t addr, string why);
    string holders;
    holders = "";
    foreach (cores[other]) begin
      if (other == core) begin
        if (writer_own_instr && cores[other].holds_instr(addr)) holders = {holders, $sformatf(" core%0d(own L1-I/SVB)", other)};
      end else if (cores[other].holds_any(addr)) begin
        holders = {holders, $sformatf(" core%0d(%s)", other, cores[other].describe(addr))};
      end
    end
    if (holders != "") pb_tb_log::error($sformatf("%s by core %0d on line %h while other copies exist:%s", why, core, addr, holders));
    if (!fabric.cluster_unique(addr)) begin
      pb_tb_log::error($sformatf("%s by core %0d on line %h but the home records the cluster as %s", why, core, addr, fabric.dir_name(addr)));
    end
  endfunction

  // No copy may remain in any core
  function void check_no_copies(pb_pkg::pb_line_addr_t addr, string why);
    foreach (cores[c]) begin
      if (cores[c].holds_any(addr)) pb_tb_log::error($sformatf("%s: core %0d still holds line %h (%s)", why, c, addr, cores[c].describe(addr)));
    end
  endfunction

  // No core may hold a writable copy
  function void check_no_writer(pb_pkg::pb_line_addr_t addr, string why);
    foreach (cores[c]) begin
      if (cores[c].holds_writable(addr)) pb_tb_log::error($sformatf("%s: core %0d still holds line %h writable", why, c, addr));
    end
  endfunction

  // Bookkeeping for snoop necessity
  function void note_instr(int core, pb_pkg::pb_line_addr_t addr);
    instr_given[key(core, addr)] = 1;
  endfunction

  function void note_grant(int core, pb_pkg::pb_line_addr_t addr, pb_pkg::pb_grant_e grant);
    if (grant == pb_pkg::GRANT_NONE) return;
    sharer_given[key(core, addr)] = 1;
    if (grant == pb_pkg::GRANT_UNIQUE) owner_given[key(core, addr)] = 1;
  endfunction

  function void check_snoop(int core, pb_pkg::pb_lane_kind_e kind, pb_pkg::pb_line_addr_t addr);
    core_line_t k;
    k = key(core, addr);
    case (kind)
      pb_pkg::LB_INVALIDATE_I: begin
        if (!instr_given.exists(k) && !cores[core].prefetch_outstanding(addr)) begin
          pb_tb_log::error($sformatf("unneeded InvalidateI to core %0d for line %h: no fetch or prefetch data was sent since the last one", core, addr));
        end
        if (instr_given.exists(k)) instr_given.delete(k);
        if (l1i_may.exists(k) && !cores[core].fetch_busy.exists(addr) && !svb_hit_seen.exists(k) &&
            pb_tb_log::cycle - l1i_may[k] > 200) begin
          l1i_may.delete(k);
          l1i_cleared[k] = pb_tb_log::cycle;
        end
      end
      pb_pkg::LB_SNOOP_SHARED: begin
        if (!owner_given.exists(k)) begin
          pb_tb_log::error($sformatf("unneeded SnoopShared to core %0d for line %h: the core was not granted Unique since its last snoop", core, addr));
        end
        if (owner_given.exists(k)) owner_given.delete(k);
      end
      pb_pkg::LB_SNOOP_INV_D: begin
        if (!sharer_given.exists(k)) begin
          pb_tb_log::error($sformatf("unneeded SnoopInvalidateD to core %0d for line %h: the core was not granted the line since its last invalidation", core, addr));
        end
        if (sharer_given.exists(k)) sharer_given.delete(k);
        if (owner_given.exists(k)) owner_given.delete(k);
      end
      default: pb_tb_log::error($sformatf("snoop kind %s is not a snoop", kind.name()));
    endcase
  endfunction

  // Request tracking
  function void req_queued(pb_tb_req r);
    int k;
    k = req_key(r.core, r.lane, r.key_id);
    if (outstanding.exists(k)) begin
      pb_tb_log::error($sformatf("testbench reused ID %0d on core %0d lane %0d", r.req.id, r.core, r.lane));
    end
    r.queued_at = pb_tb_log::cycle;
    outstanding[k] = r;
  endfunction

  function pb_tb_req req_find(int core, int lane, int key_id);
    int k;
    k = req_key(core, lane, key_id);
    if (!outstanding.exists(k)) return null;
    return outstanding[k];
  endfunction

  function void req_done(pb_tb_req r);
    int k;
    longint latency;
    k = req_key(r.core, r.lane, r.key_id);
    outstanding.delete(k);
    answered++;
    latency = pb_tb_log::cycle - r.accepted_at;
    latency_sum[r.lane] += latency;
    latency_count[r.lane]++;
    if (latency > latency_max[r.lane]) latency_max[r.lane] = int'(latency);
  endfunction

  // Fail any request waiting past the bound
  function void watchdog();
    foreach (outstanding[k]) begin
      pb_tb_req r;
      r = outstanding[k];
      if (pb_tb_log::cycle - r.queued_at > knobs.watchdog) begin
        pb_tb_log::error($sformatf("hang: core %0d %s id %0d line %h queued at %0d (accepted %0d) has no answer after %0d cycles",
                                   r.core, r.req.op.name(), r.req.id, r.req.addr, r.queued_at, r.accepted_at, knobs.watchdog));
        r.queued_at = pb_tb_log::cycle;
      end
    end
  endfunction

  // A CboInval of the line is in flight, so its modified data may be discarded
  function bit inval_pending(pb_pkg::pb_line_addr_t addr);
    foreach (outstanding[k]) begin
      if (outstanding[k].req.op == pb_pkg::RQ_CBO_INVAL && outstanding[k].req.addr == addr && outstanding[k].accepted) return 1;
    end
    return 0;
  endfunction

  // A write of a log line may overtake reads of it that are in flight
  function void log_written(pb_pkg::pb_log_line_t line, pb_pkg::pb_line_t value);
    foreach (outstanding[k]) begin
      if (outstanding[k].req.op == pb_pkg::RQ_LOG_READ && outstanding[k].req.log_line == line) outstanding[k].log_values.push_back(value);
    end
  endfunction

  // Log lines of this bank
  function bit log_way_enabled(pb_pkg::pb_log_line_t line);
    int way;
    way = int'(pb_pkg::pb_log_way(line));
    return way >= pb_pkg::NUM_WAYS - log_ways;
  endfunction

  function void note_index(pb_pkg::pb_line_addr_t addr, pb_pkg::pb_idx_ptr_t ptr);
    index_sent[{addr, ptr}] = 1;
  endfunction

  function bit index_known(pb_pkg::pb_line_addr_t addr, pb_pkg::pb_idx_ptr_t ptr);
    return index_sent.exists({addr, ptr});
  endfunction

  // Reset: dirty data in the cluster is lost, the home memory is the truth again
  function void on_reset();
    golden.delete();
    foreach (fabric.memory[a]) golden[a] = fabric.memory[a];
    expect_override.delete();
    index_sent.delete();
    instr_given.delete();
    l1i_may.delete();
    svb_hit_seen.delete();
    l1i_cleared.delete();
    sharer_given.delete();
    owner_given.delete();
    foreach (outstanding[k]) begin
      if (outstanding[k].req.op == pb_pkg::RQ_LOG_WRITE) log_mem.delete(outstanding[k].req.log_line);
    end
    log_writing.delete();
    outstanding.delete();
  endfunction
endclass
