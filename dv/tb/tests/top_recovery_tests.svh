// stale SACK, resource burst, stalled completion and retransmit offer tests
// of top_tb, selected by +test=NAME

task automatic run_recovery_test(string name, output bit found);
  found = 1;
  case (name)
    "reset_one_side_stale": test_reset_one_side_stale();
    "stale_sack_inject": test_stale_sack_inject();
    "resource_burst": test_resource_burst();
    "stalled_cqe": test_stalled_cqe();
    "rtx_offer_isolation": test_rtx_offer_isolation();
    default: found = 0;
  endcase
endtask

// keeps a copy of the newest SACK of one direction to one QP
class keep_sack extends lug_tb_frame_filter;
  int direction;
  bit [23:0] qpn;
  bit active = 1;
  lug_tb_frame kept;

  virtual function bit drop(int direction, lug_tb_frame frame);
    if (!active || direction != this.direction || frame.opcode() != WireSack) return 0;
    if (frame.dest_qp() != qpn) return 0;
    kept = frame.copy();
    return 0;
  endfunction
endclass

// drops every data frame of one direction to the QPs named while active
class drop_data_to_qps extends lug_tb_frame_filter;
  int direction;
  bit qpns[int];
  bit active = 1;
  longint dropped = 0;

  virtual function bit drop(int direction, lug_tb_frame frame);
    if (!active || direction != this.direction || !frame.is_data()) return 0;
    if (!qpns.exists(int'(frame.dest_qp()))) return 0;
    dropped++;
    return 1;
  endfunction
endclass

// a's tracker drop row: SACKs beyond the next PSN, SACKs for a QP not ready
task automatic read_sack_drops(int side, output longint beyond, output longint closed);
  bit [511:0] row;
  sw[side].table_read(UnitTracker, TableStats, 'h80001, row);
  closed = longint'(row[31:0]);
  beyond = longint'(row[63:32]);
endtask

// Makes a's half of a QP pair ready again from start_psn after a reset of a
// alone. The new flow's responder is b's QP, which keeps the earlier
// connection.
task automatic remake_requester(int qp, int start_psn, int retry_limit, int ack_timeout,
                                output lug_ref_flow flow);
  qp_pair pair = pairs[qp];
  lug_ref_flow earlier = pair.flow[0];
  lug_ref_qp_cfg cfg = new();
  pair.qpc[0].tx_start_psn = psn_t'(start_psn);
  pair.qpc[0].rx_start_psn = psn_t'(start_psn);
  pair.qpc[0].retry_limit = 4'(retry_limit);
  pair.qpc[0].ack_timeout = 16'(ack_timeout);
  program_qp(pair, 0, 0);
  cfg.name = $sformatf("qp %0d a>b new", qp);
  cfg.mtu = earlier.cfg.mtu;
  cfg.mpr_max = earlier.cfg.mpr_max;
  cfg.imm_ring_log2 = earlier.cfg.imm_ring_log2;
  cfg.ack_req_all = earlier.cfg.ack_req_all;
  cfg.retry_limit = retry_limit;
  cfg.requester_instance = 0;
  cfg.responder_instance = 1;
  cfg.requester_qpn = earlier.cfg.requester_qpn;
  cfg.responder_qpn = earlier.cfg.responder_qpn;
  cfg.window_base = earlier.cfg.window_base;
  cfg.window_len = earlier.cfg.window_len;
  cfg.window_rkey = earlier.cfg.window_rkey;
  cfg.start_psn = psn_t'(start_psn);
  flow = sb.add_flow(cfg);
  sb.keep_responder(flow, earlier);
  for (int path = 0; path < paths_per_profile[0]; path++)
    sb.add_path(flow, profile_plane[0][path], profile_ev[0][path], PathGood);
  sb.set_retry_bound(flow, ack_timeout, TickCycles, AckLinear, AckCapTicks, 20_000);
  pair.flow[0] = flow;
  pair.local_next[0] = source_base(0, qp);
  pair.remote_next[0] = window_base(1, qp);
  sw[0].qp_state(qp, QpStateReady);
endtask

// b's QP holds cumulative ack 0x2C0 when a's QP alone is reset and made ready
// from PSN 0. B takes the new PSNs for duplicates and SACKs 0x2C0, beyond a's
// next PSN, so a must drop and count every such SACK, and its Writes can only
// end by the retry limit, never with a success CQE.
task automatic test_reset_one_side_stale();
  lug_ref_flow earlier;
  lug_ref_flow flow;
  longint beyond_before;
  longint closed_before;
  longint beyond_after;
  longint closed_after;
  longint duplicates;
  bit [1:0] state;
  int old_start = 24'h280;
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusRetry);
  // b to a starts at 0, the start that a's reset gives its responder, so that
  // direction stays one connection on both sides
  setup_pair(0, 2'd0, 0, .start_psn_ab(old_start), .start_psn_ba(0));
  earlier = pairs[0].flow[0];
  void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  wait_done(200_000);
  $display("first connection: b's cumulative ack %06h", sb.model.psn_of(earlier, earlier.rsp_cum));
  if (sb.model.psn_of(earlier, earlier.rsp_cum) != 24'h2c0)
    fail("b's cumulative ack did not reach 0x2C0 in the first connection");

  // a alone to error, reset and ready from PSN 0
  checking = 0;
  sw[0].qp_state(0, QpStateError);
  u_top.wait_cycles(4000);
  sw[0].qp_state(0, QpStateReset);
  u_top.wait_cycles(200);
  checking = 1;
  read_sack_drops(0, beyond_before, closed_before);
  duplicates = earlier.duplicates;
  remake_requester(0, 0, 3, 8, flow);
  void'(post(0, 0, 4096, 0));
  void'(post(0, 0, 8192, 1));
  sw[0].ring_sq(0);
  wait_done(200_000);

  read_sack_drops(0, beyond_after, closed_after);
  $display("%s", $sformatf({"new connection: %0d PSNs sent, %0d retransmits, %0d duplicates at b, %0d stale ",
            "SACKs at a; a counted %0d beyond the next PSN and %0d for a QP not ready"},
           flow.sent_end, flow.retransmits_seen, earlier.duplicates - duplicates,
           flow.sacks_beyond, beyond_after - beyond_before, closed_after - closed_before));
  if (earlier.duplicates == duplicates) fail("b took no new PSN for a duplicate");
  if (flow.sacks_beyond == 0) fail("no SACK of the first connection reached a");
  if (beyond_after - beyond_before == 0)
    fail("a counted no SACK beyond its next PSN");
  // those that arrive once the QP is in error count as for a QP not ready
  if (beyond_after - beyond_before + closed_after - closed_before != flow.sacks_beyond)
    fail($sformatf("a counted %0d SACKs beyond its next PSN and %0d for a QP not ready, %0d arrived",
                   beyond_after - beyond_before, closed_after - closed_before, flow.sacks_beyond));
  if (flow.cum != 0 || flow.placed != 0) fail("a SACK moved the new connection's ack");
  if (!flow.error) fail("the new connection did not go to error");
  else if (flow.error_status != StatusRetry)
    fail($sformatf("the new connection ended with status %02h, expected %02h", flow.error_status,
                   StatusRetry));
  if (sb.counts.cqes_by_status[0][StatusSuccess[3:0]] != 1)
    fail($sformatf("%0d success CQEs at a, expected the first connection's one",
                   sb.counts.cqes_by_status[0][StatusSuccess[3:0]]));
  sw[0].read_qp_state(0, state);
  if (state != QpStateError) fail($sformatf("a's QP_STATE reads %0d, expected error", state));
  finish();
endtask

// A SACK of the first connection of QP 0 is kept, both sides are reset and
// made ready 2^23 + 0x100 PSNs past the old next PSN, and the SACK is
// injected into a's receive plane while the new Writes wait for their own
// SACKs, which the fabric holds 4,000 cycles. The requester must drop and
// count it, and so must it when only its placed-through PSN lies beyond, and
// every Write must complete once.
task automatic test_stale_sack_inject();
  keep_sack keeper = new();
  lug_tb_path_cfg late = new();
  lug_ref_flow earlier;
  lug_ref_flow flow;
  lug_tb_frame stale;
  lug_tb_frame partial;
  longint beyond_before;
  longint closed_before;
  longint beyond_after;
  longint closed_after;
  longint injected_at;
  longint checked;
  longint received;
  int old_next;
  int restart;
  int messages = 4;
  define_profile(0, 8, 0, Planes);
  start();
  setup_pair(0, 2'd0, 0);
  earlier = pairs[0].flow[0];
  keeper.direction = DirBToA;
  keeper.qpn = earlier.cfg.requester_qpn;
  u_top.u_fabric.model.filters.push_back(keeper);
  for (int index = 0; index < 2; index++) void'(post(0, 0, 16 * 1024, 0));
  sw[0].ring_sq(0);
  wait_done(200_000);
  u_top.wait_cycles(2000);
  keeper.active = 0;
  old_next = int'(sb.model.psn_of(earlier, earlier.posted_end));
  if (keeper.kept == null) begin
    fail("no SACK of the first connection was kept");
    finish();
    return;
  end
  stale = keeper.kept;
  $display("kept SACK: cumulative ack %06h, placed-through %06h, old next PSN %06h",
           be_value(stale.data, RequestOffset, 3), be_value(stale.data, RequestOffset + 4, 3),
           old_next);

  // the reuse rule: both sides, a new start at least 2^23 from the old next PSN
  checking = 0;
  for (int side = 0; side < Sides; side++) sw[side].qp_state(0, QpStateError);
  u_top.wait_cycles(4000);
  for (int side = 0; side < Sides; side++) sw[side].qp_state(0, QpStateReset);
  u_top.wait_cycles(200);
  sb.drop_flows();
  pairs.delete();
  checking = 1;
  restart = (old_next + (1 << 23) + 'h100) % (1 << 24);
  setup_pair(0, 2'd0, 0, .ack_timeout(256), .start_psn_ab(restart), .start_psn_ba(restart));
  flow = pairs[0].flow[0];
  late.delay = 4000;
  for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirBToA, plane, AnyEntropy, late);
  read_sack_drops(0, beyond_before, closed_before);
  for (int index = 0; index < messages; index++) void'(post(0, 0, 8 * 1024, 0));
  sw[0].ring_sq(0);
  while (flow.sent_end < 8 && u_top.cycle < 400_000) u_top.wait_cycles(4);

  // the kept frame goes through with the default delay
  u_top.u_fabric.model.clear_paths();
  u_top.u_fabric.model.ingress(DirBToA, stale.plane, stale.copy(), u_top.cycle);
  injected_at = u_top.cycle;
  for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirBToA, plane, AnyEntropy, late);
  checked = sb.cqes_checked;
  received = sb.counts.sacks_received;
  u_top.wait_cycles(1500);
  read_sack_drops(0, beyond_after, closed_after);
  $display("stale SACK injected at cycle %0d: a counted %0d beyond the next PSN, %0d for a QP not ready; model saw %0d",
           injected_at, beyond_after - beyond_before, closed_after - closed_before,
           flow.sacks_beyond);
  if (flow.sacks_beyond != 1) fail("the injected SACK did not reach a's receive port once");
  if (beyond_after - beyond_before != 1)
    fail($sformatf("a counted %0d SACKs beyond its next PSN, expected 1",
                   beyond_after - beyond_before));
  if (sb.counts.sacks_received - received != 1)
    fail("a SACK of the new connection arrived before the check, so the case was not reached");
  if (sb.cqes_checked != checked) fail("a CQE was written after the stale SACK");
  if (sb.counts.retransmits != 0) fail("a retransmit followed the stale SACK");

  // the same frame with the new start as cumulative ack and no bitmask, so
  // only its placed-through PSN lies beyond the next PSN
  partial = stale.copy();
  be_put(partial.data, RequestOffset, 3, 128'(sb.model.psn_of(flow, 0)));
  be_put(partial.data, RequestOffset + 8, 3, 128'(sb.model.psn_of(flow, 0)));
  be_put(partial.data, RequestOffset + 12, 8, 128'(0));
  partial.seal();
  u_top.u_fabric.model.clear_paths();
  u_top.u_fabric.model.ingress(DirBToA, stale.plane, partial, u_top.cycle);
  for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirBToA, plane, AnyEntropy, late);
  u_top.wait_cycles(1000);
  read_sack_drops(0, beyond_after, closed_after);
  $display("placed-through alone beyond: a counted %0d SACKs beyond the next PSN in all", beyond_after - beyond_before);
  if (flow.sacks_beyond != 2) fail("the second injected SACK did not reach a's receive port once");
  if (beyond_after - beyond_before != 2)
    fail($sformatf("a counted %0d SACKs beyond its next PSN after the second, expected 2",
                   beyond_after - beyond_before));
  if (sb.counts.sacks_received - received != 2)
    fail("a SACK of the new connection arrived before the second check");
  if (sb.cqes_checked != checked) fail("a CQE was written after the second stale SACK");
  if (sb.counts.retransmits != 0) fail("a retransmit followed the second stale SACK");

  wait_done(200_000);
  u_top.u_fabric.model.clear_paths();
  if (sb.counts.cqes_by_status[0][StatusSuccess[3:0]] != 2 + messages)
    fail($sformatf("%0d success CQEs at a, expected %0d",
                   sb.counts.cqes_by_status[0][StatusSuccess[3:0]], 2 + messages));
  finish();
endtask

// B's pool is held whole by 64 QPs, as in top_resource_retry, when QP 64
// sends a burst of 64 packets, each refused with a resource NACK. With a
// backoff of 4,096 cycles, longer than the burst, the burst is one backoff
// round and costs one count against a resource retry limit of 3. The pool is
// freed once the burst has been refused, so the QP must not enter error and
// every Write must complete.
task automatic test_resource_burst();
  int holders = int'(lug_cfg_pkg::NumBlocks) / 2;
  int qp = holders;
  int burst = 64;
  int limit = int'(plusarg_int("resource_limit", 3));
  int ack_timeout = 256;
  int backoff = ack_timeout / 4 * TickCycles;
  drop_psn_zero filter = new();
  lug_ref_flow flow;
  longint start_cycle;
  longint first_nack = -1;
  longint last_first_round = -1;
  longint released_at;
  int round_nacks = 0;
  int nacks = 0;
  int retransmits = 0;
  bit [1:0] state;
  define_profile(0, Planes, 0, Planes);
  quick_setup();
  start();
  filter.direction = DirAToB;
  u_top.u_fabric.model.filters.push_back(filter);
  for (int index = 0; index < holders; index++) begin
    setup_pair(index, 2'd0, 0, .ack_timeout(60_000));
    filter.qpns[int'(sw[1].qpn(index))] = 1;
  end
  setup_pair(qp, 2'd0, 0, .ack_timeout(ack_timeout), .init_window_kb(256),
             .resource_retry_limit(limit));
  flow = pairs[qp].flow[0];

  // each holder's PSN 64 takes a second block while PSN 0 never arrives
  for (int index = 0; index < holders; index++) begin
    void'(post(0, index, 64 * 1024 + 1, 0));
    sw[0].ring_sq(index);
  end
  start_cycle = u_top.cycle;
  begin
    int reached = 0;
    while (reached < holders && u_top.cycle - start_cycle < 200_000) begin
      reached = 0;
      for (int index = 0; index < holders; index++)
        reached += pairs[index].flow[0].arrivals.exists(64);
      u_top.wait_cycles(64);
    end
    $display("cycle %0d: PSN 64 of %0d of %0d holders arrived", u_top.cycle, reached, holders);
    if (reached < holders) fail("the holders did not all reach block 1");
  end
  for (int index = 0; index < holders; index++) begin
    sb.model.set_error(pairs[index].flow[0], StatusFlushed, 0);
    sw[0].qp_state(index, QpStateError);
  end
  start_cycle = u_top.cycle;
  while (u_top.cycle - start_cycle < 60_000) begin
    bit flushed = 1;
    for (int index = 0; index < holders; index++)
      if (pairs[index].flow[0].requester_cqes.size() != 0) flushed = 0;
    if (flushed) break;
    u_top.wait_cycles(64);
  end
  u_top.wait_cycles(2000);

  // the burst, refused whole while b's holders keep their blocks
  sb.tracing = 1;
  for (int index = 0; index < 8; index++) void'(post(0, qp, 8 * 1024, 0));
  sw[0].ring_sq(qp);
  start_cycle = u_top.cycle;
  while (u_top.cycle - start_cycle < backoff) begin
    if (sb.counts.flow_nacks_received.exists(flow.id) &&
        sb.counts.flow_nacks_received[flow.id][ReasonResource] >= burst)
      break;
    u_top.wait_cycles(8);
  end
  released_at = u_top.cycle;
  for (int index = 0; index < holders; index++) begin
    pairs[index].flow[0].rsp_closed = 1;
    sw[1].qp_state(index, QpStateError);
  end
  wait_done(200_000);

  foreach (sb.trace[index]) begin
    lug_ref_trace_entry entry = sb.trace[index];
    if (entry.side != 0 || entry.dest_qpn != (entry.transmit ? flow.cfg.responder_qpn :
                                                               flow.cfg.requester_qpn))
      continue;
    if (entry.kind == FrameNack && !entry.transmit && entry.reason == ReasonResource) begin
      nacks++;
      if (first_nack < 0) first_nack = entry.last_beat;
      if (entry.last_beat < first_nack + backoff) begin
        round_nacks++;
        last_first_round = entry.last_beat;
      end
    end
    if (entry.kind == FrameData && entry.transmit && entry.rtx) retransmits++;
  end
  $display("%s", $sformatf({"burst of %0d PSNs: %0d resource NACKs, %0d within the first backoff of %0d cycles ",
            "(last %0d cycles after the first), pool freed %0d cycles after the first; ",
            "%0d retransmits; error %0d status %02h"},
           flow.posted_end, nacks, round_nacks, backoff, last_first_round - first_nack,
           released_at - first_nack, retransmits, flow.error, flow.error_status));
  if (round_nacks < burst)
    fail($sformatf("%0d resource NACKs within the first backoff round, expected %0d", round_nacks,
                   burst));
  if (retransmits < burst) fail($sformatf("%0d retransmits, expected %0d", retransmits, burst));
  if (flow.error)
    fail($sformatf("the refused QP went to error with status %02h, resource retry limit %0d",
                   flow.error_status, limit));
  sw[0].read_qp_state(qp, state);
  if (state != QpStateReady) fail($sformatf("the refused QP's state reads %0d", state));
  finish();
endtask

// A's descriptor writes (its CQEs) are held for 50,000 cycles while 64 QPs
// send Writes and WriteIMMs both ways. Every CQE must then come exactly once
// and in order, and no CQE, event or doorbell may be dropped.
task automatic test_stalled_cqe();
  int qps = 64;
  int hold = int'(plusarg_int("hold_cycles", 50_000));
  int rounds = 4;
  longint writes;
  longint held_at;
  int waiting = 0;
  bit [511:0] row;
  define_profile(0, 8, 0, Planes);
  quick_setup();
  start();
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'(qp % 3), 0);

  u_top.u_desc_mem_a.cfg.aw_ready_ppm = 0;
  u_top.u_desc_mem_a.cfg.w_ready_ppm = 0;
  held_at = u_top.cycle;
  writes = u_top.u_desc_mem_a.write_count;
  for (int round = 0; round < rounds; round++) begin
    for (int qp = 0; qp < qps; qp++) begin
      int mtu = pairs[qp].qpc[0].mtu_bytes();
      for (int index = 0; index < 2; index++)
        void'(post(0, qp, random_length(mtu), rng.below(10) < 3, int'(rng.below(100))));
      sw[0].ring_sq(qp);
      if (qp % 4 == 0) begin
        void'(post(1, qp, random_length(mtu), 1));
        sw[1].ring_sq(qp);
      end
    end
    u_top.wait_cycles(hold / rounds);
  end
  while (u_top.cycle - held_at < hold) u_top.wait_cycles(16);

  foreach (sb.model.flows[id]) begin
    lug_ref_flow flow = sb.model.flows[id];
    if (flow.cfg.requester_instance == 0) waiting += flow.requester_cqes.size();
    else waiting += flow.responder_cqes.size();
  end
  $display("cycle %0d: %0d CQEs of a due and not written after %0d cycles of hold", u_top.cycle,
           waiting, u_top.cycle - held_at);
  if (u_top.u_desc_mem_a.write_count != writes) fail("a descriptor write was taken in the hold");
  if (waiting < qps) fail($sformatf("only %0d CQEs were held back", waiting));
  u_top.u_desc_mem_a.cfg.aw_ready_ppm = 1_000_000;
  u_top.u_desc_mem_a.cfg.w_ready_ppm = 1_000_000;
  wait_done(300_000);
  if (!all_done()) begin
    sw[0].table_read(UnitTracker, TableStats, 'h80000, row);
    $display("a's tracker unit row %096h", row[383:0]);
    sw[0].table_read(UnitTracker, TableStats, 'h80001, row);
    $display("a's tracker drop row %064h", row[255:0]);
    sw[0].table_read(UnitSched, TableStats, 'h10000, row);
    $display("a's scheduler unit row %0128h", row);
    sw[0].table_read(UnitWork, TableStats, 'h10000, row);
    $display("a's work unit row %0128h", row);
    $display("a's descriptor memory: %0d writes, %0d reads", u_top.u_desc_mem_a.write_count,
             u_top.u_desc_mem_a.read_count);
  end

  for (int side = 0; side < Sides; side++) begin
    string who = side == 0 ? "a" : "b";
    longint dropped;
    sw[side].table_read(UnitWork, TableStats, 'h10000, row);
    dropped = longint'(row[159:128]) + longint'(row[191:160]);
    $display("%s: work CQEs dropped %0d, doorbells dropped %0d", who, row[159:128], row[191:160]);
    if (dropped != 0) fail($sformatf("%s dropped %0d CQEs or doorbells", who, dropped));
    sw[side].table_read(UnitCtrl, TableStats, 0, row);
    $display("%s: controller error requests dropped %0d, events dropped %0d", who, row[95:64],
             row[127:96]);
    if (row[127:64] != '0) fail($sformatf("%s dropped controller requests or events", who));
  end
  finish();
endtask

// Aggregate busy fraction of a's transmit planes over the monitors' window
function automatic real a_plane_rate(output real data);
  real busy = 0.0;
  data = 0.0;
  for (int plane = 0; plane < Planes; plane++) begin
    lug_tb_busy_monitor monitor = u_top.u_fabric.model.sinks[DirAToB][plane].monitor;
    busy += monitor.busy_fraction(u_top.cycle) / Planes;
    data += monitor.data_share(u_top.cycle) / Planes;
  end
  return busy;
endfunction

// Trimmed NACKs at a and the retransmits of their PSNs, from the trace:
// the longest time from a NACK's last beat to its retransmit's first beat
// among NACKs that arrived in [from, to).
function automatic longint trim_repair_worst(longint from, longint to, output int repaired,
                                             output int unrepaired, output string seen);
  longint nack_at[longint];
  longint worst = 0;
  seen = "";
  repaired = 0;
  unrepaired = 0;
  foreach (sb.trace[index]) begin
    lug_ref_trace_entry entry = sb.trace[index];
    longint key;
    if (entry.side != 0) continue;
    if (entry.kind == FrameNack && !entry.transmit && entry.reason == ReasonTrimmed) begin
      if (entry.last_beat < from || entry.last_beat >= to) continue;
      key = (longint'(entry.dest_qpn - sw[0].qpn_base) << 24) | longint'(entry.psn);
      nack_at[key] = entry.last_beat;
    end else if (entry.kind == FrameData && entry.transmit && entry.rtx) begin
      key = (longint'(entry.dest_qpn - sw[1].qpn_base) << 24) | longint'(entry.psn);
      if (!nack_at.exists(key) || entry.first_beat < nack_at[key]) continue;
      if (entry.first_beat - nack_at[key] > worst) worst = entry.first_beat - nack_at[key];
      seen = $sformatf("%s %0d", seen, entry.first_beat - nack_at[key]);
      nack_at.delete(key);
      repaired++;
    end
  end
  unrepaired = nack_at.num();
  return worst;
endfunction

// 63 QPs keep a's planes full at 256 bytes with 1% of data frames trimmed.
// After a measured window, QP 63 is put in a resource backoff of 32,768
// cycles (its data lost, a resource NACK injected) and QP 64 posts Writes
// with every path DENIED, and the same window is measured again. The plane
// rate must stay at 0.9 of the first window's, no trimmed PSN of the others
// may take more than 64 cycles longer from NACK to retransmit than the
// slowest of the first window, and QP 64 must end by its retry limit.
task automatic test_rtx_offer_isolation();
  int senders = 63;
  int backoff_qp = senders;
  int closed_qp = senders + 1;
  int window = int'(plusarg_int("window", 6000));
  int warmup = int'(plusarg_int("warmup", 6000));
  real floor = 0.9;
  longint repair_bound;
  drop_data_to_qps lost = new();
  lug_ref_flow backoff_flow;
  lug_ref_flow closed_flow;
  lug_tb_path_cfg direct = new();
  lug_tb_frame nack;
  real rate_before;
  real rate_after;
  real data_before;
  real data_after;
  longint window_start[2];
  longint window_end[2];
  longint worst[2];
  int repaired[2];
  int unrepaired[2];
  string latencies[2];
  longint closed_at;
  bit [1:0] state;
  define_profile(0, 64, 0, Planes);
  sb.model.keep_memory_map = 0;
  ready_sets_paths = 1;
  sack_timeout_cycles = 3000;
  quick_setup();
  start();
  sb.allowed_errors.push_back(StatusRetry);
  for (int qp = 0; qp < senders; qp++) setup_pair(qp, 2'd0, 0, .ack_timeout(512));
  setup_pair(backoff_qp, 2'd0, 0, .ack_timeout(2048));
  setup_pair(closed_qp, 2'd0, 0, .ack_timeout(32), .retry_limit(3));
  backoff_flow = pairs[backoff_qp].flow[0];
  closed_flow = pairs[closed_qp].flow[0];
  for (int path = 0; path < 64; path++) begin
    sw[0].write_path_state(closed_qp, path, PathDenied);
    sb.add_path(closed_flow, profile_plane[0][path], profile_ev[0][path], PathDenied);
  end
  lost.direction = DirAToB;
  lost.qpns[int'(backoff_flow.cfg.responder_qpn)] = 1;
  u_top.u_fabric.model.filters.push_back(lost);
  u_top.u_fabric.model.default_cfg.trim_ppm = 10_000;

  sb.tracing = 1;
  keep_busy(senders, 0, 256, 0, 32);
  u_top.wait_cycles(warmup);
  u_top.u_fabric.start_monitors();
  window_start[0] = u_top.cycle;
  u_top.wait_cycles(window);
  u_top.u_fabric.stop_monitors();
  window_end[0] = u_top.cycle;
  rate_before = a_plane_rate(data_before);

  // QP 63 into a long resource backoff, QP 64 with no path
  void'(post(0, backoff_qp, 256, 0));
  sw[0].ring_sq(backoff_qp);
  while (backoff_flow.sent_end < 1 && u_top.cycle - window_end[0] < 20_000) u_top.wait_cycles(4);
  if (backoff_flow.sent_end < 1) fail("QP 63 sent nothing");
  nack = nack_frame(0, backoff_flow.cfg.requester_qpn, sb.model.psn_of(backoff_flow, 0),
                    ReasonResource, 4'd0, 16'h7e02);
  direct.delay = 10;
  u_top.u_fabric.model.set_path(DirBToA, 0, 16'h7e02, direct);
  u_top.u_fabric.model.ingress(DirBToA, 0, nack, u_top.cycle);
  for (int index = 0; index < 4; index++) void'(post(0, closed_qp, 256, 0));
  sw[0].ring_sq(closed_qp);
  closed_at = u_top.cycle;
  u_top.wait_cycles(500);
  u_top.u_fabric.start_monitors();
  window_start[1] = u_top.cycle;
  u_top.wait_cycles(window);
  u_top.u_fabric.stop_monitors();
  window_end[1] = u_top.cycle;
  rate_after = a_plane_rate(data_after);

  stop_busy = 1;
  u_top.u_fabric.model.default_cfg.trim_ppm = 0;
  $display("a's plane rate without QPs 63 and 64: busy %.4f data %.4f; with them: busy %.4f data %.4f (%.3f of before, floor %.2f)",
           rate_before, data_before, rate_after, data_after, rate_after / rate_before, floor);
  if (rate_after < floor * rate_before)
    fail($sformatf("plane rate %.4f with QPs 63 and 64 held, below %.2f of %.4f", rate_after,
                   floor, rate_before));
  if (backoff_flow.retransmits_seen != 0)
    fail("QP 63's retransmit left inside its backoff");

  // QP 64 ends by its retry limit, QP 63 completes after its backoff
  lost.active = 0;
  wait_done(120_000);
  for (int index = 0; index < 2; index++)
    worst[index] = trim_repair_worst(window_start[index], window_end[index], repaired[index],
                                     unrepaired[index], latencies[index]);
  // While one QP is declined, the tracker chapter lets every other QP's
  // offer follow the one before it within two offer searches plus the
  // engine's other work, 64 cycles in its unit test, so the held QPs may add
  // that much to the repair time measured without them.
  repair_bound = worst[0] + 64;
  for (int index = 0; index < 2; index++)
    $display("window %0d: %0d trimmed PSNs repaired, worst %0d cycles from NACK to retransmit, %0d not repaired (bound %0d):%s",
             index, repaired[index], worst[index], unrepaired[index], repair_bound,
             latencies[index]);
  if (repaired[0] == 0) fail("no trimmed PSN repaired before QPs 63 and 64 were held");
  if (repaired[1] == 0) fail("no trimmed PSN repaired while QPs 63 and 64 were held");
  if (worst[1] > repair_bound)
    fail($sformatf("a trimmed PSN left %0d cycles after its NACK, bound %0d", worst[1],
                   repair_bound));
  if (unrepaired[1] != 0) fail($sformatf("%0d trimmed PSNs never retransmitted", unrepaired[1]));
  $display("QP 64 in error %0d cycles after its Writes were posted, status %02h",
           u_top.cycle - closed_at, closed_flow.error_status);
  if (!closed_flow.error) fail("QP 64 with every path denied did not go to error");
  else if (closed_flow.error_status != StatusRetry)
    fail($sformatf("QP 64 error status %02h, expected %02h", closed_flow.error_status, StatusRetry));
  if (closed_flow.sent_end != 0) fail("QP 64 sent data with every path denied");
  sw[0].read_qp_state(closed_qp, state);
  if (state != QpStateError) fail($sformatf("QP 64 state %0d, expected error", state));
  if (backoff_flow.error) fail("QP 63 went to error");
  finish();
endtask
