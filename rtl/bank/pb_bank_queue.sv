// Bank queue with a parked head

module pb_bank_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    parameter int WAIT_CYCLES = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    output logic             o_head_valid,
    output logic [WIDTH-1:0] o_head,
    input  logic             i_issue,
    input  logic             i_done,
    input  logic             i_retry,
    input  logic             i_wake
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;

  logic [WIDTH-1:0] data_r[DEPTH];
  ptr_t wr_ptr_r;
  ptr_t rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic parked;

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign o_full = (int'(count_r) == DEPTH);
  assign o_head_valid = (count_r != '0) && !parked;
  assign o_head = data_r[rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= ptr_next(wr_ptr_r);
      end
      if (i_done) begin
        rd_ptr_r <= ptr_next(rd_ptr_r);
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      data_r[wr_ptr_r] <= i_data;
    end
  end

  // Park the head while it is in the pipeline or waits for its line
  logic in_flight;

  pb_bank_park #(
      .WAIT_CYCLES(WAIT_CYCLES)
  ) u_park (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_issue    (i_issue),
      .i_done     (i_done),
      .i_retry    (i_retry),
      .i_wake     (i_wake),
      .i_carry    (1'b0),
      .o_parked   (parked),
      .o_in_flight(in_flight)
  );

  logic unused_flight;
  assign unused_flight = in_flight;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Handshake rules of the user
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_push |-> !o_full)
  else $error("pb_bank_queue: push into a full queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_issue |-> o_head_valid)
  else $error("pb_bank_queue: issue of a head that is not eligible");

  // Count bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(count_r) <= DEPTH)
  else $error("pb_bank_queue: count above the depth");
`endif

endmodule
