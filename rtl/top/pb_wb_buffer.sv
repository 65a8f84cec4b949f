// Writeback buffer

module pb_wb_buffer
  import pb_pkg::*;
  import pb_fabric_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pushes from the banks
    input  logic        [NUM_BANKS-1:0] i_push_valid,
    output logic        [NUM_BANKS-1:0] o_push_ready,
    input  pb_wb_push_t                 i_push      [NUM_BANKS],

    // Request offered to the fabric request arbiter
    output logic        o_req_waiting,
    output logic        o_req_valid,
    output pb_fab_req_t o_req,
    input  logic        i_req_take,
    input  logic        i_req_sent,

    // Snoop answer held by the fabric interface
    input  logic          i_snp_valid,
    input  pb_snoop_src_e i_snp_src,
    input  pb_txn_id_t    i_snp_txn,
    input  logic          i_snp_cancel,
    input  pb_fab_id_t    i_snp_id,
    input  pb_line_t      i_snp_line,
    output logic          o_snp_has_data,
    output logic          o_snp_ready,
    input  logic          i_snp_commit,
    input  logic          i_snp_rsp_sent,

    // Writeback completions
    input logic       i_comp_valid,
    input pb_txn_id_t i_comp_txn,

    // Data out
    output logic             o_fab_dout_valid,
    input  logic             i_fab_dout_ready,
    output pb_fab_data_out_t o_fab_dout,

    output logic [WB_COUNT_W-1:0] o_lines
);

  localparam int LINE_SLOTS = 2;
  localparam int SLOT_W = $clog2(LINE_SLOTS);
  localparam int SLOT_COUNT_W = $clog2(LINE_SLOTS + 1);
  localparam int CREDIT_MAX = LINE_SLOTS + 1;
  localparam int CREDIT_W = $clog2(CREDIT_MAX + 1);
  localparam int BANK_IDX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int QUEUE_COUNT_W = $clog2(WB_LINES + 1);

  typedef logic [WB_W-1:0] entry_t;
  typedef logic [SLOT_W-1:0] slot_t;

  function automatic logic op_has_data(pb_fab_req_op_e op);
    return (op == FREQ_WRITEBACK) || (op == FREQ_WRITE_CLEAN);
  endfunction

  // Entry state
  logic              [     WB_LINES-1:0] valid_r;
  logic              [     WB_LINES-1:0] valid_nxt;
  logic              [     WB_LINES-1:0] req_queued_r;
  logic              [     WB_LINES-1:0] req_queued_nxt;
  logic              [     WB_LINES-1:0] req_taken_r;
  logic              [     WB_LINES-1:0] req_taken_nxt;
  logic              [     WB_LINES-1:0] req_sent_r;
  logic              [     WB_LINES-1:0] req_sent_nxt;
  logic              [     WB_LINES-1:0] data_queued_r;
  logic              [     WB_LINES-1:0] data_queued_nxt;
  pb_txn_id_t                            txn_r            [  WB_LINES];
  pb_fab_req_op_e                        op_r             [  WB_LINES];
  pb_line_addr_t                         addr_r           [  WB_LINES];
  logic              [     WB_LINES-1:0] has_data;
  logic              [     WB_LINES-1:0] free;
  logic              [   WB_COUNT_W-1:0] lines_r;

  // Allocation
  logic              [    NUM_BANKS-1:0] push_grant;
  logic              [   BANK_IDX_W-1:0] push_bank;
  logic                                  push_any;
  logic                                  has_free;
  logic                                  alloc_en;
  entry_t                                alloc_idx;
  pb_wb_push_t                           push;

  // Request queue and candidate
  entry_t                                req_head;
  logic                                  req_queue_empty;
  logic                                  req_queue_full;
  logic              [QUEUE_COUNT_W-1:0] req_queue_count;
  logic                                  cancel_hold;
  logic                                  cand_fill;
  logic                                  cand_fill_held;
  logic                                  cand_fill_taken;
  logic                                  cand_load;
  logic                                  cand_load_held;
  logic                                  cand_load_taken;
  logic                                  cand_kill;
  logic                                  cand_valid_r;
  entry_t                                cand_idx_r;
  pb_fab_req_t                           cand_r;
  pb_fab_req_t                           cand_new;
  pb_fab_req_t                           cand_kept;
  pb_fab_req_t                           cand_held;
  pb_fab_req_t                           cand_taken;
  entry_t                                pin_idx_r;
  logic                                  pin_data_r;

  // Data queue
  logic                                  data_push;
  entry_t                                data_head;
  logic                                  data_queue_empty;
  logic                                  data_queue_full;
  logic              [QUEUE_COUNT_W-1:0] data_queue_count;

  // Snoop lookup
  logic              [     WB_LINES-1:0] snp_match;
  entry_t                                snp_match_idx;
  logic                                  look_ready_r;
  logic                                  look_hit_r;
  logic                                  look_data_r;
  entry_t                                look_idx_r;
  logic                                  cancel_apply;

  // Completion
  logic              [     WB_LINES-1:0] comp_match;
  logic              [     WB_LINES-1:0] comp_free;

  // Line reads and the line queue
  logic                                  line_room;
  logic                                  snp_line_want;
  logic                                  snp_line_grant;
  logic                                  snp_line_use;
  logic                                  snp_read;
  logic                                  wb_read;
  logic                                  prefer_snoop_r;
  logic                                  rd_en;
  entry_t                                rd_addr;
  pb_line_t                              rd_line;
  logic                                  cap_valid_r;
  logic                                  cap_keep_r;
  pb_fab_data_kind_e                     cap_kind_r;
  pb_fab_id_t                            cap_id_r;
  logic                                  slot_push_ram;
  logic                                  slot_push_snoop;
  logic                                  slot_push;
  slot_t                                 slot_wr_r;
  slot_t                                 slot_rd_r;
  logic              [ SLOT_COUNT_W-1:0] slot_count_r;
  pb_fab_data_kind_e                     slot_kind_r      [LINE_SLOTS];
  pb_fab_id_t                            slot_id_r        [LINE_SLOTS];
  pb_line_t                              slot_line_r      [LINE_SLOTS];
  logic                                  beat_r;
  logic              [     CREDIT_W-1:0] credit_r;
  logic                                  dout_fire;
  logic                                  slot_pop;
  pb_line_t                              head_line;

  for (genvar entry = 0; entry < WB_LINES; entry++) begin : g_entry_flags
    assign has_data[entry] = op_has_data(op_r[entry]);
    assign free[entry] = !valid_r[entry] && !req_queued_r[entry] && !data_queued_r[entry];
    assign snp_match[entry] = valid_r[entry] && (txn_r[entry] == i_snp_txn);
    assign comp_match[entry] = valid_r[entry] && (txn_r[entry] == i_comp_txn);
  end

  assign comp_free = i_comp_valid ? comp_match : '0;

  // Pick a bank and the lowest free entry
  assign has_free  = |free;

  pb_rr_arb #(
      .N(NUM_BANKS)
  ) u_push_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_push_valid & {NUM_BANKS{has_free}}),
      .i_advance  (alloc_en),
      .o_grant    (push_grant),
      .o_grant_idx(push_bank),
      .o_any      (push_any)
  );

  assign alloc_en = push_any;
  assign o_push_ready = push_grant;
  assign push = i_push[push_bank];

  always_comb begin
    alloc_idx = '0;
    for (int entry = WB_LINES - 1; entry >= 0; entry--) begin
      if (free[entry]) begin
        alloc_idx = entry_t'(entry);
      end
    end
  end

  // Queue entries for their fabric requests
  pb_fifo #(
      .WIDTH(WB_W),
      .DEPTH(WB_LINES)
  ) u_req_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (alloc_en),
      .i_wdata(alloc_idx),
      .o_full (req_queue_full),
      .i_pop  (cand_fill),
      .o_rdata(req_head),
      .o_empty(req_queue_empty),
      .o_count(req_queue_count)
  );

  // A SnoopUnique that may cancel a writeback holds the candidate, so no
  // request is taken between its lookup and its commit.
  assign cancel_hold = i_snp_valid && (i_snp_src == SNRSP_WB_BUF) && i_snp_cancel;
  assign cand_kill = cand_valid_r && comp_free[cand_idx_r];

  // Decide the fill for both outcomes of the take, which comes late from the pins' ready
  assign cand_fill_taken = !req_queue_empty && !cancel_hold;
  assign cand_fill_held = cand_fill_taken && !cand_valid_r;
  assign cand_load_taken = cand_fill_taken && valid_r[req_head];
  assign cand_load_held = cand_fill_held && valid_r[req_head];
  assign cand_fill = i_req_take ? cand_fill_taken : cand_fill_held;
  assign cand_load = i_req_take ? cand_load_taken : cand_load_held;

  // Hold the next request in a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_idx_r   <= '0;
      pin_idx_r    <= '0;
      pin_data_r   <= 1'b0;
    end else begin
      cand_valid_r <= i_req_take ? cand_load_taken :
          (cand_load_held || (cand_valid_r && !cand_kill));
      if (cand_load) begin
        cand_idx_r <= req_head;
      end
      if (i_req_take) begin
        pin_idx_r  <= cand_idx_r;
        pin_data_r <= op_has_data(cand_r.op);
      end
    end
  end

  // Build the candidate of both outcomes, then select by the take
  always_comb begin
    cand_new.id = pb_fab_id_t'(txn_r[req_head]);
    cand_new.op = op_r[req_head];
    cand_new.addr = addr_r[req_head];
    cand_new.prefetch = 1'b0;
    cand_kept = cand_r;
    if (cancel_apply && cand_valid_r && (cand_idx_r == look_idx_r)) begin
      cand_kept.op = FREQ_EVICT;
    end
    cand_taken = cand_load_taken ? cand_new : cand_kept;
    cand_held  = cand_load_held ? cand_new : cand_kept;
  end

  always_ff @(posedge i_clk) begin
    cand_r <= i_req_take ? cand_taken : cand_held;
  end

  assign o_req_waiting = cand_valid_r;
  assign o_req_valid = cand_valid_r && !cancel_hold;
  assign o_req = cand_r;

  // Queue sent writebacks for their data
  assign data_push = i_req_sent && pin_data_r && valid_r[pin_idx_r];

  pb_fifo #(
      .WIDTH(WB_W),
      .DEPTH(WB_LINES)
  ) u_data_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (data_push),
      .i_wdata(pin_idx_r),
      .o_full (data_queue_full),
      .i_pop  (wb_read),
      .o_rdata(data_head),
      .o_empty(data_queue_empty),
      .o_count(data_queue_count)
  );

  // Look up the snoop's writeback, one cycle ahead of its commit
  always_comb begin
    snp_match_idx = '0;
    for (int entry = 0; entry < WB_LINES; entry++) begin
      if (snp_match[entry]) begin
        snp_match_idx = snp_match_idx | entry_t'(entry);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_ready_r <= 1'b0;
      look_hit_r   <= 1'b0;
      look_data_r  <= 1'b0;
      look_idx_r   <= '0;
    end else begin
      look_ready_r <= i_snp_valid && (i_snp_src == SNRSP_WB_BUF) && !i_snp_commit;
      look_hit_r   <= |snp_match;
      look_data_r  <= |(snp_match & has_data);
      look_idx_r   <= snp_match_idx;
    end
  end

  assign cancel_apply = i_snp_commit && (i_snp_src == SNRSP_WB_BUF) && i_snp_cancel &&
      look_hit_r && valid_r[look_idx_r] && !req_taken_r[look_idx_r];

  // Share the read port and the line queue between snoops and writebacks
  assign line_room = (int'(slot_count_r) + int'(cap_valid_r)) < LINE_SLOTS;
  assign snp_line_want = i_snp_valid &&
      (((i_snp_src == SNRSP_DATA) && !cap_valid_r) ||
       ((i_snp_src == SNRSP_WB_BUF) && look_ready_r && look_data_r));
  assign snp_line_grant = snp_line_want && line_room && (prefer_snoop_r || data_queue_empty);
  assign snp_line_use = snp_line_grant && i_snp_commit;
  assign snp_read = snp_line_use && (i_snp_src == SNRSP_WB_BUF);
  assign wb_read = !data_queue_empty && line_room && !snp_line_use;

  always_comb begin
    o_snp_has_data = 1'b0;
    o_snp_ready = 1'b1;
    if (i_snp_src == SNRSP_DATA) begin
      o_snp_has_data = 1'b1;
      o_snp_ready = snp_line_grant;
    end else if (i_snp_src == SNRSP_WB_BUF) begin
      o_snp_has_data = look_data_r;
      o_snp_ready = look_ready_r && (!look_data_r || snp_line_grant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_snoop_r <= 1'b0;
    end else if (snp_line_use) begin
      prefer_snoop_r <= 1'b0;
    end else if (wb_read) begin
      prefer_snoop_r <= 1'b1;
    end
  end

  // Update the entries
  always_comb begin
    valid_nxt       = valid_r & ~comp_free;
    req_queued_nxt  = req_queued_r;
    req_taken_nxt   = req_taken_r;
    req_sent_nxt    = req_sent_r;
    data_queued_nxt = data_queued_r;

    // Drop a queued entry that completed early
    if (cand_fill && !valid_r[req_head]) begin
      req_queued_nxt[req_head] = 1'b0;
    end
    if (cand_kill) begin
      req_queued_nxt[cand_idx_r] = 1'b0;
    end

    // Take the candidate toward the pins
    if (i_req_take) begin
      req_queued_nxt[cand_idx_r]  = 1'b0;
      req_taken_nxt[cand_idx_r]   = 1'b1;
      data_queued_nxt[cand_idx_r] = op_has_data(cand_r.op);
    end

    // Mark the request sent
    if (i_req_sent) begin
      req_sent_nxt[pin_idx_r] = 1'b1;
      if (!data_push) begin
        data_queued_nxt[pin_idx_r] = 1'b0;
      end
    end

    // Release the data reference once its line is read
    if (wb_read) begin
      data_queued_nxt[data_head] = 1'b0;
    end

    // Allocate
    if (alloc_en) begin
      valid_nxt[alloc_idx]       = 1'b1;
      req_queued_nxt[alloc_idx]  = 1'b1;
      req_taken_nxt[alloc_idx]   = 1'b0;
      req_sent_nxt[alloc_idx]    = 1'b0;
      data_queued_nxt[alloc_idx] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      req_queued_r  <= '0;
      req_taken_r   <= '0;
      req_sent_r    <= '0;
      data_queued_r <= '0;
      lines_r       <= '0;
    end else begin
      valid_r       <= valid_nxt;
      req_queued_r  <= req_queued_nxt;
      req_taken_r   <= req_taken_nxt;
      req_sent_r    <= req_sent_nxt;
      data_queued_r <= data_queued_nxt;
      lines_r       <= lines_r + WB_COUNT_W'(alloc_en) - WB_COUNT_W'(|comp_free);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < WB_LINES; entry++) begin
        txn_r[entry] <= '0;
        op_r[entry]  <= FREQ_EVICT;
      end
    end else begin
      if (cancel_apply) begin
        op_r[look_idx_r] <= FREQ_EVICT;
      end
      if (alloc_en) begin
        txn_r[alloc_idx] <= push.txn;
        op_r[alloc_idx]  <= push.op;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_en) begin
      addr_r[alloc_idx] <= push.addr;
    end
  end

  assign o_lines = lines_r;

  // Queue fill levels are checked by the queues themselves
  logic unused_counts;
  assign unused_counts = ^{req_queue_count, data_queue_count};

  // Line store. The read enable is held low in reset, because the state
  // behind it is unknown until the first reset edge.
  assign rd_en = i_rst_n && (snp_read || wb_read);
  assign rd_addr = snp_read ? look_idx_r : data_head;

  pb_ram_1r1w #(
      .DEPTH(WB_LINES),
      .WIDTH($bits(pb_line_t))
  ) u_lines (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_line),
      .i_wr_en  (alloc_en),
      .i_wr_addr(alloc_idx),
      .i_wr_data(push.line)
  );

  // Capture the line read last cycle. A writeback that completed early is
  // dropped here, and its slot reservation simply lapses.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
      cap_keep_r  <= 1'b0;
      cap_kind_r  <= FDAT_WRITE;
      cap_id_r    <= '0;
    end else begin
      cap_valid_r <= rd_en;
      cap_keep_r  <= snp_read || valid_r[data_head];
      cap_kind_r  <= snp_read ? FDAT_SNOOP : FDAT_WRITE;
      cap_id_r    <= snp_read ? i_snp_id : pb_fab_id_t'(txn_r[data_head]);
    end
  end

  // Line queue toward data out
  assign slot_push_ram = cap_valid_r && cap_keep_r;
  assign slot_push_snoop = snp_line_use && (i_snp_src == SNRSP_DATA);
  assign slot_push = slot_push_ram || slot_push_snoop;

  always_ff @(posedge i_clk) begin
    if (slot_push) begin
      slot_kind_r[slot_wr_r] <= slot_push_ram ? cap_kind_r : FDAT_SNOOP;
      slot_id_r[slot_wr_r]   <= slot_push_ram ? cap_id_r : i_snp_id;
      slot_line_r[slot_wr_r] <= slot_push_ram ? rd_line : i_snp_line;
    end
  end

  // Snoop data waits for its response to leave first
  assign head_line = slot_line_r[slot_rd_r];
  assign o_fab_dout_valid = (slot_count_r != '0) &&
      ((slot_kind_r[slot_rd_r] == FDAT_WRITE) || beat_r || (credit_r != '0));
  assign o_fab_dout.kind = slot_kind_r[slot_rd_r];
  assign o_fab_dout.id = slot_id_r[slot_rd_r];
  assign o_fab_dout.beat = beat_r;
  assign o_fab_dout.data = beat_r ? head_line.data[BEAT_W+:BEAT_W] : head_line.data[0+:BEAT_W];
  assign o_fab_dout.poison = beat_r ? head_line.poison[GRANULES_PER_BEAT+:GRANULES_PER_BEAT] :
      head_line.poison[0+:GRANULES_PER_BEAT];

  assign dout_fire = o_fab_dout_valid && i_fab_dout_ready;
  assign slot_pop = dout_fire && beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_wr_r    <= '0;
      slot_rd_r    <= '0;
      slot_count_r <= '0;
      beat_r       <= 1'b0;
      credit_r     <= '0;
    end else begin
      if (slot_push) begin
        slot_wr_r <= slot_wr_r + 1'b1;
      end
      if (slot_pop) begin
        slot_rd_r <= slot_rd_r + 1'b1;
      end
      slot_count_r <= slot_count_r + SLOT_COUNT_W'(slot_push) - SLOT_COUNT_W'(slot_pop);
      if (dout_fire) begin
        beat_r <= !beat_r;
      end
      credit_r <= credit_r + CREDIT_W'(i_snp_rsp_sent) -
          CREDIT_W'(dout_fire && !beat_r && (o_fab_dout.kind == FDAT_SNOOP));
    end
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Allocation
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) alloc_en |-> free[alloc_idx])
  else $error("pb_wb_buffer: allocated entry %0d is in use", alloc_idx);

  a_lines_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(lines_r) <= WB_LINES && int'(lines_r) == $countones(
      valid_r
  ))
  else $error("pb_wb_buffer: %0d lines counted, %0d valid", lines_r, $countones(valid_r));

  logic [WB_LINES-1:0] push_match;

  for (genvar entry = 0; entry < WB_LINES; entry++) begin : g_push_match
    assign push_match[entry] = valid_r[entry] && (txn_r[entry] == push.txn);
  end

  a_push_txn_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    alloc_en |-> (push_match & ~comp_free) == '0)
  else $error("pb_wb_buffer: pushed txn %h is already live", push.txn);

  a_push_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) alloc_en |-> (op_has_data(
      push.op
  ) || push.op == FREQ_EVICT))
  else $error("pb_wb_buffer: pushed op %s is not a write or an evict", push.op.name());

  a_queues_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    !(alloc_en && req_queue_full) && !(data_push && data_queue_full))
  else $error("pb_wb_buffer: request or data queue overflow");

  // Completions
  a_comp_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(comp_match))
  else $error("pb_wb_buffer: txn %h matches %0d entries", i_comp_txn, $countones(comp_match));

  a_comp_frees_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $countones(
      valid_r & ~valid_nxt
  ) == ((i_comp_valid && (comp_match != '0)) ? 1 : 0))
  else $error("pb_wb_buffer: %0d entries freed", $countones(valid_r & ~valid_nxt));

  a_comp_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (comp_free & (~req_sent_r | data_queued_r)) == '0)
  else $error("pb_wb_buffer: txn %h completed before its request or data left", i_comp_txn);

  // Snoop lookups
  a_snoop_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(snp_match))
  else $error("pb_wb_buffer: snoop txn %h matches %0d entries", i_snp_txn, $countones(snp_match));

  a_snoop_commit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_snp_commit |-> i_snp_valid && o_snp_ready)
  else $error("pb_wb_buffer: snoop answer committed while not ready");

  // Requests
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_req_take |-> o_req_valid)
  else $error("pb_wb_buffer: request taken while not offered");

  a_data_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) wb_read |-> req_sent_r[data_head])
  else $error("pb_wb_buffer: data of entry %0d read before its request was sent", data_head);

  // Line queue and data out
  a_line_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    int'(slot_count_r) + int'(cap_valid_r) <= LINE_SLOTS)
  else $error("pb_wb_buffer: line queue over-reserved");

  a_line_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !(slot_push_ram && slot_push_snoop))
  else $error("pb_wb_buffer: two lines pushed in one cycle");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(credit_r) <= CREDIT_MAX)
  else $error("pb_wb_buffer: %0d snoop responses ahead of their data", credit_r);

  a_dout_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_fab_dout_valid && !i_fab_dout_ready |=> o_fab_dout_valid && $stable(
      o_fab_dout
  ))
  else $error("pb_wb_buffer: data out changed before it was taken");

  a_dout_beats_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    dout_fire && !o_fab_dout.beat |=> o_fab_dout_valid && o_fab_dout.beat &&
      o_fab_dout.id == $past(
      o_fab_dout.id
  ) && o_fab_dout.kind == $past(
      o_fab_dout.kind
  ))
  else $error("pb_wb_buffer: beat 1 does not follow beat 0");
`endif

endmodule
