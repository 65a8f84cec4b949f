// Error log and interrupt

module pb_regs_errlog
  import pb_pkg::*;
  import pb_regs_map_pkg::*;
#(
    parameter int NUM_CFG_ERR = 2 * NUM_CORES,
    localparam int KIND_W = $bits(pb_err_kind_e),
    localparam int KINDS = 1 << KIND_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Error sources, highest priority first
    input logic           [  NUM_BANKS-1:0] i_bank_err_valid,
    input pb_err_report_t                   i_bank_err      [  NUM_BANKS],
    input logic           [NUM_TOP_ERR-1:0] i_top_err_valid,
    input pb_err_rec_t                      i_top_err       [NUM_TOP_ERR],
    input logic           [NUM_CFG_ERR-1:0] i_cfg_err_valid,
    input pb_err_rec_t                      i_cfg_err       [NUM_CFG_ERR],

    // Register writes
    input logic             i_release,
    input logic             i_overflow_clear,
    input logic             i_count_clear,
    input logic [KINDS-1:0] i_irq_clear,
    input logic             i_irq_enable_write,
    input logic [KINDS-1:0] i_irq_enable,

    // Register state
    output logic                         o_valid,
    output logic                         o_overflow,
    output pb_err_rec_t                  o_record,
    output logic        [MAP_DATA_W-1:0] o_count,
    output logic        [     KINDS-1:0] o_irq_status,
    output logic        [     KINDS-1:0] o_irq_enable,
    output logic                         o_irq
);

  localparam int SOURCES = NUM_BANKS + NUM_TOP_ERR + NUM_CFG_ERR;
  localparam int REPORTS_MAX = NUM_BANKS * ERR_BANK_REPORTS + NUM_TOP_ERR + NUM_CFG_ERR;
  localparam int SOURCE_COUNT_W = $clog2(REPORTS_MAX + 1);
  localparam int TREE_LEAVES = 1 << $clog2(SOURCES);
  localparam int TREE_NODES = 2 * TREE_LEAVES - 1;
  localparam int COUNT_W = MAP_DATA_W;
  localparam logic [KINDS-1:0] KIND_BITS = KINDS'(ERR_IRQ_STATUS_BITS);

  if (ERR_INFO_KIND_W != KIND_W) begin : g_kind_check
    $error("ERR_INFO.KIND is %0d bits, pb_err_kind_e is %0d", ERR_INFO_KIND_W, KIND_W);
  end

  logic        [       SOURCES-1:0] source_valid;
  pb_err_rec_t                      source_rec     [   SOURCES];
  logic                             any_nxt;
  logic                             any_r;
  logic        [SOURCE_COUNT_W-1:0] tree           [TREE_NODES];
  logic                             several;
  pb_err_rec_t                      first_nxt;
  pb_err_rec_t                      first_r;
  logic        [SOURCE_COUNT_W-1:0] reported_nxt;
  logic        [SOURCE_COUNT_W-1:0] reported_r;
  logic        [         KINDS-1:0] kinds_nxt;
  logic        [         KINDS-1:0] kinds_r;
  logic                             valid_nxt;
  logic                             valid_r;
  logic                             overflow_nxt;
  logic                             overflow_r;
  pb_err_rec_t                      record_nxt;
  pb_err_rec_t                      record_r;
  logic        [       COUNT_W-1:0] count_nxt;
  logic        [       COUNT_W-1:0] count_r;
  logic        [         COUNT_W:0] count_sum;
  logic        [         KINDS-1:0] irq_status_nxt;
  logic        [         KINDS-1:0] irq_status_r;
  logic        [         KINDS-1:0] irq_enable_nxt;
  logic        [         KINDS-1:0] irq_enable_r;
  logic                             held;

  // Gather the sources in priority order
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      source_valid[bank] = i_bank_err_valid[bank];
      source_rec[bank]   = i_bank_err[bank].rec;
    end
    for (int top = 0; top < NUM_TOP_ERR; top++) begin
      source_valid[NUM_BANKS+top] = i_top_err_valid[top];
      source_rec[NUM_BANKS+top]   = i_top_err[top];
    end
    for (int cfg = 0; cfg < NUM_CFG_ERR; cfg++) begin
      source_valid[NUM_BANKS+NUM_TOP_ERR+cfg] = i_cfg_err_valid[cfg];
      source_rec[NUM_BANKS+NUM_TOP_ERR+cfg]   = i_cfg_err[cfg];
    end
  end

  // Pick the first source and collect the kinds of every report
  always_comb begin
    any_nxt   = 1'b0;
    first_nxt = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (source_valid[source]) begin
        first_nxt = source_rec[source];
        any_nxt   = 1'b1;
      end
    end
    kinds_nxt = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      kinds_nxt = kinds_nxt | i_bank_err[bank].kinds;
    end
    for (int source = NUM_BANKS; source < SOURCES; source++) begin
      if (source_valid[source]) begin
        kinds_nxt[source_rec[source].kind] = 1'b1;
      end
    end
    kinds_nxt = kinds_nxt & KIND_BITS;
  end

  // Sum the reports of all sources in a balanced adder tree, kept as a heap with the leaves last
  always_comb begin
    for (int node = 0; node < TREE_NODES; node++) begin
      tree[node] = '0;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      tree[TREE_LEAVES-1+bank] = SOURCE_COUNT_W'(i_bank_err[bank].count);
    end
    for (int source = NUM_BANKS; source < SOURCES; source++) begin
      tree[TREE_LEAVES-1+source] = SOURCE_COUNT_W'(source_valid[source]);
    end
    for (int node = TREE_LEAVES - 2; node >= 0; node--) begin
      tree[node] = tree[2*node+1] + tree[2*node+2];
    end
    reported_nxt = tree[0];
  end

  // Capture into a free record, count with saturation
  always_comb begin
    held = o_valid & ~i_release;
    valid_nxt = held | any_r;
    record_nxt = held ? record_r : '0;
    if (!held && any_r) record_nxt = first_r;
    several = |reported_r[SOURCE_COUNT_W-1:1];
    overflow_nxt = (overflow_r & ~i_overflow_clear) | (any_r & (held | several));

    count_sum = {1'b0, count_r} + (COUNT_W + 1)'(reported_r);
    count_nxt = count_sum[COUNT_W] ? '1 : count_sum[COUNT_W-1:0];
    if (i_count_clear) count_nxt = '0;

    irq_status_nxt = (irq_status_r & ~i_irq_clear) | kinds_r;
    irq_enable_nxt = i_irq_enable_write ? (i_irq_enable & KIND_BITS) : irq_enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_r <= 1'b0;
      reported_r <= '0;
      kinds_r <= '0;
      valid_r <= 1'b0;
      overflow_r <= 1'b0;
      record_r <= '0;
      count_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      any_r <= any_nxt;
      reported_r <= reported_nxt;
      kinds_r <= kinds_nxt;
      valid_r <= valid_nxt;
      overflow_r <= overflow_nxt;
      record_r <= record_nxt;
      count_r <= count_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
    end
  end

  // The first record is only read when some source was valid
  always_ff @(posedge i_clk) begin
    first_r <= first_nxt;
  end

  assign o_valid = valid_r;
  assign o_overflow = overflow_r;
  assign o_record = record_r;
  assign o_count = count_r;
  assign o_irq_status = irq_status_r;
  assign o_irq_enable = irq_enable_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !check_en_r);

  // Sources report a real error kind
  for (genvar source = 0; source < SOURCES; source++) begin : g_source_assert
    a_source_kind :
    assert property (source_valid[source] |-> KIND_BITS[source_rec[source].kind]);
  end

  // A bank counts its reports and shows the kind of its record among real kinds
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_assert
    a_bank_count :
    assert property ((i_bank_err_valid[bank] == (i_bank_err[bank].count != '0)) &&
                     (int'(i_bank_err[bank].count) <= ERR_BANK_REPORTS));

    a_bank_kinds :
    assert property (((i_bank_err[bank].kinds & ~KIND_BITS) == '0) &&
                     (!i_bank_err_valid[bank] || i_bank_err[bank].kinds[i_bank_err[bank].rec.kind]));
  end

  // A held record changes only after its release
  a_record_held :
  assert property (valid_r && !i_release |=> valid_r && $stable(record_r));

  // Every reported error shows in the interrupt status
  a_status_set :
  assert property (any_r |=> (irq_status_r & $past(kinds_r)) == $past(kinds_r));
`endif

endmodule
