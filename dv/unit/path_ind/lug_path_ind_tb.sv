`timescale 1ns / 1ps

module lug_path_ind_tb;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;

  localparam int NumTestQps = 10;
  localparam int NumTestProfiles = 4;
  localparam int NumTestPeers = 6;
  localparam int TickCycles = 4;
  localparam int StaleWindow = 400;
  localparam int CtrlWait = 40;
  // cycles from taking a port status reply to its sequence comparison, bounded
  localparam int AckCompareWindow = 64;
  localparam int Stall = 4000;

  typedef struct {
    logic valid;
    int plane;
    logic [EvW-1:0] ev;
  } entry_t;

  typedef struct {
    path_state_e state;
    int loss;
    int score;
  } model_path_t;

  // clock, time, reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [TsW-1:0] now = 32'd5000;
  longint cycle = 0;
  always #1 clk_i = !clk_i;
  always @(posedge clk_i) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  // dut ports
  glb_cfg_t glb;
  logic cfg_req_valid_i = 1'b0;
  logic cfg_req_ready_o;
  cfg_req_t cfg_req_i = '0;
  logic cfg_rsp_valid_o;
  cfg_rsp_t cfg_rsp_o;
  logic qp_evt_valid_i = 1'b0;
  logic qp_evt_ready_o;
  qp_state_evt_t qp_evt_i = '0;
  logic [NumPlanes-1:0] plane_up_i = '0;
  logic [NumPlanes-1:0] egress_high_i = '0;
  logic cmd_valid_i = 1'b0;
  logic cmd_ready_o;
  tx_cmd_t cmd_i = '0;
  logic fetch_cmd_valid_o;
  logic fetch_cmd_ready_i = 1'b0;
  tx_cmd_t fetch_cmd_o;
  logic trk_cmd_valid_o;
  logic trk_cmd_ready_i = 1'b0;
  tx_cmd_t trk_cmd_o;
  logic cc_cmd_valid_o;
  logic cc_cmd_ready_i = 1'b0;
  tx_cmd_t cc_cmd_o;
  logic gate_valid_o;
  logic gate_ready_i = 1'b0;
  gate_evt_t gate_o;
  logic ctrl_valid_o;
  logic ctrl_ready_i = 1'b0;
  ctrl_req_t ctrl_o;
  logic trk_evt_valid_i = 1'b0;
  logic trk_evt_ready_o;
  path_evt_t trk_evt_i = '0;
  logic cc_evt_valid_i = 1'b0;
  logic cc_evt_ready_o;
  path_evt_t cc_evt_i = '0;
  logic hdr_valid_i = 1'b0;
  logic hdr_ready_o;
  rx_hdr_t hdr_i = '0;
  logic evt_valid_o;
  logic evt_ready_i = 1'b0;
  evt_t evt_o;

  lug_path dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now),
      .glb_i            (glb),
      .cfg_req_valid_i  (cfg_req_valid_i),
      .cfg_req_ready_o  (cfg_req_ready_o),
      .cfg_req_i        (cfg_req_i),
      .cfg_rsp_valid_o  (cfg_rsp_valid_o),
      .cfg_rsp_o        (cfg_rsp_o),
      .qp_evt_valid_i   (qp_evt_valid_i),
      .qp_evt_ready_o   (qp_evt_ready_o),
      .qp_evt_i         (qp_evt_i),
      .plane_up_i       (plane_up_i),
      .egress_high_i    (egress_high_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .fetch_cmd_valid_o(fetch_cmd_valid_o),
      .fetch_cmd_ready_i(fetch_cmd_ready_i),
      .fetch_cmd_o      (fetch_cmd_o),
      .trk_cmd_valid_o  (trk_cmd_valid_o),
      .trk_cmd_ready_i  (trk_cmd_ready_i),
      .trk_cmd_o        (trk_cmd_o),
      .cc_cmd_valid_o   (cc_cmd_valid_o),
      .cc_cmd_ready_i   (cc_cmd_ready_i),
      .cc_cmd_o         (cc_cmd_o),
      .gate_valid_o     (gate_valid_o),
      .gate_ready_i     (gate_ready_i),
      .gate_o           (gate_o),
      .ctrl_valid_o     (ctrl_valid_o),
      .ctrl_ready_i     (ctrl_ready_i),
      .ctrl_o           (ctrl_o),
      .trk_evt_valid_i  (trk_evt_valid_i),
      .trk_evt_ready_o  (trk_evt_ready_o),
      .trk_evt_i        (trk_evt_i),
      .cc_evt_valid_i   (cc_evt_valid_i),
      .cc_evt_ready_o   (cc_evt_ready_o),
      .cc_evt_i         (cc_evt_i),
      .hdr_valid_i      (hdr_valid_i),
      .hdr_ready_o      (hdr_ready_o),
      .hdr_i            (hdr_i),
      .evt_valid_o      (evt_valid_o),
      .evt_ready_i      (evt_ready_i),
      .evt_o            (evt_o)
  );

  // test settings
  string mode = "random";
  int epochs = 40;
  int backpressure = 20;
  int input_gap = 30;
  int reset_epoch = -1;
  int errors = 0;
  bit verbose = 0;
  bit unwritten_peer = 0;
  bit reply_not_live = 0;
  int checks = 0;

  // model state
  entry_t entry[NumPathProfiles][PathsPerProfile];
  int score_limit[NumPathProfiles];
  int skip_rotations[NumPathProfiles];
  int loss_limit[NumPathProfiles];
  int min_good[NumPathProfiles];
  int decay_period[NumPathProfiles];
  int qp_sacks[NumQp];
  int probe_interval;
  int ps_interval;
  int qp_profile[NumQp];
  int qp_peer[NumQp];
  bit qp_live[NumQp];
  int qp_ptr[NumQp];
  bit qp_closed[NumQp];
  bit qp_probe_dirty[NumQp];
  int qp_last_probe[NumQp];
  longint qp_last_probe_cycle[NumQp];
  model_path_t path_row[NumQp][PathsPerProfile];
  longint left_bad_cycle[NumQp][PathsPerProfile];
  logic [31:0] plane_count[NumQp][NumPlanes];
  logic [31:0] totals[NumTotals];
  bit peer_valid[NumPeers];
  logic [127:0] peer_gid[NumPeers];
  logic [7:0] peer_mask[NumPeers];
  bit peer_has_seq[NumPeers];
  logic [15:0] peer_last_seq[NumPeers];
  bit peer_pending[NumPeers];
  longint peer_pending_cleared[NumPeers];
  longint peer_removed[NumPeers];
  longint peer_last_update[NumPeers];
  logic [15:0] peer_last_update_seq[NumPeers];
  logic [NumPlanes-1:0] local_mask;
  logic [NumPlanes-1:0] local_mask_before;
  longint local_mask_changed;
  bit local_seq_known;
  logic [15:0] local_seq;
  bit probe_seq_known;
  logic [15:0] probe_seq;

  // stimulus and expectations
  tx_cmd_t cmd_q[$];
  path_evt_t trk_q[$];
  path_evt_t cc_q[$];
  rx_hdr_t hdr_q[$];
  cfg_req_t cfg_q[$];
  qp_state_evt_t qp_evt_q[$];
  tx_cmd_t exp_fetch[$];
  tx_cmd_t exp_trk[$];
  tx_cmd_t exp_cc[$];
  bit exp_gate[NumQp][$];
  evt_t exp_evt[$];
  ctrl_req_t exp_reply[$];
  cfg_rsp_t exp_rsp[$];
  logic [CfgRowW-1:0] rsp_mask[$];
  rx_hdr_t deferred_hdr[$];
  longint deferred_due[$];
  bit cfg_busy = 0;
  longint last_progress = 0;
  int evt_missing = 0;
  int acked_clearing = 0;
  int skip_ranked = 0;
  int skip_expired = 0;
  bit hold_hdr = 0;
  int acked_invalid = 0;
  int acked_late = 0;
  longint acked_at[$];
  longint last_ps_reply_fire = -1;
  int probes_seen = 0;
  int ps_seen = 0;
  int test_qps[NumTestQps];
  bit cmd_set[NumQp];
  int fair_count[PathsPerProfile];
  bit count_fair = 0;
  bit in_reset = 1;
  bit ctx_written[NumQp];
  cfg_req_t last_cfg;
  longint mask_changed = 0;
  // A settings write or a peer insert dates from its answer, because
  // operations issued ahead of the request still use the old settings.
  longint probe_interval_low = 0;
  longint ps_interval_low = 0;
  bit probe_interval_changing = 0;
  bit ps_interval_changing = 0;
  longint entry_changed[NumPathProfiles][PathsPerProfile];
  longint last_input_fire = 0;
  longint last_hdr_fire = 0;

  function automatic void fail(string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // selection helpers
  function automatic logic [NumPlanes-1:0] qp_planes(int qp);
    int peer = qp_peer[qp];
    logic [NumPlanes-1:0] planes = local_mask;
    if (peer < NumPeers && peer_valid[peer]) planes &= peer_mask[peer][NumPlanes-1:0];
    return planes;
  endfunction

  function automatic bit usable(int qp, int p);
    entry_t e = entry[qp_profile[qp]][p];
    logic [NumPlanes-1:0] planes = qp_planes(qp);
    return e.valid && planes[e.plane];
  endfunction

  function automatic bit selectable(int qp);
    for (int p = 0; p < PathsPerProfile; p++) begin
      if (usable(qp, p) && (path_row[qp][p].state == PathGood || path_row[qp][p].state == PathSkip))
        return 1;
    end
    return 0;
  endfunction

  function automatic int rotating_pick(logic [63:0] cand, int ptr);
    for (int p = ptr; p < PathsPerProfile; p++) if (cand[p]) return p;
    for (int p = 0; p < PathsPerProfile; p++) if (cand[p]) return p;
    return -1;
  endfunction

  function automatic void set_state(int qp, int p, path_state_e state, int loss, int score);
    if (path_row[qp][p].state == PathAssumedBad && state != PathAssumedBad)
      left_bad_cycle[qp][p] = cycle;
    if (path_row[qp][p].state != state) qp_probe_dirty[qp] = 1;
    path_row[qp][p].state = state;
    path_row[qp][p].loss  = loss;
    path_row[qp][p].score = score;
  endfunction

  // only SKIP paths count down at a rotation's end
  function automatic void end_rotation(int qp);
    for (int p = 0; p < PathsPerProfile; p++) begin
      model_path_t r = path_row[qp][p];
      if (r.state == PathSkip) begin
        if (r.score <= 1) begin
          set_state(qp, p, PathGood, r.loss, 0);
          if (r.score == 1) skip_expired++;
        end else path_row[qp][p].score = r.score - 1;
      end
    end
  endfunction

  function automatic void push_gate(int qp, bit open);
    if (verbose) $display("[%0d] model gate QP %0d open %0d", cycle, qp, open);
    exp_gate[qp].push_back(open);
    totals[open?TotGateOpen : TotGateClose]++;
  endfunction

  function automatic void push_evt(evt_code_e code, int info, int index);
    evt_t e;
    e.code  = code;
    e.info  = 12'(info);
    e.index = 16'(index);
    exp_evt.push_back(e);
  endfunction

  function automatic void reopen_direct(int qp);
    if (qp_closed[qp] && selectable(qp)) begin
      qp_closed[qp] = 0;
      push_gate(qp, 1);
    end
  endfunction

  function automatic void walk();
    for (int qp = 0; qp < NumQp; qp++) reopen_direct(qp);
  endfunction

  // command: pick a path as the selection rules state
  function automatic void model_cmd(tx_cmd_t c);
    tx_cmd_t out = c;
    int qp = c.qp;
    logic [63:0] good = '0, skip = '0, c1 = '0, c2 = '0, cand = '0;
    int pick, min_score = 99;
    bit skip_pick = 0;
    bit wrapped;
    if (c.kind == CmdErr || c.kind == CmdRelease) begin
      totals[TotMarker]++;
      exp_fetch.push_back(out);
      exp_trk.push_back(out);
      exp_cc.push_back(out);
      return;
    end
    check(qp_live[qp], $sformatf("tb sent a command for QP %0d that is not live", qp));
    for (int p = 0; p < PathsPerProfile; p++) begin
      if (usable(qp, p)) begin
        if (path_row[qp][p].state == PathGood) good[p] = 1;
        if (path_row[qp][p].state == PathSkip) begin
          skip[p] = 1;
          if (path_row[qp][p].score < min_score) min_score = path_row[qp][p].score;
        end
      end
    end
    for (int p = 0; p < PathsPerProfile; p++) begin
      bit avoid = c.kind == CmdRtx && c.avoid_valid && c.avoid_path == PathW'(p);
      if (good[p] && !avoid) begin
        c2[p] = 1;
        if (!egress_high_i[entry[qp_profile[qp]][p].plane]) c1[p] = 1;
      end
    end
    if (c1 != 0) cand = c1;
    else if (c2 != 0) cand = c2;
    else if (good != 0) cand = good;
    else if (skip != 0) begin
      for (int p = 0; p < PathsPerProfile; p++)
      if (skip[p] && path_row[qp][p].score == min_score) cand[p] = 1;
      skip_pick = 1;
      if (cand != skip) skip_ranked++;
    end
    if (cand == 0) begin
      out.no_path = 1;
      out.path = '0;
      out.plane = '0;
      out.ev = '0;
      totals[TotNoPath]++;
      if (!qp_closed[qp]) begin
        qp_closed[qp] = 1;
        push_gate(qp, 0);
      end
    end else begin
      pick = rotating_pick(cand, qp_ptr[qp]);
      out.no_path = 0;
      wrapped = pick < qp_ptr[qp];
      qp_ptr[qp] = (pick + 1) % PathsPerProfile;
      if (skip_pick) begin
        set_state(qp, pick, PathGood, path_row[qp][pick].loss, 0);
        totals[TotSkipRecover]++;
      end
      if (wrapped || pick == PathsPerProfile - 1) end_rotation(qp);
      out.path  = PathW'(pick);
      out.plane = PlaneIdxW'(entry[qp_profile[qp]][pick].plane);
      out.ev    = entry[qp_profile[qp]][pick].ev;
      plane_count[qp][entry[qp_profile[qp]][pick].plane]++;
      if (count_fair) fair_count[pick]++;
      totals[TotCmd]++;
      if (qp_closed[qp]) begin
        qp_closed[qp] = 0;
        push_gate(qp, 1);
      end
    end
    exp_fetch.push_back(out);
    exp_trk.push_back(out);
    exp_cc.push_back(out);
  endfunction

  // path reports from the tracker and the congestion controller
  // a scored path is GOOD and a valid entry of the QP's profile
  function automatic bit scored(int qp, int p);
    return path_row[qp][p].state == PathGood && entry[qp_profile[qp]][p].valid;
  endfunction

  function automatic void model_report(path_evt_t r);
    int qp = r.qp, p = r.path, prof = qp_profile[qp];
    model_path_t row = path_row[qp][p];
    case (r.kind)
      PathEvtEcn, PathEvtTrim: begin
        if (scored(qp, p)) begin
          int raise = r.weight == 0 ? 1 : r.weight > 4 ? 4 : int'(r.weight);
          int score = row.score + raise;
          int count = 0, sum = 0, plane_good = 0;
          if (score > 15) score = 15;
          path_row[qp][p].score = score;
          for (int q = 0; q < PathsPerProfile; q++) begin
            if (scored(qp, q)) begin
              count++;
              sum += path_row[qp][q].score;
            end
            if (entry[prof][q].valid && entry[prof][q].plane == entry[prof][p].plane &&
                path_row[qp][q].state == PathGood)
              plane_good++;
          end
          // above the mean by more than the limit, and the plane keeps its minimum
          if (score * count > sum + score_limit[prof] * count && plane_good > min_good[prof]) begin
            set_state(qp, p, PathSkip, row.loss,
                      skip_rotations[prof] == 0 ? 1 : skip_rotations[prof]);
            totals[TotSkip]++;
          end
        end
      end
      PathEvtClean: begin
        if (scored(qp, p) && row.score > 0) path_row[qp][p].score = row.score - 1;
      end
      PathEvtTimeout: begin
        if (row.state == PathGood || row.state == PathSkip) begin
          int loss = row.loss + 1;
          if (loss > 3) loss = 3;
          if (loss_limit[prof] != 0 && loss >= loss_limit[prof]) begin
            set_state(qp, p, PathAssumedBad, 0, 0);
            totals[TotAssumedBad]++;
            push_evt(EvtPathBad, p, qp);
          end else begin
            path_row[qp][p].loss = loss;
          end
        end
      end
      default: path_row[qp][p].loss = 0;
    endcase
    if ((r.kind == PathEvtEcn || r.kind == PathEvtClean) && qp_live[qp]) begin
      qp_sacks[qp] = (qp_sacks[qp] + 1) % 16;
      if (decay_period[prof] != 0 && qp_sacks[qp] >= decay_period[prof]) begin
        qp_sacks[qp] = 0;
        for (int q = 0; q < PathsPerProfile; q++)
        if (path_row[qp][q].state == PathGood && path_row[qp][q].score > 0)
          path_row[qp][q].score--;
      end
    end
  endfunction

  // QpReady starts the rotation at the QP index modulo the power of two above the
  // highest valid entry, and at 0 for a QP whose context was not written since reset
  function automatic int start_pointer(int qp);
    int highest = 0;
    int span = 1;
    if (!ctx_written[qp]) return 0;
    for (int p = 0; p < PathsPerProfile; p++) if (entry[qp_profile[qp]][p].valid) highest = p;
    while (span <= highest) span = span * 2;
    return qp % span;
  endfunction

  function automatic void qp_ready(int qp);
    qp_live[qp] = 1;
    qp_sacks[qp] = 0;
    qp_ptr[qp]  = start_pointer(qp);
    for (int w = 0; w < NumPlanes; w++) plane_count[qp][w] = 0;
    for (int p = 0; p < PathsPerProfile; p++) set_state(qp, p, PathGood, 0, 0);
  endfunction

  // received headers
  function automatic void model_hdr(rx_hdr_t h);
    eeth_t eeth = h.ext[ExtHdrW-1-:EethBytes*8];
    erth_t erth = h.ext[ExtHdrW-1-:ErthBytes*8];
    if (h.opcode == OpEpReply && eeth.op == EpPathProbe) begin
      int qp = int'(h.psn >> PathW), p = int'(h.psn[PathW-1:0]);
      if (h.psn >= PsnW'(NumQp * PathsPerProfile)) return;
      if (path_row[qp][p].state == PathAssumedBad) begin
        set_state(qp, p, PathGood, 0, 0);
        totals[TotProbeReply]++;
        push_evt(EvtPathGood, p, qp);
        reopen_direct(qp);
      end
    end else if (h.opcode == OpEpReply && eeth.op == EpPortStatus) begin
      int peer = h.psn;
      last_ps_reply_fire = cycle;
      if (peer < NumPeers && local_seq_known && eeth.seq == local_seq) begin
        totals[TotPsAcked]++;
        while (acked_at.size() > 0 && cycle - acked_at[0] >= AckCompareWindow) void'(acked_at.pop_front());
        acked_at.push_back(cycle);
        if (peer_pending[peer]) acked_clearing++;
        if (!peer_valid[peer]) acked_invalid++;
        if (peer_pending[peer]) peer_pending_cleared[peer] = cycle;
        peer_pending[peer] = 0;
      end
    end else if (h.opcode == OpEpReq && erth.op == EpPortStatus) begin
      int peer = -1;
      ctrl_req_t reply = '0;
      eeth_t answer = '0;
      for (int q = 0; q < NumPeers; q++) if (peer_valid[q] && peer_gid[q] == h.src_gid) peer = q;
      if (peer < 0) begin
        totals[TotPsUnknown]++;
        push_evt(EvtPeerMiss, h.plane, h.src_gid[15:0]);
      end else if (!peer_has_seq[peer] || seq_newer(erth.seq, peer_last_seq[peer])) begin
        logic [7:0] gained = erth.port_mask & ~peer_mask[peer];
        totals[TotPsApplied]++;
        peer_has_seq[peer]  = 1;
        peer_last_seq[peer] = erth.seq;
        if (erth.port_mask != peer_mask[peer]) push_evt(EvtPortStatus, erth.port_mask, peer);
        peer_mask[peer] = erth.port_mask;
        mask_changed = cycle;
        for (int qp = 0; qp < NumQp; qp++) qp_probe_dirty[qp] = 1;
        if (gained != 0) walk();
      end else begin
        totals[TotPsStale]++;
      end
      reply.kind = CtrlEpReply;
      reply.swap = 1;
      reply.plane = h.plane;
      reply.ev = h.ev;
      reply.psn = h.psn;
      reply.dst_mac = h.src_mac;
      reply.dst_gid = h.src_gid;
      answer.op = erth.op;
      answer.seq = erth.seq;
      answer.ev = erth.ev;
      answer.port_mask = 8'(local_mask);
      answer.ts = erth.ts;
      answer.service_time = now - h.arrival_ts;
      reply.ext[ExtHdrW-1-:EethBytes*8] = answer;
      exp_reply.push_back(reply);
    end
  endfunction

  function automatic int peer_set(logic [127:0] gid);
    return int'(peer_hash(gid));
  endfunction

  // configuration requests: apply and predict the answer
  function automatic void model_cfg(cfg_req_t r);
    cfg_rsp_t rsp = '0;
    logic [CfgRowW-1:0] mask = '0;
    int index = r.index;
    if (r.table_id == TblQpc && index < NumQp) begin
      qpc_t q = r.wdata;
      if (r.write) begin
        qp_profile[index] = q.path_profile;
        qp_peer[index] = q.peer;
        ctx_written[index] = 1;
        qp_probe_dirty[index] = 1;
        mask_changed = cycle;
      end else begin
        qpc_t a = '0;
        a.path_profile = 5'(qp_profile[index]);
        a.peer = 16'(qp_peer[index]);
        rsp.rdata = a;
        mask = '1;
      end
    end else if (r.table_id == TblPathProfile && index < ProfileEntries) begin
      int prof = index / PathsPerProfile, p = index % PathsPerProfile;
      if (r.write) begin
        if (r.wdata[0] && r.wdata[9:8] >= NumPlanes) rsp.err = 1;
        else begin
          entry[prof][p].valid = r.wdata[0];
          entry[prof][p].plane = r.wdata[9:8];
          entry[prof][p].ev = r.wdata[31:16];
          entry_changed[prof][p] = cycle;
          for (int qp = 0; qp < NumQp; qp++) qp_probe_dirty[qp] = 1;
          walk();
        end
      end else begin
        rsp.rdata[0] = entry[prof][p].valid;
        mask[0] = 1;
        if (entry[prof][p].valid) begin
          rsp.rdata[9:8] = 2'(entry[prof][p].plane);
          rsp.rdata[31:16] = entry[prof][p].ev;
          mask[9:8] = '1;
          mask[31:16] = '1;
        end
      end
    end else if (r.table_id == TblPathProfile && index < UnitSetRow) begin
      int prof = index - ProfileSetBase;
      if (r.write) begin
        score_limit[prof] = r.wdata[3:0];
        skip_rotations[prof] = r.wdata[11:8];
        loss_limit[prof] = r.wdata[17:16];
        min_good[prof] = r.wdata[27:24];
        decay_period[prof] = r.wdata[31:28];
      end else begin
        rsp.rdata[3:0] = 4'(score_limit[prof]);
        rsp.rdata[11:8] = 4'(skip_rotations[prof]);
        rsp.rdata[17:16] = 2'(loss_limit[prof]);
        rsp.rdata[27:24] = 4'(min_good[prof]);
        rsp.rdata[31:28] = 4'(decay_period[prof]);
        mask[3:0] = '1;
        mask[11:8] = '1;
        mask[17:16] = '1;
        mask[31:24] = '1;
      end
    end else if (r.table_id == TblPathProfile && index == UnitSetRow) begin
      if (r.write) begin
        // entries already queued keep the due time of the old interval
        if (r.wdata[15:0] != probe_interval) probe_interval_changing = 1;
        if (r.wdata[31:16] != ps_interval) ps_interval_changing = 1;
        probe_interval = r.wdata[15:0];
        ps_interval = r.wdata[31:16];
      end else begin
        rsp.rdata[15:0] = 16'(probe_interval);
        rsp.rdata[31:16] = 16'(ps_interval);
        mask[31:0] = '1;
      end
    end else if (r.table_id == TblPathState && index < NumQp * PathsPerProfile) begin
      int qp = index / PathsPerProfile, p = index % PathsPerProfile;
      if (r.write) begin
        set_state(qp, p, path_state_e'(r.wdata[7:6]), r.wdata[5:4], r.wdata[3:0]);
        if (r.wdata[7:6] == PathGood || r.wdata[7:6] == PathSkip) begin
          if (usable(qp, p)) reopen_direct(qp);
        end
      end else begin
        rsp.rdata[3:0] = 4'(path_row[qp][p].score);
        rsp.rdata[5:4] = 2'(path_row[qp][p].loss);
        rsp.rdata[7:6] = path_row[qp][p].state;
        mask[7:0] = '1;
      end
    end else if (r.table_id == TblPeerGid && index < NumPeers) begin
      if (r.write) begin
        if (r.wdata[0]) begin
          logic [127:0] gid = r.wdata[159:32];
          int used = 0;
          for (int q = 0; q < NumPeers; q++)
          if (q != index && peer_valid[q] && peer_set(peer_gid[q]) == peer_set(gid)) used++;
          if (used >= PeerWays) rsp.err = 1;
          else begin
            peer_valid[index] = 1;
            peer_gid[index] = gid;
            peer_mask[index] = 8'((1 << NumPlanes) - 1);
            peer_has_seq[index] = 0;
            peer_last_seq[index] = 0;
            peer_pending[index] = 1;
            mask_changed = cycle;
            for (int qp = 0; qp < NumQp; qp++) qp_probe_dirty[qp] = 1;
            // an insert starts a round at once when none is running
            ps_interval_changing = 1;
            walk();
          end
        end else begin
          peer_valid[index] = 0;
          peer_removed[index] = cycle;
          mask_changed = cycle;
          for (int qp = 0; qp < NumQp; qp++) qp_probe_dirty[qp] = 1;
          if (peer_pending[index]) peer_pending_cleared[index] = cycle;
          peer_pending[index] = 0;
          walk();
        end
      end else begin
        rsp.rdata[0] = peer_valid[index];
        mask[0] = 1;
        if (peer_valid[index]) begin
          rsp.rdata[159:32] = peer_gid[index];
          mask[159:32] = '1;
        end
      end
    end else if (r.table_id == TblPeerMask && index < NumPeers) begin
      if (r.write) rsp.err = 1;
      else begin
        rsp.rdata[7:0] = peer_valid[index] ? peer_mask[index] : 8'h00;
        rsp.rdata[8] = peer_has_seq[index];
        rsp.rdata[9] = peer_valid[index] && peer_pending[index];
        rsp.rdata[10] = peer_valid[index];
        rsp.rdata[31:16] = peer_has_seq[index] ? peer_last_seq[index] : 16'h0;
        rsp.rdata[39:32] = 8'(local_mask);
        rsp.rdata[63:48] = local_seq;
        mask[10:0] = '1;
        mask[39:16] = '1;
        if (local_seq_known) mask[63:48] = '1;
      end
    end else if (r.table_id == TblStats && index < NumQp) begin
      if (r.write) begin
        for (int w = 0; w < NumPlanes; w++) plane_count[index][w] = r.wdata[32*w+:32];
      end else begin
        int counts[4] = '{0, 0, 0, 0};
        for (int p = 0; p < PathsPerProfile; p++)
        if (entry[qp_profile[index]][p].valid) counts[path_row[index][p].state]++;
        for (int w = 0; w < NumPlanes; w++) begin
          rsp.rdata[32*w+:32] = plane_count[index][w];
          mask[32*w+:32] = '1;
        end
        for (int s = 0; s < 4; s++) begin
          rsp.rdata[32*(4+s)+:32] = counts[s];
          mask[32*(4+s)+:32] = '1;
        end
      end
    end else if (r.table_id == TblStats && index == NumQp) begin
      if (r.write) begin
        for (int w = 0; w < NumTotals; w++) totals[w] = r.wdata[32*w+:32];
        evt_missing = 0;
        probes_seen = 0;
        ps_seen = 0;
        acked_clearing = 0;
        acked_invalid = 0;
        acked_late = 0;
        acked_at.delete();
      end else begin
        for (int w = 0; w < NumTotals; w++) rsp.rdata[32*w+:32] = totals[w];
        mask = '1;
      end
    end else begin
      rsp.err = 1;
    end
    exp_rsp.push_back(rsp);
    rsp_mask.push_back(r.write ? '0 : mask);
  endfunction

  function automatic void check_rsp(cfg_rsp_t got);
    cfg_rsp_t exp;
    logic [CfgRowW-1:0] mask;
    if (exp_rsp.size() == 0) begin
      fail("configuration answer without a request");
      return;
    end
    exp  = exp_rsp.pop_front();
    mask = rsp_mask.pop_front();
    check(got.err == exp.err, $sformatf(
          "configuration answer err %0d, expected %0d", got.err, exp.err));
    if (!exp.err && !got.err) begin
      // totals that background probes and port status sends change
      if (mask == '1 && last_cfg.table_id == TblStats && last_cfg.index == NumQp) begin
        for (int w = 0; w < NumTotals; w++) begin
          logic [31:0] g = got.rdata[32*w+:32], e = exp.rdata[32*w+:32];
          if (w == TotProbeSent || w == TotPsSent) begin
            check(g >= e && g <= e + 8, $sformatf("total %0d is %0d, sent frames seen %0d", w, g, e
                  ));
          end else if (w == TotEvtDrop) begin
            check(g == 32'(evt_missing) + e, $sformatf(
                  "dropped events total %0d, events missing %0d", g, evt_missing));
          end else if (w == TotPsAcked) begin
            // replies taken just before a local change may be compared late and not counted
            check(g <= e && g + 32'(acked_late) >= e, $sformatf(
                  "total %0d is %0d, expected %0d less up to %0d taken just before a change (%0d cleared a pending mark, %0d for invalid peers)",
                  w,
                  g,
                  e,
                  acked_late,
                  acked_clearing,
                  acked_invalid
                  ));
          end else begin
            check(g == e, $sformatf("total %0d is %0d, expected %0d", w, g, e));
          end
        end
      end else begin
        check((got.rdata & mask) == (exp.rdata & mask), $sformatf(
              "table %h index %0d read %h, expected %h (mask %h)",
              last_cfg.table_id,
              last_cfg.index,
              got.rdata & mask,
              exp.rdata & mask,
              mask
              ));
      end
    end
  endfunction

  // output checks
  function automatic void check_cmd(string name, ref tx_cmd_t exp_q[$], input tx_cmd_t got);
    tx_cmd_t exp;
    if (exp_q.size() == 0) begin
      fail($sformatf("%s command without a request: QP %0d", name, got.qp));
      return;
    end
    exp = exp_q.pop_front();
    check(got == exp, $sformatf(
          "%s command QP %0d PSN %0d kind %0d: got path %0d plane %0d EV %h no_path %0d, expected path %0d plane %0d EV %h no_path %0d%s",
          name,
          got.qp,
          got.psn,
          got.kind,
          got.path,
          got.plane,
          got.ev,
          got.no_path,
          exp.path,
          exp.plane,
          exp.ev,
          exp.no_path,
          (got.psn != exp.psn || got.qp != exp.qp) ? " (order)" : ""
          ));
  endfunction

  function automatic void check_gate(gate_evt_t g);
    int qp = g.qp;
    check(g.gate == GatePath, $sformatf("gate event with gate %0d", g.gate));
    if (exp_gate[qp].size() == 0) begin
      fail($sformatf("gate event QP %0d open %0d not expected", qp, g.open));
      return;
    end
    check(exp_gate[qp].pop_front() == g.open, $sformatf(
          "gate event QP %0d open %0d out of order", qp, g.open));
  endfunction

  function automatic void check_evt(evt_t e);
    for (int i = 0; i < exp_evt.size(); i++) begin
      if (exp_evt[i] == e) begin
        exp_evt.delete(i);
        return;
      end
    end
    fail($sformatf(
         "controller event code %0d info %h index %0d not expected", e.code, e.info, e.index));
  endfunction

  function automatic bit recently_bad(int qp, int p);
    return path_row[qp][p].state == PathAssumedBad || cycle - left_bad_cycle[qp][p] < StaleWindow;
  endfunction

  function automatic void check_ctrl(ctrl_req_t c);
    erth_t erth = c.ext[ExtHdrW-1-:ErthBytes*8];
    if (c.kind == CtrlEpReply) begin
      ctrl_req_t exp;
      eeth_t ge = c.ext[ExtHdrW-1-:EethBytes*8], ee;
      if (exp_reply.size() == 0) begin
        fail("port status reply without an update");
        return;
      end
      exp = exp_reply.pop_front();
      ee  = exp.ext[ExtHdrW-1-:EethBytes*8];
      check(
          c.swap && c.plane == exp.plane && c.ev == exp.ev && c.psn == exp.psn &&
            c.dst_mac == exp.dst_mac && c.dst_gid == exp.dst_gid,
          $sformatf(
          "port status reply header: plane %0d EV %h ID %0d swap %0d, expected plane %0d EV %h ID %0d",
          c.plane,
          c.ev,
          c.psn,
          c.swap,
          exp.plane,
          exp.ev,
          exp.psn
          ));
      check(
          ge.op == ee.op && ge.status == 0 && ge.seq == ee.seq && ge.ev == ee.ev &&
            ge.port_mask == ee.port_mask && ge.ts == ee.ts,
          $sformatf(
          "port status reply EETH op %0d seq %h EV %h mask %h ts %h, expected %0d %h %h %h %h",
          ge.op,
          ge.seq,
          ge.ev,
          ge.port_mask,
          ge.ts,
          ee.op,
          ee.seq,
          ee.ev,
          ee.port_mask,
          ee.ts
          ));
      check(ge.service_time >= ee.service_time && ge.service_time <= ee.service_time + 64,
            $sformatf(
            "service time %0d, header taken %0d cycles after arrival",
            ge.service_time,
            ee.service_time
            ));
      return;
    end
    check(c.kind == CtrlEpReq && c.to_peer, $sformatf(
          "control request kind %0d to_peer %0d", c.kind, c.to_peer));
    check(erth.ts <= now && erth.ts + 200 > now, $sformatf(
          "request timestamp %0d at %0d", erth.ts, now));
    if (erth.op == EpPathProbe) begin
      int qp = int'(c.psn >> PathW), p = int'(c.psn[PathW-1:0]);
      entry_t e;
      probes_seen++;
      if (c.psn >= PsnW'(NumQp * PathsPerProfile)) begin
        fail($sformatf("probe ID %h beyond the QPs", c.psn));
        return;
      end
      e = entry[qp_profile[qp]][p];
      check(recently_bad(qp, p), $sformatf(
            "probe of QP %0d path %0d in state %0d", qp, p, path_row[qp][p].state));
      check(
          e.valid && c.plane == PlaneIdxW'(e.plane) && c.ev == e.ev && erth.ev == e.ev ||
            cycle - entry_changed[qp_profile[qp]][p] < StaleWindow,
          $sformatf(
          "probe QP %0d path %0d plane %0d EV %h/%h, profile plane %0d EV %h",
          qp,
          p,
          c.plane,
          c.ev,
          erth.ev,
          e.plane,
          e.ev
          ));
      check(qp_planes(qp) [e.plane] || cycle - mask_changed < StaleWindow, $sformatf(
            "probe QP %0d path %0d on plane %0d that is not usable", qp, p, e.plane));
      if (qp_peer[qp] < NumPeers)
        check(c.peer == PeerW'(qp_peer[qp]), $sformatf(
              "probe peer %0d, QP %0d has peer %0d", c.peer, qp, qp_peer[qp]));
      check(erth.port_mask == 8'(local_mask) || cycle - local_mask_changed < StaleWindow, $sformatf(
            "probe port mask %h, local %h", erth.port_mask, local_mask));
      if (probe_seq_known)
        check(erth.seq == probe_seq + 1'b1, $sformatf(
              "probe sequence %0d after %0d", erth.seq, probe_seq));
      probe_seq = erth.seq;
      probe_seq_known = 1;
      // rotation from the probe pointer when nothing changed since the last probe
      if (qp_last_probe[qp] >= 0 && !qp_probe_dirty[qp]) begin
        logic [63:0] bad = '0;
        int want;
        for (int q = 0; q < PathsPerProfile; q++)
        if (path_row[qp][q].state == PathAssumedBad && usable(qp, q)) bad[q] = 1;
        want = rotating_pick(bad, (qp_last_probe[qp] + 1) % PathsPerProfile);
        check(p == want, $sformatf(
              "probe of QP %0d path %0d after path %0d, expected path %0d",
              qp,
              p,
              qp_last_probe[qp],
              want
              ));
        if (backpressure <= 20 && !probe_interval_changing &&
            qp_last_probe_cycle[qp] > probe_interval_low + CtrlWait)
          check(cycle - qp_last_probe_cycle[qp] + CtrlWait >= probe_interval * TickCycles, $sformatf(
                "QP %0d probed again after %0d cycles, interval %0d cycles",
                qp,
                cycle - qp_last_probe_cycle[qp],
                probe_interval * TickCycles
                ));
      end
      qp_last_probe[qp] = p;
      qp_last_probe_cycle[qp] = cycle;
      qp_probe_dirty[qp] = 0;
      if ($urandom_range(99) < 50) begin
        rx_hdr_t h = '0;
        eeth_t   answer = '0;
        answer.op = EpPathProbe;
        answer.seq = erth.seq;
        answer.ev = erth.ev;
        h.opcode = OpEpReply;
        h.plane = c.plane;
        h.psn = c.psn;
        // a reply with bits above the QP field must be dropped
        if ($urandom_range(99) < 10) h.psn[PsnW-1] = 1'b1;
        h.ext[ExtHdrW-1-:EethBytes*8] = answer;
        defer_hdr(h, $urandom_range(20, 200));
      end
    end else if (erth.op == EpPortStatus) begin
      int peer = c.psn;
      logic [NumPlanes-1:0] both;
      int want_plane = -1;
      ps_seen++;
      check(peer < NumPeers && c.peer == PeerW'(peer), $sformatf(
            "port status update ID %0d peer %0d", c.psn, c.peer));
      if (peer >= NumPeers) return;
      check(
          (peer_valid[peer] || cycle - peer_removed[peer] < StaleWindow) &&
            (peer_pending[peer] || cycle - peer_pending_cleared[peer] < StaleWindow),
          $sformatf("port status update to peer %0d that is not pending", peer));
      if (!local_seq_known) begin
        local_seq = erth.seq;
        local_seq_known = 1;
      end
      check(
          c.ev == 0 && erth.port_mask == 8'(local_mask) && erth.seq == local_seq ||
            cycle - local_mask_changed < 40,
          $sformatf(
          "port status update EV %h mask %h seq %0d, expected mask %h seq %0d",
          c.ev,
          erth.port_mask,
          erth.seq,
          local_mask,
          local_seq
          ));
      both = local_mask & (peer_valid[peer] ? peer_mask[peer][NumPlanes-1:0] : '1);
      for (int q = NumPlanes - 1; q >= 0; q--) if (local_mask[q]) want_plane = q;
      for (int q = NumPlanes - 1; q >= 0; q--) if (both[q]) want_plane = q;
      check(want_plane >= 0 && c.plane == PlaneIdxW'(want_plane) || cycle - mask_changed < 60,
            $sformatf(
            "port status update to peer %0d on plane %0d, expected %0d", peer, c.plane, want_plane
            ));
      // an update built across a mask change may be followed at once by the new round
      if (peer_last_update_seq[peer] == erth.seq && !ps_interval_changing &&
          peer_last_update[peer] > ps_interval_low + CtrlWait &&
          peer_last_update[peer] > local_mask_changed + 60 && backpressure <= 20)
        check(cycle - peer_last_update[peer] + CtrlWait >= ps_interval * TickCycles, $sformatf(
              "peer %0d updated again after %0d cycles, interval %0d cycles",
              peer,
              cycle - peer_last_update[peer],
              ps_interval * TickCycles
              ));
      peer_last_update[peer] = cycle;
      peer_last_update_seq[peer] = erth.seq;
      if ($urandom_range(99) < 70) begin
        rx_hdr_t h = '0;
        eeth_t   answer = '0;
        answer.op  = EpPortStatus;
        answer.seq = erth.seq;
        if ($urandom_range(99) < 15) answer.seq = erth.seq - 1'b1;
        answer.port_mask = 8'((1 << NumPlanes) - 1);
        h.opcode = OpEpReply;
        h.psn = c.psn;
        h.src_gid = peer_gid[peer];
        h.ext[ExtHdrW-1-:EethBytes*8] = answer;
        defer_hdr(h, $urandom_range(10, 100));
      end
    end else begin
      fail($sformatf("control request with ERTH op %0d", erth.op));
    end
  endfunction

  function automatic void defer_hdr(rx_hdr_t h, int delay);
    deferred_hdr.push_back(h);
    deferred_due.push_back(cycle + delay);
  endfunction

  // sample handshakes at the falling edge, drive at the rising edge
  bit fire_cmd, fire_trk, fire_cc, fire_hdr, fire_cfg, fire_qp;
  tx_cmd_t prev_fetch, prev_trk_cmd, prev_cc_cmd;
  gate_evt_t prev_gate;
  ctrl_req_t prev_ctrl;
  evt_t prev_evt;
  logic [5:0] prev_stall = '0;

  always @(negedge clk_i) begin
    fire_cmd = 0;
    fire_trk = 0;
    fire_cc  = 0;
    fire_hdr = 0;
    fire_cfg = 0;
    fire_qp  = 0;
    if (!rst_ni) begin
      check(
          !fetch_cmd_valid_o && !trk_cmd_valid_o && !cc_cmd_valid_o && !gate_valid_o &&
            !ctrl_valid_o && !evt_valid_o && !cfg_rsp_valid_o,
          "valid output in reset");
      prev_stall = '0;
    end else begin
      // output stability while stalled
      if (prev_stall[0])
        check(fetch_cmd_valid_o && fetch_cmd_o == prev_fetch, "fetch_cmd_o changed while stalled");
      if (prev_stall[1])
        check(trk_cmd_valid_o && trk_cmd_o == prev_trk_cmd, "trk_cmd_o changed while stalled");
      if (prev_stall[2])
        check(cc_cmd_valid_o && cc_cmd_o == prev_cc_cmd, "cc_cmd_o changed while stalled");
      if (prev_stall[3]) check(gate_valid_o && gate_o == prev_gate, "gate_o changed while stalled");
      if (prev_stall[4]) check(ctrl_valid_o && ctrl_o == prev_ctrl, "ctrl_o changed while stalled");
      if (prev_stall[5]) check(evt_valid_o && evt_o == prev_evt, "evt_o changed while stalled");
      prev_stall = {
        evt_valid_o && !evt_ready_i,
        ctrl_valid_o && !ctrl_ready_i,
        gate_valid_o && !gate_ready_i,
        cc_cmd_valid_o && !cc_cmd_ready_i,
        trk_cmd_valid_o && !trk_cmd_ready_i,
        fetch_cmd_valid_o && !fetch_cmd_ready_i
      };
      prev_fetch = fetch_cmd_o;
      prev_trk_cmd = trk_cmd_o;
      prev_cc_cmd = cc_cmd_o;
      prev_gate = gate_o;
      prev_ctrl = ctrl_o;
      prev_evt = evt_o;

      // inputs taken
      if (qp_evt_valid_i && qp_evt_ready_o) begin
        fire_qp = 1;
        if (qp_evt_i.state == QpReady) qp_ready(qp_evt_i.qp);
        else qp_live[qp_evt_i.qp] = 0;
      end
      if (cfg_req_valid_i && cfg_req_ready_o) begin
        fire_cfg = 1;
        last_cfg = cfg_req_i;
        if (verbose)
          $display(
              "[%0d] cfg %s table %h index %0d row %h",
              cycle,
              cfg_req_i.write ? "write" : "read",
              cfg_req_i.table_id,
              cfg_req_i.index,
              cfg_req_i.wdata[63:0]
          );
        model_cfg(cfg_req_i);
      end
      if (cmd_valid_i && cmd_ready_o) begin
        fire_cmd = 1;
        model_cmd(cmd_i);
      end
      if (trk_evt_valid_i && trk_evt_ready_o) begin
        fire_trk = 1;
        model_report(trk_evt_i);
      end
      if (cc_evt_valid_i && cc_evt_ready_o) begin
        fire_cc = 1;
        model_report(cc_evt_i);
      end
      if (hdr_valid_i && hdr_ready_o) begin
        fire_hdr = 1;
        if (verbose)
          $display(
              "[%0d] hdr opcode %h ID %0d ext %h",
              cycle,
              hdr_i.opcode,
              hdr_i.psn,
              hdr_i.ext[ExtHdrW-1-:128]
          );
        model_hdr(hdr_i);
      end

      // outputs taken
      if (fetch_cmd_valid_o && fetch_cmd_ready_i) check_cmd("fetch", exp_fetch, fetch_cmd_o);
      if (trk_cmd_valid_o && trk_cmd_ready_i) check_cmd("tracker", exp_trk, trk_cmd_o);
      if (cc_cmd_valid_o && cc_cmd_ready_i) check_cmd("cc", exp_cc, cc_cmd_o);
      if (gate_valid_o && gate_ready_i) begin
        if (verbose) $display("[%0d] gate QP %0d open %0d", cycle, gate_o.qp, gate_o.open);
        check_gate(gate_o);
      end
      if (evt_valid_o && evt_ready_i) check_evt(evt_o);
      if (ctrl_valid_o && ctrl_ready_i) begin
        if (verbose)
          $display(
              "[%0d] ctrl kind %0d peer %0d plane %0d ID %0d ext %h",
              cycle,
              ctrl_o.kind,
              ctrl_o.peer,
              ctrl_o.plane,
              ctrl_o.psn,
              ctrl_o.ext[ExtHdrW-1-:128]
          );
        check_ctrl(ctrl_o);
      end
      if (fetch_cmd_valid_o && fetch_cmd_ready_i && verbose)
        $display(
            "[%0d] fetch kind %0d QP %0d path %0d plane %0d EV %h no_path %0d",
            cycle,
            fetch_cmd_o.kind,
            fetch_cmd_o.qp,
            fetch_cmd_o.path,
            fetch_cmd_o.plane,
            fetch_cmd_o.ev,
            fetch_cmd_o.no_path
        );
      if (cfg_rsp_valid_o) begin
        if (verbose)
          $display("[%0d] cfg answer err %0d row %h", cycle, cfg_rsp_o.err, cfg_rsp_o.rdata[63:0]);
        check_rsp(cfg_rsp_o);
        cfg_busy = 0;
        if (probe_interval_changing) probe_interval_low = cycle;
        if (ps_interval_changing) ps_interval_low = cycle;
        probe_interval_changing = 0;
        ps_interval_changing = 0;
      end
      if (fire_cmd || fire_trk || fire_cc || fire_hdr || fire_cfg || fire_qp ||
          (fetch_cmd_valid_o && fetch_cmd_ready_i) || (gate_valid_o && gate_ready_i) ||
          (ctrl_valid_o && ctrl_ready_i) || (evt_valid_o && evt_ready_i) || cfg_rsp_valid_o)
        last_progress = cycle;
      if (!idle() && cycle - last_progress > Stall) begin
        fail($sformatf("watchdog: no progress for %0d cycles", Stall));
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  function automatic bit outputs_done();
    if (exp_fetch.size() != 0 || exp_trk.size() != 0 || exp_cc.size() != 0) return 0;
    if (exp_reply.size() != 0 || exp_rsp.size() != 0 || cfg_busy) return 0;
    return 1;
  endfunction

  function automatic bit idle();
    return cmd_q.size() == 0 && trk_q.size() == 0 && cc_q.size() == 0 && hdr_q.size() == 0 &&
        cfg_q.size() == 0 && qp_evt_q.size() == 0 && outputs_done();
  endfunction

  // a probe reply for a QP between QpReset and QpReady waits, because the unit
  // ignores it (path_ind_reply_not_live)
  function automatic bit probe_reply_waits(rx_hdr_t h);
    eeth_t eeth = h.ext[ExtHdrW-1-:EethBytes*8];
    if (h.opcode != OpEpReply || eeth.op != EpPathProbe) return 0;
    if (h.psn >= PsnW'(NumQp * PathsPerProfile)) return 0;
    return !qp_live[h.psn>>PathW];
  endfunction

  // a received header is taken only with no other input in flight, because the unit may
  // order a held header against the other sources either way
  function automatic bit others_quiet();
    return !cmd_valid_i && !trk_evt_valid_i && !cc_evt_valid_i && !cfg_req_valid_i &&
        !qp_evt_valid_i && !cfg_busy && cycle - last_input_fire > 30;
  endfunction

  function automatic bit hdr_quiet();
    return !hdr_valid_i && cycle - last_hdr_fire > 40;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_i <= 0;
      trk_evt_valid_i <= 0;
      cc_evt_valid_i <= 0;
      hdr_valid_i <= 0;
      cfg_req_valid_i <= 0;
      qp_evt_valid_i <= 0;
    end else begin
      bit go_cmd, go_trk, go_cc, go_hdr, go_cfg, go_qp;
      if (fire_cmd) void'(cmd_q.pop_front());
      if (fire_trk) void'(trk_q.pop_front());
      if (fire_cc) void'(cc_q.pop_front());
      if (fire_hdr) void'(hdr_q.pop_front());
      if (fire_cfg) void'(cfg_q.pop_front());
      if (fire_qp) void'(qp_evt_q.pop_front());
      if (fire_cmd || fire_trk || fire_cc || fire_cfg || fire_qp) last_input_fire = cycle;
      if (fire_hdr) last_hdr_fire = cycle;
      if (cfg_q.size() == 0 && !cfg_busy && !fire_cfg) begin
        for (int i = deferred_hdr.size() - 1; i >= 0; i--) begin
          if (deferred_due[i] <= cycle && !cmd_set[deferred_hdr[i].psn >> PathW] &&
              (reply_not_live || !probe_reply_waits(
                  deferred_hdr[i]
              ))) begin
            hdr_q.push_back(deferred_hdr[i]);
            deferred_hdr.delete(i);
            deferred_due.delete(i);
          end
        end
      end

      if (!hdr_valid_i && !fire_hdr && hdr_q.size() > 0 && !reply_not_live && probe_reply_waits(
              hdr_q[0]
          )) begin
        defer_hdr(hdr_q[0], 50);
        void'(hdr_q.pop_front());
      end

      go_cmd = hdr_quiet() && $urandom_range(99) >= input_gap;
      go_trk = hdr_quiet() && $urandom_range(99) >= input_gap;
      go_cc = hdr_quiet() && $urandom_range(99) >= input_gap;
      go_qp = hdr_quiet();
      go_cfg = hdr_quiet() && !cfg_busy && !fire_cfg;
      go_hdr = others_quiet() && !hold_hdr && !fire_cmd && !fire_trk && !fire_cc && !fire_cfg && !fire_qp &&
          $urandom_range(99) >= input_gap;
      if (go_hdr && hdr_q.size() > 0 && !hdr_valid_i) begin
        go_cmd = 0;
        go_trk = 0;
        go_cc  = 0;
        go_qp  = 0;
        go_cfg = 0;
      end
      if (!cmd_valid_i || fire_cmd) begin
        cmd_valid_i <= go_cmd && cmd_q.size() > 0;
        if (cmd_q.size() > 0) cmd_i <= cmd_q[0];
      end
      if (!trk_evt_valid_i || fire_trk) begin
        trk_evt_valid_i <= go_trk && trk_q.size() > 0;
        if (trk_q.size() > 0) trk_evt_i <= trk_q[0];
      end
      if (!cc_evt_valid_i || fire_cc) begin
        cc_evt_valid_i <= go_cc && cc_q.size() > 0;
        if (cc_q.size() > 0) cc_evt_i <= cc_q[0];
      end
      if (!qp_evt_valid_i || fire_qp) begin
        qp_evt_valid_i <= go_qp && qp_evt_q.size() > 0;
        if (qp_evt_q.size() > 0) qp_evt_i <= qp_evt_q[0];
      end
      if (!cfg_req_valid_i || fire_cfg) begin
        cfg_req_valid_i <= go_cfg && cfg_q.size() > 0;
        if (cfg_q.size() > 0) cfg_req_i <= cfg_q[0];
      end
      if (fire_cfg) cfg_busy = 1;
      if (!hdr_valid_i || fire_hdr) begin
        hdr_valid_i <= go_hdr && hdr_q.size() > 0;
        if (hdr_q.size() > 0) begin
          rx_hdr_t h;
          h = hdr_q[0];
          h.arrival_ts = now - 3;
          hdr_i <= h;
        end
      end
      fetch_cmd_ready_i <= $urandom_range(99) >= backpressure;
      trk_cmd_ready_i <= $urandom_range(99) >= backpressure;
      cc_cmd_ready_i <= $urandom_range(99) >= backpressure;
      gate_ready_i <= $urandom_range(99) >= backpressure;
      ctrl_ready_i <= $urandom_range(99) >= backpressure;
      evt_ready_i <= $urandom_range(99) >= backpressure / 2;
    end
  end

  // local port mask follows the registered plane inputs
  function automatic void set_planes(logic [NumPlanes-1:0] up, logic [NumPlanes-1:0] enable);
    logic [NumPlanes-1:0] next = up & enable;
    plane_up_i = up;
    glb.plane_enable = enable;
    // keep received headers away from the registered mask change
    last_input_fire = cycle;
    if (next != local_mask) begin
      for (int q = 0; q < NumPlanes; q++)
      if (next[q] != local_mask[q]) push_evt(next[q] ? EvtPlaneUp : EvtPlaneDown, next, q);
      if (local_seq_known) local_seq = local_seq + 1'b1;

      // a reply taken shortly before may be compared with the new sequence
      foreach (acked_at[i]) if (cycle - acked_at[i] < AckCompareWindow) acked_late++;
      acked_at.delete();
      for (int q = 0; q < NumPeers; q++) if (peer_valid[q]) peer_pending[q] = 1;
      local_mask_before = local_mask;
      local_mask = next;
      local_mask_changed = cycle;
      mask_changed = cycle;
      for (int qp = 0; qp < NumQp; qp++) qp_probe_dirty[qp] = 1;
      if ((next & ~local_mask_before) != 0) walk();
    end
  endfunction

  // a header already taken must finish before the registered mask and sequence change,
  // except a port status reply, whose late comparison the model allows for
  task automatic change_planes(logic [NumPlanes-1:0] up, logic [NumPlanes-1:0] enable);
    hold_hdr = 1;
    while (hdr_valid_i || cycle - last_hdr_fire < 16 && last_hdr_fire != last_ps_reply_fire)
      @(posedge clk_i);
    set_planes(up, enable);
    wait_cycles(4);
    hold_hdr = 0;
  endtask

  // stimulus builders
  function automatic void cfg_write(logic [CfgTableW-1:0] table_id, int index,
                                    logic [CfgRowW-1:0] wdata);
    cfg_req_t r = '0;
    r.unit = UnitPath;
    r.write = 1;
    r.table_id = table_id;
    r.index = CfgIndexW'(index);
    r.wdata = wdata;
    cfg_q.push_back(r);
  endfunction

  function automatic void cfg_read(logic [CfgTableW-1:0] table_id, int index);
    cfg_req_t r = '0;
    r.unit = UnitPath;
    r.table_id = table_id;
    r.index = CfgIndexW'(index);
    r.wdata = {16{$urandom()}};
    cfg_q.push_back(r);
  endfunction

  function automatic logic [CfgRowW-1:0] entry_row(bit valid, int plane, int ev);
    logic [CfgRowW-1:0] row = '0;
    row[0] = valid;
    row[9:8] = 2'(plane);
    row[31:16] = 16'(ev);
    return row;
  endfunction

  function automatic void write_profile(int prof, int used, int planes_in_use);
    for (int p = 0; p < PathsPerProfile; p++) begin
      bit valid = p < used || (used == PathsPerProfile);
      if (used < PathsPerProfile && used > 0) valid = $urandom_range(PathsPerProfile - 1) < used;
      cfg_write(TblPathProfile, prof * PathsPerProfile + p, entry_row(
                valid, $urandom_range(planes_in_use - 1), $urandom_range(16'hFFFF)));
    end
  endfunction

  function automatic logic [CfgRowW-1:0] settings_row(int limit, int rotations, int losses,
                                                      int good = 2, int decay = 8);
    logic [CfgRowW-1:0] row = '0;
    row[3:0]   = 4'(limit);
    row[11:8]  = 4'(rotations);
    row[17:16] = 2'(losses);
    row[27:24] = 4'(good);
    row[31:28] = 4'(decay);
    return row;
  endfunction

  function automatic void write_qpc(int qp, int prof, int peer);
    qpc_t q = qpc_t'({16{$urandom()}});
    q.path_profile = 5'(prof);
    q.peer = 16'(peer);
    cfg_write(TblQpc, qp, q);
  endfunction

  function automatic logic [127:0] make_gid(int peer);
    return {32'hFE800000, 32'h0, $urandom(), 16'h0, 16'(peer * 7 + 1)};
  endfunction

  function automatic void write_peer(int peer, bit valid, logic [127:0] gid);
    logic [CfgRowW-1:0] row = '0;
    row[0] = valid;
    row[159:32] = gid;
    cfg_write(TblPeerGid, peer, row);
  endfunction

  function automatic tx_cmd_t random_cmd(int qp);
    tx_cmd_t c = tx_cmd_t'({32{$urandom()}});
    int roll = $urandom_range(99);
    c.qp = QpW'(qp);
    c.kind = roll < 65 ? CmdData : roll < 92 ? CmdRtx : roll < 96 ? CmdErr : CmdRelease;
    c.avoid_valid = c.kind == CmdRtx ? $urandom_range(99) < 85 : 1'b0;
    c.no_path = 0;
    c.path = '0;
    c.plane = '0;
    c.ev = '0;
    if (c.kind == CmdErr || c.kind == CmdRelease) c.avoid_valid = 0;
    return c;
  endfunction

  function automatic path_evt_t random_report(int qp, bit timeouts);
    path_evt_t r;
    int roll = $urandom_range(99);
    r.qp = QpW'(qp);
    r.path = PathW'($urandom_range(PathsPerProfile - 1));
    r.weight = 8'($urandom());
    r.kind = roll < 50 ? PathEvtTrim : (timeouts && roll < 90) ? PathEvtTimeout : PathEvtAcked;
    if (r.kind == PathEvtTrim) r.weight = 8'd1;
    return r;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic drain(int settle);
    int guard = 0;
    while (!idle()) begin
      @(posedge clk_i);
      if (errors > 20) begin
        $display("TEST FAILED");
        $finish;
      end
    end
    wait_cycles(settle);
    while (!idle()) @(posedge clk_i);
  endtask

  task automatic check_gates_settled();
    for (int qp = 0; qp < NumQp; qp++) begin
      if (exp_gate[qp].size() != 0) begin
        fail($sformatf(
             "QP %0d expected %0d more gate events (first open %0d)",
             qp,
             exp_gate[qp].size(),
             exp_gate[qp][0]
             ));
        exp_gate[qp].delete();
      end
    end
  endtask

  task automatic settle_events();
    int quiet = 0;
    while (quiet < 20) begin
      @(posedge clk_i);
      quiet = evt_valid_o ? 0 : quiet + 1;
    end
    evt_missing += exp_evt.size();
    if (exp_evt.size() != 0)
      $display("[%0d] %0d expected controller events not seen (dropped?)", cycle, exp_evt.size());
    exp_evt.delete();
  endtask

  // reset of the unit and of the model
  task automatic do_reset(bit mid_traffic);
    rst_ni   = 1'b0;
    in_reset = 1;
    wait_cycles(3);
    cmd_q.delete();
    trk_q.delete();
    cc_q.delete();
    hdr_q.delete();
    cfg_q.delete();
    qp_evt_q.delete();
    exp_fetch.delete();
    exp_trk.delete();
    exp_cc.delete();
    exp_evt.delete();
    exp_reply.delete();
    exp_rsp.delete();
    rsp_mask.delete();
    deferred_hdr.delete();
    deferred_due.delete();
    cfg_busy = 0;
    for (int qp = 0; qp < NumQp; qp++) begin
      exp_gate[qp].delete();
      ctx_written[qp] = 0;
      qp_live[qp] = 0;
      qp_closed[qp] = 0;
      qp_ptr[qp] = -1;
      qp_profile[qp] = 0;
      qp_peer[qp] = 0;
      qp_last_probe[qp] = -1;
      qp_probe_dirty[qp] = 1;
      for (int w = 0; w < NumPlanes; w++) plane_count[qp][w] = 0;
    end
    for (int prof = 0; prof < NumPathProfiles; prof++) begin
      for (int p = 0; p < PathsPerProfile; p++) entry[prof][p] = '{0, 0, 0};
      score_limit[prof] = 4;
      skip_rotations[prof] = ProfSetReset.skip_rotations;
      loss_limit[prof] = ProfSetReset.loss_limit;
      min_good[prof] = 2;
      decay_period[prof] = 8;
    end
    probe_interval = ProbeIntervalReset;
    ps_interval = PsIntervalReset;
    probe_interval_changing = 0;
    ps_interval_changing = 0;
    for (int q = 0; q < NumPeers; q++) begin
      peer_valid[q] = 0;
      peer_pending[q] = 0;
      peer_has_seq[q] = 0;
      peer_mask[q] = 0;
      peer_last_update[q] = 0;
    end
    for (int w = 0; w < NumTotals; w++) totals[w] = 0;
    evt_missing = 0;
    probes_seen = 0;
    ps_seen = 0;
    acked_clearing = 0;
    acked_invalid = 0;
    acked_late = 0;
    acked_at.delete();
    local_mask = '0;
    local_seq_known = 0;
    probe_seq_known = 0;
    plane_up_i = '0;
    @(posedge clk_i);
    rst_ni = 1'b1;
    in_reset = 0;
    last_progress = cycle;
    // a request in the first cycle after reset; profile rows read as empty until written
    cfg_read(TblPathProfile, $urandom_range(ProfileEntries - 1));
    if (mode == "order") qp_evt_q.push_back('{qp: QpW'(test_qps[2] + 1), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
    if (mid_traffic) $display("[%0d] reset with traffic in flight done", cycle);
  endtask

  task automatic configure();
    logic [NumPlanes-1:0] all = '1;
    cfg_write(TblPathProfile, UnitSetRow, {16'(8), 16'(16)});
    if (unwritten_peer) cfg_read(TblPeerGid, NumPeers - 1);
    for (int prof = 0; prof < NumTestProfiles; prof++) begin
      int used = prof == 0 ? PathsPerProfile : prof == 1 ? 16 : prof == 2 ? 5 : 40;
      write_profile(prof, used, NumPlanes);
      cfg_write(TblPathProfile, ProfileSetBase + prof, settings_row(
                $urandom_range(0, 5), $urandom_range(0, 4), $urandom_range(1, 3),
                $urandom_range(0, 3), $urandom_range(0, 15)));
    end
    for (int q = 0; q < NumTestPeers; q++) write_peer(q, 1, make_gid(q));
    for (int i = 0; i < NumTestQps; i++) begin
      int peer = i == NumTestQps - 1 ? NumPeers + 3 : i % NumTestPeers;
      write_qpc(test_qps[i], i % NumTestProfiles, peer);
    end
    // software makes a QP ready only after its context write was answered
    drain(20);
    for (int i = 0; i < NumTestQps; i++)
      qp_evt_q.push_back('{qp: QpW'(test_qps[i]), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
    drain(20);
    change_planes(all, all);
    drain(100);
  endtask

  task automatic pick_cmd_set(int share);
    for (int qp = 0; qp < NumQp; qp++) cmd_set[qp] = 0;
    for (int i = 0; i < NumTestQps; i++) cmd_set[test_qps[i]] = $urandom_range(99) < share;
  endtask

  // one epoch of commands on some QPs and reports on the rest
  task automatic epoch_cmd(int count);
    pick_cmd_set(60);
    for (int n = 0; n < count; n++) begin
      int qp = test_qps[$urandom_range(NumTestQps-1)];
      if (cmd_set[qp]) cmd_q.push_back(random_cmd(qp));
      else if (qp_live[qp]) begin
        if ($urandom_range(99) < 50) trk_q.push_back(random_report(qp, 1));
        else begin
          path_evt_t r = random_report(qp, 0);
          r.kind = $urandom_range(99) < 60 ? PathEvtEcn : PathEvtClean;
          r.weight = $urandom_range(99) < 70 ? 8'($urandom_range(0, 6)) : 8'($urandom());
          cc_q.push_back(r);
        end
      end
    end
    drain(60);
    for (int qp = 0; qp < NumQp; qp++) cmd_set[qp] = 0;
    check_gates_settled();
  endtask

  // configuration changes, one at a time so a walk ends before the next change
  task automatic epoch_cfg();
    int roll = $urandom_range(99);
    int qp = test_qps[$urandom_range(NumTestQps-1)];
    if (roll < 25) begin
      int prof = $urandom_range(NumTestProfiles - 1);
      int p = $urandom_range(PathsPerProfile - 1);
      cfg_write(TblPathProfile, prof * PathsPerProfile + p, entry_row(
                $urandom_range(99) < 80, $urandom_range(3), $urandom_range(16'hFFFF)));
    end else if (roll < 35) begin
      cfg_write(TblPathProfile, ProfileSetBase + $urandom_range(NumTestProfiles - 1), settings_row(
                $urandom_range(0, 15), $urandom_range(0, 6), $urandom_range(0, 3),
                $urandom_range(0, 4), $urandom_range(0, 15)));
      if ($urandom_range(99) < 50) begin
        cfg_write(TblPathProfile, UnitSetRow, {
                  16'($urandom_range(4, 16)), 16'($urandom_range(8, 40))});
        cfg_read(TblPathProfile, UnitSetRow);
      end
    end else if (roll < 45) begin
      if (!qp_closed[qp]) qp_evt_q.push_back('{qp: QpW'(qp), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
    end else if (roll < 60) begin
      logic [CfgRowW-1:0] row = '0;
      row[3:0] = 4'($urandom());
      row[5:4] = 2'($urandom());
      row[7:6] = $urandom_range(99) < 60 ? PathDenied : PathGood;
      if (qp_live[qp]) cfg_write(TblPathState, qp * PathsPerProfile + $urandom_range(63), row);
    end else if (roll < 70) begin
      cfg_read(TblPathState, qp * PathsPerProfile + $urandom_range(63));
      cfg_read(TblPathProfile, $urandom_range(NumTestProfiles * PathsPerProfile - 1));
      cfg_read(TblPathProfile, ProfileSetBase + $urandom_range(NumTestProfiles - 1));
      cfg_read(TblQpc, qp);
      cfg_read(TblPeerGid, $urandom_range(NumTestPeers - 1));
    end else if (roll < 78) begin
      // requests that must be refused
      cfg_write(TblPeerMask, 0, '0);
      cfg_read(8'h77, 0);
      cfg_read(TblPathProfile, UnitSetRow + 1 + $urandom_range(100));
      cfg_read(TblQpc, NumQp + $urandom_range(10));
      cfg_read(TblPathState, NumQp * PathsPerProfile);
      cfg_read(TblStats, NumQp + 1);
      cfg_read(TblPeerGid, NumPeers);
      if (NumPlanes < 4)
        cfg_write(TblPathProfile, $urandom_range(NumTestProfiles * PathsPerProfile - 1), entry_row(
                  1, NumPlanes + $urandom_range(3 - NumPlanes), 1));
    end else if (roll < 88) begin
      cfg_read(TblStats, qp);
      if ($urandom_range(99) < 30) begin
        logic [CfgRowW-1:0] row = {16{$urandom()}};
        cfg_write(TblStats, qp, row);
        cfg_read(TblStats, qp);
      end
    end else begin
      // software rewrites a context only with the QP out of ready
      int prof = $urandom_range(NumTestProfiles - 1);
      int peer = $urandom_range(NumPeers + 2);
      if (!qp_closed[qp]) begin
        qp_evt_q.push_back('{qp: QpW'(qp), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
        drain(10);
        write_qpc(qp, prof, peer);
        drain(10);
        qp_evt_q.push_back('{qp: QpW'(qp), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
      end
    end
    drain(40);
  endtask

  // plane, enable and egress changes with nothing in flight
  task automatic epoch_plane();
    logic [NumPlanes-1:0] up = plane_up_i, enable = glb.plane_enable;
    int roll = $urandom_range(99);
    if (roll < 40) up[$urandom_range(NumPlanes-1)] ^= 1'b1;
    else if (roll < 55) enable[$urandom_range(NumPlanes-1)] ^= 1'b1;
    else if (roll < 70) begin
      up = '1;
      enable = '1;
    end
    if ($urandom_range(99) < 30) egress_high_i = NumPlanes'($urandom());
    else if ($urandom_range(99) < 30) egress_high_i = '0;
    change_planes(up, enable);
    drain(60);
  endtask

  // received port status updates from known and unknown peers
  task automatic epoch_peer();
    int peer = $urandom_range(NumTestPeers - 1);
    int roll = $urandom_range(99);
    if (roll < 70) begin
      rx_hdr_t h = '0;
      erth_t erth = '0;
      bit known = $urandom_range(99) < 85;
      erth.op = EpPortStatus;
      erth.port_mask = 8'($urandom_range((1 << NumPlanes) - 1));
      if ($urandom_range(99) < 40) erth.port_mask = 8'((1 << NumPlanes) - 1);
      erth.seq = peer_has_seq[peer] ? peer_last_seq[peer] + 16'($urandom_range(3)) - 16'd1 :
          16'($urandom());
      erth.ev = 16'($urandom());
      erth.ts = $urandom();
      h.opcode = OpEpReq;
      h.plane = PlaneIdxW'($urandom_range(NumPlanes - 1));
      h.ev = erth.ev;
      h.psn = PsnW'($urandom());
      h.src_mac = {$urandom(), 16'($urandom())};
      h.src_gid = known ? peer_gid[peer] : make_gid(100 + $urandom_range(50));
      h.ext[ExtHdrW-1-:ErthBytes*8] = erth;
      hdr_q.push_back(h);
    end else if (roll < 85) begin
      cfg_read(TblPeerMask, peer);
    end else if (roll < 93) begin
      write_peer(peer, 1, peer_gid[peer]);
    end else begin
      write_peer(peer, 0, '0);
      drain(40);
      write_peer(peer, 1, make_gid(peer));
    end
    drain(60);
  endtask

  // a full GID set refuses the fifth peer
  task automatic directed_gid_sets();
    logic [127:0] gids[PeerWays + 1];
    int found = 0;
    for (int tries = 0; tries < 100000 && found < PeerWays + 1; tries++) begin
      logic [127:0] gid = {32'hFE800000, 32'h0, $urandom(), $urandom()};
      if (peer_set(gid) == 0) gids[found++] = gid;
    end
    for (int i = 0; i <= PeerWays; i++) write_peer(NumTestPeers + i, 1, gids[i]);
    drain(40);
    for (int i = 0; i <= PeerWays; i++) cfg_read(TblPeerMask, NumTestPeers + i);
    write_peer(NumTestPeers, 0, '0);
    write_peer(NumTestPeers + PeerWays, 1, gids[PeerWays]);
    for (int i = 0; i <= PeerWays; i++) cfg_read(TblPeerMask, NumTestPeers + i);
    drain(40);
  endtask

  // fairness over a rotation, counted apart from the model's own rule
  task automatic directed_rotation();
    int prof = 1;
    int qp = test_qps[1];
    int used = 0;
    logic [NumPlanes-1:0] all = '1;
    egress_high_i = '0;
    change_planes(all, all);
    drain(60);
    for (int p = 0; p < PathsPerProfile; p++) cfg_write(TblPathState, qp * PathsPerProfile + p, '0);
    for (int p = 0; p < PathsPerProfile; p++) begin
      bit valid = p % 4 == 1;
      cfg_write(TblPathProfile, prof * PathsPerProfile + p, entry_row(valid, p % NumPlanes, p));
      used += valid;
    end
    cfg_write(TblPathProfile, ProfileSetBase + prof, settings_row(15, 4, 0));
    // let the walk of the last entry write end before the context changes
    drain(40);
    write_qpc(qp, prof, NumPeers + 1);
    drain(40);
    for (int p = 0; p < PathsPerProfile; p++) fair_count[p] = 0;
    count_fair = 1;
    for (int n = 0; n < used * 4; n++) begin
      tx_cmd_t c = random_cmd(qp);
      c.kind = CmdData;
      c.avoid_valid = 0;
      cmd_q.push_back(c);
    end
    drain(40);
    count_fair = 0;
    for (int p = 0; p < PathsPerProfile; p++)
      check(fair_count[p] == ((p % 4 == 1) ? 4 : 0), $sformatf(
            "path %0d picked %0d times in %0d commands", p, fair_count[p], used * 4));
  endtask

  // SKIP entry and expiry, and the all-SKIP rule with equal and different scores.
  // Marks never take a QP's last scored path, so SKIP states written with
  // different scores bring the QP to the all-SKIP rule.
  task automatic directed_skip();
    int prof = 5;
    int qp = test_qps[3];
    logic [NumPlanes-1:0] all = '1;
    change_planes(all, all);
    egress_high_i = '0;
    for (int p = 0; p < PathsPerProfile; p++)
      cfg_write(TblPathProfile, prof * PathsPerProfile + p, entry_row(p < 8, p % NumPlanes, 100 + p
                ));
    cfg_write(TblPathProfile, ProfileSetBase + prof, settings_row(2, 6, 0, 0, 8));
    drain(40);
    qp_evt_q.push_back('{qp: QpW'(qp), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
    drain(10);
    write_qpc(qp, prof, NumPeers + 1);
    drain(10);
    qp_evt_q.push_back('{qp: QpW'(qp), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
    drain(10);
    for (int round = 0; round < 400 && (round < 60 || skip_ranked == 0); round++) begin
      if ($urandom_range(99) < 50) begin
        repeat ($urandom_range(
            1, 6
        )) begin
          tx_cmd_t c = random_cmd(qp);
          c.kind = CmdData;
          c.avoid_valid = 0;
          cmd_q.push_back(c);
        end
      end else if ($urandom_range(99) < 80) begin
        repeat ($urandom_range(
            3, 10
        )) begin
          path_evt_t r;
          r.qp = QpW'(qp);
          r.path = PathW'($urandom_range(7));
          r.kind = $urandom_range(99) < 75 ? PathEvtEcn : PathEvtClean;
          r.weight = 8'($urandom_range(6));
          cc_q.push_back(r);
        end
      end else begin
        for (int p = 0; p < 8; p++)
        if (path_row[qp][p].state == PathGood)
          cfg_write(TblPathState, qp * PathsPerProfile + p, CfgRowW'({
                    2'(PathSkip), 2'b00, 4'($urandom_range(1, 6))}));
      end
      drain(10);
    end
    check(
        skip_ranked > 0 && skip_expired > 0, $sformatf(
        "SKIP cases not reached: %0d ranked all-SKIP picks, %0d expiries", skip_ranked, skip_expired
        ));
  endtask

  task automatic read_all_stats();
    for (int i = 0; i < NumTestQps; i++) cfg_read(TblStats, test_qps[i]);
    for (int i = 0; i < NumTestPeers; i++) cfg_read(TblPeerMask, i);
    drain(10);
  endtask

  task automatic read_totals();
    hold_hdr = 1;
    while (hdr_valid_i || cycle - last_hdr_fire < 60) @(posedge clk_i);
    settle_events();
    totals[TotProbeSent] = probes_seen;
    totals[TotPsSent] = ps_seen;
    cfg_read(TblStats, NumQp);
    while (cfg_q.size() != 0 || cfg_busy || cfg_req_valid_i || exp_rsp.size() != 0)
      @(posedge clk_i);
    hold_hdr = 0;
  endtask

  // replies settle every pending peer
  task automatic settle_peers();
    int guard = 0;
    bit any;
    do begin
      any = 0;
      for (int q = 0; q < NumPeers; q++) any |= peer_valid[q] && peer_pending[q];
      if (any) wait_cycles(50);
      guard++;
    end while (any && guard < 200 && local_mask != 0);
    check(!any || local_mask == 0, "peers still pending after 10000 cycles of replies");
    drain(100);
  endtask

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("epochs=%d", epochs));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("reset_epoch=%d", reset_epoch));
    verbose = $test$plusargs("verbose");
    unwritten_peer = $test$plusargs("unwritten_peer");
    reply_not_live = $test$plusargs("reply_not_live");
    glb = '0;
    glb.tick_cycles = 16'(TickCycles);
    glb.plane_enable = '1;
    for (int i = 0; i < NumTestQps; i++) begin
      test_qps[i] = i < NumTestQps / 2 ? i * 3 : NumQp - 1 - (i - NumTestQps / 2) * 17;
    end
    for (int qp = 0; qp < NumQp; qp++) left_bad_cycle[qp] = '{default: -100000};
    do_reset(0);
    configure();

    if (mode == "not_live") begin
      // a probe reply for a QP between QpReset and QpReady
      automatic int qp = test_qps[1];
      automatic int p = 0;
      automatic path_evt_t r = '0;
      automatic rx_hdr_t h = '0;
      automatic eeth_t answer = '0;
      while (!usable(qp, p)) p++;
      cfg_write(TblPathProfile, ProfileSetBase + qp_profile[qp], settings_row(8, 4, 1));
      drain(20);
      r.qp   = QpW'(qp);
      r.path = PathW'(p);
      r.kind = PathEvtTimeout;
      trk_q.push_back(r);
      drain(20);
      qp_evt_q.push_back('{qp: QpW'(qp), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
      drain(20);
      reply_not_live = 1;
      answer.op = EpPathProbe;
      h.opcode = OpEpReply;
      h.psn = PsnW'(qp * PathsPerProfile + p);
      h.ext[ExtHdrW-1-:EethBytes*8] = answer;
      hdr_q.push_back(h);
      drain(60);
      cfg_read(TblPathState, qp * PathsPerProfile + p);
      drain(20);
      read_totals();
      qp_evt_q.push_back('{qp: QpW'(qp), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
      drain(20);
    end else if (mode == "order") begin
      // QpReady, in the first cycle after reset, ahead of the first context write of a QP
      write_qpc(test_qps[2] + 1, 0, NumPeers + 1);
      drain(20);
      for (int n = 0; n < 8; n++) begin
        automatic tx_cmd_t c = random_cmd(test_qps[2] + 1);
        c.kind = CmdData;
        c.avoid_valid = 0;
        cmd_q.push_back(c);
      end
      drain(20);
    end else if (mode == "rotation") begin
      directed_rotation();
      directed_skip();
    end else if (mode == "peer") begin
      directed_gid_sets();
      for (int e = 0; e < epochs; e++) begin
        if (e % 3 == 0) epoch_plane();
        epoch_peer();
        if (e % 4 == 0) epoch_cmd(40);
      end
      settle_peers();
    end else begin
      for (int e = 0; e < epochs; e++) begin
        automatic int roll = $urandom_range(99);
        if (e == reset_epoch) begin
          // reset with commands and reports still queued and in flight
          pick_cmd_set(70);
          for (int n = 0; n < 60; n++)
          cmd_q.push_back(random_cmd(test_qps[$urandom_range(NumTestQps-1)]));
          for (int n = 0; n < 10; n++)
          trk_q.push_back(random_report(test_qps[$urandom_range(NumTestQps-1)], 1));
          wait_cycles($urandom_range(20, 80));
          do_reset(1);
          drain(20);
          configure();
          continue;
        end
        if (roll < 50) epoch_cmd($urandom_range(20, 120));
        else if (roll < 72) epoch_cfg();
        else if (roll < 84) epoch_plane();
        else epoch_peer();
        if (e % 10 == 9) read_all_stats();
      end
      directed_rotation();
    end
    read_all_stats();
    settle_peers();
    read_totals();
    check_gates_settled();
    $display("[%0d] %0d checks, %0d errors, %0d probes, %0d port status updates", cycle, checks,
             errors, probes_seen, ps_seen);
    $display("%0d current port status replies taken just before a local change", acked_late);
    if (errors == 0 && checks > 200) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    automatic longint limit = 3000000;
    void'($value$plusargs("max_cycles=%d", limit));
    wait (cycle >= limit);
    fail($sformatf("watchdog: test passed %0d cycles", limit));
    $display("TEST FAILED");
    $finish;
  end

endmodule
