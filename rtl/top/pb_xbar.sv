// Crossbar between core ports and banks

module pb_xbar
  import pb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the cores
    input  logic               i_port_fetch_valid    [NUM_CORES],
    input  pb_bank_req_t       i_port_fetch_req      [NUM_CORES],
    output logic               o_port_fetch_ready    [NUM_CORES],
    input  logic               i_port_data_valid     [NUM_CORES],
    input  pb_bank_req_t       i_port_data_req       [NUM_CORES],
    input  pb_line_t           i_port_data_line      [NUM_CORES],
    output logic               o_port_data_ready     [NUM_CORES],
    input  logic               i_port_low_valid      [NUM_CORES],
    input  pb_bank_req_t       i_port_low_req        [NUM_CORES],
    input  pb_line_t           i_port_low_line       [NUM_CORES],
    output logic               o_port_low_ready      [NUM_CORES],
    input  logic               i_port_index_valid    [NUM_CORES],
    input  pb_bank_req_t       i_port_index_req      [NUM_CORES],
    output logic               o_port_index_ready    [NUM_CORES],
    input  logic               i_port_promote_valid  [NUM_CORES],
    input  pb_promote_t        i_port_promote        [NUM_CORES],
    output logic               o_port_promote_ready  [NUM_CORES],
    input  logic               i_port_snoop_rsp_valid[NUM_CORES],
    input  pb_bank_snoop_rsp_t i_port_snoop_rsp      [NUM_CORES],
    input  pb_bank_t           i_port_snoop_rsp_bank [NUM_CORES],

    // Requests into the banks
    output logic               o_fetch_valid    [NUM_BANKS][NUM_CORES],
    output pb_bank_req_t       o_fetch_req      [NUM_BANKS][NUM_CORES],
    input  logic               i_fetch_ready    [NUM_BANKS][NUM_CORES],
    output logic               o_data_valid     [NUM_BANKS][NUM_CORES],
    output pb_bank_req_t       o_data_req       [NUM_BANKS][NUM_CORES],
    output pb_line_t           o_data_line      [NUM_BANKS][NUM_CORES],
    input  logic               i_data_ready     [NUM_BANKS][NUM_CORES],
    output logic               o_low_valid      [NUM_BANKS][NUM_CORES],
    output pb_bank_req_t       o_low_req        [NUM_BANKS][NUM_CORES],
    output pb_line_t           o_low_line       [NUM_BANKS][NUM_CORES],
    input  logic               i_low_ready      [NUM_BANKS][NUM_CORES],
    output logic               o_index_valid    [NUM_BANKS],
    output pb_bank_req_t       o_index_req      [NUM_BANKS],
    output logic               o_promote_valid  [NUM_BANKS],
    output pb_promote_t        o_promote        [NUM_BANKS],
    output logic               o_snoop_rsp_valid[NUM_BANKS][NUM_CORES],
    output pb_bank_snoop_rsp_t o_snoop_rsp      [NUM_BANKS][NUM_CORES],

    // Response lanes from the banks
    input  logic          i_lane_valid[NUM_BANKS][NUM_CORES][NUM_LANES],
    input  pb_lane_beat_t i_lane_beat [NUM_BANKS][NUM_CORES][NUM_LANES],
    output logic          o_lane_ready[NUM_BANKS][NUM_CORES][NUM_LANES],

    // Response lanes toward the cores
    output logic          o_port_lane_valid[NUM_CORES][NUM_LANES],
    output pb_lane_beat_t o_port_lane_beat [NUM_CORES][NUM_LANES],
    output pb_bank_t      o_port_lane_bank [NUM_CORES][NUM_LANES],
    input  logic          i_port_lane_ready[NUM_CORES][NUM_LANES]
);

  localparam int INDEX_W = $bits(pb_bank_req_t);
  localparam int PROMOTE_W = $bits(pb_promote_t);

  // Bank of each request
  pb_bank_t                      fetch_bank   [NUM_CORES];
  pb_bank_t                      data_bank    [NUM_CORES];
  pb_bank_t                      low_bank     [NUM_CORES];
  pb_bank_t                      index_bank   [NUM_CORES];
  pb_bank_t                      promote_bank [NUM_CORES];

  // Index updates and promotions as plain vectors
  logic          [  INDEX_W-1:0] index_in     [NUM_CORES];
  logic          [  INDEX_W-1:0] index_out    [NUM_BANKS];
  logic          [PROMOTE_W-1:0] promote_in   [NUM_CORES];
  logic          [PROMOTE_W-1:0] promote_out  [NUM_BANKS];

  // Lanes regrouped by core and lane
  logic                          lane_in_valid[NUM_CORES] [NUM_LANES][NUM_BANKS];
  pb_lane_beat_t                 lane_in_beat [NUM_CORES] [NUM_LANES][NUM_BANKS];
  logic                          lane_in_ready[NUM_CORES] [NUM_LANES][NUM_BANKS];

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      fetch_bank[core]   = pb_addr_bank(i_port_fetch_req[core].addr);
      data_bank[core]    = pb_addr_bank(i_port_data_req[core].addr);
      low_bank[core]     = pb_addr_bank(i_port_low_req[core].addr);
      index_bank[core]   = pb_addr_bank(i_port_index_req[core].addr);
      promote_bank[core] = pb_addr_bank(i_port_promote[core].addr);

      // Route log operations by their log line
      if (i_port_low_req[core].op == RQ_LOG_READ || i_port_low_req[core].op == RQ_LOG_WRITE) begin
        low_bank[core] = pb_log_bank(i_port_low_req[core].log_line);
      end
    end
  end

  // Steer each core's request channels to the queue of its bank. A channel
  // offers one request at a time in the order it was sent, and the bank
  // queue keeps that order.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        o_fetch_valid[bank][core] = i_port_fetch_valid[core] &&
            (fetch_bank[core] == pb_bank_t'(bank));
        o_fetch_req[bank][core] = i_port_fetch_req[core];
        o_data_valid[bank][core] = i_port_data_valid[core] && (data_bank[core] == pb_bank_t'(bank));
        o_data_req[bank][core] = i_port_data_req[core];
        o_data_line[bank][core] = i_port_data_line[core];
        o_low_valid[bank][core] = i_port_low_valid[core] && (low_bank[core] == pb_bank_t'(bank));
        o_low_req[bank][core] = i_port_low_req[core];
        o_low_line[bank][core] = i_port_low_line[core];
        o_snoop_rsp_valid[bank][core] = i_port_snoop_rsp_valid[core] &&
            (i_port_snoop_rsp_bank[core] == pb_bank_t'(bank));
        o_snoop_rsp[bank][core] = i_port_snoop_rsp[core];
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      o_port_fetch_ready[core] = i_fetch_ready[fetch_bank[core]][core];
      o_port_data_ready[core]  = i_data_ready[data_bank[core]][core];
      o_port_low_ready[core]   = i_low_ready[low_bank[core]][core];
    end
  end

  // Index updates, one per bank and cycle
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      index_in[core] = i_port_index_req[core];
    end
  end

  pb_xbar_pick #(
      .WIDTH(INDEX_W)
  ) u_index (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_port_index_valid),
      .i_bank (index_bank),
      .i_data (index_in),
      .o_ready(o_port_index_ready),
      .o_valid(o_index_valid),
      .o_data (index_out)
  );

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_index_req[bank] = pb_bank_req_t'(index_out[bank]);
    end
  end

  // Promotions, one per bank and cycle
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      promote_in[core] = i_port_promote[core];
    end
  end

  pb_xbar_pick #(
      .WIDTH(PROMOTE_W)
  ) u_promote (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_port_promote_valid),
      .i_bank (promote_bank),
      .i_data (promote_in),
      .o_ready(o_port_promote_ready),
      .o_valid(o_promote_valid),
      .o_data (promote_out)
  );

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_promote[bank] = pb_promote_t'(promote_out[bank]);
    end
  end

  // Merge the lanes of all banks toward each core
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          lane_in_valid[core][lane][bank] = i_lane_valid[bank][core][lane];
          lane_in_beat[core][lane][bank]  = i_lane_beat[bank][core][lane];
          o_lane_ready[bank][core][lane]  = lane_in_ready[core][lane][bank];
        end
      end
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      pb_xbar_lane u_lane (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(lane_in_valid[core][lane]),
          .i_beat (lane_in_beat[core][lane]),
          .o_ready(lane_in_ready[core][lane]),
          .o_valid(o_port_lane_valid[core][lane]),
          .o_beat (o_port_lane_beat[core][lane]),
          .o_bank (o_port_lane_bank[core][lane]),
          .i_ready(i_port_lane_ready[core][lane])
      );
    end
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_check
    logic         fetch_held_r;
    logic         data_held_r;
    logic         low_held_r;
    pb_bank_req_t fetch_req_r;
    pb_bank_req_t data_req_r;
    pb_bank_req_t low_req_r;

    // Copy each waiting request, because in Verilator 5.052 a $stable inside a
    // generate loop tests the wrong iteration
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fetch_held_r <= 1'b0;
        data_held_r  <= 1'b0;
        low_held_r   <= 1'b0;
      end else begin
        fetch_held_r <= i_port_fetch_valid[core] && !o_port_fetch_ready[core];
        data_held_r  <= i_port_data_valid[core] && !o_port_data_ready[core];
        low_held_r   <= i_port_low_valid[core] && !o_port_low_ready[core];
      end
      fetch_req_r <= i_port_fetch_req[core];
      data_req_r  <= i_port_data_req[core];
      low_req_r   <= i_port_low_req[core];
    end

    // Each channel carries only its own operations
    a_fetch_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_port_fetch_valid[core] |-> i_port_fetch_req[core].op inside {RQ_FETCH, RQ_NOTICE} &&
        i_port_fetch_req[core].core == pb_core_t'(core))
    else $error("pb_xbar: core %0d fetch channel carries op %0d", core, i_port_fetch_req[core].op);

    a_data_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_port_data_valid[core] |-> i_port_data_req[core].op inside {RQ_READ_SHARED,
        RQ_READ_UNIQUE, RQ_UPGRADE, RQ_WRITEBACK, RQ_CBO_CLEAN, RQ_CBO_FLUSH, RQ_CBO_INVAL} &&
        i_port_data_req[core].core == pb_core_t'(core))
    else $error("pb_xbar: core %0d data channel carries op %0d", core, i_port_data_req[core].op);

    a_low_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_port_low_valid[core] |-> i_port_low_req[core].op inside {RQ_PREFETCH, RQ_LOG_READ,
        RQ_LOG_WRITE} && i_port_low_req[core].core == pb_core_t'(core))
    else $error("pb_xbar: core %0d low channel carries op %0d", core, i_port_low_req[core].op);

    a_index_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_port_index_valid[core] |-> i_port_index_req[core].op == RQ_INDEX_UPDATE)
    else $error("pb_xbar: core %0d index channel carries op %0d", core, i_port_index_req[core].op);

    // Requests wait unchanged for their bank
    a_fetch_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      fetch_held_r |-> i_port_fetch_valid[core] && i_port_fetch_req[core] == fetch_req_r)
    else $error("pb_xbar: core %0d dropped or changed a fetch before it was taken", core);

    a_data_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      data_held_r |-> i_port_data_valid[core] && i_port_data_req[core] == data_req_r)
    else $error("pb_xbar: core %0d dropped or changed a data request before it was taken", core);

    a_low_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      low_held_r |-> i_port_low_valid[core] && i_port_low_req[core] == low_req_r)
    else $error("pb_xbar: core %0d dropped or changed a low request before it was taken", core);

    // A victim shares the bank of the line that names it
    a_fetch_victim_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_port_fetch_valid[core] && i_port_fetch_req[core].victim_valid |->
        pb_addr_bank(
        i_port_fetch_req[core].victim
    ) == fetch_bank[core])
    else
      $error(
          "pb_xbar: core %0d fetch of %h names victim %h of another bank",
          core,
          i_port_fetch_req[core].addr,
          i_port_fetch_req[core].victim
      );

    a_promote_victim_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_port_promote_valid[core] && i_port_promote[core].victim_valid |->
        pb_addr_bank(
        i_port_promote[core].victim
    ) == promote_bank[core])
    else
      $error(
          "pb_xbar: core %0d promotion of %h names victim %h of another bank",
          core,
          i_port_promote[core].addr,
          i_port_promote[core].victim
      );

    a_snoop_rsp_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_port_snoop_rsp_valid[core] |-> int'(i_port_snoop_rsp_bank[core]) < NUM_BANKS &&
        i_port_snoop_rsp[core].core == pb_core_t'(core))
    else $error("pb_xbar: core %0d snoop answer for bank %0d", core, i_port_snoop_rsp_bank[core]);
  end
`endif

endmodule
