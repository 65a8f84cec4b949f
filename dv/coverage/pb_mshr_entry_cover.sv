// MSHR entry cover points

// Ports take the names of the entry's own signals, which the bind connects by name
module pb_mshr_entry_cover
  import pb_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [$clog2(MSHR_WAITERS + 1)-1:0] waiter_count_r
);

  c_waiters_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(waiter_count_r) == MSHR_WAITERS);

endmodule

bind pb_mshr_entry pb_mshr_entry_cover u_cover (.*);
