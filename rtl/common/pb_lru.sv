// True LRU with an age matrix

module pb_lru #(
    parameter  int N     = 32,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_touch,
    input  logic [IDX_W-1:0] i_touch_idx,
    input  logic [    N-1:0] i_eligible,
    output logic [    N-1:0] o_victim,
    output logic [IDX_W-1:0] o_victim_idx,
    output logic             o_victim_valid
);

  // older[i][j] is set when entry i was used before entry j. Only the pairs
  // with i < j are stored, and the lower half is their complement.
  logic [N-1:0] older[N];
  logic [N-1:0] touch_onehot;
  logic [N-1:0] self_mask;

  // Decode the touched entry
  always_comb begin
    touch_onehot = '0;
    for (int unsigned i = 0; i < N; i++) begin
      touch_onehot[i] = i_touch && (i_touch_idx == IDX_W'(i));
    end
  end

  // Hold one ordering flop per pair
  for (genvar row = 0; row < N; row++) begin : g_row
    for (genvar column = 0; column < N; column++) begin : g_column
      if (row < column) begin : g_pair
        logic older_r;
        logic older_nxt;

        // Order the pair by the latest touch
        always_comb begin
          older_nxt = older_r;
          if (touch_onehot[row]) begin
            older_nxt = 1'b0;
          end else if (touch_onehot[column]) begin
            older_nxt = 1'b1;
          end
        end

        // Reset to entry 0 least recently used
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            older_r <= 1'b1;
          end else begin
            older_r <= older_nxt;
          end
        end

        assign older[row][column] = older_r;
      end else if (row > column) begin : g_mirror
        assign older[row][column] = ~g_row[column].g_column[row].g_pair.older_r;
      end else begin : g_self
        assign older[row][column] = 1'b0;
      end
    end
  end

  // Pick the eligible entry older than every other eligible entry
  always_comb begin
    for (int i = 0; i < N; i++) begin
      self_mask = '0;
      self_mask[i] = 1'b1;
      o_victim[i] = i_eligible[i] && ((older[i] | ~i_eligible | self_mask) == '1);
    end
  end

  // Encode the victim
  always_comb begin
    o_victim_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (o_victim[i]) begin
        o_victim_idx = o_victim_idx | IDX_W'(i);
      end
    end
  end

  assign o_victim_valid = |i_eligible;

  // Parameter checks
  if (N < 2) begin : g_bad_size
    $error("pb_lru: N %0d must be at least 2", N);
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Check that the ranks form a strict total order
  function automatic logic ranks_distinct();
    logic [N-1:0] seen;
    int rank;
    seen = '0;
    for (int i = 0; i < N; i++) begin
      rank = $countones(older[i]);
      seen[N-1-rank] = 1'b1;
    end
    return seen == '1;
  endfunction

  a_touch_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_touch |-> int'(i_touch_idx) < N)
  else $error("pb_lru: touch index %0d out of range", i_touch_idx);

  a_victim_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) o_victim_valid == $onehot(
      o_victim
  ) && (o_victim & ~i_eligible) == '0)
  else $error("pb_lru: victim %b for eligible %b", o_victim, i_eligible);

  a_total_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) ranks_distinct())
  else $error("pb_lru: age matrix is not a total order");
`endif

endmodule
