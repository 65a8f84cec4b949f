// Streamed value buffer block ending formal harness

module pb_svb_formal
  import pb_pkg::*;
#(
    parameter int ADDR_W = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_lookup_valid,
    input logic [  FETCH_ID_W-1:0] i_lookup_id,
    input logic [      ADDR_W-1:0] i_lookup_addr,
    input logic                    i_lookup_next_line,
    input logic                    i_deliver_ready,
    input logic                    i_retry_ready,
    input logic                    i_kill_valid,
    input logic [      ADDR_W-1:0] i_kill_addr,
    input logic                    i_pf_valid,
    input logic                    i_pf_drop,
    input logic                    i_pf_skip,
    input logic                    i_pf_beat,
    input logic [       SVB_W-1:0] i_pf_entry,
    input logic                    i_alloc_valid,
    input logic [      ADDR_W-1:0] i_alloc_addr,
    input logic [    STREAM_W-1:0] i_alloc_stream,
    input logic [STREAM_GEN_W-1:0] i_alloc_gen,
    input logic [      ADDR_W-1:0] i_probe_addr,
    input logic [       SVB_W-1:0] i_track_entry
);

  typedef logic [SVB_BLOCKS-1:0] entry_mask_t;

  pb_line_addr_t                      lookup_addr;
  pb_line_addr_t                      kill_addr;
  pb_line_addr_t                      alloc_addr;
  pb_line_addr_t                      probe_addr;
  pb_lane_beat_t                      pf_beat;
  pb_prefetch_id_t                    pf_id;
  logic                               hit;
  logic                               claim;
  logic                               deliver_valid;
  logic                               beat_valid;
  pb_fetch_rsp_t                      beat;
  logic                               retry_valid;
  pb_fetch_req_t                      retry;
  logic                               alloc_ready;
  logic            [       SVB_W-1:0] alloc_entry;
  logic                               probe_hit;
  pb_svb_end_t                        block_end      [SVB_END_KINDS];
  pb_core_events_t                    events;

  // Harness state
  logic                               started_r;
  logic            [       SVB_W-1:0] track_r;
  logic                               probe_free_r;
  logic            [      ADDR_W-1:0] probe_addr_r;
  entry_mask_t                        in_flight_r;
  logic                               pair_open_r;
  logic            [       SVB_W-1:0] pair_entry_r;
  logic                               alloc_fire;
  logic                               pf_answer;
  logic                               pf_end;

  // Tracked entry: block open at the start of the previous cycle, and what that cycle did
  logic                               open_r;
  logic                               alloc_seen_r;
  logic            [    STREAM_W-1:0] stream_r;
  logic            [STREAM_GEN_W-1:0] gen_r;
  logic            [    STREAM_W-1:0] alloc_stream_r;
  logic            [STREAM_GEN_W-1:0] alloc_gen_r;
  int                                 ends;
  logic                               ends_match;
  logic                               skip_seen_r;

  // Widen the small addresses and build the lane beat
  always_comb begin
    lookup_addr = pb_line_addr_t'(i_lookup_addr);
    kill_addr = pb_line_addr_t'(i_kill_addr);
    alloc_addr = pb_line_addr_t'(i_alloc_addr);
    probe_addr = pb_line_addr_t'(i_probe_addr);
    pf_id = '0;
    pf_id.entry = i_pf_entry;
    pf_beat = '0;
    pf_beat.kind = i_pf_skip ? LB_PREFETCH_SKIP : (i_pf_drop ? LB_PREFETCH_DROP : LB_PREFETCH_DATA);
    pf_beat.id = REQ_ID_W'(pf_id);
    pf_beat.beat = i_pf_beat && !i_pf_drop && !i_pf_skip;
  end

  pb_svb #(
      .CORE_ID(0)
  ) u_svb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lookup_valid    (i_lookup_valid),
      .i_lookup_id       (i_lookup_id),
      .i_lookup_addr     (lookup_addr),
      .i_lookup_next_line(i_lookup_next_line),
      .o_hit             (hit),
      .o_claim           (claim),
      .i_deliver_ready   (i_deliver_ready),
      .o_deliver_valid   (deliver_valid),
      .o_beat_valid      (beat_valid),
      .o_beat            (beat),
      .o_retry_valid     (retry_valid),
      .o_retry           (retry),
      .i_retry_ready     (i_retry_ready),
      .i_kill_valid      (i_kill_valid),
      .i_kill_addr       (kill_addr),
      .i_pf_valid        (i_pf_valid),
      .i_pf_beat         (pf_beat),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_addr      (alloc_addr),
      .i_alloc_stream    (i_alloc_stream),
      .i_alloc_gen       (i_alloc_gen),
      .o_alloc_ready     (alloc_ready),
      .o_alloc_entry     (alloc_entry),
      .i_probe_addr      (probe_addr),
      .o_probe_hit       (probe_hit),
      .o_end             (block_end),
      .o_events          (events)
  );

  assign alloc_fire = i_rst_n && i_alloc_valid && alloc_ready;
  assign pf_answer = i_rst_n && i_pf_valid;
  assign pf_end = pf_answer && (i_pf_drop || i_pf_skip || i_pf_beat);

  // Allocate only a line that the probe found free a cycle before, answer only prefetches in
  // flight, and send the two beats of a line back to back
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assume (i_track_entry == track_r);
    if (i_rst_n) begin
      if (i_alloc_valid) assume (probe_free_r && (i_alloc_addr == probe_addr_r));
      if (i_pf_valid) assume (in_flight_r[i_pf_entry]);
      if (pair_open_r) begin
        assume (i_pf_valid && !i_pf_drop && !i_pf_skip && i_pf_beat && (i_pf_entry == pair_entry_r));
      end
      if (!pair_open_r && i_pf_valid && !i_pf_drop && !i_pf_skip) assume (!i_pf_beat);
    end
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    track_r <= i_track_entry;
    probe_addr_r <= i_probe_addr;
    probe_free_r <= i_rst_n && !probe_hit;
    if (!i_rst_n) begin
      in_flight_r <= '0;
      pair_open_r <= 1'b0;
    end else begin
      if (pf_end) begin
        in_flight_r[i_pf_entry] <= 1'b0;
      end
      if (alloc_fire) begin
        in_flight_r[alloc_entry] <= 1'b1;
      end
      pair_open_r  <= pf_answer && !i_pf_drop && !i_pf_skip && !i_pf_beat;
      pair_entry_r <= i_pf_entry;
    end
  end

  initial started_r = 1'b0;

  // Count the endings of the tracked entry reported for the previous cycle
  always_comb begin
    ends = 0;
    ends_match = 1'b1;
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      if (block_end[kind].valid && (block_end[kind].entry == track_r)) begin
        ends++;
        if ((block_end[kind].stream != stream_r) || (block_end[kind].gen != gen_r)) begin
          ends_match = 1'b0;
        end
      end
    end
  end

  // Follow the tracked entry's blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      alloc_seen_r <= 1'b0;
      skip_seen_r <= 1'b0;
    end else begin
      skip_seen_r <= pf_answer && i_pf_skip && (i_pf_entry == track_r);
      open_r <= (open_r && (ends == 0)) || alloc_seen_r;
      alloc_seen_r <= alloc_fire && (alloc_entry == track_r);
      alloc_stream_r <= i_alloc_stream;
      alloc_gen_r <= i_alloc_gen;
      if (alloc_seen_r) begin
        stream_r <= alloc_stream_r;
        gen_r <= alloc_gen_r;
      end
    end
  end

  // Every block ends once, with its own stream and generation
  a_end_once :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (ends <= 1));

  a_end_open :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (ends == 0) || open_r);

  a_end_replaced :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !(alloc_seen_r && open_r) ||
      (ends == 1));

  a_end_identity :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (ends == 0) || ends_match);

  // A block ends skipped only on a skip of its entry
  a_skip_from_lane :
  assert property (@(posedge i_clk) !started_r || !i_rst_n ||
      !(block_end[END_SKIPPED].valid && (block_end[END_SKIPPED].entry == track_r)) || skip_seen_r);

endmodule
