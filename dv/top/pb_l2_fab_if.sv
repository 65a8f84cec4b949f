// Fabric port of the L2

interface pb_l2_fab_if (
    input logic i_clk,
    input logic i_rst_n
);
  import pb_pkg::*;

  logic o_fab_req_valid;
  logic i_fab_req_ready;
  pb_fab_req_t o_fab_req;
  logic o_fab_dout_valid;
  logic i_fab_dout_ready;
  pb_fab_data_out_t o_fab_dout;
  logic i_fab_snp_valid;
  logic o_fab_snp_ready;
  pb_fab_snoop_t i_fab_snp;
  logic o_fab_rsp_valid;
  logic i_fab_rsp_ready;
  pb_fab_rsp_out_t o_fab_rsp;
  logic i_fab_din_valid;
  logic o_fab_din_ready;
  pb_fab_data_in_t i_fab_din;
  logic i_fab_comp_valid;
  logic o_fab_comp_ready;
  pb_fab_comp_t i_fab_comp;
endinterface
