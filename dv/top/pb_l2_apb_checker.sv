// Protocol checks on the APB port

module pb_l2_apb_checker (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pready,
    input logic i_irq
);

  int edges = 0;
  always @(posedge i_clk) edges <= edges + 1;

  // Quiet outputs from the first edge with reset low
  a_quiet_in_reset :
  assert property (@(posedge i_clk) edges > 0 && !$past(i_rst_n) |-> !i_pready && !i_irq)
  else $error("PREADY or the interrupt active while in reset");

endmodule
