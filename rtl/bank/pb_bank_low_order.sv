// Start queue and low head order of one core

module pb_bank_low_order
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int WAIT_CYCLES = 16
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_push,
    input  pb_bank_req_t                        i_req,
    input  logic                                i_wake,
    input  logic                                i_promote_valid,
    input  pb_line_addr_t                       i_promote_addr,
    input  logic                                i_pick,
    input  logic                                i_done,
    input  logic                                i_retry,
    input  pb_lane_room_t                       i_prefetch_room,
    input  logic                                i_own_valid,
    input  pb_bank_req_t                        i_own_head,
    input  pb_bank_req_t                        i_own_entries       [LOW_QUEUE_DEPTH],
    input  logic          [LOW_QUEUE_DEPTH-1:0] i_own_offer,
    input  pb_line_t                            i_own_line,
    input  logic                                i_own_aged,
    input  logic                                i_own_promoted,
    input  logic                                i_own_head_promoted,
    input  logic                                i_own_in_flight,
    input  logic                                i_own_oldest_aged,
    output logic                                o_start_full,
    output logic                                o_head_valid,
    output pb_bank_req_t                        o_head_req,
    output logic                                o_head_aged,
    output pb_line_t                            o_head_line,
    output logic                                o_head_promoted,
    output logic                                o_head_self_promoted,
    output logic                                o_head_room_ok,
    output logic                                o_head_slot,
    output logic                                o_own_issue,
    output logic                                o_own_done,
    output logic                                o_own_retry
);

  logic                               start_full;
  logic                               start_valid;
  pb_bank_req_t                       start_head;
  logic                               start_second;
  pb_bank_req_t                       start_entries        [LOW_QUEUE_DEPTH];
  logic         [LOW_QUEUE_DEPTH-1:0] start_live;
  logic         [LOW_QUEUE_DEPTH-1:0] start_write;
  logic         [LOW_QUEUE_DEPTH-1:0] start_offer;
  pb_line_t                           start_line;
  logic                               start_aged;
  logic                               start_promoted;
  logic                               start_head_promoted;
  logic                               start_in_flight;
  logic                               start_oldest_aged;
  logic                               sel_start;
  logic                               unused_start_outputs;

  assign unused_start_outputs = ^{start_second, start_live, start_write, start_line,
                                  start_oldest_aged};

  // Queue a new stream's first entries apart from the older ones
  pb_bank_req_queue #(
      .DEPTH      (LOW_QUEUE_DEPTH),
      .HAS_LINE   (1'b0),
      .WAIT_CYCLES(WAIT_CYCLES),
      .AGE_LIMIT  (AGING_LIMIT)
  ) u_start_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (i_push),
      .i_req          (i_req),
      .i_line         ('0),
      .o_full         (start_full),
      .o_head_valid   (start_valid),
      .o_head         (start_head),
      .o_head_second  (start_second),
      .o_entries      (start_entries),
      .o_live_mask    (start_live),
      .o_write_onehot (start_write),
      .o_head_onehot  (start_offer),
      .o_head_line    (start_line),
      .o_head_aged    (start_aged),
      .o_promoted     (start_promoted),
      .o_head_promoted(start_head_promoted),
      .o_in_flight    (start_in_flight),
      .o_oldest_aged  (start_oldest_aged),
      .i_issue        (i_pick && sel_start),
      .i_done         (i_done && start_in_flight),
      .i_retry        (i_retry && start_in_flight),
      .i_wake         (i_wake),
      .i_promote_valid(i_promote_valid),
      .i_promote_addr (i_promote_addr)
  );

  // Offer the start head unless an older entry has waited its bound since
  // it arrived. One of the two queues has an op in flight at a time, so
  // the outcome goes to the one in flight.
  assign sel_start = start_valid && !i_own_in_flight && !i_own_oldest_aged;
  assign o_head_valid = sel_start || (i_own_valid && !start_in_flight);
  assign o_head_req = sel_start ? start_head : i_own_head;
  assign o_head_aged = sel_start ? start_aged : i_own_aged;

  // Show no line while a start entry is in flight. The low queue may be
  // empty then, and a log write pushed into it would change the line of
  // the issued op during a stall.
  assign o_head_line = start_in_flight ? '0 : i_own_line;
  assign o_head_promoted = i_own_promoted || start_promoted;
  assign o_head_self_promoted = sel_start ? start_head_promoted : i_own_head_promoted;

  // Route the pick and its outcome to the low queue
  assign o_own_issue = i_pick && !sel_start;
  assign o_own_done = i_done && !start_in_flight;
  assign o_own_retry = i_retry && !start_in_flight;
  assign o_start_full = start_full;

  // Find the head's beats from the entries and the offers, which are
  // registers, so that the room takes two fixed compares and no select. Every
  // low op answers on the prefetch lane.
  always_comb begin
    logic [LOW_QUEUE_DEPTH-1:0] own_one;
    logic [LOW_QUEUE_DEPTH-1:0] own_two;
    logic [LOW_QUEUE_DEPTH-1:0] own_slot;
    logic [LOW_QUEUE_DEPTH-1:0] start_one;
    logic [LOW_QUEUE_DEPTH-1:0] start_two;
    logic [LOW_QUEUE_DEPTH-1:0] start_slot;
    logic                       need_one;
    logic                       need_two;
    for (int entry = 0; entry < LOW_QUEUE_DEPTH; entry++) begin
      pb_bk_op_e own_op;
      pb_bk_op_e start_op;
      own_op = pb_bk_op_e'({1'b0, i_own_entries[entry].op});
      start_op = pb_bk_op_e'({1'b0, start_entries[entry].op});
      own_one[entry] = int'(pb_bk_resp_beats(own_op)) >= 1;
      own_two[entry] = int'(pb_bk_resp_beats(own_op)) >= 2;
      own_slot[entry] = pb_bk_needs_slot(own_op);
      start_one[entry] = int'(pb_bk_resp_beats(start_op)) >= 1;
      start_two[entry] = int'(pb_bk_resp_beats(start_op)) >= 2;
      start_slot[entry] = pb_bk_needs_slot(start_op);
    end
    need_one = sel_start ? |(start_offer & start_one) : |(i_own_offer & own_one);
    need_two = sel_start ? |(start_offer & start_two) : |(i_own_offer & own_two);
    o_head_room_ok = (!need_one || int'(i_prefetch_room) >= 1) &&
        (!need_two || int'(i_prefetch_room) >= 2);
    o_head_slot = sel_start ? |(start_offer & start_slot) : |(i_own_offer & own_slot);
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // The two queues have one op in flight between them, and the start head
  // never passes an entry that has waited its bound
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      !(i_own_in_flight && start_in_flight))
  else $error("pb_bank_low_order: both low queues have an op in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      sel_start |-> !i_own_oldest_aged && !i_own_in_flight)
  else $error("pb_bank_low_order: start head offered past an aged entry");

  // Only prefetches and log reads start a stream
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_push |-> i_req.op inside {RQ_PREFETCH, RQ_LOG_READ})
  else $error("pb_bank_low_order: start entry with op %0d", i_req.op);
`endif

endmodule
