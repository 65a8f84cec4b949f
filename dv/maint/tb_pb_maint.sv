// Maintenance engine testbench

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_maint;
  import pb_pkg::*;

  localparam int MAX_REPORTS = 30;
  localparam int BUSY_RISE_LIMIT = 3;
  localparam int END_LIMIT = 12;
  localparam int RANDOM_RETRY_LIMIT = 3;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int LAST_WAY = NUM_WAYS - 1;
  localparam int FULL_RATE_SLACK = 20;
  localparam int SETTLE_CYCLES = 4;
  localparam int LONG_HOLD = 3_000;
  localparam int COLLECT_FALL = 3;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int LATE_CYCLES = 20;

  // Design under test
  logic                             clk;
  logic                             rst_n;
  logic                             cmd_valid;
  pb_maint_cmd_t                    cmd;
  pb_maint_status_t                 status;
  logic                             init_done;
  logic             [NUM_BANKS-1:0] walk_valid;
  logic             [NUM_BANKS-1:0] walk_ready;
  pb_walk_req_t                     walk           [NUM_BANKS];
  logic             [NUM_BANKS-1:0] walk_rsp_valid;
  pb_walk_rsp_t                     walk_rsp       [NUM_BANKS];
  logic             [NUM_BANKS-1:0] walk_wb_live;
  logic                             wb_collect;

  pb_maint u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_status        (status),
      .o_init_done     (init_done),
      .o_walk_valid    (walk_valid),
      .i_walk_ready    (walk_ready),
      .o_walk          (walk),
      .i_walk_rsp_valid(walk_rsp_valid),
      .i_walk_rsp      (walk_rsp),
      .i_walk_wb_live  (walk_wb_live),
      .o_wb_collect    (wb_collect)
  );

  int cycle;
  int errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int key_of(int set, int way);
    return set * NUM_WAYS + way;
  endfunction

  function automatic string key_text(int key);
    return $sformatf("set %0d way %0d", key / NUM_WAYS, key % NUM_WAYS);
  endfunction

  // Bank model: walker queue, answers and a record of every (set, way)
  typedef struct {
    pb_walk_req_t req;
    int due;
  } flight_t;

  // Write-back of a demand miss or a Cbo, live from its first to its last cycle
  typedef struct {
    int first;
    int last;
    bit tracked;
    bit joined;
  } demand_wb_t;

  class bank_model;
    int index;
    int ready_percent = 100;
    int capacity = 2;
    int min_latency = 1;
    int max_latency = 1;
    int retry_percent = 0;
    int hold_percent = 0;
    int hold_min = 1;
    int hold_max = 1;
    int live_until = 0;
    int holds = 0;
    demand_wb_t demand[$];
    bit tracked_level = 1'b0;
    int traffic_percent = 0;
    int traffic_min = 1;
    int traffic_max = 1;
    int joins = 0;
    int due_last = -1;
    int unanswered = 0;
    pb_walk_op_e expected_op;
    bit walking = 1'b0;
    bit expected[int];
    int finals[int];
    int tries[int];
    int forced_retries[int];
    int error_after[int];
    flight_t flight[$];
    int retries = 0;
    int error_answers = 0;
    int last_final_cycle = 0;

    function new(int index);
      this.index = index;
    endfunction

    // Drop everything, as a bank reset does
    function void reset();
      live_until = 0;
      demand.delete();
      tracked_level = 1'b0;
      flight.delete();
      expected.delete();
      unanswered = 0;
      finals.delete();
      tries.delete();
      forced_retries.delete();
      error_after.delete();
      walking = 1'b0;
    endfunction

    function void expect_walk(pb_walk_op_e op);
      expected.delete();
      unanswered = 0;
      finals.delete();
      tries.delete();
      forced_retries.delete();
      error_after.delete();
      expected_op = op;
      walking = 1'b1;
      error_answers = 0;
    endfunction

    function void add(int set, int way);
      if (!expected.exists(key_of(set, way))) unanswered++;
      expected[key_of(set, way)] = 1'b1;
    endfunction

    // Count the unanswered operations rather than search the record, because the checks ask
    // every cycle
    function bit complete();
      return unanswered == 0 && flight.size() == 0;
    endfunction

    function int missing();
      int count = 0;
      foreach (expected[key]) begin
        if (!finals.exists(key)) count++;
      end
      return count;
    endfunction

    // Check the record at the end of a walk
    function void check_complete(string what);
      int shown = 0;
      if (flight.size() != 0) begin
        fail($sformatf("%s: bank %0d still holds %0d operations", what, index, flight.size()));
      end
      foreach (expected[key]) begin
        if (!finals.exists(key) && shown < 3) begin
          fail($sformatf("%s: bank %0d %s never answered", what, index, key_text(key)));
          shown++;
        end
      end
      foreach (finals[key]) begin
        if (finals[key] != 1) begin
          fail($sformatf(
               "%s: bank %0d %s answered %0d times", what, index, key_text(key), finals[key]));
        end
      end
      walking = 1'b0;
    endfunction

    // Show the write-back of an answered flush from the cycle after the answer, the latest
    // cycle that a bank may raise it in
    function bit wb_live_now();
      return cycle <= live_until;
    endfunction

    function void hold_write_back();
      int last_cycle;
      if (!(expected_op inside {WALK_FLUSH, WALK_FLUSH_WAY})) return;
      if ($urandom_range(99) >= hold_percent) return;
      last_cycle = cycle + int'($urandom_range(hold_max, hold_min));
      if (last_cycle > live_until) live_until = last_cycle;
      holds++;
    endfunction

    // Start a demand write-back that is live from this cycle for the given number of cycles
    function void start_demand(int cycles);
      demand_wb_t item;
      item.first = cycle;
      item.last = cycle + cycles - 1;
      item.tracked = 1'b0;
      item.joined = 1'b0;
      demand.push_back(item);
    endfunction

    function void demand_traffic();
      if ($urandom_range(99) < traffic_percent) begin
        start_demand(int'($urandom_range(traffic_max, traffic_min)));
      end
    endfunction

    // Level in this cycle, from the walker's held write-backs and the tracked register of
    // the cycle before, as the bank registers it
    function bit level_now();
      return wb_live_now() || tracked_level;
    endfunction

    // Step the tracked set as the bank does at the coming edge. A write-back joins while
    // the engine collects and leaves at its end.
    function void track(bit collect, bit collect_expected);
      tracked_level = 1'b0;
      foreach (demand[position]) begin
        if (demand[position].tracked) tracked_level = 1'b1;
      end
      foreach (demand[position]) begin
        bit live = demand[position].first <= cycle && cycle <= demand[position].last;
        if (live && collect_expected && demand[position].last > due_last) begin
          due_last = demand[position].last;
        end
        demand[position].tracked = live && (demand[position].tracked || collect);
        if (demand[position].tracked && !demand[position].joined) begin
          demand[position].joined = 1'b1;
          joins++;
        end
      end
      for (int position = demand.size() - 1; position >= 0; position--) begin
        if (demand[position].last < cycle) demand.delete(position);
      end
    endfunction

    // Check the demand write-backs at the done pulse of a flushing command, and count those
    // started after the engine stopped collecting that are still live
    function int check_demand(int accepted, int collect_end);
      int passed = 0;
      foreach (demand[position]) begin
        bit held = demand[position].first <= accepted && demand[position].last >= accepted;
        if ((held || demand[position].joined) && demand[position].last >= cycle) begin
          fail($sformatf(
               "bank %0d: done while the write-back live from cycle %0d to %0d is not complete",
               index,
               demand[position].first,
               demand[position].last
               ));
        end
        if (demand[position].first > collect_end && demand[position].last >= cycle) passed++;
      end
      return passed;
    endfunction

    function bit ready_now();
      return flight.size() < capacity && $urandom_range(99) < ready_percent;
    endfunction

    // Take one operation from the walker port
    function void accept(pb_walk_req_t req);
      int key = key_of(int'(req.set), int'(req.way));
      flight_t entry;
      if (!walking) begin
        fail($sformatf("bank %0d: %s %s outside a walk", index, req.op.name(), key_text(key)));
        return;
      end
      if (req.op != expected_op) begin
        fail($sformatf(
             "bank %0d: %s %s, expected %s", index, req.op.name(), key_text(key), expected_op.name()
             ));
      end
      if (!expected.exists(key)) begin
        fail($sformatf(
             "bank %0d: %s %s is not part of this walk", index, req.op.name(), key_text(key)));
      end
      if (finals.exists(key)) begin
        fail(
            $sformatf(
            "bank %0d: %s %s sent again after its final answer", index, req.op.name(), key_text(key)
            ));
      end
      foreach (flight[position]) begin
        if (flight[position].req.set == req.set && flight[position].req.way == req.way) begin
          fail($sformatf("bank %0d: %s sent twice while in flight", index, key_text(key)));
        end
      end
      entry.req = req;
      entry.due = cycle + int'($urandom_range(max_latency, min_latency));
      flight.push_back(entry);
    endfunction

    // Choose the answer for one operation
    function pb_walk_status_e answer(int key);
      int tried = tries.exists(key) ? tries[key] : 0;
      tries[key] = tried + 1;
      if (forced_retries.exists(key) && tried < forced_retries[key]) return WALK_RETRY;
      if (error_after.exists(key)) begin
        return (tried < error_after[key]) ? WALK_RETRY : WALK_ERROR;
      end
      if (tried < RANDOM_RETRY_LIMIT && $urandom_range(99) < retry_percent) return WALK_RETRY;
      return WALK_DONE;
    endfunction

    // Answer one operation whose time has come, in any order
    function void respond(output logic valid, output pb_walk_rsp_t rsp);
      int due  [$];
      int pick;
      int key;
      valid = 1'b0;
      rsp   = '0;
      foreach (flight[position]) begin
        if (flight[position].due <= cycle) due.push_back(position);
      end
      if (due.size() == 0) return;
      pick = due[$urandom_range(due.size()-1)];
      key = key_of(int'(flight[pick].req.set), int'(flight[pick].req.way));
      rsp.set = flight[pick].req.set;
      rsp.way = flight[pick].req.way;
      rsp.status = answer(key);
      flight.delete(pick);
      valid = 1'b1;
      if (rsp.status == WALK_RETRY) begin
        retries++;
      end else begin
        if (expected.exists(key) && !finals.exists(key)) unanswered--;
        finals[key] = finals.exists(key) ? finals[key] + 1 : 1;
        last_final_cycle = cycle;
        if (rsp.status == WALK_ERROR) error_answers++;
        else hold_write_back();
      end
    endfunction
  endclass

  bank_model banks[NUM_BANKS];

  // Engine state expected from the commands sent
  typedef enum {
    PH_RESET,
    PH_INIT,
    PH_IDLE,
    PH_COMMAND
  } phase_e;

  phase_e           phase;
  pb_maint_op_e     cmd_op;
  int               cmd_cycle;
  int               done_cycle;
  int               ways_change_cycle;
  int               pending_rise_cycle;
  int               first_flush_cycle;
  bit               done_error;
  int               init_cycle;
  int               release_cycle;
  bit               busy_seen;
  bit               expect_error;
  int               log_ways_model;
  int               log_ways_before;
  pb_maint_status_t last_status;
  int               ops_total;
  int               wb_live_cycle;
  bit               cmd_flushes;
  bit               collect_last;
  int               collect_end;
  bit               collect_expected;
  int               late_percent;
  int               late_starts;
  bit               late_last_cycle;
  int               late_bank;
  int               passed_total;

  function automatic bit all_complete();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!banks[bank].complete()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int last_final();
    int latest = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (banks[bank].last_final_cycle > latest) latest = banks[bank].last_final_cycle;
    end
    return latest;
  endfunction

  // Check the status outputs against the expected state
  function automatic void monitor();
    bit flush_way_shown = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (walk_valid[bank] && walk[bank].op == WALK_FLUSH_WAY) flush_way_shown = 1'b1;
    end

    // The level driven last is the one the engine sampled at the edge just passed
    if (walk_wb_live != '0) begin
      wb_live_cycle = cycle;
      if (phase != PH_COMMAND) fail("walker write-backs shown outside a command");
    end

    // Collect from the cycle after a flushing command is taken until its last answer is counted
    collect_expected = phase == PH_COMMAND && cmd_flushes && cycle > cmd_cycle &&
        !(all_complete() && cycle >= last_final() + COLLECT_FALL);
    if (phase != PH_RESET) begin
      if (wb_collect !== collect_expected) begin
        fail($sformatf("o_wb_collect %b, expected %b", wb_collect, collect_expected));
      end
      if (collect_last && !wb_collect && collect_end == NEVER) collect_end = cycle - 1;
    end
    collect_last = wb_collect;

    if (init_done !== status.init_done) fail("o_init_done differs from o_status.init_done");
    if (int'(status.log_ways) > LOG_WAYS_MAX) fail($sformatf("log_ways %0d", status.log_ways));
    if (flush_way_shown && !status.log_pending) fail("WALK_FLUSH_WAY shown before log_pending");

    case (phase)
      PH_RESET: ;

      PH_INIT: begin
        if (status.busy || status.done || status.error || status.log_pending) begin
          fail($sformatf("status %p during the initialization walk", status));
        end
        if (status.log_ways != '0) fail("log_ways not zero after reset");
        if (init_done) begin
          if (!all_complete()) begin
            fail("init_done before every set was initialized");
          end else if (cycle > last_final() + END_LIMIT) begin
            fail($sformatf("init_done %0d cycles after the last answer", cycle - last_final()));
          end
          for (int bank = 0; bank < NUM_BANKS; bank++) banks[bank].check_complete("init");
          init_cycle = cycle;
          phase = PH_IDLE;
          $display("tb_pb_maint: initialization walk done at cycle %0d", cycle);
        end else if (all_complete() && cycle > last_final() + END_LIMIT) begin
          fail("init_done did not rise after the last answer");
          init_cycle = cycle;
          phase = PH_IDLE;
        end
      end

      PH_IDLE: begin
        if (status.busy || status.done || status.error || status.log_pending) begin
          fail($sformatf("status %p while idle", status));
        end
        if (walk_valid != '0) fail("walker operation while idle");
        if (int'(status.log_ways) != log_ways_model) begin
          fail($sformatf("log_ways %0d while idle, expected %0d", status.log_ways, log_ways_model));
        end
      end

      PH_COMMAND: begin
        if (cycle > cmd_cycle) begin
          if (busy_seen && !status.busy && !status.done) fail("busy fell before done");
          if (status.busy) busy_seen = 1'b1;
          if (!busy_seen && !status.done && cycle >= cmd_cycle + BUSY_RISE_LIMIT) begin
            fail("busy did not rise after the command");
            busy_seen = 1'b1;
          end
          if (status.error && !status.done) fail("error without done");
        end

        // Hold the first flush of a grow back from the rise of log_pending
        if (cmd_op == MAINT_GROW_LOG && ways_change_cycle < 0) begin
          if (status.log_pending && pending_rise_cycle < 0) pending_rise_cycle = cycle;
          if (walk_valid != '0 && first_flush_cycle < 0) begin
            first_flush_cycle = cycle;
            if (pending_rise_cycle < 0) begin
              fail("first flush of a grow before log_pending rose");
            end else if (cycle - pending_rise_cycle < SETTLE_CYCLES) begin
              fail($sformatf(
                   "first flush of a grow %0d cycles after log_pending rose, at least %0d",
                   cycle - pending_rise_cycle,
                   SETTLE_CYCLES
                   ));
            end
          end
        end

        // Log way changes
        if (cmd_op == MAINT_GROW_LOG) begin
          if (int'(status.log_ways) == log_ways_before + 1 && ways_change_cycle < 0) begin
            ways_change_cycle = cycle;
            if (!all_complete()) begin
              fail($sformatf("log_ways raised with %0d flushes unanswered", missing_total()));
            end
            if (walk_wb_live != '0) fail("log_ways raised while a bank shows walker write-backs");
            if (status.log_pending) fail("log_pending still set when log_ways rose");
            if (!last_status.log_pending)
              fail("log_pending not set in the cycle before log_ways rose");
          end else if (ways_change_cycle < 0) begin
            if (int'(status.log_ways) != log_ways_before) begin
              fail($sformatf("log_ways %0d during a grow from %0d", status.log_ways, log_ways_before
                   ));
            end
            if (!status.log_pending && cycle >= cmd_cycle + BUSY_RISE_LIMIT) begin
              fail("log_pending low during a grow");
            end
          end else if (status.log_pending) begin
            fail("log_pending set after the grow");
          end
        end else if (cmd_op == MAINT_SHRINK_LOG) begin
          if (status.log_pending) fail("log_pending set during a shrink");
          if (int'(status.log_ways) == log_ways_before - 1 && ways_change_cycle < 0) begin
            ways_change_cycle = cycle;
            if (cycle > cmd_cycle + 1) begin
              fail($sformatf("log_ways lowered %0d cycles after the command", cycle - cmd_cycle));
            end
          end else if (ways_change_cycle < 0 && int'(status.log_ways) != log_ways_before) begin
            fail($sformatf("log_ways %0d during a shrink from %0d", status.log_ways, log_ways_before
                 ));
          end
        end else begin
          if (status.log_pending) fail("log_pending set during a flush");
          if (int'(status.log_ways) != log_ways_before) fail("log_ways changed during a flush");
        end

        if (status.done) finish_command();
      end

      default: ;
    endcase

    if (phase != PH_RESET && last_status.init_done && !status.init_done) fail("init_done fell");
    last_status = status;
  endfunction

  function automatic int missing_total();
    int count = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) count += banks[bank].missing();
    return count;
  endfunction

  // Check the end of a command at its done pulse
  function automatic void finish_command();
    int errors_answered = 0;
    done_cycle = cycle;
    done_error = status.error;
    if (!all_complete()) fail($sformatf("done with %0d operations unanswered", missing_total()));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      errors_answered += banks[bank].error_answers;
      banks[bank].check_complete(cmd_op.name());
    end
    if (cmd_op != MAINT_SHRINK_LOG && cycle > last_final() + END_LIMIT &&
        cycle > wb_live_cycle + END_LIMIT) begin
      fail($sformatf("done %0d cycles after the last answer and %0d after the last write-back",
                     cycle - last_final(), cycle - wb_live_cycle - 1));
    end

    // The last write-back completes in the first cycle whose level is low
    if (walk_wb_live != '0) begin
      fail("done while a bank still shows walker write-backs");
    end else if (wb_live_cycle >= cmd_cycle && cycle == wb_live_cycle + 1) begin
      fail("done in the cycle in which the last write-back completed");
    end
    // Every write-back held at the command or collected during its walk has ended, and done
    // has not waited for those started after the walk
    if (cmd_flushes) begin
      int due = last_final();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        passed_total += banks[bank].check_demand(cmd_cycle, collect_end);
        if (banks[bank].due_last > due) due = banks[bank].due_last;
        if (banks[bank].live_until > due) due = banks[bank].live_until;
      end
      if (cycle > due + END_LIMIT) begin
        fail($sformatf("done %0d cycles after the last write-back it had to wait for", cycle - due
             ));
      end
    end
    if (status.error != (expect_error || errors_answered > 0)) begin
      fail($sformatf("error pulse %b, expected %b", status.error, errors_answered > 0));
    end
    case (cmd_op)
      MAINT_GROW_LOG: begin
        if (ways_change_cycle < 0) fail("grow ended without raising log_ways");
        if (first_flush_cycle < 0) begin
          fail("grow ended without a flush");
        end else if (pending_rise_cycle >= 0) begin
          $display("tb_pb_maint: first flush of the grow %0d cycles after log_pending rose",
                   first_flush_cycle - pending_rise_cycle);
        end
        log_ways_model = log_ways_before + 1;
      end
      MAINT_SHRINK_LOG: begin
        if (ways_change_cycle < 0) begin
          fail("shrink ended without lowering log_ways");
        end else if (cycle != ways_change_cycle + 1) begin
          fail($sformatf("shrink done %0d cycles after log_ways fell", cycle - ways_change_cycle));
        end
        log_ways_model = log_ways_before - 1;
      end
      default: ;
    endcase
    if (int'(status.log_ways) != log_ways_model) begin
      fail($sformatf("log_ways %0d at done, expected %0d", status.log_ways, log_ways_model));
    end
    phase = PH_IDLE;
  endfunction

  // Clock, models and checks
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (walk_valid[bank] && walk_ready[bank]) begin
          banks[bank].accept(walk[bank]);
          ops_total++;
        end
      end
    end
  end

  // Handshake rule seen from the bank side
  pb_walk_req_t held_walk[NUM_BANKS];
  logic [NUM_BANKS-1:0] held_valid;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (held_valid[bank] && (!walk_valid[bank] || walk[bank] != held_walk[bank])) begin
          fail($sformatf("bank %0d: walker operation withdrawn or changed before ready", bank));
        end
      end
      monitor();
    end

    // Start write-backs in the last cycles of collection, which the drain must wait for. One
    // started in the very last cycle reaches the engine only after the drain's first cycle.
    if (rst_n && phase == PH_COMMAND && wb_collect && all_complete()) begin
      if (late_last_cycle && cycle == last_final() + COLLECT_FALL - 1) begin
        banks[late_bank].start_demand(LATE_CYCLES);
        late_starts++;
      end else if ($urandom_range(99) < late_percent) begin
        banks[$urandom_range(NUM_BANKS - 1)].start_demand(int'($urandom_range(8, 1)));
        late_starts++;
      end
    end

    // Answer and drive ready for the next edge
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (rst_n) begin
        banks[bank].demand_traffic();
        walk_wb_live[bank] = banks[bank].level_now();
        banks[bank].track(wb_collect, collect_expected);
        banks[bank].respond(walk_rsp_valid[bank], walk_rsp[bank]);
        walk_ready[bank] = banks[bank].ready_now();
      end else begin
        walk_wb_live[bank] = 1'b0;
        walk_rsp_valid[bank] = 1'b0;
        walk_rsp[bank] = '0;
        walk_ready[bank] = 1'b0;
      end
      held_valid[bank] = rst_n && walk_valid[bank] && !walk_ready[bank];
      held_walk[bank]  = walk[bank];
    end
  end

  // Bank behavior for the next walk
  task automatic set_banks(int ready_percent, int capacity, int min_latency, int max_latency,
                           int retry_percent);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      banks[bank].ready_percent = ready_percent;
      banks[bank].capacity = capacity;
      banks[bank].min_latency = min_latency;
      banks[bank].max_latency = max_latency;
      banks[bank].retry_percent = retry_percent;
    end
  endtask

  // Write-backs held after flush answers in the next walk
  task automatic set_holds(int percent, int min_cycles, int max_cycles);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      banks[bank].hold_percent = percent;
      banks[bank].hold_min = min_cycles;
      banks[bank].hold_max = max_cycles;
    end
  endtask

  // Demand write-backs started in every bank, and in the last cycles of collection
  task automatic set_traffic(int percent, int min_cycles, int max_cycles, int late);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      banks[bank].traffic_percent = percent;
      banks[bank].traffic_min = min_cycles;
      banks[bank].traffic_max = max_cycles;
    end
    late_percent = late;
  endtask

  // Expect the initialization walk of every bank
  function automatic void expect_init();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      banks[bank].expect_walk(WALK_INIT);
      for (int set = 0; set < SETS_PER_BANK; set++) banks[bank].add(set, 0);
    end
  endfunction

  // Drive after the checks and bank models of the cycle have run
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  // Reset for some cycles and expect the initialization walk after it
  task automatic reset_pulse(int cycles);
    $display("tb_pb_maint: reset for %0d cycles at cycle %0d", cycles, cycle);
    step();
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    phase = PH_RESET;
    for (int bank = 0; bank < NUM_BANKS; bank++) banks[bank].reset();
    repeat (cycles) step();

    // The engine must not leave reset with anything in flight
    if (walk_valid !== '0) fail("walker valid during reset");
    if (status.init_done !== 1'b0 || status.busy !== 1'b0 || status.done !== 1'b0 ||
        status.error !== 1'b0 || status.log_pending !== 1'b0 || status.log_ways !== '0) begin
      fail($sformatf("status %p during reset", status));
    end
    log_ways_model = 0;
    last_status = '0;
    expect_init();
    phase = PH_INIT;
    rst_n = 1'b1;
    release_cycle = cycle;
  endtask

  task automatic wait_init();
    int start = cycle;
    while (phase == PH_INIT) begin
      step();
      if (cycle - start > 20 * SETS_PER_BANK + 1000) begin
        fail("initialization walk did not end");
        phase = PH_IDLE;
      end
    end
  endtask

  // Send one command in the current cycle and set up the expected walk
  task automatic send(pb_maint_op_e op, int bank = 0, int set = 0, int way = 0);
    cmd_valid = 1'b1;
    cmd.op = op;
    cmd.bank = pb_bank_t'(bank);
    cmd.set = pb_set_t'(set);
    cmd.way = pb_way_t'(way);
    cmd_op = op;
    cmd_cycle = cycle;
    busy_seen = 1'b0;
    expect_error = 1'b0;
    ways_change_cycle = -1;
    pending_rise_cycle = -1;
    first_flush_cycle = -1;
    log_ways_before = log_ways_model;
    cmd_flushes = (op inside {MAINT_FLUSH_ALL, MAINT_FLUSH_SET_WAY}) ||
        (op == MAINT_GROW_LOG && log_ways_model < LOG_WAYS_MAX);
    collect_end = NEVER;
    for (int index = 0; index < NUM_BANKS; index++) begin
      banks[index].due_last = -1;
      case (op)
        MAINT_FLUSH_ALL: begin
          banks[index].expect_walk(WALK_FLUSH);
          for (int row = 0; row < SETS_PER_BANK; row++) begin
            for (int column = 0; column < NUM_WAYS; column++) banks[index].add(row, column);
          end
        end
        MAINT_FLUSH_SET_WAY: begin
          banks[index].expect_walk(WALK_FLUSH);
          if (index == bank) banks[index].add(set, way);
        end
        MAINT_GROW_LOG: begin
          banks[index].expect_walk(WALK_FLUSH_WAY);
          for (int row = 0; row < SETS_PER_BANK; row++) begin
            banks[index].add(row, LAST_WAY - log_ways_model);
          end
        end
        // A shrink sends nothing, so any operation is reported
        default: banks[index].expect_walk(WALK_CLEAR_WAY);
      endcase
    end
    phase = PH_COMMAND;
    $display("tb_pb_maint: %s bank %0d set %0d way %0d at cycle %0d, log ways %0d", op.name(),
             bank, set, way, cycle, log_ways_model);
    step();
    cmd_valid = 1'b0;
    cmd = '0;
  endtask

  task automatic wait_done();
    int start = cycle;
    int retries = 0;
    while (phase == PH_COMMAND) begin
      step();
      if (cycle - start > 40 * SETS_PER_BANK * NUM_WAYS + 1000) begin
        fail($sformatf(
             "%s did not finish, %0d operations unanswered", cmd_op.name(), missing_total()));
        phase = PH_IDLE;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) retries += banks[bank].retries;
    $display("tb_pb_maint: %s done at cycle %0d after %0d cycles, error %b, %0d retries so far",
             cmd_op.name(), done_cycle, done_cycle - cmd_cycle, done_error, retries);
    if (wb_live_cycle >= cmd_cycle) begin
      $display("tb_pb_maint: the last write-back of %s completed at cycle %0d", cmd_op.name(),
               wb_live_cycle + 1);
    end
  endtask

  task automatic run_command(pb_maint_op_e op, int bank = 0, int set = 0, int way = 0);
    send(op, bank, set, way);
    wait_done();
  endtask

  // Plant answers on single (set, way) pairs of the walk just sent
  function automatic void plant_retries(int bank, int set, int way, int count);
    banks[bank].forced_retries[key_of(set, way)] = count;
  endfunction

  function automatic void plant_error(int bank, int set, int way, int retries_first);
    banks[bank].error_after[key_of(set, way)] = retries_first;
  endfunction

  // Hold a demand write-back from before the command for LONG_HOLD cycles, which done must
  // wait for, and start a longer one once the engine has stopped collecting, which it must not
  task automatic held_demand(pb_maint_op_e op, int bank, int set, int way);
    int held_last;
    int late_last;
    banks[NUM_BANKS-1].start_demand(LONG_HOLD);
    held_last = cycle + LONG_HOLD - 1;
    late_last = -1;
    repeat (20) step();
    send(op, bank, set, way);
    while (phase == PH_COMMAND && collect_end == NEVER) step();
    if (phase == PH_COMMAND) begin
      banks[0].start_demand(2 * LONG_HOLD);
      late_last = cycle + 2 * LONG_HOLD - 1;
    end else begin
      fail($sformatf("%s ended before the engine stopped collecting", op.name()));
    end
    wait_done();
    if (done_cycle <= held_last) begin
      fail($sformatf("done at cycle %0d before the held write-back ended at %0d", done_cycle,
                     held_last));
    end
    if (late_last >= 0 && done_cycle > late_last) begin
      fail("done waited for a write-back started after the engine stopped collecting");
    end
  endtask

  int retries_before;
  int retries_after;
  int holds_total;
  int joins_total;

  initial begin
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    cycle = 0;
    errors = 0;
    ops_total = 0;
    wb_live_cycle = -1;
    cmd_flushes = 1'b0;
    collect_last = 1'b0;
    collect_end = NEVER;
    collect_expected = 1'b0;
    late_percent = 0;
    late_starts = 0;
    late_last_cycle = 1'b0;
    late_bank = 0;
    passed_total = 0;
    phase = PH_RESET;
    log_ways_model = 0;
    last_status = '0;
    held_valid = '0;
    walk_ready = '0;
    walk_rsp_valid = '0;
    walk_wb_live = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      banks[bank] = new(bank);
      walk_rsp[bank] = '0;
      held_walk[bank] = '0;
    end
    $display("tb_pb_maint: %0d banks of %0d sets", NUM_BANKS, SETS_PER_BANK);
    repeat (2) step();

    // Initialization with random ready, latency and retries, then a command at once
    set_banks(60, 3, 1, 10, 5);
    reset_pulse(3);
    wait_init();
    send(MAINT_FLUSH_SET_WAY, NUM_BANKS - 1, SETS_PER_BANK - 1, LAST_WAY);
    wait_done();

    // Flush every set and way under retries, with write-backs still held after some answers and
    // demand write-backs starting in every bank from here on
    set_banks(70, 4, 1, 12, 10);
    set_holds(30, 1, 40);
    set_traffic(2, 1, 300, 50);
    run_command(MAINT_FLUSH_ALL);

    // A demand write-back held from before the command, like a victim whose data waits
    set_banks(70, 3, 1, 6, 5);
    set_holds(0, 1, 1);
    held_demand(MAINT_FLUSH_SET_WAY, 0, 3, 5);

    // Quiet banks, and a write-back started in the last cycle of collection alone
    set_traffic(0, 1, 1, 0);
    late_last_cycle = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      late_bank = NUM_BANKS - 1 - bank;
      run_command(MAINT_FLUSH_SET_WAY, bank, 6, 1);
    end
    late_last_cycle = 1'b0;
    set_traffic(2, 1, 300, 50);

    // Hold one flushed line's write-back for 3,000 cycles, then for the shortest time
    set_holds(100, LONG_HOLD, LONG_HOLD);
    run_command(MAINT_FLUSH_SET_WAY, NUM_BANKS - 1, 9, 2);
    if (done_cycle - cmd_cycle <= LONG_HOLD) fail("the held write-back did not delay done");
    set_holds(100, 1, 1);
    run_command(MAINT_FLUSH_SET_WAY, 0, 4, 4);
    set_holds(0, 1, 1);

    // One set and way, answered with retries first, then the next command in the done cycle
    set_banks(50, 2, 1, 6, 0);
    send(MAINT_FLUSH_SET_WAY, 0, 5, 3);
    plant_retries(0, 5, 3, 4);
    wait_done();
    send(MAINT_FLUSH_SET_WAY, NUM_BANKS / 2, 1, 0);
    wait_done();

    // Error answers, one after a retry, raise the error pulse
    send(MAINT_FLUSH_SET_WAY, 1, 7, 9);
    plant_error(1, 7, 9, 2);
    wait_done();
    set_banks(80, 4, 1, 8, 10);
    set_holds(10, 1, 200);
    send(MAINT_FLUSH_ALL);
    plant_error(0, 3, 4, 0);
    plant_error(NUM_BANKS - 1, SETS_PER_BANK - 2, 15, 1);
    wait_done();

    // A clean flush after errors has no error pulse
    set_banks(100, 2, 2, 2, 0);
    run_command(MAINT_FLUSH_SET_WAY, 1, 7, 9);

    // Grow the logs twice under retries, then shrink once
    retries_before = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) retries_before += banks[bank].retries;
    set_banks(60, 4, 1, 12, 30);
    set_holds(50, 1, 30);
    send(MAINT_GROW_LOG);
    plant_retries(0, 0, 15, 3);
    wait_done();
    set_banks(90, 3, 3, 9, 20);
    set_holds(5, 100, 600);
    run_command(MAINT_GROW_LOG);
    retries_after = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) retries_after += banks[bank].retries;
    if (retries_after - retries_before < NUM_BANKS) fail("the grows saw too few retries");
    run_command(MAINT_SHRINK_LOG);

    // Shrink to no log ways, then grow with an error answer, which still adds the way
    set_banks(75, 4, 1, 5, 10);
    send(MAINT_SHRINK_LOG);
    wait_done();
    send(MAINT_GROW_LOG);
    plant_error(NUM_BANKS - 1, 17, 15, 1);
    wait_done();

    // A grow with a demand write-back held from before it
    set_banks(70, 3, 1, 6, 5);
    held_demand(MAINT_GROW_LOG, 0, 0, 0);

    // Reset in the middle of a flush with write-backs held
    set_banks(70, 4, 1, 12, 10);
    set_holds(50, 1, 100);
    send(MAINT_FLUSH_ALL);
    repeat (SETS_PER_BANK) step();

    // Initialization at full rate, one operation per bank per cycle
    set_banks(100, 8, 2, 2, 0);
    reset_pulse(2);
    wait_init();
    if (init_cycle - release_cycle > SETS_PER_BANK + FULL_RATE_SLACK) begin
      fail($sformatf("initialization at full rate took %0d cycles", init_cycle - release_cycle));
    end
    $display("tb_pb_maint: full-rate initialization took %0d cycles for %0d sets",
             init_cycle - release_cycle, SETS_PER_BANK);

    // A grow in the first cycle after the initialization, reset in its middle
    set_banks(60, 4, 1, 12, 30);
    send(MAINT_GROW_LOG);
    repeat (SETS_PER_BANK / 2) step();
    if (!status.log_pending) fail("log_pending low in the middle of a grow");
    reset_pulse(1);
    set_banks(70, 3, 1, 6, 5);
    wait_init();
    send(MAINT_GROW_LOG);
    wait_done();
    run_command(MAINT_SHRINK_LOG);

    // Reset in the middle of the initialization walk
    reset_pulse(2);
    repeat (SETS_PER_BANK / 2) step();
    if (phase != PH_INIT) fail("initialization walk ended before the reset in its middle");
    reset_pulse(1);
    wait_init();
    run_command(MAINT_FLUSH_SET_WAY, 0, 2, 4);
    repeat (20) step();

    $display("tb_pb_maint: %0d walker operations taken in %0d cycles", ops_total, cycle);
    holds_total = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) holds_total += banks[bank].holds;
    $display("tb_pb_maint: %0d flush answers held a write-back", holds_total);
    if (holds_total == 0) fail("no flush answer held a write-back");
    joins_total = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) joins_total += banks[bank].joins;
    $display("tb_pb_maint: %0d demand write-backs collected, %0d started in the last cycles",
             joins_total, late_starts);
    $display("tb_pb_maint: %0d demand write-backs started after collection were not waited for",
             passed_total);
    if (joins_total == 0 || late_starts == 0 || passed_total == 0) begin
      fail("too few demand write-backs around the commands");
    end
    if (errors == 0) begin
      $display("PASS tb_pb_maint");
      $finish;
    end else begin
      $display("FAIL tb_pb_maint: %0d errors", errors);
      $fatal(1);
    end
  end

  // Guard against a hang
  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("FAIL tb_pb_maint: watchdog after %0d cycles", cycle);
    $fatal(1);
  end

endmodule
