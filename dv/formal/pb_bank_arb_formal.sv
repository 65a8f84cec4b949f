// Bank arbiter aging formal harness

module pb_bank_arb_formal
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter  int WAIT_CYCLES = 2,
    localparam int WITNESS_W   = $clog2(2 * NUM_CORES)
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic     [NUM_CORES-1:0] i_fetch_valid,
    input logic     [NUM_CORES-1:0] i_data_valid,
    input logic     [NUM_CORES-1:0] i_low_valid,
    input logic                     i_index_valid,
    input logic                     i_walk_valid,
    input logic     [          1:0] i_walk_op,
    input logic                     i_ext_snoop_valid,
    input logic                     i_mshr_req_valid,
    input logic                     i_coh_req_valid,
    input logic                     i_stall,
    input logic                     i_retry,
    input logic                     i_wake,
    input pb_core_t                 i_track_core,
    input logic                     i_witness_on,
    input logic     [WITNESS_W-1:0] i_witness
);

  // First demand tier: the fetch and data queues of every core, the low queues and the walker.
  // The fetch and data queues and the walker compete with the tracked low queue here.
  localparam int DEMAND_N = 3 * NUM_CORES + 1;
  localparam int DEMAND_PEERS = 2 * NUM_CORES + 1;
  localparam int AGE_W = $clog2(AGING_LIMIT + 1);
  localparam int WALK_COUNT_W = $clog2(WALK_QUEUE_DEPTH + 1);
  localparam int COUNT_W = $clog2(LOW_QUEUE_DEPTH + 1);
  localparam int PASS_W = $clog2(DEMAND_PEERS + 2);
  localparam int PEER_W = $clog2(DEMAND_PEERS + 1);
  localparam int WITNESS_COUNT_W = $clog2(FETCH_QUEUE_DEPTH + DATA_QUEUE_DEPTH + 1);

  logic                                   fetch_valid     [NUM_CORES];
  logic                                   fetch_ready     [NUM_CORES];
  pb_bank_req_t                           fetch_req       [NUM_CORES];
  logic                                   data_valid      [NUM_CORES];
  logic                                   data_ready      [NUM_CORES];
  pb_bank_req_t                           data_req        [NUM_CORES];
  pb_line_t                               data_line       [NUM_CORES];
  logic                                   low_valid       [NUM_CORES];
  logic                                   low_ready       [NUM_CORES];
  pb_bank_req_t                           low_req         [NUM_CORES];
  pb_line_t                               low_line        [NUM_CORES];
  pb_lane_room_t                          lane_room       [NUM_CORES] [NUM_LANES];
  pb_bank_req_t                           index_req;
  pb_walk_req_t                           walk;
  pb_fab_snoop_t                          ext_snoop;
  pb_bk_mshr_req_t                        mshr_req;
  pb_bk_coh_req_t                         coh_req;
  logic                                   walk_ready;
  logic                                   ext_snoop_ready;
  logic                                   mshr_req_take;
  logic                                   coh_req_take;
  logic                                   resv_valid;
  pb_bk_lane_resv_t                       resv;
  logic                                   issue_valid;
  pb_bk_op_t                              issue;
  pb_line_t                               issue_line;
  pb_bank_events_t                        events;

  // Feedback of the op accepted last cycle
  logic                                   started_r;
  pb_core_t                               track_r;
  logic                                   fb_valid_r;
  pb_bk_src_t                             fb_src_r;
  pb_bk_fb_t                              fb;

  // Mirror of the tracked low queue and the wait of its head
  logic             [        COUNT_W-1:0] count_r;
  logic             [          AGE_W-1:0] age_r;
  logic                                   push;
  logic                                   accepted;
  logic                                   issue_tracked;
  logic                                   issue_passes;
  logic                                   issue_foreign;
  logic                                   fb_tracked;
  logic                                   fb_foreign;
  logic                                   tracked_done;
  logic                                   tracked_busy;
  logic                                   due;
  logic                                   due_r;
  logic                                   pending;
  logic             [         PASS_W-1:0] passed_r;

  // Mirror of the walker queue and the wait of its head
  logic             [   WALK_COUNT_W-1:0] walk_count_r;
  logic             [          AGE_W-1:0] walk_age_r;
  logic                                   walk_push;
  logic                                   walk_done;
  logic                                   walk_busy;
  logic                                   walk_due;
  logic                                   walk_due_r;
  logic                                   issue_walk;
  logic                                   fb_walk;

  // Mirror of the watched fetch or data queue, the witness
  logic                                   witness_on_r;
  logic             [      WITNESS_W-1:0] witness_r;
  pb_bk_src_t                             witness_src;
  logic             [WITNESS_COUNT_W-1:0] witness_count_r;
  logic                                   witness_push;
  logic                                   witness_done;
  logic                                   witness_busy;
  logic                                   issue_witness;
  logic                                   fb_witness;
  logic                                   witness_ready;
  logic                                   witness_ready_r;

  // Drive one request kind per queue, with full lanes and a free data slot. The fetches of a
  // core are for one line and its data requests for another, so that a fetch queue offers one
  // head and is never held by a data request.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      fetch_valid[core] = i_fetch_valid[core];
      fetch_req[core] = '0;
      fetch_req[core].op = RQ_FETCH;
      fetch_req[core].addr = pb_line_addr_t'(1);
      data_valid[core] = i_data_valid[core];
      data_req[core] = '0;
      data_req[core].op = RQ_READ_SHARED;
      data_line[core] = '0;
      low_valid[core] = i_low_valid[core] && (pb_core_t'(core) == track_r);
      low_req[core] = '0;
      low_req[core].op = RQ_PREFETCH;
      low_line[core] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_room[core][lane] = pb_lane_room_t'(LANE_DEPTH);
      end
    end
    index_req = '0;
    index_req.op = RQ_INDEX_UPDATE;
    walk = '0;
    walk.op = pb_walk_op_e'({1'b0, i_walk_op});
    ext_snoop = '0;
    mshr_req = '0;
    coh_req = '0;
    fb = '0;
    fb.src = fb_src_r;
    fb.retry = i_retry && !fb_tracked && !fb_walk && !(witness_on_r && fb_witness);
  end

  pb_bank_arb #(
      .WAIT_CYCLES(WAIT_CYCLES)
  ) u_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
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
      .i_index_valid    (i_index_valid),
      .i_index_req      (index_req),
      .i_promote_valid  (1'b0),
      .i_promote        ('0),
      .i_walk_valid     (i_walk_valid),
      .o_walk_ready     (walk_ready),
      .i_walk           (walk),
      .i_ext_snoop_valid(i_ext_snoop_valid),
      .o_ext_snoop_ready(ext_snoop_ready),
      .i_ext_snoop      (ext_snoop),
      .i_mshr_req_valid (i_mshr_req_valid),
      .i_mshr_req       (mshr_req),
      .o_mshr_req_take  (mshr_req_take),
      .i_coh_req_valid  (i_coh_req_valid),
      .i_coh_req        (coh_req),
      .o_coh_req_take   (coh_req_take),
      .i_lane_room      (lane_room),
      .o_resv_valid     (resv_valid),
      .o_resv           (resv),
      .i_stall          (i_stall),
      .i_slot_busy      (1'b0),
      .o_issue_valid    (issue_valid),
      .o_issue          (issue),
      .o_issue_line     (issue_line),
      .i_fb_valid       (fb_valid_r),
      .i_fb             (fb),
      .i_wake           (i_wake),
      .o_events         (events)
  );

  // Start from a reset and keep the tracked core and the witness
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assume (i_track_core == track_r);
    if (started_r) assume ((i_witness_on == witness_on_r) && (i_witness == witness_r));
  end

  // Answer every accepted op in the next cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    track_r <= i_track_core;
    witness_on_r <= i_witness_on;
    witness_r <= i_witness;
    if (!i_rst_n) begin
      fb_valid_r <= 1'b0;
      fb_src_r   <= '0;
    end else begin
      fb_valid_r <= accepted && !(issue.src.kind inside {SRC_MSHR, SRC_COH});
      fb_src_r   <= issue.src;
    end
  end

  initial started_r = 1'b0;

  // Classify the op in the issue register and the one in feedback.
  // Every pick enters the issue register and is accepted once, when no stall holds it.
  assign accepted = issue_valid && !i_stall;
  assign issue_tracked = (issue.src.kind == SRC_LOW) && (issue.src.core == track_r);
  assign issue_walk = (issue.src.kind == SRC_WALK);
  assign issue_passes = (issue.src.kind inside {SRC_FETCH, SRC_DATA}) || (issue_walk && walk_due_r);
  assign issue_foreign = (issue.src.kind == SRC_LOW) && (issue.src.core != track_r);
  assign fb_tracked = (fb_src_r.kind == SRC_LOW) && (fb_src_r.core == track_r);
  assign fb_walk = (fb_src_r.kind == SRC_WALK);
  assign fb_foreign = (fb_src_r.kind == SRC_LOW) && (fb_src_r.core != track_r);

  // Follow the walker queue, which is never retried, and the wait of its head
  assign walk_push = i_rst_n && i_walk_valid && walk_ready;
  assign walk_done = fb_valid_r && fb_walk;
  assign walk_busy = (issue_valid && issue_walk) || (fb_valid_r && fb_walk);
  assign walk_due = (int'(walk_age_r) >= AGING_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_count_r <= '0;
      walk_age_r   <= '0;
    end else begin
      walk_count_r <= walk_count_r + WALK_COUNT_W'(walk_push) - WALK_COUNT_W'(walk_done);
      if (walk_done) begin
        walk_age_r <= '0;
      end else if ((walk_count_r != '0) && !walk_busy && !walk_due) begin
        walk_age_r <= walk_age_r + 1'b1;
      end
    end
  end

  // Follow the tracked queue: its count and how long its head has waited
  assign push = i_rst_n && low_valid[track_r] && low_ready[track_r];
  assign tracked_done = fb_valid_r && !fb.retry && fb_tracked;
  assign tracked_busy = (issue_valid && issue_tracked) || (fb_valid_r && fb_tracked);
  assign due = (count_r != '0) && !tracked_busy && (int'(age_r) >= AGING_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      age_r   <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(tracked_done);
      if (tracked_done || (count_r == '0)) begin
        age_r <= '0;
      end else if (int'(age_r) < AGING_LIMIT) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // Keep both waits at the pick of the op in the issue register, and count the fetch, data
  // and aged walker ops picked while the aged head waited
  assign pending = issue_valid && due_r && issue_passes;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r      <= 1'b0;
      walk_due_r <= 1'b0;
      passed_r   <= '0;
    end else begin
      if (!(issue_valid && i_stall)) begin
        due_r      <= due;
        walk_due_r <= walk_due;
      end
      if (accepted && issue_tracked) begin
        passed_r <= '0;
      end else if (accepted && pending) begin
        passed_r <= passed_r + 1'b1;
      end
    end
  end

  // An aged head is taken in the first demand tier, after at most one turn of the fetch and
  // data queues and the aged walker
  always_comb begin
    if (i_rst_n) begin
      a_aged_served : assert (int'(passed_r) <= DEMAND_PEERS);
      a_aged_hurry : assert (!(issue_valid && issue_tracked && due_r) || issue.hurry);
    end
  end

  // Follow the witness queue, which is never retried while it is watched
  always_comb begin
    witness_src.kind = (int'(witness_r) < NUM_CORES) ? SRC_FETCH : SRC_DATA;
    witness_src.core = pb_core_t'(int'(witness_r) % NUM_CORES);
    if (int'(witness_r) < NUM_CORES) begin
      witness_push = i_rst_n && fetch_valid[witness_src.core] && fetch_ready[witness_src.core];
    end else begin
      witness_push = i_rst_n && data_valid[witness_src.core] && data_ready[witness_src.core];
    end
  end

  assign issue_witness = (issue.src == witness_src);
  assign fb_witness = (fb_src_r == witness_src);
  assign witness_done = fb_valid_r && !fb.retry && fb_witness;
  assign witness_busy = (issue_valid && issue_witness) || (fb_valid_r && fb_witness);
  // A slot op in the issue register keeps every demand op out of the next pick
  assign witness_ready = witness_on_r && (witness_count_r != '0) && !witness_busy &&
      !(issue_valid && issue.data_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      witness_count_r <= '0;
      witness_ready_r <= 1'b0;
    end else begin
      witness_count_r <= witness_count_r + WITNESS_COUNT_W'(witness_push) -
          WITNESS_COUNT_W'(witness_done);
      if (!(issue_valid && i_stall)) begin
        witness_ready_r <= witness_ready;
      end
    end
  end

  // Demand goes ahead of the low and index classes
  always_comb begin
    if (i_rst_n) begin
      a_demand_first :
      assert (!(issue_valid && witness_ready_r && ((issue.src.kind == SRC_INDEX) ||
          ((issue.src.kind == SRC_LOW) && !issue.hurry) || (issue_walk && !walk_due_r))));
    end
  end

  // RTL state that the invariants read
  localparam int LOW_POSITION = 2 * NUM_CORES;
  localparam int WALK_POSITION = 3 * NUM_CORES;

  logic [     COUNT_W-1:0] low_count       [   NUM_CORES];
  logic [       AGE_W-1:0] low_age         [   NUM_CORES];
  logic                    low_in_flight   [   NUM_CORES];
  logic                    low_held        [   NUM_CORES];
  logic [WALK_COUNT_W-1:0] walk_count;
  logic [       AGE_W-1:0] walk_age;
  logic                    walk_in_flight;
  logic                    walk_held;
  logic                    fetch_second    [   NUM_CORES];
  logic                    fetch_one_line  [   NUM_CORES];
  logic                    fetch_queued    [   NUM_CORES];
  logic                    fetch_free      [   NUM_CORES];
  int                      demand_count    [LOW_POSITION];
  logic                    demand_in_flight[LOW_POSITION];
  logic                    demand_held     [LOW_POSITION];
  logic                    demand_issued   [LOW_POSITION];
  logic                    demand_answered [LOW_POSITION];
  logic [    DEMAND_N-1:0] demand_mask;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_low_state
    assign low_count[core] = u_arb.u_sources.g_queue[LOW_POSITION+core].u_queue.count_r;
    assign low_age[core] = u_arb.u_sources.g_queue[LOW_POSITION+core].u_queue.age_r;
    assign low_in_flight[core] = u_arb.u_sources.g_queue[LOW_POSITION+core].u_queue.u_park.in_flight_r;
    assign low_held[core] = u_arb.u_sources.g_queue[LOW_POSITION+core].u_queue.u_park.waiting_r;
  end

  for (genvar queue = 0; queue < LOW_POSITION; queue++) begin : g_demand_state
    assign demand_issued[queue] = issue_valid &&
        (issue.src.kind == pb_bk_src_e'(queue / NUM_CORES)) &&
        (issue.src.core == pb_core_t'(queue % NUM_CORES));
    assign demand_answered[queue] = fb_valid_r &&
        (fb_src_r.kind == pb_bk_src_e'(queue / NUM_CORES)) &&
        (fb_src_r.core == pb_core_t'(queue % NUM_CORES));
    assign demand_count[queue] = int'(u_arb.u_sources.g_queue[queue].u_queue.count_r);
    assign demand_in_flight[queue] = u_arb.u_sources.g_queue[queue].u_queue.u_park.in_flight_r;
    assign demand_held[queue] = u_arb.u_sources.g_queue[queue].u_queue.u_park.waiting_r;
  end

  // Second head, same-line marks and park of each fetch queue
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_fetch_state
    assign fetch_second[core] = u_arb.u_sources.g_queue[core].u_queue.second_flight_r ||
        u_arb.u_sources.g_queue[core].u_queue.second_decided_r || u_arb.u_sources.g_queue[core].u_queue.second_hold_r ||
        u_arb.u_sources.g_queue[core].u_queue.g_second.second_offer_r;
    assign fetch_queued[core] = !demand_in_flight[core] || (demand_count[core] != 0);

    // Check that no live fetch entry waits for a data request
    always_comb begin
      fetch_free[core] = 1'b1;
      for (int entry = 0; entry < FETCH_QUEUE_DEPTH; entry++) begin
        if (u_arb.u_sources.g_queue[core].u_queue.live_r[entry] && u_arb.u_sources.same_line_r[core][entry]) begin
          fetch_free[core] = 1'b0;
        end
      end
    end

    always_comb begin
      fetch_one_line[core] = 1'b1;
      for (int entry = 0; entry < FETCH_QUEUE_DEPTH; entry++) begin
        if (u_arb.u_sources.g_queue[core].u_queue.live_r[entry] &&
            !u_arb.u_sources.g_queue[core].u_queue.g_second.same_line_r[entry] &&
            (int'(u_arb.u_sources.g_queue[core].u_queue.rd_ptr_r) != entry)) begin
          fetch_one_line[core] = 1'b0;
        end
      end
    end
  end

  assign walk_count = u_arb.u_sources.u_walk_queue.count_r;
  assign walk_age = u_arb.u_sources.walk_age_r;
  assign walk_in_flight = u_arb.u_sources.u_walk_queue.u_park.in_flight_r;
  assign walk_held = u_arb.u_sources.u_walk_queue.u_park.waiting_r;
  assign demand_mask = u_arb.u_demand_arb.priority_mask_r;

  // Count the peers that the round robin still serves ahead of the tracked queue. Below it are
  // the fetch and data queues, and above it the walker. Once the pointer has passed the
  // tracked queue, the walker is ahead while the pointer has not passed it either, and then
  // every fetch and data queue after the wrap.
  logic [PEER_W-1:0] peers_ahead;

  always_comb begin
    peers_ahead = '0;
    if (demand_mask[LOW_POSITION+int'(track_r)]) begin
      for (int position = 0; position < LOW_POSITION; position++) begin
        if (demand_mask[position]) begin
          peers_ahead = peers_ahead + 1'b1;
        end
      end
    end else begin
      peers_ahead = PEER_W'(LOW_POSITION) + PEER_W'(demand_mask[WALK_POSITION]);
    end
  end

  // Invariants that make the property inductive
  always_comb begin
    if (i_rst_n && started_r) begin
      a_count_mirror : assert (low_count[track_r] == count_r);
      a_age_mirror : assert (low_age[track_r] == age_r);
      a_park_mirror : assert (low_in_flight[track_r] == tracked_busy);
      a_never_held : assert (!low_held[track_r]);
      a_count_bound : assert (int'(count_r) <= LOW_QUEUE_DEPTH);
      a_busy_queued : assert (!tracked_busy || (count_r != '0));
      a_one_in_flight : assert (!(issue_valid && issue_tracked && fb_valid_r && fb_tracked));
      a_no_foreign : assert (!(issue_valid && issue_foreign) && !(fb_valid_r && fb_foreign));
      a_walk_count : assert (walk_count == walk_count_r);
      a_walk_age : assert (walk_age == walk_age_r);
      a_walk_park : assert (walk_in_flight == walk_busy);
      a_walk_never_held : assert (!walk_held);
      a_walk_bound : assert (int'(walk_count_r) <= WALK_QUEUE_DEPTH);
      a_walk_queued : assert (!walk_busy || (walk_count_r != '0));
      a_walk_once : assert (!(issue_valid && issue_walk && fb_valid_r && fb_walk));
      a_mask_shape : assert ((demand_mask & (demand_mask << 1)) == (demand_mask << 1));
      a_turn_left :
      assert (!due || int'(passed_r) + int'(pending) + int'(peers_ahead) <= DEMAND_PEERS);
      a_none_pending : assert (due || !pending);
      a_count_cleared : assert (due || (issue_valid && issue_tracked && due_r) || (passed_r == '0));
      a_witness_count : assert (demand_count[witness_r] == int'(witness_count_r));
      a_witness_park : assert (demand_in_flight[witness_r] == witness_busy);
      a_witness_held : assert (!witness_on_r || !demand_held[witness_r]);
      a_witness_bound :
      assert (int'(witness_count_r) <= ((witness_src.kind == SRC_FETCH) ?
          FETCH_QUEUE_DEPTH : DATA_QUEUE_DEPTH));
      a_witness_queued : assert (!witness_busy || (witness_count_r != '0));
      a_witness_once : assert (!(issue_valid && issue_witness && fb_valid_r && fb_witness));
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_other_idle
    always_comb begin
      if (i_rst_n && started_r && (pb_core_t'(core) != track_r)) begin
        a_other_idle : assert (low_count[core] == '0);
      end
      if (i_rst_n && started_r) begin
        a_one_fetch_head : assert (!fetch_second[core]);
        a_fetch_line : assert (fetch_one_line[core]);
        a_fetch_bound : assert (demand_count[core] <= FETCH_QUEUE_DEPTH);
        a_fetch_queued : assert (fetch_queued[core]);
        a_fetch_free : assert (fetch_free[core]);
        a_data_bound : assert (demand_count[NUM_CORES+core] <= DATA_QUEUE_DEPTH);
        a_data_queued :
        assert (!demand_in_flight[NUM_CORES+core] || (demand_count[NUM_CORES+core] != 0));
      end
    end
  end

  // The harness pushes no stream's first entries, no notice and no promoted prefetch, so the
  // start queues and the notice queue stay empty and no low queue is promoted
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_start_idle
    always_comb begin
      if (i_rst_n && started_r) begin
        a_start_empty :
        assert (u_arb.u_sources.g_queue[LOW_POSITION+core].g_start.u_low_order.u_start_queue.count_r == '0);
        a_start_idle :
        assert (!u_arb.u_sources.g_queue[LOW_POSITION+core].g_start.u_low_order.u_start_queue.u_park.in_flight_r &&
            !u_arb.u_sources.g_queue[LOW_POSITION+core].g_start.u_low_order.u_start_queue.u_park.waiting_r);
        a_never_promoted :
        assert (u_arb.u_sources.g_queue[LOW_POSITION+core].u_queue.promoted_r == '0);
      end
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      a_notice_empty : assert (u_arb.u_sources.u_notice_queue.valid_r == '0);
      a_notice_none_new :
      assert (u_arb.u_sources.u_notice_queue.new_fetch_r == '0 &&
          u_arb.u_sources.u_notice_queue.new_promote_r == '0);
    end
  end

  // Every live entry of a core queue holds the one request that the harness pushes into it
  for (genvar queue = 0; queue < 3 * NUM_CORES; queue++) begin : g_entries
    localparam int DEPTH = (queue < NUM_CORES) ? FETCH_QUEUE_DEPTH :
        (queue < LOW_POSITION) ? DATA_QUEUE_DEPTH : LOW_QUEUE_DEPTH;
    pb_bank_req_t expected;
    logic         held;

    always_comb begin
      expected = (queue < NUM_CORES) ? fetch_req[queue%NUM_CORES] :
          (queue < LOW_POSITION) ? data_req[queue%NUM_CORES] : low_req[queue%NUM_CORES];
      held = 1'b1;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (u_arb.u_sources.g_queue[queue].u_queue.live_r[entry] &&
            (u_arb.u_sources.g_queue[queue].u_queue.req_r[entry] != expected)) begin
          held = 1'b0;
        end
      end
      if (i_rst_n && started_r) begin
        a_entries : assert (held);
        a_pointers :
        assert (int'(u_arb.u_sources.g_queue[queue].u_queue.wr_ptr_r) ==
            (int'(u_arb.u_sources.g_queue[queue].u_queue.rd_ptr_r) +
             int'(u_arb.u_sources.g_queue[queue].u_queue.count_r)) % DEPTH);
        a_offer_copy :
        assert (u_arb.u_sources.g_queue[queue].u_queue.head_sel_r ==
            (DEPTH'(1'b1) << u_arb.u_sources.g_queue[queue].u_queue.rd_ptr_r));
        for (int entry = 0; entry < DEPTH; entry++) begin
          assert (u_arb.u_sources.g_queue[queue].u_queue.live_r[entry] ==
              (((entry + DEPTH - int'(u_arb.u_sources.g_queue[queue].u_queue.rd_ptr_r)) % DEPTH) <
               int'(u_arb.u_sources.g_queue[queue].u_queue.count_r)));
        end
      end
    end
  end

  // The one-hot offer copies of the index and start queues follow their read pointers, and the
  // start queues hold no live entry
  always_comb begin
    if (i_rst_n && started_r) begin
      a_index_offer_copy :
      assert (u_arb.u_sources.u_index_queue.head_sel_r ==
          (INDEX_QUEUE_DEPTH'(1'b1) << u_arb.u_sources.u_index_queue.rd_ptr_r));
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_start_offer
    always_comb begin
      if (i_rst_n && started_r) begin
        a_start_live :
        assert (u_arb.u_sources.g_queue[LOW_POSITION+core].g_start.u_low_order.u_start_queue.live_r == '0);
        a_start_offer_copy :
        assert (u_arb.u_sources.g_queue[LOW_POSITION+core].g_start.u_low_order.u_start_queue.head_sel_r ==
            (LOW_QUEUE_DEPTH'(1'b1) <<
             u_arb.u_sources.g_queue[LOW_POSITION+core].g_start.u_low_order.u_start_queue.rd_ptr_r));
      end
    end
  end

  // Every fetch and data queue has an op in flight exactly while the issue register or the
  // feedback holds one of its ops
  for (genvar queue = 0; queue < LOW_POSITION; queue++) begin : g_demand_park
    always_comb begin
      if (i_rst_n && started_r) begin
        a_demand_park :
        assert (demand_in_flight[queue] == (demand_issued[queue] || demand_answered[queue]));
        a_demand_once : assert (!(demand_issued[queue] && demand_answered[queue]));
      end
    end
  end

endmodule
