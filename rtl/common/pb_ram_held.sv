// Held addresses of a flop RAM port

module pb_ram_held #(
    parameter  int ADDR_W     = 8,
    parameter  int HELD_ADDRS = 0,
    localparam int HOLDS      = (HELD_ADDRS > 0) ? HELD_ADDRS : 1,
    localparam int PICK_W     = (HOLDS > 1) ? $clog2(HOLDS) : 1
) (
    input  logic                          i_clk,
    input  logic [ADDR_W-1:0]             i_addr,
    input  logic [ HOLDS-1:0]             i_hold,
    input  logic [ HOLDS-1:0][ADDR_W-1:0] i_hold_addr,
    input  logic                          i_use_held,
    input  logic [PICK_W-1:0]             i_held_pick,
    output logic [ADDR_W-1:0]             o_addr
);

  if (HELD_ADDRS > 0) begin : g_held
    logic [ADDR_W-1:0] held_addr_r[HELD_ADDRS];
    logic [PICK_W-1:0] pick;

    // Keep the addresses
    always_ff @(posedge i_clk) begin
      for (int held = 0; held < HELD_ADDRS; held++) begin
        if (i_hold[held]) begin
          held_addr_r[held] <= i_hold_addr[held];
        end
      end
    end

    // Pick the address
    assign pick   = (HELD_ADDRS > 1) ? i_held_pick : '0;
    assign o_addr = i_use_held ? held_addr_r[pick] : i_addr;
  end else begin : g_direct
    logic unused_held;
    assign unused_held = ^{i_clk, i_hold, i_hold_addr, i_use_held, i_held_pick};
    assign o_addr = i_addr;
  end

endmodule
