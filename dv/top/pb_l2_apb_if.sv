// APB register port of the L2

interface pb_l2_apb_if (
    input logic i_clk,
    input logic i_rst_n
);
  import pb_pkg::*;

  logic i_psel;
  logic i_penable;
  logic i_pwrite;
  logic [APB_ADDR_W-1:0] i_paddr;
  logic [APB_DATA_W-1:0] i_pwdata;
  logic [APB_DATA_W-1:0] o_prdata;
  logic o_pready;
  logic o_pslverr;
  logic o_irq;
endinterface
