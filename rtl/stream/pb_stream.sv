// One stream of the stream engine

module pb_stream
  import pb_pkg::*;
  import pb_stream_pkg::*;
#(
    parameter int STREAM_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stream_en,

    // Replacement with any log read sent with it, and the share lookup
    input logic             i_replace,
    input logic             i_read_start,
    input logic             i_setup_valid,
    input pb_stream_setup_t i_setup,

    // Readable lines, and the shares that the windows belong to
    input pb_log_window_t i_windows [NUM_CORES],
    input pb_log_share_t  i_shares  [NUM_CORES],
    input pb_share_end_t  i_capacity,

    // Checked log line, and any line back for this stream number
    input logic                                    i_line_valid,
    input logic                                    i_line_back,
    input pb_line_result_t                         i_line_result,
    input logic            [STREAM_FIFO_DEPTH-1:0] i_fifo_write,
    input pb_log_entry_t                           i_fifo_data  [STREAM_FIFO_DEPTH],

    // Issue of the FIFO head
    output logic                      o_issue_req,
    output pb_log_entry_t             o_head,
    output logic                      o_head_first,
    input  logic                      i_pop,
    input  logic                      i_held,
    input  logic                      i_staged,
    input  logic                      i_held_pause,
    input  logic                      i_block_issued,
    input  logic                      i_block_dropped,
    input  logic                      i_block_alloc,
    input  logic                      i_block_alloc_pause,
    input  logic                      i_block_alloc_first,
    input  logic          [SVB_W-1:0] i_block_entry,
    input  logic                      i_block_withdrawn,

    // Skipped entry with a clear hit bit, and the core's lookups that end its pause
    input logic          i_skip_pause,
    input pb_line_addr_t i_skip_line,
    input logic          i_lookup_valid,
    input pb_line_addr_t i_lookup_addr,

    // Log reads
    output logic         o_read_req,
    output pb_log_line_t o_read_line,
    input  logic         i_read_grant,

    // Block endings
    input pb_svb_end_t i_end[SVB_END_KINDS],

    // State seen by the engine
    output pb_stream_view_t o_view,
    output logic            o_touch,
    output logic            o_end_range
);

  localparam pb_stream_ptr_t LINE_STEP = pb_stream_ptr_t'(LOG_ENTRIES_PER_LINE);
  localparam pb_stream_count_t LINE_COUNT = pb_stream_count_t'(LOG_ENTRIES_PER_LINE);
  localparam pb_stream_count_t REFILL_COUNT = pb_stream_count_t'(REFILL_LEVEL);
  localparam int AHEAD_SUM_W = AHEAD_W + 1;

  typedef logic [AHEAD_W-1:0] ahead_t;
  typedef logic [AHEAD_SUM_W-1:0] ahead_sum_t;
  typedef logic [1:0] out_count_t;
  typedef logic [START_COUNT_W-1:0] start_count_t;

  // State
  pb_stream_state_e                     state_r;
  pb_stream_state_e                     state_nxt;
  pb_stream_gen_t                       gen_r;
  pb_stream_gen_t                       gen_nxt;
  ahead_t                               ahead_r;
  ahead_t                               ahead_nxt;
  logic                                 read_req_r;
  logic                                 read_req_nxt;
  logic                                 read_wait_r;
  logic                                 read_wait_nxt;
  logic                                 read_out_r;
  logic                                 read_out_nxt;
  logic                                 pause_known_r;
  logic                                 pause_known_nxt;
  logic             [        SVB_W-1:0] pause_entry_r;
  logic             [        SVB_W-1:0] pause_entry_nxt;
  logic                                 pause_line_on_r;
  logic                                 pause_line_on_nxt;
  pb_line_addr_t                        pause_line_r;
  pb_line_addr_t                        pause_line_nxt;
  logic                                 setup_wait_r;
  logic                                 setup_wait_nxt;
  logic                                 drain_r;
  logic                                 drain_nxt;

  // Entries of the first log line still in the FIFO, and first prefetches left to mark
  pb_stream_count_t                     first_left_r;
  pb_stream_count_t                     first_left_nxt;
  start_count_t                         start_left_r;
  start_count_t                         start_left_nxt;

  // Share and pointer
  pb_line_addr_t                        miss_addr_r;
  pb_log_slot_t                         slot_r;
  pb_core_t                             core_r;
  pb_log_line_t                         base_r;
  pb_log_offset_t                       lines_r;
  pb_share_end_t                        share_end_r;
  pb_log_line_t                         read_line_r;
  pb_log_line_t                         read_line_nxt;
  pb_log_offset_t                       next_offset_r;
  pb_log_offset_t                       next_offset_nxt;
  pb_log_line_t                         next_line_r;
  pb_log_line_t                         next_line_nxt;
  logic                                 lap_r;
  logic                                 lap_nxt;

  // Address FIFO
  pb_log_entry_t                        fifo_r             [STREAM_FIFO_DEPTH];
  pb_stream_ptr_t                       rd_ptr_r;
  pb_stream_ptr_t                       rd_ptr_nxt;
  pb_stream_ptr_t                       wr_ptr_r;
  pb_stream_ptr_t                       wr_ptr_nxt;
  pb_stream_count_t                     count_r;
  pb_stream_count_t                     count_nxt;

  // Entry this stream took in the last cycle
  logic                                 alloc_last_r;
  logic             [        SVB_W-1:0] alloc_last_entry_r;

  // Steps of this cycle
  logic             [SVB_END_KINDS-1:0] end_mine;
  logic             [SVB_END_KINDS-1:0] end_out;
  out_count_t                           out_r              [       SVB_BLOCKS];
  out_count_t                           out_nxt            [       SVB_BLOCKS];
  ahead_sum_t                           ended;
  logic                                 consumed;
  logic                                 skipped;
  logic                                 resume;
  logic                                 line_taken;
  logic                                 line_push;
  logic                                 need;
  pb_stream_count_t                     left;
  logic                                 next_readable;
  logic             [    NUM_CORES-1:0] share_core;
  logic             [    NUM_CORES-1:0] share_readable;
  pb_log_offset_t                       offset_inc;
  logic                                 offset_wrap;

  // Match this stream's endings of the current generation against the
  // blocks it has out in each SVB entry. An entry can hold two of them for
  // a short time, because the SVB reports the discard of a valid block after
  // the allocation that replaced it. An ending of a generation
  // four replacements back carries the current generation number, and it is
  // ignored unless the entry still has a block of this stream out. A discard
  // comes the cycle after the allocation that replaced the block, so in an
  // entry this stream took in that cycle it needs a second block out, or it
  // belongs to an earlier generation.
  always_comb begin
    ended = '0;
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      end_out[kind] = (out_r[i_end[kind].entry] != '0);
      if (kind == int'(END_DISCARDED) && alloc_last_r &&
          (i_end[kind].entry == alloc_last_entry_r)) begin
        end_out[kind] = (out_r[i_end[kind].entry] > out_count_t'(1));
      end
      end_mine[kind] = i_end[kind].valid && (i_end[kind].stream == pb_stream_t'(STREAM_ID)) &&
          (i_end[kind].gen == gen_r) && end_out[kind];
      ended = ended + ahead_sum_t'(end_mine[kind]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_last_r <= 1'b0;
    end else begin
      alloc_last_r <= i_block_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_block_alloc) begin
      alloc_last_entry_r <= i_block_entry;
    end
  end

  // Count the blocks out in each entry
  always_comb begin
    for (int entry = 0; entry < SVB_BLOCKS; entry++) begin
      logic ends_here;
      logic starts_here;
      ends_here = 1'b0;
      for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
        ends_here = ends_here || (end_mine[kind] && (i_end[kind].entry == SVB_W'(entry)));
      end
      starts_here = i_block_alloc && (i_block_entry == SVB_W'(entry));
      out_nxt[entry] = out_r[entry] - out_count_t'(ends_here) + out_count_t'(starts_here);
      if (i_replace) begin
        out_nxt[entry] = '0;
      end
    end
  end

  assign consumed = end_mine[END_CONSUMED];
  assign skipped = end_mine[END_SKIPPED];
  // A pause on an issued block ends when that block is consumed, skipped by
  // the bank or withdrawn for a lookup of its line, and a pause on a skipped
  // line when the core looks that line up
  assign resume = (state_r == STREAM_PAUSED) &&
      ((consumed && pause_known_r && (i_end[END_CONSUMED].entry == pause_entry_r)) ||
       (skipped && pause_known_r && (i_end[END_SKIPPED].entry == pause_entry_r)) ||
       (i_block_withdrawn && !pause_known_r && !pause_line_on_r) ||
       (pause_line_on_r && i_lookup_valid && (i_lookup_addr == pause_line_r)));

  // Take a checked line
  assign line_taken = i_line_valid && (i_line_result.verdict == LINE_TAKEN);
  assign line_push = line_taken && !i_line_result.first;

  // Read the next line once the FIFO runs low, if it is readable, also while
  // paused. Entries taken from the FIFO but not yet given an SVB entry still
  // count.
  assign left = count_r + pb_stream_count_t'(i_held) + pb_stream_count_t'(i_staged);
  assign need = (state_r == STREAM_STREAMING || state_r == STREAM_PAUSED) && !read_req_r &&
      !read_wait_r && !drain_r && (left <= REFILL_COUNT);
  // A window counts only while its share is the one the stream follows. A
  // writer moved to a new share publishes offsets from the new base, and an
  // active window always belongs to the share now programmed. Every core's
  // share is checked, and the stream's core picks the answer last.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      share_core[core] = (core_r == pb_core_t'(core));
      share_readable[core] = (i_shares[core].base == base_r) &&
          (i_shares[core].lines == lines_r) && pb_log_readable(next_offset_r, i_windows[core]);
    end
  end

  assign next_readable = ((share_core & share_readable) != '0) && !pb_sum_carry(
      ~i_capacity, share_end_r, '0, 1'b0
  );
  assign offset_inc = next_offset_r + 1'b1;
  assign offset_wrap = (offset_inc >= lines_r);

  // Step the stream
  always_comb begin
    state_nxt = state_r;
    gen_nxt = gen_r;
    read_req_nxt = read_req_r;
    read_wait_nxt = read_wait_r;
    pause_known_nxt = pause_known_r;
    pause_entry_nxt = pause_entry_r;
    pause_line_on_nxt = pause_line_on_r;
    pause_line_nxt = pause_line_r;
    setup_wait_nxt = setup_wait_r;
    drain_nxt = drain_r;
    read_line_nxt = read_line_r;
    next_offset_nxt = next_offset_r;
    next_line_nxt = next_line_r;
    lap_nxt = lap_r;
    rd_ptr_nxt = rd_ptr_r;
    wr_ptr_nxt = wr_ptr_r;
    count_nxt = count_r;
    first_left_nxt = first_left_r;
    start_left_nxt = start_left_r;
    o_end_range = 1'b0;

    // Count blocks issued and ended
    ahead_nxt = ahead_t'(ahead_sum_t'(ahead_r) + ahead_sum_t'(i_block_issued) - ended -
                         ahead_sum_t'(i_block_dropped));

    // Pause behind an entry with a clear hit bit until its block is consumed
    if (resume) begin
      state_nxt = STREAM_STREAMING;
    end
    if (i_block_issued && i_held_pause) begin
      state_nxt = STREAM_PAUSED;
      pause_known_nxt = 1'b0;
      pause_line_on_nxt = 1'b0;
    end
    if (i_skip_pause) begin
      state_nxt = STREAM_PAUSED;
      pause_known_nxt = 1'b0;
      pause_line_on_nxt = 1'b1;
      pause_line_nxt = i_skip_line;
    end
    if (i_block_alloc && i_block_alloc_pause) begin
      pause_known_nxt = 1'b1;
      pause_entry_nxt = i_block_entry;
    end

    // Pop the head
    if (i_pop) begin
      rd_ptr_nxt = rd_ptr_r + 1'b1;
      count_nxt  = count_r - 1'b1;
      if (first_left_r != '0) begin
        first_left_nxt = first_left_r - 1'b1;
      end
    end

    // Use up a mark on a first prefetch
    if (i_block_alloc && i_block_alloc_first && (start_left_r != '0)) begin
      start_left_nxt = start_left_r - 1'b1;
    end

    // Take a log line, or end on its verdict
    if (i_line_valid) begin
      read_wait_nxt = 1'b0;
      if (line_taken && i_line_result.first) begin
        rd_ptr_nxt = pb_stream_ptr_t'(slot_r) + 1'b1;
        wr_ptr_nxt = LINE_STEP;
        count_nxt = LINE_COUNT - pb_stream_count_t'(slot_r) - 1'b1;
        first_left_nxt = LINE_COUNT - pb_stream_count_t'(slot_r) - 1'b1;
        start_left_nxt = start_count_t'(START_PREFETCHES);
        lap_nxt = i_line_result.lap;
        state_nxt = STREAM_STREAMING;
      end else if (line_push) begin
        wr_ptr_nxt = wr_ptr_r + LINE_STEP;
        count_nxt  = count_nxt + LINE_COUNT;
      end else begin
        state_nxt = STREAM_ENDED;
      end
    end

    // Ask for the next line, toggling the lap when it wraps to offset 0
    if (need) begin
      if (next_readable) begin
        read_req_nxt = 1'b1;
        read_line_nxt = next_line_r;
        lap_nxt = lap_r ^ (next_offset_r == '0);
        next_offset_nxt = offset_wrap ? '0 : offset_inc;
        next_line_nxt = offset_wrap ? base_r : next_line_r + 1'b1;
      end else begin
        drain_nxt = 1'b1;
      end
    end

    // End on an unreadable next line once the entries still held have issued.
    // The writer may still be packing that line, and the held entries are the
    // fetches just behind the stream's head.
    if (((need && !next_readable) || drain_r) && (left == '0) &&
        (state_r == STREAM_STREAMING || state_r == STREAM_PAUSED)) begin
      state_nxt   = STREAM_ENDED;
      o_end_range = 1'b1;
    end

    if (i_read_grant) begin
      read_req_nxt  = 1'b0;
      read_wait_nxt = 1'b1;
    end

    // Wait while the FIFO is empty and the next line is on its way
    if (state_nxt == STREAM_STREAMING || state_nxt == STREAM_WAITING) begin
      state_nxt = (count_nxt == '0 && (read_req_nxt || read_wait_nxt)) ? STREAM_WAITING :
          STREAM_STREAMING;
    end

    // Replace the stream. The engine reads the pointer's line in the same
    // cycle if it is readable, or else the stream asks for it once the lookup
    // ends. The pointer can name a line that the log writer is still packing
    // or has never written, whose read would overtake its write.
    if (i_replace) begin
      state_nxt = STREAM_CHECK;
      gen_nxt = gen_r + 1'b1;
      ahead_nxt = '0;
      read_req_nxt = 1'b0;
      read_wait_nxt = i_read_start;
      pause_known_nxt = 1'b0;
      pause_line_on_nxt = 1'b0;
      setup_wait_nxt = 1'b1;
      drain_nxt = 1'b0;
      rd_ptr_nxt = '0;
      wr_ptr_nxt = '0;
      count_nxt = '0;
      first_left_nxt = '0;
      start_left_nxt = '0;
    end
    if (i_setup_valid) begin
      state_nxt = i_setup.ok ? STREAM_CHECK : STREAM_ENDED;
      read_req_nxt = i_setup.ok && !read_wait_r;
      setup_wait_nxt = 1'b0;
      drain_nxt = 1'b0;
      read_line_nxt = i_setup.line;
      next_offset_nxt = i_setup.next_offset;
      next_line_nxt = i_setup.next_line;
    end
  end

  // Keep one log read of this stream number in flight. A read survives the
  // replacement of its stream, and its generation can repeat after four
  // replacements, so the next read waits until the line is back.
  always_comb begin
    read_out_nxt = read_out_r;
    if (i_line_back) begin
      read_out_nxt = 1'b0;
    end
    if (i_read_grant || i_read_start) begin
      read_out_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_out_r <= 1'b0;
    end else begin
      read_out_r <= read_out_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= STREAM_IDLE;
      gen_r           <= '0;
      ahead_r         <= '0;
      read_req_r      <= 1'b0;
      read_wait_r     <= 1'b0;
      pause_known_r   <= 1'b0;
      pause_entry_r   <= '0;
      pause_line_on_r <= 1'b0;
      pause_line_r    <= '0;
      setup_wait_r    <= 1'b0;
      drain_r         <= 1'b0;
      out_r           <= '{default: '0};
      read_line_r     <= '0;
      next_offset_r   <= '0;
      next_line_r     <= '0;
      lap_r           <= 1'b0;
      rd_ptr_r        <= '0;
      wr_ptr_r        <= '0;
      count_r         <= '0;
      first_left_r    <= '0;
      start_left_r    <= '0;
    end else begin
      state_r         <= state_nxt;
      gen_r           <= gen_nxt;
      ahead_r         <= ahead_nxt;
      read_req_r      <= read_req_nxt;
      read_wait_r     <= read_wait_nxt;
      pause_known_r   <= pause_known_nxt;
      pause_entry_r   <= pause_entry_nxt;
      pause_line_on_r <= pause_line_on_nxt;
      pause_line_r    <= pause_line_nxt;
      setup_wait_r    <= setup_wait_nxt;
      drain_r         <= drain_nxt;
      out_r           <= out_nxt;
      read_line_r     <= read_line_nxt;
      next_offset_r   <= next_offset_nxt;
      next_line_r     <= next_line_nxt;
      lap_r           <= lap_nxt;
      rd_ptr_r        <= rd_ptr_nxt;
      wr_ptr_r        <= wr_ptr_nxt;
      count_r         <= count_nxt;
      first_left_r    <= first_left_nxt;
      start_left_r    <= start_left_nxt;
    end
  end

  // Keep the share and the miss of the allocation
  always_ff @(posedge i_clk) begin
    if (i_setup_valid) begin
      miss_addr_r <= i_setup.miss_addr;
      slot_r      <= i_setup.slot;
      core_r      <= i_setup.core;
      base_r      <= i_setup.base;
      lines_r     <= i_setup.lines;
      share_end_r <= i_setup.share_end;
    end
  end

  // Write the line's entries. A line that fails its check ends the stream,
  // so the write does not wait for the verdict.
  always_ff @(posedge i_clk) begin
    if (i_line_valid) begin
      for (int slot = 0; slot < STREAM_FIFO_DEPTH; slot++) begin
        if (i_fifo_write[slot]) begin
          fifo_r[slot] <= i_fifo_data[slot];
        end
      end
    end
  end

  // Offer the head while fewer than BLOCKS_AHEAD blocks are out
  assign o_issue_req = i_stream_en && (state_r == STREAM_STREAMING) && (count_r != '0) &&
      !(i_held && i_held_pause) &&
      (ahead_sum_t'(ahead_r) + ahead_sum_t'(i_held) < ahead_sum_t'(BLOCKS_AHEAD));
  assign o_head = fifo_r[rd_ptr_r];
  assign o_head_first = (first_left_r != '0);

  assign o_read_req = i_stream_en && read_req_r && !read_out_r;
  assign o_read_line = read_line_r;

  assign o_touch = consumed;

  logic unused_setup;
  assign unused_setup = ^i_setup.stream;

  always_comb begin
    o_view = '0;
    o_view.gen = gen_r;
    o_view.live = (state_r == STREAM_STREAMING) || (state_r == STREAM_WAITING);
    o_view.ended = (state_r == STREAM_ENDED);
    o_view.reading = read_wait_r;
    o_view.read_out = read_out_r;
    o_view.setup_wait = setup_wait_r;
    o_view.first = (state_r == STREAM_CHECK);
    o_view.quiet     = (state_r == STREAM_IDLE) || (state_r == STREAM_PAUSED) ||
        (state_r == STREAM_ENDED);
    o_view.start_open = (start_left_r != '0);
    o_view.miss_addr = miss_addr_r;
    o_view.slot = slot_r;
    o_view.core = core_r;
    o_view.lap = lap_r;
    o_view.wr_ptr = wr_ptr_r;
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(ahead_r) <= BLOCKS_AHEAD)
  else $error("pb_stream %0d: %0d blocks ahead", STREAM_ID, ahead_r);

  // Count the blocks out in the SVB
  int out_total;

  always_comb begin
    out_total = 0;
    for (int entry = 0; entry < SVB_BLOCKS; entry++) begin
      out_total += int'(out_r[entry]);
    end
  end

  a_ahead_tracks_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(ahead_r) >= out_total && int'(ahead_r) <= out_total + 1)
  else $error("pb_stream %0d: %0d blocks ahead with %0d out", STREAM_ID, ahead_r, out_total);

  // One block of an entry ends at a time
  function automatic logic one_end_per_entry();
    for (int first = 0; first < SVB_END_KINDS; first++) begin
      for (int second = first + 1; second < SVB_END_KINDS; second++) begin
        if (end_mine[first] && end_mine[second] && i_end[first].entry == i_end[second].entry) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_one_end_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) one_end_per_entry())
  else $error("pb_stream %0d: two endings for one SVB entry in a cycle", STREAM_ID);

  a_entry_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_block_alloc |-> out_r[i_block_entry] != '1)
  else $error("pb_stream %0d: entry %0d given a third time", STREAM_ID, i_block_entry);

  a_ahead_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    !i_replace |-> int'(ahead_r) + int'(i_block_issued) >= int'(ended) + int'(i_block_dropped))
  else $error("pb_stream %0d: %0d endings with %0d blocks ahead", STREAM_ID, ended, ahead_r);

  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(count_r) <= STREAM_FIFO_DEPTH &&
      int'(count_r) + (line_push ? LOG_ENTRIES_PER_LINE : 0) <= STREAM_FIFO_DEPTH + int'(i_pop))
  else $error("pb_stream %0d: FIFO overflow with %0d entries", STREAM_ID, count_r);

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_pop |-> count_r != '0 && state_r == STREAM_STREAMING)
  else $error("pb_stream %0d: pop of an empty FIFO", STREAM_ID);

  a_line_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_line_valid |-> read_wait_r && (i_line_result.first == (state_r == STREAM_CHECK)))
  else $error("pb_stream %0d: log line that was not read", STREAM_ID);

  a_line_back_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (i_line_back || i_line_valid) |-> read_out_r)
  else $error("pb_stream %0d: log line back with no read in flight", STREAM_ID);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_read_grant |-> o_read_req)
  else $error("pb_stream %0d: log read granted without a request", STREAM_ID);

  // Only the read sent with the replacement goes before the share lookup's verdict
  a_read_after_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    setup_wait_r |-> !read_req_r && !i_read_grant && !i_line_valid)
  else $error("pb_stream %0d: log read before the share lookup ended", STREAM_ID);

  a_read_start_replace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_read_start |-> i_replace && !read_out_r)
  else $error("pb_stream %0d: first log read sent without a replacement", STREAM_ID);

  // The lookup agrees with the readability judged when the read was sent
  a_read_start_readable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_setup_valid && read_wait_r |-> i_setup.ok)
  else $error("pb_stream %0d: first log read sent to a line the lookup ends on", STREAM_ID);

  // A stream that the lookup ends has no read asked for or awaited
  a_setup_end_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_setup_valid && !i_setup.ok |=> !read_req_r && !read_wait_r)
  else $error("pb_stream %0d: ended by its lookup with a read pending", STREAM_ID);

  // The lookup result follows its replacement before the stream is replaced again
  a_setup_after_replace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_setup_valid |-> setup_wait_r && !i_replace)
  else $error("pb_stream %0d: share lookup result without a replacement", STREAM_ID);

  a_replace_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_replace |-> !setup_wait_r)
  else $error("pb_stream %0d: replaced again before its share lookup ended", STREAM_ID);

  // A replacement in the same cycle takes over from the pause
  a_skip_pause_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_skip_pause |-> state_r inside {STREAM_STREAMING, STREAM_WAITING} && !i_block_issued)
  else
    $error("pb_stream %0d: skipped entry paused the stream in state %s", STREAM_ID, state_r.name());

  // A skip of the block paused on resumes the stream
  a_skip_resumes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (state_r == STREAM_PAUSED) && skipped && pause_known_r &&
      (i_end[END_SKIPPED].entry == pause_entry_r) && !i_replace && !i_line_valid |=>
      state_r != STREAM_PAUSED)
  else $error("pb_stream %0d: still paused after its block was skipped", STREAM_ID);

  // The first line's entries are a prefix of the FIFO, and at most four prefetches are marked
  a_first_left_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    first_left_r <= count_r && int'(start_left_r) <= START_PREFETCHES)
  else
    $error(
        "pb_stream %0d: %0d first-line entries with %0d in the FIFO",
        STREAM_ID,
        first_left_r,
        count_r
    );

  a_start_marks_first_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_block_alloc && i_block_alloc_first |-> state_r inside {STREAM_STREAMING, STREAM_WAITING,
      STREAM_PAUSED})
  else $error("pb_stream %0d: first prefetch allocated in state %s", STREAM_ID, state_r.name());

  a_issue_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_block_issued |-> state_r inside {STREAM_STREAMING, STREAM_WAITING})
  else $error("pb_stream %0d: block issued in state %s", STREAM_ID, state_r.name());
`endif

endmodule
