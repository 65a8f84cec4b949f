// Bank response lanes

module pb_bank_lanes
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_resv_valid,
    input  pb_bk_lane_resv_t  i_resv,
    output pb_lane_room_t     o_room            [NUM_CORES][NUM_LANES],
    input  logic              i_push_valid,
    input  pb_bk_lane_push_t  i_push,
    input  logic              i_snoop_push_valid,
    input  pb_bk_snoop_push_t i_snoop_push,
    input  logic              i_pointer_valid,
    input  pb_bk_lane_push_t  i_pointer,
    input  logic              i_beat_valid,
    input  pb_bk_beat_t       i_beat,
    output logic              o_lane_valid      [NUM_CORES][NUM_LANES],
    output pb_lane_beat_t     o_lane_beat       [NUM_CORES][NUM_LANES],
    input  logic              i_lane_ready      [NUM_CORES][NUM_LANES]
);

  pb_lane_beat_t push_hdr;
  pb_lane_beat_t inv_i_hdr;
  pb_lane_beat_t snoop_d_hdr;
  pb_lane_beat_t pointer_hdr;

  // Build the header of an answer
  always_comb begin
    push_hdr = '0;
    push_hdr.kind = i_push.kind;
    push_hdr.id = i_push.id;
    push_hdr.addr = i_push.addr;
    push_hdr.tracker = i_push.tracker;
    push_hdr.grant = i_push.grant;
    push_hdr.idx_ptr = i_push.idx_ptr;
    push_hdr.log_bad = i_push.log_bad;
  end

  // Build the snoop headers
  always_comb begin
    inv_i_hdr = '0;
    inv_i_hdr.kind = LB_INVALIDATE_I;
    inv_i_hdr.addr = i_snoop_push.addr;
    inv_i_hdr.tracker = i_snoop_push.tracker;
    inv_i_hdr.last = 1'b1;
    snoop_d_hdr = inv_i_hdr;
    snoop_d_hdr.kind = (i_snoop_push.snoop_d_kind == SNP_SHARED) ? LB_SNOOP_SHARED : LB_SNOOP_INV_D;
  end

  // Build the early pointer of a demand fetch, which takes the unreserved
  // header write of the prefetch lane
  always_comb begin
    pointer_hdr = '0;
    pointer_hdr.kind = LB_POINTER;
    pointer_hdr.id = i_pointer.id;
    pointer_hdr.addr = i_pointer.addr;
    pointer_hdr.idx_ptr = i_pointer.idx_ptr;
    pointer_hdr.last = 1'b1;
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      localparam pb_lane_e LANE = pb_lane_e'(lane);

      logic          resv;
      logic          push;
      logic          snoop;
      logic          beat_valid;
      pb_lane_beat_t snoop_hdr;

      // Route the writes of this lane
      assign resv = i_resv_valid && (i_resv.core == pb_core_t'(core)) && (i_resv.lane == LANE);
      assign push = i_push_valid && (i_push.core == pb_core_t'(core)) && (i_push.lane == LANE);
      assign beat_valid = i_beat_valid && (i_beat.core == pb_core_t'(core)) &&
          (i_beat.lane == LANE);
      if (LANE == LANE_FETCH) begin : g_inv_i
        assign snoop = i_snoop_push_valid && i_snoop_push.inv_i[core];
        assign snoop_hdr = inv_i_hdr;
      end else if (LANE == LANE_DATA) begin : g_snoop_d
        assign snoop = i_snoop_push_valid && i_snoop_push.snoop_d[core];
        assign snoop_hdr = snoop_d_hdr;
      end else begin : g_pointer
        assign snoop = i_pointer_valid && (i_pointer.core == pb_core_t'(core));
        assign snoop_hdr = pointer_hdr;
      end

      pb_bank_lane u_lane (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_resv         (resv),
          .i_resv_beats   (i_resv.beats),
          .i_push         (push),
          .i_push_beats   (i_push.beats),
          .i_release_beats(i_push.resv_beats),
          .i_push_data    (i_push.data),
          .i_push_hdr     (push_hdr),
          .i_snoop        (snoop),
          .i_snoop_hdr    (snoop_hdr),
          .i_beat_valid   (beat_valid),
          .i_beat_data    (i_beat.data),
          .i_beat_poison  (i_beat.poison),
          .i_beat_log_bad (i_beat.log_bad),
          .o_room         (o_room[core][lane]),
          .o_valid        (o_lane_valid[core][lane]),
          .o_beat         (o_lane_beat[core][lane]),
          .i_ready        (i_lane_ready[core][lane])
      );
    end
  end

  // Fields of the early pointer that its header does not carry
  logic unused_pointer;
  assign unused_pointer = ^{i_pointer.lane, i_pointer.resv_beats, i_pointer.beats, i_pointer.data,
                            i_pointer.kind, i_pointer.tracker, i_pointer.grant, i_pointer.log_bad};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // The early pointer goes to the prefetch lane only
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_pointer_valid |-> i_pointer.lane == LANE_PREFETCH && i_pointer.kind == LB_POINTER &&
      i_pointer.idx_ptr.valid)
  else $error("pb_bank_lanes: early pointer without a pointer or off the prefetch lane");

  // A push holds at most one line
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_push_valid |-> i_push.beats <= pb_beats_t'(2))
  else $error("pb_bank_lanes: push of more than one line");
`endif

endmodule
