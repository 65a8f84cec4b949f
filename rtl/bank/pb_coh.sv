// Bank coherence trackers

module pb_coh
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  pb_bk_look_t        i_look,
    output pb_bk_trk_look_t    o_look,
    input  logic               i_alloc_valid,
    input  pb_bk_trk_alloc_t   i_alloc,
    input  pb_tracker_t        i_info_idx,
    output pb_bk_trk_info_t    o_info,
    input  logic               i_snoop_rsp_valid[NUM_CORES],
    input  pb_bank_snoop_rsp_t i_snoop_rsp      [NUM_CORES],
    output logic               o_req_valid,
    output pb_bk_coh_req_t     o_req,
    input  logic               i_req_take,
    input  logic               i_fb_valid,
    input  pb_bk_fb_t          i_fb,
    input  pb_tracker_t        i_line_idx,
    output pb_line_t           o_line,
    output logic               o_release,
    output logic               o_err_valid,
    output pb_err_report_t     o_err
);

  localparam int TRACKERS = TRACKERS_PER_BANK;
  localparam pb_bank_t BANK = pb_bank_t'(BANK_ID);
  localparam pb_answer_count_t ANSWERS_MAX = pb_answer_count_t'(2);

  typedef logic [TRACKERS-1:0] tracker_vec_t;

  // Lowest set bit of a tracker vector
  function automatic pb_tracker_t first_tracker(tracker_vec_t vector);
    pb_tracker_t index;
    index = '0;
    for (int tracker = TRACKERS - 1; tracker >= 0; tracker--) begin
      if (vector[tracker]) begin
        index = pb_tracker_t'(tracker);
      end
    end
    return index;
  endfunction

  // Tracker state
  tracker_vec_t active_r;
  tracker_vec_t issued_r;
  pb_bk_trk_kind_e kind_r[TRACKERS];
  pb_line_addr_t addr_r[TRACKERS];
  pb_set_t set_r[TRACKERS];
  pb_way_t way_r[TRACKERS];
  pb_mshr_t mshr_r[TRACKERS];
  tracker_vec_t data_slot_r;
  pb_bk_op_t op_r[TRACKERS];
  pb_answer_count_t count_r[TRACKERS][NUM_CORES];
  pb_core_vec_t inval_seen_r[TRACKERS];
  pb_core_vec_t l1d_seen_r[TRACKERS];
  tracker_vec_t has_data_r;
  pb_core_t data_core_r[TRACKERS];
  pb_line_t line_r[TRACKERS];

  // Per-tracker controls of this cycle
  tracker_vec_t alloc_sel;
  tracker_vec_t done_sel;
  tracker_vec_t retry_sel;
  tracker_vec_t take_sel;
  tracker_vec_t offered;
  tracker_vec_t active_nxt;
  tracker_vec_t issued_nxt;
  tracker_vec_t answers_in_nxt;
  tracker_vec_t ready_nxt;

  // Core answers
  pb_core_vec_t answer_inval;
  tracker_vec_t answer_sel[NUM_CORES];
  pb_core_vec_t answer_take[TRACKERS];
  pb_core_vec_t data_take[TRACKERS];
  pb_core_vec_t answer_ok;
  pb_core_vec_t stray;

  // Completion request
  logic req_hold;
  tracker_vec_t pick;
  pb_tracker_t pick_idx;
  logic pick_any;
  logic req_valid_r;
  pb_bk_coh_req_t req_r;
  pb_bk_coh_req_t req_nxt;

  // Release and error
  logic release_r;
  logic err_valid_r;
  pb_err_report_t err_r;
  pb_err_report_t err_nxt;

  // Lookup
  tracker_vec_t look_match;
  tracker_vec_t core_free;

  // Fields the trackers do not need
  logic unused_inputs;
  assign unused_inputs = ^{i_look.skip_mshr_valid, i_look.skip_mshr, i_fb.src.core, i_fb.op,
                           i_fb.mshr, pick_idx};

  // Decode the commands of this cycle
  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      offered[tracker] = req_valid_r && (int'(req_r.tracker) == tracker);
      alloc_sel[tracker] = i_alloc_valid && (int'(i_alloc.idx) == tracker);
      done_sel[tracker] = i_fb_valid && (i_fb.src.kind == SRC_COH) && !i_fb.retry &&
          (int'(i_fb.tracker) == tracker);
      retry_sel[tracker] = i_fb_valid && (i_fb.src.kind == SRC_COH) && i_fb.retry &&
          (int'(i_fb.tracker) == tracker);
      take_sel[tracker] = offered[tracker] && i_req_take;
    end
  end

  // Match each answer to the tracker that still expects it. A core answers each kind of snoop
  // once, and only its L1-D answer can carry data, so a repeated kind counts as unexpected.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      answer_inval[core] = (i_snoop_rsp[core].kind == SNP_INVALIDATE_I);
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        answer_sel[core][tracker] = i_snoop_rsp_valid[core] &&
            (int'(i_snoop_rsp[core].tracker) == tracker);
      end
    end
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        answer_take[tracker][core] = answer_sel[core][tracker] && active_r[tracker] &&
            (count_r[tracker][core] != '0) &&
            !(answer_inval[core] ? inval_seen_r[tracker][core] : l1d_seen_r[tracker][core]);
        data_take[tracker][core] = answer_take[tracker][core] && !answer_inval[core] &&
            i_snoop_rsp[core].has_data;
      end
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      answer_ok[core] = 1'b0;
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        answer_ok[core] = answer_ok[core] || answer_take[tracker][core];
      end
      stray[core] = i_snoop_rsp_valid[core] && !answer_ok[core];
    end
  end

  // Work out which trackers can ask to complete after this cycle
  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      active_nxt[tracker] = alloc_sel[tracker] || (active_r[tracker] && !done_sel[tracker]);
      issued_nxt[tracker] = !alloc_sel[tracker] && !done_sel[tracker] && !retry_sel[tracker] &&
          (issued_r[tracker] || take_sel[tracker]);
      answers_in_nxt[tracker] = 1'b1;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (count_r[tracker][core] != pb_answer_count_t'(answer_take[tracker][core])) begin
          answers_in_nxt[tracker] = 1'b0;
        end
      end

      // Keep the feedback and the take off this path, because both come late in the cycle
      ready_nxt[tracker] = active_r[tracker] && !issued_r[tracker] && !offered[tracker] &&
          answers_in_nxt[tracker];
    end
  end

  // Allocate, count answers and keep the line
  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_tracker
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[tracker] <= 1'b0;
        issued_r[tracker] <= 1'b0;
        has_data_r[tracker] <= 1'b0;
        data_core_r[tracker] <= '0;
        inval_seen_r[tracker] <= '0;
        l1d_seen_r[tracker] <= '0;
        for (int core = 0; core < NUM_CORES; core++) begin
          count_r[tracker][core] <= '0;
        end
      end else begin
        active_r[tracker] <= active_nxt[tracker];
        issued_r[tracker] <= issued_nxt[tracker];
        if (alloc_sel[tracker]) begin
          has_data_r[tracker]   <= 1'b0;
          data_core_r[tracker]  <= '0;
          inval_seen_r[tracker] <= '0;
          l1d_seen_r[tracker]   <= '0;
          for (int core = 0; core < NUM_CORES; core++) begin
            count_r[tracker][core] <= i_alloc.answers[core];
          end
        end else begin
          for (int core = 0; core < NUM_CORES; core++) begin
            if (answer_take[tracker][core]) begin
              count_r[tracker][core] <= count_r[tracker][core] - 1'b1;
              if (answer_inval[core]) begin
                inval_seen_r[tracker][core] <= 1'b1;
              end else begin
                l1d_seen_r[tracker][core] <= 1'b1;
              end
            end
          end
          for (int core = NUM_CORES - 1; core >= 0; core--) begin
            if (data_take[tracker][core]) begin
              has_data_r[tracker]  <= 1'b1;
              data_core_r[tracker] <= pb_core_t'(core);
            end
          end
        end
      end
    end

    // Record the operation
    always_ff @(posedge i_clk) begin
      if (alloc_sel[tracker]) begin
        kind_r[tracker] <= i_alloc.kind;
        addr_r[tracker] <= i_alloc.addr;
        set_r[tracker] <= i_alloc.set;
        way_r[tracker] <= i_alloc.way;
        mshr_r[tracker] <= i_alloc.mshr;
        data_slot_r[tracker] <= i_alloc.data_slot;
        op_r[tracker] <= i_alloc.op;
      end
    end

    // Keep the dirty line, which stays until a later tracker on this index takes data
    always_ff @(posedge i_clk) begin
      for (int core = NUM_CORES - 1; core >= 0; core--) begin
        if (data_take[tracker][core]) begin
          line_r[tracker] <= i_snoop_rsp[core].line;
        end
      end
    end
  end

  // Offer one completion at a time and hold it until it is taken
  assign req_hold = req_valid_r && !i_req_take;

  pb_rr_arb #(
      .N(TRACKERS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ready_nxt),
      .i_advance  (!req_hold && pick_any),
      .o_grant    (pick),
      .o_grant_idx(pick_idx),
      .o_any      (pick_any)
  );

  always_comb begin
    req_nxt = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (pick[tracker]) begin
        req_nxt.tracker = pb_tracker_t'(tracker);
        req_nxt.kind = kind_r[tracker];
        req_nxt.addr = addr_r[tracker];
        req_nxt.set = set_r[tracker];
        req_nxt.way = way_r[tracker];
        req_nxt.data_slot = data_slot_r[tracker];
        req_nxt.op = op_r[tracker];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r <= '0;
    end else if (!req_hold) begin
      req_valid_r <= pick_any;
      req_r <= req_nxt;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Look up the line of the op in the decision stage
  always_comb begin
    o_look = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      look_match[tracker] = active_r[tracker] && (addr_r[tracker] == i_look.addr) &&
          !(i_look.skip_tracker_valid && (int'(i_look.skip_tracker) == tracker));
      if (active_r[tracker] && (set_r[tracker] == i_look.set)) begin
        o_look.set_ways[way_r[tracker]] = 1'b1;
      end
    end
    core_free = ~active_r & tracker_vec_t'((1 << CORE_TRACKERS) - 1);
    o_look.hit = (look_match != '0);
    o_look.idx = first_tracker(look_match);
    o_look.free = (core_free != '0);
    o_look.free_idx = first_tracker(core_free);
    o_look.ext_free = !active_r[EXT_TRACKER];
  end

  // Describe the completing tracker
  always_comb begin
    o_info = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (int'(i_info_idx) == tracker) begin
        o_info.kind = kind_r[tracker];
        o_info.addr = addr_r[tracker];
        o_info.way = way_r[tracker];
        o_info.mshr = mshr_r[tracker];
        o_info.has_data = has_data_r[tracker];
        o_info.data_core = data_core_r[tracker];
        o_info.op = op_r[tracker];
      end
    end
  end

  // Read the collected line
  always_comb begin
    o_line = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (int'(i_line_idx) == tracker) begin
        o_line = line_r[tracker];
      end
    end
  end

  // Pulse once a tracker is free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= 1'b0;
    end else begin
      release_r <= (done_sel != '0);
    end
  end

  assign o_release = release_r;

  // Count every answer that no tracker expects, and keep the lowest core as the record
  always_comb begin
    err_nxt = '0;
    err_nxt.kinds[ERR_CORE_ANSWER] = (stray != '0);
    err_nxt.rec.kind = ERR_CORE_ANSWER;
    err_nxt.rec.bank = BANK;
    for (int core = NUM_CORES - 1; core >= 0; core--) begin
      err_nxt.count = err_nxt.count + pb_err_count_t'(stray[core]);
      if (stray[core]) begin
        err_nxt.rec.core = pb_core_t'(core);
        err_nxt.rec.set  = '0;
        err_nxt.rec.way  = '0;
        err_nxt.rec.addr = '0;
        for (int tracker = 0; tracker < TRACKERS; tracker++) begin
          if (answer_sel[core][tracker] && active_r[tracker]) begin
            err_nxt.rec.set  = set_r[tracker];
            err_nxt.rec.way  = way_r[tracker];
            err_nxt.rec.addr = addr_r[tracker];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else begin
      err_valid_r <= (stray != '0);
      err_r <= err_nxt;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Allocation only into a free tracker of the right class
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_alloc_valid |-> int'(i_alloc.idx) < TRACKERS && !active_r[i_alloc.idx])
  else $error("pb_coh: allocation into a busy tracker");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_alloc_valid |-> (i_alloc.kind == TK_EXT) == (int'(i_alloc.idx) == EXT_TRACKER))
  else $error("pb_coh: tracker class does not match the allocation kind");

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_alloc_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        i_alloc_valid |-> i_alloc.answers[core] <= ANSWERS_MAX)
    else $error("pb_coh: more than two answers expected from one core");
  end

  // One tracker per line
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(look_match))
  else $error("pb_coh: two trackers hold one line");

  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_line_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        i_alloc_valid && active_r[tracker] && !done_sel[tracker] |->
        addr_r[tracker] != i_alloc.addr)
    else $error("pb_coh: second tracker allocated on a tracked line");
  end

  // Completion handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_req_take |-> o_req_valid)
  else $error("pb_coh: completion taken while none is offered");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_req_valid && !i_req_take |=> o_req_valid && $stable(
      o_req
  ))
  else $error("pb_coh: completion request changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_req_valid |-> active_r[o_req.tracker] && !issued_r[o_req.tracker])
  else $error("pb_coh: completion offered for a tracker that cannot complete");

  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_state_check
    // Feedback only for a completion in the pipeline
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        done_sel[tracker] || retry_sel[tracker] |-> active_r[tracker] && issued_r[tracker])
    else $error("pb_coh: completion feedback for tracker %0d, which has none in flight", tracker);

    // A completion leaves only after every answer
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        issued_r[tracker] |-> answers_in_nxt[tracker] && active_r[tracker])
    else $error("pb_coh: tracker %0d completing with answers outstanding", tracker);

    // Dirty data comes from the single L1-D owner
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(
        data_take[tracker]
    ) && !(has_data_r[tracker] && data_take[tracker] != '0))
    else $error("pb_coh: tracker %0d took dirty data from two cores", tracker);
  end

  // A report counts every unexpected answer of its cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (o_err_valid == (o_err.count != '0)) && (int'(o_err.count) <= ERR_COH_REPORTS))
  else $error("pb_coh: error report of %0d answers", o_err.count);
`endif

endmodule
