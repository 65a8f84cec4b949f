// RAM macro shapes and tiling

package pb_ram_pkg;

  // Arrays up to this size are built from flops
  localparam int FLOP_MAX_BITS = 4096;

  // One-port fakeram7 shapes
  localparam int NUM_1P_SHAPES = 9;

  // One-read-one-write fakeregfile shapes
  localparam int NUM_1R1W_SHAPES = 3;

  function automatic int pb_ram_1p_macro_depth(int shape);
    case (shape)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int pb_ram_1p_macro_width(int shape);
    case (shape)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int pb_ram_1r1w_macro_depth(int shape);
    case (shape)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int pb_ram_1r1w_macro_width(int shape);
    case (shape)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Pick the shape with the fewest macros, then the fewest unused bits
  function automatic int pick_shape(int depth, int width, int num_shapes, bit one_port);
    int best;
    int best_count;
    int best_waste;
    int macro_depth;
    int macro_width;
    int count;
    int waste;
    best = 0;
    best_count = 0;
    best_waste = 0;
    for (int shape = 0; shape < num_shapes; shape++) begin
      macro_depth = one_port ? pb_ram_1p_macro_depth(shape) : pb_ram_1r1w_macro_depth(shape);
      macro_width = one_port ? pb_ram_1p_macro_width(shape) : pb_ram_1r1w_macro_width(shape);
      count = ceil_div(depth, macro_depth) * ceil_div(width, macro_width);
      waste = count * macro_depth * macro_width - depth * width;
      if (shape == 0 || count < best_count || (count == best_count && waste < best_waste)) begin
        best = shape;
        best_count = count;
        best_waste = waste;
      end
    end
    return best;
  endfunction

  function automatic int pb_ram_1p_shape(int depth, int width);
    return pick_shape(depth, width, NUM_1P_SHAPES, 1'b1);
  endfunction

  function automatic int pb_ram_1r1w_shape(int depth, int width);
    return pick_shape(depth, width, NUM_1R1W_SHAPES, 1'b0);
  endfunction

endpackage
