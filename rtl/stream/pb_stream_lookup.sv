// Share lookup for a new stream

module pb_stream_lookup
  import pb_pkg::*;
  import pb_stream_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Demand fetch with a valid index pointer
    input logic          i_fetch_ptr_valid,
    input pb_line_addr_t i_fetch_ptr_addr,
    input pb_idx_ptr_t   i_fetch_ptr,
    input pb_stream_t    i_fetch_stream,

    // Shares, windows and log capacity
    input pb_log_share_t  i_shares  [NUM_CORES],
    input pb_log_window_t i_windows [NUM_CORES],
    input pb_share_end_t  i_capacity,

    // Setup of the stream to allocate
    output logic             o_setup_valid,
    output pb_stream_setup_t o_setup
);

  // Fetch stage
  logic                             fetch_valid_r;
  pb_line_addr_t                    fetch_addr_r;
  pb_idx_ptr_t                      fetch_ptr_r;
  pb_stream_t                       fetch_stream_r;
  pb_log_window_t                   fetch_windows_r  [NUM_CORES];
  pb_share_end_t                    fetch_capacity_r;
  pb_log_share_t                    fetch_shares_r   [NUM_CORES];
  pb_share_end_t                    fetch_ends_r     [NUM_CORES];

  // Share stage
  logic             [NUM_CORES-1:0] holds;
  pb_log_offset_t                   offset           [NUM_CORES];
  logic                             found;
  pb_core_t                         found_core;
  logic                             share_valid_r;
  logic                             share_found_r;
  pb_line_addr_t                    share_addr_r;
  pb_idx_ptr_t                      share_ptr_r;
  pb_stream_t                       share_stream_r;
  pb_log_window_t                   share_window_r;
  pb_share_end_t                    share_capacity_r;
  pb_core_t                         share_core_r;
  pb_log_line_t                     share_base_r;
  pb_log_offset_t                   share_lines_r;
  pb_share_end_t                    share_end_r;
  pb_log_offset_t                   share_offset_r;

  // Readability stage
  logic                             readable;
  pb_log_offset_t                   offset_inc;
  logic                             wrap;
  pb_stream_setup_t                 setup_nxt;
  logic                             setup_valid_r;
  pb_stream_setup_t                 setup_r;

  // Register the fetch with the shares and windows it sees, so that the
  // share and readability are judged as the pointer arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= i_fetch_ptr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_ptr_valid) begin
      fetch_addr_r <= i_fetch_ptr_addr;
      fetch_ptr_r <= i_fetch_ptr;
      fetch_stream_r <= i_fetch_stream;
      fetch_windows_r <= i_windows;
      fetch_capacity_r <= i_capacity;
      fetch_shares_r <= i_shares;
      for (int core = 0; core < NUM_CORES; core++) begin
        fetch_ends_r[core] <= pb_share_end_t'(i_shares[core].base) +
            pb_share_end_t'(i_shares[core].lines);
      end
    end
  end

  // Find the shares that hold the pointer's line
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      offset[core] = pb_log_offset_t'(fetch_ptr_r.line) -
          pb_log_offset_t'(fetch_shares_r[core].base);
      holds[core] = (fetch_ptr_r.line >= fetch_shares_r[core].base) &&
          (offset[core] < fetch_shares_r[core].lines);
    end
  end

  // Take the lowest-numbered core among overlapping shares
  always_comb begin
    found = 1'b0;
    found_core = '0;
    for (int core = NUM_CORES - 1; core >= 0; core--) begin
      if (holds[core]) begin
        found = 1'b1;
        found_core = pb_core_t'(core);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_valid_r <= 1'b0;
    end else begin
      share_valid_r <= fetch_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_valid_r) begin
      share_found_r <= found;
      share_addr_r <= fetch_addr_r;
      share_ptr_r <= fetch_ptr_r;
      share_stream_r <= fetch_stream_r;
      share_window_r <= fetch_windows_r[found_core];
      share_capacity_r <= fetch_capacity_r;
      share_core_r <= found_core;
      share_base_r <= fetch_shares_r[found_core].base;
      share_lines_r <= fetch_shares_r[found_core].lines;
      share_end_r <= fetch_ends_r[found_core];
      share_offset_r <= offset[found_core];
    end
  end

  // Check the line against its share's window and the capacity
  assign readable = share_found_r && (share_end_r <= share_capacity_r) && pb_log_readable(
      share_offset_r, share_window_r
  );

  // Step to the line after the pointer's, wrapping at the end of the share
  assign offset_inc = share_offset_r + 1'b1;
  assign wrap = (offset_inc >= share_lines_r);

  always_comb begin
    setup_nxt             = '0;
    setup_nxt.stream      = share_stream_r;
    setup_nxt.ok          = readable;
    setup_nxt.miss_addr   = share_addr_r;
    setup_nxt.slot        = share_ptr_r.slot;
    setup_nxt.line        = share_ptr_r.line;
    setup_nxt.core        = share_core_r;
    setup_nxt.base        = share_base_r;
    setup_nxt.lines       = share_lines_r;
    setup_nxt.share_end   = share_end_r;
    setup_nxt.next_offset = wrap ? '0 : offset_inc;
    setup_nxt.next_line   = wrap ? share_base_r : share_ptr_r.line + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_valid_r <= 1'b0;
    end else begin
      setup_valid_r <= share_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (share_valid_r) begin
      setup_r <= setup_nxt;
    end
  end

  assign o_setup_valid = setup_valid_r;
  assign o_setup = setup_r;

  logic unused_ptr;
  assign unused_ptr = share_ptr_r.valid;

endmodule
