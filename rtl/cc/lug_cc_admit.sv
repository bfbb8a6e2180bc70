`include "lug_assert.svh"

module lug_cc_admit
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_cc_pkg::*;
#(
    parameter int unsigned Stages    = 5,
    parameter int unsigned GateDepth = 8,
    parameter int unsigned PathDepth = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [TsW-1:0] now_i,
    input logic           odd_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    // only the kind, QP and length of a commit copy matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic     ack_evt_valid_i,
    output logic     ack_evt_ready_o,
    input  ack_evt_t ack_evt_i,

    input  logic           wheel_valid_i,
    input  logic [QpW-1:0] wheel_qp_i,
    input  logic           wheel_valid_next_i,
    input  logic [QpW-1:0] wheel_qp_next_i,
    output logic           wheel_ready_o,

    input  logic           cfg_pending_i,
    input  logic           cfg_aged_i,
    input  logic [QpW-1:0] cfg_index_i,
    input  logic           cfg_write_i,
    input  logic           cfg_stats_i,
    input  logic [    3:0] cfg_profile_i,
    input  logic [   15:0] cfg_init_kb_i,
    output logic           cfg_taken_o,

    // operations in S1 to S5 and the room left in the event queues
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   [Stages:1] stage_valid_i,
    input cc_op_t [Stages:1] stage_ops_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [     3:0] gate_count_i,
    input logic   [     2:0] path_count_i,

    output logic   admit_o,
    output cc_op_t admit_op_o
);

  localparam logic [WindowW-1:0] AccumMax = WindowW'(1 << 24);

  typedef enum logic [2:0] {
    SelNone,
    SelCfgAged,
    SelQp,
    SelWheel,
    SelCmd,
    SelAck,
    SelCfg
  } sel_e;

  // commit copies, consecutive data commands of one QP merged; a copy that can neither merge nor
  // load waits in the hold register, so the ready comes from a register
  /* verilator lint_off UNUSEDSIGNAL */
  cc_op_t acc_q;
  cc_op_t hold_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic acc_valid_q;
  logic acc_admit;
  logic acc_free;
  logic hold_valid_q;
  logic cmd_take;
  logic cmd_counted;
  cc_op_t cmd_op;
  logic src_valid;
  cc_op_t src_op;
  logic src_merge;
  logic src_load;
  logic acc_valid_d;
  logic [QpW-1:0] acc_qp_d;

  assign cmd_ready_o = !hold_valid_q;
  assign cmd_take = cmd_valid_i && !hold_valid_q;
  assign cmd_counted = cmd_i.kind == CmdData || cmd_i.kind == CmdErr;

  always_comb begin
    cmd_op = '0;
    cmd_op.kind = (cmd_i.kind == CmdErr) ? CcOpErr : CcOpCmd;
    cmd_op.qp = cmd_i.qp;
    cmd_op.bytes = WindowW'(cmd_i.len);
  end

  // the hold register is older than the port
  assign src_valid = hold_valid_q || (cmd_take && cmd_counted);
  assign src_op = hold_valid_q ? hold_q : cmd_op;
  assign acc_free = !acc_valid_q || acc_admit;
  assign src_merge = src_valid && acc_valid_q && !acc_admit && acc_q.kind == CcOpCmd &&
      src_op.kind == CcOpCmd && src_op.qp == acc_q.qp && acc_q.bytes < AccumMax;
  assign src_load = src_valid && !src_merge && acc_free;
  assign acc_valid_d = src_load || (acc_valid_q && !acc_admit);
  assign acc_qp_d = src_load ? src_op.qp : acc_q.qp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q  <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      acc_valid_q  <= acc_valid_d;
      hold_valid_q <= src_valid && !src_merge && !src_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (src_load) begin
      acc_q <= src_op;
    end else if (src_merge) begin
      acc_q.bytes <= acc_q.bytes + src_op.bytes;
    end
    if (!hold_valid_q) begin
      hold_q <= cmd_op;
    end
  end

  // admission: the operation of an even cycle is chosen in the odd cycle before it from what the
  // channels offer then, so every ready comes from a register
  logic admit_ok;
  logic gate_room;
  logic path_room;
  logic [2:0] ops_in_flight;
  logic ack_first_q;
  logic qp_op;
  logic qp_free;
  logic qp_ok;
  logic wheel_ok;
  logic acc_ok;
  logic ack_ok;
  logic cmd_pending_ack;
  logic cfg_ok;
  logic cfg_aged_ok;
  sel_e sel;
  sel_e sel_q;
  logic [QpW-1:0] admit_qp;
  logic [QpW-1:0] admit_qp_q;
  logic qp_take_q;

  // QPs that will be in S1 to S5 in the next cycle
  function automatic logic in_flight_next(input logic [QpW-1:0] qp, input logic [Stages:1] valid,
                                          input cc_op_t [Stages:1] ops);
    logic hit;
    hit = 1'b0;
    for (int s = 1; s < Stages; s++) begin
      hit |= valid[s] && ops[s].qp == qp;
    end
    return hit;
  endfunction

  function automatic logic in_flight(input logic [QpW-1:0] qp, input logic [Stages:1] valid,
                                     input cc_op_t [Stages:1] ops);
    logic hit;
    hit = 1'b0;
    for (int s = 1; s <= Stages; s++) begin
      hit |= valid[s] && ops[s].qp == qp;
    end
    return hit;
  endfunction

  always_comb begin
    ops_in_flight = '0;
    for (int s = 1; s <= Stages; s++) begin
      ops_in_flight += 3'(stage_valid_i[s]);
    end
  end

  // every operation may raise two gate events and one path event; counted in the odd cycle, this
  // still holds in the even one because only S5 pushes
  assign gate_room = 32'(gate_count_i) + 2 * 32'(ops_in_flight) + 2 <= GateDepth;
  assign path_room = 32'(path_count_i) + 32'(ops_in_flight) + 1 <= PathDepth;
  assign admit_ok = odd_i && gate_room && path_room;

  // a commit copy taken before an acknowledgment of the same QP is applied first
  assign cmd_pending_ack = (acc_valid_q && acc_q.qp == ack_evt_i.qp) ||
      (hold_valid_q && hold_q.qp == ack_evt_i.qp) ||
      (cmd_take && cmd_counted && cmd_i.qp == ack_evt_i.qp);

  assign qp_op = qp_evt_i.state != QpError;
  assign qp_free = !qp_take_q;
  assign qp_ok = qp_evt_valid_i && qp_free && qp_op && !in_flight_next(
      qp_evt_i.qp, stage_valid_i, stage_ops_i
  );
  assign wheel_ok = wheel_valid_next_i && !in_flight_next(
      wheel_qp_next_i, stage_valid_i, stage_ops_i
  );
  assign acc_ok = acc_valid_d && !in_flight_next(acc_qp_d, stage_valid_i, stage_ops_i);
  assign ack_ok = ack_evt_valid_i && !in_flight_next(
      ack_evt_i.qp, stage_valid_i, stage_ops_i
  ) && !cmd_pending_ack;
  assign cfg_ok = cfg_pending_i && !in_flight_next(cfg_index_i, stage_valid_i, stage_ops_i);
  assign cfg_aged_ok = cfg_ok && cfg_aged_i;

  always_comb begin
    sel = SelNone;
    admit_qp = ack_evt_i.qp;
    if (!admit_ok) begin
      sel = SelNone;
    end else if (cfg_aged_ok) begin
      sel = SelCfgAged;
      admit_qp = cfg_index_i;
    end else if (qp_ok) begin
      sel = SelQp;
      admit_qp = qp_evt_i.qp;
    end else if (wheel_ok) begin
      sel = SelWheel;
      admit_qp = wheel_qp_next_i;
    end else if (acc_ok && (!ack_first_q || !ack_ok)) begin
      sel = SelCmd;
      admit_qp = acc_qp_d;
    end else if (ack_ok) begin
      sel = SelAck;
    end else if (cfg_ok) begin
      sel = SelCfg;
      admit_qp = cfg_index_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= SelNone;
      qp_take_q <= 1'b0;
    end else begin
      sel_q <= sel;
      // errors wait for the marker on the command copy; the event itself changes nothing
      qp_take_q <= sel == SelQp || (qp_evt_valid_i && qp_free && !qp_op);
    end
  end

  always_ff @(posedge clk_i) begin
    admit_qp_q <= admit_qp;
  end

  assign admit_o = sel_q != SelNone;
  assign acc_admit = sel_q == SelCmd;
  assign wheel_ready_o = sel_q == SelWheel;
  assign qp_evt_ready_o = qp_take_q;
  assign ack_evt_ready_o = sel_q == SelAck;
  assign cfg_taken_o = sel_q == SelCfg || sel_q == SelCfgAged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_first_q <= 1'b0;
    end else if (sel_q == SelCmd) begin
      ack_first_q <= 1'b1;
    end else if (sel_q == SelAck) begin
      ack_first_q <= 1'b0;
    end
  end

  always_comb begin
    admit_op_o = '0;
    admit_op_o.kind = CcOpAck;
    admit_op_o.qp = admit_qp_q;
    admit_op_o.now = now_i;
    admit_op_o.ack = ack_evt_i;
    admit_op_o.cfg_write = cfg_write_i;
    admit_op_o.cfg_stats = cfg_stats_i;
    admit_op_o.cfg_profile = cfg_profile_i;
    admit_op_o.cfg_init_window_kb = cfg_init_kb_i;
    case (sel_q)
      SelQp: admit_op_o.kind = (qp_evt_i.state == QpReady) ? CcOpReady : CcOpReset;
      SelWheel: admit_op_o.kind = CcOpWheel;
      SelCmd: begin
        admit_op_o.kind  = acc_q.kind;
        admit_op_o.bytes = acc_q.bytes;
      end
      SelCfg, SelCfgAged: admit_op_o.kind = CcOpCfg;
      default: ;
    endcase
  end

  `LUG_ASSERT(granted_ack_offered, sel_q != SelAck || ack_evt_valid_i)
  `LUG_ASSERT(granted_qp_offered, !qp_take_q || qp_evt_valid_i)
  `LUG_ASSERT(wheel_as_predicted, sel_q != SelWheel || (wheel_valid_i && wheel_qp_i == admit_qp_q))
  `LUG_ASSERT(acc_as_predicted, sel_q != SelCmd || (acc_valid_q && acc_q.qp == admit_qp_q))
  `LUG_ASSERT(cfg_as_predicted, !cfg_taken_o || (cfg_pending_i && cfg_index_i == admit_qp_q))
  `LUG_ASSERT_HANDSHAKE(ack_offer_held, ack_evt_valid_i, ack_evt_ready_o, ack_evt_i)
  `LUG_ASSERT_HANDSHAKE(qp_offer_held, qp_evt_valid_i, qp_evt_ready_o, qp_evt_i)
  `LUG_ASSERT(admit_on_even, !admit_o || !odd_i)
  `LUG_ASSERT(one_op_per_qp, !admit_o || !in_flight(admit_op_o.qp, stage_valid_i, stage_ops_i))

endmodule
