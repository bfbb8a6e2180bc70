`include "lug_assert.svh"

module lug_work_cq_write
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
#(
    parameter  int unsigned OutDepth  = 8,
    localparam int unsigned OutCountW = $clog2(OutDepth + 1)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [QpnW-1:0] qpn_base_i,

    // a written CQE or the end marker of a flush, with its ring slot
    input logic                  push_i,
    input cq_job_t               job_i,
    input logic    [CqBaseW-1:0] base_i,
    input logic    [ CqIdxW-1:0] slot_i,
    input logic                  phase_i,
    input logic    [    CqW-1:0] cq_i,

    // a CQ that has just gone into error
    input logic cq_error_i,
    input logic cq_enable_i,

    // FIFO fill for the admission of stage A
    output logic [OutCountW-1:0] write_count_o,
    output logic [OutCountW-1:0] evt_count_o,

    // completion writes
    output logic [    DescIdW-1:0] m_axi_awid_o,
    output logic [   AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [            7:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [  DescDataW-1:0] m_axi_wdata_o,
    output logic [DescDataW/8-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    input  logic [    DescIdW-1:0] m_axi_bid_i,
    // only the error bit of a response matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            1:0] m_axi_bresp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,

    // events
    output logic evt_valid_o,
    input  logic evt_ready_i,
    output evt_t evt_o,
    output logic write_error_o
);

  // enough for a CQE every three cycles at the host memory's write latency
  localparam int unsigned BDepth = 256;
  localparam int unsigned BCountW = $clog2(BDepth + 1);
  localparam logic [11:0] InfoOverflow = 12'd1;
  localparam logic [11:0] InfoWriteError = 12'd2;
  localparam logic [11:0] InfoDisabled = 12'd3;

  // a write in flight, or the end marker of a flush
  typedef struct packed {
    logic                marker;
    logic [AxiAddrW-1:0] addr;
    cqe_t                cqe;
    logic [CqW-1:0]      cq;
    logic [QpW-1:0]      qp;
    err_code_e           code;
  } write_t;

  typedef struct packed {
    logic           marker;
    logic [CqW-1:0] cq;
    logic [QpW-1:0] qp;
    err_code_e      code;
  } pending_t;

  localparam int unsigned WriteW = $bits(write_t);
  localparam int unsigned PendingW = $bits(pending_t);

  // output FIFOs
  logic write_push;
  write_t write_push_data;
  logic write_push_ready;
  logic write_valid;
  logic write_pop;
  logic [WriteW-1:0] write_data;
  write_t write_head;
  logic evt_push;
  evt_t evt_push_data;
  logic evt_push_ready;
  logic [$bits(evt_t)-1:0] evt_pop_data;

  lug_fifo #(
      .Depth(OutDepth),
      .Width(WriteW)
  ) u_write (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(write_push),
      .push_ready_o(write_push_ready),
      .push_data_i (write_push_data),
      .pop_valid_o (write_valid),
      .pop_ready_i (write_pop),
      .pop_data_o  (write_data),
      .count_o     (write_count_o)
  );

  assign write_head = write_t'(write_data);

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(evt_t))
  ) u_evt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(evt_push),
      .push_ready_o(evt_push_ready),
      .push_data_i (evt_push_data),
      .pop_valid_o (evt_valid_o),
      .pop_ready_i (evt_ready_i),
      .pop_data_o  (evt_pop_data),
      .count_o     (evt_count_o)
  );

  assign evt_o = evt_t'(evt_pop_data);

  // stage D: address and entry
  logic d_valid_q;
  // the CQ choice is made, so the responder flag is no longer read
  /* verilator lint_off UNUSEDSIGNAL */
  cq_job_t d_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CqBaseW-1:0] d_base_q;
  logic [CqIdxW-1:0] d_slot_q;
  logic d_phase_q;
  logic [CqW-1:0] d_cq_q;
  cqe_t d_cqe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      d_job_q <= job_i;
      d_base_q <= base_i;
      d_slot_q <= slot_i;
      d_phase_q <= phase_i;
      d_cq_q <= cq_i;
    end
  end

  always_comb begin
    d_cqe = '0;
    d_cqe.phase = d_phase_q;
    d_cqe.kind = d_job_q.cqe_kind;
    d_cqe.status = d_job_q.status;
    d_cqe.qpn = qpn_base_i + QpnW'(d_job_q.qp);
    d_cqe.sq_index = d_job_q.sq_idx;
    d_cqe.wr_id = d_job_q.wr_id;
    d_cqe.byte_len = d_job_q.byte_len;
    d_cqe.imm_data = d_job_q.imm_data;
  end

  assign write_push = d_valid_q;
  assign write_push_data = '{
          marker: d_job_q.kind == JobMarker,
          addr: {d_base_q + CqBaseW'(d_slot_q), 5'b0},
          cqe: d_cqe,
          cq: d_cq_q,
          qp: d_job_q.qp,
          code: d_job_q.code
      };

  // write issue: address and data go together, one write at a time
  logic aw_done_q;
  logic w_done_q;
  logic aw_take;
  logic w_take;
  logic b_push;
  logic b_push_ready;
  logic b_valid;
  logic b_pop;
  logic [PendingW-1:0] b_data;
  pending_t b_head;
  // the pending FIFO is full exactly when it refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BCountW-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue_ok;

  assign issue_ok = write_valid && !write_head.marker && (b_push_ready || aw_done_q || w_done_q);
  assign m_axi_awvalid_o = issue_ok && !aw_done_q;
  assign m_axi_wvalid_o = issue_ok && !w_done_q;
  assign aw_take = m_axi_awvalid_o && m_axi_awready_i;
  assign w_take = m_axi_wvalid_o && m_axi_wready_i;
  assign write_pop = write_valid && (write_head.marker ? b_push_ready :
      ((aw_done_q || aw_take) && (w_done_q || w_take)));
  assign b_push = write_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else if (write_pop) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else begin
      aw_done_q <= aw_done_q || aw_take;
      w_done_q  <= w_done_q || w_take;
    end
  end

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = write_head.addr;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = DescSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = DescCache;
  assign m_axi_awprot_o = '0;
  assign m_axi_wdata_o = write_head.cqe;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = 1'b1;

  // writes awaiting their response, in order on one ID
  lug_fifo_ram #(
      .Depth(BDepth),
      .Width(PendingW)
  ) u_pending (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(b_push),
      .push_ready_o(b_push_ready),
      .push_data_i ({write_head.marker, write_head.cq, write_head.qp, write_head.code}),
      .pop_valid_o (b_valid),
      .pop_ready_i (b_pop),
      .pop_data_o  (b_data),
      .count_o     (b_count)
  );

  assign b_head = pending_t'(b_data);

  // responses and the flushed event after the QP's last CQE is in memory; the
  // response side leaves two event slots to the pipeline
  logic late_room;

  assign late_room = 32'(evt_count_o) <= OutDepth - 3 && !cq_error_i;

  // write responses enter through a skid so that bready leaves a flop
  logic rsp_valid;
  logic rsp_ready;
  logic rsp_error;

  lug_skid #(
      .Width(1)
  ) u_rsp_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_bvalid_i),
      .in_ready_o (m_axi_bready_o),
      .in_data_i  (m_axi_bresp_i[1]),
      .out_valid_o(rsp_valid),
      .out_ready_i(rsp_ready),
      .out_data_o (rsp_error)
  );

  assign rsp_ready = b_valid && !b_head.marker && late_room;
  assign b_pop = b_valid && late_room && (b_head.marker || rsp_valid);
  assign write_error_o = rsp_valid && rsp_ready && rsp_error;

  always_comb begin
    evt_push = 1'b0;
    evt_push_data = '0;
    if (cq_error_i) begin
      evt_push = 1'b1;
      evt_push_data = '{
          code: EvtCqError,
          info: cq_enable_i ? InfoOverflow : InfoDisabled,
          index: 16'(cq_i)
      };
    end else if (b_pop && b_head.marker) begin
      evt_push = 1'b1;
      evt_push_data = '{code: EvtQpFlushed, info: 12'(b_head.code), index: 16'(b_head.qp)};
    end else if (write_error_o) begin
      evt_push = 1'b1;
      evt_push_data = '{code: EvtCqError, info: InfoWriteError, index: 16'(b_head.cq)};
    end
  end

  `LUG_ASSERT(write_has_room, !write_push || write_push_ready)
  `LUG_ASSERT(evt_has_room, !evt_push || evt_push_ready)
  `LUG_ASSERT(b_has_room, !b_push || b_push_ready || write_head.marker)
  `LUG_ASSERT(response_expected, !rsp_valid || b_valid)
  `LUG_ASSERT(single_id, !m_axi_bvalid_i || m_axi_bid_i == '0)
  `LUG_ASSERT_HANDSHAKE(aw_hold, m_axi_awvalid_o, m_axi_awready_i, m_axi_awaddr_o)
  `LUG_ASSERT_HANDSHAKE(w_hold, m_axi_wvalid_o, m_axi_wready_i, m_axi_wdata_o)
  `LUG_ASSERT_HANDSHAKE(evt_hold, evt_valid_o, evt_ready_i, evt_o)

endmodule
