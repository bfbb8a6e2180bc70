`include "lug_assert.svh"

module lug_sched_commit
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    parameter bit IftCheck = 1'b1
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [TsW-1:0] now_i,
    input logic           odd_i,

    input  logic        prep_valid_i,
    input  sched_prep_t prep_i,
    output logic        load_o,

    input logic           close_valid_i,
    input logic [QpW-1:0] close_qp_i,
    input logic           yield_i,
    input logic           slot_taken_i,

    input logic                 cfg_write_i,
    input logic       [QpW-1:0] cfg_qp_i,
    input sched_qpc_t           cfg_qpc_i,

    output logic                               row_we_o,
    output logic       [     QpW-1:0]          row_qp_o,
    output sched_row_t                         row_o,
    output logic       [         1:0]          busy_valid_o,
    output logic       [         1:0][QpW-1:0] busy_qp_o,
    output logic                               c_valid_o,
    output sched_op_t                          c_op_o,
    output sched_row_t                         c_row_o,
    output logic                               c_imm_o,
    output logic       [AxiAddrW-1:0]          c_local_o,
    output logic       [        63:0]          c_remote_o,
    output logic       [ MsgLenW-1:0]          c_remaining_o,
    output logic       [ MsgLenW-1:0]          c_bytes_o,
    output logic       [    PsnW-1:0]          c_span_o,
    output logic       [ PktLenW-1:0]          c_mtu_o,

    output logic      fb_valid_o,
    input  logic      fb_ready_i,
    output sched_fb_t fb_o,

    output logic           push_valid_o,
    input  logic           push_ready_i,
    output logic [QpW-1:0] push_qp_o,

    output logic    emit_o,
    input  logic    emit_ready_i,
    output tx_cmd_t cmd_o,

    output logic      done_valid_o,
    input  logic      done_ready_i,
    output msg_done_t done_o,

    input  logic [  IftW:0] ift_free_i,
    input  logic [  BlkW:0] blk_free_i,
    input  logic [ LineW:0] line_free_i,
    input  logic [PosW-1:0] alloc_pos_i,
    output logic            take_ift_o,
    output logic            take_blk_o,
    output logic            take_lines_o,
    output logic [ LineW:0] lines_o,
    output logic            take_pin_o,
    output logic [PosW-1:0] pin_pos_o,

    input sched_half_t half_i,

    output logic                  reread_o,
    output logic       [IftW-1:0] reread_idx_o,
    input  ift_state_t            ift_rd_i,

    output sched_stats_t stats_o
);

  // commit stage
  logic                      c_load;
  logic                      c_valid_q;
  sched_op_t                 c_op_q;
  sched_row_t                c_row_q;
  sched_msg_t                c_msg_q;
  logic                      c_has_msg_q;
  logic                      c_stop_q;
  logic       [AxiAddrW-1:0] c_local_q;
  logic       [        63:0] c_remote_q;
  logic       [ MsgLenW-1:0] c_remaining_q;
  logic       [ MsgLenW-1:0] c_done_q;
  logic       [    PsnW-1:0] c_span_q;
  logic       [ PktLenW-1:0] c_mtu_q;
  logic       [         7:0] c_sent_q;
  logic                      cfg_hit_p;
  logic                      cfg_hit_c;

  logic                      stale;

  // second half decisions
  logic                      finish;
  logic                      write_back;
  sched_row_t                row_next;
  logic                      emit;
  tx_cmd_t                   cmd;
  logic                      done_push;
  msg_done_t                 done;
  logic                      fb_push;
  sched_fb_t                 fb;
  logic                      push;
  logic                      take_ift;
  logic                      take_blk;
  logic                      take_lines;
  logic                      take_pin;
  logic                      data_ok;
  logic                      slot_ok;
  logic                      queues_ok;
  logic                      commit_ok;
  logic                      prep_other;
  logic                      other_near;
  logic                      lines_ok;
  logic                      step;
  logic                      yield_eff;
  logic                      count_release;
  logic                      count_release_drop;
  logic                      count_err;
  logic                      count_retx_drop;
  logic                      count_retx_stale;
  logic       [    PsnW-1:0] first_psn;
  logic       [ ImmMsnW-1:0] msg_imm_msn;

  assign c_load = odd_i && prep_valid_i && (!c_valid_q || finish);
  assign load_o = c_load;

  // a context write also lands in the row copies of P and C
  assign cfg_hit_p = cfg_write_i && prep_valid_i && prep_i.entry.op.qp == cfg_qp_i;
  assign cfg_hit_c = cfg_write_i && c_valid_q && c_op_q.qp == cfg_qp_i;

  // commit registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (c_load) begin
      c_valid_q <= 1'b1;
    end else if (finish) begin
      c_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_op_q <= prep_i.entry.op;
      c_row_q <= prep_i.entry.row;
      c_row_q.deficit <= prep_i.deficit;
      c_msg_q <= prep_i.msg;
      c_has_msg_q <= prep_i.entry.need_msg;
      c_stop_q <= prep_i.entry.stop || (close_valid_i && close_qp_i == prep_i.entry.op.qp);
      c_local_q <= prep_i.local_addr;
      c_remote_q <= prep_i.remote_va;
      c_remaining_q <= prep_i.len - prep_i.offset;
      c_done_q <= prep_i.offset;
      c_span_q <= prep_i.span;
      c_mtu_q <= prep_i.mtu;
      c_sent_q <= '0;
    end else if (c_valid_q) begin
      // Packet addresses are the message's addresses plus the bytes done, summed in the first
      // half, and the remaining length after a packet is found there too. No wide adder then
      // sits behind the late load and step selects.
      if (step) begin
        c_row_q <= row_next;
        c_done_q <= c_done_q + MsgLenW'(half_i.len);
        c_remaining_q <= half_i.rest;
        c_sent_q <= c_sent_q + 1'b1;
      end
      if (close_valid_i && close_qp_i == c_op_q.qp) begin
        c_stop_q <= 1'b1;
      end
    end
    if (c_load ? cfg_hit_p : cfg_hit_c) begin
      c_row_q.mtu <= cfg_qpc_i.mtu;
      c_row_q.quantum <= cfg_qpc_i.quantum;
      c_row_q.mpr_max_blocks <= cfg_qpc_i.mpr_max_blocks;
      c_row_q.imm_ring_log2 <= cfg_qpc_i.imm_ring_log2;
    end
  end

  // a QP whose commit finishes in this cycle may be admitted in the next
  assign busy_valid_o = {c_valid_q && !finish, prep_valid_i};
  assign busy_qp_o = {c_op_q.qp, prep_i.entry.op.qp};

  // work other than data waits behind this turn
  assign prep_other = prep_valid_i && prep_i.entry.op.kind != OpTurn;
  assign yield_eff = yield_i || (prep_other && !prep_i.entry.op.no_path);

  // The in-flight entry was read as the retransmit left R. While it waits in C, the entry is read
  // again in every first half, and the registered answer decides the following slots. The answer
  // arrives late in its cycle, so it is never used before it is registered.
  logic c_stale_q;
  logic reread_q;

  assign reread_o = IftCheck && !odd_i && c_valid_q && c_op_q.kind == OpRetx;
  assign reread_idx_o = c_op_q.retx.ift;
  assign stale = IftCheck && c_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reread_q <= 1'b0;
    end else begin
      reread_q <= reread_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_stale_q <= prep_i.entry.stale;
    end else if (reread_q) begin
      c_stale_q <= !(ift_rd_i.live && ift_rd_i.gen == c_op_q.retx.gen &&
                     ift_rd_i.psn == c_op_q.retx.psn);
    end
  end

  // second half, on odd cycles
  assign slot_ok   = !slot_taken_i && emit_ready_i;
  // A full done queue holds the turn only while nothing else waits. An operation waiting at
  // admission can be the error marker whose flush drains the queue, or the work event that the
  // work engine's full event queue waits to hand over before it takes done events again, so the
  // turn yields to it.
  assign other_near = yield_i || prep_other;
  assign queues_ok  = push_ready_i && fb_ready_i && (done_ready_i || other_near);
  // a turn whose commit waits for a credit yields to waiting work
  assign commit_ok  = slot_ok && data_ok && done_ready_i;
  assign lines_ok  = line_free_i >= half_i.lines && half_i.room_ok;
  assign data_ok   = ift_free_i != '0 && (blk_free_i != '0 || !half_i.new_block) && lines_ok;
  assign first_psn = half_i.first ? c_row_q.next_psn : c_row_q.msg_first_psn;
  // a plain Write carries WriteIMM number 0
  always_comb begin
    msg_imm_msn = '0;
    if (c_msg_q.imm) begin
      msg_imm_msn = half_i.first ? c_row_q.imm_msn : c_row_q.imm_msn - 1'b1;
    end
  end

  always_comb begin
    finish = 1'b0;
    write_back = 1'b0;
    row_next = c_row_q;
    emit = 1'b0;
    cmd = '0;
    cmd.qp = c_op_q.qp;
    cmd.ts = now_i;
    done_push = 1'b0;
    done = '0;
    fb_push = 1'b0;
    fb = '{kind: FbTurnEnd, qp: c_op_q.qp, hold: 1'b0, turn_end: 1'b0};
    push = 1'b0;
    take_ift = 1'b0;
    take_blk = 1'b0;
    take_lines = 1'b0;
    take_pin = 1'b0;
    step = 1'b0;
    count_release = 1'b0;
    count_release_drop = 1'b0;
    count_err = 1'b0;
    count_retx_drop = 1'b0;
    count_retx_stale = 1'b0;

    // the cursor table port belongs to a context write in its cycle, so nothing finishes then
    if (c_valid_q && odd_i && half_i.valid && !cfg_write_i) begin
      case (c_op_q.kind)
        OpTurn: begin
          if (!queues_ok) begin
            finish = 1'b0;
          end else if (c_stop_q || c_row_q.state != QpReady) begin
            finish  = 1'b1;
            fb_push = 1'b1;
          end else if (!c_has_msg_q) begin
            finish = 1'b1;
            push   = 1'b1;
          end else if (c_row_q.msg_done) begin
            // the list was empty last time; take the link if it has been filled
            finish = 1'b1;
            if (c_msg_q.next_valid) begin
              row_next.msg = c_msg_q.next;
              row_next.msg_done = 1'b0;
              row_next.offset = '0;
              row_next.link_wait = 1'b0;
              push = 1'b1;
            end else begin
              row_next.link_wait = 1'b1;
              fb_push = 1'b1;
              fb.kind = FbPoll;
              fb.turn_end = 1'b1;
            end
          end else if (!half_i.edge_ok) begin
            row_next.edge_wait = 1'b1;
            finish = 1'b1;
            fb_push = 1'b1;
            fb.hold = 1'b1;
          end else if (!half_i.imm_ok) begin
            row_next.imm_wait = 1'b1;
            finish = 1'b1;
            fb_push = 1'b1;
            fb.hold = 1'b1;
          end else if (yield_eff && (c_sent_q != '0 || !commit_ok)) begin
            finish = 1'b1;
            push   = 1'b1;
          end else if (commit_ok) begin
            emit = 1'b1;
            step = 1'b1;
            take_ift = 1'b1;
            take_blk = half_i.new_block;
            take_lines = 1'b1;
            cmd.kind = CmdData;
            cmd.psn = c_row_q.next_psn;
            cmd.last_psn = half_i.last_psn;
            cmd.first = half_i.first;
            cmd.last = half_i.last;
            cmd.imm = c_msg_q.imm;
            cmd.imm_data = c_msg_q.imm_data;
            cmd.imm_msn = msg_imm_msn;
            cmd.msg = c_row_q.msg;
            cmd.offset = c_row_q.offset;
            cmd.local_addr = half_i.local_addr;
            cmd.remote_va = half_i.remote_va;
            cmd.rkey = c_msg_q.rkey;
            cmd.msg_len = c_msg_q.len;
            cmd.len = half_i.len;
            cmd.new_block = half_i.new_block;
            cmd.line = alloc_pos_i[LineW-1:0];
            cmd.lap = alloc_pos_i[PosW-1:LineW];
            cmd.lines = half_i.lines;

            row_next.next_psn = c_row_q.next_psn + 1'b1;
            row_next.offset = c_row_q.offset + MsgLenW'(half_i.len);
            row_next.deficit = c_row_q.deficit - DeficitW'(half_i.len);
            row_next.need_block = 1'b0;
            row_next.stat_pkts = c_row_q.stat_pkts + 1'b1;
            row_next.stat_bytes = c_row_q.stat_bytes + 48'(half_i.len);
            if (half_i.first) begin
              row_next.msg_first_psn = c_row_q.next_psn;
              if (c_msg_q.imm) begin
                row_next.imm_msn = c_row_q.imm_msn + 1'b1;
              end
            end

            if (half_i.last) begin
              done_push = 1'b1;
              done = '{
                  qp: c_op_q.qp,
                  msg: c_row_q.msg,
                  first_psn: first_psn,
                  last_psn: half_i.last_psn,
                  imm: c_msg_q.imm,
                  imm_msn: msg_imm_msn
              };
              finish = 1'b1;
              if (c_msg_q.next_valid) begin
                row_next.msg = c_msg_q.next;
                row_next.offset = '0;
                push = 1'b1;
              end else begin
                row_next.msg_done = 1'b1;
                row_next.link_wait = 1'b1;
                fb_push = 1'b1;
                fb.kind = FbPoll;
                fb.turn_end = 1'b1;
              end
            end else if (half_i.spent) begin
              finish = 1'b1;
              push   = 1'b1;
            end
          end
          write_back = finish;
        end

        OpRetx: begin
          if (c_row_q.state != QpReady || !half_i.edge_ok) begin
            finish = 1'b1;
            count_retx_drop = 1'b1;
          end else if (stale) begin
            // acknowledged or reallocated since the tracker queued it
            finish = 1'b1;
            count_retx_stale = 1'b1;
          end else if (slot_ok && (half_i.resident || lines_ok)) begin
            emit = 1'b1;
            finish = 1'b1;
            write_back = 1'b1;
            take_lines = !half_i.resident;
            take_pin = half_i.resident;
            cmd.kind = CmdRtx;
            cmd.psn = c_op_q.retx.psn;
            cmd.last_psn = c_op_q.retx.last_psn;
            cmd.first = c_op_q.retx.first;
            cmd.last = c_op_q.retx.last;
            cmd.imm = c_msg_q.imm;
            cmd.imm_data = c_msg_q.imm_data;
            cmd.imm_msn = c_op_q.retx.imm_msn;
            cmd.msg = c_op_q.retx.msg;
            cmd.offset = c_op_q.retx.offset;
            cmd.local_addr = half_i.local_addr;
            cmd.remote_va = half_i.remote_va;
            cmd.rkey = c_msg_q.rkey;
            cmd.msg_len = c_msg_q.len;
            cmd.len = c_op_q.retx.len;
            cmd.attempt = c_op_q.retx.attempt;
            cmd.ift = c_op_q.retx.ift;
            cmd.gen = c_op_q.retx.gen;
            cmd.resident = half_i.resident;
            cmd.line = half_i.resident ? c_op_q.retx.line : alloc_pos_i[LineW-1:0];
            cmd.lap = half_i.resident ? half_i.line_lap : alloc_pos_i[PosW-1:LineW];
            cmd.lines = half_i.lines;
            cmd.avoid_valid = 1'b1;
            cmd.avoid_path = c_op_q.retx.orig_path;
            row_next.stat_retx = c_row_q.stat_retx + 1'b1;
          end
        end

        OpRelease: begin
          // confirm only if nothing was committed since the tracker asked
          if (c_row_q.state != QpReady || c_row_q.need_block || c_row_q.next_psn != c_op_q.psn)
          begin
            finish = 1'b1;
            count_release_drop = 1'b1;
          end else if (slot_ok) begin
            emit = 1'b1;
            finish = 1'b1;
            write_back = 1'b1;
            cmd.kind = CmdRelease;
            cmd.psn = c_row_q.next_psn;
            row_next.need_block = 1'b1;
            count_release = 1'b1;
          end
        end

        OpEdge, OpImmCpl: begin
          if (c_op_q.kind == OpEdge) begin
            row_next.edge_psn  = c_op_q.psn;
            row_next.imm_limit = c_op_q.imm_limit;
          end else begin
            row_next.imm_done = c_row_q.imm_done + 1'b1;
          end
          row_next.edge_wait = c_row_q.edge_wait && !psn_lt(c_row_q.next_psn, row_next.edge_psn);
          row_next.imm_wait = c_row_q.imm_wait &&
              !(c_row_q.imm_msn - row_next.imm_done < row_next.imm_limit);
          fb.kind = FbUnhold;
          fb_push = (c_row_q.edge_wait || c_row_q.imm_wait) && !row_next.edge_wait &&
              !row_next.imm_wait && !c_row_q.link_wait;
          if (fb_ready_i || !fb_push) begin
            finish = 1'b1;
            write_back = 1'b1;
          end else begin
            fb_push = 1'b0;
          end
        end

        OpHead: begin
          row_next.msg_valid = 1'b1;
          row_next.msg_done = 1'b0;
          row_next.msg = c_op_q.head;
          row_next.offset = '0;
          row_next.link_wait = 1'b0;
          fb.kind = FbUnhold;
          fb_push = c_row_q.link_wait && !c_row_q.edge_wait && !c_row_q.imm_wait;
          if (fb_ready_i || !fb_push) begin
            finish = 1'b1;
            write_back = 1'b1;
          end else begin
            fb_push = 1'b0;
          end
        end

        OpInit: begin
          // a new connection starts from its own PSN, so the old edge is not kept
          row_next.state = QpReady;
          row_next.next_psn = c_op_q.psn;
          row_next.msg_first_psn = c_op_q.psn;
          row_next.imm_msn = '0;
          row_next.imm_done = '0;
          row_next.imm_limit = 16'(32'd1 << c_row_q.imm_ring_log2);
          row_next.edge_psn = half_i.init_edge;
          row_next.deficit = '0;
          row_next.need_block = 1'b1;
          row_next.edge_wait = 1'b0;
          row_next.imm_wait = 1'b0;
          row_next.link_wait = 1'b0;
          row_next.stat_pkts = '0;
          row_next.stat_bytes = '0;
          row_next.stat_retx = '0;
          finish = 1'b1;
          write_back = 1'b1;
        end

        OpError: begin
          if (c_row_q.state == QpError) begin
            finish = 1'b1;
          end else if (slot_ok) begin
            emit = 1'b1;
            finish = 1'b1;
            write_back = 1'b1;
            cmd.kind = CmdErr;
            // a marker sends no immediate, so imm_msn carries the error code to the tracker
            cmd.imm_msn = ImmMsnW'(c_op_q.head);
            row_next.state = QpError;
            count_err = 1'b1;
          end
        end

        OpReset: begin
          row_next.state = QpReset;
          row_next.msg_valid = 1'b0;
          row_next.msg_done = 1'b0;
          row_next.edge_wait = 1'b0;
          row_next.imm_wait = 1'b0;
          row_next.link_wait = 1'b0;
          finish = 1'b1;
          write_back = 1'b1;
        end

        OpPoll: begin
          // a poll stopped by a has-work close ignores its response, which may be of a freed
          // message
          if (c_has_msg_q && !c_stop_q && c_row_q.msg_done && c_msg_q.next_valid) begin
            row_next.msg = c_msg_q.next;
            row_next.msg_done = 1'b0;
            row_next.offset = '0;
          end
          row_next.link_wait = c_has_msg_q && !c_stop_q && c_row_q.link_wait && row_next.msg_done;
          if (row_next.link_wait) begin
            fb_push = 1'b1;
            fb.kind = FbPoll;
          end else if (c_row_q.link_wait && !c_row_q.edge_wait && !c_row_q.imm_wait) begin
            fb_push = 1'b1;
            fb.kind = FbUnhold;
          end
          if (fb_ready_i || !fb_push) begin
            finish = 1'b1;
            write_back = 1'b1;
          end else begin
            fb_push = 1'b0;
          end
        end

        default: begin
          finish = 1'b1;
        end
      endcase
    end
  end

  assign row_we_o = write_back;
  assign row_qp_o = c_op_q.qp;
  assign row_o = row_next;

  assign fb_valid_o = fb_push;
  assign fb_o = fb;
  assign push_valid_o = push;
  assign push_qp_o = c_op_q.qp;

  assign c_valid_o = c_valid_q;
  assign c_op_o = c_op_q;
  assign c_row_o = c_row_q;
  assign c_imm_o = c_msg_q.imm;
  assign c_local_o = c_local_q;
  assign c_remote_o = c_remote_q;
  assign c_remaining_o = c_remaining_q;
  assign c_bytes_o = c_done_q;
  assign c_span_o = c_span_q;
  assign c_mtu_o = c_mtu_q;
  assign emit_o = emit;
  assign cmd_o = cmd;
  assign done_valid_o = done_push;
  assign done_o = done;
  assign take_ift_o = take_ift;
  assign take_blk_o = take_blk;
  assign take_lines_o = take_lines;
  assign lines_o = half_i.lines;
  assign take_pin_o = take_pin;
  assign pin_pos_o = {half_i.line_lap, c_op_q.retx.line};

  // unit counters
  lug_sched_stats u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .data_i        (emit && cmd.kind == CmdData),
      .data_len_i    (half_i.len),
      .retx_i        (emit && cmd.kind == CmdRtx),
      .pin_i         (take_pin),
      .ctrl_i        (slot_taken_i),
      .release_i     (count_release),
      .release_drop_i(count_release_drop),
      .err_i         (count_err),
      .retx_drop_i   (count_retx_drop),
      .retx_stale_i  (count_retx_stale),
      .retx_no_path_i(emit && cmd.kind == CmdRtx && c_op_q.no_path),
      .stats_o       (stats_o)
  );

  // invariants
  `LUG_ASSERT(emit_has_room, !emit || emit_ready_i)
  `LUG_ASSERT(done_has_room, !done_push || done_ready_i)
  `LUG_ASSERT(fb_has_room, !fb_push || fb_ready_i)
  `LUG_ASSERT(push_has_room, !push || push_ready_i)
  `LUG_ASSERT(
      edge_within_window,
      !(write_back && row_next.state == QpReady) || row_next.edge_psn - row_next.next_psn <= PsnW'(MaxMprBlocks * BlockPsns))
  `LUG_ASSERT(edge_never_back,
              !(write_back && c_op_q.kind == OpEdge && c_row_q.state == QpReady) || !psn_lt(
              c_op_q.psn, c_row_q.edge_psn))
  `LUG_ASSERT(spent_as_computed, !(emit && cmd.kind == CmdData) || half_i.spent == ($signed
              (row_next.deficit) <= 0))
  `LUG_ASSERT(stale_retx_not_sent, !(emit && cmd.kind == CmdRtx && stale))
  `LUG_ASSERT(commit_on_odd, !(emit || write_back) || odd_i)
  `LUG_ASSERT(port_left_to_cfg, !(write_back && cfg_write_i))
  `LUG_ASSERT(no_commit_on_control_slot, !(emit && slot_taken_i))
  `LUG_COVER(resident_retx, take_pin)
  `LUG_COVER(stale_retx_dropped, count_retx_stale)
  `LUG_COVER(start_psn_nonzero, write_back && c_op_q.kind == OpInit && c_op_q.psn != '0)
  `LUG_COVER(non_resident_retx, c_op_q.kind == OpRetx && take_lines)
  `LUG_COVER(turn_yields, c_valid_q && c_op_q.kind == OpTurn && yield_eff && finish && push)
  `LUG_COVER(edge_hold, fb_push && fb.hold)

endmodule
