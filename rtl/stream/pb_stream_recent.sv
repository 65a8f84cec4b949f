// Recent fetch lines of one core

module pb_stream_recent
  import pb_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fetch looked up in the SVB, demand or next-line
    input logic          i_fetch_valid,
    input pb_line_addr_t i_fetch_addr,

    // Line of the entry the stream engine probes
    input  pb_line_addr_t i_probe_addr,
    output logic          o_probe_hit
);

  localparam int SLOT_W = $clog2(DEPTH);

  typedef logic [SLOT_W-1:0] slot_t;

  logic          [DEPTH-1:0] valid_r;
  pb_line_addr_t             addr_r  [DEPTH];
  slot_t                     next_r;
  logic          [DEPTH-1:0] match;

  // Keep the newest lines, overwriting the oldest
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      next_r  <= '0;
    end else if (i_fetch_valid) begin
      valid_r[next_r] <= 1'b1;
      next_r <= (int'(next_r) == DEPTH - 1) ? '0 : next_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_valid) begin
      addr_r[next_r] <= i_fetch_addr;
    end
  end

  // Match the probed line
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      match[slot] = valid_r[slot] && (addr_r[slot] == i_probe_addr);
    end
  end

  assign o_probe_hit = |match;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(next_r) < DEPTH)
  else $error("pb_stream_recent: write slot %0d of %0d", next_r, DEPTH);

  a_filled_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    !valid_r[next_r] |-> (valid_r >> next_r) == '0)
  else $error("pb_stream_recent: slot %0d empty below a filled one", next_r);
`endif

endmodule
