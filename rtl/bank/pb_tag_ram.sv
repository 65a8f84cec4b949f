// Tag RAM with per-row addresses

module pb_tag_ram
  import pb_pkg::*;
  import pb_ram_pkg::*;
  import pb_bank_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_issue_load,
    input  pb_set_t                 i_issue_set,
    input  logic                    i_held_load,
    input  pb_set_t                 i_held_set,
    input  logic                    i_rd_en,
    input  logic                    i_rd_held,
    output logic    [TAG_ROW_W-1:0] o_rd_data,
    input  logic                    i_wr_load,
    input  pb_set_t                 i_wr_set,
    input  logic                    i_wr_en,
    input  logic    [TAG_ROW_W-1:0] i_wr_data
);

  // The RAM is tiled like a plain one-read-one-write wrapper, so the macros
  // keep the names g_macro.g_row[R].g_column[C].g_shape.u_macro
  localparam int MACRO_SHAPE = 2;
  localparam int SHAPE = pb_ram_1r1w_shape(SETS_PER_BANK, TAG_ROW_W);
  localparam int MACRO_DEPTH = pb_ram_1r1w_macro_depth(SHAPE);
  localparam int MACRO_WIDTH = pb_ram_1r1w_macro_width(SHAPE);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = ceil_div(SETS_PER_BANK, MACRO_DEPTH);
  localparam int COLUMNS = ceil_div(TAG_ROW_W, MACRO_WIDTH);
  localparam int WIDE_W = COLUMNS * MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  typedef logic [MACRO_ADDR_W-1:0] macro_addr_t;
  typedef logic [ROW_W-1:0] macro_row_t;

  // Macro rows of the sets to read and write, and the row being read
  logic [ROWS-1:0] issue_sel_r;
  logic [ROWS-1:0] held_sel_r;
  logic [ROWS-1:0] wr_sel_r;
  macro_row_t issue_row_r;
  macro_row_t held_row_r;
  macro_row_t rd_row_r;
  logic [WIDE_W-1:0] wr_data_wide;
  logic [WIDE_W-1:0] rd_data_wide[ROWS];

  // Pick the macro row of a set
  function automatic macro_row_t row_of(pb_set_t set);
    if (ROWS > 1) begin
      return macro_row_t'(set >> MACRO_ADDR_W);
    end
    return '0;
  endfunction

  // Note the macro row of each set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_sel_r <= '0;
      held_sel_r  <= '0;
      wr_sel_r    <= '0;
      issue_row_r <= '0;
      held_row_r  <= '0;
    end else begin
      for (int row_idx = 0; row_idx < ROWS; row_idx++) begin
        if (i_issue_load) begin
          issue_sel_r[row_idx] <= (row_of(i_issue_set) == macro_row_t'(row_idx));
        end
        if (i_held_load) begin
          held_sel_r[row_idx] <= (row_of(i_held_set) == macro_row_t'(row_idx));
        end
        if (i_wr_load) begin
          wr_sel_r[row_idx] <= (row_of(i_wr_set) == macro_row_t'(row_idx));
        end
      end
      if (i_issue_load) begin
        issue_row_r <= row_of(i_issue_set);
      end
      if (i_held_load) begin
        held_row_r <= row_of(i_held_set);
      end
    end
  end

  always_comb begin
    wr_data_wide = '0;
    wr_data_wide[TAG_ROW_W-1:0] = i_wr_data;
  end

  // Each macro row keeps its own copies of the sets it can read or write
  // next, loaded only for an access to that row, so that synthesis cannot
  // join the copies and no address net drives more than one row of macros.
  // Synthesis leaves nets into macro pins unbuffered.
  if (SHAPE == MACRO_SHAPE) begin : g_macro
    for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_row
      macro_addr_t issue_addr_r;
      macro_addr_t held_addr_r;
      macro_addr_t wr_addr_r;
      macro_addr_t rd_addr;
      logic rd_en;
      logic wr_en;

      // Copy the sets
      always_ff @(posedge i_clk) begin
        if (i_issue_load && row_of(i_issue_set) == macro_row_t'(row_idx)) begin
          issue_addr_r <= macro_addr_t'(i_issue_set);
        end
        if (i_held_load && row_of(i_held_set) == macro_row_t'(row_idx)) begin
          held_addr_r <= macro_addr_t'(i_held_set);
        end
        if (i_wr_load && row_of(i_wr_set) == macro_row_t'(row_idx)) begin
          wr_addr_r <= macro_addr_t'(i_wr_set);
        end
      end

      // Address the row
      assign rd_addr = i_rd_held ? held_addr_r : issue_addr_r;
      assign rd_en   = i_rd_en && (i_rd_held ? held_sel_r[row_idx] : issue_sel_r[row_idx]);
      assign wr_en   = i_wr_en && wr_sel_r[row_idx];

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (SHAPE)
          MACRO_SHAPE: begin : g_shape
            fakeregfile_128x64 u_macro (
                .rclk(i_clk),
                .ren_in(rd_en),
                .raddr_in(rd_addr),
                .rdata_out(rd_data_wide[row_idx][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(wr_en),
                .waddr_in(wr_addr_r),
                .wdata_in(wr_data_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in('1)
            );
          end
        endcase
      end
    end
    assign o_rd_data = rd_data_wide[rd_row_r][TAG_ROW_W-1:0];
  end else begin : g_plain
    // Other shapes use the plain wrapper, whose address nets reach all macros
    pb_set_t issue_set_r;
    pb_set_t held_set_r;
    pb_set_t wr_set_r;

    always_ff @(posedge i_clk) begin
      if (i_issue_load) begin
        issue_set_r <= i_issue_set;
      end
      if (i_held_load) begin
        held_set_r <= i_held_set;
      end
      if (i_wr_load) begin
        wr_set_r <= i_wr_set;
      end
    end

    pb_ram_1r1w #(
        .DEPTH(SETS_PER_BANK),
        .WIDTH(TAG_ROW_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_held ? held_set_r : issue_set_r),
        .o_rd_data(o_rd_data),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(wr_set_r),
        .i_wr_data(i_wr_data)
    );
  end

  // Remember the macro row of the last read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_row_r <= '0;
    end else if (i_rd_en) begin
      rd_row_r <= i_rd_held ? held_row_r : issue_row_r;
    end
  end

  if (WIDE_W > TAG_ROW_W) begin : g_pad
    logic unused_pad;
    always_comb begin
      unused_pad = 1'b0;
      for (int row_idx = 0; row_idx < ROWS; row_idx++) begin
        unused_pad = unused_pad ^ (^rd_data_wide[row_idx][WIDE_W-1:TAG_ROW_W]);
      end
    end
  end

endmodule
