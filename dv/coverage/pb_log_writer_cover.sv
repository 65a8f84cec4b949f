// Log writer cover points

// Ports take the names of the writer's own signals, which the bind connects by name
module pb_log_writer_cover
  import pb_pkg::*;
  import pb_log_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic            [               1:0] i_log_ways,
    input logic                                 lap_r,
    input logic                                 lap_nxt,
    input logic            [LOG_WRITE_SLOT_W:0] seq_head_r,
    input logic            [LOG_WRITE_SLOT_W:0] seq_tail_r,
    input pb_core_events_t                      o_events
);

  logic [1:0] log_ways_r;

  // Keep the log ways of the last cycle
  always_ff @(posedge i_clk) begin
    log_ways_r <= i_log_ways;
  end

  c_share_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lap_nxt != lap_r);
  c_retire_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.log_entry_drop);
  c_index_drop_writer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.index_drop);

  // A shrink while log writes wait for their acknowledgment
  c_shrink_writes_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_ways < log_ways_r && seq_tail_r != seq_head_r);

endmodule

bind pb_log_writer pb_log_writer_cover u_cover (.*);
