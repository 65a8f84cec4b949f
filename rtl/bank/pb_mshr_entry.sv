// One bank MSHR

module pb_mshr_entry
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_alloc_valid,
    input  pb_bk_mshr_alloc_t       i_alloc,
    input  logic                    i_merge_valid,
    input  pb_bk_waiter_t           i_merge_waiter,
    input  logic                    i_promote,
    input  logic                    i_wb_done_valid,
    input  logic                    i_wb_done_pushed,
    input  logic                    i_fab_sent,
    input  logic                    i_data_valid,
    input  logic                    i_data_beat,
    input  pb_fab_state_e           i_data_state,
    input  pb_beat_data_t           i_data,
    input  pb_beat_poison_t         i_data_poison,
    input  logic                    i_read_comp,
    input  logic                    i_wb_comp,
    input  logic                    i_ack_sent,
    input  logic                    i_ack_done,
    input  logic                    i_req_take,
    input  logic                    i_fb_valid,
    input  logic                    i_fb_retry,
    output logic                    o_valid,
    output pb_bk_mshr_kind_e        o_kind,
    output pb_line_addr_t           o_addr,
    output pb_set_t                 o_set,
    output pb_way_t                 o_way,
    output logic                    o_read_live,
    output logic                    o_wb_live,
    output pb_line_addr_t           o_wb_addr,
    output logic                    o_reserve,
    output logic                    o_can_merge,
    output logic                    o_outstanding,
    output logic                    o_send,
    output pb_fab_req_op_e          o_fab_op,
    output logic                    o_fab_prefetch,
    output logic              [1:0] o_data_expected,
    output logic                    o_read_comp_expected,
    output logic                    o_wb_comp_expected,
    output logic                    o_req_valid,
    output pb_bk_mshr_req_t         o_req,
    output logic                    o_in_flight,
    output logic                    o_ack_pending,
    output logic                    o_ack_due,
    output pb_core_t                o_core,
    output pb_line_t                o_fill_line,
    output logic                    o_fill_poisoned,
    output logic                    o_release
);

  localparam int WAITER_COUNT_W = $clog2(MSHR_WAITERS + 1);
  localparam int WAITER_IDX_W = (MSHR_WAITERS > 1) ? $clog2(MSHR_WAITERS) : 1;

  typedef logic [WAITER_COUNT_W-1:0] waiter_count_t;
  typedef logic [WAITER_IDX_W-1:0] waiter_idx_t;

  // Demand waiters replay ahead of prefetches. Fetch and data requests never
  // share a channel with prefetches, so order within each channel holds.
  function automatic logic demand_op(pb_bk_op_e op);
    return op inside {BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE};
  endfunction

  // Identity of the transaction
  logic valid_r;
  logic valid_nxt;
  pb_bk_mshr_kind_e kind_r;
  pb_bk_mshr_kind_e kind_nxt;
  pb_line_addr_t addr_r;
  pb_set_t set_r;
  pb_way_t way_r;
  logic reserve_r;
  logic reserve_nxt;
  pb_fab_req_op_e fab_op_r;
  logic fab_prefetch_r;

  // Read and fill progress
  logic read_live_r;
  logic read_live_nxt;
  logic fill_r;
  logic answer_r;
  logic send_r;
  logic send_nxt;
  logic sent_r;
  logic sent_nxt;
  logic [1:0] beats_r;
  logic [1:0] beats_nxt;
  pb_fab_state_e fab_state_r;
  logic fill_done_r;
  logic fill_done_nxt;
  logic cmo_comp_r;
  logic cmo_comp_nxt;
  logic ack_r;
  logic ack_nxt;
  logic ack_out_r;
  logic ack_out_nxt;

  // Owned writeback
  logic wb_live_r;
  logic wb_live_nxt;
  pb_line_addr_t wb_addr_r;
  logic wb_wait_r;
  logic wb_wait_nxt;
  logic local_done_r;
  logic local_done_nxt;

  // First requester and merged waiters
  logic first_valid_r;
  pb_bk_waiter_t first_r;
  logic first_replay_r;
  logic first_replay_nxt;
  pb_bk_waiter_t waiter_r[MSHR_WAITERS];
  pb_bk_waiter_t waiter_nxt[MSHR_WAITERS];
  waiter_count_t waiter_count_r;
  waiter_count_t waiter_count_nxt;
  logic demand_found;
  waiter_idx_t demand_idx;
  waiter_idx_t replay_idx_nxt;
  waiter_idx_t replay_idx_r;
  logic waiting_r;

  // Request to the arbiter
  logic in_flight_r;
  logic in_flight_nxt;
  pb_bk_mshr_req_e flight_kind_r;
  logic flight_first_r;
  waiter_idx_t flight_idx_r;
  logic fill_ready;
  logic replay_ready;
  logic cmo_ready;
  logic fb_done;
  logic release_nxt;
  logic release_r;
  logic unused_alloc_idx;

  // Fill buffer
  pb_beat_data_t fill_data_r[BEATS_PER_LINE];
  pb_beat_poison_t fill_poison_r[BEATS_PER_LINE];

  // Pick the waiter to replay next, the oldest demand, else the oldest. The
  // pick is made from the next list and registered, because the offer to the
  // arbiter is on the bank's critical path.
  always_comb begin
    demand_found = 1'b0;
    demand_idx   = '0;
    for (int slot = MSHR_WAITERS - 1; slot >= 0; slot--) begin
      if ((slot < int'(waiter_count_nxt)) && demand_op(waiter_nxt[slot].op)) begin
        demand_found = 1'b1;
        demand_idx   = waiter_idx_t'(slot);
      end
    end
    replay_idx_nxt = demand_found ? demand_idx : '0;
  end

  // Offer the next request
  assign fill_ready = fill_r && !fill_done_r && (beats_r == 2'b11) && !wb_wait_r;
  assign replay_ready = fill_done_r && (first_replay_r || waiting_r);
  assign cmo_ready = (kind_r == MK_CMO) && cmo_comp_r;
  assign o_req_valid = valid_r && read_live_r && !in_flight_r &&
      (fill_ready || replay_ready || cmo_ready);

  always_comb begin
    o_req = '0;
    o_req.addr = addr_r;
    o_req.set = set_r;
    o_req.way = way_r;
    o_req.fab_state = fab_state_r;
    o_req.waiter = first_r;
    if (cmo_ready) begin
      o_req.kind = MREQ_CMO_DONE;
    end else if (fill_ready) begin
      o_req.kind   = MREQ_FILL;
      o_req.answer = answer_r && first_valid_r;
    end else begin
      o_req.kind = MREQ_REPLAY;
      if (!first_replay_r) begin
        o_req.waiter = waiter_r[replay_idx_r];
      end
    end
  end

  // Track the request between issue and feedback
  assign fb_done = i_fb_valid && !i_fb_retry;

  always_comb begin
    in_flight_nxt = in_flight_r;
    if (i_req_take) begin
      in_flight_nxt = 1'b1;
    end else if (i_fb_valid) begin
      in_flight_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_kind_r  <= MREQ_FILL;
      flight_first_r <= 1'b0;
      flight_idx_r   <= '0;
    end else if (i_req_take) begin
      flight_kind_r  <= o_req.kind;
      flight_first_r <= first_replay_r;
      flight_idx_r   <= replay_idx_r;
    end
  end

  // Remove a replayed waiter and close the list up behind it
  always_comb begin
    for (int slot = 0; slot < MSHR_WAITERS; slot++) begin
      waiter_nxt[slot] = waiter_r[slot];
    end
    waiter_count_nxt = waiter_count_r;
    first_replay_nxt = first_replay_r;
    if (i_alloc_valid) begin
      waiter_count_nxt = '0;
      first_replay_nxt = i_alloc.fill && i_alloc.has_waiter && !i_alloc.answer;
    end else if (fb_done && (flight_kind_r == MREQ_REPLAY)) begin
      if (flight_first_r) begin
        first_replay_nxt = 1'b0;
      end else begin
        for (int slot = 0; slot < MSHR_WAITERS - 1; slot++) begin
          if (slot >= int'(flight_idx_r)) begin
            waiter_nxt[slot] = waiter_r[slot+1];
          end
        end
        waiter_count_nxt = waiter_count_r - 1'b1;
      end
    end else if (i_merge_valid) begin
      waiter_nxt[waiter_count_r[WAITER_IDX_W-1:0]] = i_merge_waiter;
      waiter_count_nxt = waiter_count_r + 1'b1;
    end
  end

  // Follow the fabric read, the fill and the replays
  always_comb begin
    kind_nxt = kind_r;
    read_live_nxt = read_live_r;
    reserve_nxt = reserve_r;
    send_nxt = send_r;
    sent_nxt = sent_r;
    beats_nxt = beats_r;
    fill_done_nxt = fill_done_r;
    cmo_comp_nxt = cmo_comp_r;
    ack_nxt = ack_r;
    ack_out_nxt = ack_out_r;
    wb_live_nxt = wb_live_r;
    wb_wait_nxt = wb_wait_r;
    local_done_nxt = local_done_r;

    if (i_alloc_valid) begin
      kind_nxt = i_alloc.kind;
      read_live_nxt = i_alloc.fill || (i_alloc.kind == MK_CMO);
      reserve_nxt = i_alloc.reserve;
      send_nxt = i_alloc.fab_send;
      sent_nxt = 1'b0;
      beats_nxt = '0;
      fill_done_nxt = 1'b0;
      cmo_comp_nxt = 1'b0;
      ack_nxt = 1'b0;
      ack_out_nxt = 1'b0;
      wb_live_nxt = i_alloc.wb_valid;
      wb_wait_nxt = i_alloc.wb_valid && i_alloc.wb_wait;
      local_done_nxt = !(i_alloc.wb_valid && i_alloc.wb_wait);
    end else begin
      // Promote a prefetch that a demand joined or a fetch claimed
      if ((kind_r == MK_PREFETCH) && (i_promote || (i_merge_valid && (demand_op(
              i_merge_waiter.op
          ) || i_merge_waiter.hurry)))) begin
        kind_nxt = MK_DEMAND;
      end

      // Hand the fabric request over
      if (i_fab_sent) begin
        send_nxt = 1'b0;
        sent_nxt = 1'b1;
      end

      // Collect read data and completions
      if (i_data_valid) begin
        beats_nxt[i_data_beat] = 1'b1;
      end
      if (i_read_comp) begin
        cmo_comp_nxt = 1'b1;
      end
      if (i_wb_comp) begin
        wb_live_nxt = 1'b0;
      end

      // Send a held CMO once its local step and writeback are over
      if ((kind_r == MK_CMO) && read_live_r && !send_r && !sent_r && local_done_r &&
          !wb_live_r) begin
        send_nxt = 1'b1;
      end

      // Apply the feedback of the request in flight
      if (fb_done) begin
        case (flight_kind_r)
          MREQ_FILL: begin
            fill_done_nxt = 1'b1;
            ack_nxt = 1'b1;
            if (fill_r) begin
              reserve_nxt = 1'b0;
            end
            if (!first_replay_r && (waiter_count_r == '0)) begin
              read_live_nxt = 1'b0;
            end
          end
          MREQ_REPLAY: begin
            if ((waiter_count_nxt == '0) && !first_replay_nxt) begin
              read_live_nxt = 1'b0;
            end
          end
          MREQ_CMO_DONE: begin
            read_live_nxt = 1'b0;
          end
          default: begin
            read_live_nxt = 1'b0;
          end
        endcase
      end

      // Hold the line until the CompAck has left on the fabric pins, not just
      // until the fabric interface has queued it
      if (i_ack_sent) begin
        ack_nxt = 1'b0;
        ack_out_nxt = 1'b1;
      end
      if (i_ack_done) begin
        ack_out_nxt = 1'b0;
      end
    end

    // Finish the local step, which may end in the allocating cycle
    if (i_wb_done_valid) begin
      wb_wait_nxt = 1'b0;
      local_done_nxt = 1'b1;
      if (!i_wb_done_pushed) begin
        wb_live_nxt = 1'b0;
      end
    end
  end

  // Keep the entry until the read, its writeback and its CompAck are over
  assign valid_nxt = i_alloc_valid || read_live_nxt || wb_live_nxt || ack_nxt || ack_out_nxt;
  assign release_nxt = valid_r && ((read_live_r && !read_live_nxt) ||
      (wb_live_r && !wb_live_nxt) || (reserve_r && !reserve_nxt) || !valid_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      kind_r <= MK_DEMAND;
      read_live_r <= 1'b0;
      reserve_r <= 1'b0;
      send_r <= 1'b0;
      sent_r <= 1'b0;
      beats_r <= '0;
      fill_done_r <= 1'b0;
      cmo_comp_r <= 1'b0;
      ack_r <= 1'b0;
      ack_out_r <= 1'b0;
      wb_live_r <= 1'b0;
      wb_wait_r <= 1'b0;
      local_done_r <= 1'b0;
      first_replay_r <= 1'b0;
      waiter_count_r <= '0;
      waiting_r <= 1'b0;
      replay_idx_r <= '0;
      in_flight_r <= 1'b0;
      release_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      kind_r <= kind_nxt;
      read_live_r <= read_live_nxt;
      reserve_r <= reserve_nxt;
      send_r <= send_nxt;
      sent_r <= sent_nxt;
      beats_r <= beats_nxt;
      fill_done_r <= fill_done_nxt;
      cmo_comp_r <= cmo_comp_nxt;
      ack_r <= ack_nxt;
      ack_out_r <= ack_out_nxt;
      wb_live_r <= wb_live_nxt;
      wb_wait_r <= wb_wait_nxt;
      local_done_r <= local_done_nxt;
      first_replay_r <= first_replay_nxt;
      waiter_count_r <= waiter_count_nxt;
      waiting_r <= (waiter_count_nxt != '0);
      replay_idx_r <= replay_idx_nxt;
      in_flight_r <= in_flight_nxt;
      release_r <= release_nxt;
    end
  end

  // Hold the fields of the allocation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= 1'b0;
      answer_r <= 1'b0;
      first_valid_r <= 1'b0;
    end else if (i_alloc_valid) begin
      fill_r <= i_alloc.fill;
      answer_r <= i_alloc.answer;
      first_valid_r <= i_alloc.has_waiter;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      addr_r <= i_alloc.addr;
      set_r <= i_alloc.set;
      way_r <= i_alloc.way;
      fab_op_r <= i_alloc.fab_op;
      fab_prefetch_r <= i_alloc.fab_prefetch;
      first_r <= i_alloc.waiter;
      wb_addr_r <= i_alloc.wb_addr;
    end
    for (int slot = 0; slot < MSHR_WAITERS; slot++) begin
      waiter_r[slot] <= waiter_nxt[slot];
    end
  end

  // Write the fill buffer and the granted state
  always_ff @(posedge i_clk) begin
    if (i_data_valid) begin
      fill_data_r[i_data_beat] <= i_data;
      fill_poison_r[i_data_beat] <= i_data_poison;
      fab_state_r <= i_data_state;
    end
  end

  // Drop the index, decoded outside
  assign unused_alloc_idx = ^i_alloc.idx;

  // Present the state
  assign o_valid = valid_r;
  assign o_kind = kind_r;
  assign o_addr = addr_r;
  assign o_set = set_r;
  assign o_way = way_r;
  assign o_read_live = valid_r && read_live_r;
  assign o_wb_live = valid_r && wb_live_r;
  assign o_wb_addr = wb_addr_r;
  assign o_reserve = valid_r && reserve_r;
  assign o_can_merge = valid_r && read_live_r && fill_r && !fill_done_r &&
      (kind_r inside {MK_DEMAND, MK_PREFETCH}) && (int'(waiter_count_r) < MSHR_WAITERS);
  assign o_outstanding = valid_r && read_live_r && !fill_done_r;
  assign o_send = valid_r && send_r;
  assign o_fab_op = fab_op_r;
  assign o_fab_prefetch = fab_prefetch_r && (kind_r == MK_PREFETCH);
  assign o_data_expected = (valid_r && fill_r && sent_r) ? ~beats_r : 2'b00;
  assign o_read_comp_expected = valid_r && (kind_r == MK_CMO) && sent_r && !cmo_comp_r;
  assign o_wb_comp_expected = valid_r && wb_live_r && !wb_wait_r;
  assign o_in_flight = in_flight_r;
  assign o_ack_pending = valid_r && (ack_r || ack_out_r);
  assign o_ack_due = valid_r && ack_r;
  assign o_core = first_r.core;
  assign o_fill_line.data = {fill_data_r[1], fill_data_r[0]};
  assign o_fill_line.poison = {fill_poison_r[1], fill_poison_r[0]};
  assign o_fill_poisoned = (beats_r[0] && (fill_poison_r[0] != '0)) ||
      (beats_r[1] && (fill_poison_r[1] != '0));
  assign o_release = release_r;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Allocation and merge rules
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_alloc_valid |-> !valid_r)
  else $error("pb_mshr_entry: allocation of a live entry");

  a_alloc_has_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_alloc_valid |-> i_alloc.fill || i_alloc.wb_valid || (i_alloc.kind == MK_CMO))
  else $error("pb_mshr_entry: allocation with neither a read nor a writeback");

  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_merge_valid |-> o_can_merge)
  else $error("pb_mshr_entry: merge into an entry that cannot take a waiter");

  a_waiters_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(waiter_count_r) <= MSHR_WAITERS)
  else $error("pb_mshr_entry: more than %0d waiters", MSHR_WAITERS);

  // Waiters leave only by a completed replay
  a_waiters_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      valid_r && !i_alloc_valid && !(fb_done && flight_kind_r == MREQ_REPLAY) |->
      waiter_count_nxt >= waiter_count_r)
  else $error("pb_mshr_entry: waiter lost");

  a_read_ends_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      read_live_r && !read_live_nxt && fill_r && !i_alloc_valid |->
      waiter_count_nxt == '0 && !first_replay_nxt)
  else $error("pb_mshr_entry: read ended with waiters left");

  // Request handshake
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_req_take |-> o_req_valid)
  else $error("pb_mshr_entry: request taken that was not offered");

  a_fb_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_fb_valid |-> in_flight_r)
  else $error("pb_mshr_entry: feedback with no request in flight");

  // Fabric events only when expected
  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_data_valid |-> o_data_expected[i_data_beat])
  else $error("pb_mshr_entry: read data not expected");

  a_wb_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_wb_done_valid |-> (valid_r && wb_live_r) || (i_alloc_valid && i_alloc.wb_valid))
  else $error("pb_mshr_entry: writeback done for an entry that owns none");

  a_ack_handed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_ack_sent |-> ack_r && !ack_out_r)
  else $error("pb_mshr_entry: CompAck handed over twice");

  a_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_fab_sent |-> send_r && !sent_r)
  else $error("pb_mshr_entry: fabric request sent twice");
`endif

endmodule
