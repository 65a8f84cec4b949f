// Core port snoop cover points

// Ports take the names of the snoop path's own signals, which the bind connects by name
module pb_port_snoop_cover
  import pb_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [$clog2(SNOOP_CREDITS + 1)-1:0] credits_r,
    input logic                                 i_inval_valid,
    input logic                                 i_dsnoop_valid
);

  c_snoop_waits_on_credit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      credits_r == '0 && (i_inval_valid || i_dsnoop_valid));

endmodule

bind pb_port_snoop pb_port_snoop_cover u_cover (.*);
