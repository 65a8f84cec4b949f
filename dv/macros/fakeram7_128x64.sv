// Model of fakeram7_128x64

module fakeram7_128x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [6:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  // Keep one copy of the model code for all instances
  /* verilator no_inline_module */

  pb_macro_model_1p #(
      .DEPTH(128),
      .WIDTH(64),
      .KIND ("fakeram7_128x64")
  ) u_array (
      .i_clk(clk),
      .i_ce(ce_in),
      .i_we(we_in),
      .i_addr(addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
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
