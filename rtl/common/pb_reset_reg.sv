// Registered reset

module pb_reset_reg (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n,
    output logic o_ports_open
);

  logic rst_n_r;

  // Sample the reset pin
  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  assign o_rst_n = rst_n_r;

  // Open the ports only while both the pin and the register are high
  assign o_ports_open = i_rst_n && rst_n_r;

`ifndef SYNTHESIS
  a_follows_pin :
  assert property (@(posedge i_clk) 1'b1 |=> o_rst_n == $past(i_rst_n))
  else $error("pb_reset_reg: registered reset differs from the pin of the edge before");

  a_shut_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !o_rst_n |-> !o_ports_open)
  else $error("pb_reset_reg: ports open while the pin or the registered reset is low");
`endif

endmodule
