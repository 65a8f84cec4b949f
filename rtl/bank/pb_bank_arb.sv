// Bank input queues and arbiter

module pb_bank_arb
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int WAIT_CYCLES = 16,
    parameter int DATA_AGE_LIMIT = 32,
    parameter int SILENT_AGE_LIMIT = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_fetch_valid    [NUM_CORES],
    output logic             o_fetch_ready    [NUM_CORES],
    input  pb_bank_req_t     i_fetch_req      [NUM_CORES],
    input  logic             i_data_valid     [NUM_CORES],
    output logic             o_data_ready     [NUM_CORES],
    input  pb_bank_req_t     i_data_req       [NUM_CORES],
    input  pb_line_t         i_data_line      [NUM_CORES],
    input  logic             i_low_valid      [NUM_CORES],
    output logic             o_low_ready      [NUM_CORES],
    input  pb_bank_req_t     i_low_req        [NUM_CORES],
    input  pb_line_t         i_low_line       [NUM_CORES],
    input  logic             i_index_valid,
    input  pb_bank_req_t     i_index_req,
    input  logic             i_promote_valid,
    input  pb_promote_t      i_promote,
    input  logic             i_walk_valid,
    output logic             o_walk_ready,
    input  pb_walk_req_t     i_walk,
    input  logic             i_ext_snoop_valid,
    output logic             o_ext_snoop_ready,
    input  pb_fab_snoop_t    i_ext_snoop,
    input  logic             i_mshr_req_valid,
    input  pb_bk_mshr_req_t  i_mshr_req,
    output logic             o_mshr_req_take,
    input  logic             i_coh_req_valid,
    input  pb_bk_coh_req_t   i_coh_req,
    output logic             o_coh_req_take,
    input  pb_lane_room_t    i_lane_room      [NUM_CORES][NUM_LANES],
    output logic             o_resv_valid,
    output pb_bk_lane_resv_t o_resv,
    input  logic             i_stall,
    input  logic             i_slot_busy,
    output logic             o_issue_valid,
    output pb_bk_op_t        o_issue,
    output pb_line_t         o_issue_line,
    input  logic             i_fb_valid,
    input  pb_bk_fb_t        i_fb,
    input  logic             i_wake,
    output pb_bank_events_t  o_events
);

  // Source numbering: three queues per core, then the bank sources
  localparam int CORE_QUEUES = 3 * NUM_CORES;
  localparam int SRC_INDEX_Q = CORE_QUEUES;
  localparam int SRC_WALK_Q = CORE_QUEUES + 1;
  localparam int SRC_SNOOP_Q = CORE_QUEUES + 2;
  localparam int SRC_MSHR_Q = CORE_QUEUES + 3;
  localparam int SRC_COH_Q = CORE_QUEUES + 4;
  localparam int SOURCES = CORE_QUEUES + 5;
  localparam int URGENT_N = 3;
  localparam int DEMAND_N = 3 * NUM_CORES + 1;
  localparam int WALK_AGE_W = $clog2(AGING_LIMIT + 1);
  localparam int LOW_N = NUM_CORES + 1;
  localparam int SILENT_N = 2;
  localparam int SILENT_AGE_W = $clog2(SILENT_AGE_LIMIT + 1);
  localparam int PASS_W = $clog2(DEMAND_N + 1);

  typedef logic [SOURCES-1:0] src_vec_t;

  // Core queue heads
  logic                                 queue_push       [CORE_QUEUES];
  pb_bank_req_t                         queue_req        [CORE_QUEUES];
  pb_line_t                             queue_line       [CORE_QUEUES];
  logic                                 queue_full       [CORE_QUEUES];
  logic                                 head_valid       [CORE_QUEUES];
  logic                                 head_second      [CORE_QUEUES];
  pb_bank_req_t                         queue_entries    [CORE_QUEUES][FETCH_QUEUE_DEPTH];
  logic          [FETCH_QUEUE_DEPTH-1:0] queue_live       [CORE_QUEUES];
  logic          [FETCH_QUEUE_DEPTH-1:0] queue_write      [CORE_QUEUES];
  logic          [FETCH_QUEUE_DEPTH-1:0] queue_offer      [CORE_QUEUES];
  logic          [FETCH_QUEUE_DEPTH-1:0] same_line_r      [  NUM_CORES];
  pb_bank_req_t                         head_req         [CORE_QUEUES];
  pb_line_t                             head_line        [CORE_QUEUES];
  logic                                 head_aged        [CORE_QUEUES];
  logic                                 head_promoted    [CORE_QUEUES];
  logic                                 low_hurry        [  NUM_CORES];
  logic          [       NUM_CORES-1:0] low_slot_wait;
  logic          [       NUM_CORES-1:0] fetch_blocked;
  logic                                 fetch_held;
  logic                                 fetch_held_r;

  // Bank queue heads
  logic                                 index_full;
  logic                                 index_valid;
  pb_bank_req_t                         index_head;
  logic                                 index_aged;
  logic                                 index_promoted;
  logic                                 index_second;
  pb_bank_req_t                         index_entries    [INDEX_QUEUE_DEPTH];
  logic          [INDEX_QUEUE_DEPTH-1:0] index_live_mask;
  logic          [INDEX_QUEUE_DEPTH-1:0] index_write;
  logic          [INDEX_QUEUE_DEPTH-1:0] index_offer;
  pb_line_t                             index_line;
  logic                                 walk_full;
  logic                                 walk_valid;
  logic          [      WALK_AGE_W-1:0] walk_age_r;
  logic                                 walk_aged;
  pb_walk_req_t                         walk_head;
  logic                                 snoop_full;
  logic                                 snoop_valid;
  pb_fab_snoop_t                        snoop_head;

  // Candidates and grants
  pb_bk_op_t                            cand_op          [    SOURCES];
  src_vec_t                             cand_ready;
  logic          [FETCH_QUEUE_DEPTH-1:0] entry_room_ok    [CORE_QUEUES];
  logic          [FETCH_QUEUE_DEPTH-1:0] entry_slot       [CORE_QUEUES];
  logic          [INDEX_QUEUE_DEPTH-1:0] index_room_ok;
  logic          [INDEX_QUEUE_DEPTH-1:0] index_slot;
  logic                                 head_room_ok     [CORE_QUEUES];
  logic                                 head_slot        [CORE_QUEUES];
  src_vec_t                             pick_onehot;
  src_vec_t                             done_vec;
  src_vec_t                             retry_vec;
  logic          [        URGENT_N-1:0] urgent_req;
  logic          [        URGENT_N-1:0] urgent_grant;
  logic                                 urgent_any;
  logic          [        DEMAND_N-1:0] demand_req;
  logic          [        DEMAND_N-1:0] demand_grant;
  logic                                 demand_any;
  logic          [       NUM_CORES-1:0] data_req;
  logic          [       NUM_CORES-1:0] data_grant;
  logic                                 data_any;
  logic                                 first_any;
  logic          [        SILENT_N-1:0] silent_req;
  logic          [        SILENT_N-1:0] silent_grant;
  logic                                 silent_any;
  logic                                 mshr_silent;
  logic                                 coh_silent;
  logic          [    SILENT_AGE_W-1:0] mshr_wait_r;
  logic          [    SILENT_AGE_W-1:0] coh_wait_r;
  logic                                 mshr_aged;
  logic                                 coh_aged;
  logic          [           LOW_N-1:0] low_req;
  logic          [           LOW_N-1:0] low_grant;
  logic                                 low_any;
  logic                                 pick;
  pb_bk_op_t                            pick_op;
  pb_bk_op_t                            urgent_op;
  pb_bk_op_t                            demand_op;
  pb_bk_op_t                            data_op;
  pb_bk_op_t                            silent_op;
  pb_bk_op_t                            low_op;
  logic                                 hold;
  logic                                 slot_busy;
  logic                                 index_drop;
  logic                                 prefetch_aged;

  logic          [$clog2(URGENT_N)-1:0] urgent_idx;
  logic          [$clog2(DEMAND_N)-1:0] demand_idx;
  logic          [$clog2(NUM_CORES)-1:0] data_idx;
  logic          [$clog2(SILENT_N)-1:0] silent_idx;
  logic          [   $clog2(LOW_N)-1:0] low_idx;

  // Issue register
  logic                                 issue_valid_r;
  pb_bk_op_t                            issue_r;
  src_vec_t                             issue_line_sel_r;

  // Room of one lane of a core, none for a lane code past the array
  function automatic pb_lane_room_t lane_room(pb_core_t core, pb_lane_e lane);
    pb_lane_room_t room;
    room = '0;
    for (int index = 0; index < NUM_LANES; index++) begin
      if (lane == pb_lane_e'(index)) begin
        room = i_lane_room[core][index];
      end
    end
    return room;
  endfunction

  // Room for an op's reserved beats in its lane
  function automatic logic has_room(pb_core_t core, pb_lane_e lane, int beats);
    return int'(lane_room(core, lane)) >= beats;
  endfunction

  // Build an op from a core request
  function automatic pb_bk_op_t req_op(pb_bank_req_t req, pb_bk_src_e kind, pb_core_t core,
                                       logic hurry);
    pb_bk_op_t op;
    op = '0;
    op.op = pb_bk_op_e'({1'b0, req.op});
    op.src.kind = kind;
    op.src.core = core;
    op.core = (kind == SRC_INDEX) ? req.core : core;
    op.id = req.id;
    op.addr = req.addr;
    op.demand = req.demand;
    op.hurry = hurry;
    op.log_line = req.log_line;
    op.idx_ptr = req.idx_ptr;
    if (req.op inside {RQ_LOG_READ, RQ_LOG_WRITE}) begin
      op.set = pb_log_set(req.log_line);
      op.way = pb_log_way(req.log_line);
    end else begin
      op.set = pb_addr_set(req.addr);
    end
    op.lane = pb_bk_resp_lane(op.op);
    op.resv_beats = pb_bk_resp_beats(op.op);
    op.data_slot = pb_bk_needs_slot(op.op);
    return op;
  endfunction

  // Instantiate the core queues
  for (genvar queue = 0; queue < CORE_QUEUES; queue++) begin : g_queue
    localparam int KIND = queue / NUM_CORES;
    localparam int CORE = queue % NUM_CORES;
    localparam int QUEUE_DEPTH = (KIND == 0) ? FETCH_QUEUE_DEPTH :
        (KIND == 1) ? DATA_QUEUE_DEPTH : LOW_QUEUE_DEPTH;
    localparam int QUEUE_AGE_LIMIT = (KIND == 1) ? DATA_AGE_LIMIT : AGING_LIMIT;

    if (KIND == 0) begin : g_fetch
      assign queue_push[queue] = i_fetch_valid[CORE] && o_fetch_ready[CORE];
      assign queue_req[queue] = i_fetch_req[CORE];
      assign queue_line[queue] = '0;
      assign o_fetch_ready[CORE] = i_rst_n && !queue_full[queue];
    end else if (KIND == 1) begin : g_data
      assign queue_push[queue]  = i_data_valid[CORE] && o_data_ready[CORE];
      assign queue_req[queue]   = i_data_req[CORE];
      assign queue_line[queue]  = i_data_line[CORE];
      assign o_data_ready[CORE] = i_rst_n && !queue_full[queue];
    end else begin : g_low
      assign queue_push[queue] = i_low_valid[CORE] && o_low_ready[CORE];
      assign queue_req[queue]  = i_low_req[CORE];
      assign queue_line[queue] = i_low_line[CORE];
      assign o_low_ready[CORE] = i_rst_n && !queue_full[queue];
    end

    pb_bank_req_queue #(
        .DEPTH      (QUEUE_DEPTH),
        .HAS_LINE   (KIND != 0),
        .WAIT_CYCLES(WAIT_CYCLES),
        .HEADS      ((KIND == 0) ? 2 : 1),
        .AGE_LIMIT  (QUEUE_AGE_LIMIT)
    ) u_queue (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_push         (queue_push[queue]),
        .i_req          (queue_req[queue]),
        .i_line         (queue_line[queue]),
        .o_full         (queue_full[queue]),
        .o_head_valid   (head_valid[queue]),
        .o_head         (head_req[queue]),
        .o_head_second  (head_second[queue]),
        .o_entries      (queue_entries[queue]),
        .o_live_mask    (queue_live[queue]),
        .o_write_onehot (queue_write[queue]),
        .o_head_onehot  (queue_offer[queue]),
        .o_head_line    (head_line[queue]),
        .o_head_aged    (head_aged[queue]),
        .o_promoted     (head_promoted[queue]),
        .i_issue        (pick_onehot[queue]),
        .i_done         (done_vec[queue]),
        .i_retry        (retry_vec[queue]),
        .i_wake         (i_wake),
        .i_promote_valid(i_promote_valid && (KIND == 2) && i_promote.core == pb_core_t'(CORE)),
        .i_promote_addr (i_promote.addr)
    );
  end

  // Let an aged or promoted low queue join the demand class
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_hurry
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
      .i_issue        (pick_onehot[SRC_INDEX_Q]),
      .i_done         (done_vec[SRC_INDEX_Q]),
      .i_retry        (retry_vec[SRC_INDEX_Q]),
      .i_wake         (i_wake),
      .i_promote_valid(1'b0),
      .i_promote_addr ('0)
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

  // Build every candidate op
  always_comb begin
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      cand_op[queue] = req_op(
        head_req[queue],
        pb_bk_src_e'(queue / NUM_CORES),
        pb_core_t'(queue % NUM_CORES),
        (queue >= 2 * NUM_CORES) && low_hurry[queue%NUM_CORES]
      );
    end

    cand_op[SRC_INDEX_Q] = req_op(index_head, SRC_INDEX, '0, 1'b0);

    cand_op[SRC_WALK_Q] = '0;
    cand_op[SRC_WALK_Q].src.kind = SRC_WALK;
    cand_op[SRC_WALK_Q].set = walk_head.set;
    cand_op[SRC_WALK_Q].way = walk_head.way;
    if (walk_head.op == WALK_INIT) begin
      cand_op[SRC_WALK_Q].op = BOP_WALK_INIT;
    end else if (walk_head.op == WALK_CLEAR_WAY) begin
      cand_op[SRC_WALK_Q].op = BOP_WALK_CLEAR;
    end else begin
      cand_op[SRC_WALK_Q].op = BOP_WALK_FLUSH;
    end
    cand_op[SRC_WALK_Q].data_slot = pb_bk_needs_slot(cand_op[SRC_WALK_Q].op);

    cand_op[SRC_SNOOP_Q] = '0;
    cand_op[SRC_SNOOP_Q].op = (snoop_head.op == FSNP_UNIQUE) ? BOP_SNOOP_UNIQUE : BOP_SNOOP_SHARED;
    cand_op[SRC_SNOOP_Q].src.kind = SRC_SNOOP;
    cand_op[SRC_SNOOP_Q].id = REQ_ID_W'(snoop_head.id);
    cand_op[SRC_SNOOP_Q].addr = snoop_head.addr;
    cand_op[SRC_SNOOP_Q].set = pb_addr_set(snoop_head.addr);
    cand_op[SRC_SNOOP_Q].data_slot = 1'b1;

    cand_op[SRC_MSHR_Q] = '0;
    cand_op[SRC_MSHR_Q].src.kind = SRC_MSHR;
    cand_op[SRC_MSHR_Q].src.core = i_mshr_req.waiter.core;
    cand_op[SRC_MSHR_Q].core = i_mshr_req.waiter.core;
    cand_op[SRC_MSHR_Q].id = i_mshr_req.waiter.id;
    cand_op[SRC_MSHR_Q].addr = i_mshr_req.addr;
    cand_op[SRC_MSHR_Q].set = i_mshr_req.set;
    cand_op[SRC_MSHR_Q].way = i_mshr_req.way;
    cand_op[SRC_MSHR_Q].demand = i_mshr_req.waiter.demand;
    cand_op[SRC_MSHR_Q].hurry = i_mshr_req.waiter.hurry;
    cand_op[SRC_MSHR_Q].req_op = i_mshr_req.waiter.op;
    cand_op[SRC_MSHR_Q].fab_state = i_mshr_req.fab_state;
    cand_op[SRC_MSHR_Q].answer = i_mshr_req.answer;
    cand_op[SRC_MSHR_Q].mshr = i_mshr_req.mshr;
    cand_op[SRC_MSHR_Q].lane = pb_bk_resp_lane(i_mshr_req.waiter.op);
    if (i_mshr_req.kind == MREQ_FILL) begin
      cand_op[SRC_MSHR_Q].op = BOP_FILL;
      cand_op[SRC_MSHR_Q].resv_beats = i_mshr_req.answer ? pb_bk_resp_beats(i_mshr_req.waiter.op) :
          '0;
    end else if (i_mshr_req.kind == MREQ_REPLAY) begin
      cand_op[SRC_MSHR_Q].op = i_mshr_req.waiter.op;
      cand_op[SRC_MSHR_Q].replay = 1'b1;
      cand_op[SRC_MSHR_Q].resv_beats = pb_bk_resp_beats(i_mshr_req.waiter.op);
    end else begin
      cand_op[SRC_MSHR_Q].op = BOP_CMO_DONE;
      cand_op[SRC_MSHR_Q].lane = LANE_DATA;
      cand_op[SRC_MSHR_Q].resv_beats = pb_bk_resp_beats(BOP_CMO_DONE);
    end
    cand_op[SRC_MSHR_Q].data_slot = pb_bk_needs_slot(cand_op[SRC_MSHR_Q].op);

    cand_op[SRC_COH_Q] = '0;
    cand_op[SRC_COH_Q].op = BOP_COH_DONE;
    cand_op[SRC_COH_Q].src.kind = SRC_COH;
    cand_op[SRC_COH_Q].src.core = i_coh_req.op.core;
    cand_op[SRC_COH_Q].core = i_coh_req.op.core;
    cand_op[SRC_COH_Q].id = i_coh_req.op.id;
    cand_op[SRC_COH_Q].addr = i_coh_req.addr;
    cand_op[SRC_COH_Q].set = i_coh_req.set;
    cand_op[SRC_COH_Q].way = i_coh_req.way;
    cand_op[SRC_COH_Q].demand = i_coh_req.op.demand;
    cand_op[SRC_COH_Q].req_op = i_coh_req.op.op;
    cand_op[SRC_COH_Q].tracker = i_coh_req.tracker;
    cand_op[SRC_COH_Q].mshr = i_coh_req.op.mshr;
    cand_op[SRC_COH_Q].lane = pb_bk_resp_lane(i_coh_req.op.op);
    cand_op[SRC_COH_Q].resv_beats = (i_coh_req.kind == TK_REQUEST) ?
        pb_bk_resp_beats(i_coh_req.op.op) : '0;
    cand_op[SRC_COH_Q].data_slot = i_coh_req.data_slot;
  end

  // Judge the lane room and slot need of every queued entry, not only of the
  // head. The inputs are all registers, so the head's result is then a one-hot
  // select by the queue's offer pointer, which keeps the head mux, the op decode
  // and the room compare off the pick.
  always_comb begin
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      for (int entry = 0; entry < FETCH_QUEUE_DEPTH; entry++) begin
        pb_bk_op_e op;
        op = pb_bk_op_e'({1'b0, queue_entries[queue][entry].op});
        entry_room_ok[queue][entry] = has_room(pb_core_t'(queue % NUM_CORES),
                                               pb_bk_resp_lane(op), int'(pb_bk_resp_beats(op)));
        entry_slot[queue][entry] = pb_bk_needs_slot(op);
      end
      head_room_ok[queue] = |(queue_offer[queue] & entry_room_ok[queue]);
      head_slot[queue] = |(queue_offer[queue] & entry_slot[queue]);
    end
    for (int entry = 0; entry < INDEX_QUEUE_DEPTH; entry++) begin
      pb_bk_op_e op;
      op = pb_bk_op_e'({1'b0, index_entries[entry].op});
      index_room_ok[entry] = has_room(index_entries[entry].core, pb_bk_resp_lane(op),
                                      int'(pb_bk_resp_beats(op)));
      index_slot[entry] = pb_bk_needs_slot(op);
    end
  end

  // Check lane room and the data slot of every candidate
  always_comb begin
    src_vec_t present;
    src_vec_t room_ok;
    src_vec_t slot;
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      present[queue] = head_valid[queue];
      room_ok[queue] = head_room_ok[queue];
      slot[queue] = head_slot[queue];
    end
    present[SRC_INDEX_Q] = index_valid;
    present[SRC_WALK_Q]  = walk_valid;
    present[SRC_SNOOP_Q] = snoop_valid;
    present[SRC_MSHR_Q]  = i_mshr_req_valid;
    present[SRC_COH_Q]   = i_coh_req_valid;
    room_ok[SRC_INDEX_Q] = |(index_offer & index_room_ok);
    slot[SRC_INDEX_Q] = |(index_offer & index_slot);
    for (int source = SRC_WALK_Q; source < SOURCES; source++) begin
      room_ok[source] = has_room(cand_op[source].core, cand_op[source].lane,
                                 int'(cand_op[source].resv_beats));
      slot[source] = cand_op[source].data_slot;
    end
    for (int source = 0; source < SOURCES; source++) begin
      cand_ready[source] = present[source] && room_ok[source] && !(slot[source] && slot_busy);
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      cand_ready[core] = cand_ready[core] && !fetch_blocked[core];
    end
  end

  // Hold a fetch behind any data request of its own core for the same line.
  // Each fetch entry is compared a cycle ahead with every data entry live or
  // being pushed, which keeps the compare off the pick. A data request that
  // has just left still holds the fetch for that cycle. The pushes are taken
  // without the reset term of the ready, to keep the reset input off the
  // compare. A match made in reset only holds an entry that is not yet live.
  always_ff @(posedge i_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int entry = 0; entry < FETCH_QUEUE_DEPTH; entry++) begin
        pb_line_addr_t fetch_addr;
        logic match;
        fetch_addr = (i_fetch_valid[core] && !queue_full[core] && queue_write[core][entry]) ?
            i_fetch_req[core].addr : queue_entries[core][entry].addr;
        match = i_data_valid[core] && !queue_full[NUM_CORES+core] &&
            i_data_req[core].addr == fetch_addr;
        for (int data = 0; data < DATA_QUEUE_DEPTH; data++) begin
          match = match || (queue_live[NUM_CORES+core][data] &&
                            queue_entries[NUM_CORES+core][data].addr == fetch_addr);
        end
        same_line_r[core][entry] <= match;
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

  // Time the offers that answer no core
  assign mshr_silent = (i_mshr_req.kind == MREQ_FILL) && !i_mshr_req.answer;
  assign coh_silent = (i_coh_req.kind != TK_REQUEST);
  assign mshr_aged = (int'(mshr_wait_r) >= SILENT_AGE_LIMIT);
  assign coh_aged = (int'(coh_wait_r) >= SILENT_AGE_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_mshr_req_valid || o_mshr_req_take) begin
      mshr_wait_r <= '0;
    end else if (!mshr_aged) begin
      mshr_wait_r <= mshr_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_coh_req_valid || o_coh_req_take) begin
      coh_wait_r <= '0;
    end else if (!coh_aged) begin
      coh_wait_r <= coh_wait_r + 1'b1;
    end
  end

  // Note the low heads of the first tier that have lane room and need the slot.
  // While the slot is busy such a head keeps an aged walker step that needs no
  // slot from winning the round, whose pointer would otherwise pass the head.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      low_slot_wait[core] = head_valid[2*NUM_CORES+core] && low_hurry[core] &&
          head_slot[2*NUM_CORES+core] && head_room_ok[2*NUM_CORES+core];
    end
  end

  // Sort the candidates into the classes. Offers that answer no core wait
  // below demand until they age. Fetches, aged heads and promoted low queues
  // form the first demand tier, and data heads not yet aged the second.
  always_comb begin
    urgent_req[0] = cand_ready[SRC_MSHR_Q] && (!mshr_silent || mshr_aged);
    urgent_req[1] = cand_ready[SRC_COH_Q] && (!coh_silent || coh_aged);
    urgent_req[2] = cand_ready[SRC_SNOOP_Q];
    silent_req[0] = cand_ready[SRC_MSHR_Q] && mshr_silent && !mshr_aged;
    silent_req[1] = cand_ready[SRC_COH_Q] && coh_silent && !coh_aged;
    for (int core = 0; core < NUM_CORES; core++) begin
      demand_req[core] = cand_ready[core];
      demand_req[NUM_CORES+core] = cand_ready[NUM_CORES+core] && head_aged[NUM_CORES+core];
      data_req[core] = cand_ready[NUM_CORES+core] && !head_aged[NUM_CORES+core];
      demand_req[2*NUM_CORES+core] = cand_ready[2*NUM_CORES+core] && low_hurry[core];
      low_req[core] = cand_ready[2*NUM_CORES+core] && !low_hurry[core] &&
          !(head_slot[2*NUM_CORES+core] && fetch_held);
    end
    demand_req[3*NUM_CORES] = cand_ready[SRC_WALK_Q] && walk_aged &&
        !(slot_busy && |low_slot_wait);
    low_req[NUM_CORES] = cand_ready[SRC_WALK_Q] && !walk_aged &&
        !(cand_op[SRC_WALK_Q].data_slot && fetch_held);
  end

  pb_rr_arb #(
      .N(URGENT_N)
  ) u_urgent_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (urgent_req),
      .i_advance  (pick && urgent_any),
      .o_grant    (urgent_grant),
      .o_grant_idx(urgent_idx),
      .o_any      (urgent_any)
  );

  pb_rr_arb #(
      .N(DEMAND_N)
  ) u_demand_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (demand_req),
      .i_advance  (pick && !urgent_any && first_any),
      .o_grant    (demand_grant),
      .o_grant_idx(demand_idx),
      .o_any      (first_any)
  );

  pb_rr_arb #(
      .N(NUM_CORES)
  ) u_data_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (data_req),
      .i_advance  (pick && !urgent_any && !first_any && data_any),
      .o_grant    (data_grant),
      .o_grant_idx(data_idx),
      .o_any      (data_any)
  );

  assign demand_any = first_any || data_any;

  pb_rr_arb #(
      .N(SILENT_N)
  ) u_silent_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (silent_req),
      .i_advance  (pick && !urgent_any && !demand_any && silent_any),
      .o_grant    (silent_grant),
      .o_grant_idx(silent_idx),
      .o_any      (silent_any)
  );

  pb_rr_arb #(
      .N(LOW_N)
  ) u_low_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (low_req),
      .i_advance  (pick && !urgent_any && !demand_any && !silent_any && low_any),
      .o_grant    (low_grant),
      .o_grant_idx(low_idx),
      .o_any      (low_any)
  );

  // Hold the pick while the issued op waits out a stall of the tag pipeline.
  // A slot op must not follow another into A1, which is the issued op when
  // it moves on, or the op held in A1 when the register is empty.
  assign hold = issue_valid_r && i_stall;
  assign slot_busy = (issue_valid_r && issue_r.data_slot) || (i_stall && i_slot_busy);

  // Pick the winner by class. A low or walker slot op held back for a fetch,
  // or an aged walker step held back for a low head, can leave nothing to pick
  // in a cycle with ready sources.
  assign pick = !hold && (urgent_any || demand_any || silent_any || low_any ||
                          cand_ready[SRC_INDEX_Q]);

  // Gate each class's grant by the classes above it. A grant implies its class
  // has a request, so the pick itself need not gate the grants.
  always_comb begin
    pick_onehot = '0;
    if (!hold) begin
      pick_onehot[SRC_MSHR_Q]  = urgent_grant[0];
      pick_onehot[SRC_COH_Q]   = urgent_grant[1];
      pick_onehot[SRC_SNOOP_Q] = urgent_grant[2];
      if (!urgent_any) begin
        for (int queue = 0; queue < CORE_QUEUES; queue++) begin
          pick_onehot[queue] = demand_grant[queue];
        end
        pick_onehot[SRC_WALK_Q] = demand_grant[3*NUM_CORES];
        if (!first_any) begin
          for (int core = 0; core < NUM_CORES; core++) begin
            pick_onehot[NUM_CORES+core] = data_grant[core];
          end
          if (!data_any) begin
            pick_onehot[SRC_MSHR_Q] = silent_grant[0];
            pick_onehot[SRC_COH_Q]  = silent_grant[1];
            if (!silent_any) begin
              for (int core = 0; core < NUM_CORES; core++) begin
                pick_onehot[2*NUM_CORES+core] = low_grant[core];
              end
              pick_onehot[SRC_WALK_Q] = low_grant[NUM_CORES];
              if (!low_any) begin
                pick_onehot[SRC_INDEX_Q] = cand_ready[SRC_INDEX_Q];
              end
            end
          end
        end
      end
    end
  end

  // Select each class's op by its own grant, so that the class order then
  // chooses among five ops. Without a pick the op is not used.
  always_comb begin
    urgent_op = '0;
    silent_op = '0;
    for (int offer = 0; offer < SILENT_N; offer++) begin
      if (urgent_grant[offer]) begin
        urgent_op = urgent_op | cand_op[SRC_MSHR_Q+offer];
      end
      if (silent_grant[offer]) begin
        silent_op = silent_op | cand_op[SRC_MSHR_Q+offer];
      end
    end
    if (urgent_grant[2]) begin
      urgent_op = urgent_op | cand_op[SRC_SNOOP_Q];
    end

    demand_op = demand_grant[3*NUM_CORES] ? cand_op[SRC_WALK_Q] : '0;
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      if (demand_grant[queue]) begin
        demand_op = demand_op | cand_op[queue];
      end
    end

    data_op = '0;
    low_op = low_grant[NUM_CORES] ? cand_op[SRC_WALK_Q] : '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (data_grant[core]) begin
        data_op = data_op | cand_op[NUM_CORES+core];
      end
      if (low_grant[core]) begin
        low_op = low_op | cand_op[2*NUM_CORES+core];
      end
    end
  end

  always_comb begin
    if (urgent_any) begin
      pick_op = urgent_op;
    end else if (first_any) begin
      pick_op = demand_op;
    end else if (data_any) begin
      pick_op = data_op;
    end else if (silent_any) begin
      pick_op = silent_op;
    end else if (low_any) begin
      pick_op = low_op;
    end else begin
      pick_op = cand_op[SRC_INDEX_Q];
    end
  end

  assign o_mshr_req_take = pick_onehot[SRC_MSHR_Q];
  assign o_coh_req_take = pick_onehot[SRC_COH_Q];

  // Reserve room for the answer at the pick
  assign o_resv_valid = pick && (pick_op.resv_beats != '0);
  assign o_resv.core = pick_op.core;
  assign o_resv.lane = pick_op.lane;
  assign o_resv.beats = pick_op.resv_beats;

  // Register the issued op. Its line stays at the head of its queue, which is
  // parked until the op's outcome, so only the queue is registered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      issue_line_sel_r <= '0;
    end else if (!hold) begin
      issue_valid_r <= pick;
      issue_line_sel_r <= pick_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      issue_r <= pick_op;
    end
  end

  always_comb begin
    o_issue_line = '0;
    for (int queue = NUM_CORES; queue < CORE_QUEUES; queue++) begin
      if (issue_line_sel_r[queue]) begin
        o_issue_line = o_issue_line | head_line[queue];
      end
    end
  end

  assign o_issue_valid = issue_valid_r;
  assign o_issue = issue_r;

  // Route the T2 outcome to its queue
  always_comb begin
    src_vec_t match;
    match = '0;
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      match[queue] = (i_fb.src.kind == pb_bk_src_e'(queue / NUM_CORES)) &&
          (i_fb.src.core == pb_core_t'(queue % NUM_CORES));
    end
    match[SRC_INDEX_Q] = (i_fb.src.kind == SRC_INDEX);
    match[SRC_WALK_Q] = (i_fb.src.kind == SRC_WALK);
    match[SRC_SNOOP_Q] = (i_fb.src.kind == SRC_SNOOP);
    done_vec = (i_fb_valid && !i_fb.retry) ? match : '0;
    retry_vec = (i_fb_valid && i_fb.retry) ? match : '0;
  end

  // Count aged prefetch service
  always_comb begin
    prefetch_aged = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (pick_onehot[2*NUM_CORES+core] && head_aged[2*NUM_CORES+core]) begin
        prefetch_aged = 1'b1;
      end
    end
  end

  always_comb begin
    o_events = '0;
    o_events.index_drop = index_drop;
    o_events.prefetch_aged = prefetch_aged;
  end

  // Unused inputs and outputs of shared cells. The queues report which head
  // they offer for the cover points only.
  logic unused_second;

  always_comb begin
    unused_second = 1'b0;
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      unused_second = unused_second ^ head_second[queue];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{index_line, index_aged, index_promoted, index_second,
                           index_live_mask, index_write,
                           urgent_idx, demand_idx, data_idx, silent_idx, low_idx, i_fb.op,
                           i_fb.mshr, i_fb.tracker};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  // Room of the picked op's lane, as a signal so that the check samples it
  pb_lane_room_t pick_room;
  assign pick_room = lane_room(pick_op.core, pick_op.lane);

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // The entry-wise room and slot of each queue head equal those of its op.
  // The room is found as a signal, because a function in the check would read
  // the lane room after the edge.
  logic head_room_ref [CORE_QUEUES];
  logic index_ready_ref;

  always_comb begin
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      head_room_ref[queue] = has_room(cand_op[queue].core, cand_op[queue].lane,
                                      int'(cand_op[queue].resv_beats));
    end
    index_ready_ref = has_room(cand_op[SRC_INDEX_Q].core, cand_op[SRC_INDEX_Q].lane,
                               int'(cand_op[SRC_INDEX_Q].resv_beats)) &&
        !(cand_op[SRC_INDEX_Q].data_slot && slot_busy);
  end

  for (genvar queue = 0; queue < CORE_QUEUES; queue++) begin : g_head_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        head_valid[queue] |-> head_slot[queue] == cand_op[queue].data_slot &&
        head_room_ok[queue] == head_room_ref[queue])
    else $error("pb_bank_arb: room or slot of queue %0d differs from its head", queue);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      index_valid |-> cand_ready[SRC_INDEX_Q] == index_ready_ref)
  else $error("pb_bank_arb: readiness of the index head differs from its op");

  // The op taken by class is the op of the picked source
  pb_bk_op_t onehot_op;

  always_comb begin
    onehot_op = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (pick_onehot[source]) begin
        onehot_op = onehot_op | cand_op[source];
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick |-> pick_op == onehot_op)
  else $error("pb_bank_arb: op taken by class differs from the picked source");

  // One winner at most
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(pick_onehot))
  else $error("pb_bank_arb: more than one source picked");

  // Pick only with room and a free data slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick |-> int'(pick_room) >= int'(pick_op.resv_beats))
  else $error("pb_bank_arb: pick without lane room");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick && pick_op.data_slot |-> !slot_busy)
  else $error("pb_bank_arb: slot op picked behind another slot op");

  // Slot ops are never side by side in the issue register and A1
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      !(issue_valid_r && issue_r.data_slot && i_slot_busy))
  else $error("pb_bank_arb: slot ops in the issue register and A1 together");

  // The issued op and its line hold through a stall
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) hold |-> !pick)
  else $error("pb_bank_arb: pick while the issued op is held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      hold |=> o_issue_valid && $stable(
      o_issue
  ) && $stable(
      o_issue_line
  ))
  else $error("pb_bank_arb: issued op changed during a stall");

  // Demand is never passed over for a lower class
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick && demand_any |-> !(pick_onehot[SRC_WALK_Q] && !walk_aged) &&
      !pick_onehot[SRC_INDEX_Q] &&
      !(pick_op.src.kind == SRC_LOW && !pick_op.hurry) &&
      !(pick_onehot[SRC_MSHR_Q] && mshr_silent && !mshr_aged) &&
      !(pick_onehot[SRC_COH_Q] && coh_silent && !coh_aged))
  else $error("pb_bank_arb: a low, index or no-answer op passed a ready demand op");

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
    else $error("pb_bank_arb: fetch of core %0d passed a data request of its line", core);
  end

  // A data head that has not aged waits for every ready fetch
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick && pick_op.src.kind == SRC_DATA && !head_aged[NUM_CORES+int'(pick_op.src.core)] |->
      !(|cand_ready[NUM_CORES-1:0]))
  else $error("pb_bank_arb: a data request went ahead of a ready fetch");

  // A low or walker slot op never takes the slot that a held fetch waits for
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick && pick_op.data_slot && !pick_op.hurry &&
      (pick_op.src.kind == SRC_LOW || (pick_onehot[SRC_WALK_Q] && !walk_aged)) |-> !fetch_held)
  else $error("pb_bank_arb: a low slot op took the slot of a held fetch");

  // An aged walker step never takes the round while a first-tier low head
  // waits only for the slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick_onehot[SRC_WALK_Q] && walk_aged |-> !(slot_busy && |low_slot_wait))
  else $error("pb_bank_arb: an aged walker step passed a low head waiting for the slot");

  // Age bounds: an aged data head, and an aged offer that answers no core,
  // are passed over at most by one round of their class
  logic [PASS_W-1:0] data_passed_r  [NUM_CORES];
  logic [       1:0] silent_passed_r[ SILENT_N];
  logic              silent_waiting [ SILENT_N];

  assign silent_waiting[0] = cand_ready[SRC_MSHR_Q] && mshr_silent && mshr_aged;
  assign silent_waiting[1] = cand_ready[SRC_COH_Q] && coh_silent && coh_aged;

  always_ff @(posedge i_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!i_rst_n || !demand_req[NUM_CORES+core] || pick_onehot[NUM_CORES+core]) begin
        data_passed_r[core] <= '0;
      end else if (pick && !urgent_any && first_any) begin
        data_passed_r[core] <= data_passed_r[core] + 1'b1;
      end
    end
    for (int offer = 0; offer < SILENT_N; offer++) begin
      if (!i_rst_n || !silent_waiting[offer] || pick_onehot[SRC_MSHR_Q+offer]) begin
        silent_passed_r[offer] <= '0;
      end else if (pick && urgent_any) begin
        silent_passed_r[offer] <= silent_passed_r[offer] + 1'b1;
      end
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_data_age
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        demand_req[NUM_CORES+core] && pick && !urgent_any && first_any &&
        !pick_onehot[NUM_CORES+core] |-> int'(data_passed_r[core]) < DEMAND_N - 1)
    else $error("pb_bank_arb: aged data head of core %0d passed over a full round", core);
  end

  for (genvar offer = 0; offer < SILENT_N; offer++) begin : g_silent_age
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        silent_waiting[offer] && pick && urgent_any && !pick_onehot[SRC_MSHR_Q+offer] |->
        int'(silent_passed_r[offer]) < URGENT_N - 1)
    else $error("pb_bank_arb: aged offer %0d that answers no core passed over a full round", offer);
  end
`endif

endmodule
