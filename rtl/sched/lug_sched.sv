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

  localparam int unsigned RetxAgeLimit = 8;
  localparam int unsigned MsgRspDepth = 8;

  typedef enum logic [3:0] {
    SelNone,
    SelGateOp,
    SelCfgAged,
    SelRetx,
    SelEdge,
    SelImm,
    SelRelease,
    SelCfg,
    SelTurn
  } sel_e;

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

  // admission: the operation of an even cycle is chosen in the odd cycle before it from what the
  // channels offer then, so every ready comes from a register
  logic admit_ok;
  logic admit_room;
  logic tq_room_next;
  logic msg_req_room_next;
  logic [InFlightSlots-1:0] busy_valid;
  logic [InFlightSlots-1:0][QpW-1:0] busy_qp;
  logic gate_op_ok;
  logic retx_ok;
  logic edge_ok;
  logic imm_ok;
  logic release_ok;
  logic turn_ok;
  logic nondata_valid;
  logic nondata_valid_q;
  logic nondata_ok;
  sel_e sel;
  sel_e sel_q;
  logic [QpW-1:0] admit_qp;
  logic [QpW-1:0] admit_qp_q;
  sched_op_t admit_op;
  logic admit;

  function automatic logic is_busy(input logic [QpW-1:0] qp, input logic [InFlightSlots-1:0] valid,
                                   input logic [InFlightSlots-1:0][QpW-1:0] qps);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < InFlightSlots; i++) begin
      hit |= valid[i] && qps[i] == qp;
    end
    return hit;
  endfunction

  // QPs whose path gate is closed, as the path manager last reported
  logic [NumQp-1:0] path_closed_q;
  logic retx_held;
  logic retx_aged;
  logic [$clog2(RetxAgeLimit+1)-1:0] retx_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_closed_q <= '0;
    end else begin
      if (qp_evt_valid_i && qp_evt_ready_o && qp_evt_i.state == QpReset) begin
        path_closed_q[qp_evt_i.qp] <= 1'b0;
      end
      if (path_gate_valid_i && path_gate_ready_o) begin
        path_closed_q[path_gate_i.qp] <= !path_gate_i.open;
      end
    end
  end

  // The path-closed bit is looked up with the offer's QP of the cycle before, since the offer
  // arrives late in its cycle. An
  // offer in its first cycle is taken as having a path unless its QP is the one last held, which
  // covers the tracker offering the same QP again as soon as it comes back.
  logic [QpW-1:0] held_qp_q;
  logic last_valid_q;
  logic [QpW-1:0] last_qp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_qp_q <= '0;
    end else if (retx_valid_i && retx_held) begin
      last_valid_q <= 1'b1;
      last_qp_q <= retx_i.qp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_qp_q <= '0;
    end else begin
      held_qp_q <= retx_i.qp;
    end
  end

  // A retransmit of a QP without a path would only come back from the path manager, so it
  // waits in the tracker's offer while data goes. It is taken after RetxAgeLimit slots anyway,
  // so the retransmits of other QPs queued behind it still move.
  assign retx_held = (path_closed_q[held_qp_q] && held_qp_q == retx_i.qp) ||
      (last_valid_q && path_closed_q[last_qp_q] && last_qp_q == retx_i.qp);
  assign retx_aged = 32'(retx_age_q) >= RetxAgeLimit;

  // a retransmit taken without a path does not make data yield either
  logic retx_held_q;

  always_ff @(posedge clk_i) begin
    retx_held_q <= retx_held;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retx_age_q <= '0;
    end else if (!retx_valid_i || !retx_held || retx_ready_o) begin
      retx_age_q <= '0;
    end else if (odd_q && !retx_aged) begin
      retx_age_q <= retx_age_q + 1'b1;
    end
  end

  // busy_valid holds the QPs still in flight in the next cycle
  assign gate_op_ok = gate_op_valid && !is_busy(gate_op.qp, busy_valid, busy_qp);
  assign retx_ok = retx_valid_i && (!retx_held || retx_aged) && !is_busy(
      retx_i.qp, busy_valid, busy_qp
  );
  assign edge_ok = edge_evt_valid_i && !is_busy(edge_evt_i.qp, busy_valid, busy_qp);
  assign imm_ok = imm_cpl_valid_i && !is_busy(imm_cpl_qp_i, busy_valid, busy_qp);
  assign release_ok = release_valid_i && !is_busy(release_i.qp, busy_valid, busy_qp);
  assign nondata_valid = gate_op_valid || (retx_valid_i && !retx_held) || edge_evt_valid_i ||
      imm_cpl_valid_i || release_valid_i;
  // data waits for any other operation that can go now; one held back by a busy QP does not
  // block turns of other QPs
  assign nondata_ok = gate_op_ok || retx_ok || edge_ok || imm_ok || release_ok;
  assign turn_ok = turn_valid && !nondata_ok && !is_busy(turn_qp, busy_valid, busy_qp);
  assign admit_room = tq_room_next && msg_req_room_next;
  assign admit_ok = odd_q && admit_room;

  // A configuration request takes the cursor table port of a slot that admission leaves free,
  // or of any slot once it has waited CfgAgeLimit slots. It never enters the pipeline, so a
  // commit that waits for credits cannot hold it.
  always_comb begin
    sel = SelNone;
    admit_qp = turn_qp;
    if (!odd_q) begin
      sel = SelNone;
    end else if (cfg_aged) begin
      sel = SelCfgAged;
    end else if (!admit_room) begin
      sel = cfg_op_pending ? SelCfg : SelNone;
    end else if (gate_op_ok) begin
      sel = SelGateOp;
      admit_qp = gate_op.qp;
    end else if (retx_ok) begin
      sel = SelRetx;
      admit_qp = retx_i.qp;
    end else if (edge_ok) begin
      sel = SelEdge;
      admit_qp = edge_evt_i.qp;
    end else if (imm_ok) begin
      sel = SelImm;
      admit_qp = imm_cpl_qp_i;
    end else if (release_ok) begin
      sel = SelRelease;
      admit_qp = release_i.qp;
    end else if (cfg_op_pending) begin
      sel = SelCfg;
    end else if (turn_ok) begin
      sel = SelTurn;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= SelNone;
      nondata_valid_q <= 1'b0;
    end else begin
      sel_q <= sel;
      nondata_valid_q <= nondata_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    admit_qp_q <= admit_qp;
  end

  assign admit = !(sel_q inside {SelNone, SelCfg, SelCfgAged});
  assign cfg_read = sel_q inside {SelCfg, SelCfgAged};
  assign gate_op_ready = sel_q == SelGateOp;
  assign retx_ready_o = sel_q == SelRetx;
  assign edge_evt_ready_o = sel_q == SelEdge;
  assign imm_cpl_ready_o = sel_q == SelImm;
  assign release_ready_o = sel_q == SelRelease;
  assign turn_ready = sel_q == SelTurn;

  always_comb begin
    admit_op = '0;
    admit_op.kind = OpTurn;
    admit_op.qp = admit_qp_q;
    admit_op.retx = retx_i;
    admit_op.psn = edge_evt_i.edge_psn;
    admit_op.imm_limit = edge_evt_i.imm_limit;
    admit_op.head = gate_op.head;
    case (sel_q)
      SelGateOp: begin
        admit_op.kind = gate_op.kind;
        admit_op.psn  = gate_op.psn;
      end
      SelRetx: begin
        admit_op.kind = OpRetx;
        admit_op.no_path = retx_held_q;
      end
      SelEdge: admit_op.kind = OpEdge;
      SelImm:  admit_op.kind = OpImmCpl;
      SelRelease: begin
        admit_op.kind = OpRelease;
        admit_op.psn  = release_i.next_psn;
      end
      default: ;
    endcase
  end

  // cursor table, single port: reads on even cycles, write-backs on odd cycles; the
  // configuration lane reads in an even cycle and writes in the odd cycle after it
  logic row_we;
  logic [QpW-1:0] row_write_qp;
  sched_row_t row_write;
  logic [RowW-1:0] row_rdata;
  logic [NumQp-1:0] row_valid_q;
  logic [QpW-1:0] row_port_qp;

  assign row_port_qp = (cfg_read || cfg_write) ? cfg_qp : (row_we ? row_write_qp : admit_qp_q);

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
      r_valid_q <= admit;
    end
  end

  // A poll queued before a has-work close is taken is stale until the head of the next chain
  // has been admitted, since the message it would read may already be freed.
  logic work_close_taken;
  logic [NumQp-1:0] poll_stale_q;

  assign work_close_taken = work_evt_valid_i && work_evt_ready_o && !work_evt_i.open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_stale_q <= '0;
    end else begin
      if (admit && admit_op.kind inside {OpHead, OpReset}) begin
        poll_stale_q[admit_qp_q] <= 1'b0;
      end
      if (work_close_taken) begin
        poll_stale_q[work_evt_i.qp] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit) begin
      r_op_q <= admit_op;
      r_stop_q <= (sel_q == SelTurn && turn_stop) || (close_valid && close_qp == admit_qp_q) ||
          (admit_op.kind == OpPoll && poll_stale_q[admit_qp_q]);
      r_row_valid_q <= row_valid_q[admit_qp_q];
    end
  end

  always_comb begin
    r_entry.op = r_op_q;
    r_entry.row = r_row_valid_q ? sched_row_t'(row_rdata) : '0;
    r_entry.stop = r_stop_q || (close_valid && close_qp == r_op_q.qp);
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
  logic msg_rsp_valid;
  logic msg_rsp_ready;
  msg_t msg_rsp;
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
      .pop_valid_o (msg_rsp_valid),
      .pop_ready_i (msg_rsp_ready),
      .pop_data_o  (msg_rsp),
      .count_o     (msg_rsp_count)
  );

  // turn queue
  logic tq_room;
  logic tq_push;
  logic tq_pop;
  logic tq_nonturn;
  logic tq_queued_nonturn;
  logic tq_head_valid;
  sched_entry_t tq_head;
  logic [MsgLenW-1:0] tq_head_offset;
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
  logic commit_reread;
  logic [IftW-1:0] commit_reread_idx;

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
  assign ift_rd_en_o = check_read || commit_reread;
  assign ift_rd_idx_o = check_read ? r_op_q.retx.ift : commit_reread_idx;

  lug_sched_tq u_tq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (tq_push),
      .push_entry_i (r_entry),
      .push_offset_i(r_offset),
      .pop_i        (tq_pop),
      .close_valid_i(close_valid),
      .close_qp_i   (close_qp),
      .mark_valid_i (check_q),
      .mark_slot_i  (check_slot_q),
      .mark_stale_i (check_stale),
      .cfg_write_i  (cfg_write),
      .cfg_qp_i     (cfg_qp),
      .cfg_qpc_i    (cfg_qpc),
      .head_valid_o (tq_head_valid),
      .head_o       (tq_head),
      .head_offset_o(tq_head_offset),
      .room_o       (tq_room),
      .room_next_o  (tq_room_next),
      .tail_o       (tq_tail),
      .nonturn_o    (tq_queued_nonturn),
      .busy_valid_o (tq_busy_valid),
      .busy_qp_o    (tq_busy_qp)
  );

  assign tq_nonturn = (r_valid_q && r_op_q.kind != OpTurn && !r_op_q.no_path) || tq_queued_nonturn;

  // commit stage
  logic [1:0] commit_busy_valid;
  logic [1:0][QpW-1:0] commit_busy_qp;
  logic slot_taken;
  logic yield;

  assign yield = nondata_valid_q || tq_nonturn;

  lug_sched_commit #(
      .IftCheck(IftCheck)
  ) u_commit (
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
  always_comb begin
    busy_valid = '0;
    busy_qp = '0;
    busy_valid[0] = r_valid_q;
    busy_qp[0] = r_op_q.qp;
    for (int i = 0; i < TurnQueueDepth; i++) begin
      busy_valid[1+i] = tq_busy_valid[i];
      busy_qp[1+i] = tq_busy_qp[i];
    end
    busy_valid[TurnQueueDepth+1] = commit_busy_valid[0];
    busy_qp[TurnQueueDepth+1] = commit_busy_qp[0];
    busy_valid[TurnQueueDepth+2] = commit_busy_valid[1];
    busy_qp[TurnQueueDepth+2] = commit_busy_qp[1];
  end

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
  `LUG_ASSERT(msg_req_count_in_range, 32'(msg_req_count) <= 2)
  `LUG_ASSERT(msg_rsp_count_in_range, 32'(msg_rsp_count) <= MsgRspDepth)
  `LUG_ASSERT(msg_rsp_never_refused, !msg_rsp_valid_i || msg_rsp_push_ready)
  `LUG_ASSERT(msg_req_taken, !msg_req_push || msg_req_push_ready)
  `LUG_ASSERT(tq_push_taken, !tq_push || tq_room)
  `LUG_ASSERT_ONEHOT0(row_port_shared, {admit, row_we, cfg_read, cfg_write})
  `LUG_ASSERT(cfg_write_after_lane_read, !cfg_write || !r_valid_q)
  `LUG_ASSERT(granted_retx_offered, sel_q != SelRetx || retx_valid_i)
  `LUG_ASSERT(granted_edge_offered, sel_q != SelEdge || edge_evt_valid_i)
  `LUG_ASSERT(granted_imm_offered, sel_q != SelImm || imm_cpl_valid_i)
  `LUG_ASSERT(granted_release_offered, sel_q != SelRelease || release_valid_i)
  `LUG_ASSERT(granted_op_as_chosen,
              sel_q != SelGateOp || (gate_op_valid && gate_op.qp == admit_qp_q))
  `LUG_ASSERT(granted_turn_as_chosen, sel_q != SelTurn || (turn_valid && turn_qp == admit_qp_q))
  `LUG_ASSERT(tq_room_as_predicted, !admit || tq_room)
  `LUG_ASSERT(msg_req_room_as_predicted, !admit || msg_req_push_ready)
  `LUG_ASSERT_HANDSHAKE(retx_offer_held, retx_valid_i, retx_ready_o, retx_i)
  `LUG_ASSERT_HANDSHAKE(edge_offer_held, edge_evt_valid_i, edge_evt_ready_o, edge_evt_i)
  `LUG_ASSERT_HANDSHAKE(imm_offer_held, imm_cpl_valid_i, imm_cpl_ready_o, imm_cpl_qp_i)
  `LUG_ASSERT_HANDSHAKE(release_offer_held, release_valid_i, release_ready_o, release_i)
  `LUG_ASSERT(admit_on_even, !admit || !odd_q)
  `LUG_ASSERT(one_entry_read, !(check_read && commit_reread))
  `LUG_ASSERT(one_qp_in_flight, !admit || !is_busy(admit_op.qp, busy_valid, busy_qp))
  `LUG_ASSERT(cfg_read_on_even, !cfg_read || !odd_q)
  `LUG_ASSERT_HANDSHAKE(cmd_hold, cmd_valid_o, cmd_ready_i, cmd_o)
  `LUG_ASSERT_HANDSHAKE(msg_req_hold, msg_req_valid_o, msg_req_ready_i, msg_req_o)
  `LUG_ASSERT_HANDSHAKE(msg_done_hold, msg_done_valid_o, msg_done_ready_i, msg_done_o)
  `LUG_ASSERT_KNOWN(cmd_valid_known, cmd_valid_o)
  `LUG_COVER(retx_waits_for_busy_qp, retx_valid_i && !retx_ok && admit_ok)
  `LUG_COVER(retx_held_without_path, retx_valid_i && retx_held && !retx_aged && admit_ok)
  `LUG_COVER(retx_taken_after_age, retx_ready_o && retx_held)

endmodule
