`include "lug_assert.svh"

module lug_sched_back
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    parameter bit IftCheck = 1'b1,
    localparam int unsigned PinW = $clog2(PinSlots)
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [TsW-1:0] now_i,
    input logic           odd_i,

    input  logic                       entry_valid_i,
    output logic                       entry_ready_o,
    input  sched_entry_t               entry_i,
    input  logic         [MsgLenW-1:0] entry_offset_i,

    input  logic msg_valid_i,
    output logic msg_ready_o,
    input  msg_t msg_i,

    input logic           close_valid_i,
    input logic [QpW-1:0] close_qp_i,
    input logic           yield_i,
    input logic           slot_taken_i,

    input logic                 cfg_write_i,
    input logic       [QpW-1:0] cfg_qp_i,
    input sched_qpc_t           cfg_qpc_i,

    output logic                          row_we_o,
    output logic       [QpW-1:0]          row_qp_o,
    output sched_row_t                    row_o,
    output logic       [    1:0]          busy_valid_o,
    output logic       [    1:0][QpW-1:0] busy_qp_o,

    output logic      fb_valid_o,
    input  logic      fb_ready_i,
    output sched_fb_t fb_o,

    output logic           push_valid_o,
    input  logic           push_ready_i,
    output logic [QpW-1:0] push_qp_o,

    output logic    cmd_valid_o,
    input  logic    cmd_ready_i,
    output tx_cmd_t cmd_o,

    output logic      done_valid_o,
    input  logic      done_ready_i,
    output msg_done_t done_o,

    input logic [1:0] ift_ret_i,
    input logic [1:0] blk_ret_i,
    input logic [1:0] line_ret_i,
    input logic       pin_release_i,

    input logic      tag_valid_i,
    input line_tag_t tag_i,

    output logic                  reread_o,
    output logic       [IftW-1:0] reread_idx_o,
    input  ift_state_t            ift_rd_i,

    output sched_stats_t   stats_o,
    output sched_credits_t credits_o
);

  localparam int unsigned DoneQueueDepth = 4;

  logic                       p_valid;
  sched_prep_t                prep;
  logic                       c_load;
  logic                       c_valid;
  // the commit-stage properties read the whole operation and row
  /* verilator lint_off UNUSEDSIGNAL */
  sched_op_t                  c_op;
  sched_row_t                 c_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       emit;
  logic                       emit_ready;
  tx_cmd_t                    cmd;
  logic                       done_push;
  logic                       done_push_ready;
  msg_done_t                  done;
  logic        [         2:0] done_count;
  logic        [      IftW:0] ift_free;
  logic        [      BlkW:0] blk_free;
  logic        [     LineW:0] line_free;
  logic        [    PosW-1:0] alloc_pos;
  logic        [      PinW:0] pin_count;
  logic                       room;
  logic        [     LineW:0] room_lines;
  logic                       take_ift;
  logic                       take_blk;
  logic                       take_lines;
  logic        [     LineW:0] lines;
  logic                       take_pin;
  logic        [    PosW-1:0] pin_pos;
  logic                       tag_match;
  logic        [    LapW-1:0] tag_lap;
  sched_half_t                half;
  logic                       c_imm;
  logic        [AxiAddrW-1:0] c_local;
  logic        [        63:0] c_remote;
  logic        [ MsgLenW-1:0] c_remaining;
  logic        [ MsgLenW-1:0] c_bytes;
  logic        [    PsnW-1:0] c_span;
  logic        [ PktLenW-1:0] c_mtu;
  logic        [ ImmMsnW-1:0] imm_in_flight;

  // prepare stage
  lug_sched_prep u_prep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_valid_i (entry_valid_i),
      .entry_ready_o (entry_ready_o),
      .entry_i       (entry_i),
      .entry_offset_i(entry_offset_i),
      .msg_valid_i   (msg_valid_i),
      .msg_ready_o   (msg_ready_o),
      .msg_i         (msg_i),
      .close_valid_i (close_valid_i),
      .close_qp_i    (close_qp_i),
      .cfg_write_i   (cfg_write_i),
      .cfg_qp_i      (cfg_qp_i),
      .cfg_qpc_i     (cfg_qpc_i),
      .load_i        (c_load),
      .valid_o       (p_valid),
      .prep_o        (prep)
  );

  // commit stage
  lug_sched_commit #(
      .IftCheck(IftCheck)
  ) u_commit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (now_i),
      .odd_i        (odd_i),
      .prep_valid_i (p_valid),
      .prep_i       (prep),
      .load_o       (c_load),
      .close_valid_i(close_valid_i),
      .close_qp_i   (close_qp_i),
      .yield_i      (yield_i),
      .slot_taken_i (slot_taken_i),
      .cfg_write_i  (cfg_write_i),
      .cfg_qp_i     (cfg_qp_i),
      .cfg_qpc_i    (cfg_qpc_i),
      .row_we_o     (row_we_o),
      .row_qp_o     (row_qp_o),
      .row_o        (row_o),
      .busy_valid_o (busy_valid_o),
      .busy_qp_o    (busy_qp_o),
      .c_valid_o    (c_valid),
      .c_op_o       (c_op),
      .c_row_o      (c_row),
      .c_imm_o      (c_imm),
      .c_local_o    (c_local),
      .c_remote_o   (c_remote),
      .c_remaining_o(c_remaining),
      .c_bytes_o    (c_bytes),
      .c_span_o     (c_span),
      .c_mtu_o      (c_mtu),
      .fb_valid_o   (fb_valid_o),
      .fb_ready_i   (fb_ready_i),
      .fb_o         (fb_o),
      .push_valid_o (push_valid_o),
      .push_ready_i (push_ready_i),
      .push_qp_o    (push_qp_o),
      .emit_o       (emit),
      .emit_ready_i (emit_ready),
      .cmd_o        (cmd),
      .done_valid_o (done_push),
      .done_ready_i (done_push_ready),
      .done_o       (done),
      .ift_free_i   (ift_free),
      .blk_free_i   (blk_free),
      .line_free_i  (line_free),
      .alloc_pos_i  (alloc_pos),
      .take_ift_o   (take_ift),
      .take_blk_o   (take_blk),
      .take_lines_o (take_lines),
      .lines_o      (lines),
      .take_pin_o   (take_pin),
      .pin_pos_o    (pin_pos),
      .half_i       (half),
      .reread_o     (reread_o),
      .reread_idx_o (reread_idx_o),
      .ift_rd_i     (ift_rd_i),
      .stats_o      (stats_o)
  );

  // first half of every commit slot
  lug_sched_half u_half (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .odd_i      (odd_i),
      .valid_i    (c_valid),
      .op_i       (c_op),
      .row_i      (c_row),
      .imm_i      (c_imm),
      .local_i    (c_local),
      .remote_i   (c_remote),
      .remaining_i(c_remaining),
      .done_i     (c_bytes),
      .span_i     (c_span),
      .mtu_i      (c_mtu),
      .room_i     (room),
      .alloc_line_i(alloc_pos[LineW-1:0]),
      .pin_count_i(pin_count),
      .tag_match_i(tag_match),
      .tag_lap_i  (tag_lap),
      .lines_o    (room_lines),
      .half_o     (half)
  );

  // credits and pins
  lug_sched_credits u_credits (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .take_ift_i   (take_ift),
      .take_blk_i   (take_blk),
      .take_lines_i (take_lines),
      .lines_i      (lines),
      .take_pin_i   (take_pin),
      .pin_pos_i    (pin_pos),
      .ift_ret_i    (ift_ret_i),
      .blk_ret_i    (blk_ret_i),
      .line_ret_i   (line_ret_i),
      .pin_release_i(pin_release_i),
      .room_lines_i (room_lines),
      .room_o       (room),
      .ift_free_o   (ift_free),
      .blk_free_o   (blk_free),
      .line_free_o  (line_free),
      .alloc_pos_o  (alloc_pos),
      .pin_count_o  (pin_count)
  );

  assign credits_o = '{
          ift_free: ift_free,
          line_free: line_free,
          blk_free: blk_free,
          pins: 4'(pin_count)
      };

  // owner tags of the payload lines, looked up as a retransmit moves from P to C
  lug_sched_tags u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(take_lines),
      .alloc_pos_i  (alloc_pos),
      .alloc_lines_i(lines),
      .tag_valid_i  (tag_valid_i),
      .tag_i        (tag_i),
      .look_valid_i (odd_i && p_valid && prep.entry.op.kind == OpRetx),
      .look_load_i  (c_load),
      .look_line_i  (prep.entry.op.retx.line),
      .look_qp_i    (prep.entry.op.retx.qp),
      .look_psn_i   (prep.entry.op.retx.psn),
      .look_match_o (tag_match),
      .look_lap_o   (tag_lap)
  );

  // two commands deep like a FIFO, with cmd_o straight from a register
  lug_skid #(
      .Width($bits(tx_cmd_t))
  ) u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (emit_ready),
      .in_data_i  (cmd),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (cmd_o)
  );

  lug_fifo #(
      .Depth(DoneQueueDepth),
      .Width($bits(msg_done_t))
  ) u_done_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(done_push),
      .push_ready_o(done_push_ready),
      .push_data_i (done),
      .pop_valid_o (done_valid_o),
      .pop_ready_i (done_ready_i),
      .pop_data_o  (done_o),
      .count_o     (done_count)
  );

  // commands against the row they were committed from
  assign imm_in_flight = c_row.imm_msn - c_row.imm_done;

  `LUG_ASSERT(data_below_edge, !(emit && cmd.kind == CmdData) || psn_lt(cmd.psn, c_row.edge_psn))
  `LUG_ASSERT(retx_below_edge, !(emit && cmd.kind == CmdRtx) || psn_lt(cmd.psn, c_row.edge_psn))
  `LUG_ASSERT(
      imm_limit_kept,
      !(emit && cmd.kind == CmdData && cmd.first && cmd.imm) || imm_in_flight < c_row.imm_limit)
  `LUG_ASSERT(command_of_stage_op, !emit || (c_valid && cmd.qp == c_op.qp))
  `LUG_ASSERT(one_op_per_qp, !(p_valid && c_valid && prep.entry.op.qp == c_op.qp))
  `LUG_ASSERT(resident_line_tagged, !(emit && cmd.kind == CmdRtx && cmd.resident) || tag_match)
  `LUG_ASSERT(done_count_in_range, 32'(done_count) <= DoneQueueDepth)

endmodule
