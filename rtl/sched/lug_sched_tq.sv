`include "lug_assert.svh"

module lug_sched_tq
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       push_i,
    input sched_entry_t               push_entry_i,
    input logic         [MsgLenW-1:0] push_offset_i,
    input logic                       pop_i,

    input logic                                    close_valid_i,
    input logic       [                   QpW-1:0] close_qp_i,
    input logic                                    mark_valid_i,
    input logic       [$clog2(TurnQueueDepth)-1:0] mark_slot_i,
    input logic                                    mark_stale_i,
    input logic                                    cfg_write_i,
    input logic       [                   QpW-1:0] cfg_qp_i,
    input sched_qpc_t                              cfg_qpc_i,

    output logic                                               head_valid_o,
    output sched_entry_t                                       head_o,
    output logic         [               MsgLenW-1:0]          head_offset_o,
    output logic                                               room_o,
    output logic                                               room_next_o,
    output logic         [$clog2(TurnQueueDepth)-1:0]          tail_o,
    output logic                                               nonturn_o,
    output logic         [        TurnQueueDepth-1:0]          busy_valid_o,
    output logic         [        TurnQueueDepth-1:0][QpW-1:0] busy_qp_o
);

  localparam int unsigned TqW = $clog2(TurnQueueDepth);

  // entries
  sched_entry_t [TurnQueueDepth-1:0] entries_q;
  logic [TurnQueueDepth-1:0][MsgLenW-1:0] offset_q;
  logic [TurnQueueDepth-1:0] valid_q;
  logic [TqW-1:0] head_q;
  logic [TqW-1:0] tail_q;
  logic [TurnQueueDepth-1:0] valid_d;
  logic [TqW-1:0] tail_d;

  // explicit selects, since the pointers never reach the unused codes
  always_comb begin
    head_valid_o = 1'b0;
    head_o = entries_q[0];
    head_offset_o = offset_q[0];
    for (int i = 0; i < TurnQueueDepth; i++) begin
      if (head_q == TqW'(i)) begin
        head_valid_o = valid_q[i];
        head_o = entries_q[i];
        head_offset_o = offset_q[i];
      end
    end
    // a retransmit's entry check that arrives as it leaves
    if (mark_valid_i && mark_slot_i == head_q && mark_stale_i) begin
      head_o.stale = 1'b1;
    end
  end

  assign tail_o = tail_q;

  always_comb begin
    room_o = 1'b0;
    for (int i = 0; i < TurnQueueDepth; i++) begin
      if (tail_q == TqW'(i)) begin
        room_o = !valid_q[i];
      end
    end
  end

  always_comb begin
    valid_d = valid_q;
    for (int i = 0; i < TurnQueueDepth; i++) begin
      if (push_i && tail_q == TqW'(i)) begin
        valid_d[i] = 1'b1;
      end else if (pop_i && head_q == TqW'(i)) begin
        valid_d[i] = 1'b0;
      end
    end
    tail_d = tail_q;
    if (push_i) begin
      tail_d = (tail_q == TqW'(TurnQueueDepth - 1)) ? '0 : tail_q + 1'b1;
    end
    room_next_o = 1'b0;
    for (int i = 0; i < TurnQueueDepth; i++) begin
      if (tail_d == TqW'(i)) begin
        room_next_o = !valid_d[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      valid_q <= valid_d;
      tail_q  <= tail_d;
      if (pop_i) begin
        head_q <= (head_q == TqW'(TurnQueueDepth - 1)) ? '0 : head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < TurnQueueDepth; i++) begin
      if (push_i && tail_q == TqW'(i)) begin
        entries_q[i] <= push_entry_i;
        offset_q[i]  <= push_offset_i;
      end else begin
        if (valid_q[i] && close_valid_i && close_qp_i == entries_q[i].op.qp) begin
          entries_q[i].stop <= 1'b1;
        end
        if (mark_valid_i && mark_slot_i == TqW'(i) && mark_stale_i) begin
          entries_q[i].stale <= 1'b1;
        end
      end
      if (cfg_write_i && valid_q[i] && entries_q[i].op.qp == cfg_qp_i) begin
        entries_q[i].row.mtu <= cfg_qpc_i.mtu;
        entries_q[i].row.quantum <= cfg_qpc_i.quantum;
        entries_q[i].row.mpr_max_blocks <= cfg_qpc_i.mpr_max_blocks;
        entries_q[i].row.imm_ring_log2 <= cfg_qpc_i.imm_ring_log2;
      end
    end
  end

  always_comb begin
    nonturn_o = 1'b0;
    for (int i = 0; i < TurnQueueDepth; i++) begin
      nonturn_o |= valid_q[i] && entries_q[i].op.kind != OpTurn && !entries_q[i].op.no_path;
    end
  end

  assign busy_valid_o = valid_q;

  always_comb begin
    for (int i = 0; i < TurnQueueDepth; i++) begin
      busy_qp_o[i] = entries_q[i].op.qp;
    end
  end

  `LUG_ASSERT(pointers_in_range, 32'(head_q) < TurnQueueDepth && 32'(tail_q) < TurnQueueDepth)
  `LUG_ASSERT(pop_of_valid_head, !pop_i || head_valid_o)
  `LUG_ASSERT(mark_of_queued_entry, !mark_valid_i || valid_q[mark_slot_i])

endmodule
