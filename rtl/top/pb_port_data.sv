// Core port data requests

module pb_port_data
  import pb_pkg::*;
  import pb_port_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,
    input logic i_start,

    // Core pins
    input  logic         i_data_valid,
    input  pb_data_req_t i_data_req,
    output logic         o_data_credit,

    // Toward the crossbar
    output logic         o_xbar_valid,
    output pb_bank_req_t o_xbar_req,
    output pb_line_t     o_xbar_line,
    input  logic         i_xbar_ready
);

  localparam int HDR_W = $bits(pb_port_data_hdr_t);
  localparam int BEAT_HOLD_W = $bits(pb_port_beat_t);
  localparam int SLOT_W = $clog2(DATA_CREDITS);
  localparam int BUFFER_COUNT_W = $clog2(DATA_CREDITS + 1);

  typedef logic [SLOT_W-1:0] slot_t;

  // Bank request of a data request
  function automatic pb_bank_req_t bank_data(pb_port_data_hdr_t hdr);
    pb_bank_req_t bank_req;
    bank_req      = '0;
    bank_req.core = pb_core_t'(CORE_ID);
    bank_req.op   = pb_data_req_op(hdr.op);
    bank_req.id   = REQ_ID_W'(hdr.id);
    bank_req.addr = hdr.addr;
    return bank_req;
  endfunction

  function automatic slot_t slot_next(slot_t slot);
    return (int'(slot) == DATA_CREDITS - 1) ? '0 : slot + 1'b1;
  endfunction

  // Input register
  logic                                   in_valid_r;
  pb_data_req_t                           in_req_r;
  pb_port_data_hdr_t                      in_hdr;
  pb_port_beat_t                          in_beat;
  logic                                   in_writeback;
  logic                                   in_done;

  // Header buffer
  logic                                   hdr_push;
  logic                                   hdr_pop;
  logic                                   hdr_full;
  logic                                   hdr_empty;
  logic              [         HDR_W-1:0] hdr_head_bits;
  pb_port_data_hdr_t                      hdr_head;
  logic              [BUFFER_COUNT_W-1:0] hdr_count;

  // WriteBack lines, one slot per WriteBack in the buffer
  slot_t                                  line_wr_r;
  slot_t                                  line_wr_nxt;
  slot_t                                  line_rd_r;
  slot_t                                  line_rd_nxt;
  logic                                   line_wr0;
  logic                                   line_wr1;
  logic                                   line_rd;
  logic              [   BEAT_HOLD_W-1:0] line_beat0;
  logic              [   BEAT_HOLD_W-1:0] line_beat1;
  pb_port_beat_t                          out_beat0;
  pb_port_beat_t                          out_beat1;

  // Output register
  logic                                   out_free;
  logic                                   bypass;
  logic                                   load;
  logic                                   out_valid_r;
  logic                                   out_valid_nxt;
  pb_bank_req_t                           out_req_r;

  // Capture the pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_open && i_data_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_data_valid) begin
      in_req_r <= i_data_req;
    end
  end

  always_comb begin
    in_hdr.id      = in_req_r.id;
    in_hdr.op      = in_req_r.op;
    in_hdr.addr    = in_req_r.addr;
    in_beat.data   = in_req_r.data;
    in_beat.poison = in_req_r.poison;
  end

  // A request is whole after its last transfer
  assign in_writeback = (in_req_r.op == DOP_WRITEBACK);
  assign in_done = in_valid_r && (!in_writeback || in_req_r.beat);

  // Write the WriteBack beats into their slot
  assign line_wr0 = in_valid_r && in_writeback && !in_req_r.beat;
  assign line_wr1 = in_valid_r && in_writeback && in_req_r.beat;
  assign line_wr_nxt = line_wr1 ? slot_next(line_wr_r) : line_wr_r;

  pb_ram_1r1w #(
      .DEPTH(DATA_CREDITS),
      .WIDTH(BEAT_HOLD_W)
  ) u_beat0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (line_rd),
      .i_rd_addr(line_rd_r),
      .o_rd_data(line_beat0),
      .i_wr_en  (line_wr0),
      .i_wr_addr(line_wr_r),
      .i_wr_data(in_beat)
  );

  pb_ram_1r1w #(
      .DEPTH(DATA_CREDITS),
      .WIDTH(BEAT_HOLD_W)
  ) u_beat1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (line_rd),
      .i_rd_addr(line_rd_r),
      .o_rd_data(line_beat1),
      .i_wr_en  (line_wr1),
      .i_wr_addr(line_wr_r),
      .i_wr_data(in_beat)
  );

  // Queue whole requests behind older ones
  pb_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(DATA_CREDITS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (hdr_push),
      .i_wdata(in_hdr),
      .o_full (hdr_full),
      .i_pop  (hdr_pop),
      .o_rdata(hdr_head_bits),
      .o_empty(hdr_empty),
      .o_count(hdr_count)
  );

  assign hdr_head = pb_port_data_hdr_t'(hdr_head_bits);

  // Send a one-transfer request straight on when nothing is ahead of it.
  // A WriteBack always waits a cycle in the buffer, because its line is read
  // from the slot written in the cycle it completes.
  assign out_free = !out_valid_r || i_xbar_ready;
  assign bypass = in_done && !in_writeback && hdr_empty && out_free;
  assign hdr_pop = !hdr_empty && out_free;
  assign hdr_push = in_done && !bypass;
  assign load = bypass || hdr_pop;

  // Read the line as its WriteBack leaves the buffer
  assign line_rd = hdr_pop && (hdr_head.op == DOP_WRITEBACK);
  assign line_rd_nxt = line_rd ? slot_next(line_rd_r) : line_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_wr_r <= '0;
      line_rd_r <= '0;
    end else begin
      line_wr_r <= line_wr_nxt;
      line_rd_r <= line_rd_nxt;
    end
  end

  // Output register
  assign out_valid_nxt = (out_valid_r && !i_xbar_ready) || load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_pop) begin
      out_req_r <= bank_data(hdr_head);
    end else if (bypass) begin
      out_req_r <= bank_data(in_hdr);
    end
  end

  // Join the two halves of the line
  assign out_beat0 = pb_port_beat_t'(line_beat0);
  assign out_beat1 = pb_port_beat_t'(line_beat1);

  always_comb begin
    o_xbar_line.data   = {out_beat1.data, out_beat0.data};
    o_xbar_line.poison = {out_beat1.poison, out_beat0.poison};
  end

  assign o_xbar_valid = out_valid_r;
  assign o_xbar_req   = out_req_r;

  // Return a credit as a request leaves the buffer
  pb_port_credit #(
      .CREDITS(DATA_CREDITS)
  ) u_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_return(load),
      .o_credit(o_data_credit)
  );

  logic unused_count;
  assign unused_count = ^hdr_count;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Credits keep the buffer from overflowing
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) hdr_push |-> !hdr_full)
  else $error("pb_port_data: request %0d arrived with the buffer full", in_req_r.id);

  // A WriteBack is beat 0 then beat 1 of the same line, in consecutive cycles
  a_writeback_beat1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    line_wr0 |=> in_valid_r && in_writeback && in_req_r.beat &&
      in_req_r.addr == $past(
      in_req_r.addr
  ) && in_req_r.id == $past(
      in_req_r.id
  ))
  else $error("pb_port_data: WriteBack beat 0 without beat 1 in the next cycle");

  a_writeback_beat0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) line_wr1 |-> $past(
      line_wr0
  ))
  else $error("pb_port_data: WriteBack beat 1 without beat 0 before it");

  a_single_beat0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    in_valid_r && !in_writeback |-> !in_req_r.beat)
  else $error("pb_port_data: one-transfer request with beat 1");

  a_op_defined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    in_valid_r |-> in_req_r.op inside {DOP_READ_SHARED, DOP_READ_UNIQUE, DOP_UPGRADE,
      DOP_WRITEBACK, DOP_CBO_CLEAN, DOP_CBO_FLUSH, DOP_CBO_INVAL})
  else $error("pb_port_data: reserved operation code %0d", in_req_r.op);

  a_xbar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_xbar_valid && !i_xbar_ready |=> o_xbar_valid && $stable(
      o_xbar_req
  ))
  else $error("pb_port_data: crossbar request dropped or changed before it was taken");

  a_xbar_line_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_xbar_valid && !i_xbar_ready && o_xbar_req.op == RQ_WRITEBACK |=> $stable(
      o_xbar_line
  ))
  else $error("pb_port_data: WriteBack line changed before it was taken");
`endif

endmodule
