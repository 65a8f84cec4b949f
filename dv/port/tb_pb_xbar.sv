// Crossbar testbench

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_xbar;
  import pb_pkg::*;

  localparam int NB = NUM_BANKS;
  localparam int NC = NUM_CORES;
  localparam int NL = NUM_LANES;
  localparam int CHANNELS = 3;
  localparam int CH_FETCH = 0;
  localparam int CH_DATA = 1;
  localparam int CH_LOW = 2;
  localparam int MAX_REPORTS = 30;
  localparam int DRAIN_LIMIT = 2000;

  typedef struct packed {
    pb_bank_req_t req;
    pb_line_t     line;
  } req_item_t;

  typedef struct packed {
    pb_lane_beat_t beat;
    pb_bank_t      bank;
  } lane_item_t;

  // Clock, reset and phase controls
  logic               clk;
  logic               rst_n;
  int                 cycle;
  int                 errors;
  longint unsigned    rng_state;
  bit                 reset_seen;
  bit                 traffic_on;
  int                 request_pct;
  int                 offer_pct;
  int                 bank_ready_pct;
  int                 side_pct;
  int                 answer_pct;
  int                 lane_pct;
  int                 port_ready_pct;
  int                 focus_core;
  int                 focus_lane;

  // Core side
  logic               port_fetch_valid       [      NC];
  pb_bank_req_t       port_fetch_req         [      NC];
  logic               port_fetch_ready       [      NC];
  logic               port_data_valid        [      NC];
  pb_bank_req_t       port_data_req          [      NC];
  pb_line_t           port_data_line         [      NC];
  logic               port_data_ready        [      NC];
  logic               port_low_valid         [      NC];
  pb_bank_req_t       port_low_req           [      NC];
  pb_line_t           port_low_line          [      NC];
  logic               port_low_ready         [      NC];
  logic               port_index_valid       [      NC];
  pb_bank_req_t       port_index_req         [      NC];
  logic               port_index_ready       [      NC];
  logic               port_promote_valid     [      NC];
  pb_promote_t        port_promote           [      NC];
  logic               port_promote_ready     [      NC];
  logic               port_snoop_rsp_valid   [      NC];
  pb_bank_snoop_rsp_t port_snoop_rsp         [      NC];
  pb_bank_t           port_snoop_rsp_bank    [      NC];
  logic               port_lane_valid        [      NC] [NL];
  pb_lane_beat_t      port_lane_beat         [      NC] [NL];
  pb_bank_t           port_lane_bank         [      NC] [NL];
  logic               port_lane_ready        [      NC] [NL];

  // Bank side
  logic               fetch_valid            [      NB] [NC];
  pb_bank_req_t       fetch_req              [      NB] [NC];
  logic               fetch_ready            [      NB] [NC];
  logic               data_valid             [      NB] [NC];
  pb_bank_req_t       data_req               [      NB] [NC];
  pb_line_t           data_line              [      NB] [NC];
  logic               data_ready             [      NB] [NC];
  logic               low_valid              [      NB] [NC];
  pb_bank_req_t       low_req                [      NB] [NC];
  pb_line_t           low_line               [      NB] [NC];
  logic               low_ready              [      NB] [NC];
  logic               index_valid            [      NB];
  pb_bank_req_t       index_req              [      NB];
  logic               promote_valid          [      NB];
  pb_promote_t        promote                [      NB];
  logic               snoop_rsp_valid        [      NB] [NC];
  pb_bank_snoop_rsp_t snoop_rsp              [      NB] [NC];
  logic               lane_valid             [      NB] [NC] [NL];
  pb_lane_beat_t      lane_beat              [      NB] [NC] [NL];
  logic               lane_ready             [      NB] [NC] [NL];

  // Request models
  req_item_t          pending_q              [CHANNELS] [NC] [ $];
  bit                 offered                [CHANNELS] [NC];
  req_item_t          offer_item             [CHANNELS] [NC];
  int                 sequence_number        [CHANNELS] [NC];
  int                 sequence_taken         [CHANNELS] [NC];
  pb_bank_req_t       index_pending_q        [      NC] [ $];
  pb_promote_t        promote_pending_q      [      NC] [ $];
  bit                 index_expect           [      NB];
  pb_bank_req_t       index_expect_req       [      NB];
  bit                 promote_expect         [      NB];
  pb_promote_t        promote_expect_item    [      NB];
  int                 index_skips            [      NC];
  int                 promote_skips          [      NC];

  // Lane models
  pb_lane_beat_t      bank_lane_q            [      NB] [NC] [NL] [$];
  bit                 bank_lane_mid          [      NB] [NC] [NL];
  int                 lane_sequence          [      NB] [NC] [NL];
  lane_item_t         inflight_q             [      NC] [NL] [ $];
  bit                 out_mid                [      NC] [NL];
  pb_bank_t           out_mid_bank           [      NC] [NL];
  int                 lane_skips             [      NB] [NC] [NL];

  // Timing probes
  int                 probe_lane_take;
  int                 probe_lane_out;

  // Scenarios reached
  int                 cov_routed             [CHANNELS] [NB];
  int                 cov_log_routed;
  int                 cov_notice_routed      [      NB];
  int                 cov_fetch_victim;
  int                 cov_promote_victim;
  int                 cov_index_contention;
  int                 cov_promote_contention;
  int                 cov_lane_contention;
  int                 cov_lane_lines;
  int                 cov_snoop_rsp;
  int                 cov_reset_busy;

  pb_xbar u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_port_fetch_valid    (port_fetch_valid),
      .i_port_fetch_req      (port_fetch_req),
      .o_port_fetch_ready    (port_fetch_ready),
      .i_port_data_valid     (port_data_valid),
      .i_port_data_req       (port_data_req),
      .i_port_data_line      (port_data_line),
      .o_port_data_ready     (port_data_ready),
      .i_port_low_valid      (port_low_valid),
      .i_port_low_req        (port_low_req),
      .i_port_low_line       (port_low_line),
      .o_port_low_ready      (port_low_ready),
      .i_port_index_valid    (port_index_valid),
      .i_port_index_req      (port_index_req),
      .o_port_index_ready    (port_index_ready),
      .i_port_promote_valid  (port_promote_valid),
      .i_port_promote        (port_promote),
      .o_port_promote_ready  (port_promote_ready),
      .i_port_snoop_rsp_valid(port_snoop_rsp_valid),
      .i_port_snoop_rsp      (port_snoop_rsp),
      .i_port_snoop_rsp_bank (port_snoop_rsp_bank),
      .o_fetch_valid         (fetch_valid),
      .o_fetch_req           (fetch_req),
      .i_fetch_ready         (fetch_ready),
      .o_data_valid          (data_valid),
      .o_data_req            (data_req),
      .o_data_line           (data_line),
      .i_data_ready          (data_ready),
      .o_low_valid           (low_valid),
      .o_low_req             (low_req),
      .o_low_line            (low_line),
      .i_low_ready           (low_ready),
      .o_index_valid         (index_valid),
      .o_index_req           (index_req),
      .o_promote_valid       (promote_valid),
      .o_promote             (promote),
      .o_snoop_rsp_valid     (snoop_rsp_valid),
      .o_snoop_rsp           (snoop_rsp),
      .i_lane_valid          (lane_valid),
      .i_lane_beat           (lane_beat),
      .o_lane_ready          (lane_ready),
      .o_port_lane_valid     (port_lane_valid),
      .o_port_lane_beat      (port_lane_beat),
      .o_port_lane_bank      (port_lane_bank),
      .i_port_lane_ready     (port_lane_ready)
  );

  //--------------------------------------------------------------------------
  // Helpers
  //--------------------------------------------------------------------------

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Draw from a generator of our own, so both simulators see the same stimulus
  function automatic int unsigned draw();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int pick(int count);
    return int'(draw() % count);
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  function automatic pb_line_addr_t random_addr();
    pb_line_addr_t addr;
    addr[31:0] = draw();
    addr[LINE_ADDR_W-1:32] = (LINE_ADDR_W - 32)'(draw());
    return addr;
  endfunction

  function automatic pb_line_t random_line();
    pb_line_t line;
    for (int word = 0; word < LINE_W / 32; word++) begin
      line.data[word*32+:32] = draw();
    end
    line.poison = GRANULES_PER_LINE'(draw());
    return line;
  endfunction

  // A victim line in the bank of the given line
  function automatic pb_line_addr_t same_bank_victim(pb_line_addr_t addr);
    pb_line_addr_t victim;
    victim = random_addr();
    victim[15:0] = 16'((int'(victim[15:0]) / NB) * NB + int'(addr[15:0]) % NB);
    return victim;
  endfunction

  // Bank of a request, worked out here from the interleave rule
  function automatic int model_bank(pb_bank_req_t req);
    if (req.op == RQ_LOG_READ || req.op == RQ_LOG_WRITE) begin
      return int'(req.log_line) % NB;
    end
    return int'(req.addr[15:0]) % NB;
  endfunction

  function automatic req_item_t new_request(int channel, int core);
    req_item_t item;
    int        kind;
    item.req = '0;
    item.req.core = pb_core_t'(core);
    item.req.id = REQ_ID_W'(sequence_number[channel][core]);
    sequence_number[channel][core]++;
    item.req.addr = random_addr();
    item.line = random_line();
    case (channel)
      CH_FETCH: begin
        if (chance(30)) begin
          item.req.op = RQ_NOTICE;
        end else begin
          item.req.op = RQ_FETCH;
          item.req.demand = chance(50);
          item.req.victim_valid = chance(60);
          item.req.victim = same_bank_victim(item.req.addr);
        end
      end
      CH_DATA: begin
        item.req.op = pb_req_op_e'(int'(RQ_READ_SHARED) + pick(7));
      end
      default: begin
        kind = pick(3);
        item.req.op = pb_req_op_e'(int'(RQ_PREFETCH) + kind);
        item.req.log_line = pb_log_line_t'(draw());
        item.req.demand = chance(20);
      end
    endcase
    return item;
  endfunction

  function automatic void clear_models();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int core = 0; core < NC; core++) begin
        pending_q[channel][core].delete();
        offered[channel][core] = 0;
        sequence_taken[channel][core] = sequence_number[channel][core];
      end
    end
    for (int core = 0; core < NC; core++) begin
      index_pending_q[core].delete();
      promote_pending_q[core].delete();
      index_skips[core]   = 0;
      promote_skips[core] = 0;
      for (int lane = 0; lane < NL; lane++) begin
        inflight_q[core][lane].delete();
        out_mid[core][lane] = 0;
        for (int bank = 0; bank < NB; bank++) begin
          bank_lane_q[bank][core][lane].delete();
          bank_lane_mid[bank][core][lane] = 0;
          lane_skips[bank][core][lane] = 0;
        end
      end
    end
    for (int bank = 0; bank < NB; bank++) begin
      index_expect[bank]   = 0;
      promote_expect[bank] = 0;
    end
  endfunction

  // Queue a message of one or two beats on one lane of one bank
  function automatic void push_message(int bank, int core, int lane, int beats);
    pb_lane_beat_t beat;
    for (int index = 0; index < beats; index++) begin
      beat = '0;
      beat.kind = pb_lane_kind_e'(pick(12));
      beat.id = REQ_ID_W'(lane_sequence[bank][core][lane]);
      beat.addr = random_addr();
      beat.tracker = pb_tracker_t'(pick(TRACKERS_PER_BANK));
      beat.beat = (index == 1);
      beat.last = (index == beats - 1);
      for (int word = 0; word < BEAT_W / 32; word++) begin
        beat.data[word*32+:32] = draw();
      end
      lane_sequence[bank][core][lane]++;
      bank_lane_q[bank][core][lane].push_back(beat);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  //--------------------------------------------------------------------------
  // Monitor
  //--------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (!reset_seen) begin
        reset_seen = 1;
        clear_models();
      end else begin
        check_quiet();
      end
    end else begin
      reset_seen = 0;
      follow_channels();
      follow_index_promote();
      follow_snoop_rsp();
      follow_lanes();
    end
  end

  task automatic check_quiet();
    for (int bank = 0; bank < NB; bank++) begin
      if (index_valid[bank] || promote_valid[bank]) begin
        fail($sformatf("bank %0d index or promotion output in reset", bank));
      end
    end
    for (int core = 0; core < NC; core++) begin
      for (int lane = 0; lane < NL; lane++) begin
        if (port_lane_valid[core][lane]) begin
          fail($sformatf("core %0d lane %0d output in reset", core, lane));
        end
      end
    end
  endtask

  // A request reaches exactly the queue of its bank in the cycle it is offered
  task automatic follow_channels();
    logic         valid_at;
    logic         ready_at;
    logic         core_ready;
    pb_bank_req_t req_at;
    pb_line_t     line_at;
    req_item_t    item;
    int           target;

    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int core = 0; core < NC; core++) begin
        item = offer_item[channel][core];
        target = offered[channel][core] ? model_bank(item.req) : -1;
        core_ready = (channel == CH_FETCH) ? port_fetch_ready[core] :
            (channel == CH_DATA) ? port_data_ready[core] : port_low_ready[core];
        for (int bank = 0; bank < NB; bank++) begin
          case (channel)
            CH_FETCH: begin
              valid_at = fetch_valid[bank][core];
              ready_at = fetch_ready[bank][core];
              req_at   = fetch_req[bank][core];
              line_at  = item.line;
            end
            CH_DATA: begin
              valid_at = data_valid[bank][core];
              ready_at = data_ready[bank][core];
              req_at   = data_req[bank][core];
              line_at  = data_line[bank][core];
            end
            default: begin
              valid_at = low_valid[bank][core];
              ready_at = low_ready[bank][core];
              req_at   = low_req[bank][core];
              line_at  = low_line[bank][core];
            end
          endcase
          if (valid_at != (bank == target)) begin
            fail($sformatf(
                 "channel %0d core %0d: valid %0b at bank %0d, request for bank %0d",
                 channel,
                 core,
                 valid_at,
                 bank,
                 target
                 ));
          end
          if (bank == target) begin
            if (req_at != item.req || line_at != item.line) begin
              fail($sformatf(
                   "channel %0d core %0d: request %0d changed on its way to bank %0d",
                   channel,
                   core,
                   item.req.id,
                   bank
                   ));
            end
            if (core_ready != ready_at) begin
              fail($sformatf(
                   "channel %0d core %0d: ready %0b, bank %0d ready %0b",
                   channel,
                   core,
                   core_ready,
                   bank,
                   ready_at
                   ));
            end
            if (ready_at) begin
              cov_routed[channel][bank]++;
              if (channel == CH_FETCH && req_at.op == RQ_NOTICE) begin
                cov_notice_routed[bank]++;
              end
              if (channel == CH_FETCH && req_at.victim_valid) begin
                cov_fetch_victim++;
              end

              // Requests of one core and channel arrive in the order sent
              if (req_at.id != REQ_ID_W'(sequence_taken[channel][core])) begin
                fail($sformatf(
                     "channel %0d core %0d: request %0d arrived, %0d was next",
                     channel,
                     core,
                     req_at.id,
                     REQ_ID_W'(sequence_taken[channel][core])
                     ));
              end
              sequence_taken[channel][core]++;
              if (channel == CH_LOW && item.req.op != RQ_PREFETCH && model_bank(
                      item.req
                  ) != int'(item.req.addr[15:0]) % NB) begin
                cov_log_routed++;
              end
              void'(pending_q[channel][core].pop_front());
              offered[channel][core] = 0;
            end
          end
        end
      end
    end
  endtask

  // Index updates and promotions: one per bank a cycle, registered, round robin
  task automatic follow_index_promote();
    int bank;
    int taken_index[NB];
    int taken_promote[NB];
    int waiting_index[NB];
    int waiting_promote[NB];

    for (bank = 0; bank < NB; bank++) begin
      if (index_valid[bank] != index_expect[bank] ||
          (index_expect[bank] && index_req[bank] != index_expect_req[bank])) begin
        fail($sformatf(
             "bank %0d index update %0b, expected %0b", bank, index_valid[bank], index_expect[bank]
             ));
      end
      if (promote_valid[bank] != promote_expect[bank] ||
          (promote_expect[bank] && promote[bank] != promote_expect_item[bank])) begin
        fail($sformatf(
             "bank %0d promotion %0b, expected %0b", bank, promote_valid[bank], promote_expect[bank]
             ));
      end
      index_expect[bank] = 0;
      promote_expect[bank] = 0;
      taken_index[bank] = 0;
      taken_promote[bank] = 0;
      waiting_index[bank] = 0;
      waiting_promote[bank] = 0;
    end

    for (int core = 0; core < NC; core++) begin
      if (port_index_valid[core]) begin
        bank = int'(port_index_req[core].addr[15:0]) % NB;
        waiting_index[bank]++;
        if (port_index_ready[core]) begin
          taken_index[bank]++;
          index_expect[bank] = 1;
          index_expect_req[bank] = port_index_req[core];
          void'(index_pending_q[core].pop_front());
        end
      end else if (port_index_ready[core]) begin
        fail($sformatf("core %0d index update taken without an offer", core));
      end
      if (port_promote_valid[core]) begin
        bank = int'(port_promote[core].addr[15:0]) % NB;
        waiting_promote[bank]++;
        if (port_promote_ready[core]) begin
          taken_promote[bank]++;
          if (port_promote[core].victim_valid) begin
            cov_promote_victim++;
          end
          promote_expect[bank] = 1;
          promote_expect_item[bank] = port_promote[core];
          void'(promote_pending_q[core].pop_front());
        end
      end else if (port_promote_ready[core]) begin
        fail($sformatf("core %0d promotion taken without an offer", core));
      end
    end

    // One taken per bank when any waits, and no core passed over NUM_CORES times
    for (bank = 0; bank < NB; bank++) begin
      if (taken_index[bank] != ((waiting_index[bank] > 0) ? 1 : 0) ||
          taken_promote[bank] != ((waiting_promote[bank] > 0) ? 1 : 0)) begin
        fail($sformatf(
             "bank %0d took %0d index updates and %0d promotions",
             bank,
             taken_index[bank],
             taken_promote[bank]
             ));
      end
      if (waiting_index[bank] > 1) begin
        cov_index_contention++;
      end
      if (waiting_promote[bank] > 1) begin
        cov_promote_contention++;
      end
    end
    for (int core = 0; core < NC; core++) begin
      if (port_index_valid[core] && !port_index_ready[core]) begin
        index_skips[core]++;
        if (index_skips[core] >= NC) begin
          fail($sformatf("core %0d index update passed over %0d times", core, index_skips[core]));
        end
      end else begin
        index_skips[core] = 0;
      end
      if (port_promote_valid[core] && !port_promote_ready[core]) begin
        promote_skips[core]++;
        if (promote_skips[core] >= NC) begin
          fail($sformatf("core %0d promotion passed over %0d times", core, promote_skips[core]));
        end
      end else begin
        promote_skips[core] = 0;
      end
    end
  endtask

  task automatic follow_snoop_rsp();
    int target;
    for (int core = 0; core < NC; core++) begin
      target = port_snoop_rsp_valid[core] ? int'(port_snoop_rsp_bank[core]) : -1;
      for (int bank = 0; bank < NB; bank++) begin
        if (snoop_rsp_valid[bank][core] != (bank == target)) begin
          fail($sformatf(
               "core %0d snoop answer valid %0b at bank %0d, named bank %0d",
               core,
               snoop_rsp_valid[bank][core],
               bank,
               target
               ));
        end
        if (bank == target) begin
          cov_snoop_rsp++;
          if (snoop_rsp[bank][core] != port_snoop_rsp[core]) begin
            fail($sformatf("core %0d snoop answer changed on its way to bank %0d", core, bank));
          end
        end
      end
    end
  endtask

  // Lanes: one register stage, bank order kept, lines whole, round robin
  task automatic follow_lanes();
    lane_item_t expected;
    int         takes;
    int         offers;
    int         winner;

    for (int core = 0; core < NC; core++) begin
      for (int lane = 0; lane < NL; lane++) begin
        // The register shows what it took, and the port takes it in order
        if (port_lane_valid[core][lane] != (inflight_q[core][lane].size() > 0)) begin
          fail($sformatf(
               "core %0d lane %0d: output valid %0b with %0d beats taken",
               core,
               lane,
               port_lane_valid[core][lane],
               inflight_q[core][lane].size()
               ));
        end
        if (port_lane_valid[core][lane] && inflight_q[core][lane].size() > 0) begin
          expected = inflight_q[core][lane][0];
          if (port_lane_beat[core][lane] != expected.beat ||
              port_lane_bank[core][lane] != expected.bank) begin
            fail($sformatf(
                 "core %0d lane %0d: beat %0d of bank %0d, expected %0d of bank %0d",
                 core,
                 lane,
                 port_lane_beat[core][lane].id,
                 port_lane_bank[core][lane],
                 expected.beat.id,
                 expected.bank
                 ));
          end
          if (port_lane_ready[core][lane]) begin
            void'(inflight_q[core][lane].pop_front());
            if (out_mid[core][lane] && expected.bank != out_mid_bank[core][lane]) begin
              fail($sformatf(
                   "core %0d lane %0d: line of bank %0d split by bank %0d",
                   core,
                   lane,
                   out_mid_bank[core][lane],
                   expected.bank
                   ));
            end
            out_mid[core][lane] = !expected.beat.last;
            out_mid_bank[core][lane] = expected.bank;
            if (probe_lane_out == -2) begin
              probe_lane_out = cycle;
            end
          end
        end

        // At most one bank taken, and one taken whenever there is room
        takes  = 0;
        offers = 0;
        winner = -1;
        for (int bank = 0; bank < NB; bank++) begin
          if (lane_valid[bank][core][lane]) begin
            offers++;
          end
          if (lane_ready[bank][core][lane]) begin
            if (!lane_valid[bank][core][lane]) begin
              fail($sformatf("bank %0d core %0d lane %0d taken without an offer", bank, core, lane
                   ));
            end
            takes++;
            winner = bank;
          end
        end
        if (takes > 1) begin
          fail($sformatf("core %0d lane %0d: %0d banks taken in one cycle", core, lane, takes));
        end
        if (offers > 0 && takes == 0 && (!port_lane_valid[core][lane] ||
                                         port_lane_ready[core][lane])) begin
          fail($sformatf(
               "core %0d lane %0d: room and %0d offers but nothing taken", core, lane, offers));
        end
        if (offers > 1) begin
          cov_lane_contention++;
        end

        // Round robin between message starts
        if (winner >= 0 && !bank_lane_mid[winner][core][lane]) begin
          for (int bank = 0; bank < NB; bank++) begin
            if (bank == winner) begin
              lane_skips[bank][core][lane] = 0;
            end else if (lane_valid[bank][core][lane]) begin
              lane_skips[bank][core][lane]++;
              if (lane_skips[bank][core][lane] >= NB) begin
                fail($sformatf(
                     "bank %0d passed over %0d times on core %0d lane %0d",
                     bank,
                     lane_skips[bank][core][lane],
                     core,
                     lane
                     ));
              end
            end
          end
        end

        // Follow the beat taken into the register
        if (winner >= 0) begin
          expected.beat = bank_lane_q[winner][core][lane].pop_front();
          expected.bank = pb_bank_t'(winner);
          if (expected.beat != lane_beat[winner][core][lane]) begin
            fail("testbench lane queue out of step");
          end
          bank_lane_mid[winner][core][lane] = !expected.beat.last;
          if (expected.beat.last && expected.beat.beat) begin
            cov_lane_lines++;
          end
          inflight_q[core][lane].push_back(expected);
          if (inflight_q[core][lane].size() > 1) begin
            fail($sformatf(
                 "core %0d lane %0d holds %0d beats", core, lane, inflight_q[core][lane].size()));
          end
          if (probe_lane_take == -2) begin
            probe_lane_take = cycle;
            probe_lane_out  = -2;
          end
        end
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Drivers
  //--------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n) begin
      drive_idle();
    end else begin
      drive_requests();
      drive_side_channels();
      drive_lanes();
    end
  end

  task automatic drive_idle();
    for (int core = 0; core < NC; core++) begin
      port_fetch_valid[core] = 0;
      port_data_valid[core] = 0;
      port_low_valid[core] = 0;
      port_index_valid[core] = 0;
      port_promote_valid[core] = 0;
      port_snoop_rsp_valid[core] = 0;
      for (int lane = 0; lane < NL; lane++) begin
        port_lane_ready[core][lane] = chance(50);
      end
    end
    for (int bank = 0; bank < NB; bank++) begin
      for (int core = 0; core < NC; core++) begin
        fetch_ready[bank][core] = chance(50);
        data_ready[bank][core]  = chance(50);
        low_ready[bank][core]   = chance(50);
        for (int lane = 0; lane < NL; lane++) begin
          lane_valid[bank][core][lane] = 0;
        end
      end
    end
  endtask

  task automatic drive_requests();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int core = 0; core < NC; core++) begin
        if (traffic_on && chance(request_pct) && pending_q[channel][core].size() < 8) begin
          pending_q[channel][core].push_back(new_request(channel, core));
        end

        // An offer stays until it is taken
        if (!offered[channel][core] && pending_q[channel][core].size() > 0 && chance(
                offer_pct
            )) begin
          offered[channel][core] = 1;
          offer_item[channel][core] = pending_q[channel][core][0];
        end
      end
    end
    for (int core = 0; core < NC; core++) begin
      port_fetch_valid[core] = offered[CH_FETCH][core];
      port_fetch_req[core] = offer_item[CH_FETCH][core].req;
      port_data_valid[core] = offered[CH_DATA][core];
      port_data_req[core] = offer_item[CH_DATA][core].req;
      port_data_line[core] = offer_item[CH_DATA][core].line;
      port_low_valid[core] = offered[CH_LOW][core];
      port_low_req[core] = offer_item[CH_LOW][core].req;
      port_low_line[core] = offer_item[CH_LOW][core].line;
    end
    for (int bank = 0; bank < NB; bank++) begin
      for (int core = 0; core < NC; core++) begin
        fetch_ready[bank][core] = chance(bank_ready_pct);
        data_ready[bank][core]  = chance(bank_ready_pct);
        low_ready[bank][core]   = chance(bank_ready_pct);
      end
    end
  endtask

  task automatic drive_side_channels();
    pb_bank_req_t update;
    pb_promote_t  raise;
    for (int core = 0; core < NC; core++) begin
      if (traffic_on && chance(side_pct) && index_pending_q[core].size() < 4) begin
        update = '0;
        update.core = pb_core_t'(core);
        update.op = RQ_INDEX_UPDATE;
        update.addr = random_addr();
        update.idx_ptr = pb_idx_ptr_t'(draw());
        index_pending_q[core].push_back(update);
      end
      if (traffic_on && chance(side_pct) && promote_pending_q[core].size() < 4) begin
        raise.core = pb_core_t'(core);
        raise.addr = random_addr();
        raise.victim_valid = chance(60);
        raise.victim = same_bank_victim(raise.addr);
        promote_pending_q[core].push_back(raise);
      end
      port_index_valid[core] = index_pending_q[core].size() > 0;
      if (port_index_valid[core]) begin
        port_index_req[core] = index_pending_q[core][0];
      end
      port_promote_valid[core] = promote_pending_q[core].size() > 0;
      if (port_promote_valid[core]) begin
        port_promote[core] = promote_pending_q[core][0];
      end

      // Snoop answers are never held
      port_snoop_rsp_valid[core] = traffic_on && chance(answer_pct);
      port_snoop_rsp[core].core = pb_core_t'(core);
      port_snoop_rsp[core].tracker = pb_tracker_t'(pick(TRACKERS_PER_BANK));
      port_snoop_rsp[core].kind = pb_snoop_kind_e'(pick(3));
      port_snoop_rsp[core].has_data = chance(50);
      port_snoop_rsp[core].line = random_line();
      port_snoop_rsp_bank[core] = pb_bank_t'(pick(NB));
    end
  endtask

  task automatic drive_lanes();
    int core;
    int lane;
    for (core = 0; core < NC; core++) begin
      for (lane = 0; lane < NL; lane++) begin
        port_lane_ready[core][lane] = chance(port_ready_pct);
      end
    end

    // New messages, often aimed at one lane of one core from several banks
    for (int bank = 0; bank < NB; bank++) begin
      if (traffic_on && chance(lane_pct)) begin
        core = (focus_core >= 0 && chance(60)) ? focus_core : pick(NC);
        lane = (focus_lane >= 0 && chance(60)) ? focus_lane : pick(NL);
        if (bank_lane_q[bank][core][lane].size() < 8) begin
          push_message(bank, core, lane, chance(60) ? 2 : 1);
        end
      end
    end

    // Offer the head of each bank lane, the second beat of a line at once
    for (int bank = 0; bank < NB; bank++) begin
      for (core = 0; core < NC; core++) begin
        for (lane = 0; lane < NL; lane++) begin
          lane_valid[bank][core][lane] = bank_lane_q[bank][core][lane].size() > 0 &&
              (bank_lane_mid[bank][core][lane] || lane_valid[bank][core][lane] || chance(70));
          if (lane_valid[bank][core][lane]) begin
            lane_beat[bank][core][lane] = bank_lane_q[bank][core][lane][0];
          end
        end
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Phases
  //--------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic set_knobs(int level);
    request_pct = level;
    offer_pct = 80;
    bank_ready_pct = 70;
    side_pct = level / 2;
    answer_pct = level / 2;
    lane_pct = level;
    port_ready_pct = 70;
    focus_core = -1;
    focus_lane = -1;
  endtask

  function automatic int busy();
    int count;
    count = 0;
    for (int core = 0; core < NC; core++) begin
      count += index_pending_q[core].size() + promote_pending_q[core].size();
      for (int channel = 0; channel < CHANNELS; channel++) begin
        count += pending_q[channel][core].size();
      end
      for (int lane = 0; lane < NL; lane++) begin
        count += inflight_q[core][lane].size();
        for (int bank = 0; bank < NB; bank++) begin
          count += bank_lane_q[bank][core][lane].size();
        end
      end
    end
    return count;
  endfunction

  task automatic drain(string phase);
    int waited;
    traffic_on = 0;
    bank_ready_pct = 100;
    port_ready_pct = 100;
    offer_pct = 100;
    waited = 0;
    while (waited < DRAIN_LIMIT && busy() > 0) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(4);
    if (busy() > 0) begin
      fail($sformatf("%s: %0d items did not drain", phase, busy()));
    end
    $display("cycle %0d: %s drained", cycle, phase);
  endtask

  task automatic reset_block(int cycles);
    wait_cycles(1);
    rst_n = 0;
    wait_cycles(cycles);
    rst_n = 1;
  endtask

  // A lane beat offered to an idle crossbar is at the core port one cycle later
  task automatic phase_timing();
    $display("cycle %0d: phase timing", cycle);
    set_knobs(0);
    port_ready_pct  = 100;
    probe_lane_take = -2;
    push_message(NB - 1, NC - 1, int'(LANE_FETCH), 2);
    wait_cycles(6);
    if (probe_lane_out != probe_lane_take + 1) begin
      fail($sformatf(
           "lane beat taken in cycle %0d reached the port in cycle %0d",
           probe_lane_take,
           probe_lane_out
           ));
    end
    $display("  lane beat at the core port %0d cycle after the bank offered it",
             probe_lane_out - probe_lane_take);
    probe_lane_take = -1;
    drain("timing");
  endtask

  task automatic phase_random(string name, int cycles, int level, int core, int lane);
    $display("cycle %0d: phase %s", cycle, name);
    set_knobs(level);
    focus_core = core;
    focus_lane = lane;
    traffic_on = 1;
    for (int step = 0; step < cycles; step += 100) begin
      bank_ready_pct = 30 + pick(71);
      port_ready_pct = 30 + pick(71);
      wait_cycles(100);
    end
    drain(name);
  endtask

  task automatic phase_reset_mid_traffic();
    $display("cycle %0d: phase reset in mid-traffic", cycle);
    set_knobs(70);
    traffic_on = 1;
    wait_cycles(100 + pick(100));
    if (busy() > 0) begin
      cov_reset_busy++;
    end
    reset_block(2 + pick(4));
    phase_random("traffic after reset", 2000, 60, -1, -1);
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("pb_ram_seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(draw());
    $display("tb_pb_xbar: seed %0d, %0d banks, %0d cores", seed, NB, NC);

    rst_n = 0;
    reset_seen = 0;
    traffic_on = 0;
    probe_lane_take = -1;
    probe_lane_out = -1;
    cov_log_routed = 0;
    cov_fetch_victim = 0;
    cov_promote_victim = 0;
    cov_index_contention = 0;
    cov_promote_contention = 0;
    cov_lane_contention = 0;
    cov_lane_lines = 0;
    cov_snoop_rsp = 0;
    cov_reset_busy = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int bank = 0; bank < NB; bank++) begin
        cov_routed[channel][bank] = 0;
        cov_notice_routed[bank] = 0;
      end
      for (int core = 0; core < NC; core++) begin
        sequence_number[channel][core] = 0;
        sequence_taken[channel][core] = 0;
        offer_item[channel][core] = '0;
      end
    end
    for (int bank = 0; bank < NB; bank++) begin
      for (int core = 0; core < NC; core++) begin
        for (int lane = 0; lane < NL; lane++) begin
          lane_sequence[bank][core][lane] = 0;
        end
      end
    end
    clear_models();
    set_knobs(0);
    drive_idle();
    wait_cycles(4);
    rst_n = 1;
    wait_cycles(2);

    phase_timing();
    phase_random("routing", 5000, 40, -1, -1);
    phase_random("lane contention", 4000, 60, 1, int'(LANE_FETCH));
    phase_random("heavy traffic", 4000, 90, -1, -1);
    phase_reset_mid_traffic();

    $display("cycle %0d: %0d lane contentions, %0d whole lines, %0d log requests routed by line",
             cycle, cov_lane_contention, cov_lane_lines, cov_log_routed);
    $display("cycle %0d: %0d index and %0d promotion contentions, %0d snoop answers", cycle,
             cov_index_contention, cov_promote_contention, cov_snoop_rsp);
    $display("cycle %0d: %0d fetches and %0d promotions with victims", cycle, cov_fetch_victim,
             cov_promote_victim);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int bank = 0; bank < NB; bank++) begin
        if (cov_routed[channel][bank] == 0) begin
          fail($sformatf("channel %0d never reached bank %0d", channel, bank));
        end
      end
    end
    for (int bank = 0; bank < NB; bank++) begin
      if (cov_notice_routed[bank] == 0) begin
        fail($sformatf("no notice reached bank %0d", bank));
      end
    end
    if (cov_lane_contention < 100 || cov_lane_lines < 100 || cov_log_routed == 0 ||
        cov_index_contention == 0 || cov_promote_contention == 0 || cov_snoop_rsp < 100 ||
        cov_reset_busy == 0 || cov_fetch_victim < 100 || cov_promote_victim < 50) begin
      fail("a required scenario was not reached");
    end
    if (errors == 0) begin
      $display("PASS tb_pb_xbar");
      $finish;
    end else begin
      $display("FAIL tb_pb_xbar: %0d errors", errors);
      $fatal(1);
    end
  end

  // Guard against a hang
  initial begin
    #5_000_000;
    $display("FAIL tb_pb_xbar: timeout");
    $fatal(1);
  end

endmodule
