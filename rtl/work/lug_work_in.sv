`include "lug_assert.svh"

module lug_work_in
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // committed messages from the scheduler
    input  logic      msg_done_valid_i,
    output logic      msg_done_ready_o,
    input  msg_done_t msg_done_i,
    output logic      done_valid_o,
    input  logic      done_ready_i,
    output msg_done_t done_o,

    // placed-through PSNs and flushes
    input  logic        placed_evt_valid_i,
    output logic        placed_evt_ready_o,
    input  placed_evt_t placed_evt_i,
    output placed_evt_t placed_o,
    output logic        list_valid_o,
    input  logic        list_ready_i,

    // flush requests in arrival order
    output logic        flush_valid_o,
    input  logic        flush_ready_i,
    output placed_evt_t flush_o,
    output logic        flush_queued_o,

    // reports taken ahead of the last flush and not yet applied
    output logic dones_ahead_o
);

  localparam int unsigned DoneW = $bits(msg_done_t);
  localparam int unsigned PlacedW = $bits(placed_evt_t);

  logic [DoneW-1:0] done_data;
  logic placed_valid;
  logic placed_pop;
  logic [PlacedW-1:0] placed_data;

  lug_skid #(
      .Width(DoneW)
  ) u_done_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (msg_done_valid_i),
      .in_ready_o (msg_done_ready_o),
      .in_data_i  (msg_done_i),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_data)
  );

  assign done_o = msg_done_t'(done_data);

  lug_skid #(
      .Width(PlacedW)
  ) u_placed_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (placed_evt_valid_i),
      .in_ready_o (placed_evt_ready_o),
      .in_data_i  (placed_evt_i),
      .out_valid_o(placed_valid),
      .out_ready_i(placed_pop),
      .out_data_o (placed_data)
  );

  assign placed_o = placed_evt_t'(placed_data);

  // a flush goes to the flush queue, every other placed-through PSN to the list
  logic flush_push;
  logic flush_push_ready;

  assign flush_push   = placed_valid && placed_o.flush;
  assign list_valid_o = placed_valid && !placed_o.flush;
  assign placed_pop   = placed_valid && (placed_o.flush ? flush_push_ready : list_ready_i);

  // The QP control takes one flush per descriptor read round trip. Flush
  // requests wait here instead, so they never hold the placed-through PSNs of
  // live QPs, and the tracker's output behind them. A QP has at most one flush
  // request until it is reset and made ready, and both wait for this queue to
  // drain, so one entry per QP never fills.
  typedef struct packed {
    logic [QpW-1:0] qp;
    err_code_e      code;
  } flush_t;

  localparam int unsigned FlushW = $bits(flush_t);

  logic [FlushW-1:0] flush_data;
  flush_t flush_head;
  logic [$clog2(NumQp + 1)-1:0] flush_count;

  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(FlushW)
  ) u_flush (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(flush_push),
      .push_ready_o(flush_push_ready),
      .push_data_i (flush_t'{qp: placed_o.qp, code: placed_o.code}),
      .pop_valid_o (flush_valid_o),
      .pop_ready_i (flush_ready_i),
      .pop_data_o  (flush_data),
      .count_o     (flush_count)
  );

  assign flush_head = flush_t'(flush_data);

  always_comb begin
    flush_o = '0;
    flush_o.qp = flush_head.qp;
    flush_o.flush = 1'b1;
    flush_o.code = flush_head.code;
  end

  assign flush_queued_o = flush_count != '0;

  // A flush must not start before the msg_done reports taken ahead of it are
  // applied, so their messages complete with status OK. The count of reports
  // in the input skid is taken when a flush is taken, and counted down.
  logic [1:0] done_held_q;
  logic [1:0] dones_ahead_q;
  logic done_in;
  logic done_out;
  logic flush_take;

  assign done_in = msg_done_valid_i && msg_done_ready_o;
  assign done_out = done_valid_o && done_ready_i;
  assign flush_take = placed_pop && placed_o.flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_held_q   <= '0;
      dones_ahead_q <= '0;
    end else begin
      done_held_q <= done_held_q + 2'(done_in) - 2'(done_out);
      if (flush_take) begin
        dones_ahead_q <= done_held_q + 2'(done_in) - 2'(done_out);
      end else if (done_out && dones_ahead_q != '0) begin
        dones_ahead_q <= dones_ahead_q - 1'b1;
      end
    end
  end

  assign dones_ahead_o = dones_ahead_q != '0;

  `LUG_ASSERT(done_skid_count, 32'(done_held_q) <= 2 && dones_ahead_q <= done_held_q)
  `LUG_ASSERT_HANDSHAKE(done_hold, done_valid_o, done_ready_i, done_o)
  `LUG_ASSERT_HANDSHAKE(flush_hold, flush_valid_o, flush_ready_i, flush_o)
  `LUG_ASSERT(flush_has_room, !flush_push || flush_push_ready)

endmodule
