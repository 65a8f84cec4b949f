// Bank tag pipeline

module pb_tag_pipe
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  pb_cfg_t           i_cfg,
    input  logic              i_issue_valid,
    input  pb_bk_op_t         i_issue,
    input  pb_line_t          i_issue_line,
    output logic              o_stall,
    output logic              o_slot_busy,
    output logic              o_fb_valid,
    output pb_bk_fb_t         o_fb,
    output pb_bk_look_t       o_look,
    input  pb_bk_mshr_look_t  i_mshr_look,
    input  pb_bk_trk_look_t   i_trk_look,
    output logic              o_mshr_alloc_valid,
    output pb_bk_mshr_alloc_t o_mshr_alloc,
    output logic              o_mshr_merge_valid,
    output pb_bk_mshr_merge_t o_mshr_merge,
    output logic              o_mshr_wb_done_valid,
    output pb_bk_wb_done_t    o_mshr_wb_done,
    output logic              o_trk_alloc_valid,
    output pb_bk_trk_alloc_t  o_trk_alloc,
    output pb_tracker_t       o_trk_info_idx,
    input  pb_bk_trk_info_t   i_trk_info,
    output logic              o_lane_push_valid,
    output pb_bk_lane_push_t  o_lane_push,
    output logic              o_snoop_push_valid,
    output pb_bk_snoop_push_t o_snoop_push,
    output logic              o_pointer_push_valid,
    output pb_bk_lane_push_t  o_pointer_push,
    input  pb_lane_room_t     i_lane_room         [NUM_CORES][NUM_LANES],
    output logic              o_dcmd_valid,
    output pb_bk_dcmd_t       o_dcmd,
    output pb_line_t          o_dcmd_line,
    input  pb_out_room_t      i_wb_room,
    input  pb_out_room_t      i_snp_room,
    output logic              o_walk_rsp_valid,
    output pb_walk_rsp_t      o_walk_rsp,
    output pb_bank_events_t   o_events,
    output logic              o_err_valid,
    output pb_err_rec_t       o_err
);

  localparam pb_bank_t BANK = pb_bank_t'(BANK_ID);

  // A1 registers, the issued op reading its row
  logic a1_valid_r;
  pb_bk_op_t a1_op_r;
  pb_line_t a1_line_r;

  // T1 registers
  logic t1_valid_r;
  pb_bk_op_t t1_op_r;
  pb_line_t t1_line_r;

  // T2 registers
  logic t2_valid_r;
  pb_bk_op_t t2_op_r;
  logic [BOP_COH_DONE:0] t2_kind_r;
  logic t2_tagless_r;
  logic t2_core_request_r;
  logic t2_read_r;
  pb_line_t t2_line_r;
  pb_tag_row_t t2_row_r;
  pb_way_mask_t t2_hit_r;
  pb_way_mask_t t2_double_r;
  pb_way_mask_t t2_single_mask_r;
  logic t2_single_r;
  logic t2_redo_r;
  logic t2_hard_r;
  pb_bk_mshr_look_t t2_mshr_look_r;
  pb_bk_trk_look_t t2_trk_look_r;
  pb_way_mask_t t2_log_mask_r;
  pb_way_mask_t t2_eligible_r;
  logic t2_victim_valid_r;
  pb_way_t t2_victim_way_r;
  logic [RRIP_W-1:0] t2_victim_rrip_r[NUM_WAYS];
  logic t2_mem_fill_en_r;

  // T3 registers
  logic t3_valid_r;
  logic t3_write_r;
  pb_set_t t3_set_r;
  pb_tag_row_t t3_row_r;
  pb_tag_row_t t3_old_row_r;
  logic t3_retry_r;
  pb_tag_row_t t3_row;
  logic t3_fixed_r;
  pb_line_t t3_line_r;
  logic t3_lane_push_valid_r;
  pb_bk_lane_push_t t3_lane_push_r;
  logic t3_snoop_push_valid_r;
  pb_bk_snoop_push_t t3_snoop_push_r;
  logic t3_pointer_push_valid_r;
  pb_bk_lane_push_t t3_pointer_push_r;
  logic t3_dcmd_valid_r;
  pb_bk_dcmd_t t3_dcmd_r;
  logic t3_walk_rsp_valid_r;
  pb_walk_rsp_t t3_walk_rsp_r;
  logic t3_fb_valid_r;
  pb_bk_fb_t t3_fb_r;
  logic t3_mshr_alloc_valid_r;
  pb_bk_mshr_alloc_t t3_mshr_alloc_r;
  logic t3_mshr_merge_valid_r;
  pb_bk_mshr_merge_t t3_mshr_merge_r;
  logic t3_wb_done_valid_r;
  pb_bk_wb_done_t t3_wb_done_r;
  logic t3_trk_alloc_valid_r;
  pb_bk_trk_alloc_t t3_trk_alloc_r;
  logic t3_touch_r;

  // Row written in the previous cycle, which a read of that cycle missed
  logic last_valid_r;
  pb_set_t last_set_r;
  pb_tag_row_t last_row_r;

  // Pending rows of the T1 op, found a cycle ahead
  logic t1_on_t3_r;
  logic t1_on_last_r;
  pb_set_t t1_next_set;

  // Set rewritten after a correction
  logic hard_valid_r;
  pb_set_t hard_set_r;
  logic t2_fixed_r;

  // Tag RAM
  logic ram_rd_en;
  logic [TAG_ROW_W-1:0] ram_rd_bits;
  pb_tag_code_row_t ram_rd_row;
  pb_tag_code_row_t ram_wr_row;

  // T1 row and checks
  pb_tag_row_t t1_raw;
  pb_tag_row_t t1_fixed;
  pb_way_mask_t t1_single;
  pb_way_mask_t t1_double;
  pb_way_mask_t t1_hit;
  logic t1_from_ram;
  logic t1_checked;
  pb_tag_t t1_tag;
  logic [BOP_COH_DONE:0] t1_kind;
  pb_way_mask_t t1_log_mask;
  pb_way_mask_t t1_pending_mask;
  pb_way_mask_t t1_allowed;
  pb_way_mask_t t1_fallback;
  pb_way_mask_t t1_free;
  logic t1_mask_empty;
  pb_way_mask_t t1_masked_eligible;
  pb_way_mask_t t1_fallback_eligible;
  pb_way_mask_t t1_eligible;
  logic masked_victim_valid;
  pb_way_t masked_victim_way;
  logic [RRIP_W-1:0] masked_victim_rrip[NUM_WAYS];
  logic fallback_victim_valid;
  pb_way_t fallback_victim_way;
  logic [RRIP_W-1:0] fallback_victim_rrip[NUM_WAYS];
  logic t1_victim_valid;
  pb_way_t t1_victim_way;
  logic [RRIP_W-1:0] t1_victim_rrip[NUM_WAYS];

  // T2 decision
  pb_bk_mshr_look_t mshr_look;
  pb_bk_trk_look_t trk_look;
  logic redo;
  logic ecc_fix;
  logic redo_victim_valid;
  pb_way_t redo_victim_way;
  logic [RRIP_W-1:0] redo_victim_rrip[NUM_WAYS];
  logic interlock;
  logic stall_r;
  logic stall_nxt;
  logic redo_nxt;
  logic interlock_nxt;
  logic touch_nxt;
  logic t1_next_valid;
  pb_bk_op_e t1_next_op;
  logic t2_next_valid;
  pb_bk_op_e t2_next_op;
  pb_set_t t2_next_set;
  logic decide;
  pb_way_mask_t fixed_hit;
  pb_tag_row_t t2_row_new;
  logic wb_ok;
  logic snp_ok;
  logic dec_fb_valid;
  pb_bk_fb_t dec_fb;
  logic dec_mshr_alloc_valid;
  pb_bk_mshr_alloc_t dec_mshr_alloc;
  logic dec_mshr_merge_valid;
  pb_bk_mshr_merge_t dec_mshr_merge;
  logic dec_wb_done_valid;
  pb_bk_wb_done_t dec_wb_done;
  logic dec_trk_alloc_valid;
  pb_bk_trk_alloc_t dec_trk_alloc;
  logic dec_lane_push_valid;
  pb_bk_lane_push_t dec_lane_push;
  logic dec_snoop_push_valid;
  pb_bk_snoop_push_t dec_snoop_push;
  logic dec_pointer_push_valid;
  pb_bk_lane_push_t dec_pointer_push;
  logic dec_dcmd_valid;
  pb_bk_dcmd_t dec_dcmd;
  logic dec_walk_rsp_valid;
  pb_walk_rsp_t dec_walk_rsp;
  pb_bank_events_t dec_events;

  // Errors and events
  pb_bank_events_t events_nxt;
  logic err_valid_nxt;
  pb_err_rec_t err_nxt;
  pb_way_t double_way;
  pb_way_t single_way;

  // Configuration fields for other units
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.stream_en, i_cfg.log_en, i_cfg.log_share};

  function automatic logic carries_line(pb_bk_op_e op);
    return op inside {BOP_WRITEBACK, BOP_LOG_WRITE};
  endfunction

  // Stall A1 and T1 for a tag error in T2, a same-set op in T2, or a same-set op in
  // T3 that changes an MSHR or tracker. The decision of T2 reaches the MSHRs,
  // trackers and queues from T3, so a lookup in T1 sees it only once that op
  // has left T3. The stall drives the arbiter and the RAM's address
  // registers, so it is found a cycle ahead from the ops that will be in T1,
  // T2 and T3, and registered.
  assign redo = t2_valid_r && t2_redo_r;
  assign ecc_fix = redo && t2_single_r;
  assign interlock = stall_r && !redo;
  assign o_stall = stall_r;
  assign o_slot_busy = a1_valid_r && a1_op_r.data_slot;

  // Find the ops of the next cycle
  assign t1_next_valid = o_stall ? t1_valid_r : a1_valid_r;
  assign t1_next_op = o_stall ? t1_op_r.op : a1_op_r.op;
  assign t2_next_valid = redo || (t1_valid_r && !interlock);
  assign t2_next_op = redo ? t2_op_r.op : t1_op_r.op;
  assign t2_next_set = redo ? t2_op_r.set : t1_op_r.set;
  assign touch_nxt = decide && !t2_tagless_r &&
      (dec_mshr_alloc_valid || dec_mshr_merge_valid || dec_wb_done_valid || dec_trk_alloc_valid ||
       (dec_fb_valid && !dec_fb.retry && (dec_fb.src.kind inside {SRC_MSHR, SRC_COH})));

  // Stall the next cycle on its own tag error or interlock
  assign redo_nxt = !redo && t1_valid_r && !interlock && ((t1_single | t1_double) != '0);
  assign interlock_nxt = t1_next_valid && !pb_bk_tagless(
      t1_next_op
  ) && ((t2_next_valid && !pb_bk_tagless(
      t2_next_op
  ) && (t1_next_set == t2_next_set)) || (touch_nxt && (t1_next_set == t2_op_r.set)));
  assign stall_nxt = redo_nxt || interlock_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
    end else begin
      stall_r <= stall_nxt;
    end
  end
  assign decide = t2_valid_r && !redo;

  // Read the row of the op in A1, or again for a held op in T1
  assign ram_rd_en = o_stall ? t1_valid_r : a1_valid_r;

  // Encode the row written in T3
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_encode
    pb_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_enc (
        .i_data  (t3_row[way]),
        .i_poison(1'b0),
        .o_check (ram_wr_row[way].check)
    );
    assign ram_wr_row[way].entry = t3_row[way];
  end

  // The RAM keeps its own copies of the A1, T1 and T3 sets
  pb_tag_ram u_tag_ram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_issue_load(!o_stall),
      .i_issue_set (i_issue.set),
      .i_held_load (!o_stall && a1_valid_r),
      .i_held_set  (a1_op_r.set),
      .i_rd_en     (ram_rd_en),
      .i_rd_held   (o_stall),
      .o_rd_data   (ram_rd_bits),
      .i_wr_load   (decide),
      .i_wr_set    (t2_op_r.set),
      .i_wr_en     (t3_valid_r && t3_write_r),
      .i_wr_data   (TAG_ROW_W'(ram_wr_row))
  );

  assign ram_rd_row = pb_tag_code_row_t'(ram_rd_bits);

  // Check every way of the row read from the RAM
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_decode
    pb_tag_entry_t corrected;
    logic single;
    logic double;
    logic [TAG_CHECK_W-1:0] syndrome;
    logic poison;

    pb_secded_dec #(
        .DATA_W(TAG_ENTRY_W)
    ) u_dec (
        .i_data    (ram_rd_row[way].entry),
        .i_check   (ram_rd_row[way].check),
        .o_data    (corrected),
        .o_syndrome(syndrome),
        .o_single  (single),
        .o_double  (double),
        .o_poison  (poison)
    );

    logic unused_decode;
    assign unused_decode = ^{syndrome, poison};

    // Take the pending row over the RAM when one is waiting
    always_comb begin
      if (!t1_from_ram) begin
        t1_raw[way] = t1_on_t3_r ? t3_row[way] : last_row_r[way];
        t1_fixed[way] = t1_raw[way];
        t1_single[way] = 1'b0;
        t1_double[way] = 1'b0;
      end else begin
        t1_raw[way] = ram_rd_row[way].entry;
        t1_fixed[way] = corrected;
        t1_single[way] = single && t1_checked;
        t1_double[way] = double && t1_checked;
        // Clear an uncorrectable way before T2, so that the error mask stays off the decision
        if (t1_double[way]) begin
          t1_fixed[way] = pb_bk_cleared(RRIP_DISTANT);
        end
      end
    end

    // Compare the raw tag
    assign t1_hit[way] = (t1_raw[way].state != TS_I) && (t1_raw[way].tag == t1_tag);
  end

  assign t1_tag = pb_addr_tag(t1_op_r.addr);

  // Decode the op for T2, one flag per kind
  always_comb begin
    for (int kind = 0; kind <= int'(BOP_COH_DONE); kind++) begin
      t1_kind[kind] = (t1_op_r.op == pb_bk_op_e'(kind));
    end
  end

  assign t1_from_ram = !(t1_on_t3_r || t1_on_last_r);

  // Compare the set of next cycle's T1 op with the rows that T3 and the
  // last-row register will then hold. Those are the T2 decision and the T3
  // write of this cycle, and the T1 op is the A1 op unless a stall holds it.
  assign t1_next_set = o_stall ? t1_op_r.set : a1_op_r.set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_on_t3_r   <= 1'b0;
      t1_on_last_r <= 1'b0;
    end else begin
      t1_on_t3_r   <= decide && !t2_tagless_r && (t2_op_r.set == t1_next_set);
      t1_on_last_r <= t3_valid_r && t3_write_r && (t3_set_r == t1_next_set);
    end
  end
  assign t1_checked = !pb_bk_tagless(t1_op_r.op) && (t1_op_r.op != BOP_WALK_INIT);

  // Mask the ways that a miss of the T1 op may take
  always_comb begin
    t1_log_mask = pb_log_way_mask(i_cfg.log_ways);
    t1_pending_mask = pb_pending_way_mask(i_cfg.log_ways, i_cfg.log_pending);
    t1_allowed = i_cfg.way_mask[t1_op_r.core] & ~t1_log_mask & ~t1_pending_mask;
    t1_mask_empty = (t1_allowed == '0);

    // Fall back to every open way, because the register block reports the empty mask once
    t1_fallback = ~t1_log_mask & ~t1_pending_mask;
    t1_free = ~i_mshr_look.set_ways & ~i_mshr_look.ack_ways & ~i_trk_look.set_ways;
    t1_masked_eligible = t1_allowed & t1_free;
    t1_fallback_eligible = t1_fallback & t1_free;
  end

  // Choose the victim of a miss on the raw row. A row with a tag error holds
  // T2 for a cycle, and the victim is chosen again on the corrected row.
  // Both masks are tried, and the empty mask selects after the choice, because
  // the configuration arrives late in the cycle.
  pb_tag_victim u_victim (
      .i_row     (t1_raw),
      .i_eligible(t1_masked_eligible),
      .o_valid   (masked_victim_valid),
      .o_way     (masked_victim_way),
      .o_rrip    (masked_victim_rrip)
  );

  pb_tag_victim u_fallback_victim (
      .i_row     (t1_raw),
      .i_eligible(t1_fallback_eligible),
      .o_valid   (fallback_victim_valid),
      .o_way     (fallback_victim_way),
      .o_rrip    (fallback_victim_rrip)
  );

  // Take the fallback choice when the core's mask leaves no way
  always_comb begin
    if (t1_mask_empty) begin
      t1_eligible = t1_fallback_eligible;
      t1_victim_valid = fallback_victim_valid;
      t1_victim_way = fallback_victim_way;
      t1_victim_rrip = fallback_victim_rrip;
    end else begin
      t1_eligible = t1_masked_eligible;
      t1_victim_valid = masked_victim_valid;
      t1_victim_way = masked_victim_way;
      t1_victim_rrip = masked_victim_rrip;
    end
  end

  pb_tag_victim u_redo_victim (
      .i_row     (t2_row_r),
      .i_eligible(t2_eligible_r),
      .o_valid   (redo_victim_valid),
      .o_way     (redo_victim_way),
      .o_rrip    (redo_victim_rrip)
  );

  // Compare again on the corrected row during the correction cycle, whose
  // uncorrectable ways are already invalid
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      fixed_hit[way] = (t2_row_r[way].state != TS_I) &&
          (t2_row_r[way].tag == pb_addr_tag(t2_op_r.addr));
    end
  end

  // Check the output room, which already counts the command in T3
  assign wb_ok  = (i_wb_room != '0);
  assign snp_ok = (i_snp_room != '0);

  // Look up the T1 line in the MSHRs and trackers, for T2 to decide on. Only
  // ops on the same set change the line's entries, and the interlock holds the
  // T1 op until their changes have been applied.
  always_comb begin
    o_look = '0;
    o_look.addr = t1_op_r.addr;
    o_look.set = t1_op_r.set;
    o_look.skip_mshr_valid = (t1_op_r.src.kind == SRC_MSHR);
    o_look.skip_mshr = t1_op_r.mshr;
    o_look.skip_tracker_valid = (t1_op_r.op == BOP_COH_DONE);
    o_look.skip_tracker = t1_op_r.tracker;
  end

  // Take the free entries as they are now. The MSHRs count the allocation in
  // T3 as made already. The trackers do not, so a tracker that T3 is taking
  // counts as busy, and the op retries.
  always_comb begin
    mshr_look = t2_mshr_look_r;
    mshr_look.free = i_mshr_look.free;
    mshr_look.free_idx = i_mshr_look.free_idx;
    mshr_look.prefetch_ok = i_mshr_look.prefetch_ok;
    mshr_look.maint_ok = i_mshr_look.maint_ok;
    trk_look = t2_trk_look_r;
    trk_look.free = i_trk_look.free && !(t3_trk_alloc_valid_r && t3_trk_alloc_r.kind != TK_EXT &&
                                         t3_trk_alloc_r.idx == i_trk_look.free_idx);
    trk_look.free_idx = i_trk_look.free_idx;
    trk_look.ext_free = i_trk_look.ext_free &&
        !(t3_trk_alloc_valid_r && t3_trk_alloc_r.kind == TK_EXT);
  end

  assign o_trk_info_idx = t2_op_r.tracker;

  pb_tag_decide #(
      .BANK_ID(BANK_ID)
  ) u_decide (
      .i_valid             (decide),
      .i_op                (t2_op_r),
      .i_kind              (t2_kind_r),
      .i_tagless           (t2_tagless_r),
      .i_core_request      (t2_core_request_r),
      .i_read              (t2_read_r),
      .i_row               (t2_row_r),
      .i_hit               (t2_hit_r),
      .i_victim_valid      (t2_victim_valid_r),
      .i_victim_way        (t2_victim_way_r),
      .i_victim_rrip       (t2_victim_rrip_r),
      .i_log_mask          (t2_log_mask_r),
      .i_mem_fill_en       (t2_mem_fill_en_r),
      .i_mshr              (mshr_look),
      .i_trk               (trk_look),
      .i_info              (i_trk_info),
      .i_lane_room         (i_lane_room),
      .i_wb_ok             (wb_ok),
      .i_snp_ok            (snp_ok),
      .o_row               (t2_row_new),
      .o_fb_valid          (dec_fb_valid),
      .o_fb                (dec_fb),
      .o_mshr_alloc_valid  (dec_mshr_alloc_valid),
      .o_mshr_alloc        (dec_mshr_alloc),
      .o_mshr_merge_valid  (dec_mshr_merge_valid),
      .o_mshr_merge        (dec_mshr_merge),
      .o_wb_done_valid     (dec_wb_done_valid),
      .o_wb_done           (dec_wb_done),
      .o_trk_alloc_valid   (dec_trk_alloc_valid),
      .o_trk_alloc         (dec_trk_alloc),
      .o_lane_push_valid   (dec_lane_push_valid),
      .o_lane_push         (dec_lane_push),
      .o_snoop_push_valid  (dec_snoop_push_valid),
      .o_snoop_push        (dec_snoop_push),
      .o_pointer_push_valid(dec_pointer_push_valid),
      .o_pointer_push      (dec_pointer_push),
      .o_dcmd_valid        (dec_dcmd_valid),
      .o_dcmd              (dec_dcmd),
      .o_walk_rsp_valid    (dec_walk_rsp_valid),
      .o_walk_rsp          (dec_walk_rsp),
      .o_events            (dec_events)
  );

  // Advance A1 and T1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
      t1_valid_r <= 1'b0;
    end else if (!o_stall) begin
      a1_valid_r <= i_issue_valid;
      t1_valid_r <= a1_valid_r;
    end
  end

  // Take the line in every cycle that A1 moves, because only an op that
  // carries a line reads it later
  always_ff @(posedge i_clk) begin
    if (!o_stall && i_issue_valid) begin
      a1_op_r <= i_issue;
    end
    if (!o_stall) begin
      a1_line_r <= i_issue_line;
    end
    if (!o_stall && a1_valid_r) begin
      t1_op_r <= a1_op_r;
      if (carries_line(a1_op_r.op)) begin
        t1_line_r <= a1_line_r;
      end
    end
  end

  // Advance T2, or compare again on its corrected row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_valid_r  <= 1'b0;
      t2_single_r <= 1'b0;
      t2_redo_r   <= 1'b0;
      t2_fixed_r  <= 1'b0;
    end else if (redo) begin
      t2_single_r <= 1'b0;
      t2_redo_r   <= 1'b0;
      t2_fixed_r  <= t2_single_r;
    end else begin
      t2_valid_r  <= t1_valid_r && !interlock;
      t2_single_r <= t1_valid_r && !interlock && (t1_single != '0);
      t2_redo_r   <= t1_valid_r && !interlock && ((t1_single | t1_double) != '0);
      t2_fixed_r  <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (redo) begin
      t2_hit_r <= fixed_hit;
      t2_victim_valid_r <= redo_victim_valid;
      t2_victim_way_r <= redo_victim_way;
      t2_victim_rrip_r <= redo_victim_rrip;
    end else if (t1_valid_r && !interlock) begin
      t2_op_r <= t1_op_r;
      // Decode the op a stage early, because its decodes steer every field of the decision
      t2_kind_r <= t1_kind;
      t2_tagless_r <= pb_bk_tagless(t1_op_r.op);
      t2_core_request_r <= pb_bk_is_core_op(t1_op_r.op);
      t2_read_r <= pb_bk_is_read(t1_op_r.op);
      t2_line_r <= t1_line_r;
      t2_row_r <= t1_fixed;
      t2_hit_r <= t1_hit & ~t1_double;
      t2_double_r <= t1_double;
      t2_single_mask_r <= t1_single;
      t2_hard_r <= hard_valid_r && (hard_set_r == t1_op_r.set) && (t1_single != '0);
      t2_mshr_look_r <= i_mshr_look;
      t2_trk_look_r <= i_trk_look;
      // Take the configuration along, so that the decision starts from registers
      t2_log_mask_r <= t1_log_mask;
      t2_eligible_r <= t1_eligible;
      t2_victim_valid_r <= t1_victim_valid;
      t2_victim_way_r <= t1_victim_way;
      t2_victim_rrip_r <= t1_victim_rrip;
      t2_mem_fill_en_r <= i_cfg.mem_fill_en;
    end
  end

  // Register the decision for T3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_valid_r <= 1'b0;
      t3_write_r <= 1'b0;
      t3_lane_push_valid_r <= 1'b0;
      t3_snoop_push_valid_r <= 1'b0;
      t3_pointer_push_valid_r <= 1'b0;
      t3_dcmd_valid_r <= 1'b0;
      t3_walk_rsp_valid_r <= 1'b0;
      t3_fixed_r <= 1'b0;
      t3_fb_valid_r <= 1'b0;
      t3_mshr_alloc_valid_r <= 1'b0;
      t3_mshr_merge_valid_r <= 1'b0;
      t3_wb_done_valid_r <= 1'b0;
      t3_trk_alloc_valid_r <= 1'b0;
      t3_touch_r <= 1'b0;
    end else begin
      t3_touch_r <= touch_nxt;
      t3_fb_valid_r <= dec_fb_valid;
      t3_mshr_alloc_valid_r <= dec_mshr_alloc_valid;
      t3_mshr_merge_valid_r <= dec_mshr_merge_valid;
      t3_wb_done_valid_r <= dec_wb_done_valid;
      t3_trk_alloc_valid_r <= dec_trk_alloc_valid;
      t3_valid_r <= decide;
      t3_write_r <= decide && !t2_tagless_r;
      t3_lane_push_valid_r <= dec_lane_push_valid;
      t3_snoop_push_valid_r <= dec_snoop_push_valid;
      t3_pointer_push_valid_r <= dec_pointer_push_valid;
      t3_dcmd_valid_r <= dec_dcmd_valid;
      t3_walk_rsp_valid_r <= dec_walk_rsp_valid;
      t3_fixed_r <= decide && t2_fixed_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      t3_set_r <= t2_op_r.set;
      t3_row_r <= t2_row_new;
      t3_old_row_r <= t2_row_r;
      t3_retry_r <= dec_fb.retry;
      t3_line_r <= t2_line_r;
      t3_lane_push_r <= dec_lane_push;
      t3_snoop_push_r <= dec_snoop_push;
      t3_pointer_push_r <= dec_pointer_push;
      t3_dcmd_r <= dec_dcmd;
      t3_walk_rsp_r <= dec_walk_rsp;
      t3_fb_r <= dec_fb;
      t3_mshr_alloc_r <= dec_mshr_alloc;
      t3_mshr_merge_r <= dec_mshr_merge;
      t3_wb_done_r <= dec_wb_done;
      t3_trk_alloc_r <= dec_trk_alloc;
      if (t2_kind_r[BOP_WALK_FLUSH] && t2_double_r[t2_op_r.way]) begin
        t3_walk_rsp_r.status <= WALK_ERROR;
      end
    end
  end

  // Write back the row as it was read when the op retries
  assign t3_row = t3_retry_r ? t3_old_row_r : t3_row_r;

  // Keep the row written this cycle for the read that missed it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else begin
      last_valid_r <= t3_valid_r && t3_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t3_valid_r && t3_write_r) begin
      last_set_r <= t3_set_r;
      last_row_r <= t3_row;
    end
  end

  // Remember the set rewritten after a correction until its next RAM read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_valid_r <= 1'b0;
      hard_set_r   <= '0;
    end else if (t3_fixed_r && t3_write_r) begin
      hard_valid_r <= 1'b1;
      hard_set_r   <= t3_set_r;
    end else if (t1_valid_r && !o_stall && t1_from_ram && t1_checked &&
                 t1_op_r.set == hard_set_r) begin
      hard_valid_r <= 1'b0;
    end
  end

  // Drive T3
  assign o_fb_valid = t3_fb_valid_r;
  assign o_fb = t3_fb_r;
  assign o_mshr_alloc_valid = t3_mshr_alloc_valid_r;
  assign o_mshr_alloc = t3_mshr_alloc_r;
  assign o_mshr_merge_valid = t3_mshr_merge_valid_r;
  assign o_mshr_merge = t3_mshr_merge_r;
  assign o_mshr_wb_done_valid = t3_wb_done_valid_r;
  assign o_mshr_wb_done = t3_wb_done_r;
  assign o_trk_alloc_valid = t3_trk_alloc_valid_r;
  assign o_trk_alloc = t3_trk_alloc_r;
  assign o_lane_push_valid = t3_lane_push_valid_r;
  assign o_lane_push = t3_lane_push_r;
  assign o_snoop_push_valid = t3_snoop_push_valid_r;
  assign o_snoop_push = t3_snoop_push_r;
  assign o_pointer_push_valid = t3_pointer_push_valid_r;
  assign o_pointer_push = t3_pointer_push_r;
  assign o_dcmd_valid = t3_dcmd_valid_r;
  assign o_dcmd = t3_dcmd_r;
  assign o_dcmd_line = t3_line_r;
  assign o_walk_rsp_valid = t3_walk_rsp_valid_r;
  assign o_walk_rsp = t3_walk_rsp_r;

  // Pick the error of the cycle by fixed priority
  always_comb begin
    double_way = '0;
    single_way = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (t2_double_r[way]) begin
        double_way = pb_way_t'(way);
      end
      if (t2_single_mask_r[way]) begin
        single_way = pb_way_t'(way);
      end
    end
    err_valid_nxt = 1'b0;
    err_nxt = '0;
    err_nxt.bank = BANK;
    err_nxt.core = t2_op_r.core;
    err_nxt.set = t2_op_r.set;
    err_nxt.addr = t2_op_r.addr;
    if (ecc_fix) begin
      err_valid_nxt = 1'b1;
      err_nxt.kind  = t2_hard_r ? ERR_TAG_HARD : ERR_TAG_SINGLE;
      err_nxt.way   = single_way;
    end else if (decide && t2_double_r != '0) begin
      err_valid_nxt = 1'b1;
      err_nxt.kind  = ERR_TAG_DOUBLE;
      err_nxt.way   = double_way;
    end
    events_nxt = dec_events;
    events_nxt.tag_corrected = ecc_fix;
    events_nxt.uncorrectable = decide && (t2_double_r != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
      o_events <= '0;
    end else begin
      o_err_valid <= err_valid_nxt;
      o_events <= events_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_err <= err_nxt;
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // The stall found a cycle ahead is the stall of the ops now in T1, T2 and T3
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_stall == (redo || (t1_valid_r && !pb_bk_tagless(
      t1_op_r.op
  ) && ((t2_valid_r && !pb_bk_tagless(
      t2_op_r.op
  ) && (t1_op_r.set == t2_op_r.set)) || (t3_touch_r && (t1_op_r.set == t3_set_r))))))
  else $error("pb_tag_pipe: registered stall differs from the stall of the ops in T1 to T3");

  // The op decodes of T2 are those of its op
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) t2_valid_r |-> $onehot(
      t2_kind_r
  ) && t2_kind_r[t2_op_r.op] && t2_tagless_r == pb_bk_tagless(
      t2_op_r.op
  ) && t2_core_request_r == pb_bk_is_core_op(
      t2_op_r.op
  ) && t2_read_r == pb_bk_is_read(
      t2_op_r.op
  ))
  else $error("pb_tag_pipe: registered op decode differs from the T2 op");

  // A tag error in T2 always holds the pipeline
  // Exactly one of the early beat and the fetch data carries a pointer
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      dec_pointer_push_valid |-> dec_lane_push_valid && !dec_lane_push.idx_ptr.valid &&
      dec_pointer_push.idx_ptr.valid && dec_pointer_push.lane == LANE_PREFETCH)
  else $error("pb_tag_pipe: early pointer beside a data pointer or without a fetch answer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) redo |-> o_stall)
  else $error("pb_tag_pipe: correction cycle without a stall");

  // The pending rows found a cycle ahead are those of the T1 op
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      t1_valid_r |-> t1_on_t3_r == (t3_valid_r && t3_write_r && t3_set_r == t1_op_r.set) &&
      t1_on_last_r == (last_valid_r && last_set_r == t1_op_r.set))
  else $error("pb_tag_pipe: pending-row bypass of the T1 op is stale");

  // The op behind a stall is held for A1
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_stall && i_issue_valid |=> i_issue_valid && $stable(
      i_issue
  ))
  else $error("pb_tag_pipe: issued op dropped during a stall");

  // Two slot ops never meet in the data RAM
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      t3_dcmd_valid_r && (t3_dcmd_r.array_read || t3_dcmd_r.array_write) |=>
      !(t3_dcmd_valid_r && (t3_dcmd_r.array_read || t3_dcmd_r.array_write)))
  else $error("pb_tag_pipe: data RAM commands in consecutive cycles");

  // Only slot ops touch the data RAM
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      decide && dec_dcmd_valid && (dec_dcmd.array_read || dec_dcmd.array_write) |->
      t2_op_r.data_slot)
  else $error("pb_tag_pipe: data RAM access by an op without a data slot");

  // Uncorrectable ways reach T2 invalid, so they neither hit nor keep a line
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_double_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        t2_valid_r && t2_double_r[way] |-> !t2_hit_r[way] && t2_row_r[way] == pb_bk_cleared(
        RRIP_DISTANT
    ))
    else $error("pb_tag_pipe: uncorrectable way reached T2 with its contents");
  end

  // One L1-D owner at most in every row written
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_owner_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        t3_valid_r && t3_write_r && t3_row[way].owner |-> $onehot(
        t3_row[way].sharers
    ))
    else $error("pb_tag_pipe: owner flag without exactly one sharer");
  end

  // A victim is never taken under a tracker
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      dec_mshr_alloc_valid && dec_mshr_alloc.fill && dec_mshr_alloc.answer |->
      !trk_look.set_ways[dec_mshr_alloc.way])
  else $error("pb_tag_pipe: victim chosen under an active tracker");

  // Never a second MSHR on a live line
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      dec_mshr_alloc_valid && t2_op_r.op != BOP_WALK_FLUSH |->
      !(mshr_look.hit && (dec_mshr_alloc.addr == t2_op_r.addr)))
  else $error("pb_tag_pipe: second MSHR allocated on one line");

  // A merge only into an MSHR that takes waiters
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      dec_mshr_merge_valid |-> mshr_look.hit && mshr_look.can_merge)
  else $error("pb_tag_pipe: merge into an MSHR that cannot take it");
`endif

endmodule
