`include "lug_assert.svh"

module lug_sched_gate
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic      work_evt_valid_i,
    output logic      work_evt_ready_o,
    input  work_evt_t work_evt_i,

    input  logic      cc_gate_valid_i,
    output logic      cc_gate_ready_o,
    input  gate_evt_t cc_gate_i,

    input  logic      path_gate_valid_i,
    output logic      path_gate_ready_o,
    input  gate_evt_t path_gate_i,

    input  logic      fb_valid_i,
    output logic      fb_ready_o,
    input  sched_fb_t fb_i,

    input  logic           push_valid_i,
    output logic           push_ready_o,
    input  logic [QpW-1:0] push_qp_i,

    output logic           op_valid_o,
    input  logic           op_ready_i,
    output sched_gate_op_t op_o,

    output logic           turn_valid_o,
    input  logic           turn_ready_i,
    output logic [QpW-1:0] turn_qp_o,
    output logic           turn_stop_o,

    output logic           close_valid_o,
    output logic [QpW-1:0] close_qp_o,

    output logic [QpW:0] ring_count_o
);

  localparam int unsigned RowAddrW = (GateRows > 1) ? $clog2(GateRows) : 1;
  localparam int unsigned OpQueueDepth = 4;
  localparam int unsigned OpCountW = $clog2(OpQueueDepth + 1);
  localparam int unsigned PushQueueDepth = 2;

  typedef enum logic [2:0] {
    SrcNone = 3'd0,
    SrcFb   = 3'd1,
    SrcQp   = 3'd2,
    SrcWork = 3'd3,
    SrcCc   = 3'd4,
    SrcPath = 3'd5,
    SrcPop  = 3'd6
  } gate_src_e;

  // second stage
  logic                                   s1_valid_q;
  gate_src_e                              s1_src_q;
  logic           [              QpW-1:0] s1_qp_q;
  qp_state_e                              s1_state_q;
  err_code_e                              s1_code_q;
  logic                                   s1_open_q;
  logic           [                  2:0] s1_bit_q;
  logic                                   s1_hold_q;
  logic                                   s1_turn_end_q;
  logic                                   s1_poll_room_q;
  sched_fb_e                              s1_fb_q;
  logic           [             MsgW-1:0] s1_head_q;
  logic           [             PsnW-1:0] s1_psn_q;

  // source choice
  gate_src_e                              src;
  logic           [              QpW-1:0] src_qp;
  logic                                   pop_first_q;
  logic                                   pop_ok;
  logic                                   op_room;
  logic           [         OpCountW-1:0] op_count;

  // ring and queues
  logic                                   ring_push_valid;
  logic                                   ring_push_ready;
  logic           [              QpW-1:0] ring_push_qp;
  logic                                   ring_pop_valid;
  logic                                   ring_pop_ready;
  logic           [              QpW-1:0] ring_head;
  logic           [$clog2(NumQp + 1)-1:0] ring_count;
  logic                                   push_queue_valid;
  logic                                   push_queue_ready;
  logic           [              QpW-1:0] push_queue_qp;
  logic           [                  1:0] push_count;
  logic                                   op_push_valid;
  logic                                   op_push_ready;
  sched_gate_op_t                         op_push;

  // gate store
  logic           [         RowAddrW-1:0] read_row;
  logic           [         GateRowW-1:0] ram_rdata;
  logic           [         GateRows-1:0] row_valid_q;
  logic                                   ram_we;
  logic           [         RowAddrW-1:0] write_row;
  logic           [         GateRowW-1:0] write_data;
  logic                                   fwd_valid_q;
  logic           [         RowAddrW-1:0] fwd_row_q;
  logic           [         GateRowW-1:0] fwd_data_q;
  logic                                   s1_row_valid_q;
  logic           [         GateRowW-1:0] row_now;
  logic           [        GateSlotW-1:0] slot;
  logic           [         GateBits-1:0] bits_old;
  logic           [         GateBits-1:0] bits_new;
  logic                                   open_old;
  logic                                   open_new;
  logic                                   push_now;
  logic                                   leave_now;

  // pending turns, two deep so that a pop overlaps the admission of the previous one
  localparam int unsigned TurnSlots = 2;
  logic [TurnSlots-1:0] turn_valid_q;
  logic [TurnSlots-1:0][QpW-1:0] turn_qp_q;
  logic [TurnSlots-1:0] turn_stop_q;
  logic turn_head_q;
  logic turn_tail;
  logic turn_room;

  function automatic logic all_open(input logic [GateBits-1:0] bits);
    return bits[GbReady] && bits[GbWork] && bits[GbWindow] && bits[GbPacer] && bits[GbPath] &&
        !bits[GbHold];
  endfunction

  // feedback from the commit stage waits in a queue with a registered ready
  logic fb_valid;
  logic fb_ready;
  sched_fb_t fb;
  logic [1:0] fb_count;

  lug_fifo #(
      .Depth(2),
      .Width($bits(sched_fb_t))
  ) u_fb_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(fb_valid_i),
      .push_ready_o(fb_ready_o),
      .push_data_i (fb_i),
      .pop_valid_o (fb_valid),
      .pop_ready_i (fb_ready),
      .pop_data_o  (fb),
      .count_o     (fb_count)
  );

  // source choice: an event channel is granted in the cycle before the one that takes it, from
  // what it offers then, so the readies come from registers; feedback and ring pops fill the
  // cycles no channel was granted
  gate_src_e grant;
  gate_src_e grant_q;
  logic fb_ok;
  logic pop_first_d;
  logic op_room_next;
  logic turn_room_next;
  logic pop_next;
  logic fb_next;
  logic [1:0] turn_count;
  logic [OpCountW:0] op_count_next;

  assign op_room = 32'(op_count) + 32'(s1_valid_q) < OpQueueDepth;
  assign turn_count = 2'(turn_valid_q[0]) + 2'(turn_valid_q[1]);
  assign turn_room = 32'(turn_count) + 32'(s1_valid_q && s1_src_q == SrcPop) < TurnSlots;
  assign pop_ok = ring_pop_valid && turn_room;
  assign fb_ok = fb_valid;

  always_comb begin
    src = SrcNone;
    if (grant_q != SrcNone) begin
      src = grant_q;
    end else if (pop_ok && pop_first_q) begin
      src = SrcPop;
    end else if (fb_ok) begin
      src = SrcFb;
    end else if (pop_ok) begin
      src = SrcPop;
    end
  end

  // the next cycle's room, counting a push by every stage that may still push
  assign op_count_next = (OpCountW + 1)'(op_count) + (OpCountW + 1)'(s1_valid_q) -
      (OpCountW + 1)'(op_valid_o && op_ready_i) + (OpCountW + 1)'(src != SrcNone);
  assign op_room_next = 32'(op_count_next) < OpQueueDepth;
  assign turn_room_next = 32'(turn_count) - 32'(turn_ready_i && turn_valid_o) +
      32'(s1_valid_q && s1_src_q == SrcPop) + 32'(src == SrcPop) < TurnSlots;
  assign pop_first_d = (src == SrcPop) ? 1'b0 : (src != SrcNone || pop_first_q);
  assign pop_next = pop_first_d && turn_room_next && 32'(ring_count) > 32'(src == SrcPop);
  assign fb_next = fb_valid && src != SrcFb;

  // a channel taken in this cycle is not granted again for the next
  always_comb begin
    grant = SrcNone;
    if (pop_next || fb_next) begin
      grant = SrcNone;
    end else if (qp_evt_valid_i && grant_q != SrcQp && op_room_next) begin
      grant = SrcQp;
    end else if (work_evt_valid_i && grant_q != SrcWork && (!work_evt_i.open || op_room_next)) begin
      grant = SrcWork;
    end else if (cc_gate_valid_i && grant_q != SrcCc) begin
      grant = SrcCc;
    end else if (path_gate_valid_i && grant_q != SrcPath) begin
      grant = SrcPath;
    end
  end

  always_comb begin
    case (src)
      SrcFb:   src_qp = fb.qp;
      SrcQp:   src_qp = qp_evt_i.qp;
      SrcWork: src_qp = work_evt_i.qp;
      SrcCc:   src_qp = cc_gate_i.qp;
      SrcPath: src_qp = path_gate_i.qp;
      default: src_qp = ring_head;
    endcase
  end

  assign fb_ready = src == SrcFb;
  assign qp_evt_ready_o = grant_q == SrcQp;
  assign work_evt_ready_o = grant_q == SrcWork;
  assign cc_gate_ready_o = grant_q == SrcCc;
  assign path_gate_ready_o = grant_q == SrcPath;
  assign ring_pop_ready = src == SrcPop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_first_q <= 1'b0;
      grant_q <= SrcNone;
    end else begin
      pop_first_q <= pop_first_d;
      grant_q <= grant;
    end
  end

  // first stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_src_q   <= SrcNone;
    end else begin
      s1_valid_q <= src != SrcNone;
      s1_src_q   <= src;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_qp_q <= src_qp;
    s1_state_q <= qp_evt_i.state;
    s1_code_q <= qp_evt_i.code;
    s1_head_q <= work_evt_i.head;
    s1_psn_q <= qp_evt_i.tx_psn;
    s1_fb_q <= fb.kind;
    s1_hold_q <= fb.hold;
    s1_turn_end_q <= fb.turn_end;
    s1_poll_room_q <= op_room;
    case (src)
      SrcWork: begin
        s1_open_q <= work_evt_i.open;
        s1_bit_q  <= 3'(GbWork);
      end
      SrcCc: begin
        s1_open_q <= cc_gate_i.open;
        s1_bit_q  <= (cc_gate_i.gate == GatePacer) ? 3'(GbPacer) : 3'(GbWindow);
      end
      default: begin
        s1_open_q <= path_gate_i.open;
        s1_bit_q  <= 3'(GbPath);
      end
    endcase
  end

  // gate store
  assign read_row = RowAddrW'(src_qp >> GateSlotW);

  lug_ram_1r1w #(
      .Depth(GateRows),
      .Width(GateRowW)
  ) u_gates (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(write_row),
      .wdata_i(write_data),
      .re_i   (src != SrcNone),
      .raddr_i(read_row),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      s1_row_valid_q <= 1'b0;
    end else begin
      s1_row_valid_q <= row_valid_q[read_row] || (ram_we && write_row == read_row);
      if (ram_we) begin
        row_valid_q[write_row] <= 1'b1;
      end
    end
  end

  // the store returns old data for a row written in the read cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= ram_we;
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_row_q  <= write_row;
    fwd_data_q <= write_data;
  end

  assign write_row = RowAddrW'(s1_qp_q >> GateSlotW);
  assign slot = s1_qp_q[GateSlotW-1:0];

  always_comb begin
    if (fwd_valid_q && fwd_row_q == write_row) begin
      row_now = fwd_data_q;
    end else if (s1_row_valid_q) begin
      row_now = ram_rdata;
    end else begin
      row_now = {GateQpsPerRow{GateDefault}};
    end
  end

  assign bits_old = row_now[slot*GateBits+:GateBits];
  assign open_old = all_open(bits_old);

  // second stage update
  always_comb begin
    bits_new = bits_old;
    push_now = 1'b0;
    leave_now = 1'b0;
    op_push_valid = 1'b0;
    op_push = '{kind: OpHead, qp: s1_qp_q, head: s1_head_q, psn: s1_psn_q};
    if (s1_valid_q) begin
      case (s1_src_q)
        SrcFb: begin
          if (s1_fb_q == FbTurnEnd) begin
            bits_new[GbHold] = s1_hold_q;
          end else if (s1_fb_q == FbUnhold) begin
            bits_new[GbHold] = 1'b0;
          end else if (s1_poll_room_q) begin
            // the next link is read again while the work engine keeps the gate open
            bits_new[GbHold] = 1'b1;
            op_push_valid = bits_old[GbWork];
            op_push.kind = OpPoll;
          end else begin
            // With the operation queue full the QP goes back to the ring, and its next turn reads
            // the link. Waiting for room could stop the queue for ever, since the queue's head
            // may be waiting for an operation that needs this feedback queue to finish.
            bits_new[GbHold] = 1'b0;
          end
        end
        SrcQp: begin
          op_push_valid = 1'b1;
          case (s1_state_q)
            QpReady: begin
              bits_new[GbReady] = 1'b1;
              op_push.kind = OpInit;
            end
            QpError: begin
              bits_new[GbReady] = 1'b0;
              op_push.kind = OpError;
              // an error op has no head message, so its head field carries the error code
              op_push.head = MsgW'(s1_code_q);
            end
            default: begin
              bits_new = GateDefault;
              bits_new[GbInRing] = bits_old[GbInRing];
              op_push.kind = OpReset;
            end
          endcase
        end
        SrcWork, SrcCc, SrcPath: begin
          bits_new[s1_bit_q] = s1_open_q;
          op_push_valid = s1_src_q == SrcWork && s1_open_q;
        end
        default: ;
      endcase

      // ring membership
      if (s1_src_q == SrcPop) begin
        if (!open_old) begin
          bits_new[GbInRing] = 1'b0;
          leave_now = 1'b1;
        end
      end else if (s1_src_q == SrcFb && (s1_fb_q == FbTurnEnd || s1_turn_end_q)) begin
        if (all_open(bits_new)) begin
          push_now = 1'b1;
        end else begin
          bits_new[GbInRing] = 1'b0;
        end
      end else if (all_open(bits_new) && !bits_old[GbInRing]) begin
        bits_new[GbInRing] = 1'b1;
        push_now = 1'b1;
      end
    end
  end

  assign open_new = all_open(bits_new);
  assign ram_we   = s1_valid_q && (bits_new != bits_old || !s1_row_valid_q);

  always_comb begin
    write_data = row_now;
    write_data[slot*GateBits+:GateBits] = bits_new;
  end

  // Closed gates stop work already in flight for the QP. A has-work close does so even when
  // another gate was closed already, because a poll may be in flight behind the hold bit and the
  // message it reads can be freed once the close is taken.
  assign close_valid_o = s1_valid_q && s1_src_q != SrcPop &&
      ((open_old && !open_new) || (s1_src_q == SrcWork && !s1_open_q));
  assign close_qp_o = s1_qp_q;

  // pending turns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q <= '0;
      turn_stop_q  <= '0;
      turn_head_q  <= 1'b0;
    end else begin
      if (turn_ready_i && turn_valid_q[turn_head_q]) begin
        turn_valid_q[turn_head_q] <= 1'b0;
        turn_head_q <= !turn_head_q;
      end
      for (int i = 0; i < TurnSlots; i++) begin
        if (turn_valid_q[i] && close_valid_o && close_qp_o == turn_qp_q[i]) begin
          turn_stop_q[i] <= 1'b1;
        end
      end
      if (s1_valid_q && s1_src_q == SrcPop && open_old) begin
        turn_valid_q[turn_tail] <= 1'b1;
        turn_stop_q[turn_tail]  <= 1'b0;
      end
    end
  end

  // the tail is the free slot behind the head
  assign turn_tail = turn_valid_q[turn_head_q] ? !turn_head_q : turn_head_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && s1_src_q == SrcPop) begin
      turn_qp_q[turn_tail] <= s1_qp_q;
    end
  end

  assign turn_valid_o = turn_valid_q[turn_head_q];
  assign turn_qp_o = turn_qp_q[turn_head_q];
  assign turn_stop_o = turn_stop_q[turn_head_q];

  // operation queue
  lug_fifo #(
      .Depth(OpQueueDepth),
      .Width($bits(sched_gate_op_t))
  ) u_op_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(op_push_valid),
      .push_ready_o(op_push_ready),
      .push_data_i (op_push),
      .pop_valid_o (op_valid_o),
      .pop_ready_i (op_ready_i),
      .pop_data_o  (op_o),
      .count_o     (op_count)
  );

  // direct pushes from the commit stage
  lug_fifo #(
      .Depth(PushQueueDepth),
      .Width(QpW)
  ) u_push_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_qp_i),
      .pop_valid_o (push_queue_valid),
      .pop_ready_i (push_queue_ready),
      .pop_data_o  (push_queue_qp),
      .count_o     (push_count)
  );

  // active ring, each QP at most once
  assign ring_push_valid = push_now || push_queue_valid;
  assign ring_push_qp = push_now ? s1_qp_q : push_queue_qp;
  assign push_queue_ready = !push_now && ring_push_ready;

  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(QpW)
  ) u_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(ring_push_valid),
      .push_ready_o(ring_push_ready),
      .push_data_i (ring_push_qp),
      .pop_valid_o (ring_pop_valid),
      .pop_ready_i (ring_pop_ready),
      .pop_data_o  (ring_head),
      .count_o     (ring_count)
  );

  assign ring_count_o = (QpW + 1)'(ring_count);

  `LUG_ASSERT(ring_push_taken, !push_now || ring_push_ready)
  `LUG_ASSERT(granted_qp_offered, grant_q != SrcQp || qp_evt_valid_i)
  `LUG_ASSERT(granted_work_offered, grant_q != SrcWork || work_evt_valid_i)
  `LUG_ASSERT(granted_cc_offered, grant_q != SrcCc || cc_gate_valid_i)
  `LUG_ASSERT(granted_path_offered, grant_q != SrcPath || path_gate_valid_i)
  `LUG_ASSERT(granted_op_room, !(src == SrcQp || (src == SrcWork && work_evt_i.open)) || op_room)
  `LUG_ASSERT(pop_has_room, src != SrcPop || pop_ok)
  `LUG_ASSERT_HANDSHAKE(qp_offer_held, qp_evt_valid_i, qp_evt_ready_o, qp_evt_i)
  `LUG_ASSERT_HANDSHAKE(work_offer_held, work_evt_valid_i, work_evt_ready_o, work_evt_i)
  `LUG_ASSERT_HANDSHAKE(cc_offer_held, cc_gate_valid_i, cc_gate_ready_o, cc_gate_i)
  `LUG_ASSERT_HANDSHAKE(path_offer_held, path_gate_valid_i, path_gate_ready_o, path_gate_i)
  `LUG_ASSERT(op_push_taken, !op_push_valid || op_push_ready)
  `LUG_ASSERT(
      turn_end_in_ring,
      !(s1_valid_q && s1_src_q == SrcFb && (s1_fb_q == FbTurnEnd || s1_turn_end_q)) || bits_old[GbInRing])
  `LUG_ASSERT(pop_in_ring, !(s1_valid_q && s1_src_q == SrcPop) || bits_old[GbInRing])
  `LUG_ASSERT(leave_only_on_pop, !leave_now || s1_src_q == SrcPop)
  `LUG_ASSERT_HANDSHAKE(turn_hold, turn_valid_o, turn_ready_i, turn_qp_o)
  `LUG_ASSERT(
      turn_slot_free,
      !(s1_valid_q && s1_src_q == SrcPop && open_old) || !turn_valid_q[turn_tail] || (turn_ready_i && turn_tail == turn_head_q))
  `LUG_ASSERT_KNOWN(src_known, src)
  `LUG_ASSERT(fb_count_in_range, 32'(fb_count) <= 2)
  `LUG_ASSERT(push_count_in_range, 32'(push_count) <= PushQueueDepth)
  `LUG_ASSERT(path_channel_carries_path, !path_gate_valid_i || path_gate_i.gate == GatePath)
  `LUG_COVER(gate_closes_in_flight, close_valid_o)
  `LUG_COVER(poll_through_ring,
             s1_valid_q && s1_src_q == SrcFb && s1_fb_q == FbPoll && !s1_poll_room_q)

endmodule
