// Protocol checks on the fabric port

module pb_l2_fab_checker
  import pb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_req_valid,
    input logic i_req_ready,
    input pb_fab_req_t i_req,
    input logic i_dout_valid,
    input logic i_dout_ready,
    input pb_fab_data_out_t i_dout,
    input logic i_snp_valid,
    input logic i_snp_ready,
    input pb_fab_snoop_t i_snp,
    input logic i_rsp_valid,
    input logic i_rsp_ready,
    input pb_fab_rsp_out_t i_rsp,
    input logic i_din_valid,
    input logic i_din_ready,
    input pb_fab_data_in_t i_din,
    input logic i_comp_valid,
    input logic i_comp_ready,
    input pb_fab_comp_t i_comp
);

  int edges = 0;
  always @(posedge i_clk) edges <= edges + 1;

  // Reset as sampled at the edge before, because a reset of one edge may cut a message in two
  logic rst_n_q;
  always_ff @(posedge i_clk) rst_n_q <= i_rst_n;

  // Valid held with a stable payload until the transfer, both directions
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_req_valid && !i_req_ready |=> i_req_valid && $stable(
      i_req
  ))
  else $error("fabric request dropped or changed before its transfer");

  a_dout_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_dout_valid && !i_dout_ready |=> i_dout_valid && $stable(
      i_dout
  ))
  else $error("fabric data out dropped or changed before its transfer");

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_rsp_valid && !i_rsp_ready |=> i_rsp_valid && $stable(
      i_rsp
  ))
  else $error("fabric response dropped or changed before its transfer");

  a_snp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_snp_valid && !i_snp_ready |=> i_snp_valid && $stable(
      i_snp
  ))
  else $error("fabric model changed a snoop before its transfer");

  a_din_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_din_valid && !i_din_ready |=> i_din_valid && $stable(
      i_din
  ))
  else $error("fabric model changed read data before its transfer");

  a_comp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_comp_valid && !i_comp_ready |=> i_comp_valid && $stable(
      i_comp
  ))
  else $error("fabric model changed a completion before its transfer");

  // Request encodings
  a_req_id_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_req_valid |-> (i_req.id >> TXN_ID_W) == '0)
  else $error("fabric request ID %0h has bits set above the transaction ID", i_req.id);

  a_req_prefetch_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_req_valid && i_req.prefetch |-> i_req.op == FREQ_READ_SHARED)
  else $error("prefetch flag on a fabric request that is not a ReadShared");

  a_dout_id_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_dout_valid && i_dout.kind == FDAT_WRITE |-> (i_dout.id >> TXN_ID_W) == '0)
  else $error("write data ID %0h has bits set above the transaction ID", i_dout.id);

  // Data out beats of one line are not interleaved with another line
  logic dout_open;
  pb_fab_data_kind_e dout_kind;
  pb_fab_id_t dout_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dout_open <= 1'b0;
      dout_kind <= FDAT_WRITE;
      dout_id   <= '0;
    end else if (i_dout_valid && i_dout_ready) begin
      dout_open <= !i_dout.beat;
      dout_kind <= i_dout.kind;
      dout_id   <= i_dout.id;
    end
  end

  a_dout_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_dout_valid && i_dout_ready |-> (dout_open ? (i_dout.beat
      && i_dout.kind == dout_kind && i_dout.id == dout_id) : !i_dout.beat))
  else $error("data out beat %0d of %0h out of order", i_dout.beat, i_dout.id);

  // No ready while the pin or the registered reset is low
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) edges > 0 && (!i_rst_n || !$past(
      i_rst_n
  )) |-> !i_snp_ready && !i_din_ready && !i_comp_ready)
  else $error("fabric ready while the pin or the registered reset is low");

  // Quiet outputs from the edge after the registered reset is sampled low
  a_quiet_in_reset :
  assert property (@(posedge i_clk) edges > 1 && !$past(
      i_rst_n, 2
  ) |-> !i_req_valid && !i_dout_valid && !i_rsp_valid)
  else $error("fabric output active while in reset");

endmodule
