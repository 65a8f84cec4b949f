// Log writer

module pb_log_writer
  import pb_pkg::*;
  import pb_log_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic                i_log_en,
    input pb_log_share_t       i_share,
    input logic          [1:0] i_log_ways,

    // Retire reports from the port
    input logic       i_retire_valid,
    input pb_retire_t i_retire,

    // Log writes on the low channel
    output logic         o_low_valid,
    output pb_bank_req_t o_low_req,
    output pb_line_t     o_low_line,
    input  logic         i_low_ready,

    // Prefetch lane, for the write acknowledgments
    input logic          i_pf_valid,
    input pb_lane_beat_t i_pf_beat,

    // Index updates
    output logic         o_index_valid,
    output pb_bank_req_t o_index_req,
    input  logic         i_index_ready,

    // Readable window and events
    output pb_log_window_t  o_window,
    output pb_core_events_t o_events
);

  localparam int INDEX_W = $bits(pb_log_index_t);
  localparam int SEQ_COUNT_W = LOG_WRITE_SLOT_W + 1;
  localparam int INDEX_COUNT_W = $clog2(INDEX_CORE_QUEUE_DEPTH + 1);
  localparam pb_log_slot_t LAST_SLOT = pb_log_slot_t'(LOG_ENTRIES_PER_LINE - 1);
  localparam logic [SEQ_COUNT_W-1:0] SEQ_FULL = SEQ_COUNT_W'(LOG_WRITE_SLOTS);

  typedef logic [SEQ_COUNT_W-1:0] seq_count_t;

  // Configuration stage
  logic                                  log_en_r;
  pb_log_share_t                         share_r;
  logic                                  share_moved;
  logic                                  share_changed_r;
  logic            [                3:0] fits_by_ways_r;
  pb_log_offset_t                        last_offset_r;
  logic                                  fits_now;
  logic                                  restart;

  // Line buffers
  pb_log_buf_e                           buf_state_r     [LOG_BUFFERS];
  pb_log_buf_e                           buf_state_nxt   [LOG_BUFFERS];
  pb_log_entries_t                       buf_entries_r   [LOG_BUFFERS];
  logic                                  buf_lap_r       [LOG_BUFFERS];
  pb_log_line_t                          buf_line_r      [LOG_BUFFERS];
  logic                                  pack_buf_r;
  logic                                  pack_buf_nxt;
  pb_log_slot_t                          slot_r;
  logic                                  pack_open;
  logic                                  last_slot;
  logic                                  line_room;
  logic                                  take;
  logic                                  drop;
  logic                                  line_done;
  pb_log_slot_t                          slot_nxt;

  // Window
  logic                                  active_r;
  logic                                  wrapped_r;
  logic                                  wrapped_nxt;
  logic                                  lap_r;
  logic                                  lap_nxt;
  pb_log_offset_t                        pack_ptr_r;
  pb_log_offset_t                        pack_ptr_nxt;
  pb_log_line_t                          pack_line_r;
  pb_log_line_t                          pack_line_nxt;
  pb_log_offset_t                        ack_ptr_r;
  pb_log_offset_t                        ack_ptr_nxt;
  pb_log_offset_t                        unacked_r;
  pb_log_offset_t                        unacked_nxt;

  // Offer on the low channel
  logic                                  send_buf_r;
  logic                                  send_buf_nxt;
  logic                                  offer_buf_r;
  logic                                  offer_buf_nxt;
  logic                                  low_valid_r;
  logic                                  low_valid_nxt;
  pb_log_seq_t                           low_seq_r;
  logic                                  offer;
  logic                                  sent;

  // Writes in flight, retired in the order sent
  logic            [LOG_WRITE_SLOTS-1:0] seq_busy_r;
  logic            [LOG_WRITE_SLOTS-1:0] seq_busy_nxt;
  logic            [LOG_WRITE_SLOTS-1:0] seq_acked_r;
  logic            [LOG_WRITE_SLOTS-1:0] seq_acked_nxt;
  logic            [LOG_WRITE_SLOTS-1:0] seq_live_r;
  logic            [LOG_WRITE_SLOTS-1:0] seq_live_nxt;
  seq_count_t                            seq_head_r;
  seq_count_t                            seq_head_nxt;
  seq_count_t                            seq_tail_r;
  seq_count_t                            seq_tail_nxt;
  pb_log_seq_t                           head_seq;
  pb_log_seq_t                           tail_seq;
  logic                                  seq_room;
  logic                                  ack_valid;
  pb_log_seq_t                           ack_seq;
  logic                                  retire_head;
  logic                                  retire_live;

  // Index queue
  pb_log_index_t                         index_in;
  pb_log_index_t                         index_out;
  logic                                  index_push;
  logic                                  index_pop;
  logic                                  index_full;
  logic                                  index_empty;
  logic            [  INDEX_COUNT_W-1:0] index_count;

  // Register the configuration next to the writer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_en_r <= 1'b0;
      share_r <= '0;
      share_changed_r <= 1'b0;
      fits_by_ways_r <= '0;
      last_offset_r <= '0;
    end else begin
      log_en_r <= i_log_en;
      share_r <= i_share;
      share_changed_r <= share_moved;
      for (int unsigned ways = 0; ways < 4; ways++) begin
        fits_by_ways_r[ways] <= pb_log_share_fits(i_share, 2'(ways));
      end
      last_offset_r <= i_share.lines - 1'b1;
    end
  end

  // Restart on a stop or a new share
  // The share is checked against the log ways of this cycle, so no write is
  // offered once a shrink has left it past the capacity.
  assign share_moved = (i_share != share_r);
  assign fits_now = fits_by_ways_r[i_log_ways];
  assign restart = !log_en_r || share_changed_r || !fits_now;

  // Take a report into the packing buffer
  // A line completes only while fewer than LINES - 1 earlier lines wait for
  // their acknowledgment, so the unreadable range never covers the share
  // twice and the window stays exact.
  assign pack_open = (buf_state_r[pack_buf_r] == LBUF_FREE) ||
      (buf_state_r[pack_buf_r] == LBUF_PACK);
  assign last_slot = (slot_r == LAST_SLOT);
  assign line_room = (unacked_r + 1'b1 < share_r.lines) || (share_r.lines == LOG_COUNT_W'(1));
  assign take = i_retire_valid && !restart && pack_open && (!last_slot || line_room);
  assign drop = i_retire_valid && !restart && !take;
  assign line_done = take && last_slot;

  // Offer the oldest full line when a write slot is free
  assign head_seq = seq_head_r[LOG_WRITE_SLOT_W-1:0];
  assign tail_seq = seq_tail_r[LOG_WRITE_SLOT_W-1:0];
  assign seq_room = (seq_tail_r - seq_head_r) != SEQ_FULL;
  assign offer = !low_valid_r && (buf_state_r[send_buf_r] == LBUF_FULL) && seq_room && !restart;
  assign sent = low_valid_r && i_low_ready;

  // Step the buffers
  always_comb begin
    buf_state_nxt = buf_state_r;
    pack_buf_nxt = pack_buf_r;
    send_buf_nxt = send_buf_r;
    offer_buf_nxt = offer_buf_r;
    slot_nxt = slot_r;
    low_valid_nxt = low_valid_r;

    // Pack the report
    if (take) begin
      if (last_slot) begin
        buf_state_nxt[pack_buf_r] = LBUF_FULL;
        pack_buf_nxt = !pack_buf_r;
        slot_nxt = '0;
      end else begin
        buf_state_nxt[pack_buf_r] = LBUF_PACK;
        slot_nxt = slot_r + 1'b1;
      end
    end

    // Put the oldest full line on offer
    if (offer) begin
      buf_state_nxt[send_buf_r] = LBUF_SEND;
      offer_buf_nxt = send_buf_r;
      send_buf_nxt = !send_buf_r;
      low_valid_nxt = 1'b1;
    end

    // Free the buffer once its line is taken
    if (sent) begin
      buf_state_nxt[offer_buf_r] = LBUF_FREE;
      low_valid_nxt = 1'b0;
    end

    // Drop unsent lines on a restart
    // A line already on offer stays there until it is taken, as the channel
    // requires, and its acknowledgment is then ignored.
    if (restart) begin
      for (int index = 0; index < LOG_BUFFERS; index++) begin
        if (buf_state_r[index] != LBUF_SEND) buf_state_nxt[index] = LBUF_FREE;
      end
      pack_buf_nxt = !offer_buf_r;
      send_buf_nxt = !offer_buf_r;
      slot_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < LOG_BUFFERS; index++) buf_state_r[index] <= LBUF_FREE;
      pack_buf_r <= 1'b0;
      send_buf_r <= 1'b0;
      offer_buf_r <= 1'b0;
      slot_r <= '0;
      low_valid_r <= 1'b0;
    end else begin
      buf_state_r <= buf_state_nxt;
      pack_buf_r <= pack_buf_nxt;
      send_buf_r <= send_buf_nxt;
      offer_buf_r <= offer_buf_nxt;
      slot_r <= slot_nxt;
      low_valid_r <= low_valid_nxt;
    end
  end

  // Store entries, and the place of each line as it completes
  always_ff @(posedge i_clk) begin
    if (take) buf_entries_r[pack_buf_r][slot_r] <= i_retire;
    if (line_done) begin
      buf_lap_r[pack_buf_r]  <= lap_r;
      buf_line_r[pack_buf_r] <= pack_line_r;
    end
    if (offer) low_seq_r <= tail_seq;
  end

  // Build the log write on offer
  always_comb begin
    o_low_req = '0;
    o_low_req.core = pb_core_t'(CORE_ID);
    o_low_req.op = RQ_LOG_WRITE;
    o_low_req.id = REQ_ID_W'(low_seq_r);
    o_low_req.log_line = buf_line_r[offer_buf_r];

    o_low_line = '0;
    o_low_line.data[LOG_PACKED_W-1:0] = LOG_PACKED_W'(buf_entries_r[offer_buf_r]);
    o_low_line.data[LOG_CORE_LSB+:CORE_W] = pb_core_t'(CORE_ID);
    o_low_line.data[LOG_LAP_BIT] = buf_lap_r[offer_buf_r];
  end

  assign o_low_valid = low_valid_r;

  // Match acknowledgments to their write slots
  assign ack_valid = i_pf_valid && (i_pf_beat.kind == LB_LOG_ACK);
  assign ack_seq = i_pf_beat.id[LOG_WRITE_SLOT_W-1:0];
  assign retire_head = seq_busy_r[head_seq] &&
      (seq_acked_r[head_seq] || (ack_valid && (ack_seq == head_seq)));
  assign retire_live = retire_head && seq_live_r[head_seq] && !restart;

  always_comb begin
    seq_busy_nxt  = seq_busy_r;
    seq_acked_nxt = seq_acked_r;
    seq_live_nxt  = seq_live_r;
    seq_head_nxt  = seq_head_r;
    seq_tail_nxt  = seq_tail_r;

    // Record the acknowledgment
    if (ack_valid) seq_acked_nxt[ack_seq] = 1'b1;

    // Retire the oldest write once acknowledged
    if (retire_head) begin
      seq_busy_nxt[head_seq] = 1'b0;
      seq_acked_nxt[head_seq] = 1'b0;
      seq_live_nxt[head_seq] = 1'b0;
      seq_head_nxt = seq_head_r + 1'b1;
    end

    // Give the offered line the next slot
    if (offer) begin
      seq_busy_nxt[tail_seq] = 1'b1;
      seq_acked_nxt[tail_seq] = 1'b0;
      seq_live_nxt[tail_seq] = 1'b1;
      seq_tail_nxt = seq_tail_r + 1'b1;
    end

    // Writes of an earlier share no longer move the window
    if (restart) seq_live_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_busy_r  <= '0;
      seq_acked_r <= '0;
      seq_live_r  <= '0;
      seq_head_r  <= '0;
      seq_tail_r  <= '0;
    end else begin
      seq_busy_r  <= seq_busy_nxt;
      seq_acked_r <= seq_acked_nxt;
      seq_live_r  <= seq_live_nxt;
      seq_head_r  <= seq_head_nxt;
      seq_tail_r  <= seq_tail_nxt;
    end
  end

  // Advance the pack and acknowledgment pointers, wrapping at the end of the share
  always_comb begin
    pack_ptr_nxt = pack_ptr_r;
    pack_line_nxt = pack_line_r;
    lap_nxt = lap_r;
    wrapped_nxt = wrapped_r;
    ack_ptr_nxt = ack_ptr_r;
    unacked_nxt = unacked_r;

    // Move to the next line
    if (line_done) begin
      if (pack_ptr_r == last_offset_r) begin
        pack_ptr_nxt = '0;
        pack_line_nxt = share_r.base;
        lap_nxt = !lap_r;
        wrapped_nxt = 1'b1;
      end else begin
        pack_ptr_nxt  = pack_ptr_r + 1'b1;
        pack_line_nxt = pack_line_r + 1'b1;
      end
    end

    // Pass an acknowledged line
    if (retire_live) begin
      ack_ptr_nxt = (ack_ptr_r == last_offset_r) ? '0 : ack_ptr_r + 1'b1;
    end
    if (line_done && !retire_live) begin
      unacked_nxt = unacked_r + 1'b1;
    end else if (retire_live && !line_done) begin
      unacked_nxt = unacked_r - 1'b1;
    end

    // Start again at offset 0, lap 0
    if (restart) begin
      pack_ptr_nxt = '0;
      pack_line_nxt = share_r.base;
      lap_nxt = 1'b0;
      wrapped_nxt = 1'b0;
      ack_ptr_nxt = '0;
      unacked_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      pack_ptr_r <= '0;
      pack_line_r <= '0;
      lap_r <= 1'b0;
      wrapped_r <= 1'b0;
      ack_ptr_r <= '0;
      unacked_r <= '0;
    end else begin
      active_r <= !restart && !share_moved;
      pack_ptr_r <= pack_ptr_nxt;
      pack_line_r <= pack_line_nxt;
      lap_r <= lap_nxt;
      wrapped_r <= wrapped_nxt;
      ack_ptr_r <= ack_ptr_nxt;
      unacked_r <= unacked_nxt;
    end
  end

  // Close the window in the cycle a new share appears, because the stream
  // engines judge it against that share from then on
  always_comb begin
    o_window = '0;
    o_window.active = active_r && !share_moved;
    o_window.wrapped = wrapped_r;
    o_window.lap = lap_r;
    o_window.pack_ptr = pack_ptr_r;
    o_window.ack_ptr = ack_ptr_r;
  end

  // Queue one index update per packed entry, dropped when the queue is full
  always_comb begin
    index_in = '0;
    index_in.addr = i_retire.addr;
    index_in.svb_hit = i_retire.svb_hit;
    index_in.idx_ptr.valid = 1'b1;
    index_in.idx_ptr.line = pack_line_r;
    index_in.idx_ptr.slot = slot_r;
  end

  assign index_push = take && !index_full;

  pb_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(INDEX_CORE_QUEUE_DEPTH)
  ) u_index_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (index_push),
      .i_wdata(index_in),
      .o_full (index_full),
      .i_pop  (index_pop),
      .o_rdata(index_out),
      .o_empty(index_empty),
      .o_count(index_count)
  );

  assign o_index_valid = !index_empty;
  assign index_pop = o_index_valid && i_index_ready;

  always_comb begin
    o_index_req = '0;
    o_index_req.core = pb_core_t'(CORE_ID);
    o_index_req.op = RQ_INDEX_UPDATE;
    o_index_req.addr = index_out.addr;
    o_index_req.idx_ptr = index_out.idx_ptr;
    o_index_req.svb_hit = index_out.svb_hit;
  end

  // Count entries, writes and index updates
  always_comb begin
    o_events                = '0;
    o_events.log_entry      = take;
    o_events.log_entry_drop = drop;
    o_events.log_write      = sent;
    o_events.index_issued   = index_pop;
    o_events.index_drop     = take && index_full;
  end

  logic unused_lane;
  assign unused_lane = ^{i_pf_beat.id[REQ_ID_W-1:LOG_WRITE_SLOT_W], i_pf_beat.addr,
                         i_pf_beat.tracker, i_pf_beat.grant, i_pf_beat.idx_ptr, i_pf_beat.log_bad,
                         i_pf_beat.beat, i_pf_beat.last, i_pf_beat.data, i_pf_beat.poison,
                         index_count};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !check_en_r);

  // Keep the share, log ways and offer of the cycle before in flops
  pb_log_share_t       share_before_r;
  logic          [1:0] log_ways_before_r;
  logic                low_valid_before_r;
  int                  send_count;
  seq_count_t          seq_in_flight;
  int                  seq_count;

  always_ff @(posedge i_clk) begin
    share_before_r <= share_r;
    log_ways_before_r <= i_log_ways;
    low_valid_before_r <= i_rst_n && o_low_valid;
  end

  always_comb begin
    send_count = 0;
    for (int index = 0; index < LOG_BUFFERS; index++) begin
      send_count += int'(buf_state_r[index] == LBUF_SEND);
    end
    seq_in_flight = seq_tail_r - seq_head_r;
    seq_count = int'(seq_in_flight);
  end

  // Handshakes hold their payload until taken
  a_low_held :
  assert property (o_low_valid && !i_low_ready |=> o_low_valid && $stable(
      o_low_req
  ) && $stable(
      o_low_line
  ))
  else $error("pb_log_writer %0d: log write changed before it was taken", CORE_ID);

  a_index_held :
  assert property (o_index_valid && !i_index_ready |=> o_index_valid && $stable(o_index_req))
  else $error("pb_log_writer %0d: index update changed before it was taken", CORE_ID);

  // The index queue never overflows
  a_index_room :
  assert property (index_push |-> !index_full)
  else $error("pb_log_writer %0d: index update pushed into a full queue", CORE_ID);

  a_index_count :
  assert property (int'(index_count) <= INDEX_CORE_QUEUE_DEPTH)
  else $error("pb_log_writer %0d: index queue holds %0d", CORE_ID, index_count);

  // A new write lies inside the share, which fitted the log ways when it was checked
  a_write_in_share :
  assert property (o_low_valid && !low_valid_before_r |->
      int'(o_low_req.log_line) >= int'(share_before_r.base) &&
      int'(o_low_req.log_line) < int'(share_before_r.base) + int'(share_before_r.lines) &&
      pb_log_share_fits(
      share_before_r, log_ways_before_r
  ))
  else
    $error(
        "pb_log_writer %0d: write to log line %0d outside the share", CORE_ID, o_low_req.log_line
    );

  // One line on offer, exactly while the channel is valid
  a_one_offer :
  assert property (send_count == int'(low_valid_r))
  else
    $error("pb_log_writer %0d: %0d buffers on offer, valid %b", CORE_ID, send_count, low_valid_r);

  // Window pointers stay inside the share and agree with the lines in flight
  a_window_range :
  assert property (o_window.active |-> int'(o_window.pack_ptr) < int'(share_r.lines) &&
      int'(o_window.ack_ptr) < int'(share_r.lines))
  else $error("pb_log_writer %0d: window %p outside %0d lines", CORE_ID, o_window, share_r.lines);

  a_window_distance :
  assert property (o_window.active |->
      (int'(ack_ptr_r) + int'(unacked_r)) % int'(share_r.lines) == int'(pack_ptr_r))
  else
    $error(
        "pb_log_writer %0d: ack %0d + %0d lines does not reach pack %0d",
        CORE_ID,
        ack_ptr_r,
        unacked_r,
        pack_ptr_r
    );

  a_window_exact :
  assert property (o_window.active && share_r.lines > LOG_COUNT_W'(1) |-> unacked_r < share_r.lines)
  else
    $error(
        "pb_log_writer %0d: %0d lines unacknowledged in a share of %0d",
        CORE_ID,
        unacked_r,
        share_r.lines
    );

  // Acknowledgments match a write in flight
  a_ack_expected :
  assert property (ack_valid |-> seq_busy_r[ack_seq] && !seq_acked_r[ack_seq] &&
      i_pf_beat.id[REQ_ID_W-1:LOG_WRITE_SLOT_W] == '0)
  else $error("pb_log_writer %0d: acknowledgment for idle write slot %0d", CORE_ID, ack_seq);

  a_seq_bound :
  assert property (seq_count <= LOG_WRITE_SLOTS)
  else $error("pb_log_writer %0d: %0d writes in flight", CORE_ID, seq_count);

  // Each report is logged or dropped
  a_take_or_drop :
  assert property (!(take && drop))
  else $error("pb_log_writer %0d: report both logged and dropped", CORE_ID);

  // An index update carries its entry's hit bit and no stream mark
  a_index_hit :
  assert property (index_push |-> index_in.svb_hit == i_retire.svb_hit &&
      index_in.addr == i_retire.addr)
  else $error("pb_log_writer %0d: index update of %0h lost its hit bit", CORE_ID, i_retire.addr);

  a_index_fields :
  assert property (o_index_valid |-> o_index_req.svb_hit == index_out.svb_hit &&
      !o_index_req.stream_start && !o_index_req.victim_valid)
  else $error("pb_log_writer %0d: index update fields changed on the way out", CORE_ID);
`endif

endmodule
