`include "lug_assert.svh"

module lug_path_out
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
#(
    parameter  int unsigned CmdDepth   = 6,
    parameter  int unsigned SideDepth  = 4,
    localparam int unsigned CmdCountW  = $clog2(CmdDepth + 1),
    localparam int unsigned SideCountW = $clog2(SideDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    cmd_push_i,
    input  tx_cmd_t                 cmd_i,
    output logic    [CmdCountW-1:0] cmd_count_o,

    output logic    fetch_cmd_valid_o,
    input  logic    fetch_cmd_ready_i,
    output tx_cmd_t fetch_cmd_o,
    output logic    trk_cmd_valid_o,
    input  logic    trk_cmd_ready_i,
    output tx_cmd_t trk_cmd_o,
    output logic    cc_cmd_valid_o,
    input  logic    cc_cmd_ready_i,
    output tx_cmd_t cc_cmd_o,

    input  logic                       gate_push_i,
    input  gate_evt_t                  gate_i,
    output logic      [SideCountW-1:0] gate_count_o,
    output logic                       gate_valid_o,
    input  logic                       gate_ready_i,
    output gate_evt_t                  gate_o,

    input  logic                       ctrl_push_i,
    input  ctrl_req_t                  ctrl_i,
    output logic      [SideCountW-1:0] ctrl_count_o,
    output logic                       ctrl_valid_o,
    input  logic                       ctrl_ready_i,
    output ctrl_req_t                  ctrl_o,

    // pipeline events first, then plane events; a full queue drops
    input  logic evt_push_i,
    input  evt_t evt_i,
    input  logic plane_evt_valid_i,
    output logic plane_evt_ready_o,
    input  evt_t plane_evt_i,
    output logic evt_drop_o,
    output logic evt_valid_o,
    input  logic evt_ready_i,
    output evt_t evt_o
);

  // commands, forked eagerly to three consumers
  logic cmd_push_ready;
  logic head_valid;
  logic head_pop;
  tx_cmd_t head;
  logic [2:0] taken_q;
  logic [2:0] take;
  logic [2:0] done;
  logic bypass;
  logic passed;
  logic offer_valid;
  tx_cmd_t offer;

  lug_fifo #(
      .Depth(CmdDepth),
      .Width($bits(tx_cmd_t))
  ) u_cmd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(cmd_push_i && !passed),
      .push_ready_o(cmd_push_ready),
      .push_data_i (cmd_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (cmd_count_o)
  );

  // A command pushed into an empty queue is offered in the same cycle and
  // stored only if some consumer has not taken it, so an idle fork adds no
  // cycle. The stored copy keeps the taken bits.
  assign bypass = cmd_push_i && !head_valid;
  assign offer_valid = head_valid || cmd_push_i;
  assign offer = head_valid ? head : cmd_i;

  assign fetch_cmd_valid_o = offer_valid && !taken_q[0];
  assign trk_cmd_valid_o = offer_valid && !taken_q[1];
  assign cc_cmd_valid_o = offer_valid && !taken_q[2];
  assign fetch_cmd_o = offer;
  assign trk_cmd_o = offer;
  assign cc_cmd_o = offer;

  assign take = {
    cc_cmd_valid_o && cc_cmd_ready_i,
    trk_cmd_valid_o && trk_cmd_ready_i,
    fetch_cmd_valid_o && fetch_cmd_ready_i
  };
  assign done = taken_q | take;
  assign head_pop = head_valid && done == 3'b111;
  assign passed = bypass && done == 3'b111;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (head_pop || passed) begin
      taken_q <= '0;
    end else begin
      taken_q <= done;
    end
  end

  // gate events
  logic gate_push_ready;

  lug_fifo #(
      .Depth(SideDepth),
      .Width($bits(gate_evt_t))
  ) u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(gate_push_i),
      .push_ready_o(gate_push_ready),
      .push_data_i (gate_i),
      .pop_valid_o (gate_valid_o),
      .pop_ready_i (gate_ready_i),
      .pop_data_o  (gate_o),
      .count_o     (gate_count_o)
  );

  // control frame requests
  logic ctrl_push_ready;

  lug_fifo #(
      .Depth(SideDepth),
      .Width($bits(ctrl_req_t))
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(ctrl_push_i),
      .push_ready_o(ctrl_push_ready),
      .push_data_i (ctrl_i),
      .pop_valid_o (ctrl_valid_o),
      .pop_ready_i (ctrl_ready_i),
      .pop_data_o  (ctrl_o),
      .count_o     (ctrl_count_o)
  );

  // controller events
  logic evt_push_ready;
  logic evt_head_valid;
  logic evt_head_ready;
  evt_t evt_head;
  logic evt_push;
  evt_t evt_push_data;

  assign plane_evt_ready_o = evt_push_ready && !evt_push_i;
  assign evt_push = evt_push_ready && (evt_push_i || plane_evt_valid_i);
  assign evt_push_data = evt_push_i ? evt_i : plane_evt_i;
  assign evt_drop_o = evt_push_i && !evt_push_ready;

  lug_fifo #(
      .Depth(SideDepth),
      .Width($bits(evt_t))
  ) u_evt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(evt_push),
      .push_ready_o(evt_push_ready),
      .push_data_i (evt_push_data),
      .pop_valid_o (evt_head_valid),
      .pop_ready_i (evt_head_ready),
      .pop_data_o  (evt_head),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the port is driven from registers, because the queue's read mux leaves
  // too little of the half cycle the controller is given
  lug_skid #(
      .Width($bits(evt_t))
  ) u_evt_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (evt_head_valid),
      .in_ready_o (evt_head_ready),
      .in_data_i  (evt_head),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o)
  );

  `LUG_ASSERT(cmd_room, !cmd_push_i || cmd_push_ready)
  `LUG_ASSERT(gate_room, !gate_push_i || gate_push_ready)
  `LUG_ASSERT(ctrl_room, !ctrl_push_i || ctrl_push_ready)
  `LUG_ASSERT(evt_code_set, !evt_push || evt_push_data.code != evt_code_e'(0))
  `LUG_ASSERT_HANDSHAKE(fetch_hold, fetch_cmd_valid_o, fetch_cmd_ready_i, fetch_cmd_o)
  `LUG_ASSERT_HANDSHAKE(trk_hold, trk_cmd_valid_o, trk_cmd_ready_i, trk_cmd_o)
  `LUG_ASSERT_HANDSHAKE(cc_hold, cc_cmd_valid_o, cc_cmd_ready_i, cc_cmd_o)
  `LUG_ASSERT_HANDSHAKE(gate_hold, gate_valid_o, gate_ready_i, gate_o)
  `LUG_ASSERT_HANDSHAKE(ctrl_hold, ctrl_valid_o, ctrl_ready_i, ctrl_o)
  `LUG_ASSERT_HANDSHAKE(evt_hold, evt_valid_o, evt_ready_i, evt_o)

endmodule
