`timescale 1ns / 1ps

module lug_cc_tb;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_cc_pkg::*;
  import lug_tb_pkg::*;
  import lug_tb_cfg_pkg::*;

  localparam int NumTestQps = 8;
  localparam int RoundTrip = 60;

  // ---- clock, reset, time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TsW-1:0] now = 32'd1000;
  int cycle = 0;
  always #1 clk = !clk;
  always @(posedge clk) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  // ---- dut ports
  glb_cfg_t glb = '0;
  logic cfg_req_valid;
  logic cfg_req_ready;
  cfg_req_t cfg_req;
  logic cfg_rsp_valid;
  cfg_rsp_t cfg_rsp;
  logic qp_evt_valid = 0;
  logic qp_evt_ready;
  qp_state_evt_t qp_evt = '0;
  logic cmd_valid = 0;
  logic cmd_ready;
  tx_cmd_t cmd = '0;
  logic ack_valid = 0;
  logic ack_ready;
  ack_evt_t ack = '0;
  logic gate_valid;
  logic gate_ready = 0;
  gate_evt_t gate;
  logic path_valid;
  logic path_ready = 0;
  path_evt_t path;

  lug_tb_cfg_driver #(
      .Name       ("cfg"),
      .SelfClocked(1'b0)
  ) u_cfg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_req_valid_o(cfg_req_valid),
      .cfg_req_ready_i(cfg_req_ready),
      .cfg_req_o      (cfg_req),
      .cfg_rsp_valid_i(cfg_rsp_valid),
      .cfg_rsp_i      (cfg_rsp)
  );

  lug_tb_watchdog #(.DefaultCycles(1_500_000)) u_watchdog (.clk_i(clk));

  lug_cc dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .now_i           (now),
      .glb_i           (glb),
      .cfg_req_valid_i (cfg_req_valid),
      .cfg_req_ready_o (cfg_req_ready),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_valid_o (cfg_rsp_valid),
      .cfg_rsp_o       (cfg_rsp),
      .qp_evt_valid_i  (qp_evt_valid),
      .qp_evt_ready_o  (qp_evt_ready),
      .qp_evt_i        (qp_evt),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd),
      .ack_evt_valid_i (ack_valid),
      .ack_evt_ready_o (ack_ready),
      .ack_evt_i       (ack),
      .gate_valid_o    (gate_valid),
      .gate_ready_i    (gate_ready),
      .gate_o          (gate),
      .path_evt_valid_o(path_valid),
      .path_evt_ready_i(path_ready),
      .path_evt_o      (path)
  );

  int bp_pct = 30;

  // ---- fixed-point model of the law, written from the unit chapter
  function automatic longint unsigned recip_entry(input int idx);
    return (65536 + (64 + idx) / 2) / (64 + idx);
  endfunction

  function automatic int top_bit(input longint unsigned v);
    int e;
    e = 0;
    for (int b = 0; b < 32; b++) if (v[b]) e = b;
    return e;
  endfunction

  // a / x through the reciprocal table
  function automatic longint unsigned recip_mul(input longint unsigned a, input longint unsigned x,
                                                input int extra);
    int e;
    int idx;
    e   = top_bit(x);
    idx = (e >= 6) ? int'((x >> (e - 6)) & 63) : int'((x << (6 - e)) & 63);
    return (a * recip_entry(idx)) >> (e + extra);
  endfunction

  typedef struct {
    int unsigned init_kb;
    int unsigned min_kb;
    int unsigned max_kb;
    int unsigned ai_step;
    int unsigned md;
    int unsigned target;
    int unsigned bp_pen;
    bit pace;
  } tb_prof_t;

  tb_prof_t profs[NumCcProfiles];
  int qps[NumTestQps];
  int q_state[NumTestQps];
  int q_prof[NumTestQps];
  int unsigned q_init_kb[NumTestQps];
  longint unsigned q_window[NumTestQps];
  longint unsigned q_bif[NumTestQps];
  int unsigned q_srtt[NumTestQps];
  int unsigned q_min[NumTestQps];
  int unsigned q_last_dec[NumTestQps];
  bit q_win_open[NumTestQps];
  bit q_pacer_open[NumTestQps];
  bit q_win_seen[NumTestQps];
  int q_err_time[NumTestQps];
  gate_evt_t expect_gate[NumTestQps][$];
  path_evt_t expect_path[$];
  int q_sent_bytes[NumTestQps][$];
  int q_sent_time[NumTestQps][$];
  int decreases = 0;
  int increases = 0;
  int window_events = 0;
  int pacer_events = 0;
  int path_events = 0;
  int acks_done = 0;

  // model counts at the last reset of the unit
  int base_acks = 0;
  int base_gates = 0;
  int base_decreases = 0;
  int base_increases = 0;
  int base_paths = 0;

  function automatic int qidx(input int qp);
    for (int i = 0; i < NumTestQps; i++) if (qps[i] == qp) return i;
    return -1;
  endfunction

  function automatic longint unsigned clampw(input longint unsigned w, input tb_prof_t p);
    longint unsigned lo;
    longint unsigned hi;
    lo = longint'(p.min_kb) << 10;
    hi = longint'(p.max_kb) << 10;
    if (w > hi) return hi;
    if (w < lo) return lo;
    return w;
  endfunction

  task automatic window_gate(input int i);
    bit open;
    open = q_bif[i] < q_window[i];
    if (open != q_win_open[i]) begin
      q_win_open[i] = open;
      expect_gate[i].push_back('{qp: QpW'(qps[i]), gate: GateWindow, open: open});
    end
  endtask

  task automatic model_ready(input int i, input int unsigned t);
    tb_prof_t p;
    p = profs[q_prof[i]];
    q_state[i] = 1;
    q_window[i] = clampw(longint'((q_init_kb[i] != 0) ? q_init_kb[i] : p.init_kb) << 10, p);
    q_bif[i] = 0;
    q_srtt[i] = 0;
    q_min[i] = 0;
    q_last_dec[i] = t;
    // the scheduler starts the qp with its gates open
    q_win_open[i] = 1;
    q_win_seen[i] = 1;
    q_pacer_open[i] = 1;
    window_gate(i);
  endtask

  task automatic model_cmd(input int i, input tx_cmd_t c);
    if (q_state[i] != 1) return;
    if (c.kind == CmdData) begin
      q_bif[i] = q_bif[i] + c.len;
      if (q_bif[i] > 64'hffff_ffff) q_bif[i] = 64'hffff_ffff;
      window_gate(i);
    end else if (c.kind == CmdErr) begin
      q_bif[i] = 0;
      q_state[i] = 2;
      q_err_time[i] = cycle;
    end
  endtask

  task automatic model_ack(input int i, input ack_evt_t a, input int unsigned t);
    tb_prof_t p;
    longint unsigned acked;
    int unsigned r;
    int unsigned srtt;
    int unsigned mn;
    int unsigned qd;
    int unsigned target;
    int unsigned fe;
    int unsigned fd;
    int unsigned fb;
    int unsigned f;
    longint unsigned w;
    bit can_dec;
    if (q_state[i] != 1) return;
    acks_done++;
    p = profs[q_prof[i]];
    acked = a.acked_bytes;
    q_bif[i] = q_bif[i] - ((acked > q_bif[i]) ? q_bif[i] : acked);
    srtt = q_srtt[i];
    mn = q_min[i];
    if (a.rtt_valid) begin
      int diff;
      r = (a.rtt >= 32'h100_0000) ? 32'hff_ffff : a.rtt;
      mn = (mn == 0 || r < mn) ? r : mn;
      diff = int'(r) - int'(srtt);
      srtt = (srtt == 0) ? r : ((int'(srtt) + (diff >>> 3)) & 32'hff_ffff);
    end
    qd = (srtt > mn) ? srtt - mn : 0;
    target = (p.target == 0) ? 1 : p.target;
    fe = 0;
    if (a.pkt_count != 0) begin
      fe = int'(recip_mul(longint'(a.ecn_count), longint'(a.pkt_count), 2));
      if (fe > 256) fe = 256;
    end
    fd = (qd > target) ? int'(recip_mul(longint'(qd - target), longint'(target), 2)) : 0;
    if (fd > 256) fd = 256;
    fb = p.bp_pen * a.bp_level;
    if (fb > 256) fb = 256;
    f = (fe > fd) ? fe : fd;
    can_dec = (t - q_last_dec[i]) >= srtt;
    w = q_window[i];
    if (f != 0 || fb != 0) begin
      if (can_dec) begin
        longint unsigned cut;
        cut = ((w * p.md * f) >> 16) + ((w * fb) >> 8);
        w = (cut >= w) ? 0 : w - cut;
        q_last_dec[i] = t;
        decreases++;
      end
    end else if (a.ecn_count == 0 && qd < target) begin
      longint unsigned inc;
      inc = recip_mul(longint'(p.ai_step) * acked, (w == 0) ? 1 : w, 10);
      w   = (w + inc > 64'hffff_ffff) ? 64'hffff_ffff : w + inc;
      increases++;
    end
    q_window[i] = clampw(w, p);
    q_srtt[i] = srtt;
    q_min[i] = mn;
    window_gate(i);
    // one event for the SACK's reflected path; the freed paths are ignored
    if (a.refl_valid) begin
      expect_path.push_back('{qp: QpW'(qps[i]), path: a.refl_path,
                            kind: a.refl_marked ? PathEvtEcn : PathEvtClean,
                            weight: !a.refl_marked ? 8'd0 :
                                    (a.ecn_count > 255) ? 8'd255 : 8'(a.ecn_count)});
    end
  endtask

  // ---- request queues
  qp_state_evt_t qp_q[$];
  tx_cmd_t cmd_q[$];
  ack_evt_t ack_q[$];
  int cfg_kind[$];
  int cfg_qidx[$];
  bit cfg_want_err[$];
  logic [CfgRowW-1:0] cfg_want[$];
  bit traffic_on = 0;
  bit law_mode = 0;
  bit pacing_seen_close = 0;

  task automatic cfg_push(input bit write, input logic [CfgTableW-1:0] table_id, input int index,
                          input logic [CfgRowW-1:0] wdata, input int kind, input int i,
                          input bit err, input logic [CfgRowW-1:0] want);
    cfg_req_t r;
    r = '0;
    r.unit = UnitCc;
    r.write = write;
    r.table_id = table_id;
    r.index = CfgIndexW'(index);
    r.wdata = wdata;
    u_cfg.post(0, r, 0);
    cfg_kind.push_back(kind);
    cfg_qidx.push_back(i);
    cfg_want_err.push_back(err);
    cfg_want.push_back(want);
  endtask

  task automatic cfg_wait();
    u_cfg.wait_idle();
  endtask

  // answers in request order, checked against the model as it stands in the
  // cycle of the answer
  function automatic void cfg_answer(cfg_rsp_t rsp);
    int kind;
    int i;
    bit err;
    logic [CfgRowW-1:0] want;
    kind = cfg_kind.pop_front();
    i = cfg_qidx.pop_front();
    err = cfg_want_err.pop_front();
    want = cfg_want.pop_front();
    if (rsp.err != err) fail("configuration error flag");
    if (kind == 1 && rsp.rdata != want) fail("configuration read data");
    if (kind == 2) begin
      if (rsp.rdata[31:0] != 32'(q_window[i]))
        fail($sformatf("qp %0d window %0d model %0d", qps[i], rsp.rdata[31:0], q_window[i]));
      if (rsp.rdata[63:32] != 32'(q_bif[i]))
        fail($sformatf("qp %0d bytes in flight %0d model %0d", qps[i], rsp.rdata[63:32], q_bif[i]));
      if (rsp.rdata[95:64] != q_srtt[i] || rsp.rdata[127:96] != q_min[i])
        fail($sformatf(
             "qp %0d rtt %0d/%0d model %0d/%0d",
             qps[i],
             rsp.rdata[95:64],
             rsp.rdata[127:96],
             q_srtt[i],
             q_min[i]
             ));
    end
    if (kind == 3) check_unit_row(rsp.rdata, i != 0);
  endfunction

  class cfg_check extends lug_tb_cfg_listener;
    virtual function void answer(int port, int tag, cfg_rsp_t rsp);
      cfg_answer(rsp);
    endfunction
  endclass

  cfg_check cfg_checker = new();
  initial begin
    u_cfg.listener = cfg_checker;
  end

  function automatic logic [CfgRowW-1:0] prof_row(input tb_prof_t p);
    cc_profile_t r;
    r.pace_enable = p.pace;
    r.bp_penalty = 8'(p.bp_pen);
    r.target_delay = 16'(p.target);
    r.md_factor = 8'(p.md);
    r.ai_step = 16'(p.ai_step);
    r.max_window_kb = 16'(p.max_kb);
    r.min_window_kb = 16'(p.min_kb);
    r.init_window_kb = 16'(p.init_kb);
    return CfgRowW'(r);
  endfunction

  // ---- the clocked bench
  always @(posedge clk) begin
    if (!rst_n) begin
      u_cfg.step();
      qp_evt_valid <= 0;
      cmd_valid <= 0;
      ack_valid <= 0;
    end else begin
      tick();
    end
  end

  task automatic tick();
    // outputs
    if (gate_valid && gate_ready) begin
      int i;
      i = qidx(int'(gate.qp));
      if (i < 0) fail("gate event for an unknown qp");
      else if (gate.gate == GateWindow) begin
        window_events++;
        q_win_seen[i] = gate.open;
        if (expect_gate[i].size() == 0)
          fail($sformatf("unexpected window event qp %0d open %0d", gate.qp, gate.open));
        else if (expect_gate[i].pop_front() != gate)
          fail($sformatf("window event qp %0d open %0d differs from the model", gate.qp, gate.open
               ));
      end else if (gate.gate == GatePacer) begin
        pacer_events++;
        if (gate.open == q_pacer_open[i])
          fail($sformatf("pacer event qp %0d without a change", gate.qp));
        q_pacer_open[i] = gate.open;
        if (!gate.open) pacing_seen_close = 1;
        // events of operations taken before the error marker may still come out
        if (q_state[i] == 0 || (q_state[i] == 2 && cycle - q_err_time[i] > 30))
          fail("pacer event for a qp that is not ready");
      end else fail("gate event of a gate this unit does not own");
    end
    if (path_valid && path_ready) begin
      path_events++;
      if (expect_path.size() == 0) fail("unexpected path event");
      else if (expect_path.pop_front() != path)
        fail($sformatf("path event qp %0d path %0d weight %0d differs from the model", path.qp,
                       path.path, path.weight));
    end
    u_cfg.step();

    // inputs taken this edge: acknowledgments ahead of commit copies
    if (ack_valid && ack_ready) begin
      ack_evt_t a;
      a = ack_q.pop_front();
      model_ack(qidx(int'(a.qp)), a, now);
    end
    if (cmd_valid && cmd_ready) begin
      tx_cmd_t c;
      c = cmd_q.pop_front();
      model_cmd(qidx(int'(c.qp)), c);
    end
    if (qp_evt_valid && qp_evt_ready) begin
      qp_state_evt_t e;
      int i;
      e = qp_q.pop_front();
      i = qidx(int'(e.qp));
      if (e.state == QpReady) model_ready(i, now);
      else if (e.state == QpReset) q_state[i] = 0;
    end

    if (traffic_on) stimulus();

    qp_evt_valid <= qp_q.size() != 0;
    if (qp_q.size() != 0) qp_evt <= qp_q[0];
    cmd_valid <= cmd_q.size() != 0;
    if (cmd_q.size() != 0) cmd <= cmd_q[0];
    ack_valid <= ack_q.size() != 0;
    if (ack_q.size() != 0) ack <= ack_q[0];
    gate_ready <= $urandom_range(0, 99) >= bp_pct;
    path_ready <= $urandom_range(0, 99) >= bp_pct;
  endtask

  function automatic ack_evt_t random_ack(input int i, input longint unsigned acked);
    ack_evt_t a;
    a = '0;
    a.qp = QpW'(qps[i]);
    a.acked_bytes = 32'(acked);
    a.rtt_valid = $urandom_range(0, 3) != 0;
    // out-of-range samples only where no profile paces, since they hold a pacer shut for long
    a.rtt = (law_mode && $urandom_range(0, 9) == 0) ? $urandom() : $urandom_range(200, 6000);
    a.pkt_count = ($urandom_range(0, 9) == 0) ? 16'($urandom_range(256, 65535)) :
        16'($urandom_range(0, 40));
    a.ecn_count = ($urandom_range(0, 2) == 0 && a.pkt_count != 0) ?
        16'($urandom_range(0, a.pkt_count)) : '0;
    a.bp_level = ($urandom_range(0, 5) == 0) ? 8'($urandom_range(1, 10)) : '0;
    a.refl_valid = $urandom_range(0, 3) != 0;
    a.refl_path = PathW'($urandom_range(0, PathsPerProfile - 1));
    // a marked flag with a zero count, as a faulty peer may send, now and then
    a.refl_marked = a.ecn_count != '0 || $urandom_range(0, 19) == 0;
    return a;
  endfunction

  function automatic tx_cmd_t random_cmd(input int i);
    tx_cmd_t c;
    c = '0;
    c.qp = QpW'(qps[i]);
    c.len = PktLenW'($urandom_range(0, 4096));
    // retransmit copies must never add bytes in flight
    c.kind = ($urandom_range(0, 4) == 0) ?
        CmdRtx : (($urandom_range(0, 30) == 0) ? CmdRelease : CmdData);
    return c;
  endfunction

  // the data operation count depends on merging, so only its reset value is checked
  function automatic void check_unit_row(input logic [CfgRowW-1:0] rdata, input bit fresh);
    int unsigned want[6];
    string names[6];
    want = '{
        acks_done - base_acks,
        0,
        window_events + pacer_events - base_gates,
        decreases - base_decreases,
        increases - base_increases,
        path_events - base_paths
    };
    names = '{
        "acknowledgments",
        "data operations",
        "gate events",
        "window decreases",
        "window increases",
        "path events"
    };
    for (int f = 0; f < 6; f++) begin
      if ((f != 1 || fresh) && rdata[32*f+:32] != want[f])
        fail($sformatf("unit counter of %s %0d model %0d", names[f], rdata[32*f+:32], want[f]));
    end
  endfunction

  task automatic read_unit_row(input bit fresh);
    repeat (60) @(posedge clk);
    cfg_push(0, TblStats, int'(CcStatsUnitRow), '0, 3, int'(fresh), 0, '0);
    cfg_wait();
  endtask

  task automatic unit_reset();
    rst_n <= 0;
    repeat (3) @(posedge clk);
    base_acks = acks_done;
    base_gates = window_events + pacer_events;
    base_decreases = decreases;
    base_increases = increases;
    base_paths = path_events;
    rst_n <= 1;
  endtask

  // ---- random traffic: commit copies, and acknowledgments a round trip later
  task automatic stimulus();
    for (int i = 0; i < NumTestQps; i++) begin
      // like the scheduler, send only while both gates read open
      if (q_state[i] == 1 && q_win_seen[i] && q_pacer_open[i] && cmd_q.size() < 4 && $urandom_range(
              0, 99
          ) < 6) begin
        tx_cmd_t c;
        c = random_cmd(i);
        cmd_q.push_back(c);
        if (c.kind == CmdData) begin
          q_sent_bytes[i].push_back(c.len);
          q_sent_time[i].push_back(cycle);
        end
      end
      if (q_state[i] == 1 && q_sent_bytes[i].size() != 0 && ack_q.size() < 4 &&
          cycle - q_sent_time[i][0] > RoundTrip && $urandom_range(
              0, 99
          ) < 8) begin
        longint unsigned acked;
        int n;
        acked = 0;
        n = $urandom_range(1, 4);
        while (n > 0 && q_sent_bytes[i].size() != 0 && cycle - q_sent_time[i][0] > RoundTrip) begin
          acked += q_sent_bytes[i].pop_front();
          void'(q_sent_time[i].pop_front());
          n--;
        end
        ack_q.push_back(random_ack(i, acked));
      end
    end
  endtask

  task automatic setup(input bit pacing);
    for (int p = 0; p < NumCcProfiles; p++) begin
      profs[p].pace = pacing && (p % 2 == 0);
      profs[p].init_kb = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(4, 64);
      // a paced profile keeps its window large enough for intervals of a few thousand cycles
      profs[p].min_kb = profs[p].pace ? $urandom_range(16, 64) : $urandom_range(1, 8);
      profs[p].max_kb = $urandom_range(64, 2048);
      profs[p].ai_step = $urandom_range(0, 4096);
      profs[p].md = $urandom_range(0, 255);
      profs[p].target = $urandom_range(0, 3000);
      profs[p].bp_pen = $urandom_range(0, 60);
      cfg_push(1, TblCcProfile, p, prof_row(profs[p]), 0, 0, 0, '0);
      cfg_push(0, TblCcProfile, p, '0, 1, 0, 0, prof_row(profs[p]));
    end
    for (int i = 0; i < NumTestQps; i++) begin
      qpc_t c;
      q_prof[i] = $urandom_range(0, NumCcProfiles - 1);
      q_init_kb[i] = $urandom_range(0, 1) ? 0 : $urandom_range(1, 48);
      c = '0;
      c.cc_profile = 4'(q_prof[i]);
      c.init_window_kb = 16'(q_init_kb[i]);
      c.dest_qpn = 24'h123456;
      cfg_push(1, TblQpc, qps[i], CfgRowW'(c), 0, 0, 0, '0);
      c = '0;
      c.cc_profile = 4'(q_prof[i]);
      c.init_window_kb = 16'(q_init_kb[i]);
      cfg_push(0, TblQpc, qps[i], '0, 1, 0, 0, CfgRowW'(c));
      q_sent_bytes[i].delete();
      q_sent_time[i].delete();
      expect_gate[i].delete();
    end
    cfg_push(0, 8'h55, 0, '0, 0, 0, 1, '0);
    cfg_push(0, TblCcProfile, NumCcProfiles, '0, 0, 0, 1, '0);
    cfg_wait();
    for (int i = 0; i < NumTestQps; i++) qp_q.push_back('{qp: QpW'(qps[i]), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
    while (qp_q.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic check_rows();
    repeat (60) @(posedge clk);
    for (int i = 0; i < NumTestQps; i++) cfg_push(0, TblStats, qps[i], '0, 2, i, 0, '0);
    cfg_wait();
  endtask

  // paced QPs reopen once their last interval has run out
  task automatic quiesce();
    int spins;
    traffic_on = 0;
    while (cmd_q.size() != 0 || ack_q.size() != 0) @(posedge clk);
    spins = 0;
    while (spins < 60000) begin
      bit shut;
      shut = 0;
      for (int i = 0; i < NumTestQps; i++) if (q_state[i] == 1 && !q_pacer_open[i]) shut = 1;
      if (!shut) break;
      @(posedge clk);
      spins++;
    end
    repeat (60) @(posedge clk);
  endtask

  // one acknowledgment at a time, each followed by a read of the row
  task automatic law_phase(input int count);
    for (int k = 0; k < count; k++) begin
      int i;
      i = $urandom_range(0, NumTestQps - 1);
      repeat ($urandom_range(
          0, 3
      )) begin
        tx_cmd_t c;
        c = random_cmd(i);
        cmd_q.push_back(c);
      end
      while (cmd_q.size() != 0) @(posedge clk);
      repeat (12) @(posedge clk);
      ack_q.push_back(random_ack(
                      i,
                      (q_bif[i] != 0 && $urandom_range(
                          0, 3
                      ) != 0) ? $urandom_range(
                          0, int'(q_bif[i])
                      ) : $urandom_range(
                          0, 5000)
                      ));
      while (ack_q.size() != 0) @(posedge clk);
      repeat ($urandom_range(8, 2000)) @(posedge clk);
      cfg_push(0, TblStats, qps[i], '0, 2, i, 0, '0);
      cfg_wait();
    end
  endtask

  // a backpressure level rising step by step, then falling back to zero
  task automatic bp_phase();
    int i;
    int p;
    int levels[$];
    longint unsigned old_window;
    i = 3;
    p = q_prof[i];
    profs[p].pace = 0;
    profs[p].init_kb = 256;
    profs[p].min_kb = 2;
    profs[p].max_kb = 1024;
    profs[p].ai_step = 2048;
    profs[p].md = 128;
    profs[p].target = 3000;
    profs[p].bp_pen = 24;
    cfg_push(1, TblCcProfile, p, prof_row(profs[p]), 0, 0, 0, '0);
    cfg_wait();
    make_ready(i, p);
    repeat (20) @(posedge clk);
    // levels 1 to 10 cut 24/256 to 240/256 of the window, 11 and above all of it
    levels = '{0, 0, 1, 2, 3, 5, 8, 11, 11, 0, 0, 0, 0, 0, 0, 0, 0};
    foreach (levels[k]) begin
      ack_evt_t a;
      tx_cmd_t c;
      c = '0;
      c.qp = QpW'(qps[i]);
      c.kind = CmdData;
      c.len = PktLenW'(4096);
      cmd_q.push_back(c);
      while (cmd_q.size() != 0) @(posedge clk);
      repeat (12) @(posedge clk);
      a = '0;
      a.qp = QpW'(qps[i]);
      a.acked_bytes = 32'd4096;
      a.rtt_valid = 1'b1;
      a.rtt = 32'd300;
      a.pkt_count = 16'd4;
      a.bp_level = 8'(levels[k]);
      old_window = q_window[i];
      ack_q.push_back(a);
      while (ack_q.size() != 0) @(posedge clk);
      // past one srtt, so every level can cut again
      repeat (400) @(posedge clk);
      cfg_push(0, TblStats, qps[i], '0, 2, i, 0, '0);
      cfg_wait();
      $display("backpressure level %0d: window %0d to %0d", levels[k], old_window, q_window[i]);
      if (levels[k] != 0 && q_window[i] >= old_window && old_window > (longint'(profs[p].min_kb) << 10))
        fail($sformatf("backpressure level %0d did not cut the window", levels[k]));
      if (levels[k] != 0 &&
          q_window[i] != clampw(old_window - ((old_window * ((24 * levels[k] > 256) ? 256 : 24 * levels[k])) >> 8),
                                profs[p]))
        fail($sformatf("backpressure level %0d cut the window to %0d", levels[k], q_window[i]));
      if (levels[k] == 0 && k > 1 && q_window[i] <= old_window)
        fail("window did not recover after the backpressure ended");
    end
    if (q_window[i] <= (longint'(profs[p].min_kb) << 10))
      fail("window still at its minimum after the backpressure ended");
  endtask

  // a paced QP made ready again while its pacer waits on a far node closes on
  // a short interval, which must reopen it without waiting for the old node
  task automatic ready_pacer_phase();
    int i;
    int p;
    int closed_at;
    int waited;
    i = 3;
    p = q_prof[i];
    bp_pct = 0;
    fixed_window_paced(p);
    for (int connection = 0; connection < 2; connection++) begin
      ack_evt_t a;
      tx_cmd_t c;
      make_ready(i, p);
      repeat (20) @(posedge clk);

      // an srtt of 48,000 cycles gives 4 KB an interval of about 3,000
      // cycles, one of 600 cycles about 40
      a = '0;
      a.qp = QpW'(qps[i]);
      a.rtt_valid = 1'b1;
      a.rtt = (connection == 0) ? 32'd48000 : 32'd600;
      ack_q.push_back(a);
      while (ack_q.size() != 0) @(posedge clk);
      repeat (12) @(posedge clk);
      c = '0;
      c.qp = QpW'(qps[i]);
      c.kind = CmdData;
      c.len = PktLenW'(4096);
      cmd_q.push_back(c);
      while (cmd_q.size() != 0) @(posedge clk);
      waited = 0;
      while (q_pacer_open[i] && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      if (q_pacer_open[i]) fail($sformatf("connection %0d: the pacer did not close", connection));
      closed_at = cycle;
      if (connection == 0) repeat (100) @(posedge clk);
    end

    while (!q_pacer_open[i] && cycle - closed_at < 6000) @(posedge clk);
    $display("pacer after QpReady: reopened %0d cycles after it closed", cycle - closed_at);
    if (!q_pacer_open[i] || cycle - closed_at > 400)
      fail($sformatf("pacer of the new connection reopened %0d cycles after it closed, interval about 40",
                     cycle - closed_at));
  endtask

  // pacer tests: a paced profile with a fixed 64 KB window
  task automatic fixed_window_paced(input int p);
    profs[p].pace = 1;
    profs[p].init_kb = 64;
    profs[p].min_kb = 64;
    profs[p].max_kb = 64;
    profs[p].ai_step = 1024;
    profs[p].md = 128;
    profs[p].target = 3000;
    profs[p].bp_pen = 0;
    cfg_push(1, TblCcProfile, p, prof_row(profs[p]), 0, 0, 0, '0);
    cfg_wait();
  endtask

  // pull test: helpers
  task automatic make_ready(input int i, input int p);
    qpc_t ctx;
    q_prof[i] = p;
    q_init_kb[i] = 0;
    ctx = '0;
    ctx.cc_profile = 4'(p);
    cfg_push(1, TblQpc, qps[i], CfgRowW'(ctx), 0, 0, 0, '0);
    cfg_wait();
    qp_q.push_back('{qp: QpW'(qps[i]), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
    qp_q.push_back('{qp: QpW'(qps[i]), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
    while (qp_q.size() != 0) @(posedge clk);
  endtask

  task automatic rtt_sample(input int i, input int unsigned rtt);
    ack_evt_t a;
    a = '0;
    a.qp = QpW'(qps[i]);
    a.rtt_valid = 1'b1;
    a.rtt = rtt;
    ack_q.push_back(a);
    while (ack_q.size() != 0) @(posedge clk);
  endtask

  task automatic send_4k(input int i);
    tx_cmd_t c;
    c = '0;
    c.qp = QpW'(qps[i]);
    c.kind = CmdData;
    c.len = PktLenW'(4096);
    cmd_q.push_back(c);
  endtask

  task automatic wait_closed(input int i, output int closed_at);
    int waited;
    waited = 0;
    while (q_pacer_open[i] && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (q_pacer_open[i]) fail($sformatf("qp %0d: the pacer did not close", qps[i]));
    closed_at = cycle;
  endtask

`ifndef LUG_TB_NETLIST
  // list moves, and those that appended two or more nodes behind another list
  int pulls = 0;
  int shared_pulls = 0;
  always @(posedge clk) begin
    if (dut.u_wheel.pull) pulls++;
    if (dut.u_wheel.pull && dut.u_wheel.link_write &&
        dut.u_wheel.append_first != dut.u_wheel.append_last)
      shared_pulls++;
  end
`endif

  // Two QPs close on intervals of 3,000 cycles into one slot, and a third on an interval of 37
  // cycles into the slot of the current time. Making the first ready again pulls the shared list
  // behind the third QP's node. The first QP's new close on an interval of 37 cycles must reopen
  // soon, and the other two at their own deadlines.
  task automatic ready_pull_phase();
    int qp_index[3];
    int closed[3];
    int reopened[3];
    int p;
    int new_close;
    qp_index = '{3, 4, 5};
    p = q_prof[3];
    bp_pct = 0;
    fixed_window_paced(p);
    foreach (qp_index[k]) make_ready(qp_index[k], p);
    repeat (20) @(posedge clk);
    rtt_sample(3, 48000);
    rtt_sample(4, 48000);
    rtt_sample(5, 600);
    repeat (12) @(posedge clk);

    // deadlines of the first two near the middle of one slot
    while (now % 64 != 24) @(posedge clk);
    send_4k(3);
    send_4k(4);
    wait_closed(3, closed[0]);
    wait_closed(4, closed[1]);
    repeat (100) @(posedge clk);

    // the third QP's node in the current slot, then the first QP made ready again before that
    // slot is detached
    while (now % 64 != 0) @(posedge clk);
    send_4k(5);
    wait_closed(5, closed[2]);
    make_ready(3, p);
    rtt_sample(3, 600);
    repeat (12) @(posedge clk);
    send_4k(3);
    wait_closed(3, new_close);

    reopened = '{-1, -1, -1};
    while ((reopened[0] < 0 || reopened[1] < 0 || reopened[2] < 0) && cycle - closed[1] < 8000) begin
      @(posedge clk);
      foreach (qp_index[k]) if (reopened[k] < 0 && q_pacer_open[qp_index[k]]) reopened[k] = cycle;
    end
    $display("pull: qp %0d reopened %0d cycles after its new close, qp %0d %0d and qp %0d %0d after theirs",
             qps[3], reopened[0] - new_close, qps[4], reopened[1] - closed[1], qps[5],
             reopened[2] - closed[2]);
    if (reopened[0] < 0 || reopened[0] - new_close > 400)
      fail("the pacer of the QP made ready again did not reopen within 400 cycles");
    // a deadline 3,000 cycles after admission, with the event seen a few cycles after that
    if (reopened[1] < 0 || reopened[1] - closed[1] < 2980 || reopened[1] - closed[1] > 3200)
      fail("the pulled neighbour did not reopen at its own deadline");
    if (reopened[2] < 0 || reopened[2] - closed[2] > 200)
      fail("the QP of the slot detached next did not reopen on time");
`ifndef LUG_TB_NETLIST
    $display("pull: %0d shared lists appended behind another", shared_pulls);
    if (shared_pulls == 0) fail("no list of two nodes was pulled behind another list");
`endif
  endtask

  task automatic final_checks();
    for (int i = 0; i < NumTestQps; i++) begin
      if (expect_gate[i].size() != 0)
        fail($sformatf("qp %0d: %0d window events missing", qps[i], expect_gate[i].size()));
      if (q_state[i] == 1 && !q_pacer_open[i])
        fail($sformatf("qp %0d pacer never reopened", qps[i]));
    end
    if (expect_path.size() != 0) fail($sformatf("%0d path events missing", expect_path.size()));
  endtask

  initial begin
    string mode;
    mode = "random";
    if ($value$plusargs("mode=%s", mode));
    for (int i = 0; i < NumTestQps; i++) begin
      qps[i] = (i * 29 + 5) % NumQp;
      q_state[i] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    read_unit_row(1);

    if (mode == "law") begin
      law_mode = 1;
      setup(0);
      law_phase(400);
      read_unit_row(0);
    end else if (mode == "ready_pacer") begin
      law_mode = 1;
      setup(0);
      ready_pacer_phase();
      read_unit_row(0);
    end else if (mode == "ready_pull") begin
      law_mode = 1;
      setup(0);
      ready_pull_phase();
      read_unit_row(0);
    end else if (mode == "ready_random") begin
      // random paced traffic in which QPs are released and made ready again, often while their
      // wheel nodes wait
      setup(1);
      traffic_on = 1;
      repeat (2000) @(posedge clk);
      for (int k = 0; k < 24; k++) begin
        int i;
        // a QP whose pacer is closed has a node in the wheel
        i = $urandom_range(0, NumTestQps - 1);
        for (int j = 0; j < NumTestQps; j++)
          if (q_state[j] == 1 && !q_pacer_open[j] && $urandom_range(0, 1) == 0) i = j;
        if (q_state[i] == 1) begin
          cmd_q.push_back('{kind: CmdErr, qp: QpW'(qps[i]), default: '0});
          repeat ($urandom_range(40, 200)) @(posedge clk);
          qp_q.push_back('{qp: QpW'(qps[i]), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
          qp_q.push_back('{qp: QpW'(qps[i]), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
          q_sent_bytes[i].delete();
          q_sent_time[i].delete();
        end
        repeat ($urandom_range(100, 1000)) @(posedge clk);
      end
      quiesce();
      repeat (5000) @(posedge clk);
      check_rows();
      read_unit_row(0);
`ifndef LUG_TB_NETLIST
      $display("ready_random: %0d list moves", pulls);
      if (pulls == 0) fail("no wheel list was moved");
`endif
    end else if (mode == "bp") begin
      law_mode = 1;
      setup(0);
      bp_phase();
      read_unit_row(0);
    end else begin
      // random traffic with pacing, an error marker, then a reset in mid-traffic
      setup(1);
      traffic_on = 1;
      repeat (6000) @(posedge clk);
      begin
        int i;
        i = $urandom_range(0, NumTestQps - 1);
        cmd_q.push_back('{kind: CmdErr, qp: QpW'(qps[i]), default: '0});
        repeat (200) @(posedge clk);
        qp_q.push_back('{qp: QpW'(qps[i]), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
        qp_q.push_back('{qp: QpW'(qps[i]), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
        q_sent_bytes[i].delete();
        q_sent_time[i].delete();
      end
      repeat (4000) @(posedge clk);
      quiesce();
      repeat (5000) @(posedge clk);
      check_rows();
      read_unit_row(0);
      final_checks();
      unit_reset();
      cmd_q.delete();
      ack_q.delete();
      expect_path.delete();
      for (int i = 0; i < NumTestQps; i++) q_state[i] = 0;
      @(posedge clk);
      read_unit_row(1);
      setup(1);
      traffic_on = 1;
      repeat (6000) @(posedge clk);
      quiesce();
      repeat (5000) @(posedge clk);
      check_rows();
      read_unit_row(0);
    end
    final_checks();
    $display(
        "acks %0d (decreases %0d, increases %0d), window events %0d, pacer events %0d, path events %0d",
        acks_done, decreases, increases, window_events, pacer_events, path_events);
    if ((mode == "random" || mode == "ready_random") && !pacing_seen_close)
      fail("the pacer never closed");
    if (mode != "ready_pacer" && mode != "ready_pull" && (acks_done == 0 || window_events == 0))
      fail("no acknowledgment or no window event");
    finish_test();
  end

endmodule
