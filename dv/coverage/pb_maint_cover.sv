// Maintenance engine cover points

// Ports take the names of the engine's own signals, which the bind connects by name
module pb_maint_cover
  import pb_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic         [          2:0] state_r,
    input logic                         walk_grow_r,
    input logic                         all_idle,
    input logic         [NUM_BANKS-1:0] i_walk_wb_live,
    input logic         [NUM_BANKS-1:0] i_walk_rsp_valid,
    input pb_walk_rsp_t                 i_walk_rsp      [NUM_BANKS]
);

  logic walk_retry;

  // Find a bank that asks for a walker operation again
  always_comb begin
    walk_retry = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (i_walk_rsp_valid[bank] && i_walk_rsp[bank].status == WALK_RETRY) begin
        walk_retry = 1'b1;
      end
    end
  end

  // Engine states in their declared order
  localparam logic [2:0] STATE_INIT = 3'd0;
  localparam logic [2:0] STATE_WALK = 3'd3;
  localparam logic [2:0] STATE_DRAIN = 3'd4;

  c_grow_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == STATE_WALK && walk_grow_r);
  c_grow_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_WALK && walk_grow_r && walk_retry);
  c_walk_waits_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_DRAIN && all_idle && i_walk_wb_live != '0);
  c_reset_during_init :
  cover property (@(posedge i_clk) i_rst_n ##1 !i_rst_n && state_r == STATE_INIT);
  c_reset_during_walk :
  cover property (@(posedge i_clk) i_rst_n ##1 !i_rst_n && state_r == STATE_WALK);

endmodule

bind pb_maint pb_maint_cover u_cover (.*);
