// Placed-through snapshot race tests of top_tb, selected by +test=NAME

task automatic run_snap_race_test(string name, output bit found);
  found = 1;
  case (name)
    "snap_race": test_snap_race();
    default: found = 0;
  endcase
endtask

// one SACK of b, its PSNs as sequence numbers of the flow
class snap_sack;
  longint sent_at;
  longint cum;
  longint placed;
  bit [15:0] seq;
endclass

// one write response of b's host memory, dated by its handshake
class snap_response;
  longint unsigned first;
  longint unsigned last;
  longint at;
endclass

// Passes every frame to the scoreboard and keeps, for the one flow from a to
// b, the first arrival of each PSN at b, the arrivals of PSNs already seen,
// every SACK of b, and the probes and data frames that a sent again, all
// dated by their first beat.
class snap_clock extends lug_ref_frame_sink;
  lug_ref_scoreboard sb;
  lug_ref_flow flow;
  longint arrived_at[longint];
  longint repeated_at[$];
  snap_sack sacks[$];
  bit sent[longint];
  longint probes[$];
  longint resends[$];
  longint undecoded = 0;

  function new(lug_ref_scoreboard sb);
    this.sb = sb;
  endfunction

  virtual function void on_frame(int side, bit transmit, int plane, lug_tb_frame frame);
    lug_ref_header header = new();
    frame_kind_e kind;
    longint number;
    sb.on_frame(side, transmit, plane, frame);
    if (flow == null || !frame.has_bth()) return;
    kind = sb.codec.decode_header(frame, header);

    // what a sends to b's QP
    if (side == 0 && transmit) begin
      if (header.dest_qpn != flow.cfg.responder_qpn) return;
      if (frame.opcode() == OpProbe) probes.push_back(frame.ingress_cycle);
      if (kind != FrameData) return;
      number = sb.model.sequence_of(flow, header.psn, 0);
      if (header.rtx || sent.exists(number)) resends.push_back(frame.ingress_cycle);
      sent[number] = 1;
      return;
    end

    // arrivals at b
    if (side == 1 && !transmit && kind == FrameData) begin
      if (header.dest_qpn != flow.cfg.responder_qpn) return;
      number = sb.model.sequence_of(flow, header.psn, 0);
      if (arrived_at.exists(number)) repeated_at.push_back(frame.ingress_cycle);
      else arrived_at[number] = frame.ingress_cycle;
      return;
    end

    // SACKs from b
    if (side == 1 && transmit && frame.opcode() == OpSack &&
        header.dest_qpn == flow.cfg.requester_qpn) begin
      lug_ref_sack decoded;
      snap_sack sack = new();
      if (kind != FrameSack || !header.icrc_ok) begin
        undecoded++;
        return;
      end
      decoded = sb.codec.decode_sack(frame, header);
      sack.sent_at = frame.ingress_cycle;
      sack.cum = sb.model.sequence_of(flow, decoded.cum_ack, 0);
      sack.placed = sb.model.sequence_of(flow, decoded.placed, 0);
      sack.seq = decoded.seq;
      sacks.push_back(sack);
    end
  endfunction

  // the first arrival of a PSN already seen at or after the cycle, -1 for none
  function longint repeat_from(longint cycle);
    longint first = -1;
    foreach (repeated_at[index])
      if (repeated_at[index] >= cycle && (first < 0 || repeated_at[index] < first))
        first = repeated_at[index];
    return first;
  endfunction

  // the first SACK that left after the cycle, or null
  function snap_sack first_after(longint cycle);
    snap_sack first;
    foreach (sacks[index])
      if (sacks[index].sent_at > cycle && (first == null || sacks[index].sent_at < first.sent_at))
        first = sacks[index];
    return first;
  endfunction

  // the first SACK whose placed-through PSN passed the number, or null
  function snap_sack first_placed_past(longint number);
    snap_sack first;
    foreach (sacks[index])
      if (sacks[index].placed > number && (first == null || sacks[index].sent_at < first.sent_at))
        first = sacks[index];
    return first;
  endfunction

  function int sacks_between(longint from, longint to);
    int count = 0;
    foreach (sacks[index]) if (sacks[index].sent_at > from && sacks[index].sent_at <= to) count++;
    return count;
  endfunction

  function int count_between(const ref longint cycles[$], input longint from, input longint to);
    int count = 0;
    foreach (cycles[index]) if (cycles[index] > from && cycles[index] <= to) count++;
    return count;
  endfunction
endclass

// results of one N, keyed by the measured D
class snap_sweep;
  int latency;
  bit hit[int];
  bit old_placed[int];
  bit reported_after[int];
  bit never[int];
  bit timers[int];
  longint response_min = -1;
  longint response_max = -1;
  longint worst = -1;
  int worst_d = -1;
endclass

// allowance after the coalescing timeout, 2 us
localparam longint SnapBudget = 850;

snap_clock snap_frames;
snap_response snap_responses[$];

// Write responses are sampled at the falling edge before their handshake, so
// the cycle recorded is that of the rising edge that takes the response, as
// the taps date their beats.
task automatic snap_watch_responses();
  forever begin
    @(negedge u_top.clk);
    if (u_top.b_host_bvalid === 1'b1 && u_top.b_host_bready === 1'b1 &&
        u_top.u_host_mem_b.b_current != null) begin
      snap_response response = new();
      response.first = u_top.u_host_mem_b.b_current.address;
      response.last = u_top.u_host_mem_b.b_current.last_byte();
      response.at = u_top.cycle;
      snap_responses.push_back(response);
    end
  end
endtask

// the last write response at or after the cycle that covers a byte of the range
function automatic longint snap_response_at(longint unsigned first, longint unsigned last,
                                            longint from);
  longint at = -1;
  foreach (snap_responses[index])
    if (snap_responses[index].at >= from && snap_responses[index].first <= last &&
        snap_responses[index].last >= first && snap_responses[index].at > at)
      at = snap_responses[index].at;
  return at;
endfunction

function automatic string snap_ranges(bit values[int]);
  string text = "";
  int low;
  int high;
  int value;
  if (!values.first(value)) return "none";
  low  = value;
  high = value;
  while (values.next(value)) begin
    if (value != high + 1) begin
      text = {text, low == high ? $sformatf("%0d, ", low) : $sformatf("%0d-%0d, ", low, high)};
      low = value;
    end
    high = value;
  end
  text = {text, low == high ? $sformatf("%0d", low) : $sformatf("%0d-%0d", low, high)};
  return text;
endfunction

// a list of cycle counts such as 1,40
function automatic bit snap_latencies(string text, ref int latencies[$]);
  int value = -1;
  foreach (text[index])
    if (text[index] == ",") begin
      if (value < 0) return 0;
      latencies.push_back(value);
      value = -1;
    end else if (text[index] >= "0" && text[index] <= "9") begin
      value = (value < 0 ? 0 : value * 10) + int'(text[index] - "0");
    end else return 0;
  if (value < 0) return 0;
  latencies.push_back(value);
  return 1;
endfunction

task automatic snap_tracker_counts(output longint timeouts, output longint retransmits);
  bit [511:0] row;
  sw[0].table_read(UnitTracker, TableStats, 0, row);
  timeouts = longint'(row[63:48]);
  retransmits = longint'(row[47:32]);
endtask

// One round: a new Write of 1 to 512 bytes arrives at b, then a copy of an
// earlier PSN that b has received arrives on another plane offset cycles
// later, then nothing for the quiet time. The placed-through PSN must pass
// the Write in a SACK that leaves b within the coalescing timeout plus
// SnapBudget of the Write's last write response at b's host memory. The
// move reaches the feedback engine a few cycles after that response, and its
// timeout SACK then waits for its pipeline slots, the snapshot, the control
// queue and the framer, well within the 850 cycles. Every round must end
// without a probe, a retransmit or a requester timeout.
task automatic snap_round(lug_ref_flow flow, race_hold hold, snap_sweep sweep, int target,
                          longint quiet, inout int correction, output bit stop);
  lug_ref_msg message;
  lug_tb_frame duplicate;
  snap_sack dup_sack;
  snap_sack report;
  longint number;
  longint started;
  longint write_at;
  longint dup_at;
  longint write_arrival;
  longint dup_arrival;
  longint response;
  longint deadline;
  longint timeouts_before;
  longint timeouts_after;
  longint retransmits_before;
  longint retransmits_after;
  int write_plane;
  int dup_plane;
  int offset = target + correction;
  int measured;
  int probes;
  int resends;
  bit ok = 1;
  string label;
  stop = 0;

  snap_tracker_counts(timeouts_before, retransmits_before);
  started = u_top.cycle;
  message = post(0, 0, int'(rng.between(1, 512)), 0);
  number = message.first;
  sw[0].ring_sq(0);
  while (!hold.held.exists(number) && u_top.cycle - started < 20_000) u_top.wait_cycles(1);
  if (!hold.held.exists(number)) begin
    fail($sformatf("N %0d, D %0d: the Write at PSN %06h did not leave a", sweep.latency, target,
                   sb.model.psn_of(flow, number)));
    stop = 1;
    return;
  end

  // the duplicate, an earlier PSN that left a on another plane
  write_plane = hold.held[number].plane;
  for (longint earlier = number - 1; earlier >= 0 && duplicate == null; earlier--)
    if (hold.copies.exists(earlier) && hold.copies[earlier].plane != write_plane)
      duplicate = hold.copies[earlier].copy();
  if (duplicate == null) begin
    duplicate = hold.copies[number-1].copy();
    dup_plane = (write_plane + 1) % Planes;
  end else dup_plane = duplicate.plane;

  // both into the fabric, offset cycles apart
  write_at = u_top.cycle + (offset < 0 ? -offset : 0);
  dup_at = u_top.cycle + (offset > 0 ? offset : 0);
  while (u_top.cycle < write_at || u_top.cycle < dup_at) begin
    if (u_top.cycle == write_at) hold.let_go(u_top.u_fabric.model, number, number, u_top.cycle);
    if (u_top.cycle == dup_at)
      u_top.u_fabric.model.ingress(DirAToB, dup_plane, duplicate, u_top.cycle);
    u_top.wait_cycles(1);
  end
  hold.let_go(u_top.u_fabric.model, number, number, u_top.cycle);
  if (u_top.cycle == dup_at)
    u_top.u_fabric.model.ingress(DirAToB, dup_plane, duplicate, u_top.cycle);

  while ((!snap_frames.arrived_at.exists(number) || snap_frames.repeat_from(dup_at) < 0) &&
         u_top.cycle - dup_at < 5000)
    u_top.wait_cycles(1);
  dup_arrival = snap_frames.repeat_from(dup_at);
  if (!snap_frames.arrived_at.exists(number) || dup_arrival < 0) begin
    fail($sformatf("N %0d, D %0d: the Write or the duplicate did not reach b", sweep.latency,
                   target));
    stop = 1;
    return;
  end
  write_arrival = snap_frames.arrived_at[number];
  measured = int'(dup_arrival - write_arrival);
  correction += target - measured;
  sweep.hit[measured] = 1;
  label = $sformatf("N %0d, D %0d (PSN %06h)", sweep.latency, measured,
                    sb.model.psn_of(flow, number));

  // the quiet time, and long enough to decide the bound
  while (u_top.cycle < dup_arrival + quiet) u_top.wait_cycles(1);
  response = snap_response_at(message.wqe.remote_va,
                              message.wqe.remote_va + longint'(message.wqe.length) - 1,
                              write_arrival);
  if (response < 0) begin
    fail($sformatf("%s: no write response of b's host memory covered the Write", label));
    ok = 0;
    deadline = dup_arrival + quiet;
  end else begin
    deadline = response + race_timeout + SnapBudget;
    if (sweep.response_min < 0 || response - write_arrival < sweep.response_min)
      sweep.response_min = response - write_arrival;
    if (response - write_arrival > sweep.response_max)
      sweep.response_max = response - write_arrival;
  end
  while (u_top.cycle <= deadline) u_top.wait_cycles(1);

  // the duplicate's SACK and the first report of the move
  dup_sack = snap_frames.first_after(dup_arrival);
  report = snap_frames.first_placed_past(number);
  if (dup_sack == null) begin
    fail($sformatf("%s: no SACK left b after the duplicate", label));
    ok = 0;
  end else if (dup_sack.placed <= number) begin
    sweep.old_placed[measured] = 1;
    if (report != null && report.sent_at > dup_sack.sent_at && report.sent_at <= deadline)
      sweep.reported_after[measured] = 1;
  end
  if (report == null || report.sent_at > deadline) begin
    sweep.never[measured] = 1;
    fail($sformatf("%s: the placed-through PSN passed the Write (write response at +%0d) and no SACK reported it by +%0d; the duplicate's SACK %0d at +%0d carried cum %06h placed %06h",
                   label, response - write_arrival, deadline - write_arrival,
                   dup_sack == null ? -1 : int'(dup_sack.seq),
                   dup_sack == null ? -1 : dup_sack.sent_at - write_arrival,
                   dup_sack == null ? 0 : sb.model.psn_of(flow, dup_sack.cum),
                   dup_sack == null ? 0 : sb.model.psn_of(flow, dup_sack.placed)));
    ok = 0;
  end else if (response >= 0) begin
    if (report.sent_at - response > sweep.worst) begin
      sweep.worst = report.sent_at - response;
      sweep.worst_d = measured;
    end
  end
  if (dup_sack != null && (ok == 0 || dup_sack.placed <= number))
    $display("%s: duplicate's SACK %0d at +%0d with cum %06h placed %06h; write response at +%0d; placed-through %06h first reported at +%0d",
             label, dup_sack.seq, dup_sack.sent_at - write_arrival,
             sb.model.psn_of(flow, dup_sack.cum), sb.model.psn_of(flow, dup_sack.placed),
             response - write_arrival, sb.model.psn_of(flow, number + 1),
             report == null ? -1 : report.sent_at - write_arrival);

  // the Write completes, by a probe's SACK if it must, before the next round
  wait_done(100_000);
  if (!all_done()) stop = 1;
  if (report == null) begin
    report = snap_frames.first_placed_past(number);
    if (report != null)
      $display("%s: the move was first reported by SACK %0d at +%0d", label, report.seq,
               report.sent_at - write_arrival);
  end
  snap_tracker_counts(timeouts_after, retransmits_after);
  probes = snap_frames.count_between(snap_frames.probes, started, u_top.cycle);
  resends = snap_frames.count_between(snap_frames.resends, started, u_top.cycle);
  if (probes != 0 || resends != 0 || timeouts_after != timeouts_before ||
      retransmits_after != retransmits_before) begin
    sweep.timers[measured] = 1;
    fail($sformatf("%s: %0d probes and %0d data frames sent again by a, %0d requester timeouts and %0d retransmits counted",
                   label, probes, resends, timeouts_after - timeouts_before,
                   retransmits_after - retransmits_before));
  end
endtask

// The sweep of D from 0 to 160 at each write latency N of b's host memory,
// one QP from a to b at the reset timer and coalescing settings.
task automatic test_snap_race();
  int latencies[$];
  string latency_list = plusarg_string("snap_n", "26,1,13,40");
  int d_first = int'(plusarg_int("snap_d_first", 0));
  int d_last = int'(plusarg_int("snap_d_last", 160));
  longint quiet = Planes == 2 ? 7000 : 4000;
  snap_sweep sweeps[$];
  race_hold hold;
  lug_ref_flow flow;
  longint timeouts;
  longint retransmits;

  if (!snap_latencies(latency_list, latencies)) begin
    fail($sformatf("+snap_n=%s is not a list of write latencies", latency_list));
    finish_test();
    return;
  end
  race_start();
  snap_frames = new(sb);
  u_tap_a_tx.sink = snap_frames;
  u_tap_b_rx.sink = snap_frames;
  u_tap_b_tx.sink = snap_frames;
  fork
    snap_watch_responses();
  join_none

  setup_pair(0, 2'd0, 0);
  flow = pairs[0].flow[0];
  snap_frames.flow = flow;
  hold = new(sb, flow, 1);
  u_top.u_fabric.model.filters.push_back(hold);
  u_top.u_host_mem_b.cfg.write_jitter = 0;

  // a's reads are quick, which shortens each round by about 1,000 cycles
  u_top.u_desc_mem_a.cfg.read_latency = 20;
  u_top.u_host_mem_a.cfg.read_latency = 20;

  // a first Write that passes, so that every round has an earlier PSN
  void'(post(0, 0, int'(rng.between(1, 512)), 0));
  sw[0].ring_sq(0);
  race_settle();
  snap_tracker_counts(timeouts, retransmits);
  if (timeouts != 0 || retransmits != 0)
    fail($sformatf("the first Write: %0d requester timeouts and %0d retransmits", timeouts,
                   retransmits));

  foreach (latencies[index]) begin
    snap_sweep sweep = new();
    int correction = 0;
    bit stop = 0;
    sweep.latency = latencies[index];
    sweeps.push_back(sweep);
    u_top.u_host_mem_b.cfg.write_latency = latencies[index];
    for (int target = d_first; target <= d_last && !stop; target++)
      snap_round(flow, hold, sweep, target, quiet, correction, stop);
    if (stop) break;
  end

  // per N, the D values hit and where the duplicate's SACK missed the move
  foreach (sweeps[index]) begin
    snap_sweep sweep = sweeps[index];
    bit missing[int];
    int low = -1;
    int high = -1;
    if (sweep.hit.first(low)) void'(sweep.hit.last(high));
    $display("N %0d: D hit %0d-%0d, %0d values; write response %0d to %0d cycles after the Write's arrival; worst report %0d cycles after the response (D %0d), bound %0d",
             sweep.latency, low, high, sweep.hit.num(), sweep.response_min, sweep.response_max,
             sweep.worst, sweep.worst_d, race_timeout + SnapBudget);
    $display("N %0d: the duplicate's SACK carried the old placed-through PSN at D = %s", sweep.latency,
             snap_ranges(sweep.old_placed));
    $display("N %0d: a later SACK reported the move in time at D = %s", sweep.latency,
             snap_ranges(sweep.reported_after));
    $display("N %0d: the move was not reported in time at D = %s", sweep.latency,
             snap_ranges(sweep.never));
    $display("N %0d: a probe, retransmit or timeout at D = %s", sweep.latency,
             snap_ranges(sweep.timers));
    for (int target = d_first; target <= d_last; target++)
      if (!sweep.hit.exists(target)) missing[target] = 1;
    if (missing.num() != 0)
      fail($sformatf("N %0d: D = %s never measured, so the sweep is incomplete", sweep.latency,
                     snap_ranges(missing)));
    if (sweep.reported_after.num() == 0)
      fail($sformatf("N %0d: no duplicate's SACK left before the move with a later SACK reporting it, so the sweep did not reach the race",
                     sweep.latency));
  end
  if (snap_frames.undecoded != 0)
    fail($sformatf("%0d SACKs of b could not be decoded", snap_frames.undecoded));
  check_requester_timers(0, 1);
  finish();
endtask
