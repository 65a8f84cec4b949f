// Streaming pair testbench

// The model mixes int counters with enum and field widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_pb_stream #(
    parameter string TEST = "",
    parameter int CORE_ID = 2
);
  import pb_pkg::*;
  import pb_stream_tb_pkg::*;

  localparam int LIMIT_CYCLES = 400_000;

  // Both start low without an edge at time zero, so the first clock edge is the first rising one
  bit   clk = 1'b0;
  logic rst_n = 1'b0;

  // Port side of the SVB
  logic lookup_valid;
  logic [FETCH_ID_W-1:0] lookup_id;
  pb_line_addr_t lookup_addr;
  logic lookup_next_line;
  logic hit;
  logic claim;
  logic deliver_ready;
  logic deliver_valid;
  logic beat_valid;
  pb_fetch_rsp_t beat;
  logic retry_valid;
  pb_fetch_req_t retry;
  logic retry_ready;
  logic kill_valid;
  pb_line_addr_t kill_addr;
  logic pf_valid;
  pb_lane_beat_t pf_beat;

  // Between the SVB and the stream engine
  logic alloc_valid;
  pb_line_addr_t alloc_addr;
  logic [STREAM_W-1:0] alloc_stream;
  logic [STREAM_GEN_W-1:0] alloc_gen;
  logic alloc_ready;
  logic [SVB_W-1:0] alloc_entry;
  pb_line_addr_t probe_addr;
  logic probe_hit;
  pb_svb_end_t end_report[SVB_END_KINDS];
  pb_core_events_t svb_events;
  pb_core_events_t engine_events;

  // Stream engine configuration, pointers and low channel
  logic stream_en;
  pb_log_share_t shares[NUM_CORES];
  logic [1:0] log_ways;
  pb_log_window_t windows[NUM_CORES];
  logic fetch_ptr_valid;
  pb_line_addr_t fetch_ptr_addr;
  pb_idx_ptr_t fetch_ptr;
  logic low_valid;
  pb_bank_req_t low_req;
  logic low_ready;

  always #5 clk = ~clk;

  pb_svb #(
      .CORE_ID(CORE_ID)
  ) u_svb (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_lookup_valid    (lookup_valid),
      .i_lookup_id       (lookup_id),
      .i_lookup_addr     (lookup_addr),
      .i_lookup_next_line(lookup_next_line),
      .o_hit             (hit),
      .o_claim           (claim),
      .i_deliver_ready   (deliver_ready),
      .o_deliver_valid   (deliver_valid),
      .o_beat_valid      (beat_valid),
      .o_beat            (beat),
      .o_retry_valid     (retry_valid),
      .o_retry           (retry),
      .i_retry_ready     (retry_ready),
      .i_kill_valid      (kill_valid),
      .i_kill_addr       (kill_addr),
      .i_pf_valid        (pf_valid),
      .i_pf_beat         (pf_beat),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_addr      (alloc_addr),
      .i_alloc_stream    (alloc_stream),
      .i_alloc_gen       (alloc_gen),
      .o_alloc_ready     (alloc_ready),
      .o_alloc_entry     (alloc_entry),
      .i_probe_addr      (probe_addr),
      .o_probe_hit       (probe_hit),
      .o_end             (end_report),
      .o_events          (svb_events)
  );

  pb_stream_engine #(
      .CORE_ID(CORE_ID)
  ) u_engine (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_stream_en      (stream_en),
      .i_shares         (shares),
      .i_log_ways       (log_ways),
      .i_windows        (windows),
      .i_fetch_ptr_valid(fetch_ptr_valid),
      .i_fetch_ptr_addr (fetch_ptr_addr),
      .i_fetch_ptr      (fetch_ptr),
      .i_lookup_valid   (lookup_valid),
      .i_lookup_addr    (lookup_addr),
      .i_inval_valid    (kill_valid),
      .i_inval_addr     (kill_addr),
      .i_pf_valid       (pf_valid),
      .i_pf_beat        (pf_beat),
      .o_low_valid      (low_valid),
      .o_low_req        (low_req),
      .i_low_ready      (low_ready),
      .o_alloc_valid    (alloc_valid),
      .o_alloc_addr     (alloc_addr),
      .o_alloc_stream   (alloc_stream),
      .o_alloc_gen      (alloc_gen),
      .i_alloc_ready    (alloc_ready),
      .i_alloc_entry    (alloc_entry),
      .o_probe_addr     (probe_addr),
      .i_probe_hit      (probe_hit),
      .i_end            (end_report),
      .o_events         (engine_events)
  );

  // Models
  pb_log_model log;
  pb_stream_ref ref_model;
  pb_stream_bank bank;
  pb_stream_port port;

  string test_name;
  longint cycle;
  bit rst_request;
  bit stream_en_request;
  int reset_cycles;
  int pointer_percent;
  int pointer_good_percent;
  int pointer_match_percent;
  int toggle_enable_percent;
  typedef struct {
    pb_line_addr_t addr;
    pb_idx_ptr_t pointer;
  } pb_pointer_t;
  pb_pointer_t pointers[$];
  pb_stream_cycle_t last;
  int hit_latency[$];
  longint hit_cycles[$];
  int bad_latency;
  int held_pointers;
  int lane_pointer_percent;
  bit use_lane;
  bit pointer_room;
  bit have_pointer;
  bit pointer_cycles[$];
  pb_pointer_t pair_pointers[$];

  // Pointers sent in the last three cycles
  function automatic int recent_pointers();
    int count;
    count = 0;
    foreach (pointer_cycles[i]) count += pointer_cycles[i];
    return count;
  endfunction

  // A pointer beat on the prefetch lane, from the bank's tag stage
  function automatic void lane_pointer(ref pb_stream_cycle_t c, input pb_pointer_t pointer);
    c.pf_valid = 1'b1;
    c.pf_beat = '0;
    c.pf_beat.kind = LB_POINTER;
    c.pf_beat.addr = pointer.addr;
    c.pf_beat.idx_ptr = pointer.pointer;
    c.pf_beat.last = 1'b1;
    pf_valid = 1'b1;
    pf_beat = c.pf_beat;
  endfunction

  // Random pointer into the logs, mostly to a readable entry
  function automatic void random_pointer(output pb_pointer_t pointer);
    int core;
    int offset;
    int line;
    int slot;
    core = $urandom_range(NUM_CORES - 1);
    if (log.shares[core].lines == 0 || $urandom_range(99) >= pointer_good_percent) begin
      line = $urandom_range(LOG_LINES_MAX - 1);
    end else begin
      offset = $urandom_range(int'(log.shares[core].lines) - 1);
      for (int tries = 0; tries < 8 && !log.readable(core, offset); tries++) begin
        offset = $urandom_range(int'(log.shares[core].lines) - 1);
      end
      line = int'(log.shares[core].base) + offset;
    end
    slot = ($urandom_range(49) == 0) ? $urandom_range(15, 12) : $urandom_range(LOG_ENTRIES_PER_LINE - 1);
    pointer.pointer.valid = 1'b1;
    pointer.pointer.line = pb_log_line_t'(line);
    pointer.pointer.slot = pb_log_slot_t'(slot);
    if (slot < LOG_ENTRIES_PER_LINE && $urandom_range(99) < pointer_match_percent) begin
      pointer.addr = pb_log_model::entry_addr(log.read_line(line), slot);
    end else begin
      pointer.addr = pb_line_addr_t'({$urandom(), $urandom()});
    end
  endfunction

  // Drive every input of the pair for one cycle, then check it
  always @(negedge clk) begin : drive
    pb_stream_cycle_t c;
    bit random_kill;
    pb_pointer_t pointer;
    cycle++;
    pb_stream_report::cycle = cycle;
    rst_n = !rst_request;

    // Configuration
    for (int i = 0; i < NUM_CORES; i++) begin
      shares[i]  = log.shares[i];
      windows[i] = log.windows[i];
    end
    log_ways = log.log_ways;
    if (toggle_enable_percent > 0 && $urandom_range(9999) < toggle_enable_percent) begin
      stream_en_request = !stream_en_request;
    end
    stream_en = stream_en_request;

    // Bank answers and readiness
    if (rst_n) begin
      bank.next_beat(c.pf_valid, c.pf_beat);
      low_ready = bank.low_ready();
    end else begin
      bank.clear();
      port.clear();
      c.pf_valid = 0;
      c.pf_beat  = '0;
      low_ready  = 1'b0;
    end
    pf_valid = c.pf_valid;
    pf_beat  = c.pf_beat;

    // Port: kill, lookup, delivery and resend readiness
    if (rst_n) begin
      int id;
      port.decide(c.pf_valid, c.pf_beat, c.lookup_valid, id, c.lookup_addr, c.lookup_next_line,
                  c.kill_valid, c.kill_addr, c.deliver_ready, c.retry_ready);
      c.lookup_id = id;
      random_kill = c.kill_valid && port.commands.size() == 0;
    end else begin
      c.lookup_valid = 0;
      c.lookup_id = 0;
      c.lookup_addr = '0;
      c.lookup_next_line = 0;
      c.kill_valid = 0;
      c.kill_addr = '0;
      c.deliver_ready = 0;
      c.retry_ready = 0;
      random_kill = 0;
    end
    lookup_valid = c.lookup_valid;
    lookup_id = FETCH_ID_W'(c.lookup_id);
    lookup_addr = c.lookup_addr;
    lookup_next_line = c.lookup_next_line;
    kill_valid = c.kill_valid;
    kill_addr = c.kill_addr;
    deliver_ready = c.deliver_ready;
    retry_ready = c.retry_ready;

    // Index pointers of demand fetches, on the prefetch lane or with the fetch data. A data
    // pointer comes with beat 0 of a line, so never in two consecutive cycles, and the bench sends
    // at most three pointers in four cycles, so that one stream is always out of its lookup.
    fetch_ptr_valid = 1'b0;
    fetch_ptr_addr = '0;
    fetch_ptr = '0;
    use_lane = rst_n && !c.pf_valid && lane_pointer_percent > 0 &&
        $urandom_range(99) < lane_pointer_percent;
    pointer_room = rst_n && recent_pointers() < 3 && (use_lane || !last.fetch_ptr_valid);
    have_pointer = 0;
    if (!pointer_room) begin
    end else if (pair_pointers.size() >= 2 && !c.pf_valid && !last.fetch_ptr_valid &&
                 recent_pointers() < 2) begin
      // Two pointers of one cycle, one from each source
      pointer = pair_pointers.pop_front();
      lane_pointer(c, pointer);
      pointer = pair_pointers.pop_front();
      fetch_ptr_valid = 1'b1;
      fetch_ptr_addr = pointer.addr;
      fetch_ptr = pointer.pointer;
    end else if (pointers.size() > 0) begin
      if (!ref_model.pointer_unsettled(pointers[0].pointer)) begin
        pointer = pointers.pop_front();
        have_pointer = 1;
      end
    end else if (pointer_percent > 0 && $urandom_range(999) < pointer_percent) begin
      random_pointer(pointer);
      if (!ref_model.pointer_unsettled(pointer.pointer)) have_pointer = 1;
      else held_pointers++;
    end
    if (have_pointer && use_lane) begin
      lane_pointer(c, pointer);
    end else if (have_pointer) begin
      fetch_ptr_valid = 1'b1;
      fetch_ptr_addr = pointer.addr;
      fetch_ptr = pointer.pointer;
    end
    pointer_cycles.push_back(fetch_ptr_valid || (c.pf_valid && c.pf_beat.kind == LB_POINTER));
    if (pointer_cycles.size() > 3) void'(pointer_cycles.pop_front());

    // Let the combinational answers settle, and keep a random kill off the line being allocated
    #1;
    if (random_kill && alloc_valid && alloc_addr == kill_addr) begin
      kill_valid = 1'b0;
      c.kill_valid = 0;
      #1;
    end
    sample(c);
    if (rst_n) check_known(c);
    ref_model.step(c);
    if (rst_n) begin
      port.observe(c);
      if (c.low_valid && c.low_ready) bank.accept(c.low_req);
      if (c.lookup_valid && c.hit) hit_cycles.push_back(cycle);
      if (c.beat_valid && !c.beat.beat && hit_cycles.size() > 0 && !deliver_pending()) begin
        hit_latency.push_back(int'(cycle - hit_cycles.pop_front()));
      end
    end else begin
      hit_cycles.delete();
      if (last.rst_n == 0) check_quiet(c);
    end
    last = c;
  end

  function automatic bit deliver_pending();
    return ref_model.reserved.size() > 0 && !ref_model.reserved[0].is_hit;
  endfunction

  function automatic void sample(ref pb_stream_cycle_t c);
    c.rst_n = rst_n;
    c.stream_en = stream_en;
    c.kill_valid = kill_valid;
    c.kill_addr = kill_addr;
    c.hit = hit;
    c.claim = claim;
    c.deliver_valid = deliver_valid;
    c.beat_valid = beat_valid;
    c.beat = beat;
    c.retry_valid = retry_valid;
    c.retry = retry;
    c.alloc_valid = alloc_valid;
    c.alloc_addr = alloc_addr;
    c.alloc_stream = int'(alloc_stream);
    c.alloc_gen = int'(alloc_gen);
    c.alloc_ready = alloc_ready;
    c.alloc_entry = int'(alloc_entry);
    c.probe_addr = probe_addr;
    c.probe_hit = probe_hit;
    for (int k = 0; k < SVB_END_KINDS; k++) c.end_report[k] = end_report[k];
    c.svb_events = svb_events;
    c.engine_events = engine_events;
    c.fetch_ptr_valid = fetch_ptr_valid;
    c.fetch_ptr_addr = fetch_ptr_addr;
    c.fetch_ptr = fetch_ptr;
    c.low_valid = low_valid;
    c.low_req = low_req;
    c.low_ready = low_ready;
    if (inject_kind != 0 && !injected && cycle > 200) inject(c);
  endfunction

  // Checker self-test: corrupt one observation, so that the model must fail the run
  int inject_kind;
  bit injected;

  function automatic void inject(ref pb_stream_cycle_t c);
    case (inject_kind)
      1: if (c.beat_valid) begin
        c.beat.data[0] = !c.beat.data[0];
        injected = 1;
      end
      2: if (c.end_report[END_CONSUMED].valid) begin
        c.end_report[END_CONSUMED].valid = 1'b0;
        injected = 1;
      end
      3: if (c.probe_hit && !c.alloc_valid) begin
        c.probe_hit = !c.probe_hit;
        injected = 1;
      end
      4: if (c.lookup_valid && c.hit) begin
        c.hit = 1'b0;
        injected = 1;
      end
      5: if (c.engine_events.prefetch_issued) begin
        c.engine_events.prefetch_issued = 1'b0;
        injected = 1;
      end
      6: if (c.alloc_valid && c.alloc_ready) begin
        c.alloc_addr[0] = !c.alloc_addr[0];
        injected = 1;
      end
      default: ;
    endcase
    if (injected) $display("[%0d] checker self-test: observation %0d corrupted", cycle, inject_kind);
  endfunction

  // Control outputs are never unknown out of reset
  function automatic void check_known(pb_stream_cycle_t c);
    bit ends_unknown;
    ends_unknown = 0;
    for (int k = 0; k < SVB_END_KINDS; k++) if ($isunknown(end_report[k].valid)) ends_unknown = 1;
    if ($isunknown({hit, claim, deliver_valid, beat_valid, retry_valid, alloc_valid, alloc_ready,
                    probe_hit, low_valid, svb_events, engine_events}) || ends_unknown) begin
      pb_stream_report::error("unknown value on a valid, ready or event output");
    end
  endfunction

  // Outputs stay low while reset is held
  function automatic void check_quiet(pb_stream_cycle_t c);
    bit any_end;
    any_end = 0;
    for (int k = 0; k < SVB_END_KINDS; k++) if (c.end_report[k].valid !== 1'b0) any_end = 1;
    if (c.hit !== 1'b0 || c.claim !== 1'b0 || c.deliver_valid !== 1'b0 || c.beat_valid !== 1'b0 ||
        c.retry_valid !== 1'b0 || c.alloc_valid !== 1'b0 || c.low_valid !== 1'b0 || any_end ||
        c.svb_events !== '0 || c.engine_events !== '0) begin
      pb_stream_report::error($sformatf(
          "an output is active while reset is held: hit %b claim %b deliver %b beat %b retry %b alloc %b low %b ends %b events %h %h",
          c.hit, c.claim, c.deliver_valid, c.beat_valid, c.retry_valid, c.alloc_valid, c.low_valid,
          any_end, c.svb_events, c.engine_events));
    end
  endfunction

  // Bench assertions on the pair's handshakes
`ifndef SYNTHESIS
  logic rst_n_q;
  always @(posedge clk) rst_n_q <= rst_n;

  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) !(hit && claim))
  else $error("tb_pb_stream: o_hit and o_claim together");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) (hit || claim) |-> lookup_valid)
  else $error("tb_pb_stream: lookup answer without a lookup");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
                   beat_valid && !beat.beat |=> beat_valid && beat.beat)
  else $error("tb_pb_stream: SVB beat 0 not followed by beat 1");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
                   low_valid && !low_ready |=> low_valid && $stable(low_req))
  else $error("tb_pb_stream: low request not held until ready");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
                   retry_valid && !retry_ready |=> retry_valid && $stable(retry))
  else $error("tb_pb_stream: resend not held until ready");
`endif

  // Test helpers

  task automatic step(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_reset(int length);
    rst_request = 1'b1;
    step(length);
    @(negedge clk);
    rst_request = 1'b0;
  endtask

  function automatic pb_line_addr_t log_addr(int core, int offset, int slot);
    return pb_line_addr_t'(40'h10_0000_0000) + pb_line_addr_t'((core + 1) << 24) +
        pb_line_addr_t'(offset * 16 + slot);
  endfunction

  // Share of a core: lines of unique addresses, laps as the window gives them
  function automatic void fill_share(int core, int base, int lines, bit wrapped, bit lap,
                                     int pack_ptr, int ack_ptr);
    pb_line_addr_t addrs[LOG_ENTRIES_PER_LINE];
    bit hits[LOG_ENTRIES_PER_LINE];
    log.shares[core].base = LOG_LINE_NUM_W'(base);
    log.shares[core].lines = LOG_COUNT_W'(lines);
    log.windows[core].active = 1'b1;
    log.windows[core].wrapped = wrapped;
    log.windows[core].lap = lap;
    log.windows[core].pack_ptr = LOG_COUNT_W'(pack_ptr);
    log.windows[core].ack_ptr = LOG_COUNT_W'(ack_ptr);
    for (int offset = 0; offset < lines; offset++) begin
      for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) begin
        addrs[k] = log_addr(core, offset, k);
        hits[k]  = 1;
      end
      log.image[base+offset] = pb_log_model::make_line(addrs, hits, core,
                                                       offset < pack_ptr ? lap : !lap);
    end
    log.changed_cycle = cycle;
  endfunction

  function automatic void standard_logs();
    log.clear();
    log.log_ways = 2'd2;
    for (int core = 0; core < NUM_CORES; core++) fill_share(core, core * 64, 64, 0, 0, 20, 20);
  endfunction

  function automatic void set_entry(int line, int slot, pb_line_addr_t addr, bit hit_bit);
    pb_log_data_t data;
    data = log.read_line(line);
    data[LOG_ENTRY_W*slot+1+:LINE_ADDR_W] = addr;
    data[LOG_ENTRY_W*slot] = hit_bit;
    log.image[line] = data;
  endfunction

  task automatic start_stream(int line, int slot);
    pb_pointer_t pointer;
    pointer.pointer.valid = 1'b1;
    pointer.pointer.line = pb_log_line_t'(line);
    pointer.pointer.slot = pb_log_slot_t'(slot);
    pointer.addr = pb_log_model::entry_addr(log.read_line(line), slot);
    pointers.push_back(pointer);
    step(2);
  endtask

  task automatic start_stream_at(int line, int slot, pb_line_addr_t addr);
    pb_pointer_t pointer;
    pointer.pointer.valid = 1'b1;
    pointer.pointer.line = pb_log_line_t'(line);
    pointer.pointer.slot = pb_log_slot_t'(slot);
    pointer.addr = addr;
    pointers.push_back(pointer);
    step(2);
  endtask

  task automatic lookup(pb_line_addr_t addr, bit next_line = 0);
    pb_port_command_t command;
    command = '{lookup: 1, addr: addr, next_line: next_line, kill: 0, kill_addr: '0, idle: 0};
    port.commands.push_back(command);
    wait_commands();
  endtask

  task automatic kill(pb_line_addr_t addr);
    pb_port_command_t command;
    command = '{lookup: 0, addr: '0, next_line: 0, kill: 1, kill_addr: addr, idle: 0};
    port.commands.push_back(command);
    wait_commands();
  endtask

  task automatic lookup_and_kill(pb_line_addr_t addr, pb_line_addr_t kill_line);
    pb_port_command_t command;
    command = '{lookup: 1, addr: addr, next_line: 0, kill: 1, kill_addr: kill_line, idle: 0};
    port.commands.push_back(command);
    wait_commands();
  endtask

  task automatic wait_commands();
    int guard;
    guard = 0;
    while (port.commands.size() > 0 && guard < 1000) begin
      step(1);
      guard++;
    end
    if (guard >= 1000) pb_stream_report::error("bench: a port command was never sent");
    step(1);
  endtask

  function automatic int entry_of(pb_line_addr_t addr);
    return ref_model.find_entry(addr, 1);
  endfunction

  function automatic bit in_state(pb_line_addr_t addr, pb_entry_state_e state);
    int e;
    e = entry_of(addr);
    return e >= 0 && ref_model.entries[e].state == state;
  endfunction

  // Wait for a line to reach a state in the model
  task automatic wait_state(pb_line_addr_t addr, pb_entry_state_e state, int limit = 2000);
    int waited;
    waited = 0;
    while (!in_state(addr, state) && waited < limit) begin
      step(1);
      waited++;
    end
    if (!in_state(addr, state)) begin
      pb_stream_report::error($sformatf("line %h never became %s", addr, state.name()));
    end
  endtask

  task automatic wait_idle(int limit = 4000);
    int quiet;
    int waited;
    quiet = 0;
    waited = 0;
    while (quiet < 40 && waited < limit) begin
      step(1);
      waited++;
      if (bank.idle() && !low_valid && ref_model.reserved.size() == 0 &&
          ref_model.retries.size() == 0 && ref_model.expected_prefetches.size() == 0 &&
          port.commands.size() == 0 && !deliver_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 40) pb_stream_report::error("bench did not drain");
  endtask

  // Stop random stimulus, drain, then check what is left
  task automatic finish();
    port.lookup_percent = 0;
    port.kill_percent = 0;
    port.deliver_percent = 100;
    port.retry_percent = 100;
    pointer_percent = 0;
    toggle_enable_percent = 0;
    bank.ready_percent = 100;
    bank.gap_percent = 0;
    bank.hold_all = 0;
    bank.hold_line.delete();
    bank.hold_log.delete();
    wait_idle();
    ref_model.final_check(stream_en);
    ref_model.compare_events();
    ref_model.summary();
    $display("[%0d] port: %0d lookups, %0d kills; bank: %0d prefetches, %0d log reads", cycle,
             port.lookups, port.kills, bank.prefetches, bank.log_reads);
    $display("[%0d] bench: %0d random pointers held back while the replaced stream was open", cycle,
             held_pointers);
    if (pb_stream_report::errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, the first is shown above", test_name, pb_stream_report::errors);
      $fatal(1, "%s failed", test_name);
    end
  endtask

  function automatic void quiet_port();
    port.lookup_percent = 0;
    port.kill_percent = 0;
    port.deliver_percent = 100;
    port.retry_percent = 100;
  endfunction

  // Consume prefetched lines as a fetch unit running through them would
  function automatic void consume(int percent);
    port.lookup_percent = percent;
    port.valid_pick_percent = 80;
    port.pending_pick_percent = 15;
    port.stream_pick_percent = 0;
    port.other_lines.delete();
  endfunction

  function automatic int count_ahead(int stream);
    if (ref_model.occ_by_stream[stream] == null) return 0;
    return ref_model.occ_by_stream[stream].ahead;
  endfunction

  function automatic int stream_of_line(int line);
    foreach (ref_model.occ_by_stream[s]) begin
      if (ref_model.occ_by_stream[s] != null && ref_model.occ_by_stream[s].first_line == line &&
          ref_model.occ_by_stream[s].phase != OCC_DEAD) begin
        return s;
      end
    end
    return -1;
  endfunction

  // Cycles from the pointer of the stream of a log line to its first log read
  function automatic longint first_read_delay(int line);
    foreach (ref_model.all_occs[i]) begin
      if (ref_model.all_occs[i].first_line == line && ref_model.all_occs[i].first_read_cycle >= 0) begin
        return ref_model.all_occs[i].first_read_cycle - ref_model.all_occs[i].alloc_cycle;
      end
    end
    return -1;
  endfunction

  task automatic wait_issued(int line, int count, int limit = 3000);
    int waited;
    int s;
    waited = 0;
    s = stream_of_line(line);
    while ((s < 0 || ref_model.occ_by_stream[s].issued < count) && waited < limit) begin
      step(1);
      waited++;
      s = stream_of_line(line);
    end
    if (s < 0 || ref_model.occ_by_stream[s].issued < count) begin
      pb_stream_report::error($sformatf("stream from log line %0d issued fewer than %0d blocks", line,
                                        count));
    end
  endtask

  function automatic int issued_of(int line);
    int s;
    s = stream_of_line(line);
    return s < 0 ? 0 : ref_model.occ_by_stream[s].issued;
  endfunction

  // Directed tests

  task automatic tc_svb_hit_latency();
    pb_line_addr_t line;
    $display("[%0d] stream into the SVB, then isolated and back-to-back hits", cycle);
    standard_logs();
    bank.latency_min = 3;
    bank.latency_max = 5;
    start_stream(0, 0);
    for (int round = 0; round < 24; round++) begin
      line = log_addr(0, (round + 1) / 12, (round + 1) % 12);
      wait_state(line, ENTRY_VALID);
      hit_latency.delete();
      lookup(line);
      step(6);
      if (hit_latency.size() != 1 || hit_latency[0] != 2) begin
        pb_stream_report::error($sformatf(
            "hit on %h: beat 0 %0s cycles after the lookup, expected 2 (on the pins 4 after the request)",
            line, hit_latency.size() == 1 ? $sformatf("%0d", hit_latency[0]) : "not"));
      end
    end

    // Hits every second cycle keep the same latency
    $display("[%0d] hits every second cycle", cycle);
    for (int round = 0; round < 8; round++) begin
      pb_line_addr_t lines[$];
      step(40);
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        if (ref_model.entries[e].state == ENTRY_VALID) lines.push_back(ref_model.entries[e].addr);
      end
      hit_latency.delete();
      foreach (lines[i]) begin
        port.commands.push_back('{lookup: 1, addr: lines[i], next_line: 0, kill: 0, kill_addr: '0,
                                  idle: 0});
        port.commands.push_back('{lookup: 0, addr: '0, next_line: 0, kill: 0, kill_addr: '0,
                                  idle: 1});
      end
      wait_commands();
      step(6);
      foreach (hit_latency[i]) begin
        if (hit_latency[i] != 2) begin
          pb_stream_report::error($sformatf("back-to-back hit %0d: beat 0 %0d cycles after the lookup",
                                            i, hit_latency[i]));
        end
      end
    end
    finish();
  endtask

  task automatic tc_svb_claim();
    pb_line_addr_t lines[4];
    $display("[%0d] fetches claim pending entries, data follows", cycle);
    standard_logs();
    bank.hold_all = 1;
    start_stream(64, 2);
    for (int i = 0; i < 4; i++) lines[i] = log_addr(1, 0, 3 + i);
    wait_state(lines[3], ENTRY_PENDING);
    lookup(lines[0]);
    lookup(lines[1], 1);
    if (!in_state(lines[0], ENTRY_CLAIMED) || !in_state(lines[1], ENTRY_CLAIMED)) begin
      pb_stream_report::error("pending entries were not claimed");
    end

    // A claimed line is not claimed twice
    lookup(lines[0]);
    bank.hold_all = 0;
    wait_state(lines[3], ENTRY_VALID);
    step(10);

    // Data waits while every cycle has a lookup
    $display("[%0d] claimed data held back by lookups in every cycle", cycle);
    bank.hold_all = 1;
    step(60);
    begin
      pb_line_addr_t pending[$];
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        if (ref_model.entries[e].state == ENTRY_PENDING) pending.push_back(ref_model.entries[e].addr);
      end
      foreach (pending[i]) lookup(pending[i]);
      port.other_lines.delete();
      port.other_lines.push_back(40'h0f_0000_0001);
      port.valid_pick_percent = 0;
      port.pending_pick_percent = 0;
      port.stream_pick_percent = 0;
      port.lookup_percent = 100;
      bank.hold_all = 0;
      step(80);
      if (ref_model.n_delivered > 2) begin
        pb_stream_report::error("claimed data delivered in a cycle with a lookup");
      end
      port.lookup_percent = 0;
      step(40);
    end
    finish();
  endtask

  task automatic tc_svb_kill_states();
    pb_line_addr_t valid_line;
    pb_line_addr_t held;
    pb_line_addr_t dropped;
    pb_line_addr_t claimed;
    $display("[%0d] kill of a valid entry", cycle);
    standard_logs();
    start_stream(128, 0);
    valid_line = log_addr(2, 0, 1);
    wait_state(valid_line, ENTRY_VALID);
    kill(valid_line);
    lookup(valid_line);

    // Pending, then its late data
    $display("[%0d] kill of a pending entry, late data and late drop", cycle);
    held = log_addr(2, 0, 5);
    dropped = log_addr(2, 0, 6);
    claimed = log_addr(2, 0, 7);
    bank.hold_line[held] = 1;
    bank.hold_line[dropped] = 1;
    bank.drop_line[dropped] = 1;
    bank.hold_line[claimed] = 1;
    lookup(log_addr(2, 0, 2));
    lookup(log_addr(2, 0, 3));
    lookup(log_addr(2, 0, 4));
    wait_state(held, ENTRY_PENDING);
    wait_state(dropped, ENTRY_PENDING);
    wait_state(claimed, ENTRY_PENDING);
    kill(held);
    kill(dropped);
    lookup(held);

    // Claimed, killed: the fetch is resent
    $display("[%0d] kill of a claimed entry", cycle);
    lookup(claimed, 1);
    kill(claimed);
    bank.hold_line.delete();
    step(40);

    // Claimed with its data waiting for the queue
    $display("[%0d] kill of a claimed entry that holds its data", cycle);
    begin
      pb_line_addr_t next;
      int waited;
      next = log_addr(2, 0, 8);
      lookup(log_addr(2, 0, 1));
      waited = 0;
      while (!in_state(next, ENTRY_PENDING) && !in_state(next, ENTRY_VALID) && waited < 500) begin
        lookup(ref_model.entries[0].addr);
        step(5);
        waited += 6;
      end
      bank.hold_line[next] = 1;
      step(2);
      if (in_state(next, ENTRY_PENDING)) begin
        port.deliver_percent = 0;
        lookup(next);
        bank.hold_line.delete();
        wait_state(next, ENTRY_CLAIMED);
        step(20);
        kill(next);
        port.deliver_percent = 100;
      end else begin
        pb_stream_report::info("entry already valid, claimed-with-data kill case skipped");
      end
    end
    step(40);
    finish();
  endtask

  task automatic tc_svb_kill_vs_lookup();
    pb_line_addr_t pending_line;
    pb_line_addr_t claimed_line;
    $display("[%0d] InvalidateI and lookup of one line in one cycle", cycle);
    standard_logs();
    pending_line = log_addr(3, 0, 5);
    claimed_line = log_addr(3, 0, 8);
    bank.hold_line[pending_line] = 1;
    bank.hold_line[claimed_line] = 1;
    start_stream(192, 0);
    for (int i = 1; i <= 4; i++) wait_state(log_addr(3, 0, i), ENTRY_VALID);

    // Valid entry: the lookup misses
    lookup_and_kill(log_addr(3, 0, 1), log_addr(3, 0, 1));

    // Pending entry: no claim
    wait_state(pending_line, ENTRY_PENDING);
    lookup_and_kill(pending_line, pending_line);

    // Kill of one line beside a hit on another
    lookup_and_kill(log_addr(3, 0, 3), log_addr(3, 0, 4));
    bank.hold_line.delete(pending_line);

    // Claimed entry killed in the cycle of a second lookup of it
    lookup(log_addr(3, 0, 2));
    wait_state(claimed_line, ENTRY_PENDING);
    lookup(claimed_line);
    lookup_and_kill(claimed_line, claimed_line);
    bank.hold_line.delete();
    step(30);
    finish();
  endtask

  task automatic tc_svb_claim_drop();
    pb_line_addr_t line;
    $display("[%0d] claimed entry dropped, fetch resent once under backpressure", cycle);
    standard_logs();
    port.retry_percent = 20;
    start_stream(10, 4);
    for (int i = 5; i <= 8; i++) begin
      line = log_addr(0, 10, i);
      bank.hold_line[line] = 1;
      bank.drop_line[line] = (i % 2) == 1;
    end
    wait_state(log_addr(0, 10, 8), ENTRY_PENDING);
    for (int i = 5; i <= 8; i++) lookup(log_addr(0, 10, i), i == 7);
    bank.hold_line.delete();
    step(100);
    finish();
  endtask

  task automatic tc_svb_poison();
    pb_line_addr_t line;
    $display("[%0d] poisoned granules through hits and claims", cycle);
    standard_logs();
    for (int i = 1; i < 12; i++) begin
      bank.poison_line[log_addr(0, 3, i)] = pb_line_poison_t'(8'h01 << (i % 8)) | (i == 5 ? 8'hff : 8'h0);
      if (i % 3 == 0) bank.hold_line[log_addr(0, 3, i)] = 1;
    end
    start_stream(3, 0);
    for (int i = 1; i < 12; i++) begin
      line = log_addr(0, 3, i);
      if (i % 3 == 0) begin
        wait_state(line, ENTRY_PENDING);
        lookup(line);
        bank.hold_line.delete(line);
        step(20);
      end else begin
        wait_state(line, ENTRY_VALID);
        lookup(line);
        step(4);
      end
    end
    finish();
  endtask

  task automatic tc_svb_lru();
    int line;
    $display("[%0d] SVB filled by replaced streams, victims in LRU order", cycle);
    standard_logs();
    bank.latency_min = 2;
    bank.latency_max = 20;

    // Oldest blocks held pending, two of them claimed
    for (int i = 1; i <= 4; i++) bank.hold_line[log_addr(0, 0, i)] = 1;
    start_stream(0, 0);
    wait_state(log_addr(0, 0, 4), ENTRY_PENDING);
    lookup(log_addr(0, 0, 1));
    lookup(log_addr(0, 0, 3));

    // Seven more streams, four valid blocks each
    for (int k = 1; k <= 7; k++) begin
      line = (k % 4) * 64 + k;
      start_stream(line, 0);
      wait_issued(line, 4);
      for (int i = 1; i <= 4; i++) wait_state(log_addr(k % 4, k, i), ENTRY_VALID);
    end
    if (ref_model.count_state(ENTRY_INVALID) != 0) begin
      pb_stream_report::error($sformatf("%0d entries still invalid after 32 allocations",
                                        ref_model.count_state(ENTRY_INVALID)));
    end

    // Further streams replace valid blocks only
    $display("[%0d] replacements with pending and claimed entries present", cycle);
    for (int k = 8; k <= 11; k++) begin
      line = (k % 4) * 64 + k;
      start_stream(line, 0);
      wait_issued(line, 4);
      step(30);
    end

    // Every entry pending: the stream waits with o_alloc_valid held
    $display("[%0d] every entry pending, allocation waits", cycle);
    bank.hold_all = 1;
    for (int k = 12; k <= 15; k++) begin
      line = (k % 4) * 64 + k;
      start_stream(line, 0);
      step(60);
    end
    step(100);
    bank.hold_all = 0;
    bank.hold_line.delete();
    step(200);
    finish();
  endtask

  task automatic tc_svb_fill_and_hit();
    int hits_before;
    $display("[%0d] four streams, hits at the pin rate while fills arrive", cycle);
    standard_logs();
    for (int core = 0; core < NUM_CORES; core++) fill_share(core, core * 64, 64, 0, 0, 60, 60);
    bank.latency_min = 1;
    bank.latency_max = 4;
    for (int core = 0; core < NUM_CORES; core++) start_stream(core * 64, 0);
    step(40);
    hits_before = ref_model.n_hit;
    port.lookup_percent = 100;
    port.valid_pick_percent = 100;
    port.pending_pick_percent = 0;
    port.stream_pick_percent = 0;
    step(3000);
    $display("[%0d] %0d hits in 3000 cycles", cycle, ref_model.n_hit - hits_before);
    if (ref_model.n_hit - hits_before < 600) begin
      pb_stream_report::error($sformatf("only %0d hits in 3000 cycles of lookups",
                                        ref_model.n_hit - hits_before));
    end
    finish();
  endtask

  task automatic tc_stream_follow();
    int expected;
    $display("[%0d] stream follows core 1's log, four blocks ahead", cycle);
    standard_logs();
    bank.latency_min = 4;
    bank.latency_max = 16;
    start_stream(64 + 6, 3);
    consume(30);
    step(6000);
    quiet_port();
    expected = (LOG_ENTRIES_PER_LINE - 4) + (20 - 7) * LOG_ENTRIES_PER_LINE;
    wait_idle();
    if (ref_model.n_prefetch > expected || ref_model.n_prefetch < expected - BLOCKS_AHEAD ||
        ref_model.n_end_range != 1) begin
      pb_stream_report::error($sformatf("%0d prefetches and %0d range ends, expected %0d to %0d and 1",
                                        ref_model.n_prefetch, ref_model.n_end_range,
                                        expected - BLOCKS_AHEAD, expected));
    end
    finish();
  endtask

  task automatic tc_stream_range_drain();
    int expected;
    $display("[%0d] stream issues the entries it holds, then ends on the line being packed", cycle);
    standard_logs();
    bank.latency_min = 4;
    bank.latency_max = 16;
    start_stream(64 + 17, 2);
    consume(30);
    step(3000);
    quiet_port();
    wait_idle();

    // Check every entry up to the packed line was prefetched, with one range end
    expected = (LOG_ENTRIES_PER_LINE - 3) + 2 * LOG_ENTRIES_PER_LINE;
    $display("[%0d] %0d prefetches, %0d expected; %0d range ends", cycle, ref_model.n_prefetch, expected,
             ref_model.n_end_range);
    if (ref_model.n_prefetch != expected || ref_model.n_end_range != 1) begin
      pb_stream_report::error($sformatf("%0d prefetches and %0d range ends, expected %0d and 1",
                                        ref_model.n_prefetch, ref_model.n_end_range, expected));
    end
    finish();
  endtask

  task automatic tc_stream_pause();
    int issued;
    pb_line_addr_t paused_line;
    $display("[%0d] clear hit bit pauses the stream until its block is consumed", cycle);
    standard_logs();
    paused_line = log_addr(1, 2, 2);
    set_entry(64 + 2, 2, paused_line, 0);
    set_entry(64 + 3, 5, log_addr(1, 3, 5), 0);
    start_stream(64 + 2, 0);
    wait_state(paused_line, ENTRY_VALID);
    step(200);
    issued = issued_of(66);
    if (issued != 2) pb_stream_report::error($sformatf("%0d blocks issued before the pause, expected 2", issued));

    // Consuming the other block does not resume
    lookup(log_addr(1, 2, 1));
    step(100);
    if (issued_of(66) != 2) pb_stream_report::error("stream resumed before its paused block was consumed");
    lookup(paused_line);
    step(100);
    if (issued_of(66) <= 2) pb_stream_report::error("stream did not resume after the consumption");

    // A paused block killed instead: the stream stays paused
    $display("[%0d] paused block invalidated, stream stays paused", cycle);
    consume(40);
    while (!in_state(log_addr(1, 3, 5), ENTRY_VALID) && cycle < 30000) step(1);
    quiet_port();
    step(10);
    kill(log_addr(1, 3, 5));
    issued = issued_of(66);
    consume(40);
    step(400);
    if (issued_of(66) != issued) pb_stream_report::error("stream went on after its paused block was invalidated");
    finish();
  endtask

  task automatic tc_stream_check_fail();
    pb_log_data_t data;
    $display("[%0d] warm-up streams", cycle);
    standard_logs();
    for (int core = 0; core < NUM_CORES; core++) start_stream(core * 64 + 30, 0);
    step(100);

    // Pointer entry differs from the miss
    $display("[%0d] entry mismatch", cycle);
    start_stream_at(5, 4, log_addr(0, 5, 5));
    step(100);

    // First line damaged
    $display("[%0d] log_bad on the first line", cycle);
    log.bad[64 + 8] = 1;
    start_stream(64 + 8, 2);
    step(100);

    // A later line from another core, then one from another lap
    $display("[%0d] wrong core and wrong lap on a later line", cycle);
    data = log.read_line(128 + 11);
    data[LOG_CORE_LSB+:CORE_W] = CORE_W'(1);
    log.image[128+11] = data;
    data = log.read_line(192 + 13);
    data[LOG_LAP_BIT] = !data[LOG_LAP_BIT];
    log.image[192+13] = data;
    start_stream(128 + 10, 9);
    start_stream(192 + 12, 10);
    consume(40);
    step(1500);
    quiet_port();

    // log_bad on a later line
    $display("[%0d] log_bad on a later line", cycle);
    log.bad[4] = 1;
    start_stream(3, 10);
    consume(40);
    step(800);
    quiet_port();

    // Unreadable and unshared pointers
    $display("[%0d] unreadable line, line in no share, line past the window", cycle);
    start_stream(20, 0);
    start_stream(300, 0);
    start_stream(64 + 40, 0);
    log.shares[3].lines = LOG_COUNT_W'(8000);
    log.changed_cycle = cycle;
    step(4);
    start_stream(192 + 1, 0);
    step(200);
    finish();
  endtask

  task automatic tc_stream_wrap();
    int expected;
    $display("[%0d] share wraps with the lap bit toggled", cycle);
    standard_logs();
    fill_share(3, 200, 8, 1, 1, 3, 3);
    start_stream(200 + 5, 4);
    consume(40);
    step(3000);
    quiet_port();
    wait_idle();
    expected = (LOG_ENTRIES_PER_LINE - 5) + 5 * LOG_ENTRIES_PER_LINE;
    if (ref_model.n_prefetch > expected || ref_model.n_prefetch < expected - BLOCKS_AHEAD ||
        ref_model.n_end_range != 1) begin
      pb_stream_report::error($sformatf("%0d prefetches and %0d range ends, expected %0d to %0d and 1",
                                        ref_model.n_prefetch, ref_model.n_end_range,
                                        expected - BLOCKS_AHEAD, expected));
    end

    // Offset 0 still holds the previous lap: the stream ends at the wrap
    $display("[%0d] stale lap after the wrap", cycle);
    begin
      pb_log_data_t data;
      data = log.read_line(200);
      data[LOG_LAP_BIT] = 1'b0;
      log.image[200] = data;
    end
    start_stream(200 + 6, 0);
    consume(40);
    step(2000);
    quiet_port();
    finish();
  endtask

  task automatic tc_stream_generation();
    int ahead;
    $display("[%0d] stream replaced while its first log read is in flight", cycle);
    standard_logs();
    bank.latency_min = 40;
    bank.latency_max = 60;
    start_stream(11, 11);
    start_stream(64 + 1, 0);
    start_stream(128 + 1, 0);
    start_stream(192 + 1, 0);
    start_stream(5, 0);
    step(300);

    // Blocks of the old generation end after the replacement
    $display("[%0d] stream replaced with four blocks in flight, all of them dropped", cycle);
    for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) bank.drop_line[log_addr(1, 1, k)] = 1;
    for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) bank.drop_line[log_addr(1, 2, k)] = 1;
    for (int core = 0; core < NUM_CORES; core++) start_stream(core * 64 + 10, 0);
    step(300);
    bank.latency_min = 30;
    bank.latency_max = 40;
    start_stream(64 + 1, 4);
    wait_issued(65, 4);
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core != 1) start_stream(core * 64 + 14, 0);
    end
    start_stream(64 + 15, 0);
    step(400);

    // The new stream still has exactly four blocks ahead
    ahead = count_ahead(stream_of_line(64 + 15));
    if (ahead != BLOCKS_AHEAD) begin
      pb_stream_report::error($sformatf("replacing stream has %0d blocks ahead, expected %0d", ahead,
                                        BLOCKS_AHEAD));
    end
    finish();
  endtask

  // Pointers at the fetch lane's rate: one every second cycle
  task automatic tc_stream_pointer_burst();
    $display("[%0d] pointers every second cycle, each stream replaced again at once", cycle);
    standard_logs();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 10; i++) begin
        pb_pointer_t pointer;
        int line;
        line = (i % NUM_CORES) * 64 + (round * 3 + i) % 18;
        pointer.pointer.valid = 1'b1;
        pointer.pointer.line = pb_log_line_t'(line);
        pointer.pointer.slot = pb_log_slot_t'(i % 12);
        pointer.addr = pb_log_model::entry_addr(log.read_line(line), i % 12);
        pointers.push_back(pointer);
      end
      step(300);
    end
    consume(30);
    step(500);
    finish();
  endtask

  task automatic tc_stream_gen_alias();
    int line;
    $display("[%0d] block left pending while its stream is replaced four times", cycle);
    standard_logs();
    bank.latency_min = 2;
    bank.latency_max = 4;
    bank.hold_line[log_addr(0, 0, 4)] = 1;
    bank.drop_line[log_addr(0, 0, 4)] = 1;
    for (int round = 0; round <= 4; round++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        line = core * 64 + round;
        if (round == 4 && core != 0) break;
        start_stream(line, 0);
        wait_issued(line, 4);
      end
    end

    // The old block's ending carries the generation the stream has again
    $display("[%0d] old block dropped", cycle);
    bank.hold_line.delete();
    step(200);
    finish();
  endtask

  task automatic tc_stream_read_alias();
    int first_line;
    int last_line;
    $display("[%0d] log read left outstanding while its stream is replaced four times", cycle);
    standard_logs();
    bank.latency_min = 2;
    bank.latency_max = 4;

    // Stream 0 takes every fourth pointer, so the fifth one brings its generation back
    first_line = 10;
    last_line = 14;
    bank.hold_log[first_line] = 1;
    bank.hold_log[last_line] = 1;
    for (int round = 0; round <= 4; round++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (round == 4 && core != 0) break;
        start_stream(core * 64 + first_line + round, 0);
        step(6);
      end
    end
    step(10);

    // The old line comes back first and must not be taken for the new one
    $display("[%0d] old log line returned", cycle);
    bank.hold_log.delete(first_line);
    step(20);
    bank.hold_log.delete(last_line);
    wait_issued(last_line, BLOCKS_AHEAD);
    finish();
  endtask

  task automatic tc_stream_skip();
    pb_line_addr_t shared[4];
    $display("[%0d] entries already in the SVB are skipped", cycle);
    standard_logs();
    start_stream(0, 0);
    for (int i = 1; i <= 4; i++) begin
      shared[i-1] = log_addr(0, 0, i);
      wait_state(shared[i-1], ENTRY_VALID);
    end

    // Core 1's log names two valid lines and a killed one
    set_entry(64 + 5, 3, shared[1], 1);
    set_entry(64 + 5, 4, shared[2], 1);
    bank.hold_line[shared[3]] = 1;
    kill(shared[3]);
    set_entry(64 + 5, 5, shared[3], 1);
    start_stream(64 + 5, 1);
    consume(0);
    step(200);
    if (ref_model.seen_prefetch_skipped != 2) begin
      pb_stream_report::error($sformatf("%0d skips counted, expected 2",
                                        ref_model.seen_prefetch_skipped));
    end
    bank.hold_line.delete();
    consume(30);
    step(1000);
    finish();
  endtask

  task automatic tc_stream_skip_pause();
    pb_line_addr_t held;
    pb_line_addr_t fetched;
    $display("[%0d] a skipped entry with a clear hit bit pauses the stream until its line is fetched", cycle);
    standard_logs();
    start_stream(0, 0);
    held = log_addr(0, 0, 1);
    wait_state(held, ENTRY_VALID);
    fetched = log_addr(3, 10, 0);
    lookup(fetched);

    // Core 1's log names the line another stream holds, then a line the core has fetched
    set_entry(64 + 5, 3, held, 0);
    set_entry(64 + 5, 6, fetched, 0);
    start_stream(64 + 5, 1);
    consume(0);
    step(200);
    if (issued_of(69) != 1) begin
      pb_stream_report::error($sformatf("%0d blocks issued before the skipped pause, expected 1",
                                        issued_of(69)));
    end

    // Fetching the held line resumes the stream
    lookup(held);
    step(200);
    if (issued_of(69) != 4) begin
      pb_stream_report::error($sformatf("%0d blocks issued after the fetch of the held line, expected 4",
                                        issued_of(69)));
    end

    // A skipped line that the core fetched lately does not pause it
    lookup(log_addr(1, 5, 2));
    step(200);
    if (issued_of(69) != 5 || !in_state(log_addr(1, 5, 7), ENTRY_VALID)) begin
      pb_stream_report::error($sformatf("%0d blocks issued past a fetched line, expected 5 with %h",
                                        issued_of(69), log_addr(1, 5, 7)));
    end
    consume(30);
    step(1000);
    finish();
  endtask

  task automatic tc_stream_withdraw_lookup();
    pb_line_addr_t line;
    int reads_before;
    int skips_before;
    int waited;
    $display("[%0d] a waiting SVB request whose line the core looks up is withdrawn", cycle);
    standard_logs();
    line = log_addr(1, 5, 5);
    set_entry(64 + 5, 5, line, 0);

    // Stall the low channel once the first log read is taken, so that the fourth block waits
    reads_before = bank.log_reads;
    start_stream(64 + 5, 1);
    waited = 0;
    while (bank.log_reads == reads_before && waited < 200) begin
      step(1);
      waited++;
    end
    bank.ready_percent = 0;
    wait_issued(64 + 5, 3);
    step(40);
    if (entry_of(line) >= 0) pb_stream_report::error($sformatf("line %h has an SVB entry too early", line));

    // The core fetches the waiting line, which withdraws the request and ends the pause
    skips_before = ref_model.seen_prefetch_skipped;
    lookup(line);
    step(40);
    bank.ready_percent = 100;
    step(300);
    if (ref_model.seen_prefetch_skipped != skips_before + 1) begin
      pb_stream_report::error($sformatf("%0d skips counted for the withdrawn request, expected 1",
                                        ref_model.seen_prefetch_skipped - skips_before));
    end
    if (entry_of(line) >= 0) pb_stream_report::error($sformatf("withdrawn line %h was given an SVB entry", line));
    if (entry_of(log_addr(1, 5, 6)) < 0) begin
      pb_stream_report::error($sformatf("%0d blocks issued, the stream stayed paused on a withdrawn request",
                                        issued_of(69)));
    end
    consume(30);
    step(1000);
    finish();
  endtask

  task automatic tc_stream_skip_withdrawn();
    pb_line_addr_t line;
    int reads_before;
    int skips_before;
    int waited;
    longint replaced_cycle;
    $display("[%0d] an entry behind an allocation that is withdrawn is issued", cycle);
    standard_logs();

    // Core 1's stream holds four valid blocks and has the shared line next
    line = log_addr(0, 0, 4);
    set_entry(64 + 5, 6, line, 1);
    start_stream(64 + 5, 1);
    wait_issued(64 + 5, 4);
    wait_state(log_addr(1, 5, 5), ENTRY_VALID);

    // Core 0's stream fills the low channel, so its fourth block waits for allocation
    reads_before = bank.log_reads;
    start_stream(0, 0);
    waited = 0;
    while (bank.log_reads == reads_before && waited < 200) begin
      step(1);
      waited++;
    end
    bank.ready_percent = 0;
    wait_issued(0, 3);
    step(20);

    // Consume one block, so that core 1's stream probes the line held in allocation
    skips_before = ref_model.seen_prefetch_skipped;
    lookup(log_addr(1, 5, 2));
    step(20);

    // Replace core 0's stream with pointers into core 2's share. Their first reads wait on the
    // stalled channel, so the new streams stay checking and a quiet stream is never replaced
    // ahead of core 0's, which is the least recently active.
    $display("[%0d] stream holding the allocation replaced", cycle);
    for (int i = 0; i < 4 && stream_of_line(0) >= 0; i++) begin
      start_stream(128 + 3 + i, 0);
      step(4);
    end
    if (stream_of_line(0) >= 0) pb_stream_report::error("core 0's stream was never replaced");
    replaced_cycle = cycle;
    step(20);
    bank.ready_percent = 100;
    step(200);
    if (ref_model.seen_prefetch_skipped != skips_before) begin
      pb_stream_report::error($sformatf("%0d skips counted, expected none",
                                        ref_model.seen_prefetch_skipped - skips_before));
    end
    if (!ref_model.skippable(line, replaced_cycle)) begin
      pb_stream_report::error($sformatf("line %h was never prefetched after the replacement", line));
    end
    consume(30);
    step(1000);
    finish();
  endtask

  task automatic tc_stream_disable();
    $display("[%0d] pointers while streaming is disabled", cycle);
    standard_logs();
    stream_en_request = 0;
    start_stream(0, 0);
    start_stream(64, 0);
    step(100);
    if (ref_model.seen_stream_alloc != 0 || ref_model.seen_log_read != 0) begin
      pb_stream_report::error("a stream started while streaming was disabled");
    end

    // Live stream stops, its blocks still end
    $display("[%0d] streaming disabled under a live stream", cycle);
    stream_en_request = 1;
    start_stream(2, 0);
    consume(40);
    step(300);
    bank.latency_min = 20;
    bank.latency_max = 30;
    stream_en_request = 0;
    step(600);
    stream_en_request = 1;
    bank.latency_min = 3;
    bank.latency_max = 10;
    for (int core = 0; core < NUM_CORES; core++) start_stream(core * 64 + 12, 0);
    step(600);
    finish();
  endtask

  task automatic tc_stream_reset();
    pb_line_addr_t valid_line;
    int hits_before;
    $display("[%0d] reset with streams, claims and fills in flight", cycle);
    standard_logs();
    for (int core = 0; core < NUM_CORES; core++) start_stream(core * 64, 0);
    consume(40);
    port.kill_percent = 2;
    step(300);
    bank.hold_line[log_addr(1, 1, 0)] = 1;

    // Hold every log read from here to the reset, so that streams wait for their next line
    for (int line = 0; line < NUM_CORES * 64; line++) bank.hold_log[line] = 1;
    step(200);
    valid_line = '0;
    for (int e = 0; e < SVB_BLOCKS; e++) begin
      if (ref_model.entries[e].state == ENTRY_VALID) valid_line = ref_model.entries[e].addr;
    end
    quiet_port();
    bank.hold_line.delete();

    // Lookup of a line held before the reset, in the first cycle after it
    hits_before = ref_model.n_hit + ref_model.n_claim;
    step(10);
    rst_request = 1'b1;
    step(3);
    @(negedge clk);
    port.commands.push_back('{lookup: 1, addr: valid_line, next_line: 0, kill: 1,
                              kill_addr: log_addr(0, 0, 3), idle: 0});
    rst_request = 1'b0;
    bank.hold_log.delete();
    step(2);
    if (ref_model.n_hit + ref_model.n_claim != hits_before) begin
      pb_stream_report::error("lookup after reset found an entry");
    end
    step(100);

    // Streams start again
    $display("[%0d] streams after the reset", cycle);
    for (int core = 0; core < NUM_CORES; core++) start_stream(core * 64 + 3, 1);
    consume(40);
    step(1500);
    finish();
  endtask

  // Random logs: recurring runs of one code_lines's lines, some damaged
  // Skips

  task automatic tc_stream_skip_allowance();
    pb_line_addr_t paused_line;
    int skipped_before;
    int s;
    $display("[%0d] a skipped block returns its allowance and ends the pause on it", cycle);
    standard_logs();
    paused_line = log_addr(1, 2, 2);
    set_entry(64 + 2, 2, paused_line, 0);
    bank.skip_line[paused_line] = 1;
    skipped_before = ref_model.seen_end_kind[END_SKIPPED];
    start_stream(64 + 2, 0);
    step(300);

    // Slot 1 is valid, slot 2 was skipped, and slots 3 to 5 fill the allowance again
    s = stream_of_line(66);
    if (ref_model.seen_end_kind[END_SKIPPED] != skipped_before + 1) begin
      pb_stream_report::error($sformatf("%0d skipped endings, expected 1",
                                        ref_model.seen_end_kind[END_SKIPPED] - skipped_before));
    end
    if (entry_of(paused_line) >= 0) pb_stream_report::error("skipped line still held in the SVB");
    if (issued_of(66) != BLOCKS_AHEAD + 1) begin
      pb_stream_report::error($sformatf("%0d blocks issued, expected %0d with the skipped one",
                                        issued_of(66), BLOCKS_AHEAD + 1));
    end
    if (s < 0 || count_ahead(s) != BLOCKS_AHEAD) begin
      pb_stream_report::error($sformatf("%0d blocks ahead after the skip, expected %0d",
                                        s < 0 ? -1 : count_ahead(s), BLOCKS_AHEAD));
    end
    if (s >= 0 && ref_model.occ_by_stream[s].paused) begin
      pb_stream_report::error("stream still paused on the skipped block");
    end
    consume(40);
    step(600);
    finish();
  endtask

  task automatic tc_svb_skip_killed();
    pb_line_addr_t line;
    int invalidated_before;
    int skipped_before;
    $display("[%0d] a skip of a killed entry frees it without a second ending", cycle);
    standard_logs();
    line = log_addr(0, 4, 3);
    bank.hold_line[line] = 1;
    bank.skip_line[line] = 1;
    start_stream(4, 1);
    wait_state(line, ENTRY_PENDING);
    invalidated_before = ref_model.seen_end_kind[END_INVALIDATED];
    skipped_before = ref_model.seen_end_kind[END_SKIPPED];
    kill(line);
    wait_state(line, ENTRY_KILLED);
    bank.hold_line.delete();
    step(60);
    if (entry_of(line) >= 0) pb_stream_report::error("killed entry still held after its skip");
    if (ref_model.seen_end_kind[END_INVALIDATED] != invalidated_before + 1 ||
        ref_model.seen_end_kind[END_SKIPPED] != skipped_before) begin
      pb_stream_report::error($sformatf(
          "killed and skipped block ended %0d times invalidated and %0d times skipped, expected 1 and 0",
          ref_model.seen_end_kind[END_INVALIDATED] - invalidated_before,
          ref_model.seen_end_kind[END_SKIPPED] - skipped_before));
    end
    finish();
  endtask

  task automatic tc_svb_skip_claimed();
    pb_line_addr_t line;
    int dropped_before;
    int skipped_before;
    int resends_before;
    $display("[%0d] a skip of a claimed entry resends its fetch as demand", cycle);
    standard_logs();
    port.retry_percent = 30;
    for (int i = 5; i <= 7; i++) begin
      line = log_addr(0, 12, i);
      bank.hold_line[line] = 1;
      bank.skip_line[line] = 1;
    end
    start_stream(12, 4);
    wait_state(log_addr(0, 12, 7), ENTRY_PENDING);
    dropped_before = ref_model.seen_end_kind[END_DROPPED];
    skipped_before = ref_model.seen_end_kind[END_SKIPPED];
    resends_before = ref_model.n_retries;
    lookup(log_addr(0, 12, 5));
    lookup(log_addr(0, 12, 6), 1);
    wait_state(log_addr(0, 12, 6), ENTRY_CLAIMED);
    bank.hold_line.delete();
    step(100);

    // Two claimed entries end dropped with a resend, the unclaimed one ends skipped
    if (ref_model.seen_end_kind[END_DROPPED] != dropped_before + 2 ||
        ref_model.seen_end_kind[END_SKIPPED] != skipped_before + 1 ||
        ref_model.n_retries != resends_before + 2) begin
      pb_stream_report::error($sformatf(
          "endings dropped %0d skipped %0d and %0d resends, expected 2, 1 and 2",
          ref_model.seen_end_kind[END_DROPPED] - dropped_before,
          ref_model.seen_end_kind[END_SKIPPED] - skipped_before,
          ref_model.n_retries - resends_before));
    end
    finish();
  endtask

  task automatic tc_stream_all_skipped();
    int s;
    int expected;
    $display("[%0d] a stream over lines all in the L1-I skips every block and keeps issuing", cycle);
    standard_logs();
    for (int offset = 2; offset < 20; offset++) begin
      for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) bank.skip_line[log_addr(1, offset, k)] = 1;
    end
    for (int offset = 3; offset < 20; offset += 4) set_entry(64 + offset, 7, log_addr(1, offset, 7), 0);
    start_stream(64 + 2, 0);
    step(3000);

    // Every entry after the pointer up to the unreadable line 20 is issued and skipped
    expected = (LOG_ENTRIES_PER_LINE - 1) + 17 * LOG_ENTRIES_PER_LINE;
    s = -1;
    foreach (ref_model.all_occs[i]) if (ref_model.all_occs[i].first_line == 66) s = i;
    if (s < 0) begin
      pb_stream_report::error("no stream from log line 66");
    end else begin
      if (ref_model.all_occs[s].issued != expected) begin
        pb_stream_report::error($sformatf("%0d blocks issued over skipped lines, expected %0d",
                                          ref_model.all_occs[s].issued, expected));
      end
      if (ref_model.all_occs[s].ahead != 0) begin
        pb_stream_report::error($sformatf("%0d blocks ahead once every block was skipped",
                                          ref_model.all_occs[s].ahead));
      end
    end
    if (ref_model.seen_end_kind[END_SKIPPED] != expected) begin
      pb_stream_report::error($sformatf("%0d skipped endings, expected %0d",
                                        ref_model.seen_end_kind[END_SKIPPED], expected));
    end
    finish();
  endtask

  // Replacement order

  task automatic tc_stream_replace_paused();
    int paused;
    int fresh;
    $display("[%0d] a paused stream is replaced before streaming ones, and its blocks end apart",
             cycle);
    standard_logs();
    start_stream(2, 0);
    start_stream(64 + 2, 0);
    start_stream(128 + 2, 0);
    wait_issued(2, BLOCKS_AHEAD);
    wait_issued(66, BLOCKS_AHEAD);
    wait_issued(130, BLOCKS_AHEAD);

    // The last stream started pauses on its third block, so it is the most recently active
    set_entry(192 + 2, 3, log_addr(3, 2, 3), 0);
    start_stream(192 + 2, 0);
    wait_issued(194, 3);
    wait_state(log_addr(3, 2, 3), ENTRY_VALID);
    step(50);
    paused = stream_of_line(194);
    if (paused < 0 || !ref_model.occ_by_stream[paused].paused) begin
      pb_stream_report::error("stream from log line 194 did not pause");
    end
    start_stream(10, 0);
    step(100);
    fresh = stream_of_line(10);
    if (stream_of_line(194) >= 0) pb_stream_report::error("paused stream was not replaced");
    if (stream_of_line(2) < 0 || stream_of_line(66) < 0 || stream_of_line(130) < 0) begin
      pb_stream_report::error("a streaming stream was replaced ahead of the paused one");
    end
    if (fresh != paused) pb_stream_report::error("new stream did not take the paused stream's place");
    wait_issued(10, BLOCKS_AHEAD);

    // The replaced stream's blocks end with its old generation
    for (int k = 1; k <= 3; k++) lookup(log_addr(3, 2, k));
    step(100);
    if (fresh >= 0 && count_ahead(fresh) != BLOCKS_AHEAD) begin
      pb_stream_report::error($sformatf("new stream has %0d blocks ahead after the old blocks ended",
                                        count_ahead(fresh)));
    end
    if (issued_of(10) != BLOCKS_AHEAD) begin
      pb_stream_report::error($sformatf("new stream issued %0d blocks, expected %0d", issued_of(10),
                                        BLOCKS_AHEAD));
    end
    consume(40);
    step(600);
    finish();
  endtask

  // Stream start marks

  task automatic tc_stream_start_mark();
    int reads_before;
    int prefetches_before;
    $display("[%0d] a new stream marks its first log read and first four prefetches", cycle);
    standard_logs();
    start_stream(2, 5);
    wait_issued(2, BLOCKS_AHEAD);
    step(50);
    if (ref_model.n_start_read != 1 || ref_model.n_start_prefetch != BLOCKS_AHEAD) begin
      pb_stream_report::error($sformatf("%0d log reads and %0d prefetches marked, expected 1 and 4",
                                        ref_model.n_start_read, ref_model.n_start_prefetch));
    end

    // The first line holds one entry after the pointer, so one prefetch is marked
    $display("[%0d] pointer to the last entry but one of its line", cycle);
    start_stream(64 + 2, 10);
    wait_issued(66, BLOCKS_AHEAD);
    step(50);
    if (ref_model.n_start_read != 2 || ref_model.n_start_prefetch != BLOCKS_AHEAD + 1) begin
      pb_stream_report::error($sformatf("%0d log reads and %0d prefetches marked, expected 2 and 5",
                                        ref_model.n_start_read, ref_model.n_start_prefetch));
    end

    // An entry of the first line that the core has just fetched is not issued and takes no mark
    $display("[%0d] first-line entry skipped as recently fetched", cycle);
    lookup(log_addr(2, 2, 1));
    start_stream(128 + 2, 0);
    wait_issued(130, BLOCKS_AHEAD);
    step(50);
    if (ref_model.n_start_read != 3 || ref_model.n_start_prefetch != 2 * BLOCKS_AHEAD + 1) begin
      pb_stream_report::error($sformatf("%0d log reads and %0d prefetches marked, expected 3 and 9",
                                        ref_model.n_start_read, ref_model.n_start_prefetch));
    end
    consume(40);
    step(800);
    finish();
  endtask

  // Random traffic with a fifth of the prefetches skipped
  task automatic rt_stream_skip();
    random_logs(0, 0);
    port.lookup_percent = 60;
    port.kill_percent = 4;
    port.deliver_percent = 80;
    port.retry_percent = 70;
    bank.ready_percent = 60;
    bank.drop_percent = 8;
    bank.skip_percent = 20;
    bank.poison_percent = 5;
    bank.gap_percent = 10;
    bank.latency_min = 1;
    bank.latency_max = 30;
    bank.ack_percent = 5;
    pointer_percent = 15;
    pointer_good_percent = 90;
    pointer_match_percent = 90;
    run_random(30000, 1);
    finish();
  endtask

  // Early pointers

  task automatic tc_stream_lane_pointer();
    pb_pointer_t pointer;
    int reads_before;
    int range_before;
    int reads_seen;
    longint delay;
    $display("[%0d] streams started from pointer beats on the prefetch lane", cycle);
    standard_logs();
    lane_pointer_percent = 100;

    // Point at the line being packed, which the stream must not read
    $display("[%0d] pointer beat to the line the writer is packing", cycle);
    range_before = ref_model.n_end_range;
    reads_seen = ref_model.n_log_read;
    start_stream(64 + 20, 0);
    step(20);
    if (ref_model.n_end_range != range_before + 1 || ref_model.n_log_read != reads_seen) begin
      pb_stream_report::error($sformatf(
          "pointer to the packed line: %0d range ends and %0d log reads, expected 1 and 0",
          ref_model.n_end_range - range_before, ref_model.n_log_read - reads_seen));
    end

    // Measure the first log read of a stream on an idle channel
    start_stream(2, 3);
    wait_issued(2, BLOCKS_AHEAD);
    delay = first_read_delay(2);
    $display("[%0d] first log read %0d cycles after its pointer beat, %0d expected", cycle, delay,
             FIRST_READ_CYCLES);
    if (delay != FIRST_READ_CYCLES) begin
      pb_stream_report::error($sformatf("first log read %0d cycles after its pointer, expected %0d",
                                        delay, FIRST_READ_CYCLES));
    end
    start_stream(64 + 2, 0);
    wait_issued(66, BLOCKS_AHEAD);

    // Three pointers in three cycles
    $display("[%0d] pointer beats in consecutive cycles", cycle);
    for (int i = 0; i < 3; i++) begin
      pointer.pointer.valid = 1'b1;
      pointer.pointer.line = pb_log_line_t'(128 + 4 + i);
      pointer.pointer.slot = pb_log_slot_t'(i);
      pointer.addr = pb_log_model::entry_addr(log.read_line(128 + 4 + i), i);
      pointers.push_back(pointer);
    end
    step(10);
    for (int i = 0; i < 3; i++) wait_issued(128 + 4 + i, BLOCKS_AHEAD);

    // A pointer beat and a fetch pointer in one cycle both start streams
    $display("[%0d] pointer beat and fetch pointer in one cycle", cycle);
    lane_pointer_percent = 0;
    step(20);
    reads_before = ref_model.n_start_read;
    for (int i = 0; i < 2; i++) begin
      pointer.pointer.valid = 1'b1;
      pointer.pointer.line = pb_log_line_t'(192 + 6 + i);
      pointer.pointer.slot = pb_log_slot_t'(1);
      pointer.addr = pb_log_model::entry_addr(log.read_line(192 + 6 + i), 1);
      pair_pointers.push_back(pointer);
    end
    step(10);
    wait_issued(198, BLOCKS_AHEAD);
    wait_issued(199, BLOCKS_AHEAD);
    if (ref_model.n_start_read != reads_before + 2) begin
      pb_stream_report::error($sformatf("%0d first log reads for the pair of pointers, expected 2",
                                        ref_model.n_start_read - reads_before));
    end
    consume(40);
    step(800);
    finish();
  endtask

  // Random traffic with pointers on the prefetch lane, some in consecutive cycles
  task automatic rt_stream_lane();
    random_logs(0, 0);
    port.lookup_percent = 50;
    port.kill_percent = 3;
    port.deliver_percent = 90;
    port.retry_percent = 80;
    bank.ready_percent = 70;
    bank.drop_percent = 8;
    bank.skip_percent = 10;
    bank.poison_percent = 5;
    bank.latency_min = 2;
    bank.latency_max = 25;
    bank.ack_percent = 5;
    pointer_percent = 60;
    lane_pointer_percent = 60;
    pointer_good_percent = 90;
    pointer_match_percent = 95;
    run_random(30000, 1);
    finish();
  endtask

  function automatic void random_logs(bit damage, bit small_shares);
    pb_line_addr_t code_lines[$];
    pb_line_addr_t addrs[LOG_ENTRIES_PER_LINE];
    bit hits[LOG_ENTRIES_PER_LINE];
    int position;
    int lines;
    int base;
    int pack;
    int ack;
    bit wrapped;
    bit lap;
    log.clear();
    log.log_ways = small_shares ? 2'd1 : 2'd2;
    for (int i = 0; i < 400; i++) code_lines.push_back(pb_line_addr_t'(40'h20_0000_0000 + i * 7));
    for (int core = 0; core < NUM_CORES; core++) begin
      lines = small_shares ? $urandom_range(12, 4) : $urandom_range(48, 16);
      base = core * 60 + $urandom_range(3);
      wrapped = $urandom_range(1);
      lap = $urandom_range(1);
      pack = $urandom_range(lines - 1);
      ack = wrapped ? (pack + lines - $urandom_range(2)) % lines : pack - $urandom_range(pack < 2 ? pack : 2);
      log.shares[core].base = LOG_LINE_NUM_W'(base);
      log.shares[core].lines = LOG_COUNT_W'(lines);
      log.windows[core] = '{active: 1'b1, wrapped: wrapped, lap: lap, pack_ptr: LOG_COUNT_W'(pack),
                            ack_ptr: LOG_COUNT_W'(ack)};
      position = $urandom_range(code_lines.size() - 1);
      for (int offset = 0; offset < lines; offset++) begin
        bit line_lap;
        int line_core;
        for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) begin
          if ($urandom_range(5) == 0) position = $urandom_range(code_lines.size() - 1);
          addrs[k] = code_lines[position];
          position = (position + 1) % code_lines.size();
          hits[k] = $urandom_range(99) < 92;
        end
        line_lap = offset < pack ? lap : !lap;
        line_core = core;
        if (damage && $urandom_range(99) < 4) line_lap = !line_lap;
        if (damage && $urandom_range(99) < 3) line_core = (core + 1) % NUM_CORES;
        if (damage && $urandom_range(99) < 3) log.bad[base+offset] = 1;
        log.image[base+offset] = pb_log_model::make_line(addrs, hits, line_core, line_lap);
      end
    end
    if (small_shares) begin
      log.shares[3].base = LOG_LINE_NUM_W'(LINES_PER_LOG_WAY - 4);
      log.shares[3].lines = LOG_COUNT_W'(8);
    end
    port.other_lines.delete();
    for (int i = 0; i < 40; i++) port.other_lines.push_back(code_lines[$urandom_range(code_lines.size() - 1)]);
    for (int i = 0; i < 20; i++) port.other_lines.push_back(pb_line_addr_t'({$urandom(), $urandom()}));
    log.changed_cycle = cycle;
  endfunction

  task automatic run_random(int length, int resets);
    int chunk;
    $display("[%0d] warm-up: one stream per core's share", cycle);
    for (int core = 0; core < NUM_CORES; core++) begin
      if (log.share_usable(core) && log.readable(core, 0)) start_stream(int'(log.shares[core].base), 0);
    end
    chunk = length / (resets + 1);
    for (int part = 0; part <= resets; part++) begin
      $display("[%0d] random traffic for %0d cycles", cycle, chunk);
      step(chunk);
      if (part < resets) begin
        $display("[%0d] reset mid-traffic", cycle);
        do_reset($urandom_range(4, 1));
      end
    end
  endtask

  task automatic rt_stream_1();
    random_logs(0, 0);
    port.lookup_percent = 50;
    port.kill_percent = 3;
    port.deliver_percent = 90;
    port.retry_percent = 80;
    bank.ready_percent = 70;
    bank.drop_percent = 10;
    bank.poison_percent = 10;
    bank.latency_min = 2;
    bank.latency_max = 25;
    bank.ack_percent = 5;
    pointer_percent = 8;
    pointer_good_percent = 90;
    pointer_match_percent = 95;
    run_random(30000, 0);
    finish();
  endtask

  task automatic rt_stream_2();
    random_logs(1, 0);
    port.valid_pick_percent = 10;
    port.pending_pick_percent = 30;
    port.lookup_percent = 80;
    port.kill_percent = 8;
    port.deliver_percent = 50;
    port.retry_percent = 40;
    bank.ready_percent = 30;
    bank.drop_percent = 25;
    bank.poison_percent = 20;
    bank.gap_percent = 20;
    bank.latency_min = 1;
    bank.latency_max = 60;
    bank.ack_percent = 10;
    pointer_percent = 40;
    pointer_good_percent = 80;
    pointer_match_percent = 85;
    run_random(30000, 0);
    finish();
  endtask

  task automatic rt_stream_4();
    random_logs(1, 0);
    port.lookup_percent = 70;
    port.kill_percent = 4;
    port.deliver_percent = 60;
    port.retry_percent = 50;
    bank.ready_percent = 50;
    bank.drop_percent = 15;
    bank.poison_percent = 15;
    bank.gap_percent = 10;
    bank.latency_min = 1;
    bank.latency_max = 40;
    pointer_percent = 5;
    pointer_good_percent = 85;
    pointer_match_percent = 90;
    run_random(30000, 0);
    finish();
  endtask

  task automatic rt_stream_3();
    random_logs(1, 1);
    port.lookup_percent = 60;
    port.kill_percent = 5;
    port.deliver_percent = 70;
    port.retry_percent = 60;
    bank.ready_percent = 60;
    bank.drop_percent = 15;
    bank.poison_percent = 10;
    bank.gap_percent = 10;
    bank.latency_min = 2;
    bank.latency_max = 40;
    pointer_percent = 20;
    pointer_good_percent = 85;
    pointer_match_percent = 90;
    toggle_enable_percent = 20;
    run_random(30000, 3);
    finish();
  endtask

  // Test selection
  initial begin
    log = new();
    ref_model = new(CORE_ID, log);
    bank = new(log);
    port = new(ref_model, bank);
    test_name = TEST;
    void'($value$plusargs("pb_test=%s", test_name));
    pb_stream_report::trace = $test$plusargs("pb_trace");
    injected = 0;
    if (!$value$plusargs("pb_inject=%d", inject_kind)) inject_kind = 0;
    cycle = 0;
    rst_request = 1'b1;
    stream_en_request = 1'b1;
    pointer_percent = 0;
    pointer_good_percent = 90;
    pointer_match_percent = 90;
    toggle_enable_percent = 0;
    $display("tb_pb_stream: test %s, core %0d", test_name, CORE_ID);
    step(4);
    @(negedge clk);
    rst_request = 1'b0;
    step(2);
    case (test_name)
      "tc_svb_hit_latency": tc_svb_hit_latency();
      "tc_svb_claim": tc_svb_claim();
      "tc_svb_kill_states": tc_svb_kill_states();
      "tc_svb_kill_vs_lookup": tc_svb_kill_vs_lookup();
      "tc_svb_claim_drop": tc_svb_claim_drop();
      "tc_svb_poison": tc_svb_poison();
      "tc_svb_lru": tc_svb_lru();
      "tc_svb_fill_and_hit": tc_svb_fill_and_hit();
      "tc_stream_follow": tc_stream_follow();
      "tc_stream_pause": tc_stream_pause();
      "tc_stream_range_drain": tc_stream_range_drain();
      "tc_stream_check_fail": tc_stream_check_fail();
      "tc_stream_wrap": tc_stream_wrap();
      "tc_stream_generation": tc_stream_generation();
      "tc_stream_skip": tc_stream_skip();
      "tc_stream_skip_pause": tc_stream_skip_pause();
      "tc_stream_withdraw_lookup": tc_stream_withdraw_lookup();
      "tc_stream_skip_withdrawn": tc_stream_skip_withdrawn();
      "tc_stream_gen_alias": tc_stream_gen_alias();
      "tc_stream_read_alias": tc_stream_read_alias();
      "tc_stream_pointer_burst": tc_stream_pointer_burst();
      "tc_stream_disable": tc_stream_disable();
      "tc_svb_stream_reset": tc_stream_reset();
      "rt_stream_1": rt_stream_1();
      "rt_stream_2": rt_stream_2();
      "rt_stream_3": rt_stream_3();
      "rt_stream_4": rt_stream_4();
      "rt_stream_5": rt_stream_2();
      "tc_stream_skip_allowance": tc_stream_skip_allowance();
      "tc_svb_skip_killed": tc_svb_skip_killed();
      "tc_svb_skip_claimed": tc_svb_skip_claimed();
      "tc_stream_all_skipped": tc_stream_all_skipped();
      "tc_stream_replace_paused": tc_stream_replace_paused();
      "tc_stream_start_mark": tc_stream_start_mark();
      "rt_stream_skip": rt_stream_skip();
      "tc_stream_lane_pointer": tc_stream_lane_pointer();
      "rt_stream_lane": rt_stream_lane();
      default: begin
        $display("FAIL %s: no such test", test_name);
        $fatal(1, "unknown test");
      end
    endcase
  end

  initial begin
    #(LIMIT_CYCLES * 10);
    $display("FAIL %s: simulation time limit reached", test_name);
    $fatal(1, "time limit");
  end

endmodule
