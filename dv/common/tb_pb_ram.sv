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

  // Arrays with held addresses, a flop build and a macro build of several rows each
  localparam int NUM_HELD_1P = 4;
  localparam int DEPTHS_HELD_1P[NUM_HELD_1P] = '{64, 64, 512, 512};
  localparam int WIDTHS_HELD_1P[NUM_HELD_1P] = '{64, 64, 256, 256};
  localparam int HOLDS_HELD_1P[NUM_HELD_1P] = '{1, 2, 1, 2};
  localparam int NUM_HELD_1R1W = 4;
  localparam int DEPTHS_HELD_1R1W[NUM_HELD_1R1W] = '{40, 40, 300, 300};
  localparam int WIDTHS_HELD_1R1W[NUM_HELD_1R1W] = '{50, 50, 64, 64};
  localparam int RD_HOLDS_HELD_1R1W[NUM_HELD_1R1W] = '{2, 1, 2, 1};
  localparam int WR_HOLDS_HELD_1R1W[NUM_HELD_1R1W] = '{1, 2, 1, 2};

  localparam int NUM_HOT = 48;
  localparam int MAX_REPORTS = 20;

  logic clk;
  logic rst_n;
  bit   traffic;
  bit   seeded;
  int   errors;
  int   reads_checked;
  int   held_reads;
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

  // Held addresses on the flop build and on a macro build of several rows
  for (genvar config_idx = 0; config_idx < NUM_HELD_1P; config_idx++) begin : g_held_one_port
    localparam int DEPTH = DEPTHS_HELD_1P[config_idx];
    localparam int WIDTH = WIDTHS_HELD_1P[config_idx];
    localparam int HOLDS = HOLDS_HELD_1P[config_idx];
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int PICK_W = (HOLDS > 1) ? $clog2(HOLDS) : 1;

    logic                          en;
    logic                          we;
    logic [ADDR_W-1:0]             addr;
    logic [ WIDTH-1:0]             wdata;
    logic [ WIDTH-1:0]             rdata;
    logic [ HOLDS-1:0]             hold;
    logic [ HOLDS-1:0][ADDR_W-1:0] hold_addr;
    logic                          use_held;
    logic [PICK_W-1:0]             held_pick;

    logic [ WIDTH-1:0]             model         [int];
    int                            hot           [    $];
    int                            held_word     [HOLDS];
    bit                            held_known    [HOLDS];
    bit                            read_pending;
    bit                            read_known;
    int                            read_addr;
    logic [ WIDTH-1:0]             read_expected;

    pb_ram_1p #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .HELD_ADDRS(HOLDS)
    ) u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_en       (en),
        .i_we       (we),
        .i_addr     (addr),
        .i_wdata    (wdata),
        .o_rdata    (rdata),
        .i_hold     (hold),
        .i_hold_addr(hold_addr),
        .i_use_held (use_held),
        .i_held_pick(held_pick)
    );

    // Access the held word or the port address, then take the new holds
    always @(posedge clk) begin
      int word;
      word = use_held ? held_word[held_pick] : int'(addr);
      read_pending = en && !we;
      if (en && !we) begin
        read_addr = word;
        read_known = model.exists(word);
        read_expected = read_known ? model[word] : 'x;
      end
      if (en && we) begin
        model[word] = wdata;
      end
      for (int held = 0; held < HOLDS; held++) begin
        if (!rst_n) begin
          held_known[held] = 1'b0;
        end else if (hold[held]) begin
          held_word[held]  = int'(hold_addr[held]);
          held_known[held] = 1'b1;
        end
      end
    end

    // Check the last read, then drive the next access
    always @(negedge clk) begin
      if (read_pending && read_known) begin
        reads_checked++;
        held_reads++;
        if (rdata !== read_expected) begin
          fail($sformatf(
               "1p %0dx%0d with %0d held: read %0d gave %h, expected %h",
               DEPTH,
               WIDTH,
               HOLDS,
               read_addr,
               rdata,
               read_expected
               ));
        end
      end

      en   = traffic && ($urandom_range(9) >= 2);
      we   = en && ($urandom_range(1) == 1);
      addr = ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
      for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
        wdata[chunk+:32] = $urandom;
      end
      held_pick = PICK_W'($urandom_range(HOLDS - 1));
      use_held  = traffic && held_known[held_pick] && ($urandom_range(1) == 1);
      for (int held = 0; held < HOLDS; held++) begin
        hold[held] = traffic && ($urandom_range(99) < 20);
        hold_addr[held] = ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
      end
    end

    initial begin
      pick_addresses(DEPTH, hot);
      en = 1'b0;
      we = 1'b0;
      hold = '0;
      use_held = 1'b0;
    end
  end

  for (genvar config_idx = 0; config_idx < NUM_HELD_1R1W; config_idx++) begin : g_held_two_port
    localparam int DEPTH = DEPTHS_HELD_1R1W[config_idx];
    localparam int WIDTH = WIDTHS_HELD_1R1W[config_idx];
    localparam int RD_HOLDS = RD_HOLDS_HELD_1R1W[config_idx];
    localparam int WR_HOLDS = WR_HOLDS_HELD_1R1W[config_idx];
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int RD_PICK_W = (RD_HOLDS > 1) ? $clog2(RD_HOLDS) : 1;
    localparam int WR_PICK_W = (WR_HOLDS > 1) ? $clog2(WR_HOLDS) : 1;

    logic                             rd_en;
    logic [   ADDR_W-1:0]             rd_addr;
    logic [    WIDTH-1:0]             rd_data;
    logic [ RD_HOLDS-1:0]             rd_hold;
    logic [ RD_HOLDS-1:0][ADDR_W-1:0] rd_hold_addr;
    logic                             rd_use_held;
    logic [RD_PICK_W-1:0]             rd_held_pick;
    logic                             wr_en;
    logic [   ADDR_W-1:0]             wr_addr;
    logic [    WIDTH-1:0]             wr_data;
    logic [ WR_HOLDS-1:0]             wr_hold;
    logic [ WR_HOLDS-1:0][ADDR_W-1:0] wr_hold_addr;
    logic                             wr_use_held;
    logic [WR_PICK_W-1:0]             wr_held_pick;

    logic [    WIDTH-1:0]             model         [int];
    int                               hot           [       $];
    int                               rd_held_word  [RD_HOLDS];
    bit                               rd_held_known [RD_HOLDS];
    int                               wr_held_word  [WR_HOLDS];
    bit                               wr_held_known [WR_HOLDS];
    bit                               read_pending;
    bit                               read_known;
    int                               read_addr;
    logic [    WIDTH-1:0]             read_expected;

    pb_ram_1r1w #(
        .DEPTH        (DEPTH),
        .WIDTH        (WIDTH),
        .RD_HELD_ADDRS(RD_HOLDS),
        .WR_HELD_ADDRS(WR_HOLDS)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_rd_en       (rd_en),
        .i_rd_addr     (rd_addr),
        .o_rd_data     (rd_data),
        .i_wr_en       (wr_en),
        .i_wr_addr     (wr_addr),
        .i_wr_data     (wr_data),
        .i_rd_hold     (rd_hold),
        .i_rd_hold_addr(rd_hold_addr),
        .i_rd_use_held (rd_use_held),
        .i_rd_held_pick(rd_held_pick),
        .i_wr_hold     (wr_hold),
        .i_wr_hold_addr(wr_hold_addr),
        .i_wr_use_held (wr_use_held),
        .i_wr_held_pick(wr_held_pick)
    );

    // A read takes the word as it was before a write at the same edge
    always @(posedge clk) begin
      int rd_word;
      int wr_word;
      rd_word = rd_use_held ? rd_held_word[rd_held_pick] : int'(rd_addr);
      wr_word = wr_use_held ? wr_held_word[wr_held_pick] : int'(wr_addr);
      read_pending = rd_en;
      if (rd_en) begin
        read_addr = rd_word;
        read_known = model.exists(rd_word);
        read_expected = read_known ? model[rd_word] : 'x;
      end
      if (wr_en) begin
        model[wr_word] = wr_data;
      end
      for (int held = 0; held < RD_HOLDS; held++) begin
        if (!rst_n) begin
          rd_held_known[held] = 1'b0;
        end else if (rd_hold[held]) begin
          rd_held_word[held]  = int'(rd_hold_addr[held]);
          rd_held_known[held] = 1'b1;
        end
      end
      for (int held = 0; held < WR_HOLDS; held++) begin
        if (!rst_n) begin
          wr_held_known[held] = 1'b0;
        end else if (wr_hold[held]) begin
          wr_held_word[held]  = int'(wr_hold_addr[held]);
          wr_held_known[held] = 1'b1;
        end
      end
    end

    always @(negedge clk) begin
      if (read_pending && read_known) begin
        reads_checked++;
        held_reads++;
        if (rd_data !== read_expected) begin
          fail($sformatf(
               "1r1w %0dx%0d with %0d and %0d held: read %0d gave %h, expected %h",
               DEPTH,
               WIDTH,
               RD_HOLDS,
               WR_HOLDS,
               read_addr,
               rd_data,
               read_expected
               ));
        end
      end

      rd_en   = traffic && ($urandom_range(99) < 60);
      wr_en   = traffic && ($urandom_range(99) < 60);
      rd_addr = ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
      wr_addr = ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
      for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
        wr_data[chunk+:32] = $urandom;
      end
      rd_held_pick = RD_PICK_W'($urandom_range(RD_HOLDS - 1));
      wr_held_pick = WR_PICK_W'($urandom_range(WR_HOLDS - 1));
      rd_use_held  = traffic && rd_held_known[rd_held_pick] && ($urandom_range(1) == 1);
      wr_use_held  = traffic && wr_held_known[wr_held_pick] && ($urandom_range(1) == 1);
      for (int held = 0; held < RD_HOLDS; held++) begin
        rd_hold[held] = traffic && ($urandom_range(99) < 20);
        rd_hold_addr[held] = ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
      end
      for (int held = 0; held < WR_HOLDS; held++) begin
        wr_hold[held] = traffic && ($urandom_range(99) < 20);
        wr_hold_addr[held] = ADDR_W'(hot[$urandom_range(NUM_HOT-1)]);
      end
    end

    initial begin
      pick_addresses(DEPTH, hot);
      rd_en = 1'b0;
      wr_en = 1'b0;
      rd_hold = '0;
      wr_hold = '0;
      rd_use_held = 1'b0;
      wr_use_held = 1'b0;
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
    held_reads = 0;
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
    $display("tb_pb_ram: %0d reads through held addresses checked", held_reads);
    if (reads_checked < 20000 || g_two_port[0].collisions < 50 || held_reads < 5000) begin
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
