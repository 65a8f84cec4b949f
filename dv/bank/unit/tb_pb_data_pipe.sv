// Data pipeline smoke test

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_data_pipe;

  import pb_pkg::*;
  import pb_bank_pkg::*;

  localparam int BANK_ID = 1;
  localparam int COMMANDS = 20000;
  localparam int ROW_POOL = 48;
  localparam int MAX_REPORTS = 20;
  localparam int CHECK_BITS = GRANULE_ECC_W;
  localparam string HALF0_PATH = "tb_pb_data_pipe.u_dut.u_half0.u_ram";
  localparam string HALF1_PATH = "tb_pb_data_pipe.u_dut.u_half1.u_ram";

  typedef logic [DATA_HALF_W-1:0] half_t;

  // Expected beat on a lane
  typedef struct {
    pb_core_t core;
    pb_lane_e lane;
    pb_beat_data_t data;
    pb_beat_poison_t poison;
    logic log_bad;
    logic [GRANULES_PER_BEAT-1:0] ignore;
  } beat_exp_t;

  // Expected push toward the writeback buffer or the fabric
  typedef struct {
    pb_wb_push_t push;
    logic [GRANULES_PER_LINE-1:0] ignore;
  } wb_exp_t;

  typedef struct {
    pb_ext_snoop_rsp_t rsp;
    logic [GRANULES_PER_LINE-1:0] ignore;
  } snp_exp_t;

  typedef struct {
    pb_err_report_t err;
    logic corrected;
    logic uncorrectable;
  } err_exp_t;

  logic clk;
  logic rst_n;

  // Design ports
  logic cmd_valid;
  pb_bk_dcmd_t cmd;
  pb_line_t cmd_line;
  pb_mshr_t fill_idx;
  pb_line_t fill_line;
  pb_tracker_t coh_idx;
  pb_line_t coh_line;
  logic beat_valid;
  pb_bk_beat_t beat;
  logic wb_valid;
  logic wb_ready;
  pb_wb_push_t wb;
  pb_out_room_t wb_room;
  logic snp_valid;
  logic snp_ready;
  pb_ext_snoop_rsp_t snp;
  pb_out_room_t snp_room;
  pb_bank_events_t events;
  logic err_valid;
  pb_err_report_t err;

  // Line sources outside the pipeline
  pb_line_t fill_buffer[MSHRS_PER_BANK];
  pb_line_t coh_buffer[TRACKERS_PER_BANK];

  // Reference array: line contents and the bits flipped behind the design's back
  pb_line_t model_line[int];
  half_t model_flip0[int];
  half_t model_flip1[int];
  int row_pool[ROW_POOL];

  // Scoreboards
  beat_exp_t exp_beat[int];
  err_exp_t exp_err[int];
  wb_exp_t exp_wb[$];
  snp_exp_t exp_snp[$];
  int cycle;
  int errors;
  int beats_seen;
  int wb_seen;
  int snp_seen;
  int errs_seen;
  int injections;
  int poison_injections;
  int singles;
  int doubles;
  int log_doubles;
  int mixed;
  int mixed_injections;

  // Next command, decided one cycle ahead as the tag pipeline does
  logic next_valid;
  pb_bk_dcmd_t next_cmd;
  pb_line_t next_line;
  logic last_array;
  logic last_line;

  pb_data_pipe #(
      .BANK_ID(BANK_ID)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cmd_valid          (cmd_valid),
      .i_cmd                (cmd),
      .i_cmd_line           (cmd_line),
      .o_fill_idx           (fill_idx),
      .i_fill_line          (fill_line),
      .o_coh_idx            (coh_idx),
      .i_coh_line           (coh_line),
      .o_beat_valid         (beat_valid),
      .o_beat               (beat),
      .o_wb_valid           (wb_valid),
      .i_wb_ready           (wb_ready),
      .o_wb                 (wb),
      .o_wb_room            (wb_room),
      .o_ext_snoop_rsp_valid(snp_valid),
      .i_ext_snoop_rsp_ready(snp_ready),
      .o_ext_snoop_rsp      (snp),
      .o_snp_room           (snp_room),
      .o_events             (events),
      .o_err_valid          (err_valid),
      .o_err                (err)
  );

  assign fill_line = fill_buffer[fill_idx];
  assign coh_line  = coh_buffer[coh_idx];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report one mismatch, quietly after the first few
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic pb_line_t random_line(int poison_percent);
    pb_line_t line;
    for (int word = 0; word < LINE_W / 32; word++) begin
      line.data[word*32+:32] = $urandom;
    end
    for (int granule = 0; granule < GRANULES_PER_LINE; granule++) begin
      line.poison[granule] = ($urandom_range(99) < poison_percent);
    end
    return line;
  endfunction

  function automatic pb_line_addr_t random_addr();
    logic [63:0] value;
    value = {$urandom, $urandom};
    return value[LINE_ADDR_W-1:0];
  endfunction

  // Count the flipped bits of one granule of a half: data bits and check bits
  function automatic int granule_flips(half_t flip, int slot);
    return $countones(flip[slot*GRANULE_W+:GRANULE_W]) +
        $countones(flip[BEAT_W+slot*CHECK_BITS+:CHECK_BITS]);
  endfunction

  // What an array read of one beat should return
  function automatic beat_exp_t expect_array_beat(int row, int beat_idx, logic log_read,
                                                  output logic single, output logic double_error);
    beat_exp_t expected;
    pb_line_t line;
    half_t flip;
    logic any_bad;
    line = model_line[row];
    flip = (beat_idx == 0) ? model_flip0[row] : model_flip1[row];
    expected.data = line.data[beat_idx*BEAT_W+:BEAT_W];
    expected.poison = line.poison[beat_idx*GRANULES_PER_BEAT+:GRANULES_PER_BEAT];
    expected.ignore = '0;
    expected.log_bad = 1'b0;
    single = 1'b0;
    double_error = 1'b0;
    for (int slot = 0; slot < GRANULES_PER_BEAT; slot++) begin
      if (granule_flips(flip, slot) == 1 && expected.poison[slot]) begin
        double_error = 1'b1;
        expected.ignore[slot] = 1'b1;
      end else if (granule_flips(flip, slot) == 1) begin
        single = 1'b1;
      end else if (granule_flips(flip, slot) == 2) begin
        double_error = 1'b1;
        expected.poison[slot] = 1'b1;
        expected.ignore[slot] = 1'b1;
      end
    end
    any_bad = |expected.poison;
    if (log_read) begin
      expected.log_bad = any_bad;
      expected.poison  = '0;
    end
    return expected;
  endfunction

  // Record what the design must do for a command applied in this cycle
  function automatic void expect_command(pb_bk_dcmd_t c, pb_line_t src_line);
    int row;
    beat_exp_t beats[2];
    logic single[2];
    logic double_error[2];
    pb_line_t out_line;
    logic [GRANULES_PER_LINE-1:0] ignore;
    beat_exp_t plain;
    row = int'(c.row);
    out_line = src_line;
    ignore = '0;
    single = '{1'b0, 1'b0};
    double_error = '{1'b0, 1'b0};

    // Reads see the array, writes replace it
    if (c.array_read) begin
      for (int beat_idx = 0; beat_idx < 2; beat_idx++) begin
        beats[beat_idx] =
            expect_array_beat(row, beat_idx, c.log_read, single[beat_idx], double_error[beat_idx]);
        out_line.data[beat_idx*BEAT_W+:BEAT_W] = beats[beat_idx].data;
        plain = expect_array_beat(row, beat_idx, 1'b0, single[beat_idx], double_error[beat_idx]);
        out_line.poison[beat_idx*GRANULES_PER_BEAT+:GRANULES_PER_BEAT] = plain.poison;
        ignore[beat_idx*GRANULES_PER_BEAT+:GRANULES_PER_BEAT] = beats[beat_idx].ignore;
      end
    end else begin
      for (int beat_idx = 0; beat_idx < 2; beat_idx++) begin
        beats[beat_idx].data = src_line.data[beat_idx*BEAT_W+:BEAT_W];
        beats[beat_idx].poison = src_line.poison[beat_idx*GRANULES_PER_BEAT+:GRANULES_PER_BEAT];
        beats[beat_idx].log_bad = 1'b0;
        beats[beat_idx].ignore = '0;
      end
    end
    if (c.array_write) begin
      model_line[row]  = src_line;
      model_flip0[row] = '0;
      model_flip1[row] = '0;
    end

    // Beats in D1 and D2
    if (c.to_lane) begin
      for (int beat_idx = 0; beat_idx < 2; beat_idx++) begin
        beats[beat_idx].core = c.core;
        beats[beat_idx].lane = c.lane;
        exp_beat[cycle+1+beat_idx] = beats[beat_idx];
      end
    end

    // Error reports one cycle after each checked beat: one for its corrected granules and one
    // for its uncorrectable ones, the uncorrectable one kept as the record
    if (c.array_read) begin
      for (int beat_idx = 0; beat_idx < 2; beat_idx++) begin
        if (single[beat_idx] || double_error[beat_idx]) begin
          err_exp_t record;
          pb_err_kind_e double_kind;
          double_kind = c.log_read ? ERR_LOG_DOUBLE : ERR_DATA_DOUBLE;
          record.err = '0;
          record.err.count = pb_err_count_t'(single[beat_idx]) +
              pb_err_count_t'(double_error[beat_idx]);
          record.err.kinds[ERR_DATA_SINGLE] = single[beat_idx];
          record.err.kinds[double_kind] = double_error[beat_idx];
          record.err.rec.bank = pb_bank_t'(BANK_ID);
          record.err.rec.core = c.core;
          record.err.rec.set = c.row[WAY_W+:SET_W];
          record.err.rec.way = c.row[WAY_W-1:0];
          record.err.rec.addr = c.addr;
          record.err.rec.kind = double_error[beat_idx] ? double_kind : ERR_DATA_SINGLE;
          if (single[beat_idx]) singles++;
          if (double_error[beat_idx] && !c.log_read) doubles++;
          if (double_error[beat_idx] && c.log_read) log_doubles++;
          if (single[beat_idx] && double_error[beat_idx]) mixed++;
          record.corrected = single[beat_idx];
          record.uncorrectable = double_error[beat_idx];
          exp_err[cycle+2+beat_idx] = record;
        end
      end
    end

    // Pushes in order
    if (c.to_wb) begin
      wb_exp_t item;
      item.push = '0;
      item.push.txn = c.wb.txn;
      item.push.op = c.wb.op;
      item.push.addr = c.wb.addr;
      item.ignore = '0;
      if (c.wb.op inside {FREQ_WRITEBACK, FREQ_WRITE_CLEAN}) begin
        item.push.line = out_line;
        item.ignore = ignore;
      end
      exp_wb.push_back(item);
    end
    if (c.to_snp) begin
      snp_exp_t item;
      item.rsp = '0;
      item.rsp.id = c.snp.id;
      item.rsp.src = c.snp.src;
      item.rsp.wb_txn = c.snp.wb_txn;
      item.rsp.kept_shared = c.snp.kept_shared;
      item.rsp.cancel_wb = c.snp.cancel_wb;
      item.ignore = '0;
      if (c.snp.src == SNRSP_DATA) begin
        item.rsp.line = out_line;
        item.ignore   = ignore;
      end
      exp_snp.push_back(item);
    end
  endfunction

  // Compare lines granule by granule, skipping granules whose data is undefined
  function automatic logic lines_match(pb_line_t got, pb_line_t want,
                                       logic [GRANULES_PER_LINE-1:0] ignore);
    if (got.poison != want.poison) return 1'b0;
    for (int granule = 0; granule < GRANULES_PER_LINE; granule++) begin
      if (!ignore[granule] &&
          got.data[granule*GRANULE_W+:GRANULE_W] != want.data[granule*GRANULE_W+:GRANULE_W]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Flip bits of one granule of a row, in the model and in the RAM
  function automatic void flip_granule(int row, int half_idx, int slot, int flips);
    int position;
    half_t mask;
    mask = '0;
    while ($countones(
        mask
    ) < flips) begin
      position = $urandom_range(GRANULE_W + CHECK_BITS - 1);
      if (position < GRANULE_W) begin
        mask[slot*GRANULE_W+position] = 1'b1;
      end else begin
        mask[BEAT_W+slot*CHECK_BITS+position-GRANULE_W] = 1'b1;
      end
    end
    if (half_idx == 0) begin
      model_flip0[row] = model_flip0[row] ^ mask;
    end else begin
      model_flip1[row] = model_flip1[row] ^ mask;
    end
    for (int bit_index = 0; bit_index < DATA_HALF_W; bit_index++) begin
      if (mask[bit_index]) begin
        pb_ram_backdoor_pkg::flip((half_idx == 0) ? HALF0_PATH : HALF1_PATH, 1'b1, BANK_LINES,
                                  DATA_HALF_W, row, bit_index);
      end
    end
  endfunction

  // Flip one or two bits of a clean granule of a row about to be read, one only
  // where the granule is poisoned
  function automatic void inject_errors(int row);
    int half_idx;
    int slot;
    int flips;
    half_t current;
    pb_line_t line;
    half_idx = $urandom_range(1);
    slot = $urandom_range(GRANULES_PER_BEAT - 1);
    line = model_line[row];
    current = (half_idx == 0) ? model_flip0[row] : model_flip1[row];
    if (granule_flips(current, slot) != 0) begin
      return;
    end
    if (line.poison[half_idx*GRANULES_PER_BEAT+slot]) begin
      flips = 1;
      poison_injections++;
    end else begin
      flips = $urandom_range(1, 2);
    end
    flip_granule(row, half_idx, slot, flips);
    injections++;
  endfunction

  // Flip one bit of a clean granule and two of another in the same half, so that one beat
  // holds a corrected and an uncorrectable granule
  function automatic void inject_mixed(int row);
    int half_idx;
    int slots[$];
    half_t current;
    pb_line_t line;
    half_idx = $urandom_range(1);
    line = model_line[row];
    current = (half_idx == 0) ? model_flip0[row] : model_flip1[row];
    for (int slot = 0; slot < GRANULES_PER_BEAT; slot++) begin
      if (granule_flips(current, slot) == 0 && !line.poison[half_idx*GRANULES_PER_BEAT+slot]) begin
        slots.push_back(slot);
      end
    end
    if (slots.size() < 2) return;
    slots.shuffle();
    flip_granule(row, half_idx, slots[0], 1);
    flip_granule(row, half_idx, slots[1], 2);
    mixed_injections++;
  endfunction

  // Choose the command for the next cycle from the room seen now
  function automatic void plan_command();
    int choice;
    int row;
    logic may_array;
    pb_bk_dcmd_t c;
    c = '0;
    next_valid = 1'b0;
    next_line = '0;
    may_array = !last_array && !last_line;
    row = row_pool[$urandom_range(ROW_POOL-1)];
    if (!model_line.exists(row)) begin
      row = row_pool[0];
    end
    choice = $urandom_range(99);
    c.row = pb_data_row_t'(row);
    c.addr = random_addr();
    c.core = pb_core_t'($urandom_range(NUM_CORES - 1));
    c.lane = pb_lane_e'($urandom_range(NUM_LANES - 1));
    c.mshr = pb_mshr_t'($urandom_range(MSHRS_PER_BANK - 1));
    c.tracker = pb_tracker_t'($urandom_range(TRACKERS_PER_BANK - 1));
    c.wb.txn = pb_txn_id_t'($urandom);
    c.wb.addr = random_addr();
    c.snp.id = pb_fab_id_t'($urandom);
    c.snp.wb_txn = pb_txn_id_t'($urandom);
    c.snp.kept_shared = 1'($urandom_range(1));
    c.snp.cancel_wb = 1'($urandom_range(1));
    c.src = DSRC_ARRAY;

    if (choice < 30) begin
      // Idle
      return;
    end else if (choice < 45 && may_array) begin
      // Write from one of the three sources, a fill or completion may answer too
      row = row_pool[$urandom_range(ROW_POOL-1)];
      c.row = pb_data_row_t'(row);
      c.array_write = 1'b1;
      c.src = pb_bk_dsrc_e'($urandom_range(1, 3));
      c.to_lane = (c.src != DSRC_REQ) && ($urandom_range(1) == 1);
      c.to_snp = (c.src == DSRC_COH) && (snp_room != '0) && ($urandom_range(1) == 1);
      c.snp.src = SNRSP_DATA;
      next_line = random_line(10);
      if (c.src == DSRC_FILL) begin
        fill_buffer[c.mshr] = next_line;
      end else if (c.src == DSRC_COH) begin
        coh_buffer[c.tracker] = next_line;
      end
    end else if (choice < 75 && may_array && model_line.exists(row)) begin
      // Read toward a lane, the writeback buffer or the snoop answer
      c.array_read = 1'b1;
      case ($urandom_range(
          3
      ))
        0: begin
          c.to_wb = (wb_room != '0);
          c.wb.op = ($urandom_range(1) == 1) ? FREQ_WRITEBACK : FREQ_WRITE_CLEAN;
        end
        1: begin
          c.to_snp  = (snp_room != '0);
          c.snp.src = SNRSP_DATA;
        end
        2: begin
          c.to_lane  = 1'b1;
          c.lane     = LANE_PREFETCH;
          c.log_read = 1'b1;
        end
        default: c.to_lane = 1'b1;
      endcase
      if (!(c.to_wb || c.to_snp || c.to_lane)) begin
        c.to_lane = 1'b1;
      end
    end else if (choice < 82 && may_array) begin
      // Answer from a tracker line without touching the array
      c.src = DSRC_COH;
      c.to_lane = 1'b1;
      next_line = random_line(10);
      coh_buffer[c.tracker] = next_line;
    end else begin
      // Header only: Evict, or a snoop answer without data
      c.to_wb   = (wb_room != '0) && ($urandom_range(1) == 1);
      c.wb.op   = FREQ_EVICT;
      c.to_snp  = (snp_room != '0) && !c.to_wb;
      c.snp.src = ($urandom_range(1) == 1) ? SNRSP_WB_BUF : SNRSP_NO_DATA;
      if (!(c.to_wb || c.to_snp)) begin
        return;
      end
    end
    if (c.src == DSRC_REQ) begin
      c.mshr = '0;
    end
    next_valid = 1'b1;
    next_cmd   = c;
  endfunction

  // Check the outputs of the cycle that is ending
  task automatic check_outputs();
    // Lane beats
    if (exp_beat.exists(cycle)) begin
      beat_exp_t want;
      pb_line_t  got_line;
      pb_line_t  want_line;
      want = exp_beat[cycle];
      exp_beat.delete(cycle);
      got_line = '0;
      want_line = '0;
      got_line.data[BEAT_W-1:0] = beat.data;
      got_line.poison[GRANULES_PER_BEAT-1:0] = beat.poison;
      want_line.data[BEAT_W-1:0] = want.data;
      want_line.poison[GRANULES_PER_BEAT-1:0] = want.poison;
      if (!beat_valid) begin
        fail("expected lane beat missing");
      end else if (beat.core != want.core || beat.lane != want.lane ||
                   beat.log_bad != want.log_bad ||
                   !lines_match(
              got_line, want_line, GRANULES_PER_LINE'(want.ignore)
          )) begin
        fail($sformatf(
             "lane beat mismatch: core %0d lane %0d log_bad %0b poison %h",
             beat.core,
             beat.lane,
             beat.log_bad,
             beat.poison
             ));
      end
      beats_seen++;
    end else if (beat_valid) begin
      fail("unexpected lane beat");
    end

    // Error records and events
    if (exp_err.exists(cycle)) begin
      err_exp_t want;
      want = exp_err[cycle];
      exp_err.delete(cycle);
      if (!err_valid || err != want.err) begin
        fail($sformatf(
             "error report: got valid %0b, %0d reports, kinds %h, record %s, want %0d, kinds %h, record %s",
             err_valid,
             err.count,
             err.kinds,
             err.rec.kind.name(),
             want.err.count,
             want.err.kinds,
             want.err.rec.kind.name()
             ));
      end
      if (events.data_corrected != want.corrected ||
          events.uncorrectable != want.uncorrectable) begin
        fail("error events do not match the record");
      end
      errs_seen++;
    end else if (err_valid || err.count != '0 || err.kinds != '0 || events.data_corrected ||
                 events.uncorrectable) begin
      fail($sformatf(
           "unexpected error report %s corr %0b unc %0b",
           err.rec.kind.name(),
           events.data_corrected,
           events.uncorrectable
           ));
    end

  endtask

  // Check the pushes taken at the coming clock edge
  task automatic check_handshakes();
    // Writeback pushes taken this cycle
    if (wb_valid && wb_ready) begin
      if (exp_wb.size() == 0) begin
        fail("unexpected writeback push");
      end else begin
        wb_exp_t want;
        want = exp_wb.pop_front();
        if (wb.txn != want.push.txn || wb.op != want.push.op || wb.addr != want.push.addr ||
            !lines_match(
                wb.line, want.push.line, want.ignore
            )) begin
          fail($sformatf("writeback push mismatch, op %s", wb.op.name()));
        end
      end
      wb_seen++;
    end

    // Snoop answers taken this cycle
    if (snp_valid && snp_ready) begin
      if (exp_snp.size() == 0) begin
        fail("unexpected snoop answer");
      end else begin
        snp_exp_t want;
        want = exp_snp.pop_front();
        if (snp.id != want.rsp.id || snp.src != want.rsp.src || snp.wb_txn != want.rsp.wb_txn ||
            snp.kept_shared != want.rsp.kept_shared || snp.cancel_wb != want.rsp.cancel_wb ||
            !lines_match(
                snp.line, want.rsp.line, want.ignore
            )) begin
          fail($sformatf(
               "snoop answer mismatch, src %s/%s id %h/%h wbtxn %h/%h ks %b/%b cw %b/%b line %0b",
               snp.src.name(),
               want.rsp.src.name(),
               snp.id,
               want.rsp.id,
               snp.wb_txn,
               want.rsp.wb_txn,
               snp.kept_shared,
               want.rsp.kept_shared,
               snp.cancel_wb,
               want.rsp.cancel_wb,
               lines_match(
                   snp.line, want.rsp.line, want.ignore
               )
               ));
        end
      end
      snp_seen++;
    end
  endtask

  // Drop what a reset cuts short, including rows whose write may not have landed
  task automatic reset_models(int unsigned recent_rows[$]);
    exp_beat.delete();
    exp_err.delete();
    exp_wb.delete();
    exp_snp.delete();
    foreach (recent_rows[index]) begin
      model_line.delete(int'(recent_rows[index]));
    end
  endtask

  // Run one stretch of traffic, optionally cut by a reset
  task automatic run_traffic(int count, int reset_at);
    int unsigned recent_rows[$];
    for (int step = 0; step < count; step++) begin
      @(negedge clk);
      cycle++;
      check_outputs();

      // Reset in mid-traffic, then an access in the first cycle after it
      if (step == reset_at) begin
        $display("reset in mid-traffic at cycle %0d", cycle);
        rst_n = 1'b0;
        cmd_valid = 1'b0;
        reset_models(recent_rows);
        repeat (3) begin
          @(negedge clk);
          cycle++;
        end
        rst_n = 1'b1;
        if (wb_room != pb_out_room_t'(WB_OUT_DEPTH) || snp_room != pb_out_room_t'(SNP_OUT_DEPTH) ||
            wb_valid || snp_valid || beat_valid || err_valid) begin
          fail("state left over after reset");
        end
        next_valid = 1'b1;
        next_cmd = '0;
        next_cmd.row = pb_data_row_t'(row_pool[1]);
        next_cmd.array_write = 1'b1;
        next_cmd.src = DSRC_REQ;
        next_line = random_line(0);
        last_array = 1'b0;
        last_line = 1'b0;
      end

      // Apply the planned command
      wb_ready  = ($urandom_range(99) < 70);
      snp_ready = ($urandom_range(99) < 70);
      check_handshakes();
      cmd_valid = next_valid;
      cmd = next_cmd;
      cmd_line = next_line;
      if (next_valid) begin
        if (next_cmd.array_read && ($urandom_range(99) < 25)) begin
          inject_errors(int'(next_cmd.row));
        end else if (next_cmd.array_read && ($urandom_range(99) < 5)) begin
          inject_mixed(int'(next_cmd.row));
        end
        expect_command(next_cmd,
                       (next_cmd.src == DSRC_REQ) ? next_line :
                                 (next_cmd.src == DSRC_FILL) ? fill_buffer[next_cmd.mshr] :
                                 (next_cmd.src == DSRC_COH) ? coh_buffer[next_cmd.tracker] :
                                 pb_line_t'('0));
        recent_rows.push_back(int'(next_cmd.row));
      end else begin
        recent_rows.push_back(32'hffff_ffff);
      end
      if (recent_rows.size() > 2) begin
        void'(recent_rows.pop_front());
      end
      last_array = next_valid && (next_cmd.array_read || next_cmd.array_write);
      last_line = next_valid && (next_cmd.array_write || (!next_cmd.array_read &&
          next_cmd.src != DSRC_ARRAY));

      // Plan the next cycle against the room that includes this command
      #1;
      plan_command();
      if ((step % 5000) == 4999) begin
        $display("cycle %0d: %0d beats, %0d writebacks, %0d snoop answers, %0d errors checked",
                 cycle, beats_seen, wb_seen, snp_seen, errs_seen);
      end
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    beats_seen = 0;
    wb_seen = 0;
    snp_seen = 0;
    errs_seen = 0;
    injections = 0;
    poison_injections = 0;
    singles = 0;
    doubles = 0;
    log_doubles = 0;
    mixed = 0;
    mixed_injections = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    cmd_line = '0;
    wb_ready = 1'b0;
    snp_ready = 1'b0;
    next_valid = 1'b0;
    next_cmd = '0;
    next_line = '0;
    last_array = 1'b0;
    last_line = 1'b0;
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) fill_buffer[entry] = '0;
    for (int entry = 0; entry < TRACKERS_PER_BANK; entry++) coh_buffer[entry] = '0;
    for (int index = 0; index < ROW_POOL; index++) begin
      row_pool[index] = $urandom_range(BANK_LINES - 1);
    end
    $display("tb_pb_data_pipe: %0d banks, %0d lines per bank", NUM_BANKS, BANK_LINES);

    // Leave reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Fill the row pool so reads have something to find
    $display("writing %0d rows", ROW_POOL);
    for (int index = 0; index < ROW_POOL; index++) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      cmd_valid = 1'b1;
      cmd = '0;
      cmd.row = pb_data_row_t'(row_pool[index]);
      cmd.array_write = 1'b1;
      cmd.src = DSRC_REQ;
      cmd_line = random_line(5);
      expect_command(cmd, cmd_line);
      @(negedge clk);
      cycle++;
      check_outputs();
      cmd_valid = 1'b0;
    end

    // Random traffic with a reset in the middle
    $display("random traffic, %0d cycles", COMMANDS);
    run_traffic(COMMANDS, COMMANDS / 2);

    // Drain
    repeat (10) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      cmd_valid = 1'b0;
      wb_ready  = 1'b1;
      snp_ready = 1'b1;
      check_handshakes();
    end
    if (exp_wb.size() != 0 || exp_snp.size() != 0 || exp_beat.size() != 0 || exp_err.size() != 0)
    begin
      fail($sformatf(
           "%0d writebacks, %0d snoop answers, %0d beats, %0d errors never came",
           exp_wb.size(),
           exp_snp.size(),
           exp_beat.size(),
           exp_err.size()
           ));
    end

    $display("%0d beats, %0d writebacks, %0d snoop answers, %0d error records, %0d injections",
             beats_seen, wb_seen, snp_seen, errs_seen, injections);
    $display("%0d injections into poisoned granules", poison_injections);
    $display("error reports expected: %0d corrected, %0d data double, %0d log double", singles,
             doubles, log_doubles);
    $display("%0d beats with a corrected and an uncorrectable granule, from %0d injections",
             mixed, mixed_injections);
    if (errors == 0 && beats_seen > 0 && wb_seen > 0 && snp_seen > 0 && singles > 0 && doubles > 0 &&
        log_doubles > 0 && poison_injections > 0 && mixed > 0) begin
      $display("PASS tb_pb_data_pipe");
    end else if (errors == 0) begin
      $display("FAIL tb_pb_data_pipe: traffic too thin to check");
      $fatal(1);
    end else begin
      $display("FAIL tb_pb_data_pipe: %0d mismatches", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
