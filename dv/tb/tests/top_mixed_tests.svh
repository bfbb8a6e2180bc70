// top-level random traffic with every fabric fault, a plane flap, a nearly
// full responder pool and host memory backpressure at once

task automatic run_mixed_test(string name, output bit found);
  found = 1;
  case (name)
    "mixed": test_mixed();
    default: found = 0;
  endcase
endtask

// drops every transmission of one PSN to the QPs named
class drop_psn_to_qps extends lug_tb_frame_filter;
  int direction;
  bit [23:0] psn;
  bit qpns[int];

  virtual function bit drop(int direction, lug_tb_frame frame);
    return direction == this.direction && frame.is_data() && frame.psn() == psn &&
        qpns.exists(int'(frame.dest_qp()));
  endfunction
endclass

task automatic blocks_in_use(int side, output longint count);
  bit [511:0] row;
  sw[side].table_read(UnitDeliver, TableStats, 'h80000, row);
  count = longint'(row[31:0]);
endtask

function automatic longint nacks_sent_to(lug_ref_flow flow, bit [3:0] reason);
  if (!sb.counts.flow_nacks_sent.exists(flow.id)) return 0;
  return sb.counts.flow_nacks_sent[flow.id][reason];
endfunction

// Holder QPs start at PSN 63 and send one two-packet Write from a to b whose
// first packet is always lost, so each keeps two of b's responder blocks
// until the end. b drops a header that finds its delivery queue full, and a
// holder whose second packet is dropped there holds no block, so holders are
// added one at a time until b's own count of blocks in use leaves only the
// spare blocks. Their requesters at a are then put in error and flushed,
// which gives a's requester blocks back, so only b is short of blocks. Random
// Write and WriteIMM traffic then runs on the other QPs both ways at every
// MTU under drop, trim, ECN and reordering, with backpressure and jitter on
// every host and descriptor memory channel, and one plane fails on both
// sides and returns in mid-traffic. The QPs from a to b share the few blocks
// left at b, so b must refuse some arrivals with resource NACKs. Within the
// wait every Write must complete with its data placed, or its QP must end
// with the resource retry status or be closed after its peer did. The
// scoreboard checks every frame, CQE and placed byte and the four
// invariants throughout.
task automatic test_mixed();
  int qps = int'(plusarg_int("qps", 12));
  int rounds = int'(plusarg_int("rounds", 6));
  int messages = int'(plusarg_int("messages", 3));
  int spare = int'(plusarg_int("spare_blocks", 8));
  int holders = (int'(lug_cfg_pkg::NumBlocks) - spare) / 2;
  int holder_start = 63;
  int plane = 0;
  bit flap_done = 0;
  bit watching = 1;
  bit tight[int];
  longint start_cycle;
  longint flap_down_at = -1;
  longint flap_up_at = -1;
  longint completed[Sides];
  longint ended[Sides];
  longint refused = 0;
  lug_tb_path_cfg noisy;
  lug_tb_fabric_counters total[Sides];
  drop_psn_to_qps filter = new();

  // memories and fabric before bring-up
  define_profile(0, 16, 0, Planes);
  quick_setup();
  u_top.u_desc_mem_a.cfg.backpressure(600_000);
  u_top.u_desc_mem_b.cfg.backpressure(600_000);
  u_top.u_host_mem_a.cfg.backpressure(600_000);
  u_top.u_host_mem_b.cfg.backpressure(600_000);
  u_top.u_host_mem_a.cfg.read_jitter = 200;
  u_top.u_host_mem_b.cfg.read_jitter = 200;
  u_top.u_host_mem_a.cfg.write_jitter = 100;
  u_top.u_host_mem_b.cfg.write_jitter = 100;
  u_top.u_fabric.model.reorder_limit = 64;
  ready_sets_paths = 1;
  start();
  sb.allowed_errors.push_back(StatusResourceRetry);
  filter.direction = DirAToB;
  filter.psn = 24'(holder_start);
  u_top.u_fabric.model.filters.push_back(filter);

  // holders fill b's pool but for the spare blocks
  for (int index = 0; index < holders; index++) begin
    int qp = qps + index;
    setup_pair(qp, 2'd0, 0, .ack_timeout(60_000), .start_psn_ab(holder_start));
    filter.qpns[int'(sw[1].qpn(qp))] = 1;
  end
  for (int qp = qps; qp < qps + holders; qp++) begin
    void'(post(0, qp, 1025, 0));
    sw[0].ring_sq(qp);
  end
  start_cycle = u_top.cycle;
  begin
    int reached = 0;
    while (reached < holders && u_top.cycle - start_cycle < 200_000) begin
      reached = 0;
      for (int qp = qps; qp < qps + holders; qp++) reached += pairs[qp].flow[0].arrivals.exists(1);
      u_top.wait_cycles(64);
    end
    if (reached < holders) begin
      fail("the holders did not all reach their second block");
      finish(0);
      return;
    end
  end
  begin
    longint in_use;
    int added = 0;
    blocks_in_use(1, in_use);
    while (longint'(lug_cfg_pkg::NumBlocks) - in_use >= longint'(spare + 2) && added < 16) begin
      int qp = qps + holders;
      setup_pair(qp, 2'd0, 0, .ack_timeout(60_000), .start_psn_ab(holder_start));
      filter.qpns[int'(sw[1].qpn(qp))] = 1;
      void'(post(0, qp, 1025, 0));
      sw[0].ring_sq(qp);
      holders++;
      added++;
      start_cycle = u_top.cycle;
      while (!pairs[qp].flow[0].arrivals.exists(1) && u_top.cycle - start_cycle < 20_000)
        u_top.wait_cycles(64);
      u_top.wait_cycles(256);
      blocks_in_use(1, in_use);
    end
    $display("cycle %0d: %0d holders (%0d added) hold %0d blocks at b, %0d blocks spare",
             u_top.cycle, holders, added, in_use, longint'(lug_cfg_pkg::NumBlocks) - in_use);
    if (longint'(lug_cfg_pkg::NumBlocks) - in_use > longint'(spare + 1)) begin
      fail($sformatf("b has %0d blocks free after the holders, expected %0d",
                     longint'(lug_cfg_pkg::NumBlocks) - in_use, spare));
      finish(0);
      return;
    end
  end

  // holders' requesters to error in groups of eight, each flushed first
  for (int group = qps; group < qps + holders; group += 8) begin
    int last = group + 8 < qps + holders ? group + 8 : qps + holders;
    longint asked = u_top.cycle;
    bit flushed = 0;
    for (int qp = group; qp < last; qp++) begin
      sb.model.set_error(pairs[qp].flow[0], StatusFlushed, 0);
      sw[0].qp_state(qp, QpStateError);
    end
    while (!flushed && u_top.cycle - asked < 60_000) begin
      flushed = 1;
      for (int qp = group; qp < last; qp++)
        if (pairs[qp].flow[0].requester_cqes.size() != 0) flushed = 0;
      u_top.wait_cycles(64);
    end
    if (!flushed) begin
      fail($sformatf("holders %0d to %0d were not flushed", group, last - 1));
      finish(0);
      return;
    end
  end

  // the fabric turns noisy once the holders are in place
  noisy = u_top.u_fabric.model.default_cfg;
  noisy.jitter = 300;
  noisy.drop_ppm = 5000;
  noisy.trim_ppm = 20_000;
  noisy.ecn_ppm = 50_000;

  // A WQE posted after its QP entered error may get no CQE, so the QPs with
  // a small resource retry limit post all their Writes before they send.
  for (int qp = 0; qp < qps; qp++) begin
    tight[qp] = rng.below(4) == 0;
    setup_pair(qp, 2'(rng.below(3)), 0, .mpr_max(1 + int'(rng.below(16))),
               .resource_retry_limit(tight[qp] ? int'(rng.between(1, 3)) : 255));
  end

  // A QP in error drops its peer's packets, so software puts the peer's QP
  // in error too, as it would close any connection.
  fork
    begin
      bit closed[int];
      while (watching) begin
        for (int qp = 0; qp < qps; qp++)
          for (int side = 0; side < Sides; side++)
            if (!closed.exists(qp) && pairs[qp].flow[side].error) begin
              closed[qp] = 1;
              $display("cycle %0d: %s in error, its peer QP closed", u_top.cycle,
                       pairs[qp].flow[side].cfg.name);
              sb.model.set_error(pairs[qp].flow[1-side], StatusFlushed, 0);
              pairs[qp].flow[0].rsp_closed = 1;
              pairs[qp].flow[1].rsp_closed = 1;
              sw[1-side].qp_state(qp, QpStateError);
            end
        u_top.wait_cycles(256);
      end
    end
  join_none

  // one plane down on both sides and back, while the rounds are posted
  plane = int'(rng.below(Planes));
  fork
    begin
      u_top.wait_cycles(int'(rng.between(2000, 8000)));
      flap_down_at = u_top.cycle;
      u_top.u_fabric.fail_plane(plane, 1'b1, 1'b1);
      u_top.wait_cycles(int'(rng.between(2000, 6000)));
      flap_up_at = u_top.cycle;
      u_top.u_fabric.restore_plane(plane);
      flap_done = 1;
    end
  join_none

  start_cycle = u_top.cycle;
  for (int round = 0; round < rounds; round++) begin
    for (int index = 0; index < messages; index++)
      for (int qp = 0; qp < qps; qp++)
        for (int side = 0; side < Sides; side++) begin
          int mtu = pairs[qp].qpc[side].mtu_bytes();
          if (pairs[qp].flow[side].error || (tight[qp] && round != 0)) continue;
          for (int count = 0; count < (tight[qp] ? rounds : 1); count++)
            void'(post(side, qp, random_length(mtu), rng.below(10) < 3, int'(rng.below(64))));
          if (rng.below(3) == 0 || index == messages - 1) sw[side].ring_sq(qp);
        end
    u_top.wait_cycles(int'(rng.between(1000, 4000)));
  end
  while (!flap_done) u_top.wait_cycles(64);
  $display("cycle %0d: plane %0d down from cycle %0d to %0d", u_top.cycle, plane, flap_down_at,
           flap_up_at);
  wait_done(int'(plusarg_int("done_cycles", 600_000)));
  watching = 0;
  u_top.wait_cycles(512);

  // what the run went through
  for (int side = 0; side < Sides; side++) begin
    completed[side] = 0;
    ended[side] = 0;
    for (int qp = 0; qp < qps; qp++) begin
      lug_ref_flow flow = pairs[qp].flow[side];
      foreach (flow.msgs[index])
        completed[side] += flow.msgs[index].completed && flow.msgs[index].status == StatusSuccess;
      if (side == 0) refused += nacks_sent_to(flow, ReasonResource);
      if (flow.error) begin
        ended[side]++;
        $display("%s: ended with status %02h after %0d resource NACKs", flow.cfg.name,
                 flow.error_status, nacks_sent_to(flow, ReasonResource));
      end
      if (flow.error && flow.error_status == StatusResourceRetry &&
          nacks_sent_to(flow, ReasonResource) <= longint'(pairs[qp].qpc[side].resource_retry_limit))
        fail($sformatf("%s ended at its resource retry limit of %0d with fewer NACKs",
                       flow.cfg.name, pairs[qp].qpc[side].resource_retry_limit));
    end
    total[side] = u_top.u_fabric.model.total(side == 0 ? DirAToB : DirBToA);
  end
  $display("a to b: %0d Writes completed, %0d QPs in error; b to a: %0d completed, %0d in error",
           completed[0], ended[0], completed[1], ended[1]);
  $display("resource NACKs from b to the random QPs: %0d", refused);
  if (refused == 0) fail("b never refused an arrival of a random QP with a resource NACK");
  if (sb.counts.nacks_sent[ReasonTrimmed] == 0) fail("no trimmed NACK was sent");
  // b sends few data frames, so the faults are counted over both directions
  total[0].add(total[1]);
  if (total[0].dropped == 0 || total[0].trimmed == 0 || total[0].ecn_marked == 0 ||
      total[0].reordered == 0)
    fail("the fabric did not drop, trim, mark and reorder");
  for (int side = 0; side < Sides; side++)
    if (completed[side] == 0) fail($sformatf("no Write from %s completed", side == 0 ? "a" : "b"));

  // b's holders give their blocks back
  for (int qp = qps; qp < qps + holders; qp++) sw[1].qp_state(qp, QpStateError);
  finish();
endtask
