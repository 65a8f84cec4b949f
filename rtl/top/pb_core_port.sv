// Core port

module pb_core_port
  import pb_pkg::*;
  import pb_port_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_pin_n,
    input logic i_accept,

    // Core pins
    input  logic          i_fetch_valid,
    input  pb_fetch_req_t i_fetch_req,
    output logic          o_fetch_credit,
    output logic          o_fetch_rsp_valid,
    output pb_fetch_rsp_t o_fetch_rsp,
    input  logic          i_data_valid,
    input  pb_data_req_t  i_data_req,
    output logic          o_data_credit,
    output logic          o_data_rsp_valid,
    output pb_data_rsp_t  o_data_rsp,
    output logic          o_snoop_valid,
    output pb_snoop_t     o_snoop,
    input  logic          i_snoop_credit,
    input  logic          i_snoop_rsp_valid,
    input  pb_snoop_rsp_t i_snoop_rsp,
    input  logic          i_retire_valid,
    input  pb_retire_t    i_retire,

    // SVB
    output logic                           o_svb_lookup_valid,
    output logic          [FETCH_ID_W-1:0] o_svb_lookup_id,
    output pb_line_addr_t                  o_svb_lookup_addr,
    output logic                           o_svb_lookup_next_line,
    input  logic                           i_svb_hit,
    input  logic                           i_svb_claim,
    output logic                           o_svb_deliver_ready,
    input  logic                           i_svb_deliver_valid,
    input  logic                           i_svb_beat_valid,
    input  pb_fetch_rsp_t                  i_svb_beat,
    input  logic                           i_svb_retry_valid,
    input  pb_fetch_req_t                  i_svb_retry,
    output logic                           o_svb_retry_ready,
    output logic                           o_svb_kill_valid,
    output pb_line_addr_t                  o_svb_kill_addr,

    // Prefetch lane, index pointers and retire reports for the streaming units
    output logic          o_pf_valid,
    output pb_lane_beat_t o_pf_beat,
    output logic          o_fetch_ptr_valid,
    output pb_line_addr_t o_fetch_ptr_addr,
    output pb_idx_ptr_t   o_fetch_ptr,
    output logic          o_retire_valid,
    output pb_retire_t    o_retire,

    // Crossbar
    output logic               o_xbar_fetch_valid,
    output pb_bank_req_t       o_xbar_fetch_req,
    input  logic               i_xbar_fetch_ready,
    output logic               o_xbar_data_valid,
    output pb_bank_req_t       o_xbar_data_req,
    output pb_line_t           o_xbar_data_line,
    input  logic               i_xbar_data_ready,
    output logic               o_xbar_promote_valid,
    output pb_promote_t        o_xbar_promote,
    input  logic               i_xbar_promote_ready,
    output logic               o_xbar_snoop_rsp_valid,
    output pb_bank_snoop_rsp_t o_xbar_snoop_rsp,
    output pb_bank_t           o_xbar_snoop_rsp_bank,
    input  logic               i_xbar_lane_valid     [NUM_LANES],
    input  pb_lane_beat_t      i_xbar_lane_beat      [NUM_LANES],
    input  pb_bank_t           i_xbar_lane_bank      [NUM_LANES],
    output logic               o_xbar_lane_ready     [NUM_LANES],

    // Events
    output pb_core_events_t o_events
);

  // Port state
  logic          open_r;
  logic          start;

  // Fetch stage and ordered queue
  logic          svb_room;
  logic          lookup_valid;
  pb_fetch_req_t lookup;
  logic          svb_reserve;
  logic          fetch_accepted;
  logic          inval_valid;
  pb_snoop_t     inval;
  logic          inval_take;

  // Data lane
  pb_lane_beat_t dlane_beat;
  logic          dlane_snoop;
  logic          dsnoop_valid;
  pb_snoop_t     dsnoop;
  logic          dsnoop_take;

  // Retire reports
  logic          retire_valid_r;
  pb_retire_t    retire_r;

  // Open the port once the block accepts requests
  assign start = i_accept && !open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (start) begin
      open_r <= 1'b1;
    end
  end

  // Fetch requests
  pb_port_fetch #(
      .CORE_ID(CORE_ID)
  ) u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rst_pin_n      (i_rst_pin_n),
      .i_open           (open_r),
      .i_start          (start),
      .i_fetch_valid    (i_fetch_valid),
      .i_fetch_req      (i_fetch_req),
      .o_fetch_credit   (o_fetch_credit),
      .i_svb_room       (svb_room),
      .o_lookup_valid   (lookup_valid),
      .o_lookup         (lookup),
      .i_svb_hit        (i_svb_hit),
      .i_svb_claim      (i_svb_claim),
      .i_svb_retry_valid(i_svb_retry_valid),
      .i_svb_retry      (i_svb_retry),
      .o_svb_retry_ready(o_svb_retry_ready),
      .o_xbar_valid     (o_xbar_fetch_valid),
      .o_xbar_req       (o_xbar_fetch_req),
      .i_xbar_ready     (i_xbar_fetch_ready),
      .o_promote_valid  (o_xbar_promote_valid),
      .o_promote        (o_xbar_promote),
      .i_promote_ready  (i_xbar_promote_ready),
      .o_accepted       (fetch_accepted)
  );

  assign o_svb_lookup_valid = lookup_valid;
  assign o_svb_lookup_id = lookup.id;
  assign o_svb_lookup_addr = lookup.addr;
  assign o_svb_lookup_next_line = lookup.next_line;

  // A claimed line may start only in a cycle with room and no lookup, which
  // has the first call on the room
  assign o_svb_deliver_ready = svb_room && !lookup_valid;
  assign svb_reserve = (lookup_valid && i_svb_hit) || (o_svb_deliver_ready && i_svb_deliver_valid);

  // Data requests
  pb_port_data #(
      .CORE_ID(CORE_ID)
  ) u_data (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_open       (open_r),
      .i_start      (start),
      .i_data_valid (i_data_valid),
      .i_data_req   (i_data_req),
      .o_data_credit(o_data_credit),
      .o_xbar_valid (o_xbar_data_valid),
      .o_xbar_req   (o_xbar_data_req),
      .o_xbar_line  (o_xbar_data_line),
      .i_xbar_ready (i_xbar_data_ready)
  );

  // Fetch lane and SVB lines in one order
  pb_port_iside_queue u_iside_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lane_valid    (i_xbar_lane_valid[LANE_FETCH]),
      .i_lane_beat     (i_xbar_lane_beat[LANE_FETCH]),
      .i_lane_bank     (i_xbar_lane_bank[LANE_FETCH]),
      .o_lane_ready    (o_xbar_lane_ready[LANE_FETCH]),
      .o_svb_room      (svb_room),
      .i_svb_reserve   (svb_reserve),
      .i_svb_beat_valid(i_svb_beat_valid),
      .i_svb_beat      (i_svb_beat),
      .o_kill_valid    (o_svb_kill_valid),
      .o_kill_addr     (o_svb_kill_addr),
      .o_rsp_valid     (o_fetch_rsp_valid),
      .o_rsp           (o_fetch_rsp),
      .o_inval_valid   (inval_valid),
      .o_inval         (inval),
      .i_inval_take    (inval_take)
  );

  // Pass on the index pointer of a demand fetch for the stream engine
  assign o_fetch_ptr_valid = i_xbar_lane_valid[LANE_FETCH] && o_xbar_lane_ready[LANE_FETCH] &&
      (i_xbar_lane_beat[LANE_FETCH].kind == LB_FETCH_DATA) && !i_xbar_lane_beat[LANE_FETCH].beat &&
      i_xbar_lane_beat[LANE_FETCH].idx_ptr.valid;
  assign o_fetch_ptr_addr = i_xbar_lane_beat[LANE_FETCH].addr;
  assign o_fetch_ptr = i_xbar_lane_beat[LANE_FETCH].idx_ptr;

  // Pass the prefetch lane on, one beat a cycle
  assign o_pf_valid = i_xbar_lane_valid[LANE_PREFETCH];
  assign o_pf_beat = i_xbar_lane_beat[LANE_PREFETCH];
  assign o_xbar_lane_ready[LANE_PREFETCH] = 1'b1;

  // Split the data lane into responses and L1-D snoops
  assign dlane_beat = i_xbar_lane_beat[LANE_DATA];
  assign dlane_snoop = (dlane_beat.kind == LB_SNOOP_SHARED) || (dlane_beat.kind == LB_SNOOP_INV_D);
  assign dsnoop_valid = i_xbar_lane_valid[LANE_DATA] && dlane_snoop;

  always_comb begin
    dsnoop = '0;
    dsnoop.kind = (dlane_beat.kind == LB_SNOOP_SHARED) ? SNP_SHARED : SNP_INVALIDATE_D;
    dsnoop.tag = pb_snoop_tag_t'(pb_port_snoop_tag_t
'{bank: i_xbar_lane_bank[LANE_DATA], tracker: dlane_beat.tracker}
    );
    dsnoop.addr = dlane_beat.addr;
  end

  // Responses are never held, and a snoop waits for the pins
  assign o_xbar_lane_ready[LANE_DATA] = !dlane_snoop || dsnoop_take;
  assign o_data_rsp_valid = i_xbar_lane_valid[LANE_DATA] && !dlane_snoop;

  always_comb begin
    o_data_rsp        = '0;
    o_data_rsp.id     = dlane_beat.id[DATA_ID_W-1:0];
    o_data_rsp.kind   = (dlane_beat.kind == LB_ACK) ? DRSP_ACK : DRSP_DATA;
    o_data_rsp.grant  = dlane_beat.grant;
    o_data_rsp.beat   = dlane_beat.beat;
    o_data_rsp.data   = dlane_beat.data;
    o_data_rsp.poison = dlane_beat.poison;
  end

  // Snoop pins and answers
  pb_port_snoop #(
      .CORE_ID(CORE_ID)
  ) u_snoop (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_rst_pin_n           (i_rst_pin_n),
      .i_open                (open_r),
      .i_inval_valid         (inval_valid),
      .i_inval               (inval),
      .o_inval_take          (inval_take),
      .i_dsnoop_valid        (dsnoop_valid),
      .i_dsnoop              (dsnoop),
      .o_dsnoop_take         (dsnoop_take),
      .o_snoop_valid         (o_snoop_valid),
      .o_snoop               (o_snoop),
      .i_snoop_credit        (i_snoop_credit),
      .i_snoop_rsp_valid     (i_snoop_rsp_valid),
      .i_snoop_rsp           (i_snoop_rsp),
      .o_xbar_snoop_rsp_valid(o_xbar_snoop_rsp_valid),
      .o_xbar_snoop_rsp      (o_xbar_snoop_rsp),
      .o_xbar_snoop_rsp_bank (o_xbar_snoop_rsp_bank)
  );

  // Register retire reports for the log writer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
    end else begin
      retire_valid_r <= open_r && i_retire_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_retire_valid) begin
      retire_r <= i_retire;
    end
  end

  assign o_retire_valid = retire_valid_r;
  assign o_retire = retire_r;

  // Count fetches. The log writer counts the retire reports it logs.
  always_comb begin
    o_events       = '0;
    o_events.fetch = fetch_accepted;
  end

  // The SVB looks up the line alone, and the port sends the victim to the bank
  logic unused_lanes;
  assign unused_lanes = ^{i_xbar_lane_bank[LANE_PREFETCH], dlane_beat.id[REQ_ID_W-1:DATA_ID_W],
                          dlane_beat.idx_ptr, dlane_beat.log_bad, dlane_beat.last,
                          lookup.victim_valid, lookup.victim};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Credits the core holds, counted from the pulses and the requests
  int   fetch_held;
  int   data_held;
  logic fetch_sent;
  logic data_sent;

  assign fetch_sent = open_r && i_fetch_valid;
  assign data_sent = open_r && i_data_valid && !(i_data_req.op == DOP_WRITEBACK && i_data_req.beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_held <= 0;
      data_held  <= 0;
    end else begin
      fetch_held <= fetch_held + int'(o_fetch_credit) - int'(fetch_sent);
      data_held  <= data_held + int'(o_data_credit) - int'(data_sent);
    end
  end

  // Nothing is taken before the block accepts, and then only with a credit. The
  // requests are not checked while the reset pin is low, because a core reset
  // with the pin can send anything in the pin's first low cycle.
  a_closed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    !open_r |-> !o_fetch_credit && !o_data_credit && !o_fetch_rsp_valid && !o_data_rsp_valid &&
      !o_snoop_valid)
  else $error("pb_core_port %0d: output active before the block accepts", CORE_ID);

  a_fetch_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r) fetch_sent |-> fetch_held > 0)
  else $error("pb_core_port %0d: fetch sent without a credit", CORE_ID);

  a_data_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r) data_sent |-> data_held > 0)
  else $error("pb_core_port %0d: data request sent without a credit", CORE_ID);

  // The data lane carries data responses and L1-D snoops, and a line's beats together
  a_data_lane_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_xbar_lane_valid[LANE_DATA] |-> dlane_beat.kind inside {LB_DATA, LB_ACK, LB_SNOOP_SHARED,
      LB_SNOOP_INV_D})
  else $error("pb_core_port %0d: lane kind %0d on the data lane", CORE_ID, dlane_beat.kind);

  a_data_rsp_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_data_rsp_valid && o_data_rsp.kind == DRSP_DATA && !o_data_rsp.beat |=>
      o_data_rsp_valid && o_data_rsp.kind == DRSP_DATA && o_data_rsp.beat)
  else $error("pb_core_port %0d: data beat 1 did not follow beat 0", CORE_ID);

  a_prefetch_lane_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_pf_valid |-> o_pf_beat.kind inside {LB_PREFETCH_DATA, LB_PREFETCH_DROP, LB_LOG_DATA,
      LB_LOG_ACK, LB_PREFETCH_SKIP, LB_POINTER})
  else $error("pb_core_port %0d: lane kind %0d on the prefetch lane", CORE_ID, o_pf_beat.kind);

  // A skip and an early pointer are single beats, and the pointer is valid
  a_prefetch_lane_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_pf_valid && o_pf_beat.kind inside {LB_PREFETCH_SKIP, LB_POINTER} |-> o_pf_beat.last &&
      !o_pf_beat.beat)
  else $error("pb_core_port %0d: lane kind %0d in more than one beat", CORE_ID, o_pf_beat.kind);

  a_pointer_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_pf_valid && o_pf_beat.kind == LB_POINTER |-> o_pf_beat.idx_ptr.valid)
  else $error("pb_core_port %0d: pointer beat of %h without a pointer", CORE_ID, o_pf_beat.addr);

  // Never a fetch beat and an InvalidateI on the pins together
  a_fetch_or_inval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    !(o_fetch_rsp_valid && o_snoop_valid && o_snoop.kind == SNP_INVALIDATE_I))
  else $error("pb_core_port %0d: fetch beat and InvalidateI in one cycle", CORE_ID);

`endif

endmodule
