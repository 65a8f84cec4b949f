// Parked head of a bank source

module pb_bank_park #(
    parameter int WAIT_CYCLES = 16
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_issue,
    input  logic i_done,
    input  logic i_retry,
    input  logic i_wake,
    input  logic i_carry,
    output logic o_parked,
    output logic o_in_flight
);

  localparam int WAIT_W = $clog2(WAIT_CYCLES + 1);

  logic              in_flight_r;
  logic              waiting_r;
  logic [WAIT_W-1:0] wait_count_r;

  assign o_parked = in_flight_r || waiting_r;
  assign o_in_flight = in_flight_r;

  // Hold the head while it is in the pipeline. A queue with two heads carries
  // the second one's flight over when the first leaves.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 1'b0;
    end else if (i_issue) begin
      in_flight_r <= 1'b1;
    end else if (i_done && i_carry) begin
      in_flight_r <= 1'b1;
    end else if (i_done || i_retry) begin
      in_flight_r <= 1'b0;
    end
  end

  // Let a retried head wait for a release or a time-out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
      wait_count_r <= '0;
    end else if (i_retry) begin
      waiting_r <= 1'b1;
      wait_count_r <= '0;
    end else if (waiting_r) begin
      if (i_wake || int'(wait_count_r) == WAIT_CYCLES - 1) begin
        waiting_r <= 1'b0;
      end
      wait_count_r <= wait_count_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // One op in flight, one outcome each
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_issue |-> !o_parked)
  else $error("pb_bank_park: issue while parked");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) (i_done || i_retry) |-> in_flight_r)
  else $error("pb_bank_park: outcome without an op in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !(i_done && i_retry))
  else $error("pb_bank_park: done and retry together");

  // A carried flight comes only with the head's decision
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_carry |-> i_done)
  else $error("pb_bank_park: flight carried without a decision");
`endif

endmodule
