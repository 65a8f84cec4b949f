// Maintenance engine

module pb_maint
  import pb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commands and status
    input  logic             i_cmd_valid,
    input  pb_maint_cmd_t    i_cmd,
    output pb_maint_status_t o_status,
    output logic             o_init_done,

    // Walker queues of the banks
    output logic         [NUM_BANKS-1:0] o_walk_valid,
    input  logic         [NUM_BANKS-1:0] i_walk_ready,
    output pb_walk_req_t                 o_walk          [NUM_BANKS],
    input  logic         [NUM_BANKS-1:0] i_walk_rsp_valid,
    input  pb_walk_rsp_t                 i_walk_rsp      [NUM_BANKS],
    input  logic         [NUM_BANKS-1:0] i_walk_wb_live,
    output logic                         o_wb_collect
);

  // Operations a bank may hold, sent or waiting to be sent again
  localparam int WALK_CREDITS = 8;
  localparam int CREDIT_W = $clog2(WALK_CREDITS + 1);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  // Skip the first drain cycle. A write-back that joins in the last cycle of o_wb_collect shows at
  // the engine two cycles later, through the bank's tracked register and its level register.
  localparam int DRAIN_WAIT_CYCLES = 1;
  localparam int DRAIN_WAIT_W = $clog2(DRAIN_WAIT_CYCLES + 1);
  localparam int LOG_WAYS_W = $clog2(LOG_WAYS_MAX + 1);
  localparam pb_set_t LAST_SET = pb_set_t'(SETS_PER_BANK - 1);
  localparam pb_way_t LAST_WAY = pb_way_t'(NUM_WAYS - 1);
  localparam logic [LOG_WAYS_W-1:0] MAX_LOG_WAYS = LOG_WAYS_W'(LOG_WAYS_MAX);

  typedef enum logic [2:0] {
    ST_INIT,
    ST_IDLE,
    ST_SETTLE,
    ST_WALK,
    ST_DRAIN,
    ST_CLOSE
  } state_e;

  typedef struct packed {
    pb_set_t set;
    pb_way_t way;
  } retry_t;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [DRAIN_WAIT_W-1:0] drain_wait_t;

  // Engine state
  state_e                       state_nxt;
  state_e                       state_r;
  logic                         init_done_nxt;
  logic                         init_done_r;
  logic                         done_nxt;
  logic                         done_r;
  logic                         error_nxt;
  logic                         error_r;
  logic                         error_seen_nxt;
  logic                         error_seen_r;
  logic        [LOG_WAYS_W-1:0] log_ways_nxt;
  logic        [LOG_WAYS_W-1:0] log_ways_r;
  logic                         log_pending_nxt;
  logic                         log_pending_r;
  logic        [  SETTLE_W-1:0] settle_nxt;
  logic        [  SETTLE_W-1:0] settle_r;
  drain_wait_t                  drain_wait_nxt;
  drain_wait_t                  drain_wait_r;
  logic                         collect_nxt;
  logic                         collect_r;
  logic                         busy;
  logic                         cmd_take;
  logic                         cmd_refused;
  logic                         walk_start;
  logic                         all_idle;
  logic                         any_error;
  logic                         any_wb_live;

  // Walk description, shared by all banks
  pb_walk_op_e                  walk_op_nxt;
  pb_walk_op_e                  walk_op_r;
  logic                         walk_sweep_nxt;
  logic                         walk_sweep_r;
  logic                         walk_single_nxt;
  logic                         walk_single_r;
  logic                         walk_grow_nxt;
  logic                         walk_grow_r;
  logic        [ NUM_BANKS-1:0] walk_banks_nxt;
  logic        [ NUM_BANKS-1:0] walk_banks_r;
  pb_set_t                      walk_set_nxt;
  pb_set_t                      walk_set_r;
  pb_way_t                      walk_way_nxt;
  pb_way_t                      walk_way_r;

  // Per-bank results
  logic        [ NUM_BANKS-1:0] bank_idle;
  logic        [ NUM_BANKS-1:0] bank_error;

  assign cmd_take = i_cmd_valid && (state_r == ST_IDLE);
  assign walk_start = (state_r == ST_SETTLE) && (settle_r == '0);
  assign all_idle = &bank_idle;
  assign any_error = |bank_error;
  assign any_wb_live = |i_walk_wb_live;
  assign busy = (state_r == ST_SETTLE) || (state_r == ST_WALK) || (state_r == ST_DRAIN) ||
      (state_r == ST_CLOSE);

  // Decode a command and step the engine
  always_comb begin
    state_nxt       = state_r;
    init_done_nxt   = init_done_r;
    done_nxt        = 1'b0;
    error_nxt       = 1'b0;
    error_seen_nxt  = error_seen_r;
    log_ways_nxt    = log_ways_r;
    log_pending_nxt = log_pending_r;
    settle_nxt      = settle_r;
    drain_wait_nxt  = drain_wait_r;
    walk_op_nxt     = walk_op_r;
    walk_sweep_nxt  = walk_sweep_r;
    walk_single_nxt = walk_single_r;
    walk_grow_nxt   = walk_grow_r;
    walk_banks_nxt  = walk_banks_r;
    walk_set_nxt    = walk_set_r;
    walk_way_nxt    = walk_way_r;
    cmd_refused     = 1'b0;

    case (state_r)
      ST_INIT: begin
        if (all_idle) begin
          init_done_nxt = 1'b1;
          state_nxt = ST_IDLE;
        end
      end

      ST_IDLE: begin
        if (cmd_take) begin
          error_seen_nxt = 1'b0;
          settle_nxt = '0;
          walk_op_nxt = WALK_FLUSH;
          walk_sweep_nxt = 1'b0;
          walk_single_nxt = 1'b0;
          walk_grow_nxt = 1'b0;
          walk_banks_nxt = '1;
          walk_set_nxt = '0;
          walk_way_nxt = '0;
          state_nxt = ST_SETTLE;

          case (i_cmd.op)
            MAINT_FLUSH_ALL: begin
              walk_sweep_nxt = 1'b1;
            end

            MAINT_FLUSH_SET_WAY: begin
              walk_single_nxt = 1'b1;
              for (int index = 0; index < NUM_BANKS; index++) begin
                walk_banks_nxt[index] = (i_cmd.bank == pb_bank_t'(index));
              end
              walk_set_nxt = i_cmd.set;
              walk_way_nxt = i_cmd.way;
            end

            MAINT_GROW_LOG: begin
              cmd_refused = (log_ways_r == MAX_LOG_WAYS);
              log_pending_nxt = !cmd_refused;
              settle_nxt = SETTLE_W'(SETTLE_CYCLES);
              walk_op_nxt = WALK_FLUSH_WAY;
              walk_grow_nxt = 1'b1;
              walk_way_nxt = LAST_WAY - pb_way_t'(log_ways_r);
            end

            MAINT_SHRINK_LOG: begin
              cmd_refused = (log_ways_r == '0);
              if (!cmd_refused) begin
                log_ways_nxt = log_ways_r - 1'b1;
              end
              state_nxt = ST_CLOSE;
            end

            MAINT_NONE: cmd_refused = 1'b1;
            default: cmd_refused = 1'b1;
          endcase

          // End a command the engine cannot run with an error
          if (cmd_refused) begin
            error_seen_nxt = 1'b1;
            state_nxt = ST_CLOSE;
          end
        end
      end

      // Hold the first flush of a grow back for a few cycles, because a bank may register
      // log_pending before its allocation sees it, and a fill decided without it must be
      // holding its way by the time the flush of that set is decided.
      ST_SETTLE: begin
        if (settle_r != '0) begin
          settle_nxt = settle_r - 1'b1;
        end else begin
          state_nxt = ST_WALK;
        end
      end

      // Leave the walk once every answer is in
      ST_WALK: begin
        error_seen_nxt = error_seen_r || any_error;
        if (all_idle) begin
          drain_wait_nxt = drain_wait_t'(DRAIN_WAIT_CYCLES);
          state_nxt = ST_DRAIN;
        end
      end

      // Wait until the fabric has completed every write-back the banks show. A flushed line
      // shows from the cycle after its answer, before the answer reaches the credit count, and
      // the write-backs collected during the walk show once the wait is over.
      ST_DRAIN: begin
        if (drain_wait_r != '0) begin
          drain_wait_nxt = drain_wait_r - 1'b1;
        end else if (!any_wb_live) begin
          if (walk_grow_r) begin
            log_ways_nxt = log_ways_r + 1'b1;
            log_pending_nxt = 1'b0;
          end
          state_nxt = ST_CLOSE;
        end
      end

      ST_CLOSE: begin
        done_nxt  = 1'b1;
        error_nxt = error_seen_r;
        state_nxt = ST_IDLE;
      end

      default: begin
        state_nxt = ST_INIT;
      end
    endcase
  end

  // Collect the banks' write-backs during the walk of a flushing command
  assign collect_nxt = (state_nxt == ST_SETTLE) || (state_nxt == ST_WALK);

  // Update the engine registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_INIT;
      init_done_r   <= 1'b0;
      done_r        <= 1'b0;
      error_r       <= 1'b0;
      error_seen_r  <= 1'b0;
      log_ways_r    <= '0;
      log_pending_r <= 1'b0;
      settle_r      <= '0;
      drain_wait_r  <= '0;
      collect_r     <= 1'b0;
      walk_op_r     <= WALK_INIT;
      walk_sweep_r  <= 1'b0;
      walk_single_r <= 1'b0;
      walk_grow_r   <= 1'b0;
      walk_banks_r  <= '1;
      walk_set_r    <= '0;
      walk_way_r    <= '0;
    end else begin
      state_r       <= state_nxt;
      init_done_r   <= init_done_nxt;
      done_r        <= done_nxt;
      error_r       <= error_nxt;
      error_seen_r  <= error_seen_nxt;
      log_ways_r    <= log_ways_nxt;
      log_pending_r <= log_pending_nxt;
      settle_r      <= settle_nxt;
      drain_wait_r  <= drain_wait_nxt;
      collect_r     <= collect_nxt;
      walk_op_r     <= walk_op_nxt;
      walk_sweep_r  <= walk_sweep_nxt;
      walk_single_r <= walk_single_nxt;
      walk_grow_r   <= walk_grow_nxt;
      walk_banks_r  <= walk_banks_nxt;
      walk_set_r    <= walk_set_nxt;
      walk_way_r    <= walk_way_nxt;
    end
  end

  // Drive the status
  always_comb begin
    o_status             = '0;
    o_status.init_done   = init_done_r;
    o_status.busy        = busy;
    o_status.done        = done_r;
    o_status.error       = error_r;
    o_status.log_ways    = log_ways_r;
    o_status.log_pending = log_pending_r;
  end

  assign o_init_done  = init_done_r;
  assign o_wb_collect = collect_r;

  // Per-bank walkers
`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;
`endif


  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic                           seq_active_nxt;
    logic                           seq_active_r;
    pb_set_t                        seq_set_nxt;
    pb_set_t                        seq_set_r;
    pb_way_t                        seq_way_nxt;
    pb_way_t                        seq_way_r;
    credit_t                        used_nxt;
    credit_t                        used_r;
    credit_t                        sent_nxt;
    credit_t                        sent_r;
    logic                           rsp_valid_r;
    pb_walk_rsp_t                   rsp_r;
    logic                           rsp_final;
    logic                           rsp_retry;
    logic                           fresh_push;
    logic                           retry_push;
    logic                           out_push;
    pb_walk_req_t                   out_wdata;
    logic                           out_full;
    logic                           out_empty;
    logic                           out_pop;
    logic         [OUT_COUNT_W-1:0] out_count;
    pb_walk_req_t                   out_head;
    retry_t                         retry_wdata;
    retry_t                         retry_head;
    logic                           retry_full;
    logic                           retry_empty;
    logic         [   CREDIT_W-1:0] retry_count;

    // Register the answers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rsp_valid_r <= 1'b0;
      end else begin
        rsp_valid_r <= i_walk_rsp_valid[bank];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_walk_rsp_valid[bank]) begin
        rsp_r <= i_walk_rsp[bank];
      end
    end

    assign rsp_retry = rsp_valid_r && (rsp_r.status == WALK_RETRY);
    assign rsp_final = rsp_valid_r && (rsp_r.status != WALK_RETRY);
    assign bank_error[bank] = rsp_valid_r && (rsp_r.status == WALK_ERROR);

    // Choose a new operation while credits last, else resend a retried one
    assign fresh_push = seq_active_r && (int'(used_r) < WALK_CREDITS) && !out_full;
    assign retry_push = !fresh_push && !retry_empty && !out_full;
    assign out_push = fresh_push || retry_push;

    always_comb begin
      out_wdata.op = walk_op_r;
      if (fresh_push) begin
        out_wdata.set = seq_set_r;
        out_wdata.way = seq_way_r;
      end else begin
        out_wdata.set = retry_head.set;
        out_wdata.way = retry_head.way;
      end
    end

    // Step the set and way counters
    always_comb begin
      seq_active_nxt = seq_active_r;
      seq_set_nxt = seq_set_r;
      seq_way_nxt = seq_way_r;
      if (walk_start) begin
        seq_active_nxt = walk_banks_r[bank];
        seq_set_nxt = walk_set_r;
        seq_way_nxt = walk_way_r;
      end else if (fresh_push) begin
        if (walk_sweep_r) begin
          seq_way_nxt = seq_way_r + 1'b1;
        end
        if (walk_single_r) begin
          seq_active_nxt = 1'b0;
        end else if (!walk_sweep_r || (seq_way_r == LAST_WAY)) begin
          seq_set_nxt = seq_set_r + 1'b1;
          seq_active_nxt = (seq_set_r != LAST_SET);
        end
      end
    end

    // Count operations held against the credits and those not yet answered
    always_comb begin
      used_nxt = used_r;
      sent_nxt = sent_r;
      if (fresh_push && !rsp_final) begin
        used_nxt = used_r + 1'b1;
      end else if (!fresh_push && rsp_final) begin
        used_nxt = used_r - 1'b1;
      end
      if (out_push && !rsp_valid_r) begin
        sent_nxt = sent_r + 1'b1;
      end else if (!out_push && rsp_valid_r) begin
        sent_nxt = sent_r - 1'b1;
      end
    end

    // Start the initialization walk from reset
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seq_active_r <= 1'b1;
        seq_set_r    <= '0;
        seq_way_r    <= '0;
        used_r       <= '0;
        sent_r       <= '0;
      end else begin
        seq_active_r <= seq_active_nxt;
        seq_set_r    <= seq_set_nxt;
        seq_way_r    <= seq_way_nxt;
        used_r       <= used_nxt;
        sent_r       <= sent_nxt;
      end
    end

    assign bank_idle[bank] = !seq_active_r && (used_r == '0);

    // Queue retried operations
    assign retry_wdata.set = rsp_r.set;
    assign retry_wdata.way = rsp_r.way;

    pb_fifo #(
        .WIDTH($bits(retry_t)),
        .DEPTH(WALK_CREDITS)
    ) u_retry (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (rsp_retry),
        .i_wdata(retry_wdata),
        .o_full (retry_full),
        .i_pop  (retry_push),
        .o_rdata(retry_head),
        .o_empty(retry_empty),
        .o_count(retry_count)
    );

    // Offer operations to the walker queue
    assign out_pop = !out_empty && i_walk_ready[bank];
    assign o_walk_valid[bank] = !out_empty;
    assign o_walk[bank] = out_head;

    pb_fifo #(
        .WIDTH($bits(pb_walk_req_t)),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (out_push),
        .i_wdata(out_wdata),
        .o_full (out_full),
        .i_pop  (out_pop),
        .o_rdata(out_head),
        .o_empty(out_empty),
        .o_count(out_count)
    );

`ifndef SYNTHESIS
    // Walker handshake
    // Keep the operation on offer in a register rather than use $past, because Verilator 5.052
    // gave one generate copy the $past history of another and failed a correct bank.
    logic         held_r;
    pb_walk_req_t held_walk_r;

    always_ff @(posedge i_clk) begin
      held_r <= i_rst_n && o_walk_valid[bank] && !i_walk_ready[bank];
      held_walk_r <= out_head;
    end

    a_walk_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      held_r |-> o_walk_valid[bank] && (out_head == held_walk_r))
    else $error("pb_maint: bank %0d dropped or changed a walker operation before ready", bank);

    // Answers match operations the bank has taken
    a_rsp_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_walk_rsp_valid[bank] |->
        int'(sent_r) - int'(out_count) - int'(rsp_valid_r) > 0)
    else $error("pb_maint: bank %0d answered with no walker operation in flight", bank);

    // Every operation in flight has a place in the retry queue
    a_retry_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      int'(sent_r) + int'(retry_count) == int'(used_r) && int'(used_r) <= WALK_CREDITS)
    else
      $error(
          "pb_maint: bank %0d holds %0d operations against %0d credits", bank, used_r, WALK_CREDITS
      );

    a_retry_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) rsp_retry |-> !retry_full || retry_push)
    else $error("pb_maint: bank %0d retry queue overflow", bank);

    // Nothing is sent outside a walk
    a_walk_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (state_r == ST_IDLE) |-> !seq_active_r && (used_r == '0))
    else $error("pb_maint: bank %0d has walker operations while the engine is idle", bank);
`endif
  end

`ifndef SYNTHESIS
  // Command rules of the register block
  a_cmd_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_cmd_valid |-> init_done_r && (state_r == ST_IDLE))
  else $error("pb_maint: command while busy or before the initialization walk ended");

  // Busy from the command until the done pulse
  a_busy_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) cmd_take |=> busy)
  else $error("pb_maint: busy did not rise after a command");

  a_busy_until_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) busy |=> busy || done_r)
  else $error("pb_maint: busy fell without done");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) done_r |-> !busy && init_done_r)
  else $error("pb_maint: done while busy or before initialization");

  a_error_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) error_r |-> done_r)
  else $error("pb_maint: error pulse without done");

  // Log way limits
  a_log_ways_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) log_ways_r <= MAX_LOG_WAYS)
  else $error("pb_maint: log ways %0d above %0d", log_ways_r, LOG_WAYS_MAX);

  a_pending_in_grow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    log_pending_r |-> busy && walk_grow_r && (state_r != ST_CLOSE))
  else $error("pb_maint: log_pending outside a grow");

  // Write-backs show only within a command and have all ended by its close, because
  // the drain waits out the level's round trip
  a_wb_live_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (state_r inside {ST_INIT, ST_IDLE, ST_CLOSE}) |-> !any_wb_live)
  else $error("pb_maint: a bank shows write-backs while no command runs");

  // Collect only during the walk of a flushing command
  a_collect_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_wb_collect == (state_r inside {ST_SETTLE, ST_WALK}))
  else $error("pb_maint: o_wb_collect %0b in state %0d", o_wb_collect, state_r);

  // Drain only after every answer is in
  a_drain_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (state_r == ST_DRAIN) |-> all_idle && !o_wb_collect)
  else $error("pb_maint: draining with walker operations in flight");

  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) init_done_r |=> init_done_r)
  else $error("pb_maint: init_done fell without reset");
`endif

endmodule
