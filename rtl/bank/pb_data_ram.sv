// Data RAM half with per-row addresses

module pb_data_ram
  import pb_pkg::*;
  import pb_ram_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter bit DIRECT_READ = 1'b1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_en,
    input  logic                           i_we,
    input  pb_data_row_t                   i_direct_row,
    input  logic                           i_held_load,
    input  pb_data_row_t                   i_held_row,
    input  logic                           i_held_use,
    input  logic         [DATA_HALF_W-1:0] i_wdata,
    output logic         [DATA_HALF_W-1:0] o_rdata
);

  // The half is tiled like a plain one-port wrapper, so the macros keep the
  // names g_macro.g_row[R].g_column[C].g_shape.u_macro
  localparam int MACRO_SHAPE = 8;
  localparam int SHAPE = pb_ram_1p_shape(BANK_LINES, DATA_HALF_W);
  localparam int MACRO_DEPTH = pb_ram_1p_macro_depth(SHAPE);
  localparam int MACRO_WIDTH = pb_ram_1p_macro_width(SHAPE);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = ceil_div(BANK_LINES, MACRO_DEPTH);
  localparam int COLUMNS = ceil_div(DATA_HALF_W, MACRO_WIDTH);
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  typedef logic [MACRO_ADDR_W-1:0] macro_addr_t;
  typedef logic [ROW_W-1:0] macro_row_t;

  // Held row and the macro row being read
  logic [ROWS-1:0] held_sel_r;
  macro_row_t held_row_r;
  logic held_use_r;
  macro_row_t rd_row_r;
  logic [WIDE_W-1:0] wdata_wide;
  logic [WIDE_W-1:0] rdata_wide[ROWS];

  // Pick the macro row of an array row
  function automatic macro_row_t row_of(pb_data_row_t array_row);
    if (ROWS > 1) begin
      return macro_row_t'(array_row >> MACRO_ADDR_W);
    end
    return '0;
  endfunction

  // Note the macro row of the held row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_sel_r <= '0;
      held_row_r <= '0;
      held_use_r <= 1'b0;
    end else begin
      held_use_r <= i_held_use;
      if (i_held_load) begin
        held_row_r <= row_of(i_held_row);
        for (int row_idx = 0; row_idx < ROWS; row_idx++) begin
          held_sel_r[row_idx] <= (row_of(i_held_row) == macro_row_t'(row_idx));
        end
      end
    end
  end

  always_comb begin
    wdata_wide = '0;
    wdata_wide[DATA_HALF_W-1:0] = i_wdata;
  end

  // Each macro row keeps its own copy of the held address, loaded only for an
  // access to that row, so that synthesis cannot join the copies and no
  // address net drives more than one row of macros. Synthesis leaves nets into
  // macro pins unbuffered, and one net into every macro of the half misses the
  // clock on its own.
  if (SHAPE == MACRO_SHAPE) begin : g_macro
    for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_row
      macro_addr_t held_addr_r;
      macro_addr_t addr;
      logic en;
      logic we;

      always_ff @(posedge i_clk) begin
        if (i_held_load && row_of(i_held_row) == macro_row_t'(row_idx)) begin
          held_addr_r <= macro_addr_t'(i_held_row);
        end
      end

      // Address the row
      if (DIRECT_READ) begin : g_direct
        assign addr = held_use_r ? held_addr_r : macro_addr_t'(i_direct_row);
        assign en = i_en && (held_use_r ? held_sel_r[row_idx] : (row_of(
            i_direct_row
        ) == macro_row_t'(row_idx)));
      end else begin : g_held
        assign addr = held_addr_r;
        assign en   = i_en && held_sel_r[row_idx];
      end

      assign we = i_we && en;

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (SHAPE)
          MACRO_SHAPE: begin : g_shape
            fakeram7_2048x39 u_macro (
                .clk(i_clk),
                .ce_in(en),
                .we_in(we),
                .addr_in(addr),
                .wd_in(wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(rdata_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end
    assign o_rdata = rdata_wide[rd_row_r][DATA_HALF_W-1:0];
  end else begin : g_plain
    // Other shapes use the plain wrapper, whose one address net reaches all macros
    pb_data_row_t plain_row_r;

    always_ff @(posedge i_clk) begin
      if (i_held_load) begin
        plain_row_r <= i_held_row;
      end
    end

    pb_ram_1p #(
        .DEPTH(BANK_LINES),
        .WIDTH(DATA_HALF_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr ((DIRECT_READ && !held_use_r) ? i_direct_row : plain_row_r),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end

  // Remember the macro row of the last read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_row_r <= '0;
    end else if (i_en && !i_we) begin
      rd_row_r <= (DIRECT_READ && !held_use_r) ? row_of(i_direct_row) : held_row_r;
    end
  end

  if (!DIRECT_READ) begin : g_no_direct
    logic unused_direct;
    assign unused_direct = ^i_direct_row;
  end

  if (WIDE_W > DATA_HALF_W) begin : g_pad
    logic unused_pad;
    always_comb begin
      unused_pad = 1'b0;
      for (int row_idx = 0; row_idx < ROWS; row_idx++) begin
        unused_pad = unused_pad ^ (^rdata_wide[row_idx][WIDE_W-1:DATA_HALF_W]);
      end
    end
  end

endmodule
