// SECDED encoder

module pb_secded_enc
  import pb_secded_pkg::*;
#(
    parameter int DATA_W  = 64,
    parameter int CHECK_W = pb_secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic               i_poison,
    output logic [CHECK_W-1:0] o_check
);

  localparam int MIN_CHECK_W = pb_secded_check_w(DATA_W);
  localparam matrix_t MATRIX = pb_secded_matrix(DATA_W, CHECK_W);
  localparam logic [CHECK_W-1:0] POISON = CHECK_W'(pb_secded_poison(CHECK_W));

  // Gather the data bits that feed each check bit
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

  logic [CHECK_W-1:0] parity;

  // Compute parity rows
  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      parity[row] = ^(i_data & ROW_MASK[row]);
    end
  end

  // Mark poison with the reserved pattern
  assign o_check = parity ^ (i_poison ? POISON : '0);

  // Parameter checks
  if (DATA_W < 1 || DATA_W > MAX_DATA_W) begin : g_bad_width
    $error("pb_secded_enc: DATA_W %0d is outside 1..%0d", DATA_W, MAX_DATA_W);
  end
  if (CHECK_W < MIN_CHECK_W || CHECK_W > MAX_CHECK_W) begin : g_bad_check
    $error("pb_secded_enc: CHECK_W %0d is outside %0d..%0d", CHECK_W, MIN_CHECK_W, MAX_CHECK_W);
  end

endmodule
