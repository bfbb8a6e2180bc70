// Counters for the throughput account of one lug_top. They run from reset;
// a test takes a snapshot at the start of its window and prints the
// differences at the end. The probe only reads design signals.
module lug_tb_perf
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
#(
    parameter int unsigned Qps = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // plane side
    input logic [NumPlanes-1:0] tvalid_i,
    input logic [NumPlanes-1:0] tready_i,
    input logic                 beat_valid_i,
    input logic [PlaneIdxW-1:0] beat_plane_i,
    input logic                 beat_last_i,
    input logic [NumPlanes-1:0] egress_pop_i,
    input logic                 ctrl_push_i,
    input logic [PlaneIdxW-1:0] ctrl_plane_i,
    input logic [NumPlanes-1:0] ctrl_pop_i,

    // commit stage
    input logic            odd_i,
    input logic            c_valid_i,
    input sched_op_e       c_kind_i,
    input logic [QpW-1:0]  c_qp_i,
    input logic            half_valid_i,
    input logic            half_edge_ok_i,
    input logic            half_imm_ok_i,
    input logic            half_room_ok_i,
    input logic            half_new_block_i,
    input logic [LineW:0]  half_lines_i,
    input logic            emit_i,
    input cmd_kind_e       emit_kind_i,
    input logic            slot_taken_i,
    input logic            cfg_write_i,
    input logic            done_ready_i,
    input logic            push_ready_i,
    input logic            fb_ready_i,
    input logic            emit_ready_i,
    input logic            yield_i,
    input logic            stop_i,
    input qp_state_e       state_i,
    input logic            has_msg_i,
    input logic            msg_done_i,
    input logic            fb_push_i,
    input logic            fb_hold_i,
    input sched_fb_e       fb_kind_i,
    input logic [IftW:0]   ift_free_i,
    input logic [BlkW:0]   blk_free_i,
    input logic [LineW:0]  line_free_i,
    input logic [QpW:0]    ring_count_i,
    input logic            turn_valid_i,
    input logic            retx_valid_i,
    input logic            retx_ready_i,
    input logic            retx_decline_i,

    // gate store writes
    input logic                gate_we_i,
    input logic [QpW-1:0]      gate_qp_i,
    input logic [GateBits-1:0] gate_bits_i,

    // fetch
    input logic             cmd_valid_i,
    input logic             cmd_ready_i,
    input logic             cur_valid_i,
    input logic             left_i,
    input logic             issue_i,
    input logic             ar_free_i,
    input logic             paced_i,
    input logic             tag_found_i,
    input logic             last_burst_i,
    input logic             out_ready_i,
    input logic             arvalid_i,
    input logic             arready_i,
    input logic             rvalid_i,
    input logic             rready_i,
    input logic             rlast_i,
    input logic             wr_valid_i,
    input logic             wr_ready_i,
    input logic [1:0]       queue_valid_i,
    input logic             rd_valid_i,
    input logic             rd_bank_i,

    // framer
    input logic                 fr_cmd_valid_i,
    input logic                 fr_cmd_ready_i,
    input logic                 desc_valid_i,
    input logic                 beat_emit_i,
    input logic                 lines_ok_i,
    input logic                 credit_ok_i,
    input logic                 read_waiting_i,
    input logic [PbufLines-1:0] present_i,
    input logic [LineW:0]       pending_i
);

  // plane cycles while the plane's tvalid is low
  localparam int PlaneIdleEmpty = 0;
  localparam int PlaneIdlePartial = 1;
  localparam int PlaneIdleWhole = 2;
  localparam int PlaneValid = 3;
  localparam int PlaneKinds = 4;

  // decision slots of the commit stage
  typedef enum int {
    SlotData,
    SlotRetx,
    SlotControl,
    SlotOtherCommand,
    SlotOtherOp,
    SlotLines,
    SlotPinRoom,
    SlotInFlight,
    SlotBlocks,
    SlotDoneQueue,
    SlotFeedbackQueue,
    SlotCommandQueue,
    SlotEdge,
    SlotImm,
    SlotYield,
    SlotTurnEnd,
    SlotContextWrite,
    SlotEmptyNoTurn,
    SlotEmptyBubble,
    SlotLoading,
    SlotKinds
  } slot_e;

  // gates closed on the QPs in every slot that found no operation and no turn
  typedef enum int {
    HeldWindow,
    HeldPacer,
    HeldPath,
    HeldWork,
    HeldEdge,
    HeldImm,
    HeldLink,
    HeldNone,
    HeldKinds
  } held_e;

  // fetch, buffer and framer
  typedef enum int {
    FetchOutstanding,
    FetchOutstandingPeak,
    FetchArHeld,
    FetchRBeats,
    FetchBursts,
    FetchNoTag,
    FetchArBusy,
    FetchPaced,
    FetchOutFull,
    FetchCmdWait,
    FetchIdle,
    BufWriteFull,
    BufBank0Conflict,
    BufBank1Conflict,
    BufLinesUsed,
    BufLinesUsedPeak,
    BufLinesPresent,
    BufLinesOwed,
    FrameEmit,
    FrameNoDesc,
    FrameEgressFull,
    FrameDataAbsent,
    FrameLinesInFlight,
    FrameCmdBlocked,
    RetxOffered,
    RetxTaken,
    RetxDeclined,
    OtherKinds
  } other_e;

  longint plane_q[NumPlanes][PlaneKinds];
  longint slot_q[SlotKinds];
  longint gate_q[HeldKinds];
  longint other_q[OtherKinds];
  longint cycles_q;

  longint plane_base[NumPlanes][PlaneKinds];
  longint slot_base[SlotKinds];
  longint gate_base[HeldKinds];
  longint other_base[OtherKinds];
  longint cycles_base;

  // egress contents, rebuilt from the framer's pushes and pops
  int egress_lines[NumPlanes];
  int egress_ctrl[NumPlanes];
  int frame_lines[NumPlanes][$];
  int open_lines[NumPlanes];
  int popped_lines[NumPlanes];

  logic [GateBits-1:0] gate_bits_q[Qps];
  held_e hold_reason_q[Qps];
  longint outstanding;

  initial begin
    foreach (gate_bits_q[qp]) begin
      gate_bits_q[qp] = GateDefault;
      hold_reason_q[qp] = HeldLink;
    end
    foreach (plane_q[p, k]) plane_q[p][k] = 0;
    foreach (slot_q[k]) slot_q[k] = 0;
    foreach (gate_q[k]) gate_q[k] = 0;
    foreach (other_q[k]) other_q[k] = 0;
    foreach (egress_lines[p]) begin
      egress_lines[p] = 0;
      egress_ctrl[p]  = 0;
      open_lines[p]   = 0;
      popped_lines[p] = 0;
    end
    cycles_q = 0;
    outstanding = 0;
  end

  function automatic slot_e commit_slot();
    if (slot_taken_i) return SlotControl;
    if (emit_i) begin
      if (emit_kind_i == CmdData) return SlotData;
      if (emit_kind_i == CmdRtx) return SlotRetx;
      return SlotOtherCommand;
    end
    if (cfg_write_i) return SlotContextWrite;
    if (!c_valid_i) return (ring_count_i == '0 && !turn_valid_i) ? SlotEmptyNoTurn : SlotEmptyBubble;
    if (!half_valid_i) return SlotLoading;
    if (c_kind_i != OpTurn) return SlotOtherOp;
    if (!push_ready_i || !fb_ready_i) return SlotFeedbackQueue;
    if (stop_i || state_i != QpReady || !has_msg_i || msg_done_i) return SlotTurnEnd;
    if (!half_edge_ok_i) return SlotEdge;
    if (!half_imm_ok_i) return SlotImm;
    if (!emit_ready_i) return SlotCommandQueue;
    if (ift_free_i == '0) return SlotInFlight;
    if (blk_free_i == '0 && half_new_block_i) return SlotBlocks;
    if (!half_room_ok_i) return SlotPinRoom;
    if (line_free_i < half_lines_i) return SlotLines;
    if (!done_ready_i) return SlotDoneQueue;
    if (yield_i) return SlotYield;
    return SlotTurnEnd;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycles_q++;

      // planes
      for (int p = 0; p < NumPlanes; p++) begin
        automatic int kind;
        if (tvalid_i[p]) kind = PlaneValid;
        else if (egress_lines[p] == 0 && egress_ctrl[p] == 0) kind = PlaneIdleEmpty;
        else if (egress_ctrl[p] == 0 && frame_lines[p].size() == 0) kind = PlaneIdlePartial;
        else kind = PlaneIdleWhole;
        plane_q[p][kind]++;
      end
      if (beat_valid_i) begin
        egress_lines[beat_plane_i]++;
        open_lines[beat_plane_i]++;
        if (beat_last_i) begin
          frame_lines[beat_plane_i].push_back(open_lines[beat_plane_i]);
          open_lines[beat_plane_i] = 0;
        end
      end
      for (int p = 0; p < NumPlanes; p++) begin
        if (egress_pop_i[p]) begin
          egress_lines[p]--;
          popped_lines[p]++;
          if (frame_lines[p].size() != 0 && popped_lines[p] >= frame_lines[p][0]) begin
            void'(frame_lines[p].pop_front());
            popped_lines[p] = 0;
          end
        end
        if (ctrl_pop_i[p]) egress_ctrl[p]--;
      end
      if (ctrl_push_i) egress_ctrl[ctrl_plane_i]++;

      // commit slots
      if (odd_i) begin
        automatic slot_e slot = commit_slot();
        slot_q[slot]++;
        if (slot == SlotEmptyNoTurn) begin
          for (int qp = 0; qp < int'(Qps); qp++) begin
            automatic logic [GateBits-1:0] bits = gate_bits_q[qp];
            if (!bits[GbReady]) continue;
            if (!bits[GbWindow]) gate_q[HeldWindow]++;
            if (!bits[GbPacer]) gate_q[HeldPacer]++;
            if (!bits[GbPath]) gate_q[HeldPath]++;
            if (!bits[GbWork]) gate_q[HeldWork]++;
            if (bits[GbHold]) gate_q[hold_reason_q[qp]]++;
            if (bits[GbWindow] && bits[GbPacer] && bits[GbPath] && bits[GbWork] && !bits[GbHold])
              gate_q[HeldNone]++;
          end
        end
      end
      if (gate_we_i && int'(gate_qp_i) < int'(Qps)) gate_bits_q[gate_qp_i] = gate_bits_i;
      if (fb_push_i && int'(c_qp_i) < int'(Qps)) begin
        if (fb_hold_i) hold_reason_q[c_qp_i] = half_edge_ok_i ? HeldImm : HeldEdge;
        else if (fb_kind_i == FbPoll) hold_reason_q[c_qp_i] = HeldLink;
      end
      if (retx_valid_i) other_q[RetxOffered]++;
      if (retx_valid_i && retx_ready_i) other_q[RetxTaken]++;
      if (retx_valid_i && retx_decline_i) other_q[RetxDeclined]++;

      // fetch
      outstanding += longint'(arvalid_i && arready_i) - longint'(rvalid_i && rready_i && rlast_i);
      other_q[FetchOutstanding] += outstanding;
      if (outstanding > other_q[FetchOutstandingPeak]) other_q[FetchOutstandingPeak] = outstanding;
      if (arvalid_i && !arready_i) other_q[FetchArHeld]++;
      if (rvalid_i && rready_i) other_q[FetchRBeats]++;
      if (issue_i) other_q[FetchBursts]++;
      if (cur_valid_i && left_i && !issue_i) begin
        if (!tag_found_i) other_q[FetchNoTag]++;
        else if (!ar_free_i) other_q[FetchArBusy]++;
        else if (paced_i) other_q[FetchPaced]++;
        else if (last_burst_i && !out_ready_i) other_q[FetchOutFull]++;
      end
      if (!cur_valid_i && !cmd_valid_i) other_q[FetchIdle]++;
      if (cmd_valid_i && !cmd_ready_i) other_q[FetchCmdWait]++;

      // payload buffer
      if (wr_valid_i && !wr_ready_i) other_q[BufWriteFull]++;
      if (queue_valid_i[0] && rd_valid_i && !rd_bank_i) other_q[BufBank0Conflict]++;
      if (queue_valid_i[1] && rd_valid_i && rd_bank_i) other_q[BufBank1Conflict]++;
      begin
        automatic longint used = longint'(PbufLines) - longint'(line_free_i);
        other_q[BufLinesUsed] += used;
        if (used > other_q[BufLinesUsedPeak]) other_q[BufLinesUsedPeak] = used;
      end
      other_q[BufLinesPresent] += longint'($countones(present_i));
      other_q[BufLinesOwed] += longint'(pending_i);

      // framer beat stage
      if (beat_emit_i) other_q[FrameEmit]++;
      else if (!desc_valid_i) other_q[FrameNoDesc]++;
      else if (!credit_ok_i) other_q[FrameEgressFull]++;
      else if (!lines_ok_i && read_waiting_i) other_q[FrameDataAbsent]++;
      else if (!lines_ok_i) other_q[FrameLinesInFlight]++;
      if (fr_cmd_valid_i && !fr_cmd_ready_i) other_q[FrameCmdBlocked]++;
    end
  end

  function automatic void snapshot();
    plane_base = plane_q;
    slot_base = slot_q;
    gate_base = gate_q;
    other_base = other_q;
    cycles_base = cycles_q;
  endfunction

  function automatic real share(longint count, longint total);
    return total == 0 ? 0.0 : real'(count) / real'(total);
  endfunction

  // prints the account since the last snapshot
  function automatic void report(string side);
    longint cycles = cycles_q - cycles_base;
    longint slots = 0;
    longint empty_slots = slot_q[SlotEmptyNoTurn] - slot_base[SlotEmptyNoTurn];
    string line;
    foreach (slot_q[k]) slots += slot_q[k] - slot_base[k];
    $display("perf %s: %0d cycles, %0d commit slots", side, cycles, slots);
    for (int p = 0; p < int'(NumPlanes); p++) begin
      $display(
          "perf %s plane %0d: tvalid %.4f, idle with the egress empty %.4f, idle on a partial frame %.4f, idle with a frame queued %.4f",
          side, p, share(plane_q[p][PlaneValid] - plane_base[p][PlaneValid], cycles),
          share(plane_q[p][PlaneIdleEmpty] - plane_base[p][PlaneIdleEmpty], cycles),
          share(plane_q[p][PlaneIdlePartial] - plane_base[p][PlaneIdlePartial], cycles),
          share(plane_q[p][PlaneIdleWhole] - plane_base[p][PlaneIdleWhole], cycles));
    end
    for (int k = 0; k < int'(SlotKinds); k++) begin
      slot_e kind = slot_e'(k);
      $display("perf %s slot %s %.4f", side, kind.name(), share(slot_q[k] - slot_base[k], slots));
    end
    for (int k = 0; k < int'(HeldKinds); k++) begin
      held_e kind = held_e'(k);
      $display("perf %s gate %s mean QPs %.2f in empty slots", side, kind.name(),
               share(gate_q[k] - gate_base[k], empty_slots));
    end
    for (int k = 0; k < int'(OtherKinds); k++) begin
      other_e kind = other_e'(k);
      longint count = other_q[k] - other_base[k];
      if (kind == FetchOutstandingPeak || kind == BufLinesUsedPeak)
        $display("perf %s %s %0d (since reset)", side, kind.name(), other_q[k]);
      else $display("perf %s %s %.4f per cycle", side, kind.name(), share(count, cycles));
    end
  endfunction

endmodule

// the probes name the RTL hierarchy, which a flat netlist does not have
`ifndef LUG_TB_NETLIST
bind lug_top lug_tb_perf u_perf (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .tvalid_i        (tx_plane_tvalid_o),
    .tready_i        (tx_plane_tready_i),
    .beat_valid_i    (u_framer.beat_valid),
    .beat_plane_i    (u_framer.beat_plane),
    .beat_last_i     (u_framer.beat_line.last),
    .egress_pop_i    (u_framer.egress_line_pop),
    .ctrl_push_i     (u_framer.ctrl_frame_valid),
    .ctrl_plane_i    (u_framer.ctrl_frame_plane),
    .ctrl_pop_i      (u_framer.ctrl_pop),
    .odd_i           (u_sched.u_back.u_commit.odd_i),
    .c_valid_i       (u_sched.u_back.u_commit.c_valid_q),
    .c_kind_i        (u_sched.u_back.u_commit.c_op_q.kind),
    .c_qp_i          (u_sched.u_back.u_commit.c_op_q.qp),
    .half_valid_i    (u_sched.u_back.u_commit.half_i.valid),
    .half_edge_ok_i  (u_sched.u_back.u_commit.half_i.edge_ok),
    .half_imm_ok_i   (u_sched.u_back.u_commit.half_i.imm_ok),
    .half_room_ok_i  (u_sched.u_back.u_commit.half_i.room_ok),
    .half_new_block_i(u_sched.u_back.u_commit.half_i.new_block),
    .half_lines_i    (u_sched.u_back.u_commit.half_i.lines),
    .emit_i          (u_sched.u_back.u_commit.emit),
    .emit_kind_i     (u_sched.u_back.u_commit.cmd.kind),
    .slot_taken_i    (u_sched.u_back.u_commit.slot_taken_i),
    .cfg_write_i     (u_sched.u_back.u_commit.cfg_write_i),
    .done_ready_i    (u_sched.u_back.u_commit.done_ready_i),
    .push_ready_i    (u_sched.u_back.u_commit.push_ready_i),
    .fb_ready_i      (u_sched.u_back.u_commit.fb_ready_i),
    .emit_ready_i    (u_sched.u_back.u_commit.emit_ready_i),
    .yield_i         (u_sched.u_back.u_commit.yield_eff),
    .stop_i          (u_sched.u_back.u_commit.c_stop_q),
    .state_i         (u_sched.u_back.u_commit.c_row_q.state),
    .has_msg_i       (u_sched.u_back.u_commit.c_has_msg_q),
    .msg_done_i      (u_sched.u_back.u_commit.c_row_q.msg_done),
    .fb_push_i       (u_sched.u_back.u_commit.fb_push),
    .fb_hold_i       (u_sched.u_back.u_commit.fb.hold),
    .fb_kind_i       (u_sched.u_back.u_commit.fb.kind),
    .ift_free_i      (u_sched.u_back.u_commit.ift_free_i),
    .blk_free_i      (u_sched.u_back.u_commit.blk_free_i),
    .line_free_i     (u_sched.u_back.u_commit.line_free_i),
    .ring_count_i    (u_sched.u_gate.ring_count_o),
    .turn_valid_i    (u_sched.u_gate.turn_valid_o),
    .retx_valid_i    (u_sched.retx_valid_i),
    .retx_ready_i    (u_sched.retx_ready_o),
    .retx_decline_i  (u_sched.retx_decline_o),
    .gate_we_i       (u_sched.u_gate.ram_we),
    .gate_qp_i       (u_sched.u_gate.s1_qp_q),
    .gate_bits_i     (u_sched.u_gate.bits_new),
    .cmd_valid_i     (u_fetch.cmd_valid_i),
    .cmd_ready_i     (u_fetch.cmd_ready_o),
    .cur_valid_i     (u_fetch.u_issue.cur_valid_q),
    .left_i          (u_fetch.u_issue.left_q != '0),
    .issue_i         (u_fetch.u_issue.issue),
    .ar_free_i       (u_fetch.u_issue.ar_free),
    .paced_i         (u_fetch.u_issue.pace_q != '0),
    .tag_found_i     (u_fetch.u_issue.tag_found),
    .last_burst_i    (u_fetch.u_issue.last_burst_q),
    .out_ready_i     (u_fetch.u_issue.out_ready),
    .arvalid_i       (m_axi_host_arvalid_o),
    .arready_i       (m_axi_host_arready_i),
    .rvalid_i        (m_axi_host_rvalid_i),
    .rready_i        (m_axi_host_rready_o),
    .rlast_i         (m_axi_host_rlast_i),
    .wr_valid_i      (u_fetch.u_pbuf.wr_valid_i),
    .wr_ready_i      (u_fetch.u_pbuf.wr_ready_o),
    .queue_valid_i   (u_fetch.u_pbuf.queue_valid),
    .rd_valid_i      (u_fetch.u_pbuf.rd_valid_i),
    .rd_bank_i       (u_fetch.u_pbuf.rd_line_i[0]),
    .fr_cmd_valid_i  (u_framer.cmd_valid_i),
    .fr_cmd_ready_i  (u_framer.cmd_ready_o),
    .desc_valid_i    (u_framer.u_beat.desc_valid_i),
    .beat_emit_i     (u_framer.u_beat.emit),
    .lines_ok_i      (u_framer.u_beat.lines_ok),
    .credit_ok_i     (u_framer.u_beat.credit_ok),
    .read_waiting_i  (u_framer.read_waiting),
    .present_i       (u_framer.u_read.present_q),
    .pending_i       (u_framer.u_read.pending_q)
);
`endif
