// Tag pipeline smoke test

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_tag_pipe;
  import pb_pkg::*;
  import pb_bank_pkg::*;

  localparam int BANK_ID = 1;
  localparam int MAX_REPORTS = 30;
  localparam int TIMEOUT = 200;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam string RAM_PATH = "tb_pb_tag_pipe.dut.u_tag_ram.u_ram";

  logic clk;
  logic rst_n;

  // DUT ports
  pb_cfg_t cfg;
  logic issue_valid;
  pb_bk_op_t issue;
  pb_line_t issue_line;
  logic stall;
  logic slot_busy;
  logic fb_valid;
  pb_bk_fb_t fb;
  pb_bk_look_t look;
  pb_bk_mshr_look_t mshr_look;
  pb_bk_trk_look_t trk_look;
  logic mshr_alloc_valid;
  pb_bk_mshr_alloc_t mshr_alloc;
  logic mshr_merge_valid;
  pb_bk_mshr_merge_t mshr_merge;
  logic wb_done_valid;
  pb_bk_wb_done_t wb_done;
  logic trk_alloc_valid;
  pb_bk_trk_alloc_t trk_alloc;
  pb_tracker_t trk_info_idx;
  pb_bk_trk_info_t trk_info;
  logic lane_push_valid;
  pb_bk_lane_push_t lane_push;
  logic snoop_push_valid;
  pb_bk_snoop_push_t snoop_push;
  logic pointer_push_valid;
  pb_bk_lane_push_t pointer_push;
  pb_lane_room_t lane_room[NUM_CORES][NUM_LANES];
  logic dcmd_valid;
  pb_bk_dcmd_t dcmd;
  pb_line_t dcmd_line;
  pb_out_room_t wb_room;
  pb_out_room_t snp_room;
  logic walk_rsp_valid;
  pb_walk_rsp_t walk_rsp;
  pb_bank_events_t events;
  logic err_valid;
  pb_err_rec_t err;

  // MSHR and tracker tables played by the testbench
  typedef struct {
    bit live;
    pb_line_addr_t addr;
    pb_set_t set;
    pb_way_t way;
    bit reserve;
    bit wb_valid;
    pb_line_addr_t wb_addr;
    int waiters;
  } mshr_t;

  typedef struct {
    bit live;
    pb_bk_trk_kind_e kind;
    pb_line_addr_t addr;
    pb_set_t set;
    pb_way_t way;
    pb_bk_op_t op;
    bit has_data;
  } tracker_t;

  mshr_t mshr_table[MSHRS_PER_BANK];
  tracker_t trk_table[TRACKERS_PER_BANK];

  // Outputs seen for the op under test
  bit seen_fb;
  pb_bk_fb_t got_fb;
  bit seen_alloc;
  pb_bk_mshr_alloc_t got_alloc;
  bit seen_merge;
  bit seen_trk;
  pb_bk_trk_alloc_t got_trk;
  bit seen_wb_done;
  pb_bk_wb_done_t got_wb_done;
  bit seen_push;
  pb_bk_lane_push_t got_push;
  bit seen_pointer;
  pb_bk_lane_push_t got_pointer;
  bit seen_snoop;
  pb_bk_snoop_push_t got_snoop;
  bit seen_dcmd;
  pb_bk_dcmd_t got_dcmd;
  bit seen_walk;
  pb_walk_rsp_t got_walk;
  bit seen_err;
  pb_err_rec_t got_err;
  pb_bank_events_t got_events;
  int stall_cycles;
  int errors;
  int checks;

  pb_tag_pipe #(
      .BANK_ID(BANK_ID)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_cfg               (cfg),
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
      .i_lane_room         (lane_room),
      .o_dcmd_valid        (dcmd_valid),
      .o_dcmd              (dcmd),
      .o_dcmd_line         (dcmd_line),
      .i_wb_room           (wb_room),
      .i_snp_room          (snp_room),
      .o_walk_rsp_valid    (walk_rsp_valid),
      .o_walk_rsp          (walk_rsp),
      .o_events            (events),
      .o_err_valid         (err_valid),
      .o_err               (err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // Line address of a tag and set in this bank
  function automatic pb_line_addr_t line_of(int tag, int set);
    pb_line_addr_t addr;
    addr = '0;
    addr[LINE_ADDR_W-1-:TAG_W] = pb_tag_t'(tag);
    addr[$clog2(NUM_BANKS)+:SET_W] = pb_set_t'(set);
    addr[$clog2(NUM_BANKS)-1:0] = pb_bank_t'(BANK_ID);
    return addr;
  endfunction

  // Tables as the pipeline sees them, updated away from the clock edge
  mshr_t mshr_seen[MSHRS_PER_BANK];
  tracker_t trk_seen[TRACKERS_PER_BANK];

  always @(negedge clk) begin
    mshr_seen = mshr_table;
    trk_seen  = trk_table;
  end

  // Answer the lookups from the tables
  always_comb begin
    mshr_look = '0;
    mshr_look.free = 1'b0;
    mshr_look.prefetch_ok = 1'b1;
    mshr_look.maint_ok = 1'b1;
    for (int index = MSHRS_PER_BANK - 1; index >= 0; index--) begin
      if (!mshr_seen[index].live) begin
        mshr_look.free = 1'b1;
        mshr_look.free_idx = pb_mshr_t'(index);
      end
    end
    for (int index = 0; index < MSHRS_PER_BANK; index++) begin
      if (mshr_seen[index].live && !(look.skip_mshr_valid && look.skip_mshr == pb_mshr_t'(index)))
          begin
        if (mshr_seen[index].addr == look.addr) begin
          mshr_look.hit = 1'b1;
          mshr_look.idx = pb_mshr_t'(index);
          mshr_look.on_read = 1'b1;
          mshr_look.can_merge = (mshr_seen[index].waiters < MSHR_WAITERS);
        end else if (mshr_seen[index].wb_valid && mshr_seen[index].wb_addr == look.addr) begin
          mshr_look.hit   = 1'b1;
          mshr_look.idx   = pb_mshr_t'(index);
          mshr_look.on_wb = 1'b1;
        end
        if (mshr_seen[index].reserve && mshr_seen[index].set == look.set) begin
          mshr_look.set_ways[mshr_seen[index].way] = 1'b1;
        end
      end
    end
    trk_look = '0;
    for (int index = CORE_TRACKERS - 1; index >= 0; index--) begin
      if (!trk_seen[index].live) begin
        trk_look.free = 1'b1;
        trk_look.free_idx = pb_tracker_t'(index);
      end
    end
    trk_look.ext_free = !trk_seen[EXT_TRACKER].live;
    for (int index = 0; index < TRACKERS_PER_BANK; index++) begin
      if (trk_seen[index].live &&
          !(look.skip_tracker_valid && look.skip_tracker == pb_tracker_t'(index))) begin
        if (trk_seen[index].addr == look.addr) begin
          trk_look.hit = 1'b1;
          trk_look.idx = pb_tracker_t'(index);
        end
        if (trk_seen[index].set == look.set) trk_look.set_ways[trk_seen[index].way] = 1'b1;
      end
    end
    trk_info = '0;
    trk_info.kind = trk_seen[trk_info_idx].kind;
    trk_info.addr = trk_seen[trk_info_idx].addr;
    trk_info.way = trk_seen[trk_info_idx].way;
    trk_info.has_data = trk_seen[trk_info_idx].has_data;
    trk_info.op = trk_seen[trk_info_idx].op;
  end

  // Record what the pipeline produces and keep the tables
  always @(posedge clk) begin
    if (rst_n) begin
      if (fb_valid) begin
        seen_fb = 1'b1;
        got_fb  = fb;
      end
      if (mshr_alloc_valid) begin
        seen_alloc = 1'b1;
        got_alloc = mshr_alloc;
        mshr_table[mshr_alloc.idx].live = 1'b1;
        mshr_table[mshr_alloc.idx].addr = mshr_alloc.addr;
        mshr_table[mshr_alloc.idx].set = mshr_alloc.set;
        mshr_table[mshr_alloc.idx].way = mshr_alloc.way;
        mshr_table[mshr_alloc.idx].reserve = mshr_alloc.reserve;
        mshr_table[mshr_alloc.idx].wb_valid = mshr_alloc.wb_valid;
        mshr_table[mshr_alloc.idx].wb_addr = mshr_alloc.wb_addr;
        mshr_table[mshr_alloc.idx].waiters = 1;
      end
      if (mshr_merge_valid) begin
        seen_merge = 1'b1;
        mshr_table[mshr_merge.idx].waiters++;
      end
      if (trk_alloc_valid) begin
        seen_trk = 1'b1;
        got_trk = trk_alloc;
        trk_table[trk_alloc.idx].live = 1'b1;
        trk_table[trk_alloc.idx].kind = trk_alloc.kind;
        trk_table[trk_alloc.idx].addr = trk_alloc.addr;
        trk_table[trk_alloc.idx].set = trk_alloc.set;
        trk_table[trk_alloc.idx].way = trk_alloc.way;
        trk_table[trk_alloc.idx].op = trk_alloc.op;
        trk_table[trk_alloc.idx].has_data = 1'b0;
      end
      if (wb_done_valid) begin
        seen_wb_done = 1'b1;
        got_wb_done  = wb_done;
      end
      if (lane_push_valid) begin
        seen_push = 1'b1;
        got_push  = lane_push;
      end
      if (snoop_push_valid) begin
        seen_snoop = 1'b1;
        got_snoop  = snoop_push;
      end
      if (pointer_push_valid) begin
        seen_pointer = 1'b1;
        got_pointer  = pointer_push;
      end
      if (dcmd_valid) begin
        seen_dcmd = 1'b1;
        got_dcmd  = dcmd;
      end
      if (walk_rsp_valid) begin
        seen_walk = 1'b1;
        got_walk  = walk_rsp;
      end
      if (err_valid) begin
        seen_err = 1'b1;
        got_err  = err;
      end
      got_events = got_events | events;
      if (stall) stall_cycles++;
    end
  end

  task automatic clear_seen();
    seen_fb = 0;
    seen_alloc = 0;
    seen_merge = 0;
    seen_trk = 0;
    seen_wb_done = 0;
    seen_push = 0;
    seen_pointer = 0;
    seen_snoop = 0;
    seen_dcmd = 0;
    seen_walk = 0;
    seen_err = 0;
    got_events = '0;
    stall_cycles = 0;
  endtask

  // Issue one op as the arbiter would
  task automatic send(pb_bk_op_t op, pb_line_t line = '0);
    int wait_cycles;
    wait_cycles = 0;
    @(negedge clk);
    while (stall || (op.data_slot && slot_busy)) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > TIMEOUT) begin
        fail("issue never allowed");
        return;
      end
    end
    issue_valid = 1'b1;
    issue = op;
    issue_line = line;
    @(negedge clk);
    issue_valid = 1'b0;
  endtask

  // Issue two ops, the second one or more cycles after the first
  task automatic send_pair(pb_bk_op_t first, pb_bk_op_t second, int gap);
    @(negedge clk);
    while (stall || slot_busy) @(negedge clk);
    issue_valid = 1'b1;
    issue = first;
    for (int cycle = 0; cycle < gap; cycle++) begin
      @(negedge clk);
      issue_valid = 1'b0;
    end
    while (stall || (second.data_slot && slot_busy)) @(negedge clk);
    issue_valid = 1'b1;
    issue = second;
    @(negedge clk);
    issue_valid = 1'b0;
    repeat (6) @(posedge clk);
    #1;
  endtask

  // Issue one op and wait until its T3 outputs and error record are out
  task automatic run(pb_bk_op_t op, pb_line_t line = '0);
    int wait_cycles;
    clear_seen();
    send(op, line);
    wait_cycles = 0;
    while (!seen_fb && wait_cycles < TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!seen_fb) fail("no feedback");
    repeat (2) @(posedge clk);
    #1;
  endtask

  function automatic pb_bk_op_t make_op(pb_bk_op_e kind, int core, pb_line_addr_t addr);
    pb_bk_op_t op;
    op = '0;
    op.op = kind;
    op.core = pb_core_t'(core);
    op.id = REQ_ID_W'(core + 16);
    op.addr = addr;
    op.set = pb_addr_set(addr);
    op.demand = 1'b1;
    op.src.core = pb_core_t'(core);
    op.src.kind = (kind == BOP_FETCH) ? SRC_FETCH : (kind == BOP_PREFETCH) ? SRC_LOW : SRC_DATA;
    op.lane = pb_bk_resp_lane(kind);
    op.resv_beats = pb_bk_resp_beats(kind);
    op.data_slot = pb_bk_needs_slot(kind);
    return op;
  endfunction

  function automatic pb_bk_op_t make_fill(int mshr, pb_bk_op_e req_op, int core,
                                          pb_line_addr_t addr, int way, pb_fab_state_e state);
    pb_bk_op_t op;
    op = make_op(req_op, core, addr);
    op.op = BOP_FILL;
    op.src.kind = SRC_MSHR;
    op.req_op = req_op;
    op.mshr = pb_mshr_t'(mshr);
    op.way = pb_way_t'(way);
    op.fab_state = state;
    op.answer = 1'b1;
    op.data_slot = 1'b1;
    return op;
  endfunction

  function automatic pb_bk_op_t make_done(int tracker);
    pb_bk_op_t op;
    op = trk_table[tracker].op;
    op.op = BOP_COH_DONE;
    op.src.kind = SRC_COH;
    op.tracker = pb_tracker_t'(tracker);
    op.addr = trk_table[tracker].addr;
    op.set = trk_table[tracker].set;
    op.way = trk_table[tracker].way;
    op.data_slot = 1'b1;
    op.resv_beats = (trk_table[tracker].kind == TK_REQUEST) ?
        pb_bk_resp_beats(trk_table[tracker].op.op) : '0;
    return op;
  endfunction

  // Scenario lines, in one set unless said otherwise
  localparam int SET_A = 5;
  localparam int SET_B = 9;
  localparam int SET_C = 12;
  localparam int SET_REPLACE = 40;
  localparam int SET_FLUSH = 41;
  localparam int REFILLS = 4;

  initial begin
    pb_line_addr_t line_a;
    pb_line_addr_t line_b;
    pb_line_addr_t line_c;
    pb_line_addr_t line_d;
    pb_bk_op_t op;
    pb_idx_ptr_t pointer;
    int mshr_a;
    int tracker;
    int way_b;
    int open_ways;
    pb_line_addr_t line_w;
    int way_w;

    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    cfg = '0;
    cfg.log_ways = 2'd1;
    issue_valid = 1'b0;
    issue = '0;
    issue_line = '0;
    wb_room = pb_out_room_t'(2);
    snp_room = pb_out_room_t'(2);
    foreach (lane_room[core, lane]) lane_room[core][lane] = pb_lane_room_t'(LANE_DEPTH);
    foreach (mshr_table[index]) mshr_table[index] = '{default: 0};
    foreach (trk_table[index]) begin
      trk_table[index].live = 1'b0;
      trk_table[index].kind = TK_REQUEST;
      trk_table[index].addr = '0;
      trk_table[index].set = '0;
      trk_table[index].way = '0;
      trk_table[index].op = '0;
      trk_table[index].has_data = 1'b0;
    end
    clear_seen();
    line_a = line_of(100, SET_A);
    line_b = line_of(200, SET_B);
    line_c = line_of(201, SET_B);
    line_d = line_of(300, SET_C);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Initialize every set
    $display("tb_pb_tag_pipe: initializing %0d sets", SETS_PER_BANK);
    for (int set = 0; set < SETS_PER_BANK; set++) begin
      op = '0;
      op.op = BOP_WALK_INIT;
      op.src.kind = SRC_WALK;
      op.set = pb_set_t'(set);
      run(op);
      expect_true(seen_walk && got_walk.status == WALK_DONE && got_walk.set == pb_set_t'(set),
                  $sformatf("WALK_INIT of set %0d not answered DONE", set));
      expect_true(!seen_err, $sformatf("error logged by WALK_INIT of set %0d", set));
    end

    // Fetch miss allocates an MSHR on the first free way
    $display("tb_pb_tag_pipe: fetch miss, fill and hits");
    run(make_op(BOP_FETCH, 0, line_a));
    expect_true(seen_fb && !got_fb.retry, "fetch miss retried");
    expect_true(
        seen_alloc && got_alloc.kind == MK_DEMAND && got_alloc.fab_send &&
                    got_alloc.fab_op == FREQ_READ_SHARED && got_alloc.fill && got_alloc.answer &&
                    got_alloc.way == '0 && !got_alloc.wb_valid && got_alloc.reserve,
        "fetch miss allocation");
    expect_true(seen_push && got_push.beats == '0 && got_push.resv_beats == pb_beats_t'(2),
                "fetch miss must release its lane room");
    expect_true(!seen_dcmd, "fetch miss with an invalid victim must not touch the data array");
    expect_true(got_events.miss && got_events.access, "miss events");
    mshr_a = int'(got_alloc.idx);

    // A second fetch of the line merges
    run(make_op(BOP_FETCH, 1, line_a));
    expect_true(seen_merge && !seen_alloc, "second fetch must merge");

    // Fill with a unique grant answers core 0
    run(make_fill(mshr_a, BOP_FETCH, 0, line_a, 0, FST_UNIQUE));
    expect_true(
        seen_push && got_push.kind == LB_FETCH_DATA && got_push.beats == pb_beats_t'(2) &&
                    got_push.data && got_push.core == pb_core_t'(0),
        "fill answer");
    expect_true(
        seen_dcmd && got_dcmd.array_write && got_dcmd.src == DSRC_FILL &&
                    got_dcmd.to_lane && got_dcmd.row == pb_bk_data_row(
        pb_set_t'(SET_A), '0), "fill data command");
    expect_true(got_events.fill, "fill event");
    mshr_table[mshr_a].live = 1'b0;

    // Fetch hit from core 1 reads the array, with no pointer yet
    run(make_op(BOP_FETCH, 1, line_a));
    expect_true(seen_push && got_push.kind == LB_FETCH_DATA && got_push.idx_ptr == '0,
                "fetch hit answer");
    expect_true(
        seen_dcmd && got_dcmd.array_read && got_dcmd.to_lane && got_dcmd.row == pb_bk_data_row(
        pb_set_t'(SET_A), '0), "fetch hit data command");
    expect_true(got_events.hit, "hit event");

    // Index update, then a demand fetch returns the pointer
    pointer = '0;
    pointer.valid = 1'b1;
    pointer.line = pb_log_line_t'(1234);
    pointer.slot = pb_log_slot_t'(7);
    op = make_op(BOP_INDEX_UPDATE, 2, line_a);
    op.src.kind = SRC_INDEX;
    op.idx_ptr = pointer;
    run(op);
    expect_true(got_events.index_update && !seen_dcmd, "index update");
    run(make_op(BOP_FETCH, 2, line_a));
    expect_true(
        seen_push && got_push.idx_ptr == '0 && seen_pointer && got_pointer.kind == LB_POINTER &&
                got_pointer.lane == LANE_PREFETCH && got_pointer.core == pb_core_t'(2) &&
                got_pointer.idx_ptr == pointer,
        "demand fetch must return the pointer early on the prefetch lane");

    // Without room on the prefetch lane the data carries the pointer
    lane_room[2][LANE_PREFETCH] = pb_lane_room_t'(SNOOP_ROOM_MIN - 1);
    run(make_op(BOP_FETCH, 2, line_a));
    expect_true(seen_push && got_push.idx_ptr == pointer && !seen_pointer,
                "demand fetch without prefetch lane room must return the pointer with the data");
    lane_room[2][LANE_PREFETCH] = pb_lane_room_t'(LANE_DEPTH);

    // ReadShared with instruction copies gets a shared grant
    run(make_op(BOP_READ_SHARED, 3, line_a));
    expect_true(seen_push && got_push.kind == LB_DATA && got_push.grant == GRANT_SHARED,
                "ReadShared with other copies must be shared");

    // ReadUnique invalidates every instruction copy through a tracker
    $display("tb_pb_tag_pipe: ReadUnique, owner downgrade and completions");
    run(make_op(BOP_READ_UNIQUE, 3, line_a));
    expect_true(seen_trk && got_trk.kind == TK_REQUEST && seen_snoop, "ReadUnique tracker");
    expect_true(got_snoop.inv_i == 4'b0111 && got_snoop.snoop_d == '0, $sformatf(
                "ReadUnique snoops inv_i %b snoop_d %b", got_snoop.inv_i, got_snoop.snoop_d));
    expect_true(got_trk.answers[0] == 1 && got_trk.answers[3] == 0, "ReadUnique answer counts");
    expect_true(seen_push && got_push.beats == '0, "ReadUnique answers at completion");
    tracker = int'(got_trk.idx);

    // A fetch to the line waits for the tracker
    run(make_op(BOP_FETCH, 0, line_a));
    expect_true(got_fb.retry, "fetch behind a tracker must retry");

    // Completion answers with a unique grant
    run(make_done(tracker));
    expect_true(
        seen_push && got_push.kind == LB_DATA && got_push.grant == GRANT_UNIQUE &&
                    got_push.core == pb_core_t'(3),
        "ReadUnique completion answer");
    expect_true(seen_dcmd && got_dcmd.array_read && got_dcmd.to_lane, "completion reads the line");
    trk_table[tracker].live = 1'b0;

    // A fetch now downgrades the owner
    run(make_op(BOP_FETCH, 0, line_a));
    expect_true(
        seen_trk && seen_snoop && got_snoop.snoop_d == 4'b1000 &&
                    got_snoop.snoop_d_kind == SNP_SHARED && got_snoop.inv_i == '0,
        "fetch must downgrade the owner");
    tracker = int'(got_trk.idx);
    trk_table[tracker].has_data = 1'b1;
    run(make_done(tracker));
    expect_true(seen_push && got_push.kind == LB_FETCH_DATA, "downgrade completion answer");
    expect_true(
        seen_dcmd && got_dcmd.src == DSRC_COH && got_dcmd.array_write &&
                    !got_dcmd.array_read && got_dcmd.to_lane,
        "dirty data written and forwarded");
    trk_table[tracker].live = 1'b0;

    // An external SnoopShared on the dirty line returns data and keeps S
    op = make_op(BOP_SNOOP_SHARED, 0, line_a);
    op.src.kind = SRC_SNOOP;
    op.id = REQ_ID_W'(77);
    op.resv_beats = '0;
    run(op);
    expect_true(
        seen_dcmd && got_dcmd.to_snp && got_dcmd.snp.src == SNRSP_DATA &&
                    got_dcmd.snp.kept_shared && got_dcmd.array_read && got_dcmd.snp.id == 8'd77,
        "SnoopShared on a dirty line");
    run(make_op(BOP_READ_SHARED, 1, line_a));
    expect_true(seen_push && got_push.grant == GRANT_SHARED, "line in S grants shared");

    // WriteBack from a core that does not own the line is acknowledged and dropped
    run(make_op(BOP_WRITEBACK, 2, line_a), '1);
    expect_true(seen_push && got_push.kind == LB_ACK && !seen_dcmd, "WriteBack from a non-owner");

    // Two misses to one set back to back take different ways
    $display("tb_pb_tag_pipe: same-set pair, log ops and tag errors");
    clear_seen();
    send_pair(make_op(BOP_FETCH, 0, line_b), make_op(BOP_READ_SHARED, 1, line_c), 2);
    way_b = -1;
    for (int index = 0; index < MSHRS_PER_BANK; index++) begin
      if (mshr_table[index].live && mshr_table[index].addr == line_b)
        way_b = int'(mshr_table[index].way);
    end
    expect_true(way_b >= 0, "first of the same-set misses allocated nothing");
    for (int index = 0; index <= MSHRS_PER_BANK; index++) begin
      if (index == MSHRS_PER_BANK) begin
        fail("second of the same-set misses allocated nothing");
      end else if (mshr_table[index].live && mshr_table[index].addr == line_c) begin
        expect_true(int'(mshr_table[index].way) != way_b,
                    "same-set misses must take different ways");
        break;
      end
    end

    // An index update behind a fetch of its set must keep the fetch's presence bit
    for (int gap = 1; gap <= 3; gap++) begin
      pb_line_addr_t line_e;
      line_e = line_of(400 + gap, 20 + gap);
      run(make_op(BOP_FETCH, 0, line_e));
      mshr_a = int'(got_alloc.idx);
      run(make_fill(mshr_a, BOP_FETCH, 0, line_e, int'(got_alloc.way), FST_UNIQUE));
      mshr_table[mshr_a].live = 1'b0;
      pointer.slot = pb_log_slot_t'(gap);
      op = make_op(BOP_INDEX_UPDATE, 1, line_e);
      op.src.kind = SRC_INDEX;
      op.idx_ptr = pointer;
      clear_seen();
      send_pair(make_op(BOP_FETCH, 1, line_e), op, gap);
      if (gap == 1) begin
        expect_true(stall_cycles == 1, $sformatf("same-set pair stalled %0d cycles", stall_cycles));
      end
      run(make_op(BOP_FETCH, 2, line_e));
      expect_true(seen_pointer && got_pointer.idx_ptr == pointer, $sformatf(
                  "update %0d cycles behind a fetch was lost", gap));
      run(make_op(BOP_READ_UNIQUE, 3, line_e));
      expect_true(
          seen_snoop && got_snoop.inv_i == 4'b0111, $sformatf(
          "presence lost by an update %0d cycles behind a fetch: inv_i %b", gap, got_snoop.inv_i));
      trk_table[got_trk.idx].live = 1'b0;
    end

    // Log read of a log way and of a way that is not one
    op = '0;
    op.op = BOP_LOG_READ;
    op.src.kind = SRC_LOW;
    op.set = pb_set_t'(SET_C);
    op.way = pb_way_t'(15);
    op.lane = LANE_PREFETCH;
    op.resv_beats = pb_beats_t'(2);
    op.data_slot = 1'b1;
    run(op);
    expect_true(
        seen_push && got_push.kind == LB_LOG_DATA && got_push.data && !got_push.log_bad &&
                    seen_dcmd && got_dcmd.array_read && got_dcmd.log_read &&
                    got_dcmd.row == pb_bk_data_row(
        pb_set_t'(SET_C), pb_way_t'(15)), "log read of a log way");
    op.way = pb_way_t'(14);
    run(op);
    expect_true(
        seen_push && got_push.kind == LB_LOG_DATA && !got_push.data && got_push.log_bad &&
                    !seen_dcmd,
        "log read of a normal way");

    // Fill line D, then flip one stored bit of its entry
    run(make_op(BOP_READ_SHARED, 2, line_d));
    mshr_a = int'(got_alloc.idx);
    run(make_fill(mshr_a, BOP_READ_SHARED, 2, line_d, int'(got_alloc.way), FST_SHARED));
    mshr_table[mshr_a].live = 1'b0;
    pb_ram_backdoor_pkg::flip(RAM_PATH, 1'b0, SETS_PER_BANK, TAG_ROW_W, SET_C, TAG_CODE_W * 0 + 40);
    repeat (3) @(posedge clk);
    run(make_op(BOP_READ_SHARED, 3, line_d));
    expect_true(stall_cycles >= 1 && got_events.tag_corrected, "correction must stall once");
    expect_true(seen_err && got_err.kind == ERR_TAG_SINGLE && got_err.set == pb_set_t'(SET_C),
                "single tag error logged");
    expect_true(seen_push && got_push.kind == LB_DATA && got_push.grant == GRANT_SHARED,
                "op decided on the corrected row");

    // The same bit again on the next read is a hard error
    pb_ram_backdoor_pkg::flip(RAM_PATH, 1'b0, SETS_PER_BANK, TAG_ROW_W, SET_C, TAG_CODE_W * 0 + 40);
    repeat (3) @(posedge clk);
    run(make_op(BOP_FETCH, 3, line_d));
    expect_true(seen_err && got_err.kind == ERR_TAG_HARD, "repeat error must be logged hard");
    expect_true(seen_push && got_push.kind == LB_FETCH_DATA, "fetch hit after the hard error");

    // Two flipped bits make the way invalid
    pb_ram_backdoor_pkg::flip(RAM_PATH, 1'b0, SETS_PER_BANK, TAG_ROW_W, SET_C, 3);
    pb_ram_backdoor_pkg::flip(RAM_PATH, 1'b0, SETS_PER_BANK, TAG_ROW_W, SET_C, 9);
    repeat (3) @(posedge clk);
    run(make_op(BOP_FETCH, 1, line_d));
    expect_true(seen_err && got_err.kind == ERR_TAG_DOUBLE && got_events.uncorrectable,
                "double tag error logged");
    expect_true(seen_alloc, "line behind a double error must miss");

    // Victims in a set of their own: invalid ways first, then the lowest way at the highest RRIP
    $display("tb_pb_tag_pipe: victim choice and RRIP aging");
    open_ways = NUM_WAYS - int'(cfg.log_ways);
    for (int miss = 0; miss < open_ways + REFILLS; miss++) begin
      pb_line_addr_t line_v;
      int expected_way;
      line_v = line_of(600 + miss, SET_REPLACE);
      expected_way = (miss < open_ways) ? miss : (miss - open_ways) % open_ways;
      run(make_op(BOP_READ_SHARED, 0, line_v));
      expect_true(seen_alloc && int'(got_alloc.way) == expected_way, $sformatf(
                  "miss %0d in set %0d took way %0d, expected way %0d",
                  miss,
                  SET_REPLACE,
                  got_alloc.way,
                  expected_way
                  ));
      if (!seen_alloc) break;
      mshr_a = int'(got_alloc.idx);
      foreach (trk_table[index]) trk_table[index].live = 1'b0;
      run(make_fill(mshr_a, BOP_READ_SHARED, 0, line_v, int'(got_alloc.way), FST_SHARED));
      mshr_table[mshr_a].live = 1'b0;
    end

    // A walker flush of a modified line with no copies reads the line for its writeback
    $display("tb_pb_tag_pipe: flush of a modified line");
    line_w = line_of(700, SET_FLUSH);
    run(make_op(BOP_READ_UNIQUE, 2, line_w));
    mshr_a = int'(got_alloc.idx);
    way_w  = int'(got_alloc.way);
    run(make_fill(mshr_a, BOP_READ_UNIQUE, 2, line_w, way_w, FST_UNIQUE));
    mshr_table[mshr_a].live = 1'b0;
    foreach (trk_table[index]) trk_table[index].live = 1'b0;
    run(make_op(BOP_WRITEBACK, 2, line_w), '1);
    expect_true(seen_dcmd && got_dcmd.array_write, "WriteBack from the owner must write the line");
    op = '0;
    op.op = BOP_WALK_FLUSH;
    op.src.kind = SRC_WALK;
    op.set = pb_set_t'(SET_FLUSH);
    op.way = pb_way_t'(way_w);
    op.data_slot = 1'b1;
    run(op);
    expect_true(
        seen_dcmd && got_dcmd.to_wb && got_dcmd.array_read && got_dcmd.wb.op == FREQ_WRITEBACK,
        "flush of a modified line must read it for its writeback");
    foreach (mshr_table[index]) mshr_table[index].live = 1'b0;

    $display("tb_pb_tag_pipe: %0d checks", checks);
    if (errors == 0) begin
      $display("PASS tb_pb_tag_pipe");
      $finish;
    end else begin
      $display("FAIL tb_pb_tag_pipe: %0d errors", errors);
      $fatal(1);
    end
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_pb_tag_pipe: no end after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

endmodule
