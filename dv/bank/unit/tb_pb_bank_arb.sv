// Bank arbiter smoke test

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_bank_arb;
  import pb_pkg::*;
  import pb_bank_pkg::*;

  localparam int CYCLES = 9000;
  localparam int DRAIN_CYCLES = 3000;
  localparam int CORE_QUEUES = 3 * NUM_CORES;
  localparam int SRC_INDEX_Q = CORE_QUEUES;
  localparam int SRC_WALK_Q = CORE_QUEUES + 1;
  localparam int SRC_SNOOP_Q = CORE_QUEUES + 2;
  localparam int SRC_MSHR_Q = CORE_QUEUES + 3;
  localparam int SRC_COH_Q = CORE_QUEUES + 4;
  localparam int SOURCES = CORE_QUEUES + 5;
  localparam int WAIT_CYCLES = 16;
  localparam int DATA_AGE_LIMIT = 32;
  localparam int SILENT_AGE_LIMIT = 16;
  localparam int ANSWER_AGE_LIMIT = 8;
  localparam int SHARED_LINES = 6;
  localparam int AGE_BOUND = 2 * AGING_LIMIT;
  localparam int MAX_REPORTS = 20;

  // Classes, highest first, with the two tiers of demand
  localparam int CLASS_URGENT = 0;
  localparam int CLASS_FIRST = 1;
  localparam int CLASS_DATA = 2;
  localparam int CLASS_SILENT = 3;
  localparam int CLASS_LOW = 4;
  localparam int CLASS_INDEX = 5;

  logic clk;
  logic rst_n;

  // DUT ports
  logic fetch_valid[NUM_CORES];
  logic fetch_ready[NUM_CORES];
  pb_bank_req_t fetch_req[NUM_CORES];
  logic data_valid[NUM_CORES];
  logic data_ready[NUM_CORES];
  pb_bank_req_t data_req[NUM_CORES];
  pb_line_t data_line[NUM_CORES];
  logic low_valid[NUM_CORES];
  logic low_ready[NUM_CORES];
  pb_bank_req_t low_req[NUM_CORES];
  pb_line_t low_line[NUM_CORES];
  logic index_valid;
  pb_bank_req_t index_req;
  logic promote_valid;
  pb_promote_t promote;
  logic walk_valid;
  logic walk_ready;
  pb_walk_req_t walk;
  logic snoop_valid;
  logic snoop_ready;
  pb_fab_snoop_t snoop;
  logic mshr_req_valid;
  pb_bk_mshr_req_t mshr_req;
  logic mshr_req_take;
  logic coh_req_valid;
  pb_bk_coh_req_t coh_req;
  logic coh_req_take;
  pb_lane_room_t lane_room[NUM_CORES][NUM_LANES];
  logic resv_valid;
  pb_bk_lane_resv_t resv;
  logic stall;
  logic slot_busy;
  logic issue_valid;
  pb_bk_op_t issue;
  pb_line_t issue_line;
  logic pick;
  pb_bk_op_t pick_op;
  bit slot_free;
  bit issue_moves;
  pb_bk_op_t issue_seen;
  logic fb_valid;
  pb_bk_fb_t fb;
  logic wake;
  pb_bank_events_t events;

  // Models
  pb_bank_req_t model_queue[CORE_QUEUES + 1][$];
  pb_line_t model_line[CORE_QUEUES][$];
  logic model_promoted[CORE_QUEUES][$];
  pb_walk_req_t model_walk[$];
  pb_fab_snoop_t model_snoop[$];
  bit in_flight[SOURCES];
  bit waiting[SOURCES];
  int wait_age[SOURCES];
  int head_age[CORE_QUEUES];
  bit second_flight[NUM_CORES];
  bit second_decided[NUM_CORES];
  bit second_hold[NUM_CORES];
  bit second_offer[NUM_CORES];
  bit second_offer_next[NUM_CORES];
  pb_line_addr_t data_left[NUM_CORES][$];
  int mshr_wait;
  int coh_wait;
  int second_issues;
  int second_early;
  int blocked_fetches;
  int silent_taken;
  int held_slots;
  int walk_holds;
  int walk_age;
  int head_wait[CORE_QUEUES];
  int max_low_wait;
  int reserved[NUM_CORES][NUM_LANES];
  int occupied[NUM_CORES][NUM_LANES];
  pb_bk_op_t stage_t1;
  bit stage_t1_valid;
  pb_bk_op_t stage_row;
  bit stage_row_valid;
  pb_bk_op_t stage_decide;
  bit stage_decide_valid;
  pb_bk_op_t stage_t2;
  bit stage_t2_valid;
  int index_pushes;
  int index_size;
  int index_drops;
  int seen_drops;
  int issued[SOURCES];
  int retries;
  int errors;
  int checks;
  int next_id;
  bit generate_traffic;
  bit solo;
  bit held_r;
  bit held_next;
  bit second_retry_seen;
  bit busy;
  bit aging_load;
  bit long_stall;
  int aging_start;
  bit low_empty;
  bit walk_offered;
  int solo_core;
  bit mshr_seen;
  bit mshr_take_seen;
  bit coh_seen;
  bit coh_take_seen;
  bit mshr_pending;
  bit coh_pending;
  int mshr_served;
  int coh_served;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  pb_bank_arb #(
      .WAIT_CYCLES     (WAIT_CYCLES),
      .DATA_AGE_LIMIT  (DATA_AGE_LIMIT),
      .SILENT_AGE_LIMIT(SILENT_AGE_LIMIT),
      .ANSWER_AGE_LIMIT(ANSWER_AGE_LIMIT)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_fetch_valid    (fetch_valid),
      .o_fetch_ready    (fetch_ready),
      .i_fetch_req      (fetch_req),
      .i_data_valid     (data_valid),
      .o_data_ready     (data_ready),
      .i_data_req       (data_req),
      .i_data_line      (data_line),
      .i_low_valid      (low_valid),
      .o_low_ready      (low_ready),
      .i_low_req        (low_req),
      .i_low_line       (low_line),
      .i_index_valid    (index_valid),
      .i_index_req      (index_req),
      .i_promote_valid  (promote_valid),
      .i_promote        (promote),
      .i_walk_valid     (walk_valid),
      .o_walk_ready     (walk_ready),
      .i_walk           (walk),
      .i_ext_snoop_valid(snoop_valid),
      .o_ext_snoop_ready(snoop_ready),
      .i_ext_snoop      (snoop),
      .i_mshr_req_valid (mshr_req_valid),
      .i_mshr_req       (mshr_req),
      .o_mshr_req_take  (mshr_req_take),
      .i_coh_req_valid  (coh_req_valid),
      .i_coh_req        (coh_req),
      .o_coh_req_take   (coh_req_take),
      .i_lane_room      (lane_room),
      .o_resv_valid     (resv_valid),
      .o_resv           (resv),
      .i_stall          (stall),
      .i_slot_busy      (slot_busy),
      .o_issue_valid    (issue_valid),
      .o_issue          (issue),
      .o_issue_line     (issue_line),
      .i_fb_valid       (fb_valid),
      .i_fb             (fb),
      .i_wake           (wake),
      .o_events         (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference tables of the request kinds
  function automatic pb_lane_e answer_lane(pb_req_op_e op);
    if (op == RQ_FETCH) return LANE_FETCH;
    if (op == RQ_PREFETCH || op == RQ_LOG_READ || op == RQ_LOG_WRITE) return LANE_PREFETCH;
    return LANE_DATA;
  endfunction

  function automatic int answer_beats(pb_req_op_e op);
    if (op == RQ_INDEX_UPDATE) return 0;
    if (op == RQ_WRITEBACK || op == RQ_LOG_WRITE || op == RQ_CBO_CLEAN || op == RQ_CBO_FLUSH ||
        op == RQ_CBO_INVAL) begin
      return 1;
    end
    return 2;
  endfunction

  function automatic bit slot_op(pb_req_op_e op);
    return op != RQ_INDEX_UPDATE;
  endfunction

  function automatic int source_of(pb_bk_src_t src);
    if (src.kind == SRC_FETCH) return int'(src.core);
    if (src.kind == SRC_DATA) return NUM_CORES + int'(src.core);
    if (src.kind == SRC_LOW) return 2 * NUM_CORES + int'(src.core);
    if (src.kind == SRC_INDEX) return SRC_INDEX_Q;
    if (src.kind == SRC_WALK) return SRC_WALK_Q;
    if (src.kind == SRC_SNOOP) return SRC_SNOOP_Q;
    if (src.kind == SRC_MSHR) return SRC_MSHR_Q;
    return SRC_COH_Q;
  endfunction

  function automatic pb_bank_req_t random_req(int kind, int core);
    pb_bank_req_t req;
    int pick;
    req = '0;
    req.core = pb_core_t'(core);
    req.id = REQ_ID_W'(next_id);
    next_id++;
    req.addr = pb_line_addr_t'({$urandom, $urandom});
    if ($urandom_range(0, 99) < 25) req.addr = pb_line_addr_t'($urandom_range(1, SHARED_LINES));
    pick = $urandom_range(0, 99);
    if (kind == 0) begin
      req.op = RQ_FETCH;
      req.demand = pick[0];
    end else if (kind == 1) begin
      req.op = pb_req_op_e'($urandom_range(int'(RQ_READ_SHARED), int'(RQ_CBO_INVAL)));
    end else if (kind == 2) begin
      req.op = (pick < 60) ? RQ_PREFETCH : (pick < 80) ? RQ_LOG_READ : RQ_LOG_WRITE;
      req.log_line = pb_log_line_t'($urandom);
      req.demand = (req.op == RQ_PREFETCH) && (pick < 3);
    end else begin
      req.op = RQ_INDEX_UPDATE;
      req.idx_ptr = pb_idx_ptr_t'($urandom);
    end
    return req;
  endfunction

  // Which class a ready source belongs to, from the model
  function automatic bit mshr_silent();
    return mshr_req.kind == MREQ_FILL && !mshr_req.answer;
  endfunction

  function automatic bit coh_silent();
    return coh_req.kind != TK_REQUEST;
  endfunction

  function automatic bit low_promoted(int source);
    return model_promoted[source].size() != 0 && model_promoted[source][0];
  endfunction

  function automatic bit low_hurry(int source);
    bit hurry;
    hurry = head_age[source] >= AGING_LIMIT;
    foreach (model_promoted[source][entry]) begin
      hurry |= model_promoted[source][entry];
    end
    return hurry;
  endfunction

  function automatic int class_of(int source);
    if (source == SRC_MSHR_Q) begin
      return (mshr_silent() && mshr_wait < SILENT_AGE_LIMIT) ? CLASS_SILENT : CLASS_URGENT;
    end
    if (source == SRC_COH_Q) begin
      if (coh_silent()) return (coh_wait < SILENT_AGE_LIMIT) ? CLASS_SILENT : CLASS_URGENT;
      return (coh_wait < ANSWER_AGE_LIMIT) ? CLASS_DATA : CLASS_URGENT;
    end
    if (source == SRC_SNOOP_Q) return CLASS_URGENT;
    if (source < NUM_CORES) return CLASS_FIRST;
    if (source < 2 * NUM_CORES)
      return (head_age[source] >= DATA_AGE_LIMIT) ? CLASS_FIRST : CLASS_DATA;
    if (source < CORE_QUEUES) begin
      if (low_promoted(source)) return CLASS_URGENT;
      return low_hurry(source) ? CLASS_FIRST : CLASS_LOW;
    end
    if (source == SRC_WALK_Q) return (walk_age >= AGING_LIMIT) ? CLASS_FIRST : CLASS_LOW;
    return CLASS_INDEX;
  endfunction

  // Entry a fetch queue offers: the head, or the next entry of another line
  // while the head is in the pipeline, or none. The second entry is offered
  // from a register, after a cycle in which the queue saw no issue or outcome.
  function automatic bit second_ready(int queue);
    return in_flight[queue] && model_queue[queue].size() > 1 && !second_flight[queue] &&
        !second_decided[queue] && !second_hold[queue] &&
        model_queue[queue][1].addr != model_queue[queue][0].addr;
  endfunction

  function automatic int offered_entry(int queue);
    if (model_queue[queue].size() == 0) return -1;
    if (!in_flight[queue] && !waiting[queue] && !second_flight[queue]) return 0;
    if (second_offer[queue]) return 1;
    return -1;
  endfunction

  // A fetch waits behind every data request of its own core for the same line,
  // and one cycle more behind a data request that has just left
  function automatic bit fetch_blocked(int core, int entry);
    foreach (model_queue[NUM_CORES+core][data]) begin
      if (model_queue[NUM_CORES+core][data].addr == model_queue[core][entry].addr) return 1'b1;
    end
    foreach (data_left[core][data]) begin
      if (data_left[core][data] == model_queue[core][entry].addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A first-tier low head with lane room that needs the slot keeps an aged
  // walker step out of the round while the slot is busy
  function automatic bit low_waits_slot();
    for (int queue = 2 * NUM_CORES; queue < CORE_QUEUES; queue++) begin
      pb_bank_req_t head;
      if (model_queue[queue].size() == 0 || in_flight[queue] || waiting[queue]) continue;
      if (class_of(queue) != CLASS_FIRST) continue;
      head = model_queue[queue][0];
      if (!slot_op(head.op)) continue;
      if (answer_beats(head.op) > int'(lane_room[queue%NUM_CORES][answer_lane(head.op)])) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit model_ready(int source, bit slot_free);
    int beats;
    pb_lane_e lane;
    int core;
    bit slot;
    beats = 0;
    lane  = LANE_FETCH;
    core  = 0;
    slot  = 1'b1;
    if (source < NUM_CORES) begin
      int entry;
      entry = offered_entry(source);
      if (entry < 0) return 1'b0;
      if (fetch_blocked(source, entry)) return 1'b0;
      beats = 2;
      lane  = LANE_FETCH;
      core  = source;
      if (beats > int'(lane_room[core][lane])) return 1'b0;
      return slot_free;
    end
    if (in_flight[source] || waiting[source]) return 1'b0;
    if (source <= SRC_INDEX_Q) begin
      if (model_queue[source].size() == 0) return 1'b0;
      beats = answer_beats(model_queue[source][0].op);
      lane  = answer_lane(model_queue[source][0].op);
      core  = (source == SRC_INDEX_Q) ? int'(model_queue[source][0].core) : source % NUM_CORES;
      slot  = slot_op(model_queue[source][0].op);
    end else if (source == SRC_WALK_Q) begin
      if (model_walk.size() == 0) return 1'b0;
      slot = (model_walk[0].op != WALK_INIT) && (model_walk[0].op != WALK_CLEAR_WAY);
    end else if (source == SRC_SNOOP_Q) begin
      if (model_snoop.size() == 0) return 1'b0;
    end else if (source == SRC_MSHR_Q) begin
      if (!mshr_pending) return 1'b0;
      beats = mshr_silent() ? 0 : 2;
      lane  = answer_lane(pb_req_op_e'(mshr_req.waiter.op[3:0]));
      core  = int'(mshr_req.waiter.core);
    end else begin
      if (!coh_pending) return 1'b0;
      beats = coh_silent() ? 0 : 2;
      lane  = LANE_DATA;
      core  = int'(coh_req.op.core);
      slot  = coh_req.data_slot;
    end
    if (beats > int'(lane_room[core][lane])) return 1'b0;
    if (slot && !slot_free) return 1'b0;
    if (slot && class_of(source) == CLASS_LOW && held_r) return 1'b0;
    if (source == SRC_WALK_Q && class_of(
            source
        ) == CLASS_FIRST && !slot_free && low_waits_slot()) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // A fetch queue offers a head that its lane, the slot or a data request holds
  // back. The arbiter registers this, so a low slot op waits a cycle later.
  function automatic bit fetch_held(bit slot_free);
    for (int core = 0; core < NUM_CORES; core++) begin
      if (offered_entry(core) >= 0 && !model_ready(core, slot_free)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check the pick of this cycle against the model. A slot op must not
  // follow the issued op into A1, nor join an op that a stall holds there.
  task automatic check_issue();
    int source;
    int best;
    slot_free = !((issue_valid && issue.data_slot) || (stall && slot_busy));
    best = CLASS_INDEX + 1;
    for (int other = 0; other < SOURCES; other++) begin
      if (model_ready(other, slot_free) && class_of(other) < best) begin
        best = class_of(other);
      end
    end
    if (!pick) begin
      if (best <= CLASS_INDEX && !(issue_valid && stall)) begin
        fail($sformatf("nothing picked although class %0d was ready", best));
      end
      return;
    end
    checks++;
    source = source_of(pick_op.src);
    if (issue_valid && stall) fail("pick while the issued op is held");
    if (!model_ready(source, slot_free)) begin
      fail($sformatf("source %0d issued while not ready", source));
    end
    if (class_of(source) != best) begin
      fail($sformatf("source %0d of class %0d issued over class %0d", source, class_of(source), best
           ));
    end
    if (source <= SRC_INDEX_Q) begin
      pb_bank_req_t head;
      int entry;
      entry = (source < NUM_CORES) ? offered_entry(source) : 0;
      if (entry < 0) entry = 0;
      head = model_queue[source][entry];
      if (source < NUM_CORES && entry == 1) begin
        second_issues++;
        second_flight[source] = 1'b1;
      end
      if (source < NUM_CORES && entry == 0) in_flight[source] = 1'b1;
      if (pick_op.id != head.id || pick_op.op != pb_bk_op_e'({1'b0, head.op})) begin
        fail($sformatf(
             "source %0d issued id %0d op %0d, expected id %0d op %0d",
             source,
             pick_op.id,
             pick_op.op,
             head.id,
             head.op
             ));
      end
      if (head.op != RQ_LOG_READ && head.op != RQ_LOG_WRITE && pick_op.addr != head.addr) begin
        fail($sformatf("source %0d issued the wrong line", source));
      end
      if ((head.op == RQ_LOG_READ || head.op == RQ_LOG_WRITE) && (pick_op.set != pb_log_set(
              head.log_line
          ) || pick_op.way != pb_log_way(
              head.log_line
          ))) begin
        fail($sformatf("source %0d issued a log op at the wrong set or way", source));
      end
      if (source >= 2 * NUM_CORES && source < CORE_QUEUES) begin
        if (head_wait[source] > max_low_wait) max_low_wait = head_wait[source];
        if (head_wait[source] > AGE_BOUND) begin
          fail($sformatf("low queue %0d head waited %0d cycles", source, head_wait[source]));
        end
      end
    end
    if (resv_valid != (pick_op.resv_beats != '0)) fail("reservation does not follow the pick");
    if (source == SRC_MSHR_Q && !mshr_req_take) fail("MSHR request issued without take");
    if (source == SRC_COH_Q && !coh_req_take) fail("completion issued without take");
    if ((source == SRC_MSHR_Q && mshr_silent()) || (source == SRC_COH_Q && coh_silent())) begin
      silent_taken++;
    end
    if (source >= NUM_CORES) in_flight[source] = 1'b1;
    issued[source]++;
    if (source < CORE_QUEUES) head_wait[source] = 0;
  endtask

  // Check the line of the issued op, which its queue still holds
  task automatic check_line();
    int source;
    if (!issue_valid) return;
    source = source_of(issue.src);
    if (source >= NUM_CORES && source < CORE_QUEUES && issue_line != model_line[source][0]) begin
      fail($sformatf("source %0d issued the wrong line data", source));
    end
  endtask

  // Drive random traffic, play the tag pipeline and check every issue
  initial begin
    rst_n = 1'b0;
    errors = 0;
    checks = 0;
    next_id = 0;
    generate_traffic = 1'b1;
    index_pushes = 0;
    index_drops = 0;
    seen_drops = 0;
    max_low_wait = 0;
    retries = 0;
    mshr_pending = 1'b0;
    coh_pending = 1'b0;
    mshr_served = 0;
    coh_served = 0;
    stage_t1_valid = 1'b0;
    stage_t2_valid = 1'b0;
    stage_row_valid = 1'b0;
    stage_decide_valid = 1'b0;
    foreach (in_flight[source]) begin
      in_flight[source] = 1'b0;
      waiting[source] = 1'b0;
      wait_age[source] = 0;
      issued[source] = 0;
    end
    walk_age = 0;
    mshr_wait = 0;
    coh_wait = 0;
    held_r = 1'b0;
    second_issues = 0;
    second_early = 0;
    blocked_fetches = 0;
    silent_taken = 0;
    held_slots = 0;
    walk_holds = 0;
    aging_start = -1;
    for (int core = 0; core < NUM_CORES; core++) begin
      second_flight[core] = 1'b0;
      second_decided[core] = 1'b0;
      second_hold[core] = 1'b0;
      second_offer[core] = 1'b0;
      second_offer_next[core] = 1'b0;
    end
    foreach (head_age[queue]) begin
      head_age[queue]  = 0;
      head_wait[queue] = 0;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      fetch_valid[core] = 1'b0;
      data_valid[core] = 1'b0;
      low_valid[core] = 1'b0;
      fetch_req[core] = '0;
      data_req[core] = '0;
      low_req[core] = '0;
      data_line[core] = '0;
      low_line[core] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        reserved[core][lane]  = 0;
        occupied[core][lane]  = 0;
        lane_room[core][lane] = pb_lane_room_t'(LANE_DEPTH);
      end
    end
    index_valid = 1'b0;
    index_req = '0;
    promote_valid = 1'b0;
    promote = '0;
    walk_valid = 1'b0;
    walk = '0;
    snoop_valid = 1'b0;
    snoop = '0;
    mshr_req_valid = 1'b0;
    mshr_req = '0;
    coh_req_valid = 1'b0;
    coh_req = '0;
    stall = 1'b0;
    slot_busy = 1'b0;
    fb_valid = 1'b0;
    fb = '0;
    wake = 1'b0;

    // Check that no queue is ready in reset
    repeat (3) @(posedge clk);
    #1;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (fetch_ready[core] || data_ready[core] || low_ready[core]) fail("ready in reset");
    end
    if (walk_ready || snoop_ready) fail("ready in reset");
    rst_n = 1'b1;
    $display("tb_pb_bank_arb: reset released, %0d cycles of random traffic", CYCLES);

    for (int cycle = 0; cycle < CYCLES + DRAIN_CYCLES; cycle++) begin
      generate_traffic = (cycle < CYCLES);

      // Let one core fetch alone in every fourth phase, so that a queue's second
      // head meets no other demand while its first is in the pipeline
      solo = generate_traffic && ((cycle / 250) % 4 == 3);
      solo_core = (cycle / 1000) % NUM_CORES;

      // Once every 1000 cycles let the queues drain until the low queues are empty, load
      // fetches, one prefetch a core and walker steps that need no slot, and stall long
      // enough for the prefetches and the walker step to age behind the fetch in the issue
      // register. The low queues start empty so that no head waits through the whole stall.
      low_empty = 1'b1;
      for (int queue = 2 * NUM_CORES; queue < CORE_QUEUES; queue++) begin
        if (model_queue[queue].size() != 0) low_empty = 1'b0;
      end
      if (cycle % 1000 == 0) aging_start = -1;
      if (generate_traffic && aging_start < 0 && cycle % 1000 >= 600 && low_empty) begin
        aging_start = cycle;
      end
      aging_load = (aging_start >= 0) && (cycle >= aging_start) && (cycle < aging_start + 5);
      long_stall = (aging_start >= 0) && (cycle >= aging_start + 5) && (cycle < aging_start + 75);
      busy = generate_traffic && !solo && !(cycle % 1000 >= 500 && (aging_start < 0 ||
                                                                   cycle < aging_start + 75));
      if (cycle % 1000 == 0) begin
        $display("tb_pb_bank_arb: cycle %0d, %0d issues checked", cycle, checks);
      end

      // Drive this cycle's inputs just after the edge
      #1;
      stall = long_stall || (generate_traffic && ($urandom_range(0, 99) < 10));
      slot_busy = stage_t1_valid && stage_t1.data_slot;
      wake = ($urandom_range(0, 99) < 5);
      fb_valid = stage_t2_valid;
      fb = '0;
      if (stage_t2_valid) begin
        fb.src = stage_t2.src;
        fb.op = stage_t2.op;
        fb.mshr = stage_t2.mshr;
        fb.tracker = stage_t2.tracker;
        fb.retry = ($urandom_range(0, 99) < 15);
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        fetch_valid[core] = (busy && ($urandom_range(0, 99) < 30)) || aging_load ||
            (solo && core == solo_core && ($urandom_range(0, 99) < 60));
        fetch_req[core] = random_req(0, core);
        data_valid[core] = busy && ($urandom_range(0, 99) < 25);
        data_req[core] = random_req(1, core);
        data_line[core] = pb_line_t'({16{$urandom}});
        low_valid[core] = (busy && ($urandom_range(0, 99) < 30)) ||
            (aging_load && cycle == aging_start);
        low_req[core] = random_req(2, core);
        low_line[core] = pb_line_t'({16{$urandom}});
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if ($urandom_range(0, 99) < 10) begin
            occupied[core][lane] = $urandom_range(0, LANE_DEPTH - 2);
          end
          if (occupied[core][lane] + reserved[core][lane] > LANE_DEPTH) begin
            occupied[core][lane] = LANE_DEPTH - reserved[core][lane];
          end
          lane_room[core][lane] = pb_lane_room_t'(LANE_DEPTH - reserved[core][lane] -
                                                  occupied[core][lane]);
        end
      end
      index_valid = busy && ($urandom_range(0, 99) < 40);
      index_req = random_req(3, $urandom_range(0, NUM_CORES - 1));
      walk_valid = (busy && ($urandom_range(0, 99) < 5)) || aging_load;
      walk.op = pb_walk_op_e'($urandom_range(0, 3));
      if (aging_load) walk.op = ($urandom_range(0, 1) == 0) ? WALK_INIT : WALK_CLEAR_WAY;
      walk.set = pb_set_t'($urandom);
      walk.way = pb_way_t'($urandom);
      snoop_valid = busy && ($urandom_range(0, 99) < 5);
      snoop.id = pb_fab_id_t'($urandom);
      snoop.op = pb_fab_snoop_op_e'($urandom_range(0, 1));
      snoop.addr = pb_line_addr_t'({$urandom, $urandom});
      if (!mshr_pending && !in_flight[SRC_MSHR_Q] && busy && $urandom_range(0, 99) < 5) begin
        mshr_pending = 1'b1;
        mshr_req = '0;
        mshr_req.kind = ($urandom_range(0, 99) < 40) ? MREQ_FILL : MREQ_REPLAY;
        mshr_req.answer = ($urandom_range(0, 99) < 50);
        mshr_req.mshr = pb_mshr_t'($urandom);
        mshr_req.waiter.op = BOP_FETCH;
        mshr_req.waiter.core = pb_core_t'($urandom);
        mshr_req.waiter.id = REQ_ID_W'($urandom);
      end
      mshr_req_valid = mshr_pending;
      if (!coh_pending && !in_flight[SRC_COH_Q] && busy && $urandom_range(0, 99) < 5) begin
        coh_pending = 1'b1;
        coh_req = '0;
        coh_req.kind = ($urandom_range(0, 99) < 40) ? TK_EVICT : TK_REQUEST;
        coh_req.tracker = pb_tracker_t'($urandom_range(0, CORE_TRACKERS - 1));
        coh_req.data_slot = 1'b1;
        coh_req.op.op = BOP_READ_SHARED;
        coh_req.op.core = pb_core_t'($urandom);
      end
      coh_req_valid = coh_pending;
      promote_valid = 1'b0;
      for (int core = 0; core < NUM_CORES; core++) begin
        int queue;
        queue = 2 * NUM_CORES + core;
        if (model_queue[queue].size() > 1 && $urandom_range(0, 99) < 2) begin
          int entry;
          entry = $urandom_range(1, model_queue[queue].size() - 1);
          if (model_queue[queue][entry].op == RQ_PREFETCH) begin
            promote_valid = 1'b1;
            promote.core  = pb_core_t'(core);
            promote.addr  = model_queue[queue][entry].addr;
          end
        end
      end

      // Sample the pick and the issue register before the next edge
      @(negedge clk);
      pick = dut.pick;
      pick_op = dut.pick_op;
      for (int core = 0; core < NUM_CORES; core++) begin
        second_offer_next[core] = second_ready(core) &&
            !(fb_valid && fb.src.kind == SRC_FETCH && int'(fb.src.core) == core);
      end
      walk_offered = model_walk.size() > 0 && !in_flight[SRC_WALK_Q] && !waiting[SRC_WALK_Q];
      check_issue();
      if (pick && pick_op.src.kind == SRC_FETCH) second_offer_next[int'(pick_op.src.core)] = 1'b0;
      check_line();
      issue_moves = issue_valid && !stall;
      issue_seen = issue;
      mshr_seen = mshr_req_valid;
      mshr_take_seen = mshr_req_take;
      coh_seen = coh_req_valid;
      coh_take_seen = coh_req_take;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (offered_entry(core) >= 0 && fetch_blocked(core, offered_entry(core))) blocked_fetches++;
      end
      if (model_walk.size() > 0 && !in_flight[SRC_WALK_Q] && !waiting[SRC_WALK_Q] &&
          (model_walk[0].op == WALK_INIT || model_walk[0].op == WALK_CLEAR_WAY) &&
          class_of(
              SRC_WALK_Q
          ) == CLASS_FIRST && !slot_free && low_waits_slot()) begin
        walk_holds++;
      end
      held_next = fetch_held(slot_free);
      if (held_next) held_slots++;

      // The walker and snoop queues take a request whenever they have room
      if (walk_ready != (model_walk.size() < WALK_QUEUE_DEPTH)) begin
        fail($sformatf(
             "walker queue ready %0b with %0d of %0d entries",
             walk_ready,
             model_walk.size(),
             WALK_QUEUE_DEPTH
             ));
      end
      if (snoop_ready != (model_snoop.size() < EXT_SNOOP_QUEUE_DEPTH)) begin
        fail($sformatf(
             "snoop queue ready %0b with %0d of %0d entries",
             snoop_ready,
             model_snoop.size(),
             EXT_SNOOP_QUEUE_DEPTH
             ));
      end
      if (events.index_drop) seen_drops++;

      // Update the models for the coming edge
      @(posedge clk);
      index_size = model_queue[SRC_INDEX_Q].size();
      for (int core = 0; core < NUM_CORES; core++) begin
        data_left[core].delete();
        second_offer[core] = second_offer_next[core];
      end
      if (promote_valid) begin
        int queue;
        queue = 2 * NUM_CORES + int'(promote.core);
        foreach (model_queue[queue][entry]) begin
          if (model_queue[queue][entry].op == RQ_PREFETCH &&
              model_queue[queue][entry].addr == promote.addr) begin
            model_promoted[queue][entry] = 1'b1;
          end
        end
      end
      // The walker head ages only while it is offered
      if (walk_offered && walk_age < AGING_LIMIT) walk_age++;
      for (int queue = NUM_CORES; queue < 2 * NUM_CORES; queue++) begin
        if (model_queue[queue].size() > 0) begin
          if (head_age[queue] < DATA_AGE_LIMIT) head_age[queue]++;
        end else begin
          head_age[queue] = 0;
        end
      end
      for (int queue = 2 * NUM_CORES; queue < CORE_QUEUES; queue++) begin
        if (model_queue[queue].size() > 0) begin
          if (head_age[queue] < AGING_LIMIT) head_age[queue]++;
          head_wait[queue]++;
        end else begin
          head_age[queue]  = 0;
          head_wait[queue] = 0;
        end
      end
      second_retry_seen = fb_valid && fb.retry && fb.src.kind == SRC_FETCH &&
          !in_flight[int'(fb.src.core)];
      if (fb_valid && fb.src.kind == SRC_FETCH && !in_flight[int'(fb.src.core)]) begin
        int source;
        source = int'(fb.src.core);
        second_flight[source] = 1'b0;
        if (fb.retry) begin
          retries++;
          second_hold[source] = 1'b1;
        end else begin
          second_decided[source] = 1'b1;
          if (waiting[source]) second_early++;
        end
        reserved[stage_t2.core][stage_t2.lane] -= int'(stage_t2.resv_beats);
      end else if (fb_valid) begin
        int source;
        source = source_of(fb.src);
        in_flight[source] = 1'b0;
        if (fb.retry) begin
          retries++;
          if (source == SRC_MSHR_Q) begin
            mshr_pending = 1'b1;
          end else if (source == SRC_COH_Q) begin
            coh_pending = 1'b1;
          end else begin
            waiting[source]  = 1'b1;
            wait_age[source] = 0;
          end
        end else if (source <= SRC_INDEX_Q) begin
          if (source >= NUM_CORES && source < 2 * NUM_CORES) begin
            data_left[source-NUM_CORES].push_back(model_queue[source][0].addr);
          end
          void'(model_queue[source].pop_front());
          if (source < CORE_QUEUES) begin
            void'(model_promoted[source].pop_front());
            head_age[source]  = 0;
            head_wait[source] = 0;
          end
          if (source < NUM_CORES) begin
            if (second_decided[source]) begin
              void'(model_queue[source].pop_front());
              void'(model_promoted[source].pop_front());
            end
            in_flight[source] = second_flight[source];
            second_flight[source] = 1'b0;
            second_decided[source] = 1'b0;
            second_hold[source] = 1'b0;
          end
          if (source >= NUM_CORES && source < CORE_QUEUES) void'(model_line[source].pop_front());
        end else if (source == SRC_WALK_Q) begin
          void'(model_walk.pop_front());
          walk_age = 0;
        end else if (source == SRC_SNOOP_Q) begin
          void'(model_snoop.pop_front());
        end else if (source == SRC_MSHR_Q) begin
          mshr_served++;
        end else begin
          coh_served++;
        end
        reserved[stage_t2.core][stage_t2.lane] -= int'(stage_t2.resv_beats);
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (waiting[source] && !(fb_valid && fb.retry && source_of(
                fb.src
            ) == source && !second_retry_seen)) begin
          if (wake || wait_age[source] == WAIT_CYCLES - 1) begin
            waiting[source] = 1'b0;
          end
          wait_age[source]++;
        end
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (wake && !(second_retry_seen && int'(fb.src.core) == core)) begin
          second_hold[core] = 1'b0;
        end
      end
      if (resv_valid) reserved[resv.core][resv.lane] += int'(resv.beats);
      mshr_wait = (!mshr_seen || mshr_take_seen || mshr_wait >= SILENT_AGE_LIMIT) ?
          ((!mshr_seen || mshr_take_seen) ? 0 : mshr_wait) : mshr_wait + 1;
      coh_wait = (!coh_seen || coh_take_seen || coh_wait >= SILENT_AGE_LIMIT) ?
          ((!coh_seen || coh_take_seen) ? 0 : coh_wait) : coh_wait + 1;
      if (mshr_req_take) mshr_pending = 1'b0;
      if (coh_req_take) coh_pending = 1'b0;
      held_r = held_next;
      stage_t2 = stage_decide;
      stage_t2_valid = stage_decide_valid;
      stage_decide = stage_row;
      stage_decide_valid = stage_row_valid;
      stage_row = stage_t1;
      stage_row_valid = stage_t1_valid;
      stage_t1 = issue_seen;
      stage_t1_valid = issue_moves;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (fetch_valid[core] && fetch_ready[core]) begin
          model_queue[core].push_back(fetch_req[core]);
          model_promoted[core].push_back(1'b0);
        end
        if (data_valid[core] && data_ready[core]) begin
          model_queue[NUM_CORES+core].push_back(data_req[core]);
          model_promoted[NUM_CORES+core].push_back(1'b0);
          model_line[NUM_CORES+core].push_back(data_line[core]);
        end
        if (low_valid[core] && low_ready[core]) begin
          model_queue[2*NUM_CORES+core].push_back(low_req[core]);
          model_promoted[2*NUM_CORES+core].push_back(
              low_req[core].op == RQ_PREFETCH && low_req[core].demand);
          model_line[2*NUM_CORES+core].push_back(low_line[core]);
        end
      end
      if (index_valid) begin
        index_pushes++;
        if (index_size >= INDEX_QUEUE_DEPTH) begin
          index_drops++;
        end else begin
          model_queue[SRC_INDEX_Q].push_back(index_req);
        end
      end
      if (walk_valid && walk_ready) model_walk.push_back(walk);
      if (snoop_valid && snoop_ready) model_snoop.push_back(snoop);
    end

    // Everything pushed has been served
    for (int source = 0; source <= SRC_INDEX_Q; source++) begin
      if (model_queue[source].size() != 0) begin
        fail($sformatf("source %0d still holds %0d requests", source, model_queue[source].size()));
      end
    end
    if (model_walk.size() != 0 || model_snoop.size() != 0) fail("walker or snoop queue not empty");
    if (mshr_pending || coh_pending) fail("an internal request was never taken");
    if (seen_drops != index_drops) begin
      fail($sformatf("%0d index drops counted, %0d expected", seen_drops, index_drops));
    end

    $display("tb_pb_bank_arb: %0d issues checked, %0d retries, %0d index updates, %0d dropped",
             checks, retries, index_pushes, index_drops);
    $display("tb_pb_bank_arb: longest low-queue head wait %0d cycles, %0d MSHR and %0d completions",
             max_low_wait, mshr_served, coh_served);
    $display("tb_pb_bank_arb: %0d second fetch heads issued, %0d decided while the head waited",
             second_issues, second_early);
    $display(
        "tb_pb_bank_arb: %0d no-answer offers taken, %0d cycles of a fetch held by its data line, %0d with a held fetch",
        silent_taken, blocked_fetches, held_slots);
    $display("tb_pb_bank_arb: %0d cycles of an aged walker step held for a low head", walk_holds);
    if (second_issues == 0 || second_early == 0 || silent_taken == 0 || blocked_fetches == 0 ||
        walk_holds == 0) begin
      fail("a new arbitration case was never exercised");
    end
    if (errors == 0 && checks > 1000) begin
      $display("PASS tb_pb_bank_arb");
      $finish;
    end else begin
      $display("FAIL tb_pb_bank_arb: %0d errors, %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
