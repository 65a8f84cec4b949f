// Tag RAM with held sets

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

  // Every access uses a set loaded in an earlier cycle, the issued set as
  // held address 0 and the set of a held op in T1 as held address 1. The RAM
  // keeps a copy of each set in the macro row that it addresses, because
  // synthesis leaves the nets into macro pins unbuffered.
  pb_ram_1r1w #(
      .DEPTH        (SETS_PER_BANK),
      .WIDTH        (TAG_ROW_W),
      .RD_HELD_ADDRS(2),
      .WR_HELD_ADDRS(1)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_en       (i_rd_en),
      .i_rd_addr     ('0),
      .o_rd_data     (o_rd_data),
      .i_wr_en       (i_wr_en),
      .i_wr_addr     ('0),
      .i_wr_data     (i_wr_data),
      .i_rd_hold     ({i_held_load, i_issue_load}),
      .i_rd_hold_addr({i_held_set, i_issue_set}),
      .i_rd_use_held (1'b1),
      .i_rd_held_pick(i_rd_held),
      .i_wr_hold     (i_wr_load),
      .i_wr_hold_addr(i_wr_set),
      .i_wr_use_held (1'b1),
      .i_wr_held_pick(1'b0)
  );

endmodule
