// Bank arbiter cover points

// Ports take the names of the arbiter's own signals, which the bind connects by name
module pb_bank_arb_cover
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   head_aged       [3*NUM_CORES],
    input logic                   index_drop,
    input logic                   walk_aged,
    input logic                   pick,
    input logic                   urgent_any,
    input logic                   demand_any,
    input logic                   first_any,
    input logic                   data_any,
    input logic                   silent_any,
    input logic [ARB_SOURCES-1:0] pick_onehot,
    input logic                   fetch_held,
    input logic [    NUM_CORES:0] low_req,
    input logic [ARB_SOURCES-1:0] cand_ready,
    input logic                   low_hurry       [  NUM_CORES],
    input logic                   i_mshr_req_valid,
    input logic                   i_coh_req_valid,
    input logic                   mshr_silent,
    input logic                   coh_silent,
    input logic                   mshr_aged,
    input logic                   coh_aged,
    input logic                   slot_busy,
    input logic [  NUM_CORES-1:0] low_slot_wait
);

  logic low_aged;

  // Look at the low queues, which follow the fetch and data queues
  always_comb begin
    low_aged = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      low_aged = low_aged || head_aged[2*NUM_CORES+core];
    end
  end

  // Low heads joining the demand round robin
  c_aged_low_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) low_aged);
  c_walk_aged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_aged);

  // Choices of the demand tiers
  logic fetch_over_data;
  logic aged_data_picked;

  always_comb begin
    fetch_over_data  = 1'b0;
    aged_data_picked = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      fetch_over_data = fetch_over_data || (pick_onehot[core] && data_any);
      aged_data_picked = aged_data_picked || (pick_onehot[NUM_CORES+core] && first_any &&
                                              head_aged[NUM_CORES+core]);
    end
  end

  c_fetch_over_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fetch_over_data);
  c_aged_data_first_tier :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aged_data_picked);

  // Offers that answer no core, below demand and after aging
  c_no_answer_below_demand :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pick && demand_any && silent_any);
  c_no_answer_aged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mshr_req_valid && mshr_silent && mshr_aged) ||
      (i_coh_req_valid && coh_silent && coh_aged));

  // A low slot op held back for a fetch
  logic low_kept;

  always_comb begin
    low_kept = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      low_kept = low_kept || (cand_ready[2*NUM_CORES+core] && !low_hurry[core] && !low_req[core]);
    end
  end

  c_slot_kept_for_fetch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) low_kept && fetch_held);

  // An aged walker step held back for a low head that waits for the slot
  c_walk_held_for_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_aged && cand_ready[ARB_SRC_WALK] && slot_busy && |low_slot_wait);

  // A demand head waiting on class 1
  c_demand_waits_urgent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pick && urgent_any && demand_any);

  // An index update dropped at a full queue
  c_index_drop_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) index_drop);

endmodule

bind pb_bank_arb pb_bank_arb_cover u_cover (.*);
