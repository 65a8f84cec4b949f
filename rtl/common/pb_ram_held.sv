// Held addresses of a RAM port

module pb_ram_held #(
    parameter  int DEPTH      = 256,
    parameter  int ADDR_W     = 8,
    parameter  int HELD_ADDRS = 0,
    parameter  bit KEEP_ADDRS = 1'b1,
    localparam int HOLDS      = (HELD_ADDRS > 0) ? HELD_ADDRS : 1,
    localparam int PICK_W     = (HOLDS > 1) ? $clog2(HOLDS) : 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_en,
    input  logic [ADDR_W-1:0]             i_addr,
    input  logic [ HOLDS-1:0]             i_hold,
    input  logic [ HOLDS-1:0][ADDR_W-1:0] i_hold_addr,
    input  logic                          i_use_held,
    input  logic [PICK_W-1:0]             i_held_pick,
    output logic [ADDR_W-1:0]             o_addr
);

  // The flop build keeps the addresses here. The macro build keeps its own
  // copies in every macro row, and uses this module for the checks alone.
  if (HELD_ADDRS > 0 && KEEP_ADDRS) begin : g_held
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
    assign unused_held = ^{i_clk, i_rst_n, i_en, i_hold, i_hold_addr, i_use_held, i_held_pick};
    assign o_addr = i_addr;
  end

`ifndef SYNTHESIS
  // Held addresses known and in range, and picks among them
  if (HELD_ADDRS > 0) begin : g_checks
    // Skip the first cycle after a reset, whose past values are those of the reset
    logic check_en_r;

    always_ff @(posedge i_clk) check_en_r <= i_rst_n;

    for (genvar held = 0; held < HELD_ADDRS; held++) begin : g_held_check
      a_held_in_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
          i_hold[held] |-> !$isunknown(
          i_hold_addr[held]
      ) && int'(i_hold_addr[held]) < DEPTH)
      else
        $error("pb_ram_held: held address %0d unknown or past DEPTH %0d", i_hold_addr[held], DEPTH);
    end

    a_hold_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !$isunknown(i_hold))
    else $error("pb_ram_held: unknown hold");

    a_pick_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        i_en && i_use_held |-> int'(i_held_pick) < HELD_ADDRS)
    else $error("pb_ram_held: access picks held address %0d of %0d", i_held_pick, HELD_ADDRS);
  end
`endif

endmodule
