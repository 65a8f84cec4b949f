// Core port snoops and their answers

module pb_port_snoop
  import pb_pkg::*;
  import pb_port_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_pin_n,
    input logic i_open,

    // Snoops offered by the ordered queue and the data lane
    input  logic      i_inval_valid,
    input  pb_snoop_t i_inval,
    output logic      o_inval_take,
    input  logic      i_dsnoop_valid,
    input  pb_snoop_t i_dsnoop,
    output logic      o_dsnoop_take,

    // Core pins
    output logic          o_snoop_valid,
    output pb_snoop_t     o_snoop,
    input  logic          i_snoop_credit,
    input  logic          i_snoop_rsp_valid,
    input  pb_snoop_rsp_t i_snoop_rsp,

    // Whole answers toward the bank of the tag
    output logic               o_xbar_snoop_rsp_valid,
    output pb_bank_snoop_rsp_t o_xbar_snoop_rsp,
    output pb_bank_t           o_xbar_snoop_rsp_bank
);

  localparam int CREDIT_W = $clog2(SNOOP_CREDITS + 1);

  // Snoop credits
  logic               [CREDIT_W-1:0] credits_r;
  logic               [CREDIT_W-1:0] credits_nxt;
  logic                              credit_in;
  logic                              have_credit;
  logic                              prefer_data_r;
  logic                              prefer_data_nxt;
  logic                              pick_data;

  // Answer assembly
  logic                              rsp_in;
  logic                              rsp_first_half;
  logic                              rsp_done;
  pb_port_beat_t                     half_r;
  logic                              rsp_valid_r;
  pb_bank_snoop_rsp_t                rsp_r;
  pb_bank_t                          rsp_bank_r;
  pb_port_snoop_tag_t                rsp_tag;

  // Share the pins between the two sources, alternating when both wait
  assign have_credit = (credits_r != '0);
  assign pick_data = i_dsnoop_valid && (!i_inval_valid || prefer_data_r);
  assign o_dsnoop_take = have_credit && pick_data;
  assign o_inval_take = have_credit && i_inval_valid && !pick_data;
  assign o_snoop_valid = o_dsnoop_take || o_inval_take;
  assign o_snoop = pick_data ? i_dsnoop : i_inval;

  always_comb begin
    prefer_data_nxt = prefer_data_r;
    if (o_inval_take) begin
      prefer_data_nxt = 1'b1;
    end else if (o_dsnoop_take) begin
      prefer_data_nxt = 1'b0;
    end
  end

  // Spend a credit per snoop, and take back what the core returns
  assign credit_in   = i_open && i_snoop_credit;
  assign credits_nxt = credits_r - CREDIT_W'(o_snoop_valid) + CREDIT_W'(credit_in);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r     <= CREDIT_W'(SNOOP_CREDITS);
      prefer_data_r <= 1'b0;
    end else begin
      credits_r     <= credits_nxt;
      prefer_data_r <= prefer_data_nxt;
    end
  end

  // Gather an answer with data into one line
  assign rsp_in = i_open && i_snoop_rsp_valid;
  assign rsp_first_half = rsp_in && i_snoop_rsp.has_data && !i_snoop_rsp.beat;
  assign rsp_done = rsp_in && !rsp_first_half;
  assign rsp_tag = pb_port_snoop_tag_t'(i_snoop_rsp.tag);

  always_ff @(posedge i_clk) begin
    if (rsp_first_half) begin
      half_r.data   <= i_snoop_rsp.data;
      half_r.poison <= i_snoop_rsp.poison;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= rsp_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_done) begin
      rsp_r.core        <= pb_core_t'(CORE_ID);
      rsp_r.tracker     <= rsp_tag.tracker;
      rsp_r.kind        <= i_snoop_rsp.kind;
      rsp_r.has_data    <= i_snoop_rsp.has_data;
      rsp_r.line.data   <= {i_snoop_rsp.data, half_r.data};
      rsp_r.line.poison <= {i_snoop_rsp.poison, half_r.poison};
      rsp_bank_r        <= rsp_tag.bank;
    end
  end

  assign o_xbar_snoop_rsp_valid = rsp_valid_r;
  assign o_xbar_snoop_rsp = rsp_r;
  assign o_xbar_snoop_rsp_bank = rsp_bank_r;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // The core holds no more credits than it was given
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(credits_r) <= SNOOP_CREDITS)
  else $error("pb_port_snoop: %0d snoop credits, more than %0d", credits_r, SNOOP_CREDITS);

  a_credit_return_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    credit_in |-> int'(credits_r) < SNOOP_CREDITS)
  else $error("pb_port_snoop: snoop credit returned that the core did not hold");

  // Two snoop kinds from their own sources
  a_inval_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_inval_valid |-> i_inval.kind == SNP_INVALIDATE_I)
  else $error("pb_port_snoop: ordered queue offered snoop kind %0d", i_inval.kind);

  a_dsnoop_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_dsnoop_valid |-> i_dsnoop.kind inside {SNP_SHARED, SNP_INVALIDATE_D})
  else $error("pb_port_snoop: data lane offered snoop kind %0d", i_dsnoop.kind);

  // An answer with data is beat 0 then beat 1 of the same tag in consecutive
  // cycles. The checks of the pins skip the cycles in which the reset pin is
  // low, because a core reset with the pin can cut an answer after beat 0.
  a_answer_beat1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    rsp_first_half |=> rsp_in && i_snoop_rsp.has_data && i_snoop_rsp.beat &&
      i_snoop_rsp.tag == $past(
      i_snoop_rsp.tag
  ))
  else $error("pb_port_snoop: snoop answer beat 0 without beat 1 in the next cycle");

  a_answer_beat0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    rsp_in && i_snoop_rsp.has_data && i_snoop_rsp.beat |-> $past(
      rsp_first_half
  ))
  else $error("pb_port_snoop: snoop answer beat 1 without beat 0 before it");

  a_answer_no_data_beat0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    rsp_in && !i_snoop_rsp.has_data |-> !i_snoop_rsp.beat)
  else $error("pb_port_snoop: snoop answer without data marked beat 1");

  a_answer_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    rsp_in |-> int'(rsp_tag.bank) < NUM_BANKS)
  else $error("pb_port_snoop: snoop answer tag %h names no bank", i_snoop_rsp.tag);
`endif

endmodule
