// Bank request queue with a parked head

module pb_bank_req_queue
  import pb_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter bit HAS_LINE = 1'b0,
    parameter int WAIT_CYCLES = 16
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_push,
    input  pb_bank_req_t  i_req,
    input  pb_line_t      i_line,
    output logic          o_full,
    output logic          o_head_valid,
    output pb_bank_req_t  o_head,
    output pb_line_t      o_head_line,
    output logic          o_head_aged,
    output logic          o_promoted,
    input  logic          i_issue,
    input  logic          i_done,
    input  logic          i_retry,
    input  logic          i_wake,
    input  logic          i_promote_valid,
    input  pb_line_addr_t i_promote_addr
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int AGE_W = $clog2(AGING_LIMIT + 1);

  typedef logic [PTR_W-1:0] ptr_t;

  pb_bank_req_t req_r[DEPTH];
  logic [DEPTH-1:0] promoted_r;
  logic [DEPTH-1:0] promoted_nxt;
  logic [DEPTH-1:0] live;
  ptr_t wr_ptr_r;
  ptr_t rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic parked;
  logic [AGE_W-1:0] age_r;
  logic empty;

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign empty = (count_r == '0);
  assign o_full = (int'(count_r) == DEPTH);
  assign o_head = req_r[rd_ptr_r];
  assign o_head_valid = !empty && !parked;
  assign o_head_aged = (int'(age_r) >= AGING_LIMIT);
  assign o_promoted = |(promoted_r & live);

  // Mark the live entries
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (entry >= int'(rd_ptr_r)) begin
        live[entry] = (entry - int'(rd_ptr_r)) < int'(count_r);
      end else begin
        live[entry] = (entry + DEPTH - int'(rd_ptr_r)) < int'(count_r);
      end
    end
  end

  // Promote queued prefetches of the claimed line
  always_comb begin
    promoted_nxt = promoted_r;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (i_promote_valid && live[entry] && req_r[entry].op == RQ_PREFETCH &&
          req_r[entry].addr == i_promote_addr) begin
        promoted_nxt[entry] = 1'b1;
      end
    end
    if (i_done) begin
      promoted_nxt[rd_ptr_r] = 1'b0;
    end
    if (i_push) begin
      promoted_nxt[wr_ptr_r] = (i_req.op == RQ_PREFETCH) && i_req.demand;
    end
  end

  assign count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(i_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      promoted_r <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= ptr_next(wr_ptr_r);
      end
      if (i_done) begin
        rd_ptr_r <= ptr_next(rd_ptr_r);
      end
      count_r <= count_nxt;
      promoted_r <= promoted_nxt;
    end
  end

  // Park the head while it is in the pipeline or waits for its line
  pb_bank_park #(
      .WAIT_CYCLES(WAIT_CYCLES)
  ) u_park (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_issue (i_issue),
      .i_done  (i_done),
      .i_retry (i_retry),
      .i_wake  (i_wake),
      .o_parked(parked)
  );

  // Count how long the head has waited
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (i_done || empty) begin
      age_r <= '0;
    end else if (!o_head_aged) begin
      age_r <= age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      req_r[wr_ptr_r] <= i_req;
    end
  end

  // Store lines only where the queue carries them
  if (HAS_LINE) begin : g_line
    pb_line_t line_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_push) begin
        line_r[wr_ptr_r] <= i_line;
      end
    end

    assign o_head_line = line_r[rd_ptr_r];
  end else begin : g_no_line
    logic unused_line;
    assign unused_line = ^i_line;
    assign o_head_line = '0;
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

  // Count bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(count_r) <= DEPTH)
  else $error("pb_bank_req_queue: count above the depth");
`endif

endmodule
