// Streamed value buffer data store

module pb_svb_data
  import pb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Prefetch data from the lane
    input logic                        i_fill_hold,
    input logic                        i_fill_write,
    input logic            [SVB_W-1:0] i_fill_entry,
    input pb_beat_data_t               i_fill_data,
    input pb_beat_poison_t             i_fill_poison,

    // Lines reserved in the ordered queue
    input logic i_reserve_valid,
    input logic [SVB_W-1:0] i_reserve_entry,
    input logic [FETCH_ID_W-1:0] i_reserve_id,

    // Beats toward the ordered queue
    output logic          o_beat_valid,
    output pb_fetch_rsp_t o_beat
);

  // Lines the ordered queue can have reserved and not yet filled
  localparam int READ_DEPTH = ISIDE_QUEUE_DEPTH / BEATS_PER_LINE;
  localparam int READ_COUNT_W = $clog2(READ_DEPTH + 1);

  // Line on its way from the store to the ordered queue
  typedef struct packed {
    logic [SVB_W-1:0]      entry;
    logic [FETCH_ID_W-1:0] id;
  } read_t;

  localparam int READ_W = $bits(read_t);

  typedef logic [GRANULES_PER_LINE-1:0] line_poison_t;

  // Beat 0 of the line being filled
  pb_beat_data_t                      hold_data_r;
  pb_beat_poison_t                    hold_poison_r;

  // Poison bits of every entry
  line_poison_t                       poison_r      [SVB_BLOCKS];

  // Store ports
  logic                               wr_en;
  logic            [      LINE_W-1:0] wr_data;
  logic                               rd_en;
  logic            [      LINE_W-1:0] rd_data;

  // Reserved lines waiting for their read
  logic                               read_full;
  logic                               read_empty;
  logic            [      READ_W-1:0] read_rdata;
  logic            [READ_COUNT_W-1:0] read_count;
  read_t                              read_head;
  logic                               read_go;

  // Output stage
  logic                               out_valid_r;
  logic                               out_valid_nxt;
  logic                               out_beat_r;
  logic                               out_beat_nxt;
  logic            [  FETCH_ID_W-1:0] out_id_r;
  line_poison_t                       out_poison_r;

  // Hold beat 0 until beat 1 completes the line
  always_ff @(posedge i_clk) begin
    if (i_fill_hold) begin
      hold_data_r   <= i_fill_data;
      hold_poison_r <= i_fill_poison;
    end
  end

  // Write the whole line and its poison with beat 1
  assign wr_en   = i_rst_n && i_fill_write;
  assign wr_data = {i_fill_data, hold_data_r};

  always_ff @(posedge i_clk) begin
    if (i_fill_write) begin
      poison_r[i_fill_entry] <= {i_fill_poison, hold_poison_r};
    end
  end

  // Queue the reserved lines in reservation order
  pb_fifo #(
      .WIDTH(READ_W),
      .DEPTH(READ_DEPTH)
  ) u_read_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_reserve_valid),
      .i_wdata(read_t'{entry: i_reserve_entry, id: i_reserve_id}),
      .o_full (read_full),
      .i_pop  (read_go),
      .o_rdata(read_rdata),
      .o_empty(read_empty),
      .o_count(read_count)
  );

  assign read_head = read_t'(read_rdata);

  // Read a line once, when the output stage takes its beat 0 next cycle. The
  // store holds its read word while the read enable is low, so beat 1 comes
  // from the same read.
  assign read_go = !read_empty && (!out_valid_r || out_beat_r);
  assign rd_en = i_rst_n && read_go;

  pb_ram_1r1w #(
      .DEPTH(SVB_BLOCKS),
      .WIDTH(LINE_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(read_head.entry),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(i_fill_entry),
      .i_wr_data(wr_data)
  );

  // Step the output stage through the two beats of each line
  always_comb begin
    out_valid_nxt = 1'b0;
    out_beat_nxt  = 1'b0;
    if (read_go) begin
      out_valid_nxt = 1'b1;
    end else if (out_valid_r && !out_beat_r) begin
      out_valid_nxt = 1'b1;
      out_beat_nxt  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_beat_r  <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
      out_beat_r  <= out_beat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_go) begin
      out_id_r     <= read_head.id;
      out_poison_r <= poison_r[read_head.entry];
    end
  end

  // Drive the beat from the half of the word it names
  assign o_beat_valid = out_valid_r;

  always_comb begin
    o_beat          = '0;
    o_beat.id       = out_id_r;
    o_beat.beat     = out_beat_r;
    o_beat.data     = rd_data[out_beat_r*BEAT_W+:BEAT_W];
    o_beat.poison   = out_poison_r[out_beat_r*GRANULES_PER_BEAT+:GRANULES_PER_BEAT];
    o_beat.streamed = 1'b1;
  end

  logic unused_count;
  assign unused_count = ^read_count;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Beat 0 of a fill arrived in the cycle before its beat 1
  logic hold_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= i_fill_hold;
    end
  end

  a_fill_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_fill_write |-> hold_valid_r)
  else $error("pb_svb_data: entry %0d written without beat 0 in the cycle before", i_fill_entry);

  // Entries reserved and not yet read
  logic [SVB_BLOCKS-1:0] draining_r;

  function automatic logic [SVB_BLOCKS-1:0] entry_bit(logic [SVB_W-1:0] index);
    logic [SVB_BLOCKS-1:0] mask;
    mask = '0;
    mask[index] = 1'b1;
    return mask;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= '0;
    end else begin
      draining_r <= (draining_r & ~(read_go ? entry_bit(read_head.entry) : '0)) |
          (i_reserve_valid ? entry_bit(i_reserve_entry) : '0);
    end
  end

  // Data still to be read is never overwritten, and an entry is reserved once
  a_fill_not_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_fill_write |-> !draining_r[i_fill_entry])
  else $error("pb_svb_data: fill of entry %0d before its line was read", i_fill_entry);

  a_reserve_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_reserve_valid |-> !draining_r[i_reserve_entry])
  else $error("pb_svb_data: entry %0d reserved while its line waits", i_reserve_entry);

  // The ordered queue never has more lines reserved than the read queue holds
  a_read_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) i_reserve_valid |-> !read_full)
  else $error("pb_svb_data: line reserved with %0d lines waiting", read_count);

  // Beats leave in pairs, beat 0 first, with one fetch id
  a_beats_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_beat_valid && !o_beat.beat |=> o_beat_valid && o_beat.beat && $stable(
      o_beat.id
  ))
  else $error("pb_svb_data: beat 1 did not follow beat 0");

  a_beat_one_after_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_beat_valid && o_beat.beat |-> $past(
      o_beat_valid && !o_beat.beat
  ))
  else $error("pb_svb_data: beat 1 without beat 0");
`endif

endmodule
