// Coherence owner formal harness

module pb_coh_formal
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter  int CORES  = 2,
    parameter  int LINES  = 2,
    parameter  int WAYS   = 1,
    localparam int LINE_W = $clog2(LINES)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_core_valid,
    input pb_core_t                   i_core,
    input logic          [LINE_W-1:0] i_core_line,
    input pb_bk_op_e                  i_core_op,
    input logic                       i_fill,
    input pb_fab_state_e              i_fill_state,
    input logic                       i_coh_take,
    input logic                       i_coh_decide,
    input logic                       i_ext_valid,
    input logic          [LINE_W-1:0] i_ext_line,
    input logic                       i_ext_unique,
    input logic                       i_wb_ok,
    input logic                       i_snp_ok,
    input logic                       i_ans_valid  [CORES],
    input pb_tracker_t                i_ans_tracker[CORES],
    input logic                       i_ans_inval  [CORES],
    input logic                       i_drop_valid [CORES],
    input logic          [LINE_W-1:0] i_drop_line  [CORES],
    input logic                       i_drop_icopy [CORES],
    input logic                       i_write_valid[CORES],
    input logic          [LINE_W-1:0] i_write_line [CORES]
);

  localparam int TRACKERS = TRACKERS_PER_BANK;

  // Copy of a line in one L1-D
  typedef enum logic [1:0] {
    L1_I = 2'd0,
    L1_S = 2'd1,
    L1_E = 2'd2,
    L1_M = 2'd3
  } l1_state_e;

  function automatic pb_line_addr_t line_addr(logic [LINE_W-1:0] line);
    return pb_line_addr_t'(line) << (LINE_ADDR_W - LINE_W);
  endfunction

  function automatic logic [LINE_W-1:0] line_of(pb_line_addr_t addr);
    return addr[LINE_ADDR_W-1-:LINE_W];
  endfunction

  // Directory row, of which the first ways are kept
  pb_tag_row_t                       row_r;
  pb_tag_row_t                       row;
  pb_tag_row_t                       row_new;
  pb_way_mask_t                      hit;
  pb_way_mask_t                      eligible;
  logic                              victim_valid;
  pb_way_t                           victim_way;
  logic               [  RRIP_W-1:0] victim_rrip      [ NUM_WAYS];

  // Decision of this cycle
  logic                              decide;
  pb_bk_op_t                         op;
  logic              [BOP_COH_DONE:0] op_kind;
  logic                              fb_valid;
  pb_bk_fb_t                         fb;
  logic                              mshr_alloc_valid;
  pb_bk_mshr_alloc_t                 mshr_alloc;
  logic                              mshr_merge_valid;
  pb_bk_mshr_merge_t                 mshr_merge;
  logic                              wb_done_valid;
  pb_bk_wb_done_t                    wb_done;
  logic                              trk_alloc_valid;
  pb_bk_trk_alloc_t                  trk_alloc;
  logic                              lane_push_valid;
  pb_bk_lane_push_t                  lane_push;
  logic                              snoop_push_valid;
  pb_bk_snoop_push_t                 snoop_push;
  logic                              pointer_push_valid;
  pb_bk_lane_push_t                  pointer_push;
  logic                              dcmd_valid;
  pb_bk_dcmd_t                       dcmd;
  logic                              walk_rsp_valid;
  pb_walk_rsp_t                      walk_rsp;
  pb_bank_events_t                   dec_events;
  pb_lane_room_t                     lane_room        [NUM_CORES] [NUM_LANES];

  // Coherence engine
  pb_bk_look_t                       look;
  pb_bk_trk_look_t                   trk_look;
  pb_bk_trk_info_t                   trk_info;
  logic                              snoop_rsp_valid  [NUM_CORES];
  pb_bank_snoop_rsp_t                snoop_rsp        [NUM_CORES];
  logic                              coh_req_valid;
  pb_bk_coh_req_t                    coh_req;
  logic                              coh_take;
  pb_line_t                          coh_line;
  logic                              coh_release;
  logic                              coh_err_valid;
  pb_err_report_t                    coh_err;

  // Completion taken from the trackers and not yet decided
  logic                              started_r;
  logic                              coh_flight_r;
  pb_bk_coh_req_t                    coh_flight_req_r;
  logic                              coh_now;

  // One MSHR: the miss, its victim writeback and whether a back-invalidation holds the fill
  logic                              mshr_r;
  pb_bk_mshr_alloc_t                 mshr_alloc_r;
  logic                              mshr_wait_r;
  pb_bk_mshr_look_t                  mshr_look;
  logic                              fill_now;

  // Copies held by the cores, and the snoops they still owe answers to
  l1_state_e                         l1_r             [    CORES] [    LINES];
  logic                              icopy_r          [    CORES] [    LINES];
  logic               [TRACKERS-1:0] snoop_d_r        [    CORES];
  logic               [TRACKERS-1:0] snoop_i_r        [    CORES];
  logic               [TRACKERS-1:0] snoop_shared_r   [    CORES];
  logic               [  LINE_W-1:0] trk_line_r       [ TRACKERS];

  // Answers and grants of this cycle
  logic                              answer;
  pb_core_t                          answer_core;
  logic               [  LINE_W-1:0] answer_line;
  logic                              grant_unique;

  // Build the row the decision reads
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      row[way] = '0;
      row[way].state = TS_I;
      row[way].rrip = RRIP_DISTANT;
      if (way < WAYS) begin
        row[way] = row_r[way];
      end
      hit[way] = (way < WAYS) && (row[way].state != TS_I) && (row[way].tag == pb_addr_tag(op.addr));
      eligible[way] = (way < WAYS) && !trk_look.set_ways[way] && !mshr_look.set_ways[way];
    end
  end

  pb_tag_victim u_victim (
      .i_row     (row),
      .i_eligible(eligible),
      .o_valid   (victim_valid),
      .o_way     (victim_way),
      .o_rrip    (victim_rrip)
  );

  // Pick a completion, a fill, an external snoop or a core request
  assign coh_now  = coh_flight_r && i_coh_decide;
  assign fill_now = !coh_now && mshr_r && !mshr_wait_r && i_fill;

  always_comb begin
    op = '0;
    op.data_slot = 1'b1;
    decide = 1'b1;
    if (coh_now) begin
      op.op = BOP_COH_DONE;
      op.src.kind = SRC_COH;
      op.src.core = coh_flight_req_r.op.core;
      op.core = coh_flight_req_r.op.core;
      op.addr = coh_flight_req_r.addr;
      op.way = coh_flight_req_r.way;
      op.req_op = coh_flight_req_r.op.op;
      op.tracker = coh_flight_req_r.tracker;
      op.lane = pb_bk_resp_lane(coh_flight_req_r.op.op);
      op.resv_beats = (coh_flight_req_r.kind == TK_REQUEST) ?
          pb_bk_resp_beats(coh_flight_req_r.op.op) : '0;
    end else if (fill_now) begin
      op.op = BOP_FILL;
      op.src.kind = SRC_MSHR;
      op.core = mshr_alloc_r.waiter.core;
      op.addr = mshr_alloc_r.addr;
      op.way = mshr_alloc_r.way;
      op.req_op = mshr_alloc_r.waiter.op;
      op.fab_state = i_fill_state;
      op.answer = mshr_alloc_r.answer;
      op.lane = pb_bk_resp_lane(mshr_alloc_r.waiter.op);
      op.resv_beats = mshr_alloc_r.answer ? pb_bk_resp_beats(mshr_alloc_r.waiter.op) : '0;
    end else if (i_ext_valid) begin
      op.op = i_ext_unique ? BOP_SNOOP_UNIQUE : BOP_SNOOP_SHARED;
      op.src.kind = SRC_SNOOP;
      op.addr = line_addr(i_ext_line);
    end else begin
      decide = i_core_valid;
      op.op = i_core_op;
      op.src.kind = SRC_DATA;
      op.src.core = i_core;
      op.core = i_core;
      op.addr = line_addr(i_core_line);
      op.demand = (i_core_op != BOP_PREFETCH);
      op.lane = pb_bk_resp_lane(i_core_op);
      op.resv_beats = pb_bk_resp_beats(i_core_op);
    end
  end

  // Cores ask only for what their own copies allow. An upgrade may race an invalidation
  // and arrive from a core that has lost its copy.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_core_valid) begin
      assume (int'(i_core) < CORES);
      assume (i_core_op inside {BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE,
                                BOP_WRITEBACK, BOP_PREFETCH});
      if (i_core_op inside {BOP_READ_SHARED, BOP_READ_UNIQUE}) begin
        assume (l1_r[i_core][i_core_line] == L1_I);
      end
      if (i_core_op == BOP_UPGRADE) begin
        assume (l1_r[i_core][i_core_line] inside {L1_I, L1_S});
      end
      if (i_core_op == BOP_WRITEBACK) begin
        assume (l1_r[i_core][i_core_line] == L1_M);
      end
      if (i_core_op inside {BOP_FETCH, BOP_PREFETCH}) begin
        assume (!icopy_r[i_core][i_core_line]);
      end
    end
    for (int core = 0; core < CORES; core++) begin
      if (i_ans_valid[core]) begin
        assume (int'(i_ans_tracker[core]) < TRACKERS);
        assume (i_ans_inval[core] ? snoop_i_r[core][i_ans_tracker[core]] :
                                    snoop_d_r[core][i_ans_tracker[core]]);
      end
    end
  end

  // Look up the line in the trackers and the MSHR
  always_comb begin
    look = '0;
    look.addr = op.addr;
    look.skip_tracker_valid = (op.op == BOP_COH_DONE);
    look.skip_tracker = op.tracker;
    look.skip_mshr_valid = (op.op == BOP_FILL);

    mshr_look = '0;
    mshr_look.free = !mshr_r;
    mshr_look.prefetch_ok = 1'b1;
    mshr_look.maint_ok = 1'b1;
    if (mshr_r && !(op.op == BOP_FILL)) begin
      mshr_look.on_read = (mshr_alloc_r.addr == op.addr);
      mshr_look.on_wb   = mshr_alloc_r.wb_valid && (mshr_alloc_r.wb_addr == op.addr);
    end
    mshr_look.hit = mshr_look.on_read || mshr_look.on_wb;
    if (mshr_r && mshr_alloc_r.reserve) begin
      mshr_look.set_ways[mshr_alloc_r.way] = 1'b1;
    end
  end

  pb_coh u_coh (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_look           (look),
      .o_look           (trk_look),
      .i_alloc_valid    (trk_alloc_valid),
      .i_alloc          (trk_alloc),
      .i_info_idx       (op.tracker),
      .o_info           (trk_info),
      .i_snoop_rsp_valid(snoop_rsp_valid),
      .i_snoop_rsp      (snoop_rsp),
      .o_req_valid      (coh_req_valid),
      .o_req            (coh_req),
      .i_req_take       (coh_take),
      .i_fb_valid       (fb_valid && (fb.src.kind == SRC_COH)),
      .i_fb             (fb),
      .i_line_idx       ('0),
      .o_line           (coh_line),
      .o_release        (coh_release),
      .o_err_valid      (coh_err_valid),
      .o_err            (coh_err)
  );

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_room[core][lane] = pb_lane_room_t'(LANE_DEPTH);
      end
    end
  end

  // Decode the op as the tag pipeline registers it for T2
  always_comb begin
    for (int kind = 0; kind <= int'(BOP_COH_DONE); kind++) begin
      op_kind[kind] = (op.op == pb_bk_op_e'(kind));
    end
  end

  pb_tag_decide u_decide (
      .i_valid           (decide),
      .i_op              (op),
      .i_kind            (op_kind),
      .i_tagless         (pb_bk_tagless(op.op)),
      .i_core_request    (pb_bk_is_core_op(op.op)),
      .i_read            (pb_bk_is_read(op.op)),
      .i_row             (row),
      .i_hit             (hit),
      .i_victim_valid    (victim_valid),
      .i_victim_way      (victim_way),
      .i_victim_rrip     (victim_rrip),
      .i_log_mask        ('0),
      .i_mem_fill_en     (1'b1),
      .i_mshr            (mshr_look),
      .i_trk             (trk_look),
      .i_info            (trk_info),
      .i_lane_room       (lane_room),
      .i_wb_ok           (i_wb_ok),
      .i_snp_ok          (i_snp_ok),
      .o_row             (row_new),
      .o_fb_valid        (fb_valid),
      .o_fb              (fb),
      .o_mshr_alloc_valid(mshr_alloc_valid),
      .o_mshr_alloc      (mshr_alloc),
      .o_mshr_merge_valid(mshr_merge_valid),
      .o_mshr_merge      (mshr_merge),
      .o_wb_done_valid   (wb_done_valid),
      .o_wb_done         (wb_done),
      .o_trk_alloc_valid (trk_alloc_valid),
      .o_trk_alloc       (trk_alloc),
      .o_lane_push_valid (lane_push_valid),
      .o_lane_push       (lane_push),
      .o_snoop_push_valid(snoop_push_valid),
      .o_snoop_push      (snoop_push),
      .o_pointer_push_valid(pointer_push_valid),
      .o_pointer_push    (pointer_push),
      .o_dcmd_valid      (dcmd_valid),
      .o_dcmd            (dcmd),
      .o_walk_rsp_valid  (walk_rsp_valid),
      .o_walk_rsp        (walk_rsp),
      .o_events          (dec_events)
  );

  // Take one completion at a time
  assign coh_take = i_coh_take && coh_req_valid && !coh_flight_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      coh_flight_r <= 1'b0;
    end else if (coh_take) begin
      coh_flight_r <= 1'b1;
    end else if (coh_now) begin
      coh_flight_r <= 1'b0;
    end
    if (coh_take) begin
      coh_flight_req_r <= coh_req;
    end
  end

  initial started_r = 1'b0;

  // Write the row, and hold the MSHR from its allocation to its fill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int way = 0; way < WAYS; way++) begin
        row_r[way] <= '0;
        row_r[way].state <= TS_I;
        row_r[way].rrip <= RRIP_DISTANT;
      end
      mshr_r <= 1'b0;
      mshr_wait_r <= 1'b0;
    end else begin
      if (decide) begin
        for (int way = 0; way < WAYS; way++) begin
          row_r[way] <= row_new[way];
        end
      end
      if (mshr_alloc_valid) begin
        mshr_r <= 1'b1;
        mshr_alloc_r <= mshr_alloc;
        mshr_wait_r <= mshr_alloc.wb_valid && mshr_alloc.wb_wait;
      end else if (fill_now && !fb.retry) begin
        mshr_r <= 1'b0;
      end
      if (wb_done_valid) begin
        mshr_wait_r <= 1'b0;
      end
    end
  end

  // Decode the answer to a core
  assign answer = lane_push_valid && (lane_push.beats != '0);
  assign answer_core = lane_push.core;
  assign answer_line = line_of(lane_push.addr);
  assign grant_unique = answer && (lane_push.grant == GRANT_UNIQUE);

  // Answer snoops from the copies held
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      snoop_rsp_valid[core] = 1'b0;
      snoop_rsp[core] = '0;
      if (core < CORES) begin
        snoop_rsp_valid[core] = i_ans_valid[core];
        snoop_rsp[core].core = pb_core_t'(core);
        snoop_rsp[core].tracker = i_ans_tracker[core];
        snoop_rsp[core].kind = i_ans_inval[core] ? SNP_INVALIDATE_I :
            (snoop_shared_r[core][i_ans_tracker[core]] ? SNP_SHARED : SNP_INVALIDATE_D);
        snoop_rsp[core].has_data = !i_ans_inval[core] &&
            (l1_r[core][trk_line_r[i_ans_tracker[core]]] == L1_M);
      end
    end
  end

  // Follow the copies in the cores
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        snoop_d_r[core] <= '0;
        snoop_i_r[core] <= '0;
        for (int line = 0; line < LINES; line++) begin
          l1_r[core][line] <= L1_I;
          icopy_r[core][line] <= 1'b0;
        end
      end
    end else begin
      for (int core = 0; core < CORES; core++) begin
        // Drop clean copies and write unique ones
        if (i_drop_valid[core]) begin
          if (i_drop_icopy[core]) begin
            icopy_r[core][i_drop_line[core]] <= 1'b0;
          end else if (l1_r[core][i_drop_line[core]] inside {L1_S, L1_E}) begin
            l1_r[core][i_drop_line[core]] <= L1_I;
          end
        end
        if (i_write_valid[core] && l1_r[core][i_write_line[core]] == L1_E) begin
          l1_r[core][i_write_line[core]] <= L1_M;
        end

        // Answer snoops
        if (i_ans_valid[core]) begin
          if (i_ans_inval[core]) begin
            snoop_i_r[core][i_ans_tracker[core]] <= 1'b0;
            icopy_r[core][trk_line_r[i_ans_tracker[core]]] <= 1'b0;
          end else begin
            snoop_d_r[core][i_ans_tracker[core]] <= 1'b0;
            if (!snoop_shared_r[core][i_ans_tracker[core]]) begin
              l1_r[core][trk_line_r[i_ans_tracker[core]]] <= L1_I;
            end else if (l1_r[core][trk_line_r[i_ans_tracker[core]]] != L1_I) begin
              l1_r[core][trk_line_r[i_ans_tracker[core]]] <= L1_S;
            end
          end
        end

        // Drop a written-back line
        if (decide && !fb.retry && op.op == BOP_WRITEBACK && int'(op.core) == core) begin
          l1_r[core][line_of(op.addr)] <= L1_I;
        end

        // Take the snoops sent
        if (snoop_push_valid) begin
          if (snoop_push.snoop_d[core]) begin
            snoop_d_r[core][snoop_push.tracker] <= 1'b1;
            snoop_shared_r[core][snoop_push.tracker] <= (snoop_push.snoop_d_kind == SNP_SHARED);
          end
          if (snoop_push.inv_i[core]) begin
            snoop_i_r[core][snoop_push.tracker] <= 1'b1;
          end
        end

        // Take the answers with data or a grant
        if (answer && int'(answer_core) == core) begin
          if (lane_push.kind inside {LB_FETCH_DATA, LB_PREFETCH_DATA}) begin
            icopy_r[core][answer_line] <= 1'b1;
          end else if (lane_push.grant == GRANT_UNIQUE) begin
            l1_r[core][answer_line] <= L1_E;
          end else if (lane_push.grant == GRANT_SHARED) begin
            l1_r[core][answer_line] <= L1_S;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (snoop_push_valid) begin
      trk_line_r[snoop_push.tracker] <= line_of(snoop_push.addr);
    end
  end

  // Check every line
  for (genvar line = 0; line < LINES; line++) begin : g_line
    logic          unique_held;
    logic          other_copy;
    logic          present;
    pb_tag_entry_t entry;
    logic          presence_ok;
    logic          owner_ok;

    // Find the line in the directory
    always_comb begin
      present = 1'b0;
      entry   = '0;
      for (int way = 0; way < WAYS; way++) begin
        if (row_r[way].state != TS_I && row_r[way].tag == pb_addr_tag(line_addr(line))) begin
          present = 1'b1;
          entry   = row_r[way];
        end
      end
    end

    // Compare the copies with the directory
    always_comb begin
      unique_held = 1'b0;
      other_copy = 1'b0;
      presence_ok = 1'b1;
      owner_ok = 1'b1;
      for (int core = 0; core < CORES; core++) begin
        if (l1_r[core][line] inside {L1_E, L1_M}) begin
          other_copy  = other_copy || unique_held;
          unique_held = 1'b1;
          if (!(present && entry.owner && entry.sharers == (pb_core_vec_t'(1) << core))) begin
            owner_ok = 1'b0;
          end
        end
        if (l1_r[core][line] != L1_I && !(present && entry.sharers[core])) begin
          presence_ok = 1'b0;
        end
        if (icopy_r[core][line] && !(present && (entry.l1i[core] || entry.svb[core]))) begin
          presence_ok = 1'b0;
        end
      end
      for (int core = 0; core < CORES; core++) begin
        if (unique_held && l1_r[core][line] == L1_S) begin
          other_copy = 1'b1;
        end
      end
    end

    // Allow one L1-D in E or M, and then no other L1-D copy
    a_one_owner :
    assert property (@(posedge i_clk) !i_rst_n || !other_copy);

    // Mark every copy in the presence bits, and an E or M copy with the owner flag alone
    a_presence :
    assert property (@(posedge i_clk) !i_rst_n || (presence_ok && owner_ok));

    // Grant E only while no other copy of any kind exists
    logic grant_alone;

    always_comb begin
      grant_alone = 1'b1;
      for (int core = 0; core < CORES; core++) begin
        if ((int'(answer_core) != core) && (l1_r[core][line] != L1_I)) begin
          grant_alone = 1'b0;
        end
        if (icopy_r[core][line]) begin
          grant_alone = 1'b0;
        end
      end
    end

    a_unique_alone :
    assert property (@(posedge i_clk) !i_rst_n || !(grant_unique && answer_line == line) ||
        grant_alone);
  end

endmodule
