  // Design review tests of the top-level testbench, part of pb_top_tests

  // Fabric read latency that holds every MSHR of a bank live
  localparam int MSHR_HOLD_LATENCY = 3000;
  localparam int MSHR_BANK = 3;
  // Cycles of the request path from a decision to the fabric pins, and of the report of a CompAck
  // back to the MSHRs, allowed together around the window seen at the pins
  localparam int MSHR_PATH_SLACK = 24;
  localparam int REVIEW_SETTLE = 400;
  localparam int REVIEW_LOOP_LINES = 32;
  // Cycles a core leaves between misses so that its stream runs ahead of it
  localparam int REVIEW_THINK = 40;
  // Cycles allowed on top of one line every two cycles over a burst of SVB hits
  localparam int BURST_SLACK = 2;
  localparam int CLAIM_ROUNDS = 24;
  localparam int INDEX_REPORTS = 24;
  localparam int INDEX_BANK = 6;
  // Reports on an idle block come slower than one queue issues, once every five cycles
  localparam int INDEX_IDLE_GAP = 8;

  typedef longint review_counts_t[pb_regs_map_pkg::CORE_COUNT_EVENTS];

  realtime review_period;

  // Tests of this group
  function bit review_test(string test_name);
    return test_name inside {"tc_claimed_entry_accounting", "tc_log_read_behind_writer",
                             "tc_log_grow_masked_core", "tc_stream_allowance", "tc_svb_full_rate",
                             "tc_late_prefetch_claim", "tc_stream_replacement_generation",
                             "tc_index_drop", "tc_mshr_full_exact"};
  endfunction

  // Dispatch within the group
  task run_review_test();
    case (name)
      "tc_claimed_entry_accounting": claimed_entry_accounting();
      "tc_log_read_behind_writer": log_read_behind_writer();
      "tc_log_grow_masked_core": log_grow_masked_core();
      "tc_stream_allowance": stream_allowance();
      "tc_svb_full_rate": svb_full_rate();
      "tc_late_prefetch_claim": late_prefetch_claim();
      "tc_stream_replacement_generation": stream_replacement_generation();
      "tc_index_drop": index_drop();
      "tc_mshr_full_exact": mshr_full_exact();
      default: fail($sformatf("no review test named %s", name));
    endcase
  endtask

  // Every event counter of one core
  task review_read_core(int core, output review_counts_t counts);
    for (int e = 0; e < pb_regs_map_pkg::CORE_COUNT_EVENTS; e++) read_count(core, e, counts[e]);
  endtask

  function longint review_delta(review_counts_t start_counts, review_counts_t end_counts, int event_index);
    return end_counts[event_index] - start_counts[event_index];
  endfunction

  // Endings of every kind between two reads
  function longint review_endings(review_counts_t start_counts, review_counts_t end_counts);
    return review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED)
        + review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED)
        + review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED)
        + review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED);
  endfunction

  // Wait until nothing is outstanding and the streams have settled
  task review_settle();
    env.wait_quiet(200000);
    env.wait_cycles(REVIEW_SETTLE);
  endtask

  // One pass over a loop must be streamed after its head, so that every hit bit of its log is set
  task review_train(int core, pb_line_addr_t lines[$], int passes);
    pb_line_addr_t tail[$];
    int mark;
    run_passes(core, lines, passes - 1);
    mark = env.cores[core].latencies.size();
    run_passes(core, lines, 1);
    for (int i = 1; i < lines.size(); i++) tail.push_back(lines[i]);
    expect_streamed(core, tail, 1, "training pass");
    $display("[test] cycle %0d: core %0d trained on %0d lines, %0d fetches of the last pass streamed",
             env.cycle, core, lines.size(), streamed_since(core, mark));
  endtask

  // Logging and streaming for one core only, the others only fetch and load
  task review_one_streaming_core(int core, bit mem_fill);
    bit log_on[NUM_CORES];
    bit stream_on[NUM_CORES];
    foreach (log_on[c]) begin
      log_on[c] = c == core;
      stream_on[c] = c == core;
    end
    program_ctrl(log_on, stream_on, mem_fill);
  endtask

  // Keep the bank of a line busy with loads from the other cores, so that its low queue heads wait
  task review_busy_bank(pb_line_addr_t line, int except_core, int operations);
    pb_line_addr_t pool[$];
    int bank;
    bank = int'(pb_addr_bank(line));
    for (int i = 0; i < 48; i++) pool.push_back(pb_top_line_at(200 + i / 8, 300 + i % 8, bank));
    foreach (env.cores[core]) begin
      if (core == except_core) continue;
      env.cores[core].store_pct = 0;
      env.cores[core].cbo_pct = 0;
      env.cores[core].evict_pct = 0;
      env.cores[core].start_data(pool, operations, 900);
    end
  endtask

  // Clock period in the time unit of this package
  task review_measure_clock();
    realtime first;
    @(posedge env.core_vif.i_clk);
    first = $realtime;
    @(posedge env.core_vif.i_clk);
    review_period = $realtime - first;
  endtask

  // DR-10: endings by invalidation and by drop give back their places in the allowance
  task stream_allowance();
    pb_line_addr_t lines[$];
    pb_line_addr_t ahead[$];
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint invalidated;
    longint dropped;
    longint issued;
    boot();
    bring_up_streaming(0);
    conflict_lines(REVIEW_LOOP_LINES, code_base, lines);
    cfg.miss_think_min = REVIEW_THINK;
    cfg.miss_think_max = REVIEW_THINK;
    review_train(0, lines, 3);

    // Four blocks wait valid in the SVB, then another core writes all four
    env.cores[0].start_trace(lines, 12);
    review_settle();
    review_read_core(0, start_counts);
    for (int i = 12; i < 16; i++) env.cores[1].push_op(OP_STORE, lines[i]);
    review_settle();
    review_read_core(0, end_counts);
    invalidated = review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED);
    issued = review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED);
    $display("[test] cycle %0d: stores to four blocks ahead: %0d invalidated, %0d prefetches issued after them",
             env.cycle, invalidated, issued);
    if (invalidated != longint'(BLOCKS_AHEAD))
      fail($sformatf("%0d blocks invalidated by stores to the %0d blocks ahead", invalidated, BLOCKS_AHEAD));
    if (issued != invalidated)
      fail($sformatf("the stream issued %0d prefetches after %0d of its blocks were invalidated", issued,
                     invalidated));
    ahead = lines[16:19];
    env.cores[0].start_trace(ahead, ahead.size());
    env.wait_quiet(100000);
    expect_streamed(0, ahead, 1, "block issued after the invalidations");

    // Take the written lines back from core 1 and restore the hit bits of the log
    for (int i = 12; i < 16; i++) env.cores[1].push_op(OP_EVICT, lines[i]);
    env.wait_quiet(100000);
    review_train(0, lines, 3);

    // Six lines leave the cluster, so that the stream's prefetches of them are dropped
    for (int i = 12; i < 18; i++) env.cores[1].push_op(OP_CBO_FLUSH, lines[i]);
    env.wait_quiet(100000);
    review_read_core(0, start_counts);
    env.cores[0].start_trace(lines, 12);
    review_settle();
    review_read_core(0, end_counts);
    dropped = review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED);
    $display("[test] cycle %0d: %0d prefetches of lines out of the cluster dropped", env.cycle, dropped);
    if (dropped < 6) fail($sformatf("%0d prefetches dropped for six lines out of the cluster", dropped));

    // The blocks after the dropped ones wait valid in the SVB
    ahead = lines[18:21];
    review_read_core(0, start_counts);
    foreach (ahead[i]) env.cores[0].push_op(OP_FETCH, ahead[i]);
    env.wait_quiet(100000);
    review_read_core(0, end_counts);
    $display("[test] cycle %0d: %0d of the %0d blocks after the dropped ones streamed", env.cycle,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT), ahead.size());
    expect_streamed(0, ahead, 1, "block issued after the drops");
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT) != longint'(ahead.size()))
      fail($sformatf("%0d SVB hits for the %0d blocks after the drops",
                     review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT), ahead.size()));
    finish_streaming();
  endtask

  // Lines 8 to 11 of each loop wait valid in the SVB, one stream each
  task svb_fill_streams(pb_line_addr_t loops[NUM_CORES][$]);
    foreach (loops[k]) begin
      env.cores[0].start_trace(loops[k], 8);
      review_settle();
    end
  endtask

  // Fetches of SVB blocks sent back to back leave at one line every two cycles
  task svb_burst(pb_line_addr_t burst[$], string what);
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint first_sent;
    longint beats[$];
    int mark;
    int late;
    int hits;
    review_read_core(0, start_counts);
    mark = env.cores[0].latencies.size();
    foreach (burst[i]) env.cores[0].push_op(OP_FETCH, burst[i]);
    env.wait_quiet(100000);
    review_read_core(0, end_counts);
    expect_streamed(0, burst, 1, what);
    if (env.cores[0].latencies.size() <= mark) begin
      fail($sformatf("%s: no fetch was answered", what));
      return;
    end
    first_sent = env.cores[0].latencies[mark].t0;
    for (int i = mark; i < env.cores[0].latencies.size(); i++) begin
      pb_top_core::latency_t record;
      record = env.cores[0].latencies[i];
      if (record.t0 < first_sent) first_sent = record.t0;
      beats.push_back(record.t0 + longint'(record.latency));
    end
    beats.sort();
    late = 0;
    foreach (beats[k]) begin
      if (beats[k] > first_sent + longint'(SVB_HIT_TARGET) + longint'(2 * k) + longint'(BURST_SLACK)) late++;
    end
    hits = int'(review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT));
    $display("[test] cycle %0d: %s: %0d fetches, first beat 0 after %0d cycles, last after %0d, %0d SVB hits, %0d prefetches issued meanwhile",
             env.cycle, what, burst.size(), beats[0] - first_sent, beats[$] - first_sent, hits,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED));
    $display("FIGURE svb_burst_cycles_per_line %0.2f target 2.00",
             real'(beats[$] - beats[0]) / real'(beats.size() - 1));
    if (beats.size() != burst.size())
      fail($sformatf("%s: %0d answers for %0d fetches", what, beats.size(), burst.size()));
    if (hits != burst.size()) fail($sformatf("%s: %0d SVB hits for %0d fetches", what, hits, burst.size()));
    if (late != 0)
      fail($sformatf("%s: %0d of %0d answers later than one line every two cycles after %0d cycles",
                     what, late, burst.size(), SVB_HIT_TARGET));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED) == 0)
      fail($sformatf("%s: no prefetch was issued while the blocks were served", what));
  endtask

  // DR-11: SVB hits at the full rate of the fetch pins while the streams fill new blocks
  task svb_full_rate();
    pb_line_addr_t loops[NUM_CORES][$];
    pb_line_addr_t burst[$];
    boot();
    bring_up_streaming(0);
    cfg.miss_think_min = REVIEW_THINK;
    cfg.miss_think_max = REVIEW_THINK;
    foreach (loops[k]) begin
      conflict_lines(24, code_base + k * 16, loops[k]);
      review_train(0, loops[k], 3);
    end

    // Sixteen blocks in four streams, fetched in one burst
    svb_fill_streams(loops);
    burst.delete();
    for (int i = 8; i < 12; i++) foreach (loops[k]) burst.push_back(loops[k][i]);
    svb_burst(burst, "first burst");

    // The streams refilled behind the burst, so the next four lines of each loop wait valid
    review_settle();
    burst.delete();
    for (int i = 12; i < 16; i++) foreach (loops[k]) burst.push_back(loops[k][i]);
    svb_burst(burst, "second burst");
    finish_streaming();
  endtask

  // Take the head lines out of the SVB and some lines out of the cluster, with streams held
  task review_flush_ahead(pb_line_addr_t lines[$], int first, int last, ref pb_line_addr_t flushed[$],
                          output longint flushed_at);
    bit on[NUM_CORES];
    bit off[NUM_CORES];
    foreach (on[core]) begin
      on[core]  = core == 0;
      off[core] = 0;
    end
    program_ctrl(on, off, 1);
    for (int i = 0; i < 2; i++) begin
      env.cores[1].push_op(OP_STORE, lines[i]);
      env.cores[1].push_op(OP_EVICT, lines[i]);
    end
    flushed.delete();
    for (int i = first; i <= last; i++) begin
      flushed.push_back(lines[i]);
      env.cores[1].push_op(OP_CBO_FLUSH, lines[i]);
    end
    env.wait_quiet(100000);
    flushed_at = env.cycle;
    program_ctrl(on, on, 1);
  endtask

  // Requests at the fabric pins, with their prefetch flag
  typedef struct {
    pb_line_addr_t addr;
    pb_fab_req_op_e op;
    bit prefetch;
    longint at;
  } review_request_t;

  review_request_t review_requests[$];

  task review_watch_requests();
    fork
      begin
        review_request_t request;
        forever begin
          @(negedge env.fab_vif.i_clk);
          if (env.fab_vif.o_fab_req_valid && env.fab_vif.i_fab_req_ready) begin
            request.addr = env.fab_vif.o_fab_req.addr;
            request.op = env.fab_vif.o_fab_req.op;
            request.prefetch = env.fab_vif.o_fab_req.prefetch;
            request.at = env.cycle + 1;
            review_requests.push_back(request);
          end
        end
      end
    join_none
  endtask

  // Print what the pins saw of one line since some cycle
  function void review_show_line(pb_line_addr_t addr, longint since);
    foreach (review_requests[i]) begin
      if (review_requests[i].addr != addr || review_requests[i].at < since) continue;
      $display("[test] line %0h: %s%s at the fabric pins in cycle %0d", addr, review_requests[i].op.name(),
               review_requests[i].prefetch ? " with prefetch" : "", review_requests[i].at);
    end
    foreach (env.cores[core]) begin
      foreach (env.cores[core].latencies[i]) begin
        pb_top_core::latency_t record;
        record = env.cores[core].latencies[i];
        if (record.addr != addr || record.t0 < since) continue;
        $display("[test] line %0h: core %0d fetch sent in cycle %0d, first beat after %0d cycles%s", addr, core,
                 record.t0, record.latency, record.streamed ? ", streamed" : "");
      end
    end
  endfunction

  // DR-12: fetches meet prefetches still queued behind a busy bank, claim them and are streamed
  task late_prefetch_claim();
    pb_line_addr_t lines[$];
    pb_line_addr_t flushed[$];
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint claims;
    longint claimed_streamed;
    int doubled;
    boot();
    review_watch_requests();
    bring_up_streaming(1);
    review_one_streaming_core(0, 1);
    conflict_lines(24, code_base, lines);
    cfg.miss_think_max = 2;
    run_passes(0, lines, 2);
    cfg.read_latency_min = 100;
    cfg.read_latency_max = 140;
    cfg.miss_think_min = 0;
    cfg.miss_think_max = 4;
    claims = 0;
    claimed_streamed = 0;
    doubled = 0;
    for (int round = 0; round < 6; round++) begin
      longint start;
      int first;
      review_flush_ahead(lines, 2, 9, flushed, start);
      review_read_core(0, start_counts);
      first = env.cores[0].latencies.size();
      review_busy_bank(lines[0], 0, 400);
      run_passes(0, lines, 1);
      review_settle();
      review_read_core(0, end_counts);

      // One fabric read serves the prefetch and the fetch that claimed it
      foreach (flushed[i]) begin
        int reads;
        reads = 0;
        foreach (env.fabric.read_times[flushed[i]][j]) reads += env.fabric.read_times[flushed[i]][j] >= start;
        if (reads != 1) begin
          doubled++;
          review_show_line(flushed[i], start);
        end
      end
      claims += review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT);
      claimed_streamed += longint'(streamed_since(0, first))
          - review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT);
      $display("[test] round %0d: %0d claims, %0d SVB hits, %0d streamed answers, %0d prefetches dropped",
               round, review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT),
               streamed_since(0, first),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED));
      if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED)
          != longint'(streamed_since(0, first)))
        fail($sformatf("round %0d counted %0d blocks consumed for %0d streamed answers", round,
                       review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED),
                       streamed_since(0, first)));
    end
    $display("[test] %0d fetches claimed a pending block, %0d of them were answered streamed, %0d lines read twice",
             claims, claimed_streamed, doubled);
    if (claims == 0) fail("no fetch claimed a pending SVB block");
    if (claimed_streamed <= 0) fail("no claimed block was answered from the SVB");
    if (claimed_streamed > claims)
      fail($sformatf("%0d streamed answers beyond the SVB hits for %0d claims", claimed_streamed, claims));
    if (doubled != 0) fail($sformatf("%0d lines were read from the fabric more than once in a pass", doubled));
    finish_streaming();
  endtask

  // DR-4: claimed blocks that end by data, by invalidation and by drop are each counted once
  task claimed_entry_accounting();
    pb_line_addr_t lines[$];
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint claims;
    longint claims_consumed;
    longint ended_otherwise;
    boot();
    bring_up_streaming(0);
    review_one_streaming_core(0, 0);
    conflict_lines(24, code_base, lines);
    cfg.miss_think_max = 2;
    review_train(0, lines, 3);
    cfg.miss_think_min = 0;
    cfg.miss_think_max = 3;
    claims = 0;
    claims_consumed = 0;
    ended_otherwise = 0;
    for (int round = 0; round < CLAIM_ROUNDS; round++) begin
      pb_line_addr_t target;
      int first;
      int streamed;
      target = lines[4+round%8];
      review_read_core(0, start_counts);
      first = env.cores[0].latencies.size();

      // Odd rounds: another core owns a line ahead, so that its prefetch is dropped, also after a
      // fetch has claimed it. Even rounds: a write of a line just ahead, at another offset each time
      if (round % 2 != 0) begin
        env.cores[2].push_op(OP_STORE, target);
        env.wait_quiet(100000);
      end
      review_busy_bank(lines[0], 0, 300);
      env.cores[0].start_trace(lines, lines.size());
      if (round % 2 == 0) begin
        env.wait_cycles(20 + (round % 8) * 9);
        if (round % 4 == 0) env.fabric.ask_ext(target, 1);
        else env.cores[3].push_op(OP_STORE, target);
      end
      review_settle();
      env.cores[2].push_op(OP_EVICT, target);
      env.cores[3].push_op(OP_EVICT, target);
      env.wait_quiet(100000);
      review_read_core(0, end_counts);
      streamed = streamed_since(0, first);
      claims += review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT);
      claims_consumed += longint'(streamed)
          - review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT);
      $display("[test] round %0d: %0d issued, %0d consumed, %0d invalidated, %0d dropped, %0d claims, %0d SVB hits, %0d streamed answers",
               round, review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT), streamed);

      // Only the streamed answers count as consumed. Blocks left from earlier rounds can end in
      // this one, so the endings are balanced against the issues at the end of the test
      if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED) != longint'(streamed))
        fail($sformatf("round %0d counted %0d blocks consumed for %0d streamed answers", round,
                       review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED),
                       streamed));
      if (longint'(streamed) > review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT)
          + review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT))
        fail($sformatf("round %0d had %0d streamed answers for %0d SVB hits and %0d claims", round, streamed,
                       review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT),
                       review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT)));
    end
    ended_otherwise = claims - claims_consumed;
    $display("[test] %0d claims, %0d answered from the SVB, %0d ended by invalidation or drop", claims,
             claims_consumed, ended_otherwise);
    if (claims_consumed <= 0) fail("no claimed block was answered from the SVB");
    if (ended_otherwise <= 0) fail("no claimed block ended by invalidation or drop");
    finish_streaming();
  endtask

  // SR-4: endings of a replaced stream's blocks leave the new occupant's count alone
  task stream_replacement_generation();
    pb_line_addr_t loops[STREAMS+2][$];
    pb_line_addr_t old_blocks[$];
    pb_line_addr_t consumed_blocks[$];
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint allocated;
    boot();
    bring_up_streaming(0);
    cfg.miss_think_min = REVIEW_THINK;
    cfg.miss_think_max = REVIEW_THINK;
    foreach (loops[k]) begin
      conflict_lines(24, code_base + k * 16, loops[k]);
      review_train(0, loops[k], 3);
    end

    // A pass of loop 0 logs it whole, then its stream leaves four blocks valid in the SVB
    run_passes(0, loops[0], 1);
    env.cores[0].start_trace(loops[0], 8);
    review_settle();
    old_blocks = loops[0][8:11];

    // Four new streams from the heads of the other loops replace every stream of the core. A head
    // that an older stream left in the SVB is fetched twice, so that the second fetch misses
    review_read_core(0, start_counts);
    for (int k = 1; k <= STREAMS; k++) begin
      int mark;
      mark = env.cores[0].latencies.size();
      env.cores[0].push_op(OP_FETCH, loops[k][0]);
      env.wait_quiet(100000);
      if (env.cores[0].latencies.size() <= mark) begin
        fail($sformatf("the head of loop %0d was not answered", k));
        return;
      end
      if (env.cores[0].latencies[mark].streamed) env.cores[0].push_op(OP_FETCH, loops[k][0]);
      review_settle();
    end
    review_read_core(0, end_counts);
    allocated = review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC);
    $display("[test] cycle %0d: %0d streams allocated by the heads, %0d prefetches issued", env.cycle, allocated,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED));
    if (allocated != longint'(STREAMS)) fail($sformatf("%0d streams allocated by %0d heads", allocated, STREAMS));

    // The old blocks end, two by another core's writes and two by fetches
    review_read_core(0, start_counts);
    foreach (old_blocks[i]) begin
      if (i < 2) env.cores[1].push_op(OP_STORE, old_blocks[i]);
      else env.cores[0].push_op(OP_FETCH, old_blocks[i]);
    end
    review_settle();
    review_read_core(0, end_counts);
    $display("[test] cycle %0d: old blocks: %0d consumed, %0d invalidated, %0d prefetches issued after them",
             env.cycle, review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED),
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED),
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED));
    consumed_blocks = old_blocks[2:3];
    expect_streamed(0, consumed_blocks, 1, "old block");
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED) != 2
        || review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED) != 2)
      fail($sformatf("%0d endings for the %0d old blocks", review_endings(start_counts, end_counts),
                     old_blocks.size()));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED) != 0)
      fail($sformatf("%0d prefetches issued after the blocks of a replaced stream ended",
                     review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED)));

    // The new streams still serve their own loops
    for (int k = 1; k <= STREAMS; k++) begin
      int mark;
      pb_line_addr_t ahead[$];
      ahead = loops[k][1:4];
      mark = env.cores[0].latencies.size();
      foreach (ahead[i]) env.cores[0].push_op(OP_FETCH, ahead[i]);
      env.wait_quiet(100000);
      if (streamed_since(0, mark) == 0)
        fail($sformatf("the stream of loop %0d served none of its next four lines", k));
    end
    replace_paused_stream(loops);
    finish_streaming();
  endtask

  // TR-5: a paused stream is replaced before the streaming ones, and the block it paused on ends
  // without touching the new stream. A pass with streaming off logs loop 0 with its hit bits
  // clear, so the stream then started from its head pauses on its first block.
  task replace_paused_stream(pb_line_addr_t loops[STREAMS+2][$]);
    bit log_on[NUM_CORES];
    bit stream_on[NUM_CORES];
    bit stream_off[NUM_CORES];
    review_counts_t start_counts;
    review_counts_t end_counts;
    pb_line_addr_t paused_block[$];
    pb_line_addr_t ahead[$];
    foreach (log_on[core]) begin
      log_on[core] = 1;
      stream_on[core] = 1;
      stream_off[core] = core != 0;
    end
    program_ctrl(log_on, stream_off, 0);
    run_passes(0, loops[0], 1);
    program_ctrl(log_on, stream_on, 0);
    env.cores[0].push_op(OP_FETCH, loops[0][0]);
    review_settle();
    paused_block.push_back(loops[0][1]);

    // A new stream from the head of loop 5 takes the paused stream's place
    review_read_core(0, start_counts);
    env.cores[0].push_op(OP_FETCH, loops[STREAMS+1][0]);
    review_settle();
    review_read_core(0, end_counts);
    $display("[test] cycle %0d: paused stream: %0d streams allocated by the head of loop %0d, %0d prefetches issued",
             env.cycle, review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC), STREAMS + 1,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC) != 1)
      fail($sformatf("%0d streams allocated by one head", review_delta(start_counts, end_counts,
                     pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC)));

    // The block the paused stream owned is consumed, and nothing is issued for it
    review_read_core(0, start_counts);
    env.cores[0].push_op(OP_FETCH, paused_block[0]);
    review_settle();
    review_read_core(0, end_counts);
    expect_streamed(0, paused_block, 1, "block of the paused stream");
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED) != 0)
      fail($sformatf("%0d prefetches issued after the block of a replaced paused stream ended",
                     review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED)));

    // The new stream goes on past the blocks it issued, and so does each streaming stream
    for (int turn = 0; turn <= STREAMS; turn++) begin
      int k;
      int first;
      int last;
      k = turn == 0 ? STREAMS + 1 : turn;
      first = k == STREAMS + 1 ? 1 : 5;
      last = first + 2 * BLOCKS_AHEAD - 1;
      ahead.delete();
      for (int i = first; i <= last; i++) begin
        env.cores[0].push_op(OP_FETCH, loops[k][i]);
        env.wait_quiet(100000);
        env.wait_cycles(REVIEW_THINK);
        if (i > last - BLOCKS_AHEAD) ahead.push_back(loops[k][i]);
      end
      $display("[test] cycle %0d: loop %0d lines %0d to %0d fetched, %0d of them streamed", env.cycle, k, first, last,
               streamed_since(0, env.cores[0].latencies.size() - 2 * BLOCKS_AHEAD));
      expect_streamed(0, ahead, 1, $sformatf("line of loop %0d after a paused stream was replaced", k));
    end
  endtask

  // DR-5: a stream that follows another core's share catches up with that core's writer
  task log_read_behind_writer();
    pb_line_addr_t old_lines[$];
    pb_line_addr_t new_lines[$];
    bit log_on[NUM_CORES];
    bit stream_on[NUM_CORES];
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint invalidated_before;
    longint invalidated_after;
    longint ranged;
    longint ordered;
    int base;
    boot();
    bring_up_streaming(0);

    // Core 1 logs into a four-line share, core 0 streams from the pointers but does not log
    base = env.ref_model.streams.share_base[1];
    program_share(1, base, 4);
    foreach (log_on[core]) begin
      log_on[core] = core == 1;
      stream_on[core] = core == 0;
    end
    program_ctrl(log_on, stream_on, 0);
    log_check_fit();
    cfg.miss_think_min = 10;
    cfg.miss_think_max = 10;

    // The first lap holds the old lines only
    conflict_lines(24, code_base + 5, old_lines);
    conflict_lines(24, code_base + 9, new_lines);
    run_passes(1, old_lines, 2);
    $display("[test] cycle %0d: core 1 filled its share with %0d entries of the old lines", env.cycle,
             env.ref_model.streams.current_epoch(1).addr.size());

    // Core 0 runs a few entries behind core 1 over the new lines, which overwrite the share
    review_read_core(0, start_counts);
    for (int round = 0; round < 6; round++) begin
      env.cores[1].start_trace(new_lines, new_lines.size());
      env.wait_cycles(60 + 25 * round);
      env.cores[0].start_trace(new_lines, new_lines.size());
      env.wait_quiet(100000);
    end
    review_settle();
    review_read_core(0, end_counts);
    ranged = review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE);
    ordered = review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_END_ORDER);
    $display("[test] cycle %0d: core 0 allocated %0d streams, %0d ended at an unreadable line, %0d at a line of another lap, %0d prefetches",
             env.cycle, review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC), ranged,
             ordered, review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC) == 0)
      fail("core 0 allocated no stream on the pointers of core 1");
    if (ranged == 0) fail("no stream of core 0 reached a line that core 1 had not yet written");

    // No old line may have been prefetched for core 0: a write of each must not snoop its SVB
    read_count(0, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED, invalidated_before);
    foreach (old_lines[i]) begin
      if (env.ref_model.streams.invalidations[0].exists(old_lines[i]))
        fail($sformatf("core 0 got an InvalidateI for old line %0h, which it never fetched", old_lines[i]));
    end
    foreach (old_lines[i]) env.cores[2].push_op(OP_STORE, old_lines[i]);
    env.wait_quiet(100000);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED, invalidated_after);
    foreach (old_lines[i]) begin
      if (env.ref_model.streams.invalidations[0].exists(old_lines[i]))
        fail($sformatf("old line %0h of the overwritten lap reached the SVB of core 0", old_lines[i]));
    end
    if (invalidated_after != invalidated_before)
      fail($sformatf("%0d blocks of core 0 invalidated by writes of lines it never fetched",
                     invalidated_after - invalidated_before));
    finish_streaming();
  endtask

  // DR-8: a core masked to the way being added keeps its data while the way becomes a log way
  task log_grow_masked_core();
    pb_line_addr_t pool[$];
    logic [31:0] status;
    int first_set;
    int lines_per_way;
    boot();
    log_bring_up(1);
    lines_per_way = LOG_LINES_PER_WAY;
    first_set = 100;

    // Core 3 may allocate only in way 14, the next log way
    apb.write(pb_regs_map_pkg::REG_WAY_MASK + APB_ADDR_W'(3 * pb_regs_map_pkg::WAY_MASK_STRIDE),
              32'(1 << (NUM_WAYS - 2)));
    for (int tag = 0; tag < 3; tag++) begin
      for (int set = first_set; set < first_set + 8; set++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) pool.push_back(pb_top_line_at(80 + tag, set, bank));
      end
    end
    cfg.miss_think_max = 4;
    log_start_traffic(200, 0, 0);
    env.cores[3].store_pct = 60;
    env.cores[3].cbo_pct = 0;
    env.cores[3].start_data(pool, 6000, 600);
    run_for(4000);

    // The grow runs while core 3 stores into the sets of the log lines that core 0 will write
    log_grow_watched();
    log_check_fit();
    program_share(0, lines_per_way + first_set * NUM_BANKS, 8 * NUM_BANKS);
    log_check_fit();
    run_for(20000);

    // Every line of the pool reads its newest value, then memory holds it
    drain();
    foreach (pool[i]) env.cores[i%3].push_op(OP_LOAD, pool[i]);
    env.wait_quiet(200000);
    flush_sweep(pool);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, status);
    status[pb_regs_map_pkg::ERR_IRQ_STATUS_WAY_MASK_LSB] = 1'b0;
    $display("[test] cycle %0d: ERR_IRQ_STATUS %08h besides WAY_MASK", env.cycle, status);
    if (status != 0) fail($sformatf("errors reported besides WAY_MASK, ERR_IRQ_STATUS %08h", status));
    check_block_endings();
    judge_predictions();
  endtask

  // Retire reports of core 0 sent one a cycle for some lines
  task index_report(pb_line_addr_t lines[$], bit hit, int gap);
    longint ready;
    ready = env.cycle + 2;
    foreach (lines[i]) begin
      pb_top_core::retire_job_t job;
      job.addr  = lines[i];
      job.hit   = hit;
      job.ready = ready;
      env.cores[0].retire_q.push_back(job);
      ready += longint'(gap);
    end
  endtask

  // Index updates of every core and bank
  task index_counts(output longint issued, output longint core_dropped, output longint updated,
                    output longint bank_dropped, output longint logged);
    logic [31:0] value;
    issued = 0;
    core_dropped = 0;
    updated = 0;
    bank_dropped = 0;
    logged = 0;
    foreach (env.cores[core]) begin
      apb.read_core_count(core, pb_regs_map_pkg::CORE_COUNT_INDEX_ISSUED, value);
      issued += longint'(value);
      apb.read_core_count(core, pb_regs_map_pkg::CORE_COUNT_INDEX_DROP, value);
      core_dropped += longint'(value);
      apb.read_core_count(core, pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY, value);
      logged += longint'(value);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      apb.read_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_INDEX_UPDATE, value);
      updated += longint'(value);
      apb.read_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_INDEX_DROP, value);
      bank_dropped += longint'(value);
    end
  endtask

  // Every logged entry sent an update or dropped it, and every update sent to a line in the L2 was
  // written or dropped by a full queue. An update that misses the tag may go uncounted.
  function void index_balance(longint issued, longint core_dropped, longint updated, longint bank_dropped,
                              longint logged, bit tag_misses, string what);
    $display("[test] cycle %0d: %s: %0d entries logged, %0d updates sent, %0d dropped by the writers, %0d written, %0d dropped by the banks",
             env.cycle, what, logged, issued, core_dropped, updated, bank_dropped);
    if (issued + core_dropped != logged)
      fail($sformatf("%s: %0d updates sent and %0d dropped for %0d logged entries", what, issued, core_dropped,
                     logged));
    if (tag_misses ? updated + bank_dropped > issued : updated + bank_dropped != issued)
      fail($sformatf("%s: %0d updates written and %0d dropped by the banks for %0d sent", what, updated,
                     bank_dropped, issued));
  endfunction

  // Index updates: written on a tag hit, dropped on a miss and on full queues
  task index_drop();
    pb_line_addr_t present[$];
    pb_line_addr_t absent[$];
    pb_line_addr_t flood[$];
    pb_line_addr_t ahead[$];
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint issued[2];
    longint core_dropped[2];
    longint updated[2];
    longint bank_dropped[2];
    longint logged[2];
    bit log_on[NUM_CORES];
    bit stream_on[NUM_CORES];
    int mark;
    boot();
    bring_up_streaming(0);
    foreach (log_on[core]) begin
      log_on[core] = core == 0;
      stream_on[core] = core == 0;
    end
    program_ctrl(log_on, stream_on, 0);
    for (int i = 0; i < INDEX_REPORTS; i++) begin
      present.push_back(pb_top_line_at(90, 200 + i, INDEX_BANK));
      absent.push_back(pb_top_line_at(91, 200 + i, INDEX_BANK));
    end

    // Lines in the L2 through core 1, then reports for them from core 0 on an idle block
    foreach (present[i]) env.cores[1].push_op(OP_FETCH, present[i]);
    env.wait_quiet(100000);
    index_counts(issued[0], core_dropped[0], updated[0], bank_dropped[0], logged[0]);
    index_report(present, 1, INDEX_IDLE_GAP);
    review_settle();
    index_counts(issued[1], core_dropped[1], updated[1], bank_dropped[1], logged[1]);
    index_balance(issued[1] - issued[0], core_dropped[1] - core_dropped[0], updated[1] - updated[0],
                  bank_dropped[1] - bank_dropped[0], logged[1] - logged[0], 0, "lines in the L2");
    if (updated[1] - updated[0] != longint'(present.size()))
      fail($sformatf("%0d pointers written for %0d reports of lines in the L2", updated[1] - updated[0],
                     present.size()));

    // The pointer of the first line starts a stream over the lines reported after it. The reports'
    // hit bits set core 0's L1-I bits, which a write of core 1 clears, so that the banks prefetch
    // the lines after the first
    filter_clear_presence(present[1:$]);
    review_read_core(0, start_counts);
    env.cores[0].push_op(OP_FETCH, present[0]);
    review_settle();
    ahead = present[1:BLOCKS_AHEAD];
    mark = env.cores[0].latencies.size();
    foreach (ahead[i]) env.cores[0].push_op(OP_FETCH, ahead[i]);
    env.wait_quiet(100000);
    review_read_core(0, end_counts);
    $display("[test] cycle %0d: %0d streams allocated, %0d of the next %0d lines streamed", env.cycle,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC),
             streamed_since(0, mark), ahead.size());
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC) != 1)
      fail("the pointer written by a report did not start one stream");
    expect_streamed(0, ahead, 1, "line after a written pointer");

    // Reports for lines no bank holds are dropped at the tag, and no stream starts from them
    index_counts(issued[0], core_dropped[0], updated[0], bank_dropped[0], logged[0]);
    index_report(absent, 1, INDEX_IDLE_GAP);
    review_settle();
    index_counts(issued[1], core_dropped[1], updated[1], bank_dropped[1], logged[1]);
    index_balance(issued[1] - issued[0], core_dropped[1] - core_dropped[0], updated[1] - updated[0],
                  bank_dropped[1] - bank_dropped[0], logged[1] - logged[0], 1, "lines out of the L2");
    if (updated[1] != updated[0])
      fail($sformatf("%0d pointers written for lines out of the L2", updated[1] - updated[0]));
    if (bank_dropped[1] != bank_dropped[0])
      fail($sformatf("%0d of %0d updates that missed the tag counted as dropped",
                     bank_dropped[1] - bank_dropped[0], absent.size()));
    foreach (absent[i]) env.cores[1].push_op(OP_FETCH, absent[i]);
    env.wait_quiet(100000);
    review_read_core(0, start_counts);
    foreach (absent[i]) env.cores[0].push_op(OP_FETCH, absent[i]);
    env.wait_quiet(100000);
    review_read_core(0, end_counts);
    $display("[test] cycle %0d: %0d streams started by fetches of lines whose updates missed the tag", env.cycle,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC) != 0)
      fail($sformatf("%0d streams started from lines whose updates were dropped",
                     review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC)));

    // A report every cycle to one bank that three cores keep busy overflows the queues
    for (int i = 0; i < 8 * INDEX_REPORTS; i++) flood.push_back(present[i%present.size()]);
    index_counts(issued[0], core_dropped[0], updated[0], bank_dropped[0], logged[0]);
    env.ref_model.streams.set_lossy(0, 1);
    review_busy_bank(present[0], 0, 2000);
    env.wait_cycles(200);
    index_report(flood, 1, 1);
    review_settle();
    index_counts(issued[1], core_dropped[1], updated[1], bank_dropped[1], logged[1]);
    index_balance(issued[1] - issued[0], core_dropped[1] - core_dropped[0], updated[1] - updated[0],
                  bank_dropped[1] - bank_dropped[0], logged[1] - logged[0], 0, "reports every cycle");
    if (core_dropped[1] == core_dropped[0] && bank_dropped[1] == bank_dropped[0])
      fail("no index update was dropped by a full queue");

    // Streaming goes on from the pointers that were written
    mark = env.cores[0].latencies.size();
    cfg.miss_think_min = REVIEW_THINK;
    cfg.miss_think_max = REVIEW_THINK;
    conflict_lines(24, code_base + 1, ahead);
    run_passes(0, ahead, 3);
    $display("[test] cycle %0d: %0d fetches streamed over a new loop after the drops", env.cycle,
             streamed_since(0, mark));
    if (streamed_since(0, mark) == 0) fail("no fetch was streamed after the index updates were dropped");
    finish_streaming();
  endtask

  // Read one bank counter, with the time of the edge that starts the access
  task mshr_timed_read(int bank, output longint value, output realtime at);
    logic [31:0] raw;
    at = $realtime;
    apb.read_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_MSHR_FULL, raw);
    value = longint'(raw);
  endtask

  // Two reads of MSHR_FULL some cycles apart, and the cycles between their sampling edges
  task mshr_full_span(int cycles, output longint delta, output longint between);
    longint first;
    longint second;
    realtime first_at;
    realtime second_at;
    env.wait_cycles(1);
    mshr_timed_read(MSHR_BANK, first, first_at);
    env.wait_cycles(cycles);
    mshr_timed_read(MSHR_BANK, second, second_at);
    delta = second - first;
    between = longint'((second_at - first_at) / review_period);
  endtask

  // Wait until the fabric holds some reads of the block
  task mshr_wait_reads(int reads);
    for (int waited = 0; waited < 2000 && env.fabric.txns.size() < reads; waited++) env.wait_cycles(1);
    if (env.fabric.txns.size() < reads)
      fail($sformatf("%0d fabric reads open, %0d expected", env.fabric.txns.size(), reads));
  endtask

  // Cycle of the next CompAck transfer at the fabric pins
  task mshr_next_comp_ack(output longint at);
    at = -1;
    for (int waited = 0; waited < 4 * MSHR_HOLD_LATENCY; waited++) begin
      @(negedge env.fab_vif.i_clk);
      if (env.fab_vif.o_fab_rsp_valid && env.fab_vif.i_fab_rsp_ready
          && env.fab_vif.o_fab_rsp.kind == FRSP_COMP_ACK) begin
        at = env.cycle + 1;
        return;
      end
    end
    fail("no CompAck left the block");
  endtask

  // Demand misses to one bank, its MSHR_FULL counter against the cycles seen at the pins
  task mshr_full_exact();
    pb_line_addr_t lines[$];
    pb_line_addr_t waiting[$];
    longint delta;
    longint between;
    longint last_request;
    longint first_ack;
    longint total;
    longint ninth;
    realtime unused;
    boot();
    review_measure_clock();
    cfg.read_latency_min = MSHR_HOLD_LATENCY;
    cfg.read_latency_max = MSHR_HOLD_LATENCY;
    cfg.beat_gap_max = 0;
    for (int i = 0; i < MSHRS_PER_BANK; i++) lines.push_back(pb_top_line_at(1 + i, 40 + 5 * i, MSHR_BANK));
    mshr_timed_read(MSHR_BANK, total, unused);
    if (total != 0) fail($sformatf("MSHR_FULL of bank %0d reads %0d before any miss", MSHR_BANK, total));

    // Seven misses leave one MSHR free
    for (int i = 0; i < MSHRS_PER_BANK - 1; i++)
      env.cores[i%NUM_CORES].push_op(i % 2 == 0 ? OP_LOAD : OP_FETCH, lines[i]);
    mshr_wait_reads(MSHRS_PER_BANK - 1);
    mshr_full_span(200, delta, between);
    $display("[test] cycle %0d: %0d reads held, MSHR_FULL moved by %0d in %0d cycles", env.cycle,
             env.fabric.txns.size(), delta, between);
    if (delta != 0) fail($sformatf("MSHR_FULL counted %0d cycles with one MSHR free", delta));

    // The eighth miss fills the bank
    env.cores[3].push_op(OP_LOAD, lines[MSHRS_PER_BANK-1]);
    mshr_wait_reads(MSHRS_PER_BANK);
    if (!env.fabric.last_read.exists(lines[MSHRS_PER_BANK-1])) begin
      fail("the eighth miss did not read the fabric");
      return;
    end
    last_request = env.fabric.last_read[lines[MSHRS_PER_BANK-1]];
    mshr_full_span(400, delta, between);
    $display("[test] cycle %0d: %0d reads held, MSHR_FULL moved by %0d in %0d cycles", env.cycle,
             env.fabric.txns.size(), delta, between);
    if (delta != between)
      fail($sformatf("MSHR_FULL counted %0d of %0d cycles with every MSHR live", delta, between));

    // The first CompAck frees an MSHR and the count stops
    mshr_next_comp_ack(first_ack);
    env.wait_quiet(20000);
    mshr_full_span(200, delta, between);
    if (delta != 0) fail($sformatf("MSHR_FULL counted %0d cycles after the reads completed", delta));
    mshr_timed_read(MSHR_BANK, total, unused);
    $display("[test] cycle %0d: MSHR_FULL %0d, last request at the pins in cycle %0d, first CompAck in cycle %0d (%0d cycles)",
             env.cycle, total, last_request, first_ack, first_ack - last_request);
    if (total < first_ack - last_request || total > first_ack - last_request + longint'(MSHR_PATH_SLACK))
      fail($sformatf("MSHR_FULL %0d against %0d cycles from the last request to the first CompAck", total,
                     first_ack - last_request));

    // A ninth miss waits for a free MSHR
    for (int i = 0; i <= MSHRS_PER_BANK; i++) waiting.push_back(pb_top_line_at(20 + i, 40 + 5 * i, MSHR_BANK));
    foreach (waiting[i]) env.cores[i%NUM_CORES].push_op(i % 2 == 0 ? OP_FETCH : OP_LOAD, waiting[i]);
    mshr_wait_reads(MSHRS_PER_BANK);
    env.wait_cycles(300);
    if (env.fabric.txns.size() != MSHRS_PER_BANK)
      fail($sformatf("%0d reads of one bank open at once", env.fabric.txns.size()));
    mshr_next_comp_ack(first_ack);
    env.wait_quiet(20000);
    ninth = -1;
    foreach (waiting[i]) begin
      if (!env.fabric.last_read.exists(waiting[i])) fail($sformatf("line %0h was never read", waiting[i]));
      else if (env.fabric.last_read[waiting[i]] > ninth) ninth = env.fabric.last_read[waiting[i]];
    end
    $display("[test] cycle %0d: ninth read at the pins in cycle %0d, first CompAck in cycle %0d", env.cycle,
             ninth, first_ack);
    if (ninth <= first_ack) fail("the ninth miss read the fabric before an MSHR of its bank was free");

    // No other bank filled its MSHRs
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [31:0] value;
      if (bank == MSHR_BANK) continue;
      apb.read_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_MSHR_FULL, value);
      if (value != 0) fail($sformatf("MSHR_FULL of idle bank %0d reads %0d", bank, value));
    end
    check_no_errors();
  endtask
