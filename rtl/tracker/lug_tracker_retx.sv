`include "lug_assert.svh"

module lug_tracker_retx
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // QPs with pending PSNs, each queued at most once
    input logic           join_i,
    input logic [QpW-1:0] join_qp_i,

    // one offer search at a time
    output logic offer_valid_o,
    output op_t  offer_op_o,
    input  logic offer_take_i,
    input  logic offer_done_i,

    // retransmits found by the search and by trimmed NACKs
    input  logic        found_valid_i,
    input  retx_t       found_i,
    input  logic        fast_valid_i,
    input  retx_t       fast_i,
    output logic  [2:0] fast_count_o,

    output logic  retx_valid_o,
    input  logic  retx_ready_i,
    input  logic  retx_decline_i,
    output retx_t retx_o,

    // declined offers, returned to the engine
    output logic  decline_valid_o,
    input  logic  decline_take_i,
    output retx_t decline_o
);

  // qp queue
  logic qp_valid;
  logic [QpW-1:0] qp_head;
  logic qp_push_ready;
  logic [$clog2(NumQp+1)-1:0] qp_count;

  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(QpW)
  ) u_qps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(join_i),
      .push_ready_o(qp_push_ready),
      .push_data_i (join_qp_i),
      .pop_valid_o (qp_valid),
      .pop_ready_i (offer_take_i),
      .pop_data_o  (qp_head),
      .count_o     (qp_count)
  );

  // offer search
  logic busy_q;
  logic found_valid;
  logic found_pop;
  retx_t found_head;
  logic found_push_ready;
  logic [1:0] found_count;

  assign offer_valid_o = qp_valid && !busy_q && found_count == '0;

  always_comb begin
    offer_op_o = '0;
    offer_op_o.kind = ActOfferQp;
    offer_op_o.qp = qp_head;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (offer_take_i) begin
      busy_q <= 1'b1;
    end else if (offer_done_i) begin
      busy_q <= 1'b0;
    end
  end

  lug_fifo #(
      .Depth(2),
      .Width($bits(retx_t))
  ) u_found (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(found_valid_i),
      .push_ready_o(found_push_ready),
      .push_data_i (found_i),
      .pop_valid_o (found_valid),
      .pop_ready_i (found_pop),
      .pop_data_o  (found_head),
      .count_o     (found_count)
  );

  // trimmed NACKs skip the search
  logic  fast_valid;
  logic  fast_pop;
  retx_t fast_head;
  logic  fast_push_ready;

  lug_fifo #(
      .Depth(4),
      .Width($bits(retx_t))
  ) u_fast (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(fast_valid_i),
      .push_ready_o(fast_push_ready),
      .push_data_i (fast_i),
      .pop_valid_o (fast_valid),
      .pop_ready_i (fast_pop),
      .pop_data_o  (fast_head),
      .count_o     (fast_count_o)
  );

  // declined offers
  localparam int unsigned DeclineDepth = 2;

  logic decline_push;
  logic decline_push_ready;
  logic [$clog2(DeclineDepth+1)-1:0] decline_count;

  assign decline_push = retx_valid_o && retx_decline_i;

  lug_fifo #(
      .Depth(DeclineDepth),
      .Width($bits(retx_t))
  ) u_declined (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(decline_push),
      .push_ready_o(decline_push_ready),
      .push_data_i (retx_o),
      .pop_valid_o (decline_valid_o),
      .pop_ready_i (decline_take_i),
      .pop_data_o  (decline_o),
      .count_o     (decline_count)
  );

  // Output register, fast queue first. An offer is loaded only while the declined
  // queue has room for it, so a decline never waits.
  logic  out_valid_q;
  retx_t out_q;
  logic  out_free;
  logic  load;

  assign out_free = !out_valid_q || retx_ready_i || retx_decline_i;
  assign load = out_free && 32'(decline_count) + 32'(decline_push) < DeclineDepth;
  assign fast_pop = load && fast_valid;
  assign found_pop = load && !fast_valid && found_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= load && (fast_valid || found_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= fast_valid ? fast_head : found_head;
    end
  end

  assign retx_valid_o = out_valid_q;
  assign retx_o = out_q;

  `LUG_ASSERT(qp_queue_never_full, !join_i || qp_push_ready)
  `LUG_ASSERT(found_has_room, !found_valid_i || found_push_ready)
  `LUG_ASSERT(fast_has_room, !fast_valid_i || fast_push_ready)
  `LUG_ASSERT(done_while_busy, !offer_done_i || busy_q)
  `LUG_ASSERT(one_found_waits, found_count <= 2'd1)
  `LUG_ASSERT(six_offers_built, 32'(out_valid_q) + 32'(found_count) + 32'(fast_count_o) <= 6)
  `LUG_ASSERT(queue_bounded, 32'(qp_count) <= NumQp)
  `LUG_ASSERT(decline_has_room, !decline_push || decline_push_ready)
  `LUG_ASSERT_HANDSHAKE(retx_hold, retx_valid_o, retx_ready_i || retx_decline_i, retx_o)

endmodule
