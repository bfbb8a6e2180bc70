`include "lug_assert.svh"

module lug_work_qpctl
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
#(
    parameter  int unsigned FlushTags = 8,
    localparam int unsigned FlushTagW = $clog2(FlushTags)
) (
    input logic clk_i,
    input logic rst_ni,

    // QP state events and flush requests
    input  logic                      qp_evt_valid_i,
    output logic                      qp_evt_ready_o,
    // the receive PSN belongs to the responder
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_state_evt_t             qp_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      flush_valid_i,
    output logic                      flush_ready_o,
    // a flush carries only the QP and the error code
    /* verilator lint_off UNUSEDSIGNAL */
    input  placed_evt_t               flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // a flush request still waits in the flush queue
    input  logic                      flush_queued_i,
    output logic          [NumQp-1:0] live_o,

    // QP of a context write waiting at the configuration port
    input  logic [QpW-1:0] cfg_qp_i,
    output logic           cfg_qp_busy_o,

    // SQ pipeline
    output logic                 sq_valid_o,
    input  logic                 sq_ready_i,
    output sq_ctl_t              sq_o,
    input  logic                 sq_done_i,
    input  logic    [SqIdxW-1:0] sq_remain_i,
    input  logic    [ChunkW-1:0] sq_count_i,
    input  err_code_e            sq_code_i,

    // list pipeline
    output logic                      list_valid_o,
    input  logic                      list_ready_i,
    output list_ctl_t                 list_o,
    input  logic                      list_done_i,
    input  logic      [     MsgW-1:0] list_next_i,
    output logic                      start_valid_o,
    input  logic                      start_ready_i,
    output link_req_t                 start_o,
    input  logic                      start_done_i,
    input  logic                      start_flushed_i,
    input  logic      [     MsgW-1:0] start_chain_head_i,
    input  logic                      start_chain_done_i,
    input  logic      [MsgCountW-1:0] start_open_i,
    input  logic                      cpl_start_done_i,
    input  logic      [     MsgW-1:0] cpl_start_head_i,
    input  logic      [MsgCountW-1:0] cpl_start_count_i,
    input  logic      [     MsgW-1:0] cpl_start_last_i,
    input  logic                      cpl_start_held_valid_i,
    input  logic      [     MsgW-1:0] cpl_start_held_i,
    input  logic      [   SqIdxW-1:0] cpl_start_cpl_idx_i,

    // statistics
    output logic           stats_valid_o,
    input  logic           stats_ready_i,
    output logic [QpW-1:0] stats_qp_o,

    // outstanding reads and completion walks
    output logic [      QpW-1:0] busy_qp_o,
    input  logic                 qp_busy_i,
    output logic [FlushTagW-1:0] flush_tag_o,
    input  logic [FlushTags-1:0] flush_busy_i,
    input  logic                 walk_busy_i,

    // completion side
    output logic    marker_valid_o,
    input  logic    marker_ready_i,
    output cq_job_t marker_o,
    input  logic    fence_done_i,
    input  logic    flush_idle_i,

    output logic flushed_o
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned JobPtrW = $clog2(JobDepth);

  typedef struct packed {
    logic           reset;
    logic [QpW-1:0] qp;
    err_code_e      code;
  } job_t;

  typedef enum logic [4:0] {
    StIdle,
    StWalks,
    StDrain,
    StStart,
    StStartWait,
    StCplWait,
    StFirst,
    StFirstWait,
    StFree,
    StFreeWait,
    StOpen,
    StOpenWait,
    StDrop,
    StDropWait,
    StHeld,
    StHeldWait,
    StInfo,
    StInfoWait,
    StFence,
    StRead,
    StReadWait,
    StTags
  } state_e;

  // Flushes overlap: once a flush has issued its re-reads it waits here for
  // them and its marker, and the sequence takes the next request. Each flush
  // tags its reads, so a marker waits only for its own.
  typedef struct packed {
    logic [QpW-1:0]       qp;
    err_code_e            code;
    logic [FlushTagW-1:0] tag;
  } tail_t;

  localparam int unsigned TailDepth = FlushTags - 1;
  localparam int unsigned TailCountW = $clog2(TailDepth + 1);

  // registered copy of the port's event
  logic evt_valid_q;
  logic [QpW-1:0] evt_qp_q;
  qp_state_e evt_state_q;
  logic [PsnW-1:0] evt_psn_q;
  err_code_e evt_code_q;

  // job queue, searched by QP so that a QP is not made ready under its own reset
  job_t job_q[JobDepth];
  logic [JobPtrW-1:0] job_wr_q;
  logic [JobPtrW-1:0] job_rd_q;
  logic [JobCountW-1:0] job_count_q;
  logic job_push_evt;
  logic job_push_flush;
  logic job_pop;
  job_t active_q;
  state_e state_q;
  logic ready_blocked;

  // a job of the QP running or queued
  function automatic logic qp_has_job(logic [QpW-1:0] qp);
    logic found;
    found = state_q != StIdle && active_q.qp == qp;
    for (int index = 0; index < JobDepth; index++) begin
      logic [JobPtrW-1:0] age;
      age = JobPtrW'(index) - job_rd_q;
      if (32'(age) < 32'(job_count_q) && job_q[index].qp == qp) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  always_comb ready_blocked = flush_queued_i || qp_has_job(evt_qp_q);

  // jobs of the QP of a waiting context write
  always_comb cfg_qp_busy_o = qp_has_job(cfg_qp_i);

  // QP state events
  logic ack_q;
  logic sq_done_q;
  logic list_done_q;
  logic stats_done_q;
  logic evt_active;
  logic evt_ready;
  logic evt_error;
  logic evt_reset;
  logic front_sq;
  logic front_list;
  logic front_stats;
  logic front_all;
  logic [NumQp-1:0] live_q;

  // The event is applied from a register, so the QP compares and the list, SQ and job writes
  // start at a flop and not at the port. The port holds the event until its ready, which comes
  // one cycle after it is applied, and the copy is dropped in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else begin
      evt_valid_q <= qp_evt_valid_i && !qp_evt_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (qp_evt_valid_i) begin
      evt_qp_q    <= qp_evt_i.qp;
      evt_state_q <= qp_evt_i.state;
      evt_psn_q   <= qp_evt_i.tx_psn;
      evt_code_q  <= qp_evt_i.code;
    end
  end

  assign evt_active = evt_valid_q && !ack_q;
  assign evt_ready = evt_active && evt_state_q == QpReady && !ready_blocked;
  assign evt_error = evt_active && evt_state_q == QpError;
  assign evt_reset = evt_active && evt_state_q == QpReset;

  assign front_sq = (evt_ready || evt_error) && !sq_done_q;
  assign front_list = evt_ready && !list_done_q;
  assign front_stats = evt_ready && !stats_done_q;
  // a reset waits for the queued flushes, so it never overtakes its QP's flush
  assign job_push_evt = evt_reset && !flush_queued_i && 32'(job_count_q) < JobDepth;

  always_comb begin
    front_all = 1'b0;
    if (evt_ready) begin
      front_all = (sq_done_q || (sq_valid_o && sq_ready_i)) &&
          (list_done_q || (list_valid_o && list_ready_i)) &&
          (stats_done_q || (stats_valid_o && stats_ready_i));
    end else if (evt_error) begin
      front_all = sq_done_q || (sq_valid_o && sq_ready_i);
    end else if (evt_reset) begin
      front_all = job_push_evt;
    end else if (evt_active) begin
      front_all = evt_state_q != QpReady;
    end
  end

  assign qp_evt_ready_o = ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      sq_done_q <= 1'b0;
      list_done_q <= 1'b0;
      stats_done_q <= 1'b0;
      live_q <= '0;
    end else begin
      ack_q <= front_all;
      if (front_all || ack_q) begin
        sq_done_q <= 1'b0;
        list_done_q <= 1'b0;
        stats_done_q <= 1'b0;
      end else begin
        sq_done_q <= sq_done_q || (front_sq && sq_ready_i);
        list_done_q <= list_done_q || (front_list && list_ready_i);
        stats_done_q <= stats_done_q || (front_stats && stats_ready_i);
      end
      if (front_all && evt_ready) begin
        live_q[evt_qp_q] <= 1'b1;
      end
      if (front_all && evt_reset) begin
        live_q[evt_qp_q] <= 1'b0;
      end
    end
  end

  assign live_o = live_q;
  assign stats_valid_o = front_stats;
  assign stats_qp_o = evt_qp_q;

  // flush requests queue behind resets, one slot kept for a reset
  assign flush_ready_o = 32'(job_count_q) + 1 < JobDepth;
  assign job_push_flush = flush_valid_i && flush_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wr_q <= '0;
      job_rd_q <= '0;
      job_count_q <= '0;
    end else begin
      job_wr_q <= job_wr_q + JobPtrW'(job_push_evt) + JobPtrW'(job_push_flush);
      job_rd_q <= job_rd_q + JobPtrW'(job_pop);
      job_count_q <= job_count_q + JobCountW'(job_push_evt) + JobCountW'(job_push_flush) -
          JobCountW'(job_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push_evt) begin
      job_q[job_wr_q] <= '{reset: 1'b1, qp: evt_qp_q, code: ErrNone};
    end
    if (job_push_flush) begin
      job_q[job_wr_q+JobPtrW'(job_push_evt)] <= '{
          reset: 1'b0,
          qp: flush_i.qp,
          code: flush_i.code
      };
    end
  end

  // flush and reset sequence, one QP at a time
  logic [MsgW-1:0] msg_q;
  logic [MsgW-1:0] next_q;
  logic [MsgCountW-1:0] left_q;
  logic [MsgW-1:0] open_first_q;
  logic [MsgCountW-1:0] open_q;
  logic chain_done_q;
  logic was_flushed_q;
  logic [MsgW-1:0] last_q;
  logic held_valid_q;
  logic [MsgW-1:0] held_q;
  logic [SqIdxW-1:0] idx_q;
  logic [SqIdxW-1:0] remain_q;
  logic first_q;
  logic fence_q;
  logic job_sq;
  logic job_list;
  logic reset_flush_q;
  logic flushing;

  // a flush tag is free again only when its tail entry has left
  logic tail_push;
  logic tail_push_ready;
  logic tail_valid;
  logic tail_pop;
  logic [$bits(tail_t)-1:0] tail_data;
  tail_t tail_head;
  logic [TailCountW-1:0] tail_count;
  logic [FlushTagW-1:0] tag_q;

  assign job_pop = state_q == StIdle && job_count_q != '0 && tail_push_ready;
  assign job_sq = state_q inside {StInfo, StRead};
  assign job_list = (state_q inside {StFirst, StDrop}) || (state_q == StFree && left_q != '0) ||
      (state_q == StOpen && left_q != '0) || (state_q == StHeld && held_valid_q);

  always_comb begin
    sq_valid_o = front_sq || job_sq;
    sq_o = '0;
    sq_o.qp = active_q.qp;
    sq_o.idx = idx_q;
    sq_o.remain = remain_q;
    sq_o.first = first_q;
    sq_o.status = err_status(active_q.code);
    sq_o.op = (state_q == StInfo) ? SqCtlFlushInfo : SqCtlFlushRead;
    if (front_sq) begin
      sq_o = '0;
      sq_o.qp = evt_qp_q;
      sq_o.op = evt_ready ? SqCtlInit : SqCtlStop;
      sq_o.code = evt_code_q;
    end
  end

  always_comb begin
    list_valid_o = front_list || job_list;
    list_o = '{op: ListCtlFree, qp: active_q.qp, msg: msg_q, psn: '0};
    case (state_q)
      StFirst: list_o = '{op: ListCtlNext, qp: active_q.qp, msg: last_q, psn: '0};
      StOpen:  list_o.op = ListCtlNext;
      StDrop:  list_o.op = ListCtlDrop;
      StHeld:  list_o = '{op: ListCtlDrop, qp: active_q.qp, msg: held_q, psn: '0};
      default: begin
      end
    endcase
    if (front_list) begin
      list_o = '{op: ListCtlInit, qp: evt_qp_q, msg: '0, psn: evt_psn_q};
    end
  end

  // a reset first flushes its QP, which does nothing if the QP was flushed already
  assign flushing = !active_q.reset || reset_flush_q;

  always_comb begin
    start_o = '0;
    start_o.kind = flushing ? LinkFlush : LinkReset;
    start_o.qp = active_q.qp;
  end

  assign start_valid_o = state_q == StStart;
  assign busy_qp_o = active_q.qp;
  assign tail_push = state_q == StTags;
  assign flush_tag_o = tag_q;

  lug_fifo #(
      .Depth(TailDepth),
      .Width($bits(tail_t))
  ) u_tail (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(tail_push),
      .push_ready_o(tail_push_ready),
      .push_data_i (tail_t'{qp: active_q.qp, code: active_q.code, tag: tag_q}),
      .pop_valid_o (tail_valid),
      .pop_ready_i (tail_pop),
      .pop_data_o  (tail_data),
      .count_o     (tail_count)
  );

  assign tail_head = tail_t'(tail_data);
  assign marker_valid_o = tail_valid && !flush_busy_i[tail_head.tag];
  assign tail_pop = marker_valid_o && marker_ready_i;

  always_comb begin
    marker_o = '0;
    marker_o.kind = JobMarker;
    marker_o.qp = tail_head.qp;
    marker_o.code = tail_head.code;
  end
  assign flushed_o = marker_valid_o && marker_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (tail_push && tail_push_ready) begin
      tag_q <= tag_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      active_q <= '0;
      msg_q <= '0;
      next_q <= '0;
      left_q <= '0;
      open_first_q <= '0;
      open_q <= '0;
      chain_done_q <= 1'b0;
      was_flushed_q <= 1'b0;
      last_q <= '0;
      held_valid_q <= 1'b0;
      held_q <= '0;
      idx_q <= '0;
      remain_q <= '0;
      first_q <= 1'b0;
      fence_q <= 1'b0;
      reset_flush_q <= 1'b0;
    end else begin
      if (fence_done_i) begin
        fence_q <= 1'b1;
      end
      case (state_q)
        StIdle: begin
          if (job_pop) begin
            active_q <= job_q[job_rd_q];
            fence_q  <= 1'b0;
            reset_flush_q <= job_q[job_rd_q].reset;
            // a reset waits until no read of the QP can still link a message,
            // and a flush until the completions already placed are written
            state_q  <= job_q[job_rd_q].reset ? StDrain : StWalks;
          end
        end
        StWalks: begin
          if (!walk_busy_i) begin
            state_q <= StStart;
          end
        end
        // a reset also waits for the flushes still in the tail, and for their
        // CQE jobs to read the QP to CQ map
        StDrain: begin
          if (!qp_busy_i && tail_count == '0 && flush_idle_i) begin
            state_q <= reset_flush_q ? StWalks : StStart;
          end
        end
        StStart: begin
          if (start_ready_i) begin
            state_q <= StStartWait;
          end
        end
        StStartWait: begin
          if (start_done_i) begin
            open_first_q <= start_chain_head_i;
            open_q <= start_open_i;
            chain_done_q <= start_chain_done_i;
            was_flushed_q <= start_flushed_i;
            state_q <= StCplWait;
          end
        end
        // Both sides answer every start, so no answer is left over for a later
        // one. The first message not yet committed follows the last committed
        // one when that one belongs to the current chain, and is the chain head
        // otherwise. It is read before anything is freed.
        StCplWait: begin
          if (cpl_start_done_i && flushing && was_flushed_q) begin
            reset_flush_q <= 1'b0;
            state_q <= active_q.reset ? StDrain : StIdle;
          end else if (cpl_start_done_i) begin
            msg_q <= cpl_start_head_i;
            left_q <= cpl_start_count_i;
            last_q <= cpl_start_last_i;
            held_valid_q <= cpl_start_held_valid_i;
            held_q <= cpl_start_held_i;
            idx_q <= cpl_start_cpl_idx_i;
            state_q <= (open_q != '0 && chain_done_q) ? StFirst : StFree;
          end
        end
        StFirst: begin
          if (list_ready_i && !front_list) begin
            state_q <= StFirstWait;
          end
        end
        StFirstWait: begin
          if (list_done_i) begin
            open_first_q <= list_next_i;
            state_q <= StFree;
          end
        end
        // committed messages, along the completion chain
        StFree: begin
          if (left_q == '0) begin
            msg_q   <= open_first_q;
            left_q  <= open_q;
            state_q <= StOpen;
          end else if (list_ready_i && !front_list) begin
            state_q <= StFreeWait;
          end
        end
        StFreeWait: begin
          if (list_done_i) begin
            msg_q   <= list_next_i;
            left_q  <= left_q - 1'b1;
            state_q <= StFree;
          end
        end
        // messages not yet committed, along the scheduler's links
        StOpen: begin
          if (left_q == '0) begin
            state_q <= StHeld;
          end else if (list_ready_i && !front_list) begin
            state_q <= StOpenWait;
          end
        end
        StOpenWait: begin
          if (list_done_i) begin
            next_q  <= list_next_i;
            state_q <= StDrop;
          end
        end
        StDrop: begin
          if (list_ready_i && !front_list) begin
            state_q <= StDropWait;
          end
        end
        StDropWait: begin
          if (list_done_i) begin
            msg_q   <= next_q;
            left_q  <= left_q - 1'b1;
            state_q <= StOpen;
          end
        end
        StHeld: begin
          if (!held_valid_q) begin
            state_q <= flushing ? StInfo : StIdle;
          end else if (list_ready_i && !front_list) begin
            state_q <= StHeldWait;
          end
        end
        StHeldWait: begin
          if (list_done_i) begin
            state_q <= flushing ? StInfo : StIdle;
          end
        end
        StInfo: begin
          if (sq_ready_i && !front_sq) begin
            state_q <= StInfoWait;
          end
        end
        StInfoWait: begin
          if (sq_done_i) begin
            remain_q <= sq_remain_i;
            first_q  <= 1'b1;
            state_q  <= StFence;
            // no flush request came, so the code is the one of the QP's error event
            if (active_q.reset) begin
              active_q.code <= sq_code_i;
            end
          end
        end
        StFence: begin
          if (fence_q) begin
            state_q <= remain_q != '0 ? StRead : StTags;
          end
        end
        StRead: begin
          if (sq_ready_i && !front_sq) begin
            state_q <= StReadWait;
          end
        end
        StReadWait: begin
          if (sq_done_i) begin
            idx_q <= idx_q + SqIdxW'(sq_count_i);
            remain_q <= remain_q - SqIdxW'(sq_count_i);
            if (sq_count_i != '0) begin
              first_q <= 1'b0;
            end
            state_q <= (remain_q == SqIdxW'(sq_count_i)) ? StTags : StRead;
          end
        end
        StTags: begin
          if (tail_push_ready) begin
            reset_flush_q <= 1'b0;
            state_q <= active_q.reset ? StDrain : StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  `LUG_ASSERT(job_queue_in_range, 32'(job_count_q) <= JobDepth)
  `LUG_ASSERT(fence_before_reads, !(state_q == StRead) || fence_q)
  `LUG_ASSERT_HANDSHAKE(start_hold, start_valid_o, start_ready_i, start_o)
  `LUG_ASSERT_HANDSHAKE(marker_hold, marker_valid_o, marker_ready_i, marker_o)
  `LUG_ASSERT(tail_has_room, !tail_push || tail_push_ready)
  `LUG_ASSERT_KNOWN(evt_ready_known, qp_evt_ready_o)
  `LUG_ASSERT_HANDSHAKE(evt_held, qp_evt_valid_i, qp_evt_ready_o, qp_evt_i)
  `LUG_ASSERT(evt_copy_current,
              !evt_active || (evt_qp_q == qp_evt_i.qp && evt_state_q == qp_evt_i.state))
  `LUG_COVER(ready_waits_for_reset, evt_active && evt_state_q == QpReady && ready_blocked)

endmodule
