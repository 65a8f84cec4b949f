// Core port cover points

// Ports take the names of the port's own signals, which the bind connects by name
module pb_core_port_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic start,
    input logic i_fetch_valid,
    input logic i_data_valid
);

  // A request in the first cycle it is allowed. The first credit leaves a
  // cycle after the port opens, and the core may use it in the next cycle.
  c_first_cycle_fetch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start ##2 i_fetch_valid);
  c_first_cycle_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start ##2 i_data_valid);

endmodule

bind pb_core_port pb_core_port_cover u_cover (.*);
