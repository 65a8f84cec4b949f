// MSHR line and waiter formal harness

module pb_mshr_formal
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter  int LINES        = 2,
    parameter  int USED_ENTRIES = 2,
    localparam int LINE_W       = $clog2(LINES)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_dec_valid,
    input logic          [LINE_W-1:0] i_dec_line,
    input logic                       i_dec_prefetch,
    input logic                       i_dec_answer,
    input logic                       i_take,
    input logic                       i_flight_decide,
    input logic                       i_flight_retry,
    input logic                       i_flight_again,
    input logic                       i_fab_req_ready,
    input logic                       i_fab_data_valid,
    input pb_mshr_t                   i_fab_data_mshr,
    input logic                       i_fab_data_beat,
    input pb_fab_state_e              i_fab_data_state,
    input logic                       i_comp_ack_ready,
    input logic                       i_comp_ack_done_valid,
    input pb_mshr_t                   i_comp_ack_done,
    input logic                       i_promote_valid,
    input logic          [LINE_W-1:0] i_promote_line
);

  localparam int ENTRIES = MSHRS_PER_BANK;
  localparam int HELD_W = $clog2(MSHR_WAITERS + 2);

  typedef logic [HELD_W-1:0] held_t;

  // Place the lines of the proof in one bank and one set
  function automatic pb_line_addr_t line_addr(logic [LINE_W-1:0] line);
    return pb_line_addr_t'(line) << (LINE_ADDR_W - LINE_W);
  endfunction

  function automatic pb_fab_id_t read_id(pb_mshr_t entry);
    return pb_fab_id_t'(pb_bk_txn('0, entry, TXN_READ));
  endfunction

  pb_cfg_t                              cfg;
  pb_bk_look_t                          look;
  pb_bk_mshr_look_t                     mshr_look;
  logic                                 alloc_valid;
  pb_bk_mshr_alloc_t                    alloc;
  logic                                 merge_valid;
  pb_bk_mshr_merge_t                    merge;
  logic                                 dec_alloc_valid;
  pb_bk_mshr_alloc_t                    dec_alloc;
  logic                                 dec_merge_valid;
  pb_bk_mshr_merge_t                    dec_merge;
  logic                                 dec_fb_valid;
  pb_bk_fb_t                            dec_fb;
  logic                                 touch;
  pb_promote_t                          promote;
  logic                                 req_valid;
  pb_bk_mshr_req_t                      req;
  logic                                 req_take;
  logic                                 fb_valid;
  pb_bk_fb_t                            fb;
  pb_fab_data_in_t                      fab_data;
  pb_fab_comp_t                         fab_comp;
  logic                                 fab_req_valid;
  pb_fab_req_t                          fab_req;
  logic                                 comp_ack_valid;
  pb_fab_id_t                           comp_ack;
  pb_line_t                             fill_line;
  logic                                 release_pulse;
  logic                                 walk_wb_live;
  pb_bank_events_t                      events;
  logic                                 err_valid;
  pb_err_rec_t                          err;

  // Request in flight between take and feedback
  logic                                 started_r;
  logic                                 flight_r;
  pb_bk_mshr_req_e                      flight_kind_r;
  pb_mshr_t                             flight_mshr_r;
  logic                                 flight_answer_r;
  pb_line_addr_t                        flight_addr_r;
  pb_bk_waiter_t                        flight_waiter_r;
  logic                                 flight_now;
  logic                                 flight_done;

  // CompAcks on the fabric and waiters given to each entry
  logic              [ENTRIES-1:0]      ack_out_r;
  held_t             [ENTRIES-1:0]      given_r;
  held_t             [ENTRIES-1:0]      held;
  logic              [ENTRIES-1:0]      push;
  logic              [ENTRIES-1:0][1:0] data_expected;
  logic              [ENTRIES-1:0]      pop;

  pb_mshr u_mshr (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (cfg),
      .i_look               (look),
      .o_look               (mshr_look),
      .i_alloc_valid        (alloc_valid),
      .i_alloc              (alloc),
      .i_merge_valid        (merge_valid),
      .i_merge              (merge),
      .i_wb_done_valid      (1'b0),
      .i_wb_done            ('0),
      .i_promote_valid      (i_promote_valid),
      .i_promote            (promote),
      .o_req_valid          (req_valid),
      .o_req                (req),
      .i_req_take           (req_take),
      .i_fb_valid           (fb_valid),
      .i_fb                 (fb),
      .i_fab_data_valid     (i_fab_data_valid),
      .i_fab_data           (fab_data),
      .i_fab_comp_valid     (1'b0),
      .i_fab_comp           (fab_comp),
      .o_fab_req_valid      (fab_req_valid),
      .i_fab_req_ready      (i_fab_req_ready),
      .o_fab_req            (fab_req),
      .o_comp_ack_valid     (comp_ack_valid),
      .i_comp_ack_ready     (i_comp_ack_ready),
      .o_comp_ack           (comp_ack),
      .i_comp_ack_done_valid(i_comp_ack_done_valid),
      .i_comp_ack_done      (i_comp_ack_done),
      .i_fill_idx           ('0),
      .o_fill_line          (fill_line),
      .o_release            (release_pulse),
      .i_wb_collect         (1'b0),
      .o_walk_wb_live       (walk_wb_live),
      .o_events             (events),
      .o_err_valid          (err_valid),
      .o_err                (err)
  );

  // Drive the fabric inputs
  always_comb begin
    cfg = '0;
    cfg.mem_fill_en = 1'b1;
    fab_data = '0;
    fab_data.id = read_id(i_fab_data_mshr);
    fab_data.beat = i_fab_data_beat;
    fab_data.state = i_fab_data_state;
    fab_comp = '0;
    promote = '0;
    promote.addr = line_addr(i_promote_line);
  end

  // Decide one op a cycle as the decision stage does, the request in flight first and else a
  // new core read. Nothing is decided while the decision of the cycle before changes the MSHRs,
  // because the tag pipeline holds an op on the same set until then.
  assign flight_now = flight_r && i_flight_decide && !touch;

  always_comb begin
    look = '0;
    look.addr = flight_now ? flight_addr_r : line_addr(i_dec_line);
    look.skip_mshr_valid = flight_now && (flight_kind_r == MREQ_REPLAY);
    look.skip_mshr = flight_mshr_r;

    dec_alloc = '0;
    dec_alloc.idx = mshr_look.free_idx;
    dec_alloc.kind = MK_DEMAND;
    dec_alloc.addr = look.addr;
    dec_alloc.reserve = 1'b1;
    dec_alloc.fab_send = 1'b1;
    dec_alloc.fill = 1'b1;
    dec_alloc.has_waiter = 1'b1;
    dec_merge = '0;
    dec_merge.idx = mshr_look.idx;
    dec_alloc_valid = 1'b0;
    dec_merge_valid = 1'b0;
    dec_fb = '0;
    dec_fb.src.kind = SRC_MSHR;
    dec_fb.mshr = flight_mshr_r;
    dec_fb.retry = i_flight_retry;
    dec_fb_valid = flight_now;

    if (flight_now) begin
      // Answer, retry, merge or allocate again for a replay
      dec_alloc.waiter = flight_waiter_r;
      dec_alloc.answer = i_dec_answer;
      dec_merge.waiter = flight_waiter_r;
      if (flight_kind_r == MREQ_REPLAY && !i_flight_retry) begin
        if (mshr_look.ack_wait) begin
          dec_fb.retry = 1'b1;
        end else if (mshr_look.hit) begin
          if (mshr_look.can_merge && i_flight_again) begin
            dec_merge_valid = 1'b1;
          end else begin
            dec_fb.retry = 1'b1;
          end
        end else if (i_flight_again) begin
          if (mshr_look.free) begin
            dec_alloc_valid = 1'b1;
          end else begin
            dec_fb.retry = 1'b1;
          end
        end
      end
    end else if (i_dec_valid && !touch) begin
      // Wait, merge or allocate for a new core read
      dec_alloc.kind = i_dec_prefetch ? MK_PREFETCH : MK_DEMAND;
      dec_alloc.answer = i_dec_answer;
      dec_alloc.waiter.op = i_dec_prefetch ? BOP_PREFETCH : BOP_READ_SHARED;
      dec_alloc.waiter.demand = !i_dec_prefetch;
      dec_merge.waiter = dec_alloc.waiter;
      if (mshr_look.ack_wait) begin
        dec_alloc_valid = 1'b0;
      end else if (mshr_look.hit) begin
        dec_merge_valid = mshr_look.can_merge;
      end else begin
        dec_alloc_valid = mshr_look.free && (!i_dec_prefetch || mshr_look.prefetch_ok);
      end
    end
  end

  // Apply the decision a cycle later, as from T3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid <= 1'b0;
      merge_valid <= 1'b0;
      fb_valid <= 1'b0;
    end else begin
      alloc_valid <= dec_alloc_valid;
      merge_valid <= dec_merge_valid;
      fb_valid <= dec_fb_valid;
    end
    alloc <= dec_alloc;
    merge <= dec_merge;
    fb <= dec_fb;
  end

  assign touch = alloc_valid || merge_valid || (fb_valid && !fb.retry);

  // Take one request at a time
  assign req_take = i_take && req_valid && !flight_r && !fb_valid;
  assign flight_done = fb_valid && !fb.retry;

  // Start from a reset, allocate the first entries only, and take fabric events when expected
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (dec_alloc_valid) assume (int'(dec_alloc.idx) < USED_ENTRIES);
    if (i_fab_data_valid) assume (data_expected[i_fab_data_mshr][i_fab_data_beat]);
    if (i_comp_ack_done_valid) assume (ack_out_r[i_comp_ack_done]);
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      flight_r <= 1'b0;
    end else if (req_take) begin
      flight_r <= 1'b1;
    end else if (dec_fb_valid) begin
      flight_r <= 1'b0;
    end
    if (req_take) begin
      flight_kind_r   <= req.kind;
      flight_mshr_r   <= req.mshr;
      flight_answer_r <= req.answer;
      flight_addr_r   <= req.addr;
      flight_waiter_r <= req.waiter;
    end
  end

  initial started_r = 1'b0;

  // Follow the CompAcks that have left toward the fabric pins
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!i_rst_n) begin
        ack_out_r[entry] <= 1'b0;
      end else if (comp_ack_valid && i_comp_ack_ready && comp_ack == read_id(
              pb_mshr_t'(entry)
          )) begin
        ack_out_r[entry] <= 1'b1;
      end else if (i_comp_ack_done_valid && i_comp_ack_done == pb_mshr_t'(entry)) begin
        ack_out_r[entry] <= 1'b0;
      end
    end
  end

  // Count the waiters given to each entry less those answered or passed on
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      push[entry] = (alloc_valid && alloc.has_waiter && alloc.idx == pb_mshr_t'(entry)) ||
          (merge_valid && merge.idx == pb_mshr_t'(entry));
      pop[entry] = flight_done && (flight_mshr_r == pb_mshr_t'(entry)) &&
          ((flight_kind_r == MREQ_REPLAY) || (flight_kind_r == MREQ_FILL && flight_answer_r) ||
           (flight_kind_r == MREQ_CMO_DONE));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!i_rst_n) begin
        given_r[entry] <= '0;
      end else begin
        given_r[entry] <= given_r[entry] + held_t'(push[entry]) - held_t'(pop[entry]);
      end
    end
  end

  // Count the waiters each entry holds, in its list or as a first requester still to replay
  // or to answer from the fill or the CMO completion
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_held
    assign data_expected[entry] = u_mshr.g_entry[entry].u_entry.o_data_expected;

    assign held[entry] = (u_mshr.g_entry[entry].u_entry.valid_r &&
                          u_mshr.g_entry[entry].u_entry.read_live_r) ?
        held_t'(u_mshr.g_entry[entry].u_entry.waiter_count_r) +
        held_t'(u_mshr.g_entry[entry].u_entry.first_replay_r) +
        held_t'(u_mshr.g_entry[entry].u_entry.first_valid_r &&
                ((u_mshr.g_entry[entry].u_entry.fill_r &&
                  u_mshr.g_entry[entry].u_entry.answer_r &&
                  !u_mshr.g_entry[entry].u_entry.fill_done_r) ||
                 (u_mshr.g_entry[entry].u_entry.kind_r == MK_CMO))) : '0;

    // Hold every waiter until it is answered once
    a_waiters_held :
    assert property (@(posedge i_clk) !i_rst_n || (held[entry] == given_r[entry]));

    // Read one line from one entry at a time
    for (genvar other = entry + 1; other < ENTRIES; other++) begin : g_other
      logic same_read;

      assign same_read = u_mshr.g_entry[entry].u_entry.o_outstanding &&
          u_mshr.g_entry[other].u_entry.o_outstanding &&
          (u_mshr.g_entry[entry].u_entry.addr_r == u_mshr.g_entry[other].u_entry.addr_r);

      a_one_read :
      assert property (@(posedge i_clk) !i_rst_n || !same_read);
    end
  end

endmodule
