// RAM wrapper testbench

// Testbench processes update their models with blocking assignments at clock
// edges, every port's checker adds to the shared counters, and word numbers are
// whole integers wider than the addresses
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_pb_ram;

  // One-port arrays, with the macro and count expected for each
  localparam int NUM_1P = 9;
  localparam int DEPTHS_1P[NUM_1P] = '{8192, 4096, 512, 65, 64, 6000, 64, 100, 2};
  localparam int WIDTHS_1P[NUM_1P] = '{288, 288, 256, 64, 80, 39, 64, 33, 5};
  localparam string KINDS_1P[NUM_1P] = '{
      "fakeram7_2048x39",
      "fakeram7_2048x39",
      "fakeram7_256x256",
      "fakeram7_128x64",
      "fakeram7_64x256",
      "fakeram7_2048x39",
      "",
      "",
      ""
  };
  localparam int COUNTS_1P[NUM_1P] = '{32, 16, 2, 1, 1, 3, 0, 0, 0};

  // One-read-one-write arrays
  localparam int NUM_1R1W = 8;
  localparam int DEPTHS_1R1W[NUM_1R1W] = '{512, 256, 32, 70, 40, 300, 16, 40};
  localparam int WIDTHS_1R1W[NUM_1R1W] = '{1136, 1184, 512, 70, 200, 64, 40, 50};
  localparam string KINDS_1R1W[NUM_1R1W] = '{
      "fakeregfile_128x64",
      "fakeregfile_128x64",
      "fakeregfile_64x64",
      "fakeregfile_128x64",
      "fakeregfile_64x64",
      "fakeregfile_128x64",
      "",
      ""
  };
  localparam int COUNTS_1R1W[NUM_1R1W] = '{72, 38, 8, 2, 4, 3, 0, 0};

  localparam int NUM_HOT = 48;
  localparam int MAX_REPORTS = 20;

  logic clk;
  logic rst_n;
  bit   traffic;
  bit   seeded;
  int   errors;
  int   reads_checked;
  bit   backdoor_start;
  bit   directed;
  int   backdoor_done;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  // Addresses that cross macro rows and ends, and a few random ones
  function automatic void pick_addresses(int depth, ref int addresses[$]);
    addresses.delete();
    addresses.push_back(0);
    addresses.push_back(1);
    addresses.push_back(depth - 1);
    addresses.push_back(depth - 2);
    for (int boundary = 32; boundary < depth; boundary *= 2) begin
      addresses.push_back(boundary - 1);
      addresses.push_back(boundary);
      if (boundary * 3 / 2 < depth) begin
        addresses.push_back(boundary * 3 / 2);
      end
    end
    while (addresses.size() < NUM_HOT) begin
      addresses.push_back($urandom_range(depth - 1));
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_idx = 0; config_idx < NUM_1P; config_idx++) begin : g_one_port
    localparam int DEPTH = DEPTHS_1P[config_idx];
    localparam int WIDTH = WIDTHS_1P[config_idx];
    localparam int ADDR_W = $clog2(DEPTH);
    localparam string DUT_PATH = $sformatf("tb_pb_ram.g_one_port[%0d].u_dut", config_idx);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;

    logic [ WIDTH-1:0] model         [int];
    int                hot           [$];
    bit                read_pending;
    bit                read_known;
    int                read_addr;
    logic [ WIDTH-1:0] read_expected;

    pb_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_en(en),
        .i_we(we),
        .i_addr(addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    // Note reads and apply writes at the edge the array takes them
    always @(posedge clk) begin
      read_pending = en && !we;
      if (en && !we) begin
        read_addr = int'(addr);
        read_known = model.exists(read_addr);
        read_expected = read_known ? model[read_addr] : 'x;
      end
      if (en && we) begin
        model[int'(addr)] = wdata;
      end
    end

    // Check the last read, then drive the next access
    always @(negedge clk) begin
      if (read_pending) begin
        if (read_known) begin
          reads_checked++;
          if (rdata !== read_expected) begin
            fail($sformatf(
                 "1p %0dx%0d: read %0d gave %h, expected %h",
                 DEPTH,
                 WIDTH,
                 read_addr,
                 rdata,
                 read_expected
                 ));
          end
        end else if (seeded && COUNTS_1P[config_idx] > 0 && $isunknown(rdata)) begin
          fail($sformatf(
               "1p %0dx%0d: unwritten word %0d is unknown after a seeded fill",
               DEPTH,
               WIDTH,
               read_addr
               ));
        end
      end

      // Leave the port to a directed sequence
      if (!directed && !traffic) begin
        en = 1'b0;
        we = 1'b0;
      end else if (!directed) begin
        case ($urandom_range(
            9
        ))
          0, 1: begin
            en = 1'b0;
            we = 1'b0;
          end
          2, 3, 4, 5: begin
            en = 1'b1;
            we = 1'b1;
          end
          default: begin
            en = 1'b1;
            we = 1'b0;
          end
        endcase
        addr = ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
        wdata = WIDTH'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
      end
    end

    // Run one access through the port, outside random traffic
    task automatic access (bit write, int word, logic [WIDTH-1:0] data);
      @(negedge clk);
      en    = 1'b1;
      we    = write;
      addr  = ADDR_W'(word);
      wdata = data;
      @(negedge clk);
      en = 1'b0;
      we = 1'b0;
    endtask

    initial begin
      pick_addresses(DEPTH, hot);
      en = 1'b0;
      we = 1'b0;
      #1;
      if (pb_macro_sim_pkg::count_instances(
              KINDS_1P[config_idx], $sformatf("%m.")
          ) != COUNTS_1P[config_idx]) begin
        fail($sformatf(
             "1p %0dx%0d: %0d %s macros, expected %0d",
             DEPTH,
             WIDTH,
             pb_macro_sim_pkg::count_instances(
                 KINDS_1P[config_idx], $sformatf("%m.")
             ),
             KINDS_1P[config_idx],
             COUNTS_1P[config_idx]
             ));
      end
    end

    // Backdoor checks, run by the main sequence with traffic stopped
    if (COUNTS_1P[config_idx] > 0) begin : g_backdoor
      initial begin
        int               word;
        int               bit_index;
        int               first_bit;
        int               second_bit;
        logic [WIDTH-1:0] data;

        wait (backdoor_start);

        // Inject through the wrapper, then read through the port
        for (int trial = 0; trial < 8; trial++) begin
          word = hot[$urandom_range(NUM_HOT-1)];
          data = WIDTH'({
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom
          });
          access (1'b1, word, data);
          first_bit  = $urandom_range(WIDTH - 1);
          second_bit = $urandom_range(WIDTH - 1);
          pb_ram_backdoor_pkg::flip(DUT_PATH, 1'b1, DEPTH, WIDTH, word, first_bit);
          pb_ram_backdoor_pkg::flip(DUT_PATH, 1'b1, DEPTH, WIDTH, word, second_bit);
          model[word] = data;
          model[word][first_bit] = ~model[word][first_bit];
          model[word][second_bit] = ~model[word][second_bit];
          access (1'b0, word, '0);
        end

        // Hold a bit through a write, then release it
        word = hot[$urandom_range(NUM_HOT-1)];
        bit_index = $urandom_range(WIDTH - 1);
        data = WIDTH'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
        pb_ram_backdoor_pkg::stick(DUT_PATH, 1'b1, DEPTH, WIDTH, word, bit_index, ~data[bit_index]);
        access (1'b1, word, data);
        model[word] = data;
        model[word][bit_index] = ~data[bit_index];
        access (1'b0, word, '0);
        pb_ram_backdoor_pkg::unstick(DUT_PATH, 1'b1, DEPTH, WIDTH, word);
        access (1'b1, word, data);
        model[word] = data;
        access (1'b0, word, '0);

        // Reach the first macro by its documented path
        word = 0;
        access (1'b1, word, '0);
        u_dut.g_macro.g_row[0].g_column[0].g_shape.u_macro.inject(0, 1);
        model[word] = WIDTH'(1);
        access (1'b0, word, '0);
        backdoor_done++;
      end
    end
  end

  for (genvar config_idx = 0; config_idx < NUM_1R1W; config_idx++) begin : g_two_port
    localparam int DEPTH = DEPTHS_1R1W[config_idx];
    localparam int WIDTH = WIDTHS_1R1W[config_idx];
    localparam int ADDR_W = $clog2(DEPTH);
    localparam string DUT_PATH = $sformatf("tb_pb_ram.g_two_port[%0d].u_dut", config_idx);

    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic [ WIDTH-1:0] rd_data;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;

    logic [ WIDTH-1:0] model         [int];
    int                hot           [$];
    bit                read_pending;
    bit                read_known;
    int                read_addr;
    logic [ WIDTH-1:0] read_expected;
    int                collisions;

    pb_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_rd_en(rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data),
        .i_wr_en(wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
    );

    // A read takes the word as it was before a write at the same edge
    always @(posedge clk) begin
      read_pending = rd_en;
      if (rd_en) begin
        read_addr = int'(rd_addr);
        read_known = model.exists(read_addr);
        read_expected = read_known ? model[read_addr] : 'x;
        if (wr_en && wr_addr == rd_addr) begin
          collisions++;
        end
      end
      if (wr_en) begin
        model[int'(wr_addr)] = wr_data;
      end
    end

    always @(negedge clk) begin
      if (read_pending) begin
        if (read_known) begin
          reads_checked++;
          if (rd_data !== read_expected) begin
            fail($sformatf(
                 "1r1w %0dx%0d: read %0d gave %h, expected %h",
                 DEPTH,
                 WIDTH,
                 read_addr,
                 rd_data,
                 read_expected
                 ));
          end
        end else if (seeded && COUNTS_1R1W[config_idx] > 0 && $isunknown(rd_data)) begin
          fail($sformatf(
               "1r1w %0dx%0d: unwritten word %0d is unknown after a seeded fill",
               DEPTH,
               WIDTH,
               read_addr
               ));
        end
      end

      if (!directed) begin
        rd_en   = traffic && ($urandom_range(99) < 60);
        wr_en   = traffic && ($urandom_range(99) < 60);
        rd_addr = ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
        wr_addr = ($urandom_range(99) < 25) ? rd_addr : ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
        for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
          wr_data[chunk+:32] = $urandom;
        end
      end
    end

    task automatic write_word(int word, logic [WIDTH-1:0] data);
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(word);
      wr_data = data;
      @(negedge clk);
      wr_en = 1'b0;
    endtask

    task automatic read_word(int word);
      @(negedge clk);
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(word);
      @(negedge clk);
      rd_en = 1'b0;
    endtask

    initial begin
      pick_addresses(DEPTH, hot);
      rd_en = 1'b0;
      wr_en = 1'b0;
      collisions = 0;
      #1;
      if (pb_macro_sim_pkg::count_instances(
              KINDS_1R1W[config_idx], $sformatf("%m.")
          ) != COUNTS_1R1W[config_idx]) begin
        fail($sformatf(
             "1r1w %0dx%0d: %0d %s macros, expected %0d",
             DEPTH,
             WIDTH,
             pb_macro_sim_pkg::count_instances(
                 KINDS_1R1W[config_idx], $sformatf("%m.")
             ),
             KINDS_1R1W[config_idx],
             COUNTS_1R1W[config_idx]
             ));
      end
    end

    if (COUNTS_1R1W[config_idx] > 0) begin : g_backdoor
      initial begin
        int               word;
        int               bit_index;
        int               first_bit;
        int               second_bit;
        logic [WIDTH-1:0] data;

        wait (backdoor_start);

        // Inject through the wrapper, then read through the port
        for (int trial = 0; trial < 8; trial++) begin
          word = hot[$urandom_range(NUM_HOT-1)];
          for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
            data[chunk+:32] = $urandom;
          end
          write_word(word, data);
          first_bit  = $urandom_range(WIDTH - 1);
          second_bit = $urandom_range(WIDTH - 1);
          pb_ram_backdoor_pkg::flip(DUT_PATH, 1'b0, DEPTH, WIDTH, word, first_bit);
          pb_ram_backdoor_pkg::flip(DUT_PATH, 1'b0, DEPTH, WIDTH, word, second_bit);
          model[word] = data;
          model[word][first_bit] = ~model[word][first_bit];
          model[word][second_bit] = ~model[word][second_bit];
          read_word(word);
        end

        // Hold a bit through a write, then release it
        word = hot[$urandom_range(NUM_HOT-1)];
        bit_index = $urandom_range(WIDTH - 1);
        for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
          data[chunk+:32] = $urandom;
        end
        pb_ram_backdoor_pkg::stick(DUT_PATH, 1'b0, DEPTH, WIDTH, word, bit_index, ~data[bit_index]);
        write_word(word, data);
        model[word] = data;
        model[word][bit_index] = ~data[bit_index];
        read_word(word);
        pb_ram_backdoor_pkg::unstick(DUT_PATH, 1'b0, DEPTH, WIDTH, word);
        write_word(word, data);
        model[word] = data;
        read_word(word);

        // Reach the first macro by its documented path
        write_word(0, '0);
        u_dut.g_macro.g_row[0].g_column[0].g_shape.u_macro.inject(0, 1);
        model[0] = WIDTH'(1);
        read_word(0);
        backdoor_done++;
      end
    end
  end

  task automatic run_traffic(string name, int cycles);
    $display("tb_pb_ram: %s, %0d cycles", name, cycles);
    traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    traffic = 1'b0;
    @(negedge clk);
  endtask

  // Reset with the ports idle, keeping the contents
  task automatic reset_pulse(int cycles);
    $display("tb_pb_ram: reset for %0d cycles", cycles);
    @(negedge clk);
    traffic = 1'b0;
    rst_n   = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n   = 1'b1;
    traffic = 1'b1;
  endtask

  initial begin
    longint unsigned seed;
    rst_n = 1'b0;
    traffic = 1'b0;
    errors = 0;
    reads_checked = 0;
    backdoor_start = 1'b0;
    backdoor_done = 0;
    directed = 1'b0;
    seeded = pb_macro_sim_pkg::fill_seed(seed);
    if (seeded) begin
      $display("tb_pb_ram: macros filled from seed %0d", seed);
    end else begin
      $display("tb_pb_ram: no +pb_ram_seed, unwritten words are not checked");
    end

    repeat (3) @(posedge clk);
    reset_pulse(1);
    run_traffic("random", 3000);
    reset_pulse(2);
    run_traffic("random after reset", 2000);

    $display("tb_pb_ram: backdoor flip and stick");
    directed = 1'b1;
    backdoor_start = 1'b1;
    wait (backdoor_done == 12);
    @(negedge clk);
    directed = 1'b0;
    run_traffic("random after backdoor", 1000);

    $display("tb_pb_ram: %0d reads checked, same-word read and write %0d times on 512x1136",
             reads_checked, g_two_port[0].collisions);
    if (reads_checked < 20000 || g_two_port[0].collisions < 50) begin
      fail("too little traffic");
    end
    if (errors == 0) begin
      $display("PASS tb_pb_ram");
      $finish;
    end else begin
      $display("FAIL tb_pb_ram: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #10_000_000;
    $display("FAIL tb_pb_ram: timeout");
    $fatal(1);
  end

endmodule
