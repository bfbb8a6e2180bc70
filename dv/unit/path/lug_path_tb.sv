`timescale 1ns / 1ps

module lug_path_tb;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tb_pkg::*;
  import lug_path_model_pkg::*;

  // table rows as the unit chapter gives them
  localparam int ProfileSetRow = NumPathProfiles * PathsPerProfile;
  localparam int UnitSetRow = ProfileSetRow + NumPathProfiles;
  localparam int TotCmd = 0;
  localparam int TotNoPath = 1;
  localparam int TotMarker = 2;
  localparam int TotSkip = 5;
  localparam int TotSkipRecover = 6;
  localparam int TotAssumedBad = 7;
  localparam int TotEvtDrop = 15;
  localparam int TickCycles = 4;
  localparam int CfgTimeout = 64;
  localparam int EvtGuard = 48;
  localparam int PeerSets = NumPeers / 2;
  localparam int PeerSetW = $clog2(PeerSets);

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TsW-1:0] now = '0;
  longint cycle = 0;
  always #1 clk = !clk;
  always @(posedge clk) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk));

  // dut ports
  glb_cfg_t glb;
  logic cfg_req_valid;
  logic cfg_req_ready;
  cfg_req_t cfg_req;
  logic cfg_rsp_valid;
  cfg_rsp_t cfg_rsp;
  logic qp_evt_valid;
  logic qp_evt_ready;
  qp_state_evt_t qp_evt;
  logic [NumPlanes-1:0] plane_up = '1;
  logic [NumPlanes-1:0] egress_high = '0;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  tx_cmd_t cmd = '0;
  logic fetch_valid;
  logic fetch_ready = 1'b0;
  tx_cmd_t fetch_cmd;
  logic trk_valid;
  logic trk_ready = 1'b0;
  tx_cmd_t trk_cmd;
  logic cc_valid;
  logic cc_ready = 1'b0;
  tx_cmd_t cc_cmd;
  logic gate_valid;
  logic gate_ready = 1'b0;
  gate_evt_t gate;
  logic ctrl_valid;
  logic ctrl_ready = 1'b0;
  ctrl_req_t ctrl;
  logic trk_evt_valid = 1'b0;
  logic trk_evt_ready;
  path_evt_t trk_evt = '0;
  logic cc_evt_valid = 1'b0;
  logic cc_evt_ready;
  path_evt_t cc_evt = '0;
  logic hdr_valid = 1'b0;
  logic hdr_ready;
  rx_hdr_t hdr = '0;
  logic evt_valid;
  logic evt_ready = 1'b0;
  evt_t evt;

  lug_path dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .now_i            (now),
      .glb_i            (glb),
      .cfg_req_valid_i  (cfg_req_valid),
      .cfg_req_ready_o  (cfg_req_ready),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_valid_o  (cfg_rsp_valid),
      .cfg_rsp_o        (cfg_rsp),
      .qp_evt_valid_i   (qp_evt_valid),
      .qp_evt_ready_o   (qp_evt_ready),
      .qp_evt_i         (qp_evt),
      .plane_up_i       (plane_up),
      .egress_high_i    (egress_high),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .fetch_cmd_valid_o(fetch_valid),
      .fetch_cmd_ready_i(fetch_ready),
      .fetch_cmd_o      (fetch_cmd),
      .trk_cmd_valid_o  (trk_valid),
      .trk_cmd_ready_i  (trk_ready),
      .trk_cmd_o        (trk_cmd),
      .cc_cmd_valid_o   (cc_valid),
      .cc_cmd_ready_i   (cc_ready),
      .cc_cmd_o         (cc_cmd),
      .gate_valid_o     (gate_valid),
      .gate_ready_i     (gate_ready),
      .gate_o           (gate),
      .ctrl_valid_o     (ctrl_valid),
      .ctrl_ready_i     (ctrl_ready),
      .ctrl_o           (ctrl),
      .trk_evt_valid_i  (trk_evt_valid),
      .trk_evt_ready_o  (trk_evt_ready),
      .trk_evt_i        (trk_evt),
      .cc_evt_valid_i   (cc_evt_valid),
      .cc_evt_ready_o   (cc_evt_ready),
      .cc_evt_i         (cc_evt),
      .hdr_valid_i      (hdr_valid),
      .hdr_ready_o      (hdr_ready),
      .hdr_i            (hdr),
      .evt_valid_o      (evt_valid),
      .evt_ready_i      (evt_ready),
      .evt_o            (evt)
  );

  // settings
  string test_name;
  lug_tb_rng rng;
  path_model m;
  int bp_ppm;
  int budget;
  int num_qps;
  int num_peers;
  int configured_qps;
  longint reset_at;

  // stimulus queues
  tx_cmd_t cmd_q[$];
  path_evt_t trk_q[$];
  path_evt_t cc_q[$];
  rx_hdr_t hdr_q[$];
  int hdr_qp_q[$];

  // expectations
  tx_cmd_t exp_fetch[$];
  tx_cmd_t exp_trk[$];
  tx_cmd_t exp_cc[$];
  bit exp_gate[NumQp][$];
  ctrl_req_t exp_reply[$];
  evt_t exp_evt[$];
  int inflight[NumQp];
  int queued[NumQp];
  int evt_busy[NumQp];
  longint guard_until[NumQp];
  bit gate_open[NumQp];
  bit [PsnW-1:0] next_psn[NumQp];
  int last_path[NumQp];
  longint changed_at[NumQp];
  // when a state write last took a path out of ASSUMED_BAD
  longint bad_written_at[NumQp][PathsPerProfile];
  longint global_changed_at = -1000;
  bit [NumPlanes-1:0] prev_local_mask;
  longint removed_at[NumPeers];

  // observations
  longint cmds_seen = 0;
  longint no_path_seen = 0;
  longint markers_seen = 0;
  longint gate_close_seen = 0;
  longint gate_open_seen = 0;
  longint probes_seen = 0;
  longint ps_seen = 0;
  longint replies_seen = 0;
  longint evts_seen = 0;
  int path_count[NumQp][PathsPerProfile];
  int pick_log[NumQp][$];
  int ps_count[NumPeers];
  bit [15:0] ps_last_seq[NumPeers];
  int ps_ack_ppm = 1_000_000;
  int probe_reply_ppm = 0;
  bit [15:0] last_probe_seq;
  bit probe_seq_valid = 0;
  int ps_drop_next[NumPeers];
  bit expect_plane_events = 1;
  bit hold_outputs = 0;
  bit hold_ctrl = 0;
  longint ps_last_at[NumPeers];
  // commands whose path the test checks itself, because a state event may
  // overtake them after their handshake
  bit race_mode = 0;
  bit race_reset_taken = 0;
  int race_taken_before = 0;
  int race_with_path = 0;
  int race_without_path = 0;

  // ---------------------------------------------------------------------
  // helpers

  function automatic bit [NumPlanes-1:0] all_planes();
    return '1;
  endfunction

  function automatic bit [PeerSetW-1:0] gid_set(bit [127:0] gid);
    bit [PeerSetW-1:0] fold = '0;
    for (int b = 0; b < 128; b++) fold[b%PeerSetW] ^= gid[b];
    return fold;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // configuration bus

  // requests and state events go through clocked drivers, so no task samples
  // an output right after a clock edge
  cfg_req_t cfg_reqs[$];
  cfg_rsp_t cfg_rsps[$];
  longint cfg_sent_at;
  qp_state_evt_t qp_reqs[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_req_valid <= 1'b0;
      qp_evt_valid  <= 1'b0;
    end else begin
      if (cfg_req_valid && cfg_req_ready) cfg_sent_at = cycle;
      if (!cfg_req_valid || cfg_req_ready) begin
        if (cfg_reqs.size() > 0) begin
          cfg_req <= cfg_reqs.pop_front();
          cfg_req_valid <= 1'b1;
        end else begin
          cfg_req_valid <= 1'b0;
        end
      end
      if (cfg_rsp_valid) cfg_rsps.push_back(cfg_rsp);
      if (!qp_evt_valid || qp_evt_ready) begin
        if (qp_reqs.size() > 0) begin
          qp_evt <= qp_reqs.pop_front();
          qp_evt_valid <= 1'b1;
        end else begin
          qp_evt_valid <= 1'b0;
        end
      end
    end
  end

  task automatic cfg_access(input bit write, input bit [CfgTableW-1:0] table_id, input int index,
                            input bit [CfgRowW-1:0] wdata, output bit err,
                            output bit [CfgRowW-1:0] rdata);
    cfg_req_t r;
    cfg_rsp_t a;
    int waited = 0;
    r = '0;
    r.unit = UnitPath;
    r.write = write;
    r.table_id = table_id;
    r.index = CfgIndexW'(index);
    r.wdata = wdata;
    cfg_rsps.delete();
    cfg_sent_at = -1;
    cfg_reqs.push_back(r);
    while (cfg_rsps.size() == 0) begin
      @(posedge clk);
      if (++waited > CfgTimeout + 16) begin
        fail($sformatf("cfg table %0h index %0d: no answer", table_id, index));
        err   = 1;
        rdata = '0;
        return;
      end
    end
    if (cycle - cfg_sent_at > CfgTimeout) begin
      fail(
          $sformatf(
          "cfg table %0h index %0d: answered after %0d cycles", table_id, index, cycle - cfg_sent_at
          ));
    end
    a = cfg_rsps.pop_front();
    err = a.err;
    rdata = a.rdata;
  endtask

  task automatic cfg_write(input bit [CfgTableW-1:0] table_id, input int index,
                           input bit [CfgRowW-1:0] wdata, input bit expect_err = 0);
    bit err;
    bit [CfgRowW-1:0] rdata;
    cfg_access(1, table_id, index, wdata, err, rdata);
    if (err != expect_err) begin
      fail($sformatf(
           "cfg write table %0h index %0d: err %0b, expected %0b", table_id, index, err, expect_err
           ));
    end
  endtask

  task automatic cfg_read(input bit [CfgTableW-1:0] table_id, input int index,
                          output bit [CfgRowW-1:0] rdata, input bit expect_err = 0);
    bit err;
    cfg_access(0, table_id, index, '0, err, rdata);
    if (err != expect_err) begin
      fail($sformatf(
           "cfg read table %0h index %0d: err %0b, expected %0b", table_id, index, err, expect_err
           ));
    end
  endtask

  task automatic set_entry(int prof, int e, bit valid, int plane, bit [15:0] ev);
    bit [CfgRowW-1:0] row = '0;
    row[0] = valid;
    row[9:8] = 2'(plane);
    row[31:16] = ev;
    m.pvalid[prof][e] = valid;
    m.pplane[prof][e] = plane;
    m.pev[prof][e] = ev;
    expect_walk();
    cfg_write(TblPathProfile, prof * PathsPerProfile + e, row);
  endtask

  task automatic set_profile_settings(int prof, int limit, int skip, int loss, int min_good = 2,
                                      int decay = 8);
    bit [CfgRowW-1:0] row = '0;
    row[3:0]   = 4'(limit);
    row[11:8]  = 4'(skip);
    row[17:16] = 2'(loss);
    row[27:24] = 4'(min_good);
    row[31:28] = 4'(decay);
    cfg_write(TblPathProfile, ProfileSetRow + prof, row);
    m.score_limit[prof] = limit;
    m.skip_rot[prof] = skip;
    m.loss_limit[prof] = loss;
    m.min_good[prof] = min_good;
    m.decay_sacks[prof] = decay;
  endtask

  task automatic set_unit_settings(int probe_ticks, int ps_ticks);
    bit [CfgRowW-1:0] row = '0;
    row[15:0]  = 16'(probe_ticks);
    row[31:16] = 16'(ps_ticks);
    cfg_write(TblPathProfile, UnitSetRow, row);
  endtask

  // a profile of n entries spread over the planes in plane_set
  task automatic make_profile(int prof, int n, bit [NumPlanes-1:0] plane_set);
    int planes[$];
    for (int k = 0; k < NumPlanes; k++) if (plane_set[k]) planes.push_back(k);
    for (int e = 0; e < PathsPerProfile; e++) begin
      if (e < n) set_entry(prof, e, 1, planes[e%planes.size()], 16'(16'h1000 + prof * 64 + e));
      else set_entry(prof, e, 0, 0, '0);
    end
  endtask

  task automatic set_peer(int r, bit valid, bit [127:0] gid, bit expect_err = 0);
    bit [CfgRowW-1:0] row = '0;
    row[0] = valid;
    row[159:32] = gid;
    if (!valid) removed_at[r] = cycle;
    if (!expect_err) begin
      m.peer_valid[r] = valid;
      m.peer_gid[r] = gid;
      m.peer_mask[r] = '1;
      m.peer_seq_valid[r] = 0;
      expect_walk();
    end
    cfg_write(TblPeerGid, r, row, expect_err);
    if (!valid) removed_at[r] = cycle;
  endtask

  task automatic qp_state(int q, qp_state_e s);
    qp_state_evt_t e;
    e.qp = QpW'(q);
    e.state = s;
    e.code = ErrNone;
    qp_reqs.push_back(e);
    while (qp_reqs.size() > 0 || qp_evt_valid) @(posedge clk);
    if (s == QpReady) begin
      m.qp_ready(q);
      gate_open[q] = 1;
      next_psn[q]  = '0;
      last_path[q] = 0;
    end else if (s == QpReset) begin
      m.live[q] = 0;
    end
  endtask

  task automatic setup_qp(int q, int prof, int peer);
    qpc_t ctx = '0;
    ctx.path_profile = 5'(prof);
    ctx.peer = 16'(peer);
    cfg_write(TblQpc, q, CfgRowW'(ctx));
    m.profile[q] = prof;
    m.known[q] = 1;
    m.peer[q] = peer;
    qp_state(q, QpReady);
    wait_cycles(8);
  endtask

  task automatic write_state(int q, int e, path_state_e s, int l = 0, int sc = 0);
    bit [CfgRowW-1:0] row = '0;
    while (!qp_idle(q) || !qp_free(q)) @(posedge clk);
    changed_at[q] = cycle;
    row[7:6] = 2'(s);
    row[5:4] = 2'(l);
    row[3:0] = 4'(sc);
    // the model moves first, because the gate may open before the answer
    if (m.st[q][e] == PathAssumedBad) bad_written_at[q][e] = cycle;
    if (m.state_write(q, e, s, l, sc)) exp_gate[q].push_back(1);
    cfg_write(TblPathState, q * PathsPerProfile + e, row);
    changed_at[q] = cycle;
  endtask

  // ---------------------------------------------------------------------
  // stimulus

  function automatic tx_cmd_t make_cmd(int q, cmd_kind_e kind, bit avoid_valid = 0, int avoid = 0);
    tx_cmd_t c;
    c = '0;
    c.kind = kind;
    c.qp = QpW'(q);
    c.psn = next_psn[q];
    c.last_psn = next_psn[q] + 24'd7;
    c.first = rng.chance(200_000);
    c.last = rng.chance(200_000);
    c.imm_data = rng.next();
    c.msg = MsgW'(rng.next());
    c.offset = rng.next();
    c.local_addr = {rng.next()};
    c.remote_va = rng.next();
    c.rkey = rng.next();
    c.len = PktLenW'(rng.between(1, 4096));
    c.attempt = (kind == CmdRtx) ? 4'(rng.between(1, 7)) : '0;
    c.ift = IftW'(rng.next());
    c.gen = IftGenW'(rng.next());
    c.ts = rng.next();
    c.avoid_valid = avoid_valid;
    c.avoid_path = PathW'(avoid);
    // fields the path manager fills arrive as noise
    c.path = PathW'(rng.next());
    c.ev = EvW'(rng.next());
    c.plane = PlaneIdxW'(rng.next());
    if (kind == CmdData) next_psn[q] = next_psn[q] + 1'b1;
    return c;
  endfunction

  function automatic bit qp_free(int q);
    return evt_busy[q] == 0 && cycle >= guard_until[q];
  endfunction

  function automatic bit qp_idle(int q);
    return inflight[q] == 0 && queued[q] == 0;
  endfunction

  task automatic send_cmd(int q, cmd_kind_e kind, bit avoid_valid = 0, int avoid = 0);
    while (!qp_free(q)) @(posedge clk);
    cmd_q.push_back(make_cmd(q, kind, avoid_valid, avoid));
    queued[q]++;
  endtask

  task automatic send_evt(int q, int e, path_evt_kind_e kind, bit [7:0] weight, bit from_trk);
    path_evt_t v;
    while (!qp_idle(q) || !qp_free(q)) @(posedge clk);
    v = '{qp: QpW'(q), path: PathW'(e), kind: kind, weight: weight};
    evt_busy[q]++;
    if (from_trk) trk_q.push_back(v);
    else cc_q.push_back(v);
  endtask

  function automatic rx_hdr_t ep_frame(bit [7:0] opcode, ep_op_e op, bit [7:0] mask, bit [15:0] seq,
                                       bit [15:0] ev, bit [PsnW-1:0] psn, int plane,
                                       bit [127:0] gid);
    rx_hdr_t h;
    erth_t   req;
    eeth_t   rsp;
    h = '0;
    h.plane = PlaneIdxW'(plane);
    h.dclass = ClassCtrl;
    h.opcode = opcode;
    h.psn = psn;
    h.ev = ev;
    h.src_mac = {16'h0200, rng.next()};
    h.src_gid = gid;
    h.src_qpn = EndpointQpn;
    h.arrival_ts = now;
    if (opcode == OpEpReq) begin
      req = '0;
      req.op = op;
      req.port_mask = mask;
      req.seq = seq;
      req.ev = ev;
      req.ts = rng.next();
      h.ext = {req, {(ExtHdrW - ErthBytes * 8) {1'b0}}};
    end else begin
      rsp = '0;
      rsp.op = op;
      rsp.seq = seq;
      rsp.ev = ev;
      rsp.port_mask = mask;
      h.ext = {rsp, {(ExtHdrW - EethBytes * 8) {1'b0}}};
    end
    return h;
  endfunction

  // the reply expected for a received port status update
  function automatic ctrl_req_t ep_reply(rx_hdr_t h);
    ctrl_req_t c;
    erth_t req;
    eeth_t rsp;
    req = erth_t'(h.ext[ExtHdrW-1-:ErthBytes*8]);
    c = '0;
    c.kind = CtrlEpReply;
    c.plane = h.plane;
    c.ev = h.ev;
    c.psn = h.psn;
    c.swap = 1'b1;
    c.dst_mac = h.src_mac;
    c.dst_gid = h.src_gid;
    c.dst_qpn = EndpointQpn;
    rsp = '0;
    rsp.op = EpPortStatus;
    rsp.seq = req.seq;
    rsp.ev = req.ev;
    rsp.port_mask = 8'(m.local_mask);
    rsp.ts = req.ts;
    c.ext = {rsp, {(ExtHdrW - EethBytes * 8) {1'b0}}};
    return c;
  endfunction

  // a port status update from peer r
  task automatic peer_update(int r, bit [NumPlanes-1:0] mask, bit [15:0] seq, bit [127:0] gid = '0,
                             bit known = 1);
    rx_hdr_t h;
    bit changed;
    evt_t e;
    global_changed_at = cycle;
    h = ep_frame(
        OpEpReq,
        EpPortStatus,
        8'(mask),
        seq,
        16'(rng.next()),
        PsnW'(rng.next()),
        rng.below(
            NumPlanes
        ),
        known ? m.peer_gid[r] : gid
    );
    exp_reply.push_back(ep_reply(h));
    if (!known) begin
      e = '{code: EvtPeerMiss, info: 12'(h.plane), index: gid[15:0]};
      exp_evt.push_back(e);
    end else if (m.peer_update(r, mask, seq, changed) && changed) begin
      e = '{code: EvtPortStatus, info: 12'(mask), index: 16'(r)};
      exp_evt.push_back(e);
      expect_walk();
    end
    hdr_q.push_back(h);
    hdr_qp_q.push_back(-1);
  endtask

  // ---------------------------------------------------------------------
  // drivers

  tx_cmd_t cmd_cur;
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) accept_cmd(cmd_cur);
      if (!cmd_valid || cmd_ready) begin
        if (cmd_q.size() > 0 && rng.chance(850_000)) begin
          cmd_cur = cmd_q.pop_front();
          cmd <= cmd_cur;
          cmd_valid <= 1'b1;
        end else begin
          cmd_valid <= 1'b0;
        end
      end
    end
  end

  function automatic void accept_cmd(tx_cmd_t c);
    pick_t p;
    tx_cmd_t x;
    int q = c.qp;
    x = c;
    if (race_mode) begin
      if (!race_reset_taken && c.kind == CmdData) race_taken_before++;
    end else if (c.kind == CmdData || c.kind == CmdRtx) begin
      p = m.select(c);
      x.no_path = p.no_path;
      x.path = p.no_path ? '0 : PathW'(p.path);
      x.plane = p.no_path ? '0 : PlaneIdxW'(p.plane);
      x.ev = p.no_path ? '0 : p.ev;
      if (p.gate_push) exp_gate[q].push_back(p.gate_open);
    end
    exp_fetch.push_back(x);
    exp_trk.push_back(x);
    exp_cc.push_back(x);
    inflight[q]++;
    queued[q]--;
  endfunction

  path_evt_t trk_cur;
  path_evt_t cc_cur;
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_evt_valid <= 1'b0;
      cc_evt_valid  <= 1'b0;
    end else begin
      if (trk_evt_valid && trk_evt_ready) accept_evt(trk_cur);
      if (cc_evt_valid && cc_evt_ready) accept_evt(cc_cur);
      if (!trk_evt_valid || trk_evt_ready) begin
        if (trk_q.size() > 0 && rng.chance(700_000)) begin
          trk_cur = trk_q.pop_front();
          trk_evt <= trk_cur;
          trk_evt_valid <= 1'b1;
        end else begin
          trk_evt_valid <= 1'b0;
        end
      end
      if (!cc_evt_valid || cc_evt_ready) begin
        if (cc_q.size() > 0 && rng.chance(700_000)) begin
          cc_cur = cc_q.pop_front();
          cc_evt <= cc_cur;
          cc_evt_valid <= 1'b1;
        end else begin
          cc_evt_valid <= 1'b0;
        end
      end
    end
  end

  function automatic void accept_evt(path_evt_t v);
    int   q = v.qp;
    evt_t e;
    if (m.path_event(q, v.path, v.kind, v.weight)) begin
      e = '{code: EvtPathBad, info: 12'(v.path), index: 16'(q)};
      exp_evt.push_back(e);
    end
    evt_busy[q]--;
    guard_until[q] = cycle + EvtGuard;
    changed_at[q]  = cycle;
    evts_seen++;
  endfunction

  rx_hdr_t hdr_cur;
  int hdr_cur_qp;
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
    end else begin
      if (hdr_valid && hdr_ready && hdr_cur_qp >= 0) begin
        evt_busy[hdr_cur_qp]--;
        guard_until[hdr_cur_qp] = cycle + EvtGuard;
        changed_at[hdr_cur_qp]  = cycle;
      end
      if (!hdr_valid || hdr_ready) begin
        if (hdr_q.size() > 0 && rng.chance(700_000)) begin
          hdr_cur = hdr_q.pop_front();
          hdr_cur_qp = hdr_qp_q.pop_front();
          hdr <= hdr_cur;
          hdr_valid <= 1'b1;
        end else begin
          hdr_valid <= 1'b0;
        end
      end
    end
  end

  // output readiness
  always @(posedge clk) begin
    fetch_ready <= !hold_outputs && rng.chance(1_000_000 - bp_ppm);
    trk_ready   <= !hold_outputs && rng.chance(1_000_000 - bp_ppm);
    cc_ready    <= !hold_outputs && rng.chance(1_000_000 - bp_ppm);
    gate_ready  <= rng.chance(1_000_000 - bp_ppm);
    ctrl_ready  <= !hold_ctrl && rng.chance(1_000_000 - bp_ppm);
    evt_ready   <= rng.chance(1_000_000 - bp_ppm / 4);
  end

  // ---------------------------------------------------------------------
  // monitors

  function automatic void check_cmd(string who, tx_cmd_t got, ref tx_cmd_t exp[$]);
    tx_cmd_t want;
    if (exp.size() == 0) begin
      fail($sformatf("%s: unexpected command for QP %0d", who, got.qp));
      return;
    end
    want = exp.pop_front();
    if (race_mode && (got.kind == CmdData || got.kind == CmdRtx)) begin
      want.path = got.path;
      want.plane = got.plane;
      want.ev = got.ev;
      want.no_path = got.no_path;
    end
    if (got !== want) begin
      fail($sformatf(
           "%s: QP %0d PSN %0d kind %0d: got path %0d plane %0d ev %h no_path %0b, expected path %0d plane %0d ev %h no_path %0b%s",
           who,
           got.qp,
           got.psn,
           got.kind,
           got.path,
           got.plane,
           got.ev,
           got.no_path,
           want.path,
           want.plane,
           want.ev,
           want.no_path,
           (got.psn != want.psn) ? " (other fields differ)" : ""
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (fetch_valid && fetch_ready) begin
        automatic int q = fetch_cmd.qp;
        check_cmd("fetch", fetch_cmd, exp_fetch);
        inflight[q]--;
        if (race_mode) race_output(fetch_cmd);
        if (fetch_cmd.kind == CmdErr || fetch_cmd.kind == CmdRelease) markers_seen++;
        else if (fetch_cmd.no_path) no_path_seen++;
        else begin
          cmds_seen++;
          path_count[q][fetch_cmd.path]++;
          last_path[q] = fetch_cmd.path;
          pick_log[q].push_back(int'(fetch_cmd.path));
        end
      end
      if (trk_valid && trk_ready) check_cmd("tracker", trk_cmd, exp_trk);
      if (cc_valid && cc_ready) check_cmd("congestion", cc_cmd, exp_cc);
    end
  end

  // Commands of one QP leave in order, so those that found the QP live come
  // first, and the rest leave without a path and with the path fields zero.
  function automatic void race_output(tx_cmd_t c);
    int q = c.qp;
    if (c.kind != CmdData) return;
    if (!c.no_path) begin
      if (race_without_path > 0) fail("a command took a path after one of its QP had none");
      if (!m.pvalid[m.profile[q]][c.path] || c.plane != PlaneIdxW'(m.pplane[m.profile[q]][c.path]))
        fail($sformatf("QP %0d PSN %0d: path %0d plane %0d outside its profile", q, c.psn, c.path, c.plane));
      m.sel[q][c.plane]++;
      race_with_path++;
    end else begin
      if (c.path != '0 || c.plane != '0 || c.ev != '0)
        fail($sformatf("QP %0d PSN %0d: path fields set without a path", q, c.psn));
      race_without_path++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && gate_valid && gate_ready) begin
      automatic int q = gate.qp;
      if (gate.gate != GatePath) fail("gate event on a gate other than the path gate");
      if (exp_gate[q].size() == 0) begin
        fail($sformatf("unexpected gate event QP %0d open %0b", q, gate.open));
      end else begin
        automatic bit want = exp_gate[q].pop_front();
        if (gate.open != want) begin
          fail($sformatf("gate event QP %0d open %0b, expected %0b", q, gate.open, want));
        end
      end
      gate_open[q] = gate.open;
      if (gate.open) gate_open_seen++;
      else gate_close_seen++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && evt_valid && evt_ready) begin
      automatic int found = -1;
      foreach (exp_evt[i]) begin
        if (found < 0 && exp_evt[i] == evt) found = i;
      end
      if (found < 0) begin
        fail($sformatf(
             "unexpected controller event code %0d info %h index %0d", evt.code, evt.info, evt.index
             ));
      end else begin
        exp_evt.delete(found);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctrl_valid && ctrl_ready) check_ctrl(ctrl);
  end

  function automatic void check_ctrl(ctrl_req_t c);
    erth_t req;
    req = erth_t'(c.ext[ExtHdrW-1-:ErthBytes*8]);
    if (c.kind == CtrlEpReply) begin
      ctrl_req_t want;
      eeth_t got_eeth;
      replies_seen++;
      if (exp_reply.size() == 0) begin
        fail("unexpected endpoint reply");
        return;
      end
      want = exp_reply.pop_front();
      got_eeth = eeth_t'(c.ext[ExtHdrW-1-:EethBytes*8]);
      // service time is checked for range, the rest exactly
      if (got_eeth.service_time > 200)
        fail($sformatf("reply service time %0d", got_eeth.service_time));
      got_eeth.service_time = '0;
      c.ext = {got_eeth, {(ExtHdrW - EethBytes * 8) {1'b0}}};
      if (c !== want) fail("endpoint reply fields differ from the request's swapped addressing");
    end else if (c.kind == CtrlEpReq && req.op == EpPathProbe) begin
      check_probe(c, req);
    end else if (c.kind == CtrlEpReq && req.op == EpPortStatus) begin
      check_ps(c, req);
    end else begin
      fail($sformatf("unexpected control request kind %0d", c.kind));
    end
  endfunction

  function automatic void check_probe(ctrl_req_t c, erth_t req);
    int q = c.psn[PsnW-1:PathW];
    int e = c.psn[PathW-1:0];
    probe_t want;
    bit racing;
    probes_seen++;
    if (probe_seq_valid && req.seq != last_probe_seq + 16'd1)
      fail("probe sequence not consecutive");
    last_probe_seq  = req.seq;
    probe_seq_valid = 1;
    if (q >= NumQp) begin
      fail("probe request ID out of range");
      return;
    end
    racing = cycle - changed_at[q] < EvtGuard || cycle - global_changed_at < 4 * EvtGuard;
    want   = m.next_probe(q);
    if (!want.found) begin
      if (!racing) fail($sformatf("probe for QP %0d path %0d, which has no path to probe", q, e));
      return;
    end
    if (racing) begin
      // a probe built before a state write took its path out of ASSUMED_BAD
      if (m.st[q][e] != PathAssumedBad && m.st[q][e] != PathGood &&
          cycle - bad_written_at[q][e] >= EvtGuard)
        fail("probe of a path never bad");
      m.probe_ptr[q] = (e + 1) % PathsPerProfile;
      want.path = e;
      want.plane = m.pplane[m.profile[q]][e];
      want.ev = m.pev[m.profile[q]][e];
    end
    if (e != want.path || c.plane != want.plane || c.ev != want.ev || req.ev != want.ev ||
        !c.to_peer || c.peer != PeerW'(want.peer) || c.dst_qpn != EndpointQpn ||
        (req.port_mask != 8'(m.local_mask) &&
         !(racing && req.port_mask == 8'(prev_local_mask)))) begin
      fail($sformatf(
           "probe QP %0d: path %0d plane %0d ev %h peer %0d, expected path %0d plane %0d ev %h peer %0d",
           q,
           e,
           c.plane,
           c.ev,
           c.peer,
           want.path,
           want.plane,
           want.ev,
           want.peer
           ));
    end
    if (rng.chance(probe_reply_ppm) && qp_free(q) && qp_idle(q)) begin
      probe_answer(q, e, c, req);
    end
  endfunction

  function automatic void probe_answer(int q, int e, ctrl_req_t c, erth_t req);
    rx_hdr_t h;
    bit restored;
    evt_t v;
    h = ep_frame(OpEpReply, EpPathProbe, '0, req.seq, req.ev, c.psn, c.plane, '0);
    if (m.probe_reply(q, e, restored)) exp_gate[q].push_back(1);
    if (restored) begin
      v = '{code: EvtPathGood, info: 12'(e), index: 16'(q)};
      exp_evt.push_back(v);
    end
    evt_busy[q]++;
    changed_at[q] = cycle;
    hdr_q.push_back(h);
    hdr_qp_q.push_back(q);
  endfunction

  function automatic void check_ps(ctrl_req_t c, erth_t req);
    int r = c.psn;
    bit [NumPlanes-1:0] shared;
    int want_plane;
    ps_seen++;
    if (r < NumPeers && !m.peer_valid[r] && cycle - removed_at[r] < 200) return;
    if (r >= NumPeers || !m.peer_valid[r]) begin
      fail($sformatf("port status update to peer %0d, which is not valid", r));
      return;
    end
    shared = m.local_mask & m.peer_mask[r];
    if (shared == '0) shared = m.local_mask;
    want_plane = -1;
    for (int k = NumPlanes - 1; k >= 0; k--) if (shared[k]) want_plane = k;
    // a frame built just before a mask change carries the earlier choice
    if (cycle - global_changed_at < 4 * EvtGuard && c.plane != PlaneIdxW'(want_plane) &&
        (m.local_mask[c.plane] || prev_local_mask[c.plane])) begin
      want_plane = c.plane;
    end
    // and the earlier sequence and mask
    if (!c.to_peer || c.peer != PeerW'(r) || c.plane != PlaneIdxW'(want_plane) ||
        c.dst_qpn != EndpointQpn ||
        ((req.seq != m.local_seq || req.port_mask != 8'(m.local_mask)) &&
         !(cycle - global_changed_at < 4 * EvtGuard && req.seq == m.local_seq - 16'd1 &&
           req.port_mask == 8'(prev_local_mask)))) begin
      fail($sformatf(
           "port status to peer %0d: plane %0d seq %0d mask %b, expected plane %0d seq %0d mask %b",
           r,
           c.plane,
           req.seq,
           req.port_mask,
           want_plane,
           m.local_seq,
           m.local_mask
           ));
    end
    ps_count[r]++;
    ps_last_seq[r] = req.seq;
    ps_last_at[r] = cycle;
    if (ps_drop_next[r] > 0) begin
      ps_drop_next[r]--;
    end else if (rng.chance(ps_ack_ppm)) begin
      hdr_q.push_back(ep_frame(
                      OpEpReply, EpPortStatus, '0, req.seq, '0, c.psn, c.plane, m.peer_gid[r]));
      hdr_qp_q.push_back(-1);
    end
  endfunction

  // nothing moves while the block is in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (cfg_req_ready || qp_evt_ready || cmd_ready || trk_evt_ready || cc_evt_ready ||
          hdr_ready || fetch_valid || trk_valid || cc_valid || gate_valid || ctrl_valid ||
          evt_valid || cfg_rsp_valid) begin
        fail("a ready or valid output is high in reset");
      end
    end
  end

  // ---------------------------------------------------------------------
  // sequencing

  task automatic quiesce();
    int waited = 0;
    while (cmd_q.size() > 0 || trk_q.size() > 0 || cc_q.size() > 0 || hdr_q.size() > 0 ||
           cmd_valid || trk_evt_valid || cc_evt_valid || hdr_valid || exp_fetch.size() > 0 ||
           exp_trk.size() > 0 || exp_cc.size() > 0 || exp_reply.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20_000) begin
        fail("pipeline did not drain");
        return;
      end
    end
    wait_cycles(EvtGuard);
  endtask

  task automatic expect_gates_drained(string what);
    wait_cycles(64);
    for (int q = 0; q < NumQp; q++) begin
      if (exp_gate[q].size() != 0) begin
        fail($sformatf("%s: QP %0d still expects %0d gate events", what, q, exp_gate[q].size()));
        exp_gate[q].delete();
      end
    end
  endtask

  task automatic expect_events_drained(string what);
    wait_cycles(32);
    foreach (exp_evt[i]) begin
      fail($sformatf(
           "%s: controller event code %0d index %0d never seen",
           what,
           exp_evt[i].code,
           exp_evt[i].index
           ));
    end
    exp_evt.delete();
  endtask

  // reopen every closed QP that the model finds selectable after a change
  function automatic void expect_walk();
    for (int q = 0; q < NumQp; q++) begin
      if (m.live[q] && m.closed[q] && m.selectable(q)) begin
        m.closed[q] = 0;
        exp_gate[q].push_back(1);
      end
    end
  endfunction

  task automatic set_planes(bit [NumPlanes-1:0] up);
    bit [NumPlanes-1:0] old = m.local_mask;
    evt_t e;
    plane_up <= up;
    prev_local_mask = m.local_mask;
    m.local_mask = up;
    global_changed_at = cycle;
    if (up != old) begin
      m.local_seq++;
      for (int k = 0; k < NumPlanes; k++) begin
        if (old[k] && !up[k]) begin
          e = '{code: EvtPlaneDown, info: 12'(up), index: 16'(k)};
          if (expect_plane_events) exp_evt.push_back(e);
        end else if (!old[k] && up[k]) begin
          e = '{code: EvtPlaneUp, info: 12'(up), index: 16'(k)};
          if (expect_plane_events) exp_evt.push_back(e);
        end
      end
    end
    if ((up & ~old) != '0) expect_walk();
    wait_cycles(8);
  endtask

  task automatic check_stats(int q);
    bit [CfgRowW-1:0] row;
    cfg_read(TblStats, q, row);
    for (int k = 0; k < NumPlanes; k++) begin
      if (row[32*k+:32] != 32'(m.sel[q][k])) begin
        fail($sformatf(
             "QP %0d selections on plane %0d: %0d, expected %0d", q, k, row[32*k+:32], m.sel[q][k]
             ));
      end
    end
    for (int s = 0; s < 4; s++) begin
      if (row[32*(4+s)+:32] != 32'(m.state_count(q, path_state_e'(s)))) begin
        fail($sformatf(
             "QP %0d paths in state %0d: %0d, expected %0d",
             q,
             s,
             row[32*(4+s)+:32],
             m.state_count(
                 q, path_state_e'(s)
             )
             ));
      end
    end
  endtask

  task automatic check_states(int q);
    bit [CfgRowW-1:0] row;
    for (int e = 0; e < PathsPerProfile; e++) begin
      cfg_read(TblPathState, q * PathsPerProfile + e, row);
      if (row[7:6] != 2'(m.st[q][e]) || row[5:4] != 2'(m.loss[q][e]) ||
          row[3:0] != 4'(m.score[q][e])) begin
        fail($sformatf(
             "QP %0d path %0d: state %0d loss %0d score %0d, expected %0d %0d %0d",
             q,
             e,
             row[7:6],
             row[5:4],
             row[3:0],
             m.st[q][e],
             m.loss[q][e],
             m.score[q][e]
             ));
      end
    end
  endtask

  task automatic check_totals();
    bit [CfgRowW-1:0] row;
    cfg_read(TblStats, NumQp, row);
    if (row[32*TotCmd+:32] != 32'(cmds_seen)) fail("total of commands with a path differs");
    if (row[32*TotNoPath+:32] != 32'(no_path_seen))
      fail("total of commands without a path differs");
    if (row[32*TotMarker+:32] != 32'(markers_seen)) fail("total of markers differs");
    if (row[32*TotSkip+:32] != 32'(m.skips)) fail("total of SKIP entries differs");
    if (row[32*TotSkipRecover+:32] != 32'(m.recoveries)) fail("total of SKIP recoveries differs");
    if (row[32*TotAssumedBad+:32] != 32'(m.bads)) fail("total of ASSUMED_BAD entries differs");
    if (row[32*TotEvtDrop+:32] != 0) fail("controller events were dropped");
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    cfg_reqs.delete();
    cfg_rsps.delete();
    qp_reqs.delete();
    wait_cycles(5);
    cmd_q.delete();
    trk_q.delete();
    cc_q.delete();
    hdr_q.delete();
    hdr_qp_q.delete();
    exp_fetch.delete();
    exp_trk.delete();
    exp_cc.delete();
    exp_reply.delete();
    exp_evt.delete();
    for (int q = 0; q < NumQp; q++) begin
      exp_gate[q].delete();
      inflight[q] = 0;
      queued[q] = 0;
      evt_busy[q] = 0;
      guard_until[q] = 0;
      changed_at[q] = -1000;
      gate_open[q] = 0;
      want_evt[q] = 0;
    end
    for (int r = 0; r < NumPeers; r++) begin
      ps_count[r] = 0;
      ps_drop_next[r] = 0;
      removed_at[r] = -1000;
      ps_last_at[r] = -1000;
    end
    cmds_seen = 0;
    no_path_seen = 0;
    markers_seen = 0;
    probe_seq_valid = 0;
    m.reset();
    @(negedge clk);
    rst_n <= 1'b1;
    // the block leaves reset with every plane coming up
    m.local_mask  = plane_up & glb.plane_enable;
    m.egress_high = egress_high;
    m.local_seq   = 16'd1;
    for (int k = 0; k < NumPlanes; k++) begin
      if (m.local_mask[k]) begin
        evt_t e = '{code: EvtPlaneUp, info: 12'(m.local_mask), index: 16'(k)};
        exp_evt.push_back(e);
      end
    end
  endtask

  // base configuration: settings, profiles, peers and QPs
  task automatic configure(int qps, int peers);
    set_unit_settings(8, 6);
    for (int p = 0; p < 4; p++) set_profile_settings(p, 6, 3, 2);
    make_profile(0, 16, all_planes());
    make_profile(1, 5, all_planes());
    make_profile(2, 8, 1);
    make_profile(3, 64, all_planes());
    for (int r = 0; r < peers; r++) begin
      set_peer(r, 1, {32'hfe80_0000, 32'h0, 32'(r * 77 + 5), 32'(rng.next())});
    end
    for (int q = 0; q < qps; q++) setup_qp(q, q % 4, q % (peers + 1));
    configured_qps = qps;
  endtask

  // ---------------------------------------------------------------------
  // tests

  bit want_evt[NumQp];

  task automatic random_event(int q);
    int e = rng.below(8);
    case (rng.below(
        9
    ))
      0, 1, 2: send_evt(q, e, PathEvtEcn, 8'(rng.next()), 0);
      3: send_evt(q, e, PathEvtTrim, 8'd1, 1);
      4: send_evt(q, e, PathEvtClean, 8'(rng.next()), 0);
      8: send_evt(q, e, PathEvtTrim, 8'(rng.between(2, 5)), 1);
      5, 6: send_evt(q, e, PathEvtTimeout, 8'd1, 1);
      default: send_evt(q, e, PathEvtAcked, 8'd1, 1);
    endcase
  endtask

  // a QP picked for an event takes no new command until it has drained
  task automatic random_traffic(int count);
    int sent = 0;
    int roll;
    int q;
    while (sent < count) begin
      for (int i = 0; i < num_qps; i++) begin
        if (want_evt[i] && qp_idle(i) && qp_free(i)) begin
          random_event(i);
          want_evt[i] = 0;
        end
      end
      q = rng.below(num_qps);
      roll = rng.below(100);
      if (roll < 75) begin
        if (!qp_free(q) || want_evt[q]) begin
          @(posedge clk);
          continue;
        end
        if (gate_open[q] && rng.chance(900_000)) begin
          send_cmd(q, CmdData);
        end else if (rng.chance(500_000)) begin
          send_cmd(q, CmdRtx, rng.chance(700_000), last_path[q]);
        end else begin
          send_cmd(q, rng.chance(500_000) ? CmdErr : CmdRelease);
        end
        sent++;
        if (rng.chance(300_000)) @(posedge clk);
      end else if (roll < 95) begin
        want_evt[q] = 1;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // each kind of change once in the first rounds, then at random
  task automatic quiet_changes(int kind = -1);
    int q;
    int e;
    quiesce();
    case ((kind < 0) ? int'(rng.below(
        5
    )) : kind)
      0: begin
        egress_high <= NumPlanes'(rng.next());
        m.egress_high = egress_high;
        wait_cycles(2);
        m.egress_high = egress_high;
      end
      1: begin
        q = rng.below(num_qps);
        e = rng.below(16);
        write_state(q, e, rng.chance(500_000) ? PathDenied : PathGood);
      end
      2: begin
        bit [NumPlanes-1:0] up = NumPlanes'(rng.next()) | NumPlanes'(1);
        set_planes(up);
      end
      3: set_planes(all_planes());
      default: begin
        int r = rng.below(num_peers);
        peer_update(r, NumPlanes'(rng.next()) | NumPlanes'(2), m.peer_seq[r] + 16'(rng.between(1, 3
                    )));
      end
    endcase
    quiesce();
  endtask

  task automatic final_checks(string what);
    probe_reply_ppm = 0;
    quiesce();
    expect_gates_drained(what);
    ps_ack_ppm = 1_000_000;
    wait_cycles(200);
    quiesce();
    expect_events_drained(what);
    for (int q = 0; q < configured_qps; q++) begin
      check_stats(q);
      if (q < 4) check_states(q);
    end
    check_totals();
  endtask

  task automatic test_random();
    probe_reply_ppm = 150_000;
    ps_ack_ppm = 700_000;
    configure(num_qps, num_peers);
    for (int round = 0; round < 8; round++) begin
      random_traffic(budget / 8);
      if (reset_at > 0 && round == 3) begin
        // reset with traffic in flight, then a request in the first cycle
        random_traffic(20);
        wait_cycles(3);
        reset_dut();
        configure(num_qps, num_peers);
        continue;
      end
      quiet_changes(round < 5 ? 4 - round : -1);
    end
    set_planes(all_planes());
    final_checks("random");
  endtask

  task automatic test_rotation();
    int q0 = 0;
    int q1 = 1;
    int q3 = 3;
    configure(4, 1);
    // back-to-back commands of one QP go through the forwarding path
    for (int i = 0; i < 64; i++) send_cmd(q0, CmdData);
    quiesce();
    for (int e = 0; e < 16; e++) begin
      if (path_count[q0][e] != 4)
        fail($sformatf("path %0d used %0d times in 64, expected 4", e, path_count[q0][e]));
    end
    // the profile of QP 1 has five paths
    for (int i = 0; i < 50; i++) send_cmd(q1, CmdData);
    quiesce();
    for (int e = 0; e < 5; e++) begin
      if (path_count[q1][e] != 10)
        fail($sformatf("QP 1 path %0d used %0d times in 50", e, path_count[q1][e]));
    end
    // a full egress steers the rotation to the planes with room
    egress_high <= 1;
    m.egress_high = 1;
    wait_cycles(4);
    for (int i = 0; i < 32; i++) send_cmd(q0, CmdData);
    quiesce();
    egress_high <= '0;
    m.egress_high = '0;
    // scores stay over rotations of 64 paths, and a SKIP path comes back
    for (int e = 0; e < 8; e++) write_state(q3, e, PathGood, 0, 5 + e);
    write_state(q3, 9, PathSkip, 0, 2);
    for (int i = 0; i < 20; i++) send_cmd(q3, CmdData);
    quiesce();
    check_states(q3);
    for (int i = 0; i < 44; i++) send_cmd(q3, CmdData);
    quiesce();
    check_states(q3);
    for (int i = 0; i < 70; i++) send_cmd(q3, CmdData);
    quiesce();
    check_states(q3);
    if (m.score[q3][7] != 12 || m.st[q3][9] != PathGood)
      fail("model: a score moved over rotations or a SKIP path did not return");
    final_checks("rotation");
  endtask

  task automatic test_retransmit();
    int q = 0;
    configure(2, 1);
    for (int i = 0; i < 40; i++) begin
      send_cmd(q, CmdData);
      quiesce();
      send_cmd(q, CmdRtx, 1, last_path[q]);
      send_cmd(1, CmdRtx, 1, rng.below(5));
    end
    quiesce();
    // with one usable path the original is taken again
    for (int e = 1; e < 16; e++) write_state(q, e, PathDenied);
    for (int i = 0; i < 8; i++) send_cmd(q, CmdRtx, 1, 0);
    final_checks("retransmit");
  endtask

  task automatic test_all_skip();
    int q = 1;
    configure(2, 1);
    set_profile_settings(1, 2, 3, 2, 0);
    for (int i = 0; i < 10; i++) send_cmd(q, CmdData);
    quiesce();
    // two of five paths skip, the others carry the traffic
    send_evt(q, 0, PathEvtEcn, 8'hff, 0);
    send_evt(q, 2, PathEvtTrim, 8'hc0, 1);
    quiesce();
    if (m.state_count(q, PathSkip) != 2) fail("setup: two marked paths are not in SKIP");
    for (int i = 0; i < 30; i++) send_cmd(q, CmdData);
    quiesce();
    // marks on every path leave the last good one in rotation, since no
    // path exceeds its own mean
    for (int e = 0; e < 5; e++) send_evt(q, e, PathEvtEcn, 8'hff, 0);
    quiesce();
    if (m.state_count(q, PathGood) == 0) fail("model: marks took the last good path");
    // every path skips: the lowest score returns at once
    for (int e = 0; e < 5; e++) write_state(q, e, PathSkip, 0, 3);
    if (m.state_count(q, PathSkip) != 5) fail("setup: not every path is in SKIP");
    send_evt(q, 3, PathEvtEcn, 8'hff, 0);
    quiesce();
    for (int i = 0; i < 30; i++) send_cmd(q, CmdData);
    quiesce();
    // the lowest score returns first, whatever the pointer
    for (int e = 0; e < 5; e++) write_state(q, e, PathSkip, 0, (e * 3 + 2) % 5 + 2);
    for (int i = 0; i < 6; i++) send_cmd(q, CmdData);
    quiesce();
    if (m.st[q][1] != PathGood) fail("model: the lowest-scored SKIP path did not return first");
    if (no_path_seen != 0) fail("a QP whose paths are all SKIP found no path");
    if (m.recoveries == 0) fail("no SKIP path was recovered");
    // a one-path profile whose only path is marked never skips it, and one
    // put in SKIP by software keeps sending
    q = 2;
    make_profile(2, 1, 1);
    set_profile_settings(2, 2, 3, 2, 0);
    setup_qp(q, 2, 0);
    configured_qps = 3;
    for (int i = 0; i < 4; i++) send_cmd(q, CmdData);
    quiesce();
    for (int i = 0; i < 6; i++) send_evt(q, 0, PathEvtEcn, 8'hff, 0);
    quiesce();
    if (m.st[q][0] != PathGood) fail("model: the only path went SKIP");
    check_states(q);
    write_state(q, 0, PathSkip, 0, 3);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 5; i++) send_cmd(q, CmdData);
      quiesce();
      send_evt(q, 0, PathEvtTrim, 8'hff, 1);
      quiesce();
    end
    for (int i = 0; i < 5; i++) send_cmd(q, CmdData);
    quiesce();
    expect_gates_drained("one path");
    if (no_path_seen != 0) fail("a QP with its only path in SKIP found no path");
    if (!gate_open[q]) fail("a QP with its only path in SKIP closed its gate");
    // a marker right after the path states of a context not yet ready were
    // written, so the rows it finds in the stage registers are not its own
    begin
      qpc_t ctx = '0;
      ctx.path_profile = 5'd1;
      cfg_write(TblQpc, 3, CfgRowW'(ctx));
      m.profile[3] = 1;
      m.known[3] = 1;
      m.peer[3] = 0;
      for (int e = 0; e < PathsPerProfile; e++) write_state(3, e, PathGood);
      // one more, so that the row it reads is whole
      write_state(3, 0, PathGood);
      send_cmd(0, CmdErr);
      send_cmd(0, CmdRelease);
      quiesce();
    end
    final_checks("all_skip");
  endtask

  task automatic test_probe();
    int q = 0;
    int probes_before;
    configure(2, 1);
    probe_reply_ppm = 0;
    for (int i = 0; i < 8; i++) send_cmd(q, CmdData);
    quiesce();
    // two timeouts make a path ASSUMED_BAD
    for (int e = 0; e < 4; e++) begin
      send_evt(q, e, PathEvtTimeout, 8'd1, 1);
      send_evt(q, e, PathEvtTimeout, 8'd1, 1);
    end
    quiesce();
    probes_before = probes_seen;
    wait_cycles(600);
    if (probes_seen - probes_before < 8)
      fail($sformatf("only %0d probes in 600 cycles", probes_seen - probes_before));
    for (int i = 0; i < 24; i++) send_cmd(q, CmdData);
    quiesce();
    // replies bring the paths back
    probe_reply_ppm = 1_000_000;
    wait_cycles(600);
    quiesce();
    if (m.state_count(q, PathAssumedBad) != 0) fail("probed paths did not recover");
    // every path of the QP bad: the gate closes, a probe reply opens it
    probe_reply_ppm = 0;
    for (int e = 0; e < 16; e++) begin
      send_evt(q, e, PathEvtTimeout, 8'd1, 1);
      send_evt(q, e, PathEvtTimeout, 8'd1, 1);
    end
    quiesce();
    send_cmd(q, CmdData);
    send_cmd(q, CmdData);
    quiesce();
    expect_gates_drained("probe close");
    if (gate_open[q]) fail("gate did not close with every path ASSUMED_BAD");
    probe_reply_ppm = 1_000_000;
    wait_cycles(400);
    quiesce();
    expect_gates_drained("probe reopen");
    if (!gate_open[q]) fail("gate did not reopen after a probe reply");
    for (int i = 0; i < 16; i++) send_cmd(q, CmdData);
    quiesce();
    // a reply that arrives between QpReset and QpReady still restores its path
    probe_reply_ppm = 0;
    q = 1;
    send_evt(q, 0, PathEvtTimeout, 8'd1, 1);
    send_evt(q, 0, PathEvtTimeout, 8'd1, 1);
    quiesce();
    if (m.st[q][0] != PathAssumedBad) fail("setup: path 0 of QP 1 is not ASSUMED_BAD");
    qp_state(q, QpReset);
    wait_cycles(20);
    begin
      ctrl_req_t c = '0;
      erth_t req = '0;
      c.psn   = PsnW'(q * PathsPerProfile);
      c.plane = PlaneIdxW'(m.pplane[m.profile[q]][0]);
      req.ev  = m.pev[m.profile[q]][0];
      probe_answer(q, 0, c, req);
    end
    quiesce();
    if (m.st[q][0] != PathGood) fail("model: the reply for a QP in reset did not restore");
    check_states(q);
    qp_state(q, QpReady);
    for (int i = 0; i < 8; i++) send_cmd(q, CmdData);
    final_checks("probe");
  endtask

  task automatic test_denied();
    int q = 0;
    configure(2, 1);
    for (int e = 0; e < 16; e += 2) write_state(q, e, PathDenied);
    for (int i = 0; i < 40; i++) send_cmd(q, CmdData);
    quiesce();
    for (int e = 0; e < 16; e += 2) begin
      if (path_count[q][e] != 0) fail($sformatf("DENIED path %0d was selected", e));
    end
    // events never move a DENIED path
    send_evt(q, 0, PathEvtTimeout, 8'd1, 1);
    send_evt(q, 0, PathEvtTimeout, 8'd1, 1);
    send_evt(q, 2, PathEvtEcn, 8'hff, 0);
    quiesce();
    check_states(q);
    for (int e = 0; e < 16; e += 2) write_state(q, e, PathGood);
    for (int i = 0; i < 32; i++) send_cmd(q, CmdData);
    quiesce();
    if (path_count[q][0] == 0) fail("a cleared path was never selected");
    final_checks("denied");
  endtask

  task automatic test_plane_denied();
    int q = 0;
    int s = 2;
    configure(3, 1);
    // a message in flight while every path of plane 0 is denied
    for (int i = 0; i < 12; i++) send_cmd(q, CmdData);
    for (int e = 0; e < 16; e++) if (m.pplane[0][e] == 0) write_state(q, e, PathDenied);
    for (int i = 0; i < 24; i++) send_cmd(q, CmdData);
    quiesce();
    if (no_path_seen != 0) fail("other planes remained, but a command found no path");
    // a single-plane profile loses every path in mid-message
    for (int i = 0; i < 6; i++) send_cmd(s, CmdData);
    quiesce();
    for (int i = 0; i < 6; i++) send_cmd(s, CmdData);
    for (int e = 0; e < 8; e++) write_state(s, e, PathDenied);
    for (int i = 0; i < 6; i++) send_cmd(s, CmdData);
    send_cmd(s, CmdRtx, 1, 0);
    quiesce();
    expect_gates_drained("plane denied close");
    if (no_path_seen == 0) fail("no command went out without a path");
    if (gate_open[s]) fail("the gate stayed open with no selectable path");
    // clearing one path reopens the gate
    write_state(s, 5, PathGood);
    quiesce();
    expect_gates_drained("plane denied reopen");
    if (!gate_open[s]) fail("the gate did not reopen");
    for (int i = 0; i < 6; i++) send_cmd(s, CmdData);
    quiesce();
    final_checks("plane_denied");
  endtask

  task automatic test_single_plane();
    int s = 2;
    configure(3, 1);
    for (int i = 0; i < 16; i++) send_cmd(s, CmdData);
    quiesce();
    // profile 2 sits on plane 0 only
    set_planes(all_planes() & ~NumPlanes'(1));
    for (int i = 0; i < 4; i++) send_cmd(s, CmdData);
    for (int i = 0; i < 4; i++) send_cmd(0, CmdData);
    quiesce();
    expect_gates_drained("single plane down");
    if (gate_open[s]) fail("single-plane QP kept its gate open with its plane down");
    set_planes(all_planes());
    quiesce();
    expect_gates_drained("single plane up");
    if (!gate_open[s]) fail("single-plane QP not reopened when its plane came up");
    for (int i = 0; i < 16; i++) send_cmd(s, CmdData);
    final_checks("single_plane");
  endtask

  task automatic test_port_status();
    bit [CfgRowW-1:0] row;
    bit [127:0] gid;
    int counts[NumPeers];
    int q = 0;
    configure(4, 3);
    ps_ack_ppm = 1_000_000;
    quiesce();
    wait_cycles(200);
    // local plane 1 fails: updates to every peer, peer 1 loses one
    ps_ack_ppm = 0;
    ps_drop_next[1] = 1;
    for (int r = 0; r < 3; r++) ps_count[r] = 0;
    set_planes(all_planes() & ~NumPlanes'(2));
    wait_cycles(20);
    // replies that carry the previous sequence do not stop the repeats
    for (int r = 0; r < 3; r++) begin
      hdr_q.push_back(
          ep_frame(OpEpReply, EpPortStatus, '0, m.local_seq - 16'd1, '0, PsnW'(r), 0, m.peer_gid[r]
          ));
      hdr_qp_q.push_back(-1);
      ps_count[r] = 0;
    end
    wait_cycles(200);
    for (int r = 0; r < 3; r++) begin
      if (ps_count[r] < 2)
        fail($sformatf("peer %0d got %0d updates, expected repeats", r, ps_count[r]));
      if (ps_last_seq[r] != m.local_seq) fail("port status sequence is not the latest");
    end
    ps_ack_ppm = 1_000_000;
    wait_cycles(200);
    quiesce();
    for (int r = 0; r < 3; r++) counts[r] = ps_count[r];
    wait_cycles(300);
    for (int r = 0; r < 3; r++) begin
      if (ps_count[r] != counts[r])
        fail($sformatf("peer %0d still gets updates after its reply", r));
    end
    for (int i = 0; i < 20; i++) send_cmd(q, CmdData);
    quiesce();
    // plane 1 recovers and the first update to peer 1 is lost: a repeat with
    // the new sequence and the whole mask follows
    ps_drop_next[1] = 1;
    for (int r = 0; r < 3; r++) ps_count[r] = 0;
    set_planes(all_planes());
    wait_cycles(200);
    quiesce();
    if (ps_count[1] < 2) fail($sformatf("peer 1 got %0d updates after plane up", ps_count[1]));
    for (int r = 0; r < 3; r++) begin
      if (ps_last_seq[r] != m.local_seq) fail("plane up: port status sequence is not the latest");
      cfg_read(TblPeerMask, r, row);
      if (row[9] || row[39:32] != 8'(all_planes()) || row[63:48] != m.local_seq)
        fail($sformatf(
             "peer %0d after plane up: pending %0d local mask %b seq %0d",
             r,
             row[9],
             row[39:32],
             row[63:48]
             ));
    end
    // peer 1 (QP 1) reports plane 0 down
    q = 1;
    peer_update(1, all_planes() & ~NumPlanes'(1), 16'd5);
    quiesce();
    for (int i = 0; i < 20; i++) send_cmd(q, CmdData);
    quiesce();
    // seq 6 is lost, 8 arrives before 7
    peer_update(1, all_planes(), 16'd8);
    quiesce();
    peer_update(1, all_planes() & ~NumPlanes'(1), 16'd7);
    quiesce();
    for (int i = 0; i < 20; i++) send_cmd(q, CmdData);
    quiesce();
    if (!m.peer_mask[1][0]) fail("model: stale update applied");
    cfg_read(TblPeerMask, 1, row);
    if (row[NumPlanes-1:0] != all_planes() || row[31:16] != 16'd8 || !row[8] || !row[10]) begin
      fail($sformatf(
           "peer 1 mask %b seq %0d, expected all planes and 8", row[NumPlanes-1:0], row[31:16]));
    end
    // a peer whose planes are all gone closes its QPs
    peer_update(1, '0, 16'd9);
    quiesce();
    send_cmd(q, CmdData);
    quiesce();
    expect_gates_drained("peer down");
    peer_update(1, all_planes(), 16'd10);
    quiesce();
    expect_gates_drained("peer up");
    // an unknown sender is answered and reported
    gid = {32'hfe80_0000, 96'h1234_5678};
    peer_update(0, all_planes(), 16'd1, gid, 0);
    quiesce();
    // a fifth GID in one set is refused
    begin
      bit [127:0] gids[$];
      int base = 0;
      bit [PeerSetW-1:0] target;
      bit used;
      // a set that no configured peer occupies
      for (int t = 0; t < PeerSets; t++) begin
        used = 0;
        for (int r = 0; r < NumPeers; r++) used |= m.peer_valid[r] && gid_set(m.peer_gid[r]) == t;
        if (!used) begin
          target = PeerSetW'(t);
          break;
        end
      end
      for (longint v = 1; gids.size() < 5; v++) begin
        bit [127:0] g = {32'hfe80_0001, 64'h0, 32'(v)};
        if (gid_set(g) == target) gids.push_back(g);
      end
      base = 8;
      for (int i = 0; i < 4; i++) set_peer(base + i, 1, gids[i]);
      set_peer(base + 4, 1, gids[4], 1);
      set_peer(base + 1, 0, '0);
      set_peer(base + 4, 1, gids[4]);
      cfg_read(TblPeerGid, base + 4, row);
      if (!row[0] || row[159:32] != gids[4]) fail("peer GID read back differs");
    end
    wait_cycles(200);
    final_checks("port_status");
  endtask

  task automatic test_all_planes_down();
    longint sent_before;
    bit [NumPlanes-1:0] last_plane = NumPlanes'(1) << (NumPlanes - 1);
    configure(4, 3);
    ps_ack_ppm = 1_000_000;
    quiesce();
    wait_cycles(200);

    // every local plane fails; the peers stay pending without an update
    ps_ack_ppm = 0;
    for (int r = 0; r < 3; r++) ps_count[r] = 0;
    sent_before = ps_seen;
    set_planes('0);
    wait_cycles(400);
    if (ps_seen != sent_before) begin
      fail($sformatf(
           "%0d port status updates sent while no local plane was up", ps_seen - sent_before));
    end

    // the highest plane returns and carries the update to every peer
    set_planes(last_plane);
    wait_cycles(200);
    for (int r = 0; r < 3; r++) begin
      if (ps_count[r] == 0) fail($sformatf("peer %0d got no update after a plane came up", r));
    end
    set_planes(all_planes());
    final_checks("all_planes_down");
  endtask

  // command latency, from the handshake on cmd_i to the first cycle of
  // fetch_cmd_valid_o
  longint cmd_taken_at[$];
  bit fetch_offered;
  int latency_min;
  int latency_max;

  // ---------------------------------------------------------------------
  // scores under reflected marks

  // n commands of one QP, then the SACK the responder would send for them:
  // the path of the latest marked packet with the marked count, or the path
  // of the last packet with the flag clear
  task automatic sack_round(int q, int n, bit marked[PathsPerProfile], ref int sacks_marked);
    int latest;
    int marks;
    int last;
    pick_log[q].delete();
    for (int i = 0; i < n; i++) send_cmd(q, CmdData);
    quiesce();
    latest = -1;
    marks  = 0;
    last   = 0;
    foreach (pick_log[q][i]) begin
      last = pick_log[q][i];
      if (marked[last]) begin
        latest = last;
        marks++;
      end
    end
    if (pick_log[q].size() != n) fail("sack round: a command found no path");
    if (latest >= 0) begin
      send_evt(q, latest, PathEvtEcn, 8'(marks), 0);
      sacks_marked++;
    end else begin
      send_evt(q, last, PathEvtClean, 8'd0, 0);
    end
    quiesce();
  endtask

  function automatic bit below_plane_min(int q);
    int pr = m.profile[q];
    int good[NumPlanes];
    int valid[NumPlanes];
    for (int k = 0; k < NumPlanes; k++) begin
      good[k]  = 0;
      valid[k] = 0;
    end
    for (int e = 0; e < PathsPerProfile; e++) begin
      if (m.pvalid[pr][e]) begin
        valid[m.pplane[pr][e]]++;
        if (m.st[q][e] == PathGood) good[m.pplane[pr][e]]++;
      end
    end
    for (int k = 0; k < NumPlanes; k++) begin
      if (good[k] < m.min_good[pr] && good[k] < valid[k]) return 1;
    end
    return 0;
  endfunction

  // paths 0 and 1 of eight marked on every packet, a SACK every 16 packets;
  // the marked paths must carry clearly less, and return once marking stops
  task automatic test_ecn_paths();
    int q = 2;
    int sacks_marked = 0;
    bit marked[PathsPerProfile];
    real marked_share;
    real clean_share;
    configure(4, 1);
    // eight paths on two planes with the reset settings
    make_profile(2, 8, NumPlanes'(2'b11));
    set_profile_settings(2, 4, 4, 2, 2, 8);
    setup_qp(q, 2, 0);
    for (int e = 0; e < PathsPerProfile; e++) marked[e] = e < 2;
    for (int i = 0; i < 16; i++) sack_round(q, 16, marked, sacks_marked);
    for (int e = 0; e < PathsPerProfile; e++) path_count[q][e] = 0;
    for (int i = 0; i < 200; i++) begin
      sack_round(q, 16, marked, sacks_marked);
      if (below_plane_min(q)) fail("a plane fell below its minimum of good paths");
    end
    check_states(q);
    marked_share = real'(path_count[q][0] + path_count[q][1]) / 2.0;
    clean_share  = 0.0;
    for (int e = 2; e < 8; e++) clean_share += real'(path_count[q][e]) / 6.0;
    $display("ecn_paths: frames per path %0d %0d | %0d %0d %0d %0d %0d %0d, marked share %.3f",
             path_count[q][0], path_count[q][1], path_count[q][2], path_count[q][3],
             path_count[q][4], path_count[q][5], path_count[q][6], path_count[q][7],
             marked_share / clean_share);
    if (marked_share >= 0.8 * clean_share)
      fail($sformatf("marked paths carry %.1f commands each against %.1f", marked_share, clean_share
           ));
    if (m.skips == 0) fail("no marked path went SKIP");
    for (int e = 0; e < PathsPerProfile; e++) marked[e] = 0;
    for (int i = 0; i < 10; i++) sack_round(q, 16, marked, sacks_marked);
    for (int e = 0; e < PathsPerProfile; e++) path_count[q][e] = 0;
    for (int i = 0; i < 40; i++) sack_round(q, 16, marked, sacks_marked);
    for (int e = 0; e < 8; e++) begin
      if (path_count[q][e] != 80)
        fail($sformatf("after marking path %0d carried %0d of 640", e, path_count[q][e]));
    end
    final_checks("ecn_paths");
  endtask

  // every path marked evenly, in turn and in bursts on one path, with the
  // largest weight: no path leaves the rotation
  task automatic test_ecn_even();
    int q = 2;
    configure(4, 1);
    make_profile(2, 8, all_planes());
    setup_qp(q, 2, 0);
    for (int round = 0; round < 60; round++) begin
      for (int i = 0; i < 8; i++) send_cmd(q, CmdData);
      quiesce();
      for (int e = 0; e < 8; e++)
      send_evt(q, (e + round) % 8, PathEvtEcn, 8'(rng.between(4, 255)), 0);
      quiesce();
      if (m.state_count(q, PathGood) != 8)
        fail($sformatf("round %0d: a path left the rotation", round));
    end
    check_states(q);
    for (int e = 0; e < 8; e++) begin
      if (path_count[q][e] != 60)
        fail($sformatf("path %0d carried %0d of 480", e, path_count[q][e]));
    end
    if (m.skips != 0) fail("evenly marked paths went SKIP");
    final_checks("ecn_even");
  endtask

  // trims spread evenly over 64 paths, interleaved with clean SACKs
  task automatic test_trim_even();
    int q = 3;
    configure(4, 1);
    for (int round = 0; round < 12; round++) begin
      for (int i = 0; i < 16; i++) send_cmd(q, CmdData);
      quiesce();
      for (int i = 0; i < 32; i++) send_evt(q, ((round * 32 + i) * 13) % 64, PathEvtTrim, 8'd1, 1);
      send_evt(q, last_path[q], PathEvtClean, 8'd0, 0);
      quiesce();
      if (m.state_count(q, PathGood) != 64)
        fail($sformatf("round %0d: a path left the rotation", round));
    end
    check_states(q);
    if (m.skips != 0) fail("evenly trimmed paths went SKIP");
    final_checks("trim_even");
  endtask

  // a plane keeps its minimum of good paths however its paths are marked
  task automatic test_plane_min();
    int q = 2;
    int per_plane = 8 / NumPlanes;
    int expect_good;
    configure(4, 1);
    make_profile(2, 8, all_planes());
    for (int min_good = 0; min_good < 5; min_good++) begin
      set_profile_settings(2, 1, 15, 2, min_good);
      setup_qp(q, 2, 0);
      for (int round = 0; round < 3; round++) begin
        for (int i = 0; i < 8; i++) send_cmd(q, CmdData);
        quiesce();
        // plane 0's paths in turn, each well above the mean
        for (int e = 0; e < 8; e += NumPlanes) send_evt(q, e, PathEvtEcn, 8'd4, 0);
        quiesce();
        if (below_plane_min(q)) fail($sformatf("minimum %0d not kept", min_good));
      end
      check_states(q);
      expect_good = 8 - ((per_plane > min_good) ? per_plane - min_good : 0);
      if (m.state_count(q, PathGood) != expect_good)
        fail($sformatf(
             "minimum %0d: %0d good paths, expected %0d",
             min_good,
             m.state_count(
                 q, PathGood
             ),
             expect_good
             ));
      qp_state(q, QpReset);
    end
    final_checks("plane_min");
  endtask

  // scores decay by one every decay period of SACKs, whatever path they
  // name; trims do not count
  task automatic test_decay();
    int q = 3;
    configure(4, 1);
    for (int decay = 0; decay < 16; decay += 5) begin
      set_profile_settings(3, 15, 8, 2, 2, decay);
      setup_qp(q, 3, 0);
      for (int e = 0; e < 64; e++) write_state(q, e, PathGood, 0, e % 16);
      write_state(q, 5, PathSkip, 0, 9);
      for (int i = 0; i < 240; i++) begin
        case (i % 5)
          0: send_evt(q, i % 64, PathEvtEcn, 8'(i % 7), 0);
          1: send_evt(q, i % 64, PathEvtTrim, 8'd1, 1);
          default: send_evt(q, i % 64, PathEvtClean, 8'd0, 0);
        endcase
        if (i % 40 == 0) begin
          quiesce();
          check_states(q);
        end
      end
      // sixteen decay steps from SACKs that name the SKIP path
      for (int i = 0; i < 16 * decay; i++) send_evt(q, 5, PathEvtClean, 8'd0, 0);
      quiesce();
      check_states(q);
      for (int e = 0; e < 64; e++) begin
        if (decay != 0 && e != 5 && m.score[q][e] != 0)
          fail($sformatf("decay %0d: path %0d kept score %0d", decay, e, m.score[q][e]));
      end
      if (m.st[q][5] != PathSkip || m.score[q][5] != 9) fail("a SKIP path's count moved by SACKs");
      qp_state(q, QpReset);
    end
    final_checks("decay");
  endtask

  // Reports of both sources on one QP in flight together, so both input
  // registers fill and reports of the two sources are taken in one cycle. The
  // model applies them in the order taken, a tracker report first in a tie.
  task automatic report_burst(int q, int n, bit from_trk);
    path_evt_t v;
    for (int i = 0; i < n; i++) begin
      v.qp = QpW'(q);
      v.path = PathW'(rng.below(4));
      if (from_trk) begin
        v.kind = rng.below(2) == 0 ? PathEvtTimeout : PathEvtTrim;
        v.weight = 8'(rng.between(1, 3));
        trk_q.push_back(v);
      end else begin
        v.kind = rng.below(4) == 0 ? PathEvtClean : PathEvtEcn;
        v.weight = 8'(rng.between(0, 6));
        cc_q.push_back(v);
      end
      evt_busy[q]++;
    end
  endtask

  task automatic test_report_order();
    int q = 0;
    probe_reply_ppm = 0;
    configure(4, 1);
    // probes would race the bursts, so none falls due within the test
    set_unit_settings(16'h4000, 6);
    set_profile_settings(0, 2, 4, 1, 0, 3);
    for (int round = 0; round < 160; round++) begin
      setup_qp(q, 0, 1);
      report_burst(q, 6, 1);
      report_burst(q, 6, 0);
      quiesce();
      check_states(q);
      qp_state(q, QpReset);
    end
    final_checks("report_order");
  endtask

  // Data commands of QP 1 wait behind blocked outputs, some of them already
  // taken on cmd_i, when the QP's error and reset arrive. The reset issues
  // ahead of them, so they find the QP not live.
  task automatic test_reset_race();
    int q = 1;
    configure(2, 1);
    quiesce();
    race_mode = 1;
    hold_outputs = 1;
    wait_cycles(2);
    for (int i = 0; i < 24; i++) send_cmd(q, CmdData);
    wait_cycles(60);
    qp_state(q, QpError);
    qp_state(q, QpReset);
    race_reset_taken = 1;
    send_cmd(q, CmdErr);
    wait_cycles(8);
    hold_outputs = 0;
    quiesce();
    race_mode = 0;
    if (race_taken_before <= race_with_path)
      fail($sformatf("no taken command met the reset: %0d taken before it, %0d with a path",
                     race_taken_before, race_with_path));
    if (race_with_path == 0) fail("no command left ahead of the reset");
    $display("reset race: %0d commands taken before the reset, %0d with a path, %0d without",
             race_taken_before, race_with_path, race_without_path);
    expect_gates_drained("reset_race");
    // the reset QP keeps its rows and counts
    check_stats(q);
    check_states(q);
    qp_state(q, QpReady);
    wait_cycles(8);
    for (int i = 0; i < 20; i++) send_cmd(q, CmdData);
    final_checks("reset_race");
  endtask

  // a peer added below the cursor of a running round, which the control
  // output holds, gets its update when that round ends, and no other peer a
  // second one
  task automatic test_peer_insert();
    localparam int Peers = 12;
    localparam int Late = 1;
    longint inserted_at;
    longint released_at;
    int sent_ahead;
    configure(1, Peers);
    set_unit_settings(8, 1000);
    set_peer(Late, 0, '0);
    quiesce();
    wait_cycles(400);
    ps_ack_ppm = 0;
    hold_ctrl = 1;
    for (int r = 0; r < NumPeers; r++) ps_count[r] = 0;
    set_planes(all_planes() & ~NumPlanes'(2));
    wait_cycles(100);
    set_peer(Late, 1, {32'hfe80_0000, 32'h0, 32'(Late * 77 + 5), 32'h5a5a});
    inserted_at = cycle;
    wait_cycles(20);
    hold_ctrl = 0;
    released_at = cycle;
    wait_cycles(600);

    // every peer above the added one is sent ahead of it, because the round
    // had passed its index when it came in
    sent_ahead = 0;
    for (int r = Late + 1; r < Peers; r++) if (ps_last_at[r] < ps_last_at[Late]) sent_ahead++;
    if (ps_count[Late] == 1 && sent_ahead != Peers - Late - 1)
      fail($sformatf("peer %0d was sent ahead of %0d peers above it", Late,
                     Peers - Late - 1 - sent_ahead));
    if (ps_count[Late] != 1)
      fail($sformatf("peer %0d added during a round got %0d updates in %0d cycles", Late,
                     ps_count[Late], cycle - released_at));
    for (int r = 0; r < Peers; r++) begin
      if (r != Late && ps_count[r] != 1)
        fail($sformatf("peer %0d got %0d updates in one round", r, ps_count[r]));
    end
    if (ps_count[Late] > 0)
      $display("peer insert: peer %0d sent %0d cycles after the release, %0d cycles after the insert",
               Late, ps_last_at[Late] - released_at, ps_last_at[Late] - inserted_at);
    final_checks("peer_insert");
  endtask

  task automatic clear_latency();
    latency_min = 1 << 30;
    latency_max = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_taken_at.delete();
      fetch_offered = 0;
    end else begin
      if (cmd_valid && cmd_ready) cmd_taken_at.push_back(cycle);
      if (fetch_valid && !fetch_offered && cmd_taken_at.size() > 0) begin
        int latency;
        latency = int'(cycle - cmd_taken_at[0]);
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        fetch_offered = 1;
      end
      if (fetch_valid && fetch_ready) begin
        if (cmd_taken_at.size() > 0) void'(cmd_taken_at.pop_front());
        fetch_offered = 0;
      end
    end
  end

  // commands alone and in a stream, with no output backpressure
  task automatic test_latency();
    int limit = int'(plusarg_int("max_latency", 0));
    int single_min;
    int single_max;
    configure(2, 1);
    bp_ppm = 0;
    quiesce();
    clear_latency();
    for (int i = 0; i < 24; i++) begin
      send_cmd(i % 2, i % 5 == 4 ? CmdRtx : CmdData, i % 5 == 4, i % 5);
      quiesce();
      wait_cycles(i % 3);
    end
    single_min = latency_min;
    single_max = latency_max;
    clear_latency();
    for (int i = 0; i < 64; i++) send_cmd(i % 2, CmdData);
    quiesce();
    $display("command latency: alone %0d to %0d cycles, in a stream %0d to %0d cycles", single_min,
             single_max, latency_min, latency_max);
    if (limit > 0 && single_max > limit)
      fail($sformatf("a command alone took %0d cycles, limit %0d", single_max, limit));
    final_checks("latency");
  endtask

  // ---------------------------------------------------------------------
  // main

  initial begin
    int seed;
    rng = new();
    m = new();
    // the simulator's seed unless +seed is given
    seed = int'(plusarg_int("seed", -1));
    if (seed < 0) seed = int'($urandom);
    rng.set_seed(64'(seed));
    test_name = plusarg_string("test", "random");
    bp_ppm = int'(plusarg_int("bp_ppm", 200_000));
    budget = int'(plusarg_int("budget", 3000));
    num_qps = int'(plusarg_int("qps", 12));
    num_peers = int'(plusarg_int("peers", 4));
    reset_at = plusarg_int("reset_at", 0);
    glb = '0;
    glb.plane_enable = '1;
    glb.tick_cycles = 16'(TickCycles);
    for (int q = 0; q < NumQp; q++) changed_at[q] = -1000;
    for (int q = 0; q < NumQp; q++) bad_written_at[q] = '{default: -1000};
    wait_cycles(3);
    reset_dut();
    case (test_name)
      "random": test_random();
      "rotation": test_rotation();
      "retransmit": test_retransmit();
      "all_skip": test_all_skip();
      "probe": test_probe();
      "denied": test_denied();
      "plane_denied": test_plane_denied();
      "single_plane": test_single_plane();
      "port_status": test_port_status();
      "all_planes_down": test_all_planes_down();
      "latency": test_latency();
      "ecn_paths": test_ecn_paths();
      "ecn_even": test_ecn_even();
      "trim_even": test_trim_even();
      "plane_min": test_plane_min();
      "decay": test_decay();
      "report_order": test_report_order();
      "reset_race": test_reset_race();
      "peer_insert": test_peer_insert();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display(
        "path %s: %0d commands, %0d without a path, %0d markers, %0d gate closes, %0d opens, %0d probes, %0d port status updates, %0d replies",
        test_name, cmds_seen, no_path_seen, markers_seen, gate_close_seen, gate_open_seen,
        probes_seen, ps_seen, replies_seen);
    $display("events %0d", evts_seen);
    $display("model totals: skips %0d recoveries %0d bads %0d", m.skips, m.recoveries, m.bads);
    finish_test();
  end

endmodule
