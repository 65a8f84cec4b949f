// Bank L1-I victim notice queue

module pb_bank_notice_queue
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_fetch_push   [NUM_CORES],
    input  pb_bank_req_t  i_fetch_req    [NUM_CORES],
    input  logic          i_promote_valid,
    input  pb_promote_t   i_promote,
    input  logic          i_issue,
    output logic          o_valid,
    output pb_core_t      o_core,
    output pb_line_addr_t o_addr,
    output logic          o_drop
);

  localparam int COUNT_W = $clog2(NOTICE_SLOTS + 2 * NUM_CORES + 1);
  localparam int BACKLOG_W = 8;

  typedef logic [NOTICE_DEPTH-1:0] core_vec_t;

  logic          [     NOTICE_SLOTS-1:0] valid_r;
  pb_line_addr_t                         addr_r              [NOTICE_SLOTS];
  logic          [     NOTICE_SLOTS-1:0] head_onehot;
  logic          [     NOTICE_SLOTS-1:0] taken;
  logic          [     NOTICE_SLOTS-1:0] cancel;
  logic          [     NOTICE_SLOTS-1:0] fill_fetch;
  logic          [     NOTICE_SLOTS-1:0] fill_promote;
  logic          [        NUM_CORES-1:0] core_any;
  logic          [        NUM_CORES-1:0] core_grant;
  logic          [        NUM_CORES-1:0] full_drop_fetch;
  logic          [        NUM_CORES-1:0] full_drop_promote;
  logic          [        NUM_CORES-1:0] twin_drop;
  logic          [          COUNT_W-1:0] drops_now;
  logic          [        BACKLOG_W-1:0] backlog_r;
  logic          [$clog2(NUM_CORES)-1:0] core_idx;

  // New notices and cancelling lines of each core
  logic                                  new_fetch           [   NUM_CORES];
  pb_line_addr_t                         new_fetch_addr      [   NUM_CORES];
  logic                                  new_promote         [   NUM_CORES];
  logic                                  line_fetch          [   NUM_CORES];
  logic                                  line_promote        [   NUM_CORES];
  logic          [        NUM_CORES-1:0] new_fetch_r;
  pb_line_addr_t                         new_fetch_addr_r    [   NUM_CORES];
  logic          [        NUM_CORES-1:0] line_fetch_r;
  pb_line_addr_t                         fetch_addr_r        [   NUM_CORES];
  logic          [        NUM_CORES-1:0] line_promote_r;
  logic          [        NUM_CORES-1:0] new_promote_r;
  pb_line_addr_t                         promote_addr_r;
  pb_line_addr_t                         promote_victim_r;
  logic          [     NOTICE_SLOTS-1:0] cancel_r;
  logic          [        NUM_CORES-1:0] full_drop_fetch_r;
  logic          [        NUM_CORES-1:0] full_drop_promote_r;
  logic          [        NUM_CORES-1:0] twin_drop_r;

  // Keep the lowest set bit of a core's slots
  function automatic core_vec_t lowest_bit(core_vec_t value);
    core_vec_t below;
    below[0] = 1'b0;
    for (int index = 1; index < NOTICE_DEPTH; index++) begin
      below[index] = below[index-1] | value[index-1];
    end
    return value & ~below;
  endfunction

  // Sort the transfers of each core and register them. The register keeps the
  // channel inputs off the slot compares, and it delays a fetch's cancel as
  // much as the fetch itself, so a fetch still meets its line's waiting notice.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      logic promote_here;
      promote_here = i_promote_valid && (i_promote.core == pb_core_t'(core));
      new_fetch[core] = i_fetch_push[core] && ((i_fetch_req[core].op == RQ_NOTICE) ||
                                               (i_fetch_req[core].op == RQ_FETCH &&
                                                i_fetch_req[core].victim_valid));
      new_fetch_addr[core] = (i_fetch_req[core].op == RQ_NOTICE) ? i_fetch_req[core].addr :
          i_fetch_req[core].victim;
      line_fetch[core] = i_fetch_push[core] && (i_fetch_req[core].op == RQ_FETCH);
      line_promote[core] = promote_here;
      new_promote[core] = promote_here && i_promote.victim_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!i_rst_n) begin
        new_fetch_r[core]    <= 1'b0;
        line_fetch_r[core]   <= 1'b0;
        line_promote_r[core] <= 1'b0;
        new_promote_r[core]  <= 1'b0;
      end else begin
        new_fetch_r[core] <= new_fetch[core];
        line_fetch_r[core] <= line_fetch[core];
        line_promote_r[core] <= line_promote[core];
        new_promote_r[core] <= new_promote[core];
      end
      new_fetch_addr_r[core] <= new_fetch_addr[core];
      fetch_addr_r[core] <= i_fetch_req[core].addr;
    end
    promote_addr_r   <= i_promote.addr;
    promote_victim_r <= i_promote.victim;
  end

  // Take one of two notices of one line from one cycle
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      twin_drop[core] = new_fetch_r[core] && new_promote_r[core] &&
          (new_fetch_addr_r[core] == promote_victim_r);
    end
  end

  // Cancel waiting notices of a line that the same core names again. A slot
  // taken by the pick in this cycle has gone into the pipeline, so it is not
  // counted as a drop. The pick stays out of the slot reuse below, because it
  // comes late in the cycle, and a picked slot is free a cycle later.
  always_comb begin
    for (int slot = 0; slot < NOTICE_SLOTS; slot++) begin
      pb_core_t core;
      logic     match;
      core = pb_core_t'(slot / NOTICE_DEPTH);
      match = (line_fetch_r[core] && addr_r[slot] == fetch_addr_r[core]) ||
          (new_fetch_r[core] && addr_r[slot] == new_fetch_addr_r[core]) ||
          (line_promote_r[core] && addr_r[slot] == promote_addr_r) ||
          (new_promote_r[core] && addr_r[slot] == promote_victim_r);
      cancel[slot] = valid_r[slot] && match;
    end
  end

  // Place the new notices in the first free slots of their core
  always_comb begin
    fill_fetch   = '0;
    fill_promote = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      core_vec_t free;
      core_vec_t first;
      core_vec_t second;
      free   = ~valid_r[core*NOTICE_DEPTH+:NOTICE_DEPTH] | cancel[core*NOTICE_DEPTH+:NOTICE_DEPTH];
      first  = lowest_bit(free);
      second = lowest_bit(free & ~first);
      if (new_fetch_r[core]) begin
        fill_fetch[core*NOTICE_DEPTH+:NOTICE_DEPTH] = first;
      end
      if (new_promote_r[core] && !twin_drop[core]) begin
        fill_promote[core*NOTICE_DEPTH+:NOTICE_DEPTH] = new_fetch_r[core] ? second : first;
      end
      full_drop_fetch[core] = new_fetch_r[core] && (first == '0);
      full_drop_promote[core] = new_promote_r[core] && !twin_drop[core] &&
          ((new_fetch_r[core] ? second : first) == '0);
    end
  end

  // Offer one notice, round robin over the cores
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_any[core] = |valid_r[core*NOTICE_DEPTH+:NOTICE_DEPTH];
    end
  end

  pb_rr_arb #(
      .N(NUM_CORES)
  ) u_core_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (core_any),
      .i_advance  (i_issue),
      .o_grant    (core_grant),
      .o_grant_idx(core_idx),
      .o_any      (o_valid)
  );

  always_comb begin
    head_onehot = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core_grant[core]) begin
        head_onehot[core*NOTICE_DEPTH+:NOTICE_DEPTH] =
            lowest_bit(valid_r[core*NOTICE_DEPTH+:NOTICE_DEPTH]);
      end
    end
  end

  always_comb begin
    o_addr = '0;
    for (int slot = 0; slot < NOTICE_SLOTS; slot++) begin
      if (head_onehot[slot]) begin
        o_addr = o_addr | addr_r[slot];
      end
    end
  end

  assign o_core = pb_core_t'(core_idx);
  assign taken  = i_issue ? head_onehot : '0;

  // Update the slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= (valid_r & ~taken & ~cancel) | fill_fetch | fill_promote;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NOTICE_SLOTS; slot++) begin
      if (fill_fetch[slot]) begin
        addr_r[slot] <= new_fetch_addr_r[slot/NOTICE_DEPTH];
      end else if (fill_promote[slot]) begin
        addr_r[slot] <= promote_victim_r;
      end
    end
  end

  // Count the drops of a cycle and report them one a cycle, because several
  // notices can drop together and the event carries one. The backlog saturates
  // far above the drop rate that the fetch channels can sustain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= '0;
      full_drop_fetch_r <= '0;
      full_drop_promote_r <= '0;
      twin_drop_r <= '0;
    end else begin
      cancel_r <= cancel & ~taken;
      full_drop_fetch_r <= full_drop_fetch;
      full_drop_promote_r <= full_drop_promote;
      twin_drop_r <= twin_drop;
    end
  end

  always_comb begin
    drops_now = '0;
    for (int slot = 0; slot < NOTICE_SLOTS; slot++) begin
      drops_now = drops_now + COUNT_W'(cancel_r[slot]);
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      drops_now = drops_now + COUNT_W'(full_drop_fetch_r[core]) +
          COUNT_W'(full_drop_promote_r[core]) + COUNT_W'(twin_drop_r[core]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else if (int'(backlog_r) + int'(drops_now) > (1 << BACKLOG_W) - 1) begin
      backlog_r <= '1;
    end else begin
      backlog_r <= backlog_r + BACKLOG_W'(drops_now) - BACKLOG_W'(backlog_r != '0);
    end
  end

  assign o_drop = (backlog_r != '0);

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // A pick takes a waiting notice
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_issue |-> o_valid && $onehot(
      head_onehot
  ) && |(head_onehot & valid_r))
  else $error("pb_bank_notice_queue: pick without a waiting notice");

  // New notices go only into free slots, one each
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      ((fill_fetch | fill_promote) & valid_r & ~taken & ~cancel) == '0 &&
      (fill_fetch & fill_promote) == '0)
  else $error("pb_bank_notice_queue: notice written over a waiting one");

  // A core never waits on two notices of one line
  logic twin_waiting;

  always_comb begin
    twin_waiting = 1'b0;
    for (int first = 0; first < NOTICE_SLOTS; first++) begin
      for (int second = first + 1; second < NOTICE_SLOTS; second++) begin
        if (first / NOTICE_DEPTH == second / NOTICE_DEPTH && valid_r[first] && valid_r[second] &&
            addr_r[first] == addr_r[second]) begin
          twin_waiting = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !twin_waiting)
  else $error("pb_bank_notice_queue: two notices of one line wait for one core");

  // A notice of a line leaves when the same core fetches that line, unless
  // its slot takes a new notice in the same cycle
  logic [NOTICE_SLOTS-1:0] fetched_r;
  logic [NOTICE_SLOTS-1:0] refilled_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NOTICE_SLOTS; slot++) begin
      fetched_r[slot] <= valid_r[slot] && !taken[slot] && line_fetch_r[slot/NOTICE_DEPTH] &&
          addr_r[slot] == fetch_addr_r[slot/NOTICE_DEPTH];
      refilled_r[slot] <= fill_fetch[slot] || fill_promote[slot];
    end
  end

  for (genvar slot = 0; slot < NOTICE_SLOTS; slot++) begin : g_cancel_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        fetched_r[slot] |-> !valid_r[slot] || refilled_r[slot])
    else $error("pb_bank_notice_queue: notice of slot %0d outlived a fetch of its line", slot);
  end

`endif

endmodule
