// Ordered instruction-side queue

module pb_port_iside_queue
  import pb_pkg::*;
  import pb_port_pkg::*;
#(
    parameter int DEPTH = ISIDE_QUEUE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fetch lane from the crossbar
    input  logic          i_lane_valid,
    input  pb_lane_beat_t i_lane_beat,
    input  pb_bank_t      i_lane_bank,
    output logic          o_lane_ready,

    // SVB lines and kills
    output logic          o_svb_room,
    input  logic          i_svb_reserve,
    input  logic          i_svb_beat_valid,
    input  pb_fetch_rsp_t i_svb_beat,
    output logic          o_kill_valid,
    output pb_line_addr_t o_kill_addr,

    // Toward the pins
    output logic          o_rsp_valid,
    output pb_fetch_rsp_t o_rsp,
    output logic          o_inval_valid,
    output pb_snoop_t     o_inval,
    input  logic          i_inval_take
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SVB_LINES = DEPTH / BEATS_PER_LINE;
  localparam int LINE_PTR_W = (SVB_LINES > 1) ? $clog2(SVB_LINES) : 1;
  localparam int LINE_COUNT_W = $clog2(SVB_LINES + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LINE_PTR_W-1:0] line_ptr_t;
  typedef logic [DEPTH-1:0] entry_mask_t;

  function automatic ptr_t ptr_add(ptr_t ptr, int step);
    int sum;
    sum = int'(ptr) + step;
    if (sum >= DEPTH) sum -= DEPTH;
    return ptr_t'(sum);
  endfunction

  function automatic line_ptr_t line_next(line_ptr_t ptr);
    return (int'(ptr) == SVB_LINES - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Entries
  pb_fetch_rsp_t                    rsp_r           [    DEPTH];
  pb_snoop_tag_t                    tag_r           [    DEPTH];
  pb_line_addr_t                    addr_r          [    DEPTH];
  logic          [       DEPTH-1:0] filled_r;
  logic          [       DEPTH-1:0] filled_nxt;
  logic          [       DEPTH-1:0] inval_r;
  logic          [       DEPTH-1:0] inval_nxt;
  ptr_t                             head_r;
  ptr_t                             head_nxt;
  entry_mask_t                      head_onehot_r;
  entry_mask_t                      head_onehot_nxt;
  logic                             head_fetch_r;
  logic                             head_fetch_nxt;
  logic                             head_inval_r;
  logic                             head_inval_nxt;
  ptr_t                             tail_r;
  ptr_t                             tail_nxt;
  count_t                           count_r;
  count_t                           count_nxt;
  count_t                           count_kept;
  logic          [       DEPTH-1:0] filled_kept;
  logic          [       DEPTH-1:0] inval_kept;

  // Slot kept for the second beat of a lane line
  logic                             lane_open_r;
  logic                             lane_open_nxt;
  ptr_t                             lane_slot_r;
  ptr_t                             lane_slot_nxt;

  // First entry of each SVB line still waiting for data
  ptr_t                             svb_start_r     [SVB_LINES];
  line_ptr_t                        svb_wr_r;
  line_ptr_t                        svb_wr_nxt;
  line_ptr_t                        svb_rd_r;
  line_ptr_t                        svb_rd_nxt;
  logic          [LINE_COUNT_W-1:0] svb_lines_r;
  logic          [LINE_COUNT_W-1:0] svb_lines_nxt;
  logic                             svb_beat_r;
  logic                             svb_beat_nxt;
  ptr_t                             svb_at;
  ptr_t                             svb_fill_at;

  // Lane beat
  logic                             lane_inval;
  logic                             lane_last;
  logic                             lane_take;
  count_t                           lane_need;
  count_t                           lane_alloc;
  pb_fetch_rsp_t                    lane_rsp;
  pb_snoop_tag_t                    lane_tag;
  logic                             lane_write;
  ptr_t                             lane_write_at;

  // Head
  logic                             queue_empty;
  logic                             head_fetch;
  logic                             head_inval;
  logic                             head_slot;
  logic                             bypass_new;
  logic                             bypass_slot;
  logic                             pop;
  count_t                           free;
  pb_fetch_rsp_t                    head_rsp;
  pb_snoop_tag_t                    head_tag;
  pb_line_addr_t                    head_addr;

  // Classify the lane beat
  assign lane_inval = (i_lane_beat.kind == LB_INVALIDATE_I);
  assign lane_last = i_lane_beat.last;
  assign lane_tag = pb_snoop_tag_t'(pb_port_snoop_tag_t
'{bank: i_lane_bank, tracker: i_lane_beat.tracker}
      );

  always_comb begin
    lane_rsp          = '0;
    lane_rsp.id       = i_lane_beat.id[FETCH_ID_W-1:0];
    lane_rsp.beat     = i_lane_beat.beat;
    lane_rsp.data     = i_lane_beat.data;
    lane_rsp.poison   = i_lane_beat.poison;
    lane_rsp.streamed = 1'b0;
  end

  // Look at the head. What it presents is registered, because the room of
  // every lookup and lane beat depends on it.
  assign queue_empty = (count_r == '0);
  assign head_fetch  = head_fetch_r;
  assign head_inval  = head_inval_r;
  assign head_slot   = lane_open_r && !queue_empty && (head_r == lane_slot_r);

  // Count the entries a new lane message takes. A fetch beat that finds the
  // queue empty goes straight to the pins and keeps only a slot for its
  // second beat.
  always_comb begin
    if (lane_open_r) begin
      lane_need = '0;
    end else if (lane_inval) begin
      lane_need = count_t'(1);
    end else if (queue_empty) begin
      lane_need = lane_last ? '0 : count_t'(1);
    end else begin
      lane_need = lane_last ? count_t'(1) : count_t'(2);
    end
  end

  // Take the lane beat when it fits, and leave the SVB the rest
  assign free = count_t'(DEPTH) - count_r + count_t'(head_fetch);
  assign o_lane_ready = lane_open_r || (lane_need <= free);
  assign lane_take = i_lane_valid && o_lane_ready;
  assign lane_alloc = lane_take ? lane_need : '0;
  assign o_svb_room = ((free - lane_alloc) >= count_t'(BEATS_PER_LINE));

  // An empty queue and an open slot always take the lane, so the bypass
  // needs no room
  assign bypass_new = i_lane_valid && !lane_open_r && !lane_inval && queue_empty;
  assign bypass_slot = i_lane_valid && lane_open_r && head_slot;
  assign lane_write = lane_take && !lane_inval && !bypass_new && !bypass_slot;
  assign lane_write_at = lane_open_r ? lane_slot_r : tail_r;

  // Kill the SVB copy as an InvalidateI enters
  assign o_kill_valid = lane_take && !lane_open_r && lane_inval;
  assign o_kill_addr = i_lane_beat.addr;

  // Drive the pins from the head, or from the lane when nothing is ahead
  // Select the head's contents by the one-hot copy of its pointer
  always_comb begin
    head_rsp  = '0;
    head_tag  = '0;
    head_addr = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (head_onehot_r[entry]) begin
        head_rsp  = head_rsp | rsp_r[entry];
        head_tag  = head_tag | tag_r[entry];
        head_addr = head_addr | addr_r[entry];
      end
    end
  end

  assign o_rsp_valid = head_fetch || bypass_new || bypass_slot;
  assign o_rsp = (bypass_new || bypass_slot) ? lane_rsp : head_rsp;
  assign o_inval_valid = head_inval;

  always_comb begin
    o_inval      = '0;
    o_inval.kind = SNP_INVALIDATE_I;
    o_inval.tag  = head_tag;
    o_inval.addr = head_addr;
  end

  assign pop = head_fetch || bypass_slot || (head_inval && i_inval_take);

  // Place SVB lines behind this cycle's lane entries
  assign svb_at = ptr_add(tail_r, int'(lane_alloc));
  assign svb_fill_at = ptr_add(svb_start_r[svb_rd_r], int'(svb_beat_r));

  // Update entry state, first without this cycle's SVB reservation
  always_comb begin
    filled_kept = filled_r;
    inval_kept = inval_r;
    lane_open_nxt = lane_open_r;
    lane_slot_nxt = lane_slot_r;

    // Free the head
    if (pop) begin
      filled_kept[head_r] = 1'b0;
    end

    // Place the lane beat, with a slot for the rest of its line
    if (lane_take) begin
      if (lane_open_r) begin
        lane_open_nxt = !lane_last;
        if (!bypass_slot) begin
          filled_kept[lane_slot_r] = 1'b1;
        end
      end else if (lane_inval) begin
        filled_kept[tail_r] = 1'b1;
        inval_kept[tail_r]  = 1'b1;
      end else if (queue_empty) begin
        if (!lane_last) begin
          filled_kept[tail_r] = 1'b0;
          inval_kept[tail_r] = 1'b0;
          lane_open_nxt = 1'b1;
          lane_slot_nxt = tail_r;
        end
      end else begin
        filled_kept[tail_r] = 1'b1;
        inval_kept[tail_r]  = 1'b0;
        if (!lane_last) begin
          filled_kept[ptr_add(tail_r, 1)] = 1'b0;
          inval_kept[ptr_add(tail_r, 1)] = 1'b0;
          lane_open_nxt = 1'b1;
          lane_slot_nxt = ptr_add(tail_r, 1);
        end
      end
    end

    // Fill the beats of reserved SVB lines as they come
    if (i_svb_beat_valid) begin
      filled_kept[svb_fill_at] = 1'b1;
    end
  end

  // Reserve an SVB line behind this cycle's lane entries
  always_comb begin
    filled_nxt = filled_kept;
    inval_nxt  = inval_kept;
    if (i_svb_reserve) begin
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        filled_nxt[ptr_add(svb_at, beat)] = 1'b0;
        inval_nxt[ptr_add(svb_at, beat)]  = 1'b0;
      end
    end
  end

  // Advance pointers
  always_comb begin
    head_nxt = pop ? ptr_add(head_r, 1) : head_r;
    head_onehot_nxt = pop ? {head_onehot_r[DEPTH-2:0], head_onehot_r[DEPTH-1]} : head_onehot_r;
    tail_nxt = ptr_add(tail_r, int'(lane_alloc) + (i_svb_reserve ? BEATS_PER_LINE : 0));
    count_kept = count_r + lane_alloc - count_t'(pop);
    count_nxt = count_kept;
    if (i_svb_reserve) begin
      count_nxt = count_nxt + count_t'(BEATS_PER_LINE);
    end

    svb_wr_nxt = i_svb_reserve ? line_next(svb_wr_r) : svb_wr_r;
    svb_beat_nxt = i_svb_beat_valid ? !svb_beat_r : svb_beat_r;
    svb_rd_nxt = (i_svb_beat_valid && svb_beat_r) ? line_next(svb_rd_r) : svb_rd_r;
    svb_lines_nxt = svb_lines_r + LINE_COUNT_W'(i_svb_reserve) -
        LINE_COUNT_W'(i_svb_beat_valid && svb_beat_r);
  end

  // Find what the head will present next cycle. The reservation is left
  // out, because it comes late from the SVB and cannot change the answer: a
  // line is reserved only with room for it, so its entries become the head
  // only when the queue holds nothing else, and they are not filled.
  assign head_fetch_nxt = (count_kept != '0) && filled_kept[head_nxt] && !inval_kept[head_nxt];
  assign head_inval_nxt = (count_kept != '0) && filled_kept[head_nxt] && inval_kept[head_nxt];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r      <= '0;
      inval_r       <= '0;
      head_r        <= '0;
      head_onehot_r <= entry_mask_t'(1);
      head_fetch_r  <= 1'b0;
      head_inval_r  <= 1'b0;
      tail_r        <= '0;
      count_r       <= '0;
      lane_open_r   <= 1'b0;
      lane_slot_r   <= '0;
      svb_wr_r      <= '0;
      svb_rd_r      <= '0;
      svb_lines_r   <= '0;
      svb_beat_r    <= 1'b0;
    end else begin
      filled_r      <= filled_nxt;
      inval_r       <= inval_nxt;
      head_r        <= head_nxt;
      head_onehot_r <= head_onehot_nxt;
      head_fetch_r  <= head_fetch_nxt;
      head_inval_r  <= head_inval_nxt;
      tail_r        <= tail_nxt;
      count_r       <= count_nxt;
      lane_open_r   <= lane_open_nxt;
      lane_slot_r   <= lane_slot_nxt;
      svb_wr_r      <= svb_wr_nxt;
      svb_rd_r      <= svb_rd_nxt;
      svb_lines_r   <= svb_lines_nxt;
      svb_beat_r    <= svb_beat_nxt;
    end
  end

  // Write entry contents
  always_ff @(posedge i_clk) begin
    if (lane_write) begin
      rsp_r[lane_write_at] <= lane_rsp;
    end
    if (o_kill_valid) begin
      tag_r[tail_r]  <= lane_tag;
      addr_r[tail_r] <= i_lane_beat.addr;
    end
    if (i_svb_beat_valid) begin
      rsp_r[svb_fill_at] <= i_svb_beat;
    end
    if (i_svb_reserve) begin
      svb_start_r[svb_wr_r] <= svb_at;
    end
  end

  logic unused_lane;
  assign unused_lane = ^{i_lane_beat.id[REQ_ID_W-1:FETCH_ID_W], i_lane_beat.grant,
                         i_lane_beat.idx_ptr, i_lane_beat.log_bad};

  // Parameter checks
  if (DEPTH < 2 * BEATS_PER_LINE || DEPTH % BEATS_PER_LINE != 0) begin : g_bad_depth
    $error("pb_port_iside_queue: DEPTH %0d must be a multiple of two lines' beats", DEPTH);
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(count_r) <= DEPTH)
  else $error("pb_port_iside_queue: %0d entries in a queue of %0d", count_r, DEPTH);

  // The fetch lane carries fetch data and InvalidateI only, an InvalidateI in one transfer
  a_lane_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_lane_valid |-> i_lane_beat.kind inside {LB_FETCH_DATA, LB_INVALIDATE_I})
  else $error("pb_port_iside_queue: lane kind %0d on the fetch lane", i_lane_beat.kind);

  a_inval_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_lane_valid && lane_inval |-> lane_last)
  else $error("pb_port_iside_queue: InvalidateI of more than one transfer");

  // The second beat of a lane line arrives in the cycle after the first
  a_lane_line_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    lane_open_r |-> i_lane_valid && !lane_inval && lane_last && i_lane_beat.beat)
  else $error("pb_port_iside_queue: second beat of a fetch line did not follow the first");

  // SVB lines are reserved with room and filled in order, two beats in two cycles
  a_svb_reserve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_svb_reserve |-> o_svb_room)
  else $error("pb_port_iside_queue: SVB line reserved without room");

  a_svb_beat_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_svb_beat_valid |-> svb_lines_r != '0 && i_svb_beat.beat == svb_beat_r)
  else
    $error(
        "pb_port_iside_queue: SVB beat %0d with %0d lines reserved", i_svb_beat.beat, svb_lines_r
    );

  a_svb_line_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_svb_beat_valid && !svb_beat_r |=> i_svb_beat_valid)
  else $error("pb_port_iside_queue: SVB beat 1 did not follow beat 0");

  // The pins see a fetch beat or an InvalidateI, and the beats of a line together
  a_pins_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !(o_rsp_valid && o_inval_valid))
  else $error("pb_port_iside_queue: fetch beat and InvalidateI in one cycle");

  a_rsp_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_rsp_valid && !o_rsp.beat |=> o_rsp_valid && o_rsp.beat && o_rsp.id == $past(
      o_rsp.id
  ))
  else $error("pb_port_iside_queue: fetch beat 1 did not follow beat 0 on the pins");

  // The registered head matches the entry its pointer names
  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    head_onehot_r == entry_mask_t'(1) << head_r)
  else $error("pb_port_iside_queue: one-hot head %b for head %0d", head_onehot_r, head_r);

  a_head_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    head_fetch_r == (!queue_empty && filled_r[head_r] && !inval_r[head_r]) &&
      head_inval_r == (!queue_empty && filled_r[head_r] && inval_r[head_r]))
  else
    $error(
        "pb_port_iside_queue: head presents fetch %0b InvalidateI %0b for entry %0d",
        head_fetch_r,
        head_inval_r,
        head_r
    );

  // A reservation never takes the entry that a beat of an older line fills
  a_fill_outside_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_svb_reserve && i_svb_beat_valid |-> svb_fill_at != svb_at &&
      svb_fill_at != ptr_add(
      svb_at, 1
  ))
  else $error("pb_port_iside_queue: SVB beat fills entry %0d as it is reserved", svb_fill_at);

  a_bypass_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (bypass_new || bypass_slot) |-> lane_take)
  else $error("pb_port_iside_queue: lane beat bypassed without being taken");

  a_take_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_inval_take |-> o_inval_valid)
  else $error("pb_port_iside_queue: InvalidateI taken that the queue did not offer");
`endif

endmodule
