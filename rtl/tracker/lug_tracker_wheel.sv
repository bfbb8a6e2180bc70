`include "lug_assert.svh"

module lug_tracker_wheel
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [     15:0] tick_cycles_i,
    output logic [TickW-1:0] tick_o,

    // arm requests, one queue per timer kind
    input  logic     pkt_arm_valid_i,
    output logic     pkt_arm_ready_o,
    input  arm_req_t pkt_arm_i,
    input  logic     ack_arm_valid_i,
    output logic     ack_arm_ready_o,
    input  arm_req_t ack_arm_i,

    // entry liveness for dropping freed nodes
    output logic [IftW-1:0] live_ift_o,
    input  logic            live_i,

    // expiries to the engine
    output logic    exp_valid_o,
    input  logic    exp_ready_i,
    output expiry_t exp_o
);

  localparam int unsigned ExpDepth = 4;

  typedef struct packed {
    logic [TickW-1:0]     deadline;
    logic [TimerTagW-1:0] tag;
    logic                 backoff;
    logic                 armed;
    logic                 next_valid;
    logic [NodeW-1:0]     next;
  } node_t;

  // ticks
  logic [15:0] div_q;
  logic [TickW-1:0] tick_q;
  logic tick_now;

  assign tick_now = div_q + 16'd1 >= tick_cycles_i;
  assign tick_o   = tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_q  <= '0;
      tick_q <= '0;
    end else if (tick_now) begin
      div_q  <= '0;
      tick_q <= tick_q + 1'b1;
    end else begin
      div_q <= div_q + 1'b1;
    end
  end

  // slot heads
  logic [WheelSlots-1:0] head_valid_q;
  logic [WheelSlots-1:0][NodeW-1:0] head_q;

  // walk of the slot of walk_tick_q - 1
  logic [TickW-1:0] walk_tick_q;
  logic chain_valid_q;
  logic [NodeW-1:0] chain_q;
  logic start_slot;
  logic [TickW-1:0] tick_ahead;
  logic link;
  logic unlink;
  logic [WheelSlotW-1:0] link_slot;

  // a slot is not detached in the cycle a node is linked into it
  assign tick_ahead = tick_q - walk_tick_q;
  assign start_slot = !chain_valid_q && !tick_ahead[TickW-1] &&
      !(link && link_slot == walk_tick_q[WheelSlotW-1:0]);

  // W0: pick an arm or the next node of the chain
  typedef enum logic [1:0] {
    W0Idle,
    W0Arm,
    W0Visit
  } w0_e;

  w0_e w0_kind;
  logic w0_arm_ack;
  arm_req_t w0_arm;
  logic [NodeW-1:0] w0_node;
  logic visit_ok;
  logic prefer_arm_q;
  logic [$clog2(ExpDepth+1)-1:0] exp_count;
  logic exp_push_ready;

  logic w1_valid_q;
  logic w1_visit_q;
  logic [TickW-1:0] w1_deadline_q;
  logic [TimerTagW-1:0] w1_tag_q;
  logic w1_backoff_q;
  logic [NodeW-1:0] w1_node_q;

  assign visit_ok = chain_valid_q && !(w1_valid_q && w1_visit_q) &&
      32'(exp_count) + 32'(w1_valid_q && w1_visit_q) < ExpDepth;

  always_comb begin
    w0_kind = W0Idle;
    w0_arm_ack = 1'b0;
    w0_arm = pkt_arm_i;
    w0_node = chain_q;
    if (visit_ok && (!prefer_arm_q || !(pkt_arm_valid_i || ack_arm_valid_i))) begin
      w0_kind = W0Visit;
    end else if (ack_arm_valid_i) begin
      w0_kind = W0Arm;
      w0_arm_ack = 1'b1;
      w0_arm = ack_arm_i;
    end else if (pkt_arm_valid_i) begin
      w0_kind = W0Arm;
    end
    if (w0_kind == W0Arm) begin
      w0_node = w0_arm.node;
    end
  end

  assign pkt_arm_ready_o = w0_kind == W0Arm && !w0_arm_ack;
  assign ack_arm_ready_o = w0_kind == W0Arm && w0_arm_ack;

  // node store, with the write of the cycle a read is made taken from a log
  node_t node_rdata;
  node_t node_q;
  logic node_we;
  node_t node_wdata;
  logic log_valid_q;
  logic [NodeW-1:0] log_node_q;
  node_t log_data_q;

  lug_ram_1r1w #(
      .Depth          (NumNodes),
      .Width          ($bits(node_t)),
      .RegfileMaxDepth(NumNodes)
  ) u_nodes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (node_we),
      .waddr_i(w1_node_q),
      .wdata_i(node_wdata),
      .re_i   (w0_kind != W0Idle),
      .raddr_i(w0_node),
      .rdata_o(node_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q   <= 1'b0;
      w1_visit_q   <= 1'b0;
      prefer_arm_q <= 1'b0;
      log_valid_q  <= 1'b0;
    end else begin
      w1_valid_q  <= w0_kind != W0Idle;
      w1_visit_q  <= w0_kind == W0Visit;
      log_valid_q <= node_we;
      if (w0_kind != W0Idle) begin
        prefer_arm_q <= w0_kind == W0Visit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    w1_deadline_q <= w0_arm.deadline;
    w1_tag_q <= w0_arm.tag;
    w1_backoff_q <= w0_arm.backoff;
    w1_node_q <= w0_node;
    log_node_q <= w1_node_q;
    log_data_q <= node_wdata;
  end

  assign node_q = (log_valid_q && log_node_q == w1_node_q) ? log_data_q : node_rdata;

  // Linked bits sit in flops, because an arm of a node never used since
  // reset reads them before anything has written the node. The packet
  // timers' bits and the ACK timers' bits are kept apart, so each is indexed
  // over a power-of-two range although the node count is not one.
  logic [IftEntries-1:0] linked_pkt_q;
  logic [NumQp-1:0] linked_ack_q;
  logic node_is_ack;
  logic [IftW-1:0] node_ift;
  logic [QpW-1:0] node_qp;
  logic node_linked;

  assign node_is_ack = 32'(w1_node_q) >= IftEntries;
  assign node_ift = w1_node_q[IftW-1:0];
  assign node_qp = QpW'(w1_node_q - NodeW'(IftEntries));
  assign node_linked = node_is_ack ? linked_ack_q[node_qp] : linked_pkt_q[node_ift];

  // W1: update the node, link it or fire it
  logic live;
  logic due;
  logic [TickW-1:0] link_tick;
  logic [TickW-1:0] due_diff;
  logic [TickW-1:0] late_diff;
  logic fire;
  logic chain_next_valid;
  logic [NodeW-1:0] chain_next;

  assign live_ift_o = IftW'(w1_node_q);
  assign live = 32'(w1_node_q) >= IftEntries || live_i;
  assign due_diff = tick_q - node_q.deadline;
  assign due = !due_diff[TickW-1];

  always_comb begin
    node_wdata = node_q;
    node_we = 1'b0;
    link = 1'b0;
    unlink = 1'b0;
    fire = 1'b0;
    link_tick = w1_visit_q ? node_q.deadline : w1_deadline_q;
    chain_next_valid = node_q.next_valid;
    chain_next = node_q.next;
    if (w1_valid_q && !w1_visit_q) begin
      node_we = 1'b1;
      node_wdata.deadline = w1_deadline_q;
      node_wdata.tag = w1_tag_q;
      node_wdata.backoff = w1_backoff_q;
      node_wdata.armed = 1'b1;
      link = !node_linked;
    end else if (w1_valid_q) begin
      node_we = 1'b1;
      if (!node_q.armed || !live) begin
        node_wdata.armed = 1'b0;
        unlink = 1'b1;
      end else if (due) begin
        fire = 1'b1;
        node_wdata.armed = 1'b0;
        unlink = 1'b1;
      end else begin
        link = 1'b1;
      end
    end
    // a deadline already passed by the walk goes to the next slot it visits
    late_diff = link_tick - walk_tick_q;
    if (late_diff[TickW-1]) begin
      link_tick = walk_tick_q;
    end
    link_slot = link_tick[WheelSlotW-1:0];
    if (link) begin
      node_wdata.next_valid = head_valid_q[link_slot];
      node_wdata.next = head_q[link_slot];
    end
  end

  // heads and chain
  logic [WheelSlotW-1:0] start_index;

  assign start_index = walk_tick_q[WheelSlotW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_pkt_q <= '0;
      linked_ack_q <= '0;
    end else if (link || unlink) begin
      if (node_is_ack) begin
        linked_ack_q[node_qp] <= link;
      end else begin
        linked_pkt_q[node_ift] <= link;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= '0;
      walk_tick_q   <= '0;
      chain_valid_q <= 1'b0;
      chain_q       <= '0;
    end else begin
      if (w1_valid_q && w1_visit_q) begin
        chain_valid_q <= chain_next_valid;
        chain_q       <= chain_next;
      end else if (start_slot) begin
        chain_valid_q <= head_valid_q[start_index];
        chain_q       <= head_q[start_index];
        walk_tick_q   <= walk_tick_q + 1'b1;
      end
      if (start_slot) begin
        head_valid_q[start_index] <= 1'b0;
      end
      if (link) begin
        head_valid_q[link_slot] <= 1'b1;
        head_q[link_slot] <= w1_node_q;
      end
    end
  end

  // expiries
  expiry_t exp_push;

  assign exp_push.node = w1_node_q;
  assign exp_push.tag = node_q.tag;
  assign exp_push.backoff = node_q.backoff;

  lug_fifo #(
      .Depth(ExpDepth),
      .Width($bits(expiry_t))
  ) u_expiries (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(fire),
      .push_ready_o(exp_push_ready),
      .push_data_i (exp_push),
      .pop_valid_o (exp_valid_o),
      .pop_ready_i (exp_ready_i),
      .pop_data_o  (exp_o),
      .count_o     (exp_count)
  );

  `LUG_ASSERT(expiry_has_room, !fire || exp_push_ready)
  `LUG_ASSERT(visit_never_back_to_back, !(w1_valid_q && w1_visit_q && w0_kind == W0Visit))
  `LUG_ASSERT_HANDSHAKE(exp_hold, exp_valid_o, exp_ready_i, exp_o)

endmodule
