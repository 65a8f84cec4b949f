  // Maintenance completion tests of the top-level testbench, part of pb_top_tests

  localparam int DONE_HOLD_CYCLES = 3000;
  localparam int DONE_POLLS_MAX = 20000;
  localparam int DONE_READS_AFTER = 4;
  localparam int DONE_GAP_MAX = 3;
  localparam logic [31:0] DONE_ALL_WAYS = 32'h0000_ffff;
  // Data out holds of the held write-back tests, each longer than its command's walk on an idle block
  localparam int HELD_ALL_CYCLES = 30000;
  localparam int HELD_GROW_CYCLES = 4000;
  localparam int HELD_SET_WAY_CYCLES = 2000;
  localparam int HELD_WATCHDOG = 60000;
  localparam int HELD_COMMAND_DELAY = 20;
  localparam int HELD_SETUP_MAX = 4000;
  // Once the fabric opens, the held beats leave at once, the fabric model completes within 30 cycles and a
  // read of MAINT_STATUS takes four. The rest of the bound is left for the block to take the completion and
  // end the command.
  localparam int HELD_OPEN_BOUND = 100;
  // Victim traffic. Data out is ready one cycle in ten, so new victims keep a write-back open at the fabric
  // in every cycle. The write-backs held at a command are at most the 32 lines of the writeback buffer, about
  // 640 cycles of data out, and the bound leaves three times that.
  localparam int TRAFFIC_DOUT_PCT = 10;
  localparam int TRAFFIC_DATA_RATE = 800;
  localparam int TRAFFIC_WARM_CYCLES = 3000;
  localparam int TRAFFIC_LEAD_CYCLES = 300;
  localparam int TRAFFIC_OPEN_BOUND = 2000;
  // Holds of the victim traffic, the longer one well past the walk of GROW_LOG under this load
  localparam int TRAFFIC_SET_WAY_CYCLES = 1500;
  localparam int TRAFFIC_GROW_CYCLES = 5000;

  // Tests of this group
  function bit maint_done_test(string test_name);
    return test_name inside {"tc_flush_done_after_writeback", "tc_maint_status_every_cycle",
                             "tc_flush_done_held_writeback", "tc_flush_done_held_cbo",
                             "tc_flush_done_victim_traffic"};
  endfunction

  // Dispatch within the group
  task run_maint_done_test();
    case (name)
      "tc_flush_done_after_writeback": flush_done_after_writeback();
      "tc_maint_status_every_cycle": maint_status_every_cycle();
      "tc_flush_done_held_writeback": flush_done_held(0);
      "tc_flush_done_held_cbo": flush_done_held(1);
      "tc_flush_done_victim_traffic": flush_done_victim_traffic();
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

  // At DONE every WriteBack and Evict of the flushed lines and every WriteClean of the cleaned lines has
  // completed, and memory holds the data.
  // A read returns two edges after the end of its first access cycle, in which MAINT_STATUS is
  // sampled. The test and the clock loop wake at the same edge in either order, so the bound is
  // taken one edge before the return, which is at most one edge late.
  function void done_check_at_done(string what, pb_line_addr_t modified[$], pb_line_addr_t clean[$],
                                   pb_line_addr_t cleaned[$], longint from, longint done_at);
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
    foreach (cleaned[i]) begin
      int at;
      at = done_closed(cleaned[i], FREQ_WRITE_CLEAN, from);
      if (at < 0 || env.fabric.closed[at].completed > bound) begin
        late++;
        fail($sformatf("%s: DONE read at cycle %0d, line %0h cleaned: %s", what, done_at, cleaned[i],
                       done_fabric_state(cleaned[i], FREQ_WRITE_CLEAN, from)));
      end
      if (!pb_top_line_matches(env.ref_model.current(cleaned[i]), env.fabric.memory_value(cleaned[i]), 0))
        fail($sformatf("%s: DONE read at cycle %0d, memory of line %0h does not hold its cleaned data: %s",
                       what, done_at, cleaned[i],
                       pb_top_line_diff(env.ref_model.current(cleaned[i]),
                                        env.fabric.memory_value(cleaned[i]))));
    end
    foreach (env.fabric.txns[id]) begin
      if (env.fabric.txns[id].req.op inside {FREQ_WRITEBACK, FREQ_WRITE_CLEAN, FREQ_EVICT}
          && env.fabric.txns[id].accepted >= from)
        fail($sformatf("%s: DONE read at cycle %0d with %s of line %0h open since cycle %0d", what, done_at,
                       env.fabric.txns[id].req.op.name(), env.fabric.txns[id].req.addr,
                       env.fabric.txns[id].accepted));
    end
    foreach (modified[i]) env.ref_model.check_gone(modified[i], done_at, {what, " at DONE"});
    foreach (clean[i]) env.ref_model.check_gone(clean[i], done_at, {what, " at DONE"});
    $display("[test] cycle %0d: %s, DONE read at cycle %0d, %0d of %0d WriteBacks, WriteCleans and Evicts completed before it",
             env.cycle, what, done_at, modified.size() + clean.size() + cleaned.size() - late,
             modified.size() + clean.size() + cleaned.size());
  endfunction

  // Once the fabric is free again each flushed line went out exactly once, as WriteBack or Evict, and each
  // cleaned line was written exactly once with a WriteClean
  function void done_check_after(string what, pb_line_addr_t modified[$], pb_line_addr_t clean[$],
                                 pb_line_addr_t cleaned[$], longint from);
    int writes[pb_line_addr_t];
    int evicts[pb_line_addr_t];
    int cleans[pb_line_addr_t];
    int others;
    others = 0;
    foreach (env.fabric.closed[i]) begin
      pb_line_addr_t line;
      if (env.fabric.closed[i].accepted < from) continue;
      line = env.fabric.closed[i].addr;
      if (env.fabric.closed[i].op == FREQ_WRITEBACK) writes[line] = writes.exists(line) ? writes[line] + 1 : 1;
      else if (env.fabric.closed[i].op == FREQ_EVICT) evicts[line] = evicts.exists(line) ? evicts[line] + 1 : 1;
      else if (env.fabric.closed[i].op == FREQ_WRITE_CLEAN) cleans[line] = cleans.exists(line) ? cleans[line] + 1 : 1;
      if (!(line inside {modified, clean, cleaned})) others++;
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
    foreach (cleaned[i]) begin
      if (!cleans.exists(cleaned[i]) || cleans[cleaned[i]] != 1 || writes.exists(cleaned[i]))
        fail($sformatf("%s: cleaned line %0h written clean %0d times and written back %0d times, expected one WriteClean",
                       what, cleaned[i], cleans.exists(cleaned[i]) ? cleans[cleaned[i]] : 0,
                       writes.exists(cleaned[i]) ? writes[cleaned[i]] : 0));
      env.ref_model.check_memory_current(cleaned[i], env.cycle, {what, ", memory once the fabric is free"});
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
    pb_line_addr_t cleaned[$];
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
    done_check_at_done(what, modified, clean, cleaned, from, done_at);

    // Let the held ready go and the traffic end
    while (env.cycle < env.fabric.req_held_until || env.cycle < env.fabric.dout_held_until) env.wait_cycles(1);
    env.wait_quiet(20000);
    foreach (modified[i]) begin
      $display("[test] %s: line %0h %s", what, modified[i], done_fabric_state(modified[i], FREQ_WRITEBACK, from));
    end
    foreach (clean[i]) begin
      $display("[test] %s: line %0h %s", what, clean[i], done_fabric_state(clean[i], FREQ_EVICT, from));
    end
    done_check_after(what, modified, clean, cleaned, from);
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

  // WriteBacks, WriteCleans and Evicts that the fabric accepted between two cycles and had not completed by the
  // DONE read
  function void held_check_older(string what, longint since, longint cutoff, longint done_at);
    int late;
    late = 0;
    foreach (env.fabric.txns[id]) begin
      if (env.fabric.txns[id].req.op inside {FREQ_WRITEBACK, FREQ_WRITE_CLEAN, FREQ_EVICT}
          && env.fabric.txns[id].accepted >= since && env.fabric.txns[id].accepted < cutoff) begin
        late++;
        if (late <= 4)
          fail($sformatf("%s: DONE read at cycle %0d with %s of line %0h open since cycle %0d, %0d of %0d data beats taken",
                         what, done_at, env.fabric.txns[id].req.op.name(), env.fabric.txns[id].req.addr,
                         env.fabric.txns[id].accepted, env.fabric.txns[id].beats, BEATS_PER_LINE));
      end
    end
    foreach (env.fabric.closed[i]) begin
      if (env.fabric.closed[i].op inside {FREQ_WRITEBACK, FREQ_WRITE_CLEAN, FREQ_EVICT}
          && env.fabric.closed[i].accepted >= since && env.fabric.closed[i].accepted < cutoff
          && env.fabric.closed[i].completed >= done_at) begin
        late++;
        if (late <= 4)
          fail($sformatf("%s: DONE read at cycle %0d, %s of line %0h accepted at cycle %0d completed only at cycle %0d",
                         what, done_at, env.fabric.closed[i].op.name(), env.fabric.closed[i].addr,
                         env.fabric.closed[i].accepted, env.fabric.closed[i].completed));
      end
    end
    if (late > 0)
      $display("[test] %s: %0d WriteBacks, WriteCleans and Evicts accepted before cycle %0d were not completed at DONE",
               what, late, cutoff);
  endfunction

  // Wait until the fabric has accepted a WriteBack or WriteClean of the line and, for a core that is given,
  // until it has nothing outstanding. The command follows a few cycles later.
  task held_wait_writeback(string what, int core, pb_line_addr_t line, pb_fab_req_op_e op, output bit seen);
    seen = 0;
    for (int waited = 0; waited < HELD_SETUP_MAX && !seen; waited++) begin
      if (env.fabric.txn_by_line.exists(line) && env.fabric.txns[env.fabric.txn_by_line[line]].req.op == op
          && (core < 0 || env.cores[core].idle()))
        seen = 1;
      else env.wait_cycles(1);
    end
    if (!seen) begin
      fail($sformatf("%s: no %s of line %0h open at the fabric %0d cycles into the hold", what, op.name(), line,
                     HELD_SETUP_MAX));
      env.fabric.release_holds();
      return;
    end
    $display("[test] cycle %0d: %s, %s of line %0h accepted at cycle %0d, data out held until cycle %0d",
             env.cycle, what, op.name(), line, env.fabric.txns[env.fabric.txn_by_line[line]].accepted,
             env.fabric.dout_held_until);
    env.wait_cycles(HELD_COMMAND_DELAY);
  endtask

  // Leave a line modified in the L2 alone and hold data out. Then a CboFlush or CboClean of that line, or a
  // ReadShared (OP_LOAD) of another line of its set in the one way the core's mask allows, sends its write.
  task held_setup(string what, pb_top_op_e source, int way, int tag, int set, int bank, int hold_cycles,
                  output pb_line_addr_t line, output pb_line_addr_t fill, output longint from, output bit ready);
    line = pb_top_line_at(tag, set, bank);
    fill = pb_top_line_at(tag + 1, set, bank);
    if (source != OP_LOAD) begin
      done_place_modified(1, line, way);
    end else begin
      done_way_mask(1, 32'(1) << way);
      env.cores[1].push_op(OP_STORE, line);
      env.cores[1].push_op(OP_EVICT, line);
      env.wait_quiet(20000);
      if (env.cores[1].l1d_state_of(line) != MESI_I)
        fail($sformatf("core 1 still holds line %0h after its WriteBack", line));
      if (pb_top_line_matches(env.ref_model.current(line), env.fabric.memory_value(line), 0))
        fail($sformatf("memory already holds the stored value of line %0h", line));
    end
    from = env.cycle;
    env.fabric.hold_ready(0, 1, hold_cycles);

    // Send the write-back that the command will meet in the block
    if (source != OP_LOAD) begin
      env.cores[1].push_op(source, line);
      held_wait_writeback(what, -1, line, source == OP_CBO_CLEAN ? FREQ_WRITE_CLEAN : FREQ_WRITEBACK, ready);
    end else begin
      env.cores[1].push_op(OP_LOAD, fill);
      held_wait_writeback(what, 1, line, FREQ_WRITEBACK, ready);
      if (ready && env.cores[1].l1d_state_of(fill) == MESI_I)
        fail($sformatf("%s: core 1 has no copy of line %0h after its ReadShared", what, fill));
    end
  endtask

  // Write a command while data out is held and judge its DONE against the held write-backs. A DONE read
  // before the fabric opens has failed already, so the hold ends at once to save time.
  task held_judge(string what, pb_maint_op_e op, int bank, int set, int way, pb_line_addr_t modified[$],
                  pb_line_addr_t clean[$], pb_line_addr_t cleaned[$], longint from);
    logic [31:0] status;
    longint written;
    longint done_at;
    longint opened;
    longint settled;
    bit refused;
    apb.maint_try(op, bank, set, way, refused);
    written = env.cycle;
    if (refused) begin
      fail($sformatf("%s refused on an idle engine", what));
      env.fabric.release_holds();
      return;
    end
    done_poll(what, status, done_at);
    if (done_at < 0) begin
      env.fabric.release_holds();
      return;
    end
    opened = env.fabric.dout_held_until;
    $display("[test] cycle %0d: %s written at cycle %0d, MAINT_STATUS reads %08h at cycle %0d, %0d cycles later, data out held until cycle %0d",
             env.cycle, what, written, status, done_at, done_at - written, opened);
    if (status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB]) fail($sformatf("%s ended with ERROR", what));
    done_check_at_done(what, modified, clean, cleaned, from, done_at);
    held_check_older(what, 0, from, done_at);

    // DONE within a bound of the fabric opening and of the last flushed line
    if (done_at < opened) begin
      $display("[test] %s: DONE read %0d cycles before the fabric opens, which is let go now", what,
               opened - done_at);
      env.fabric.release_holds();
    end else begin
      settled = opened;
      foreach (modified[i]) begin
        int at;
        at = done_closed(modified[i], FREQ_WRITEBACK, from);
        if (at >= 0 && env.fabric.closed[at].completed > settled) settled = env.fabric.closed[at].completed;
      end
      foreach (clean[i]) begin
        int at;
        at = done_closed(clean[i], FREQ_EVICT, from);
        if (at >= 0 && env.fabric.closed[at].completed > settled) settled = env.fabric.closed[at].completed;
      end
      foreach (cleaned[i]) begin
        int at;
        at = done_closed(cleaned[i], FREQ_WRITE_CLEAN, from);
        if (at >= 0 && env.fabric.closed[at].completed > settled) settled = env.fabric.closed[at].completed;
      end
      if (done_at - settled > longint'(HELD_OPEN_BOUND))
        fail($sformatf("%s: DONE read at cycle %0d, %0d cycles after the fabric opened at cycle %0d and the flushed lines completed, bound %0d",
                       what, done_at, done_at - settled, opened, HELD_OPEN_BOUND));
      else
        $display("[test] %s: DONE read %0d cycles after cycle %0d, by which the fabric was open and every flushed line completed",
                 what, done_at - settled, settled);
    end

    // Let the traffic end
    env.wait_quiet(20000);
    foreach (modified[i]) begin
      $display("[test] %s: line %0h %s", what, modified[i], done_fabric_state(modified[i], FREQ_WRITEBACK, from));
    end
    foreach (clean[i]) begin
      $display("[test] %s: line %0h %s", what, clean[i], done_fabric_state(clean[i], FREQ_EVICT, from));
    end
    foreach (cleaned[i]) begin
      $display("[test] %s: line %0h %s", what, cleaned[i], done_fabric_state(cleaned[i], FREQ_WRITE_CLEAN, from));
    end
    done_check_after(what, modified, clean, cleaned, from);
  endtask

  // Flushing commands accepted while the block holds a victim's or a CboFlush's WriteBack, or a CboClean's
  // WriteClean, whose data the fabric does not take
  task flush_done_held(bit cbo);
    logic [31:0] status;
    longint done_at;
    bit refused;
    cfg.grant_dirty_pct = 0;
    cfg.watchdog = HELD_WATCHDOG;
    env.fabric.keep_closed = 1;
    boot();
    if (!cbo) begin
      held_round(OP_LOAD, 0);
      check_no_errors();
      return;
    end
    held_round(OP_CBO_FLUSH, 0);

    // Return way 15 to normal use, so that the next GROW_LOG takes it again
    apb.maint_try(MAINT_SHRINK_LOG, 0, 0, 0, refused);
    if (refused) fail("SHRINK_LOG refused on an idle engine");
    else done_poll("SHRINK_LOG", status, done_at);
    check_log_ways(0, "after SHRINK_LOG");

    held_round(OP_CBO_CLEAN, 100);
    check_no_errors();
  endtask

  // One command of each flushing kind, each with one write held at the fabric. A CboClean leaves its line
  // in the L2, so a flush of that line sends an Evict after the WriteClean, and GROW_LOG leaves it in place.
  task held_round(pb_top_op_e source, int tag_offset);
    pb_line_addr_t modified[$];
    pb_line_addr_t clean[$];
    pb_line_addr_t cleaned[$];
    pb_line_addr_t line;
    pb_line_addr_t fill;
    longint from;
    bit ready;
    string held;
    string what;
    case (source)
      OP_CBO_FLUSH: held = "a CboFlush WriteBack held";
      OP_CBO_CLEAN: held = "a CboClean WriteClean held";
      default: held = "a victim WriteBack held";
    endcase

    // FLUSH_ALL, with a clean line in the last set of each bank to mark the end of the walk
    what = {"FLUSH_ALL with ", held};
    clean.delete();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line = pb_top_line_at(610 + tag_offset + bank, SETS_PER_BANK - 1, bank);
      done_place_clean(2, line, 0);
      clean.push_back(line);
    end
    held_setup(what, source, 4, 600 + tag_offset, 44, 1, HELD_ALL_CYCLES, line, fill, from, ready);
    if (!ready) return;
    held_lists(source, 1, line, fill, modified, clean, cleaned);
    held_judge(what, MAINT_FLUSH_ALL, 0, 0, 0, modified, clean, cleaned, from);
    done_way_mask(1, DONE_ALL_WAYS);
    env.report_progress({what, " judged"});

    // FLUSH_SET_WAY of the entry that held the line
    what = {"FLUSH_SET_WAY with ", held};
    clean.delete();
    held_setup(what, source, 7, 620 + tag_offset, 130, 0, HELD_SET_WAY_CYCLES, line, fill, from, ready);
    if (!ready) return;
    held_lists(source, 1, line, fill, modified, clean, cleaned);
    held_judge(what, MAINT_FLUSH_SET_WAY, int'(pb_addr_bank(line)), int'(pb_addr_set(line)), 7, modified, clean,
               cleaned, from);
    done_way_mask(1, DONE_ALL_WAYS);
    env.report_progress({what, " judged"});

    // GROW_LOG of way 15, the held line in way 3, with a clean line of way 15 in the last set of each bank
    what = {"GROW_LOG with ", held};
    clean.delete();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line = pb_top_line_at(650 + tag_offset + bank, SETS_PER_BANK - 1, bank);
      done_place_clean(2, line, 15);
      clean.push_back(line);
    end
    held_setup(what, source, 3, 640 + tag_offset, 200, 1, HELD_GROW_CYCLES, line, fill, from, ready);
    if (!ready) return;
    held_lists(source, 0, line, fill, modified, clean, cleaned);
    held_judge(what, MAINT_GROW_LOG, 0, 0, 0, modified, clean, cleaned, from);
    done_way_mask(1, DONE_ALL_WAYS);
    check_log_ways(1, "after GROW_LOG");
    env.report_progress({what, " judged"});
  endtask

  // Add the held line, and the victim's fill when the command flushes it, to the lists that the command is
  // judged by
  function void held_lists(pb_top_op_e source, bit flushed, pb_line_addr_t line, pb_line_addr_t fill,
                           ref pb_line_addr_t modified[$], ref pb_line_addr_t clean[$],
                           ref pb_line_addr_t cleaned[$]);
    modified.delete();
    cleaned.delete();
    case (source)
      OP_CBO_CLEAN: begin
        cleaned.push_back(line);
        if (flushed) clean.push_back(line);
      end
      OP_CBO_FLUSH: modified.push_back(line);
      default: begin
        modified.push_back(line);
        if (flushed) clean.push_back(fill);
      end
    endcase
  endfunction

  // Write a command under victim traffic while data out is held, then let the fabric go. DONE must not be read
  // before the write-backs that the fabric had accepted before the command completed, and must be read
  // within a bound of the fabric opening while the cores keep making victims.
  task traffic_judge(string what, pb_maint_op_e op, int bank, int set, int way, int hold_cycles);
    logic [31:0] status;
    longint written;
    longint done_at;
    longint opened;
    longint deadline;
    longint window_start;
    longint open_before;
    int held;
    int writes_before;
    int writes_since;
    int open_pct;
    bit refused;
    bit slverr;
    bit sampled;
    env.fabric.hold_ready(0, 1, hold_cycles);
    env.wait_cycles(TRAFFIC_LEAD_CYCLES);
    held = env.fabric.writes_open();
    writes_before = env.fabric.requests_of(FREQ_WRITEBACK) + env.fabric.requests_of(FREQ_EVICT);
    apb.maint_try(op, bank, set, way, refused);
    written = env.cycle;
    opened = env.fabric.dout_held_until;
    $display("[test] cycle %0d: %s written at cycle %0d with %0d WriteBacks and Evicts open at the fabric, data out held until cycle %0d",
             env.cycle, what, written, held, opened);
    if (refused) begin
      fail($sformatf("%s refused on an idle engine", what));
      env.fabric.release_holds();
      return;
    end
    if (held == 0) fail($sformatf("%s: no WriteBack or Evict open at the fabric at the command", what));

    // Poll until DONE or the bound, noting the fabric's write load from the cycle it opens
    deadline = opened + longint'(TRAFFIC_OPEN_BOUND);
    done_at = -1;
    sampled = 0;
    window_start = 0;
    open_before = 0;
    while (env.cycle < deadline) begin
      if (!sampled && env.cycle >= opened) begin
        sampled = 1;
        window_start = env.cycle;
        open_before = env.fabric.write_open_cycles;
        env.fabric.write_idle_max = 0;
      end
      apb.access(1'b0, pb_regs_map_pkg::REG_MAINT_STATUS, '0, status, slverr, 1'b1);
      if (slverr) fail($sformatf("%s: read of MAINT_STATUS answered with PSLVERR", what));
      if (status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB]) begin
        done_at = env.cycle;
        break;
      end
    end
    writes_since = env.fabric.requests_of(FREQ_WRITEBACK) + env.fabric.requests_of(FREQ_EVICT) - writes_before;

    // Judge DONE, or let a starved command end
    if (done_at < 0) begin
      fail($sformatf("%s: DONE not read within %0d cycles of the fabric opening at cycle %0d, with %0d WriteBacks and Evicts accepted since the command",
                     what, TRAFFIC_OPEN_BOUND, opened, writes_since));
      done_poll(what, status, done_at);
      $display("[test] cycle %0d: %s, DONE read at cycle %0d", env.cycle, what, done_at);
      return;
    end
    $display("[test] cycle %0d: %s, MAINT_STATUS reads %08h at cycle %0d, %0d cycles after the write and %0d after the fabric opened, %0d WriteBacks and Evicts accepted since the command",
             env.cycle, what, status, done_at, done_at - written, done_at - opened, writes_since);
    if (status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB]) fail($sformatf("%s ended with ERROR", what));
    // Count as held only the requests two edges older than the return of the write. The write takes effect
    // an edge before the return, and the test and the clock loop wake at the same edge in either order.
    held_check_older(what, 0, written - 2, done_at);
    if (done_at < opened) begin
      $display("[test] %s: DONE read %0d cycles before the fabric opens, which is let go now", what,
               opened - done_at);
      env.fabric.release_holds();
    end

    // Keep the victims coming over the bound, the time a command starved by them would have needed
    if (!sampled) begin
      window_start = env.cycle;
      open_before = env.fabric.write_open_cycles;
      env.fabric.write_idle_max = 0;
    end
    if (env.cycle < window_start + longint'(TRAFFIC_OPEN_BOUND))
      env.wait_cycles(int'(window_start + longint'(TRAFFIC_OPEN_BOUND) - env.cycle));
    open_pct = int'(100 * (env.fabric.write_open_cycles - open_before) / (env.cycle - window_start));
    $display("[test] cycle %0d: %s, a WriteBack or Evict open at the fabric in %0d %% of the %0d cycles from cycle %0d, none open for %0d cycles at most, %0d accepted since the command",
             env.cycle, what, open_pct, env.cycle - window_start, window_start, env.fabric.write_idle_max,
             env.fabric.requests_of(FREQ_WRITEBACK) + env.fabric.requests_of(FREQ_EVICT) - writes_before);
    if (env.fabric.write_idle_max > 0)
      fail($sformatf("%s: no WriteBack or Evict open at the fabric for %0d cycles after it opened, so the writeback buffer may have emptied and the load does not show that new victims cannot starve the command",
                     what, env.fabric.write_idle_max));
  endtask

  // Flushing commands under store traffic on more lines than the cores' ways hold, so that misses keep
  // making modified victims. The commands name ways outside every mask and send nothing themselves.
  task flush_done_victim_traffic();
    pb_line_addr_t pool[$];
    cfg.dout_ready_pct = TRAFFIC_DOUT_PCT;
    env.fabric.keep_closed = 1;
    boot();
    for (int core = 0; core < NUM_CORES; core++) done_way_mask(core, 32'h3 << (2 * core));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int set = 0; set < 2; set++) begin
        for (int tag = 0; tag < 20; tag++) pool.push_back(pb_top_line_at(700 + tag, 60 + 50 * set, bank));
      end
    end
    foreach (env.cores[core]) begin
      env.cores[core].store_pct = 70;
      env.cores[core].start_data(pool, 1000000, TRAFFIC_DATA_RATE);
    end
    run_for(TRAFFIC_WARM_CYCLES);

    traffic_judge("FLUSH_SET_WAY of bank 0 set 60 way 12 under victim traffic", MAINT_FLUSH_SET_WAY, 0, 60, 12,
                  TRAFFIC_SET_WAY_CYCLES);
    env.report_progress("FLUSH_SET_WAY judged");
    traffic_judge("GROW_LOG under victim traffic", MAINT_GROW_LOG, 0, 0, 0, TRAFFIC_GROW_CYCLES);
    env.report_progress("GROW_LOG judged");

    // Memory holds every line once the traffic ends
    drain();
    check_log_ways(1, "after GROW_LOG");
    flush_sweep(pool);
    check_no_errors();
  endtask
