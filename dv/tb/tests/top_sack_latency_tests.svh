// SACK report latency tests of top_tb, selected by +test=NAME

task automatic run_sack_latency_test(string name, output bit found);
  found = 1;
  case (name)
    "sack_latency": test_sack_latency();
    default: found = 0;
  endcase
endtask

// Passes every frame to the scoreboard, then times each PSN of the flows
// from a to b from its first beat at b's receive port to the first beat of
// the first SACK at b's transmit port whose cumulative ack or bitmask
// reports it. SACKs are taken in the order they end at the tap, so of two
// SACKs on different planes the one that ends first counts. Data PSNs that
// leave a twice and probes are counted too.
class sack_report_clock extends lug_ref_frame_sink;
  lug_ref_scoreboard sb;
  longint bound;
  longint arrived_at[int][longint];
  bit unreported[int][longint];
  longint last_sack_at[int];
  longint sends[int][longint];

  longint measured = 0;
  longint over_bound = 0;
  longint over_bound_passed = 0;
  longint over_4000 = 0;
  longint over_7000 = 0;
  longint worst = -1;
  string worst_text = "";
  string late_texts[$];
  string late_passed_texts[$];
  longint undecoded = 0;
  longint arrivals_unknown = 0;
  longint sacks_unknown = 0;
  longint trimmed = 0;
  longint late_arrivals = 0;
  longint resent = 0;
  string first_resent = "";
  longint probes = 0;
  string first_probe = "";

  function new(lug_ref_scoreboard sb, longint bound);
    this.sb = sb;
    this.bound = bound;
  endfunction

  virtual function void on_frame(int side, bit transmit, int plane, lug_tb_frame frame);
    lug_ref_header header = new();
    frame_kind_e kind;
    sb.on_frame(side, transmit, plane, frame);
    kind = sb.codec.decode_header(frame, header);

    if (transmit && frame.has_bth() && frame.opcode() == OpProbe) begin
      probes++;
      if (first_probe == "")
        first_probe = $sformatf(
            "%s plane %0d cycle %0d to QPN %06h", side == 0 ? "a" : "b", plane,
            frame.ingress_cycle, frame.dest_qp());
    end

    if (side == 0 && transmit && kind == FrameData) note_send(header, frame);
    if (side == 1 && !transmit && kind == FrameData) note_arrival(header, frame);
    if (side == 1 && transmit && frame.has_bth() && frame.opcode() == OpSack) begin
      if (kind != FrameSack || !header.icrc_ok) begin
        undecoded++;
        return;
      end
      note_sack(header, frame);
    end
  endfunction

  local function void note_send(lug_ref_header header, lug_tb_frame frame);
    lug_ref_flow flow;
    longint number;
    if (!sb.by_responder[1].exists(int'(header.dest_qpn))) return;
    flow = sb.by_responder[1][int'(header.dest_qpn)];
    number = sb.model.sequence_of(flow, header.psn, flow.cum);
    if (sends.exists(flow.id) && sends[flow.id].exists(number)) sends[flow.id][number]++;
    else sends[flow.id][number] = 1;
    if (sends[flow.id][number] > 1 || header.rtx) begin
      resent++;
      if (first_resent == "")
        first_resent = $sformatf(
            "%s PSN %06h at cycle %0d%s", flow.cfg.name, header.psn, frame.ingress_cycle,
            header.rtx ? " with rtx set" : "");
    end
  endfunction

  local function void note_arrival(lug_ref_header header, lug_tb_frame frame);
    lug_ref_flow flow;
    longint number;
    if (!sb.by_responder[1].exists(int'(header.dest_qpn))) begin
      arrivals_unknown++;
      return;
    end
    if (header.trimmed) begin
      trimmed++;
      return;
    end
    flow = sb.by_responder[1][int'(header.dest_qpn)];
    number = sb.model.sequence_of(flow, header.psn, flow.rsp_cum);
    if (arrived_at.exists(flow.id) && arrived_at[flow.id].exists(number)) return;
    arrived_at[flow.id][number] = frame.ingress_cycle;
    unreported[flow.id][number] = 1;
  endfunction

  local function void note_sack(lug_ref_header header, lug_tb_frame frame);
    lug_ref_sack sack = sb.codec.decode_sack(frame, header);
    lug_ref_flow flow;
    longint cum;
    longint base;
    longint number;
    longint reported[$];
    if (!sb.by_requester[0].exists(int'(header.dest_qpn))) begin
      sacks_unknown++;
      return;
    end
    flow = sb.by_requester[0][int'(header.dest_qpn)];
    cum  = sb.model.sequence_of(flow, sack.cum_ack, flow.rsp_cum);
    base = sb.model.sequence_of(flow, sack.base, cum);

    if (unreported.exists(flow.id)) begin
      if (unreported[flow.id].first(number))
        do begin
          if (number >= cum) break;
          reported.push_back(number);
        end while (unreported[flow.id].next(number));
      for (int bit_index = 0; bit_index < 64; bit_index++)
        if (sack.bitmap[bit_index] && unreported[flow.id].exists(base + bit_index) &&
            base + bit_index >= cum)
          reported.push_back(base + bit_index);
    end
    foreach (reported[index]) record(flow, reported[index], frame.ingress_cycle, sack, cum);
    last_sack_at[flow.id] = frame.ingress_cycle;
  endfunction

  local function void record(lug_ref_flow flow, longint number, longint report_cycle,
                             lug_ref_sack sack, longint cum);
    longint arrival = arrived_at[flow.id][number];
    longint latency = report_cycle - arrival;
    // an earlier SACK of the QP left after the arrival without reporting it
    bit passed = last_sack_at.exists(flow.id) && last_sack_at[flow.id] > arrival;
    string text = $sformatf(
        "%s PSN %06h arrived at cycle %0d, first reported at cycle %0d by %s (seq %0d), %0d cycles",
        flow.cfg.name, sb.model.psn_of(flow, number), arrival, report_cycle,
        number < cum ? "the cumulative ack" : "the bitmask", sack.seq, latency);
    if (passed)
      text = $sformatf("%s; a SACK of the QP without it left at cycle %0d", text,
                       last_sack_at[flow.id]);
    unreported[flow.id].delete(number);
    if (latency < 0) begin
      late_arrivals++;
      return;
    end
    measured++;
    if (latency > worst) begin
      worst = latency;
      worst_text = text;
    end
    if (latency > 4000) over_4000++;
    if (latency > 7000) over_7000++;
    if (latency > bound) begin
      over_bound++;
      if (passed) over_bound_passed++;
      if (late_texts.size() < 4) late_texts.push_back(text);
      if (passed && late_passed_texts.size() < 4) late_passed_texts.push_back(text);
    end
  endfunction

  function longint never_reported(output string first);
    longint count = 0;
    first = "";
    foreach (unreported[id]) begin
      longint number;
      count += unreported[id].num();
      if (first == "" && unreported[id].first(number))
        first = $sformatf(
            "%s PSN %06h arrived at cycle %0d", sb.model.flows[id].cfg.name,
            sb.model.psn_of(sb.model.flows[id], number), arrived_at[id][number]);
    end
    return count;
  endfunction
endclass

// timeouts and retransmits in the tracker's statistics rows
task automatic check_requester_timers(int side, int qps);
  bit [511:0] row;
  longint timeouts = 0;
  longint retransmits = 0;
  string who = side == 0 ? "a" : "b";
  for (int qp = 0; qp < qps; qp++) begin
    sw[side].table_read(UnitTracker, TableStats, qp, row);
    if (row[63:48] != 0 || row[47:32] != 0)
      $display("%s: tracker QP %0d: %0d timeouts, %0d retransmits", who, qp, row[63:48],
               row[47:32]);
    timeouts += longint'(row[63:48]);
    retransmits += longint'(row[47:32]);
  end
  sw[side].table_read(UnitTracker, TableStats, 'h80000, row);
  $display("%s: tracker QP rows: %0d timeouts, %0d retransmits; unit row: %0d timeouts, %0d retransmits committed",
           who, timeouts, retransmits, row[319:288], row[351:320]);
  if (timeouts != 0 || row[319:288] != 0)
    fail($sformatf("%s: the tracker counted %0d ACK or per-packet timeouts (unit row %0d)", who,
                   timeouts, row[319:288]));
  if (retransmits != 0 || row[351:320] != 0)
    fail($sformatf("%s: the tracker counted %0d retransmits (unit row %0d)", who, retransmits,
                   row[351:320]));
endtask

// Requesters of a keep six Writes of 1 to 16,384 bytes open on each of 32
// QPs for 60,000 cycles, at a random MTU per QP, over 16 entropy values
// sprayed over every plane. Nothing is lost. The globals stay at their reset
// values and the QP timers at the context defaults in ticks of 425 cycles.
// Host writes of b take 100 cycles unless +write_latency and +write_jitter
// set them.
// Every PSN must be reported by a SACK of b within the coalescing timeout
// plus 850 cycles (2 us) of its arrival, and no PSN may be sent twice, no
// probe sent and no timeout counted.
task automatic test_sack_latency();
  int qps = int'(plusarg_int("qps", 32));
  int depth = int'(plusarg_int("depth", 6));
  int busy_cycles = int'(plusarg_int("busy_cycles", 60_000));
  int max_length = int'(plusarg_int("max_length", 16_384));
  int write_latency = int'(plusarg_int("write_latency", 100));
  int write_jitter = int'(plusarg_int("write_jitter", 0));
  longint sack_timeout = Planes == 2 ? 6000 : 3000;
  longint budget = 850;
  sack_report_clock clock;
  longint started;
  longint never;
  string first_never;
  bit [31:0] value;
  int mtu_count[3] = '{0, 0, 0};

  define_profile(0, 16, 0, Planes);
  sb.model.keep_memory_map = 0;
  ready_sets_paths = 1;
  quick_setup();
  clock = new(sb, sack_timeout + budget);
  u_tap_a_tx.sink = clock;
  u_tap_a_rx.sink = clock;
  u_tap_b_tx.sink = clock;
  u_tap_b_rx.sink = clock;

  u_top.u_host_mem_a.cfg.read_latency = 510;
  u_top.u_host_mem_b.cfg.read_latency = 510;
  u_top.u_host_mem_a.cfg.write_latency = 100;
  u_top.u_host_mem_b.cfg.write_latency = write_latency;
  u_top.u_host_mem_b.cfg.write_jitter = write_jitter;
  u_top.u_desc_mem_a.cfg.read_latency = 20;
  u_top.u_desc_mem_b.cfg.read_latency = 20;
  u_top.u_desc_mem_a.cfg.read_jitter = 20;
  u_top.u_desc_mem_b.cfg.read_jitter = 20;
  u_top.u_desc_mem_a.cfg.write_latency = 5;
  u_top.u_desc_mem_b.cfg.write_latency = 5;
  u_top.u_desc_mem_a.cfg.write_jitter = 15;
  u_top.u_desc_mem_b.cfg.write_jitter = 15;

  // fabric delay of 100 to 300 cycles per path and per plane, 100 of jitter
  for (int direction = DirAToB; direction <= DirBToA; direction++) begin
    lug_tb_path_cfg path = new();
    path.jitter = 100;
    for (int plane = 0; plane < Planes; plane++) begin
      path.delay = rng.between(100, 300);
      u_top.u_fabric.model.set_path(direction, plane, AnyEntropy, path);
    end
    for (int index = 0; index < paths_per_profile[0]; index++) begin
      path.delay = rng.between(100, 300);
      u_top.u_fabric.model.set_path(direction, profile_plane[0][index],
                                    int'(profile_ev[0][index]), path);
    end
  end

  // Bring-up leaves the SACK coalescing at reset but sets the testbench's
  // 64-cycle tick, so the globals are written again with the reset tick.
  // The QP timers then go in as the context defaults, unscaled.
  reset_timers = 1;
  start();
  reset_timers = 0;
  for (int side = 0; side < Sides; side++) begin
    sw[side].setup_globals(.coalescing(1'b0));
    sw[side].read(RegGlbTick, value);
    if (value != TickCyclesReset) fail($sformatf("GLB_TICK reads %0d", value));
    sw[side].read(RegGlbSack, value);
    if (value != 32'h0040_0010) fail($sformatf("GLB_SACK reads %h, not its reset value", value));
    sw[side].read(RegGlbSackTimeout, value);
    if (value != sack_timeout)
      fail($sformatf("GLB_SACK_TIMEOUT reads %0d, the build's reset value is %0d", value,
                     sack_timeout));
  end
  for (int qp = 0; qp < qps; qp++) begin
    int mtu = int'(rng.below(3));
    mtu_count[mtu]++;
    setup_pair(qp, 2'(mtu), 0, .ack_timeout(int'(QpcAckTimeoutDefault)),
               .packet_timeout(int'(QpcPktTimeoutDefault)));
    for (int side = 0; side < Sides; side++)
      sb.set_retry_bound(pairs[qp].flow[side], int'(QpcAckTimeoutDefault), TickCyclesReset,
                         AckLinear, AckCapTicks, 20_000);
  end
  $display("%0d QPs at MTU 1,024 / 2,048 / 4,096: %0d / %0d / %0d; ACK timeout %0d ticks, per-packet timeout %0d ticks of %0d cycles, coalescing timeout %0d cycles",
           qps, mtu_count[0], mtu_count[1], mtu_count[2], QpcAckTimeoutDefault,
           QpcPktTimeoutDefault, TickCyclesReset, sack_timeout);
  $display("host write latency of b %0d cycles, jitter %0d", write_latency, write_jitter);

  started = u_top.cycle;
  u_top.u_fabric.start_monitors();
  while (u_top.cycle - started < busy_cycles) begin
    for (int qp = 0; qp < qps; qp++) begin
      int posted = 0;
      while (open_messages(0, qp) < depth) begin
        void'(post(0, qp, int'(rng.between(1, max_length)), 0));
        posted++;
      end
      if (posted != 0) sw[0].ring_sq(qp);
    end
    u_top.wait_cycles(64);
  end
  u_top.u_fabric.stop_monitors();
  for (int plane = 0; plane < Planes; plane++)
    $display("a>b plane %0d busy %.4f over the %0d busy cycles", plane,
             u_top.u_fabric.model.sinks[DirAToB][plane].monitor.busy_fraction(u_top.cycle),
             busy_cycles);
  wait_done(200_000);

  $display("report latency over %0d PSNs: worst %0d cycles; above %0d (timeout plus %0d): %0d, %0d of them after an earlier SACK of their QP; above 4,000: %0d; above 7,000: %0d",
           clock.measured, clock.worst, sack_timeout + budget, budget, clock.over_bound,
           clock.over_bound_passed, clock.over_4000, clock.over_7000);
  if (clock.worst_text != "") $display("worst: %s", clock.worst_text);
  if (clock.measured == 0) fail("no PSN was measured");
  foreach (clock.late_texts[index]) $display("late: %s", clock.late_texts[index]);
  foreach (clock.late_passed_texts[index])
    $display("late after an earlier SACK: %s", clock.late_passed_texts[index]);
  if (clock.over_bound != 0)
    fail($sformatf("%0d PSNs first reported more than %0d cycles after arrival, first %s",
                   clock.over_bound, sack_timeout + budget, clock.late_texts[0]));
  never = clock.never_reported(first_never);
  if (never != 0)
    fail($sformatf("%0d PSNs that arrived were never reported, first %s", never, first_never));
  foreach (pairs[qp]) begin
    lug_ref_flow flow = pairs[qp].flow[0];
    longint arrived = clock.arrived_at.exists(flow.id) ? clock.arrived_at[flow.id].num() : 0;
    if (arrived != flow.posted_end)
      fail($sformatf("%s: %0d PSNs timed at arrival of %0d posted", flow.cfg.name, arrived,
                     flow.posted_end));
  end
  if (clock.undecoded != 0) fail($sformatf("%0d SACKs of b could not be decoded", clock.undecoded));
  if (clock.arrivals_unknown != 0 || clock.sacks_unknown != 0)
    fail($sformatf("%0d arrivals and %0d SACKs at b for no known flow", clock.arrivals_unknown,
                   clock.sacks_unknown));
  if (clock.trimmed != 0) fail($sformatf("%0d trimmed arrivals without trimming", clock.trimmed));
  if (clock.late_arrivals != 0)
    fail($sformatf("%0d PSNs reported before their arrival was seen", clock.late_arrivals));
  if (clock.resent != 0 || sb.counts.retransmits != 0)
    fail($sformatf("%0d data PSNs sent again (scoreboard retransmits %0d), first %s",
                   clock.resent, sb.counts.retransmits, clock.first_resent));
  if (clock.probes != 0)
    fail($sformatf("%0d reliability probes sent, first %s", clock.probes, clock.first_probe));
  for (int side = 0; side < Sides; side++) check_requester_timers(side, qps);
  finish();
endtask
