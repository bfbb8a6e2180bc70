`include "lug_formal.svh"

// Bound into lug_sched_back, which holds the prepare and commit stages. The
// cursor table is modelled by the rows the commit stage writes back and the
// context fields of configuration writes, so a QP's entry must carry the row
// last written for it.
// In the solver one free QP is watched; in simulation every QP is.
module lug_sched_commit_props
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    localparam int unsigned PinW = $clog2(PinSlots)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            entry_valid_i,
    input logic                            entry_ready_o,
    input sched_entry_t                    entry_i,
    input logic                            cfg_write_i,
    input logic         [QpW-1:0]          cfg_qp_i,
    input sched_qpc_t                      cfg_qpc_i,
    input logic                            p_valid_q,
    input logic                            c_valid_q,
    input logic         [    1:0][QpW-1:0] busy_qp_o,
    input sched_entry_t                    p_entry_q,
    input sched_op_t                       c_op_q,
    input sched_row_t                      c_row_q,
    input logic                            row_we_o,
    input logic         [QpW-1:0]          row_qp_o,
    input sched_row_t                      row_o,
    input logic                            emit,
    input tx_cmd_t                         cmd,
    input logic         [    1:0]          ift_ret_i,
    input logic         [    1:0]          blk_ret_i,
    input logic         [    1:0]          line_ret_i,
    input logic                            pin_release_i,
    input logic         [ IftW:0]          ift_free_q,
    input logic         [ BlkW:0]          blk_free_q,
    input logic         [LineW:0]          line_free_q,
    input logic         [ PinW:0]          pin_count_q
);

  localparam logic [PsnW-1:0] MaxEdgeLead = PsnW'(MaxMprBlocks * BlockPsns);
`ifdef FORMAL
  localparam int unsigned Slots = 1;
`else
  localparam int unsigned Slots = NumQp;
`endif
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;

  sched_row_t row_q[Slots];
  logic [Slots-1:0] known_q;
  logic [PsnW-1:0] next_psn_q[Slots];
  logic [PsnW-1:0] edge_q[Slots];
  sched_op_e op_kind_q[Slots];
  logic [PsnW-1:0] op_psn_q[Slots];
  logic [IftW:0] ift_out_q;
  logic [BlkW:0] blk_out_q;
  logic [LineW:0] line_out_q;
  logic [PinW:0] pins_out_q;
  logic take;
  logic entry_watched;
  logic [SlotW-1:0] entry_slot;
  logic row_watched;
  logic [SlotW-1:0] row_slot;
  logic cfg_watched;
  logic [SlotW-1:0] cfg_slot;
  logic cmd_watched;
  logic [SlotW-1:0] cmd_slot;
  logic prepare_watched;
  logic [SlotW-1:0] prepare_slot;
  logic commit_watched;
  logic [SlotW-1:0] commit_slot;
  logic data;
  logic retx;
  logic [PsnW-1:0] init_edge;
  logic entry_in_stage;
  logic edge_event_watched;
  logic edge_event_ok;
  logic prepare_op_matches;
  logic commit_op_matches;
  logic commit_row_matches;

  // watched QPs
`ifdef FORMAL
  // the watched QP has no reset, so it starts free and never changes
  logic [QpW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  assign entry_watched = entry_i.op.qp == watch_q;
  assign row_watched = row_qp_o == watch_q;
  assign cfg_watched = cfg_qp_i == watch_q;
  assign cmd_watched = cmd.qp == watch_q;
  assign prepare_watched = busy_qp_o[0] == watch_q;
  assign commit_watched = busy_qp_o[1] == watch_q;
  assign entry_slot = '0;
  assign row_slot = '0;
  assign cfg_slot = '0;
  assign cmd_slot = '0;
  assign prepare_slot = '0;
  assign commit_slot = '0;
`else
  assign entry_watched = 1'b1;
  assign row_watched = 1'b1;
  assign cfg_watched = 1'b1;
  assign cmd_watched = 1'b1;
  assign prepare_watched = 1'b1;
  assign commit_watched = 1'b1;
  assign entry_slot = SlotW'(entry_i.op.qp);
  assign row_slot = SlotW'(row_qp_o);
  assign cfg_slot = SlotW'(cfg_qp_i);
  assign cmd_slot = SlotW'(cmd.qp);
  assign prepare_slot = SlotW'(busy_qp_o[0]);
  assign commit_slot = SlotW'(busy_qp_o[1]);
`endif

  assign take = entry_valid_i && entry_ready_o;
  assign data = emit && cmd.kind == CmdData;
  assign retx = emit && cmd.kind == CmdRtx;

  // initial edge from the context's maximum MPR, clamped to 1 to 16 blocks
  always_comb begin
    if (row_q[row_slot].mpr_max_blocks == '0) begin
      init_edge = PsnW'(BlockPsns);
    end else if (32'(row_q[row_slot].mpr_max_blocks) > MaxMprBlocks) begin
      init_edge = MaxEdgeLead;
    end else begin
      init_edge = PsnW'(row_q[row_slot].mpr_max_blocks) * PsnW'(BlockPsns);
    end
  end

  // rows, PSNs and edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        row_q[s] <= '0;
      end
      known_q <= '0;
    end else begin
      if (row_we_o && row_watched) begin
        row_q[row_slot] <= row_o;
        if (op_kind_q[row_slot] == OpInit) begin
          known_q[row_slot] <= 1'b1;
        end
      end

      // context write into the table row
      if (cfg_write_i && cfg_watched) begin
        row_q[cfg_slot].mtu <= cfg_qpc_i.mtu;
        row_q[cfg_slot].quantum <= cfg_qpc_i.quantum;
        row_q[cfg_slot].mpr_max_blocks <= cfg_qpc_i.mpr_max_blocks;
        row_q[cfg_slot].imm_ring_log2 <= cfg_qpc_i.imm_ring_log2;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && entry_watched) begin
      op_kind_q[entry_slot] <= entry_i.op.kind;
      op_psn_q[entry_slot]  <= entry_i.op.psn;
    end
    if (data && cmd_watched) begin
      next_psn_q[cmd_slot] <= next_psn_q[cmd_slot] + 1'b1;
    end
    if (row_we_o && row_watched) begin
      if (op_kind_q[row_slot] == OpInit) begin
        // a new connection starts at its own PSN, with the edge from that PSN's block
        next_psn_q[row_slot] <= op_psn_q[row_slot];
        edge_q[row_slot] <= {op_psn_q[row_slot][PsnW-1:BlockPsnW], BlockPsnW'(0)} + init_edge;
      end else if (op_kind_q[row_slot] == OpEdge) begin
        edge_q[row_slot] <= op_psn_q[row_slot];
      end
    end
  end

  // credits held by committed commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ift_out_q  <= '0;
      blk_out_q  <= '0;
      line_out_q <= '0;
      pins_out_q <= '0;
    end else begin
      ift_out_q <= ift_out_q + (IftW + 1)'(data) - (IftW + 1)'(ift_ret_i);
      blk_out_q <= blk_out_q + (BlkW + 1)'(data && cmd.new_block) - (BlkW + 1)'(blk_ret_i);
      line_out_q <= line_out_q + ((data || (retx && !cmd.resident)) ? cmd.lines : '0) -
          (LineW + 1)'(line_ret_i);
      pins_out_q <= pins_out_q + (PinW + 1)'(retx && cmd.resident) - (PinW + 1)'(pin_release_i);
    end
  end

  // stage contents against the model
  assign entry_in_stage = (p_valid_q && busy_qp_o[0] == entry_i.op.qp) ||
      (c_valid_q && busy_qp_o[1] == entry_i.op.qp);
  assign edge_event_watched = entry_valid_i && entry_watched && entry_i.op.kind == OpEdge &&
      known_q[entry_slot];
  assign edge_event_ok = !psn_lt(
      entry_i.op.psn, edge_q[entry_slot]
  ) && entry_i.op.psn - next_psn_q[entry_slot] <= MaxEdgeLead;
  assign prepare_op_matches = op_kind_q[prepare_slot] == p_entry_q.op.kind &&
      op_psn_q[prepare_slot] == p_entry_q.op.psn;
  assign commit_op_matches = op_kind_q[commit_slot] == c_op_q.kind &&
      op_psn_q[commit_slot] == c_op_q.psn;
  assign commit_row_matches = c_row_q.mtu == row_q[commit_slot].mtu &&
      c_row_q.quantum == row_q[commit_slot].quantum &&
      c_row_q.mpr_max_blocks == row_q[commit_slot].mpr_max_blocks &&
      c_row_q.imm_ring_log2 == row_q[commit_slot].imm_ring_log2 &&
      (!known_q[commit_slot] || (c_row_q.next_psn == next_psn_q[commit_slot] &&
                                 c_row_q.edge_psn == edge_q[commit_slot]));

  // The table and admission rules of the scheduler. An operation is admitted
  // only after the write-back of the QP's previous one, so its entry never
  // meets that operation in the prepare or commit stage, even in the cycle
  // the commit finishes.
  `LUG_PROP_ASSUME(sched_env_row_current,
                   !(entry_valid_i && entry_watched) || entry_i.row == row_q[entry_slot])
  `LUG_PROP_ASSUME(sched_env_one_op_per_qp, !(entry_valid_i && entry_watched) || !entry_in_stage)

  // the tracker's edge never moves back and leads the next PSN by at most 16 blocks
  `LUG_PROP_ASSUME(sched_env_edge_forward, !edge_event_watched || edge_event_ok)

  // credits come back only for commands that were sent
  `LUG_PROP_ASSUME(sched_env_ift_returned, (IftW + 1)'(ift_ret_i) <= ift_out_q)
  `LUG_PROP_ASSUME(sched_env_blk_returned, (BlkW + 1)'(blk_ret_i) <= blk_out_q)
  `LUG_PROP_ASSUME(sched_env_lines_returned, (LineW + 1)'(line_ret_i) <= line_out_q)
  `LUG_PROP_ASSUME(sched_env_pin_released, !pin_release_i || pins_out_q != '0)

  // a context write owns the table port in its cycle
  `LUG_PROP_ASSERT(sched_port_left_to_cfg, !(row_we_o && cfg_write_i))

  // PSNs and the edge
  `LUG_PROP_ASSERT(sched_psn_in_order,
                   !(data && cmd_watched && known_q[cmd_slot]) || cmd.psn == next_psn_q[cmd_slot])
  `LUG_PROP_ASSERT(sched_data_below_edge, !(data && cmd_watched && known_q[cmd_slot]) || psn_lt(
                   cmd.psn, edge_q[cmd_slot]))
  `LUG_PROP_ASSERT(sched_retx_below_edge, !(retx && cmd_watched && known_q[cmd_slot]) || psn_lt(
                   cmd.psn, edge_q[cmd_slot]))

  // a QP has one operation in the stage, and its operation and row follow the model
  `LUG_PROP_ASSERT(sched_one_op_in_stage,
                   !(p_valid_q && c_valid_q && prepare_watched && busy_qp_o[0] == busy_qp_o[1]))
  `LUG_PROP_ASSERT(sched_op_in_prepare, !(p_valid_q && prepare_watched) || prepare_op_matches)
  `LUG_PROP_ASSERT(sched_op_in_commit, !(c_valid_q && commit_watched) || commit_op_matches)
  `LUG_PROP_ASSERT(sched_row_in_prepare,
                   !(p_valid_q && prepare_watched) || p_entry_q.row == row_q[prepare_slot])
  `LUG_PROP_ASSERT(sched_row_in_commit, !(c_valid_q && commit_watched) || commit_row_matches)

`ifdef FORMAL
  // Induction helpers for the watched QP. The edge, and an edge event on its
  // way, lead the next PSN by at most 16 blocks. The table row matches the
  // model except during a turn in the commit stage, since a turn moves the
  // next PSN before its write-back and every other operation may end without
  // one.
  logic pending_edge_ok;
  logic table_row_matches;

  assign pending_edge_ok = op_psn_q[0] - next_psn_q[0] <= MaxEdgeLead && !psn_lt(
      op_psn_q[0], edge_q[0]
  );
  assign table_row_matches = row_q[0].next_psn == next_psn_q[0] && row_q[0].edge_psn == edge_q[0];

  `LUG_PROP_ASSERT(sched_edge_lead, !known_q[0] || edge_q[0] - next_psn_q[0] <= MaxEdgeLead)
  `LUG_PROP_ASSERT(sched_edge_event_lead,
                   !(known_q[0] && op_kind_q[0] == OpEdge) || pending_edge_ok)
  `LUG_PROP_ASSERT(
      sched_row_in_table,
      !(known_q[0] && !(c_valid_q && commit_watched && op_kind_q[0] == OpTurn)) || table_row_matches)
`endif

  // credits
  `LUG_PROP_ASSERT(sched_ift_conserved, 32'(ift_free_q) + 32'(ift_out_q) == IftEntries)
  `LUG_PROP_ASSERT(sched_blk_conserved, 32'(blk_free_q) + 32'(blk_out_q) == NumBlocks)
  `LUG_PROP_ASSERT(sched_lines_conserved, 32'(line_free_q) + 32'(line_out_q) == PbufLines)
  `LUG_PROP_ASSERT(sched_pins_conserved, 32'(pin_count_q) == 32'(pins_out_q))

endmodule

bind lug_sched_back lug_sched_commit_props u_sched_commit_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .entry_valid_i(entry_valid_i),
    .entry_ready_o(entry_ready_o),
    .entry_i      (entry_i),
    .cfg_write_i  (cfg_write_i),
    .cfg_qp_i     (cfg_qp_i),
    .cfg_qpc_i    (cfg_qpc_i),
    .p_valid_q    (p_valid),
    .c_valid_q    (c_valid),
    .busy_qp_o    (busy_qp_o),
    .p_entry_q    (prep.entry),
    .c_op_q       (c_op),
    .c_row_q      (c_row),
    .row_we_o     (row_we_o),
    .row_qp_o     (row_qp_o),
    .row_o        (row_o),
    .emit         (emit),
    .cmd          (cmd),
    .ift_ret_i    (ift_ret_i),
    .blk_ret_i    (blk_ret_i),
    .line_ret_i   (line_ret_i),
    .pin_release_i(pin_release_i),
    .ift_free_q   (ift_free),
    .blk_free_q   (blk_free),
    .line_free_q  (line_free),
    .pin_count_q  (pin_count)
);
