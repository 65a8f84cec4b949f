// Round-robin arbiter

module pb_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_any
);

  logic [N-1:0] priority_mask_r;
  logic [N-1:0] priority_mask_nxt;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic         masked_any;

  // Keep the lowest set bit of a vector
  function automatic logic [N-1:0] lowest_bit(logic [N-1:0] value);
    logic [N-1:0] below;
    below[0] = 1'b0;
    for (int i = 1; i < N; i++) begin
      below[i] = below[i-1] | value[i-1];
    end
    return value & ~below;
  endfunction

  // Prefer requests at or above the pointer, then wrap to the lowest
  assign masked_req   = i_req & priority_mask_r;
  assign masked_any   = |masked_req;
  assign masked_grant = lowest_bit(masked_req);
  assign plain_grant  = lowest_bit(i_req);
  assign o_grant      = masked_any ? masked_grant : plain_grant;
  assign o_any        = |i_req;

  // Encode the winner
  always_comb begin
    o_grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = o_grant_idx | IDX_W'(i);
      end
    end
  end

  // Move the pointer past the winner
  always_comb begin
    priority_mask_nxt = priority_mask_r;
    if (i_advance && o_any) begin
      priority_mask_nxt[0] = 1'b0;
      for (int i = 1; i < N; i++) begin
        priority_mask_nxt[i] = priority_mask_nxt[i-1] | o_grant[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_mask_r <= '1;
    end else begin
      priority_mask_r <= priority_mask_nxt;
    end
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) o_any |-> $onehot(
      o_grant
  ))
  else $error("pb_rr_arb: grant %b is not one-hot", o_grant);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) (o_grant & ~i_req) == '0)
  else $error("pb_rr_arb: grant %b outside requests %b", o_grant, i_req);

  a_no_grant_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !o_any |-> o_grant == '0)
  else $error("pb_rr_arb: grant without a request");

  a_advance_with_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_advance |-> o_any)
  else $error("pb_rr_arb: advance without a grant");
`endif

endmodule
