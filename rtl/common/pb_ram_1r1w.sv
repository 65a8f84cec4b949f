// One-read-one-write RAM

module pb_ram_1r1w
  import pb_ram_pkg::*;
#(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  localparam bit USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam int SHAPE = pb_ram_1r1w_shape(DEPTH, WIDTH);
  localparam int MACRO_DEPTH = pb_ram_1r1w_macro_depth(SHAPE);
  localparam int MACRO_WIDTH = pb_ram_1r1w_macro_width(SHAPE);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = USE_FLOPS ? 0 : ceil_div(DEPTH, MACRO_DEPTH);
  localparam int COLUMNS = USE_FLOPS ? 0 : ceil_div(WIDTH, MACRO_WIDTH);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = (ROWS > 1) ? 1 << ROW_W : 1;
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

  // A read and a write of the same word in one cycle return the old word, in
  // both the flop and the macro build
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // Read
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

    // The reset only matters to the macro build
    logic unused_reset;
    assign unused_reset = i_rst_n;

  end else begin : g_macro
    logic [MACRO_ADDR_W+ROW_W-1:0] rd_addr_wide;
    logic [MACRO_ADDR_W+ROW_W-1:0] wr_addr_wide;
    logic [             ROW_W-1:0] rd_row;
    logic [             ROW_W-1:0] wr_row;
    logic [      MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [      MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [            WIDE_W-1:0] wr_data_wide;
    logic [            WIDE_W-1:0] rd_data_wide  [ROW_SLOTS];
    logic [              ROWS-1:0] rd_row_en;
    logic [              ROWS-1:0] wr_row_en;
    logic [            WIDE_W-1:0] rd_data_row;

    // Split the addresses into macro row and word
    always_comb begin
      rd_addr_wide = '0;
      wr_addr_wide = '0;
      rd_addr_wide[ADDR_W-1:0] = i_rd_addr;
      wr_addr_wide[ADDR_W-1:0] = i_wr_addr;
    end

    assign rd_row        = rd_addr_wide[MACRO_ADDR_W+:ROW_W];
    assign wr_row        = wr_addr_wide[MACRO_ADDR_W+:ROW_W];
    assign rd_macro_addr = rd_addr_wide[MACRO_ADDR_W-1:0];
    assign wr_macro_addr = wr_addr_wide[MACRO_ADDR_W-1:0];
    assign wr_data_wide  = WIDE_W'(i_wr_data);

    always_comb begin
      for (int unsigned row_idx = 0; row_idx < ROWS; row_idx++) begin
        rd_row_en[row_idx] = i_rd_en && (rd_row == ROW_W'(row_idx));
        wr_row_en[row_idx] = i_wr_en && (wr_row == ROW_W'(row_idx));
      end
    end

    // Remember the row being read. The reset clears only this select. The
    // array keeps its contents through reset, and a read issued during reset
    // returns undefined data.
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] rd_row_r;
      logic [ROW_W-1:0] rd_row_nxt;

      assign rd_row_nxt = i_rd_en ? rd_row : rd_row_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rd_row_r <= '0;
        end else begin
          rd_row_r <= rd_row_nxt;
        end
      end

      assign rd_data_row = rd_data_wide[rd_row_r];
    end else begin : g_one_row
      assign rd_data_row = rd_data_wide[0];
    end

    assign o_rd_data = rd_data_row[WIDTH-1:0];

    if (WIDE_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rd_data_row[WIDE_W-1:WIDTH];
    end

    // Tie off the row slots past the last macro row
    for (genvar row_idx = ROWS; row_idx < ROW_SLOTS; row_idx++) begin : g_unused_row
      assign rd_data_wide[row_idx] = '0;
    end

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
                .raddr_in(rd_macro_addr),
                .rdata_out(rd_data_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(wr_row_en[row_idx]),
                .waddr_in(wr_macro_addr),
                .wdata_in(wr_data_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in('1)
            );
          end
          1: begin : g_shape
            fakeregfile_64x64 u_macro (
                .rclk(i_clk),
                .ren_in(rd_row_en[row_idx]),
                .raddr_in(rd_macro_addr),
                .rdata_out(rd_data_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(wr_row_en[row_idx]),
                .waddr_in(wr_macro_addr),
                .wdata_in(wr_data_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in('1)
            );
          end
          2: begin : g_shape
            fakeregfile_128x64 u_macro (
                .rclk(i_clk),
                .ren_in(rd_row_en[row_idx]),
                .raddr_in(rd_macro_addr),
                .rdata_out(rd_data_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(wr_row_en[row_idx]),
                .waddr_in(wr_macro_addr),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_rd_en |-> int'(i_rd_addr) < DEPTH)
  else $error("pb_ram_1r1w: read address %0d past DEPTH %0d", i_rd_addr, DEPTH);

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_wr_en |-> int'(i_wr_addr) < DEPTH)
  else $error("pb_ram_1r1w: write address %0d past DEPTH %0d", i_wr_addr, DEPTH);

  a_read_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !$isunknown(i_rd_en))
  else $error("pb_ram_1r1w: unknown read enable");

  a_read_address_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_rd_en |-> !$isunknown(
      i_rd_addr
  ))
  else $error("pb_ram_1r1w: unknown read address");

  a_write_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !$isunknown(i_wr_en))
  else $error("pb_ram_1r1w: unknown write enable");

  a_write_address_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_wr_en |-> !$isunknown(
      i_wr_addr
  ))
  else $error("pb_ram_1r1w: unknown write address");
`endif

endmodule
