// Low channel arbiter

module pb_low_arb
  import pb_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Log writer
    input  logic         i_writer_valid,
    input  pb_bank_req_t i_writer_req,
    input  pb_line_t     i_writer_line,
    output logic         o_writer_ready,

    // Stream engine
    input  logic         i_engine_valid,
    input  pb_bank_req_t i_engine_req,
    output logic         o_engine_ready,

    // Low channel toward the crossbar
    output logic         o_low_valid,
    output pb_bank_req_t o_low_req,
    output pb_line_t     o_low_line,
    input  logic         i_low_ready
);

  localparam int WRITER_AGE_LIMIT = 64;
  localparam int WRITER_AGE_W = $clog2(WRITER_AGE_LIMIT + 1);

  typedef logic [WRITER_AGE_W-1:0] writer_age_t;

  // Arbitration state
  logic        hold_r;
  logic        hold_writer_r;
  logic        prefer_writer_r;
  logic        pick_writer;
  logic        taken;
  writer_age_t writer_age_r;
  logic        writer_aged;
  logic        engine_start;

  // Keep a request that was offered and not taken, else alternate when both
  // wait. A new stream's first request goes ahead of a log write, unless that
  // write has waited 64 cycles.
  assign writer_aged  = (writer_age_r == writer_age_t'(WRITER_AGE_LIMIT));
  assign engine_start = i_engine_req.stream_start && !writer_aged;

  always_comb begin
    if (hold_r) begin
      pick_writer = hold_writer_r;
    end else if (i_writer_valid && i_engine_valid) begin
      pick_writer = prefer_writer_r && !engine_start;
    end else begin
      pick_writer = i_writer_valid;
    end
  end

  assign o_low_valid = i_writer_valid || i_engine_valid;
  assign o_low_req = pick_writer ? i_writer_req : i_engine_req;
  assign o_low_line = pick_writer ? i_writer_line : '0;
  assign o_writer_ready = i_low_ready && pick_writer;
  assign o_engine_ready = i_low_ready && !pick_writer;
  assign taken = o_low_valid && i_low_ready;

  // Turn to the other requester after each transfer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_writer_r <= 1'b0;
      prefer_writer_r <= 1'b1;
    end else begin
      hold_r <= o_low_valid && !i_low_ready;
      hold_writer_r <= pick_writer;
      if (taken) prefer_writer_r <= !pick_writer;
    end
  end

  // Count the cycles the log writer's request has waited, up to the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_age_r <= '0;
    end else if (!i_writer_valid || o_writer_ready) begin
      writer_age_r <= '0;
    end else if (!writer_aged) begin
      writer_age_r <= writer_age_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !check_en_r);

  // Both requesters hold their request until taken
  a_writer_held :
  assert property (i_writer_valid && !o_writer_ready |=> i_writer_valid && $stable(
      i_writer_req
  ) && $stable(
      i_writer_line
  ))
  else $error("pb_low_arb %0d: log writer dropped or changed its request", CORE_ID);

  a_engine_held :
  assert property (i_engine_valid && !o_engine_ready |=> i_engine_valid && $stable(i_engine_req))
  else $error("pb_low_arb %0d: stream engine dropped or changed its request", CORE_ID);

  // The channel holds its request until taken
  a_low_held :
  assert property (o_low_valid && !i_low_ready |=> o_low_valid && $stable(
      o_low_req
  ) && $stable(
      o_low_line
  ))
  else $error("pb_low_arb %0d: low request changed before it was taken", CORE_ID);

  // The pick names a requester that is waiting, and only log writes carry a line
  a_pick_valid :
  assert property (o_low_valid |-> (pick_writer ? i_writer_valid : i_engine_valid))
  else $error("pb_low_arb %0d: picked a requester that does not wait", CORE_ID);

  a_writer_op :
  assert property (i_writer_valid |-> i_writer_req.op == RQ_LOG_WRITE &&
      int'(i_writer_req.core) == CORE_ID)
  else $error("pb_low_arb %0d: log writer sent op %0d", CORE_ID, i_writer_req.op);

  a_engine_op :
  assert property (i_engine_valid |-> i_engine_req.op inside {RQ_LOG_READ, RQ_PREFETCH} &&
      int'(i_engine_req.core) == CORE_ID)
  else $error("pb_low_arb %0d: stream engine sent op %0d", CORE_ID, i_engine_req.op);

  // When both wait, neither is passed over twice in a row, except by a new
  // stream's first request
  a_alternate :
  assert property (taken && i_writer_valid && i_engine_valid && !hold_r && !engine_start |->
      pick_writer == prefer_writer_r)
  else $error("pb_low_arb %0d: preference ignored", CORE_ID);

  a_start_first :
  assert property (i_writer_valid && i_engine_valid && !hold_r && engine_start |-> !pick_writer)
  else $error("pb_low_arb %0d: stream start request waited behind a log write", CORE_ID);

  // A log write waits at most 64 cycles plus the channel's stalls behind new streams
  a_writer_age :
  assert property (i_writer_valid && writer_aged && !hold_r && i_engine_valid |-> pick_writer ==
      prefer_writer_r)
  else $error("pb_low_arb %0d: aged log write passed over by a stream start", CORE_ID);
`endif

endmodule
