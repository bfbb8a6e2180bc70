`include "lug_assert.svh"

module lug_cc_wheel
  import lug_cfg_pkg::*;
  import lug_cc_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic [TsW-1:0] now_i,
    input logic           odd_i,

    input  logic                  insert_i,
    input  logic [       QpW-1:0] insert_qp_i,
    input  logic [       TsW-1:0] insert_time_i,
    output logic [WheelSlotW-1:0] insert_slot_o,

    input logic                  pull_i,
    input logic [WheelSlotW-1:0] pull_slot_i,

    output logic           op_valid_o,
    input  logic           op_ready_i,
    output logic [QpW-1:0] op_qp_o,
    output logic           op_valid_d_o,
    output logic [QpW-1:0] op_qp_d_o
);

  localparam int unsigned FarTicks = WheelSlots - 2;

  logic [WheelSlots-1:0] slot_valid_q;
  logic [WheelSlots-1:0][QpW-1:0] slot_head_q;
  logic [WheelSlots-1:0][QpW-1:0] slot_tail_q;
  logic [WheelSlotW-1:0] serve_q;
  logic [WheelSlotW-1:0] now_slot;
  logic walk_valid_q;
  logic walk_wait_q;
  logic [QpW-1:0] walk_head_q;
  logic [QpW-1:0] walk_tail_q;
  logic detach;
  logic advance;
  logic last_node;
  logic [TsW-1:0] ahead;
  logic [WheelSlotW-1:0] insert_slot;
  logic [WheelSlotW-1:0] next_slot;
  logic pull;
  logic append;
  logic [WheelSlotW-1:0] append_slot;
  logic [QpW-1:0] append_first;
  logic [QpW-1:0] append_last;
  logic link_write;
  logic [QpW-1:0] next_qp;

  // the wheel runs a cycle behind the time input, so the slot choice starts at a register
  logic [TsW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_i;
    end
  end

  assign now_slot = WheelSlotW'(now_q >> WheelTickLog2);

  // a deadline that passed while the operation was in flight goes to the current slot, and a far
  // one waits in the last slot and is looked at again
  assign ahead = insert_time_i - now_q;
  always_comb begin
    if (ahead[TsW-1]) begin
      insert_slot = now_slot;
    end else if ((ahead >> WheelTickLog2) >= TsW'(FarTicks)) begin
      insert_slot = WheelSlotW'(now_slot + WheelSlotW'(FarTicks));
    end else begin
      insert_slot = WheelSlotW'(insert_time_i >> WheelTickLog2);
    end
  end

  assign insert_slot_o = insert_slot;

  // a slot is served once time has left it
  assign detach = !walk_valid_q && serve_q != now_slot;
  assign advance = op_valid_o && op_ready_i;
  assign last_node = walk_head_q == walk_tail_q;
  assign next_slot = detach ? WheelSlotW'(serve_q + 1'b1) : serve_q;

  // A pulled slot's list is appended to the slot detached next, so its nodes are visited ahead of
  // every later slot. A list already detached is left to the walk.
  assign pull = pull_i && slot_valid_q[pull_slot_i] && pull_slot_i != serve_q &&
      pull_slot_i != next_slot;

  // an insert appends one node, a pull a whole list
  assign append = insert_i || pull;
  assign append_slot = pull_i ? next_slot : insert_slot;
  assign append_first = pull_i ? slot_head_q[pull_slot_i] : insert_qp_i;
  assign append_last = pull_i ? slot_tail_q[pull_slot_i] : insert_qp_i;
  assign link_write = append && slot_valid_q[append_slot];

  // walk state
  logic walk_valid_d;
  logic walk_wait_d;
  logic [QpW-1:0] walk_head_d;

  always_comb begin
    walk_valid_d = walk_valid_q;
    walk_wait_d  = 1'b0;
    walk_head_d  = walk_head_q;
    if (detach) begin
      walk_valid_d = slot_valid_q[serve_q];
      walk_head_d  = slot_head_q[serve_q];
    end else if (walk_wait_q) begin
      walk_head_d = next_qp;
    end
    if (advance) begin
      walk_valid_d = !last_node;
      walk_wait_d  = !last_node;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      serve_q <= '0;
      walk_valid_q <= 1'b0;
      walk_wait_q <= 1'b0;
    end else begin
      walk_valid_q <= walk_valid_d;
      walk_wait_q  <= walk_wait_d;
      if (detach) begin
        serve_q <= serve_q + 1'b1;
        slot_valid_q[serve_q] <= 1'b0;
      end
      if (pull) begin
        slot_valid_q[pull_slot_i] <= 1'b0;
      end
      if (append) begin
        slot_valid_q[append_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    walk_head_q <= walk_head_d;
    if (detach) begin
      walk_tail_q <= slot_tail_q[serve_q];
    end
    if (append) begin
      slot_tail_q[append_slot] <= append_last;
      if (!slot_valid_q[append_slot] || (detach && serve_q == append_slot)) begin
        slot_head_q[append_slot] <= append_first;
      end
    end
  end

  // next links, single port: walks read on even cycles, inserts and pulls write on odd cycles
  lug_ram_sp #(
      .Depth(NumQp),
      .Width(QpW)
  ) u_links (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (advance || link_write),
      .we_i   (link_write),
      .addr_i (link_write ? slot_tail_q[append_slot] : walk_head_q),
      .wdata_i(append_first),
      .rdata_o(next_qp)
  );

  assign op_valid_o = walk_valid_q && !walk_wait_q;
  assign op_qp_o = walk_head_q;
  assign op_valid_d_o = walk_valid_d && !walk_wait_d;
  assign op_qp_d_o = walk_head_d;

  `LUG_ASSERT(walk_on_even, !advance || !odd_i)
  `LUG_ASSERT(insert_on_odd, !insert_i || odd_i)
  `LUG_ASSERT(pull_on_odd, !pull_i || odd_i)
  `LUG_ASSERT(pull_alone, !(pull_i && insert_i))
  `LUG_ASSERT(insert_not_stale, !insert_i || !ahead[TsW-1] || now_q - insert_time_i < TsW'(16))
  `LUG_COVER(far_deadline, insert_i && (ahead >> WheelTickLog2) >= TsW'(FarTicks))
  `LUG_COVER(list_pulled, pull)
  `LUG_COVER(pull_of_detached, pull_i && !pull && pull_slot_i == WheelSlotW'(serve_q - 1'b1))

endmodule
