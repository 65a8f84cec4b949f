// SVB data store as a black box for the proofs

(* blackbox *)
module pb_svb_data
  import pb_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_fill_hold,
    input  logic                               i_fill_write,
    input  logic            [       SVB_W-1:0] i_fill_entry,
    input  pb_beat_data_t                      i_fill_data,
    input  pb_beat_poison_t                    i_fill_poison,
    input  logic                               i_reserve_valid,
    input  logic            [       SVB_W-1:0] i_reserve_entry,
    input  logic            [  FETCH_ID_W-1:0] i_reserve_id,
    output logic                               o_beat_valid,
    output pb_fetch_rsp_t                      o_beat
);
endmodule
