  // Bank queue storms of the top-level testbench, part of pb_top_tests

  localparam int QUEUE_STORM_BANK = 0;
  localparam int QUEUE_STORM_CYCLES = 16000;
  localparam int QUEUE_STORM_ACCESSES = 60000;
  // A request unanswered this long has hung, far beyond the longest throttle below
  localparam int QUEUE_STORM_WATCHDOG = 10000;
  localparam int QUEUE_STORM_GAP_MIN = 20;
  localparam int QUEUE_STORM_GAP_MAX = 120;
  localparam int QUEUE_STORM_OPS_MAX = 24;
  localparam int QUEUE_STORM_OPEN_MIN = 150;
  localparam int QUEUE_STORM_OPEN_MAX = 700;
  localparam int QUEUE_STORM_HELD_MIN = 60;
  localparam int QUEUE_STORM_HELD_MAX = 500;

  // Queue fill of the stormed bank, sampled every cycle of the storm
  bit storm_running;
  longint storm_fetch_full[NUM_CORES];
  int storm_fetch_most[NUM_CORES];
  longint storm_low_deep[NUM_CORES];
  int storm_low_most[NUM_CORES];
  int storm_throttles;
  longint storm_held_cycles;
  int storm_bursts[4];

  // Tests of this group
  function bit bank_test(string test_name);
    return test_name inside {"tc_bank_queue_storm", "tc_bank_queue_storm_hot"};
  endfunction

  // Dispatch within the group
  task run_bank_test();
    case (name)
      "tc_bank_queue_storm": bank_queue_storm(0);
      "tc_bank_queue_storm_hot": bank_queue_storm(1);
      default: fail($sformatf("no bank queue test named %s", name));
    endcase
  endtask

  // A line of the stormed bank
  function pb_line_addr_t storm_line(int tag, int set);
    return pb_top_line_at(tag, set, QUEUE_STORM_BANK);
  endfunction

  // Move a code line into the stormed bank. Lines one apart become NUM_BANKS apart, so the
  // functions still share L1-I sets and miss against each other
  function pb_line_addr_t storm_code(pb_line_addr_t addr);
    return code_base + (addr - code_base) * pb_line_addr_t'(NUM_BANKS) + pb_line_addr_t'(QUEUE_STORM_BANK);
  endfunction

  // Count the fetches and low entries that wait in the stormed bank, every cycle
  task storm_watch_queues();
    while (storm_running) begin
      env.wait_cycles(1);
      foreach (env.cores[core]) begin
        int fetches;
        int low;
        fetches = bank_stats().in_queue[QUEUE_STORM_BANK][core].size();
        low = bank_stats().low_waiting[QUEUE_STORM_BANK][core].size();
        if (fetches >= FETCH_QUEUE_DEPTH) storm_fetch_full[core]++;
        if (fetches > storm_fetch_most[core]) storm_fetch_most[core] = fetches;
        if (low >= LOW_QUEUE_DEPTH) storm_low_deep[core]++;
        if (low > storm_low_most[core]) storm_low_most[core] = low;
      end
    end
  endtask

  // Open and hold back the fabric and the cores' snoop answers in bursts, until the storm ends
  task storm_throttle();
    while (storm_running) begin
      int open;
      int held;
      bit request;
      bit data_out;
      bit response;

      // Open: every ready high, short latencies, prompt snoop answers
      cfg.req_ready_pct = 100;
      cfg.dout_ready_pct = 100;
      cfg.rsp_ready_pct = 100;
      cfg.read_latency_min = 20;
      cfg.read_latency_max = 70;
      cfg.snoop_delay_max = 2;
      open = $urandom_range(QUEUE_STORM_OPEN_MAX, QUEUE_STORM_OPEN_MIN);
      env.wait_cycles(open);
      if (!storm_running) break;

      // Held: some readies low for the whole burst, the others ragged, slow reads and snoop answers
      held = $urandom_range(QUEUE_STORM_HELD_MAX, QUEUE_STORM_HELD_MIN);
      request = $urandom_range(99) < 70;
      data_out = $urandom_range(99) < 60;
      response = $urandom_range(99) < 60;
      if (!request && !data_out && !response) request = 1;
      cfg.req_ready_pct = 30;
      cfg.dout_ready_pct = 30;
      cfg.rsp_ready_pct = 30;
      cfg.read_latency_min = 100;
      cfg.read_latency_max = 300;
      cfg.snoop_delay_max = 40;
      env.fabric.hold_ready(request, data_out, held, response);
      storm_throttles++;
      storm_held_cycles += longint'(held);
      env.wait_cycles(held);
    end
    cfg.req_ready_pct = 100;
    cfg.dout_ready_pct = 100;
    cfg.rsp_ready_pct = 100;
    cfg.read_latency_min = 20;
    cfg.read_latency_max = 70;
    cfg.snoop_delay_max = 6;
  endtask

  // One burst of directed operations from every core at once, each core's kept below a bound
  function void storm_burst(bit hot, pb_line_addr_t pool[$], pb_line_addr_t flood[$]);
    int kind;
    int start;
    pb_line_addr_t line;
    pb_top_op_e meet_ops[8];
    kind = $urandom_range(3);
    storm_bursts[kind]++;
    start = $urandom_range(flood.size() - 1);
    line = pool[$urandom_range(pool.size() - 1)];
    foreach (env.cores[core]) begin
      pb_top_core model;
      int count;
      model = env.cores[core];
      if (model.op_q.size() >= QUEUE_STORM_OPS_MAX) continue;
      count = $urandom_range(12, 6);
      case (kind)
        // Fetches back to back, of lines apart or, when hot, the same lines from every core
        0: begin
          for (int i = 0; i < count; i++) begin
            int at;
            at = hot ? start + i : start + core * count + i;
            model.push_op(OP_FETCH, flood[at%flood.size()]);
          end
        end
        // Every core on one line in the same cycle
        1: begin
          meet_ops = '{OP_FETCH, OP_LOAD, OP_STORE, OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL, OP_EVICT,
                       OP_STORE};
          model.push_op(meet_ops[$urandom_range(7)], line);
        end
        // Loads and stores back to back
        2: begin
          for (int i = 0; i < count; i++) begin
            model.push_op($urandom_range(1) != 0 ? OP_STORE : OP_LOAD, pool[(start + core + i) % pool.size()]);
          end
        end
        // A fetch and a data request of each line, so that fetches wait behind data of their line
        default: begin
          for (int i = 0; i < count / 2; i++) begin
            pb_line_addr_t mixed;
            mixed = pool[(start + 3 * core + i) % pool.size()];
            model.push_op($urandom_range(2) == 0 ? OP_STORE : OP_LOAD, mixed);
            model.push_op(OP_FETCH, mixed);
          end
        end
      endcase
    end
  endfunction

  // Four cores fetch, load, store and run Cbo operations on lines of one bank, with logging and
  // streaming on and the fabric held back in bursts. Hot: a few lines in two sets take it all
  task bank_queue_storm(bit hot);
    pb_top_trace graph;
    pb_line_addr_t raw[$];
    pb_line_addr_t code[$];
    pb_line_addr_t pool[$];
    pb_line_addr_t flood[$];
    pb_line_addr_t swept[$];
    longint stop;
    bit seen[pb_line_addr_t];
    cfg.watchdog = QUEUE_STORM_WATCHDOG;
    cfg.ext_rate = hot ? 25 : 15;
    boot();
    bring_up_streaming(0);
    env.ref_model.streams.loaded();

    // Code of twelve functions that share their L1-I sets, moved into the bank
    graph = new(code_base, 12, 8, 256);
    graph.lines(raw);
    foreach (raw[i]) code.push_back(storm_code(raw[i]));

    // Data lines, fetch flood lines and a few code lines, fewer and in two sets when hot
    if (hot) begin
      for (int i = 0; i < 4; i++) pool.push_back(storm_line(30 + i, 200));
      for (int i = 0; i < 8; i++) flood.push_back(storm_line(50 + i / 2, 202 + i % 2));
      for (int i = 0; i < 4; i++) pool.push_back(flood[i]);
      for (int i = 0; i < 2; i++) pool.push_back(code[i*code.size()/2]);
    end else begin
      for (int i = 0; i < 32; i++) pool.push_back(storm_line(20 + i / 16, 64 + 3 * i));
      for (int i = 0; i < 6; i++) pool.push_back(storm_line(30 + i, 200));
      for (int i = 0; i < 8; i++) pool.push_back(code[i*code.size()/8]);
      for (int i = 0; i < 48; i++) flood.push_back(storm_line(40 + i / 24, 160 + i % 24));
    end
    cfg.ext_pool = pool;

    // Traces from the shared code, random data traffic and scrambled idle payloads
    foreach (env.cores[core]) begin
      pb_line_addr_t trace[$];
      graph.make_program(4 + core, QUEUE_STORM_ACCESSES, raw);
      foreach (raw[i]) trace.push_back(storm_code(raw[i]));
      env.cores[core].start_trace(trace, trace.size());
      env.cores[core].start_data(pool, 1000000, hot ? 400 : 500);
      env.cores[core].store_pct = 40;
      env.cores[core].cbo_pct = 8;
      env.cores[core].evict_pct = 6;
      env.cores[core].scramble_idle = 1;
      env.cores[core].next_line_step = NUM_BANKS;
    end
    $display("[test] cycle %0d: storm of bank %0d, %0d code lines, %0d data lines, %0d flood lines%s",
             env.cycle, QUEUE_STORM_BANK, code.size(), pool.size(), flood.size(), hot ? ", hot" : "");

    // Storm with directed bursts, the fabric opened and held back meanwhile
    storm_running = 1;
    fork
      storm_watch_queues();
      storm_throttle();
    join_none
    bank_stats().open(env.cycle);
    stop = env.cycle + longint'(QUEUE_STORM_CYCLES);
    while (env.cycle < stop) begin
      longint mark;
      mark = env.cycle / 4000;
      env.wait_cycles($urandom_range(QUEUE_STORM_GAP_MAX, QUEUE_STORM_GAP_MIN));
      storm_burst(hot, pool, flood);
      if (env.cycle / 4000 != mark) env.report_progress("storm");
    end
    bank_stats().close(env.cycle);
    storm_running = 0;
    drain(400000);
    env.report_progress("drained");
    storm_report();

    // Memory image of every line touched, then the counters
    foreach (pool[i]) seen[pool[i]] = 1;
    foreach (flood[i]) seen[flood[i]] = 1;
    foreach (code[i]) seen[code[i]] = 1;
    foreach (seen[line]) swept.push_back(line);
    flush_sweep(swept);
    check_fetch_counts();
    check_block_endings();
    judge_predictions();
    check_no_errors();
  endtask

  // Print the queue fill and bursts of the storm, and fail a storm that never filled a queue
  function void storm_report();
    longint full_total;
    full_total = 0;
    $display("[test] %0d bursts: %0d fetch floods, %0d same-line meets, %0d load and store floods, %0d fetch after data",
             storm_bursts[0] + storm_bursts[1] + storm_bursts[2] + storm_bursts[3], storm_bursts[0],
             storm_bursts[1], storm_bursts[2], storm_bursts[3]);
    $display("[test] fabric held back %0d times for %0d cycles in all", storm_throttles, storm_held_cycles);
    foreach (env.cores[core]) begin
      $display("[test] core %0d: %0d fetches (%0d demand misses, %0d streamed answers), %0d data requests",
               core, env.cores[core].fetches_sent, env.cores[core].demand_misses,
               env.cores[core].streamed_responses, env.cores[core].data_sent);
      $display("[test] core %0d in bank %0d: fetch queue full %0d cycles (most %0d), %0d or more low entries waiting %0d cycles (most %0d)",
               core, QUEUE_STORM_BANK, storm_fetch_full[core], storm_fetch_most[core], LOW_QUEUE_DEPTH,
               storm_low_deep[core], storm_low_most[core]);
      full_total += storm_fetch_full[core];
    end
    $display("FIGURE %s fetch_queue_full_cycles %0d", name, full_total);
    report_bank_load();
    if (full_total == 0) fail("no fetch queue of the stormed bank was ever full, so the case was not reached");
    if (storm_throttles == 0) fail("the fabric was never held back");
  endfunction
