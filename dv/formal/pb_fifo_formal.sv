// FIFO order formal harness

module pb_fifo_formal #(
    parameter  int WIDTH   = 2,
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_wdata,
    input logic             i_pop,
    input logic             i_track
);

  logic               full;
  logic               empty;
  logic [WIDTH-1:0]   rdata;
  logic [COUNT_W-1:0] count;

  // Shadow of the entries and one tracked entry
  logic               started_r;
  logic [COUNT_W-1:0] shadow_count_r;
  logic               tracked_r;
  logic               tracked_done_r;
  logic [WIDTH-1:0]   tracked_data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               push;
  logic               pop;
  logic               track_push;
  logic               tracked_pop;

  pb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_wdata(i_wdata),
      .o_full (full),
      .i_pop  (i_pop),
      .o_rdata(rdata),
      .o_empty(empty),
      .o_count(count)
  );

  // Start from a reset, and follow the handshake rules
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n && full) assume (!i_push);
    if (i_rst_n && empty) assume (!i_pop);
  end

  assign push = i_rst_n && i_push;
  assign pop = i_rst_n && i_pop;
  assign track_push = push && i_track && !tracked_r && !tracked_done_r;
  assign tracked_pop = pop && tracked_r && (ahead_r == '0);

  // Follow the tracked entry to the head
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      shadow_count_r <= '0;
      tracked_r <= 1'b0;
      tracked_done_r <= 1'b0;
      ahead_r <= '0;
    end else begin
      shadow_count_r <= shadow_count_r + COUNT_W'(push) - COUNT_W'(pop);
      if (track_push) begin
        tracked_r <= 1'b1;
        tracked_data_r <= i_wdata;
        ahead_r <= shadow_count_r - COUNT_W'(pop);
      end else if (tracked_pop) begin
        tracked_r <= 1'b0;
        tracked_done_r <= 1'b1;
      end else if (tracked_r && pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  initial started_r = 1'b0;

  // Check the count and the order
  a_count :
  assert property (@(posedge i_clk) !i_rst_n || (count == shadow_count_r));

  a_empty :
  assert property (@(posedge i_clk) !i_rst_n || (empty == (shadow_count_r == '0)));

  a_full :
  assert property (@(posedge i_clk) !i_rst_n || (full == (int'(shadow_count_r) == DEPTH)));

  a_order :
  assert property (@(posedge i_clk) !tracked_pop || (rdata == tracked_data_r));

  a_tracked_inside :
  assert property (@(posedge i_clk) !i_rst_n || !tracked_r || (ahead_r < shadow_count_r));

endmodule
