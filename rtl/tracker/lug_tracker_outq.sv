`include "lug_assert.svh"

module lug_tracker_outq
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // pushes from E2, of which the recirculation, job and trimmed-NACK queues
    // are kept elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NumQueues-1:0]      push_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NumQueues-1:0]      push_ready_o,
    output logic [NumQueues-1:0][2:0] count_o,

    input arm_req_t     pkt_arm_i,
    input arm_req_t     ack_arm_i,
    input edge_evt_t    edge_i,
    input release_req_t release_i,
    input ctrl_req_t    ctrl_i,
    input placed_evt_t  placed_i,
    input ack_evt_t     ack_i,
    input path_evt_t    path_i,
    input err_req_t     err_i,

    output logic         pkt_arm_valid_o,
    input  logic         pkt_arm_ready_i,
    output arm_req_t     pkt_arm_o,
    output logic         ack_arm_valid_o,
    input  logic         ack_arm_ready_i,
    output arm_req_t     ack_arm_o,
    output logic         edge_valid_o,
    input  logic         edge_ready_i,
    output edge_evt_t    edge_o,
    output logic         release_valid_o,
    input  logic         release_ready_i,
    output release_req_t release_o,
    output logic         ctrl_valid_o,
    input  logic         ctrl_ready_i,
    output ctrl_req_t    ctrl_o,
    output logic         placed_valid_o,
    input  logic         placed_ready_i,
    output placed_evt_t  placed_o,
    output logic         ack_valid_o,
    input  logic         ack_ready_i,
    output ack_evt_t     ack_o,
    output logic         path_valid_o,
    input  logic         path_ready_i,
    output path_evt_t    path_o,
    output logic         err_valid_o,
    input  logic         err_ready_i,
    output err_req_t     err_o
);

  assign push_ready_o[QRecirc] = 1'b0;
  assign push_ready_o[QJob] = 1'b0;
  assign push_ready_o[QFast] = 1'b0;
  assign count_o[QRecirc] = '0;
  assign count_o[QJob] = '0;
  assign count_o[QFast] = '0;

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(arm_req_t))
  ) u_pkt_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QPktArm]),
      .push_ready_o(push_ready_o[QPktArm]),
      .push_data_i (pkt_arm_i),
      .pop_valid_o (pkt_arm_valid_o),
      .pop_ready_i (pkt_arm_ready_i),
      .pop_data_o  (pkt_arm_o),
      .count_o     (count_o[QPktArm])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(arm_req_t))
  ) u_ack_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QAckArm]),
      .push_ready_o(push_ready_o[QAckArm]),
      .push_data_i (ack_arm_i),
      .pop_valid_o (ack_arm_valid_o),
      .pop_ready_i (ack_arm_ready_i),
      .pop_data_o  (ack_arm_o),
      .count_o     (count_o[QAckArm])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(edge_evt_t))
  ) u_edge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QEdge]),
      .push_ready_o(push_ready_o[QEdge]),
      .push_data_i (edge_i),
      .pop_valid_o (edge_valid_o),
      .pop_ready_i (edge_ready_i),
      .pop_data_o  (edge_o),
      .count_o     (count_o[QEdge])
  );

  // The scheduler takes releases only in its admission slots, which can wait on
  // other units for long. Frees therefore never wait for this queue, which
  // holds a request of every QP.
  logic [$clog2(NumQp+1)-1:0] release_count;

  lug_fifo_ram #(
      .Depth(NumQp),
      .Width($bits(release_req_t))
  ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QRelease]),
      .push_ready_o(push_ready_o[QRelease]),
      .push_data_i (release_i),
      .pop_valid_o (release_valid_o),
      .pop_ready_i (release_ready_i),
      .pop_data_o  (release_o),
      .count_o     (release_count)
  );

  assign count_o[QRelease] = '0;

  `LUG_ASSERT(release_bounded, 32'(release_count) <= NumQp)

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(ctrl_req_t))
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QCtrl]),
      .push_ready_o(push_ready_o[QCtrl]),
      .push_data_i (ctrl_i),
      .pop_valid_o (ctrl_valid_o),
      .pop_ready_i (ctrl_ready_i),
      .pop_data_o  (ctrl_o),
      .count_o     (count_o[QCtrl])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(placed_evt_t))
  ) u_placed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QPlaced]),
      .push_ready_o(push_ready_o[QPlaced]),
      .push_data_i (placed_i),
      .pop_valid_o (placed_valid_o),
      .pop_ready_i (placed_ready_i),
      .pop_data_o  (placed_o),
      .count_o     (count_o[QPlaced])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(ack_evt_t))
  ) u_ack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QAck]),
      .push_ready_o(push_ready_o[QAck]),
      .push_data_i (ack_i),
      .pop_valid_o (ack_valid_o),
      .pop_ready_i (ack_ready_i),
      .pop_data_o  (ack_o),
      .count_o     (count_o[QAck])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(path_evt_t))
  ) u_path (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QPath]),
      .push_ready_o(push_ready_o[QPath]),
      .push_data_i (path_i),
      .pop_valid_o (path_valid_o),
      .pop_ready_i (path_ready_i),
      .pop_data_o  (path_o),
      .count_o     (count_o[QPath])
  );

  lug_fifo #(
      .Depth(OutDepth),
      .Width($bits(err_req_t))
  ) u_err (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_i[QErr]),
      .push_ready_o(push_ready_o[QErr]),
      .push_data_i (err_i),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_data_o  (err_o),
      .count_o     (count_o[QErr])
  );

  `LUG_ASSERT_HANDSHAKE(edge_hold, edge_valid_o, edge_ready_i, edge_o)
  `LUG_ASSERT_HANDSHAKE(release_hold, release_valid_o, release_ready_i, release_o)
  `LUG_ASSERT_HANDSHAKE(ctrl_hold, ctrl_valid_o, ctrl_ready_i, ctrl_o)
  `LUG_ASSERT_HANDSHAKE(placed_hold, placed_valid_o, placed_ready_i, placed_o)
  `LUG_ASSERT_HANDSHAKE(ack_hold, ack_valid_o, ack_ready_i, ack_o)
  `LUG_ASSERT_HANDSHAKE(path_hold, path_valid_o, path_ready_i, path_o)
  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)

endmodule
