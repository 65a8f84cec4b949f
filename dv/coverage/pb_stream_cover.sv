// Stream cover points

// Ports take the names of the stream's own signals, which the bind connects by name
module pb_stream_cover
  import pb_pkg::*;
  import pb_stream_pkg::*;
#(
    parameter int STREAM_ID = 0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input pb_stream_state_e state_r,
    input pb_stream_state_e state_nxt,
    input pb_stream_gen_t   gen_r,
    input logic             i_setup_valid,
    input pb_stream_setup_t i_setup,
    input logic             o_end_range,
    input logic             lap_r,
    input logic             lap_nxt,
    input pb_svb_end_t      i_end        [SVB_END_KINDS],
    input logic             i_replace,
    input logic             i_read_grant,
    input logic             read_req_r,
    input logic             read_out_r,
    input logic             resume,
    input logic             skipped
);

  logic old_ending;

  // Find an ending of this stream from an earlier generation
  always_comb begin
    old_ending = 1'b0;
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      if (i_end[kind].valid && (i_end[kind].stream == pb_stream_t'(STREAM_ID)) &&
          (i_end[kind].gen != gen_r)) begin
        old_ending = 1'b1;
      end
    end
  end

  // State transitions
  c_idle_to_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_IDLE && state_nxt == STREAM_CHECK);
  c_check_to_streaming :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_CHECK && state_nxt == STREAM_STREAMING);
  c_check_to_ended :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_CHECK && state_nxt == STREAM_ENDED);
  c_streaming_to_paused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_STREAMING && state_nxt == STREAM_PAUSED);
  c_paused_to_streaming :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_PAUSED && state_nxt == STREAM_STREAMING);
  c_streaming_to_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_STREAMING && state_nxt == STREAM_WAITING);
  c_waiting_to_streaming :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_WAITING && state_nxt == STREAM_STREAMING);
  c_streaming_to_ended :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_STREAMING && state_nxt == STREAM_ENDED);
  c_paused_to_ended :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_PAUSED && state_nxt == STREAM_ENDED);
  c_waiting_to_ended :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_WAITING && state_nxt == STREAM_ENDED);
  c_ended_to_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_ENDED && state_nxt == STREAM_CHECK);
  c_paused_replaced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STREAM_PAUSED && i_replace);
  c_skip_resumes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) resume && skipped);
  c_replaced_reading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_replace && read_out_r);
  c_live_replaced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {STREAM_STREAMING, STREAM_PAUSED, STREAM_WAITING} && state_nxt == STREAM_CHECK);

  // First log read after the share lookup, at once and behind a read of the old generation
  c_first_read_granted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STREAM_CHECK && i_read_grant);
  c_first_read_behind_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STREAM_CHECK && read_req_r && read_out_r);

  // Reasons a stream ends here; the log line checks end the others
  c_end_no_share :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_setup_valid && !i_setup.ok);
  c_end_not_readable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_end_range);

  // Lap toggle on a read that wraps the share, and an ending of an old generation
  c_lap_toggle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lap_nxt != lap_r && state_r != STREAM_CHECK);
  c_old_generation_ending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) old_ending);

  // Reset in each state after traffic
  c_reset_in_check :
  cover property (@(posedge i_clk) i_rst_n ##1 !i_rst_n && state_r == STREAM_CHECK);
  c_reset_in_streaming :
  cover property (@(posedge i_clk) i_rst_n ##1 !i_rst_n && state_r == STREAM_STREAMING);
  c_reset_in_paused :
  cover property (@(posedge i_clk) i_rst_n ##1 !i_rst_n && state_r == STREAM_PAUSED);
  c_reset_in_waiting :
  cover property (@(posedge i_clk) i_rst_n ##1 !i_rst_n && state_r == STREAM_WAITING);
  c_reset_in_ended :
  cover property (@(posedge i_clk) i_rst_n ##1 !i_rst_n && state_r == STREAM_ENDED);

endmodule

bind pb_stream pb_stream_cover #(.STREAM_ID(STREAM_ID)) u_cover (.*);
