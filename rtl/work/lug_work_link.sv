`include "lug_assert.svh"

module lug_work_link
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [NumQp-1:0] live_i,

    // requests in SQ order
    input  logic      link_valid_i,
    output logic      link_ready_o,
    input  link_req_t link_i,

    // committed messages
    input  logic      done_valid_i,
    output logic      done_ready_o,
    // the gate needs only the message and its last PSN
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_done_t done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // qp control
    input  logic                      ctl_valid_i,
    output logic                      ctl_ready_o,
    input  logic                      ctl_go_i,
    // the starting PSN is for the completion side
    /* verilator lint_off UNUSEDSIGNAL */
    input  list_ctl_t                 ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      ctl_done_o,
    output logic      [     MsgW-1:0] ctl_next_o,
    output logic                      start_done_o,
    output logic                      start_flushed_o,
    output logic      [     MsgW-1:0] start_chain_head_o,
    output logic                      start_chain_done_o,
    output logic      [MsgCountW-1:0] start_open_o,

    // configuration reads
    input  logic                cfg_valid_i,
    output logic                cfg_ready_o,
    input  logic      [QpW-1:0] cfg_qp_i,
    output logic                cfg_done_o,
    output link_row_t           cfg_row_o,

    // message store
    input  logic                 sched_wait_i,
    output logic                 body_we_o,
    output logic      [MsgW-1:0] body_addr_o,
    output msg_body_t            body_wdata_o,
    output logic                 link_req_o,
    output logic                 link_we_o,
    output logic      [MsgW-1:0] link_addr_o,
    output logic      [MsgW-1:0] link_wdata_o,
    input  logic      [MsgW-1:0] link_rdata_i,
    output logic                 tail_we_o,
    output logic      [ QpW-1:0] tail_qp_o,
    output logic                 tail_epoch_o,
    output logic      [MsgW-1:0] tail_wdata_o,
    output logic                 side_we_o,
    output logic      [MsgW-1:0] side_addr_o,
    output msg_side_t            side_wdata_o,
    output logic                 alloc_o,
    input  logic                 alloc_valid_i,
    input  logic      [MsgW-1:0] alloc_msg_i,

    // scheduler
    output logic      work_evt_valid_o,
    input  logic      work_evt_ready_i,
    output work_evt_t work_evt_o,

    // completion side
    output logic            hand_valid_o,
    input  logic            hand_ready_i,
    output hand_t           hand_o,
    input  logic  [QpW-1:0] retire_qp_i,
    output logic            retire_blocked_o,

    output logic credit_drop_o
);

  localparam int unsigned RowW = $bits(link_row_t);
  localparam int unsigned HandW = $bits(hand_t);
  localparam int unsigned EvtDepth = 8;
  localparam int unsigned EvtPtrW = $clog2(EvtDepth);
  localparam int unsigned EvtCountW = $clog2(EvtDepth + 1);
  localparam int unsigned HandDepth = 8;
  localparam int unsigned HandCountW = $clog2(HandDepth + 1);
  localparam int unsigned CloseMargin = 4;
  localparam int unsigned CfgPatience = 8;

  typedef enum logic [2:0] {
    OpInit    = 3'd0,
    OpLink    = 3'd1,
    OpDone    = 3'd2,
    OpNext    = 3'd3,
    OpCfgRead = 3'd4
  } op_e;

  localparam int unsigned SrcLink = 0;
  localparam int unsigned SrcDone = 1;

  // gate events, searched for close events that retired messages wait on
  logic evt_push;
  work_evt_t evt_push_data;
  work_evt_t evt_q[EvtDepth];
  logic [EvtPtrW-1:0] evt_wr_q;
  logic [EvtPtrW-1:0] evt_rd_q;
  logic [EvtCountW-1:0] evt_count_q;
  logic evt_pop;

  assign work_evt_valid_o = evt_count_q != '0;
  assign work_evt_o = evt_q[evt_rd_q];
  assign evt_pop = work_evt_valid_o && work_evt_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_wr_q <= '0;
      evt_rd_q <= '0;
      evt_count_q <= '0;
    end else begin
      evt_wr_q <= evt_wr_q + EvtPtrW'(evt_push);
      evt_rd_q <= evt_rd_q + EvtPtrW'(evt_pop);
      evt_count_q <= evt_count_q + EvtCountW'(evt_push) - EvtCountW'(evt_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_push) begin
      evt_q[evt_wr_q] <= evt_push_data;
    end
  end

  // in-order channel to the completion side
  logic hand_push;
  hand_t hand_push_data;
  logic hand_push_ready;
  logic [HandW-1:0] hand_pop_data;
  logic [HandCountW-1:0] hand_count;

  lug_fifo #(
      .Depth(HandDepth),
      .Width(HandW)
  ) u_hand (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(hand_push),
      .push_ready_o(hand_push_ready),
      .push_data_i (hand_push_data),
      .pop_valid_o (hand_valid_o),
      .pop_ready_i (hand_ready_i),
      .pop_data_o  (hand_pop_data),
      .count_o     (hand_count)
  );

  assign hand_o = hand_t'(hand_pop_data);

  // admission: the operation ahead may still push one event and one hand-over
  logic p1_valid_q;
  op_e p1_op_q;
  logic [QpW-1:0] p1_qp_q;
  logic [MsgW-1:0] p1_msg_q;
  logic [PsnW-1:0] p1_psn_q;
  // the QP travels in p1_qp_q and the SQ index only reaches an assertion
  /* verilator lint_off UNUSEDSIGNAL */
  link_req_t p1_link_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic evt_room;
  logic hand_room;
  logic [1:0] src_want;
  // the grant index is used, not the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] src_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic src_idx;
  logic src_any;
  logic rr_advance;
  logic cfg_go;
  logic cfg_urgent;
  logic [3:0] cfg_age_q;
  logic ctl_mine;
  logic row_ok;

  assign evt_room  = 32'(evt_count_q) + 2 <= EvtDepth;
  assign hand_room = 32'(hand_count) + 2 <= HandDepth;

  always_comb begin
    src_want = '0;
    case (link_i.kind)
      LinkHalt: src_want[SrcLink] = link_valid_i;
      LinkWqe:  src_want[SrcLink] = link_valid_i && evt_room && !sched_wait_i;
      default:  src_want[SrcLink] = link_valid_i && evt_room && hand_room;
    endcase
    src_want[SrcDone] = done_valid_i && evt_room && hand_room;
  end

  lug_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_want),
      .advance_i  (rr_advance),
      .gnt_o      (src_grant),
      .gnt_idx_o  (src_idx),
      .gnt_valid_o(src_any)
  );

  assign ctl_mine = ctl_valid_i && ctl_i.op inside {ListCtlInit, ListCtlNext};
  assign cfg_go = cfg_age_q == 4'(CfgPatience) || src_want == '0;
  assign cfg_urgent = cfg_valid_i && cfg_age_q == 4'(CfgPatience);

  logic start;
  logic cand_valid;
  logic cand_row;
  op_e start_op;
  logic [QpW-1:0] start_qp;
  logic [MsgW-1:0] start_msg;
  logic [PsnW-1:0] start_psn;

  always_comb begin
    cand_valid = 1'b0;
    cand_row   = 1'b1;
    start_op   = OpInit;
    start_qp   = link_i.qp;
    start_msg  = '0;
    start_psn  = done_i.last_psn;
    if (ctl_mine && !cfg_urgent) begin
      cand_valid = ctl_i.op == ListCtlInit || !sched_wait_i;
      cand_row   = ctl_i.op == ListCtlInit;
      start_op   = (ctl_i.op == ListCtlInit) ? OpInit : OpNext;
      start_qp   = ctl_i.qp;
      start_msg  = ctl_i.msg;
    end else if (cfg_valid_i && (cfg_urgent || (cfg_go && !ctl_mine))) begin
      cand_valid = 1'b1;
      start_op   = OpCfgRead;
      start_qp   = cfg_qp_i;
    end else if (src_any && !ctl_mine) begin
      cand_valid = 1'b1;
      if (src_idx == 1'(SrcLink)) begin
        start_op = OpLink;
        start_qp = link_i.qp;
      end else begin
        start_op  = OpDone;
        start_qp  = done_i.qp;
        start_msg = done_i.msg;
      end
    end
  end

  assign ctl_ready_o = ctl_mine && !cfg_urgent && cand_valid && (row_ok || !cand_row);
  assign start = cand_valid && (row_ok || !cand_row) &&
      (!(start_op inside {OpInit, OpNext}) || ctl_go_i);
  assign cfg_ready_o = start && start_op == OpCfgRead;
  assign link_ready_o = start && start_op == OpLink;
  assign done_ready_o = start && start_op == OpDone;
  assign rr_advance = link_ready_o || done_ready_o;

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
      p1_op_q   <= start_op;
      p1_qp_q   <= start_qp;
      p1_msg_q  <= start_msg;
      p1_psn_q  <= start_psn;
      p1_link_q <= link_i;
    end
  end

  // per-QP row
  logic row_write;
  logic row_may;
  link_row_t row;
  link_row_t new_row;
  logic [RowW-1:0] row_rdata;

  assign row_may = p1_valid_q && p1_op_q inside {OpInit, OpLink, OpDone};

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

  assign row = link_row_t'(row_rdata);

  // decide
  logic active;
  logic fresh_link;
  logic append;
  logic closed;

  assign active = live_i[p1_qp_q] && !row.flushed;

  always_comb begin
    new_row = row;
    row_write = 1'b0;
    fresh_link = 1'b0;
    append = 1'b0;
    closed = 1'b0;
    credit_drop_o = 1'b0;
    evt_push = 1'b0;
    evt_push_data = '{qp: p1_qp_q, open: 1'b0, head: '0};
    hand_push = 1'b0;
    hand_push_data = '{
        kind: HandDone,
        qp: p1_qp_q,
        msg: p1_msg_q,
        psn: p1_psn_q,
        closed: 1'b0
    };
    start_done_o = 1'b0;
    cfg_done_o = 1'b0;
    if (p1_valid_q) begin
      case (p1_op_q)
        OpInit: begin
          new_row   = '0;
          row_write = 1'b1;
        end
        OpLink: begin
          case (p1_link_q.kind)
            LinkWqe: begin
              // a QP that is halted or flushed drops later WQEs and returns the credit
              if (active && !row.halt) begin
                fresh_link = 1'b1;
                row_write = 1'b1;
                // with the gate closed the message starts a new chain, so the
                // old tail, which may already be freed, is never written
                append = row.gate;
                new_row.tail = alloc_msg_i;
                new_row.open_count = row.open_count + 1'b1;
                new_row.link_idx = row.link_idx + 1'b1;
                if (!row.gate) begin
                  new_row.gate = 1'b1;
                  new_row.epoch = !row.epoch;
                  new_row.chain_head = alloc_msg_i;
                  new_row.chain_done = 1'b0;
                  evt_push = 1'b1;
                  evt_push_data = '{qp: p1_qp_q, open: 1'b1, head: alloc_msg_i};
                end
              end else begin
                credit_drop_o = 1'b1;
              end
            end
            LinkHalt: begin
              new_row.halt = 1'b1;
              row_write = live_i[p1_qp_q];
              credit_drop_o = 1'b1;
            end
            default: begin
              start_done_o = 1'b1;
              row_write = 1'b1;
              new_row.flushed = 1'b1;
              new_row.open_count = '0;
              if (row.gate) begin
                new_row.gate = 1'b0;
                evt_push = 1'b1;
              end
              hand_push = 1'b1;
              hand_push_data.kind = (p1_link_q.kind == LinkFlush) ? HandFlush : HandReset;
            end
          endcase
        end
        OpDone: begin
          if (active) begin
            row_write = 1'b1;
            new_row.open_count = row.open_count - 1'b1;
            new_row.chain_done = 1'b1;
            // the gate closes only if the reported message is still the tail
            closed = row.gate && row.tail == p1_msg_q;
            if (closed) begin
              new_row.gate = 1'b0;
              evt_push = 1'b1;
            end
            hand_push = 1'b1;
            hand_push_data.closed = closed;
          end
        end
        OpCfgRead: begin
          cfg_done_o = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  assign start_flushed_o = row.flushed;
  assign start_chain_head_o = row.chain_head;
  assign start_chain_done_o = row.chain_done;
  assign start_open_o = row.open_count;
  assign cfg_row_o = row;

  // message store
  assign alloc_o = fresh_link;
  assign body_we_o = fresh_link;
  assign body_addr_o = alloc_msg_i;
  always_comb begin
    body_wdata_o = p1_link_q.body;
    body_wdata_o.epoch = new_row.epoch;
  end
  assign tail_we_o = fresh_link;
  assign tail_qp_o = p1_qp_q;
  assign tail_epoch_o = new_row.epoch;
  assign tail_wdata_o = alloc_msg_i;
  assign side_we_o = fresh_link;
  assign side_addr_o = alloc_msg_i;
  assign side_wdata_o = p1_link_q.side;
  assign link_req_o = (fresh_link && append) || (p1_valid_q && p1_op_q == OpNext);
  assign link_we_o = p1_op_q == OpLink;
  assign link_addr_o = (p1_op_q == OpLink) ? row.tail : p1_msg_q;
  assign link_wdata_o = alloc_msg_i;

  // the link read of a flush walk answers one cycle later
  logic next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= 1'b0;
    end else begin
      next_q <= p1_valid_q && p1_op_q == OpNext;
    end
  end

  assign ctl_done_o = next_q;
  assign ctl_next_o = link_rdata_i;

  // a retired message waits until its QP's close event has been taken and a
  // few cycles have passed, so the scheduler no longer reads it
  logic [$clog2(CloseMargin + 1)-1:0] close_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_age_q <= '0;
    end else if (evt_pop && !work_evt_o.open) begin
      close_age_q <= '0;
    end else if (32'(close_age_q) < CloseMargin) begin
      close_age_q <= close_age_q + 1'b1;
    end
  end

  always_comb begin
    retire_blocked_o = 32'(close_age_q) < CloseMargin;
    for (int index = 0; index < EvtDepth; index++) begin
      logic [EvtPtrW-1:0] age;
      age = EvtPtrW'(index) - evt_rd_q;
      if (32'(age) < 32'(evt_count_q) && !evt_q[index].open && evt_q[index].qp == retire_qp_i) begin
        retire_blocked_o = 1'b1;
      end
    end
    if (evt_push && !evt_push_data.open && evt_push_data.qp == retire_qp_i) begin
      retire_blocked_o = 1'b1;
    end
  end

  `LUG_ASSERT(evt_has_room, !evt_push || 32'(evt_count_q) < EvtDepth)
  `LUG_ASSERT(hand_has_room, !hand_push || hand_push_ready)
  `LUG_ASSERT(alloc_available, !fresh_link || alloc_valid_i)
  `LUG_ASSERT(link_in_sq_order, !fresh_link || p1_link_q.sq_idx == row.link_idx)
  `LUG_ASSERT(done_within_list,
              !(p1_valid_q && p1_op_q == OpDone && active) || row.open_count != '0)
  `LUG_ASSERT(gate_means_open,
              !(p1_valid_q && active && p1_op_q != OpInit && row.gate) || row.open_count != '0)
  `LUG_ASSERT(store_free_for_waiting_read, !(sched_wait_i && $past(sched_wait_i) && link_req_o))
  `LUG_ASSERT_HANDSHAKE(evt_hold, work_evt_valid_o, work_evt_ready_i, work_evt_o)

  // The SQ index of each linked message is kept for the checks only. The oldest message not yet
  // reported has index link_idx - open_count, so a report of any other one is out of list order.
`ifndef SYNTHESIS
  logic [SqIdxW-1:0] order_idx_q[MsgEntries];

  always_ff @(posedge clk_i) begin
    if (fresh_link) begin
      order_idx_q[alloc_msg_i] <= p1_link_q.sq_idx;
    end
  end

  logic done_in_order;

  assign done_in_order = order_idx_q[p1_msg_q] == row.link_idx - SqIdxW'(row.open_count);

  `LUG_ASSERT(done_in_list_order, !(p1_valid_q && p1_op_q == OpDone && active) || done_in_order)
`endif

  `LUG_COVER(gate_closed_on_done, p1_valid_q && p1_op_q == OpDone && closed)
  `LUG_COVER(done_not_last,
             p1_valid_q && p1_op_q == OpDone && active && row.gate && row.tail != p1_msg_q)
  `LUG_COVER(link_behind_link,
             p1_valid_q && p1_op_q == OpLink && start && start_op == OpLink && start_qp == p1_qp_q)

endmodule
