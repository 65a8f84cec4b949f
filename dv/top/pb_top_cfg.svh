// Knobs of one test

class pb_top_cfg;
  string test_name;
  longint unsigned seed;

  // Cycles a request or snoop may stay unanswered
  int watchdog = 20000;

  // Fabric latency in cycles and readiness in percent
  int read_latency_min = 20;
  int read_latency_max = 70;
  int beat_gap_min = 0;
  int beat_gap_max = 2;
  int comp_latency_min = 4;
  int comp_latency_max = 30;
  int snoop_latency_max = 20;
  int req_ready_pct = 100;
  int dout_ready_pct = 100;
  int rsp_ready_pct = 100;
  int grant_unique_pct = 50;
  int grant_dirty_pct = 10;

  // Other agent on the fabric, in operations per thousand cycles
  int ext_rate = 0;
  int ext_write_pct = 50;
  int ext_spurious_pct = 10;
  int ext_poison_pct = 0;
  int ext_outstanding_max = 4;
  pb_line_addr_t ext_pool[$];

  // Core models
  int snoop_delay_max = 6;
  int retire_delay_max = 4;
  int fetch_think_max = 2;
  int miss_think_min = 0;
  int miss_think_max = 0;
  int l1d_sets = 8;
  int l1d_ways = 2;

  // Software view of the configuration, for the reference model
  bit stream_en[NUM_CORES];
  bit log_en[NUM_CORES];

  // Line whose events are printed, from +pb_trace_line
  bit tracing;
  pb_line_addr_t trace_line;

  function new(string test_name, longint unsigned seed);
    this.test_name = test_name;
    this.seed = seed;
    tracing = $value$plusargs("pb_trace_line=%h", trace_line);
  endfunction

  // Print an event of the traced line
  function void note(pb_line_addr_t addr, longint now, string text);
    if (tracing && addr == trace_line) $display("[trace] cycle %0d line %0h: %s", now, addr, text);
  endfunction
endclass
