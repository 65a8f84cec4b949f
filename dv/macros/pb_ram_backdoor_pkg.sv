// Backdoor access to RAM wrappers by word and bit

package pb_ram_backdoor_pkg;

  import pb_ram_pkg::*;
  import pb_macro_sim_pkg::*;

  // Macro holding a bit of a macro-built wrapper. The wrapper path is the
  // hierarchical name of the pb_ram_1p or pb_ram_1r1w instance.
  function automatic string macro_path(string wrapper, bit one_port, int depth, int width, int word,
                                       int bit_index, output int macro_word, output int macro_bit);
    int shape;
    int macro_depth;
    int macro_width;
    shape = one_port ? pb_ram_1p_shape(depth, width) : pb_ram_1r1w_shape(depth, width);
    macro_depth = one_port ? pb_ram_1p_macro_depth(shape) : pb_ram_1r1w_macro_depth(shape);
    macro_width = one_port ? pb_ram_1p_macro_width(shape) : pb_ram_1r1w_macro_width(shape);
    if (depth * width <= FLOP_MAX_BITS) begin
      $error("pb_ram_backdoor_pkg: %s is built from flops and has no backdoor", wrapper);
    end
    macro_word = word % macro_depth;
    macro_bit  = bit_index % macro_width;
    return $sformatf(
        "%s.g_macro.g_row[%0d].g_column[%0d].g_shape.u_macro",
        wrapper,
        word / macro_depth,
        bit_index / macro_width
    );
  endfunction

  // Flip one stored bit
  function automatic void flip(string wrapper, bit one_port, int depth, int width, int word,
                               int bit_index);
    string path;
    int    macro_word;
    int    macro_bit;
    path = macro_path(wrapper, one_port, depth, width, word, bit_index, macro_word, macro_bit);
    post_request(path, REQUEST_FLIP, macro_word, macro_bit, 1'b0);
  endfunction

  // Hold one stored bit at a value, now and on every later write
  function automatic void stick(string wrapper, bit one_port, int depth, int width, int word,
                                int bit_index, bit value);
    string path;
    int    macro_word;
    int    macro_bit;
    path = macro_path(wrapper, one_port, depth, width, word, bit_index, macro_word, macro_bit);
    post_request(path, REQUEST_STICK, macro_word, macro_bit, value);
  endfunction

  // Release every stuck bit of one word
  function automatic void unstick(string wrapper, bit one_port, int depth, int width, int word);
    string path;
    int    macro_word;
    int    macro_bit;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      path = macro_path(wrapper, one_port, depth, width, word, bit_index, macro_word, macro_bit);
      if (macro_bit == 0) begin
        post_request(path, REQUEST_UNSTICK, macro_word, 0, 1'b0);
      end
    end
  endfunction

endpackage
