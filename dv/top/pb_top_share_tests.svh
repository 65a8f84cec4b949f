  // Share lookup tests of the top-level testbench, part of pb_top_tests

  // Cycles between retire reports, so that every index update is written
  localparam int SHARE_REPORT_GAP = 8;
  // Cycles after the last report for the log writes to be acknowledged
  localparam int SHARE_SETTLE = 250;
  // Cycles a stream may take to walk its log after the block has gone quiet, polled in steps
  localparam int SHARE_WALK_MAX = 8000;
  localparam int SHARE_WALK_POLL = 50;
  localparam int SHARE_WALK_SETTLE = 120;
  // Cycles for the prefetches of a stream to fill the SVB before the core asks for their lines
  localparam int SHARE_FILL_WAIT = 600;
  // Log lines never written before the rounds that meet a busy bank, loads of the other cores in
  // each round, cycles for their traffic to build up, and cycles from the last report to the fetch
  localparam int SHARE_FLIGHT_BASE = 601;
  localparam int SHARE_BUSY_LOADS = 150;
  localparam int SHARE_BUSY_RAMP = 200;
  localparam int SHARE_FLIGHT_DELAY = 6;
  // Ways the cores' own misses fill, so that a grow flushes none of the lines the test logs
  localparam pb_way_mask_t SHARE_DATA_WAYS = pb_way_mask_t'((1 << (NUM_WAYS - 2)) - 1);

  typedef longint share_counts_t[pb_regs_map_pkg::CORE_COUNT_EVENTS];

  // Log line and slot of the newest entry of a line, which its index pointer names
  typedef struct {
    int core;
    int log_line;
    int slot;
  } share_ptr_t;

  // What the specification makes of one pointer
  typedef struct {
    int owner;
    int offset;
    int pack;
    bit wrapped;
    bit readable;
    int reads;
    int entries;
    int range;
    int check;
  } share_expect_t;

  // Software view of the logs: shares, enables, log ways and the entries of each writer since it
  // last started at its share's first line
  int share_base_of[NUM_CORES];
  int share_lines_of[NUM_CORES];
  bit share_log_on[NUM_CORES];
  int share_entries[NUM_CORES];
  int share_ways;
  share_ptr_t share_ptr[pb_line_addr_t];
  int share_next_line;
  int share_probes;
  int share_unacked;
  share_counts_t share_start_counts;
  longint share_start_skips;

  // Tests of this group
  function bit share_test(string test_name);
    return test_name inside {"tc_stream_share_bounds", "tc_stream_share_capacity"};
  endfunction

  // Dispatch within the group
  task run_share_test();
    case (name)
      "tc_stream_share_bounds": share_bounds();
      "tc_stream_share_capacity": share_capacity();
      default: fail($sformatf("no share test named %s", name));
    endcase
  endtask

  // Logs on two ways and the given shares, with the cores' misses kept out of the log ways
  task share_bring_up(int bases[NUM_CORES], int lines[NUM_CORES], bit log_on[NUM_CORES],
                      bit stream_on[NUM_CORES]);
    pb_way_mask_t masks[NUM_CORES];
    foreach (masks[core]) begin
      masks[core] = SHARE_DATA_WAYS;
      cfg.log_en[core] = log_on[core];
      cfg.stream_en[core] = stream_on[core];
      share_base_of[core] = bases[core];
      share_lines_of[core] = lines[core];
      share_log_on[core] = log_on[core];
      share_entries[core] = 0;
    end
    share_ways = 2;
    apb.bring_up(masks, 2, bases, lines, log_on, stream_on, 0);
    env.ref_model.streams.set_log_ways(2);
    foreach (masks[core]) begin
      env.ref_model.streams.set_share(core, bases[core], lines[core]);
      env.ref_model.streams.set_log_en(core, log_on[core]);
      env.ref_model.streams.set_stream_en(core, stream_on[core], env.cycle);
    end
    env.ref_model.streams.mem_fill = 0;
    $display("[test] cycle %0d: logs on two ways of %0d lines, shares %0d+%0d %0d+%0d %0d+%0d %0d+%0d",
             env.cycle, LOG_LINES_PER_WAY, bases[0], lines[0], bases[1], lines[1], bases[2], lines[2],
             bases[3], lines[3]);
  endtask

  // A new share restarts the core's writer at its first line with lap bit 0
  task share_move(int core, int base, int lines);
    program_share(core, base, lines);
    share_base_of[core] = base;
    share_lines_of[core] = lines;
    share_entries[core] = 0;
    $display("[test] cycle %0d: core %0d share moved to %0d lines at %0d", env.cycle, core, lines, base);
  endtask

  // Resize the logs, and restart the writer of a core whose share fits again
  task share_resize(bit grow);
    bit fitted[NUM_CORES];
    foreach (fitted[core]) fitted[core] = share_fits(core);
    resize_logs(grow);
    share_ways += grow ? 1 : -1;
    if (env.ref_model.streams.log_ways != share_ways)
      fail($sformatf("LOG_STATUS.WAYS reads %0d after the resize, %0d expected", env.ref_model.streams.log_ways,
                     share_ways));
    foreach (fitted[core]) if (share_fits(core) && !fitted[core]) share_entries[core] = 0;
  endtask

  function bit share_fits(int core);
    return share_lines_of[core] > 0 && share_base_of[core] + share_lines_of[core] <= share_ways * LOG_LINES_PER_WAY;
  endfunction

  // Fresh lines, each fetched once by the core, so that it sits in the L2 and in the core's L1-I
  // and the banks skip every prefetch of it for that core. A step of NUM_BANKS keeps them in one bank
  task share_fresh_lines(int core, int count, ref pb_line_addr_t lines[$], input int step = 1);
    lines.delete();
    share_next_line += (step - share_next_line % step) % step;
    for (int i = 0; i < count; i++) begin
      lines.push_back(pb_top_addr(code_base, share_next_line));
      share_next_line += step;
      env.cores[core].push_op(OP_FETCH, lines[$]);
    end
    env.wait_quiet(100000);
  endtask

  // Retire reports of lines with the hit bit set, spaced so that every index update is written,
  // the log line and slot of each, and the cycle of the last report
  task share_report(int core, pb_line_addr_t lines[$], output longint last);
    longint ready;
    ready = env.cycle + 2;
    last = ready;
    foreach (lines[i]) begin
      pb_top_core::retire_job_t job;
      share_ptr_t ptr;
      int seq;
      job.addr  = lines[i];
      job.hit   = 1;
      job.ready = ready;
      env.cores[core].retire_q.push_back(job);
      last = ready;
      ready += longint'(SHARE_REPORT_GAP);
      seq = share_entries[core];
      share_entries[core]++;
      ptr.core = core;
      ptr.log_line = share_base_of[core] + (seq / LOG_ENTRIES_PER_LINE) % share_lines_of[core];
      ptr.slot = seq % LOG_ENTRIES_PER_LINE;
      share_ptr[lines[i]] = ptr;
    end
  endtask

  // Log fresh lines and wait until their log lines are acknowledged
  task share_log(int core, int count, ref pb_line_addr_t lines[$]);
    longint last;
    share_fresh_lines(core, count, lines);
    share_report(core, lines, last);
    env.wait_quiet(100000);
    env.wait_cycles(SHARE_SETTLE);
    $display("[test] cycle %0d: core %0d logged %0d entries, %0d since its writer started at line %0d",
             env.cycle, core, count, share_entries[core], share_base_of[core]);
    if (env.ref_model.streams.current_epoch(core).addr.size() != share_entries[core])
      fail($sformatf("core %0d: the stream model holds %0d entries of the log, the test %0d", core,
                     env.ref_model.streams.current_epoch(core).addr.size(), share_entries[core]));
  endtask

  // The lowest-numbered core whose share holds the pointer's line owns it, and that core's window
  // decides whether the line is readable. A quiet writer has every line it sent acknowledged, so
  // the only line in flight is the one it packs. A stream that starts walks on from the slot after
  // the pointer through the share, wrapping at its end, until the line it needs is not readable
  function share_expect_t share_expect(share_ptr_t ptr, bit match);
    share_expect_t exp;
    int lines;
    exp.owner = -1;
    exp.offset = 0;
    exp.pack = 0;
    exp.wrapped = 0;
    exp.readable = 0;
    exp.reads = 0;
    exp.entries = 0;
    exp.range = 1;
    exp.check = 0;
    for (int core = NUM_CORES - 1; core >= 0; core--) begin
      if (share_lines_of[core] > 0 && ptr.log_line >= share_base_of[core]
          && ptr.log_line < share_base_of[core] + share_lines_of[core]) begin
        exp.owner = core;
      end
    end
    if (exp.owner < 0) return exp;
    lines = share_lines_of[exp.owner];
    exp.offset = ptr.log_line - share_base_of[exp.owner];
    exp.pack = (share_entries[exp.owner] / LOG_ENTRIES_PER_LINE) % lines;
    exp.wrapped = share_entries[exp.owner] / LOG_ENTRIES_PER_LINE >= lines;
    exp.readable = share_log_on[exp.owner] && share_fits(exp.owner) && exp.offset != exp.pack
        && (exp.wrapped || exp.offset < exp.pack);
    if (!exp.readable) return exp;
    exp.reads = 1;
    if (!match) begin
      exp.range = 0;
      exp.check = 1;
      return exp;
    end
    exp.reads += (exp.pack - exp.offset - 1 + lines) % lines;
    exp.entries = LOG_ENTRIES_PER_LINE - 1 - ptr.slot + LOG_ENTRIES_PER_LINE * (exp.reads - 1);
    return exp;
  endfunction

  task share_read_counts(int core, output share_counts_t counts);
    for (int e = 0; e < pb_regs_map_pkg::CORE_COUNT_EVENTS; e++) read_count(core, e, counts[e]);
  endtask

  function longint share_ends(share_counts_t counts);
    return counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK] + counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_BAD]
        + counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_ORDER] + counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE];
  endfunction

  // Wait until a stream of the core has ended since the counts, and a while longer
  task share_wait_end(int core, share_counts_t start_counts);
    for (int waited = 0; waited < SHARE_WALK_MAX; waited += SHARE_WALK_POLL) begin
      longint value;
      longint ends;
      ends = 0;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK, value);
      ends += value;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_BAD, value);
      ends += value;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_ORDER, value);
      ends += value;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE, value);
      ends += value;
      if (ends > share_ends(start_counts)) break;
      env.wait_cycles(SHARE_WALK_POLL);
    end
    env.wait_cycles(SHARE_WALK_SETTLE);
  endtask

  function void share_compare(string what, string item, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s: %s %0d, expected %0d", what, item, seen, expected));
  endfunction

  // A demand fetch of a logged line by the core starts a stream from its pointer. The counters must
  // show what the specification makes of the pointer: a stream allocated, ended at once by the
  // range rule without a log read when the line is not readable, ended by the entry check after one
  // read when the entry there is another line, or else walked to the first line it cannot read,
  // every entry on the way issued or skipped. The banks skip every prefetch of a line that the core
  // holds
  task share_probe(int core, pb_line_addr_t addr, bit match, string what);
    pb_line_addr_t served[$];
    share_snapshot(core);
    share_start(core, addr, match, what, served, 0);
  endtask

  // The same, with lines that the core no longer holds. It asks for them once the stream has had
  // time to fill them, and each must come from the SVB
  task share_probe_served(int core, pb_line_addr_t addr, string what, pb_line_addr_t served[$]);
    share_snapshot(core);
    share_start(core, addr, 1, what, served, 0);
  endtask

  // Counters before a start
  task share_snapshot(int core);
    share_read_counts(core, share_start_counts);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, share_start_skips);
  endtask

  // Start a stream and check it against the counters of the last snapshot. A line in flight may
  // still wait for its acknowledgment when the lookup judges it, and the stream then ends at once
  task share_start(int core, pb_line_addr_t addr, bit match, string what, pb_line_addr_t served[$],
                   bit in_flight);
    share_expect_t exp;
    share_counts_t start_counts;
    share_counts_t end_counts;
    longint skips_before;
    longint skips_after;
    longint issued;
    longint walked;
    string label;
    int mark;
    start_counts = share_start_counts;
    skips_before = share_start_skips;
    share_probes++;
    label = $sformatf("core %0d probe %0d (%s)", core, share_probes, what);
    if (!share_ptr.exists(addr)) begin
      fail($sformatf("%s: line %0h was never logged", label, addr));
      return;
    end
    exp = share_expect(share_ptr[addr], match);
    $display("[test] cycle %0d: %s: line %0h, pointer to log line %0d slot %0d, owner core %0d at offset %0d, pack %0d%s, %s",
             env.cycle, label, addr, share_ptr[addr].log_line, share_ptr[addr].slot, exp.owner, exp.offset,
             exp.pack, exp.wrapped ? " wrapped" : "", !exp.readable ? "not readable"
             : exp.check != 0 ? "another entry there" : $sformatf("%0d lines to read, %0d entries to walk",
                                                             exp.reads, exp.entries));

    // Start the stream, then ask for the lines it must serve
    mark = env.cores[core].latencies.size();
    env.cores[core].push_op(OP_FETCH, addr);
    env.wait_quiet(100000);
    if (served.size() > 0) env.wait_cycles(SHARE_FILL_WAIT);
    foreach (served[i]) begin
      env.cores[core].push_op(OP_FETCH, served[i]);
      env.wait_quiet(100000);
    end
    share_wait_end(core, start_counts);
    share_read_counts(core, end_counts);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips_after);

    // Check that the fetch hit the L2 unstreamed and that the served lines came from the SVB
    if (env.cores[core].latencies.size() != mark + 1 + served.size()) begin
      fail($sformatf("%s: %0d fetches answered, %0d sent", label, env.cores[core].latencies.size() - mark,
                     1 + served.size()));
      return;
    end
    if (env.cores[core].latencies[mark].streamed || env.cores[core].latencies[mark].fabric_read)
      fail($sformatf("%s: the fetch of line %0h was %s", label, addr,
                     env.cores[core].latencies[mark].streamed ? "streamed" : "read from the fabric"));
    expect_streamed(core, served, 1, label);

    // Take a stream that read nothing on a line in flight as one that met the line unacknowledged
    if (in_flight && exp.readable
        && end_counts[pb_regs_map_pkg::CORE_COUNT_LOG_READ] == start_counts[pb_regs_map_pkg::CORE_COUNT_LOG_READ]) begin
      exp.readable = 0;
      exp.reads = 0;
      exp.entries = 0;
      exp.range = 1;
      share_unacked++;
      $display("[test] cycle %0d: %s: the lookup met the line before its acknowledgment", env.cycle, label);
    end

    // Compare the stream's counters with the rules
    issued = end_counts[pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED] - start_counts[pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED];
    walked = issued + end_counts[pb_regs_map_pkg::CORE_COUNT_PREFETCH_SKIPPED]
        - start_counts[pb_regs_map_pkg::CORE_COUNT_PREFETCH_SKIPPED];
    $display("[test] cycle %0d: %s: %0d streams, %0d ended by range, %0d by check, %0d log reads, %0d prefetches issued, %0d entries walked, %0d skipped by the banks",
             env.cycle, label,
             end_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC] - start_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC],
             end_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE] - start_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE],
             end_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK] - start_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK],
             end_counts[pb_regs_map_pkg::CORE_COUNT_LOG_READ] - start_counts[pb_regs_map_pkg::CORE_COUNT_LOG_READ],
             issued, walked, skips_after - skips_before);
    share_compare(label, "streams allocated",
                  end_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC] - start_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC], 1);
    share_compare(label, "streams ended by range",
                  end_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE] - start_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_RANGE],
                  longint'(exp.range));
    share_compare(label, "streams ended by the entry check",
                  end_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK] - start_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_CHECK],
                  longint'(exp.check));
    share_compare(label, "streams ended by order",
                  end_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_ORDER] - start_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_ORDER], 0);
    share_compare(label, "streams ended by a bad line",
                  end_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_BAD] - start_counts[pb_regs_map_pkg::CORE_COUNT_STREAM_END_BAD], 0);
    share_compare(label, "log reads",
                  end_counts[pb_regs_map_pkg::CORE_COUNT_LOG_READ] - start_counts[pb_regs_map_pkg::CORE_COUNT_LOG_READ], longint'(exp.reads));
    share_compare(label, "bad log lines",
                  end_counts[pb_regs_map_pkg::CORE_COUNT_LOG_BAD] - start_counts[pb_regs_map_pkg::CORE_COUNT_LOG_BAD], 0);
    share_compare(label, "entries walked", walked, longint'(exp.entries));
    share_compare(label, "blocks consumed",
                  end_counts[pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED] - start_counts[pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED],
                  longint'(served.size()));
    share_compare(label, "prefetches skipped by the banks", skips_after - skips_before, issued - longint'(served.size()));
  endtask

  // Every prefetch issued since reset was skipped by a bank, and no streamed block ended
  task share_check_skips();
    longint issued;
    longint ended;
    longint skips;
    issued = 0;
    ended = 0;
    foreach (env.cores[core]) begin
      longint value;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED, value);
      issued += value;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED, value);
      ended += value;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED, value);
      ended += value;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED, value);
      ended += value;
      read_count(core, pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED, value);
      ended += value;
    end
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips);
    $display("[test] cycle %0d: %0d prefetches issued, %0d skipped by the banks, %0d blocks ended",
             env.cycle, issued, skips, ended);
    if (issued != skips || ended != 0)
      fail($sformatf("%0d prefetches issued, %0d skipped by the banks and %0d blocks ended", issued, skips,
                     ended));
  endtask

  // Record of the error log: exactly the reports given, the first of them recorded
  task share_check_errors(int count, pb_err_kind_e kind, int core);
    logic [31:0] value;
    logic [31:0] info;
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, value);
    apb.read(pb_regs_map_pkg::REG_ERR_INFO, info);
    $display("[test] cycle %0d: %0d errors reported", env.cycle, value);
    if (int'(value) != count) begin
      fail($sformatf("%0d errors reported, %0d expected, the first of kind %0d", value, count,
                     info[pb_regs_map_pkg::ERR_INFO_KIND_LSB+:pb_regs_map_pkg::ERR_INFO_KIND_W]));
      return;
    end
    if (count == 0) return;
    if (info[pb_regs_map_pkg::ERR_INFO_KIND_LSB+:pb_regs_map_pkg::ERR_INFO_KIND_W] != kind
        || int'(info[pb_regs_map_pkg::ERR_INFO_CORE_LSB+:pb_regs_map_pkg::ERR_INFO_CORE_W]) != core)
      fail($sformatf("error record %08h, expected kind %s of core %0d", info, kind.name(), core));
  endtask

  // Pointers at the first and last lines of a share, at its end and wrap, inside and outside the
  // writer's window before and after the wrap, after the share is moved, and into shares of three
  // cores that meet or overlap
  task share_bounds();
    int bases[NUM_CORES];
    int lines[NUM_CORES];
    bit log_on[NUM_CORES];
    bit stream_on[NUM_CORES];
    pb_line_addr_t first[$];
    pb_line_addr_t more[$];
    pb_line_addr_t lap[$];
    pb_line_addr_t again[$];
    pb_line_addr_t moved[$];
    pb_line_addr_t log_0[$];
    pb_line_addr_t log_1[$];
    pb_line_addr_t log_2[$];
    pb_line_addr_t seq[$];
    pb_line_addr_t served[$];
    pb_line_addr_t none[$];
    boot();
    bases = '{37, 300, 310, 320};
    lines = '{5, 4, 4, 4};
    log_on = '{1, 1, 1, 0};
    stream_on = '{1, 1, 1, 0};
    share_bring_up(bases, lines, log_on, stream_on);

    // Write three lines and pack a fourth, then start in the first, the last written and the packed one
    share_log(0, 36, first);
    share_probe(0, first[0], 1, "first line of the share");
    share_probe(0, first[35], 1, "last slot of the last written line");
    share_log(0, 5, more);
    seq = {first, more};
    share_probe(0, seq[38], 1, "line being packed");
    share_probe(0, seq[17], 1, "middle line");

    // Fill the share, so that the writer stands at its first line with nothing packed
    share_log(0, 19, more);
    seq = {seq, more};
    share_probe(0, seq[54], 1, "last line, writer back at the first");
    share_probe(0, seq[40], 1, "line before the last");
    share_probe(0, seq[2], 1, "first line, writer packing it again");

    // Fill the first line on the second lap, so that the writer packs the second
    share_log(0, 19, lap);
    seq = {seq, lap};
    share_probe(0, seq[56], 1, "last line across the wrap");
    share_probe(0, seq[59], 1, "last slot of the share");
    share_probe(0, seq[66], 1, "first line of the second lap");
    share_probe(0, seq[5], 0, "first line, entry of the first lap");
    share_probe(0, seq[14], 1, "second line, packed again");
    share_probe(0, seq[26], 1, "third line, through the wrap");

    // Take the lines after the wrap out of core 0's L1-I, so that the stream fills them into the SVB
    for (int i = 60; i < 64; i++) served.push_back(seq[i]);
    foreach (served[i]) env.cores[1].push_op(OP_STORE, served[i]);
    env.wait_quiet(100000);
    foreach (served[i]) env.cores[1].push_op(OP_EVICT, served[i]);
    env.wait_quiet(100000);
    share_probe_served(0, seq[57], "last line, the second lap served from the SVB", served);

    // Lengthen the share at the same base, which restarts the writer and leaves the old lines unreadable
    share_move(0, 37, 6);
    share_probe(0, seq[26], 1, "old line past the new writer");
    share_log(0, 15, again);
    share_probe(0, seq[45], 1, "old line past the new writer's packed line");
    share_probe(0, seq[66], 0, "old entry in the rewritten first line");
    share_probe(0, again[3], 1, "first line of the new writer");

    // Move the share up by one line, off the first old line
    share_move(0, 38, 6);
    share_probe(0, again[5], 1, "line below the moved share");
    share_log(0, 30, moved);
    share_probe(0, moved[20], 1, "second line of the moved share");
    share_probe(0, seq[14], 0, "old entry in the moved share's first line");

    // Place core 2's share just below core 0's, and core 1's over the top half of core 0's
    share_move(2, 147, 3);
    share_move(0, 150, 6);
    share_move(1, 153, 8);
    share_log(2, 52, log_2);
    share_log(1, 64, log_1);
    share_log(0, 50, log_0);
    share_probe(2, log_2[30], 1, "last line below the next share, through the wrap");
    share_probe(0, log_0[0], 1, "first line above the share below");
    share_probe(1, log_1[5], 0, "overlap, line rewritten by the lower core");
    share_probe(1, log_1[14], 1, "overlap, the lower core's packed line");
    share_probe(1, log_1[29], 1, "overlap, past the lower core's writer");
    share_probe(1, log_1[38], 1, "first line above the lower core's share");
    share_probe(0, log_0[47], 1, "overlap, the lower core's last written line");

    // Move core 0 to lines never written since reset, and start a stream on each line it fills
    // while the other cores keep the bank of the line busy, so that its write waits unacknowledged
    share_move(0, SHARE_FLIGHT_BASE, 4);
    for (int round = 0; round < 3; round++) begin
      pb_line_addr_t filled[$];
      longint last;
      int bank;
      bank = int'(pb_log_bank(pb_log_line_t'(SHARE_FLIGHT_BASE + round)));
      share_fresh_lines(0, LOG_ENTRIES_PER_LINE, filled, NUM_BANKS);
      review_busy_bank(pb_top_line_at(0, 0, bank), 0, SHARE_BUSY_LOADS);
      env.wait_cycles(SHARE_BUSY_RAMP);
      share_snapshot(0);
      share_report(0, filled, last);
      while (env.cycle < last + longint'(SHARE_FLIGHT_DELAY)) env.wait_cycles(1);
      share_start(0, filled[LOG_ENTRIES_PER_LINE / 2], 1, $sformatf("line just filled in busy bank %0d", bank), none,
                  1);
      share_probe(0, filled[LOG_ENTRIES_PER_LINE / 2 + 1], 1, "the same line once acknowledged");
    end
    $display("[test] cycle %0d: %0d pointers probed, %0d lines met before their acknowledgment", env.cycle,
             share_probes, share_unacked);
    if (share_unacked == 0) fail("no stream met a log line before its acknowledgment");
    finish_streaming();
    check_no_errors();
  endtask

  // Shares that end at the capacity of two log ways and of one, across a shrink and a grow
  task share_capacity();
    int bases[NUM_CORES];
    int lines[NUM_CORES];
    bit log_on[NUM_CORES];
    bit stream_on[NUM_CORES];
    pb_line_addr_t top[$];
    pb_line_addr_t middle[$];
    pb_line_addr_t fresh[$];
    logic [31:0] status;
    boot();
    bases = '{32, LOG_LINES_PER_WAY - 4, 2 * LOG_LINES_PER_WAY - 4, 64};
    lines = '{4, 4, 4, 4};
    log_on = '{1, 1, 1, 0};
    stream_on = '{0, 1, 1, 0};
    share_bring_up(bases, lines, log_on, stream_on);

    // Wrap both shares, so that each writer packs its second line
    share_log(2, 65, top);
    share_log(1, 65, middle);
    share_probe(2, top[40], 1, "last line of the capacity, through the wrap");
    share_probe(2, top[47], 1, "last slot of the capacity");
    share_probe(2, top[13], 1, "packed line of a share at the capacity");
    share_probe(1, middle[45], 1, "last line of the first log way, through the wrap");

    // Shrink to one log way, which core 1's share fits exactly and core 2's no longer fits
    share_resize(0);
    log_check_fit();
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, status);
    if (!status[pb_regs_map_pkg::ERR_IRQ_STATUS_LOG_SHARE_LSB])
      fail("core 2 kept its share past the capacity without a LOG_SHARE report");
    share_probe(2, top[26], 1, "share past the capacity");
    share_probe(1, middle[27], 1, "share ending at the capacity");

    // Grow to two log ways again, so that core 2's writer starts afresh
    share_resize(1);
    log_check_fit();
    share_probe(2, top[15], 1, "old line after the grow");
    share_log(2, 27, fresh);
    share_probe(2, fresh[4], 1, "first line after the grow");
    share_probe(2, top[41], 1, "old last line after the grow");
    share_probe(1, middle[50], 1, "first line of the second lap");
    $display("[test] cycle %0d: %0d pointers probed", env.cycle, share_probes);

    // Check that every prefetch ended as a skip, since each was of a line its core held
    drain();
    share_check_skips();
    judge_predictions();
    share_check_errors(1, ERR_LOG_SHARE, 2);
  endtask
