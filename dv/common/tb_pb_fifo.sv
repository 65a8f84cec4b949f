// FIFO testbench

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_fifo;

  localparam int NUM_CONFIGS = 6;
  localparam int DEPTHS[NUM_CONFIGS] = '{1, 2, 3, 4, 5, 16};
  localparam int WIDTHS[NUM_CONFIGS] = '{8, 1, 13, 32, 7, 64};
  localparam int MAX_REPORTS = 20;

  logic clk;
  logic rst_n;
  int   push_percent;
  int   pop_percent;
  bit   force_push;
  int   errors;
  int   checks;
  int   pushes;
  int   pops;

  // Report one mismatch, quietly after the first few
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_idx = 0; config_idx < NUM_CONFIGS; config_idx++) begin : g_config
    localparam int WIDTH = WIDTHS[config_idx];
    localparam int DEPTH = DEPTHS[config_idx];
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic               push;
    logic [  WIDTH-1:0] wdata;
    logic               full;
    logic               pop;
    logic [  WIDTH-1:0] rdata;
    logic               empty;
    logic [COUNT_W-1:0] count;
    logic [  WIDTH-1:0] model [$];

    pb_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_push (push),
        .i_wdata(wdata),
        .o_full (full),
        .i_pop  (pop),
        .o_rdata(rdata),
        .o_empty(empty),
        .o_count(count)
    );

    // Follow the DUT at each edge
    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(wdata);
          pushes++;
        end
      end
    end

    // Check outputs, then drive the next cycle
    always @(negedge clk) begin
      if (rst_n) begin
        checks++;
        if (int'(count) != model.size()) begin
          fail($sformatf("depth %0d: count %0d, expected %0d", DEPTH, count, model.size()));
        end
        if (full != (model.size() == DEPTH)) begin
          fail($sformatf("depth %0d: full %b with %0d entries", DEPTH, full, model.size()));
        end
        if (empty != (model.size() == 0)) begin
          fail($sformatf("depth %0d: empty %b with %0d entries", DEPTH, empty, model.size()));
        end
        if (model.size() > 0 && rdata !== model[0]) begin
          fail($sformatf("depth %0d: read %h, expected %h", DEPTH, rdata, model[0]));
        end
      end

      pop   = rst_n && model.size() > 0 && $urandom_range(99) < pop_percent;
      push  = (force_push || $urandom_range(99) < push_percent) && (!rst_n || model.size() < DEPTH);
      wdata = WIDTH'({$urandom, $urandom});
    end
  end

  // Run one phase of traffic
  task automatic run_phase(string name, int cycles, int push_chance, int pop_chance);
    $display("tb_pb_fifo: %s, %0d cycles, push %0d%%, pop %0d%%", name, cycles, push_chance,
             pop_chance);
    push_percent = push_chance;
    pop_percent  = pop_chance;
    repeat (cycles) @(posedge clk);
  endtask

  // Reset with traffic still applied, then push in the first cycle after it
  task automatic reset_pulse(int cycles);
    $display("tb_pb_fifo: reset for %0d cycles", cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    force_push = 1'b1;
    @(negedge clk);
    force_push = 1'b0;
  endtask

  initial begin
    rst_n        = 1'b0;
    push_percent = 0;
    pop_percent  = 0;
    force_push   = 1'b0;
    errors       = 0;
    checks       = 0;
    pushes       = 0;
    pops         = 0;

    repeat (3) @(posedge clk);
    reset_pulse(1);
    run_phase("fill", 300, 85, 15);
    run_phase("drain", 300, 15, 85);
    run_phase("balanced", 1500, 50, 50);
    run_phase("fill", 200, 90, 10);
    reset_pulse(2);
    run_phase("streaming", 1500, 95, 95);
    run_phase("fill", 200, 90, 10);
    reset_pulse(1);
    run_phase("balanced", 1500, 60, 40);
    run_phase("drain", 300, 0, 100);

    $display("tb_pb_fifo: %0d checks, %0d pushes, %0d pops", checks, pushes, pops);
    if (pushes < 1000 || pops < 1000) begin
      fail("too little traffic");
    end
    if (errors == 0) begin
      $display("PASS tb_pb_fifo");
      $finish;
    end else begin
      $display("FAIL tb_pb_fifo: %0d errors", errors);
      $fatal(1);
    end
  end

  // Guard against a hang
  initial begin
    #10_000_000;
    $display("FAIL tb_pb_fifo: timeout");
    $fatal(1);
  end

endmodule
