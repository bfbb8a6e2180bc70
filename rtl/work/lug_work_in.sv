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
    output logic        flush_valid_o,
    input  logic        flush_ready_i,
    output logic        list_valid_o,
    input  logic        list_ready_i,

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

  // a flush goes to the QP control, every other placed-through PSN to the list
  assign flush_valid_o = placed_valid && placed_o.flush;
  assign list_valid_o = placed_valid && !placed_o.flush;
  assign placed_pop = placed_valid && (placed_o.flush ? flush_ready_i : list_ready_i);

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

endmodule
