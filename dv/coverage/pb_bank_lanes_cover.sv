// Bank response lane cover points

// Ports take the names of the lanes' own signals, which the bind connects by name
module pb_bank_lanes_cover
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input pb_lane_room_t o_room [NUM_CORES][NUM_LANES]
);

  if (NUM_LANES != 3) begin : g_lanes
    $error("pb_bank_lanes_cover: written for 3 lanes, the build has %0d", NUM_LANES);
  end

  logic [NUM_LANES-1:0] full;

  // Mark each lane kind that is full toward any core
  always_comb begin
    full = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (o_room[core][lane] == '0) begin
          full[lane] = 1'b1;
        end
      end
    end
  end

  // One lane kind full toward a core
  c_fetch_lane_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full[LANE_FETCH]);
  c_prefetch_lane_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full[LANE_PREFETCH]);
  c_data_lane_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full[LANE_DATA]);

endmodule

bind pb_bank_lanes pb_bank_lanes_cover u_cover (.*);
