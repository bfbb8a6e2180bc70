`include "lug_assert.svh"

module lug_path_emit
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic [TsW-1:0] now_i,

    input logic                     valid_i,
    // kind, QP and the fields of port status sends
    /* verilator lint_off UNUSEDSIGNAL */
    input path_op_t                 op_i,
    input rx_hdr_t                  hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [    PathW-1:0] pick_i,
    input logic     [PlaneIdxW-1:0] plane_i,
    input logic                     no_path_i,
    input logic     [    PeerW-1:0] peer_i,
    input logic     [      EvW-1:0] ev_i,
    input logic                     gate_push_i,
    input logic                     gate_open_i,
    input logic                     ctrl_push_i,
    input logic                     evt_push_i,
    input evt_t                     evt_i,
    input logic                     rsp_err_i,
    input logic     [  CfgRowW-1:0] rsp_rdata_i,
    input logic                     rsp_ev_i,

    input tx_cmd_t                 hold_cmd_i,
    input logic    [NumPlanes-1:0] local_mask_i,
    input logic    [         15:0] local_seq_i,

    output logic hold_pop_o,
    output logic cfg_done_o,
    output logic hdr_done_o,

    output logic    cmd_push_o,
    output tx_cmd_t cmd_o,

    output logic      gate_push_o,
    output gate_evt_t gate_o,

    output logic      ctrl_push_o,
    output ctrl_req_t ctrl_o,

    output logic evt_push_o,
    output evt_t evt_o,

    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o
);

  localparam int unsigned ReqIdW = QpW + PathW;

  logic is_cmd;
  logic is_cfg;
  logic is_hdr;

  assign is_cmd = valid_i && op_i.kind == PopCmd;
  assign is_cfg = valid_i && op_i.kind == PopCfg;
  assign is_hdr = valid_i && (op_i.kind == PopProbeReply || op_i.kind == PopPsRx ||
                              op_i.kind == PopPsReply || op_i.kind == PopDrop);

  assign hold_pop_o = is_cmd;
  assign cfg_done_o = is_cfg;
  assign hdr_done_o = is_hdr;

  // command with its path
  always_comb begin
    cmd_o = hold_cmd_i;
    if (op_i.rows) begin
      cmd_o.no_path = no_path_i;
      cmd_o.path = no_path_i ? '0 : pick_i;
      cmd_o.plane = no_path_i ? '0 : plane_i;
      cmd_o.ev = no_path_i ? '0 : ev_i;
    end
  end

  assign cmd_push_o  = is_cmd;

  assign gate_push_o = valid_i && gate_push_i;
  assign gate_o      = '{qp: op_i.qp, gate: GatePath, open: gate_open_i};

  assign evt_push_o  = valid_i && evt_push_i;
  assign evt_o       = evt_i;

  // endpoint frames
  logic [15:0] probe_seq_q;
  // sequence, entropy value and timestamp of the request
  /* verilator lint_off UNUSEDSIGNAL */
  erth_t rx_erth;
  /* verilator lint_on UNUSEDSIGNAL */
  erth_t erth;
  eeth_t eeth;

  assign rx_erth = erth_t'(hdr_i.ext[ExtHdrW-1-:ErthBytes*8]);

  always_comb begin
    erth = '0;
    erth.port_mask = 8'(local_mask_i);
    erth.ts = now_i;
    eeth = '0;
    eeth.op = EpPortStatus;
    eeth.seq = rx_erth.seq;
    eeth.ev = rx_erth.ev;
    eeth.port_mask = 8'(local_mask_i);
    eeth.ts = rx_erth.ts;
    eeth.service_time = now_i - hdr_i.arrival_ts;

    ctrl_o = '0;
    ctrl_o.kind = CtrlEpReq;
    ctrl_o.qp = op_i.qp;
    ctrl_o.dst_qpn = EndpointQpn;
    case (op_i.kind)
      PopProbe: begin
        erth.op = EpPathProbe;
        erth.seq = probe_seq_q;
        erth.ev = ev_i;
        ctrl_o.plane = plane_i;
        ctrl_o.ev = ev_i;
        ctrl_o.psn = PsnW'({op_i.qp, pick_i});
        ctrl_o.to_peer = 1'b1;
        ctrl_o.peer = peer_i;
        ctrl_o.ext = {erth, {(ExtHdrW - ErthBytes * 8) {1'b0}}};
      end
      PopPsSend: begin
        erth.op = EpPortStatus;
        erth.seq = local_seq_i;
        ctrl_o.plane = op_i.plane;
        ctrl_o.psn = PsnW'(op_i.peer);
        ctrl_o.to_peer = 1'b1;
        ctrl_o.peer = op_i.peer;
        ctrl_o.ext = {erth, {(ExtHdrW - ErthBytes * 8) {1'b0}}};
      end
      default: begin
        ctrl_o.kind = CtrlEpReply;
        ctrl_o.plane = hdr_i.plane;
        ctrl_o.ev = hdr_i.ev;
        ctrl_o.psn = hdr_i.psn;
        ctrl_o.swap = 1'b1;
        ctrl_o.dst_mac = hdr_i.src_mac;
        ctrl_o.dst_gid = hdr_i.src_gid;
        ctrl_o.ext = {eeth, {(ExtHdrW - EethBytes * 8) {1'b0}}};
      end
    endcase
  end

  assign ctrl_push_o = valid_i && ctrl_push_i;

  // configuration answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_seq_q     <= '0;
      cfg_rsp_valid_o <= 1'b0;
    end else begin
      cfg_rsp_valid_o <= is_cfg;
      if (ctrl_push_o && op_i.kind == PopProbe) begin
        probe_seq_q <= probe_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_cfg) begin
      cfg_rsp_o.err   <= rsp_err_i;
      cfg_rsp_o.rdata <= rsp_ev_i ? (rsp_rdata_i | (CfgRowW'(ev_i) << 16)) : rsp_rdata_i;
    end
  end

  `LUG_ASSERT(probe_id_fits, !(ctrl_push_o && op_i.kind == PopProbe) || ReqIdW <= PsnW)
  `LUG_ASSERT(marker_untouched, !is_cmd || op_i.rows || cmd_o == hold_cmd_i)

endmodule
