`timescale 1ns / 1ps

module lug_feedback_tb;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tb_pkg::*;

  localparam int TotNew = 0;
  localparam int TotSack = 5;
  localparam int TotNack = 6;
  localparam int TotEpReply = 7;
  localparam int TotDrop = 15;
  localparam int CountMax = 65_535;
  // A timeout SACK is decided at most TimeoutLate cycles later than the
  // timeout after its run's first change. The change's operation and the
  // timeout's each wait up to twelve slots for their turn (eight frames and
  // four other sources), 48 cycles in all, and the skid, the registered time,
  // the even-cycle alignment and the stages add 10. The timeouts of up to
  // seven other QPs due at the same time take a turn of five slots each (70).
  // A run that starts with a pending block's change, dated from its frame,
  // may also wait behind seven other QPs in the pending queue (BlockLate).
  localparam int TimeoutLate = 128;
  localparam int BlockLate = 70;

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TsW-1:0] now = '0;
  longint cycle = 0;
  bit hold_now = 0;
  always #1 clk = !clk;
  always @(posedge clk) begin
    if (!hold_now) now <= now + 1'b1;
    cycle <= cycle + 1;
  end

  lug_tb_watchdog #(.DefaultCycles(300_000)) u_watchdog (.clk_i(clk));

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
  logic hdr_valid = 1'b0;
  logic hdr_ready;
  rx_hdr_t hdr = '0;
  logic arr_valid = 1'b0;
  logic arr_ready;
  arrival_t arr = '0;
  logic snap_req_valid;
  logic snap_req_ready = 1'b0;
  logic [QpW-1:0] snap_req_qp;
  logic snap_req_probe;
  logic snap_valid = 1'b0;
  snapshot_t snap = '0;
  logic ctrl_valid;
  logic ctrl_ready = 1'b0;
  ctrl_req_t ctrl;

  lug_tb_cfg_driver #(
      .Name("cfg")
  ) u_cfg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_req_valid_o(cfg_req_valid),
      .cfg_req_ready_i(cfg_req_ready),
      .cfg_req_o      (cfg_req),
      .cfg_rsp_valid_i(cfg_rsp_valid),
      .cfg_rsp_i      (cfg_rsp)
  );

  lug_tb_reset_quiet #(
      .Width(7),
      .Name ("reset")
  ) u_reset_quiet (
      .clk_i(clk),
      .rst_ni(rst_n),
      .quiet_i({
        cfg_req_ready, qp_evt_ready, hdr_ready, arr_ready, snap_req_valid, ctrl_valid, cfg_rsp_valid
      })
  );

  lug_feedback dut (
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
      .plane_up_i      (plane_up),
      .egress_high_i   (egress_high),
      .hdr_valid_i     (hdr_valid),
      .hdr_ready_o     (hdr_ready),
      .hdr_i           (hdr),
      .arrival_valid_i (arr_valid),
      .arrival_ready_o (arr_ready),
      .arrival_i       (arr),
      .snap_req_valid_o(snap_req_valid),
      .snap_req_ready_i(snap_req_ready),
      .snap_req_qp_o   (snap_req_qp),
      .snap_req_probe_o(snap_req_probe),
      .snap_valid_i    (snap_valid),
      .snap_i          (snap),
      .ctrl_valid_o    (ctrl_valid),
      .ctrl_ready_i    (ctrl_ready),
      .ctrl_o          (ctrl)
  );

  // settings
  string test_name;
  lug_tb_rng rng;
  int bp_ppm;
  int more_ppm;
  bit more_on = 1;
  int force_more = 0;
  int budget;
  int num_qps;
  longint reset_at;
  int trigger_bound;
  int arr_ppm;
  int probe_pct;
  bit consistent;
  longint answers_cut = 0;

  // reference model of each QP's unreported arrivals
  // a reliability probe sits in the same order, because the testbench never
  // lets one race an arrival of its QP
  // A SACK that follows a probe's at once sits in the order as a probe with
  // the follow bit, queued when the SACK before it left blocks pending.
  typedef struct {
    arrival_t a;
    bit probe;
    bit follow;
    bit block;
    longint at;
    longint stalled;
  } pend_t;

  pend_t pend[NumQp][$];
  bit [SackSeqW-1:0] seq[NumQp];
  bit [31:0] rx_bytes[NumQp];
  bit seen[NumQp];
  bit [EvW-1:0] last_ev[NumQp];
  bit [PathW-1:0] last_path[NumQp];
  bit [TsW-1:0] last_tx_ts[NumQp];
  bit [TsW-1:0] last_arrival_ts[NumQp];
  longint last_arrival_at[NumQp];
  longint hold_until[NumQp];
  int probes_queued[NumQp];
  bit answering[NumQp];
  int follows_left[NumQp];
  int arrivals_queued[NumQp];
  longint sacks[NumQp];
  longint last_sack_at[NumQp];
  longint nacks[NumQp];
  cc_state_t last_cc[NumQp];
  bit live[NumQp];
  ctrl_req_t exp_nack[NumQp][$];
  ctrl_req_t exp_reply[$];
  snapshot_t snap_sent[$];
  longint snap_ans_at[$];
  int snap_reported[$];
  longint frame_op_at[$];
  longint frame_op_stalled[$];
  bit snap_probe_sent[$];
  bit snap_probe_pending[$];
  longint snap_req_at[$];
  longint req_at_pending[$];
  int snap_wait[$];
  snapshot_t snap_pending[$];
  bit [EvW-1:0] frame_ev;
  int plane_ptr;

  // SACK decisions as the pipeline makes them, and the triggers the model expects
  typedef enum int {
    DecTrigger,
    DecTimeout,
    DecProbe
  } dec_kind_e;
  typedef struct {
    dec_kind_e kind;
    longint at;
    longint stalled;
  } dec_t;
  dec_t decisions[NumQp][$];
  longint triggers[NumQp][$];

  // consistent snapshots: new packets of a QP in PSN order from a start PSN
  bit [PsnW-1:0] start_psn[NumQp];
  int next_new[NumQp];
  bit [TsW-1:0] new_tx_ts[NumQp][$];
  longint counted[NumQp];

  // stimulus
  arrival_t arr_q[$];
  rx_hdr_t hdr_q[$];

  // observations
  longint sack_frames = 0;
  longint nack_frames = 0;
  longint reply_frames = 0;
  longint timeout_sacks = 0;
  longint probe_sacks = 0;
  longint follow_sacks = 0;
  longint trigger_sacks = 0;
  longint more_changes = 0;
  longint arrivals = 0;
  int last_run_pkts[NumQp];
  longint last_first_change[NumQp];
  longint worst_late = -1;
  longint races = 0;

  // Cycles in which the engine's job or control queue was short of room. A due
  // timeout or an arrival cannot issue then, so each such cycle stretches the
  // bound on a timeout SACK by one.
  longint stalled = 0;
  always @(posedge clk) begin
    if (rst_n && !(dut.job_room && dut.ctrl_room)) stalled <= stalled + 1;
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // configuration bus

  // state events go through a clocked driver, so no task samples an output
  // right after a clock edge
  qp_state_evt_t qp_reqs[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      qp_evt_valid <= 1'b0;
    end else if (!qp_evt_valid || qp_evt_ready) begin
      if (qp_reqs.size() > 0) begin
        qp_evt <= qp_reqs.pop_front();
        qp_evt_valid <= 1'b1;
      end else begin
        qp_evt_valid <= 1'b0;
      end
    end
  end

  task automatic cfg_access(input bit write, input bit [CfgTableW-1:0] table_id, input int index,
                            input bit [CfgRowW-1:0] wdata, output bit err,
                            output bit [CfgRowW-1:0] rdata);
    logic [CfgRowW-1:0] row;
    u_cfg.access(0, UnitFeedback, write, table_id, index, wdata, err, row);
    rdata = row;
  endtask

  task automatic qp_state(int q, qp_state_e s);
    qp_state_evt_t e;
    e.qp = QpW'(q);
    e.state = s;
    e.code = ErrNone;
    qp_reqs.push_back(e);
    while (qp_reqs.size() > 0 || qp_evt_valid) @(posedge clk);
    if (s == QpReady) begin
      live[q] = 1;
      seq[q] = '0;
      rx_bytes[q] = '0;
      seen[q] = 0;
      last_ev[q] = '0;
      last_path[q] = '0;
      last_tx_ts[q] = '0;
      last_arrival_ts[q] = '0;
      sacks[q] = 0;
      nacks[q] = 0;
      pend[q].delete();
      triggers[q].delete();
      start_psn[q] = PsnW'(rng.next());
      next_new[q] = 0;
      new_tx_ts[q].delete();
      counted[q] = 0;
    end else begin
      // the QP's unreported arrivals are never reported
      live[q] = 0;
      pend[q].delete();
      triggers[q].delete();
      answering[q] = 0;
      follows_left[q] = 0;
    end
  endtask

  // error, then reset a little later
  task automatic stop_qp(int q);
    qp_state(q, QpError);
    wait_cycles(rng.between(100, 300));
    qp_state(q, QpReset);
  endtask

  // ---------------------------------------------------------------------
  // stimulus

  function automatic arrival_t make_arrival(int q, arrival_kind_e kind);
    arrival_t a;
    a = '0;
    a.kind = kind;
    a.qp = QpW'(q);
    a.psn = PsnW'(rng.next());
    a.hole = kind == ArrNew && rng.chance(60_000);
    a.reason = nack_reason_e'(rng.between(1, 4));
    // one new packet in ten is a retransmission, which makes the next placed-through move immediate
    a.attempt = AttemptW'(rng.next());
    a.len = PktLenW'(rng.between(64, 4096));
    a.ecn_ce = rng.chance(250_000);
    a.ev = EvW'(rng.next());
    a.path = PathW'(rng.next());
    a.plane = PlaneIdxW'(rng.below(NumPlanes));
    a.tx_ts = rng.next();
    a.arrival_ts = now - TsW'(rng.below(8));
    if (consistent && kind == ArrNew) begin
      a.psn = start_psn[q] + PsnW'(next_new[q]);
      next_new[q]++;
    end
    return a;
  endfunction

  function automatic arrival_kind_e random_kind();
    int r = rng.below(100);
    // no duplicates, so every data packet reports one more PSN
    if (consistent) begin
      if (r < 65) return ArrNew;
      if (r < 82) return ArrPlaced;
      if (r < 88) return ArrNack;
      return ArrMprChg;
    end
    if (r < 62) return ArrNew;
    if (r < 84) return ArrPlaced;
    if (r < 89) return ArrDup;
    if (r < 96) return ArrNack;
    return ArrMprChg;
  endfunction

  function automatic rx_hdr_t make_hdr(bit [7:0] opcode, int q, ep_op_e op);
    rx_hdr_t h;
    erth_t   req;
    h = '0;
    h.plane = PlaneIdxW'(rng.below(NumPlanes));
    h.dclass = ClassCtrl;
    h.opcode = opcode;
    h.qp_valid = opcode == OpRprobe;
    h.qp = QpW'(q);
    h.psn = PsnW'(rng.next());
    h.ev = EvW'(rng.next());
    h.src_mac = {16'h0200, rng.next()};
    h.src_gid = {rng.next(), rng.next()};
    h.src_qpn = EndpointQpn;
    h.arrival_ts = now;
    req = '0;
    req.op = op;
    req.seq = 16'(rng.next());
    req.ev = EvW'(rng.next());
    req.ts = rng.next();
    h.ext = {req, {(ExtHdrW - ErthBytes * 8) {1'b0}}};
    return h;
  endfunction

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
    rsp.op = EpPathProbe;
    rsp.seq = req.seq;
    rsp.ev = req.ev;
    rsp.port_mask = 8'(plane_up & glb.plane_enable);
    rsp.ts = req.ts;
    c.ext = {rsp, {(ExtHdrW - EethBytes * 8) {1'b0}}};
    return c;
  endfunction

  function automatic void push_arrival(arrival_t a);
    arr_q.push_back(a);
    arrivals_queued[a.qp]++;
  endfunction

  // ---------------------------------------------------------------------
  // drivers

  arrival_t arr_cur;
  always @(posedge clk) begin
    if (!rst_n) begin
      arr_valid <= 1'b0;
    end else begin
      if (arr_valid && arr_ready) accept_arrival(arr_cur);
      if (!arr_valid || arr_ready) begin
        if (arr_q.size() > 0 && rng.chance(arr_ppm)) begin
          arr_cur = arr_q.pop_front();
          arr <= arr_cur;
          arr_valid <= 1'b1;
        end else begin
          arr_valid <= 1'b0;
        end
      end
    end
  end

  function automatic void accept_arrival(arrival_t a);
    int q = a.qp;
    pend_t p;
    arrivals++;
    case (a.kind)
      ArrNack: begin
        ctrl_req_t c;
        neth_t n;
        c = '0;
        c.kind = CtrlNack;
        c.qp = a.qp;
        c.psn = a.psn;
        n = '0;
        n.psn = a.psn;
        n.reason = a.reason;
        n.attempt = a.attempt;
        n.ev = a.ev;
        c.ext = {n, {(ExtHdrW - NethBytes * 8) {1'b0}}};
        exp_nack[q].push_back(c);
        nacks[q]++;
      end
      default: begin
      end
    endcase
    p = '{a: a, probe: 0, follow: 0, block: 0, at: cycle, stalled: stalled};
    if (live[q]) pend[q].push_back(p);
    if (live[q] && consistent && a.kind == ArrNew) new_tx_ts[q].push_back(a.tx_ts);
    last_arrival_at[q] = cycle;
    arrivals_queued[q]--;
  endfunction

  // an arrival that decides a SACK at once; the counts run from the last
  // frame, before and after the arrival
  function automatic bit cuts(arrival_t a, int pkt_before, int pkt, int bytes_before, int bytes);
    int limit = 1024 * glb.sack_byte_thresh_kb;
    case (a.kind)
      ArrNew: begin
        return (glb.sack_pkt_thresh != 0 && pkt >= glb.sack_pkt_thresh &&
                pkt_before < glb.sack_pkt_thresh) ||
            (glb.sack_byte_thresh_kb != 0 && bytes >= limit && bytes_before < limit);
      end
      ArrDup, ArrMprChg: return 1;
      default: return 0;
    endcase
  endfunction

  rx_hdr_t hdr_cur;
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
    end else begin
      if (hdr_valid && hdr_ready) begin
        if (hdr_cur.opcode == OpRprobe) begin
          automatic pend_t p = '{a: '0, probe: 1, follow: 0, block: 0, at: cycle, stalled: stalled};
          probes_queued[hdr_cur.qp]--;
          if (live[hdr_cur.qp]) begin
            pend[hdr_cur.qp].push_back(p);
            answering[hdr_cur.qp] = 1;
            hold_until[hdr_cur.qp] = cycle + 24;
          end
        end else if (hdr_cur.opcode == OpEpReq && hdr_cur.ext[ExtHdrW-1-:8] == EpPathProbe) begin
          exp_reply.push_back(ep_reply(hdr_cur));
        end
      end
      if (!hdr_valid || hdr_ready) begin
        if (hdr_q.size() > 0 && rng.chance(700_000)) begin
          hdr_cur = hdr_q.pop_front();
          hdr <= hdr_cur;
          hdr_valid <= 1'b1;
        end else begin
          hdr_valid <= 1'b0;
        end
      end
    end
  end

  // snapshots answer in order after a few cycles
  always @(posedge clk) begin
    snap_valid <= 1'b0;
    if (!rst_n) begin
      snap_req_ready <= 1'b0;
      snap_pending.delete();
      snap_probe_pending.delete();
      snap_wait.delete();
      req_at_pending.delete();
    end else begin
      if (snap_req_valid && snap_req_ready) begin
        snapshot_t s;
        s.qp = snap_req_qp;
        s.cum_ack = PsnW'(rng.next());
        s.placed_psn = PsnW'(rng.next());
        s.bitmap_base = PsnW'(rng.next());
        s.bitmap = rng.next();
        s.mpr_blocks = 8'(rng.between(1, 16));
        s.imm_limit = 16'(rng.next());
        s.bp_level = 8'(rng.below(4));
        s.more = force_more > 0 || (more_on && rng.chance(more_ppm));
        if (force_more > 0) force_more--;
        snap_pending.push_back(s);
        snap_probe_pending.push_back(snap_req_probe);
        req_at_pending.push_back(cycle);

        snap_wait.push_back(int'(cycle) + rng.between(1, 12));
      end
      if (snap_pending.size() > 0 && int'(cycle) >= snap_wait[0]) begin
        snap <= snap_pending[0];
        snap_valid <= 1'b1;
        snap_sent.push_back(snap_pending.pop_front());
        snap_probe_sent.push_back(snap_probe_pending.pop_front());
        snap_req_at.push_back(req_at_pending.pop_front());
        snap_ans_at.push_back(cycle);
        snap_reported.push_back(0);
        void'(snap_wait.pop_front());
      end
      snap_req_ready <= rng.chance(1_000_000 - bp_ppm);
    end
  end

  always @(posedge clk) ctrl_ready <= rng.chance(1_000_000 - bp_ppm);

  // A consistent snapshot reports every new packet of its QP that the engine
  // takes up to the cycle in which it takes the answer, as the delivery layer's
  // snapshot does, and nothing else.
  always @(negedge clk) begin
    if (rst_n && consistent && snap_valid) begin
      automatic snapshot_t sn = snap;
      automatic int q = snap.qp;
      automatic int n = new_tx_ts[q].size();
      automatic bit [PsnW-1:0] cum;
      if (arr_valid && arr_ready && arr_cur.qp == snap.qp && arr_cur.kind == ArrNew && live[q]) n++;
      cum = start_psn[q] + PsnW'(n);
      sn.cum_ack = cum;
      sn.bitmap_base = cum & ~PsnW'(63);
      sn.bitmap = cum[5:0] == 0 ? '0 : (64'd1 << cum[5:0]) - 64'd1;
      snap <= sn;
      snap_sent[$] = sn;
      snap_reported[$] = n;
    end
  end

  // The pipeline queues the QP of a snapshot with more set when it builds the
  // frame, which can be well before the frame leaves the control queue.
  always @(posedge clk) begin
    if (rst_n && dut.s3_valid_q && dut.s3_q.kind == lug_feedback_pkg::FopFrame) begin
      frame_op_at.push_back(cycle);
      frame_op_stalled.push_back(stalled);
    end
  end

  // the cause of every SACK decision, from the pipeline's counters
  always @(posedge clk) begin
    if (rst_n && dut.s3_valid_q && dut.s3_sack_q) begin
      automatic dec_t d;
      d.at = cycle;
      d.stalled = stalled;
      if (dut.s3_count_q[lug_feedback_pkg::FbTrigProbe]) d.kind = DecProbe;
      else if (dut.s3_count_q[lug_feedback_pkg::FbTrigTimeout]) d.kind = DecTimeout;
      else d.kind = DecTrigger;
      decisions[dut.s3_q.qp].push_back(d);
    end
  end

  // a probe's answer that goes on under the coalescing rules because the
  // queue of QPs with pending blocks was full
  always @(posedge clk) begin
    if (rst_n && dut.more_pop && dut.more_follow != '0 && !dut.more_at_once) answers_cut++;
  end

  // ---------------------------------------------------------------------
  // monitors

  function automatic void check_plane_ev(ctrl_req_t c);
    bit [NumPlanes-1:0] cand;
    int want = -1;
    cand = plane_up & glb.plane_enable & ~egress_high;
    if (cand == '0) cand = plane_up & glb.plane_enable;
    if (cand == '0) cand = '1;
    for (int k = NumPlanes - 1; k >= 0; k--) if (cand[k] && k >= plane_ptr) want = k;
    if (want < 0) for (int k = NumPlanes - 1; k >= 0; k--) if (cand[k]) want = k;
    if (c.ev != frame_ev) fail($sformatf("frame ev %h, expected %h", c.ev, frame_ev));
    if (c.plane != PlaneIdxW'(want))
      fail($sformatf("return plane %0d, expected %0d", c.plane, want));
    frame_ev  = frame_ev + 1'b1;
    plane_ptr = (c.plane + 1) % NumPlanes;
  endfunction

  function automatic void check_sack(ctrl_req_t c);
    seth_t s;
    cc_state_t st;
    snapshot_t sn;
    int q = c.qp;
    int pkt = 0;
    int ecn = 0;
    bit [31:0] bytes = rx_bytes[q];
    bit [EvW-1:0] ev = last_ev[q];
    bit [PathW-1:0] path = last_path[q];
    bit marked = 0;
    bit [TsW-1:0] ts = last_tx_ts[q];
    bit [TsW-1:0] ats = last_arrival_ts[q];
    bit data_seen = seen[q];
    int k;
    int run_bytes = 0;
    longint first_change = -1;
    longint late_from = -1;
    longint late_stalled = 0;
    bit late_block = 0;
    longint late;
    longint req_at;
    longint ans_at;
    int reported;
    bit req_probe;
    bit answer;
    dec_t dec;
    longint built_at;
    longint built_stalled;
    int place;
    s = seth_t'(c.ext[ExtHdrW-1-:SethBytes*8]);
    st = cc_state_t'(c.ext[ExtHdrW-SethBytes*8-1-:CcStateBytes*8]);
    last_cc[q] = st;
    sack_frames++;
    if (snap_sent.size() == 0) begin
      fail("SACK without a snapshot");
      return;
    end
    sn = snap_sent.pop_front();
    if (frame_op_at.size() == 0) begin
      fail($sformatf("SACK QP %0d without a frame operation", q));
      built_at = cycle;
      built_stalled = stalled;
    end else begin
      built_at = frame_op_at.pop_front();
      built_stalled = frame_op_stalled.pop_front();
    end
    req_probe = snap_probe_sent.pop_front();
    req_at = snap_req_at.pop_front();
    if (sn.qp != c.qp || c.psn != sn.cum_ack || s.cum_ack != sn.cum_ack ||
        s.placed_psn != sn.placed_psn || s.bitmap_base != sn.bitmap_base ||
        s.bitmap != sn.bitmap || s.mpr_blocks != sn.mpr_blocks || s.imm_limit != sn.imm_limit ||
        s.resv8a != 0 || s.resv8b != 0) begin
      fail($sformatf("SACK QP %0d: SETH does not carry its snapshot", q));
    end
    if (s.sack_seq != seq[q])
      fail($sformatf("SACK QP %0d sequence %0d, expected %0d", q, s.sack_seq, seq[q]));
    seq[q] = s.sack_seq + 1'b1;
    if (st.bp_level != sn.bp_level || st.resv1 != 0)
      fail("CC_STATE backpressure level differs from the snapshot or reserved field set");

    // The SACK covers the arrivals taken up to the cycle its snapshot was
    // answered in, and one taken in the next cycle, when the engine takes the
    // answer. A probe's SACK ends at the probe, and any other stops before it.
    ans_at = snap_ans_at.pop_front();
    reported = snap_reported.pop_front();
    k = 0;
    pkt = 0;
    ecn = 0;
    for (int i = 0; i < pend[q].size(); i++) begin
      arrival_t a = pend[q][i].a;
      int pkt_before = pkt;
      int bytes_before = run_bytes;
      if (pend[q][i].probe && !pend[q][i].follow) begin
        if (req_probe) k = i + 1;
        break;
      end
      if (pend[q][i].at > ans_at + 1) break;
      k = i + 1;
      if (pend[q][i].probe) break;
      if (a.kind == ArrNew || a.kind == ArrDup) begin
        if (pkt < CountMax) pkt++;
        if (a.ecn_ce && ecn < CountMax) ecn++;
      end
      if (a.kind == ArrNew) run_bytes += a.len;
      if (cuts(a, pkt_before, pkt, bytes_before, run_bytes)) triggers[q].push_back(pend[q][i].at);
    end

    bytes = rx_bytes[q];
    first_change = -1;
    last_run_pkts[q] = 0;
    for (int i = 0; i < k; i++) begin
      arrival_t a = pend[q][i].a;
      if (pend[q][i].probe) continue;
      if (a.kind == ArrNew || a.kind == ArrDup) begin
        last_run_pkts[q]++;
        // the latest marked arrival, else the latest arrival
        if (a.ecn_ce || !marked) begin
          ev   = a.ev;
          path = a.path;
        end
        marked = marked || a.ecn_ce;
        ts = a.tx_ts;
        ats = a.arrival_ts;
        data_seen = 1;
      end
      if (a.kind == ArrNew) bytes += a.len;
      if ((a.kind == ArrNew || a.kind == ArrPlaced) && first_change < 0)
        first_change = pend[q][i].at;
      // A pending block dated before the QP's previous SACK left may have been
      // cleared by that SACK's frame, whose later snapshot supersedes it, so
      // the bound on lateness starts from the next change.
      if ((a.kind == ArrNew || a.kind == ArrPlaced) && late_from < 0 &&
          !(pend[q][i].block && pend[q][i].at < last_sack_at[q])) begin
        late_from    = pend[q][i].at;
        late_stalled = pend[q][i].stalled;
        late_block   = pend[q][i].block;
      end
    end
    if (st.pkt_count != pkt || st.ecn_count != ecn || st.rx_bytes != bytes)
      fail($sformatf(
           "SACK QP %0d counts pkt %0d ecn %0d bytes %0d, expected %0d %0d %0d over %0d arrivals",
           q,
           st.pkt_count,
           st.ecn_count,
           st.rx_bytes,
           pkt,
           ecn,
           bytes,
           k
           ));
    if (st.ev != ev || st.path != path || st.ev_marked != marked || st.ts != ts)
      fail($sformatf(
           "SACK QP %0d reflects ev %h path %0d marked %0d ts %h, expected %h %0d %0d %h",
           q,
           st.ev,
           st.path,
           st.ev_marked,
           st.ts,
           ev,
           path,
           marked,
           ts
           ));
    if (data_seen && (st.service_time > now - ats || st.service_time + 400 < now - ats)) begin
      fail($sformatf("SACK QP %0d service time %0d, packet held %0d", q, st.service_time, now - ats
           ));
    end
    if (!data_seen && st.service_time != 0) fail("service time without a data packet");

    // Every packet the cumulative ack reports must be counted by this SACK or
    // an earlier one, and the SACK reflects the newest of them.
    if (consistent) begin
      counted[q] += st.pkt_count;
      if (counted[q] != reported)
        fail($sformatf("SACK QP %0d reports %0d packets, its counts and earlier ones %0d",
                       q, reported, counted[q]));
      if (reported > 0 && reported <= new_tx_ts[q].size() && st.ts != new_tx_ts[q][reported-1])
        fail($sformatf("SACK QP %0d reflects ts %h, the newest packet it reports has %h",
                       q, st.ts, new_tx_ts[q][reported-1]));
    end

    answer = k > 0 && pend[q][k-1].probe;
    if (req_probe != (answer && !pend[q][k-1].follow))
      fail($sformatf("SACK QP %0d: snapshot request probe bit %0d", q, req_probe));
    if (decisions[q].size() == 0) begin
      fail($sformatf("SACK QP %0d without a decision", q));
      dec = '{kind: DecTimeout, at: cycle, stalled: stalled};
    end else begin
      dec = decisions[q].pop_front();
    end
    if ((dec.kind == DecProbe) != answer)
      fail($sformatf("SACK QP %0d decided as kind %0d, probe answer %0d", q, dec.kind, answer));
    if (answer && pend[q][k-1].follow) begin
      follow_sacks++;
      if (cycle - pend[q][k-1].at > trigger_bound)
        fail($sformatf("QP %0d: SACK %0d cycles after the one it follows", q,
                       cycle - pend[q][k-1].at));
    end else if (answer) begin
      probe_sacks++;
      follows_left[q] = lug_feedback_pkg::ProbeFollows;
    end else if (dec.kind == DecTrigger) begin
      trigger_sacks++;
      if (triggers[q].size() == 0) begin
        fail($sformatf("QP %0d: SACK decided at once without a trigger", q));
      end else begin
        longint t = triggers[q].pop_front();
        if (cycle - t > trigger_bound)
          fail($sformatf("QP %0d: SACK %0d cycles after its trigger", q, cycle - t));
      end
    end else begin
      timeout_sacks++;
      // Decided no earlier than the timeout after the run's first change and no
      // later than TimeoutLate after it, stalls and a pending block's queue
      // excused (late is the excess over the timeout). With no coalescing time
      // a change decides its SACK at once, and the frame ahead may already have
      // reported it, so that run can start after the decision.
      late = dec.at - late_from - glb.sack_timeout - (dec.stalled - late_stalled) -
          (late_block ? BlockLate : 0);
      if (first_change >= 0 && glb.sack_timeout != 0 &&
          dec.at < first_change + glb.sack_timeout) begin
        fail($sformatf(
             "QP %0d: timeout SACK decided %0d cycles after the first change, timeout %0d",
             q,
             dec.at - first_change,
             glb.sack_timeout
             ));
      end else if (late_from >= 0 && late > TimeoutLate) begin
        fail($sformatf(
             "QP %0d: timeout SACK decided %0d cycles after the first change, timeout %0d, %0d cycles stalled, pending block %0d",
             q,
             dec.at - late_from,
             glb.sack_timeout,
             dec.stalled - late_stalled,
             late_block
             ));
      end
      if (late_from >= 0 && late > worst_late) worst_late = late;
    end
    last_first_change[q] = first_change;
    rx_bytes[q] = bytes;
    last_ev[q] = ev;
    last_path[q] = path;
    last_tx_ts[q] = ts;
    last_arrival_ts[q] = ats;
    seen[q] = data_seen;
    sacks[q]++;
    last_sack_at[q] = cycle;
    for (int i = 0; i < k; i++) void'(pend[q].pop_front());
    // Blocks left pending bring the next SACK at once while a probe's answer
    // lasts, else a change. Both date from the frame's operation, and the
    // change goes ahead of the arrivals taken after it.
    if (sn.more && answer && follows_left[q] > 0) begin
      follows_left[q]--;
      pend[q].push_back('{a: '0, probe: 1, follow: 1, block: 1, at: built_at,
                          stalled: built_stalled});
    end else if (sn.more) begin
      arrival_t m = '0;
      m.kind = ArrPlaced;
      m.qp = QpW'(q);
      place = pend[q].size();
      while (place > 0 && pend[q][place-1].at > built_at) place--;
      pend[q].insert(place, '{a: m, probe: 0, follow: 0, block: 1, at: built_at,
                              stalled: built_stalled});
      more_changes++;
    end
    if (answer && !(sn.more && pend[q].size() > 0 && pend[q][$].follow)) begin
      answering[q] = 0;
      hold_until[q] = cycle + 24;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctrl_valid && ctrl_ready) begin
      case (ctrl.kind)
        CtrlSack: begin
          if (!live[ctrl.qp]) fail($sformatf("SACK from QP %0d, which is not ready", ctrl.qp));
          check_plane_ev(ctrl);
          check_sack(ctrl);
        end
        CtrlNack: begin
          automatic ctrl_req_t got = ctrl;
          nack_frames++;
          check_plane_ev(ctrl);
          if (exp_nack[ctrl.qp].size() == 0) begin
            fail($sformatf("unexpected NACK for QP %0d", ctrl.qp));
          end else begin
            got.plane = '0;
            got.ev = '0;
            if (got !== exp_nack[ctrl.qp].pop_front())
              fail($sformatf("NACK QP %0d formatted wrongly", ctrl.qp));
          end
        end
        CtrlEpReply: begin
          automatic ctrl_req_t got = ctrl;
          automatic eeth_t e = eeth_t'(ctrl.ext[ExtHdrW-1-:EethBytes*8]);
          reply_frames++;
          if (exp_reply.size() == 0) begin
            fail("unexpected endpoint reply");
          end else begin
            if (e.service_time > 300)
              fail($sformatf("endpoint reply service time %0d", e.service_time));
            e.service_time = '0;
            got.ext = {e, {(ExtHdrW - EethBytes * 8) {1'b0}}};
            if (got !== exp_reply.pop_front()) fail("endpoint reply fields differ");
          end
        end
        default: fail($sformatf("unexpected control request kind %0d", ctrl.kind));
      endcase
    end
  end


  // ---------------------------------------------------------------------
  // sequencing

  task automatic quiesce();
    int waited = 0;
    more_on = 0;
    while (arr_q.size() > 0 || hdr_q.size() > 0 || arr_valid || hdr_valid || snap_pending.size() > 0 ||
           exp_reply.size() > 0) begin
      @(posedge clk);
      if (++waited > 20_000) begin
        fail("traffic did not drain");
        return;
      end
    end
    // every change is reported within one timeout, and a snapshot still
    // leaving blocks pending adds one more round
    wait_cycles(glb.sack_timeout + 400);
    wait_cycles(glb.sack_timeout + 400);
    more_on = 1;
  endtask

  task automatic check_drained(string what);
    for (int q = 0; q < NumQp; q++) begin
      for (int i = 0; i < pend[q].size(); i++) begin
        // a move before the last SACK may have been reported by it
        if (pend[q][i].probe) begin
          fail($sformatf("%s: QP %0d probe not answered", what, q));
          break;
        end
        if (pend[q][i].a.kind != ArrNack &&
            !(pend[q][i].a.kind == ArrPlaced && pend[q][i].at < last_sack_at[q])) begin
          fail($sformatf("%s: QP %0d arrival kind %0d never reported", what, q, pend[q][i].a.kind));
          break;
        end
      end
      if (exp_nack[q].size() != 0) fail($sformatf("%s: QP %0d NACK missing", what, q));
      if (triggers[q].size() != 0)
        fail($sformatf("%s: QP %0d %0d triggers without a SACK", what, q, triggers[q].size()));
      if (decisions[q].size() != 0)
        fail($sformatf("%s: QP %0d %0d SACKs decided, never sent", what, q, decisions[q].size()));

    end
    if (snap_sent.size() != 0) fail($sformatf("%s: snapshot without a SACK", what));
    if (frame_op_at.size() != 0) fail($sformatf("%s: frame built, never sent", what));
  endtask

  task automatic check_stats();
    bit err;
    bit [CfgRowW-1:0] row;
    for (int q = 0; q < num_qps; q++) begin
      cfg_access(0, TblStats, q, '0, err, row);
      if (err || row[31:0] != 32'(sacks[q]) || row[63:32] != 32'(nacks[q])) begin
        fail($sformatf(
             "QP %0d stats: SACKs %0d NACKs %0d, expected %0d %0d",
             q,
             row[31:0],
             row[63:32],
             sacks[q],
             nacks[q]
             ));
      end
    end
    cfg_access(0, TblStats, NumQp, '0, err, row);
    if (err || row[32*TotSack+:32] != 32'(sack_frames) || row[32*TotNack+:32] != 32'(nack_frames) ||
        row[32*TotEpReply+:32] != 32'(reply_frames)) begin
      fail($sformatf(
           "totals: SACKs %0d NACKs %0d replies %0d, expected %0d %0d %0d",
           row[32*TotSack+:32],
           row[32*TotNack+:32],
           row[32*TotEpReply+:32],
           sack_frames,
           nack_frames,
           reply_frames
           ));
    end
    cfg_access(0, TblQpc, 0, '1, err, row);
    if (err) fail("QP context write refused");
    cfg_access(0, 8'h7f, 0, '0, err, row);
    if (!err) fail("unknown table answered without error");
    cfg_access(1, TblStats, 0, 64'h0000_0007_0000_0005, err, row);
    cfg_access(0, TblStats, 0, '0, err, row);
    if (row[63:0] != 64'h0000_0007_0000_0005) fail("per-QP counters not loaded by a write");
    sacks[0] = 5;
    nacks[0] = 7;
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    qp_reqs.delete();
    wait_cycles(4);
    arr_q.delete();
    hdr_q.delete();
    exp_reply.delete();
    snap_sent.delete();
    snap_probe_sent.delete();
    snap_req_at.delete();
    snap_ans_at.delete();
    snap_reported.delete();
    frame_op_at.delete();
    frame_op_stalled.delete();
    for (int q = 0; q < NumQp; q++) begin
      pend[q].delete();
      decisions[q].delete();
      triggers[q].delete();
      exp_nack[q].delete();
      live[q] = 0;
      hold_until[q] = 0;
      last_arrival_at[q] = -1000;
      probes_queued[q] = 0;
      answering[q] = 0;
      follows_left[q] = 0;
      arrivals_queued[q] = 0;
    end
    frame_ev = '0;
    plane_ptr = 0;
    sack_frames = 0;
    nack_frames = 0;
    reply_frames = 0;
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic setup(int qps);
    for (int q = 0; q < qps; q++) qp_state(q, QpReady);
  endtask

  // ---------------------------------------------------------------------
  // tests

  task automatic random_traffic(int count);
    for (int i = 0; i < count; i++) begin
      int q = rng.below(num_qps);
      int roll = rng.below(100);
      if (roll < 97 - probe_pct) begin
        if (probes_queued[q] > 0 || answering[q] || cycle < hold_until[q]) begin
          @(posedge clk);
          continue;
        end
        push_arrival(make_arrival(q, random_kind()));
      end else if (roll < 97) begin
        // a probe waits until the QP's arrivals have gone through
        if (arrivals_queued[q] > 0 || probes_queued[q] > 0 || answering[q] ||
            cycle < last_arrival_at[q] + 24) begin
          @(posedge clk);
          continue;
        end
        hdr_q.push_back(make_hdr(OpRprobe, q, EpPathProbe));
        probes_queued[q]++;
      end else if (roll < 99) begin
        hdr_q.push_back(make_hdr(OpEpReq, 0, EpPathProbe));
      end else begin
        hdr_q.push_back(make_hdr(OpEpReq, 0, EpPortStatus));
      end
      if (rng.chance(400_000)) @(posedge clk);
      while (arr_q.size() > 16) @(posedge clk);
      if (reset_at > 0 && cycle >= reset_at) begin
        reset_at = 0;
        reset_dut();
        setup(num_qps);
      end
    end
  endtask

  task automatic test_random();
    setup(num_qps);
    for (int round = 0; round < 4; round++) begin
      random_traffic(budget / 4);
      // return planes with room first, then any plane that is up
      quiesce();
      case (round)
        0: egress_high <= NumPlanes'(1);
        1: begin
          egress_high <= '1;
          plane_up <= ~NumPlanes'(2);
        end
        default: begin
          egress_high <= '0;
          plane_up <= '1;
        end
      endcase
      wait_cycles(2);
    end
    quiesce();
    check_drained("random");
    check_stats();
  endtask

  // thresholds, timeout and each immediate trigger, one at a time
  task automatic test_directed();
    int q = 0;
    longint count_before;
    more_ppm = 0;
    setup(4);
    // packet threshold
    for (int i = 0; i < glb.sack_pkt_thresh; i++) begin
      arrival_t a = make_arrival(q, ArrNew);
      a.len  = 13'd100;
      a.hole = 0;
      push_arrival(a);
    end
    quiesce();
    // byte threshold with full-size packets
    for (int i = 0; i < 3; i++) begin
      arrival_t a = make_arrival(q, ArrNew);
      a.len  = 13'd4096;
      a.hole = 0;
      push_arrival(a);
    end
    quiesce();
    // a lone placed-through move is reported by the timeout
    count_before = timeout_sacks;
    push_arrival(make_arrival(q, ArrPlaced));
    quiesce();
    if (timeout_sacks != count_before + 1) fail("a lone change was not reported by the timeout");
    // immediate triggers; a new hole waits for the timeout
    count_before = trigger_sacks;
    push_arrival(make_arrival(1, ArrDup));
    quiesce();
    if (trigger_sacks != count_before + 1) fail("a duplicate did not send a SACK at once");
    count_before = timeout_sacks;
    begin
      arrival_t a = make_arrival(1, ArrNew);
      a.hole = 1;
      push_arrival(a);
    end
    quiesce();
    if (timeout_sacks != count_before + 1) fail("a new hole was not left to the timeout");
    count_before = trigger_sacks;
    push_arrival(make_arrival(1, ArrMprChg));
    quiesce();
    if (trigger_sacks != count_before + 1) fail("an MPR change did not send a SACK at once");
    // a snapshot that leaves blocks pending brings one more SACK after the timeout
    count_before = timeout_sacks;
    force_more = 1;
    push_arrival(make_arrival(1, ArrDup));
    quiesce();
    if (timeout_sacks != count_before + 1 || more_changes != 1)
      fail("blocks left pending were not reported by the timeout");
    hdr_q.push_back(make_hdr(OpRprobe, 2, EpPathProbe));
    probes_queued[2]++;
    quiesce();
    if (probe_sacks != 1) fail("a reliability probe was not answered");
    // blocks left pending by a probe's answer are reported at once
    force_more = 2;
    hdr_q.push_back(make_hdr(OpRprobe, 2, EpPathProbe));
    probes_queued[2]++;
    quiesce();
    if (probe_sacks != 2 || follow_sacks != 2 || more_changes != 1)
      fail($sformatf("a probe's answer: %0d probe SACKs, %0d after them, %0d changes", probe_sacks,
                     follow_sacks, more_changes));
    // NACKs and endpoint replies
    for (int i = 0; i < 6; i++) push_arrival(make_arrival(3, ArrNack));
    for (int i = 0; i < 3; i++) hdr_q.push_back(make_hdr(OpEpReq, 0, EpPathProbe));
    quiesce();
    if (nack_frames != 6 || reply_frames != 3) fail("NACKs or endpoint replies missing");
    // a change after a SACK that overtook the QP's timer
    for (int i = 0; i < 3; i++) begin
      push_arrival(make_arrival(q, ArrPlaced));
      wait_cycles(glb.sack_timeout / 3);
      push_arrival(make_arrival(q, ArrDup));
      wait_cycles(glb.sack_timeout / 3);
      push_arrival(make_arrival(q, ArrPlaced));
      wait_cycles(2 * glb.sack_timeout);
    end
    quiesce();
    check_drained("directed");
    check_stats();
  endtask

  // arrivals that stay below every threshold
  task automatic quiet_arrivals(int q, int count);
    for (int i = 0; i < count; i++) begin
      arrival_t a = make_arrival(q, ArrNew);
      a.len  = 13'd100;
      a.hole = 0;
      push_arrival(a);
    end
    while (arr_q.size() > 0 || arr_valid) @(posedge clk);
    wait_cycles(20);
  endtask

  // A QP in error or reset sends no SACK, whatever it had pending, and the
  // first SACK after QpReady carries sequence 0.
  task automatic test_qp_reset();
    longint sacks_before;
    more_ppm = 0;
    setup(4);

    // a timeout SACK pending when the QP stops
    quiet_arrivals(0, 3);
    stop_qp(0);
    wait_cycles(2 * glb.sack_timeout + 200);
    qp_state(0, QpReady);
    quiet_arrivals(0, 3);
    quiesce();
    if (sacks[0] != 1) fail($sformatf("QP 0: %0d SACKs after QpReady, expected 1", sacks[0]));

    // made ready again and changed within the first change's timeout
    quiet_arrivals(1, 3);
    stop_qp(1);
    qp_state(1, QpReady);
    quiet_arrivals(1, 2);
    quiesce();
    if (sacks[1] != 1) fail($sformatf("QP 1: %0d SACKs after QpReady, expected 1", sacks[1]));

    // arrivals and a probe that reach the engine after the error; the NACK still goes out
    quiet_arrivals(2, 3);
    qp_state(2, QpError);
    push_arrival(make_arrival(2, ArrNew));
    push_arrival(make_arrival(2, ArrDup));
    push_arrival(make_arrival(2, ArrMprChg));
    push_arrival(make_arrival(2, ArrPlaced));
    push_arrival(make_arrival(2, ArrNack));
    hdr_q.push_back(make_hdr(OpRprobe, 2, EpPathProbe));
    probes_queued[2]++;
    while (arr_q.size() > 0 || arr_valid || hdr_q.size() > 0 || hdr_valid) @(posedge clk);
    wait_cycles(rng.between(100, 300));
    qp_state(2, QpReset);
    wait_cycles(2 * glb.sack_timeout + 200);
    if (exp_nack[2].size() != 0) fail("QP 2: the NACK after the error was not sent");

    // blocks left pending by the last SACK before the error
    sacks_before = sacks[3];
    force_more = 1;
    push_arrival(make_arrival(3, ArrDup));
    while (sacks[3] == sacks_before) @(posedge clk);
    stop_qp(3);
    wait_cycles(2 * glb.sack_timeout + 200);

    // new connections report from sequence 0
    for (int q = 1; q < 4; q++) begin
      qp_state(q, QpReady);
      quiet_arrivals(q, 2);
      push_arrival(make_arrival(q, ArrDup));
    end
    quiesce();
    for (int q = 1; q < 4; q++)
      if (sacks[q] != 1) fail($sformatf("QP %0d: %0d SACKs after QpReady, expected 1", q, sacks[q]));
    check_drained("qp_reset");
    check_stats();
  endtask

  // more CE-marked packets than the counts hold, then a probe
  // The time input is held during the stream. At one arrival every two cycles
  // the timeout, at most 65,535 cycles, would otherwise report the QP before
  // its counts could reach the limit.
  task automatic test_saturate();
    int q = 0;
    int sent = 0;
    int waited = 0;
    int expect_count;
    more_ppm = 0;
    setup(1);
    hold_now = 1;
    for (int i = 0; i < CountMax + 65; i++) begin
      arrival_t a = make_arrival(q, ArrNew);
      a.hole = 0;
      a.len = 13'd64;
      a.ecn_ce = 1;
      push_arrival(a);
      sent++;
      if (arr_q.size() > 64) @(posedge clk);
      while (arr_q.size() > 256) @(posedge clk);
    end
    while (arr_q.size() > 0 || arr_valid) @(posedge clk);
    hold_now = 0;
    if (sack_frames != 0) fail($sformatf("%0d SACKs before the probe", sack_frames));

    // the probe waits until the last arrival has gone through
    while (cycle < last_arrival_at[q] + 24) @(posedge clk);
    hdr_q.push_back(make_hdr(OpRprobe, q, EpPathProbe));
    probes_queued[q]++;
    while (probe_sacks == 0) begin
      @(posedge clk);
      if (++waited > 1000) begin
        fail("the probe was not answered");
        break;
      end
    end

    expect_count = sent > CountMax ? CountMax : sent;
    if (sack_frames != 1 || probe_sacks != 1)
      fail($sformatf("%0d SACKs (%0d probe), expected one probe SACK", sack_frames, probe_sacks));
    if (int'(last_cc[q].pkt_count) != expect_count || int'(last_cc[q].ecn_count) != expect_count) begin
      fail($sformatf(
           "CC_STATE after %0d marked packets: pkt %0d ecn %0d, expected %0d %0d",
           sent,
           last_cc[q].pkt_count,
           last_cc[q].ecn_count,
           expect_count,
           expect_count
           ));
    end
    wait_cycles(200);
    check_drained("saturate");
    check_stats();
  endtask

  // the longest coalescing run with the time input running
  // The run opens with a change that follows a SACK decided while the QP's
  // timer ran, and its timeout SACK must still come one timeout after that
  // change. At the longest timeout and one arrival per slot the run holds
  // about half the count limit.
  task automatic test_longest_window();
    int q = 0;
    int waited = 0;
    longint sacks_before;
    arrival_t a;
    more_ppm = 0;
    setup(1);

    // arm the entry, then clear dirty with a duplicate
    push_arrival(make_arrival(q, ArrPlaced));
    a = make_arrival(q, ArrDup);
    a.ecn_ce = 1;
    push_arrival(a);
    while (sack_frames == 0) begin
      @(posedge clk);
      if (++waited > 1000) begin
        fail("the duplicate was not answered");
        return;
      end
    end

    // marked packets at the full rate until the timeout SACK
    sacks_before = sacks[q];
    waited = 0;
    while (sacks[q] == sacks_before) begin
      while (arr_q.size() < 32) begin
        a = make_arrival(q, ArrNew);
        a.hole = 0;
        a.len = 13'd64;
        a.ecn_ce = 1;
        push_arrival(a);
      end
      @(posedge clk);
      if (++waited > glb.sack_timeout + 1000) begin
        fail("no timeout SACK within one timeout of the first change");
        return;
      end
    end
    if (timeout_sacks != 1) fail($sformatf("%0d timeout SACKs, expected 1", timeout_sacks));
    if (last_run_pkts[q] < 3 * glb.sack_timeout / 8) begin
      fail($sformatf("run of %0d packets, less than three quarters of a timeout at one per slot",
                     last_run_pkts[q]));
    end
    if (last_run_pkts[q] >= CountMax) begin
      fail($sformatf("run of %0d packets reached the count limit", last_run_pkts[q]));
    end
    if (last_cc[q].ecn_count != last_run_pkts[q]) begin
      fail($sformatf("ECN count %0d after %0d marked packets", last_cc[q].ecn_count, last_run_pkts[q]));
    end

    $display("feedback longest_window: timeout SACK covered %0d marked packets in %0d cycles",
             last_run_pkts[q], cycle - last_first_change[q]);

    // the rest goes out with a probe
    while (arr_q.size() > 0 || arr_valid) @(posedge clk);
    while (cycle < last_arrival_at[q] + 24) @(posedge clk);
    hdr_q.push_back(make_hdr(OpRprobe, q, EpPathProbe));
    probes_queued[q]++;
    waited = 0;
    while (probe_sacks == 0) begin
      @(posedge clk);
      if (++waited > 1000) begin
        fail("the probe was not answered");
        break;
      end
    end
    wait_cycles(200);
    check_drained("longest_window");
    check_stats();
  endtask

  // A change that follows a SACK decided while the QP's timer ran must be
  // reported one timeout after that change. The first change starts the
  // timer, a SACK at once (kinds 0 to 4) or a stop and restart of the QP
  // (kind 5) clears it, or nothing does (kind 6), and then the second change
  // comes well within the first change's timeout.
  task automatic race_change(int q, int kind, int first_gap, int second_gap);
    arrival_t a;
    push_arrival(make_arrival(q, ArrPlaced));
    wait_cycles(first_gap);
    case (kind)
      0: push_arrival(make_arrival(q, ArrDup));
      1: push_arrival(make_arrival(q, ArrMprChg));
      2: begin
        for (int i = 0; i < glb.sack_pkt_thresh; i++) begin
          a = make_arrival(q, ArrNew);
          a.len = 13'd100;
          a.hole = 0;
          push_arrival(a);
        end
      end
      3: begin
        for (int i = 0; i < 3; i++) begin
          a = make_arrival(q, ArrNew);
          a.len = 13'd4096;
          a.hole = 0;
          push_arrival(a);
        end
      end
      4: begin
        while (arrivals_queued[q] > 0 || cycle < last_arrival_at[q] + 24) @(posedge clk);
        hdr_q.push_back(make_hdr(OpRprobe, q, EpPathProbe));
        probes_queued[q]++;
      end
      5: begin
        stop_qp(q);
        qp_state(q, QpReady);
      end
      default: begin
      end
    endcase
    wait_cycles(second_gap);
    while (probes_queued[q] > 0 || answering[q] || cycle < hold_until[q]) @(posedge clk);
    if ((q + kind) % 2 == 0) begin
      push_arrival(make_arrival(q, ArrPlaced));
    end else begin
      a = make_arrival(q, ArrNew);
      a.len = 13'd100;
      a.hole = 0;
      push_arrival(a);
    end
    races++;
  endtask

  // Five QPs race at once with staggered starts, so that their timers overlap
  // and entries leave the timer list at its head, in its middle and at its
  // tail. Every first and second change lies within one timeout, so a second
  // change that waited for the first change's timer would be late by at least
  // a quarter of a timeout, far beyond TimeoutLate.
  task automatic test_timer_race();
    int timeout = glb.sack_timeout;
    more_ppm = 0;
    setup(5);
    for (int round = 0; round < 14; round++) begin
      for (int i = 0; i < 5; i++) begin
        automatic int q = i;
        automatic int kind = (round + i) % 7;
        automatic int first_gap = (round / 7 + i) % 2 == 0 ? timeout / 10 : timeout / 5;
        automatic int second_gap = (round + i) % 2 == 0 ? timeout / 10 : timeout / 4;
        fork
          begin
            wait_cycles(q * timeout / 10);
            race_change(q, kind, first_gap, second_gap);
          end
        join_none
      end
      wait fork;
      quiesce();
    end
    check_drained("timer_race");
    check_stats();
  endtask

  // ---------------------------------------------------------------------
  // main

  initial begin
    int seed;
    rng  = new();
    seed = int'(plusarg_int("seed", -1));
    if (seed < 0) seed = int'($urandom);
    rng.set_seed(64'(seed));
    test_name = plusarg_string("test", "random");
    bp_ppm = int'(plusarg_int("bp_ppm", 200_000));
    more_ppm = int'(plusarg_int("more_ppm", 100_000));
    budget = int'(plusarg_int("budget", 3000));
    arr_ppm = int'(plusarg_int("arr_ppm", 800_000));
    probe_pct = int'(plusarg_int("probe_pct", 3));
    consistent = plusarg_int("consistent", 0) != 0;
    num_qps = int'(plusarg_int("qps", 8));
    reset_at = plusarg_int("reset_at", 0);
    trigger_bound = int'(plusarg_int("trigger_bound", 100_000));
    glb = '0;
    glb.plane_enable = '1;
    glb.sack_pkt_thresh = 8'(plusarg_int("pkt_thresh", 6));
    glb.sack_byte_thresh_kb = 16'(plusarg_int("byte_kb", 8));
    glb.sack_timeout = 16'(plusarg_int("timeout", 200));
    now = TsW'(plusarg_int("now_start", 0));
    wait_cycles(3);
    reset_dut();
    case (test_name)
      "random": test_random();
      "directed": test_directed();
      "qp_reset": test_qp_reset();
      "saturate": test_saturate();
      "longest_window": test_longest_window();
      "timer_race": test_timer_race();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display(
        "feedback %s: %0d arrivals, %0d SACKs (%0d trigger, %0d timeout, %0d probe, %0d after a probe), %0d NACKs, %0d replies",
        test_name, arrivals, sack_frames, trigger_sacks, timeout_sacks, probe_sacks, follow_sacks,
        nack_frames, reply_frames);
    $display("feedback %s: %0d answers of a probe went on under the coalescing rules", test_name,
             answers_cut);
    $display("feedback %s: %0d races; latest timeout SACK %0d cycles past the timeout (bound %0d)",
             test_name, races, worst_late, TimeoutLate);
    finish_test();
  end

endmodule
