`include "lug_assert.svh"

module lug_path_lists
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
#(
    parameter int unsigned InFlight = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [TickW-1:0] tick_i,
    input logic [TickW-1:0] probe_interval_i,

    // stage 3 pushes
    input logic           closed_push_i,
    input logic           probe_push_i,
    input logic [QpW-1:0] qp_i,

    // walk start, and no operation in stages 1 to 3
    input logic walk_trigger_i,
    input logic idle_i,

    input  logic           probe_pop_i,
    output logic           probe_valid_o,
    output logic [QpW-1:0] probe_qp_o,
    input  logic           walk_pop_i,
    output logic           walk_valid_o,
    output logic [QpW-1:0] walk_qp_o
);

  localparam int unsigned ListCountW = $clog2(NumQp + 1);
  localparam int unsigned WalkW = $clog2(NumQp + InFlight + 1);

  logic closed_push_ready;
  logic closed_head_valid;
  logic [ListCountW-1:0] closed_count;
  logic probe_push_ready;
  logic probe_head_valid;
  logic [QpW+TickW-1:0] probe_head;
  logic [TickW-1:0] probe_wait;
  logic [WalkW-1:0] walk_left_q;

  // A push waits one cycle in a register, because the stage 3 decision comes
  // too late for the list's counter.
  logic closed_push_q;
  logic [QpW-1:0] closed_qp_q;
  logic probe_push_q;
  logic [QpW+TickW-1:0] probe_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_push_q <= 1'b0;
      probe_push_q  <= 1'b0;
    end else begin
      closed_push_q <= closed_push_i;
      probe_push_q  <= probe_push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (closed_push_i) begin
      closed_qp_q <= qp_i;
    end
    if (probe_push_i) begin
      probe_entry_q <= {qp_i, tick_i + tick_sat(probe_interval_i)};
    end
  end

  // closed gates
  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(QpW)
  ) u_closed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(closed_push_q),
      .push_ready_o(closed_push_ready),
      .push_data_i (closed_qp_q),
      .pop_valid_o (closed_head_valid),
      .pop_ready_i (walk_pop_i),
      .pop_data_o  (walk_qp_o),
      .count_o     (closed_count)
  );

  // QPs with paths to probe, each with its due tick
  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(QpW + TickW)
  ) u_probe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(probe_push_q),
      .push_ready_o(probe_push_ready),
      .push_data_i (probe_entry_q),
      .pop_valid_o (probe_head_valid),
      .pop_ready_i (probe_pop_i),
      .pop_data_o  (probe_head),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign probe_wait    = tick_i - probe_head[TickW-1:0];
  assign probe_valid_o = probe_head_valid && !probe_wait[TickW-1];
  assign probe_qp_o    = probe_head[QpW+TickW-1:TickW];

  // a walk visits every closed QP once after anything that can reopen one;
  // the slots already in flight and a waiting push may add up to InFlight more
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_left_q <= '0;
    end else if (walk_trigger_i) begin
      walk_left_q <= WalkW'(closed_count) + WalkW'(InFlight);
    end else if (walk_pop_i) begin
      walk_left_q <= walk_left_q - 1'b1;
    end else if (closed_count == '0 && !closed_push_q && idle_i) begin
      walk_left_q <= '0;
    end
  end

  assign walk_valid_o = walk_left_q != '0 && closed_head_valid;

  `LUG_ASSERT(closed_list_room, !closed_push_q || closed_push_ready)
  `LUG_ASSERT(probe_list_room, !probe_push_q || probe_push_ready)

endmodule
