// Bank request queue with a parked head

module pb_bank_req_queue
  import pb_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter bit HAS_LINE = 1'b0,
    parameter int WAIT_CYCLES = 16,
    parameter int HEADS = 1,
    parameter int AGE_LIMIT = AGING_LIMIT,
    parameter int ARRIVAL_LIMIT = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_push,
    input  pb_bank_req_t              i_req,
    input  pb_line_t                  i_line,
    output logic                      o_full,
    output logic                      o_head_valid,
    output pb_bank_req_t              o_head,
    output logic                      o_head_second,
    output pb_bank_req_t              o_entries      [DEPTH],
    output logic          [DEPTH-1:0] o_live_mask,
    output logic          [DEPTH-1:0] o_write_onehot,
    output logic          [DEPTH-1:0] o_head_onehot,
    output pb_line_t                  o_head_line,
    output logic                      o_head_aged,
    output logic                      o_promoted,
    output logic                      o_head_promoted,
    output logic                      o_in_flight,
    output logic                      o_oldest_aged,
    input  logic                      i_issue,
    input  logic                      i_done,
    input  logic                      i_retry,
    input  logic                      i_wake,
    input  logic                      i_promote_valid,
    input  pb_line_addr_t             i_promote_addr
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int AGE_W = $clog2(AGE_LIMIT + 1);

  typedef logic [PTR_W-1:0] ptr_t;

  pb_bank_req_t req_r[DEPTH];
  logic [DEPTH-1:0] promoted_r;
  logic [DEPTH-1:0] promoted_nxt;
  logic [DEPTH-1:0] live_nxt;
  logic [DEPTH-1:0] live_r;
  ptr_t wr_ptr_r;
  ptr_t rd_ptr_r;
  ptr_t rd_ptr_nxt;
  logic [DEPTH-1:0] head_sel_r;
  logic [DEPTH-1:0] head_sel_nxt;
  logic [DEPTH-1:0] offer_sel;
  ptr_t second_ptr;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] pops;
  logic parked;
  logic head_flight;
  logic [AGE_W-1:0] age_r;
  logic empty;

  // Second head state
  logic first_issue;
  logic first_done;
  logic first_retry;
  logic second_issue;
  logic second_done;
  logic second_retry;
  logic second_flight_r;
  logic second_decided_r;
  logic second_hold_r;
  logic second_offer;
  logic first_offer;

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign empty = (count_r == '0);
  assign second_ptr = ptr_next(rd_ptr_r);
  assign rd_ptr_nxt = second_decided_r ? ptr_next(second_ptr) : second_ptr;
  assign o_full = (int'(count_r) == DEPTH);
  assign o_head_aged = (int'(age_r) >= AGE_LIMIT);
  assign o_promoted = |(promoted_r & live_r);
  assign o_head_promoted = |(promoted_r & o_head_onehot);
  assign o_in_flight = head_flight || second_flight_r;

  // Offer the head, or the next entry while the head is in the pipeline
  assign first_offer = !empty && !parked && !second_flight_r;
  assign o_head_valid = first_offer || second_offer;
  assign o_head_second = second_offer;
  assign o_head = second_offer ? req_r[second_ptr] : req_r[rd_ptr_r];

  // Entries and pointers for the arbiter's same-line check
  assign o_entries = req_r;
  assign o_live_mask = live_r;

  // Offer from a one-hot register of the offered entry, so that the offer
  // into the arbiter needs no pointer decode and no select on the offer
  assign head_sel_nxt = first_done ? (DEPTH'(1'b1) << rd_ptr_nxt) : head_sel_r;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      o_write_onehot[entry] = (wr_ptr_r == ptr_t'(entry));
    end
  end

  assign o_head_onehot = offer_sel;

  // Send each outcome to the older op in flight. The head is never issued
  // while the second entry is in flight, so an in-flight head is the older.
  assign first_issue = i_issue && !second_offer;
  assign second_issue = i_issue && second_offer;
  assign first_done = i_done && head_flight;
  assign first_retry = i_retry && head_flight;
  assign second_done = i_done && !head_flight;
  assign second_retry = i_retry && !head_flight;

  // A second entry decided while the head waits leaves with the head. A second
  // entry issued as the head is decided becomes the head in flight.
  assign pops = first_done ? (second_decided_r ? COUNT_W'(2) : COUNT_W'(1)) : '0;

  // Mark the live entries in a register, set at the push and cleared as an
  // entry leaves, which keeps a pointer compare off the arbiter's inputs
  always_comb begin
    live_nxt = live_r;
    if (first_done) begin
      live_nxt[rd_ptr_r] = 1'b0;
    end
    if (first_done && second_decided_r) begin
      live_nxt[second_ptr] = 1'b0;
    end
    if (i_push) begin
      live_nxt[wr_ptr_r] = 1'b1;
    end
  end

  // Promote queued prefetches of the claimed line
  always_comb begin
    promoted_nxt = promoted_r;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (i_promote_valid && live_r[entry] && req_r[entry].op == RQ_PREFETCH &&
          req_r[entry].addr == i_promote_addr) begin
        promoted_nxt[entry] = 1'b1;
      end
    end
    if (first_done) begin
      promoted_nxt[rd_ptr_r] = 1'b0;
    end
    if (first_done && second_decided_r) begin
      promoted_nxt[second_ptr] = 1'b0;
    end
    if (i_push) begin
      promoted_nxt[wr_ptr_r] = (i_req.op == RQ_PREFETCH) && i_req.demand;
    end
  end

  assign count_nxt = count_r + COUNT_W'(i_push) - pops;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      head_sel_r <= DEPTH'(1'b1);
      count_r <= '0;
      live_r <= '0;
      promoted_r <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= ptr_next(wr_ptr_r);
      end
      if (first_done) begin
        rd_ptr_r <= rd_ptr_nxt;
      end
      head_sel_r <= head_sel_nxt;
      count_r <= count_nxt;
      live_r <= live_nxt;
      promoted_r <= promoted_nxt;
    end
  end

  // Park the head while it is in the pipeline or waits for its line
  pb_bank_park #(
      .WAIT_CYCLES(WAIT_CYCLES)
  ) u_park (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_issue    (first_issue),
      .i_done     (first_done),
      .i_retry    (first_retry),
      .i_wake     (i_wake),
      .i_carry    (first_done && (second_flight_r || second_issue)),
      .o_parked   (parked),
      .o_in_flight(head_flight)
  );

  // Offer a second entry of another line while the head is in the pipeline.
  // The offer is registered to keep it off the pick, and is made only after a
  // cycle without an issue or outcome, whose conditions can then only widen.
  if (HEADS > 1) begin : g_second
    logic [DEPTH-1:0] same_line_r;
    ptr_t             last_ptr;
    logic             second_offer_nxt;
    logic             second_offer_r;
    logic [DEPTH-1:0] offer_sel_r;

    assign second_offer_nxt = (int'(count_r) > 1) && head_flight && !second_flight_r &&
        !second_decided_r && !second_hold_r && !same_line_r[second_ptr] && !i_issue &&
        !i_done && !i_retry;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        second_offer_r <= 1'b0;
      end else begin
        second_offer_r <= second_offer_nxt;
      end
    end

    assign second_offer = second_offer_r;

    // Register the offered entry beside the offer, the entry after the head
    // while the second head is offered. A select on the offer register led
    // the room check of the offered head.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        offer_sel_r <= DEPTH'(1'b1);
      end else if (second_offer_nxt) begin
        offer_sel_r <= {head_sel_nxt[DEPTH-2:0], head_sel_nxt[DEPTH-1]};
      end else begin
        offer_sel_r <= head_sel_nxt;
      end
    end

    assign offer_sel = offer_sel_r;

    // Compare each entry with the one pushed before it, which is the head
    // whenever this entry is offered second
    assign last_ptr  = (wr_ptr_r == '0) ? ptr_t'(DEPTH - 1) : wr_ptr_r - 1'b1;

    always_ff @(posedge i_clk) begin
      if (i_push) begin
        same_line_r[wr_ptr_r] <= (i_req.addr == req_r[last_ptr].addr);
      end
    end

    // Track the second entry from its issue to its decision
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || first_done) begin
        second_flight_r  <= 1'b0;
        second_decided_r <= 1'b0;
        second_hold_r    <= 1'b0;
      end else begin
        if (second_issue) begin
          second_flight_r <= 1'b1;
        end else if (second_done || second_retry) begin
          second_flight_r <= 1'b0;
        end
        if (second_done) begin
          second_decided_r <= 1'b1;
        end
        if (second_retry) begin
          second_hold_r <= 1'b1;
        end else if (i_wake) begin
          second_hold_r <= 1'b0;
        end
      end
    end
  end else begin : g_one
    logic unused_second;
    assign unused_second = ^{second_issue, second_done, second_retry, second_hold_r};
    assign second_offer = 1'b0;
    assign offer_sel = head_sel_r;
    assign second_flight_r = 1'b0;
    assign second_decided_r = 1'b0;
    assign second_hold_r = 1'b0;
  end

  // Count how long the head has waited
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (first_done || empty) begin
      age_r <= '0;
    end else if (!o_head_aged) begin
      age_r <= age_r + 1'b1;
    end
  end

  // Load the free slot at the write pointer in every cycle, so that the push
  // only moves the pointers and marks the entry live. The input valid comes
  // late, and as the load enable it fanned out to every bit of the request.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (o_write_onehot[entry] && !live_r[entry]) begin
        req_r[entry] <= i_req;
      end
    end
  end

  // Store lines only where the queue carries them
  // Select the head's line by a one-hot copy of the read pointer. The line is
  // wide, and its select on the read pointer itself slowed the head's offer
  // into the arbiter.
  if (HAS_LINE) begin : g_line
    pb_line_t             line_r     [DEPTH];
    logic     [DEPTH-1:0] line_sel_r;

    always_ff @(posedge i_clk) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (o_write_onehot[entry] && !live_r[entry]) begin
          line_r[entry] <= i_line;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        line_sel_r <= DEPTH'(1'b1);
      end else if (first_done) begin
        line_sel_r <= DEPTH'(1'b1) << rd_ptr_nxt;
      end
    end

    always_comb begin
      o_head_line = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (line_sel_r[entry]) begin
          o_head_line = o_head_line | line_r[entry];
        end
      end
    end
  end else begin : g_no_line
    logic unused_line;
    assign unused_line = ^i_line;
    assign o_head_line = '0;
  end

  // Count how long each entry has waited since it arrived
  if (ARRIVAL_LIMIT > 0) begin : g_arrival
    localparam int ARRIVAL_W = $clog2(ARRIVAL_LIMIT + 1);

    logic [ARRIVAL_W-1:0] arrival_r    [DEPTH];
    logic [    DEPTH-1:0] arrived_aged;

    always_ff @(posedge i_clk) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (!i_rst_n || (i_push && wr_ptr_r == ptr_t'(entry))) begin
          arrival_r[entry] <= '0;
        end else if (!arrived_aged[entry]) begin
          arrival_r[entry] <= arrival_r[entry] + 1'b1;
        end
      end
    end

    always_comb begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        arrived_aged[entry] = (int'(arrival_r[entry]) >= ARRIVAL_LIMIT);
      end
    end

    // The oldest entry is the one at the read pointer
    assign o_oldest_aged = !empty && |(arrived_aged & head_sel_r);
  end else begin : g_no_arrival
    assign o_oldest_aged = 1'b0;
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Handshake rules of the user
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_push |-> !o_full)
  else $error("pb_bank_req_queue: push into a full queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_issue |-> o_head_valid)
  else $error("pb_bank_req_queue: issue of a head that is not eligible");

  // The live entries are those from the read pointer on, as many as the count
  logic [DEPTH-1:0] live_ref;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      live_ref[entry] = ((entry + DEPTH - int'(rd_ptr_r)) % DEPTH) < int'(count_r);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) live_r == live_ref)
  else $error("pb_bank_req_queue: live entries %b differ from the pointers", live_r);

  // The offer's copy of the read pointer follows it
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      head_sel_r == (DEPTH'(1'b1) << rd_ptr_r))
  else $error("pb_bank_req_queue: offer select differs from the read pointer");

  // The offer select is the head, or the entry after it while the second head is offered
  logic [DEPTH-1:0] offer_ref;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      offer_ref[entry] = second_offer ? head_sel_r[(entry+DEPTH-1)%DEPTH] : head_sel_r[entry];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) o_head_onehot == offer_ref)
  else $error("pb_bank_req_queue: offer select %b differs from the offered entry", o_head_onehot);

  // The line select follows the read pointer
  if (HAS_LINE) begin : g_line_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        g_line.line_sel_r == (DEPTH'(1'b1) << rd_ptr_r))
    else $error("pb_bank_req_queue: line select differs from the read pointer");
  end

  // Count bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(count_r) <= DEPTH)
  else $error("pb_bank_req_queue: count above the depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(pops) <= int'(count_r))
  else $error("pb_bank_req_queue: more entries leave than are held");

  // An outcome needs an op in flight, and the older op takes it
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (i_done || i_retry) |-> head_flight || second_flight_r)
  else $error("pb_bank_req_queue: outcome without an op in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      first_issue |-> !second_flight_r)
  else $error("pb_bank_req_queue: head issued behind its second entry");

  // The registered offer holds only where its conditions hold
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      second_offer |-> int'(count_r) > 1 && head_flight && !second_flight_r &&
      !second_decided_r && !second_hold_r)
  else $error("pb_bank_req_queue: second head offered out of its conditions");

  // Two heads in flight are never for the same line
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      second_offer |-> req_r[second_ptr].addr != req_r[rd_ptr_r].addr)
  else $error("pb_bank_req_queue: second head offered for the line of the first");
`endif

endmodule
