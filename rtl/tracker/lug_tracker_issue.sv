`include "lug_assert.svh"

module lug_tracker_issue
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // external sources, already registered, of which only some fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          cmd_valid_i,
    output logic          cmd_take_o,
    input  tx_cmd_t       cmd_i,
    input  logic          hdr_valid_i,
    output logic          hdr_take_o,
    input  rx_hdr_t       hdr_i,
    input  logic          qp_evt_valid_i,
    output logic          qp_evt_take_o,
    input  qp_state_evt_t qp_evt_i,
    input  logic          cfg_valid_i,
    output logic          cfg_take_o,
    input  cfg_req_t      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // internal sources
    input  logic                recirc_valid_i,
    output logic                recirc_take_o,
    input  op_t                 recirc_op_i,
    input  logic                tag_valid_i,
    output logic                tag_take_o,
    input  logic      [QpW-1:0] tag_qp_i,
    input  logic                decline_valid_i,
    output logic                decline_take_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  retx_t               decline_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                gate_valid_i,
    output logic                gate_take_o,
    input  gate_evt_t           gate_i,
    input  logic                dirty_valid_i,
    output logic                dirty_take_o,
    input  logic      [QpW-1:0] dirty_qp_i,
    input  logic                err_jobs_i,
    input  logic                marker_owed_i,
    input  logic                free_valid_i,
    output logic                free_take_o,
    input  op_t                 free_op_i,
    input  logic                walk_valid_i,
    output logic                walk_take_o,
    input  op_t                 walk_op_i,
    input  logic                exp_valid_i,
    output logic                exp_take_o,
    input  expiry_t             exp_i,
    input  logic                offer_valid_i,
    output logic                offer_take_o,
    input  op_t                 offer_op_i,

    // room in the queues and the operations ahead in E1 and E2
    input logic     [NumQueues-1:0][QueueCountW-1:0] queue_count_i,
    input logic     [NumQueues-1:0][QueueCountW-1:0] queue_depth_i,
    input logic     [NumQueues-1:0]                  e1_queues_i,
    input logic     [NumQueues-1:0]                  e2_queues_i,
    input logic                                      e1_valid_i,
    input op_kind_e                                  e1_kind_i,
    input logic                                      e2_valid_i,
    input op_kind_e                                  e2_kind_i,
    input logic                                      e2_bank_i,
    input logic                                      ift_alloc_valid_i,
    input logic                                      blk_alloc_valid_i,
    input logic     [          2:0]                  job_count_i,

    output logic issue_o,
    output op_t  op_o,
    output logic hdr_other_o
);

  // E0 sources
  typedef enum int unsigned {
    SrcRecirc,
    SrcTag,
    SrcDecline,
    SrcFree,
    SrcWalk,
    SrcCmd,
    SrcHdr,
    SrcExp,
    SrcOffer,
    SrcQpEvt,
    SrcCfg,
    SrcGate,
    SrcDirty,
    NumSrcs
  } src_e;

  localparam int unsigned NumShared = NumSrcs - SrcCmd;

  op_t  [NumSrcs-1:0] src_op;
  logic [NumSrcs-1:0] src_valid;
  logic [NumSrcs-1:0] src_ok;
  logic [NumSrcs-1:0] src_grant;

  // commit copy
  always_comb begin
    cmd_data_t data;
    src_op[SrcCmd] = '0;
    data.last_psn = cmd_i.last_psn;
    data.first = cmd_i.first;
    data.last = cmd_i.last;
    data.imm_msn = cmd_i.imm_msn;
    data.msg = cmd_i.msg;
    data.offset = cmd_i.offset;
    data.len = cmd_i.len;
    data.attempt = cmd_i.attempt;
    data.gen = cmd_i.gen;
    data.new_block = cmd_i.new_block;
    data.line = cmd_i.line;
    data.lap = cmd_i.lap;
    data.ts = cmd_i.ts;
    data.no_path = cmd_i.no_path;
    data.path = cmd_i.path;
    data.ev = cmd_i.ev;
    data.plane = cmd_i.plane;
    unique case (cmd_i.kind)
      CmdData: src_op[SrcCmd].kind = ActCmdData;
      CmdRtx: src_op[SrcCmd].kind = ActCmdRtx;
      CmdRelease: src_op[SrcCmd].kind = ActCmdRelease;
      default: src_op[SrcCmd].kind = ActCmdErr;
    endcase
    src_op[SrcCmd].qp = cmd_i.qp;
    src_op[SrcCmd].psn = cmd_i.psn;
    src_op[SrcCmd].ift_valid = cmd_i.kind == CmdRtx;
    src_op[SrcCmd].ift = cmd_i.ift;
    src_op[SrcCmd].data = OpDataW'(data);
  end

  // SACK and NACK headers, whose NETH and context carry fields for other units
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    neth_t neth;
    nack_data_t nack;
    neth = neth_t'(hdr_i.ext[ExtHdrW-1-:$bits(neth_t)]);
    nack.reason = neth.reason;
    nack.attempt = neth.attempt;
    src_op[SrcHdr] = '0;
    src_op[SrcHdr].qp = hdr_i.qp;
    if (!hdr_i.qp_valid) begin
      src_op[SrcHdr].kind = ActNone;
    end else if (hdr_i.opcode == OpSack) begin
      src_op[SrcHdr].kind = ActSack;
      src_op[SrcHdr].data = hdr_i.ext;
    end else if (hdr_i.opcode == OpNack) begin
      src_op[SrcHdr].kind = ActNackLookup;
      src_op[SrcHdr].psn  = neth.psn;
      src_op[SrcHdr].data = OpDataW'(nack);
    end else begin
      src_op[SrcHdr].kind = ActNone;
    end
  end

  // timer expiries
  always_comb begin
    src_op[SrcExp] = '0;
    src_op[SrcExp].tag = exp_i.tag;
    if (32'(exp_i.node) < IftEntries) begin
      src_op[SrcExp].kind = ActTimerEntry;
      src_op[SrcExp].ift_valid = 1'b1;
      src_op[SrcExp].ift = IftW'(exp_i.node);
      src_op[SrcExp].sub = exp_i.backoff ? LossBackoff : LossTimeout;
    end else begin
      src_op[SrcExp].kind = ActAckTimer;
      src_op[SrcExp].qp   = QpW'(exp_i.node - NodeW'(IftEntries));
    end
  end

  // QP events and configuration
  always_comb begin
    cfg_data_t data;
    qpc_t qpc;
    src_op[SrcQpEvt] = '0;
    src_op[SrcQpEvt].qp = qp_evt_i.qp;
    src_op[SrcQpEvt].psn = qp_evt_i.tx_psn;
    unique case (qp_evt_i.state)
      QpReady: src_op[SrcQpEvt].kind = ActQpInit;
      QpReset: src_op[SrcQpEvt].kind = ActQpReset;
      default: src_op[SrcQpEvt].kind = ActNone;
    endcase

    qpc = qpc_t'(cfg_i.wdata[$bits(qpc_t)-1:0]);
    data.write = cfg_i.write;
    data.table_id = cfg_i.table_id;
    data.index = cfg_i.index;
    data.pkt_timer_en = qpc.pkt_timer_en;
    data.pkt_timeout = qpc.pkt_timeout;
    data.ack_timeout = qpc.ack_timeout;
    data.retry_limit = qpc.retry_limit;
    data.rnr_limit = qpc.resource_retry_limit;
    data.mpr_max = qpc.mpr_max_blocks;
    data.imm_ring_log2 = qpc.imm_ring_log2;
    src_op[SrcCfg] = '0;
    src_op[SrcCfg].kind = ActCfg;
    src_op[SrcCfg].qp = QpW'(cfg_i.index);
    src_op[SrcCfg].data = OpDataW'(data);
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign src_op[SrcRecirc] = recirc_op_i;
  assign src_op[SrcFree]   = free_op_i;
  assign src_op[SrcWalk]   = walk_op_i;
  assign src_op[SrcOffer]  = offer_op_i;

  always_comb begin
    src_op[SrcTag] = '0;
    src_op[SrcTag].kind = ActRtxDone;
    src_op[SrcTag].qp = tag_qp_i;
  end

  // offers the scheduler declined, and path gate events, of which only the path gate acts
  always_comb begin
    cmd_data_t data;
    data = '0;
    data.attempt = decline_i.attempt;
    data.gen = decline_i.gen;
    src_op[SrcDecline] = '0;
    src_op[SrcDecline].kind = ActDecline;
    src_op[SrcDecline].qp = decline_i.qp;
    src_op[SrcDecline].psn = decline_i.psn;
    src_op[SrcDecline].ift_valid = 1'b1;
    src_op[SrcDecline].ift = decline_i.ift;
    src_op[SrcDecline].data = OpDataW'(data);

    src_op[SrcDirty] = '0;
    src_op[SrcDirty].kind = ActPlacedEmit;
    src_op[SrcDirty].qp = dirty_qp_i;

    src_op[SrcGate] = '0;
    src_op[SrcGate].kind = (gate_i.gate == GatePath) ? ActGate : ActNone;
    src_op[SrcGate].qp = gate_i.qp;
    src_op[SrcGate].sub = {1'b0, gate_i.open};
  end

  assign src_valid[SrcRecirc] = recirc_valid_i;
  assign src_valid[SrcFree] = free_valid_i;
  assign src_valid[SrcWalk] = walk_valid_i;
  assign src_valid[SrcCmd] = cmd_valid_i;
  assign src_valid[SrcHdr] = hdr_valid_i;
  assign src_valid[SrcExp] = exp_valid_i;
  assign src_valid[SrcOffer] = offer_valid_i;
  assign src_valid[SrcQpEvt] = qp_evt_valid_i;
  assign src_valid[SrcCfg] = cfg_valid_i;
  assign src_valid[SrcTag] = tag_valid_i;
  assign src_valid[SrcDecline] = decline_valid_i;
  assign src_valid[SrcGate] = gate_valid_i;
  assign src_valid[SrcDirty] = dirty_valid_i;

  // issue checks: queue room, single-port hazards and allocation
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int s = 0; s < NumSrcs; s++) begin
      logic [NumQueues-1:0] mask;
      logic ok;
      cmd_data_t cmd;
      mask = queues_of(src_op[s].kind);
      ok   = 1'b1;
      for (int q = 0; q < NumQueues; q++) begin
        if (mask[q] && 32'(queue_count_i[q]) + 32'(e1_queues_i[q]) + 32'(e2_queues_i[q]) + 1 -
            32'(s == SrcRecirc && q == QRecirc) > 32'(queue_depth_i[q])) begin
          ok = 1'b0;
        end
      end
      if (reads_slot(
              src_op[s]
          ) && e2_valid_i && e2_kind_i == ActCmdData && (reads_pair(
              src_op[s].kind
          ) || e2_bank_i == src_op[s].psn[0])) begin
        ok = 1'b0;
      end
      if (reads_static(src_op[s].kind) && e1_valid_i && e1_kind_i == ActCmdData) begin
        ok = 1'b0;
      end
      // A QP becomes ready only once every error marker owed has arrived and every error job
      // has finished. A late marker would otherwise close the new connection, and a flush would
      // reach the dirty queue behind a move of the new connection.
      if (src_op[s].kind == ActQpInit && (marker_owed_i || err_jobs_i ||
                                          (e1_valid_i && e1_kind_i == ActCmdErr) ||
                                          (e2_valid_i && e2_kind_i == ActCmdErr))) begin
        ok = 1'b0;
      end
      // With no marker owed, a command of the QP whose ready event waits belongs to the new
      // connection, so it waits for that event. While markers are owed, the scheduler's order
      // keeps such commands behind them, and the old connection's commands must pass.
      if (s == SrcCmd && qp_evt_valid_i && qp_evt_i.state == QpReady &&
          cmd_i.qp == qp_evt_i.qp && !marker_owed_i) begin
        ok = 1'b0;
      end
      cmd = op_cmd(src_op[s].data);
      if (src_op[s].kind == ActCmdData &&
          (!ift_alloc_valid_i || (cmd.new_block && !blk_alloc_valid_i))) begin
        ok = 1'b0;
      end
      src_ok[s] = src_valid[s] && ok;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Internal work goes first, then round robin over the rest. The grant vector
  // alone selects the source.
  logic [NumShared-1:0] shared_req;
  logic [NumShared-1:0] shared_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NumShared)-1:0] shared_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic shared_valid;
  logic shared_advance;

  assign shared_req = src_ok[NumSrcs-1:SrcCmd];
  assign shared_advance = src_grant[NumSrcs-1:SrcCmd] != '0;

  // Frees go ahead of the shared sources while walk jobs are queued. With none
  // queued the two alternate, so a SACK that feeds the walk is not held behind
  // the frees of the jobs before it.
  logic shared_first;
  logic last_free_q;

  assign shared_first = job_count_i == '0 && last_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_free_q <= 1'b0;
    end else begin
      last_free_q <= src_grant[SrcFree];
    end
  end

  lug_rr_arb #(
      .N(NumShared)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (shared_req),
      .advance_i  (shared_advance),
      .gnt_o      (shared_gnt),
      .gnt_idx_o  (shared_idx),
      .gnt_valid_o(shared_valid)
  );

  always_comb begin
    src_grant = '0;
    if (src_ok[SrcRecirc]) begin
      src_grant[SrcRecirc] = 1'b1;
    end else if (src_ok[SrcTag]) begin
      src_grant[SrcTag] = 1'b1;
    end else if (src_ok[SrcDecline]) begin
      src_grant[SrcDecline] = 1'b1;
    end else if (src_ok[SrcWalk]) begin
      src_grant[SrcWalk] = 1'b1;
    end else if (src_ok[SrcFree] && !(shared_first && shared_valid)) begin
      src_grant[SrcFree] = 1'b1;
    end else begin
      src_grant[NumSrcs-1:SrcCmd] = shared_gnt;
    end
  end

  always_comb begin
    op_o = '0;
    for (int s = 0; s < NumSrcs; s++) begin
      if (src_grant[s]) begin
        op_o = src_op[s];
      end
    end
  end

  assign issue_o = src_grant != '0;
  assign hdr_other_o = hdr_take_o && src_op[SrcHdr].kind == ActNone;

  assign recirc_take_o = src_grant[SrcRecirc];
  assign free_take_o = src_grant[SrcFree];
  assign walk_take_o = src_grant[SrcWalk];
  assign cmd_take_o = src_grant[SrcCmd];
  assign hdr_take_o = src_grant[SrcHdr];
  assign exp_take_o = src_grant[SrcExp];
  assign offer_take_o = src_grant[SrcOffer];
  assign qp_evt_take_o = src_grant[SrcQpEvt];
  assign cfg_take_o = src_grant[SrcCfg];
  assign tag_take_o = src_grant[SrcTag];
  assign decline_take_o = src_grant[SrcDecline];
  assign gate_take_o = src_grant[SrcGate];
  assign dirty_take_o = src_grant[SrcDirty];

  `LUG_ASSERT(one_grant, $onehot0(src_grant))

endmodule
