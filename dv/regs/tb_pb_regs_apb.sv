// Testbench APB signals

interface tb_pb_regs_apb (
    input logic clk
);
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic   [11:0] paddr;
  logic   [31:0] pwdata;
  logic   [31:0] prdata;
  logic          pready;
  logic          pslverr;
  longint        cycle;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
