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
  localparam int unsigned VisitW = WheelSlotW + 1;

  // The walk reaches a linked node's slot at its visit tick, kept modulo two
  // turns because it lies between one tick behind the walk (the detached
  // list) and one turn ahead.
  typedef struct packed {
    logic [TickW-1:0]     deadline;
    logic [TimerTagW-1:0] tag;
    logic                 backoff;
    logic                 armed;
    logic [VisitW-1:0]    visit;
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

  // An arm that moves a linked node to an earlier slot takes three more
  // cycles: the previous node is read, its next pointer written, and the node
  // linked at the head of its new slot. W0 issues nothing meanwhile and reads
  // the held W1 operation again in the link cycle.
  typedef enum logic [1:0] {
    MoveIdle,
    MoveRead,
    MoveWrite,
    MoveLink
  } move_e;

  move_e move_q;
  logic move;
  logic [NodeW-1:0] move_node_q;
  node_t move_data_q;
  logic [NodeW-1:0] move_prev_q;
  logic [WheelSlotW-1:0] move_slot_q;
  logic move_first;
  logic move_first_q;

  // walk of the slot of walk_tick_q - 1
  logic [TickW-1:0] walk_tick_q;
  logic chain_valid_q;
  logic [NodeW-1:0] chain_q;
  logic start_slot;
  logic [TickW-1:0] tick_ahead;
  logic link;
  logic [NodeW-1:0] link_node;
  logic [WheelSlotW-1:0] link_slot;

  // a slot is not detached in the cycle a node is linked into it, nor while
  // a moved node leaves its list
  assign tick_ahead = tick_q - walk_tick_q;
  assign start_slot = !chain_valid_q && !tick_ahead[TickW-1] &&
      !(move_q inside {MoveRead, MoveWrite}) && !(link && link_slot == walk_tick_q[WheelSlotW-1:0]);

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
  logic w0_read;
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
  logic w1_hold;

  assign w1_hold = move_q != MoveIdle;
  assign visit_ok = chain_valid_q && !(w1_valid_q && w1_visit_q) &&
      32'(exp_count) + 32'(w1_valid_q && w1_visit_q) < ExpDepth;

  always_comb begin
    w0_kind = W0Idle;
    w0_arm_ack = 1'b0;
    w0_arm = pkt_arm_i;
    w0_node = chain_q;
    w0_read = 1'b0;
    unique case (move_q)
      MoveIdle: begin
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
        w0_read = w0_kind != W0Idle;
      end
      MoveRead: begin
        w0_node = move_prev_q;
        w0_read = !move_first;
      end
      MoveLink: begin
        w0_node = w1_node_q;
        w0_read = w1_valid_q;
      end
      default: ;
    endcase
  end

  assign pkt_arm_ready_o = w0_kind == W0Arm && !w0_arm_ack;
  assign ack_arm_ready_o = w0_kind == W0Arm && w0_arm_ack;

  // node and previous-node stores, each with the write of the cycle a read is
  // made taken from a log
  node_t node_rdata;
  node_t node_q;
  logic node_we;
  logic [NodeW-1:0] node_waddr;
  node_t node_wdata;
  logic node_log_valid_q;
  logic [NodeW-1:0] node_log_addr_q;
  node_t node_log_data_q;

  logic [NodeW-1:0] prev_rdata;
  logic [NodeW-1:0] prev_q;
  logic prev_we;
  logic [NodeW-1:0] prev_waddr;
  logic [NodeW-1:0] prev_wdata;
  logic prev_log_valid_q;
  logic [NodeW-1:0] prev_log_addr_q;
  logic [NodeW-1:0] prev_log_data_q;

  lug_ram_1r1w #(
      .Depth          (NumNodes),
      .Width          ($bits(node_t)),
      .RegfileMaxDepth(NumNodes)
  ) u_nodes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (node_we),
      .waddr_i(node_waddr),
      .wdata_i(node_wdata),
      .re_i   (w0_read),
      .raddr_i(w0_node),
      .rdata_o(node_rdata)
  );

  lug_ram_1r1w #(
      .Depth          (NumNodes),
      .Width          (NodeW),
      .RegfileMaxDepth(NumNodes)
  ) u_prev (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (prev_we),
      .waddr_i(prev_waddr),
      .wdata_i(prev_wdata),
      .re_i   (w0_read),
      .raddr_i(w0_node),
      .rdata_o(prev_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q       <= 1'b0;
      w1_visit_q       <= 1'b0;
      prefer_arm_q     <= 1'b0;
      node_log_valid_q <= 1'b0;
      prev_log_valid_q <= 1'b0;
    end else begin
      if (!w1_hold) begin
        w1_valid_q <= w0_kind != W0Idle;
        w1_visit_q <= w0_kind == W0Visit;
      end
      node_log_valid_q <= node_we;
      prev_log_valid_q <= prev_we;
      if (w0_kind != W0Idle) begin
        prefer_arm_q <= w0_kind == W0Visit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!w1_hold) begin
      w1_deadline_q <= w0_arm.deadline;
      w1_tag_q <= w0_arm.tag;
      w1_backoff_q <= w0_arm.backoff;
      w1_node_q <= w0_node;
    end
    node_log_addr_q <= node_waddr;
    node_log_data_q <= node_wdata;
    prev_log_addr_q <= prev_waddr;
    prev_log_data_q <= prev_wdata;
  end

  assign node_q = (node_log_valid_q && node_log_addr_q == w1_node_q) ? node_log_data_q : node_rdata;
  assign prev_q = (prev_log_valid_q && prev_log_addr_q == w1_node_q) ? prev_log_data_q : prev_rdata;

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

  // W1: update the node, link it, move it or fire it
  logic w1_active;
  logic live;
  logic due;
  logic [TickW-1:0] link_tick;
  logic [TickW-1:0] due_diff;
  logic [TickW-1:0] late_diff;
  logic [TickW-1:0] arm_ahead;
  logic [VisitW-1:0] visit_ahead;
  logic [WheelSlotW-1:0] link_ahead;
  logic set_linked;
  logic clear_linked;
  logic fire;

  assign w1_active = w1_valid_q && !w1_hold;
  assign live_ift_o = IftW'(w1_node_q);
  assign live = 32'(w1_node_q) >= IftEntries || live_i;
  assign due_diff = tick_q - node_q.deadline;
  assign due = !due_diff[TickW-1];
  assign move_first = head_valid_q[move_slot_q] && head_q[move_slot_q] == move_node_q;

  always_comb begin
    node_we = 1'b0;
    node_waddr = w1_node_q;
    node_wdata = node_q;
    prev_we = 1'b0;
    prev_waddr = '0;
    prev_wdata = w1_node_q;
    link = 1'b0;
    link_node = w1_node_q;
    set_linked = 1'b0;
    clear_linked = 1'b0;
    move = 1'b0;
    fire = 1'b0;
    link_tick = w1_visit_q ? node_q.deadline : w1_deadline_q;
    if (move_q == MoveLink) begin
      link_tick = move_data_q.deadline;
    end

    // a deadline already passed by the walk goes to the next slot it visits
    late_diff = link_tick - walk_tick_q;
    if (late_diff[TickW-1]) begin
      link_tick = walk_tick_q;
    end
    link_slot = link_tick[WheelSlotW-1:0];
    link_ahead = link_slot - walk_tick_q[WheelSlotW-1:0];
    arm_ahead = link_tick - walk_tick_q;
    visit_ahead = node_q.visit - walk_tick_q[VisitW-1:0];

    if (w1_active && !w1_visit_q) begin
      node_we = 1'b1;
      node_wdata.deadline = w1_deadline_q;
      node_wdata.tag = w1_tag_q;
      node_wdata.backoff = w1_backoff_q;
      node_wdata.armed = 1'b1;
      // A linked node whose slot comes later than the new deadline is moved,
      // and one in the detached list or an earlier slot waits for its visit.
      if (!node_linked) begin
        link = 1'b1;
        set_linked = 1'b1;
      end else if (visit_ahead != '0 && !visit_ahead[VisitW-1] &&
                   arm_ahead < TickW'(visit_ahead)) begin
        move = 1'b1;
      end
    end else if (w1_active) begin
      node_we = 1'b1;
      if (!node_q.armed || !live) begin
        node_wdata.armed = 1'b0;
        clear_linked = 1'b1;
      end else if (due) begin
        fire = 1'b1;
        node_wdata.armed = 1'b0;
        clear_linked = 1'b1;
      end else begin
        link = 1'b1;
        set_linked = 1'b1;
      end
    end

    // move: out of the old list, through the previous node or the slot head
    unique case (move_q)
      MoveRead: begin
        prev_we = !move_first && move_data_q.next_valid;
        prev_waddr = move_data_q.next;
        prev_wdata = move_prev_q;
      end
      MoveWrite: begin
        node_we = !move_first_q;
        node_waddr = move_prev_q;
        node_wdata = node_rdata;
        node_wdata.next_valid = move_data_q.next_valid;
        node_wdata.next = move_data_q.next;
      end
      MoveLink: begin
        link = 1'b1;
        link_node = move_node_q;
        node_we = 1'b1;
        node_waddr = move_node_q;
        node_wdata = move_data_q;
      end
      default: ;
    endcase

    // link at the slot head
    if (link) begin
      node_wdata.visit = walk_tick_q[VisitW-1:0] + {1'b0, link_ahead};
      node_wdata.next_valid = head_valid_q[link_slot];
      node_wdata.next = head_q[link_slot];
      prev_we = head_valid_q[link_slot];
      prev_waddr = head_q[link_slot];
      prev_wdata = link_node;
    end
  end

  // heads, chain and moves
  logic [WheelSlotW-1:0] start_index;

  assign start_index = walk_tick_q[WheelSlotW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_pkt_q <= '0;
      linked_ack_q <= '0;
    end else if (set_linked || clear_linked) begin
      if (node_is_ack) begin
        linked_ack_q[node_qp] <= set_linked;
      end else begin
        linked_pkt_q[node_ift] <= set_linked;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q <= MoveIdle;
    end else begin
      unique case (move_q)
        MoveIdle:  if (move) move_q <= MoveRead;
        MoveRead:  move_q <= MoveWrite;
        MoveWrite: move_q <= MoveLink;
        default:   move_q <= MoveIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      move_node_q <= w1_node_q;
      move_data_q <= node_wdata;
      move_prev_q <= prev_q;
      move_slot_q <= node_q.visit[WheelSlotW-1:0];
    end
    if (move_q == MoveRead) begin
      move_first_q <= move_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= '0;
      walk_tick_q   <= '0;
      chain_valid_q <= 1'b0;
      chain_q       <= '0;
    end else begin
      if (w1_active && w1_visit_q) begin
        chain_valid_q <= node_q.next_valid;
        chain_q       <= node_q.next;
      end else if (start_slot) begin
        chain_valid_q <= head_valid_q[start_index];
        chain_q       <= head_q[start_index];
        walk_tick_q   <= walk_tick_q + 1'b1;
      end
      if (start_slot) begin
        head_valid_q[start_index] <= 1'b0;
      end
      if (move_q == MoveRead && move_first) begin
        head_valid_q[move_slot_q] <= move_data_q.next_valid;
        head_q[move_slot_q] <= move_data_q.next;
      end
      if (link) begin
        head_valid_q[link_slot] <= 1'b1;
        head_q[link_slot] <= link_node;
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
  `LUG_ASSERT(move_of_linked, !move || node_linked)
  `LUG_ASSERT_HANDSHAKE(exp_hold, exp_valid_o, exp_ready_i, exp_o)

endmodule
