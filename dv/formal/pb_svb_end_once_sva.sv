// SVB block ending checker

module pb_svb_end_once_sva
  import pb_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_alloc_valid,
    input logic                             o_alloc_ready,
    input logic          [       SVB_W-1:0] o_alloc_entry,
    input logic          [    STREAM_W-1:0] i_alloc_stream,
    input logic          [STREAM_GEN_W-1:0] i_alloc_gen,
    input pb_svb_end_t                      o_end         [SVB_END_KINDS],
    input logic                             i_pf_valid,
    input pb_lane_beat_t                    i_pf_beat
);

  typedef logic [SVB_BLOCKS-1:0] entry_mask_t;

  // Open blocks at the start of the previous cycle, and that cycle's allocation, because
  // endings are reported a cycle late
  entry_mask_t                        open_r;
  entry_mask_t                        alloc_r;
  logic            [    STREAM_W-1:0] stream_r       [SVB_BLOCKS];
  logic            [STREAM_GEN_W-1:0] gen_r          [SVB_BLOCKS];
  logic            [    STREAM_W-1:0] alloc_stream_r;
  logic            [STREAM_GEN_W-1:0] alloc_gen_r;
  entry_mask_t                        ended;
  int                                 end_count;
  logic                               identity_ok;
  logic                               skip_r;
  logic            [       SVB_W-1:0] skip_entry_r;
  pb_prefetch_id_t                    pf_id;

  assign pf_id = pb_prefetch_id_t'(i_pf_beat.id);

  // Collect the endings reported this cycle
  always_comb begin
    ended = '0;
    end_count = 0;
    identity_ok = 1'b1;
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      if (o_end[kind].valid) begin
        ended[o_end[kind].entry] = 1'b1;
        end_count++;
        if ((o_end[kind].stream != stream_r[o_end[kind].entry]) ||
            (o_end[kind].gen != gen_r[o_end[kind].entry])) begin
          identity_ok = 1'b0;
        end
      end
    end
  end

  // Open a block at each allocation and close it at its ending
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      alloc_r <= '0;
      skip_r  <= 1'b0;
    end else begin
      skip_r <= i_pf_valid && (i_pf_beat.kind == LB_PREFETCH_SKIP);
      skip_entry_r <= pf_id.entry;
      open_r <= (open_r & ~ended) | alloc_r;
      alloc_r <= '0;
      if (i_alloc_valid && o_alloc_ready) begin
        alloc_r[o_alloc_entry] <= 1'b1;
      end
      alloc_stream_r <= i_alloc_stream;
      alloc_gen_r <= i_alloc_gen;
      for (int entry = 0; entry < SVB_BLOCKS; entry++) begin
        if (alloc_r[entry]) begin
          stream_r[entry] <= alloc_stream_r;
          gen_r[entry] <= alloc_gen_r;
        end
      end
    end
  end

  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      end_count != 0 |-> $countones(
      ended
  ) == end_count)
  else $error("pb_svb_end_once_sva: one block reported ending twice in %h", ended);

  a_end_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      end_count != 0 |-> (ended & ~open_r) == '0)
  else
    $error(
        "pb_svb_end_once_sva: ending for entries %h with no open block (open %h)", ended, open_r
    );

  a_end_replaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (alloc_r & open_r) != '0 |-> (alloc_r & open_r & ~ended) == '0)
  else
    $error(
        "pb_svb_end_once_sva: block of entries %h replaced without an ending",
        alloc_r & open_r & ~ended
    );

  a_end_identity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      end_count != 0 |-> identity_ok)
  else $error("pb_svb_end_once_sva: ending reported with another block's stream or generation");

  // A block ends skipped only on a skip of its own entry
  a_end_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_end[END_SKIPPED].valid |-> skip_r && o_end[END_SKIPPED].entry == skip_entry_r)
  else
    $error("pb_svb_end_once_sva: entry %0d ended skipped without a skip", o_end[END_SKIPPED].entry);

endmodule

bind pb_svb pb_svb_end_once_sva u_end_once_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc_valid (i_alloc_valid),
    .o_alloc_ready (o_alloc_ready),
    .o_alloc_entry (o_alloc_entry),
    .i_alloc_stream(i_alloc_stream),
    .i_alloc_gen   (i_alloc_gen),
    .o_end         (o_end),
    .i_pf_valid    (i_pf_valid),
    .i_pf_beat     (i_pf_beat)
);
