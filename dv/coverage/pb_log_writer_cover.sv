// Log writer cover points

// Ports take the names of the writer's own signals, which the bind connects by name
module pb_log_writer_cover
  import pb_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            lap_r,
    input logic            lap_nxt,
    input pb_core_events_t o_events
);

  c_share_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lap_nxt != lap_r);
  c_retire_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.log_entry_drop);
  c_index_drop_writer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.index_drop);

endmodule

bind pb_log_writer pb_log_writer_cover u_cover (.*);
