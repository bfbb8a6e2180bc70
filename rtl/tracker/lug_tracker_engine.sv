`include "lug_assert.svh"

module lug_tracker_engine
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic     [TsW-1:0] now_i,
    input glb_cfg_t           glb_i,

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
    input  logic           tag_valid_i,
    output logic           tag_take_o,
    input  logic [QpW-1:0] tag_qp_i,
    input  logic           tag_drop_i,
    input  logic           rtx_hold_i,

    // internal sources
    input  logic    exp_valid_i,
    output logic    exp_take_o,
    input  expiry_t exp_i,
    input  logic    offer_valid_i,
    output logic    offer_take_o,
    input  op_t     offer_op_i,
    input  logic    walk_valid_i,
    output logic    walk_take_o,
    input  op_t     walk_op_i,
    input  logic    free_valid_i,
    output logic    free_take_o,
    input  op_t     free_op_i,

    // walk jobs and free generator
    output logic                      job_valid_o,
    output walk_job_t                 job_o,
    input  logic      [          2:0] job_count_i,
    input  walk_job_t                 active_job_i,
    output logic                      retire_o,
    output logic                      fg_load_o,
    output logic      [      QpW-1:0] fg_qp_o,
    output logic      [     BlkW-1:0] fg_blk_o,
    output logic      [     PsnW-1:0] fg_start_o,
    output logic      [BlockPsns-1:0] fg_frees_o,
    output logic                      fg_release_o,
    output logic                      fg_done_o,

    // retransmit queue
    output logic            join_o,
    output logic  [QpW-1:0] join_qp_o,
    output logic            offer_done_o,
    output logic            found_valid_o,
    output logic            fast_valid_o,
    output retx_t           retx_o,
    input  logic  [    2:0] fast_count_i,

    // timer wheel
    input  logic     [TickW-1:0] tick_i,
    output logic                 pkt_arm_valid_o,
    input  logic                 pkt_arm_ready_i,
    output arm_req_t             pkt_arm_o,
    output logic                 ack_arm_valid_o,
    input  logic                 ack_arm_ready_i,
    output arm_req_t             ack_arm_o,

    // block pool
    input  logic                      blk_alloc_valid_i,
    input  logic      [     BlkW-1:0] blk_alloc_i,
    output logic                      blk_alloc_o,
    output logic                      blk_free_o,
    output logic      [     BlkW-1:0] blk_free_blk_o,
    input  logic      [         15:0] blocks_used_i,
    output logic                      bits_re_o,
    output logic      [     BlkW-1:0] bits_raddr_o,
    input  blk_bits_t                 bits_rdata_i,
    output logic                      bits_we_o,
    output logic      [     BlkW-1:0] bits_waddr_o,
    output blk_bits_t                 bits_wdata_o,
    output logic                      slot_re_o,
    output logic                      slot_pair_o,
    output logic      [SlotAddrW-1:0] slot_raddr_o,
    input  slot_t                     slot_rdata_i,
    input  slot_t     [          1:0] slot_pair_rdata_i,
    output logic                      slot_we_o,
    output logic      [SlotAddrW-1:0] slot_waddr_o,
    output slot_t                     slot_wdata_o,

    // in-flight table
    input  logic                   ift_alloc_valid_i,
    input  logic        [IftW-1:0] ift_alloc_i,
    input  logic                   ift_alloc_fresh_i,
    output logic                        ift_alloc_o,
    output logic        [     1:0]      ift_free_o,
    output logic        [     1:0][IftW-1:0] ift_free_ift_o,
    input  logic        [    15:0]      entries_used_i,
    output logic                        live_set_o,
    output logic        [IftW-1:0]      live_set_ift_o,
    output logic        [     1:0][IftW-1:0] live_ift_o,
    input  logic        [     1:0]      live_i,
    output logic                   ift_re_o,
    output logic                   static_re_o,
    output logic        [IftW-1:0] ift_raddr_o,
    input  ift_dyn_t               dyn_rdata_i,
    input  ift_static_t            static_rdata_i,
    output logic                   dyn_we_o,
    output logic        [IftW-1:0] dyn_waddr_o,
    output ift_dyn_t               dyn_wdata_o,
    output logic                   static_we_o,
    output logic        [IftW-1:0] static_waddr_o,
    output ift_static_t            static_wdata_o,

    // unit outputs
    output logic               edge_valid_o,
    input  logic               edge_ready_i,
    output edge_evt_t          edge_o,
    output logic               release_valid_o,
    input  logic               release_ready_i,
    output release_req_t       release_o,
    output logic               ctrl_valid_o,
    input  logic               ctrl_ready_i,
    output ctrl_req_t          ctrl_o,
    output logic               placed_valid_o,
    input  logic               placed_ready_i,
    output placed_evt_t        placed_o,
    output logic               ack_valid_o,
    input  logic               ack_ready_i,
    output ack_evt_t           ack_o,
    output logic               path_valid_o,
    input  logic               path_ready_i,
    output path_evt_t          path_o,
    output logic               err_valid_o,
    input  logic               err_ready_i,
    output err_req_t           err_o,
    output logic               cfg_rsp_valid_o,
    output cfg_rsp_t           cfg_rsp_o,
    output logic         [1:0] ift_ret_o,
    output logic         [1:0] blk_ret_o
);

  // Queues are written in E2. An operation issues only if every queue it may
  // write keeps room for the operations already in E1 and E2.
  typedef enum int unsigned {
    QRecirc,
    QJob,
    QEdge,
    QRelease,
    QCtrl,
    QPlaced,
    QAck,
    QPath,
    QErr,
    QFast,
    QPktArm,
    QAckArm,
    NumQueues
  } queue_e;

  localparam int unsigned RecircDepth = 8;
  localparam int unsigned OutDepth = 4;

  function automatic logic [NumQueues-1:0] queues_of(input op_kind_e kind);
    logic [NumQueues-1:0] mask;
    mask = '0;
    unique case (kind)
      ActCmdData: begin
        mask[QRecirc] = 1'b1;
        mask[QPktArm] = 1'b1;
        mask[QAckArm] = 1'b1;
      end
      ActCmdRtx: begin
        mask[QRecirc] = 1'b1;
        mask[QPktArm] = 1'b1;
      end
      ActCmdRelease, ActCmdErr: mask[QJob] = 1'b1;
      ActSack: begin
        mask[QJob] = 1'b1;
        mask[QEdge] = 1'b1;
        mask[QPlaced] = 1'b1;
        mask[QAckArm] = 1'b1;
      end
      ActNackLookup: begin
        mask[QRecirc] = 1'b1;
        mask[QErr] = 1'b1;
      end
      ActNackApply: begin
        mask[QPath] = 1'b1;
        mask[QErr] = 1'b1;
        mask[QFast] = 1'b1;
        mask[QPktArm] = 1'b1;
      end
      ActTimerEntry, ActOfferQp, ActOfferBlk, ActOfferPsn: mask[QRecirc] = 1'b1;
      ActAckTimer: begin
        mask[QRecirc] = 1'b1;
        mask[QCtrl] = 1'b1;
        mask[QErr] = 1'b1;
        mask[QAckArm] = 1'b1;
      end
      ActLoss: begin
        mask[QCtrl] = 1'b1;
        mask[QPath] = 1'b1;
        mask[QErr] = 1'b1;
        mask[QPktArm] = 1'b1;
      end
      ActFree: begin
        mask[QRelease] = 1'b1;
        mask[QPlaced] = 1'b1;
        mask[QAck] = 1'b1;
      end
      ActQpInit: mask[QEdge] = 1'b1;
      ActRtxDone: mask[QPlaced] = 1'b1;
      default: ;
    endcase
    return mask;
  endfunction

  // the helpers look at a few fields of the operation
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reads_slot(input op_t op);
    free_data_t free;
    free = free_data_t'(op.data[$bits(free_data_t)-1:0]);
    unique case (op.kind)
      ActFree: return free.has_entry != '0;
      ActNackApply, ActOfferPsn: return 1'b1;
      ActLoss: return !op.ift_valid;
      default: return 1'b0;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic reads_pair(input op_kind_e kind);
    return kind == ActFree;
  endfunction

  function automatic logic reads_static(input op_kind_e kind);
    return kind inside {ActNackApply, ActOfferPsn, ActTimerEntry, ActLoss};
  endfunction

  function automatic logic reads_entry(input op_t op);
    return op.kind inside {ActCmdData, ActCmdRtx, ActTimerEntry} || reads_slot(op) ||
        op.kind == ActLoss;
  endfunction

  // pipeline registers
  logic e1_valid_q;
  op_t e1_q;
  logic e2_valid_q;
  op_t e2_q;
  slot_t e2_slot_q;
  slot_t [1:0] e2_pair_q;
  qp_row_t e2_row_q;

  // queue state
  logic [NumQueues-1:0][2:0] out_count;
  logic [NumQueues-1:0] push_ready;
  logic [NumQueues-1:0] push;
  arm_req_t pkt_arm_push;
  arm_req_t ack_arm_push;
  logic row_we;
  qp_row_t row_wdata;
  logic [NumQueues-1:0][3:0] queue_count;
  logic [NumQueues-1:0][3:0] queue_depth;
  logic [NumQueues-1:0] e1_queues;
  logic [NumQueues-1:0] e2_queues;

  assign e1_queues = e1_valid_q ? queues_of(e1_q.kind) : '0;
  assign e2_queues = e2_valid_q ? queues_of(e2_q.kind) : '0;

  // E0 sources
  typedef enum int unsigned {
    SrcRecirc,
    SrcTag,
    SrcFree,
    SrcWalk,
    SrcCmd,
    SrcHdr,
    SrcExp,
    SrcOffer,
    SrcQpEvt,
    SrcCfg,
    NumSrcs
  } src_e;

  localparam int unsigned NumShared = NumSrcs - SrcCmd;

  logic recirc_valid;
  op_t recirc_head;
  logic recirc_pop;
  op_t recirc_push;
  logic recirc_push_valid;
  logic recirc_push_ready;
  logic [3:0] recirc_count;

  op_t [NumSrcs-1:0] src_op;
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

  assign src_op[SrcRecirc] = recirc_head;
  assign src_op[SrcFree] = free_op_i;
  assign src_op[SrcWalk] = walk_op_i;
  assign src_op[SrcOffer] = offer_op_i;

  always_comb begin
    src_op[SrcTag] = '0;
    src_op[SrcTag].kind = ActRtxDone;
    src_op[SrcTag].qp = tag_qp_i;
  end

  assign src_valid[SrcRecirc] = recirc_valid;
  assign src_valid[SrcFree] = free_valid_i;
  assign src_valid[SrcWalk] = walk_valid_i;
  assign src_valid[SrcCmd] = cmd_valid_i;
  assign src_valid[SrcHdr] = hdr_valid_i;
  assign src_valid[SrcExp] = exp_valid_i;
  assign src_valid[SrcOffer] = offer_valid_i;
  assign src_valid[SrcQpEvt] = qp_evt_valid_i;
  assign src_valid[SrcCfg] = cfg_valid_i;
  assign src_valid[SrcTag] = tag_valid_i;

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
        if (mask[q] && 32'(queue_count[q]) + 32'(e1_queues[q]) + 32'(e2_queues[q]) + 1 -
            32'(s == SrcRecirc && q == QRecirc) > 32'(queue_depth[q])) begin
          ok = 1'b0;
        end
      end
      if (reads_slot(src_op[s]) && e2_valid_q && e2_q.kind == ActCmdData &&
          (reads_pair(src_op[s].kind) || e2_q.psn[0] == src_op[s].psn[0])) begin
        ok = 1'b0;
      end
      if (reads_static(src_op[s].kind) && e1_valid_q && e1_q.kind == ActCmdData) begin
        ok = 1'b0;
      end
      cmd = cmd_data_t'(src_op[s].data[$bits(cmd_data_t)-1:0]);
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
    end else if (src_ok[SrcWalk]) begin
      src_grant[SrcWalk] = 1'b1;
    end else if (src_ok[SrcFree] && !(shared_first && shared_valid)) begin
      src_grant[SrcFree] = 1'b1;
    end else begin
      src_grant[NumSrcs-1:SrcCmd] = shared_gnt;
    end
  end

  logic issue;
  op_t e0_op;
  // only new_block of the commit is needed at issue
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_data_t e0_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    e0_op = '0;
    for (int s = 0; s < NumSrcs; s++) begin
      if (src_grant[s]) begin
        e0_op = src_op[s];
      end
    end
  end

  assign issue = src_grant != '0;
  assign e0_cmd = cmd_data_t'(e0_op.data[$bits(cmd_data_t)-1:0]);

  assign recirc_pop = src_grant[SrcRecirc];
  assign free_take_o = src_grant[SrcFree];
  assign walk_take_o = src_grant[SrcWalk];
  assign cmd_take_o = src_grant[SrcCmd];
  assign hdr_take_o = src_grant[SrcHdr];
  assign exp_take_o = src_grant[SrcExp];
  assign offer_take_o = src_grant[SrcOffer];
  assign qp_evt_take_o = src_grant[SrcQpEvt];
  assign cfg_take_o = src_grant[SrcCfg];
  assign tag_take_o = src_grant[SrcTag];

  // E0: allocation and reads of the QP row, block bits and PSN slot
  assign ift_alloc_o = issue && e0_op.kind == ActCmdData;
  assign blk_alloc_o = issue && e0_op.kind == ActCmdData && e0_cmd.new_block;

  qp_row_t row_rdata;

  lug_ram_1r1w #(
      .Depth          (NumQp),
      .Width          ($bits(qp_row_t)),
      .RegfileMaxDepth(NumQp)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (row_we),
      .waddr_i(e2_q.qp),
      .wdata_i(row_wdata),
      .re_i   (issue),
      .raddr_i(e0_op.qp),
      .rdata_o(row_rdata)
  );

  assign bits_re_o = issue && e0_op.blk_valid;
  assign bits_raddr_o = e0_op.blk;
  assign slot_re_o = issue && reads_slot(e0_op);
  assign slot_pair_o = reads_pair(e0_op.kind);
  assign slot_raddr_o = {e0_op.blk, e0_op.psn[BlockPsnW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= issue;
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      e1_q <= e0_op;
      if (e0_op.kind == ActCmdData) begin
        e1_q.ift <= ift_alloc_i;
        e1_q.ift_valid <= 1'b1;
        e1_q.sub <= {1'b0, ift_alloc_fresh_i};
        e1_q.blk_valid <= e0_cmd.new_block;
        e1_q.blk <= blk_alloc_i;
      end
    end
  end

  // E1: in-flight entry read, its index from the op or from the slot
  op_t e1_op;

  // a pair free reads the entry of its higher PSN, whose path the ack event reports
  logic e1_has_odd;

  assign e1_has_odd = e1_q.data[1];

  always_comb begin
    e1_op = e1_q;
    if (reads_pair(e1_q.kind)) begin
      e1_op.ift = e1_has_odd ? slot_pair_rdata_i[1].ift : slot_pair_rdata_i[0].ift;
    end else if (reads_slot(e1_q)) begin
      e1_op.ift = slot_rdata_i.ift;
    end
  end

  assign ift_re_o = e1_valid_q && reads_entry(e1_q);
  assign static_re_o = e1_valid_q && reads_static(e1_q.kind);
  assign ift_raddr_o = e1_op.ift;

  always_ff @(posedge clk_i) begin
    if (e1_valid_q) begin
      e2_q      <= e1_op;
      e2_slot_q <= slot_rdata_i;
      e2_pair_q <= slot_pair_rdata_i;
      e2_row_q  <= row_rdata;
    end
  end

  // E2: the QP row takes the writes of the two previous cycles from a log
  logic [1:0] row_log_valid_q;
  logic [1:0][QpW-1:0] row_log_qp_q;
  qp_row_t [1:0] row_log_q;
  qp_row_t e2_row;

  always_comb begin
    e2_row = e2_row_q;
    if (row_log_valid_q[1] && row_log_qp_q[1] == e2_q.qp) begin
      e2_row = row_log_q[1];
    end
    if (row_log_valid_q[0] && row_log_qp_q[0] == e2_q.qp) begin
      e2_row = row_log_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_log_valid_q <= '0;
    end else begin
      row_log_valid_q <= {row_log_valid_q[0], row_we};
    end
  end

  always_ff @(posedge clk_i) begin
    row_log_qp_q <= {row_log_qp_q[0], e2_q.qp};
    row_log_q    <= {row_log_q[0], row_wdata};
  end

  // QP valid bits
  logic [NumQp-1:0] qp_valid_q;
  logic qp_set;
  logic qp_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qp_valid_q <= '0;
    end else if (qp_set) begin
      qp_valid_q[e2_q.qp] <= 1'b1;
    end else if (qp_clear) begin
      qp_valid_q[e2_q.qp] <= 1'b0;
    end
  end

  // accumulator and statistics
  acc_t acc_q;
  acc_t acc_d;
  unit_stats_t stats_q;
  drop_stats_t drops_q;
  logic [3:0] inc_drop;
  unit_stats_t stats;
  logic [1:0] inc_acked;
  logic inc_rtx;
  logic inc_timeout;
  logic [3:0] inc_nack;
  logic inc_sack;
  logic inc_stale_sack;
  logic inc_error;
  logic inc_stale_wb;

  always_comb begin
    stats = stats_q;
    stats.blocks_used = blocks_used_i;
    stats.entries_used = entries_used_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      stats_q <= '0;
      drops_q <= '0;
    end else begin
      if (e2_valid_q) begin
        acc_q <= acc_d;
      end
      stats_q.acked <= stats_q.acked + 32'(inc_acked);
      drops_q.sack_closed <= drops_q.sack_closed + 32'(inc_drop[0]);
      drops_q.sack_beyond <= drops_q.sack_beyond + 32'(inc_drop[1]);
      drops_q.nack_lookup <= drops_q.nack_lookup + 32'(inc_drop[2]);
      drops_q.nack_apply <= drops_q.nack_apply + 32'(inc_drop[3]);
      drops_q.hdr_other <= drops_q.hdr_other + 32'(hdr_take_o && src_op[SrcHdr].kind == ActNone);
      drops_q.tags <= drops_q.tags + 32'(tag_drop_i);
      drops_q.hdr_wait <= drops_q.hdr_wait + 32'(hdr_valid_i && !hdr_take_o);
      stats_q.rtx <= stats_q.rtx + 32'(inc_rtx);
      stats_q.timeouts <= stats_q.timeouts + 32'(inc_timeout);
      for (int r = 0; r < 4; r++) begin
        stats_q.nacks[r] <= stats_q.nacks[r] + 32'(inc_nack[r]);
      end
      stats_q.sacks <= stats_q.sacks + 32'(inc_sack);
      stats_q.stale_sacks <= stats_q.stale_sacks + 32'(inc_stale_sack);
      stats_q.errors <= stats_q.errors + 32'(inc_error);
      stats_q.stale_writebacks <= stats_q.stale_writebacks + 32'(inc_stale_wb);
    end
  end

  // execute
  logic [1:0] ift_free;
  logic blk_free;
  logic live_set;
  logic cfg_rsp_valid;
  cfg_rsp_t cfg_rsp;
  edge_evt_t edge_push;
  release_req_t release_push;
  ctrl_req_t ctrl_push;
  placed_evt_t placed_push;
  ack_evt_t ack_push;
  path_evt_t path_push;
  err_req_t err_push;

  assign live_ift_o[0] = reads_pair(e2_q.kind) ? e2_pair_q[0].ift : e2_q.ift;
  assign live_ift_o[1] = e2_pair_q[1].ift;

  lug_tracker_exec u_exec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (e2_valid_q),
      .op_i            (e2_q),
      .qp_valid_i      (qp_valid_q[e2_q.qp]),
      .row_i           (e2_row),
      .bits_i          (bits_rdata_i),
      .slot_i          (e2_slot_q),
      .pair_i          (e2_pair_q),
      .dyn_i           (dyn_rdata_i),
      .static_i        (static_rdata_i),
      .live_i          (live_i),
      .tick_i          (tick_i),
      .now_i           (now_i),
      .glb_i           (glb_i),
      .job_i           (active_job_i),
      .acc_i           (acc_q),
      .stats_i         (stats),
      .drops_i         (drops_q),
      .rtx_hold_i      (rtx_hold_i),
      .row_we_o        (row_we),
      .row_o           (row_wdata),
      .bits_we_o       (bits_we_o),
      .bits_o          (bits_wdata_o),
      .dyn_we_o        (dyn_we_o),
      .dyn_o           (dyn_wdata_o),
      .static_we_o     (static_we_o),
      .static_o        (static_wdata_o),
      .slot_we_o       (slot_we_o),
      .slot_addr_o     (slot_waddr_o),
      .slot_o          (slot_wdata_o),
      .live_set_o      (live_set),
      .ift_free_o      (ift_free),
      .blk_free_o      (blk_free),
      .qp_set_o        (qp_set),
      .qp_clear_o      (qp_clear),
      .acc_o           (acc_d),
      .recirc_valid_o  (recirc_push_valid),
      .recirc_o        (recirc_push),
      .job_valid_o     (job_valid_o),
      .job_o           (job_o),
      .fg_load_o       (fg_load_o),
      .fg_frees_o      (fg_frees_o),
      .fg_release_o    (fg_release_o),
      .fg_done_o       (fg_done_o),
      .retire_o        (retire_o),
      .join_o          (join_o),
      .offer_done_o    (offer_done_o),
      .found_valid_o   (found_valid_o),
      .fast_valid_o    (fast_valid_o),
      .retx_o          (retx_o),
      .pkt_arm_valid_o (push[QPktArm]),
      .pkt_arm_o       (pkt_arm_push),
      .ack_arm_valid_o (push[QAckArm]),
      .ack_arm_o       (ack_arm_push),
      .edge_valid_o    (push[QEdge]),
      .edge_o          (edge_push),
      .release_valid_o (push[QRelease]),
      .release_o       (release_push),
      .ctrl_valid_o    (push[QCtrl]),
      .ctrl_o          (ctrl_push),
      .placed_valid_o  (push[QPlaced]),
      .placed_o        (placed_push),
      .ack_valid_o     (push[QAck]),
      .ack_o           (ack_push),
      .path_valid_o    (push[QPath]),
      .path_o          (path_push),
      .err_valid_o     (push[QErr]),
      .err_o           (err_push),
      .cfg_rsp_valid_o (cfg_rsp_valid),
      .cfg_rsp_o       (cfg_rsp),
      .inc_acked_o     (inc_acked),
      .inc_rtx_o       (inc_rtx),
      .inc_timeout_o   (inc_timeout),
      .inc_nack_o      (inc_nack),
      .inc_sack_o      (inc_sack),
      .inc_stale_sack_o(inc_stale_sack),
      .inc_error_o     (inc_error),
      .inc_stale_wb_o  (inc_stale_wb),
      .inc_drop_o      (inc_drop)
  );

  assign push[QRecirc] = recirc_push_valid;
  assign push[QJob] = job_valid_o;
  assign push[QFast] = fast_valid_o;

  assign join_qp_o = e2_q.qp;
  assign fg_qp_o = e2_q.qp;
  assign fg_blk_o = e2_q.blk;
  assign fg_start_o = e2_q.psn;
  assign live_set_o = live_set;
  assign live_set_ift_o = e2_q.ift;
  assign ift_free_o = ift_free;
  assign ift_free_ift_o[0] = reads_pair(e2_q.kind) ? e2_pair_q[0].ift : e2_q.ift;
  assign ift_free_ift_o[1] = e2_pair_q[1].ift;
  assign blk_free_o = blk_free;
  assign blk_free_blk_o = e2_q.blk;
  assign bits_waddr_o = e2_q.blk;
  assign dyn_waddr_o = e2_q.ift;
  assign static_waddr_o = e2_q.ift;

  // recirculated operations
  lug_fifo #(
      .Depth(RecircDepth),
      .Width($bits(op_t))
  ) u_recirc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(recirc_push_valid),
      .push_ready_o(recirc_push_ready),
      .push_data_i (recirc_push),
      .pop_valid_o (recirc_valid),
      .pop_ready_i (recirc_pop),
      .pop_data_o  (recirc_head),
      .count_o     (recirc_count)
  );

  // output queues
  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(arm_req_t))
  ) u_pkt_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QPktArm]),
      .push_ready_o(push_ready[QPktArm]),
      .push_data_i (pkt_arm_push),
      .pop_valid_o (pkt_arm_valid_o),
      .pop_ready_i (pkt_arm_ready_i),
      .pop_data_o  (pkt_arm_o),
      .count_o     (out_count[QPktArm])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(arm_req_t))
  ) u_ack_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QAckArm]),
      .push_ready_o(push_ready[QAckArm]),
      .push_data_i (ack_arm_push),
      .pop_valid_o (ack_arm_valid_o),
      .pop_ready_i (ack_arm_ready_i),
      .pop_data_o  (ack_arm_o),
      .count_o     (out_count[QAckArm])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(edge_evt_t))
  ) u_edge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QEdge]),
      .push_ready_o(push_ready[QEdge]),
      .push_data_i (edge_push),
      .pop_valid_o (edge_valid_o),
      .pop_ready_i (edge_ready_i),
      .pop_data_o  (edge_o),
      .count_o     (out_count[QEdge])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(release_req_t))
  ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QRelease]),
      .push_ready_o(push_ready[QRelease]),
      .push_data_i (release_push),
      .pop_valid_o (release_valid_o),
      .pop_ready_i (release_ready_i),
      .pop_data_o  (release_o),
      .count_o     (out_count[QRelease])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(ctrl_req_t))
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QCtrl]),
      .push_ready_o(push_ready[QCtrl]),
      .push_data_i (ctrl_push),
      .pop_valid_o (ctrl_valid_o),
      .pop_ready_i (ctrl_ready_i),
      .pop_data_o  (ctrl_o),
      .count_o     (out_count[QCtrl])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(placed_evt_t))
  ) u_placed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QPlaced]),
      .push_ready_o(push_ready[QPlaced]),
      .push_data_i (placed_push),
      .pop_valid_o (placed_valid_o),
      .pop_ready_i (placed_ready_i),
      .pop_data_o  (placed_o),
      .count_o     (out_count[QPlaced])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(ack_evt_t))
  ) u_ack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QAck]),
      .push_ready_o(push_ready[QAck]),
      .push_data_i (ack_push),
      .pop_valid_o (ack_valid_o),
      .pop_ready_i (ack_ready_i),
      .pop_data_o  (ack_o),
      .count_o     (out_count[QAck])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(path_evt_t))
  ) u_path (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QPath]),
      .push_ready_o(push_ready[QPath]),
      .push_data_i (path_push),
      .pop_valid_o (path_valid_o),
      .pop_ready_i (path_ready_i),
      .pop_data_o  (path_o),
      .count_o     (out_count[QPath])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(err_req_t))
  ) u_err (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push[QErr]),
      .push_ready_o(push_ready[QErr]),
      .push_data_i (err_push),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_data_o  (err_o),
      .count_o     (out_count[QErr])
  );

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_depth[q] = 4'(OutDepth);
      queue_count[q] = 4'(out_count[q]);
    end
    queue_depth[QRecirc] = 4'(RecircDepth);
    queue_depth[QJob] = 4'd4;
    queue_depth[QFast] = 4'd4;
    queue_count[QRecirc] = recirc_count;
    queue_count[QJob] = 4'(job_count_i);
    queue_count[QFast] = 4'(fast_count_i);
  end

  assign out_count[QRecirc] = '0;
  assign out_count[QJob] = '0;
  assign out_count[QFast] = '0;
  assign push_ready[QRecirc] = recirc_push_ready;
  assign push_ready[QJob] = 1'b1;
  assign push_ready[QFast] = 1'b1;

  // Entry credits go back one per cycle, and a second free of the same cycle
  // waits in a counter. Allocation never needs more than one per cycle.
  logic [IftW:0] ift_ret_pending_q;
  logic [IftW:0] ift_ret_pending_d;

  assign ift_ret_pending_d = ift_ret_pending_q + (IftW + 1)'(ift_free[0]) +
      (IftW + 1)'(ift_free[1]) - (IftW + 1)'(ift_ret_pending_q != '0 || ift_free != '0);

  // registered responses and credit returns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rsp_valid_o <= 1'b0;
      ift_ret_o       <= '0;
      ift_ret_pending_q <= '0;
      blk_ret_o       <= '0;
    end else begin
      cfg_rsp_valid_o <= cfg_rsp_valid;
      ift_ret_o       <= 2'(ift_ret_pending_q != '0 || ift_free != '0);
      ift_ret_pending_q <= ift_ret_pending_d;
      blk_ret_o       <= 2'(blk_free);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_rsp_valid) begin
      cfg_rsp_o <= cfg_rsp;
    end
  end

  `LUG_ASSERT(credit_backlog_bounded, 32'(ift_ret_pending_q) <= IftEntries)

  for (genvar q = 0; q < NumQueues; q++) begin : g_room
    `LUG_ASSERT(queue_has_room, !push[q] || push_ready[q])
  end
  `LUG_ASSERT(one_grant, $onehot0(src_grant))
  `LUG_ASSERT(row_known, !e2_valid_q || !$isunknown(e2_q.kind))
  `LUG_ASSERT_HANDSHAKE(edge_hold, edge_valid_o, edge_ready_i, edge_o)
  `LUG_ASSERT_HANDSHAKE(release_hold, release_valid_o, release_ready_i, release_o)
  `LUG_ASSERT_HANDSHAKE(ctrl_hold, ctrl_valid_o, ctrl_ready_i, ctrl_o)
  `LUG_ASSERT_HANDSHAKE(placed_hold, placed_valid_o, placed_ready_i, placed_o)
  `LUG_ASSERT_HANDSHAKE(ack_hold, ack_valid_o, ack_ready_i, ack_o)
  `LUG_ASSERT_HANDSHAKE(path_hold, path_valid_o, path_ready_i, path_o)
  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)

endmodule
