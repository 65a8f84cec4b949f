// Data pipeline cover points

// Ports take the names of the pipeline's own signals, which the bind connects by name
module pb_data_pipe_cover
  import pb_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            err_check_valid,
    input logic            beat0_checked,
    input pb_beat_poison_t err_single,
    input pb_beat_poison_t err_double
);

  if (GRANULES_PER_BEAT != 4) begin : g_granules
    $error(
        "pb_data_pipe_cover: written for 4 granules a beat, the build has %0d", GRANULES_PER_BEAT
    );
  end

  // Errors in each granule of a checked beat
  c_single_granule_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_check_valid && err_single[0]);
  c_double_granule_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_check_valid && err_double[0]);
  c_single_granule_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_check_valid && err_single[1]);
  c_double_granule_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_check_valid && err_double[1]);
  c_single_granule_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_check_valid && err_single[2]);
  c_double_granule_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_check_valid && err_double[2]);
  c_single_granule_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_check_valid && err_single[3]);
  c_double_granule_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_check_valid && err_double[3]);


  // Errors in each beat, the first checked in stage 1 and the second in stage 2
  c_single_beat_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      err_check_valid && beat0_checked && err_single != '0);
  c_double_beat_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      err_check_valid && beat0_checked && err_double != '0);
  c_single_beat_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      err_check_valid && !beat0_checked && err_single != '0);
  c_double_beat_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      err_check_valid && !beat0_checked && err_double != '0);

endmodule

// Take the beat from the stage 1 command, whose type is local to the pipeline
bind pb_data_pipe pb_data_pipe_cover u_cover (
    .*,
    .beat0_checked(stage1_valid_r && stage1_cmd_r.array_read)
);
