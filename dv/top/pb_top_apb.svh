// APB driver and bring-up sequence

class pb_top_apb;
  localparam int ACCESS_CYCLES_MAX = 64;

  virtual pb_l2_apb_if vif;
  int errors;
  int accesses;
  longint init_done_seen;

  // Set when the master is reset with the pin, which ends the access in progress
  bit reset_cut;
  bit last_cut;

  function new(virtual pb_l2_apb_if vif);
    this.vif = vif;
    init_done_seen = -1;
  endfunction

  function void fail(string text);
    errors++;
    $display("ERROR [apb] %s", text);
  endfunction

  // Bus idle
  task idle();
    vif.i_psel <= 1'b0;
    vif.i_penable <= 1'b0;
    vif.i_pwrite <= 1'b0;
    vif.i_paddr <= '0;
    vif.i_pwdata <= '0;
  endtask

  // Reset with the pin: the bus goes idle in the pin's first low cycle
  task cut();
    idle();
    reset_cut = 1;
  endtask

  // One access; the setup phase starts in the next cycle
  task access (bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
               output logic [APB_DATA_W-1:0] rdata, output bit slverr, input bit now = 0);
    int waited;
    rdata = '0;
    slverr = 0;
    last_cut = 0;
    if (!now) @(posedge vif.i_clk);
    reset_cut = 0;
    vif.i_psel <= 1'b1;
    vif.i_penable <= 1'b0;
    vif.i_pwrite <= write;
    vif.i_paddr <= addr;
    vif.i_pwdata <= wdata;
    @(posedge vif.i_clk);
    if (reset_cut) begin
      last_cut = 1;
      return;
    end
    vif.i_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.i_clk);
      waited++;
      if (reset_cut) begin
        last_cut = 1;
        return;
      end
    end while (!vif.o_pready && waited < ACCESS_CYCLES_MAX);
    if (!vif.o_pready)
      fail($sformatf("access to %03h not completed in %0d cycles", addr, ACCESS_CYCLES_MAX));
    rdata  = vif.o_prdata;
    slverr = vif.o_pslverr;
    accesses++;
    idle();
  endtask

  task write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    access (1'b1, addr, data, unused, slverr);
    if (slverr) fail($sformatf("write of %08h to %03h answered with PSLVERR", data, addr));
  endtask

  task read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit slverr;
    access (1'b0, addr, '0, data, slverr);
    if (slverr) fail($sformatf("read of %03h answered with PSLVERR", addr));
  endtask

  // Counter of one core or bank event
  task read_core_count(int core, int event_index, output logic [31:0] value);
    read(
        pb_regs_map_pkg::CORE_COUNT_BASE + APB_ADDR_W'(core * pb_regs_map_pkg::CORE_COUNT_STRIDE + 4 * event_index),
        value);
  endtask

  task read_bank_count(int bank, int event_index, output logic [31:0] value);
    read(
        pb_regs_map_pkg::BANK_COUNT_BASE + APB_ADDR_W'(bank * pb_regs_map_pkg::BANK_COUNT_STRIDE + 4 * event_index),
        value);
  endtask

  // Sum of one event over all banks
  task read_bank_total(int event_index, output longint total);
    logic [31:0] value;
    total = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      read_bank_count(bank, event_index, value);
      total += longint'(value);
    end
  endtask

  // Wait for the tag initialization walk to end
  task wait_init(int polls_max = 4000);
    logic [31:0] status;
    for (int poll = 0; poll < polls_max; poll++) begin
      read(pb_regs_map_pkg::REG_MAINT_STATUS, status);
      if (status[pb_regs_map_pkg::MAINT_STATUS_INIT_DONE_LSB]) return;
    end
    fail($sformatf("INIT_DONE still 0 after %0d reads of MAINT_STATUS", polls_max));
  endtask

  // Run one maintenance command and wait for DONE
  task maint(pb_maint_op_e op, int bank = 0, int set = 0, int way = 0, int polls_max = 20000);
    logic [31:0] command;
    logic [31:0] status;
    command = '0;
    command[pb_regs_map_pkg::MAINT_CMD_OP_LSB+:pb_regs_map_pkg::MAINT_CMD_OP_W] = op;
    command[pb_regs_map_pkg::MAINT_CMD_BANK_LSB+:pb_regs_map_pkg::MAINT_CMD_BANK_W] = pb_regs_map_pkg::MAINT_CMD_BANK_W'(bank);
    command[pb_regs_map_pkg::MAINT_CMD_SET_LSB+:pb_regs_map_pkg::MAINT_CMD_SET_W] = pb_regs_map_pkg::MAINT_CMD_SET_W'(set);
    command[pb_regs_map_pkg::MAINT_CMD_WAY_LSB+:pb_regs_map_pkg::MAINT_CMD_WAY_W] = pb_regs_map_pkg::MAINT_CMD_WAY_W'(way);
    write(pb_regs_map_pkg::REG_MAINT_CMD, command);
    for (int poll = 0; poll < polls_max; poll++) begin
      read(pb_regs_map_pkg::REG_MAINT_STATUS, status);
      if (status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB]) begin
        if (status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB])
          fail($sformatf("maintenance %s ended with ERROR", op.name()));
        return;
      end
    end
    fail($sformatf("maintenance %s not done after %0d reads of MAINT_STATUS", op.name(), polls_max
         ));
  endtask

  // Bring-up: way masks, log ways, shares, then the enables
  task bring_up(pb_way_mask_t way_mask[NUM_CORES], int log_ways, int share_base[NUM_CORES],
                int share_lines[NUM_CORES], bit log_en[NUM_CORES], bit stream_en[NUM_CORES],
                bit mem_fill);
    logic [31:0] value;
    wait_init();
    for (int core = 0; core < NUM_CORES; core++) begin
      write(pb_regs_map_pkg::REG_WAY_MASK + APB_ADDR_W'(core * pb_regs_map_pkg::WAY_MASK_STRIDE),
            32'(way_mask[core]));
    end
    for (int way = 0; way < log_ways; way++) begin
      maint(MAINT_GROW_LOG);
      read(pb_regs_map_pkg::REG_LOG_STATUS, value);
      if (int'(value[pb_regs_map_pkg::LOG_STATUS_WAYS_LSB+:pb_regs_map_pkg::LOG_STATUS_WAYS_W]) != way + 1) begin
        fail($sformatf("LOG_STATUS.WAYS reads %0d after growing to %0d", value[1:0], way + 1));
      end
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      value = '0;
      value[pb_regs_map_pkg::LOG_SHARE_BASE_LSB+:pb_regs_map_pkg::LOG_SHARE_BASE_W] = pb_regs_map_pkg::LOG_SHARE_BASE_W'(share_base[core]);
      value[pb_regs_map_pkg::LOG_SHARE_LINES_LSB+:pb_regs_map_pkg::LOG_SHARE_LINES_W] = pb_regs_map_pkg::LOG_SHARE_LINES_W'(share_lines[core]);
      write(pb_regs_map_pkg::REG_LOG_SHARE + APB_ADDR_W'(core * pb_regs_map_pkg::LOG_SHARE_STRIDE),
            value);
    end
    value = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      value[pb_regs_map_pkg::CTRL_STREAM_EN_LSB+core] = stream_en[core];
      value[pb_regs_map_pkg::CTRL_LOG_EN_LSB+core] = log_en[core];
    end
    value[pb_regs_map_pkg::CTRL_MEM_FILL_EN_LSB] = mem_fill;
    write(pb_regs_map_pkg::REG_CTRL, value);
  endtask

  // MAINT_CMD word of one command
  function logic [31:0] maint_word(pb_maint_op_e op, int bank, int set, int way);
    logic [31:0] command;
    command = '0;
    command[pb_regs_map_pkg::MAINT_CMD_OP_LSB+:pb_regs_map_pkg::MAINT_CMD_OP_W] = op;
    command[pb_regs_map_pkg::MAINT_CMD_BANK_LSB+:pb_regs_map_pkg::MAINT_CMD_BANK_W] = pb_regs_map_pkg::MAINT_CMD_BANK_W'(bank);
    command[pb_regs_map_pkg::MAINT_CMD_SET_LSB+:pb_regs_map_pkg::MAINT_CMD_SET_W] = pb_regs_map_pkg::MAINT_CMD_SET_W'(set);
    command[pb_regs_map_pkg::MAINT_CMD_WAY_LSB+:pb_regs_map_pkg::MAINT_CMD_WAY_W] = pb_regs_map_pkg::MAINT_CMD_WAY_W'(way);
    return command;
  endfunction

  // Write a maintenance command without waiting; PSLVERR means it was refused
  task maint_try(pb_maint_op_e op, int bank, int set, int way, output bit refused);
    logic [31:0] unused;
    access (1'b1, pb_regs_map_pkg::REG_MAINT_CMD, maint_word(op, bank, set, way), unused, refused);
  endtask

  // Poll MAINT_STATUS until DONE, counting the reads that saw BUSY
  task maint_wait(string what, int polls_max, output logic [31:0] status, output int busy_reads);
    busy_reads = 0;
    for (int poll = 0; poll < polls_max; poll++) begin
      read(pb_regs_map_pkg::REG_MAINT_STATUS, status);
      if (status[pb_regs_map_pkg::MAINT_STATUS_DONE_LSB]) begin
        if (status[pb_regs_map_pkg::MAINT_STATUS_BUSY_LSB])
          fail($sformatf("%s: MAINT_STATUS reads DONE and BUSY together", what));
        if (status[pb_regs_map_pkg::MAINT_STATUS_ERROR_LSB]) fail($sformatf("%s ended with ERROR", what));
        return;
      end
      busy_reads += status[pb_regs_map_pkg::MAINT_STATUS_BUSY_LSB];
    end
    fail($sformatf("%s not done after %0d reads of MAINT_STATUS", what, polls_max));
  endtask
endclass
