`include "lug_assert.svh"

module lug_sched
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    parameter bit IftCheck = 1'b1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic     [TsW-1:0] now_i,
    input glb_cfg_t           glb_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic      work_evt_valid_i,
    output logic      work_evt_ready_o,
    input  work_evt_t work_evt_i,

    output logic        msg_req_valid_o,
    input  logic        msg_req_ready_i,
    output msg_rd_req_t msg_req_o,
    input  logic        msg_rsp_valid_i,
    input  msg_t        msg_rsp_i,

    output logic      msg_done_valid_o,
    input  logic      msg_done_ready_i,
    output msg_done_t msg_done_o,

    input  logic           imm_cpl_valid_i,
    output logic           imm_cpl_ready_o,
    input  logic [QpW-1:0] imm_cpl_qp_i,

    input  logic      cc_gate_valid_i,
    output logic      cc_gate_ready_o,
    input  gate_evt_t cc_gate_i,

    input  logic      path_gate_valid_i,
    output logic      path_gate_ready_o,
    input  gate_evt_t path_gate_i,

    input  logic  retx_valid_i,
    output logic  retx_ready_o,
    output logic  retx_decline_o,
    input  retx_t retx_i,

    input  logic      edge_evt_valid_i,
    output logic      edge_evt_ready_o,
    input  edge_evt_t edge_evt_i,

    input  logic         release_valid_i,
    output logic         release_ready_o,
    input  release_req_t release_i,

    input logic [1:0] ift_ret_i,
    input logic [1:0] blk_ret_i,
    input logic [1:0] line_ret_i,
    input logic       pin_release_i,

    input logic      tag_valid_i,
    input line_tag_t tag_i,

    output logic                  ift_rd_en_o,
    output logic       [IftW-1:0] ift_rd_idx_o,
    input  ift_state_t            ift_rd_i,

    input  logic      fb_ctrl_valid_i,
    output logic      fb_ctrl_ready_o,
    input  ctrl_req_t fb_ctrl_i,
    input  logic      trk_ctrl_valid_i,
    output logic      trk_ctrl_ready_o,
    input  ctrl_req_t trk_ctrl_i,
    input  logic      path_ctrl_valid_i,
    output logic      path_ctrl_ready_o,
    input  ctrl_req_t path_ctrl_i,

    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_req_t ctrl_o,

    output logic    cmd_valid_o,
    input  logic    cmd_ready_i,
    output tx_cmd_t cmd_o
);

  // slot phase: even cycles admit and read, odd cycles commit and write
  logic odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q <= 1'b0;
    end else begin
      odd_q <= !odd_q;
    end
  end

  // gate stage
  logic close_valid;
  logic [QpW-1:0] close_qp;
  logic gate_op_valid;
  logic gate_op_ready;
  sched_gate_op_t gate_op;
  logic turn_valid;
  logic turn_ready;
  logic [QpW-1:0] turn_qp;
  logic turn_stop;
  logic fb_valid;
  logic fb_ready;
  sched_fb_t fb;
  logic push_valid;
  logic push_ready;
  logic [QpW-1:0] push_qp;
  logic [QpW:0] ring_count;

  lug_sched_gate u_gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .qp_evt_valid_i   (qp_evt_valid_i),
      .qp_evt_ready_o   (qp_evt_ready_o),
      .qp_evt_i         (qp_evt_i),
      .work_evt_valid_i (work_evt_valid_i),
      .work_evt_ready_o (work_evt_ready_o),
      .work_evt_i       (work_evt_i),
      .cc_gate_valid_i  (cc_gate_valid_i),
      .cc_gate_ready_o  (cc_gate_ready_o),
      .cc_gate_i        (cc_gate_i),
      .path_gate_valid_i(path_gate_valid_i),
      .path_gate_ready_o(path_gate_ready_o),
      .path_gate_i      (path_gate_i),
      .fb_valid_i       (fb_valid),
      .fb_ready_o       (fb_ready),
      .fb_i             (fb),
      .push_valid_i     (push_valid),
      .push_ready_o     (push_ready),
      .push_qp_i        (push_qp),
      .op_valid_o       (gate_op_valid),
      .op_ready_i       (gate_op_ready),
      .op_o             (gate_op),
      .turn_valid_o     (turn_valid),
      .turn_ready_i     (turn_ready),
      .turn_qp_o        (turn_qp),
      .turn_stop_o      (turn_stop),
      .close_valid_o    (close_valid),
      .close_qp_o       (close_qp),
      .ring_count_o     (ring_count)
  );

  // configuration requests, one at a time
  logic cfg_op_pending;
  logic cfg_aged;
  logic cfg_read;
  logic cfg_write;
  logic [QpW-1:0] cfg_qp;
  sched_qpc_t cfg_qpc;
  sched_row_t cfg_row_new;
  sched_stats_t stats;
  sched_credits_t credits;

  // admission and read stage
  logic [InFlightSlots-1:0] busy_valid;
  logic [InFlightSlots-1:0][QpW-1:0] busy_qp;
  logic [TurnQueueDepth:0] read_busy_valid;
  logic [TurnQueueDepth:0][QpW-1:0] read_busy_qp;
  logic admit_room;
  logic admit;
  logic admit_turn;
  sched_op_t admit_op;
  logic waiting;
  logic tq_nonturn;
  logic tq_head_valid;
  logic tq_pop;
  sched_entry_t tq_head;
  logic [MsgLenW-1:0] tq_head_offset;
  logic msg_rsp_valid;
  logic msg_rsp_ready;
  msg_t msg_rsp;
  logic commit_reread;
  logic [IftW-1:0] commit_reread_idx;

  // the operation of an even cycle is chosen in the odd cycle before it from what the channels
  // offer then, so every ready comes from a register
  lug_sched_admit u_admit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .odd_i           (odd_q),
      .qp_reset_i      (qp_evt_valid_i && qp_evt_ready_o && qp_evt_i.state == QpReset),
      .qp_reset_qp_i   (qp_evt_i.qp),
      .path_evt_i      (path_gate_valid_i && path_gate_ready_o),
      .path_qp_i       (path_gate_i.qp),
      .path_open_i     (path_gate_i.open),
      .gate_op_valid_i (gate_op_valid),
      .gate_op_ready_o (gate_op_ready),
      .gate_op_i       (gate_op),
      .retx_valid_i    (retx_valid_i),
      .retx_ready_o    (retx_ready_o),
      .retx_decline_o  (retx_decline_o),
      .retx_i          (retx_i),
      .edge_evt_valid_i(edge_evt_valid_i),
      .edge_evt_ready_o(edge_evt_ready_o),
      .edge_evt_i      (edge_evt_i),
      .imm_cpl_valid_i (imm_cpl_valid_i),
      .imm_cpl_ready_o (imm_cpl_ready_o),
      .imm_cpl_qp_i    (imm_cpl_qp_i),
      .release_valid_i (release_valid_i),
      .release_ready_o (release_ready_o),
      .release_i       (release_i),
      .turn_valid_i    (turn_valid),
      .turn_ready_o    (turn_ready),
      .turn_qp_i       (turn_qp),
      .cfg_pending_i   (cfg_op_pending),
      .cfg_aged_i      (cfg_aged),
      .room_next_i     (admit_room),
      .busy_valid_i    (busy_valid),
      .busy_qp_i       (busy_qp),
      .admit_o         (admit),
      .admit_turn_o    (admit_turn),
      .admit_op_o      (admit_op),
      .cfg_read_o      (cfg_read),
      .waiting_o       (waiting)
  );

  // cursor table, single port: reads on even cycles, write-backs on odd cycles; the
  // configuration lane reads in an even cycle and writes in the odd cycle after it
  logic row_we;
  logic [QpW-1:0] row_write_qp;
  sched_row_t row_write;
  logic [RowW-1:0] row_rdata;
  logic [NumQp-1:0] row_valid_q;
  logic [QpW-1:0] row_port_qp;

  assign row_port_qp = (cfg_read || cfg_write) ? cfg_qp : (row_we ? row_write_qp : admit_op.qp);

  lug_ram_sp #(
      .Depth(NumQp),
      .Width(RowW)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (admit || row_we || cfg_read || cfg_write),
      .we_i   (row_we || cfg_write),
      .addr_i (row_port_qp),
      .wdata_i(cfg_write ? cfg_row_new : row_write),
      .rdata_o(row_rdata)
  );

  // a row reads as the reset default until its first write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
    end else if (row_we || cfg_write) begin
      row_valid_q[row_port_qp] <= 1'b1;
    end
  end

  // read stage and turn queue
  lug_sched_read #(
      .IftCheck(IftCheck)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_i        (admit),
      .admit_op_i     (admit_op),
      .admit_stop_i   (admit_turn && turn_stop),
      .row_valid_i    (row_valid_q[admit_op.qp]),
      .row_rdata_i    (row_rdata),
      .close_valid_i  (close_valid),
      .close_qp_i     (close_qp),
      .work_close_i   (work_evt_valid_i && work_evt_ready_o && !work_evt_i.open),
      .work_close_qp_i(work_evt_i.qp),
      .cfg_write_i    (cfg_write),
      .cfg_qp_i       (cfg_qp),
      .cfg_qpc_i      (cfg_qpc),
      .msg_req_valid_o(msg_req_valid_o),
      .msg_req_ready_i(msg_req_ready_i),
      .msg_req_o      (msg_req_o),
      .msg_rsp_valid_i(msg_rsp_valid_i),
      .msg_rsp_i      (msg_rsp_i),
      .ift_rd_en_o    (ift_rd_en_o),
      .ift_rd_idx_o   (ift_rd_idx_o),
      .ift_rd_i       (ift_rd_i),
      .reread_i       (commit_reread),
      .reread_idx_i   (commit_reread_idx),
      .head_valid_o   (tq_head_valid),
      .head_ready_i   (tq_pop),
      .head_o         (tq_head),
      .head_offset_o  (tq_head_offset),
      .msg_valid_o    (msg_rsp_valid),
      .msg_ready_i    (msg_rsp_ready),
      .msg_o          (msg_rsp),
      .room_next_o    (admit_room),
      .nonturn_o      (tq_nonturn),
      .busy_valid_o   (read_busy_valid),
      .busy_qp_o      (read_busy_qp)
  );

  // commit stage
  logic [1:0] commit_busy_valid;
  logic [1:0][QpW-1:0] commit_busy_qp;
  logic slot_taken;
  logic yield;

  assign yield = waiting || tq_nonturn;

  lug_sched_back #(
      .IftCheck(IftCheck)
  ) u_back (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .odd_i         (odd_q),
      .entry_valid_i (tq_head_valid),
      .entry_ready_o (tq_pop),
      .entry_i       (tq_head),
      .entry_offset_i(tq_head_offset),
      .msg_valid_i   (msg_rsp_valid),
      .msg_ready_o   (msg_rsp_ready),
      .msg_i         (msg_rsp),
      .close_valid_i (close_valid),
      .close_qp_i    (close_qp),
      .yield_i       (yield),
      .slot_taken_i  (slot_taken),
      .cfg_write_i   (cfg_write),
      .cfg_qp_i      (cfg_qp),
      .cfg_qpc_i     (cfg_qpc),
      .row_we_o      (row_we),
      .row_qp_o      (row_write_qp),
      .row_o         (row_write),
      .busy_valid_o  (commit_busy_valid),
      .busy_qp_o     (commit_busy_qp),
      .fb_valid_o    (fb_valid),
      .fb_ready_i    (fb_ready),
      .fb_o          (fb),
      .push_valid_o  (push_valid),
      .push_ready_i  (push_ready),
      .push_qp_o     (push_qp),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_o         (cmd_o),
      .done_valid_o  (msg_done_valid_o),
      .done_ready_i  (msg_done_ready_i),
      .done_o        (msg_done_o),
      .ift_ret_i     (ift_ret_i),
      .blk_ret_i     (blk_ret_i),
      .line_ret_i    (line_ret_i),
      .pin_release_i (pin_release_i),
      .tag_valid_i   (tag_valid_i),
      .tag_i         (tag_i),
      .reread_o      (commit_reread),
      .reread_idx_o  (commit_reread_idx),
      .ift_rd_i      (ift_rd_i),
      .stats_o       (stats),
      .credits_o     (credits)
  );

  // in-flight QPs: read stage, turn queue, prepare and commit
  assign busy_valid = {commit_busy_valid, read_busy_valid};
  assign busy_qp = {commit_busy_qp, read_busy_qp};

  // control requests take a whole decision slot ahead of any commit
  lug_sched_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .odd_i            (odd_q),
      .fb_ctrl_valid_i  (fb_ctrl_valid_i),
      .fb_ctrl_ready_o  (fb_ctrl_ready_o),
      .fb_ctrl_i        (fb_ctrl_i),
      .trk_ctrl_valid_i (trk_ctrl_valid_i),
      .trk_ctrl_ready_o (trk_ctrl_ready_o),
      .trk_ctrl_i       (trk_ctrl_i),
      .path_ctrl_valid_i(path_ctrl_valid_i),
      .path_ctrl_ready_o(path_ctrl_ready_o),
      .path_ctrl_i      (path_ctrl_i),
      .ctrl_valid_o     (ctrl_valid_o),
      .ctrl_ready_i     (ctrl_ready_i),
      .ctrl_o           (ctrl_o),
      .slot_taken_o     (slot_taken)
  );

  // configuration bus and lane
  lug_sched_cfg u_cfg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .odd_i          (odd_q),
      .cfg_req_valid_i(cfg_req_valid_i),
      .cfg_req_ready_o(cfg_req_ready_o),
      .cfg_req_i      (cfg_req_i),
      .cfg_rsp_valid_o(cfg_rsp_valid_o),
      .cfg_rsp_o      (cfg_rsp_o),
      .lane_read_i    (cfg_read),
      .row_written_i  (row_valid_q[cfg_qp]),
      .row_rdata_i    (row_rdata),
      .stats_i        (stats),
      .credits_i      (credits),
      .ring_count_i   (ring_count),
      .op_pending_o   (cfg_op_pending),
      .aged_o         (cfg_aged),
      .write_o        (cfg_write),
      .qp_o           (cfg_qp),
      .qpc_o          (cfg_qpc),
      .row_new_o      (cfg_row_new)
  );

  // the global settings and the bus unit field carry nothing for this unit
  logic unused_inputs;
  assign unused_inputs = ^glb_i;

  // checks
  `LUG_ASSERT_ONEHOT0(row_port_shared, {admit, row_we, cfg_read, cfg_write})
  `LUG_ASSERT(cfg_write_after_lane_read, !cfg_write || !read_busy_valid[0])
  `LUG_ASSERT_HANDSHAKE(cmd_hold, cmd_valid_o, cmd_ready_i, cmd_o)
  `LUG_ASSERT_HANDSHAKE(msg_done_hold, msg_done_valid_o, msg_done_ready_i, msg_done_o)
  `LUG_ASSERT_KNOWN(cmd_valid_known, cmd_valid_o)

endmodule
