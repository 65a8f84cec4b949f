// One bank response lane

module pb_bank_lane
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int DEPTH = LANE_DEPTH
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_resv,
    input  pb_beats_t       i_resv_beats,
    input  logic            i_push,
    input  pb_beats_t       i_push_beats,
    input  pb_beats_t       i_release_beats,
    input  logic            i_push_data,
    input  pb_lane_beat_t   i_push_hdr,
    input  logic            i_snoop,
    input  pb_lane_beat_t   i_snoop_hdr,
    input  logic            i_beat_valid,
    input  pb_beat_data_t   i_beat_data,
    input  pb_beat_poison_t i_beat_poison,
    input  logic            i_beat_log_bad,
    output pb_lane_room_t   o_room,
    output logic            o_valid,
    output pb_lane_beat_t   o_beat,
    input  logic            i_ready
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int LINES = DEPTH / 2;
  localparam int LINE_PTR_W = (LINES > 1) ? $clog2(LINES) : 1;
  localparam int LINE_COUNT_W = $clog2(LINES + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Entries
  pb_lane_beat_t entry_r[DEPTH];
  logic [DEPTH-1:0] filled_r;
  logic [DEPTH-1:0] filled_nxt;

  // Pointers and counts
  ptr_t wr_ptr_r;
  ptr_t wr_ptr_nxt;
  ptr_t rd_ptr_r;
  ptr_t rd_ptr_nxt;
  count_t count_r;
  count_t count_nxt;
  count_t resv_r;
  count_t resv_nxt;
  pb_lane_room_t room_r;
  pb_lane_room_t room_nxt;

  // Next count and room with and without a pop
  count_t count_keep;
  count_t count_pop;
  count_t count_ready;
  pb_lane_room_t room_keep;
  pb_lane_room_t room_pop;
  pb_lane_room_t room_ready;

  // Entries still waiting for data: start entry of each line, in order
  ptr_t line_start_r[LINES];
  logic [LINE_PTR_W-1:0] line_wr_r;
  logic [LINE_PTR_W-1:0] line_wr_nxt;
  logic [LINE_PTR_W-1:0] line_rd_r;
  logic [LINE_PTR_W-1:0] line_rd_nxt;
  logic [LINE_COUNT_W-1:0] line_count_r;
  logic [LINE_COUNT_W-1:0] line_count_nxt;
  logic fill_beat_r;
  logic fill_beat_nxt;
  ptr_t fill_ptr;

  logic pop;
  logic line_push;
  logic line_pop;
  count_t writes;

  function automatic ptr_t ptr_add(ptr_t ptr, int step);
    int sum;
    sum = int'(ptr) + step;
    if (sum >= DEPTH) sum -= DEPTH;
    return ptr_t'(sum);
  endfunction

  // Count the entries written this cycle
  assign writes = (i_push ? count_t'(i_push_beats) : '0) + (i_snoop ? count_t'(1) : '0);
  assign line_push = i_push && i_push_data && (i_push_beats == pb_beats_t'(2));
  assign fill_ptr = ptr_add(line_start_r[line_rd_r], fill_beat_r ? 1 : 0);
  assign line_pop = i_beat_valid && fill_beat_r;

  // Show the head once its data is in
  assign o_valid = (count_r != '0) && filled_r[rd_ptr_r];
  assign pop = o_valid && i_ready;
  assign o_beat = entry_r[rd_ptr_r];
  assign o_room = room_r;

  // Work out the count and room of both outcomes from registers and this cycle's writes
  always_comb begin
    resv_nxt = resv_r + (i_resv ? count_t'(i_resv_beats) : '0) -
        (i_push ? count_t'(i_release_beats) : '0);
    count_keep = count_r + writes;
    count_pop = count_r + writes - count_t'(1);
    room_keep = pb_lane_room_t'(DEPTH) - pb_lane_room_t'(count_keep) - pb_lane_room_t'(resv_nxt);
    room_pop = pb_lane_room_t'(DEPTH) - pb_lane_room_t'(count_pop) - pb_lane_room_t'(resv_nxt);
    count_ready = o_valid ? count_pop : count_keep;
    room_ready = o_valid ? room_pop : room_keep;
  end

  // Select by the ready last, because it comes late from the crossbar's lane arbiter. The select
  // is written as AND-OR so that synthesis does not share the two subtractions and put the ready
  // back into their carry chain.
  assign count_nxt = ({COUNT_W{i_ready}} & count_ready) | ({COUNT_W{!i_ready}} & count_keep);
  assign room_nxt  = ({LANE_ROOM_W{i_ready}} & room_ready) | ({LANE_ROOM_W{!i_ready}} & room_keep);

  // Advance pointers and line tracking
  always_comb begin
    wr_ptr_nxt = ptr_add(wr_ptr_r, int'(writes));
    rd_ptr_nxt = pop ? ptr_add(rd_ptr_r, 1) : rd_ptr_r;
    line_wr_nxt = line_wr_r;
    line_rd_nxt = line_rd_r;
    line_count_nxt = line_count_r;
    fill_beat_nxt = fill_beat_r;
    if (line_push) begin
      line_wr_nxt = (int'(line_wr_r) == LINES - 1) ? '0 : line_wr_r + 1'b1;
    end
    if (i_beat_valid) begin
      fill_beat_nxt = !fill_beat_r;
    end
    if (line_pop) begin
      line_rd_nxt = (int'(line_rd_r) == LINES - 1) ? '0 : line_rd_r + 1'b1;
    end
    line_count_nxt = line_count_r + LINE_COUNT_W'(line_push) - LINE_COUNT_W'(line_pop);
  end

  // Track which entries hold their data
  always_comb begin
    filled_nxt = filled_r;
    if (pop) begin
      filled_nxt[rd_ptr_r] = 1'b0;
    end
    if (i_beat_valid) begin
      filled_nxt[fill_ptr] = 1'b1;
    end
    if (i_push) begin
      for (int beat = 0; beat < 2; beat++) begin
        if (beat < int'(i_push_beats)) begin
          filled_nxt[ptr_add(wr_ptr_r, beat)] = !i_push_data;
        end
      end
    end
    if (i_snoop) begin
      filled_nxt[ptr_add(wr_ptr_r, i_push?int'(i_push_beats) : 0)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      resv_r <= '0;
      room_r <= pb_lane_room_t'(DEPTH);
      filled_r <= '0;
      line_wr_r <= '0;
      line_rd_r <= '0;
      line_count_r <= '0;
      fill_beat_r <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r <= count_nxt;
      resv_r <= resv_nxt;
      room_r <= room_nxt;
      filled_r <= filled_nxt;
      line_wr_r <= line_wr_nxt;
      line_rd_r <= line_rd_nxt;
      line_count_r <= line_count_nxt;
      fill_beat_r <= fill_beat_nxt;
    end
  end

  // Write headers, then data
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      for (int beat = 0; beat < 2; beat++) begin
        if (beat < int'(i_push_beats)) begin
          entry_r[ptr_add(wr_ptr_r, beat)] <= i_push_hdr;
          entry_r[ptr_add(wr_ptr_r, beat)].beat <= (beat == 1);
          entry_r[ptr_add(wr_ptr_r, beat)].last <= (beat + 1 == int'(i_push_beats));
        end
      end
    end
    if (i_snoop) begin
      entry_r[ptr_add(wr_ptr_r, i_push?int'(i_push_beats) : 0)] <= i_snoop_hdr;
    end
    if (i_beat_valid) begin
      entry_r[fill_ptr].data <= i_beat_data;
      entry_r[fill_ptr].poison <= i_beat_poison;
      entry_r[fill_ptr].log_bad <= entry_r[fill_ptr].log_bad | i_beat_log_bad;
    end
    if (line_push) begin
      line_start_r[line_wr_r] <= wr_ptr_r;
    end
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Room is never overdrawn
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(count_r) + int'(resv_r) <= DEPTH)
  else $error("pb_bank_lane: entries and reservations exceed the depth");

  // A release never exceeds what was reserved
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_push |-> int'(i_release_beats) <= int'(resv_r) + (i_resv ? int'(i_resv_beats) : 0))
  else $error("pb_bank_lane: release of room that was not reserved");

  // Data beats only for entries waiting for them
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_beat_valid |-> line_count_r != '0)
  else $error("pb_bank_lane: data beat with no entry waiting for it");

  // Data lines need both beats of a two-beat push
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_push && i_push_data |-> i_push_beats == pb_beats_t'(2))
  else $error("pb_bank_lane: data push of one beat");

  // The head is held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) o_valid && !i_ready |=> o_valid)
  else $error("pb_bank_lane: head dropped before it was taken");
`endif

endmodule
