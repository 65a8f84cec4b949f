// Bank tests

class pb_tb_tests;
  pb_tb_env env;
  pb_tb_backdoor backdoor;
  pb_tb_knobs knobs;

  function new(pb_tb_env env, pb_tb_backdoor backdoor);
    this.env = env;
    this.backdoor = backdoor;
    this.knobs = env.knobs;
  endfunction

  task run(string name);
    pb_tb_log::info($sformatf("test %s: bank %0d of %0d, %0d sets", name, env.bank_id, pb_pkg::NUM_BANKS, pb_pkg::SETS_PER_BANK));
    case (name)
      "tc_bank_hit_latency": hit_latency();
      "tc_same_line_back_to_back_bank": same_line_back_to_back();
      "tc_victim_under_snoop": victim_under_snoop();
      "tc_stuck_tag_bit": stuck_tag_bit();
      "tc_stray_fabric_response": stray_fabric_response();
      "tc_index_drop_bank": index_drop();
      "tc_reread_writeback_buffer": reread_writeback_buffer();
      "tc_stale_writeback_after_snoop": stale_writeback_after_snoop();
      "tc_cmo_outstanding_snoop": cmo_outstanding_snoop();
      "tc_demand_meets_prefetch_mshr_bank": demand_meets_prefetch_mshr();
      "tc_reset_alone_bank": reset_alone();
      "tc_reset_mid_traffic_bank": reset_mid_traffic();
      "tc_first_cycle_access_bank": first_cycle_access();
      "tc_data_ops_bank": data_ops();
      "tc_shared_no_copy": shared_no_copy();
      "tc_cbo_ops_bank": cbo_ops();
      "tc_ext_snoop_states": ext_snoop_states();
      "tc_aging": aging();
      "tc_tag_errors": tag_errors();
      "tc_data_errors_bank": data_errors();
      "tc_log_ops_bank": log_ops();
      "tc_miss_miss_same_line": miss_miss_same_line();
      "tc_fetch_read_same_line": fetch_read_same_line();
      "tc_write_prefetch_same_line": write_prefetch_same_line();
      "tc_victim_reread": victim_reread();
      "tc_late_writeback": late_writeback();
      "tc_second_snoop_bank": second_snoop();
      "tc_late_make_invalid": late_make_invalid();
      "tc_cmo_snoop_deadlock": cmo_snoop_deadlock();
      "tc_replay_miss_same_line": replay_miss_same_line();
      "tc_walk_flush_bank": walk_flush();
      "tc_walk_wb_live_bank": walk_wb_live();
      "tc_log_grow_bank": log_grow();
      "tc_notice_clears_bit_bank": notice_clears_bit();
      "tc_notice_cancel_bank": notice_cancel();
      "tc_notice_full_bank": notice_full();
      "tc_prefetch_skip_bank": prefetch_skip();
      "tc_promoted_not_skipped_bank": promoted_not_skipped();
      "tc_index_svb_hit_bank": index_svb_hit();
      "tc_stream_start_order_bank": stream_start_order();
      "tc_pointer_early_bank": pointer_early();
      "tc_log_write_lane_room_bank": log_write_lane_room();
      "rt_bank_mixed_1", "rt_bank_mixed_2", "rt_bank_mixed_3", "rt_bank_mixed_1_s11", "rt_bank_mixed_1_s14": random_mixed(name);
      "rt_bank_errors": random_errors();
      default: pb_tb_log::error($sformatf("no test named %s", name));
    endcase
    env.finish();
  endtask

  // Helpers
  function bit backdoor_ready();
    if (backdoor.where() == "") begin
      pb_tb_log::error($sformatf("the RAM models under %s cannot be reached, so no error can be injected", backdoor.bank_path));
      return 0;
    end
    pb_tb_log::info($sformatf("backdoor into %s", backdoor.where()));
    return 1;
  endfunction

  task setup();
    env.make_pools();
    env.reset_and_init();
  endtask

  function pb_pkg::pb_line_addr_t line(int set, int tag);
    return env.line_at(set, tag);
  endfunction

  task wait_all(pb_tb_req requests[$]);
    foreach (requests[i]) env.wait_done(requests[i]);
  endtask

  function void expect_answer(pb_tb_req r, pb_pkg::pb_lane_kind_e kind, pb_pkg::pb_grant_e grant, string what);
    if (r == null) return;
    if (r.rsp_kind != kind || (kind inside {pb_pkg::LB_DATA, pb_pkg::LB_ACK} && r.rsp_grant != grant)) begin
      pb_tb_log::error($sformatf("%s: core %0d %s line %h answered %s %s, expected %s %s", what, r.core, r.req.op.name(), r.req.addr,
                                 r.rsp_kind.name(), r.rsp_grant.name(), kind.name(), grant.name()));
    end
  endfunction

  function void expect_snoop_answer(pb_pkg::pb_line_addr_t addr, pb_pkg::pb_snoop_src_e src, bit kept, string what);
    pb_pkg::pb_ext_snoop_rsp_t rsp;
    if (!env.fabric.last_answer.exists(addr)) begin
      pb_tb_log::error($sformatf("%s: no answer to the snoop of line %h", what, addr));
      return;
    end
    rsp = env.fabric.last_answer[addr];
    if (rsp.src != src || rsp.kept_shared != kept) begin
      pb_tb_log::error($sformatf("%s: snoop of line %h answered %s kept_shared=%0d, expected %s kept_shared=%0d", what, addr,
                                 rsp.src.name(), rsp.kept_shared, src.name(), kept));
    end
    env.fabric.last_answer.delete(addr);
  endfunction

  // Wait for the answer to the external snoop of a line
  task wait_snoop(pb_pkg::pb_line_addr_t addr, int limit = 3000);
    longint start;
    start = pb_tb_log::cycle;
    while (!env.fabric.last_answer.exists(addr)) begin
      if (pb_tb_log::cycle - start > limit) begin
        pb_tb_log::error($sformatf("external snoop of line %h not answered after %0d cycles", addr, limit));
        return;
      end
      env.cycles(1);
    end
  endtask

  // Wait until the writeback buffer holds a line
  task wait_wb(pb_pkg::pb_line_addr_t addr, int limit = 2000);
    longint start;
    start = pb_tb_log::cycle;
    while (!env.fabric.wb_holds(addr)) begin
      if (pb_tb_log::cycle - start > limit) begin
        pb_tb_log::error($sformatf("line %h never reached the writeback buffer", addr));
        return;
      end
      env.cycles(1);
    end
  endtask

  // Put a line into the bank modified and held by no core: store, then WriteBack
  task make_dirty(int core, pb_pkg::pb_line_addr_t addr);
    pb_tb_req r;
    r = env.cores[core].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
    env.wait_done(r);
    void'(env.cores[core].write(addr));
    r = env.cores[core].data_op(pb_pkg::RQ_WRITEBACK, addr);
    env.wait_done(r);
  endtask

  // Put a line into a core's L1-D modified
  task make_modified(int core, pb_pkg::pb_line_addr_t addr);
    pb_tb_req r;
    r = env.cores[core].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
    env.wait_done(r);
    void'(env.cores[core].write(addr));
  endtask

  // L2-hit latency from the fetch queue to beat 0 on the lane
  task hit_latency();
    pb_tb_req r;
    pb_tb_req group[$];
    int latency;
    int worst;
    setup();
    for (int i = 0; i < 4; i++) begin
      r = env.cores[3].fetch(line(5, 40 + i));
      env.wait_done(r);
    end
    env.cycles(40);
    worst = 0;
    for (int c = 0; c < pb_pkg::NUM_CORES; c++) begin
      r = env.cores[c].fetch(line(5, 40 + c));
      env.wait_done(r);
      latency = int'(r.beat0_at - r.accepted_at);
      pb_tb_log::info($sformatf("core %0d fetch hit: accepted in cycle %0d, beat 0 on the lane in cycle %0d, %0d cycles",
                                c, r.accepted_at, r.beat0_at, latency));
      if (latency > worst) worst = latency;
      env.cycles(20);
    end
    r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, line(5, 41));
    env.wait_done(r);
    pb_tb_log::info($sformatf("ReadShared hit: %0d cycles from the data queue to beat 0", r.beat0_at - r.accepted_at));

    // Four cores at once
    env.cycles(20);
    foreach (env.cores[c]) group.push_back(env.cores[c].fetch(line(5, 40 + (c + 1) % 4)));
    wait_all(group);
    foreach (group[i]) pb_tb_log::info($sformatf("core %0d fetch hit among four: %0d cycles", group[i].core, group[i].beat0_at - group[i].accepted_at));
    pb_tb_log::info($sformatf("L2-hit latency at the bank, fetch queue to beat 0 on the lane: %0d cycles (specified 8, 9 with a data-slot misalignment)", worst));
    if (worst > 9) pb_tb_log::error($sformatf("unloaded L2-hit latency %0d cycles exceeds the specification's 8 (9 with slot misalignment)", worst));
  endtask

  // DR-1: same-line pairs one or a few cycles apart
  task same_line_back_to_back();
    int tag;
    tag = 200;
    setup();
    for (int pair = 0; pair < 4; pair++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        pb_pkg::pb_line_addr_t addr;
        pb_tb_req first;
        pb_tb_req second;
        pb_tb_req r;
        addr = line(9 + pair, tag++);

        // Make the line resident unless the pair is two misses
        if (pair != 1) begin
          r = env.cores[3].fetch(addr);
          env.wait_done(r);
        end

        // Issue the pair with the offset between them
        if (offset < 0) begin
          second = issue_second(pair, addr);
          env.cycles(-offset);
          first = issue_first(pair, addr);
        end else begin
          first = issue_first(pair, addr);
          if (offset > 0) env.cycles(offset);
          second = issue_second(pair, addr);
        end
        env.wait_done(first);
        env.wait_done(second);

        // Store, then every reader must see the new value
        void'(env.cores[1].write(addr));
        env.drain();
        r = env.cores[2].fetch(addr);
        env.wait_done(r);
        r = env.cores[0].fetch(addr);
        env.wait_done(r);
        env.drain();
      end
      pb_tb_log::info($sformatf("pair kind %0d done", pair));
    end
  endtask

  local function pb_tb_req issue_first(int pair, pb_pkg::pb_line_addr_t addr);
    case (pair)
      1: return env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr);
      default: return env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
    endcase
  endfunction

  local function pb_tb_req issue_second(int pair, pb_pkg::pb_line_addr_t addr);
    case (pair)
      0: return env.cores[0].prefetch(addr);
      1: return env.cores[1].fetch(addr);
      2: return env.cores[0].fetch(addr);
      default: return env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr);
    endcase
  endfunction

  // DR-3: external snoop on an owned line and a same-set miss that would pick it
  task victim_under_snoop();
    int set;
    int way;
    int tag;
    set = 13;
    way = 3;
    tag = 300;
    setup();
    env.cfg.way_mask[1] = pb_pkg::pb_way_mask_t'(1 << way);
    env.cfg.way_mask[2] = pb_pkg::pb_way_mask_t'(1 << way);

    // Slow core answers keep the victim's tracker open while the snoop arrives
    for (int kind = 0; kind < 4; kind++) begin
      knobs.snoop_rsp_min = kind >= 2 ? 40 : 0;
      knobs.snoop_rsp_max = kind >= 2 ? 40 : 0;
      for (int offset = -4; offset <= 4; offset++) begin
        pb_pkg::pb_line_addr_t owned;
        pb_pkg::pb_line_addr_t missing;
        pb_tb_req r;
        owned = line(set, tag++);
        missing = line(set, tag++);
        make_modified(1, owned);
        if (offset < 0) begin
          r = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, missing);
          env.cycles(-offset);
          env.fabric.add_snoop(owned, kind % 2 != 0 ? pb_pkg::FSNP_UNIQUE : pb_pkg::FSNP_SHARED);
        end else begin
          env.fabric.add_snoop(owned, kind % 2 != 0 ? pb_pkg::FSNP_UNIQUE : pb_pkg::FSNP_SHARED);
          env.cycles(offset);
          r = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, missing);
        end
        env.wait_done(r);
        wait_snoop(owned);
        env.fabric.last_answer.delete(owned);
        env.drain();
        r = env.cores[0].fetch(owned);
        env.wait_done(r);
        env.drain();
      end
    end
  endtask

  // DR-7: a stuck correctable tag bit under traffic to its set
  task stuck_tag_bit();
    int set;
    int way;
    int bit_index;
    pb_pkg::pb_line_addr_t addr;
    pb_tb_req r;
    set = 21;
    way = 5;
    knobs.pool_sets = 1;
    knobs.pool_set_base = set;
    knobs.pool_tags = 14;
    setup();
    if (!backdoor_ready()) return;
    addr = env.pool[0];
    env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << way);
    r = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);
    env.cfg.way_mask[0] = '1;

    // Stick the tag's low bit of that way at the value the line does not have
    bit_index = way * pb_bank_pkg::TAG_CODE_W + tag_lsb();
    env.allow_error(pb_pkg::ERR_TAG_SINGLE);
    env.allow_error(pb_pkg::ERR_TAG_HARD);
    backdoor.tag_stick(set, bit_index, !pb_pkg::pb_addr_tag(addr)[0]);
    pb_tb_log::info($sformatf("row %0d bit %0d stuck at %0d (way %0d, line %h)", set, bit_index, !pb_pkg::pb_addr_tag(addr)[0], way, addr));

    // Traffic to that set from every core
    knobs.fetch_rate = 15;
    knobs.data_rate = 15;
    knobs.prefetch_rate = 5;
    knobs.lane_stall = 5;
    env.traffic(1);
    for (int step = 0; step < 6; step++) begin
      env.cycles(500);
      pb_tb_log::info($sformatf("%0d cycles of traffic, %0d answers, ERR_TAG_SINGLE %0d, ERR_TAG_HARD %0d", (step + 1) * 500,
                                env.refm.answered, env.errors_of(pb_pkg::ERR_TAG_SINGLE), env.errors_of(pb_pkg::ERR_TAG_HARD)));
    end
    env.sweep();
    backdoor.tag_unstick(set);
    if (env.errors_of(pb_pkg::ERR_TAG_HARD) == 0) pb_tb_log::error("the stuck bit was never reported as ERR_TAG_HARD");
    if (env.event_count("tag_corrected") == 0) pb_tb_log::error("no tag_corrected event for the stuck bit");
  endtask

  // Bit offset of the tag within a tag entry
  static function int tag_lsb();
    return pb_bank_pkg::RRIP_W + $bits(pb_pkg::pb_idx_ptr_t) + 3 * pb_pkg::NUM_CORES + 1;
  endfunction

  // DR-9: reset with reads outstanding, then read data and completions for dead IDs
  task stray_fabric_response();
    pb_pkg::pb_fab_id_t stale[$];
    pb_pkg::pb_txn_id_t txn;
    knobs.read_latency_min = 150;
    knobs.read_latency_max = 300;
    knobs.fetch_rate = 10;
    knobs.data_rate = 10;
    setup();
    env.traffic(1);
    env.cycles(400);
    foreach (env.fabric.home[i]) begin
      if (env.fabric.home[i].kind == pb_tb_home_txn::H_READ && !env.fabric.home[i].finished) stale.push_back(env.fabric.home[i].id);
    end
    pb_tb_log::info($sformatf("reset with %0d fabric reads outstanding", stale.size()));
    if (stale.size() == 0) pb_tb_log::error("no fabric read was outstanding at the reset");
    env.traffic(0);
    env.reset_and_init();

    // Deliver the old IDs before anything new can reuse them
    env.allow_error(pb_pkg::ERR_FABRIC_ID);
    txn.bank = pb_pkg::pb_bank_t'(env.bank_id);
    txn.mshr = 0;
    txn.slot = pb_pkg::TXN_READ;
    if (stale.size() == 0) stale.push_back(pb_pkg::pb_fab_id_t'(txn));
    // One record is kept per cycle, so the strays are spaced apart
    env.fabric.stray_data(stale[0]);
    env.cycles(20);
    txn.slot = pb_pkg::TXN_WRITEBACK;
    txn.mshr = 3;
    env.fabric.stray_comp(pb_pkg::pb_fab_id_t'(txn));
    env.cycles(20);
    if (stale.size() > 1) env.fabric.stray_comp(stale[1]);
    env.cycles(60);
    if (env.fabric.stray_acks[int'(stale[0])] != 0) pb_tb_log::error($sformatf("no CompAck for stray read data with ID %02h", stale[0]));
    if (env.errors_of(pb_pkg::ERR_FABRIC_ID) != (stale.size() > 1 ? 3 : 2)) begin
      pb_tb_log::error($sformatf("%0d ERR_FABRIC_ID records for %0d stray messages", env.errors_of(pb_pkg::ERR_FABRIC_ID), stale.size() > 1 ? 3 : 2));
    end

    // Traffic again
    knobs.read_latency_min = 10;
    knobs.read_latency_max = 60;
    env.traffic(1);
    env.cycles(2000);
    env.sweep();
  endtask

  // DR-14: index updates at full rate beside demand fetch hits
  task index_drop();
    pb_tb_req r;
    pb_pkg::pb_bank_req_t update;
    int base;
    int worst;
    int fetches;
    setup();
    for (int i = 0; i < 8; i++) begin
      r = env.cores[3].fetch(env.pool[i]);
      env.wait_done(r);
    end
    env.cycles(30);
    r = env.cores[0].fetch(env.pool[0]);
    env.wait_done(r);
    base = int'(r.beat0_at - r.accepted_at);
    pb_tb_log::info($sformatf("unloaded fetch hit: %0d cycles", base));

    // Storm of updates, one fetch hit at a time beside it
    env.index_storm = 1;
    worst = 0;
    fetches = 0;
    for (int round = 0; round < 100; round++) begin
      r = env.cores[round % 3].fetch(env.pool[round % 8]);
      env.wait_done(r);
      if (r.beat0_at - r.accepted_at > worst) worst = int'(r.beat0_at - r.accepted_at);
      fetches++;
      env.cycles($urandom_range(3));
    end
    env.index_storm = 0;
    env.cycles(30);
    pb_tb_log::info($sformatf("%0d fetch hits under %0d index updates: worst %0d cycles; index_update %0d, index_drop %0d",
                              fetches, env.index_sent, worst, env.event_count("index_update"), env.event_count("index_drop")));
    // A same-set operation just ahead costs one bubble, so one cycle is allowed
    if (worst > base + 1) pb_tb_log::error($sformatf("index updates slowed demand fetch hits from %0d to %0d cycles", base, worst));
    if (env.event_count("index_drop") == 0) pb_tb_log::error("no index update was dropped at full rate");
    if (env.event_count("index_update") + env.event_count("index_drop") > env.index_sent) begin
      pb_tb_log::error("more index updates counted than were sent");
    end

    // One update to a resident line is returned by the next demand fetch
    update = '0;
    update.op = pb_pkg::RQ_INDEX_UPDATE;
    update.addr = env.pool[2];
    update.idx_ptr.valid = 1;
    update.idx_ptr.line = 13'h0abc;
    update.idx_ptr.slot = 4'd7;
    env.index_queue.push_back(update);
    env.cycles(30);
    r = env.cores[1].fetch(env.pool[2]);
    env.wait_done(r);
    if (r.pointer() !== update.idx_ptr) pb_tb_log::error($sformatf("fetch after an index update returned pointer %h, expected %h", r.pointer(), update.idx_ptr));

    // An update to an absent line is dropped, and the fill starts with no pointer
    update.addr = line(40, 900);
    env.index_queue.push_back(update);
    env.cycles(30);
    r = env.cores[1].fetch(update.addr);
    env.wait_done(r);
    if (r.pointer().valid) pb_tb_log::error($sformatf("fetch miss after an update to the absent line returned pointer %h", r.pointer()));
  endtask

  // Evict a line through a way mask: the line sits in the only way a core may fill
  task evict_through(int core, int set, int way, pb_pkg::pb_line_addr_t victim_of);
    pb_tb_req r;
    pb_pkg::pb_way_mask_t saved;
    saved = env.cfg.way_mask[core];
    env.cfg.way_mask[core] = pb_pkg::pb_way_mask_t'(1 << way);
    r = env.cores[core].data_op(pb_pkg::RQ_READ_SHARED, victim_of);
    env.wait_done(r);
    env.cfg.way_mask[core] = saved;
  endtask

  // SR-1: re-read of a line whose writeback is outstanding
  task reread_writeback_buffer();
    int set;
    int way;
    set = 17;
    way = 7;
    knobs.wb_send_min = 200;
    knobs.wb_send_max = 300;
    knobs.grant_unique_pct = 100;
    setup();
    for (int kind = 0; kind < 2; kind++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_pkg::pb_line_addr_t other;
      pb_tb_req r;
      pb_tb_req readers[$];
      addr = line(set, 600 + kind * 2);
      other = line(set, 601 + kind * 2);

      // The line goes into the masked way, modified or clean
      env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << way);
      if (kind == 0) make_dirty(0, addr);
      else begin
        r = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr);
        env.wait_done(r);
        env.cores[0].drop_clean(addr);
      end
      env.cfg.way_mask[0] = '1;

      // Evict it, then read it again while its writeback waits in the buffer
      fork
        evict_through(1, set, way, other);
      join_none
      wait_wb(addr);
      pb_tb_log::info($sformatf("line %h is in the writeback buffer, reading it again", addr));
      readers.push_back(env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr));
      readers.push_back(env.cores[3].fetch(addr));
      wait_all(readers);
      if (env.fabric.wb_holds(addr)) pb_tb_log::error($sformatf("line %h answered while its writeback was still outstanding", addr));
      env.drain();
    end
  endtask

  // SR-2: SnoopUnique against a WriteBack not yet sent and already sent
  task stale_writeback_after_snoop();
    int set;
    int way;
    set = 19;
    way = 9;
    setup();
    for (int kind = 0; kind < 3; kind++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_pkg::pb_line_addr_t other;
      pb_tb_req r;
      addr = line(set, 700 + kind * 2);
      other = line(set, 701 + kind * 2);
      if (kind == 1) begin
        knobs.wb_send_min = 0;
        knobs.wb_send_max = 0;
        env.fabric.home_write_delay = 200;
      end else begin
        knobs.wb_send_min = 300;
        knobs.wb_send_max = 300;
        env.fabric.home_write_delay = 0;
      end
      env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << way);
      make_dirty(0, addr);
      env.cfg.way_mask[0] = '1;
      fork
        evict_through(1, set, way, other);
      join_none
      wait_wb(addr);
      if (kind == 1) begin
        while (env.fabric.wb_holds(addr) && !wb_sent(addr)) env.cycles(1);
        env.fabric.add_snoop(addr, pb_pkg::FSNP_UNIQUE, 1);
      end else begin
        env.fabric.add_snoop(addr, kind == 0 ? pb_pkg::FSNP_UNIQUE : pb_pkg::FSNP_SHARED);
      end
      wait_snoop(addr);
      expect_snoop_answer(addr, pb_pkg::SNRSP_WB_BUF, 0, $sformatf("case %0d", kind));
      env.drain();
      r = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      env.drain();
    end
    if (env.fabric.counted("writeback cancelled") == 0) pb_tb_log::error("no WriteBack was turned into an Evict");
    if (env.fabric.counted("stale writeback ignored") == 0) pb_tb_log::error("no stale WriteBack reached the home");
  endtask

  local function bit wb_sent(pb_pkg::pb_line_addr_t addr);
    foreach (env.fabric.wb[i]) if (env.fabric.wb[i].addr == addr) return env.fabric.wb[i].sent;
    return 0;
  endfunction

  // SR-3: external snoops and core requests while a maintenance request is outstanding
  task cmo_outstanding_snoop();
    int tag;
    tag = 800;
    knobs.comp_latency_min = 300;
    knobs.comp_latency_max = 300;
    setup();
    for (int op = 0; op < 3; op++) begin
      for (int kind = 0; kind < 2; kind++) begin
        pb_pkg::pb_line_addr_t addr;
        pb_tb_req cmo;
        pb_tb_req reader;
        int mark;
        longint start;
        addr = line(23, tag++);
        make_modified(1, addr);
        mark = env.fabric.cmo_count(addr);
        cmo = env.cores[0].data_op(op == 0 ? pb_pkg::RQ_CBO_CLEAN : op == 1 ? pb_pkg::RQ_CBO_FLUSH : pb_pkg::RQ_CBO_INVAL, addr);

        // Wait until the maintenance request is at the home
        start = pb_tb_log::cycle;
        while (!cmo_pending(addr) && pb_tb_log::cycle - start < 3000) env.cycles(1);
        if (!cmo_pending(addr)) begin
          pb_tb_log::error($sformatf("%s of line %h never reached the fabric", cmo.req.op.name(), addr));
          continue;
        end
        env.fabric.add_snoop(addr, kind != 0 ? pb_pkg::FSNP_UNIQUE : pb_pkg::FSNP_SHARED);
        reader = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr);
        wait_snoop(addr, 200);
        if (!cmo_pending(addr)) pb_tb_log::error($sformatf("the snoop of line %h was answered only after the maintenance request completed", addr));
        env.fabric.last_answer.delete(addr);
        env.wait_done(reader);
        if (env.fabric.cmo_count(addr) <= mark) pb_tb_log::error($sformatf("ReadShared of line %h answered before its maintenance request completed", addr));
        env.wait_done(cmo);
        env.drain();
      end
    end
  endtask

  local function bit cmo_pending(pb_pkg::pb_line_addr_t addr);
    foreach (env.fabric.comps[i]) if (env.fabric.comps[i].is_cmo && env.fabric.comps[i].addr == addr) return 1;
    return 0;
  endfunction

  // A demand miss joining a prefetch MSHR before and after its request is sent
  task demand_meets_prefetch_mshr();
    pb_tb_req prefetch;
    pb_tb_req demand;
    pb_pkg::pb_line_addr_t addr;
    env.cfg.mem_fill_en = 1;
    knobs.read_latency_min = 100;
    knobs.read_latency_max = 100;
    setup();
    for (int kind = 0; kind < 3; kind++) begin
      addr = line(27, 50 + kind);
      if (kind != 1) env.fabric.hold_requests = 1;
      prefetch = env.cores[0].prefetch(addr);
      if (kind == 1) begin
        while (!read_seen(addr)) env.cycles(1);
      end else begin
        env.cycles(20);
      end
      if (kind == 2) begin
        pb_pkg::pb_promote_t promote;
        promote = '0;
        promote.core = 0;
        promote.addr = addr;
        env.promote_queue.push_back(promote);
        env.cycles(5);
        demand = null;
      end else begin
        demand = env.cores[1].fetch(addr);
        env.cycles(10);
      end
      env.fabric.hold_requests = 0;
      env.wait_done(prefetch);
      if (demand != null) env.wait_done(demand);
      env.drain();
      // A read already presented keeps its payload, so a held one may still carry prefetch
      if (!read_seen(addr) || env.fabric.reads_of[addr] != 1) pb_tb_log::error($sformatf("case %0d: not exactly one fabric read of line %h", kind, addr));
      else if (kind == 1 && !env.fabric.read_prefetch[addr]) begin
        pb_tb_log::error($sformatf("case %0d: fabric read of line %h sent before the join without prefetch", kind, addr));
      end else begin
        pb_tb_log::info($sformatf("case %0d: one fabric read of line %h, prefetch=%0d", kind, addr, env.fabric.read_prefetch[addr]));
      end
      if (prefetch.rsp_kind != pb_pkg::LB_PREFETCH_DATA) pb_tb_log::error($sformatf("case %0d: the prefetch was answered %s", kind, prefetch.rsp_kind.name()));
    end
  endtask

  local function bit read_seen(pb_pkg::pb_line_addr_t addr);
    return env.fabric.reads_of.exists(addr);
  endfunction

  // Reset pulses with no traffic, then one request of each kind
  task reset_alone();
    int lengths[$] = '{1, 2, 7};
    setup();
    foreach (lengths[i]) begin
      pb_tb_req group[$];
      pb_tb_log::info($sformatf("reset for %0d cycles", lengths[i]));
      env.reset_and_init(lengths[i]);
      group.push_back(env.cores[0].fetch(env.pool[0]));
      group.push_back(env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, env.pool[1]));
      group.push_back(env.cores[2].prefetch(env.pool[0]));
      wait_all(group);
      env.drain();
    end
  endtask

  // Resets at random cycles under mixed traffic
  task reset_mid_traffic();
    mixed_knobs();
    setup();
    env.fabric.snoops_on = 1;
    for (int round = 0; round < 3; round++) begin
      int length;
      env.traffic(1);
      env.cycles($urandom_range(1500, 300));
      length = $urandom_range(5, 1);
      pb_tb_log::info($sformatf("reset %0d for %0d cycles with %0d requests outstanding", round, length, env.refm.outstanding.size()));
      env.traffic(0);
      env.reset_and_init(length);
      first_requests();
    end
    env.traffic(1);
    env.cycles(1500);
    env.sweep();
  endtask

  // Requests on every channel in the first cycle after the walk
  task first_requests();
    pb_tb_req group[$];
    longint first;
    first = pb_tb_log::cycle + 1;
    foreach (env.cores[c]) begin
      group.push_back(env.cores[c].fetch(env.pool[c]));
      group.push_back(env.cores[c].data_op(pb_pkg::RQ_READ_SHARED, env.pool[4 + c]));
      group.push_back(env.cores[c].prefetch(env.pool[8 + c]));
    end
    env.fabric.add_snoop(env.pool[12], pb_pkg::FSNP_UNIQUE);
    wait_all(group);
    foreach (group[i]) begin
      if (group[i].accepted_at != first) begin
        pb_tb_log::error($sformatf("core %0d %s presented in the first cycle after the walk (%0d) was accepted in cycle %0d",
                                   group[i].core, group[i].req.op.name(), first, group[i].accepted_at));
      end
    end
  endtask

  task first_cycle_access();
    setup();
    first_requests();
    env.drain();
    env.reset_and_init(3);
    first_requests();
    env.drain();
    env.sweep();
  endtask

  // Each data operation and its answer
  task data_ops();
    pb_tb_req r;
    pb_tb_req second;
    pb_pkg::pb_line_addr_t addr;
    knobs.grant_unique_pct = 100;
    setup();

    // ReadShared alone gets Unique, a second reader downgrades the owner
    addr = line(31, 1);
    r = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_UNIQUE, "ReadShared of an unshared line");
    r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_SHARED, "ReadShared of an owned line");

    // Upgrade from a sharer
    r = env.cores[0].data_op(pb_pkg::RQ_UPGRADE, addr);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_ACK, pb_pkg::GRANT_UNIQUE, "Upgrade from a sharer");
    void'(env.cores[0].write(addr));

    // Two upgrades race: the loser is no longer a sharer and gets data
    r = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);
    r = env.cores[3].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);
    r = env.cores[2].data_op(pb_pkg::RQ_UPGRADE, addr);
    second = env.cores[3].data_op(pb_pkg::RQ_UPGRADE, addr);
    env.wait_done(r);
    env.wait_done(second);
    if (!((r.rsp_kind == pb_pkg::LB_ACK) ^ (second.rsp_kind == pb_pkg::LB_ACK))) begin
      pb_tb_log::error($sformatf("racing Upgrades answered %s and %s, expected one Ack and one Data", r.rsp_kind.name(), second.rsp_kind.name()));
    end

    // ReadShared with Shared from the fabric
    knobs.grant_unique_pct = 0;
    addr = line(31, 2);
    r = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_SHARED, "ReadShared of a line the fabric gave Shared");

    // ReadUnique of a line held shared goes to the fabric for ownership
    r = env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_UNIQUE, "ReadUnique of a shared line");
    void'(env.cores[1].write(addr));

    // WriteBack from the owner, then a reader sees the data
    r = env.cores[1].data_op(pb_pkg::RQ_WRITEBACK, addr);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_ACK, pb_pkg::GRANT_NONE, "WriteBack from the owner");
    r = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);

    // WriteBack from a former owner: a ReadUnique takes the line first
    knobs.grant_unique_pct = 100;
    addr = line(31, 3);
    make_modified(0, addr);
    r = env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
    second = env.cores[0].data_op(pb_pkg::RQ_WRITEBACK, addr);
    env.wait_done(r);
    env.wait_done(second);
    expect_answer(second, pb_pkg::LB_ACK, pb_pkg::GRANT_NONE, "WriteBack from a former owner");
    void'(env.cores[1].write(addr));
    env.drain();
    r = env.cores[3].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);

    // Fetch of a line the fetching core owns in its L1-D
    addr = line(31, 4);
    make_modified(2, addr);
    r = env.cores[2].fetch(addr);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_FETCH_DATA, pb_pkg::GRANT_NONE, "fetch of an own modified line");
    env.drain();
  endtask

  // ReadShared of a line the cluster holds Shared from the fabric, with no copy in any core
  task shared_no_copy();
    pb_tb_req r;
    pb_pkg::pb_line_addr_t addr;
    int other;
    setup();

    // Shared from the fabric and dropped silently, then read by the same core and by another
    knobs.grant_unique_pct = 0;
    for (int core = 0; core < pb_pkg::NUM_CORES; core++) begin
      addr = line(33, 1 + core);
      other = (core + 1) % pb_pkg::NUM_CORES;
      r = env.cores[core].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_SHARED, "ReadShared of a line the fabric gave Shared");
      env.cores[core].drop_clean(addr);
      env.cycles(10);
      r = env.cores[core].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_SHARED, "ReadShared again by its only former holder");
      env.cores[core].drop_clean(addr);
      env.cycles(10);
      r = env.cores[other].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_SHARED, "ReadShared by another core after a silent drop");
      pb_tb_log::info($sformatf("line %h: Shared from the fabric, read again by cores %0d and %0d as Shared", addr, core, other));
    end

    // Unique from the fabric and dropped silently: the only former holder may have E again
    knobs.grant_unique_pct = 100;
    for (int core = 0; core < pb_pkg::NUM_CORES; core++) begin
      addr = line(33, 8 + core);
      r = env.cores[core].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_UNIQUE, "ReadShared of a line the fabric gave Unique");
      env.cores[core].drop_clean(addr);
      env.cycles(10);
      r = env.cores[core].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      expect_answer(r, pb_pkg::LB_DATA, pb_pkg::GRANT_UNIQUE, "ReadShared of a Unique line by its only former holder");
      pb_tb_log::info($sformatf("line %h: Unique from the fabric, read again by core %0d as Unique", addr, core));
    end
    env.drain();
  endtask

  // Cbo operations on lines in each state
  task cbo_ops();
    int tag;
    tag = 1000;
    knobs.grant_unique_pct = 50;
    setup();
    for (int op = 0; op < 3; op++) begin
      for (int state = 0; state < 6; state++) begin
        pb_pkg::pb_line_addr_t addr;
        pb_tb_req r;
        pb_pkg::pb_req_op_e cbo;
        cbo = op == 0 ? pb_pkg::RQ_CBO_CLEAN : op == 1 ? pb_pkg::RQ_CBO_FLUSH : pb_pkg::RQ_CBO_INVAL;
        addr = line(35, tag++);
        case (state)
          1: begin
            r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, addr);
            env.wait_done(r);
            env.cores[1].drop_clean(addr);
          end
          2: begin
            r = env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
            env.wait_done(r);
          end
          3: make_modified(1, addr);
          4: make_dirty(1, addr);
          5: begin
            r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, addr);
            env.wait_done(r);
            r = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr);
            env.wait_done(r);
            r = env.cores[3].fetch(addr);
            env.wait_done(r);
          end
          default: ;
        endcase
        r = env.cores[0].data_op(cbo, addr);
        env.wait_done(r);
        expect_answer(r, pb_pkg::LB_ACK, pb_pkg::GRANT_NONE, $sformatf("%s on state %0d", cbo.name(), state));
        env.drain();
        r = env.cores[2].fetch(addr);
        env.wait_done(r);
        env.drain();
      end
      pb_tb_log::info($sformatf("Cbo operation %0d done on six line states", op));
    end
  endtask

  // SnoopShared and SnoopUnique against each line state of the snoop table
  task ext_snoop_states();
    int tag;
    tag = 1100;
    knobs.wb_send_min = 300;
    knobs.wb_send_max = 300;
    setup();
    for (int kind = 0; kind < 2; kind++) begin
      pb_pkg::pb_fab_snoop_op_e sop;
      sop = kind != 0 ? pb_pkg::FSNP_UNIQUE : pb_pkg::FSNP_SHARED;
      for (int state = 0; state < 7; state++) begin
        pb_pkg::pb_line_addr_t addr;
        pb_tb_req r;
        pb_tb_req reader;
        pb_pkg::pb_snoop_src_e src;
        bit kept;
        string what;
        addr = line(37, tag++);
        what = $sformatf("%s on state %0d", sop.name(), state);
        reader = null;
        case (state)
          0: begin
            src = pb_pkg::SNRSP_NO_DATA;
            kept = 0;
          end
          1: begin
            // Only a read outstanding, ordered after the snoop at the home
            env.fabric.home_read_delay = 100;
            reader = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr);
            while (!read_seen(addr)) env.cycles(1);
            src = pb_pkg::SNRSP_NO_DATA;
            kept = 0;
          end
          2: begin
            knobs.grant_unique_pct = 0;
            r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, addr);
            env.wait_done(r);
            src = pb_pkg::SNRSP_NO_DATA;
            kept = kind == 0;
          end
          3: begin
            knobs.grant_unique_pct = 100;
            r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, addr);
            env.wait_done(r);
            src = pb_pkg::SNRSP_NO_DATA;
            kept = kind == 0;
          end
          4: begin
            make_modified(1, addr);
            src = pb_pkg::SNRSP_DATA;
            kept = kind == 0;
          end
          5: begin
            env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << 11);
            make_dirty(0, addr);
            env.cfg.way_mask[0] = '1;
            fork
              evict_through(1, 37, 11, line(37, 1500 + tag));
            join_none
            wait_wb(addr);
            src = pb_pkg::SNRSP_WB_BUF;
            kept = 0;
          end
          default: begin
            // A clean line evicted: an Evict waits in the buffer
            knobs.grant_unique_pct = 100;
            env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << 12);
            r = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr);
            env.wait_done(r);
            env.cores[0].drop_clean(addr);
            env.cfg.way_mask[0] = '1;
            fork
              evict_through(1, 37, 12, line(37, 1600 + tag));
            join_none
            wait_wb(addr);
            src = pb_pkg::SNRSP_NO_DATA;
            kept = 0;
          end
        endcase
        env.fabric.add_snoop(addr, sop, 1);
        wait_snoop(addr);
        if (state == 6 && env.fabric.last_answer[addr].src == pb_pkg::SNRSP_WB_BUF) src = pb_pkg::SNRSP_WB_BUF;
        expect_snoop_answer(addr, src, kept, what);
        env.fabric.home_read_delay = 0;
        if (reader != null) env.wait_done(reader);
        env.drain();
      end
    end
  endtask

  // A low queue starved by demand joins the demand round robin after 64 cycles
  task aging();
    pb_tb_req prefetch;
    longint start;
    setup();
    for (int i = 0; i < 8; i++) begin
      pb_tb_req r;
      r = env.cores[3].fetch(env.pool[i]);
      env.wait_done(r);
    end
    env.cycles(30);

    // Keep every demand queue busy with hits
    start = pb_tb_log::cycle;
    prefetch = null;
    while (pb_tb_log::cycle - start < 600) begin
      foreach (env.cores[c]) begin
        if (env.cores[c].fetch_queue.size() < 2 && env.cores[c].fetch_count < 8) void'(env.cores[c].fetch(env.pool[$urandom_range(7)]));
        if (env.cores[c].data_queue.size() < 2 && env.cores[c].data_count < 8) begin
          pb_pkg::pb_line_addr_t addr;
          addr = env.pool[$urandom_range(7)];
          if (!env.cores[c].data_busy.exists(addr)) begin
            env.cores[c].drop_clean(addr);
            void'(env.cores[c].data_op(pb_pkg::RQ_READ_SHARED, addr));
          end
        end
      end
      if (prefetch == null && pb_tb_log::cycle - start > 50) prefetch = env.cores[0].prefetch(env.pool[3]);
      env.cycles(1);
    end
    env.drain();
    pb_tb_log::info($sformatf("prefetch behind saturated demand: accepted in cycle %0d, answered %0d cycles later; prefetch_aged %0d",
                              prefetch.accepted_at, prefetch.beat0_at - prefetch.accepted_at, env.event_count("prefetch_aged")));
    if (prefetch.beat0_at - prefetch.accepted_at > pb_pkg::AGING_LIMIT + 60) begin
      pb_tb_log::error($sformatf("the prefetch waited %0d cycles behind demand", prefetch.beat0_at - prefetch.accepted_at));
    end
  endtask

  // Single and double-bit tag errors
  task tag_errors();
    int set;
    pb_pkg::pb_line_addr_t first;
    pb_pkg::pb_line_addr_t second;
    pb_tb_req r;
    int previous;
    set = 29;
    knobs.grant_unique_pct = 100;
    setup();
    if (!backdoor_ready()) return;
    first = line(set, 10);
    second = line(set, 11);
    env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << 2);
    r = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, first);
    env.wait_done(r);
    env.cores[0].drop_clean(first);
    env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << 4);
    r = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, second);
    env.wait_done(r);
    env.cores[0].drop_clean(second);
    env.cfg.way_mask[0] = '1;
    env.cycles(20);

    // Single-bit: corrected, row rewritten, the next read is clean
    env.allow_error(pb_pkg::ERR_TAG_SINGLE);
    backdoor.tag_flip(set, 2 * pb_bank_pkg::TAG_CODE_W + tag_lsb() + 3);
    r = env.cores[1].fetch(first);
    env.wait_done(r);
    env.cycles(20);
    if (env.errors_of(pb_pkg::ERR_TAG_SINGLE) != 1) pb_tb_log::error($sformatf("%0d ERR_TAG_SINGLE after one flipped bit", env.errors_of(pb_pkg::ERR_TAG_SINGLE)));
    previous = env.errors_of(pb_pkg::ERR_TAG_SINGLE);
    r = env.cores[2].fetch(first);
    env.wait_done(r);
    env.cycles(20);
    if (env.errors_of(pb_pkg::ERR_TAG_SINGLE) != previous) pb_tb_log::error("the corrected row was not rewritten");
    if (env.errors_of(pb_pkg::ERR_TAG_HARD) != 0) pb_tb_log::error("a transient error was reported as hard");

    // Double-bit: the way is lost, the line is read from the fabric again
    env.allow_error(pb_pkg::ERR_TAG_DOUBLE);
    backdoor.tag_flip(set, 4 * pb_bank_pkg::TAG_CODE_W + tag_lsb() + 1);
    backdoor.tag_flip(set, 4 * pb_bank_pkg::TAG_CODE_W + tag_lsb() + 5);
    env.fabric.dir.delete(second);
    r = env.cores[1].fetch(second);
    env.wait_done(r);
    env.drain();
    if (env.errors_of(pb_pkg::ERR_TAG_DOUBLE) == 0) pb_tb_log::error("no ERR_TAG_DOUBLE after two flipped bits in one way");
    if (!env.fabric.reads_of.exists(second) || env.fabric.reads_of[second] < 2) pb_tb_log::error("the line of the lost way was not read again");
  endtask

  // Single and double-bit data errors and poisoned fills
  task data_errors();
    int set;
    int way;
    int row;
    pb_pkg::pb_line_addr_t addr;
    pb_pkg::pb_line_t want;
    pb_tb_req r;
    set = 33;
    way = 6;
    setup();
    if (!backdoor_ready()) return;
    addr = line(set, 10);
    row = set * pb_pkg::NUM_WAYS + way;
    env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << way);
    r = env.cores[0].fetch(addr);
    env.wait_done(r);
    env.cfg.way_mask[0] = '1;
    env.cycles(20);

    // Single-bit in beat 0: corrected each time, the array keeps the error
    env.allow_error(pb_pkg::ERR_DATA_SINGLE);
    backdoor.data_flip(0, row, 77);
    for (int i = 1; i < 3; i++) begin
      r = env.cores[i].fetch(addr);
      env.wait_done(r);
    end
    env.cycles(20);
    if (env.errors_of(pb_pkg::ERR_DATA_SINGLE) != 2) pb_tb_log::error($sformatf("%0d ERR_DATA_SINGLE for two reads of a corrected granule", env.errors_of(pb_pkg::ERR_DATA_SINGLE)));
    if (env.event_count("data_corrected") != 2) pb_tb_log::error($sformatf("%0d data_corrected events for two reads", env.event_count("data_corrected")));

    // Double-bit in granule 0 of beat 1: poison on that granule
    env.allow_error(pb_pkg::ERR_DATA_DOUBLE);
    backdoor.data_flip(1, row, 0);
    backdoor.data_flip(1, row, 1);
    want = env.refm.get_golden(addr);
    want.poison[4] = 1;
    env.refm.expect_override[addr] = want;
    r = env.cores[3].fetch(addr);
    env.wait_done(r);
    r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);
    env.cycles(20);
    if (env.errors_of(pb_pkg::ERR_DATA_DOUBLE) == 0) pb_tb_log::error("no ERR_DATA_DOUBLE for two flipped bits in one granule");

    // Poisoned fill in both beats: stored and returned as poison, and reported once
    env.allow_error(pb_pkg::ERR_POISON_FILL);
    addr = line(set, 11);
    want = env.fabric.get_memory(addr);
    want.poison = 8'b0010_0110;
    env.fabric.poison_reads[addr] = want;
    env.refm.expect_override[addr] = want;
    r = env.cores[0].fetch(addr);
    env.wait_done(r);
    env.fabric.poison_reads.delete(addr);
    r = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr);
    env.wait_done(r);
    env.drain();
    if (env.errors_of(pb_pkg::ERR_POISON_FILL) != 1) pb_tb_log::error($sformatf("%0d ERR_POISON_FILL for one fill poisoned in both beats", env.errors_of(pb_pkg::ERR_POISON_FILL)));
  endtask

  // Log reads and writes, with and without a log way
  task log_ops();
    pb_tb_req r;
    pb_pkg::pb_log_line_t in_way;
    pb_pkg::pb_log_line_t outside;
    pb_pkg::pb_line_t data;
    env.set_log_ways(1);
    setup();
    in_way = env.log_line_at(0, 41);
    outside = env.log_line_at(1, 41);
    data = pb_tb_line::random_value();
    r = env.cores[0].log_write(in_way, data);
    env.wait_done(r);
    r = env.cores[1].log_read(in_way);
    env.wait_done(r);
    if (r.rsp_log_bad || r.rsp_line.data !== data.data) pb_tb_log::error("log line read back differs from its write");
    r = env.cores[2].log_write(outside, data);
    env.wait_done(r);
    r = env.cores[2].log_read(outside);
    env.wait_done(r);
    if (!r.rsp_log_bad) pb_tb_log::error("log read of a way that is not a log way has log_bad clear");

    // Fill the set: the log way must not be taken
    for (int t = 0; t < 20; t++) begin
      r = env.cores[3].data_op(pb_pkg::RQ_READ_SHARED, line(41, 100 + t));
      env.wait_done(r);
      env.cores[3].drop_clean(line(41, 100 + t));
    end
    env.drain();
    r = env.cores[1].log_read(in_way);
    env.wait_done(r);
    if (r.rsp_log_bad || r.rsp_line.data !== data.data) pb_tb_log::error("log line changed after the set was filled");
  endtask

  // Knobs of the mixed random traffic
  function void mixed_knobs();
    knobs.fetch_rate = 8;
    knobs.data_rate = 8;
    knobs.prefetch_rate = 3;
    knobs.cmo_rate = 6;
    knobs.log_rate = 10;
    knobs.index_rate = 5;
    knobs.promote_rate = 5;
    knobs.victim_rate = 30;
    knobs.write_rate = 10;
    knobs.drop_rate = 3;
    knobs.ext_snoop_rate = 15;
    knobs.lane_stall = 10;
    knobs.fab_req_stall = 10;
    knobs.wb_stall = 10;
    knobs.ext_rsp_stall = 10;
    knobs.comp_ack_stall = 10;
    knobs.snoop_rsp_min = 0;
    knobs.snoop_rsp_max = 20;
    knobs.read_latency_min = 10;
    knobs.read_latency_max = 120;
    knobs.comp_latency_min = 5;
    knobs.comp_latency_max = 60;
    knobs.wb_send_min = 0;
    knobs.wb_send_max = 40;
    knobs.grant_unique_pct = 50;
    knobs.grant_dirty_pct = 10;
    knobs.data_interleave = 1;
    knobs.data_gap = 10;
    knobs.pool_sets = 3;
    knobs.pool_tags = 24;
  endfunction

  // Issue two requests with an offset in cycles; a negative offset issues the second first
  task pair(pb_tb_core first_core, pb_pkg::pb_req_op_e first_op, pb_tb_core second_core, pb_pkg::pb_req_op_e second_op,
            pb_pkg::pb_line_addr_t addr, int offset);
    pb_tb_req first;
    pb_tb_req second;
    if (offset < 0) begin
      second = issue(second_core, second_op, addr);
      env.cycles(-offset);
      first = issue(first_core, first_op, addr);
    end else begin
      first = issue(first_core, first_op, addr);
      if (offset > 0) env.cycles(offset);
      second = issue(second_core, second_op, addr);
    end
    env.wait_done(first);
    env.wait_done(second);
  endtask

  function pb_tb_req issue(pb_tb_core core, pb_pkg::pb_req_op_e op, pb_pkg::pb_line_addr_t addr);
    case (op)
      pb_pkg::RQ_FETCH: return core.fetch(addr);
      pb_pkg::RQ_PREFETCH: return core.prefetch(addr);
      default: return core.data_op(op, addr);
    endcase
  endfunction

  // Protocol model counterexample: two ReadShared misses of one line a cycle apart
  task miss_miss_same_line();
    int tag;
    tag = 1200;
    setup();
    for (int offset = -2; offset <= 2; offset++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        pb_pkg::pb_line_addr_t addr;
        addr = line(43 + repeat_index, tag++);
        pair(env.cores[0], pb_pkg::RQ_READ_SHARED, env.cores[1], pb_pkg::RQ_READ_SHARED, addr, offset);
        env.drain();
        if (env.fabric.reads_of[addr] != 1) pb_tb_log::error($sformatf("%0d fabric reads of line %h for two misses %0d cycles apart", env.fabric.reads_of[addr], addr, offset));
      end
    end
  endtask

  // Protocol model counterexample: the owner's fetch and another core's ReadShared a cycle apart
  task fetch_read_same_line();
    int tag;
    tag = 1300;
    knobs.grant_unique_pct = 100;
    setup();
    for (int offset = -2; offset <= 2; offset++) begin
      for (int stored = 0; stored < 2; stored++) begin
        pb_pkg::pb_line_addr_t addr;
        pb_tb_req r;
        addr = line(47, tag++);
        r = env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
        env.wait_done(r);
        if (stored != 0) void'(env.cores[1].write(addr));
        pair(env.cores[1], pb_pkg::RQ_FETCH, env.cores[0], pb_pkg::RQ_READ_SHARED, addr, offset);
        env.drain();
      end
    end
  endtask

  // Protocol model counterexample: a ReadUnique and another core's prefetch a cycle apart
  task write_prefetch_same_line();
    int tag;
    tag = 1400;
    setup();
    for (int offset = -2; offset <= 2; offset++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_tb_req r;
      addr = line(49, tag++);
      r = env.cores[1].fetch(addr);
      env.wait_done(r);
      pair(env.cores[1], pb_pkg::RQ_READ_UNIQUE, env.cores[0], pb_pkg::RQ_PREFETCH, addr, offset);
      void'(env.cores[1].write(addr));
      env.drain();

      // A copy left in core 0's SVB would now be stale
      if (env.cores[0].svb.exists(addr)) pb_tb_log::error($sformatf("core 0 kept line %h in its SVB after core 1 stored", addr));
      r = env.cores[0].fetch(addr);
      env.wait_done(r);
      env.drain();
    end
  endtask

  // Protocol model counterexample: a load of a modified victim before its WriteBack completes
  task victim_reread();
    int set;
    int way;
    set = 51;
    way = 2;
    knobs.wb_send_min = 60;
    knobs.wb_send_max = 60;
    setup();
    for (int delay = 0; delay < 6; delay++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_pkg::pb_line_addr_t other;
      pb_tb_req r;
      addr = line(set, 1500 + 2 * delay);
      other = line(set, 1501 + 2 * delay);
      env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << way);
      make_modified(0, addr);
      env.cfg.way_mask[0] = '1;
      fork
        evict_through(2, set, way, other);
      join_none
      wait_wb(addr);
      env.cycles(delay * 10);
      r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      env.drain();
    end
  endtask

  // Protocol model counterexample: the cluster's WriteBack reaches the home after another agent took the line
  task late_writeback();
    int set;
    int way;
    set = 53;
    way = 4;
    knobs.wb_send_min = 0;
    knobs.wb_send_max = 0;
    setup();
    env.fabric.home_write_delay = 150;
    for (int round = 0; round < 3; round++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_pkg::pb_line_addr_t other;
      pb_tb_req r;
      addr = line(set, 1600 + 2 * round);
      other = line(set, 1601 + 2 * round);
      env.cfg.way_mask[1] = pb_pkg::pb_way_mask_t'(1 << way);
      make_modified(1, addr);
      env.cfg.way_mask[1] = '1;
      fork
        evict_through(2, set, way, other);
      join_none
      wait_wb(addr);
      while (env.fabric.wb_holds(addr) && !wb_sent(addr)) env.cycles(1);

      // The other agent is served first and stores; the WriteBack arrives late
      env.fabric.add_snoop(addr, pb_pkg::FSNP_UNIQUE, 1);
      wait_snoop(addr);
      env.fabric.last_answer.delete(addr);
      env.drain();
      r = env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      env.drain();
    end
    if (env.fabric.counted("stale writeback ignored") < 3) pb_tb_log::error("a late WriteBack did not reach the home after the snoop");
  endtask

  // A WriteBack held in core 0 while the bank snoops its line twice: data once, then none
  task second_snoop();
    int tag;
    int missed;
    tag = 1700;
    missed = 0;
    knobs.grant_unique_pct = 100;
    setup();
    for (int round = 0; round < 12; round++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_tb_req wb;
      pb_tb_req r;
      int variant;
      int first_before;
      int second_before;
      bit stored;
      addr = line(55 + round % 3, tag++);
      variant = round % 6;
      stored = 0;

      // Core 0 owns the line modified and queues its WriteBack, held back
      make_modified(0, addr);
      env.cores[0].hold_writeback = 1;
      wb = env.cores[0].data_op(pb_pkg::RQ_WRITEBACK, addr);
      env.cycles(4);
      first_before  = env.cores[0].writeback_snoops;
      second_before = env.cores[0].second_snoops;

      // First snoop, a SnoopShared
      case (variant)
        1: begin
          r = env.cores[1].fetch(addr);
          env.wait_done(r);
        end
        2, 5: begin
          env.fabric.add_snoop(addr, pb_pkg::FSNP_SHARED);
          wait_snoop(addr);
          expect_snoop_answer(addr, pb_pkg::SNRSP_DATA, 1, $sformatf("round %0d SnoopShared", round));
        end
        4: begin
          r = env.cores[1].data_op(pb_pkg::RQ_CBO_CLEAN, addr);
          env.wait_done(r);
        end
        default: begin
          r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, addr);
          env.wait_done(r);
        end
      endcase
      pb_tb_log::info($sformatf("round %0d: line %h, first snoop of variant %0d answered", round, addr, variant));

      // Second snoop, a SnoopInvalidateD
      case (variant)
        2: begin
          env.fabric.add_snoop(addr, pb_pkg::FSNP_UNIQUE);
          wait_snoop(addr);
          expect_snoop_answer(addr, pb_pkg::SNRSP_NO_DATA, 0, $sformatf("round %0d SnoopUnique after SnoopShared", round));
        end
        3: begin
          env.fabric.add_snoop(addr, pb_pkg::FSNP_UNIQUE);
          wait_snoop(addr);
          expect_snoop_answer(addr, pb_pkg::SNRSP_DATA, 0, $sformatf("round %0d SnoopUnique of the line taken from core 0", round));
        end
        4: begin
          r = env.cores[2].data_op(pb_pkg::RQ_CBO_FLUSH, addr);
          env.wait_done(r);
        end
        default: begin
          r = env.cores[2].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
          env.wait_done(r);
          void'(env.cores[2].write(addr));
          stored = 1;
        end
      endcase
      pb_tb_log::info($sformatf("round %0d: line %h, second snoop of variant %0d answered", round, addr, variant));
      if (env.cores[0].writeback_snoops != first_before + 1) begin
        pb_tb_log::error($sformatf("round %0d: core 0 answered %0d snoops of line %h with its WriteBack data, expected 1", round,
                                   env.cores[0].writeback_snoops - first_before, addr));
      end
      if (env.cores[0].second_snoops == second_before) missed++;

      // The new owner writes back first, so that the late WriteBack of core 0 would show if it were taken
      if (stored) begin
        r = env.cores[2].data_op(pb_pkg::RQ_WRITEBACK, addr);
        env.wait_done(r);
      end
      env.cores[0].hold_writeback = 0;
      env.wait_done(wb);
      env.drain();

      // Read the line back from another core
      r = env.cores[3].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(r);
      env.cores[3].drop_clean(addr);
      env.drain();
    end
    pb_tb_log::info($sformatf("core 0: %0d snoops answered with WriteBack data, %0d second snoops without data, %0d rounds without one",
                              env.cores[0].writeback_snoops, env.cores[0].second_snoops, missed));
    if (env.cores[0].second_snoops == 0) pb_tb_log::error("no second snoop met the held WriteBack");
    if (missed > 0) pb_tb_log::error($sformatf("%0d rounds sent no second snoop to core 0", missed));
  endtask

  // Protocol model counterexample: a ReadUnique right behind a cbo.inval of a line the L2 does not hold
  task late_make_invalid();
    int tag;
    tag = 1700;
    knobs.comp_latency_min = 80;
    knobs.comp_latency_max = 80;
    setup();
    for (int offset = 0; offset <= 3; offset++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_tb_req inval;
      pb_tb_req owner;
      int mark;
      addr = line(55, tag++);
      mark = env.fabric.cmo_count(addr);
      inval = env.cores[0].data_op(pb_pkg::RQ_CBO_INVAL, addr);
      if (offset > 0) env.cycles(offset);
      owner = env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
      env.wait_done(owner);
      if (env.fabric.cmo_count(addr) <= mark) pb_tb_log::error($sformatf("ReadUnique of line %h answered before the MakeInvalid completed", addr));
      void'(env.cores[1].write(addr));
      env.wait_done(inval);
      env.drain();
      owner = env.cores[2].data_op(pb_pkg::RQ_READ_SHARED, addr);
      env.wait_done(owner);
      env.drain();
    end
  endtask

  // A ReadUnique that joined a ReadShared miss misses again on the shared fill and takes a second
  // MSHR of the line while fetches of the first MSHR still wait to replay. The second read returns
  // quickly, so both MSHRs hold replays of one line at once. A CboClean and a fabric SnoopShared meet
  // the first read, and more requests arrive behind them.
  task replay_miss_same_line();
    int tag;
    tag = 1900;
    knobs.grant_unique_pct = 0;
    setup();
    for (int round = 0; round < 12; round++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_tb_req requests[$];
      longint start;
      int quick;
      addr = line(59 + round % 3, tag++);
      quick = 1 + (round % 6) * 2;
      knobs.read_latency_min = 60;
      knobs.read_latency_max = 60;

      // Miss with ReadShared and let a ReadUnique and three fetches join it
      requests.push_back(env.cores[3].data_op(pb_pkg::RQ_READ_SHARED, addr));
      env.cycles(2);
      requests.push_back(env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr));
      for (int core = 0; core < 3; core++) begin
        env.cycles(1);
        requests.push_back(env.cores[core].fetch(addr));
      end

      // Meet the read with a snoop and a CboClean, and queue more readers behind them
      env.fabric.add_snoop(addr, pb_pkg::FSNP_SHARED);
      requests.push_back(env.cores[2].data_op(pb_pkg::RQ_CBO_CLEAN, addr));
      env.cycles(round < 6 ? 1 : 8);
      requests.push_back(env.cores[3].fetch(addr));
      requests.push_back(env.cores[0].data_op(pb_pkg::RQ_READ_SHARED, addr));

      // Serve the next read of the line quickly, once the home has taken the first
      start = pb_tb_log::cycle;
      while (!env.fabric.reads_of.exists(addr) && pb_tb_log::cycle - start < 1000) env.cycles(1);
      env.cycles(3);
      knobs.read_latency_min = quick;
      knobs.read_latency_max = quick;
      pb_tb_log::info($sformatf("round %0d: line %h, second read served in %0d cycles", round, addr, quick));

      foreach (requests[i]) env.wait_done(requests[i], 3000);
      wait_snoop(addr, 300);
      env.fabric.last_answer.delete(addr);
      env.drain();
      if (env.fabric.reads_of[addr] != 2) begin
        pb_tb_log::error($sformatf("%0d fabric reads of line %h, expected the ReadShared and one ReadUnique", env.fabric.reads_of[addr], addr));
      end
      if (pb_tb_log::errors != 0) break;
    end
  endtask

  // Protocol model counterexample: an external snoop ordered at the home ahead of the cluster's CleanShared
  task cmo_snoop_deadlock();
    int tag;
    tag = 1800;
    knobs.grant_unique_pct = 100;
    setup();
    env.fabric.home_cmo_delay = 100;
    for (int op = 0; op < 3; op++) begin
      pb_pkg::pb_line_addr_t addr;
      pb_tb_req r;
      pb_tb_req cmo;
      longint start;
      addr = line(57, tag++);
      r = env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
      env.wait_done(r);
      cmo = env.cores[0].data_op(op == 0 ? pb_pkg::RQ_CBO_CLEAN : op == 1 ? pb_pkg::RQ_CBO_FLUSH : pb_pkg::RQ_CBO_INVAL, addr);

      // Wait for the maintenance request to reach the home, then put the snoop ahead of it
      start = pb_tb_log::cycle;
      while (!cmo_waiting(addr) && pb_tb_log::cycle - start < 3000) env.cycles(1);
      if (!cmo_waiting(addr)) begin
        pb_tb_log::error($sformatf("%s of line %h never reached the home", cmo.req.op.name(), addr));
        continue;
      end
      env.fabric.add_snoop(addr, pb_pkg::FSNP_SHARED, 1);
      wait_snoop(addr, 300);
      env.fabric.last_answer.delete(addr);
      env.wait_done(cmo);
      env.drain();
    end
  endtask

  local function bit cmo_waiting(pb_pkg::pb_line_addr_t addr);
    foreach (env.fabric.home[i]) begin
      if (env.fabric.home[i].kind == pb_tb_home_txn::H_CMO && env.fabric.home[i].addr == addr && !env.fabric.home[i].started) return 1;
    end
    return 0;
  endfunction

  // Wait for the walker to answer every operation it was given
  task wait_walker(int limit = 20000);
    longint start;
    start = pb_tb_log::cycle;
    while (!env.walker.done()) begin
      if (pb_tb_log::cycle - start > limit) begin
        pb_tb_log::error($sformatf("walker operations not finished after %0d cycles (%0d of %0d answered)", limit,
                                   env.walker.answered, env.walker.expected));
        return;
      end
      env.cycles(1);
    end
  endtask

  // Set flushes under traffic: every line of the set leaves the cluster once, modified ones written back
  task walk_flush();
    int pushes;
    int unused_length;
    mixed_knobs();
    overrides(unused_length);
    setup();
    env.fabric.snoops_on = 1;
    env.traffic(1);
    for (int round = 0; round < 3; round++) begin
      env.cycles(1500);
      pushes = env.fabric.counted("push FREQ_WRITEBACK") + env.fabric.counted("push FREQ_EVICT");
      for (int s = 0; s < knobs.pool_sets; s++) env.walker.add(pb_pkg::WALK_FLUSH, knobs.pool_set_base + s * 7, 0);
      wait_walker();
      pb_tb_log::info($sformatf("flush round %0d: %0d writebacks and evicts during it, %0d retries so far", round,
                                env.fabric.counted("push FREQ_WRITEBACK") + env.fabric.counted("push FREQ_EVICT") - pushes, env.walker.retries));
    end
    env.cycles(1000);
    env.sweep();
  endtask

  // Pushes and completions of the flush under test
  local int flush_pushes_base;
  local int flush_comps_base;
  local int flush_expected;

  local function int flush_pushes();
    return env.fabric.counted("push FREQ_WRITEBACK") + env.fabric.counted("push FREQ_EVICT") - flush_pushes_base;
  endfunction

  local function int flush_comps();
    return env.fabric.counted("writeback completion") - flush_comps_base;
  endfunction

  // Run one cycle and check the walker write-back level against the flush's pushes and completions
  local task flush_step();
    int pushes;
    int comps;
    env.cycles(1);
    pushes = flush_pushes();
    comps = flush_comps();
    if (pushes > comps && env.vif.o_walk_wb_live !== 1) begin
      pb_tb_log::error($sformatf("walker write-back level low with %0d of %0d flushed lines not completed", pushes - comps, pushes));
    end
    if (env.walker.done() && env.walker.finished_at >= 0 && pb_tb_log::cycle > env.walker.finished_at &&
        comps < flush_expected && env.vif.o_walk_wb_live !== 1) begin
      pb_tb_log::error($sformatf("walker write-back level low after the last answer with %0d of %0d completions", comps, flush_expected));
    end
    if (comps == flush_expected && pushes == flush_expected && pb_tb_log::cycle >= env.fabric.last_wb_comp_at + 2 &&
        env.vif.o_walk_wb_live !== 0) begin
      pb_tb_log::error($sformatf("walker write-back level high %0d cycles after the last completion",
                                 pb_tb_log::cycle - env.fabric.last_wb_comp_at));
    end
  endtask

  // Flush every way of a set that holds a known number of lines
  local task flush_start(int set, int expected);
    flush_pushes_base = env.fabric.counted("push FREQ_WRITEBACK") + env.fabric.counted("push FREQ_EVICT");
    flush_comps_base = env.fabric.counted("writeback completion");
    flush_expected = expected;
    if (env.vif.o_walk_wb_live !== 0) pb_tb_log::error("walker write-back level high before the flush");
    for (int way = 0; way < pb_pkg::NUM_WAYS; way++) env.walker.add(pb_pkg::WALK_FLUSH, set, way);
  endtask

  // Wait for every answer, or with all_done also for every completion and the level's fall after it
  local task flush_wait(bit all_done, string what, int limit = 20000);
    longint start;
    start = pb_tb_log::cycle;
    while (!env.walker.done() ||
           (all_done && (flush_comps() < flush_expected || pb_tb_log::cycle < env.fabric.last_wb_comp_at + 4))) begin
      if (pb_tb_log::cycle - start > limit) begin
        pb_tb_log::error($sformatf("%s not finished after %0d cycles: %0d of %0d answered, %0d of %0d completed", what, limit,
                                   env.walker.answered, env.walker.expected, flush_comps(), flush_expected));
        return;
      end
      flush_step();
    end
  endtask

  // Walker write-back level: it shows each flushed line from its answer until the fabric completes it
  task walk_wb_live();
    pb_tb_req r;
    pb_pkg::pb_line_addr_t in_l2;
    pb_pkg::pb_line_addr_t owned;
    pb_pkg::pb_line_addr_t shared;
    setup();

    // Hold both WriteBacks of a set in the buffer for 3,000 cycles after the last answer
    in_l2 = line(40, 100);
    owned = line(40, 101);
    make_dirty(1, in_l2);
    make_modified(2, owned);
    env.drain();
    env.fabric.hold_writebacks = 1;
    pb_tb_log::info("flushing set 40 with its writebacks held");
    flush_start(40, 2);
    flush_wait(0, "flush of set 40");
    repeat (3000) flush_step();
    if (flush_pushes() != 2) pb_tb_log::error($sformatf("flush of set 40 pushed %0d lines, expected 2", flush_pushes()));
    if (env.vif.o_walk_wb_live !== 1) pb_tb_log::error("walker write-back level low while both writebacks are held");
    pb_tb_log::info($sformatf("walker answered at %0d, releasing the writebacks 3000 cycles later", env.walker.finished_at));
    env.fabric.hold_writebacks = 0;
    flush_wait(1, "completion of set 40");
    pb_tb_log::info($sformatf("last writeback of set 40 completed at %0d", env.fabric.last_wb_comp_at));

    // A WriteBack from the array and an Evict after a snoop, with the buffer sending at once
    in_l2 = line(41, 102);
    shared = line(41, 103);
    make_dirty(1, in_l2);
    r = env.cores[3].data_op(pb_pkg::RQ_READ_SHARED, shared);
    env.wait_done(r);
    env.drain();
    pb_tb_log::info("flushing set 41");
    flush_start(41, 2);
    flush_wait(1, "flush of set 41");
    if (flush_pushes() != 2) pb_tb_log::error($sformatf("flush of set 41 pushed %0d lines, expected 2", flush_pushes()));
    if (env.fabric.counted("push FREQ_EVICT") == 0) pb_tb_log::error("the flush of a clean shared line pushed no Evict");

    // A demand victim's WriteBack held in the buffer while the engine collects, and one made after
    collected_write_back();
    env.sweep();
  endtask

  // Wait until the buffer has sent a held line and the fabric has completed it
  local task wait_wb_gone(pb_pkg::pb_line_addr_t addr, string what, int limit = 2000);
    longint start;
    start = pb_tb_log::cycle;
    while (env.fabric.wb_holds(addr)) begin
      if (pb_tb_log::cycle - start > limit) begin
        pb_tb_log::error($sformatf("%s not completed after %0d cycles", what, limit));
        return;
      end
      env.cycles(1);
    end
  endtask

  // Core 1 allocates in way 5 alone. Line X, modified in the L2 only, is the victim of core 1's
  // ReadShared of Y, and its WriteBack is held in the buffer. The walker then flushes Y with
  // collection on, and the level must stay high for X after Y's Evict has completed, until X's
  // completion. A victim made after collection has ended must not show.
  local task collected_write_back();
    pb_tb_req r;
    pb_pkg::pb_line_addr_t victim;
    pb_pkg::pb_line_addr_t filled;
    pb_pkg::pb_line_addr_t late_victim;
    pb_pkg::pb_line_addr_t late_filled;
    int evicts;
    int high_cycles;
    victim = line(43, 104);
    filled = line(43, 105);
    late_victim = line(43, 106);
    late_filled = line(43, 107);
    env.cfg.way_mask[1] = pb_pkg::pb_way_mask_t'(1 << 5);
    make_dirty(1, victim);
    env.drain();
    env.fabric.hold_lines[victim] = 1;
    r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, filled);
    env.wait_done(r);
    wait_wb(victim);
    env.cycles(20);
    if (env.vif.o_walk_wb_live !== 0) pb_tb_log::error("write-back level high for a victim before collection");

    // Flush Y with collection on, as the engine does from its command until the last answer
    pb_tb_log::info("flushing set 43 way 5 with the victim's WriteBack held and collection on");
    evicts = env.fabric.counted("push FREQ_EVICT");
    env.walker.collect = 1;
    env.walker.add(pb_pkg::WALK_FLUSH, 43, 5);
    wait_walker();
    env.cycles(2);
    env.walker.collect = 0;

    // The level stays high for the held WriteBack
    high_cycles = 0;
    repeat (3000) begin
      env.cycles(1);
      if (env.vif.o_walk_wb_live === 1) high_cycles++;
    end
    if (high_cycles != 3000) begin
      pb_tb_log::error($sformatf("write-back level low in %0d of 3000 cycles while the collected WriteBack is held",
                                 3000 - high_cycles));
    end
    if (!env.fabric.wb_holds(victim)) pb_tb_log::error("the victim's WriteBack left the buffer while held");
    if (env.fabric.counted("push FREQ_EVICT") != evicts + 1) pb_tb_log::error("the flush of set 43 way 5 pushed no Evict");

    // Release it, and the level falls in the third cycle after its completion
    env.fabric.hold_lines.delete(victim);
    wait_wb_gone(victim, "the victim's WriteBack");
    while (pb_tb_log::cycle < env.fabric.last_wb_comp_at + 2) env.cycles(1);
    if (env.vif.o_walk_wb_live !== 1) pb_tb_log::error("write-back level low in the second cycle after the collected completion");
    env.cycles(1);
    if (env.vif.o_walk_wb_live !== 0) pb_tb_log::error("write-back level high in the third cycle after the collected completion");
    pb_tb_log::info($sformatf("collected WriteBack completed at %0d", env.fabric.last_wb_comp_at));

    // A victim's WriteBack made after collection ended never shows
    make_dirty(1, late_victim);
    env.drain();
    env.fabric.hold_lines[late_victim] = 1;
    r = env.cores[1].data_op(pb_pkg::RQ_READ_SHARED, late_filled);
    env.wait_done(r);
    wait_wb(late_victim);
    repeat (500) begin
      env.cycles(1);
      if (env.vif.o_walk_wb_live !== 0) begin
        pb_tb_log::error("write-back level high for a victim made after collection");
        break;
      end
    end
    env.fabric.hold_lines.delete(late_victim);
    wait_wb_gone(late_victim, "the late victim's WriteBack");
    env.cfg.way_mask[1] = '1;
  endtask

  // DR-8 at the bank: the way becoming a log way is flushed under traffic and never allocated again
  task log_grow();
    int way;
    int unused_length;
    way = pb_pkg::NUM_WAYS - 1;
    mixed_knobs();
    overrides(unused_length);
    knobs.log_rate = 0;
    setup();
    env.cfg.way_mask[0] = pb_pkg::pb_way_mask_t'(1 << way);
    env.fabric.snoops_on = 1;
    env.traffic(1);
    env.cycles(2000);

    // Mark the way pending: core 0's mask now leaves no way, so the fallback applies without a report
    env.cfg.log_pending = 1;
    pb_tb_log::info($sformatf("way %0d pending, flushing it in %0d sets under traffic", way, knobs.pool_sets + 1));
    for (int s = 0; s < knobs.pool_sets; s++) env.walker.add(pb_pkg::WALK_FLUSH_WAY, knobs.pool_set_base + s * 7, way);
    env.walker.add(pb_pkg::WALK_FLUSH_WAY, knobs.pool_set_base + 1, way);
    wait_walker();
    env.cycles(500);

    // Make it a log way and write and read log lines in it while data traffic goes on
    env.cfg.log_pending = 0;
    env.set_log_ways(1);
    knobs.log_rate = 40;
    env.cycles(4000);
    if (env.errors_of(pb_pkg::ERR_WAY_MASK) != 0) pb_tb_log::error($sformatf("%0d ERR_WAY_MASK from the bank while core 0's only way was pending", env.errors_of(pb_pkg::ERR_WAY_MASK)));
    pb_tb_log::info($sformatf("log writes acknowledged %0d, walker retries %0d", env.cores[0].got.exists("LB_LOG_ACK") ?
                              env.cores[0].got["LB_LOG_ACK"] : 0, env.walker.retries));
    env.sweep();

    // Read back every log line written in the grown way
    foreach (env.log_pool[i]) begin
      if (env.refm.log_mem.exists(env.log_pool[i]) && env.refm.log_way_enabled(env.log_pool[i])) begin
        pb_tb_req r;
        r = env.cores[1].log_read(env.log_pool[i]);
        env.wait_done(r);
      end
    end
  endtask

  // Mixed traffic with correctable errors flipped into the tag and data rows of its sets
  task random_errors();
    bit flipped[string];
    int tag_flips;
    int data_flips;
    mixed_knobs();
    knobs.cmo_rate = 2;
    setup();
    if (!backdoor_ready()) return;
    env.allow_error(pb_pkg::ERR_TAG_SINGLE);
    env.allow_error(pb_pkg::ERR_TAG_HARD);
    env.allow_error(pb_pkg::ERR_DATA_SINGLE);
    env.fabric.snoops_on = 1;
    env.traffic(1);
    tag_flips = 0;
    data_flips = 0;
    for (int step = 0; step < 150; step++) begin
      int set;
      int way;
      string site;
      env.cycles($urandom_range(150, 50));
      set = knobs.pool_set_base + $urandom_range(knobs.pool_sets - 1) * 7;
      way = $urandom_range(pb_pkg::NUM_WAYS - 2);

      // One flip per tag entry and per data granule, so no error becomes uncorrectable
      if ($urandom_range(1) != 0) begin
        site = $sformatf("tag %0d %0d", set, way);
        if (!flipped.exists(site)) begin
          backdoor.tag_flip(set, way * pb_bank_pkg::TAG_CODE_W + $urandom_range(pb_bank_pkg::TAG_CODE_W - 1));
          flipped[site] = 1;
          tag_flips++;
        end
      end else begin
        int half;
        int granule;
        half = $urandom_range(1);
        granule = $urandom_range(pb_pkg::GRANULES_PER_BEAT - 1);
        site = $sformatf("data %0d %0d %0d %0d", half, set, way, granule);
        if (!flipped.exists(site)) begin
          backdoor.data_flip(half, set * pb_pkg::NUM_WAYS + way, granule * 64 + $urandom_range(63));
          flipped[site] = 1;
          data_flips++;
        end
      end
    end
    pb_tb_log::info($sformatf("%0d tag and %0d data bits flipped; ERR_TAG_SINGLE %0d, ERR_TAG_HARD %0d, ERR_DATA_SINGLE %0d", tag_flips, data_flips,
                              env.errors_of(pb_pkg::ERR_TAG_SINGLE), env.errors_of(pb_pkg::ERR_TAG_HARD), env.errors_of(pb_pkg::ERR_DATA_SINGLE)));
    env.sweep();
  endtask

  // Knob overrides for triage runs, as +pb_tb_<knob>=<value>
  function void overrides(ref int length);
    int value;
    if ($value$plusargs("pb_tb_cycles=%d", value)) length = value;
    if ($value$plusargs("pb_tb_fetch_rate=%d", value)) knobs.fetch_rate = value;
    if ($value$plusargs("pb_tb_data_rate=%d", value)) knobs.data_rate = value;
    if ($value$plusargs("pb_tb_prefetch_rate=%d", value)) knobs.prefetch_rate = value;
    if ($value$plusargs("pb_tb_cmo_rate=%d", value)) knobs.cmo_rate = value;
    if ($value$plusargs("pb_tb_log_rate=%d", value)) knobs.log_rate = value;
    if ($value$plusargs("pb_tb_index_rate=%d", value)) knobs.index_rate = value;
    if ($value$plusargs("pb_tb_write_rate=%d", value)) knobs.write_rate = value;
    if ($value$plusargs("pb_tb_drop_rate=%d", value)) knobs.drop_rate = value;
    if ($value$plusargs("pb_tb_ext_snoop_rate=%d", value)) knobs.ext_snoop_rate = value;
    if ($value$plusargs("pb_tb_pool_sets=%d", value)) knobs.pool_sets = value;
    if ($value$plusargs("pb_tb_pool_tags=%d", value)) knobs.pool_tags = value;
    if ($value$plusargs("pb_tb_mem_fill=%d", value)) env.cfg.mem_fill_en = value[0];
  endfunction

  // Mixed random traffic on a few sets
  task random_mixed(string name);
    int length;
    mixed_knobs();
    env.set_log_ways(1);
    length = 20000;
    if (name == "rt_bank_mixed_2") env.cfg.mem_fill_en = 1;
    if (name == "rt_bank_mixed_3") begin
      env.cfg.way_mask[0] = 16'h00ff;
      env.cfg.way_mask[1] = 16'h0ff0;
      env.cfg.way_mask[2] = 16'h0f0f;
      knobs.pool_sets = 2;
      knobs.pool_tags = 30;
      knobs.ext_snoop_rate = 30;
    end
    overrides(length);
    setup();
    env.traffic(1);
    env.fabric.snoops_on = knobs.ext_snoop_rate > 0;
    for (int done_cycles = 0; done_cycles < length; done_cycles += 2000) begin
      env.cycles(2000);
      pb_tb_log::info($sformatf("%0d of %0d cycles, %0d answers, %0d outstanding, %0d errors", done_cycles + 2000, length,
                                env.refm.answered, env.refm.outstanding.size(), pb_tb_log::errors));
    end
    env.sweep();
  endtask
  // Fetch a line into a core's L1-I and wait for the answer
  task fetch_into(int core, pb_pkg::pb_line_addr_t addr);
    pb_tb_req r;
    r = env.cores[core].fetch(addr);
    env.wait_done(r);
  endtask

  // Prefetch a line and check the kind of its answer
  task prefetch_expect(int core, pb_pkg::pb_line_addr_t addr, pb_pkg::pb_lane_kind_e kind, string what);
    pb_tb_req r;
    r = env.cores[core].prefetch(addr);
    env.wait_done(r);
    expect_answer(r, kind, pb_pkg::GRANT_NONE, what);
  endtask

  // Wait until every notice sent has been applied or dropped
  task wait_notices(int limit = 400);
    for (int step = 0; step < limit; step++) begin
      if (env.event_count("victim_notice") + env.event_count("notice_drop") >= env.refm.notices_sent) return;
      env.cycles(1);
    end
    pb_tb_log::error($sformatf("%0d notices sent, %0d applied and %0d dropped after %0d cycles", env.refm.notices_sent,
                               env.event_count("victim_notice"), env.event_count("notice_drop"), limit));
  endtask

  // A notice clears the core's L1-I bit, so a later prefetch of the line reads data
  task notice_clears_bit();
    pb_pkg::pb_line_addr_t addr;
    pb_pkg::pb_line_addr_t other;
    setup();
    addr = line(7, 60);
    other = line(7, 61);
    fetch_into(0, addr);
    prefetch_expect(0, addr, pb_pkg::LB_PREFETCH_SKIP, "prefetch of a line in the L1-I");

    // Notice-only transfer
    void'(env.cores[0].notice(addr));
    wait_notices();
    if (env.event_count("victim_notice") != 1 || env.event_count("notice_drop") != 0) begin
      pb_tb_log::error($sformatf("notice of an idle bank: %0d applied, %0d dropped, expected 1 and 0",
                                 env.event_count("victim_notice"), env.event_count("notice_drop")));
    end
    prefetch_expect(0, addr, pb_pkg::LB_PREFETCH_DATA, "prefetch after the notice");

    // Victim named by a fetch
    fetch_into(1, other);
    fetch_into(1, line(7, 62));
    void'(env.cores[1].fetch(line(7, 63), 1, 1, other));
    env.drain();
    wait_notices();
    prefetch_expect(1, other, pb_pkg::LB_PREFETCH_DATA, "prefetch of the victim of a fetch");
    prefetch_expect(1, line(7, 63), pb_pkg::LB_PREFETCH_SKIP, "prefetch of the line that fetch brought");

    // A notice of an absent line changes nothing
    void'(env.cores[2].notice(line(30, 700)));
    wait_notices();
    pb_tb_log::info($sformatf("notices applied %0d, dropped %0d, prefetches skipped %0d", env.event_count("victim_notice"),
                              env.event_count("notice_drop"), env.event_count("prefetch_skip")));
    if (env.event_count("notice_drop") != 0) pb_tb_log::error("a notice of an idle bank was dropped");
    if (env.event_count("prefetch_skip") != 2) pb_tb_log::error($sformatf("%0d prefetches skipped, expected 2", env.event_count("prefetch_skip")));
  endtask

  // A fetch of a line cancels the waiting notice of that line from its core
  task notice_cancel();
    pb_pkg::pb_line_addr_t addr;
    int skipped;
    setup();
    for (int round = 0; round < 8; round++) fetch_into(0, line(9, 70 + round));
    env.cycles(20);
    env.index_storm = 1;
    skipped = 0;
    for (int round = 0; round < 8; round++) begin
      pb_tb_req r;
      addr = line(9, 70 + round);

      // Other cores keep the notice queue busy with notices of absent lines
      for (int c = 1; c < pb_pkg::NUM_CORES; c++) begin
        for (int k = 0; k < 3; k++) void'(env.cores[c].notice(line(31, 200 + 40 * round + 10 * c + k)));
      end
      env.cycles(2);

      // The L1-I gives the line up and fetches it again at once
      void'(env.cores[0].notice(addr));
      r = env.cores[0].fetch(addr);
      env.wait_done(r);
      env.cycles(40);
    end
    env.index_storm = 0;
    wait_notices();
    pb_tb_log::info($sformatf("notices applied %0d, dropped %0d of %0d", env.event_count("victim_notice"),
                              env.event_count("notice_drop"), env.refm.notices_sent));
    if (env.event_count("notice_drop") == 0) pb_tb_log::error("no notice was cancelled by the fetch of its line");

    // Every line keeps its L1-I bit, so prefetches skip and writes invalidate the L1-I
    for (int round = 0; round < 8; round++) begin
      pb_tb_req r;
      addr = line(9, 70 + round);
      r = env.cores[0].prefetch(addr);
      env.wait_done(r);
      if (r.rsp_kind == pb_pkg::LB_PREFETCH_SKIP) skipped++;
      else pb_tb_log::error($sformatf("line %h lost the L1-I bit of core 0 to a notice older than its fetch (%s)", addr, r.rsp_kind.name()));
      r = env.cores[1].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
      env.wait_done(r);
      if (env.cores[0].icache.exists(addr)) pb_tb_log::error($sformatf("core 0 still holds line %h after a ReadUnique of core 1", addr));
    end
    pb_tb_log::info($sformatf("%0d of 8 refetched lines skipped their prefetch", skipped));
  endtask

  // A full notice queue drops new notices, which leave their L1-I bits set
  task notice_full();
    pb_pkg::pb_line_addr_t lines[$];
    int skipped;
    int sent;
    setup();
    for (int i = 0; i < 24; i++) begin
      lines.push_back(line(11 + i % 3, 100 + i / 3));
      fetch_into(0, lines[i]);
    end
    env.cycles(20);

    // Two notices a cycle from one core, against index updates at full rate
    env.index_storm = 1;
    sent = env.refm.notices_sent;
    for (int i = 0; i < 12; i++) begin
      pb_pkg::pb_promote_t promote;
      void'(env.cores[0].notice(lines[2*i]));
      promote = '0;
      promote.core = 0;
      promote.addr = line(20, 500 + i);
      promote.victim_valid = 1;
      promote.victim = lines[2*i+1];
      env.cores[0].give_up(lines[2*i+1]);
      env.promote_queue.push_back(promote);
      env.cycles(1);
    end
    env.cycles(10);
    env.index_storm = 0;
    wait_notices();
    pb_tb_log::info($sformatf("%0d notices in 12 cycles: %0d applied, %0d dropped", env.refm.notices_sent - sent,
                              env.event_count("victim_notice"), env.event_count("notice_drop")));
    if (env.event_count("notice_drop") == 0) pb_tb_log::error("no notice was dropped at two a cycle");

    // The lines of dropped notices keep their bits
    skipped = 0;
    foreach (lines[i]) begin
      pb_tb_req r;
      r = env.cores[0].prefetch(lines[i]);
      env.wait_done(r);
      if (r.rsp_kind == pb_pkg::LB_PREFETCH_SKIP) skipped++;
      else if (r.rsp_kind != pb_pkg::LB_PREFETCH_DATA) pb_tb_log::error($sformatf("prefetch of line %h answered %s", lines[i], r.rsp_kind.name()));
    end
    pb_tb_log::info($sformatf("%0d of 24 lines kept the L1-I bit", skipped));
    if (skipped != env.event_count("notice_drop")) begin
      pb_tb_log::error($sformatf("%0d lines kept the L1-I bit, but %0d notices were dropped", skipped, env.event_count("notice_drop")));
    end
  endtask

  // A prefetch of a line in the core's own L1-I is skipped and reads no data
  task prefetch_skip();
    pb_tb_req r;
    pb_pkg::pb_line_addr_t addr;
    setup();
    addr = line(13, 80);
    fetch_into(0, addr);
    fetch_into(1, line(13, 81));
    env.cycles(20);
    r = env.cores[0].prefetch(addr);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_PREFETCH_SKIP, pb_pkg::GRANT_NONE, "prefetch of an own L1-I line");
    pb_tb_log::info($sformatf("skip answered %0d cycles after the prefetch was accepted", r.beat0_at - r.accepted_at));
    prefetch_expect(1, addr, pb_pkg::LB_PREFETCH_DATA, "prefetch of another core's L1-I line");
    prefetch_expect(0, line(13, 81), pb_pkg::LB_PREFETCH_DATA, "prefetch of a line only core 1 fetched");
    if (env.event_count("prefetch_skip") != 1) pb_tb_log::error($sformatf("%0d skips counted, expected 1", env.event_count("prefetch_skip")));
  endtask

  // A promoted prefetch is never skipped
  task promoted_not_skipped();
    pb_tb_req fillers[$];
    pb_tb_req r;
    pb_pkg::pb_line_addr_t addr;
    pb_pkg::pb_promote_t promote;
    setup();
    addr = line(15, 90);
    fetch_into(0, addr);
    for (int i = 0; i < 4; i++) fetch_into(3, line(15, 91 + i));
    env.cycles(20);

    // Promoted before it reached the bank
    r = env.cores[0].prefetch(addr, 0, 1);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_PREFETCH_DATA, pb_pkg::GRANT_NONE, "prefetch promoted at its push");

    // Promoted while it waits in the queue for lane room
    env.cores[0].lane_stall_left[pb_pkg::LANE_PREFETCH] = 1000;
    for (int i = 0; i < 4; i++) fillers.push_back(env.cores[0].prefetch(line(15, 91 + i)));
    env.cycles(20);
    r = env.cores[0].prefetch(addr);
    env.cycles(10);
    promote = '0;
    promote.core = 0;
    promote.addr = addr;
    env.cores[0].promote_pending[addr] = 1;
    env.promote_queue.push_back(promote);
    env.cycles(10);
    env.cores[0].lane_stall_left[pb_pkg::LANE_PREFETCH] = 0;
    wait_all(fillers);
    env.wait_done(r);
    expect_answer(r, pb_pkg::LB_PREFETCH_DATA, pb_pkg::GRANT_NONE, "prefetch promoted in the queue");

    // The same prefetch without a promotion is skipped
    prefetch_expect(0, addr, pb_pkg::LB_PREFETCH_SKIP, "prefetch without a promotion");
  endtask

  // An index update of a line served from the SVB sets the core's L1-I bit
  task index_svb_hit();
    pb_pkg::pb_bank_req_t update;
    pb_pkg::pb_line_addr_t addr;
    pb_tb_req r;
    setup();
    addr = line(17, 95);
    fetch_into(3, addr);
    env.cycles(20);
    prefetch_expect(2, addr, pb_pkg::LB_PREFETCH_DATA, "prefetch before the update");

    // The core takes the line from its SVB into the L1-I, and the update follows
    env.cores[2].svb.delete(addr);
    env.cores[2].icache[addr] = 1;
    update = '0;
    update.op = pb_pkg::RQ_INDEX_UPDATE;
    update.core = 2;
    update.addr = addr;
    update.svb_hit = 1;
    update.idx_ptr.valid = 1;
    update.idx_ptr.line = 13'h0123;
    update.idx_ptr.slot = 4'd5;
    env.index_queue.push_back(update);
    env.cycles(30);
    prefetch_expect(2, addr, pb_pkg::LB_PREFETCH_SKIP, "prefetch after an SVB-hit update");
    r = env.cores[1].fetch(addr);
    env.wait_done(r);
    if (r.pointer() !== update.idx_ptr) pb_tb_log::error($sformatf("fetch after the update returned pointer %h, expected %h", r.pointer(), update.idx_ptr));

    // An update without the hit bit leaves the bit alone
    update.core = 0;
    update.svb_hit = 0;
    env.index_queue.push_back(update);
    env.cycles(30);
    prefetch_expect(0, addr, pb_pkg::LB_PREFETCH_DATA, "prefetch after a plain update");

    // An SVB-hit update of an absent line does nothing
    update.core = 1;
    update.svb_hit = 1;
    update.addr = line(17, 900);
    env.index_queue.push_back(update);
    env.cycles(30);
    prefetch_expect(1, update.addr, pb_pkg::LB_PREFETCH_DROP, "prefetch of the absent line");

    // A write reaches core 2's L1-I through the bit the update set
    r = env.cores[3].data_op(pb_pkg::RQ_READ_UNIQUE, addr);
    env.wait_done(r);
    if (env.cores[2].icache.exists(addr)) pb_tb_log::error("core 2 kept the line after a ReadUnique: no InvalidateI reached it");
  endtask

  // A stream's first entries pass younger low entries, never one that waited 64 cycles
  task stream_start_order();
    pb_tb_req fillers[$];
    pb_tb_req older[$];
    pb_tb_req start;
    setup();
    for (int i = 0; i < 12; i++) fetch_into(3, line(19, 110 + i));
    env.cycles(20);

    // Younger entries are passed
    env.cores[0].lane_stall_left[pb_pkg::LANE_PREFETCH] = 1000;
    for (int i = 0; i < 4; i++) fillers.push_back(env.cores[0].prefetch(line(19, 110 + i)));
    env.cycles(20);
    older.push_back(env.cores[0].prefetch(line(19, 114)));
    older.push_back(env.cores[0].prefetch(line(19, 115)));
    env.cycles(10);
    start = env.cores[0].prefetch(line(19, 116), 1);
    env.cycles(5);
    env.cores[0].lane_stall_left[pb_pkg::LANE_PREFETCH] = 0;
    wait_all(fillers);
    wait_all(older);
    env.wait_done(start);
    pb_tb_log::info($sformatf("start entry accepted %0d cycles after the older ones, answered in cycle %0d, older in %0d and %0d",
                              start.accepted_at - older[0].accepted_at, start.beat0_at, older[0].beat0_at, older[1].beat0_at));
    if (start.beat0_at > older[0].beat0_at || start.beat0_at > older[1].beat0_at) begin
      pb_tb_log::error("a new stream's prefetch did not pass the younger entries of its queue");
    end
    if (older[0].beat0_at > older[1].beat0_at) pb_tb_log::error("older low entries left out of order");

    // An entry that waited 64 cycles is not passed
    fillers.delete();
    older.delete();
    env.cycles(20);
    env.cores[0].lane_stall_left[pb_pkg::LANE_PREFETCH] = 1000;
    for (int i = 0; i < 4; i++) fillers.push_back(env.cores[0].prefetch(line(19, 110 + i)));
    env.cycles(20);
    older.push_back(env.cores[0].prefetch(line(19, 117)));
    env.cycles(pb_pkg::AGING_LIMIT + 10);
    start = env.cores[0].prefetch(line(19, 118), 1);
    env.cycles(5);
    env.cores[0].lane_stall_left[pb_pkg::LANE_PREFETCH] = 0;
    wait_all(fillers);
    env.wait_done(older[0]);
    env.wait_done(start);
    pb_tb_log::info($sformatf("older entry waited %0d cycles before the start entry came, answered in cycle %0d, start in %0d",
                              start.accepted_at - older[0].accepted_at, older[0].beat0_at, start.beat0_at));
    if (start.beat0_at < older[0].beat0_at) pb_tb_log::error("a new stream's prefetch passed an entry that had waited 64 cycles");

    // Start entries still below demand, and a log read with the mark
    fillers.delete();
    for (int i = 0; i < 4; i++) fillers.push_back(env.cores[0].prefetch(line(19, 110 + i), 1));
    wait_all(fillers);
  endtask
  // A log write behind a full prefetch lane waits for its beat of room
  task log_write_lane_room();
    pb_tb_req fillers[$];
    pb_tb_req r;
    pb_pkg::pb_log_line_t log_line;
    pb_pkg::pb_line_t data;
    longint released_at;
    env.set_log_ways(1);
    setup();
    for (int i = 0; i < 4; i++) fetch_into(3, line(23, 130 + i));
    env.cycles(20);

    // Fill the prefetch lane, then queue the write behind it
    env.cores[0].lane_stall_left[pb_pkg::LANE_PREFETCH] = 1000;
    for (int i = 0; i < 4; i++) fillers.push_back(env.cores[0].prefetch(line(23, 130 + i)));
    env.cycles(20);
    log_line = env.log_line_at(0, 23);
    data = pb_tb_line::random_value();
    r = env.cores[0].log_write(log_line, data);
    env.cycles(30);

    // Release the lane and check that the write answered only then
    released_at = pb_tb_log::cycle;
    env.cores[0].lane_stall_left[pb_pkg::LANE_PREFETCH] = 0;
    wait_all(fillers);
    env.wait_done(r);
    pb_tb_log::info($sformatf("log write accepted in cycle %0d, lane released in %0d, answered in %0d",
                              r.accepted_at, released_at, r.beat0_at));
    if (r.beat0_at < released_at) pb_tb_log::error("a log write answered while the prefetch lane had no room");

    // Read the line back
    r = env.cores[1].log_read(log_line);
    env.wait_done(r);
    if (r.rsp_log_bad || r.rsp_line.data !== data.data) pb_tb_log::error("log line read back differs from its write");
  endtask

  // A demand fetch's pointer goes ahead on the prefetch lane when it has room
  task pointer_early();
    pb_pkg::pb_bank_req_t update;
    pb_pkg::pb_line_addr_t addr;
    pb_tb_req fillers[$];
    pb_tb_req r;
    setup();
    addr = line(21, 120);
    fetch_into(3, addr);
    for (int i = 0; i < 4; i++) fetch_into(3, line(21, 121 + i));
    update = '0;
    update.op = pb_pkg::RQ_INDEX_UPDATE;
    update.addr = addr;
    update.idx_ptr.valid = 1;
    update.idx_ptr.line = 13'h0456;
    update.idx_ptr.slot = 4'd3;
    env.index_queue.push_back(update);
    env.cycles(30);

    // Room on the prefetch lane
    r = env.cores[0].fetch(addr);
    env.wait_done(r);
    env.cycles(10);
    pb_tb_log::info($sformatf("early pointer %0d cycles after the fetch was accepted, data beat 0 after %0d",
                              r.early_at - r.accepted_at, r.beat0_at - r.accepted_at));
    if (!r.early_seen || r.early_idx !== update.idx_ptr || r.rsp_idx.valid) begin
      pb_tb_log::error($sformatf("fetch with prefetch lane room: early %0d pointer %h, data pointer %h", r.early_seen, r.early_idx, r.rsp_idx));
    end
    if (r.early_seen && r.early_at > r.beat0_at) pb_tb_log::error("the early pointer came after the fetch data");

    // No room: the data carries the pointer
    env.cores[1].lane_stall_left[pb_pkg::LANE_PREFETCH] = 1000;
    for (int i = 0; i < 4; i++) fillers.push_back(env.cores[1].prefetch(line(21, 121 + i)));
    env.cycles(20);
    r = env.cores[1].fetch(addr);
    env.wait_done(r);
    env.cores[1].lane_stall_left[pb_pkg::LANE_PREFETCH] = 0;
    wait_all(fillers);
    env.cycles(10);
    if (r.early_seen || r.rsp_idx !== update.idx_ptr) begin
      pb_tb_log::error($sformatf("fetch without prefetch lane room: early %0d, data pointer %h", r.early_seen, r.rsp_idx));
    end

    // A next-line fetch carries no pointer
    r = env.cores[2].fetch(addr, 0);
    env.wait_done(r);
    env.cycles(10);
    if (r.early_seen || r.rsp_idx.valid) pb_tb_log::error("a next-line fetch returned the pointer");
  endtask
endclass
