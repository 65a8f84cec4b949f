// Gate-level testbench of the L2

module tb_pb_l2_gate;
  import pb_pkg::*;

  tb_pb_l2 u_tb ();

  logic clk;
  logic rst_n;
  logic reset_seen;
  logic [NUM_CORES-1:0] fetch_credit;
  logic [NUM_CORES-1:0] fetch_rsp_valid;
  logic [NUM_CORES-1:0] data_credit;
  logic [NUM_CORES-1:0] data_rsp_valid;
  logic [NUM_CORES-1:0] snoop_valid;
  logic [8:0] common;
  longint unsigned checked_cycles;
  int unknown_cycles;

  assign clk   = u_tb.clk;
  assign rst_n = u_tb.core_if.i_rst_n;

  // Gather the control outputs
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign fetch_credit[core]    = u_tb.core_if.o_fetch_credit[core];
    assign fetch_rsp_valid[core] = u_tb.core_if.o_fetch_rsp_valid[core];
    assign data_credit[core]     = u_tb.core_if.o_data_credit[core];
    assign data_rsp_valid[core]  = u_tb.core_if.o_data_rsp_valid[core];
    assign snoop_valid[core]     = u_tb.core_if.o_snoop_valid[core];
  end
  assign common = {
    u_tb.fab_if.o_fab_req_valid,
    u_tb.fab_if.o_fab_dout_valid,
    u_tb.fab_if.o_fab_snp_ready,
    u_tb.fab_if.o_fab_rsp_valid,
    u_tb.fab_if.o_fab_din_ready,
    u_tb.fab_if.o_fab_comp_ready,
    u_tb.apb_if.o_pready,
    u_tb.apb_if.o_pready & u_tb.apb_if.o_pslverr,
    u_tb.apb_if.o_irq
  };

  // Check every control output on each edge after the first reset
  initial begin
    reset_seen = 1'b0;
    checked_cycles = 0;
    unknown_cycles = 0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end else if (reset_seen && rst_n === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown({fetch_credit, fetch_rsp_valid, data_credit, data_rsp_valid, snoop_valid, common})) begin
        unknown_cycles <= unknown_cycles + 1;
        if (unknown_cycles < 10) begin
          $error("[gate] unknown control output after reset: fetch credit %b rsp %b, data credit %b rsp %b, snoop %b, fabric and APB %b",
                 fetch_credit, fetch_rsp_valid, data_credit, data_rsp_valid, snoop_valid, common);
        end
      end
    end
  end

  // Report the check, and fail a run that never left reset
  final begin
    $display("[gate] control outputs known on %0d of %0d cycles after reset",
             checked_cycles - unknown_cycles, checked_cycles);
    if (checked_cycles == 0) $error("[gate] reset was never released, so no output was checked");
  end

endmodule
