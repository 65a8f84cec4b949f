  // Victim notice counterexamples, part of pb_top_tests

  localparam int MEET_ROUNDS = 16;
  // Fabric read latency that keeps the MSHR of Y live while the fetch of X is decided
  localparam int MEET_HOLD_LATENCY = 800;
  // Cycles of loads ahead of the fetch of Y in a busy round, and the requests of each busy core
  localparam int MEET_BUSY_LEAD = 100;
  localparam int MEET_BUSY_OPERATIONS = 300;
  localparam int MEET_SET_LINES = 10;
  localparam int CLAIM_SWEEP_ROUNDS = 24;
  // Cycles to wait for a stream's prefetch of Y to reach its bank
  localparam int CLAIM_PREFETCH_WAIT = 3000;
  localparam int SERVED_LINES = 16;

  typedef struct {
    int rounds;
    int invalidations;
    int missed;
  } notice_writes_t;

  // Tests of this group
  function bit notice_test(string test_name);
    return test_name inside {"tc_notice_meets_fetch", "tc_skip_claimed", "tc_stream_all_in_l1i"};
  endfunction

  // Dispatch within the group
  task run_notice_test();
    case (name)
      "tc_notice_meets_fetch": notice_meets_fetch();
      "tc_skip_claimed": skip_claimed();
      "tc_stream_all_in_l1i": stream_all_in_l1i();
      default: fail($sformatf("no notice test named %s", name));
    endcase
  endtask

  // InvalidateI snoops a core has seen for a line
  function int notice_invalidations(int core, pb_line_addr_t addr);
    return env.ref_model.streams.invalidations[core].exists(addr) ? env.ref_model.streams.invalidations[core][addr].size() : 0;
  endfunction

  // Victims the cores have named in their fetches so far
  function int notice_victims_named();
    int named;
    named = 0;
    foreach (env.cores[core]) named += env.cores[core].victims_sent;
    return named;
  endfunction

  // Another core writes a line and writes it back. Core 0 holds the line in its L1-I, so it must
  // receive an InvalidateI and give the copy up.
  task notice_write_held(pb_line_addr_t addr, int writer, string what, ref notice_writes_t writes);
    int seen_before;
    if (!env.cores[0].l1i_holds(addr)) begin
      fail($sformatf("%s: core 0 does not hold line %0h before the write", what, addr));
      return;
    end
    seen_before = notice_invalidations(0, addr);
    env.cores[writer].push_op(OP_STORE, addr);
    env.wait_quiet(100000);
    env.cores[writer].push_op(OP_EVICT, addr);
    env.wait_quiet(100000);
    writes.rounds++;
    if (notice_invalidations(0, addr) > seen_before) begin
      writes.invalidations++;
    end else begin
      writes.missed++;
      fail($sformatf("%s: core %0d wrote line %0h, which core 0's L1-I held, and core 0 got no InvalidateI",
                     what, writer, addr));
    end
    if (env.cores[0].l1i_holds(addr)) fail($sformatf("%s: core 0 still holds line %0h after the write", what, addr));
  endtask

  // Cycle at which core 0's fetch of a line was answered since a mark in its latency records
  function longint notice_answered(pb_line_addr_t addr, int first, output int answers);
    longint at;
    at = -1;
    answers = 0;
    for (int i = first; i < env.cores[0].latencies.size(); i++) begin
      if (env.cores[0].latencies[i].addr != addr) continue;
      answers++;
      if (at < 0) at = env.cores[0].latencies[i].t0 + longint'(env.cores[0].latencies[i].latency);
    end
    return at;
  endfunction

  // Fabric reads made for stream prefetches
  task notice_fabric_prefetches(output longint total);
    logic [31:0] value;
    apb.read(pb_regs_map_pkg::FABRIC_COUNT_BASE + APB_ADDR_W'(4 * pb_regs_map_pkg::FABRIC_COUNT_REQ_PREFETCH), value);
    total = longint'(value);
  endtask

  // A prefetch of a core's line waits in the low queue of its bank
  function bit notice_prefetch_waiting(int bank, int core, pb_line_addr_t addr);
    pb_top_bank_stats stats;
    stats = bank_stats();
    foreach (stats.low_waiting[bank][core][i]) begin
      if (stats.low_waiting[bank][core][i].op == RQ_PREFETCH && stats.low_waiting[bank][core][i].addr == addr) return 1;
    end
    return 0;
  endfunction

  // Loads of cores 1 to 3 to other lines of the L2 set of a line
  task notice_fill_set(pb_line_addr_t addr, int operations);
    pb_line_addr_t pool[$];
    for (int k = 1; k <= MEET_SET_LINES; k++) pool.push_back(pb_top_same_set(addr, k));
    for (int core = 1; core < NUM_CORES; core++) begin
      env.cores[core].store_pct = 0;
      env.cores[core].cbo_pct = 0;
      env.cores[core].evict_pct = 0;
      env.cores[core].start_data(pool, operations, 1000);
    end
  endtask

  // Wait until no skip has reached a lane for a settle time, since a stream of skips outlasts the
  // fetch that started it
  task notice_skips_settle();
    longint last;
    int calm;
    last = bank_stats().skips_total;
    calm = 0;
    for (int waited = 0; waited < 100000 && calm < REVIEW_SETTLE; waited++) begin
      env.wait_cycles(1);
      if (bank_stats().skips_total != last) begin
        last = bank_stats().skips_total;
        calm = 0;
      end else begin
        calm++;
      end
    end
    review_settle();
  endtask

  // Streaming for core 0 alone, on or off
  task notice_core0_streaming(bit on);
    bit log_on[NUM_CORES];
    bit stream_on[NUM_CORES];
    foreach (log_on[c]) begin
      log_on[c] = c == 0;
      stream_on[c] = c == 0 && on;
    end
    program_ctrl(log_on, stream_on, 0);
  endtask

  // The fetch of Y that gives up X waits for Y's line, held by a fabric read of core 3, while the
  // fetch of X that core 0 sends after it is decided first. The notice of X reaches the bank with
  // the fetch of Y, so the fetch of X drops it or follows it, and the L1-I bit of X stays set.
  task notice_meets_fetch();
    notice_writes_t writes;
    int ahead;
    int cancelled;
    int saved_latency[2];
    longint applied_total;
    longint dropped_total;
    boot();
    writes = '{default: 0};
    ahead = 0;
    cancelled = 0;
    applied_total = 0;
    dropped_total = 0;
    saved_latency[0] = cfg.read_latency_min;
    saved_latency[1] = cfg.read_latency_max;

    for (int round = 0; round < MEET_ROUNDS; round++) begin
      pb_line_addr_t x;
      pb_line_addr_t w;
      pb_line_addr_t y;
      pb_line_addr_t base;
      longint applied_before;
      longint applied_after;
      longint dropped_before;
      longint dropped_after;
      longint held_from;
      longint x_at;
      longint y_at;
      int named_before;
      int named;
      int mark;
      int gap;
      int x_answers;
      int y_answers;
      logic [31:0] access_raw;
      bit busy;
      base = pb_top_addr(code_base, 8 * round + 5);
      x = base;
      w = pb_top_addr(base, pb_top_core::L1I_SETS);
      y = pb_top_addr(base, 2 * pb_top_core::L1I_SETS);
      gap = round < 8 ? round : 2 * round;
      busy = round % 2 == 1;

      // The L1-I holds X from the bank as its least recently used line, beside W. In busy rounds
      // the other lines of X's L2 set are brought in first.
      if (busy) begin
        notice_fill_set(x, MEET_SET_LINES);
        env.wait_quiet(100000);
      end
      env.cores[0].push_op(OP_FETCH, x);
      env.wait_quiet(100000);
      env.cores[0].push_op(OP_FETCH, w);
      env.wait_quiet(100000);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_VICTIM_NOTICE, applied_before);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_NOTICE_DROP, dropped_before);
      named_before = notice_victims_named();

      // Core 3 misses on Y, and the fabric holds its read
      cfg.read_latency_min = MEET_HOLD_LATENCY;
      cfg.read_latency_max = MEET_HOLD_LATENCY;
      held_from = env.cycle;
      env.cores[3].push_op(OP_FETCH, y);
      for (int waited = 0; waited < 200 && !env.fabric.read_between(y, held_from, env.cycle); waited++)
        env.wait_cycles(1);
      cfg.read_latency_min = saved_latency[0];
      cfg.read_latency_max = saved_latency[1];
      if (!env.fabric.read_between(y, held_from, env.cycle)) begin
        fail($sformatf("round %0d: core 3's fetch of line %0h made no fabric read", round, y));
        continue;
      end

      // Core 0 fetches Y, giving up X, and fetches X again gap cycles later. In busy rounds cores 1
      // to 3 load other lines of X's L2 set first.
      if (busy) begin
        longint accesses_before;
        longint accesses_after;
        notice_fill_set(x, MEET_BUSY_OPERATIONS);
        apb.read_bank_count(int'(pb_addr_bank(x)), pb_regs_map_pkg::BANK_COUNT_ACCESS, access_raw);
        accesses_before = longint'(access_raw);
        env.wait_cycles(MEET_BUSY_LEAD);
        apb.read_bank_count(int'(pb_addr_bank(x)), pb_regs_map_pkg::BANK_COUNT_ACCESS, access_raw);
        accesses_after = longint'(access_raw);
        $display("[test] round %0d: %0d tag accesses in bank %0d over about %0d cycles of loads to the set of X",
                 round, accesses_after - accesses_before, int'(pb_addr_bank(x)), MEET_BUSY_LEAD);
      end
      mark = env.cores[0].latencies.size();
      env.cores[0].push_op(OP_FETCH, y);
      env.wait_cycles(gap);
      env.cores[0].push_op(OP_FETCH, x);
      env.wait_quiet(100000);
      env.wait_cycles(REVIEW_SETTLE);

      // The fetch of X must have been answered ahead of the fetch of Y that gave it up
      x_at = notice_answered(x, mark, x_answers);
      y_at = notice_answered(y, mark, y_answers);
      if (x_answers != 1 || y_answers != 1) begin
        fail($sformatf("round %0d: %0d answers to the fetch of X and %0d to the fetch of Y", round, x_answers,
                       y_answers));
        continue;
      end
      if (x_at < y_at) ahead++;
      else fail($sformatf("round %0d: the fetch of X was answered at cycle %0d, after the fetch of Y at %0d",
                          round, x_at, y_at));

      // Every notice named in the round was applied or dropped once
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_VICTIM_NOTICE, applied_after);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_NOTICE_DROP, dropped_after);
      named = notice_victims_named() - named_before;
      applied_total += applied_after - applied_before;
      dropped_total += dropped_after - dropped_before;
      $display("[test] round %0d: gap %0d%s, X answered at %0d and Y at %0d, %0d victims named, %0d notices applied, %0d dropped",
               round, gap, busy ? ", bank busy" : "", x_at, y_at, named, applied_after - applied_before,
               dropped_after - dropped_before);
      if (dropped_after > dropped_before) cancelled++;
      if (applied_after - applied_before + dropped_after - dropped_before != longint'(named))
        fail($sformatf("round %0d: %0d victims named, but the banks applied %0d notices and dropped %0d", round,
                       named, applied_after - applied_before, dropped_after - dropped_before));

      // Core 1's write must reach the copy of X
      notice_write_held(x, 1, $sformatf("round %0d", round), writes);
    end
    $display("[test] %0d rounds, the fetch of X decided first in %0d, a notice dropped in %0d, %0d InvalidateI snoops reached the copies, %0d notices applied, %0d dropped",
             MEET_ROUNDS, ahead, cancelled, writes.invalidations, applied_total, dropped_total);
    // A notice takes any tag cycle that demand leaves, so the pins cannot make it wait for the fetch
    // of X. Every order still ends with the bit set, which the writes check.
    if (cancelled == 0) $display("[test] no round dropped a notice: the notice of X was applied before the fetch of X arrived in every round");
    if (writes.rounds != MEET_ROUNDS) fail($sformatf("only %0d of %0d rounds reached the write", writes.rounds, MEET_ROUNDS));
    drain();
  endtask

  // Core 0 holds X from the bank and keeps Y's L1-I bit set after giving Y up unnamed, as after a
  // dropped notice. The head of a trained loop starts a stream whose first prefetch is Y, and core
  // 0 fetches Y a few cycles after that prefetch reaches its bank, giving up X. Where the skip of
  // Y meets the claimed entry, the fetch of Y is retried as demand, and core 0 meanwhile fetches X
  // again. The retry names no victim, so X keeps its bit and a write of X must reach core 0.
  task skip_claimed();
    pb_line_addr_t lines[$];
    pb_line_addr_t fillers[$];
    pb_line_addr_t head;
    pb_line_addr_t y;
    notice_writes_t writes;
    int outcomes[3];
    boot();
    bring_up_streaming(0);
    review_one_streaming_core(0, 0);
    conflict_lines(24, code_base, lines);
    for (int i = 0; i < pb_top_core::RECENT_FETCHES; i++) fillers.push_back(pb_top_addr(data_base, 600 + i));
    head = lines[0];
    y = lines[1];
    cfg.miss_think_max = 2;
    review_train(0, lines, 3);
    review_settle();

    // The training stream has run on into the next lap and left the head and Y valid in the SVB.
    // Core 1 writes both, which kills those entries, so that the head misses the SVB in round 0.
    for (int i = 0; i < 2; i++) begin
      env.cores[1].push_op(OP_STORE, lines[i]);
      env.cores[1].push_op(OP_EVICT, lines[i]);
    end
    env.wait_quiet(100000);
    review_settle();
    writes = '{default: 0};
    outcomes = '{default: 0};
    for (int round = 0; round < CLAIM_SWEEP_ROUNDS; round++) begin
      pb_line_addr_t x;
      review_counts_t start_counts;
      review_counts_t end_counts;
      longint skips_before;
      longint skips_after;
      longint started;
      longint fetched;
      longint pushed;
      longint claims;
      int bank;
      int mark;
      int delay;
      int y_answers;
      int x_answers;
      int x_victims;
      bit streamed;
      longint y_at;
      string outcome;
      x = pb_top_addr(code_base, (40 + round) * pb_top_core::L1I_SETS);
      bank = int'(pb_addr_bank(y));
      delay = round % 12;

      // With streaming off, the L1-I takes Y and then X from the bank, Y least recently used, and
      // the fillers take both out of the stream engine's filter
      notice_core0_streaming(0);
      env.cores[0].push_op(OP_FETCH, y);
      env.wait_quiet(100000);
      env.cores[0].push_op(OP_FETCH, x);
      env.wait_quiet(100000);
      foreach (fillers[i]) env.cores[0].push_op(OP_FETCH, fillers[i]);
      env.wait_quiet(100000);
      notice_core0_streaming(1);
      review_settle();

      // The head gives Y up unnamed and starts the stream
      review_read_core(0, start_counts);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_before);
      mark = env.cores[0].latencies.size();
      env.cores[0].victim_unnamed[y] = 1;
      pushed = bank_stats().low_pushes[bank][0];
      started = env.cycle;
      env.cores[0].push_op(OP_FETCH, head);

      // Core 0 fetches Y some cycles after the prefetch of Y enters its bank, then X at once
      fetched = -1;
      for (int waited = 0; waited < CLAIM_PREFETCH_WAIT && fetched < 0; waited++) begin
        env.wait_cycles(1);
        if (notice_prefetch_waiting(bank, 0, y)) fetched = env.cycle;
        if (fetched < 0 && bank_stats().skips_between(0, y, started, env.cycle) > 0) fetched = env.cycle;
      end
      if (fetched < 0) begin
        fail($sformatf("round %0d: no prefetch of line %0h reached bank %0d in %0d cycles (%0d low entries)", round, y,
                       bank, CLAIM_PREFETCH_WAIT, bank_stats().low_pushes[bank][0] - pushed));
        env.cores[0].victim_unnamed.delete();
        continue;
      end
      env.wait_cycles(delay);
      fetched = env.cycle;
      env.cores[0].push_op(OP_FETCH, y);
      env.cores[0].push_op(OP_FETCH, x);
      env.wait_quiet(100000);
      env.wait_cycles(REVIEW_SETTLE);
      env.cores[0].victim_unnamed.delete();
      review_read_core(0, end_counts);
      presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_after);

      // Sort the round by how the prefetch of Y and the fetch of Y met
      y_at = notice_answered(y, mark, y_answers);
      void'(notice_answered(x, mark, x_answers));
      streamed = env.cores[0].last_streamed.exists(y) && env.cores[0].last_streamed[y];
      claims = review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT);
      x_victims = bank_stats().victims_between(0, x, fetched, env.cycle);
      if (claims == 0) begin
        outcome = "fetch after the skip";
        outcomes[0]++;
      end else if (streamed) begin
        outcome = "promoted";
        outcomes[1]++;
      end else begin
        outcome = "skip met the claim";
        outcomes[2]++;
      end
      $display("[test] round %0d: delay %0d, %s, %0d claims, %0d skips of Y at the lanes, %0d counted, %0d fetch-channel victims X, Y answered at %0d",
               round, delay, outcome, claims, bank_stats().skips_between(0, y, started, env.cycle),
               skips_after - skips_before, x_victims, y_at);
      if (y_answers != 1) fail($sformatf("round %0d: the fetch of Y was answered %0d times", round, y_answers));
      if (x_answers != 1) fail($sformatf("round %0d: the fetch of X was answered %0d times", round, x_answers));

      // A claiming fetch delivers its victim with the promotion, and its retry names none
      if (claims > 0 && x_victims != 0)
        fail($sformatf("round %0d: X reached the bank %0d times as a fetch-channel victim after the claim", round,
                       x_victims));
      if (claims == 0 && x_victims != 1)
        fail($sformatf("round %0d: the fetch of Y missed the SVB and X reached the bank %0d times as its victim",
                       round, x_victims));

      // Core 1's write must reach the copy of X
      notice_write_held(x, 1, $sformatf("round %0d", round), writes);
    end
    $display("[test] %0d rounds: %0d fetches of Y after the skip, %0d promoted, %0d met by the skip, %0d InvalidateI snoops reached X",
             CLAIM_SWEEP_ROUNDS, outcomes[0], outcomes[1], outcomes[2], writes.invalidations);
    if (outcomes[2] == 0) fail("no skip met a claimed entry, so the case was not reached");
    finish_streaming();
  endtask

  // A stream over lines that core 0's L1-I holds is skipped on every line, and a stream that serves
  // lines from the SVB with no index update leaves them covered by their SVB bits alone
  task stream_all_in_l1i();
    boot();
    bring_up_streaming(0);
    review_one_streaming_core(0, 0);
    cfg.miss_think_min = 0;
    cfg.miss_think_max = 2;
    all_held_stream();
    served_without_index();
    finish_streaming();
  endtask

  // One pass logs the skip lines and leaves them in the L1-I. The head is given up and the head
  // starts a stream that must be skipped on each of the other lines exactly once.
  task all_held_stream();
    pb_line_addr_t lines[$];
    pb_line_addr_t fillers[$];
    pb_line_addr_t probe_line;
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint skips_before;
    longint skips_after;
    longint fabric_before;
    longint fabric_after;
    longint drops_before;
    longint drops_after;
    longint start;
    int lane_before;
    int predicted_before;
    int open_before;
    int lane_skips;
    int predicted;
    int open;
    int mark;
    skip_lines(lines, fillers);
    run_passes(0, lines, 1);
    foreach (lines[i]) begin
      if (!env.cores[0].l1i_holds(lines[i])) fail($sformatf("line %0h is not in the L1-I after its pass", lines[i]));
    end

    // Give the head up, then push every line out of the filter
    presence_release(0, lines[0], 0);
    env.cores[0].start_trace(fillers, fillers.size());
    env.wait_quiet(100000);
    review_settle();

    // The head starts the stream
    review_read_core(0, start_counts);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_before);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_DROP, drops_before);
    notice_fabric_prefetches(fabric_before);
    lane_before = int'(bank_stats().skips_total);
    predicted_before = env.ref_model.streams.skips_predicted;
    open_before = env.ref_model.streams.skips_open;
    mark = env.cores[0].latencies.size();
    start = env.cycle;
    env.cores[0].push_op(OP_FETCH, lines[0]);
    env.wait_quiet(100000);
    notice_skips_settle();
    review_read_core(0, end_counts);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_after);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_DROP, drops_after);
    notice_fabric_prefetches(fabric_after);
    lane_skips = int'(bank_stats().skips_total) - lane_before;
    predicted = env.ref_model.streams.skips_predicted - predicted_before;
    open = env.ref_model.streams.skips_open - open_before;
    $display("[test] cycle %0d: %0d prefetches issued, %0d skips counted, %0d at the lanes, %0d predicted and %0d left open by the model, %0d consumed, %0d dropped",
             env.cycle, review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED),
             skips_after - skips_before, lane_skips, predicted, open,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED),
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED));

    // Every line after the head is skipped once
    for (int i = 1; i < lines.size(); i++) begin
      int count;
      count = bank_stats().skips_between(0, lines[i], start, env.cycle);
      if (count != 1) fail($sformatf("line %0h, held in the L1-I, was skipped %0d times", lines[i], count));
      if (!env.ref_model.streams.skip_time[0].exists(lines[i]) || env.ref_model.streams.skip_time[0][lines[i]] < start)
        fail($sformatf("the stream model predicted no skip of line %0h", lines[i]));
    end

    // The counters agree with the lanes and the model
    if (skips_after - skips_before != longint'(lane_skips))
      fail($sformatf("PREFETCH_SKIP moved by %0d, the lanes carried %0d skips", skips_after - skips_before, lane_skips));
    if (lane_skips < predicted || lane_skips > predicted + open)
      fail($sformatf("%0d skips at the lanes, the model predicted %0d and left %0d open", lane_skips, predicted, open));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED) != longint'(lane_skips))
      fail($sformatf("%0d prefetches issued over lines the L1-I holds, %0d skipped",
                     review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED), lane_skips));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED) < longint'(lines.size()) - 1)
      fail($sformatf("%0d prefetches issued for %0d lines after the head, so the skips did not return the allowance",
                     review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED),
                     lines.size() - 1));

    // A skip reads nothing and fills nothing
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED) != 0 || streamed_since(0, mark) != 0)
      fail($sformatf("%0d blocks consumed and %0d streamed answers after a stream of skips",
                     review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED),
                     streamed_since(0, mark)));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED) != 0 || drops_after != drops_before)
      fail($sformatf("%0d blocks dropped at the core and %0d prefetches at the banks over lines in the L2",
                     review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED),
                     drops_after - drops_before));
    if (fabric_after != fabric_before)
      fail($sformatf("%0d fabric reads for prefetches with memory fills off", fabric_after - fabric_before));

    // A skipped line given up and fetched again misses the SVB
    probe_line = lines[lines.size() / 2];
    presence_release(0, probe_line, 1);
    review_settle();
    mark = env.cores[0].latencies.size();
    env.cores[0].push_op(OP_FETCH, probe_line);
    env.wait_quiet(100000);
    if (streamed_since(0, mark) != 0) fail($sformatf("line %0h was skipped, yet its fetch was served from the SVB", probe_line));
    review_settle();
  endtask

  // One pass logs lines of separate L1-I sets with clear hit bits, core 1 writes them out of core
  // 0's L1-I, and a stream serves them from the SVB to fetches that never retire, so no index
  // update sets their L1-I bits. A write of each line must still reach core 0 through its SVB bit.
  task served_without_index();
    pb_line_addr_t lines[$];
    pb_line_addr_t pads[$];
    pb_line_addr_t served[$];
    notice_writes_t writes;
    review_counts_t start_counts;
    review_counts_t end_counts;
    longint updates_before;
    longint updates_after;
    int mark;
    for (int i = 0; i < SERVED_LINES; i++) begin
      lines.push_back(pb_top_addr(code_base, 2048 + 100 + SKIP_STEP * i));
      pads.push_back(pb_top_addr(data_base, 8192 + 400 + SKIP_STEP * i));
    end

    // The pads fill the log line of the last entries, since a stream ends before an unwritten line
    run_passes(0, lines, 1);
    run_passes(0, pads, 1);

    // Core 1's writes clear core 0's copies and bits, and take the lines out of the filter
    foreach (lines[i]) begin
      env.cores[1].push_op(OP_STORE, lines[i]);
      env.cores[1].push_op(OP_EVICT, lines[i]);
    end
    env.wait_quiet(200000);
    foreach (lines[i]) begin
      if (env.cores[0].l1i_holds(lines[i])) fail($sformatf("core 0 still holds line %0h after core 1 wrote it", lines[i]));
    end
    review_settle();

    // The head starts a stream, and every later line is fetched after its prefetch
    review_read_core(0, start_counts);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_INDEX_UPDATE, updates_before);
    mark = env.cores[0].latencies.size();
    foreach (lines[i]) begin
      env.cores[0].push_op(OP_FETCH, lines[i]);
      env.wait_quiet(100000);
      env.wait_cycles(REVIEW_THINK * 2);
    end
    review_settle();
    review_read_core(0, end_counts);
    presence_bank_total(pb_regs_map_pkg::BANK_COUNT_INDEX_UPDATE, updates_after);
    for (int i = mark; i < env.cores[0].latencies.size(); i++) begin
      if (env.cores[0].latencies[i].streamed) served.push_back(env.cores[0].latencies[i].addr);
    end
    $display("[test] cycle %0d: %0d of %0d lines served from the SVB, %0d index updates sent, %0d written",
             env.cycle, served.size(), lines.size() - 1,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_INDEX_ISSUED), updates_after - updates_before);
    if (served.size() != lines.size() - 1)
      fail($sformatf("%0d of the %0d lines after the head were served from the SVB", served.size(), lines.size() - 1));
    if (review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_INDEX_ISSUED) != 0)
      fail("an index update was sent for a fetch that never retired");

    // Each served line is covered by its SVB bit alone
    writes = '{default: 0};
    foreach (served[i]) notice_write_held(served[i], 2, $sformatf("served line %0d", i), writes);
    $display("[test] %0d served lines written, %0d InvalidateI snoops reached core 0, %0d missed", writes.rounds,
             writes.invalidations, writes.missed);
  endtask
