  // Maintenance tests of the top-level testbench, part of pb_top_tests

  localparam int MAINT_POLLS_MAX = 100000;
  localparam int LINE_IDLE_MAX = 50000;
  localparam int MATRIX_STATES = 8;
  localparam int RANGE_SETS = 4;
  localparam int RANGE_QUIET = 5;
  localparam int RANGE_BUSY = 2;
  localparam int TRACE_PASSES = 40;

  typedef struct {
    pb_fab_req_op_e op;
    longint cycle;
  } maint_fab_seen_t;

  typedef struct {
    int core;
    pb_snoop_kind_e kind;
    longint cycle;
  } maint_snoop_seen_t;

  // Fabric requests and core snoops of each line, and the interrupt, as the pins showed them
  maint_fab_seen_t fab_seen[pb_line_addr_t][$];
  maint_snoop_seen_t snoop_seen[pb_line_addr_t][$];
  bit pins_watched;

  // Block in each SVB entry, from the allocations and endings inside the L2
  typedef struct {
    bit held;
    pb_line_addr_t addr;
    int stream;
    int gen;
    longint since;
  } maint_svb_entry_t;

  maint_svb_entry_t svb_entries[NUM_CORES][SVB_BLOCKS];
  longint irq_first = -1;
  longint irq_high_cycles;

  // Tests of this group
  function bit maint_test(string test_name);
    return test_name inside {"tc_cbo_race", "rt_top_cbo_1", "rt_top_cbo_2", "tc_flush_range_streaming",
                             "tc_flush_all_streaming", "tc_maint_busy"};
  endfunction

  // Dispatch within the group
  task run_maint_test();
    case (name)
      "tc_cbo_race": cbo_race(0);
      "rt_top_cbo_1", "rt_top_cbo_2": cbo_race(1);
      "tc_flush_range_streaming": flush_range_streaming();
      "tc_flush_all_streaming": flush_all_streaming();
      "tc_maint_busy": maint_busy();
      default: fail($sformatf("no maintenance test named %s", name));
    endcase
  endtask

  // Record fabric requests, core snoops and the interrupt at every edge
  task watch_pins();
    forever begin
      @(posedge env.core_vif.i_clk);
      if (!env.core_vif.i_rst_n) continue;
      if (env.fab_vif.o_fab_req_valid && env.fab_vif.i_fab_req_ready) begin
        maint_fab_seen_t request;
        request.op = env.fab_vif.o_fab_req.op;
        request.cycle = env.cycle;
        fab_seen[env.fab_vif.o_fab_req.addr].push_back(request);
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (env.core_vif.o_snoop_valid[core]) begin
          maint_snoop_seen_t snoop;
          snoop.core = core;
          snoop.kind = env.core_vif.o_snoop[core].kind;
          snoop.cycle = env.cycle;
          snoop_seen[env.core_vif.o_snoop[core].addr].push_back(snoop);
        end
      end
      if (env.apb_vif.o_irq) begin
        if (irq_first < 0) irq_first = env.cycle;
        irq_high_cycles++;
      end
      watch_svb();
    end
  endtask

  // Follow the blocks held in the SVBs. The discard of a replaced block can be reported after the
  // allocation that replaced it, so an ending frees its entry only if its stream and generation match
  function void watch_svb();
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
        pb_svb_end_t ending;
        ending = env.stream_vif.block_end[core][kind];
        if (ending.valid && svb_entries[core][ending.entry].stream == int'(ending.stream)
            && svb_entries[core][ending.entry].gen == int'(ending.gen))
          svb_entries[core][ending.entry].held = 0;
      end
      if (env.stream_vif.alloc_fire[core]) begin
        maint_svb_entry_t entry;
        entry.held = 1;
        entry.addr = env.stream_vif.alloc_addr[core];
        entry.stream = int'(env.stream_vif.alloc_stream[core]);
        entry.gen = int'(env.stream_vif.alloc_gen[core]);
        entry.since = env.cycle;
        svb_entries[core][env.stream_vif.alloc_entry[core]] = entry;
      end
    end
  endfunction

  // Fabric requests of one kind for a line within a window of cycles
  function int fab_count(pb_line_addr_t addr, pb_fab_req_op_e op, longint from, longint upto);
    int count;
    count = 0;
    if (!fab_seen.exists(addr)) return 0;
    foreach (fab_seen[addr][i]) begin
      if (fab_seen[addr][i].op == op && fab_seen[addr][i].cycle >= from && fab_seen[addr][i].cycle <= upto)
        count++;
    end
    return count;
  endfunction

  // Fabric requests of any line within a window of cycles
  function int fab_total(longint from, longint upto);
    int count;
    count = 0;
    foreach (fab_seen[addr]) begin
      foreach (fab_seen[addr][i]) count += fab_seen[addr][i].cycle >= from && fab_seen[addr][i].cycle <= upto;
    end
    return count;
  endfunction

  // Snoops of one kind to any core for a line within a window of cycles
  function int snoop_count(pb_line_addr_t addr, pb_snoop_kind_e kind, longint from, longint upto);
    int count;
    count = 0;
    if (!snoop_seen.exists(addr)) return 0;
    foreach (snoop_seen[addr][i]) begin
      if (snoop_seen[addr][i].kind == kind && snoop_seen[addr][i].cycle >= from && snoop_seen[addr][i].cycle <= upto)
        count++;
    end
    return count;
  endfunction

  // Four cores on the trace with logging and streaming, every error kind raising the interrupt
  task maint_bring_up(ref pb_line_addr_t trace[$]);
    boot();
    if (!pb_top_read_trace(TRACE_FILE, trace) || trace.size() == 0) begin
      fail($sformatf("cannot read the trace %s", TRACE_FILE));
      trace.delete();
      return;
    end
    bring_up_streaming(0);
    env.ref_model.streams.loaded();
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, pb_regs_map_pkg::ERR_IRQ_ENABLE_BITS);
    if (!pins_watched) begin
      pins_watched = 1;
      fork
        watch_pins();
      join_none
    end
    foreach (env.cores[core]) env.cores[core].start_trace(trace, TRACE_PASSES * trace.size());
    $display("[test] cycle %0d: four cores stream the trace of %0d lines, every error kind enabled for o_irq",
             env.cycle, trace.size());
  endtask

  // Wait until no directed operation, request or fabric transaction works on a line
  task wait_line_idle(pb_line_addr_t addr);
    int calm;
    calm = 0;
    for (int waited = 0; waited < LINE_IDLE_MAX; waited++) begin
      bit busy;
      env.wait_cycles(1);
      busy = env.fabric.txn_by_line.exists(addr) || env.fabric.locked.exists(addr);
      foreach (env.cores[core]) begin
        busy |= env.cores[core].op_q.size() > 0 || env.cores[core].line_busy.exists(addr)
            || env.cores[core].chained.exists(addr) || env.cores[core].fetch_by_addr.exists(addr);
      end
      calm = busy ? 0 : calm + 1;
      if (calm >= 10) return;
    end
    fail($sformatf("line %0h still busy after %0d cycles", addr, LINE_IDLE_MAX));
  endtask

  // The interrupt stays low in a run without injected errors
  function void check_irq_quiet();
    if (irq_first >= 0)
      fail($sformatf("o_irq high for %0d cycles from cycle %0d in a run without errors", irq_high_cycles,
                     irq_first));
  endfunction

  // Log ways as bring-up left them
  task check_log_ways(int ways, string when);
    logic [31:0] value;
    apb.read(pb_regs_map_pkg::REG_LOG_STATUS, value);
    if (int'(value[pb_regs_map_pkg::LOG_STATUS_WAYS_LSB+:pb_regs_map_pkg::LOG_STATUS_WAYS_W]) != ways
        || value[pb_regs_map_pkg::LOG_STATUS_PENDING_LSB])
      fail($sformatf("LOG_STATUS reads %08h %s, expected %0d ways and nothing pending", value, when, ways));
  endtask

  // End of every test of the group
  task maint_finish(pb_line_addr_t lines[$]);
    drain(1000000);
    env.report_progress("drained");
    flush_sweep(lines);
    check_block_endings();
    judge_predictions();
    check_no_errors();
    check_irq_quiet();
  endtask

  // Cbo operations from every core against stores, loads, fetches and external snoops
  task cbo_race(bit random_run);
    pb_line_addr_t trace[$];
    pb_line_addr_t hot[$];
    pb_line_addr_t pool[$];
    pb_top_op_e cbos[3];
    int maint_before;
    int snoops_before;
    int rounds;
    cbos = '{OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL};
    maint_bring_up(trace);
    if (trace.size() == 0) return;
    run_for(5000);

    // Each Cbo on a line in each state, alone on its line, grants clean so that only stores dirty it
    cfg.grant_dirty_pct = 0;
    for (int c = 0; c < 3; c++) begin
      for (int state = 0; state < MATRIX_STATES; state++) begin
        cbo_in_state(cbos[c], state, pb_top_addr(data_base, 1024 + 16 * c + state));
      end
    end
    cfg.grant_dirty_pct = 10;
    env.report_progress("Cbo in every state");

    // Hot lines: data lines and code lines that every core fetches and streams
    for (int i = 0; i < 8; i++) hot.push_back(pb_top_addr(data_base, i * 5));
    for (int i = 0; i < 8; i++) hot.push_back(trace[(i * 379 + 17) % trace.size()]);
    pool = hot;
    for (int i = 0; i < 16; i++) pool.push_back(pb_top_addr(data_base, 64 + i * 3));
    cfg.ext_pool = hot;
    cfg.ext_rate = random_run ? 20 : 10;
    if (random_run) begin
      cfg.req_ready_pct = 50 + $urandom_range(40);
      cfg.dout_ready_pct = 50 + $urandom_range(40);
      cfg.rsp_ready_pct = 50 + $urandom_range(40);
      $display("[test] fabric ready %0d%% for requests, %0d%% for data out, %0d%% for responses",
               cfg.req_ready_pct, cfg.dout_ready_pct, cfg.rsp_ready_pct);
    end
    foreach (env.cores[core]) begin
      env.cores[core].start_data(pool, 1000000, random_run ? 60 : 40);
      env.cores[core].cbo_pct = 20;
    end

    // Aimed rounds: one line, a Cbo from one core and the other three cores and the home within cycles
    maint_before = env.fabric.requests_of(FREQ_CLEAN_SHARED) + env.fabric.requests_of(FREQ_CLEAN_INVALID)
        + env.fabric.requests_of(FREQ_MAKE_INVALID);
    snoops_before = env.fabric.ext_snoops;
    rounds = random_run ? 400 : 144;
    for (int round = 0; round < rounds; round++) begin
      pb_line_addr_t line;
      pb_top_op_e others[3];
      pb_top_op_e ops[NUM_CORES];
      int offsets[NUM_CORES];
      int cbo_core;
      int ext_offset;
      bit ext_write;
      int next;
      line = hot[random_run ? $urandom_range(hot.size() - 1) : round % hot.size()];
      cbo_core = random_run ? $urandom_range(NUM_CORES - 1) : (round / hot.size()) % NUM_CORES;
      others = '{OP_STORE, OP_LOAD, OP_FETCH};
      next = random_run ? $urandom_range(2) : round % 3;
      foreach (ops[core]) begin
        if (core == cbo_core) begin
          ops[core] = cbos[random_run ? $urandom_range(2) : (round / 3) % 3];
        end else begin
          ops[core] = others[next];
          next = (next + 1) % 3;
        end
        offsets[core] = random_run ? $urandom_range(3) : (round + core) % 4;
      end
      ext_offset = random_run ? $urandom_range(3) : round % 4;
      ext_write = random_run ? $urandom_range(1) != 0 : round % 2 != 0;
      for (int t = 0; t < 4; t++) begin
        foreach (ops[core]) if (offsets[core] == t) env.cores[core].push_op(ops[core], line);
        if (ext_offset == t) env.fabric.ask_ext(line, ext_write);
        env.wait_cycles(1);
      end
      env.wait_cycles(random_run ? $urandom_range(200, 20) : 60 + (round % 5) * 20);
      if (round % 32 == 31) env.report_progress($sformatf("round %0d", round + 1));
    end
    $display("[test] cycle %0d: %0d aimed rounds, %0d maintenance requests and %0d external snoops in them",
             env.cycle, rounds,
             env.fabric.requests_of(FREQ_CLEAN_SHARED) + env.fabric.requests_of(FREQ_CLEAN_INVALID)
             + env.fabric.requests_of(FREQ_MAKE_INVALID) - maint_before, env.fabric.ext_snoops - snoops_before);
    if (env.fabric.ext_snoops == snoops_before) fail("no external snoop reached the block during the rounds");
    maint_finish(pool);
  endtask

  // One Cbo from core 0 on a line brought into one state, and the outcome of Interface, Data requests
  task cbo_in_state(pb_top_op_e cbo, int state, pb_line_addr_t line);
    longint start;
    longint done;
    bit dirty;
    int writes;
    string what;
    pb_fab_req_op_e maint_op;
    pb_fab_req_op_e write_op;
    what = $sformatf("%s of line %0h in state %0d", cbo.name(), line, state);
    dirty = state inside {3, 4, 6};
    case (state)
      // Shared by two L1-Ds
      1: begin
        env.cores[1].push_op(OP_LOAD, line);
        wait_line_idle(line);
        env.cores[2].push_op(OP_LOAD, line);
      end
      // One L1-D copy, E or S as the fabric grants
      2: env.cores[1].push_op(OP_LOAD, line);
      // Modified in another core's L1-D
      3: env.cores[1].push_op(OP_STORE, line);
      // Modified in the L2 only
      4: begin
        env.cores[1].push_op(OP_STORE, line);
        env.cores[1].push_op(OP_EVICT, line);
      end
      // Another core's L1-I
      5: env.cores[2].push_op(OP_FETCH, line);
      // Modified in the requester's own L1-D, written back before the Cbo
      6: env.cores[0].push_op(OP_STORE, line);
      // The requester's L1-I beside another core's L1-D
      7: begin
        env.cores[0].push_op(OP_FETCH, line);
        env.cores[3].push_op(OP_LOAD, line);
      end
      // Not held in the cluster
      default: ;
    endcase
    wait_line_idle(line);
    start = env.cycle;
    env.cores[0].push_op(cbo, line);
    wait_line_idle(line);
    done = env.cycle;

    case (cbo)
      OP_CBO_CLEAN: begin
        maint_op = FREQ_CLEAN_SHARED;
        write_op = FREQ_WRITE_CLEAN;
      end
      OP_CBO_FLUSH: begin
        maint_op = FREQ_CLEAN_INVALID;
        write_op = FREQ_WRITEBACK;
      end
      default: begin
        maint_op = FREQ_MAKE_INVALID;
        write_op = FREQ_WRITEBACK;
      end
    endcase
    if (fab_count(line, maint_op, start, done) != 1)
      fail($sformatf("%s: %0d %s requests, expected one", what, fab_count(line, maint_op, start, done),
                     maint_op.name()));
    writes = fab_count(line, FREQ_WRITEBACK, start, done) + fab_count(line, FREQ_WRITE_CLEAN, start, done);
    if (cbo == OP_CBO_INVAL) begin
      if (writes != 0) fail($sformatf("%s: modified data written to memory %0d times", what, writes));
    end else if (writes != int'(dirty) || fab_count(line, write_op, start, done) != int'(dirty)) begin
      fail($sformatf("%s: %0d WriteBack or WriteClean requests, expected %0d %s", what, writes, int'(dirty),
                     write_op.name()));
    end
    if (cbo == OP_CBO_CLEAN) begin
      if (fab_count(line, FREQ_EVICT, start, done) != 0) fail($sformatf("%s: the line was evicted", what));
      if (snoop_count(line, SNP_INVALIDATE_I, start, done) + snoop_count(line, SNP_INVALIDATE_D, start, done) != 0)
        fail($sformatf("%s: a copy was invalidated", what));
      env.ref_model.check_no_owner(line, env.cycle, what);
    end else begin
      env.ref_model.check_gone(line, env.cycle, what);
    end
    env.ref_model.check_memory_current(line, env.cycle, {what, ", memory after the answer"});
    $display("[test] cycle %0d: %s answered after %0d cycles, %0d maintenance and %0d write requests",
             env.cycle, what, done - start, fab_count(line, maint_op, start, done), writes);

    // The line reads its value again from the L2 or memory
    env.cores[3].push_op(OP_LOAD, line);
    env.cores[2].push_op(OP_FETCH, line);
    wait_line_idle(line);
  endtask

  // The line lies in the flushed bank and sets
  function bit in_range(pb_line_addr_t addr, int bank, int first_set);
    return int'(pb_addr_bank(addr)) == bank && int'(pb_addr_set(addr)) >= first_set
        && int'(pb_addr_set(addr)) < first_set + RANGE_SETS;
  endfunction

  // Lines whose newest entries lie in the log lines of the range, in either log way
  function void logged_in_range(int bank, int first_set, ref bit lines[pb_line_addr_t]);
    lines.delete();
    for (int set = first_set; set < first_set + RANGE_SETS; set++) begin
      for (int way = 0; way < LOG_WAYS_MAX; way++) begin
        int log_line;
        log_line = way * NUM_BANKS * SETS_PER_BANK + set * NUM_BANKS + bank;
        foreach (env.cores[core]) begin
          pb_top_log_epoch epoch;
          epoch = env.ref_model.streams.current_epoch(core);
          if (epoch == null) continue;
          for (int slot = 0; slot < LOG_ENTRIES_PER_LINE; slot++) begin
            int seq;
            seq = epoch.seq_at(log_line, slot);
            if (seq >= 0 && seq < epoch.addr.size()) lines[epoch.addr[seq]] = 1;
          end
        end
      end
    end
  endfunction

  // Every way of one set, one FLUSH_SET_WAY at a time
  task flush_set(int bank, int set, ref int busy_total);
    logic [31:0] status;
    int busy_reads;
    bit refused;
    for (int way = 0; way < NUM_WAYS; way++) begin
      apb.maint_try(MAINT_FLUSH_SET_WAY, bank, set, way, refused);
      if (refused) begin
        fail($sformatf("FLUSH_SET_WAY of bank %0d set %0d way %0d refused on an idle engine", bank, set, way));
        continue;
      end
      apb.maint_wait($sformatf("FLUSH_SET_WAY of bank %0d set %0d way %0d", bank, set, way), MAINT_POLLS_MAX,
                     status, busy_reads);
      busy_total += busy_reads;
    end
  endtask

  // Flush the sets of lines that the SVBs hold, and store into each line from another core before the
  // holder fetches it again: an SVB copy that the flush left would then answer with stale data
  task flush_svb_sets();
    pb_line_addr_t held[$];
    int holder[$];
    longint since[$];
    longint start;
    int busy_total;
    int fetched;
    // Take blocks that the SVBs have held for 300 cycles. The stream model leaves the blocks open
    // while victim notices may drop, so the allocations inside the L2 name them
    foreach (env.cores[core]) begin
      foreach (svb_entries[core][entry]) begin
        maint_svb_entry_t block;
        block = svb_entries[core][entry];
        if (held.size() >= 4 || !block.held || block.since + 300 > env.cycle || block.addr inside {held}) continue;
        held.push_back(block.addr);
        holder.push_back(core);
        since.push_back(block.since);
      end
    end
    if (held.size() == 0) begin
      fail("no line was held in an SVB when the sets of SVB lines were to be flushed");
      return;
    end
    start = env.cycle;
    busy_total = 0;
    foreach (held[i]) begin
      flush_set(int'(pb_addr_bank(held[i])), int'(pb_addr_set(held[i])), busy_total);
      env.cores[(holder[i]+1)%NUM_CORES].push_op(OP_STORE, held[i]);
    end
    foreach (held[i]) begin
      bit seen;
      seen = 0;
      if (snoop_seen.exists(held[i])) begin
        foreach (snoop_seen[held[i]][j]) begin
          seen |= snoop_seen[held[i]][j].core == holder[i] && snoop_seen[held[i]][j].kind == SNP_INVALIDATE_I
              && snoop_seen[held[i]][j].cycle >= since[i];
        end
      end
      if (!seen)
        fail($sformatf("core %0d got no InvalidateI for line %0h, held in its SVB when its set was flushed",
                       holder[i], held[i]));
    end
    run_for(5000);
    fetched = 0;
    foreach (held[i]) begin
      foreach (env.cores[holder[i]].latencies[j]) begin
        fetched += env.cores[holder[i]].latencies[j].addr == held[i] && env.cores[holder[i]].latencies[j].t0 > start;
      end
    end
    $display("[test] cycle %0d: sets of %0d SVB lines flushed and the lines stored, %0d fetches of them by their holders since",
             env.cycle, held.size(), fetched);
  endtask

  // Set/way flush of a range of sets, its log lines freshly written, while the cores stream and store
  task flush_range_streaming();
    pb_line_addr_t trace[$];
    pb_line_addr_t pool[$];
    pb_line_addr_t quiet[$];
    pb_line_addr_t sweep[$];
    pb_line_addr_t range_code[$];
    pb_log_line_t last_log;
    int marks[NUM_CORES];
    logic [31:0] status;
    longint flush_start;
    longint flush_end;
    longint reread;
    int bank;
    int first_set;
    int commands;
    int busy_total;
    int streamed_after;
    int streamed_logged;
    int stray_writes;
    bit logged[pb_line_addr_t];
    maint_bring_up(trace);
    if (trace.size() == 0) return;
    run_for(15000);

    // Range: the sets of core 0's newest log lines, so that the streams still read them
    last_log = pb_log_line_t'(env.ref_model.streams.current_epoch(0).line_of(
        env.ref_model.streams.current_epoch(0).addr.size()) - 1);
    bank = int'(pb_log_bank(last_log));
    first_set = int'(pb_log_set(last_log)) - (RANGE_SETS - 1);
    if (first_set < 0) first_set = 0;
    foreach (trace[i]) begin
      if (in_range(trace[i], bank, first_set) && !(trace[i] inside {range_code})) range_code.push_back(trace[i]);
    end
    $display("[test] cycle %0d: range is bank %0d, sets %0d to %0d, with log line %0d and %0d code lines",
             env.cycle, bank, first_set, first_set + RANGE_SETS - 1, last_log, range_code.size());

    // Lines of the range in several states, left alone from now on, and lines that traffic keeps using
    for (int set = first_set; set < first_set + RANGE_SETS; set++) begin
      for (int k = 0; k < RANGE_QUIET; k++) begin
        pb_line_addr_t line;
        int core;
        line = pb_top_line_at(300 + k, set, bank);
        core = (set + k) % NUM_CORES;
        quiet.push_back(line);
        case (k)
          0: env.cores[core].push_op(OP_STORE, line);
          1: begin
            env.cores[core].push_op(OP_STORE, line);
            env.cores[core].push_op(OP_EVICT, line);
          end
          2: begin
            env.cores[core].push_op(OP_LOAD, line);
            env.cores[(core+1)%NUM_CORES].push_op(OP_LOAD, line);
          end
          3: env.cores[core].push_op(OP_FETCH, line);
          default: env.cores[core].push_op(OP_LOAD, line);
        endcase
      end
      for (int k = 0; k < RANGE_BUSY; k++) pool.push_back(pb_top_line_at(400 + k, set, bank));
    end
    foreach (quiet[i]) wait_line_idle(quiet[i]);
    for (int i = 0; i < 16; i++) pool.push_back(pb_top_addr(data_base, i * 3));
    for (int i = 0; i < 4 && i < range_code.size(); i++) pool.push_back(range_code[i]);
    foreach (env.cores[core]) env.cores[core].start_data(pool, 1000000, 40);
    run_for(3000);

    // One FLUSH_SET_WAY per set and way, the log ways included
    flush_start = env.cycle;
    commands = 0;
    busy_total = 0;
    for (int set = first_set; set < first_set + RANGE_SETS; set++) begin
      flush_set(bank, set, busy_total);
      commands += NUM_WAYS;
    end
    flush_end = env.cycle;
    $display("[test] cycle %0d: %0d set/way flushes in %0d cycles, BUSY read in %0d polls", env.cycle, commands,
             flush_end - flush_start, busy_total);
    if (busy_total == 0) fail("MAINT_STATUS.BUSY never read 1 during the set/way flushes");

    // DONE stays set until written with 1
    apb.read(pb_regs_map_pkg::REG_MAINT_STATUS, status);
    if (!status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB] || status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB])
      fail($sformatf("MAINT_STATUS reads %08h after the last flush", status));
    apb.write(pb_regs_map_pkg::REG_MAINT_STATUS, 32'(1) << pb_regs_map_pkg::MAINT_STATUS_DONE_LSB);
    apb.read(pb_regs_map_pkg::REG_MAINT_STATUS, status);
    if (status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB] || status[pb_regs_map_pkg::MAINT_STATUS_BUSY_LSB])
      fail($sformatf("MAINT_STATUS reads %08h after DONE was written with 1", status));
    check_log_ways(2, "after the set/way flushes");

    // Dirty lines are in memory and no L1 keeps a copy
    foreach (quiet[i]) begin
      env.ref_model.check_memory_current(quiet[i], env.cycle, "memory after the set/way flush");
      env.ref_model.check_gone(quiet[i], env.cycle, "set/way flush");
    end

    // A log line written back as data would name a line the home never served
    stray_writes = 0;
    foreach (fab_seen[addr]) begin
      foreach (fab_seen[addr][i]) begin
        if (fab_seen[addr][i].cycle < flush_start || fab_seen[addr][i].cycle > flush_end) continue;
        if (!(fab_seen[addr][i].op inside {FREQ_WRITEBACK, FREQ_WRITE_CLEAN, FREQ_EVICT})) continue;
        if (env.fabric.read_times.exists(addr)) continue;
        stray_writes++;
        if (stray_writes <= 4)
          fail($sformatf("%s of line %0h at cycle %0d, which the cluster never read", fab_seen[addr][i].op.name(),
                         addr, fab_seen[addr][i].cycle));
      end
    end

    // The next access of each flushed line reads memory again
    reread = env.cycle;
    foreach (quiet[i]) env.cores[(i+1)%NUM_CORES].push_op(i % 2 != 0 ? OP_FETCH : OP_LOAD, quiet[i]);
    foreach (quiet[i]) wait_line_idle(quiet[i]);
    foreach (quiet[i]) begin
      if (!env.fabric.read_between(quiet[i], reread, env.cycle))
        fail($sformatf("line %0h was answered after the set/way flush without a fabric read", quiet[i]));
    end
    $display("[test] cycle %0d: %0d flushed lines checked in memory and read again from the fabric", env.cycle,
             quiet.size());

    // Flush what the SVBs hold
    flush_svb_sets();

    // Streams go on over the log lines of the flushed sets, which the flush leaves in place
    logged_in_range(bank, first_set, logged);
    foreach (env.cores[core]) marks[core] = env.cores[core].latencies.size();
    run_for(15000);
    streamed_after = 0;
    streamed_logged = 0;
    foreach (env.cores[core]) begin
      streamed_after += streamed_since(core, marks[core]);
      for (int i = marks[core]; i < env.cores[core].latencies.size(); i++) begin
        if (env.cores[core].latencies[i].streamed && logged.exists(env.cores[core].latencies[i].addr))
          streamed_logged++;
      end
    end
    $display("[test] %0d fetches streamed after the set/way flushes, %0d of them of the %0d lines logged in the range",
             streamed_after, streamed_logged, logged.size());
    if (streamed_after == 0) fail("no fetch was streamed after the set/way flushes");
    if (streamed_logged == 0) fail("no line logged in the flushed log lines was streamed after the flushes");
    sweep = pool;
    foreach (quiet[i]) sweep.push_back(quiet[i]);
    maint_finish(sweep);
  endtask

  // Whole-cache flush for power-down with every core streaming, then the cores stop
  task flush_all_streaming();
    pb_line_addr_t trace[$];
    pb_line_addr_t pool[$];
    logic [31:0] status;
    longint start;
    longint quiet_from;
    int busy_reads;
    int marks[NUM_CORES];
    int streamed_during;
    int modified;
    bit refused;
    maint_bring_up(trace);
    if (trace.size() == 0) return;
    for (int i = 0; i < 24; i++) pool.push_back(pb_top_addr(data_base, i * 3));
    for (int i = 0; i < 8; i++) pool.push_back(trace[(i * 211 + 5) % trace.size()]);
    cfg.ext_pool = pool;
    cfg.ext_rate = 10;
    foreach (env.cores[core]) env.cores[core].start_data(pool, 1000000, 40);
    run_for(20000);

    // Flush while all four cores stream and store
    foreach (env.cores[core]) marks[core] = env.cores[core].latencies.size();
    start = env.cycle;
    apb.maint_try(MAINT_FLUSH_ALL, 0, 0, 0, refused);
    if (refused) fail("FLUSH_ALL refused on an idle engine");
    apb.maint_wait("FLUSH_ALL under streaming", MAINT_POLLS_MAX, status, busy_reads);
    streamed_during = 0;
    foreach (env.cores[core]) streamed_during += streamed_since(core, marks[core]);
    $display("[test] cycle %0d: FLUSH_ALL under streaming took %0d cycles, BUSY in %0d polls, %0d fetches streamed meanwhile",
             env.cycle, env.cycle - start, busy_reads, streamed_during);
    if (busy_reads == 0) fail("MAINT_STATUS.BUSY never read 1 during FLUSH_ALL");
    check_log_ways(2, "after FLUSH_ALL under streaming");
    cfg.ext_rate = 0;

    // The cores stop, with modified lines still in their L1-Ds, and the power-down flush runs
    drain(1000000);
    env.report_progress("cores stopped");
    modified = 0;
    foreach (env.cores[core]) begin
      foreach (env.cores[core].l1d_state[addr]) modified += env.cores[core].l1d_state[addr] == MESI_M;
    end
    $display("[test] cycle %0d: the cores hold %0d modified lines in their L1-Ds before the power-down flush",
             env.cycle, modified);
    apb.maint_try(MAINT_FLUSH_ALL, 0, 0, 0, refused);
    if (refused) fail("FLUSH_ALL refused on an idle engine");
    apb.maint_wait("FLUSH_ALL for power-down", MAINT_POLLS_MAX, status, busy_reads);
    env.wait_quiet(20000);
    foreach (env.cores[core]) begin
      if (env.cores[core].l1d_state.size() != 0 || env.cores[core].l1i_value.size() != 0)
        fail($sformatf("core %0d still holds %0d L1-D and %0d L1-I lines after the power-down flush", core,
                       env.cores[core].l1d_state.size(), env.cores[core].l1i_value.size()));
    end
    foreach (env.ref_model.history[addr]) begin
      env.ref_model.check_memory_current(addr, env.cycle, "memory after the power-down flush");
    end
    foreach (trace[i]) env.ref_model.check_memory_current(trace[i], env.cycle, "memory of a code line after the power-down flush");
    $display("[test] cycle %0d: memory checked for %0d written lines and the trace", env.cycle,
             env.ref_model.history.size());

    // Nothing is left to write: another flush makes no fabric request
    quiet_from = env.cycle;
    apb.maint_try(MAINT_FLUSH_ALL, 0, 0, 0, refused);
    if (refused) fail("FLUSH_ALL refused on an idle engine");
    apb.maint_wait("FLUSH_ALL of an empty cache", MAINT_POLLS_MAX, status, busy_reads);
    env.wait_quiet(20000);
    if (fab_total(quiet_from, env.cycle) != 0)
      fail($sformatf("FLUSH_ALL of an empty cache made %0d fabric requests", fab_total(quiet_from, env.cycle)));
    check_log_ways(2, "after the power-down flush");
    check_block_endings();
    judge_predictions();
    check_no_errors();
    check_irq_quiet();
  endtask

  // Expect a maintenance command written while another runs to be refused
  task expect_refused(pb_maint_op_e op, int bank, int set, int way, string running);
    bit refused;
    apb.maint_try(op, bank, set, way, refused);
    $display("[test] cycle %0d: %s written while %s runs: %s", env.cycle, op.name(), running,
             refused ? "refused" : "accepted");
    if (!refused) fail($sformatf("%s written while %s runs was not refused with PSLVERR", op.name(), running));
  endtask

  // A busy read of MAINT_STATUS and MAINT_CMD showing the running command
  task expect_running(pb_maint_op_e op, string what);
    logic [31:0] value;
    apb.read(pb_regs_map_pkg::REG_MAINT_STATUS, value);
    if (!value[pb_regs_map_pkg::MAINT_STATUS_BUSY_LSB] || value[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB])
      fail($sformatf("MAINT_STATUS reads %08h while %s runs", value, what));
    apb.read(pb_regs_map_pkg::REG_MAINT_CMD, value);
    if (value != apb.maint_word(op, 0, 0, 0))
      fail($sformatf("MAINT_CMD reads %08h while %s runs, the refused writes changed it", value, what));
  endtask

  // Commands written while a flush or a log grow runs
  task maint_busy();
    pb_line_addr_t trace[$];
    pb_line_addr_t pool[$];
    bit on[NUM_CORES];
    bit near_only[NUM_CORES];
    logic [31:0] status;
    logic [31:0] value;
    int busy_reads;
    int pending_reads;
    int per_core;
    bit refused;
    maint_bring_up(trace);
    if (trace.size() == 0) return;
    per_core = 2 * NUM_BANKS * SETS_PER_BANK / NUM_CORES;
    for (int i = 0; i < 24; i++) pool.push_back(pb_top_addr(data_base, i * 3));
    for (int i = 0; i < 8; i++) pool.push_back(trace[(i * 211 + 5) % trace.size()]);
    foreach (env.cores[core]) begin
      env.cores[core].start_data(pool, 1000000, 40);
      on[core] = 1;
      near_only[core] = core < NUM_CORES / 2;
    end
    run_for(10000);

    // Flush, set/way flush and shrink while FLUSH_ALL runs, with two log ways
    apb.maint_try(MAINT_FLUSH_ALL, 0, 0, 0, refused);
    if (refused) fail("FLUSH_ALL refused on an idle engine");
    expect_running(MAINT_FLUSH_ALL, "FLUSH_ALL");
    expect_refused(MAINT_FLUSH_ALL, 0, 0, 0, "FLUSH_ALL");
    expect_refused(MAINT_FLUSH_SET_WAY, 1, 5, 3, "FLUSH_ALL");
    expect_refused(MAINT_SHRINK_LOG, 0, 0, 0, "FLUSH_ALL");
    expect_running(MAINT_FLUSH_ALL, "FLUSH_ALL");
    apb.maint_wait("FLUSH_ALL", MAINT_POLLS_MAX, status, busy_reads);
    check_log_ways(2, "after the refused shrink");

    // Down to one log way, the cores whose shares lie in way 14 stopped first
    program_ctrl(near_only, on, 0);
    resize_logs(0);
    run_for(3000);

    // A grow while FLUSH_ALL runs
    apb.maint_try(MAINT_FLUSH_ALL, 0, 0, 0, refused);
    if (refused) fail("FLUSH_ALL refused on an idle engine");
    expect_refused(MAINT_GROW_LOG, 0, 0, 0, "FLUSH_ALL");
    expect_running(MAINT_FLUSH_ALL, "FLUSH_ALL");
    apb.maint_wait("FLUSH_ALL", MAINT_POLLS_MAX, status, busy_reads);
    check_log_ways(1, "after the refused grow");

    // Flushes and a shrink while GROW_LOG runs
    apb.maint_try(MAINT_GROW_LOG, 0, 0, 0, refused);
    if (refused) fail("GROW_LOG refused on an idle engine with one log way");
    expect_running(MAINT_GROW_LOG, "GROW_LOG");
    expect_refused(MAINT_FLUSH_ALL, 0, 0, 0, "GROW_LOG");
    expect_refused(MAINT_FLUSH_SET_WAY, 0, 7, 2, "GROW_LOG");
    expect_refused(MAINT_SHRINK_LOG, 0, 0, 0, "GROW_LOG");
    expect_running(MAINT_GROW_LOG, "GROW_LOG");
    pending_reads = 0;
    for (int poll = 0; poll < MAINT_POLLS_MAX; poll++) begin
      apb.read(pb_regs_map_pkg::REG_LOG_STATUS, value);
      pending_reads += value[pb_regs_map_pkg::LOG_STATUS_PENDING_LSB];
      apb.read(pb_regs_map_pkg::REG_MAINT_STATUS, status);
      if (status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB]) break;
    end
    apb.maint_wait("GROW_LOG", MAINT_POLLS_MAX, status, busy_reads);
    if (pending_reads == 0) fail("LOG_STATUS.PENDING never read 1 while GROW_LOG ran");
    check_log_ways(2, "after the grow");
    env.ref_model.streams.set_log_ways(2);
    $display("[test] cycle %0d: logs grown back to two ways, PENDING read in %0d polls", env.cycle, pending_reads);

    // The far shares start afresh, and every core logs again
    program_share(2, 2 * per_core + 64, per_core - 64);
    program_share(3, 3 * per_core + 64, per_core - 64);
    program_ctrl(on, on, 0);
    run_for(10000);
    maint_finish(pool);
  endtask
