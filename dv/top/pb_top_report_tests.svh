  // Report and reset cut tests of the top-level testbench, part of pb_top_tests

  // Cycles an armed cut may wait for its transfer
  localparam int CUT_BOUND = 20000;
  // Log ways of a two-way log, way 15 and then way 14
  localparam logic [31:0] LOG_WAYS_BOTH = 32'h0000_c000;
  localparam logic [31:0] LOG_WAY_FIRST = 32'h0000_8000;
  localparam logic [31:0] LOG_WAY_SECOND = 32'h0000_4000;
  // The only way the poisoned fills may take, so that their records name it
  localparam int POISON_WAY = 6;

  typedef struct {
    pb_top_cut_e kind;
    int after;
    bit write;
    int core;
    pb_top_op_e op;
    string what;
  } cut_case_t;

  // Lines for misses that no other test step touches
  int report_next_line;

  // Tests of this group
  function bit report_test(string test_name);
    return test_name inside {"tc_way_mask_report_once", "tc_poison_fill_once",
                             "tc_reset_cuts_transfers"};
  endfunction

  // Dispatch within the group
  task run_report_test();
    case (name)
      "tc_way_mask_report_once": way_mask_report_once();
      "tc_poison_fill_once": poison_fill_once();
      "tc_reset_cuts_transfers": reset_cuts_transfers();
      default: fail($sformatf("no report test named %s", name));
    endcase
  endtask

  // Next fresh line, spread over sets and banks
  function pb_line_addr_t report_line();
    pb_line_addr_t line;
    line = pb_top_line_at(20 + report_next_line / 64, 40 + report_next_line % 64,
                          report_next_line % NUM_BANKS);
    report_next_line++;
    return line;
  endfunction

  // Fabric reads of a line so far
  function int fabric_reads(pb_line_addr_t line);
    return env.fabric.read_times.exists(line) ? env.fabric.read_times[line].size() : 0;
  endfunction

  // CFG_STATUS with every log share empty and the given way mask checks set
  task expect_cfg_status(logic [NUM_CORES-1:0] empty, string what);
    logic [31:0] value;
    logic [31:0] expected;
    expected = '0;
    expected[pb_regs_map_pkg::CFG_STATUS_LOG_SHARE_BAD_LSB+:NUM_CORES] = '1;
    expected[pb_regs_map_pkg::CFG_STATUS_WAY_MASK_EMPTY_LSB+:NUM_CORES] = empty;
    apb.read(pb_regs_map_pkg::REG_CFG_STATUS, value);
    $display("[test] cycle %0d: %s: CFG_STATUS %08h", env.cycle, what, value);
    if (value != expected)
      fail($sformatf("%s: CFG_STATUS %08h, expected %08h", what, value, expected));
  endtask

  // One WAY_MASK report of a core, recorded whole and raising the enabled interrupt
  task way_mask_expect_report(int core, string what);
    env.wait_cycles(REPORT_WAIT);
    errors_expected++;
    kinds_expected[int'(ERR_WAY_MASK)] = 1'b1;
    expect_log(1, 0, what);
    expect_record(ERR_WAY_MASK, 0, core, 0, 0, '0, 1, 1, 1, what);
    expect_irq(1, what);
    report_resync();
  endtask

  task way_mask_expect_quiet(string what);
    env.wait_cycles(REPORT_WAIT);
    expect_log(0, 0, what);
    report_resync();
  endtask

  // Take the count and kinds as they read now and release the record, so that a wrong step
  // does not carry into the checks of the next one
  task report_resync();
    logic [31:0] value;
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, value);
    errors_expected = longint'(value);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, value);
    kinds_expected = value;
    error_release(1);
  endtask

  // Resize the logs and check the count of log ways
  task way_mask_resize(pb_maint_op_e op, int ways);
    logic [31:0] value;
    apb.maint(op);
    apb.read(pb_regs_map_pkg::REG_LOG_STATUS, value);
    $display("[test] cycle %0d: %s done, LOG_STATUS %08h", env.cycle, op.name(), value);
    if (int'(value[pb_regs_map_pkg::LOG_STATUS_WAYS_LSB+:pb_regs_map_pkg::LOG_STATUS_WAYS_W]) != ways)
      fail($sformatf("LOG_STATUS.WAYS reads %0d after %s, expected %0d", value[1:0], op.name(), ways));
  endtask

  // Misses of one core under the condition: read from memory, kept in the L2, and neither
  // reported nor raising the interrupt after its status bit is cleared
  task way_mask_misses(int core, pb_top_op_e ops[$], string what);
    pb_line_addr_t lines[$];
    int reads[$];
    int rises;
    int reader;
    reader = core == 0 ? 1 : 0;

    // Clear the status, so that a report of the misses shows in it
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, ALL_KINDS);
    kinds_expected = '0;
    expect_irq(0, $sformatf("%s, status cleared", what));
    rises = irq_rises;

    // Send the misses
    foreach (ops[i]) begin
      lines.push_back(report_line());
      reads.push_back(fabric_reads(lines[i]));
      env.cores[core].push_op(ops[i], lines[i]);
    end
    env.wait_quiet(20000);
    foreach (lines[i]) begin
      if (fabric_reads(lines[i]) != reads[i] + 1)
        fail($sformatf("%s: %s of line %0h read the fabric %0d times, expected once", what,
                       ops[i].name(), lines[i], fabric_reads(lines[i]) - reads[i]));
    end
    expect_irq_held(0, 100, what);
    if (irq_rises != rises) fail($sformatf("%s: o_irq rose %0d times", what, irq_rises - rises));
    way_mask_expect_quiet(what);

    // Read the lines from another core, which must hit in the L2
    foreach (lines[i]) begin
      reads[i] = fabric_reads(lines[i]);
      env.cores[reader].push_op(OP_LOAD, lines[i]);
    end
    env.wait_quiet(20000);
    foreach (lines[i]) begin
      if (fabric_reads(lines[i]) != reads[i])
        fail($sformatf("%s: line %0h was not kept in the L2, core %0d read it from the fabric", what,
                       lines[i], reader));
    end
    $display("[test] cycle %0d: %s: %0d misses of core %0d read from memory and kept in the L2",
             env.cycle, what, lines.size(), core);
  endtask

  // Way mask check of core 2, with and without log ways
  task way_mask_report_once();
    pb_top_op_e loads[$];
    pb_top_op_e mixed[$];
    logic [31:0] enable;
    loads = {OP_LOAD, OP_LOAD, OP_LOAD};
    mixed = {OP_LOAD, OP_STORE, OP_FETCH};
    boot();
    watch_irq();
    errors_expected = 0;
    kinds_expected = '0;
    report_next_line = 0;
    enable = '0;
    enable[pb_regs_map_pkg::ERR_IRQ_ENABLE_WAY_MASK_LSB] = 1'b1;
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_ENABLE, enable);
    expect_log(0, 0, "after reset");
    expect_cfg_status('0, "after reset");

    // Mask of zero without log ways: one report, and none for the misses
    error_way_mask(2, 0);
    way_mask_expect_report(2, "mask of core 2 written zero");
    expect_cfg_status(4'b0100, "mask of core 2 zero");
    way_mask_misses(2, loads, "three ReadShared misses of core 2");
    error_way_mask(2, 0);
    way_mask_expect_quiet("mask of core 2 written zero again");
    way_mask_misses(2, mixed, "load, store and fetch misses of core 2");

    // End the condition and start it anew
    error_way_mask(2, ALL_WAYS);
    way_mask_expect_quiet("mask of core 2 set to every way");
    expect_cfg_status('0, "mask of core 2 full");
    error_way_mask(2, 0);
    way_mask_expect_report(2, "mask of core 2 zero again after a full mask");
    way_mask_misses(2, loads, "misses of core 2 after the new report");
    error_way_mask(2, ALL_WAYS);
    way_mask_expect_quiet("mask of core 2 full again");

    // Two log ways and a mask that names only them
    way_mask_resize(MAINT_GROW_LOG, 1);
    way_mask_resize(MAINT_GROW_LOG, 2);
    way_mask_expect_quiet("logs grown to two ways under full masks");
    expect_cfg_status('0, "two log ways, full masks");
    error_way_mask(2, LOG_WAYS_BOTH);
    way_mask_expect_report(2, "mask of core 2 on ways 15 and 14, both log ways");
    expect_cfg_status(4'b0100, "mask of core 2 on the log ways");
    way_mask_misses(2, mixed, "misses of core 2 with a mask of log ways");
    error_way_mask(2, LOG_WAY_FIRST);
    way_mask_expect_quiet("mask of core 2 moved to way 15 alone");
    error_way_mask(2, LOG_WAYS_BOTH);
    way_mask_expect_quiet("mask of core 2 back on ways 15 and 14");
    expect_cfg_status(4'b0100, "mask of core 2 still on the log ways");

    // A shrink gives way 14 back and ends the condition, and the grow that takes it starts it
    way_mask_resize(MAINT_SHRINK_LOG, 1);
    way_mask_expect_quiet("log shrunk to way 15, mask of core 2 on ways 15 and 14");
    expect_cfg_status('0, "way 14 of the mask is a normal way");
    way_mask_misses(2, loads, "misses of core 2 with way 14 normal");
    way_mask_resize(MAINT_GROW_LOG, 2);
    way_mask_expect_report(2, "GROW_LOG turns way 14 of the mask of core 2 into a log way");
    expect_cfg_status(4'b0100, "mask of core 2 on the log ways after the grow");
    way_mask_misses(2, mixed, "misses of core 2 after the grow");

    // A mask write that ends the condition, and one that starts it again
    error_way_mask(2, LOG_WAY_SECOND | 32'h1);
    way_mask_expect_quiet("mask of core 2 on way 14 and way 0");
    expect_cfg_status('0, "mask of core 2 with way 0");
    error_way_mask(2, LOG_WAY_SECOND);
    way_mask_expect_report(2, "mask of core 2 on way 14 alone");
    expect_cfg_status(4'b0100, "mask of core 2 on way 14");
    way_mask_misses(2, loads, "misses of core 2 with a mask of way 14");

    // Another core's condition is its own
    error_way_mask(0, LOG_WAY_FIRST);
    way_mask_expect_report(0, "mask of core 0 on way 15");
    expect_cfg_status(4'b0101, "masks of cores 0 and 2 on log ways");
    way_mask_misses(0, loads, "misses of core 0 with a mask of way 15");
    error_way_mask(0, ALL_WAYS);
    error_way_mask(2, ALL_WAYS);
    way_mask_expect_quiet("every mask full");
    expect_cfg_status('0, "every mask full");
    $display("[test] cycle %0d: %0d WAY_MASK reports, one for each start of the condition",
             env.cycle, errors_expected);
  endtask

  // Put chosen poison into a line's memory value
  function void poison_memory(pb_line_addr_t line, logic [GRANULES_PER_LINE-1:0] poison);
    pb_line_t value;
    value = env.fabric.memory_value(line);
    value.poison = poison;
    env.fabric.mem[line] = value;
    env.ref_model.add_version(line, value, env.cycle, "poisoned memory");
  endfunction

  // The line as the core received it, poison included
  function logic [GRANULES_PER_LINE-1:0] poison_seen(int core, pb_top_op_e op, pb_line_addr_t line);
    if (op == OP_FETCH) return env.cores[core].last_fetch.exists(line) ?
        env.cores[core].last_fetch[line].poison : '0;
    return env.cores[core].l1d_value.exists(line) ? env.cores[core].l1d_value[line].poison : '0;
  endfunction

  // A read by core 0 of the stored poison, which reports nothing
  task poison_read_back(pb_line_addr_t line, string what);
    env.cores[0].push_op(OP_FETCH, line);
    env.wait_quiet(20000);
    if (env.cores[0].last_fetch[line].poison != env.ref_model.current(line).poison) begin
      fail($sformatf("%s: core 0 read line %0h back with poison %08b, expected %08b", what, line,
                     env.cores[0].last_fetch[line].poison, env.ref_model.current(line).poison));
    end
    way_mask_expect_quiet($sformatf("%s, read back", what));
  endtask

  // One fill with chosen poison: the core gets the poison and one report is recorded whole
  task poison_fill_line(int core, pb_top_op_e op, logic [GRANULES_PER_LINE-1:0] poison,
                        int beat_gap, string what);
    pb_line_addr_t line;
    line = report_line();
    cfg.beat_gap_max = beat_gap;
    poison_memory(line, poison);
    $display("[test] cycle %0d: %s: line %0h, poison %08b", env.cycle, what, line, poison);
    env.cores[core].push_op(op, line);
    env.wait_quiet(20000);
    env.wait_cycles(REPORT_WAIT);
    if (fabric_reads(line) != 1) fail($sformatf("%s: line %0h read %0d times", what, line, fabric_reads(line)));
    if (op != OP_STORE && poison_seen(core, op, line) != poison)
      fail($sformatf("%s: core %0d got poison %08b, expected %08b", what, core,
                     poison_seen(core, op, line), poison));
    errors_expected++;
    kinds_expected[int'(ERR_POISON_FILL)] = 1'b1;
    expect_log(1, 0, what);
    expect_record(ERR_POISON_FILL, int'(pb_addr_bank(line)), 0, int'(pb_addr_set(line)), POISON_WAY,
                  line, 1, 0, 1, what);
    report_resync();
    poison_read_back(line, what);
  endtask

  // Two poisoned lines filled back to back: two reports, the second counted with OVERFLOW
  task poison_fill_pair(logic [GRANULES_PER_LINE-1:0] first_poison,
                        logic [GRANULES_PER_LINE-1:0] second_poison, string what);
    pb_line_addr_t lines[2];
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    pb_line_addr_t recorded;
    bit named;
    lines[0] = report_line();
    lines[1] = report_line();
    cfg.beat_gap_max = 0;
    cfg.read_latency_min = 30;
    cfg.read_latency_max = 30;
    poison_memory(lines[0], first_poison);
    poison_memory(lines[1], second_poison);
    env.cores[1].push_op(OP_LOAD, lines[0]);
    env.cores[1].push_op(OP_LOAD, lines[1]);
    env.wait_quiet(20000);
    env.wait_cycles(REPORT_WAIT);
    cfg.read_latency_min = 20;
    cfg.read_latency_max = 70;
    foreach (lines[i]) begin
      if (poison_seen(1, OP_LOAD, lines[i]) != (i == 0 ? first_poison : second_poison))
        fail($sformatf("%s: core 1 got poison %08b for line %0h", what, poison_seen(1, OP_LOAD, lines[i]),
                       lines[i]));
    end
    errors_expected += 2;
    expect_log(1, 1, what);
    expect_record(ERR_POISON_FILL, 0, 0, 0, 0, '0, 0, 0, 0, what);

    // The record names one of the two lines and its place
    apb.read(pb_regs_map_pkg::REG_ERR_INFO, info);
    apb.read(pb_regs_map_pkg::REG_ERR_ADDR_LO, addr_lo);
    apb.read(pb_regs_map_pkg::REG_ERR_ADDR_HI, addr_hi);
    recorded = pb_line_addr_t'({addr_hi[7:0], addr_lo});
    named = 0;
    foreach (lines[i]) begin
      if (recorded == lines[i]
          && int'(info[pb_regs_map_pkg::ERR_INFO_BANK_LSB+:pb_regs_map_pkg::ERR_INFO_BANK_W]) == int'(pb_addr_bank(lines[i]))
          && int'(info[pb_regs_map_pkg::ERR_INFO_SET_LSB+:pb_regs_map_pkg::ERR_INFO_SET_W]) == int'(pb_addr_set(lines[i]))
          && int'(info[pb_regs_map_pkg::ERR_INFO_WAY_LSB+:pb_regs_map_pkg::ERR_INFO_WAY_W]) == POISON_WAY)
        named = 1;
    end
    if (!named)
      fail($sformatf("%s: record ERR_INFO %08h of line %0h names neither %0h nor %0h", what, info,
                     recorded, lines[0], lines[1]));
    report_resync();
    foreach (lines[i]) poison_read_back(lines[i], $sformatf("%s, line %0d", what, i));
  endtask

  // POISON_FILL once per fill, whichever beats carry the poison
  task poison_fill_once();
    boot();
    errors_expected = 0;
    kinds_expected = '0;
    report_next_line = 0;
    error_way_mask(1, 32'(1) << POISON_WAY);
    error_way_mask(3, 32'(1) << POISON_WAY);
    expect_log(0, 0, "after reset");

    // Granule 0 of both beats, the beats back to back and then apart
    poison_fill_line(1, OP_LOAD, 8'b0001_0001, 0, "ReadShared fill, both beats, no gap");
    poison_fill_line(1, OP_LOAD, 8'b0001_0001, 8, "ReadShared fill, both beats, beats apart");

    // One beat only
    poison_fill_line(1, OP_LOAD, 8'b0000_0001, 2, "ReadShared fill, beat 0 only");
    poison_fill_line(1, OP_LOAD, 8'b0001_0000, 2, "ReadShared fill, beat 1 only");

    // Fetch and ReadUnique fills
    poison_fill_line(3, OP_FETCH, 8'b1111_1111, 0, "fetch fill, every granule");
    poison_fill_line(3, OP_FETCH, 8'b1010_0000, 4, "fetch fill, two granules of beat 1");
    poison_fill_line(1, OP_STORE, 8'b0100_0010, 2, "ReadUnique fill, a granule of each beat");

    // Two lines back to back, then again after the release
    poison_fill_pair(8'b0001_0001, 8'b0001_0000, "two fills back to back");
    poison_fill_pair(8'b0000_0001, 8'b0001_0001, "two more fills back to back");
    $display("[test] cycle %0d: %0d POISON_FILL reports, one for each poisoned fill", env.cycle,
             errors_expected);
  endtask

  // Every transfer of the ports that a reset with the pin can cut half way
  function void reset_cut_cases(ref cut_case_t cases[$]);
    cut_case_t entry;
    string access_name[2];
    access_name[0] = "read of ID";
    access_name[1] = "write of WAY_MASK 1";
    cases.delete();
    for (int write = 0; write < 2; write++) begin
      for (int after = 1; after <= 3; after++) begin
        entry.kind = CUT_APB;
        entry.after = after;
        entry.write = write[0];
        entry.core = 0;
        entry.op = OP_LOAD;
        entry.what = $sformatf("APB %s, %0d of its cycles sampled", access_name[write], after);
        cases.push_back(entry);
      end
    end
    entry.after = 1;
    entry.write = 0;
    entry.kind = CUT_SNOOP_ANSWER;
    entry.core = 1;
    entry.op = OP_LOAD;
    entry.what = "core 1 SnoopShared answer after beat 0";
    cases.push_back(entry);
    entry.op = OP_STORE;
    entry.what = "core 1 SnoopInvalidateD answer after beat 0";
    cases.push_back(entry);
    entry.kind = CUT_WRITEBACK;
    entry.core = 3;
    entry.op = OP_EVICT;
    entry.what = "core 3 WriteBack after beat 0";
    cases.push_back(entry);
    entry.kind = CUT_READ_DATA;
    entry.core = 0;
    entry.op = OP_LOAD;
    entry.what = "fabric read data of a load after beat 0";
    cases.push_back(entry);
    entry.core = 2;
    entry.op = OP_FETCH;
    entry.what = "fabric read data of a fetch after beat 0, beats apart";
    cases.push_back(entry);
    entry.kind = CUT_SNOOP_HELD;
    entry.after = 1;
    entry.core = 1;
    entry.what = "fabric snoop held without ready behind busy snoops";
    cases.push_back(entry);
    entry.after = 3;
    entry.core = -1;
    entry.what = "fabric snoop held without ready in the walk";
    cases.push_back(entry);
    entry.kind = CUT_COMP_HELD;
    entry.what = "fabric completion held without ready in the walk";
    cases.push_back(entry);
  endfunction

  // Wait just past the edge that the step of the models has taken
  task report_after_edge();
    @(posedge env.core_vif.i_clk);
    #1;
  endtask

  task reset_cut_wait(output bit fired);
    for (int waited = 0; waited < CUT_BOUND && !env.cut_fired; waited++) report_after_edge();
    fired = env.cut_fired;
  endtask

  // Lines that core 1 holds modified, all in one bank
  task reset_cut_modify(int core, int count, ref pb_line_addr_t lines[$]);
    lines.delete();
    for (int i = 0; i < count; i++) begin
      lines.push_back(pb_top_line_at(30 + i, 60 + report_next_line++, 0));
      env.cores[core].push_op(OP_STORE, lines[i]);
    end
    env.wait_quiet(20000);
    foreach (lines[i]) begin
      if (env.cores[core].l1d_state_of(lines[i]) != MESI_M)
        fail($sformatf("core %0d does not hold line %0h modified", core, lines[i]));
    end
  endtask

  // Set up one case and arm its cut; return once the cut is taken or the bound has passed
  task reset_cut_start(cut_case_t entry, output bit fired);
    pb_line_addr_t lines[$];
    logic [31:0] value;
    bit slverr;
    fired = 0;
    case (entry.kind)
      CUT_APB: begin
        env.arm_cut(CUT_APB, 0, entry.after);
        if (entry.write) begin
          apb.access(1'b1, pb_regs_map_pkg::REG_WAY_MASK + APB_ADDR_W'(pb_regs_map_pkg::WAY_MASK_STRIDE),
                     32'h0000_00f0, value, slverr);
        end else begin
          apb.access(1'b0, pb_regs_map_pkg::REG_ID, '0, value, slverr);
        end
        if (!apb.last_cut) fail($sformatf("%s: the access ended without a cut", entry.what));
      end
      CUT_SNOOP_ANSWER: begin
        reset_cut_modify(1, 1, lines);
        env.arm_cut(CUT_SNOOP_ANSWER, 1, 1);
        env.cores[2].push_op(entry.op, lines[0]);
      end
      CUT_WRITEBACK: begin
        reset_cut_modify(3, 1, lines);
        env.arm_cut(CUT_WRITEBACK, 3, 1);
        env.cores[3].push_op(OP_EVICT, lines[0]);
      end
      CUT_READ_DATA: begin
        cfg.beat_gap_max = entry.op == OP_FETCH ? 6 : 0;
        env.arm_cut(CUT_READ_DATA, 0, 1);
        env.cores[entry.core].push_op(entry.op, report_line());
      end
      CUT_SNOOP_HELD: begin
        if (entry.core >= 0) begin
          // SnoopUniques to lines of one bank that one core answers slowly
          reset_cut_modify(entry.core, 8, lines);
          cfg.snoop_delay_max = 400;
          cfg.ext_outstanding_max = 8;
          env.arm_cut(CUT_SNOOP_HELD, 0, entry.after);
          foreach (lines[i]) env.fabric.ask_ext(lines[i], 1'b1);
        end else begin
          // A snoop for a line the block does not hold, offered as the walk starts
          env.reset_dut(2);
          cfg.ext_spurious_pct = 100;
          env.arm_cut(CUT_SNOOP_HELD, 0, entry.after);
          env.fabric.ask_ext(report_line(), 1'b0);
        end
      end
      default: begin
        env.reset_dut(2);
        env.arm_cut(CUT_COMP_HELD, 0, entry.after);
        stray_completion(0, 5);
      end
    endcase
    reset_cut_wait(fired);
    cfg.snoop_delay_max = 6;
    cfg.ext_outstanding_max = 4;
    cfg.ext_spurious_pct = 10;
    cfg.beat_gap_max = 2;
  endtask

  // Hold the pin low for some edges after the cut, then check the block's first cycles out of
  // reset: an APB read in the first cycle and each core's first requests right after its
  // first credits, then their answers and an empty error log
  task reset_cut_release(cut_case_t entry, int low, int index);
    logic [31:0] value;
    bit slverr;
    #1;
    foreach (env.cores[core]) begin
      env.cores[core].op_q.delete();
      env.cores[core].push_op(OP_FETCH, pb_top_addr(code_base, 64 * index + core));
      env.cores[core].push_op(OP_LOAD, pb_top_addr(data_base, 64 * index + core));
    end
    while (env.cycle < env.cut_cycle + longint'(low)) report_after_edge();
    env.core_vif.i_rst_n <= 1'b1;

    // The edge that samples the pin high; the access starts in the first cycle out of reset
    @(posedge env.core_vif.i_clk);
    apb.access(1'b0, pb_regs_map_pkg::REG_ID, '0, value, slverr, 1'b1);
    if (slverr || value != pb_regs_map_pkg::ID_RESET || apb.last_cut)
      fail($sformatf("%s: ID read in the first cycle after reset gave %08h%s", entry.what, value,
                     slverr ? " with PSLVERR" : ""));
    apb.wait_init();
    env.wait_credits();
    env.wait_quiet(20000);
    foreach (env.cores[core]) begin
      pb_top_core model;
      model = env.cores[core];
      if (model.first_fetch_sent != model.first_fetch_credit + 1
          || model.first_data_sent != model.first_data_credit + 1) begin
        fail($sformatf("%s: core %0d first fetch and data request in cycles %0d and %0d, first credits in %0d and %0d",
                       entry.what, core, model.first_fetch_sent, model.first_data_sent,
                       model.first_fetch_credit, model.first_data_credit));
      end
    end

    // Registers at their reset values and no error reported
    apb.read(pb_regs_map_pkg::REG_WAY_MASK + APB_ADDR_W'(pb_regs_map_pkg::WAY_MASK_STRIDE), value);
    if (value != pb_regs_map_pkg::WAY_MASK_RESET)
      fail($sformatf("%s: WAY_MASK 1 reads %08h after the reset", entry.what, value));
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, value);
    if (value != 0) fail($sformatf("%s: ERR_COUNT %0d after the reset and its traffic", entry.what, value));
    $display("[test] cycle %0d: %s: out of reset, first requests right after the first credits, answered",
             env.cycle, entry.what);
  endtask

  // A reset with the pin that every agent takes with it, cutting each kind of transfer in turn
  task reset_cuts_transfers();
    cut_case_t cases[$];
    boot();
    report_next_line = 0;
    reset_cut_cases(cases);
    foreach (cases[i]) begin
      bit fired;
      int low;
      low = 1 + i % 3;
      $display("[test] cycle %0d: case %0d, %s, pin low for %0d edges", env.cycle, i,
               cases[i].what, low);
      reset_cut_start(cases[i], fired);
      if (!fired) begin
        fail($sformatf("%s: the transfer to cut did not come within %0d cycles", cases[i].what,
                       CUT_BOUND));
        env.arm_cut(CUT_NONE);
        boot();
        continue;
      end
      $display("[test] cycle %0d: pin and agents reset at edge %0d", env.cycle, env.cut_cycle);
      reset_cut_release(cases[i], low, i);
    end
    $display("[test] cycle %0d: %0d cuts taken, %0d resets in all", env.cycle, cases.size(),
             env.resets);
  endtask
