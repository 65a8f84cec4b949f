  // Retire queue tests, part of pb_top_tests

  // Reports of core 0 sent at one a cycle, on idle banks and then on busy ones
  localparam int RETIRE_IDLE_REPORTS = 600;
  localparam int RETIRE_BUSY_REPORTS = 4000;
  localparam int RETIRE_POOL_LINES = 96;
  localparam int RETIRE_BUSY_OPERATIONS = 6000;

  // Tests of this group
  function bit retire_test(string test_name);
    return test_name inside {"tc_retire_queue_full"};
  endfunction

  // Dispatch within the group
  task run_retire_test();
    case (name)
      "tc_retire_queue_full": retire_queue_full();
      default: fail($sformatf("no retire test named %s", name));
    endcase
  endtask

  // Queue retire reports of core 0 back to back, for lines that nothing fetches
  task retire_burst(int count, int tag);
    longint ready;
    ready = env.cycle + 2;
    for (int i = 0; i < count; i++) begin
      pb_top_core::retire_job_t job;
      job.addr  = pb_top_line_at(tag + i / 64, 200 + i % 64, i % NUM_BANKS);
      job.hit   = 0;
      job.ready = ready++;
      env.cores[0].retire_q.push_back(job);
    end
  endtask

  // Check that every report of a run was logged or dropped, and return the drops
  function longint retire_check_run(log_counts_t start_counts, log_counts_t end_counts, int reports, string what);
    longint logged;
    longint dropped;
    longint written;
    logged  = log_delta(start_counts, end_counts, 0, pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY);
    dropped = log_delta(start_counts, end_counts, 0, pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY_DROP);
    written = log_delta(start_counts, end_counts, 0, pb_regs_map_pkg::CORE_COUNT_LOG_WRITE);
    $display("[test] cycle %0d: core 0 %s: %0d reports, %0d logged, %0d dropped, %0d log lines written",
             env.cycle, what, reports, logged, dropped, written);
    if (logged + dropped != longint'(reports))
      fail($sformatf("core 0 %s logged %0d and dropped %0d of %0d reports", what, logged, dropped, reports));
    return dropped;
  endfunction

  // Every logged report since reset lies in a written line or in the line being packed
  function void retire_check_lines(log_counts_t counts);
    longint logged;
    longint written;
    logged  = counts[0][pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY];
    written = counts[0][pb_regs_map_pkg::CORE_COUNT_LOG_WRITE];
    $display("[test] cycle %0d: core 0 logged %0d reports since reset into %0d written lines", env.cycle,
             logged, written);
    if (written != logged / LOG_LINE_ENTRIES)
      fail($sformatf("core 0 wrote %0d log lines for %0d logged reports, %0d expected", written, logged,
                     logged / LOG_LINE_ENTRIES));
  endfunction

  // Reports at one a cycle while the other cores keep both banks busy with demand, so that the
  // log writes wait in the low queues and the writer's line buffers fill
  task retire_queue_full();
    log_counts_t start_counts;
    log_counts_t end_counts;
    longint dropped;
    boot();
    log_bring_up(2);
    log_pool.delete();
    for (int i = 0; i < RETIRE_POOL_LINES; i++)
      log_pool.push_back(pb_top_line_at(48 + i / (2 * NUM_BANKS), 100 + i % 16, i % NUM_BANKS));

    // Send reports back to back on idle banks
    log_read_counts(start_counts);
    retire_burst(RETIRE_IDLE_REPORTS, 600);
    env.wait_quiet(100000);
    log_read_counts(end_counts);
    void'(retire_check_run(start_counts, end_counts, RETIRE_IDLE_REPORTS, "on idle banks"));
    retire_check_lines(end_counts);

    // Bring the pool into the L2 and fill both banks with demand from cores 1 to 3
    foreach (log_pool[i]) env.cores[1 + i % 3].push_op(OP_LOAD, log_pool[i]);
    env.wait_quiet(100000);
    env.ref_model.streams.set_lossy(0, 1);
    cfg.fetch_think_max = 0;
    for (int core = 1; core < NUM_CORES; core++) env.cores[core].start_data(log_pool, RETIRE_BUSY_OPERATIONS, 1000);
    env.wait_cycles(200);
    $display("[test] cycle %0d: cores 1 to 3 keep both banks busy, core 0 reports at one a cycle", env.cycle);

    // Send reports back to back while the banks are busy
    log_read_counts(start_counts);
    retire_burst(RETIRE_BUSY_REPORTS, 700);
    env.wait_quiet(400000);
    env.report_progress("reports on busy banks");
    log_read_counts(end_counts);
    dropped = retire_check_run(start_counts, end_counts, RETIRE_BUSY_REPORTS, "on busy banks");
    if (dropped == 0)
      fail("the busy banks never held the log writes back long enough to fill the retire queue");
    retire_check_lines(end_counts);
    log_finish();
  endtask
