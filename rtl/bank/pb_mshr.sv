// Bank MSHRs

module pb_mshr
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  pb_cfg_t           i_cfg,
    input  pb_bk_look_t       i_look,
    output pb_bk_mshr_look_t  o_look,
    input  logic              i_alloc_valid,
    input  pb_bk_mshr_alloc_t i_alloc,
    input  logic              i_merge_valid,
    input  pb_bk_mshr_merge_t i_merge,
    input  logic              i_wb_done_valid,
    input  pb_bk_wb_done_t    i_wb_done,
    input  logic              i_promote_valid,
    input  pb_promote_t       i_promote,
    output logic              o_req_valid,
    output pb_bk_mshr_req_t   o_req,
    input  logic              i_req_take,
    input  logic              i_fb_valid,
    input  pb_bk_fb_t         i_fb,
    input  logic              i_fab_data_valid,
    input  pb_fab_data_in_t   i_fab_data,
    input  logic              i_fab_comp_valid,
    input  pb_fab_comp_t      i_fab_comp,
    output logic              o_fab_req_valid,
    input  logic              i_fab_req_ready,
    output pb_fab_req_t       o_fab_req,
    output logic              o_comp_ack_valid,
    input  logic              i_comp_ack_ready,
    output pb_fab_id_t        o_comp_ack,
    output logic              o_stray_hold,
    input  logic              i_comp_ack_done_valid,
    input  pb_mshr_t          i_comp_ack_done,
    input  pb_mshr_t          i_fill_idx,
    output pb_line_t          o_fill_line,
    output logic              o_release,
    input  logic              i_wb_collect,
    output logic              o_walk_wb_live,
    output pb_bank_events_t   o_events,
    output logic              o_err_valid,
    output pb_err_report_t    o_err
);

  localparam int ENTRIES = MSHRS_PER_BANK;
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  // Size the stray CompAck queue. A beat taken at the fabric pins in cycle t is pushed in t+1 from
  // the fabric interface's register, and the hold registered from that push closes the pins from
  // t+2, so one more beat, taken in t+1, can still arrive after the hold is decided. One entry
  // beyond that lets a lone stray pass without stalling the read data.
  localparam int STRAY_LATE = 1;
  localparam int STRAY_DEPTH = STRAY_LATE + 2;
  localparam int STRAY_COUNT_W = $clog2(STRAY_DEPTH + 1);
  localparam int STRAY_USED_W = $clog2(STRAY_DEPTH + 2);
  localparam logic [STRAY_USED_W-1:0] STRAY_HOLD_AT = STRAY_USED_W'(STRAY_DEPTH - STRAY_LATE);

  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Transaction ID of an entry's read or CMO
  function automatic pb_fab_id_t read_id(pb_mshr_t entry);
    return pb_fab_id_t'(pb_bk_txn(pb_bank_t'(BANK_ID), entry, TXN_READ));
  endfunction

  // Lowest set bit of an entry vector
  function automatic pb_mshr_t first_entry(entry_vec_t vector);
    pb_mshr_t index;
    index = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (vector[entry]) begin
        index = pb_mshr_t'(entry);
      end
    end
    return index;
  endfunction

  // Entry state
  entry_vec_t entry_valid;
  pb_bk_mshr_kind_e entry_kind[ENTRIES];
  pb_line_addr_t entry_addr[ENTRIES];
  pb_set_t entry_set[ENTRIES];
  pb_way_t entry_way[ENTRIES];
  entry_vec_t entry_read_live;
  entry_vec_t entry_wb_live;
  pb_line_addr_t entry_wb_addr[ENTRIES];
  entry_vec_t entry_reserve;
  entry_vec_t entry_can_merge;
  entry_vec_t entry_outstanding;
  entry_vec_t entry_send;
  pb_fab_req_op_e entry_fab_op[ENTRIES];
  entry_vec_t entry_fab_prefetch;
  logic [1:0] entry_data_expected[ENTRIES];
  entry_vec_t entry_read_comp_expected;
  entry_vec_t entry_wb_comp_expected;
  entry_vec_t entry_req_valid;
  pb_bk_mshr_req_t entry_req[ENTRIES];
  entry_vec_t entry_in_flight;
  entry_vec_t entry_ack_pending;
  entry_vec_t entry_ack_due;
  pb_core_t entry_core[ENTRIES];
  pb_line_t entry_fill_line[ENTRIES];
  entry_vec_t entry_fill_poisoned;
  entry_vec_t entry_release;

  // Per-entry controls
  entry_vec_t alloc_sel;
  entry_vec_t merge_sel;
  entry_vec_t promote_sel;
  entry_vec_t wb_done_sel;
  entry_vec_t fab_sent_sel;
  entry_vec_t data_sel;
  entry_vec_t read_comp_sel;
  entry_vec_t wb_comp_sel;
  entry_vec_t ack_sent_sel;
  entry_vec_t ack_done_sel;
  entry_vec_t take_sel;
  entry_vec_t fb_sel;

  // Lookup
  entry_vec_t skip;
  entry_vec_t read_match;
  entry_vec_t wb_match;
  entry_vec_t ack_match;
  entry_vec_t alloc_ack_match;
  pb_mshr_t read_idx;
  pb_mshr_t wb_idx;
  count_t prefetch_count;
  count_t maint_count;
  logic prefetch_room_r[2];
  logic maint_room_r[2];
  logic alloc_prefetch;
  logic alloc_maint;
  logic walk_wb_live_r;
  entry_vec_t wb_tracked_nxt;
  entry_vec_t wb_tracked_r;
  entry_vec_t taken;
  entry_vec_t spare;
  entry_vec_t spare_rest;
  logic spare_first_valid_r;
  logic spare_second_valid_r;
  pb_mshr_t spare_first_r;
  pb_mshr_t spare_second_r;
  logic spare_first_lost;

  // Requests into the arbiter
  entry_vec_t req_ready;
  entry_vec_t req_urgent;
  entry_vec_t req_pick;
  entry_vec_t req_grant;
  pb_mshr_t req_idx;
  logic req_any;
  logic req_load;
  logic req_valid_r;
  entry_vec_t req_sel_r;
  pb_bk_mshr_req_t req_r;
  pb_bk_mshr_req_t req_nxt;

  // Fabric requests
  entry_vec_t ack_block_r[ENTRIES];
  entry_vec_t send_ready;
  entry_vec_t send_urgent;
  entry_vec_t send_pick;
  entry_vec_t send_grant;
  pb_mshr_t send_idx;
  logic send_any;
  logic fab_load;
  logic fab_valid_r;
  pb_fab_req_t fab_req_nxt;
  logic fab_loaded_r;
  pb_fab_req_t fab_picked_r;
  pb_fab_req_t fab_kept_r;

  // Incoming fabric IDs
  pb_txn_id_t data_txn;
  logic data_ours;
  logic data_taken;
  logic data_stray;
  logic data_stray_done;
  pb_txn_id_t comp_txn;
  logic comp_ours;
  logic comp_taken;
  logic comp_stray;

  // CompAck output
  entry_vec_t ack_candidates;
  logic ack_load;
  logic ack_valid_r;
  logic ack_stray_r;
  pb_mshr_t ack_idx_r;
  pb_fab_id_t ack_id_r;
  logic ack_accept;
  logic stray_push;
  logic stray_pop;
  logic stray_full;
  logic stray_empty;
  pb_fab_id_t stray_id;
  logic [STRAY_COUNT_W-1:0] stray_count;
  logic [STRAY_USED_W-1:0] stray_used;
  logic stray_hold_r;

  // Errors
  logic err_valid_r;
  logic full_r;
  pb_err_report_t err_r;
  logic err_valid_nxt;
  pb_err_report_t err_nxt;
  logic poison_fill;
  logic release_any;
  logic unused_fields;

  // Route the commands to their entries
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      alloc_sel[entry] = i_alloc_valid && (i_alloc.idx == pb_mshr_t'(entry));
      merge_sel[entry] = i_merge_valid && (i_merge.idx == pb_mshr_t'(entry));
      wb_done_sel[entry] = i_wb_done_valid && (i_wb_done.idx == pb_mshr_t'(entry));
      promote_sel[entry] = i_promote_valid && entry_read_live[entry] &&
          (entry_kind[entry] == MK_PREFETCH) && (entry_addr[entry] == i_promote.addr);
      fb_sel[entry] = i_fb_valid && (i_fb.src.kind == SRC_MSHR) && (i_fb.mshr == pb_mshr_t'(entry));
      take_sel[entry] = i_req_take && req_sel_r[entry];
      fab_sent_sel[entry] = fab_load && send_grant[entry];
      data_sel[entry] = data_taken && (data_txn.mshr == pb_mshr_t'(entry));
      read_comp_sel[entry] = comp_taken && (comp_txn.slot == TXN_READ) &&
          (comp_txn.mshr == pb_mshr_t'(entry));
      wb_comp_sel[entry] = comp_taken && (comp_txn.slot == TXN_WRITEBACK) &&
          (comp_txn.mshr == pb_mshr_t'(entry));
      ack_sent_sel[entry] = ack_accept && !ack_stray_r && (ack_idx_r == pb_mshr_t'(entry));
      ack_done_sel[entry] = i_comp_ack_done_valid && (i_comp_ack_done == pb_mshr_t'(entry));
    end
  end

  // Entries
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    pb_mshr_entry u_entry (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_alloc_valid       (alloc_sel[entry]),
        .i_alloc             (i_alloc),
        .i_merge_valid       (merge_sel[entry]),
        .i_merge_waiter      (i_merge.waiter),
        .i_promote           (promote_sel[entry]),
        .i_wb_done_valid     (wb_done_sel[entry]),
        .i_wb_done_pushed    (i_wb_done.pushed),
        .i_fab_sent          (fab_sent_sel[entry]),
        .i_data_valid        (data_sel[entry]),
        .i_data_beat         (i_fab_data.beat),
        .i_data_state        (i_fab_data.state),
        .i_data              (i_fab_data.data),
        .i_data_poison       (i_fab_data.poison),
        .i_read_comp         (read_comp_sel[entry]),
        .i_wb_comp           (wb_comp_sel[entry]),
        .i_ack_sent          (ack_sent_sel[entry]),
        .i_ack_done          (ack_done_sel[entry]),
        .i_req_take          (take_sel[entry]),
        .i_fb_valid          (fb_sel[entry]),
        .i_fb_retry          (i_fb.retry),
        .o_valid             (entry_valid[entry]),
        .o_kind              (entry_kind[entry]),
        .o_addr              (entry_addr[entry]),
        .o_set               (entry_set[entry]),
        .o_way               (entry_way[entry]),
        .o_read_live         (entry_read_live[entry]),
        .o_wb_live           (entry_wb_live[entry]),
        .o_wb_addr           (entry_wb_addr[entry]),
        .o_reserve           (entry_reserve[entry]),
        .o_can_merge         (entry_can_merge[entry]),
        .o_outstanding       (entry_outstanding[entry]),
        .o_send              (entry_send[entry]),
        .o_fab_op            (entry_fab_op[entry]),
        .o_fab_prefetch      (entry_fab_prefetch[entry]),
        .o_data_expected     (entry_data_expected[entry]),
        .o_read_comp_expected(entry_read_comp_expected[entry]),
        .o_wb_comp_expected  (entry_wb_comp_expected[entry]),
        .o_req_valid         (entry_req_valid[entry]),
        .o_req               (entry_req[entry]),
        .o_in_flight         (entry_in_flight[entry]),
        .o_ack_pending       (entry_ack_pending[entry]),
        .o_ack_due           (entry_ack_due[entry]),
        .o_core              (entry_core[entry]),
        .o_fill_line         (entry_fill_line[entry]),
        .o_fill_poisoned     (entry_fill_poisoned[entry]),
        .o_release           (entry_release[entry])
    );
  end

  // Match the T2 line against read lines and owned writebacks. A replay
  // passes entries of its line that have written their fill and only replay.
  // A replay that misses again allocates a second entry of the line, and the
  // two would otherwise wait for each other's replays without end.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      skip[entry] = i_look.skip_mshr_valid && (i_look.skip_mshr == pb_mshr_t'(entry));
      read_match[entry] = (i_look.skip_mshr_valid ? entry_outstanding[entry] :
                                                    entry_read_live[entry]) && !skip[entry] &&
          (entry_addr[entry] == i_look.addr);
      wb_match[entry] = entry_wb_live[entry] && !skip[entry] &&
          (entry_wb_addr[entry] == i_look.addr);
      ack_match[entry] = entry_ack_pending[entry] && (entry_addr[entry] == i_look.addr);
      alloc_ack_match[entry] = entry_ack_pending[entry] && (entry_addr[entry] == i_alloc.addr);
    end
  end

  assign read_idx = first_entry(read_match);
  assign wb_idx = first_entry(wb_match);

  // Count the live prefetch and maintenance entries, and the one being
  // allocated now, because the next decision comes a cycle before that
  // allocation shows in the entries
  assign alloc_prefetch = i_alloc_valid && (i_alloc.kind == MK_PREFETCH);
  assign alloc_maint = i_alloc_valid && (i_alloc.kind == MK_MAINT);

  always_comb begin
    prefetch_count = count_t'(alloc_prefetch);
    maint_count = count_t'(alloc_maint);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_valid[entry] && (entry_kind[entry] == MK_PREFETCH)) begin
        prefetch_count = prefetch_count + 1'b1;
      end
      if (entry_valid[entry] && (entry_kind[entry] == MK_MAINT)) begin
        maint_count = maint_count + 1'b1;
      end
    end
    taken = entry_valid | alloc_sel;
  end

  // Judge the limits from last cycle's counts, which still hold every entry
  // live now, with room for one more in case this cycle allocates one. An
  // entry freed last cycle is counted a cycle too long, which only delays a
  // prefetch or maintenance miss.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefetch_room_r <= '{1'b1, 1'b1};
      maint_room_r <= '{1'b1, 1'b1};
    end else begin
      prefetch_room_r[0] <= int'(prefetch_count) < MSHR_PREFETCH_MAX;
      prefetch_room_r[1] <= int'(prefetch_count) + 1 < MSHR_PREFETCH_MAX;
      maint_room_r[0] <= int'(maint_count) < MSHR_MAINT_MAX;
      maint_room_r[1] <= int'(maint_count) + 1 < MSHR_MAINT_MAX;
    end
  end

  // Track every write-back that is live while the maintenance engine collects
  // them, until it ends. Nothing joins once collection stops, so the tracked
  // set only shrinks while the engine drains it.
  assign wb_tracked_nxt = entry_wb_live & (wb_tracked_r | {ENTRIES{i_wb_collect}});

  // Show the walker's write-backs from the cycle after their allocation until
  // the cycle after their completion, and the tracked write-backs a cycle after
  // they are tracked. T3 answers a flush with its allocation or later, and the
  // maintenance engine counts the answer two cycles after T3.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_tracked_r   <= '0;
      walk_wb_live_r <= 1'b0;
    end else begin
      wb_tracked_r   <= wb_tracked_nxt;
      walk_wb_live_r <= (maint_count != '0) || (|wb_tracked_r);
    end
  end

  assign o_walk_wb_live = walk_wb_live_r;

  // Register the two lowest entries that are neither live nor being
  // allocated, for the next decision. An entry live now stays taken next
  // cycle unless it frees, so both are free then, and the allocation made in
  // T3 next cycle takes at most one of them. An entry freed this cycle shows
  // as free a cycle late.
  assign spare = ~taken;
  assign spare_rest = spare & (spare - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_first_valid_r  <= 1'b1;
      spare_second_valid_r <= 1'b1;
      spare_first_r        <= pb_mshr_t'(0);
      spare_second_r       <= pb_mshr_t'(1);
    end else begin
      spare_first_valid_r  <= |spare;
      spare_second_valid_r <= |spare_rest;
      spare_first_r        <= first_entry(spare);
      spare_second_r       <= first_entry(spare_rest);
    end
  end

  // Pass over the first spare entry when T3 allocates it now
  assign spare_first_lost = i_alloc_valid && (i_alloc.idx == spare_first_r);

  // Answer the lookup. A writeback match names its own entry, because an
  // external snoop needs that entry's writeback ID.
  always_comb begin
    o_look = '0;
    o_look.on_read = |read_match;
    o_look.on_wb = |wb_match;
    o_look.hit = o_look.on_read || o_look.on_wb;
    o_look.idx = o_look.on_wb ? wb_idx : read_idx;
    o_look.kind = entry_kind[o_look.idx];
    o_look.can_merge = o_look.on_read && !o_look.on_wb && entry_can_merge[read_idx];
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_reserve[entry] && (entry_set[entry] == i_look.set)) begin
        o_look.set_ways[entry_way[entry]] = 1'b1;
      end
      if (entry_ack_pending[entry] && (entry_set[entry] == i_look.set)) begin
        o_look.ack_ways[entry_way[entry]] = 1'b1;
      end
    end
    o_look.free = (spare_first_valid_r && !spare_first_lost) || spare_second_valid_r;
    o_look.free_idx = (spare_first_valid_r && !spare_first_lost) ? spare_first_r : spare_second_r;
    o_look.prefetch_ok = prefetch_room_r[alloc_prefetch];
    o_look.maint_ok = maint_room_r[alloc_maint];
    o_look.ack_wait = |(ack_match & ~skip);
  end

  // Offer one request to the arbiter from a register, demand entries first.
  // The next offer is picked among the other entries while one is offered, so
  // that the arbiter's take only selects the next value. An entry's offer
  // holds until it is taken, and its in-flight flag rises the cycle after.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      req_ready[entry]  = entry_req_valid[entry] && !req_sel_r[entry];
      req_urgent[entry] = req_ready[entry] && (entry_kind[entry] inside {MK_DEMAND, MK_CMO});
    end
  end

  assign req_pick = (|req_urgent) ? req_urgent : req_ready;
  assign req_load = !req_valid_r || i_req_take;

  pb_rr_arb #(
      .N(ENTRIES)
  ) u_req_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req_pick),
      .i_advance  (req_load && req_any),
      .o_grant    (req_grant),
      .o_grant_idx(req_idx),
      .o_any      (req_any)
  );

  always_comb begin
    req_nxt = entry_req[req_idx];
    req_nxt.mshr = req_idx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_sel_r   <= '0;
    end else if (req_load) begin
      req_valid_r <= req_any;
      req_sel_r   <= req_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load && req_any) begin
      req_r <= req_nxt;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Note the entries of the same line that still owe a CompAck. The new
  // entry holds its fabric request until those CompAcks are out, because the
  // home takes one transaction per line and a read ends only with its CompAck.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!i_rst_n) begin
        ack_block_r[entry] <= '0;
      end else if (alloc_sel[entry]) begin
        ack_block_r[entry] <= alloc_ack_match;
      end else begin
        ack_block_r[entry] <= ack_block_r[entry] & entry_ack_pending;
      end
    end
  end

  // Pick a fabric request, demand entries first, into the output register
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      send_ready[entry]  = entry_send[entry] && !(|(ack_block_r[entry] & entry_ack_pending));
      send_urgent[entry] = send_ready[entry] && (entry_kind[entry] inside {MK_DEMAND, MK_CMO});
    end
  end

  assign send_pick = (|send_urgent) ? send_urgent : send_ready;
  assign fab_load  = send_any && (!fab_valid_r || i_fab_req_ready);

  pb_rr_arb #(
      .N(ENTRIES)
  ) u_send_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (send_pick),
      .i_advance  (fab_load),
      .o_grant    (send_grant),
      .o_grant_idx(send_idx),
      .o_any      (send_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fab_valid_r <= 1'b0;
    end else if (fab_load) begin
      fab_valid_r <= 1'b1;
    end else if (i_fab_req_ready) begin
      fab_valid_r <= 1'b0;
    end
  end

  // Pick the next request whatever the ready
  always_comb begin
    fab_req_nxt.id = read_id(send_idx);
    fab_req_nxt.op = entry_fab_op[send_idx];
    fab_req_nxt.addr = entry_addr[send_idx];
    fab_req_nxt.prefetch = entry_fab_prefetch[send_idx];
  end

  // Register both the picked and the shown request every cycle, and the load that chooses between
  // them a cycle later. The ready arrives late through the fabric interface's arbiter, and this
  // way it reaches one register instead of the enables of the whole request. The choice steers
  // data only and takes no reset, like the single request register that it replaces, so the pins
  // show exactly what that register would hold.
  always_ff @(posedge i_clk) begin
    fab_loaded_r <= fab_load;
    fab_picked_r <= fab_req_nxt;
    fab_kept_r   <= o_fab_req;
  end

  assign o_fab_req_valid = fab_valid_r;
  assign o_fab_req = fab_loaded_r ? fab_picked_r : fab_kept_r;

  // Check incoming IDs against the live transactions
  assign data_txn = pb_txn_id_t'(i_fab_data.id[TXN_ID_W-1:0]);
  assign data_ours = (i_fab_data.id[FAB_ID_W-1:TXN_ID_W] == '0) &&
      (data_txn.bank == pb_bank_t'(BANK_ID)) && (data_txn.slot == TXN_READ);
  assign data_taken = i_fab_data_valid && data_ours &&
      entry_data_expected[data_txn.mshr][i_fab_data.beat];
  assign data_stray = i_fab_data_valid && !data_taken;

  // Stray read data is reported and owes its CompAck at beat 1
  assign data_stray_done = data_stray && i_fab_data.beat;

  assign comp_txn = pb_txn_id_t'(i_fab_comp.id[TXN_ID_W-1:0]);
  assign comp_ours = (i_fab_comp.id[FAB_ID_W-1:TXN_ID_W] == '0) &&
      (comp_txn.bank == pb_bank_t'(BANK_ID));
  assign comp_taken = i_fab_comp_valid && comp_ours &&
      ((comp_txn.slot == TXN_READ) ? entry_read_comp_expected[comp_txn.mshr] :
                                     entry_wb_comp_expected[comp_txn.mshr]);
  assign comp_stray = i_fab_comp_valid && !comp_taken;

  // Queue a CompAck for stray read data after its beat 1
  assign stray_push = data_stray_done;

  pb_fifo #(
      .WIDTH(FAB_ID_W),
      .DEPTH(STRAY_DEPTH)
  ) u_stray_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (stray_push),
      .i_wdata(i_fab_data.id),
      .o_full (stray_full),
      .i_pop  (stray_pop),
      .o_rdata(stray_id),
      .o_empty(stray_empty),
      .o_count(stray_count)
  );

  // Hold the fabric's read data while the free room after this cycle's push is no more than the
  // beats still on their way. Pops are left out, which can keep the hold one cycle longer.
  assign stray_used = STRAY_USED_W'(stray_count) + STRAY_USED_W'(stray_push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stray_hold_r <= 1'b0;
    end else begin
      stray_hold_r <= (stray_used >= STRAY_HOLD_AT);
    end
  end

  assign o_stray_hold = stray_hold_r;

  // Load a CompAck, entries first, never the one already waiting
  assign ack_accept = ack_valid_r && i_comp_ack_ready;
  assign ack_candidates = entry_ack_due &
      ~((ack_valid_r && !ack_stray_r) ? (entry_vec_t'(1) << ack_idx_r) : '0);
  assign ack_load = (!ack_valid_r || i_comp_ack_ready) && ((|ack_candidates) || !stray_empty);
  assign stray_pop = ack_load && !(|ack_candidates);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_valid_r <= 1'b0;
      ack_stray_r <= 1'b0;
      ack_idx_r   <= '0;
    end else if (ack_load) begin
      ack_valid_r <= 1'b1;
      ack_stray_r <= !(|ack_candidates);
      ack_idx_r   <= first_entry(ack_candidates);
    end else if (i_comp_ack_ready) begin
      ack_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_load) begin
      ack_id_r <= (|ack_candidates) ? read_id(first_entry(ack_candidates)) : stray_id;
    end
  end

  assign o_comp_ack_valid = ack_valid_r;
  assign o_comp_ack = ack_id_r;

  // Serve the data pipeline from the fill buffers
  assign o_fill_line = entry_fill_line[i_fill_idx];

  // Report stray IDs and poisoned fills. A stray beat 1 or a stray completion can come in the
  // cycle of a poisoned beat or of each other, so every one is counted and a stray is kept as the
  // record. A fill is reported at its first poisoned beat only, so that a line poisoned in both
  // beats counts once.
  assign poison_fill = data_taken && (i_fab_data.poison != '0) &&
      !entry_fill_poisoned[data_txn.mshr];
  assign err_valid_nxt = data_stray_done || comp_stray || poison_fill;

  always_comb begin
    err_nxt = '0;
    err_nxt.count = pb_err_count_t'(data_stray_done) + pb_err_count_t'(comp_stray) +
        pb_err_count_t'(poison_fill);
    err_nxt.kinds[ERR_FABRIC_ID] = data_stray_done || comp_stray;
    err_nxt.fabric_ids = pb_err_fabric_ids_t'(data_stray_done) + pb_err_fabric_ids_t'(comp_stray);
    err_nxt.kinds[ERR_POISON_FILL] = poison_fill;
    err_nxt.rec.bank = pb_bank_t'(BANK_ID);
    if (err_nxt.kinds[ERR_FABRIC_ID]) begin
      err_nxt.rec.kind = ERR_FABRIC_ID;
    end else begin
      err_nxt.rec.kind = ERR_POISON_FILL;
      err_nxt.rec.core = entry_core[data_txn.mshr];
      err_nxt.rec.set  = entry_set[data_txn.mshr];
      err_nxt.rec.way  = entry_way[data_txn.mshr];
      err_nxt.rec.addr = entry_addr[data_txn.mshr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else begin
      err_valid_r <= err_valid_nxt;
      err_r.count <= err_nxt.count;
      err_r.kinds <= err_nxt.kinds;
      err_r.fabric_ids <= err_nxt.fabric_ids;
      if (err_valid_nxt) begin
        err_r.rec <= err_nxt.rec;
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Count full cycles from a register. The fill count is left to the tag
  // pipeline, which sees the same feedback.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
    end else begin
      full_r <= &entry_valid;
    end
  end

  always_comb begin
    o_events = '0;
    o_events.mshr_full = full_r;
  end

  // Drop the fields that serve other units
  assign unused_fields = ^{i_cfg, i_look.skip_tracker_valid, i_look.skip_tracker, i_promote.core,
                           i_promote.victim_valid, i_promote.victim,
                           i_fb.tracker, i_fb.op};

  // Wake waiting requests when a line, a way or an entry is given up
  assign release_any = |entry_release;
  assign o_release = release_any;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Prefetch entries need memory fills
  a_prefetch_fill_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_alloc_valid && (i_alloc.kind == MK_PREFETCH) |-> i_cfg.mem_fill_en)
  else $error("pb_mshr: prefetch MSHR allocated with memory fills disabled");

  // Allocation limits
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_alloc_valid |-> !entry_valid[i_alloc.idx])
  else $error("pb_mshr: allocation of live entry %0d", i_alloc.idx);

  // The free entry chosen a cycle ahead is neither live nor allocated in T3
  a_free_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_look.free |-> !entry_valid[o_look.free_idx] && !alloc_sel[o_look.free_idx])
  else $error("pb_mshr: free entry %0d offered while taken", o_look.free_idx);

  // No free entry is missed except one freed in the cycle before
  a_free_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !o_look.free |-> &($past(
      taken
  ) | alloc_sel))
  else $error("pb_mshr: no free entry offered while one was free");

  a_prefetch_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      int'(prefetch_count) <= MSHR_PREFETCH_MAX)
  else $error("pb_mshr: %0d prefetch entries live", prefetch_count);

  a_maint_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(maint_count) <= MSHR_MAINT_MAX)
  else $error("pb_mshr: %0d maintenance entries live", maint_count);

  a_prefetch_alloc_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_alloc_valid && (i_alloc.kind == MK_PREFETCH) |-> int'(prefetch_count) <= MSHR_PREFETCH_MAX)
  else $error("pb_mshr: prefetch allocation beyond the limit");

  // The registered limits are never looser than the counts
  a_prefetch_ok_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_look.prefetch_ok |-> int'(prefetch_count) < MSHR_PREFETCH_MAX)
  else $error("pb_mshr: prefetch room judged from a stale count");

  a_maint_ok_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_look.maint_ok |-> int'(maint_count) < MSHR_MAINT_MAX)
  else $error("pb_mshr: maintenance room judged from a stale count");

  // A live maintenance entry shows in the level, since it was counted a cycle ago
  a_walk_wb_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (maint_count != count_t'(alloc_maint)) |-> o_walk_wb_live)
  else $error("pb_mshr: a maintenance entry is live while the walker write-back level is low");

  // A tracked write-back shows in the level, joins only while the engine collects and
  // belongs to an entry whose write-back was live
  entry_vec_t wb_tracked_last_r;
  entry_vec_t wb_live_last_r;
  logic collect_last_r;

  always_ff @(posedge i_clk) begin
    wb_tracked_last_r <= wb_tracked_r;
    wb_live_last_r <= entry_wb_live;
    collect_last_r <= i_wb_collect;
  end

  a_tracked_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (wb_tracked_r != '0) |=> o_walk_wb_live)
  else $error("pb_mshr: a tracked write-back is live while the write-back level is low");

  a_tracked_joins_in_collect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (wb_tracked_r & ~wb_tracked_last_r) != '0 |-> collect_last_r)
  else $error("pb_mshr: a write-back joined the tracked set outside collection");

  a_tracked_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (wb_tracked_r & ~wb_live_last_r) == '0)
  else $error("pb_mshr: an entry is tracked with no live write-back");

  a_maint_alloc_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_alloc_valid && (i_alloc.kind == MK_MAINT) |-> int'(maint_count) <= MSHR_MAINT_MAX)
  else $error("pb_mshr: maintenance allocation beyond the limit");

  // One fabric transaction per line
  for (genvar first = 0; first < ENTRIES; first++) begin : g_line_check
    for (genvar second = first + 1; second < ENTRIES; second++) begin : g_pair
      a_one_read :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
          !(entry_outstanding[first] && entry_outstanding[second] &&
            (entry_addr[first] == entry_addr[second])))
      else $error("pb_mshr: entries %0d and %0d read one line", first, second);

      a_one_writeback :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
          !(entry_wb_live[first] && entry_wb_live[second] &&
            (entry_wb_addr[first] == entry_wb_addr[second])))
      else $error("pb_mshr: entries %0d and %0d write back one line", first, second);

      a_read_after_writeback :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
          !(entry_outstanding[first] && entry_wb_live[second] &&
            (entry_addr[first] == entry_wb_addr[second])) &&
          !(entry_outstanding[second] && entry_wb_live[first] &&
            (entry_addr[second] == entry_wb_addr[first])))
      else
        $error("pb_mshr: entries %0d and %0d read a line still being written back", first, second);
    end
  end

  // Other entries of each entry's line that still owe a CompAck
  entry_vec_t acks_on_line[ENTRIES];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int other = 0; other < ENTRIES; other++) begin
        acks_on_line[entry][other] = (other != entry) && entry_ack_pending[other] &&
            (entry_addr[other] == entry_addr[entry]);
      end
    end
  end

  // No fabric request on a line whose earlier read still owes its CompAck
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_ack_check
    a_request_after_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        fab_sent_sel[entry] |-> acks_on_line[entry] == '0)
    else $error("pb_mshr: entry %0d sends before the CompAck of its line", entry);
  end

  // Merges only where there is room
  a_merge_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_merge_valid |-> entry_can_merge[i_merge.idx])
  else $error("pb_mshr: merge into entry %0d that cannot take it", i_merge.idx);

  // Request and feedback handshake
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_req_take |-> o_req_valid)
  else $error("pb_mshr: request taken while none was offered");

  a_req_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_req_valid |-> !entry_in_flight[o_req.mshr])
  else $error("pb_mshr: entry %0d offered a second request", o_req.mshr);

  // The registered offer is still the entry's own
  pb_bk_mshr_req_t req_expect;

  always_comb begin
    req_expect = entry_req[o_req.mshr];
    req_expect.mshr = o_req.mshr;
  end

  a_req_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) o_req_valid |-> $onehot(
      req_sel_r
  ) && req_sel_r[o_req.mshr] && entry_req_valid[o_req.mshr] && (o_req == req_expect))
  else $error("pb_mshr: offer of entry %0d went stale", o_req.mshr);

  a_fb_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_fb_valid && (i_fb.src.kind == SRC_MSHR) |-> entry_in_flight[i_fb.mshr])
  else $error("pb_mshr: feedback for entry %0d with no request in flight", i_fb.mshr);

  // A report carries its count and the kind of its record
  a_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (o_err_valid == (o_err.count != '0)) && (int'(o_err.count) <= ERR_MSHR_REPORTS) &&
      (!o_err_valid || o_err.kinds[o_err.rec.kind]))
  else $error("pb_mshr: error report of %0d with kinds %h", o_err.count, o_err.kinds);

  // Fabric handshakes hold until taken
  a_fab_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_fab_req_valid && !i_fab_req_ready |=> o_fab_req_valid && $stable(
      o_fab_req
  ))
  else $error("pb_mshr: fabric request changed before it was taken");

  a_comp_ack_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_comp_ack_valid && !i_comp_ack_ready |=> o_comp_ack_valid && $stable(
      o_comp_ack
  ))
  else $error("pb_mshr: CompAck changed before it was taken");

  a_stray_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) int'(stray_count) <= STRAY_DEPTH)
  else $error("pb_mshr: stray CompAck queue overrun");

  // The hold keeps every owed stray CompAck
  a_stray_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) stray_push |-> !stray_full)
  else $error("pb_mshr: stray read data %h with its CompAck queue full", i_fab_data.id);
`endif

endmodule
