// Log line check cover points

// Ports take the names of the check's own signals, which the bind connects by name
module pb_stream_check_cover
  import pb_pkg::*;
  import pb_stream_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             line_valid,
    input logic             match,
    input pb_line_verdict_e verdict,
    input pb_stream_view_t  view,
    input pb_core_t         line_core,
    input logic             line_lap,
    input logic             line_bad,
    input pb_prefetch_id_t  line_id
);

  logic judged;

  assign judged = line_valid && match;

  // Reasons a log line ends its stream
  c_end_entry_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) judged && verdict == LINE_END_CHECK);
  c_end_log_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) judged && verdict == LINE_END_BAD);
  c_end_core_number :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      judged && verdict == LINE_END_ORDER && line_core != view.core);
  c_end_lap_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      judged && verdict == LINE_END_ORDER && line_core == view.core && line_lap != view.lap);

  // Log data of an old generation, and a log line error
  c_old_generation_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      line_valid && view.reading && view.gen != line_id.gen);
  c_log_line_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) line_valid && line_bad);

endmodule

bind pb_stream_check pb_stream_check_cover u_cover (.*);
