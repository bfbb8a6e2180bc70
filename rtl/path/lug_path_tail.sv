`include "lug_assert.svh"

module lug_path_tail
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
#(
    parameter int unsigned InFlight = 3
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [TsW-1:0] now_i,

    // stage 3 results and the entropy value read beside them
    input logic                    s3_valid_i,
    input path_results_t           results_i,
    input logic          [EvW-1:0] ev_rdata_i,

    input  logic                    hold_valid_i,
    input  tx_cmd_t                 hold_cmd_i,
    output logic                    hold_pop_o,
    input  rx_hdr_t                 hdr_i,
    input  logic    [NumPlanes-1:0] local_mask_i,
    input  logic    [         15:0] local_seq_i,

    // the held request or header is answered
    output logic cfg_done_o,
    output logic hdr_done_o,

    // room in the output queues for every operation in flight
    output logic cmd_room_o,
    output logic gate_room_o,
    output logic ctrl_room_o,

    input  logic plane_evt_valid_i,
    output logic plane_evt_ready_o,
    input  evt_t plane_evt_i,
    output logic evt_drop_o,

    output logic    fetch_cmd_valid_o,
    input  logic    fetch_cmd_ready_i,
    output tx_cmd_t fetch_cmd_o,
    output logic    trk_cmd_valid_o,
    input  logic    trk_cmd_ready_i,
    output tx_cmd_t trk_cmd_o,
    output logic    cc_cmd_valid_o,
    input  logic    cc_cmd_ready_i,
    output tx_cmd_t cc_cmd_o,

    output logic      gate_valid_o,
    input  logic      gate_ready_i,
    output gate_evt_t gate_o,

    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_req_t ctrl_o,

    output logic evt_valid_o,
    input  logic evt_ready_i,
    output evt_t evt_o,

    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o
);

  localparam int unsigned CmdDepth = 6;
  localparam int unsigned SideDepth = 6;

  logic s4_valid_q;
  path_results_t s4_q;
  logic [$clog2(CmdDepth+1)-1:0] cmd_count;
  logic [$clog2(SideDepth+1)-1:0] gate_count;
  logic [$clog2(SideDepth+1)-1:0] ctrl_count;
  logic out_cmd_push;
  tx_cmd_t out_cmd;
  logic out_gate_push;
  gate_evt_t out_gate;
  logic out_ctrl_push;
  ctrl_req_t out_ctrl;
  logic out_evt_push;
  evt_t out_evt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_i) begin
      s4_q <= results_i;
    end
  end

  lug_path_emit u_emit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .valid_i        (s4_valid_q),
      .op_i           (s4_q.op),
      .pick_i         (s4_q.pick),
      .plane_i        (s4_q.plane),
      .no_path_i      (s4_q.no_path),
      .peer_i         (s4_q.peer),
      .ev_i           (ev_rdata_i),
      .gate_push_i    (s4_q.gate_push),
      .gate_open_i    (s4_q.gate_open),
      .ctrl_push_i    (s4_q.ctrl_push),
      .evt_push_i     (s4_q.evt_push),
      .evt_i          (s4_q.evt),
      .rsp_err_i      (s4_q.rsp_err),
      .rsp_rdata_i    (s4_q.rsp_rdata),
      .rsp_ev_i       (s4_q.rsp_ev),
      .hold_cmd_i     (hold_cmd_i),
      .hdr_i          (hdr_i),
      .local_mask_i   (local_mask_i),
      .local_seq_i    (local_seq_i),
      .hold_pop_o     (hold_pop_o),
      .cfg_done_o     (cfg_done_o),
      .hdr_done_o     (hdr_done_o),
      .cmd_push_o     (out_cmd_push),
      .cmd_o          (out_cmd),
      .gate_push_o    (out_gate_push),
      .gate_o         (out_gate),
      .ctrl_push_o    (out_ctrl_push),
      .ctrl_o         (out_ctrl),
      .evt_push_o     (out_evt_push),
      .evt_o          (out_evt),
      .cfg_rsp_valid_o(cfg_rsp_valid_o),
      .cfg_rsp_o      (cfg_rsp_o)
  );

  lug_path_out #(
      .CmdDepth (CmdDepth),
      .SideDepth(SideDepth)
  ) u_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_push_i       (out_cmd_push),
      .cmd_i            (out_cmd),
      .cmd_count_o      (cmd_count),
      .fetch_cmd_valid_o(fetch_cmd_valid_o),
      .fetch_cmd_ready_i(fetch_cmd_ready_i),
      .fetch_cmd_o      (fetch_cmd_o),
      .trk_cmd_valid_o  (trk_cmd_valid_o),
      .trk_cmd_ready_i  (trk_cmd_ready_i),
      .trk_cmd_o        (trk_cmd_o),
      .cc_cmd_valid_o   (cc_cmd_valid_o),
      .cc_cmd_ready_i   (cc_cmd_ready_i),
      .cc_cmd_o         (cc_cmd_o),
      .gate_push_i      (out_gate_push),
      .gate_i           (out_gate),
      .gate_count_o     (gate_count),
      .gate_valid_o     (gate_valid_o),
      .gate_ready_i     (gate_ready_i),
      .gate_o           (gate_o),
      .ctrl_push_i      (out_ctrl_push),
      .ctrl_i           (out_ctrl),
      .ctrl_count_o     (ctrl_count),
      .ctrl_valid_o     (ctrl_valid_o),
      .ctrl_ready_i     (ctrl_ready_i),
      .ctrl_o           (ctrl_o),
      .evt_push_i       (out_evt_push),
      .evt_i            (out_evt),
      .plane_evt_valid_i(plane_evt_valid_i),
      .plane_evt_ready_o(plane_evt_ready_o),
      .plane_evt_i      (plane_evt_i),
      .evt_drop_o       (evt_drop_o),
      .evt_valid_o      (evt_valid_o),
      .evt_ready_i      (evt_ready_i),
      .evt_o            (evt_o)
  );

  assign cmd_room_o  = 32'(cmd_count) + InFlight <= CmdDepth;
  assign gate_room_o = 32'(gate_count) + InFlight <= SideDepth;
  assign ctrl_room_o = 32'(ctrl_count) + InFlight <= SideDepth;

  `LUG_ASSERT(hold_matches, !hold_pop_o || (hold_valid_i && hold_cmd_i.qp == s4_q.op.qp))

endmodule
