// LRU testbench

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_lru;

  localparam int NUM_CONFIGS = 5;
  localparam int SIZES[NUM_CONFIGS] = '{2, 3, 5, 8, 32};
  localparam int MAX_REPORTS = 20;

  logic clk;
  logic rst_n;
  int   touch_percent;
  int   eligible_percent;
  bit   force_touch;
  int   errors;
  int   checks;
  int   touches;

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
    localparam int N = SIZES[config_idx];
    localparam int IDX_W = $clog2(N);

    logic             touch;
    logic [IDX_W-1:0] touch_idx;
    logic [    N-1:0] eligible;
    logic [    N-1:0] victim;
    logic [IDX_W-1:0] victim_idx;
    logic             victim_valid;

    // Reference list from least to most recently used
    int               order        [$];
    int               expected;

    pb_lru #(
        .N(N)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_touch(touch),
        .i_touch_idx(touch_idx),
        .i_eligible(eligible),
        .o_victim(victim),
        .o_victim_idx(victim_idx),
        .o_victim_valid(victim_valid)
    );

    function automatic int reference_victim(logic [N-1:0] candidates);
      foreach (order[position]) begin
        if (candidates[order[position]]) begin
          return order[position];
        end
      end
      return -1;
    endfunction

    // Move a touched entry to the back of the list
    always @(posedge clk) begin
      if (!rst_n) begin
        order.delete();
        for (int i = 0; i < N; i++) begin
          order.push_back(i);
        end
      end else if (touch) begin
        touches++;
        foreach (order[position]) begin
          if (order[position] == int'(touch_idx)) begin
            order.delete(position);
            break;
          end
        end
        order.push_back(int'(touch_idx));
      end
    end

    // Drive eligibility and touches, then check the victim
    always @(negedge clk) begin
      case ($urandom_range(
          9
      ))
        0: eligible = '1;
        1: eligible = '0;
        2: eligible = N'(1) << $urandom_range(N - 1);
        default: begin
          for (int i = 0; i < N; i++) begin
            eligible[i] = ($urandom_range(99) < eligible_percent);
          end
        end
      endcase
      expected = rst_n ? reference_victim(eligible) : -1;

      #1;
      if (rst_n) begin
        checks++;
        if (victim_valid !== (expected >= 0)) begin
          fail($sformatf("N %0d: valid %b for eligible %b", N, victim_valid, eligible));
        end else if (expected >= 0 && (victim !== (N'(1) << expected) ||
                                       int'(victim_idx) != expected)) begin
          fail($sformatf(
               "N %0d: eligible %b: victim %b index %0d, expected %0d",
               N,
               eligible,
               victim,
               victim_idx,
               expected
               ));
        end
      end

      // Touch the victim, as an allocation would, or any entry
      touch = force_touch || ($urandom_range(99) < touch_percent);
      if (expected >= 0 && $urandom_range(99) < 40) begin
        touch_idx = IDX_W'(expected);
      end else begin
        touch_idx = IDX_W'($urandom_range(N - 1));
      end
    end
  end

  task automatic run_phase(string name, int cycles, int touch_chance, int eligible_chance);
    $display("tb_pb_lru: %s, %0d cycles, touch %0d%%, eligible %0d%%", name, cycles, touch_chance,
             eligible_chance);
    touch_percent    = touch_chance;
    eligible_percent = eligible_chance;
    repeat (cycles) @(posedge clk);
  endtask

  // Reset under traffic, then touch in the first cycle after it
  task automatic reset_pulse(int cycles);
    $display("tb_pb_lru: reset for %0d cycles", cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    force_touch = 1'b1;
    @(negedge clk);
    force_touch = 1'b0;
  endtask

  initial begin
    rst_n            = 1'b0;
    touch_percent    = 0;
    eligible_percent = 50;
    force_touch      = 1'b0;
    errors           = 0;
    checks           = 0;
    touches          = 0;

    repeat (3) @(posedge clk);
    reset_pulse(1);
    run_phase("idle after reset", 50, 0, 50);
    run_phase("random", 2000, 60, 50);
    run_phase("dense", 1000, 90, 90);
    reset_pulse(2);
    run_phase("sparse", 1000, 30, 10);
    reset_pulse(1);
    run_phase("random", 3000, 70, 60);

    $display("tb_pb_lru: %0d checks, %0d touches", checks, touches);
    if (touches < 5000) begin
      fail("too few touches");
    end
    if (errors == 0) begin
      $display("PASS tb_pb_lru");
      $finish;
    end else begin
      $display("FAIL tb_pb_lru: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #10_000_000;
    $display("FAIL tb_pb_lru: timeout");
    $fatal(1);
  end

endmodule
