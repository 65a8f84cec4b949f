// Tests of the top-level testbench

`include "pb_top_workload.svh"

class pb_top_tests;
  localparam string TRACE_FILE = "dv/cases/callgraph_s1.trace";
  // Data RAM half and tag row as the backdoor sees them: a beat with its check bytes, and
  // sixteen entries of tag, state, presence vectors, pointer, RRIP and check bits
  localparam int DATA_HALF_W = BEAT_W + GRANULES_PER_BEAT * GRANULE_ECC_W;
  localparam int TAG_ECC_W = 8;
  localparam int TAG_ENTRY_W = TAG_W + 2 + 3 * NUM_CORES + 1 + $bits(pb_idx_ptr_t) + 2 + TAG_ECC_W;
  localparam int TAG_ROW_W = NUM_WAYS * TAG_ENTRY_W;
  localparam int L2_HIT_TARGET = 14;
  localparam int SVB_HIT_TARGET = 4;
  localparam int LOADED_P99_TARGET = 20;
  // Loaded latency traffic, more than 30000 cycles can take at a data rate of 300 in 1000
  localparam int LOADED_PASSES = 20;
  localparam int LOADED_DATA_OPS = 20000;
  localparam int DEMAND_BOUND = 1000;

  pb_top_env env;
  pb_top_cfg cfg;
  pb_top_apb apb;
  string name;
  string failure;
  int fail_count;
  pb_line_addr_t code_base;
  pb_line_addr_t data_base;

  // Sums over the cores behind the coverage figures
  longint opportunity_total;
  longint opportunity_streamed;
  longint demand_total;
  longint discarded_total;
  longint log_total;
  longint fetch_total;
  pb_top_stream_probe probe;

  function new(pb_top_env env);
    this.env  = env;
    this.cfg  = env.cfg;
    this.apb  = env.apb;
    this.name = cfg.test_name;
    failure   = "";
    code_base = 40'h00_0010_0000;
    data_base = 40'h00_0080_0000;
  endfunction

  // Note the first reason a test fails on its own measurements
  function void fail(string reason);
    $display("ERROR [test] %s", reason);
    fail_count++;
    if (failure == "") failure = reason;
  endfunction

  // Reset, initialization walk and credits
  task boot(int reset_cycles = 4);
    env.reset_dut(reset_cycles);
    apb.wait_init();
    env.wait_credits();
    $display("[test] cycle %0d: block out of reset and initialized", env.cycle);
  endtask

  // Logs on two ways, a quarter of them for each core, streaming and logging on
  task bring_up_streaming(bit mem_fill);
    pb_way_mask_t masks[NUM_CORES];
    int bases[NUM_CORES];
    int lines[NUM_CORES];
    bit log_en[NUM_CORES];
    bit stream_en[NUM_CORES];
    int per_core;
    per_core = 2 * NUM_BANKS * SETS_PER_BANK / NUM_CORES;
    for (int core = 0; core < NUM_CORES; core++) begin
      masks[core] = '1;
      bases[core] = core * per_core;
      lines[core] = per_core;
      log_en[core] = 1;
      stream_en[core] = 1;
      cfg.log_en[core] = 1;
      cfg.stream_en[core] = 1;
    end
    apb.bring_up(masks, 2, bases, lines, log_en, stream_en, mem_fill);
    note_bring_up(mem_fill);
    $display("[test] cycle %0d: logs grown to two ways, logging and streaming on", env.cycle);
  endtask

  // Lines for data traffic, some of them in one L2 set and some of them code
  function void data_pool(int lines, int same_set, pb_line_addr_t code[$], int code_lines,
                          ref pb_line_addr_t pool[$]);
    pool.delete();
    for (int i = 0; i < lines; i++) pool.push_back(pb_top_addr(data_base, i * 3));
    for (int i = 0; i < same_set; i++) pool.push_back(pb_top_same_set(data_base + 1, i + 1));
    for (int i = 0; i < code_lines && i < code.size(); i++) begin
      pool.push_back(code[i*code.size()/code_lines]);
    end
  endfunction

  // Stop the programs and wait until nothing is outstanding
  task drain(int cycles_max = 400000);
    foreach (env.cores[core]) env.cores[core].stop_programs();
    env.fabric.hold = 1;
    env.wait_quiet(cycles_max);
    env.fabric.hold = 0;
  endtask

  // Flush every line with CboFlush, so that memory is checked at each CleanInvalid
  task flush_sweep(pb_line_addr_t lines[$]);
    env.fabric.hold = 1;
    foreach (lines[i]) env.cores[i%NUM_CORES].push_op(OP_CBO_FLUSH, lines[i]);
    env.wait_quiet(400000);
    env.fabric.hold = 0;
    foreach (lines[i]) begin
      env.ref_model.check_current(lines[i], env.fabric.memory_value(lines[i]), env.cycle,
                                  "memory after the flush sweep");
    end
    $display("[test] cycle %0d: %0d lines flushed and memory checked", env.cycle, lines.size());
  endtask

  // The error log stays empty in a run without injected errors
  task check_no_errors();
    logic [31:0] count;
    logic [31:0] info;
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, count);
    if (count == 0) return;
    apb.read(pb_regs_map_pkg::REG_ERR_INFO, info);
    fail($sformatf(
         "%0d errors reported by the block, the first of kind %0d",
         count,
         info[pb_regs_map_pkg::ERR_INFO_KIND_LSB+:pb_regs_map_pkg::ERR_INFO_KIND_W]
         ));
  endtask

  // Fetch counters agree with the fetches the cores sent
  task check_fetch_counts();
    foreach (env.cores[core]) begin
      logic [31:0] count;
      apb.read_core_count(core, pb_regs_map_pkg::CORE_COUNT_FETCH, count);
      if (count != env.cores[core].fetches_sent) begin
        fail($sformatf(
             "core %0d FETCH counter %0d, %0d fetches sent",
             core,
             count,
             env.cores[core].fetches_sent
             ));
      end
    end
  endtask

  // Run traffic for a number of cycles with a progress line now and then
  task run_for(int cycles);
    for (int waited = 0; waited < cycles; waited += 5000) begin
      env.wait_cycles(cycles - waited < 5000 ? cycles - waited : 5000);
      env.report_progress("traffic");
    end
  endtask

  `include "pb_top_stream_tests.svh"
  `include "pb_top_maint_tests.svh"
  `include "pb_top_maint_done_tests.svh"
  `include "pb_top_log_tests.svh"
  `include "pb_top_error_tests.svh"
  `include "pb_top_snoop_tests.svh"
  `include "pb_top_review_tests.svh"
  `include "pb_top_rv_tests.svh"
  `include "pb_top_presence_tests.svh"
  `include "pb_top_notice_tests.svh"
  `include "pb_top_retire_tests.svh"
  `include "pb_top_report_tests.svh"
  `include "pb_top_way_tests.svh"
  `include "pb_top_bank_tests.svh"
  `include "pb_top_share_tests.svh"

  // Dispatch on the test name
  task run();
    case (name)
      "tc_one_core": one_core();
      "rt_top_coherence_1", "rt_top_coherence_2", "rt_top_coherence_3": coherence(0);
      "rt_top_coherence_small": coherence(0);
      "tc_reset_mid_traffic": coherence(3);
      "rt_top_reset_1", "rt_top_reset_2": coherence(2);
      "rt_top_errors_1": errors_under_traffic();
      "tc_unloaded_latency": unloaded_latency();
      "tc_unloaded_latency_svb": unloaded_latency_svb();
      "tc_svb_hit_vs_invalidate": svb_hit_vs_invalidate();
      "tc_svb_store_held": svb_line_written(0);
      "tc_svb_snoop_held": svb_line_written(1);
      "tc_prefetch_store_race": prefetch_race(0);
      "tc_prefetch_snoop_race": prefetch_race(1);
      "tc_stale_pointer_wrap": stale_pointer_wrap();
      "tc_stale_pointer_resize": stale_pointer_resize();
      "tc_log_double_error": log_double_error();
      "tc_prefetch_promote": prefetch_promote();
      "tc_stream_reset": stream_reset();
      "tc_reset_reads_outstanding": reset_reads_outstanding();
      "tc_writeback_throughput": writeback_throughput();
      "tc_data_errors": data_errors();
      "tc_first_cycle_access": first_cycle_access();
      "tc_reset_alone": reset_alone();
      "tc_registers": registers();
      "tc_data_ops": data_ops();
      "tc_cbo_ops": cbo_ops();
      "tc_fetch_vs_store": fetch_vs_store();
      "tc_same_line_back_to_back": same_line_back_to_back();
      "tc_flush_all": flush_all();
      "tc_same_line_after_fill": same_line_after_fill();
      "rt_top_streaming_1", "rt_top_streaming_2", "rt_top_streaming_3": streaming(0);
      "tc_stream_coverage": streaming(1);
      "tc_stream_coverage_callgraph": pb_top_workload::run_test(this);
      "tc_stream_coverage_riscv": pb_top_workload::run_test(this);
      "tc_log_traffic": pb_top_workload::run_test(this);
      "tc_loaded_latency": loaded_latency();
      default: begin
        if (maint_test(name)) run_maint_test();
        else if (maint_done_test(name)) run_maint_done_test();
        else if (log_test(name)) run_log_test();
        else if (error_test(name)) run_error_test();
        else if (snoop_test(name)) run_snoop_test();
        else if (review_test(name)) run_review_test();
        else if (rv_test(name)) run_rv_test();
        else if (presence_test(name)) run_presence_test();
        else if (notice_test(name)) run_notice_test();
        else if (retire_test(name)) run_retire_test();
        else if (report_test(name)) run_report_test();
        else if (way_test(name)) run_way_test();
        else if (bank_test(name)) run_bank_test();
        else if (share_test(name)) run_share_test();
        else fail($sformatf("no test named %s", name));
      end
    endcase
    if (name inside {"tc_unloaded_latency", "tc_data_ops", "tc_cbo_ops", "tc_fetch_vs_store",
                     "tc_same_line_back_to_back", "tc_flush_all", "tc_same_line_after_fill"}) begin
      check_no_errors();
    end
    if (name inside {"tc_unloaded_latency_svb", "tc_svb_hit_vs_invalidate", "tc_svb_store_held",
                     "tc_svb_snoop_held", "tc_prefetch_store_race", "tc_prefetch_snoop_race",
                     "tc_stale_pointer_wrap", "tc_stale_pointer_resize", "tc_log_double_error",
                     "tc_prefetch_promote", "tc_stream_reset"}) begin
      finish_streaming();
    end
  endtask

  // One core, fetch and data traffic end to end
  task one_core();
    pb_top_trace   graph;
    pb_line_addr_t trace [$];
    pb_line_addr_t code  [$];
    pb_line_addr_t pool  [$];
    boot();
    graph = new(code_base, 12, 8, 512);
    graph.make_program(4, 3000, trace);
    graph.lines(code);
    data_pool(24, 20, code, 8, pool);
    env.cores[0].start_trace(trace, trace.size());
    env.cores[0].start_data(pool, 1500, 150);
    run_for(20000);
    drain();
    env.report_progress("drained");
    flush_sweep(pool);
    report_latency(0);
    check_fetch_counts();
    check_no_errors();
  endtask

  // Four cores on a small pool, external snoops, backpressure; resets on request
  task coherence(int resets);
    pb_top_trace   graph;
    pb_line_addr_t code  [$];
    pb_line_addr_t pool  [$];
    cfg.req_ready_pct = 60 + $urandom_range(30);
    cfg.dout_ready_pct = 60 + $urandom_range(30);
    cfg.rsp_ready_pct = 60 + $urandom_range(30);
    cfg.ext_rate = 30;
    boot();
    graph = new(code_base, 16, 8, 512);
    graph.lines(code);
    data_pool(16, 20, code, 10, pool);
    cfg.ext_pool = pool;
    foreach (code[i]) if (i % 4 == 0) cfg.ext_pool.push_back(code[i]);
    for (int core = 0; core < NUM_CORES; core++) begin
      pb_line_addr_t trace[$];
      graph.make_program(3 + core, 4000, trace);
      env.cores[core].start_trace(trace, trace.size());
      env.cores[core].start_data(pool, 2000, 150);
      env.cores[core].cbo_pct = 6;
    end
    for (int reset = 0; reset < resets; reset++) begin
      int reset_cycles;
      run_for(3000 + $urandom_range(6000));
      reset_cycles = $urandom_range(8, 1);
      $display("[test] cycle %0d: reset for %0d cycles under traffic", env.cycle, reset_cycles);
      boot(reset_cycles);
    end
    run_for(25000);
    drain();
    env.report_progress("drained");
    flush_sweep(pool);
    report_latency(0);
    if (resets == 0) check_fetch_counts();
    check_no_errors();
  endtask

  // First beat of L2 hits on an idle block
  task unloaded_latency();
    pb_line_addr_t lines[$];
    int worst;
    int best;
    boot();
    for (int i = 0; i < 16; i++) lines.push_back(pb_top_addr(code_base, i * 5));

    // Bring the lines into the L2 through core 0, then fetch them from core 1
    foreach (lines[i]) env.cores[0].push_op(OP_FETCH, lines[i]);
    env.wait_quiet(20000);
    worst = 0;
    best  = 1000;
    foreach (lines[i]) begin
      env.cores[1].push_op(OP_FETCH, lines[i]);
      env.wait_quiet(20000);
      if (env.fabric.read_between(lines[i], env.cores[1].latencies[$].t0, env.cycle)) begin
        fail($sformatf("fetch of line %0h read the fabric, so it was no L2 hit", lines[i]));
      end
      if (env.cores[1].last_latency[lines[i]] > worst) worst = env.cores[1].last_latency[lines[i]];
      if (env.cores[1].last_latency[lines[i]] < best) best = env.cores[1].last_latency[lines[i]];
    end
    $display("[test] L2 hit first beat: best %0d, worst %0d cycles over %0d fetches (target %0d)",
             best, worst, lines.size(), L2_HIT_TARGET);
    $display("FIGURE l2_hit_first_beat %0d cycles target %0d", worst, L2_HIT_TARGET);
    if (worst > L2_HIT_TARGET)
      fail($sformatf("L2 hit first beat after %0d cycles, target %0d", worst, L2_HIT_TARGET));
  endtask

  // Lines that all fall in one L1-I set, so that each access misses
  function void conflict_lines(int count, pb_line_addr_t base, ref pb_line_addr_t lines[$]);
    lines.delete();
    for (int i = 0; i < count; i++) lines.push_back(pb_top_addr(base, i * pb_top_core::L1I_SETS));
  endfunction

  // DR-2: a store by another core against fetches that hit the SVB
  task svb_hit_vs_invalidate();
    pb_line_addr_t lines[$];
    int streamed;
    boot();
    bring_up_streaming(0);
    conflict_lines(24, code_base, lines);

    // Train the logs with two passes, then store into the lines at every offset
    env.cores[0].start_trace(lines, lines.size() * 2);
    env.wait_quiet(200000);
    for (int pass = 0; pass < 8; pass++) begin
      env.cores[0].start_trace(lines, lines.size());
      for (int i = 0; i < lines.size(); i += 3) begin
        env.wait_cycles(pass + i % 7);
        env.cores[1+pass%3].push_op(OP_STORE, lines[(i+2+pass)%lines.size()]);
      end
      env.wait_quiet(200000);
    end
    streamed = 0;
    foreach (env.cores[0].latencies[i]) streamed += env.cores[0].latencies[i].streamed;
    $display("[test] %0d fetches served from the SVB while other cores stored into the lines",
             streamed);
    if (streamed == 0) fail("no fetch was served from the SVB, so no SVB hit met an InvalidateI");
  endtask

  // DR-9: reset with fabric reads outstanding, then stray data and completions
  task reset_reads_outstanding();
    pb_line_addr_t lines[$];
    logic [31:0] status;
    logic [31:0] count;
    int strays;
    boot();
    cfg.read_latency_min = 400;
    cfg.read_latency_max = 600;
    for (int i = 0; i < 16; i++) lines.push_back(pb_top_addr(data_base, i));
    foreach (lines[i]) env.cores[i%NUM_CORES].push_op(i % 2 != 0 ? OP_FETCH : OP_LOAD, lines[i]);
    env.wait_cycles(150);
    $display("[test] cycle %0d: %0d fabric transactions open, resetting", env.cycle,
             env.fabric.txns.size());
    if (env.fabric.txns.size() < 4) fail("fewer than four fabric reads outstanding at the reset");
    foreach (env.cores[core]) env.cores[core].op_q.delete();
    cfg.read_latency_min = 20;
    cfg.read_latency_max = 70;
    boot(3);
    strays = env.fabric.reset_reads.size() + env.fabric.reset_writes.size();
    $display(
        "[test] cycle %0d: sending read data for %0d and completions for %0d IDs of before the reset",
        env.cycle, env.fabric.reset_reads.size(), env.fabric.reset_writes.size());
    env.fabric.send_strays();
    env.wait_quiet(5000);
    if (env.fabric.stray_acks.size() != 0)
      fail($sformatf("%0d stray reads got no CompAck", env.fabric.stray_acks.size()));
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, status);
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, count);
    $display("[test] ERR_IRQ_STATUS %08h, ERR_COUNT %0d after %0d stray transfers", status, count,
             strays);
    if (!status[pb_regs_map_pkg::ERR_IRQ_STATUS_FABRIC_ID_LSB])
      fail("stray fabric responses not reported as FABRIC_ID");
    if (count < strays)
      fail($sformatf("ERR_COUNT %0d below the %0d stray transfers", count, strays));

    // The same lines must read their memory values afterwards
    foreach (lines[i])
      env.cores[(i+1)%NUM_CORES].push_op(i % 2 != 0 ? OP_LOAD : OP_FETCH, lines[i]);
    env.wait_quiet(20000);
  endtask

  // DR-15: copy loop with modified victims, fabric utilization reported
  task writeback_throughput();
    longint start;
    longint dout_start;
    longint din_start;
    longint cycles;
    int writebacks_start;
    cfg.read_latency_min = 50;
    cfg.read_latency_max = 60;
    cfg.comp_latency_min = 40;
    cfg.comp_latency_max = 60;
    boot();
    start = env.cycle;
    dout_start = env.fabric.dout_beats;
    din_start = env.fabric.din_beats;
    writebacks_start = env.fabric.requests_of(FREQ_WRITEBACK);
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int i = 0; i < 400; i++) begin
        int tag;
        int set;
        int bank;
        tag  = 1 + core * 64 + i / (2 * NUM_BANKS);
        set  = (i / NUM_BANKS) % 2;
        bank = i % NUM_BANKS;
        env.cores[core].push_op(OP_LOAD, pb_top_addr(data_base, core * 1000 + i));
        env.cores[core].push_op(OP_STORE, pb_top_line_at(tag, set, bank));
      end
    end
    env.wait_quiet(400000);
    cycles = env.cycle - start;
    $display(
        "[test] copy loop: %0d cycles, %0d WriteBacks, data out %0.1f%%, read data %0.1f%% of the fabric rate",
        cycles, (env.fabric.requests_of(FREQ_WRITEBACK)) - writebacks_start,
        100.0 * real'(env.fabric.dout_beats - dout_start) / real'(cycles),
        100.0 * real'(env.fabric.din_beats - din_start) / real'(cycles));
    if (env.fabric.requests_of(FREQ_WRITEBACK) == 0) fail("the copy loop made no modified victim");
  endtask

  // RAM wrappers of one shape, found from the macro models
  function void find_rams(bit one_port, int depth, int width, ref string wrappers[$]);
    int count[string];
    wrappers.delete();
    foreach (pb_macro_sim_pkg::instance_path[i]) begin
      string path;
      path = pb_macro_sim_pkg::instance_path[i];
      for (int at = 0; at + 9 <= path.len(); at++) begin
        if (path.substr(at, at + 8) == ".g_macro.") begin
          string wrapper;
          wrapper = path.substr(0, at - 1);
          if (count.exists(wrapper)) count[wrapper]++;
          else count[wrapper] = 1;
          break;
        end
      end
    end
    foreach (count[wrapper]) begin
      if (wrapper_matches(wrapper, count[wrapper], one_port, depth, width))
        wrappers.push_back(wrapper);
    end
  endfunction

  // A wrapper has exactly the macros that its depth and width map to
  function bit wrapper_matches(string wrapper, int macros, bit one_port, int depth, int width);
    int shape;
    int macro_depth;
    int macro_width;
    int rows;
    int columns;
    shape = one_port ? pb_ram_pkg::pb_ram_1p_shape(depth, width) :
        pb_ram_pkg::pb_ram_1r1w_shape(depth, width);
    macro_depth = one_port ? pb_ram_pkg::pb_ram_1p_macro_depth(shape) :
        pb_ram_pkg::pb_ram_1r1w_macro_depth(shape);
    macro_width = one_port ? pb_ram_pkg::pb_ram_1p_macro_width(shape) :
        pb_ram_pkg::pb_ram_1r1w_macro_width(shape);
    if (macro_depth <= 0 || macro_width <= 0) return 0;
    rows = (depth + macro_depth - 1) / macro_depth;
    columns = (width + macro_width - 1) / macro_width;
    if (macros != rows * columns) return 0;
    for (int row = 0; row < rows; row++) begin
      for (int column = 0; column < columns; column++) begin
        int word;
        int bit_index;
        string path;
        path = pb_ram_backdoor_pkg::macro_path(
            wrapper,
            one_port,
            depth,
            width,
            row * macro_depth,
            column * macro_width,
            word,
            bit_index
        );
        if (!known_macro({path, ".u_array"})) return 0;
      end
    end
    return 1;
  endfunction

  function void data_rams(ref string wrappers[$]);
    find_rams(1'b1, BANK_LINES, DATA_HALF_W, wrappers);
  endfunction

  function void tag_rams(ref string wrappers[$]);
    find_rams(1'b0, SETS_PER_BANK, TAG_ROW_W, wrappers);
  endfunction

  function bit known_macro(string path);
    foreach (pb_macro_sim_pkg::instance_path[i]) begin
      if (pb_macro_sim_pkg::instance_path[i] == path) return 1;
    end
    return 0;
  endfunction

  // Flip bits in every way of one set, in both halves, in every bank
  function void flip_set(string wrappers[$], int set, int bits);
    foreach (wrappers[w]) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        for (int b = 0; b < bits; b++) begin
          pb_ram_backdoor_pkg::flip(wrappers[w], 1'b1, BANK_LINES, DATA_HALF_W,
                                    set * NUM_WAYS + way, b);
        end
      end
    end
  endfunction

  // Poisoned fills, then single and double data errors
  task data_errors();
    pb_line_addr_t poisoned[$];
    pb_line_addr_t single_lines[$];
    pb_line_addr_t double_lines[$];
    string wrappers[$];
    logic [31:0] status;
    longint corrected;
    longint uncorrectable;
    boot();
    data_rams(wrappers);
    $display("[test] %0d data RAM halves found", wrappers.size());
    if (wrappers.size() != 2 * NUM_BANKS)
      fail($sformatf("found %0d data RAM halves, expected %0d", wrappers.size(), 2 * NUM_BANKS));

    // Poisoned memory reaches the cores through fills, stores and writebacks
    for (int i = 0; i < 8; i++) begin
      pb_line_t value;
      pb_line_addr_t addr;
      addr = pb_top_line_at(3 + i / NUM_BANKS, 10, i % NUM_BANKS);
      poisoned.push_back(addr);
      value = env.fabric.memory_value(addr);
      value.poison[i%GRANULES_PER_LINE] = 1'b1;
      value.poison[(i+3)%GRANULES_PER_LINE] = 1'b1;
      env.fabric.mem[addr] = value;
      env.ref_model.add_version(addr, value, env.cycle, "poisoned memory");
    end
    foreach (poisoned[i]) begin
      env.cores[i%NUM_CORES].push_op(i % 2 != 0 ? OP_FETCH : OP_LOAD, poisoned[i]);
      env.cores[(i+1)%NUM_CORES].push_op(OP_LOAD, poisoned[i]);
    end
    env.wait_quiet(50000);
    foreach (poisoned[i]) if (i % 2 == 0) env.cores[2].push_op(OP_STORE, poisoned[i]);
    env.wait_quiet(50000);
    flush_sweep(poisoned);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, status);
    if (!status[pb_regs_map_pkg::ERR_IRQ_STATUS_POISON_FILL_LSB])
      fail("poisoned fills not reported as POISON_FILL");

    // Single-bit errors in every way of set 20 change nothing at the ports
    for (int i = 0; i < 8; i++)
      single_lines.push_back(pb_top_line_at(5 + i / NUM_BANKS, 20, i % NUM_BANKS));
    foreach (single_lines[i]) env.cores[0].push_op(OP_FETCH, single_lines[i]);
    env.wait_quiet(50000);
    flip_set(wrappers, 20, 1);
    env.wait_cycles(2);
    foreach (single_lines[i]) begin
      env.cores[1].push_op(OP_FETCH, single_lines[i]);
      env.cores[2].push_op(OP_LOAD, single_lines[i]);
    end
    env.wait_quiet(50000);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_DATA_CORRECTED, corrected);
    $display("[test] %0d corrected data errors counted", corrected);
    if (corrected == 0) fail("single-bit data errors were not counted as corrected");

    // Double-bit errors in set 30 may poison granules, never return bad data as good
    for (int i = 0; i < 8; i++)
      double_lines.push_back(pb_top_line_at(7 + i / NUM_BANKS, 30, i % NUM_BANKS));
    foreach (double_lines[i]) env.cores[0].push_op(OP_LOAD, double_lines[i]);
    env.wait_quiet(50000);
    foreach (double_lines[i]) env.cores[0].push_op(OP_EVICT, double_lines[i]);
    env.wait_quiet(50000);
    env.ref_model.damaged_set[30] = 1;
    flip_set(wrappers, 30, 2);
    env.wait_cycles(2);
    foreach (double_lines[i]) begin
      env.cores[1].push_op(OP_FETCH, double_lines[i]);
      env.cores[3].push_op(OP_LOAD, double_lines[i]);
    end
    env.wait_quiet(50000);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_UNCORRECTABLE, uncorrectable);
    $display("[test] %0d uncorrectable errors counted", uncorrectable);
    if (uncorrectable == 0) fail("double-bit data errors were not counted as uncorrectable");
  endtask

  // Granules that may hold poison in a data row of each set, from every value the models have
  // seen of the lines of that set. The marks are kept, because a line's old versions age out of
  // the reference model while the L2 can still hold them.
  function void note_poisoned_granules(ref bit [GRANULES_PER_LINE-1:0] poisoned[int]);
    foreach (env.ref_model.history[addr]) begin
      pb_top_ref::version_t versions[$];
      versions = env.ref_model.history[addr];
      foreach (versions[i]) begin
        if (versions[i].value.poison != 0) poisoned[int'(pb_addr_set(addr))] |= versions[i].value.poison;
      end
    end
    foreach (env.fabric.mem[addr]) begin
      if (env.fabric.mem[addr].poison != 0) poisoned[int'(pb_addr_set(addr))] |= env.fabric.mem[addr].poison;
    end
  endfunction

  // Flip one bit in every way of one set, in both halves, in every bank, at a random data or
  // check bit of one granule. Each half takes a granule that a line of the set has held poisoned
  // where there is one, so that poison meets one more flip, and a random granule otherwise.
  // Returns the halves whose flip went into such a granule.
  function int flip_set_random(string wrappers[$], int set, bit [GRANULES_PER_LINE-1:0] poisoned);
    int on_poison;
    on_poison = 0;
    foreach (wrappers[w]) begin
      int half;
      int granule;
      int position;
      int bit_index;
      int candidates[$];
      half = has_text(wrappers[w], "u_half1") ? 1 : 0;
      for (int g = 0; g < GRANULES_PER_BEAT; g++) begin
        if (poisoned[half*GRANULES_PER_BEAT+g]) candidates.push_back(g);
      end
      if (candidates.size() > 0) begin
        granule = candidates[$urandom_range(candidates.size()-1)];
        on_poison++;
      end else begin
        granule = $urandom_range(GRANULES_PER_BEAT - 1);
      end
      position = $urandom_range(GRANULE_W + GRANULE_ECC_W - 1);
      bit_index = (position < GRANULE_W) ? granule * GRANULE_W + position :
          BEAT_W + granule * GRANULE_ECC_W + position - GRANULE_W;
      for (int way = 0; way < NUM_WAYS; way++) begin
        pb_ram_backdoor_pkg::flip(wrappers[w], 1'b1, BANK_LINES, DATA_HALF_W, set * NUM_WAYS + way,
                                  bit_index);
      end
    end
    return on_poison;
  endfunction

  // Mixed traffic with poisoned memory and single-bit errors in the tag and data arrays
  task errors_under_traffic();
    pb_top_trace graph;
    pb_line_addr_t code[$];
    pb_line_addr_t pool[$];
    string data_wrappers[$];
    string tag_wrappers[$];
    bit used[int];
    bit [GRANULES_PER_LINE-1:0] poisoned[int];
    int on_poison;
    longint corrected;
    longint uncorrectable;
    longint tag_corrected;
    cfg.ext_rate = 30;
    cfg.ext_poison_pct = 10;
    boot();
    data_rams(data_wrappers);
    tag_rams(tag_wrappers);
    $display("[test] %0d data RAM halves and %0d tag RAMs found", data_wrappers.size(),
             tag_wrappers.size());
    if (data_wrappers.size() != 2 * NUM_BANKS)
      fail($sformatf("found %0d data RAM halves", data_wrappers.size()));
    if (tag_wrappers.size() != NUM_BANKS)
      fail($sformatf("found %0d tag RAMs", tag_wrappers.size()));
    graph = new(code_base, 16, 8, 512);
    graph.lines(code);
    data_pool(16, 20, code, 10, pool);
    cfg.ext_pool = pool;
    foreach (env.cores[core]) begin
      pb_line_addr_t trace[$];
      graph.make_program(3 + core, 2500, trace);
      env.cores[core].start_trace(trace, trace.size());
      env.cores[core].start_data(pool, 1200, 120);
    end

    // One flipped bit per row at a time, each set once. A good granule corrects it, and a
    // poisoned one must stay poisoned.
    on_poison = 0;
    for (int round = 0; round < 40; round++) begin
      int set;
      int poisoned_sets[$];
      env.wait_cycles(500);
      note_poisoned_granules(poisoned);

      // Prefer a set that has held poison
      foreach (pool[i]) begin
        set = int'(pb_addr_set(pool[i]));
        if (!used.exists(set) && poisoned.exists(set) && poisoned[set] != 0)
          poisoned_sets.push_back(set);
      end
      if (poisoned_sets.size() > 0) set = poisoned_sets[$urandom_range(poisoned_sets.size()-1)];
      else set = int'(pb_addr_set(pool[$urandom_range(pool.size()-1)]));
      if (used.exists(set)) continue;
      used[set] = 1;
      if (!poisoned.exists(set)) poisoned[set] = '0;
      on_poison += flip_set_random(data_wrappers, set, poisoned[set]);

      // Read the pool lines of the set back through the fetch path
      foreach (pool[i]) begin
        if (int'(pb_addr_set(pool[i])) == set)
          env.cores[round%NUM_CORES].push_op(OP_FETCH, pool[i]);
      end
      foreach (tag_wrappers[w]) begin
        pb_ram_backdoor_pkg::flip(tag_wrappers[w], 1'b0, SETS_PER_BANK, TAG_ROW_W, set,
                                  $urandom_range(TAG_ROW_W - 1));
      end
    end
    run_for(5000);
    drain();
    flush_sweep(pool);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_DATA_CORRECTED, corrected);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_UNCORRECTABLE, uncorrectable);
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_TAG_CORRECTED, tag_corrected);
    $display("[test] %0d corrected data errors and %0d corrected tag errors counted, %0d sets hit",
             corrected, tag_corrected, used.size());
    $display("[test] %0d flips into granules that have held poison, %0d uncorrectable errors counted",
             on_poison, uncorrectable);
    if (corrected == 0 || tag_corrected == 0)
      fail("injected errors were not all counted as corrected");
  endtask

  // A request in the first cycle allowed after each reset, on each channel
  task first_cycle_access();
    logic [31:0] value;
    bit slverr;
    for (int round = 0; round < 2; round++) begin
      int reset_cycles;
      reset_cycles = round == 0 ? 1 : 6;

      // Queue requests during reset, and start an APB access in the first cycle out of it
      @(posedge env.core_vif.i_clk);
      env.core_vif.i_rst_n <= 1'b0;
      @(posedge env.core_vif.i_clk);
      foreach (env.cores[core]) begin
        env.cores[core].push_op(OP_FETCH, pb_top_addr(code_base, core + 8 * round));
        env.cores[core].push_op(OP_LOAD, pb_top_addr(data_base, core + 8 * round));
      end
      repeat (reset_cycles - 1) @(posedge env.core_vif.i_clk);
      env.core_vif.i_rst_n <= 1'b1;

      // Wait for the edge that samples the pin high, after which the block leaves reset
      @(posedge env.core_vif.i_clk);
      apb.access(1'b0, pb_regs_map_pkg::REG_ID, '0, value, slverr, 1'b1);
      if (slverr || value != pb_regs_map_pkg::ID_RESET) begin
        fail($sformatf(
             "ID read in the first cycle after reset gave %08h%s",
             value,
             slverr ? " with PSLVERR" : ""
             ));
      end
      apb.wait_init();
      env.wait_credits();
      env.wait_quiet(20000);
      foreach (env.cores[core]) begin
        pb_top_core model;
        model = env.cores[core];
        if (model.first_fetch_sent != model.first_fetch_credit + 1) begin
          fail($sformatf(
               "core %0d first fetch in cycle %0d, first credit in %0d",
               core,
               model.first_fetch_sent,
               model.first_fetch_credit
               ));
        end
        if (model.first_data_sent != model.first_data_credit + 1) begin
          fail($sformatf(
               "core %0d first data request in cycle %0d, first credit in %0d",
               core,
               model.first_data_sent,
               model.first_data_credit
               ));
        end
      end
      $display(
          "[test] cycle %0d: reset of %0d cycles, first requests sent right after the first credits",
          env.cycle, reset_cycles);
    end
  endtask

  // Reset pulses without traffic, credits only after the walk
  task reset_alone();
    for (int round = 0; round < 3; round++) begin
      int reset_cycles;
      logic [31:0] status;
      longint release_cycle;
      reset_cycles = round == 1 ? 7 : 1;
      env.reset_dut(reset_cycles);
      release_cycle = env.cycle;
      do begin
        apb.read(pb_regs_map_pkg::REG_MAINT_STATUS, status);
        foreach (env.cores[core]) begin
          if (!status[pb_regs_map_pkg::MAINT_STATUS_INIT_DONE_LSB] && env.cores[core].first_fetch_credit >= 0
              && env.cores[core].first_fetch_credit + 3 < env.cycle - 3) begin
            fail($sformatf(
                 "core %0d got a credit in cycle %0d, before INIT_DONE",
                 core,
                 env.cores[core].first_fetch_credit
                 ));
          end
        end
      end while (!status[pb_regs_map_pkg::MAINT_STATUS_INIT_DONE_LSB] &&
                 env.cycle - release_cycle < 200000);
      env.wait_credits();
      env.wait_cycles(200);
      foreach (env.cores[core]) begin
        if (env.cores[core].fetch_credits != FETCH_CREDITS || env.cores[core].data_credits != DATA_CREDITS) begin
          fail($sformatf(
               "core %0d holds %0d fetch and %0d data credits after the walk",
               core,
               env.cores[core].fetch_credits,
               env.cores[core].data_credits
               ));
        end
      end
      $display("[test] cycle %0d: reset of %0d cycles, walk of %0d cycles, credits complete",
               env.cycle, reset_cycles, env.cores[0].first_fetch_credit - release_cycle);
    end
  endtask

  // Reset values of identification registers and an unmapped address
  task registers();
    logic [31:0] value;
    bit slverr;
    boot();
    apb.read(pb_regs_map_pkg::REG_ID, value);
    if (value != pb_regs_map_pkg::ID_RESET) fail($sformatf("ID reads %08h", value));
    apb.read(pb_regs_map_pkg::REG_GEOMETRY, value);
    if (value != {8'(NUM_CORES), 8'(NUM_BANKS), 16'(SETS_PER_BANK)})
      fail($sformatf("GEOMETRY reads %08h", value));
    apb.read(pb_regs_map_pkg::REG_CFG_STATUS, value);
    if (value != pb_regs_map_pkg::CFG_STATUS_RESET) fail($sformatf("CFG_STATUS reads %08h", value));
    apb.access(1'b0, 12'hffc, '0, value, slverr);
    if (!slverr || value != 0)
      fail($sformatf("unmapped read gave %08h%s", value, slverr ? "" : " without PSLVERR"));
  endtask

  // Each data operation and its answer
  task data_ops();
    pb_line_addr_t line;
    cfg.grant_unique_pct = 100;
    cfg.grant_dirty_pct  = 0;
    boot();

    // ReadShared of a line nobody holds is granted E, the second reader gets S
    line = data_base + 1;
    env.cores[0].push_op(OP_LOAD, line);
    env.wait_quiet(20000);
    expect_grant(0, line, DRSP_DATA, GRANT_UNIQUE, "ReadShared of an unheld line");
    env.cores[1].push_op(OP_LOAD, line);
    env.wait_quiet(20000);
    expect_grant(1, line, DRSP_DATA, GRANT_SHARED, "ReadShared of a line core 0 owns");

    // Upgrade from S answered with an Ack, the old sharer invalidated
    env.cores[0].push_op(OP_STORE, line);
    env.wait_quiet(20000);
    expect_grant(0, line, DRSP_ACK, GRANT_UNIQUE, "Upgrade of a shared line");
    if (env.cores[1].l1d_state_of(line) != MESI_I)
      fail("the other sharer kept its copy after an Upgrade");

    // A fetched line is never granted E to a reader
    line = data_base + 2;
    env.cores[2].push_op(OP_FETCH, line);
    env.wait_quiet(20000);
    env.cores[3].push_op(OP_LOAD, line);
    env.wait_quiet(20000);
    expect_grant(3, line, DRSP_DATA, GRANT_SHARED, "ReadShared of a line in an L1-I");

    // Upgrade racing a ReadUnique of another core, and a WriteBack from a former owner
    for (int i = 0; i < 16; i++) begin
      line = pb_top_addr(data_base, 16 + i);
      env.cores[0].push_op(OP_LOAD, line);
      env.cores[1].push_op(OP_LOAD, line);
      env.wait_quiet(20000);
      env.cores[0].push_op(OP_STORE, line);
      env.wait_cycles(i % 4);
      env.cores[1].push_op(OP_STORE, line);
      env.wait_quiet(20000);
      env.cores[i%2].push_op(OP_EVICT, line);
      env.wait_cycles(i % 5);
      env.cores[2+i%2].push_op(OP_LOAD, line);
      env.wait_quiet(20000);
    end
  endtask

  function void expect_grant(int core, pb_line_addr_t line, pb_data_rsp_kind_e kind,
                             pb_grant_e grant, string what);
    if (!env.cores[core].last_grant.exists(line)) begin
      fail($sformatf("%s: core %0d has no answer for line %0h", what, core, line));
    end else if (env.cores[core].last_kind[line] != kind || env.cores[core].last_grant[line] != grant) begin
      fail($sformatf(
           "%s: core %0d got %s with %s, expected %s with %s",
           what,
           core,
           env.cores[core].last_kind[line].name(),
           env.cores[core].last_grant[line].name(),
           kind.name(),
           grant.name()
           ));
    end
  endfunction

  // Each Cbo operation on lines in each state
  task cbo_ops();
    pb_top_op_e cbos[3];
    cbos = '{OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL};
    boot();
    for (int c = 0; c < 3; c++) begin
      for (int state = 0; state < 6; state++) begin
        pb_line_addr_t line;
        line = pb_top_addr(data_base, 64 + c * 8 + state);
        case (state)
          1: env.cores[1].push_op(OP_LOAD, line);
          2: begin
            env.cores[1].push_op(OP_LOAD, line);
            env.cores[2].push_op(OP_FETCH, line);
          end
          3: env.cores[1].push_op(OP_STORE, line);
          4: begin
            env.cores[1].push_op(OP_STORE, line);
            env.cores[1].push_op(OP_EVICT, line);
          end
          5: env.cores[0].push_op(OP_STORE, line);
          default: ;
        endcase
        env.wait_quiet(20000);
        env.cores[0].push_op(cbos[c], line);
        env.wait_quiet(20000);
        env.cores[3].push_op(OP_LOAD, line);
        env.cores[2].push_op(OP_FETCH, line);
        env.wait_quiet(20000);
      end
    end

    // External snoops against Cbo operations in flight
    cfg.ext_rate = 200;
    for (int i = 0; i < 8; i++) cfg.ext_pool.push_back(pb_top_addr(data_base, 128 + i));
    for (int i = 0; i < 48; i++) begin
      env.cores[i%NUM_CORES].push_op(i % 3 == 0 ? OP_STORE : OP_LOAD, cfg.ext_pool[i%8]);
      env.cores[(i+1)%NUM_CORES].push_op(cbos[i%3], cfg.ext_pool[(i+3)%8]);
    end
    env.wait_quiet(100000);
    cfg.ext_rate = 0;
  endtask

  // Fetch and ReadUnique of one line from two cores in each relative timing
  task fetch_vs_store();
    boot();
    for (int round = 0; round < 32; round++) begin
      pb_line_addr_t line;
      int offset;
      line   = pb_top_addr(code_base, round * 3);
      offset = round % 8;
      env.cores[2].push_op(OP_FETCH, line);
      env.wait_quiet(20000);
      if (round % 2 != 0) begin
        env.cores[0].push_op(OP_FETCH, line + 1);
        env.wait_cycles(offset);
        env.cores[1].push_op(OP_STORE, line + 1);
      end else begin
        env.cores[1].push_op(OP_STORE, line);
        env.wait_cycles(offset);
        env.cores[0].push_op(OP_FETCH, line);
      end
      env.wait_quiet(20000);
      env.cores[3].push_op(OP_FETCH, line);
      env.cores[0].push_op(OP_LOAD, line);
      env.wait_quiet(20000);
    end
  endtask

  // DR-1: same-line pairs in consecutive cycles
  task same_line_back_to_back();
    boot();
    for (int round = 0; round < 24; round++) begin
      pb_line_addr_t line;
      line = pb_top_addr(data_base, 256 + round);
      case (round % 3)
        0: begin
          env.cores[0].push_op(OP_STORE, line);
          env.cores[1].push_op(OP_FETCH, line);
        end
        1: begin
          env.cores[0].push_op(OP_LOAD, line);
          env.cores[1].push_op(OP_LOAD, line);
          env.cores[2].push_op(OP_FETCH, line);
        end
        default: begin
          env.cores[0].push_op(OP_STORE, line);
          env.cores[1].push_op(OP_STORE, line);
          env.cores[2].push_op(OP_STORE, line);
        end
      endcase
      env.wait_quiet(20000);
      env.cores[3].push_op(OP_LOAD, line);
      env.wait_quiet(20000);
    end
  endtask

  // A store right behind a shared fill of the same line, while CompAcks wait for a slow fabric
  task same_line_after_fill();
    cfg.grant_unique_pct = 0;
    cfg.rsp_ready_pct = 10;
    boot();
    for (int round = 0; round < 32; round++) begin
      pb_line_addr_t line;
      line = pb_top_addr(data_base, 512 + round);
      env.cores[0].push_op(OP_LOAD, line);
      env.wait_cycles(cfg.read_latency_min + round % 16);
      env.cores[1].push_op(OP_STORE, line);
      env.wait_quiet(20000);
    end
  endtask

  // Set/way flush of the whole cache after traffic, memory checked line by line
  task flush_all();
    pb_top_trace graph;
    pb_line_addr_t code[$];
    pb_line_addr_t pool[$];
    int writebacks;
    boot();
    graph = new(code_base, 8, 8, 512);
    graph.lines(code);
    data_pool(16, 20, code, 8, pool);
    foreach (env.cores[core]) begin
      pb_line_addr_t trace[$];
      graph.make_program(3, 600, trace);
      env.cores[core].start_trace(trace, trace.size());
      env.cores[core].start_data(pool, 400, 100);
      env.cores[core].cbo_pct = 0;
    end
    env.wait_cycles(3000);
    apb.maint(MAINT_FLUSH_ALL, 0, 0, 0, 200000);
    drain();
    foreach (env.cores[core]) begin
      foreach (pool[i]) env.cores[core].push_op(OP_EVICT, pool[i]);
    end
    env.wait_quiet(20000);
    apb.maint(MAINT_FLUSH_ALL, 0, 0, 0, 200000);
    env.wait_quiet(20000);
    foreach (pool[i]) begin
      env.ref_model.check_current(pool[i], env.fabric.memory_value(pool[i]), env.cycle,
                                  "memory after FLUSH_ALL");
    end
    writebacks = env.fabric.requests_of(FREQ_WRITEBACK);
    apb.maint(MAINT_FLUSH_ALL, 0, 0, 0, 200000);
    env.wait_quiet(20000);
    if (env.fabric.requests_of(FREQ_WRITEBACK) != writebacks) begin
      fail("a second FLUSH_ALL on a clean cache wrote lines back");
    end
  endtask

  // Streaming traces with stores into code lines; coverage figures on request
  task streaming(bit coverage);
    pb_line_addr_t trace[$];
    pb_line_addr_t pool[$];
    logic [31:0] counts[NUM_CORES][pb_regs_map_pkg::CORE_COUNT_EVENTS];
    longint skips;
    boot();
    if (!pb_top_read_trace(TRACE_FILE, trace) || trace.size() == 0) begin
      fail($sformatf("cannot read the trace %s", TRACE_FILE));
      return;
    end
    bring_up_streaming(0);
    for (int i = 0; i < 8 && !coverage; i++) pool.push_back(trace[i*37%trace.size()]);
    if (!coverage) begin
      // Another cluster reads and writes code and data lines, and the fabric holds back
      env.ref_model.streams.loaded();
      for (int i = 0; i < 16; i++) pool.push_back(pb_top_addr(data_base, i * 3));
      cfg.ext_pool = pool;
      for (int i = 0; i < 8; i++) cfg.ext_pool.push_back(trace[(i*53+11)%trace.size()]);
      cfg.ext_rate = 15;
      cfg.req_ready_pct = 60 + $urandom_range(30);
      cfg.dout_ready_pct = 60 + $urandom_range(30);
      cfg.rsp_ready_pct = 60 + $urandom_range(30);
    end
    probe = new(env);
    if (coverage) begin
      fork
        probe.run();
      join_none
    end
    foreach (env.cores[core]) begin
      env.cores[core].start_trace(trace, coverage ? 4 * trace.size() : 2 * trace.size());
      if (!coverage) env.cores[core].start_data(pool, 300, 20);
    end
    run_for(20000);
    drain(1000000);
    probe.stop();

    // End every streamed block, then read the counters
    apb.maint(MAINT_FLUSH_ALL, 0, 0, 0, 200000);
    env.wait_quiet(20000);
    foreach (env.cores[core]) begin
      for (int e = 0; e < pb_regs_map_pkg::CORE_COUNT_EVENTS; e++) begin
        apb.read_core_count(core, e, counts[core][e]);
      end
    end
    apb.read_bank_total(pb_regs_map_pkg::BANK_COUNT_PREFETCH_SKIP, skips);
    check_streaming_counts(counts, coverage, skips);
    if (coverage) probe.report(demand_total);
    check_demand_bound();
    env.ref_model.report_misses();
    judge_predictions();
  endtask

  // Block endings add up, and the counters agree with the pins
  function void check_streaming_counts(
      logic [31:0] counts[NUM_CORES][pb_regs_map_pkg::CORE_COUNT_EVENTS], bit coverage, longint skips);
    int streamed_total;
    longint issued_total;
    longint ended_total;
    streamed_total = 0;
    issued_total = 0;
    ended_total = 0;
    foreach (env.cores[core]) begin
      longint issued;
      longint ended;
      pb_top_core model;
      model = env.cores[core];
      issued = longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_PREFETCH_ISSUED]);
      ended = longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_CONSUMED])
          + longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED])
          + longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_INVALIDATED])
          + longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_BLOCK_DROPPED]);
      $display(
          "[test] core %0d: %0d prefetches issued, %0d blocks ended, %0d streamed responses, %0d SVB hits",
          core, issued, ended, model.streamed_responses,
          counts[core][pb_regs_map_pkg::CORE_COUNT_SVB_HIT]);
      issued_total += issued;
      ended_total += ended;
      if (skips == 0 ? issued != ended : issued < ended)
        fail($sformatf("core %0d issued %0d prefetches but %0d blocks ended", core, issued, ended));
      if (counts[core][pb_regs_map_pkg::CORE_COUNT_FETCH] != model.fetches_sent) begin
        fail($sformatf(
             "core %0d FETCH counter %0d, %0d fetches sent",
             core,
             counts[core][pb_regs_map_pkg::CORE_COUNT_FETCH],
             model.fetches_sent
             ));
      end
      if (model.streamed_responses < counts[core][pb_regs_map_pkg::CORE_COUNT_SVB_HIT]
          || model.streamed_responses > counts[core][pb_regs_map_pkg::CORE_COUNT_SVB_HIT]
          + counts[core][pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT]) begin
        fail($sformatf(
             "core %0d saw %0d streamed responses against %0d SVB hits and %0d claims",
             core,
             model.streamed_responses,
             counts[core][pb_regs_map_pkg::CORE_COUNT_SVB_HIT],
             counts[core][pb_regs_map_pkg::CORE_COUNT_SVB_CLAIM_HIT]
             ));
      end
      if (longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY])
          + longint'(counts[core][pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY_DROP]) != longint'(model.retire_reports)) begin
        fail($sformatf(
             "core %0d logged %0d and dropped %0d of %0d retire reports",
             core,
             counts[core][pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY],
             counts[core][pb_regs_map_pkg::CORE_COUNT_LOG_ENTRY_DROP],
             model.retire_reports
             ));
      end
      streamed_total += model.streamed_responses;
      if (coverage) check_coverage(core, counts[core]);
    end
    $display("[test] %0d prefetches issued, %0d blocks ended, %0d skipped by the banks", issued_total, ended_total,
             skips);
    if (issued_total > ended_total + skips)
      fail($sformatf("%0d prefetches issued, %0d blocks ended and %0d skipped", issued_total, ended_total, skips));
    if (streamed_total == 0) fail("no fetch was served from an SVB");
    if (coverage) begin
      $display("FIGURE coverage_opportunity %0.1f %% target >= 80",
               opportunity_total == 0 ? 0.0 : 100.0 * real'(opportunity_streamed) / real'(opportunity_total));
      $display("FIGURE discards %0.1f %% target < 30",
               demand_total == 0 ? 100.0 : 100.0 * real'(discarded_total) / real'(demand_total));
      $display("FIGURE log_traffic %0.1f %% target < 25",
               fetch_total == 0 ? 100.0 : 100.0 * real'(log_total) / real'(fetch_total));
    end
  endfunction

  // Coverage, discard and traffic targets of one core
  function void check_coverage(int core, logic [31:0] counts[pb_regs_map_pkg::CORE_COUNT_EVENTS]);
    int  classes  [4];
    int  streamed [4];
    int  demand;
    real coverage;
    real discards;
    real traffic;
    env.ref_model.classify(core, classes, streamed);
    demand = 0;
    foreach (env.cores[core].latencies[i]) demand += !env.cores[core].latencies[i].next_line;
    opportunity_total += longint'(classes[pb_top_ref::MISS_OPPORTUNITY]);
    opportunity_streamed += longint'(streamed[pb_top_ref::MISS_OPPORTUNITY]);
    demand_total += longint'(demand);
    discarded_total += longint'(counts[pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED]);
    log_total += longint'(counts[pb_regs_map_pkg::CORE_COUNT_LOG_READ])
        + longint'(counts[pb_regs_map_pkg::CORE_COUNT_LOG_WRITE]);
    fetch_total += longint'(env.cores[core].fetches_sent);
    coverage = classes[pb_top_ref::MISS_OPPORTUNITY] == 0 ? 0.0
        : real'(streamed[pb_top_ref::MISS_OPPORTUNITY]) / real'(classes[pb_top_ref::MISS_OPPORTUNITY]);
    discards = demand == 0 ? 1.0 : real'(counts[pb_regs_map_pkg::CORE_COUNT_BLOCK_DISCARDED]) / real'(demand);
    traffic = env.cores[core].fetches_sent == 0 ? 1.0
        : real'(counts[pb_regs_map_pkg::CORE_COUNT_LOG_READ] + counts[pb_regs_map_pkg::CORE_COUNT_LOG_WRITE])
        / real'(env.cores[core].fetches_sent);
    $display(
        "[test] core %0d: opportunity coverage %0.1f%% (target 80%%), discards %0.1f%% (under 30%%), log traffic %0.1f%% (under 25%%)",
        core, 100.0 * coverage, 100.0 * discards, 100.0 * traffic);
    if (coverage < 0.8)
      fail($sformatf("core %0d opportunity coverage %0.1f%%", core, 100.0 * coverage));
    if (discards >= 0.3)
      fail($sformatf("core %0d discards %0.1f%% of demand fetches", core, 100.0 * discards));
    if (traffic >= 0.25)
      fail($sformatf("core %0d log traffic %0.1f%% of fetches", core, 100.0 * traffic));
  endfunction

  // Demand fetch hit latency with four cores streaming and data traffic
  task loaded_latency();
    pb_line_addr_t trace[$];
    pb_line_addr_t pool[$];
    int hits[$];
    longint warm;
    longint close;
    longint notices;
    longint notice_drops;
    longint skips;
    longint index_dropped;
    boot();
    if (!pb_top_read_trace(TRACE_FILE, trace) || trace.size() == 0) begin
      fail($sformatf("cannot read the trace %s", TRACE_FILE));
      return;
    end
    bring_up_streaming(0);
    env.ref_model.streams.loaded();
    cfg.fetch_think_max = 0;
    for (int i = 0; i < 64; i++) pool.push_back(pb_top_addr(data_base, i));

    // Start more fetches and data operations than the window can take
    foreach (env.cores[core]) begin
      env.cores[core].start_trace(trace, LOADED_PASSES * trace.size());
      env.cores[core].start_data(pool, LOADED_DATA_OPS, 300);
    end
    warm = env.cycle + 5000;
    run_for(5000);
    bank_stats().open(env.cycle);
    run_for(25000);
    close = env.cycle;
    bank_stats().close(close);

    // Check that the load lasted the whole window
    foreach (env.cores[core]) begin
      $display("[test] core %0d at the window's end: %0d fetches and %0d data operations still to come",
               core, env.cores[core].trace_left, env.cores[core].data_left);
      if (env.cores[core].trace_left <= 0 || env.cores[core].data_left <= 0)
        fail($sformatf("core %0d ran out of traffic before the window ended", core));
    end
    drain(1000000);
    report_presence("loaded", notices, notice_drops, skips, index_dropped);

    // Take the demand fetch hits requested inside the window
    foreach (env.cores[core]) begin
      foreach (env.cores[core].latencies[i]) begin
        if (env.cores[core].latencies[i].next_line || env.cores[core].latencies[i].fabric_read)
          continue;
        if (env.cores[core].latencies[i].t0 < warm || env.cores[core].latencies[i].t0 >= close)
          continue;
        hits.push_back(env.cores[core].latencies[i].latency);
      end
    end
    hits.sort();
    if (hits.size() == 0) begin
      fail("no demand fetch hit measured");
    end else begin
      int p99;
      int p999;
      p99 = hits[(hits.size()*99)/100];
      p999 = hits[(hits.size()*999)/1000];
      $display(
          "[test] %0d demand fetch hits: median %0d, 99th percentile %0d, 99.9th percentile %0d, worst %0d cycles (target %0d)",
          hits.size(), hits[hits.size()/2], p99, p999, hits[$], LOADED_P99_TARGET);
      $display("FIGURE loaded_p99_first_beat %0d cycles target %0d", p99, LOADED_P99_TARGET);
      $display("FIGURE loaded_p999_first_beat %0d cycles", p999);
      report_bank_load();
      report_fetch_split(warm, close, p99);
      if (p99 > LOADED_P99_TARGET)
        fail($sformatf("99th percentile demand fetch hit latency %0d cycles", p99));
    end
  endtask

  // Print the load of every bank over the measured window
  function void report_bank_load();
    pb_top_bank_stats stats;
    real per_hundred;
    stats = bank_stats();
    per_hundred = 100.0 / real'(stats.window_cycles);
    $display("[test] bank load over %0d cycles, operations issued per 100 cycles", stats.window_cycles);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      string rates;
      rates = "";
      for (int kind = 0; kind < pb_top_bank_stats::LOAD_KINDS; kind++) begin
        rates = {rates, $sformatf(" %s %0.1f",
                                  pb_top_bank_stats::load_name(pb_top_bank_stats::load_e'(kind)),
                                  per_hundred * real'(stats.loads[bank][kind]))};
      end
      $display("FIGURE loaded_bank%0d_data_slots %0.1f %% of slots", bank,
               200.0 * real'(stats.slot_ops[bank]) / real'(stats.window_cycles));
      $display("FIGURE loaded_bank%0d_rates%s no_answer %0.1f aged %0.1f per 100 cycles", bank, rates,
               per_hundred * real'(stats.silent_ops[bank]), per_hundred * real'(stats.aged_ops[bank]));
    end
  endfunction

  // Split the demand fetch hits at or above the p99 by where they waited
  function void report_fetch_split(longint warm, longint close, int p99);
    pb_top_bank_stats stats;
    int tail;
    int unmatched;
    int retried;
    real front;
    real queued;
    real pipeline;
    real lanes;
    real port;
    real waits[pb_top_bank_stats::WAIT_REASONS];
    int latencies[$];
    int found[$];
    int unmatched_latency;
    int with_data;
    stats = bank_stats();
    tail = 0;
    unmatched = 0;
    unmatched_latency = 0;
    with_data = 0;
    retried = 0;
    front = 0.0;
    queued = 0.0;
    pipeline = 0.0;
    lanes = 0.0;
    port = 0.0;
    foreach (waits[reason]) waits[reason] = 0.0;

    // Match every hit to its path through the bank
    foreach (env.cores[core]) begin
      foreach (env.cores[core].latencies[i]) begin
        pb_top_core::latency_t record;
        pb_top_bank_stats::fetch_t fetch;
        longint t_first;
        int index;
        record = env.cores[core].latencies[i];
        if (record.next_line || record.fabric_read || record.t0 < warm || record.t0 >= close) continue;
        t_first = record.t0 + longint'(record.latency);
        index = stats.find(core, record.addr, record.t0, t_first);
        latencies.push_back(record.latency);
        found.push_back(index);
        if (record.latency < p99) continue;
        if (index < 0) begin
          unmatched++;
          unmatched_latency += record.latency;
          continue;
        end
        fetch = stats.fetches[index];
        tail++;
        with_data += int'(record.t0 <= stats.last_data);
        retried += int'(fetch.issues > 1);
        front += real'(fetch.t_push - record.t0);
        queued += real'(fetch.t_issue - fetch.t_push);
        pipeline += real'(fetch.t_decide - fetch.t_issue);
        lanes += real'(fetch.t_lane - fetch.t_decide);
        port += real'(t_first - fetch.t_lane);
        foreach (waits[reason]) waits[reason] += real'(fetch.waits[reason]);
      end
    end

    // Print the mean split of the tail
    if (tail == 0) begin
      $display("[test] no hit at or above the p99 went through a bank, %0d unmatched", unmatched);
      return;
    end
    $display("[test] %0d bank hits at or above the p99 (%0d retried), mean cycles below", tail, retried);
    $display("[test] demand data last issued in cycle %0d, window %0d to %0d, %0d of those hits began before it",
             stats.last_data, stats.window_start, stats.window_start + stats.window_cycles, with_data);
    if (unmatched > 0) begin
      $display("[test] %0d hits at or above the p99 never entered a bank fetch queue, mean %0.1f cycles",
               unmatched, real'(unmatched_latency) / real'(unmatched));
    end
    $display("FIGURE loaded_p99_crossbar %0.1f cycles", front / real'(tail));
    $display("FIGURE loaded_p99_bank_queue %0.1f cycles", queued / real'(tail));
    $display("FIGURE loaded_p99_pipeline %0.1f cycles", pipeline / real'(tail));
    $display("FIGURE loaded_p99_lanes_port %0.1f cycles (data read and lane %0.1f, port %0.1f)",
             (lanes + port) / real'(tail), lanes / real'(tail), port / real'(tail));

    // Print each cause of queue wait and the p99 without it
    foreach (waits[reason]) begin
      pb_top_bank_stats::wait_e cause;
      cause = pb_top_bank_stats::wait_e'(reason);
      $display("FIGURE loaded_p99_wait_%s %0.2f cycles, p99 %0d without it",
               pb_top_bank_stats::wait_name(cause), waits[reason] / real'(tail),
               p99_without(latencies, found, '{cause}));
    end

    // Bound the gain of each arbitration change by the waits it removes
    $display("[test] p99 with the waits of one change removed (a bound, the load stays):");
    $display("[test]   fetch ahead of demand data: %0d", p99_without(
             latencies, found, '{pb_top_bank_stats::WAIT_DATA, pb_top_bank_stats::WAIT_SLOT_DATA}));
    $display("[test]   no-answer operations below demand: %0d", p99_without(
             latencies, found, '{pb_top_bank_stats::WAIT_URGENT_SILENT, pb_top_bank_stats::WAIT_WALK}));
    $display("[test]   two fetch heads per core: %0d", p99_without(
             latencies, found, '{pb_top_bank_stats::WAIT_BEHIND_ISSUED}));
    $display("[test]   data slot to the oldest fetch over prefetch and log: %0d", p99_without(
             latencies, found, '{pb_top_bank_stats::WAIT_SLOT_LOW, pb_top_bank_stats::WAIT_LOW}));
    $display("[test]   all four: %0d", p99_without(latencies, found, '{
             pb_top_bank_stats::WAIT_DATA, pb_top_bank_stats::WAIT_SLOT_DATA,
             pb_top_bank_stats::WAIT_URGENT_SILENT, pb_top_bank_stats::WAIT_WALK,
             pb_top_bank_stats::WAIT_BEHIND_ISSUED, pb_top_bank_stats::WAIT_SLOT_LOW,
             pb_top_bank_stats::WAIT_LOW}));
  endfunction

  // The p99 of the hits with some causes of queue wait taken out
  function int p99_without(int latencies[$], int found[$], pb_top_bank_stats::wait_e causes[]);
    int shortened[$];
    pb_top_bank_stats stats;
    stats = bank_stats();
    foreach (latencies[i]) begin
      int latency;
      latency = latencies[i];
      if (found[i] >= 0) begin
        foreach (causes[cause]) latency -= stats.fetches[found[i]].waits[causes[cause]];
      end
      shortened.push_back(latency);
    end
    shortened.sort();
    return shortened[(shortened.size() * 99) / 100];
  endfunction

  // Prefetch never starves demand: every demand fetch hit ends within a bound
  function void check_demand_bound();
    foreach (env.cores[core]) begin
      foreach (env.cores[core].latencies[i]) begin
        pb_top_core::latency_t record;
        record = env.cores[core].latencies[i];
        if (record.next_line || record.fabric_read || record.latency <= DEMAND_BOUND) continue;
        fail($sformatf(
             "core %0d demand fetch of line %0h hit after %0d cycles, bound %0d",
             core,
             record.addr,
             record.latency,
             DEMAND_BOUND
             ));
        return;
      end
    end
  endfunction

  // Latency of the fetches of one core
  function void report_latency(int core);
    int hits[$];
    foreach (env.cores[core].latencies[i]) begin
      if (!env.cores[core].latencies[i].fabric_read)
        hits.push_back(env.cores[core].latencies[i].latency);
    end
    hits.sort();
    if (hits.size() > 0) begin
      $display(
          "[test] core %0d: %0d fetches answered without a fabric read, median %0d, worst %0d cycles",
          core, hits.size(), hits[hits.size()/2], hits[$]);
    end
  endfunction
endclass
