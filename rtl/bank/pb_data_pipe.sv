// Bank data pipeline

module pb_data_pipe
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    parameter int BANK_ID = 0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_cmd_valid,
    input  pb_bk_dcmd_t       i_cmd,
    input  pb_line_t          i_cmd_line,
    output pb_mshr_t          o_fill_idx,
    input  pb_line_t          i_fill_line,
    output pb_tracker_t       o_coh_idx,
    input  pb_line_t          i_coh_line,
    output logic              o_beat_valid,
    output pb_bk_beat_t       o_beat,
    output logic              o_wb_valid,
    input  logic              i_wb_ready,
    output pb_wb_push_t       o_wb,
    output pb_out_room_t      o_wb_room,
    output logic              o_ext_snoop_rsp_valid,
    input  logic              i_ext_snoop_rsp_ready,
    output pb_ext_snoop_rsp_t o_ext_snoop_rsp,
    output pb_out_room_t      o_snp_room,
    output pb_bank_events_t   o_events,
    output logic              o_err_valid,
    output pb_err_report_t    o_err
);

  localparam int CHECK_W = GRANULE_ECC_W;
  localparam int WB_PUSH_W = $bits(pb_wb_push_t);
  localparam int SNP_RSP_W = $bits(pb_ext_snoop_rsp_t);
  localparam int WB_COUNT_W = $clog2(WB_OUT_DEPTH + 1);
  localparam int SNP_COUNT_W = $clog2(SNP_OUT_DEPTH + 1);
  localparam int SNP_PTR_W = (SNP_OUT_DEPTH > 1) ? $clog2(SNP_OUT_DEPTH) : 1;

  typedef logic [DATA_HALF_W-1:0] half_t;
  typedef logic [WB_COUNT_W-1:0] wb_count_t;
  typedef logic [SNP_COUNT_W-1:0] snp_count_t;
  typedef logic [SNP_PTR_W-1:0] snp_ptr_t;

  // Corrected beat with its error summary
  typedef struct packed {
    pb_beat_data_t   data;
    pb_beat_poison_t poison;
    pb_beat_poison_t single;
    pb_beat_poison_t double_error;
  } beat_check_t;

  // Writeback pushes that carry a line
  function automatic logic wb_has_data(pb_fab_req_op_e op);
    return op inside {FREQ_WRITEBACK, FREQ_WRITE_CLEAN};
  endfunction

  // Command fields kept past T3
  typedef struct packed {
    pb_data_row_t row;
    pb_line_addr_t addr;
    pb_core_t core;
    logic array_read;
    logic to_lane;
    pb_lane_e lane;
    logic log_read;
    logic to_wb;
    pb_bk_wb_hdr_t wb;
    logic to_snp;
    pb_bk_snp_hdr_t snp;
  } stage_cmd_t;

  // Stage registers
  logic stage1_valid_r;
  logic stage1_valid_nxt;
  stage_cmd_t stage1_cmd_r;
  logic stage1_write_r;
  stage_cmd_t cmd_fields;
  logic stage2_valid_r;
  logic stage2_valid_nxt;
  stage_cmd_t stage2_cmd_r;

  // Line of the command in flight and the corrected first beat
  pb_line_t line_r;
  pb_line_t line_nxt;
  logic line_load;
  logic cmd_moves_line;
  logic stage1_moves_line_r;
  pb_beat_data_t beat0_data_r;
  pb_beat_poison_t beat0_poison_r;

  // Array ports
  logic half0_en;
  logic half0_we;
  half_t half0_wdata;
  half_t half0_rdata;
  logic half1_en;
  logic half1_we;
  half_t half1_wdata;
  half_t half1_rdata;

  // Decoded beats
  beat_check_t check0;
  beat_check_t check1;
  logic beat0_bad;
  logic beat1_bad;
  pb_beat_data_t beat1_data;
  pb_beat_poison_t beat1_poison;
  pb_line_t out_line;

  // Output FIFOs and their promises
  logic wb_push;
  pb_wb_push_t wb_push_data;
  logic wb_pop;
  logic wb_full;
  logic wb_empty;
  wb_count_t wb_count;
  wb_count_t wb_promised_r;
  wb_count_t wb_promised_nxt;
  logic [WB_PUSH_W-1:0] wb_rdata;
  logic snp_push;
  pb_ext_snoop_rsp_t snp_push_data;
  logic snp_pop;
  logic snp_full;
  logic snp_empty;
  snp_count_t snp_count;
  snp_count_t snp_promised_r;
  snp_count_t snp_promised_nxt;
  logic [SNP_RSP_W-1:0] snp_rdata;
  pb_ext_snoop_rsp_t snp_head;
  wb_count_t wb_left;
  wb_count_t snp_wb_ahead_r[SNP_OUT_DEPTH];
  snp_ptr_t snp_wr_ptr_r;
  snp_ptr_t snp_rd_ptr_r;
  logic snp_head_held;
  logic cmd_to_wb;
  logic cmd_to_snp;

  // Error reporting
  logic err_check_valid;
  pb_data_row_t err_row;
  pb_core_t err_core;
  pb_line_addr_t err_addr;
  logic err_log_read;
  pb_beat_poison_t err_single;
  pb_beat_poison_t err_double;
  logic err_valid_r;
  logic err_valid_nxt;
  pb_err_report_t err_r;
  pb_err_report_t err_nxt;
  logic corrected_r;
  logic corrected_nxt;
  logic uncorrectable_r;
  logic uncorrectable_nxt;

  // Read the line sources in T3
  assign o_fill_idx = i_cmd.mshr;
  assign o_coh_idx = i_cmd.tracker;
  assign cmd_moves_line = i_cmd.array_write || (!i_cmd.array_read && (i_cmd.src != DSRC_ARRAY) &&
      (i_cmd.to_lane || i_cmd.to_wb || i_cmd.to_snp));
  assign line_load = i_cmd_valid && cmd_moves_line;

  always_comb begin
    case (i_cmd.src)
      DSRC_REQ:   line_nxt = i_cmd_line;
      DSRC_FILL:  line_nxt = i_fill_line;
      DSRC_COH:   line_nxt = i_coh_line;
      DSRC_ARRAY: line_nxt = '0;
      default:    line_nxt = '0;
    endcase
  end

  // Advance the stages
  always_comb begin
    cmd_fields.row = i_cmd.row;
    cmd_fields.addr = i_cmd.addr;
    cmd_fields.core = i_cmd.core;
    cmd_fields.array_read = i_cmd.array_read;
    cmd_fields.to_lane = i_cmd.to_lane;
    cmd_fields.lane = i_cmd.lane;
    cmd_fields.log_read = i_cmd.log_read;
    cmd_fields.to_wb = i_cmd.to_wb;
    cmd_fields.wb = i_cmd.wb;
    cmd_fields.to_snp = i_cmd.to_snp;
    cmd_fields.snp = i_cmd.snp;
  end

  assign stage1_valid_nxt = i_cmd_valid;
  assign stage2_valid_nxt = stage1_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= stage1_valid_nxt;
      stage2_valid_r <= stage2_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      stage1_cmd_r <= cmd_fields;
      stage1_write_r <= i_cmd.array_write;
      stage1_moves_line_r <= cmd_moves_line;
    end
    if (stage1_valid_r) begin
      stage2_cmd_r <= stage1_cmd_r;
    end
    if (line_load) begin
      line_r <= line_nxt;
    end
    if (stage1_valid_r && stage1_cmd_r.array_read) begin
      beat0_data_r   <= check0.data;
      beat0_poison_r <= check0.poison | check0.double_error;
    end
  end

  // Encode both halves of the line in D1. Writing in D1 rather than D0 gives the
  // source mux and the encoders a cycle of their own. Both halves are free then,
  // because array commands are at least two cycles apart.
  for (genvar granule = 0; granule < GRANULES_PER_LINE; granule++) begin : g_encode
    localparam int BEAT = granule / GRANULES_PER_BEAT;
    localparam int SLOT = granule % GRANULES_PER_BEAT;

    logic [CHECK_W-1:0] check;

    pb_secded_enc #(
        .DATA_W (GRANULE_W),
        .CHECK_W(CHECK_W)
    ) u_enc (
        .i_data  (line_r.data[granule*GRANULE_W+:GRANULE_W]),
        .i_poison(line_r.poison[granule]),
        .o_check (check)
    );

    if (BEAT == 0) begin : g_half0
      assign half0_wdata[SLOT*GRANULE_W+:GRANULE_W] = line_r.data[granule*GRANULE_W+:GRANULE_W];
      assign half0_wdata[BEAT_W+SLOT*GRANULE_ECC_W+:GRANULE_ECC_W] = check;
    end else begin : g_half1
      assign half1_wdata[SLOT*GRANULE_W+:GRANULE_W] = line_r.data[granule*GRANULE_W+:GRANULE_W];
      assign half1_wdata[BEAT_W+SLOT*GRANULE_ECC_W+:GRANULE_ECC_W] = check;
    end
  end

  // Drive the half RAMs: reads in D0 and D1, writes of both halves in D1. The
  // enables are held off in reset, so the macros never see an unknown access.
  always_comb begin
    half0_en = 1'b0;
    half0_we = 1'b0;
    half1_en = 1'b0;
    half1_we = 1'b0;
    if (!i_rst_n) begin
      half0_en = 1'b0;
      half1_en = 1'b0;
    end else if (stage1_valid_r && stage1_write_r) begin
      half0_en = 1'b1;
      half0_we = 1'b1;
      half1_en = 1'b1;
      half1_we = 1'b1;
    end else begin
      half0_en = i_cmd_valid && i_cmd.array_read;
      half1_en = stage1_valid_r && stage1_cmd_r.array_read;
    end
  end

  // Address beat 0 from the command in D0, or from the held row of a D1 write
  pb_data_ram #(
      .DIRECT_READ(1'b1)
  ) u_half0 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (half0_en),
      .i_we        (half0_we),
      .i_direct_row(i_cmd.row),
      .i_held_load (i_cmd_valid),
      .i_held_row  (i_cmd.row),
      .i_held_use  (i_cmd_valid && i_cmd.array_write),
      .i_wdata     (half0_wdata),
      .o_rdata     (half0_rdata)
  );

  // Address beat 1 always from the held row of D1
  pb_data_ram #(
      .DIRECT_READ(1'b0)
  ) u_half1 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (half1_en),
      .i_we        (half1_we),
      .i_direct_row('0),
      .i_held_load (i_cmd_valid),
      .i_held_row  (i_cmd.row),
      .i_held_use  (1'b1),
      .i_wdata     (half1_wdata),
      .o_rdata     (half1_rdata)
  );

  // Check and correct each granule as it leaves the array
  for (genvar slot = 0; slot < GRANULES_PER_BEAT; slot++) begin : g_decode
    logic double0;
    logic double1;
    logic [CHECK_W-1:0] syndrome0;
    logic [CHECK_W-1:0] syndrome1;
    logic unused_syndrome;

    pb_secded_dec #(
        .DATA_W (GRANULE_W),
        .CHECK_W(CHECK_W)
    ) u_dec0 (
        .i_data    (half0_rdata[slot*GRANULE_W+:GRANULE_W]),
        .i_check   (half0_rdata[BEAT_W+slot*GRANULE_ECC_W+:GRANULE_ECC_W]),
        .o_data    (check0.data[slot*GRANULE_W+:GRANULE_W]),
        .o_syndrome(syndrome0),
        .o_single  (check0.single[slot]),
        .o_double  (double0),
        .o_poison  (check0.poison[slot])
    );

    pb_secded_dec #(
        .DATA_W (GRANULE_W),
        .CHECK_W(CHECK_W)
    ) u_dec1 (
        .i_data    (half1_rdata[slot*GRANULE_W+:GRANULE_W]),
        .i_check   (half1_rdata[BEAT_W+slot*GRANULE_ECC_W+:GRANULE_ECC_W]),
        .o_data    (check1.data[slot*GRANULE_W+:GRANULE_W]),
        .o_syndrome(syndrome1),
        .o_single  (check1.single[slot]),
        .o_double  (double1),
        .o_poison  (check1.poison[slot])
    );

    // Count uncorrectable granules other than stored poison
    assign check0.double_error[slot] = double0 && !check0.poison[slot];
    assign check1.double_error[slot] = double1 && !check1.poison[slot];
    assign unused_syndrome = ^{syndrome0, syndrome1};
  end

  // Send beat 0 in D1 and beat 1 in D2
  assign beat0_bad = |(check0.poison | check0.double_error);
  assign beat1_bad = |(check1.poison | check1.double_error);

  always_comb begin
    o_beat_valid = 1'b0;
    o_beat = '0;
    if (stage1_valid_r && stage1_cmd_r.to_lane) begin
      o_beat_valid = 1'b1;
      o_beat.core  = stage1_cmd_r.core;
      o_beat.lane  = stage1_cmd_r.lane;
      if (stage1_cmd_r.array_read) begin
        o_beat.data = check0.data;
        if (stage1_cmd_r.log_read) begin
          o_beat.log_bad = beat0_bad;
        end else begin
          o_beat.poison = check0.poison | check0.double_error;
        end
      end else begin
        o_beat.data   = line_r.data[BEAT_W-1:0];
        o_beat.poison = line_r.poison[GRANULES_PER_BEAT-1:0];
      end
    end else if (stage2_valid_r && stage2_cmd_r.to_lane) begin
      o_beat_valid = 1'b1;
      o_beat.core  = stage2_cmd_r.core;
      o_beat.lane  = stage2_cmd_r.lane;
      if (stage2_cmd_r.array_read) begin
        o_beat.data = check1.data;
        if (stage2_cmd_r.log_read) begin
          o_beat.log_bad = beat1_bad;
        end else begin
          o_beat.poison = check1.poison | check1.double_error;
        end
      end else begin
        o_beat.data   = line_r.data[LINE_W-1:BEAT_W];
        o_beat.poison = line_r.poison[GRANULES_PER_LINE-1:GRANULES_PER_BEAT];
      end
    end
  end

  // Assemble the line of a writeback or snoop answer in D2
  assign beat1_data   = check1.data;
  assign beat1_poison = check1.poison | check1.double_error;

  always_comb begin
    if (stage2_cmd_r.array_read) begin
      out_line.data   = {beat1_data, beat0_data_r};
      out_line.poison = {beat1_poison, beat0_poison_r};
    end else begin
      out_line = line_r;
    end
  end

  // Push writebacks and snoop answers in D2
  assign wb_push  = stage2_valid_r && stage2_cmd_r.to_wb;
  assign snp_push = stage2_valid_r && stage2_cmd_r.to_snp;

  always_comb begin
    wb_push_data = '0;
    wb_push_data.txn = stage2_cmd_r.wb.txn;
    wb_push_data.op = stage2_cmd_r.wb.op;
    wb_push_data.addr = stage2_cmd_r.wb.addr;
    if (wb_has_data(stage2_cmd_r.wb.op)) begin
      wb_push_data.line = out_line;
    end
  end

  always_comb begin
    snp_push_data = '0;
    snp_push_data.id = stage2_cmd_r.snp.id;
    snp_push_data.src = stage2_cmd_r.snp.src;
    snp_push_data.wb_txn = stage2_cmd_r.snp.wb_txn;
    snp_push_data.kept_shared = stage2_cmd_r.snp.kept_shared;
    snp_push_data.cancel_wb = stage2_cmd_r.snp.cancel_wb;
    if (stage2_cmd_r.snp.src == SNRSP_DATA) begin
      snp_push_data.line = out_line;
    end
  end

  pb_fifo #(
      .WIDTH(WB_PUSH_W),
      .DEPTH(WB_OUT_DEPTH)
  ) u_wb_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wb_push),
      .i_wdata(wb_push_data),
      .o_full (wb_full),
      .i_pop  (wb_pop),
      .o_rdata(wb_rdata),
      .o_empty(wb_empty),
      .o_count(wb_count)
  );

  pb_fifo #(
      .WIDTH(SNP_RSP_W),
      .DEPTH(SNP_OUT_DEPTH)
  ) u_snp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (snp_push),
      .i_wdata(snp_push_data),
      .o_full (snp_full),
      .i_pop  (snp_pop),
      .o_rdata(snp_rdata),
      .o_empty(snp_empty),
      .o_count(snp_count)
  );

  assign o_wb_valid = !wb_empty;
  assign o_wb = pb_wb_push_t'(wb_rdata);
  assign wb_pop = o_wb_valid && i_wb_ready;

  // Count the writeback pushes queued ahead of each answer from the buffer.
  // Such an answer waits until they have left, because it names a buffer
  // entry that one of them creates and the two outputs drain independently.
  assign wb_left = wb_count + wb_count_t'(wb_push) - wb_count_t'(wb_pop);

  function automatic snp_ptr_t snp_next(snp_ptr_t ptr);
    return (int'(ptr) == SNP_OUT_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_wr_ptr_r <= '0;
      snp_rd_ptr_r <= '0;
    end else begin
      if (snp_push) begin
        snp_wr_ptr_r <= snp_next(snp_wr_ptr_r);
      end
      if (snp_pop) begin
        snp_rd_ptr_r <= snp_next(snp_rd_ptr_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SNP_OUT_DEPTH; slot++) begin
      if (!i_rst_n) begin
        snp_wb_ahead_r[slot] <= '0;
      end else if (snp_push && (snp_wr_ptr_r == snp_ptr_t'(slot))) begin
        snp_wb_ahead_r[slot] <= (stage2_cmd_r.snp.src == SNRSP_WB_BUF) ? wb_left : '0;
      end else if (wb_pop && (snp_wb_ahead_r[slot] != '0)) begin
        snp_wb_ahead_r[slot] <= snp_wb_ahead_r[slot] - 1'b1;
      end
    end
  end

  // Hold an answer from the buffer behind those pushes
  assign snp_head = pb_ext_snoop_rsp_t'(snp_rdata);
  assign snp_head_held = (snp_wb_ahead_r[snp_rd_ptr_r] != '0);
  assign o_ext_snoop_rsp_valid = !snp_empty && !snp_head_held;
  assign o_ext_snoop_rsp = snp_head;
  assign snp_pop = o_ext_snoop_rsp_valid && i_ext_snoop_rsp_ready;

  // Count FIFO places promised to commands between T3 and their push in D2
  assign cmd_to_wb = i_cmd_valid && i_cmd.to_wb;
  assign cmd_to_snp = i_cmd_valid && i_cmd.to_snp;
  assign wb_promised_nxt = wb_promised_r + wb_count_t'(cmd_to_wb) - wb_count_t'(wb_push);
  assign snp_promised_nxt = snp_promised_r + snp_count_t'(cmd_to_snp) - snp_count_t'(snp_push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_promised_r  <= '0;
      snp_promised_r <= '0;
    end else begin
      wb_promised_r  <= wb_promised_nxt;
      snp_promised_r <= snp_promised_nxt;
    end
  end

  // Report room net of the command now in T3, which the T2 check cannot see
  function automatic pb_out_room_t room_left(int depth, int used);
    return (used >= depth) ? '0 : pb_out_room_t'(depth - used);
  endfunction

  assign o_wb_room = room_left(
      WB_OUT_DEPTH, int'(wb_count) + int'(wb_promised_r) + int'(cmd_to_wb)
  );
  assign o_snp_room = room_left(
      SNP_OUT_DEPTH, int'(snp_count) + int'(snp_promised_r) + int'(cmd_to_snp)
  );

  // Log array errors, one beat per cycle at most
  always_comb begin
    err_check_valid = 1'b0;
    err_row = stage2_cmd_r.row;
    err_core = stage2_cmd_r.core;
    err_addr = stage2_cmd_r.addr;
    err_log_read = stage2_cmd_r.log_read;
    err_single = check1.single;
    err_double = check1.double_error;
    if (stage1_valid_r && stage1_cmd_r.array_read) begin
      err_check_valid = 1'b1;
      err_row = stage1_cmd_r.row;
      err_core = stage1_cmd_r.core;
      err_addr = stage1_cmd_r.addr;
      err_log_read = stage1_cmd_r.log_read;
      err_single = check0.single;
      err_double = check0.double_error;
    end else if (stage2_valid_r && stage2_cmd_r.array_read) begin
      err_check_valid = 1'b1;
    end
  end

  // Report a beat once for its corrected granules and once for its uncorrectable ones, and keep
  // the uncorrectable report as the record
  always_comb begin
    pb_err_kind_e uncorrectable_kind;
    uncorrectable_kind = err_log_read ? ERR_LOG_DOUBLE : ERR_DATA_DOUBLE;
    corrected_nxt = err_check_valid && (|err_single);
    uncorrectable_nxt = err_check_valid && (|err_double);
    err_valid_nxt = corrected_nxt || uncorrectable_nxt;
    err_nxt = '0;
    err_nxt.count = pb_err_count_t'(corrected_nxt) + pb_err_count_t'(uncorrectable_nxt);
    err_nxt.kinds[ERR_DATA_SINGLE] = corrected_nxt;
    err_nxt.kinds[uncorrectable_kind] = uncorrectable_nxt;
    err_nxt.rec.kind = uncorrectable_nxt ? uncorrectable_kind : ERR_DATA_SINGLE;
    err_nxt.rec.bank = pb_bank_t'(BANK_ID);
    err_nxt.rec.core = err_core;
    err_nxt.rec.set = err_row[WAY_W+:SET_W];
    err_nxt.rec.way = err_row[WAY_W-1:0];
    err_nxt.rec.addr = err_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r <= '0;
      corrected_r <= 1'b0;
      uncorrectable_r <= 1'b0;
    end else begin
      err_valid_r <= err_valid_nxt;
      err_r.count <= err_nxt.count;
      err_r.kinds <= err_nxt.kinds;
      err_r.fabric_ids <= err_nxt.fabric_ids;
      if (err_valid_nxt) begin
        err_r.rec <= err_nxt.rec;
      end
      corrected_r <= corrected_nxt;
      uncorrectable_r <= uncorrectable_nxt;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  always_comb begin
    o_events = '0;
    o_events.data_corrected = corrected_r;
    o_events.uncorrectable = uncorrectable_r;
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Command rules
  a_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_cmd_valid |-> !(i_cmd.array_read && i_cmd.array_write))
  else $error("pb_data_pipe: command reads and writes the array");

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_cmd_valid && (i_cmd.array_read || i_cmd.array_write) |->
      !(stage1_valid_r && (stage1_cmd_r.array_read || stage1_write_r)))
  else $error("pb_data_pipe: array commands in consecutive cycles");

  a_line_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      line_load |-> !(stage1_valid_r && stage1_moves_line_r))
  else $error("pb_data_pipe: line commands in consecutive cycles");

  a_lane_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_cmd_valid && i_cmd.to_lane |-> !(stage1_valid_r && stage1_cmd_r.to_lane))
  else $error("pb_data_pipe: lane beats of two commands overlap");

  a_log_read_from_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_cmd_valid && i_cmd.log_read |-> i_cmd.array_read)
  else $error("pb_data_pipe: log read without an array read");

  // A beat makes at most one report of each class
  a_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      (o_err_valid == (o_err.count != '0)) && (int'(o_err.count) <= ERR_DATA_REPORTS) &&
      (!o_err_valid || o_err.kinds[o_err.rec.kind]))
  else $error("pb_data_pipe: error report of %0d with kinds %h", o_err.count, o_err.kinds);

  // Output FIFOs
  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      int'(wb_count) + int'(wb_promised_r) <= WB_OUT_DEPTH)
  else $error("pb_data_pipe: writeback pushes beyond the FIFO depth");

  a_snp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      int'(snp_count) + int'(snp_promised_r) <= SNP_OUT_DEPTH)
  else $error("pb_data_pipe: snoop answers beyond the FIFO depth");

  a_wb_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) wb_push |-> !wb_full)
  else $error("pb_data_pipe: writeback push into a full FIFO");

  a_snp_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) snp_push |-> !snp_full)
  else $error("pb_data_pipe: snoop answer into a full FIFO");

  // Count every writeback push and pop, and note the pushes made before each
  // answer from the buffer
  int unsigned wb_pushed_total;
  int unsigned wb_popped_total;
  int unsigned snp_needs_total [SNP_OUT_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_pushed_total <= 0;
      wb_popped_total <= 0;
    end else begin
      wb_pushed_total <= wb_pushed_total + 32'(wb_push);
      wb_popped_total <= wb_popped_total + 32'(wb_pop);
    end
    if (snp_push) begin
      snp_needs_total[snp_wr_ptr_r] <= wb_pushed_total + 32'(wb_push);
    end
  end

  // An answer from the buffer leaves only after every earlier push
  a_wb_buf_after_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_ext_snoop_rsp_valid && (o_ext_snoop_rsp.src == SNRSP_WB_BUF) |->
      wb_popped_total >= snp_needs_total[snp_rd_ptr_r])
  else $error("pb_data_pipe: snoop answer from the buffer ahead of an earlier writeback push");

  a_wb_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) snp_wb_ahead_r[snp_rd_ptr_r] <= wb_count)
  else $error("pb_data_pipe: snoop answer waits for more pushes than are queued");

  // Output handshakes hold until taken
  a_wb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
      o_wb
  ))
  else $error("pb_data_pipe: writeback push changed before it was taken");

  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      o_ext_snoop_rsp_valid && !i_ext_snoop_rsp_ready |=>
      o_ext_snoop_rsp_valid && $stable(
      o_ext_snoop_rsp
  ))
  else $error("pb_data_pipe: snoop answer changed before it was taken");

  // The granule code keeps poison across one more flip
  if (!pb_secded_pkg::pb_secded_keeps_poison(GRANULE_W, CHECK_W)) begin : g_bad_check
    $error("pb_data_pipe: granule code of %0d bits loses poison to one flip", CHECK_W);
  end
`endif

endmodule
