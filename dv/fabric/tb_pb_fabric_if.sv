// Fabric interface testbench

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_fabric_if;
  import pb_pkg::*;
  import pb_fabric_pkg::*;

  localparam int NB = NUM_BANKS;
  localparam int MSHRS = MSHRS_PER_BANK;
  localparam int MAX_REPORTS = 30;
  localparam int BANK_SEL_W = $clog2(NUM_BANKS);
  localparam int SOURCES = NB + 1;
  localparam int DRAIN_LIMIT = 20000;

  // Bank read slots
  localparam int R_FREE = 0;
  localparam int R_OFFER = 1;
  localparam int R_WAIT = 2;
  localparam int R_ACK = 3;
  localparam int R_HOLD = 4;

  // Bank writeback slots
  localparam int W_FREE = 0;
  localparam int W_OFFER = 1;
  localparam int W_LIVE = 2;

  // Snoop stages at the home
  localparam int S_OFFER = 0;
  localparam int S_BLOCK = 1;
  localparam int S_ANSWERED = 2;
  localparam int S_RESPONDED = 3;

  typedef struct {
    pb_fab_req_op_e op;
    pb_fab_req_op_e pushed_op;
    pb_line_addr_t  addr;
    pb_line_t       line;
    int             push_cycle;
    int             appear_cycle;
    bit             req_done;
    int             beats;
    int             refs;
    bit             comp_queued;
  } wb_model_t;

  typedef struct {
    pb_fab_snoop_op_e op;
    pb_line_addr_t    addr;
    int               stage;
    bit               has_data;
    bit               kept_shared;
    pb_line_t         line;
    int               rsp_cycle;
    int               beats;
    int               wb_txn;
  } snoop_model_t;

  typedef struct {
    pb_fab_data_in_t beat;
    int              ready_cycle;
  } home_beat_t;

  typedef struct {
    pb_fab_id_t id;
    int         ready_cycle;
    bit         stray;
  } home_comp_t;

  typedef struct {
    pb_fab_snoop_t snoop;
    int            due;
  } bank_snoop_t;

  typedef struct {
    int txn;
    int cycle;
  } cancel_check_t;

  // Clock, reset and phase controls
  logic                       clk;
  logic                       rst_n;
  logic                       rst_pin_n;
  logic                       accept;
  int                         cycle;
  int                         errors;
  int                         reset_age;
  bit                         traffic_on;
  bit                         first_accept_cycle;
  int                         req_pct;
  int                         prefetch_pct;
  int                         cmo_pct;
  int                         wb_pct;
  int                         snoop_pct;
  int                         stray_pct;
  int                         fab_req_ready_pct;
  int                         fab_rsp_ready_pct;
  int                         fab_dout_ready_pct;
  int                         bank_snoop_ready_pct;
  int                         read_latency_max;
  int                         comp_latency_max;
  bit                         hold_wb_comp;
  bit                         aging_mode;
  bit                         streaming;
  int                         demand_banks_from;
  int                         hold_pct;

  // DUT ports
  logic              [NB-1:0] bank_req_valid;
  logic              [NB-1:0] bank_req_ready;
  pb_fab_req_t                bank_req             [NB];
  logic              [NB-1:0] wb_valid;
  logic              [NB-1:0] wb_ready;
  pb_wb_push_t                wb_push              [NB];
  logic              [NB-1:0] fab_data_valid;
  pb_fab_data_in_t            fab_data             [NB];
  logic              [NB-1:0] fab_comp_valid;
  pb_fab_comp_t               fab_comp             [NB];
  logic              [NB-1:0] ext_snoop_valid;
  logic              [NB-1:0] ext_snoop_ready;
  pb_fab_snoop_t              ext_snoop            [NB];
  logic              [NB-1:0] answer_valid;
  logic              [NB-1:0] answer_ready;
  pb_ext_snoop_rsp_t          answer               [NB];
  logic              [NB-1:0] comp_ack_valid;
  logic              [NB-1:0] comp_ack_ready;
  pb_fab_id_t                 comp_ack             [NB];
  logic              [NB-1:0] comp_ack_done_valid;
  pb_mshr_t                   comp_ack_done        [NB];
  logic              [NB-1:0] stray_hold;
  logic                       fab_req_valid;
  logic                       fab_req_ready;
  pb_fab_req_t                fab_req;
  logic                       fab_snp_valid;
  logic                       fab_snp_ready;
  pb_fab_snoop_t              fab_snp;
  logic                       fab_rsp_valid;
  logic                       fab_rsp_ready;
  pb_fab_rsp_out_t            fab_rsp;
  logic                       fab_din_valid;
  logic                       fab_din_ready;
  pb_fab_data_in_t            fab_din;
  logic                       fab_dout_valid;
  logic                       fab_dout_ready;
  pb_fab_data_out_t           fab_dout;
  logic                       fab_comp_in_valid;
  logic                       fab_comp_in_ready;
  pb_fab_comp_t               fab_comp_in;
  pb_fabric_events_t          events;
  logic                       err_valid;
  pb_err_rec_t                err;

  // Bank models
  int                         read_state           [NB]  [MSHRS];
  bit                         read_cmo             [NB]  [MSHRS];
  int                         read_beat            [NB]  [MSHRS];
  int                         read_ack_due         [NB]  [MSHRS];
  int                         wb_state             [NB]  [MSHRS];
  int                         bank_req_mshr        [NB];
  int                         bank_req_since       [NB];
  int                         wb_push_mshr         [NB];
  int                         comp_ack_mshr        [NB];
  bank_snoop_t                bank_snoops          [NB]  [    $];
  bit                         bank_req_taken       [NB];
  bit                         wb_taken             [NB];
  bit                         answer_taken         [NB];
  bit                         comp_ack_taken       [NB];
  int                         hold_left            [NB];

  // Home model
  wb_model_t                  wbm                  [int];
  pb_fab_req_t                sent_req             [int];
  home_beat_t                 beats_q              [ $];
  bit                         beat0_sent           [int];
  bit                         expect_ack           [int];
  home_comp_t                 comps_q              [ $];
  int                         write_beat           [int];
  snoop_model_t               snm                  [int];
  int                         stray_ack            [int];
  int                         routed_data          [int];
  int                         routed_comp          [int];
  cancel_check_t              cancel_checks        [ $];
  int                         err_expected;
  int                         err_seen;
  bit                         dout_mid;
  pb_fab_data_out_t           dout_mid_beat;
  bit                         fab_req_taken;
  bit                         fab_snp_taken;
  bit                         fab_din_taken;
  bit                         fab_comp_taken;
  int                         lines_expected;
  int                         lines_dec_next;
  bit                         demand_prev;

  // Directed snoop answers
  bit                         force_answer;
  pb_snoop_src_e              force_src;
  int                         force_txn;

  // Coverage of the scenarios the test must reach
  int                         cov_src              [ 3];
  int                         cov_cancel_unsent;
  int                         cov_cancel_sent;
  int                         cov_shared_unsent;
  int                         cov_evict_answer;
  int                         cov_stray_data;
  int                         cov_stray_comp;
  int                         cov_routed;
  int                         cov_aged_prefetch;
  int                         cov_aged_wb;
  int                         cov_full_stall;
  int                         cov_reset_busy;
  int                         cov_first_cycle;
  int                         cov_reads;
  int                         cov_writes;
  int                         cov_snoop_data;
  int                         cov_hold_wait;

  // Measurements of the aging phase
  int                         prefetch_wait_max;
  int                         wb_wait_max;
  int                         watch_prefetch_from;
  int                         watch_wb_txn;
  int                         dout_beats;

  pb_fabric_if u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_rst_pin_n          (rst_pin_n),
      .i_accept             (accept),
      .i_bank_req_valid     (bank_req_valid),
      .o_bank_req_ready     (bank_req_ready),
      .i_bank_req           (bank_req),
      .i_wb_valid           (wb_valid),
      .o_wb_ready           (wb_ready),
      .i_wb                 (wb_push),
      .o_fab_data_valid     (fab_data_valid),
      .o_fab_data           (fab_data),
      .o_fab_comp_valid     (fab_comp_valid),
      .o_fab_comp           (fab_comp),
      .o_ext_snoop_valid    (ext_snoop_valid),
      .i_ext_snoop_ready    (ext_snoop_ready),
      .o_ext_snoop          (ext_snoop),
      .i_ext_snoop_rsp_valid(answer_valid),
      .o_ext_snoop_rsp_ready(answer_ready),
      .i_ext_snoop_rsp      (answer),
      .i_comp_ack_valid     (comp_ack_valid),
      .o_comp_ack_ready     (comp_ack_ready),
      .i_comp_ack           (comp_ack),
      .o_comp_ack_done_valid(comp_ack_done_valid),
      .o_comp_ack_done      (comp_ack_done),
      .i_bank_stray_hold    (stray_hold),
      .o_fab_req_valid      (fab_req_valid),
      .i_fab_req_ready      (fab_req_ready),
      .o_fab_req            (fab_req),
      .i_fab_snp_valid      (fab_snp_valid),
      .o_fab_snp_ready      (fab_snp_ready),
      .i_fab_snp            (fab_snp),
      .o_fab_rsp_valid      (fab_rsp_valid),
      .i_fab_rsp_ready      (fab_rsp_ready),
      .o_fab_rsp            (fab_rsp),
      .i_fab_din_valid      (fab_din_valid),
      .o_fab_din_ready      (fab_din_ready),
      .i_fab_din            (fab_din),
      .o_fab_dout_valid     (fab_dout_valid),
      .i_fab_dout_ready     (fab_dout_ready),
      .o_fab_dout           (fab_dout),
      .i_fab_comp_valid     (fab_comp_in_valid),
      .o_fab_comp_ready     (fab_comp_in_ready),
      .i_fab_comp           (fab_comp_in),
      .o_events             (events),
      .o_err_valid          (err_valid),
      .o_err                (err)
  );

  // Helpers
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic pb_fab_id_t make_id(int bank, int mshr, bit slot);
    pb_txn_id_t txn;
    txn.bank = pb_bank_t'(bank);
    txn.mshr = pb_mshr_t'(mshr);
    txn.slot = pb_txn_slot_e'(slot);
    return pb_fab_id_t'(txn);
  endfunction

  function automatic pb_txn_id_t id_txn(pb_fab_id_t id);
    return pb_txn_id_t'(id[TXN_ID_W-1:0]);
  endfunction

  function automatic int id_bank(pb_fab_id_t id);
    pb_txn_id_t txn;
    txn = id_txn(id);
    return int'(txn.bank);
  endfunction

  function automatic int id_mshr(pb_fab_id_t id);
    pb_txn_id_t txn;
    txn = id_txn(id);
    return int'(txn.mshr);
  endfunction

  function automatic pb_line_addr_t random_addr(int bank);
    pb_line_addr_t addr;
    addr = pb_line_addr_t'({$urandom, $urandom});
    addr[BANK_SEL_W-1:0] = BANK_SEL_W'(bank);
    return addr;
  endfunction

  function automatic pb_line_t random_line();
    pb_line_t line;
    for (int word = 0; word < LINE_W / 32; word++) begin
      line.data[word*32+:32] = $urandom;
    end
    line.poison = (chance(10) != 0) ? GRANULES_PER_LINE'($urandom) : '0;
    return line;
  endfunction

  function automatic pb_beat_data_t line_beat(pb_line_t line, int beat);
    return line.data[beat*BEAT_W+:BEAT_W];
  endfunction

  function automatic pb_beat_poison_t line_poison(pb_line_t line, int beat);
    return line.poison[beat*GRANULES_PER_BEAT+:GRANULES_PER_BEAT];
  endfunction

  function automatic bit op_has_data(pb_fab_req_op_e op);
    return (op == FREQ_WRITEBACK) || (op == FREQ_WRITE_CLEAN);
  endfunction

  function automatic bit snoop_id_free(int id);
    return !snm.exists(id);
  endfunction

  // Stray ID: upper bits above the transaction ID set
  function automatic pb_fab_id_t stray_id();
    pb_fab_id_t id;
    id = pb_fab_id_t'($urandom);
    id[FAB_ID_W-1] = 1'b1;
    return id;
  endfunction

  // True while nothing is outstanding anywhere
  function automatic bit all_idle();
    for (int bank = 0; bank < NB; bank++) begin
      if (bank_req_valid[bank] || wb_valid[bank] || answer_valid[bank] || comp_ack_valid[bank]) begin
        return 0;
      end
      if (bank_snoops[bank].size() != 0) begin
        return 0;
      end
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (read_state[bank][mshr] != R_FREE || wb_state[bank][mshr] != W_FREE) begin
          return 0;
        end
      end
    end
    return wbm.size() == 0 && sent_req.size() == 0 && beats_q.size() == 0 &&
        comps_q.size() == 0 && snm.size() == 0 && expect_ack.size() == 0 &&
        stray_ack.size() == 0 && routed_data.size() == 0 && routed_comp.size() == 0 &&
        !fab_snp_valid && !fab_din_valid && !fab_comp_in_valid && !fab_req_valid &&
        !fab_rsp_valid && !fab_dout_valid;
  endfunction

  // Forget every transaction, as a reset of the block and its endpoint does
  task automatic clear_models();
    for (int bank = 0; bank < NB; bank++) begin
      bank_req_valid[bank]  = 1'b0;
      wb_valid[bank]        = 1'b0;
      answer_valid[bank]    = 1'b0;
      comp_ack_valid[bank]  = 1'b0;
      ext_snoop_ready[bank] = 1'b0;
      bank_snoops[bank].delete();
      bank_req_taken[bank] = 0;
      wb_taken[bank]       = 0;
      answer_taken[bank]   = 0;
      comp_ack_taken[bank] = 0;
      stray_hold[bank]     = 1'b0;
      hold_left[bank]      = 0;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        read_state[bank][mshr] = R_FREE;
        wb_state[bank][mshr]   = W_FREE;
        read_beat[bank][mshr]  = 0;
      end
    end
    wbm.delete();
    sent_req.delete();
    beats_q.delete();
    beat0_sent.delete();
    expect_ack.delete();
    comps_q.delete();
    write_beat.delete();
    snm.delete();
    stray_ack.delete();
    routed_data.delete();
    routed_comp.delete();
    cancel_checks.delete();
    fab_snp_valid     = 1'b0;
    fab_din_valid     = 1'b0;
    fab_comp_in_valid = 1'b0;
    fab_req_taken     = 0;
    fab_snp_taken     = 0;
    fab_din_taken     = 0;
    fab_comp_taken    = 0;
    dout_mid          = 0;
    lines_expected    = 0;
    lines_dec_next    = 0;
    demand_prev       = 0;
    err_expected      = err_seen;
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  //--------------------------------------------------------------------------
  // Monitor: check and follow every transfer at the clock edge
  //--------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_age++;
      check_reset_outputs();
    end else begin
      reset_age = 0;
      if (!accept) begin
        check_walk_readies();
      end
      check_stray_hold();
      check_events();
      watch_pins();
      resolve_cancels();
      follow_bank_side();
      follow_fabric_side();
    end
    cycle++;
  end

  // After the first reset edge every valid output and fabric ready is low
  task automatic check_reset_outputs();
    if (reset_age < 2) begin
      return;
    end
    if (fab_req_valid || fab_rsp_valid || fab_dout_valid || err_valid) begin
      fail("fabric output valid during reset");
    end
    if (fab_snp_ready || fab_din_ready || fab_comp_in_ready) begin
      fail("fabric input ready during reset");
    end
    if (fab_data_valid != '0 || fab_comp_valid != '0 || ext_snoop_valid != '0) begin
      fail("bank output valid during reset");
    end
  endtask

  // A bank's stray hold keeps read data out, and nothing else does once the
  // block accepts and owes no stray CompAck of its own
  task automatic check_stray_hold();
    if (stray_hold != '0 && fab_din_ready) begin
      fail($sformatf("read data ready while the bank stray holds are %b", stray_hold));
    end
    if (stray_hold != '0 && fab_din_valid) begin
      cov_hold_wait++;
    end
    if (accept && stray_hold == '0 && !u_dut.stray_ack_r && !fab_din_ready) begin
      fail("read data ready low with no stray hold and no stray CompAck owed");
    end
  endtask

  task automatic check_walk_readies();
    if (fab_snp_ready || fab_din_ready || fab_comp_in_ready) begin
      fail("fabric input ready before i_accept");
    end
  endtask

  // Requests on the pins: first appearance, writeback checks and priority
  task automatic watch_pins();
    pb_txn_id_t txn;
    int key;
    if (!fab_req_valid) begin
      return;
    end
    txn = id_txn(fab_req.id);
    if (txn.slot != TXN_WRITEBACK) begin
      return;
    end
    key = int'(fab_req.id);
    if (!wbm.exists(key)) begin
      fail($sformatf("writeback request id %h not in the buffer", fab_req.id));
      return;
    end
    if (wbm[key].appear_cycle >= 0) begin
      return;
    end
    wbm[key].appear_cycle = cycle;
    if (fab_req.op != wbm[key].op || fab_req.addr != wbm[key].addr || fab_req.prefetch) begin
      fail($sformatf(
           "writeback id %h goes out as %s addr %h, expected %s addr %h",
           fab_req.id,
           fab_req.op.name(),
           fab_req.addr,
           wbm[key].op.name(),
           wbm[key].addr
           ));
    end

    // Taken last cycle: while demand waited it must have aged
    if (demand_prev && (cycle - 1 - wbm[key].push_cycle) < AGING_LIMIT) begin
      fail($sformatf(
           "writeback id %h taken after %0d cycles while demand waited",
           fab_req.id,
           cycle - 1 - wbm[key].push_cycle
           ));
    end
    if (demand_prev) begin
      cov_aged_wb++;
    end
    if (key == watch_wb_txn) begin
      wb_wait_max = cycle - wbm[key].push_cycle;
    end
  endtask

  // Decide whether a SnoopUnique found its writeback unsent
  task automatic resolve_cancels();
    while (cancel_checks.size() != 0 && cancel_checks[0].cycle <= cycle) begin
      int txn;
      txn = cancel_checks[0].txn;
      void'(cancel_checks.pop_front());
      if (!wbm.exists(txn)) begin
        continue;
      end
      if (wbm[txn].appear_cycle < 0) begin
        if (op_has_data(wbm[txn].op)) begin
          cov_cancel_unsent++;
        end
        wbm[txn].op = FREQ_EVICT;
      end else begin
        cov_cancel_sent++;
      end
    end
  endtask

  task automatic follow_bank_side();
    bit demand_now;
    demand_now = 0;
    for (int bank = 0; bank < NB; bank++) begin
      // A request whose ID still has its CompAck on the way may not go out yet
      if (bank_req_valid[bank] && !bank_req[bank].prefetch && !expect_ack.exists(
              int'(bank_req[bank].id)
          )) begin
        demand_now = 1;
      end
    end

    for (int bank = 0; bank < NB; bank++) begin
      // Reads and maintenance requests
      if (bank_req_valid[bank] && bank_req_ready[bank]) begin
        int mshr;
        int waited;
        mshr   = bank_req_mshr[bank];
        waited = cycle - bank_req_since[bank];
        if (bank_req[bank].prefetch) begin
          if (demand_now && waited < AGING_LIMIT) begin
            fail($sformatf(
                 "bank %0d prefetch taken after %0d cycles while demand waits", bank, waited));
          end
          if (demand_now) begin
            cov_aged_prefetch++;
          end
          if (watch_prefetch_from >= 0 && bank == 0) begin
            prefetch_wait_max   = waited;
            watch_prefetch_from = -1;
          end
        end
        read_state[bank][mshr] = R_WAIT;
        sent_req[int'(bank_req[bank].id)] = bank_req[bank];
        bank_req_taken[bank] = 1;
        if (first_accept_cycle) begin
          cov_first_cycle++;
        end
      end

      // Writeback pushes
      if (wb_valid[bank] && wb_ready[bank]) begin
        wb_model_t entry;
        entry.op = wb_push[bank].op;
        entry.pushed_op = wb_push[bank].op;
        entry.addr = wb_push[bank].addr;
        entry.line = wb_push[bank].line;
        entry.push_cycle = cycle;
        entry.appear_cycle = -1;
        entry.req_done = 0;
        entry.beats = 0;
        entry.refs = 0;
        entry.comp_queued = 0;
        wbm[int'(pb_fab_id_t'(wb_push[bank].txn))] = entry;
        wb_state[bank][wb_push_mshr[bank]] = W_LIVE;
        wb_taken[bank] = 1;
        lines_expected++;
        if (first_accept_cycle) begin
          cov_first_cycle++;
        end
      end

      // Snoops routed to the bank
      if (ext_snoop_valid[bank] && ext_snoop_ready[bank]) begin
        bank_snoop_t pending;
        int id;
        id = int'(ext_snoop[bank].id);
        if (int'(pb_addr_bank(ext_snoop[bank].addr)) != bank) begin
          fail($sformatf(
               "snoop %h addr %h routed to bank %0d", ext_snoop[bank].id, ext_snoop[bank].addr, bank
               ));
        end
        if (!snm.exists(id) || snm[id].stage != S_BLOCK) begin
          fail($sformatf("bank %0d got snoop %h that the block did not take", bank, id));
        end else if (snm[id].addr != ext_snoop[bank].addr || snm[id].op != ext_snoop[bank].op) begin
          fail($sformatf("snoop %h changed on its way to bank %0d", id, bank));
        end
        pending.snoop = ext_snoop[bank];
        pending.due   = cycle + $urandom_range(12);
        bank_snoops[bank].push_back(pending);
      end

      // Snoop answers
      if (answer_valid[bank] && answer_ready[bank]) begin
        int id;
        id = int'(answer[bank].id);
        snm[id].stage = S_ANSWERED;
        snm[id].kept_shared = answer[bank].kept_shared;
        snm[id].wb_txn = -1;
        case (answer[bank].src)
          SNRSP_DATA: begin
            snm[id].has_data = 1;
            snm[id].line = answer[bank].line;
          end
          SNRSP_WB_BUF: begin
            int txn;
            txn = int'(pb_fab_id_t'(answer[bank].wb_txn));
            snm[id].wb_txn = txn;
            snm[id].has_data = op_has_data(wbm[txn].op);
            snm[id].line = wbm[txn].line;
            if (!snm[id].has_data) begin
              cov_evict_answer++;
            end else if (snm[id].op == FSNP_SHARED && wbm[txn].appear_cycle < 0) begin
              cov_shared_unsent++;
            end
            if (answer[bank].cancel_wb) begin
              cancel_check_t check;
              check.txn   = txn;
              check.cycle = cycle + 1;
              cancel_checks.push_back(check);
            end
          end
          default: begin
            snm[id].has_data = 0;
          end
        endcase
        cov_src[int'(answer[bank].src)]++;
        answer_taken[bank] = 1;
      end

      // CompAcks
      if (comp_ack_valid[bank] && comp_ack_ready[bank]) begin
        read_state[bank][comp_ack_mshr[bank]] = R_FREE;
        comp_ack_taken[bank] = 1;
      end

      // Read data delivered to the bank
      if (fab_data_valid[bank]) begin
        check_bank_data(bank);
      end

      // Completions delivered to the bank
      if (fab_comp_valid[bank]) begin
        check_bank_comp(bank);
      end
    end

    demand_prev = demand_now;
  endtask

  task automatic check_bank_data(int bank);
    int id;
    int mshr;
    pb_txn_id_t txn;
    id  = int'(fab_data[bank].id);
    txn = id_txn(fab_data[bank].id);
    if (id_bank(fab_data[bank].id) != bank) begin
      fail($sformatf("read data id %h delivered to bank %0d", id, bank));
      return;
    end
    if (routed_data.exists(id)) begin
      routed_data[id]--;
      if (routed_data[id] == 0) begin
        routed_data.delete(id);
        read_state[bank][id_mshr(fab_data[bank].id)] = R_FREE;
      end
      cov_routed++;
      return;
    end
    mshr = int'(txn.mshr);
    if (txn.slot != TXN_READ || read_state[bank][mshr] != R_WAIT || read_cmo[bank][mshr]) begin
      fail($sformatf("bank %0d got read data for id %h with no read outstanding", bank, id));
      return;
    end
    if (int'(fab_data[bank].beat) != read_beat[bank][mshr]) begin
      fail($sformatf(
           "bank %0d id %h got beat %0d, expected %0d",
           bank,
           id,
           fab_data[bank].beat,
           read_beat[bank][mshr]
           ));
    end
    read_beat[bank][mshr]++;
    if (read_beat[bank][mshr] == BEATS_PER_LINE) begin
      read_beat[bank][mshr] = 0;
      read_state[bank][mshr] = R_ACK;
      read_ack_due[bank][mshr] = cycle + $urandom_range(6);
    end
  endtask

  task automatic check_bank_comp(int bank);
    int id;
    int mshr;
    pb_txn_id_t txn;
    id   = int'(fab_comp[bank].id);
    txn  = id_txn(fab_comp[bank].id);
    mshr = int'(txn.mshr);
    if (id_bank(fab_comp[bank].id) != bank) begin
      fail($sformatf("completion id %h delivered to bank %0d", id, bank));
      return;
    end
    if (routed_comp.exists(id)) begin
      routed_comp.delete(id);
      if (txn.slot == TXN_READ) begin
        read_state[bank][mshr] = R_FREE;
      end
      cov_routed++;
      return;
    end
    if (txn.slot == TXN_WRITEBACK) begin
      if (wb_state[bank][mshr] != W_LIVE) begin
        fail($sformatf("bank %0d got completion %h with no writeback live", bank, id));
      end
      wb_state[bank][mshr] = W_FREE;
    end else begin
      if (read_state[bank][mshr] != R_WAIT || !read_cmo[bank][mshr]) begin
        fail($sformatf("bank %0d got completion %h with no maintenance request live", bank, id));
      end
      read_state[bank][mshr] = R_FREE;
    end
  endtask

  task automatic follow_fabric_side();
    // Request out
    if (fab_req_valid && fab_req_ready) begin
      accept_request();
      fab_req_taken = 1;
    end

    // Snoop in
    if (fab_snp_valid && fab_snp_ready) begin
      snm[int'(fab_snp.id)].stage = S_BLOCK;
      fab_snp_taken = 1;
      if (first_accept_cycle) begin
        cov_first_cycle++;
      end
    end

    // Read data in
    if (fab_din_valid && fab_din_ready) begin
      int id;
      id = int'(fab_din.id);
      if (fab_din.beat) begin
        if ((fab_din.id & ~pb_fab_id_t'((1 << TXN_ID_W) - 1)) != '0) begin
          stray_ack[id] = stray_ack.exists(id) ? stray_ack[id] + 1 : 1;
          err_expected++;
          cov_stray_data++;
        end else if (!routed_data.exists(id)) begin
          expect_ack[id] = 1;
        end
        beat0_sent.delete(id);
      end
      fab_din_taken = 1;
      if (first_accept_cycle) begin
        cov_first_cycle++;
      end
    end

    // Completion in
    if (fab_comp_in_valid && fab_comp_in_ready) begin
      int id;
      id = int'(fab_comp_in.id);
      if ((fab_comp_in.id & ~pb_fab_id_t'((1 << TXN_ID_W) - 1)) != '0) begin
        err_expected++;
        cov_stray_comp++;
      end else if (wbm.exists(id)) begin
        wbm.delete(id);
        lines_dec_next++;
      end
      fab_comp_taken = 1;
      if (first_accept_cycle) begin
        cov_first_cycle++;
      end
    end

    // Response out
    if (fab_rsp_valid && fab_rsp_ready) begin
      check_response();
    end

    // Data out
    if (fab_dout_valid && fab_dout_ready) begin
      check_data_out();
      dout_beats++;
    end

    // Error records
    if (err_valid) begin
      err_seen++;
      if (err.kind != ERR_FABRIC_ID) begin
        fail($sformatf("error record of kind %s", err.kind.name()));
      end
      if (err_seen > err_expected) begin
        fail("error record without a stray ID");
      end
    end
  endtask

  task automatic accept_request();
    int key;
    pb_txn_id_t txn;
    key = int'(fab_req.id);
    txn = id_txn(fab_req.id);
    if (txn.slot == TXN_WRITEBACK) begin
      if (!wbm.exists(key)) begin
        fail($sformatf("writeback id %h accepted but not in the buffer", fab_req.id));
        return;
      end
      wbm[key].req_done = 1;
      if (op_has_data(fab_req.op)) begin
        write_beat[key] = 0;
        cov_writes++;
      end else begin
        queue_wb_completion(key);
      end
      return;
    end
    if (!sent_req.exists(key)) begin
      fail($sformatf("request id %h on the pins that no bank sent", fab_req.id));
      return;
    end
    if (expect_ack.exists(key)) begin
      fail($sformatf("request id %h reuses an ID whose CompAck has not arrived", fab_req.id));
    end
    if (sent_req[key] != fab_req) begin
      fail($sformatf("request id %h changed between bank and pins", fab_req.id));
    end
    sent_req.delete(key);
    if (fab_req.op == FREQ_READ_SHARED || fab_req.op == FREQ_READ_UNIQUE) begin
      queue_read_data(fab_req);
      cov_reads++;
    end else begin
      home_comp_t comp;
      comp.id = fab_req.id;
      comp.ready_cycle = cycle + 1 + $urandom_range(comp_latency_max);
      comp.stray = 0;
      comps_q.push_back(comp);
    end
  endtask

  task automatic queue_read_data(pb_fab_req_t request);
    pb_line_t line;
    pb_fab_state_e state;
    int ready;
    line = random_line();
    if (request.op == FREQ_READ_UNIQUE) begin
      state = (chance(50) != 0) ? FST_UNIQUE : FST_UNIQUE_DIRTY;
    end else begin
      state = pb_fab_state_e'($urandom_range(2));
    end
    ready = cycle + 1 + $urandom_range(read_latency_max);
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      home_beat_t entry;
      entry.beat.id = request.id;
      entry.beat.beat = beat[0];
      entry.beat.state = state;
      entry.beat.data = line_beat(line, beat);
      entry.beat.poison = line_poison(line, beat);
      entry.ready_cycle = ready + beat * $urandom_range(4);
      beats_q.push_back(entry);
    end
  endtask

  task automatic queue_wb_completion(int key);
    home_comp_t comp;
    comp.id = pb_fab_id_t'(key);
    comp.ready_cycle = cycle + 1 + $urandom_range(comp_latency_max);
    comp.stray = 0;
    comps_q.push_back(comp);
    wbm[key].comp_queued = 1;
  endtask

  task automatic check_response();
    int id;
    id = int'(fab_rsp.id);
    if (fab_rsp.kind == FRSP_COMP_ACK) begin
      if (stray_ack.exists(id)) begin
        stray_ack[id]--;
        if (stray_ack[id] == 0) begin
          stray_ack.delete(id);
        end
      end else if (expect_ack.exists(id)) begin
        expect_ack.delete(id);
      end else begin
        fail($sformatf("CompAck %h for no read", fab_rsp.id));
      end
      return;
    end
    if (!snm.exists(id) || snm[id].stage != S_ANSWERED) begin
      fail($sformatf("snoop response %h before the bank answered", fab_rsp.id));
      return;
    end
    if (fab_rsp.has_data != snm[id].has_data || fab_rsp.kept_shared != snm[id].kept_shared) begin
      fail($sformatf(
           "snoop response %h has_data %b kept_shared %b, expected %b %b",
           fab_rsp.id,
           fab_rsp.has_data,
           fab_rsp.kept_shared,
           snm[id].has_data,
           snm[id].kept_shared
           ));
    end
    snm[id].stage = S_RESPONDED;
    snm[id].rsp_cycle = cycle;
    if (!snm[id].has_data) begin
      finish_snoop(id);
    end
  endtask

  // A snoop is finished once its response and any data have arrived
  task automatic finish_snoop(int id);
    if (snm[id].wb_txn >= 0 && wbm.exists(snm[id].wb_txn)) begin
      wbm[snm[id].wb_txn].refs--;
    end
    snm.delete(id);
  endtask

  task automatic check_data_out();
    int id;
    id = int'(fab_dout.id);

    // The two beats of a line go together
    if (dout_mid) begin
      if (!fab_dout.beat || fab_dout.id != dout_mid_beat.id || fab_dout.kind != dout_mid_beat.kind) begin
        fail($sformatf(
             "data out %s id %h beat %0d between the beats of id %h",
             fab_dout.kind.name(),
             fab_dout.id,
             fab_dout.beat,
             dout_mid_beat.id
             ));
      end
    end else if (fab_dout.beat) begin
      fail($sformatf("data out id %h starts with beat 1", fab_dout.id));
    end
    dout_mid = !fab_dout.beat;
    dout_mid_beat = fab_dout;

    if (fab_dout.kind == FDAT_WRITE) begin
      if (!write_beat.exists(id) || !wbm.exists(id)) begin
        fail($sformatf("write data for id %h with no WriteBack sent", fab_dout.id));
        return;
      end
      if (!wbm[id].req_done) begin
        fail($sformatf("write data for id %h before its request", fab_dout.id));
      end
      if (fab_dout.data != line_beat(
              wbm[id].line, int'(fab_dout.beat)
          ) || fab_dout.poison != line_poison(
              wbm[id].line, int'(fab_dout.beat)
          )) begin
        fail(
            $sformatf(
            "write data for id %h beat %0d differs from the pushed line", fab_dout.id, fab_dout.beat
            ));
      end
      write_beat[id]++;
      if (write_beat[id] == BEATS_PER_LINE) begin
        write_beat.delete(id);
        queue_wb_completion(id);
      end
      return;
    end

    if (!snm.exists(id) || snm[id].stage != S_RESPONDED || !snm[id].has_data) begin
      fail($sformatf("snoop data for %h without a response that announced it", fab_dout.id));
      return;
    end
    if (fab_dout.data != line_beat(
            snm[id].line, int'(fab_dout.beat)
        ) || fab_dout.poison != line_poison(
            snm[id].line, int'(fab_dout.beat)
        )) begin
      fail($sformatf(
           "snoop data %h beat %0d differs from the expected line", fab_dout.id, fab_dout.beat));
    end
    snm[id].beats++;
    if (snm[id].beats == BEATS_PER_LINE) begin
      cov_snoop_data++;
      finish_snoop(id);
    end
  endtask

  // Events against what the pins showed
  task automatic check_events();
    bit fire;
    fire = fab_req_valid && fab_req_ready;
    if (int'(events.wb_lines) != lines_expected) begin
      fail($sformatf("wb_lines %0d, expected %0d", events.wb_lines, lines_expected));
    end
    lines_expected -= lines_dec_next;
    lines_dec_next = 0;
    if (events.req_prefetch != (fire && fab_req.prefetch)) begin
      fail("prefetch request event wrong");
    end
    if (events.req_evict != (fire && fab_req.op == FREQ_EVICT)) begin
      fail("evict request event wrong");
    end
    if (events.req_write != (fire && op_has_data(fab_req.op))) begin
      fail("write request event wrong");
    end
    if (events.snoop != (fab_snp_valid && fab_snp_ready)) begin
      fail("snoop event wrong");
    end
    if (events.snoop_unique != (fab_snp_valid && fab_snp_ready && fab_snp.op == FSNP_UNIQUE)) begin
      fail("SnoopUnique event wrong");
    end
    if (events.wb_full != (int'(events.wb_lines) == WB_LINES)) begin
      fail("buffer full event wrong");
    end
  endtask

  //--------------------------------------------------------------------------
  // Drivers: new inputs after each edge
  //--------------------------------------------------------------------------

  always @(negedge clk) begin
    if (rst_n) begin
      drive_banks();
      drive_home();
    end
  end

  task automatic drive_banks();
    for (int bank = 0; bank < NB; bank++) begin
      // Request channel
      if (bank_req_taken[bank]) begin
        bank_req_valid[bank] = 1'b0;
        bank_req_taken[bank] = 0;
      end
      if (!bank_req_valid[bank] && traffic_on) begin
        offer_request(bank, 0);
      end

      // Writeback pushes
      if (wb_taken[bank]) begin
        wb_valid[bank] = 1'b0;
        wb_taken[bank] = 0;
      end
      if (!wb_valid[bank] && traffic_on && chance(wb_pct) != 0) begin
        offer_writeback(bank);
      end

      // Snoops
      ext_snoop_ready[bank] = chance(bank_snoop_ready_pct) != 0;
      if (answer_taken[bank]) begin
        answer_valid[bank] = 1'b0;
        answer_taken[bank] = 0;
        void'(bank_snoops[bank].pop_front());
      end
      if (!answer_valid[bank] && bank_snoops[bank].size() != 0 &&
          bank_snoops[bank][0].due <= cycle) begin
        offer_answer(bank);
      end

      // Stray CompAck hold, in bursts
      if (hold_left[bank] > 0) begin
        hold_left[bank]--;
      end else if (traffic_on && hold_pct != 0 && chance(hold_pct) != 0) begin
        hold_left[bank] = $urandom_range(1, 24);
      end
      stray_hold[bank] = hold_left[bank] > 0;

      // CompAcks
      if (comp_ack_taken[bank]) begin
        comp_ack_valid[bank] = 1'b0;
        comp_ack_taken[bank] = 0;
      end
      if (!comp_ack_valid[bank]) begin
        for (int mshr = 0; mshr < MSHRS; mshr++) begin
          if (read_state[bank][mshr] == R_ACK && read_ack_due[bank][mshr] <= cycle) begin
            comp_ack_valid[bank] = 1'b1;
            comp_ack[bank] = make_id(bank, mshr, 1'b0);
            comp_ack_mshr[bank] = mshr;
            read_state[bank][mshr] = R_WAIT;
            read_ack_due[bank][mshr] = 0;
            break;
          end
        end
      end
    end
  endtask

  task automatic offer_request(int bank, bit forced);
    int free_mshrs[$];
    int mshr;
    bit demand_source;
    for (int slot = 0; slot < MSHRS; slot++) begin
      if (read_state[bank][slot] == R_FREE) begin
        free_mshrs.push_back(slot);
      end
    end
    if (free_mshrs.size() == 0) begin
      return;
    end
    demand_source = aging_mode && bank >= demand_banks_from;
    if (aging_mode && !demand_source && watch_prefetch_from < 0) begin
      return;
    end
    if (!forced && !demand_source && !aging_mode && chance(req_pct) == 0) begin
      return;
    end
    mshr = free_mshrs[$urandom_range(free_mshrs.size()-1)];
    bank_req[bank].id = make_id(bank, mshr, 1'b0);
    bank_req[bank].addr = random_addr(bank);
    bank_req[bank].prefetch = 1'b0;
    read_cmo[bank][mshr] = 0;
    if (aging_mode) begin
      // Demand sources send maintenance requests, which complete quickly, and bank 0 one prefetch
      if (demand_source) begin
        bank_req[bank].op = FREQ_MAKE_INVALID;
        read_cmo[bank][mshr] = 1;
      end else begin
        bank_req[bank].op = FREQ_READ_SHARED;
        bank_req[bank].prefetch = 1'b1;
      end
    end else if (chance(cmo_pct) != 0) begin
      bank_req[bank].op = pb_fab_req_op_e'(5 + $urandom_range(2));
      read_cmo[bank][mshr] = 1;
    end else if (chance(prefetch_pct) != 0) begin
      bank_req[bank].op = FREQ_READ_SHARED;
      bank_req[bank].prefetch = 1'b1;
    end else begin
      bank_req[bank].op = (chance(50) != 0) ? FREQ_READ_SHARED : FREQ_READ_UNIQUE;
    end
    read_state[bank][mshr] = R_OFFER;
    bank_req_mshr[bank] = mshr;
    bank_req_since[bank] = cycle;
    bank_req_valid[bank] = 1'b1;
  endtask

  task automatic offer_writeback(int bank);
    int free_mshrs[$];
    int mshr;
    int pick;
    for (int slot = 0; slot < MSHRS; slot++) begin
      if (wb_state[bank][slot] == W_FREE) begin
        free_mshrs.push_back(slot);
      end
    end
    if (free_mshrs.size() == 0) begin
      return;
    end
    mshr = free_mshrs[$urandom_range(free_mshrs.size()-1)];
    pick = $urandom_range(9);
    wb_push[bank].txn = id_txn(make_id(bank, mshr, 1'b1));
    wb_push[bank].op = (pick < 5) ? FREQ_WRITEBACK : (pick < 7) ? FREQ_WRITE_CLEAN : FREQ_EVICT;
    if (streaming) begin
      wb_push[bank].op = FREQ_WRITEBACK;
    end
    wb_push[bank].addr = random_addr(bank);
    wb_push[bank].line = random_line();
    wb_state[bank][mshr] = W_OFFER;
    wb_push_mshr[bank] = mshr;
    wb_valid[bank] = 1'b1;
  endtask

  // Answer the oldest snoop: no data, data, or from a live writeback of this bank
  task automatic offer_answer(int bank);
    pb_fab_snoop_t snoop;
    int live[$];
    int pick;
    pb_snoop_src_e src;
    snoop = bank_snoops[bank][0].snoop;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      int key;
      key = int'(make_id(bank, mshr, 1'b1));
      if (wb_state[bank][mshr] == W_LIVE && wbm.exists(key) && !wbm[key].comp_queued) begin
        live.push_back(key);
      end
    end
    pick = $urandom_range(99);
    if (force_answer && bank == 0) begin
      src = force_src;
    end else if (live.size() != 0 && pick < 45) begin
      src = SNRSP_WB_BUF;
    end else if (pick < 75) begin
      src = SNRSP_DATA;
    end else begin
      src = SNRSP_NO_DATA;
    end
    answer[bank] = '0;
    answer[bank].id = snoop.id;
    answer[bank].src = src;
    answer[bank].kept_shared = (snoop.op == FSNP_SHARED) && (chance(50) != 0);
    if (src == SNRSP_DATA) begin
      answer[bank].line = random_line();
    end else if (src == SNRSP_WB_BUF) begin
      int txn;
      txn = (force_answer && bank == 0) ? force_txn : live[$urandom_range(live.size()-1)];
      answer[bank].wb_txn = id_txn(pb_fab_id_t'(txn));
      answer[bank].cancel_wb = (snoop.op == FSNP_UNIQUE);
      answer[bank].kept_shared = 1'b0;
      answer[bank].line = random_line();
      wbm[txn].refs++;
    end
    answer_valid[bank] = 1'b1;
  endtask

  task automatic drive_home();
    fab_req_ready  = chance(fab_req_ready_pct) != 0;
    fab_rsp_ready  = chance(fab_rsp_ready_pct) != 0;
    fab_dout_ready = chance(fab_dout_ready_pct) != 0;
    fab_req_taken  = 0;

    // Snoops
    if (fab_snp_taken) begin
      fab_snp_valid = 1'b0;
      fab_snp_taken = 0;
    end
    if (!fab_snp_valid && traffic_on && chance(snoop_pct) != 0) begin
      offer_snoop($urandom_range(NB - 1), pb_fab_snoop_op_e'($urandom_range(1)));
    end

    // Read data, with beats of different reads mixed
    if (fab_din_taken) begin
      fab_din_valid = 1'b0;
      fab_din_taken = 0;
    end
    if (!fab_din_valid) begin
      if (traffic_on && chance(stray_pct) != 0) begin
        queue_stray();
      end
      for (int index = 0; index < beats_q.size(); index++) begin
        int id;
        id = int'(beats_q[index].beat.id);
        if (beats_q[index].ready_cycle <= cycle && (!beats_q[index].beat.beat || beat0_sent.exists(
                id
            )) && (beats_q[index].beat.beat || !beat0_sent.exists(
                id
            ))) begin
          fab_din = beats_q[index].beat;
          fab_din_valid = 1'b1;
          if (!beats_q[index].beat.beat) begin
            beat0_sent[id] = 1;
          end
          beats_q.delete(index);
          break;
        end
      end
    end

    // Completions, held back for a writeback that a snoop answer still uses
    if (fab_comp_taken) begin
      fab_comp_in_valid = 1'b0;
      fab_comp_taken = 0;
    end
    if (!fab_comp_in_valid) begin
      for (int index = 0; index < comps_q.size(); index++) begin
        int key;
        key = int'(comps_q[index].id);
        if (comps_q[index].ready_cycle > cycle) begin
          continue;
        end
        if (!comps_q[index].stray && id_txn(
                comps_q[index].id
            ).slot == TXN_WRITEBACK && wbm.exists(
                key
            ) && (wbm[key].refs != 0 || hold_wb_comp)) begin
          continue;
        end
        fab_comp_in = '{id: comps_q[index].id};
        fab_comp_in_valid = 1'b1;
        comps_q.delete(index);
        break;
      end
    end
  endtask

  task automatic offer_snoop(int bank, pb_fab_snoop_op_e op);
    int id;
    snoop_model_t entry;
    id = $urandom_range(255);
    if (!snoop_id_free(id)) begin
      return;
    end
    fab_snp.id = pb_fab_id_t'(id);
    fab_snp.op = op;
    fab_snp.addr = random_addr(bank);
    entry.op = op;
    entry.addr = fab_snp.addr;
    entry.stage = S_OFFER;
    entry.has_data = 0;
    entry.kept_shared = 0;
    entry.line = '0;
    entry.rsp_cycle = -1;
    entry.beats = 0;
    entry.wb_txn = -1;
    snm[id] = entry;
    fab_snp_valid = 1'b1;
  endtask

  // A stray read (two beats, CompAck expected), a stray completion, or read data
  // and a completion for a real bank's idle MSHR, which the bank must receive
  task automatic queue_stray();
    int pick;
    home_beat_t entry;
    home_comp_t comp;
    pick = $urandom_range(3);
    if (pick == 0) begin
      entry.beat = '0;
      entry.beat.id = stray_id();
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        entry.beat.beat   = beat[0];
        entry.beat.data   = {8{$urandom}};
        entry.ready_cycle = cycle;
        beats_q.push_back(entry);
      end
    end else if (pick == 1) begin
      comp.id = stray_id();
      comp.ready_cycle = cycle;
      comp.stray = 1;
      comps_q.push_back(comp);
    end else begin
      int bank;
      int mshr;
      int id;
      bank = $urandom_range(NB - 1);
      mshr = $urandom_range(MSHRS - 1);
      if (read_state[bank][mshr] != R_FREE || bank_req_valid[bank] && bank_req_mshr[bank] == mshr) begin
        return;
      end
      id = int'(make_id(bank, mshr, 1'b0));
      read_state[bank][mshr] = R_HOLD;
      if (pick == 2) begin
        routed_data[id] = BEATS_PER_LINE;
        entry.beat = '0;
        entry.beat.id = pb_fab_id_t'(id);
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          entry.beat.beat   = beat[0];
          entry.ready_cycle = cycle;
          beats_q.push_back(entry);
        end
      end else begin
        routed_comp[id] = 1;
        comp.id = pb_fab_id_t'(id);
        comp.ready_cycle = cycle;
        comp.stray = 1;
        comps_q.push_back(comp);
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Phases
  //--------------------------------------------------------------------------

  task automatic set_traffic(int request, int prefetch, int cmo, int writeback, int snoop,
                             int stray, int req_ready, int rsp_ready, int dout_ready,
                             int bank_snoop_ready);
    req_pct = request;
    prefetch_pct = prefetch;
    cmo_pct = cmo;
    wb_pct = writeback;
    snoop_pct = snoop;
    stray_pct = stray;
    fab_req_ready_pct = req_ready;
    fab_rsp_ready_pct = rsp_ready;
    fab_dout_ready_pct = dout_ready;
    bank_snoop_ready_pct = bank_snoop_ready;
  endtask

  task automatic run_phase(string name, int cycles);
    $display("tb_pb_fabric_if: %s, %0d cycles (cycle %0d)", name, cycles, cycle);
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
  endtask

  // Stop new traffic and wait until every transaction has finished
  task automatic drain(string name);
    int waited;
    $display("tb_pb_fabric_if: drain after %s (cycle %0d)", name, cycle);
    traffic_on = 0;
    hold_wb_comp = 0;
    fab_req_ready_pct = 80;
    fab_rsp_ready_pct = 80;
    fab_dout_ready_pct = 80;
    bank_snoop_ready_pct = 80;
    waited = 0;
    while (!all_idle() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!all_idle()) begin
      fail($sformatf(
           "%s did not drain in %0d cycles: %0d writebacks, %0d snoops, %0d requests",
           name,
           DRAIN_LIMIT,
           wbm.size(),
           snm.size(),
           sent_req.size()
           ));
    end
    repeat (4) @(posedge clk);
    if (int'(events.wb_lines) != 0) begin
      fail($sformatf("%0d buffer lines left after %s", events.wb_lines, name));
    end
  endtask

  // Offer a snoop, a stray read beat and a stray completion during the walk
  task automatic offer_in_walk();
    offer_snoop(0, FSNP_UNIQUE);
    fab_din = '0;
    fab_din.id = stray_id();
    fab_din.beat = 1'b0;
    fab_din_valid = 1'b1;
    begin
      home_beat_t second;
      second.beat = fab_din;
      second.beat.beat = 1'b1;
      second.ready_cycle = 0;
      beats_q.push_back(second);
      beat0_sent[int'(fab_din.id)] = 1;
    end
    fab_comp_in = '{id: stray_id()};
    fab_comp_in_valid = 1'b1;
  endtask

  // Reset with traffic in flight, a walk with fabric traffic waiting, then
  // traffic in the first cycle of i_accept
  task automatic reset_block(int reset_cycles, int walk_cycles, bit busy);
    $display("tb_pb_fabric_if: reset for %0d cycles, walk %0d cycles (cycle %0d)", reset_cycles,
             walk_cycles, cycle);
    if (busy && (wbm.size() != 0 || sent_req.size() != 0 || snm.size() != 0)) begin
      cov_reset_busy++;
    end
    @(negedge clk);
    rst_n = 1'b0;
    rst_pin_n = 1'b0;
    accept = 1'b0;
    traffic_on = 0;
    clear_models();
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
    rst_pin_n = 1'b1;

    offer_in_walk();
    repeat (walk_cycles) @(negedge clk);

    // Accept, with bank traffic in the same cycle
    accept = 1'b1;
    first_accept_cycle = 1;
    traffic_on = 1;
    for (int bank = 0; bank < NB; bank++) begin
      if (!bank_req_valid[bank]) begin
        offer_request(bank, 1);
      end
      if (!wb_valid[bank]) begin
        offer_writeback(bank);
      end
    end
    @(negedge clk);
    first_accept_cycle = 0;
  endtask

  // The reset pin falls during the walk while a snoop, read data and a
  // completion wait for their readies, and the fabric, reset with the pin, drops
  // all three in the pin's first low cycle. The registered reset follows a
  // cycle later.
  task automatic pin_drop_phase();
    $display("tb_pb_fabric_if: fabric offers dropped in the first cycle of the reset pin (cycle %0d)",
             cycle);
    @(negedge clk);
    rst_n = 1'b0;
    rst_pin_n = 1'b0;
    accept = 1'b0;
    traffic_on = 0;
    clear_models();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    rst_pin_n = 1'b1;
    offer_in_walk();
    repeat (5) @(negedge clk);
    @(posedge clk);
    #1;
    rst_pin_n = 1'b0;
    clear_models();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    reset_block(2, 10, 0);
  endtask

  // A prefetch and a writeback under continuous demand from the other banks
  task automatic aging_phase();
    int start;
    $display("tb_pb_fabric_if: aging under continuous demand (cycle %0d)", cycle);
    aging_mode = 1;
    demand_banks_from = 1;
    comp_latency_max = 0;
    set_traffic(0, 0, 0, 0, 0, 0, 100, 100, 100, 100);
    traffic_on = 1;
    repeat (20) @(posedge clk);

    // Bank 0 offers one prefetch and pushes one evict
    watch_prefetch_from = cycle;
    prefetch_wait_max   = -1;
    @(negedge clk);
    offer_writeback(0);
    wb_push[0].op = FREQ_EVICT;
    watch_wb_txn = int'(pb_fab_id_t'(wb_push[0].txn));
    wb_wait_max = -1;
    start = cycle;
    while ((prefetch_wait_max < 0 || wb_wait_max < 0) && cycle - start < 20 * AGING_LIMIT) begin
      @(posedge clk);
    end
    $display(
        "tb_pb_fabric_if: prefetch waited %0d cycles, writeback %0d cycles (limit %0d, %0d sources)",
        prefetch_wait_max, wb_wait_max, AGING_LIMIT, SOURCES);
    if (prefetch_wait_max < 0 || prefetch_wait_max > AGING_LIMIT + SOURCES) begin
      fail($sformatf("prefetch served after %0d cycles", prefetch_wait_max));
    end
    if (wb_wait_max < 0 || wb_wait_max > AGING_LIMIT + SOURCES + 4) begin
      fail($sformatf("writeback served after %0d cycles", wb_wait_max));
    end
    if (prefetch_wait_max < AGING_LIMIT) begin
      fail($sformatf("prefetch passed continuous demand after %0d cycles", prefetch_wait_max));
    end
    watch_wb_txn = -1;
    aging_mode = 0;
    comp_latency_max = 30;
    drain("aging");
  endtask

  // Fill the buffer with completions held and check that pushes stall
  task automatic full_phase();
    int stalled;
    if (NB * MSHRS < WB_LINES) begin
      $display("tb_pb_fabric_if: buffer full not reachable: %0d writeback IDs for %0d lines",
               NB * MSHRS, WB_LINES);
      return;
    end
    $display("tb_pb_fabric_if: buffer full with completions held (cycle %0d)", cycle);
    hold_wb_comp = 1;
    set_traffic(0, 0, 0, 100, 0, 0, 90, 90, 90, 90);
    traffic_on = 1;
    stalled = 0;
    repeat (400) begin
      @(posedge clk);
      if (wbm.size() > WB_LINES) begin
        fail($sformatf("%0d lines held in a %0d-line buffer", wbm.size(), WB_LINES));
      end
      if (wbm.size() == WB_LINES && wb_valid != '0) begin
        stalled++;
        if ((wb_valid & wb_ready) != '0) begin
          fail("push taken while the buffer is full");
        end
      end
    end
    $display("tb_pb_fabric_if: %0d cycles with the buffer full and pushes waiting", stalled);
    if (stalled > 0) begin
      cov_full_stall++;
    end
    hold_wb_comp = 0;
    drain("buffer full");
  endtask

  // SnoopUnique and SnoopShared against a writeback that the pins hold back
  task automatic cancel_phase(pb_fab_snoop_op_e op, bit sent_first);
    int txn;
    $display("tb_pb_fabric_if: %s against a writeback %s (cycle %0d)", op.name(),
             sent_first ? "already sent" : "not yet sent", cycle);
    set_traffic(0, 0, 0, 0, 0, 0, 0, 100, 100, 100);
    traffic_on   = 0;
    hold_wb_comp = 1;

    // Block the request pins with a read unless the writeback should get out
    @(negedge clk);
    if (!sent_first) begin
      read_cmo[1%NB][0] = 0;
      bank_req[1%NB].id = make_id(1 % NB, 0, 1'b0);
      bank_req[1%NB].op = FREQ_READ_SHARED;
      bank_req[1%NB].addr = random_addr(1 % NB);
      bank_req[1%NB].prefetch = 1'b0;
      read_state[1%NB][0] = R_OFFER;
      bank_req_mshr[1%NB] = 0;
      bank_req_since[1%NB] = cycle;
      bank_req_valid[1%NB] = 1'b1;
      repeat (3) @(negedge clk);
    end else begin
      fab_req_ready_pct = 100;
    end
    offer_writeback(0);
    wb_push[0].op = FREQ_WRITEBACK;
    txn = int'(pb_fab_id_t'(wb_push[0].txn));
    repeat (6) @(negedge clk);

    // Snoop bank 0 and answer from the buffer
    force_answer = 1;
    force_src = SNRSP_WB_BUF;
    force_txn = txn;
    offer_snoop(0, op);
    repeat (30) @(negedge clk);
    force_answer = 0;
    fab_req_ready_pct = 100;
    drain("snoop against a writeback");
  endtask

  // Random traffic while the banks raise their stray holds in bursts. Read
  // data waits out each hold and every beat still reaches its bank once.
  task automatic hold_phase();
    int waits_before;
    waits_before = cov_hold_wait;
    set_traffic(50, 10, 10, 30, 20, 4, 70, 70, 70, 60);
    hold_pct = 1;
    run_phase("bank stray holds", 4000);
    hold_pct = 0;
    drain("bank stray holds");
    $display("tb_pb_fabric_if: read data waited on a stray hold in %0d cycles",
             cov_hold_wait - waits_before);
  endtask

  // Write streaming: every bank pushes WriteBacks and the fabric is always
  // ready, so data out should be busy nearly every cycle
  task automatic streaming_phase();
    int  start_beats;
    int  cycles;
    real utilization;
    cycles = 2000;
    $display("tb_pb_fabric_if: write streaming (cycle %0d)", cycle);
    set_traffic(0, 0, 0, 100, 0, 0, 100, 100, 100, 100);
    comp_latency_max = 4;
    streaming = 1;
    traffic_on = 1;
    repeat (200) @(posedge clk);
    start_beats = dout_beats;
    repeat (cycles) @(posedge clk);
    utilization = real'(dout_beats - start_beats) / real'(cycles);
    $display("tb_pb_fabric_if: data out busy in %0.1f%% of %0d cycles", 100.0 * utilization,
             cycles);
    if (utilization < 0.95) begin
      fail($sformatf("data out only %0.1f%% busy while streaming writes", 100.0 * utilization));
    end
    streaming = 0;
    comp_latency_max = 30;
    drain("write streaming");
  endtask

  initial begin
    rst_n = 1'b0;
    rst_pin_n = 1'b0;
    accept = 1'b0;
    cycle = 0;
    errors = 0;
    reset_age = 0;
    traffic_on = 0;
    first_accept_cycle = 0;
    aging_mode = 0;
    streaming = 0;
    dout_beats = 0;
    demand_banks_from = NB;
    hold_pct = 0;
    hold_wb_comp = 0;
    force_answer = 0;
    force_src = SNRSP_NO_DATA;
    force_txn = 0;
    err_expected = 0;
    err_seen = 0;
    watch_prefetch_from = -1;
    watch_wb_txn = -1;
    prefetch_wait_max = -1;
    wb_wait_max = -1;
    read_latency_max = 40;
    comp_latency_max = 30;
    cov_src = '{0, 0, 0};
    cov_cancel_unsent = 0;
    cov_cancel_sent = 0;
    cov_shared_unsent = 0;
    cov_evict_answer = 0;
    cov_stray_data = 0;
    cov_stray_comp = 0;
    cov_routed = 0;
    cov_aged_prefetch = 0;
    cov_aged_wb = 0;
    cov_full_stall = 0;
    cov_reset_busy = 0;
    cov_first_cycle = 0;
    cov_reads = 0;
    cov_writes = 0;
    cov_snoop_data = 0;
    cov_hold_wait = 0;
    clear_models();
    set_traffic(0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    fab_req_ready  = 1'b0;
    fab_rsp_ready  = 1'b0;
    fab_dout_ready = 1'b0;

    // Start from the random initial state
    repeat (3) @(posedge clk);
    reset_block(2, 10, 0);

    set_traffic(40, 15, 10, 30, 20, 2, 70, 70, 70, 60);
    run_phase("random traffic", 6000);
    set_traffic(60, 10, 10, 60, 30, 2, 30, 40, 40, 40);
    run_phase("fabric back-pressure", 4000);
    drain("random traffic");

    cancel_phase(FSNP_UNIQUE, 0);
    cancel_phase(FSNP_SHARED, 0);
    cancel_phase(FSNP_UNIQUE, 1);
    aging_phase();
    full_phase();
    streaming_phase();
    hold_phase();
    pin_drop_phase();

    set_traffic(50, 15, 10, 40, 25, 2, 60, 60, 60, 60);
    run_phase("traffic before reset", 2000);
    reset_block(3, 25, 1);
    set_traffic(50, 15, 10, 40, 25, 2, 70, 70, 70, 70);
    run_phase("traffic after reset", 4000);
    drain("traffic after reset");

    // Sum up
    $display("tb_pb_fabric_if: %0d reads, %0d writebacks with data, %0d snoop data lines",
             cov_reads, cov_writes, cov_snoop_data);
    $display("tb_pb_fabric_if: answers no data %0d, data %0d, buffer %0d", cov_src[0], cov_src[1],
             cov_src[2]);
    $display(
        "tb_pb_fabric_if: SnoopUnique cancels unsent %0d, after send %0d, SnoopShared on unsent %0d, evict answers %0d",
        cov_cancel_unsent, cov_cancel_sent, cov_shared_unsent, cov_evict_answer);
    $display(
        "tb_pb_fabric_if: stray data %0d, stray completions %0d, routed %0d, errors %0d of %0d",
        cov_stray_data, cov_stray_comp, cov_routed, err_seen, err_expected);
    $display("tb_pb_fabric_if: aged prefetches %0d, aged writebacks %0d, full stalls %0d",
             cov_aged_prefetch, cov_aged_wb, cov_full_stall);
    if (err_seen != err_expected) begin
      fail($sformatf("%0d error records for %0d stray IDs", err_seen, err_expected));
    end
    if (cov_src[0] == 0 || cov_src[1] == 0 || cov_src[2] == 0 || cov_cancel_unsent == 0 ||
        cov_cancel_sent == 0 || cov_shared_unsent == 0 || cov_stray_data == 0 ||
        cov_stray_comp == 0 || cov_routed == 0 || cov_aged_prefetch == 0 ||
        cov_aged_wb == 0 || cov_reset_busy == 0 || cov_first_cycle < 10 ||
        cov_reads < 500 || cov_writes < 200 || cov_snoop_data < 100 ||
        cov_hold_wait < 100) begin
      fail("a required scenario was not reached");
    end
    if (NB * MSHRS >= WB_LINES && cov_full_stall == 0) begin
      fail("the buffer never filled");
    end
    if (errors == 0) begin
      $display("PASS tb_pb_fabric_if");
      $finish;
    end else begin
      $display("FAIL tb_pb_fabric_if: %0d errors", errors);
      $fatal(1);
    end
  end

  // Guard against a hang
  initial begin
    #20_000_000;
    $display("FAIL tb_pb_fabric_if: timeout");
    $fatal(1);
  end

endmodule
