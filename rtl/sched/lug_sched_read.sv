`include "lug_assert.svh"

module lug_sched_read
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    parameter bit IftCheck = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 admit_i,
    input sched_op_t            admit_op_i,
    input logic                 admit_stop_i,
    input logic                 row_valid_i,
    input logic      [RowW-1:0] row_rdata_i,

    input logic           close_valid_i,
    input logic [QpW-1:0] close_qp_i,
    input logic           work_close_i,
    input logic [QpW-1:0] work_close_qp_i,

    input logic                 cfg_write_i,
    input logic       [QpW-1:0] cfg_qp_i,
    input sched_qpc_t           cfg_qpc_i,

    output logic        msg_req_valid_o,
    input  logic        msg_req_ready_i,
    output msg_rd_req_t msg_req_o,
    input  logic        msg_rsp_valid_i,
    input  msg_t        msg_rsp_i,

    output logic                  ift_rd_en_o,
    output logic       [IftW-1:0] ift_rd_idx_o,
    input  ift_state_t            ift_rd_i,
    input  logic                  reread_i,
    input  logic       [IftW-1:0] reread_idx_i,

    output logic                       head_valid_o,
    input  logic                       head_ready_i,
    output sched_entry_t               head_o,
    output logic         [MsgLenW-1:0] head_offset_o,
    output logic                       msg_valid_o,
    input  logic                       msg_ready_i,
    output msg_t                       msg_o,

    output logic                             room_next_o,
    output logic                             nonturn_o,
    output logic [TurnQueueDepth:0]          busy_valid_o,
    output logic [TurnQueueDepth:0][QpW-1:0] busy_qp_o
);

  localparam int unsigned MsgRspDepth = 8;

  logic msg_req_room_next;
  logic tq_room_next;

  // read stage
  logic r_valid_q;
  sched_op_t r_op_q;
  logic r_stop_q;
  logic r_row_valid_q;
  sched_entry_t r_entry;
  logic [MsgLenW-1:0] r_offset;
  logic msg_req_push;
  logic [1:0] msg_req_count;
  logic msg_req_push_ready;
  msg_rd_req_t msg_req_push_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= admit_i;
    end
  end

  // A poll queued before a has-work close is taken is stale until the head of the next chain
  // has been admitted, since the message it would read may already be freed.
  logic [NumQp-1:0] poll_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_stale_q <= '0;
    end else begin
      if (admit_i && admit_op_i.kind inside {OpHead, OpReset}) begin
        poll_stale_q[admit_op_i.qp] <= 1'b0;
      end
      if (work_close_i) begin
        poll_stale_q[work_close_qp_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_i) begin
      r_op_q <= admit_op_i;
      r_stop_q <= admit_stop_i || (close_valid_i && close_qp_i == admit_op_i.qp) ||
          (admit_op_i.kind == OpPoll && poll_stale_q[admit_op_i.qp]);
      r_row_valid_q <= row_valid_i;
    end
  end

  always_comb begin
    r_entry.op = r_op_q;
    r_entry.row = r_row_valid_q ? sched_row_t'(row_rdata_i) : '0;
    r_entry.stop = r_stop_q || (close_valid_i && close_qp_i == r_op_q.qp);
    r_entry.stale = 1'b0;
    // messages of a QP that is not ready may already be freed
    case (r_op_q.kind)
      OpRetx: r_entry.need_msg = r_entry.row.state == QpReady;
      OpTurn, OpPoll:
      r_entry.need_msg = r_entry.row.state == QpReady && r_entry.row.msg_valid && !r_entry.stop;
      default: r_entry.need_msg = 1'b0;
    endcase
  end

  // the offset the prepare stage starts from, chosen here to keep it off the turn queue output
  assign r_offset = (r_op_q.kind == OpRetx) ? r_op_q.retx.offset : r_entry.row.offset;

  assign msg_req_push = r_valid_q && r_entry.need_msg;
  assign msg_req_push_data = '{
          qp: r_op_q.qp,
          msg: (r_op_q.kind == OpRetx) ? r_op_q.retx.msg : r_entry.row.msg
      };

  // the queue's registered ready as it will be in the next cycle
  assign msg_req_room_next = 32'(msg_req_count) + 32'(msg_req_push) -
      32'(msg_req_valid_o && msg_req_ready_i) < 2;

  lug_fifo #(
      .Depth(2),
      .Width($bits(msg_rd_req_t))
  ) u_msg_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(msg_req_push),
      .push_ready_o(msg_req_push_ready),
      .push_data_i (msg_req_push_data),
      .pop_valid_o (msg_req_valid_o),
      .pop_ready_i (msg_req_ready_i),
      .pop_data_o  (msg_req_o),
      .count_o     (msg_req_count)
  );

  // message responses arrive in request order and are never refused
  logic msg_rsp_push_ready;
  logic [$clog2(MsgRspDepth+1)-1:0] msg_rsp_count;

  lug_fifo #(
      .Depth(MsgRspDepth),
      .Width($bits(msg_t))
  ) u_msg_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(msg_rsp_valid_i),
      .push_ready_o(msg_rsp_push_ready),
      .push_data_i (msg_rsp_i),
      .pop_valid_o (msg_valid_o),
      .pop_ready_i (msg_ready_i),
      .pop_data_o  (msg_o),
      .count_o     (msg_rsp_count)
  );

  // turn queue
  logic tq_room;
  logic tq_push;
  logic tq_queued_nonturn;
  logic [TurnQueueDepth-1:0] tq_busy_valid;
  logic [TurnQueueDepth-1:0][QpW-1:0] tq_busy_qp;

  assign tq_push = r_valid_q;

  // in-flight entry of a retransmit, read as it leaves R and answered while it waits in the queue
  localparam int unsigned TqW = $clog2(TurnQueueDepth);
  logic [TqW-1:0] tq_tail;
  logic check_read;
  logic check_q;
  logic [TqW-1:0] check_slot_q;
  logic [IftGenW-1:0] check_gen_q;
  logic [PsnW-1:0] check_psn_q;
  logic check_stale;

  assign check_read = IftCheck && r_valid_q && r_op_q.kind == OpRetx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= check_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_read) begin
      check_slot_q <= tq_tail;
      check_gen_q  <= r_op_q.retx.gen;
      check_psn_q  <= r_op_q.retx.psn;
    end
  end

  assign check_stale = !(ift_rd_i.live && ift_rd_i.gen == check_gen_q &&
                         ift_rd_i.psn == check_psn_q);
  assign ift_rd_en_o = check_read || reread_i;
  assign ift_rd_idx_o = check_read ? r_op_q.retx.ift : reread_idx_i;

  lug_sched_tq u_tq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (tq_push),
      .push_entry_i (r_entry),
      .push_offset_i(r_offset),
      .pop_i        (head_ready_i),
      .close_valid_i(close_valid_i),
      .close_qp_i   (close_qp_i),
      .mark_valid_i (check_q),
      .mark_slot_i  (check_slot_q),
      .mark_stale_i (check_stale),
      .cfg_write_i  (cfg_write_i),
      .cfg_qp_i     (cfg_qp_i),
      .cfg_qpc_i    (cfg_qpc_i),
      .head_valid_o (head_valid_o),
      .head_o       (head_o),
      .head_offset_o(head_offset_o),
      .room_o       (tq_room),
      .room_next_o  (tq_room_next),
      .tail_o       (tq_tail),
      .nonturn_o    (tq_queued_nonturn),
      .busy_valid_o (tq_busy_valid),
      .busy_qp_o    (tq_busy_qp)
  );

  assign nonturn_o = (r_valid_q && r_op_q.kind != OpTurn && !r_op_q.no_path) || tq_queued_nonturn;
  assign room_next_o = tq_room_next && msg_req_room_next;
  assign busy_valid_o = {tq_busy_valid, r_valid_q};
  assign busy_qp_o = {tq_busy_qp, r_op_q.qp};

  `LUG_ASSERT(msg_req_count_in_range, 32'(msg_req_count) <= 2)
  `LUG_ASSERT(msg_rsp_count_in_range, 32'(msg_rsp_count) <= MsgRspDepth)
  `LUG_ASSERT(msg_rsp_never_refused, !msg_rsp_valid_i || msg_rsp_push_ready)
  `LUG_ASSERT(msg_req_taken, !msg_req_push || msg_req_push_ready)
  `LUG_ASSERT(tq_push_taken, !tq_push || tq_room)
  `LUG_ASSERT(tq_room_as_predicted, !admit_i || tq_room)
  `LUG_ASSERT(msg_req_room_as_predicted, !admit_i || msg_req_push_ready)
  `LUG_ASSERT(one_entry_read, !(check_read && reread_i))
  `LUG_ASSERT_HANDSHAKE(msg_req_hold, msg_req_valid_o, msg_req_ready_i, msg_req_o)

endmodule
