// Bank candidate ops

module pb_bank_candidates
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input pb_lane_room_t i_lane_room[NUM_CORES][NUM_LANES],
    input logic i_head_valid[ARB_CORE_QUEUES],
    input pb_bank_req_t i_head_req[ARB_CORE_QUEUES],
    input logic i_head_self_promoted[ARB_CORE_QUEUES],
    input logic i_low_hurry[NUM_CORES],
    input pb_bank_req_t i_entries[2*NUM_CORES][FETCH_QUEUE_DEPTH],
    input logic [FETCH_QUEUE_DEPTH-1:0] i_offer[2*NUM_CORES],
    input logic i_low_room_ok[NUM_CORES],
    input logic i_low_slot[NUM_CORES],
    input logic [NUM_CORES-1:0] i_fetch_blocked,
    input logic i_index_valid,
    input pb_bank_req_t i_index_head,
    input pb_bank_req_t i_index_entries[INDEX_QUEUE_DEPTH],
    input logic [INDEX_QUEUE_DEPTH-1:0] i_index_offer,
    input logic i_notice_valid,
    input pb_core_t i_notice_core,
    input pb_line_addr_t i_notice_addr,
    input logic i_walk_valid,
    input pb_walk_req_t i_walk_head,
    input logic i_snoop_valid,
    input pb_fab_snoop_t i_snoop_head,
    input logic i_mshr_req_valid,
    input pb_bk_mshr_req_t i_mshr_req,
    input logic i_coh_req_valid,
    input pb_bk_coh_req_t i_coh_req,
    input logic i_slot_busy,
    output pb_bk_op_t o_cand_op[ARB_SOURCES],
    output logic [ARB_SOURCES-1:0] o_cand_ready,
    output logic o_head_room_ok[ARB_CORE_QUEUES],
    output logic o_head_slot[ARB_CORE_QUEUES]
);

  localparam int CORE_QUEUES = ARB_CORE_QUEUES;
  localparam int SRC_INDEX_Q = ARB_SRC_INDEX;
  localparam int SRC_WALK_Q = ARB_SRC_WALK;
  localparam int SRC_SNOOP_Q = ARB_SRC_SNOOP;
  localparam int SRC_MSHR_Q = ARB_SRC_MSHR;
  localparam int SRC_COH_Q = ARB_SRC_COH;
  localparam int SRC_NOTICE_Q = ARB_SRC_NOTICE;
  localparam int SOURCES = ARB_SOURCES;

  typedef logic [SOURCES-1:0] src_vec_t;
  typedef logic [NUM_CORES-1:0][NUM_LANES-1:0] room_vec_t;

  pb_bk_op_t cand_op[SOURCES];
  src_vec_t cand_ready;
  room_vec_t room_one;
  room_vec_t room_two;
  room_vec_t need_one[SOURCES];
  room_vec_t need_two[SOURCES];
  logic [FETCH_QUEUE_DEPTH-1:0] entry_slot[2*NUM_CORES];
  logic [INDEX_QUEUE_DEPTH-1:0] index_slot;
  logic head_room_ok[CORE_QUEUES];
  logic head_slot[CORE_QUEUES];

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

  // Lane whose room an op needs for at least the given number of beats
  function automatic room_vec_t room_need(pb_core_t core, pb_lane_e lane, pb_beats_t beats,
                                          int least);
    room_vec_t need;
    need = '0;
    for (int index = 0; index < NUM_CORES; index++) begin
      for (int lane_index = 0; lane_index < NUM_LANES; lane_index++) begin
        need[index][lane_index] = (core == pb_core_t'(index)) &&
            (lane == pb_lane_e'(lane_index)) && (int'(beats) >= least);
      end
    end
    return need;
  endfunction

  // Build an op from a core request
  function automatic pb_bk_op_t req_op(pb_bank_req_t req, pb_bk_src_e kind, pb_core_t core,
                                       logic hurry, logic promoted);
    pb_bk_op_t op;
    op = '0;
    op.op = pb_bk_op_e'({1'b0, req.op});
    op.src.kind = kind;
    op.src.core = core;
    op.core = (kind == SRC_INDEX) ? req.core : core;
    op.id = req.id;
    op.addr = req.addr;
    op.demand = req.demand || promoted;
    op.hurry = hurry;
    op.svb_hit = req.svb_hit;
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

  // Build every candidate op
  always_comb begin
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      cand_op[queue] = req_op(
        i_head_req[queue],
        pb_bk_src_e'(queue / NUM_CORES),
        pb_core_t'(queue % NUM_CORES),
        (queue >= 2 * NUM_CORES) && i_low_hurry[queue%NUM_CORES],
        i_head_self_promoted[queue]
      );
    end

    cand_op[SRC_INDEX_Q] = req_op(i_index_head, SRC_INDEX, '0, 1'b0, 1'b0);

    cand_op[SRC_NOTICE_Q] = '0;
    cand_op[SRC_NOTICE_Q].op = BOP_NOTICE;
    cand_op[SRC_NOTICE_Q].src.kind = SRC_NOTICE;
    cand_op[SRC_NOTICE_Q].src.core = i_notice_core;
    cand_op[SRC_NOTICE_Q].core = i_notice_core;
    cand_op[SRC_NOTICE_Q].addr = i_notice_addr;
    cand_op[SRC_NOTICE_Q].set = pb_addr_set(i_notice_addr);

    cand_op[SRC_WALK_Q] = '0;
    cand_op[SRC_WALK_Q].src.kind = SRC_WALK;
    cand_op[SRC_WALK_Q].set = i_walk_head.set;
    cand_op[SRC_WALK_Q].way = i_walk_head.way;
    if (i_walk_head.op == WALK_INIT) begin
      cand_op[SRC_WALK_Q].op = BOP_WALK_INIT;
    end else if (i_walk_head.op == WALK_CLEAR_WAY) begin
      cand_op[SRC_WALK_Q].op = BOP_WALK_CLEAR;
    end else begin
      cand_op[SRC_WALK_Q].op = BOP_WALK_FLUSH;
    end
    cand_op[SRC_WALK_Q].data_slot = pb_bk_needs_slot(cand_op[SRC_WALK_Q].op);

    cand_op[SRC_SNOOP_Q] = '0;
    cand_op[SRC_SNOOP_Q].op = (i_snoop_head.op == FSNP_UNIQUE) ? BOP_SNOOP_UNIQUE : BOP_SNOOP_SHARED;
    cand_op[SRC_SNOOP_Q].src.kind = SRC_SNOOP;
    cand_op[SRC_SNOOP_Q].id = REQ_ID_W'(i_snoop_head.id);
    cand_op[SRC_SNOOP_Q].addr = i_snoop_head.addr;
    cand_op[SRC_SNOOP_Q].set = pb_addr_set(i_snoop_head.addr);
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

  // Find the lane and beats that every queue head needs, not only from the
  // head. The inputs are all registers, so the head's need is then a one-hot
  // select by the queue's offer pointer, which keeps the head mux and the op
  // decode off the pick. An op answers on one lane with at most two beats.
  always_comb begin
    for (int queue = 0; queue < 2 * NUM_CORES; queue++) begin
      need_one[queue] = '0;
      need_two[queue] = '0;
      for (int entry = 0; entry < FETCH_QUEUE_DEPTH; entry++) begin
        pb_bk_op_e op;
        room_vec_t offered;
        op = pb_bk_op_e'({1'b0, i_entries[queue][entry].op});
        offered = room_vec_t'({$bits(room_vec_t) {i_offer[queue][entry]}});
        need_one[queue] = need_one[queue] |
            (offered & room_need(pb_core_t'(queue % NUM_CORES), pb_bk_resp_lane(op),
                                 pb_bk_resp_beats(op), 1));
        need_two[queue] = need_two[queue] |
            (offered & room_need(pb_core_t'(queue % NUM_CORES), pb_bk_resp_lane(op),
                                 pb_bk_resp_beats(op), 2));
        entry_slot[queue][entry] = pb_bk_needs_slot(op);
      end
      head_slot[queue] = |(i_offer[queue] & entry_slot[queue]);
    end

    // Take the low heads' room from their order blocks
    for (int core = 0; core < NUM_CORES; core++) begin
      need_one[2*NUM_CORES+core]  = '0;
      need_two[2*NUM_CORES+core]  = '0;
      head_slot[2*NUM_CORES+core] = i_low_slot[core];
    end

    need_one[SRC_INDEX_Q] = '0;
    need_two[SRC_INDEX_Q] = '0;
    for (int entry = 0; entry < INDEX_QUEUE_DEPTH; entry++) begin
      pb_bk_op_e op;
      room_vec_t offered;
      op = pb_bk_op_e'({1'b0, i_index_entries[entry].op});
      offered = room_vec_t'({$bits(room_vec_t) {i_index_offer[entry]}});
      need_one[SRC_INDEX_Q] = need_one[SRC_INDEX_Q] |
          (offered &
           room_need(i_index_entries[entry].core, pb_bk_resp_lane(op), pb_bk_resp_beats(op), 1));
      need_two[SRC_INDEX_Q] = need_two[SRC_INDEX_Q] |
          (offered &
           room_need(i_index_entries[entry].core, pb_bk_resp_lane(op), pb_bk_resp_beats(op), 2));
      index_slot[entry] = pb_bk_needs_slot(op);
    end

    for (int source = SRC_WALK_Q; source < SOURCES; source++) begin
      need_one[source] =
          room_need(cand_op[source].core, cand_op[source].lane, cand_op[source].resv_beats, 1);
      need_two[source] =
          room_need(cand_op[source].core, cand_op[source].lane, cand_op[source].resv_beats, 2);
    end
  end

  // Note the lanes with room for one and for two beats
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        room_one[core][lane] = int'(i_lane_room[core][lane]) >= 1;
        room_two[core][lane] = int'(i_lane_room[core][lane]) >= 2;
      end
    end
  end

  // Check lane room and the data slot of every candidate
  always_comb begin
    src_vec_t present;
    src_vec_t room_ok;
    src_vec_t slot;
    for (int source = 0; source < SOURCES; source++) begin
      room_ok[source] = ((need_one[source] & ~room_one) | (need_two[source] & ~room_two)) == '0;
    end
    for (int queue = 0; queue < 2 * NUM_CORES; queue++) begin
      head_room_ok[queue] = room_ok[queue];
    end
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      present[queue] = i_head_valid[queue];
      slot[queue] = head_slot[queue];
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      head_room_ok[2*NUM_CORES+core] = i_low_room_ok[core];
      room_ok[2*NUM_CORES+core] = i_low_room_ok[core];
    end
    present[SRC_INDEX_Q] = i_index_valid;
    present[SRC_WALK_Q] = i_walk_valid;
    present[SRC_SNOOP_Q] = i_snoop_valid;
    present[SRC_MSHR_Q] = i_mshr_req_valid;
    present[SRC_COH_Q] = i_coh_req_valid;
    present[SRC_NOTICE_Q] = i_notice_valid;
    slot[SRC_INDEX_Q] = |(i_index_offer & index_slot);
    for (int source = SRC_WALK_Q; source < SOURCES; source++) begin
      slot[source] = cand_op[source].data_slot;
    end
    for (int source = 0; source < SOURCES; source++) begin
      cand_ready[source] = present[source] && room_ok[source] && !(slot[source] && i_slot_busy);
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      cand_ready[core] = cand_ready[core] && !i_fetch_blocked[core];
    end
  end

  assign o_cand_op = cand_op;
  assign o_cand_ready = cand_ready;
  assign o_head_room_ok = head_room_ok;
  assign o_head_slot = head_slot;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // The entry-wise room and slot of each queue head equal those of its op.
  // The room is found as a signal, because a function in the check would read
  // the lane room after the edge.
  logic head_room_ref[CORE_QUEUES];
  logic index_ready_ref;

  always_comb begin
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      head_room_ref[queue] =
          has_room(cand_op[queue].core, cand_op[queue].lane, int'(cand_op[queue].resv_beats));
    end
    index_ready_ref = has_room(cand_op[SRC_INDEX_Q].core, cand_op[SRC_INDEX_Q].lane,
                               int'(cand_op[SRC_INDEX_Q].resv_beats)) &&
        !(cand_op[SRC_INDEX_Q].data_slot && i_slot_busy);
  end

  for (genvar queue = 0; queue < CORE_QUEUES; queue++) begin : g_head_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        i_head_valid[queue] |-> head_slot[queue] == cand_op[queue].data_slot &&
        head_room_ok[queue] == head_room_ref[queue])
    else $error("pb_bank_candidates: room or slot of queue %0d differs from its head", queue);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_index_valid |-> cand_ready[SRC_INDEX_Q] == index_ready_ref)
  else $error("pb_bank_candidates: readiness of the index head differs from its op");
`endif

endmodule
