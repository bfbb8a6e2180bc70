`include "lug_assert.svh"

module lug_work_rd
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
#(
    parameter  int unsigned FlushTags = 8,
    localparam int unsigned FlushTagW = $clog2(FlushTags)
) (
    input logic clk_i,
    input logic rst_ni,

    // requests from the SQ pipeline, accepted whenever rd_free_o allows
    input  logic                   rd_req_valid_i,
    input  rd_req_t                rd_req_i,
    output logic    [NumRdIds-1:0] rd_free_o,

    // read channels
    output logic [  DescIdW-1:0] m_axi_arid_o,
    output logic [ AxiAddrW-1:0] m_axi_araddr_o,
    output logic [          7:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic [          3:0] m_axi_arcache_o,
    output logic [          2:0] m_axi_arprot_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    input  logic [  DescIdW-1:0] m_axi_rid_i,
    input  logic [DescDataW-1:0] m_axi_rdata_i,
    // only the error bit of a response matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [          1:0] m_axi_rresp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,

    // list requests, from WQEs and from the QP control
    input  logic      start_valid_i,
    output logic      start_ready_o,
    input  link_req_t start_i,
    output logic      link_valid_o,
    input  logic      link_ready_i,
    output link_req_t link_o,

    // flush completions, from WQEs and the QP control's end marker
    input  logic    marker_valid_i,
    output logic    marker_ready_o,
    input  cq_job_t marker_i,
    output logic    flush_valid_o,
    input  logic    flush_ready_i,
    output cq_job_t flush_o,

    // error requests
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o,

    // statistics
    output logic           stat_valid_o,
    input  logic           stat_ready_i,
    output logic [QpW-1:0] stat_qp_o,
    output logic           malformed_o,
    output logic           read_error_o,

    // drain queries of the QP control
    input  logic [      QpW-1:0] busy_qp_i,
    output logic                 qp_busy_o,
    // flush reads outstanding, by the flush that issued them
    input  logic [FlushTagW-1:0] flush_tag_i,
    output logic [FlushTags-1:0] flush_busy_o
);

  localparam int unsigned LinkW = $bits(link_req_t);
  localparam int unsigned JobW = $bits(cq_job_t);
  localparam int unsigned ErrW = $bits(err_req_t);
  localparam int unsigned ArW = DescIdW + AxiAddrW + 8;
  localparam int unsigned RdCountW = $clog2(RdSlots + 1);
  localparam int unsigned WqeIdxW = $clog2(MaxWqesPerRead);

  // one outstanding read
  typedef struct packed {
    logic [QpW-1:0]       qp;
    logic [SqIdxW-1:0]    sq_idx;
    logic [ChunkW-1:0]    count;
    logic                 flush;
    logic [FlushTagW-1:0] flush_tag;
    logic                 first;
    cqe_status_e          status;
  } tag_t;

  // first beat of a WQE, the fields it carries
  typedef struct packed {
    logic        error;
    wqe_op_e     opcode;
    logic [63:0] wr_id;
    logic [63:0] local_addr;
    logic [31:0] length;
    logic [31:0] remote_va_low;
  } half_t;

  // address channel
  logic ar_push;
  logic ar_push_ready;
  logic [ArW-1:0] ar_push_data;
  logic [ArW-1:0] ar_pop_data;
  // fill levels of the FIFOs are not needed, ready tells all
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] link_count;
  logic [2:0] flush_count;
  logic [1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // the SQ pipeline may decide a read while the one before it is being pushed
  localparam int unsigned ArDepth = 4;
  logic [$clog2(ArDepth + 1)-1:0] ar_count;

  assign ar_push = rd_req_valid_i;
  assign ar_push_data = {rd_req_i.qp[DescIdW-1:0], rd_req_i.addr, 8'(2 * 32'(rd_req_i.count) - 1)};

  lug_fifo #(
      .Depth(ArDepth),
      .Width(ArW)
  ) u_ar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push_data),
      .pop_valid_o (m_axi_arvalid_o),
      .pop_ready_i (m_axi_arready_i),
      .pop_data_o  (ar_pop_data),
      .count_o     (ar_count)
  );

  assign {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o} = ar_pop_data;
  assign m_axi_arsize_o = DescSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = DescCache;
  assign m_axi_arprot_o = '0;

  // tags, a ring of slots per AXI ID; reads of one QP share an ID and return in order
  tag_t tag_q[NumRdIds][RdSlots];
  logic [NumRdIds-1:0][RdSlotW-1:0] alloc_ptr_q;
  logic [NumRdIds-1:0][RdSlotW-1:0] ret_ptr_q;
  logic [NumRdIds-1:0][RdCountW-1:0] used_q;
  logic [NumRdIds-1:0][WqeIdxW-1:0] wqe_q;
  logic [NumRdIds-1:0] second_beat_q;
  half_t half_q[NumRdIds];
  logic [DescIdW-1:0] req_id;

  assign req_id = rd_req_i.qp[DescIdW-1:0];

  for (genvar id = 0; id < NumRdIds; id++) begin : g_free
    assign rd_free_o[id] = 32'(used_q[id]) < RdSlots && 32'(ar_count) + 2 <= ArDepth;
  end

  // read data
  logic [DescIdW-1:0] rid;
  // the flush tag of a read is used only by the drain query
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t tag;
  /* verilator lint_on UNUSEDSIGNAL */
  half_t half;
  // reserved fields and flags of a WQE are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wqe_t wqe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat;
  logic wqe_done;
  logic read_done;
  logic wqe_error;
  logic malformed;
  logic outputs_ready;
  logic link_push_ready;
  logic flush_push_ready;
  logic err_push_ready;

  assign rid = m_axi_rid_i;
  assign tag = tag_q[rid][ret_ptr_q[rid]];
  assign half = half_q[rid];

  // a start or marker from the QP control takes its FIFO for a cycle
  assign outputs_ready = link_push_ready && flush_push_ready && err_push_ready && stat_ready_i &&
      !start_valid_i && !marker_valid_i;
  assign m_axi_rready_o = outputs_ready;
  assign beat = m_axi_rvalid_i && m_axi_rready_o;
  assign wqe_done = beat && second_beat_q[rid];
  assign read_done = wqe_done && 32'(wqe_q[rid]) == 32'(tag.count) - 1;

  always_comb begin
    wqe = '0;
    wqe.opcode = half.opcode;
    wqe.wr_id = half.wr_id;
    wqe.local_addr = half.local_addr;
    wqe.length = half.length;
    {wqe.resv160, wqe.imm_data, wqe.rkey, wqe.remote_va[63:32]} = m_axi_rdata_i;
    wqe.remote_va[31:0] = half.remote_va_low;
  end

  assign wqe_error = half.error || m_axi_rresp_i[1];
  assign malformed = !(wqe.opcode inside {WqeWrite, WqeWriteImm}) || wqe.length[31];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      ret_ptr_q <= '0;
      used_q <= '0;
      wqe_q <= '0;
      second_beat_q <= '0;
    end else begin
      for (int id = 0; id < NumRdIds; id++) begin
        logic alloc;
        logic release_tag;
        alloc = rd_req_valid_i && req_id == DescIdW'(id);
        release_tag = read_done && rid == DescIdW'(id);
        if (alloc) begin
          alloc_ptr_q[id] <= alloc_ptr_q[id] + 1'b1;
        end
        if (release_tag) begin
          ret_ptr_q[id] <= ret_ptr_q[id] + 1'b1;
        end
        if (alloc && !release_tag) begin
          used_q[id] <= used_q[id] + 1'b1;
        end else if (release_tag && !alloc) begin
          used_q[id] <= used_q[id] - 1'b1;
        end
      end
      if (beat) begin
        second_beat_q[rid] <= !second_beat_q[rid];
      end
      if (wqe_done) begin
        wqe_q[rid] <= read_done ? '0 : wqe_q[rid] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_valid_i) begin
      tag_q[req_id][alloc_ptr_q[req_id]] <= '{
          qp: rd_req_i.qp,
          sq_idx: rd_req_i.sq_idx,
          count: rd_req_i.count,
          flush: rd_req_i.flush,
          flush_tag: flush_tag_i,
          first: rd_req_i.first,
          status: rd_req_i.status
      };
    end
    if (beat && !second_beat_q[rid]) begin
      half_q[rid] <= '{
          error: m_axi_rresp_i[1],
          opcode: wqe_op_e'(m_axi_rdata_i[7:0]),
          wr_id: m_axi_rdata_i[95:32],
          local_addr: m_axi_rdata_i[159:96],
          length: m_axi_rdata_i[223:192],
          remote_va_low: m_axi_rdata_i[255:224]
      };
    end
  end

  // completed WQE
  logic [SqIdxW-1:0] wqe_idx;
  logic wqe_first;
  link_req_t wqe_link;
  cq_job_t wqe_job;
  logic normal_done;
  logic flush_done;

  assign wqe_idx = tag.sq_idx + SqIdxW'(wqe_q[rid]);
  assign wqe_first = tag.first && wqe_q[rid] == '0;
  assign normal_done = wqe_done && !tag.flush;
  assign flush_done = wqe_done && tag.flush;

  always_comb begin
    wqe_link = '0;
    wqe_link.kind = (wqe_error || malformed) ? LinkHalt : LinkWqe;
    wqe_link.qp = tag.qp;
    wqe_link.sq_idx = wqe_idx;
    wqe_link.body.local_addr = wqe.local_addr;
    wqe_link.body.remote_va = wqe.remote_va;
    wqe_link.body.rkey = wqe.rkey;
    wqe_link.body.len = wqe.length;
    wqe_link.body.imm = wqe.opcode == WqeWriteImm;
    wqe_link.body.imm_data = wqe.imm_data;
    wqe_link.side.wr_id = wqe.wr_id;
    wqe_link.side.len = wqe.length;
    wqe_link.side.imm = wqe.opcode == WqeWriteImm;
  end

  // a flush WQE whose read failed keeps its place with a zero work request ID
  always_comb begin
    wqe_job = '0;
    wqe_job.kind = JobCqe;
    wqe_job.qp = tag.qp;
    wqe_job.cqe_kind = (!wqe_error && wqe.opcode == WqeWriteImm) ? CqeReqWriteImm : CqeReqWrite;
    wqe_job.status = wqe_first ? tag.status : (wqe_error ? CqeStatusLocalRead : CqeStatusFlush);
    wqe_job.sq_idx = wqe_idx;
    wqe_job.wr_id = wqe_error ? '0 : wqe.wr_id;
    wqe_job.byte_len = wqe_error ? '0 : wqe.length;
  end

  // list FIFO
  logic link_push;
  link_req_t link_push_data;
  logic [LinkW-1:0] link_pop_data;

  assign link_push = normal_done || start_valid_i;
  assign link_push_data = start_valid_i ? start_i : wqe_link;
  assign start_ready_o = link_push_ready;

  lug_fifo #(
      .Depth(4),
      .Width(LinkW)
  ) u_link (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(link_push),
      .push_ready_o(link_push_ready),
      .push_data_i (link_push_data),
      .pop_valid_o (link_valid_o),
      .pop_ready_i (link_ready_i),
      .pop_data_o  (link_pop_data),
      .count_o     (link_count)
  );

  assign link_o = link_req_t'(link_pop_data);

  // flush completion FIFO
  logic flush_push;
  cq_job_t flush_push_data;
  logic [JobW-1:0] flush_pop_data;

  assign flush_push = flush_done || marker_valid_i;
  assign flush_push_data = marker_valid_i ? marker_i : wqe_job;
  assign marker_ready_o = flush_push_ready;

  lug_fifo #(
      .Depth(4),
      .Width(JobW)
  ) u_flush (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(flush_push),
      .push_ready_o(flush_push_ready),
      .push_data_i (flush_push_data),
      .pop_valid_o (flush_valid_o),
      .pop_ready_i (flush_ready_i),
      .pop_data_o  (flush_pop_data),
      .count_o     (flush_count)
  );

  assign flush_o = cq_job_t'(flush_pop_data);

  // error requests
  logic err_push;
  err_req_t err_push_data;
  logic [ErrW-1:0] err_pop_data;

  assign err_push = normal_done && (wqe_error || malformed);
  assign err_push_data = '{qp: tag.qp, code: wqe_error ? ErrWqeRead : ErrLocalWqe};

  lug_fifo #(
      .Depth(2),
      .Width(ErrW)
  ) u_err (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(err_push),
      .push_ready_o(err_push_ready),
      .push_data_i (err_push_data),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_data_o  (err_pop_data),
      .count_o     (err_count)
  );

  assign err_o = err_req_t'(err_pop_data);

  assign stat_valid_o = normal_done;
  assign stat_qp_o = tag.qp;
  assign malformed_o = normal_done && !wqe_error && malformed;
  assign read_error_o = normal_done && wqe_error;

  // drain queries over every outstanding tag
  always_comb begin
    qp_busy_o = 1'b0;
    flush_busy_o = '0;
    for (int id = 0; id < NumRdIds; id++) begin
      for (int slot = 0; slot < RdSlots; slot++) begin
        logic [RdSlotW-1:0] age;
        age = RdSlotW'(slot) - ret_ptr_q[id];
        if (32'(age) < 32'(used_q[id])) begin
          if (!tag_q[id][slot].flush && tag_q[id][slot].qp == busy_qp_i) qp_busy_o = 1'b1;
          if (tag_q[id][slot].flush) flush_busy_o[tag_q[id][slot].flush_tag] = 1'b1;
        end
      end
    end
  end

  `LUG_ASSERT(alloc_has_slot, !rd_req_valid_i || 32'(used_q[req_id]) < RdSlots)
  `LUG_ASSERT(ar_has_room, !ar_push || ar_push_ready)
  `LUG_ASSERT(data_has_tag, !m_axi_rvalid_i || used_q[rid] != '0)
  `LUG_ASSERT(
      last_matches,
      !beat || m_axi_rlast_i == (second_beat_q[rid] && 32'(wqe_q[rid]) == 32'(tag.count) - 1))
  `LUG_ASSERT_HANDSHAKE(ar_hold, m_axi_arvalid_o, m_axi_arready_i, ar_pop_data)
  `LUG_ASSERT_HANDSHAKE(link_hold, link_valid_o, link_ready_i, link_o)
  `LUG_ASSERT_HANDSHAKE(flush_hold, flush_valid_o, flush_ready_i, flush_o)
  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)
  `LUG_ASSERT_KNOWN(rready_known, m_axi_rready_o)

endmodule
