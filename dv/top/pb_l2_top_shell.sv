// Synthesized top in the RTL's ports

module pb_l2_top
  import pb_pkg::*;
  import pb_fabric_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_irq,

    // Core ports
    input  logic          i_fetch_valid    [NUM_CORES],
    input  pb_fetch_req_t i_fetch_req      [NUM_CORES],
    output logic          o_fetch_credit   [NUM_CORES],
    output logic          o_fetch_rsp_valid[NUM_CORES],
    output pb_fetch_rsp_t o_fetch_rsp      [NUM_CORES],
    input  logic          i_data_valid     [NUM_CORES],
    input  pb_data_req_t  i_data_req       [NUM_CORES],
    output logic          o_data_credit    [NUM_CORES],
    output logic          o_data_rsp_valid [NUM_CORES],
    output pb_data_rsp_t  o_data_rsp       [NUM_CORES],
    output logic          o_snoop_valid    [NUM_CORES],
    output pb_snoop_t     o_snoop          [NUM_CORES],
    input  logic          i_snoop_credit   [NUM_CORES],
    input  logic          i_snoop_rsp_valid[NUM_CORES],
    input  pb_snoop_rsp_t i_snoop_rsp      [NUM_CORES],
    input  logic          i_retire_valid   [NUM_CORES],
    input  pb_retire_t    i_retire         [NUM_CORES],

    // Fabric port
    output logic             o_fab_req_valid,
    input  logic             i_fab_req_ready,
    output pb_fab_req_t      o_fab_req,
    output logic             o_fab_dout_valid,
    input  logic             i_fab_dout_ready,
    output pb_fab_data_out_t o_fab_dout,
    input  logic             i_fab_snp_valid,
    output logic             o_fab_snp_ready,
    input  pb_fab_snoop_t    i_fab_snp,
    output logic             o_fab_rsp_valid,
    input  logic             i_fab_rsp_ready,
    output pb_fab_rsp_out_t  o_fab_rsp,
    input  logic             i_fab_din_valid,
    output logic             o_fab_din_ready,
    input  pb_fab_data_in_t  i_fab_din,
    input  logic             i_fab_comp_valid,
    output logic             o_fab_comp_ready,
    input  pb_fab_comp_t     i_fab_comp,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr
);

  // Flat ports of the netlist
  // Synthesis packs each unpacked array port with element 0 in the top bits, as a streaming
  // concatenation does, so the elements are placed in reverse.
  logic [NUM_CORES-1:0] i_fetch_valid_flat;
  logic [NUM_CORES*$bits(pb_fetch_req_t)-1:0] i_fetch_req_flat;
  logic [NUM_CORES-1:0] i_data_valid_flat;
  logic [NUM_CORES*$bits(pb_data_req_t)-1:0] i_data_req_flat;
  logic [NUM_CORES-1:0] i_snoop_credit_flat;
  logic [NUM_CORES-1:0] i_snoop_rsp_valid_flat;
  logic [NUM_CORES*$bits(pb_snoop_rsp_t)-1:0] i_snoop_rsp_flat;
  logic [NUM_CORES-1:0] i_retire_valid_flat;
  logic [NUM_CORES*$bits(pb_retire_t)-1:0] i_retire_flat;
  logic [NUM_CORES-1:0] o_fetch_credit_flat;
  logic [NUM_CORES-1:0] o_fetch_rsp_valid_flat;
  logic [NUM_CORES*$bits(pb_fetch_rsp_t)-1:0] o_fetch_rsp_flat;
  logic [NUM_CORES-1:0] o_data_credit_flat;
  logic [NUM_CORES-1:0] o_data_rsp_valid_flat;
  logic [NUM_CORES*$bits(pb_data_rsp_t)-1:0] o_data_rsp_flat;
  logic [NUM_CORES-1:0] o_snoop_valid_flat;
  logic [NUM_CORES*$bits(pb_snoop_t)-1:0] o_snoop_flat;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign i_fetch_valid_flat[NUM_CORES-1-core] = i_fetch_valid[core];
    assign i_fetch_req_flat[(NUM_CORES-1-core)*$bits(pb_fetch_req_t)+:$bits(pb_fetch_req_t)] = i_fetch_req[core];
    assign i_data_valid_flat[NUM_CORES-1-core] = i_data_valid[core];
    assign i_data_req_flat[(NUM_CORES-1-core)*$bits(pb_data_req_t)+:$bits(pb_data_req_t)] = i_data_req[core];
    assign i_snoop_credit_flat[NUM_CORES-1-core] = i_snoop_credit[core];
    assign i_snoop_rsp_valid_flat[NUM_CORES-1-core] = i_snoop_rsp_valid[core];
    assign i_snoop_rsp_flat[(NUM_CORES-1-core)*$bits(pb_snoop_rsp_t)+:$bits(pb_snoop_rsp_t)] = i_snoop_rsp[core];
    assign i_retire_valid_flat[NUM_CORES-1-core] = i_retire_valid[core];
    assign i_retire_flat[(NUM_CORES-1-core)*$bits(pb_retire_t)+:$bits(pb_retire_t)] = i_retire[core];
    assign o_fetch_credit[core] = o_fetch_credit_flat[NUM_CORES-1-core];
    assign o_fetch_rsp_valid[core] = o_fetch_rsp_valid_flat[NUM_CORES-1-core];
    assign o_fetch_rsp[core] = o_fetch_rsp_flat[(NUM_CORES-1-core)*$bits(pb_fetch_rsp_t)+:$bits(pb_fetch_rsp_t)];
    assign o_data_credit[core] = o_data_credit_flat[NUM_CORES-1-core];
    assign o_data_rsp_valid[core] = o_data_rsp_valid_flat[NUM_CORES-1-core];
    assign o_data_rsp[core] = o_data_rsp_flat[(NUM_CORES-1-core)*$bits(pb_data_rsp_t)+:$bits(pb_data_rsp_t)];
    assign o_snoop_valid[core] = o_snoop_valid_flat[NUM_CORES-1-core];
    assign o_snoop[core] = o_snoop_flat[(NUM_CORES-1-core)*$bits(pb_snoop_t)+:$bits(pb_snoop_t)];
  end

  pb_l2_top_netlist u_netlist (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_irq(o_irq),
      .i_fetch_valid(i_fetch_valid_flat),
      .i_fetch_req(i_fetch_req_flat),
      .o_fetch_credit(o_fetch_credit_flat),
      .o_fetch_rsp_valid(o_fetch_rsp_valid_flat),
      .o_fetch_rsp(o_fetch_rsp_flat),
      .i_data_valid(i_data_valid_flat),
      .i_data_req(i_data_req_flat),
      .o_data_credit(o_data_credit_flat),
      .o_data_rsp_valid(o_data_rsp_valid_flat),
      .o_data_rsp(o_data_rsp_flat),
      .o_snoop_valid(o_snoop_valid_flat),
      .o_snoop(o_snoop_flat),
      .i_snoop_credit(i_snoop_credit_flat),
      .i_snoop_rsp_valid(i_snoop_rsp_valid_flat),
      .i_snoop_rsp(i_snoop_rsp_flat),
      .i_retire_valid(i_retire_valid_flat),
      .i_retire(i_retire_flat),
      .o_fab_req_valid(o_fab_req_valid),
      .i_fab_req_ready(i_fab_req_ready),
      .o_fab_req(o_fab_req),
      .o_fab_dout_valid(o_fab_dout_valid),
      .i_fab_dout_ready(i_fab_dout_ready),
      .o_fab_dout(o_fab_dout),
      .i_fab_snp_valid(i_fab_snp_valid),
      .o_fab_snp_ready(o_fab_snp_ready),
      .i_fab_snp(i_fab_snp),
      .o_fab_rsp_valid(o_fab_rsp_valid),
      .i_fab_rsp_ready(i_fab_rsp_ready),
      .o_fab_rsp(o_fab_rsp),
      .i_fab_din_valid(i_fab_din_valid),
      .o_fab_din_ready(o_fab_din_ready),
      .i_fab_din(i_fab_din),
      .i_fab_comp_valid(i_fab_comp_valid),
      .o_fab_comp_ready(o_fab_comp_ready),
      .i_fab_comp(i_fab_comp),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .o_prdata(o_prdata),
      .o_pready(o_pready),
      .o_pslverr(o_pslverr)
  );

endmodule
