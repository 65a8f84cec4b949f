// Bank arbiter cover points

// Ports take the names of the arbiter's own signals, which the bind connects by name
module pb_bank_arb_cover
  import pb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic head_aged    [3*NUM_CORES],
    input logic head_promoted[3*NUM_CORES],
    input logic index_drop,
    input logic walk_aged,
    input logic pick,
    input logic urgent_any,
    input logic demand_any
);

  logic low_aged;
  logic low_promoted;

  // Look at the low queues, which follow the fetch and data queues
  always_comb begin
    low_aged = 1'b0;
    low_promoted = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      low_aged = low_aged || head_aged[2*NUM_CORES+core];
      low_promoted = low_promoted || head_promoted[2*NUM_CORES+core];
    end
  end

  // Low heads joining the demand round robin
  c_aged_low_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) low_aged);
  c_promote_in_low_queue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) low_promoted);
  c_walk_aged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_aged);

  // A demand head waiting on class 1
  c_demand_waits_urgent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pick && urgent_any && demand_any);

  // An index update dropped at a full queue
  c_index_drop_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) index_drop);

endmodule

bind pb_bank_arb pb_bank_arb_cover u_cover (.*);
