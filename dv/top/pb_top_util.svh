// Shared helpers of the top-level testbench

typedef class pb_top_core;
typedef class pb_top_fabric;
typedef class pb_top_stream_ref;

// L1-D states of a core model
typedef enum {
  MESI_I,
  MESI_S,
  MESI_E,
  MESI_M
} pb_top_mesi_e;

// Operations a core model can be asked to run
typedef enum {
  OP_LOAD,
  OP_STORE,
  OP_CBO_CLEAN,
  OP_CBO_FLUSH,
  OP_CBO_INVAL,
  OP_EVICT,
  OP_FETCH,
  OP_NEXT_LINE
} pb_top_op_e;

// Step a 64-bit mixer, so that every line starts from its own value
function automatic longint unsigned pb_top_mix(longint unsigned value);
  longint unsigned z;
  z = value + 64'h9e37_79b9_7f4a_7c15;
  z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
  z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
  return z ^ (z >> 31);
endfunction

// Memory contents of a line before anyone writes it
function automatic pb_line_t pb_top_initial_line(longint unsigned seed, pb_line_addr_t addr);
  pb_line_t line;
  line.poison = '0;
  for (int granule = 0; granule < GRANULES_PER_LINE; granule++) begin
    line.data[granule*GRANULE_W+:GRANULE_W] =
        pb_top_mix(seed ^ (longint'(addr) << 3) ^ longint'(granule));
  end
  return line;
endfunction

// A line of fresh random data
function automatic pb_line_t pb_top_random_line();
  pb_line_t line;
  line.poison = '0;
  for (int granule = 0; granule < GRANULES_PER_LINE; granule++) begin
    line.data[granule*GRANULE_W+:GRANULE_W] = {$urandom(), $urandom()};
  end
  return line;
endfunction

// Beat b of a line
function automatic pb_beat_data_t pb_top_beat_data(pb_line_t line, int beat);
  return line.data[beat*BEAT_W+:BEAT_W];
endfunction

function automatic pb_beat_poison_t pb_top_beat_poison(pb_line_t line, int beat);
  return line.poison[beat*GRANULES_PER_BEAT+:GRANULES_PER_BEAT];
endfunction

// Put one beat into a line
function automatic void pb_top_set_beat(ref pb_line_t line, input int beat,
                                        input pb_beat_data_t data, input pb_beat_poison_t poison);
  line.data[beat*BEAT_W+:BEAT_W] = data;
  line.poison[beat*GRANULES_PER_BEAT+:GRANULES_PER_BEAT] = poison;
endfunction

// Compare a seen line with the expected one. Poisoned granules carry no
// data, and extra poison is accepted only where an error was injected.
function automatic bit pb_top_line_matches(pb_line_t expected, pb_line_t seen, bit tolerate_poison);
  for (int granule = 0; granule < GRANULES_PER_LINE; granule++) begin
    if (tolerate_poison) begin
      if (expected.poison[granule] || seen.poison[granule]) continue;
    end else begin
      if (expected.poison[granule] != seen.poison[granule]) return 1'b0;
      if (expected.poison[granule]) continue;
    end
    if (expected.data[granule*GRANULE_W+:GRANULE_W] != seen.data[granule*GRANULE_W+:GRANULE_W]) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Describe the first granule that differs
function automatic string pb_top_line_diff(pb_line_t expected, pb_line_t seen);
  for (int granule = 0; granule < GRANULES_PER_LINE; granule++) begin
    if (expected.poison[granule] != seen.poison[granule]
        || (!expected.poison[granule]
        && expected.data[granule*GRANULE_W+:GRANULE_W] != seen.data[granule*GRANULE_W+:GRANULE_W])) begin
      return $sformatf(
          "granule %0d expected %016h%s, seen %016h%s",
          granule,
          expected.data[granule*GRANULE_W+:GRANULE_W],
          expected.poison[granule] ? " poisoned" : "",
          seen.data[granule*GRANULE_W+:GRANULE_W],
          seen.poison[granule] ? " poisoned" : ""
      );
    end
  end
  return "no granule differs";
endfunction

// Line address some lines past a base
function automatic pb_line_addr_t pb_top_addr(pb_line_addr_t base, int offset);
  return base + pb_line_addr_t'(offset);
endfunction

// Line address with the same bank and set as base and another tag
function automatic pb_line_addr_t pb_top_same_set(pb_line_addr_t base, int tag_step);
  return base + pb_line_addr_t'(tag_step) * pb_line_addr_t'(NUM_BANKS * SETS_PER_BANK);
endfunction

// Line address of one bank and set
function automatic pb_line_addr_t pb_top_line_at(int tag, int set, int bank);
  return pb_line_addr_t'(tag) * pb_line_addr_t'(NUM_BANKS * SETS_PER_BANK)
      + pb_line_addr_t'(set) * pb_line_addr_t'(NUM_BANKS) + pb_line_addr_t'(bank);
endfunction
