// Synchronous FIFO

module pb_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // Advance pointers, wrapping at DEPTH
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (i_push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (i_pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end
    if (i_push && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (i_pop && !i_push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Store entries
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_wdata;
    end
  end

  assign o_rdata = mem_r[rd_ptr_r];
  assign o_full  = (count_r == FULL_COUNT);
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

  // Parameter checks
  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_size
    $error("pb_fifo: DEPTH %0d and WIDTH %0d must be at least 1", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Distance from the read pointer to the write pointer
  function automatic int pointer_distance(int wr_ptr, int rd_ptr);
    return (wr_ptr >= rd_ptr) ? wr_ptr - rd_ptr : wr_ptr + DEPTH - rd_ptr;
  endfunction

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_push |-> !o_full)
  else $error("pb_fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_pop |-> !o_empty)
  else $error("pb_fifo: pop while empty");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(count_r) <= DEPTH)
  else $error("pb_fifo: count %0d above DEPTH %0d", count_r, DEPTH);

  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) pointer_distance(
      int'(wr_ptr_r), int'(rd_ptr_r)
  ) == ((count_r == FULL_COUNT) ? 0 : int'(count_r)))
  else $error("pb_fifo: pointers disagree with count %0d", count_r);

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(wr_ptr_r) < DEPTH && int'(rd_ptr_r) < DEPTH)
  else $error("pb_fifo: pointer past DEPTH");
`endif

endmodule
