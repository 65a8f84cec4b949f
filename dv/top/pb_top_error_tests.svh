  // Error log tests of the top-level testbench, part of pb_top_tests

  // Cycles allowed from the end of an access or answer to its report in the registers
  localparam int REPORT_WAIT = 10;
  // Cycles allowed from a register write or a report to the interrupt pin
  localparam int IRQ_BOUND = 12;
  // Tag entry fields below the tag: RRIP, index pointer, presence vectors and the SVB bit
  localparam int TAG_FIELD_LSB = 2 + $bits(pb_idx_ptr_t) + 3 * NUM_CORES + 1;
  localparam logic [31:0] ALL_KINDS = 32'h0000_0ffe;
  localparam logic [31:0] ALL_WAYS = 32'h0000_ffff;

  // What the error registers must show, kept by the tests of this group
  longint errors_expected;
  logic [31:0] kinds_expected;

  // RAM wrappers of the banks
  string error_halves[$];
  string error_tag_rams[$];

  // Interrupt pin as sampled every cycle
  int irq_rises;
  bit irq_was;
  bit irq_watched;

  // Fabric port transfers counted since the last counter clear
  bit port_counting;
  longint port_reads;
  longint port_prefetches;
  longint port_cmos;
  longint port_writes;
  longint port_evicts;
  longint port_snoops;
  longint port_snoop_data;
  longint port_snoop_unique;
  longint port_wb_cycles;
  longint port_cycles;
  longint port_fills[NUM_BANKS];
  longint port_bank_snoops[NUM_BANKS];
  longint wb_accepted[int];

  // Tests of this group
  function bit error_test(string test_name);
    return test_name inside {"tc_error_log_capture", "tc_error_interrupt", "tc_error_counters"};
  endfunction

  // Dispatch within the group
  task run_error_test();
    case (name)
      "tc_error_log_capture": error_log_capture();
      "tc_error_interrupt": error_interrupt();
      "tc_error_counters": error_counters();
      default: fail($sformatf("no error test named %s", name));
    endcase
  endtask

  // Find the data RAM halves and tag RAMs of every bank
  function bit error_find_rams();
    data_rams(error_halves);
    tag_rams(error_tag_rams);
    $display("[test] %0d data RAM halves and %0d tag RAMs found", error_halves.size(),
             error_tag_rams.size());
    if (error_halves.size() != 2 * NUM_BANKS || error_tag_rams.size() != NUM_BANKS) begin
      fail($sformatf("found %0d data RAM halves and %0d tag RAMs for %0d banks",
                     error_halves.size(), error_tag_rams.size(), NUM_BANKS));
      return 0;
    end
    return 1;
  endfunction

  // The one wrapper of a bank whose path holds a given part
  function string error_bank_ram(string wrappers[$], int bank, string part);
    string found[$];
    foreach (wrappers[w]) begin
      if (has_text(wrappers[w], $sformatf("g_bank[%0d]", bank)) && has_text(wrappers[w], part))
        found.push_back(wrappers[w]);
    end
    if (found.size() != 1) begin
      fail($sformatf("found %0d RAMs of bank %0d named with %s", found.size(), bank, part));
      return "";
    end
    return found[0];
  endfunction

  // Flip bits 0 to bits-1 of one granule of a data row half
  task error_flip_data(int bank, int set, int way, int half, int granule, int bits,
                       int first_bit = 0);
    string wrapper;
    wrapper = error_bank_ram(error_halves, bank, $sformatf("u_half%0d", half));
    if (wrapper == "") return;
    for (int b = 0; b < bits; b++) begin
      pb_ram_backdoor_pkg::flip(wrapper, 1'b1, BANK_LINES, DATA_HALF_W, set * NUM_WAYS + way,
                                granule * GRANULE_W + first_bit + b);
    end
    env.wait_cycles(2);
    $display("[test] cycle %0d: %0d bits flipped in granule %0d of bank %0d set %0d way %0d",
             env.cycle, bits, half * GRANULES_PER_BEAT + granule, bank, set, way);
  endtask

  // Flip distinct bits of one way's tag entry
  task error_flip_tag(int bank, int set, int way, int bits);
    string wrapper;
    int first;
    wrapper = error_bank_ram(error_tag_rams, bank, "");
    if (wrapper == "") return;
    first = $urandom_range(TAG_ENTRY_W - bits);
    for (int b = 0; b < bits; b++) begin
      pb_ram_backdoor_pkg::flip(wrapper, 1'b0, SETS_PER_BANK, TAG_ROW_W, set,
                                way * TAG_ENTRY_W + first + b);
    end
    env.wait_cycles(2);
    $display("[test] cycle %0d: %0d bits flipped in the tag entry of bank %0d set %0d way %0d",
             env.cycle, bits, bank, set, way);
  endtask

  // Write one core's way mask
  task error_way_mask(int core, logic [31:0] mask);
    apb.write(pb_regs_map_pkg::REG_WAY_MASK + APB_ADDR_W'(core * pb_regs_map_pkg::WAY_MASK_STRIDE),
              mask);
  endtask

  // Bring a line into one way through a fetch of core 0, which only that way allows
  task error_place(pb_line_addr_t line, int way);
    error_way_mask(0, 32'(1) << way);
    env.cores[0].push_op(OP_FETCH, line);
    env.wait_quiet(20000);
    error_way_mask(0, ALL_WAYS);
  endtask

  // One fetch that hits the L2, then time for its report
  task error_fetch(int core, pb_line_addr_t line);
    env.cores[core].push_op(OP_FETCH, line);
    env.wait_quiet(20000);
    env.wait_cycles(REPORT_WAIT);
  endtask

  // Read the log state and compare it with the expected count, flags and kinds
  task expect_log(bit valid, bit overflow, string what);
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] kinds;
    apb.read(pb_regs_map_pkg::REG_ERR_STATUS, status);
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, count);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, kinds);
    $display("[test] cycle %0d: %s: ERR_STATUS %08h, ERR_COUNT %0d, ERR_IRQ_STATUS %08h", env.cycle,
             what, status, count, kinds);
    if (status[pb_regs_map_pkg::ERR_STATUS_VALID_LSB] != valid
        || status[pb_regs_map_pkg::ERR_STATUS_OVERFLOW_LSB] != overflow || (status & ~32'h3) != 0) begin
      fail($sformatf("%s: ERR_STATUS %08h, expected VALID %0d and OVERFLOW %0d", what, status,
                     valid, overflow));
    end
    if (longint'(count) != errors_expected)
      fail($sformatf("%s: ERR_COUNT %0d, expected %0d", what, count, errors_expected));
    if (kinds != kinds_expected)
      fail($sformatf("%s: ERR_IRQ_STATUS %08h, expected %08h", what, kinds, kinds_expected));
  endtask

  // Read the record and compare the fields asked for
  task expect_record(pb_err_kind_e kind, int bank, int core, int set, int way, pb_line_addr_t addr,
                     bit check_place, bit check_core, bit check_addr, string what);
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    pb_line_addr_t seen_addr;
    int seen_kind;
    int seen_bank;
    int seen_core;
    int seen_set;
    int seen_way;
    apb.read(pb_regs_map_pkg::REG_ERR_INFO, info);
    apb.read(pb_regs_map_pkg::REG_ERR_ADDR_LO, addr_lo);
    apb.read(pb_regs_map_pkg::REG_ERR_ADDR_HI, addr_hi);
    seen_kind = int'(info[pb_regs_map_pkg::ERR_INFO_KIND_LSB+:pb_regs_map_pkg::ERR_INFO_KIND_W]);
    seen_bank = int'(info[pb_regs_map_pkg::ERR_INFO_BANK_LSB+:pb_regs_map_pkg::ERR_INFO_BANK_W]);
    seen_core = int'(info[pb_regs_map_pkg::ERR_INFO_CORE_LSB+:pb_regs_map_pkg::ERR_INFO_CORE_W]);
    seen_set = int'(info[pb_regs_map_pkg::ERR_INFO_SET_LSB+:pb_regs_map_pkg::ERR_INFO_SET_W]);
    seen_way = int'(info[pb_regs_map_pkg::ERR_INFO_WAY_LSB+:pb_regs_map_pkg::ERR_INFO_WAY_W]);
    seen_addr = pb_line_addr_t'({addr_hi[7:0], addr_lo});
    $display("[test] cycle %0d: %s: record kind %0d, bank %0d, core %0d, set %0d, way %0d, line %0h",
             env.cycle, what, seen_kind, seen_bank, seen_core, seen_set, seen_way, seen_addr);
    if (seen_kind != int'(kind))
      fail($sformatf("%s: record of kind %0d, expected %s", what, seen_kind, kind.name()));
    if (check_place && (seen_bank != bank || seen_set != set || seen_way != way)) begin
      fail($sformatf("%s: record of bank %0d set %0d way %0d, expected bank %0d set %0d way %0d",
                     what, seen_bank, seen_set, seen_way, bank, set, way));
    end
    if (check_core && seen_core != core)
      fail($sformatf("%s: record of core %0d, expected %0d", what, seen_core, core));
    if (check_addr && seen_addr != addr)
      fail($sformatf("%s: record of line %0h, expected %0h", what, seen_addr, addr));
    if ((info & ~32'h01ff_f73f) != 0 || (addr_hi & ~32'hff) != 0)
      fail($sformatf("%s: reserved record bits set, ERR_INFO %08h ERR_ADDR_HI %08h", what, info, addr_hi));
  endtask

  // Release the record, and clear the overflow flag when asked
  task error_release(bit overflow);
    logic [31:0] value;
    value = '0;
    value[pb_regs_map_pkg::ERR_STATUS_VALID_LSB] = 1'b1;
    value[pb_regs_map_pkg::ERR_STATUS_OVERFLOW_LSB] = overflow;
    apb.write(pb_regs_map_pkg::REG_ERR_STATUS, value);
  endtask

  // One bank counter
  task error_bank_count(int bank, int event_index, output longint value);
    logic [31:0] raw;
    apb.read_bank_count(bank, event_index, raw);
    value = longint'(raw);
  endtask

  task expect_bank_count(int bank, int event_index, longint expected, string what);
    longint value;
    error_bank_count(bank, event_index, value);
    if (value != expected)
      fail($sformatf("bank %0d %s counter %0d, expected %0d", bank, what, value, expected));
  endtask

  // A completion for an ID that has no live transaction
  function void stray_completion(int bank, int mshr);
    pb_txn_id_t id;
    id.bank = pb_bank_t'(bank);
    id.mshr = pb_mshr_t'(mshr);
    id.slot = TXN_WRITEBACK;
    env.fabric.push_comp(pb_fab_id_t'(id), env.cycle + 2);
  endfunction

  // Two read data beats for an ID that has no live transaction, owed one CompAck
  function void stray_read_data(int bank, int mshr);
    pb_txn_id_t id;
    id.bank = pb_bank_t'(bank);
    id.mshr = pb_mshr_t'(mshr);
    id.slot = TXN_READ;
    env.fabric.push_stray_read(pb_fab_id_t'(id), env.cycle + 2);
  endfunction

  // A snoop answer from a core that no snoop asked for
  function void stray_answer(int core, int bank, int tracker);
    pb_snoop_rsp_t answer;
    answer = '0;
    answer.tag = pb_snoop_tag_t'({pb_bank_t'(bank), pb_tracker_t'(tracker)});
    answer.kind = SNP_SHARED;
    answer.has_data = 1'b0;
    env.cores[core].answer_q.push_back(answer);
  endfunction

  // Count rising edges of the interrupt pin from now on
  task watch_irq();
    if (irq_watched) return;
    irq_watched = 1;
    fork
      forever begin
        @(posedge env.apb_vif.i_clk);
        if (env.apb_vif.o_irq === 1'b1 && !irq_was) irq_rises++;
        irq_was = env.apb_vif.o_irq === 1'b1;
      end
    join_none
  endtask

  // Wait until the pin shows a level, within a bound
  task expect_irq(bit level, string what, int bound = IRQ_BOUND);
    for (int waited = 0; waited <= bound; waited++) begin
      if (irq_was == level) return;
      env.wait_cycles(1);
    end
    fail($sformatf("%s: o_irq not %0d within %0d cycles", what, level, bound));
  endtask

  // The pin keeps one level for some cycles
  task expect_irq_held(bit level, int cycles, string what);
    int rises;
    rises = irq_rises;
    for (int waited = 0; waited < cycles; waited++) begin
      env.wait_cycles(1);
      if (irq_was != level) begin
        fail($sformatf("%s: o_irq went to %0d in cycle %0d", what, irq_was, env.cycle));
        return;
      end
    end
    if (irq_rises != rises) fail($sformatf("%s: o_irq pulsed", what));
  endtask

  // Count the transfers at the fabric port from now on
  task watch_fabric();
    fork
      forever begin
        @(posedge env.fab_vif.i_clk);
        if (port_counting) sample_fabric();
      end
    join_none
  endtask

  function void clear_port_counts();
    port_reads = 0;
    port_prefetches = 0;
    port_cmos = 0;
    port_writes = 0;
    port_evicts = 0;
    port_snoops = 0;
    port_snoop_data = 0;
    port_snoop_unique = 0;
    port_wb_cycles = 0;
    port_cycles = 0;
    foreach (port_fills[bank]) begin
      port_fills[bank] = 0;
      port_bank_snoops[bank] = 0;
    end
    wb_accepted.delete();
  endfunction

  // Requests, snoops and answers at this edge. A WriteBack or Evict holds its buffer line at
  // least from the request to its completion, which bounds WB_LINES from below.
  function void sample_fabric();
    port_cycles++;
    if (env.fab_vif.o_fab_req_valid && env.fab_vif.i_fab_req_ready) begin
      pb_fab_req_t req;
      req = env.fab_vif.o_fab_req;
      case (req.op)
        FREQ_READ_SHARED, FREQ_READ_UNIQUE: begin
          if (req.prefetch) port_prefetches++;
          else port_reads++;
          port_fills[int'(pb_addr_bank(req.addr))]++;
        end
        FREQ_WRITEBACK, FREQ_EVICT: begin
          if (req.op == FREQ_WRITEBACK) port_writes++;
          else port_evicts++;
          wb_accepted[int'(req.id)] = port_cycles;
        end
        FREQ_WRITE_CLEAN: port_writes++;
        default: port_cmos++;
      endcase
    end
    if (env.fab_vif.i_fab_comp_valid && env.fab_vif.o_fab_comp_ready) begin
      int id;
      id = int'(env.fab_vif.i_fab_comp.id);
      if (wb_accepted.exists(id)) begin
        port_wb_cycles += port_cycles - wb_accepted[id] - 1;
        wb_accepted.delete(id);
      end
    end
    if (env.fab_vif.i_fab_snp_valid && env.fab_vif.o_fab_snp_ready) begin
      port_snoops++;
      port_bank_snoops[int'(pb_addr_bank(env.fab_vif.i_fab_snp.addr))]++;
      if (env.fab_vif.i_fab_snp.op == FSNP_UNIQUE) port_snoop_unique++;
    end
    if (env.fab_vif.o_fab_rsp_valid && env.fab_vif.i_fab_rsp_ready
        && env.fab_vif.o_fab_rsp.kind == FRSP_SNOOP && env.fab_vif.o_fab_rsp.has_data) begin
      port_snoop_data++;
    end
  endfunction

  // ERR_COUNT and the FABRIC_ID_ERROR counter
  task error_stray_counts(output longint count, output longint ids);
    logic [31:0] value;
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, value);
    count = longint'(value);
    apb.read(pb_regs_map_pkg::FABRIC_COUNT_BASE + APB_ADDR_W'(4 * pb_regs_map_pkg::FABRIC_COUNT_FABRIC_ID_ERROR),
             value);
    ids = longint'(value);
  endtask

  // Clear every event counter and ERR_COUNT, keeping the enables
  task error_count_clear(logic [31:0] ctrl);
    ctrl[pb_regs_map_pkg::CTRL_COUNT_CLEAR_LSB] = 1'b1;
    apb.write(pb_regs_map_pkg::REG_CTRL, ctrl);
    errors_expected = 0;
  endtask

  // Double-bit errors in the log lines core 0 has written, then passes that read them
  task error_log_lines(pb_line_addr_t lines[$], ref bit damaged[string]);
    int base;
    int full;
    base = env.ref_model.streams.share_base[0];
    full = env.ref_model.streams.current_epoch(0).full_lines();
    for (int line = base; line < base + full; line++) begin
      int bank;
      int set;
      int way;
      bank = int'(pb_log_bank(pb_log_line_t'(line)));
      set = int'(pb_log_set(pb_log_line_t'(line)));
      way = int'(pb_log_way(pb_log_line_t'(line)));
      for (int half = 0; half < BEATS_PER_LINE; half++) begin
        string wrapper;
        wrapper = error_bank_ram(error_halves, bank, $sformatf("u_half%0d", half));
        if (wrapper == "") return;
        pb_ram_backdoor_pkg::flip(wrapper, 1'b1, BANK_LINES, DATA_HALF_W, set * NUM_WAYS + way, 0);
        pb_ram_backdoor_pkg::flip(wrapper, 1'b1, BANK_LINES, DATA_HALF_W, set * NUM_WAYS + way, 1);
      end
      damaged[$sformatf("%0d_%0d_%0d", bank, set, way)] = 1;
      env.ref_model.streams.damage(line);
    end
    env.wait_cycles(2);
    $display("[test] cycle %0d: double-bit errors in log lines %0d to %0d", env.cycle, base,
             base + full - 1);
    run_passes(0, lines, 2);
    env.wait_cycles(REPORT_WAIT);
  endtask

  // Release the record at each offset from a fetch that reads a correctable error
  task error_release_race(pb_line_addr_t line);
    logic [31:0] status;
    int recorded;
    int counted;
    recorded = 0;
    counted = 0;
    for (int offset = 0; offset < 24; offset++) begin
      error_fetch(1, line);
      errors_expected++;
      apb.read(pb_regs_map_pkg::REG_ERR_STATUS, status);
      if (status != 32'h1) begin
        fail($sformatf("ERR_STATUS %08h after one report into an empty log", status));
        return;
      end

      // The release write takes effect two cycles after its setup phase
      env.cores[2].push_op(OP_FETCH, line);
      env.wait_cycles(offset);
      error_release(0);
      env.wait_quiet(20000);
      env.wait_cycles(REPORT_WAIT);
      errors_expected++;
      apb.read(pb_regs_map_pkg::REG_ERR_STATUS, status);
      if (status == 32'h1) recorded++;
      else if (status == 32'h2) counted++;
      else fail($sformatf("ERR_STATUS %08h after a release %0d cycles after a fetch that reads an error",
                          status, offset));
      expect_log(status[0], status[1], $sformatf("release %0d cycles after the fetch", offset));
      error_release(1);
    end
    $display("[test] cycle %0d: reports near a release: %0d recorded after it, %0d counted before it",
             env.cycle, recorded, counted);
    if (recorded == 0 || counted == 0) fail("the release never met the report on both sides");
  endtask

  // First record, later reports counted only, release, and each kind recorded in turn
  task error_log_capture();
    pb_line_addr_t single_line;
    pb_line_addr_t tag_line;
    pb_line_addr_t tag_double_line;
    pb_line_addr_t double_line;
    pb_line_addr_t poison_line;
    pb_line_addr_t hard_line;
    pb_line_addr_t lines[$];
    pb_line_t value;
    bit damaged[string];
    bit off[NUM_CORES];
    logic [31:0] status;
    logic [31:0] info;
    longint bad_before;
    longint log_bad;
    int banks[6];
    string wrapper;
    cfg.grant_dirty_pct = 0;
    boot();
    watch_irq();
    if (!error_find_rams()) return;
    foreach (banks[i]) banks[i] = (i + 2) % NUM_BANKS;
    foreach (off[core]) off[core] = 0;
    single_line = pb_top_line_at(3, 40, banks[0]);
    tag_line = pb_top_line_at(3, 50, banks[1]);
    tag_double_line = pb_top_line_at(3, 60, banks[2]);
    double_line = pb_top_line_at(3, 70, banks[3]);
    poison_line = pb_top_line_at(3, 80, banks[4]);
    hard_line = pb_top_line_at(3, 90, banks[5]);
    errors_expected = 0;
    kinds_expected = 0;
    expect_log(0, 0, "after reset");

    // The first error is recorded whole
    error_place(single_line, 5);
    error_flip_data(banks[0], 40, 5, 0, 1, 1, $urandom_range(GRANULE_W - 1));
    error_fetch(1, single_line);
    errors_expected = 1;
    kinds_expected[int'(ERR_DATA_SINGLE)] = 1'b1;
    expect_log(1, 0, "first error, DATA_SINGLE");
    expect_record(ERR_DATA_SINGLE, banks[0], 0, 40, 5, single_line, 1, 0, 1, "first error");
    expect_bank_count(banks[0], pb_regs_map_pkg::BANK_COUNT_DATA_CORRECTED, 1, "DATA_CORRECTED");

    // Later errors are counted and set OVERFLOW, the record stays
    error_place(tag_line, 7);
    error_flip_tag(banks[1], 50, 7, 1);
    error_fetch(1, tag_line);
    errors_expected++;
    kinds_expected[int'(ERR_TAG_SINGLE)] = 1'b1;
    expect_log(1, 1, "second error, TAG_SINGLE");
    expect_record(ERR_DATA_SINGLE, banks[0], 0, 40, 5, single_line, 1, 0, 1, "after a second error");
    expect_bank_count(banks[1], pb_regs_map_pkg::BANK_COUNT_TAG_CORRECTED, 1, "TAG_CORRECTED");
    error_fetch(2, tag_line);
    expect_log(1, 1, "corrected tag row read again");
    error_way_mask(2, 0);
    env.wait_cycles(REPORT_WAIT);
    errors_expected++;
    kinds_expected[int'(ERR_WAY_MASK)] = 1'b1;
    expect_log(1, 1, "third error, WAY_MASK of core 2");
    error_way_mask(2, 0);
    env.wait_cycles(REPORT_WAIT);
    expect_log(1, 1, "way mask of core 2 written zero again");
    error_way_mask(2, ALL_WAYS);
    expect_record(ERR_DATA_SINGLE, banks[0], 0, 40, 5, single_line, 1, 0, 1, "after a third error");

    // Release: the record reads zero, OVERFLOW stays until written
    error_release(0);
    expect_log(0, 1, "record released");
    expect_record(ERR_NONE, 0, 0, 0, 0, '0, 1, 1, 1, "released record");
    apb.write(pb_regs_map_pkg::REG_ERR_STATUS, '0);
    expect_log(0, 1, "zero written to ERR_STATUS");
    error_release(1);
    expect_log(0, 0, "OVERFLOW cleared");

    // A report near a release is either recorded or counted with OVERFLOW, never lost
    error_release_race(single_line);

    // Uncorrectable tag error: the way is lost and the line read again
    error_place(tag_double_line, 9);
    error_flip_tag(banks[2], 60, 9, 2);
    error_fetch(1, tag_double_line);
    errors_expected++;
    kinds_expected[int'(ERR_TAG_DOUBLE)] = 1'b1;
    expect_log(1, 0, "TAG_DOUBLE");
    expect_record(ERR_TAG_DOUBLE, banks[2], 0, 60, 9, tag_double_line, 1, 0, 1, "TAG_DOUBLE");
    expect_bank_count(banks[2], pb_regs_map_pkg::BANK_COUNT_UNCORRECTABLE, 1, "UNCORRECTABLE");
    if (env.fabric.read_times[tag_double_line].size() != 2) begin
      fail($sformatf("line %0h read %0d times from the fabric, expected again after its way was lost",
                     tag_double_line, env.fabric.read_times[tag_double_line].size()));
    end
    error_release(0);

    // Uncorrectable data error: the granule comes back poisoned
    error_place(double_line, 11);
    env.ref_model.damaged_set[70] = 1;
    error_flip_data(banks[3], 70, 11, 1, 2, 2);
    error_fetch(1, double_line);
    errors_expected++;
    kinds_expected[int'(ERR_DATA_DOUBLE)] = 1'b1;
    expect_log(1, 0, "DATA_DOUBLE");
    expect_record(ERR_DATA_DOUBLE, banks[3], 0, 70, 11, double_line, 1, 0, 1, "DATA_DOUBLE");
    expect_bank_count(banks[3], pb_regs_map_pkg::BANK_COUNT_UNCORRECTABLE, 1, "UNCORRECTABLE");
    if (env.cores[1].last_fetch[double_line].poison != 8'b0100_0000) begin
      fail($sformatf("fetch of line %0h with a double-bit error in granule 6 has poison %08b",
                     double_line, env.cores[1].last_fetch[double_line].poison));
    end
    error_release(0);

    // Poisoned fill, then a read of the stored poison, which is no new error
    value = env.fabric.memory_value(poison_line);
    value.poison[3] = 1'b1;
    env.fabric.mem[poison_line] = value;
    env.ref_model.add_version(poison_line, value, env.cycle, "poisoned memory");
    error_place(poison_line, 13);
    env.wait_cycles(REPORT_WAIT);
    errors_expected++;
    kinds_expected[int'(ERR_POISON_FILL)] = 1'b1;
    expect_log(1, 0, "POISON_FILL");
    expect_record(ERR_POISON_FILL, banks[4], 0, 80, 13, poison_line, 1, 0, 1, "POISON_FILL");
    error_release(0);
    error_fetch(2, poison_line);
    expect_log(0, 0, "stored poison read back");

    // One more flip in the stored poison: still poison, now an uncorrectable error
    error_flip_data(banks[4], 80, 13, 0, 3, 1, $urandom_range(GRANULE_W - 1));
    error_fetch(3, poison_line);
    errors_expected++;
    expect_log(1, 0, "stored poison with one more flip");
    expect_record(ERR_DATA_DOUBLE, banks[4], 0, 80, 13, poison_line, 1, 0, 1, "poison and a flip");
    expect_bank_count(banks[4], pb_regs_map_pkg::BANK_COUNT_UNCORRECTABLE, 1, "UNCORRECTABLE");
    if (env.cores[3].last_fetch[poison_line].poison != 8'b0000_1000) begin
      fail($sformatf("fetch of line %0h with a flip in poisoned granule 3 has poison %08b",
                     poison_line, env.cores[3].last_fetch[poison_line].poison));
    end
    error_release(0);

    // Completion for no live transaction
    stray_completion(1, 3);
    env.wait_quiet(20000);
    env.wait_cycles(REPORT_WAIT);
    errors_expected++;
    kinds_expected[int'(ERR_FABRIC_ID)] = 1'b1;
    expect_log(1, 0, "FABRIC_ID");
    expect_record(ERR_FABRIC_ID, 0, 0, 0, 0, '0, 0, 0, 0, "FABRIC_ID");
    error_stray_counts(bad_before, log_bad);
    if (log_bad != 1) fail($sformatf("FABRIC_ID_ERROR counter %0d after one stray completion", log_bad));
    error_release(0);

    // Snoop answer that no snoop asked for
    stray_answer(3, 1 % NUM_BANKS, 2);
    env.wait_quiet(20000);
    env.wait_cycles(REPORT_WAIT);
    errors_expected++;
    kinds_expected[int'(ERR_CORE_ANSWER)] = 1'b1;
    expect_log(1, 0, "CORE_ANSWER");
    expect_record(ERR_CORE_ANSWER, 1 % NUM_BANKS, 3, 0, 0, '0, 0, 1, 0, "CORE_ANSWER");
    error_release(0);

    // Configuration check: core recorded, everything else zero
    error_way_mask(3, 0);
    env.wait_cycles(REPORT_WAIT);
    errors_expected++;
    expect_log(1, 0, "WAY_MASK of core 3");
    expect_record(ERR_WAY_MASK, 0, 3, 0, 0, '0, 1, 1, 1, "WAY_MASK");
    apb.read(pb_regs_map_pkg::REG_CFG_STATUS, status);
    if (status != 32'h0000_080f) fail($sformatf("CFG_STATUS %08h with core 3's way mask empty", status));
    error_way_mask(3, ALL_WAYS);
    error_release(0);

    // Two log share reports in one cycle: core 1 recorded, core 3 counted
    status = '0;
    status[pb_regs_map_pkg::CTRL_LOG_EN_LSB+1] = 1'b1;
    status[pb_regs_map_pkg::CTRL_LOG_EN_LSB+3] = 1'b1;
    apb.write(pb_regs_map_pkg::REG_CTRL, status);
    env.wait_cycles(REPORT_WAIT);
    errors_expected += 2;
    kinds_expected[int'(ERR_LOG_SHARE)] = 1'b1;
    expect_log(1, 1, "LOG_SHARE of cores 1 and 3 at once");
    expect_record(ERR_LOG_SHARE, 0, 1, 0, 0, '0, 1, 1, 1, "LOG_SHARE");
    apb.write(pb_regs_map_pkg::REG_CTRL, status);
    env.wait_cycles(REPORT_WAIT);
    expect_log(1, 1, "same log enables written again");
    apb.write(pb_regs_map_pkg::REG_CTRL, '0);
    status[pb_regs_map_pkg::CTRL_LOG_EN_LSB+3] = 1'b0;
    apb.write(pb_regs_map_pkg::REG_CTRL, status);
    env.wait_cycles(REPORT_WAIT);
    errors_expected++;
    expect_log(1, 1, "log enable of core 1 set anew");
    apb.write(pb_regs_map_pkg::REG_CTRL, '0);

    // Counter clear: ERR_COUNT goes to zero, the record stays
    error_count_clear('0);
    env.wait_cycles(4);
    expect_log(1, 1, "after COUNT_CLEAR");
    expect_record(ERR_LOG_SHARE, 0, 1, 0, 0, '0, 1, 1, 1, "LOG_SHARE after COUNT_CLEAR");
    expect_bank_count(banks[0], pb_regs_map_pkg::BANK_COUNT_DATA_CORRECTED, 0, "DATA_CORRECTED");
    error_release(1);
    expect_log(0, 0, "released after COUNT_CLEAR");

    // Log line errors: capture starts again with the first of them
    bring_up_streaming(0);
    conflict_lines(24, code_base, lines);
    cfg.miss_think_max = 6;
    run_passes(0, lines, 2);
    expect_log(0, 0, "streaming trained");
    read_count(0, pb_regs_map_pkg::CORE_COUNT_LOG_BAD, bad_before);
    error_log_lines(lines, damaged);
    read_count(0, pb_regs_map_pkg::CORE_COUNT_LOG_BAD, log_bad);
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, status);
    $display("[test] %0d log lines read bad, %0d errors reported", log_bad - bad_before, status);
    if (log_bad == bad_before) fail("no log line counted as LOG_BAD");
    errors_expected = longint'(status);
    if (status == 0) fail("no error reported for the log lines");
    kinds_expected[int'(ERR_LOG_DOUBLE)] = 1'b1;
    expect_log(1, status > 1, "LOG_DOUBLE");
    apb.read(pb_regs_map_pkg::REG_ERR_INFO, info);
    expect_record(ERR_LOG_DOUBLE, 0, 0, 0, 0, '0, 0, 0, 0, "LOG_DOUBLE");
    if (!damaged.exists($sformatf("%0d_%0d_%0d",
                                  info[pb_regs_map_pkg::ERR_INFO_BANK_LSB+:pb_regs_map_pkg::ERR_INFO_BANK_W],
                                  info[pb_regs_map_pkg::ERR_INFO_SET_LSB+:pb_regs_map_pkg::ERR_INFO_SET_W],
                                  info[pb_regs_map_pkg::ERR_INFO_WAY_LSB+:pb_regs_map_pkg::ERR_INFO_WAY_W]))) begin
      fail($sformatf("LOG_DOUBLE record at ERR_INFO %08h names no damaged log line", info));
    end
    error_release(1);
    finish_streaming();

    // The flush that ends streaming may read rows that still hold errors
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, status);
    if (longint'(status) != errors_expected) begin
      $display("[test] cycle %0d: %0d errors reported while streaming ended", env.cycle,
               longint'(status) - errors_expected);
      errors_expected = longint'(status);
    end
    error_release(1);
    expect_log(0, 0, "streaming ended");

    // A stuck tag bit: corrected once, then reported as hard after the rewrite. This comes last
    // because the bit stays wrong after its release, and a later walk would report it again.
    program_ctrl(off, off, 0);
    error_place(hard_line, 3);
    wrapper = error_bank_ram(error_tag_rams, banks[5], "");
    pb_ram_backdoor_pkg::stick(wrapper, 1'b0, SETS_PER_BANK, TAG_ROW_W, 90,
                               3 * TAG_ENTRY_W + TAG_FIELD_LSB, !pb_addr_tag(hard_line)[0]);
    env.wait_cycles(2);
    error_fetch(1, hard_line);
    errors_expected++;
    kinds_expected[int'(ERR_TAG_SINGLE)] = 1'b1;
    expect_log(1, 0, "stuck tag bit, first read");
    expect_record(ERR_TAG_SINGLE, banks[5], 0, 90, 3, hard_line, 1, 0, 1, "stuck tag bit, first read");
    error_release(0);
    error_fetch(2, hard_line);
    errors_expected++;
    kinds_expected[int'(ERR_TAG_HARD)] = 1'b1;
    expect_log(1, 0, "stuck tag bit, read after the rewrite");
    expect_record(ERR_TAG_HARD, banks[5], 0, 90, 3, hard_line, 1, 0, 1, "TAG_HARD");
    pb_ram_backdoor_pkg::unstick(wrapper, 1'b0, SETS_PER_BANK, TAG_ROW_W, 90);
    error_release(0);

    // Every kind seen, cleared by writing ones
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, status);
    if (status != ALL_KINDS) fail($sformatf("ERR_IRQ_STATUS %08h after every kind", status));
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, ALL_KINDS);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, status);
    if (status != 0) fail($sformatf("ERR_IRQ_STATUS %08h after writing ones", status));
    if (irq_rises != 0) fail($sformatf("o_irq rose %0d times with every enable clear", irq_rises));
    $display("[test] cycle %0d: every error kind recorded and cleared", env.cycle);
  endtask

  // Interrupt enables, masking, holding, clearing and reset
  task error_interrupt();
    pb_line_addr_t line;
    pb_line_addr_t flushed;
    logic [31:0] value;
    int rises;
    int bank;
    cfg.grant_dirty_pct = 0;
    boot();
    watch_irq();
    if (!error_find_rams()) return;
    bank = 1 % NUM_BANKS;
    line = pb_top_line_at(5, 33, bank);
    flushed = pb_top_line_at(5, 34, bank);

    // Enables hold only the kinds
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, value);
    if (value != 0) fail($sformatf("ERR_IRQ_ENABLE %08h after reset", value));
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, '1);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, value);
    if (value != ALL_KINDS) fail($sformatf("ERR_IRQ_ENABLE reads %08h after writing ones", value));
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, '0);
    expect_irq_held(0, 20, "enables written with no kind seen");

    // A kind seen while masked leaves the pin low
    error_way_mask(0, 0);
    expect_irq_held(0, 50, "WAY_MASK reported with every enable clear");
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, value);
    if (value != 32'h0000_0800) fail($sformatf("ERR_IRQ_STATUS %08h after WAY_MASK", value));
    error_way_mask(0, ALL_WAYS);

    // Enabling a kind already seen raises the pin, and it holds through other accesses
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, 32'h0000_0800);
    expect_irq(1, "WAY_MASK enabled after it was seen");
    $display("[test] cycle %0d: o_irq raised by enabling a kind already seen", env.cycle);
    error_release(1);
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, 32'h0000_07fe);
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, '0);
    error_count_clear('0);
    expect_irq_held(1, 200, "WAY_MASK seen and enabled");

    // Disabling drops the pin, enabling raises it again
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, 32'h0000_07fe);
    expect_irq(0, "WAY_MASK disabled");
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, 32'h0000_0800);
    expect_irq(1, "WAY_MASK enabled again");

    // Writing one to the status bit drops the pin
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, 32'h0000_0800);
    expect_irq(0, "WAY_MASK cleared");
    expect_irq_held(0, 100, "WAY_MASK cleared");
    $display("[test] cycle %0d: o_irq follows the enable and clears with its status bit", env.cycle);

    // A masked kind leaves the pin low, an enabled kind raises it
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, 32'h0000_0010);
    error_place(line, 2);
    error_flip_tag(bank, 33, 2, 1);
    rises = irq_rises;
    error_fetch(1, line);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, value);
    if (value != 32'h0000_0002) fail($sformatf("ERR_IRQ_STATUS %08h after TAG_SINGLE", value));
    if (irq_rises != rises || irq_was) fail("o_irq raised by TAG_SINGLE, which is not enabled");
    error_flip_data(bank, 33, 2, 1, 3, 1, $urandom_range(GRANULE_W - 1));
    error_fetch(2, line);
    if (irq_rises != rises + 1 || !irq_was)
      fail($sformatf("o_irq rose %0d times for an enabled DATA_SINGLE", irq_rises - rises));
    expect_irq_held(1, 100, "DATA_SINGLE seen and enabled");
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, 32'h0000_0010);
    expect_irq(0, "DATA_SINGLE cleared");

    // The array keeps the correctable error, so the next read raises the pin again
    rises = irq_rises;
    error_fetch(3, line);
    if (irq_rises != rises + 1 || !irq_was) fail("o_irq not raised again by a new DATA_SINGLE");
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, ALL_KINDS);
    expect_irq(0, "every kind cleared");
    $display("[test] cycle %0d: o_irq raised again by a new error after its clear", env.cycle);

    // Every kind enabled: a stray completion raises the pin
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, ALL_KINDS);
    expect_irq_held(0, 20, "every kind enabled with no status bit set");
    stray_completion(2 % NUM_BANKS, 6);
    env.wait_quiet(20000);
    expect_irq(1, "FABRIC_ID enabled");
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, value);
    if (value != 32'h0000_0100) fail($sformatf("ERR_IRQ_STATUS %08h after FABRIC_ID", value));
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, value);
    expect_irq(0, "FABRIC_ID cleared");

    // A maintenance command that ends does not drive the pin
    rises = irq_rises;
    error_place(flushed, 0);
    apb.maint(MAINT_FLUSH_SET_WAY, bank, 34, 0);
    env.wait_quiet(20000);
    env.wait_cycles(IRQ_BOUND);
    if (irq_rises != rises || irq_was) fail("o_irq raised by a maintenance command that ended");
    $display("[test] cycle %0d: no interrupt from maintenance commands", env.cycle);

    // Reset clears the status and the enables, and holds the pin low
    error_way_mask(1, 0);
    expect_irq(1, "WAY_MASK enabled bad_before the reset");
    boot();
    if (irq_was) fail("o_irq high after reset");
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, value);
    if (value != 0) fail($sformatf("ERR_IRQ_ENABLE %08h after reset", value));
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, value);
    if (value != 0) fail($sformatf("ERR_IRQ_STATUS %08h after reset", value));
    expect_irq_held(0, 50, "after reset");
    $display("[test] cycle %0d: reset clears the interrupt", env.cycle);
  endtask

  // Error and fabric interface counters against the counts taken at the ports
  task error_counters();
    pb_top_trace graph;
    pb_line_addr_t code[$];
    pb_line_addr_t pool[$];
    pb_line_addr_t lines[$];
    logic [31:0] counts[pb_regs_map_pkg::FABRIC_COUNT_EVENTS];
    logic [31:0] value;
    longint expected_data[NUM_BANKS];
    longint expected_tag[NUM_BANKS];
    longint expected_bad[NUM_BANKS];
    longint reports;
    longint wb_level;
    longint cycles;
    bit on[NUM_CORES];
    bit off[NUM_CORES];
    longint stray_reports;
    longint count_before;
    longint id_before;
    int stray_comps;
    int stray_reads;
    cfg.req_ready_pct = 60 + $urandom_range(30);
    cfg.dout_ready_pct = 20 + $urandom_range(20);
    cfg.rsp_ready_pct = 60 + $urandom_range(30);
    cfg.comp_latency_max = 80;
    cfg.ext_rate = 30;
    cfg.grant_dirty_pct = 0;
    boot();
    if (!error_find_rams()) return;
    watch_fabric();
    error_count_clear('0);
    clear_port_counts();
    port_counting = 1;
    $display("[test] cycle %0d: counters cleared, counting at the fabric port", env.cycle);

    // Four cores on a small pool with Cbo operations and snoops from another agent
    graph = new(code_base, 16, 8, 512);
    graph.lines(code);
    data_pool(16, 20, code, 10, pool);
    cfg.ext_pool = pool;
    foreach (env.cores[core]) begin
      pb_line_addr_t trace[$];
      graph.make_program(3 + core, 3000, trace);
      env.cores[core].start_trace(trace, trace.size());
      env.cores[core].start_data(pool, 1500, 150);
      env.cores[core].cbo_pct = 8;
      env.cores[core].evict_pct = 10;
    end
    run_for(15000);
    drain();
    cfg.ext_rate = 0;
    env.report_progress("drained");
    check_no_errors();

    // Stream prefetches that read memory: the head lines keep their pointers in the L2, and the
    // lines after them are flushed out of the cluster
    bring_up_streaming(1);
    conflict_lines(24, pb_top_addr(code_base, 7), lines);
    cfg.miss_think_max = 2;
    run_passes(0, lines, 2);
    cfg.miss_think_min = PROMOTE_THINK;
    cfg.miss_think_max = PROMOTE_THINK;
    foreach (off[core]) begin
      on[core] = 1;
      off[core] = 0;
    end
    for (int round = 0; round < 2; round++) begin
      program_ctrl(on, off, 1);
      for (int i = 0; i < 2; i++) begin
        env.cores[1].push_op(OP_STORE, lines[i]);
        env.cores[1].push_op(OP_EVICT, lines[i]);
      end
      for (int i = 2; i < 10; i++) env.cores[1].push_op(OP_CBO_FLUSH, lines[i]);
      env.wait_quiet(100000);
      program_ctrl(on, on, 1);
      run_passes(0, lines, 1);
    end
    program_ctrl(off, off, 0);
    cfg.miss_think_min = 0;
    cfg.miss_think_max = 0;
    env.wait_quiet(20000);
    $display("[test] cycle %0d: %0d demand reads and %0d prefetch reads seen", env.cycle,
             port_reads, port_prefetches);

    // The WB_LINES level adds nothing while the buffer is empty
    apb.read(pb_regs_map_pkg::FABRIC_COUNT_BASE + APB_ADDR_W'(4 * pb_regs_map_pkg::FABRIC_COUNT_WB_LINES),
             value);
    wb_level = longint'(value);
    env.wait_cycles(200);
    apb.read(pb_regs_map_pkg::FABRIC_COUNT_BASE + APB_ADDR_W'(4 * pb_regs_map_pkg::FABRIC_COUNT_WB_LINES),
             value);
    if (longint'(value) != wb_level)
      fail($sformatf("WB_LINES went from %0d to %0d with the buffer empty", wb_level, value));

    // Read data and completions for no live transaction, one at a time, then a completion and a
    // line of read data in the same cycles. Each is reported and counted once, read data at its beat 1.
    stray_comps = 3;
    stray_reads = 2;
    stray_reports = 0;
    for (int i = 0; i < stray_comps + stray_reads + 1; i++) begin
      longint reports_now;
      longint ids_now;
      longint expected_now;
      string kind;
      error_stray_counts(count_before, id_before);
      if (i < stray_comps || i == stray_comps + stray_reads) stray_completion(i % NUM_BANKS, i + 1);
      if (i >= stray_comps) stray_read_data((i + 1) % NUM_BANKS, i + 4);
      env.wait_quiet(20000);
      env.wait_cycles(REPORT_WAIT);
      error_stray_counts(reports_now, ids_now);
      reports_now -= count_before;
      ids_now -= id_before;
      if (i < stray_comps) kind = "a stray completion";
      else if (i < stray_comps + stray_reads) kind = "a line of stray read data";
      else kind = "a stray completion and a line of stray read data";
      expected_now = i == stray_comps + stray_reads ? 2 : 1;
      $display("[test] cycle %0d: stray transfer %0d, %s: %0d reports and %0d FABRIC_ID_ERROR events, %0d expected",
               env.cycle, i, kind, reports_now, ids_now, expected_now);
      if (reports_now != expected_now)
        fail($sformatf("ERR_COUNT rose by %0d for %s, expected %0d", reports_now, kind, expected_now));
      if (ids_now != expected_now)
        fail($sformatf("FABRIC_ID_ERROR rose by %0d for %s, expected %0d", ids_now, kind, expected_now));
      stray_reports += expected_now;
    end
    if (env.fabric.stray_acks.size() != 0) fail("stray read data got no CompAck");

    // Errors in every bank: single-bit data errors read a number of times, tag and data
    // errors in some banks
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pb_line_addr_t line;
      int reads;
      expected_data[bank] = 0;
      expected_tag[bank] = 0;
      expected_bad[bank] = 0;
      line = pb_top_line_at(9, 100 + bank, bank);
      error_place(line, 1 + bank);
      error_flip_data(bank, 100 + bank, 1 + bank, bank % 2, bank % 4, 1, $urandom_range(GRANULE_W - 1));
      reads = 1 + bank % 3;
      for (int read = 0; read < reads; read++) error_fetch((read + 1) % NUM_CORES, line);
      expected_data[bank] += longint'(reads);
      if (bank % 3 == 0) begin
        line = pb_top_line_at(10, 110 + bank, bank);
        error_place(line, 2 + bank);
        error_flip_tag(bank, 110 + bank, 2 + bank, 1);
        error_fetch(1, line);
        expected_tag[bank]++;
      end
      if (bank % 4 == 2) begin
        line = pb_top_line_at(11, 120 + bank, bank);
        error_place(line, 3 + bank);
        env.ref_model.damaged_set[120 + bank] = 1;
        error_flip_data(bank, 120 + bank, 3 + bank, 0, 1, 2);
        error_fetch(2, line);
        expected_bad[bank]++;
      end
    end
    env.wait_cycles(REPORT_WAIT);

    // Bank counters
    reports = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      expect_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_DATA_CORRECTED, expected_data[bank], "DATA_CORRECTED");
      expect_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_TAG_CORRECTED, expected_tag[bank], "TAG_CORRECTED");
      expect_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_UNCORRECTABLE, expected_bad[bank], "UNCORRECTABLE");
      expect_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_FILL, port_fills[bank], "FILL");
      expect_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_EXT_SNOOP, port_bank_snoops[bank], "EXT_SNOOP");
      begin
        longint full_cycles;
        error_bank_count(bank, pb_regs_map_pkg::BANK_COUNT_MSHR_FULL, full_cycles);
        if (full_cycles > port_cycles)
          fail($sformatf("bank %0d MSHR_FULL %0d above the %0d cycles counted", bank, full_cycles, port_cycles));
      end
      reports += expected_data[bank] + expected_tag[bank] + expected_bad[bank];
      $display("[test] bank %0d: %0d corrected data, %0d corrected tag, %0d uncorrectable, %0d fills, %0d snoops expected",
               bank, expected_data[bank], expected_tag[bank], expected_bad[bank], port_fills[bank],
               port_bank_snoops[bank]);
    end

    // Fabric interface counters
    port_counting = 0;
    cycles = port_cycles;
    for (int e = 0; e < pb_regs_map_pkg::FABRIC_COUNT_EVENTS; e++) begin
      apb.read(pb_regs_map_pkg::FABRIC_COUNT_BASE + APB_ADDR_W'(4 * e), counts[e]);
    end
    $display("[test] fabric counters: read %0d, prefetch %0d, CMO %0d, write %0d, evict %0d, aged %0d, snoop %0d, snoop data %0d, ID errors %0d, WB lines %0d",
             counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6], counts[7],
             counts[8], counts[9]);
    $display("[test] at the port: read %0d, prefetch %0d, CMO %0d, write %0d, evict %0d, snoop %0d, snoop data %0d, strays %0d and %0d, WB line cycles at least %0d in %0d cycles",
             port_reads, port_prefetches, port_cmos, port_writes, port_evicts, port_snoops,
             port_snoop_data, stray_comps, stray_reads, port_wb_cycles, cycles);
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_READ]) != port_reads)
      fail($sformatf("REQ_READ %0d, %0d demand reads sent", counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_READ], port_reads));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_PREFETCH]) != port_prefetches)
      fail($sformatf("REQ_PREFETCH %0d, %0d prefetch reads sent", counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_PREFETCH], port_prefetches));
    if (port_prefetches == 0) fail("no prefetch read reached the fabric");
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_CMO]) != port_cmos)
      fail($sformatf("REQ_CMO %0d, %0d maintenance requests sent", counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_CMO], port_cmos));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_WRITE]) != port_writes)
      fail($sformatf("REQ_WRITE %0d, %0d writes sent", counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_WRITE], port_writes));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_EVICT]) != port_evicts)
      fail($sformatf("REQ_EVICT %0d, %0d Evicts sent", counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_EVICT], port_evicts));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_AGED]) > port_prefetches + port_writes + port_evicts)
      fail($sformatf("REQ_AGED %0d above the prefetch reads and writebacks sent", counts[pb_regs_map_pkg::FABRIC_COUNT_REQ_AGED]));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_SNOOP]) != port_snoops)
      fail($sformatf("SNOOP %0d, %0d snoops taken", counts[pb_regs_map_pkg::FABRIC_COUNT_SNOOP], port_snoops));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_SNOOP_DATA]) != port_snoop_data)
      fail($sformatf("SNOOP_DATA %0d, %0d snoop responses with data", counts[pb_regs_map_pkg::FABRIC_COUNT_SNOOP_DATA], port_snoop_data));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_SNOOP_UNIQUE]) != port_snoop_unique)
      fail($sformatf("SNOOP_UNIQUE %0d, %0d SnoopUnique taken", counts[pb_regs_map_pkg::FABRIC_COUNT_SNOOP_UNIQUE], port_snoop_unique));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_WB_FULL]) * WB_LINES
        > longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_WB_LINES]))
      fail($sformatf("WB_FULL %0d above WB_LINES %0d over the buffer size", counts[pb_regs_map_pkg::FABRIC_COUNT_WB_FULL],
                     counts[pb_regs_map_pkg::FABRIC_COUNT_WB_LINES]));
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_FABRIC_ID_ERROR]) != stray_reports) begin
      fail($sformatf("FABRIC_ID_ERROR %0d, expected %0d for the stray transfers",
                     counts[pb_regs_map_pkg::FABRIC_COUNT_FABRIC_ID_ERROR], stray_reports));
    end
    if (longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_WB_LINES]) < port_wb_cycles
        || longint'(counts[pb_regs_map_pkg::FABRIC_COUNT_WB_LINES]) > longint'(WB_LINES) * cycles) begin
      fail($sformatf("WB_LINES %0d outside %0d to %0d", counts[pb_regs_map_pkg::FABRIC_COUNT_WB_LINES],
                     port_wb_cycles, longint'(WB_LINES) * cycles));
    end
    if (port_writes == 0 || port_evicts == 0 || port_cmos == 0 || port_snoop_data == 0)
      fail("the traffic made no write, Evict, maintenance request or snoop data");

    // Expect one report in ERR_COUNT for each error read, each stray completion and each line
    // of stray read data
    reports += stray_reports;
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, value);
    $display("[test] ERR_COUNT %0d, %0d reports expected", value, reports);
    if (longint'(value) != reports) fail($sformatf("ERR_COUNT %0d, expected %0d", value, reports));
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, value);
    if (value != 32'h0000_0132)
      fail($sformatf("ERR_IRQ_STATUS %08h, expected TAG_SINGLE, DATA_SINGLE, DATA_DOUBLE and FABRIC_ID", value));

    // Counter clear
    error_count_clear('0);
    env.wait_cycles(4);
    for (int e = 0; e < pb_regs_map_pkg::FABRIC_COUNT_EVENTS; e++) begin
      apb.read(pb_regs_map_pkg::FABRIC_COUNT_BASE + APB_ADDR_W'(4 * e), counts[e]);
      if (counts[e] != 0) fail($sformatf("fabric counter %0d reads %0d after COUNT_CLEAR", e, counts[e]));
    end
    expect_bank_count(0, pb_regs_map_pkg::BANK_COUNT_DATA_CORRECTED, 0, "DATA_CORRECTED after COUNT_CLEAR");
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, value);
    if (value != 0) fail($sformatf("ERR_COUNT %0d after COUNT_CLEAR", value));
  endtask
