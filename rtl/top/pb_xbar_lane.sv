// Crossbar lane merge toward one core

module pb_xbar_lane
  import pb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // One lane of every bank toward this core
    input  logic          i_valid[NUM_BANKS],
    input  pb_lane_beat_t i_beat [NUM_BANKS],
    output logic          o_ready[NUM_BANKS],

    // Merged lane
    output logic          o_valid,
    output pb_lane_beat_t o_beat,
    output pb_bank_t      o_bank,
    input  logic          i_ready
);

  localparam int BANK_IDX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  logic          [ NUM_BANKS-1:0] request;
  logic          [ NUM_BANKS-1:0] taken;
  logic          [ NUM_BANKS-1:0] grant;
  logic          [BANK_IDX_W-1:0] grant_idx;
  logic                           grant_any;

  // Bank whose message is under way
  logic                           locked_r;
  logic                           locked_nxt;
  pb_bank_t                       lock_bank_r;
  pb_bank_t                       lock_bank_nxt;
  pb_bank_t                       pick;
  logic                           pick_valid;
  pb_lane_beat_t                  pick_beat;

  // Output register
  logic                           load_ok;
  logic                           load;
  logic                           out_valid_r;
  logic                           out_valid_nxt;
  pb_lane_beat_t                  out_beat_r;
  pb_bank_t                       out_bank_r;

  // Pick a new message round robin
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      request[bank] = i_valid[bank];
    end
  end

  pb_rr_arb #(
      .N(NUM_BANKS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (request),
      .i_advance  (load && !locked_r),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_any      (grant_any)
  );

  // Stay with the bank until the last beat of its message
  assign pick = locked_r ? lock_bank_r : pb_bank_t'(grant_idx);
  assign pick_valid = locked_r ? i_valid[lock_bank_r] : grant_any;
  assign pick_beat = i_beat[pick];

  assign load_ok = !out_valid_r || i_ready;
  assign load = load_ok && pick_valid;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      taken[bank]   = load && (pick == pb_bank_t'(bank));
      o_ready[bank] = taken[bank];
    end
  end

  always_comb begin
    locked_nxt = locked_r;
    lock_bank_nxt = lock_bank_r;
    if (load) begin
      locked_nxt = !pick_beat.last;
      lock_bank_nxt = pick;
    end
  end

  // Register the beat for the core port
  assign out_valid_nxt = (out_valid_r && !i_ready) || load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r    <= 1'b0;
      lock_bank_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      locked_r    <= locked_nxt;
      lock_bank_r <= lock_bank_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_beat_r <= pick_beat;
      out_bank_r <= pick;
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;
  assign o_bank  = out_bank_r;

  logic unused_grant;
  assign unused_grant = ^grant;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Banks hold a beat until it is taken. The check keeps its own copy of the
  // offer, because in Verilator 5.052 a $stable inside a generate loop tests
  // the wrong iteration.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_input_check
    logic          held_r;
    pb_lane_beat_t beat_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r <= 1'b0;
      end else begin
        held_r <= i_valid[bank] && !o_ready[bank];
      end
      beat_r <= i_beat[bank];
    end

    a_input_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      held_r |-> i_valid[bank] && i_beat[bank] == beat_r)
    else $error("pb_xbar_lane: bank %0d dropped or changed a beat before it was taken", bank);
  end

  // The second beat of a line is offered in the cycle after the first is taken
  a_line_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) locked_r |-> i_valid[lock_bank_r])
  else $error("pb_xbar_lane: bank %0d did not offer the rest of a line", lock_bank_r);

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_valid && !i_ready |=> o_valid && $stable(
      {o_beat, o_bank}
  ))
  else $error("pb_xbar_lane: output dropped or changed before it was taken");

  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(taken))
  else $error("pb_xbar_lane: beats taken from two banks in one cycle");
`endif

endmodule
