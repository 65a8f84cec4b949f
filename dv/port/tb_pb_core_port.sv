// Core port testbench

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_core_port;
  import pb_pkg::*;

  localparam int CORE = 2;
  localparam int MAX_REPORTS = 30;
  localparam int IDS = 32;
  localparam int SVB_SLOTS = 8;
  localparam int DRAIN_LIMIT = 3000;
  localparam int SNOOP_BUFFER = SNOOP_CREDITS;

  // SVB model states
  localparam int SV_FREE = 0;
  localparam int SV_VALID = 1;
  localparam int SV_PENDING = 2;
  localparam int SV_CLAIMED = 3;

  // Lanes as the crossbar offers them
  localparam int LF = int'(LANE_FETCH);
  localparam int LP = int'(LANE_PREFETCH);
  localparam int LD = int'(LANE_DATA);

  // Prefetch lane kinds, the two-beat ones first
  localparam pb_lane_kind_e PREFETCH_LANE_KINDS[6] = '{
      LB_PREFETCH_DATA,
      LB_PREFETCH_DROP,
      LB_LOG_DATA,
      LB_LOG_ACK,
      LB_PREFETCH_SKIP,
      LB_POINTER
  };

  typedef struct packed {
    pb_lane_beat_t beat;
    pb_bank_t      bank;
    int            ready_cycle;
  } lane_item_t;

  // One expected item at the instruction-side pins, in queue order
  typedef struct packed {
    logic          inval;
    pb_fetch_rsp_t rsp;
    pb_snoop_t     snoop;
  } iside_item_t;

  typedef struct packed {
    pb_bank_req_t req;
    pb_line_t     line;
  } data_expect_t;

  typedef struct packed {
    pb_bank_snoop_rsp_t rsp;
    pb_bank_t           bank;
  } answer_expect_t;

  typedef struct packed {
    pb_fetch_rsp_t beat;
    int            earliest;
  } svb_beat_t;

  // Victim of a claim and the cycles its promotion was made and taken
  typedef struct packed {
    pb_line_addr_t victim;
    int            claimed;
    int            taken;
  } promote_victim_t;

  // Clock, reset and phase controls
  logic                                clk;
  logic                                rst_n;
  logic                                rst_pin_n;
  logic                                accept;
  int                                  cycle;
  int                                  errors;
  longint unsigned                     rng_state;
  bit                                  reset_seen;
  bit                                  garbage_on;
  bit                                  traffic_on;
  int                                  fetch_pct;
  int                                  data_pct;
  int                                  retire_pct;
  int                                  svb_pct;
  int                                  inval_pct;
  int                                  dsnoop_pct;
  int                                  prefetch_pct;
  int                                  lane_pct              [NUM_LANES];
  int                                  fetch_ready_pct;
  int                                  data_ready_pct;
  int                                  promote_ready_pct;
  int                                  answer_pct;
  int                                  lane_delay_max;

  // DUT ports
  logic                                fetch_valid;
  pb_fetch_req_t                       fetch_req;
  logic                                fetch_credit;
  logic                                fetch_rsp_valid;
  pb_fetch_rsp_t                       fetch_rsp;
  logic                                data_valid;
  pb_data_req_t                        data_req;
  logic                                data_credit;
  logic                                data_rsp_valid;
  pb_data_rsp_t                        data_rsp;
  logic                                snoop_valid;
  pb_snoop_t                           snoop;
  logic                                snoop_credit;
  logic                                snoop_rsp_valid;
  pb_snoop_rsp_t                       snoop_rsp;
  logic                                retire_valid;
  pb_retire_t                          retire;
  logic                                svb_lookup_valid;
  logic               [FETCH_ID_W-1:0] svb_lookup_id;
  pb_line_addr_t                       svb_lookup_addr;
  logic                                svb_lookup_next_line;
  logic                                svb_hit;
  logic                                svb_claim;
  logic                                svb_deliver_ready;
  logic                                svb_deliver_valid;
  logic                                svb_beat_valid;
  pb_fetch_rsp_t                       svb_beat;
  logic                                svb_retry_valid;
  pb_fetch_req_t                       svb_retry;
  logic                                svb_retry_ready;
  logic                                svb_kill_valid;
  pb_line_addr_t                       svb_kill_addr;
  logic                                pf_valid;
  pb_lane_beat_t                       pf_beat;
  logic                                fetch_ptr_valid;
  pb_line_addr_t                       fetch_ptr_addr;
  pb_idx_ptr_t                         fetch_ptr;
  logic                                retire_out_valid;
  pb_retire_t                          retire_out;
  logic                                xbar_fetch_valid;
  pb_bank_req_t                        xbar_fetch_req;
  logic                                xbar_fetch_ready;
  logic                                xbar_data_valid;
  pb_bank_req_t                        xbar_data_req;
  pb_line_t                            xbar_data_line;
  logic                                xbar_data_ready;
  logic                                xbar_promote_valid;
  pb_promote_t                         xbar_promote;
  logic                                xbar_promote_ready;
  logic                                xbar_snoop_rsp_valid;
  pb_bank_snoop_rsp_t                  xbar_snoop_rsp;
  pb_bank_t                            xbar_snoop_rsp_bank;
  logic                                lane_valid            [NUM_LANES];
  pb_lane_beat_t                       lane_beat             [NUM_LANES];
  pb_bank_t                            lane_bank             [NUM_LANES];
  logic                                lane_ready            [NUM_LANES];
  pb_core_events_t                     events;

  // Core model
  int                                  fetch_held;
  int                                  data_held;
  bit                                  fetch_id_busy         [      IDS];
  bit                                  data_id_busy          [      IDS];
  pb_fetch_req_t                       fetch_sent_q          [        $];
  pb_fetch_req_t                       fetch_inject_q        [        $];
  pb_data_req_t                        data_inject_q         [        $];
  bit                                  wb_second;
  pb_data_req_t                        wb_second_req;
  pb_snoop_t                           snoop_buffer_q        [        $];
  pb_snoop_rsp_t                       answer_q              [        $];
  bit                                  hold_snoops;
  int                                  fetches_sent;
  int                                  fetch_events;
  pb_retire_t                          retire_expect_q       [        $];

  // Crossbar model
  pb_bank_req_t                        xbar_fetch_expect_q   [        $];
  int                                  xbar_fetch_since_q    [        $];
  promote_victim_t                     promote_victim_q      [        $];
  data_expect_t                        xbar_data_expect_q    [        $];
  pb_promote_t                         promote_expect_q      [        $];
  answer_expect_t                      answer_expect_q       [        $];
  iside_item_t                         iside_expect_q        [        $];
  lane_item_t                          lane_q                [NUM_LANES] [$];
  bit                                  lane_mid              [NUM_LANES];
  int                                  data_rsp_busy_beats;

  // SVB model
  int                                  svb_state             [SVB_SLOTS];
  pb_line_addr_t                       svb_addr              [SVB_SLOTS];
  pb_line_t                            svb_line              [SVB_SLOTS];
  pb_fetch_req_t                       svb_claim_req         [SVB_SLOTS];
  int                                  svb_due               [SVB_SLOTS];
  bit                                  svb_retry_after       [SVB_SLOTS];
  int                                  deliver_slot;
  pb_fetch_req_t                       retry_q               [        $];
  svb_beat_t                           svb_beat_q            [        $];

  // Timing probes
  int                                  probe_fetch_cycle;
  int                                  probe_xbar_cycle;
  int                                  probe_lookup_cycle;
  int                                  probe_pins_cycle;
  int                                  probe_lane_cycle;
  int                                  probe_data_cycle;
  int                                  probe_data_xbar_cycle;
  pb_line_addr_t                       probe_addr;
  int                                  accept_cycle;
  int                                  first_fetch_credit;
  int                                  first_data_credit;
  int                                  fetch_credits_seen;
  int                                  data_credits_seen;

  // Scenarios reached
  int                                  cov_svb_hit;
  int                                  cov_claim_deliver;
  int                                  cov_claim_retry;
  int                                  cov_kill;
  int                                  cov_inval_after_svb;
  int                                  cov_inval_before_svb;
  int                                  cov_lane_stall;
  int                                  cov_snoop_wait;
  int                                  cov_writeback;
  int                                  cov_answer_data;
  int                                  cov_reset_busy;
  int                                  cov_bypass;
  int                                  cov_fetch_victim;
  int                                  cov_claim_victim;
  int                                  cov_retry_victim;
  int                                  notices_expected;
  int                                  notices_seen;
  int                                  victim_pct;
  int                                  retry_pct;
  int                                  due_max;
  int                                  cov_promote_order;
  int                                  cov_guard_wait;
  pb_fetch_req_t                       lookup_req;

  pb_core_port #(
      .CORE_ID(CORE)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_rst_pin_n           (rst_pin_n),
      .i_accept              (accept),
      .i_fetch_valid         (fetch_valid),
      .i_fetch_req           (fetch_req),
      .o_fetch_credit        (fetch_credit),
      .o_fetch_rsp_valid     (fetch_rsp_valid),
      .o_fetch_rsp           (fetch_rsp),
      .i_data_valid          (data_valid),
      .i_data_req            (data_req),
      .o_data_credit         (data_credit),
      .o_data_rsp_valid      (data_rsp_valid),
      .o_data_rsp            (data_rsp),
      .o_snoop_valid         (snoop_valid),
      .o_snoop               (snoop),
      .i_snoop_credit        (snoop_credit),
      .i_snoop_rsp_valid     (snoop_rsp_valid),
      .i_snoop_rsp           (snoop_rsp),
      .i_retire_valid        (retire_valid),
      .i_retire              (retire),
      .o_svb_lookup_valid    (svb_lookup_valid),
      .o_svb_lookup_id       (svb_lookup_id),
      .o_svb_lookup_addr     (svb_lookup_addr),
      .o_svb_lookup_next_line(svb_lookup_next_line),
      .i_svb_hit             (svb_hit),
      .i_svb_claim           (svb_claim),
      .o_svb_deliver_ready   (svb_deliver_ready),
      .i_svb_deliver_valid   (svb_deliver_valid),
      .i_svb_beat_valid      (svb_beat_valid),
      .i_svb_beat            (svb_beat),
      .i_svb_retry_valid     (svb_retry_valid),
      .i_svb_retry           (svb_retry),
      .o_svb_retry_ready     (svb_retry_ready),
      .o_svb_kill_valid      (svb_kill_valid),
      .o_svb_kill_addr       (svb_kill_addr),
      .o_pf_valid            (pf_valid),
      .o_pf_beat             (pf_beat),
      .o_fetch_ptr_valid     (fetch_ptr_valid),
      .o_fetch_ptr_addr      (fetch_ptr_addr),
      .o_fetch_ptr           (fetch_ptr),
      .o_retire_valid        (retire_out_valid),
      .o_retire              (retire_out),
      .o_xbar_fetch_valid    (xbar_fetch_valid),
      .o_xbar_fetch_req      (xbar_fetch_req),
      .i_xbar_fetch_ready    (xbar_fetch_ready),
      .o_xbar_data_valid     (xbar_data_valid),
      .o_xbar_data_req       (xbar_data_req),
      .o_xbar_data_line      (xbar_data_line),
      .i_xbar_data_ready     (xbar_data_ready),
      .o_xbar_promote_valid  (xbar_promote_valid),
      .o_xbar_promote        (xbar_promote),
      .i_xbar_promote_ready  (xbar_promote_ready),
      .o_xbar_snoop_rsp_valid(xbar_snoop_rsp_valid),
      .o_xbar_snoop_rsp      (xbar_snoop_rsp),
      .o_xbar_snoop_rsp_bank (xbar_snoop_rsp_bank),
      .i_xbar_lane_valid     (lane_valid),
      .i_xbar_lane_beat      (lane_beat),
      .i_xbar_lane_bank      (lane_bank),
      .o_xbar_lane_ready     (lane_ready),
      .o_events              (events)
  );

  //--------------------------------------------------------------------------
  // Helpers
  //--------------------------------------------------------------------------

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Draw from a generator of our own, so both simulators see the same stimulus
  function automatic int unsigned draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int pick(int count);
    return int'(draw() % count);
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  function automatic pb_line_addr_t random_addr();
    return pb_line_addr_t'({draw(), draw()});
  endfunction

  function automatic pb_beat_data_t random_beat();
    pb_beat_data_t value;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      value[word*32+:32] = draw();
    end
    return value;
  endfunction

  function automatic pb_line_t random_line();
    pb_line_t line;
    line.data[BEAT_W-1:0] = random_beat();
    line.data[LINE_W-1:BEAT_W] = random_beat();
    line.poison = chance(10) ? GRANULES_PER_LINE'(draw()) : '0;
    return line;
  endfunction

  // The snoop tag as this testbench expects it: bank above tracker
  function automatic pb_snoop_tag_t make_tag(pb_bank_t bank, pb_tracker_t tracker);
    return {bank, tracker};
  endfunction

  function automatic pb_bank_t tag_bank(pb_snoop_tag_t tag);
    return tag[SNOOP_TAG_W-1-:BANK_W];
  endfunction

  function automatic pb_tracker_t tag_tracker(pb_snoop_tag_t tag);
    return tag[TRACKER_W-1:0];
  endfunction

  function automatic pb_req_op_e data_op(pb_data_op_e op);
    case (op)
      DOP_READ_SHARED: return RQ_READ_SHARED;
      DOP_READ_UNIQUE: return RQ_READ_UNIQUE;
      DOP_UPGRADE: return RQ_UPGRADE;
      DOP_WRITEBACK: return RQ_WRITEBACK;
      DOP_CBO_CLEAN: return RQ_CBO_CLEAN;
      DOP_CBO_FLUSH: return RQ_CBO_FLUSH;
      default: return RQ_CBO_INVAL;
    endcase
  endfunction

  function automatic pb_bank_req_t expect_fetch(pb_fetch_req_t req);
    pb_bank_req_t bank_req;
    bank_req              = '0;
    bank_req.core         = pb_core_t'(CORE);
    bank_req.op           = RQ_FETCH;
    bank_req.id           = REQ_ID_W'(req.id);
    bank_req.addr         = req.addr;
    bank_req.demand       = !req.next_line;
    bank_req.victim_valid = req.victim_valid;
    bank_req.victim       = req.victim;
    return bank_req;
  endfunction

  // Notice-only transfer of the victim of a fetch served by the SVB
  function automatic pb_bank_req_t expect_notice(pb_fetch_req_t req);
    pb_bank_req_t bank_req;
    bank_req      = '0;
    bank_req.core = pb_core_t'(CORE);
    bank_req.op   = RQ_NOTICE;
    bank_req.id   = REQ_ID_W'(req.id);
    bank_req.addr = req.victim;
    return bank_req;
  endfunction

  // A victim line in the bank of the fetched line, as the L1-I set index gives
  function automatic pb_line_addr_t same_bank_victim(pb_line_addr_t addr);
    pb_line_addr_t victim;
    victim = random_addr();
    if (NUM_BANKS > 1) begin
      victim[$clog2(NUM_BANKS)-1:0] = addr[$clog2(NUM_BANKS)-1:0];
    end
    return victim;
  endfunction

  function automatic pb_fetch_req_t plain_fetch(int id, pb_line_addr_t addr);
    pb_fetch_req_t req;
    req      = '0;
    req.id   = FETCH_ID_W'(id);
    req.addr = addr;
    return req;
  endfunction

  function automatic pb_fetch_req_t victim_fetch(int id, pb_line_addr_t addr);
    pb_fetch_req_t req;
    req              = plain_fetch(id, addr);
    req.victim_valid = 1'b1;
    req.victim       = same_bank_victim(addr);
    return req;
  endfunction

  function automatic int free_id(bit busy[IDS]);
    int start;
    start = pick(IDS);
    for (int step = 0; step < IDS; step++) begin
      if (!busy[(start+step)%IDS]) begin
        return (start + step) % IDS;
      end
    end
    return -1;
  endfunction

  function automatic int free_svb_slot();
    for (int slot = 0; slot < SVB_SLOTS; slot++) begin
      if (svb_state[slot] == SV_FREE) begin
        return slot;
      end
    end
    return -1;
  endfunction

  function automatic pb_lane_beat_t lane_header(pb_lane_kind_e kind, int id, pb_line_addr_t addr);
    pb_lane_beat_t beat;
    beat      = '0;
    beat.kind = kind;
    beat.id   = REQ_ID_W'(id);
    beat.addr = addr;
    beat.last = 1'b1;
    return beat;
  endfunction

  // Queue a message of one or two beats on a lane
  function automatic void push_lane(int lane, pb_lane_beat_t header, pb_bank_t bank, int beats,
                                    int delay);
    lane_item_t item;
    for (int beat = 0; beat < beats; beat++) begin
      item.beat        = header;
      item.beat.beat   = (beat == 1);
      item.beat.last   = (beat == beats - 1);
      item.beat.data   = random_beat();
      item.beat.poison = chance(10) ? GRANULES_PER_BEAT'(draw()) : '0;
      item.bank        = bank;
      item.ready_cycle = cycle + delay;
      lane_q[lane].push_back(item);
    end
  endfunction

  function automatic void push_inval(pb_line_addr_t addr, int delay);
    pb_lane_beat_t header;
    header = lane_header(LB_INVALIDATE_I, 0, addr);
    header.tracker = pb_tracker_t'(pick(TRACKERS_PER_BANK));
    push_lane(LF, header, pb_addr_bank(addr), 1, delay);
  endfunction

  function automatic void push_dsnoop(int delay);
    pb_lane_beat_t header;
    pb_line_addr_t addr;
    addr = random_addr();
    header = lane_header(chance(50) ? LB_SNOOP_SHARED : LB_SNOOP_INV_D, 0, addr);
    header.tracker = pb_tracker_t'(pick(TRACKERS_PER_BANK));
    push_lane(LD, header, pb_addr_bank(addr), 1, delay);
  endfunction

  function automatic void push_prefetch_lane(int delay);
    pb_lane_beat_t header;
    int kind;
    kind = pick(6);
    header = lane_header(PREFETCH_LANE_KINDS[kind], pick(512), random_addr());
    header.log_bad = chance(10);
    if (PREFETCH_LANE_KINDS[kind] == LB_POINTER) begin
      header.idx_ptr = pb_idx_ptr_t'({1'b1, 17'(draw())});
    end
    push_lane(LP, header, pb_bank_t'(pick(NUM_BANKS)), (kind == 0 || kind == 2) ? 2 : 1, delay);
  endfunction

  // Queue the SVB beats of a line that the port has placed in its queue
  function automatic void svb_line_out(pb_fetch_req_t req, pb_line_t line);
    svb_beat_t   item;
    iside_item_t expected;
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      item.beat.id       = req.id;
      item.beat.beat     = (beat == 1);
      item.beat.data     = line.data[beat*BEAT_W+:BEAT_W];
      item.beat.poison   = line.poison[beat*GRANULES_PER_BEAT+:GRANULES_PER_BEAT];
      item.beat.streamed = 1'b1;
      item.earliest      = cycle + 2 + beat;
      svb_beat_q.push_back(item);
      expected     = '0;
      expected.rsp = item.beat;
      iside_expect_q.push_back(expected);
    end
  endfunction

  function automatic void clear_models();
    fetch_held = 0;
    data_held  = 0;
    for (int id = 0; id < IDS; id++) begin
      fetch_id_busy[id] = 0;
      data_id_busy[id]  = 0;
    end
    fetch_sent_q.delete();
    fetch_inject_q.delete();
    data_inject_q.delete();
    wb_second = 0;
    snoop_buffer_q.delete();
    answer_q.delete();
    retire_expect_q.delete();
    xbar_fetch_expect_q.delete();
    xbar_fetch_since_q.delete();
    promote_victim_q.delete();
    xbar_data_expect_q.delete();
    promote_expect_q.delete();
    answer_expect_q.delete();
    iside_expect_q.delete();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_q[lane].delete();
      lane_mid[lane] = 0;
    end
    for (int slot = 0; slot < SVB_SLOTS; slot++) begin
      svb_state[slot] = SV_FREE;
    end
    deliver_slot = -1;
    retry_q.delete();
    svb_beat_q.delete();
    fetches_sent = 0;
    fetch_events = 0;
    data_rsp_busy_beats = 0;
  endfunction

  //--------------------------------------------------------------------------
  // SVB answers, from the model state and this cycle's kill
  //--------------------------------------------------------------------------

  // SVB model as the port sees it, copied between clock edges
  int                                  svb_state_seen        [SVB_SLOTS];
  pb_line_addr_t                       svb_addr_seen         [SVB_SLOTS];
  int                                  deliver_slot_seen;

  always_comb begin
    svb_hit   = 1'b0;
    svb_claim = 1'b0;
    if (svb_lookup_valid && !(svb_kill_valid && svb_kill_addr == svb_lookup_addr)) begin
      for (int slot = 0; slot < SVB_SLOTS; slot++) begin
        if (svb_addr_seen[slot] == svb_lookup_addr) begin
          if (svb_state_seen[slot] == SV_VALID) begin
            svb_hit = 1'b1;
          end
          if (svb_state_seen[slot] == SV_PENDING) begin
            svb_claim = 1'b1;
          end
        end
      end
    end
    svb_deliver_valid = (deliver_slot_seen >= 0) &&
        !(svb_kill_valid && svb_kill_addr == svb_addr_seen[deliver_slot_seen]);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  //--------------------------------------------------------------------------
  // Monitor: check and follow every transfer at the clock edge
  //--------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle++;
    if (accept && accept_cycle < 0) begin
      accept_cycle = cycle;
    end
    if (!rst_n) begin
      if (!reset_seen) begin
        reset_seen = 1;
        clear_models();
      end else begin
        check_quiet("in reset");
      end
    end else begin
      reset_seen = 0;
      if (!accept) begin
        check_quiet("during the walk");
      end else begin
        follow_credits();
        follow_requests();
        follow_lanes();
        follow_svb();
        follow_pins();
        follow_answers();
        follow_retire();
      end
    end
  end

  task automatic check_quiet(string when);
    if (fetch_credit || data_credit || fetch_rsp_valid || data_rsp_valid || snoop_valid ||
        svb_lookup_valid || svb_kill_valid || xbar_fetch_valid || xbar_data_valid ||
        xbar_promote_valid || xbar_snoop_rsp_valid || retire_out_valid || fetch_ptr_valid ||
        events != '0) begin
      fail($sformatf("an output is active %s", when));
    end
  endtask

  task automatic follow_credits();
    if (fetch_credit) begin
      fetch_held++;
      fetch_credits_seen++;
      if (first_fetch_credit < 0) begin
        first_fetch_credit = cycle;
      end
      if (fetch_held > FETCH_CREDITS) begin
        fail($sformatf("core holds %0d fetch credits", fetch_held));
      end
    end
    if (data_credit) begin
      data_held++;
      data_credits_seen++;
      if (first_data_credit < 0) begin
        first_data_credit = cycle;
      end
      if (data_held > DATA_CREDITS) begin
        fail($sformatf("core holds %0d data credits", data_held));
      end
    end
  endtask

  task automatic follow_requests();
    pb_fetch_req_t sent;
    data_expect_t  expected;
    pb_bank_req_t  bank_req;
    pb_lane_beat_t header;

    // Fetches taken at the pins reach the lookup in order
    if (fetch_valid) begin
      fetches_sent++;
      if (probe_fetch_cycle == -2) begin
        probe_fetch_cycle = cycle;
      end
    end
    if (events.fetch) begin
      fetch_events++;
    end
    if (svb_lookup_valid) begin
      if (fetch_sent_q.size() == 0) begin
        fail("lookup of a fetch that was never sent");
      end else begin
        sent = fetch_sent_q.pop_front();
        if (svb_lookup_id != sent.id || svb_lookup_addr != sent.addr ||
            svb_lookup_next_line != sent.next_line) begin
          fail($sformatf(
               "lookup of fetch %0d %h, expected %0d %h",
               svb_lookup_id,
               svb_lookup_addr,
               sent.id,
               sent.addr
               ));
        end
        if (svb_lookup_addr == probe_addr && probe_lookup_cycle == -2) begin
          probe_lookup_cycle = cycle;
        end
        lookup_req = sent;
        if (!svb_hit && !svb_claim) begin
          xbar_fetch_expect_q.push_back(expect_fetch(sent));
          xbar_fetch_since_q.push_back(cycle);
          if (sent.victim_valid) begin
            cov_fetch_victim++;
          end
        end
        if (svb_hit && sent.victim_valid) begin
          xbar_fetch_expect_q.push_back(expect_notice(sent));
          xbar_fetch_since_q.push_back(cycle);
          notices_expected++;
        end
        if (svb_claim && sent.victim_valid) begin
          cov_claim_victim++;
          promote_victim_q.push_back('{victim: sent.victim, claimed: cycle, taken: -1});
        end
      end
    end
    if (svb_retry_valid && svb_retry_ready) begin
      xbar_fetch_expect_q.push_back(expect_fetch(svb_retry));
      xbar_fetch_since_q.push_back(cycle);
      if (svb_retry.victim_valid) begin
        cov_retry_victim++;
      end
      void'(retry_q.pop_front());
    end

    // Fetches at the crossbar, answered later on the fetch lane
    if (xbar_fetch_valid && xbar_fetch_ready) begin
      if (probe_xbar_cycle == -2) begin
        probe_xbar_cycle = cycle;
      end
      if (xbar_fetch_expect_q.size() == 0) begin
        fail($sformatf("crossbar fetch %0d that no miss explains", xbar_fetch_req.id));
      end else begin
        bank_req = xbar_fetch_expect_q.pop_front();
        check_promote_order(bank_req, xbar_fetch_since_q.pop_front());
        if (xbar_fetch_req != bank_req) begin
          fail($sformatf(
               "crossbar op %0d id %0d addr %h victim %0b %h, expected op %0d id %0d addr %h victim %0b %h",
               xbar_fetch_req.op,
               xbar_fetch_req.id,
               xbar_fetch_req.addr,
               xbar_fetch_req.victim_valid,
               xbar_fetch_req.victim,
               bank_req.op,
               bank_req.id,
               bank_req.addr,
               bank_req.victim_valid,
               bank_req.victim
               ));
        end

        // A notice has no answer
        if (bank_req.op == RQ_NOTICE) begin
          notices_seen++;
        end else begin
          header = lane_header(LB_FETCH_DATA, int'(bank_req.id), bank_req.addr);
          header.idx_ptr = chance(40) ? pb_idx_ptr_t'({1'b1, 17'(draw())}) : '0;
          push_lane(LF, header, pb_addr_bank(bank_req.addr), 2, 1 + pick(lane_delay_max + 1));
        end
      end
    end

    // Data requests at the crossbar, in pin order and with their lines
    if (xbar_data_valid && xbar_data_ready) begin
      if (probe_data_xbar_cycle == -2) begin
        probe_data_xbar_cycle = cycle;
      end
      if (xbar_data_expect_q.size() == 0) begin
        fail("crossbar data request that the core never sent");
      end else begin
        expected = xbar_data_expect_q.pop_front();
        if (xbar_data_req != expected.req) begin
          fail($sformatf(
               "crossbar data op %0d id %0d addr %h, expected op %0d id %0d addr %h",
               xbar_data_req.op,
               xbar_data_req.id,
               xbar_data_req.addr,
               expected.req.op,
               expected.req.id,
               expected.req.addr
               ));
        end
        if (expected.req.op == RQ_WRITEBACK && xbar_data_line != expected.line) begin
          fail($sformatf("WriteBack %0d line differs from its two beats", expected.req.id));
        end
        answer_data(expected.req);
      end
    end

    // Promotions in claim order
    if (xbar_promote_valid && xbar_promote_ready && xbar_promote.victim_valid) begin
      for (int index = 0; index < promote_victim_q.size(); index++) begin
        if (promote_victim_q[index].taken < 0) begin
          promote_victim_q[index].taken = cycle;
          break;
        end
      end
    end
    while (promote_victim_q.size() > 0 && promote_victim_q[0].taken >= 0 &&
           promote_victim_q[0].taken < cycle - 100) begin
      void'(promote_victim_q.pop_front());
    end
    if (xbar_promote_valid && xbar_promote_ready) begin
      if (promote_expect_q.size() == 0) begin
        fail("promotion without a claim");
      end else if (xbar_promote != promote_expect_q.pop_front()) begin
        fail($sformatf("promotion of %h out of order", xbar_promote.addr));
      end
    end
  endtask

  // A fetch of a line reaches the bank after every earlier promotion that names
  // the line as its victim, which the bank takes a cycle after the crossbar
  task automatic check_promote_order(pb_bank_req_t req, int since);
    if (req.op != RQ_FETCH) begin
      return;
    end
    foreach (promote_victim_q[index]) begin
      if (promote_victim_q[index].victim == req.addr && promote_victim_q[index].claimed < since &&
          (promote_victim_q[index].taken < 0 || promote_victim_q[index].taken > cycle - 2)) begin
        fail($sformatf(
             "fetch %0d of %h at the crossbar before the promotion naming it as victim",
             req.id,
             req.addr
             ));
      end
      if (promote_victim_q[index].victim == req.addr && promote_victim_q[index].claimed < since) begin
        cov_promote_order++;
      end
    end
  endtask

  // Answer a data request on the data lane
  task automatic answer_data(pb_bank_req_t req);
    pb_lane_beat_t header;
    bit            with_data;
    with_data = (req.op inside {RQ_READ_SHARED, RQ_READ_UNIQUE}) ||
        (req.op == RQ_UPGRADE && chance(30));
    header = lane_header(with_data ? LB_DATA : LB_ACK, int'(req.id), req.addr);
    if (req.op == RQ_READ_SHARED) begin
      header.grant = chance(50) ? GRANT_SHARED : GRANT_UNIQUE;
    end else if (req.op inside {RQ_READ_UNIQUE, RQ_UPGRADE}) begin
      header.grant = GRANT_UNIQUE;
    end else begin
      header.grant = GRANT_NONE;
    end
    push_lane(LD, header, pb_addr_bank(req.addr), with_data ? 2 : 1, 1 + pick(lane_delay_max + 1));
  endtask

  task automatic follow_svb();
    int            slot;
    pb_fetch_req_t looked;

    // The SVB keeps the whole fetch, victim included, for a retry
    looked = lookup_req;

    // Kills take effect first
    if (svb_kill_valid) begin
      for (slot = 0; slot < SVB_SLOTS; slot++) begin
        if (svb_state[slot] != SV_FREE && svb_addr[slot] == svb_kill_addr) begin
          cov_kill++;
          if (svb_state[slot] == SV_CLAIMED) begin
            retry_q.push_back(svb_claim_req[slot]);
            if (deliver_slot == slot) begin
              deliver_slot = -1;
            end
          end
          svb_state[slot] = SV_FREE;
        end
      end
    end

    // A hit takes the line, a claim waits for it
    if (svb_lookup_valid && (svb_hit || svb_claim)) begin
      for (slot = 0; slot < SVB_SLOTS; slot++) begin
        if (svb_state[slot] != SV_FREE && svb_addr[slot] == svb_lookup_addr) begin
          if (svb_hit) begin
            cov_svb_hit++;
            svb_line_out(looked, svb_line[slot]);
            svb_state[slot] = SV_FREE;
          end else begin
            svb_state[slot] = SV_CLAIMED;
            svb_claim_req[slot] = looked;
            svb_due[slot] = cycle + 2 + pick(due_max);
            svb_retry_after[slot] = chance(retry_pct);
            promote_expect_q.push_back(pb_promote_t
'{core: pb_core_t'(CORE), addr: svb_lookup_addr, victim_valid: looked.victim_valid,
                                 victim: looked.victim});
          end
        end
      end
    end

    // A claimed line starts when the port has room
    if (svb_deliver_valid && svb_deliver_ready) begin
      cov_claim_deliver++;
      svb_line_out(svb_claim_req[deliver_slot], svb_line[deliver_slot]);
      svb_state[deliver_slot] = SV_FREE;
      deliver_slot = -1;
    end

    if (svb_beat_valid) begin
      void'(svb_beat_q.pop_front());
    end
  endtask

  task automatic follow_lanes();
    lane_item_t  item;
    iside_item_t expected;
    bit          taken;
    bit          kill_expected;

    kill_expected = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      taken = lane_valid[lane] && lane_ready[lane];
      if (lane_valid[lane] && !lane_ready[lane]) begin
        if (lane == LF) begin
          cov_lane_stall++;
        end
        if (lane == LP) begin
          fail("prefetch lane held");
        end
        if (lane == LD && !(lane_beat[LD].kind inside {LB_SNOOP_SHARED, LB_SNOOP_INV_D})) begin
          fail("data response held");
        end
      end
      if (taken) begin
        item = lane_q[lane].pop_front();
        lane_mid[lane] = !item.beat.last;
        case (lane)
          LF: begin
            expected = '0;
            if (item.beat.kind == LB_INVALIDATE_I) begin
              expected.inval = 1'b1;
              expected.snoop.kind = SNP_INVALIDATE_I;
              expected.snoop.tag = make_tag(item.bank, item.beat.tracker);
              expected.snoop.addr = item.beat.addr;
              kill_expected = 1;
              if (!svb_kill_valid || svb_kill_addr != item.beat.addr) begin
                fail($sformatf("InvalidateI of %h entered without its kill", item.beat.addr));
              end
            end else begin
              expected.rsp.id = item.beat.id[FETCH_ID_W-1:0];
              expected.rsp.beat = item.beat.beat;
              expected.rsp.data = item.beat.data;
              expected.rsp.poison = item.beat.poison;
              if (iside_expect_q.size() == 0 && !item.beat.beat) begin
                cov_bypass++;
              end
              if (item.beat.addr == probe_addr && !item.beat.beat && probe_pins_cycle == -3) begin
                probe_pins_cycle = -2;
                probe_lane_cycle = cycle;
              end
              if (!item.beat.beat && item.beat.idx_ptr.valid != fetch_ptr_valid) begin
                fail("index pointer of a demand fetch not passed on");
              end
              if (fetch_ptr_valid && (fetch_ptr != item.beat.idx_ptr ||
                                      fetch_ptr_addr != item.beat.addr)) begin
                fail("index pointer passed on with the wrong line");
              end
            end

            // A line takes its place in the queue with its first beat
            if (!(item.beat.kind == LB_FETCH_DATA && item.beat.beat)) begin
              iside_expect_q.push_back(expected);
            end
            if (item.beat.kind == LB_FETCH_DATA && !item.beat.last) begin
              expected.rsp.beat   = 1'b1;
              expected.rsp.data   = lane_q[LF][0].beat.data;
              expected.rsp.poison = lane_q[LF][0].beat.poison;
              iside_expect_q.push_back(expected);
            end
          end
          LP: begin
            if (!pf_valid || pf_beat != item.beat) begin
              fail("prefetch lane beat not passed on");
            end
          end
          default: begin
            if (item.beat.kind inside {LB_SNOOP_SHARED, LB_SNOOP_INV_D}) begin
              if (!snoop_valid || snoop.kind != ((item.beat.kind == LB_SNOOP_SHARED) ?
                  SNP_SHARED : SNP_INVALIDATE_D) || snoop.addr != item.beat.addr ||
                  snoop.tag != make_tag(
                      item.bank, item.beat.tracker
                  )) begin
                fail($sformatf("L1-D snoop of %h not on the snoop pins", item.beat.addr));
              end
            end else begin
              if (!data_rsp_valid || data_rsp.id != item.beat.id[DATA_ID_W-1:0] ||
                  data_rsp.kind != ((item.beat.kind == LB_ACK) ? DRSP_ACK : DRSP_DATA) ||
                  data_rsp.grant != item.beat.grant || data_rsp.beat != item.beat.beat ||
                  (item.beat.kind == LB_DATA && (data_rsp.data != item.beat.data ||
                   data_rsp.poison != item.beat.poison))) begin
                fail($sformatf("data response %0d not on the pins as sent", item.beat.id));
              end
              if (item.beat.last) begin
                if (!data_id_busy[item.beat.id[DATA_ID_W-1:0]]) begin
                  fail($sformatf("data response for idle id %0d", item.beat.id));
                end
                data_id_busy[item.beat.id[DATA_ID_W-1:0]] = 0;
              end
            end
          end
        endcase
      end else if (lane_mid[lane] && lane_valid[lane]) begin
        fail($sformatf("lane %0d beat 1 not taken after beat 0", lane));
      end
    end

    if (fetch_ptr_valid && !(lane_valid[LF] && lane_ready[LF])) begin
      fail("index pointer passed on without a fetch beat");
    end
    if (svb_kill_valid && !kill_expected) begin
      fail($sformatf("kill of %h without an InvalidateI", svb_kill_addr));
    end
    if (data_rsp_valid && !(lane_valid[LD] && lane_ready[LD])) begin
      fail("data response on the pins that the lane did not carry");
    end
    if (pf_valid != lane_valid[LP]) begin
      fail("prefetch lane valid not passed on");
    end
  endtask

  task automatic follow_pins();
    iside_item_t expected;

    if (fetch_rsp_valid && snoop_valid && snoop.kind == SNP_INVALIDATE_I) begin
      fail("fetch beat and InvalidateI in one cycle");
    end

    // Fetch beats and InvalidateIs leave in queue order
    if (fetch_rsp_valid) begin
      if (probe_pins_cycle == -2) begin
        probe_pins_cycle = cycle;
      end
      if (iside_expect_q.size() == 0) begin
        fail($sformatf("fetch beat %0d that nothing explains", fetch_rsp.id));
      end else begin
        expected = iside_expect_q.pop_front();
        if (expected.inval) begin
          fail($sformatf(
               "fetch beat %0d overtook an InvalidateI of %h", fetch_rsp.id, expected.snoop.addr));
        end else if (fetch_rsp != expected.rsp) begin
          fail($sformatf(
               "fetch beat id %0d beat %0d streamed %0b, expected id %0d beat %0d",
               fetch_rsp.id,
               fetch_rsp.beat,
               fetch_rsp.streamed,
               expected.rsp.id,
               expected.rsp.beat
               ));
        end
      end
      if (fetch_rsp.beat) begin
        if (!fetch_id_busy[fetch_rsp.id]) begin
          fail($sformatf("fetch response for idle id %0d", fetch_rsp.id));
        end
        fetch_id_busy[fetch_rsp.id] = 0;
      end
    end

    if (snoop_valid) begin
      if (snoop_buffer_q.size() >= SNOOP_BUFFER) begin
        fail("snoop sent without a snoop credit");
      end
      snoop_buffer_q.push_back(snoop);
      if (snoop.kind == SNP_INVALIDATE_I) begin
        if (iside_expect_q.size() == 0) begin
          fail($sformatf("InvalidateI of %h that nothing explains", snoop.addr));
        end else begin
          expected = iside_expect_q.pop_front();
          if (!expected.inval) begin
            fail($sformatf("InvalidateI of %h overtook fetch beat %0d", snoop.addr, expected.rsp.id
                 ));
          end else if (snoop != expected.snoop) begin
            fail($sformatf("InvalidateI of %h, expected %h", snoop.addr, expected.snoop.addr));
          end
        end
      end else if (!(lane_valid[LD] && lane_ready[LD])) begin
        fail("L1-D snoop that the data lane did not carry");
      end
    end

    // Count snoops that found the pins busy or the credits spent
    if ((lane_valid[LD] && !lane_ready[LD]) || (iside_expect_q.size() > 0 &&
                                                iside_expect_q[0].inval && !snoop_valid)) begin
      cov_snoop_wait++;
    end
  endtask

  task automatic follow_answers();
    answer_expect_t expected;
    if (xbar_snoop_rsp_valid) begin
      if (answer_expect_q.size() == 0) begin
        fail("snoop answer that the core never sent");
      end else begin
        expected = answer_expect_q.pop_front();
        if (xbar_snoop_rsp_bank != expected.bank || xbar_snoop_rsp.core != expected.rsp.core ||
            xbar_snoop_rsp.tracker != expected.rsp.tracker ||
            xbar_snoop_rsp.kind != expected.rsp.kind ||
            xbar_snoop_rsp.has_data != expected.rsp.has_data ||
            (expected.rsp.has_data && xbar_snoop_rsp.line != expected.rsp.line)) begin
          fail($sformatf(
               "snoop answer bank %0d tracker %0d data %0b, expected %0d %0d %0b",
               xbar_snoop_rsp_bank,
               xbar_snoop_rsp.tracker,
               xbar_snoop_rsp.has_data,
               expected.bank,
               expected.rsp.tracker,
               expected.rsp.has_data
               ));
        end
      end
    end
  endtask

  task automatic follow_retire();
    pb_retire_t expected;
    if (events.log_entry) begin
      fail("the port counted a log entry, which only the log writer counts");
    end
    if (retire_out_valid) begin
      if (retire_expect_q.size() == 0) begin
        fail("retire report that the core never sent");
      end else begin
        expected = retire_expect_q.pop_front();
        if (retire_out != expected) begin
          fail($sformatf("retire report %h, expected %h", retire_out.addr, expected.addr));
        end
      end
    end
    if (retire_valid) begin
      retire_expect_q.push_back(retire);
    end
  endtask

  //--------------------------------------------------------------------------
  // Drivers: the core, the SVB and the crossbar, set between clock edges
  //--------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n || !accept) begin
      drive_idle();
    end else if (!rst_pin_n) begin
      drive_core_reset();
      drive_svb();
      drive_xbar();
    end else begin
      drive_core();
      drive_svb();
      drive_xbar();
    end
    svb_state_seen = svb_state;
    svb_addr_seen = svb_addr;
    deliver_slot_seen = deliver_slot;
  end

  task automatic drive_idle();
    // Pins carry noise while the port must ignore them
    fetch_valid = garbage_on && chance(50);
    fetch_req = pb_fetch_req_t'({draw(), draw()});
    data_valid = garbage_on && chance(50);
    data_req.op = pb_data_op_e'(pick(7));
    data_req.id = DATA_ID_W'(draw());
    data_req.addr = random_addr();
    data_req.beat = chance(50);
    snoop_credit = garbage_on && chance(50);
    snoop_rsp_valid = garbage_on && chance(50);
    snoop_rsp.has_data = chance(50);
    snoop_rsp.beat = chance(50);
    retire_valid = garbage_on && chance(50);
    retire = pb_retire_t'({draw(), draw()});
    svb_beat_valid = 0;
    svb_retry_valid = 0;
    xbar_fetch_ready = chance(50);
    xbar_data_ready = chance(50);
    xbar_promote_ready = chance(50);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_valid[lane] = 0;
    end
  endtask

  // A core reset with the pin sends nothing from the pin's first low cycle on
  task automatic drive_core_reset();
    fetch_valid = 0;
    data_valid = 0;
    snoop_credit = 0;
    snoop_rsp_valid = 0;
    retire_valid = 0;
  endtask

  task automatic drive_core();
    pb_fetch_req_t  req;
    pb_data_req_t   dreq;
    data_expect_t   expected;
    answer_expect_t answer;
    pb_snoop_t      taken;
    pb_line_t       line;
    int             id;
    int             slot;
    int             beats;
    bit             send;

    // Fetch request
    fetch_valid = 0;
    send = 0;
    if (fetch_held > 0) begin
      if (fetch_inject_q.size() > 0) begin
        if (!fetch_id_busy[fetch_inject_q[0].id]) begin
          req  = fetch_inject_q.pop_front();
          send = 1;
        end
      end else if (traffic_on && chance(fetch_pct)) begin
        id = free_id(fetch_id_busy);
        if (id >= 0) begin
          req.id = FETCH_ID_W'(id);
          req.addr = random_addr();
          req.next_line = chance(20);
          req.victim_valid = chance(victim_pct);
          req.victim = same_bank_victim(req.addr);
          slot = free_svb_slot();
          if (slot >= 0 && chance(svb_pct)) begin
            svb_state[slot] = chance(70) ? SV_VALID : SV_PENDING;
            svb_addr[slot]  = req.addr;
            svb_line[slot]  = random_line();
          end
          send = 1;
        end
      end
    end
    if (send) begin
      fetch_valid = 1;
      fetch_req   = req;
      fetch_held--;
      fetch_id_busy[req.id] = 1;
      fetch_sent_q.push_back(req);
    end

    // Data request, a WriteBack in two consecutive transfers
    data_valid = 0;
    if (wb_second) begin
      data_valid = 1;
      data_req   = wb_second_req;
      wb_second  = 0;
    end else if (data_held > 0) begin
      send = 0;
      if (data_inject_q.size() > 0) begin
        if (!data_id_busy[data_inject_q[0].id]) begin
          dreq = data_inject_q.pop_front();
          send = 1;
        end
      end else if (traffic_on && chance(data_pct)) begin
        id = free_id(data_id_busy);
        if (id >= 0) begin
          dreq.id = DATA_ID_W'(id);
          dreq.op = chance(30) ? DOP_WRITEBACK : pb_data_op_e'(pick(7));
          dreq.addr = random_addr();
          send = 1;
        end
      end
      if (send) begin
        line = random_line();
        dreq.beat = 0;
        dreq.data = line.data[BEAT_W-1:0];
        dreq.poison = line.poison[GRANULES_PER_BEAT-1:0];
        data_valid = 1;
        data_req = dreq;
        data_held--;
        data_id_busy[dreq.id] = 1;
        expected.req = '0;
        expected.req.core = pb_core_t'(CORE);
        expected.req.op = data_op(dreq.op);
        expected.req.id = REQ_ID_W'(dreq.id);
        expected.req.addr = dreq.addr;
        expected.line = line;
        xbar_data_expect_q.push_back(expected);
        if (probe_data_cycle == -2) begin
          probe_data_cycle = cycle + 1;
        end
        if (dreq.op == DOP_WRITEBACK) begin
          cov_writeback++;
          wb_second = 1;
          wb_second_req = dreq;
          wb_second_req.beat = 1;
          wb_second_req.data = line.data[LINE_W-1:BEAT_W];
          wb_second_req.poison = line.poison[GRANULES_PER_LINE-1:GRANULES_PER_BEAT];
        end
      end
    end

    // Take a snoop out of the buffer, return its credit and queue the answer
    snoop_credit = 0;
    if (snoop_buffer_q.size() > 0 && !hold_snoops && chance(answer_pct)) begin
      taken = snoop_buffer_q.pop_front();
      snoop_credit = 1;
      beats = (taken.kind != SNP_INVALIDATE_I && chance(50)) ? 2 : 1;
      line = random_line();
      answer.bank = tag_bank(taken.tag);
      answer.rsp.core = pb_core_t'(CORE);
      answer.rsp.tracker = tag_tracker(taken.tag);
      answer.rsp.kind = taken.kind;
      answer.rsp.has_data = (beats == 2);
      answer.rsp.line = line;
      answer_expect_q.push_back(answer);
      for (int beat = 0; beat < beats; beat++) begin
        answer_q.push_back('{tag: taken.tag, kind: taken.kind, has_data: (beats == 2),
                           beat: (beat == 1), data: line.data[beat*BEAT_W+:BEAT_W],
                           poison: line.poison[beat*GRANULES_PER_BEAT+:GRANULES_PER_BEAT]});
      end
      if (beats == 2) begin
        cov_answer_data++;
      end
    end

    // Send answers, the two beats of one in consecutive cycles
    snoop_rsp_valid = 0;
    if (answer_q.size() > 0) begin
      snoop_rsp_valid = 1;
      snoop_rsp = answer_q.pop_front();
    end

    retire_valid = traffic_on && chance(retire_pct);
    retire = pb_retire_t'({draw(), draw()});
  endtask

  task automatic drive_svb();
    // Beats of lines the port has placed, in order and back to back
    svb_beat_valid = 0;
    if (svb_beat_q.size() > 0 && svb_beat_q[0].earliest <= cycle + 1) begin
      svb_beat_valid = 1;
      svb_beat = svb_beat_q[0].beat;
    end

    // A claimed line whose data has come is delivered, or retried when dropped
    if (deliver_slot < 0) begin
      for (int slot = 0; slot < SVB_SLOTS; slot++) begin
        if (deliver_slot < 0 && svb_state[slot] == SV_CLAIMED && svb_due[slot] <= cycle) begin
          if (svb_retry_after[slot]) begin
            cov_claim_retry++;
            retry_q.push_back(svb_claim_req[slot]);
            svb_state[slot] = SV_FREE;
          end else begin
            deliver_slot = slot;
          end
        end
      end
    end
    svb_retry_valid = retry_q.size() > 0;
    if (svb_retry_valid) begin
      svb_retry = retry_q[0];
    end
  endtask

  task automatic drive_xbar();
    xbar_fetch_ready = chance(fetch_ready_pct);
    xbar_data_ready = chance(data_ready_pct);
    xbar_promote_ready = chance(promote_ready_pct);

    // Background traffic on the lanes
    if (traffic_on && chance(inval_pct)) begin
      push_inval(pick_inval_addr(), pick(4));
    end
    if (traffic_on && chance(dsnoop_pct)) begin
      push_dsnoop(pick(4));
    end
    if (traffic_on && chance(prefetch_pct)) begin
      push_prefetch_lane(pick(4));
    end

    // Offer the head of each lane, the second beat of a line at once
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_valid[lane] = 0;
      if (lane_q[lane].size() > 0 && (lane_mid[lane] ||
          (lane_q[lane][0].ready_cycle <= cycle + 1 && chance(
              lane_pct[lane]
          )))) begin
        lane_valid[lane] = 1;
        lane_beat[lane]  = lane_q[lane][0].beat;
        lane_bank[lane]  = lane_q[lane][0].bank;
      end
    end
  endtask

  // Invalidate a line of the SVB model half of the time
  function automatic pb_line_addr_t pick_inval_addr();
    int slot;
    slot = pick(SVB_SLOTS);
    if (chance(50) && svb_state[slot] != SV_FREE) begin
      return svb_addr[slot];
    end
    return random_addr();
  endfunction

  //--------------------------------------------------------------------------
  // Phases
  //--------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic set_knobs(int level);
    fetch_pct = level;
    victim_pct = 60;
    retry_pct = 30;
    due_max = 20;
    data_pct = level;
    retire_pct = level;
    svb_pct = 30;
    inval_pct = level / 4;
    dsnoop_pct = level / 4;
    prefetch_pct = level / 2;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_pct[lane] = 80;
    end
    fetch_ready_pct = 70;
    data_ready_pct = 70;
    promote_ready_pct = 70;
    answer_pct = 60;
    lane_delay_max = 12;
  endtask

  task automatic reset_block(int reset_cycles, int walk_cycles, bit noise);
    wait_cycles(1);
    rst_n = 0;
    rst_pin_n = 0;
    accept = 0;
    garbage_on = noise;
    wait_cycles(reset_cycles);
    rst_n = 1;
    rst_pin_n = 1;
    wait_cycles(walk_cycles);
    garbage_on = 0;
    accept_cycle = -1;
    first_fetch_credit = -1;
    first_data_credit = -1;
    fetch_credits_seen = 0;
    data_credits_seen = 0;
    accept = 1;
  endtask

  // Stop new traffic and wait for everything in flight to come back
  task automatic drain(string phase);
    int waited;
    traffic_on = 0;
    hold_snoops = 0;
    fetch_ready_pct = 100;
    data_ready_pct = 100;
    promote_ready_pct = 100;
    answer_pct = 100;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_pct[lane] = 100;
    end
    waited = 0;
    while (waited < DRAIN_LIMIT && (fetch_inject_q.size() > 0 || fetch_sent_q.size() > 0 ||
           xbar_fetch_expect_q.size() > 0 ||
           xbar_data_expect_q.size() > 0 || promote_expect_q.size() > 0 ||
           answer_expect_q.size() > 0 || iside_expect_q.size() > 0 || lane_q[LF].size() > 0 ||
           lane_q[LP].size() > 0 || lane_q[LD].size() > 0 || svb_beat_q.size() > 0 ||
           retry_q.size() > 0 || deliver_slot >= 0 || snoop_buffer_q.size() > 0 ||
           answer_q.size() > 0 || wb_second || busy_ids() > 0 || claimed_slots() > 0)) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(8);
    if (waited >= DRAIN_LIMIT) begin
      fail($sformatf(
           "%s: traffic did not drain (%0d fetch beats, %0d ids busy)",
           phase,
           iside_expect_q.size(),
           busy_ids()
           ));
    end

    // Every credit is back with the core
    if (fetch_held != FETCH_CREDITS || data_held != DATA_CREDITS) begin
      fail($sformatf(
           "%s: core holds %0d fetch and %0d data credits after the drain",
           phase,
           fetch_held,
           data_held
           ));
    end
    if (fetch_events != fetches_sent) begin
      fail($sformatf("%s: %0d fetch events for %0d fetches", phase, fetch_events, fetches_sent));
    end
    $display("cycle %0d: %s drained, credits back", cycle, phase);
  endtask

  function automatic int busy_ids();
    int count;
    count = 0;
    for (int id = 0; id < IDS; id++) begin
      count += int'(fetch_id_busy[id]) + int'(data_id_busy[id]);
    end
    return count;
  endfunction

  function automatic int claimed_slots();
    int count;
    count = 0;
    for (int slot = 0; slot < SVB_SLOTS; slot++) begin
      count += int'(svb_state[slot] == SV_CLAIMED);
    end
    return count;
  endfunction

  // Credits start at zero and come as pulses once the block accepts
  task automatic phase_credits();
    $display("cycle %0d: phase credits", cycle);
    traffic_on = 0;
    reset_block(5, 10, 1);
    wait_cycles(20);
    if (first_fetch_credit != accept_cycle + 1 || first_data_credit != accept_cycle + 1) begin
      fail($sformatf(
           "first credits in cycles %0d and %0d, accept in %0d",
           first_fetch_credit,
           first_data_credit,
           accept_cycle
           ));
    end
    if (fetch_credits_seen != FETCH_CREDITS || data_credits_seen != DATA_CREDITS) begin
      fail($sformatf(
           "%0d fetch and %0d data credits handed out", fetch_credits_seen, data_credits_seen));
    end
  endtask

  // Cycle numbers of the fetch and data paths through an idle port
  task automatic phase_timing();
    pb_lane_beat_t header;
    int            slot;
    $display("cycle %0d: phase timing", cycle);
    traffic_on = 0;
    fetch_ready_pct = 100;
    data_ready_pct = 100;
    wait_cycles(4);

    // A miss reaches the crossbar in cycle 2
    probe_addr = random_addr();
    probe_fetch_cycle = -2;
    probe_lookup_cycle = -2;
    probe_xbar_cycle = -2;
    fetch_inject_q.push_back(plain_fetch(3, probe_addr));
    wait_cycles(12);
    if (probe_lookup_cycle != probe_fetch_cycle + 1 || probe_xbar_cycle != probe_fetch_cycle + 2)
        begin
      fail($sformatf(
           "miss: lookup in cycle %0d and crossbar in cycle %0d after the request",
           probe_lookup_cycle - probe_fetch_cycle,
           probe_xbar_cycle - probe_fetch_cycle
           ));
    end
    $display("  miss: SVB lookup in cycle %0d, crossbar in cycle %0d",
             probe_lookup_cycle - probe_fetch_cycle, probe_xbar_cycle - probe_fetch_cycle);
    drain("timing miss");

    // A lane beat reaches the pins in the cycle the crossbar shows it
    probe_pins_cycle = -3;
    header = lane_header(LB_FETCH_DATA, 7, probe_addr);
    fetch_id_busy[7] = 1;
    push_lane(LF, header, pb_addr_bank(probe_addr), 2, 0);
    lane_pct[LF] = 100;
    wait_cycles(6);
    if (probe_pins_cycle < 0 || probe_pins_cycle != probe_lane_cycle) begin
      fail("lane beat did not reach the pins in the cycle it was offered");
    end else begin
      $display("  fetch lane beat on the pins in the cycle the crossbar offers it");
    end
    drain("timing lane");

    // An SVB hit puts beat 0 on the pins in cycle 4
    probe_addr = random_addr();
    slot = free_svb_slot();
    svb_state[slot] = SV_VALID;
    svb_addr[slot] = probe_addr;
    svb_line[slot] = random_line();
    probe_fetch_cycle = -2;
    probe_pins_cycle = -2;
    fetch_inject_q.push_back(plain_fetch(9, probe_addr));
    wait_cycles(12);
    if (probe_pins_cycle != probe_fetch_cycle + 4) begin
      fail($sformatf("SVB hit: first beat in cycle %0d", probe_pins_cycle - probe_fetch_cycle));
    end
    $display("  SVB hit: first beat on the pins in cycle %0d",
             probe_pins_cycle - probe_fetch_cycle);
    drain("timing hit");

    // A read reaches the crossbar in cycle 2, a WriteBack in cycle 4
    probe_data_cycle = -2;
    probe_data_xbar_cycle = -2;
    data_inject_q.push_back('{id: 5'd1, op: DOP_READ_SHARED, addr: random_addr(), beat: 1'b0,
                            data: '0, poison: '0});
    wait_cycles(8);
    if (probe_data_xbar_cycle != probe_data_cycle + 2) begin
      fail($sformatf("read: crossbar in cycle %0d", probe_data_xbar_cycle - probe_data_cycle));
    end
    $display("  read: crossbar in cycle %0d", probe_data_xbar_cycle - probe_data_cycle);
    drain("timing read");
    probe_data_cycle = -2;
    probe_data_xbar_cycle = -2;
    data_inject_q.push_back('{id: 5'd2, op: DOP_WRITEBACK, addr: random_addr(), beat: 1'b0,
                            data: '0, poison: '0});
    wait_cycles(8);
    if (probe_data_xbar_cycle != probe_data_cycle + 4) begin
      fail($sformatf(
           "WriteBack: crossbar in cycle %0d after beat 0", probe_data_xbar_cycle - probe_data_cycle
           ));
    end
    $display("  WriteBack: crossbar in cycle %0d after beat 0",
             probe_data_xbar_cycle - probe_data_cycle);
    drain("timing writeback");
  endtask

  // An InvalidateI of a line taken from the SVB, arriving in each cycle
  // around the lookup, never lets the old line follow it
  task automatic phase_svb_inval();
    int slot;
    int order_before;
    $display("cycle %0d: phase SVB hit against InvalidateI", cycle);
    traffic_on = 0;
    fetch_ready_pct = 100;
    lane_pct[LF] = 100;
    for (int offset = -2; offset <= 3; offset++) begin
      probe_addr = random_addr();
      slot = free_svb_slot();
      svb_state[slot] = SV_VALID;
      svb_addr[slot] = probe_addr;
      svb_line[slot] = random_line();

      // The fetch is sampled in cycle f, looked up in f + 1
      fetch_inject_q.push_back(plain_fetch(10 + offset, probe_addr));
      order_before = cov_svb_hit;
      push_inval(probe_addr, 2 + offset);
      wait_cycles(16);
      if (cov_svb_hit > order_before) begin
        cov_inval_after_svb++;
      end else begin
        cov_inval_before_svb++;
      end
      if (cov_svb_hit > order_before) begin
        $display("  InvalidateI %0d cycles from the lookup: SVB line first", offset);
      end else begin
        $display("  InvalidateI %0d cycles from the lookup: kill first, fetch to the bank", offset);
      end
      drain("SVB against InvalidateI");
    end
  endtask

  // Snoops stop when the core holds four, and the data lane waits behind them
  task automatic phase_snoop_credits();
    pb_lane_beat_t header;
    int            sent_before;
    $display("cycle %0d: phase snoop credits", cycle);
    traffic_on   = 0;
    hold_snoops  = 1;
    lane_pct[LD] = 100;
    lane_pct[LF] = 100;
    for (int snoops = 0; snoops < SNOOP_BUFFER + 2; snoops++) begin
      push_dsnoop(0);
    end
    push_inval(random_addr(), 0);
    header = lane_header(LB_ACK, 4, random_addr());
    data_id_busy[4] = 1;
    push_lane(LD, header, pb_addr_bank(header.addr), 1, 0);
    wait_cycles(20);
    if (snoop_buffer_q.size() != SNOOP_BUFFER) begin
      fail($sformatf("%0d snoops sent against %0d credits", snoop_buffer_q.size(), SNOOP_BUFFER));
    end
    if (!data_id_busy[4]) begin
      fail("data response overtook a snoop waiting for a credit");
    end
    sent_before = snoop_buffer_q.size();
    hold_snoops = 0;
    drain("snoop credits");
    if (sent_before != SNOOP_BUFFER) begin
      fail("snoop buffer did not fill");
    end
  endtask

  // Eight WriteBacks wait in the buffer, then leave with their lines
  task automatic phase_writebacks();
    $display("cycle %0d: phase WriteBack assembly", cycle);
    traffic_on = 0;
    data_ready_pct = 0;
    for (int request = 0; request < DATA_CREDITS; request++) begin
      data_inject_q.push_back('{id: DATA_ID_W'(request), op: DOP_WRITEBACK, addr: random_addr(),
                              beat: 1'b0, data: '0, poison: '0});
    end
    wait_cycles(3 * DATA_CREDITS);
    if (data_held != 1) begin
      fail($sformatf("core holds %0d data credits with seven requests buffered", data_held));
    end
    drain("WriteBack assembly");
  endtask

  task automatic phase_random(string name, int cycles, int level);
    $display("cycle %0d: phase %s", cycle, name);
    set_knobs(level);
    traffic_on = 1;
    for (int step = 0; step < cycles; step += 100) begin
      fetch_ready_pct = 30 + pick(71);
      data_ready_pct = 30 + pick(71);
      lane_pct[LF] = 40 + pick(61);
      answer_pct = 20 + pick(81);
      wait_cycles(100);
    end
    drain(name);
  endtask

  // Reset with traffic in flight, then a request in the first cycle allowed
  task automatic phase_reset_mid_traffic();
    int target;
    $display("cycle %0d: phase reset in mid-traffic", cycle);
    set_knobs(60);
    traffic_on = 1;
    wait_cycles(150 + pick(100));
    if (iside_expect_q.size() > 0 || xbar_data_expect_q.size() > 0 || busy_ids() > 0) begin
      cov_reset_busy++;
    end
    reset_block(2 + pick(4), 5 + pick(20), 1);

    // Send in the cycle after the first credit of each channel
    traffic_on = 0;
    fetch_ready_pct = 100;
    data_ready_pct = 100;
    probe_addr = random_addr();
    probe_fetch_cycle = -2;
    probe_xbar_cycle = -2;
    probe_data_cycle = -2;
    probe_data_xbar_cycle = -2;
    fetch_inject_q.push_back(plain_fetch(0, probe_addr));
    data_inject_q.push_back('{id: 5'd0, op: DOP_READ_UNIQUE, addr: random_addr(), beat: 1'b0,
                            data: '0, poison: '0});
    wait_cycles(12);
    target = accept_cycle + 2;
    if (probe_fetch_cycle != target || probe_data_cycle != target) begin
      fail($sformatf(
           "first requests sampled in cycles %0d and %0d, first credit in %0d",
           probe_fetch_cycle,
           probe_data_cycle,
           accept_cycle + 1
           ));
    end
    if (probe_xbar_cycle != target + 2 || probe_data_xbar_cycle != target + 2) begin
      fail($sformatf(
           "first requests at the crossbar in cycles %0d and %0d, expected %0d",
           probe_xbar_cycle,
           probe_data_xbar_cycle,
           target + 2
           ));
    end
    drain("first requests after reset");
    phase_random("traffic after reset", 3000, 60);
  endtask

  // The reset pin falls right after beat 0 of an answer with data, and the core,
  // reset with it, never sends beat 1. The registered reset follows a cycle later.
  task automatic phase_snoop_cut();
    bit cut;
    $display("cycle %0d: phase snoop answer cut by the reset pin", cycle);
    traffic_on = 0;
    answer_pct = 100;
    lane_pct[LD] = 100;
    cut = 0;
    for (int step = 0; step < 400 && !cut; step++) begin
      if (step % 8 == 0) begin
        push_dsnoop(0);
      end
      wait_cycles(1);
      cut = snoop_rsp_valid && snoop_rsp.has_data && !snoop_rsp.beat;
    end
    if (!cut) begin
      fail("no snoop answer with data to cut");
      return;
    end
    rst_pin_n = 0;
    $display("cycle %0d: reset pin low after beat 0 of an answer to tracker %0d", cycle,
             tag_tracker(snoop_rsp.tag));
    wait_cycles(1);
    rst_n = 0;
    accept = 0;
    wait_cycles(3);
    rst_n = 1;
    rst_pin_n = 1;
    wait_cycles(10);
    accept_cycle = -1;
    first_fetch_credit = -1;
    first_data_credit = -1;
    fetch_credits_seen = 0;
    data_credits_seen = 0;
    accept = 1;
    wait_cycles(20);

    // The port takes whole answers again after the reset
    phase_random("traffic after the cut", 2000, 50);
  endtask

  // Fill an SVB slot of the model with a line in the given state
  function automatic void svb_place(pb_line_addr_t addr, int state);
    int slot;
    slot = free_svb_slot();
    svb_state[slot] = state;
    svb_addr[slot] = addr;
    svb_line[slot] = random_line();
  endfunction

  // Misses with victims in every bank reach the crossbar with their victims
  task automatic phase_fetch_victim();
    pb_line_addr_t addr;
    int            victims_before;
    $display("cycle %0d: phase fetch victims", cycle);
    traffic_on = 0;
    fetch_ready_pct = 60;
    lane_pct[LF] = 100;
    victims_before = cov_fetch_victim;
    for (int fetch = 0; fetch < 4 * NUM_BANKS; fetch++) begin
      addr = random_addr();
      if (NUM_BANKS > 1) begin
        addr[$clog2(NUM_BANKS)-1:0] = $clog2(NUM_BANKS)'(fetch);
      end
      fetch_inject_q.push_back((fetch % 4 == 3) ? plain_fetch(fetch, addr) : victim_fetch(fetch,
                                                                                             addr));
    end
    drain("fetch victims");
    if (cov_fetch_victim - victims_before != 3 * NUM_BANKS) begin
      fail($sformatf("%0d misses with victims, expected %0d", cov_fetch_victim - victims_before,
                     3 * NUM_BANKS));
    end
    $display("  %0d misses reached the crossbar with their victims", cov_fetch_victim - victims_before);
  endtask

  // Each SVB hit with a victim sends exactly one notice, also when the crossbar stalls
  task automatic phase_svb_notice();
    pb_line_addr_t addr;
    int            hits;
    int            with_victim;
    int            ready_pct;
    $display("cycle %0d: phase SVB-hit notices", cycle);
    traffic_on = 0;
    lane_pct[LF] = 100;
    notices_expected = 0;
    notices_seen = 0;

    // A hit with a victim keeps its 4 cycles to the first beat
    fetch_ready_pct = 100;
    probe_addr = random_addr();
    svb_place(probe_addr, SV_VALID);
    probe_fetch_cycle = -2;
    probe_pins_cycle = -2;
    fetch_inject_q.push_back(victim_fetch(9, probe_addr));
    wait_cycles(12);
    if (probe_pins_cycle != probe_fetch_cycle + 4) begin
      fail($sformatf("SVB hit with a victim: first beat in cycle %0d",
                     probe_pins_cycle - probe_fetch_cycle));
    end
    $display("  SVB hit with a victim: first beat on the pins in cycle %0d",
             probe_pins_cycle - probe_fetch_cycle);
    drain("SVB-hit notice latency");

    // Hits back to back, with and without victims, against a crossbar that stalls
    for (int round = 0; round < 3; round++) begin
      ready_pct = (round == 0) ? 100 : (round == 1) ? 30 : 5;
      fetch_ready_pct = ready_pct;
      notices_expected = 0;
      notices_seen = 0;
      hits = 0;
      with_victim = 0;
      for (int fetch = 0; fetch < SVB_SLOTS; fetch++) begin
        addr = random_addr();
        svb_place(addr, SV_VALID);
        if (fetch % 3 != 1) begin
          fetch_inject_q.push_back(victim_fetch(fetch, addr));
          with_victim++;
        end else begin
          fetch_inject_q.push_back(plain_fetch(fetch, addr));
        end
        hits++;
      end
      wait_cycles(40);
      drain("SVB-hit notices");
      $display("  round %0d, crossbar ready %0d %%: %0d hits, %0d with victims, %0d notices",
               round, ready_pct, hits, with_victim, notices_seen);
      if (notices_seen != notices_expected || notices_expected != with_victim) begin
        fail($sformatf("%0d notices for %0d hits with victims", notices_seen, with_victim));
      end
    end
  endtask

  // A claim sends its promotion with the victim, and a retry carries it to the bank
  task automatic phase_claim_victim();
    pb_line_addr_t addr;
    int            claims_before;
    int            retries_before;
    $display("cycle %0d: phase claim victims", cycle);
    traffic_on = 0;
    fetch_ready_pct = 100;
    promote_ready_pct = 50;
    lane_pct[LF] = 100;
    claims_before = cov_claim_victim;
    retries_before = cov_retry_victim;
    for (int fetch = 0; fetch < SVB_SLOTS; fetch++) begin
      addr = random_addr();
      svb_place(addr, SV_PENDING);
      fetch_inject_q.push_back(victim_fetch(fetch, addr));
    end
    wait_cycles(60);
    drain("claim victims");
    $display("  %0d claims promoted with victims, %0d retried with victims",
             cov_claim_victim - claims_before, cov_retry_victim - retries_before);
    if (cov_claim_victim - claims_before != SVB_SLOTS) begin
      fail($sformatf("%0d claims with victims, expected %0d", cov_claim_victim - claims_before,
                     SVB_SLOTS));
    end
  endtask

  // A victim of another bank is caught at the pins. The assertion is held off for
  // that one fetch, and its check signal must flag exactly that fetch.
  int victim_bank_misses;

  always @(posedge clk) begin
    if (rst_n && u_dut.open_r && fetch_valid && !u_dut.u_fetch.victim_bank_match) begin
      victim_bank_misses++;
    end
  end

  task automatic phase_victim_bank();
    pb_fetch_req_t req;
    $display("cycle %0d: phase victim bank", cycle);
    traffic_on = 0;
    fetch_ready_pct = 100;
    lane_pct[LF] = 100;
    victim_bank_misses = 0;

    // Victims in the fetch's bank pass in every bank
    for (int fetch = 0; fetch < 4 * NUM_BANKS; fetch++) begin
      fetch_inject_q.push_back(victim_fetch(fetch, random_addr()));
    end
    drain("victims in their banks");
    if (victim_bank_misses != 0) begin
      fail($sformatf("%0d victims in their banks flagged", victim_bank_misses));
    end

    // One victim of the next bank
    if (NUM_BANKS > 1) begin
      $assertoff(0, tb_pb_core_port.u_dut.u_fetch.a_victim_bank);
      req = victim_fetch(5, random_addr());
      req.victim[$clog2(NUM_BANKS)-1:0] = req.addr[$clog2(NUM_BANKS)-1:0] + 1'b1;
      fetch_inject_q.push_back(req);
      drain("victim of another bank");
      $asserton(0, tb_pb_core_port.u_dut.u_fetch.a_victim_bank);
      if (victim_bank_misses != 1) begin
        fail($sformatf("victim of another bank flagged %0d times", victim_bank_misses));
      end
      $display("  victim %h of fetch %h flagged at the pins", req.victim, req.addr);
    end
  endtask

  // Count cycles in which a fetch or a retry waits behind a promotion naming its line
  always @(posedge clk) begin
    if (rst_n && ((u_dut.u_fetch.cand_valid && u_dut.u_fetch.lookup_guard) ||
                  (svb_retry_valid && u_dut.u_fetch.retry_guard))) begin
      cov_guard_wait++;
    end
  end

  // A fetch or a retry of a line waits for the promotion that names the line as victim
  task automatic phase_promote_order();
    pb_line_addr_t victim;
    pb_line_addr_t claimed;
    pb_fetch_req_t req;
    $display("cycle %0d: phase promotion before a fetch of its victim", cycle);
    traffic_on = 0;
    fetch_ready_pct = 100;
    lane_pct[LF] = 100;
    cov_promote_order = 0;
    cov_guard_wait = 0;
    for (int round = 0; round < 8; round++) begin
      promote_ready_pct = (round % 2 == 0) ? 10 : 100;

      // The claim names the victim and a miss of the victim follows at once
      victim = random_addr();
      claimed = same_bank_victim(victim);
      svb_place(claimed, SV_PENDING);
      req = plain_fetch(2 * round, claimed);
      req.victim_valid = 1'b1;
      req.victim = victim;
      fetch_inject_q.push_back(req);
      fetch_inject_q.push_back(victim_fetch(2 * round + 1, victim));
      wait_cycles(30);
      drain("miss after a claim naming it");

      // A claimed line is retried while a later claim names it as victim
      promote_ready_pct = (round % 2 == 0) ? 10 : 100;
      retry_pct = 100;
      due_max = 1;
      victim = random_addr();
      claimed = same_bank_victim(victim);
      svb_place(victim, SV_PENDING);
      svb_place(claimed, SV_PENDING);
      fetch_inject_q.push_back(plain_fetch(2 * round, victim));
      req = plain_fetch(2 * round + 1, claimed);
      req.victim_valid = 1'b1;
      req.victim = victim;
      fetch_inject_q.push_back(req);
      wait_cycles(30);
      drain("retry after a claim naming it");
      retry_pct = 30;
      due_max = 20;
    end
    $display("  %0d fetches ordered behind promotions, %0d cycles waited", cov_promote_order,
             cov_guard_wait);
    if (cov_promote_order < 8 || cov_guard_wait == 0) begin
      fail("no fetch waited behind a promotion naming its line");
    end
  endtask

  // Run one directed test alone
  task automatic run_directed(string name);
    reset_block(5, 10, 1);
    wait_cycles(20);
    set_knobs(0);
    case (name)
      "tc_port_fetch_victim": phase_fetch_victim();
      "tc_port_svb_notice":   phase_svb_notice();
      "tc_port_claim_victim": phase_claim_victim();
      "tc_port_victim_bank":  phase_victim_bank();
      "tc_port_promote_order": phase_promote_order();
      "tc_port_snoop_cut":     phase_snoop_cut();
      default:                fail($sformatf("unknown test %s", name));
    endcase
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1);
    end
  endtask

  initial begin
    int seed;
    string test_name;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("pb_ram_seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(draw());
    $display("tb_pb_core_port: seed %0d, core %0d, %0d banks", seed, CORE, NUM_BANKS);

    rst_n = 0;
    rst_pin_n = 0;
    accept = 0;
    reset_seen = 0;
    garbage_on = 0;
    traffic_on = 0;
    hold_snoops = 0;
    probe_addr = '0;
    probe_fetch_cycle = -1;
    probe_lookup_cycle = -1;
    probe_xbar_cycle = -1;
    probe_pins_cycle = -1;
    probe_lane_cycle = -1;
    probe_data_cycle = -1;
    probe_data_xbar_cycle = -1;
    accept_cycle = -1;
    first_fetch_credit = -1;
    first_data_credit = -1;
    fetch_credits_seen = 0;
    data_credits_seen = 0;
    cov_svb_hit = 0;
    cov_claim_deliver = 0;
    cov_claim_retry = 0;
    cov_kill = 0;
    cov_inval_after_svb = 0;
    cov_inval_before_svb = 0;
    cov_lane_stall = 0;
    cov_snoop_wait = 0;
    cov_writeback = 0;
    cov_answer_data = 0;
    cov_reset_busy = 0;
    cov_bypass = 0;
    cov_fetch_victim = 0;
    cov_claim_victim = 0;
    cov_retry_victim = 0;
    notices_expected = 0;
    notices_seen = 0;
    victim_bank_misses = 0;
    cov_promote_order = 0;
    cov_guard_wait = 0;
    lookup_req = '0;
    for (int slot = 0; slot < SVB_SLOTS; slot++) begin
      svb_addr[slot] = '0;
    end
    clear_models();
    set_knobs(0);
    drive_idle();

    if ($value$plusargs("pb_test=%s", test_name) && test_name.substr(0, 7) == "tc_port_") begin
      run_directed(test_name);
    end

    phase_credits();
    phase_timing();
    phase_svb_inval();
    phase_snoop_credits();
    phase_writebacks();
    phase_random("random traffic", 10000, 50);
    phase_random("heavy traffic", 6000, 90);
    phase_reset_mid_traffic();

    $display("cycle %0d: %0d SVB hits, %0d claims delivered, %0d retried, %0d kills", cycle,
             cov_svb_hit, cov_claim_deliver, cov_claim_retry, cov_kill);
    $display("cycle %0d: %0d misses, %0d claims and %0d retries with victims, %0d notices", cycle,
             cov_fetch_victim, cov_claim_victim, cov_retry_victim, notices_seen);
    $display("cycle %0d: %0d lane stalls, %0d snoop waits, %0d WriteBacks, %0d answers with data",
             cycle, cov_lane_stall, cov_snoop_wait, cov_writeback, cov_answer_data);
    if (cov_svb_hit < 50 || cov_claim_deliver < 10 || cov_claim_retry < 5 || cov_kill < 10 ||
        cov_inval_after_svb == 0 || cov_inval_before_svb == 0 || cov_lane_stall == 0 ||
        cov_snoop_wait == 0 || cov_writeback < 50 || cov_answer_data < 20 ||
        cov_reset_busy == 0 || cov_bypass == 0 || cov_fetch_victim < 50 ||
        cov_claim_victim < 10 || cov_retry_victim == 0 || notices_seen < 30) begin
      fail("a required scenario was not reached");
    end
    if (errors == 0) begin
      $display("PASS tb_pb_core_port");
      $finish;
    end else begin
      $display("FAIL tb_pb_core_port: %0d errors", errors);
      $fatal(1);
    end
  end

  // Guard against a hang
  initial begin
    #5_000_000;
    $display("FAIL tb_pb_core_port: timeout");
    $fatal(1);
  end

endmodule
