// Top-level testbench of the L2

module tb_pb_l2;
  import pb_pkg::*;
  import pb_top_tb_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int CYCLES_MAX = 3_000_000;

  logic clk;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  pb_l2_core_if core_if (.i_clk(clk));
  pb_l2_fab_if fab_if (
      .i_clk  (clk),
      .i_rst_n(core_if.i_rst_n)
  );
  pb_l2_apb_if apb_if (
      .i_clk  (clk),
      .i_rst_n(core_if.i_rst_n)
  );
  pb_l2_stream_if stream_if (.i_clk(clk));

  pb_l2_top u_dut (
      .i_clk            (clk),
      .i_rst_n          (core_if.i_rst_n),
      .o_irq            (apb_if.o_irq),
      .i_fetch_valid    (core_if.i_fetch_valid),
      .i_fetch_req      (core_if.i_fetch_req),
      .o_fetch_credit   (core_if.o_fetch_credit),
      .o_fetch_rsp_valid(core_if.o_fetch_rsp_valid),
      .o_fetch_rsp      (core_if.o_fetch_rsp),
      .i_data_valid     (core_if.i_data_valid),
      .i_data_req       (core_if.i_data_req),
      .o_data_credit    (core_if.o_data_credit),
      .o_data_rsp_valid (core_if.o_data_rsp_valid),
      .o_data_rsp       (core_if.o_data_rsp),
      .o_snoop_valid    (core_if.o_snoop_valid),
      .o_snoop          (core_if.o_snoop),
      .i_snoop_credit   (core_if.i_snoop_credit),
      .i_snoop_rsp_valid(core_if.i_snoop_rsp_valid),
      .i_snoop_rsp      (core_if.i_snoop_rsp),
      .i_retire_valid   (core_if.i_retire_valid),
      .i_retire         (core_if.i_retire),
      .o_fab_req_valid  (fab_if.o_fab_req_valid),
      .i_fab_req_ready  (fab_if.i_fab_req_ready),
      .o_fab_req        (fab_if.o_fab_req),
      .o_fab_dout_valid (fab_if.o_fab_dout_valid),
      .i_fab_dout_ready (fab_if.i_fab_dout_ready),
      .o_fab_dout       (fab_if.o_fab_dout),
      .i_fab_snp_valid  (fab_if.i_fab_snp_valid),
      .o_fab_snp_ready  (fab_if.o_fab_snp_ready),
      .i_fab_snp        (fab_if.i_fab_snp),
      .o_fab_rsp_valid  (fab_if.o_fab_rsp_valid),
      .i_fab_rsp_ready  (fab_if.i_fab_rsp_ready),
      .o_fab_rsp        (fab_if.o_fab_rsp),
      .i_fab_din_valid  (fab_if.i_fab_din_valid),
      .o_fab_din_ready  (fab_if.o_fab_din_ready),
      .i_fab_din        (fab_if.i_fab_din),
      .i_fab_comp_valid (fab_if.i_fab_comp_valid),
      .o_fab_comp_ready (fab_if.o_fab_comp_ready),
      .i_fab_comp       (fab_if.i_fab_comp),
      .i_psel           (apb_if.i_psel),
      .i_penable        (apb_if.i_penable),
      .i_pwrite         (apb_if.i_pwrite),
      .i_paddr          (apb_if.i_paddr),
      .i_pwdata         (apb_if.i_pwdata),
      .o_prdata         (apb_if.o_prdata),
      .o_pready         (apb_if.o_pready),
      .o_pslverr        (apb_if.o_pslverr)
  );

  // Watch the stream engines and SVBs for the coverage tests
  // A netlist has none of these inner nets, so the gate-level run leaves the watchers out.
`ifndef PB_GATE_LEVEL
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_watch
    assign stream_if.ptr_valid[core] = u_dut.g_core[core].fetch_ptr_valid &&
        u_dut.g_core[core].fetch_ptr.valid;
    assign stream_if.ptr_addr[core] = u_dut.g_core[core].fetch_ptr_addr;
    assign stream_if.stream_en[core] = u_dut.g_core[core].u_stream_engine.i_stream_en;
    assign stream_if.alloc_fire[core] = u_dut.g_core[core].alloc_valid &&
        u_dut.g_core[core].alloc_ready;
    assign stream_if.alloc_addr[core] = u_dut.g_core[core].alloc_addr;
    assign stream_if.alloc_stream[core] = u_dut.g_core[core].alloc_stream;
    assign stream_if.alloc_gen[core] = u_dut.g_core[core].alloc_gen;
    assign stream_if.alloc_entry[core] = u_dut.g_core[core].alloc_entry;
    assign stream_if.pf_valid[core] = u_dut.g_core[core].pf_valid;
    assign stream_if.pf_beat[core] = u_dut.g_core[core].pf_beat;
    assign stream_if.looked_up_skip[core] =
        (u_dut.g_core[core].u_stream_engine.probe_skip &&
         u_dut.g_core[core].u_stream_engine.probe_looked_up) ||
        u_dut.g_core[core].u_stream_engine.alloc_withdraw;
    assign stream_if.looked_up_addr[core] = u_dut.g_core[core].u_stream_engine.alloc_withdraw ?
        u_dut.g_core[core].u_stream_engine.alloc_addr_r :
        u_dut.g_core[core].u_stream_engine.probe_entry_r.addr;
    for (genvar kind = 0; kind < SVB_END_KINDS; kind++) begin : g_kind
      assign stream_if.block_end[core][kind] = u_dut.g_core[core].svb_end[kind];
    end
    for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
      assign stream_if.stream_state[core][stream] =
          u_dut.g_core[core].u_stream_engine.g_stream[stream].u_stream.state_r;
      assign stream_if.stream_gen[core][stream] =
          u_dut.g_core[core].u_stream_engine.g_stream[stream].u_stream.gen_r;
    end
    assign stream_if.log_offer[core] = u_dut.g_core[core].u_log_writer.offer;
  end

`endif

  // Protocol checks on every port
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_check
    pb_l2_core_checker #(
        .CORE(core)
    ) u_check (
        .i_clk            (clk),
        .i_rst_n          (core_if.i_rst_n),
        .i_fetch_valid    (core_if.i_fetch_valid[core]),
        .i_fetch_req      (core_if.i_fetch_req[core]),
        .i_fetch_credit   (core_if.o_fetch_credit[core]),
        .i_fetch_rsp_valid(core_if.o_fetch_rsp_valid[core]),
        .i_fetch_rsp      (core_if.o_fetch_rsp[core]),
        .i_data_valid     (core_if.i_data_valid[core]),
        .i_data_req       (core_if.i_data_req[core]),
        .i_data_credit    (core_if.o_data_credit[core]),
        .i_data_rsp_valid (core_if.o_data_rsp_valid[core]),
        .i_data_rsp       (core_if.o_data_rsp[core]),
        .i_snoop_valid    (core_if.o_snoop_valid[core]),
        .i_snoop          (core_if.o_snoop[core]),
        .i_snoop_credit   (core_if.i_snoop_credit[core]),
        .i_snoop_rsp_valid(core_if.i_snoop_rsp_valid[core]),
        .i_snoop_rsp      (core_if.i_snoop_rsp[core])
    );
  end

  pb_l2_fab_checker u_fab_check (
      .i_clk       (clk),
      .i_rst_n     (core_if.i_rst_n),
      .i_req_valid (fab_if.o_fab_req_valid),
      .i_req_ready (fab_if.i_fab_req_ready),
      .i_req       (fab_if.o_fab_req),
      .i_dout_valid(fab_if.o_fab_dout_valid),
      .i_dout_ready(fab_if.i_fab_dout_ready),
      .i_dout      (fab_if.o_fab_dout),
      .i_snp_valid (fab_if.i_fab_snp_valid),
      .i_snp_ready (fab_if.o_fab_snp_ready),
      .i_snp       (fab_if.i_fab_snp),
      .i_rsp_valid (fab_if.o_fab_rsp_valid),
      .i_rsp_ready (fab_if.i_fab_rsp_ready),
      .i_rsp       (fab_if.o_fab_rsp),
      .i_din_valid (fab_if.i_fab_din_valid),
      .i_din_ready (fab_if.o_fab_din_ready),
      .i_din       (fab_if.i_fab_din),
      .i_comp_valid(fab_if.i_fab_comp_valid),
      .i_comp_ready(fab_if.o_fab_comp_ready),
      .i_comp      (fab_if.i_fab_comp)
  );

  pb_l2_apb_checker u_apb_check (
      .i_clk   (clk),
      .i_rst_n (core_if.i_rst_n),
      .i_pready(apb_if.o_pready),
      .i_irq   (apb_if.o_irq)
  );

  // Watch the queues, arbiter and lanes of every bank
`ifndef PB_GATE_LEVEL
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_monitor
    pb_l2_bank_monitor #(
        .BANK(bank)
    ) u_monitor (
        .i_clk            (clk),
        .i_rst_n          (core_if.i_rst_n && u_dut.g_bank[bank].u_bank.i_rst_n),
        .i_fetch_valid    (u_dut.g_bank[bank].u_bank.i_fetch_valid),
        .i_fetch_ready    (u_dut.g_bank[bank].u_bank.o_fetch_ready),
        .i_fetch_req      (u_dut.g_bank[bank].u_bank.i_fetch_req),
        .i_low_valid      (u_dut.g_bank[bank].u_bank.i_low_valid),
        .i_low_ready      (u_dut.g_bank[bank].u_bank.o_low_ready),
        .i_low_req        (u_dut.g_bank[bank].u_bank.i_low_req),
        .i_head_valid     (u_dut.g_bank[bank].u_bank.u_arb.head_valid),
        .i_ready          (u_dut.g_bank[bank].u_bank.u_arb.cand_ready),
        .i_stall          (u_dut.g_bank[bank].u_bank.u_arb.i_stall),
        .i_slot_busy      (u_dut.g_bank[bank].u_bank.u_arb.slot_busy),
        .i_pick           (u_dut.g_bank[bank].u_bank.u_arb.pick),
        .i_pick_op        (u_dut.g_bank[bank].u_bank.u_arb.pick_op),
        .i_issue_valid    (u_dut.g_bank[bank].u_bank.u_arb.o_issue_valid),
        .i_issue          (u_dut.g_bank[bank].u_bank.u_arb.o_issue),
        .i_fb_valid       (u_dut.g_bank[bank].u_bank.u_arb.i_fb_valid),
        .i_fb             (u_dut.g_bank[bank].u_bank.u_arb.i_fb),
        .i_lane_push_valid(u_dut.g_bank[bank].u_bank.u_lanes.i_push_valid),
        .i_lane_push      (u_dut.g_bank[bank].u_bank.u_lanes.i_push),
        .i_lane_valid     (u_dut.g_bank[bank].u_bank.o_lane_valid),
        .i_lane_beat      (u_dut.g_bank[bank].u_bank.o_lane_beat),
        .i_lane_ready     (u_dut.g_bank[bank].u_bank.i_lane_ready)
    );
  end

`endif

  // Hold every check off over the first edge, at which the reset register still holds its
  // power-up value and the units may run on state that no reset has set
  initial begin
    $assertoff;
    @(posedge clk);
    #1 $asserton;
  end

  // Run the test named by +pb_test
  initial begin
    string name;
    longint unsigned seed;
    pb_top_cfg cfg;
    pb_top_env env;
    pb_top_tests tests;
    int errors;

    if (!$value$plusargs("pb_test=%s", name)) name = "tc_one_core";
    if (!$value$plusargs("pb_ram_seed=%d", seed)) seed = 1;
    cfg = new(name, seed);
    env = new(cfg, core_if, fab_if, apb_if);
    env.stream_vif = stream_if;
    tests = new(env);
    $display("[tb] test %s, seed %0d, %0d banks of %0d sets", name, seed, NUM_BANKS, SETS_PER_BANK);

    fork
      env.run();
    join_none
    tests.run();
    env.wait_cycles(10);

    // Verdict
    env.report_progress("end");
    errors = env.errors();
    if (tests.failure != "") begin
      $display("FAIL %s: %s", name, tests.failure);
      $fatal(1, "test failed");
    end else if (errors > 0) begin
      $display("FAIL %s: %0d errors in the models, the first is printed above", name, errors);
      $fatal(1, "test failed");
    end
    $display("PASS %s", name);
    $finish;
  end

  // Stop a run that never ends
  initial begin
    repeat (CYCLES_MAX) @(posedge clk);
    $display("FAIL %0s: no verdict after %0d cycles", "tb_pb_l2", CYCLES_MAX);
    $fatal(1, "time-out");
  end

endmodule
