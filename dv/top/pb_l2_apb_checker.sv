// Protocol checks on the APB port

module pb_l2_apb_checker (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pready,
    input logic i_irq
);

  int edges = 0;
  always @(posedge i_clk) edges <= edges + 1;

  // No PREADY while the pin or the registered reset is low
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) edges > 0 && (!i_rst_n || !$past(i_rst_n)) |-> !i_pready)
  else $error("PREADY while the pin or the registered reset is low");

  // No interrupt from the edge after the registered reset is sampled low
  a_quiet_in_reset :
  assert property (@(posedge i_clk) edges > 1 && !$past(i_rst_n, 2) |-> !i_irq)
  else $error("interrupt active while in reset");

endmodule
