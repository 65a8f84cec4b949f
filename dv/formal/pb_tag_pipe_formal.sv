// Tag pipeline victim formal harness

module pb_tag_pipe_formal
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int SETS = 2
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input pb_cfg_t            i_cfg,
    input logic               i_issue_valid,
    input pb_bk_op_t          i_issue,
    input logic               i_coh_pick,
    input pb_line_t           i_issue_line,
    input pb_bk_mshr_look_t   i_mshr_look,
    input pb_lane_room_t      i_lane_room      [NUM_CORES][NUM_LANES],
    input pb_out_room_t       i_wb_room,
    input pb_out_room_t       i_snp_room,
    input logic               i_snoop_rsp_valid[NUM_CORES],
    input pb_bank_snoop_rsp_t i_snoop_rsp      [NUM_CORES]
);

  localparam int TRACKERS = TRACKERS_PER_BANK;

  logic              issue_valid;
  pb_bk_op_t         issue;
  logic              stall;
  logic              slot_busy;
  logic              fb_valid;
  pb_bk_fb_t         fb;
  pb_bk_look_t       look;
  pb_bk_trk_look_t   trk_look;
  logic              mshr_alloc_valid;
  pb_bk_mshr_alloc_t mshr_alloc;
  logic              mshr_merge_valid;
  pb_bk_mshr_merge_t mshr_merge;
  logic              wb_done_valid;
  pb_bk_wb_done_t    wb_done;
  logic              trk_alloc_valid;
  pb_bk_trk_alloc_t  trk_alloc;
  pb_tracker_t       trk_info_idx;
  pb_bk_trk_info_t   trk_info;
  logic              lane_push_valid;
  pb_bk_lane_push_t  lane_push;
  logic              snoop_push_valid;
  pb_bk_snoop_push_t snoop_push;
  logic              pointer_push_valid;
  pb_bk_lane_push_t  pointer_push;
  logic              dcmd_valid;
  pb_bk_dcmd_t       dcmd;
  pb_line_t          dcmd_line;
  logic              walk_rsp_valid;
  pb_walk_rsp_t      walk_rsp;
  pb_bank_events_t   events;
  logic              err_valid;
  pb_err_rec_t       err;
  logic              coh_req_valid;
  pb_bk_coh_req_t    coh_req;
  logic              coh_take;
  pb_line_t          coh_line;
  logic              coh_release;
  logic              coh_err_valid;
  pb_err_report_t    coh_err;
  logic              started_r;

  // Issue any op the arbiter may choose, and a completion only as the trackers offer it
  assign coh_take = i_coh_pick && coh_req_valid && !stall;

  always_comb begin
    issue_valid = i_issue_valid || coh_take;
    issue = i_issue;
    if (coh_take) begin
      issue = '0;
      issue.op = BOP_COH_DONE;
      issue.src.kind = SRC_COH;
      issue.src.core = coh_req.op.core;
      issue.core = coh_req.op.core;
      issue.id = coh_req.op.id;
      issue.addr = coh_req.addr;
      issue.set = coh_req.set;
      issue.way = coh_req.way;
      issue.demand = coh_req.op.demand;
      issue.req_op = coh_req.op.op;
      issue.tracker = coh_req.tracker;
      issue.mshr = coh_req.op.mshr;
      issue.lane = pb_bk_resp_lane(coh_req.op.op);
      issue.resv_beats = (coh_req.kind == TK_REQUEST) ? pb_bk_resp_beats(coh_req.op.op) : '0;
      issue.data_slot = coh_req.data_slot;
    end
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (stall) assume (!i_issue_valid);
    if (i_issue_valid) begin
      assume (int'(i_issue.set) < SETS);
      assume (i_issue.op != BOP_COH_DONE && i_issue.op <= BOP_COH_DONE);
      assume (i_issue.op inside {BOP_WALK_INIT, BOP_WALK_CLEAR, BOP_WALK_FLUSH} || (pb_bk_line(
          pb_addr_tag(i_issue.addr), i_issue.set, '0
      ) == i_issue.addr));
      assume (i_cfg.log_ways == '0 && !i_cfg.log_pending);
    end
  end

  always_ff @(posedge i_clk) started_r <= 1'b1;

  initial started_r = 1'b0;

  pb_tag_pipe u_pipe (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_issue_valid       (issue_valid),
      .i_issue             (issue),
      .i_issue_line        (i_issue_line),
      .o_stall             (stall),
      .o_slot_busy         (slot_busy),
      .o_fb_valid          (fb_valid),
      .o_fb                (fb),
      .o_look              (look),
      .i_mshr_look         (i_mshr_look),
      .i_trk_look          (trk_look),
      .o_mshr_alloc_valid  (mshr_alloc_valid),
      .o_mshr_alloc        (mshr_alloc),
      .o_mshr_merge_valid  (mshr_merge_valid),
      .o_mshr_merge        (mshr_merge),
      .o_mshr_wb_done_valid(wb_done_valid),
      .o_mshr_wb_done      (wb_done),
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
      .i_lane_room         (i_lane_room),
      .o_dcmd_valid        (dcmd_valid),
      .o_dcmd              (dcmd),
      .o_dcmd_line         (dcmd_line),
      .i_wb_room           (i_wb_room),
      .i_snp_room          (i_snp_room),
      .o_walk_rsp_valid    (walk_rsp_valid),
      .o_walk_rsp          (walk_rsp),
      .o_events            (events),
      .o_err_valid         (err_valid),
      .o_err               (err)
  );

  pb_coh u_coh (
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
      .i_req_take       (coh_take),
      .i_fb_valid       (fb_valid),
      .i_fb             (fb),
      .i_line_idx       ('0),
      .o_line           (coh_line),
      .o_release        (coh_release),
      .o_err_valid      (coh_err_valid),
      .o_err            (coh_err)
  );

  // Never take a victim way whose line has an active tracker
  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_tracker
    logic under;

    assign under = u_coh.active_r[tracker] && (u_coh.set_r[tracker] == mshr_alloc.set) &&
        (u_coh.way_r[tracker] == mshr_alloc.way);

    a_victim_free :
    assert property (@(posedge i_clk) !i_rst_n || !(mshr_alloc_valid && mshr_alloc.fill &&
        mshr_alloc.answer && under));
  end

endmodule
