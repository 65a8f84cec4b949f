// Protocol checks on the port of one core

module pb_l2_core_checker
  import pb_pkg::*;
#(
    parameter int CORE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fetch_valid,
    input pb_fetch_req_t i_fetch_req,
    input logic i_fetch_credit,
    input logic i_fetch_rsp_valid,
    input pb_fetch_rsp_t i_fetch_rsp,
    input logic i_data_valid,
    input pb_data_req_t i_data_req,
    input logic i_data_credit,
    input logic i_data_rsp_valid,
    input pb_data_rsp_t i_data_rsp,
    input logic i_snoop_valid,
    input pb_snoop_t i_snoop,
    input logic i_snoop_credit,
    input logic i_snoop_rsp_valid,
    input pb_snoop_rsp_t i_snoop_rsp
);
  // Count edges, so that the reset checks start after the first one
  int edges = 0;
  always @(posedge i_clk) edges <= edges + 1;

  // Reset as sampled at the edge before, because a reset of one edge may cut a message in two
  logic rst_n_q;
  always_ff @(posedge i_clk) rst_n_q <= i_rst_n;

  int   fetch_held;
  int   data_held;
  int   snoops_held;
  logic data_second_beat;

  // Count the credits the core holds and the snoops it has not returned
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_held <= 0;
      data_held <= 0;
      snoops_held <= 0;
      data_second_beat <= 1'b0;
    end else begin
      fetch_held <= fetch_held + int'(i_fetch_credit) - int'(i_fetch_valid);
      data_held <= data_held + int'(i_data_credit) - int'(i_data_valid && !data_second_beat);
      snoops_held <= snoops_held + int'(i_snoop_valid) - int'(i_snoop_credit);
      data_second_beat <= i_data_valid && i_data_req.op == DOP_WRITEBACK && !i_data_req.beat;
    end
  end

  a_fetch_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q) fetch_held <= FETCH_CREDITS)
  else
    $error(
        "core %0d: %0d fetch credits handed out, more than %0d", CORE, fetch_held, FETCH_CREDITS
    );

  a_data_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q) data_held <= DATA_CREDITS)
  else
    $error("core %0d: %0d data credits handed out, more than %0d", CORE, data_held, DATA_CREDITS);

  a_fetch_sent_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q) fetch_held >= 0)
  else $error("core %0d: the core model sent a fetch without a credit", CORE);

  a_data_sent_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q) data_held >= 0)
  else $error("core %0d: the core model sent a data request without a credit", CORE);

  a_snoop_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q) snoops_held <= SNOOP_CREDITS)
  else
    $error(
        "core %0d: %0d snoops outstanding, more than %0d credits", CORE, snoops_held, SNOOP_CREDITS
    );

  // Fetch response beats in pairs, beat 0 first, streamed equal on both
  a_fetch_beat1_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_fetch_rsp_valid && !i_fetch_rsp.beat |=> i_fetch_rsp_valid && i_fetch_rsp.beat
      && i_fetch_rsp.id == $past(
      i_fetch_rsp.id
  ) && i_fetch_rsp.streamed == $past(
      i_fetch_rsp.streamed
  ))
  else $error("core %0d: fetch beat 1 does not follow beat 0 in the next cycle", CORE);

  a_fetch_beat0_precedes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_fetch_rsp_valid && i_fetch_rsp.beat |-> $past(
      i_fetch_rsp_valid && !i_fetch_rsp.beat
  ))
  else $error("core %0d: fetch beat 1 without beat 0 in the cycle before", CORE);

  // Data response, two beats of data or one Ack transfer
  a_data_beat1_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_data_rsp_valid && i_data_rsp.kind == DRSP_DATA && !i_data_rsp.beat
      |=> i_data_rsp_valid && i_data_rsp.beat && i_data_rsp.kind == DRSP_DATA
      && i_data_rsp.id == $past(
      i_data_rsp.id
  ) && i_data_rsp.grant == $past(
      i_data_rsp.grant
  ))
  else $error("core %0d: data beat 1 does not follow beat 0 in the next cycle", CORE);

  a_data_beat0_precedes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_data_rsp_valid && i_data_rsp.beat |-> i_data_rsp.kind == DRSP_DATA
      && $past(
      i_data_rsp_valid && !i_data_rsp.beat && i_data_rsp.kind == DRSP_DATA
  ))
  else
    $error("core %0d: data beat 1 without beat 0 in the cycle before, or an Ack on beat 1", CORE);

  a_grant_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_data_rsp_valid |-> i_data_rsp.grant != 2'd3)
  else $error("core %0d: reserved grant value", CORE);

  // Snoop encodings and the ordered queue
  a_snoop_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q) i_snoop_valid |-> i_snoop.kind != 2'd3)
  else $error("core %0d: reserved snoop kind", CORE);

  a_no_fetch_beat_with_invalidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      !(i_fetch_rsp_valid && i_snoop_valid && i_snoop.kind == SNP_INVALIDATE_I))
  else $error("core %0d: fetch beat and InvalidateI in the same cycle", CORE);

  // The L1-I victim lies in the bank of the fetched line and is not the fetched line
  a_victim_same_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_fetch_valid && i_fetch_req.victim_valid
      |-> pb_addr_bank(i_fetch_req.victim) == pb_addr_bank(i_fetch_req.addr))
  else
    $error("core %0d: victim %0h of the fetch of %0h lies in another bank", CORE,
           i_fetch_req.victim, i_fetch_req.addr);

  a_victim_not_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_fetch_valid && i_fetch_req.victim_valid |-> i_fetch_req.victim != i_fetch_req.addr)
  else $error("core %0d: fetch of %0h names its own line as the victim", CORE, i_fetch_req.addr);

  // No credit while the pin or the registered reset is low
  a_no_credit_in_reset :
  assert property (@(posedge i_clk) edges > 0 && (!i_rst_n || !$past(
      i_rst_n
  )) |-> !i_fetch_credit && !i_data_credit)
  else $error("core %0d: credit handed out while the pin or the registered reset is low", CORE);

  // Quiet outputs from the edge after the registered reset is sampled low
  a_quiet_in_reset :
  assert property (@(posedge i_clk) edges > 1 && !$past(
      i_rst_n, 2
  ) |-> !i_fetch_rsp_valid && !i_data_rsp_valid && !i_snoop_valid)
  else $error("core %0d: output active while in reset", CORE);

  // Requests from the core models keep the rules too
  a_writeback_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_data_valid && i_data_req.op == DOP_WRITEBACK && !i_data_req.beat
      |=> i_data_valid && i_data_req.op == DOP_WRITEBACK && i_data_req.beat
      && i_data_req.id == $past(
      i_data_req.id
  ) && i_data_req.addr == $past(
      i_data_req.addr
  ))
  else $error("core %0d: WriteBack beat 1 does not follow beat 0", CORE);

  a_snoop_answer_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_q)
      i_snoop_rsp_valid && i_snoop_rsp.has_data && !i_snoop_rsp.beat
      |=> i_snoop_rsp_valid && i_snoop_rsp.has_data && i_snoop_rsp.beat
      && i_snoop_rsp.tag == $past(
      i_snoop_rsp.tag
  ))
  else $error("core %0d: snoop answer beat 1 does not follow beat 0", CORE);

endmodule
