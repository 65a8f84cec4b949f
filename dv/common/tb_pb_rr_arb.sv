// Round-robin arbiter testbench

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_rr_arb;

  localparam int NUM_CONFIGS = 6;
  localparam int SIZES[NUM_CONFIGS] = '{1, 2, 3, 4, 7, 8};
  localparam int MAX_REPORTS = 20;

  logic clk;
  logic rst_n;
  int   request_percent;
  int   advance_percent;
  int   hold_percent;
  bit   force_request;
  int   errors;
  int   checks;
  int   grants;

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
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

    logic [    N-1:0] req;
    logic             advance;
    logic [    N-1:0] grant;
    logic [IDX_W-1:0] grant_idx;
    logic             any;

    // Reference pointer to the input first in line
    int               first_in_line;
    int               expected_winner;
    int               waited          [N];
    logic [    N-1:0] taken;

    pb_rr_arb #(
        .N(N)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_req(req),
        .i_advance(advance),
        .o_grant(grant),
        .o_grant_idx(grant_idx),
        .o_any(any)
    );

    // Scan from the first in line, wrapping
    function automatic int reference_winner(logic [N-1:0] requests);
      for (int step = 0; step < N; step++) begin
        if (requests[(first_in_line+step)%N]) begin
          return (first_in_line + step) % N;
        end
      end
      return -1;
    endfunction

    // Move the reference past each taken grant and track waiting times
    always @(posedge clk) begin
      taken = '0;
      if (!rst_n) begin
        first_in_line = 0;
        foreach (waited[i]) waited[i] = 0;
      end else if (advance && expected_winner >= 0) begin
        grants++;
        taken[expected_winner] = 1'b1;
        first_in_line = (expected_winner + 1) % N;
        for (int i = 0; i < N; i++) begin
          if (i == expected_winner || !req[i]) begin
            waited[i] = 0;
          end else begin
            waited[i]++;
            if (waited[i] > N - 1) begin
              fail($sformatf("N %0d: input %0d passed over %0d times", N, i, waited[i]));
            end
          end
        end
      end
    end

    // Drive requests that mostly hold until granted, then check the grant
    always @(negedge clk) begin
      for (int i = 0; i < N; i++) begin
        if (taken[i] && $urandom_range(99) < 50) begin
          req[i] = 1'b0;
        end else if (!req[i] || $urandom_range(99) >= hold_percent) begin
          req[i] = force_request || ($urandom_range(99) < request_percent);
        end
      end
      if (!rst_n) begin
        req = '0;
      end
      expected_winner = reference_winner(req);
      advance = (expected_winner >= 0) && ($urandom_range(99) < advance_percent);

      #1;
      if (rst_n) begin
        checks++;
        if (any !== (expected_winner >= 0)) begin
          fail($sformatf("N %0d: any %b for requests %b", N, any, req));
        end else if (expected_winner < 0) begin
          if (grant !== '0) begin
            fail($sformatf("N %0d: grant %b without requests", N, grant));
          end
        end else if (grant !== (N'(1) << expected_winner) ||
                     int'(grant_idx) != expected_winner) begin
          fail($sformatf(
               "N %0d: requests %b, first in line %0d: grant %b index %0d, expected %0d",
               N,
               req,
               first_in_line,
               grant,
               grant_idx,
               expected_winner
               ));
        end
      end

    end
  end

  task automatic run_phase(string name, int cycles, int request_chance, int hold_chance,
                           int advance_chance);
    $display("tb_pb_rr_arb: %s, %0d cycles, request %0d%%, hold %0d%%, advance %0d%%", name,
             cycles, request_chance, hold_chance, advance_chance);
    request_percent = request_chance;
    hold_percent    = hold_chance;
    advance_percent = advance_chance;
    repeat (cycles) @(posedge clk);
  endtask

  // Reset under traffic, then request everything in the first cycle after it
  task automatic reset_pulse(int cycles);
    $display("tb_pb_rr_arb: reset for %0d cycles", cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    force_request = 1'b1;
    @(negedge clk);
    force_request = 1'b0;
  endtask

  initial begin
    rst_n           = 1'b0;
    request_percent = 0;
    hold_percent    = 0;
    advance_percent = 0;
    force_request   = 1'b0;
    errors          = 0;
    checks          = 0;
    grants          = 0;

    repeat (3) @(posedge clk);
    reset_pulse(1);
    run_phase("sparse", 1000, 20, 0, 100);
    run_phase("saturated", 1000, 100, 100, 100);
    run_phase("held requests", 2000, 40, 100, 70);
    reset_pulse(2);
    run_phase("random", 2000, 50, 50, 50);
    run_phase("stalled", 500, 60, 100, 10);
    reset_pulse(1);
    run_phase("random", 2000, 70, 80, 90);

    $display("tb_pb_rr_arb: %0d checks, %0d grants taken", checks, grants);
    if (grants < 5000) begin
      fail("too few grants");
    end
    if (errors == 0) begin
      $display("PASS tb_pb_rr_arb");
      $finish;
    end else begin
      $display("FAIL tb_pb_rr_arb: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #10_000_000;
    $display("FAIL tb_pb_rr_arb: timeout");
    $fatal(1);
  end

endmodule
