// Bank arbiter aging checker

module pb_bank_arb_aging_sva
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter  int SOURCES  = ARB_SOURCES,
    localparam int DEMAND_N = 3 * NUM_CORES + 1
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic      [  SOURCES-1:0] i_cand_ready,
    input logic      [  SOURCES-1:0] i_issue_onehot,
    input logic                      i_head_valid   [3*NUM_CORES],
    input logic                      i_head_aged    [3*NUM_CORES],
    input logic                      i_urgent_any,
    input logic                      i_first_any,
    input logic                      i_demand_any,
    input logic      [ DEMAND_N-1:0] i_demand_mask,
    input logic      [ DEMAND_N-1:0] i_demand_grant,
    input logic      [NUM_CORES-1:0] i_low_slot_wait,
    input logic                      i_issue_valid,
    input pb_bk_op_t                 i_issue,
    input logic                      i_fb_valid,
    input pb_bk_fb_t                 i_fb
);

  localparam int PASS_W = $clog2(DEMAND_N + 1);
  localparam int WAIT_W = $clog2(AGING_LIMIT + 2);

  logic              other_demand;
  logic              waiting      [NUM_CORES];
  logic              ready        [NUM_CORES];
  logic              issued       [NUM_CORES];
  logic              done         [NUM_CORES];
  logic [PASS_W-1:0] passed_r     [NUM_CORES];
  logic [WAIT_W-1:0] wait_r       [NUM_CORES];
  logic              queued_r     [NUM_CORES];

  // Classify this cycle's issue and each low queue's head
  assign other_demand = i_issue_valid && !i_urgent_any && i_demand_any;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      waiting[core] = i_head_aged[2*NUM_CORES+core] && i_head_valid[2*NUM_CORES+core];
      ready[core] = i_cand_ready[2*NUM_CORES+core];
      issued[core] = i_issue_onehot[2*NUM_CORES+core];
      done[core] = i_fb_valid && !i_fb.retry && (i_fb.src.kind == SRC_LOW) &&
          (i_fb.src.core == pb_core_t'(core));
    end
  end

  // Count other demand issues while an aged head waits, and how long each head has waited.
  // Restart the count when another op passes the head while it lacks lane room, because the
  // round robin may then move past it. A head that lacks only the data slot keeps its turn,
  // so its count goes on.
  always_ff @(posedge i_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!i_rst_n || !waiting[core] || issued[core] ||
          (other_demand && !ready[core] && !i_low_slot_wait[core])) begin
        passed_r[core] <= '0;
      end else if (other_demand) begin
        passed_r[core] <= passed_r[core] + 1'b1;
      end
      if (!i_rst_n || done[core]) begin
        wait_r[core]   <= '0;
        queued_r[core] <= 1'b0;
      end else begin
        queued_r[core] <= queued_r[core] || i_head_valid[2*NUM_CORES+core];
        if ((queued_r[core] || i_head_valid[2*NUM_CORES+core]) && int'(wait_r[core]) <= AGING_LIMIT) begin
          wait_r[core] <= wait_r[core] + 1'b1;
        end
      end
    end
  end

  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    a_aged_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        waiting[core] && ready[core] && other_demand && !issued[core] |->
        int'(passed_r[core]) < DEMAND_N - 1)
    else
      $error(
          "pb_bank_arb_aging_sva: aged low head of core %0d passed over %0d times",
          core,
          int'(passed_r[core]) + 1
      );

    a_aged_hurry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        issued[core] && i_head_aged[2*NUM_CORES+core] |-> i_issue.hurry)
    else
      $error(
          "pb_bank_arb_aging_sva: aged low head of core %0d issued outside the demand class", core
      );

    a_keeps_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        i_issue_valid && !i_urgent_any && i_first_any && i_low_slot_wait[core] &&
        i_demand_mask[2*NUM_CORES+core] |-> (i_demand_grant >> (2 * NUM_CORES + core + 1)) == '0)
    else
      $error("pb_bank_arb_aging_sva: first-tier round robin passed the low head of core %0d", core);

    a_ages_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
        i_head_valid[2*NUM_CORES+core] && int'(wait_r[core]) > AGING_LIMIT |->
        i_head_aged[2*NUM_CORES+core])
    else
      $error(
          "pb_bank_arb_aging_sva: low head of core %0d waited %0d cycles without aging",
          core,
          wait_r[core]
      );
  end

endmodule

bind pb_bank_arb pb_bank_arb_aging_sva #(
    .SOURCES(SOURCES)
) u_aging_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cand_ready   (cand_ready),
    .i_issue_onehot (pick_onehot),
    .i_head_valid   (head_valid),
    .i_head_aged    (head_aged),
    .i_urgent_any   (urgent_any),
    .i_first_any    (first_any),
    .i_demand_any   (demand_any),
    .i_demand_mask  (u_demand_arb.priority_mask_r),
    .i_demand_grant (demand_grant),
    .i_low_slot_wait(low_slot_wait),
    .i_issue_valid  (pick),
    .i_issue        (pick_op),
    .i_fb_valid     (i_fb_valid),
    .i_fb           (i_fb)
);
