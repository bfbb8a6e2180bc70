`include "lug_formal.svh"

// Bound into the scheduler's prepare and commit stages. A resident retransmit pins the
// ring position of its first line, so allocation must stay within one ring
// of every held pin until the framer releases it.
module lug_sched_pin_props
  import lug_cfg_pkg::*;
  import lug_sched_pkg::*;
#(
    localparam int unsigned PinW = $clog2(PinSlots)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [    PosW-1:0]           alloc_pos_q,
    input logic [PinSlots-1:0][PosW-1:0] pin_pos_q,
    input logic [    PinW-1:0]           pin_head_q,
    input logic [      PinW:0]           pin_count_q,
    input logic                          take_pin,
    input logic                          take_lines,
    input logic [    PosW-1:0]           retx_pos,
    input logic                          odd_i,
    input logic                          c_valid_q,
    input sched_op_t                     c_op_q,
    input logic [   LineW-1:0]           look_line_q
);

  localparam logic [PosW-1:0] Span = PosW'(PbufLines);

  // Kept for an induction, which does not finish yet: commits fall in odd
  // cycles, and the owner tag look-up holds the retransmit's line.
  `LUG_PROP_ASSERT(sched_pin_odd_commit, !(take_lines || take_pin) || odd_i)
  `LUG_PROP_ASSERT(sched_pin_look_line,
                   !(c_valid_q && c_op_q.kind == OpRetx) || look_line_q == c_op_q.retx.line)

  // a pin names a line whose latest allocation lies within the last ring
  `LUG_PROP_ASSERT(sched_pin_resident,
                   !take_pin || (alloc_pos_q - retx_pos != '0 && alloc_pos_q - retx_pos <= Span))

  for (genvar i = 0; i < PinSlots; i++) begin : g_pin
    logic [PinW-1:0] index;

    assign index = pin_head_q + PinW'(i);

    `LUG_PROP_ASSERT(sched_pin_not_overrun,
                     (PinW + 1)'(i) >= pin_count_q || alloc_pos_q - pin_pos_q[index] <= Span)
  end

endmodule

bind lug_sched_back lug_sched_pin_props u_pin_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .alloc_pos_q(alloc_pos),
    .pin_pos_q  (u_credits.pin_pos_q),
    .pin_head_q (u_credits.pin_head_q),
    .pin_count_q(pin_count),
    .take_pin   (take_pin),
    .take_lines (take_lines),
    .retx_pos   (pin_pos),
    .odd_i      (odd_i),
    .c_valid_q  (c_valid),
    .c_op_q     (c_op),
    .look_line_q(u_tags.look_line_q)
);
