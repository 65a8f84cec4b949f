// Register block testbench

module tb_pb_regs;
  import pb_pkg::*;
  import pb_fabric_pkg::*;

  localparam int CORE_EVENTS = 22;
  localparam int BANK_EVENTS = 18;
  localparam int FABRIC_EVENTS = 12;
  localparam int FABRIC_WB_LINES = 9;
  localparam int FABRIC_FABRIC_ID = 8;
  localparam int MAP_BANKS = 8;
  localparam int SOURCES = NUM_BANKS + NUM_TOP_ERR + 2 * NUM_CORES;
  localparam int INIT_CYCLES = 1500;
  localparam int INIT_QUIET = 40;
  localparam int POLL_LIMIT = 400;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int ACCESS_CYCLES = 3;
  localparam int WAY_LINES = NUM_BANKS * SETS_PER_BANK;
  localparam logic [31:0] COUNT_NEAR_FULL = 32'hFFFF_FFF0;
  localparam int SATURATION_ROUNDS = 32;

  // Offsets and values from the register guide
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_GEOMETRY = 12'h004;
  localparam logic [11:0] R_CTRL = 12'h010;
  localparam logic [11:0] R_LOG_STATUS = 12'h014;
  localparam logic [11:0] R_CFG_STATUS = 12'h018;
  localparam logic [11:0] R_WAY_MASK = 12'h040;
  localparam logic [11:0] R_LOG_SHARE = 12'h044;
  localparam int CORE_STRIDE = 8;
  localparam logic [11:0] R_MAINT_CMD = 12'h080;
  localparam logic [11:0] R_MAINT_STATUS = 12'h084;
  localparam logic [11:0] R_ERR_STATUS = 12'h0C0;
  localparam logic [11:0] R_ERR_INFO = 12'h0C4;
  localparam logic [11:0] R_ERR_ADDR_LO = 12'h0C8;
  localparam logic [11:0] R_ERR_ADDR_HI = 12'h0CC;
  localparam logic [11:0] R_ERR_COUNT = 12'h0D0;
  localparam logic [11:0] R_ERR_IRQ_STATUS = 12'h0E0;
  localparam logic [11:0] R_ERR_IRQ_ENABLE = 12'h0E4;
  localparam logic [11:0] R_CORE_COUNT = 12'h200;
  localparam logic [11:0] R_BANK_COUNT = 12'h400;
  localparam logic [11:0] R_FABRIC_COUNT = 12'h800;
  localparam int COUNT_STRIDE = 'h80;
  localparam logic [31:0] ID_VALUE = 32'h5042_0100;
  localparam logic [15:0] IRQ_KINDS = 16'h0FFE;
  localparam int CLEAR_BIT = 31;
  localparam logic [3:0] KIND_LOG_SHARE = 4'd10;
  localparam logic [3:0] KIND_WAY_MASK = 4'd11;
  localparam logic [2:0] OP_FLUSH_ALL = 3'd1;
  localparam logic [2:0] OP_FLUSH_SET_WAY = 3'd2;
  localparam logic [2:0] OP_GROW = 3'd3;
  localparam logic [2:0] OP_SHRINK = 3'd4;

  // Design under test
  logic                                clk;
  logic                                rst_n;
  logic                                rst_pin_n;
  pb_cfg_t                             cfg;
  logic                                maint_cmd_valid;
  pb_maint_cmd_t                       maint_cmd;
  pb_maint_status_t                    maint_status;
  pb_core_events_t                     core_events     [  NUM_CORES];
  pb_bank_events_t                     bank_events     [  NUM_BANKS];
  pb_fabric_events_t                   fabric_events;
  logic              [  NUM_BANKS-1:0] bank_err_valid;
  pb_err_report_t                      bank_err        [  NUM_BANKS];
  logic              [NUM_TOP_ERR-1:0] top_err_valid;
  pb_err_rec_t                         top_err         [NUM_TOP_ERR];
  logic                                irq;

  tb_pb_regs_apb apb (.clk(clk));

  pb_regs u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rst_pin_n(rst_pin_n),
      .i_psel(apb.psel),
      .i_penable(apb.penable),
      .i_pwrite(apb.pwrite),
      .i_paddr(apb.paddr),
      .i_pwdata(apb.pwdata),
      .o_prdata(apb.prdata),
      .o_pready(apb.pready),
      .o_pslverr(apb.pslverr),
      .o_cfg(cfg),
      .o_maint_cmd_valid(maint_cmd_valid),
      .o_maint_cmd(maint_cmd),
      .i_maint_status(maint_status),
      .i_core_events(core_events),
      .i_bank_events(bank_events),
      .i_fabric_events(fabric_events),
      .i_bank_err_valid(bank_err_valid),
      .i_bank_err(bank_err),
      .i_top_err_valid(top_err_valid),
      .i_top_err(top_err),
      .o_irq(irq)
  );

  // Stimulus and engine state
  logic          events_on;
  int            event_percent;
  int            init_left;
  logic          engine_active;
  int            engine_wait;
  int            engine_left;
  pb_maint_cmd_t engine_cmd;
  logic          engine_fail;
  int            next_latency;
  int            next_duration;
  logic          next_fail;
  longint        engine_done_cycle;

  // Register model, from the rules of the register guide
  class regs_model;
    logic             [NUM_CORES-1:0] stream_en;
    logic             [NUM_CORES-1:0] log_en;
    logic                             mem_fill_en;
    logic             [         15:0] way_mask       [    NUM_CORES];
    logic             [         12:0] share_base     [    NUM_CORES];
    logic             [         13:0] share_lines    [    NUM_CORES];
    logic             [          2:0] cmd_op;
    logic             [          3:0] cmd_way;
    logic             [          2:0] cmd_bank;
    logic             [          8:0] cmd_set;
    logic                             outstanding;
    logic                             done;
    logic                             error;
    logic                             err_valid;
    logic                             overflow;
    pb_err_rec_t                      err_rec;
    logic             [         31:0] err_count;
    logic             [         15:0] irq_status;
    logic             [         15:0] irq_enable;
    logic             [NUM_CORES-1:0] log_blocked;
    logic             [NUM_CORES-1:0] mask_closed;
    logic             [         31:0] core_count     [    NUM_CORES] [CORE_EVENTS];
    logic             [         31:0] bank_count     [    NUM_BANKS] [BANK_EVENTS];
    logic             [         31:0] fabric_count   [FABRIC_EVENTS];
    pb_maint_cmd_t                    expected_cmds  [            $];
    pb_maint_status_t                 status;
    longint                           clear_from;
    int                               mismatches;
    string                            first_mismatch;

    // Report a difference from the model
    function void mismatch(string text);
      if (mismatches == 0) first_mismatch = text;
      mismatches++;
      $display("[tb_pb_regs] mismatch at %0t: %s", $time, text);
    endfunction

    function logic fits(int core);
      int capacity;
      capacity = int'(status.log_ways) * WAY_LINES;
      return share_lines[core] != '0 &&
          int'(share_base[core]) + int'(share_lines[core]) <= capacity;
    endfunction

    // A mask is closed when it names no way outside the log ways and the way being added
    function logic closed(int core);
      logic [15:0] ways;
      ways = '0;
      for (int way = 0; way < 16; way++) begin
        if (way >= 16 - int'(status.log_ways)) ways[way] = 1'b1;
        if (status.log_pending && way == 15 - int'(status.log_ways)) ways[way] = 1'b1;
      end
      return (way_mask[core] & ~ways) == '0;
    endfunction

    // A report of one error
    function pb_err_report_t single_report(pb_err_rec_t rec);
      pb_err_report_t report;
      report = '0;
      report.count = 1;
      report.kinds[rec.kind] = 1'b1;
      report.fabric_ids = pb_err_fabric_ids_t'(rec.kind == ERR_FABRIC_ID);
      report.rec = rec;
      return report;
    endfunction

    // Apply one cycle of error reports in priority order. A bank's report can count several
    // errors, and only its record can be kept.
    function void errors(logic valid[SOURCES], pb_err_report_t report[SOURCES]);
      int reported;
      logic [32:0] sum;
      reported = 0;
      for (int source = 0; source < SOURCES; source++) begin
        if (valid[source]) begin
          irq_status = irq_status | 16'(report[source].kinds);
          if (reported == 0 && !err_valid) begin
            err_valid = 1'b1;
            err_rec   = report[source].rec;
            if (report[source].count > 1) overflow = 1'b1;
          end else begin
            overflow = 1'b1;
          end
          reported += int'(report[source].count);
        end
      end
      sum = {1'b0, err_count} + 33'(reported);
      err_count = sum[32] ? '1 : sum[31:0];
      irq_status = irq_status & IRQ_KINDS;
    endfunction

    // Raise configuration errors whose condition has just started
    function void config_check();
      logic           valid [SOURCES];
      pb_err_rec_t    rec   [SOURCES];
      pb_err_report_t report[SOURCES];
      for (int source = 0; source < SOURCES; source++) begin
        valid[source] = 1'b0;
        rec[source]   = '0;
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        logic blocked;
        logic empty;
        blocked = log_en[core] && !fits(core);
        empty   = closed(core);
        if (blocked && !log_blocked[core]) begin
          valid[NUM_BANKS+NUM_TOP_ERR+core] = 1'b1;
          rec[NUM_BANKS+NUM_TOP_ERR+core].kind = pb_err_kind_e'(KIND_LOG_SHARE);
          rec[NUM_BANKS+NUM_TOP_ERR+core].core = pb_core_t'(core);
        end
        if (empty && !mask_closed[core]) begin
          valid[NUM_BANKS+NUM_TOP_ERR+NUM_CORES+core] = 1'b1;
          rec[NUM_BANKS+NUM_TOP_ERR+NUM_CORES+core].kind = pb_err_kind_e'(KIND_WAY_MASK);
          rec[NUM_BANKS+NUM_TOP_ERR+NUM_CORES+core].core = pb_core_t'(core);
        end
        log_blocked[core] = blocked;
        mask_closed[core] = empty;
      end
      foreach (rec[source]) report[source] = single_report(rec[source]);
      errors(valid, report);
    endfunction

    function void reset();
      stream_en = '0;
      log_en = '0;
      mem_fill_en = 1'b0;
      for (int core = 0; core < NUM_CORES; core++) begin
        way_mask[core] = 16'hFFFF;
        share_base[core] = '0;
        share_lines[core] = '0;
        for (int index = 0; index < CORE_EVENTS; index++) core_count[core][index] = '0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int index = 0; index < BANK_EVENTS; index++) bank_count[bank][index] = '0;
      end
      for (int index = 0; index < FABRIC_EVENTS; index++) fabric_count[index] = '0;
      cmd_op = '0;
      cmd_way = '0;
      cmd_bank = '0;
      cmd_set = '0;
      outstanding = 1'b0;
      done = 1'b0;
      error = 1'b0;
      err_valid = 1'b0;
      overflow = 1'b0;
      err_rec = '0;
      err_count = '0;
      irq_status = '0;
      irq_enable = '0;
      log_blocked = '0;
      mask_closed = '0;
      expected_cmds.delete();
    endfunction

    // Expected read value, and whether the address is mapped
    function logic read(logic [11:0] addr, output logic [31:0] value);
      int offset;
      int block;
      int index;
      value = '0;
      if (addr[1:0] != 2'b00) return 1'b0;
      case (addr)
        R_ID: value = ID_VALUE;
        R_GEOMETRY: value = {8'(NUM_CORES), 8'(NUM_BANKS), 16'(SETS_PER_BANK)};
        R_CTRL: begin
          value[3:0]  = stream_en;
          value[11:8] = log_en;
          value[16]   = mem_fill_en;
        end
        R_LOG_STATUS: begin
          value[1:0] = status.log_ways;
          value[4]   = status.log_pending;
        end
        R_CFG_STATUS: begin
          for (int core = 0; core < NUM_CORES; core++) begin
            value[core]   = !fits(core);
            value[8+core] = closed(core);
          end
        end
        R_MAINT_CMD: begin
          value[2:0]   = cmd_op;
          value[7:4]   = cmd_way;
          value[10:8]  = cmd_bank;
          value[24:16] = cmd_set;
        end
        R_MAINT_STATUS: begin
          value[0] = status.init_done;
          value[1] = status.busy | outstanding;
          value[2] = done;
          value[3] = error;
        end
        R_ERR_STATUS: value[1:0] = {overflow, err_valid};
        R_ERR_INFO: begin
          value[3:0]   = err_rec.kind;
          value[5:4]   = err_rec.core;
          value[10:8]  = 3'(err_rec.bank);
          value[15:12] = err_rec.way;
          value[24:16] = 9'(err_rec.set);
        end
        R_ERR_ADDR_LO: value = err_rec.addr[31:0];
        R_ERR_ADDR_HI: value[7:0] = err_rec.addr[39:32];
        R_ERR_COUNT: value = err_count;
        R_ERR_IRQ_STATUS: value[15:0] = irq_status;
        R_ERR_IRQ_ENABLE: value[15:0] = irq_enable;
        default: begin
          offset = int'(addr);
          for (int core = 0; core < NUM_CORES; core++) begin
            if (offset == int'(R_WAY_MASK) + core * CORE_STRIDE) begin
              value[15:0] = way_mask[core];
              return 1'b1;
            end
            if (offset == int'(R_LOG_SHARE) + core * CORE_STRIDE) begin
              value[12:0]  = share_base[core];
              value[29:16] = share_lines[core];
              return 1'b1;
            end
          end
          block = (offset - int'(R_CORE_COUNT)) / COUNT_STRIDE;
          index = (offset % COUNT_STRIDE) / 4;
          if (offset >= int'(R_CORE_COUNT) && block < NUM_CORES && index < CORE_EVENTS) begin
            value = core_count[block][index];
            return 1'b1;
          end
          block = (offset - int'(R_BANK_COUNT)) / COUNT_STRIDE;
          if (offset >= int'(R_BANK_COUNT) && block < MAP_BANKS && index < BANK_EVENTS) begin
            if (block < NUM_BANKS) value = bank_count[block][index];
            return 1'b1;
          end
          block = (offset - int'(R_FABRIC_COUNT)) / COUNT_STRIDE;
          if (offset >= int'(R_FABRIC_COUNT) && block < 1 && index < FABRIC_EVENTS) begin
            value = fabric_count[index];
            return 1'b1;
          end
          return 1'b0;
        end
      endcase
      return 1'b1;
    endfunction

    // Apply a write to the model and give the expected PSLVERR
    function logic write(logic [11:0] addr, logic [31:0] data, longint now);
      logic [31:0] unused;
      logic        legal;
      if (!read(addr, unused)) return 1'b1;
      case (addr)
        R_CTRL: begin
          stream_en = data[3:0];
          log_en = data[11:8];
          mem_fill_en = data[16];
          if (data[CLEAR_BIT]) begin
            clear_from = now + 2;
            err_count  = '0;
          end
          config_check();
        end
        R_MAINT_CMD: begin
          legal = 1'b1;
          case (data[2:0])
            OP_FLUSH_ALL, OP_FLUSH_SET_WAY: legal = 1'b1;
            OP_GROW: legal = int'(status.log_ways) < LOG_WAYS_MAX;
            OP_SHRINK: legal = status.log_ways != '0;
            default: legal = 1'b0;
          endcase
          if (int'(data[10:8]) >= NUM_BANKS || int'(data[24:16]) >= SETS_PER_BANK) legal = 1'b0;
          if (!legal || outstanding || status.busy || !status.init_done) return 1'b1;
          cmd_op = data[2:0];
          cmd_way = data[7:4];
          cmd_bank = data[10:8];
          cmd_set = data[24:16];
          outstanding = 1'b1;
          done = 1'b0;
          error = 1'b0;
          expected_cmds.push_back('{op: pb_maint_op_e'(cmd_op), bank: pb_bank_t'(cmd_bank),
                                  set: pb_set_t'(cmd_set), way: pb_way_t'(cmd_way)});
        end
        R_MAINT_STATUS: begin
          if (data[2]) done = 1'b0;
          if (data[3]) error = 1'b0;
        end
        R_ERR_STATUS: begin
          if (data[0]) begin
            err_valid = 1'b0;
            err_rec   = '0;
          end
          if (data[1]) overflow = 1'b0;
        end
        R_ERR_IRQ_STATUS: irq_status = irq_status & ~data[15:0];
        R_ERR_IRQ_ENABLE: irq_enable = data[15:0] & IRQ_KINDS;
        default: begin
          for (int core = 0; core < NUM_CORES; core++) begin
            if (int'(addr) == int'(R_WAY_MASK) + core * CORE_STRIDE) way_mask[core] = data[15:0];
            if (int'(addr) == int'(R_LOG_SHARE) + core * CORE_STRIDE) begin
              share_base[core]  = data[12:0];
              share_lines[core] = data[29:16];
            end
          end
          config_check();
        end
      endcase
      return 1'b0;
    endfunction

    function pb_err_rec_t random_record();
      pb_err_rec_t rec;
      rec.kind = pb_err_kind_e'($urandom_range(1, 11));
      rec.bank = pb_bank_t'($urandom);
      rec.core = pb_core_t'($urandom);
      rec.set  = pb_set_t'($urandom);
      rec.way  = pb_way_t'($urandom);
      rec.addr = {8'($urandom), 32'($urandom)};
      return rec;
    endfunction

    // A bank report of the given number of errors, of the record's kind and others
    function pb_err_report_t bank_report(int count);
      pb_err_report_t report;
      report = single_report(random_record());
      report.count = pb_err_count_t'(count);
      for (int index = 1; index < count; index++) begin
        if ($urandom_range(0, 1) == 0) report.kinds[$urandom_range(1, 11)] = 1'b1;
      end
      if (report.kinds[ERR_FABRIC_ID]) begin
        report.fabric_ids = pb_err_fabric_ids_t'(
            (count > 1 && $urandom_range(0, 1) == 0) ? ERR_FABRIC_ID_REPORTS : 1);
      end
      return report;
    endfunction

    // Make one cycle of reports from the given sources and apply it. Banks without a report
    // count nothing, as the banks do.
    function void inject(logic [NUM_BANKS-1:0] banks, logic [NUM_TOP_ERR-1:0] tops,
                         int bank_counts[NUM_BANKS], output pb_err_report_t bank_rep[NUM_BANKS],
                         output pb_err_rec_t top_rec[NUM_TOP_ERR]);
      logic           valid [SOURCES];
      pb_err_report_t report[SOURCES];
      for (int source = 0; source < SOURCES; source++) begin
        valid[source]  = 1'b0;
        report[source] = '0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        valid[bank] = banks[bank];
        report[bank] = banks[bank] ? bank_report(bank_counts[bank]) : '0;
        bank_rep[bank] = report[bank];
      end
      for (int top = 0; top < NUM_TOP_ERR; top++) begin
        valid[NUM_BANKS+top] = tops[top];
        report[NUM_BANKS+top] = single_report(random_record());
        top_rec[top] = report[NUM_BANKS+top].rec;
      end
      errors(valid, report);
    endfunction

    function void check_cfg(pb_cfg_t cfg);
      if (cfg.stream_en !== stream_en || cfg.mem_fill_en !== mem_fill_en) begin
        mismatch($sformatf("cfg stream_en %b fill %b", cfg.stream_en, cfg.mem_fill_en));
      end
      if (cfg.log_ways !== status.log_ways || cfg.log_pending !== status.log_pending) begin
        mismatch($sformatf("cfg log_ways %0d pending %b", cfg.log_ways, cfg.log_pending));
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (cfg.way_mask[core] !== way_mask[core]) begin
          mismatch($sformatf("cfg way_mask[%0d] %04x", core, cfg.way_mask[core]));
        end
        if (cfg.log_share[core].base !== share_base[core] ||
            cfg.log_share[core].lines !== share_lines[core]) begin
          mismatch($sformatf("cfg log_share[%0d] %p", core, cfg.log_share[core]));
        end
        if (cfg.log_en[core] !== (log_en[core] && fits(core))) begin
          mismatch($sformatf("cfg log_en[%0d] %b", core, cfg.log_en[core]));
        end
      end
    endfunction

    function void check_irq(logic irq);
      if (irq !== |(irq_status & irq_enable)) begin
        mismatch($sformatf("irq %b, status %04x enable %04x", irq, irq_status, irq_enable));
      end
    endfunction

    function void clear_counts();
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int index = 0; index < CORE_EVENTS; index++) core_count[core][index] = '0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int index = 0; index < BANK_EVENTS; index++) bank_count[bank][index] = '0;
      end
      for (int index = 0; index < FABRIC_EVENTS; index++) fabric_count[index] = '0;
    endfunction
  endclass

  regs_model model;
  // Set one event of a structure by its number in the register guide
  function automatic pb_core_events_t with_core_event(pb_core_events_t events, int index,
                                                      logic value);
    /* verilator no_inline_task */
    case (index)
      0: events.fetch = value;
      1: events.svb_hit = value;
      2: events.svb_claim_hit = value;
      3: events.stream_alloc = value;
      4: events.stream_end_check = value;
      5: events.stream_end_bad = value;
      6: events.stream_end_order = value;
      7: events.stream_end_range = value;
      8: events.prefetch_issued = value;
      9: events.prefetch_skipped = value;
      10: events.block_consumed = value;
      11: events.block_discarded = value;
      12: events.block_invalidated = value;
      13: events.block_dropped = value;
      14: events.log_entry = value;
      15: events.log_entry_drop = value;
      16: events.log_read = value;
      17: events.log_write = value;
      18: events.log_bad = value;
      19: events.index_issued = value;
      20: events.index_drop = value;
      default: events.pointer_lost = value;
    endcase
    return events;
  endfunction

  function automatic pb_bank_events_t with_bank_event(pb_bank_events_t events, int index,
                                                      logic value);
    /* verilator no_inline_task */
    case (index)
      0: events.access = value;
      1: events.hit = value;
      2: events.miss = value;
      3: events.fill = value;
      4: events.writeback = value;
      5: events.ext_snoop = value;
      6: events.back_invalidate = value;
      7: events.index_update = value;
      8: events.index_drop = value;
      9: events.prefetch_drop = value;
      10: events.prefetch_aged = value;
      11: events.tag_corrected = value;
      12: events.data_corrected = value;
      13: events.uncorrectable = value;
      14: events.mshr_full = value;
      15: events.victim_notice = value;
      16: events.notice_drop = value;
      default: events.prefetch_skip = value;
    endcase
    return events;
  endfunction

  // The last fabric event is the writeback buffer level, added every cycle
  function automatic pb_fabric_events_t with_fabric_event(pb_fabric_events_t events, int index,
                                                          int value);
    /* verilator no_inline_task */
    case (index)
      0: events.req_read = 1'(value);
      1: events.req_prefetch = 1'(value);
      2: events.req_cmo = 1'(value);
      3: events.req_write = 1'(value);
      4: events.req_evict = 1'(value);
      5: events.req_aged = 1'(value);
      6: events.snoop = 1'(value);
      7: events.snoop_data = 1'(value);
      8: events.fabric_id_error = 1'(value);
      9: events.wb_lines = WB_COUNT_W'(value);
      10: events.snoop_unique = 1'(value);
      default: events.wb_full = 1'(value);
    endcase
    return events;
  endfunction

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Drive random event pulses and count them
  always @(negedge clk) begin
    pb_core_events_t   core_word;
    pb_bank_events_t   bank_word;
    pb_fabric_events_t fabric_word;
    logic              pulse;
    int                step;
    if (apb.cycle == model.clear_from) model.clear_counts();
    for (int core = 0; core < NUM_CORES; core++) begin
      core_word = '0;
      for (int index = 0; index < CORE_EVENTS; index++) begin
        pulse = events_on && ($urandom_range(0, 99) < event_percent);
        core_word = with_core_event(core_word, index, pulse);
        if (pulse) model.core_count[core][index] = model.core_count[core][index] + 1;
      end
      core_events[core] = core_word;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_word = '0;
      for (int index = 0; index < BANK_EVENTS; index++) begin
        pulse = events_on && ($urandom_range(0, 99) < event_percent);
        bank_word = with_bank_event(bank_word, index, pulse);
        if (pulse) model.bank_count[bank][index] = model.bank_count[bank][index] + 1;
      end
      bank_events[bank] = bank_word;
    end
    fabric_word = '0;
    for (int index = 0; index < FABRIC_EVENTS; index++) begin
      pulse = events_on && ($urandom_range(0, 99) < event_percent);
      step  = int'(pulse);
      if (index == FABRIC_WB_LINES && pulse) begin
        step = (event_percent == 100) ? WB_LINES : $urandom_range(1, WB_LINES);
      end
      fabric_word = with_fabric_event(fabric_word, index, step);
      model.fabric_count[index] = model.fabric_count[index] + 32'(step);
    end
    fabric_events = fabric_word;
  end

  // Model the maintenance engine
  // It walks the tags for INIT_CYCLES after reset, showing busy only after INIT_QUIET cycles so
  // that a command early in the walk is refused for INIT_DONE alone. It runs a command after a
  // set latency. A negative duration pulses done without showing busy, which is used with the
  // flushes only, because the log ways change when busy rises.
  always @(negedge clk) begin
    if (!rst_n) begin
      maint_status  = '0;
      init_left     = INIT_CYCLES;
      engine_active = 1'b0;
    end else begin
      maint_status.done  = 1'b0;
      maint_status.error = 1'b0;
      if (init_left > 0) begin
        init_left = init_left - 1;
        maint_status.busy = (init_left != 0) && (init_left < INIT_CYCLES - INIT_QUIET);
        maint_status.init_done = (init_left == 0);
      end

      if (maint_cmd_valid) begin
        engine_active = 1'b1;
        engine_cmd = maint_cmd;
        engine_wait = next_latency;
        engine_left = next_duration;
        engine_fail = next_fail;
      end else if (engine_active && engine_wait > 0) begin
        engine_wait = engine_wait - 1;
      end else if (engine_active && !maint_status.busy && engine_left >= 0) begin
        maint_status.busy = 1'b1;
        if (engine_cmd.op == MAINT_GROW_LOG) begin
          maint_status.log_pending = 1'b1;
          model.status = maint_status;
          model.config_check();
        end
        if (engine_cmd.op == MAINT_SHRINK_LOG) begin
          maint_status.log_ways = maint_status.log_ways - 1'b1;
          model.status = maint_status;
          model.config_check();
        end
      end else if (engine_active && engine_left > 0) begin
        engine_left = engine_left - 1;
      end else if (engine_active) begin
        maint_status.busy  = 1'b0;
        maint_status.done  = 1'b1;
        maint_status.error = engine_fail;
        if (engine_cmd.op == MAINT_GROW_LOG) begin
          maint_status.log_pending = 1'b0;
          maint_status.log_ways = maint_status.log_ways + 1'b1;
          model.status = maint_status;
          model.config_check();
        end
        engine_active = 1'b0;
        engine_done_cycle = apb.cycle;
        model.outstanding = 1'b0;
        model.done = 1'b1;
        model.error = model.error | engine_fail;
      end
    end
    model.status = maint_status;
  end

  // Check every command pulse against the accepted writes
  always @(negedge clk) begin
    if (rst_n && maint_cmd_valid) begin
      if (model.expected_cmds.size() == 0) begin
        model.mismatch($sformatf("unexpected maintenance command %p", maint_cmd));
      end else begin
        if (maint_cmd !== model.expected_cmds[0]) begin
          model.mismatch($sformatf("command %p, expected %p", maint_cmd, model.expected_cmds[0]));
        end
        void'(model.expected_cmds.pop_front());
      end
    end
  end

  // APB master
  class apb_master;
    virtual tb_pb_regs_apb bus;
    regs_model model;

    function new(virtual tb_pb_regs_apb bus, regs_model model);
      this.bus   = bus;
      this.model = model;
    endfunction

    task access (input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                 output logic [31:0] rdata, output logic err);
      int waited;
      bus.psel = 1'b1;
      bus.penable = 1'b0;
      bus.pwrite = write;
      bus.paddr = addr;
      bus.pwdata = wdata;
      @(negedge bus.clk);
      bus.penable = 1'b1;
      waited = 0;
      do begin
        @(negedge bus.clk);
        waited++;
      end while (!bus.pready && waited < 16);
      if (waited + 1 != ACCESS_CYCLES) begin
        model.mismatch($sformatf("access to 0x%03x took %0d cycles", addr, waited + 1));
      end
      rdata = bus.prdata;
      err   = bus.pslverr;
      @(negedge bus.clk);
      bus.psel = 1'b0;
      bus.penable = 1'b0;
    endtask

    task gap();
      repeat ($urandom_range(0, 2)) @(negedge bus.clk);
    endtask

    task write_reg(input logic [11:0] addr, input logic [31:0] data);
      logic [31:0] rdata;
      logic        err;
      logic        expect_err;
      gap();
      expect_err = model.write(addr, data, bus.cycle);
      access (1'b1, addr, data, rdata, err);
      if (rdata !== '0) model.mismatch($sformatf("write to 0x%03x: PRDATA 0x%08x", addr, rdata));
      if (err !== expect_err) begin
        model.mismatch(
            $sformatf("write 0x%08x to 0x%03x: PSLVERR %b, expected %b", data, addr, err, expect_err
            ));
      end
    endtask

    task read_reg(input logic [11:0] addr, output logic [31:0] data);
      logic err;
      gap();
      access (1'b0, addr, $urandom, data, err);
      if (err) model.mismatch($sformatf("read of 0x%03x: PSLVERR", addr));
    endtask

    task check_reg(input logic [11:0] addr);
      logic [31:0] expected;
      logic [31:0] rdata;
      logic        err;
      logic        mapped;
      gap();
      mapped = model.read(addr, expected);
      access (1'b0, addr, $urandom, rdata, err);
      if (err !== !mapped || rdata !== expected) begin
        model.mismatch($sformatf(
                       "read 0x%03x: 0x%08x PSLVERR %b, expected 0x%08x PSLVERR %b",
                       addr,
                       rdata,
                       err,
                       expected,
                       !mapped
                       ));
      end
    endtask
  endclass

  apb_master master;

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    master.write_reg(addr, data);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    master.read_reg(addr, data);
  endtask

  task automatic check_reg(input logic [11:0] addr);
    master.check_reg(addr);
  endtask

  // Read every word of the map, and the unaligned neighbours of the first registers
  task automatic sweep(input string what);
    $display("[tb_pb_regs] sweep: %s", what);
    for (int word = 0; word < 1024; word++) check_reg(12'(word * 4));
    for (int offset = 0; offset < 'h100; offset += 4) begin
      check_reg(12'(offset + 1 + $urandom_range(0, 2)));
    end
    for (int sample = 0; sample < 128; sample ++) begin
      check_reg(12'($urandom_range(0, 1023) * 4 + $urandom_range(1, 3)));
    end
  endtask

  task automatic sweep_range(input logic [11:0] first, input logic [11:0] last);
    for (int offset = int'(first); offset <= int'(last); offset += 4) check_reg(12'(offset));
  endtask

  task automatic sweep_errors();
    sweep_range(R_ERR_STATUS, R_ERR_IRQ_ENABLE);
  endtask

  task automatic sweep_counters();
    sweep_range(R_CORE_COUNT, 12'h3FC);
    sweep_range(R_BANK_COUNT, 12'h7FC);
    sweep_range(R_FABRIC_COUNT, 12'h87C);
  endtask

  // Compare the configuration outputs with the model
  task automatic check_cfg();
    repeat (3) @(negedge clk);
    model.check_cfg(cfg);
  endtask

  task automatic check_irq();
    repeat (3) @(negedge clk);
    model.check_irq(irq);
  endtask

  // Drive one cycle of error reports from the given sources, each bank report of one error or,
  // now and then, of several
  task automatic inject(input logic [NUM_BANKS-1:0] banks, input logic [NUM_TOP_ERR-1:0] tops);
    int counts[NUM_BANKS];
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      counts[bank] = ($urandom_range(0, 2) == 0) ? $urandom_range(2, ERR_BANK_REPORTS) : 1;
    end
    inject_counts(banks, tops, counts);
  endtask

  // Drive one cycle of reports with the given number of errors in each bank report. A bank
  // adds the FABRIC_ID reports of its cycle to FABRIC_ID_ERROR.
  task automatic inject_counts(input logic [NUM_BANKS-1:0] banks,
                               input logic [NUM_TOP_ERR-1:0] tops, input int counts[NUM_BANKS]);
    model.inject(banks, tops, counts, bank_err, top_err);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (banks[bank]) begin
        model.fabric_count[FABRIC_FABRIC_ID] = model.fabric_count[FABRIC_FABRIC_ID] +
            int'(bank_err[bank].fabric_ids);
      end
    end
    bank_err_valid = banks;
    top_err_valid  = tops;
    @(negedge clk);
    bank_err_valid = '0;
    top_err_valid  = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) bank_err[bank] = '0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until the engine finishes the accepted command
  task automatic wait_maint_done();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      read_reg(R_MAINT_STATUS, status);
      polls++;
    end while (!status[2] && polls < POLL_LIMIT);
    if (!status[2]) model.mismatch("maintenance command never finished");
    check_reg(R_MAINT_STATUS);
  endtask

  task automatic command(input logic [2:0] op, input int bank, input int set, input int way,
                         input int latency, input int duration, input logic fail);
    next_latency  = latency;
    next_duration = duration;
    next_fail     = fail;
    write_reg(R_MAINT_CMD, {7'b0, 9'(set), 5'b0, 3'(bank), 4'(way), 1'b0, op});
  endtask

  // Hold reset, then release it with a read in the first cycle
  task automatic reset_and_read_id();
    logic [31:0] rdata;
    logic        err;
    @(negedge clk);
    rst_n = 1'b0;
    rst_pin_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    events_on = 1'b0;
    bank_err_valid = '0;
    top_err_valid = '0;
    repeat (4) @(negedge clk);
    model.reset();
    model.clear_from = -1;
    rst_n = 1'b1;
    rst_pin_n = 1'b1;
    master.access(1'b0, R_ID, '0, rdata, err);
    if (rdata !== ID_VALUE || err)
      model.mismatch($sformatf("first read after reset: 0x%08x", rdata));
    if (irq !== 1'b0) model.mismatch("irq set after reset");
  endtask

  task automatic clean_errors();
    write_reg(R_ERR_STATUS, 32'h3);
    write_reg(R_ERR_IRQ_STATUS, 32'hFFFF);
    write_reg(R_CTRL, {1'b1, 14'b0, model.mem_fill_en, 4'b0, model.log_en, 4'b0, model.stream_en});
    sweep_errors();
  endtask

  // Reset values, read during the initialization walk
  task automatic test_reset();
    $display("[tb_pb_regs] reset and first-cycle access");
    reset_and_read_id();
    check_cfg();
    if (maint_status.init_done) model.mismatch("init walk too short for the test");
    command(OP_FLUSH_ALL, 0, 0, 0, 1, 4, 1'b0);
    check_reg(R_MAINT_STATUS);
    sweep("reset values during the initialization walk");
  endtask

  task automatic wait_init();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      read_reg(R_MAINT_STATUS, status);
      polls++;
    end while (!status[0] && polls < POLL_LIMIT);
    if (!status[0]) model.mismatch("initialization walk never finished");
    check_reg(R_MAINT_STATUS);
  endtask

  // Read-only and unmapped writes leave the state alone
  task automatic test_write_access();
    logic [11:0] targets[$];
    $display("[tb_pb_regs] read-only and unmapped writes");
    targets = '{
        R_ID,
        R_GEOMETRY,
        R_LOG_STATUS,
        R_CFG_STATUS,
        R_ERR_INFO,
        R_ERR_ADDR_LO,
        R_ERR_ADDR_HI,
        R_ERR_COUNT,
        12'h008,
        12'h00C,
        12'h01C,
        12'h03C,
        12'h060,
        12'h088,
        12'h0D4,
        12'h0E8,
        12'h100,
        12'h1FC,
        12'h200,
        12'h23C,
        12'h27C,
        12'h400,
        12'h438,
        12'h43C,
        12'h5C4,
        12'h600,
        12'h254,
        12'h258,
        12'h7B4,
        12'h800,
        12'h824,
        12'h828,
        12'h880,
        12'hFFC,
        12'h011,
        12'h042,
        12'h081,
        12'h0E2
    };
    foreach (targets[index]) write_reg(targets[index], 32'hFFFF_FFFF);
    sweep("after read-only and unmapped writes");
  endtask

  // Random writes to every writable register, read back through the model
  task automatic test_read_write();
    logic [11:0] addr;
    logic [31:0] data;
    $display("[tb_pb_regs] read/write registers");
    for (int round = 0; round < 200; round++) begin
      case ($urandom_range(
          0, 3
      ))
        0: addr = R_CTRL;
        1: addr = 12'(int'(R_WAY_MASK) + CORE_STRIDE * $urandom_range(0, NUM_CORES - 1));
        2: addr = 12'(int'(R_LOG_SHARE) + CORE_STRIDE * $urandom_range(0, NUM_CORES - 1));
        default: addr = R_ERR_IRQ_ENABLE;
      endcase
      data = $urandom;
      if ($urandom_range(0, 3) == 0) data[15:0] = '0;
      write_reg(addr, data);
      check_reg(addr);
      if (round % 20 == 0) begin
        check_cfg();
        check_irq();
      end
    end
    sweep("after random writes");
  endtask

  // Maintenance commands, refusals and the log ways
  task automatic test_maintenance();
    $display("[tb_pb_regs] maintenance commands");
    write_reg(R_MAINT_STATUS, 32'hC);

    // Refuse a command while one runs
    command(OP_FLUSH_ALL, 0, 0, 0, 1, 40, 1'b0);
    command(OP_FLUSH_SET_WAY, 0, 1, 2, 1, 4, 1'b0);
    check_reg(R_MAINT_STATUS);
    wait_maint_done();
    check_reg(R_MAINT_CMD);
    write_reg(R_MAINT_STATUS, 32'h4);
    check_reg(R_MAINT_STATUS);

    // Refuse one before the engine shows busy
    command(OP_FLUSH_SET_WAY, $urandom_range(0, NUM_BANKS - 1), $urandom_range(0, SETS_PER_BANK - 1
            ), $urandom_range(0, 15), 8, 10, 1'b0);
    command(OP_FLUSH_ALL, 0, 0, 0, 1, 4, 1'b0);
    check_reg(R_MAINT_STATUS);
    wait_maint_done();
    check_reg(R_MAINT_CMD);

    // Refuse unknown operations and places beyond the build
    for (int op = 0; op < 8; op++) begin
      if (op < 1 || op > 4) command(3'(op), 0, 0, 0, 1, 4, 1'b0);
    end
    if (NUM_BANKS < 8) begin
      command(OP_FLUSH_SET_WAY, NUM_BANKS, 0, 0, 1, 4, 1'b0);
      command(OP_FLUSH_SET_WAY, 7, 0, 0, 1, 4, 1'b0);
    end
    if (SETS_PER_BANK < 512) begin
      command(OP_FLUSH_SET_WAY, 0, SETS_PER_BANK, 0, 1, 4, 1'b0);
      command(OP_FLUSH_SET_WAY, 0, 511, 0, 1, 4, 1'b0);
    end
    command(OP_SHRINK, 0, 0, 0, 1, 4, 1'b0);
    check_reg(R_MAINT_STATUS);
    check_reg(R_MAINT_CMD);

    // Grow to two log ways, with the pending flag during the first
    command(OP_GROW, 0, 0, 0, 2, 60, 1'b0);
    wait (maint_status.busy);
    check_reg(R_LOG_STATUS);
    check_cfg();
    wait_maint_done();
    check_reg(R_LOG_STATUS);
    command(OP_GROW, 0, 0, 0, 1, 10, 1'b0);
    wait_maint_done();
    command(OP_GROW, 0, 0, 0, 1, 10, 1'b0);
    check_reg(R_LOG_STATUS);

    // Shrink, with the engine reporting an error
    command(OP_SHRINK, 0, 0, 0, 3, 10, 1'b1);
    wait_maint_done();
    check_reg(R_LOG_STATUS);
    write_reg(R_MAINT_STATUS, 32'h8);
    check_reg(R_MAINT_STATUS);

    // A new command clears DONE
    command(OP_FLUSH_ALL, 0, 0, 0, 1, 30, 1'b0);
    check_reg(R_MAINT_STATUS);
    wait_maint_done();
    check_cfg();
  endtask

  // Read MAINT_STATUS back to back from the end of an accepted write until DONE has shown
  // A read whose first access cycle comes before the engine's done pulse reads BUSY alone, and
  // every later one reads DONE, with ERROR when the command failed.
  task automatic poll_command_end(input logic [2:0] op, input int latency, input int duration,
                                  input logic fail, input int offset, input string what);
    logic   [31:0] rdata;
    logic          err;
    logic   [31:0] expected;
    longint        sampled;
    int            reads;
    engine_done_cycle = -1;
    command(op, 0, 0, 0, latency, duration, fail);
    wait_cycles(offset);
    reads = 0;
    do begin
      sampled = apb.cycle + 1;
      master.access(1'b0, R_MAINT_STATUS, $urandom, rdata, err);
      reads++;
      expected = 32'h1;
      if (engine_done_cycle < 0 || sampled <= engine_done_cycle) begin
        expected[1] = 1'b1;
      end else begin
        expected[2] = 1'b1;
        expected[3] = fail;
      end
      if (err || rdata !== expected) begin
        model.mismatch($sformatf(
                       "%s, offset %0d, read %0d: MAINT_STATUS 0x%08x, expected 0x%08x",
                       what,
                       offset,
                       reads,
                       rdata,
                       expected
                       ));
      end
    end while ((engine_done_cycle < 0 ||
                sampled <= engine_done_cycle + longint'(ACCESS_CYCLES) + 1) && reads < POLL_LIMIT);
    if (engine_done_cycle < 0) model.mismatch($sformatf("%s: command never finished", what));
    check_reg(R_MAINT_STATUS);
  endtask

  // MAINT_STATUS in every cycle around the end of short commands
  task automatic test_command_end();
    $display("[tb_pb_regs] MAINT_STATUS around the end of a command");
    if (maint_status.log_ways == '0) begin
      command(OP_GROW, 0, 0, 0, 1, 4, 1'b0);
      wait_maint_done();
    end
    if (int'(maint_status.log_ways) == LOG_WAYS_MAX) begin
      command(OP_SHRINK, 0, 0, 0, 1, 4, 1'b0);
      wait_maint_done();
    end
    for (int offset = 0; offset <= ACCESS_CYCLES + 1; offset++) begin
      poll_command_end(OP_GROW, 0, 0, 1'b0, offset, "GROW_LOG, busy for one cycle");
      poll_command_end(OP_SHRINK, 0, 0, 1'b0, offset, "SHRINK_LOG, busy for one cycle");
      poll_command_end(OP_FLUSH_ALL, 1, 1, 1'b0, offset, "FLUSH_ALL, busy for two cycles");
      for (int latency = 0; latency <= 2; latency++) begin
        poll_command_end(OP_FLUSH_SET_WAY, latency, -1, 1'b0, offset, $sformatf(
                         "FLUSH_SET_WAY, done after %0d cycles without busy", latency + 1));
      end
      poll_command_end(OP_FLUSH_ALL, 0, 0, 1'b1, offset, "FLUSH_ALL failing after one busy cycle");
      poll_command_end(OP_FLUSH_ALL, 0, -1, 1'b1, offset, "FLUSH_ALL failing without busy");
      poll_command_end(OP_GROW, 1, 2, 1'b1, offset, "GROW_LOG failing");
      poll_command_end(OP_SHRINK, 0, 0, 1'b1, offset, "SHRINK_LOG failing");
    end
    write_reg(R_MAINT_STATUS, 32'hC);
    check_reg(R_MAINT_STATUS);
  endtask

  // Counters under random traffic, and the clear
  task automatic test_counters();
    logic [31:0] ctrl;
    $display("[tb_pb_regs] counters");
    ctrl = {1'b0, 14'b0, model.mem_fill_en, 4'b0, model.log_en, 4'b0, model.stream_en};

    write_reg(R_CTRL, ctrl | (32'b1 << CLEAR_BIT));
    wait_cycles(4);
    sweep_counters();

    event_percent = 30;
    events_on = 1'b1;
    wait_cycles(1500);
    events_on = 1'b0;
    wait_cycles(4);
    sweep_counters();

    // Clear while the events run
    events_on = 1'b1;
    wait_cycles(300);
    write_reg(R_CTRL, ctrl | (32'b1 << CLEAR_BIT));
    wait_cycles(300);
    events_on = 1'b0;
    wait_cycles(4);
    sweep_counters();
    check_reg(R_CTRL);

    // Every event in every cycle
    event_percent = 100;
    events_on = 1'b1;
    wait_cycles(50);
    events_on = 1'b0;
    wait_cycles(4);
    sweep_counters();
  endtask

  // Error capture, priority, overflow and interrupts
  task automatic test_errors();
    logic [  NUM_BANKS-1:0] banks;
    logic [NUM_TOP_ERR-1:0] tops;
    int                     ones [NUM_BANKS];
    $display("[tb_pb_regs] error log");
    clean_errors();

    // One error, then a second one that only overflows
    for (int bank = 0; bank < NUM_BANKS; bank++) ones[bank] = 1;
    inject_counts(NUM_BANKS'(1) << $urandom_range(0, NUM_BANKS - 1), '0, ones);
    sweep_errors();
    inject('0, NUM_TOP_ERR'(1) << $urandom_range(0, NUM_TOP_ERR - 1));
    sweep_errors();

    // Release the record, then clear the overflow
    write_reg(R_ERR_STATUS, 32'h1);
    sweep_errors();
    write_reg(R_ERR_STATUS, 32'h2);
    sweep_errors();

    // Several sources in one cycle, and in consecutive cycles
    for (int round = 0; round < 40; round++) begin
      if ($urandom_range(0, 1) == 0) write_reg(R_ERR_STATUS, 32'($urandom_range(0, 3)));
      banks = NUM_BANKS'($urandom);
      tops  = NUM_TOP_ERR'($urandom);
      if (round % 4 == 0) begin
        inject(banks, tops);
        inject(NUM_BANKS'($urandom), NUM_TOP_ERR'($urandom));
      end else begin
        inject(banks, tops);
      end
      sweep_errors();
    end

    // Bank reports of several errors: every one counted, the bank's record kept, the rest
    // overflowing, every kind in the interrupt status
    $display("[tb_pb_regs] bank reports of several errors");
    clean_errors();
    begin
      int counts[NUM_BANKS];
      for (int bank = 0; bank < NUM_BANKS; bank++) counts[bank] = 1;
      counts[NUM_BANKS-1] = 3;
      inject_counts(NUM_BANKS'(1) << (NUM_BANKS - 1), '0, counts);
      sweep_errors();
      write_reg(R_ERR_STATUS, 32'h3);
      sweep_errors();
      counts[0] = 2;
      counts[NUM_BANKS-1] = ERR_BANK_REPORTS;
      inject_counts(NUM_BANKS'(1) | (NUM_BANKS'(1) << (NUM_BANKS - 1)), '1, counts);
      sweep_errors();
      for (int bank = 0; bank < NUM_BANKS; bank++) counts[bank] = ERR_BANK_REPORTS;
      inject_counts('1, '1, counts);
      sweep_errors();
      write_reg(R_ERR_STATUS, 32'h3);
      inject_counts(NUM_BANKS'(1), '0, counts);
      sweep_errors();
    end

    // Interrupt enable and status
    clean_errors();
    check_irq();
    inject(NUM_BANKS'(1), '0);
    check_irq();
    write_reg(R_ERR_IRQ_ENABLE, 32'(model.irq_status));
    check_irq();
    write_reg(R_ERR_IRQ_STATUS, 32'(model.irq_status));
    check_irq();
    write_reg(R_ERR_IRQ_ENABLE, 32'hFFFF);
    check_reg(R_ERR_IRQ_ENABLE);
    inject('0, NUM_TOP_ERR'(1));
    check_irq();
    write_reg(R_ERR_IRQ_ENABLE, 32'h0);
    check_irq();
    sweep_errors();
  endtask

  // Error count saturation from a preloaded count
  task automatic test_count_saturation();
    $display("[tb_pb_regs] error count saturation");
    clean_errors();

    // Preload the count through its register, because billions of reports take too long
    @(negedge clk);
    force u_dut.u_errlog.count_r = COUNT_NEAR_FULL;
    @(negedge clk);
    release u_dut.u_errlog.count_r;
    model.err_count = COUNT_NEAR_FULL;
    check_reg(R_ERR_COUNT);

    // Count up to the top, stay there for two more rounds, then clear
    inject(NUM_BANKS'(1), '0);
    check_reg(R_ERR_COUNT);
    for (int round = 0; round < SATURATION_ROUNDS && model.err_count != '1; round++) begin
      inject('1, '1);
      check_reg(R_ERR_COUNT);
    end
    if (model.err_count != '1) model.mismatch("error count never reached saturation");
    repeat (2) begin
      inject('1, '1);
      check_reg(R_ERR_COUNT);
    end
    clean_errors();
    check_reg(R_ERR_COUNT);
  endtask

  // Log share and way mask checks
  task automatic test_config_errors();
    logic [31:0] ctrl;
    int capacity;
    $display("[tb_pb_regs] configuration errors");
    if (maint_status.log_ways == '0) begin
      command(OP_GROW, 0, 0, 0, 1, 4, 1'b0);
      wait_maint_done();
    end
    capacity = int'(maint_status.log_ways) * WAY_LINES;
    write_reg(R_CTRL, '0);
    for (int core = 0; core < NUM_CORES; core++) begin
      write_reg(12'(int'(R_WAY_MASK) + CORE_STRIDE * core), 32'hFFFF);
      write_reg(12'(int'(R_LOG_SHARE) + CORE_STRIDE * core), {
                2'b0, 14'(capacity / NUM_CORES), 3'b0, 13'(core * capacity / NUM_CORES)});
    end
    clean_errors();

    // A share that ends at the capacity fits, one line more does not
    write_reg(R_LOG_SHARE + 12'(CORE_STRIDE), {2'b0, 14'd20, 3'b0, 13'(capacity - 20)});
    write_reg(R_CTRL, 32'h0000_0F0F);
    check_cfg();
    check_reg(R_CFG_STATUS);
    sweep_errors();
    write_reg(R_LOG_SHARE + 12'(CORE_STRIDE), {2'b0, 14'd21, 3'b0, 13'(capacity - 20)});
    check_cfg();
    check_reg(R_CFG_STATUS);
    wait_cycles(50);
    sweep_errors();

    // An empty share keeps the condition, so no second error
    write_reg(R_LOG_SHARE + 12'(CORE_STRIDE), {2'b0, 14'd0, 3'b0, 13'd5});
    check_cfg();
    sweep_errors();

    // Turning logging off and on raises it again
    write_reg(R_CTRL, 32'h0000_0D0F);
    write_reg(R_CTRL, 32'h0000_0F0F);
    check_cfg();
    sweep_errors();

    // Shrinking the logs stops every core at once
    write_reg(R_LOG_SHARE + 12'(CORE_STRIDE), {2'b0, 14'd1, 3'b0, 13'd0});
    write_reg(R_ERR_STATUS, 32'h3);
    command(OP_SHRINK, 0, 0, 0, 1, 4, 1'b0);
    wait_maint_done();
    if (maint_status.log_ways != '0) begin
      command(OP_SHRINK, 0, 0, 0, 1, 4, 1'b0);
      wait_maint_done();
    end
    check_cfg();
    check_reg(R_CFG_STATUS);
    sweep_errors();

    // Grow back, and the shares fit again
    command(OP_GROW, 0, 0, 0, 1, 4, 1'b0);
    wait_maint_done();
    check_cfg();
    check_reg(R_CFG_STATUS);

    // An empty way mask, once per start of the condition
    ctrl = {1'b0, 14'b0, model.mem_fill_en, 4'b0, model.log_en, 4'b0, model.stream_en};
    write_reg(R_WAY_MASK + 12'(2 * CORE_STRIDE), 32'h0);
    check_cfg();
    check_reg(R_CFG_STATUS);
    sweep_errors();
    write_reg(R_WAY_MASK + 12'(2 * CORE_STRIDE), 32'h0);
    wait_cycles(20);
    sweep_errors();
    write_reg(R_WAY_MASK + 12'(2 * CORE_STRIDE), 32'h00F0);
    write_reg(R_WAY_MASK, 32'h0);
    write_reg(R_WAY_MASK + 12'(2 * CORE_STRIDE), 32'h0);
    check_cfg();
    check_reg(R_CFG_STATUS);
    sweep_errors();
    write_reg(R_CTRL, ctrl);
    check_irq();
  endtask

  // Check the reports made since a mark and the closed masks against the guide
  task automatic expect_reports(input logic [31:0] mark, input int reports,
                                input logic [NUM_CORES-1:0] closed, input string what);
    logic [31:0] status;
    wait_cycles(8);
    if (model.err_count - mark != 32'(reports)) begin
      model.mismatch($sformatf("%s: the model counts %0d reports, the guide %0d", what,
                               model.err_count - mark, reports));
    end
    sweep_errors();
    check_reg(R_CFG_STATUS);
    read_reg(R_CFG_STATUS, status);
    if (status[8+:NUM_CORES] !== closed) begin
      model.mismatch($sformatf("%s: CFG_STATUS.WAY_MASK_EMPTY %b, expected %b", what,
                               status[8+:NUM_CORES], closed));
    end
  endtask

  task automatic write_mask(input int core, input logic [15:0] mask);
    write_reg(12'(int'(R_WAY_MASK) + CORE_STRIDE * core), 32'(mask));
  endtask

  // Way masks that leave no way outside the log ways, started by writes and by GROW_LOG
  task automatic test_mask_within_log_ways();
    logic [31:0] mark;
    $display("[tb_pb_regs] way masks within the log ways");
    while (maint_status.log_ways != 2'd1) begin
      command(maint_status.log_ways == '0 ? OP_GROW : OP_SHRINK, 0, 0, 0, 1, 4, 1'b0);
      wait_maint_done();
    end
    write_reg(R_CTRL, '0);
    for (int core = 0; core < NUM_CORES; core++) write_mask(core, 16'hFFFF);
    clean_errors();

    // The log way alone is reported once, and masks within it keep the condition
    mark = model.err_count;
    write_mask(1, 16'h8000);
    expect_reports(mark, 1, 4'b0010, "core 1 masked to the log way");
    write_mask(1, 16'h8000);
    write_mask(1, 16'h0000);
    expect_reports(mark, 1, 4'b0010, "core 1 masked again within the log way");

    // A write that opens a way ends the condition, and the next start is reported
    write_mask(1, 16'hC000);
    expect_reports(mark, 1, 4'b0000, "core 1 given way 14");
    write_mask(1, 16'h8000);
    expect_reports(mark, 2, 4'b0010, "core 1 masked to the log way again");
    clean_errors();

    // GROW_LOG starts the condition for the masks of the way it adds, once
    mark = model.err_count;
    write_mask(0, 16'hC000);
    write_mask(3, 16'h4000);
    expect_reports(mark, 0, 4'b0010, "cores 0 and 3 on way 14 before the grow");
    command(OP_GROW, 0, 0, 0, 2, 200, 1'b0);
    wait (maint_status.busy);
    check_reg(R_LOG_STATUS);
    expect_reports(mark, 2, 4'b1011, "way 14 pending");
    if (!maint_status.log_pending) model.mismatch("the grow ended before its check");
    wait_maint_done();
    expect_reports(mark, 2, 4'b1011, "way 14 a log way");

    // A mask of both log ways is reported, and a write outside them ends it
    write_mask(2, 16'hC000);
    expect_reports(mark, 3, 4'b1111, "core 2 masked to both log ways");
    write_mask(0, 16'h2000);
    expect_reports(mark, 3, 4'b1110, "core 0 given way 13");

    // SHRINK_LOG ends the condition of way 14, and the next GROW_LOG starts it anew
    command(OP_SHRINK, 0, 0, 0, 1, 4, 1'b0);
    wait_maint_done();
    expect_reports(mark, 3, 4'b0010, "way 14 returned by the shrink");
    command(OP_GROW, 0, 0, 0, 1, 10, 1'b0);
    wait_maint_done();
    expect_reports(mark, 5, 4'b1110, "way 14 grown again");

    for (int core = 0; core < NUM_CORES; core++) write_mask(core, 16'hFFFF);
    expect_reports(mark, 5, 4'b0000, "every mask open");
    clean_errors();
  endtask

  // Reset in the middle of an access and of traffic
  task automatic test_mid_reset();
    $display("[tb_pb_regs] reset under traffic");
    event_percent = 50;
    events_on = 1'b1;
    write_reg(R_ERR_IRQ_ENABLE, 32'hFFFF);
    inject('1, '1);
    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = R_CTRL;
    apb.pwdata = 32'h8001_0F0F;
    @(negedge clk);
    apb.penable = 1'b1;
    @(negedge clk);
    reset_and_read_id();
    check_cfg();
    check_irq();
    sweep("reset values after a reset under traffic");
  endtask

  // The reset pin falls in the first or the second access cycle of a read of
  // ID, and the master, reset with the pin, drops the read in that cycle. The
  // registered reset follows a cycle later.
  task automatic test_pin_drop();
    logic [31:0] rdata;
    logic        err;
    $display("[tb_pb_regs] reads dropped in the first cycle of the reset pin");
    for (int cycles_before = 1; cycles_before < ACCESS_CYCLES; cycles_before++) begin
      @(negedge clk);
      apb.psel = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite = 1'b0;
      apb.paddr = R_ID;
      for (int index = 1; index < cycles_before; index++) begin
        @(negedge clk);
        apb.penable = 1'b1;
      end
      @(negedge clk);
      rst_pin_n = 1'b0;
      apb.psel = 1'b0;
      apb.penable = 1'b0;
      events_on = 1'b0;
      bank_err_valid = '0;
      top_err_valid = '0;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      model.reset();
      model.clear_from = -1;
      rst_n = 1'b1;
      rst_pin_n = 1'b1;
      master.access(1'b0, R_ID, '0, rdata, err);
      if (rdata !== ID_VALUE || err) begin
        model.mismatch($sformatf("read after a read cut in cycle %0d: 0x%08x", cycles_before,
                                 rdata));
      end
      check_cfg();
      check_irq();
    end
  endtask

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_pb_regs: no end after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  initial begin
    model = new();
    model.mismatches = 0;
    model.first_mismatch = "";
    master = new(apb, model);
    apb.cycle = 0;
    model.clear_from = -1;
    events_on = 1'b0;
    event_percent = 0;
    next_latency = 1;
    next_duration = 4;
    next_fail = 1'b0;
    rst_n = 1'b0;
    rst_pin_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    bank_err_valid = '0;
    top_err_valid = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) bank_err[bank] = '0;
    for (int top = 0; top < NUM_TOP_ERR; top++) top_err[top] = '0;
    model.reset();

    test_reset();
    wait_init();
    test_write_access();
    test_read_write();
    test_maintenance();
    test_command_end();
    test_counters();
    test_errors();
    test_count_saturation();
    test_config_errors();
    test_mask_within_log_ways();
    test_mid_reset();
    test_pin_drop();
    wait_init();

    if (model.expected_cmds.size() != 0) model.mismatch("accepted command never pulsed");
    if (model.mismatches == 0) begin
      $display("PASS tb_pb_regs");
      $finish;
    end else begin
      $display("FAIL tb_pb_regs: %0d mismatches, first: %s", model.mismatches,
               model.first_mismatch);
      $fatal(1);
    end
  end

endmodule

// Lint waiver of the forced error count, read by Verilator alone
`ifdef VERILATOR
`include "dv/regs/tb_pb_regs.vlt"
`endif
