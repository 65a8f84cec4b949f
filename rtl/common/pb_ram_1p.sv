// One-port RAM

module pb_ram_1p
  import pb_ram_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam bit USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam int SHAPE = pb_ram_1p_shape(DEPTH, WIDTH);
  localparam int MACRO_DEPTH = pb_ram_1p_macro_depth(SHAPE);
  localparam int MACRO_WIDTH = pb_ram_1p_macro_width(SHAPE);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = USE_FLOPS ? 0 : ceil_div(DEPTH, MACRO_DEPTH);
  localparam int COLUMNS = USE_FLOPS ? 0 : ceil_div(WIDTH, MACRO_WIDTH);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = (ROWS > 1) ? 1 << ROW_W : 1;
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;

  // Read data is valid the cycle after a read and undefined after a write
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    // Read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

    // The reset only matters to the macro build
    logic unused_reset;
    assign unused_reset = i_rst_n;

  end else begin : g_macro
    logic [MACRO_ADDR_W+ROW_W-1:0] addr_wide;
    logic [             ROW_W-1:0] row;
    logic [      MACRO_ADDR_W-1:0] macro_addr;
    logic [            WIDE_W-1:0] wdata_wide;
    logic [            WIDE_W-1:0] rdata_wide [ROW_SLOTS];
    logic [              ROWS-1:0] row_en;
    logic [            WIDE_W-1:0] rdata_row;

    // Split the address into macro row and word
    always_comb begin
      addr_wide = '0;
      addr_wide[ADDR_W-1:0] = i_addr;
    end

    assign row        = addr_wide[MACRO_ADDR_W+:ROW_W];
    assign macro_addr = addr_wide[MACRO_ADDR_W-1:0];
    assign wdata_wide = WIDE_W'(i_wdata);

    always_comb begin
      for (int unsigned row_idx = 0; row_idx < ROWS; row_idx++) begin
        row_en[row_idx] = i_en && (row == ROW_W'(row_idx));
      end
    end

    // Remember the row being read. The reset clears only this select. The
    // array keeps its contents through reset, and a read issued during reset
    // returns undefined data.
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] rd_row_r;
      logic [ROW_W-1:0] rd_row_nxt;

      assign rd_row_nxt = (i_en && !i_we) ? row : rd_row_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rd_row_r <= '0;
        end else begin
          rd_row_r <= rd_row_nxt;
        end
      end

      assign rdata_row = rdata_wide[rd_row_r];
    end else begin : g_one_row
      assign rdata_row = rdata_wide[0];
    end

    assign o_rdata = rdata_row[WIDTH-1:0];

    if (WIDE_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_row[WIDE_W-1:WIDTH];
    end

    // Tie off the row slots past the last macro row
    for (genvar row_idx = ROWS; row_idx < ROW_SLOTS; row_idx++) begin : g_unused_row
      assign rdata_wide[row_idx] = '0;
    end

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
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_shape
            fakeram7_64x25 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_shape
            fakeram7_64x28 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_shape
            fakeram7_64x256 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          4: begin : g_shape
            fakeram7_128x64 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          5: begin : g_shape
            fakeram7_256x32 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          6: begin : g_shape
            fakeram7_256x34 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          7: begin : g_shape
            fakeram7_256x256 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          8: begin : g_shape
            fakeram7_2048x39 u_macro (
                .clk(i_clk),
                .ce_in(row_en[row_idx]),
                .we_in(i_we),
                .addr_in(macro_addr),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_en |-> int'(i_addr) < DEPTH)
  else $error("pb_ram_1p: address %0d past DEPTH %0d", i_addr, DEPTH);

  a_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !$isunknown(i_en))
  else $error("pb_ram_1p: unknown enable");

  a_access_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_en |-> !$isunknown(
      {i_we, i_addr}
  ))
  else $error("pb_ram_1p: unknown write enable or address");
`endif

endmodule
