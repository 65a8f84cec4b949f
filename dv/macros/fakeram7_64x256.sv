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

  pb_macro_model_1p #(
      .DEPTH(64),
      .WIDTH(256),
      .KIND ("fakeram7_64x256")
  ) u_array (
      .i_clk(clk),
      .i_ce(ce_in),
      .i_we(we_in),
      .i_addr(addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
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
