// Tag pipeline decision on core requests and external snoops

module pb_tag_core_op
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  pb_bk_op_t                          i_op,
    input  logic              [BOP_COH_DONE:0] i_kind,
    input  logic                               i_tagless,
    input  logic                               i_core_request,
    input  logic                               i_read,
    input  pb_tag_row_t                        i_row,
    input  pb_way_mask_t                       i_hit,
    input  pb_way_t                            i_hit_way,
    input  pb_bk_mshr_look_t                   i_mshr,
    input  pb_bk_trk_look_t                    i_trk,
    input  logic                               i_mem_fill_en,
    input  pb_way_mask_t                       i_log_mask,
    input  logic                               i_victim_valid,
    input  pb_way_t                            i_victim_way,
    input  logic                               i_wb_ok,
    input  logic                               i_snp_ok,
    input  pb_bk_mshr_alloc_t                  i_mshr_alloc,
    input  pb_bk_trk_alloc_t                   i_trk_alloc,
    input  pb_bk_dcmd_t                        i_dcmd,
    output logic                               o_retry,
    output logic                               o_answer,
    output pb_lane_kind_e                      o_answer_kind,
    output pb_beats_t                          o_answer_beats,
    output logic                               o_answer_data,
    output pb_grant_e                          o_answer_grant,
    output logic                               o_snoop,
    output pb_core_vec_t                       o_snoop_d,
    output pb_core_vec_t                       o_inv_i,
    output pb_snoop_kind_e                     o_snoop_kind,
    output logic                               o_miss_alloc,
    output pb_bk_mshr_kind_e                   o_miss_kind,
    output pb_fab_req_op_e                     o_miss_op,
    output pb_tag_entry_t                      o_entry,
    output logic                               o_mshr_alloc_valid,
    output pb_bk_mshr_alloc_t                  o_mshr_alloc,
    output logic                               o_mshr_merge_valid,
    output pb_bk_trk_alloc_t                   o_trk_alloc,
    output logic                               o_dcmd_valid,
    output pb_bk_dcmd_t                        o_dcmd,
    output pb_bank_events_t                    o_events
);

  localparam pb_bank_t BANK = pb_bank_t'(BANK_ID);

  // Line, way and presence of the operation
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

  // Ops that never wait behind a tracker on their line
  logic untracked;

  function automatic pb_fab_req_op_e cmo_op(logic clean, logic flush);
    if (clean) return FREQ_CLEAN_SHARED;
    if (flush) return FREQ_CLEAN_INVALID;
    return FREQ_MAKE_INVALID;
  endfunction

  assign untracked = i_kind[BOP_INDEX_UPDATE] || i_kind[BOP_NOTICE] || i_kind[BOP_WALK_INIT] ||
      i_kind[BOP_WALK_CLEAR] || i_kind[BOP_WALK_FLUSH] || i_kind[BOP_COH_DONE];

  // Look at the hit way
  assign hit = (i_hit != '0);
  assign hit_way = i_hit_way;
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
  assign flush_dirty = dirty_line && !i_kind[BOP_CBO_INVAL];

  // Count a line still on its way to memory as dirty for a snoop, because
  // the array holds the only copy that the home can take now
  assign snoop_dirty = dirty_line || wb_pending;
  assign wb_pending = i_mshr.hit && i_mshr.on_wb;

  // Fields the decision does not need
  logic unused_looks;
  assign unused_looks = ^{i_op, i_kind[BOP_FILL], i_kind[BOP_CMO_DONE], i_mshr.kind,
                         i_mshr.on_read, i_mshr.set_ways, i_mshr.ack_ways, i_mshr.maint_ok,
                         i_trk.idx, i_trk.set_ways, i_trk.free, i_trk.free_idx, i_trk.ext_free};

  // Decide
  always_comb begin
    o_retry = 1'b0;
    o_answer = 1'b0;
    o_answer_kind = LB_ACK;
    o_answer_beats = '0;
    o_answer_data = 1'b0;
    o_answer_grant = GRANT_NONE;
    o_snoop = 1'b0;
    o_snoop_d = '0;
    o_inv_i = '0;
    o_snoop_kind = SNP_INVALIDATE_D;
    o_miss_alloc = 1'b0;
    o_miss_kind = MK_DEMAND;
    o_miss_op = FREQ_READ_SHARED;
    o_entry = entry;
    o_mshr_alloc_valid = 1'b0;
    o_mshr_alloc = i_mshr_alloc;
    o_mshr_merge_valid = 1'b0;
    o_trk_alloc = i_trk_alloc;
    o_dcmd_valid = 1'b0;
    o_dcmd = i_dcmd;
    o_events = '0;

    // Wait behind a tracker on the line
    if (i_trk.hit && !i_tagless && !untracked) begin
      o_retry = 1'b1;

      // Wait until a read of the line has sent its CompAck, because the home
      // takes nothing else on the line before that
    end else if (i_mshr.ack_wait && i_core_request) begin
      o_retry = 1'b1;

      // Merge reads into a live MSHR, park everything else behind it
    end else if (i_mshr.hit && i_core_request) begin
      if (i_read && i_mshr.can_merge) begin
        o_mshr_merge_valid = 1'b1;
        o_events.miss = !i_op.replay;
      end else begin
        o_retry = 1'b1;
      end

    end else if (hit && (i_kind[BOP_FETCH] || i_kind[BOP_READ_SHARED] ||
                         i_kind[BOP_PREFETCH])) begin
      // Skip a prefetch of a line the core's L1-I holds, unless a fetch waits on it
      if (i_kind[BOP_PREFETCH] && entry.l1i[i_op.core] && !i_op.demand) begin
        o_answer = 1'b1;
        o_answer_kind = LB_PREFETCH_SKIP;
        o_answer_beats = pb_beats_t'(1);
        o_events.prefetch_skip = 1'b1;
      end else if (i_kind[BOP_PREFETCH] && owned) begin
        o_answer = 1'b1;
        o_answer_kind = LB_PREFETCH_DROP;
        o_answer_beats = pb_beats_t'(1);
        o_events.prefetch_drop = 1'b1;
      end else if ((i_kind[BOP_FETCH] && owned) || (i_kind[BOP_READ_SHARED] && foreign_owner)) begin
        o_snoop = 1'b1;
        o_snoop_d = entry.sharers;
        o_snoop_kind = SNP_SHARED;
        o_trk_alloc.kind = TK_REQUEST;
      end else begin
        o_answer = 1'b1;
        o_answer_beats = pb_beats_t'(2);
        o_answer_data = 1'b1;
        o_entry.rrip = RRIP_HIT;
        if (i_kind[BOP_FETCH]) begin
          o_answer_kind = LB_FETCH_DATA;
          o_entry.l1i   = entry.l1i | self;
        end else if (i_kind[BOP_PREFETCH]) begin
          o_answer_kind = LB_PREFETCH_DATA;
          o_entry.svb   = entry.svb | self;
        end else if (entry.state != TS_S && only_self) begin
          o_answer_kind   = LB_DATA;
          o_answer_grant  = GRANT_UNIQUE;
          o_entry.sharers = self;
          o_entry.owner   = 1'b1;
        end else begin
          o_answer_kind   = LB_DATA;
          o_answer_grant  = GRANT_SHARED;
          o_entry.sharers = entry.sharers | self;
          o_entry.owner   = 1'b0;
        end
      end
      o_events.hit = !i_op.replay;

    end else if ((i_kind[BOP_READ_UNIQUE] || i_kind[BOP_UPGRADE]) && hit) begin
      if (entry.state == TS_S) begin
        o_miss_alloc = 1'b1;
        o_miss_op = FREQ_READ_UNIQUE;
        o_mshr_alloc.way = hit_way;
        o_mshr_alloc.answer = 1'b0;
        o_events.miss = !i_op.replay;
      end else if ((others != '0) || (entry.l1i != '0) || (entry.svb != '0)) begin
        o_snoop = 1'b1;
        o_snoop_d = others;
        o_inv_i = entry.l1i | entry.svb;
        o_trk_alloc.kind = TK_REQUEST;
        o_events.hit = !i_op.replay;
      end else begin
        o_answer = 1'b1;
        o_answer_grant = GRANT_UNIQUE;
        if (i_kind[BOP_UPGRADE] && entry.sharers[i_op.core]) begin
          o_answer_kind  = LB_ACK;
          o_answer_beats = pb_beats_t'(1);
        end else begin
          o_answer_kind  = LB_DATA;
          o_answer_beats = pb_beats_t'(2);
          o_answer_data  = 1'b1;
        end
        o_entry.sharers = self;
        o_entry.owner = 1'b1;
        o_entry.rrip = RRIP_HIT;
        o_events.hit = !i_op.replay;
      end

    end else if (i_read) begin
      if (i_kind[BOP_PREFETCH] &&
          !(i_mem_fill_en && i_mshr.free && i_mshr.prefetch_ok && i_victim_valid)) begin
        o_answer = 1'b1;
        o_answer_kind = LB_PREFETCH_DROP;
        o_answer_beats = pb_beats_t'(1);
        o_events.prefetch_drop = 1'b1;
      end else begin
        o_miss_alloc = 1'b1;
        o_miss_kind = i_kind[BOP_PREFETCH] ? MK_PREFETCH : MK_DEMAND;
        o_miss_op = (i_kind[BOP_READ_UNIQUE] || i_kind[BOP_UPGRADE]) ? FREQ_READ_UNIQUE :
            FREQ_READ_SHARED;
        o_mshr_alloc.way = i_victim_way;
        o_mshr_alloc.answer = 1'b1;
        o_events.miss = !i_op.replay;
      end

    end else if (i_kind[BOP_WRITEBACK]) begin
      o_answer = 1'b1;
      o_answer_kind = LB_ACK;
      o_answer_beats = pb_beats_t'(1);
      if (hit && entry.owner && entry.sharers == self) begin
        o_dcmd_valid = 1'b1;
        o_dcmd.array_write = 1'b1;
        o_dcmd.src = DSRC_REQ;
        o_entry.state = TS_M;
        o_entry.sharers = '0;
        o_entry.owner = 1'b0;
      end

    end else if (i_kind[BOP_CBO_CLEAN] || i_kind[BOP_CBO_FLUSH] || i_kind[BOP_CBO_INVAL]) begin
      o_mshr_alloc.kind = MK_CMO;
      o_mshr_alloc.fab_op = cmo_op(i_kind[BOP_CBO_CLEAN], i_kind[BOP_CBO_FLUSH]);
      o_mshr_alloc.has_waiter = 1'b1;
      o_mshr_alloc.way = hit_way;
      o_mshr_alloc.reserve = hit;
      if (!i_mshr.free) begin
        o_retry = 1'b1;
      end else if (!hit) begin
        o_mshr_alloc_valid = 1'b1;
        o_mshr_alloc.fab_send = 1'b1;
      end else if (i_kind[BOP_CBO_CLEAN]) begin
        o_mshr_alloc_valid = 1'b1;
        if (owned) begin
          o_snoop = 1'b1;
          o_snoop_d = entry.sharers;
          o_snoop_kind = SNP_SHARED;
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
          o_entry.state = TS_E;
          o_mshr_alloc.wb_valid = 1'b1;
          o_mshr_alloc.wb_addr = i_op.addr;
          o_retry = !i_wb_ok;
          o_events.writeback = 1'b1;
        end else begin
          o_mshr_alloc.fab_send = 1'b1;
        end
      end else begin
        o_mshr_alloc_valid = 1'b1;
        o_mshr_alloc.wb_valid = 1'b1;
        o_mshr_alloc.wb_addr = i_op.addr;
        if (any_copy) begin
          o_snoop = 1'b1;
          o_snoop_d = entry.sharers;
          o_inv_i = entry.l1i | entry.svb;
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
          o_entry = pb_bk_cleared(entry.rrip);
          o_retry = !i_wb_ok;
          o_events.writeback = flush_dirty;
        end
      end

    end else if (i_kind[BOP_LOG_READ] || i_kind[BOP_LOG_WRITE]) begin
      o_answer   = 1'b1;
      o_dcmd.row = pb_bk_data_row(i_op.set, i_op.way);
      if (i_kind[BOP_LOG_READ]) begin
        o_answer_kind  = LB_LOG_DATA;
        o_answer_beats = pb_beats_t'(2);
        o_answer_data  = i_log_mask[i_op.way];
      end else begin
        o_answer_kind = LB_LOG_ACK;
        o_answer_beats = pb_beats_t'(1);
        o_dcmd_valid = i_log_mask[i_op.way];
        o_dcmd.array_write = 1'b1;
        o_dcmd.src = DSRC_REQ;
      end

    end else if (i_kind[BOP_INDEX_UPDATE]) begin
      if (hit) begin
        o_entry.idx_ptr = i_op.idx_ptr;
        o_events.index_update = 1'b1;
        if (i_op.svb_hit) begin
          o_entry.l1i = entry.l1i | self;
        end
      end

      // Clear the L1-I bit of a victim line
    end else if (i_kind[BOP_NOTICE]) begin
      o_events.victim_notice = 1'b1;
      if (hit) begin
        o_entry.l1i = entry.l1i & ~self;
      end

    end else if (i_kind[BOP_SNOOP_SHARED] || i_kind[BOP_SNOOP_UNIQUE]) begin
      o_dcmd.to_snp = 1'b1;
      o_dcmd.snp.id = pb_fab_id_t'(i_op.id);
      o_dcmd.snp.kept_shared = i_kind[BOP_SNOOP_SHARED] && hit;
      o_events.ext_snoop = 1'b1;
      if (wb_pending && !hit) begin
        o_dcmd_valid = 1'b1;
        o_dcmd.snp.src = SNRSP_WB_BUF;
        o_dcmd.snp.wb_txn = pb_bk_txn(BANK, i_mshr.idx, TXN_WRITEBACK);
        o_dcmd.snp.cancel_wb = i_kind[BOP_SNOOP_UNIQUE];
        o_dcmd.snp.kept_shared = 1'b0;
        o_retry = !i_snp_ok;
      end else if (hit && ((i_kind[BOP_SNOOP_SHARED] && owned) ||
                           (i_kind[BOP_SNOOP_UNIQUE] && any_copy))) begin
        o_snoop = 1'b1;
        o_snoop_d = entry.sharers;
        o_inv_i = i_kind[BOP_SNOOP_UNIQUE] ? (entry.l1i | entry.svb) : '0;
        o_snoop_kind = i_kind[BOP_SNOOP_SHARED] ? SNP_SHARED : SNP_INVALIDATE_D;
        o_trk_alloc.kind = TK_EXT;
        o_trk_alloc.idx = pb_tracker_t'(EXT_TRACKER);
      end else begin
        o_dcmd_valid = 1'b1;
        o_dcmd.snp.src = (hit && snoop_dirty) ? SNRSP_DATA : SNRSP_NO_DATA;
        o_dcmd.array_read = hit && snoop_dirty;
        if (hit) begin
          o_entry.state = i_kind[BOP_SNOOP_SHARED] ? TS_S : TS_I;
          if (i_kind[BOP_SNOOP_UNIQUE]) begin
            o_entry = pb_bk_cleared(entry.rrip);
          end
        end
        o_retry = !i_snp_ok;
      end

    end
  end

endmodule
