// Bank testbench environment

class pb_tb_env;
  virtual pb_bank_tb_if vif;
  string test_name;
  int bank_id;
  pb_tb_knobs knobs;
  pb_tb_ref refm;
  pb_tb_core cores[pb_pkg::NUM_CORES];
  pb_tb_fabric fabric;
  pb_tb_walker walker;
  pb_pkg::pb_cfg_t cfg;

  // Reset state
  bit in_reset = 1;
  int reset_edges = 0;
  int resets = 0;

  // Index updates and promotions waiting to be driven
  pb_pkg::pb_bank_req_t index_queue[$];
  bit index_storm = 0;
  int index_sent = 0;
  pb_pkg::pb_promote_t promote_queue[$];

  // Error records and event pulses seen
  int err_seen[pb_pkg::pb_err_kind_e];
  bit err_allowed[pb_pkg::pb_err_kind_e];
  pb_pkg::pb_err_rec_t err_log[$];
  int events[string];

  // Pools of lines and log lines used by the tests
  pb_pkg::pb_line_addr_t pool[$];
  pb_pkg::pb_log_line_t log_pool[$];

  function new(virtual pb_bank_tb_if vif, int bank_id, string test_name);
    this.vif = vif;
    this.bank_id = bank_id;
    this.test_name = test_name;
    knobs = new();
    refm = new(knobs, bank_id);
    fabric = new(vif, refm, knobs, bank_id);
    refm.fabric = fabric;
    foreach (cores[c]) begin
      cores[c] = new(c, vif, refm, knobs);
      refm.cores[c] = cores[c];
    end
    walker = new(vif);
    cfg = '0;
    foreach (cfg.way_mask[c]) cfg.way_mask[c] = '1;
  endfunction

  // Line address of a tag in a set of this bank
  function pb_pkg::pb_line_addr_t line_at(int set, int tag);
    pb_pkg::pb_line_addr_t addr;
    addr = '0;
    addr[pb_pkg::LINE_ADDR_W-1-:pb_pkg::TAG_W] = pb_pkg::pb_tag_t'(tag);
    addr[$clog2(pb_pkg::NUM_BANKS)+:pb_pkg::SET_W] = pb_pkg::pb_set_t'(set);
    if (pb_pkg::NUM_BANKS > 1) addr[pb_pkg::BANK_W-1:0] = pb_pkg::pb_bank_t'(bank_id);
    return addr;
  endfunction

  // Log line number of a log way index and set of this bank
  function pb_pkg::pb_log_line_t log_line_at(int log_way, int set);
    return pb_pkg::pb_log_line_t'((log_way * pb_pkg::SETS_PER_BANK + set) * pb_pkg::NUM_BANKS + bank_id);
  endfunction

  // Build the address pools from the knobs
  function void make_pools();
    pool.delete();
    log_pool.delete();
    for (int s = 0; s < knobs.pool_sets; s++) begin
      for (int t = 0; t < knobs.pool_tags; t++) pool.push_back(line_at(knobs.pool_set_base + s * 7, 16 + t * 3));
      for (int w = 0; w < 2; w++) begin
        log_pool.push_back(log_line_at(w, knobs.pool_set_base + s * 7));
        log_pool.push_back(log_line_at(w, knobs.pool_set_base + s * 7 + 1));
      end
    end
    foreach (cores[c]) begin
      cores[c].pool = pool;
      cores[c].log_pool = log_pool;
    end
    fabric.pool = pool;
  endfunction

  function void set_log_ways(int ways);
    cfg.log_ways = 2'(ways);
    refm.log_ways = ways;
  endfunction

  function void allow_error(pb_pkg::pb_err_kind_e kind);
    err_allowed[kind] = 1;
  endfunction

  function int errors_of(pb_pkg::pb_err_kind_e kind);
    if (!err_seen.exists(kind)) return 0;
    return err_seen[kind];
  endfunction

  function int event_count(string name);
    if (!events.exists(name)) return 0;
    return events[name];
  endfunction

  function void traffic(bit on);
    foreach (cores[c]) cores[c].traffic = on;
  endfunction

  // Drive every input for the next clock edge
  function void drive_all();
    vif.i_rst_n = !in_reset;
    vif.i_cfg = cfg;
    if (in_reset) begin
      drive_idle();
      return;
    end
    walker.drive();
    foreach (cores[c]) begin
      cores[c].random_step();
      cores[c].drive();
    end
    fabric.step();
    fabric.drive();

    // Index updates: one per cycle, no ready
    vif.i_index_valid = 0;
    vif.i_index_req = '0;
    if (index_storm) begin
      pb_pkg::pb_bank_req_t req;
      req = '0;
      req.op = pb_pkg::RQ_INDEX_UPDATE;
      req.addr = pool[$urandom_range(pool.size() - 1)];
      req.idx_ptr.valid = 1;
      req.idx_ptr.line = pb_pkg::pb_log_line_t'($urandom);
      req.idx_ptr.slot = pb_pkg::pb_log_slot_t'($urandom_range(11));
      index_queue.push_back(req);
    end else if (cores[0].traffic && pool.size() > 0 && $urandom_range(99) < knobs.index_rate) begin
      pb_pkg::pb_bank_req_t req;
      int c;
      req = '0;
      req.op = pb_pkg::RQ_INDEX_UPDATE;
      req.addr = pool[$urandom_range(pool.size() - 1)];

      // An update of a line that a core took from its SVB into the L1-I
      c = $urandom_range(pb_pkg::NUM_CORES - 1);
      if (knobs.victim_rate > 0 && cores[c].svb.size() > 0 && $urandom_range(1) != 0) begin
        pb_pkg::pb_line_addr_t served;
        void'(cores[c].svb.first(served));
        req.addr = served;
        cores[c].svb.delete(req.addr);
        cores[c].icache[req.addr] = 1;
        req.core = pb_pkg::pb_core_t'(c);
        req.svb_hit = 1;
      end
      req.idx_ptr.valid = 1;
      req.idx_ptr.line = pb_pkg::pb_log_line_t'($urandom);
      req.idx_ptr.slot = pb_pkg::pb_log_slot_t'($urandom_range(11));
      index_queue.push_back(req);
    end
    if (index_queue.size() > 0) begin
      pb_pkg::pb_bank_req_t req;
      req = index_queue.pop_front();
      vif.i_index_valid = 1;
      vif.i_index_req = req;
      refm.note_index(req.addr, req.idx_ptr);
      if (req.svb_hit) refm.svb_hit_sent(int'(req.core), req.addr);
      index_sent++;
    end

    // Promotions of queued prefetches
    vif.i_promote_valid = 0;
    vif.i_promote = '0;
    foreach (cores[c]) begin
      if (cores[c].traffic && $urandom_range(999) < knobs.promote_rate) begin
        foreach (cores[c].prefetch_killed[addr]) begin
          if (!cores[c].promote_pending.exists(addr)) begin
            pb_pkg::pb_promote_t promote;
            promote = '0;
            promote.core = pb_pkg::pb_core_t'(c);
            promote.addr = addr;
            if (cores[c].icache.size() > 0 && $urandom_range(99) < knobs.victim_rate) begin
              pb_pkg::pb_line_addr_t victim;
              void'(cores[c].icache.first(victim));
              promote.victim = victim;
              promote.victim_valid = promote.victim != addr &&
                  !cores[c].fetch_busy.exists(promote.victim);
              if (promote.victim_valid) cores[c].give_up(promote.victim);
            end
            promote_queue.push_back(promote);
            cores[c].promote_pending[addr] = 1;
            break;
          end
        end
      end
    end
    if (promote_queue.size() > 0) begin
      vif.i_promote_valid = 1;
      vif.i_promote = promote_queue.pop_front();
    end
  endfunction

  // Inputs while in reset: nothing valid, nothing ready
  function void drive_idle();
    foreach (cores[c]) begin
      vif.i_fetch_valid[c] = 0;
      vif.i_fetch_req[c] = '0;
      vif.i_data_valid[c] = 0;
      vif.i_data_req[c] = '0;
      vif.i_data_line[c] = '0;
      vif.i_low_valid[c] = 0;
      vif.i_low_req[c] = '0;
      vif.i_low_line[c] = '0;
      vif.i_snoop_rsp_valid[c] = 0;
      vif.i_snoop_rsp[c] = '0;
      for (int lane = 0; lane < pb_pkg::NUM_LANES; lane++) vif.i_lane_ready[c][lane] = 0;
    end
    vif.i_index_valid = 0;
    vif.i_index_req = '0;
    vif.i_promote_valid = 0;
    vif.i_promote = '0;
    vif.i_fab_req_ready = 0;
    vif.i_wb_ready = 0;
    vif.i_fab_data_valid = 0;
    vif.i_fab_data = '0;
    vif.i_fab_comp_valid = 0;
    vif.i_fab_comp = '0;
    vif.i_ext_snoop_valid = 0;
    vif.i_ext_snoop = '0;
    vif.i_ext_snoop_rsp_ready = 0;
    vif.i_comp_ack_ready = 0;
    vif.i_walk_valid = 0;
    vif.i_walk = '0;
    vif.i_wb_collect = 0;
  endfunction

  // Outputs that must stay low from the first edge that samples reset low
  function void check_reset_outputs();
    string high;
    high = "";
    foreach (cores[c]) begin
      if (vif.o_fetch_ready[c] !== 0) high = {high, $sformatf(" o_fetch_ready[%0d]", c)};
      if (vif.o_data_ready[c] !== 0) high = {high, $sformatf(" o_data_ready[%0d]", c)};
      if (vif.o_low_ready[c] !== 0) high = {high, $sformatf(" o_low_ready[%0d]", c)};
      for (int lane = 0; lane < pb_pkg::NUM_LANES; lane++) begin
        if (vif.o_lane_valid[c][lane] !== 0) high = {high, $sformatf(" o_lane_valid[%0d][%0d]", c, lane)};
      end
    end
    if (vif.o_fab_req_valid !== 0) high = {high, " o_fab_req_valid"};
    if (vif.o_wb_valid !== 0) high = {high, " o_wb_valid"};
    if (vif.o_ext_snoop_ready !== 0) high = {high, " o_ext_snoop_ready"};
    if (vif.o_ext_snoop_rsp_valid !== 0) high = {high, " o_ext_snoop_rsp_valid"};
    if (vif.o_comp_ack_valid !== 0) high = {high, " o_comp_ack_valid"};
    if (vif.o_walk_ready !== 0) high = {high, " o_walk_ready"};
    if (vif.o_walk_rsp_valid !== 0) high = {high, " o_walk_rsp_valid"};
    if (vif.o_err_valid !== 0) high = {high, " o_err_valid"};
    if (vif.o_events !== '0) high = {high, " o_events"};
    if (high != "") pb_tb_log::error($sformatf("in reset, not low:%s", high));
  endfunction

  // Sample every handshake of the coming clock edge
  function void sample_all();
    if (in_reset) begin
      if (reset_edges >= 1) check_reset_outputs();
      reset_edges++;
      return;
    end
    walker.sample();
    foreach (cores[c]) cores[c].sample();
    fabric.sample();
    sample_events();
    if (pb_tb_log::cycle % 256 == 0) begin
      refm.watchdog();
      fabric.watchdog();
    end
  endfunction

  function void sample_events();
    pb_pkg::pb_bank_events_t ev;
    ev = vif.o_events;
    if (ev.access) events["access"]++;
    if (ev.hit) events["hit"]++;
    if (ev.miss) events["miss"]++;
    if (ev.fill) events["fill"]++;
    if (ev.writeback) events["writeback"]++;
    if (ev.ext_snoop) events["ext_snoop"]++;
    if (ev.back_invalidate) events["back_invalidate"]++;
    if (ev.index_update) events["index_update"]++;
    if (ev.index_drop) events["index_drop"]++;
    if (ev.prefetch_drop) events["prefetch_drop"]++;
    if (ev.prefetch_aged) events["prefetch_aged"]++;
    if (ev.tag_corrected) events["tag_corrected"]++;
    if (ev.data_corrected) events["data_corrected"]++;
    if (ev.uncorrectable) events["uncorrectable"]++;
    if (ev.mshr_full) events["mshr_full"]++;
    if (ev.victim_notice) events["victim_notice"]++;
    if (ev.notice_drop) events["notice_drop"]++;
    if (ev.prefetch_skip) events["prefetch_skip"]++;
    if (vif.o_err_valid === 1) begin
      pb_pkg::pb_err_rec_t rec;
      rec = vif.o_err;
      if (!err_seen.exists(rec.kind)) err_seen[rec.kind] = 0;
      err_seen[rec.kind]++;
      err_log.push_back(rec);
      if (int'(rec.bank) != bank_id && pb_pkg::NUM_BANKS > 1) pb_tb_log::error($sformatf("error record %s names bank %0d", rec.kind.name(), rec.bank));
      if (!err_allowed.exists(rec.kind)) begin
        pb_tb_log::error($sformatf("unexpected error record %s set %0d way %0d line %h core %0d", rec.kind.name(), rec.set, rec.way, rec.addr, rec.core));
      end else begin
        pb_tb_log::info($sformatf("error record %s set %0d way %0d line %h", rec.kind.name(), rec.set, rec.way, rec.addr));
      end
    end
  endfunction

  // The cycle loop: drive at the falling edge, sample just after it
  task run_loop();
    forever begin
      @(negedge vif.i_clk);
      pb_tb_log::cycle++;
      drive_all();
      #1;
      sample_all();
    end
  endtask

  // Wait a number of cycles, acting after the loop has sampled
  task cycles(int count);
    repeat (count) begin
      @(negedge vif.i_clk);
      #2;
    end
  endtask

  // Assert reset for some cycles; every model forgets what was in flight
  task reset(int length = 4);
    in_reset = 1;
    reset_edges = 0;
    resets++;
    foreach (cores[c]) cores[c].on_reset();
    fabric.on_reset();
    refm.on_reset();
    walker.on_reset();
    index_queue.delete();
    promote_queue.delete();
    cycles(length);
    in_reset = 0;
  endtask

  // Reset, then the initialization walk over every set
  task reset_and_init(int length = 4);
    longint start;
    reset(length);
    fabric.walking = 1;
    walker.start_init();
    start = pb_tb_log::cycle;
    while (!walker.done()) begin
      cycles(1);
      if (pb_tb_log::cycle - start > 20 * pb_pkg::SETS_PER_BANK + 1000) begin
        pb_tb_log::error($sformatf("initialization walk not finished after %0d cycles (%0d of %0d sets answered)",
                                   pb_tb_log::cycle - start, walker.answered, walker.expected));
        break;
      end
    end
    fabric.walking = 0;
    pb_tb_log::info($sformatf("initialization walk done in %0d cycles", pb_tb_log::cycle - start));
  endtask

  // Wait until every request is answered and the fabric is quiet
  task drain(int limit = 50000);
    longint start;
    start = pb_tb_log::cycle;
    forever begin
      bit busy;
      busy = refm.outstanding.size() > 0 || !fabric.idle();
      foreach (cores[c]) if (!cores[c].idle()) busy = 1;
      if (!busy) break;
      if (pb_tb_log::cycle - start > limit) begin
        pb_tb_log::error($sformatf("not quiet after %0d cycles: %0d requests outstanding", limit, refm.outstanding.size()));
        foreach (refm.outstanding[k]) begin
          pb_tb_req r;
          r = refm.outstanding[k];
          pb_tb_log::info($sformatf("  outstanding: core %0d %s id %0d line %h accepted %0d", r.core, r.req.op.name(), r.req.id, r.req.addr, r.accepted_at));
        end
        foreach (fabric.home[i]) begin
          if (!fabric.home[i].finished) pb_tb_log::info($sformatf("  home: %s id %02h line %h started %0d", fabric.home[i].kind.name(), fabric.home[i].id, fabric.home[i].addr, fabric.home[i].started));
        end
        break;
      end
      cycles(1);
    end
  endtask

  // Wait for one request to be answered
  task wait_done(pb_tb_req r, int limit = 5000);
    longint start;
    start = pb_tb_log::cycle;
    if (r == null) begin
      pb_tb_log::error("no request to wait for (IDs exhausted)");
      return;
    end
    while (refm.req_find(r.core, r.lane, r.key_id) == r) begin
      if (pb_tb_log::cycle - start > limit) begin
        pb_tb_log::error($sformatf("core %0d %s line %h not answered after %0d cycles", r.core, r.req.op.name(), r.req.addr, limit));
        return;
      end
      cycles(1);
    end
  endtask

  // Read every pool line from core 0 and compare with the coherent value
  task sweep();
    pb_tb_req r;
    traffic(0);
    fabric.snoops_on = 0;
    drain();
    foreach (pool[i]) begin
      if (cores[0].state_of(pool[i]) != pb_tb_core::DS_I || cores[0].data_busy.exists(pool[i])) continue;
      r = cores[0].data_op(pb_pkg::RQ_READ_SHARED, pool[i]);
      wait_done(r);
    end
    drain();
    pb_tb_log::info($sformatf("final sweep read %0d lines", pool.size()));
  endtask

  // Summary and verdict
  task finish();
    string mix;

    // Every notice ends once, applied at the tags or dropped
    if (resets == 1 && refm.notices_sent > 0) begin
      for (int wait_cycles = 0; wait_cycles < 400; wait_cycles++) begin
        if (event_count("victim_notice") + event_count("notice_drop") >= refm.notices_sent) break;
        cycles(1);
      end
      pb_tb_log::info($sformatf("%0d notices sent: %0d applied, %0d dropped", refm.notices_sent,
                                event_count("victim_notice"), event_count("notice_drop")));
      if (event_count("victim_notice") + event_count("notice_drop") != refm.notices_sent) begin
        pb_tb_log::error($sformatf("%0d notices sent, but %0d applied and %0d dropped", refm.notices_sent,
                                   event_count("victim_notice"), event_count("notice_drop")));
      end
    end
    begin
      int total[string];
      foreach (cores[c]) begin
        foreach (cores[c].sent[name]) begin
          if (!total.exists(name)) total[name] = 0;
          total[name] += cores[c].sent[name];
        end
      end
      mix = "";
      foreach (total[name]) mix = {mix, $sformatf(" %s=%0d", name, total[name])};
    end
    pb_tb_log::info($sformatf("requests sent:%s", mix));
    mix = "";
    foreach (fabric.count[name]) mix = {mix, $sformatf(" [%s]=%0d", name, fabric.count[name])};
    pb_tb_log::info($sformatf("fabric:%s", mix));
    mix = "";
    foreach (events[name]) mix = {mix, $sformatf(" %s=%0d", name, events[name])};
    pb_tb_log::info($sformatf("events:%s", mix));
    for (int lane = 0; lane < pb_pkg::NUM_LANES; lane++) begin
      if (refm.latency_count[lane] > 0) begin
        pb_tb_log::info($sformatf("lane %0d: %0d answers, mean latency %0d, max %0d cycles", lane, refm.latency_count[lane],
                                  refm.latency_sum[lane] / refm.latency_count[lane], refm.latency_max[lane]));
      end
    end
    // Event pulses that the ports also show
    if (resets == 1 && event_count("fill") != fabric.counted("CompAck")) begin
      pb_tb_log::error($sformatf("%0d fill events for %0d fills acknowledged to the fabric", event_count("fill"), fabric.counted("CompAck")));
    end

    if (pb_tb_log::errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, the first is shown above", test_name, pb_tb_log::errors);
      $fatal(1, "%s failed", test_name);
    end
  endtask
endclass
