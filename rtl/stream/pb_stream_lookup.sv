// Share lookup for a new stream

module pb_stream_lookup
  import pb_pkg::*;
  import pb_stream_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pointer of the prefetch lane, which goes first, and the held or fetch pointer
    input logic          i_lane_ptr_valid,
    input pb_line_addr_t i_lane_ptr_addr,
    input pb_idx_ptr_t   i_lane_ptr,
    input pb_line_addr_t i_fetch_ptr_addr,
    input pb_idx_ptr_t   i_fetch_ptr,

    // Pointer taken for this stream
    input logic       i_take,
    input pb_stream_t i_fetch_stream,

    // Shares, windows and log capacity
    input pb_log_share_t  i_shares  [NUM_CORES],
    input pb_log_window_t i_windows [NUM_CORES],
    input pb_share_end_t  i_capacity,

    // Line of each pointer readable now, and the setup of the stream a cycle later
    output logic             o_lane_ok,
    output logic             o_fetch_ptr_ok,
    output logic             o_setup_valid,
    output pb_stream_setup_t o_setup
);

  localparam int SOURCES = 2;
  localparam int LANE_SOURCE = 0;
  localparam int FETCH_SOURCE = 1;

  // Share bounds from the registers
  pb_share_end_t                    share_end     [NUM_CORES];
  logic             [NUM_CORES-1:0] fits;
  logic             [NUM_CORES-1:0] ack_first;

  // Lookup of each pointer
  pb_log_line_t                     lines_in      [  SOURCES];
  pb_stream_setup_t                 setups        [  SOURCES];
  logic             [  SOURCES-1:0] readable;

  pb_stream_setup_t                 setup_nxt;
  logic                             setup_valid_r;
  pb_stream_setup_t                 setup_r;

  // Check each share against the capacity, and order each window, with the
  // shares and windows of the cycle the pointer arrives
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      share_end[core] = pb_share_end_t'(i_shares[core].base) +
          pb_share_end_t'(i_shares[core].lines);
      fits[core] = !pb_sum_carry(
        ~i_capacity,
        pb_share_end_t'(i_shares[core].base),
        pb_share_end_t'(i_shares[core].lines),
        1'b0
      );
      ack_first[core] = !pb_offset_below(i_windows[core].pack_ptr, i_windows[core].ack_ptr, 1'b0);
    end
  end

  assign lines_in[LANE_SOURCE]  = i_lane_ptr.line;
  assign lines_in[FETCH_SOURCE] = i_fetch_ptr.line;

  // Look up both pointers at once, so that the lane beat only picks the result.
  // Every bound is compared with the line rather than with its offset in the
  // share, which equals the offset check for a line the share holds.
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    pb_log_line_t                   line;
    pb_share_end_t                  line_flip;
    logic           [NUM_CORES-1:0] holds;
    logic           [NUM_CORES-1:0] first;
    logic           [NUM_CORES-1:0] pick;
    logic           [NUM_CORES-1:0] window_ok;
    logic           [NUM_CORES-1:0] at_end;
    pb_log_offset_t                 offset_inc      [NUM_CORES];
    logic                           found;
    logic                           wrap;
    pb_log_offset_t                 pick_offset_inc;

    assign line = lines_in[source];
    assign line_flip = ~pb_share_end_t'(line);

    // Compare the line with the bounds of every share and window
    always_comb begin
      for (int core = 0; core < NUM_CORES; core++) begin
        pb_share_end_t base;
        pb_share_end_t lines;
        logic          below_base;
        logic          below_end;
        logic          below_ack;
        logic          to_pack;
        logic          in_flight;
        base = pb_share_end_t'(i_shares[core].base);
        lines = pb_share_end_t'(i_shares[core].lines);
        below_base = pb_sum_carry(line_flip, base, '0, 1'b0);
        below_end = pb_sum_carry(line_flip, base, lines, 1'b0);
        below_ack = pb_sum_carry(line_flip, base, pb_share_end_t'(i_windows[core].ack_ptr), 1'b0);
        to_pack = pb_sum_carry(line_flip, base, pb_share_end_t'(i_windows[core].pack_ptr), 1'b1);
        if (ack_first[core]) begin
          in_flight = !below_ack && to_pack;
        end else begin
          in_flight = !below_ack || to_pack;
        end
        holds[core] = !below_base && below_end;
        window_ok[core] = fits[core] && i_windows[core].active && !in_flight &&
            (i_windows[core].wrapped || below_ack);
        at_end[core] = pb_sum_zero(line_flip, base, lines, 1'b0);
        offset_inc[core] = pb_log_offset_t'(line) - pb_log_offset_t'(i_shares[core].base) + 1'b1;
      end
    end

    // Take the lowest-numbered core among overlapping shares, else core 0
    always_comb begin
      logic lower;
      lower = 1'b0;
      for (int core = 0; core < NUM_CORES; core++) begin
        first[core] = holds[core] && !lower;
        lower = lower || holds[core];
      end
    end

    assign found = (holds != '0);
    assign pick = {first[NUM_CORES-1:1], first[0] || !found};
    assign readable[source] = ((first & window_ok) != '0);

    // Step to the line after the pointer's, wrapping at the end of the share.
    // Without a share the step follows core 0's bounds.
    always_comb begin
      pick_offset_inc = '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        pick_offset_inc = pick_offset_inc | (pick[core] ? offset_inc[core] : '0);
      end
    end

    assign wrap = found ? ((first & at_end) != '0) : (offset_inc[0] >= i_shares[0].lines);

    always_comb begin
      setups[source]             = '0;
      setups[source].stream      = i_fetch_stream;
      setups[source].ok          = readable[source];
      setups[source].line        = line;
      setups[source].next_offset = wrap ? '0 : pick_offset_inc;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (pick[core]) begin
          setups[source].core = pb_core_t'(core);
        end
        setups[source].base = setups[source].base | (pick[core] ? i_shares[core].base : '0);
        setups[source].lines = setups[source].lines | (pick[core] ? i_shares[core].lines : '0);
        setups[source].share_end = setups[source].share_end | (pick[core] ? share_end[core] : '0);
      end
      setups[source].next_line = wrap ? setups[source].base : line + 1'b1;
    end
  end

  // Let the lane beat pick the result last
  always_comb begin
    if (i_lane_ptr_valid) begin
      setup_nxt           = setups[LANE_SOURCE];
      setup_nxt.miss_addr = i_lane_ptr_addr;
      setup_nxt.slot      = i_lane_ptr.slot;
    end else begin
      setup_nxt           = setups[FETCH_SOURCE];
      setup_nxt.miss_addr = i_fetch_ptr_addr;
      setup_nxt.slot      = i_fetch_ptr.slot;
    end
  end

  assign o_lane_ok = readable[LANE_SOURCE];
  assign o_fetch_ptr_ok = readable[FETCH_SOURCE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_valid_r <= 1'b0;
    end else begin
      setup_valid_r <= i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      setup_r <= setup_nxt;
    end
  end

  assign o_setup_valid = setup_valid_r;
  assign o_setup = setup_r;

  logic unused_ptr;
  assign unused_ptr = ^{i_lane_ptr.valid, i_fetch_ptr.valid};

endmodule
