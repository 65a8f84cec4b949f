// Bank testbench top

module tb_pb_bank #(
    parameter string TEST = "",
    parameter int BANK_ID = 0
);
  import pb_pkg::*;

  pb_bank_tb_if bank_if ();

  // Clock
  initial bank_if.i_clk = 1'b0;
  always #5 bank_if.i_clk = ~bank_if.i_clk;

  // The testbench fabric takes a CompAck at the bank port, so it leaves the pins there
  pb_txn_id_t comp_ack_txn;
  assign comp_ack_txn = pb_txn_id_t'(bank_if.o_comp_ack[TXN_ID_W-1:0]);

  // Bank under test
  pb_bank #(
      .BANK_ID(BANK_ID)
  ) u_bank (
      .i_clk                (bank_if.i_clk),
      .i_rst_n              (bank_if.i_rst_n),
      .i_cfg                (bank_if.i_cfg),
      .i_fetch_valid        (bank_if.i_fetch_valid),
      .o_fetch_ready        (bank_if.o_fetch_ready),
      .i_fetch_req          (bank_if.i_fetch_req),
      .i_data_valid         (bank_if.i_data_valid),
      .o_data_ready         (bank_if.o_data_ready),
      .i_data_req           (bank_if.i_data_req),
      .i_data_line          (bank_if.i_data_line),
      .i_low_valid          (bank_if.i_low_valid),
      .o_low_ready          (bank_if.o_low_ready),
      .i_low_req            (bank_if.i_low_req),
      .i_low_line           (bank_if.i_low_line),
      .i_index_valid        (bank_if.i_index_valid),
      .i_index_req          (bank_if.i_index_req),
      .i_promote_valid      (bank_if.i_promote_valid),
      .i_promote            (bank_if.i_promote),
      .o_lane_valid         (bank_if.o_lane_valid),
      .o_lane_beat          (bank_if.o_lane_beat),
      .i_lane_ready         (bank_if.i_lane_ready),
      .i_snoop_rsp_valid    (bank_if.i_snoop_rsp_valid),
      .i_snoop_rsp          (bank_if.i_snoop_rsp),
      .o_fab_req_valid      (bank_if.o_fab_req_valid),
      .i_fab_req_ready      (bank_if.i_fab_req_ready),
      .o_fab_req            (bank_if.o_fab_req),
      .o_wb_valid           (bank_if.o_wb_valid),
      .i_wb_ready           (bank_if.i_wb_ready),
      .o_wb                 (bank_if.o_wb),
      .i_fab_data_valid     (bank_if.i_fab_data_valid),
      .i_fab_data           (bank_if.i_fab_data),
      .i_fab_comp_valid     (bank_if.i_fab_comp_valid),
      .i_fab_comp           (bank_if.i_fab_comp),
      .i_ext_snoop_valid    (bank_if.i_ext_snoop_valid),
      .o_ext_snoop_ready    (bank_if.o_ext_snoop_ready),
      .i_ext_snoop          (bank_if.i_ext_snoop),
      .o_ext_snoop_rsp_valid(bank_if.o_ext_snoop_rsp_valid),
      .i_ext_snoop_rsp_ready(bank_if.i_ext_snoop_rsp_ready),
      .o_ext_snoop_rsp      (bank_if.o_ext_snoop_rsp),
      .o_comp_ack_valid     (bank_if.o_comp_ack_valid),
      .i_comp_ack_ready     (bank_if.i_comp_ack_ready),
      .o_comp_ack           (bank_if.o_comp_ack),
      .i_comp_ack_done_valid(bank_if.o_comp_ack_valid && bank_if.i_comp_ack_ready),
      .i_comp_ack_done      (comp_ack_txn.mshr),
      .i_walk_valid         (bank_if.i_walk_valid),
      .o_walk_ready         (bank_if.o_walk_ready),
      .i_walk               (bank_if.i_walk),
      .o_walk_rsp_valid     (bank_if.o_walk_rsp_valid),
      .o_walk_rsp           (bank_if.o_walk_rsp),
      .i_wb_collect         (bank_if.i_wb_collect),
      .o_walk_wb_live       (bank_if.o_walk_wb_live),
      .o_events             (bank_if.o_events),
      .o_err_valid          (bank_if.o_err_valid),
      .o_err                (bank_if.o_err)
  );

  // Hierarchical name of this module, without the function's own scope
  function automatic string scope_of_bank();
    string name;
    name = $sformatf("%m");
    for (int c = name.len() - 1; c > 0; c--) begin
      if (name.getc(c) == ".") return {name.substr(0, c - 1), ".u_bank"};
    end
    return "u_bank";
  endfunction

  // Test to run: +pb_test=<name>, or the parameter
  string test_name = TEST;

  // Run the test
  initial begin
    pb_bank_tb_pkg::pb_tb_env env;
    pb_bank_tb_pkg::pb_tb_tests tests;
    pb_bank_tb_pkg::pb_tb_backdoor backdoor;
    int seed;
    void'($value$plusargs("pb_test=%s", test_name));
    if (!$value$plusargs("pb_ram_seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    pb_bank_tb_pkg::pb_tb_log::verbose = $test$plusargs("pb_tb_verbose");
    env = new(bank_if, BANK_ID, test_name);
    bank_if.i_rst_n = 1'b0;
    bank_if.i_cfg = env.cfg;
    env.drive_idle();
    backdoor = new(scope_of_bank());
    tests = new(env, backdoor);
    $display("bank testbench: test %s, seed %0d", test_name, seed);
    fork
      env.run_loop();
    join_none
    tests.run(test_name);
  end

  // List the RAM wrappers of the bank on request, to find the backdoor paths
  initial begin
    if ($test$plusargs("pb_tb_list_rams")) begin
      string seen[string];
      #1;
      foreach (pb_macro_sim_pkg::instance_path[i]) begin
        string path;
        int cut;
        path = pb_macro_sim_pkg::instance_path[i];
        cut = 0;
        for (int c = 0; c + 8 <= path.len(); c++) begin
          if (path.substr(c, c + 7) == ".g_macro") begin
            cut = c;
            break;
          end
        end
        if (cut > 0) path = path.substr(0, cut - 1);
        if (!seen.exists(path)) begin
          seen[path] = pb_macro_sim_pkg::instance_kind[i];
          $display("RAM wrapper %s built from %s", path, pb_macro_sim_pkg::instance_kind[i]);
        end
      end
    end
  end

  // Dump the bank's ports on request, for triage
  initial begin
    if ($test$plusargs("pb_tb_dump")) begin
      $dumpfile("bank_ports.vcd");
      $dumpvars(1, u_bank);
    end
  end

  // Give up on a test that runs away
  initial begin
    #50ms;
    $display("FAIL %s: simulation time limit reached", test_name);
    $fatal(1, "time limit");
  end

endmodule
