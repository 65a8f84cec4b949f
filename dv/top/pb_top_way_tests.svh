  // Way rule tests of the top-level testbench, part of pb_top_tests

  // Cycles the maintenance engine allows a new log configuration to reach every tag pipeline
  localparam longint WAY_SETTLE_CYCLES = 4;
  localparam int WAY_BANK = 1;
  localparam int WAY_FIRST_SET = 24;
  localparam int WAY_FIRST_TAG = 300;
  localparam int WAY_LOG_WAY = NUM_WAYS - 1;
  localparam int WAY_MISSES_PER_CORE = 4;
  localparam int WAY_QUIET_MAX = 40000;
  localparam int WAY_STATUS_READS_MAX = 16;

  typedef enum {
    WAY_CASE_MASK,
    WAY_CASE_GROW,
    WAY_CASE_SHRINK
  } way_case_e;

  // Configuration that decides the ways of one core
  typedef struct {
    logic [NUM_WAYS-1:0] mask;
    int log_ways;
    bit pending;
  } way_cfg_t;

  // One miss of a case and what the pins showed of it
  typedef struct {
    int core;
    pb_top_op_e op;
    pb_line_addr_t line;
    longint requested;
    longint read;
    int way;
    bit left_early;
  } way_miss_t;

  // Configuration change of one core: old and new, the completion of its write and the
  // first cycle in which the new value shows
  typedef struct {
    way_cfg_t old_cfg;
    way_cfg_t new_cfg;
    longint done;
    longint shown;
  } way_change_t;

  typedef struct {
    logic [APB_ADDR_W-1:0] addr;
    bit write;
    longint done;
  } way_access_t;

  // Pins of the case as one clock counts them
  longint way_clock;
  bit way_watched;
  bit way_lines[pb_line_addr_t];
  longint way_requested[pb_line_addr_t];
  longint way_read[pb_line_addr_t];
  longint way_left[pb_line_addr_t][$];
  way_access_t way_accesses[$];

  // Totals over the cases
  int way_cases;
  int way_grows;
  int way_misses_before;
  int way_misses_after;
  int way_misses_between;
  int way_violations;

  // Tests of this group
  function bit way_test(string test_name);
    return test_name inside {"tc_way_rules_meet_misses"};
  endfunction

  // Dispatch within the group
  task run_way_test();
    case (name)
      "tc_way_rules_meet_misses": way_rules_meet_misses();
      default: fail($sformatf("no way rule test named %s", name));
    endcase
  endtask

  // Record the accesses, requests and fabric transfers of the case lines at every edge
  task way_watch();
    if (way_watched) return;
    way_watched = 1;
    fork
      forever begin
        @(posedge env.core_vif.i_clk);
        way_sample();
      end
    join_none
  endtask

  function void way_note_request(pb_line_addr_t line);
    if (way_lines.exists(line) && !way_requested.exists(line)) way_requested[line] = way_clock;
  endfunction

  function void way_sample();
    way_clock++;

    // Take completed APB accesses
    if (env.apb_vif.i_psel && env.apb_vif.i_penable && env.apb_vif.o_pready) begin
      way_access_t access;
      access.addr = env.apb_vif.i_paddr;
      access.write = env.apb_vif.i_pwrite;
      access.done = way_clock;
      way_accesses.push_back(access);
    end

    // Take the first request of each case line at the core pins
    for (int core = 0; core < NUM_CORES; core++) begin
      if (env.core_vif.i_fetch_valid[core]) way_note_request(env.core_vif.i_fetch_req[core].addr);
      if (env.core_vif.i_data_valid[core] && !env.core_vif.i_data_req[core].beat
          && env.core_vif.i_data_req[core].op inside {DOP_READ_SHARED, DOP_READ_UNIQUE, DOP_UPGRADE})
        way_note_request(env.core_vif.i_data_req[core].addr);
    end

    // Take reads and write-backs of the case lines at the fabric pins
    if (env.fab_vif.o_fab_req_valid && env.fab_vif.i_fab_req_ready
        && way_lines.exists(env.fab_vif.o_fab_req.addr)) begin
      pb_line_addr_t line;
      line = env.fab_vif.o_fab_req.addr;
      if (env.fab_vif.o_fab_req.op inside {FREQ_READ_SHARED, FREQ_READ_UNIQUE}) begin
        if (!way_read.exists(line)) way_read[line] = way_clock;
      end else if (env.fab_vif.o_fab_req.op inside {FREQ_WRITEBACK, FREQ_EVICT}) begin
        way_left[line].push_back(way_clock);
      end
    end
  endfunction

  // Completion edge of the last access to an address, once the watcher has taken its edge
  task way_last_done(logic [APB_ADDR_W-1:0] addr, bit write, output longint done);
    #1;
    done = -1;
    for (int i = way_accesses.size() - 1; i >= 0; i--) begin
      if (way_accesses[i].addr == addr && way_accesses[i].write == write) begin
        done = way_accesses[i].done;
        break;
      end
    end
  endtask

  // Ways a miss of this configuration may take
  function logic [NUM_WAYS-1:0] way_allowed(way_cfg_t setting);
    logic [NUM_WAYS-1:0] closed;
    logic [NUM_WAYS-1:0] allowed;
    closed = '0;
    for (int way = 0; way < setting.log_ways; way++) closed[WAY_LOG_WAY-way] = 1'b1;
    if (setting.pending) closed[WAY_LOG_WAY-setting.log_ways] = 1'b1;
    allowed = setting.mask & ~closed;
    if (allowed == '0) allowed = ~closed;
    return allowed;
  endfunction

  function way_cfg_t way_config(logic [NUM_WAYS-1:0] mask, int log_ways, bit pending);
    way_cfg_t setting;
    setting.mask = mask;
    setting.log_ways = log_ways;
    setting.pending = pending;
    return setting;
  endfunction

  task way_write_mask(int core, logic [NUM_WAYS-1:0] mask, output longint done);
    apb.write(pb_regs_map_pkg::REG_WAY_MASK + APB_ADDR_W'(core * pb_regs_map_pkg::WAY_MASK_STRIDE),
              32'(mask));
    way_last_done(pb_regs_map_pkg::REG_WAY_MASK + APB_ADDR_W'(core * pb_regs_map_pkg::WAY_MASK_STRIDE),
                  1'b1, done);
  endtask

  // Start a resize and find the first cycle whose LOG_STATUS shows it; the block reads a
  // register at the end of the first access cycle, two edges before the read completes
  task way_resize(pb_maint_op_e op, int ways_after, output longint done, output longint shown);
    logic [31:0] status;
    bit refused;
    bit seen;
    longint read_done;
    apb.maint_try(op, 0, 0, 0, refused);
    way_last_done(pb_regs_map_pkg::REG_MAINT_CMD, 1'b1, done);
    if (refused) fail($sformatf("%s refused at cycle %0d", op.name(), done));
    shown = -1;
    for (int read = 0; read < WAY_STATUS_READS_MAX && shown < 0; read++) begin
      apb.read(pb_regs_map_pkg::REG_LOG_STATUS, status);
      way_last_done(pb_regs_map_pkg::REG_LOG_STATUS, 1'b0, read_done);
      if (op == MAINT_GROW_LOG) seen = status[pb_regs_map_pkg::LOG_STATUS_PENDING_LSB];
      else seen = int'(status[pb_regs_map_pkg::LOG_STATUS_WAYS_LSB+:pb_regs_map_pkg::LOG_STATUS_WAYS_W]) == ways_after;
      if (seen) shown = read_done - 2;
    end
    if (shown < 0) begin
      fail($sformatf("%s at cycle %0d: LOG_STATUS does not show it after %0d reads", op.name(), done,
                     WAY_STATUS_READS_MAX));
      shown = read_done;
    end
  endtask

  // Wait for the end of a resize and check the log ways
  task way_resize_end(pb_maint_op_e op, int ways_after);
    logic [31:0] status;
    int busy_reads;
    apb.maint_wait(op.name(), MAINT_POLLS_MAX, status, busy_reads);
    apb.read(pb_regs_map_pkg::REG_LOG_STATUS, status);
    if (int'(status[pb_regs_map_pkg::LOG_STATUS_WAYS_LSB+:pb_regs_map_pkg::LOG_STATUS_WAYS_W]) != ways_after
        || status[pb_regs_map_pkg::LOG_STATUS_PENDING_LSB])
      fail($sformatf("LOG_STATUS %08h after %s, expected %0d ways and no pending way", status, op.name(),
                     ways_after));
  endtask

  // Flush each way of the set alone and note the line that leaves at the fabric pins
  task way_inventory(int set, int log_ways, ref way_miss_t misses[$]);
    for (int way = 0; way < NUM_WAYS - log_ways; way++) begin
      longint start;
      start = way_clock;
      apb.maint(MAINT_FLUSH_SET_WAY, WAY_BANK, set, way);
      #1;
      foreach (misses[i]) begin
        foreach (way_left[misses[i].line][k]) begin
          if (way_left[misses[i].line][k] < start) continue;
          if (misses[i].way >= 0) begin
            fail($sformatf("line %0h left the block from way %0d and from way %0d", misses[i].line,
                           misses[i].way, way));
          end
          misses[i].way = way;
        end
      end
    end
  endtask

  // Check the way of one miss against the configuration of its decision
  function void way_judge(string what, way_miss_t miss, way_change_t change, int way, bit must_flush);
    logic [NUM_WAYS-1:0] ways_old;
    logic [NUM_WAYS-1:0] ways_new;
    logic [NUM_WAYS-1:0] legal;
    string when;
    ways_old = way_allowed(change.old_cfg);
    ways_new = way_allowed(change.new_cfg);
    if (miss.read >= 0 && miss.read <= change.done) begin
      when = "before";
      legal = ways_old;
      way_misses_before++;
    end else if (miss.requested >= change.shown + WAY_SETTLE_CYCLES) begin
      when = "after";
      legal = ways_new;
      way_misses_after++;
    end else begin
      when = "between";
      legal = ways_old | ways_new;
      way_misses_between++;
    end
    $display("[test] %s: core %0d %s line %0h requested at %0d, read at %0d, way %0d%s, decided %s (old ways %04h, new ways %04h, write done %0d, shown %0d)",
             what, miss.core, miss.op.name(), miss.line, miss.requested, miss.read, way,
             miss.left_early ? " (left before the flushes)" : "", when, ways_old, ways_new, change.done,
             change.shown);
    if (must_flush) begin
      way_violations++;
      fail($sformatf("%s: core %0d line %0h (requested at %0d, read at %0d) left in no non-log way, so the GROW_LOG flush missed it in way %0d",
                     what, miss.core, miss.line, miss.requested, miss.read, WAY_LOG_WAY));
    end else if (way < 0) begin
      way_violations++;
      fail($sformatf("%s: core %0d line %0h was found in no way", what, miss.core, miss.line));
    end else if (!legal[way]) begin
      way_violations++;
      fail($sformatf("%s: core %0d line %0h requested at %0d and read at %0d was placed in way %0d, decided %s the change at %0d (ways %04h allowed)",
                     what, miss.core, miss.line, miss.requested, miss.read, way, when, change.done, legal));
    end
  endfunction

  // One case: a stream of misses to one set from cores 1 and 2 meets a configuration change
  task way_case(way_case_e kind, int lead);
    way_miss_t misses[$];
    way_change_t changes[NUM_CORES];
    logic [NUM_WAYS-1:0] first_mask[NUM_CORES];
    logic [NUM_WAYS-1:0] second_mask[NUM_CORES];
    int set;
    int log_before;
    int log_after;
    string what;
    longint unused;
    set = WAY_FIRST_SET + way_cases;
    way_cases++;
    what = $sformatf("case %0d, %s, set %0d, stream %0d cycles ahead", way_cases, kind.name(), set, lead);

    // Pick the masks and log ways of the case
    log_before = kind == WAY_CASE_SHRINK ? 1 : 0;
    log_after = kind == WAY_CASE_GROW ? 1 : 0;
    if (kind == WAY_CASE_MASK) begin
      first_mask[1] = 16'h00ff;
      second_mask[1] = 16'hff00;
      first_mask[2] = 16'hff00;
      second_mask[2] = 16'h00ff;
    end else begin
      first_mask[1] = 16'(1) << WAY_LOG_WAY;
      second_mask[1] = first_mask[1];
      first_mask[2] = 16'h00ff;
      second_mask[2] = first_mask[2];
    end
    for (int core = 1; core <= 2; core++) begin
      way_write_mask(core, first_mask[core], unused);
      changes[core].old_cfg = way_config(first_mask[core], log_before, 1'b0);
      changes[core].new_cfg = way_config(second_mask[core], kind == WAY_CASE_SHRINK ? 0 : log_before,
                                       kind == WAY_CASE_GROW);
    end
    env.wait_cycles(20);

    // Name the lines, fetches and loads for core 1 and loads and stores for core 2
    way_lines.delete();
    way_requested.delete();
    way_read.delete();
    way_left.delete();
    for (int i = 0; i < 2 * WAY_MISSES_PER_CORE; i++) begin
      way_miss_t miss;
      miss.core = 1 + i % 2;
      if (miss.core == 1) miss.op = i % 4 == 0 ? OP_FETCH : OP_LOAD;
      else miss.op = i % 4 == 1 ? OP_LOAD : OP_STORE;
      miss.line = pb_top_line_at(WAY_FIRST_TAG + i, set, WAY_BANK);
      miss.requested = -1;
      miss.read = -1;
      miss.way = -1;
      miss.left_early = 0;
      misses.push_back(miss);
      way_lines[miss.line] = 1;
    end
    $display("[test] cycle %0d: %s", env.cycle, what);

    // Start the stream and the change, the one that comes second after the lead
    fork
      begin
        if (lead < 0) env.wait_cycles(-lead);
        foreach (misses[i]) env.cores[misses[i].core].push_op(misses[i].op, misses[i].line);
      end
      begin
        if (lead > 0) env.wait_cycles(lead);
        case (kind)
          WAY_CASE_MASK: begin
            for (int core = 1; core <= 2; core++) begin
              way_write_mask(core, second_mask[core], changes[core].done);
              changes[core].shown = changes[core].done + 1;
            end
          end
          WAY_CASE_GROW: way_resize(MAINT_GROW_LOG, 1, changes[1].done, changes[1].shown);
          default: way_resize(MAINT_SHRINK_LOG, 0, changes[1].done, changes[1].shown);
        endcase
      end
    join
    if (kind != WAY_CASE_MASK) begin
      changes[2].done  = changes[1].done;
      changes[2].shown = changes[1].shown;
    end
    if (kind == WAY_CASE_GROW) begin
      way_resize_end(MAINT_GROW_LOG, 1);
      way_grows++;
    end else if (kind == WAY_CASE_SHRINK) begin
      way_resize_end(MAINT_SHRINK_LOG, 0);
    end
    env.wait_quiet(WAY_QUIET_MAX);

    // Note the lines that left before the flushes, which in a resize case only the log way gives up
    foreach (misses[i]) begin
      misses[i].requested = way_requested.exists(misses[i].line) ? way_requested[misses[i].line] : -1;
      misses[i].read = way_read.exists(misses[i].line) ? way_read[misses[i].line] : -1;
      misses[i].left_early = way_left.exists(misses[i].line) && way_left[misses[i].line].size() > 0;
      if (misses[i].requested < 0 || misses[i].read < 0)
        fail($sformatf("%s: line %0h was not seen at the pins (request %0d, read %0d)", what,
                       misses[i].line, misses[i].requested, misses[i].read));
    end

    // Find each line's way, then judge every miss
    way_inventory(set, log_after, misses);
    foreach (misses[i]) begin
      int way;
      bit stranded;
      way = misses[i].way;
      stranded = 0;
      if (misses[i].left_early) begin
        if (way >= 0) fail($sformatf("%s: line %0h left the block twice", what, misses[i].line));
        if (kind == WAY_CASE_MASK) begin
          $display("[test] %s: line %0h was replaced before the flushes, its way is not known", what,
                   misses[i].line);
          continue;
        end
        way = WAY_LOG_WAY;
      end else if (way < 0 && kind == WAY_CASE_GROW) begin
        stranded = 1;
      end
      way_judge(what, misses[i], changes[misses[i].core], way, stranded);
    end

    // Every line has left the cluster, and memory holds its newest value
    foreach (misses[i]) begin
      env.ref_model.check_gone(misses[i].line, env.cycle, $sformatf("%s, after the flushes", what));
      env.ref_model.check_memory_current(misses[i].line, env.cycle,
                                         $sformatf("%s, memory after the flushes", what));
    end
    env.report_progress(what);
  endtask

  // WAY_MASK writes, GROW_LOG and SHRINK_LOG meet streams of demand misses to one set
  task way_rules_meet_misses();
    logic [31:0] count;
    logic [31:0] kinds;
    int mask_leads[$];
    int resize_leads[$];
    for (int lead = -20; lead <= 32; lead += 2) mask_leads.push_back(lead);
    resize_leads = {-16, -10, -6, -2, 0, 2, 4, 6, 8, 12, 16, 24};
    boot();
    way_watch();

    // Mask writes of cores 1 and 2 that swap their halves of the ways
    foreach (mask_leads[i]) way_case(WAY_CASE_MASK, mask_leads[i]);

    // Grow to one log way and shrink back, core 1 masked to the way that changes
    foreach (resize_leads[i]) begin
      way_case(WAY_CASE_GROW, resize_leads[i]);
      way_case(WAY_CASE_SHRINK, resize_leads[i]);
    end

    // Only the mask check of core 1 reports, once at each grow
    apb.read(pb_regs_map_pkg::REG_ERR_COUNT, count);
    apb.read(pb_regs_map_pkg::REG_ERR_IRQ_STATUS, kinds);
    $display("[test] cycle %0d: ERR_COUNT %0d, ERR_IRQ_STATUS %08h after %0d grows", env.cycle, count,
             kinds, way_grows);
    kinds[pb_regs_map_pkg::ERR_IRQ_STATUS_WAY_MASK_LSB] = 1'b0;
    if (kinds != 0) fail($sformatf("errors reported besides WAY_MASK, ERR_IRQ_STATUS %08h", kinds));
    if (count != 32'(way_grows))
      fail($sformatf("ERR_COUNT %0d, expected one WAY_MASK report for each of %0d grows", count, way_grows));
    $display("[test] cycle %0d: %0d cases, misses decided before the change %0d, after it %0d, between %0d, %0d placed in a forbidden way",
             env.cycle, way_cases, way_misses_before, way_misses_after, way_misses_between, way_violations);
  endtask
