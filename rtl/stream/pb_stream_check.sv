// Log line check

module pb_stream_check
  import pb_pkg::*;
  import pb_stream_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Prefetch lane
    input logic          i_pf_valid,
    input pb_lane_beat_t i_pf_beat,

    // Streams waiting for their lines, and those replaced this cycle
    input pb_stream_view_t               i_views  [STREAMS],
    input logic            [STREAMS-1:0] i_replace,

    // Line handed to its stream, and any line back for each stream number
    output logic            [          STREAMS-1:0] o_line_valid,
    output logic            [          STREAMS-1:0] o_line_back,
    output pb_line_result_t                         o_result,
    output logic            [STREAM_FIFO_DEPTH-1:0] o_fifo_write,
    output pb_log_entry_t                           o_fifo_data [STREAM_FIFO_DEPTH],

    // Events
    output logic o_log_bad,
    output logic o_end_check,
    output logic o_end_bad,
    output logic o_end_order
);

  localparam int BEAT1_USED_W = LOG_LINE_USED_W - BEAT_W;

  // Beats of the line
  logic                                   take;
  logic                                   beat0_valid_r;
  logic             [         BEAT_W-1:0] beat0_data_r;
  logic                                   beat0_bad_r;
  logic             [       REQ_ID_W-1:0] beat0_id_r;
  logic                                   line_valid;
  logic                                   line_bad;

  // Fields of the whole line
  logic             [LOG_LINE_USED_W-1:0] line;
  pb_log_entry_t                          entry         [LOG_ENTRIES_PER_LINE];
  pb_prefetch_id_t                        line_id;
  pb_stream_view_t                        view;
  pb_core_t                               line_core;
  logic                                   line_lap;
  logic                                   match;
  logic                                   slot_hit;
  pb_line_verdict_e                       verdict;

  // Collect beat 0, then check the line as beat 1 arrives. The lane beat
  // comes from the crossbar's output register.
  assign take = i_pf_valid && (i_pf_beat.kind == LB_LOG_DATA);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat0_valid_r <= 1'b0;
    end else if (take) begin
      beat0_valid_r <= !i_pf_beat.beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !i_pf_beat.beat) begin
      beat0_data_r <= i_pf_beat.data;
      beat0_bad_r  <= i_pf_beat.log_bad;
      beat0_id_r   <= i_pf_beat.id;
    end
  end

  assign line_valid = take && i_pf_beat.beat;
  assign line_bad = beat0_bad_r || i_pf_beat.log_bad;

  // Split the line into entries and trailer
  assign line = {i_pf_beat.data[BEAT1_USED_W-1:0], beat0_data_r};
  assign line_id = pb_prefetch_id_t'(i_pf_beat.id);
  assign line_core = line[LOG_CORE_LSB+:CORE_W];
  assign line_lap = line[LOG_LAP_BIT];

  always_comb begin
    for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) begin
      entry[k] = pb_log_entry_t'(line[k*LOG_ENTRY_W+:LOG_ENTRY_W]);
    end
  end

  // Find the stream that waits for this line. A stream replaced in the
  // cycle its line arrives takes nothing from it.
  assign view  = i_views[line_id.stream];
  assign match = view.reading && (view.gen == line_id.gen) && !i_replace[line_id.stream];

  // Compare the entry at the pointer with the miss on the first line
  always_comb begin
    slot_hit = 1'b0;
    for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) begin
      if (view.slot == pb_log_slot_t'(k)) begin
        slot_hit = (entry[k].addr == view.miss_addr);
      end
    end
  end

  // Judge the line
  always_comb begin
    if (line_bad) begin
      verdict = LINE_END_BAD;
    end else if (view.first) begin
      verdict = slot_hit ? LINE_TAKEN : LINE_END_CHECK;
    end else if (line_core != view.core || line_lap != view.lap) begin
      verdict = LINE_END_ORDER;
    end else begin
      verdict = LINE_TAKEN;
    end
  end

  always_comb begin
    o_line_valid = '0;
    o_line_valid[line_id.stream] = line_valid && match;
  end

  // Report every line to its stream number, whatever its generation
  always_comb begin
    o_line_back = '0;
    o_line_back[line_id.stream] = line_valid;
  end

  assign o_result.verdict = verdict;
  assign o_result.first = view.first;
  assign o_result.lap = line_lap;

  // Rotate the twelve entries to the stream's write pointer
  always_comb begin
    for (int slot = 0; slot < STREAM_FIFO_DEPTH; slot++) begin
      pb_stream_ptr_t index;
      index = pb_stream_ptr_t'(slot) - view.wr_ptr;
      o_fifo_write[slot] = (int'(index) < LOG_ENTRIES_PER_LINE);
      o_fifo_data[slot] = '0;
      for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) begin
        if (index == pb_stream_ptr_t'(k)) begin
          o_fifo_data[slot] = entry[k];
        end
      end
    end
  end

  // Count bad lines of any generation, and endings of live streams
  assign o_log_bad   = line_valid && line_bad;
  assign o_end_check = line_valid && match && (verdict == LINE_END_CHECK);
  assign o_end_bad   = line_valid && match && (verdict == LINE_END_BAD);
  assign o_end_order = line_valid && match && (verdict == LINE_END_ORDER);

  logic unused_beat;
  assign unused_beat = ^{i_pf_beat.addr, i_pf_beat.tracker, i_pf_beat.grant, i_pf_beat.idx_ptr,
                         i_pf_beat.last, i_pf_beat.poison, i_pf_beat.data[BEAT_W-1:BEAT1_USED_W],
                         line_id.entry, view.live, view.ended, view.quiet, view.start_open,
                         view.setup_wait, view.read_out};

  // Parameter checks
  if (STREAM_FIFO_DEPTH < LOG_ENTRIES_PER_LINE + REFILL_LEVEL) begin : g_bad_depth
    $error(
        "pb_stream_check: FIFO depth %0d cannot take a line above the refill level",
        STREAM_FIFO_DEPTH
    );
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Log data comes as beat 0 and then beat 1 of the same read
  a_beat1_after_beat0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    take && i_pf_beat.beat |-> beat0_valid_r && i_pf_beat.id == beat0_id_r)
  else $error("pb_stream_check: log beat 1 without its beat 0");

  a_beat0_after_beat1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    take && !i_pf_beat.beat |-> !beat0_valid_r)
  else $error("pb_stream_check: log beat 0 while a line waits for beat 1");

  // The first line lands in an empty FIFO
  a_first_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    line_valid && match && view.first |-> view.wr_ptr == '0)
  else
    $error(
        "pb_stream_check: first line of stream %0d at write pointer %0d",
        line_id.stream,
        view.wr_ptr
    );
`endif

endmodule
