// Bank lanes smoke test

// Testbench processes update their models with blocking assignments at clock edges
/* verilator lint_off BLKSEQ */

module tb_pb_bank_lanes;
  import pb_pkg::*;
  import pb_bank_pkg::*;

  localparam int CYCLES = 20000;
  localparam int DRAIN_CYCLES = 200;
  localparam int PIPE_DELAY = 3;
  localparam int MAX_REPORTS = 20;

  logic clk;
  logic rst_n;

  logic resv_valid;
  pb_bk_lane_resv_t resv;
  pb_lane_room_t room[NUM_CORES][NUM_LANES];
  logic push_valid;
  pb_bk_lane_push_t push;
  logic snoop_valid;
  pb_bk_snoop_push_t snoop;
  logic beat_valid;
  pb_bk_beat_t beat;
  logic lane_valid[NUM_CORES][NUM_LANES];
  pb_lane_beat_t lane_beat[NUM_CORES][NUM_LANES];
  logic lane_ready[NUM_CORES][NUM_LANES];

  // Expected beats per lane, in order
  pb_lane_beat_t expected[NUM_CORES][NUM_LANES][$];
  int entries[NUM_CORES][NUM_LANES];
  int reserved[NUM_CORES][NUM_LANES];

  // Reservations on their way to T3, and data beats owed
  pb_bk_lane_resv_t pending[$];
  int pending_age[$];
  pb_bk_beat_t owed[$];
  int owed_core[$];
  int owed_lane[$];
  int slot_wait;
  int errors;
  int checks;
  int taken;
  int next_id;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  pb_bank_lanes dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_resv_valid      (resv_valid),
      .i_resv            (resv),
      .o_room            (room),
      .i_push_valid      (push_valid),
      .i_push            (push),
      .i_snoop_push_valid(snoop_valid),
      .i_snoop_push      (snoop),
      .i_pointer_valid   (1'b0),
      .i_pointer         ('0),
      .i_beat_valid      (beat_valid),
      .i_beat            (beat),
      .o_lane_valid      (lane_valid),
      .o_lane_beat       (lane_beat),
      .i_lane_ready      (lane_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int model_room(int core, int lane);
    return LANE_DEPTH - entries[core][lane] - reserved[core][lane];
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    taken = 0;
    next_id = 0;
    slot_wait = 0;
    rst_n = 1'b0;
    resv_valid = 1'b0;
    resv = '0;
    push_valid = 1'b0;
    push = '0;
    snoop_valid = 1'b0;
    snoop = '0;
    beat_valid = 1'b0;
    beat = '0;
    foreach (lane_ready[core, lane]) begin
      lane_ready[core][lane] = 1'b0;
      entries[core][lane] = 0;
      reserved[core][lane] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_pb_bank_lanes: %0d cycles of reservations, pushes, snoops and data", CYCLES);

    for (int cycle = 0; cycle < CYCLES + DRAIN_CYCLES; cycle++) begin
      bit traffic;
      traffic = (cycle < CYCLES);
      if (cycle % 5000 == 0)
        $display("tb_pb_bank_lanes: cycle %0d, %0d beats checked", cycle, taken);

      // Drive this cycle's inputs
      #1;
      foreach (lane_ready[core, lane]) lane_ready[core][lane] = ($urandom_range(0, 99) < 60);

      // Reserve for a new answer when there is room
      resv_valid = 1'b0;
      if (traffic && $urandom_range(0, 99) < 60) begin
        resv.core  = pb_core_t'($urandom);
        resv.lane  = pb_lane_e'($urandom_range(0, NUM_LANES - 1));
        resv.beats = pb_beats_t'($urandom_range(1, 2));
        if (int'(room[resv.core][resv.lane]) >= int'(resv.beats)) resv_valid = 1'b1;
      end

      // Push the answer reserved three cycles ago, data only into a free slot
      push_valid = 1'b0;
      if (pending.size() > 0 && pending_age[0] >= PIPE_DELAY) begin
        pb_bk_lane_resv_t old;
        old = pending[0];
        push_valid = 1'b1;
        push = '0;
        push.core = old.core;
        push.lane = old.lane;
        push.resv_beats = old.beats;
        push.beats = pb_beats_t'($urandom_range(0, int'(old.beats)));
        push.data = (push.beats == pb_beats_t'(2)) && (slot_wait == 0) &&
            ($urandom_range(0, 99) < 70);
        push.kind = pb_lane_kind_e'($urandom_range(0, 9));
        push.id = REQ_ID_W'(next_id);
        push.addr = pb_line_addr_t'({$urandom, $urandom});
        push.grant = pb_grant_e'($urandom_range(0, 2));
        push.idx_ptr = pb_idx_ptr_t'($urandom);
        next_id++;
      end

      // Snoop when both kinds of lane have room for it
      snoop_valid = 1'b0;
      if (traffic && $urandom_range(0, 99) < 15) begin
        snoop.inv_i = pb_core_vec_t'($urandom);
        snoop.snoop_d = pb_core_vec_t'($urandom);
        snoop.snoop_d_kind = ($urandom_range(0, 1) == 0) ? SNP_SHARED : SNP_INVALIDATE_D;
        snoop.tracker = pb_tracker_t'($urandom_range(0, TRACKERS_PER_BANK - 1));
        snoop.addr = pb_line_addr_t'({$urandom, $urandom});
        snoop_valid = 1'b1;
        for (int core = 0; core < NUM_CORES; core++) begin
          if (snoop.inv_i[core] && int'(room[core][LANE_FETCH]) < SNOOP_ROOM_MIN) snoop_valid = 0;
          if (snoop.snoop_d[core] && int'(room[core][LANE_DATA]) < SNOOP_ROOM_MIN) snoop_valid = 0;
        end
      end

      // Send the next data beat owed
      beat_valid = 1'b0;
      if (owed.size() > 0) begin
        beat_valid = 1'b1;
        beat = owed[0];
      end

      // Check the heads before the edge
      @(negedge clk);
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          checks++;
          if (int'(room[core][lane]) != model_room(core, lane)) begin
            fail($sformatf(
                 "lane %0d.%0d room %0d, model %0d",
                 core,
                 lane,
                 room[core][lane],
                 model_room(
                     core, lane
                 )
                 ));
          end
          if (lane_valid[core][lane] && lane_ready[core][lane]) begin
            if (expected[core][lane].size() == 0) begin
              fail($sformatf("lane %0d.%0d gave a beat nobody pushed", core, lane));
            end else if (lane_beat[core][lane] != expected[core][lane][0]) begin
              fail($sformatf(
                   "lane %0d.%0d beat id %0d kind %0d, expected id %0d kind %0d",
                   core,
                   lane,
                   lane_beat[core][lane].id,
                   lane_beat[core][lane].kind,
                   expected[core][lane][0].id,
                   expected[core][lane][0].kind
                   ));
            end
          end
        end
      end

      // Apply the edge to the model
      @(posedge clk);
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (lane_valid[core][lane] && lane_ready[core][lane] &&
              expected[core][lane].size() > 0) begin
            void'(expected[core][lane].pop_front());
            entries[core][lane]--;
            taken++;
          end
        end
      end
      if (beat_valid) begin
        void'(owed.pop_front());
      end
      foreach (pending_age[index]) pending_age[index]++;
      if (slot_wait > 0) slot_wait--;
      if (push_valid) begin
        pb_lane_beat_t header;
        void'(pending.pop_front());
        void'(pending_age.pop_front());
        reserved[push.core][push.lane] -= int'(push.resv_beats);
        entries[push.core][push.lane] += int'(push.beats);
        header = '0;
        header.kind = push.kind;
        header.id = push.id;
        header.addr = push.addr;
        header.grant = push.grant;
        header.idx_ptr = push.idx_ptr;
        for (int index = 0; index < int'(push.beats); index++) begin
          pb_lane_beat_t entry;
          entry = header;
          entry.beat = (index == 1);
          entry.last = (index + 1 == int'(push.beats));
          if (push.data) begin
            pb_bk_beat_t data_beat;
            data_beat.core = push.core;
            data_beat.lane = push.lane;
            data_beat.data = pb_beat_data_t'({8{$urandom}});
            data_beat.poison = pb_beat_poison_t'($urandom);
            data_beat.log_bad = ($urandom_range(0, 9) == 0);
            entry.data = data_beat.data;
            entry.poison = data_beat.poison;
            entry.log_bad = data_beat.log_bad;
            owed.push_back(data_beat);
          end
          expected[push.core][push.lane].push_back(entry);
        end
        if (push.data) slot_wait = 2;
      end
      if (snoop_valid) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          pb_lane_beat_t entry;
          entry = '0;
          entry.tracker = snoop.tracker;
          entry.addr = snoop.addr;
          entry.last = 1'b1;
          if (snoop.inv_i[core]) begin
            entry.kind = LB_INVALIDATE_I;
            expected[core][LANE_FETCH].push_back(entry);
            entries[core][LANE_FETCH]++;
          end
          if (snoop.snoop_d[core]) begin
            entry.kind = (snoop.snoop_d_kind == SNP_SHARED) ? LB_SNOOP_SHARED : LB_SNOOP_INV_D;
            expected[core][LANE_DATA].push_back(entry);
            entries[core][LANE_DATA]++;
          end
        end
      end
      if (resv_valid) begin
        reserved[resv.core][resv.lane] += int'(resv.beats);
        pending.push_back(resv);
        pending_age.push_back(0);
      end
    end

    // Every beat came out
    foreach (expected[core, lane]) begin
      if (expected[core][lane].size() != 0) begin
        fail($sformatf("lane %0d.%0d kept %0d beats", core, lane, expected[core][lane].size()));
      end
    end
    $display("tb_pb_bank_lanes: %0d beats taken, %0d checks", taken, checks);
    if (errors == 0 && taken > 1000) begin
      $display("PASS tb_pb_bank_lanes");
      $finish;
    end else begin
      $display("FAIL tb_pb_bank_lanes: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
