// Macro rows of a tiled RAM

module pb_ram_rows #(
    parameter  int ADDR_W        = 8,
    parameter  int WIDTH         = 32,
    parameter  int MACRO_ADDR_W  = 6,
    parameter  int ROWS          = 4,
    parameter  int WIDE_W        = 32,
    parameter  bit ONE_PORT      = 1'b0,
    parameter  int RD_HELD_ADDRS = 0,
    parameter  int WR_HELD_ADDRS = 0,
    localparam int ROW_W         = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int RD_HOLDS      = (RD_HELD_ADDRS > 0) ? RD_HELD_ADDRS : 1,
    localparam int WR_HOLDS      = (WR_HELD_ADDRS > 0) ? WR_HELD_ADDRS : 1,
    localparam int RD_PICK_W     = (RD_HOLDS > 1) ? $clog2(RD_HOLDS) : 1,
    localparam int WR_PICK_W     = (WR_HOLDS > 1) ? $clog2(WR_HOLDS) : 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_rd_en,
    input  logic [      ADDR_W-1:0]             i_rd_addr,
    input  logic [    RD_HOLDS-1:0]             i_rd_hold,
    input  logic [    RD_HOLDS-1:0][ADDR_W-1:0] i_rd_hold_addr,
    input  logic                                i_rd_use_held,
    input  logic [   RD_PICK_W-1:0]             i_rd_held_pick,
    input  logic                                i_wr_en,
    input  logic [      ADDR_W-1:0]             i_wr_addr,
    input  logic [    WR_HOLDS-1:0]             i_wr_hold,
    input  logic [    WR_HOLDS-1:0][ADDR_W-1:0] i_wr_hold_addr,
    input  logic                                i_wr_use_held,
    input  logic [   WR_PICK_W-1:0]             i_wr_held_pick,
    input  logic [       WIDTH-1:0]             i_wr_data,
    output logic [        ROWS-1:0]             o_rd_row_en,
    output logic [MACRO_ADDR_W-1:0]             o_rd_macro_addr[ROWS],
    output logic [        ROWS-1:0]             o_wr_row_en,
    output logic [MACRO_ADDR_W-1:0]             o_wr_macro_addr[ROWS],
    output logic [      WIDE_W-1:0]             o_wr_data_wide,
    input  logic [      WIDE_W-1:0]             i_row_rd_data  [ROWS],
    output logic [       WIDTH-1:0]             o_rd_data
);

  localparam int ROW_SLOTS = (ROWS > 1) ? 1 << ROW_W : 1;
  localparam int SIDES = 2;
  localparam int WR_SIDE = ONE_PORT ? 0 : 1;
  localparam int HOLDS_MAX = (RD_HOLDS > WR_HOLDS) ? RD_HOLDS : WR_HOLDS;
  localparam int PICK_MAX_W = (RD_PICK_W > WR_PICK_W) ? RD_PICK_W : WR_PICK_W;
  localparam int WIDE_ADDR_W = MACRO_ADDR_W + ROW_W;

  typedef logic [MACRO_ADDR_W-1:0] macro_addr_t;
  typedef logic [ROW_W-1:0] macro_row_t;
  typedef logic [WIDE_ADDR_W-1:0] wide_addr_t;

  // Read side first, write side second
  wide_addr_t side_addr[SIDES];
  logic [HOLDS_MAX-1:0] side_hold[SIDES];
  logic [HOLDS_MAX-1:0][WIDE_ADDR_W-1:0] side_hold_addr[SIDES];
  logic side_use_held[SIDES];
  logic [PICK_MAX_W-1:0] side_pick[SIDES];
  logic [ROWS-1:0] side_row_sel[SIDES];
  macro_row_t side_row[SIDES];
  logic [ROWS-1:0][MACRO_ADDR_W-1:0] side_macro_addr[SIDES];

  logic [WIDE_W-1:0] rd_data_slot[ROW_SLOTS];
  logic [WIDE_W-1:0] rd_data_row;

  // Gather the two sides, with each address widened to macro row and word
  always_comb begin
    side_addr                  = '{default: '0};
    side_hold                  = '{default: '0};
    side_hold_addr             = '{default: '0};
    side_pick                  = '{default: '0};
    side_addr[0][ADDR_W-1:0]   = i_rd_addr;
    side_addr[1][ADDR_W-1:0]   = i_wr_addr;
    side_hold[0][RD_HOLDS-1:0] = i_rd_hold;
    side_hold[1][WR_HOLDS-1:0] = i_wr_hold;
    for (int held = 0; held < RD_HOLDS; held++) begin
      side_hold_addr[0][held][ADDR_W-1:0] = i_rd_hold_addr[held];
    end
    for (int held = 0; held < WR_HOLDS; held++) begin
      side_hold_addr[1][held][ADDR_W-1:0] = i_wr_hold_addr[held];
    end
    side_use_held = '{i_rd_use_held, i_wr_use_held};
    side_pick[0][RD_PICK_W-1:0] = i_rd_held_pick;
    side_pick[1][WR_PICK_W-1:0] = i_wr_held_pick;
  end

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    localparam int HELD_ADDRS = (side == 0) ? RD_HELD_ADDRS : WR_HELD_ADDRS;
    localparam int HELD_PICK_W = (HELD_ADDRS > 1) ? $clog2(HELD_ADDRS) : 1;

    if (side == 1 && ONE_PORT) begin : g_shared
      // A one-port RAM writes through the read side's address
      assign side_row_sel[side]    = '0;
      assign side_row[side]        = '0;
      assign side_macro_addr[side] = '0;

    end else if (HELD_ADDRS > 0) begin : g_held
      // Each macro row keeps its own copies of the held addresses, loaded
      // only for an access to that row, so that synthesis cannot join the
      // copies and no address net drives more than one row of macros.
      // Synthesis leaves nets into macro pins unbuffered.
      logic [ROWS-1:0] held_sel_r[HELD_ADDRS];
      macro_row_t held_row_r[HELD_ADDRS];
      logic [HELD_PICK_W-1:0] pick;

      assign pick = (HELD_ADDRS > 1) ? side_pick[side][HELD_PICK_W-1:0] : '0;

      // Note the macro row of each held address
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          held_sel_r <= '{default: '0};
          held_row_r <= '{default: '0};
        end else begin
          for (int held = 0; held < HELD_ADDRS; held++) begin
            if (side_hold[side][held]) begin
              held_row_r[held] <= side_hold_addr[side][held][MACRO_ADDR_W+:ROW_W];
              for (int row_idx = 0; row_idx < ROWS; row_idx++) begin
                held_sel_r[held][row_idx] <=
                    (side_hold_addr[side][held][MACRO_ADDR_W+:ROW_W] == macro_row_t'(row_idx));
              end
            end
          end
        end
      end

      for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_row
        macro_addr_t held_addr_r[HELD_ADDRS];

        // Copy the held addresses that fall in this row
        always_ff @(posedge i_clk) begin
          for (int held = 0; held < HELD_ADDRS; held++) begin
            if (side_hold[side][held] &&
                side_hold_addr[side][held][MACRO_ADDR_W+:ROW_W] == macro_row_t'(row_idx)) begin
              held_addr_r[held] <= side_hold_addr[side][held][MACRO_ADDR_W-1:0];
            end
          end
        end

        // Address the row from a held copy or straight from the port
        assign side_macro_addr[side][row_idx] = side_use_held[side] ?
            held_addr_r[pick] : side_addr[side][MACRO_ADDR_W-1:0];
        assign side_row_sel[side][row_idx] = side_use_held[side] ? held_sel_r[pick][row_idx] :
            (side_addr[side][MACRO_ADDR_W+:ROW_W] == macro_row_t'(row_idx));
      end

      assign side_row[side] = side_use_held[side] ? held_row_r[pick] :
          side_addr[side][MACRO_ADDR_W+:ROW_W];

    end else begin : g_direct
      // Address every row straight from the port
      for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_row
        assign side_macro_addr[side][row_idx] = side_addr[side][MACRO_ADDR_W-1:0];
        assign side_row_sel[side][row_idx] =
            (side_addr[side][MACRO_ADDR_W+:ROW_W] == macro_row_t'(row_idx));
      end
      assign side_row[side] = side_addr[side][MACRO_ADDR_W+:ROW_W];
    end
  end

  // Enable the addressed rows
  assign o_rd_row_en = {ROWS{i_rd_en}} & side_row_sel[0];
  assign o_wr_row_en = {ROWS{i_wr_en}} & side_row_sel[WR_SIDE];

  for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_macro_addr
    assign o_rd_macro_addr[row_idx] = side_macro_addr[0][row_idx];
    assign o_wr_macro_addr[row_idx] = side_macro_addr[WR_SIDE][row_idx];
  end

  // Pad the write data to whole macros
  always_comb begin
    o_wr_data_wide = '0;
    o_wr_data_wide[WIDTH-1:0] = i_wr_data;
  end

  // Tie off the row slots past the last macro row
  for (genvar row_idx = 0; row_idx < ROW_SLOTS; row_idx++) begin : g_slot
    if (row_idx < ROWS) begin : g_row
      assign rd_data_slot[row_idx] = i_row_rd_data[row_idx];
    end else begin : g_unused
      assign rd_data_slot[row_idx] = '0;
    end
  end

  // Remember the row being read. The reset clears only this select. The
  // array keeps its contents through reset, and a read issued during reset
  // returns undefined data.
  if (ROWS > 1) begin : g_row_select
    macro_row_t rd_row_r;
    macro_row_t rd_row_nxt;

    assign rd_row_nxt = i_rd_en ? side_row[0] : rd_row_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_row_r <= '0;
      end else begin
        rd_row_r <= rd_row_nxt;
      end
    end

    assign rd_data_row = rd_data_slot[rd_row_r];
  end else begin : g_one_row
    logic unused_row;

    assign unused_row  = ^side_row[0];
    assign rd_data_row = rd_data_slot[0];
  end

  // Sink what this build leaves unused: the held ports of a plain side, the
  // write side of a one-port RAM, and the row of the write side
  logic unused_sides;
  assign unused_sides = ^{
    i_clk,
    i_rst_n,
    side_addr[1],
    side_hold[0],
    side_hold[1],
    side_hold_addr[0],
    side_hold_addr[1],
    side_use_held[0],
    side_use_held[1],
    side_pick[0],
    side_pick[1],
    side_row_sel[1],
    side_row[1],
    side_macro_addr[1]
  };

  assign o_rd_data = rd_data_row[WIDTH-1:0];

  if (WIDE_W > WIDTH) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rd_data_row[WIDE_W-1:WIDTH];
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // One macro row at most per port
  a_read_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(o_rd_row_en))
  else $error("pb_ram_rows: more than one macro row read");

  a_write_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(o_wr_row_en))
  else $error("pb_ram_rows: more than one macro row written");
`endif

endmodule
