// Response lane order formal harness

module pb_bank_lane_formal
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter  int DEPTH   = 4,
    parameter  int DATA_W  = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1) + 1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_resv,
    input pb_beats_t                   i_resv_beats,
    input logic                        i_push,
    input pb_beats_t                   i_push_beats,
    input pb_beats_t                   i_release_beats,
    input logic                        i_push_data,
    input pb_lane_kind_e               i_push_kind,
    input logic          [REQ_ID_W-1:0] i_push_id,
    input logic                        i_snoop,
    input pb_lane_kind_e               i_snoop_kind,
    input logic                        i_beat_valid,
    input logic          [  DATA_W-1:0] i_beat_data,
    input logic                        i_ready,
    input logic                        i_track,
    input logic          [         1:0] i_track_pick
);

  localparam logic [1:0] PICK_FIRST = 2'd0;
  localparam logic [1:0] PICK_SECOND = 2'd1;
  localparam logic [1:0] PICK_SNOOP = 2'd2;

  typedef logic [COUNT_W-1:0] count_t;

  pb_lane_beat_t push_hdr;
  pb_lane_beat_t snoop_hdr;
  pb_beat_data_t beat_data;
  pb_lane_room_t room;
  logic          out_valid;
  pb_lane_beat_t out_beat;

  // Shadow counts of the lane
  logic          started_r;
  count_t        count_r;
  count_t        resv_r;
  count_t        lines_r;
  logic          fill_second_r;
  count_t        writes;
  count_t        count_nxt;
  count_t        resv_nxt;
  logic          push;
  logic          snoop;
  logic          fill;
  logic          pop;
  logic          line_done;

  // One tracked entry
  logic          tracked_r;
  logic          tracked_done_r;
  count_t        ahead_r;
  pb_lane_kind_e tracked_kind_r;
  logic [REQ_ID_W-1:0] tracked_id_r;
  logic          tracked_second_r;
  logic          tracked_last_r;
  logic          tracked_data_r;
  count_t        lines_ahead_r;
  logic          tracked_filled_r;
  logic [DATA_W-1:0] tracked_beat_r;
  logic          track_push;
  logic          track_snoop;
  logic          track;
  logic          tracked_pop;
  logic          tracked_fill;

  // Build the headers the lanes would
  always_comb begin
    push_hdr = '0;
    push_hdr.kind = i_push_kind;
    push_hdr.id = i_push_id;
    snoop_hdr = '0;
    snoop_hdr.kind = i_snoop_kind;
    snoop_hdr.last = 1'b1;
    beat_data = '0;
    beat_data[DATA_W-1:0] = i_beat_data;
  end

  pb_bank_lane #(
      .DEPTH(DEPTH)
  ) u_lane (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_resv         (i_resv),
      .i_resv_beats   (i_resv_beats),
      .i_push         (i_push),
      .i_push_beats   (i_push_beats),
      .i_release_beats(i_release_beats),
      .i_push_data    (i_push_data),
      .i_push_hdr     (push_hdr),
      .i_snoop        (i_snoop),
      .i_snoop_hdr    (snoop_hdr),
      .i_beat_valid   (i_beat_valid),
      .i_beat_data    (beat_data),
      .i_beat_poison  ('0),
      .i_beat_log_bad (1'b0),
      .o_room         (room),
      .o_valid        (out_valid),
      .o_beat         (out_beat),
      .i_ready        (i_ready)
  );

  assign push = i_rst_n && i_push;
  assign snoop = i_rst_n && i_snoop;
  assign fill = i_rst_n && i_beat_valid;
  assign pop = i_rst_n && out_valid && i_ready;
  assign line_done = fill && fill_second_r;
  assign writes = (push ? count_t'(i_push_beats) : '0) + (snoop ? count_t'(1) : '0);
  assign count_nxt = count_r + writes - count_t'(pop);
  assign resv_nxt = resv_r + (i_resv ? count_t'(i_resv_beats) : '0) -
      (push ? count_t'(i_release_beats) : '0);

  // Reserve before pushing, keep within the depth, and send data only for lines that wait
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      if (i_resv) assume (i_resv_beats != '0 && int'(i_resv_beats) <= 2);
      if (i_push) begin
        assume (i_push_beats != '0 && int'(i_push_beats) <= 2);
        assume (i_push_beats <= i_release_beats);
        assume (int'(i_release_beats) <= int'(resv_r) + (i_resv ? int'(i_resv_beats) : 0));
        assume (!i_push_data || i_push_beats == pb_beats_t'(2));
      end
      assume (int'(count_r) + int'(writes) + int'(resv_nxt) <= DEPTH);
      if (i_beat_valid) assume (lines_r != '0);
    end
  end

  // Keep the shadow counts
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      count_r <= '0;
      resv_r <= '0;
      lines_r <= '0;
      fill_second_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      resv_r <= resv_nxt;
      lines_r <= lines_r + count_t'(push && i_push_data) - count_t'(line_done);
      fill_second_r <= fill_second_r ^ fill;
    end
  end

  initial started_r = 1'b0;

  // Pick one entry of this cycle's writes to follow
  assign track_push = push && i_track && ((i_track_pick == PICK_FIRST) ||
      ((i_track_pick == PICK_SECOND) && (i_push_beats == pb_beats_t'(2))));
  assign track_snoop = snoop && i_track && (i_track_pick == PICK_SNOOP);
  assign track = (track_push || track_snoop) && !tracked_r && !tracked_done_r;
  assign tracked_pop = pop && tracked_r && (ahead_r == '0);
  assign tracked_fill = fill && tracked_r && tracked_data_r && !tracked_filled_r &&
      (lines_ahead_r == '0) && (fill_second_r == tracked_second_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
      tracked_done_r <= 1'b0;
      ahead_r <= '0;
      lines_ahead_r <= '0;
      tracked_filled_r <= 1'b0;
    end else if (track) begin
      tracked_r <= 1'b1;
      tracked_filled_r <= 1'b0;
      if (track_push) begin
        ahead_r <= count_r - count_t'(pop) + ((i_track_pick == PICK_SECOND) ? count_t'(1) : '0);
        tracked_kind_r <= i_push_kind;
        tracked_id_r <= i_push_id;
        tracked_second_r <= (i_track_pick == PICK_SECOND);
        tracked_last_r <= (i_track_pick == PICK_SECOND) || (i_push_beats == pb_beats_t'(1));
        tracked_data_r <= i_push_data;
      end else begin
        ahead_r <= count_r - count_t'(pop) + (push ? count_t'(i_push_beats) : '0);
        tracked_kind_r <= i_snoop_kind;
        tracked_id_r <= '0;
        tracked_second_r <= 1'b0;
        tracked_last_r <= 1'b1;
        tracked_data_r <= 1'b0;
      end
      lines_ahead_r <= lines_r - count_t'(line_done);
    end else if (tracked_r) begin
      if (tracked_pop) begin
        tracked_r <= 1'b0;
        tracked_done_r <= 1'b1;
      end else if (pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
      if (line_done && (lines_ahead_r != '0)) begin
        lines_ahead_r <= lines_ahead_r - 1'b1;
      end
      if (tracked_fill) begin
        tracked_filled_r <= 1'b1;
        tracked_beat_r <= i_beat_data;
      end
    end
  end

  // Check room and order
  a_room :
  assert property (@(posedge i_clk) !i_rst_n || (int'(room) == DEPTH - int'(count_r) - int'(resv_r)));

  a_tracked_inside :
  assert property (@(posedge i_clk) !i_rst_n || !tracked_r || (ahead_r < count_r));

  a_order :
  assert property (@(posedge i_clk) !tracked_pop || ((out_beat.kind == tracked_kind_r) &&
      (out_beat.id == tracked_id_r) && (out_beat.beat == tracked_second_r) &&
      (out_beat.last == tracked_last_r)));

  a_data :
  assert property (@(posedge i_clk) !tracked_pop || !tracked_data_r ||
      (tracked_filled_r && (out_beat.data[DATA_W-1:0] == tracked_beat_r)));

endmodule
