// QP state, context write, RTT sample and plane drain tests of top_tb,
// selected by +test=NAME

task automatic run_port_state_test(string name, output bit found);
  found = 1;
  case (name)
    "error_reset_flush": test_error_reset_flush();
    "sack_after_reset": test_sack_after_reset();
    "qpc_write_ready": test_qpc_write_ready();
    "idle_rtt": test_idle_rtt();
    "plane_down_offer": test_plane_down_offer();
    default: found = 0;
  endcase
endtask

// One QP at a time posts Writes that the peer never sees, then software puts
// it in error and resets it 0, 20, 40 or 80 cycles after the error command was
// answered. Every Write must still get its CQE (flushed, or any error status
// for the oldest) and the QP its flushed event.
task automatic test_error_reset_flush();
  int gaps[] = '{0, 20, 0, 20, 0, 20, 40, 80};
  drop_to_qps silence = new();
  int missing_cases = 0;
  define_profile(0, 8, 0, Planes);
  quick_setup();
  start();
  silence.direction = DirAToB;
  u_top.u_fabric.model.filters.push_back(silence);
  foreach (gaps[index]) begin
    int qp = index;
    int writes = int'(rng.between(1, 5));
    int flushed;
    int missing;
    longint reset_at;
    lug_ref_flow flow;
    setup_pair(qp, 2'd0, 0, .ack_timeout(60_000));
    flow = pairs[qp].flow[0];
    silence.qpns[int'(flow.cfg.responder_qpn)] = 1;
    for (int write = 0; write < writes; write++) void'(post(0, qp, int'(rng.between(1, 4000)), 0));
    sw[0].ring_sq(qp);
    u_top.wait_cycles(3000);
    if (flow.sent_end != flow.posted_end)
      fail($sformatf("case %0d: %0d of %0d PSNs sent before the error", index, flow.sent_end,
                     flow.posted_end));

    // error, then reset after the gap
    sb.model.set_error(flow, StatusFlushed, 0);
    sw[0].qp_state(qp, QpStateError);
    if (gaps[index] != 0) u_top.wait_cycles(gaps[index]);
    sw[0].qp_state(qp, QpStateReset);
    reset_at = u_top.cycle;
    u_top.wait_cycles(5000);

    missing = flow.requester_cqes.size();
    count_events(0, 4'(lug_pkg::EvtQpFlushed), qp, flushed);
    $display("case %0d: QP %0d, %0d Writes, reset %0d cycles after the error at cycle %0d: %0d CQEs missing, %0d flushed events",
             index, qp, writes, gaps[index], reset_at, missing, flushed);
    if (missing != 0) begin
      missing_cases++;
      fail($sformatf("case %0d: %0d of %0d CQEs of QP %0d missing 5,000 cycles after the reset at cycle %0d",
                     index, missing, writes, qp, reset_at));
    end
    if (flushed != 1)
      fail($sformatf("case %0d: %0d flushed events for QP %0d, expected 1", index, flushed, qp));
  end
  $display("cases with CQEs missing: %0d of %0d", missing_cases, gaps.size());
  finish();
endtask

// every SACK of one direction to one QP while active, decoded
class sack_log extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  int direction;
  bit [23:0] qpn;
  bit active = 0;
  lug_ref_sack sacks[$];
  longint cycles[$];

  function new(lug_ref_scoreboard sb);
    this.sb = sb;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    if (!active || direction != this.direction || frame.opcode() != OpSack) return 0;
    if (frame.dest_qp() != qpn) return 0;
    if (sb.codec.decode_header(frame, header) != FrameSack) return 0;
    sacks.push_back(sb.codec.decode_sack(frame, header));
    cycles.push_back(frame.ingress_cycle);
    return 0;
  endfunction

  function void clear();
    sacks.delete();
    cycles.delete();
  endfunction
endclass

// b's QP 0 holds three arrivals below the SACK count when both sides put it
// in error and reset it, b's reset 100 to 300 cycles after its error, and
// the QP is then made ready again from a new starting PSN. In round 0 the
// coalescing timeout runs out in reset. In round 1 the placement writes of
// the arrivals are still open at the ready, which comes before the timeout,
// and in round 2 the ready comes after the timeout but before the writes
// end. No SACK may leave before the ready. Every SACK after it must carry
// the new connection's fields, and its numbers must start at 0.
task automatic test_sack_after_reset();
  sack_log log = new(sb);
  lug_ref_flow flow;
  int start_psns[] = '{0, 24'h800000, 24'h000100, 24'h800100};
  int placement_latency[] = '{0, 2500, 6000};
  int ready_after[] = '{-1, 0, 4500};
  int default_latency = int'(u_top.u_host_mem_b.cfg.write_latency);
  define_profile(0, 8, 0, Planes);
  sack_timeout_cycles = 4000;
  ready_sets_paths = 1;
  quick_setup();
  start();
  log.direction = DirBToA;
  log.qpn = sw[0].qpn(0);
  u_top.u_fabric.model.filters.push_back(log);
  setup_pair(0, 2'd0, 0, .ack_timeout(3000), .start_psn_ab(start_psns[0]),
             .start_psn_ba(start_psns[0]));

  foreach (placement_latency[round]) begin
    longint base;
    longint arrived_at;
    longint ready_at;
    longint traffic_at;
    int start = start_psns[round+1];
    int numbered_zero = 0;
    int early = 0;
    longint discarded;
    longint reset_at;
    flow = pairs[0].flow[0];

    // SACKs of the connection, then three arrivals held for the timeout
    void'(post(0, 0, 20 * 1024, 0));
    sw[0].ring_sq(0);
    wait_done(100_000);
    u_top.wait_cycles(sack_timeout_cycles + 1000);
    if (placement_latency[round] != 0)
      u_top.u_host_mem_b.cfg.write_latency = placement_latency[round];
    base = flow.new_arrivals;
    void'(post(0, 0, 3 * 1024, 0));
    sw[0].ring_sq(0);
    while (flow.new_arrivals < base + 3 && u_top.cycle < 400_000) u_top.wait_cycles(1);
    arrived_at = u_top.cycle;
    log.clear();
    log.active = 1;

    // error and reset on both sides, b first
    checking = 0;
    flow.rsp_closed = 1;
    sw[1].qp_state(0, QpStateError);
    u_top.wait_cycles(int'(rng.between(100, 300)));
    sw[1].qp_state(0, QpStateReset);
    discarded = cqes_discarded;
    sw[0].qp_state(0, QpStateError);
    sw[0].qp_state(0, QpStateReset);
    reset_at = u_top.cycle;
    while (cqes_discarded == discarded && u_top.cycle < reset_at + 5000) u_top.wait_cycles(1);
    $display("round %0d: interrupted Write's CQE at cycle %0d", round, u_top.cycle);
    if (cqes_discarded == discarded)
      fail($sformatf("round %0d: no CQE for the interrupted Write", round));
    $display("round %0d: three arrivals at cycle %0d, b reset by cycle %0d", round, arrived_at,
             u_top.cycle);
    if (ready_after[round] < 0)
      while (u_top.cycle < arrived_at + sack_timeout_cycles + 3000) u_top.wait_cycles(16);
    else while (u_top.cycle < arrived_at + ready_after[round]) u_top.wait_cycles(1);

    // no SACK before the ready
    ready_at = u_top.cycle;
    foreach (log.sacks[index])
      if (log.cycles[index] < ready_at)
        fail($sformatf("round %0d: %s from b's QP in error or reset at cycle %0d", round,
                       log.sacks[index].text(), log.cycles[index]));
    log.clear();

    // ready again from a new starting PSN, then new traffic
    sb.drop_flows();
    pairs.delete();
    checking = 1;
    setup_pair(0, 2'd0, 0, .ack_timeout(3000), .start_psn_ab(start), .start_psn_ba(start));
    $display("round %0d: ready from cycle %0d to %0d, %0d cycles after the arrivals", round,
             ready_at, u_top.cycle, u_top.cycle - arrived_at);
    if (ready_after[round] >= 0 && placement_latency[round] > 0 &&
        u_top.cycle - arrived_at >= placement_latency[round])
      fail($sformatf("round %0d: the placement writes ended before the ready", round));
    if (ready_after[round] == 0 && u_top.cycle - arrived_at >= sack_timeout_cycles)
      fail($sformatf("round %0d: the ready came after the coalescing timeout", round));
    while (u_top.cycle < arrived_at + placement_latency[round] + sack_timeout_cycles + 1000)
      u_top.wait_cycles(16);
    u_top.u_host_mem_b.cfg.write_latency = default_latency;
    traffic_at = u_top.cycle;
    flow = pairs[0].flow[0];
    void'(post(0, 0, 3 * 1024, 0));
    sw[0].ring_sq(0);
    wait_done(100_000);
    u_top.wait_cycles(sack_timeout_cycles + 1000);

    // the new connection's SACKs
    foreach (log.sacks[index]) begin
      lug_ref_sack sack = log.sacks[index];
      int cum_offset = int'(24'(sack.cum_ack - 24'(start)));
      int placed_offset = int'(24'(sack.placed - 24'(start)));
      numbered_zero += sack.seq == 0;
      early += log.cycles[index] < traffic_at;
      if (sack.mpr < 1 || sack.mpr > 16 || cum_offset > 3 || placed_offset > 3 ||
          sack.imm_limit != 16'd8)
        fail($sformatf("round %0d: %s at cycle %0d does not carry the new connection's fields",
                       round, sack.text(), log.cycles[index]));
    end
    $display("round %0d: %0d SACKs after the ready, %0d of them before new traffic%s", round,
             log.sacks.size(), early,
             log.sacks.size() != 0 ? {", first ", log.sacks[0].text()} : "");
    if (log.sacks.size() == 0) fail($sformatf("round %0d: no SACK of the new connection", round));
    else if (numbered_zero != 1)
      fail($sformatf("round %0d: %0d SACKs numbered 0 after the ready", round, numbered_zero));
    log.active = 0;
  end
  finish();
endtask

// checks every data frame of a QP against the context it was made ready with
class frame_context_check extends lug_tb_frame_filter;
  int direction;
  bit [23:0] qpn;
  bit [47:0] macs[$];
  bit [127:0] gid;
  int mtu;
  bit active = 0;
  longint checked = 0;
  longint wrong = 0;
  longint wrong_qpn = 0;
  longint wrong_mac = 0;
  longint wrong_gid = 0;
  longint wrong_mtu = 0;
  string first_wrong = "";

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_codec codec = new();
    string problem = "";
    int payload;
    if (!active || direction != this.direction || !frame.is_data()) return 0;
    void'(codec.decode_header(frame, header));
    payload = frame.length() - frame.header_stack_length() - IcrcLength;
    checked++;
    if (frame.dest_qp() != qpn) begin
      wrong_qpn++;
      problem = {problem, $sformatf(" destination QPN %06h", frame.dest_qp())};
    end
    if (!(header.dst_mac inside {macs})) begin
      wrong_mac++;
      problem = {problem, $sformatf(" MAC %012h", header.dst_mac)};
    end
    if (header.dst_gid != gid) begin
      wrong_gid++;
      problem = {problem, $sformatf(" GID %032h", header.dst_gid)};
    end
    if (payload > mtu) begin
      wrong_mtu++;
      problem = {problem, $sformatf(" %0d payload bytes", payload)};
    end
    if (problem != "" && wrong++ == 0)
      first_wrong = $sformatf("PSN %06h at cycle %0d:%s", frame.psn(), frame.ingress_cycle, problem);
    return 0;
  endfunction

  function string summary();
    return $sformatf(
        "data frames checked %0d, wrong %0d (destination QPN %0d, MAC %0d, GID %0d, MTU %0d)",
        checked, wrong, wrong_qpn, wrong_mac, wrong_gid, wrong_mtu);
  endfunction
endclass

// Writes and WriteIMMs flow from a to b on QP 0. After the ninth, a's QP 0
// context is written again with one field changed (destination QPN, MTU or
// peer), then with all three, each through unit 0, units 1 to 10 and the
// broadcast. Every write must be refused with the error bit, every unit's
// row must read as before, and the later frames must keep the destination
// QPN, peer MAC and GID and MTU of the ready.
task automatic test_qpc_write_ready();
  frame_context_check check = new();
  bit [511:0] rows_before[11];
  bit [511:0] row_after;
  bit [511:0] changed[4];
  int errors_before;
  define_profile(0, 8, 0, Planes);
  quick_setup();
  start();
  for (int plane = 0; plane < Planes; plane++)
    sw[0].write_peer_addr(1, plane, {8'h02, 24'h0, 8'h0c, 8'(plane)}, {16'hfd00, 96'h0, 16'h0c01});
  setup_pair(0, 2'd0, 0);
  check.direction = DirAToB;
  check.qpn = sw[1].qpn(0);
  check.gid = local_gid(1);
  check.mtu = pairs[0].qpc[0].mtu_bytes();
  for (int plane = 0; plane < Planes; plane++) check.macs.push_back(local_mac(1, plane));
  u_top.u_fabric.model.filters.push_back(check);
  check.active = 1;
  for (int index = 0; index < 9; index++) void'(post(0, 0, 3000, index % 3 == 2));
  sw[0].ring_sq(0);
  wait_done(100_000);

  // rewrites refused while ready
  for (int unit = 0; unit <= 10; unit++) sw[0].table_read(4'(unit), TableQpc, 0, rows_before[unit]);
  foreach (changed[field]) changed[field] = pairs[0].qpc[0].row();
  changed[0][23:0] = sw[1].qpn(7);
  changed[1][25:24] = 2'd2;
  changed[2][47:32] = 16'h1;
  changed[3][23:0] = changed[0][23:0];
  changed[3][25:24] = changed[1][25:24];
  changed[3][47:32] = changed[2][47:32];
  errors_before = sw[0].log.count;
  foreach (changed[field]) begin
    for (int unit = 0; unit <= 10; unit++)
      sw[0].table_write(4'(unit), TableQpc, 0, changed[field], 1'b1);
    sw[0].table_write(UnitEvery, TableQpc, 0, changed[field], 1'b1);
  end
  $display("context writes to a ready QP accepted: %0d of %0d", sw[0].log.count - errors_before,
           4 * 12);
  for (int unit = 0; unit <= 10; unit++) begin
    sw[0].table_read(4'(unit), TableQpc, 0, row_after);
    if (row_after != rows_before[unit])
      fail($sformatf("unit %0d: QP 0 context changed by writes while ready, %0h before, %0h after",
                     unit, rows_before[unit], row_after));
  end

  // traffic after the writes
  for (int index = 0; index < 9; index++) void'(post(0, 0, 3000, index % 3 == 2));
  sw[0].ring_sq(0);
  wait_done(60_000);
  $display("%s", check.summary());
  if (check.wrong != 0)
    fail($sformatf("%0d data frames followed a context written while ready, first %s",
                   check.wrong, check.first_wrong));
  if (check.checked < 18 * 3) fail($sformatf("only %0d data frames checked", check.checked));
  finish();
endtask

// An idle QP pair sees the responder's idle MPR shrink, whose SACKs reflect
// no packet. Neither RTT estimate may take a sample from them, and after 60
// Writes of 256 bytes both must lie within the round trip that the fabric's
// delay allows.
task automatic test_idle_rtt();
  int delay = int'(u_top.u_fabric.model.default_cfg.delay);
  int jitter = int'(u_top.u_fabric.model.default_cfg.jitter);
  // framing, queues and the receive paths of both sides
  int slack = 1000;
  bit [511:0] row;
  longint srtt;
  longint min_rtt;
  longint window;
  longint idle_start;
  lug_ref_flow flow;
  define_profile(0, 8, 0, Planes);
  quick_setup();
  start();
  setup_pair(0, 2'd0, 0);
  flow = pairs[0].flow[0];

  // twice the idle time and the sweep
  idle_start = u_top.cycle;
  while ((flow.mpr_shrinks == 0 || flow.mpr != 1) && u_top.cycle - idle_start < 60_000)
    u_top.wait_cycles(64);
  u_top.wait_cycles(2 * 64 * TickCycles);
  sw[0].table_read(UnitCc, TableStats, 0, row);
  srtt = longint'(row[95:64]);
  min_rtt = longint'(row[127:96]);
  $display("idle: %0d MPR shrinks, requester MPR %0d, smoothed RTT %0d, minimum RTT %0d at cycle %0d",
           flow.mpr_shrinks, flow.mpr, srtt, min_rtt, u_top.cycle);
  if (flow.mpr_shrinks == 0) fail("no idle MPR shrink reached the requester");
  if (srtt != 0 || min_rtt != 0)
    fail($sformatf("smoothed RTT %0d and minimum RTT %0d before any data packet was sent", srtt,
                   min_rtt));

  // Writes without congestion
  for (int index = 0; index < 60; index++) void'(post(0, 0, 256, 0));
  sw[0].ring_sq(0);
  wait_done(100_000);
  sw[0].table_read(UnitCc, TableStats, 0, row);
  window = longint'(row[31:0]);
  srtt = longint'(row[95:64]);
  min_rtt = longint'(row[127:96]);
  $display("after 60 Writes: window %0d, smoothed RTT %0d, minimum RTT %0d, bound %0d to %0d",
           window, srtt, min_rtt, 2 * delay, 2 * (delay + jitter) + slack);
  if (min_rtt < 2 * delay || min_rtt > 2 * (delay + jitter) + slack)
    fail($sformatf("minimum RTT %0d outside %0d to %0d", min_rtt, 2 * delay,
                   2 * (delay + jitter) + slack));
  if (srtt < 2 * delay || srtt > 2 * (delay + jitter) + slack)
    fail($sformatf("smoothed RTT %0d outside %0d to %0d", srtt, 2 * delay,
                   2 * (delay + jitter) + slack));
  if (window < 64 * 1024)
    fail($sformatf("window %0d below the profile's initial 65536 without congestion", window));
  finish();
endtask

// transmit stream of one plane of a after its link fell: the frame under way
// may finish, and no beat may be offered after it
int drain_watch_plane = -1;
bit drain_watch_open = 0;
longint drain_watch_fall = 0;
longint drain_offer_at = -1;

always @(posedge u_top.clk) begin
  if (drain_watch_plane >= 0 && drain_offer_at < 0) begin
    automatic int plane = drain_watch_plane;
    if (drain_watch_open) begin
      if (u_top.a_tx_tvalid[plane] && u_top.a_tx_tready[plane] && u_top.a_tx_tlast[plane])
        drain_watch_open = 0;
    end else if (u_top.a_tx_tvalid[plane] !== 1'b0) drain_offer_at = u_top.cycle;
  end
end

// Two QPs of a spray 4 KB Writes over every plane. In each case the MAC of
// one plane takes beats with probability 0.3 and then holds tready low in
// mid-frame, in half the cases within the last four beats of the frame.
// Its link falls 1 to 30 cycles later, and the MAC takes beats again 30 to
// 400 cycles after that. Once the frame under way has ended, tvalid of the
// plane must stay low until the link is restored.
task automatic test_plane_down_offer();
  int cases = int'(plusarg_int("cases", 64));
  int reached = 0;
  int offered = 0;
  define_profile(0, 8, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  for (int qp = 0; qp < 2; qp++) setup_pair(qp, 2'd2, 0);
  keep_busy(2, 0, 4096, 4000, 8);

  for (int index = 0; index < cases; index++) begin
    int plane = index % Planes;
    lug_tb_mac_pkg::lug_tb_mac_sink sink = u_top.u_fabric.model.sinks[DirAToB][plane];
    longint armed_at = u_top.cycle;
    int fall_delay = int'(rng.between(1, 30));
    int stall = int'(rng.between(30, 400));
    bit [511:0] row;
    longint dropped_before;
    longint dropped_after;
    sw[0].table_read(UnitFramer, TableStats, plane, row);
    dropped_before = longint'(row[255:192]);

    // slow MAC, then a stall in mid-frame
    sink.take_ppm = 300_000;
    sink.hold_remaining = index % 2 == 0 ? int'(rng.between(1, 4 * 32)) :
        int'(rng.between(1, 4200));
    while (!sink.hold && u_top.cycle - armed_at < 20_000) u_top.wait_cycles(1);
    u_top.wait_cycles(2);
    if (!sink.hold || !sink.in_frame() || u_top.a_tx_tvalid[plane] !== 1'b1) begin
      sink.hold = 0;
      sink.hold_remaining = -1;
      sink.take_ppm = 1_000_000;
      $display("case %0d: no stall in mid-frame on plane %0d", index, plane);
      u_top.wait_cycles(500);
      continue;
    end
    reached++;

    // link down in the stall, then the MAC takes beats again
    u_top.wait_cycles(fall_delay - 1);
    u_top.u_fabric.fail_plane(plane, 1'b1, 1'b0);
    while (u_top.a_plane_up[plane]) u_top.wait_cycles(1);
    drain_watch_fall = u_top.cycle;
    drain_offer_at = -1;
    drain_watch_open = 1;
    drain_watch_plane = plane;
    u_top.wait_cycles(stall);
    sink.hold = 0;
    sink.take_ppm = 1_000_000;
    u_top.wait_cycles(1000);
    drain_watch_plane = -1;
    if (drain_watch_open) fail($sformatf("case %0d: the frame under way did not end", index));
    if (drain_offer_at >= 0) begin
      offered++;
      fail($sformatf(
           "case %0d: plane %0d offered a frame at cycle %0d, %0d cycles after its link fell (%0d cycles of stall, hold at %0s)",
           index, plane, drain_offer_at, drain_offer_at - drain_watch_fall, stall,
           index % 2 == 0 ? "the frame's end" : "a random point"));
    end
    sw[0].table_read(UnitFramer, TableStats, plane, row);
    dropped_after = longint'(row[255:192]);
    $display("case %0d: plane %0d, link fell at cycle %0d, stall %0d, %0d frames dropped%s", index,
             plane, drain_watch_fall, stall, dropped_after - dropped_before,
             drain_offer_at >= 0 ? ", frame offered" : "");

    // the link returns
    u_top.u_fabric.restore_plane(plane);
    u_top.wait_cycles(3000);
  end
  $display("cases with a stall in mid-frame %0d of %0d, with a frame offered after the fall %0d",
           reached, cases, offered);
  if (reached < cases / 2) fail($sformatf("only %0d of %0d cases stalled in mid-frame", reached, cases));
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask
