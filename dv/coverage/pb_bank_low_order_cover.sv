// Start queue order cover points

// Ports take the names of the order block's own signals, which the bind connects by name
module pb_bank_low_order_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic sel_start,
    input logic start_valid,
    input logic i_own_valid,
    input logic i_own_oldest_aged
);

  // A new stream's entry passing an older one, and held by an entry past its bound
  c_stream_start_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sel_start && i_own_valid);
  c_stream_start_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_valid && i_own_oldest_aged);

endmodule

bind pb_bank_low_order pb_bank_low_order_cover u_cover (.*);
