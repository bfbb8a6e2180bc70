`include "lug_assert.svh"

module lug_sched_admit
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic odd_i,

    input logic           qp_reset_i,
    input logic [QpW-1:0] qp_reset_qp_i,
    input logic           path_evt_i,
    input logic [QpW-1:0] path_qp_i,
    input logic           path_open_i,

    input  logic           gate_op_valid_i,
    output logic           gate_op_ready_o,
    input  sched_gate_op_t gate_op_i,

    input  logic  retx_valid_i,
    output logic  retx_ready_o,
    output logic  retx_decline_o,
    input  retx_t retx_i,

    input  logic      edge_evt_valid_i,
    output logic      edge_evt_ready_o,
    input  edge_evt_t edge_evt_i,

    input  logic           imm_cpl_valid_i,
    output logic           imm_cpl_ready_o,
    input  logic [QpW-1:0] imm_cpl_qp_i,

    input  logic         release_valid_i,
    output logic         release_ready_o,
    input  release_req_t release_i,

    input  logic           turn_valid_i,
    output logic           turn_ready_o,
    input  logic [QpW-1:0] turn_qp_i,

    input logic cfg_pending_i,
    input logic cfg_aged_i,
    input logic room_next_i,
    input logic [InFlightSlots-1:0] busy_valid_i,
    input logic [InFlightSlots-1:0][QpW-1:0] busy_qp_i,

    output logic      admit_o,
    output logic      admit_turn_o,
    output sched_op_t admit_op_o,
    output logic      cfg_read_o,
    output logic      waiting_o
);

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_closed_q <= '0;
    end else begin
      if (qp_reset_i) begin
        path_closed_q[qp_reset_qp_i] <= 1'b0;
      end
      if (path_evt_i) begin
        path_closed_q[path_qp_i] <= !path_open_i;
      end
    end
  end

  // The path-closed bit is looked up with the offer's QP of the cycle before, since the offer
  // arrives late in its cycle. An offer in its first cycle is taken as having a path unless its
  // QP is the one last declined, which covers the tracker offering the same QP again as soon as
  // it comes back. One taken without a path returns from the path manager.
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
    end else if (retx_valid_i) begin
      held_qp_q <= retx_i.qp;
    end
  end

  assign retx_held = (path_closed_q[held_qp_q] && held_qp_q == retx_i.qp) ||
      (last_valid_q && path_closed_q[last_qp_q] && last_qp_q == retx_i.qp);

  // held state at the decision, for the no-path mark of a taken offer
  logic retx_held_q;

  always_ff @(posedge clk_i) begin
    retx_held_q <= retx_held;
  end

  // busy_valid_i holds the QPs still in flight in the next cycle
  assign gate_op_ok = gate_op_valid_i && !is_busy(gate_op_i.qp, busy_valid_i, busy_qp_i);
  assign retx_ok = retx_valid_i && !retx_held && !is_busy(retx_i.qp, busy_valid_i, busy_qp_i);
  assign edge_ok = edge_evt_valid_i && !is_busy(edge_evt_i.qp, busy_valid_i, busy_qp_i);
  assign imm_ok = imm_cpl_valid_i && !is_busy(imm_cpl_qp_i, busy_valid_i, busy_qp_i);
  assign release_ok = release_valid_i && !is_busy(release_i.qp, busy_valid_i, busy_qp_i);
  assign nondata_valid = gate_op_valid_i || (retx_valid_i && !retx_held) || edge_evt_valid_i ||
      imm_cpl_valid_i || release_valid_i;
  // data waits for any other operation that can go now; one held back by a busy QP does not
  // block turns of other QPs
  assign nondata_ok = gate_op_ok || retx_ok || edge_ok || imm_ok || release_ok;
  assign turn_ok = turn_valid_i && !nondata_ok && !is_busy(turn_qp_i, busy_valid_i, busy_qp_i);

  // A configuration request takes the cursor table port of a slot that admission leaves free,
  // or of any slot once it has waited CfgAgeLimit slots. It never enters the pipeline, so a
  // commit that waits for credits cannot hold it.
  always_comb begin
    sel = SelNone;
    admit_qp = turn_qp_i;
    if (!odd_i) begin
      sel = SelNone;
    end else if (cfg_aged_i) begin
      sel = SelCfgAged;
    end else if (!room_next_i) begin
      sel = cfg_pending_i ? SelCfg : SelNone;
    end else if (gate_op_ok) begin
      sel = SelGateOp;
      admit_qp = gate_op_i.qp;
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
    end else if (cfg_pending_i) begin
      sel = SelCfg;
    end else if (turn_ok) begin
      sel = SelTurn;
    end
  end

  // An offer that cannot go in this decision is declined rather than held, so the tracker can
  // offer the next QP. The decision itself goes on to the next operation or to data.
  logic decline;
  logic decline_q;

  assign decline = odd_i && retx_valid_i && !retx_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= SelNone;
      nondata_valid_q <= 1'b0;
      decline_q <= 1'b0;
    end else begin
      sel_q <= sel;
      nondata_valid_q <= nondata_valid;
      decline_q <= decline;
    end
  end

  always_ff @(posedge clk_i) begin
    admit_qp_q <= admit_qp;
  end

  assign admit_o = !(sel_q inside {SelNone, SelCfg, SelCfgAged});
  assign cfg_read_o = sel_q inside {SelCfg, SelCfgAged};
  assign gate_op_ready_o = sel_q == SelGateOp;
  assign retx_ready_o = sel_q == SelRetx;
  // the offer seen at the decision is held into this cycle, so the decline leaves a register
  assign retx_decline_o = decline_q;
  assign edge_evt_ready_o = sel_q == SelEdge;
  assign imm_cpl_ready_o = sel_q == SelImm;
  assign release_ready_o = sel_q == SelRelease;
  assign turn_ready_o = sel_q == SelTurn;

  always_comb begin
    admit_op_o = '0;
    admit_op_o.kind = OpTurn;
    admit_op_o.qp = admit_qp_q;
    admit_op_o.retx = retx_i;
    admit_op_o.psn = edge_evt_i.edge_psn;
    admit_op_o.imm_limit = edge_evt_i.imm_limit;
    admit_op_o.head = gate_op_i.head;
    case (sel_q)
      SelGateOp: begin
        admit_op_o.kind = gate_op_i.kind;
        admit_op_o.psn  = gate_op_i.psn;
      end
      SelRetx: begin
        admit_op_o.kind = OpRetx;
        admit_op_o.no_path = retx_held_q;
      end
      SelEdge: admit_op_o.kind = OpEdge;
      SelImm:  admit_op_o.kind = OpImmCpl;
      SelRelease: begin
        admit_op_o.kind = OpRelease;
        admit_op_o.psn  = release_i.next_psn;
      end
      default: ;
    endcase
  end


  assign admit_turn_o = sel_q == SelTurn;
  // data of a turn in C yields to any other operation that waits
  assign waiting_o = nondata_valid_q;

  `LUG_ASSERT(granted_retx_offered, sel_q != SelRetx || retx_valid_i)
  `LUG_ASSERT(granted_edge_offered, sel_q != SelEdge || edge_evt_valid_i)
  `LUG_ASSERT(granted_imm_offered, sel_q != SelImm || imm_cpl_valid_i)
  `LUG_ASSERT(granted_release_offered, sel_q != SelRelease || release_valid_i)
  `LUG_ASSERT(granted_op_as_chosen,
              sel_q != SelGateOp || (gate_op_valid_i && gate_op_i.qp == admit_qp_q))
  `LUG_ASSERT(granted_turn_as_chosen, sel_q != SelTurn || (turn_valid_i && turn_qp_i == admit_qp_q))
  `LUG_ASSERT_HANDSHAKE(retx_offer_held, retx_valid_i, retx_ready_o || retx_decline_o, retx_i)
  `LUG_ASSERT(decline_not_taken, !(retx_ready_o && retx_decline_o))
  `LUG_ASSERT(decline_with_offer, !retx_decline_o || retx_valid_i)
  `LUG_ASSERT_HANDSHAKE(edge_offer_held, edge_evt_valid_i, edge_evt_ready_o, edge_evt_i)
  `LUG_ASSERT_HANDSHAKE(imm_offer_held, imm_cpl_valid_i, imm_cpl_ready_o, imm_cpl_qp_i)
  `LUG_ASSERT_HANDSHAKE(release_offer_held, release_valid_i, release_ready_o, release_i)
  `LUG_ASSERT(admit_on_even, !admit_o || !odd_i)
  `LUG_ASSERT(one_qp_in_flight, !admit_o || !is_busy(admit_op_o.qp, busy_valid_i, busy_qp_i))
  `LUG_ASSERT(cfg_read_on_even, !cfg_read_o || !odd_i)
  `LUG_COVER(retx_declined_busy_qp, decline && !retx_held)
  `LUG_COVER(retx_declined_without_path, decline && retx_held)
  `LUG_COVER(decline_slot_to_data, decline && sel == SelTurn)

endmodule
