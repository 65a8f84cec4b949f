// SECDED code construction

package pb_secded_pkg;

  localparam int MAX_DATA_W = 256;
  localparam int MAX_CHECK_W = 10;
  localparam int MAX_PATTERNS = 1 << MAX_CHECK_W;

  typedef logic [MAX_CHECK_W-1:0] column_t;
  typedef column_t [MAX_DATA_W-1:0] matrix_t;

  // Count the check bits of a Hsiao code, which needs at least data_w
  // odd-weight columns of weight 3 and up
  function automatic int pb_secded_check_w(int data_w);
    int check_w;
    check_w = 3;
    while ((1 << (check_w - 1)) - check_w < data_w) begin
      check_w++;
    end
    return check_w;
  endfunction

  // Reserved syndrome for poison. All ones has even weight for an even check
  // width, and for an odd width the top bit is dropped to keep the weight
  // even. An even weight never equals a column, so the word always decodes as
  // uncorrectable.
  // Poison survives one more flip where every data column has weight 3 and
  // the pattern has weight 8 or more, as for 64 data bits on nine check bits.
  // One more flip then leaves a syndrome of weight 5 or more, and two flips of
  // a good word leave one of weight 2 to 6.
  function automatic column_t pb_secded_poison(int check_w);
    column_t pattern;
    pattern = '0;
    for (int row = 0; row < check_w; row++) begin
      pattern[row] = 1'b1;
    end
    if (check_w % 2 == 1) begin
      pattern[check_w-1] = 1'b0;
    end
    return pattern;
  endfunction

  // Data columns of the check matrix. Columns are taken from the lightest odd
  // weight that is not used up (3, then 5, ...). Within a weight, the unused
  // pattern whose rows carry the fewest ones so far wins, ties going to the
  // lower value, which keeps the parity trees balanced. A check width above
  // the least one leaves more columns of weight 3.
  function automatic matrix_t pb_secded_matrix(int data_w, int check_w);
    matrix_t matrix;
    logic [MAX_PATTERNS-1:0] taken;
    int row_ones[MAX_CHECK_W];
    int weight;
    int best;
    int best_score;
    int score;

    matrix = '0;
    taken  = '0;
    for (int row = 0; row < MAX_CHECK_W; row++) begin
      row_ones[row] = 0;
    end
    weight = 3;

    for (int column = 0; column < data_w; column++) begin
      best = -1;
      best_score = 0;
      while (best < 0 && weight <= check_w) begin
        for (int pattern = 1; pattern < (1 << check_w); pattern++) begin
          if (!taken[pattern] && $countones(pattern) == weight) begin
            score = 0;
            for (int row = 0; row < check_w; row++) begin
              if (pattern[row]) begin
                score += row_ones[row];
              end
            end
            if (best < 0 || score < best_score) begin
              best = pattern;
              best_score = score;
            end
          end
        end
        if (best < 0) begin
          weight += 2;
        end
      end

      // Record the winner
      if (best >= 0) begin
        taken[best] = 1'b1;
        matrix[column] = column_t'(best);
        for (int row = 0; row < check_w; row++) begin
          if (best[row]) begin
            row_ones[row]++;
          end
        end
      end
    end
    return matrix;
  endfunction

  // Check a code for weight-3 data columns and a poison weight of 8 or more
  function automatic bit pb_secded_keeps_poison(int data_w, int check_w);
    matrix_t matrix;
    matrix = pb_secded_matrix(data_w, check_w);
    for (int column = 0; column < data_w; column++) begin
      if ($countones(matrix[column]) != 3) begin
        return 1'b0;
      end
    end
    return $countones(pb_secded_poison(check_w)) >= 8;
  endfunction

endpackage
