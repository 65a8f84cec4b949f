// SECDED testbench

// Every decode is compared in full inside the decode task, and callers then read
// only the fields they care about
/* verilator lint_off UNUSEDSIGNAL */

module tb_pb_secded;

  localparam int NUM_CONFIGS = 11;
  localparam int WIDTHS[NUM_CONFIGS] = '{1, 8, 26, 32, 57, 63, 64, 66, 120, 121, 64};
  // Check bits asked of the code, zero for the least, as the tag code takes them
  localparam int CHECK_WIDTHS[NUM_CONFIGS] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 9};
  // Check bits worked out by hand, the least r with 2**(r-1) >= data + r where none are asked
  localparam int EXPECTED_CHECK_W[NUM_CONFIGS] = '{3, 5, 6, 7, 7, 8, 8, 8, 8, 9, 9};
  // Codes whose poison survives one more flip: the data granule code
  localparam bit KEEPS_POISON[NUM_CONFIGS] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1};
  // Random words behind every pair of flips of a code that keeps poison
  localparam int PAIR_WORDS = 16;
  localparam int MAX_W = 128;
  localparam int MAX_C = 16;
  localparam int MAX_REPORTS = 20;

  typedef logic [MAX_W-1:0] word_t;
  typedef logic [MAX_C-1:0] check_t;

  // Outcome of one decode
  typedef struct packed {
    word_t  data;
    check_t syndrome;
    logic   single;
    logic   double_error;
    logic   poison;
  } decode_t;

  int errors;
  int configs_done;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  // Reference construction, from the rule stated for the code. Columns are
  // filled from the lightest odd weight of 3 and up, each time taking the
  // unused pattern whose rows hold the fewest ones so far, ties to the lower
  // value.
  function automatic int reference_check_w(int data_w);
    int odd_patterns;
    for (int check_w = 3; check_w <= MAX_C; check_w++) begin
      // Odd-weight patterns of weight 3 and up
      odd_patterns = 0;
      for (int pattern = 0; pattern < (1 << check_w); pattern++) begin
        if ($countones(pattern) % 2 == 1 && $countones(pattern) >= 3) begin
          odd_patterns++;
        end
      end
      if (odd_patterns >= data_w) begin
        return check_w;
      end
    end
    return -1;
  endfunction

  function automatic void reference_columns(int data_w, int check_w, ref check_t columns[$]);
    check_t candidates[    $];
    int     row_weight[MAX_C];
    int     best;
    int     best_load;
    int     load;
    columns.delete();
    foreach (row_weight[row]) row_weight[row] = 0;
    for (int weight = 3; weight <= check_w && columns.size() < data_w; weight += 2) begin
      candidates.delete();
      for (int pattern = 0; pattern < (1 << check_w); pattern++) begin
        if ($countones(pattern) == weight) begin
          candidates.push_back(check_t'(pattern));
        end
      end
      while (candidates.size() > 0 && columns.size() < data_w) begin
        best = 0;
        best_load = -1;
        foreach (candidates[position]) begin
          load = 0;
          for (int row = 0; row < check_w; row++) begin
            load += candidates[position][row] ? row_weight[row] : 0;
          end
          if (best_load < 0 || load < best_load) begin
            best = position;
            best_load = load;
          end
        end
        columns.push_back(candidates[best]);
        for (int row = 0; row < check_w; row++) begin
          row_weight[row] += candidates[best][row] ? 1 : 0;
        end
        candidates.delete(best);
      end
    end
  endfunction

  // Poison syndrome of all ones, less the top bit for an odd width
  function automatic check_t reference_poison(int check_w);
    check_t pattern;
    pattern = '0;
    for (int row = 0; row < check_w; row++) begin
      pattern[row] = 1'b1;
    end
    if (check_w % 2 == 1) begin
      pattern[check_w-1] = 1'b0;
    end
    return pattern;
  endfunction

  function automatic check_t reference_encode(word_t data, int data_w, ref check_t columns[$]);
    check_t check;
    check = '0;
    for (int column = 0; column < data_w; column++) begin
      if (data[column]) begin
        check ^= columns[column];
      end
    end
    return check;
  endfunction

  function automatic decode_t reference_decode(word_t data, check_t check, int data_w, int check_w,
                                               ref check_t columns[$]);
    decode_t result;
    result.data = data;
    result.syndrome = reference_encode(data, data_w, columns) ^ check;
    result.single = 1'b0;
    result.poison = (result.syndrome == reference_poison(check_w));
    for (int column = 0; column < data_w; column++) begin
      if (result.syndrome == columns[column]) begin
        result.data[column] = ~result.data[column];
        result.single = 1'b1;
      end
    end
    if ($countones(result.syndrome) == 1) begin
      result.single = 1'b1;
    end
    result.double_error = (result.syndrome != '0) && !result.single;
    return result;
  endfunction

  for (genvar config_idx = 0; config_idx < NUM_CONFIGS; config_idx++) begin : g_config
    localparam int W = WIDTHS[config_idx];
    localparam int LEAST_C = pb_secded_pkg::pb_secded_check_w(W);
    localparam int C = (CHECK_WIDTHS[config_idx] > 0) ? CHECK_WIDTHS[config_idx] : LEAST_C;

    logic   [W-1:0] enc_data;
    logic           enc_poison;
    logic   [C-1:0] enc_check;
    logic   [W-1:0] dec_data_in;
    logic   [C-1:0] dec_check_in;
    logic   [W-1:0] dec_data;
    logic   [C-1:0] dec_syndrome;
    logic           dec_single;
    logic           dec_double;
    logic           dec_poison;

    check_t         columns      [$];
    int             miscorrected;
    int             vectors;

    pb_secded_enc #(
        .DATA_W (W),
        .CHECK_W(C)
    ) u_enc (
        .i_data  (enc_data),
        .i_poison(enc_poison),
        .o_check (enc_check)
    );

    pb_secded_dec #(
        .DATA_W (W),
        .CHECK_W(C)
    ) u_dec (
        .i_data(dec_data_in),
        .i_check(dec_check_in),
        .o_data(dec_data),
        .o_syndrome(dec_syndrome),
        .o_single(dec_single),
        .o_double(dec_double),
        .o_poison(dec_poison)
    );

    function automatic word_t random_word();
      return word_t'({$urandom, $urandom, $urandom, $urandom});
    endfunction

    // Encode one word and return its check bits
    task automatic encode(logic [W-1:0] data, logic poison, output logic [C-1:0] check);
      enc_data   = data;
      enc_poison = poison;
      #1;
      check = enc_check;
      if (check !== C'(reference_encode(
              word_t'(data), W, columns
          ) ^ (poison ? reference_poison(
              C
          ) : '0))) begin
        fail($sformatf("width %0d: check %h for data %h poison %b", W, check, data, poison));
      end
    endtask

    // Decode one word and compare every output with the reference decoder
    task automatic decode(logic [W-1:0] data, logic [C-1:0] check, output decode_t result);
      decode_t expected;
      dec_data_in  = data;
      dec_check_in = check;
      #1;
      vectors++;
      expected = reference_decode(word_t'(data), check_t'(check), W, C, columns);
      result.data = word_t'(dec_data);
      result.syndrome = check_t'(dec_syndrome);
      result.single = dec_single;
      result.double_error = dec_double;
      result.poison = dec_poison;
      if (result !== expected) begin
        fail($sformatf(
             "width %0d: decode %h/%h gave data %h syndrome %h s%b d%b p%b, expected %h %h s%b d%b p%b",
             W,
             data,
             check,
             dec_data,
             dec_syndrome,
             dec_single,
             dec_double,
             dec_poison,
             expected.data[W-1:0],
             expected.syndrome[C-1:0],
             expected.single,
             expected.double_error,
             expected.poison
             ));
      end
    endtask

    // Flip one bit of a codeword, data bits first
    function automatic void flip_bit(int position, ref logic [W-1:0] data, ref logic [C-1:0] check);
      if (position < W) begin
        data[position] = ~data[position];
      end else begin
        check[position-W] = ~check[position-W];
      end
    endfunction

    task automatic check_double(logic [W-1:0] data, logic [C-1:0] check, int first, int second);
      logic    [W-1:0] corrupted;
      logic    [C-1:0] corrupted_check;
      decode_t         result;
      corrupted = data;
      corrupted_check = check;
      flip_bit(first, corrupted, corrupted_check);
      flip_bit(second, corrupted, corrupted_check);
      decode(corrupted, corrupted_check, result);
      if (!result.double_error || result.single || result.data[W-1:0] != corrupted) begin
        fail($sformatf("width %0d: double error at %0d,%0d not flagged", W, first, second));
      end
    endtask

    // Check the matrix of a code that keeps poison, then decode a poisoned word
    // with every single flip and a good word with every pair of flips. Each
    // must be uncorrectable, left as read, and not taken for poison.
    task automatic check_keeps_poison();
      logic    [W-1:0] data;
      logic    [W-1:0] corrupted;
      logic    [C-1:0] check;
      logic    [C-1:0] corrupted_check;
      decode_t         result;
      int              row_weight      [C];
      int              poison_decodes;
      int              pair_decodes;
      string           row_text;
      int              lightest;
      int              heaviest;

      // Weight-3 columns, rows within one of each other, and a weight-8 pattern
      foreach (row_weight[row]) row_weight[row] = 0;
      foreach (columns[column]) begin
        if ($countones(columns[column]) != 3) begin
          fail($sformatf("width %0d: column %0d is %b, not of weight 3", W, column, columns[column]
               ));
        end
        for (int row = 0; row < C; row++) begin
          row_weight[row] += columns[column][row] ? 1 : 0;
        end
      end
      row_text = "";
      lightest = W;
      heaviest = 0;
      foreach (row_weight[row]) begin
        row_text = {row_text, $sformatf(" %0d", row_weight[row])};
        lightest = (row_weight[row] < lightest) ? row_weight[row] : lightest;
        heaviest = (row_weight[row] > heaviest) ? row_weight[row] : heaviest;
      end
      if (heaviest - lightest > 1) begin
        fail($sformatf("width %0d: row weights%s are unbalanced", W, row_text));
      end
      if ($countones(reference_poison(C)) != 8) begin
        fail($sformatf("width %0d: poison pattern %b is not of weight 8", W, reference_poison(C)));
      end

      poison_decodes = 0;
      pair_decodes   = 0;
      for (int trial = 0; trial < PAIR_WORDS; trial++) begin
        data = (trial == 0) ? '0 : (trial == 1) ? '1 : W'(random_word());

        // Every single flip of the poisoned word
        encode(data, 1'b1, check);
        for (int position = 0; position < W + C; position++) begin
          corrupted = data;
          corrupted_check = check;
          flip_bit(position, corrupted, corrupted_check);
          decode(corrupted, corrupted_check, result);
          poison_decodes++;
          if (!result.double_error || result.single || result.poison ||
              result.data[W-1:0] != corrupted) begin
            fail($sformatf(
                 "width %0d: poisoned word %h with flip at %0d gave s%b d%b p%b",
                 W,
                 data,
                 position,
                 result.single,
                 result.double_error,
                 result.poison
                 ));
          end
        end

        // Every pair of flips of the good word
        encode(data, 1'b0, check);
        for (int first = 0; first < W + C; first++) begin
          for (int second = first + 1; second < W + C; second++) begin
            corrupted = data;
            corrupted_check = check;
            flip_bit(first, corrupted, corrupted_check);
            flip_bit(second, corrupted, corrupted_check);
            decode(corrupted, corrupted_check, result);
            pair_decodes++;
            if (!result.double_error || result.single || result.poison ||
                result.data[W-1:0] != corrupted) begin
              fail($sformatf(
                   "width %0d: word %h with flips at %0d,%0d gave s%b d%b p%b",
                   W,
                   data,
                   first,
                   second,
                   result.single,
                   result.double_error,
                   result.poison
                   ));
            end
          end
        end
      end
      $display("tb_pb_secded: width %0d on %0d check bits, row weights%s, poison %b", W, C,
               row_text, C'(reference_poison(C)));
      $display(
          "tb_pb_secded: width %0d, %0d poisoned words with one flip and %0d good words with two checked",
          W, poison_decodes, pair_decodes);
    endtask

    initial begin
      logic    [W-1:0] data;
      logic    [W-1:0] corrupted;
      logic    [C-1:0] check;
      logic    [C-1:0] corrupted_check;
      logic    [C-1:0] seen_columns    [$];
      decode_t         result;
      int              first;
      int              second;
      int              third;

      enc_data = '0;
      enc_poison = 1'b0;
      dec_data_in = '0;
      dec_check_in = '0;
      miscorrected = 0;
      vectors = 0;
      #10;

      // Check width against the hand table and the reference count
      if (C != EXPECTED_CHECK_W[config_idx] ||
          (CHECK_WIDTHS[config_idx] == 0 && C != reference_check_w(
              W
          ))) begin
        fail($sformatf("width %0d: %0d check bits, expected %0d", W, C, EXPECTED_CHECK_W[config_idx]
             ));
      end
      reference_columns(W, C, columns);
      if (columns.size() != W) begin
        fail($sformatf("width %0d: reference found only %0d columns", W, columns.size()));
      end

      // Check each column for odd weight of 3 and up, and for repeats
      for (int column = 0; column < W; column++) begin
        encode(W'(1) << column, 1'b0, check);
        if ($countones(check) < 3 || $countones(check) % 2 == 0) begin
          fail($sformatf("width %0d: column %0d is %b", W, column, check));
        end
        foreach (seen_columns[position]) begin
          if (seen_columns[position] == check) begin
            fail($sformatf("width %0d: column %0d repeats column %0d", W, column, position));
          end
        end
        seen_columns.push_back(check);
      end

      // Clean words
      for (int trial = 0; trial < 500; trial++) begin
        data = W'(random_word());
        encode(data, 1'b0, check);
        decode(data, check, result);
        if (result.syndrome != '0 || result.single || result.double_error || result.poison) begin
          fail($sformatf("width %0d: clean word %h flagged", W, data));
        end
      end

      // Every single-bit error, in data and in check bits
      for (int trial = 0; trial < 8; trial++) begin
        data = (trial == 0) ? '0 : (trial == 1) ? '1 : W'(random_word());
        encode(data, 1'b0, check);
        for (int position = 0; position < W + C; position++) begin
          corrupted = data;
          corrupted_check = check;
          flip_bit(position, corrupted, corrupted_check);
          decode(corrupted, corrupted_check, result);
          if (!result.single || result.double_error || result.poison ||
              result.data[W-1:0] != data) begin
            fail($sformatf("width %0d: single error at %0d not corrected", W, position));
          end
        end
      end

      // Double-bit errors, every pair on narrow words and random pairs otherwise
      if (W + C <= 40) begin
        data = W'(random_word());
        encode(data, 1'b0, check);
        for (first = 0; first < W + C; first++) begin
          for (second = first + 1; second < W + C; second++) begin
            check_double(data, check, first, second);
          end
        end
      end else begin
        for (int trial = 0; trial < 3000; trial++) begin
          data = W'(random_word());
          encode(data, 1'b0, check);
          first = $urandom_range(W + C - 1);
          do second = $urandom_range(W + C - 1); while (second == first);
          check_double(data, check, first, second);
        end
      end

      // Poison round trip
      for (int trial = 0; trial < 500; trial++) begin
        data = W'(random_word());
        encode(data, 1'b1, check);
        decode(data, check, result);
        if (!result.poison || !result.double_error || result.single) begin
          fail($sformatf("width %0d: poisoned word %h not reported as poison", W, data));
        end
      end

      // Poison with one more flipped bit must never look clean
      for (int trial = 0; trial < 4; trial++) begin
        data = W'(random_word());
        encode(data, 1'b1, check);
        for (int position = 0; position < W + C; position++) begin
          corrupted = data;
          corrupted_check = check;
          flip_bit(position, corrupted, corrupted_check);
          decode(corrupted, corrupted_check, result);
          if (!result.single && !result.double_error) begin
            fail($sformatf("width %0d: poisoned word with flip at %0d looks clean", W, position));
          end
          miscorrected += result.single ? 1 : 0;
        end
      end

      // Poison across one more flip and good words across two, on every position
      if (pb_secded_pkg::pb_secded_keeps_poison(W, C) != KEEPS_POISON[config_idx]) begin
        fail($sformatf(
             "width %0d on %0d check bits: package says poison kept %b",
             W,
             C,
             pb_secded_pkg::pb_secded_keeps_poison(
                 W, C
             )
             ));
      end
      if (KEEPS_POISON[config_idx]) begin
        check_keeps_poison();
      end

      // Triple errors, compared with the reference only because some alias
      for (int trial = 0; trial < 1000 && W + C >= 3; trial++) begin
        data = W'(random_word());
        encode(data, 1'b0, check);
        first = $urandom_range(W + C - 1);
        do second = $urandom_range(W + C - 1); while (second == first);
        do third = $urandom_range(W + C - 1); while (third == first || third == second);
        corrupted = data;
        corrupted_check = check;
        flip_bit(first, corrupted, corrupted_check);
        flip_bit(second, corrupted, corrupted_check);
        flip_bit(third, corrupted, corrupted_check);
        decode(corrupted, corrupted_check, result);
        if (!result.single && !result.double_error) begin
          fail($sformatf("width %0d: triple error looks clean", W));
        end
      end

      $display(
          "tb_pb_secded: width %0d, %0d check bits, %0d decodes, %0d of %0d poisoned words with one flip decode as correctable",
          W, C, vectors, miscorrected, 4 * (W + C));
      configs_done++;
    end
  end

  initial begin
    errors = 0;
    configs_done = 0;
    $display("tb_pb_secded: %0d data widths", NUM_CONFIGS);
    wait (configs_done == NUM_CONFIGS);
    if (errors == 0) begin
      $display("PASS tb_pb_secded");
      $finish;
    end else begin
      $display("FAIL tb_pb_secded: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #100_000_000;
    $display("FAIL tb_pb_secded: timeout");
    $fatal(1);
  end

endmodule
