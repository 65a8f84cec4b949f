// Model of fakeram7_64x256

module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  // Keep one copy of the model code for all instances
  /* verilator no_inline_module */

  pb_macro_model #(
      .DEPTH(64),
      .WIDTH(256),
      .KIND ("fakeram7_64x256")
  ) u_array (
      .i_rd_clk (clk),
      .i_rd_en  (ce_in && !we_in),
      .i_rd_addr(addr_in),
      .o_rd_data(rd_out),
      .i_wr_clk (clk),
      .i_wr_en  (ce_in && we_in),
      .i_wr_addr(addr_in),
      .i_wr_data(wd_in),
      .i_wr_mask('1)
  );

  function automatic void inject(int addr, logic [255:0] bit_mask);
    u_array.inject(addr, bit_mask);
  endfunction

  function automatic void stick(int addr, int bit_index, bit value);
    u_array.stick(addr, bit_index, value);
  endfunction

  function automatic void unstick(int addr);
    u_array.unstick(addr);
  endfunction

  function automatic logic [255:0] peek(int addr);
    return u_array.peek(addr);
  endfunction

  function automatic void fill_random(longint unsigned seed);
    u_array.fill_random(seed);
  endfunction

endmodule
