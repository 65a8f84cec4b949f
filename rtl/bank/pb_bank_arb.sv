// Bank input queues and arbiter

module pb_bank_arb
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int WAIT_CYCLES = 16,
    parameter int DATA_AGE_LIMIT = 32,
    parameter int SILENT_AGE_LIMIT = 16,
    parameter int ANSWER_AGE_LIMIT = 8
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
  localparam int CORE_QUEUES = ARB_CORE_QUEUES;
  localparam int SRC_INDEX_Q = ARB_SRC_INDEX;
  localparam int SRC_NOTICE_Q = ARB_SRC_NOTICE;
  localparam int IDLE_N = 2;
  localparam int SRC_WALK_Q = ARB_SRC_WALK;
  localparam int SRC_SNOOP_Q = ARB_SRC_SNOOP;
  localparam int SRC_MSHR_Q = ARB_SRC_MSHR;
  localparam int SRC_COH_Q = ARB_SRC_COH;
  localparam int SOURCES = ARB_SOURCES;
  localparam int URGENT_N = 3 + NUM_CORES;
  localparam int DEMAND_N = 3 * NUM_CORES + 1;
  localparam int SECOND_N = NUM_CORES + 1;
  localparam int LOW_N = NUM_CORES + 1;
  localparam int SILENT_N = 2;
  localparam int PASS_W = $clog2(DEMAND_N + 1);

  typedef logic [SOURCES-1:0] src_vec_t;

  // Queue heads and candidates
  pb_bk_op_t                        cand_op          [    SOURCES];
  src_vec_t                         cand_ready;
  logic                             head_valid       [CORE_QUEUES];
  logic                             head_aged        [CORE_QUEUES];
  logic                             head_slot        [CORE_QUEUES];
  pb_line_t                         head_line        [CORE_QUEUES];
  logic                             low_hurry        [  NUM_CORES];
  logic      [       NUM_CORES-1:0] low_slot_wait;
  logic                             low_promoted     [  NUM_CORES];
  logic                             fetch_held;
  logic                             walk_aged;
  logic                             mshr_silent;
  logic                             coh_silent;
  logic                             mshr_aged;
  logic                             coh_aged;
  logic                             coh_answer_aged;
  logic                             index_drop;
  logic                             notice_drop;
  logic      [          IDLE_N-1:0] idle_req;
  logic      [          IDLE_N-1:0] idle_grant;
  logic                             idle_any;
  logic                             idle_idx;

  // Grants
  src_vec_t                         pick_select;
  src_vec_t                         cand_resv;
  src_vec_t                         pick_onehot;
  src_vec_t                         done_vec;
  src_vec_t                         retry_vec;
  logic      [        URGENT_N-1:0] urgent_req;
  logic      [        URGENT_N-1:0] urgent_grant;
  logic                             urgent_any;
  logic      [        DEMAND_N-1:0] demand_req;
  logic      [        DEMAND_N-1:0] demand_grant;
  logic                             demand_any;
  logic      [        SECOND_N-1:0] data_req;
  logic      [        SECOND_N-1:0] data_grant;
  logic                             data_any;
  logic                             first_any;
  logic      [        SILENT_N-1:0] silent_req;
  logic      [        SILENT_N-1:0] silent_grant;
  logic                             silent_any;
  logic      [           LOW_N-1:0] low_req;
  logic      [           LOW_N-1:0] low_grant;
  logic                             low_any;
  logic                             pick;
  pb_bk_op_t                        pick_op;
  logic                             hold;
  logic                             slot_busy;
  logic                             prefetch_aged;

  logic      [$clog2(URGENT_N)-1:0] urgent_idx;
  logic      [$clog2(DEMAND_N)-1:0] demand_idx;
  logic      [$clog2(SECOND_N)-1:0] data_idx;
  logic      [$clog2(SILENT_N)-1:0] silent_idx;
  logic      [   $clog2(LOW_N)-1:0] low_idx;

  // Issue register
  logic                             issue_valid_r;
  pb_bk_op_t                        issue_r;
  src_vec_t                         issue_line_sel_r;

  // Queues and their candidate ops
  pb_bank_sources #(
      .WAIT_CYCLES     (WAIT_CYCLES),
      .DATA_AGE_LIMIT  (DATA_AGE_LIMIT),
      .SILENT_AGE_LIMIT(SILENT_AGE_LIMIT),
      .ANSWER_AGE_LIMIT(ANSWER_AGE_LIMIT)
  ) u_sources (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_fetch_valid    (i_fetch_valid),
      .o_fetch_ready    (o_fetch_ready),
      .i_fetch_req      (i_fetch_req),
      .i_data_valid     (i_data_valid),
      .o_data_ready     (o_data_ready),
      .i_data_req       (i_data_req),
      .i_data_line      (i_data_line),
      .i_low_valid      (i_low_valid),
      .o_low_ready      (o_low_ready),
      .i_low_req        (i_low_req),
      .i_low_line       (i_low_line),
      .i_index_valid    (i_index_valid),
      .i_index_req      (i_index_req),
      .i_promote_valid  (i_promote_valid),
      .i_promote        (i_promote),
      .i_walk_valid     (i_walk_valid),
      .o_walk_ready     (o_walk_ready),
      .i_walk           (i_walk),
      .i_ext_snoop_valid(i_ext_snoop_valid),
      .o_ext_snoop_ready(o_ext_snoop_ready),
      .i_ext_snoop      (i_ext_snoop),
      .i_mshr_req_valid (i_mshr_req_valid),
      .i_mshr_req       (i_mshr_req),
      .i_coh_req_valid  (i_coh_req_valid),
      .i_coh_req        (i_coh_req),
      .i_lane_room      (i_lane_room),
      .i_wake           (i_wake),
      .i_pick           (pick_onehot),
      .i_done           (done_vec),
      .i_retry          (retry_vec),
      .i_slot_busy      (slot_busy),
      .o_cand_op        (cand_op),
      .o_cand_ready     (cand_ready),
      .o_head_valid     (head_valid),
      .o_head_aged      (head_aged),
      .o_head_slot      (head_slot),
      .o_head_line      (head_line),
      .o_low_hurry      (low_hurry),
      .o_low_slot_wait  (low_slot_wait),
      .o_low_promoted   (low_promoted),
      .o_fetch_held     (fetch_held),
      .o_walk_aged      (walk_aged),
      .o_mshr_silent    (mshr_silent),
      .o_coh_silent     (coh_silent),
      .o_mshr_aged      (mshr_aged),
      .o_coh_aged       (coh_aged),
      .o_coh_answer_aged(coh_answer_aged),
      .o_index_drop     (index_drop),
      .o_notice_drop    (notice_drop)
  );

  // Sort the candidates into the classes. A promoted prefetch at the head of
  // its low queue stands in for a fetch that has already waited, so it joins
  // the urgent class. Coherence completions that answer a core share the
  // second demand tier with the young data heads until they age. MSHR offers
  // stay urgent, because the offer register would hold a demand fill behind a
  // waiting one. Offers that answer no core wait below demand until they age.
  // Fetches, aged data and low heads form the first demand tier.
  always_comb begin
    urgent_req[0] = cand_ready[SRC_MSHR_Q] && (!mshr_silent || mshr_aged);
    urgent_req[1] = cand_ready[SRC_COH_Q] && (coh_silent ? coh_aged : coh_answer_aged);
    urgent_req[2] = cand_ready[SRC_SNOOP_Q];
    silent_req[0] = cand_ready[SRC_MSHR_Q] && mshr_silent && !mshr_aged;
    silent_req[1] = cand_ready[SRC_COH_Q] && coh_silent && !coh_aged;
    data_req[NUM_CORES] = cand_ready[SRC_COH_Q] && !coh_silent && !coh_answer_aged;
    for (int core = 0; core < NUM_CORES; core++) begin
      urgent_req[3+core] = cand_ready[2*NUM_CORES+core] && low_promoted[core];
      demand_req[core] = cand_ready[core];
      demand_req[NUM_CORES+core] = cand_ready[NUM_CORES+core] && head_aged[NUM_CORES+core];
      data_req[core] = cand_ready[NUM_CORES+core] && !head_aged[NUM_CORES+core];
      demand_req[2*NUM_CORES+core] = cand_ready[2*NUM_CORES+core] && low_hurry[core] &&
          !low_promoted[core];
      low_req[core] = cand_ready[2*NUM_CORES+core] && !low_hurry[core] &&
          !(head_slot[2*NUM_CORES+core] && fetch_held);
    end
    demand_req[3*NUM_CORES] = cand_ready[SRC_WALK_Q] && walk_aged && !(slot_busy && |low_slot_wait);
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
      .N(SECOND_N)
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

  // Index updates and L1-I victim notices share the lowest class
  assign idle_req[0] = cand_ready[SRC_INDEX_Q];
  assign idle_req[1] = cand_ready[SRC_NOTICE_Q];

  pb_rr_arb #(
      .N(IDLE_N)
  ) u_idle_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (idle_req),
      .i_advance  (pick && !urgent_any && !demand_any && !silent_any && !low_any && idle_any),
      .o_grant    (idle_grant),
      .o_grant_idx(idle_idx),
      .o_any      (idle_any)
  );

  // Hold the pick while the issued op waits out a stall of the tag pipeline.
  // A slot op must not follow another into A1, which is the issued op when
  // it moves on, or the op held in A1 when the register is empty.
  assign hold = issue_valid_r && i_stall;
  assign slot_busy = (issue_valid_r && issue_r.data_slot) || (i_stall && i_slot_busy);

  // Pick the winner by class. A low or walker slot op held back for a fetch,
  // or an aged walker step held back for a low head, can leave nothing to pick
  // in a cycle with ready sources.
  assign pick = !hold && (urgent_any || demand_any || silent_any || low_any || idle_any);

  // Gate each class's grant by the classes above it. A grant implies its class
  // has a request, so the pick itself need not gate the grants. The op is
  // selected before the hold gates the pick, which keeps the takes and the
  // queue issues apart from the wide op select.
  always_comb begin
    pick_select = '0;
    pick_select[SRC_MSHR_Q] = urgent_grant[0];
    pick_select[SRC_COH_Q] = urgent_grant[1];
    pick_select[SRC_SNOOP_Q] = urgent_grant[2];
    for (int core = 0; core < NUM_CORES; core++) begin
      pick_select[2*NUM_CORES+core] = urgent_grant[3+core];
    end
    if (!urgent_any) begin
      for (int queue = 0; queue < CORE_QUEUES; queue++) begin
        pick_select[queue] = demand_grant[queue];
      end
      pick_select[SRC_WALK_Q] = demand_grant[3*NUM_CORES];
      if (!first_any) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          pick_select[NUM_CORES+core] = data_grant[core];
        end
        pick_select[SRC_COH_Q] = data_grant[NUM_CORES];
        if (!data_any) begin
          pick_select[SRC_MSHR_Q] = silent_grant[0];
          pick_select[SRC_COH_Q]  = silent_grant[1];
          if (!silent_any) begin
            for (int core = 0; core < NUM_CORES; core++) begin
              pick_select[2*NUM_CORES+core] = low_grant[core];
            end
            pick_select[SRC_WALK_Q] = low_grant[NUM_CORES];
            if (!low_any) begin
              pick_select[SRC_INDEX_Q]  = idle_grant[0];
              pick_select[SRC_NOTICE_Q] = idle_grant[1];
            end
          end
        end
      end
    end
  end

  assign pick_onehot = hold ? '0 : pick_select;

  // Select the picked op by the class-gated grants, which come last in the
  // cycle. Without a pick the op is not used.
  always_comb begin
    pick_op = '0;
    for (int source = 0; source < SOURCES; source++) begin
      pick_op = pick_op | (cand_op[source] & {$bits(pb_bk_op_t) {pick_select[source]}});
    end
  end

  assign o_mshr_req_take = pick_onehot[SRC_MSHR_Q];
  assign o_coh_req_take  = pick_onehot[SRC_COH_Q];

  // Reserve room for the answer at the pick, from each source's own beats
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      cand_resv[source] = (cand_op[source].resv_beats != '0);
    end
  end

  assign o_resv_valid = |(pick_onehot & cand_resv);

  assign o_resv.core  = pick_op.core;
  assign o_resv.lane  = pick_op.lane;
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
    match[SRC_NOTICE_Q] = (i_fb.src.kind == SRC_NOTICE);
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
    o_events.notice_drop = notice_drop;
    o_events.prefetch_aged = prefetch_aged;
  end

  // The queue heads reach the aging checker only
  logic unused_heads;

  always_comb begin
    unused_heads = 1'b0;
    for (int queue = 0; queue < CORE_QUEUES; queue++) begin
      unused_heads = unused_heads ^ head_valid[queue];
    end
  end

  // Unused indices of the round-robin cells and fields of the outcome
  logic unused_inputs;
  assign unused_inputs = ^{idle_idx, urgent_idx, demand_idx, data_idx, silent_idx, low_idx, i_fb.op,
                           i_fb.mshr, i_fb.tracker};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  // Room of the picked op's lane, as a signal so that the check samples it
  pb_lane_room_t pick_room;

  always_comb begin
    pick_room = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (pick_op.lane == pb_lane_e'(lane)) begin
        pick_room = i_lane_room[pick_op.core][lane];
      end
    end
  end

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;


  // A pick takes exactly one source, and no source is taken without a pick
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) pick ? $onehot(
      pick_onehot
  ) : (pick_onehot == '0))
  else $error("pb_bank_arb: picked sources %h do not follow the pick", pick_onehot);

  // The reservation follows the picked op
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_resv_valid == (pick && (pick_op.resv_beats != '0)))
  else $error("pb_bank_arb: reservation differs from the picked op");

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
      !pick_onehot[SRC_INDEX_Q] && !pick_onehot[SRC_NOTICE_Q] &&
      !(pick_op.src.kind == SRC_LOW && !pick_op.hurry) &&
      !(pick_onehot[SRC_MSHR_Q] && mshr_silent && !mshr_aged) &&
      !(pick_onehot[SRC_COH_Q] && coh_silent && !coh_aged))
  else $error("pb_bank_arb: a low, index or no-answer op passed a ready demand op");


  // A data head that has not aged waits for every ready fetch
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick && pick_op.src.kind == SRC_DATA && !head_aged[NUM_CORES+int'(pick_op.src.core)] |->
      !(|cand_ready[NUM_CORES-1:0]))
  else $error("pb_bank_arb: a data request went ahead of a ready fetch");

  // So does a completion that answers a core before it ages
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      pick_onehot[SRC_COH_Q] && !coh_silent && !coh_answer_aged |-> !(|cand_ready[NUM_CORES-1:0]))
  else $error("pb_bank_arb: a young completion that answers a core went ahead of a ready fetch");

  // A ready promoted low head is never passed by a fetch
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_promoted_first
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        cand_ready[2*NUM_CORES+core] && low_promoted[core] |-> !(|pick_onehot[NUM_CORES-1:0]))
    else $error("pb_bank_arb: a fetch went ahead of the promoted low head of core %0d", core);
  end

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
  logic [            PASS_W-1:0] data_passed_r  [NUM_CORES];
  logic [$clog2(URGENT_N+1)-1:0] silent_passed_r[ SILENT_N];
  logic                          silent_waiting [ SILENT_N];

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
