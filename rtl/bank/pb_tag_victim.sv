// SRRIP victim choice

module pb_tag_victim
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input  pb_tag_row_t               i_row,
    input  pb_way_mask_t              i_eligible,
    output logic                      o_valid,
    output pb_way_t                   o_way,
    output logic         [RRIP_W-1:0] o_rrip    [NUM_WAYS]
);

  pb_way_mask_t invalid;
  pb_way_mask_t distant[1<<RRIP_W];
  pb_way_t first_invalid;
  pb_way_t first_distant[1<<RRIP_W];
  logic [RRIP_W-1:0] top;
  logic [RRIP_W-1:0] age;

  // Number of the lowest way set in a mask, or 0 when none is. Each way looks at
  // all the ways below it at once, so that the choice is no chain across the row.
  function automatic pb_way_t lowest(pb_way_mask_t mask);
    pb_way_t number;
    number = '0;
    for (int way = 1; way < NUM_WAYS; way++) begin
      if (mask[way] && ((mask & ((pb_way_mask_t'(1) << way) - 1'b1)) == '0)) begin
        number = number | pb_way_t'(way);
      end
    end
    return number;
  endfunction

  // Sort the eligible ways by state and RRIP value
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      invalid[way] = i_eligible[way] && (i_row[way].state == TS_I);
    end
    for (int value = 0; value < (1 << RRIP_W); value++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        distant[value][way] = i_eligible[way] && (int'(i_row[way].rrip) == value);
      end
    end
  end

  // Find the largest RRIP value among the eligible ways
  always_comb begin
    top = '0;
    for (int value = 1; value < (1 << RRIP_W); value++) begin
      if (distant[value] != '0) begin
        top = RRIP_W'($unsigned(value));
      end
    end
    age = RRIP_DISTANT - top;
  end

  // Prefer an invalid way, else the first way at the largest value. The first
  // way of every value is found side by side, and the largest value picks last.
  always_comb begin
    first_invalid = lowest(invalid);
    for (int value = 0; value < (1 << RRIP_W); value++) begin
      first_distant[value] = lowest(distant[value]);
    end
    o_way = first_distant[0];
    for (int value = 1; value < (1 << RRIP_W); value++) begin
      if (distant[value] != '0) begin
        o_way = first_distant[value];
      end
    end
    if (invalid != '0) begin
      o_way = first_invalid;
    end
  end

  assign o_valid = (i_eligible != '0);

  // Age every valid way so that the victim reads as distant
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (invalid != '0 || i_row[way].state == TS_I) begin
        o_rrip[way] = i_row[way].rrip;
      end else if (int'(i_row[way].rrip) + int'(age) > int'(RRIP_DISTANT)) begin
        o_rrip[way] = RRIP_DISTANT;
      end else begin
        o_rrip[way] = i_row[way].rrip + age;
      end
    end
  end

endmodule
