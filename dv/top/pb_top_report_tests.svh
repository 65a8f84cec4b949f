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

  // Cycles the fabric holds the response channel while stray read data arrives
  localparam int RSP_HOLD_CYCLES = 300;
  // Cycles allowed for the owed CompAcks once the response channel opens
  localparam int COMP_ACK_BOUND = 1000;
  // Cycles allowed for a miss to reach the fabric
  localparam int REQUEST_BOUND = 2000;

  // A poisoned fill that meets a stray completion
  typedef struct {
    logic [GRANULES_PER_LINE-1:0] poison;
    bit beat;
    int offset;
    int gap;
    bit other_bank;
  } meet_case_t;

  // Transfers at the pins, with the edge that took them
  typedef enum {
    SEEN_DIN,
    SEEN_COMP,
    SEEN_COMP_ACK,
    SEEN_ANSWER
  } transfer_kind_e;

  typedef struct {
    transfer_kind_e kind;
    int id;
    int beat;
    longint taken;
  } transfer_seen_t;

  transfer_seen_t transfers_seen[$];
  longint transfer_clock;
  bit transfers_watched;

  // Tests of this group
  function bit report_test(string test_name);
    return test_name inside {"tc_way_mask_report_once", "tc_poison_fill_once",
                             "tc_reset_cuts_transfers", "tc_poison_meets_stray",
                             "tc_stray_compacks_held"};
  endfunction

  // Dispatch within the group
  task run_report_test();
    case (name)
      "tc_way_mask_report_once": way_mask_report_once();
      "tc_poison_fill_once": poison_fill_once();
      "tc_reset_cuts_transfers": reset_cuts_transfers();
      "tc_poison_meets_stray": poison_meets_stray();
      "tc_stray_compacks_held": stray_compacks_held();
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

  // Record read data, completions, CompAcks and snoop answers as the pins take them
  task watch_transfers();
    if (transfers_watched) return;
    transfers_watched = 1;
    fork
      forever begin
        @(posedge env.fab_vif.i_clk);
        sample_transfers();
      end
    join_none
  endtask

  function void note_transfer(transfer_kind_e kind, int id, int beat);
    transfer_seen_t entry;
    entry.kind = kind;
    entry.id = id;
    entry.beat = beat;
    entry.taken = transfer_clock;
    transfers_seen.push_back(entry);
  endfunction

  function void sample_transfers();
    transfer_clock++;
    if (env.fab_vif.i_fab_din_valid && env.fab_vif.o_fab_din_ready)
      note_transfer(SEEN_DIN, int'(env.fab_vif.i_fab_din.id), int'(env.fab_vif.i_fab_din.beat));
    if (env.fab_vif.i_fab_comp_valid && env.fab_vif.o_fab_comp_ready)
      note_transfer(SEEN_COMP, int'(env.fab_vif.i_fab_comp.id), 0);
    if (env.fab_vif.o_fab_rsp_valid && env.fab_vif.i_fab_rsp_ready
        && env.fab_vif.o_fab_rsp.kind == FRSP_COMP_ACK)
      note_transfer(SEEN_COMP_ACK, int'(env.fab_vif.o_fab_rsp.id), 0);
    for (int core = 0; core < NUM_CORES; core++) begin
      if (env.core_vif.i_snoop_rsp_valid[core])
        note_transfer(SEEN_ANSWER, core, int'(env.core_vif.i_snoop_rsp[core].tag));
    end
  endfunction

  // Edge of the n-th transfer of a kind, ID and beat since the record was emptied, or -1
  function longint transfer_edge(transfer_kind_e kind, int id, int beat, int nth = 0);
    foreach (transfers_seen[i]) begin
      if (transfers_seen[i].kind == kind && transfers_seen[i].id == id && transfers_seen[i].beat == beat) begin
        if (nth == 0) return transfers_seen[i].taken;
        nth--;
      end
    end
    return -1;
  endfunction

  function int transfer_count(transfer_kind_e kind, int id = -1, int beat = -1);
    int count;
    count = 0;
    foreach (transfers_seen[i]) begin
      if (transfers_seen[i].kind == kind && (id < 0 || transfers_seen[i].id == id)
          && (beat < 0 || transfers_seen[i].beat == beat))
        count++;
    end
    return count;
  endfunction

  function pb_fab_id_t txn_id(int bank, int mshr, pb_txn_slot_e slot);
    pb_txn_id_t id;
    id.bank = pb_bank_t'(bank);
    id.mshr = pb_mshr_t'(mshr);
    id.slot = slot;
    return pb_fab_id_t'(id);
  endfunction

  // Start a case from an empty log: status bits, record and OVERFLOW cleared, the count and
  // FABRIC_ID_ERROR taken as they read now, and the transfer record emptied
  task meet_begin(string what, output longint ids_before);
    longint count;
    apb.write(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, ALL_KINDS);
    error_release(1);
    error_stray_counts(count, ids_before);
    errors_expected = count;
    kinds_expected = '0;
    transfers_seen.delete();
    $display("[test] cycle %0d: %s", env.cycle, what);
  endtask

  // Reports of one case: each counted, its kind seen, one recorded and the others with OVERFLOW
  task meet_expect(int reports, logic [31:0] kinds, int ids, longint ids_before, string what);
    longint count;
    longint ids_now;
    env.wait_cycles(REPORT_WAIT);
    errors_expected += longint'(reports);
    kinds_expected = kinds;
    expect_log(1, reports > 1, what);
    error_stray_counts(count, ids_now);
    if (ids_now - ids_before != longint'(ids))
      fail($sformatf("%s: FABRIC_ID_ERROR rose by %0d, expected %0d", what, ids_now - ids_before, ids));
  endtask

  // Kind of the record held now
  task recorded_kind(output int kind);
    logic [31:0] info;
    apb.read(pb_regs_map_pkg::REG_ERR_INFO, info);
    kind = int'(info[pb_regs_map_pkg::ERR_INFO_KIND_LSB+:pb_regs_map_pkg::ERR_INFO_KIND_W]);
  endtask

  // A ReadShared fill of core 1 poisoned as the case says, and a completion for a writeback
  // slot with no live transaction tied to one of its beats
  task meet_poison_fill(meet_case_t entry, string what);
    pb_line_addr_t line;
    pb_txn_id_t read_fields;
    pb_fab_id_t read_id;
    pb_fab_id_t comp_id;
    longint ids_before;
    longint beat_edge;
    longint comp_edge;
    int bank;
    int comp_bank;
    int kind;
    int waited;
    line = report_line();
    bank = int'(pb_addr_bank(line));
    comp_bank = entry.other_bank ? (bank + 1) % NUM_BANKS : bank;
    meet_begin($sformatf("%s: line %0h of bank %0d, poison %08b", what, line, bank, entry.poison),
               ids_before);

    // Poison the line and miss on it
    cfg.beat_gap_min = entry.gap;
    cfg.beat_gap_max = entry.gap;
    poison_memory(line, entry.poison);
    env.cores[1].push_op(OP_LOAD, line);

    // Tie the completion to a beat of the read before its data is due
    for (waited = 0; waited < REQUEST_BOUND && !env.fabric.txn_by_line.exists(line); waited++)
      env.wait_cycles(1);
    if (!env.fabric.txn_by_line.exists(line)) begin
      fail($sformatf("%s: no fabric read of line %0h within %0d cycles", what, line, REQUEST_BOUND));
      return;
    end
    read_id = pb_fab_id_t'(env.fabric.txn_by_line[line]);
    read_fields = pb_txn_id_t'(read_id[TXN_ID_W-1:0]);
    comp_id = '0;
    for (int step = 1; step < MSHRS_PER_BANK; step++) begin
      comp_id = txn_id(comp_bank, (int'(read_fields.mshr) + step) % MSHRS_PER_BANK, TXN_WRITEBACK);
      if (!env.fabric.txns.exists(int'(comp_id))) break;
    end
    env.fabric.tie_comp(read_id, entry.beat, entry.offset, comp_id);
    env.wait_quiet(20000);
    cfg.beat_gap_min = 0;
    cfg.beat_gap_max = 2;

    // Check that the transfers met as asked, since a missed meeting proves nothing
    beat_edge = transfer_edge(SEEN_DIN, int'(read_id), int'(entry.beat));
    comp_edge = transfer_edge(SEEN_COMP, int'(comp_id), 0);
    $display("[test] cycle %0d: read ID %0h beat %0d taken at edge %0d, completion ID %0h at edge %0d",
             env.cycle, read_id, entry.beat, beat_edge, comp_id, comp_edge);
    if (beat_edge < 0 || comp_edge < 0 || comp_edge - beat_edge != longint'(entry.offset)) begin
      fail($sformatf("%s: completion taken %0d edges from beat %0d, expected %0d", what,
                     comp_edge - beat_edge, entry.beat, entry.offset));
    end
    if (fabric_reads(line) != 1) fail($sformatf("%s: line %0h read %0d times", what, line, fabric_reads(line)));
    if (poison_seen(1, OP_LOAD, line) != entry.poison)
      fail($sformatf("%s: core 1 got poison %08b, expected %08b", what, poison_seen(1, OP_LOAD, line),
                     entry.poison));

    // Expect one POISON_FILL and one FABRIC_ID. Either can be the record, because the two can
    // come from one bank or in different cycles.
    meet_expect(2, (32'(1) << int'(ERR_POISON_FILL)) | (32'(1) << int'(ERR_FABRIC_ID)), 1, ids_before, what);
    recorded_kind(kind);
    if (kind == int'(ERR_POISON_FILL)) begin
      expect_record(ERR_POISON_FILL, bank, 0, int'(pb_addr_set(line)), POISON_WAY, line, 1, 0, 1, what);
    end else begin
      expect_record(ERR_FABRIC_ID, 0, 0, 0, 0, '0, 0, 0, 0, what);
    end
  endtask

  // Beat 1 of stray read data and a stray completion taken in one cycle
  task meet_stray_pair(bit other_bank, string what);
    pb_fab_id_t read_id;
    pb_fab_id_t comp_id;
    longint ids_before;
    longint beat_edge;
    longint comp_edge;
    longint ack_edge;
    int read_bank;
    read_bank = NUM_BANKS - 1;
    read_id = txn_id(read_bank, 2, TXN_READ);
    comp_id = txn_id(other_bank ? 0 : read_bank, 5, TXN_WRITEBACK);
    meet_begin($sformatf("%s: read data ID %0h, completion ID %0h", what, read_id, comp_id),
               ids_before);

    // Send the pair
    env.fabric.tie_comp(read_id, 1'b1, 0, comp_id);
    env.fabric.push_stray_read(read_id, env.cycle + 2);
    env.wait_quiet(20000);

    // Check the meeting and the CompAck
    beat_edge = transfer_edge(SEEN_DIN, int'(read_id), 1);
    comp_edge = transfer_edge(SEEN_COMP, int'(comp_id), 0);
    ack_edge = transfer_edge(SEEN_COMP_ACK, int'(read_id), 0);
    $display("[test] cycle %0d: beat 1 at edge %0d, completion at edge %0d, CompAck at edge %0d",
             env.cycle, beat_edge, comp_edge, ack_edge);
    if (beat_edge < 0 || comp_edge != beat_edge)
      fail($sformatf("%s: beat 1 taken at edge %0d and the completion at edge %0d", what, beat_edge,
                     comp_edge));
    if (transfer_count(SEEN_COMP_ACK) != 1 || ack_edge <= beat_edge)
      fail($sformatf("%s: %0d CompAcks, the first at edge %0d, expected one after edge %0d", what,
                     transfer_count(SEEN_COMP_ACK), ack_edge, beat_edge));
    meet_expect(2, 32'(1) << int'(ERR_FABRIC_ID), 2, ids_before, what);
    expect_record(ERR_FABRIC_ID, 0, 0, 0, 0, '0, 0, 0, 0, what);
  endtask

  // Snoop answers that match no snoop, sent by several cores in one cycle
  task meet_answers(int cores[$], int banks[$], string what);
    logic [31:0] info;
    longint ids_before;
    longint first;
    int seen_bank;
    int seen_core;
    bit named;
    meet_begin(what, ids_before);

    // Send the answers
    foreach (cores[i]) stray_answer(cores[i], banks[i], 1 + i % 3);
    env.wait_quiet(20000);

    // Check one answer per core, all in one edge
    first = transfer_edge(SEEN_ANSWER, cores[0], int'({pb_bank_t'(banks[0]), pb_tracker_t'(1)}));
    foreach (cores[i]) begin
      longint seen;
      seen = transfer_edge(SEEN_ANSWER, cores[i], int'({pb_bank_t'(banks[i]), pb_tracker_t'(1 + i % 3)}));
      if (transfer_count(SEEN_ANSWER, cores[i]) != 1 || seen < 0 || seen != first)
        fail($sformatf("%s: core %0d sent %0d answers, at edge %0d against %0d", what, cores[i],
                       transfer_count(SEEN_ANSWER, cores[i]), seen, first));
    end
    $display("[test] cycle %0d: %0d answers at edge %0d", env.cycle, transfer_count(SEEN_ANSWER), first);

    // Check the count and the record
    meet_expect(cores.size(), 32'(1) << int'(ERR_CORE_ANSWER), 0, ids_before, what);
    expect_record(ERR_CORE_ANSWER, 0, 0, 0, 0, '0, 0, 0, 0, what);
    apb.read(pb_regs_map_pkg::REG_ERR_INFO, info);
    seen_bank = int'(info[pb_regs_map_pkg::ERR_INFO_BANK_LSB+:pb_regs_map_pkg::ERR_INFO_BANK_W]);
    seen_core = int'(info[pb_regs_map_pkg::ERR_INFO_CORE_LSB+:pb_regs_map_pkg::ERR_INFO_CORE_W]);
    named = 0;
    foreach (cores[i]) if (seen_bank == banks[i] && seen_core == cores[i]) named = 1;
    if (!named)
      fail($sformatf("%s: record of bank %0d core %0d names none of the answers", what, seen_bank,
                     seen_core));
  endtask

  // Reports that meet in one cycle, each counted and none lost
  task poison_meets_stray();
    meet_case_t entry;
    logic [GRANULES_PER_LINE-1:0] patterns[2];
    string pattern_names[2];
    int offsets[5];
    int cases;
    int differ;
    int failed_before;
    boot();
    watch_transfers();
    report_next_line = 0;
    error_way_mask(1, 32'(1) << POISON_WAY);
    patterns[0] = 8'b0000_0001;
    patterns[1] = 8'b0001_0001;
    pattern_names[0] = "granule 0 of beat 0";
    pattern_names[1] = "granule 0 of both beats";
    offsets = '{0, -1, 1, -2, 2};
    cases = 0;
    differ = 0;

    // Meet poisoned fills with stray completions
    foreach (patterns[p]) begin
      entry.poison = patterns[p];
      entry.other_bank = 0;
      foreach (offsets[o]) begin
        entry.beat = 0;
        entry.offset = offsets[o];
        entry.gap = 0;
        failed_before = fail_count;
        meet_poison_fill(entry, $sformatf("poison in %s, completion %0d edges from beat 0",
                                          pattern_names[p], offsets[o]));
        cases++;
        if (fail_count != failed_before) differ++;
      end
      entry.beat = 1;
      entry.offset = 0;
      entry.gap = 3;
      failed_before = fail_count;
      meet_poison_fill(entry, $sformatf("poison in %s, completion with beat 1, beats 3 apart",
                                        pattern_names[p]));
      cases++;
      if (fail_count != failed_before) differ++;
    end
    entry.poison = 8'b0001_0000;
    entry.beat = 1;
    entry.offset = 0;
    entry.gap = 3;
    failed_before = fail_count;
    meet_poison_fill(entry, "poison in granule 0 of beat 1, completion with beat 1");
    cases++;
    if (fail_count != failed_before) differ++;
    entry.poison = 8'b0001_0001;
    entry.beat = 0;
    entry.gap = 0;
    entry.other_bank = 1;
    failed_before = fail_count;
    meet_poison_fill(entry, "poison in both beats, completion of the other bank with beat 0");
    cases++;
    if (fail_count != failed_before) differ++;

    // Meet stray beat 1 with a stray completion
    for (int other = 0; other < 2; other++) begin
      failed_before = fail_count;
      meet_stray_pair(other[0], other != 0 ? "stray beat 1 and a stray completion of the other bank"
                                      : "stray beat 1 and a stray completion of its bank");
      cases++;
      if (fail_count != failed_before) differ++;
    end

    // Send unmatched answers from two and four cores
    for (int group = 0; group < 4; group++) begin
      int cores[$];
      int banks[$];
      string what;
      case (group)
        0: begin
          cores = {0, 1};
          banks = {0, 0};
          what = "cores 0 and 1 answer bank 0 in one cycle";
        end
        1: begin
          cores = {2, 3};
          banks = {0, NUM_BANKS - 1};
          what = "cores 2 and 3 answer two banks in one cycle";
        end
        2: begin
          cores = {0, 1, 2, 3};
          banks = {0, 0, 0, 0};
          what = "four cores answer bank 0 in one cycle";
        end
        default: begin
          cores = {0, 1, 2, 3};
          banks = {NUM_BANKS - 1, NUM_BANKS - 1, 0, 0};
          what = "four cores answer two banks in one cycle";
        end
      endcase
      failed_before = fail_count;
      meet_answers(cores, banks, what);
      cases++;
      if (fail_count != failed_before) differ++;
    end
    $display("[test] cycle %0d: %0d of %0d cases as the specification says", env.cycle,
             cases - differ, cases);
  endtask

  // Stray read data while the response channel is held, then every CompAck once it opens
  task stray_held_phase(pb_fab_id_t ids[$], string what);
    int sent[int];
    longint ids_before;
    longint opened;
    int waited;
    int missing;
    boot();
    meet_begin($sformatf("%s: %0d stray reads, response channel held %0d cycles", what, ids.size(),
                         RSP_HOLD_CYCLES), ids_before);

    // Hold the response channel and send the strays
    env.fabric.hold_ready(0, 0, RSP_HOLD_CYCLES, 1);
    foreach (ids[i]) begin
      env.fabric.push_stray_read(ids[i], env.cycle + 2);
      if (sent.exists(int'(ids[i]))) sent[int'(ids[i])]++;
      else sent[int'(ids[i])] = 1;
    end
    env.wait_cycles(RSP_HOLD_CYCLES);
    $display("[test] cycle %0d: %0d of %0d stray reads taken in the hold, %0d CompAcks", env.cycle,
             transfer_count(SEEN_DIN, -1, 1), ids.size(), transfer_count(SEEN_COMP_ACK));

    // Wait for the owed CompAcks
    opened = env.cycle;
    for (waited = 0; waited < COMP_ACK_BOUND && env.fabric.stray_acks.size() > 0; waited++)
      env.wait_cycles(1);
    missing = 0;
    foreach (env.fabric.stray_acks[id]) missing += env.fabric.stray_acks[id];
    $display("[test] cycle %0d: %0d beat-1 transfers and %0d CompAcks in all, %0d owed, %0d cycles after the channel opened",
             env.cycle, transfer_count(SEEN_DIN, -1, 1), transfer_count(SEEN_COMP_ACK), missing, env.cycle - opened);
    if (missing != 0) fail($sformatf("%s: %0d of %0d CompAcks not sent %0d cycles after the channel opened",
                                     what, missing, ids.size(), COMP_ACK_BOUND));

    // Check one CompAck per stray read, after its beat 1
    foreach (sent[id]) begin
      int beats;
      int acks;
      beats = transfer_count(SEEN_DIN, id, 1);
      acks = transfer_count(SEEN_COMP_ACK, id);
      if (beats != sent[id] || acks != sent[id])
        fail($sformatf("%s: ID %0h sent %0d times, %0d beat-1 transfers and %0d CompAcks", what, id,
                       sent[id], beats, acks));
      for (int n = 0; n < acks && n < beats; n++) begin
        if (transfer_edge(SEEN_COMP_ACK, id, 0, n) <= transfer_edge(SEEN_DIN, id, 1, n))
          fail($sformatf("%s: CompAck %0d of ID %0h at edge %0d, not after its beat 1 at edge %0d", what,
                         n, id, transfer_edge(SEEN_COMP_ACK, id, 0, n), transfer_edge(SEEN_DIN, id, 1, n)));
      end
    end
    if (transfer_count(SEEN_COMP_ACK) != ids.size())
      fail($sformatf("%s: %0d CompAcks at the pins for %0d stray reads", what, transfer_count(SEEN_COMP_ACK),
                     ids.size()));

    // Check the reports
    meet_expect(ids.size(), 32'(1) << int'(ERR_FABRIC_ID), ids.size(), ids_before, what);
    expect_record(ERR_FABRIC_ID, 0, 0, 0, 0, '0, 0, 0, 0, what);
  endtask

  task stray_compacks_held();
    pb_fab_id_t ids[$];
    int phases;
    int differ;
    int failed_before;
    int last_bank;
    watch_transfers();
    last_bank = NUM_BANKS - 1;
    phases = 0;
    differ = 0;

    // Send eight to bank 0
    for (int mshr = 0; mshr < MSHRS_PER_BANK; mshr++) ids.push_back(txn_id(0, mshr, TXN_READ));
    failed_before = fail_count;
    stray_held_phase(ids, "eight stray reads to bank 0");
    phases++;
    if (fail_count != failed_before) differ++;

    // Send sixteen to the last bank
    ids.delete();
    for (int round = 0; round < 2; round++) begin
      for (int mshr = 0; mshr < MSHRS_PER_BANK; mshr++) ids.push_back(txn_id(last_bank, mshr, TXN_READ));
    end
    failed_before = fail_count;
    stray_held_phase(ids, $sformatf("sixteen stray reads to bank %0d", last_bank));
    phases++;
    if (fail_count != failed_before) differ++;

    // Send eight to each of two banks
    ids.delete();
    for (int mshr = 0; mshr < MSHRS_PER_BANK; mshr++) begin
      ids.push_back(txn_id(0, mshr, TXN_READ));
      ids.push_back(txn_id(last_bank, mshr, TXN_READ));
    end
    failed_before = fail_count;
    stray_held_phase(ids, $sformatf("eight stray reads to each of banks 0 and %0d", last_bank));
    phases++;
    if (fail_count != failed_before) differ++;

    // Send eight whose bank field, read up to the ID's top bit, names no bank
    ids.delete();
    for (int i = 0; i < MSHRS_PER_BANK; i++)
      ids.push_back(pb_fab_id_t'(((NUM_BANKS + i) << (MSHR_W + 1)) | (i << 1)));
    failed_before = fail_count;
    stray_held_phase(ids, "eight stray reads with IDs of no bank of the build");
    phases++;
    if (fail_count != failed_before) differ++;
    $display("[test] cycle %0d: %0d of %0d phases as the specification says", env.cycle,
             phases - differ, phases);
  endtask
