  // Streaming tests of the top-level testbench, part of pb_top_tests

  localparam int PROMOTE_LATENCY_MIN = 150;
  localparam int PROMOTE_LATENCY_MAX = 200;
  localparam int ENDING_POLLS = 20;
  // Miss think time of the promotion rounds, long enough for a stream to run ahead of the core
  localparam int PROMOTE_THINK = 60;

  // Streamed answers each core had seen at the last reset, which clears the counters
  int streamed_base[NUM_CORES];

  // Program one core's share, keeping the stream model in step
  task program_share(int core, int base, int lines);
    logic [31:0] value;
    value = '0;
    value[pb_regs_map_pkg::LOG_SHARE_BASE_LSB+:pb_regs_map_pkg::LOG_SHARE_BASE_W] = pb_regs_map_pkg::LOG_SHARE_BASE_W'(base);
    value[pb_regs_map_pkg::LOG_SHARE_LINES_LSB+:pb_regs_map_pkg::LOG_SHARE_LINES_W] = pb_regs_map_pkg::LOG_SHARE_LINES_W'(lines);
    apb.write(pb_regs_map_pkg::REG_LOG_SHARE + APB_ADDR_W'(core * pb_regs_map_pkg::LOG_SHARE_STRIDE),
              value);
    env.ref_model.streams.set_share(core, base, lines);
  endtask

  // Write CTRL, and tell the models
  task program_ctrl(bit log_en[NUM_CORES], bit stream_en[NUM_CORES], bit mem_fill);
    logic [31:0] value;
    value = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      value[pb_regs_map_pkg::CTRL_STREAM_EN_LSB+core] = stream_en[core];
      value[pb_regs_map_pkg::CTRL_LOG_EN_LSB+core] = log_en[core];
    end
    value[pb_regs_map_pkg::CTRL_MEM_FILL_EN_LSB] = mem_fill;
    apb.write(pb_regs_map_pkg::REG_CTRL, value);
    for (int core = 0; core < NUM_CORES; core++) begin
      cfg.log_en[core] = log_en[core];
      cfg.stream_en[core] = stream_en[core];
      env.ref_model.streams.set_log_en(core, log_en[core]);
      env.ref_model.streams.set_stream_en(core, stream_en[core], env.cycle);
    end
    env.ref_model.streams.mem_fill = mem_fill;
  endtask

  // Resize the logs by one way and tell the model
  task resize_logs(bit grow);
    logic [31:0] value;
    apb.maint(grow ? MAINT_GROW_LOG : MAINT_SHRINK_LOG);
    apb.read(pb_regs_map_pkg::REG_LOG_STATUS, value);
    env.ref_model.streams.set_log_ways(
        int'(value[pb_regs_map_pkg::LOG_STATUS_WAYS_LSB+:pb_regs_map_pkg::LOG_STATUS_WAYS_W]));
    $display("[test] cycle %0d: logs %s to %0d ways", env.cycle, grow ? "grown" : "shrunk",
             env.ref_model.streams.log_ways);
  endtask

  // One core runs a trace for some passes and the block goes quiet
  task run_passes(int core, pb_line_addr_t lines[$], int passes);
    env.cores[core].start_trace(lines, lines.size() * passes);
    env.wait_quiet(400000);
  endtask

  // Every line of a list was answered with streamed as expected
  function void expect_streamed(int core, pb_line_addr_t lines[$], bit streamed, string what);
    foreach (lines[i]) begin
      if (!env.cores[core].last_streamed.exists(lines[i])) begin
        fail($sformatf("%s: core %0d never fetched line %0h", what, core, lines[i]));
      end else if (env.cores[core].last_streamed[lines[i]] != streamed) begin
        fail($sformatf(
             "%s: core %0d fetch of line %0h %s streamed",
             what,
             core,
             lines[i],
             streamed ? "is not" : "is"
             ));
      end
    end
  endfunction

  // One core counter
  task read_count(int core, int event_index, output longint value);
    logic [31:0] raw;
    apb.read_core_count(core, event_index, raw);
    value = longint'(raw);
  endtask

  function int streamed_since(int core, int first);
    int count;
    count = 0;
    for (int i = first; i < env.cores[core].latencies.size(); i++) count += env.cores[core].latencies[i].streamed;
    return count;
  endfunction

  // Every streamed block ends once: flush all, then the counters of each core must balance
  task check_block_endings();
    longint issued[NUM_CORES];
    longint ended[NUM_CORES];
    longint consumed[NUM_CORES];
    longint hits[NUM_CORES];
    longint claims[NUM_CORES];
    bit balanced;
    longint skips;
    longint issued_total;
    longint ended_total;
    apb.maint(MAINT_FLUSH_ALL, 0, 0, 0, 200000);
    env.wait_quiet(20000);
    balanced = 0;
    for (int poll = 0; poll < ENDING_POLLS && !balanced; poll++) begin
      if (poll > 0) env.wait_cycles(2000);
      balanced = 1;
      issued_total = 0;
      ended_total = 0;
      apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips);
      foreach (env.cores[core]) begin
        longint value;
        read_count(core, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED, issued[core]);
        read_count(core, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED, consumed[core]);
        ended[core] = consumed[core];
        read_count(core, pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED, value);
        ended[core] += value;
        read_count(core, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED, value);
        ended[core] += value;
        read_count(core, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED, value);
        ended[core] += value;
        read_count(core, pb_regs_map_pkg::CORE_COUNT_SVB_HIT, hits[core]);
        read_count(core, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT, claims[core]);
        issued_total += issued[core];
        ended_total += ended[core];
        balanced &= skips == 0 ? issued[core] == ended[core] : issued[core] >= ended[core];
      end
      balanced &= issued_total <= ended_total + skips;
    end

    // A skip is a fifth ending that the banks count. A skip of a killed entry ends as the kill and
    // one that meets a claim as a drop, so with skips the totals are bounded rather than equal
    $display("[test] %0d prefetches issued, %0d ended as consumed, discarded, invalidated or dropped, %0d skipped by the banks",
             issued_total, ended_total, skips);
    if (issued_total > ended_total + skips || issued_total < ended_total)
      fail($sformatf("%0d prefetches issued, %0d ended and %0d skipped once quiet", issued_total, ended_total,
                     skips));
    foreach (env.cores[core]) begin
      int streamed;
      streamed = env.cores[core].streamed_responses - streamed_base[core];
      $display(
          "[test] core %0d: %0d prefetches issued, %0d ended, %0d consumed, %0d SVB hits, %0d claims, %0d streamed answers",
          core, issued[core], ended[core], consumed[core], hits[core], claims[core], streamed);
      if (skips == 0 ? issued[core] != ended[core] : issued[core] < ended[core])
        fail($sformatf("core %0d issued %0d prefetches, but %0d blocks ended once quiet", core,
                       issued[core], ended[core]));
      if (consumed[core] != longint'(streamed))
        fail($sformatf("core %0d counted %0d blocks consumed, the pins saw %0d streamed answers", core,
                       consumed[core], streamed));
      if (longint'(streamed) < hits[core] || longint'(streamed) > hits[core] + claims[core])
        fail($sformatf("core %0d saw %0d streamed answers against %0d SVB hits and %0d claims", core,
                       streamed, hits[core], claims[core]));
    end
  endtask

  // Index updates dropped by the log writers and the banks
  task index_drops(output longint total);
    logic [31:0] value;
    total = 0;
    foreach (env.cores[core]) begin
      apb.read_core_count(core, pb_regs_map_pkg::CORE_COUNT_INDEX_DROP, value);
      total += longint'(value);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      apb.read_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_INDEX_DROP, value);
      total += longint'(value);
    end
    $display("[test] %0d index updates dropped", total);
  endtask

  // Judge the predicted blocks of the stream model
  task judge_predictions();
    longint dropped;
    longint notices_dropped;
    index_drops(dropped);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_NOTICE_DROP, notices_dropped);
    env.ref_model.streams.final_check(dropped != 0, notices_dropped != 0);
    env.ref_model.streams.report();
  endtask

  // Victim notices applied and dropped, prefetches skipped and index updates dropped by the banks,
  // with what the core models sent
  task report_presence(string what, output longint notices, output longint notice_drops,
                       output longint skips, output longint index_dropped);
    int victims;
    int unheld;
    longint notices_in;
    longint core_index_dropped;
    victims = 0;
    unheld = 0;
    notices_in = 0;
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_VICTIM_NOTICE, notices);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_NOTICE_DROP, notice_drops);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_INDEX_DROP, index_dropped);
    foreach (env.cores[core]) begin
      victims += env.cores[core].victims_sent;
      unheld += env.cores[core].invalidates_unheld;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) notices_in += bank_stats().notices_in[bank];
    core_index_dropped = 0;
    foreach (env.cores[core]) begin
      logic [31:0] value;
      apb.read_core_count(core, pb_regs_map_pkg::CORE_COUNT_INDEX_DROP, value);
      core_index_dropped += longint'(value);
    end
    $display("FIGURE %s victims_sent %0d", what, victims);
    $display("FIGURE %s notice_only_transfers %0d", what, notices_in);
    $display("FIGURE %s victim_notices_applied %0d", what, notices);
    $display("FIGURE %s victim_notices_dropped %0d", what, notice_drops);
    $display("FIGURE %s prefetches_skipped %0d", what, skips);
    $display("FIGURE %s index_updates_dropped_in_banks %0d", what, index_dropped);
    $display("FIGURE %s index_updates_dropped_by_log_writers %0d", what, core_index_dropped);
    $display("FIGURE %s invalidate_i_for_lines_not_held %0d", what, unheld);
  endtask

  // End of every streaming test: predictions judged, endings counted
  task finish_streaming();
    drain();
    check_block_endings();
    judge_predictions();
  endtask

  // Tell the stream model what bring_up_streaming programmed
  function void note_bring_up(bit mem_fill);
    int per_core;
    per_core = 2 * NUM_BANKS * SETS_PER_BANK / NUM_CORES;
    env.ref_model.streams.set_log_ways(2);
    for (int core = 0; core < NUM_CORES; core++) begin
      env.ref_model.streams.set_share(core, core * per_core, per_core);
      env.ref_model.streams.set_log_en(core, 1);
      env.ref_model.streams.set_stream_en(core, 1, env.cycle);
    end
    env.ref_model.streams.mem_fill = mem_fill;
  endfunction

  // First beat of SVB hits on an idle block, after two passes that leave the hit bits set
  task unloaded_latency_svb();
    pb_line_addr_t lines[$];
    int first;
    int streamed;
    int best;
    int worst;
    boot();
    bring_up_streaming(0);
    conflict_lines(24, code_base, lines);
    cfg.miss_think_min = 40;
    cfg.miss_think_max = 40;
    run_passes(0, lines, 2);
    first = env.cores[0].latencies.size();
    run_passes(0, lines, 1);
    streamed = 0;
    best = 1000;
    worst = 0;
    for (int i = first; i < env.cores[0].latencies.size(); i++) begin
      if (!env.cores[0].latencies[i].streamed || env.cores[0].latencies[i].next_line) continue;
      streamed++;
      if (env.cores[0].latencies[i].latency < best) best = env.cores[0].latencies[i].latency;
      if (env.cores[0].latencies[i].latency > worst) worst = env.cores[0].latencies[i].latency;
    end
    $display("[test] SVB hit first beat: best %0d, worst %0d cycles over %0d of %0d fetches",
             best, worst, streamed, lines.size());
    $display("FIGURE svb_hit_first_beat %0d cycles target %0d", streamed == 0 ? -1 : worst,
             SVB_HIT_TARGET);
    if (streamed < lines.size() - 1)
      fail($sformatf("%0d of %0d fetches of the third pass were served from the SVB", streamed,
                     lines.size()));
    if (streamed > 0 && worst > SVB_HIT_TARGET)
      fail($sformatf("SVB hit first beat after %0d cycles, target %0d", worst, SVB_HIT_TARGET));
  endtask

  // A line held valid in the SVB, then written by another core or another cluster
  task svb_line_written(bit external);
    pb_line_addr_t lines[$];
    pb_line_addr_t rest[$];
    pb_line_addr_t written[$];
    pb_line_addr_t kept[$];
    longint invalidated_before;
    longint invalidated_after;
    longint written_at;
    boot();
    bring_up_streaming(0);
    conflict_lines(24, code_base, lines);
    cfg.miss_think_min = 30;
    cfg.miss_think_max = 30;
    run_passes(0, lines, 2);

    // Stop a third pass after eight lines, so that the next four wait valid in the SVB
    env.cores[0].start_trace(lines, 8);
    env.wait_quiet(100000);
    env.wait_cycles(200);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED, invalidated_before);
    written_at = env.cycle;
    if (external) begin
      env.fabric.ask_ext(lines[9], 1);
      env.fabric.ask_ext(lines[11], 0);
      written.push_back(lines[9]);
      kept = {lines[8], lines[10], lines[11]};
      $display("[test] cycle %0d: another cluster writes line %0h and reads line %0h", env.cycle,
               lines[9], lines[11]);
    end else begin
      env.cores[2].push_op(OP_LOAD, lines[10]);
      env.wait_quiet(20000);
      env.cores[1].push_op(OP_STORE, lines[9]);
      env.cores[2].push_op(OP_STORE, lines[10]);
      written = {lines[9], lines[10]};
      kept = {lines[8], lines[11]};
      $display("[test] cycle %0d: core 1 ReadUnique of line %0h, core 2 Upgrade of line %0h",
               env.cycle, lines[9], lines[10]);
    end
    env.wait_quiet(50000);
    foreach (written[i]) begin
      bit seen;
      seen = 0;
      if (env.ref_model.streams.invalidations[0].exists(written[i])) begin
        foreach (env.ref_model.streams.invalidations[0][written[i]][j])
          seen |= env.ref_model.streams.invalidations[0][written[i]][j] >= written_at;
      end
      if (!seen) fail($sformatf("core 0 got no InvalidateI for line %0h held in its SVB", written[i]));
    end
    read_count(0, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED, invalidated_after);
    $display("[test] %0d streamed blocks invalidated by the writes", invalidated_after - invalidated_before);
    if (invalidated_after - invalidated_before < longint'(written.size()))
      fail($sformatf("%0d blocks counted invalidated for %0d written lines",
                     invalidated_after - invalidated_before, written.size()));

    // The pass goes on: the written lines come from the L2 with the new value
    for (int i = 8; i < lines.size(); i++) rest.push_back(lines[i]);
    env.cores[0].start_trace(rest, 4);
    env.wait_quiet(100000);
    expect_streamed(0, written, 0, "line written while in the SVB");
    expect_streamed(0, kept, 1, "line left alone in the SVB");
  endtask

  // Stores or snoops against lines in mid-prefetch, at every offset from the stream's start
  task prefetch_race(bit external);
    pb_line_addr_t lines[$];
    int streamed;
    boot();
    bring_up_streaming(0);
    conflict_lines(24, code_base, lines);
    cfg.miss_think_max = 3;
    run_passes(0, lines, 2);
    streamed = 0;
    for (int round = 0; round < 24; round++) begin
      pb_line_addr_t target;
      int first;
      target = lines[1+round%5];
      first  = env.cores[0].latencies.size();
      env.cores[0].start_trace(lines, lines.size());
      env.wait_cycles(round * 2);
      if (external) begin
        env.fabric.ask_ext(target, round % 3 != 0);
      end else if (round % 2 != 0) begin
        env.cores[1+round%3].push_op(OP_STORE, target);
      end else begin
        env.cores[1+round%3].push_op(OP_LOAD, target);
        env.cores[1+round%3].push_op(OP_STORE, target);
      end
      env.wait_quiet(100000);
      streamed += streamed_since(0, first);
    end
    $display("[test] %0d fetches served from the SVB during the races", streamed);
    if (streamed == 0) fail("no fetch was served from the SVB, so no prefetch met a write");
  endtask

  // Pointers into log lines that the writer has overwritten on a later lap
  task stale_pointer_wrap();
    pb_line_addr_t first_lines[$];
    pb_line_addr_t second_lines[$];
    pb_line_addr_t loop_lines[$];
    pb_line_addr_t one_line[$];
    bit left_in_svb[pb_line_addr_t];
    longint check_before;
    longint check_after;
    longint alloc_before;
    longint alloc_after;
    longint issued_before;
    longint issued_after;
    longint alloc_mark;
    longint alloc_now;
    longint consumed_mark;
    longint consumed_now;
    int replaced;
    int mark;
    int left_hits;
    int loop_mark;
    boot();
    bring_up_streaming(0);
    program_share(0, 0, 4);
    conflict_lines(24, code_base, first_lines);
    conflict_lines(24, code_base + 7, second_lines);
    cfg.miss_think_max = 8;

    // Two passes fill the four-line share, two more of other lines overwrite it
    run_passes(0, first_lines, 2);
    run_passes(0, second_lines, 2);
    $display("[test] cycle %0d: share of core 0 wrapped, pointers of the first lines are stale", env.cycle);

    // Replace every stream of core 0 by fetches of later first lines, because a stream started
    // before the wrap still issues the entries it read then once one of its blocks is used
    read_count(0, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC, alloc_mark);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED, consumed_mark);
    foreach (env.ref_model.streams.blocks[0][i]) left_in_svb[env.ref_model.streams.blocks[0][i].addr] = 1;
    replaced = 0;
    for (int i = 12; i < first_lines.size() && replaced < STREAMS; i++) begin
      if (left_in_svb.exists(first_lines[i])) continue;
      one_line = {first_lines[i]};
      env.cores[0].start_trace(one_line, 1);
      env.wait_quiet(100000);
      read_count(0, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC, alloc_now);
      read_count(0, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED, consumed_now);
      replaced = (consumed_now == consumed_mark) ? replaced + int'(alloc_now - alloc_mark) : 0;
      alloc_mark = alloc_now;
      consumed_mark = consumed_now;
    end
    $display("[test] cycle %0d: %0d streams of core 0 replaced since the last block was used",
             env.cycle, replaced);
    if (replaced < STREAMS) fail("the streams of core 0 were not all replaced before the stale pass");

    // Blocks that earlier streams left valid in the SVB may still be hit, but nothing new is issued
    left_in_svb.delete();
    foreach (env.ref_model.streams.blocks[0][i]) left_in_svb[env.ref_model.streams.blocks[0][i].addr] = 1;
    read_count(0, pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK, check_before);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC, alloc_before);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED, issued_before);
    mark = env.cores[0].latencies.size();
    env.cores[0].start_trace(first_lines, 12);
    env.wait_quiet(100000);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK, check_after);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC, alloc_after);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED, issued_after);
    left_hits = 0;
    for (int i = mark; i < env.cores[0].latencies.size(); i++) begin
      pb_top_core::latency_t record;
      record = env.cores[0].latencies[i];
      if (!record.streamed) continue;
      $display("[test] line %0h streamed from a block %s", record.addr,
               left_in_svb.exists(record.addr) ? "left in the SVB" : "the model did not hold");
      left_hits += left_in_svb.exists(record.addr);
    end
    $display("[test] %0d streams allocated, %0d ended by the entry check, %0d prefetches issued, %0d streamed answers",
             alloc_after - alloc_before, check_after - check_before, issued_after - issued_before,
             streamed_since(0, mark));
    if (check_after == check_before) fail("no stream ended on a stale pointer");
    if (check_after - check_before != alloc_after - alloc_before)
      fail($sformatf("%0d streams allocated on stale pointers, %0d ended by the entry check",
                     alloc_after - alloc_before, check_after - check_before));
    if (issued_after != issued_before)
      fail($sformatf("streams on stale pointers issued %0d prefetches", issued_after - issued_before));
    if (streamed_since(0, mark) != left_hits) fail("a stale pointer streamed lines into the SVB");

    // A loop of twenty lines wraps the share every few passes and moves against its lines
    conflict_lines(20, code_base + 13, loop_lines);
    loop_mark = env.cores[0].latencies.size();
    run_passes(0, loop_lines, 8);
    $display("[test] %0d fetches streamed over the wrapping loop", streamed_since(0, loop_mark));
    if (streamed_since(0, loop_mark) == 0) fail("no fetch of the wrapping loop was streamed");
  endtask

  // Logs shrunk, grown and disabled while four cores stream
  task stale_pointer_resize();
    pb_line_addr_t pool[$];
    pb_line_addr_t fill_lines[$];
    bit on[NUM_CORES];
    bit off[NUM_CORES];
    bit keep_log[NUM_CORES];
    logic [31:0] status;
    int next_line;
    int per_core;
    boot();
    bring_up_streaming(0);
    per_core = 2 * NUM_BANKS * SETS_PER_BANK / NUM_CORES;
    for (int i = 0; i < 24; i++) pool.push_back(pb_top_addr(data_base, i * 5));
    foreach (env.cores[core]) begin
      pb_line_addr_t lines[$];
      conflict_lines(20, code_base + core * 16, lines);
      env.cores[core].start_trace(lines, lines.size() * 60);
      env.cores[core].start_data(pool, 600, 30);
      on[core] = 1;
      off[core] = 0;
      keep_log[core] = core < NUM_CORES / 2;
    end
    cfg.miss_think_max = 4;
    run_for(8000);

    // Shrink: the cores whose shares lie in way 14 stop logging first, except core 2, which the check stops
    keep_log[2] = 1;
    program_ctrl(keep_log, on, 0);
    next_line = env.ref_model.streams.current_epoch(2).line_of(env.ref_model.streams.current_epoch(2).addr.size());
    resize_logs(0);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, status);
    if (!status[pb_regs_map_pkg::ERR_IRQ_STATUS_LOG_SHARE_LSB])
      fail("core 2 kept logging into a share past the capacity without a LOG_SHARE report");

    // Fill the sets of core 2's next log lines, so that a stray log write would overwrite data
    for (int line = next_line; line < next_line + 3; line++) begin
      for (int tag = 0; tag < NUM_WAYS - 1; tag++) begin
        pb_line_addr_t addr;
        addr = pb_top_line_at(64 + tag, int'(pb_log_set(pb_log_line_t'(line))), int'(pb_log_bank(pb_log_line_t'(line))));
        fill_lines.push_back(addr);
        env.cores[3].push_op(OP_LOAD, addr);
      end
    end
    run_for(6000);
    foreach (fill_lines[i]) env.cores[1].push_op(OP_FETCH, fill_lines[i]);
    run_for(4000);

    // Grow again and move the far shares, so that their writers start afresh
    resize_logs(1);
    program_share(2, 2 * per_core + 64, per_core - 64);
    program_share(3, 3 * per_core + 64, per_core - 64);
    program_ctrl(on, on, 0);
    run_for(6000);

    // Logging off under traffic, then streaming off, then both on again
    program_ctrl(off, on, 0);
    run_for(4000);
    program_ctrl(off, off, 0);
    run_for(3000);
    program_ctrl(on, on, 0);
    run_for(6000);
    foreach (fill_lines[i]) env.cores[0].push_op(OP_LOAD, fill_lines[i]);
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, '1);
  endtask

  // A double-bit error in the log lines of core 0 ends the streams that read them
  task log_double_error();
    pb_line_addr_t lines[$];
    string wrappers[$];
    string bank_halves[$];
    logic [31:0] status;
    longint bad_before;
    longint bad_after;
    longint end_before;
    longint end_after;
    int base;
    boot();
    bring_up_streaming(0);
    conflict_lines(24, code_base, lines);
    cfg.miss_think_max = 6;
    run_passes(0, lines, 2);
    data_rams(wrappers);
    base = env.ref_model.streams.share_base[0];
    read_count(0, pb_regs_map_pkg::CORE_COUNT_LOG_BAD, bad_before);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_STREAM_END_BAD, end_before);

    // Flip two bits of the first granule of both halves of every log line written so far
    for (int line = base; line < base + env.ref_model.streams.current_epoch(0).full_lines(); line++) begin
      int bank;
      int row;
      bank = int'(pb_log_bank(pb_log_line_t'(line)));
      row = int'(pb_log_set(pb_log_line_t'(line))) * NUM_WAYS + int'(pb_log_way(pb_log_line_t'(line)));
      bank_halves.delete();
      foreach (wrappers[w]) begin
        if (wrappers[w].len() > 0 && has_text(wrappers[w], $sformatf("g_bank[%0d]", bank))) bank_halves.push_back(wrappers[w]);
      end
      if (bank_halves.size() != 2) begin
        fail($sformatf("found %0d data RAM halves of bank %0d", bank_halves.size(), bank));
        return;
      end
      foreach (bank_halves[h]) begin
        pb_ram_backdoor_pkg::flip(bank_halves[h], 1'b1, BANK_LINES, DATA_HALF_W, row, 0);
        pb_ram_backdoor_pkg::flip(bank_halves[h], 1'b1, BANK_LINES, DATA_HALF_W, row, 1);
      end
      env.ref_model.streams.damage(line);
    end
    $display("[test] cycle %0d: double-bit errors in log lines %0d to %0d", env.cycle, base,
             base + env.ref_model.streams.current_epoch(0).full_lines() - 1);
    run_passes(0, lines, 2);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_LOG_BAD, bad_after);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_STREAM_END_BAD, end_after);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, status);
    $display("[test] %0d log lines read bad, %0d streams ended by them", bad_after - bad_before,
             end_after - end_before);
    if (bad_after == bad_before) fail("no log line was counted as LOG_BAD");
    if (end_after == end_before) fail("no stream was counted as ended by a bad log line");
    if (!status[pb_regs_map_pkg::ERR_IRQ_STATUS_LOG_DOUBLE_LSB]) fail("no LOG_DOUBLE error reported");
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, '1);
  endtask

  function bit has_text(string text, string part);
    for (int at = 0; at + part.len() <= text.len(); at++) begin
      if (text.substr(at, at + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // Memory fills on: demand fetches meet the stream's prefetch reads of the same lines
  task prefetch_promote();
    pb_line_addr_t lines[$];
    pb_line_addr_t flushed[$];
    bit on[NUM_CORES];
    bit off[NUM_CORES];
    longint start;
    int first;
    int promoted;
    int reads_before;
    boot();
    bring_up_streaming(1);
    conflict_lines(24, code_base, lines);
    cfg.miss_think_max = 2;
    run_passes(0, lines, 2);
    cfg.read_latency_min = PROMOTE_LATENCY_MIN;
    cfg.read_latency_max = PROMOTE_LATENCY_MAX;

    // A stream pauses after each entry whose hit bit is clear until that block is used, so the
    // core must leave it time to issue before the next miss
    cfg.miss_think_min = PROMOTE_THINK;
    cfg.miss_think_max = PROMOTE_THINK;
    foreach (on[core]) begin
      on[core]  = 1;
      off[core] = 0;
    end
    promoted = 0;
    for (int round = 0; round < 4; round++) begin
      // Stop the streams, take the head lines out of the SVB and the next ones out of the cluster
      program_ctrl(on, off, 1);
      for (int i = 0; i < 2; i++) begin
        env.cores[1].push_op(OP_STORE, lines[i]);
        env.cores[1].push_op(OP_EVICT, lines[i]);
      end
      flushed.delete();
      for (int i = 2; i < 10; i++) begin
        flushed.push_back(lines[i]);
        env.cores[1].push_op(OP_CBO_FLUSH, lines[i]);
      end
      env.wait_quiet(100000);
      program_ctrl(on, on, 1);

      // A new stream from the head prefetches lines that only memory holds
      start = env.cycle;
      reads_before = env.fabric.prefetch_reads;
      first = env.cores[0].latencies.size();
      run_passes(0, lines, 1);
      foreach (flushed[i]) begin
        int reads;
        reads = 0;
        foreach (env.fabric.read_times[flushed[i]][j]) reads += env.fabric.read_times[flushed[i]][j] >= start;
        if (reads != 1)
          fail($sformatf("line %0h read %0d times from the fabric in one pass", flushed[i], reads));
      end
      for (int i = first; i < env.cores[0].latencies.size(); i++) begin
        pb_top_core::latency_t record;
        record = env.cores[0].latencies[i];
        if (record.streamed && record.addr inside {flushed}) promoted++;
      end
      $display("[test] round %0d: %0d prefetch reads of the fabric", round,
               env.fabric.prefetch_reads - reads_before);
    end
    $display("[test] %0d fetches of lines only memory held were served by the stream", promoted);
    if (env.fabric.prefetch_reads == 0) fail("no prefetch read the fabric");
    if (promoted == 0) fail("no fetch of a line that only memory held was served by the stream");
  endtask

  // Reset with the streams of all four cores active, then requests in the first allowed cycle
  task stream_reset();
    pb_line_addr_t loops[NUM_CORES][$];
    int mark[NUM_CORES];
    logic [31:0] value;
    bit slverr;
    longint allocated;
    boot();
    bring_up_streaming(0);
    cfg.miss_think_max = 3;
    foreach (env.cores[core]) begin
      conflict_lines(20, code_base + core * 16, loops[core]);
      env.cores[core].start_trace(loops[core], loops[core].size() * 40);
    end
    run_for(6000);
    foreach (env.cores[core]) begin
      read_count(core, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC, allocated);
      if (allocated == 0) fail($sformatf("core %0d allocated no stream before the reset", core));
    end

    // Requests queued during the reset go out right after the first credits
    @(posedge env.core_vif.i_clk);
    env.core_vif.i_rst_n <= 1'b0;
    @(posedge env.core_vif.i_clk);
    foreach (env.cores[core]) begin
      streamed_base[core] = env.cores[core].streamed_responses;
      mark[core] = env.cores[core].latencies.size();
      env.cores[core].push_op(OP_FETCH, pb_top_addr(code_base, core * 16));
      env.cores[core].push_op(OP_LOAD, pb_top_addr(data_base, core));
    end
    repeat (2) @(posedge env.core_vif.i_clk);
    env.core_vif.i_rst_n <= 1'b1;

    // Read CTRL in the first cycle after the edge that samples the pin high
    @(posedge env.core_vif.i_clk);
    apb.access(1'b0, pb_regs_map_pkg::REG_CTRL, '0, value, slverr, 1'b1);
    if (slverr || value != 0) fail($sformatf("CTRL read in the first cycle after reset gave %08h", value));
    apb.wait_init();
    env.wait_credits();
    $display("[test] cycle %0d: reset with streams active, block initialized again", env.cycle);

    // The loops go on with streaming off, and nothing may be streamed
    foreach (env.cores[core]) env.cores[core].start_trace(loops[core], loops[core].size() * 3);
    run_for(4000);
    env.wait_quiet(100000);
    foreach (env.cores[core]) begin
      if (env.cores[core].first_fetch_sent != env.cores[core].first_fetch_credit + 1)
        fail($sformatf("core %0d first fetch in cycle %0d, first credit in %0d", core,
                       env.cores[core].first_fetch_sent, env.cores[core].first_fetch_credit));
      if (streamed_since(core, mark[core]) != 0)
        fail($sformatf("core %0d got %0d streamed answers before streaming was brought up again", core,
                       streamed_since(core, mark[core])));
      read_count(core, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC, allocated);
      if (allocated != 0) fail($sformatf("core %0d allocated %0d streams with streaming off", core, allocated));
    end

    // Streaming comes back once software brings it up again
    bring_up_streaming(0);
    foreach (env.cores[core]) begin
      mark[core] = env.cores[core].latencies.size();
      env.cores[core].start_trace(loops[core], loops[core].size() * 10);
    end
    run_for(8000);
    env.wait_quiet(100000);
    foreach (env.cores[core]) begin
      read_count(core, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC, allocated);
      $display("[test] core %0d: %0d streams allocated and %0d fetches streamed after the bring-up", core,
               allocated, streamed_since(core, mark[core]));
      if (allocated == 0) fail($sformatf("core %0d allocated no stream after the reset", core));
      if (streamed_since(core, mark[core]) == 0)
        fail($sformatf("core %0d got no streamed answer after the reset", core));
    end
  endtask
