// Bank input queue cover points

// Ports take the names of the queue block's own signals, which the bind connects by name
module pb_bank_sources_cover
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   head_promoted[ARB_CORE_QUEUES],
    input logic                   head_valid   [ARB_CORE_QUEUES],
    input logic                   head_second  [ARB_CORE_QUEUES],
    input logic [ARB_SOURCES-1:0] i_pick,
    input logic [  NUM_CORES-1:0] fetch_blocked,
    input logic                   notice_valid,
    input logic                   notice_drop
);

  logic low_promoted;
  logic second_picked;
  logic blocked_fetch;

  // Look at the fetch queues and the low queues
  always_comb begin
    low_promoted  = 1'b0;
    second_picked = 1'b0;
    blocked_fetch = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      low_promoted  = low_promoted || head_promoted[2*NUM_CORES+core];
      second_picked = second_picked || (i_pick[core] && head_second[core]);
      blocked_fetch = blocked_fetch || (head_valid[core] && fetch_blocked[core]);
    end
  end

  // A low queue raised by a promotion
  c_promote_in_low_queue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) low_promoted);

  // Second fetch head, and a fetch held behind a data request of its line
  c_second_fetch_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) second_picked);
  c_fetch_held_by_data_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) blocked_fetch);

  // L1-I victim notices picked and dropped
  c_notice_picked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pick[ARB_SRC_NOTICE]);
  c_notice_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) notice_valid && !i_pick[ARB_SRC_NOTICE]);
  c_notice_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) notice_drop);

endmodule

bind pb_bank_sources pb_bank_sources_cover u_cover (.*);
