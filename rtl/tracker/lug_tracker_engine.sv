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
    input  logic                    cmd_valid_i,
    output logic                    cmd_take_o,
    input  tx_cmd_t                 cmd_i,
    input  logic                    hdr_valid_i,
    output logic                    hdr_take_o,
    input  rx_hdr_t                 hdr_i,
    input  logic                    qp_evt_valid_i,
    output logic                    qp_evt_take_o,
    input  qp_state_evt_t           qp_evt_i,
    input  logic                    cfg_valid_i,
    output logic                    cfg_take_o,
    input  cfg_req_t                cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    tag_valid_i,
    output logic                    tag_take_o,
    input  logic          [QpW-1:0] tag_qp_i,
    input  logic                    tag_drop_i,
    input  logic                    rtx_hold_i,
    input  logic                    decline_valid_i,
    output logic                    decline_take_o,
    input  retx_t                   decline_i,
    input  logic                    gate_valid_i,
    output logic                    gate_take_o,
    input  gate_evt_t               gate_i,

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
    output logic                      fg_acked_o,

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
    input  logic                             ift_alloc_valid_i,
    input  logic        [IftW-1:0]           ift_alloc_i,
    input  logic                             ift_alloc_fresh_i,
    output logic                             ift_alloc_o,
    output logic        [     1:0]           ift_free_o,
    output logic        [     1:0][IftW-1:0] ift_free_ift_o,
    input  logic        [    15:0]           entries_used_i,
    output logic                             live_set_o,
    output logic        [IftW-1:0]           live_set_ift_o,
    output logic        [     1:0][IftW-1:0] live_ift_o,
    input  logic        [     1:0]           live_i,
    output logic                             ift_re_o,
    output logic                             static_re_o,
    output logic        [IftW-1:0]           ift_raddr_o,
    input  ift_dyn_t                         dyn_rdata_i,
    input  ift_static_t                      static_rdata_i,
    output logic                             dyn_we_o,
    output logic        [IftW-1:0]           dyn_waddr_o,
    output ift_dyn_t                         dyn_wdata_o,
    output logic                             static_we_o,
    output logic        [IftW-1:0]           static_waddr_o,
    output ift_static_t                      static_wdata_o,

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

  localparam int unsigned MarkerCountW = $clog2(NumQp) + 3;

  // pipeline registers
  logic e1_valid_q;
  op_t e1_q;
  logic e2_valid_q;
  op_t e2_q;
  slot_t e2_slot_q;
  slot_t [1:0] e2_pair_q;

  // queue state
  logic [NumQueues-1:0][2:0] out_count;
  logic [NumQueues-1:0] push_ready;
  logic [NumQueues-1:0] out_ready;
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

  // E0: arbitration and issue checks
  logic dirty_push;
  logic dirty_valid;
  logic dirty_take;
  logic [QpW-1:0] dirty_qp;
  logic [$clog2(NumQp+1)-1:0] err_jobs_q;
  logic signed [MarkerCountW-1:0] markers_owed_q;
  logic placed_room;
  logic recirc_valid;
  op_t recirc_head;
  logic recirc_pop;
  op_t recirc_push;
  logic recirc_push_valid;
  logic recirc_push_ready;
  logic [3:0] recirc_count;
  logic issue;
  op_t e0_op;
  logic hdr_other;
  // only new_block of the commit is needed at issue
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_data_t e0_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign e0_cmd = op_cmd(e0_op.data);

  lug_tracker_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_take_o       (cmd_take_o),
      .cmd_i            (cmd_i),
      .hdr_valid_i      (hdr_valid_i),
      .hdr_take_o       (hdr_take_o),
      .hdr_i            (hdr_i),
      .qp_evt_valid_i   (qp_evt_valid_i),
      .qp_evt_take_o    (qp_evt_take_o),
      .qp_evt_i         (qp_evt_i),
      .cfg_valid_i      (cfg_valid_i),
      .cfg_take_o       (cfg_take_o),
      .cfg_i            (cfg_i),
      .recirc_valid_i   (recirc_valid),
      .recirc_take_o    (recirc_pop),
      .recirc_op_i      (recirc_head),
      .tag_valid_i      (tag_valid_i),
      .tag_take_o       (tag_take_o),
      .tag_qp_i         (tag_qp_i),
      .decline_valid_i  (decline_valid_i),
      .decline_take_o   (decline_take_o),
      .decline_i        (decline_i),
      .gate_valid_i     (gate_valid_i),
      .gate_take_o      (gate_take_o),
      .gate_i           (gate_i),
      .dirty_valid_i    (dirty_valid),
      .dirty_take_o     (dirty_take),
      .dirty_qp_i       (dirty_qp),
      .err_jobs_i       (err_jobs_q != '0),
      .marker_owed_i    (markers_owed_q > 0),
      .free_valid_i     (free_valid_i),
      .free_take_o      (free_take_o),
      .free_op_i        (free_op_i),
      .walk_valid_i     (walk_valid_i),
      .walk_take_o      (walk_take_o),
      .walk_op_i        (walk_op_i),
      .exp_valid_i      (exp_valid_i),
      .exp_take_o       (exp_take_o),
      .exp_i            (exp_i),
      .offer_valid_i    (offer_valid_i),
      .offer_take_o     (offer_take_o),
      .offer_op_i       (offer_op_i),
      .queue_count_i    (queue_count),
      .queue_depth_i    (queue_depth),
      .e1_queues_i      (e1_queues),
      .e2_queues_i      (e2_queues),
      .e1_valid_i       (e1_valid_q),
      .e1_kind_i        (e1_q.kind),
      .e2_valid_i       (e2_valid_q),
      .e2_kind_i        (e2_q.kind),
      .e2_bank_i        (e2_q.psn[0]),
      .ift_alloc_valid_i(ift_alloc_valid_i),
      .blk_alloc_valid_i(blk_alloc_valid_i),
      .job_count_i      (job_count_i),
      .issue_o          (issue),
      .op_o             (e0_op),
      .hdr_other_o      (hdr_other)
  );

  // E0: allocation and reads of the QP row, block bits and PSN slot
  assign ift_alloc_o = issue && e0_op.kind == ActCmdData;
  assign blk_alloc_o = issue && e0_op.kind == ActCmdData && e0_cmd.new_block;

  // QP rows
  qp_row_t e2_row;
  logic e2_qp_valid;
  logic qp_set;

  lug_tracker_rows u_rows (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .re_i      (issue),
      .raddr_i   (e0_op.qp),
      .e1_valid_i(e1_valid_q),
      .e2_qp_i   (e2_q.qp),
      .row_o     (e2_row),
      .qp_valid_o(e2_qp_valid),
      .we_i      (row_we),
      .wdata_i   (row_wdata),
      .set_i     (qp_set)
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
  op_t  e1_op;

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
    end
  end

  // accumulator and statistics
  acc_t acc_q;
  acc_t acc_d;
  unit_stats_t stats;
  drop_stats_t drops;
  logic [3:0] inc_drop;
  logic inc_release_drop;
  logic [1:0] inc_acked;
  logic inc_rtx;
  logic inc_timeout;
  logic [3:0] inc_nack;
  logic inc_sack;
  logic inc_stale_sack;
  logic inc_error;
  logic inc_stale_wb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (e2_valid_q) begin
      acc_q <= acc_d;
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
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (e2_valid_q),
      .op_i              (e2_q),
      .qp_valid_i        (e2_qp_valid),
      .row_i             (e2_row),
      .bits_i            (bits_rdata_i),
      .slot_i            (e2_slot_q),
      .pair_i            (e2_pair_q),
      .dyn_i             (dyn_rdata_i),
      .static_i          (static_rdata_i),
      .live_i            (live_i),
      .tick_i            (tick_i),
      .now_i             (now_i),
      .glb_i             (glb_i),
      .job_i             (active_job_i),
      .acc_i             (acc_q),
      .stats_i           (stats),
      .drops_i           (drops),
      .rtx_hold_i        (rtx_hold_i),
      .row_we_o          (row_we),
      .row_o             (row_wdata),
      .bits_we_o         (bits_we_o),
      .bits_o            (bits_wdata_o),
      .dyn_we_o          (dyn_we_o),
      .dyn_o             (dyn_wdata_o),
      .static_we_o       (static_we_o),
      .static_o          (static_wdata_o),
      .slot_we_o         (slot_we_o),
      .slot_addr_o       (slot_waddr_o),
      .slot_o            (slot_wdata_o),
      .live_set_o        (live_set),
      .ift_free_o        (ift_free),
      .blk_free_o        (blk_free),
      .qp_set_o          (qp_set),
      .acc_o             (acc_d),
      .recirc_valid_o    (recirc_push_valid),
      .recirc_o          (recirc_push),
      .job_valid_o       (job_valid_o),
      .job_o             (job_o),
      .fg_load_o         (fg_load_o),
      .fg_frees_o        (fg_frees_o),
      .fg_release_o      (fg_release_o),
      .fg_done_o         (fg_done_o),
      .retire_o          (retire_o),
      .join_o            (join_o),
      .offer_done_o      (offer_done_o),
      .found_valid_o     (found_valid_o),
      .fast_valid_o      (fast_valid_o),
      .retx_o            (retx_o),
      .pkt_arm_valid_o   (push[QPktArm]),
      .pkt_arm_o         (pkt_arm_push),
      .ack_arm_valid_o   (push[QAckArm]),
      .ack_arm_o         (ack_arm_push),
      .edge_valid_o      (push[QEdge]),
      .edge_o            (edge_push),
      .release_valid_o   (push[QRelease]),
      .release_o         (release_push),
      .ctrl_valid_o      (push[QCtrl]),
      .ctrl_o            (ctrl_push),
      .placed_valid_o    (push[QPlaced]),
      .placed_dirty_o    (dirty_push),
      .placed_o          (placed_push),
      .ack_valid_o       (push[QAck]),
      .ack_o             (ack_push),
      .path_valid_o      (push[QPath]),
      .path_o            (path_push),
      .err_valid_o       (push[QErr]),
      .err_o             (err_push),
      .cfg_rsp_valid_o   (cfg_rsp_valid),
      .cfg_rsp_o         (cfg_rsp),
      .inc_acked_o       (inc_acked),
      .inc_rtx_o         (inc_rtx),
      .inc_timeout_o     (inc_timeout),
      .inc_nack_o        (inc_nack),
      .inc_sack_o        (inc_sack),
      .inc_stale_sack_o  (inc_stale_sack),
      .inc_error_o       (inc_error),
      .inc_stale_wb_o    (inc_stale_wb),
      .inc_drop_o        (inc_drop),
      .inc_release_drop_o(inc_release_drop),
      .release_room_i    (out_ready[QRelease]),
      .placed_room_i     (placed_room)
  );

  assign push[QRecirc] = recirc_push_valid;
  assign push[QJob] = job_valid_o;
  assign push[QFast] = fast_valid_o;

  assign join_qp_o = e2_q.qp;
  assign fg_qp_o = e2_q.qp;
  assign fg_blk_o = e2_q.blk;
  assign fg_start_o = e2_q.psn;
  assign fg_acked_o = op_view(e2_q.data).walk.acked;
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

  // A move or flush goes straight to the output while the QP has none queued and the
  // output keeps room for it beside a placed emit in E1 and one issuing in E0, which
  // reserved their room without counting it.
  assign placed_room = 32'(out_count[QPlaced]) + 3 <= OutDepth;

  // QPs with a placed-through move or flush to send, each queued at most once
  logic [$clog2(NumQp+1)-1:0] dirty_count;
  logic dirty_push_ready;
  logic err_jobs_up;
  logic err_jobs_down;

  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(QpW)
  ) u_dirty (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(dirty_push),
      .push_ready_o(dirty_push_ready),
      .push_data_i (e2_q.qp),
      .pop_valid_o (dirty_valid),
      .pop_ready_i (dirty_take),
      .pop_data_o  (dirty_qp),
      .count_o     (dirty_count)
  );

  // error jobs not yet finished, each by its flush leaving or, without a flush, by its last free
  assign err_jobs_up = job_valid_o && (job_o.kind == JobErr || job_o.kind == JobErrNoFlush);
  assign err_jobs_down = (push[QPlaced] && placed_push.flush) ||
      (retire_o && active_job_i.kind == JobErrNoFlush);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_jobs_q <= '0;
    end else begin
      err_jobs_q <= err_jobs_q + ($clog2(NumQp + 1))'(err_jobs_up) -
          ($clog2(NumQp + 1))'(err_jobs_down);
    end
  end

  // Error markers owed for the QP error events taken. The scheduler sends exactly one marker
  // for each error event, in event order, and a marker can arrive before its event is taken,
  // so the count may fall below zero for a while.
  logic marker_owed_up;
  logic marker_owed_down;

  assign marker_owed_up   = qp_evt_take_o && qp_evt_i.state == QpError;
  assign marker_owed_down = cmd_take_o && cmd_i.kind == CmdErr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      markers_owed_q <= '0;
    end else begin
      markers_owed_q <= markers_owed_q + $signed(MarkerCountW'(marker_owed_up)) -
          $signed(MarkerCountW'(marker_owed_down));
    end
  end

  `LUG_ASSERT(dirty_has_room, !dirty_push || dirty_push_ready)
  `LUG_ASSERT(dirty_bounded, 32'(dirty_count) <= NumQp)
  `LUG_ASSERT(err_jobs_bounded, !(err_jobs_down && err_jobs_q == '0 && !err_jobs_up))
  `LUG_ASSERT(markers_owed_bounded, markers_owed_q >= -$signed(MarkerCountW'(2)) &&
                                    markers_owed_q <= $signed(MarkerCountW'(2 * NumQp)))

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
  lug_tracker_outq u_outq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .push_ready_o   (out_ready),
      .count_o        (out_count),
      .pkt_arm_i      (pkt_arm_push),
      .ack_arm_i      (ack_arm_push),
      .edge_i         (edge_push),
      .release_i      (release_push),
      .ctrl_i         (ctrl_push),
      .placed_i       (placed_push),
      .ack_i          (ack_push),
      .path_i         (path_push),
      .err_i          (err_push),
      .pkt_arm_valid_o(pkt_arm_valid_o),
      .pkt_arm_ready_i(pkt_arm_ready_i),
      .pkt_arm_o      (pkt_arm_o),
      .ack_arm_valid_o(ack_arm_valid_o),
      .ack_arm_ready_i(ack_arm_ready_i),
      .ack_arm_o      (ack_arm_o),
      .edge_valid_o   (edge_valid_o),
      .edge_ready_i   (edge_ready_i),
      .edge_o         (edge_o),
      .release_valid_o(release_valid_o),
      .release_ready_i(release_ready_i),
      .release_o      (release_o),
      .ctrl_valid_o   (ctrl_valid_o),
      .ctrl_ready_i   (ctrl_ready_i),
      .ctrl_o         (ctrl_o),
      .placed_valid_o (placed_valid_o),
      .placed_ready_i (placed_ready_i),
      .placed_o       (placed_o),
      .ack_valid_o    (ack_valid_o),
      .ack_ready_i    (ack_ready_i),
      .ack_o          (ack_o),
      .path_valid_o   (path_valid_o),
      .path_ready_i   (path_ready_i),
      .path_o         (path_o),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_o          (err_o)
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

  always_comb begin
    push_ready = out_ready;
    push_ready[QRecirc] = recirc_push_ready;
    push_ready[QJob] = 1'b1;
    push_ready[QFast] = 1'b1;
  end

  lug_tracker_stats u_stats (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .inc_acked_i       (inc_acked),
      .inc_rtx_i         (inc_rtx),
      .inc_timeout_i     (inc_timeout),
      .inc_nack_i        (inc_nack),
      .inc_sack_i        (inc_sack),
      .inc_stale_sack_i  (inc_stale_sack),
      .inc_error_i       (inc_error),
      .inc_stale_wb_i    (inc_stale_wb),
      .inc_drop_i        (inc_drop),
      .inc_release_drop_i(inc_release_drop),
      .hdr_other_i       (hdr_other),
      .hdr_wait_i        (hdr_valid_i && !hdr_take_o),
      .tag_drop_i        (tag_drop_i),
      .blocks_used_i     (blocks_used_i),
      .entries_used_i    (entries_used_i),
      .stats_o           (stats),
      .drops_o           (drops),
      .ift_free_i        (ift_free),
      .blk_free_i        (blk_free),
      .ift_ret_o         (ift_ret_o),
      .blk_ret_o         (blk_ret_o)
  );

  // registered responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rsp_valid_o <= 1'b0;
    end else begin
      cfg_rsp_valid_o <= cfg_rsp_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_rsp_valid) begin
      cfg_rsp_o <= cfg_rsp;
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_room
    `LUG_ASSERT(queue_has_room, !push[q] || push_ready[q])
  end
  `LUG_ASSERT(row_known, !e2_valid_q || !$isunknown(e2_q.kind))

endmodule
