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

    // Pointer's line readable now, and the setup of the stream a cycle later
    output logic             o_now_ok,
    output logic             o_setup_valid,
    output pb_stream_setup_t o_setup
);

  // Share of the pointer's line
  logic             [NUM_CORES-1:0] holds;
  pb_log_offset_t                   offset        [NUM_CORES];
  pb_share_end_t                    share_end     [NUM_CORES];
  logic                             found;
  pb_core_t                         found_core;

  // Readability and the setup
  logic                             readable;
  pb_log_offset_t                   offset_inc;
  logic                             wrap;
  pb_stream_setup_t                 setup_nxt;
  logic                             setup_valid_r;
  pb_stream_setup_t                 setup_r;

  // Find the shares that hold the pointer's line, with the shares and
  // windows of the cycle the pointer arrives
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      offset[core] = pb_log_offset_t'(i_fetch_ptr.line) - pb_log_offset_t'(i_shares[core].base);
      holds[core] = (i_fetch_ptr.line >= i_shares[core].base) &&
          (offset[core] < i_shares[core].lines);
      share_end[core] = pb_share_end_t'(i_shares[core].base) +
          pb_share_end_t'(i_shares[core].lines);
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

  // Check the line against its share's window and the capacity
  assign readable = found && (share_end[found_core] <= i_capacity) && pb_log_readable(
      offset[found_core], i_windows[found_core]
  );

  // Step to the line after the pointer's, wrapping at the end of the share
  assign offset_inc = offset[found_core] + 1'b1;
  assign wrap = (offset_inc >= i_shares[found_core].lines);

  always_comb begin
    setup_nxt             = '0;
    setup_nxt.stream      = i_fetch_stream;
    setup_nxt.ok          = readable;
    setup_nxt.miss_addr   = i_fetch_ptr_addr;
    setup_nxt.slot        = i_fetch_ptr.slot;
    setup_nxt.line        = i_fetch_ptr.line;
    setup_nxt.core        = found_core;
    setup_nxt.base        = i_shares[found_core].base;
    setup_nxt.lines       = i_shares[found_core].lines;
    setup_nxt.share_end   = share_end[found_core];
    setup_nxt.next_offset = wrap ? '0 : offset_inc;
    setup_nxt.next_line   = wrap ? i_shares[found_core].base : i_fetch_ptr.line + 1'b1;
  end

  // Read the pointer's line at once when it is readable
  assign o_now_ok = i_fetch_ptr_valid && readable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_valid_r <= 1'b0;
    end else begin
      setup_valid_r <= i_fetch_ptr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_ptr_valid) begin
      setup_r <= setup_nxt;
    end
  end

  assign o_setup_valid = setup_valid_r;
  assign o_setup = setup_r;

  logic unused_ptr;
  assign unused_ptr = i_fetch_ptr.valid;

endmodule
