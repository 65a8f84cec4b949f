// MSHR smoke test

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_mshr;

  import pb_pkg::*;
  import pb_bank_pkg::*;

  localparam int BANK_ID = 1;
  localparam int ENTRIES = MSHRS_PER_BANK;
  localparam int POOL = 24;
  localparam int POOL_SETS = 3;
  localparam int CYCLES = 12000;
  localparam int MAX_REPORTS = 20;

  // Reference state of one MSHR
  typedef struct {
    bit valid;
    pb_bk_mshr_kind_e kind;
    pb_bk_mshr_kind_e kind_before;
    pb_line_addr_t addr;
    pb_set_t set;
    pb_way_t way;
    bit reserve;
    bit fill;
    bit answer;
    bit has_first;
    pb_bk_waiter_t first;
    bit first_replay;
    pb_bk_waiter_t waiters[$];
    bit read_live;
    pb_fab_req_op_e fab_op;
    bit fab_prefetch;
    bit need_send;
    bit sent;
    bit [1:0] beats;
    pb_line_t line;
    pb_fab_state_e state;
    bit fill_done;
    bit cmo_comp;
    bit ack_pending;
    bit wb_live;
    pb_line_addr_t wb_addr;
    bit wb_wait;
    bit wb_scheduled;
    bit local_done;
    bit in_flight;
    pb_bk_mshr_req_t flight_req;
    int fills;
  } entry_t;

  // Fabric events waiting for their cycle
  typedef struct packed {
    int due;
    bit comp;
    pb_fab_id_t id;
    bit beat;
    pb_fab_state_e state;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
  } fabric_event_t;

  typedef struct {
    int due;
    pb_bk_mshr_req_t req;
    bit retry;
  } flight_t;

  logic clk;
  logic rst_n;

  // Design ports
  pb_cfg_t cfg;
  pb_bk_look_t look;
  pb_bk_mshr_look_t look_rsp;
  logic alloc_valid;
  pb_bk_mshr_alloc_t alloc;
  logic merge_valid;
  pb_bk_mshr_merge_t merge;
  logic wb_done_valid;
  pb_bk_wb_done_t wb_done;
  logic promote_valid;
  pb_promote_t promote;
  logic req_valid;
  pb_bk_mshr_req_t req;
  logic req_take;
  logic fb_valid;
  pb_bk_fb_t fb;
  logic fab_data_valid;
  pb_fab_data_in_t fab_data;
  logic fab_comp_valid;
  pb_fab_comp_t fab_comp;
  logic fab_req_valid;
  logic fab_req_ready;
  pb_fab_req_t fab_req;
  logic comp_ack_valid;
  logic comp_ack_ready;
  pb_fab_id_t comp_ack;
  pb_txn_id_t comp_ack_txn;

  // The CompAck leaves the pins as the testbench takes it
  assign comp_ack_txn = pb_txn_id_t'(comp_ack[TXN_ID_W-1:0]);
  pb_mshr_t fill_idx;
  pb_line_t fill_line;
  logic release_pulse;
  logic wb_collect;
  logic walk_wb_live;
  pb_bank_events_t events;
  pb_bank_events_t pipe_events;
  logic err_valid;
  pb_err_rec_t err;

  // Model and scoreboards
  entry_t model[ENTRIES];
  pb_line_addr_t pool[POOL];
  fabric_event_t data_events[$];
  fabric_event_t comp_events[$];
  flight_t flights[$];
  pb_fab_id_t stray_acks[$];
  bit expect_release;
  bit expect_wb_live;
  bit [ENTRIES-1:0] wb_tracked;
  bit [ENTRIES-1:0] hold_wb;
  bit collect_next;
  bit collect_random;
  bit directed_valid;
  pb_line_addr_t directed_addr;
  pb_line_addr_t directed_victim;
  int directed_idx;
  bit expect_full;
  bit expect_err;
  pb_err_rec_t expect_err_rec;
  bit check_fill;
  pb_mshr_t check_fill_idx;
  pb_line_t check_fill_line;
  bit fab_shown;
  int cycle;

  // Cycle in which the model freed each entry, which the lookup offers a cycle later
  int freed_cycle[ENTRIES] = '{default: -8};
  int errors;
  bit traffic_on;
  bit [ENTRIES-1:0] prev_asking;
  bit [ENTRIES-1:0] prev_urgent;
  bit prev_reload;
  int limit_cycle;
  int limit_count[2];
  int limit_prev[2];
  int take_percent;
  int retry_percent;
  int fab_ready_percent;
  int ack_ready_percent;

  // Counts for the summary
  int allocs;
  int merges;
  int fills_done;
  int replays_done;
  int cmos_done;
  int acks_seen;
  int strays_sent;
  int poisoned_twice;
  int promotions;
  int wb_comps;
  int wb_live_cycles;
  int tracked_joins;
  int tracked_cycles;
  int look_checks;
  bit reset_done;

  pb_mshr #(
      .BANK_ID(BANK_ID)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cfg                (cfg),
      .i_look               (look),
      .o_look               (look_rsp),
      .i_alloc_valid        (alloc_valid),
      .i_alloc              (alloc),
      .i_merge_valid        (merge_valid),
      .i_merge              (merge),
      .i_wb_done_valid      (wb_done_valid),
      .i_wb_done            (wb_done),
      .i_promote_valid      (promote_valid),
      .i_promote            (promote),
      .o_req_valid          (req_valid),
      .o_req                (req),
      .i_req_take           (req_take),
      .i_fb_valid           (fb_valid),
      .i_fb                 (fb),
      .i_fab_data_valid     (fab_data_valid),
      .i_fab_data           (fab_data),
      .i_fab_comp_valid     (fab_comp_valid),
      .i_fab_comp           (fab_comp),
      .o_fab_req_valid      (fab_req_valid),
      .i_fab_req_ready      (fab_req_ready),
      .o_fab_req            (fab_req),
      .o_comp_ack_valid     (comp_ack_valid),
      .i_comp_ack_ready     (comp_ack_ready),
      .o_comp_ack           (comp_ack),
      .i_comp_ack_done_valid(comp_ack_valid && comp_ack_ready),
      .i_comp_ack_done      (comp_ack_txn.mshr),
      .i_fill_idx           (fill_idx),
      .o_fill_line          (fill_line),
      .o_release            (release_pulse),
      .i_wb_collect         (wb_collect),
      .o_walk_wb_live       (walk_wb_live),
      .o_events             (events),
      .o_err_valid          (err_valid),
      .o_err                (err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report one mismatch, quietly after the first few
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic pb_fab_id_t read_id(int entry);
    pb_txn_id_t txn;
    txn.bank = pb_bank_t'(BANK_ID);
    txn.mshr = pb_mshr_t'(entry);
    txn.slot = TXN_READ;
    return pb_fab_id_t'(txn);
  endfunction

  function automatic pb_fab_id_t wb_id(int entry);
    pb_txn_id_t txn;
    txn.bank = pb_bank_t'(BANK_ID);
    txn.mshr = pb_mshr_t'(entry);
    txn.slot = TXN_WRITEBACK;
    return pb_fab_id_t'(txn);
  endfunction

  function automatic bit is_demand(pb_bk_op_e op);
    return op inside {BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE};
  endfunction

  function automatic pb_bk_waiter_t random_waiter(bit prefetch);
    pb_bk_waiter_t waiter;
    pb_bk_op_e ops[4];
    ops = '{BOP_FETCH, BOP_READ_SHARED, BOP_READ_UNIQUE, BOP_UPGRADE};
    waiter.op = prefetch ? BOP_PREFETCH : ops[$urandom_range(3)];
    waiter.core = pb_core_t'($urandom_range(NUM_CORES - 1));
    waiter.src.kind = prefetch ? SRC_LOW : ((waiter.op == BOP_FETCH) ? SRC_FETCH : SRC_DATA);
    waiter.src.core = waiter.core;
    waiter.id = REQ_ID_W'($urandom);
    waiter.demand = !prefetch;
    waiter.hurry = prefetch && ($urandom_range(7) == 0);
    return waiter;
  endfunction

  function automatic entry_t empty_entry();
    entry_t item;
    item.valid = 1'b0;
    item.kind = MK_DEMAND;
    item.kind_before = MK_DEMAND;
    item.addr = '0;
    item.set = '0;
    item.way = '0;
    item.reserve = 1'b0;
    item.fill = 1'b0;
    item.answer = 1'b0;
    item.has_first = 1'b0;
    item.first = '0;
    item.first_replay = 1'b0;
    item.waiters = {};
    item.read_live = 1'b0;
    item.fab_op = FREQ_READ_SHARED;
    item.fab_prefetch = 1'b0;
    item.need_send = 1'b0;
    item.sent = 1'b0;
    item.beats = '0;
    item.line = '0;
    item.state = FST_SHARED;
    item.fill_done = 1'b0;
    item.cmo_comp = 1'b0;
    item.ack_pending = 1'b0;
    item.wb_live = 1'b0;
    item.wb_addr = '0;
    item.wb_wait = 1'b0;
    item.wb_scheduled = 1'b0;
    item.local_done = 1'b0;
    item.in_flight = 1'b0;
    item.flight_req = '0;
    item.fills = 0;
    return item;
  endfunction

  // Entries that match a line as read line or owned writeback. A replay passes the entries that
  // have written their fill and only replay.
  function automatic bit read_match(int entry, pb_line_addr_t addr, bit replay);
    return model[entry].valid && model[entry].read_live && model[entry].addr == addr &&
        !(replay && model[entry].fill_done);
  endfunction

  function automatic bit wb_match(int entry, pb_line_addr_t addr);
    return model[entry].valid && model[entry].wb_live && model[entry].wb_addr == addr;
  endfunction

  function automatic bit line_busy(pb_line_addr_t addr);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (read_match(entry, addr, 1'b0) || wb_match(entry, addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int count_kind(pb_bk_mshr_kind_e kind);
    int count;
    count = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model[entry].valid && model[entry].kind == kind) count++;
    end
    return count;
  endfunction

  // Next waiter to replay: the first requester if the fill did not answer it,
  // then the oldest demand waiter, then the oldest of the rest
  function automatic int next_replay(int entry);
    if (model[entry].first_replay) return -1;
    foreach (model[entry].waiters[index]) begin
      if (is_demand(model[entry].waiters[index].op)) return index;
    end
    return 0;
  endfunction

  // The request an entry may offer now, if any
  function automatic bit entry_request(int entry, output pb_bk_mshr_req_t expected);
    entry_t item;
    int index;
    item = model[entry];
    expected = '0;
    expected.mshr = pb_mshr_t'(entry);
    expected.addr = item.addr;
    expected.set = item.set;
    expected.way = item.way;
    expected.waiter = item.first;
    if (!item.valid || !item.read_live || item.in_flight) return 1'b0;
    if (item.kind == MK_CMO) begin
      if (!item.cmo_comp) return 1'b0;
      expected.kind = MREQ_CMO_DONE;
      return 1'b1;
    end
    if (!item.fill) return 1'b0;
    if (!item.fill_done) begin
      if (item.beats != 2'b11 || item.wb_wait) return 1'b0;
      expected.kind = MREQ_FILL;
      expected.fab_state = item.state;
      expected.answer = item.answer && item.has_first;
      return 1'b1;
    end
    if (!item.first_replay && item.waiters.size() == 0) return 1'b0;
    expected.kind = MREQ_REPLAY;
    index = next_replay(entry);
    if (index >= 0) expected.waiter = item.waiters[index];
    return 1'b1;
  endfunction

  // Compare the offered request with what its entry may offer. The offer is
  // registered, so it follows the entries a cycle late and holds until taken.
  function automatic void check_request();
    pb_bk_mshr_req_t expected;
    bit [ENTRIES-1:0] asking;
    bit [ENTRIES-1:0] urgent;
    asking = '0;
    urgent = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_request(entry, expected)) begin
        asking[entry] = 1'b1;
        if (model[entry].kind inside {MK_DEMAND, MK_CMO}) urgent[entry] = 1'b1;
      end
    end
    prev_urgent = prev_urgent & {ENTRIES{prev_reload}};
    if (!req_valid && (asking & prev_asking) != '0) begin
      fail($sformatf("request valid 0, entries %b asked for two cycles", asking & prev_asking));
    end
    prev_asking = asking;
    if (!req_valid) begin
      prev_urgent = urgent;
      return;
    end
    if (prev_urgent != '0 && !(model[req.mshr].kind inside {MK_DEMAND, MK_CMO})) begin
      fail("a prefetch or maintenance request went ahead of a demand request");
    end
    prev_urgent = urgent & ~(ENTRIES'(1) << req.mshr);
    if (!entry_request(int'(req.mshr), expected)) begin
      fail($sformatf("entry %0d offered a request it may not make", req.mshr));
    end else begin
      if (req.fab_state != expected.fab_state && expected.kind == MREQ_FILL) begin
        fail($sformatf(
             "entry %0d fill state %s, want %s",
             req.mshr,
             req.fab_state.name(),
             expected.fab_state.name()
             ));
      end
      if (req.kind != expected.kind || req.addr != expected.addr || req.set != expected.set ||
          req.way != expected.way || req.waiter != expected.waiter ||
          (expected.kind == MREQ_FILL && req.answer != expected.answer)) begin
        fail($sformatf(
             "entry %0d request %s does not match the model's %s",
             req.mshr,
             req.kind.name(),
             expected.kind.name()
             ));
      end
    end
  endfunction

  // Compare the lookup of one line with the model
  function automatic void check_lookup(pb_line_addr_t addr, pb_set_t set, bit skip_valid,
                                       pb_mshr_t skip);
    bit on_read;
    bit on_wb;
    bit can_merge;
    pb_way_mask_t ways;
    int read_entry;
    int free_count;
    on_read = 1'b0;
    on_wb = 1'b0;
    read_entry = -1;
    ways = '0;
    free_count = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      bit skipped;
      skipped = skip_valid && (skip == pb_mshr_t'(entry));
      if (!skipped && read_match(entry, addr, skip_valid)) begin
        on_read = 1'b1;
        if (read_entry < 0) read_entry = entry;
      end
      if (!skipped && wb_match(entry, addr)) on_wb = 1'b1;
      if (model[entry].valid && model[entry].reserve && model[entry].set == set) begin
        ways[model[entry].way] = 1'b1;
      end
      if (!model[entry].valid && freed_cycle[entry] + 1 < cycle) free_count++;
    end
    can_merge = on_read && !on_wb && model[read_entry].fill && !model[read_entry].fill_done &&
        (model[read_entry].kind inside {MK_DEMAND, MK_PREFETCH}) &&
        (model[read_entry].waiters.size() < MSHR_WAITERS);
    look_checks++;
    if (look_rsp.hit != (on_read || on_wb) || look_rsp.on_read != on_read ||
        look_rsp.on_wb != on_wb || look_rsp.can_merge != can_merge) begin
      fail($sformatf(
           "lookup of %h: hit %0b read %0b wb %0b merge %0b, want %0b %0b %0b %0b",
           addr,
           look_rsp.hit,
           look_rsp.on_read,
           look_rsp.on_wb,
           look_rsp.can_merge,
           on_read || on_wb,
           on_read,
           on_wb,
           can_merge
           ));
    end
    if (look_rsp.on_wb && !wb_match(int'(look_rsp.idx), addr)) begin
      fail($sformatf(
           "lookup of %h names entry %0d, which owns no such writeback", addr, look_rsp.idx));
    end else if (look_rsp.on_read && !look_rsp.on_wb && !read_match(
            int'(look_rsp.idx), addr, skip_valid
        )) begin
      fail($sformatf("lookup of %h names entry %0d, which does not read it", addr, look_rsp.idx));
    end else if (look_rsp.hit && look_rsp.kind != model[look_rsp.idx].kind) begin
      fail($sformatf(
           "lookup kind %s, entry %0d is %s",
           look_rsp.kind.name(),
           look_rsp.idx,
           model[look_rsp.idx].kind.name()
           ));
    end
    if (look_rsp.set_ways != ways) begin
      fail($sformatf("set %0d reserved ways %h, want %h", set, look_rsp.set_ways, ways));
    end
    if (look_rsp.free != (free_count > 0) ||
        (look_rsp.free && model[look_rsp.free_idx].valid)) begin
      fail($sformatf(
           "free %0b index %0d with %0d entries free", look_rsp.free, look_rsp.free_idx, free_count
           ));
    end
    // The limits come from last cycle's counts and this cycle's allocation,
    // so an entry freed last cycle still counts. They are never looser than
    // the live entries.
    if (limit_cycle != cycle) begin
      limit_prev  = limit_count;
      limit_cycle = cycle;
    end
    limit_count[0] = count_kind(MK_PREFETCH);
    limit_count[1] = count_kind(MK_MAINT);
    if (look_rsp.prefetch_ok != (limit_count[0] < MSHR_PREFETCH_MAX) &&
        !(!look_rsp.prefetch_ok && limit_prev[0] + 1 >= MSHR_PREFETCH_MAX)) begin
      fail("prefetch limit does not follow the live entries");
    end
    if (look_rsp.maint_ok != (limit_count[1] < MSHR_MAINT_MAX) &&
        !(!look_rsp.maint_ok && limit_prev[1] + 1 >= MSHR_MAINT_MAX)) begin
      fail("maintenance limit does not follow the live entries");
    end
  endfunction

  // Put a line in the lookup port and check the answer
  task automatic lookup(pb_line_addr_t addr, bit skip_valid, pb_mshr_t skip);
    look = '0;
    look.addr = addr;
    look.set = pb_addr_set(addr);
    look.skip_mshr_valid = skip_valid;
    look.skip_mshr = skip;
    #1;
    check_lookup(addr, look.set, skip_valid, skip);
  endtask

  // Pick a pool line that no entry holds, other than the one given
  function automatic int idle_line(pb_line_addr_t other);
    int start;
    start = $urandom_range(POOL - 1);
    for (int step = 0; step < POOL; step++) begin
      int index;
      index = (start + step) % POOL;
      if (pool[index] != other && !line_busy(pool[index])) return index;
    end
    return -1;
  endfunction

  // A demand miss of the directed line whose victim is written back, in the T2 slot
  task automatic directed_alloc();
    lookup(directed_addr, 1'b0, '0);
    if (look_rsp.hit || !look_rsp.free) begin
      fail($sformatf("no entry for the directed miss of %h", directed_addr));
      directed_idx = -1;
      return;
    end
    alloc = '0;
    alloc.idx = look_rsp.free_idx;
    alloc.kind = MK_DEMAND;
    alloc.addr = directed_addr;
    alloc.set = pb_addr_set(directed_addr);
    alloc.way = pb_way_t'($urandom_range(NUM_WAYS - 1));
    alloc.reserve = 1'b1;
    alloc.fab_send = 1'b1;
    alloc.fab_op = FREQ_READ_SHARED;
    alloc.fill = 1'b1;
    alloc.answer = 1'b1;
    alloc.has_waiter = 1'b1;
    alloc.waiter = random_waiter(1'b0);
    alloc.wb_valid = 1'b1;
    alloc.wb_addr = directed_victim;
    alloc_valid = 1'b1;
    directed_idx = int'(look_rsp.free_idx);
  endtask

  // One T2 decision: a read, a CMO, a flush, the end of a local step or a promotion
  task automatic decide_t2();
    int choice;
    int line_index;
    pb_line_addr_t addr;
    pb_bk_waiter_t waiter;
    bit prefetch;
    choice = $urandom_range(99);
    line_index = $urandom_range(POOL - 1);
    addr = pool[line_index];

    if (choice < 60) begin
      // Read: merge, allocate or wait
      prefetch = ($urandom_range(3) == 0);
      waiter   = random_waiter(prefetch);
      lookup(addr, 1'b0, '0);
      if (look_rsp.hit) begin
        if (look_rsp.can_merge) begin
          merge_valid = 1'b1;
          merge.idx = look_rsp.idx;
          merge.waiter = waiter;
        end
      end else if (look_rsp.free && (!prefetch || look_rsp.prefetch_ok)) begin
        int victim;
        alloc = '0;
        alloc.idx = look_rsp.free_idx;
        alloc.kind = prefetch ? MK_PREFETCH : MK_DEMAND;
        alloc.addr = addr;
        alloc.set = pb_addr_set(addr);
        alloc.way = pb_way_t'($urandom_range(NUM_WAYS - 1));
        alloc.reserve = 1'b1;
        alloc.fab_send = 1'b1;
        alloc.fab_op = (waiter.op inside {BOP_READ_UNIQUE, BOP_UPGRADE}) ? FREQ_READ_UNIQUE :
            FREQ_READ_SHARED;
        alloc.fab_prefetch = prefetch;
        alloc.fill = 1'b1;
        alloc.answer = ($urandom_range(4) != 0);
        alloc.has_waiter = 1'b1;
        alloc.waiter = waiter;
        victim = idle_line(addr);
        if (victim >= 0 && $urandom_range(1) == 1) begin
          alloc.wb_valid = 1'b1;
          alloc.wb_addr  = pool[victim];
          alloc.wb_wait  = 1'($urandom_range(1));
        end
        alloc_valid = 1'b1;
      end
    end else if (choice < 70) begin
      // Cbo operation
      lookup(addr, 1'b0, '0);
      if (!look_rsp.hit && look_rsp.free) begin
        alloc = '0;
        alloc.idx = look_rsp.free_idx;
        alloc.kind = MK_CMO;
        alloc.addr = addr;
        alloc.set = pb_addr_set(addr);
        alloc.way = pb_way_t'($urandom_range(NUM_WAYS - 1));
        alloc.reserve = 1'($urandom_range(1));
        alloc.fab_op = pb_fab_req_op_e'(3'($urandom_range(5, 7)));
        alloc.has_waiter = 1'b1;
        alloc.waiter = random_waiter(1'b0);
        case ($urandom_range(
            2
        ))
          0: alloc.fab_send = 1'b1;
          1: begin
            alloc.wb_valid = 1'b1;
            alloc.wb_addr  = addr;
            alloc.wb_wait  = 1'($urandom_range(1));
          end
          default: ;
        endcase
        alloc_valid = 1'b1;
      end
    end else if (choice < 78) begin
      // Walker flush of a line
      lookup(addr, 1'b0, '0);
      if (!look_rsp.hit && look_rsp.free && look_rsp.maint_ok) begin
        alloc = '0;
        alloc.idx = look_rsp.free_idx;
        alloc.kind = MK_MAINT;
        alloc.addr = addr;
        alloc.set = pb_addr_set(addr);
        alloc.way = pb_way_t'($urandom_range(NUM_WAYS - 1));
        alloc.wb_valid = 1'b1;
        alloc.wb_addr = addr;
        alloc.wb_wait = 1'($urandom_range(1));
        alloc_valid = 1'b1;
      end
    end else if (choice < 90) begin
      // A tracker finishes the local step of an entry
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (model[entry].valid && model[entry].wb_wait) begin
          wb_done_valid = 1'b1;
          wb_done.idx = pb_mshr_t'(entry);
          wb_done.pushed = (model[entry].kind == MK_CMO) ? ($urandom_range(1) == 1) : 1'b1;
          break;
        end
      end
    end else if (choice < 95) begin
      // A fetch claims a queued prefetch
      promote_valid = 1'b1;
      promote.core  = pb_core_t'($urandom_range(NUM_CORES - 1));
      promote.addr  = addr;
    end else begin
      // Look up a replaying entry's own line with itself skipped
      lookup(addr, 1'b1, pb_mshr_t'($urandom_range(ENTRIES - 1)));
    end
  endtask

  // While draining, end the local steps that no tracker will end now
  task automatic finish_local_step();
    lookup(pool[$urandom_range(POOL-1)], 1'b0, '0);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model[entry].valid && model[entry].wb_wait) begin
        wb_done_valid = 1'b1;
        wb_done.idx = pb_mshr_t'(entry);
        wb_done.pushed = 1'b1;
        break;
      end
    end
  endtask

  // Send read data beats and completions whose time has come, and now and then a stray
  task automatic drive_fabric();
    fab_data_valid = 1'b0;
    fab_comp_valid = 1'b0;
    fab_data = '0;
    fab_comp = '0;
    foreach (data_events[index]) begin
      if (data_events[index].due <= cycle) begin
        fab_data_valid = 1'b1;
        fab_data.id = data_events[index].id;
        fab_data.beat = data_events[index].beat;
        fab_data.state = data_events[index].state;
        fab_data.data = data_events[index].data;
        fab_data.poison = data_events[index].poison;
        data_events.delete(index);
        break;
      end
    end
    foreach (comp_events[index]) begin
      if (comp_events[index].due <= cycle) begin
        fab_comp_valid = 1'b1;
        fab_comp.id = comp_events[index].id;
        comp_events.delete(index);
        break;
      end
    end

    // A stray pair of read beats, poisoned now and then, or a stray completion. A
    // stray is never sent beside a poisoned beat of a live read.
    if (traffic_on && !fab_data_valid && !fab_comp_valid && $urandom_range(199) == 0) begin
      int entry;
      entry = $urandom_range(ENTRIES - 1);
      if (!model[entry].valid) begin
        fabric_event_t stray;
        stray.due = cycle + 1;
        stray.comp = 1'b0;
        stray.id = read_id(entry);
        stray.beat = 1'b1;
        stray.state = FST_SHARED;
        stray.data = '0;
        stray.poison = pb_beat_poison_t'($urandom_range(1));
        fab_data_valid = 1'b1;
        fab_data.id = read_id(entry);
        fab_data.beat = 1'b0;
        fab_data.poison = pb_beat_poison_t'($urandom_range(1));
        data_events.push_front(stray);
        strays_sent++;
      end else if (!model[entry].wb_live) begin
        fab_comp_valid = 1'b1;
        fab_comp.id = wb_id(entry);
        strays_sent++;
      end
    end
  endtask

  // Apply this cycle's inputs to the model, as the clock edge will
  task automatic update_model();
    bit released;
    entry_t prior[ENTRIES];
    expect_full = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      prior[entry] = model[entry];
      model[entry].kind_before = model[entry].kind;
      if (!model[entry].valid) expect_full = 1'b0;
    end

    // Allocation, merge and promotion
    if (alloc_valid) begin
      entry_t item;
      if (model[alloc.idx].valid) fail($sformatf("allocation of live entry %0d", alloc.idx));
      if (model[alloc.idx].ack_pending) fail("allocation before the CompAck left");
      item = empty_entry();
      item.valid = 1'b1;
      item.kind = alloc.kind;
      item.kind_before = alloc.kind;
      item.addr = alloc.addr;
      item.set = alloc.set;
      item.way = alloc.way;
      item.reserve = alloc.reserve;
      item.fill = alloc.fill;
      item.answer = alloc.answer;
      item.has_first = alloc.has_waiter;
      item.first = alloc.waiter;
      item.first_replay = alloc.has_waiter && !alloc.answer && alloc.fill;
      item.read_live = alloc.fill || (alloc.kind == MK_CMO);
      item.fab_op = alloc.fab_op;
      item.fab_prefetch = alloc.fab_prefetch;
      item.need_send = alloc.fab_send;
      item.wb_live = alloc.wb_valid;
      item.wb_addr = alloc.wb_addr;
      item.wb_wait = alloc.wb_valid && alloc.wb_wait;
      item.local_done = !item.wb_wait;
      model[alloc.idx] = item;
      allocs++;
    end
    if (merge_valid) begin
      model[merge.idx].waiters.push_back(merge.waiter);
      if (model[merge.idx].kind == MK_PREFETCH && (is_demand(
              merge.waiter.op
          ) || merge.waiter.hurry)) begin
        model[merge.idx].kind = MK_DEMAND;
        promotions++;
      end
      merges++;
    end
    if (promote_valid) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (read_match(entry, promote.addr, 1'b0) && model[entry].kind == MK_PREFETCH) begin
          model[entry].kind = MK_DEMAND;
          promotions++;
        end
      end
    end
    if (wb_done_valid) begin
      model[wb_done.idx].wb_wait = 1'b0;
      model[wb_done.idx].local_done = 1'b1;
      if (!wb_done.pushed) model[wb_done.idx].wb_live = 1'b0;
    end

    // Requests taken and feedback
    if (req_take) begin
      model[req.mshr].in_flight  = 1'b1;
      model[req.mshr].flight_req = req;
    end
    if (fb_valid) begin
      int entry;
      entry = int'(fb.mshr);
      model[entry].in_flight = 1'b0;
      if (!fb.retry) begin
        case (model[entry].flight_req.kind)
          MREQ_FILL: begin
            model[entry].fill_done = 1'b1;
            model[entry].ack_pending = 1'b1;
            model[entry].reserve = 1'b0;
            model[entry].fills++;
            fills_done++;
          end
          MREQ_REPLAY: begin
            int index;
            index = next_replay(entry);
            if (index < 0) model[entry].first_replay = 1'b0;
            else model[entry].waiters.delete(index);
            replays_done++;
          end
          default: begin
            model[entry].read_live = 1'b0;
            cmos_done++;
          end
        endcase
        if (model[entry].fill && model[entry].fill_done && !model[entry].first_replay &&
            model[entry].waiters.size() == 0) begin
          model[entry].read_live = 1'b0;
        end
      end
    end

    // Fabric data, completions and CompAcks
    if (fab_data_valid) begin
      pb_txn_id_t txn;
      int entry;
      bit taken;
      txn = pb_txn_id_t'(fab_data.id[TXN_ID_W-1:0]);
      entry = int'(txn.mshr);
      taken = (fab_data.id >> TXN_ID_W) == 0 && txn.bank == pb_bank_t'(BANK_ID) &&
          txn.slot == TXN_READ && prior[entry].valid && prior[entry].fill &&
          prior[entry].sent && !prior[entry].beats[fab_data.beat];
      if (taken) begin
        bit poisoned_before;
        poisoned_before = (prior[entry].line.poison != '0);
        model[entry].beats[fab_data.beat] = 1'b1;
        model[entry].line.data[fab_data.beat*BEAT_W+:BEAT_W] = fab_data.data;
        model[entry].line.poison[fab_data.beat*GRANULES_PER_BEAT+:GRANULES_PER_BEAT] =
            fab_data.poison;
        model[entry].state = fab_data.state;
        // A fill is reported once, however many of its beats carry poison
        if (fab_data.poison != '0 && poisoned_before) begin
          poisoned_twice++;
        end else if (fab_data.poison != '0) begin
          expect_err = 1'b1;
          expect_err_rec = '0;
          expect_err_rec.kind = ERR_POISON_FILL;
          expect_err_rec.bank = pb_bank_t'(BANK_ID);
          expect_err_rec.core = prior[entry].first.core;
          expect_err_rec.set = prior[entry].set;
          expect_err_rec.way = prior[entry].way;
          expect_err_rec.addr = prior[entry].addr;
        end
      end else if (fab_data.beat) begin
        stray_acks.push_back(fab_data.id);
        expect_err = 1'b1;
        expect_err_rec = '0;
        expect_err_rec.kind = ERR_FABRIC_ID;
        expect_err_rec.bank = pb_bank_t'(BANK_ID);
      end
    end
    if (fab_comp_valid) begin
      pb_txn_id_t txn;
      int entry;
      txn   = pb_txn_id_t'(fab_comp.id[TXN_ID_W-1:0]);
      entry = int'(txn.mshr);
      if (txn.slot == TXN_WRITEBACK && prior[entry].valid && prior[entry].wb_live &&
          !prior[entry].wb_wait) begin
        model[entry].wb_live = 1'b0;
        wb_comps++;
      end else if (txn.slot == TXN_READ && prior[entry].valid &&
                   prior[entry].kind == MK_CMO && prior[entry].sent &&
                   !prior[entry].cmo_comp) begin
        model[entry].cmo_comp = 1'b1;
      end else begin
        expect_err = 1'b1;
        expect_err_rec = '0;
        expect_err_rec.kind = ERR_FABRIC_ID;
        expect_err_rec.bank = pb_bank_t'(BANK_ID);
      end
    end
    if (comp_ack_valid && comp_ack_ready) begin
      pb_txn_id_t txn;
      int entry;
      txn   = pb_txn_id_t'(comp_ack[TXN_ID_W-1:0]);
      entry = int'(txn.mshr);
      acks_seen++;
      if (prior[entry].ack_pending && comp_ack == read_id(entry)) begin
        model[entry].ack_pending = 1'b0;
      end else if (stray_acks.size() != 0 && stray_acks[0] == comp_ack) begin
        void'(stray_acks.pop_front());
      end else begin
        fail($sformatf("CompAck %h that nothing asked for", comp_ack));
      end
    end

    // Fabric requests leave once accepted
    if (fab_req_valid && fab_req_ready) begin
      pb_txn_id_t txn;
      int entry;
      txn   = pb_txn_id_t'(fab_req.id[TXN_ID_W-1:0]);
      entry = int'(txn.mshr);
      if (model[entry].fab_op inside {FREQ_READ_SHARED, FREQ_READ_UNIQUE}) begin
        fabric_event_t beat0;
        fabric_event_t beat1;
        beat0.due = cycle + $urandom_range(3, 30);
        beat0.comp = 1'b0;
        beat0.id = fab_req.id;
        beat0.beat = 1'b0;
        beat0.state = pb_fab_state_e'($urandom_range(2));
        for (int word = 0; word < BEAT_W / 32; word++) beat0.data[word*32+:32] = $urandom;
        beat0.poison = ($urandom_range(15) == 0) ? pb_beat_poison_t'($urandom) : '0;
        beat1 = beat0;
        beat1.due = beat0.due + $urandom_range(1, 6);
        beat1.beat = 1'b1;
        for (int word = 0; word < BEAT_W / 32; word++) beat1.data[word*32+:32] = $urandom;
        // Poison beat 1 more often behind a poisoned beat 0, so that both beats carry it
        if (beat0.poison != '0) begin
          beat1.poison = ($urandom_range(1) == 0) ? pb_beat_poison_t'($urandom_range(1, 15)) : '0;
        end else begin
          beat1.poison = ($urandom_range(15) == 0) ? pb_beat_poison_t'($urandom) : '0;
        end
        data_events.push_back(beat0);
        data_events.push_back(beat1);
      end else begin
        fabric_event_t comp;
        comp = '0;
        comp.due = cycle + $urandom_range(3, 30);
        comp.comp = 1'b1;
        comp.id = fab_req.id;
        comp_events.push_back(comp);
      end
    end

    // Held CMOs go out once the local step and its writeback are over
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (prior[entry].valid && prior[entry].kind == MK_CMO && prior[entry].read_live &&
          !prior[entry].need_send && !prior[entry].sent && prior[entry].local_done &&
          !prior[entry].wb_live) begin
        model[entry].need_send = 1'b1;
      end
    end

    // Writebacks in the buffer complete some time after their push
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model[entry].valid && model[entry].wb_live && !model[entry].wb_wait &&
          !model[entry].wb_scheduled && !hold_wb[entry]) begin
        fabric_event_t comp;
        comp = '0;
        comp.due = cycle + $urandom_range(3, 40);
        comp.comp = 1'b1;
        comp.id = wb_id(entry);
        comp_events.push_back(comp);
        model[entry].wb_scheduled = 1'b1;
      end
    end

    // Free entries and note every release
    released = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model[entry].valid && !model[entry].read_live && !model[entry].wb_live &&
          !model[entry].ack_pending) begin
        model[entry].valid = 1'b0;
        freed_cycle[entry] = cycle;
      end
      if (prior[entry].valid && ((prior[entry].read_live && !model[entry].read_live) ||
                                  (prior[entry].wb_live && !model[entry].wb_live) ||
                                  (prior[entry].reserve && !model[entry].reserve) ||
                                  !model[entry].valid)) begin
        released = 1'b1;
      end
    end
    expect_release = released;

    // Walker write-backs show from the allocation until the completion, a cycle late, and
    // tracked write-backs a cycle after they are tracked. Every write-back live while the
    // engine collects joins, and leaves when it ends.
    expect_wb_live = (alloc_valid && (alloc.kind == MK_MAINT)) || (wb_tracked != '0);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (prior[entry].valid && prior[entry].kind == MK_MAINT) expect_wb_live = 1'b1;
      if (prior[entry].valid && prior[entry].wb_live && (wb_tracked[entry] || wb_collect)) begin
        if (!wb_tracked[entry]) tracked_joins++;
        wb_tracked[entry] = 1'b1;
      end else begin
        wb_tracked[entry] = 1'b0;
      end
    end
  endtask

  // Check a request presented on the fabric port for the first time
  function automatic void check_fabric_request();
    pb_txn_id_t txn;
    int entry;
    txn   = pb_txn_id_t'(fab_req.id[TXN_ID_W-1:0]);
    entry = int'(txn.mshr);
    if ((fab_req.id >> TXN_ID_W) != 0 || txn.bank != pb_bank_t'(BANK_ID) ||
        txn.slot != TXN_READ) begin
      fail($sformatf("fabric request with ID %h", fab_req.id));
    end else if (!model[entry].valid || !model[entry].need_send || model[entry].sent) begin
      fail($sformatf("fabric request from entry %0d, which has none to send", entry));
    end else begin
      bit prefetch_now;
      bit prefetch_before;
      prefetch_now = model[entry].fab_prefetch && model[entry].kind == MK_PREFETCH;
      prefetch_before = model[entry].fab_prefetch && model[entry].kind_before == MK_PREFETCH;
      if (fab_req.op != model[entry].fab_op || fab_req.addr != model[entry].addr ||
          (fab_req.prefetch != prefetch_now && fab_req.prefetch != prefetch_before)) begin
        fail($sformatf(
             "fabric request of entry %0d: op %s prefetch %0b",
             entry,
             fab_req.op.name(),
             fab_req.prefetch
             ));
      end
      model[entry].need_send = 1'b0;
      model[entry].sent = 1'b1;
    end
  endfunction

  // Run one cycle: check, drive, update the model, let the clock edge come
  task automatic step();
    pb_bk_mshr_req_t expected;
    @(negedge clk);
    cycle++;
    alloc_valid = 1'b0;
    merge_valid = 1'b0;
    wb_done_valid = 1'b0;
    promote_valid = 1'b0;
    req_take = 1'b0;
    fb_valid = 1'b0;
    fb = '0;

    // Pulses and records that follow the last edge
    if (release_pulse != expect_release) begin
      fail($sformatf("release %0b, want %0b", release_pulse, expect_release));
    end
    if (walk_wb_live != expect_wb_live) begin
      fail($sformatf("walker write-back level %0b, want %0b", walk_wb_live, expect_wb_live));
    end
    if (walk_wb_live) wb_live_cycles++;
    if (wb_tracked != '0) tracked_cycles++;
    if (events.mshr_full != expect_full) begin
      fail($sformatf("full-cycle count %0b, want %0b", events.mshr_full, expect_full));
    end
    if (err_valid != expect_err || (expect_err && err != expect_err_rec)) begin
      fail($sformatf(
           "error record %0b %s, want %0b %s",
           err_valid,
           err.kind.name(),
           expect_err,
           expect_err_rec.kind.name()
           ));
    end
    expect_err = 1'b0;

    // Data pipeline read of the fill buffer in the fill op's T3
    if (check_fill) begin
      fill_idx = check_fill_idx;
      #1;
      if (fill_line != check_fill_line) begin
        fail($sformatf("fill buffer of entry %0d does not hold the read data", check_fill_idx));
      end
      check_fill = 1'b0;
    end

    // A new fabric request is checked when it first shows
    if (fab_req_valid && !fab_shown) begin
      check_fabric_request();
    end

    // Feedback of the request taken two cycles ago
    if (flights.size() != 0 && flights[0].due <= cycle) begin
      flight_t flight;
      flight = flights.pop_front();
      fb_valid = 1'b1;
      fb.src.kind = SRC_MSHR;
      fb.retry = flight.retry;
      fb.mshr = flight.req.mshr;
      fb.op = (flight.req.kind == MREQ_FILL) ? BOP_FILL :
          (flight.req.kind == MREQ_CMO_DONE) ? BOP_CMO_DONE : flight.req.waiter.op;
      if (!flight.retry && flight.req.kind == MREQ_FILL) begin
        check_fill = 1'b1;
        check_fill_idx = flight.req.mshr;
        check_fill_line = model[flight.req.mshr].line;
      end
    end

    // Collect write-backs for the maintenance engine now and then
    if (collect_random && $urandom_range(199) == 0) collect_next = !collect_next;
    wb_collect = collect_next;

    // Only one op is in T2 each cycle
    if (directed_valid && !fb_valid) begin
      directed_alloc();
      directed_valid = 1'b0;
    end else if (traffic_on && !fb_valid && $urandom_range(99) < 50) begin
      decide_t2();
    end else if (!traffic_on && !fb_valid) begin
      finish_local_step();
    end else begin
      lookup(pool[$urandom_range(POOL-1)], 1'b0, '0);
    end

    // Arbitration takes the offered request
    check_request();
    if (req_valid && $urandom_range(99) < take_percent) begin
      flight_t flight;
      req_take = 1'b1;
      flight.due = cycle + 2;
      flight.req = req;
      flight.retry = ($urandom_range(99) < retry_percent);
      flights.push_back(flight);
    end
    prev_reload = !req_valid || req_take;

    // Fabric side
    drive_fabric();
    fab_req_ready  = ($urandom_range(99) < fab_ready_percent);
    comp_ack_ready = ($urandom_range(99) < ack_ready_percent);
    if (fab_data_valid && fab_data.poison != '0 && fab_comp_valid) begin
      fab_data.poison = '0;
    end
    #1;
    pipe_events = events;
    pipe_events.mshr_full = 1'b0;
    if (pipe_events != '0) begin
      fail("the MSHRs count an event that the tag pipeline counts");
    end
    fab_shown = fab_req_valid && !fab_req_ready;
    update_model();
  endtask

  function automatic bit reads_outstanding();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model[entry].valid && model[entry].sent && model[entry].fill &&
          model[entry].beats != 2'b11) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Reset in mid-traffic, then check that reads orphaned by it are guarded
  task automatic reset_in_traffic();
    pb_fab_id_t orphans[$];
    $display("reset in mid-traffic at cycle %0d", cycle);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model[entry].valid && model[entry].sent && model[entry].fill &&
          model[entry].beats != 2'b11) begin
        orphans.push_back(read_id(entry));
      end
    end
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    merge_valid = 1'b0;
    wb_done_valid = 1'b0;
    promote_valid = 1'b0;
    req_take = 1'b0;
    fb_valid = 1'b0;
    fab_data_valid = 1'b0;
    fab_comp_valid = 1'b0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;

    // The fabric endpoint is reset as well, so its queued answers go
    for (int entry = 0; entry < ENTRIES; entry++) model[entry] = empty_entry();
    data_events.delete();
    comp_events.delete();
    flights.delete();
    stray_acks.delete();
    expect_release = 1'b0;
    expect_wb_live = 1'b0;
    wb_tracked = '0;
    expect_full = 1'b0;
    expect_err = 1'b0;
    check_fill = 1'b0;
    fab_shown = 1'b0;

    // Read data for the orphaned reads, arriving after the reset
    foreach (orphans[index]) begin
      fabric_event_t beat;
      beat = '0;
      beat.due = cycle + 2 + 4 * index;
      beat.id = orphans[index];
      data_events.push_back(beat);
      beat.beat = 1'b1;
      beat.due++;
      data_events.push_back(beat);
    end
    $display("%0d orphaned reads answered after the reset", orphans.size());
  endtask

  // A demand write-back live while the engine collects joins the level and leaves it after its
  // completion, and one allocated after collection has ended never shows
  task automatic collect_directed();
    int first;
    int second;
    int completed;
    $display("collection: a demand write-back live during it and one allocated after it");
    traffic_on = 1'b0;
    collect_random = 1'b0;
    collect_next = 1'b0;
    hold_wb = '1;

    // A demand miss whose victim is written back, live before collection starts
    directed_addr = pool[0];
    directed_victim = pool[1];
    directed_valid = 1'b1;
    step();
    first = directed_idx;
    repeat (4) step();
    if (walk_wb_live) fail("write-back level high before collection");

    // Collect for four cycles, shown two cycles after the first
    collect_next = 1'b1;
    repeat (4) step();
    collect_next = 1'b0;
    step();
    if (!walk_wb_live) fail("a demand write-back live during collection is not shown");

    // A second demand miss with a write-back, allocated after collection ended
    directed_addr   = pool[2];
    directed_victim = pool[3];
    directed_valid  = 1'b1;
    step();
    second = directed_idx;
    repeat (20) step();
    if (!walk_wb_live) fail("the collected write-back left the level before its completion");

    // Complete the first write-back while the second is held
    hold_wb[first] = 1'b0;
    completed = -1;
    for (int wait_cycle = 0; wait_cycle < 100 && completed < 0; wait_cycle++) begin
      step();
      if (!model[first].valid || !model[first].wb_live) completed = cycle;
    end
    if (completed < 0) fail("the collected write-back did not complete");
    // It shows until the second cycle after its completion
    repeat (2) step();
    if (!walk_wb_live) fail("the collected write-back left the level too early");
    step();
    if (walk_wb_live) fail("the collected write-back shows past its completion");
    repeat (20) begin
      step();
      if (walk_wb_live) fail("a write-back allocated after collection shows in the level");
    end
    if (second < 0 || !model[second].valid || !model[second].wb_live) begin
      fail("the second write-back was not held through the check");
    end
    $display("collection: write-back of entry %0d completed at cycle %0d, entry %0d still held",
             first, completed, second);

    // Let the second write-back complete
    hold_wb = '0;
    repeat (100) step();
    traffic_on = 1'b1;
    collect_random = 1'b1;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    allocs = 0;
    merges = 0;
    fills_done = 0;
    replays_done = 0;
    cmos_done = 0;
    acks_seen = 0;
    strays_sent = 0;
    poisoned_twice = 0;
    promotions = 0;
    wb_comps = 0;
    wb_live_cycles = 0;
    tracked_joins = 0;
    tracked_cycles = 0;
    look_checks = 0;
    rst_n = 1'b0;
    cfg = '0;
    cfg.mem_fill_en = 1'b1;
    look = '0;
    alloc_valid = 1'b0;
    alloc = '0;
    merge_valid = 1'b0;
    merge = '0;
    wb_done_valid = 1'b0;
    wb_done = '0;
    promote_valid = 1'b0;
    promote = '0;
    req_take = 1'b0;
    fb_valid = 1'b0;
    fb = '0;
    fab_data_valid = 1'b0;
    fab_data = '0;
    fab_comp_valid = 1'b0;
    fab_comp = '0;
    fab_req_ready = 1'b0;
    comp_ack_ready = 1'b0;
    fill_idx = '0;
    expect_release = 1'b0;
    expect_wb_live = 1'b0;
    wb_tracked = '0;
    hold_wb = '0;
    wb_collect = 1'b0;
    collect_next = 1'b0;
    collect_random = 1'b0;
    directed_valid = 1'b0;
    directed_addr = '0;
    directed_victim = '0;
    directed_idx = -1;
    expect_full = 1'b0;
    expect_err = 1'b0;
    check_fill = 1'b0;
    fab_shown = 1'b0;
    traffic_on = 1'b1;
    take_percent = 60;
    retry_percent = 20;
    fab_ready_percent = 60;
    ack_ready_percent = 70;
    for (int entry = 0; entry < ENTRIES; entry++) model[entry] = empty_entry();

    // Lines share a few sets so reserved ways meet
    for (int index = 0; index < POOL; index++) begin
      logic [63:0] value;
      value = {$urandom, $urandom};
      pool[index] = value[LINE_ADDR_W-1:0];
      pool[index][$clog2(NUM_BANKS)+:SET_W] = pb_set_t'(index % POOL_SETS);
    end
    $display("tb_pb_mshr: %0d MSHRs, %0d waiters each, %0d pool lines", ENTRIES, MSHR_WAITERS,
             POOL);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    collect_directed();

    // Random traffic with a reset in the middle
    reset_done = 1'b0;
    for (int index = 0; index < CYCLES; index++) begin
      if (index >= CYCLES / 2 && !reset_done && reads_outstanding()) begin
        reset_in_traffic();
        reset_done = 1'b1;
      end
      step();
      if ((index % 3000) == 2999) begin
        $display("cycle %0d: %0d allocations, %0d merges, %0d fills, %0d replays, %0d CMOs", cycle,
                 allocs, merges, fills_done, replays_done, cmos_done);
      end
    end

    // Let every transaction finish
    $display("draining");
    traffic_on = 1'b0;
    collect_random = 1'b0;
    collect_next = 1'b0;
    for (int index = 0; index < 3000; index++) begin
      bit busy;
      busy = data_events.size() != 0 || comp_events.size() != 0 || flights.size() != 0 ||
          stray_acks.size() != 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (model[entry].valid) busy = 1'b1;
      end
      if (!busy) break;
      take_percent = 100;
      retry_percent = 0;
      fab_ready_percent = 100;
      ack_ready_percent = 100;
      step();
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model[entry].valid) fail($sformatf("entry %0d never finished", entry));
    end
    step();
    if (look_rsp.hit || !look_rsp.free || look_rsp.set_ways != '0) begin
      fail("the MSHRs are not idle after the drain");
    end

    $display("%0d allocations, %0d merges, %0d promotions, %0d fills, %0d replays, %0d CMOs",
             allocs, merges, promotions, fills_done, replays_done, cmos_done);
    $display("%0d writeback completions, %0d CompAcks, %0d strays, %0d lookups checked", wb_comps,
             acks_seen, strays_sent, look_checks);
    $display("walker write-backs shown in %0d cycles", wb_live_cycles);
    $display("%0d write-backs collected, tracked in %0d cycles", tracked_joins, tracked_cycles);
    $display("%0d fills poisoned in both beats", poisoned_twice);
    if (errors == 0 && fills_done > 0 && replays_done > 0 && cmos_done > 0 && strays_sent > 0 &&
        promotions > 0 && wb_comps > 0 && wb_live_cycles > 0 && poisoned_twice > 0 && reset_done &&
        tracked_joins > 0 && tracked_cycles > 0) begin
      $display("PASS tb_pb_mshr");
    end else if (errors == 0) begin
      $display("FAIL tb_pb_mshr: traffic too thin to check");
      $fatal(1);
    end else begin
      $display("FAIL tb_pb_mshr: %0d mismatches", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
