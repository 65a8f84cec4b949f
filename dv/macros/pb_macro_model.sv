// Behavioral RAM macro

module pb_macro_model #(
    parameter  int    DEPTH  = 64,
    parameter  int    WIDTH  = 32,
    parameter  string KIND   = "fakeram7",
    localparam int    ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_rd_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask
);

  // Keep one copy of the model code for all instances
  /* verilator no_inline_module */

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] stuck_mask[DEPTH];
  logic [WIDTH-1:0] stuck_value[DEPTH];

  // Testbench helpers take whole integers and wide scratch words, so parts of
  // their arguments go unused
  /* verilator lint_off UNUSEDSIGNAL */

  // Force the stuck bits of one word
  function automatic logic [WIDTH-1:0] apply_stuck(int addr, logic [WIDTH-1:0] data);
    return (data & ~stuck_mask[addr]) | (stuck_value[addr] & stuck_mask[addr]);
  endfunction

  // XOR bits into a stored word
  function automatic void inject(int addr, logic [WIDTH-1:0] bit_mask);
    mem[addr] = apply_stuck(addr, mem[addr] ^ bit_mask);
  endfunction

  // Hold one bit of a word at a value, now and on every later write
  function automatic void stick(int addr, int bit_index, bit value);
    stuck_mask[addr][bit_index] = 1'b1;
    stuck_value[addr][bit_index] = value;
    mem[addr] = apply_stuck(addr, mem[addr]);
  endfunction

  // Release the stuck bits of one word
  function automatic void unstick(int addr);
    stuck_mask[addr] = '0;
  endfunction

  function automatic logic [WIDTH-1:0] peek(int addr);
    return mem[addr];
  endfunction

  // Fill every word from a generator seeded by the instance path
  function automatic void fill_random(longint unsigned seed);
    longint unsigned state;
    logic [WIDTH+63:0] word;
    state = pb_macro_sim_pkg::instance_seed(seed, $sformatf("%m"));
    for (int addr = 0; addr < DEPTH; addr++) begin
      word = '0;
      for (int chunk = 0; chunk < WIDTH; chunk += 64) begin
        word[chunk+:64] = pb_macro_sim_pkg::next_random(state);
      end
      mem[addr] = apply_stuck(addr, word[WIDTH-1:0]);
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Serve the backdoor requests addressed to this macro
  string macro_path;
  int    served;

  always @(pb_macro_sim_pkg::request_count) begin
    pb_macro_sim_pkg::request_t request;
    while (served < pb_macro_sim_pkg::request_count) begin
      request = pb_macro_sim_pkg::requests[served];
      if (request.path == macro_path) begin
        case (request.kind)
          pb_macro_sim_pkg::REQUEST_FLIP: begin
            inject(request.word, WIDTH'(1) << request.bit_index);
          end
          pb_macro_sim_pkg::REQUEST_STICK: begin
            stick(request.word, request.bit_index, request.value);
          end
          default: begin
            unstick(request.word);
          end
        endcase
      end
      served++;
    end
  end

  // Register and fill at time 0
  longint unsigned seed;

  initial begin
    // The request path names the macro, one level up
    macro_path = $sformatf("%m");
    macro_path = macro_path.substr(0, macro_path.len() - 9);
    pb_macro_sim_pkg::register_instance(KIND, $sformatf("%m"));
    for (int addr = 0; addr < DEPTH; addr++) begin
      stuck_mask[addr]  = '0;
      stuck_value[addr] = '0;
    end
    if (pb_macro_sim_pkg::fill_seed(seed)) begin
      fill_random(seed);
    end
  end

  // Read port. A write to the same word at the same edge lands after the read,
  // so the read returns the old word.
  always @(posedge i_rd_clk) begin
    if ($isunknown(i_rd_en) || (i_rd_en && $isunknown(i_rd_addr))) begin
      $warning("%m: unknown read enable or address");
      o_rd_data <= 'x;
    end else if (i_rd_en) begin
      o_rd_data <= mem[i_rd_addr];
    end
  end

  // Write port, bit-masked
  always @(posedge i_wr_clk) begin
    if ($isunknown(i_wr_en) || (i_wr_en && $isunknown(i_wr_addr))) begin
      $warning("%m: unknown write enable or address");
    end else if (i_wr_en) begin
      mem[i_wr_addr] <=
          apply_stuck(int'(i_wr_addr), (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask));
    end
  end

endmodule
