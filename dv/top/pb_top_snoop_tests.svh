  // Snoop rule tests of the top-level testbench, part of pb_top_tests

  localparam int SECOND_SNOOP_ROUNDS = 28;
  localparam int SECOND_SNOOP_VARIANTS = 7;
  localparam int SECOND_SNOOP_RANDOM_MIN = 20;

  // Tests of this group
  function bit snoop_test(string test_name);
    return test_name inside {"tc_second_snoop", "rt_top_second_snoop_1"};
  endfunction

  // Dispatch within the group
  task run_snoop_test();
    case (name)
      "tc_second_snoop": second_snoop();
      default: second_snoop_random();
    endcase
    check_no_errors();
  endtask

  // Snoop counts of every core model
  function int second_snoops_total();
    int total;
    total = 0;
    foreach (env.cores[core]) total += env.cores[core].second_snoops;
    return total;
  endfunction

  function int writeback_snoops_total();
    int total;
    total = 0;
    foreach (env.cores[core]) total += env.cores[core].writeback_snoops;
    return total;
  endfunction

  // Wait until nothing is in flight except the WriteBacks that the cores hold back
  task settle(string what, int cycles_max = 20000);
    for (int waited = 0; waited < cycles_max; waited++) begin
      bit all;
      env.wait_cycles(1);
      all = env.fabric.idle();
      foreach (env.cores[core]) all &= env.cores[core].idle_but_writebacks();
      if (all) return;
    end
    fail($sformatf("%s not finished after %0d cycles", what, cycles_max));
  endtask

  // One operation that snoops the line held by core 0, from another core or another cluster
  task snoop_step(int variant, bit second, pb_line_addr_t line, ref bit stored);
    string what;
    if (!second) begin
      case (variant)
        1: begin
          what = "core 1 fetch";
          env.cores[1].push_op(OP_FETCH, line);
        end
        2, 4: begin
          what = "external SnoopShared";
          env.fabric.ask_ext(line, 1'b0);
        end
        5: begin
          what = "core 1 CboClean";
          env.cores[1].push_op(OP_CBO_CLEAN, line);
        end
        default: begin
          what = "core 1 ReadShared";
          env.cores[1].push_op(OP_LOAD, line);
        end
      endcase
    end else begin
      case (variant)
        2, 3: begin
          what = "external SnoopUnique";
          env.fabric.ask_ext(line, 1'b1);
        end
        5: begin
          what = "core 2 CboFlush";
          env.cores[2].push_op(OP_CBO_FLUSH, line);
        end
        6: begin
          what = "core 2 CboInval";
          env.cores[2].push_op(OP_CBO_INVAL, line);
        end
        default: begin
          what = "core 2 store";
          env.cores[2].push_op(OP_STORE, line);
          stored = 1;
        end
      endcase
    end
    settle(what);
    $display("[test] cycle %0d: line %0h snooped the %s time, by %s", env.cycle, line,
             second ? "second" : "first", what);
  endtask

  // A modified line evicted by core 0 and snooped twice before its WriteBack goes out
  task second_snoop();
    pb_line_addr_t lines[$];
    int missed;
    cfg.ext_rate = 0;
    cfg.ext_spurious_pct = 0;
    boot();
    missed = 0;
    for (int round = 0; round < SECOND_SNOOP_ROUNDS; round++) begin
      pb_line_addr_t line;
      int variant;
      int first_before;
      int second_before;
      bit stored;
      line = pb_top_line_at(40 + round, 60 + round / NUM_BANKS, round % NUM_BANKS);
      lines.push_back(line);
      variant = round % SECOND_SNOOP_VARIANTS;
      stored = 0;

      // Make the line modified in core 0, then evict it with the WriteBack held in the core
      env.cores[0].push_op(OP_STORE, line);
      env.wait_quiet(20000);
      if (env.cores[0].l1d_state_of(line) != MESI_M) begin
        fail($sformatf("line %0h is %s in core 0 after its store", line,
                       env.cores[0].l1d_state_of(line).name()));
        continue;
      end
      env.cores[0].writeback_hold = 1;
      env.cores[0].push_op(OP_EVICT, line);
      settle("eviction");

      // Snoop it twice while the WriteBack waits
      first_before  = env.cores[0].writeback_snoops;
      second_before = env.cores[0].second_snoops;
      snoop_step(variant, 0, line, stored);
      snoop_step(variant, 1, line, stored);
      if (env.cores[0].writeback_snoops != first_before + 1) begin
        fail($sformatf("round %0d: core 0 gave WriteBack data to %0d snoops of line %0h, not 1",
                       round, env.cores[0].writeback_snoops - first_before, line));
      end
      if (env.cores[0].second_snoops == second_before) begin
        $display("[test] round %0d: no second snoop of line %0h reached core 0", round, line);
        missed++;
      end

      // Let a new owner write its value back first, so that a stale WriteBack would show
      if (stored) begin
        env.cores[2].push_op(OP_EVICT, line);
        settle("eviction by core 2");
      end

      // Release the WriteBack, then read the line from two other cores
      env.cores[0].writeback_hold = 0;
      env.wait_quiet(20000);
      env.cores[3].push_op(OP_LOAD, line);
      env.cores[1].push_op(OP_FETCH, line);
      env.wait_quiet(20000);
      $display("[test] cycle %0d: round %0d, variant %0d, line %0h read back after the WriteBack",
               env.cycle, round, variant, line);
    end
    flush_sweep(lines);
    $display("[test] %0d second snoops answered without data, %0d with WriteBack data, %0d rounds",
             second_snoops_total(), writeback_snoops_total(), SECOND_SNOOP_ROUNDS);
    if (second_snoops_total() == 0) fail("no second snoop met an outstanding WriteBack");
    if (missed > 0) begin
      fail($sformatf("%0d of %0d rounds sent no second snoop to core 0", missed,
                     SECOND_SNOOP_ROUNDS));
    end
  endtask

  // Four cores storing and evicting a small pool, WriteBacks held at random, external snoops
  task second_snoop_random();
    pb_top_trace   graph;
    pb_line_addr_t code  [$];
    pb_line_addr_t pool  [$];
    cfg.req_ready_pct = 60 + $urandom_range(30);
    cfg.dout_ready_pct = 60 + $urandom_range(30);
    cfg.rsp_ready_pct = 60 + $urandom_range(30);
    cfg.ext_rate = 40;
    boot();
    graph = new(code_base, 16, 8, 512);
    graph.lines(code);
    data_pool(10, 12, code, 6, pool);
    cfg.ext_pool = pool;
    foreach (env.cores[core]) begin
      pb_line_addr_t trace[$];
      graph.make_program(3 + core, 2000, trace);
      env.cores[core].start_trace(trace, trace.size());
      env.cores[core].start_data(pool, 2500, 200);
      env.cores[core].store_pct = 50;
      env.cores[core].evict_pct = 15;
      env.cores[core].cbo_pct = 4;
      env.cores[core].writeback_delay_max = 200;
    end
    run_for(30000);
    drain();
    env.report_progress("drained");
    flush_sweep(pool);
    foreach (env.cores[core]) begin
      $display("[test] core %0d: %0d snoops answered with WriteBack data, %0d second ones without",
               core, env.cores[core].writeback_snoops, env.cores[core].second_snoops);
    end
    if (second_snoops_total() < SECOND_SNOOP_RANDOM_MIN) begin
      fail($sformatf("%0d second snoops met an outstanding WriteBack, fewer than %0d",
                     second_snoops_total(), SECOND_SNOOP_RANDOM_MIN));
    end
  endtask
