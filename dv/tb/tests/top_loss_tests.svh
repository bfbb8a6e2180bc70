// loss recovery, starting PSN and hang tests of top_tb, selected by +test=NAME

task automatic run_loss_test(string name, output bit found);
  found = 1;
  case (name)
    "hole_in_ack_block": test_hole_in_ack_block();
    "sack_drop_above_hole": test_sack_drop_above_hole();
    "two_holes": test_two_holes();
    "idle_sack_quiet": test_idle_sack_quiet();
    "plane_fail_commit": test_plane_fail_commit();
    "rtx_sack_race": test_rtx_sack_race();
    "resident_reuse": test_resident_reuse();
    "psn_wrap": test_psn_wrap();
    "psn_reuse": test_psn_reuse();
    "placed_sack_lost": test_placed_sack_lost();
    "imm_ring_four": test_imm_ring_four();
    default: found = 0;
  endcase
endtask

// The per-packet timer of these tests fires 48 ticks (3,072 cycles) after a
// send, and a packet reaches the responder at most 400 cycles after it.
localparam longint ReportBound = 48 * TickCycles - 400;

// Retransmits at the fabric, counted by flow and PSN. One whose PSN had
// already reached the responder counts as delivered, and one that leaves
// more than late_cycles after its requester saw the PSN acknowledged counts
// as late.
class rtx_census extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  int direction;
  longint total = 0;
  longint delivered = 0;
  longint late = 0;
  longint late_cycles = 2000;
  int by_psn[int][longint];
  longint first_cycle[int][longint];
  longint acked_at[int][longint];
  longint arrived_at[int][longint];
  string first_delivered = "";
  string first_late = "";

  function new(lug_ref_scoreboard sb, int direction);
    this.sb = sb;
    this.direction = direction;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_flow flow;
    longint number;
    int responder = direction == DirAToB ? 1 : 0;
    if (direction != this.direction || !frame.is_data() || !frame.rtx()) return 0;
    if (!sb.by_responder[responder].exists(int'(frame.dest_qp()))) return 0;
    flow = sb.by_responder[responder][int'(frame.dest_qp())];
    number = sb.model.sequence_of(flow, frame.psn(), flow.rsp_cum);
    total++;
    if (!by_psn[flow.id].exists(number)) begin
      by_psn[flow.id][number] = 0;
      first_cycle[flow.id][number] = frame.ingress_cycle;
    end
    by_psn[flow.id][number]++;
    if (number < flow.rsp_cum || flow.received.exists(number)) begin
      delivered++;
      if (first_delivered == "")
        first_delivered = $sformatf(
            "%s PSN %06h at cycle %0d", flow.cfg.name, frame.psn(), frame.ingress_cycle);
    end
    if (acked_at.exists(flow.id) && acked_at[flow.id].exists(number) &&
        frame.ingress_cycle - acked_at[flow.id][number] > late_cycles) begin
      late++;
      if (first_late == "")
        first_late = $sformatf(
            "%s PSN %06h at cycle %0d, acknowledged at cycle %0d",
            flow.cfg.name,
            frame.psn(),
            frame.ingress_cycle,
            acked_at[flow.id][number]
        );
    end
    return 0;
  endfunction

  function int count(lug_ref_flow flow, longint number);
    if (!by_psn.exists(flow.id) || !by_psn[flow.id].exists(number)) return 0;
    return by_psn[flow.id][number];
  endfunction

  // PSNs of a flow whose acknowledgment reached the requester more than
  // bound cycles after the PSN reached the responder
  function int slow_reports(lug_ref_flow flow, longint bound, output string first,
                            output longint worst);
    int slow = 0;
    longint arrivals[longint];
    longint acks[longint];
    first = "";
    worst = 0;
    if (!arrived_at.exists(flow.id)) return 0;
    arrivals = arrived_at[flow.id];
    if (acked_at.exists(flow.id)) acks = acked_at[flow.id];
    foreach (arrivals[number]) begin
      longint delay = acks.exists(number) ? acks[number] - arrivals[number] :
          sb.now - arrivals[number];
      if (delay > worst) worst = delay;
      if (delay <= bound) continue;
      slow++;
      if (first == "")
        first = $sformatf(
            "PSN %06h arrived at cycle %0d, acknowledged %0d cycles later",
            sb.model.psn_of(flow, number),
            arrivals[number],
            delay
        );
    end
    return slow;
  endfunction

  function string summary();
    int psns = 0;
    foreach (by_psn[id]) psns += by_psn[id].num();
    return $sformatf("%0d retransmits of %0d PSNs, %0d of PSNs already delivered, %0d late", total,
                     psns, delivered, late);
  endfunction
endclass

// passes frames to the scoreboard and notes, for the census, when each PSN
// was first acknowledged at its requester
class ack_clock extends lug_ref_frame_sink;
  lug_ref_scoreboard sb;
  rtx_census census;
  longint last_cum[int];

  function new(lug_ref_scoreboard sb, rtx_census census);
    this.sb = sb;
    this.census = census;
  endfunction

  virtual function void on_frame(int side, bit transmit, int plane, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_sack sack;
    lug_ref_flow flow;
    longint base;
    sb.on_frame(side, transmit, plane, frame);
    if (transmit || sb.codec.decode_header(frame, header) != FrameSack) return;
    if (!sb.by_requester[side].exists(int'(header.dest_qpn))) return;
    flow = sb.by_requester[side][int'(header.dest_qpn)];
    sack = sb.codec.decode_sack(frame, header);
    if (!last_cum.exists(flow.id)) last_cum[flow.id] = 0;
    for (longint number = last_cum[flow.id]; number < flow.cum; number++)
      if (!census.acked_at[flow.id].exists(number)) census.acked_at[flow.id][number] = sb.now;
    if (flow.cum > last_cum[flow.id]) last_cum[flow.id] = flow.cum;
    base = sb.model.sequence_of(flow, sack.base, flow.cum);
    for (int bit_index = 0; bit_index < 64; bit_index++)
      if (sack.bitmap[bit_index] && !census.acked_at[flow.id].exists(base + bit_index))
        census.acked_at[flow.id][base+bit_index] = sb.now;
  endfunction
endclass

// passes frames to the scoreboard and notes, for the census, when each PSN
// first reached its responder untrimmed
class arrival_clock extends lug_ref_frame_sink;
  lug_ref_scoreboard sb;
  rtx_census census;

  function new(lug_ref_scoreboard sb, rtx_census census);
    this.sb = sb;
    this.census = census;
  endfunction

  virtual function void on_frame(int side, bit transmit, int plane, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_flow flow;
    longint number;
    sb.on_frame(side, transmit, plane, frame);
    if (transmit || sb.codec.decode_header(frame, header) != FrameData || header.trimmed) return;
    if (!sb.by_responder[side].exists(int'(header.dest_qpn))) return;
    flow = sb.by_responder[side][int'(header.dest_qpn)];
    number = sb.model.sequence_of(flow, header.psn, flow.rsp_cum);
    if (!census.arrived_at[flow.id].exists(number)) census.arrived_at[flow.id][number] = sb.now;
  endfunction
endclass

// loses every transmission of one PSN while active
class hold_psn extends lug_tb_frame_filter;
  int direction;
  bit [23:0] qpn;
  bit [23:0] psn;
  bit active = 1;
  longint dropped = 0;
  longint first_drop = -1;

  virtual function bit drop(int direction, lug_tb_frame frame);
    if (!active || direction != this.direction || !frame.is_data()) return 0;
    if (frame.dest_qp() != qpn || frame.psn() != psn) return 0;
    if (first_drop < 0) first_drop = frame.ingress_cycle;
    dropped++;
    return 1;
  endfunction
endclass

// Loses the first SACK of a flow that reports a block above the cumulative
// ack's block, then follows the later bitmasks until every PSN that SACK
// reported has been reported again.
class lose_sack_above_hole extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  lug_ref_flow flow;
  bit done = 0;
  longint dropped_at = -1;
  bit unreported[longint];
  string lost_text = "";

  function new(lug_ref_scoreboard sb, lug_ref_flow flow);
    this.sb = sb;
    this.flow = flow;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_sack sack;
    longint cum;
    longint base;
    if (direction != (flow.cfg.requester_instance == 0 ? DirBToA : DirAToB)) return 0;
    if (sb.codec.decode_header(frame, header) != FrameSack) return 0;
    if (header.dest_qpn != flow.cfg.requester_qpn) return 0;
    sack = sb.codec.decode_sack(frame, header);
    cum  = sb.model.sequence_of(flow, sack.cum_ack, flow.cum);
    base = sb.model.sequence_of(flow, sack.base, cum);
    if (!done) begin
      if (sack.bitmap == 0 || sb.model.block_start(flow, base) <= sb.model.block_start(flow, cum))
        return 0;
      for (int bit_index = 0; bit_index < 64; bit_index++)
        if (sack.bitmap[bit_index]) unreported[base+bit_index] = 1;
      done = 1;
      dropped_at = frame.ingress_cycle;
      lost_text = sack.text();
      return 1;
    end
    for (int bit_index = 0; bit_index < 64; bit_index++)
      if (sack.bitmap[bit_index]) unreported.delete(base + bit_index);
    return 0;
  endfunction
endclass

// Counts the SACKs sent to one requester QP while counting is set. A SACK
// that changes the advertised MPR is counted apart, because an idle QP's MPR
// shrink is announced at once.
class sack_counter extends lug_tb_frame_filter;
  int direction;
  bit [23:0] qpn;
  bit counting = 0;
  longint sacks = 0;
  longint mpr_changes = 0;
  int last_mpr = -1;

  virtual function bit drop(int direction, lug_tb_frame frame);
    int mpr;
    if (direction != this.direction || frame.opcode() != OpSack || frame.dest_qp() != qpn) return 0;
    mpr = frame.length() > RequestOffset + 3 ? int'(frame.data[RequestOffset+3]) : -1;
    if (counting) begin
      if (mpr != last_mpr) mpr_changes++;
      else sacks++;
    end
    last_mpr = mpr;
    return 0;
  endfunction
endclass

// Loses the first SACK of a flow whose placed-through PSN is the end of
// every posted message, once armed.
class lose_final_placed_sack extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  lug_ref_flow flow;
  bit armed = 0;
  bit done = 0;
  bit acked_before = 0;
  longint dropped_at = -1;

  function new(lug_ref_scoreboard sb, lug_ref_flow flow);
    this.sb = sb;
    this.flow = flow;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_sack sack;
    if (!armed || done) return 0;
    if (direction != (flow.cfg.requester_instance == 0 ? DirBToA : DirAToB)) return 0;
    if (sb.codec.decode_header(frame, header) != FrameSack) return 0;
    if (header.dest_qpn != flow.cfg.requester_qpn) return 0;
    sack = sb.codec.decode_sack(frame, header);
    if (sack.placed != sb.model.psn_of(flow, flow.posted_end)) return 0;
    done = 1;
    acked_before = flow.cum >= flow.posted_end;
    dropped_at = frame.ingress_cycle;
    return 1;
  endfunction
endclass

// both clocks on the taps of a flow from a to b
function automatic void install_clocks(rtx_census census);
  ack_clock acks = new(sb, census);
  arrival_clock arrivals = new(sb, census);
  u_tap_a_rx.sink = acks;
  u_tap_b_rx.sink = arrivals;
endfunction

// Every PSN that reached the responder must be acknowledged at the requester
// before a per-packet timer started at its send could expire, or a delivered
// packet is sent again.
function automatic void check_reports(rtx_census census, lug_ref_flow flow, longint bound);
  string first;
  longint worst;
  int slow = census.slow_reports(flow, bound, first, worst);
  $display("arrival to acknowledgment: worst %0d cycles, %0d PSNs above %0d", worst, slow, bound);
  if (slow != 0)
    fail($sformatf("%0d PSNs acknowledged more than %0d cycles after they arrived, first %s", slow,
                   bound, first));
endfunction

function automatic bit [23:0] psn_at(lug_ref_flow flow, longint number);
  return sb.model.psn_of(flow, number);
endfunction

function automatic bit acked_at_requester(lug_ref_flow flow, longint number);
  return number < flow.cum || flow.sacked.exists(number);
endfunction

// A PSN of block 0 is lost on every transmission for 10,000 cycles, so the
// cumulative ack stays in block 0 while the rest of that block and seven more
// arrive. Every arrival must be reported while the hole holds the ack, so
// only the hole is retransmitted.
task automatic test_hole_in_ack_block();
  rtx_census census;
  hold_psn hole = new();
  lug_ref_flow flow;
  define_profile(0, 64, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 200;
  start();
  setup_pair(0, 2'd0, 0, .packet_timeout(48), .init_window_kb(2048));
  flow = pairs[0].flow[0];
  census = new(sb, DirAToB);
  install_clocks(census);
  hole.direction = DirAToB;
  hole.qpn = flow.cfg.responder_qpn;
  hole.psn = psn_at(flow, 16);
  u_top.u_fabric.model.filters.push_back(census);
  u_top.u_fabric.model.filters.push_back(hole);
  for (int index = 0; index < 8; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  release_hole(hole, 10_000);
  wait_done(400_000);
  $display("hole at PSN %06h lost %0d times; %s", hole.psn, hole.dropped, census.summary());
  check_reports(census, flow, ReportBound);
  if (hole.dropped == 0) fail("the PSN to lose was never sent");
  if (census.count(flow, 16) == 0) fail("the lost PSN was never retransmitted");
  if (census.delivered != 0)
    fail($sformatf(
         "%0d retransmits of PSNs that had reached the responder, first %s",
         census.delivered,
         census.first_delivered
         ));
  finish();
endtask

// waits for the first loss of the hold, then keeps it for the given cycles
task automatic release_hole(hold_psn hole, int cycles);
  longint start_cycle = u_top.cycle;
  while (hole.first_drop < 0 && u_top.cycle - start_cycle < 100_000) u_top.wait_cycles(16);
  while (u_top.cycle < hole.first_drop + cycles) u_top.wait_cycles(16);
  hole.active = 0;
endtask

// As above, and the first SACK that reports a block above the hole's block is
// lost. Its bits must be reported again while the hole holds the cumulative
// ack, and no PSN that reached the responder may be retransmitted.
task automatic test_sack_drop_above_hole();
  rtx_census census;
  hold_psn hole = new();
  lose_sack_above_hole lose;
  lug_ref_flow flow;
  define_profile(0, 64, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 200;
  start();
  setup_pair(0, 2'd0, 0, .packet_timeout(48), .init_window_kb(2048));
  flow = pairs[0].flow[0];
  census = new(sb, DirAToB);
  install_clocks(census);
  lose = new(sb, flow);
  hole.direction = DirAToB;
  hole.qpn = flow.cfg.responder_qpn;
  hole.psn = psn_at(flow, 16);
  u_top.u_fabric.model.filters.push_back(census);
  u_top.u_fabric.model.filters.push_back(hole);
  u_top.u_fabric.model.filters.push_back(lose);
  for (int index = 0; index < 8; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  release_hole(hole, 10_000);
  wait_done(400_000);
  $display("lost %s at cycle %0d, %0d of its PSNs never reported again; %s", lose.lost_text,
           lose.dropped_at, lose.unreported.num(), census.summary());
  check_reports(census, flow, ReportBound);
  if (!lose.done) fail("no SACK reported a block above the hole");
  else if (lose.unreported.num() != 0) begin
    longint first;
    void'(lose.unreported.first(first));
    fail($sformatf(
         "%0d PSNs of the lost SACK never reported again, first %06h",
         lose.unreported.num(),
         psn_at(
             flow, first
         )
         ));
  end
  if (census.delivered != 0)
    fail($sformatf(
         "%0d retransmits of PSNs that had reached the responder, first %s",
         census.delivered,
         census.first_delivered
         ));
  finish();
endtask

// Two PSNs 56 apart are lost once, with a round trip of over 3,000 cycles:
// both retransmits must leave before the repair of either is acknowledged,
// so the second hole never waits for the first.
task automatic test_two_holes();
  rtx_census census;
  drop_first_send lost[2];
  lug_ref_flow flow;
  longint number[2] = '{32, 88};
  longint acked[2] = '{-1, -1};
  longint last_rtx;
  longint first_ack;
  define_profile(0, 64, 0, Planes);
  u_top.u_fabric.model.default_cfg.delay = 1500;
  start();
  setup_pair(0, 2'd0, 0, .ack_timeout(160), .packet_timeout(80), .init_window_kb(2048));
  sb.set_retry_bound(pairs[0].flow[0], 160, TickCycles, AckLinear, AckCapTicks, 40_000);
  flow = pairs[0].flow[0];
  census = new(sb, DirAToB);
  u_top.u_fabric.model.filters.push_back(census);
  foreach (lost[index]) begin
    lost[index] = new();
    lost[index].direction = DirAToB;
    lost[index].qpn = flow.cfg.responder_qpn;
    lost[index].psn = psn_at(flow, number[index]);
    u_top.u_fabric.model.filters.push_back(lost[index]);
  end
  for (int index = 0; index < 4; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  while (!all_done() && u_top.cycle < 300_000) begin
    foreach (acked[index])
      if (acked[index] < 0 && lost[index].done && acked_at_requester(flow, number[index]))
        acked[index] = u_top.cycle;
    u_top.wait_cycles(1);
  end
  wait_done(100_000);
  foreach (number[index])
    $display("hole %06h: retransmits %0d, first at cycle %0d, repair acknowledged at cycle %0d",
             psn_at(flow, number[index]), census.count(flow, number[index]),
             census.count(flow, number[index]) != 0 ? census.first_cycle[flow.id][number[index]] : -1,
             acked[index]);
  if (!lost[0].done || !lost[1].done) fail("a PSN to lose was never sent");
  else if (census.count(flow, number[0]) == 0 || census.count(flow, number[1]) == 0)
    fail("a lost PSN was never retransmitted");
  else begin
    last_rtx = census.first_cycle[flow.id][number[0]];
    if (census.first_cycle[flow.id][number[1]] > last_rtx)
      last_rtx = census.first_cycle[flow.id][number[1]];
    first_ack = acked[0] < acked[1] ? acked[0] : acked[1];
    if (first_ack < 0) fail("a repair was never acknowledged");
    else if (last_rtx >= first_ack)
      fail($sformatf(
           "the second retransmit left at cycle %0d, after a repair was acknowledged at cycle %0d",
           last_rtx,
           first_ack
           ));
  end
  finish();
endtask

// After a hole is repaired and every PSN acknowledged, the QP is idle and
// must send no SACK for eight coalescing timeouts, except one announcing an
// MPR change.
task automatic test_idle_sack_quiet();
  hold_psn hole = new();
  sack_counter counter = new();
  lug_ref_flow flow;
  int quiet_cycles = 8 * 512;
  define_profile(0, 64, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 200;
  start();
  setup_pair(0, 2'd0, 0, .packet_timeout(48), .init_window_kb(2048));
  flow = pairs[0].flow[0];
  hole.direction = DirAToB;
  hole.qpn = flow.cfg.responder_qpn;
  hole.psn = psn_at(flow, 16);
  counter.direction = DirBToA;
  counter.qpn = flow.cfg.requester_qpn;
  u_top.u_fabric.model.filters.push_back(hole);
  u_top.u_fabric.model.filters.push_back(counter);
  for (int index = 0; index < 4; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  release_hole(hole, 5000);
  wait_done(300_000);
  u_top.wait_cycles(2 * 512);
  counter.counting = 1;
  u_top.wait_cycles(quiet_cycles);
  counter.counting = 0;
  $display("hole lost %0d times; SACKs in %0d idle cycles: %0d, and %0d that change the MPR",
           hole.dropped, quiet_cycles, counter.sacks, counter.mpr_changes);
  if (hole.dropped == 0) fail("the PSN to lose was never sent");
  if (counter.sacks != 0)
    fail($sformatf("%0d SACKs from an idle QP after its hole was repaired", counter.sacks));
  finish();
endtask

// QP 0 sends on plane 0 only and QP 1 on the last plane only, so commands
// committed for QP 0 find no path when plane 0 fails. First plane 0 fails
// five times for 400 cycles while QP 0 alone sends, so the payload ring has
// not wrapped when the commands sent back are retransmitted. Then it fails
// for 20,000 cycles while both send: QP 1 must keep completing, and QP 0's
// packets must carry their own payload once plane 0 returns.
task automatic test_plane_fail_commit();
  lug_ref_flow flow[2];
  bit [511:0] row;
  int at_failure;
  int done_down;
  int no_path_short;
  int no_path;
  int down_cycles = 20_000;
  define_profile(1, 16, 0, 1);
  define_profile(2, 16, Planes - 1, 1);
  start();
  setup_pair(0, 2'd0, 1, .packet_timeout(48));
  setup_pair(1, 2'd0, 2, .packet_timeout(48));
  foreach (flow[index]) flow[index] = pairs[index].flow[0];

  keep_busy(1, 0, 16 * 1024, 4000, 4);
  for (int outage = 0; outage < 5; outage++) begin
    u_top.u_fabric.fail_plane(0, 1'b1, 1'b1);
    u_top.wait_cycles(400);
    u_top.u_fabric.restore_plane(0);
    u_top.wait_cycles(3000);
  end
  stop_busy = 1;
  wait_done(200_000);
  sw[0].table_read(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), row);
  no_path_short = int'(row[63:32]);

  keep_busy(2, 0, 16 * 1024, 4000, 4);
  at_failure = flow[1].oldest_open;
  u_top.u_fabric.fail_plane(0, 1'b1, 1'b1);
  u_top.wait_cycles(down_cycles);
  done_down = flow[1].oldest_open - at_failure;
  sw[0].table_read(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), row);
  no_path = int'(row[63:32]) - no_path_short;
  u_top.u_fabric.restore_plane(0);
  u_top.wait_cycles(20_000);
  stop_busy = 1;
  wait_done(400_000);
  $display("commands without a path: %0d in the short outages, %0d in the long one", no_path_short,
           no_path);
  $display("QP 1 completed %0d Writes in %0d cycles down, QP 0 retransmits %0d", done_down,
           down_cycles, flow[0].retransmits_seen);
  if (no_path_short == 0) fail("no command found its path gone in the short outages");
  if (no_path == 0) fail("no command found its path gone in the long outage");
  if (done_down < 8)
    fail($sformatf("QP 1 completed only %0d Writes while plane 0 was down", done_down));
  if (flow[0].retransmits_seen == 0) fail("QP 0 sent no retransmit after plane 0 returned");
  finish();
endtask

// The per-packet timer of four QPs is set just below their round trip, so
// timers fire while the SACKs that free their entries are on the way. Every
// retransmit must carry its own payload, and none may leave long after the
// requester saw its PSN acknowledged.
task automatic test_rtx_sack_race();
  rtx_census census;
  ack_clock clock;
  lug_tb_path_cfg back = new();
  longint duplicates = 0;
  int qps = 4;
  define_profile(0, 64, 0, Planes);
  sb.model.keep_memory_map = 0;
  u_top.u_fabric.model.default_cfg.jitter = 100;
  back.delay  = 1500;
  back.jitter = 400;
  for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirBToA, plane, AnyEntropy, back);
  quick_setup();
  start();
  census = new(sb, DirAToB);
  clock = new(sb, census);
  u_tap_a_rx.sink = clock;
  u_top.u_fabric.model.filters.push_back(census);
  // the round trip is 1,700 to 2,700 cycles with the coalescing delay, and
  // the timer fires after 32 ticks (2,048 cycles)
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0, .packet_timeout(32));
  keep_busy(qps, 0, 16 * 1024, 30_000, 4);
  stop_busy = 1;
  wait_done(400_000);
  foreach (sb.model.flows[id]) duplicates += sb.model.flows[id].duplicates;
  $display("%s; duplicate arrivals %0d", census.summary(), duplicates);
  if (duplicates == 0) fail("no retransmit arrived after its packet, so no race was reached");
  if (census.late != 0)
    fail($sformatf(
         "%0d retransmits left over %0d cycles after their acknowledgment, first %s",
         census.late,
         census.late_cycles,
         census.first_late
         ));
  finish();
endtask

// One packet is lost, and its per-packet timer fires only after the payload
// ring has wrapped, so the retransmit must read its payload from the host
// again and carry it unchanged.
task automatic test_resident_reuse();
  rtx_census census;
  drop_first_send lost = new();
  lug_ref_flow flow;
  longint lost_bytes = -1;
  longint rtx_bytes = -1;
  real laps;
  define_profile(0, 64, 0, Planes);
  sb.model.keep_memory_map = 0;
  start();
  setup_pair(0, 2'd0, 0, .packet_timeout(64));
  flow = pairs[0].flow[0];
  census = new(sb, DirAToB);
  lost.direction = DirAToB;
  lost.qpn = flow.cfg.responder_qpn;
  lost.psn = psn_at(flow, 48);
  u_top.u_fabric.model.filters.push_back(census);
  u_top.u_fabric.model.filters.push_back(lost);
  for (int index = 0; index < 8; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  while (!all_done() && u_top.cycle < 300_000) begin
    if (lost_bytes < 0 && lost.done) lost_bytes = sb.counts.payload_bytes_sent;
    if (rtx_bytes < 0 && census.count(flow, 48) != 0) rtx_bytes = sb.counts.payload_bytes_sent;
    u_top.wait_cycles(1);
  end
  wait_done(100_000);
  laps = real'(rtx_bytes - lost_bytes) / real'(lug_cfg_pkg::PbufBytes);
  $display("payload between the loss and the retransmit: %.1f payload buffers", laps);
  if (!lost.done) fail("the PSN to lose was never sent");
  else if (rtx_bytes < 0) fail("the lost PSN was never retransmitted");
  else if (laps < 1.0) fail("the payload ring did not wrap before the retransmit");
  finish();
endtask

// Both directions start 112 PSNs below 2^24. The a to b paths are slow, lossy
// and reordering, and the idle sweep lowers the MPR while the first burst is
// in the fabric, so the window crosses 2^24 with a shrink in flight.
task automatic test_psn_wrap();
  lug_tb_path_cfg slow = new();
  count_psn top_psn = new();
  lug_ref_flow flow;
  int start_psn = int'(plusarg_int("start_psn", 24'hffff90));
  define_profile(0, 64, 0, Planes);
  start();
  for (int side = 0; side < Sides; side++) sw[side].set_mpr(8'd16, 16'd48);
  slow.delay = 6000;
  slow.jitter = 600;
  slow.drop_ppm = 10_000;
  slow.trim_ppm = 50_000;
  u_top.u_fabric.model.reorder_limit = 256;
  for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirAToB, plane, AnyEntropy, slow);
  setup_pair(0, 2'd0, 0, .init_window_kb(2048), .ack_timeout(256), .packet_timeout(256),
             .start_psn_ab(start_psn), .start_psn_ba(start_psn));
  flow = pairs[0].flow[0];
  top_psn.direction = DirAToB;
  top_psn.psn = 24'hffffff;
  u_top.u_fabric.model.filters.push_back(top_psn);
  for (int index = 0; index < 2; index++) void'(post(0, 0, 256 * 1024, 0));
  sw[0].ring_sq(0);
  wait_done(800_000);
  if (top_psn.seen == 0) fail("no data packet sent at PSN 0xFFFFFF");
  if (psn_at(flow, flow.posted_end - 1) >= 24'(start_psn))
    fail($sformatf("the last PSN %06h did not wrap", psn_at(flow, flow.posted_end - 1)));
  $display("PSNs %06h to %06h: MPR shrinks %0d (%0d with PSNs past the new edge), retransmits %0d",
           psn_at(flow, 0), psn_at(flow, flow.posted_end - 1), flow.mpr_shrinks,
           flow.shrinks_past_edge, flow.retransmits_seen);
  if (flow.shrinks_past_edge == 0) fail("no MPR shrink with PSNs past the new edge in flight");
  if (flow.retransmits_seen == 0) fail("no retransmission under loss");
  finish();
endtask

// A QP carries 704 PSNs from PSN 0, so its edge ends near 0x6c0. It is then
// reset and made ready again from PSN 0x100, below that edge, and PSN 0x100
// is lost for 15,000 cycles while more than a window of later PSNs is posted.
// The new window must end at 0x500, so no later PSN can stand in for the
// missing one and no Write completes before its data arrived.
task automatic test_psn_reuse();
  hold_psn hole = new();
  lug_ref_flow flow;
  longint old_edge;
  int restart = int'(plusarg_int("restart_psn", 24'h100));
  define_profile(0, 64, 0, Planes);
  start();
  setup_pair(0, 2'd0, 0, .packet_timeout(48));
  for (int index = 0; index < 11; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  wait_done(300_000);
  old_edge = pairs[0].flow[0].edge_seq;

  checking = 0;
  for (int side = 0; side < Sides; side++) sw[side].qp_state(0, QpStateError);
  u_top.wait_cycles(4000);
  for (int side = 0; side < Sides; side++) sw[side].qp_state(0, QpStateReset);
  u_top.wait_cycles(200);
  sb.drop_flows();
  pairs.delete();
  checking = 1;
  setup_pair(0, 2'd0, 0, .packet_timeout(48), .start_psn_ab(restart), .start_psn_ba(restart));
  flow = pairs[0].flow[0];
  hole.direction = DirAToB;
  hole.qpn = flow.cfg.responder_qpn;
  hole.psn = 24'(restart);
  u_top.u_fabric.model.filters.push_back(hole);
  for (int index = 0; index < 18; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  release_hole(hole, 15_000);
  wait_done(600_000);
  $display("old edge %06h; PSN %06h lost %0d times; new edge %06h", old_edge, restart,
           hole.dropped, psn_at(flow, flow.edge_seq));
  if (old_edge <= restart) fail("the first connection's edge did not pass the new start");
  if (hole.dropped == 0) fail("the new start PSN was never sent");
  finish();
endtask

// Placement at b is slow, so the cumulative ack covers the last Write well
// before the placed-through PSN does, and the one SACK that moves the
// placed-through PSN to the end is lost. The requester's ACK timer must still
// be armed and its probe must bring the CQE.
task automatic test_placed_sack_lost();
  lose_final_placed_sack lose;
  lug_ref_flow flow;
  longint probes;
  define_profile(0, 8, 0, Planes);
  start();
  u_top.u_host_mem_b.cfg.write_latency = 3000;
  setup_pair(0, 2'd0, 0);
  flow = pairs[0].flow[0];
  lose = new(sb, flow);
  u_top.u_fabric.model.filters.push_back(lose);
  for (int index = 0; index < 2; index++) void'(post(0, 0, 8192, 0));
  lose.armed = 1;
  probes = sb.counts.probes;
  sw[0].ring_sq(0);
  wait_done(200_000);
  $display("final placed-through SACK lost at cycle %0d, cumulative ack complete before %0d, probes %0d",
           lose.dropped_at, lose.acked_before, sb.counts.probes - probes);
  if (!lose.done) fail("no SACK carried the final placed-through PSN");
  else if (!lose.acked_before)
    fail("the final placed-through PSN came with the cumulative ack, so the case was not reached");
  finish();
endtask

// A QP with four WriteIMM records sends 32 WriteIMMs while b's CQE writes
// take 4,000 cycles, longer than a round trip. Every WriteIMM must complete
// at b with its own immediate data.
task automatic test_imm_ring_four();
  int messages = 32;
  define_profile(0, 8, 0, Planes);
  start();
  u_top.u_desc_mem_b.cfg.write_latency = 4000;
  setup_pair(0, 2'd0, 0, .imm_log2(2));
  for (int index = 0; index < messages; index++)
    void'(post(0, 0, int'(rng.between(1, 3000)), 1));
  sw[0].ring_sq(0);
  wait_done(600_000);
  $display("CQEs checked %0d, expected %0d", sb.cqes_checked, 2 * messages);
  if (sb.cqes_checked != 2 * messages)
    fail($sformatf("%0d CQEs checked, expected %0d", sb.cqes_checked, 2 * messages));
  finish();
endtask

// Drop counters of the unit chapters, read over the control slave at the end
// of a test that must drop nothing. The tracker documents no count of SACKs
// or NACKs lost on the way in, so those are not read.
task automatic check_internal_drops(int side);
  string rx_names[8] = '{
      "MAC error",
      "malformed",
      "bad ICRC",
      "unknown opcode",
      "trimmed control frame",
      "QP not ready",
      "dispatch FIFO full",
      "header queue full"
  };
  string who = side == 0 ? "a" : "b";
  bit [511:0] row;
  longint drops = 0;

  for (int plane = 0; plane < Planes; plane++) begin
    string line = $sformatf("%s: receive plane %0d drops:", who, plane);
    sw[side].table_read(UnitRx, TableStats, plane, row);
    foreach (rx_names[index]) begin
      longint count = longint'(row[32*(index+5)+:32]);
      line = $sformatf("%s %s %0d%s", line, rx_names[index], count,
                       index == $size(rx_names) - 1 ? "" : ",");
      drops += count;
    end
    $display("%s", line);
    sw[side].table_read(UnitFramer, TableStats, plane, row);
    $display("%s: transmit plane %0d frames dropped while down: %0d", who, plane, row[255:192]);
    drops += longint'(row[255:192]);
  end
  sw[side].table_read(UnitFeedback, TableStats, int'(lug_cfg_pkg::NumQp), row);
  $display("%s: feedback received headers dropped: %0d", who, row[511:480]);
  drops += longint'(row[511:480]);
  sw[side].table_read(UnitDeliver, TableStats, 'h80000, row);
  $display("%s: delivery data headers dropped: %0d, resource NACKs for want of blocks: %0d", who,
           row[63:32], row[287:256]);
  drops += longint'(row[63:32]);
  sw[side].table_read(UnitWork, TableStats, 'h10000, row);
  $display("%s: work CQEs dropped: %0d, doorbells dropped: %0d", who, row[159:128], row[191:160]);
  drops += longint'(row[159:128]) + longint'(row[191:160]);
  sw[side].table_read(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), row);
  $display("%s: path events dropped: %0d", who, row[511:480]);
  drops += longint'(row[511:480]);
  sw[side].table_read(UnitCtrl, TableStats, 0, row);
  $display("%s: controller error requests dropped: %0d, events dropped: %0d", who, row[95:64],
           row[127:96]);
  drops += longint'(row[95:64]) + longint'(row[127:96]);

  // counted for the report only, because both are decisions of the design
  sw[side].table_read(UnitSched, TableStats, 'h10000, row);
  $display("%s: scheduler releases dropped: %0d, stale retransmits dropped: %0d", who,
           row[223:192], row[287:256]);
  sw[side].table_read(UnitTracker, TableStats, 'h80000, row);
  $display("%s: tracker SACKs ignored or stale: %0d; no SACK or NACK drop count is documented",
           who, row[127:96]);

  if (drops != 0) fail($sformatf("instance %s dropped %0d frames, events or requests inside", who,
                                 drops));
endtask
