// Phobos-L2 top level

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

  // Top-level error sources besides the banks
  localparam int TOP_ERR_FABRIC = 0;

  // Registered reset, and the readies and credits that the pin shuts
  logic                                 rst_n;
  logic                                 ports_open;
  logic                                 fabric_snp_ready;
  logic                                 fabric_din_ready;
  logic                                 fabric_comp_ready;
  logic                                 apb_ready;

  // Maintenance and configuration
  logic                                 init_done;
  pb_cfg_t                              cfg;
  logic                                 maint_cmd_valid;
  pb_maint_cmd_t                        maint_cmd;
  pb_maint_status_t                     maint_status;

  // Core ports to the crossbar
  logic                                 port_fetch_valid    [  NUM_CORES];
  pb_bank_req_t                         port_fetch_req      [  NUM_CORES];
  logic                                 port_fetch_ready    [  NUM_CORES];
  logic                                 port_data_valid     [  NUM_CORES];
  pb_bank_req_t                         port_data_req       [  NUM_CORES];
  pb_line_t                             port_data_line      [  NUM_CORES];
  logic                                 port_data_ready     [  NUM_CORES];
  logic                                 port_promote_valid  [  NUM_CORES];
  pb_promote_t                          port_promote        [  NUM_CORES];
  logic                                 port_promote_ready  [  NUM_CORES];
  logic                                 port_snoop_rsp_valid[  NUM_CORES];
  pb_bank_snoop_rsp_t                   port_snoop_rsp      [  NUM_CORES];
  pb_bank_t                             port_snoop_rsp_bank [  NUM_CORES];
  logic                                 port_lane_valid     [  NUM_CORES] [NUM_LANES];
  pb_lane_beat_t                        port_lane_beat      [  NUM_CORES] [NUM_LANES];
  pb_bank_t                             port_lane_bank      [  NUM_CORES] [NUM_LANES];
  logic                                 port_lane_ready     [  NUM_CORES] [NUM_LANES];
  pb_core_events_t                      core_events         [  NUM_CORES];

  // Low and index channels of the streaming units
  logic                                 low_valid           [  NUM_CORES];
  pb_bank_req_t                         low_req             [  NUM_CORES];
  pb_line_t                             low_line            [  NUM_CORES];
  logic                                 low_ready           [  NUM_CORES];
  logic                                 index_valid         [  NUM_CORES];
  pb_bank_req_t                         index_req           [  NUM_CORES];
  logic                                 index_ready         [  NUM_CORES];
  pb_log_window_t                       log_window          [  NUM_CORES];
  pb_log_share_t                        log_shares          [  NUM_CORES];

  // Crossbar to the banks
  logic                                 bank_fetch_valid    [  NUM_BANKS] [NUM_CORES];
  pb_bank_req_t                         bank_fetch_req      [  NUM_BANKS] [NUM_CORES];
  logic                                 bank_fetch_ready    [  NUM_BANKS] [NUM_CORES];
  logic                                 bank_data_valid     [  NUM_BANKS] [NUM_CORES];
  pb_bank_req_t                         bank_data_req       [  NUM_BANKS] [NUM_CORES];
  pb_line_t                             bank_data_line      [  NUM_BANKS] [NUM_CORES];
  logic                                 bank_data_ready     [  NUM_BANKS] [NUM_CORES];
  logic                                 bank_low_valid      [  NUM_BANKS] [NUM_CORES];
  pb_bank_req_t                         bank_low_req        [  NUM_BANKS] [NUM_CORES];
  pb_line_t                             bank_low_line       [  NUM_BANKS] [NUM_CORES];
  logic                                 bank_low_ready      [  NUM_BANKS] [NUM_CORES];
  logic                                 bank_index_valid    [  NUM_BANKS];
  pb_bank_req_t                         bank_index_req      [  NUM_BANKS];
  logic                                 bank_promote_valid  [  NUM_BANKS];
  pb_promote_t                          bank_promote        [  NUM_BANKS];
  logic                                 bank_snoop_rsp_valid[  NUM_BANKS] [NUM_CORES];
  pb_bank_snoop_rsp_t                   bank_snoop_rsp      [  NUM_BANKS] [NUM_CORES];
  logic                                 bank_lane_valid     [  NUM_BANKS] [NUM_CORES] [NUM_LANES];
  pb_lane_beat_t                        bank_lane_beat      [  NUM_BANKS] [NUM_CORES] [NUM_LANES];
  logic                                 bank_lane_ready     [  NUM_BANKS] [NUM_CORES] [NUM_LANES];

  // Banks to the fabric interface
  logic               [  NUM_BANKS-1:0] fab_req_valid;
  logic               [  NUM_BANKS-1:0] fab_req_ready;
  pb_fab_req_t                          fab_req             [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] wb_valid;
  logic               [  NUM_BANKS-1:0] wb_ready;
  pb_wb_push_t                          wb                  [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] fab_data_valid;
  pb_fab_data_in_t                      fab_data            [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] fab_comp_valid;
  pb_fab_comp_t                         fab_comp            [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] ext_snoop_valid;
  logic               [  NUM_BANKS-1:0] ext_snoop_ready;
  pb_fab_snoop_t                        ext_snoop           [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] ext_snoop_rsp_valid;
  logic               [  NUM_BANKS-1:0] ext_snoop_rsp_ready;
  pb_ext_snoop_rsp_t                    ext_snoop_rsp       [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] comp_ack_valid;
  logic               [  NUM_BANKS-1:0] comp_ack_ready;
  pb_fab_id_t                           comp_ack            [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] stray_hold;
  logic               [  NUM_BANKS-1:0] comp_ack_done_valid;
  pb_mshr_t                             comp_ack_done       [  NUM_BANKS];
  pb_fabric_events_t                    fabric_events;
  logic                                 fabric_err_valid;
  pb_err_rec_t                          fabric_err;

  // Walker
  logic               [  NUM_BANKS-1:0] walk_valid;
  logic               [  NUM_BANKS-1:0] walk_ready;
  pb_walk_req_t                         walk                [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] walk_rsp_valid;
  pb_walk_rsp_t                         walk_rsp            [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] walk_wb_live;
  logic                                 wb_collect;

  // Events and errors
  pb_bank_events_t                      bank_events         [  NUM_BANKS];
  logic               [  NUM_BANKS-1:0] bank_err_valid;
  pb_err_report_t                       bank_err            [  NUM_BANKS];
  logic               [NUM_TOP_ERR-1:0] top_err_valid;
  pb_err_rec_t                          top_err             [NUM_TOP_ERR];

  // Register the reset pin, which resets every unit. The units that take chip
  // ports also get the pin itself, which only their assertions read.
  pb_reset_reg u_reset_reg (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_rst_n     (rst_n),
      .o_ports_open(ports_open)
  );

  // Shut every ready and credit at the pins while the pin or the registered reset is low
  assign o_fab_snp_ready  = fabric_snp_ready && ports_open;
  assign o_fab_din_ready  = fabric_din_ready && ports_open;
  assign o_fab_comp_ready = fabric_comp_ready && ports_open;
  assign o_pready         = apb_ready && ports_open;

  // Log shares as the stream engines take them
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      log_shares[core] = cfg.log_share[core];
    end
  end

  // Core ports
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    // Port and SVB
    logic                                 svb_lookup_valid;
    logic            [  FETCH_ID_W-1:0]   svb_lookup_id;
    pb_line_addr_t                        svb_lookup_addr;
    logic                                 svb_lookup_next_line;
    logic                                 svb_hit;
    logic                                 svb_claim;
    logic                                 svb_deliver_ready;
    logic                                 svb_deliver_valid;
    logic                                 svb_beat_valid;
    pb_fetch_rsp_t                        svb_beat;
    logic                                 svb_retry_valid;
    pb_fetch_req_t                        svb_retry;
    logic                                 svb_retry_ready;
    logic                                 svb_kill_valid;
    pb_line_addr_t                        svb_kill_addr;

    // Prefetch lane, pointers and retire reports
    logic                                 pf_valid;
    pb_lane_beat_t                        pf_beat;
    logic                                 fetch_ptr_valid;
    pb_line_addr_t                        fetch_ptr_addr;
    pb_idx_ptr_t                          fetch_ptr;
    logic                                 retire_valid;
    pb_retire_t                           retire;

    // SVB and stream engine
    logic                                 alloc_valid;
    pb_line_addr_t                        alloc_addr;
    logic            [    STREAM_W-1:0]   alloc_stream;
    logic            [STREAM_GEN_W-1:0]   alloc_gen;
    logic                                 alloc_ready;
    logic            [       SVB_W-1:0]   alloc_entry;
    pb_line_addr_t                        probe_addr;
    logic                                 probe_hit;
    pb_svb_end_t                          svb_end       [SVB_END_KINDS];

    // Low channel requesters
    logic                                 engine_low_valid;
    pb_bank_req_t                         engine_low_req;
    logic                                 engine_low_ready;
    logic                                 writer_low_valid;
    pb_bank_req_t                         writer_low_req;
    pb_line_t                             writer_low_line;
    logic                                 writer_low_ready;

    // Events of the four units
    pb_core_events_t                      port_events;
    pb_core_events_t                      svb_events;
    pb_core_events_t                      engine_events;
    pb_core_events_t                      writer_events;

    // Credits ahead of the pin gating
    logic                                 fetch_credit;
    logic                                 data_credit;

    pb_core_port #(
        .CORE_ID(core)
    ) u_port (
        .i_clk                 (i_clk),
        .i_rst_n               (rst_n),
        .i_rst_pin_n           (i_rst_n),
        .i_accept              (init_done),
        .i_fetch_valid         (i_fetch_valid[core]),
        .i_fetch_req           (i_fetch_req[core]),
        .o_fetch_credit        (fetch_credit),
        .o_fetch_rsp_valid     (o_fetch_rsp_valid[core]),
        .o_fetch_rsp           (o_fetch_rsp[core]),
        .i_data_valid          (i_data_valid[core]),
        .i_data_req            (i_data_req[core]),
        .o_data_credit         (data_credit),
        .o_data_rsp_valid      (o_data_rsp_valid[core]),
        .o_data_rsp            (o_data_rsp[core]),
        .o_snoop_valid         (o_snoop_valid[core]),
        .o_snoop               (o_snoop[core]),
        .i_snoop_credit        (i_snoop_credit[core]),
        .i_snoop_rsp_valid     (i_snoop_rsp_valid[core]),
        .i_snoop_rsp           (i_snoop_rsp[core]),
        .i_retire_valid        (i_retire_valid[core]),
        .i_retire              (i_retire[core]),
        .o_svb_lookup_valid    (svb_lookup_valid),
        .o_svb_lookup_id       (svb_lookup_id),
        .o_svb_lookup_addr     (svb_lookup_addr),
        .o_svb_lookup_next_line(svb_lookup_next_line),
        .i_svb_hit             (svb_hit),
        .i_svb_claim           (svb_claim),
        .o_svb_deliver_ready   (svb_deliver_ready),
        .i_svb_deliver_valid   (svb_deliver_valid),
        .i_svb_beat_valid      (svb_beat_valid),
        .i_svb_beat            (svb_beat),
        .i_svb_retry_valid     (svb_retry_valid),
        .i_svb_retry           (svb_retry),
        .o_svb_retry_ready     (svb_retry_ready),
        .o_svb_kill_valid      (svb_kill_valid),
        .o_svb_kill_addr       (svb_kill_addr),
        .o_pf_valid            (pf_valid),
        .o_pf_beat             (pf_beat),
        .o_fetch_ptr_valid     (fetch_ptr_valid),
        .o_fetch_ptr_addr      (fetch_ptr_addr),
        .o_fetch_ptr           (fetch_ptr),
        .o_retire_valid        (retire_valid),
        .o_retire              (retire),
        .o_xbar_fetch_valid    (port_fetch_valid[core]),
        .o_xbar_fetch_req      (port_fetch_req[core]),
        .i_xbar_fetch_ready    (port_fetch_ready[core]),
        .o_xbar_data_valid     (port_data_valid[core]),
        .o_xbar_data_req       (port_data_req[core]),
        .o_xbar_data_line      (port_data_line[core]),
        .i_xbar_data_ready     (port_data_ready[core]),
        .o_xbar_promote_valid  (port_promote_valid[core]),
        .o_xbar_promote        (port_promote[core]),
        .i_xbar_promote_ready  (port_promote_ready[core]),
        .o_xbar_snoop_rsp_valid(port_snoop_rsp_valid[core]),
        .o_xbar_snoop_rsp      (port_snoop_rsp[core]),
        .o_xbar_snoop_rsp_bank (port_snoop_rsp_bank[core]),
        .i_xbar_lane_valid     (port_lane_valid[core]),
        .i_xbar_lane_beat      (port_lane_beat[core]),
        .i_xbar_lane_bank      (port_lane_bank[core]),
        .o_xbar_lane_ready     (port_lane_ready[core]),
        .o_events              (port_events)
    );

    // Streamed value buffer
    pb_svb #(
        .CORE_ID(core)
    ) u_svb (
        .i_clk             (i_clk),
        .i_rst_n           (rst_n),
        .i_lookup_valid    (svb_lookup_valid),
        .i_lookup_id       (svb_lookup_id),
        .i_lookup_addr     (svb_lookup_addr),
        .i_lookup_next_line(svb_lookup_next_line),
        .o_hit             (svb_hit),
        .o_claim           (svb_claim),
        .i_deliver_ready   (svb_deliver_ready),
        .o_deliver_valid   (svb_deliver_valid),
        .o_beat_valid      (svb_beat_valid),
        .o_beat            (svb_beat),
        .o_retry_valid     (svb_retry_valid),
        .o_retry           (svb_retry),
        .i_retry_ready     (svb_retry_ready),
        .i_kill_valid      (svb_kill_valid),
        .i_kill_addr       (svb_kill_addr),
        .i_pf_valid        (pf_valid),
        .i_pf_beat         (pf_beat),
        .i_alloc_valid     (alloc_valid),
        .i_alloc_addr      (alloc_addr),
        .i_alloc_stream    (alloc_stream),
        .i_alloc_gen       (alloc_gen),
        .o_alloc_ready     (alloc_ready),
        .o_alloc_entry     (alloc_entry),
        .i_probe_addr      (probe_addr),
        .o_probe_hit       (probe_hit),
        .o_end             (svb_end),
        .o_events          (svb_events)
    );

    // Stream engine
    pb_stream_engine #(
        .CORE_ID(core)
    ) u_stream_engine (
        .i_clk            (i_clk),
        .i_rst_n          (rst_n),
        .i_stream_en      (cfg.stream_en[core]),
        .i_shares         (log_shares),
        .i_log_ways       (cfg.log_ways),
        .i_windows        (log_window),
        .i_fetch_ptr_valid(fetch_ptr_valid),
        .i_fetch_ptr_addr (fetch_ptr_addr),
        .i_fetch_ptr      (fetch_ptr),
        .i_lookup_valid   (svb_lookup_valid),
        .i_lookup_addr    (svb_lookup_addr),
        .i_inval_valid    (svb_kill_valid),
        .i_inval_addr     (svb_kill_addr),
        .i_pf_valid       (pf_valid),
        .i_pf_beat        (pf_beat),
        .o_low_valid      (engine_low_valid),
        .o_low_req        (engine_low_req),
        .i_low_ready      (engine_low_ready),
        .o_alloc_valid    (alloc_valid),
        .o_alloc_addr     (alloc_addr),
        .o_alloc_stream   (alloc_stream),
        .o_alloc_gen      (alloc_gen),
        .i_alloc_ready    (alloc_ready),
        .i_alloc_entry    (alloc_entry),
        .o_probe_addr     (probe_addr),
        .i_probe_hit      (probe_hit),
        .i_end            (svb_end),
        .o_events         (engine_events)
    );

    // Log writer
    pb_log_writer #(
        .CORE_ID(core)
    ) u_log_writer (
        .i_clk         (i_clk),
        .i_rst_n       (rst_n),
        .i_log_en      (cfg.log_en[core]),
        .i_share       (cfg.log_share[core]),
        .i_log_ways    (cfg.log_ways),
        .i_retire_valid(retire_valid),
        .i_retire      (retire),
        .o_low_valid   (writer_low_valid),
        .o_low_req     (writer_low_req),
        .o_low_line    (writer_low_line),
        .i_low_ready   (writer_low_ready),
        .i_pf_valid    (pf_valid),
        .i_pf_beat     (pf_beat),
        .o_index_valid (index_valid[core]),
        .o_index_req   (index_req[core]),
        .i_index_ready (index_ready[core]),
        .o_window      (log_window[core]),
        .o_events      (writer_events)
    );

    // Share the low channel between log writes and stream requests
    pb_low_arb #(
        .CORE_ID(core)
    ) u_low_arb (
        .i_clk             (i_clk),
        .i_rst_n           (rst_n),
        .i_writer_valid    (writer_low_valid),
        .i_writer_req      (writer_low_req),
        .i_writer_line     (writer_low_line),
        .o_writer_ready    (writer_low_ready),
        .i_engine_valid    (engine_low_valid),
        .i_engine_req      (engine_low_req),
        .o_engine_ready    (engine_low_ready),
        .o_low_valid       (low_valid[core]),
        .o_low_req         (low_req[core]),
        .o_low_line        (low_line[core]),
        .i_low_ready       (low_ready[core])
    );

    assign o_fetch_credit[core] = fetch_credit && ports_open;
    assign o_data_credit[core]  = data_credit && ports_open;

    assign core_events[core] = port_events | svb_events | engine_events | writer_events;
  end

  // Crossbar
  pb_xbar u_xbar (
      .i_clk                 (i_clk),
      .i_rst_n               (rst_n),
      .i_port_fetch_valid    (port_fetch_valid),
      .i_port_fetch_req      (port_fetch_req),
      .o_port_fetch_ready    (port_fetch_ready),
      .i_port_data_valid     (port_data_valid),
      .i_port_data_req       (port_data_req),
      .i_port_data_line      (port_data_line),
      .o_port_data_ready     (port_data_ready),
      .i_port_low_valid      (low_valid),
      .i_port_low_req        (low_req),
      .i_port_low_line       (low_line),
      .o_port_low_ready      (low_ready),
      .i_port_index_valid    (index_valid),
      .i_port_index_req      (index_req),
      .o_port_index_ready    (index_ready),
      .i_port_promote_valid  (port_promote_valid),
      .i_port_promote        (port_promote),
      .o_port_promote_ready  (port_promote_ready),
      .i_port_snoop_rsp_valid(port_snoop_rsp_valid),
      .i_port_snoop_rsp      (port_snoop_rsp),
      .i_port_snoop_rsp_bank (port_snoop_rsp_bank),
      .o_fetch_valid         (bank_fetch_valid),
      .o_fetch_req           (bank_fetch_req),
      .i_fetch_ready         (bank_fetch_ready),
      .o_data_valid          (bank_data_valid),
      .o_data_req            (bank_data_req),
      .o_data_line           (bank_data_line),
      .i_data_ready          (bank_data_ready),
      .o_low_valid           (bank_low_valid),
      .o_low_req             (bank_low_req),
      .o_low_line            (bank_low_line),
      .i_low_ready           (bank_low_ready),
      .o_index_valid         (bank_index_valid),
      .o_index_req           (bank_index_req),
      .o_promote_valid       (bank_promote_valid),
      .o_promote             (bank_promote),
      .o_snoop_rsp_valid     (bank_snoop_rsp_valid),
      .o_snoop_rsp           (bank_snoop_rsp),
      .i_lane_valid          (bank_lane_valid),
      .i_lane_beat           (bank_lane_beat),
      .o_lane_ready          (bank_lane_ready),
      .o_port_lane_valid     (port_lane_valid),
      .o_port_lane_beat      (port_lane_beat),
      .o_port_lane_bank      (port_lane_bank),
      .i_port_lane_ready     (port_lane_ready)
  );

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    pb_bank #(
        .BANK_ID(bank)
    ) u_bank (
        .i_clk                (i_clk),
        .i_rst_n              (rst_n),
        .i_cfg                (cfg),
        .i_fetch_valid        (bank_fetch_valid[bank]),
        .o_fetch_ready        (bank_fetch_ready[bank]),
        .i_fetch_req          (bank_fetch_req[bank]),
        .i_data_valid         (bank_data_valid[bank]),
        .o_data_ready         (bank_data_ready[bank]),
        .i_data_req           (bank_data_req[bank]),
        .i_data_line          (bank_data_line[bank]),
        .i_low_valid          (bank_low_valid[bank]),
        .o_low_ready          (bank_low_ready[bank]),
        .i_low_req            (bank_low_req[bank]),
        .i_low_line           (bank_low_line[bank]),
        .i_index_valid        (bank_index_valid[bank]),
        .i_index_req          (bank_index_req[bank]),
        .i_promote_valid      (bank_promote_valid[bank]),
        .i_promote            (bank_promote[bank]),
        .o_lane_valid         (bank_lane_valid[bank]),
        .o_lane_beat          (bank_lane_beat[bank]),
        .i_lane_ready         (bank_lane_ready[bank]),
        .i_snoop_rsp_valid    (bank_snoop_rsp_valid[bank]),
        .i_snoop_rsp          (bank_snoop_rsp[bank]),
        .o_fab_req_valid      (fab_req_valid[bank]),
        .i_fab_req_ready      (fab_req_ready[bank]),
        .o_fab_req            (fab_req[bank]),
        .o_wb_valid           (wb_valid[bank]),
        .i_wb_ready           (wb_ready[bank]),
        .o_wb                 (wb[bank]),
        .i_fab_data_valid     (fab_data_valid[bank]),
        .i_fab_data           (fab_data[bank]),
        .i_fab_comp_valid     (fab_comp_valid[bank]),
        .i_fab_comp           (fab_comp[bank]),
        .i_ext_snoop_valid    (ext_snoop_valid[bank]),
        .o_ext_snoop_ready    (ext_snoop_ready[bank]),
        .i_ext_snoop          (ext_snoop[bank]),
        .o_ext_snoop_rsp_valid(ext_snoop_rsp_valid[bank]),
        .i_ext_snoop_rsp_ready(ext_snoop_rsp_ready[bank]),
        .o_ext_snoop_rsp      (ext_snoop_rsp[bank]),
        .o_comp_ack_valid     (comp_ack_valid[bank]),
        .i_comp_ack_ready     (comp_ack_ready[bank]),
        .o_comp_ack           (comp_ack[bank]),
        .o_stray_hold         (stray_hold[bank]),
        .i_comp_ack_done_valid(comp_ack_done_valid[bank]),
        .i_comp_ack_done      (comp_ack_done[bank]),
        .i_walk_valid         (walk_valid[bank]),
        .o_walk_ready         (walk_ready[bank]),
        .i_walk               (walk[bank]),
        .o_walk_rsp_valid     (walk_rsp_valid[bank]),
        .o_walk_rsp           (walk_rsp[bank]),
        .i_wb_collect         (wb_collect),
        .o_walk_wb_live       (walk_wb_live[bank]),
        .o_events             (bank_events[bank]),
        .o_err_valid          (bank_err_valid[bank]),
        .o_err                (bank_err[bank])
    );
  end

  // Fabric interface and writeback buffer
  pb_fabric_if u_fabric_if (
      .i_clk                (i_clk),
      .i_rst_n              (rst_n),
      .i_rst_pin_n          (i_rst_n),
      .i_accept             (init_done),
      .i_bank_req_valid     (fab_req_valid),
      .o_bank_req_ready     (fab_req_ready),
      .i_bank_req           (fab_req),
      .i_wb_valid           (wb_valid),
      .o_wb_ready           (wb_ready),
      .i_wb                 (wb),
      .o_fab_data_valid     (fab_data_valid),
      .o_fab_data           (fab_data),
      .o_fab_comp_valid     (fab_comp_valid),
      .o_fab_comp           (fab_comp),
      .o_ext_snoop_valid    (ext_snoop_valid),
      .i_ext_snoop_ready    (ext_snoop_ready),
      .o_ext_snoop          (ext_snoop),
      .i_ext_snoop_rsp_valid(ext_snoop_rsp_valid),
      .o_ext_snoop_rsp_ready(ext_snoop_rsp_ready),
      .i_ext_snoop_rsp      (ext_snoop_rsp),
      .i_comp_ack_valid     (comp_ack_valid),
      .o_comp_ack_ready     (comp_ack_ready),
      .i_comp_ack           (comp_ack),
      .o_comp_ack_done_valid(comp_ack_done_valid),
      .o_comp_ack_done      (comp_ack_done),
      .i_bank_stray_hold    (stray_hold),
      .o_fab_req_valid      (o_fab_req_valid),
      .i_fab_req_ready      (i_fab_req_ready),
      .o_fab_req            (o_fab_req),
      .i_fab_snp_valid      (i_fab_snp_valid),
      .o_fab_snp_ready      (fabric_snp_ready),
      .i_fab_snp            (i_fab_snp),
      .o_fab_rsp_valid      (o_fab_rsp_valid),
      .i_fab_rsp_ready      (i_fab_rsp_ready),
      .o_fab_rsp            (o_fab_rsp),
      .i_fab_din_valid      (i_fab_din_valid),
      .o_fab_din_ready      (fabric_din_ready),
      .i_fab_din            (i_fab_din),
      .o_fab_dout_valid     (o_fab_dout_valid),
      .i_fab_dout_ready     (i_fab_dout_ready),
      .o_fab_dout           (o_fab_dout),
      .i_fab_comp_valid     (i_fab_comp_valid),
      .o_fab_comp_ready     (fabric_comp_ready),
      .i_fab_comp           (i_fab_comp),
      .o_events             (fabric_events),
      .o_err_valid          (fabric_err_valid),
      .o_err                (fabric_err)
  );

  // Maintenance engine
  pb_maint u_maint (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cmd_valid     (maint_cmd_valid),
      .i_cmd           (maint_cmd),
      .o_status        (maint_status),
      .o_init_done     (init_done),
      .o_walk_valid    (walk_valid),
      .i_walk_ready    (walk_ready),
      .o_walk          (walk),
      .i_walk_rsp_valid(walk_rsp_valid),
      .i_walk_rsp      (walk_rsp),
      .i_walk_wb_live  (walk_wb_live),
      .o_wb_collect    (wb_collect)
  );

  // Route top-level errors. Unexpected snoop answers are caught by the
  // trackers in the banks, and log shares are checked by the registers.
  assign top_err_valid[TOP_ERR_FABRIC] = fabric_err_valid;
  assign top_err[TOP_ERR_FABRIC] = fabric_err;

  // Registers
  pb_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_rst_pin_n      (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .o_prdata         (o_prdata),
      .o_pready         (apb_ready),
      .o_pslverr        (o_pslverr),
      .o_cfg            (cfg),
      .o_maint_cmd_valid(maint_cmd_valid),
      .o_maint_cmd      (maint_cmd),
      .i_maint_status   (maint_status),
      .i_core_events    (core_events),
      .i_bank_events    (bank_events),
      .i_fabric_events  (fabric_events),
      .i_bank_err_valid (bank_err_valid),
      .i_bank_err       (bank_err),
      .i_top_err_valid  (top_err_valid),
      .i_top_err        (top_err),
      .o_irq            (o_irq)
  );

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= rst_n;

  // No port takes a transfer while the pin or the registered reset is low
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_shut
    a_core_shut :
    assert property (@(posedge i_clk) !i_rst_n || !rst_n |-> !o_fetch_credit[core] && !o_data_credit[core])
    else $error("pb_l2_top: core %0d credit handed out in reset", core);
  end

  a_ports_shut :
  assert property (@(posedge i_clk) !i_rst_n || !rst_n |->
    !o_fab_snp_ready && !o_fab_din_ready && !o_fab_comp_ready && !o_pready)
  else $error("pb_l2_top: fabric or APB ready in reset");

  // Nothing is offered to a core or taken from the fabric before the walk ends
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_check
    a_core_closed :
    assert property (@(posedge i_clk) disable iff (!rst_n || !check_en_r)
      !init_done |-> !o_fetch_credit[core] && !o_data_credit[core] &&
        !o_fetch_rsp_valid[core] && !o_data_rsp_valid[core] && !o_snoop_valid[core])
    else $error("pb_l2_top: core %0d port active before the initialization walk ended", core);
  end

  a_fabric_closed :
  assert property (@(posedge i_clk) disable iff (!rst_n || !check_en_r)
    !init_done |-> !o_fab_snp_ready && !o_fab_din_ready && !o_fab_comp_ready)
  else $error("pb_l2_top: fabric input taken before the initialization walk ended");

  // The banks see the log ways of the maintenance engine
  a_cfg_log_ways :
  assert property (@(posedge i_clk) disable iff (!rst_n || !check_en_r)
    cfg.log_ways == maint_status.log_ways && cfg.log_pending == maint_status.log_pending)
  else $error("pb_l2_top: configuration log ways differ from the maintenance engine");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    int walk_open;

    // Count walker operations each bank still owes an answer
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        walk_open <= 0;
      end else begin
        walk_open <= walk_open + int'(walk_valid[bank] && walk_ready[bank]) -
            int'(walk_rsp_valid[bank]);
      end
    end

    a_walk_rsp_owed :
    assert property (@(posedge i_clk) disable iff (!rst_n || !check_en_r) walk_rsp_valid[bank] |-> walk_open > 0)
    else $error("pb_l2_top: bank %0d answered a walker operation it was not given", bank);

    // Error records name the bank that made them
    a_err_bank :
    assert property (@(posedge i_clk) disable iff (!rst_n || !check_en_r)
      bank_err_valid[bank] |-> int'(bank_err[bank].rec.bank) == bank)
    else $error("pb_l2_top: bank %0d reported an error as bank %0d", bank, bank_err[bank].rec.bank);
  end
`endif

endmodule
