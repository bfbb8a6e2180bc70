`include "lug_assert.svh"

// a full queue drops the arbitration winner and counts it, so no source
// stalls, except in a cycle that pops the queue, where the winner waits one
// cycle for the freed slot
module lug_ctrl_evtq
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic own_valid_i,
    output logic own_ready_o,
    input  evt_t own_i,

    input  logic [NumEvtSrcs-1:0] evt_valid_i,
    output logic [NumEvtSrcs-1:0] evt_ready_o,
    input  evt_t [NumEvtSrcs-1:0] evt_i,

    input  logic                 pop_i,
    output logic                 head_valid_o,
    output evt_t                 head_o,
    output logic [EvtCountW-1:0] count_o,

    input  logic overflow_clear_i,
    output logic overflow_o,
    output logic dropped_o,

    input  logic irq_enable_i,
    output logic irq_o
);

  // source 0 is the controller's own, then the unit sources in order
  localparam int unsigned NumSrcs = NumEvtSrcs + 1;

  logic [NumSrcs-1:0] src_valid;
  logic [NumSrcs-1:0] src_ready;
  evt_t [NumSrcs-1:0] src_data;
  logic [NumSrcs-1:0] head_valid;
  logic [NumSrcs-1:0] head_pop;
  evt_t [NumSrcs-1:0] head;
  logic [NumSrcs-1:0] gnt;
  logic gnt_valid;
  evt_t chosen;
  logic queue_ready;
  logic push;
  logic drop;
  logic overflow_q;

  assign src_valid = {evt_valid_i, own_valid_i};
  assign src_data = {evt_i, own_i};
  assign own_ready_o = src_ready[0];
  assign evt_ready_o = src_ready[NumSrcs-1:1];

  // per-source staging
  for (genvar s = 0; s < NumSrcs; s++) begin : g_src
    // fill level not needed
    /* verilator lint_off PINCONNECTEMPTY */
    lug_fifo #(
        .Depth(2),
        .Width($bits(evt_t))
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (1'b0),
        .push_valid_i(src_valid[s]),
        .push_ready_o(src_ready[s]),
        .push_data_i (src_data[s]),
        .pop_valid_o (head_valid[s]),
        .pop_ready_i (head_pop[s]),
        .pop_data_o  (head[s]),
        .count_o     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // round robin into the queue
  // winner taken from the one-hot grant
  /* verilator lint_off PINCONNECTEMPTY */
  lug_rr_arb #(
      .N(NumSrcs)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (head_valid),
      .advance_i  (push || drop),
      .gnt_o      (gnt),
      .gnt_idx_o  (),
      .gnt_valid_o(gnt_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    chosen = '0;
    for (int s = 0; s < NumSrcs; s++) begin
      if (gnt[s]) begin
        chosen = head[s];
      end
    end
  end

  assign push = gnt_valid && queue_ready;
  assign drop = gnt_valid && !queue_ready && !pop_i;
  assign head_pop = (push || drop) ? gnt : '0;

  lug_fifo #(
      .Depth(EvtDepth),
      .Width($bits(evt_t))
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push),
      .push_ready_o(queue_ready),
      .push_data_i (chosen),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (head_o),
      .count_o     (count_o)
  );

  // overflow, a drop wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (drop) begin
      overflow_q <= 1'b1;
    end else if (overflow_clear_i) begin
      overflow_q <= 1'b0;
    end
  end

  assign overflow_o = overflow_q;
  assign dropped_o = drop;
  assign irq_o = irq_enable_i && head_valid_o;

  `LUG_ASSERT(pop_when_valid, pop_i |-> head_valid_o)
  `LUG_ASSERT(drop_only_full, drop |-> 32'(count_o) == EvtDepth)
  `LUG_ASSERT(no_empty_code, push |-> chosen.code != evt_code_e'(4'd0))
  `LUG_COVER(queue_full, 32'(count_o) == EvtDepth)
  `LUG_COVER(dropped, drop)
  `LUG_COVER(all_sources, &head_valid)

endmodule
