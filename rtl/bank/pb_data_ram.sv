// Data RAM half with a held row

module pb_data_ram
  import pb_pkg::*;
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

  logic held_use_r;
  logic use_held;

  // Use the held row in the cycle after a request for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_use_r <= 1'b0;
    end else begin
      held_use_r <= i_held_use;
    end
  end

  assign use_held = DIRECT_READ ? held_use_r : 1'b1;

  if (!DIRECT_READ) begin : g_no_direct
    logic unused_direct;
    assign unused_direct = ^{i_direct_row, held_use_r};
  end

  // The RAM keeps a copy of the held row in the macro row that it addresses,
  // because synthesis leaves the nets into macro pins unbuffered and one net
  // into every macro of the half misses the clock
  pb_ram_1p #(
      .DEPTH     (BANK_LINES),
      .WIDTH     (DATA_HALF_W),
      .HELD_ADDRS(1)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_en),
      .i_we       (i_we),
      .i_addr     (DIRECT_READ ? i_direct_row : '0),
      .i_wdata    (i_wdata),
      .o_rdata    (o_rdata),
      .i_hold     (i_held_load),
      .i_hold_addr(i_held_row),
      .i_use_held (use_held),
      .i_held_pick(1'b0)
  );

endmodule
