  // L1-I presence, victim notices, prefetch skips and the stream start order, part of pb_top_tests

  // Lines of the skip tests, three apart so that the next-line fetches cover none of them
  localparam int SKIP_LINES = 24;
  localparam int SKIP_STEP = 3;
  localparam int SKIP_FILLERS = 16;
  localparam int PRESENCE_ROUNDS = 16;
  localparam int NOTICE_GAPS = 24;
  // Longest time a prefetch or log entry may wait in its low queue: 64 cycles before no new-stream
  // entry passes it, then every entry ahead of it ages and is served in the demand round robin
  localparam int LOW_WAIT_BOUND = AGING_LIMIT + LOW_QUEUE_DEPTH * (AGING_LIMIT + 16);
  localparam int STORM_BANK = NUM_BANKS > 4 ? 5 : 1;
  localparam int STORM_HEADS = 24;
  localparam int STORM_GAP = 16;

  // Tests of this group
  function bit presence_test(string test_name);
    return test_name inside {"tc_skip_claimed_entry", "tc_skip_claimed_entry_dropped",
                             "tc_skip_allowance", "tc_prefetch_skip", "tc_victim_notice_vs_fetch",
                             "tc_notice_drop_full", "tc_stream_start_storm"};
  endfunction

  // Dispatch within the group
  task run_presence_test();
    case (name)
      "tc_skip_claimed_entry": skip_claimed_entry(0);
      "tc_skip_claimed_entry_dropped": skip_claimed_entry(1);
      "tc_skip_allowance": skip_over_held(1);
      "tc_prefetch_skip": skip_over_held(0);
      "tc_victim_notice_vs_fetch": victim_notice_vs_fetch();
      "tc_notice_drop_full": notice_drop_full();
      "tc_stream_start_storm": stream_start_storm();
      default: fail($sformatf("no presence test named %s", name));
    endcase
  endtask

  // One bank counter summed over the banks
  task presence_bank_total(int event_index, output longint total);
    apb.read_bank_total(event_index, total);
  endtask

  // Keep one bank busy with loads of two cores, so that its low and notice queues wait
  task presence_busy_bank(int bank, int first_core, int operations);
    pb_line_addr_t pool[$];
    for (int i = 0; i < 48; i++) pool.push_back(pb_top_line_at(200 + i / 8, 300 + i % 8, bank));
    for (int core = first_core; core < first_core + 2; core++) begin
      env.cores[core].store_pct = 0;
      env.cores[core].cbo_pct = 0;
      env.cores[core].evict_pct = 0;
      env.cores[core].start_data(pool, operations, 900);
    end
  endtask

  // The core's L1-I gives up a line through a named victim: two more lines of its L1-I set are
  // fetched, and the second one's victim is the line
  task presence_release(int core, pb_line_addr_t addr, int turn);
    env.cores[core].push_op(OP_FETCH, addr + pb_line_addr_t'((2 * turn + 1) * pb_top_core::L1I_SETS));
    env.cores[core].push_op(OP_FETCH, addr + pb_line_addr_t'((2 * turn + 2) * pb_top_core::L1I_SETS));
    env.wait_quiet(100000);
    if (env.cores[core].l1i_holds(addr)) fail($sformatf("core %0d still holds line %0h after two conflicts", core, addr));
  endtask

  // TR-1: the L1-I gives up X in the fetch that starts a stream, the stream prefetches X while the
  // notice of X waits behind a busy bank, and the core fetches X soon after, claiming the entry.
  // With the notice withheld the bit stays set, as after a dropped notice.
  task skip_claimed_entry(bit withheld);
    pb_line_addr_t lines[$];
    pb_line_addr_t spare;
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint skips_before;
    longint skips_after;
    longint drops_before;
    longint drops_after;
    longint claims;
    int claimed_streamed;
    int answered;
    boot();
    bring_up_streaming(0);
    review_one_streaming_core(0, 0);
    conflict_lines(24, code_base, lines);
    spare = pb_top_addr(code_base, 40 * pb_top_core::L1I_SETS);
    cfg.miss_think_max = 2;
    review_train(0, lines, 3);
    claims = 0;
    claimed_streamed = 0;
    answered = 0;
    for (int round = 0; round < PRESENCE_ROUNDS; round++) begin
      pb_line_addr_t target;
      int first;
      target = lines[3+round%6];

      // The L1-I holds the target as its least recently used line, beside a spare line, and 16
      // fetches of other L1-I sets take the target out of the stream engine's filter
      env.cores[0].push_op(OP_FETCH, target);
      env.wait_quiet(100000);
      env.cores[0].push_op(OP_FETCH, spare);
      for (int i = 0; i < pb_top_core::RECENT_FETCHES; i++) env.cores[0].push_op(OP_FETCH, pb_top_addr(data_base, 600 + i));
      env.wait_quiet(100000);
      review_settle();
      if (withheld) env.cores[0].victim_unnamed[target] = 1;

      // The fetch of the loop head gives the target up and starts the stream
      review_read_core(0, start_counts);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_before);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_NOTICE_DROP, drops_before);
      first = env.cores[0].latencies.size();
      cfg.miss_think_min = 0;
      cfg.miss_think_max = round % 4;
      presence_busy_bank(int'(pb_addr_bank(lines[0])), 1, 300);
      env.cores[0].start_trace(lines, 12);
      review_settle();
      review_read_core(0, end_counts);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_after);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_NOTICE_DROP, drops_after);

      // Every fetch of the round, the target's included, is answered
      for (int i = first; i < env.cores[0].latencies.size(); i++) begin
        if (env.cores[0].latencies[i].addr == target) begin
          answered++;
          if (env.cores[0].latencies[i].streamed) claimed_streamed++;
        end
      end
      claims += review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT);
      $display("[test] round %0d: target %0h, %0d claims, %0d SVB hits, %0d dropped, %0d skips, %0d notices dropped, target %s",
               round, target, review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_HIT),
               review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED),
               skips_after - skips_before, drops_after - drops_before,
               !env.cores[0].last_streamed.exists(target) ? "never fetched"
               : env.cores[0].last_streamed[target] ? "streamed" : "not streamed");
      if (!env.cores[0].last_latency.exists(target) || env.cores[0].latencies.size() == first)
        fail($sformatf("round %0d: the fetch of line %0h was not answered", round, target));
      env.cores[0].victim_unnamed.delete();
    end
    $display("[test] %0d rounds: the target was answered %0d times, %0d of them streamed, %0d claims in all",
             PRESENCE_ROUNDS, answered, claimed_streamed, claims);
    if (answered < PRESENCE_ROUNDS)
      fail($sformatf("the target was answered %0d times in %0d rounds", answered, PRESENCE_ROUNDS));
    if (claims == 0) fail("no fetch claimed a pending SVB entry, so the case was not reached");
    finish_streaming();
  endtask

  // Lines of the skip tests and the fillers that push them out of the stream engine's filter
  function void skip_lines(ref pb_line_addr_t lines[$], ref pb_line_addr_t fillers[$]);
    lines.delete();
    fillers.delete();
    for (int i = 0; i < SKIP_LINES; i++) lines.push_back(pb_top_addr(code_base, 1024 + SKIP_STEP * i));
    // The fillers and their next lines sit in L1-I sets that no skip line uses
    for (int i = 0; i < SKIP_FILLERS; i++) fillers.push_back(pb_top_addr(data_base, 4096 + 256 + SKIP_STEP * i));
  endfunction

  // TR-4 (held = all but the last four) and the skip rule (every other line held): one pass logs
  // the lines, the L1-I keeps some and gives the others up, and a stream from the first line is
  // skipped on the lines held and prefetches the others
  task skip_over_held(bit allowance);
    pb_line_addr_t lines[$];
    pb_line_addr_t fillers[$];
    pb_line_addr_t released[$];
    bit held[$];
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint skips_before;
    longint skips_after;
    longint start;
    int skipped_held;
    int skipped_released;
    boot();
    bring_up_streaming(0);
    review_one_streaming_core(0, 0);
    skip_lines(lines, fillers);
    cfg.miss_think_min = 0;
    cfg.miss_think_max = 2;

    // One pass logs every line with its hit bit clear and leaves them all in the L1-I
    run_passes(0, lines, 1);
    foreach (lines[i]) begin
      if (!env.cores[0].l1i_holds(lines[i])) fail($sformatf("line %0h is not in the L1-I after its pass", lines[i]));
    end

    // Give up the head and the lines the stream must prefetch, then push them out of the filter
    foreach (lines[i]) begin
      bit keep;
      keep = i > 0 && (allowance ? i < SKIP_LINES - BLOCKS_AHEAD : i % 2 == 1);
      held.push_back(keep);
      if (keep) continue;
      presence_release(0, lines[i], 0);
      if (i > 0) released.push_back(lines[i]);
    end
    env.cores[0].start_trace(fillers, fillers.size());
    env.wait_quiet(100000);
    review_settle();

    // The head starts the stream, and the core then fetches the lines given up, in order
    review_read_core(0, start_counts);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_before);
    start = env.cycle;
    env.cores[0].push_op(OP_FETCH, lines[0]);
    env.wait_quiet(100000);
    env.wait_cycles(REVIEW_SETTLE);
    foreach (released[i]) begin
      env.cores[0].push_op(OP_FETCH, released[i]);
      env.wait_quiet(100000);
      env.wait_cycles(REVIEW_THINK * 2);
    end
    review_settle();
    review_read_core(0, end_counts);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_after);

    // Skips fall exactly on the lines held
    skipped_held = 0;
    skipped_released = 0;
    foreach (lines[i]) begin
      int count;
      if (i == 0) continue;
      count = bank_stats().skips_between(0, lines[i], start, env.cycle);
      if (held[i]) begin
        skipped_held += count > 0;
        if (count != 1) fail($sformatf("line %0h, held in the L1-I, was skipped %0d times", lines[i], count));
      end else begin
        skipped_released += count > 0;
        if (count != 0) fail($sformatf("line %0h, given up by the L1-I, was skipped %0d times", lines[i], count));
      end
    end
    $display("[test] cycle %0d: %0d skips counted by the banks, %0d held lines skipped, %0d given-up lines skipped, %0d prefetches issued, %0d consumed, %0d dropped",
             env.cycle, skips_after - skips_before, skipped_held, skipped_released,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED),
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED),
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED));
    expect_streamed(0, released, 1, "line given up by the L1-I");
    if (skips_after - skips_before < longint'(skipped_held))
      fail($sformatf("%0d skips counted for %0d held lines skipped at the lanes", skips_after - skips_before,
                     skipped_held));

    // Each skip returned its place, so the stream went on to the lines given up
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED) < longint'(released.size()))
      fail($sformatf("%0d blocks consumed for the %0d lines given up", review_delta(start_counts, end_counts,
                     pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED), released.size()));
    finish_streaming();
  endtask

  // A victim notice meets a fetch of its own line: the L1-I gives up X in the fetch of Y and fetches
  // X again some cycles later while the bank is busy. Another core then writes X, which must send
  // core 0 an InvalidateI, since its L1-I holds X.
  task victim_notice_vs_fetch();
    pb_line_addr_t lines[$];
    int invalidations;
    int rounds;
    boot();
    conflict_lines(8, code_base, lines);
    invalidations = 0;
    rounds = 0;
    for (int gap = 0; gap < NOTICE_GAPS; gap++) begin
      pb_line_addr_t x;
      pb_line_addr_t y;
      pb_line_addr_t w;
      int seen_before;
      x = lines[(gap * 3) % 8];
      y = lines[(gap * 3 + 1) % 8];
      w = lines[(gap * 3 + 2) % 8];

      // The L1-I holds X as its least recently used line
      env.cores[0].push_op(OP_FETCH, x);
      env.wait_quiet(100000);
      env.cores[0].push_op(OP_FETCH, w);
      env.wait_quiet(100000);

      // Y takes X's way, and X comes back gap cycles later while cores 2 and 3 load the bank
      if (gap % 2 == 1) presence_busy_bank(int'(pb_addr_bank(x)), 2, 200);
      env.cores[0].push_op(OP_FETCH, y);
      env.wait_cycles(gap);
      env.cores[0].push_op(OP_FETCH, x);
      env.wait_quiet(100000);
      if (!env.cores[0].l1i_holds(x)) begin
        fail($sformatf("gap %0d: the L1-I does not hold line %0h after fetching it", gap, x));
        continue;
      end

      // The write of another core must reach the copy
      seen_before = env.ref_model.streams.invalidations[0].exists(x) ? env.ref_model.streams.invalidations[0][x].size() : 0;
      env.cores[1].push_op(OP_STORE, x);
      env.wait_quiet(100000);
      env.cores[1].push_op(OP_EVICT, x);
      env.wait_quiet(100000);
      rounds++;
      if (env.ref_model.streams.invalidations[0].exists(x) && env.ref_model.streams.invalidations[0][x].size() > seen_before) begin
        invalidations++;
      end else begin
        fail($sformatf("gap %0d: core 1 wrote line %0h, which core 0's L1-I held, and core 0 got no InvalidateI", gap, x));
      end
      if (env.cores[0].l1i_holds(x)) fail($sformatf("gap %0d: core 0 still holds line %0h after the write", gap, x));
    end
    $display("[test] %0d rounds, %0d InvalidateI snoops reached the copies, %0d victims sent, %0d notices at the banks",
             rounds, invalidations, env.cores[0].victims_sent, bank_stats().fetch_victims_in[int'(pb_addr_bank(lines[0]))]);
    drain();
  endtask

  // Four cores serve bursts of SVB hits in one bank at once, each hit with a victim, so that the
  // notice-only transfers come faster than the tag pipeline takes them. Every line a core gave up
  // is then written by another core, which an InvalidateI must follow where the bit stayed set.
  task notice_drop_full();
    pb_line_addr_t loops[NUM_CORES][NUM_CORES][$];
    pb_line_addr_t bursts[NUM_CORES][$];
    longint notices_before;
    longint notices_after;
    longint drops_before;
    longint drops_after;
    int marks[NUM_CORES];
    int unheld_before;
    int unheld_after;
    boot();
    bring_up_streaming(0);
    cfg.miss_think_min = REVIEW_THINK;
    cfg.miss_think_max = REVIEW_THINK;

    // Every core trains four loops of its own, all in bank 0
    for (int k = 0; k < NUM_CORES; k++) begin
      for (int pass = 0; pass < 3; pass++) begin
        foreach (env.cores[core]) begin
          conflict_lines(24, code_base + core * 'h2000 + k * 16, loops[core][k]);
          env.cores[core].start_trace(loops[core][k], loops[core][k].size());
        end
        env.wait_quiet(400000);
      end
    end

    // Lines 8 to 11 of every loop wait valid in the SVBs
    for (int k = 0; k < NUM_CORES; k++) begin
      foreach (env.cores[core]) env.cores[core].start_trace(loops[core][k], 8);
      review_settle();
    end
    foreach (env.cores[core]) begin
      bursts[core].delete();
      for (int i = 8; i < 12; i++) for (int k = 0; k < NUM_CORES; k++) bursts[core].push_back(loops[core][k][i]);
      marks[core] = env.cores[core].latencies.size();
    end

    // All four bursts at once
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_VICTIM_NOTICE, notices_before);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_NOTICE_DROP, drops_before);
    foreach (env.cores[core]) foreach (bursts[core][i]) env.cores[core].push_op(OP_FETCH, bursts[core][i]);
    env.wait_quiet(100000);
    review_settle();
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_VICTIM_NOTICE, notices_after);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_NOTICE_DROP, drops_after);
    foreach (env.cores[core]) begin
      $display("[test] core %0d: %0d of %0d burst fetches streamed", core, streamed_since(core, marks[core]),
               bursts[core].size());
    end
    $display("[test] cycle %0d: %0d notice-only transfers reached bank 0, %0d notices applied and %0d dropped in the bursts",
             env.cycle, bank_stats().notices_in[0], notices_after - notices_before, drops_after - drops_before);
    if (drops_after == drops_before)
      fail("no notice was dropped with four cores sending notice-only transfers to one bank at once");

    // Writes to the lines the cores gave up reach every copy, and the cores answer the rest
    unheld_before = 0;
    foreach (env.cores[core]) unheld_before += env.cores[core].invalidates_unheld;
    foreach (env.cores[core]) begin
      foreach (bursts[core][i]) begin
        if (env.cores[core].l1i_holds(bursts[core][i])) continue;
        env.cores[(core + 1) % NUM_CORES].push_op(OP_STORE, bursts[core][i]);
        env.cores[(core + 1) % NUM_CORES].push_op(OP_EVICT, bursts[core][i]);
      end
    end
    env.wait_quiet(200000);
    unheld_after = 0;
    foreach (env.cores[core]) unheld_after += env.cores[core].invalidates_unheld;
    $display("[test] cycle %0d: %0d InvalidateI snoops for lines the cores no longer held", env.cycle,
             unheld_after - unheld_before);
    finish_streaming();
  endtask

  // TR-3: core 0 starts a stream every 16 cycles while an old prefetch and a log write of its own
  // wait in a bank whose data slots are full of demand loads. No entry of a low queue may wait
  // past the aging bound.
  task stream_start_storm();
    pb_line_addr_t heads[$];
    pb_line_addr_t loop[$];
    pb_line_addr_t bound_loop[$];
    longint worst;
    int worst_bank;
    int worst_core;
    longint starts;
    boot();
    bring_up_streaming(0);
    review_one_streaming_core(0, 0);
    cfg.miss_think_min = 0;
    cfg.miss_think_max = 2;

    // Short loops in the stormed bank whose heads start streams, and a longer loop there for the
    // old prefetch. Each group shares one L1-I set, so that every pass misses in the L1-I.
    for (int h = 0; h < STORM_HEADS; h++) begin
      for (int i = 0; i < 6; i++) begin
        pb_line_addr_t line;
        line = pb_top_line_at(100 + h * 6 + i, 64 * ((h * 6 + i) % 8) + h % 2, STORM_BANK);
        loop.push_back(line);
        if (i == 0) heads.push_back(line);
      end
    end
    for (int i = 0; i < 24; i++) bound_loop.push_back(pb_top_line_at(400 + i, 64 * (i % 8) + 50, STORM_BANK));
    for (int pass = 0; pass < 3; pass++) run_passes(0, loop, 1);
    run_passes(0, bound_loop, 2);
    review_settle();
    bank_stats().clear_low_waits();

    // Storm: demand loads fill the bank, the bound loop streams, and a head misses every 16 cycles
    presence_busy_bank(STORM_BANK, 1, 2000);
    env.cores[0].start_trace(bound_loop, bound_loop.size());
    for (int round = 0; round < 4; round++) begin
      foreach (heads[h]) begin
        env.cores[0].push_op(OP_FETCH, heads[h]);
        env.wait_cycles(STORM_GAP);
      end
    end
    env.wait_quiet(400000);
    review_settle();

    // The longest wait of any low entry, and the new-stream entries seen
    worst = 0;
    worst_bank = 0;
    worst_core = 0;
    starts = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        starts += bank_stats().low_starts[bank][core];
        if (bank_stats().low_wait_max[bank][core] > worst) begin
          worst = bank_stats().low_wait_max[bank][core];
          worst_bank = bank;
          worst_core = core;
        end
      end
    end
    $display("[test] cycle %0d: %0d new-stream entries, %0d entries of core 0 in bank %0d, longest low queue wait %0d cycles (core %0d, bank %0d, %s), bound %0d, %0d answers unmatched",
             env.cycle, starts, bank_stats().low_pushes[STORM_BANK][0], STORM_BANK, worst, worst_core, worst_bank,
             bank_stats().low_wait_max_op[worst_bank][worst_core].name(), LOW_WAIT_BOUND, bank_stats().low_unmatched);
    $display("FIGURE storm_low_wait_max %0d cycles bound %0d", worst, LOW_WAIT_BOUND);
    if (starts == 0) fail("no request was marked as a new stream's first log read or prefetch");
    if (worst > longint'(LOW_WAIT_BOUND))
      fail($sformatf("a %s of core %0d waited %0d cycles in bank %0d, bound %0d",
                     bank_stats().low_wait_max_op[worst_bank][worst_core].name(), worst_core, worst, worst_bank,
                     LOW_WAIT_BOUND));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (bank_stats().low_waiting[bank][core].size() != 0)
          fail($sformatf("%0d entries of core %0d never answered in bank %0d",
                         bank_stats().low_waiting[bank][core].size(), core, bank));
      end
    end
    finish_streaming();
  endtask
