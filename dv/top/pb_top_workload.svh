// Coverage and log traffic on workload traces

typedef class pb_top_tests;

`include "pb_top_classify.svh"
`include "pb_top_stream_probe.svh"

class pb_top_workload;
  localparam real COVERAGE_TARGET = 80.0;
  localparam real DISCARD_LIMIT = 30.0;
  localparam real TRAFFIC_LIMIT = 25.0;
  localparam int REPORT_CYCLES = 20000;
  localparam int TRACE_CYCLES_MAX = 1_500_000;
  localparam int STALL_REPORTS = 5;
  // Share of misses in recurring streams that "Temporal Instruction Fetch Streaming" reports
  // for its server workloads, and the share below which a trace is said to recur far less
  localparam real STUDY_RECURRING = 94.0;
  localparam real RECURRING_LOW = STUDY_RECURRING * 2.0 / 3.0;

  // Each RISC-V program has its own code region, and cores running one program share it
  localparam pb_line_addr_t QUERY_BASE = 40'h00_0020_0000;
  localparam pb_line_addr_t DISPATCH_BASE = 40'h00_0028_0000;
  localparam pb_line_addr_t INTERP_BASE = 40'h00_0030_0000;

  pb_top_tests tests;
  pb_top_env env;
  string name;
  pb_top_classify grammar;
  pb_top_stream_probe probe;

  string trace_file[NUM_CORES];
  pb_line_addr_t trace_base[NUM_CORES];
  int accesses_max;

  // Results of each core
  logic [31:0] counts[NUM_CORES][pb_regs_map_pkg::CORE_COUNT_EVENTS];
  int classes[NUM_CORES][pb_top_classify::CLASSES];
  int streamed[NUM_CORES][pb_top_classify::CLASSES];
  int stream_lengths[NUM_CORES][$];
  int miss_classes[NUM_CORES][$];
  longint notices;
  longint notice_drops;
  longint skips;
  longint index_dropped;

  function new(pb_top_tests owner);
    tests = owner;
    env = owner.env;
    name = owner.name;
    grammar = new();
    probe = new(env);
    if (!$value$plusargs("pb_trace_accesses=%d", accesses_max)) accesses_max = 0;
  endfunction

  static task run_test(pb_top_tests owner);
    pb_top_workload workload;
    workload = new(owner);
    workload.run();
  endtask

  // Pick the traces of each core from the test name
  function bit choose_traces();
    case (name)
      "tc_stream_coverage_callgraph": begin
        foreach (trace_file[core]) begin
          trace_file[core] = $sformatf("dv/cases/callgraph_core%0d.trace", core);
          trace_base[core] = '0;
        end
      end
      "tc_stream_coverage_riscv": begin
        trace_file = '{
            "dv/cases/riscv_query_s1.trace",
            "dv/cases/riscv_dispatch_s1.trace",
            "dv/cases/riscv_interp_s1.trace",
            "dv/cases/riscv_query_s2.trace"
        };
        trace_base = '{QUERY_BASE, DISPATCH_BASE, INTERP_BASE, QUERY_BASE};
      end
      "tc_log_traffic": begin
        trace_file = '{
            "dv/cases/callgraph_core0.trace",
            "dv/cases/callgraph_core1.trace",
            "dv/cases/riscv_query_s1.trace",
            "dv/cases/riscv_dispatch_s1.trace"
        };
        trace_base = '{'0, '0, QUERY_BASE, DISPATCH_BASE};
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  task run();
    string problem;
    problem = grammar.self_check();
    if (problem != "") begin
      tests.fail($sformatf("miss classes by grammar fail their self-check: %s", problem));
      return;
    end
    $display("[workload] miss classes by grammar pass their self-check");
    if (!choose_traces()) begin
      tests.fail($sformatf("no workload named %s", name));
      return;
    end
    tests.boot();
    tests.bring_up_streaming(0);
    env.ref_model.streams.loaded();
    if (!start_traces()) return;
    fork
      probe.run();
    join_none
    wait_traces();
    if (tests.failure != "") return;
    tests.drain(1000000);
    probe.stop();
    env.report_progress("drained");

    // End every streamed block, then read the counters
    tests.apb.maint(MAINT_FLUSH_ALL, 0, 0, 0, 200000);
    env.wait_quiet(20000);
    foreach (env.cores[core]) begin
      for (int e = 0; e < pb_regs_map_pkg::CORE_COUNT_EVENTS; e++) begin
        tests.apb.read_core_count(core, e, counts[core][e]);
      end
    end
    tests.report_presence("workload", notices, notice_drops, skips, index_dropped);
    classify_misses();
    dump_misses();
    report_recurrence();
    report_figures();
  endtask

  // Load each core's trace and start it
  function bit start_traces();
    foreach (env.cores[core]) begin
      pb_line_addr_t trace[$];
      int accesses;
      if (!pb_top_read_trace(trace_file[core], trace) || trace.size() == 0) begin
        tests.fail($sformatf("cannot read the trace %s", trace_file[core]));
        return 0;
      end
      foreach (trace[i]) trace[i] += trace_base[core];
      accesses = (accesses_max > 0 && accesses_max < trace.size()) ? accesses_max : trace.size();
      env.cores[core].start_trace(trace, accesses);
      $display("[workload] core %0d replays %0d of %0d line fetches of %s", core, accesses,
               trace.size(), trace_file[core]);
    end
    return 1;
  endfunction

  // Run until every core has replayed its trace, with a progress line now and then
  task wait_traces();
    longint start;
    longint left_before;
    int stalled;
    start = env.cycle;
    left_before = -1;
    stalled = 0;
    forever begin
      longint left;
      left = 0;
      foreach (env.cores[core]) begin
        if (env.cores[core].trace_left > 0) left += longint'(env.cores[core].trace_left);
      end
      if (left == 0) break;
      if (env.cycle - start > longint'(TRACE_CYCLES_MAX)) begin
        tests.fail($sformatf("traces not replayed after %0d cycles", TRACE_CYCLES_MAX));
        break;
      end

      // Give up on a block that answers nothing, rather than wait for the time-out
      stalled = left == left_before ? stalled + 1 : 0;
      left_before = left;
      if (stalled >= STALL_REPORTS) begin
        tests.fail(
            $sformatf(
            "no line fetch replayed in %0d cycles, %0d left", STALL_REPORTS * REPORT_CYCLES, left));
        break;
      end
      env.wait_cycles(REPORT_CYCLES);
      env.report_progress("workload");
      foreach (env.cores[core]) begin
        $display("[workload] core %0d: %0d line fetches left, %0d misses retired, %0d streamed",
                 core, env.cores[core].trace_left, env.ref_model.misses[core].size(),
                 env.cores[core].streamed_responses);
      end
    end
  endtask

  // Class each core's whole miss sequence, and cross-check with the pairwise classes
  function void classify_misses();
    foreach (env.cores[core]) begin
      int pair_classes [4];
      int pair_streamed[4];
      foreach (classes[core][k]) begin
        classes[core][k]  = 0;
        streamed[core][k] = 0;
      end
      if (!grammar.run(env.ref_model.misses[core])) begin
        tests.fail($sformatf(
                   "core %0d: the grammar classes %0d of %0d misses",
                   core,
                   grammar.classes.size(),
                   env.ref_model.misses[core].size()
                   ));
        continue;
      end
      foreach (grammar.classes[i]) begin
        classes[core][grammar.classes[i]]++;
        if (env.ref_model.miss_hit[core][i]) streamed[core][grammar.classes[i]]++;
      end
      stream_lengths[core] = grammar.repeat_lengths;
      miss_classes[core].delete();
      foreach (grammar.classes[i]) miss_classes[core].push_back(int'(grammar.classes[i]));
      $display(
          "[workload] core %0d: %0d misses, %0d rules: non-repetitive %0d, new %0d, head %0d, opportunity %0d (%0d streamed)",
          core, grammar.classes.size(), grammar.rules_used(),
          classes[core][pb_top_classify::CLASS_NON_REPETITIVE],
          classes[core][pb_top_classify::CLASS_NEW], classes[core][pb_top_classify::CLASS_HEAD],
          classes[core][pb_top_classify::CLASS_OPPORTUNITY],
          streamed[core][pb_top_classify::CLASS_OPPORTUNITY]);
      env.ref_model.classify(core, pair_classes, pair_streamed);
      $display(
          "[workload] core %0d pairwise cross-check: non-repetitive %0d, new %0d, head %0d, opportunity %0d (%0d streamed)",
          core, pair_classes[0], pair_classes[1], pair_classes[2], pair_classes[3],
          pair_streamed[3]);
    end
  endfunction

  // Write each core's miss sequence for the offline classes, when asked
  function void dump_misses();
    string prefix;
    if (!$value$plusargs("pb_miss_dump=%s", prefix)) return;
    foreach (env.cores[core]) begin
      int file;
      string path;
      path = $sformatf("%s_core%0d.misses", prefix, core);
      file = $fopen(path, "w");
      if (file == 0) begin
        tests.fail($sformatf("cannot write %s", path));
        continue;
      end
      $fdisplay(file, "# Miss sequence of core %0d in %s, written by the testbench", core, name);
      foreach (env.ref_model.misses[core][i]) $fdisplay(file, "%h", env.ref_model.misses[core][i]);
      $fclose(file);
      $display("[workload] core %0d: miss sequence written to %s", core, path);
    end
  endfunction

  // Recurrence of each trace as the study measures it: misses that repeat an earlier stream (head
  // and opportunity), and the median length of those streams in misses
  function void recurrence(int cores[$], output real recurring, output real opportunity,
                           output int median);
    longint misses;
    longint repeating;
    longint opportunities;
    int lengths[$];
    misses = 0;
    repeating = 0;
    opportunities = 0;
    foreach (cores[i]) begin
      int core;
      core = cores[i];
      misses += longint'(env.ref_model.misses[core].size());
      repeating += longint'(classes[core][pb_top_classify::CLASS_HEAD]) +
          longint'(classes[core][pb_top_classify::CLASS_OPPORTUNITY]);
      opportunities += longint'(classes[core][pb_top_classify::CLASS_OPPORTUNITY]);
      foreach (stream_lengths[core][j]) lengths.push_back(stream_lengths[core][j]);
    end
    lengths.sort();
    recurring = percent(repeating, misses);
    opportunity = percent(opportunities, misses);
    median = lengths.size() == 0 ? 0 : lengths[lengths.size()/2];
  endfunction

  // Print the recurrence of each trace source beside the study's
  function void report_recurrence();
    string sources[$];
    foreach (trace_file[core]) begin
      bit known;
      known = 0;
      foreach (sources[i]) known |= sources[i] == trace_file[core];
      if (!known) sources.push_back(trace_file[core]);
    end
    foreach (sources[i]) begin
      int cores[$];
      real recurring;
      real opportunity;
      int median;
      foreach (trace_file[core]) if (trace_file[core] == sources[i]) cores.push_back(core);
      recurrence(cores, recurring, opportunity, median);
      $display(
          "FIGURE recurrence %s: %0.1f %% of misses repeat an earlier stream, %0.1f %% opportunity, median stream %0d misses (study: %0.0f %% in recurring streams)%s",
          sources[i], recurring, opportunity, median, STUDY_RECURRING,
          (recurring < RECURRING_LOW || median < BLOCKS_AHEAD) ?
          ", far below the study's recurrence" : "");
    end
  endfunction

  function real percent(longint part, longint whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  // Figures over all cores, each core's own on a line before them
  function void report_figures();
    longint opportunity;
    longint opportunity_streamed;
    longint misses;
    longint discarded;
    longint fetches;
    longint log_lines;
    longint log_writes;
    real coverage;
    real discards;
    real traffic;
    longint issued_total;
    longint ended_total;
    issued_total = 0;
    ended_total = 0;
    opportunity = 0;
    opportunity_streamed = 0;
    misses = 0;
    discarded = 0;
    fetches = 0;
    log_lines = 0;
    log_writes = 0;
    foreach (env.cores[core]) begin
      longint core_log;
      longint issued;
      longint ended;
      core_log = longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_LOG_READ])
          + longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_LOG_WRITE]);
      issued = longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED]);
      ended = longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED])
          + longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED])
          + longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED])
          + longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED]);
      $display(
          "[workload] core %0d: %0.1f%% of %0d opportunity misses streamed, %0d blocks discarded over %0d misses, %0d log lines over %0d fetches, %0d streams, %0d prefetches",
          core, percent(longint'(streamed[core][pb_top_classify::CLASS_OPPORTUNITY]),
                        longint'(classes[core][pb_top_classify::CLASS_OPPORTUNITY])),
          classes[core][pb_top_classify::CLASS_OPPORTUNITY],
          counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED],
          env.ref_model.misses[core].size(), core_log, env.cores[core].fetches_sent,
          counts[core][pb_regs_map_pkg::CORE_COUNT_STREAM_ALLOC], issued);
      issued_total += issued;
      ended_total += ended;
      if (skips == 0 ? issued != ended : issued < ended)
        tests.fail($sformatf(
                   "core %0d issued %0d prefetches, but %0d blocks ended", core, issued, ended));
      if (longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_FETCH]) != longint'(env.cores[core].fetches_sent))
        tests.fail($sformatf(
                   "core %0d FETCH counter %0d, %0d fetches sent",
                   core,
                   counts[core][pb_regs_map_pkg::CORE_COUNT_FETCH],
                   env.cores[core].fetches_sent
                   ));
      opportunity += longint'(classes[core][pb_top_classify::CLASS_OPPORTUNITY]);
      opportunity_streamed += longint'(streamed[core][pb_top_classify::CLASS_OPPORTUNITY]);
      misses += longint'(env.ref_model.misses[core].size());
      discarded += longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED]);
      fetches += longint'(env.cores[core].fetches_sent);
      log_lines += core_log;
      log_writes += longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_LOG_WRITE]);
    end

    // Skips are the fifth ending, counted by the banks
    if (issued_total > ended_total + skips)
      tests.fail($sformatf("%0d prefetches issued, %0d blocks ended and %0d skipped", issued_total,
                           ended_total, skips));

    // A figure without its denominator cannot be measured, which fails the test
    if (opportunity == 0 || misses == 0 || fetches == 0) begin
      tests.fail($sformatf(
                 "nothing to measure: %0d opportunity misses, %0d misses, %0d fetches",
                 opportunity,
                 misses,
                 fetches
                 ));
      return;
    end
    coverage = percent(opportunity_streamed, opportunity);
    discards = percent(discarded, misses);
    traffic  = percent(log_lines, fetches);
    probe.report(misses);
    foreach (env.cores[core]) begin
      probe.report_losses(core, miss_classes[core], int'(pb_top_classify::CLASS_OPPORTUNITY));
    end
    probe.print_losses(opportunity);
    foreach (env.cores[core]) begin
      $display("FIGURE pointers_lost core %0d: %0d pointers lost before they started a stream", core,
               counts[core][pb_regs_map_pkg::CORE_COUNT_POINTER_LOST]);
    end
    $display("FIGURE coverage_opportunity %0.1f %% target >= %0.0f", coverage, COVERAGE_TARGET);
    $display("FIGURE discards %0.1f %% target < %0.0f", discards, DISCARD_LIMIT);
    $display("FIGURE log_traffic %0.1f %% target < %0.0f", traffic, TRAFFIC_LIMIT);
    $display(
        "[workload] %0d opportunity misses of %0d, %0d streamed, %0d blocks discarded, %0d log lines over %0d fetches",
        opportunity, misses, opportunity_streamed, discarded, log_lines, fetches);

    // Figures of a run in which nothing was logged or streamed measure nothing
    if (log_writes == 0 || opportunity_streamed == 0) begin
      tests.fail($sformatf(
                 "%0d log lines written and %0d opportunity misses streamed, so no figure was measured",
                 log_writes,
                 opportunity_streamed
                 ));
      return;
    end
    if (name == "tc_log_traffic") begin
      if (traffic >= TRAFFIC_LIMIT)
        tests.fail($sformatf(
                   "log reads and writes are %0.1f%% of fetch traffic, limit %0.0f%%",
                   traffic,
                   TRAFFIC_LIMIT
                   ));
    end else begin
      if (coverage < COVERAGE_TARGET)
        tests.fail($sformatf(
                   "the SVB served %0.1f%% of opportunity misses, target %0.0f%%",
                   coverage,
                   COVERAGE_TARGET
                   ));
      if (discards >= DISCARD_LIMIT)
        tests.fail($sformatf(
                   "discards are %0.1f%% of fetch misses, limit %0.0f%%", discards, DISCARD_LIMIT));
    end
  endfunction
endclass
