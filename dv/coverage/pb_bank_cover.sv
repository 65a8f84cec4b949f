// Bank cover points

// Ports take the names of the bank's own signals, which the bind connects by name
module pb_bank_cover
  import pb_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            o_err_valid,
    input pb_err_rec_t     o_err,
    input pb_bank_events_t o_events,
    input logic            o_ext_snoop_ready,
    input logic            i_ext_snoop_valid
);

  // Errors the bank reports
  c_err_tag_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kind == ERR_TAG_SINGLE);
  c_err_tag_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kind == ERR_TAG_DOUBLE);
  c_err_tag_hard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kind == ERR_TAG_HARD);
  c_err_data_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kind == ERR_DATA_SINGLE);
  c_err_data_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kind == ERR_DATA_DOUBLE);
  c_err_poison_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kind == ERR_POISON_FILL);
  c_err_log_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kind == ERR_LOG_DOUBLE);
  c_err_fabric_id :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kind == ERR_FABRIC_ID);

  // Events
  c_prefetch_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.prefetch_drop);
  c_prefetch_aged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.prefetch_aged);
  c_back_invalidate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.back_invalidate);

  // An external snoop held back by a full snoop queue
  c_ext_snoop_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ext_snoop_valid && !o_ext_snoop_ready);

endmodule

bind pb_bank pb_bank_cover u_cover (.*);
