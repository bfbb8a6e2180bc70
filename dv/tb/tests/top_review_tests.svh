// starting PSN and pending mask tests of top_tb, selected by +test=NAME

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "fresh_start_psn": test_fresh_start_psn();
    "pending_mask_reset": test_pending_mask_reset();
    "last_report_lost": test_last_report_lost();
    default: found = 0;
  endcase
endtask

// QP 5 has never been written since reset, so its context RAM holds
// whatever it powered up with. It is made ready with a starting PSN in the
// middle of a block in each direction, and the first PSN from a to b is
// lost for 15,000 cycles while more than a window is posted. The scoreboard
// checks every PSN against the window that starts at the starting PSN's
// block, and every SACK against what arrived.
task automatic test_fresh_start_psn();
  hold_psn hole = new();
  lug_ref_flow flow[Sides];
  int qp = 5;
  int start_ab = int'(plusarg_int("start_psn", 24'h9e3779));
  int start_ba = int'(plusarg_int("start_psn_ba", 24'h00002a));
  define_profile(0, 64, 0, Planes);
  start();
  setup_pair(qp, 2'd0, 0, .packet_timeout(48), .start_psn_ab(start_ab), .start_psn_ba(start_ba));
  for (int side = 0; side < Sides; side++) flow[side] = pairs[qp].flow[side];
  hole.direction = DirAToB;
  hole.qpn = flow[0].cfg.responder_qpn;
  hole.psn = 24'(start_ab);
  u_top.u_fabric.model.filters.push_back(hole);
  for (int index = 0; index < 18; index++) void'(post(0, qp, 64 * 1024, index % 4 == 3));
  for (int index = 0; index < 4; index++) void'(post(1, qp, 16 * 1024, index % 2 == 1));
  sw[0].ring_sq(qp);
  sw[1].ring_sq(qp);
  release_hole(hole, 15_000);
  wait_done(600_000);
  for (int side = 0; side < Sides; side++)
    $display("side %0d: PSNs %06h to %06h, edge %06h", side, psn_at(flow[side], 0),
             psn_at(flow[side], flow[side].posted_end - 1), psn_at(flow[side], flow[side].edge_seq));
  $display("PSN %06h lost %0d times", hole.psn, hole.dropped);
  if (hole.dropped == 0) fail("the starting PSN was never sent");
  finish();
endtask

// PSN 16 of QP 0 is lost on every transmission, so the responder holds
// arrivals in several blocks above the hole when both sides put the QP in
// error and then reset it. No SACK may leave b for that QP after the error
// has settled. The QP is then made ready again from PSN 0 and loses PSN 16
// for 10,000 cycles once more, so a SACK built from a stale mask bit would
// report PSNs of the first connection that have not arrived in the second,
// which the scoreboard flags, and the Writes must complete.
task automatic test_pending_mask_reset();
  hold_psn hole = new();
  sack_counter counter = new();
  lug_ref_flow flow;
  int held;
  int settle = 1000;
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
  for (int index = 0; index < 8; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  while (hole.first_drop < 0 && u_top.cycle < 100_000) u_top.wait_cycles(16);
  u_top.wait_cycles(6000);
  held = flow.received.num();

  // error with the hole held
  checking = 0;
  for (int side = 0; side < Sides; side++) sw[side].qp_state(0, QpStateError);
  u_top.wait_cycles(settle);
  counter.counting = 1;
  u_top.wait_cycles(quiet_cycles);

  // reset
  for (int side = 0; side < Sides; side++) sw[side].qp_state(0, QpStateReset);
  u_top.wait_cycles(quiet_cycles);
  counter.counting = 0;
  $display("arrivals held above the hole at the error: %0d; SACKs from the QP after it: %0d",
           held, counter.sacks + counter.mpr_changes);
  if (hole.dropped == 0) fail("the PSN to lose was never sent");
  if (held < 64) fail($sformatf("only %0d arrivals above the hole, less than a block", held));
  if (counter.sacks + counter.mpr_changes != 0)
    fail($sformatf(
         "%0d SACKs from a QP in error or reset", counter.sacks + counter.mpr_changes));

  // reuse from PSN 0
  hole.active = 0;
  sb.drop_flows();
  pairs.delete();
  checking = 1;
  setup_pair(0, 2'd0, 0, .packet_timeout(48), .init_window_kb(2048));
  flow = pairs[0].flow[0];
  hole.qpn = flow.cfg.responder_qpn;
  hole.psn = psn_at(flow, 16);
  hole.first_drop = -1;
  hole.dropped = 0;
  hole.active = 1;
  for (int index = 0; index < 4; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  release_hole(hole, 10_000);
  wait_done(400_000);
  $display("second connection: PSN %06h lost %0d times", hole.psn, hole.dropped);
  if (hole.dropped == 0) fail("the PSN to lose was never sent in the second connection");
  finish();
endtask

// Loses every SACK of a flow whose cumulative ack is the end of every posted
// message, up to and including the first that also carries that end as the
// placed-through PSN.
class lose_final_report extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  lug_ref_flow flow;
  bit done = 0;
  int dropped = 0;
  longint dropped_at = -1;

  function new(lug_ref_scoreboard sb, lug_ref_flow flow);
    this.sb = sb;
    this.flow = flow;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_sack sack;
    if (done || direction != DirBToA) return 0;
    if (sb.codec.decode_header(frame, header) != FrameSack) return 0;
    if (header.dest_qpn != flow.cfg.requester_qpn) return 0;
    sack = sb.codec.decode_sack(frame, header);
    if (sack.cum_ack != sb.model.psn_of(flow, flow.posted_end)) return 0;
    done = sack.placed == sack.cum_ack;
    dropped++;
    dropped_at = frame.ingress_cycle;
    return 1;
  endfunction
endclass

// One Write of 64 packets is sprayed over 64 paths, and the SACKs that
// report its last PSNs are lost, with no later traffic on the QP. The timers
// keep their reset settings, under which the ACK timer's probe and its SACK
// come before the per-packet timer of any delivered PSN, so no PSN that
// reached b may be sent again.
task automatic test_last_report_lost();
  rtx_census census;
  lose_final_report lose;
  lug_ref_flow flow;
  define_profile(0, 64, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 200;
  reset_timers = 1;
  start();
  setup_pair(0, 2'd0, 0, .init_window_kb(2048));
  flow = pairs[0].flow[0];
  census = new(sb, DirAToB);
  lose = new(sb, flow);
  u_top.u_fabric.model.filters.push_back(census);
  u_top.u_fabric.model.filters.push_back(lose);
  void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  wait_done(200_000);
  $display("SACKs with the final cumulative ack lost: %0d, the last at cycle %0d; %s", lose.dropped,
           lose.dropped_at, census.summary());
  if (!lose.done) fail("no SACK carried the final cumulative ack and placed-through PSN");
  if (census.delivered != 0)
    fail($sformatf(
         "%0d retransmits of PSNs that had reached the responder, first %s",
         census.delivered,
         census.first_delivered
         ));
  finish();
endtask
