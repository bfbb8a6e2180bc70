// SACK coalescing timeout race tests of top_tb, selected by +test=NAME

task automatic run_sack_race_test(string name, output bit found);
  found = 1;
  case (name)
    "sack_count_race": test_sack_count_race();
    "sack_dup_race": test_sack_dup_race();
    "sack_race_sweep": test_sack_race_sweep();
    default: found = 0;
  endcase
endtask

// one SACK of b, its PSNs as sequence numbers of the flow
class race_sack;
  longint sent_at;
  longint cum;
  longint base;
  bit [63:0] bitmap;
  bit [15:0] seq;
  bit [15:0] packets;

  function bit covers(longint number);
    return number < cum || (number >= base && number < base + 64 && bitmap[int'(number-base)]);
  endfunction
endclass

// Passes the frames of b's planes to the scoreboard and keeps, per flow from
// a to b, the first arrival of each PSN, the arrivals of PSNs already seen and
// every SACK that b sent, all dated by their first beat.
class race_clock extends lug_ref_frame_sink;
  lug_ref_scoreboard sb;
  longint arrived_at[int][longint];
  longint repeated_at[int][$];
  race_sack sacks[int][$];

  function new(lug_ref_scoreboard sb);
    this.sb = sb;
  endfunction

  function bit arrived(lug_ref_flow flow, longint number);
    return arrived_at.exists(flow.id) && arrived_at[flow.id].exists(number);
  endfunction

  // the first arrival of a PSN already seen, -1 for none
  function longint first_repeat(lug_ref_flow flow);
    return repeated_at.exists(flow.id) && repeated_at[flow.id].size() > 0 ?
        repeated_at[flow.id][0] : -1;
  endfunction

  virtual function void on_frame(int side, bit transmit, int plane, lug_tb_frame frame);
    lug_ref_flow flow;
    longint number;
    sb.on_frame(side, transmit, plane, frame);
    if (side != 1 || !frame.has_bth() || frame.bad) return;

    // arrivals at b
    if (!transmit && frame.is_data()) begin
      if (!sb.by_responder[1].exists(int'(frame.dest_qp()))) return;
      flow   = sb.by_responder[1][int'(frame.dest_qp())];
      number = sb.model.sequence_of(flow, frame.psn(), 0);
      if (arrived(flow, number)) repeated_at[flow.id].push_back(frame.ingress_cycle);
      else arrived_at[flow.id][number] = frame.ingress_cycle;
      return;
    end

    // SACKs from b
    if (!transmit || frame.opcode() != OpSack) return;
    if (!sb.by_requester[0].exists(int'(frame.dest_qp()))) return;
    flow = sb.by_requester[0][int'(frame.dest_qp())];
    if (frame.length() < RequestOffset + SethLength + CcStateLength + IcrcLength) begin
      fail($sformatf("%s: SACK of %0d bytes at b tx plane %0d cycle %0d cannot be decoded",
                     flow.cfg.name, frame.length(), plane, frame.ingress_cycle));
      return;
    end
    sacks[flow.id].push_back(decode(flow, frame));
  endfunction

  // SETH and the packet count of CC_STATE
  local function race_sack decode(lug_ref_flow flow, lug_tb_frame frame);
    race_sack sack = new();
    int seth = RequestOffset;
    int cc = RequestOffset + SethLength;
    sack.sent_at = frame.ingress_cycle;
    sack.cum = sb.model.sequence_of(flow, psn_t'(be_value(frame.data, seth, 3)), 0);
    sack.base = sb.model.sequence_of(flow, psn_t'(be_value(frame.data, seth + 8, 3)), 0);
    sack.bitmap = be_value(frame.data, seth + 12, 8);
    sack.seq = 16'(be_value(frame.data, seth + 22, 2));
    sack.packets = 16'(be_value(frame.data, cc + 2, 2));
    return sack;
  endfunction

  // the first SACK that reports the PSN, -1 for none
  function longint reported_at(lug_ref_flow flow, longint number);
    race_sack list[$];
    longint first = -1;
    if (!sacks.exists(flow.id)) return -1;
    list = sacks[flow.id];
    foreach (list[index])
      if (list[index].covers(number) && (first < 0 || list[index].sent_at < first))
        first = list[index].sent_at;
    return first;
  endfunction

  // the first SACK that left after the given cycle, or null
  function race_sack first_after(lug_ref_flow flow, longint cycle);
    race_sack list[$];
    race_sack first;
    if (!sacks.exists(flow.id)) return null;
    list = sacks[flow.id];
    foreach (list[index])
      if (list[index].sent_at > cycle && (first == null || list[index].sent_at < first.sent_at))
        first = list[index];
    return first;
  endfunction

  // whether a SACK that left no later than the given cycle reported the PSN
  function bit reported_by(lug_ref_flow flow, longint number, longint cycle);
    race_sack list[$];
    if (!sacks.exists(flow.id)) return 0;
    list = sacks[flow.id];
    foreach (list[index]) if (list[index].sent_at <= cycle && list[index].covers(number)) return 1;
    return 0;
  endfunction
endclass

// Holds the first transmissions of a flow's PSNs from hold_from on in the
// fabric until the test lets them go, and keeps a copy of every first
// transmission for duplicates.
class race_hold extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  lug_ref_flow flow;
  longint hold_from;
  lug_tb_frame held[longint];
  bit passed[longint];
  lug_tb_frame copies[longint];

  function new(lug_ref_scoreboard sb, lug_ref_flow flow, longint hold_from);
    this.sb = sb;
    this.flow = flow;
    this.hold_from = hold_from;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    longint number;
    if (direction != DirAToB || !frame.is_data() || frame.dest_qp() != flow.cfg.responder_qpn)
      return 0;
    number = sb.model.sequence_of(flow, frame.psn(), 0);
    if (!frame.rtx() && !copies.exists(number)) copies[number] = frame.copy();
    if (number < hold_from || frame.rtx() || passed.exists(number)) return 0;
    held[number] = frame;
    return 1;
  endfunction

  function bit holds(longint first, longint last);
    for (longint number = first; number <= last; number++)
      if (!held.exists(number)) return 0;
    return 1;
  endfunction

  // each frame goes back in on the plane it left on
  function void let_go(lug_tb_fabric_model model, longint first, longint last, longint now);
    for (longint number = first; number <= last; number++)
      if (held.exists(number) && !passed.exists(number)) begin
        passed[number] = 1;
        model.ingress(DirAToB, held[number].plane, held[number], now);
      end
  endfunction
endclass

race_clock race_frames;
longint race_timeout;

// one way through the framer queue and the receive path, 2 us
localparam longint RaceBudget = 850;

// The reset coalescing settings on both sides, and the idle sweep off. At
// the testbench's tick of 64 cycles the sweep would lower an idle QP's MPR
// after 4,096 cycles, and that change's SACK at once would report a tail
// still waiting for its timeout.
task automatic race_start();
  bit [31:0] value;
  define_profile(0, 8, 0, Planes);
  reset_timers = 1;
  start();
  for (int side = 0; side < Sides; side++) begin
    sw[side].read(RegGlbSack, value);
    if (value[7:0] != 8'd16 || value[31:16] != 16'd64)
      fail($sformatf("side %0d: GLB_SACK reads %08h, not the reset count of 16 and 64 KB", side,
                     value));
    sw[side].read(RegGlbSackTimeout, value);
    if (value[15:0] != 16'(12_000 / Planes))
      fail($sformatf("side %0d: sack_timeout reads %0d, not the reset %0d cycles", side,
                     value[15:0], 12_000 / Planes));
    sw[side].set_mpr(8'd16, 16'd0);
  end
  race_timeout = longint'(value[15:0]);
  race_frames = new(sb);
  u_tap_b_rx.sink = race_frames;
  u_tap_b_tx.sink = race_frames;
  $display("sack_timeout %0d cycles, budget %0d, bound on every report %0d cycles", race_timeout,
           RaceBudget, race_timeout + RaceBudget);
endtask

task automatic race_wait_arrivals(lug_ref_flow flow, longint first, longint last, longint limit,
                                  output bit complete);
  longint start = u_top.cycle;
  complete = 0;
  while (u_top.cycle - start < limit) begin
    complete = 1;
    for (longint number = first; number <= last; number++)
      if (!race_frames.arrived(flow, number)) complete = 0;
    if (complete) return;
    u_top.wait_cycles(1);
  end
endtask

task automatic race_wait_held(race_hold hold, longint first, longint last, longint limit,
                              output bit complete);
  longint start = u_top.cycle;
  complete = hold.holds(first, last);
  while (!complete && u_top.cycle - start < limit) begin
    u_top.wait_cycles(1);
    complete = hold.holds(first, last);
  end
endtask

task automatic race_wait_sack(lug_ref_flow flow, longint after, longint limit,
                              output race_sack sack);
  longint start = u_top.cycle;
  sack = race_frames.first_after(flow, after);
  while (sack == null && u_top.cycle - start < limit) begin
    u_top.wait_cycles(1);
    sack = race_frames.first_after(flow, after);
  end
endtask

function automatic longint race_first_arrival(lug_ref_flow flow, longint first, longint last);
  longint earliest = -1;
  for (longint number = first; number <= last; number++)
    if (race_frames.arrived(flow, number) &&
        (earliest < 0 || race_frames.arrived_at[flow.id][number] < earliest))
      earliest = race_frames.arrived_at[flow.id][number];
  return earliest;
endfunction

// the QP's traffic done, then two timeouts of quiet for its last SACKs
task automatic race_settle();
  wait_done(200_000);
  u_top.wait_cycles(int'(2 * race_timeout + 2000));
endtask

// Every PSN of a round must be reported within S + D of its arrival, and the
// first SACK after the first arrival must leave within S of it. The PSNs
// that SACK left out are the tail, whose first report must come no earlier
// than S after the tail's first change. After a count SACK that change is
// taken as the earlier of the first tail arrival and the count SACK's first
// beat, because the placements of the packets it reported move the
// placed-through PSN after its snapshot. No slack is taken off S, since the
// receive path and the way out to the transmit plane only add to the time
// measured.
function automatic longint race_check(string label, lug_ref_flow flow, longint first,
                                      longint last, bit by_count, longint duplicate_at,
                                      output longint sack_offset);
  longint first_at = race_first_arrival(flow, first, last);
  longint worst = -1;
  longint worst_number = -1;
  longint tail_first = -1;
  longint tail_report = -1;
  longint reference;
  int tail_size = 0;
  race_sack middle;
  sack_offset = -1;

  // each PSN against S + D
  for (longint number = first; number <= last; number++) begin
    longint arrival;
    longint report;
    if (!race_frames.arrived(flow, number)) begin
      fail($sformatf("%s: PSN %06h never reached b", label, sb.model.psn_of(flow, number)));
      continue;
    end
    arrival = race_frames.arrived_at[flow.id][number];
    report  = race_frames.reported_at(flow, number);
    if (report < 0) begin
      fail($sformatf("%s: PSN %06h arrived at cycle %0d and no SACK reported it", label,
                     sb.model.psn_of(flow, number), arrival));
      continue;
    end
    if (report - arrival > worst) begin
      worst = report - arrival;
      worst_number = number;
    end
    if (report - arrival > race_timeout + RaceBudget)
      fail($sformatf("%s: PSN %06h arrived at cycle %0d and was first reported %0d cycles later, above %0d",
                     label, sb.model.psn_of(flow, number), arrival, report - arrival,
                     race_timeout + RaceBudget));
  end
  if (first_at < 0) return -1;

  // the race
  middle = race_frames.first_after(flow, first_at - 1);
  if (middle == null) begin
    fail($sformatf("%s: no SACK left b after the first arrival", label));
    return worst;
  end
  sack_offset = middle.sent_at - first_at;
  if (middle.sent_at - first_at >= race_timeout)
    fail($sformatf("%s: the first SACK left %0d cycles after the first arrival, not inside the %0d of its timer, so there was no race",
                   label, middle.sent_at - first_at, race_timeout));
  if (by_count && middle.packets < 16)
    fail($sformatf("%s: the first SACK counts %0d packets, so it was not the count SACK", label,
                   middle.packets));
  if (!by_count && (duplicate_at < 0 || middle.sent_at <= duplicate_at))
    fail($sformatf("%s: the first SACK left at cycle %0d, not after a duplicate (at %0d)", label,
                   middle.sent_at, duplicate_at));

  // the tail
  for (longint number = first; number <= last; number++) begin
    longint report;
    if (!race_frames.arrived(flow, number) || race_frames.reported_by(flow, number, middle.sent_at))
      continue;
    tail_size++;
    if (tail_first < 0 || race_frames.arrived_at[flow.id][number] < tail_first)
      tail_first = race_frames.arrived_at[flow.id][number];
    report = race_frames.reported_at(flow, number);
    if (report >= 0 && (tail_report < 0 || report < tail_report)) tail_report = report;
  end
  if (tail_size == 0) begin
    fail($sformatf("%s: the first SACK reported every PSN, so no change followed it", label));
    return worst;
  end
  reference = by_count && middle.sent_at < tail_first ? middle.sent_at : tail_first;
  if (reference - first_at >= race_timeout)
    fail($sformatf("%s: the tail's first change came %0d cycles after the first arrival, after its timer fell due",
                   label, reference - first_at));
  $display("%s: first arrival at cycle %0d; SACK %0d (%0d packets) at +%0d; %0d tail PSNs from +%0d, first reported at +%0d, %0d cycles after the tail's reference (+%0d); worst report %0d cycles (PSN %06h)",
           label, first_at, middle.seq, middle.packets, middle.sent_at - first_at, tail_size,
           tail_first - first_at, tail_report - first_at, tail_report - reference,
           reference - first_at, worst, sb.model.psn_of(flow, worst_number));
  if (tail_report >= 0 && tail_report - reference < race_timeout)
    fail($sformatf("%s: the tail was reported %0d cycles after its reference, before the %0d of the timeout",
                   label, tail_report - reference, race_timeout));
  return worst;
endfunction

// One packet alone on a fresh QP, reported by the timeout. This round has no
// race and gives the pipeline's share of the time from arrival to report.
task automatic race_lone_round(int qp);
  lug_ref_flow flow;
  longint arrival;
  longint report;
  setup_pair(qp, 2'd0, 0);
  flow = pairs[qp].flow[0];
  void'(post(0, qp, 1024, 0));
  sw[0].ring_sq(qp);
  race_settle();
  if (!race_frames.arrived(flow, 0)) begin
    fail("lone packet: it never reached b");
    return;
  end
  arrival = race_frames.arrived_at[flow.id][0];
  report  = race_frames.reported_at(flow, 0);
  if (report < 0) begin
    fail("lone packet: no SACK reported it");
    return;
  end
  $display("lone packet: reported %0d cycles after its arrival, %0d beyond sack_timeout",
           report - arrival, report - arrival - race_timeout);
  if (report - arrival < race_timeout || report - arrival > race_timeout + RaceBudget)
    fail($sformatf("lone packet: reported %0d cycles after its arrival, outside %0d to %0d",
                   report - arrival, race_timeout, race_timeout + RaceBudget));
endtask

// A one-packet Write starts the QP's coalescing period, then a Write of 19
// packets follows whose 15th packet, the 16th of the QP, is held in the
// fabric so that it arrives about offset cycles after the first. The last
// four are held until the count SACK has left b, so they arrive after it.
task automatic race_count_round(int qp, longint offset, string label, output longint worst,
                                output longint sack_offset);
  race_hold hold;
  race_sack count_sack;
  lug_ref_flow flow;
  longint first_at;
  longint release_at;
  bit complete;
  setup_pair(qp, 2'd0, 0);
  flow = pairs[qp].flow[0];
  hold = new(sb, flow, 15);
  u_top.u_fabric.model.filters.push_back(hold);
  void'(post(0, qp, 1024, 0));
  void'(post(0, qp, 19 * 1024, 0));
  sw[0].ring_sq(qp);
  worst = -1;
  sack_offset = -1;

  race_wait_arrivals(flow, 0, 14, 50_000, complete);
  if (!complete) begin
    fail($sformatf("%s: the first 15 packets did not reach b", label));
    return;
  end
  race_wait_held(hold, 15, 19, 10_000, complete);
  if (!complete) begin
    fail($sformatf("%s: the last five packets were not all sent", label));
    return;
  end
  first_at = race_first_arrival(flow, 0, 14);
  release_at = first_at + offset - longint'(u_top.u_fabric.model.default_cfg.delay);
  while (u_top.cycle < release_at) u_top.wait_cycles(1);
  hold.let_go(u_top.u_fabric.model, 15, 15, u_top.cycle);

  race_wait_sack(flow, first_at, 2 * race_timeout + 2000, count_sack);
  hold.let_go(u_top.u_fabric.model, 16, 19, u_top.cycle);
  if (count_sack == null) fail($sformatf("%s: no SACK left b after the first arrival", label));
  race_settle();
  $display("%s: %0d frames held in the fabric and let go, which its counters show as dropped",
           label, hold.passed.num());
  worst = race_check(label, flow, 0, 19, 1, -1, sack_offset);
endtask

// As the count round, but a copy of the first packet is sent through the
// fabric again about offset cycles after it arrived, and four packets held
// until the duplicate's SACK has left b are the tail.
task automatic race_dup_round(int qp, longint offset, string label, output longint worst,
                              output longint sack_offset);
  race_hold hold;
  race_sack dup_sack;
  lug_ref_flow flow;
  longint first_at;
  longint duplicate_at;
  bit complete;
  setup_pair(qp, 2'd0, 0);
  flow = pairs[qp].flow[0];
  hold = new(sb, flow, 1);
  u_top.u_fabric.model.filters.push_back(hold);
  void'(post(0, qp, 1024, 0));
  void'(post(0, qp, 4 * 1024, 0));
  sw[0].ring_sq(qp);
  worst = -1;
  sack_offset = -1;

  race_wait_arrivals(flow, 0, 0, 50_000, complete);
  if (!complete || !hold.copies.exists(0)) begin
    fail($sformatf("%s: the first packet did not reach b", label));
    return;
  end
  race_wait_held(hold, 1, 4, 10_000, complete);
  if (!complete) begin
    fail($sformatf("%s: the last four packets were not all sent", label));
    return;
  end
  first_at = race_frames.arrived_at[flow.id][0];
  while (u_top.cycle < first_at + offset - longint'(u_top.u_fabric.model.default_cfg.delay))
    u_top.wait_cycles(1);
  u_top.u_fabric.model.ingress(DirAToB, hold.copies[0].plane, hold.copies[0].copy(),
                               u_top.cycle);
  while (race_frames.first_repeat(flow) < 0 && u_top.cycle < first_at + offset + 5000)
    u_top.wait_cycles(1);
  duplicate_at = race_frames.first_repeat(flow);
  if (duplicate_at < 0) fail($sformatf("%s: the duplicate did not reach b", label));

  race_wait_sack(flow, first_at, 2 * race_timeout + 2000, dup_sack);
  hold.let_go(u_top.u_fabric.model, 1, 4, u_top.cycle);
  if (dup_sack == null) fail($sformatf("%s: no SACK left b after the first arrival", label));
  race_settle();
  $display("%s: %0d frames held in the fabric and let go, which its counters show as dropped",
           label, hold.passed.num());
  if (duplicate_at >= 0) $display("%s: duplicate arrived at +%0d", label, duplicate_at - first_at);
  worst = race_check(label, flow, 0, 4, 0, duplicate_at, sack_offset);
endtask

// the count SACK in the middle of the period
task automatic test_sack_count_race();
  longint worst;
  longint sack_offset;
  race_start();
  race_lone_round(0);
  race_count_round(1, race_timeout / 2, "count race", worst, sack_offset);
  finish();
endtask

// the duplicate's SACK in the middle of the period
task automatic test_sack_dup_race();
  longint worst;
  longint sack_offset;
  race_start();
  race_lone_round(0);
  race_dup_round(1, race_timeout / 2, "duplicate race", worst, sack_offset);
  finish();
endtask

// the count SACK at one to seven eighths of the period, one QP each
task automatic test_sack_race_sweep();
  int eighths[5] = '{1, 2, 4, 6, 7};
  longint worst[5];
  longint sack_offset[5];
  race_start();
  race_lone_round(0);
  foreach (eighths[index])
    race_count_round(1 + index, race_timeout * eighths[index] / 8,
                     $sformatf("sweep %0d/8", eighths[index]), worst[index], sack_offset[index]);
  foreach (eighths[index])
    $display("sweep %0d/8: count SACK %0d cycles after the first arrival, worst report %0d cycles, bound %0d",
             eighths[index], sack_offset[index], worst[index], race_timeout + RaceBudget);
  finish();
endtask
