// Crossbar pick of one core per bank

module pb_xbar_pick
  import pb_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // One offer per core, each for one bank
    input  logic                 i_valid[NUM_CORES],
    input  pb_bank_t             i_bank [NUM_CORES],
    input  logic     [WIDTH-1:0] i_data [NUM_CORES],
    output logic                 o_ready[NUM_CORES],

    // At most one per bank and cycle, registered
    output logic             o_valid[NUM_BANKS],
    output logic [WIDTH-1:0] o_data [NUM_BANKS]
);

  localparam int CORE_IDX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;

  logic [ NUM_CORES-1:0] request  [NUM_BANKS];
  logic [ NUM_CORES-1:0] grant    [NUM_BANKS];
  logic [CORE_IDX_W-1:0] grant_idx[NUM_BANKS];
  logic                  grant_any[NUM_BANKS];
  logic                  valid_r  [NUM_BANKS];
  logic [     WIDTH-1:0] data_r   [NUM_BANKS];

  // Sort the offers by bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        request[bank][core] = i_valid[core] && (i_bank[core] == pb_bank_t'(bank));
      end
    end
  end

  // Take one core per bank round robin and register it
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    pb_rr_arb #(
        .N(NUM_CORES)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (request[bank]),
        .i_advance  (grant_any[bank]),
        .o_grant    (grant[bank]),
        .o_grant_idx(grant_idx[bank]),
        .o_any      (grant_any[bank])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[bank] <= 1'b0;
      end else begin
        valid_r[bank] <= grant_any[bank];
      end
    end

    always_ff @(posedge i_clk) begin
      if (grant_any[bank]) begin
        data_r[bank] <= i_data[grant_idx[bank]];
      end
    end

    assign o_valid[bank] = valid_r[bank];
    assign o_data[bank]  = data_r[bank];
  end

  // Tell each core whether its bank took it
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      o_ready[core] = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        o_ready[core] = o_ready[core] | grant[bank][core];
      end
    end
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Offers wait unchanged. The check keeps its own copy of the offer, because
  // in Verilator 5.052 a $stable inside a generate loop tests the wrong
  // iteration.
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_check
    logic                 offer_held_r;
    logic     [WIDTH-1:0] offer_data_r;
    pb_bank_t             offer_bank_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        offer_held_r <= 1'b0;
      end else begin
        offer_held_r <= i_valid[core] && !o_ready[core];
      end
      offer_data_r <= i_data[core];
      offer_bank_r <= i_bank[core];
    end

    a_offer_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      offer_held_r |-> i_valid[core] && i_data[core] == offer_data_r && i_bank[core] == offer_bank_r)
    else $error("pb_xbar_pick: core %0d dropped or changed an offer before it was taken", core);

    a_ready_with_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) o_ready[core] |-> i_valid[core])
    else $error("pb_xbar_pick: core %0d taken without an offer", core);
  end
`endif

endmodule
