// FIFO order checker

module pb_fifo_order_sva #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_wdata,
    input logic               i_pop,
    input logic [  WIDTH-1:0] o_rdata,
    input logic               o_full,
    input logic               o_empty,
    input logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0] expected_q[$];
  logic             head_known;
  logic [WIDTH-1:0] head_data;
  int               expected_count;

  // Keep every entry in push order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_q.delete();
    end else begin
      if (i_pop && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (i_push) begin
        expected_q.push_back(i_wdata);
      end
    end
  end

  // Sample the head as a signal
  always_comb begin
    expected_count = expected_q.size();
    head_known = (expected_count != 0);
    head_data = head_known ? expected_q[0] : '0;
  end

  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_pop |-> head_known && (o_rdata == head_data))
  else $error("pb_fifo_order_sva: popped %0h, expected %0h", o_rdata, head_data);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      int'(o_count) == expected_count && o_empty == (expected_count == 0) &&
      o_full == (expected_count == DEPTH))
  else $error("pb_fifo_order_sva: count %0d, expected %0d", o_count, expected_count);

endmodule

bind pb_fifo pb_fifo_order_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_order_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_wdata(i_wdata),
    .i_pop  (i_pop),
    .o_rdata(o_rdata),
    .o_full (o_full),
    .o_empty(o_empty),
    .o_count(o_count)
);
