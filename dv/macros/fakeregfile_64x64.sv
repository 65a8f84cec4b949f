// Model of fakeregfile_64x64

module fakeregfile_64x64 (
    input logic rclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  // Keep one copy of the model code for all instances
  /* verilator no_inline_module */

  pb_macro_model #(
      .DEPTH(64),
      .WIDTH(64),
      .KIND ("fakeregfile_64x64")
  ) u_array (
      .i_rd_clk (rclk),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .o_rd_data(rdata_out),
      .i_wr_clk (wclk),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_data(wdata_in),
      .i_wr_mask(wmask_in)
  );

  function automatic void inject(int addr, logic [63:0] bit_mask);
    u_array.inject(addr, bit_mask);
  endfunction

  function automatic void stick(int addr, int bit_index, bit value);
    u_array.stick(addr, bit_index, value);
  endfunction

  function automatic void unstick(int addr);
    u_array.unstick(addr);
  endfunction

  function automatic logic [63:0] peek(int addr);
    return u_array.peek(addr);
  endfunction

  function automatic void fill_random(longint unsigned seed);
    u_array.fill_random(seed);
  endfunction

endmodule
