// Tag pipeline completions, fills and walker steps

module pb_tag_complete
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  pb_bk_op_t                          i_op,
    input  logic              [BOP_COH_DONE:0] i_kind,
    input  pb_tag_row_t                        i_row,
    input  pb_bk_trk_info_t                    i_info,
    input  pb_bk_mshr_look_t                   i_mshr,
    input  logic                               i_trk_hit,
    input  pb_way_mask_t                       i_trk_ways,
    input  logic                               i_wb_ok,
    input  logic                               i_snp_ok,
    input  pb_bk_mshr_alloc_t                  i_mshr_alloc,
    input  pb_bk_trk_alloc_t                   i_trk_alloc,
    input  pb_bk_dcmd_t                        i_dcmd,
    input  pb_walk_rsp_t                       i_walk_rsp,
    output pb_tag_row_t                        o_row,
    output logic                               o_retry,
    output logic                               o_answer,
    output pb_lane_kind_e                      o_answer_kind,
    output pb_beats_t                          o_answer_beats,
    output logic                               o_answer_data,
    output pb_grant_e                          o_answer_grant,
    output logic                               o_snoop,
    output pb_core_vec_t                       o_snoop_d,
    output pb_core_vec_t                       o_inv_i,
    output logic                               o_mshr_alloc_valid,
    output pb_bk_mshr_alloc_t                  o_mshr_alloc,
    output logic                               o_wb_done_valid,
    output pb_bk_wb_done_t                     o_wb_done,
    output pb_bk_trk_alloc_t                   o_trk_alloc,
    output logic                               o_dcmd_valid,
    output pb_bk_dcmd_t                        o_dcmd,
    output logic                               o_walk_rsp_valid,
    output pb_walk_rsp_t                       o_walk_rsp,
    output logic                               o_writeback,
    output logic                               o_fill
);

  localparam pb_bank_t BANK = pb_bank_t'(BANK_ID);

  pb_core_vec_t self;
  pb_tag_t tag;
  pb_tag_entry_t done_entry;
  pb_tag_entry_t way_entry;
  logic done_dirty;
  logic snoop_dirty;
  logic push_dirty;

  function automatic pb_tag_state_e granted_state(pb_fab_state_e state);
    if (state == FST_UNIQUE_DIRTY) return TS_M;
    if (state == FST_UNIQUE) return TS_E;
    return TS_S;
  endfunction

  assign self = pb_core_vec_t'(1) << i_op.core;
  assign tag = pb_addr_tag(i_op.addr);
  assign done_entry = i_row[i_info.way];
  assign way_entry = i_row[i_op.way];
  assign done_dirty = i_info.has_data || (done_entry.state == TS_M);

  // Answer a snoop with data while a write-clean of the line is outstanding
  assign snoop_dirty = done_dirty || (i_mshr.hit && i_mshr.on_wb);

  // Drop the modified data of a cbo.inval, which leaves as an Evict
  assign push_dirty = done_dirty && !((i_info.kind == TK_CMO) && (i_info.op.op == BOP_CBO_INVAL));

  // Fields other op kinds use
  logic unused_fields;
  assign unused_fields = ^{i_op, i_kind, i_info, i_mshr, way_entry};

  // Finish a tracker, fill a line, end a CMO or step the walker
  always_comb begin
    pb_tag_entry_t new_entry;

    new_entry = done_entry;
    o_row = i_row;
    o_retry = 1'b0;
    o_answer = 1'b0;
    o_answer_kind = LB_ACK;
    o_answer_beats = '0;
    o_answer_data = 1'b0;
    o_answer_grant = GRANT_NONE;
    o_snoop = 1'b0;
    o_snoop_d = '0;
    o_inv_i = '0;
    o_mshr_alloc_valid = 1'b0;
    o_mshr_alloc = i_mshr_alloc;
    o_wb_done_valid = 1'b0;
    o_wb_done = '0;
    o_trk_alloc = i_trk_alloc;
    o_dcmd_valid = 1'b0;
    o_dcmd = i_dcmd;
    o_walk_rsp_valid = 1'b0;
    o_walk_rsp = i_walk_rsp;
    o_writeback = 1'b0;
    o_fill = 1'b0;

    if (i_kind[BOP_FILL]) begin
      // Wait behind a tracker on the line
      o_retry = i_trk_hit;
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
        o_answer = 1'b1;
        o_answer_beats = pb_beats_t'(2);
        o_answer_data = 1'b1;
        if (i_op.req_op == BOP_FETCH) begin
          o_answer_kind = LB_FETCH_DATA;
          new_entry.l1i = self;
        end else if (i_op.req_op == BOP_PREFETCH) begin
          o_answer_kind = LB_PREFETCH_DATA;
          new_entry.svb = self;
        end else begin
          o_answer_kind = LB_DATA;
          new_entry.sharers = self;
          new_entry.owner = (new_entry.state != TS_S);
          o_answer_grant = (new_entry.state != TS_S) ? GRANT_UNIQUE : GRANT_SHARED;
        end
      end
      o_row[i_op.way] = new_entry;
      o_fill = 1'b1;


    end else if (i_kind[BOP_CMO_DONE]) begin
      o_answer = 1'b1;
      o_answer_kind = LB_ACK;
      o_answer_beats = pb_beats_t'(1);

    end else if (i_kind[BOP_COH_DONE]) begin
      new_entry = done_entry;
      o_dcmd.row = pb_bk_data_row(i_op.set, i_info.way);
      o_dcmd.src = DSRC_COH;
      o_dcmd.tracker = i_op.tracker;
      o_dcmd.array_read = !i_info.has_data;
      if (i_info.kind == TK_REQUEST) begin
        o_answer = 1'b1;
        o_answer_beats = pb_beats_t'(2);
        o_answer_data = 1'b1;
        o_dcmd.array_write = i_info.has_data;
        if (i_info.has_data) begin
          new_entry.state = TS_M;
        end
        if (i_info.op.op == BOP_FETCH) begin
          o_answer_kind   = LB_FETCH_DATA;
          new_entry.l1i   = done_entry.l1i | self;
          new_entry.owner = 1'b0;
        end else if (i_info.op.op == BOP_READ_SHARED) begin
          o_answer_kind = LB_DATA;
          o_answer_grant = GRANT_SHARED;
          new_entry.sharers = done_entry.sharers | self;
          new_entry.owner = 1'b0;
        end else begin
          o_answer_kind  = LB_DATA;
          o_answer_grant = GRANT_UNIQUE;
          if (i_info.op.op == BOP_UPGRADE && done_entry.sharers[i_op.core]) begin
            o_answer_kind  = LB_ACK;
            o_answer_beats = pb_beats_t'(1);
            o_answer_data  = 1'b0;
          end
          new_entry.sharers = self;
          new_entry.owner = 1'b1;
          new_entry.l1i = '0;
          new_entry.svb = '0;
        end
        new_entry.rrip = RRIP_HIT;
        o_dcmd_valid   = o_answer_data || i_info.has_data;
        o_dcmd.to_lane = o_answer_data;
      end else if (i_info.kind == TK_EXT) begin
        o_dcmd_valid = 1'b1;
        o_dcmd.to_snp = 1'b1;
        o_dcmd.snp.id = pb_fab_id_t'(i_op.id);
        o_dcmd.snp.src = snoop_dirty ? SNRSP_DATA : SNRSP_NO_DATA;
        o_dcmd.array_read = !i_info.has_data && snoop_dirty;
        if (i_info.op.op == BOP_SNOOP_SHARED) begin
          o_dcmd.snp.kept_shared = 1'b1;
          o_dcmd.array_write = i_info.has_data;
          new_entry.state = TS_S;
          new_entry.owner = 1'b0;
        end else begin
          new_entry = pb_bk_cleared(done_entry.rrip);
        end
        o_retry = !i_snp_ok;
      end else if (i_info.kind == TK_CMO && i_info.op.op == BOP_CBO_CLEAN) begin
        o_wb_done_valid = 1'b1;
        o_wb_done.idx = i_info.mshr;
        o_wb_done.pushed = done_dirty;
        o_dcmd_valid = done_dirty;
        o_dcmd.array_read = !i_info.has_data && done_dirty;
        o_dcmd.array_write = i_info.has_data;
        o_dcmd.to_wb = 1'b1;
        o_dcmd.wb.txn = pb_bk_txn(BANK, i_info.mshr, TXN_WRITEBACK);
        o_dcmd.wb.op = FREQ_WRITE_CLEAN;
        o_dcmd.wb.addr = i_info.addr;
        new_entry.state = (done_entry.state == TS_S) ? TS_S : TS_E;
        new_entry.owner = 1'b0;
        o_writeback = done_dirty;
        o_retry = done_dirty && !i_wb_ok;
      end else begin
        o_wb_done_valid = 1'b1;
        o_wb_done.idx = i_info.mshr;
        o_wb_done.pushed = 1'b1;
        o_dcmd_valid = 1'b1;
        o_dcmd.array_read = !i_info.has_data && push_dirty;
        o_dcmd.to_wb = 1'b1;
        o_dcmd.wb.txn = pb_bk_txn(BANK, i_info.mshr, TXN_WRITEBACK);
        o_dcmd.wb.op = push_dirty ? FREQ_WRITEBACK : FREQ_EVICT;
        o_dcmd.wb.addr = i_info.addr;
        new_entry = pb_bk_cleared(done_entry.rrip);
        o_walk_rsp_valid = (i_info.kind == TK_WALK);
        o_walk_rsp.way = i_info.way;
        o_writeback = push_dirty;
        o_retry = !i_wb_ok;
      end
      o_row[i_info.way] = new_entry;

    end else if (i_kind[BOP_WALK_INIT]) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        o_row[way] = '0;
        o_row[way].state = TS_I;
        o_row[way].rrip = RRIP_DISTANT;
      end
      o_walk_rsp_valid = 1'b1;

    end else if (i_kind[BOP_WALK_CLEAR]) begin
      o_row[i_op.way]  = pb_bk_cleared(i_row[i_op.way].rrip);
      o_walk_rsp_valid = 1'b1;

    end else if (i_kind[BOP_WALK_FLUSH]) begin
      o_walk_rsp_valid = 1'b1;
      o_trk_alloc.way = i_op.way;
      o_trk_alloc.addr = pb_bk_line(way_entry.tag, i_op.set, BANK);
      o_dcmd.row = pb_bk_data_row(i_op.set, i_op.way);
      o_dcmd.addr = pb_bk_line(way_entry.tag, i_op.set, BANK);
      o_mshr_alloc.kind = MK_MAINT;
      o_mshr_alloc.addr = pb_bk_line(way_entry.tag, i_op.set, BANK);
      o_mshr_alloc.way = i_op.way;
      o_mshr_alloc.wb_valid = 1'b1;
      o_mshr_alloc.wb_addr = pb_bk_line(way_entry.tag, i_op.set, BANK);
      if (way_entry.state == TS_I) begin
        o_walk_rsp.status = WALK_DONE;
      end else if (i_mshr.set_ways[i_op.way] || i_mshr.ack_ways[i_op.way] || i_trk_ways[i_op.way] ||
                   !i_mshr.free ||
                   !i_mshr.maint_ok) begin
        o_walk_rsp.status = WALK_RETRY;
      end else if ((way_entry.sharers != '0) || (way_entry.l1i != '0) || (way_entry.svb != '0)) begin
        o_walk_rsp_valid = 1'b0;
        o_mshr_alloc_valid = 1'b1;
        o_mshr_alloc.wb_wait = 1'b1;
        o_snoop = 1'b1;
        o_snoop_d = way_entry.sharers;
        o_inv_i = way_entry.l1i | way_entry.svb;
        o_trk_alloc.kind = TK_WALK;
        o_trk_alloc.mshr = i_mshr.free_idx;
      end else begin
        o_mshr_alloc_valid = 1'b1;
        o_dcmd_valid = 1'b1;
        o_dcmd.array_read = (way_entry.state == TS_M);
        o_dcmd.to_wb = 1'b1;
        o_dcmd.wb.txn = pb_bk_txn(BANK, i_mshr.free_idx, TXN_WRITEBACK);
        o_dcmd.wb.op = (way_entry.state == TS_M) ? FREQ_WRITEBACK : FREQ_EVICT;
        o_dcmd.wb.addr = pb_bk_line(way_entry.tag, i_op.set, BANK);
        o_row[i_op.way] = pb_bk_cleared(way_entry.rrip);
        o_writeback = (way_entry.state == TS_M);
        o_retry = !i_wb_ok;
      end
    end

  end

endmodule
