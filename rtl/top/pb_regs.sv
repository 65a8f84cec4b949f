// Register block

module pb_regs
  import pb_pkg::*;
  import pb_fabric_pkg::*;
  import pb_regs_map_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_pin_n,

    // APB slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Configuration and maintenance
    output pb_cfg_t          o_cfg,
    output logic             o_maint_cmd_valid,
    output pb_maint_cmd_t    o_maint_cmd,
    input  pb_maint_status_t i_maint_status,

    // Events and errors
    input  pb_core_events_t                     i_core_events   [  NUM_CORES],
    input  pb_bank_events_t                     i_bank_events   [  NUM_BANKS],
    input  pb_fabric_events_t                   i_fabric_events,
    input  logic              [  NUM_BANKS-1:0] i_bank_err_valid,
    input  pb_err_report_t                      i_bank_err      [  NUM_BANKS],
    input  logic              [NUM_TOP_ERR-1:0] i_top_err_valid,
    input  pb_err_rec_t                         i_top_err       [NUM_TOP_ERR],
    output logic                                o_irq
);

  localparam int NUM_CFG_ERR = 2 * NUM_CORES;
  localparam int KINDS = 1 << $bits(pb_err_kind_e);
  localparam int INSTANCE_W = $clog2(BANK_COUNT_INSTANCES);
  localparam int LOG_WAY_LINES = NUM_BANKS * SETS_PER_BANK;
  localparam int SHARE_END_W = LOG_COUNT_W + 1;

  typedef logic [MAP_DATA_W-1:0] word_t;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_RESPOND
  } apb_stage_e;

  typedef enum logic [1:0] {
    READ_MISC,
    READ_CORE_COUNT,
    READ_BANK_COUNT,
    READ_FABRIC_COUNT
  } read_source_e;

  // Check the map against the build
  if (APB_ADDR_W != MAP_ADDR_W || APB_DATA_W != MAP_DATA_W) begin : g_apb_check
    $error("APB is %0d/%0d bits, the map %0d/%0d", APB_ADDR_W, APB_DATA_W, MAP_ADDR_W, MAP_DATA_W);
  end
  if (CTRL_STREAM_EN_W != NUM_CORES || CTRL_LOG_EN_W != NUM_CORES ||
      CFG_STATUS_LOG_SHARE_BAD_W != NUM_CORES || WAY_MASK_COUNT != NUM_CORES ||
      LOG_SHARE_COUNT != NUM_CORES) begin : g_core_check
    $error("the map is laid out for %0d cores, the build has %0d", MAP_CORES, NUM_CORES);
  end
  if (WAY_MASK_WAYS_W != NUM_WAYS || LOG_SHARE_BASE_W != LOG_LINE_NUM_W ||
      LOG_SHARE_LINES_W != LOG_COUNT_W || MAINT_CMD_WAY_W != WAY_W ||
      MAINT_CMD_BANK_W < BANK_W || MAINT_CMD_SET_W < SET_W ||
      ERR_INFO_CORE_W != CORE_W) begin : g_field_check
    $error("a field of the map is narrower or wider than its type");
  end

  // Access pipeline
  apb_stage_e                                apb_stage_nxt;
  apb_stage_e                                apb_stage_r;
  logic                                      access_start;
  logic                                      decode_cycle;
  logic               [      APB_ADDR_W-1:0] addr_r;
  logic                                      write_r;
  word_t                                     wdata_r;
  logic                                      mapped_nxt;
  logic                                      mapped_r;
  read_source_e                              read_source_nxt;
  read_source_e                              read_source_r;
  logic               [      INSTANCE_W-1:0] read_instance_nxt;
  logic               [      INSTANCE_W-1:0] read_instance_r;
  word_t                                     misc_data_nxt;
  word_t                                     misc_data_r;
  logic                                      misc_hit;
  int                                        core_offset;
  int                                        bank_offset;
  int                                        fabric_offset;
  logic               [   COUNT_EVENT_W-1:0] read_event;
  word_t                                     read_data;
  word_t                                     prdata_nxt;
  word_t                                     prdata_r;
  logic                                      pslverr_nxt;
  logic                                      pslverr_r;

  // Writes
  logic                                      write_cycle;
  logic                                      ctrl_write;
  logic               [       NUM_CORES-1:0] way_mask_write;
  logic               [       NUM_CORES-1:0] log_share_write;
  logic                                      maint_write;
  logic                                      maint_status_write;
  logic                                      err_status_write;
  logic                                      irq_status_write;
  logic                                      irq_enable_write;
  logic                                      count_clear;

  // Control and per-core configuration
  logic               [       NUM_CORES-1:0] stream_en_nxt;
  logic               [       NUM_CORES-1:0] stream_en_r;
  logic               [       NUM_CORES-1:0] log_en_nxt;
  logic               [       NUM_CORES-1:0] log_en_r;
  logic                                      mem_fill_en_nxt;
  logic                                      mem_fill_en_r;
  pb_way_mask_t                              way_mask_nxt       [             NUM_CORES];
  pb_way_mask_t                              way_mask_r         [             NUM_CORES];
  pb_log_share_t                             log_share_nxt      [             NUM_CORES];
  pb_log_share_t                             log_share_r        [             NUM_CORES];

  // Configuration checks
  logic               [       NUM_CORES-1:0] share_fits;
  logic               [       NUM_CORES-1:0] share_bad_r;
  logic               [       NUM_CORES-1:0] log_blocked_r;
  logic               [       NUM_CORES-1:0] log_reported_r;
  pb_way_mask_t                              closed_ways;
  logic               [       NUM_CORES-1:0] mask_empty_nxt;
  logic               [       NUM_CORES-1:0] mask_empty_r;
  logic               [       NUM_CORES-1:0] mask_reported_r;
  logic               [     NUM_CFG_ERR-1:0] cfg_err_valid;
  pb_err_rec_t                               cfg_err            [           NUM_CFG_ERR];

  // Configuration outputs
  logic               [       NUM_CORES-1:0] cfg_stream_en_r;
  logic               [       NUM_CORES-1:0] cfg_log_en_r;
  logic                                      cfg_mem_fill_en_r;
  pb_way_mask_t                              cfg_way_mask_r     [             NUM_CORES];
  pb_log_share_t                             cfg_log_share_r    [             NUM_CORES];

  // Maintenance
  logic               [  MAINT_CMD_OP_W-1:0] cmd_op;
  logic               [MAINT_CMD_BANK_W-1:0] cmd_bank;
  logic               [ MAINT_CMD_SET_W-1:0] cmd_set;
  logic               [ MAINT_CMD_WAY_W-1:0] cmd_way;
  logic                                      cmd_legal;
  logic                                      maint_busy;
  logic                                      maint_refuse;
  logic                                      maint_accept;
  pb_maint_cmd_t                             maint_cmd_nxt;
  pb_maint_cmd_t                             maint_cmd_r;
  logic                                      maint_valid_r;
  logic                                      cmd_wait_nxt;
  logic                                      cmd_wait_r;
  logic                                      maint_done_nxt;
  logic                                      maint_done_r;
  logic                                      maint_error_nxt;
  logic                                      maint_error_r;

  // Counters and error log
  word_t                                     core_window        [  CORE_COUNT_INSTANCES];
  word_t                                     bank_window        [  BANK_COUNT_INSTANCES];
  word_t                                     fabric_window      [FABRIC_COUNT_INSTANCES];
  pb_err_fabric_ids_t                        bank_fabric_id     [             NUM_BANKS];
  logic                                      err_valid;
  logic                                      err_overflow;
  pb_err_rec_t                               err_record;
  word_t                                     err_count;
  logic               [           KINDS-1:0] irq_status;
  logic               [           KINDS-1:0] irq_enable;

  // Register views
  word_t                                     geometry_value;
  word_t                                     ctrl_value;
  word_t                                     log_status_value;
  word_t                                     cfg_status_value;
  word_t                                     way_mask_value     [             NUM_CORES];
  word_t                                     log_share_value    [             NUM_CORES];
  word_t                                     maint_cmd_value;
  word_t                                     maint_status_value;
  word_t                                     err_status_value;
  word_t                                     err_info_value;
  word_t                                     err_addr_lo_value;
  word_t                                     err_addr_hi_value;

  function automatic logic fits_capacity(pb_log_share_t share, logic [1:0] log_ways);
    logic [SHARE_END_W-1:0] share_end;
    logic [SHARE_END_W-1:0] capacity;
    share_end = SHARE_END_W'(share.base) + SHARE_END_W'(share.lines);
    case (log_ways)
      2'd0: capacity = '0;
      2'd1: capacity = SHARE_END_W'(LOG_WAY_LINES);
      default: capacity = SHARE_END_W'(LOG_LINES_MAX);
    endcase
    return (share.lines != '0) && (share_end <= capacity);
  endfunction

  // Step the access phase: decode, then respond
  assign access_start = i_psel & i_penable & (apb_stage_r == APB_IDLE);
  assign decode_cycle = (apb_stage_r == APB_DECODE);

  always_comb begin
    case (apb_stage_r)
      APB_IDLE: apb_stage_nxt = access_start ? APB_DECODE : APB_IDLE;
      APB_DECODE: apb_stage_nxt = APB_RESPOND;
      APB_RESPOND: apb_stage_nxt = APB_IDLE;
      default: apb_stage_nxt = APB_IDLE;
    endcase
  end

  // Build the register views
  always_comb begin
    geometry_value = '0;
    geometry_value[GEOMETRY_SETS_LSB+:GEOMETRY_SETS_W] = GEOMETRY_SETS_W'(SETS_PER_BANK);
    geometry_value[GEOMETRY_BANKS_LSB+:GEOMETRY_BANKS_W] = GEOMETRY_BANKS_W'(NUM_BANKS);
    geometry_value[GEOMETRY_CORES_LSB+:GEOMETRY_CORES_W] = GEOMETRY_CORES_W'(NUM_CORES);

    ctrl_value = '0;
    ctrl_value[CTRL_STREAM_EN_LSB+:CTRL_STREAM_EN_W] = stream_en_r;
    ctrl_value[CTRL_LOG_EN_LSB+:CTRL_LOG_EN_W] = log_en_r;
    ctrl_value[CTRL_MEM_FILL_EN_LSB] = mem_fill_en_r;

    log_status_value = '0;
    log_status_value[LOG_STATUS_WAYS_LSB+:LOG_STATUS_WAYS_W] = i_maint_status.log_ways;
    log_status_value[LOG_STATUS_PENDING_LSB] = i_maint_status.log_pending;

    cfg_status_value = '0;
    cfg_status_value[CFG_STATUS_LOG_SHARE_BAD_LSB+:CFG_STATUS_LOG_SHARE_BAD_W] = share_bad_r;
    cfg_status_value[CFG_STATUS_WAY_MASK_EMPTY_LSB+:CFG_STATUS_WAY_MASK_EMPTY_W] = mask_empty_r;

    for (int core = 0; core < NUM_CORES; core++) begin
      way_mask_value[core] = '0;
      way_mask_value[core][WAY_MASK_WAYS_LSB+:WAY_MASK_WAYS_W] = way_mask_r[core];
      log_share_value[core] = '0;
      log_share_value[core][LOG_SHARE_BASE_LSB+:LOG_SHARE_BASE_W] = log_share_r[core].base;
      log_share_value[core][LOG_SHARE_LINES_LSB+:LOG_SHARE_LINES_W] = log_share_r[core].lines;
    end

    maint_cmd_value = '0;
    maint_cmd_value[MAINT_CMD_OP_LSB+:MAINT_CMD_OP_W] = maint_cmd_r.op;
    maint_cmd_value[MAINT_CMD_WAY_LSB+:MAINT_CMD_WAY_W] = maint_cmd_r.way;
    maint_cmd_value[MAINT_CMD_BANK_LSB+:MAINT_CMD_BANK_W] = MAINT_CMD_BANK_W'(maint_cmd_r.bank);
    maint_cmd_value[MAINT_CMD_SET_LSB+:MAINT_CMD_SET_W] = MAINT_CMD_SET_W'(maint_cmd_r.set);

    maint_status_value = '0;
    maint_status_value[MAINT_STATUS_INIT_DONE_LSB] = i_maint_status.init_done;
    maint_status_value[MAINT_STATUS_BUSY_LSB] = maint_busy;
    maint_status_value[MAINT_STATUS_DONE_LSB] = maint_done_r;
    maint_status_value[MAINT_STATUS_ERROR_LSB] = maint_error_r;

    err_status_value = '0;
    err_status_value[ERR_STATUS_VALID_LSB] = err_valid;
    err_status_value[ERR_STATUS_OVERFLOW_LSB] = err_overflow;

    err_info_value = '0;
    err_info_value[ERR_INFO_KIND_LSB+:ERR_INFO_KIND_W] = err_record.kind;
    err_info_value[ERR_INFO_CORE_LSB+:ERR_INFO_CORE_W] = err_record.core;
    err_info_value[ERR_INFO_BANK_LSB+:ERR_INFO_BANK_W] = ERR_INFO_BANK_W'(err_record.bank);
    err_info_value[ERR_INFO_WAY_LSB+:ERR_INFO_WAY_W] = ERR_INFO_WAY_W'(err_record.way);
    err_info_value[ERR_INFO_SET_LSB+:ERR_INFO_SET_W] = ERR_INFO_SET_W'(err_record.set);

    err_addr_lo_value = '0;
    err_addr_lo_value[ERR_ADDR_LO_ADDR_LSB+:ERR_ADDR_LO_ADDR_W] =
        err_record.addr[ERR_ADDR_LO_ADDR_W-1:0];
    err_addr_hi_value = '0;
    err_addr_hi_value[ERR_ADDR_HI_ADDR_LSB+:ERR_ADDR_HI_ADDR_W] =
        err_record.addr[LINE_ADDR_W-1:ERR_ADDR_LO_ADDR_W];
  end

  // Select the control or status register at the address
  // Only one address matches, so the terms are ORed rather than chained.
  always_comb begin
    misc_hit = 1'b0;
    misc_data_nxt = '0;
    if (i_paddr == REG_ID) begin
      misc_hit = 1'b1;
      misc_data_nxt |= ID_RESET;
    end
    if (i_paddr == REG_GEOMETRY) begin
      misc_hit = 1'b1;
      misc_data_nxt |= geometry_value;
    end
    if (i_paddr == REG_CTRL) begin
      misc_hit = 1'b1;
      misc_data_nxt |= ctrl_value;
    end
    if (i_paddr == REG_LOG_STATUS) begin
      misc_hit = 1'b1;
      misc_data_nxt |= log_status_value;
    end
    if (i_paddr == REG_CFG_STATUS) begin
      misc_hit = 1'b1;
      misc_data_nxt |= cfg_status_value;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      if (int'(i_paddr) == int'(REG_WAY_MASK) + core * WAY_MASK_STRIDE) begin
        misc_hit = 1'b1;
        misc_data_nxt |= way_mask_value[core];
      end
      if (int'(i_paddr) == int'(REG_LOG_SHARE) + core * LOG_SHARE_STRIDE) begin
        misc_hit = 1'b1;
        misc_data_nxt |= log_share_value[core];
      end
    end
    if (i_paddr == REG_MAINT_CMD) begin
      misc_hit = 1'b1;
      misc_data_nxt |= maint_cmd_value;
    end
    if (i_paddr == REG_MAINT_STATUS) begin
      misc_hit = 1'b1;
      misc_data_nxt |= maint_status_value;
    end
    if (i_paddr == REG_ERR_STATUS) begin
      misc_hit = 1'b1;
      misc_data_nxt |= err_status_value;
    end
    if (i_paddr == REG_ERR_INFO) begin
      misc_hit = 1'b1;
      misc_data_nxt |= err_info_value;
    end
    if (i_paddr == REG_ERR_ADDR_LO) begin
      misc_hit = 1'b1;
      misc_data_nxt |= err_addr_lo_value;
    end
    if (i_paddr == REG_ERR_ADDR_HI) begin
      misc_hit = 1'b1;
      misc_data_nxt |= err_addr_hi_value;
    end
    if (i_paddr == REG_ERR_COUNT) begin
      misc_hit = 1'b1;
      misc_data_nxt |= err_count;
    end
    if (i_paddr == REG_ERR_IRQ_STATUS) begin
      misc_hit = 1'b1;
      misc_data_nxt |= MAP_DATA_W'(irq_status);
    end
    if (i_paddr == REG_ERR_IRQ_ENABLE) begin
      misc_hit = 1'b1;
      misc_data_nxt |= MAP_DATA_W'(irq_enable);
    end
  end

  // Decode the counter blocks
  always_comb begin
    core_offset = int'(i_paddr) - int'(CORE_COUNT_BASE);
    bank_offset = int'(i_paddr) - int'(BANK_COUNT_BASE);
    fabric_offset = int'(i_paddr) - int'(FABRIC_COUNT_BASE);
    read_event = i_paddr[COUNT_EVENT_LSB+:COUNT_EVENT_W];

    mapped_nxt = misc_hit;
    read_source_nxt = READ_MISC;
    read_instance_nxt = '0;
    if (i_paddr[COUNT_EVENT_LSB-1:0] == '0 && core_offset >= 0 &&
        core_offset < CORE_COUNT_STRIDE * CORE_COUNT_INSTANCES &&
        int'(read_event) < CORE_COUNT_EVENTS) begin
      mapped_nxt = 1'b1;
      read_source_nxt = READ_CORE_COUNT;
      read_instance_nxt = core_offset[COUNT_INSTANCE_LSB+:INSTANCE_W];
    end
    if (i_paddr[COUNT_EVENT_LSB-1:0] == '0 && bank_offset >= 0 &&
        bank_offset < BANK_COUNT_STRIDE * BANK_COUNT_INSTANCES &&
        int'(read_event) < BANK_COUNT_EVENTS) begin
      mapped_nxt = 1'b1;
      read_source_nxt = READ_BANK_COUNT;
      read_instance_nxt = bank_offset[COUNT_INSTANCE_LSB+:INSTANCE_W];
    end
    if (i_paddr[COUNT_EVENT_LSB-1:0] == '0 && fabric_offset >= 0 &&
        fabric_offset < FABRIC_COUNT_STRIDE * FABRIC_COUNT_INSTANCES &&
        int'(read_event) < FABRIC_COUNT_EVENTS) begin
      mapped_nxt = 1'b1;
      read_source_nxt = READ_FABRIC_COUNT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_stage_r <= APB_IDLE;
      addr_r <= '0;
      write_r <= 1'b0;
      mapped_r <= 1'b0;
      read_source_r <= READ_MISC;
      read_instance_r <= '0;
      prdata_r <= '0;
      pslverr_r <= 1'b0;
    end else begin
      apb_stage_r <= apb_stage_nxt;
      if (access_start) begin
        addr_r <= i_paddr;
        write_r <= i_pwrite;
        mapped_r <= mapped_nxt;
        read_source_r <= read_source_nxt;
        read_instance_r <= read_instance_nxt;
      end
      prdata_r  <= prdata_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  // Write data and the first read stage are used only after an access start
  always_ff @(posedge i_clk) begin
    if (access_start) begin
      wdata_r <= i_pwdata;
      misc_data_r <= misc_data_nxt;
    end
  end

  // Finish the read and the response
  always_comb begin
    read_data = (read_source_r == READ_MISC) ? misc_data_r : '0;
    for (int core = 0; core < CORE_COUNT_INSTANCES; core++) begin
      if (read_source_r == READ_CORE_COUNT && int'(read_instance_r) == core) begin
        read_data |= core_window[core];
      end
    end
    for (int bank = 0; bank < BANK_COUNT_INSTANCES; bank++) begin
      if (read_source_r == READ_BANK_COUNT && int'(read_instance_r) == bank) begin
        read_data |= bank_window[bank];
      end
    end
    if (read_source_r == READ_FABRIC_COUNT) read_data |= fabric_window[0];

    prdata_nxt  = '0;
    pslverr_nxt = 1'b0;
    if (decode_cycle) begin
      if (!write_r && mapped_r) prdata_nxt = read_data;
      pslverr_nxt = !mapped_r || (maint_write && maint_refuse);
    end
  end

  assign o_prdata  = prdata_r;
  assign o_pready  = (apb_stage_r == APB_RESPOND);
  assign o_pslverr = pslverr_r;

  // Decode the write strobes
  always_comb begin
    write_cycle = decode_cycle & write_r & mapped_r;
    ctrl_write  = write_cycle & (addr_r == REG_CTRL);
    for (int core = 0; core < NUM_CORES; core++) begin
      way_mask_write[core] = write_cycle &
          (int'(addr_r) == int'(REG_WAY_MASK) + core * WAY_MASK_STRIDE);
      log_share_write[core] = write_cycle &
          (int'(addr_r) == int'(REG_LOG_SHARE) + core * LOG_SHARE_STRIDE);
    end
    maint_write = write_cycle & (addr_r == REG_MAINT_CMD);
    maint_status_write = write_cycle & (addr_r == REG_MAINT_STATUS);
    err_status_write = write_cycle & (addr_r == REG_ERR_STATUS);
    irq_status_write = write_cycle & (addr_r == REG_ERR_IRQ_STATUS);
    irq_enable_write = write_cycle & (addr_r == REG_ERR_IRQ_ENABLE);
    count_clear = ctrl_write & wdata_r[CTRL_COUNT_CLEAR_LSB];
  end

  // Update control and per-core configuration
  always_comb begin
    stream_en_nxt = stream_en_r;
    log_en_nxt = log_en_r;
    mem_fill_en_nxt = mem_fill_en_r;
    if (ctrl_write) begin
      stream_en_nxt = wdata_r[CTRL_STREAM_EN_LSB+:CTRL_STREAM_EN_W];
      log_en_nxt = wdata_r[CTRL_LOG_EN_LSB+:CTRL_LOG_EN_W];
      mem_fill_en_nxt = wdata_r[CTRL_MEM_FILL_EN_LSB];
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      way_mask_nxt[core] = way_mask_r[core];
      if (way_mask_write[core]) way_mask_nxt[core] = wdata_r[WAY_MASK_WAYS_LSB+:WAY_MASK_WAYS_W];
      log_share_nxt[core] = log_share_r[core];
      if (log_share_write[core]) begin
        log_share_nxt[core].base  = wdata_r[LOG_SHARE_BASE_LSB+:LOG_SHARE_BASE_W];
        log_share_nxt[core].lines = wdata_r[LOG_SHARE_LINES_LSB+:LOG_SHARE_LINES_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_en_r <= '0;
      log_en_r <= '0;
      mem_fill_en_r <= 1'b0;
      for (int core = 0; core < NUM_CORES; core++) begin
        way_mask_r[core]  <= pb_way_mask_t'(WAY_MASK_RESET);
        log_share_r[core] <= '0;
      end
    end else begin
      stream_en_r <= stream_en_nxt;
      log_en_r <= log_en_nxt;
      mem_fill_en_r <= mem_fill_en_nxt;
      way_mask_r <= way_mask_nxt;
      log_share_r <= log_share_nxt;
    end
  end

  // Mark the log ways and the pending way, which no miss allocates
  // The pending way counts as taken, because the tag pipeline's fallback already leaves it out.
  assign closed_ways = pb_log_way_mask(
      i_maint_status.log_ways
  ) | pb_pending_way_mask(
      i_maint_status.log_ways, i_maint_status.log_pending
  );

  // Check the log shares and way masks
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      share_fits[core] = fits_capacity(log_share_r[core], i_maint_status.log_ways);
      mask_empty_nxt[core] = ((way_mask_r[core] & ~closed_ways) == '0);
    end
  end

  // Raise each configuration error once when its condition starts
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      cfg_err_valid[core] = log_blocked_r[core] & ~log_reported_r[core];
      cfg_err[core] = '0;
      cfg_err[core].kind = ERR_LOG_SHARE;
      cfg_err[core].core = pb_core_t'(core);
      cfg_err_valid[NUM_CORES+core] = mask_empty_r[core] & ~mask_reported_r[core];
      cfg_err[NUM_CORES+core] = '0;
      cfg_err[NUM_CORES+core].kind = ERR_WAY_MASK;
      cfg_err[NUM_CORES+core].core = pb_core_t'(core);
    end
  end

  // Register the configuration that the banks see
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_bad_r <= '1;
      log_blocked_r <= '0;
      log_reported_r <= '0;
      mask_empty_r <= '0;
      mask_reported_r <= '0;
      cfg_stream_en_r <= '0;
      cfg_log_en_r <= '0;
      cfg_mem_fill_en_r <= 1'b0;
      for (int core = 0; core < NUM_CORES; core++) begin
        cfg_way_mask_r[core]  <= pb_way_mask_t'(WAY_MASK_RESET);
        cfg_log_share_r[core] <= '0;
      end
    end else begin
      share_bad_r <= ~share_fits;
      log_blocked_r <= log_en_r & ~share_fits;
      log_reported_r <= log_blocked_r;
      mask_empty_r <= mask_empty_nxt;
      mask_reported_r <= mask_empty_r;
      cfg_stream_en_r <= stream_en_r;
      cfg_log_en_r <= log_en_r & share_fits;
      cfg_mem_fill_en_r <= mem_fill_en_r;
      cfg_way_mask_r <= way_mask_r;
      cfg_log_share_r <= log_share_r;
    end
  end

  always_comb begin
    o_cfg.stream_en = cfg_stream_en_r;
    o_cfg.log_en = cfg_log_en_r;
    o_cfg.mem_fill_en = cfg_mem_fill_en_r;
    o_cfg.log_ways = i_maint_status.log_ways;
    o_cfg.log_pending = i_maint_status.log_pending;
    for (int core = 0; core < NUM_CORES; core++) begin
      o_cfg.way_mask[core]  = cfg_way_mask_r[core];
      o_cfg.log_share[core] = cfg_log_share_r[core];
    end
  end

  // Check a maintenance command and start it
  always_comb begin
    cmd_op   = wdata_r[MAINT_CMD_OP_LSB+:MAINT_CMD_OP_W];
    cmd_bank = wdata_r[MAINT_CMD_BANK_LSB+:MAINT_CMD_BANK_W];
    cmd_set  = wdata_r[MAINT_CMD_SET_LSB+:MAINT_CMD_SET_W];
    cmd_way  = wdata_r[MAINT_CMD_WAY_LSB+:MAINT_CMD_WAY_W];

    case (pb_maint_op_e'(cmd_op))
      MAINT_FLUSH_ALL, MAINT_FLUSH_SET_WAY: cmd_legal = 1'b1;
      MAINT_GROW_LOG: cmd_legal = int'(i_maint_status.log_ways) < LOG_WAYS_MAX;
      MAINT_SHRINK_LOG: cmd_legal = (i_maint_status.log_ways != '0);
      MAINT_NONE: cmd_legal = 1'b0;
      default: cmd_legal = 1'b0;
    endcase
    if (int'(cmd_bank) >= NUM_BANKS || int'(cmd_set) >= SETS_PER_BANK) cmd_legal = 1'b0;

    maint_busy = i_maint_status.busy | cmd_wait_r;
    maint_refuse = maint_busy | ~i_maint_status.init_done | ~cmd_legal;
    maint_accept = maint_write & ~maint_refuse;

    maint_cmd_nxt = maint_cmd_r;
    if (maint_accept) begin
      maint_cmd_nxt.op   = pb_maint_op_e'(cmd_op);
      maint_cmd_nxt.bank = pb_bank_t'(cmd_bank);
      maint_cmd_nxt.set  = pb_set_t'(cmd_set);
      maint_cmd_nxt.way  = pb_way_t'(cmd_way);
    end
  end

  // Track the engine until it finishes, then hold its result
  // An accepted command reads as busy until the engine pulses done or error, whether or not it has
  // shown busy. The engine's busy has fallen in the pulse cycle and DONE shows one cycle later, so
  // a wait that ended on busy would leave a cycle with neither BUSY nor DONE.
  always_comb begin
    cmd_wait_nxt = maint_accept | (cmd_wait_r & ~(i_maint_status.done | i_maint_status.error));
    maint_done_nxt = ~maint_accept &
        ((maint_done_r & ~(maint_status_write & wdata_r[MAINT_STATUS_DONE_LSB])) |
         i_maint_status.done | i_maint_status.error);
    maint_error_nxt = ~maint_accept &
        ((maint_error_r & ~(maint_status_write & wdata_r[MAINT_STATUS_ERROR_LSB])) |
         i_maint_status.error);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_cmd_r <= '0;
      maint_valid_r <= 1'b0;
      cmd_wait_r <= 1'b0;
      maint_done_r <= 1'b0;
      maint_error_r <= 1'b0;
    end else begin
      maint_cmd_r <= maint_cmd_nxt;
      maint_valid_r <= maint_accept;
      cmd_wait_r <= cmd_wait_nxt;
      maint_done_r <= maint_done_nxt;
      maint_error_r <= maint_error_nxt;
    end
  end

  assign o_maint_cmd_valid = maint_valid_r;
  assign o_maint_cmd = maint_cmd_r;

  // Count stray fabric IDs that a bank finds with those of the fabric interface
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_fabric_id[bank] = i_bank_err_valid[bank] ? i_bank_err[bank].fabric_ids : '0;
    end
  end

  // Counters
  pb_regs_counters u_counters (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_core_events(i_core_events),
      .i_bank_events(i_bank_events),
      .i_fabric_events(i_fabric_events),
      .i_bank_fabric_id(bank_fabric_id),
      .i_clear(count_clear),
      .i_sample(access_start),
      .i_event(read_event),
      .o_core_window(core_window),
      .o_bank_window(bank_window),
      .o_fabric_window(fabric_window)
  );

  // Error log
  pb_regs_errlog #(
      .NUM_CFG_ERR(NUM_CFG_ERR)
  ) u_errlog (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bank_err_valid(i_bank_err_valid),
      .i_bank_err(i_bank_err),
      .i_top_err_valid(i_top_err_valid),
      .i_top_err(i_top_err),
      .i_cfg_err_valid(cfg_err_valid),
      .i_cfg_err(cfg_err),
      .i_release(err_status_write & wdata_r[ERR_STATUS_VALID_LSB]),
      .i_overflow_clear(err_status_write & wdata_r[ERR_STATUS_OVERFLOW_LSB]),
      .i_count_clear(count_clear),
      .i_irq_clear({KINDS{irq_status_write}} & wdata_r[KINDS-1:0]),
      .i_irq_enable_write(irq_enable_write),
      .i_irq_enable(wdata_r[KINDS-1:0]),
      .o_valid(err_valid),
      .o_overflow(err_overflow),
      .o_record(err_record),
      .o_count(err_count),
      .o_irq_status(irq_status),
      .o_irq_enable(irq_enable),
      .o_irq(o_irq)
  );

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !check_en_r);

  logic                           apb_setup;
  logic                           apb_access;
  logic [APB_ADDR_W+APB_DATA_W:0] apb_request;
  logic                           apb_unchecked;
  logic                           cmd_op_legal;
  logic                           cmd_place_legal;
  logic                           engine_idle;
  logic [          NUM_CORES-1:0] log_en_fits;
  logic [                    1:0] log_ways_before_r;

  assign apb_setup = i_psel & ~i_penable;
  assign apb_access = i_psel & i_penable;
  assign apb_request = {i_pwrite, i_paddr, i_pwdata};
  assign cmd_op_legal = o_maint_cmd.op inside {MAINT_FLUSH_ALL, MAINT_FLUSH_SET_WAY, MAINT_GROW_LOG,
                                               MAINT_SHRINK_LOG};
  assign cmd_place_legal = int'(o_maint_cmd.bank) < NUM_BANKS &&
      int'(o_maint_cmd.set) < SETS_PER_BANK;
  assign engine_idle = ~i_maint_status.busy & i_maint_status.init_done;

  // Skip the APB checks while the pin is low as well, because a master reset
  // with the pin can drop a transfer in the pin's first low cycle
  assign apb_unchecked = !i_rst_n || !i_rst_pin_n || !check_en_r;

  // APB protocol
  a_enable_with_select :
  assert property (disable iff (apb_unchecked) i_penable |-> i_psel);

  a_setup_before_access :
  assert property (disable iff (apb_unchecked) $rose(i_penable) |-> $past(apb_setup));

  a_setup_to_access :
  assert property (disable iff (apb_unchecked) apb_setup |=> apb_access && $stable(apb_request));

  a_stable_access :
  assert property (disable iff (apb_unchecked) apb_access && !o_pready |=> apb_access && $stable(
      apb_request
  ));

  a_end_after_ready :
  assert property (disable iff (apb_unchecked) apb_access && o_pready |=> !i_penable);

  a_ready_in_access :
  assert property (disable iff (apb_unchecked) o_pready |-> apb_access);

  // Maintenance commands
  a_cmd_pulse :
  assert property (o_maint_cmd_valid |=> !o_maint_cmd_valid);

  a_cmd_legal :
  assert property (o_maint_cmd_valid |-> cmd_op_legal && cmd_place_legal);

  a_cmd_idle :
  assert property (o_maint_cmd_valid |-> $past(engine_idle));

  // BUSY falls only with DONE set
  a_busy_ends_done :
  assert property (i_maint_status.init_done && maint_busy |=> maint_busy || maint_done_r);

  // Each start of an empty way mask is reported once
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_mask_assert
    a_mask_report_once :
    assert property (cfg_err_valid[NUM_CORES+core] |=> !cfg_err_valid[NUM_CORES+core]);
  end

  a_log_ways :
  assert property (int'(i_maint_status.log_ways) <= LOG_WAYS_MAX);

  // Logging runs only on a share that fits the log ways of the cycle before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) log_ways_before_r <= '0;
    else log_ways_before_r <= i_maint_status.log_ways;
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      log_en_fits[core] = fits_capacity(o_cfg.log_share[core], log_ways_before_r);
    end
  end

  a_log_share_fits :
  assert property ((o_cfg.log_en & ~log_en_fits) == '0);
`endif

endmodule
