// MSHR waiter checker

module pb_mshr_waiters_sva
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    localparam int WAITER_COUNT_W = $clog2(MSHR_WAITERS + 1),
    localparam int HELD_W         = $clog2(MSHR_WAITERS + 2)
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_alloc_valid,
    input pb_bk_mshr_alloc_t                      i_alloc,
    input logic                                   i_merge_valid,
    input logic                                   i_req_take,
    input pb_bk_mshr_req_t                        i_req,
    input logic                                   i_fb_valid,
    input logic                                   i_fb_retry,
    input logic                                   i_valid,
    input logic                                   i_read_live,
    input pb_bk_mshr_kind_e                       i_kind,
    input logic                                   i_fill,
    input logic                                   i_answer,
    input logic                                   i_first_valid,
    input logic                                   i_first_replay,
    input logic                                   i_fill_done,
    input logic              [WAITER_COUNT_W-1:0] i_waiter_count
);

  typedef logic [HELD_W-1:0] held_t;

  pb_bk_mshr_req_e flight_kind_r;
  logic            flight_answer_r;
  held_t           given_r;
  held_t           held;
  logic            push;
  logic            pop;

  // Remember what the request in flight answers
  always_ff @(posedge i_clk) begin
    if (i_req_take) begin
      flight_kind_r   <= i_req.kind;
      flight_answer_r <= i_req.answer;
    end
  end

  // Count the waiters given less those answered or passed on
  assign push = (i_alloc_valid && i_alloc.has_waiter) || i_merge_valid;
  assign pop = i_fb_valid && !i_fb_retry && ((flight_kind_r == MREQ_REPLAY) ||
      (flight_kind_r == MREQ_FILL && flight_answer_r) || (flight_kind_r == MREQ_CMO_DONE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      given_r <= '0;
    end else begin
      given_r <= given_r + held_t'(push) - held_t'(pop);
    end
  end

  // Count the waiters held, in the list or as a first requester still to replay or to answer
  // from the fill or the CMO completion
  assign held = (i_valid && i_read_live) ? held_t'(i_waiter_count) + held_t'(i_first_replay) +
      held_t'(i_first_valid && ((i_fill && i_answer && !i_fill_done) || (i_kind == MK_CMO))) : '0;

  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_waiters_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) held == given_r)
  else
    $error(
        "pb_mshr_waiters_sva: entry holds %0d waiters, %0d given and not answered", held, given_r
    );

  a_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) pop |-> given_r != '0)
  else $error("pb_mshr_waiters_sva: waiter answered that the entry does not hold");

endmodule

bind pb_mshr_entry pb_mshr_waiters_sva u_waiters_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc_valid (i_alloc_valid),
    .i_alloc       (i_alloc),
    .i_merge_valid (i_merge_valid),
    .i_req_take    (i_req_take),
    .i_req         (o_req),
    .i_fb_valid    (i_fb_valid),
    .i_fb_retry    (i_fb_retry),
    .i_valid       (valid_r),
    .i_read_live   (read_live_r),
    .i_kind        (kind_r),
    .i_fill        (fill_r),
    .i_answer      (answer_r),
    .i_first_valid (first_valid_r),
    .i_first_replay(first_replay_r),
    .i_fill_done   (fill_done_r),
    .i_waiter_count(waiter_count_r)
);
