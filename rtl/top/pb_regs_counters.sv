// Event counter bank

module pb_regs_counters
  import pb_pkg::*;
  import pb_fabric_pkg::*;
  import pb_regs_map_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Event pulses
    input pb_core_events_t i_core_events[NUM_CORES],
    input pb_bank_events_t i_bank_events[NUM_BANKS],
    input pb_fabric_events_t i_fabric_events,
    input pb_err_fabric_ids_t i_bank_fabric_id[NUM_BANKS],

    // Clear and read windows
    input  logic                     i_clear,
    input  logic                     i_sample,
    input  logic [COUNT_EVENT_W-1:0] i_event,
    output logic [   MAP_DATA_W-1:0] o_core_window  [  CORE_COUNT_INSTANCES],
    output logic [   MAP_DATA_W-1:0] o_bank_window  [  BANK_COUNT_INSTANCES],
    output logic [   MAP_DATA_W-1:0] o_fabric_window[FABRIC_COUNT_INSTANCES]
);

  localparam int CORE_EVENTS = $bits(pb_core_events_t);
  localparam int BANK_EVENTS = $bits(pb_bank_events_t);
  localparam int FABRIC_EVENTS = FABRIC_COUNT_EVENTS;
  localparam int COUNT_W = MAP_DATA_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WB_COUNT_W-1:0] fabric_step_t;

  // Check the map against the event structures
  if (CORE_EVENTS != CORE_COUNT_EVENTS || NUM_CORES != CORE_COUNT_INSTANCES) begin : g_core_check
    $error(
        "core counters: map has %0d x %0d, design has %0d x %0d",
        CORE_COUNT_INSTANCES,
        CORE_COUNT_EVENTS,
        NUM_CORES,
        CORE_EVENTS
    );
  end
  if (BANK_EVENTS != BANK_COUNT_EVENTS || NUM_BANKS > BANK_COUNT_INSTANCES) begin : g_bank_check
    $error(
        "bank counters: map has %0d x %0d, design has %0d x %0d",
        BANK_COUNT_INSTANCES,
        BANK_COUNT_EVENTS,
        NUM_BANKS,
        BANK_EVENTS
    );
  end
  if ($bits(
          pb_fabric_events_t
      ) != FABRIC_EVENTS - 1 + WB_COUNT_W || FABRIC_COUNT_INSTANCES != 1) begin : g_fabric_check
    $error(
        "fabric counters: map has %0d x %0d, design has %0d bits",
        FABRIC_COUNT_INSTANCES,
        FABRIC_EVENTS,
        $bits(
            pb_fabric_events_t
        )
    );
  end

  logic         [CORE_EVENTS-1:0] core_pulse_nxt    [    NUM_CORES];
  logic         [CORE_EVENTS-1:0] core_pulse_r      [    NUM_CORES];
  logic         [BANK_EVENTS-1:0] bank_pulse_nxt    [    NUM_BANKS];
  logic         [BANK_EVENTS-1:0] bank_pulse_r      [    NUM_BANKS];
  count_t                         core_count_nxt    [    NUM_CORES] [CORE_EVENTS];
  count_t                         core_count_r      [    NUM_CORES] [CORE_EVENTS];
  count_t                         bank_count_nxt    [    NUM_BANKS] [BANK_EVENTS];
  count_t                         bank_count_r      [    NUM_BANKS] [BANK_EVENTS];
  count_t                         core_window_nxt   [    NUM_CORES];
  count_t                         core_window_r     [    NUM_CORES];
  count_t                         bank_window_nxt   [    NUM_BANKS];
  count_t                         bank_window_r     [    NUM_BANKS];
  fabric_step_t                   fabric_step_nxt   [FABRIC_EVENTS];
  fabric_step_t                   fabric_step_r     [FABRIC_EVENTS];
  count_t                         fabric_count_nxt  [FABRIC_EVENTS];
  count_t                         fabric_count_r    [FABRIC_EVENTS];
  count_t                         fabric_window_nxt;
  count_t                         fabric_window_r;

  // Number events in declaration order
  // The first field of a packed structure is its top bit, so event e is bit EVENTS-1-e.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int event_index = 0; event_index < CORE_EVENTS; event_index++) begin
        core_pulse_nxt[core][event_index] = i_core_events[core][CORE_EVENTS-1-event_index];
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int event_index = 0; event_index < BANK_EVENTS; event_index++) begin
        bank_pulse_nxt[bank][event_index] = i_bank_events[bank][BANK_EVENTS-1-event_index];
      end
    end
  end

  // Name the fabric steps, which add the buffer level as well as pulses
  always_comb begin
    fabric_step_nxt[FABRIC_COUNT_REQ_READ] = fabric_step_t'(i_fabric_events.req_read);
    fabric_step_nxt[FABRIC_COUNT_REQ_PREFETCH] = fabric_step_t'(i_fabric_events.req_prefetch);
    fabric_step_nxt[FABRIC_COUNT_REQ_CMO] = fabric_step_t'(i_fabric_events.req_cmo);
    fabric_step_nxt[FABRIC_COUNT_REQ_WRITE] = fabric_step_t'(i_fabric_events.req_write);
    fabric_step_nxt[FABRIC_COUNT_REQ_EVICT] = fabric_step_t'(i_fabric_events.req_evict);
    fabric_step_nxt[FABRIC_COUNT_REQ_AGED] = fabric_step_t'(i_fabric_events.req_aged);
    fabric_step_nxt[FABRIC_COUNT_SNOOP] = fabric_step_t'(i_fabric_events.snoop);
    fabric_step_nxt[FABRIC_COUNT_SNOOP_DATA] = fabric_step_t'(i_fabric_events.snoop_data);
    fabric_step_nxt[FABRIC_COUNT_FABRIC_ID_ERROR] = fabric_step_t'(i_fabric_events.fabric_id_error);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      fabric_step_nxt[FABRIC_COUNT_FABRIC_ID_ERROR] += fabric_step_t'(i_bank_fabric_id[bank]);
    end
    fabric_step_nxt[FABRIC_COUNT_WB_LINES] = i_fabric_events.wb_lines;
    fabric_step_nxt[FABRIC_COUNT_SNOOP_UNIQUE] = fabric_step_t'(i_fabric_events.snoop_unique);
    fabric_step_nxt[FABRIC_COUNT_WB_FULL] = fabric_step_t'(i_fabric_events.wb_full);
  end

  // Count the registered pulses
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int event_index = 0; event_index < CORE_EVENTS; event_index++) begin
        core_count_nxt[core][event_index] = core_count_r[core][event_index] +
            count_t'(core_pulse_r[core][event_index]);
        if (i_clear) core_count_nxt[core][event_index] = '0;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int event_index = 0; event_index < BANK_EVENTS; event_index++) begin
        bank_count_nxt[bank][event_index] = bank_count_r[bank][event_index] +
            count_t'(bank_pulse_r[bank][event_index]);
        if (i_clear) bank_count_nxt[bank][event_index] = '0;
      end
    end
    for (int event_index = 0; event_index < FABRIC_EVENTS; event_index++) begin
      fabric_count_nxt[event_index] = fabric_count_r[event_index] +
          count_t'(fabric_step_r[event_index]);
      if (i_clear) fabric_count_nxt[event_index] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        core_pulse_r[core] <= '0;
        for (int event_index = 0; event_index < CORE_EVENTS; event_index++) begin
          core_count_r[core][event_index] <= '0;
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_pulse_r[bank] <= '0;
        for (int event_index = 0; event_index < BANK_EVENTS; event_index++) begin
          bank_count_r[bank][event_index] <= '0;
        end
      end
      for (int event_index = 0; event_index < FABRIC_EVENTS; event_index++) begin
        fabric_step_r[event_index]  <= '0;
        fabric_count_r[event_index] <= '0;
      end
    end else begin
      core_pulse_r   <= core_pulse_nxt;
      bank_pulse_r   <= bank_pulse_nxt;
      core_count_r   <= core_count_nxt;
      bank_count_r   <= bank_count_nxt;
      fabric_step_r  <= fabric_step_nxt;
      fabric_count_r <= fabric_count_nxt;
    end
  end

  // Pick one counter per block for the read mux
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_window_nxt[core] = core_window_r[core];
      if (i_sample) begin
        core_window_nxt[core] = '0;
        for (int event_index = 0; event_index < CORE_EVENTS; event_index++) begin
          if (int'(i_event) == event_index) begin
            core_window_nxt[core] |= core_count_r[core][event_index];
          end
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_window_nxt[bank] = bank_window_r[bank];
      if (i_sample) begin
        bank_window_nxt[bank] = '0;
        for (int event_index = 0; event_index < BANK_EVENTS; event_index++) begin
          if (int'(i_event) == event_index) begin
            bank_window_nxt[bank] |= bank_count_r[bank][event_index];
          end
        end
      end
    end
    fabric_window_nxt = fabric_window_r;
    if (i_sample) begin
      fabric_window_nxt = '0;
      for (int event_index = 0; event_index < FABRIC_EVENTS; event_index++) begin
        if (int'(i_event) == event_index) begin
          fabric_window_nxt |= fabric_count_r[event_index];
        end
      end
    end
  end

  // Window data is sampled before every read, so it needs no reset
  always_ff @(posedge i_clk) begin
    core_window_r   <= core_window_nxt;
    bank_window_r   <= bank_window_nxt;
    fabric_window_r <= fabric_window_nxt;
  end

  // Drive the windows, with banks beyond this build reading zero
  assign o_core_window = core_window_r;
  assign o_fabric_window[0] = fabric_window_r;
  for (genvar bank = 0; bank < BANK_COUNT_INSTANCES; bank++) begin : g_bank_window
    if (bank < NUM_BANKS) begin : g_present
      assign o_bank_window[bank] = bank_window_r[bank];
    end else begin : g_absent
      assign o_bank_window[bank] = '0;
    end
  end

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !check_en_r);

  // Keep the counters and pulses of the cycle before
  // The copies are flops because a past value of a continuous assignment is not sampled alike in
  // every simulator.
  count_t                         core_before_r       [    NUM_CORES] [CORE_EVENTS];
  count_t                         bank_before_r       [    NUM_BANKS] [BANK_EVENTS];
  logic         [CORE_EVENTS-1:0] core_pulse_before_r [    NUM_CORES];
  logic         [BANK_EVENTS-1:0] bank_pulse_before_r [    NUM_BANKS];
  count_t                         fabric_before_r     [FABRIC_EVENTS];
  fabric_step_t                   fabric_step_before_r[FABRIC_EVENTS];
  logic                           step_check_r;

  always_ff @(posedge i_clk) begin
    core_before_r <= core_count_r;
    bank_before_r <= bank_count_r;
    core_pulse_before_r <= core_pulse_r;
    bank_pulse_before_r <= bank_pulse_r;
    fabric_before_r <= fabric_count_r;
    fabric_step_before_r <= fabric_step_r;
    step_check_r <= i_rst_n & ~i_clear;
  end

  // Every counter moves by its own step only
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_assert
    for (genvar event_index = 0; event_index < CORE_EVENTS; event_index++) begin : g_event
      a_core_step :
      assert property (step_check_r |-> core_count_r[core][event_index] ==
          core_before_r[core][event_index] + count_t'(core_pulse_before_r[core][event_index]));
    end
  end
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_assert
    for (genvar event_index = 0; event_index < BANK_EVENTS; event_index++) begin : g_event
      a_bank_step :
      assert property (step_check_r |-> bank_count_r[bank][event_index] ==
          bank_before_r[bank][event_index] + count_t'(bank_pulse_before_r[bank][event_index]));
    end
  end
  for (genvar event_index = 0; event_index < FABRIC_EVENTS; event_index++) begin : g_fabric_assert
    a_fabric_step :
    assert property (step_check_r |-> fabric_count_r[event_index] ==
        fabric_before_r[event_index] + count_t'(fabric_step_before_r[event_index]));
  end
`endif

endmodule
