// One-read-one-write RAM

module pb_ram_1r1w
  import pb_ram_pkg::*;
#(
    parameter  int DEPTH         = 32,
    parameter  int WIDTH         = 32,
    parameter  int RD_HELD_ADDRS = 0,
    parameter  int WR_HELD_ADDRS = 0,
    localparam int ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int RD_HOLDS      = (RD_HELD_ADDRS > 0) ? RD_HELD_ADDRS : 1,
    localparam int WR_HOLDS      = (WR_HELD_ADDRS > 0) ? WR_HELD_ADDRS : 1,
    localparam int RD_PICK_W     = (RD_HOLDS > 1) ? $clog2(RD_HOLDS) : 1,
    localparam int WR_PICK_W     = (WR_HOLDS > 1) ? $clog2(WR_HOLDS) : 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_rd_en,
    input  logic [   ADDR_W-1:0]             i_rd_addr,
    output logic [    WIDTH-1:0]             o_rd_data,
    input  logic                             i_wr_en,
    input  logic [   ADDR_W-1:0]             i_wr_addr,
    input  logic [    WIDTH-1:0]             i_wr_data,
    input  logic [ RD_HOLDS-1:0]             i_rd_hold = '0,
    input  logic [ RD_HOLDS-1:0][ADDR_W-1:0] i_rd_hold_addr = '0,
    input  logic                             i_rd_use_held = 1'b0,
    input  logic [RD_PICK_W-1:0]             i_rd_held_pick = '0,
    input  logic [ WR_HOLDS-1:0]             i_wr_hold = '0,
    input  logic [ WR_HOLDS-1:0][ADDR_W-1:0] i_wr_hold_addr = '0,
    input  logic                             i_wr_use_held = 1'b0,
    input  logic [WR_PICK_W-1:0]             i_wr_held_pick = '0
);

  localparam bit USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam int SHAPE = pb_ram_1r1w_shape(DEPTH, WIDTH);
  localparam int MACRO_DEPTH = pb_ram_1r1w_macro_depth(SHAPE);
  localparam int MACRO_WIDTH = pb_ram_1r1w_macro_width(SHAPE);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = USE_FLOPS ? 0 : ceil_div(DEPTH, MACRO_DEPTH);
  localparam int COLUMNS = USE_FLOPS ? 0 : ceil_div(WIDTH, MACRO_WIDTH);
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

  // A read and a write of the same word in one cycle return the old word, in
  // both the flop and the macro build. With RD_HELD_ADDRS above zero,
  // i_rd_hold[k] keeps i_rd_hold_addr[k] for later reads, and a read with
  // i_rd_use_held set uses held address i_rd_held_pick in place of
  // i_rd_addr. The write port does the same with WR_HELD_ADDRS. The macro
  // build keeps those addresses in every macro row, so that no address net
  // drives more than one row.
  logic [ADDR_W-1:0] rd_addr;
  logic [ADDR_W-1:0] wr_addr;

  // Pick the read and write addresses, and check the held ones in both builds
  pb_ram_held #(
      .DEPTH     (DEPTH),
      .ADDR_W    (ADDR_W),
      .HELD_ADDRS(RD_HELD_ADDRS),
      .KEEP_ADDRS(USE_FLOPS)
  ) u_rd_held (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_rd_en),
      .i_addr     (i_rd_addr),
      .i_hold     (i_rd_hold),
      .i_hold_addr(i_rd_hold_addr),
      .i_use_held (i_rd_use_held),
      .i_held_pick(i_rd_held_pick),
      .o_addr     (rd_addr)
  );

  pb_ram_held #(
      .DEPTH     (DEPTH),
      .ADDR_W    (ADDR_W),
      .HELD_ADDRS(WR_HELD_ADDRS),
      .KEEP_ADDRS(USE_FLOPS)
  ) u_wr_held (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_wr_en),
      .i_addr     (i_wr_addr),
      .i_hold     (i_wr_hold),
      .i_hold_addr(i_wr_hold_addr),
      .i_use_held (i_wr_use_held),
      .i_held_pick(i_wr_held_pick),
      .o_addr     (wr_addr)
  );

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[wr_addr] <= i_wr_data;
      end
    end

    // Read
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

    // The reset only matters to the macro build
    logic unused_reset;
    assign unused_reset = i_rst_n;

  end else begin : g_macro
    logic [MACRO_ADDR_W-1:0] rd_macro_addr[ROWS];
    logic [MACRO_ADDR_W-1:0] wr_macro_addr[ROWS];
    logic [        ROWS-1:0] rd_row_en;
    logic [        ROWS-1:0] wr_row_en;
    logic [      WIDE_W-1:0] wr_data_wide;
    logic [      WIDE_W-1:0] rd_data_wide [ROWS];
    logic                    unused_addr;

    // The rows take the port's addresses and keep their own held copies
    assign unused_addr = ^{rd_addr, wr_addr};

    // Split the addresses, keep the held addresses, and select the row read last
    pb_ram_rows #(
        .ADDR_W       (ADDR_W),
        .WIDTH        (WIDTH),
        .MACRO_ADDR_W (MACRO_ADDR_W),
        .ROWS         (ROWS),
        .WIDE_W       (WIDE_W),
        .ONE_PORT     (1'b0),
        .RD_HELD_ADDRS(RD_HELD_ADDRS),
        .WR_HELD_ADDRS(WR_HELD_ADDRS)
    ) u_rows (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_rd_en        (i_rd_en),
        .i_rd_addr      (i_rd_addr),
        .i_rd_hold      (i_rd_hold),
        .i_rd_hold_addr (i_rd_hold_addr),
        .i_rd_use_held  (i_rd_use_held),
        .i_rd_held_pick (i_rd_held_pick),
        .i_wr_en        (i_wr_en),
        .i_wr_addr      (i_wr_addr),
        .i_wr_hold      (i_wr_hold),
        .i_wr_hold_addr (i_wr_hold_addr),
        .i_wr_use_held  (i_wr_use_held),
        .i_wr_held_pick (i_wr_held_pick),
        .i_wr_data      (i_wr_data),
        .o_rd_row_en    (rd_row_en),
        .o_rd_macro_addr(rd_macro_addr),
        .o_wr_row_en    (wr_row_en),
        .o_wr_macro_addr(wr_macro_addr),
        .o_wr_data_wide (wr_data_wide),
        .i_row_rd_data  (rd_data_wide),
        .o_rd_data      (o_rd_data)
    );

    // Tile the macros. The macro in row R and column C is the instance
    // g_macro.g_row[R].g_column[C].g_shape.u_macro. It holds words from
    // R*MACRO_DEPTH and bits from C*MACRO_WIDTH. Both macro clocks come from
    // i_clk, and the write mask is tied to all ones.
    for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (SHAPE)
          0: begin : g_shape
            fakeregfile_32x46 u_macro (
                .rclk(i_clk),
                .ren_in(rd_row_en[row_idx]),
                .raddr_in(rd_macro_addr[row_idx]),
                .rdata_out(rd_data_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(wr_row_en[row_idx]),
                .waddr_in(wr_macro_addr[row_idx]),
                .wdata_in(wr_data_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in('1)
            );
          end
          1: begin : g_shape
            fakeregfile_64x64 u_macro (
                .rclk(i_clk),
                .ren_in(rd_row_en[row_idx]),
                .raddr_in(rd_macro_addr[row_idx]),
                .rdata_out(rd_data_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(wr_row_en[row_idx]),
                .waddr_in(wr_macro_addr[row_idx]),
                .wdata_in(wr_data_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in('1)
            );
          end
          2: begin : g_shape
            fakeregfile_128x64 u_macro (
                .rclk(i_clk),
                .ren_in(rd_row_en[row_idx]),
                .raddr_in(rd_macro_addr[row_idx]),
                .rdata_out(rd_data_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(wr_row_en[row_idx]),
                .waddr_in(wr_macro_addr[row_idx]),
                .wdata_in(wr_data_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in('1)
            );
          end
        endcase
      end
    end
  end

  // Parameter checks
  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("pb_ram_1r1w: DEPTH %0d must be at least 2 and WIDTH %0d at least 1", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_rd_en && !i_rd_use_held |-> int'(i_rd_addr) < DEPTH)
  else $error("pb_ram_1r1w: read address %0d past DEPTH %0d", i_rd_addr, DEPTH);

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_wr_en && !i_wr_use_held |-> int'(i_wr_addr) < DEPTH)
  else $error("pb_ram_1r1w: write address %0d past DEPTH %0d", i_wr_addr, DEPTH);

  a_read_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !$isunknown(i_rd_en))
  else $error("pb_ram_1r1w: unknown read enable");

  a_read_address_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_rd_en |-> !$isunknown(
      i_rd_use_held
  ) && (i_rd_use_held || !$isunknown(
      i_rd_addr
  )))
  else $error("pb_ram_1r1w: unknown read address");

  a_write_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !$isunknown(i_wr_en))
  else $error("pb_ram_1r1w: unknown write enable");

  a_write_address_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_wr_en |-> !$isunknown(
      i_wr_use_held
  ) && (i_wr_use_held || !$isunknown(
      i_wr_addr
  )))
  else $error("pb_ram_1r1w: unknown write address");
`endif

endmodule
