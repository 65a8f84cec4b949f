// Stream engine of one core

module pb_stream_engine
  import pb_pkg::*;
  import pb_stream_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and log state
    input logic                 i_stream_en,
    input pb_log_share_t        i_shares   [NUM_CORES],
    input logic           [1:0] i_log_ways,
    input pb_log_window_t       i_windows  [NUM_CORES],

    // Demand fetch with a valid index pointer
    input logic          i_fetch_ptr_valid,
    input pb_line_addr_t i_fetch_ptr_addr,
    input pb_idx_ptr_t   i_fetch_ptr,

    // Every fetch looked up in the SVB
    input logic          i_lookup_valid,
    input pb_line_addr_t i_lookup_addr,

    // InvalidateI entering the core's ordered queue
    input logic          i_inval_valid,
    input pb_line_addr_t i_inval_addr,

    // Prefetch lane
    input logic          i_pf_valid,
    input pb_lane_beat_t i_pf_beat,

    // Low channel toward the banks
    output logic         o_low_valid,
    output pb_bank_req_t o_low_req,
    input  logic         i_low_ready,

    // SVB allocation, skip check and endings
    output logic                             o_alloc_valid,
    output pb_line_addr_t                    o_alloc_addr,
    output logic          [    STREAM_W-1:0] o_alloc_stream,
    output logic          [STREAM_GEN_W-1:0] o_alloc_gen,
    input  logic                             i_alloc_ready,
    input  logic          [       SVB_W-1:0] i_alloc_entry,
    output pb_line_addr_t                    o_probe_addr,
    input  logic                             i_probe_hit,
    input  pb_svb_end_t                      i_end         [SVB_END_KINDS],

    output pb_core_events_t o_events
);

  localparam int LOW_SOURCES = STREAMS + 1;
  localparam int PREFETCH_SOURCE = STREAMS;
  localparam int PREFETCH_QUEUE_DEPTH = 2;
  localparam int RANGE_OWED_W = 4;

  localparam int PREFETCH_W = $bits(pb_stream_prefetch_t);

  if (STREAMS % 2 != 0) begin : g_streams_check
    $error(
        "pb_stream_engine: range endings are counted in pairs of streams, STREAMS is %0d", STREAMS
    );
  end

  // Pointers from the fetch data and from the prefetch lane
  logic                                                     data_ptr_valid;
  logic                                                     lane_ptr_valid;
  logic                                                     hold_ptr_valid_r;
  pb_line_addr_t                                            hold_ptr_addr_r;
  pb_idx_ptr_t                                              hold_ptr_r;
  logic                                                     hold_ptr_load;
  logic                                                     fetch_ptr_valid;
  pb_line_addr_t                                            fetch_ptr_addr;
  pb_idx_ptr_t                                              fetch_ptr;
  logic                                                     ptr_valid;
  pb_log_line_t                                             ptr_line;

  // Capacity and stream setup
  pb_share_end_t                                            capacity;
  logic                                                     setup_valid;
  logic                                                     lane_ptr_ok;
  logic                                                     fetch_ptr_ok;
  logic                                                     start_free;
  logic                                                     start_read;
  logic                [                       STREAMS-1:0] read_start;
  pb_stream_setup_t                                         setup;
  logic                [                       STREAMS-1:0] replace;
  logic                [                       STREAMS-1:0] setup_here;

  // Least recently active stream
  logic                [                       STREAMS-1:0] older_r            [          STREAMS];
  logic                [                       STREAMS-1:0] older_nxt          [          STREAMS];
  logic                [                       STREAMS-1:0] older_touched      [          STREAMS];
  logic                [                       STREAMS-1:0] victim;
  logic                [                       STREAMS-1:0] quiet;
  logic                [                       STREAMS-1:0] settled;
  logic                [                       STREAMS-1:0] pool;
  logic                                                     ptr_take;
  pb_stream_t                                               victim_idx;
  logic                [                       STREAMS-1:0] stream_touch;

  // Streams
  pb_stream_view_t                                          views              [          STREAMS];
  logic                [                       STREAMS-1:0] issue_req;
  pb_log_entry_t                                            heads              [          STREAMS];
  logic                [                       STREAMS-1:0] head_first;
  logic                [                       STREAMS-1:0] pop;
  logic                [                       STREAMS-1:0] held;
  logic                [                       STREAMS-1:0] staged;
  logic                [                       STREAMS-1:0] block_issued;
  logic                [                       STREAMS-1:0] block_alloc;
  logic                [                       STREAMS-1:0] block_dropped;
  logic                [                       STREAMS-1:0] read_req;
  pb_log_line_t                                             read_line          [          STREAMS];
  logic                [                       STREAMS-1:0] read_grant;
  logic                [                       STREAMS-1:0] end_range;

  // Log line check
  logic                [                       STREAMS-1:0] line_valid;
  logic                [                       STREAMS-1:0] line_back;
  pb_line_result_t                                          line_result;
  logic                [             STREAM_FIFO_DEPTH-1:0] fifo_write;
  pb_log_entry_t                                            fifo_data          [STREAM_FIFO_DEPTH];
  logic                                                     check_log_bad;
  logic                                                     check_end_check;
  logic                                                     check_end_bad;
  logic                                                     check_end_order;

  // Probe stage
  logic                [                       STREAMS-1:0] issue_grant;
  logic                [                      STREAM_W-1:0] issue_idx;
  logic                                                     issue_any;
  logic                                                     issue_fire;
  logic                                                     probe_valid_r;
  pb_log_entry_t                                            probe_entry_r;
  pb_stream_t                                               probe_stream_r;
  pb_stream_gen_t                                           probe_gen_r;
  logic                                                     probe_first_r;
  logic                                                     probe_live;
  logic                                                     probe_pause;
  pb_stream_gen_t                                           probe_gen_now;
  logic                                                     probe_stale;
  logic                                                     probe_dup;
  logic                                                     probe_recent;
  logic                                                     probe_skip;
  logic                                                     probe_looked_up;
  logic                                                     skip_pause;
  logic                                                     probe_move;
  logic                                                     probe_free;

  // Allocation stage
  logic                                                     alloc_valid_r;
  pb_line_addr_t                                            alloc_addr_r;
  pb_stream_t                                               alloc_stream_r;
  pb_stream_gen_t                                           alloc_gen_r;
  logic                                                     alloc_pause_r;
  logic                                                     alloc_first_r;
  logic                                                     alloc_start;
  logic                                                     alloc_fire;
  logic                                                     alloc_free;
  logic                                                     alloc_drop;
  logic                                                     alloc_withdraw;
  logic                [                       STREAMS-1:0] block_withdrawn;

  // Prefetches waiting for the low channel
  pb_stream_prefetch_t                                      prefetch_push;
  logic                [                    PREFETCH_W-1:0] prefetch_head_bits;
  pb_stream_prefetch_t                                      prefetch_head;
  logic                                                     prefetch_full;
  logic                                                     prefetch_empty;
  logic                                                     prefetch_pop;
  logic                [$clog2(PREFETCH_QUEUE_DEPTH+1)-1:0] prefetch_count;

  // Low channel
  logic                [                   LOW_SOURCES-1:0] low_request;
  logic                [                   LOW_SOURCES-1:0] low_grant;
  logic                [           $clog2(LOW_SOURCES)-1:0] low_idx;
  logic                                                     low_any;
  logic                                                     low_prefetch;
  logic                                                     low_free;
  logic                                                     turn_load;
  logic                                                     low_load;
  logic                                                     low_valid_r;
  pb_bank_req_t                                             low_req_r;
  pb_bank_req_t                                             start_req;
  pb_bank_req_t                                             turn_req;
  pb_prefetch_id_t                                          start_id;
  pb_prefetch_id_t                                          read_id;
  pb_stream_gen_t                                           victim_gen;
  logic                                                     victim_read_out;

  // Events
  logic                [                  RANGE_OWED_W-1:0] range_owed_r;
  logic                [                  RANGE_OWED_W-1:0] range_owed_nxt;
  logic                [                  RANGE_OWED_W-1:0] range_sum;
  logic                [                  RANGE_OWED_W-1:0] range_new;
  logic                [                  RANGE_OWED_W-1:0] skip_owed_r;
  logic                [                  RANGE_OWED_W-1:0] skip_owed_nxt;
  logic                [                  RANGE_OWED_W-1:0] skip_sum;
  logic                                                     ptr_replaced;
  logic                                                     ptr_dropped;
  logic                [                  RANGE_OWED_W-1:0] lost_owed_r;
  logic                [                  RANGE_OWED_W-1:0] lost_owed_nxt;
  logic                [                  RANGE_OWED_W-1:0] lost_sum;
  pb_core_events_t                                          events_nxt;
  pb_core_events_t                                          events_r;

  assign capacity = pb_log_capacity(i_log_ways);

  // Take a pointer from the prefetch lane first. A fetch pointer of the same
  // cycle waits a cycle in the hold register, and one that finds the register
  // taken replaces it, so at most one pointer a cycle is dropped.
  assign lane_ptr_valid = i_stream_en && i_pf_valid && (i_pf_beat.kind == LB_POINTER) &&
      i_pf_beat.idx_ptr.valid;
  assign data_ptr_valid = i_stream_en && i_fetch_ptr_valid && i_fetch_ptr.valid;
  assign hold_ptr_load = data_ptr_valid && (lane_ptr_valid || hold_ptr_valid_r);

  // Take the held pointer ahead of the fetch data's. The lane beat's decode
  // is late, so it picks between this and the lane pointer only at the end.
  always_comb begin
    if (hold_ptr_valid_r) begin
      fetch_ptr_addr = hold_ptr_addr_r;
      fetch_ptr      = hold_ptr_r;
    end else begin
      fetch_ptr_addr = i_fetch_ptr_addr;
      fetch_ptr      = i_fetch_ptr;
    end
  end

  assign fetch_ptr_valid = (hold_ptr_valid_r && i_stream_en) || data_ptr_valid;
  assign ptr_valid = lane_ptr_valid || fetch_ptr_valid;
  assign ptr_line = lane_ptr_valid ? i_pf_beat.idx_ptr.line : fetch_ptr.line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_ptr_valid_r <= 1'b0;
    end else begin
      hold_ptr_valid_r <= hold_ptr_load || (hold_ptr_valid_r && lane_ptr_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_ptr_load) begin
      hold_ptr_addr_r <= i_fetch_ptr_addr;
      hold_ptr_r      <= i_fetch_ptr;
    end
  end

  // Look up the share of a new stream
  pb_stream_lookup u_lookup (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lane_ptr_valid(lane_ptr_valid),
      .i_lane_ptr_addr (i_pf_beat.addr),
      .i_lane_ptr      (i_pf_beat.idx_ptr),
      .i_fetch_ptr_addr(fetch_ptr_addr),
      .i_fetch_ptr     (fetch_ptr),
      .i_take          (ptr_take),
      .i_fetch_stream  (victim_idx),
      .i_shares        (i_shares),
      .i_windows       (i_windows),
      .i_capacity      (capacity),
      .o_lane_ok       (lane_ptr_ok),
      .o_fetch_ptr_ok  (fetch_ptr_ok),
      .o_setup_valid   (setup_valid),
      .o_setup         (setup)
  );

  // Make the touched streams most recent, in order of number
  function automatic void make_recent(ref logic [STREAMS-1:0] older[STREAMS],
                                      input logic [STREAMS-1:0] touch);
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (touch[stream]) begin
        older[stream] = '0;
        for (int other = 0; other < STREAMS; other++) begin
          if (other != stream) begin
            older[other][stream] = 1'b1;
          end
        end
      end
    end
  endfunction

  // Apply this cycle's consumed block first, so that a pointer replaces the
  // stream that is least recently active as it arrives
  always_comb begin
    older_touched = older_r;
    make_recent(older_touched, stream_touch);
  end

  // Replace the least recently active paused or ended stream, else the least
  // recently active one of all. A stream whose share lookup is still running
  // is not replaced, and a pointer that finds every stream so is dropped.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      quiet[stream]   = views[stream].quiet;
      settled[stream] = !views[stream].setup_wait;
    end
  end

  assign pool = ((quiet & settled) != '0) ? (quiet & settled) : settled;
  assign ptr_take = ptr_valid && (settled != '0);

  always_comb begin
    victim_idx = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      logic [STREAMS-1:0] self_mask;
      self_mask = '0;
      self_mask[stream] = 1'b1;
      victim[stream] = pool[stream] && ((older_touched[stream] | self_mask | ~pool) == '1);
      if (victim[stream]) begin
        victim_idx = pb_stream_t'(stream);
      end
    end
  end

  assign replace = ptr_take ? victim : '0;

  // Order a consumed block's stream and a replaced stream of one cycle by
  // number, the lower one older
  always_comb begin
    older_nxt = older_r;
    make_recent(older_nxt, stream_touch | replace);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        for (int other = 0; other < STREAMS; other++) begin
          older_r[stream][other] <= (stream < other);
        end
      end
    end else begin
      older_r <= older_nxt;
    end
  end

  // Streams
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    assign setup_here[stream] = setup_valid && (setup.stream == pb_stream_t'(stream));
    assign held[stream] = probe_valid_r && (probe_stream_r == pb_stream_t'(stream)) &&
        (probe_gen_r == views[stream].gen);
    assign staged[stream] = alloc_valid_r && (alloc_stream_r == pb_stream_t'(stream)) &&
        (alloc_gen_r == views[stream].gen);
    assign block_dropped[stream] = alloc_drop && (alloc_stream_r == pb_stream_t'(stream)) &&
        (alloc_gen_r == views[stream].gen);
    assign block_issued[stream] = probe_move && (probe_stream_r == pb_stream_t'(stream));
    assign block_alloc[stream] = alloc_fire && (alloc_stream_r == pb_stream_t'(stream)) &&
        (alloc_gen_r == views[stream].gen);
    assign block_withdrawn[stream] = alloc_withdraw && alloc_pause_r &&
        (alloc_stream_r == pb_stream_t'(stream)) && (alloc_gen_r == views[stream].gen);

    pb_stream #(
        .STREAM_ID(stream)
    ) u_stream (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_stream_en        (i_stream_en),
        .i_replace          (replace[stream]),
        .i_read_start       (read_start[stream]),
        .i_setup_valid      (setup_here[stream]),
        .i_setup            (setup),
        .i_windows          (i_windows),
        .i_shares           (i_shares),
        .i_capacity         (capacity),
        .i_line_valid       (line_valid[stream]),
        .i_line_back        (line_back[stream]),
        .i_line_result      (line_result),
        .i_fifo_write       (fifo_write),
        .i_fifo_data        (fifo_data),
        .o_issue_req        (issue_req[stream]),
        .o_head             (heads[stream]),
        .o_head_first       (head_first[stream]),
        .i_pop              (pop[stream]),
        .i_held             (held[stream]),
        .i_staged           (staged[stream]),
        .i_held_pause       (probe_pause),
        .i_block_issued     (block_issued[stream]),
        .i_block_dropped    (block_dropped[stream]),
        .i_block_alloc      (block_alloc[stream]),
        .i_block_alloc_pause(alloc_pause_r),
        .i_block_alloc_first(alloc_first_r),
        .i_block_withdrawn  (block_withdrawn[stream]),
        .i_block_entry      (i_alloc_entry),
        .i_skip_pause       (skip_pause && (probe_stream_r == pb_stream_t'(stream))),
        .i_skip_line        (probe_entry_r.addr),
        .i_lookup_valid     (i_lookup_valid),
        .i_lookup_addr      (i_lookup_addr),
        .o_read_req         (read_req[stream]),
        .o_read_line        (read_line[stream]),
        .i_read_grant       (read_grant[stream]),
        .i_end              (i_end),
        .o_view             (views[stream]),
        .o_touch            (stream_touch[stream]),
        .o_end_range        (end_range[stream])
    );
  end

  // Check log lines and hand them to their streams
  pb_stream_check u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pf_valid  (i_pf_valid),
      .i_pf_beat   (i_pf_beat),
      .i_views     (views),
      .i_replace   (replace),
      .o_line_valid(line_valid),
      .o_line_back (line_back),
      .o_result    (line_result),
      .o_fifo_write(fifo_write),
      .o_fifo_data (fifo_data),
      .o_log_bad   (check_log_bad),
      .o_end_check (check_end_check),
      .o_end_bad   (check_end_bad),
      .o_end_order (check_end_order)
  );

  // Pick a stream to issue its head, taking turns
  pb_rr_arb #(
      .N(STREAMS)
  ) u_issue_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (issue_req),
      .i_advance  (issue_fire),
      .o_grant    (issue_grant),
      .o_grant_idx(issue_idx),
      .o_any      (issue_any)
  );

  // Keep the core's recent fetch lines, which the probe skips as used
  pb_stream_recent #(
      .DEPTH(RECENT_FETCHES)
  ) u_recent (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fetch_valid(i_lookup_valid),
      .i_fetch_addr (i_lookup_addr),
      .i_inval_valid(i_inval_valid),
      .i_inval_addr (i_inval_addr),
      .i_probe_addr (probe_entry_r.addr),
      .o_probe_hit  (probe_recent)
  );

  // Probe the SVB with the entry taken last cycle. An entry of a replaced or
  // ended stream is dropped without a count. An entry whose line sits in the
  // allocation stage is not skipped but waits behind it, because that
  // allocation is dropped if its stream is replaced. The probe sees the line
  // in the cycle its allocation completes.
  assign o_probe_addr = probe_entry_r.addr;
  assign probe_pause = !probe_entry_r.svb_hit;
  assign probe_live = views[probe_stream_r].live;
  assign probe_gen_now = views[probe_stream_r].gen;
  assign probe_stale = !(probe_live && (probe_gen_now == probe_gen_r));
  // A lookup in this cycle is not yet in the filter, so it is compared here
  assign probe_looked_up = probe_recent || (i_lookup_valid && (i_lookup_addr == probe_entry_r.addr));
  assign probe_dup = i_probe_hit || probe_looked_up;
  assign probe_skip = probe_valid_r && !probe_stale && probe_dup;

  // Pause on a skipped entry with a clear hit bit that the SVB holds, unless
  // the core has already fetched the line
  assign skip_pause = probe_skip && probe_pause && !probe_looked_up;

  assign probe_move = probe_valid_r && !probe_stale && !probe_dup && i_stream_en && alloc_free;
  assign probe_free = !probe_valid_r || probe_stale || probe_skip || probe_move;

  assign issue_fire = issue_any && probe_free;
  assign pop = issue_fire ? issue_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_valid_r  <= 1'b0;
      probe_entry_r  <= '0;
      probe_stream_r <= '0;
      probe_gen_r    <= '0;
      probe_first_r  <= 1'b0;
    end else if (issue_fire) begin
      probe_valid_r  <= 1'b1;
      probe_entry_r  <= heads[issue_idx];
      probe_stream_r <= issue_idx;
      probe_gen_r    <= views[issue_idx].gen;
      probe_first_r  <= head_first[issue_idx];
    end else if (probe_free) begin
      probe_valid_r <= 1'b0;
    end
  end

  // Ask the SVB for an entry, with room kept for the request behind it. The
  // request waits in place while streaming is disabled, and it is dropped
  // once its stream is replaced or ended. A request whose line the core looks
  // up while it waits is withdrawn as a skip, because the block would arrive
  // after the core's own fetch and be discarded.
  assign alloc_withdraw = alloc_valid_r && (alloc_gen_r == views[alloc_stream_r].gen) &&
      !views[alloc_stream_r].ended && i_lookup_valid && (i_lookup_addr == alloc_addr_r);
  assign alloc_drop = (alloc_valid_r && ((alloc_gen_r != views[alloc_stream_r].gen) ||
                                         views[alloc_stream_r].ended)) || alloc_withdraw;
  assign o_alloc_valid = alloc_valid_r && !alloc_drop && !prefetch_full && i_stream_en;
  assign o_alloc_addr = alloc_addr_r;
  assign o_alloc_stream = alloc_stream_r;
  assign o_alloc_gen = alloc_gen_r;
  assign alloc_fire = o_alloc_valid && i_alloc_ready;
  assign alloc_free = !alloc_valid_r || alloc_fire || alloc_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r  <= 1'b0;
      alloc_addr_r   <= '0;
      alloc_stream_r <= '0;
      alloc_gen_r    <= '0;
      alloc_pause_r  <= 1'b0;
      alloc_first_r  <= 1'b0;
    end else if (probe_move) begin
      alloc_valid_r  <= 1'b1;
      alloc_addr_r   <= probe_entry_r.addr;
      alloc_stream_r <= probe_stream_r;
      alloc_gen_r    <= probe_gen_r;
      alloc_pause_r  <= probe_pause;
      alloc_first_r  <= probe_first_r;
    end else if (alloc_fire || alloc_drop) begin
      alloc_valid_r <= 1'b0;
    end
  end

  // Mark the first prefetches of a new stream, those of its first log line
  // while the stream has marks left
  assign alloc_start = alloc_first_r && views[alloc_stream_r].start_open;

  // Queue the prefetch with its SVB entry
  always_comb begin
    prefetch_push = '0;
    prefetch_push.start = alloc_start;
    prefetch_push.addr = alloc_addr_r;
    prefetch_push.id.stream = alloc_stream_r;
    prefetch_push.id.gen = alloc_gen_r;
    prefetch_push.id.entry = i_alloc_entry;
  end

  pb_fifo #(
      .WIDTH(PREFETCH_W),
      .DEPTH(PREFETCH_QUEUE_DEPTH)
  ) u_prefetch_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (alloc_fire),
      .i_wdata(prefetch_push),
      .o_full (prefetch_full),
      .i_pop  (prefetch_pop),
      .o_rdata(prefetch_head_bits),
      .o_empty(prefetch_empty),
      .o_count(prefetch_count)
  );

  assign prefetch_head = pb_stream_prefetch_t'(prefetch_head_bits);

  // Share the low channel between log reads and prefetches, taking turns. No
  // read starts in a cycle that replaces a stream, because it could be the
  // replaced stream's.
  assign low_request   = {!prefetch_empty, read_req & ~{STREAMS{ptr_take}}};

  // Read the pointer's line in the cycle the pointer arrives, ahead of the
  // turns, when the lookup finds it readable, the channel register is free
  // and no earlier read of that stream number is out. The victim is one-hot
  // whenever a stream is settled, and the lane beat's decode picks last.
  always_comb begin
    victim_read_out = 1'b0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      victim_read_out = victim_read_out || (victim[stream] && views[stream].read_out);
    end
  end

  assign low_free = !low_valid_r || i_low_ready;
  assign start_free = (settled != '0) && !victim_read_out && low_free;
  assign start_read = start_free && (lane_ptr_valid ? lane_ptr_ok :
                                     (fetch_ptr_valid && fetch_ptr_ok));
  assign read_start = start_read ? victim : '0;

  pb_rr_arb #(
      .N(LOW_SOURCES)
  ) u_low_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (low_request),
      .i_advance  (turn_load && !start_read),
      .o_grant    (low_grant),
      .o_grant_idx(low_idx),
      .o_any      (low_any)
  );

  assign turn_load = low_any && low_free;
  assign low_load = start_read || turn_load;
  assign read_grant = (turn_load && !start_read) ? low_grant[STREAMS-1:0] : '0;
  assign low_prefetch = low_grant[PREFETCH_SOURCE] && !start_read;
  assign prefetch_pop = turn_load && low_prefetch;

  // Build the first read of a new stream, with the replaced stream's next generation
  always_comb begin
    victim_gen = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      victim_gen = victim_gen | (victim[stream] ? views[stream].gen : '0);
    end
  end

  always_comb begin
    start_id = '0;
    start_id.stream = victim_idx;
    start_id.gen = victim_gen + 1'b1;

    start_req = '0;
    start_req.core = pb_core_t'(CORE_ID);
    start_req.op = RQ_LOG_READ;
    start_req.id = REQ_ID_W'(start_id);
    start_req.stream_start = 1'b1;
    start_req.log_line = ptr_line;
  end

  // Build the request of the winner of the turns
  always_comb begin
    read_id = '0;
    read_id.stream = pb_stream_t'(low_idx);
    read_id.gen = views[pb_stream_t'(low_idx)].gen;

    turn_req = '0;
    turn_req.core = pb_core_t'(CORE_ID);
    if (low_grant[PREFETCH_SOURCE]) begin
      turn_req.op = RQ_PREFETCH;
      turn_req.id = REQ_ID_W'(prefetch_head.id);
      turn_req.addr = prefetch_head.addr;
      turn_req.stream_start = prefetch_head.start;
    end else begin
      turn_req.op = RQ_LOG_READ;
      turn_req.id = REQ_ID_W'(read_id);
      turn_req.stream_start = views[pb_stream_t'(low_idx)].first;
      turn_req.log_line = read_line[pb_stream_t'(low_idx)];
    end
  end

  // Load the first read last, because it waits for the share lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_valid_r <= 1'b0;
      low_req_r   <= '0;
    end else if (start_read) begin
      low_valid_r <= 1'b1;
      low_req_r   <= start_req;
    end else if (turn_load) begin
      low_valid_r <= 1'b1;
      low_req_r   <= turn_req;
    end else if (i_low_ready) begin
      low_valid_r <= 1'b0;
    end
  end

  assign o_low_valid = low_valid_r;
  assign o_low_req   = low_req_r;

  // Owe one range ending per stream that ended this way, and pulse one a
  // cycle. The streams' endings are counted in pairs, because they come late.
  always_comb begin
    range_new = RANGE_OWED_W'(setup_valid && !setup.ok);
    for (int stream = 0; stream < STREAMS; stream += 2) begin
      range_new = range_new + (RANGE_OWED_W'(end_range[stream]) + RANGE_OWED_W'(end_range[stream+1]));
    end
    range_sum = range_owed_r + range_new;
    range_owed_nxt = range_sum - RANGE_OWED_W'(range_sum != '0);
  end

  // Count a held pointer that a fetch pointer overwrites, and a pointer that
  // finds every stream in its share lookup
  assign ptr_replaced = data_ptr_valid && hold_ptr_valid_r && lane_ptr_valid;
  assign ptr_dropped  = ptr_valid && (settled == '0);

  always_comb begin
    lost_sum = lost_owed_r + RANGE_OWED_W'(ptr_replaced) + RANGE_OWED_W'(ptr_dropped);
    lost_owed_nxt = lost_sum - RANGE_OWED_W'(lost_sum != '0);
  end

  // Owe a skip counted in the same cycle as another, and pulse one a cycle
  always_comb begin
    skip_sum = skip_owed_r + RANGE_OWED_W'(probe_skip) + RANGE_OWED_W'(alloc_withdraw);
    skip_owed_nxt = skip_sum - RANGE_OWED_W'(skip_sum != '0);
  end

  // Register the events
  always_comb begin
    events_nxt                  = '0;
    events_nxt.stream_alloc     = ptr_take;
    events_nxt.stream_end_check = check_end_check;
    events_nxt.stream_end_bad   = check_end_bad;
    events_nxt.stream_end_order = check_end_order;
    events_nxt.stream_end_range = (range_sum != '0);
    events_nxt.prefetch_issued  = low_valid_r && i_low_ready && (low_req_r.op == RQ_PREFETCH);
    events_nxt.prefetch_skipped = (skip_sum != '0);
    events_nxt.log_read         = low_valid_r && i_low_ready && (low_req_r.op == RQ_LOG_READ);
    events_nxt.log_bad          = check_log_bad;
    events_nxt.pointer_lost     = (lost_sum != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_owed_r <= '0;
      skip_owed_r  <= '0;
      lost_owed_r  <= '0;
      events_r     <= '0;
    end else begin
      range_owed_r <= range_owed_nxt;
      skip_owed_r  <= skip_owed_nxt;
      lost_owed_r  <= lost_owed_nxt;
      events_r     <= events_nxt;
    end
  end

  assign o_events = events_r;

  logic unused_count;
  assign unused_count = ^{prefetch_count, low_idx};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_one_stream_per_replace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) ptr_take ? $onehot(
      replace
  ) : (replace == '0))
  else $error("pb_stream_engine %0d: replacement of streams %b", CORE_ID, replace);

  // A paused or ended stream is replaced before a streaming one
  a_replace_quiet_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    ptr_take && ((quiet & settled) != '0) |-> (replace & ~quiet) == '0)
  else
    $error("pb_stream_engine %0d: streaming stream replaced with quiet streams %b", CORE_ID, quiet);

  // Only a log read of a stream checking its first line, or a prefetch of
  // its first line's entries, is marked as a stream start
  a_start_read_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    low_load && !start_read && !low_prefetch |->
      turn_req.stream_start == views[pb_stream_t'(low_idx)].first)
  else $error("pb_stream_engine %0d: log read start mark %0b", CORE_ID, turn_req.stream_start);

  a_start_prefetch_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    alloc_fire && alloc_start |-> alloc_first_r)
  else $error("pb_stream_engine %0d: prefetch marked outside the first log line", CORE_ID);

  // A log read goes only to a stream past its share lookup
  a_read_after_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    low_load && !start_read && !low_prefetch |-> !views[pb_stream_t'(low_idx)].setup_wait)
  else $error("pb_stream_engine %0d: log read of stream %0d in its share lookup", CORE_ID, low_idx);

  // The two pointer sources never name one fetch, and the hold register keeps one
  a_pointer_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    hold_ptr_valid_r && i_stream_en |-> ptr_valid)
  else $error("pb_stream_engine %0d: held pointer lost", CORE_ID);

  // A stream still in its share lookup is never replaced
  a_replace_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (replace & ~settled) == '0)
  else $error("pb_stream_engine %0d: stream replaced during its share lookup", CORE_ID);

  a_low_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_low_valid && !i_low_ready |=> o_low_valid && $stable(
      o_low_req
  ))
  else $error("pb_stream_engine %0d: low request changed before it was taken", CORE_ID);

  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_alloc_valid && !i_alloc_ready |=> alloc_drop || !i_stream_en ||
      (o_alloc_valid && $stable(
      {o_alloc_addr, o_alloc_stream, o_alloc_gen}
  )))
  else $error("pb_stream_engine %0d: SVB allocation withdrawn before it was taken", CORE_ID);

  a_low_ops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_low_valid |-> o_low_req.op inside {RQ_PREFETCH, RQ_LOG_READ})
  else $error("pb_stream_engine %0d: low request op %0d", CORE_ID, o_low_req.op);

  a_skip_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(skip_owed_r) + 2 < 2 ** RANGE_OWED_W)
  else $error("pb_stream_engine %0d: %0d skips owed", CORE_ID, skip_owed_r);

  a_lost_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(lost_owed_r) + 2 < 2 ** RANGE_OWED_W)
  else $error("pb_stream_engine %0d: %0d lost pointers owed", CORE_ID, lost_owed_r);

  // The first log read sent with its pointer goes to a readable line
  a_start_read_readable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    start_read |-> ptr_take && (lane_ptr_valid ? lane_ptr_ok : fetch_ptr_ok) && low_load &&
      $onehot(
      read_start
  ) && (read_start == replace) && !views[victim_idx].read_out)
  else $error("pb_stream_engine %0d: first log read sent without a readable pointer", CORE_ID);

  a_range_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(range_owed_r) + STREAMS + 1 < 2 ** RANGE_OWED_W)
  else $error("pb_stream_engine %0d: %0d range endings owed", CORE_ID, range_owed_r);
`endif

endmodule
