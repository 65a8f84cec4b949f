// Low channel arbiter testbench

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_low_arb;
  import pb_pkg::*;

  localparam int CORE_ID = 1;
  localparam int CYCLES = 20000;
  localparam int MIN_CONTESTS = 500;
  localparam int MAX_REPORTS = 20;
  localparam int WRITER_AGE_LIMIT = 64;

  // Requesters, the channel, and who was served last
  localparam int NOBODY = 0;
  localparam int WRITER = 1;
  localparam int ENGINE = 2;

  logic         clk;
  logic         rst_n;
  logic         writer_valid;
  pb_bank_req_t writer_req;
  pb_line_t     writer_line;
  logic         writer_ready;
  logic         engine_valid;
  pb_bank_req_t engine_req;
  logic         engine_ready;
  logic         low_valid;
  pb_bank_req_t low_req;
  pb_line_t     low_line;
  logic         low_ready;

  int           errors;
  int           transfers       [3];
  int           contests;
  int           last_served;
  bit           offered_waiting;
  bit           writer_taken;
  bit           engine_taken;
  pb_bank_req_t offered_req;
  int           writer_percent;
  int           engine_percent;
  int           ready_percent;
  int           start_percent;
  int           writer_age;
  int           start_wins;
  int           aged_wins;

  pb_low_arb #(
      .CORE_ID(CORE_ID)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_writer_valid(writer_valid),
      .i_writer_req  (writer_req),
      .i_writer_line (writer_line),
      .o_writer_ready(writer_ready),
      .i_engine_valid(engine_valid),
      .i_engine_req  (engine_req),
      .o_engine_ready(engine_ready),
      .o_low_valid   (low_valid),
      .o_low_req     (low_req),
      .o_low_line    (low_line),
      .i_low_ready   (low_ready)
  );

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  function automatic pb_bank_req_t random_req(bit writer);
    pb_bank_req_t req;
    req = pb_bank_req_t'({$urandom, $urandom, $urandom, $urandom});
    req.core = pb_core_t'(CORE_ID);
    if (writer) begin
      req.op = RQ_LOG_WRITE;
    end else begin
      req.op = ($urandom_range(1) == 1) ? RQ_LOG_READ : RQ_PREFETCH;
      req.stream_start = ($urandom_range(99) < start_percent);
    end
    return req;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Check the channel against the handshake and turn rules, just before the edge
  always @(negedge clk) begin
    int served;
    #1;
    if (rst_n) begin
      served = NOBODY;
      if (low_valid !== (writer_valid || engine_valid)) begin
        fail($sformatf(
             "low valid %b with writer %b and engine %b", low_valid, writer_valid, engine_valid));
      end
      if ((writer_ready && !low_ready) || (engine_ready && !low_ready)) begin
        fail($sformatf(
             "ready to writer %b and engine %b while the channel is not ready",
             writer_ready,
             engine_ready
             ));
      end
      if (writer_ready && engine_ready) begin
        fail("ready to both requesters");
      end
      if (low_valid && low_ready && !(writer_ready && writer_valid) &&
          !(engine_ready && engine_valid)) begin
        fail("the channel took a request that no requester gave up");
      end

      // Name the requester on the channel by its request
      if (low_valid) begin
        if (writer_valid && low_req == writer_req && low_line == writer_line) begin
          served = WRITER;
        end else if (engine_valid && low_req == engine_req) begin
          served = ENGINE;
        end else begin
          fail($sformatf("low request op %0d matches neither requester", low_req.op));
        end
        if ((served == WRITER && engine_ready) || (served == ENGINE && writer_ready)) begin
          fail("ready to the requester that is not on the channel");
        end
      end

      // An offer stays until taken. A contest goes to a new stream's first request unless the
      // log write has waited 64 cycles, else to the one not served last.
      if (offered_waiting && low_req != offered_req) begin
        fail("the channel changed its request before it was taken");
      end else if (!offered_waiting && writer_valid && engine_valid) begin
        contests++;
        if (engine_req.stream_start && writer_age < WRITER_AGE_LIMIT) begin
          if (served != ENGINE) fail("a stream start request waited behind a log write");
          if (low_ready) start_wins++;
        end else if (last_served != NOBODY && served == last_served) begin
          fail($sformatf(
               "both waited and %s was served twice in a row",
               (served == WRITER) ? "the log writer" : "the stream engine"
               ));
        end
      end
    end

    // Note the transfer at this edge, and how long the log write has waited
    @(posedge clk);
    writer_taken = writer_valid && writer_ready;
    engine_taken = engine_valid && engine_ready;
    if (writer_taken && writer_age >= WRITER_AGE_LIMIT && engine_valid && engine_req.stream_start) begin
      aged_wins++;
    end
    if (!rst_n || !writer_valid || writer_taken) begin
      writer_age = 0;
    end else if (writer_age < WRITER_AGE_LIMIT) begin
      writer_age++;
    end
    if (!rst_n) begin
      offered_waiting = 1'b0;
      last_served = NOBODY;
    end else begin
      offered_waiting = low_valid && !low_ready;
      offered_req = low_req;
      if (low_valid && low_ready && served != NOBODY) begin
        transfers[served]++;
        last_served = served;
      end
    end
  end

  // Requesters hold their request until it is taken
  always @(negedge clk) begin
    if (!rst_n) begin
      writer_valid = 1'b0;
      engine_valid = 1'b0;
    end else begin
      if (writer_taken) begin
        writer_valid = 1'b0;
      end
      if (engine_taken) begin
        engine_valid = 1'b0;
      end
      if (!writer_valid && $urandom_range(99) < writer_percent) begin
        writer_valid = 1'b1;
        writer_req   = random_req(1'b1);
        writer_line  = pb_line_t'({16{$urandom}});
      end
      if (!engine_valid && $urandom_range(99) < engine_percent) begin
        engine_valid = 1'b1;
        engine_req   = random_req(1'b0);
      end
    end
    low_ready = ($urandom_range(99) < ready_percent);
  end

  task automatic run_phase(string name, int cycles, int writer_chance, int engine_chance,
                           int ready_chance, int start_chance = 0);
    $display("tb_pb_low_arb: %s, %0d cycles, writer %0d%%, engine %0d%%, ready %0d%%, starts %0d%%",
             name, cycles, writer_chance, engine_chance, ready_chance, start_chance);
    start_percent  = start_chance;
    writer_percent = writer_chance;
    engine_percent = engine_chance;
    ready_percent  = ready_chance;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    contests = 0;
    writer_taken = 1'b0;
    engine_taken = 1'b0;
    transfers = '{0, 0, 0};
    start_percent = 0;
    writer_age = 0;
    start_wins = 0;
    aged_wins = 0;
    writer_percent = 0;
    engine_percent = 0;
    ready_percent = 0;
    writer_req = '0;
    writer_line = '0;
    engine_req = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase("both busy", CYCLES / 4, 80, 80, 70);
    run_phase("sparse, channel often idle", CYCLES / 4, 20, 20, 90);
    run_phase("channel stalls", CYCLES / 4, 60, 60, 20);

    // Reset in the middle of traffic
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    run_phase("mixed after reset", CYCLES / 4, 50, 50, 50, 20);

    // New streams' first requests go ahead of log writes until a write has waited 64 cycles
    run_phase("stream starts beside log writes", CYCLES / 8, 60, 80, 70, 40);
    run_phase("stream starts back to back", CYCLES / 8, 100, 100, 80, 100);

    writer_percent = 0;
    engine_percent = 0;
    ready_percent  = 100;
    repeat (10) @(posedge clk);
    $display("tb_pb_low_arb: %0d log writes, %0d stream requests, %0d contests", transfers[WRITER],
             transfers[ENGINE], contests);
    $display("tb_pb_low_arb: %0d contests won by a stream start, %0d by an aged log write",
             start_wins, aged_wins);
    if (start_wins == 0 || aged_wins == 0) begin
      fail($sformatf("%0d stream start wins and %0d aged write wins, expected some of each",
                     start_wins, aged_wins));
    end
    if (contests < MIN_CONTESTS) begin
      fail($sformatf("only %0d contests, expected at least %0d", contests, MIN_CONTESTS));
    end
    if (errors == 0) begin
      $display("PASS tb_pb_low_arb");
      $finish;
    end else begin
      $display("FAIL tb_pb_low_arb: %0d errors", errors);
      $fatal(1);
    end
  end

  // Stop a run that hangs
  initial begin
    repeat (10 * CYCLES) @(posedge clk);
    $display("FAIL tb_pb_low_arb: no end after %0d cycles", 10 * CYCLES);
    $fatal(1);
  end

endmodule
