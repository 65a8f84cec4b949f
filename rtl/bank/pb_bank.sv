// L2 bank

module pb_bank
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  pb_cfg_t            i_cfg,
    input  logic               i_fetch_valid        [NUM_CORES],
    output logic               o_fetch_ready        [NUM_CORES],
    input  pb_bank_req_t       i_fetch_req          [NUM_CORES],
    input  logic               i_data_valid         [NUM_CORES],
    output logic               o_data_ready         [NUM_CORES],
    input  pb_bank_req_t       i_data_req           [NUM_CORES],
    input  pb_line_t           i_data_line          [NUM_CORES],
    input  logic               i_low_valid          [NUM_CORES],
    output logic               o_low_ready          [NUM_CORES],
    input  pb_bank_req_t       i_low_req            [NUM_CORES],
    input  pb_line_t           i_low_line           [NUM_CORES],
    input  logic               i_index_valid,
    input  pb_bank_req_t       i_index_req,
    input  logic               i_promote_valid,
    input  pb_promote_t        i_promote,
    output logic               o_lane_valid         [NUM_CORES][NUM_LANES],
    output pb_lane_beat_t      o_lane_beat          [NUM_CORES][NUM_LANES],
    input  logic               i_lane_ready         [NUM_CORES][NUM_LANES],
    input  logic               i_snoop_rsp_valid    [NUM_CORES],
    input  pb_bank_snoop_rsp_t i_snoop_rsp          [NUM_CORES],
    output logic               o_fab_req_valid,
    input  logic               i_fab_req_ready,
    output pb_fab_req_t        o_fab_req,
    output logic               o_wb_valid,
    input  logic               i_wb_ready,
    output pb_wb_push_t        o_wb,
    input  logic               i_fab_data_valid,
    input  pb_fab_data_in_t    i_fab_data,
    input  logic               i_fab_comp_valid,
    input  pb_fab_comp_t       i_fab_comp,
    input  logic               i_ext_snoop_valid,
    output logic               o_ext_snoop_ready,
    input  pb_fab_snoop_t      i_ext_snoop,
    output logic               o_ext_snoop_rsp_valid,
    input  logic               i_ext_snoop_rsp_ready,
    output pb_ext_snoop_rsp_t  o_ext_snoop_rsp,
    output logic               o_comp_ack_valid,
    input  logic               i_comp_ack_ready,
    output pb_fab_id_t         o_comp_ack,
    output logic               o_stray_hold,
    input  logic               i_comp_ack_done_valid,
    input  pb_mshr_t           i_comp_ack_done,
    input  logic               i_walk_valid,
    output logic               o_walk_ready,
    input  pb_walk_req_t       i_walk,
    output logic               o_walk_rsp_valid,
    output pb_walk_rsp_t       o_walk_rsp,
    input  logic               i_wb_collect,
    output logic               o_walk_wb_live,
    output pb_bank_events_t    o_events,
    output logic               o_err_valid,
    output pb_err_report_t     o_err
);

  // Arbiter to tag pipeline
  logic issue_valid;
  pb_bk_op_t issue;
  pb_line_t issue_line;
  logic stall;
  logic slot_busy;
  logic fb_valid;
  pb_bk_fb_t fb;
  logic wake;

  // Lane room
  pb_lane_room_t lane_room[NUM_CORES][NUM_LANES];
  pb_lane_room_t issue_room[NUM_CORES][NUM_LANES];
  logic resv_valid;
  pb_bk_lane_resv_t resv;
  logic resv_valid_r;
  pb_bk_lane_resv_t resv_r;
  pb_beats_t resv_lane_r[NUM_CORES][NUM_LANES];
  logic lane_push_valid;
  pb_bk_lane_push_t lane_push;
  logic snoop_push_valid;
  pb_bk_snoop_push_t snoop_push;
  logic pointer_push_valid;
  pb_bk_lane_push_t pointer_push;
  logic beat_valid;
  pb_bk_beat_t beat;

  // MSHRs
  pb_bk_look_t look;
  pb_bk_mshr_look_t mshr_look;
  logic mshr_alloc_valid;
  pb_bk_mshr_alloc_t mshr_alloc;
  logic mshr_merge_valid;
  pb_bk_mshr_merge_t mshr_merge;
  logic mshr_wb_done_valid;
  pb_bk_wb_done_t mshr_wb_done;
  logic mshr_req_valid;
  pb_bk_mshr_req_t mshr_req;
  logic mshr_req_take;
  logic mshr_release;
  pb_mshr_t fill_idx;
  pb_line_t fill_line;

  // Trackers
  pb_bk_trk_look_t trk_look;
  logic trk_alloc_valid;
  pb_bk_trk_alloc_t trk_alloc;
  pb_tracker_t trk_info_idx;
  pb_bk_trk_info_t trk_info;
  logic coh_req_valid;
  pb_bk_coh_req_t coh_req;
  logic coh_req_take;
  logic coh_release;
  pb_tracker_t coh_idx;
  pb_line_t coh_line;

  // Data pipeline
  logic dcmd_valid;
  pb_bk_dcmd_t dcmd;
  pb_line_t dcmd_line;
  pb_out_room_t wb_room;
  pb_out_room_t snp_room;

  // Events and errors of the units
  pb_bank_events_t arb_events;
  pb_bank_events_t tag_events;
  pb_bank_events_t data_events;
  pb_bank_events_t mshr_events;
  logic tag_err_valid;
  pb_err_rec_t tag_err;
  logic data_err_valid;
  pb_err_report_t data_err;
  logic mshr_err_valid;
  pb_err_report_t mshr_err;
  logic coh_err_valid;
  pb_err_report_t coh_err;
  pb_err_kinds_t tag_err_kinds;
  pb_err_report_t err_nxt;
  logic err_valid_r;
  pb_err_report_t err_r;
  logic unused_fabric_ids;

  // Wake waiting requests on a release or on a CompAck leaving the fabric
  // pins, which frees a filled line
  assign wake = mshr_release || coh_release || i_comp_ack_done_valid;

  // Reserve the lane room a cycle after issue, and count the reservation on its
  // way against the room that the arbiter and the snoop check see. The lanes
  // update their room through an adder that the arbiter path cannot also hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_valid_r <= 1'b0;
    end else begin
      resv_valid_r <= resv_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resv_valid) begin
      resv_r <= resv;
    end
  end

  // Keep a copy of the reservation decoded by lane, so that each lane's room
  // reads a register of its own rather than the shared reservation
  always_ff @(posedge i_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!i_rst_n) begin
          resv_lane_r[core][lane] <= '0;
        end else begin
          resv_lane_r[core][lane] <= (resv_valid && (resv.core == pb_core_t'(core)) &&
                                      (resv.lane == pb_lane_e'(lane))) ? resv.beats : '0;
        end
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        issue_room[core][lane] = lane_room[core][lane] - pb_lane_room_t'(resv_lane_r[core][lane]);
      end
    end
  end

  pb_bank_arb u_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_fetch_valid    (i_fetch_valid),
      .o_fetch_ready    (o_fetch_ready),
      .i_fetch_req      (i_fetch_req),
      .i_data_valid     (i_data_valid),
      .o_data_ready     (o_data_ready),
      .i_data_req       (i_data_req),
      .i_data_line      (i_data_line),
      .i_low_valid      (i_low_valid),
      .o_low_ready      (o_low_ready),
      .i_low_req        (i_low_req),
      .i_low_line       (i_low_line),
      .i_index_valid    (i_index_valid),
      .i_index_req      (i_index_req),
      .i_promote_valid  (i_promote_valid),
      .i_promote        (i_promote),
      .i_walk_valid     (i_walk_valid),
      .o_walk_ready     (o_walk_ready),
      .i_walk           (i_walk),
      .i_ext_snoop_valid(i_ext_snoop_valid),
      .o_ext_snoop_ready(o_ext_snoop_ready),
      .i_ext_snoop      (i_ext_snoop),
      .i_mshr_req_valid (mshr_req_valid),
      .i_mshr_req       (mshr_req),
      .o_mshr_req_take  (mshr_req_take),
      .i_coh_req_valid  (coh_req_valid),
      .i_coh_req        (coh_req),
      .o_coh_req_take   (coh_req_take),
      .i_lane_room      (issue_room),
      .o_resv_valid     (resv_valid),
      .o_resv           (resv),
      .i_stall          (stall),
      .i_slot_busy      (slot_busy),
      .o_issue_valid    (issue_valid),
      .o_issue          (issue),
      .o_issue_line     (issue_line),
      .i_fb_valid       (fb_valid),
      .i_fb             (fb),
      .i_wake           (wake),
      .o_events         (arb_events)
  );

  pb_tag_pipe #(
      .BANK_ID(BANK_ID)
  ) u_tag_pipe (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_issue_valid       (issue_valid),
      .i_issue             (issue),
      .i_issue_line        (issue_line),
      .o_stall             (stall),
      .o_slot_busy         (slot_busy),
      .o_fb_valid          (fb_valid),
      .o_fb                (fb),
      .o_look              (look),
      .i_mshr_look         (mshr_look),
      .i_trk_look          (trk_look),
      .o_mshr_alloc_valid  (mshr_alloc_valid),
      .o_mshr_alloc        (mshr_alloc),
      .o_mshr_merge_valid  (mshr_merge_valid),
      .o_mshr_merge        (mshr_merge),
      .o_mshr_wb_done_valid(mshr_wb_done_valid),
      .o_mshr_wb_done      (mshr_wb_done),
      .o_trk_alloc_valid   (trk_alloc_valid),
      .o_trk_alloc         (trk_alloc),
      .o_trk_info_idx      (trk_info_idx),
      .i_trk_info          (trk_info),
      .o_lane_push_valid   (lane_push_valid),
      .o_lane_push         (lane_push),
      .o_snoop_push_valid  (snoop_push_valid),
      .o_snoop_push        (snoop_push),
      .o_pointer_push_valid(pointer_push_valid),
      .o_pointer_push      (pointer_push),
      .i_lane_room         (issue_room),
      .o_dcmd_valid        (dcmd_valid),
      .o_dcmd              (dcmd),
      .o_dcmd_line         (dcmd_line),
      .i_wb_room           (wb_room),
      .i_snp_room          (snp_room),
      .o_walk_rsp_valid    (o_walk_rsp_valid),
      .o_walk_rsp          (o_walk_rsp),
      .o_events            (tag_events),
      .o_err_valid         (tag_err_valid),
      .o_err               (tag_err)
  );

  pb_mshr #(
      .BANK_ID(BANK_ID)
  ) u_mshr (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_look               (look),
      .o_look               (mshr_look),
      .i_alloc_valid        (mshr_alloc_valid),
      .i_alloc              (mshr_alloc),
      .i_merge_valid        (mshr_merge_valid),
      .i_merge              (mshr_merge),
      .i_wb_done_valid      (mshr_wb_done_valid),
      .i_wb_done            (mshr_wb_done),
      .i_promote_valid      (i_promote_valid),
      .i_promote            (i_promote),
      .o_req_valid          (mshr_req_valid),
      .o_req                (mshr_req),
      .i_req_take           (mshr_req_take),
      .i_fb_valid           (fb_valid),
      .i_fb                 (fb),
      .i_fab_data_valid     (i_fab_data_valid),
      .i_fab_data           (i_fab_data),
      .i_fab_comp_valid     (i_fab_comp_valid),
      .i_fab_comp           (i_fab_comp),
      .o_fab_req_valid      (o_fab_req_valid),
      .i_fab_req_ready      (i_fab_req_ready),
      .o_fab_req            (o_fab_req),
      .o_comp_ack_valid     (o_comp_ack_valid),
      .i_comp_ack_ready     (i_comp_ack_ready),
      .o_comp_ack           (o_comp_ack),
      .o_stray_hold         (o_stray_hold),
      .i_comp_ack_done_valid(i_comp_ack_done_valid),
      .i_comp_ack_done      (i_comp_ack_done),
      .i_fill_idx           (fill_idx),
      .o_fill_line          (fill_line),
      .o_release            (mshr_release),
      .i_wb_collect         (i_wb_collect),
      .o_walk_wb_live       (o_walk_wb_live),
      .o_events             (mshr_events),
      .o_err_valid          (mshr_err_valid),
      .o_err                (mshr_err)
  );

  pb_coh #(
      .BANK_ID(BANK_ID)
  ) u_coh (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_look           (look),
      .o_look           (trk_look),
      .i_alloc_valid    (trk_alloc_valid),
      .i_alloc          (trk_alloc),
      .i_info_idx       (trk_info_idx),
      .o_info           (trk_info),
      .i_snoop_rsp_valid(i_snoop_rsp_valid),
      .i_snoop_rsp      (i_snoop_rsp),
      .o_req_valid      (coh_req_valid),
      .o_req            (coh_req),
      .i_req_take       (coh_req_take),
      .i_fb_valid       (fb_valid),
      .i_fb             (fb),
      .i_line_idx       (coh_idx),
      .o_line           (coh_line),
      .o_release        (coh_release),
      .o_err_valid      (coh_err_valid),
      .o_err            (coh_err)
  );

  pb_data_pipe #(
      .BANK_ID(BANK_ID)
  ) u_data_pipe (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cmd_valid          (dcmd_valid),
      .i_cmd                (dcmd),
      .i_cmd_line           (dcmd_line),
      .o_fill_idx           (fill_idx),
      .i_fill_line          (fill_line),
      .o_coh_idx            (coh_idx),
      .i_coh_line           (coh_line),
      .o_beat_valid         (beat_valid),
      .o_beat               (beat),
      .o_wb_valid           (o_wb_valid),
      .i_wb_ready           (i_wb_ready),
      .o_wb                 (o_wb),
      .o_wb_room            (wb_room),
      .o_ext_snoop_rsp_valid(o_ext_snoop_rsp_valid),
      .i_ext_snoop_rsp_ready(i_ext_snoop_rsp_ready),
      .o_ext_snoop_rsp      (o_ext_snoop_rsp),
      .o_snp_room           (snp_room),
      .o_events             (data_events),
      .o_err_valid          (data_err_valid),
      .o_err                (data_err)
  );

  pb_bank_lanes u_lanes (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_resv_valid      (resv_valid_r),
      .i_resv            (resv_r),
      .o_room            (lane_room),
      .i_push_valid      (lane_push_valid),
      .i_push            (lane_push),
      .i_snoop_push_valid(snoop_push_valid),
      .i_snoop_push      (snoop_push),
      .i_pointer_valid   (pointer_push_valid),
      .i_pointer         (pointer_push),
      .i_beat_valid      (beat_valid),
      .i_beat            (beat),
      .o_lane_valid      (o_lane_valid),
      .o_lane_beat       (o_lane_beat),
      .i_lane_ready      (i_lane_ready)
  );

  // Merge the event pulses
  assign o_events = arb_events | tag_events | data_events | mshr_events;

  // Merge the reports of the units: count them all, collect their kinds and keep the record of
  // the first unit with a report, tag pipeline first
  always_comb begin
    tag_err_kinds = '0;
    if (tag_err_valid) begin
      tag_err_kinds[tag_err.kind] = 1'b1;
    end
    err_nxt.count = pb_err_count_t'(tag_err_valid) + data_err.count + mshr_err.count +
        coh_err.count;
    err_nxt.kinds = tag_err_kinds | data_err.kinds | mshr_err.kinds | coh_err.kinds;
    err_nxt.fabric_ids = mshr_err.fabric_ids;
    if (tag_err_valid) begin
      err_nxt.rec = tag_err;
    end else if (data_err_valid) begin
      err_nxt.rec = data_err.rec;
    end else if (mshr_err_valid) begin
      err_nxt.rec = mshr_err.rec;
    end else begin
      err_nxt.rec = coh_err.rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else begin
      err_valid_r <= tag_err_valid || data_err_valid || mshr_err_valid || coh_err_valid;
      err_r <= err_nxt;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Take stray fabric IDs from the MSHRs alone, the only unit that checks them
  assign unused_fabric_ids = ^{data_err.fabric_ids, coh_err.fabric_ids};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Nothing is accepted in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !o_walk_ready && !o_ext_snoop_ready)
  else $error("pb_bank: a queue is ready during reset");

  // A report counts at least one report of each kind it shows, and its record is one of them
  int kinds_shown;

  always_comb kinds_shown = $countones(o_err.kinds);

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (o_err_valid == (o_err.count != '0)) && (int'(o_err.count) <= ERR_BANK_REPORTS) &&
      (int'(o_err.count) >= kinds_shown))
  else $error("pb_bank: error report of %0d with kinds %h", o_err.count, o_err.kinds);

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_err_valid |-> o_err.kinds[o_err.rec.kind] && (o_err.rec.bank == pb_bank_t'(BANK_ID)))
  else $error("pb_bank: error record %s of bank %0d", o_err.rec.kind.name(), o_err.rec.bank);

  // The lane copy of the reservation equals the reservation's decode
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_resv_check
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
          resv_lane_r[core][lane] == ((resv_valid_r && (resv_r.core == pb_core_t'(core)) &&
                                       (resv_r.lane == pb_lane_e'(lane))) ? resv_r.beats : '0))
      else
        $error("pb_bank: lane copy of the reservation differs for core %0d lane %0d", core, lane);
    end
  end

  // Handshakes out of the bank hold until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
      o_wb
  ))
  else $error("pb_bank: writeback push changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_fab_req_valid && !i_fab_req_ready |=> o_fab_req_valid && $stable(
      o_fab_req
  ))
  else $error("pb_bank: fabric request changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_ext_snoop_rsp_valid && !i_ext_snoop_rsp_ready |=>
      o_ext_snoop_rsp_valid && $stable(
      o_ext_snoop_rsp
  ))
  else $error("pb_bank: snoop answer changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_comp_ack_valid && !i_comp_ack_ready |=> o_comp_ack_valid && $stable(
      o_comp_ack
  ))
  else $error("pb_bank: CompAck changed before it was taken");

  // Show a flushed line's write-back from the cycle after its walker answer, which leaves
  // T3 with the line's push toward the writeback buffer
  a_walk_answer_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_walk_rsp_valid && dcmd_valid && dcmd.to_wb |=> o_walk_wb_live)
  else $error("pb_bank: walker answer of a flushed line before its write-back shows");

  // Compare a held lane beat with a registered copy. Verilator 5.052 reports
  // $stable changes here that the held beats do not show.
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_lane_check
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      logic hold_r;
      pb_lane_beat_t held_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          hold_r <= 1'b0;
        end else begin
          hold_r <= o_lane_valid[core][lane] && !i_lane_ready[core][lane];
        end
      end

      always_ff @(posedge i_clk) begin
        held_r <= o_lane_beat[core][lane];
      end

      assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
          hold_r |-> o_lane_valid[core][lane] && (o_lane_beat[core][lane] == held_r))
      else $error("pb_bank: lane beat changed before it was taken");
    end
  end
`endif

endmodule
