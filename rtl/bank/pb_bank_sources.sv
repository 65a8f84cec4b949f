// Bank input queues and their candidate ops

module pb_bank_sources
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int WAIT_CYCLES = 16,
    parameter int DATA_AGE_LIMIT = 32,
    parameter int SILENT_AGE_LIMIT = 16,
    parameter int ANSWER_AGE_LIMIT = 8
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_fetch_valid    [      NUM_CORES],
    output logic                              o_fetch_ready    [      NUM_CORES],
    input  pb_bank_req_t                      i_fetch_req      [      NUM_CORES],
    input  logic                              i_data_valid     [      NUM_CORES],
    output logic                              o_data_ready     [      NUM_CORES],
    input  pb_bank_req_t                      i_data_req       [      NUM_CORES],
    input  pb_line_t                          i_data_line      [      NUM_CORES],
    input  logic                              i_low_valid      [      NUM_CORES],
    output logic                              o_low_ready      [      NUM_CORES],
    input  pb_bank_req_t                      i_low_req        [      NUM_CORES],
    input  pb_line_t                          i_low_line       [      NUM_CORES],
    input  logic                              i_index_valid,
    input  pb_bank_req_t                      i_index_req,
    input  logic                              i_promote_valid,
    input  pb_promote_t                       i_promote,
    input  logic                              i_walk_valid,
    output logic                              o_walk_ready,
    input  pb_walk_req_t                      i_walk,
    input  logic                              i_ext_snoop_valid,
    output logic                              o_ext_snoop_ready,
    input  pb_fab_snoop_t                     i_ext_snoop,
    input  logic                              i_mshr_req_valid,
    input  pb_bk_mshr_req_t                   i_mshr_req,
    input  logic                              i_coh_req_valid,
    input  pb_bk_coh_req_t                    i_coh_req,
    input  pb_lane_room_t                     i_lane_room      [      NUM_CORES][NUM_LANES],
    input  logic                              i_wake,
    input  logic            [ARB_SOURCES-1:0] i_pick,
    input  logic            [ARB_SOURCES-1:0] i_done,
    input  logic            [ARB_SOURCES-1:0] i_retry,
    input  logic                              i_slot_busy,
    output pb_bk_op_t                         o_cand_op        [    ARB_SOURCES],
    output logic            [ARB_SOURCES-1:0] o_cand_ready,
    output logic                              o_head_valid     [ARB_CORE_QUEUES],
    output logic                              o_head_aged      [ARB_CORE_QUEUES],
    output logic                              o_head_slot      [ARB_CORE_QUEUES],
    output pb_line_t                          o_head_line      [ARB_CORE_QUEUES],
    output logic                              o_low_hurry      [      NUM_CORES],
    output logic            [  NUM_CORES-1:0] o_low_slot_wait,
    output logic                              o_low_promoted   [      NUM_CORES],
    output logic                              o_fetch_held,
    output logic                              o_walk_aged,
    output logic                              o_mshr_silent,
    output logic                              o_coh_silent,
    output logic                              o_mshr_aged,
    output logic                              o_coh_aged,
    output logic                              o_coh_answer_aged,
    output logic                              o_index_drop,
    output logic                              o_notice_drop
);

  localparam int CORE_QUEUES = ARB_CORE_QUEUES;
  localparam int SRC_INDEX_Q = ARB_SRC_INDEX;
  localparam int SRC_WALK_Q = ARB_SRC_WALK;
  localparam int SRC_SNOOP_Q = ARB_SRC_SNOOP;
  localparam int SRC_MSHR_Q = ARB_SRC_MSHR;
  localparam int SRC_COH_Q = ARB_SRC_COH;
  localparam int SRC_NOTICE_Q = ARB_SRC_NOTICE;
  localparam int SOURCES = ARB_SOURCES;
  localparam int WALK_AGE_W = $clog2(AGING_LIMIT + 1);
  localparam int OFFER_AGE_LIMIT = (SILENT_AGE_LIMIT > ANSWER_AGE_LIMIT) ? SILENT_AGE_LIMIT :
      ANSWER_AGE_LIMIT;
  localparam int SILENT_AGE_W = $clog2(OFFER_AGE_LIMIT + 1);

  typedef logic [SOURCES-1:0] src_vec_t;

  // Core queue heads
  logic queue_push[CORE_QUEUES];
  pb_bank_req_t queue_req[CORE_QUEUES];
  pb_line_t queue_line[CORE_QUEUES];
  logic queue_full[CORE_QUEUES];
  logic head_valid[CORE_QUEUES];
  logic head_second[CORE_QUEUES];
  pb_bank_req_t queue_entries[CORE_QUEUES][FETCH_QUEUE_DEPTH];
  logic [FETCH_QUEUE_DEPTH-1:0] queue_live[CORE_QUEUES];
  logic [FETCH_QUEUE_DEPTH-1:0] queue_write[CORE_QUEUES];
  logic [FETCH_QUEUE_DEPTH-1:0] queue_offer[CORE_QUEUES];
  logic [FETCH_QUEUE_DEPTH-1:0] same_line_r[NUM_CORES];
  logic [NUM_CORES-1:0] push_match;
  logic [FETCH_QUEUE_DEPTH-1:0] entry_match[NUM_CORES];
  pb_bank_req_t head_req[CORE_QUEUES];
  pb_line_t head_line[CORE_QUEUES];
  pb_line_t own_line[CORE_QUEUES];
  logic head_aged[CORE_QUEUES];
  logic head_promoted[CORE_QUEUES];
  logic low_hurry[NUM_CORES];
  logic low_promoted[NUM_CORES];
  logic [NUM_CORES-1:0] low_slot_wait;
  logic [NUM_CORES-1:0] fetch_blocked;
  logic fetch_held;
  logic fetch_held_r;

  // Own outputs of each queue, which the low queues share with their start queues
  logic own_valid[CORE_QUEUES];
  pb_bank_req_t own_head[CORE_QUEUES];
  logic own_aged[CORE_QUEUES];
  logic own_promoted[CORE_QUEUES];
  logic own_head_promoted[CORE_QUEUES];
  logic own_in_flight[CORE_QUEUES];
  logic own_oldest_aged[CORE_QUEUES];
  logic own_issue[CORE_QUEUES];
  logic own_done[CORE_QUEUES];
  logic own_retry[CORE_QUEUES];
  logic head_self_promoted[CORE_QUEUES];

  // Start queues of the low class, one per core
  logic start_full[NUM_CORES];
  logic low_room_ok[NUM_CORES];
  logic low_slot[NUM_CORES];

  // Bank queue heads
  logic index_full;
  logic index_valid;
  pb_bank_req_t index_head;
  logic index_aged;
  logic index_promoted;
  logic index_second;
  pb_bank_req_t index_entries[INDEX_QUEUE_DEPTH];
  logic [INDEX_QUEUE_DEPTH-1:0] index_live_mask;
  logic [INDEX_QUEUE_DEPTH-1:0] index_write;
  logic [INDEX_QUEUE_DEPTH-1:0] index_offer;
  pb_line_t index_line;
  logic walk_full;
  logic walk_valid;
  logic [WALK_AGE_W-1:0] walk_age_r;
  logic walk_aged;
  pb_walk_req_t walk_head;
  logic snoop_full;
  logic snoop_valid;
  pb_fab_snoop_t snoop_head;

  logic index_drop;
  logic notice_valid;
  pb_core_t notice_core;
  pb_line_addr_t notice_addr;
  logic notice_drop;
  logic index_head_promoted;
  logic index_in_flight;
  logic index_oldest_aged;
  logic fetch_push[NUM_CORES];

  // Candidates
  pb_bk_op_t cand_op[SOURCES];
  src_vec_t cand_ready;
  pb_bank_req_t demand_entries[2*NUM_CORES][FETCH_QUEUE_DEPTH];
  logic [FETCH_QUEUE_DEPTH-1:0] demand_offer[2*NUM_CORES];
  logic head_room_ok[CORE_QUEUES];
  logic head_slot[CORE_QUEUES];
  src_vec_t pick_onehot;
  src_vec_t done_vec;
  src_vec_t retry_vec;
  logic slot_busy;
  logic mshr_silent;
  logic coh_silent;
  logic [SILENT_AGE_W-1:0] mshr_wait_r;
  logic [SILENT_AGE_W-1:0] coh_wait_r;
  logic mshr_aged;
  logic coh_aged;
  logic coh_answer_aged;

  // Take the pick and outcomes of the class pick
  assign pick_onehot = i_pick;
  assign done_vec = i_done;
  assign retry_vec = i_retry;
  assign slot_busy = i_slot_busy;

  // Instantiate the core queues
  for (genvar queue = 0; queue < CORE_QUEUES; queue++) begin : g_queue
    localparam int KIND = queue / NUM_CORES;
    localparam int CORE = queue % NUM_CORES;
    localparam int QUEUE_DEPTH = (KIND == 0) ? FETCH_QUEUE_DEPTH :
        (KIND == 1) ? DATA_QUEUE_DEPTH : LOW_QUEUE_DEPTH;
    localparam int QUEUE_AGE_LIMIT = (KIND == 1) ? DATA_AGE_LIMIT : AGING_LIMIT;

    if (KIND == 0) begin : g_fetch
      assign fetch_push[CORE] = i_fetch_valid[CORE] && o_fetch_ready[CORE];
      assign queue_push[queue] = fetch_push[CORE] && (i_fetch_req[CORE].op != RQ_NOTICE);
      assign queue_req[queue] = i_fetch_req[CORE];
      assign queue_line[queue] = '0;
      assign o_fetch_ready[CORE] = i_rst_n && !queue_full[queue];
    end else if (KIND == 1) begin : g_data
      assign queue_push[queue]  = i_data_valid[CORE] && o_data_ready[CORE];
      assign queue_req[queue]   = i_data_req[CORE];
      assign queue_line[queue]  = i_data_line[CORE];
      assign o_data_ready[CORE] = i_rst_n && !queue_full[queue];
    end else begin : g_low
      assign queue_push[queue] = i_low_valid[CORE] && o_low_ready[CORE] &&
          !i_low_req[CORE].stream_start;
      assign queue_req[queue] = i_low_req[CORE];
      assign queue_line[queue] = i_low_line[CORE];
      assign o_low_ready[CORE] = i_rst_n && !queue_full[queue] && !start_full[CORE];
    end

    pb_bank_req_queue #(
        .DEPTH        (QUEUE_DEPTH),
        .HAS_LINE     (KIND != 0),
        .WAIT_CYCLES  (WAIT_CYCLES),
        .HEADS        ((KIND == 0) ? 2 : 1),
        .AGE_LIMIT    (QUEUE_AGE_LIMIT),
        .ARRIVAL_LIMIT((KIND == 2) ? STREAM_PASS_LIMIT : 0)
    ) u_queue (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_push         (queue_push[queue]),
        .i_req          (queue_req[queue]),
        .i_line         (queue_line[queue]),
        .o_full         (queue_full[queue]),
        .o_head_valid   (own_valid[queue]),
        .o_head         (own_head[queue]),
        .o_head_second  (head_second[queue]),
        .o_entries      (queue_entries[queue]),
        .o_live_mask    (queue_live[queue]),
        .o_write_onehot (queue_write[queue]),
        .o_head_onehot  (queue_offer[queue]),
        .o_head_line    (own_line[queue]),
        .o_head_aged    (own_aged[queue]),
        .o_promoted     (own_promoted[queue]),
        .o_head_promoted(own_head_promoted[queue]),
        .o_in_flight    (own_in_flight[queue]),
        .o_oldest_aged  (own_oldest_aged[queue]),
        .i_issue        (own_issue[queue]),
        .i_done         (own_done[queue]),
        .i_retry        (own_retry[queue]),
        .i_wake         (i_wake),
        .i_promote_valid(i_promote_valid && (KIND == 2) && i_promote.core == pb_core_t'(CORE)),
        .i_promote_addr (i_promote.addr)
    );

    if (KIND == 2) begin : g_start
      // Order the start queue against the low queue
      pb_bank_low_order #(
          .WAIT_CYCLES(WAIT_CYCLES)
      ) u_low_order (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_push(i_low_valid[CORE] && o_low_ready[CORE] && i_low_req[CORE].stream_start),
          .i_req(i_low_req[CORE]),
          .i_wake(i_wake),
          .i_promote_valid(i_promote_valid && i_promote.core == pb_core_t'(CORE)),
          .i_promote_addr(i_promote.addr),
          .i_pick(pick_onehot[queue]),
          .i_done(done_vec[queue]),
          .i_retry(retry_vec[queue]),
          .i_prefetch_room(i_lane_room[CORE][LANE_PREFETCH]),
          .i_own_valid(own_valid[queue]),
          .i_own_head(own_head[queue]),
          .i_own_entries(queue_entries[queue]),
          .i_own_offer(queue_offer[queue]),
          .i_own_line(own_line[queue]),
          .i_own_aged(own_aged[queue]),
          .i_own_promoted(own_promoted[queue]),
          .i_own_head_promoted(own_head_promoted[queue]),
          .i_own_in_flight(own_in_flight[queue]),
          .i_own_oldest_aged(own_oldest_aged[queue]),
          .o_start_full(start_full[CORE]),
          .o_head_valid(head_valid[queue]),
          .o_head_req(head_req[queue]),
          .o_head_aged(head_aged[queue]),
          .o_head_line(head_line[queue]),
          .o_head_promoted(head_promoted[queue]),
          .o_head_self_promoted(head_self_promoted[queue]),
          .o_head_room_ok(low_room_ok[CORE]),
          .o_head_slot(low_slot[CORE]),
          .o_own_issue(own_issue[queue]),
          .o_own_done(own_done[queue]),
          .o_own_retry(own_retry[queue])
      );
    end else begin : g_own
      logic unused_own;
      assign unused_own = ^{own_head_promoted[queue], own_oldest_aged[queue]};
      assign head_valid[queue] = own_valid[queue];
      assign head_req[queue] = own_head[queue];
      assign head_aged[queue] = own_aged[queue];
      assign head_line[queue] = own_line[queue];
      assign head_promoted[queue] = own_promoted[queue];
      assign head_self_promoted[queue] = 1'b0;
      assign own_issue[queue] = pick_onehot[queue];
      assign own_done[queue] = done_vec[queue];
      assign own_retry[queue] = retry_vec[queue];
    end
  end

  // Let an aged or promoted low queue join the demand class
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_hurry
    assign low_promoted[core] = head_self_promoted[2*NUM_CORES+core];
    assign low_hurry[core] = head_aged[2*NUM_CORES+core] || head_promoted[2*NUM_CORES+core];
  end

  // Index updates drop when their queue is full
  assign index_drop = i_index_valid && (index_full || !i_rst_n);

  pb_bank_req_queue #(
      .DEPTH      (INDEX_QUEUE_DEPTH),
      .HAS_LINE   (1'b0),
      .WAIT_CYCLES(WAIT_CYCLES)
  ) u_index_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_index_valid && !index_drop),
      .i_req          (i_index_req),
      .i_line         ('0),
      .o_full         (index_full),
      .o_head_valid   (index_valid),
      .o_head         (index_head),
      .o_head_second  (index_second),
      .o_entries      (index_entries),
      .o_live_mask    (index_live_mask),
      .o_write_onehot (index_write),
      .o_head_onehot  (index_offer),
      .o_head_line    (index_line),
      .o_head_aged    (index_aged),
      .o_promoted     (index_promoted),
      .o_head_promoted(index_head_promoted),
      .o_in_flight    (index_in_flight),
      .o_oldest_aged  (index_oldest_aged),
      .i_issue        (pick_onehot[SRC_INDEX_Q]),
      .i_done         (done_vec[SRC_INDEX_Q]),
      .i_retry        (retry_vec[SRC_INDEX_Q]),
      .i_wake         (i_wake),
      .i_promote_valid(1'b0),
      .i_promote_addr ('0)
  );

  // L1-I victim notices of the fetch channels and promotions
  pb_bank_notice_queue u_notice_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fetch_push   (fetch_push),
      .i_fetch_req    (i_fetch_req),
      .i_promote_valid(i_promote_valid),
      .i_promote      (i_promote),
      .i_issue        (pick_onehot[SRC_NOTICE_Q]),
      .o_valid        (notice_valid),
      .o_core         (notice_core),
      .o_addr         (notice_addr),
      .o_drop         (notice_drop)
  );

  // Walker queue
  assign o_walk_ready = i_rst_n && !walk_full;

  pb_bank_queue #(
      .WIDTH      ($bits(pb_walk_req_t)),
      .DEPTH      (WALK_QUEUE_DEPTH),
      .WAIT_CYCLES(WAIT_CYCLES)
  ) u_walk_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_walk_valid && o_walk_ready),
      .i_data      (i_walk),
      .o_full      (walk_full),
      .o_head_valid(walk_valid),
      .o_head      (walk_head),
      .i_issue     (pick_onehot[SRC_WALK_Q]),
      .i_done      (done_vec[SRC_WALK_Q]),
      .i_retry     (retry_vec[SRC_WALK_Q]),
      .i_wake      (i_wake)
  );

  // Count how long the walker head has been ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_age_r <= '0;
    end else if (done_vec[SRC_WALK_Q]) begin
      walk_age_r <= '0;
    end else if (walk_valid && !walk_aged) begin
      walk_age_r <= walk_age_r + 1'b1;
    end
  end

  assign walk_aged = (int'(walk_age_r) >= AGING_LIMIT);

  // External snoop queue
  assign o_ext_snoop_ready = i_rst_n && !snoop_full;

  pb_bank_queue #(
      .WIDTH      ($bits(pb_fab_snoop_t)),
      .DEPTH      (EXT_SNOOP_QUEUE_DEPTH),
      .WAIT_CYCLES(WAIT_CYCLES)
  ) u_snoop_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_ext_snoop_valid && o_ext_snoop_ready),
      .i_data      (i_ext_snoop),
      .o_full      (snoop_full),
      .o_head_valid(snoop_valid),
      .o_head      (snoop_head),
      .i_issue     (pick_onehot[SRC_SNOOP_Q]),
      .i_done      (done_vec[SRC_SNOOP_Q]),
      .i_retry     (retry_vec[SRC_SNOOP_Q]),
      .i_wake      (i_wake)
  );

  // Build the candidate ops and judge their readiness
  for (genvar queue = 0; queue < 2 * NUM_CORES; queue++) begin : g_demand_entries
    assign demand_entries[queue] = queue_entries[queue];
    assign demand_offer[queue]   = queue_offer[queue];
  end

  pb_bank_candidates u_candidates (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_lane_room         (i_lane_room),
      .i_head_valid        (head_valid),
      .i_head_req          (head_req),
      .i_head_self_promoted(head_self_promoted),
      .i_low_hurry         (low_hurry),
      .i_entries           (demand_entries),
      .i_offer             (demand_offer),
      .i_low_room_ok       (low_room_ok),
      .i_low_slot          (low_slot),
      .i_fetch_blocked     (fetch_blocked),
      .i_index_valid       (index_valid),
      .i_index_head        (index_head),
      .i_index_entries     (index_entries),
      .i_index_offer       (index_offer),
      .i_notice_valid      (notice_valid),
      .i_notice_core       (notice_core),
      .i_notice_addr       (notice_addr),
      .i_walk_valid        (walk_valid),
      .i_walk_head         (walk_head),
      .i_snoop_valid       (snoop_valid),
      .i_snoop_head        (snoop_head),
      .i_mshr_req_valid    (i_mshr_req_valid),
      .i_mshr_req          (i_mshr_req),
      .i_coh_req_valid     (i_coh_req_valid),
      .i_coh_req           (i_coh_req),
      .i_slot_busy         (slot_busy),
      .o_cand_op           (cand_op),
      .o_cand_ready        (cand_ready),
      .o_head_room_ok      (head_room_ok),
      .o_head_slot         (head_slot)
  );

  // Match a line against the data requests of a core, queued or being pushed
  function automatic logic data_line_match(int core, pb_line_addr_t addr);
    logic match;
    match = i_data_valid[core] && !queue_full[NUM_CORES+core] && (i_data_req[core].addr == addr);
    for (int data = 0; data < DATA_QUEUE_DEPTH; data++) begin
      match = match || (queue_live[NUM_CORES+core][data] &&
                        (queue_entries[NUM_CORES+core][data].addr == addr));
    end
    return match;
  endfunction

  // Hold a fetch behind any data request of its own core for the same line.
  // Each fetch entry is compared a cycle ahead with every data entry live or
  // being pushed, which keeps the compare off the pick. A data request that
  // has just left still holds the fetch for that cycle. The pushes are taken
  // without the reset term of the ready, to keep the reset input off the
  // compare. A match made in reset only holds an entry that is not yet live.
  // The fetch being pushed is compared once for its core, and its valid then
  // chooses between that compare and the entry's own at the register.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      push_match[core] = data_line_match(core, i_fetch_req[core].addr);
      for (int entry = 0; entry < FETCH_QUEUE_DEPTH; entry++) begin
        entry_match[core][entry] = data_line_match(core, queue_entries[core][entry].addr);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int entry = 0; entry < FETCH_QUEUE_DEPTH; entry++) begin
        same_line_r[core][entry] <=
            (i_fetch_valid[core] && !queue_full[core] && queue_write[core][entry]) ?
            push_match[core] : entry_match[core][entry];
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      fetch_blocked[core] = |(same_line_r[core] & queue_offer[core]);
    end
  end

  // Note a fetch held back by its lane or a data request, for which the slot is
  // kept. The note is registered to keep it off the pick, so it lags a cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_held_r <= 1'b0;
    end else begin
      fetch_held_r <= 1'b0;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (head_valid[core] && !cand_ready[core]) begin
          fetch_held_r <= 1'b1;
        end
      end
    end
  end

  assign fetch_held = fetch_held_r;

  // Time the waiting offers
  assign mshr_silent = (i_mshr_req.kind == MREQ_FILL) && !i_mshr_req.answer;
  assign coh_silent = (i_coh_req.kind != TK_REQUEST);
  assign mshr_aged = (int'(mshr_wait_r) >= SILENT_AGE_LIMIT);
  assign coh_aged = (int'(coh_wait_r) >= SILENT_AGE_LIMIT);
  assign coh_answer_aged = (int'(coh_wait_r) >= ANSWER_AGE_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_mshr_req_valid || pick_onehot[SRC_MSHR_Q]) begin
      mshr_wait_r <= '0;
    end else if (int'(mshr_wait_r) < OFFER_AGE_LIMIT) begin
      mshr_wait_r <= mshr_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_coh_req_valid || pick_onehot[SRC_COH_Q]) begin
      coh_wait_r <= '0;
    end else if (int'(coh_wait_r) < OFFER_AGE_LIMIT) begin
      coh_wait_r <= coh_wait_r + 1'b1;
    end
  end

  // Note the low heads of the first tier that have lane room and need the slot.
  // While the slot is busy such a head keeps an aged walker step that needs no
  // slot from winning the round, whose pointer would otherwise pass the head.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      low_slot_wait[core] = head_valid[2*NUM_CORES+core] && low_hurry[core] && !low_promoted[core] &&
          head_slot[2*NUM_CORES+core] && head_room_ok[2*NUM_CORES+core];
    end
  end


  // Hand the candidates to the class pick
  assign o_cand_op = cand_op;
  assign o_cand_ready = cand_ready;
  assign o_head_valid = head_valid;
  assign o_head_aged = head_aged;
  assign o_head_slot = head_slot;
  assign o_head_line = head_line;
  assign o_low_hurry = low_hurry;
  assign o_low_slot_wait = low_slot_wait;
  assign o_low_promoted = low_promoted;
  assign o_fetch_held = fetch_held;
  assign o_walk_aged = walk_aged;
  assign o_mshr_silent = mshr_silent;
  assign o_coh_silent = coh_silent;
  assign o_mshr_aged = mshr_aged;
  assign o_coh_aged = coh_aged;
  assign o_coh_answer_aged = coh_answer_aged;
  assign o_index_drop = index_drop;
  assign o_notice_drop = notice_drop;

  // Unused outputs of shared cells. The queues report which head they offer
  // for the cover points only.
  logic unused_second;

  always_comb begin
    unused_second = 1'b0;
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      unused_second = unused_second ^ head_second[queue];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{index_line, index_aged, index_promoted, index_second,
                           index_live_mask, index_write, index_head_promoted, index_in_flight,
                           index_oldest_aged, done_vec[SRC_NOTICE_Q], retry_vec[SRC_NOTICE_Q]};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // A fetch never overtakes a data request of its own core for the same line
  logic [NUM_CORES-1:0] data_line_queued;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      data_line_queued[core] = 1'b0;
      for (int data = 0; data < DATA_QUEUE_DEPTH; data++) begin
        if (queue_live[NUM_CORES+core][data] &&
            queue_entries[NUM_CORES+core][data].addr == head_req[core].addr) begin
          data_line_queued[core] = 1'b1;
        end
      end
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_fetch_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        pick_onehot[core] |-> !data_line_queued[core])
    else $error("pb_bank_sources: fetch of core %0d passed a data request of its line", core);
  end

  // The low channel is taken only while both queues of its core have room
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_low_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        i_low_valid[core] && o_low_ready[core] |-> !start_full[core] &&
        !queue_full[2*NUM_CORES+core])
    else $error("pb_bank_sources: low channel of core %0d taken with a full queue", core);
  end

  // A notice is picked only while one waits
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick_onehot[SRC_NOTICE_Q] |-> notice_valid)
  else $error("pb_bank_sources: notice picked with none waiting");
`endif

endmodule
