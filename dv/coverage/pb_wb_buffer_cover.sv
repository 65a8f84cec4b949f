// Writeback buffer cover points

// Ports take the names of the buffer's own signals, which the bind connects by name
module pb_wb_buffer_cover
  import pb_pkg::*;
  import pb_fabric_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [WB_COUNT_W-1:0] lines_r
);

  c_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(lines_r) == WB_LINES);

endmodule

bind pb_wb_buffer pb_wb_buffer_cover u_cover (.*);
