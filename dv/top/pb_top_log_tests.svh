  // Log resizing tests of the top-level testbench, part of pb_top_tests

  localparam int LOG_LINES_PER_WAY = NUM_BANKS * SETS_PER_BANK;
  localparam int LOG_LOOP_LINES = 20;
  localparam int LOG_POLLS_MAX = 20000;
  // Cycles after a change in which work started before it may still finish
  localparam int LOG_SETTLE_CYCLES = 3000;
  localparam int LOG_RESIZE_STEPS = 14;
  // Cycles a shrink waits for a log line to be sent
  localparam int LOG_OFFER_WAIT = 2000;
  // Lines of a share whose sets are filled with data around a resize
  localparam int LOG_FILL_LINES = 16;
  // Sets of the way check, away from the code loops and the data pool
  localparam int LOG_WAY_CHECK_SET = 400;
  localparam longint LOG_LINE_ENTRIES = longint'(LOG_ENTRIES_PER_LINE);
  localparam longint LOG_PARTIAL_MAX = LOG_LINE_ENTRIES - 64'd1;

  typedef longint log_counts_t[NUM_CORES][pb_regs_map_pkg::CORE_COUNT_EVENTS];

  // Lines of the data traffic and of the directed fills, swept at the end
  pb_line_addr_t log_pool[$];
  pb_line_addr_t log_fills[$];
  pb_line_addr_t log_loops[NUM_CORES][$];

  // Tests of this group
  function bit log_test(string test_name);
    return test_name inside {"tc_log_grow_live", "tc_log_shrink_live", "tc_log_disable_live",
                             "rt_top_log_resize_1", "rt_top_log_resize_2", "tc_log_small_share",
                             "tc_log_share_to_one_line"};
  endfunction

  // Dispatch within the group
  task run_log_test();
    case (name)
      "tc_log_grow_live": log_grow_live();
      "tc_log_shrink_live": log_shrink_live();
      "tc_log_disable_live": log_disable_live();
      "rt_top_log_resize_1", "rt_top_log_resize_2": log_resize_random();
      "tc_log_small_share": log_small_share();
      "tc_log_share_to_one_line": log_share_to_one_line();
      default: fail($sformatf("no log test named %s", name));
    endcase
  endtask

  // Bring up logging and streaming on some log ways, a quarter of the capacity for each core
  task log_bring_up(int ways);
    pb_way_mask_t masks[NUM_CORES];
    int bases[NUM_CORES];
    int lines[NUM_CORES];
    bit on[NUM_CORES];
    int quarter;
    quarter = ways * LOG_LINES_PER_WAY / NUM_CORES;
    foreach (masks[core]) begin
      masks[core] = '1;
      bases[core] = core * quarter;
      lines[core] = quarter;
      on[core] = 1;
      cfg.log_en[core] = 1;
      cfg.stream_en[core] = 1;
    end
    apb.bring_up(masks, ways, bases, lines, on, on, 0);
    env.ref_model.streams.set_log_ways(ways);
    foreach (masks[core]) begin
      env.ref_model.streams.set_share(core, bases[core], lines[core]);
      env.ref_model.streams.set_log_en(core, 1);
      env.ref_model.streams.set_stream_en(core, 1, env.cycle);
    end
    env.ref_model.streams.mem_fill = 0;
    $display("[test] cycle %0d: logs on %0d ways, %0d lines a core, logging and streaming on",
             env.cycle, ways, quarter);
  endtask

  // Every core loops over its own conflicting lines, with data traffic on a shared pool
  task log_start_traffic(int passes, int data_ops, int data_rate);
    log_pool.delete();
    for (int i = 0; i < 24; i++) log_pool.push_back(pb_top_addr(data_base, i * 5));
    foreach (env.cores[core]) begin
      conflict_lines(LOG_LOOP_LINES, code_base + core * 16, log_loops[core]);
      env.cores[core].start_trace(log_loops[core], log_loops[core].size() * passes);
      env.cores[core].start_data(log_pool, data_ops, data_rate);
    end
  endtask

  // Every event counter of every core
  task log_read_counts(output log_counts_t counts);
    foreach (env.cores[core]) begin
      for (int e = 0; e < pb_regs_map_pkg::CORE_COUNT_EVENTS; e++) read_count(core, e, counts[core][e]);
    end
  endtask

  function longint log_delta(log_counts_t start_counts, log_counts_t end_counts, int core, int event_index);
    return end_counts[core][event_index] - start_counts[core][event_index];
  endfunction

  // Grow the logs by one way, watching LOG_STATUS while the command runs
  task log_grow_watched();
    logic [31:0] command;
    logic [31:0] status;
    logic [31:0] log_status;
    int ways_before;
    int ways;
    bit pending_seen;
    bit done;
    ways_before = env.ref_model.streams.log_ways;
    command = '0;
    command[pb_regs_map_pkg::MAINT_CMD_OP_LSB+:pb_regs_map_pkg::MAINT_CMD_OP_W] = MAINT_GROW_LOG;
    apb.write(pb_regs_map_pkg::REG_MAINT_CMD, command);
    pending_seen = 0;
    done = 0;
    for (int poll = 0; poll < LOG_POLLS_MAX && !done; poll++) begin
      apb.read(pb_regs_map_pkg::REG_LOG_STATUS, log_status);
      apb.read(pb_regs_map_pkg::REG_MAINT_STATUS, status);
      done = status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB];
      ways = int'(log_status[pb_regs_map_pkg::LOG_STATUS_WAYS_LSB+:pb_regs_map_pkg::LOG_STATUS_WAYS_W]);
      pending_seen |= log_status[pb_regs_map_pkg::LOG_STATUS_PENDING_LSB];

      // The ways go up only when the command ends, which is after this read of LOG_STATUS
      if (!done && ways != ways_before)
        fail($sformatf("LOG_STATUS.WAYS reads %0d during a grow from %0d ways", ways, ways_before));
    end
    if (!done) begin
      fail("GROW_LOG not done");
      return;
    end
    if (status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB]) fail("GROW_LOG ended with ERROR");
    if (!pending_seen) fail("LOG_STATUS.PENDING never read 1 during GROW_LOG");
    apb.read(pb_regs_map_pkg::REG_LOG_STATUS, log_status);
    ways = int'(log_status[pb_regs_map_pkg::LOG_STATUS_WAYS_LSB+:pb_regs_map_pkg::LOG_STATUS_WAYS_W]);
    if (ways != ways_before + 1 || log_status[pb_regs_map_pkg::LOG_STATUS_PENDING_LSB])
      fail($sformatf("LOG_STATUS reads %08h after a grow from %0d ways", log_status, ways_before));
    env.ref_model.streams.set_log_ways(ways_before + 1);
    $display("[test] cycle %0d: logs grown to %0d ways under traffic", env.cycle, ways_before + 1);
  endtask

  // Wait for a log writer to send a line, so that a command written next meets a log write
  // that still waits for its acknowledgment. Cores that have all stopped logging send none, and
  // the command then goes ahead after the limit.
  task log_wait_write_offer(int limit);
    for (int cycle = 0; cycle < limit; cycle++) begin
      @(posedge env.stream_vif.i_clk);
      foreach (env.stream_vif.log_offer[core]) begin
        if (env.stream_vif.log_offer[core]) begin
          $display("[test] cycle %0d: core %0d sends a log line", env.cycle, core);
          return;
        end
      end
    end
    $display("[test] cycle %0d: no log line sent in %0d cycles", env.cycle, limit);
  endtask

  // Shrink the logs by one way and check the count. The shrink is written just after a log line
  // is sent, so that it can meet log writes in flight.
  task log_shrink();
    int ways_before;
    ways_before = env.ref_model.streams.log_ways;
    log_wait_write_offer(LOG_OFFER_WAIT);
    resize_logs(0);
    if (env.ref_model.streams.log_ways != ways_before - 1)
      fail($sformatf("LOG_STATUS.WAYS reads %0d after a shrink from %0d ways",
                     env.ref_model.streams.log_ways, ways_before));
  endtask

  // CFG_STATUS.LOG_SHARE_BAD shows every share that does not fit
  task log_check_fit();
    logic [31:0] value;
    apb.read(pb_regs_map_pkg::REG_CFG_STATUS, value);
    foreach (env.cores[core]) begin
      bit bad;
      bad = value[pb_regs_map_pkg::CFG_STATUS_LOG_SHARE_BAD_LSB+core];
      if (bad == env.ref_model.streams.share_fits(core))
        fail($sformatf("CFG_STATUS.LOG_SHARE_BAD of core %0d reads %0d for a share of %0d lines at %0d on %0d ways",
                       core, bad, env.ref_model.streams.share_lines[core],
                       env.ref_model.streams.share_base[core], env.ref_model.streams.log_ways));
    end
  endtask

  // Fill the sets of some log lines with modified data in as many ways, so that a log write
  // landing outside the log ways overwrites lines that the models check
  task log_fill_sets(int first_line, int count, int first_tag, int ways);
    for (int line = first_line; line < first_line + count; line++) begin
      for (int tag = 0; tag < ways; tag++) begin
        pb_line_addr_t addr;
        addr = pb_top_line_at(first_tag + tag, int'(pb_log_set(pb_log_line_t'(line))),
                              int'(pb_log_bank(pb_log_line_t'(line))));
        log_fills.push_back(addr);
        env.cores[(line+tag)%NUM_CORES].push_op(OP_STORE, addr);
      end
    end
  endtask

  // Read every filled line again from another core, so that the models check its value
  task log_reload_fills();
    foreach (log_fills[i]) env.cores[(i+1)%NUM_CORES].push_op(OP_LOAD, log_fills[i]);
    run_for(4000);
  endtask

  // A grow leaves one way fewer for data, so every set filled before it lost a line to memory
  task log_check_grow_flush(int first_fills, int count, int ways);
    longint start;
    int sets_missed;
    start = env.cycle;
    log_reload_fills();
    for (int poll = 0; poll < 100 && !log_ops_done(); poll++) env.wait_cycles(500);
    env.wait_cycles(2000);
    sets_missed = 0;
    for (int set = first_fills; set < first_fills + count; set += ways) begin
      int reads;
      reads = 0;
      for (int way = 0; way < ways; way++) reads += env.fabric.read_between(log_fills[set+way], start, env.cycle);
      sets_missed += reads > 0;
    end
    $display("[test] cycle %0d: %0d of %0d sets filled before the grow read a line from the fabric again",
             env.cycle, sets_missed, count / ways);
    if (sets_missed != count / ways)
      fail($sformatf("%0d of %0d sets filled in every way still held all their lines after the grow",
                     count / ways - sets_missed, count / ways));
  endtask

  // Print the error record when the count has moved since the last look
  task log_watch_errors(ref longint seen, input string step);
    logic [31:0] count;
    logic [31:0] info;
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, count);
    if (longint'(count) == seen) return;
    apb.read(pb_regs_map_pkg::REG_ERR_INFO, info);
    $display("[test] cycle %0d: %0d errors reported by the block after %s, the first of kind %0d, core %0d, bank %0d, set %0d, way %0d",
             env.cycle, longint'(count) - seen, step,
             info[pb_regs_map_pkg::ERR_INFO_KIND_LSB+:pb_regs_map_pkg::ERR_INFO_KIND_W],
             info[pb_regs_map_pkg::ERR_INFO_CORE_LSB+:pb_regs_map_pkg::ERR_INFO_CORE_W],
             info[pb_regs_map_pkg::ERR_INFO_BANK_LSB+:pb_regs_map_pkg::ERR_INFO_BANK_W],
             info[pb_regs_map_pkg::ERR_INFO_SET_LSB+:pb_regs_map_pkg::ERR_INFO_SET_W],
             info[pb_regs_map_pkg::ERR_INFO_WAY_LSB+:pb_regs_map_pkg::ERR_INFO_WAY_W]);
    seen = longint'(count);
  endtask

  // Every directed operation has started
  function bit log_ops_done();
    foreach (env.cores[core]) if (env.cores[core].op_q.size() != 0) return 0;
    return 1;
  endfunction

  // Lines of one set of the way check, all in one bank
  function void log_set_lines(int set, int first_tag, int count, ref pb_line_addr_t lines[$]);
    lines.delete();
    for (int tag = 0; tag < count; tag++) lines.push_back(pb_top_line_at(first_tag + tag, set, 5));
  endfunction

  // As many lines as there are allocatable ways fit in one set: the second reads all hit
  task log_check_ways(int set, int first_tag, int ways);
    pb_line_addr_t lines[$];
    longint start;
    int missed;
    log_set_lines(set, first_tag, ways, lines);
    foreach (lines[i]) env.cores[1].push_op(OP_LOAD, lines[i]);
    run_for(3000);
    start = env.cycle;
    foreach (lines[i]) env.cores[2].push_op(OP_LOAD, lines[i]);
    run_for(3000);
    missed = 0;
    foreach (lines[i]) missed += env.fabric.read_between(lines[i], start, env.cycle);
    $display("[test] cycle %0d: %0d lines in set %0d of bank 5, %0d read again from the fabric", env.cycle,
             ways, set, missed);
    if (missed != 0)
      fail($sformatf("%0d of %0d lines in one set did not stay with %0d log ways", missed, ways,
                     env.ref_model.streams.log_ways));
    foreach (lines[i]) log_fills.push_back(lines[i]);
  endtask

  // Logged reports add up for a core that logged all the time
  function void log_check_entries(log_counts_t start_counts, log_counts_t end_counts, int core, int reports,
                                  string what);
    longint logged;
    longint dropped;
    longint written;
    logged = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY);
    dropped = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY_DROP);
    written = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_LOG_WRITE);
    $display("[test] core %0d %s: %0d reports, %0d logged, %0d dropped, %0d log lines written",
             core, what, reports, logged, dropped, written);
    if (logged + dropped != longint'(reports))
      fail($sformatf("core %0d %s logged %0d and dropped %0d of %0d reports", core, what, logged,
                     dropped, reports));

    // Every full line is written, and a line at each end may be partly packed
    if (written * LOG_LINE_ENTRIES < logged - LOG_PARTIAL_MAX
        || written * LOG_LINE_ENTRIES > logged + LOG_PARTIAL_MAX)
      fail($sformatf("core %0d %s wrote %0d log lines for %0d logged reports", core, what, written,
                     logged));
  endfunction

  // Streams of a core start and end at once without a prefetch, as on a pointer that no readable
  // line holds
  function void log_check_dead_streams(log_counts_t start_counts, log_counts_t end_counts, int core,
                                       string what);
    longint allocated;
    longint ended;
    longint issued;
    allocated = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC);
    ended = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK)
        + log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_BAD)
        + log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_ORDER)
        + log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE);
    issued = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED);
    $display("[test] core %0d %s: %0d streams allocated, %0d ended (%0d by range, %0d bad), %0d prefetches",
             core, what, allocated, ended,
             log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE),
             log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_BAD), issued);
    if (allocated == 0) fail($sformatf("core %0d %s allocated no stream", core, what));
    // Counters read one at a time under traffic may each miss a stream at either end
    if (ended < allocated - longint'(STREAMS) || ended > allocated + longint'(STREAMS))
      fail($sformatf("core %0d %s allocated %0d streams and ended %0d", core, what, allocated, ended));
    if (issued != 0) fail($sformatf("core %0d %s issued %0d prefetches", core, what, issued));
  endfunction

  // Streaming works for a core: lines written and fetches streamed. A stream started earlier can
  // follow a recurring loop all along, so no new allocation is needed
  function void log_check_streaming(log_counts_t start_counts, log_counts_t end_counts, int core, int mark,
                                    string what);
    longint allocated;
    longint written;
    allocated = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC);
    written = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_LOG_WRITE);
    $display("[test] core %0d %s: %0d log lines written, %0d streams allocated, %0d fetches streamed",
             core, what, written, allocated, streamed_since(core, mark));
    if (written == 0) fail($sformatf("core %0d %s wrote no log line", core, what));
    if (streamed_since(core, mark) == 0) fail($sformatf("core %0d %s got no streamed fetch", core, what));
  endfunction

  // End of every test of the group: values swept to memory, no error reported, streams judged
  task log_finish();
    pb_line_addr_t lines[$];
    drain();
    lines = log_pool;
    foreach (log_fills[i]) lines.push_back(log_fills[i]);
    flush_sweep(lines);
    check_no_errors();
    check_block_endings();
    judge_predictions();
  endtask

  // Grow from one log way to two while every core logs and streams
  task log_grow_live();
    log_counts_t start_counts;
    log_counts_t end_counts;
    int mark[NUM_CORES];
    int quarter;
    int base_2;
    int base_3;
    boot();
    log_bring_up(1);
    quarter = LOG_LINES_PER_WAY / NUM_CORES;
    base_2 = LOG_LINES_PER_WAY + 200 * NUM_BANKS;
    base_3 = LOG_LINES_PER_WAY + 400 * NUM_BANKS;
    cfg.miss_think_max = 4;
    log_start_traffic(200, 1500, 30);

    // Modified lines in every allocatable way of the sets where cores 2 and 3 will log next
    log_fill_sets(base_2, LOG_FILL_LINES, 64, NUM_WAYS - 1);
    log_fill_sets(base_3, LOG_FILL_LINES, 64, NUM_WAYS - 1);
    run_for(8000);

    // Way 14 is flushed under traffic and becomes a log way
    log_grow_watched();
    log_check_fit();
    log_check_grow_flush(0, log_fills.size(), NUM_WAYS - 1);

    // Cores 2 and 3 move into the new way and core 1 widens over the room they left
    program_share(2, base_2, base_3 - base_2);
    program_share(3, base_3, 2 * LOG_LINES_PER_WAY - base_3);
    program_share(1, quarter, 2 * quarter);
    log_check_fit();
    log_read_counts(start_counts);
    foreach (mark[core]) mark[core] = env.cores[core].latencies.size();
    run_for(12000);
    log_read_counts(end_counts);
    for (int core = 1; core < NUM_CORES; core++) log_check_streaming(start_counts, end_counts, core, mark[core], "after the grow");
    log_reload_fills();
    log_finish();
  endtask

  // Shrink from two log ways to one while logs are written and read
  task log_shrink_live();
    log_counts_t start_counts;
    log_counts_t end_counts;
    bit log_on[NUM_CORES];
    bit on[NUM_CORES];
    int mark[NUM_CORES];
    int quarter;
    boot();
    log_bring_up(2);
    quarter = 2 * LOG_LINES_PER_WAY / NUM_CORES;
    cfg.miss_think_max = 4;
    log_start_traffic(300, 2000, 30);
    foreach (on[core]) begin
      on[core] = 1;
      log_on[core] = 1;
    end
    run_for(8000);

    // Core 2 stops logging and core 3 moves below the smaller capacity, into room core 1 gives up
    log_on[2] = 0;
    program_ctrl(log_on, on, 0);
    program_share(1, quarter, quarter / 2);
    program_share(3, quarter + quarter / 2, quarter / 2);
    log_shrink();
    log_check_fit();

    // Streams of core 2 still meet its pointers into the removed way
    run_for(LOG_SETTLE_CYCLES);
    log_read_counts(start_counts);
    run_for(8000);
    log_read_counts(end_counts);
    log_check_dead_streams(start_counts, end_counts, 2, "on pointers into the removed way");

    // The removed way takes data again
    log_check_ways(LOG_WAY_CHECK_SET, 96, NUM_WAYS - 1);

    // Core 2 logs again in room core 0 gives up
    program_share(0, 0, quarter / 2);
    program_share(2, quarter / 2, quarter / 2);
    log_check_fit();
    program_ctrl(on, on, 0);
    log_read_counts(start_counts);
    foreach (mark[core]) mark[core] = env.cores[core].latencies.size();
    run_for(12000);
    log_read_counts(end_counts);
    log_check_streaming(start_counts, end_counts, 2, mark[2], "after the shrink");
    log_check_streaming(start_counts, end_counts, 3, mark[3], "after the shrink");
    log_finish();
  endtask

  // Logging and streaming off, every log way removed and grown back under traffic
  task log_disable_live();
    log_counts_t start_counts;
    log_counts_t end_counts;
    bit on[NUM_CORES];
    bit off[NUM_CORES];
    int mark[NUM_CORES];
    int quarter;
    boot();
    log_bring_up(2);
    quarter = 2 * LOG_LINES_PER_WAY / NUM_CORES;
    cfg.miss_think_max = 4;
    log_start_traffic(300, 2000, 30);
    foreach (on[core]) begin
      on[core]  = 1;
      off[core] = 0;
    end
    run_for(8000);

    // Everything off, then no log way left
    program_ctrl(off, off, 0);
    run_for(500);
    log_shrink();
    log_shrink();
    log_check_fit();
    run_for(LOG_SETTLE_CYCLES);
    log_read_counts(start_counts);
    run_for(6000);
    log_read_counts(end_counts);
    foreach (env.cores[core]) begin
      longint allocated;
      longint logged;
      longint written;
      allocated = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC);
      logged = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY);
      written = log_delta(start_counts, end_counts, core, pb_regs_map_pkg::CORE_COUNT_LOG_WRITE);
      $display("[test] core %0d with logging and streaming off: %0d streams, %0d reports logged, %0d lines written",
               core, allocated, logged, written);
      if (allocated != 0 || logged != 0 || written != 0)
        fail($sformatf("core %0d allocated %0d streams, logged %0d reports and wrote %0d lines while off",
                       core, allocated, logged, written));
    end

    // All sixteen ways hold data
    log_check_ways(LOG_WAY_CHECK_SET, 96, NUM_WAYS);

    // Both ways back, shares moved so that every writer starts afresh, then everything on
    log_grow_watched();
    log_grow_watched();
    foreach (env.cores[core]) program_share(core, core * quarter + 32, quarter - 32);
    log_check_fit();
    program_ctrl(on, on, 0);
    log_read_counts(start_counts);
    foreach (mark[core]) mark[core] = env.cores[core].latencies.size();
    run_for(12000);
    log_read_counts(end_counts);
    foreach (env.cores[core]) log_check_streaming(start_counts, end_counts, core, mark[core], "after the logs came back");
    log_finish();
  endtask

  // A random share inside one quarter of the capacity, now and then of one or two lines
  function void log_random_share(int core, int ways, output int base, output int lines);
    int quarter;
    int offset;
    quarter = ways * LOG_LINES_PER_WAY / NUM_CORES;
    offset = $urandom_range(quarter / 2);
    base = core * quarter + offset;
    if ($urandom_range(4) == 0) lines = $urandom_range(2, 1);
    else lines = $urandom_range(quarter - offset, 16);
  endfunction

  // Random grows, shrinks, shares and enables under traffic, each done as software must
  task log_resize_random();
    bit log_on[NUM_CORES];
    bit stream_on[NUM_CORES];
    int ways;
    int grows;
    int shrinks;
    longint errors_seen;
    boot();
    log_bring_up(2);
    ways = 2;
    errors_seen = 0;
    cfg.miss_think_max = 4;
    log_start_traffic(1000, 4000, 30);
    env.ref_model.streams.loaded();
    foreach (log_on[core]) begin
      log_on[core] = 1;
      stream_on[core] = 1;
    end
    grows = 0;
    shrinks = 0;
    run_for(5000);
    for (int step = 0; step < LOG_RESIZE_STEPS; step++) begin
      int action;
      action = $urandom_range(3);
      if (action == 0 && ways == 2) action = 1;
      // Shrink or program shares only where a log way is left, and grow instead
      if (action inside {1, 2} && ways == 0) action = 0;
      case (action)
        0: begin
          log_grow_watched();
          ways++;
          grows++;
        end
        1: begin
          // Cores whose share ends past the smaller capacity stop logging first
          foreach (log_on[core]) begin
            if (env.ref_model.streams.share_base[core] + env.ref_model.streams.share_lines[core]
                > (ways - 1) * LOG_LINES_PER_WAY) begin
              log_on[core] = 0;
            end
            if ($urandom_range(3) == 0) stream_on[core] = 0;
          end
          program_ctrl(log_on, stream_on, 0);
          log_shrink();
          ways--;
          shrinks++;
        end
        2: begin
          if (ways > 0) begin
            foreach (log_on[core]) begin
              int base;
              int lines;
              log_random_share(core, ways, base, lines);
              program_share(core, base, lines);
              $display("[test] cycle %0d: core %0d share of %0d lines at %0d", env.cycle, core, lines, base);
              env.ref_model.streams.set_lossy(core, env.ref_model.streams.lossy[core] || lines <= 2);
            end
            $display("[test] cycle %0d: shares programmed at random on %0d ways", env.cycle, ways);
          end
        end
        default: begin
          foreach (log_on[core]) begin
            log_on[core] = env.ref_model.streams.share_fits(core) && $urandom_range(3) != 0;
            stream_on[core] = $urandom_range(3) != 0;
          end
          program_ctrl(log_on, stream_on, 0);
          $display("[test] cycle %0d: logging %b and streaming %b by core", env.cycle,
                   {log_on[3], log_on[2], log_on[1], log_on[0]},
                   {stream_on[3], stream_on[2], stream_on[1], stream_on[0]});
        end
      endcase
      log_check_fit();
      run_for(2000 + $urandom_range(3000));
      log_watch_errors(errors_seen, $sformatf("step %0d", step));
    end
    $display("[test] cycle %0d: %0d grows and %0d shrinks done, %0d ways left", env.cycle, grows,
             shrinks, ways);
    if (grows == 0 || shrinks == 0) fail("the random sequence did not both grow and shrink the logs");
    log_finish();
  endtask

  // Shares of one and two lines, the second while the banks hold log writes back
  task log_small_share();
    log_counts_t start_counts;
    log_counts_t end_counts;
    int reports[NUM_CORES];
    int mark[NUM_CORES];
    int kept_min;
    pb_line_addr_t busy_pool[$];
    boot();
    log_bring_up(2);
    cfg.miss_think_max = 4;

    // Core 0 logs into one line, which the writer packs again as soon as it is sent
    program_share(0, 0, 1);
    log_check_fit();
    log_read_counts(start_counts);
    foreach (reports[core]) begin
      reports[core] = env.cores[core].retire_reports;
      mark[core] = env.cores[core].latencies.size();
    end
    log_start_traffic(40, 600, 30);
    env.wait_quiet(400000);
    env.report_progress("one-line share");
    log_read_counts(end_counts);
    log_check_entries(start_counts, end_counts, 0, env.cores[0].retire_reports - reports[0], "with a one-line share");
    kept_min = 3 * (env.cores[0].retire_reports - reports[0]) / 4;
    if (log_delta(start_counts, end_counts, 0, pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY) < longint'(kept_min))
      fail("core 0 dropped more than a quarter of its reports into a one-line share");
    log_check_dead_streams(start_counts, end_counts, 0, "with a one-line share");
    if (streamed_since(0, mark[0]) != 0)
      fail($sformatf("core 0 got %0d streamed fetches from a one-line share", streamed_since(0, mark[0])));
    for (int core = 1; core < NUM_CORES; core++) begin
      log_check_entries(start_counts, end_counts, core, env.cores[core].retire_reports - reports[core], "beside it");
    end

    // Core 0 logs into two lines in banks 0 and 1, which the other cores keep busy with hits
    program_share(0, 0, 2);
    env.ref_model.streams.set_lossy(0, 1);
    env.ref_model.streams.loaded();
    for (int i = 0; i < 48; i++) busy_pool.push_back(pb_top_line_at(32 + i / 2, 300 + i % 6, i % 2));
    cfg.fetch_think_max = 0;
    cfg.req_ready_pct = 40;
    log_read_counts(start_counts);
    foreach (reports[core]) begin
      reports[core] = env.cores[core].retire_reports;
      mark[core] = env.cores[core].latencies.size();
    end
    foreach (env.cores[core]) begin
      env.cores[core].start_trace(log_loops[core], log_loops[core].size() * 40);
      if (core > 0) env.cores[core].start_data(busy_pool, 3000, 900);
    end
    env.wait_quiet(400000);
    env.report_progress("two-line share");
    log_read_counts(end_counts);
    log_check_entries(start_counts, end_counts, 0, env.cores[0].retire_reports - reports[0], "with a two-line share");
    if (log_delta(start_counts, end_counts, 0, pb_regs_map_pkg::CORE_COUNT_LOG_WRITE) == 0)
      fail("core 0 wrote no line into a two-line share");
    log_finish();
  endtask

  // A streaming core's share moved to one line elsewhere while its streams follow the old share
  task log_share_to_one_line();
    longint errors_seen;
    int quarter;
    boot();
    log_bring_up(2);
    quarter = 2 * LOG_LINES_PER_WAY / NUM_CORES;
    cfg.miss_think_max = 4;
    log_start_traffic(300, 2000, 30);
    errors_seen = 0;
    run_for(8000);
    log_watch_errors(errors_seen, "the first loops");

    // The old share's lines past the writer were never written, so no stream may read them
    $display("[test] cycle %0d: core 2 has filled log lines %0d to %0d of its share", env.cycle,
             2 * quarter, 2 * quarter + env.ref_model.streams.current_epoch(2).full_lines() - 1);
    program_share(2, 2 * quarter + 47, 1);
    env.ref_model.streams.set_lossy(2, 1);
    log_check_fit();
    $display("[test] cycle %0d: core 2 share moved to one line at %0d with logging and streaming on",
             env.cycle, 2 * quarter + 47);
    for (int round = 0; round < 4; round++) begin
      run_for(2000);
      log_watch_errors(errors_seen, "the move to one line");
    end
    log_finish();
  endtask
