// Response lane order checker

module pb_bank_lane_order_sva
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_push,
    input pb_beats_t       i_push_beats,
    input logic            i_push_data,
    input pb_lane_beat_t   i_push_hdr,
    input logic            i_snoop,
    input pb_lane_beat_t   i_snoop_hdr,
    input logic            i_beat_valid,
    input pb_beat_data_t   i_beat_data,
    input pb_beat_poison_t i_beat_poison,
    input logic            o_valid,
    input pb_lane_beat_t   o_beat,
    input logic            i_ready
);

  typedef struct {
    pb_lane_beat_t beat;
    logic          wait_data;
  } expect_t;

  expect_t       expected_q   [$];
  int            line_seq_q   [$];
  int            base_seq_r;
  logic          fill_second_r;
  logic          pop;
  logic          head_ready;
  logic          head_match;
  logic          fill_known;
  pb_lane_beat_t head;

  assign pop = o_valid && i_ready;

  // Compare the head with the oldest expected entry
  always_comb begin
    head_ready = (expected_q.size() != 0) && !expected_q[0].wait_data;
    head = (expected_q.size() != 0) ? expected_q[0].beat : '0;
    head_match = head_ready && (o_beat.kind == head.kind) && (o_beat.id == head.id) &&
        (o_beat.addr == head.addr) && (o_beat.tracker == head.tracker) &&
        (o_beat.grant == head.grant) && (o_beat.beat == head.beat) &&
        (o_beat.last == head.last) && (o_beat.data == head.data) &&
        (o_beat.poison == head.poison);
    fill_known = (line_seq_q.size() != 0) &&
        (line_seq_q[0] + int'(fill_second_r) - base_seq_r < expected_q.size());
  end

  // Keep the entries in write order, and fill the lines in push order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_q.delete();
      line_seq_q.delete();
      base_seq_r <= 0;
      fill_second_r <= 1'b0;
    end else begin
      int      seq;
      expect_t item;
      seq = base_seq_r + expected_q.size();

      // Fill the oldest line waiting for data
      if (i_beat_valid && fill_known) begin
        int index;
        index = line_seq_q[0] + int'(fill_second_r) - base_seq_r;
        expected_q[index].beat.data = i_beat_data;
        expected_q[index].beat.poison = i_beat_poison;
        expected_q[index].wait_data = 1'b0;
        if (fill_second_r) begin
          void'(line_seq_q.pop_front());
        end
      end
      if (i_beat_valid) begin
        fill_second_r <= !fill_second_r;
      end

      // Take the head
      if (pop && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
        base_seq_r <= base_seq_r + 1;
      end

      // Add this cycle's answer, then its snoop
      if (i_push) begin
        if (i_push_data) begin
          line_seq_q.push_back(seq);
        end
        for (int beat = 0; beat < int'(i_push_beats); beat++) begin
          item.beat = i_push_hdr;
          item.beat.beat = (beat == 1);
          item.beat.last = (beat + 1 == int'(i_push_beats));
          item.wait_data = i_push_data;
          expected_q.push_back(item);
        end
      end
      if (i_snoop) begin
        item.beat = i_snoop_hdr;
        item.wait_data = 1'b0;
        expected_q.push_back(item);
      end
    end
  end

  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) pop |-> head_match)
  else $error("pb_bank_lane_order_sva: head kind %0d id %0h beat %0b is not the next expected (kind %0d id %0h beat %0b)",
              o_beat.kind, o_beat.id, o_beat.beat, head.kind, head.id, head.beat);

  a_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) o_valid == head_ready)
  else $error("pb_bank_lane_order_sva: valid %0b with %0d entries expected", o_valid, expected_q.size());

  a_fill_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_beat_valid |-> fill_known)
  else $error("pb_bank_lane_order_sva: data beat for no line");

endmodule

bind pb_bank_lane pb_bank_lane_order_sva u_order_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push       (i_push),
    .i_push_beats (i_push_beats),
    .i_push_data  (i_push_data),
    .i_push_hdr   (i_push_hdr),
    .i_snoop      (i_snoop),
    .i_snoop_hdr  (i_snoop_hdr),
    .i_beat_valid (i_beat_valid),
    .i_beat_data  (i_beat_data),
    .i_beat_poison(i_beat_poison),
    .o_valid      (o_valid),
    .o_beat       (o_beat),
    .i_ready      (i_ready)
);
