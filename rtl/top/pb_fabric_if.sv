// Fabric interface

module pb_fabric_if
  import pb_pkg::*;
  import pb_fabric_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_pin_n,
    input logic i_accept,

    // Reads and maintenance requests from the banks
    input  logic        [NUM_BANKS-1:0] i_bank_req_valid,
    output logic        [NUM_BANKS-1:0] o_bank_req_ready,
    input  pb_fab_req_t                 i_bank_req      [NUM_BANKS],

    // Writeback buffer pushes
    input  logic        [NUM_BANKS-1:0] i_wb_valid,
    output logic        [NUM_BANKS-1:0] o_wb_ready,
    input  pb_wb_push_t                 i_wb      [NUM_BANKS],

    // Read data and completions toward the banks
    output logic            [NUM_BANKS-1:0] o_fab_data_valid,
    output pb_fab_data_in_t                 o_fab_data      [NUM_BANKS],
    output logic            [NUM_BANKS-1:0] o_fab_comp_valid,
    output pb_fab_comp_t                    o_fab_comp      [NUM_BANKS],

    // External snoops and their answers
    output logic              [NUM_BANKS-1:0] o_ext_snoop_valid,
    input  logic              [NUM_BANKS-1:0] i_ext_snoop_ready,
    output pb_fab_snoop_t                     o_ext_snoop          [NUM_BANKS],
    input  logic              [NUM_BANKS-1:0] i_ext_snoop_rsp_valid,
    output logic              [NUM_BANKS-1:0] o_ext_snoop_rsp_ready,
    input  pb_ext_snoop_rsp_t                 i_ext_snoop_rsp      [NUM_BANKS],

    // CompAcks from the banks
    input  logic       [NUM_BANKS-1:0] i_comp_ack_valid,
    output logic       [NUM_BANKS-1:0] o_comp_ack_ready,
    input  pb_fab_id_t                 i_comp_ack           [NUM_BANKS],
    output logic       [NUM_BANKS-1:0] o_comp_ack_done_valid,
    output pb_mshr_t                   o_comp_ack_done      [NUM_BANKS],
    input  logic       [NUM_BANKS-1:0] i_bank_stray_hold,

    // Fabric port
    output logic             o_fab_req_valid,
    input  logic             i_fab_req_ready,
    output pb_fab_req_t      o_fab_req,
    input  logic             i_fab_snp_valid,
    output logic             o_fab_snp_ready,
    input  pb_fab_snoop_t    i_fab_snp,
    output logic             o_fab_rsp_valid,
    input  logic             i_fab_rsp_ready,
    output pb_fab_rsp_out_t  o_fab_rsp,
    input  logic             i_fab_din_valid,
    output logic             o_fab_din_ready,
    input  pb_fab_data_in_t  i_fab_din,
    output logic             o_fab_dout_valid,
    input  logic             i_fab_dout_ready,
    output pb_fab_data_out_t o_fab_dout,
    input  logic             i_fab_comp_valid,
    output logic             o_fab_comp_ready,
    input  pb_fab_comp_t     i_fab_comp,

    // Events and errors
    output pb_fabric_events_t o_events,
    output logic              o_err_valid,
    output pb_err_rec_t       o_err
);

  localparam int SOURCES = NUM_BANKS + 1;
  localparam int WB_SOURCE = NUM_BANKS;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int BANK_IDX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int AGE_W = $clog2(AGING_LIMIT + 1);
  localparam logic [AGE_W-1:0] AGE_AGED = AGE_W'(AGING_LIMIT);
  localparam int SNOOP_IN_DEPTH = 2;
  localparam int RSP_OUT_DEPTH = 2;
  localparam int SNOOP_COUNT_W = $clog2(SNOOP_IN_DEPTH + 1);
  localparam int RSP_COUNT_W = $clog2(RSP_OUT_DEPTH + 1);
  localparam pb_fab_id_t ID_UPPER_MASK = ~pb_fab_id_t'((1 << TXN_ID_W) - 1);

  // Error record of a stray ID
  function automatic pb_err_rec_t id_error(pb_bank_t bank);
    pb_err_rec_t record;
    record      = '0;
    record.kind = ERR_FABRIC_ID;
    record.bank = bank;
    return record;
  endfunction

  // Request arbitration
  logic              [                SOURCES-1:0] low_waiting;
  logic              [                SOURCES-1:0] aged;
  logic              [                SOURCES-1:0] taken;
  logic              [                  AGE_W-1:0] age_r             [  SOURCES];
  logic              [                SOURCES-1:0] demand_req;
  logic              [                SOURCES-1:0] demand_grant;
  logic              [               SOURCE_W-1:0] demand_idx;
  logic                                            demand_any;
  logic              [              NUM_BANKS-1:0] prefetch_req;
  logic              [              NUM_BANKS-1:0] prefetch_grant;
  logic              [             BANK_IDX_W-1:0] prefetch_idx;
  logic                                            prefetch_any;
  logic                                            wb_plain;
  logic                                            load_ok;
  logic                                            demand_go;
  logic                                            wb_go;
  logic                                            prefetch_go;
  logic                                            req_load;
  pb_fab_req_t                                     req_next;
  logic                                            req_fire;
  logic                                            req_valid_r;
  pb_fab_req_t                                     req_r;
  logic                                            req_from_wb_r;
  logic                                            req_aged_r;

  // Writeback buffer
  logic                                            wb_req_waiting;
  logic                                            wb_req_valid;
  pb_fab_req_t                                     wb_req;
  logic                                            snp_has_data;
  logic                                            snp_ready;
  logic              [             WB_COUNT_W-1:0] wb_lines;

  // Snoops in
  logic                                            snp_push;
  logic                                            snp_pop;
  logic                                            snp_full;
  logic                                            snp_empty;
  logic              [          SNOOP_COUNT_W-1:0] snp_count;
  pb_fab_snoop_t                                   snp_head;
  pb_bank_t                                        snp_head_bank;

  // Read data and completions in
  pb_txn_id_t                                      din_in_txn;
  pb_txn_id_t                                      comp_in_txn;
  pb_txn_id_t                                      din_txn;
  pb_txn_id_t                                      comp_txn;
  logic                                            din_fire;
  logic                                            din_stray;
  logic                                            din_valid_r;
  pb_fab_data_in_t                                 din_r;
  logic                                            comp_fire;
  logic                                            comp_stray;
  logic                                            comp_valid_r;
  pb_fab_comp_t                                    comp_r;
  logic                                            stray_ack_r;
  pb_fab_id_t                                      stray_ack_id_r;
  logic                                            din_error;
  logic                                            comp_error;
  logic                                            comp_error_held_r;
  pb_bank_t                                        comp_error_bank_r;
  logic                                            err_valid_r;
  pb_err_rec_t                                     err_r;

  // CompAcks not yet on the pins
  logic              [         MSHRS_PER_BANK-1:0] ack_pending_r     [NUM_BANKS];
  logic              [              NUM_BANKS-1:0] ack_blocked;
  pb_txn_id_t                                      ack_push_txn;
  pb_txn_id_t                                      ack_pop_txn;
  logic                                            ack_push;
  logic                                            ack_pop;
  logic              [              NUM_BANKS-1:0] ack_done_valid_r;
  pb_mshr_t                                        ack_done_r;

  // Snoop answers and responses out
  logic              [              NUM_BANKS-1:0] answer_grant;
  logic              [             BANK_IDX_W-1:0] answer_idx;
  logic                                            answer_any;
  logic                                            answer_load;
  logic                                            answer_commit;
  logic                                            answer_valid_r;
  pb_ext_snoop_rsp_t                               answer_r;
  logic              [                SOURCES-1:0] rsp_req;
  logic              [                SOURCES-1:0] rsp_grant;
  logic              [               SOURCE_W-1:0] rsp_idx;
  logic                                            rsp_any;
  logic                                            rsp_go;
  logic                                            stray_ack_go;
  logic                                            rsp_push;
  pb_fab_rsp_out_t                                 rsp_wdata;
  logic              [$bits(pb_fab_rsp_out_t)-1:0] rsp_rdata;
  logic                                            rsp_full;
  logic                                            rsp_empty;
  logic              [            RSP_COUNT_W-1:0] rsp_count;
  logic                                            rsp_pop;
  logic                                            snp_rsp_sent;

  // Age the low classes
  for (genvar source = 0; source < SOURCES; source++) begin : g_age
    if (source == WB_SOURCE) begin : g_wb
      assign low_waiting[source] = wb_req_waiting;
    end else begin : g_bank
      assign low_waiting[source] = i_bank_req_valid[source] && i_bank_req[source].prefetch;
    end

    assign aged[source] = (age_r[source] == AGE_AGED);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        age_r[source] <= '0;
      end else if (taken[source] || !low_waiting[source]) begin
        age_r[source] <= '0;
      end else if (!aged[source]) begin
        age_r[source] <= age_r[source] + 1'b1;
      end
    end
  end

  // Sort the sources into demand, writeback and prefetch classes. A request
  // waits while the CompAck of the previous use of its ID is still queued, so
  // that the fabric never sees the ID reused ahead of that CompAck.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_classes
    pb_txn_id_t request_txn;
    assign request_txn = pb_txn_id_t'(i_bank_req[bank].id[TXN_ID_W-1:0]);
    assign ack_blocked[bank] = ack_pending_r[bank][request_txn.mshr];
    assign demand_req[bank] = i_bank_req_valid[bank] && !ack_blocked[bank] &&
        (!i_bank_req[bank].prefetch || aged[bank]);
    assign prefetch_req[bank] = i_bank_req_valid[bank] && !ack_blocked[bank] &&
        i_bank_req[bank].prefetch && !aged[bank];
  end

  assign demand_req[WB_SOURCE] = wb_req_valid && aged[WB_SOURCE];
  assign wb_plain = wb_req_valid && !aged[WB_SOURCE];

  pb_rr_arb #(
      .N(SOURCES)
  ) u_demand_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (demand_req),
      .i_advance  (demand_go),
      .o_grant    (demand_grant),
      .o_grant_idx(demand_idx),
      .o_any      (demand_any)
  );

  pb_rr_arb #(
      .N(NUM_BANKS)
  ) u_prefetch_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (prefetch_req),
      .i_advance  (prefetch_go),
      .o_grant    (prefetch_grant),
      .o_grant_idx(prefetch_idx),
      .o_any      (prefetch_any)
  );

  assign load_ok = !req_valid_r || i_fab_req_ready;
  assign demand_go = load_ok && demand_any;
  assign wb_go = load_ok && !demand_any && wb_plain;
  assign prefetch_go = load_ok && !demand_any && !wb_plain && prefetch_any;
  assign req_load = demand_go || wb_go || prefetch_go;

  assign taken = ({SOURCES{demand_go}} & demand_grant) |
      ({SOURCES{prefetch_go}} & {1'b0, prefetch_grant}) | (SOURCES'(wb_go) << WB_SOURCE);
  assign o_bank_req_ready = taken[NUM_BANKS-1:0];

  always_comb begin
    if (taken[WB_SOURCE]) begin
      req_next = wb_req;
    end else if (demand_go) begin
      req_next = i_bank_req[BANK_IDX_W'(demand_idx)];
    end else begin
      req_next = i_bank_req[prefetch_idx];
    end
  end

  // Register the request pins
  assign req_fire = req_valid_r && i_fab_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r   <= 1'b0;
      req_from_wb_r <= 1'b0;
      req_aged_r    <= 1'b0;
    end else if (req_load) begin
      req_valid_r   <= 1'b1;
      req_from_wb_r <= taken[WB_SOURCE];
      req_aged_r    <= |(taken & aged & low_waiting);
    end else if (req_fire) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_r <= req_next;
    end
  end

  assign o_fab_req_valid = req_valid_r;
  assign o_fab_req = req_r;

  // Writeback buffer and data out
  pb_wb_buffer u_wb_buffer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push_valid    (i_wb_valid),
      .o_push_ready    (o_wb_ready),
      .i_push          (i_wb),
      .o_req_waiting   (wb_req_waiting),
      .o_req_valid     (wb_req_valid),
      .o_req           (wb_req),
      .i_req_take      (taken[WB_SOURCE]),
      .i_req_sent      (req_fire && req_from_wb_r),
      .i_snp_valid     (answer_valid_r),
      .i_snp_src       (answer_r.src),
      .i_snp_txn       (answer_r.wb_txn),
      .i_snp_cancel    (answer_r.cancel_wb),
      .i_snp_id        (answer_r.id),
      .i_snp_line      (answer_r.line),
      .o_snp_has_data  (snp_has_data),
      .o_snp_ready     (snp_ready),
      .i_snp_commit    (answer_commit),
      .i_snp_rsp_sent  (snp_rsp_sent),
      .i_comp_valid    (comp_valid_r && (comp_txn.slot == TXN_WRITEBACK)),
      .i_comp_txn      (comp_txn),
      .o_fab_dout_valid(o_fab_dout_valid),
      .i_fab_dout_ready(i_fab_dout_ready),
      .o_fab_dout      (o_fab_dout),
      .o_lines         (wb_lines)
  );

  // Queue snoops in and route them by the address bank bits
  assign o_fab_snp_ready = i_accept && !snp_full;
  assign snp_push = i_fab_snp_valid && o_fab_snp_ready;

  pb_fifo #(
      .WIDTH($bits(pb_fab_snoop_t)),
      .DEPTH(SNOOP_IN_DEPTH)
  ) u_snoop_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (snp_push),
      .i_wdata(i_fab_snp),
      .o_full (snp_full),
      .i_pop  (snp_pop),
      .o_rdata(snp_head),
      .o_empty(snp_empty),
      .o_count(snp_count)
  );

  assign snp_head_bank = pb_addr_bank(snp_head.addr);
  assign snp_pop = !snp_empty && i_ext_snoop_ready[snp_head_bank];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_snoop_route
    assign o_ext_snoop_valid[bank] = !snp_empty && (snp_head_bank == pb_bank_t'(bank));
    assign o_ext_snoop[bank] = snp_head;
  end

  // Classify IDs that name no bank of this build
  assign din_in_txn  = pb_txn_id_t'(i_fab_din.id[TXN_ID_W-1:0]);
  assign comp_in_txn = pb_txn_id_t'(i_fab_comp.id[TXN_ID_W-1:0]);

  always_comb begin
    din_stray  = (i_fab_din.id & ID_UPPER_MASK) != '0;
    comp_stray = (i_fab_comp.id & ID_UPPER_MASK) != '0;
    if ((1 << BANK_W) > NUM_BANKS) begin
      din_stray  = din_stray || (int'(din_in_txn.bank) >= NUM_BANKS);
      comp_stray = comp_stray || (int'(comp_in_txn.bank) >= NUM_BANKS);
    end
  end

  // Take read data and completions. A stray read beat 1 owes a CompAck, and
  // the port waits while one is owed so that a second cannot be lost. It
  // also waits while a bank's queue of stray CompAcks is nearly full.
  assign o_fab_din_ready = i_accept && !stray_ack_r && !(|i_bank_stray_hold);
  assign o_fab_comp_ready = i_accept && !comp_error_held_r;
  assign din_fire = i_fab_din_valid && o_fab_din_ready;
  assign comp_fire = i_fab_comp_valid && o_fab_comp_ready;
  assign din_error = din_fire && din_stray && i_fab_din.beat;
  assign comp_error = comp_fire && comp_stray;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      din_valid_r  <= 1'b0;
      comp_valid_r <= 1'b0;
    end else begin
      din_valid_r  <= din_fire && !din_stray;
      comp_valid_r <= comp_fire && !comp_stray;
    end
  end

  always_ff @(posedge i_clk) begin
    if (din_fire) begin
      din_r <= i_fab_din;
    end
    if (comp_fire) begin
      comp_r <= i_fab_comp;
    end
  end

  assign din_txn  = pb_txn_id_t'(din_r.id[TXN_ID_W-1:0]);
  assign comp_txn = pb_txn_id_t'(comp_r.id[TXN_ID_W-1:0]);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_data_route
    assign o_fab_data_valid[bank] = din_valid_r && (din_txn.bank == pb_bank_t'(bank));
    assign o_fab_data[bank] = din_r;
    assign o_fab_comp_valid[bank] = comp_valid_r && (comp_txn.bank == pb_bank_t'(bank));
    assign o_fab_comp[bank] = comp_r;
  end

  // Owe a CompAck for stray read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stray_ack_r    <= 1'b0;
      stray_ack_id_r <= '0;
    end else if (din_error) begin
      stray_ack_r    <= 1'b1;
      stray_ack_id_r <= i_fab_din.id;
    end else if (stray_ack_go) begin
      stray_ack_r <= 1'b0;
    end
  end

  // Report stray IDs, one record a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r       <= 1'b0;
      err_r             <= '0;
      comp_error_held_r <= 1'b0;
      comp_error_bank_r <= '0;
    end else begin
      err_valid_r <= din_error || comp_error || comp_error_held_r;
      if (din_error) begin
        err_r <= id_error(din_in_txn.bank);
      end else if (comp_error_held_r) begin
        err_r <= id_error(comp_error_bank_r);
      end else if (comp_error) begin
        err_r <= id_error(comp_in_txn.bank);
      end
      if (din_error && comp_error) begin
        comp_error_held_r <= 1'b1;
        comp_error_bank_r <= comp_in_txn.bank;
      end else if (!din_error) begin
        comp_error_held_r <= 1'b0;
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Hold one snoop answer from the banks
  pb_rr_arb #(
      .N(NUM_BANKS)
  ) u_answer_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ext_snoop_rsp_valid),
      .i_advance  (answer_load),
      .o_grant    (answer_grant),
      .o_grant_idx(answer_idx),
      .o_any      (answer_any)
  );

  assign answer_load = answer_any && (!answer_valid_r || answer_commit);
  assign o_ext_snoop_rsp_ready = answer_grant & {NUM_BANKS{answer_load}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_valid_r <= 1'b0;
    end else if (answer_load) begin
      answer_valid_r <= 1'b1;
    end else if (answer_commit) begin
      answer_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (answer_load) begin
      answer_r <= i_ext_snoop_rsp[answer_idx];
    end
  end

  // Choose the next response. An owed CompAck goes first, and the banks'
  // CompAcks and the held snoop answer share the rest in round robin. The
  // answer joins only once its data path is ready.
  assign rsp_req = {answer_valid_r && snp_ready, i_comp_ack_valid};

  pb_rr_arb #(
      .N(SOURCES)
  ) u_rsp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rsp_req),
      .i_advance  (rsp_go),
      .o_grant    (rsp_grant),
      .o_grant_idx(rsp_idx),
      .o_any      (rsp_any)
  );

  assign stray_ack_go = stray_ack_r && !rsp_full;
  assign rsp_go = rsp_any && !rsp_full && !stray_ack_r;
  assign rsp_push = stray_ack_go || rsp_go;
  assign answer_commit = rsp_go && rsp_grant[WB_SOURCE];
  assign o_comp_ack_ready = rsp_grant[NUM_BANKS-1:0] & {NUM_BANKS{rsp_go}};

  always_comb begin
    rsp_wdata      = '0;
    rsp_wdata.kind = FRSP_COMP_ACK;
    if (stray_ack_r) begin
      rsp_wdata.id = stray_ack_id_r;
    end else if (rsp_grant[WB_SOURCE]) begin
      rsp_wdata.kind        = FRSP_SNOOP;
      rsp_wdata.id          = answer_r.id;
      rsp_wdata.has_data    = snp_has_data;
      rsp_wdata.kept_shared = answer_r.kept_shared;
    end else begin
      rsp_wdata.id = i_comp_ack[BANK_IDX_W'(rsp_idx)];
    end
  end

  pb_fifo #(
      .WIDTH($bits(pb_fab_rsp_out_t)),
      .DEPTH(RSP_OUT_DEPTH)
  ) u_rsp_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rsp_push),
      .i_wdata(rsp_wdata),
      .o_full (rsp_full),
      .i_pop  (rsp_pop),
      .o_rdata(rsp_rdata),
      .o_empty(rsp_empty),
      .o_count(rsp_count)
  );

  assign o_fab_rsp_valid = !rsp_empty;
  assign o_fab_rsp = pb_fab_rsp_out_t'(rsp_rdata);
  assign rsp_pop = o_fab_rsp_valid && i_fab_rsp_ready;
  assign snp_rsp_sent = rsp_pop && (o_fab_rsp.kind == FRSP_SNOOP) && o_fab_rsp.has_data;

  // Track bank CompAcks until they leave on the pins
  assign ack_push = rsp_go && !rsp_grant[WB_SOURCE];
  assign ack_push_txn = pb_txn_id_t'(rsp_wdata.id[TXN_ID_W-1:0]);
  assign ack_pop = rsp_pop && (o_fab_rsp.kind == FRSP_COMP_ACK) &&
      ((o_fab_rsp.id & ID_UPPER_MASK) == '0);
  assign ack_pop_txn = pb_txn_id_t'(o_fab_rsp.id[TXN_ID_W-1:0]);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_ack_pending
    for (genvar mshr = 0; mshr < MSHRS_PER_BANK; mshr++) begin : g_mshr
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ack_pending_r[bank][mshr] <= 1'b0;
        end else if (ack_push && ack_push_txn.bank == pb_bank_t'(bank) &&
                     ack_push_txn.mshr == pb_mshr_t'(mshr)) begin
          ack_pending_r[bank][mshr] <= 1'b1;
        end else if (ack_pop && ack_pop_txn.bank == pb_bank_t'(bank) &&
                     ack_pop_txn.mshr == pb_mshr_t'(mshr)) begin
          ack_pending_r[bank][mshr] <= 1'b0;
        end
      end
    end
  end

  // Tell each bank which of its CompAcks has left on the pins, so that the
  // MSHR holds its line until then
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!i_rst_n) begin
        ack_done_valid_r[bank] <= 1'b0;
      end else begin
        ack_done_valid_r[bank] <= ack_pop && (ack_pop_txn.bank == pb_bank_t'(bank));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_pop) begin
      ack_done_r <= ack_pop_txn.mshr;
    end
  end

  assign o_comp_ack_done_valid = ack_done_valid_r;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_ack_done
    assign o_comp_ack_done[bank] = ack_done_r;
  end

  // Fill levels and the spare arbiter index bit are not needed here
  logic unused_status;
  assign unused_status = ^{snp_count, rsp_count, demand_idx, rsp_idx, din_txn.mshr, din_txn.slot,
                           comp_txn.mshr, din_in_txn.mshr, din_in_txn.slot, comp_in_txn.mshr,
                           comp_in_txn.slot, ack_push_txn.slot, ack_pop_txn.slot};

  // Count events
  always_comb begin
    o_events = '0;
    o_events.req_read     = req_fire && !req_r.prefetch &&
        ((req_r.op == FREQ_READ_SHARED) || (req_r.op == FREQ_READ_UNIQUE));
    o_events.req_prefetch = req_fire && req_r.prefetch;
    o_events.req_cmo      = req_fire && ((req_r.op == FREQ_CLEAN_SHARED) ||
        (req_r.op == FREQ_CLEAN_INVALID) || (req_r.op == FREQ_MAKE_INVALID));
    o_events.req_write    = req_fire &&
        ((req_r.op == FREQ_WRITEBACK) || (req_r.op == FREQ_WRITE_CLEAN));
    o_events.req_evict = req_fire && (req_r.op == FREQ_EVICT);
    o_events.req_aged = req_fire && req_aged_r;
    o_events.snoop = snp_push;
    o_events.snoop_data = answer_commit && snp_has_data;
    o_events.fabric_id_error = err_valid_r;
    o_events.wb_lines = wb_lines;
    o_events.snoop_unique = snp_push && (i_fab_snp.op == FSNP_UNIQUE);
    o_events.wb_full = (wb_lines == WB_COUNT_W'(WB_LINES));
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Fabric channels keep valid and payload until the transfer. The fabric's own
  // channels are not checked while the reset pin is low, because a fabric
  // endpoint reset with the pin can drop a transfer in the pin's first low cycle.
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_fab_req_valid && !i_fab_req_ready |=> o_fab_req_valid && $stable(
      o_fab_req
  ))
  else $error("pb_fabric_if: request out changed before it was taken");

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_fab_rsp_valid && !i_fab_rsp_ready |=> o_fab_rsp_valid && $stable(
      o_fab_rsp
  ))
  else $error("pb_fabric_if: response out changed before it was taken");

  a_snp_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    i_fab_snp_valid && !o_fab_snp_ready |=> i_fab_snp_valid && $stable(
      i_fab_snp
  ))
  else $error("pb_fabric_if: fabric dropped or changed a snoop before it was taken");

  a_din_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    i_fab_din_valid && !o_fab_din_ready |=> i_fab_din_valid && $stable(
      i_fab_din
  ))
  else $error("pb_fabric_if: fabric dropped or changed read data before it was taken");

  a_comp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    i_fab_comp_valid && !o_fab_comp_ready |=> i_fab_comp_valid && $stable(
      i_fab_comp
  ))
  else $error("pb_fabric_if: fabric dropped or changed a completion before it was taken");

  // Nothing is taken before the block is ready
  a_ready_needs_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    !i_accept |-> !o_fab_snp_ready && !o_fab_din_ready && !o_fab_comp_ready)
  else $error("pb_fabric_if: fabric input ready before the block accepts");

  // One request taken a cycle, only from a source that offers one
  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(taken))
  else $error("pb_fabric_if: sources %b taken together", taken);

  a_taken_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (o_bank_req_ready & ~i_bank_req_valid) == '0)
  else $error("pb_fabric_if: bank request taken without valid");

  // Demand first unless a low class has aged
  a_demand_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (wb_go || prefetch_go) |-> demand_req == '0)
  else $error("pb_fabric_if: low class served while demand waits");

  // Stray handling loses nothing
  a_stray_ack_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) din_error |-> !stray_ack_r)
  else $error("pb_fabric_if: second stray CompAck while one is owed");

  a_bank_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (|i_bank_stray_hold) |-> !o_fab_din_ready)
  else $error("pb_fabric_if: read data taken while stray holds %b are high", i_bank_stray_hold);

  a_comp_error_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) comp_error |-> !comp_error_held_r)
  else $error("pb_fabric_if: stray completion while a report is held");

  a_answer_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    answer_valid_r |-> answer_r.src inside {SNRSP_NO_DATA, SNRSP_DATA, SNRSP_WB_BUF})
  else $error("pb_fabric_if: snoop answer with reserved source");

  a_answer_wb_only_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    answer_valid_r && answer_r.cancel_wb |-> answer_r.src == SNRSP_WB_BUF)
  else $error("pb_fabric_if: cancel_wb on an answer that is not from the buffer");

  // Bank requests carry their own bank and the read slot
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_id_check
    a_bank_req_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_bank_req_valid[bank] |-> g_classes[bank].request_txn.bank == pb_bank_t'(bank) &&
        g_classes[bank].request_txn.slot == TXN_READ &&
        (i_bank_req[bank].id & ID_UPPER_MASK) == '0)
    else $error("pb_fabric_if: bank %0d request with id %h", bank, i_bank_req[bank].id);
  end

  a_routed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) $onehot0(
      o_fab_data_valid
  ) && $onehot0(
      o_fab_comp_valid
  ) && $onehot0(
      o_ext_snoop_valid
  ))
  else $error("pb_fabric_if: a message routed to two banks");
`endif

endmodule
