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
  logic            [NUM_CORES-1:0] fits;
  logic            [NUM_CORES-1:0] ack_first;

  // Lookup of each pointer
  pb_log_line_t                    lines_in      [SOURCES];
  pb_stream_pick_t                 picks         [SOURCES];
  logic            [  SOURCES-1:0] readable;

  pb_stream_pick_t                 pick_nxt;
  logic                            setup_valid_r;
  pb_stream_pick_t                 pick_r;

  // Step of the picked share
  pb_log_offset_t                  offset_inc;
  logic                            wrap;

  // Check each share against the capacity, and order each window, with the
  // shares and windows of the cycle the pointer arrives
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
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
    pb_log_line_t                  line;
    pb_share_end_t                 line_flip;
    logic          [NUM_CORES-1:0] holds;
    logic          [NUM_CORES-1:0] first;
    logic          [NUM_CORES-1:0] pick;
    logic          [NUM_CORES-1:0] window_ok;
    logic                          found;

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

    always_comb begin
      picks[source]        = '0;
      picks[source].stream = i_fetch_stream;
      picks[source].ok     = readable[source];
      picks[source].line   = line;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (pick[core]) begin
          picks[source].core = pb_core_t'(core);
        end
        picks[source].base  = picks[source].base | (pick[core] ? i_shares[core].base : '0);
        picks[source].lines = picks[source].lines | (pick[core] ? i_shares[core].lines : '0);
      end
    end
  end

  // Let the lane beat pick the result last
  always_comb begin
    if (i_lane_ptr_valid) begin
      pick_nxt           = picks[LANE_SOURCE];
      pick_nxt.miss_addr = i_lane_ptr_addr;
      pick_nxt.slot      = i_lane_ptr.slot;
    end else begin
      pick_nxt           = picks[FETCH_SOURCE];
      pick_nxt.miss_addr = i_fetch_ptr_addr;
      pick_nxt.slot      = i_fetch_ptr.slot;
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
      pick_r <= pick_nxt;
    end
  end

  // Step to the line after the pointer's, wrapping at the end of the share.
  // The step and the share end come from the registered pick, to keep every
  // adder off the path from the shares, which fan out to all engines. Without
  // a share the step follows core 0's bounds.
  assign offset_inc = pb_log_offset_t'(pick_r.line) - pb_log_offset_t'(pick_r.base) + 1'b1;
  assign wrap = (offset_inc >= pick_r.lines);

  always_comb begin
    o_setup.stream      = pick_r.stream;
    o_setup.ok          = pick_r.ok;
    o_setup.miss_addr   = pick_r.miss_addr;
    o_setup.slot        = pick_r.slot;
    o_setup.line        = pick_r.line;
    o_setup.core        = pick_r.core;
    o_setup.base        = pick_r.base;
    o_setup.lines       = pick_r.lines;
    o_setup.share_end   = pb_share_end_t'(pick_r.base) + pb_share_end_t'(pick_r.lines);
    o_setup.next_offset = wrap ? '0 : offset_inc;
    o_setup.next_line   = wrap ? pick_r.base : pick_r.line + 1'b1;
  end

  assign o_setup_valid = setup_valid_r;

  logic unused_ptr;
  assign unused_ptr = ^{i_lane_ptr.valid, i_fetch_ptr.valid};

endmodule
