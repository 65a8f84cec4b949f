// SECDED decoder

module pb_secded_dec
  import pb_secded_pkg::*;
#(
    parameter int DATA_W  = 64,
    parameter int CHECK_W = pb_secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic [CHECK_W-1:0] o_syndrome,
    output logic               o_single,
    output logic               o_double,
    output logic               o_poison
);

  localparam int MIN_CHECK_W = pb_secded_check_w(DATA_W);
  localparam matrix_t MATRIX = pb_secded_matrix(DATA_W, CHECK_W);
  localparam logic [CHECK_W-1:0] POISON = CHECK_W'(pb_secded_poison(CHECK_W));

  function automatic logic [CHECK_W-1:0][DATA_W-1:0] row_masks();
    logic [CHECK_W-1:0][DATA_W-1:0] masks;
    for (int row = 0; row < CHECK_W; row++) begin
      for (int column = 0; column < DATA_W; column++) begin
        masks[row][column] = MATRIX[column][row];
      end
    end
    return masks;
  endfunction

  localparam logic [CHECK_W-1:0][DATA_W-1:0] ROW_MASK = row_masks();

  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic               check_bit_error;

  // Recompute parity against the stored check bits
  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      syndrome[row] = ^(i_data & ROW_MASK[row]) ^ i_check[row];
    end
  end

  // Match the syndrome to one data column
  always_comb begin
    for (int column = 0; column < DATA_W; column++) begin
      flip[column] = (syndrome == MATRIX[column][CHECK_W-1:0]);
    end
  end

  // A one-hot syndrome is a flipped check bit
  assign check_bit_error = $onehot(syndrome);

  // Correct and classify
  assign o_data = i_data ^ flip;
  assign o_syndrome = syndrome;
  assign o_single = (|flip) | check_bit_error;
  assign o_double = (syndrome != '0) & ~o_single;
  assign o_poison = (syndrome == POISON);

  // Parameter checks
  if (DATA_W < 1 || DATA_W > MAX_DATA_W) begin : g_bad_width
    $error("pb_secded_dec: DATA_W %0d is outside 1..%0d", DATA_W, MAX_DATA_W);
  end
  if (CHECK_W < MIN_CHECK_W || CHECK_W > MAX_CHECK_W) begin : g_bad_check
    $error("pb_secded_dec: CHECK_W %0d is outside %0d..%0d", CHECK_W, MIN_CHECK_W, MAX_CHECK_W);
  end

`ifndef SYNTHESIS
  // Decode invariants
  always_comb begin
    if (!$isunknown({i_data, i_check})) begin
      a_one_flip :
      assert ($onehot0(flip))
      else $error("pb_secded_dec: syndrome matched more than one column");
      a_poison_uncorrectable :
      assert (!o_poison || (o_double && !o_single))
      else $error("pb_secded_dec: poison decoded as correctable");
    end
  end
`endif

endmodule
