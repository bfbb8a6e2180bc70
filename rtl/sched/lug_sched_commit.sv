`include "lug_assert.svh"

module lug_sched_commit
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    parameter bit IftCheck = 1'b1
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [TsW-1:0] now_i,
    input logic           odd_i,

    input  logic                       entry_valid_i,
    output logic                       entry_ready_o,
    input  sched_entry_t               entry_i,
    input  logic         [MsgLenW-1:0] entry_offset_i,

    input  logic msg_valid_i,
    output logic msg_ready_o,
    input  msg_t msg_i,

    input logic           close_valid_i,
    input logic [QpW-1:0] close_qp_i,
    input logic           yield_i,
    input logic           slot_taken_i,

    input logic                 cfg_write_i,
    input logic       [QpW-1:0] cfg_qp_i,
    input sched_qpc_t           cfg_qpc_i,

    output logic                          row_we_o,
    output logic       [QpW-1:0]          row_qp_o,
    output sched_row_t                    row_o,
    output logic       [    1:0]          busy_valid_o,
    output logic       [    1:0][QpW-1:0] busy_qp_o,

    output logic      fb_valid_o,
    input  logic      fb_ready_i,
    output sched_fb_t fb_o,

    output logic           push_valid_o,
    input  logic           push_ready_i,
    output logic [QpW-1:0] push_qp_o,

    output logic    cmd_valid_o,
    input  logic    cmd_ready_i,
    output tx_cmd_t cmd_o,

    output logic      done_valid_o,
    input  logic      done_ready_i,
    output msg_done_t done_o,

    input logic [1:0] ift_ret_i,
    input logic [1:0] blk_ret_i,
    input logic [1:0] line_ret_i,
    input logic       pin_release_i,

    input logic      tag_valid_i,
    input line_tag_t tag_i,

    output logic                  reread_o,
    output logic       [IftW-1:0] reread_idx_o,
    input  ift_state_t            ift_rd_i,

    output sched_stats_t   stats_o,
    output sched_credits_t credits_o
);

  localparam int unsigned DoneQueueDepth = 4;
  localparam int unsigned PinW = $clog2(PinSlots);
  localparam logic [PosW-1:0] PbufSpan = PosW'(PbufLines);

  typedef struct packed {
    logic [31:0]        rkey;
    logic [MsgLenW-1:0] len;
    logic               imm;
    logic [31:0]        imm_data;
    logic               next_valid;
    logic [MsgW-1:0]    next;
  } msg_info_t;

  // prepare stage
  logic                                          p_valid_q;
  sched_entry_t                                  p_entry_q;
  msg_info_t                                     p_msg_q;
  logic         [        AxiAddrW-1:0]           p_local_q;
  logic         [                63:0]           p_remote_q;
  logic         [         MsgLenW-1:0]           p_len_q;
  logic         [         MsgLenW-1:0]           p_offset_q;
  logic         [            PsnW-1:0]           p_span_q;
  logic         [         PktLenW-1:0]           p_mtu_q;
  logic signed  [        DeficitW-1:0]           p_deficit_q;
  logic                                          p_load;
  logic                                          c_load;
  logic         [         MsgLenW-1:0]           entry_offset;
  logic         [         MsgLenW-1:0]           entry_len_m1;
  logic         [        DeficitW-1:0]           entry_quantum;
  logic         [         PktLenW-1:0]           entry_mtu;

  // commit stage
  logic                                          c_valid_q;
  sched_op_t                                     c_op_q;
  sched_row_t                                    c_row_q;
  msg_info_t                                     c_msg_q;
  logic                                          c_has_msg_q;
  logic                                          c_stop_q;
  logic         [        AxiAddrW-1:0]           c_local_q;
  logic         [                63:0]           c_remote_q;
  logic         [         MsgLenW-1:0]           c_remaining_q;
  logic         [         MsgLenW-1:0]           c_done_q;
  logic         [            PsnW-1:0]           c_span_q;
  logic         [         PktLenW-1:0]           c_mtu_q;
  logic         [                 7:0]           c_sent_q;

  // first half of a slot
  logic                                          h_valid_q;
  logic         [         PktLenW-1:0]           h_len_q;
  logic         [             LineW:0]           h_lines_q;
  logic                                          h_first_q;
  logic                                          h_last_q;
  logic         [         MsgLenW-1:0]           h_rest_q;
  logic                                          h_spent_q;
  logic         [           MsgLenW:0]           h_local_low_q;
  logic         [           MsgLenW:0]           h_remote_low_q;
  logic         [AxiAddrW-MsgLenW-1:0]           h_local_high_q;
  logic         [        63-MsgLenW:0]           h_remote_high_q;
  logic         [        AxiAddrW-1:0]           h_local;
  logic         [                63:0]           h_remote;
  logic                                          h_new_block_q;
  logic                                          h_edge_ok_q;
  logic                                          h_imm_ok_q;
  logic                                          h_room_ok_q;
  logic                                          h_resident_q;
  logic         [            LapW-1:0]           h_line_lap_q;
  logic         [            PsnW-1:0]           h_init_edge_q;
  logic         [            PsnW-1:0]           init_span;
  logic         [            PsnW-1:0]           h_last_psn_q;
  logic         [         PktLenW-1:0]           h_len;
  logic         [             LineW:0]           h_lines;
  logic                                          h_first;
  logic         [            PosW-1:0]           retx_pos;
  logic                                          tag_match;
  logic         [            LapW-1:0]           tag_lap;
  logic                                          stale;
  logic         [        PinSlots-1:0]           pin_room;
  logic         [         ImmMsnW-1:0]           imm_in_flight;

  // credits and pins
  logic         [              IftW:0]           ift_free_q;
  logic         [              BlkW:0]           blk_free_q;
  logic         [             LineW:0]           line_free_q;
  logic         [            PosW-1:0]           alloc_pos_q;
  logic         [        PinSlots-1:0][PosW-1:0] pin_pos_q;
  logic         [            PinW-1:0]           pin_head_q;
  logic         [              PinW:0]           pin_count_q;

  // second half decisions
  logic                                          finish;
  logic                                          write_back;
  sched_row_t                                    row_next;
  logic                                          emit;
  tx_cmd_t                                       cmd;
  logic                                          done_push;
  msg_done_t                                     done;
  logic                                          fb_push;
  sched_fb_t                                     fb;
  logic                                          push;
  logic                                          take_ift;
  logic                                          take_blk;
  logic                                          take_lines;
  logic                                          take_pin;
  logic                                          data_ok;
  logic                                          slot_ok;
  logic                                          queues_ok;
  logic                                          lines_ok;
  logic                                          step;
  logic                                          yield_eff;
  logic                                          cmd_push_ready;
  logic         [                 2:0]           done_count;
  logic                                          done_push_ready;
  logic                                          cfg_hit_entry;
  logic                                          cfg_hit_p;
  logic                                          cfg_hit_c;
  logic                                          count_release;
  logic                                          count_release_drop;
  logic                                          count_err;
  logic                                          count_retx_drop;
  logic                                          count_retx_stale;
  logic         [            PsnW-1:0]           first_psn;
  logic         [         ImmMsnW-1:0]           msg_imm_msn;

  // prepare
  assign entry_offset = entry_offset_i;
  assign entry_len_m1 = msg_i.len - 1'b1;
  assign entry_mtu = mtu_bytes(entry_i.row.mtu);
  assign entry_quantum = (entry_i.row.quantum == '0) ? DeficitW'(entry_mtu) :
      DeficitW'({entry_i.row.quantum, 6'b0});

  // a context write also lands in every copy of the row still in flight, since that copy is
  // written back later
  assign cfg_hit_entry = cfg_write_i && entry_i.op.qp == cfg_qp_i;
  assign cfg_hit_p = cfg_write_i && p_valid_q && p_entry_q.op.qp == cfg_qp_i;
  assign cfg_hit_c = cfg_write_i && c_valid_q && c_op_q.qp == cfg_qp_i;

  assign c_load = odd_i && p_valid_q && (!c_valid_q || finish);
  assign p_load = entry_valid_i && (!entry_i.need_msg || msg_valid_i) && (!p_valid_q || c_load);
  assign entry_ready_o = p_load;
  assign msg_ready_o = p_load && entry_i.need_msg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else if (p_load) begin
      p_valid_q <= 1'b1;
    end else if (c_load) begin
      p_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_load) begin
      p_entry_q <= entry_i;
      p_entry_q.stop <= entry_i.stop || (close_valid_i && close_qp_i == entry_i.op.qp);
      p_msg_q <= entry_i.need_msg ?
      '{
          rkey: msg_i.rkey,
          len: msg_i.len,
          imm: msg_i.imm,
          imm_data: msg_i.imm_data,
          next_valid: msg_i.next_valid,
          next: msg_i.next
      }
      : '0;
      // the offset is added in the move to C, to keep the turn queue's head select off the adders
      p_local_q <= msg_i.local_addr;
      p_remote_q <= msg_i.remote_va;
      p_len_q <= msg_i.len;
      p_offset_q <= entry_offset;
      p_span_q <= (msg_i.len == '0) ? '0 : PsnW'(entry_len_m1 >> mtu_log2(entry_i.row.mtu));
      p_mtu_q <= entry_mtu;
      p_deficit_q <= (entry_i.row.deficit <= 0) ? entry_i.row.deficit + $signed(
          entry_quantum
      ) : entry_i.row.deficit;
    end else if (p_valid_q && close_valid_i && close_qp_i == p_entry_q.op.qp) begin
      p_entry_q.stop <= 1'b1;
    end
    if (p_load ? cfg_hit_entry : cfg_hit_p) begin
      p_entry_q.row.mtu <= cfg_qpc_i.mtu;
      p_entry_q.row.quantum <= cfg_qpc_i.quantum;
      p_entry_q.row.mpr_max_blocks <= cfg_qpc_i.mpr_max_blocks;
      p_entry_q.row.imm_ring_log2 <= cfg_qpc_i.imm_ring_log2;
    end
  end

  // commit registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (c_load) begin
      c_valid_q <= 1'b1;
    end else if (finish) begin
      c_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_op_q <= p_entry_q.op;
      c_row_q <= p_entry_q.row;
      c_row_q.deficit <= p_deficit_q;
      c_msg_q <= p_msg_q;
      c_has_msg_q <= p_entry_q.need_msg;
      c_stop_q <= p_entry_q.stop || (close_valid_i && close_qp_i == p_entry_q.op.qp);
      c_local_q <= p_local_q;
      c_remote_q <= p_remote_q;
      c_remaining_q <= p_len_q - p_offset_q;
      c_done_q <= p_offset_q;
      c_span_q <= p_span_q;
      c_mtu_q <= p_mtu_q;
      c_sent_q <= '0;
    end else if (c_valid_q) begin
      // Packet addresses are the message's addresses plus the bytes done, summed in the first
      // half, and the remaining length after a packet is found there too. No wide adder then
      // sits behind the late load and step selects.
      if (step) begin
        c_row_q <= row_next;
        c_done_q <= c_done_q + MsgLenW'(h_len_q);
        c_remaining_q <= h_rest_q;
        c_sent_q <= c_sent_q + 1'b1;
      end
      if (close_valid_i && close_qp_i == c_op_q.qp) begin
        c_stop_q <= 1'b1;
      end
    end
    if (c_load ? cfg_hit_p : cfg_hit_c) begin
      c_row_q.mtu <= cfg_qpc_i.mtu;
      c_row_q.quantum <= cfg_qpc_i.quantum;
      c_row_q.mpr_max_blocks <= cfg_qpc_i.mpr_max_blocks;
      c_row_q.imm_ring_log2 <= cfg_qpc_i.imm_ring_log2;
    end
  end

  // a QP whose commit finishes in this cycle may be admitted in the next
  assign busy_valid_o = {c_valid_q && !finish, p_valid_q};
  assign busy_qp_o = {c_op_q.qp, p_entry_q.op.qp};

  // work other than data waits behind this turn
  assign yield_eff = yield_i || (p_valid_q && p_entry_q.op.kind != OpTurn && !p_entry_q.op.no_path);

  // first half, on even cycles
  assign h_first = c_row_q.offset == '0;
  assign imm_in_flight = c_row_q.imm_msn - c_row_q.imm_done;
  assign retx_pos = {h_line_lap_q, c_op_q.retx.line};

  // owner tags of the payload lines
  lug_sched_tags u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(take_lines),
      .alloc_pos_i  (alloc_pos_q),
      .alloc_lines_i(h_lines_q),
      .tag_valid_i  (tag_valid_i),
      .tag_i        (tag_i),
      .look_valid_i (odd_i && p_valid_q && p_entry_q.op.kind == OpRetx),
      .look_load_i  (c_load),
      .look_line_i  (p_entry_q.op.retx.line),
      .look_qp_i    (p_entry_q.op.retx.qp),
      .look_psn_i   (p_entry_q.op.retx.psn),
      .look_match_o (tag_match),
      .look_lap_o   (tag_lap)
  );

  // The in-flight entry was read as the retransmit left R. While it waits in C, the entry is read
  // again in every first half, and the registered answer decides the following slots. The answer
  // arrives late in its cycle, so it is never used before it is registered.
  logic c_stale_q;
  logic reread_q;

  assign reread_o = IftCheck && !odd_i && c_valid_q && c_op_q.kind == OpRetx;
  assign reread_idx_o = c_op_q.retx.ift;
  assign stale = IftCheck && c_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reread_q <= 1'b0;
    end else begin
      reread_q <= reread_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_stale_q <= p_entry_q.stale;
    end else if (reread_q) begin
      c_stale_q <= !(ift_rd_i.live && ift_rd_i.gen == c_op_q.retx.gen &&
                     ift_rd_i.psn == c_op_q.retx.psn);
    end
  end

  // initial window of a QP made ready
  always_comb begin
    if (c_row_q.mpr_max_blocks == '0) begin
      init_span = PsnW'(BlockPsns);
    end else if (32'(c_row_q.mpr_max_blocks) > MaxMprBlocks) begin
      init_span = PsnW'(MaxMprBlocks * BlockPsns);
    end else begin
      init_span = PsnW'(c_row_q.mpr_max_blocks) << BlockPsnW;
    end
  end

  always_comb begin
    if (c_op_q.kind == OpRetx) begin
      h_len = c_op_q.retx.len;
    end else if (c_remaining_q > MsgLenW'(c_mtu_q)) begin
      h_len = c_mtu_q;
    end else begin
      h_len = PktLenW'(c_remaining_q);
    end
  end

  // packet addresses as carry-select sums, the upper halves incremented beside the lower add
  logic [MsgLenW:0] local_low;
  logic [MsgLenW:0] remote_low;
  logic [AxiAddrW-MsgLenW-1:0] local_high_next;
  logic [63-MsgLenW:0] remote_high_next;

  assign local_low = {1'b0, c_local_q[MsgLenW-1:0]} + {1'b0, c_done_q};
  assign remote_low = {1'b0, c_remote_q[MsgLenW-1:0]} + {1'b0, c_done_q};
  assign local_high_next = c_local_q[AxiAddrW-1:MsgLenW] + 1'b1;
  assign remote_high_next = c_remote_q[63:MsgLenW] + 1'b1;

  // the carry of the lower half picks the upper half in the second half, off the decision path
  assign h_local = {
    h_local_low_q[MsgLenW] ? h_local_high_q : c_local_q[AxiAddrW-1:MsgLenW],
    h_local_low_q[MsgLenW-1:0]
  };
  assign h_remote = {
    h_remote_low_q[MsgLenW] ? h_remote_high_q : c_remote_q[63:MsgLenW], h_remote_low_q[MsgLenW-1:0]
  };

  assign h_lines = host_lines(c_local_q[DpByteW-1:0] + c_done_q[DpByteW-1:0], h_len);

  // pinned lines bound how far allocation may run ahead
  for (genvar i = 0; i < PinSlots; i++) begin : g_pin_room
    logic [PinW-1:0] index;
    logic [PosW-1:0] headroom;
    assign index = pin_head_q + PinW'(i);
    assign headroom = pin_pos_q[index] + PbufSpan - alloc_pos_q;
    assign pin_room[i] = (PinW + 1)'(i) >= pin_count_q || headroom >= PosW'(h_lines);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q <= 1'b0;
    end else begin
      h_valid_q <= !odd_i && c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    h_len_q <= h_len;
    h_lines_q <= h_lines;
    h_first_q <= (c_op_q.kind == OpRetx) ? c_op_q.retx.first : h_first;
    h_last_q <= (c_op_q.kind == OpRetx) ? c_op_q.retx.last : c_remaining_q <= MsgLenW'(c_mtu_q);
    h_rest_q <= (c_remaining_q > MsgLenW'(c_mtu_q)) ? c_remaining_q - MsgLenW'(c_mtu_q) : '0;
    h_spent_q <= $signed(c_row_q.deficit - DeficitW'(h_len)) <= 0;
    h_local_low_q <= local_low;
    h_remote_low_q <= remote_low;
    h_local_high_q <= local_high_next;
    h_remote_high_q <= remote_high_next;
    h_new_block_q <= c_row_q.next_psn[BlockPsnW-1:0] == '0 || c_row_q.need_block;
    h_edge_ok_q <= psn_lt(
        (c_op_q.kind == OpRetx) ? c_op_q.retx.psn : c_row_q.next_psn, c_row_q.edge_psn
    );
    h_imm_ok_q <= !(c_msg_q.imm && h_first) || imm_in_flight < c_row_q.imm_limit;
    h_room_ok_q <= &pin_room;
    h_resident_q <= c_op_q.kind == OpRetx && h_lines != '0 && tag_match &&
        32'(pin_count_q) < PinSlots;
    h_line_lap_q <= tag_lap;
    h_init_edge_q <= psn_block_start(c_op_q.psn) + init_span;
    h_last_psn_q <= (h_first ? c_row_q.next_psn : c_row_q.msg_first_psn) + c_span_q;
  end

  // second half, on odd cycles
  assign slot_ok   = !slot_taken_i && cmd_push_ready;
  assign queues_ok = push_ready_i && fb_ready_i && done_push_ready;
  assign lines_ok  = line_free_q >= h_lines_q && h_room_ok_q;
  assign data_ok   = ift_free_q != '0 && (blk_free_q != '0 || !h_new_block_q) && lines_ok;
  assign first_psn = h_first_q ? c_row_q.next_psn : c_row_q.msg_first_psn;
  // a plain Write carries WriteIMM number 0
  always_comb begin
    msg_imm_msn = '0;
    if (c_msg_q.imm) begin
      msg_imm_msn = h_first_q ? c_row_q.imm_msn : c_row_q.imm_msn - 1'b1;
    end
  end

  always_comb begin
    finish = 1'b0;
    write_back = 1'b0;
    row_next = c_row_q;
    emit = 1'b0;
    cmd = '0;
    cmd.qp = c_op_q.qp;
    cmd.ts = now_i;
    done_push = 1'b0;
    done = '0;
    fb_push = 1'b0;
    fb = '{kind: FbTurnEnd, qp: c_op_q.qp, hold: 1'b0, turn_end: 1'b0};
    push = 1'b0;
    take_ift = 1'b0;
    take_blk = 1'b0;
    take_lines = 1'b0;
    take_pin = 1'b0;
    step = 1'b0;
    count_release = 1'b0;
    count_release_drop = 1'b0;
    count_err = 1'b0;
    count_retx_drop = 1'b0;
    count_retx_stale = 1'b0;

    // the cursor table port belongs to a context write in its cycle, so nothing finishes then
    if (c_valid_q && odd_i && h_valid_q && !cfg_write_i) begin
      case (c_op_q.kind)
        OpTurn: begin
          if (!queues_ok) begin
            finish = 1'b0;
          end else if (c_stop_q || c_row_q.state != QpReady) begin
            finish  = 1'b1;
            fb_push = 1'b1;
          end else if (!c_has_msg_q) begin
            finish = 1'b1;
            push   = 1'b1;
          end else if (c_row_q.msg_done) begin
            // the list was empty last time; take the link if it has been filled
            finish = 1'b1;
            if (c_msg_q.next_valid) begin
              row_next.msg = c_msg_q.next;
              row_next.msg_done = 1'b0;
              row_next.offset = '0;
              row_next.link_wait = 1'b0;
              push = 1'b1;
            end else begin
              row_next.link_wait = 1'b1;
              fb_push = 1'b1;
              fb.kind = FbPoll;
              fb.turn_end = 1'b1;
            end
          end else if (!h_edge_ok_q) begin
            row_next.edge_wait = 1'b1;
            finish = 1'b1;
            fb_push = 1'b1;
            fb.hold = 1'b1;
          end else if (!h_imm_ok_q) begin
            row_next.imm_wait = 1'b1;
            finish = 1'b1;
            fb_push = 1'b1;
            fb.hold = 1'b1;
          end else if (yield_eff && (c_sent_q != '0 || !(slot_ok && data_ok))) begin
            finish = 1'b1;
            push   = 1'b1;
          end else if (slot_ok && data_ok) begin
            emit = 1'b1;
            step = 1'b1;
            take_ift = 1'b1;
            take_blk = h_new_block_q;
            take_lines = 1'b1;
            cmd.kind = CmdData;
            cmd.psn = c_row_q.next_psn;
            cmd.last_psn = h_last_psn_q;
            cmd.first = h_first_q;
            cmd.last = h_last_q;
            cmd.imm = c_msg_q.imm;
            cmd.imm_data = c_msg_q.imm_data;
            cmd.imm_msn = msg_imm_msn;
            cmd.msg = c_row_q.msg;
            cmd.offset = c_row_q.offset;
            cmd.local_addr = h_local;
            cmd.remote_va = h_remote;
            cmd.rkey = c_msg_q.rkey;
            cmd.msg_len = c_msg_q.len;
            cmd.len = h_len_q;
            cmd.new_block = h_new_block_q;
            cmd.line = alloc_pos_q[LineW-1:0];
            cmd.lap = alloc_pos_q[PosW-1:LineW];
            cmd.lines = h_lines_q;

            row_next.next_psn = c_row_q.next_psn + 1'b1;
            row_next.offset = c_row_q.offset + MsgLenW'(h_len_q);
            row_next.deficit = c_row_q.deficit - DeficitW'(h_len_q);
            row_next.need_block = 1'b0;
            row_next.stat_pkts = c_row_q.stat_pkts + 1'b1;
            row_next.stat_bytes = c_row_q.stat_bytes + 48'(h_len_q);
            if (h_first_q) begin
              row_next.msg_first_psn = c_row_q.next_psn;
              if (c_msg_q.imm) begin
                row_next.imm_msn = c_row_q.imm_msn + 1'b1;
              end
            end

            if (h_last_q) begin
              done_push = 1'b1;
              done = '{
                  qp: c_op_q.qp,
                  msg: c_row_q.msg,
                  first_psn: first_psn,
                  last_psn: h_last_psn_q,
                  imm: c_msg_q.imm,
                  imm_msn: msg_imm_msn
              };
              finish = 1'b1;
              if (c_msg_q.next_valid) begin
                row_next.msg = c_msg_q.next;
                row_next.offset = '0;
                push = 1'b1;
              end else begin
                row_next.msg_done = 1'b1;
                row_next.link_wait = 1'b1;
                fb_push = 1'b1;
                fb.kind = FbPoll;
                fb.turn_end = 1'b1;
              end
            end else if (h_spent_q) begin
              finish = 1'b1;
              push   = 1'b1;
            end
          end
          write_back = finish;
        end

        OpRetx: begin
          if (c_row_q.state != QpReady || !h_edge_ok_q) begin
            finish = 1'b1;
            count_retx_drop = 1'b1;
          end else if (stale) begin
            // acknowledged or reallocated since the tracker queued it
            finish = 1'b1;
            count_retx_stale = 1'b1;
          end else if (slot_ok && (h_resident_q || lines_ok)) begin
            emit = 1'b1;
            finish = 1'b1;
            write_back = 1'b1;
            take_lines = !h_resident_q;
            take_pin = h_resident_q;
            cmd.kind = CmdRtx;
            cmd.psn = c_op_q.retx.psn;
            cmd.last_psn = c_op_q.retx.last_psn;
            cmd.first = c_op_q.retx.first;
            cmd.last = c_op_q.retx.last;
            cmd.imm = c_msg_q.imm;
            cmd.imm_data = c_msg_q.imm_data;
            cmd.imm_msn = c_op_q.retx.imm_msn;
            cmd.msg = c_op_q.retx.msg;
            cmd.offset = c_op_q.retx.offset;
            cmd.local_addr = h_local;
            cmd.remote_va = h_remote;
            cmd.rkey = c_msg_q.rkey;
            cmd.msg_len = c_msg_q.len;
            cmd.len = c_op_q.retx.len;
            cmd.attempt = c_op_q.retx.attempt;
            cmd.ift = c_op_q.retx.ift;
            cmd.gen = c_op_q.retx.gen;
            cmd.resident = h_resident_q;
            cmd.line = h_resident_q ? c_op_q.retx.line : alloc_pos_q[LineW-1:0];
            cmd.lap = h_resident_q ? h_line_lap_q : alloc_pos_q[PosW-1:LineW];
            cmd.lines = h_lines_q;
            cmd.avoid_valid = 1'b1;
            cmd.avoid_path = c_op_q.retx.orig_path;
            row_next.stat_retx = c_row_q.stat_retx + 1'b1;
          end
        end

        OpRelease: begin
          // confirm only if nothing was committed since the tracker asked
          if (c_row_q.state != QpReady || c_row_q.need_block || c_row_q.next_psn != c_op_q.psn)
          begin
            finish = 1'b1;
            count_release_drop = 1'b1;
          end else if (slot_ok) begin
            emit = 1'b1;
            finish = 1'b1;
            write_back = 1'b1;
            cmd.kind = CmdRelease;
            cmd.psn = c_row_q.next_psn;
            row_next.need_block = 1'b1;
            count_release = 1'b1;
          end
        end

        OpEdge, OpImmCpl: begin
          if (c_op_q.kind == OpEdge) begin
            row_next.edge_psn  = c_op_q.psn;
            row_next.imm_limit = c_op_q.imm_limit;
          end else begin
            row_next.imm_done = c_row_q.imm_done + 1'b1;
          end
          row_next.edge_wait = c_row_q.edge_wait && !psn_lt(c_row_q.next_psn, row_next.edge_psn);
          row_next.imm_wait = c_row_q.imm_wait &&
              !(c_row_q.imm_msn - row_next.imm_done < row_next.imm_limit);
          fb.kind = FbUnhold;
          fb_push = (c_row_q.edge_wait || c_row_q.imm_wait) && !row_next.edge_wait &&
              !row_next.imm_wait && !c_row_q.link_wait;
          if (fb_ready_i || !fb_push) begin
            finish = 1'b1;
            write_back = 1'b1;
          end else begin
            fb_push = 1'b0;
          end
        end

        OpHead: begin
          row_next.msg_valid = 1'b1;
          row_next.msg_done = 1'b0;
          row_next.msg = c_op_q.head;
          row_next.offset = '0;
          row_next.link_wait = 1'b0;
          fb.kind = FbUnhold;
          fb_push = c_row_q.link_wait && !c_row_q.edge_wait && !c_row_q.imm_wait;
          if (fb_ready_i || !fb_push) begin
            finish = 1'b1;
            write_back = 1'b1;
          end else begin
            fb_push = 1'b0;
          end
        end

        OpInit: begin
          // a new connection starts from its own PSN, so the old edge is not kept
          row_next.state = QpReady;
          row_next.next_psn = c_op_q.psn;
          row_next.msg_first_psn = c_op_q.psn;
          row_next.imm_msn = '0;
          row_next.imm_done = '0;
          row_next.imm_limit = 16'(32'd1 << c_row_q.imm_ring_log2);
          row_next.edge_psn = h_init_edge_q;
          row_next.deficit = '0;
          row_next.need_block = 1'b1;
          row_next.edge_wait = 1'b0;
          row_next.imm_wait = 1'b0;
          row_next.link_wait = 1'b0;
          row_next.stat_pkts = '0;
          row_next.stat_bytes = '0;
          row_next.stat_retx = '0;
          finish = 1'b1;
          write_back = 1'b1;
        end

        OpError: begin
          if (c_row_q.state == QpError) begin
            finish = 1'b1;
          end else if (slot_ok) begin
            emit = 1'b1;
            finish = 1'b1;
            write_back = 1'b1;
            cmd.kind = CmdErr;
            // a marker sends no immediate, so imm_msn carries the error code to the tracker
            cmd.imm_msn = ImmMsnW'(c_op_q.head);
            row_next.state = QpError;
            count_err = 1'b1;
          end
        end

        OpReset: begin
          row_next.state = QpReset;
          row_next.msg_valid = 1'b0;
          row_next.msg_done = 1'b0;
          row_next.edge_wait = 1'b0;
          row_next.imm_wait = 1'b0;
          row_next.link_wait = 1'b0;
          finish = 1'b1;
          write_back = 1'b1;
        end

        OpPoll: begin
          // a poll stopped by a has-work close ignores its response, which may be of a freed
          // message
          if (c_has_msg_q && !c_stop_q && c_row_q.msg_done && c_msg_q.next_valid) begin
            row_next.msg = c_msg_q.next;
            row_next.msg_done = 1'b0;
            row_next.offset = '0;
          end
          row_next.link_wait = c_has_msg_q && !c_stop_q && c_row_q.link_wait && row_next.msg_done;
          if (row_next.link_wait) begin
            fb_push = 1'b1;
            fb.kind = FbPoll;
          end else if (c_row_q.link_wait && !c_row_q.edge_wait && !c_row_q.imm_wait) begin
            fb_push = 1'b1;
            fb.kind = FbUnhold;
          end
          if (fb_ready_i || !fb_push) begin
            finish = 1'b1;
            write_back = 1'b1;
          end else begin
            fb_push = 1'b0;
          end
        end

        default: begin
          finish = 1'b1;
        end
      endcase
    end
  end

  assign row_we_o = write_back;
  assign row_qp_o = c_op_q.qp;
  assign row_o = row_next;

  assign fb_valid_o = fb_push;
  assign fb_o = fb;
  assign push_valid_o = push;
  assign push_qp_o = c_op_q.qp;

  // credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ift_free_q  <= (IftW + 1)'(IftEntries);
      blk_free_q  <= (BlkW + 1)'(NumBlocks);
      line_free_q <= (LineW + 1)'(PbufLines);
      alloc_pos_q <= '0;
    end else begin
      ift_free_q  <= ift_free_q - (IftW + 1)'(take_ift) + (IftW + 1)'(ift_ret_i);
      blk_free_q  <= blk_free_q - (BlkW + 1)'(take_blk) + (BlkW + 1)'(blk_ret_i);
      line_free_q <= line_free_q - (take_lines ? h_lines_q : '0) + (LineW + 1)'(line_ret_i);
      if (take_lines) begin
        alloc_pos_q <= alloc_pos_q + PosW'(h_lines_q);
      end
    end
  end

  // pins, released in commit order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_head_q  <= '0;
      pin_count_q <= '0;
    end else begin
      if (pin_release_i) begin
        pin_head_q <= pin_head_q + 1'b1;
      end
      pin_count_q <= pin_count_q + (PinW + 1)'(take_pin) - (PinW + 1)'(pin_release_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_pin) begin
      pin_pos_q[pin_head_q+PinW'(pin_count_q)] <= retx_pos;
    end
  end

  // unit counters
  lug_sched_stats u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .data_i        (emit && cmd.kind == CmdData),
      .data_len_i    (h_len_q),
      .retx_i        (emit && cmd.kind == CmdRtx),
      .pin_i         (take_pin),
      .ctrl_i        (slot_taken_i),
      .release_i     (count_release),
      .release_drop_i(count_release_drop),
      .err_i         (count_err),
      .retx_drop_i   (count_retx_drop),
      .retx_stale_i  (count_retx_stale),
      .retx_no_path_i(emit && cmd.kind == CmdRtx && c_op_q.no_path),
      .stats_o       (stats_o)
  );

  assign credits_o = '{
          ift_free: ift_free_q,
          line_free: line_free_q,
          blk_free: blk_free_q,
          pins: 4'(pin_count_q)
      };

  // outputs
  // two commands deep like a FIFO, with cmd_o straight from a register
  lug_skid #(
      .Width($bits(tx_cmd_t))
  ) u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (cmd_push_ready),
      .in_data_i  (cmd),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (cmd_o)
  );

  lug_fifo #(
      .Depth(DoneQueueDepth),
      .Width($bits(msg_done_t))
  ) u_done_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(done_push),
      .push_ready_o(done_push_ready),
      .push_data_i (done),
      .pop_valid_o (done_valid_o),
      .pop_ready_i (done_ready_i),
      .pop_data_o  (done_o),
      .count_o     (done_count)
  );

  // invariants
  `LUG_ASSERT(ift_in_range, 32'(ift_free_q) <= IftEntries)
  `LUG_ASSERT(blk_in_range, 32'(blk_free_q) <= NumBlocks)
  `LUG_ASSERT(lines_in_range, 32'(line_free_q) <= PbufLines)
  `LUG_ASSERT(pins_in_range, 32'(pin_count_q) <= PinSlots)
  `LUG_ASSERT(pin_release_expected, !pin_release_i || pin_count_q != '0)
  `LUG_ASSERT(emit_has_room, !emit || cmd_push_ready)
  `LUG_ASSERT(done_has_room, !done_push || done_push_ready)
  `LUG_ASSERT(fb_has_room, !fb_push || fb_ready_i)
  `LUG_ASSERT(push_has_room, !push || push_ready_i)
  `LUG_ASSERT(data_below_edge, !(emit && cmd.kind == CmdData) || psn_lt(cmd.psn, c_row_q.edge_psn))
  `LUG_ASSERT(retx_below_edge, !(emit && cmd.kind == CmdRtx) || psn_lt(cmd.psn, c_row_q.edge_psn))
  `LUG_ASSERT(
      imm_limit_kept,
      !(emit && cmd.kind == CmdData && cmd.first && cmd.imm) || imm_in_flight < c_row_q.imm_limit)
  `LUG_ASSERT(
      edge_within_window,
      !(write_back && row_next.state == QpReady) || row_next.edge_psn - row_next.next_psn <= PsnW'(MaxMprBlocks * BlockPsns))
  `LUG_ASSERT(edge_never_back,
              !(write_back && c_op_q.kind == OpEdge && c_row_q.state == QpReady) || !psn_lt(
              c_op_q.psn, c_row_q.edge_psn))
  `LUG_ASSERT(spent_as_computed, !(emit && cmd.kind == CmdData) || h_spent_q == ($signed
              (row_next.deficit) <= 0))
  `LUG_ASSERT(stale_retx_not_sent, !(emit && cmd.kind == CmdRtx && stale))
  `LUG_ASSERT(resident_line_tagged, !(emit && cmd.kind == CmdRtx && cmd.resident) || tag_match)
  `LUG_ASSERT(commit_on_odd, !(emit || write_back) || odd_i)
  `LUG_ASSERT(port_left_to_cfg, !(write_back && cfg_write_i))
  `LUG_ASSERT(no_commit_on_control_slot, !(emit && slot_taken_i))
  `LUG_ASSERT(done_count_in_range, 32'(done_count) <= DoneQueueDepth)
  `LUG_COVER(resident_retx, take_pin)
  `LUG_COVER(stale_retx_dropped, count_retx_stale)
  `LUG_COVER(start_psn_nonzero, write_back && c_op_q.kind == OpInit && c_op_q.psn != '0)
  `LUG_COVER(non_resident_retx, c_op_q.kind == OpRetx && take_lines)
  `LUG_COVER(ift_credits_zero, ift_free_q == '0)
  `LUG_COVER(line_credits_zero, line_free_q == '0)
  `LUG_COVER(block_credits_zero, blk_free_q == '0)
  `LUG_COVER(turn_yields, c_valid_q && c_op_q.kind == OpTurn && yield_eff && finish && push)
  `LUG_COVER(edge_hold, fb_push && fb.hold)

endmodule
