`include "lug_assert.svh"

module lug_work_cq
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic [QpnW-1:0] qpn_base_i,

    // completion jobs
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  cq_job_t   req_i,
    input  logic      flush_valid_i,
    output logic      flush_ready_o,
    input  cq_job_t   flush_i,
    input  logic      resp_valid_i,
    output logic      resp_ready_o,
    input  resp_cpl_t resp_i,
    output logic      fence_done_o,

    // consumer doorbells
    input  logic   db_valid_i,
    output logic   db_ready_o,
    input  cq_db_t db_i,

    // configuration
    input  logic                      cfg_valid_i,
    output logic                      cfg_ready_o,
    input  cq_cfg_e                   cfg_op_i,
    input  logic    [TableIndexW-1:0] cfg_index_i,
    input  cq_row_t                   cfg_row_i,
    input  cq_map_t                   cfg_map_i,
    output logic                      cfg_done_o,
    output cq_row_t                   cfg_row_o,
    output logic                      cfg_present_o,
    output cq_map_t                   cfg_map_o,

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
    input  logic [            1:0] m_axi_bresp_i,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,

    // events and error requests
    output logic     evt_valid_o,
    input  logic     evt_ready_i,
    output evt_t     evt_o,
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o,

    // statistics
    input  logic      stat_room_i,
    output logic      stat_valid_o,
    output stat_cpl_t stat_o,
    output logic      cqe_req_o,
    output logic      cqe_resp_o,
    output logic      cqe_error_o,
    output logic      cqe_dropped_o,
    output logic      cq_error_o,
    output logic      write_error_o
);

  localparam int unsigned RowW = $bits(cq_row_t);
  localparam int unsigned MapW = $bits(cq_map_t);
  localparam int unsigned RespW = $bits(resp_cpl_t);
  localparam int unsigned DbW = $bits(cq_db_t);
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned CfgPatience = 8;

  typedef enum logic [2:0] {
    OpJob      = 3'd0,
    OpDoorbell = 3'd1,
    OpCfgWrite = 3'd2,
    OpCfgRead  = 3'd3,
    OpMapRead  = 3'd4
  } op_e;

  // inputs
  logic resp_valid;
  logic resp_pop;
  logic [RespW-1:0] resp_data;
  // the WriteIMM message number is not part of a CQE
  /* verilator lint_off UNUSEDSIGNAL */
  resp_cpl_t resp;
  logic [2:0] resp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic db_valid;
  logic db_pop;
  logic [DbW-1:0] db_data;
  cq_db_t db;

  // the delivery layer holds its placed-through PSN until this FIFO takes a record
  lug_fifo #(
      .Depth(4),
      .Width(RespW)
  ) u_resp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(resp_valid_i),
      .push_ready_o(resp_ready_o),
      .push_data_i (resp_i),
      .pop_valid_o (resp_valid),
      .pop_ready_i (resp_pop),
      .pop_data_o  (resp_data),
      .count_o     (resp_count)
  );

  assign resp = resp_cpl_t'(resp_data);

  lug_skid #(
      .Width(DbW)
  ) u_db_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (db_valid_i),
      .in_ready_o (db_ready_o),
      .in_data_i  (db_i),
      .out_valid_o(db_valid),
      .out_ready_i(db_pop),
      .out_data_o (db_data)
  );

  assign db = cq_db_t'(db_data);

  // error FIFO, and the fill of the write side's FIFOs
  logic [OutCountW-1:0] write_count;
  logic [OutCountW-1:0] evt_count;
  logic err_push;
  err_req_t err_push_data;
  logic err_push_ready;
  logic [OutCountW-1:0] err_count;
  logic [$bits(err_req_t)-1:0] err_pop_data;

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(err_req_t))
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

  // stage A: select, one operation per cycle
  logic b_valid_q;
  logic b_hold;
  logic a_go;
  logic room;
  logic [2:0] src_want;
  logic [2:0] src_grant;
  logic [1:0] src_idx;
  logic src_any;
  logic rr_advance;
  logic cfg_go;
  logic [3:0] cfg_age_q;
  logic start;
  op_e start_op;
  cq_job_t start_job;
  logic [TableIndexW-1:0] start_index;
  cq_job_t resp_job;
  cq_job_t chosen_job;

  // room for the operations still ahead of this one, each of which may push
  // once into every output FIFO
  assign room = 32'(write_count) + 4 <= OutDepth && 32'(evt_count) + 3 <= OutDepth &&
      32'(err_count) + 3 <= OutDepth && stat_room_i;
  assign a_go = !b_hold;

  assign src_want = {resp_valid && room, flush_valid_i && room, req_valid_i && room};
  assign cfg_go = cfg_age_q == 4'(CfgPatience) || (src_want == '0 && !db_valid);
  assign cfg_ready_o = a_go && cfg_go;

  always_comb begin
    resp_job = '0;
    resp_job.kind = JobCqe;
    resp_job.resp = 1'b1;
    resp_job.qp = resp.qp;
    resp_job.cqe_kind = CqeRespImm;
    resp_job.status = resp.status;
    resp_job.byte_len = resp.byte_len;
    resp_job.imm_data = resp.imm_data;
  end

  lug_rr_arb #(
      .N(3)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_want),
      .advance_i  (rr_advance),
      .gnt_o      (src_grant),
      .gnt_idx_o  (src_idx),
      .gnt_valid_o(src_any)
  );

  always_comb begin
    case (src_idx)
      2'd0: chosen_job = req_i;
      2'd1: chosen_job = flush_i;
      default: chosen_job = resp_job;
    endcase
  end

  always_comb begin
    start = 1'b0;
    start_op = OpJob;
    start_job = '0;
    start_index = TableIndexW'(chosen_job.qp);
    rr_advance = 1'b0;
    req_ready_o = 1'b0;
    flush_ready_o = 1'b0;
    resp_pop = 1'b0;
    db_pop = 1'b0;
    fence_done_o = 1'b0;
    if (a_go) begin
      if (cfg_valid_i && cfg_go) begin
        start = cfg_op_i != CqMapWrite;
        start_index = cfg_index_i;
        case (cfg_op_i)
          CqCfgWrite: start_op = OpCfgWrite;
          CqCfgRead: start_op = OpCfgRead;
          default: start_op = OpMapRead;
        endcase
      end else if (db_valid && room) begin
        start = 1'b1;
        start_op = OpDoorbell;
        start_index = TableIndexW'(db.cq);
        db_pop = 1'b1;
      end else if (src_any) begin
        rr_advance = 1'b1;
        start_job = chosen_job;
        req_ready_o = src_grant[0];
        flush_ready_o = src_grant[1];
        resp_pop = src_grant[2];
        // a fence only marks that earlier requester jobs are in the pipeline
        fence_done_o = chosen_job.kind == JobFence;
        start = chosen_job.kind != JobFence;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_age_q <= '0;
    end else if (!cfg_valid_i || cfg_ready_o) begin
      cfg_age_q <= '0;
    end else if (cfg_age_q != 4'(CfgPatience)) begin
      cfg_age_q <= cfg_age_q + 1'b1;
    end
  end

  // QP to CQ map, read in stage A
  logic map_we;
  logic [MapW-1:0] map_rdata;
  cq_map_t map;

  assign map_we = a_go && cfg_valid_i && cfg_go && cfg_op_i == CqMapWrite;

  lug_ram_sp #(
      .Depth(NumQp),
      .Width(MapW)
  ) u_map (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (map_we || (start && start_op inside {OpJob, OpMapRead})),
      .we_i   (map_we),
      .addr_i (QpW'(start_index)),
      .wdata_i(cfg_map_i),
      .rdata_o(map_rdata)
  );

  assign map = cq_map_t'(map_rdata);

  logic c_valid_q;
  op_e c_op_q;
  logic [CqW-1:0] c_cq_q;

  // stage B, held for a cycle when its CQ's bank has no room for a write-back
  op_e b_op_q;
  cq_job_t b_job_q;
  logic [CqW-1:0] b_index_q;
  logic [CqIdxW-1:0] b_consumer_q;
  logic b_map_write_q;
  logic [CqW-1:0] b_cq;
  logic b_present;
  logic b_read;
  logic [NumCq-1:0] cq_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_map_write_q <= 1'b0;
    end else begin
      b_valid_q <= start || b_hold;
      b_map_write_q <= map_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      b_op_q <= start_op;
      b_job_q <= start_job;
      b_index_q <= CqW'(start_index);
      b_consumer_q <= db.consumer;
    end
  end

  always_comb begin
    b_cq = CqW'(b_index_q);
    b_present = 1'b1;
    if (b_op_q == OpJob) begin
      b_cq = b_job_q.resp ? map.resp_cq : map.req_cq;
      b_present = b_job_q.resp ? map.resp_valid : map.req_valid;
    end
    // a context write just ahead in stage C counts as configured
    b_present = b_present && (b_op_q == OpCfgWrite || cq_valid_q[b_cq] ||
                              (c_valid_q && c_op_q == OpCfgWrite && c_cq_q == b_cq));
    b_read = b_valid_q && ((b_op_q == OpJob && b_job_q.kind == JobCqe) ||
                           b_op_q inside {OpDoorbell, OpCfgRead});
  end

  // CQ rows: read in stage B, written back from stage C
  cq_job_t c_job_q;
  logic c_present_q;
  logic [CqIdxW-1:0] c_consumer_q;
  logic c_write;
  cq_row_t c_row;
  cq_row_t c_new_row;
  logic [RowW-1:0] cq_rdata;

  logic cq_ok;

  lug_work_rmw #(
      .Depth(NumCq),
      .Width(RowW)
  ) u_cq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_addr_i    (b_cq),
      .rd_ok_o      (cq_ok),
      .rd_i         (b_read && cq_ok),
      .rdata_o      (cq_rdata),
      .wr_may_i     (c_valid_q),
      .wr_may_addr_i(c_cq_q),
      .wr_i         (c_write),
      .wr_addr_i    (c_cq_q),
      .wr_data_i    (c_new_row)
  );

  assign b_hold = b_read && !cq_ok;

  assign c_row  = cq_row_t'(cq_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q && !b_hold && b_op_q != OpMapRead;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q && !b_hold) begin
      c_op_q <= b_op_q;
      c_job_q <= b_job_q;
      c_cq_q <= b_cq;
      c_present_q <= b_present;
      c_consumer_q <= b_consumer_q;
    end
  end

  // stage C: ring state
  logic [CqIdxW-1:0] mask;
  logic [CqIdxW-1:0] next;
  logic full;
  logic c_written;
  logic c_dropped;
  logic c_new_error;
  logic d_push;

  assign mask = ring_mask(c_row.log2);
  assign next = (c_row.producer + 1'b1) & mask;
  assign full = next == c_row.consumer;

  always_comb begin
    c_new_row = c_row;
    c_write = 1'b0;
    c_written = 1'b0;
    c_dropped = 1'b0;
    c_new_error = 1'b0;
    if (c_valid_q) begin
      case (c_op_q)
        OpJob: begin
          if (c_job_q.kind == JobCqe) begin
            if (!c_present_q) begin
              c_dropped = 1'b1;
            end else if (!c_row.enable || c_row.error || full) begin
              c_dropped = 1'b1;
              c_new_error = !c_row.error;
              c_new_row.error = 1'b1;
              c_write = !c_row.error;
            end else begin
              c_written = 1'b1;
              c_write = 1'b1;
              c_new_row.producer = next;
              if (next == '0) begin
                c_new_row.phase = !c_row.phase;
              end
            end
          end
        end
        OpDoorbell: begin
          c_write = c_present_q;
          c_new_row.consumer = c_consumer_q & mask;
        end
        OpCfgWrite: begin
          c_write = 1'b1;
          c_new_row = cfg_row_i;
          c_new_row.error = 1'b0;
          c_new_row.phase = 1'b1;
          c_new_row.producer = '0;
          c_new_row.consumer = '0;
        end
        default: begin
        end
      endcase
    end
  end

  // a dropped CQE puts its QP in error, unless it is a flush CQE of a QP already in error
  assign err_push = c_dropped && (c_job_q.resp || c_job_q.status == CqeStatusOk);
  assign err_push_data = '{qp: c_job_q.qp, code: ErrCqOverflow};

  assign stat_valid_o = c_written || err_push;
  assign stat_o = '{qp: c_job_q.qp, cqe: c_written, err: err_push};
  assign cqe_req_o = c_written && !c_job_q.resp && c_job_q.status == CqeStatusOk;
  assign cqe_resp_o = c_written && c_job_q.resp;
  assign cqe_error_o = c_written && !c_job_q.resp && c_job_q.status != CqeStatusOk;
  assign cqe_dropped_o = c_dropped;
  assign cq_error_o = c_new_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_valid_q <= '0;
    end else if (c_valid_q && c_op_q == OpCfgWrite) begin
      cq_valid_q[c_cq_q] <= 1'b1;
    end
  end

  // configuration answers
  assign cfg_done_o = (c_valid_q && c_op_q inside {OpCfgWrite, OpCfgRead}) ||
      (b_valid_q && b_op_q == OpMapRead) || b_map_write_q;
  assign cfg_row_o = c_row;
  assign cfg_present_o = cq_valid_q[c_cq_q];
  assign cfg_map_o = map;

  // stage D and the write issue
  assign d_push = c_written || (c_valid_q && c_op_q == OpJob && c_job_q.kind == JobMarker);

  lug_work_cq_write #(
      .OutDepth(OutDepth)
  ) u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .qpn_base_i(qpn_base_i),
      .push_i(d_push),
      .job_i(c_job_q),
      .base_i(c_row.base),
      .slot_i(c_row.producer),
      .phase_i(c_row.phase),
      .cq_i(c_cq_q),
      .cq_error_i(c_new_error),
      .cq_enable_i(c_row.enable),
      .write_count_o(write_count),
      .evt_count_o(evt_count),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .evt_valid_o(evt_valid_o),
      .evt_ready_i(evt_ready_i),
      .evt_o(evt_o),
      .write_error_o(write_error_o)
  );

  `LUG_ASSERT(err_has_room, !err_push || err_push_ready)
  `LUG_COVER(job_behind_job,
             b_valid_q && c_valid_q && b_op_q == OpJob && c_op_q == OpJob && b_cq == c_cq_q)
  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)
  `LUG_COVER(overflow, c_new_error && c_row.enable)
  `LUG_COVER(phase_flip, c_written && next == '0)

endmodule
