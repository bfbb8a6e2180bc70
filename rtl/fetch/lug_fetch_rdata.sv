`include "lug_assert.svh"

module lug_fetch_rdata
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       alloc_valid_i,
    input tag_alloc_t alloc_i,

    output logic            release_valid_o,
    output logic [TagW-1:0] release_tag_o,

    input  logic [HostIdW-1:0] m_axi_rid_i,
    input  logic [    DpW-1:0] m_axi_rdata_i,
    input  logic [        1:0] m_axi_rresp_i,
    input  logic               m_axi_rlast_i,
    input  logic               m_axi_rvalid_i,
    output logic               m_axi_rready_o,

    output logic             wr_valid_o,
    input  logic             wr_ready_i,
    output logic [LineW-1:0] wr_line_o,
    output logic [  DpW-1:0] wr_data_o,

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o,

    output logic beat_done_o,
    output logic error_done_o
);

  localparam int unsigned ErrCountW = $clog2(ErrQueueDepth + 1);

  // input register with skid, so rready comes from a flop
  read_beat_t in_beat;
  read_beat_t beat;
  logic beat_valid;
  logic beat_take;

  assign in_beat.id   = m_axi_rid_i;
  assign in_beat.data = m_axi_rdata_i;
  assign in_beat.resp = m_axi_rresp_i;
  assign in_beat.last = m_axi_rlast_i;

  lug_skid #(
      .Width($bits(read_beat_t))
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i),
      .in_ready_o (m_axi_rready_o),
      .in_data_i  (in_beat),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_take),
      .out_data_o (beat)
  );

  // per-tag next buffer line and error flag
  logic [LineW-1:0] tag_line_q[ReadTags];
  logic [ReadTags-1:0] tag_error_q;
  logic [TagW-1:0] tag;
  logic [LineW-1:0] line;
  logic beat_error;
  logic burst_error;
  logic report;

  assign tag = beat.id[TagW-1:0];
  assign line = tag_line_q[tag];
  assign beat_error = beat.resp != 2'b00;
  assign burst_error = tag_error_q[tag] || beat_error;

  // error queue room counts the request still waiting for its QP
  logic err_pending_q;
  logic [ErrCountW-1:0] err_count;
  logic err_room;

  // Every last beat waits for error queue room, failing or not, to keep the per-tag error flag
  // out of the write handshake. The queue is full only while the control interface holds back.
  assign err_room = 32'(err_count) + 32'(err_pending_q) < ErrQueueDepth;
  assign wr_valid_o = beat_valid && (!beat.last || err_room);
  assign wr_line_o = line;
  assign wr_data_o = beat.data;
  assign beat_take = wr_valid_o && wr_ready_i;
  assign report = beat_take && beat.last && burst_error;

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      tag_line_q[tag] <= line + 1'b1;
    end
    if (alloc_valid_i) begin
      tag_line_q[alloc_i.tag] <= alloc_i.line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_error_q <= '0;
    end else begin
      if (beat_take) begin
        tag_error_q[tag] <= !beat.last && burst_error;
      end
      if (alloc_valid_i) begin
        tag_error_q[alloc_i.tag] <= 1'b0;
      end
    end
  end

  assign release_valid_o = beat_take && beat.last;
  assign release_tag_o   = tag;

  // QP of each tag, read when a failed burst ends
  logic [QpW-1:0] err_qp;

  lug_ram_1r1w #(
      .Depth      (ReadTags),
      .Width      (QpW),
      .NoCollision(1'b1)
  ) u_tag_qp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_i.tag),
      .wdata_i(alloc_i.qp),
      .re_i   (report),
      .raddr_i(tag),
      .rdata_o(err_qp)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
    end else begin
      err_pending_q <= report;
    end
  end

  err_req_t err_push;
  logic err_push_ready;

  assign err_push.qp   = err_qp;
  assign err_push.code = ErrPayloadRead;

  lug_fifo #(
      .Depth(ErrQueueDepth),
      .Width($bits(err_req_t))
  ) u_err_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(err_pending_q),
      .push_ready_o(err_push_ready),
      .push_data_i (err_push),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_data_o  (err_o),
      .count_o     (err_count)
  );

  assign beat_done_o  = beat_take;
  assign error_done_o = report;

  if (HostIdW > TagW) begin : g_id_check
    `LUG_ASSERT(id_in_tag_range, !beat_valid || beat.id[HostIdW-1:TagW] == '0)
  end

  `LUG_ASSERT(alloc_not_busy_tag, !(alloc_valid_i && beat_take && alloc_i.tag == tag))
  `LUG_ASSERT(err_push_taken, !err_pending_q || err_push_ready)
  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)
  `LUG_ASSERT_KNOWN(beat_valid_known, beat_valid)

endmodule
