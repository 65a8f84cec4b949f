// Log writer types

package pb_log_pkg;

  import pb_pkg::*;

  // Line buffers and writes in flight
  localparam int LOG_BUFFERS = 2;
  localparam int LOG_WRITE_SLOTS = 8;
  localparam int LOG_WRITE_SLOT_W = $clog2(LOG_WRITE_SLOTS);
  localparam int LOG_WAY_LINES = NUM_BANKS * SETS_PER_BANK;
  localparam int LOG_SHARE_END_W = LOG_COUNT_W + 1;
  localparam int LOG_PACKED_W = LOG_ENTRIES_PER_LINE * LOG_ENTRY_W;

  typedef logic [LOG_WRITE_SLOT_W-1:0] pb_log_seq_t;
  typedef logic [LOG_COUNT_W-1:0] pb_log_offset_t;
  typedef logic [LOG_ENTRIES_PER_LINE-1:0][LOG_ENTRY_W-1:0] pb_log_entries_t;

  typedef enum logic [1:0] {
    LBUF_FREE = 2'd0,
    LBUF_PACK = 2'd1,
    LBUF_FULL = 2'd2,
    LBUF_SEND = 2'd3
  } pb_log_buf_e;

  // Index update waiting for the crossbar
  typedef struct packed {
    pb_line_addr_t addr;
    logic          svb_hit;
    pb_idx_ptr_t   idx_ptr;
  } pb_log_index_t;

  // Log lines that the current log ways hold; the reserved value 3 counts as two
  function automatic logic [LOG_SHARE_END_W-1:0] pb_log_capacity(logic [1:0] log_ways);
    case (log_ways)
      2'd0: return '0;
      2'd1: return LOG_SHARE_END_W'(LOG_WAY_LINES);
      default: return LOG_SHARE_END_W'(LOG_LINES_MAX);
    endcase
  endfunction

  // A share fits when it is not empty and ends within the capacity
  function automatic logic pb_log_share_fits(pb_log_share_t share, logic [1:0] log_ways);
    logic [LOG_SHARE_END_W-1:0] share_end;
    share_end = LOG_SHARE_END_W'(share.base) + LOG_SHARE_END_W'(share.lines);
    return (share.lines != '0) && (share_end <= pb_log_capacity(log_ways));
  endfunction

endpackage
