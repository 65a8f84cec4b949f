// Macro rows of a tiled RAM

module pb_ram_rows #(
    parameter  int ADDR_W       = 8,
    parameter  int WIDTH        = 32,
    parameter  int MACRO_ADDR_W = 6,
    parameter  int ROWS         = 4,
    parameter  int WIDE_W       = 32,
    localparam int ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_rd_en,
    input  logic [      ADDR_W-1:0] i_rd_addr,
    input  logic                    i_wr_en,
    input  logic [      ADDR_W-1:0] i_wr_addr,
    input  logic [       WIDTH-1:0] i_wr_data,
    output logic [        ROWS-1:0] o_rd_row_en,
    output logic [MACRO_ADDR_W-1:0] o_rd_macro_addr,
    output logic [        ROWS-1:0] o_wr_row_en,
    output logic [MACRO_ADDR_W-1:0] o_wr_macro_addr,
    output logic [      WIDE_W-1:0] o_wr_data_wide,
    input  logic [      WIDE_W-1:0] i_row_rd_data  [ROWS],
    output logic [       WIDTH-1:0] o_rd_data
);

  localparam int ROW_SLOTS = (ROWS > 1) ? 1 << ROW_W : 1;

  logic [MACRO_ADDR_W+ROW_W-1:0] rd_addr_wide;
  logic [MACRO_ADDR_W+ROW_W-1:0] wr_addr_wide;
  logic [             ROW_W-1:0] rd_row;
  logic [             ROW_W-1:0] wr_row;
  logic [            WIDE_W-1:0] rd_data_slot [ROW_SLOTS];
  logic [            WIDE_W-1:0] rd_data_row;

  // Split the addresses into macro row and word, and pad the write data to
  // whole macros
  always_comb begin
    rd_addr_wide = '0;
    wr_addr_wide = '0;
    o_wr_data_wide = '0;
    rd_addr_wide[ADDR_W-1:0] = i_rd_addr;
    wr_addr_wide[ADDR_W-1:0] = i_wr_addr;
    o_wr_data_wide[WIDTH-1:0] = i_wr_data;
  end

  assign rd_row          = rd_addr_wide[MACRO_ADDR_W+:ROW_W];
  assign wr_row          = wr_addr_wide[MACRO_ADDR_W+:ROW_W];
  assign o_rd_macro_addr = rd_addr_wide[MACRO_ADDR_W-1:0];
  assign o_wr_macro_addr = wr_addr_wide[MACRO_ADDR_W-1:0];

  always_comb begin
    for (int unsigned row_idx = 0; row_idx < ROWS; row_idx++) begin
      o_rd_row_en[row_idx] = i_rd_en && (rd_row == ROW_W'(row_idx));
      o_wr_row_en[row_idx] = i_wr_en && (wr_row == ROW_W'(row_idx));
    end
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

    assign rd_data_row = rd_data_slot[rd_row_r];
  end else begin : g_one_row
    // The clock and reset only serve the row select
    logic unused_clock;
    logic unused_reset;

    assign unused_clock = i_clk;
    assign unused_reset = i_rst_n;
    assign rd_data_row  = rd_data_slot[0];
  end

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
