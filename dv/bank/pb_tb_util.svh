// Bank testbench helpers

// Error counting and messages
class pb_tb_log;
  static int errors = 0;
  static longint cycle = 0;
  static int max_errors_shown = 40;
  static int max_errors = 200;
  static bit verbose = 0;

  static function void error(string text);
    errors++;
    if (errors <= max_errors_shown) $display("ERROR %0d @%0d: %s", errors, cycle, text);
    if (errors == max_errors_shown) $display("further errors are counted but not shown");

    // Stop a run that has failed many times over, which a planted fault otherwise keeps going
    if (errors == max_errors) begin
      $display("FAIL: stopped after %0d errors, the first is shown above", errors);
      $fatal(1, "stopped after %0d errors", errors);
    end
  endfunction

  static function void info(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  static function void debug(string text);
    if (verbose) $display("[%0d] %s", cycle, text);
  endfunction
endclass

// Stimulus settings, changed by each test
class pb_tb_knobs;
  // Traffic mix, in percent per cycle and core
  int fetch_rate = 0;
  int data_rate = 0;
  int prefetch_rate = 0;
  int cmo_rate = 0;
  int log_rate = 0;
  int index_rate = 0;
  int promote_rate = 0;
  int victim_rate = 0;
  int write_rate = 10;
  int drop_rate = 2;
  int ext_snoop_rate = 0;
  int ext_snoop_absent = 10;

  // Backpressure, in percent of cycles with ready low
  int lane_stall = 0;
  int fab_req_stall = 0;
  int wb_stall = 0;
  int ext_rsp_stall = 0;
  int comp_ack_stall = 0;

  // Delays in cycles
  int snoop_rsp_min = 0;
  int snoop_rsp_max = 0;
  int read_latency_min = 20;
  int read_latency_max = 20;
  int comp_latency_min = 10;
  int comp_latency_max = 10;
  int wb_send_min = 0;
  int wb_send_max = 0;
  int grant_unique_pct = 50;
  int data_gap = 0;
  bit data_interleave = 0;
  int grant_dirty_pct = 0;

  // Address pool: sets of this bank and tags per set
  int pool_sets = 2;
  int pool_tags = 20;
  int pool_set_base = 5;

  // Limits per core
  int fetch_outstanding = 8;
  int data_outstanding = 8;
  int low_outstanding = 16;

  // Watchdog on a request or fabric transaction, in cycles
  int watchdog = 20000;
endclass

// Line helpers
class pb_tb_line;
  // Return the memory contents of a line before anything writes it
  static function pb_pkg::pb_line_t initial_value(pb_pkg::pb_line_addr_t addr);
    pb_pkg::pb_line_t line;
    logic [63:0] word;
    line.poison = '0;
    for (int g = 0; g < pb_pkg::GRANULES_PER_LINE; g++) begin
      word = {24'h5eed00, addr} ^ (64'h9e37_79b9_7f4a_7c15 * (g + 1));
      line.data[g*64+:64] = word;
    end
    return line;
  endfunction

  // Draw a new line value
  static function pb_pkg::pb_line_t random_value();
    pb_pkg::pb_line_t line;
    line.poison = '0;
    for (int word = 0; word < pb_pkg::LINE_W / 32; word++) line.data[word*32+:32] = $urandom;
    return line;
  endfunction

  // Compare a line against the expected value, skipping poisoned granules
  static function bit same(pb_pkg::pb_line_t seen, pb_pkg::pb_line_t expected);
    if (seen.poison !== expected.poison) return 0;
    for (int g = 0; g < pb_pkg::GRANULES_PER_LINE; g++) begin
      if (!expected.poison[g] && seen.data[g*64+:64] !== expected.data[g*64+:64]) return 0;
    end
    return 1;
  endfunction

  static function string show(pb_pkg::pb_line_t line);
    return $sformatf("poison %02h data %016h..%016h", line.poison, line.data[511:448],
                     line.data[63:0]);
  endfunction
endclass

// Outstanding core request seen by the reference model
class pb_tb_req;
  int core;
  int lane;
  int key_id;
  pb_pkg::pb_bank_req_t req;
  pb_pkg::pb_line_t line;
  longint queued_at;
  longint accepted_at = -1;
  longint beat0_at = -1;
  longint done_at = -1;
  pb_pkg::pb_lane_kind_e rsp_kind;
  longint cmo_mark;
  int beats = 0;
  pb_pkg::pb_line_t rsp_line;
  pb_pkg::pb_grant_e rsp_grant;
  pb_pkg::pb_idx_ptr_t rsp_idx;
  bit rsp_log_bad;
  bit accepted = 0;

  // A notice-only transfer on the fetch channel, which has no answer
  bit notice_only = 0;

  // Index pointer of a demand fetch sent ahead on the prefetch lane
  bit early_seen = 0;
  pb_pkg::pb_idx_ptr_t early_idx;
  longint early_at = -1;

  // The pointer a demand fetch returned, whichever beat carried it
  function pb_pkg::pb_idx_ptr_t pointer();
    return early_seen ? early_idx : rsp_idx;
  endfunction

  // Log read: the values it may return, since a write of the line may overtake it
  pb_pkg::pb_line_t log_values[$];
endclass
