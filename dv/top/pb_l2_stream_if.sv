// Stream events inside the L2, watched by the testbench

interface pb_l2_stream_if (
    input logic i_clk
);
  import pb_pkg::*;

  // Pointer of a demand fetch, and streaming enabled
  logic ptr_valid[NUM_CORES];
  pb_line_addr_t ptr_addr[NUM_CORES];
  logic stream_en[NUM_CORES];

  // SVB allocations
  logic alloc_fire[NUM_CORES];
  pb_line_addr_t alloc_addr[NUM_CORES];
  logic [STREAM_W-1:0] alloc_stream[NUM_CORES];
  logic [STREAM_GEN_W-1:0] alloc_gen[NUM_CORES];
  logic [SVB_W-1:0] alloc_entry[NUM_CORES];

  // Prefetch lane and block endings
  logic pf_valid[NUM_CORES];
  pb_lane_beat_t pf_beat[NUM_CORES];
  pb_svb_end_t block_end[NUM_CORES][SVB_END_KINDS];

  // Entries skipped or withdrawn because the core looked their line up
  logic looked_up_skip[NUM_CORES];
  pb_line_addr_t looked_up_addr[NUM_CORES];

  // State and generation of each stream
  logic [2:0] stream_state[NUM_CORES][STREAMS];
  logic [STREAM_GEN_W-1:0] stream_gen[NUM_CORES][STREAMS];

  // A log writer sends a full log line to the bank
  logic log_offer[NUM_CORES];

endinterface
