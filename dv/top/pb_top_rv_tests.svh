  // Review tests of the issue register and the filter of recent fetch lines, part of pb_top_tests

  // Cycles from a fetch at the pins to its SVB lookup, allowed before an allocation is judged
  localparam int LOOKUP_MARGIN = 8;
  // Fabric read latency that keeps a prefetch from memory pending in the SVB
  localparam int PENDING_LATENCY = 6000;
  localparam int PENDING_WATCHDOG = 40000;
  // Cycles for a stream to start, read its log line and reach its first entries
  localparam int STREAM_START = 300;

  typedef struct {
    pb_line_addr_t addr;
    longint at;
  } filter_alloc_t;

  typedef struct {
    pb_line_addr_t addr;
    longint sent;
  } filter_sent_t;

  filter_alloc_t filter_allocs[NUM_CORES][$];
  int read_latency_saved[2];
  bit filter_watching;
  int filter_padding;

  // Tests of this group
  function bit rv_test(string test_name);
    return test_name inside {"tc_skip_rule", "tc_filter_invalidated_line", "tc_stream_wait_lookup",
                             "tc_demand_offer_first"};
  endfunction

  // Dispatch within the group
  task run_rv_test();
    case (name)
      "tc_skip_rule": skip_rule();
      "tc_filter_invalidated_line": filter_invalidated_line();
      "tc_stream_wait_lookup": stream_wait_lookup();
      "tc_demand_offer_first": demand_offer_first();
      default: fail($sformatf("no review test named %s", name));
    endcase
  endtask

  // Record every SVB allocation of every core
  task filter_watch_allocs();
    if (filter_watching) return;
    filter_watching = 1;
    fork
      forever begin
        @(posedge env.stream_vif.i_clk);
        foreach (env.cores[core]) begin
          if (env.stream_vif.alloc_fire[core]) begin
            filter_alloc_t entry;
            entry.addr = env.stream_vif.alloc_addr[core];
            entry.at = env.cycle;
            filter_allocs[core].push_back(entry);
          end
        end
      end
    join_none
  endtask

  // Allocations of one line by one core since some cycle
  function int filter_allocated(int core, pb_line_addr_t addr, longint since, output longint first);
    int count;
    count = 0;
    first = -1;
    foreach (filter_allocs[core][i]) begin
      if (filter_allocs[core][i].addr != addr || filter_allocs[core][i].at < since) continue;
      if (count == 0) first = filter_allocs[core][i].at;
      count++;
    end
    return count;
  endfunction

  function int filter_allocs_since(int core, longint since);
    int count;
    count = 0;
    foreach (filter_allocs[core][i]) count += int'(filter_allocs[core][i].at >= since);
    return count;
  endfunction

  // Expect a line allocated once, or never, by core 0 since some cycle
  function void filter_expect(pb_line_addr_t addr, longint since, int count, string what);
    longint first;
    int seen;
    seen = filter_allocated(0, addr, since, first);
    $display("[test] cycle %0d: %s: line %0h allocated %0d times (%0d expected)%s", env.cycle, what, addr, seen,
             count, seen > 0 ? $sformatf(", first in cycle %0d", first) : "");
    if (seen != count) fail($sformatf("%s: line %0h allocated %0d times in the SVB, %0d expected", what, addr,
                                      seen, count));
  endfunction

  // Fetches one core sent, oldest first, from the answers it received
  function void filter_sent(int core, ref filter_sent_t sent[$]);
    sent.delete();
    foreach (env.cores[core].latencies[i]) begin
      filter_sent_t entry;
      int at;
      entry.addr = env.cores[core].latencies[i].addr;
      entry.sent = env.cores[core].latencies[i].t0;
      at = sent.size();
      while (at > 0 && sent[at-1].sent > entry.sent) at--;
      sent.insert(at, entry);
    end
  endfunction

  // An InvalidateI for the line reached the core between two cycles
  function bit filter_invalidated(int core, pb_line_addr_t addr, longint first, longint last);
    if (!env.ref_model.streams.invalidations[core].exists(addr)) return 0;
    foreach (env.ref_model.streams.invalidations[core][addr][i]) begin
      longint at;
      at = env.ref_model.streams.invalidations[core][addr][i];
      if (at >= first && at <= last) return 1;
    end
    return 0;
  endfunction

  // No SVB allocation is for a line among the last 16 the core asked for. A fetch counts once
  // it is LOOKUP_MARGIN cycles old, and every later fetch counts as pushing it out, so the check
  // only fires where the rule is certain. A line that an InvalidateI removed from the L1-I is left
  // out, because the review's fix for it would prefetch that line.
  function void filter_check_allocs(int core, longint since, string what);
    filter_sent_t sent[$];
    int wrong;
    filter_sent(core, sent);
    wrong = 0;
    foreach (filter_allocs[core][a]) begin
      filter_alloc_t alloc;
      int later;
      alloc = filter_allocs[core][a];
      if (alloc.at < since) continue;
      later = 0;
      for (int i = sent.size() - 1; i >= 0 && later < pb_top_core::RECENT_FETCHES; i--) begin
        if (sent[i].sent > alloc.at) continue;
        if (sent[i].addr == alloc.addr && sent[i].sent + longint'(LOOKUP_MARGIN) <= alloc.at
            && !filter_invalidated(core, alloc.addr, sent[i].sent, alloc.at)) begin
          wrong++;
          fail($sformatf(
               "%s: core %0d allocated line %0h in the SVB in cycle %0d, %0d fetches after it asked for the line in cycle %0d",
               what, core, alloc.addr, alloc.at, later, sent[i].sent));
          break;
        end
        later++;
      end
    end
    $display("[test] cycle %0d: %s: %0d SVB allocations of core %0d checked against its last %0d fetches, %0d wrong",
             env.cycle, what, filter_allocs_since(core, since), core, pb_top_core::RECENT_FETCHES, wrong);
  endfunction

  // Bring up the block with core 0 alone logging and streaming
  task filter_bring_up(bit mem_fill);
    boot();
    review_watch_requests();
    bring_up_streaming(mem_fill);
    review_one_streaming_core(0, mem_fill);
    filter_watch_allocs();
    filter_padding = 0;
  endtask

  // Give every fabric read one fixed latency
  task rv_hold_reads(int latency);
    read_latency_saved[0] = cfg.read_latency_min;
    read_latency_saved[1] = cfg.read_latency_max;
    cfg.read_latency_min = latency;
    cfg.read_latency_max = latency;
    cfg.watchdog = PENDING_WATCHDOG;
  endtask

  // End the test with the usual fabric latency and memory fills off. After the final flush the
  // streams go on along their logs, and with memory fills their new blocks would wait valid in the
  // SVB and never end, so the endings could not balance
  task rv_finish();
    env.wait_quiet(PENDING_WATCHDOG);
    cfg.read_latency_min = read_latency_saved[0];
    cfg.read_latency_max = read_latency_saved[1];
    review_one_streaming_core(0, 0);
    finish_streaming();
  endtask

  // Bring lines into the L2 without logging them
  task filter_make_resident(pb_line_addr_t lines[$]);
    foreach (lines[i]) env.cores[1].push_op(OP_FETCH, lines[i]);
    env.wait_quiet(100000);
  endtask

  // Retire reports of core 0 with a hit bit each, spaced so that every index update is written
  task filter_report(pb_line_addr_t lines[$], bit hits[$]);
    longint ready;
    ready = env.cycle + 2;
    foreach (lines[i]) begin
      pb_top_core::retire_job_t job;
      job.addr  = lines[i];
      job.hit   = hits[i];
      job.ready = ready;
      env.cores[0].retire_q.push_back(job);
      ready += longint'(INDEX_IDLE_GAP);
    end
    env.wait_quiet(100000);
  endtask

  // Take core 0's L1-I bits of lines off again. A report with its hit bit set sets the bit, as
  // if the SVB had served the line, so core 1 writes each line and writes it back, and the
  // InvalidateI clears the bit of a line that core 0 never held.
  task filter_clear_presence(pb_line_addr_t lines[$]);
    foreach (lines[i]) env.cores[1].push_op(OP_STORE, lines[i]);
    env.wait_quiet(100000);
    foreach (lines[i]) env.cores[1].push_op(OP_EVICT, lines[i]);
    env.wait_quiet(100000);
  endtask

  // Log a sequence with its hit bits, then fill the log line and one more, so that every stream
  // over the sequence finds its next log line readable. Unless told otherwise, the lines after the
  // head get core 0's L1-I bits cleared, so that the banks prefetch them.
  task filter_log(pb_line_addr_t lines[$], bit hits[$], bit clear = 1);
    pb_line_addr_t pad[$];
    bit pad_hits[$];
    int logged;
    filter_report(lines, hits);
    if (clear) filter_clear_presence(lines[1:$]);
    logged = env.ref_model.streams.current_epoch(0).addr.size();
    for (int i = 0; i < (LOG_ENTRIES_PER_LINE - logged % LOG_ENTRIES_PER_LINE) % LOG_ENTRIES_PER_LINE
         + LOG_ENTRIES_PER_LINE; i++) begin
      pad.push_back(pb_top_line_at(900 + filter_padding / 64, filter_padding % 64, filter_padding % NUM_BANKS));
      pad_hits.push_back(1);
      filter_padding++;
    end
    filter_report(pad, pad_hits);
    review_settle();
  endtask

  // A sequence of lines in one bank and its hit bits, all set
  function void filter_sequence(int tag, int bank, int count, ref pb_line_addr_t lines[$], ref bit hits[$]);
    lines.delete();
    hits.delete();
    for (int i = 0; i < count; i++) begin
      lines.push_back(pb_top_line_at(tag, 40 + i, bank));
      hits.push_back(1);
    end
  endfunction

  // Next-line fetches of lines nothing logs, each a lookup that starts no stream
  task filter_lookups(int tag, int count);
    for (int i = 0; i < count; i++) env.cores[0].push_op(OP_NEXT_LINE, pb_top_line_at(tag, 100 + i, i % NUM_BANKS));
    env.wait_quiet(100000);
  endtask

  // A demand fetch of a sequence's head starts a stream, and the cycle it was sent
  task filter_start(pb_line_addr_t head, output longint at);
    at = env.cycle;
    env.cores[0].push_op(OP_FETCH, head);
    review_settle();
  endtask

  // RV-9: the skip rule as Interface, section Streams, words it
  task skip_rule();
    pb_line_addr_t lines[$];
    pb_line_addr_t other[$];
    bit hits[$];
    bit other_hits[$];
    longint start;
    longint consumed;
    review_counts_t start_counts;
    review_counts_t end_counts;
    filter_bring_up(1);

    // A line followed by 14 other fetches and the head is the 16th newest and is skipped. The
    // stream counts it as used and keeps four blocks ahead
    filter_sequence(100, 2, 8, lines, hits);
    filter_make_resident(lines);
    filter_log(lines, hits);
    env.cores[0].push_op(OP_NEXT_LINE, lines[1]);
    env.wait_quiet(100000);
    filter_lookups(300, pb_top_core::RECENT_FETCHES - 2);
    filter_start(lines[0], start);
    filter_expect(lines[1], start, 0, "16th newest line asked for");
    for (int i = 2; i <= 1 + BLOCKS_AHEAD; i++) filter_expect(lines[i], start, 1, "line after a skipped entry");

    // One more fetch makes it the 17th newest, which the engine issues. The L1-I still holds it,
    // so the bank skips it and the stream counts it as used, one block past four ahead
    filter_sequence(101, 3, 8, lines, hits);
    filter_make_resident(lines);
    filter_log(lines, hits);
    env.cores[0].push_op(OP_NEXT_LINE, lines[1]);
    env.wait_quiet(100000);
    filter_lookups(301, pb_top_core::RECENT_FETCHES - 1);
    filter_start(lines[0], start);
    for (int i = 1; i <= 1 + BLOCKS_AHEAD; i++) filter_expect(lines[i], start, 1, "17th newest line and after");
    filter_expect(lines[2 + BLOCKS_AHEAD], start, 0, "line past four blocks ahead");

    // A skipped entry with a clear hit bit counts as used, so the stream does not pause on it
    filter_sequence(102, 4, 8, lines, hits);
    hits[1] = 0;
    filter_make_resident(lines);
    filter_log(lines, hits);
    env.cores[0].push_op(OP_NEXT_LINE, lines[1]);
    env.wait_quiet(100000);
    filter_start(lines[0], start);
    filter_expect(lines[1], start, 0, "recent line with a clear hit bit");
    for (int i = 2; i <= 1 + BLOCKS_AHEAD; i++)
      filter_expect(lines[i], start, 1, "line after a skipped entry with a clear hit bit");

    // An entry with a clear hit bit that is issued pauses the stream until its block is used
    filter_sequence(103, 5, 8, lines, hits);
    hits[1] = 0;
    filter_make_resident(lines);
    filter_log(lines, hits);
    filter_start(lines[0], start);
    filter_expect(lines[1], start, 1, "issued line with a clear hit bit");
    filter_expect(lines[2], start, 0, "line after a pause");
    consumed = env.cycle;
    env.cores[0].push_op(OP_FETCH, lines[1]);
    review_settle();
    expect_streamed(0, lines[1:1], 1, "paused block");
    for (int i = 2; i <= 1 + BLOCKS_AHEAD; i++) filter_expect(lines[i], consumed, 1, "line after the paused block");

    // A line pending in the SVB for one stream is held, so a second stream skips it
    filter_sequence(104, 6, 8, lines, hits);
    filter_sequence(105, 7, 8, other, other_hits);
    other[1] = pb_top_line_at(106, 40, 1);
    lines[1] = other[1];
    filter_make_resident(lines[0:0]);
    filter_make_resident(lines[2:$]);
    filter_make_resident(other[0:0]);
    filter_make_resident(other[2:$]);
    // The shared line stays out of the L2, so only the bits of the resident lines are cleared
    filter_log(lines, hits, 0);
    filter_log(other, other_hits, 0);
    filter_clear_presence(lines[2:$]);
    filter_clear_presence(other[2:$]);
    rv_hold_reads(PENDING_LATENCY);
    review_read_core(0, start_counts);
    start = env.cycle;
    env.cores[0].push_op(OP_FETCH, lines[0]);
    env.wait_cycles(STREAM_START);
    env.cores[0].push_op(OP_FETCH, other[0]);
    env.wait_cycles(STREAM_START);
    filter_expect(other[1], start, 1, "line pending for another stream");
    for (int i = 2; i <= 1 + BLOCKS_AHEAD; i++) filter_expect(other[i], start, 1, "line after a pending one");
    env.wait_quiet(PENDING_WATCHDOG);
    review_read_core(0, end_counts);
    $display("[test] cycle %0d: pending line: %0d prefetches issued, %0d fabric prefetch reads", env.cycle,
             review_delta(start_counts, end_counts, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED),
             env.ref_model.streams.fabric_prefetches);

    filter_check_allocs(0, 0, "skip rule");
    rv_finish();
  endtask

  // RV-7: a recent fetch line that an InvalidateI took out of the L1-I is streamed again. The
  // review's fix takes the line out of the filter. Interface, section Streams, as written still
  // lets the stream skip it, so this test expects the fix
  task filter_invalidated_line();
    pb_line_addr_t lines[$];
    pb_line_addr_t ahead[$];
    bit hits[$];
    longint start;
    longint fetched;
    filter_bring_up(0);
    filter_sequence(110, 2, 12, lines, hits);
    filter_make_resident(lines);
    filter_log(lines, hits);

    // Core 0 fetches the third line, then core 1 writes it and gives it back to the L2
    fetched = env.cycle;
    env.cores[0].push_op(OP_NEXT_LINE, lines[2]);
    env.wait_quiet(100000);
    env.cores[1].push_op(OP_STORE, lines[2]);
    env.wait_quiet(100000);
    env.cores[1].push_op(OP_EVICT, lines[2]);
    env.wait_quiet(100000);
    if (!filter_invalidated(0, lines[2], fetched, env.cycle)) begin
      fail($sformatf("core 0 received no InvalidateI for line %0h after core 1 wrote it", lines[2]));
      return;
    end
    $display("[test] cycle %0d: line %0h fetched by core 0, written by core 1 and written back", env.cycle,
             lines[2]);

    // The stream from the head reaches the line while it is among core 0's recent fetches
    filter_start(lines[0], start);
    filter_expect(lines[2], start, 1, "recent line invalidated in the L1-I");
    ahead = lines[1:1+BLOCKS_AHEAD];
    foreach (ahead[i]) begin
      env.cores[0].push_op(OP_FETCH, ahead[i]);
      env.wait_quiet(100000);
    end
    expect_streamed(0, ahead, 1, "line after the head");
    filter_check_allocs(0, 0, "invalidated line");
    finish_streaming();
  endtask

  // RV-8: a stream that waits for an SVB entry does not allocate a line the core asked for meanwhile
  task stream_wait_lookup();
    pb_line_addr_t fillers[NUM_BANKS][$];
    bit filler_hits[NUM_BANKS][$];
    pb_line_addr_t target[$];
    bit target_hits[$];
    pb_line_addr_t heads[$];
    longint start;
    longint asked;
    longint first;
    int pending;
    int mark;
    filter_bring_up(1);

    // Eight sequences, one per bank, whose heads are in the L2 and whose other lines are not
    foreach (fillers[bank]) begin
      filter_sequence(120 + bank, bank, 6, fillers[bank], filler_hits[bank]);
      heads.push_back(fillers[bank][0]);
    end
    filter_sequence(130, 2, 10, target, target_hits);
    filter_make_resident(heads);
    filter_make_resident(target);
    // Only the heads of the fillers are in the L2, so their other lines have no L1-I bit to clear
    foreach (fillers[bank]) filter_log(fillers[bank], filler_hits[bank], 0);
    filter_log(target, target_hits);

    // Each stream leaves four prefetches from memory pending in its bank, 32 in all
    rv_hold_reads(PENDING_LATENCY);
    start = env.cycle;
    foreach (heads[i]) begin
      env.cores[0].push_op(OP_FETCH, heads[i]);
      env.wait_cycles(STREAM_START);
    end
    pending = filter_allocs_since(0, start);
    $display("[test] cycle %0d: %0d SVB entries allocated for prefetches from memory", env.cycle, pending);
    if (pending != SVB_BLOCKS) begin
      fail($sformatf("%0d SVB entries pending, %0d needed to make a stream wait", pending, SVB_BLOCKS));
      return;
    end

    // A new stream finds no free entry and waits, then the core asks for its first line
    start = env.cycle;
    env.cores[0].push_op(OP_FETCH, target[0]);
    env.wait_cycles(STREAM_START);
    if (filter_allocs_since(0, start) != 0) begin
      fail($sformatf("a stream allocated %0d SVB entries while every entry was pending",
                     filter_allocs_since(0, start)));
      return;
    end
    asked = env.cycle;
    env.cores[0].push_op(OP_NEXT_LINE, target[1]);
    env.wait_quiet(PENDING_WATCHDOG);
    review_settle();
    $display("[test] cycle %0d: fills of the pending entries back, %0d SVB allocations since the target's head",
             env.cycle, filter_allocs_since(0, start));

    // The line asked for while the stream waited is skipped, and the stream goes on after it
    filter_expect(target[1], asked, 0, "line asked for while its stream waited");
    if (filter_allocated(0, target[2], start, first) != 1)
      fail($sformatf("line %0h after the skipped one allocated %0d times, once expected", target[2],
                     filter_allocated(0, target[2], start, first)));
    filter_check_allocs(0, 0, "stream waiting for an entry");

    // Follow the target on, so that the model judges the blocks of the stream that waited
    mark = env.cores[0].latencies.size();
    for (int i = 2; i < target.size(); i++) begin
      env.cores[0].push_op(OP_FETCH, target[i]);
      env.wait_quiet(100000);
    end
    $display("[test] cycle %0d: %0d of the target's %0d lines after the skipped one streamed", env.cycle,
             streamed_since(0, mark), target.size() - 2);
    rv_finish();
  endtask

  // Bank of the demand and prefetch fills that meet, and their fabric latency
  localparam int OFFER_BANK = 5;
  localparam int OFFER_LATENCY = 120;
  localparam int OFFER_BASELINE_FILLS = 8;
  localparam int OFFER_SEQUENCE = 49;
  // Cycles a demand fill may lose to the fill or data slot taken just before it
  localparam int OFFER_SLACK = 6;
  // Cycles before a demand fill's first beat over which core 0's prefetch lane intake is judged
  localparam int OFFER_SPAN = 16;

  pb_line_addr_t offer_read_line[int];
  longint offer_filled[pb_line_addr_t];
  bit offer_prefetch_beat[longint];

  // Read data at the fabric pins by line, and the cycles in which core 0's prefetch lane took a beat
  task offer_watch();
    fork
      forever begin
        @(negedge env.fab_vif.i_clk);
        if (env.fab_vif.o_fab_req_valid && env.fab_vif.i_fab_req_ready
            && env.fab_vif.o_fab_req.op inside {FREQ_READ_SHARED, FREQ_READ_UNIQUE})
          offer_read_line[int'(env.fab_vif.o_fab_req.id)] = env.fab_vif.o_fab_req.addr;
        if (env.fab_vif.i_fab_din_valid && env.fab_vif.o_fab_din_ready && env.fab_vif.i_fab_din.beat
            && offer_read_line.exists(int'(env.fab_vif.i_fab_din.id)))
          offer_filled[offer_read_line[int'(env.fab_vif.i_fab_din.id)]] = env.cycle + 1;
        if (env.stream_vif.pf_valid[0]) offer_prefetch_beat[env.cycle+1] = 1;
      end
    join_none
  endtask

  // Cycles from a line's last read-data beat at the fabric pins to beat 0 at core 1's pins
  function int offer_fill_latency(pb_line_addr_t addr, output int busy);
    longint first_beat;
    busy = 0;
    first_beat = -1;
    foreach (env.cores[1].latencies[i]) begin
      if (env.cores[1].latencies[i].addr == addr)
        first_beat = env.cores[1].latencies[i].t0 + longint'(env.cores[1].latencies[i].latency);
    end
    if (first_beat < 0 || !offer_filled.exists(addr)) return -1;
    for (longint at = first_beat - longint'(OFFER_SPAN); at < first_beat; at++) busy += int'(offer_prefetch_beat.exists(at));
    return int'(first_beat - offer_filled[addr]);
  endfunction

  // RV-4: demand fills in a bank whose prefetch fills wait for lane room toward core 0. The MSHRs
  // offer demand first, so a demand fill is no later than on an idle bank, give or take a slot
  task demand_offer_first();
    pb_line_addr_t sequences[4][$];
    bit hits[4][$];
    pb_line_addr_t heads[$];
    int baseline;
    int worst;
    int late;
    int saturated;
    int misses;
    filter_bring_up(1);
    offer_watch();
    rv_hold_reads(OFFER_LATENCY);
    cfg.beat_gap_max = 0;

    // Core 1's demand fetch misses to the bank on an idle block
    baseline = 0;
    for (int i = 0; i < OFFER_BASELINE_FILLS; i++) begin
      pb_line_addr_t line;
      int latency;
      int busy;
      line = pb_top_line_at(150, 100 + i, OFFER_BANK);
      env.cores[1].push_op(OP_FETCH, line);
      env.wait_quiet(100000);
      latency = offer_fill_latency(line, busy);
      if (latency < 0) begin
        fail($sformatf("no fill latency measured for line %0h", line));
        return;
      end
      if (latency > baseline) baseline = latency;
    end
    $display("[test] cycle %0d: demand fill to core 1 on an idle bank: %0d cycles at most", env.cycle, baseline);

    // Two sequences in the bank, every third line of them out of the cluster, and two in the others
    for (int k = 0; k < 4; k++) begin
      pb_line_addr_t resident[$];
      for (int i = 0; i < OFFER_SEQUENCE; i++) begin
        int bank;
        bank = k < 2 ? OFFER_BANK : (OFFER_BANK + 1 + (i + k) % (NUM_BANKS - 1)) % NUM_BANKS;
        sequences[k].push_back(pb_top_line_at(140 + k, 40 + i, bank));
        hits[k].push_back(1);
        if (k >= 2 || i % 3 != 2 || i == 0) resident.push_back(sequences[k][i]);
      end
      filter_make_resident(resident);

      // Clear the bits of the resident lines only, because a write would bring the others in
      filter_log(sequences[k], hits[k], 0);
      filter_clear_presence(resident[1:$]);
      heads.push_back(sequences[k][0]);
    end
    foreach (heads[k]) begin
      env.cores[0].push_op(OP_FETCH, heads[k]);
      review_settle();
    end

    // Bursts of SVB hits make the four streams refill at once, one fabric latency apart, so that
    // the prefetch fills of a burst meet the prefetch hits of the next. Core 1's misses to the bank
    // are spread over the same span
    misses = 0;
    for (int position = 1; position + 4 <= OFFER_SEQUENCE; position += 4) begin
      for (int step = 0; step < 4; step++) begin
        foreach (sequences[k]) env.cores[0].push_op(OP_FETCH, sequences[k][position+step]);
      end
      for (int i = 0; i < 6; i++) begin
        env.wait_cycles(OFFER_LATENCY / 6);
        env.cores[1].push_op(OP_FETCH, pb_top_line_at(151 + position, 100 + i, OFFER_BANK));
        misses++;
      end
    end
    env.wait_quiet(100000);

    // Judge every demand fill against the idle one
    worst = 0;
    late = 0;
    saturated = 0;
    for (int position = 1; position + 4 <= OFFER_SEQUENCE; position += 4) begin
      for (int i = 0; i < 6; i++) begin
        pb_line_addr_t line;
        int latency;
        int busy;
        line = pb_top_line_at(151 + position, 100 + i, OFFER_BANK);
        latency = offer_fill_latency(line, busy);
        if (latency < 0) begin
          fail($sformatf("no fill latency measured for line %0h", line));
          continue;
        end
        if (busy >= OFFER_SPAN - 2) saturated++;
        if (latency > worst) worst = latency;
        if (latency > baseline + OFFER_SLACK) begin
          late++;
          if (late <= 4)
            $display("[test] line %0h: demand fill to core 1 after %0d cycles, core 0's prefetch lane busy %0d of the %0d cycles before",
                     line, latency, busy, OFFER_SPAN);
        end
      end
    end
    $display("[test] cycle %0d: %0d demand fills under prefetch load, worst %0d cycles against %0d idle, %0d later than %0d, %0d with core 0's prefetch lane saturated",
             env.cycle, misses, worst, baseline, late, baseline + OFFER_SLACK, saturated);
    if (saturated == 0)
      fail("no demand fill arrived while core 0's prefetch lane was saturated, so the case was not reached");
    if (late != 0)
      fail($sformatf("%0d of %0d demand fills came more than %0d cycles later than on an idle bank", late, misses,
                     OFFER_SLACK));
    rv_finish();
  endtask
