// Models around the L2 and the clock loop that runs them

// Transfers that a reset taken by every agent with the pin can cut
typedef enum {
  CUT_NONE,
  CUT_APB,
  CUT_SNOOP_ANSWER,
  CUT_WRITEBACK,
  CUT_READ_DATA,
  CUT_SNOOP_HELD,
  CUT_COMP_HELD
} pb_top_cut_e;

class pb_top_env;
  pb_top_cfg cfg;
  pb_top_ref ref_model;
  pb_top_core cores[NUM_CORES];
  pb_top_fabric fabric;
  pb_top_apb apb;
  virtual pb_l2_core_if core_vif;
  virtual pb_l2_fab_if fab_vif;
  virtual pb_l2_apb_if apb_vif;
  virtual pb_l2_stream_if stream_vif;

  longint cycle;
  bit pin_before;
  bit was_reset;
  int resets;
  longint reset_release;

  // Armed cut: the edge at which it is due drives the pin low and resets every agent with it
  pb_top_cut_e cut_kind;
  int cut_core;
  int cut_after;
  int apb_sel_edges;
  int held_edges;
  bit cut_fired;
  longint cut_cycle;

  function new(pb_top_cfg cfg, virtual pb_l2_core_if core_vif, virtual pb_l2_fab_if fab_vif,
               virtual pb_l2_apb_if apb_vif);
    this.cfg = cfg;
    this.core_vif = core_vif;
    this.fab_vif = fab_vif;
    this.apb_vif = apb_vif;
    ref_model = new(cfg);
    fabric = new(cfg, ref_model, fab_vif);
    ref_model.fabric = fabric;
    ref_model.streams.fabric = fabric;
    for (int core = 0; core < NUM_CORES; core++) begin
      cores[core] = new(core, cfg, ref_model, core_vif);
      cores[core].fabric = fabric;
      ref_model.cores[core] = cores[core];
    end
    apb = new(apb_vif);
  endfunction

  // Errors found by every model
  function int errors();
    int total;
    total = ref_model.errors + fabric.errors + apb.errors;
    foreach (cores[core]) total += cores[core].errors;
    total += bank_stats().victim_wrong_bank;
    return total;
  endfunction

  // Drive every input of the block to its idle value
  task drive_idle();
    core_vif.i_rst_n <= 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      core_vif.i_fetch_valid[core] <= 1'b0;
      core_vif.i_fetch_req[core] <= '0;
      core_vif.i_data_valid[core] <= 1'b0;
      core_vif.i_data_req[core] <= '0;
      core_vif.i_snoop_credit[core] <= 1'b0;
      core_vif.i_snoop_rsp_valid[core] <= 1'b0;
      core_vif.i_snoop_rsp[core] <= '0;
      core_vif.i_retire_valid[core] <= 1'b0;
      core_vif.i_retire[core] <= '0;
    end
    fab_vif.i_fab_req_ready <= 1'b0;
    fab_vif.i_fab_dout_ready <= 1'b0;
    fab_vif.i_fab_snp_valid <= 1'b0;
    fab_vif.i_fab_snp <= '0;
    fab_vif.i_fab_rsp_ready <= 1'b0;
    fab_vif.i_fab_din_valid <= 1'b0;
    fab_vif.i_fab_din <= '0;
    fab_vif.i_fab_comp_valid <= 1'b0;
    fab_vif.i_fab_comp <= '0;
    apb.idle();
  endtask

  // Arm a cut, which the first edge that meets its condition takes
  function void arm_cut(pb_top_cut_e kind, int core = 0, int after = 1);
    cut_kind = kind;
    cut_core = core;
    cut_after = after;
    held_edges = 0;
    cut_fired = 0;
  endfunction

  // The pins sampled at this edge show the armed transfer half done
  function bit cut_due();
    bit sel;
    bit held;
    held = 0;
    sel = apb_vif.i_psel === 1'b1;
    apb_sel_edges = sel ? apb_sel_edges + 1 : 0;
    if (cut_kind == CUT_NONE || !core_vif.i_rst_n || !pin_before) return 0;
    case (cut_kind)
      CUT_APB: return sel && apb_sel_edges == cut_after;
      CUT_SNOOP_ANSWER: begin
        return core_vif.i_snoop_rsp_valid[cut_core] && core_vif.i_snoop_rsp[cut_core].has_data
            && !core_vif.i_snoop_rsp[cut_core].beat;
      end
      CUT_WRITEBACK: begin
        return core_vif.i_data_valid[cut_core] && core_vif.i_data_req[cut_core].op == DOP_WRITEBACK
            && !core_vif.i_data_req[cut_core].beat;
      end
      CUT_READ_DATA: return fab_vif.i_fab_din_valid && fab_vif.o_fab_din_ready && !fab_vif.i_fab_din.beat;
      CUT_SNOOP_HELD: held = fab_vif.i_fab_snp_valid && !fab_vif.o_fab_snp_ready;
      default: held = fab_vif.i_fab_comp_valid && !fab_vif.o_fab_comp_ready;
    endcase
    held_edges = held ? held_edges + 1 : 0;
    return held_edges == cut_after;
  endfunction

  // One clock edge for every model
  task step();
    bit reset_now;
    bit cut_now;
    cycle++;

    // Drop the pin together with every agent's transfers when an armed cut is due
    cut_now = cut_due();
    if (cut_now) begin
      core_vif.i_rst_n <= 1'b0;
      apb.cut();
      cut_kind  = CUT_NONE;
      cut_fired = 1;
      cut_cycle = cycle;
    end

    // Stay in reset one edge longer than the pin, as the block's registered reset does
    reset_now = !core_vif.i_rst_n || !pin_before || cut_now;
    pin_before = core_vif.i_rst_n;
    fabric.tick(cycle, reset_now);
    for (int core = 0; core < NUM_CORES; core++) cores[core].tick(cycle, reset_now);
    if (reset_now && !was_reset) begin
      ref_model.reset_to_memory(cycle);
      resets++;
    end
    if (!reset_now && was_reset) reset_release = cycle;
    was_reset = reset_now;
    if (!reset_now) ref_model.streams.tick(cycle);

    // Inputs of the block for the next cycle
    for (int core = 0; core < NUM_CORES; core++) begin
      core_vif.i_fetch_valid[core] <= cores[core].fetch_valid;
      core_vif.i_fetch_req[core] <= cores[core].fetch_req;
      core_vif.i_data_valid[core] <= cores[core].data_valid;
      core_vif.i_data_req[core] <= cores[core].data_req;
      core_vif.i_snoop_credit[core] <= cores[core].snoop_credit;
      core_vif.i_snoop_rsp_valid[core] <= cores[core].snoop_rsp_valid;
      core_vif.i_snoop_rsp[core] <= cores[core].snoop_rsp;
      core_vif.i_retire_valid[core] <= cores[core].retire_valid;
      core_vif.i_retire[core] <= cores[core].retire;
      if (reset_now) begin
        core_vif.i_fetch_valid[core] <= 1'b0;
        core_vif.i_data_valid[core] <= 1'b0;
        core_vif.i_snoop_credit[core] <= 1'b0;
        core_vif.i_snoop_rsp_valid[core] <= 1'b0;
        core_vif.i_retire_valid[core] <= 1'b0;
      end
    end
    fab_vif.i_fab_req_ready <= fabric.req_ready;
    fab_vif.i_fab_dout_ready <= fabric.dout_ready;
    fab_vif.i_fab_rsp_ready <= fabric.rsp_ready;
    fab_vif.i_fab_snp_valid <= fabric.snp_valid;
    fab_vif.i_fab_snp <= fabric.snp;
    fab_vif.i_fab_din_valid <= fabric.din_valid;
    fab_vif.i_fab_din <= fabric.din;
    fab_vif.i_fab_comp_valid <= fabric.comp_valid;
    fab_vif.i_fab_comp <= fabric.comp;
  endtask

  task run();
    drive_idle();
    forever begin
      @(posedge core_vif.i_clk);
      step();
    end
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge core_vif.i_clk);
  endtask

  // Hold reset low for some cycles; the models reset with the block
  task reset_dut(int cycles);
    @(posedge core_vif.i_clk);
    core_vif.i_rst_n <= 1'b0;
    repeat (cycles) @(posedge core_vif.i_clk);
    core_vif.i_rst_n <= 1'b1;
    @(posedge core_vif.i_clk);
  endtask

  // Wait for the credits that end the walk
  task wait_credits(int cycles_max = 200000);
    for (int waited = 0; waited < cycles_max; waited++) begin
      bit all;
      all = 1;
      foreach (cores[core]) begin
        all &= cores[core].first_fetch_credit >= 0 && cores[core].first_data_credit >= 0;
      end
      if (all) return;
      @(posedge core_vif.i_clk);
    end
    $display("ERROR [env] no credits %0d cycles after reset", cycles_max);
    ref_model.errors++;
  endtask

  function bit quiet();
    bit all;
    all = fabric.idle();
    foreach (cores[core]) all &= cores[core].idle() && cores[core].programs_done();
    return all;
  endfunction

  // Wait until the programs have run out and nothing is outstanding
  task wait_quiet(int cycles_max);
    int calm;
    calm = 0;
    for (int waited = 0; waited < cycles_max; waited++) begin
      @(posedge core_vif.i_clk);
      if (quiet()) calm++;
      else calm = 0;
      if (calm >= 20) return;
    end
    $display("ERROR [env] traffic not finished after %0d cycles", cycles_max);
    ref_model.errors++;
    foreach (cores[core]) begin
      $display(
          "[env] core %0d: %0d fetches, %0d data requests out, %0d queued, %0d ops, trace left %0d, data left %0d",
          core, cores[core].fetch_out.size(), cores[core].data_out.size(),
          cores[core].data_q.size(), cores[core].op_q.size(), cores[core].trace_left,
          cores[core].data_left);
    end
    $display("[env] fabric: %0d transactions, %0d agent operations open", fabric.txns.size(),
             fabric.ext.size());
  endtask

  // Progress line while a test runs
  function void report_progress(string what);
    int fetches;
    int data;
    fetches = 0;
    data = 0;
    foreach (cores[core]) begin
      fetches += cores[core].fetches_sent;
      data += cores[core].data_sent;
    end
    $display(
        "[env] cycle %0d %s: %0d fetches, %0d data requests, %0d fabric requests, %0d checks, %0d errors",
        cycle, what, fetches, data, fabric.request_count, ref_model.checks, errors());
  endfunction
endclass
