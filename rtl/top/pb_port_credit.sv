// Credit pulses toward a core

module pb_port_credit #(
    parameter  int CREDITS = 8,
    localparam int COUNT_W = $clog2(CREDITS + 1)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    input  logic i_return,
    output logic o_credit
);

  localparam int SUM_W = COUNT_W + 1;
  localparam logic [SUM_W-1:0] CREDITS_SUM = SUM_W'(CREDITS);

  logic [COUNT_W-1:0] owed_r;
  logic [COUNT_W-1:0] owed_nxt;
  logic [  SUM_W-1:0] owed_sum;
  logic               send;
  logic               credit_r;

  // Add the first credits and the returns, then send one a cycle
  always_comb begin
    owed_sum = SUM_W'(owed_r) + SUM_W'(i_return);
    if (i_start) begin
      owed_sum = owed_sum + CREDITS_SUM;
    end
    send     = (owed_sum != '0);
    owed_nxt = COUNT_W'(owed_sum - SUM_W'(send));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r   <= '0;
      credit_r <= 1'b0;
    end else begin
      owed_r   <= owed_nxt;
      credit_r <= send;
    end
  end

  assign o_credit = credit_r;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // The port never owes more credits than the channel has
  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(owed_sum) <= CREDITS)
  else $error("pb_port_credit: %0d credits owed, more than %0d", owed_sum, CREDITS);
`endif

endmodule
