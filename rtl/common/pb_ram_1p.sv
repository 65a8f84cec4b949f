// One-port RAM

module pb_ram_1p
  import pb_ram_pkg::*;
#(
    parameter  int DEPTH      = 64,
    parameter  int WIDTH      = 32,
    parameter  int HELD_ADDRS = 0,
    localparam int ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int HOLDS      = (HELD_ADDRS > 0) ? HELD_ADDRS : 1,
    localparam int PICK_W     = (HOLDS > 1) ? $clog2(HOLDS) : 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_en,
    input  logic                          i_we,
    input  logic [ADDR_W-1:0]             i_addr,
    input  logic [ WIDTH-1:0]             i_wdata,
    output logic [ WIDTH-1:0]             o_rdata,
    input  logic [ HOLDS-1:0]             i_hold = '0,
    input  logic [ HOLDS-1:0][ADDR_W-1:0] i_hold_addr = '0,
    input  logic                          i_use_held = 1'b0,
    input  logic [PICK_W-1:0]             i_held_pick = '0
);

  localparam bit USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam int SHAPE = pb_ram_1p_shape(DEPTH, WIDTH);
  localparam int MACRO_DEPTH = pb_ram_1p_macro_depth(SHAPE);
  localparam int MACRO_WIDTH = pb_ram_1p_macro_width(SHAPE);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = USE_FLOPS ? 0 : ceil_div(DEPTH, MACRO_DEPTH);
  localparam int COLUMNS = USE_FLOPS ? 0 : ceil_div(WIDTH, MACRO_WIDTH);
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

  // Read data is valid the cycle after a read and undefined after a write.
  // With HELD_ADDRS above zero, i_hold[k] keeps i_hold_addr[k] for later
  // accesses, and an access with i_use_held set uses held address
  // i_held_pick in place of i_addr. The macro build keeps those addresses in
  // every macro row, so that no address net drives more than one row.
  logic [ADDR_W-1:0] addr;

  // Pick the address, and check the held ones in both builds
  pb_ram_held #(
      .DEPTH     (DEPTH),
      .ADDR_W    (ADDR_W),
      .HELD_ADDRS(HELD_ADDRS),
      .KEEP_ADDRS(USE_FLOPS)
  ) u_held (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_en),
      .i_addr     (i_addr),
      .i_hold     (i_hold),
      .i_hold_addr(i_hold_addr),
      .i_use_held (i_use_held),
      .i_held_pick(i_held_pick),
      .o_addr     (addr)
  );

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[addr] <= i_wdata;
      end
    end

    // Read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[addr];
      end
    end

    assign o_rdata = rdata_r;

    // The reset only matters to the macro build
    logic unused_reset;
    assign unused_reset = i_rst_n;

  end else begin : g_macro
    logic [MACRO_ADDR_W-1:0] macro_addr          [ROWS];
    logic [MACRO_ADDR_W-1:0] unused_wr_macro_addr[ROWS];
    logic [        ROWS-1:0] rd_row_en;
    logic [        ROWS-1:0] wr_row_en;
    logic [      WIDE_W-1:0] wdata_wide;
    logic [      WIDE_W-1:0] rdata_wide          [ROWS];
    logic [        ROWS-1:0] row_en;
    logic                    unused_addr;

    // The rows take the port's address and keep their own held copies
    assign unused_addr = ^addr;

    // Split the address, keep the held addresses, and select the row read last
    pb_ram_rows #(
        .ADDR_W       (ADDR_W),
        .WIDTH        (WIDTH),
        .MACRO_ADDR_W (MACRO_ADDR_W),
        .ROWS         (ROWS),
        .WIDE_W       (WIDE_W),
        .ONE_PORT     (1'b1),
        .RD_HELD_ADDRS(HELD_ADDRS),
        .WR_HELD_ADDRS(0)
    ) u_rows (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_rd_en        (i_en && !i_we),
        .i_rd_addr      (i_addr),
        .i_rd_hold      (i_hold),
        .i_rd_hold_addr (i_hold_addr),
        .i_rd_use_held  (i_use_held),
        .i_rd_held_pick (i_held_pick),
        .i_wr_en        (i_en && i_we),
        .i_wr_addr      (i_addr),
        .i_wr_hold      (1'b0),
        .i_wr_hold_addr ('0),
        .i_wr_use_held  (1'b0),
        .i_wr_held_pick (1'b0),
        .i_wr_data      (i_wdata),
        .o_rd_row_en    (rd_row_en),
        .o_rd_macro_addr(macro_addr),
        .o_wr_row_en    (wr_row_en),
        .o_wr_macro_addr(unused_wr_macro_addr),
        .o_wr_data_wide (wdata_wide),
        .i_row_rd_data  (rdata_wide),
        .o_rd_data      (o_rdata)
    );

    assign row_en = rd_row_en | wr_row_en;

    // Tile the macros. The macro in row R and column C is the instance
    // g_macro.g_row[R].g_column[C].g_shape.u_macro. It holds words from
    // R*MACRO_DEPTH and bits from C*MACRO_WIDTH.
    for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (SHAPE)
          0: begin : g_shape
            fakeram7_64x21 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_shape
            fakeram7_64x25 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_shape
            fakeram7_64x28 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_shape
            fakeram7_64x256 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          4: begin : g_shape
            fakeram7_128x64 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          5: begin : g_shape
            fakeram7_256x32 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          6: begin : g_shape
            fakeram7_256x34 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          7: begin : g_shape
            fakeram7_256x256 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          8: begin : g_shape
            fakeram7_2048x39 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(wr_row_en[row_idx]),
                .addr_in(macro_addr[row_idx]),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end
  end

  // Parameter checks
  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("pb_ram_1p: DEPTH %0d must be at least 2 and WIDTH %0d at least 1", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_en && !i_use_held |-> int'(i_addr) < DEPTH)
  else $error("pb_ram_1p: address %0d past DEPTH %0d", i_addr, DEPTH);

  a_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !$isunknown(i_en))
  else $error("pb_ram_1p: unknown enable");

  a_access_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_en |-> !$isunknown(
      {i_we, i_use_held}
  ) && (i_use_held || !$isunknown(
      i_addr
  )))
  else $error("pb_ram_1p: unknown write enable or address");
`endif

endmodule
