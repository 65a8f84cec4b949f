// Tag RAM with free read data for the proofs

module pb_tag_ram
  import pb_pkg::*;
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
endmodule
