// top-level tests of counter loads, loss execution corners, configuration
// access under load, missing CQs, refilled message lists and commands
// without a path

task automatic run_vcov_test(string name, output bit found);
  found = 1;
  case (name)
    "counter_load": test_counter_load();
    "ack_timer_limit": test_ack_timer_limit(int'(plusarg_int("retry_limit", 2)));
    "offer_race": test_offer_race();
    "nack_reason": test_nack_reason(plusarg_int("count_drops", 1) != 0);
    "cc_config_load": test_cc_config_load();
    "cc_window_floor": test_cc_window_floor();
    "framer_config_patience": test_framer_config_patience();
    "cq_missing": test_cq_missing(int'(plusarg_int("cq", 5)));
    "sched_refill": test_sched_refill();
    "no_path_command": test_no_path_command();
    "error_at_start": test_error_at_start();
    default: found = 0;
  endcase
endtask

localparam longint CounterMax = 64'hffff_ffff;

// every event of a side's queue, oldest first
task automatic read_all_events(int side, ref lug_ref_event events[$]);
  bit [31:0] count;
  sw[side].read(RegEvtCount, count);
  for (int index = 0; index < int'(count); index++) begin
    lug_ref_event entry;
    sw[side].read_event(entry);
    events.push_back(entry);
  end
endtask

function automatic int events_of(lug_ref_event events[$], bit [3:0] code, int index);
  int found = 0;
  foreach (events[position])
    if (events[position].code == code && int'(events[position].index) == index) found++;
  return found;
endfunction

// A loaded counter must read its loaded value plus what was counted since,
// saturating at 2^32 - 1. The count since the load is known only between
// low and high, because the scoreboard and the block see a frame at
// different cycles.
function automatic void check_loaded(string name, longint seen, longint loaded, longint low,
                                     longint high);
  longint least = loaded + low > CounterMax ? CounterMax : loaded + low;
  longint most = loaded + high > CounterMax ? CounterMax : loaded + high;
  if (seen < least || seen > most)
    fail($sformatf("%s reads %0d (%08h), expected %0d to %0d after a load of %0d (%08h)", name,
                   seen, seen, least, most, loaded, loaded));
endfunction

function automatic longint side_data_sent(int side);
  longint total = 0;
  for (int plane = 0; plane < Planes; plane++) total += sb.counts.tx_data[side][plane];
  return total;
endfunction

// Software loads the receive parser's plane counters, the delivery layer's
// unit row and the path manager's totals and per-QP rows, reads them back,
// then runs traffic and reads them again. Each loadable counter must go on
// from its loaded value, by exactly the scoreboard's count where it keeps
// one, and must stop at 2^32 - 1 where it is loaded just below. Fields the
// chapters mark read only must ignore the write, and a write to the
// tracker's statistics must be refused and change nothing.
task automatic test_counter_load();
  bit [511:0] before_rx[Sides][];
  bit [511:0] loaded_rx[Sides][];
  bit [511:0] deliver_before[Sides];
  bit [511:0] deliver_loaded[Sides];
  bit [511:0] path_loaded[Sides];
  bit [511:0] qp_loaded[Sides];
  longint rx_frames_pre[Sides][];
  longint rx_frames_post[Sides][];
  longint rx_bytes_pre[Sides][];
  longint rx_bytes_post[Sides][];
  longint rx_trimmed_pre[Sides][];
  longint rx_trimmed_post[Sides][];
  longint sent_pre[Sides];
  longint sent_post[Sides];
  longint qp_sent_pre[Sides];
  bit [511:0] row;
  int imm_messages[Sides] = '{0, 0};
  define_profile(0, 8, 0, Planes);
  start();
  // no idle sweep, so no SACK leaves while the counters are compared at rest
  for (int side = 0; side < Sides; side++) sw[side].set_mpr(8'd16, 16'd0);
  setup_pair(0, 2'd0, 0);
  setup_pair(1, 2'd1, 0);

  // warm-up traffic, so every counter has a value of its own
  for (int side = 0; side < Sides; side++)
    for (int qp = 0; qp < 2; qp++) begin
      void'(post(side, qp, 5000, 0));
      void'(post(side, qp, 3000, 1));
      imm_messages[1-side]++;
      sw[side].ring_sq(qp);
    end
  wait_done(200_000);
  u_top.wait_cycles(3000);
  for (int side = 0; side < Sides; side++) imm_messages[side] = 0;

  for (int side = 0; side < Sides; side++) begin
    string who = side == 0 ? "a" : "b";
    before_rx[side] = new[Planes];
    loaded_rx[side] = new[Planes];
    rx_frames_pre[side] = new[Planes];
    rx_frames_post[side] = new[Planes];
    rx_bytes_pre[side] = new[Planes];
    rx_bytes_post[side] = new[Planes];
    rx_trimmed_pre[side] = new[Planes];
    rx_trimmed_post[side] = new[Planes];

    // receive parser: words 0 to 12 load, word 13 is read only
    for (int plane = 0; plane < Planes; plane++) begin
      bit [511:0] value = '0;
      // the C++ that Verilator writes cannot take an element of this array as an output argument
      sw[side].table_read(UnitRx, TableStats, plane, row);
      before_rx[side][plane] = row;
      for (int word = 0; word <= 12; word++)
        value[32*word+:32] = 32'h4000_0000 | (32'(side) << 24) | (32'(plane) << 20) |
            (32'(word) << 12);
      if (plane == 0) value[31:0] = 32'hffff_fffd;
      value[447:416] = 32'h0000_5a5a;
      rx_frames_pre[side][plane] = sb.counts.rx_frames[side][plane];
      rx_bytes_pre[side][plane] = sb.counts.rx_bytes[side][plane];
      rx_trimmed_pre[side][plane] = sb.counts.rx_trimmed[side][plane];
      sw[side].table_write(UnitRx, TableStats, plane, value);
      loaded_rx[side][plane] = value;
      sw[side].table_read(UnitRx, TableStats, plane, row);
      for (int word = 0; word <= 12; word++)
        if (row[32*word+:32] != value[32*word+:32])
          fail($sformatf("%s receive plane %0d word %0d reads %08h after a load of %08h", who,
                         plane, word, row[32*word+:32], value[32*word+:32]));
      if (row[447:416] != before_rx[side][plane][447:416])
        fail($sformatf("%s receive plane %0d lines in use read %0d after a write, %0d before",
                       who, plane, row[447:416], before_rx[side][plane][447:416]));
      rx_frames_post[side][plane] = sb.counts.rx_frames[side][plane];
      rx_bytes_post[side][plane] = sb.counts.rx_bytes[side][plane];
      rx_trimmed_post[side][plane] = sb.counts.rx_trimmed[side][plane];
    end

    // delivery layer: words 1 to 8 load, word 0 is read only
    sw[side].table_read(UnitDeliver, TableStats, 'h80000, deliver_before[side]);
    deliver_loaded[side] = '0;
    for (int word = 1; word <= 8; word++)
      deliver_loaded[side][32*word+:32] = 32'h2000_0000 | (32'(side) << 24) | (32'(word) << 12);
    deliver_loaded[side][95:64] = 32'hffff_fff0;
    deliver_loaded[side][31:0] = 32'h0000_0bad;
    sw[side].table_write(UnitDeliver, TableStats, 'h80000, deliver_loaded[side]);
    sw[side].table_read(UnitDeliver, TableStats, 'h80000, row);
    for (int word = 1; word <= 8; word++)
      if (row[32*word+:32] != deliver_loaded[side][32*word+:32])
        fail($sformatf("%s delivery unit row word %0d reads %08h after a load of %08h", who, word,
                       row[32*word+:32], deliver_loaded[side][32*word+:32]));
    if (row[31:0] != deliver_before[side][31:0])
      fail($sformatf("%s delivery blocks in use read %0d after a write, %0d before", who,
                     row[31:0], deliver_before[side][31:0]));

    // path manager totals: every word loads
    path_loaded[side] = '0;
    for (int word = 0; word < 16; word++)
      path_loaded[side][32*word+:32] = 32'h1000_0000 | (32'(side) << 24) | (32'(word) << 12);
    if (side == 1) path_loaded[side][31:0] = 32'hffff_fffc;
    sent_pre[side] = side_data_sent(side);
    sw[side].table_write(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), path_loaded[side]);
    sw[side].table_read(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), row);
    for (int word = 0; word < 16; word++)
      if (row[32*word+:32] != path_loaded[side][32*word+:32])
        fail($sformatf("%s path totals word %0d reads %08h after a load of %08h", who, word,
                       row[32*word+:32], path_loaded[side][32*word+:32]));

    // path manager QP 0: the plane words load, the state counts are read only
    qp_loaded[side] = '0;
    for (int plane = 0; plane < Planes; plane++)
      qp_loaded[side][32*plane+:32] = 32'h0300_0000 | (32'(side) << 16) | (32'(plane) << 8);
    for (int word = 4; word < 8; word++) qp_loaded[side][32*word+:32] = 32'h0000_0077;
    qp_sent_pre[side] = pairs[0].flow[side].sent_end;
    sw[side].table_write(UnitPath, TableStats, 0, qp_loaded[side]);
    sw[side].table_read(UnitPath, TableStats, 0, row);
    for (int plane = 0; plane < Planes; plane++)
      if (row[32*plane+:32] != qp_loaded[side][32*plane+:32])
        fail($sformatf("%s path QP 0 plane %0d commands read %08h after a load of %08h", who,
                       plane, row[32*plane+:32], qp_loaded[side][32*plane+:32]));
    if (row[159:128] != 32'd8 || row[255:160] != '0)
      fail($sformatf("%s path QP 0 state counts read %0d %0d %0d %0d after a write, not 8 0 0 0",
                     who, row[159:128], row[191:160], row[223:192], row[255:224]));

    // tracker statistics refuse writes
    begin
      bit [511:0] tracker_before;
      sw[side].table_read(UnitTracker, TableStats, 'h80000, tracker_before);
      sw[side].table_write(UnitTracker, TableStats, 'h80000, {16{32'h0000_1234}}, 1);
      sw[side].table_read(UnitTracker, TableStats, 'h80000, row);
      if (row[383:128] != tracker_before[383:128])
        fail($sformatf("%s tracker unit row changed after a refused write", who));
    end
  end

  // counted traffic: Writes and WriteIMMs both ways on both QPs
  for (int side = 0; side < Sides; side++)
    for (int qp = 0; qp < 2; qp++) begin
      for (int index = 0; index < 3; index++) void'(post(side, qp, 4000 + 700 * index, 0));
      for (int index = 0; index < 2; index++) void'(post(side, qp, 1500, 1));
      imm_messages[1-side] += 2;
      sw[side].ring_sq(qp);
    end
  wait_done(300_000);
  u_top.wait_cycles(3000);

  for (int side = 0; side < Sides; side++) begin
    string who = side == 0 ? "a" : "b";
    for (int plane = 0; plane < Planes; plane++) begin
      longint frames_low = sb.counts.rx_frames[side][plane] - rx_frames_post[side][plane];
      longint frames_high = sb.counts.rx_frames[side][plane] - rx_frames_pre[side][plane];
      sw[side].table_read(UnitRx, TableStats, plane, row);
      if (frames_low < 3) fail($sformatf("%s plane %0d received only %0d frames", who, plane,
                                         frames_low));
      check_loaded($sformatf("%s receive plane %0d frames", who, plane), longint'(row[31:0]),
                   longint'(loaded_rx[side][plane][31:0]), frames_low, frames_high);
      check_loaded($sformatf("%s receive plane %0d bytes", who, plane), longint'(row[63:32]),
                   longint'(loaded_rx[side][plane][63:32]),
                   sb.counts.rx_bytes[side][plane] - rx_bytes_post[side][plane],
                   sb.counts.rx_bytes[side][plane] - rx_bytes_pre[side][plane] + 9000);
      check_loaded($sformatf("%s receive plane %0d headers dispatched", who, plane),
                   longint'(row[95:64]), longint'(loaded_rx[side][plane][95:64]), 1, frames_high);
      check_loaded($sformatf("%s receive plane %0d trimmed frames", who, plane),
                   longint'(row[127:96]), longint'(loaded_rx[side][plane][127:96]),
                   sb.counts.rx_trimmed[side][plane] - rx_trimmed_post[side][plane],
                   sb.counts.rx_trimmed[side][plane] - rx_trimmed_pre[side][plane]);
      check_loaded($sformatf("%s receive plane %0d headers without lines", who, plane),
                   longint'(row[159:128]), longint'(loaded_rx[side][plane][159:128]), 0,
                   frames_high);
      for (int word = 5; word <= 12; word++)
        check_loaded($sformatf("%s receive plane %0d drop word %0d", who, plane, word),
                     longint'(row[32*word+:32]), longint'(loaded_rx[side][plane][32*word+:32]), 0,
                     0);
    end

    sw[side].table_read(UnitDeliver, TableStats, 'h80000, row);
    check_loaded({who, " delivery headers dropped"}, longint'(row[63:32]),
                 longint'(deliver_loaded[side][63:32]), 0, 0);
    check_loaded({who, " delivery placement bursts"}, longint'(row[95:64]),
                 longint'(deliver_loaded[side][95:64]), 16, CounterMax);
    check_loaded({who, " delivery write errors"}, longint'(row[127:96]),
                 longint'(deliver_loaded[side][127:96]), 0, 0);
    check_loaded({who, " delivery WriteIMM completions"}, longint'(row[159:128]),
                 longint'(deliver_loaded[side][159:128]), imm_messages[side], imm_messages[side]);
    for (int word = 5; word <= 7; word++)
      check_loaded($sformatf("%s delivery unit word %0d", who, word), longint'(row[32*word+:32]),
                   longint'(deliver_loaded[side][32*word+:32]), 0, 1000);
    check_loaded({who, " delivery resource NACKs"}, longint'(row[287:256]),
                 longint'(deliver_loaded[side][287:256]), 0, 0);

    sw[side].table_read(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), row);
    check_loaded({who, " path commands with a path"}, longint'(row[31:0]),
                 longint'(path_loaded[side][31:0]), side_data_sent(side) - sent_pre[side],
                 side_data_sent(side) - sent_pre[side]);
    check_loaded({who, " path commands without a path"}, longint'(row[63:32]),
                 longint'(path_loaded[side][63:32]), 0, 0);
    for (int word = 2; word <= 4; word++)
      check_loaded($sformatf("%s path totals word %0d", who, word), longint'(row[32*word+:32]),
                   longint'(path_loaded[side][32*word+:32]), 0, 1000);
    for (int word = 5; word < 16; word++)
      check_loaded($sformatf("%s path totals word %0d", who, word), longint'(row[32*word+:32]),
                   longint'(path_loaded[side][32*word+:32]), 0, 0);

    sw[side].table_read(UnitPath, TableStats, 0, row);
    begin
      longint commands = 0;
      longint sent = pairs[0].flow[side].sent_end - qp_sent_pre[side];
      for (int plane = 0; plane < Planes; plane++) begin
        if (row[32*plane+:32] < qp_loaded[side][32*plane+:32])
          fail($sformatf("%s path QP 0 plane %0d commands %08h below the loaded %08h", who, plane,
                         row[32*plane+:32], qp_loaded[side][32*plane+:32]));
        commands += longint'(row[32*plane+:32]) - longint'(qp_loaded[side][32*plane+:32]);
      end
      if (commands != sent)
        fail($sformatf("%s path QP 0 counted %0d commands after the load, %0d packets were sent",
                       who, commands, sent));
    end
  end
  finish();
endtask

// ACK timer cycles up to the error: T, then (n + 1) T while n is at most the
// linear count, then doubling up to the cap, with the expiries' walk slack
function automatic longint ack_error_bound(int timeout_ticks, int retry_limit);
  longint total = 0;
  longint interval = timeout_ticks;
  for (int expiry = 0; expiry <= retry_limit; expiry++) begin
    total += interval;
    if (expiry + 1 <= AckLinear) interval = longint'(expiry + 2) * timeout_ticks;
    else interval = interval * 2;
    if (interval > AckCapTicks) interval = AckCapTicks;
  end
  return total * TickCycles + 4000;
endfunction

// Every SACK from b is lost once a's first packets have left, so a's Writes
// reach b's memory but stay unacknowledged. The ACK timer alone must raise
// the retry error at the QP's retry limit: no attempt above the limit, the
// oldest Write with the retry status and every later one flushed, one QP
// error event and one flushed event with the retry code, within the sum of
// the timer's intervals.
task automatic test_ack_timer_limit(int retry_limit);
  drop_direction lose = new();
  lug_ref_flow flow;
  lug_ref_event events[$];
  bit [1:0] state;
  bit [15:0] attempts = '0;
  longint lost_from;
  longint probes_before;
  longint bound = ack_error_bound(8, retry_limit);
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusRetry);
  setup_pair(0, 2'd0, 0, .retry_limit(retry_limit), .ack_timeout(8));
  flow = pairs[0].flow[0];
  lose.direction = DirBToA;
  u_top.u_fabric.model.filters.push_back(lose);
  for (int index = 0; index < 4; index++) void'(post(0, 0, 8192, 0));
  sw[0].ring_sq(0);
  while (flow.sent_end < 2) u_top.wait_cycles(1);
  lose.active = 1;
  lost_from = u_top.cycle;
  probes_before = sb.counts.probes;

  while (!flow.error && u_top.cycle - lost_from < bound) u_top.wait_cycles(16);
  $display("retry limit %0d: error after %0d cycles (bound %0d), %0d packets sent, %0d SACKs lost",
           retry_limit, u_top.cycle - lost_from, bound, flow.sent_end, lose.dropped);
  if (!flow.error) fail($sformatf("no QP error within %0d cycles of the SACKs being lost", bound));
  else if (flow.error_status != StatusRetry)
    fail($sformatf("QP error with status %02h, expected %02h", flow.error_status, StatusRetry));
  if (sb.counts.probes - probes_before < retry_limit)
    fail($sformatf("%0d probes before the retry error, expected at least %0d",
                   sb.counts.probes - probes_before, retry_limit));
  wait_done(100_000);
  foreach (flow.attempts_seen[number]) attempts |= flow.attempts_seen[number];
  $display("attempt counts sent %b", attempts);
  if ((attempts >> (retry_limit + 1)) != 0)
    fail($sformatf("an attempt count above the retry limit %0d was sent", retry_limit));
  sw[0].read_qp_state(0, state);
  if (state != QpStateError) fail($sformatf("QP_STATE reads %0d, expected error", state));
  u_top.wait_cycles(2000);
  read_all_events(0, events);
  if (events_of(events, 4'h1, 0) != 1)
    fail($sformatf("%0d QP error events for QP 0, expected one", events_of(events, 4'h1, 0)));
  if (events_of(events, 4'h2, 0) != 1)
    fail($sformatf("%0d QP flushed events for QP 0, expected one", events_of(events, 4'h2, 0)));
  foreach (events[index])
    if (events[index].code == 4'h2 && events[index].index == 0 && events[index].info != 12'd1)
      fail($sformatf("QP flushed event with code %0d, expected the retry code 1",
                     events[index].info));
  lose.active = 0;
  finish();
endtask

// Each round sends a burst on eight QPs whose per-packet timer is shorter
// than the round trip while b's SACKs are delayed by a step more than the
// round before, so the timers mark whole blocks pending and SACKs that clear
// those blocks arrive while the repair offers are being built, queued or
// committed. No PSN may be placed twice, every Write must complete once, and
// every counter must agree with the scoreboard.
task automatic test_offer_race();
  int qps = 8;
  int rounds = int'(plusarg_int("rounds", 16));
  lug_tb_path_cfg late = new();
  longint duplicates = 0;
  define_profile(0, 8, 0, Planes);
  quick_setup();
  start();
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0, .packet_timeout(6), .ack_timeout(64));
  for (int round = 0; round < rounds; round++) begin
    late.delay = 60 * round;
    late.jitter = 20;
    for (int plane = 0; plane < Planes; plane++)
      u_top.u_fabric.model.set_path(DirBToA, plane, AnyEntropy, late);
    for (int qp = 0; qp < qps; qp++) begin
      void'(post(0, qp, 16 * 1024, 0));
      void'(post(0, qp, int'(rng.between(1, 6000)), 0));
      sw[0].ring_sq(qp);
    end
    wait_done(200_000);
  end
  for (int qp = 0; qp < qps; qp++) duplicates += pairs[qp].flow[0].duplicates;
  $display("%0d retransmits, %0d duplicate arrivals at b", sb.counts.retransmits, duplicates);
  if (sb.counts.retransmits == 0) fail("no per-packet timer fired before its SACK");
  if (duplicates == 0) fail("no repair met a PSN that had already arrived");
  u_top.wait_cycles(2000);
  check_repairs(qps);
  finish();
endtask

// Placement and retransmit counts of a's QPs after the race. Each PSN must be
// placed once at b. A retransmit whose write-back found a new generation
// counts in the tracker's unit row instead of its QP's row, and it leaves
// only if its payload lines still hold its PSN, so the wire must carry at
// least the QP rows' count and at most that plus the stale count.
task automatic check_repairs(int qps);
  bit [511:0] row;
  longint per_qp = 0;
  longint on_wire = 0;
  longint stale;
  longint committed;
  for (int qp = 0; qp < qps; qp++) begin
    lug_ref_flow flow = pairs[qp].flow[0];
    longint sent_again =
        sb.counts.flow_retransmits.exists(flow.id) ? sb.counts.flow_retransmits[flow.id] : 0;
    sw[1].table_read(UnitDeliver, TableStats, qp, row);
    check_counter($sformatf("b QP %0d packets placed", qp), longint'(row[31:0]), flow.new_arrivals,
                  flow.new_arrivals - 1);
    if (flow.new_arrivals != flow.sent_end)
      fail($sformatf("QP %0d: %0d PSNs sent, %0d arrived", qp, flow.sent_end, flow.new_arrivals));
    check_counter($sformatf("b QP %0d duplicates", qp), longint'(row[47:32]), flow.duplicates,
                  flow.duplicates - 1, 16);
    sw[0].table_read(UnitTracker, TableStats, qp, row);
    per_qp += longint'(row[47:32]);
    on_wire += sent_again;
    if (longint'(row[47:32]) > sent_again)
      fail($sformatf("a QP %0d counts %0d retransmits, %0d left on the wire", qp, row[47:32],
                     sent_again));
  end
  sw[0].table_read(UnitTracker, TableStats, 'h80000, row);
  stale = longint'(row[63:32]);
  committed = longint'(row[351:320]);
  $display("retransmits: %0d on the wire, %0d in the QP rows, %0d stale, %0d committed", on_wire,
           per_qp, stale, committed);
  if (on_wire < per_qp || on_wire > per_qp + stale)
    fail($sformatf("%0d retransmits in the QP rows and %0d stale, %0d on the wire", per_qp, stale,
                   on_wire));
endtask

// a NACK from b's addresses on a plane to a's QP
function automatic lug_tb_frame nack_frame(int plane, bit [23:0] qpn, bit [23:0] psn,
                                           bit [3:0] reason, bit [3:0] attempt, bit [15:0] ev);
  lug_tb_frame_spec spec = new();
  lug_tb_frame frame;
  spec.dst_mac = local_mac(0, plane);
  spec.src_mac = local_mac(1, plane);
  spec.src_ip = local_gid(1);
  spec.dst_ip = local_gid(0);
  spec.dscp = sw[1].dscp_ctrl;
  spec.entropy = ev;
  spec.opcode = OpNack;
  spec.dest_qp = qpn;
  spec.psn = psn;
  spec.control_length = 8;
  frame = build_frame(spec);
  for (int index = RequestOffset; index < frame.length() - 4; index++) frame.data[index] = 8'h00;
  be_put(frame.data, RequestOffset, 3, 128'(psn));
  frame.data[RequestOffset+4] = {reason, attempt};
  be_put(frame.data, RequestOffset + 5, 2, 128'(ev));
  frame.seal();
  return frame;
endfunction

// a's tracker drop row: NACKs dropped at lookup and at apply
task automatic read_nack_drops(output longint lookup, output longint apply);
  bit [511:0] row;
  sw[0].table_read(UnitTracker, TableStats, 'h80001, row);
  lookup = longint'(row[95:64]);
  apply = longint'(row[127:96]);
endtask

// SACKs from b are held for 20,000 cycles, so a's eight PSNs stay
// unacknowledged at attempt 0. NACKs for PSN 3 at attempt 0 with every
// reason code but trimmed, resource, access and remote error are injected at
// a. None may cause a retransmit, a timeout or NACK count or an error, and the
// Write must complete once the SACKs arrive. With count_drops each must also
// be counted as dropped at apply.
task automatic test_nack_reason(bit count_drops);
  lug_tb_path_cfg late = new();
  lug_tb_path_cfg direct = new();
  lug_ref_flow flow;
  bit [15:0] nack_ev = 16'h7e01;
  bit [3:0] reasons[$] = '{4'd0, 4'd5, 4'd6, 4'd7, 4'd8, 4'd9, 4'd10, 4'd11, 4'd12, 4'd13, 4'd14,
                           4'd15};
  longint lookup_before;
  longint apply_before;
  longint lookup_after;
  longint apply_after;
  bit [511:0] row;
  bit [1:0] state;
  define_profile(0, 8, 0, Planes);
  start();
  late.delay = 20_000;
  direct.delay = 10;
  for (int plane = 0; plane < Planes; plane++) begin
    u_top.u_fabric.model.set_path(DirBToA, plane, AnyEntropy, late);
    u_top.u_fabric.model.set_path(DirBToA, plane, int'(nack_ev), direct);
  end
  setup_pair(0, 2'd0, 0, .ack_timeout(2048));
  flow = pairs[0].flow[0];
  void'(post(0, 0, 8 * 1024, 0));
  sw[0].ring_sq(0);
  while (flow.sent_end < 8) u_top.wait_cycles(4);
  u_top.wait_cycles(500);
  read_nack_drops(lookup_before, apply_before);

  foreach (reasons[index]) begin
    int plane = index % Planes;
    lug_tb_frame frame = nack_frame(plane, flow.cfg.requester_qpn, 24'd3, reasons[index], 4'd0,
                                    nack_ev);
    u_top.u_fabric.model.ingress(DirBToA, plane, frame, u_top.cycle);
    u_top.wait_cycles(40);
  end
  u_top.wait_cycles(2000);
  read_nack_drops(lookup_after, apply_after);
  $display("NACKs with other reasons: %0d dropped at lookup, %0d at apply",
           lookup_after - lookup_before, apply_after - apply_before);
  if (count_drops &&
      (apply_after - apply_before != reasons.size() || lookup_after != lookup_before)) begin
    fail($sformatf("%0d NACKs injected, %0d counted as dropped at apply and %0d at lookup",
                   reasons.size(), apply_after - apply_before, lookup_after - lookup_before));
    sw[0].table_read(UnitTracker, TableStats, 'h80001, row);
    $display("a's tracker drop row %064h", row[255:0]);
    for (int plane = 0; plane < Planes; plane++) begin
      sw[0].table_read(UnitRx, TableStats, plane, row);
      $display("a's receive plane %0d row %0112h", plane, row[447:0]);
    end
  end
  if (sb.counts.retransmits != 0)
    fail($sformatf("%0d retransmits after NACKs with other reasons", sb.counts.retransmits));
  sw[0].read_qp_state(0, state);
  if (state != QpStateReady || flow.error) fail("a NACK with another reason put the QP in error");
  sw[0].table_read(UnitTracker, TableStats, 0, row);
  if (row[127:48] != '0)
    fail($sformatf("a's QP 0 timeout and NACK counters read %020h, expected zero", row[127:48]));
  if (flow.cum != 0) fail("a SACK arrived before the NACKs were checked");

  wait_done(100_000);
  if (sb.counts.retransmits != 0)
    fail($sformatf("%0d retransmits before the held SACKs arrived", sb.counts.retransmits));
  finish();
endtask

// CC profile row as written by lug_ref_sw
function automatic bit [511:0] cc_profile_row(bit [15:0] init_kb, bit [15:0] min_kb,
                                              bit [15:0] max_kb, bit [15:0] ai_step,
                                              bit [7:0] md_factor, bit [15:0] target_delay,
                                              bit [7:0] bp_penalty, bit pace);
  bit [511:0] row = '0;
  row[15:0] = init_kb;
  row[31:16] = min_kb;
  row[47:32] = max_kb;
  row[63:48] = ai_step;
  row[71:64] = md_factor;
  row[87:72] = target_delay;
  row[95:88] = bp_penalty;
  row[96] = pace;
  return row;
endfunction

// a table command's busy time as software sees it, in cycles
task automatic timed_read(int side, bit [3:0] unit, bit [7:0] table_id, int index,
                          output bit [511:0] row, output longint cycles);
  longint started = u_top.cycle;
  sw[side].table_read(unit, table_id, index, row);
  cycles = u_top.cycle - started;
endtask

// Sixteen QPs each way with an ack on every packet keep the congestion
// controller's admission busy with acknowledgments and commit copies while
// software reads and writes its tables. Every access must be answered without
// error in bounded time and return what was written or a value the chapter
// allows, and the traffic must go on meanwhile.
task automatic test_cc_config_load();
  int qps = 16;
  int accesses = int'(plusarg_int("accesses", 60));
  longint worst = 0;
  longint sent_before;
  bit [511:0] row;
  longint cycles;
  define_profile(0, 16, 0, Planes);
  ack_every_packet = 1;
  ready_sets_paths = 1;
  quick_setup();
  start();
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0);
  keep_busy(qps, 0, 8 * 1024, 4000, 4);
  keep_busy(qps, 1, 8 * 1024, 4000, 4);
  sent_before = sb.counts.data_sent;

  for (int access = 0; access < accesses; access++) begin
    int side = access % Sides;
    int profile = 1 + (access / Sides) % 15;
    bit [511:0] written = cc_profile_row(16'(8 + access), 16'(2 + access % 3), 16'(1000 + access),
                                         16'(512 + access), 8'(64 + access), 16'(1500 + access),
                                         8'(access), access[0]);
    case (access % 4)
      0: begin
        sw[side].table_write(UnitCc, TableCcProfile, profile, written);
        timed_read(side, UnitCc, TableCcProfile, profile, row, cycles);
        if (row[96:0] != written[96:0])
          fail($sformatf("side %0d CC profile %0d read %025h after writing %025h", side, profile,
                         row[96:0], written[96:0]));
      end
      1: begin
        longint window;
        timed_read(side, UnitCc, TableStats, access % qps, row, cycles);
        window = longint'(row[31:0]);
        if (window < 4 * 1024 || window > 16384 * 1024)
          fail($sformatf("side %0d QP %0d window %0d outside the profile's bounds", side,
                         access % qps, window));
      end
      2: begin
        timed_read(side, UnitCc, TableCcProfile, 0, row, cycles);
        if (row[96:0] != cc_profile_row(16'd64, 16'd4, 16'd16384, 16'd1024, 8'd128, 16'd2000,
                                        8'd32, 1'b0))
          fail($sformatf("side %0d CC profile 0 read %025h", side, row[96:0]));
      end
      default: begin
        timed_read(side, UnitCc, TableStats, 'h10000, row, cycles);
        if (row[31:0] == 0) fail($sformatf("side %0d CC applied no acknowledgment", side));
      end
    endcase
    if (cycles > worst) worst = cycles;
  end
  $display("%0d CC accesses under load, longest read %0d cycles, %0d data packets sent meanwhile",
           accesses, worst, sb.counts.data_sent - sent_before);
  if (worst > 1500) fail($sformatf("a CC read took %0d cycles under load", worst));
  if (sb.counts.data_sent - sent_before < 200)
    fail($sformatf("only %0d data packets sent during the accesses",
                   sb.counts.data_sent - sent_before));
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

// Every frame is marked CE while QP 0 sends under a profile whose minimum
// window is 16 KB and whose cut is the largest allowed, so the window law
// drives the window towards zero. It must never read below 16 KB, must reach
// exactly 16 KB, and the QP must keep sending there. QP 1's context asks for
// an initial window of 8 KB, below the minimum, and must start at 16 KB.
task automatic test_cc_window_floor();
  longint window;
  longint srtt;
  longint lowest = CounterMax;
  longint at_floor = 0;
  longint acked;
  int floor_bytes = 16 * 1024;
  define_profile(0, 8, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  for (int side = 0; side < Sides; side++)
    sw[side].write_cc_profile(0, .init_kb(64), .min_kb(16), .md_factor(255));
  setup_pair(0, 2'd0, 0);
  setup_pair(1, 2'd0, 0, .init_window_kb(8));
  read_cc_row(0, 1, window, srtt);
  $display("QP 1 window at ready %0d", window);
  if (window != floor_bytes)
    fail($sformatf("QP 1 starts with window %0d, expected the minimum %0d", window, floor_bytes));

  keep_busy(1, 0, 32 * 1024, 10_000, 8);
  u_top.u_fabric.model.default_cfg.ecn_ppm = 1_000_000;
  for (int sample = 0; sample < 80; sample++) begin
    read_cc_row(0, 0, window, srtt);
    if (window < lowest) lowest = window;
    if (window == floor_bytes) at_floor++;
    if (window < floor_bytes)
      fail($sformatf("QP 0 window %0d below the minimum %0d", window, floor_bytes));
    u_top.wait_cycles(400);
  end
  acked = flow_acked(pairs[0].flow[0]);
  u_top.wait_cycles(10_000);
  $display("lowest window %0d, %0d of 80 samples at the minimum, %0d bytes acknowledged after",
           lowest, at_floor, flow_acked(pairs[0].flow[0]) - acked);
  if (at_floor == 0) fail($sformatf("QP 0 window never reached the minimum, lowest %0d", lowest));
  if (flow_acked(pairs[0].flow[0]) == acked) fail("QP 0 stopped sending at the minimum window");
  u_top.u_fabric.model.default_cfg.ecn_ppm = 0;
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

// Sixteen QPs each way send 256-byte Writes with an ack on every packet, so
// the framer's lookup has a data command or a control request for almost
// every slot. Software reads and rewrites the peer address rows and reads QP
// contexts meanwhile. Every access must be served in bounded time with the
// row last written, and both directions must keep sending.
task automatic test_framer_config_patience();
  int qps = 16;
  int accesses = int'(plusarg_int("accesses", 48));
  longint worst = 0;
  longint sent_before;
  longint cycles;
  bit [511:0] row;
  define_profile(0, 16, 0, Planes);
  ack_every_packet = 1;
  ready_sets_paths = 1;
  quick_setup();
  start();
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0);
  keep_busy(qps, 0, 256, 4000, 16);
  keep_busy(qps, 1, 256, 4000, 16);
  sent_before = sb.counts.data_sent;

  for (int access = 0; access < accesses; access++) begin
    int side = access % Sides;
    int plane = (access / Sides) % Planes;
    if (access % 4 == 3) begin
      int qp = access % qps;
      timed_read(side, UnitFramer, TableQpc, qp, row, cycles);
      if (row[23:0] != sw[1-side].qpn(qp) || !row[29])
        fail($sformatf("side %0d framer QP %0d destination QPN %06h, ack on every packet %0d",
                       side, qp, row[23:0], row[29]));
    end else begin
      if (access % 4 == 1)
        sw[side].write_peer_addr(0, plane, local_mac(1 - side, plane), local_gid(1 - side));
      timed_read(side, UnitFramer, TablePeerAddr, plane, row, cycles);
      if (row[47:0] != local_mac(1 - side, plane) || row[175:48] != local_gid(1 - side))
        fail($sformatf("side %0d peer address row %0d read %012h %032h", side, plane, row[47:0],
                       row[175:48]));
    end
    if (cycles > worst) worst = cycles;
  end
  $display("%0d framer accesses under load, longest read %0d cycles, %0d data packets meanwhile",
           accesses, worst, sb.counts.data_sent - sent_before);
  if (worst > 1500) fail($sformatf("a framer read took %0d cycles under load", worst));
  if (sb.counts.data_sent - sent_before < 400)
    fail($sformatf("only %0d data packets sent during the accesses",
                   sb.counts.data_sent - sent_before));
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

// QP 0 at a names as its requester CQ one that was never configured (or a
// number not below NumCq). Its Write reaches b, and the success CQE must be
// dropped and counted with no CQ error event, the QP must go to error with
// the CQ overflow code, and nothing may be written for it. A doorbell for the
// flushed QP before it is reset must fetch and send nothing. After a reset
// and a context with a configured CQ the QP must work again.
task automatic test_cq_missing(int cq);
  lug_ref_flow flow;
  lug_ref_event events[$];
  lug_ref_wqe late_wqe = new();
  bit [511:0] earlier;
  bit [511:0] row;
  bit [511:0] qp_row;
  bit [1:0] state;
  longint sent;
  define_profile(0, 8, 0, Planes);
  start();
  setup_pair(0, 2'd0, 0, .requester_cq(cq < int'(lug_cfg_pkg::NumCq) ? cq : RequesterCq));
  setup_pair(1, 2'd0, 0);
  flow = pairs[0].flow[0];
  if (cq >= int'(lug_cfg_pkg::NumCq)) begin
    // the work engine keeps such a CQ as absent and answers the write with err
    sw[0].qp_state(0, QpStateError);
    u_top.wait_cycles(2000);
    sw[0].qp_state(0, QpStateReset);
    pairs[0].qpc[0].req_cq = 16'(cq);
    sw[0].table_write(UnitEvery, TableQpc, 0, pairs[0].qpc[0].row(), 1);
    sw[0].table_read(UnitWork, TableQpc, 0, row);
    if (row[159:144] != 16'hffff)
      fail($sformatf("work engine reads requester CQ %04h, expected ffff", row[159:144]));
    sw[0].qp_state(0, QpStateReady);
    u_top.wait_cycles(1000);
    read_all_events(0, events);
    events.delete();
  end
  sw[0].table_read(UnitWork, TableStats, 'h10000, earlier);

  void'(post(0, 0, 3000, 0));
  sw[0].ring_sq(0);
  void'(post(0, 1, 3000, 0));
  sw[0].ring_sq(1);
  while (flow.placed < flow.posted_end) u_top.wait_cycles(16);
  u_top.wait_cycles(3000);

  sw[0].read_qp_state(0, state);
  if (state != QpStateError)
    fail($sformatf("QP 0 state %0d after its CQE found no CQ, expected error", state));
  sw[0].table_read(UnitWork, TableStats, 'h10000, row);
  $display("work totals: CQEs dropped %0d, CQs put in error %0d, QPs flushed %0d",
           row[159:128] - earlier[159:128], row[255:224] - earlier[255:224],
           row[319:288] - earlier[319:288]);
  if (row[159:128] - earlier[159:128] != 1)
    fail($sformatf("%0d CQEs dropped, expected the one success CQE",
                   row[159:128] - earlier[159:128]));
  if (row[255:224] != earlier[255:224]) fail("a CQ was put in error");
  if (row[63:32] - earlier[63:32] != 1)
    fail($sformatf("%0d success CQEs written, expected QP 1's only",
                   row[63:32] - earlier[63:32]));
  sw[0].table_read(UnitWork, TableStats, 0, qp_row);
  if (qp_row[63:32] != 0)
    fail($sformatf("%0d CQEs written for QP 0, expected none", qp_row[63:32]));
  read_all_events(0, events);
  foreach (events[index])
    if (events[index].code == 4'h3)
      fail($sformatf("CQ error event for CQ %0d, info %0d", events[index].index,
                     events[index].info));
  if (events_of(events, 4'h1, 0) != 1)
    fail($sformatf("%0d QP error events for QP 0, expected one", events_of(events, 4'h1, 0)));
  if (events_of(events, 4'h2, 0) != 1)
    fail($sformatf("%0d QP flushed events for QP 0, expected one", events_of(events, 4'h2, 0)));
  foreach (events[index])
    if (events[index].code == 4'h2 && events[index].index == 0 && events[index].info != 12'd9)
      fail($sformatf("QP flushed event with code %0d, expected CQ overflow (9)",
                     events[index].info));

  // the model expects the dropped success CQE
  if (flow.requester_cqes.size() != 1 || flow.requester_cqes[0].status != StatusSuccess)
    fail($sformatf("the model holds %0d expected CQEs for QP 0, expected one success",
                   flow.requester_cqes.size()));
  flow.requester_cqes.delete();

  // a doorbell for the flushed QP, unknown to the model
  late_wqe.opcode = WqeOpWrite;
  late_wqe.wr_id = 64'h5eed;
  late_wqe.local_addr = source_base(0, 0);
  late_wqe.length = 2000;
  late_wqe.remote_va = window_base(1, 0);
  late_wqe.rkey = window_rkey(1, 0);
  sw[0].post_wqe(0, late_wqe);
  sent = sb.counts.data_sent;
  sw[0].table_read(UnitWork, TableStats, 0, earlier);
  sw[0].ring_sq(0);
  u_top.wait_cycles(5000);
  sw[0].table_read(UnitWork, TableStats, 0, qp_row);
  if (sb.counts.data_sent != sent) fail("data sent after a doorbell for a flushed QP");
  if (qp_row[31:0] != earlier[31:0])
    fail($sformatf("%0d WQEs fetched for the flushed QP", qp_row[31:0] - earlier[31:0]));
  if (qp_row[63:32] != 0) fail("a CQE written for the flushed QP after its doorbell");

  // back to work with a configured CQ
  sw[1].qp_state(0, QpStateError);
  u_top.wait_cycles(2000);
  for (int side = 0; side < Sides; side++) sw[side].qp_state(0, QpStateReset);
  u_top.wait_cycles(200);
  sb.drop_flows();
  pairs.delete();
  setup_pair(0, 2'd0, 0);
  void'(post(0, 0, 2500, 0));
  sw[0].ring_sq(0);
  wait_done(100_000);
  finish();
endtask

// QP 0 sends one message at a time, each posted at a different moment
// around the end of the one before: while its packets are still being
// committed, right after, or later. QPs 1 and 2 keep the scheduler turning
// over with long Writes meanwhile. Every message of QP 0 must go out within
// a bound of its doorbell and complete.
task automatic test_sched_refill();
  int rounds = int'(plusarg_int("rounds", 40));
  lug_ref_flow flow;
  longint slowest = 0;
  define_profile(0, 8, 0, Planes);
  quick_setup();
  start();
  for (int qp = 0; qp < 3; qp++) setup_pair(qp, 2'd0, 0);
  flow = pairs[0].flow[0];
  fork
    keep_busy_one(0, 1, 64 * 1024, 4);
    keep_busy_one(0, 2, 64 * 1024, 4);
  join_none
  u_top.wait_cycles(3000);
  for (int round = 0; round < rounds; round++) begin
    longint first_end = flow.posted_end;
    longint rung;
    int packets = 1 + round % 4;
    void'(post(0, 0, packets * 1024, 0));
    sw[0].ring_sq(0);
    // the next message is posted after a share of this one has been sent
    while (flow.sent_end < first_end + (round % (packets + 1))) u_top.wait_cycles(1);
    u_top.wait_cycles(int'(rng.below(64)) * (round % 3));
    void'(post(0, 0, 1024, 0));
    rung = u_top.cycle;
    sw[0].ring_sq(0);
    while (flow.sent_end < flow.posted_end && u_top.cycle - rung < 30_000) u_top.wait_cycles(4);
    if (flow.sent_end < flow.posted_end) begin
      fail($sformatf("round %0d: a message posted to QP 0 not sent within 30,000 cycles", round));
      break;
    end
    if (u_top.cycle - rung > slowest) slowest = u_top.cycle - rung;
    u_top.wait_cycles(int'(rng.below(1500)));
  end
  $display("slowest message of QP 0: %0d cycles from doorbell to last packet", slowest);
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

// Every path of QP 0 and QP 1 is DENIED before their Writes are posted, so the
// path manager takes their commands with no usable path. Nothing may be sent,
// and every command the scheduler commits for them must count as one without a
// path. The first command of each QP closes its gate and the scheduler then
// holds the QP's data, so only that command is sure to reach the path manager.
// The tracker holds both QPs from their first command on, so no retransmit may
// be committed meanwhile. QP 0's paths then return to GOOD and its Writes must
// complete within two ACK intervals. QP 1's never return, so it must reach the
// retry error with its oldest Write at the retry status and the other flushed.
task automatic test_no_path_command();
  lug_ref_flow flows[2];
  bit [511:0] earlier;
  bit [511:0] row;
  bit [511:0] sched_earlier;
  bit [511:0] sched_row;
  bit [511:0] qp_row;
  longint committed;
  longint without;
  bit [1:0] state;
  longint restored;
  longint interval_cycles = 64 * TickCycles;
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusRetry);
  setup_pair(0, 2'd0, 0, .ack_timeout(64));
  setup_pair(1, 2'd0, 0, .ack_timeout(8), .retry_limit(2));
  for (int qp = 0; qp < 2; qp++) begin
    flows[qp] = pairs[qp].flow[0];
    for (int path = 0; path < 8; path++) sw[0].write_path_state(qp, path, PathDenied);
    for (int path = 0; path < 8; path++)
      sb.add_path(flows[qp], profile_plane[0][path], profile_ev[0][path], PathDenied);
  end
  sw[0].table_read(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), earlier);
  sw[0].table_read(UnitSched, TableStats, 32'h10000, sched_earlier);
  for (int qp = 0; qp < 2; qp++) begin
    void'(post(0, qp, 2048, 0));
    void'(post(0, qp, 1000, 0));
    sw[0].ring_sq(qp);
  end
  u_top.wait_cycles(2500);

  // a commits data only for these two QPs, so its unit counts are theirs
  sw[0].table_read(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), row);
  sw[0].table_read(UnitSched, TableStats, 32'h10000, sched_row);
  committed = longint'(sched_row[31:0] - sched_earlier[31:0]) +
      longint'(sched_row[127:96] - sched_earlier[127:96]);
  without = longint'(row[63:32] - earlier[63:32]);
  $display("commands committed %0d, with a path %0d, without %0d", committed,
           row[31:0] - earlier[31:0], without);
  if (sb.counts.data_sent != 0) fail($sformatf("%0d data packets sent with every path denied",
                                               sb.counts.data_sent));
  if (row[31:0] != earlier[31:0])
    fail($sformatf("%0d commands counted with a path", row[31:0] - earlier[31:0]));
  if (without != committed)
    fail($sformatf("%0d commands counted without a path, %0d committed", without, committed));
  for (int qp = 0; qp < 2; qp++) begin
    sw[0].table_read(UnitSched, TableStats, qp, qp_row);
    $display("QP %0d: %0d data packets and %0d retransmits committed", qp, qp_row[31:0],
             qp_row[127:96]);
    if (qp_row[31:0] == 0) fail($sformatf("QP %0d committed no data before its gate closed", qp));
    if (qp_row[127:96] != 0)
      fail($sformatf("QP %0d committed %0d retransmits while held", qp, qp_row[127:96]));
  end

  for (int path = 0; path < 8; path++) sw[0].write_path_state(0, path, PathGood);
  for (int path = 0; path < 8; path++)
    sb.add_path(flows[0], profile_plane[0][path], profile_ev[0][path], PathGood);
  restored = u_top.cycle;
  while (flows[0].oldest_open != flows[0].msgs.size() &&
         u_top.cycle - restored < 2 * interval_cycles + 4000)
    u_top.wait_cycles(16);
  $display("QP 0 completed %0d cycles after its paths returned", u_top.cycle - restored);
  if (flows[0].oldest_open != flows[0].msgs.size())
    fail("QP 0's Writes not complete within two ACK intervals of its paths' return");

  wait_done(100_000);
  if (!flows[1].error) fail("QP 1 without a path did not go to error");
  else if (flows[1].error_status != StatusRetry)
    fail($sformatf("QP 1 error status %02h, expected %02h", flows[1].error_status, StatusRetry));
  if (flows[1].sent_end != 0) fail("QP 1 sent data with every path denied");
  sw[0].read_qp_state(1, state);
  if (state != QpStateError) fail($sformatf("QP 1 state %0d, expected error", state));
  if (flows[0].error) fail("QP 0 went to error");
  finish();
endtask

// Every data frame from a is lost, so no Write completes, and each of 32 QPs
// is put in error a different time after its doorbell: before its WQEs are
// fetched, while the scheduler opens its list, while its packets are being
// committed, or after. Each QP must end with one flushed event and every
// Write flushed once, and a fresh QP must then complete a Write.
task automatic test_error_at_start();
  int qps = 32;
  drop_direction blackout = new();
  lug_ref_event events[$];
  int missing = 0;
  define_profile(0, Planes, 0, Planes);
  quick_setup();
  start();
  for (int qp = 0; qp <= qps; qp++) setup_pair(qp, 2'd0, 0, .ack_timeout(60_000));
  blackout.direction = DirAToB;
  blackout.active = 1;
  u_top.u_fabric.model.filters.push_back(blackout);
  for (int qp = 0; qp < qps; qp++) begin
    int delay = (qp * 53) % 1700;
    void'(post(0, qp, 6000, 0));
    void'(post(0, qp, 3000, 0));
    sw[0].ring_sq(qp);
    u_top.wait_cycles(delay);
    sb.model.set_error(pairs[qp].flow[0], StatusFlushed, 0);
    sw[0].qp_state(qp, QpStateError);
    // the queue holds 64 events and each QP raises two
    if (qp % 8 == 7) read_all_events(0, events);
  end
  u_top.wait_cycles(3000);
  blackout.active = 0;
  void'(post(0, qps, 8192, 0));
  sw[0].ring_sq(qps);
  wait_done(100_000);
  for (int qp = 0; qp < qps; qp++) missing += pairs[qp].flow[0].requester_cqes.size() != 0;
  if (missing != 0) fail($sformatf("%0d of %0d QPs without all their flush CQEs", missing, qps));
  read_all_events(0, events);
  for (int qp = 0; qp < qps; qp++)
    if (events_of(events, 4'h2, qp) != 1)
      fail($sformatf("%0d flushed events for QP %0d, expected one", events_of(events, 4'h2, qp),
                     qp));
  finish();
endtask
