`include "lug_assert.svh"

module lug_work_cfg
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // configuration bus
    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    // the control interface has already chosen the unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_req_t cfg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    // reset or flush job of the requested QP
    output logic [QpW-1:0] req_qp_o,
    input  logic           req_qp_busy_i,

    // row selected for every table
    output logic [        QpW-1:0] qp_o,
    output logic [TableIndexW-1:0] cq_index_o,
    input  logic [      NumQp-1:0] live_i,

    // SQ table
    output logic                  sq_valid_o,
    input  logic                  sq_ready_i,
    output logic                  sq_write_o,
    output logic    [SqBaseW-1:0] sq_base_o,
    output logic    [        3:0] sq_log2_o,
    input  logic                  sq_done_i,
    // the stored error code is not in TblSqCtx
    /* verilator lint_off UNUSEDSIGNAL */
    input  sq_row_t               sq_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  sq_queued_i,

    // list tables, read only
    output logic      link_valid_o,
    input  logic      link_ready_i,
    input  logic      link_done_i,
    // a table read returns a subset of each row
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_row_t link_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      cpl_valid_o,
    input  logic      cpl_ready_i,
    input  logic      cpl_done_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cpl_row_t  cpl_row_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // CQ contexts and the QP to CQ map
    output logic    cq_valid_o,
    input  logic    cq_ready_i,
    output cq_cfg_e cq_op_o,
    output cq_row_t cq_write_row_o,
    output cq_map_t cq_write_map_o,
    input  logic    cq_done_i,
    input  cq_row_t cq_row_i,
    input  logic    cq_present_i,
    input  cq_map_t cq_map_i,

    // statistics
    input  logic                      fetch_valid_i,
    output logic                      fetch_ready_o,
    input  logic      [      QpW-1:0] fetch_qp_i,
    input  logic                      cpl_stat_valid_i,
    input  stat_cpl_t                 cpl_stat_i,
    output logic                      cpl_room_o,
    input  logic                      init_valid_i,
    output logic                      init_ready_o,
    input  logic      [      QpW-1:0] init_qp_i,
    input  logic      [NumTotals-1:0] total_inc_i,
    input  logic      [MsgCountW-1:0] credit_i
);

  // per-QP counters and unit totals, read through the router
  logic stats_valid;
  logic stats_ready;
  logic stats_done;
  logic [31:0] stats_fetched;
  logic [31:0] stats_cqes;
  logic [15:0] stats_errors;
  logic [NumTotals-1:0][31:0] totals;

  lug_work_stats u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_valid_i(fetch_valid_i),
      .fetch_ready_o(fetch_ready_o),
      .fetch_qp_i   (fetch_qp_i),
      .cpl_valid_i  (cpl_stat_valid_i),
      .cpl_i        (cpl_stat_i),
      .cpl_room_o   (cpl_room_o),
      .init_valid_i (init_valid_i),
      .init_ready_o (init_ready_o),
      .init_qp_i    (init_qp_i),
      .cfg_valid_i  (stats_valid),
      .cfg_ready_o  (stats_ready),
      .cfg_qp_i     (qp_o),
      .cfg_done_o   (stats_done),
      .cfg_fetched_o(stats_fetched),
      .cfg_cqes_o   (stats_cqes),
      .cfg_errors_o (stats_errors),
      .total_inc_i  (total_inc_i),
      .totals_o     (totals)
  );

  // configuration requests, one at a time
  typedef enum logic [2:0] {
    CfgNone   = 3'd0,
    CfgQpc    = 3'd1,
    CfgSqCtx  = 3'd2,
    CfgCqCtx  = 3'd3,
    CfgStats  = 3'd4,
    CfgTotals = 3'd5
  } cfg_kind_e;

  logic cfg_busy_q;
  logic cfg_write_q;
  logic [TableIndexW-1:0] cfg_index_q;
  logic [CfgRowW-1:0] cfg_wdata_q;
  cfg_kind_e cfg_kind_q;
  logic cfg_err_q;
  logic [4:0] cfg_issue_q;
  logic [4:0] cfg_wait_q;
  logic cfg_accept;
  cfg_kind_e cfg_kind;
  logic cfg_bad;
  // the unit keeps the SQ and CQ fields of a QP context
  /* verilator lint_off UNUSEDSIGNAL */
  qpc_t cfg_qpc;
  /* verilator lint_on UNUSEDSIGNAL */
  qpc_t cfg_qpc_q;
  logic [CfgRowW-1:0] cfg_rdata_q;

  localparam int unsigned CfgSq = 0;
  localparam int unsigned CfgList = 1;
  localparam int unsigned CfgCq = 2;
  localparam int unsigned CfgStat = 3;
  localparam int unsigned CfgCpl = 4;

  logic cfg_ready_q;
  logic cfg_held;
  cq_row_t cq_cfg_row;

  // Ready is a register, raised in the cycle after a request appears. A
  // TblQpc write keeps it low while a reset or flush job of its QP is queued
  // or running, so that the job sees the old context.
  assign req_qp_o = QpW'(cfg_req_i.index);
  assign cfg_held = cfg_req_i.write && cfg_req_i.table_id == TblQpc &&
      32'(cfg_req_i.index) < NumQp && req_qp_busy_i;
  assign cfg_req_ready_o = cfg_ready_q;
  assign cfg_accept = cfg_req_valid_i && cfg_req_ready_o;
  assign cq_cfg_row = cq_row_i;
  assign cfg_qpc = qpc_t'(cfg_wdata_q[$bits(qpc_t)-1:0]);
  assign qp_o = QpW'(cfg_index_q);
  assign sq_write_o = cfg_write_q;
  assign sq_base_o = cfg_qpc.sq_base[AxiAddrW-1:6];
  assign sq_log2_o = cfg_qpc.sq_log2;
  assign cq_index_o = cfg_index_q;

  always_comb begin
    cfg_kind = CfgNone;
    cfg_bad  = 1'b0;
    case (cfg_req_i.table_id)
      TblQpc: begin
        cfg_kind = CfgQpc;
        cfg_bad  = 32'(cfg_req_i.index) >= NumQp;
      end
      TblSqCtx: begin
        cfg_kind = CfgSqCtx;
        cfg_bad  = cfg_req_i.write || 32'(cfg_req_i.index) >= NumQp;
      end
      TblCqCtx: begin
        cfg_kind = CfgCqCtx;
        cfg_bad  = 32'(cfg_req_i.index) >= NumCq;
      end
      TblStats: begin
        cfg_kind = cfg_req_i.index == StatsTotalRow ? CfgTotals : CfgStats;
        cfg_bad  = cfg_req_i.write || (cfg_kind == CfgStats && 32'(cfg_req_i.index) >= NumQp);
      end
      default: cfg_bad = 1'b1;
    endcase
  end

  assign sq_valid_o   = cfg_issue_q[CfgSq];
  assign link_valid_o = cfg_issue_q[CfgList];
  assign cpl_valid_o  = cfg_issue_q[CfgCpl];
  assign cq_valid_o   = cfg_issue_q[CfgCq];
  assign stats_valid  = cfg_issue_q[CfgStat];

  always_comb begin
    cq_op_o = cfg_write_q ? CqCfgWrite : CqCfgRead;
    if (cfg_kind_q == CfgQpc) begin
      cq_op_o = cfg_write_q ? CqMapWrite : CqMapRead;
    end
    cq_write_row_o = '0;
    cq_write_row_o.base = cfg_wdata_q[AxiAddrW-1:5];
    cq_write_row_o.log2 = cfg_wdata_q[67:64];
    cq_write_row_o.enable = cfg_wdata_q[72];
    cq_write_map_o = '{
        req_valid: 32'(cfg_qpc.req_cq) < NumCq,
        req_cq: CqW'(cfg_qpc.req_cq),
        resp_valid: 32'(cfg_qpc.resp_cq) < NumCq,
        resp_cq: CqW'(cfg_qpc.resp_cq)
    };
  end

  logic [4:0] cfg_done;

  assign cfg_done = {cpl_done_i, stats_done, cq_done_i, link_done_i, sq_done_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_busy_q <= 1'b0;
      cfg_ready_q <= 1'b0;
      cfg_kind_q <= CfgNone;
      cfg_err_q <= 1'b0;
      cfg_issue_q <= '0;
      cfg_wait_q <= '0;
      cfg_rsp_valid_o <= 1'b0;
    end else begin
      cfg_rsp_valid_o <= 1'b0;
      cfg_ready_q <= !cfg_busy_q && !cfg_accept && cfg_req_valid_i && !cfg_held;
      cfg_issue_q <= cfg_issue_q &
          ~{cpl_ready_i, stats_ready, cq_ready_i, link_ready_i, sq_ready_i};
      cfg_wait_q <= cfg_wait_q & ~cfg_done;
      if (cfg_accept) begin
        logic [4:0] targets;
        targets = '0;
        if (!cfg_bad) begin
          case (cfg_kind)
            CfgQpc:   targets = (1 << CfgSq) | (1 << CfgCq);
            CfgSqCtx: targets = (1 << CfgSq) | (1 << CfgList) | (1 << CfgCpl);
            CfgCqCtx: targets = 1 << CfgCq;
            CfgStats: targets = 1 << CfgStat;
            default:  targets = '0;
          endcase
        end
        cfg_busy_q  <= 1'b1;
        cfg_kind_q  <= cfg_kind;
        cfg_err_q   <= cfg_bad;
        cfg_issue_q <= targets;
        cfg_wait_q  <= targets;
      end else if (cfg_busy_q && cfg_wait_q == '0 && cfg_issue_q == '0) begin
        cfg_busy_q <= 1'b0;
        cfg_rsp_valid_o <= 1'b1;
        if (cfg_kind_q == CfgQpc && cfg_write_q &&
            !(cq_write_map_o.req_valid && cq_write_map_o.resp_valid)) begin
          cfg_err_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_accept) begin
      cfg_write_q <= cfg_req_i.write;
      cfg_index_q <= TableIndexW'(cfg_req_i.index);
      cfg_wdata_q <= cfg_req_i.wdata;
      cfg_rdata_q <= '0;
      cfg_qpc_q   <= '0;
    end else begin
      if (sq_done_i) begin
        if (cfg_kind_q == CfgSqCtx) begin
          cfg_rdata_q[15:0] <= sq_row_i.producer;
          cfg_rdata_q[31:16] <= sq_row_i.fetch;
          cfg_rdata_q[48] <= sq_row_i.stop;
          cfg_rdata_q[49] <= sq_queued_i;
          cfg_rdata_q[53] <= live_i[qp_o];
        end else begin
          cfg_qpc_q.sq_base <= {sq_row_i.base, 6'b0};
          cfg_qpc_q.sq_log2 <= sq_row_i.log2;
        end
      end
      if (link_done_i) begin
        cfg_rdata_q[50] <= link_row_i.gate;
        cfg_rdata_q[51] <= link_row_i.halt;
        cfg_rdata_q[52] <= link_row_i.flushed;
        cfg_rdata_q[54] <= link_row_i.epoch;
        cfg_rdata_q[160+:MsgW] <= link_row_i.tail;
      end
      if (cpl_done_i) begin
        cfg_rdata_q[47:32] <= cpl_row_i.cpl_idx;
        cfg_rdata_q[55] <= cpl_row_i.held_valid;
        cfg_rdata_q[224+:MsgW] <= cpl_row_i.held;
        cfg_rdata_q[96+:MsgCountW] <= cpl_row_i.done;
        cfg_rdata_q[128+:MsgW] <= cpl_row_i.head;
        cfg_rdata_q[192+:PsnW] <= cpl_row_i.placed;
      end
      // messages in the list: those not yet committed plus those committed
      // and not completed, answered by the two sides in either order
      if (link_done_i || cpl_done_i) begin
        cfg_rdata_q[64+:MsgCountW] <= cfg_rdata_q[64+:MsgCountW] +
            (link_done_i ? link_row_i.open_count : '0) +
            (cpl_done_i ? cpl_row_i.done : '0);
      end
      if (cq_done_i) begin
        if (cfg_kind_q == CfgQpc) begin
          cfg_qpc_q.req_cq  <= cq_map_i.req_valid ? 16'(cq_map_i.req_cq) : 16'hFFFF;
          cfg_qpc_q.resp_cq <= cq_map_i.resp_valid ? 16'(cq_map_i.resp_cq) : 16'hFFFF;
        end else begin
          cfg_rdata_q[63:0] <= {cq_cfg_row.base, 5'b0};
          cfg_rdata_q[67:64] <= cq_cfg_row.log2;
          cfg_rdata_q[72] <= cq_cfg_row.enable;
          cfg_rdata_q[111:96] <= cq_cfg_row.producer;
          cfg_rdata_q[127:112] <= cq_cfg_row.consumer;
          cfg_rdata_q[128] <= cq_cfg_row.phase;
          cfg_rdata_q[129] <= cq_cfg_row.error;
          cfg_rdata_q[130] <= cq_present_i;
        end
      end
      if (stats_done) begin
        cfg_rdata_q[31:0]  <= stats_fetched;
        cfg_rdata_q[63:32] <= stats_cqes;
        cfg_rdata_q[79:64] <= stats_errors;
      end
      if (cfg_busy_q && cfg_kind_q == CfgTotals) begin
        for (int index = 0; index < NumTotals; index++) begin
          cfg_rdata_q[32*index+:32] <= totals[index];
        end
        cfg_rdata_q[32*NumTotals+:32] <= 32'(credit_i);
      end
    end
  end

  always_comb begin
    cfg_rsp_o.err   = cfg_err_q;
    cfg_rsp_o.rdata = cfg_rdata_q;
    if (cfg_kind_q == CfgQpc) begin
      cfg_rsp_o.rdata = CfgRowW'(cfg_qpc_q);
    end
    if (cfg_write_q) begin
      cfg_rsp_o.rdata = '0;
    end
  end

  `LUG_ASSERT(cfg_done_expected, (cfg_done & ~cfg_wait_q) == '0)
  `LUG_ASSERT(qpc_write_not_held, cfg_accept |-> !cfg_held)
  `LUG_ASSERT_KNOWN(outputs_known, {cfg_req_ready_o, cfg_rsp_valid_o})

endmodule
