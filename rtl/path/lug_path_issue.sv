`include "lug_assert.svh"

module lug_path_issue
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    input  logic      trk_evt_valid_i,
    output logic      trk_evt_ready_o,
    input  path_evt_t trk_evt_i,
    input  logic      cc_evt_valid_i,
    output logic      cc_evt_ready_o,
    input  path_evt_t cc_evt_i,

    input  logic    hdr_valid_i,
    output logic    hdr_ready_o,
    input  rx_hdr_t hdr_i,

    // room in the output queues for one more operation
    input logic cmd_room_i,
    input logic gate_room_i,
    input logic ctrl_room_i,

    // configuration decode of the held request
    input logic             cfg_rows_i,
    input logic [  QpW-1:0] cfg_qp_i,
    input logic [PathW-1:0] cfg_path_i,

    input logic                 probe_valid_i,
    input logic [      QpW-1:0] probe_qp_i,
    input logic                 ps_valid_i,
    input logic [    PeerW-1:0] ps_peer_i,
    input logic [PlaneIdxW-1:0] ps_plane_i,
    input logic                 ps_send_i,
    input logic                 walk_valid_i,
    input logic [      QpW-1:0] walk_qp_i,

    // the held request or header is answered
    input logic cfg_done_i,
    input logic hdr_done_i,

    output logic     even_o,
    output logic     issue_o,
    output path_op_t op_o,
    output tx_cmd_t  cmd_o,
    output logic     probe_pop_o,
    output logic     ps_take_o,
    output logic     walk_pop_o,
    output cfg_req_t cfg_o,
    output rx_hdr_t  hdr_o
);

  localparam int unsigned NumBg = 7;
  localparam int unsigned BgCfg = 0;
  localparam int unsigned BgHdr = 1;
  localparam int unsigned BgTrk = 2;
  localparam int unsigned BgCc = 3;
  localparam int unsigned BgProbe = 4;
  localparam int unsigned BgPs = 5;
  localparam int unsigned BgWalk = 6;
  localparam int unsigned ReqIdW = QpW + PathW;

  // input registers
  logic cmd_valid;
  logic cmd_take;
  tx_cmd_t cmd;
  logic cmd_held;
  tx_cmd_t cmd_held_data;
  logic cmd_direct;
  logic trk_valid;
  logic trk_take;
  path_evt_t trk_evt;
  logic cc_valid;
  logic cc_take;
  path_evt_t cc_evt;
  logic hdr_valid;
  logic hdr_take;
  rx_hdr_t hdr_in;
  logic qp_valid;
  logic qp_take;
  // only the scheduler uses the error code
  /* verilator lint_off UNUSEDSIGNAL */
  qp_state_evt_t qp_evt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cfg_valid;
  logic cfg_take;
  cfg_req_t cfg_in;

  // A command that meets a free slot with nothing held issues in the cycle of
  // its handshake instead of passing the register. It waits for a state event
  // arriving in the same cycle, which keeps QP initialization first.
  assign cmd_direct = !cmd_held && cmd_valid_i && cmd_ready_o && !qp_evt_valid_i;
  assign cmd_valid = cmd_held || cmd_direct;
  assign cmd = cmd_held ? cmd_held_data : cmd_i;

  lug_skid #(
      .Width($bits(tx_cmd_t))
  ) u_cmd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i && !(cmd_direct && cmd_take)),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(cmd_held),
      .out_ready_i(cmd_take && cmd_held),
      .out_data_o (cmd_held_data)
  );

  lug_skid #(
      .Width($bits(path_evt_t))
  ) u_trk_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (trk_evt_valid_i),
      .in_ready_o (trk_evt_ready_o),
      .in_data_i  (trk_evt_i),
      .out_valid_o(trk_valid),
      .out_ready_i(trk_take),
      .out_data_o (trk_evt)
  );

  lug_skid #(
      .Width($bits(path_evt_t))
  ) u_cc_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cc_evt_valid_i),
      .in_ready_o (cc_evt_ready_o),
      .in_data_i  (cc_evt_i),
      .out_valid_o(cc_valid),
      .out_ready_i(cc_take),
      .out_data_o (cc_evt)
  );

  lug_skid #(
      .Width($bits(rx_hdr_t))
  ) u_hdr_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hdr_valid_i),
      .in_ready_o (hdr_ready_o),
      .in_data_i  (hdr_i),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_take),
      .out_data_o (hdr_in)
  );

  lug_skid #(
      .Width($bits(qp_state_evt_t))
  ) u_qp_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (qp_evt_valid_i),
      .in_ready_o (qp_evt_ready_o),
      .in_data_i  (qp_evt_i),
      .out_valid_o(qp_valid),
      .out_ready_i(qp_take),
      .out_data_o (qp_evt)
  );

  lug_skid #(
      .Width($bits(cfg_req_t))
  ) u_cfg_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cfg_req_valid_i),
      .in_ready_o (cfg_req_ready_o),
      .in_data_i  (cfg_req_i),
      .out_valid_o(cfg_valid),
      .out_ready_i(cfg_take),
      .out_data_o (cfg_in)
  );

  // one configuration request and one received header at a time
  logic cfg_full_q;
  logic cfg_issued_q;
  logic cfg_new_q;
  cfg_req_t cfg_q;
  logic hdr_full_q;
  logic hdr_issued_q;
  rx_hdr_t hdr_q;
  ep_op_e hdr_ep_op;

  assign cfg_take = cfg_valid && !cfg_full_q;
  assign hdr_take = hdr_valid && !hdr_full_q;
  // ERTH and EETH both open with the operation byte
  assign hdr_ep_op = ep_op_e'(hdr_q.ext[ExtHdrW-1-:8]);
  assign cfg_o = cfg_q;
  assign hdr_o = hdr_q;

  // Tracker and congestion reports issue in the order they were taken, a
  // tracker report first when both were taken in one cycle, because two
  // reports on one path need not commute. Each bit names the source of a
  // waiting report, oldest in bit 0, and the two input registers hold at
  // most four.
  localparam int unsigned OrderDepth = 4;

  logic [OrderDepth-1:0] order_q;
  logic [OrderDepth-1:0] order_next;
  logic [2:0] order_count_q;
  logic [2:0] order_count_next;
  logic trk_accept;
  logic cc_accept;
  logic cc_first;

  assign trk_accept = trk_evt_valid_i && trk_evt_ready_o;
  assign cc_accept = cc_evt_valid_i && cc_evt_ready_o;
  assign cc_first = order_q[0];

  always_comb begin
    order_next = order_q;
    order_count_next = order_count_q;
    if (trk_take || cc_take) begin
      order_next = order_q >> 1;
      order_count_next = order_count_q - 1'b1;
    end
    if (trk_accept) begin
      order_next[order_count_next[1:0]] = 1'b0;
      order_count_next = order_count_next + 1'b1;
    end
    if (cc_accept) begin
      order_next[order_count_next[1:0]] = 1'b1;
      order_count_next = order_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      order_q       <= order_next;
      order_count_q <= order_count_next;
    end
  end

  // slot choice
  logic even_q;
  logic bubble_q;
  logic turn_q;
  logic slot;
  logic cmd_req;
  logic [NumBg-1:0] bg_req;
  logic [NumBg-1:0] bg_gnt;
  logic bg_any;
  logic issue_qp;
  logic issue_cmd;
  logic issue_bg;

  assign slot = even_q && !bubble_q;
  assign even_o = even_q;

  assign cmd_req = cmd_valid && cmd_room_i && gate_room_i;
  // a request waits one cycle after it is taken, while its GID set is registered
  assign bg_req[BgCfg] = cfg_full_q && !cfg_issued_q && !cfg_new_q && gate_room_i;
  assign bg_req[BgHdr] = hdr_full_q && !hdr_issued_q && ctrl_room_i && gate_room_i;
  assign bg_req[BgTrk] = trk_valid && !cc_first;
  assign bg_req[BgCc] = cc_valid && cc_first;
  assign bg_req[BgProbe] = probe_valid_i && ctrl_room_i;
  assign bg_req[BgPs] = ps_valid_i && ctrl_room_i;
  assign bg_req[BgWalk] = walk_valid_i && gate_room_i;

  lug_rr_arb #(
      .N(NumBg)
  ) u_bg_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (bg_req),
      .advance_i  (issue_bg),
      .gnt_o      (bg_gnt),
      /* verilator lint_off PINCONNECTEMPTY */  /* the grant vector is used */
      .gnt_idx_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .gnt_valid_o(bg_any)
  );

  // a QP must be initialized before its first command, so state events go first
  assign issue_qp = slot && qp_valid;
  assign issue_cmd = slot && !qp_valid && cmd_req && (!bg_any || !turn_q);
  assign issue_bg = slot && !qp_valid && bg_any && (!cmd_req || turn_q);
  assign issue_o = issue_qp || issue_cmd || issue_bg;

  assign qp_take = issue_qp;
  assign cmd_take = issue_cmd;
  assign trk_take = issue_bg && bg_gnt[BgTrk];
  assign cc_take = issue_bg && bg_gnt[BgCc];
  assign probe_pop_o = issue_bg && bg_gnt[BgProbe];
  assign ps_take_o = issue_bg && bg_gnt[BgPs];
  assign walk_pop_o = issue_bg && bg_gnt[BgWalk];
  assign cmd_o = cmd;

  // received header decode
  path_op_t hdr_op;

  always_comb begin
    hdr_op = '0;
    hdr_op.kind = PopDrop;
    hdr_op.plane = hdr_q.plane;
    if (hdr_q.opcode == OpEpReply && hdr_ep_op == EpPathProbe) begin
      if (hdr_q.psn[PsnW-1:ReqIdW] == '0 && 32'(hdr_q.psn[ReqIdW-1:PathW]) < NumQp) begin
        hdr_op.kind = PopProbeReply;
        hdr_op.qp   = hdr_q.psn[ReqIdW-1:PathW];
        hdr_op.path = hdr_q.psn[PathW-1:0];
        hdr_op.rows = 1'b1;
      end
    end else if (hdr_q.opcode == OpEpReply && hdr_ep_op == EpPortStatus) begin
      if (32'(hdr_q.psn) < NumPeers) begin
        hdr_op.kind = PopPsReply;
        hdr_op.peer = hdr_q.psn[PeerW-1:0];
      end
    end else if (hdr_q.opcode == OpEpReq && hdr_ep_op == EpPortStatus) begin
      hdr_op.kind = PopPsRx;
    end
  end

  always_comb begin
    op_o = '0;
    op_o.kind = PopDrop;
    if (issue_qp) begin
      op_o.kind = PopQp;
      op_o.qp = qp_evt.qp;
      op_o.qp_state = qp_evt.state;
      op_o.rows = qp_evt.state == QpReady;
    end else if (issue_cmd) begin
      op_o.kind = PopCmd;
      op_o.qp = cmd.qp;
      op_o.cmd_kind = cmd.kind;
      op_o.avoid_valid = cmd.kind == CmdRtx && cmd.avoid_valid;
      op_o.avoid_path = cmd.avoid_path;
      op_o.rows = cmd.kind == CmdData || cmd.kind == CmdRtx;
    end else if (issue_bg) begin
      if (bg_gnt[BgCfg]) begin
        op_o.kind = PopCfg;
        op_o.qp   = cfg_qp_i;
        op_o.path = cfg_path_i;
        op_o.rows = cfg_rows_i;
      end else if (bg_gnt[BgHdr]) begin
        op_o = hdr_op;
      end else if (bg_gnt[BgTrk] || bg_gnt[BgCc]) begin
        op_o.kind = PopEvt;
        op_o.qp = bg_gnt[BgTrk] ? trk_evt.qp : cc_evt.qp;
        op_o.path = bg_gnt[BgTrk] ? trk_evt.path : cc_evt.path;
        op_o.evt_kind = bg_gnt[BgTrk] ? trk_evt.kind : cc_evt.kind;
        op_o.weight = bg_gnt[BgTrk] ? trk_evt.weight : cc_evt.weight;
        op_o.rows = 1'b1;
      end else if (bg_gnt[BgProbe]) begin
        op_o.kind = PopProbe;
        op_o.qp   = probe_qp_i;
        op_o.rows = 1'b1;
      end else if (bg_gnt[BgPs]) begin
        op_o.kind  = PopPsSend;
        op_o.peer  = ps_peer_i;
        op_o.plane = ps_plane_i;
        op_o.send  = ps_send_i;
      end else begin
        op_o.kind = PopWalk;
        op_o.qp   = walk_qp_i;
        op_o.rows = 1'b1;
      end
    end
  end

  // A configuration write leaves the next slot empty, so the following
  // operation reads the profile and the QP context after they are written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_q       <= 1'b1;
      bubble_q     <= 1'b0;
      turn_q       <= 1'b0;
      cfg_full_q   <= 1'b0;
      cfg_issued_q <= 1'b0;
      cfg_new_q    <= 1'b0;
      hdr_full_q   <= 1'b0;
      hdr_issued_q <= 1'b0;
    end else begin
      even_q <= !even_q;
      cfg_new_q <= cfg_take;
      if (even_q) begin
        bubble_q <= issue_bg && bg_gnt[BgCfg] && cfg_q.write;
      end
      if (issue_cmd) begin
        turn_q <= 1'b1;
      end else if (issue_bg) begin
        turn_q <= 1'b0;
      end
      if (cfg_take) begin
        cfg_full_q <= 1'b1;
      end else if (cfg_done_i) begin
        cfg_full_q   <= 1'b0;
        cfg_issued_q <= 1'b0;
      end else if (issue_bg && bg_gnt[BgCfg]) begin
        cfg_issued_q <= 1'b1;
      end
      if (hdr_take) begin
        hdr_full_q <= 1'b1;
      end else if (hdr_done_i) begin
        hdr_full_q   <= 1'b0;
        hdr_issued_q <= 1'b0;
      end else if (issue_bg && bg_gnt[BgHdr]) begin
        hdr_issued_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_take) begin
      cfg_q <= cfg_in;
    end
    if (hdr_take) begin
      hdr_q <= hdr_in;
    end
  end

  `LUG_ASSERT(cfg_done_when_issued, !cfg_done_i || (cfg_full_q && cfg_issued_q))
  `LUG_ASSERT(hdr_done_when_issued, !hdr_done_i || (hdr_full_q && hdr_issued_q))
  `LUG_ASSERT(issue_in_even_cycle, !issue_o || even_q)
  `LUG_ASSERT(direct_cmd_behind_nothing, !(issue_cmd && cmd_direct) || !cmd_held)
  `LUG_ASSERT_ONEHOT0(one_source, {issue_qp, issue_cmd, issue_bg})
  `LUG_ASSERT(report_order_room, order_count_q <= 3'(OrderDepth))
  `LUG_ASSERT(report_order_empty, order_count_q != '0 || (!trk_valid && !cc_valid))
  `LUG_ASSERT(report_order_head, order_count_q == '0 || (cc_first ? cc_valid : trk_valid))

endmodule
