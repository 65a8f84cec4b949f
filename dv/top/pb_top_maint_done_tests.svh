  // Maintenance completion tests of the top-level testbench, part of pb_top_tests

  localparam int DONE_HOLD_CYCLES = 3000;
  localparam int DONE_POLLS_MAX = 20000;
  localparam int DONE_READS_AFTER = 4;
  localparam int DONE_GAP_MAX = 3;
  localparam logic [31:0] DONE_ALL_WAYS = 32'h0000_ffff;

  // Tests of this group
  function bit maint_done_test(string test_name);
    return test_name inside {"tc_flush_done_after_writeback", "tc_maint_status_every_cycle"};
  endfunction

  // Dispatch within the group
  task run_maint_done_test();
    case (name)
      "tc_flush_done_after_writeback": flush_done_after_writeback();
      "tc_maint_status_every_cycle": maint_status_every_cycle();
      default: fail($sformatf("no maintenance completion test named %s", name));
    endcase
  endtask

  // Write one core's way mask
  task done_way_mask(int core, logic [31:0] mask);
    apb.write(pb_regs_map_pkg::REG_WAY_MASK + APB_ADDR_W'(core * pb_regs_map_pkg::WAY_MASK_STRIDE),
              mask);
  endtask

  // Leave a line modified in the L2 alone, in the one way that the core's mask allows
  task done_place_modified(int core, pb_line_addr_t line, int way);
    done_way_mask(core, 32'(1) << way);
    env.cores[core].push_op(OP_STORE, line);
    env.cores[core].push_op(OP_EVICT, line);
    env.wait_quiet(20000);
    done_way_mask(core, DONE_ALL_WAYS);
    if (env.cores[core].l1d_state_of(line) != MESI_I)
      fail($sformatf("core %0d still holds line %0h after its WriteBack", core, line));
    if (pb_top_line_matches(env.ref_model.current(line), env.fabric.memory_value(line), 0))
      fail($sformatf("memory already holds the stored value of line %0h before the flush", line));
  endtask

  // Leave a clean line in the L2 alone, in the one way that the core's mask allows
  task done_place_clean(int core, pb_line_addr_t line, int way);
    done_way_mask(core, 32'(1) << way);
    env.cores[core].push_op(OP_LOAD, line);
    env.cores[core].push_op(OP_EVICT, line);
    env.wait_quiet(20000);
    done_way_mask(core, DONE_ALL_WAYS);
  endtask

  // Read MAINT_STATUS back to back until DONE, keeping the cycle in which the DONE read returned
  task done_poll(string what, output logic [31:0] status, output longint done_at);
    bit slverr;
    done_at = -1;
    for (int poll = 0; poll < DONE_POLLS_MAX; poll++) begin
      apb.access(1'b0, pb_regs_map_pkg::REG_MAINT_STATUS, '0, status, slverr, 1'b1);
      if (slverr) fail($sformatf("%s: read of MAINT_STATUS answered with PSLVERR", what));
      if (status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB]) begin
        done_at = env.cycle;
        return;
      end
    end
    fail($sformatf("%s not done after %0d reads of MAINT_STATUS", what, DONE_POLLS_MAX));
  endtask

  // The fabric's completed transaction of one line and kind since a cycle, or -1
  function int done_closed(pb_line_addr_t line, pb_fab_req_op_e op, longint from);
    foreach (env.fabric.closed[i]) begin
      if (env.fabric.closed[i].addr == line && env.fabric.closed[i].op == op
          && env.fabric.closed[i].accepted >= from)
        return i;
    end
    return -1;
  endfunction

  // Where the WriteBack or Evict of a line stands at the fabric
  function string done_fabric_state(pb_line_addr_t line, pb_fab_req_op_e op, longint from);
    int at;
    at = done_closed(line, op, from);
    if (at >= 0)
      return $sformatf("%s accepted at cycle %0d, completed at cycle %0d", op.name(),
                       env.fabric.closed[at].accepted, env.fabric.closed[at].completed);
    if (env.fabric.txn_by_line.exists(line)) begin
      int id;
      id = env.fabric.txn_by_line[line];
      return $sformatf("%s ID %0h accepted at cycle %0d, %0d of %0d data beats taken, not completed",
                       env.fabric.txns[id].req.op.name(), id, env.fabric.txns[id].accepted,
                       env.fabric.txns[id].beats, BEATS_PER_LINE);
    end
    if (env.fab_vif.o_fab_req_valid && env.fab_vif.o_fab_req.addr == line)
      return $sformatf("%s offered at the pins, not yet taken", env.fab_vif.o_fab_req.op.name());
    return $sformatf("no %s taken by the fabric", op.name());
  endfunction

  // At DONE every WriteBack and Evict of the flushed lines has completed and memory holds the data.
  // A read returns two edges after the end of its first access cycle, in which MAINT_STATUS is
  // sampled. The test and the clock loop wake at the same edge in either order, so the bound is
  // taken one edge before the return, which is at most one edge late.
  function void done_check_at_done(string what, pb_line_addr_t modified[$], pb_line_addr_t clean[$],
                                   longint from, longint done_at);
    longint bound;
    int late;
    bound = done_at - 1;
    late = 0;
    foreach (modified[i]) begin
      int at;
      at = done_closed(modified[i], FREQ_WRITEBACK, from);
      if (at < 0 || env.fabric.closed[at].completed > bound) begin
        late++;
        fail($sformatf("%s: DONE read at cycle %0d, line %0h modified: %s", what, done_at, modified[i],
                       done_fabric_state(modified[i], FREQ_WRITEBACK, from)));
      end
      if (!pb_top_line_matches(env.ref_model.current(modified[i]), env.fabric.memory_value(modified[i]),
                               0))
        fail($sformatf("%s: DONE read at cycle %0d, memory of line %0h does not hold its stored data: %s",
                       what, done_at, modified[i],
                       pb_top_line_diff(env.ref_model.current(modified[i]),
                                        env.fabric.memory_value(modified[i]))));
    end
    foreach (clean[i]) begin
      int at;
      at = done_closed(clean[i], FREQ_EVICT, from);
      if (at < 0 || env.fabric.closed[at].completed > bound) begin
        late++;
        fail($sformatf("%s: DONE read at cycle %0d, line %0h clean: %s", what, done_at, clean[i],
                       done_fabric_state(clean[i], FREQ_EVICT, from)));
      end
    end
    foreach (env.fabric.txns[id]) begin
      if (env.fabric.txns[id].req.op inside {FREQ_WRITEBACK, FREQ_EVICT} && env.fabric.txns[id].accepted >= from)
        fail($sformatf("%s: DONE read at cycle %0d with %s of line %0h open since cycle %0d", what, done_at,
                       env.fabric.txns[id].req.op.name(), env.fabric.txns[id].req.addr,
                       env.fabric.txns[id].accepted));
    end
    foreach (modified[i]) env.ref_model.check_gone(modified[i], done_at, {what, " at DONE"});
    foreach (clean[i]) env.ref_model.check_gone(clean[i], done_at, {what, " at DONE"});
    $display("[test] cycle %0d: %s, DONE read at cycle %0d, %0d of %0d WriteBacks and Evicts completed before it",
             env.cycle, what, done_at, modified.size() + clean.size() - late, modified.size() + clean.size());
  endfunction

  // Once the fabric is free again each flushed line went out exactly once, as WriteBack or Evict
  function void done_check_after(string what, pb_line_addr_t modified[$], pb_line_addr_t clean[$],
                                 longint from);
    int writes[pb_line_addr_t];
    int evicts[pb_line_addr_t];
    int others;
    others = 0;
    foreach (env.fabric.closed[i]) begin
      pb_line_addr_t line;
      if (env.fabric.closed[i].accepted < from) continue;
      line = env.fabric.closed[i].addr;
      if (env.fabric.closed[i].op == FREQ_WRITEBACK) writes[line] = writes.exists(line) ? writes[line] + 1 : 1;
      else if (env.fabric.closed[i].op == FREQ_EVICT) evicts[line] = evicts.exists(line) ? evicts[line] + 1 : 1;
      if (!(line inside {modified, clean})) others++;
    end
    foreach (modified[i]) begin
      if (!writes.exists(modified[i]) || writes[modified[i]] != 1 || evicts.exists(modified[i]))
        fail($sformatf("%s: modified line %0h written back %0d times and evicted %0d times, expected one WriteBack",
                       what, modified[i], writes.exists(modified[i]) ? writes[modified[i]] : 0,
                       evicts.exists(modified[i]) ? evicts[modified[i]] : 0));
      env.ref_model.check_memory_current(modified[i], env.cycle, {what, ", memory once the fabric is free"});
    end
    foreach (clean[i]) begin
      if (!evicts.exists(clean[i]) || evicts[clean[i]] != 1 || writes.exists(clean[i]))
        fail($sformatf("%s: clean line %0h evicted %0d times and written back %0d times, expected one Evict",
                       what, clean[i], evicts.exists(clean[i]) ? evicts[clean[i]] : 0,
                       writes.exists(clean[i]) ? writes[clean[i]] : 0));
    end
    if (others != 0) fail($sformatf("%s: %0d transactions for lines the test did not place", what, others));
  endfunction

  // Run one flush with a fabric ready held, then judge it at DONE and once the fabric is free. The
  // hold starts at the write, or with the accepted request of a trigger line when one is given.
  task done_flush_held(string what, pb_maint_op_e op, int bank, int set, int way, bit data_out,
                       pb_line_addr_t modified[$], pb_line_addr_t clean[$], bit triggered = 0,
                       pb_line_addr_t trigger = '0);
    logic [31:0] status;
    longint from;
    longint written;
    longint done_at;
    bit refused;
    from = env.cycle;
    if (triggered) env.fabric.hold_ready_after(trigger, !data_out, data_out, DONE_HOLD_CYCLES);
    else env.fabric.hold_ready(!data_out, data_out, DONE_HOLD_CYCLES);
    $display("[test] cycle %0d: %s, %s ready held low for %0d cycles from %s, %0d modified and %0d clean lines",
             env.cycle, what, data_out ? "data out" : "request", DONE_HOLD_CYCLES,
             triggered ? $sformatf("the request of line %0h", trigger) : "now", modified.size(), clean.size());
    apb.maint_try(op, bank, set, way, refused);
    written = env.cycle;
    if (refused) begin
      fail($sformatf("%s refused on an idle engine", what));
      env.fabric.hold_armed = 0;
      return;
    end
    done_poll(what, status, done_at);
    if (done_at < 0) begin
      env.fabric.hold_armed = 0;
      return;
    end
    $display("[test] cycle %0d: %s written at cycle %0d, MAINT_STATUS reads %08h at cycle %0d, %0d cycles later",
             env.cycle, what, written, status, done_at, done_at - written);
    if (triggered) begin
      if (env.fabric.hold_armed) begin
        fail($sformatf("%s: DONE read at cycle %0d before the request of line %0h, which starts the hold", what,
                       done_at, trigger));
        env.fabric.hold_armed = 0;
      end else begin
        $display("[test] %s: hold started by line %0h, %s", what, trigger,
                 done_fabric_state(trigger, FREQ_EVICT, from));
      end
    end
    if (status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB]) fail($sformatf("%s ended with ERROR", what));
    done_check_at_done(what, modified, clean, from, done_at);

    // Let the held ready go and the traffic end
    while (env.cycle < env.fabric.req_held_until || env.cycle < env.fabric.dout_held_until) env.wait_cycles(1);
    env.wait_quiet(20000);
    foreach (modified[i]) begin
      $display("[test] %s: line %0h %s", what, modified[i], done_fabric_state(modified[i], FREQ_WRITEBACK, from));
    end
    foreach (clean[i]) begin
      $display("[test] %s: line %0h %s", what, clean[i], done_fabric_state(clean[i], FREQ_EVICT, from));
    end
    done_check_after(what, modified, clean, from);
  endtask

  // Lines of a FLUSH_ALL round in several states, modified ones and clean ones. Ten lie in early
  // sets, a clean trigger line sixteen sets from the end of bank 0, and four in the last sets of
  // both banks. The walk takes about 100 cycles a set, so it reaches the last sets within the hold
  // that the trigger line starts. Only two lines follow the trigger in each bank, because a bank
  // has two MSHRs for flushed lines and a third line could stop the walk until the hold ends.
  task done_place_mix(int round, ref pb_line_addr_t modified[$], ref pb_line_addr_t clean[$],
                      output pb_line_addr_t trigger);
    modified.delete();
    clean.delete();
    trigger = pb_top_line_at(700 + 16 * round + 15, SETS_PER_BANK - 16, 0);
    env.cores[0].push_op(OP_LOAD, trigger);
    env.cores[0].push_op(OP_EVICT, trigger);
    clean.push_back(trigger);
    for (int i = 0; i < 14; i++) begin
      pb_line_addr_t line;
      int core;
      int set;
      core = i % NUM_CORES;
      set = i < 10 ? 20 + 9 * i : (i < 12 ? SETS_PER_BANK - 6 : SETS_PER_BANK - 1);
      line = pb_top_line_at(700 + 16 * round + i, set, i % NUM_BANKS);
      case (i)
        // Modified in the L2 only
        0, 1, 10: begin
          env.cores[core].push_op(OP_STORE, line);
          env.cores[core].push_op(OP_EVICT, line);
          modified.push_back(line);
        end
        // Modified in an L1-D
        2, 3, 11: begin
          env.cores[core].push_op(OP_STORE, line);
          modified.push_back(line);
        end
        // Clean in one L1-D, in two L1-Ds, in the L2 only and in an L1-I
        4, 5: begin
          env.cores[core].push_op(OP_LOAD, line);
          clean.push_back(line);
        end
        6, 7, 13: begin
          env.cores[core].push_op(OP_LOAD, line);
          env.cores[(core+1)%NUM_CORES].push_op(OP_LOAD, line);
          clean.push_back(line);
        end
        8: begin
          env.cores[core].push_op(OP_LOAD, line);
          env.cores[core].push_op(OP_EVICT, line);
          clean.push_back(line);
        end
        default: begin
          env.cores[core].push_op(OP_FETCH, line);
          clean.push_back(line);
        end
      endcase
    end
    env.wait_quiet(20000);
  endtask

  // DONE of FLUSH_SET_WAY and FLUSH_ALL only after the fabric has completed every WriteBack and Evict
  task flush_done_after_writeback();
    pb_line_addr_t modified[$];
    pb_line_addr_t clean[$];
    pb_line_addr_t line;
    pb_line_addr_t trigger;
    int way;
    cfg.grant_dirty_pct = 0;
    env.fabric.keep_closed = 1;
    boot();

    // Set/way flush of one modified line, the request held
    way = 5;
    line = pb_top_line_at(500, 37, 1);
    done_place_modified(1, line, way);
    modified = '{line};
    clean.delete();
    done_flush_held($sformatf("FLUSH_SET_WAY of bank %0d set %0d way %0d", pb_addr_bank(line), pb_addr_set(line),
                              way), MAINT_FLUSH_SET_WAY, int'(pb_addr_bank(line)), int'(pb_addr_set(line)), way,
                    0, modified, clean);

    // The same with data out held
    way = 9;
    line = pb_top_line_at(501, 90, 0);
    done_place_modified(1, line, way);
    modified = '{line};
    done_flush_held($sformatf("FLUSH_SET_WAY of bank %0d set %0d way %0d", pb_addr_bank(line), pb_addr_set(line),
                              way), MAINT_FLUSH_SET_WAY, int'(pb_addr_bank(line)), int'(pb_addr_set(line)), way,
                    1, modified, clean);

    // FLUSH_ALL of modified and clean lines, each ready held in turn
    done_place_mix(0, modified, clean, trigger);
    done_flush_held("FLUSH_ALL", MAINT_FLUSH_ALL, 0, 0, 0, 0, modified, clean, 1, trigger);
    done_place_mix(1, modified, clean, trigger);
    done_flush_held("FLUSH_ALL", MAINT_FLUSH_ALL, 0, 0, 0, 1, modified, clean, 1, trigger);

    // GROW_LOG flushes way 15, whose walk ends within the hold
    modified.delete();
    clean.delete();
    line = pb_top_line_at(520, 30, 0);
    done_place_modified(1, line, 15);
    modified.push_back(line);
    line = pb_top_line_at(521, SETS_PER_BANK - 1, NUM_BANKS - 1);
    done_place_modified(2, line, 15);
    modified.push_back(line);
    line = pb_top_line_at(522, SETS_PER_BANK - 1, 0);
    done_place_clean(3, line, 15);
    clean.push_back(line);
    done_flush_held("GROW_LOG", MAINT_GROW_LOG, 0, 0, 0, 0, modified, clean);
    check_log_ways(1, "after GROW_LOG");
    env.report_progress("flushes judged");
    check_no_errors();
  endtask

  // Write a command, then read MAINT_STATUS back to back after some idle cycles. Every read must
  // show BUSY or DONE, DONE must stay once set, and ERROR is allowed only where asked for.
  task status_after_command(string what, pb_maint_op_e op, int bank, int set, int way, int gap,
                            bit error_allowed, output logic [31:0] final_status);
    logic [31:0] status;
    logic [31:0] first_status;
    longint written;
    longint first_done;
    int reads;
    int busy_reads;
    int after;
    bit slverr;
    bit refused;
    apb.maint_try(op, bank, set, way, refused);
    written = env.cycle;
    if (refused) begin
      fail($sformatf("%s refused on an idle engine", what));
      final_status = '0;
      return;
    end
    env.wait_cycles(gap);
    first_done = -1;
    reads = 0;
    busy_reads = 0;
    after = 0;
    for (int poll = 0; poll < DONE_POLLS_MAX && after < DONE_READS_AFTER; poll++) begin
      bit busy;
      bit done;
      apb.access(1'b0, pb_regs_map_pkg::REG_MAINT_STATUS, '0, status, slverr, 1'b1);
      reads++;
      if (reads == 1) first_status = status;
      busy = status[pb_regs_map_pkg::MAINT_STATUS_BUSY_LSB];
      done = status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB];
      busy_reads += busy;
      if (slverr) fail($sformatf("%s, gap %0d: read %0d of MAINT_STATUS answered with PSLVERR", what, gap, reads));
      if (!status[pb_regs_map_pkg::MAINT_STATUS_INIT_DONE_LSB])
        fail($sformatf("%s, gap %0d: read %0d returns %08h at cycle %0d without INIT_DONE", what, gap, reads,
                       status, env.cycle));
      if (!busy && !done)
        fail($sformatf("%s written at cycle %0d, gap %0d: read %0d returns %08h at cycle %0d, neither BUSY nor DONE",
                       what, written, gap, reads, status, env.cycle));
      if (busy && done)
        fail($sformatf("%s, gap %0d: read %0d returns %08h at cycle %0d, BUSY and DONE together", what, gap,
                       reads, status, env.cycle));
      if (status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB] && !error_allowed)
        fail($sformatf("%s, gap %0d: read %0d returns %08h at cycle %0d with ERROR", what, gap, reads, status,
                       env.cycle));
      if (first_done >= 0 && !done)
        fail($sformatf("%s, gap %0d: DONE read at cycle %0d, read %0d returns %08h at cycle %0d", what, gap,
                       first_done, reads, status, env.cycle));
      if (done && first_done < 0) first_done = env.cycle;
      if (first_done >= 0) after++;
    end
    final_status = status;
    if (first_done < 0) begin
      fail($sformatf("%s, gap %0d: not done after %0d reads of MAINT_STATUS", what, gap, reads));
      return;
    end
    $display("[test] cycle %0d: %s written at cycle %0d, gap %0d: first read %08h, BUSY in %0d reads, DONE at cycle %0d, last read %08h",
             env.cycle, what, written, gap, first_status, busy_reads, first_done, status);
  endtask

  // MAINT_STATUS read back to back behind every kind of command, with 0 to 3 idle cycles first
  task maint_status_every_cycle();
    logic [31:0] status;
    logic [31:0] value;
    pb_line_addr_t line;
    pb_line_addr_t modified[$];
    pb_line_addr_t clean[$];
    int errors_seen;
    cfg.grant_dirty_pct = 0;
    boot();
    if (!error_find_rams()) return;
    errors_seen = 0;
    for (int gap = 0; gap <= DONE_GAP_MAX; gap++) begin
      string where;

      // Log resizing
      status_after_command("GROW_LOG", MAINT_GROW_LOG, 0, 0, 0, gap, 0, status);
      check_log_ways(1, "after GROW_LOG");
      status_after_command("SHRINK_LOG", MAINT_SHRINK_LOG, 0, 0, 0, gap, 0, status);
      check_log_ways(0, "after SHRINK_LOG");

      // Set/way flush of an invalid entry and of a modified line
      status_after_command("FLUSH_SET_WAY of an invalid entry", MAINT_FLUSH_SET_WAY, gap % NUM_BANKS, 200 + gap, 3,
                           gap, 0, status);
      line = pb_top_line_at(800 + gap, 100 + gap, (gap + 1) % NUM_BANKS);
      done_place_modified(2, line, 6);
      where = $sformatf("FLUSH_SET_WAY of modified line %0h", line);
      status_after_command(where, MAINT_FLUSH_SET_WAY, int'(pb_addr_bank(line)), int'(pb_addr_set(line)), 6, gap,
                           0, status);
      env.wait_quiet(20000);
      env.ref_model.check_memory_current(line, env.cycle, {where, ", memory once the fabric is free"});
      env.ref_model.check_gone(line, env.cycle, where);

      // Whole-cache flush of lines in several states
      done_place_mix(2 + gap, modified, clean, line);
      status_after_command("FLUSH_ALL", MAINT_FLUSH_ALL, 0, 0, 0, gap, 0, status);
      env.wait_quiet(20000);
      foreach (modified[i]) env.ref_model.check_memory_current(modified[i], env.cycle, "memory after FLUSH_ALL");

      env.report_progress($sformatf("gap %0d", gap));
    end

    // Set/way flush of an entry whose tag has an uncorrectable error, which may end with ERROR. These
    // come last because a row left in error would fail every later FLUSH_ALL.
    for (int gap = 0; gap <= DONE_GAP_MAX; gap++) begin
      int bank;
      int set;
      bank = gap % NUM_BANKS;
      set = 150 + gap;
      line = pb_top_line_at(900 + gap, set, bank);
      done_place_clean(3, line, 8);
      error_flip_tag(bank, set, 8, 2);
      status_after_command($sformatf("FLUSH_SET_WAY of bank %0d set %0d way 8 with a double tag error", bank, set),
                           MAINT_FLUSH_SET_WAY, bank, set, 8, gap, 1, status);
      errors_seen += status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB];
      env.wait_quiet(20000);
      apb.read(pb_regs_map_pkg::REG_ERR_STATUS, value);
      if (value[pb_regs_map_pkg::ERR_STATUS_VALID_LSB]) error_release(1);
    end
    $display("[test] cycle %0d: %0d of %0d flushes of a double tag error ended with ERROR", env.cycle, errors_seen,
             DONE_GAP_MAX + 1);
  endtask
