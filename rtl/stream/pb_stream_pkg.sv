// Stream engine types

package pb_stream_pkg;

  import pb_pkg::*;

  // Sizes
  localparam int STREAM_PTR_W = $clog2(STREAM_FIFO_DEPTH);
  localparam int STREAM_COUNT_W = $clog2(STREAM_FIFO_DEPTH + 1);
  localparam int AHEAD_W = $clog2(BLOCKS_AHEAD + 1);
  localparam int SHARE_END_W = LOG_COUNT_W + 1;
  localparam int LOG_WAY_LINES = NUM_BANKS * SETS_PER_BANK;
  localparam int REFILL_LEVEL = 4;
  localparam int LOG_LINE_USED_W = LOG_LAP_BIT + 1;
  localparam int RECENT_FETCHES = 16;
  localparam int START_PREFETCHES = 4;
  localparam int START_COUNT_W = $clog2(START_PREFETCHES + 1);
  localparam int CARRY_TREE_LEVELS = $clog2(SHARE_END_W);
  localparam int CARRY_TREE_W = 2 ** CARRY_TREE_LEVELS;

  typedef logic [STREAM_PTR_W-1:0] pb_stream_ptr_t;
  typedef logic [STREAM_COUNT_W-1:0] pb_stream_count_t;
  typedef logic [LOG_COUNT_W-1:0] pb_log_offset_t;
  typedef logic [SHARE_END_W-1:0] pb_share_end_t;
  typedef logic [STREAM_W-1:0] pb_stream_t;
  typedef logic [STREAM_GEN_W-1:0] pb_stream_gen_t;

  typedef enum logic [2:0] {
    STREAM_IDLE      = 3'd0,
    STREAM_CHECK     = 3'd1,
    STREAM_STREAMING = 3'd2,
    STREAM_PAUSED    = 3'd3,
    STREAM_WAITING   = 3'd4,
    STREAM_ENDED     = 3'd5
  } pb_stream_state_e;

  // New stream as the share lookup picks it, ahead of the step to the next line
  typedef struct packed {
    pb_stream_t stream;
    logic ok;
    pb_line_addr_t miss_addr;
    pb_log_slot_t slot;
    pb_log_line_t line;
    pb_core_t core;
    pb_log_line_t base;
    pb_log_offset_t lines;
  } pb_stream_pick_t;

  // New stream as the share lookup leaves it
  typedef struct packed {
    pb_stream_t stream;
    logic ok;
    pb_line_addr_t miss_addr;
    pb_log_slot_t slot;
    pb_log_line_t line;
    pb_core_t core;
    pb_log_line_t base;
    pb_log_offset_t lines;
    pb_share_end_t share_end;
    pb_log_offset_t next_offset;
    pb_log_line_t next_line;
  } pb_stream_setup_t;

  // Stream fields the engine and the log line check look at
  typedef struct packed {
    pb_stream_gen_t gen;
    logic live;
    logic ended;
    logic reading;
    logic read_out;
    logic setup_wait;
    logic first;
    logic quiet;
    logic start_open;
    pb_line_addr_t miss_addr;
    pb_log_slot_t slot;
    pb_core_t core;
    logic lap;
    pb_stream_ptr_t wr_ptr;
  } pb_stream_view_t;

  typedef enum logic [1:0] {
    LINE_TAKEN     = 2'd0,
    LINE_END_CHECK = 2'd1,
    LINE_END_BAD   = 2'd2,
    LINE_END_ORDER = 2'd3
  } pb_line_verdict_e;

  typedef struct packed {
    pb_line_verdict_e verdict;
    logic first;
    logic lap;
  } pb_line_result_t;

  // Prefetch waiting for the low channel
  typedef struct packed {
    pb_line_addr_t   addr;
    pb_prefetch_id_t id;
    logic            start;
  } pb_stream_prefetch_t;

  // Log lines that the current log ways can hold
  function automatic pb_share_end_t pb_log_capacity(logic [1:0] log_ways);
    case (log_ways)
      2'd0: return '0;
      2'd1: return pb_share_end_t'(LOG_WAY_LINES);
      default: return pb_share_end_t'(LOG_LINES_MAX);
    endcase
  endfunction

  // Tell whether first + second + third + carry_in reaches 2**SHARE_END_W,
  // for a total below 2**(SHARE_END_W + 1). The three values are added in
  // carry-save form and the carry is found by a tree, to avoid a ripple
  // carry through each bound compare of the share lookup.
  function automatic logic pb_sum_carry(pb_share_end_t first, pb_share_end_t second,
                                        pb_share_end_t third, logic carry_in);
    pb_share_end_t                    sum;
    logic          [   SHARE_END_W:0] carry;
    logic          [CARRY_TREE_W-1:0] generate_bits;
    logic          [CARRY_TREE_W-1:0] propagate_bits;
    sum = first ^ second ^ third;
    carry = {(first & second) | (first & third) | (second & third), carry_in};
    generate_bits = '0;
    propagate_bits = '1;
    generate_bits[SHARE_END_W-1:0] = sum & carry[SHARE_END_W-1:0];
    propagate_bits[SHARE_END_W-1:0] = sum | carry[SHARE_END_W-1:0];

    // Merge neighbouring groups, the upper one last
    for (int level = 1; level <= CARRY_TREE_LEVELS; level++) begin
      for (int group = 0; group < (CARRY_TREE_W >> level); group++) begin
        generate_bits[group] = generate_bits[2*group+1] |
            (propagate_bits[2*group+1] & generate_bits[2*group]);
        propagate_bits[group] = propagate_bits[2*group+1] & propagate_bits[2*group];
      end
    end
    return carry[SHARE_END_W] | generate_bits[0];
  endfunction

  // Compare log offsets through the carry tree
  function automatic logic pb_offset_below(pb_log_offset_t offset, pb_log_offset_t bound,
                                           logic inclusive);
    return pb_sum_carry(~pb_share_end_t'(offset), pb_share_end_t'(bound), '0, inclusive);
  endfunction

  // A line is readable outside the lines being packed or written, and below
  // the write position until the writer first wraps
  function automatic logic pb_log_readable(pb_log_offset_t offset, pb_log_window_t window);
    logic in_flight;
    logic below_ack;
    logic to_pack;
    logic unused_lap;
    unused_lap = window.lap;
    below_ack = pb_offset_below(offset, window.ack_ptr, 1'b0);
    to_pack = pb_offset_below(offset, window.pack_ptr, 1'b1);
    if (!pb_offset_below(window.pack_ptr, window.ack_ptr, 1'b0)) begin
      in_flight = !below_ack && to_pack;
    end else begin
      in_flight = !below_ack || to_pack;
    end
    return window.active && !in_flight && (window.wrapped || below_ack);
  endfunction

endpackage
