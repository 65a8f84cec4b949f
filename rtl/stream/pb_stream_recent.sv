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

    // InvalidateI entering the core's ordered queue
    input logic          i_inval_valid,
    input pb_line_addr_t i_inval_addr,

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
  logic          [DEPTH-1:0] inval_match;
  logic          [DEPTH-1:0] valid_nxt;

  // Drop an invalidated line, then keep the newest lines over the oldest. A
  // fetch of the line in the cycle of its InvalidateI stays, because its
  // answer reaches the L1-I behind the InvalidateI.
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      inval_match[slot] = i_inval_valid && valid_r[slot] && (addr_r[slot] == i_inval_addr);
    end
    valid_nxt = valid_r & ~inval_match;
    if (i_fetch_valid) begin
      valid_nxt[next_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      next_r  <= '0;
    end else begin
      valid_r <= valid_nxt;
      if (i_fetch_valid) begin
        next_r <= (int'(next_r) == DEPTH - 1) ? '0 : next_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_valid) begin
      addr_r[next_r] <= i_fetch_addr;
    end
  end

  // Match the probed line, already without an invalidated one
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      match[slot] = valid_r[slot] && !inval_match[slot] && (addr_r[slot] == i_probe_addr);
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

  // Check that an InvalidateI leaves no copy of its line but a fetch of the same cycle
  logic          inval_check_r;
  pb_line_addr_t inval_addr_r;
  logic          inval_kept_r;
  logic          [DEPTH-1:0] inval_left;

  always_ff @(posedge i_clk) begin
    inval_check_r <= i_inval_valid;
    inval_addr_r  <= i_inval_addr;
    inval_kept_r  <= i_fetch_valid && (i_fetch_addr == i_inval_addr);
  end

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      inval_left[slot] = valid_r[slot] && (addr_r[slot] == inval_addr_r);
    end
  end

  a_inval_removes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    inval_check_r |-> $countones(inval_left) <= int'(inval_kept_r))
  else $error("pb_stream_recent: line %h still held after its InvalidateI", inval_addr_r);
`endif

endmodule
