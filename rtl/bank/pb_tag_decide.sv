// Tag pipeline decision stage

module pb_tag_decide
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  logic                    i_valid,
    input  pb_bk_op_t               i_op,
    input  pb_tag_row_t             i_row,
    input  pb_way_mask_t            i_hit,
    input  pb_way_mask_t            i_way_mask,
    input  logic              [1:0] i_log_ways,
    input  logic                    i_log_pending,
    input  logic                    i_mem_fill_en,
    input  pb_bk_mshr_look_t        i_mshr,
    input  pb_bk_trk_look_t         i_trk,
    input  pb_bk_trk_info_t         i_info,
    input  pb_lane_room_t           i_lane_room       [NUM_CORES][NUM_LANES],
    input  logic                    i_wb_ok,
    input  logic                    i_snp_ok,
    output pb_tag_row_t             o_row,
    output logic                    o_fb_valid,
    output pb_bk_fb_t               o_fb,
    output logic                    o_mshr_alloc_valid,
    output pb_bk_mshr_alloc_t       o_mshr_alloc,
    output logic                    o_mshr_merge_valid,
    output pb_bk_mshr_merge_t       o_mshr_merge,
    output logic                    o_wb_done_valid,
    output pb_bk_wb_done_t          o_wb_done,
    output logic                    o_trk_alloc_valid,
    output pb_bk_trk_alloc_t        o_trk_alloc,
    output logic                    o_lane_push_valid,
    output pb_bk_lane_push_t        o_lane_push,
    output logic                    o_snoop_push_valid,
    output pb_bk_snoop_push_t       o_snoop_push,
    output logic                    o_dcmd_valid,
    output pb_bk_dcmd_t             o_dcmd,
    output logic                    o_walk_rsp_valid,
    output pb_walk_rsp_t            o_walk_rsp,
    output pb_bank_events_t         o_events,
    output logic                    o_mask_error
);

  localparam pb_bank_t BANK = pb_bank_t'(BANK_ID);

  // Line, way and presence of the operation
  pb_tag_t tag;
  logic hit;
  pb_way_t hit_way;
  pb_tag_entry_t entry;
  pb_core_vec_t self;
  pb_core_vec_t others;
  logic owned;
  logic foreign_owner;
  logic any_copy;
  logic only_self;
  logic dirty_line;
  logic flush_dirty;
  logic wb_pending;
  logic snoop_dirty;

  // Allocation masks and the victim
  pb_way_mask_t log_mask;
  pb_way_mask_t pending_mask;
  pb_way_mask_t allowed;
  pb_way_mask_t eligible;
  logic mask_empty;
  logic victim_valid;
  pb_way_t victim_way;
  logic [RRIP_W-1:0] victim_rrip[NUM_WAYS];
  pb_tag_entry_t victim;
  logic victim_live;
  logic victim_held;
  pb_line_addr_t victim_addr;

  // Entry of the way named by the op
  pb_tag_entry_t way_entry;

  // Pointer of the line a completion answers
  pb_idx_ptr_t done_ptr;

  // Defaults and the results of completions and walker steps
  pb_bk_waiter_t waiter;
  pb_bk_mshr_alloc_t base_mshr_alloc;
  pb_bk_trk_alloc_t base_trk_alloc;
  pb_bk_dcmd_t base_dcmd;
  pb_walk_rsp_t base_walk_rsp;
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

  function automatic logic is_read(pb_bk_op_e op);
    return op inside {BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE, BOP_PREFETCH};
  endfunction

  function automatic logic is_core_op(pb_bk_op_e op);
    return op inside {BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE, BOP_WRITEBACK,
                      BOP_CBO_CLEAN, BOP_CBO_FLUSH, BOP_CBO_INVAL, BOP_PREFETCH};
  endfunction

  function automatic pb_fab_req_op_e cmo_op(pb_bk_op_e op);
    if (op == BOP_CBO_CLEAN) return FREQ_CLEAN_SHARED;
    if (op == BOP_CBO_FLUSH) return FREQ_CLEAN_INVALID;
    return FREQ_MAKE_INVALID;
  endfunction

  function automatic pb_tag_state_e granted_state(pb_fab_state_e state);
    if (state == FST_UNIQUE_DIRTY) return TS_M;
    if (state == FST_UNIQUE) return TS_E;
    return TS_S;
  endfunction

  // Look at the hit way
  always_comb begin
    hit_way = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (i_hit[way]) begin
        hit_way = hit_way | pb_way_t'(way);
      end
    end
  end

  assign tag = pb_addr_tag(i_op.addr);
  assign hit = (i_hit != '0);
  assign entry = i_row[hit_way];
  assign self = pb_core_vec_t'(1) << i_op.core;
  assign others = entry.sharers & ~self;
  assign owned = entry.owner && (entry.sharers != '0);
  assign foreign_owner = entry.owner && (others != '0);
  assign any_copy = (entry.sharers != '0) || (entry.l1i != '0) || (entry.svb != '0);
  assign only_self = (others == '0) && (entry.l1i == '0) && (entry.svb == '0);
  assign dirty_line = (entry.state == TS_M);

  // Write back a flushed line only when modified and not under cbo.inval,
  // which discards the data and leaves an Evict for the home
  assign flush_dirty = dirty_line && (i_op.op != BOP_CBO_INVAL);

  // Count a line still on its way to memory as dirty for a snoop, because
  // the array holds the only copy that the home can take now
  assign snoop_dirty = dirty_line || wb_pending;
  assign wb_pending = i_mshr.hit && i_mshr.on_wb;

  // Mask the ways a miss may take
  always_comb begin
    log_mask = '0;
    pending_mask = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (way >= NUM_WAYS - int'(i_log_ways)) begin
        log_mask[way] = 1'b1;
      end
      if (i_log_pending && way == NUM_WAYS - 1 - int'(i_log_ways)) begin
        pending_mask[way] = 1'b1;
      end
    end
    allowed = i_way_mask & ~log_mask & ~pending_mask;
    mask_empty = (allowed == '0);
    if (mask_empty) begin
      allowed = ~log_mask & ~pending_mask;
    end
    eligible = allowed & ~i_mshr.set_ways & ~i_mshr.ack_ways & ~i_trk.set_ways;
  end

  pb_tag_victim u_victim (
      .i_row     (i_row),
      .i_eligible(eligible),
      .o_valid   (victim_valid),
      .o_way     (victim_way),
      .o_rrip    (victim_rrip)
  );

  assign victim = i_row[victim_way];
  assign victim_live = (victim.state != TS_I);
  assign victim_held = (victim.sharers != '0) || (victim.l1i != '0) || (victim.svb != '0);
  assign victim_addr = pb_bk_line(victim.tag, i_op.set, BANK);

  assign done_ptr = i_row[i_info.way].idx_ptr;
  assign way_entry = i_row[i_op.way];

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
      .i_row             (i_row),
      .i_info            (i_info),
      .i_mshr            (i_mshr),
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
      .o_writeback       (done_writeback)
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
    o_mask_error = 1'b0;

    // Wait behind a tracker on the line
    if (i_trk.hit && !pb_bk_tagless(
            i_op.op
        ) && !(i_op.op inside {BOP_INDEX_UPDATE, BOP_WALK_INIT, BOP_WALK_CLEAR, BOP_WALK_FLUSH,
                               BOP_COH_DONE})) begin
      retry = 1'b1;

      // Wait until a read of the line has sent its CompAck, because the home
      // takes nothing else on the line before that
    end else if (i_mshr.ack_wait && is_core_op(i_op.op)) begin
      retry = 1'b1;

      // Merge reads into a live MSHR, park everything else behind it
    end else if (i_mshr.hit && is_core_op(i_op.op)) begin
      if (is_read(i_op.op) && i_mshr.can_merge) begin
        o_mshr_merge_valid = 1'b1;
        o_events.miss = !i_op.replay;
      end else begin
        retry = 1'b1;
      end

    end else if (i_op.op inside {BOP_FETCH, BOP_READ_SHARED, BOP_PREFETCH} && hit) begin
      if (i_op.op == BOP_PREFETCH && owned) begin
        answer = 1'b1;
        answer_kind = LB_PREFETCH_DROP;
        answer_beats = pb_beats_t'(1);
        o_events.prefetch_drop = 1'b1;
      end else if ((i_op.op == BOP_FETCH && owned) ||
                   (i_op.op == BOP_READ_SHARED && foreign_owner)) begin
        snoop = 1'b1;
        snoop_d = entry.sharers;
        snoop_kind = SNP_SHARED;
        o_trk_alloc.kind = TK_REQUEST;
      end else begin
        answer = 1'b1;
        answer_beats = pb_beats_t'(2);
        answer_data = 1'b1;
        new_entry.rrip = RRIP_HIT;
        if (i_op.op == BOP_FETCH) begin
          answer_kind   = LB_FETCH_DATA;
          new_entry.l1i = entry.l1i | self;
        end else if (i_op.op == BOP_PREFETCH) begin
          answer_kind   = LB_PREFETCH_DATA;
          new_entry.svb = entry.svb | self;
        end else if (entry.state != TS_S && only_self) begin
          answer_kind = LB_DATA;
          answer_grant = GRANT_UNIQUE;
          new_entry.sharers = self;
          new_entry.owner = 1'b1;
        end else begin
          answer_kind = LB_DATA;
          answer_grant = GRANT_SHARED;
          new_entry.sharers = entry.sharers | self;
          new_entry.owner = 1'b0;
        end
      end
      o_events.hit = !i_op.replay;

    end else if (i_op.op inside {BOP_READ_UNIQUE, BOP_UPGRADE} && hit) begin
      if (entry.state == TS_S) begin
        miss_alloc = 1'b1;
        miss_op = FREQ_READ_UNIQUE;
        o_mshr_alloc.way = hit_way;
        o_mshr_alloc.answer = 1'b0;
        o_events.miss = !i_op.replay;
      end else if ((others != '0) || (entry.l1i != '0) || (entry.svb != '0)) begin
        snoop = 1'b1;
        snoop_d = others;
        inv_i = entry.l1i | entry.svb;
        o_trk_alloc.kind = TK_REQUEST;
        o_events.hit = !i_op.replay;
      end else begin
        answer = 1'b1;
        answer_grant = GRANT_UNIQUE;
        if (i_op.op == BOP_UPGRADE && entry.sharers[i_op.core]) begin
          answer_kind  = LB_ACK;
          answer_beats = pb_beats_t'(1);
        end else begin
          answer_kind  = LB_DATA;
          answer_beats = pb_beats_t'(2);
          answer_data  = 1'b1;
        end
        new_entry.sharers = self;
        new_entry.owner = 1'b1;
        new_entry.rrip = RRIP_HIT;
        o_events.hit = !i_op.replay;
      end

    end else if (is_read(i_op.op)) begin
      if (i_op.op == BOP_PREFETCH &&
          !(i_mem_fill_en && i_mshr.free && i_mshr.prefetch_ok && victim_valid)) begin
        answer = 1'b1;
        answer_kind = LB_PREFETCH_DROP;
        answer_beats = pb_beats_t'(1);
        o_events.prefetch_drop = 1'b1;
      end else begin
        miss_alloc = 1'b1;
        miss_kind = (i_op.op == BOP_PREFETCH) ? MK_PREFETCH : MK_DEMAND;
        miss_op = (i_op.op inside {BOP_READ_UNIQUE, BOP_UPGRADE}) ? FREQ_READ_UNIQUE :
            FREQ_READ_SHARED;
        o_mshr_alloc.way = victim_way;
        o_mshr_alloc.answer = 1'b1;
        o_mask_error = mask_empty;
        o_events.miss = !i_op.replay;
      end

    end else if (i_op.op == BOP_WRITEBACK) begin
      answer = 1'b1;
      answer_kind = LB_ACK;
      answer_beats = pb_beats_t'(1);
      if (hit && entry.owner && entry.sharers == self) begin
        o_dcmd_valid = 1'b1;
        o_dcmd.array_write = 1'b1;
        o_dcmd.src = DSRC_REQ;
        new_entry.state = TS_M;
        new_entry.sharers = '0;
        new_entry.owner = 1'b0;
      end

    end else if (i_op.op inside {BOP_CBO_CLEAN, BOP_CBO_FLUSH, BOP_CBO_INVAL}) begin
      o_mshr_alloc.kind = MK_CMO;
      o_mshr_alloc.fab_op = cmo_op(i_op.op);
      o_mshr_alloc.has_waiter = 1'b1;
      o_mshr_alloc.way = hit_way;
      o_mshr_alloc.reserve = hit;
      if (!i_mshr.free) begin
        retry = 1'b1;
      end else if (!hit) begin
        o_mshr_alloc_valid = 1'b1;
        o_mshr_alloc.fab_send = 1'b1;
      end else if (i_op.op == BOP_CBO_CLEAN) begin
        o_mshr_alloc_valid = 1'b1;
        if (owned) begin
          snoop = 1'b1;
          snoop_d = entry.sharers;
          snoop_kind = SNP_SHARED;
          o_trk_alloc.kind = TK_CMO;
          o_trk_alloc.mshr = i_mshr.free_idx;
          o_mshr_alloc.wb_valid = 1'b1;
          o_mshr_alloc.wb_addr = i_op.addr;
          o_mshr_alloc.wb_wait = 1'b1;
        end else if (dirty_line) begin
          o_dcmd_valid = 1'b1;
          o_dcmd.array_read = 1'b1;
          o_dcmd.to_wb = 1'b1;
          o_dcmd.wb.txn = pb_bk_txn(BANK, i_mshr.free_idx, TXN_WRITEBACK);
          o_dcmd.wb.op = FREQ_WRITE_CLEAN;
          o_dcmd.wb.addr = i_op.addr;
          new_entry.state = TS_E;
          o_mshr_alloc.wb_valid = 1'b1;
          o_mshr_alloc.wb_addr = i_op.addr;
          retry = !i_wb_ok;
          o_events.writeback = 1'b1;
        end else begin
          o_mshr_alloc.fab_send = 1'b1;
        end
      end else begin
        o_mshr_alloc_valid = 1'b1;
        o_mshr_alloc.wb_valid = 1'b1;
        o_mshr_alloc.wb_addr = i_op.addr;
        if (any_copy) begin
          snoop = 1'b1;
          snoop_d = entry.sharers;
          inv_i = entry.l1i | entry.svb;
          o_trk_alloc.kind = TK_CMO;
          o_trk_alloc.mshr = i_mshr.free_idx;
          o_mshr_alloc.wb_wait = 1'b1;
        end else begin
          o_dcmd_valid = 1'b1;
          o_dcmd.array_read = flush_dirty;
          o_dcmd.to_wb = 1'b1;
          o_dcmd.wb.txn = pb_bk_txn(BANK, i_mshr.free_idx, TXN_WRITEBACK);
          o_dcmd.wb.op = flush_dirty ? FREQ_WRITEBACK : FREQ_EVICT;
          o_dcmd.wb.addr = i_op.addr;
          new_entry = pb_bk_cleared(entry.rrip);
          retry = !i_wb_ok;
          o_events.writeback = flush_dirty;
        end
      end

    end else if (i_op.op == BOP_LOG_READ || i_op.op == BOP_LOG_WRITE) begin
      answer = 1'b1;
      o_dcmd.row = pb_bk_data_row(i_op.set, i_op.way);
      if (i_op.op == BOP_LOG_READ) begin
        answer_kind  = LB_LOG_DATA;
        answer_beats = pb_beats_t'(2);
        answer_data  = log_mask[i_op.way];
      end else begin
        answer_kind = LB_LOG_ACK;
        answer_beats = pb_beats_t'(1);
        o_dcmd_valid = log_mask[i_op.way];
        o_dcmd.array_write = 1'b1;
        o_dcmd.src = DSRC_REQ;
      end

    end else if (i_op.op == BOP_INDEX_UPDATE) begin
      if (hit) begin
        new_entry.idx_ptr = i_op.idx_ptr;
        o_events.index_update = 1'b1;
      end

    end else if (i_op.op inside {BOP_SNOOP_SHARED, BOP_SNOOP_UNIQUE}) begin
      o_dcmd.to_snp = 1'b1;
      o_dcmd.snp.id = pb_fab_id_t'(i_op.id);
      o_dcmd.snp.kept_shared = (i_op.op == BOP_SNOOP_SHARED) && hit;
      o_events.ext_snoop = 1'b1;
      if (wb_pending && !hit) begin
        o_dcmd_valid = 1'b1;
        o_dcmd.snp.src = SNRSP_WB_BUF;
        o_dcmd.snp.wb_txn = pb_bk_txn(BANK, i_mshr.idx, TXN_WRITEBACK);
        o_dcmd.snp.cancel_wb = (i_op.op == BOP_SNOOP_UNIQUE);
        o_dcmd.snp.kept_shared = 1'b0;
        retry = !i_snp_ok;
      end else if (hit && ((i_op.op == BOP_SNOOP_SHARED && owned) ||
                           (i_op.op == BOP_SNOOP_UNIQUE && any_copy))) begin
        snoop = 1'b1;
        snoop_d = entry.sharers;
        inv_i = (i_op.op == BOP_SNOOP_UNIQUE) ? (entry.l1i | entry.svb) : '0;
        snoop_kind = (i_op.op == BOP_SNOOP_SHARED) ? SNP_SHARED : SNP_INVALIDATE_D;
        o_trk_alloc.kind = TK_EXT;
        o_trk_alloc.idx = pb_tracker_t'(EXT_TRACKER);
      end else begin
        o_dcmd_valid = 1'b1;
        o_dcmd.snp.src = (hit && snoop_dirty) ? SNRSP_DATA : SNRSP_NO_DATA;
        o_dcmd.array_read = hit && snoop_dirty;
        if (hit) begin
          new_entry.state = (i_op.op == BOP_SNOOP_SHARED) ? TS_S : TS_I;
          if (i_op.op == BOP_SNOOP_UNIQUE) begin
            new_entry = pb_bk_cleared(entry.rrip);
          end
        end
        retry = !i_snp_ok;
      end

    end else if (i_op.op == BOP_FILL) begin
      new_entry = '0;
      new_entry.tag = tag;
      new_entry.state = granted_state(i_op.fab_state);
      new_entry.rrip = RRIP_INSERT;
      if (way_entry.state != TS_I && way_entry.tag == tag) begin
        new_entry.sharers = way_entry.sharers;
        new_entry.owner = way_entry.owner;
        new_entry.l1i = way_entry.l1i;
        new_entry.svb = way_entry.svb;
        new_entry.idx_ptr = way_entry.idx_ptr;
        new_entry.rrip = way_entry.rrip;
      end
      o_dcmd_valid = 1'b1;
      o_dcmd.row = pb_bk_data_row(i_op.set, i_op.way);
      o_dcmd.array_write = 1'b1;
      o_dcmd.src = DSRC_FILL;
      if (i_op.answer) begin
        answer = 1'b1;
        answer_beats = pb_beats_t'(2);
        answer_data = 1'b1;
        if (i_op.req_op == BOP_FETCH) begin
          answer_kind   = LB_FETCH_DATA;
          new_entry.l1i = self;
        end else if (i_op.req_op == BOP_PREFETCH) begin
          answer_kind   = LB_PREFETCH_DATA;
          new_entry.svb = self;
        end else begin
          answer_kind = LB_DATA;
          new_entry.sharers = self;
          new_entry.owner = (new_entry.state != TS_S);
          answer_grant = (new_entry.state != TS_S) ? GRANT_UNIQUE : GRANT_SHARED;
        end
      end
      o_row[i_op.way] = new_entry;
      o_events.fill   = 1'b1;

    end else if (i_op.op == BOP_CMO_DONE) begin
      answer = 1'b1;
      answer_kind = LB_ACK;
      answer_beats = pb_beats_t'(1);

    end else if (i_op.op inside {BOP_COH_DONE, BOP_WALK_INIT, BOP_WALK_CLEAR, BOP_WALK_FLUSH}) begin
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
    end

    // Allocate a miss with its victim
    if (miss_alloc) begin
      o_mshr_alloc.kind = miss_kind;
      o_mshr_alloc.fab_send = 1'b1;
      o_mshr_alloc.fab_op = miss_op;
      o_mshr_alloc.fab_prefetch = (i_op.op == BOP_PREFETCH) && !i_op.hurry;
      o_mshr_alloc.fill = 1'b1;
      o_mshr_alloc.reserve = 1'b1;
      o_mshr_alloc.has_waiter = 1'b1;
      if (!i_mshr.free || (miss_kind == MK_PREFETCH && !i_mshr.prefetch_ok)) begin
        retry = 1'b1;
      end else if (o_mshr_alloc.answer && !victim_valid) begin
        retry = 1'b1;
      end else begin
        o_mshr_alloc_valid = 1'b1;
        if (o_mshr_alloc.answer && victim_live) begin
          o_mshr_alloc.wb_valid = 1'b1;
          o_mshr_alloc.wb_addr  = victim_addr;
          for (int way = 0; way < NUM_WAYS; way++) begin
            o_row[way].rrip = victim_rrip[way];
          end
          if (victim_held) begin
            o_mshr_alloc.wb_wait = 1'b1;
            snoop = 1'b1;
            snoop_d = victim.sharers;
            inv_i = victim.l1i | victim.svb;
            snoop_kind = SNP_INVALIDATE_D;
            o_trk_alloc.kind = TK_EVICT;
            o_trk_alloc.addr = victim_addr;
            o_trk_alloc.way = victim_way;
            o_trk_alloc.mshr = i_mshr.free_idx;
            o_events.back_invalidate = 1'b1;
          end else begin
            o_dcmd_valid = 1'b1;
            o_dcmd.row = pb_bk_data_row(i_op.set, victim_way);
            o_dcmd.addr = victim_addr;
            o_dcmd.array_read = (victim.state == TS_M);
            o_dcmd.to_wb = 1'b1;
            o_dcmd.wb.txn = pb_bk_txn(BANK, i_mshr.free_idx, TXN_WRITEBACK);
            o_dcmd.wb.op = (victim.state == TS_M) ? FREQ_WRITEBACK : FREQ_EVICT;
            o_dcmd.wb.addr = victim_addr;
            o_row[victim_way] = pb_bk_cleared(victim.rrip);
            o_events.writeback = (victim.state == TS_M);
            retry = !i_wb_ok;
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
    if (answer && answer_data && (i_op.op != BOP_LOG_READ || log_mask[i_op.way])) begin
      o_dcmd_valid = 1'b1;
      o_dcmd.to_lane = 1'b1;
      o_dcmd.log_read = (i_op.op == BOP_LOG_READ);
      if (!(i_op.op inside {BOP_FILL, BOP_COH_DONE})) begin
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
      if (i_op.op == BOP_FETCH) begin
        o_lane_push.idx_ptr = entry.idx_ptr;
      end else if (i_op.op == BOP_COH_DONE) begin
        o_lane_push.idx_ptr = done_ptr;
      end
    end
    o_lane_push.log_bad = (i_op.op == BOP_LOG_READ) && !log_mask[i_op.way];

    // Write the updated entry of a hit
    if (hit && !(i_op.op inside {BOP_FILL, BOP_COH_DONE, BOP_WALK_INIT, BOP_WALK_CLEAR,
                                 BOP_WALK_FLUSH}) && !pb_bk_tagless(
            i_op.op
        )) begin
      o_row[hit_way] = new_entry;
    end

    // Count the access of a core request
    o_events.access = is_core_op(i_op.op) && !i_op.replay;

    // Undo everything but the row of a retried op, which comes back later
    if (retry) begin
      o_row = i_row;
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
      o_mask_error = 1'b0;
    end

    // Leave nothing behind an idle cycle
    if (!i_valid) begin
      o_mshr_alloc_valid = 1'b0;
      o_mshr_merge_valid = 1'b0;
      o_wb_done_valid = 1'b0;
      o_trk_alloc_valid = 1'b0;
      o_snoop_push_valid = 1'b0;
      o_dcmd_valid = 1'b0;
      o_walk_rsp_valid = 1'b0;
      o_events = '0;
      o_mask_error = 1'b0;
    end

    o_fb_valid = i_valid;
    o_fb.src = i_op.src;
    o_fb.retry = retry;
    o_fb.op = i_op.op;
    o_fb.mshr = i_op.mshr;
    o_fb.tracker = i_op.tracker;
  end

endmodule
