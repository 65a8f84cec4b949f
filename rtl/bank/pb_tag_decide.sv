// Tag pipeline decision stage

module pb_tag_decide
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  logic                               i_valid,
    input  pb_bk_op_t                          i_op,
    input  logic              [BOP_COH_DONE:0] i_kind,
    input  logic                               i_tagless,
    input  logic                               i_core_request,
    input  logic                               i_read,
    input  pb_tag_row_t                        i_row,
    input  pb_way_mask_t                       i_hit,
    input  logic                               i_victim_valid,
    input  pb_way_t                            i_victim_way,
    input  logic              [    RRIP_W-1:0] i_victim_rrip       [ NUM_WAYS],
    input  pb_way_mask_t                       i_log_mask,
    input  logic                               i_mem_fill_en,
    input  pb_bk_mshr_look_t                   i_mshr,
    input  pb_bk_trk_look_t                    i_trk,
    input  pb_bk_trk_info_t                    i_info,
    input  pb_lane_room_t                      i_lane_room         [NUM_CORES][NUM_LANES],
    input  logic                               i_wb_ok,
    input  logic                               i_snp_ok,
    output pb_tag_row_t                        o_row,
    output logic                               o_fb_valid,
    output pb_bk_fb_t                          o_fb,
    output logic                               o_mshr_alloc_valid,
    output pb_bk_mshr_alloc_t                  o_mshr_alloc,
    output logic                               o_mshr_merge_valid,
    output pb_bk_mshr_merge_t                  o_mshr_merge,
    output logic                               o_wb_done_valid,
    output pb_bk_wb_done_t                     o_wb_done,
    output logic                               o_trk_alloc_valid,
    output pb_bk_trk_alloc_t                   o_trk_alloc,
    output logic                               o_lane_push_valid,
    output pb_bk_lane_push_t                   o_lane_push,
    output logic                               o_snoop_push_valid,
    output pb_bk_snoop_push_t                  o_snoop_push,
    output logic                               o_pointer_push_valid,
    output pb_bk_lane_push_t                   o_pointer_push,
    output logic                               o_dcmd_valid,
    output pb_bk_dcmd_t                        o_dcmd,
    output logic                               o_walk_rsp_valid,
    output pb_walk_rsp_t                       o_walk_rsp,
    output pb_bank_events_t                    o_events
);

  localparam pb_bank_t BANK = pb_bank_t'(BANK_ID);

  // Ops whose outcome comes from the completion unit, and those of them that
  // change the row themselves
  logic done_op;
  logic own_row_op;

  // Line and way of the operation
  logic hit;
  pb_way_t hit_way;
  pb_tag_entry_t entry;

  // Victim of a miss
  pb_tag_entry_t victim;
  logic victim_live;
  logic victim_held;
  pb_line_addr_t victim_addr;

  // Pointer of the line a completion answers
  pb_idx_ptr_t done_ptr;

  // Defaults of every command
  pb_bk_waiter_t waiter;
  pb_bk_mshr_alloc_t base_mshr_alloc;
  pb_bk_trk_alloc_t base_trk_alloc;
  pb_bk_dcmd_t base_dcmd;
  pb_walk_rsp_t base_walk_rsp;

  // Outcome of a core request or external snoop
  logic core_retry;
  logic core_answer;
  pb_lane_kind_e core_answer_kind;
  pb_beats_t core_answer_beats;
  logic core_answer_data;
  pb_grant_e core_answer_grant;
  logic core_snoop;
  pb_core_vec_t core_snoop_d;
  pb_core_vec_t core_inv_i;
  pb_snoop_kind_e core_snoop_kind;
  logic core_miss_alloc;
  pb_bk_mshr_kind_e core_miss_kind;
  pb_fab_req_op_e core_miss_op;
  pb_tag_entry_t core_entry;
  logic core_mshr_alloc_valid;
  pb_bk_mshr_alloc_t core_mshr_alloc;
  logic core_mshr_merge_valid;
  pb_bk_trk_alloc_t core_trk_alloc;
  logic core_dcmd_valid;
  pb_bk_dcmd_t core_dcmd;
  pb_bank_events_t core_events;

  // Outcome of a completion, fill or walker step
  pb_tag_row_t done_row;
  logic done_retry;
  logic done_answer;
  pb_lane_kind_e done_answer_kind;
  pb_beats_t done_answer_beats;
  logic done_answer_data;
  pb_grant_e done_answer_grant;
  logic done_snoop;
  pb_core_vec_t done_snoop_d;
  pb_core_vec_t done_inv_i;
  logic done_mshr_alloc_valid;
  pb_bk_mshr_alloc_t done_mshr_alloc;
  logic done_wb_done_valid;
  pb_bk_wb_done_t done_wb_done;
  pb_bk_trk_alloc_t done_trk_alloc;
  logic done_dcmd_valid;
  pb_bk_dcmd_t done_dcmd;
  logic done_walk_rsp_valid;
  pb_walk_rsp_t done_walk_rsp;
  logic done_writeback;
  logic done_fill;

  assign own_row_op = i_kind[BOP_FILL] || i_kind[BOP_COH_DONE] || i_kind[BOP_WALK_INIT] ||
      i_kind[BOP_WALK_CLEAR] || i_kind[BOP_WALK_FLUSH];
  assign done_op = own_row_op || i_kind[BOP_CMO_DONE];

  // Look at the hit way
  always_comb begin
    hit_way = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (i_hit[way]) begin
        hit_way = hit_way | pb_way_t'(way);
      end
    end
  end

  assign hit = (i_hit != '0);
  assign entry = i_row[hit_way];

  // Read the victim entry
  assign victim = i_row[i_victim_way];
  assign victim_live = (victim.state != TS_I);
  assign victim_held = (victim.sharers != '0) || (victim.l1i != '0) || (victim.svb != '0);
  assign victim_addr = pb_bk_line(victim.tag, i_op.set, BANK);

  assign done_ptr = i_row[i_info.way].idx_ptr;

  // Fields the decision does not need
  logic unused_looks;
  assign unused_looks = ^{i_mshr.kind, i_mshr.on_read, i_trk.idx, i_info.data_core, victim.owner,
                         victim.idx_ptr};

  // Start every command from the op's own fields
  always_comb begin
    waiter.op = i_op.op;
    waiter.src = i_op.src;
    waiter.core = i_op.core;
    waiter.id = i_op.id;
    waiter.demand = i_op.demand;
    waiter.hurry = i_op.hurry;

    base_mshr_alloc = '0;
    base_mshr_alloc.idx = i_mshr.free_idx;
    base_mshr_alloc.addr = i_op.addr;
    base_mshr_alloc.set = i_op.set;
    base_mshr_alloc.waiter = waiter;

    base_trk_alloc = '0;
    base_trk_alloc.idx = i_trk.free_idx;
    base_trk_alloc.addr = i_op.addr;
    base_trk_alloc.set = i_op.set;
    base_trk_alloc.way = hit_way;
    base_trk_alloc.data_slot = 1'b1;
    base_trk_alloc.op = i_op;

    base_dcmd = '0;
    base_dcmd.row = pb_bk_data_row(i_op.set, hit_way);
    base_dcmd.addr = i_op.addr;
    base_dcmd.core = i_op.core;
    base_dcmd.lane = i_op.lane;
    base_dcmd.mshr = i_op.mshr;
    base_dcmd.tracker = i_op.tracker;

    base_walk_rsp.status = WALK_DONE;
    base_walk_rsp.set = i_op.set;
    base_walk_rsp.way = i_op.way;
  end

  pb_tag_complete #(
      .BANK_ID(BANK_ID)
  ) u_complete (
      .i_op              (i_op),
      .i_kind            (i_kind),
      .i_row             (i_row),
      .i_info            (i_info),
      .i_mshr            (i_mshr),
      .i_trk_hit         (i_trk.hit),
      .i_trk_ways        (i_trk.set_ways),
      .i_wb_ok           (i_wb_ok),
      .i_snp_ok          (i_snp_ok),
      .i_mshr_alloc      (base_mshr_alloc),
      .i_trk_alloc       (base_trk_alloc),
      .i_dcmd            (base_dcmd),
      .i_walk_rsp        (base_walk_rsp),
      .o_row             (done_row),
      .o_retry           (done_retry),
      .o_answer          (done_answer),
      .o_answer_kind     (done_answer_kind),
      .o_answer_beats    (done_answer_beats),
      .o_answer_data     (done_answer_data),
      .o_answer_grant    (done_answer_grant),
      .o_snoop           (done_snoop),
      .o_snoop_d         (done_snoop_d),
      .o_inv_i           (done_inv_i),
      .o_mshr_alloc_valid(done_mshr_alloc_valid),
      .o_mshr_alloc      (done_mshr_alloc),
      .o_wb_done_valid   (done_wb_done_valid),
      .o_wb_done         (done_wb_done),
      .o_trk_alloc       (done_trk_alloc),
      .o_dcmd_valid      (done_dcmd_valid),
      .o_dcmd            (done_dcmd),
      .o_walk_rsp_valid  (done_walk_rsp_valid),
      .o_walk_rsp        (done_walk_rsp),
      .o_writeback       (done_writeback),
      .o_fill            (done_fill)
  );

  pb_tag_core_op #(
      .BANK_ID(BANK_ID)
  ) u_core_op (
      .i_op              (i_op),
      .i_kind            (i_kind),
      .i_tagless         (i_tagless),
      .i_core_request    (i_core_request),
      .i_read            (i_read),
      .i_row             (i_row),
      .i_hit             (i_hit),
      .i_hit_way         (hit_way),
      .i_mshr            (i_mshr),
      .i_trk             (i_trk),
      .i_mem_fill_en     (i_mem_fill_en),
      .i_log_mask        (i_log_mask),
      .i_victim_valid    (i_victim_valid),
      .i_victim_way      (i_victim_way),
      .i_wb_ok           (i_wb_ok),
      .i_snp_ok          (i_snp_ok),
      .i_mshr_alloc      (base_mshr_alloc),
      .i_trk_alloc       (base_trk_alloc),
      .i_dcmd            (base_dcmd),
      .o_retry           (core_retry),
      .o_answer          (core_answer),
      .o_answer_kind     (core_answer_kind),
      .o_answer_beats    (core_answer_beats),
      .o_answer_data     (core_answer_data),
      .o_answer_grant    (core_answer_grant),
      .o_snoop           (core_snoop),
      .o_snoop_d         (core_snoop_d),
      .o_inv_i           (core_inv_i),
      .o_snoop_kind      (core_snoop_kind),
      .o_miss_alloc      (core_miss_alloc),
      .o_miss_kind       (core_miss_kind),
      .o_miss_op         (core_miss_op),
      .o_entry           (core_entry),
      .o_mshr_alloc_valid(core_mshr_alloc_valid),
      .o_mshr_alloc      (core_mshr_alloc),
      .o_mshr_merge_valid(core_mshr_merge_valid),
      .o_trk_alloc       (core_trk_alloc),
      .o_dcmd_valid      (core_dcmd_valid),
      .o_dcmd            (core_dcmd),
      .o_events          (core_events)
  );

  // Decide
  always_comb begin
    logic retry;
    logic answer;
    pb_lane_kind_e answer_kind;
    pb_beats_t answer_beats;
    logic answer_data;
    pb_grant_e answer_grant;
    logic snoop;
    pb_core_vec_t snoop_d;
    pb_core_vec_t inv_i;
    pb_snoop_kind_e snoop_kind;
    logic snoop_room;
    logic miss_alloc;
    logic alloc_blocked;
    pb_bk_mshr_kind_e miss_kind;
    pb_fab_req_op_e miss_op;
    pb_tag_entry_t new_entry;

    retry = 1'b0;
    answer = 1'b0;
    answer_kind = LB_ACK;
    answer_beats = '0;
    answer_data = 1'b0;
    answer_grant = GRANT_NONE;
    snoop = 1'b0;
    snoop_d = '0;
    inv_i = '0;
    snoop_kind = SNP_INVALIDATE_D;
    miss_alloc = 1'b0;
    alloc_blocked = 1'b0;
    miss_kind = MK_DEMAND;
    miss_op = FREQ_READ_SHARED;
    new_entry = entry;
    snoop_room = 1'b1;

    o_row = i_row;
    o_mshr_alloc_valid = 1'b0;
    o_mshr_alloc = base_mshr_alloc;
    o_mshr_merge_valid = 1'b0;
    o_mshr_merge.idx = i_mshr.idx;
    o_mshr_merge.waiter = waiter;
    o_wb_done_valid = 1'b0;
    o_wb_done = '0;
    o_trk_alloc_valid = 1'b0;
    o_trk_alloc = base_trk_alloc;
    o_dcmd_valid = 1'b0;
    o_dcmd = base_dcmd;
    o_walk_rsp_valid = 1'b0;
    o_walk_rsp = base_walk_rsp;
    o_events = '0;

    // Take the outcome of the op's own kind
    if (done_op) begin
      o_row = done_row;
      retry = done_retry;
      answer = done_answer;
      answer_kind = done_answer_kind;
      answer_beats = done_answer_beats;
      answer_data = done_answer_data;
      answer_grant = done_answer_grant;
      snoop = done_snoop;
      snoop_d = done_snoop_d;
      inv_i = done_inv_i;
      o_mshr_alloc_valid = done_mshr_alloc_valid;
      o_mshr_alloc = done_mshr_alloc;
      o_wb_done_valid = done_wb_done_valid;
      o_wb_done = done_wb_done;
      o_trk_alloc = done_trk_alloc;
      o_dcmd_valid = done_dcmd_valid;
      o_dcmd = done_dcmd;
      o_walk_rsp_valid = done_walk_rsp_valid;
      o_walk_rsp = done_walk_rsp;
      o_events.writeback = done_writeback;
      o_events.fill = done_fill;
    end else begin
      retry = core_retry;
      answer = core_answer;
      answer_kind = core_answer_kind;
      answer_beats = core_answer_beats;
      answer_data = core_answer_data;
      answer_grant = core_answer_grant;
      snoop = core_snoop;
      snoop_d = core_snoop_d;
      inv_i = core_inv_i;
      snoop_kind = core_snoop_kind;
      miss_alloc = core_miss_alloc;
      miss_kind = core_miss_kind;
      miss_op = core_miss_op;
      new_entry = core_entry;
      o_mshr_alloc_valid = core_mshr_alloc_valid;
      o_mshr_alloc = core_mshr_alloc;
      o_mshr_merge_valid = core_mshr_merge_valid;
      o_trk_alloc = core_trk_alloc;
      o_dcmd_valid = core_dcmd_valid;
      o_dcmd = core_dcmd;
      o_events = core_events;
    end

    // Allocate a miss with its victim
    if (miss_alloc) begin
      o_mshr_alloc.kind = miss_kind;
      o_mshr_alloc.fab_send = 1'b1;
      o_mshr_alloc.fab_op = miss_op;
      o_mshr_alloc.fab_prefetch = i_kind[BOP_PREFETCH] && !i_op.hurry;
      o_mshr_alloc.fill = 1'b1;
      o_mshr_alloc.reserve = 1'b1;
      o_mshr_alloc.has_waiter = 1'b1;
      // The victim's changes are made even when no entry is free, because the
      // retry then drops them. That keeps the free entry off the row.
      alloc_blocked = !i_mshr.free || (miss_kind == MK_PREFETCH && !i_mshr.prefetch_ok);
      if (alloc_blocked) begin
        retry = 1'b1;
      end
      if (o_mshr_alloc.answer && !i_victim_valid) begin
        retry = 1'b1;
      end else begin
        o_mshr_alloc_valid = 1'b1;
        if (o_mshr_alloc.answer && victim_live) begin
          o_mshr_alloc.wb_valid = 1'b1;
          o_mshr_alloc.wb_addr  = victim_addr;
          for (int way = 0; way < NUM_WAYS; way++) begin
            o_row[way].rrip = i_victim_rrip[way];
          end
          if (victim_held) begin
            o_mshr_alloc.wb_wait = 1'b1;
            snoop = 1'b1;
            snoop_d = victim.sharers;
            inv_i = victim.l1i | victim.svb;
            snoop_kind = SNP_INVALIDATE_D;
            o_trk_alloc.kind = TK_EVICT;
            o_trk_alloc.addr = victim_addr;
            o_trk_alloc.way = i_victim_way;
            o_trk_alloc.mshr = i_mshr.free_idx;
            o_events.back_invalidate = 1'b1;
          end else begin
            o_dcmd_valid = 1'b1;
            o_dcmd.row = pb_bk_data_row(i_op.set, i_victim_way);
            o_dcmd.addr = victim_addr;
            o_dcmd.array_read = (victim.state == TS_M);
            o_dcmd.to_wb = 1'b1;
            o_dcmd.wb.txn = pb_bk_txn(BANK, i_mshr.free_idx, TXN_WRITEBACK);
            o_dcmd.wb.op = (victim.state == TS_M) ? FREQ_WRITEBACK : FREQ_EVICT;
            o_dcmd.wb.addr = victim_addr;
            o_row[i_victim_way] = pb_bk_cleared(victim.rrip);
            o_events.writeback = (victim.state == TS_M);
            retry = alloc_blocked || !i_wb_ok;
          end
        end
      end
    end

    // Start a tracker and its snoops
    for (int core = 0; core < NUM_CORES; core++) begin
      o_trk_alloc.answers[core] = pb_answer_count_t'(snoop_d[core]) +
          pb_answer_count_t'(inv_i[core]);
      if ((snoop_d[core] && int'(i_lane_room[core][LANE_DATA]) < SNOOP_ROOM_MIN) ||
          (inv_i[core] && int'(i_lane_room[core][LANE_FETCH]) < SNOOP_ROOM_MIN)) begin
        snoop_room = 1'b0;
      end
    end
    if (snoop) begin
      if (!snoop_room || (o_trk_alloc.kind == TK_EXT ? !i_trk.ext_free : !i_trk.free)) begin
        retry = 1'b1;
      end
      o_trk_alloc_valid = 1'b1;
    end
    o_snoop_push_valid = snoop;
    o_snoop_push.inv_i = inv_i;
    o_snoop_push.snoop_d = snoop_d;
    o_snoop_push.snoop_d_kind = snoop_kind;
    o_snoop_push.tracker = o_trk_alloc.idx;
    o_snoop_push.addr = o_trk_alloc.addr;

    // Answer the requester
    if (answer && answer_data && (!i_kind[BOP_LOG_READ] || i_log_mask[i_op.way])) begin
      o_dcmd_valid = 1'b1;
      o_dcmd.to_lane = 1'b1;
      o_dcmd.log_read = i_kind[BOP_LOG_READ];
      if (!(i_kind[BOP_FILL] || i_kind[BOP_COH_DONE])) begin
        o_dcmd.array_read = 1'b1;
      end
    end
    o_lane_push_valid = i_valid && (i_op.resv_beats != '0);
    o_lane_push.core = i_op.core;
    o_lane_push.lane = i_op.lane;
    o_lane_push.resv_beats = i_op.resv_beats;
    o_lane_push.beats = answer ? answer_beats : '0;
    o_lane_push.data = answer && answer_data && o_dcmd.to_lane;
    o_lane_push.kind = answer_kind;
    o_lane_push.id = i_op.id;
    o_lane_push.addr = i_op.addr;
    o_lane_push.tracker = '0;
    o_lane_push.grant = answer_grant;
    o_lane_push.idx_ptr = '0;
    if (answer_kind == LB_FETCH_DATA && i_op.demand) begin
      if (i_kind[BOP_FETCH]) begin
        o_lane_push.idx_ptr = entry.idx_ptr;
      end else if (i_kind[BOP_COH_DONE]) begin
        o_lane_push.idx_ptr = done_ptr;
      end
    end

    // Send the pointer of a demand fetch ahead on the prefetch lane when that
    // lane has the room of an unreserved push, and take it off the data
    o_pointer_push = '0;
    o_pointer_push.core = i_op.core;
    o_pointer_push.lane = LANE_PREFETCH;
    o_pointer_push.beats = pb_beats_t'(1);
    o_pointer_push.kind = LB_POINTER;
    o_pointer_push.id = i_op.id;
    o_pointer_push.addr = i_op.addr;
    o_pointer_push.idx_ptr = entry.idx_ptr;
    o_pointer_push_valid = answer && answer_kind == LB_FETCH_DATA && i_kind[BOP_FETCH] &&
        i_op.demand && entry.idx_ptr.valid &&
        int'(i_lane_room[i_op.core][LANE_PREFETCH]) >= SNOOP_ROOM_MIN;
    if (o_pointer_push_valid) begin
      o_lane_push.idx_ptr = '0;
    end
    o_lane_push.log_bad = i_kind[BOP_LOG_READ] && !i_log_mask[i_op.way];

    // Write the updated entry of a hit
    if (hit && !own_row_op && !i_tagless) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (i_hit[way]) begin
          o_row[way] = new_entry;
        end
      end
    end

    // Count the access of a core request
    o_events.access = i_core_request && !i_op.replay;

    // Undo everything of a retried op, which comes back later. Its row is
    // put back in T3, which keeps the retry off the row.
    if (retry) begin
      o_pointer_push_valid = 1'b0;
      o_mshr_alloc_valid = 1'b0;
      o_mshr_merge_valid = 1'b0;
      o_wb_done_valid = 1'b0;
      o_trk_alloc_valid = 1'b0;
      o_snoop_push_valid = 1'b0;
      o_dcmd_valid = 1'b0;
      o_walk_rsp_valid = 1'b0;
      o_lane_push.beats = '0;
      o_lane_push.data = 1'b0;
      o_events = '0;
    end

    // Leave nothing behind an idle cycle
    if (!i_valid) begin
      o_pointer_push_valid = 1'b0;
      o_mshr_alloc_valid = 1'b0;
      o_mshr_merge_valid = 1'b0;
      o_wb_done_valid = 1'b0;
      o_trk_alloc_valid = 1'b0;
      o_snoop_push_valid = 1'b0;
      o_dcmd_valid = 1'b0;
      o_walk_rsp_valid = 1'b0;
      o_events = '0;
    end

    o_fb_valid = i_valid;
    o_fb.src = i_op.src;
    o_fb.retry = retry;
    o_fb.op = i_op.op;
    o_fb.mshr = i_op.mshr;
    o_fb.tracker = i_op.tracker;
  end

endmodule
