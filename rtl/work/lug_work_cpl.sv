`include "lug_assert.svh"

module lug_work_cpl
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [NumQp-1:0] live_i,

    // committed messages and flush starts from the link side
    input  logic  hand_valid_i,
    output logic  hand_ready_o,
    input  hand_t hand_i,

    // placed-through PSNs
    input  logic        placed_valid_i,
    output logic        placed_ready_o,
    // the flush flag and code are taken by the QP control
    /* verilator lint_off UNUSEDSIGNAL */
    input  placed_evt_t placed_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // qp control
    input  logic                      ctl_valid_i,
    output logic                      ctl_ready_o,
    input  logic                      ctl_go_i,
    input  list_ctl_t                 ctl_i,
    output logic                      ctl_done_o,
    output logic      [     MsgW-1:0] ctl_next_o,
    output logic                      start_done_o,
    output logic      [     MsgW-1:0] start_head_o,
    output logic      [MsgCountW-1:0] start_count_o,
    output logic      [     MsgW-1:0] start_last_o,
    output logic                      start_held_valid_o,
    output logic      [     MsgW-1:0] start_held_o,
    output logic      [   SqIdxW-1:0] start_cpl_idx_o,

    // completion walks still due for a QP
    input  logic [QpW-1:0] walk_qp_i,
    output logic           walk_busy_o,

    // configuration reads
    input  logic               cfg_valid_i,
    output logic               cfg_ready_o,
    input  logic     [QpW-1:0] cfg_qp_i,
    output logic               cfg_done_o,
    output cpl_row_t           cfg_row_o,

    // completions and frees, in order
    output logic  fill_valid_o,
    input  logic  fill_ready_i,
    output fill_t fill_o
);

  localparam int unsigned RowW = $bits(cpl_row_t);
  localparam int unsigned NextW = $bits(cpl_next_t);
  localparam int unsigned FillW = $bits(fill_t);
  localparam int unsigned FillDepth = 8;
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);
  localparam int unsigned WalkW = QpW + MsgW;
  localparam int unsigned WalkDepth = 8;
  localparam int unsigned WalkCountW = $clog2(WalkDepth + 1);
  localparam int unsigned WalkPtrW = $clog2(WalkDepth);
  localparam int unsigned CfgPatience = 8;

  typedef enum logic [2:0] {
    OpInit    = 3'd0,
    OpDone    = 3'd1,
    OpStart   = 3'd2,
    OpPlaced  = 3'd3,
    OpStep    = 3'd4,
    OpFree    = 3'd5,
    OpDrop    = 3'd6,
    OpCfgRead = 3'd7
  } op_e;

  localparam int unsigned SrcHand = 0;
  localparam int unsigned SrcPlaced = 1;
  localparam int unsigned SrcWalk = 2;

  // completions and frees in order
  logic fill_push;
  fill_t fill_push_data;
  logic fill_push_ready;
  logic [FillW-1:0] fill_pop_data;
  logic [FillCountW-1:0] fill_count;

  lug_fifo #(
      .Depth(FillDepth),
      .Width(FillW)
  ) u_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(fill_push),
      .push_ready_o(fill_push_ready),
      .push_data_i (fill_push_data),
      .pop_valid_o (fill_valid_o),
      .pop_ready_i (fill_ready_i),
      .pop_data_o  (fill_pop_data),
      .count_o     (fill_count)
  );

  assign fill_o = fill_t'(fill_pop_data);

  // walks that could not start at once, searched by QP so that a flush waits
  // for the completions already due
  logic walk_now;
  logic [QpW-1:0] walk_now_qp;
  logic [MsgW-1:0] walk_now_msg;
  logic walk_push;
  logic walk_pop;
  logic [WalkW-1:0] walk_q[WalkDepth];
  logic [WalkPtrW-1:0] walk_wr_q;
  logic [WalkPtrW-1:0] walk_rd_q;
  logic [WalkCountW-1:0] walk_count_q;
  logic walk_valid;
  logic [QpW-1:0] walk_qp;
  logic [MsgW-1:0] walk_msg;

  assign walk_valid = walk_count_q != '0;
  assign {walk_qp, walk_msg} = walk_q[walk_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wr_q <= '0;
      walk_rd_q <= '0;
      walk_count_q <= '0;
    end else begin
      walk_wr_q <= walk_wr_q + WalkPtrW'(walk_push);
      walk_rd_q <= walk_rd_q + WalkPtrW'(walk_pop);
      walk_count_q <= walk_count_q + WalkCountW'(walk_push) - WalkCountW'(walk_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_push) begin
      walk_q[walk_wr_q] <= {walk_now_qp, walk_now_msg};
    end
  end

  function automatic logic walk_due(input logic [QpW-1:0] qp);
    logic due;
    due = walk_now && walk_now_qp == qp;
    for (int index = 0; index < WalkDepth; index++) begin
      logic [WalkPtrW-1:0] age;
      age = WalkPtrW'(index) - walk_rd_q;
      if (32'(age) < 32'(walk_count_q) && walk_q[index][WalkW-1-:QpW] == qp) due = 1'b1;
    end
    return due;
  endfunction

  // admission: the operation ahead may still push one fill item and one walk
  logic p1_valid_q;
  op_e p1_op_q;
  logic [QpW-1:0] p1_qp_q;
  logic [MsgW-1:0] p1_msg_q;
  logic [PsnW-1:0] p1_psn_q;
  logic p1_closed_q;
  logic p1_flush_q;
  logic fill_room;
  logic walk_room;
  logic [2:0] src_want;
  // the grant index is used, not the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] src_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] src_idx;
  logic src_any;
  logic rr_advance;
  logic cfg_go;
  logic cfg_urgent;
  logic [3:0] cfg_age_q;
  logic ctl_mine;
  logic row_ok;
  logic next_ok;

  assign fill_room = 32'(fill_count) + 2 <= FillDepth;
  assign walk_room = 32'(walk_count_q) + 2 <= WalkDepth;

  always_comb begin
    src_want = '0;
    if (hand_i.kind == HandDone) begin
      src_want[SrcHand] = hand_valid_i && fill_room && walk_room;
    end else begin
      src_want[SrcHand] = hand_valid_i && fill_room && !walk_due(hand_i.qp);
    end
    src_want[SrcPlaced] = placed_valid_i && walk_room && fill_room;
    // a step taken from the walk queue frees the place its own walk may need
    src_want[SrcWalk]   = walk_valid && fill_room;
  end

  lug_rr_arb #(
      .N(3)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_want),
      .advance_i  (rr_advance),
      .gnt_o      (src_grant),
      .gnt_idx_o  (src_idx),
      .gnt_valid_o(src_any)
  );

  assign ctl_mine = ctl_valid_i && ctl_i.op inside {ListCtlInit, ListCtlFree, ListCtlDrop};
  assign cfg_go = cfg_age_q == 4'(CfgPatience) || (src_want == '0 && !walk_now);
  assign cfg_urgent = cfg_valid_i && cfg_age_q == 4'(CfgPatience);

  logic start;
  logic cand_valid;
  logic cand_row;
  logic cand_next;
  logic cand_chain;
  op_e start_op;
  logic [QpW-1:0] start_qp;
  logic [MsgW-1:0] start_msg;

  always_comb begin
    cand_valid = 1'b0;
    cand_row   = 1'b1;
    cand_next  = 1'b0;
    cand_chain = 1'b0;
    start_op   = OpInit;
    start_qp   = hand_i.qp;
    start_msg  = hand_i.msg;
    if (ctl_mine && !cfg_urgent) begin
      cand_valid = ctl_i.op == ListCtlInit || fill_room;
      cand_row   = ctl_i.op == ListCtlInit;
      cand_next  = ctl_i.op == ListCtlFree;
      case (ctl_i.op)
        ListCtlInit: start_op = OpInit;
        ListCtlFree: start_op = OpFree;
        default: start_op = OpDrop;
      endcase
      start_qp  = ctl_i.qp;
      start_msg = ctl_i.msg;
    end else if (cfg_valid_i && (cfg_urgent || (cfg_go && !ctl_mine))) begin
      cand_valid = 1'b1;
      start_op   = OpCfgRead;
      start_qp   = cfg_qp_i;
    end else if (walk_now && fill_room && !ctl_mine) begin
      // a step right behind the one that found it, so a run completes one
      // message per cycle
      cand_valid = 1'b1;
      cand_next  = 1'b1;
      cand_chain = 1'b1;
      start_op   = OpStep;
      start_qp   = walk_now_qp;
      start_msg  = walk_now_msg;
    end else if (src_any && !ctl_mine) begin
      cand_valid = 1'b1;
      case (src_idx)
        2'(SrcHand): begin
          start_op  = (hand_i.kind == HandDone) ? OpDone : OpStart;
          start_qp  = hand_i.qp;
          start_msg = hand_i.msg;
        end
        2'(SrcPlaced): begin
          start_op = OpPlaced;
          start_qp = placed_i.qp;
        end
        default: begin
          start_op  = OpStep;
          start_qp  = walk_qp;
          start_msg = walk_msg;
          cand_next = 1'b1;
        end
      endcase
    end
  end

  assign ctl_ready_o = ctl_mine && !cfg_urgent && cand_valid && (row_ok || !cand_row) &&
      (next_ok || !cand_next);
  assign start = cand_valid && (row_ok || !cand_row) && (next_ok || !cand_next) &&
      (!(start_op inside {OpInit, OpFree, OpDrop}) || ctl_go_i);
  assign cfg_ready_o = start && start_op == OpCfgRead;
  assign hand_ready_o = start && start_op inside {OpDone, OpStart};
  assign placed_ready_o = start && start_op == OpPlaced;
  assign walk_pop = start && start_op == OpStep && !cand_chain;
  assign walk_push = walk_now && !(start && cand_chain);
  assign rr_advance = start && !cand_chain && start_op inside {OpDone, OpStart, OpPlaced, OpStep};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_age_q <= '0;
    end else if (!cfg_valid_i || cfg_ready_o) begin
      cfg_age_q <= '0;
    end else if (cfg_age_q != 4'(CfgPatience)) begin
      cfg_age_q <= cfg_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      p1_op_q <= start_op;
      p1_qp_q <= start_qp;
      p1_msg_q <= start_msg;
      p1_psn_q <= (start_op == OpPlaced) ? placed_i.placed_psn :
                  (start_op == OpInit) ? ctl_i.psn : hand_i.psn;
      p1_closed_q <= hand_i.closed;
      p1_flush_q <= hand_i.kind == HandFlush;
    end
  end

  // per-QP row and the chain of committed messages
  logic row_write;
  logic row_may;
  cpl_row_t row;
  cpl_row_t new_row;
  logic [RowW-1:0] row_rdata;
  logic next_write;
  cpl_next_t next_data;
  logic [NextW-1:0] next_rdata;
  cpl_next_t next;

  assign row_may = p1_valid_q && p1_op_q inside {OpInit, OpDone, OpStart, OpPlaced, OpStep};

  lug_work_rmw #(
      .Depth(NumQp),
      .Width(RowW)
  ) u_row (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_addr_i    (start_qp),
      .rd_ok_o      (row_ok),
      .rd_i         (start && cand_row),
      .rdata_o      (row_rdata),
      .wr_may_i     (row_may),
      .wr_may_addr_i(p1_qp_q),
      .wr_i         (row_write),
      .wr_addr_i    (p1_qp_q),
      .wr_data_i    (new_row)
  );

  lug_work_rmw #(
      .Depth(MsgEntries),
      .Width(NextW),
      .Banks(1),
      .Slots(4)
  ) u_next (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_addr_i    (start_msg),
      .rd_ok_o      (next_ok),
      .rd_i         (start && cand_next),
      .rdata_o      (next_rdata),
      .wr_may_i     (p1_valid_q && p1_op_q == OpDone),
      .wr_may_addr_i(row.last),
      .wr_i         (next_write),
      .wr_addr_i    (row.last),
      .wr_data_i    (next_data)
  );

  assign row  = cpl_row_t'(row_rdata);
  assign next = cpl_next_t'(next_rdata);

  // decide
  logic active;
  logic step_ok;

  assign active = live_i[p1_qp_q] && !row.flushed;
  assign next_data = '{msg: p1_msg_q, psn: p1_psn_q};

  always_comb begin
    new_row = row;
    row_write = 1'b0;
    next_write = 1'b0;
    step_ok = 1'b0;
    walk_now = 1'b0;
    walk_now_qp = p1_qp_q;
    walk_now_msg = row.head;
    fill_push = 1'b0;
    fill_push_data = '{
        kind: FillCqe,
        keep: KeepFree,
        qp: p1_qp_q,
        msg: p1_msg_q,
        sq_idx: row.cpl_idx,
        free_held: 1'b0,
        held_msg: '0
    };
    start_done_o = 1'b0;
    ctl_done_o = 1'b0;
    cfg_done_o = 1'b0;
    if (p1_valid_q) begin
      case (p1_op_q)
        OpInit: begin
          // a new connection is placed through its starting PSN
          new_row        = '0;
          new_row.placed = p1_psn_q;
          row_write      = 1'b1;
        end
        OpDone: begin
          if (active) begin
            row_write = 1'b1;
            new_row.done = row.done + 1'b1;
            new_row.last = p1_msg_q;
            new_row.last_closed = p1_closed_q;
            if (row.done == '0) begin
              new_row.head = p1_msg_q;
              new_row.head_psn = p1_psn_q;
              walk_now_msg = p1_msg_q;
            end else begin
              next_write = 1'b1;
            end
            // the scheduler has moved past a held message once it reports a later one
            if (row.held_valid) begin
              new_row.held_valid = 1'b0;
              fill_push = 1'b1;
              fill_push_data.kind = FillFree;
              fill_push_data.msg = row.held;
            end
            // a message placed before it is reported completes at once, and
            // the same item frees the message held before it
            if (row.done == '0 && psn_lt(p1_psn_q, row.placed)) begin
              step_ok = 1'b1;
              new_row.done = '0;
              new_row.cpl_idx = row.cpl_idx + 1'b1;
              fill_push = 1'b1;
              fill_push_data.kind = FillCqe;
              fill_push_data.msg = p1_msg_q;
              fill_push_data.free_held = row.held_valid;
              fill_push_data.held_msg = row.held;
              if (p1_closed_q) begin
                fill_push_data.keep = KeepRetire;
              end else begin
                fill_push_data.keep = KeepHold;
                new_row.held_valid = 1'b1;
                new_row.held = p1_msg_q;
              end
            end
          end
        end
        OpStart: begin
          start_done_o = 1'b1;
          row_write = 1'b1;
          new_row.flushed = 1'b1;
          new_row.done = '0;
          new_row.held_valid = 1'b0;
          if (p1_flush_q && !row.flushed) begin
            fill_push = 1'b1;
            fill_push_data.kind = FillFence;
          end
        end
        OpPlaced: begin
          if (active && psn_lt(row.placed, p1_psn_q)) begin
            row_write = 1'b1;
            new_row.placed = p1_psn_q;
            // the only committed message completes in this operation, and a
            // longer run is walked one step per cycle
            if (row.done != '0 && psn_lt(row.head_psn, p1_psn_q)) begin
              if (row.done != MsgCountW'(1)) begin
                walk_now = 1'b1;
              end else begin
                step_ok = 1'b1;
                new_row.done = '0;
                new_row.cpl_idx = row.cpl_idx + 1'b1;
                fill_push = 1'b1;
                fill_push_data.msg = row.head;
                if (row.last_closed) begin
                  fill_push_data.keep = KeepRetire;
                end else begin
                  fill_push_data.keep = KeepHold;
                  new_row.held_valid = 1'b1;
                  new_row.held = row.head;
                end
              end
            end
          end
        end
        OpStep: begin
          step_ok = active && row.done != '0 && row.head == p1_msg_q &&
              psn_lt(row.head_psn, row.placed);
          if (step_ok) begin
            row_write = 1'b1;
            fill_push = 1'b1;
            new_row.done = row.done - 1'b1;
            new_row.cpl_idx = row.cpl_idx + 1'b1;
            // The last committed message may still be read by the scheduler for
            // its next link. It is held until a later message is reported, or
            // retired once the close event its report caused has been taken.
            if (row.done != MsgCountW'(1)) begin
              new_row.head = next.msg;
              new_row.head_psn = next.psn;
              walk_now = psn_lt(next.psn, row.placed);
              walk_now_msg = next.msg;
            end else if (row.last_closed) begin
              fill_push_data.keep = KeepRetire;
            end else begin
              fill_push_data.keep = KeepHold;
              new_row.held_valid = 1'b1;
              new_row.held = p1_msg_q;
            end
          end
        end
        OpFree, OpDrop: begin
          fill_push = 1'b1;
          fill_push_data.kind = FillFree;
          ctl_done_o = 1'b1;
        end
        default: begin
          cfg_done_o = 1'b1;
        end
      endcase
    end
  end

  assign ctl_next_o = next.msg;
  assign start_head_o = row.head;
  assign start_count_o = row.done;
  assign start_last_o = row.last;
  assign start_held_valid_o = row.held_valid;
  assign start_held_o = row.held;
  assign start_cpl_idx_o = row.cpl_idx;
  assign cfg_row_o = row;

  always_comb begin
    walk_busy_o = walk_due(walk_qp_i) ||
        (p1_valid_q && p1_qp_q == walk_qp_i && p1_op_q inside {OpDone, OpPlaced, OpStep}) ||
        (start && start_qp == walk_qp_i && start_op inside {OpDone, OpPlaced});
  end

  `LUG_ASSERT(fill_has_room, !fill_push || fill_push_ready)
  `LUG_ASSERT(walk_has_room, !walk_push || 32'(walk_count_q) < WalkDepth)
  `LUG_ASSERT(counts_in_order,
              !(p1_valid_q && active && p1_op_q == OpStep && step_ok) || row.done != '0)
  `LUG_ASSERT(
      hold_once,
      !(step_ok && fill_push_data.keep == KeepHold) || !row.held_valid || fill_push_data.free_held)
  `LUG_ASSERT(start_after_walks, !(hand_ready_o && hand_i.kind != HandDone) || !walk_due(hand_i.qp))
  `LUG_COVER(step_completes, step_ok)
  `LUG_COVER(step_behind_step, step_ok && start && cand_chain && start_qp == p1_qp_q)
  `LUG_COVER(
      placed_behind_done,
      p1_valid_q && p1_op_q == OpDone && start && start_op == OpPlaced && start_qp == p1_qp_q)

endmodule
