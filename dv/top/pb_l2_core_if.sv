// Core ports of the L2

interface pb_l2_core_if (
    input logic i_clk
);
  import pb_pkg::*;

  logic i_rst_n;

  // Fetch channel
  logic i_fetch_valid[NUM_CORES];
  pb_fetch_req_t i_fetch_req[NUM_CORES];
  logic o_fetch_credit[NUM_CORES];
  logic o_fetch_rsp_valid[NUM_CORES];
  pb_fetch_rsp_t o_fetch_rsp[NUM_CORES];

  // Data channel
  logic i_data_valid[NUM_CORES];
  pb_data_req_t i_data_req[NUM_CORES];
  logic o_data_credit[NUM_CORES];
  logic o_data_rsp_valid[NUM_CORES];
  pb_data_rsp_t o_data_rsp[NUM_CORES];

  // Snoops and their answers
  logic o_snoop_valid[NUM_CORES];
  pb_snoop_t o_snoop[NUM_CORES];
  logic i_snoop_credit[NUM_CORES];
  logic i_snoop_rsp_valid[NUM_CORES];
  pb_snoop_rsp_t i_snoop_rsp[NUM_CORES];

  // Retire log
  logic i_retire_valid[NUM_CORES];
  pb_retire_t i_retire[NUM_CORES];

endinterface
