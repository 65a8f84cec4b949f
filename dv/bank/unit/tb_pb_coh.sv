// Coherence tracker smoke test

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_coh;
  import pb_pkg::*;
  import pb_bank_pkg::*;

  localparam int BANK_ID = 1;
  localparam int CYCLES = 20000;
  localparam int DRAIN_CYCLES = 2000;
  localparam int RESET_CYCLE = CYCLES / 2;
  localparam int RESET_LENGTH = 4;
  localparam int READY_LIMIT = 64;
  localparam int MAX_REPORTS = 20;
  localparam int ADDR_POOL = 12;
  localparam int SET_POOL = 3;
  localparam int TRACKER_CODES = 2 ** TRACKER_W;
  localparam int MIN_COMPLETIONS = 1000;

  logic clk;
  logic rst_n;

  // Unit ports
  pb_bk_look_t look;
  pb_bk_trk_look_t look_result;
  logic alloc_valid;
  pb_bk_trk_alloc_t alloc;
  pb_tracker_t info_idx;
  pb_bk_trk_info_t info;
  logic rsp_valid[NUM_CORES];
  pb_bank_snoop_rsp_t rsp[NUM_CORES];
  logic req_valid;
  pb_bk_coh_req_t req;
  logic req_take;
  logic fb_valid;
  pb_bk_fb_t fb;
  pb_tracker_t line_idx;
  pb_line_t line;
  logic release_pulse;
  logic err_valid;
  pb_err_report_t err;

  // Tracker model
  bit m_active[TRACKERS_PER_BANK];
  bit m_issued[TRACKERS_PER_BANK];
  pb_bk_trk_alloc_t m_alloc[TRACKERS_PER_BANK];
  pb_snoop_kind_e m_d_kind[TRACKERS_PER_BANK];
  int m_init_i[TRACKERS_PER_BANK][NUM_CORES];
  int m_init_d[TRACKERS_PER_BANK][NUM_CORES];
  int m_left_i[TRACKERS_PER_BANK][NUM_CORES];
  int m_left_d[TRACKERS_PER_BANK][NUM_CORES];
  bit m_has_data[TRACKERS_PER_BANK];
  pb_core_t m_data_core[TRACKERS_PER_BANK];
  bit m_line_known[TRACKERS_PER_BANK];
  pb_line_t m_line[TRACKERS_PER_BANK];
  int m_ready_age[TRACKERS_PER_BANK];

  // Completions on their way through the pipeline
  int fb_tracker[$];
  int fb_due[$];
  int last_due;

  // Outputs owed for the next cycle
  bit release_due;
  int err_due;
  pb_core_t err_core;
  pb_line_addr_t err_addr;
  pb_set_t err_set;
  pb_way_t err_way;

  // Request seen in the previous cycle
  bit prev_valid;
  bit prev_take;
  pb_bk_coh_req_t prev_req;

  // Lines and sets the trackers use
  pb_line_addr_t pool_addr[ADDR_POOL];
  pb_set_t pool_set[ADDR_POOL];

  // This cycle's answers as the model reads them
  bit rsp_expected[NUM_CORES];
  bit rsp_inval[NUM_CORES];

  int cycle;
  int errors;
  int checks;
  int allocations;
  int answers;
  int data_answers;
  int unexpected;
  int unexpected_two;
  int unexpected_four;
  int completions;
  int retries;
  int look_hits;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t (cycle %0d): %s", $time, cycle, message);
    end
  endfunction

  pb_coh #(
      .BANK_ID(BANK_ID)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_look           (look),
      .o_look           (look_result),
      .i_alloc_valid    (alloc_valid),
      .i_alloc          (alloc),
      .i_info_idx       (info_idx),
      .o_info           (info),
      .i_snoop_rsp_valid(rsp_valid),
      .i_snoop_rsp      (rsp),
      .o_req_valid      (req_valid),
      .o_req            (req),
      .i_req_take       (req_take),
      .i_fb_valid       (fb_valid),
      .i_fb             (fb),
      .i_line_idx       (line_idx),
      .o_line           (line),
      .o_release        (release_pulse),
      .o_err_valid      (err_valid),
      .o_err            (err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model queries
  function automatic int left_total(int tracker, int core);
    return m_left_i[tracker][core] + m_left_d[tracker][core];
  endfunction

  function automatic bit model_ready(int tracker);
    if (!m_active[tracker] || m_issued[tracker]) return 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (left_total(tracker, core) != 0) return 0;
    end
    return 1;
  endfunction

  function automatic bit addr_taken(pb_line_addr_t addr);
    for (int tracker = 0; tracker < TRACKERS_PER_BANK; tracker++) begin
      if (m_active[tracker] && m_alloc[tracker].addr == addr) return 1;
    end
    return 0;
  endfunction

  function automatic bit way_taken(pb_set_t set, pb_way_t way);
    for (int tracker = 0; tracker < TRACKERS_PER_BANK; tracker++) begin
      if (m_active[tracker] && m_alloc[tracker].set == set && m_alloc[tracker].way == way) return 1;
    end
    return 0;
  endfunction

  function automatic pb_line_t random_line();
    pb_line_t value;
    for (int word = 0; word < LINE_W / 32; word++) begin
      value.data[32*word+:32] = $urandom;
    end
    value.poison = GRANULES_PER_LINE'($urandom);
    return value;
  endfunction

  function automatic pb_bk_op_t random_op();
    pb_bk_op_t op;
    op = pb_bk_op_t'({$urandom, $urandom, $urandom, $urandom});
    op.op = pb_bk_op_e'($urandom_range(0, 19));
    op.src.kind = pb_bk_src_e'($urandom_range(0, 7));
    op.req_op = pb_bk_op_e'($urandom_range(0, 19));
    op.fab_state = pb_fab_state_e'($urandom_range(0, 2));
    op.lane = pb_lane_e'($urandom_range(0, NUM_LANES - 1));
    return op;
  endfunction

  // Expected lookup result
  function automatic pb_bk_trk_look_t model_look(pb_bk_look_t query);
    pb_bk_trk_look_t result;
    result = '0;
    for (int tracker = 0; tracker < TRACKERS_PER_BANK; tracker++) begin
      if (!m_active[tracker]) begin
        if (tracker < CORE_TRACKERS) result.free = 1'b1;
        continue;
      end
      if (m_alloc[tracker].addr == query.addr &&
          !(query.skip_tracker_valid && int'(query.skip_tracker) == tracker)) begin
        result.hit = 1'b1;
        result.idx = pb_tracker_t'(tracker);
      end
      if (m_alloc[tracker].set == query.set) result.set_ways[m_alloc[tracker].way] = 1'b1;
    end
    result.ext_free = !m_active[EXT_TRACKER];
    return result;
  endfunction

  // Clear the model as a reset does
  task automatic model_reset();
    for (int tracker = 0; tracker < TRACKERS_PER_BANK; tracker++) begin
      m_active[tracker] = 0;
      m_issued[tracker] = 0;
      m_has_data[tracker] = 0;
      m_line_known[tracker] = 0;
      m_ready_age[tracker] = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        m_left_i[tracker][core] = 0;
        m_left_d[tracker][core] = 0;
      end
    end
    fb_tracker.delete();
    fb_due.delete();
    last_due = 0;
    release_due = 0;
    err_due = 0;
    prev_valid = 0;
    prev_take = 0;
  endtask

  // Drive idle inputs
  task automatic drive_idle();
    look = '0;
    alloc_valid = 1'b0;
    alloc = '0;
    info_idx = '0;
    req_take = 1'b0;
    fb_valid = 1'b0;
    fb = '0;
    line_idx = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      rsp_valid[core] = 1'b0;
      rsp[core] = '0;
      rsp_expected[core] = 0;
      rsp_inval[core] = 0;
    end
  endtask

  // Start a tracker on a free line and way
  task automatic drive_alloc(bit force_alloc);
    int tracker;
    int pick;
    int candidates[$];
    bit external;

    alloc_valid = 1'b0;
    external = ($urandom_range(0, 99) < 20);
    if (external) begin
      if (!m_active[EXT_TRACKER]) candidates.push_back(EXT_TRACKER);
    end else begin
      for (int index = 0; index < CORE_TRACKERS; index++) begin
        if (!m_active[index]) candidates.push_back(index);
      end
    end
    if (candidates.size() == 0 && force_alloc) begin
      for (int index = 0; index < TRACKERS_PER_BANK; index++) begin
        if (!m_active[index]) candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return;
    tracker = candidates[$urandom_range(0, candidates.size()-1)];

    // Pick a line no tracker holds and a way no tracker of its set holds
    pick = -1;
    for (int attempt = 0; attempt < 8 && pick < 0; attempt++) begin
      int index;
      index = $urandom_range(0, ADDR_POOL - 1);
      if (!addr_taken(pool_addr[index])) pick = index;
    end
    if (pick < 0) return;

    alloc = '0;
    alloc.idx = pb_tracker_t'(tracker);
    alloc.kind = (tracker == EXT_TRACKER) ? TK_EXT : pb_bk_trk_kind_e'($urandom_range(0, 3));
    alloc.addr = pool_addr[pick];
    alloc.set = pool_set[pick];
    alloc.way = pb_way_t'($urandom);
    for (int attempt = 0; attempt < 16 && way_taken(alloc.set, alloc.way); attempt++) begin
      alloc.way = pb_way_t'($urandom);
    end
    if (way_taken(alloc.set, alloc.way)) return;
    alloc.mshr = pb_mshr_t'($urandom);
    alloc.data_slot = 1'($urandom_range(0, 1));
    alloc.op = random_op();

    // Expect no answer, one of either kind, or both kinds from each core
    m_d_kind[tracker] = ($urandom_range(0, 1) == 0) ? SNP_SHARED : SNP_INVALIDATE_D;
    for (int core = 0; core < NUM_CORES; core++) begin
      int roll;
      roll = $urandom_range(0, 99);
      m_init_i[tracker][core] = 0;
      m_init_d[tracker][core] = 0;
      if (roll >= 55 && roll < 70) begin
        m_init_i[tracker][core] = 1;
      end else if (roll >= 70 && roll < 88) begin
        m_init_d[tracker][core] = 1;
      end else if (roll >= 88) begin
        m_init_i[tracker][core] = 1;
        m_init_d[tracker][core] = 1;
      end
      alloc.answers[core] = pb_answer_count_t'(m_init_i[tracker][core] + m_init_d[tracker][core]);
    end
    alloc_valid = 1'b1;
  endtask

  // Answer outstanding snoops, and now and then send some that nobody expects
  task automatic drive_answers(bit allow_unexpected);
    bit data_planned[TRACKERS_PER_BANK];
    int idle_cores[$];
    int roll;
    int wanted;
    int sent;

    sent = 0;
    foreach (data_planned[tracker]) data_planned[tracker] = m_has_data[tracker];
    for (int core = 0; core < NUM_CORES; core++) begin
      int candidates[$];
      int tracker;
      bit inval;

      rsp_valid[core] = 1'b0;
      rsp[core] = '0;
      rsp_expected[core] = 0;
      rsp_inval[core] = 0;
      if ($urandom_range(0, 99) >= 30) continue;
      for (int index = 0; index < TRACKERS_PER_BANK; index++) begin
        if (m_active[index] && left_total(index, core) > 0) candidates.push_back(index);
      end
      if (candidates.size() == 0) continue;
      tracker = candidates[$urandom_range(0, candidates.size()-1)];
      if (m_left_i[tracker][core] > 0 && m_left_d[tracker][core] > 0) begin
        inval = 1'($urandom_range(0, 1));
      end else begin
        inval = (m_left_i[tracker][core] > 0);
      end
      rsp_valid[core] = 1'b1;
      rsp[core].core = pb_core_t'(core);
      rsp[core].tracker = pb_tracker_t'(tracker);
      rsp[core].kind = inval ? SNP_INVALIDATE_I : m_d_kind[tracker];
      rsp[core].line = random_line();
      if (!inval && !data_planned[tracker] && $urandom_range(0, 99) < 40) begin
        rsp[core].has_data = 1'b1;
        data_planned[tracker] = 1;
      end
      rsp_expected[core] = 1;
      rsp_inval[core] = inval;
    end

    // Send unexpected answers from idle cores, up to four in one cycle
    if (!allow_unexpected || $urandom_range(0, 99) >= 4) return;
    roll = $urandom_range(0, 99);
    wanted = (roll < 50) ? 1 : (roll < 70) ? 2 : (roll < 80) ? 3 : NUM_CORES;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!rsp_valid[core]) idle_cores.push_back(core);
    end
    idle_cores.shuffle();
    foreach (idle_cores[index]) begin
      if (sent == wanted) break;
      for (int attempt = 0; attempt < 4; attempt++) begin
        if (make_unexpected(idle_cores[index])) begin
          sent++;
          break;
        end
      end
    end
  endtask

  // Make one answer of an idle core that no tracker expects, if the kind drawn can be made now
  function automatic bit make_unexpected(int stray_core);
    pb_bank_snoop_rsp_t answer;
    answer = '0;
    answer.core = pb_core_t'(stray_core);
    answer.kind = pb_snoop_kind_e'($urandom_range(0, 2));
    answer.has_data = 1'($urandom_range(0, 1));
    answer.line = random_line();
    case ($urandom_range(0, 2))
      0: begin
        // A tracker code that is free or out of range
        int code;
        code = $urandom_range(0, TRACKER_CODES - 1);
        if (code < TRACKERS_PER_BANK && m_active[code]) return 0;
        answer.tracker = pb_tracker_t'(code);
      end
      1: begin
        // An active tracker that expects nothing more from this core
        int candidates[$];
        for (int index = 0; index < TRACKERS_PER_BANK; index++) begin
          if (m_active[index] && left_total(index, stray_core) == 0) candidates.push_back(index);
        end
        if (candidates.size() == 0) return 0;
        answer.tracker = pb_tracker_t'(candidates[$urandom_range(0, candidates.size()-1)]);
      end
      default: begin
        // A second answer of a kind already given, while the other kind is owed
        int candidates[$];
        int tracker;
        for (int index = 0; index < TRACKERS_PER_BANK; index++) begin
          bit both;
          both = (m_init_i[index][stray_core] == 1) && (m_init_d[index][stray_core] == 1);
          if (m_active[index] && both && left_total(index, stray_core) == 1) begin
            candidates.push_back(index);
          end
        end
        if (candidates.size() == 0) return 0;
        tracker = candidates[$urandom_range(0, candidates.size()-1)];
        answer.tracker = pb_tracker_t'(tracker);
        answer.kind = (m_left_i[tracker][stray_core] == 0) ? SNP_INVALIDATE_I : m_d_kind[tracker];
      end
    endcase
    rsp[stray_core] = answer;
    rsp_valid[stray_core] = 1'b1;
    rsp_expected[stray_core] = 0;
    return 1;
  endfunction

  // Feed back the completion that reaches the decision stage now
  task automatic drive_feedback();
    fb_valid = 1'b0;
    fb = '0;
    info_idx = pb_tracker_t'($urandom_range(0, TRACKERS_PER_BANK - 1));
    if (fb_due.size() > 0 && fb_due[0] == cycle) begin
      fb_valid = 1'b1;
      fb.src.kind = SRC_COH;
      fb.src.core = pb_core_t'($urandom);
      fb.tracker = pb_tracker_t'(fb_tracker[0]);
      fb.op = BOP_COH_DONE;
      fb.retry = ($urandom_range(0, 99) < 25);
      info_idx = fb.tracker;
    end else if ($urandom_range(0, 99) < 30) begin
      // Feedback of another source, which the trackers ignore
      fb_valid = 1'b1;
      fb.src.kind = pb_bk_src_e'($urandom_range(0, 6));
      fb.src.core = pb_core_t'($urandom);
      fb.tracker = pb_tracker_t'($urandom_range(0, TRACKERS_PER_BANK - 1));
      fb.retry = 1'($urandom_range(0, 1));
    end
  endtask

  // Look up a tracked line, a pool line or a random one
  task automatic drive_look();
    int active_list[$];
    int roll;

    for (int index = 0; index < TRACKERS_PER_BANK; index++) begin
      if (m_active[index]) active_list.push_back(index);
    end
    look = '0;
    roll = $urandom_range(0, 99);
    if (roll < 50 && active_list.size() > 0) begin
      int tracker;
      tracker   = active_list[$urandom_range(0, active_list.size()-1)];
      look.addr = m_alloc[tracker].addr;
      look.set  = m_alloc[tracker].set;
    end else if (roll < 85) begin
      int index;
      index = $urandom_range(0, ADDR_POOL - 1);
      look.addr = pool_addr[index];
      look.set = pool_set[index];
    end else begin
      look.addr = pb_line_addr_t'({$urandom, $urandom});
      look.set  = pb_set_t'($urandom);
    end
    look.skip_mshr_valid = 1'($urandom_range(0, 1));
    look.skip_mshr = pb_mshr_t'($urandom);
    look.skip_tracker_valid = ($urandom_range(0, 99) < 30);
    look.skip_tracker = pb_tracker_t'($urandom_range(0, TRACKERS_PER_BANK - 1));
  endtask

  // Compare the outputs with the model before the edge
  task automatic check_outputs(bit after_reset);
    pb_bk_trk_look_t expected_look;

    // Lookup
    checks++;
    expected_look = model_look(look);
    if (look_result.hit !== expected_look.hit) begin
      fail($sformatf("look hit %0b, model %0b", look_result.hit, expected_look.hit));
    end else if (expected_look.hit && look_result.idx !== expected_look.idx) begin
      fail($sformatf("look idx %0d, model %0d", look_result.idx, expected_look.idx));
    end
    if (look_result.hit) look_hits++;
    if (look_result.set_ways !== expected_look.set_ways) begin
      fail($sformatf("set_ways %h, model %h", look_result.set_ways, expected_look.set_ways));
    end
    if (look_result.free !== expected_look.free) begin
      fail($sformatf("free %0b, model %0b", look_result.free, expected_look.free));
    end else if (expected_look.free && (int'(look_result.free_idx) >= CORE_TRACKERS ||
                                        m_active[look_result.free_idx])) begin
      fail($sformatf("free_idx %0d is not a free core-side tracker", look_result.free_idx));
    end
    if (look_result.ext_free !== expected_look.ext_free) begin
      fail($sformatf("ext_free %0b, model %0b", look_result.ext_free, expected_look.ext_free));
    end

    // Information of the completing tracker
    if (m_active[info_idx]) begin
      pb_bk_trk_alloc_t held;
      held = m_alloc[info_idx];
      checks++;
      if (info.kind !== held.kind || info.addr !== held.addr || info.way !== held.way ||
          info.mshr !== held.mshr || info.op !== held.op) begin
        fail($sformatf("info of tracker %0d differs from its allocation", info_idx));
      end
      if (info.has_data !== m_has_data[info_idx]) begin
        fail($sformatf("info has_data %0b, model %0b", info.has_data, m_has_data[info_idx]));
      end else if (m_has_data[info_idx] && info.data_core !== m_data_core[info_idx]) begin
        fail($sformatf("info data_core %0d, model %0d", info.data_core, m_data_core[info_idx]));
      end
    end

    // Collected line
    if (m_line_known[line_idx]) begin
      checks++;
      if (line !== m_line[line_idx]) begin
        fail($sformatf("line of tracker %0d differs from the data answered", line_idx));
      end
    end

    // Completion request
    if (req_valid === 1'b1) begin
      int tracker;
      tracker = int'(req.tracker);
      checks++;
      if (tracker >= TRACKERS_PER_BANK || !model_ready(tracker)) begin
        fail($sformatf("request for tracker %0d, which is not waiting to complete", tracker));
      end else begin
        pb_bk_trk_alloc_t held;
        held = m_alloc[tracker];
        if (req.kind !== held.kind || req.addr !== held.addr || req.set !== held.set ||
            req.way !== held.way || req.data_slot !== held.data_slot || req.op !== held.op) begin
          fail($sformatf("request of tracker %0d differs from its allocation", tracker));
        end
      end
      if (prev_valid && !prev_take && req !== prev_req) begin
        fail("request changed before it was taken");
      end
    end else if (req_valid !== 1'b0) begin
      fail("request valid unknown");
    end else if (prev_valid && !prev_take) begin
      fail("request withdrawn before it was taken");
    end

    // Every tracker waiting to complete is offered in time
    for (int tracker = 0; tracker < TRACKERS_PER_BANK; tracker++) begin
      if (model_ready(tracker) && !(req_valid && int'(req.tracker) == tracker)) begin
        m_ready_age[tracker]++;
        if (m_ready_age[tracker] == READY_LIMIT) begin
          fail($sformatf("tracker %0d waited %0d cycles to be offered", tracker, READY_LIMIT));
        end
      end else begin
        m_ready_age[tracker] = 0;
      end
    end

    // Release and error pulses
    checks++;
    if (release_pulse !== release_due) begin
      fail($sformatf("release %0b, model %0b", release_pulse, release_due));
    end
    if (err_valid !== (err_due != 0) || int'(err.count) != err_due ||
        err.kinds !== ((err_due != 0) ? (pb_err_kinds_t'(1) << ERR_CORE_ANSWER) : '0)) begin
      fail($sformatf(
           "error report %0b of %0d answers, kinds %h, model %0d answers",
           err_valid,
           err.count,
           err.kinds,
           err_due
           ));
    end else if (err_due != 0 && (err.rec.kind !== ERR_CORE_ANSWER || err.rec.core !== err_core ||
                                  int'(err.rec.bank) != BANK_ID || err.rec.addr !== err_addr ||
                                  err.rec.set !== err_set || err.rec.way !== err_way)) begin
      fail($sformatf(
           "error record kind %0d core %0d bank %0d addr %h, model core %0d addr %h",
           err.rec.kind,
           err.rec.core,
           err.rec.bank,
           err.rec.addr,
           err_core,
           err_addr
           ));
    end

    // Nothing survives a reset
    if (after_reset) begin
      checks++;
      if (req_valid || !look_result.free || !look_result.ext_free || look_result.hit ||
          look_result.set_ways != '0) begin
        fail("tracker state left after reset");
      end
    end
  endtask

  // Apply the edge to the model
  task automatic apply_edge();
    bit new_release;
    int new_err;
    pb_core_t new_err_core;
    pb_line_addr_t new_err_addr;
    pb_set_t new_err_set;
    pb_way_t new_err_way;

    new_release = 0;
    new_err = 0;
    new_err_core = '0;
    new_err_addr = '0;
    new_err_set = '0;
    new_err_way = '0;

    // Answers
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!rsp_valid[core]) continue;
      if (rsp_expected[core]) begin
        int tracker;
        tracker = int'(rsp[core].tracker);
        answers++;
        if (rsp_inval[core]) m_left_i[tracker][core]--;
        else m_left_d[tracker][core]--;
        if (rsp[core].has_data) begin
          data_answers++;
          m_has_data[tracker] = 1;
          m_data_core[tracker] = pb_core_t'(core);
          m_line[tracker] = rsp[core].line;
          m_line_known[tracker] = 1;
        end
      end else begin
        // Every unexpected answer counts, and the lowest core is the record
        unexpected++;
        new_err++;
        if (new_err == 1) begin
          new_err_core = pb_core_t'(core);
          if (int'(rsp[core].tracker) < TRACKERS_PER_BANK && m_active[rsp[core].tracker]) begin
            new_err_addr = m_alloc[rsp[core].tracker].addr;
            new_err_set  = m_alloc[rsp[core].tracker].set;
            new_err_way  = m_alloc[rsp[core].tracker].way;
          end
        end
      end
    end
    if (new_err == 2) unexpected_two++;
    if (new_err == NUM_CORES) unexpected_four++;

    // Completion taken into the pipeline
    if (req_take) begin
      int due;
      m_issued[req.tracker] = 1;
      due = cycle + 2 + $urandom_range(0, 3);
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      fb_tracker.push_back(int'(req.tracker));
      fb_due.push_back(due);
    end

    // Completion decided
    if (fb_valid && fb.src.kind == SRC_COH) begin
      void'(fb_tracker.pop_front());
      void'(fb_due.pop_front());
      m_issued[fb.tracker] = 0;
      if (fb.retry) begin
        retries++;
      end else begin
        completions++;
        m_active[fb.tracker] = 0;
        new_release = 1;
      end
    end

    // Allocation
    if (alloc_valid) begin
      allocations++;
      m_active[alloc.idx] = 1;
      m_issued[alloc.idx] = 0;
      m_alloc[alloc.idx] = alloc;
      m_has_data[alloc.idx] = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        m_left_i[alloc.idx][core] = m_init_i[alloc.idx][core];
        m_left_d[alloc.idx][core] = m_init_d[alloc.idx][core];
      end
    end

    prev_valid = req_valid;
    prev_take = req_take;
    prev_req = req;
    release_due = new_release;
    err_due = new_err;
    err_core = new_err_core;
    err_addr = new_err_addr;
    err_set = new_err_set;
    err_way = new_err_way;
  endtask

  initial begin
    int tracker;
    bit first_after_reset;

    errors = 0;
    checks = 0;
    allocations = 0;
    answers = 0;
    data_answers = 0;
    unexpected = 0;
    unexpected_two = 0;
    unexpected_four = 0;
    completions = 0;
    retries = 0;
    look_hits = 0;
    cycle = 0;
    for (int index = 0; index < ADDR_POOL; index++) begin
      pool_set[index] = pb_set_t'($urandom);
      if (index >= SET_POOL) pool_set[index] = pool_set[index%SET_POOL];
      pool_addr[index] = pb_bk_line(pb_tag_t'($urandom), pool_set[index], pb_bank_t'(BANK_ID));
    end
    for (int index = 0; index < TRACKERS_PER_BANK; index++) m_alloc[index] = '0;

    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    first_after_reset = 1;
    $display("tb_pb_coh: %0d cycles of allocations, answers and completions, reset at cycle %0d",
             CYCLES, RESET_CYCLE);

    for (cycle = 0; cycle < CYCLES + DRAIN_CYCLES; cycle++) begin
      bit traffic;
      bit idle;
      traffic = (cycle < CYCLES);
      if (cycle % 5000 == 0) begin
        $display("tb_pb_coh: cycle %0d, %0d allocations, %0d completions, %0d errors", cycle,
                 allocations, completions, errors);
      end

      // Reset in mid-traffic
      if (cycle == RESET_CYCLE) begin
        $display("tb_pb_coh: reset with %0d completions done", completions);
        rst_n = 1'b0;
        drive_idle();
        repeat (RESET_LENGTH) @(posedge clk);
        model_reset();
        #1;
        rst_n = 1'b1;
        first_after_reset = 1;
      end

      // Drive this cycle's inputs, an allocation first after a reset
      drive_look();
      alloc_valid = 1'b0;
      if (first_after_reset || (traffic && $urandom_range(0, 99) < 20)) begin
        drive_alloc(first_after_reset);
      end
      drive_answers(traffic);
      req_take = req_valid && ($urandom_range(0, 99) < 60);
      drive_feedback();
      line_idx = pb_tracker_t'($urandom_range(0, TRACKERS_PER_BANK - 1));

      // Check before the edge
      @(negedge clk);
      check_outputs(first_after_reset);
      first_after_reset = 0;

      // Apply the edge
      @(posedge clk);
      apply_edge();
      #1;

      // Stop draining once every tracker is free
      idle = !traffic;
      for (tracker = 0; tracker < TRACKERS_PER_BANK; tracker++) begin
        if (m_active[tracker]) idle = 0;
      end
      if (idle && !release_due && err_due == 0) break;
    end

    // Every tracker completed
    for (tracker = 0; tracker < TRACKERS_PER_BANK; tracker++) begin
      if (m_active[tracker]) fail($sformatf("tracker %0d never completed", tracker));
    end
    $display(
        "tb_pb_coh: %0d allocations, %0d answers (%0d with data), %0d unexpected, %0d completions, %0d retries, %0d look hits, %0d checks",
        allocations, answers, data_answers, unexpected, completions, retries, look_hits, checks);
    $display("tb_pb_coh: %0d cycles with two unexpected answers, %0d with four", unexpected_two,
             unexpected_four);
    if (errors == 0 && completions >= MIN_COMPLETIONS && unexpected > 0 && unexpected_two > 0 &&
        unexpected_four > 0) begin
      $display("PASS tb_pb_coh");
      $finish;
    end else begin
      $display("FAIL tb_pb_coh: %0d errors, %0d completions", errors, completions);
      $fatal(1);
    end
  end

endmodule
