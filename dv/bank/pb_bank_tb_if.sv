// Bank testbench signals

interface pb_bank_tb_if;
  import pb_pkg::*;

  // Clock, reset and configuration
  logic i_clk;
  logic i_rst_n;
  pb_cfg_t i_cfg;

  // Core request queues
  logic i_fetch_valid[NUM_CORES];
  logic o_fetch_ready[NUM_CORES];
  pb_bank_req_t i_fetch_req[NUM_CORES];
  logic i_data_valid[NUM_CORES];
  logic o_data_ready[NUM_CORES];
  pb_bank_req_t i_data_req[NUM_CORES];
  pb_line_t i_data_line[NUM_CORES];
  logic i_low_valid[NUM_CORES];
  logic o_low_ready[NUM_CORES];
  pb_bank_req_t i_low_req[NUM_CORES];
  pb_line_t i_low_line[NUM_CORES];

  // Index updates and promotions
  logic i_index_valid;
  pb_bank_req_t i_index_req;
  logic i_promote_valid;
  pb_promote_t i_promote;

  // Response lanes
  logic o_lane_valid[NUM_CORES][NUM_LANES];
  pb_lane_beat_t o_lane_beat[NUM_CORES][NUM_LANES];
  logic i_lane_ready[NUM_CORES][NUM_LANES];

  // Snoop answers from the cores
  logic i_snoop_rsp_valid[NUM_CORES];
  pb_bank_snoop_rsp_t i_snoop_rsp[NUM_CORES];

  // Fabric side
  logic o_fab_req_valid;
  logic i_fab_req_ready;
  pb_fab_req_t o_fab_req;
  logic o_wb_valid;
  logic i_wb_ready;
  pb_wb_push_t o_wb;
  logic i_fab_data_valid;
  pb_fab_data_in_t i_fab_data;
  logic i_fab_comp_valid;
  pb_fab_comp_t i_fab_comp;
  logic i_ext_snoop_valid;
  logic o_ext_snoop_ready;
  pb_fab_snoop_t i_ext_snoop;
  logic o_ext_snoop_rsp_valid;
  logic i_ext_snoop_rsp_ready;
  pb_ext_snoop_rsp_t o_ext_snoop_rsp;
  logic o_comp_ack_valid;
  logic i_comp_ack_ready;
  pb_fab_id_t o_comp_ack;

  // Maintenance walker
  logic i_walk_valid;
  logic o_walk_ready;
  pb_walk_req_t i_walk;
  logic o_walk_rsp_valid;
  pb_walk_rsp_t o_walk_rsp;
  logic i_wb_collect;
  logic o_walk_wb_live;

  // Events and errors
  pb_bank_events_t o_events;
  logic o_err_valid;
  pb_err_rec_t o_err;

endinterface
