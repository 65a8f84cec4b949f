// Ordered i-side queue cover points

// Ports take the names of the queue's own signals, which the bind connects by name
module pb_port_iside_queue_cover
  import pb_pkg::*;
#(
    parameter int DEPTH = ISIDE_QUEUE_DEPTH
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic [$clog2(DEPTH + 1)-1:0] count_r
);

  c_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) == DEPTH);

endmodule

bind pb_port_iside_queue pb_port_iside_queue_cover #(.DEPTH(DEPTH)) u_cover (.*);
