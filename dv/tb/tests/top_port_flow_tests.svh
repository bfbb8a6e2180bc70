// placed-through, acknowledged count and stash refusal
// tests of top_tb, selected by +test=NAME

task automatic run_port_flow_test(string name, output bit found);
  found = 1;
  case (name)
    "placed_mark_wrap": test_placed_mark_wrap();
    "sack_walk_count": test_sack_walk_count();
    "stash_refusal": test_stash_refusal();
    default: found = 0;
  endcase
endtask

// drops the SACKs of one direction to one QP while active and keeps the
// newest of them by sequence number
class hold_sacks extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  int direction;
  bit [23:0] qpn;
  bit active = 1;
  longint dropped = 0;
  longint passed = 0;
  lug_tb_frame newest;
  lug_ref_sack newest_sack;
  lug_tb_frame let_through;

  function new(lug_ref_scoreboard sb);
    this.sb = sb;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_sack sack;
    if (direction != this.direction || frame.dest_qp() != qpn) return 0;
    if (sb.codec.decode_header(frame, header) != FrameSack) return 0;
    if (!active || frame == let_through) begin
      passed++;
      return 0;
    end
    sack = sb.codec.decode_sack(frame, header);
    if (newest_sack == null || 16'(sack.seq - newest_sack.seq) < 16'h8000) begin
      newest = frame.copy();
      newest_sack = sack;
    end
    dropped++;
    return 1;
  endfunction
endclass

// drops every frame of one direction to the QPs named and counts the NACKs
// among them by reason
class swallow_replies extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  int direction;
  bit qpns[int];
  longint nacks[int];
  longint sacks = 0;
  string refusals[$];

  function new(lug_ref_scoreboard sb);
    this.sb = sb;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    frame_kind_e kind;
    if (direction != this.direction || !frame.has_bth() || !qpns.exists(int'(frame.dest_qp())))
      return 0;
    kind = sb.codec.decode_header(frame, header);
    if (kind == FrameSack) sacks++;
    if (kind == FrameNack) begin
      lug_ref_nack nack = sb.codec.decode_nack(frame, header);
      nacks[int'(nack.reason)]++;
      if (nack.reason == ReasonResource)
        refusals.push_back($sformatf("cycle %0d: resource NACK to qpn %06h psn %06h",
                                     frame.ingress_cycle, nack.dest_qpn, nack.psn));
    end
    return 1;
  endfunction
endclass

// holds each first transmission of one direction's data until the next one
// to the same QP has passed, so packets arrive in reversed pairs; a frame
// with no successor within hold_cycles goes alone
class swap_pairs extends lug_tb_frame_filter;
  int direction;
  int hold_cycles = 64;
  lug_tb_frame held[int];
  lug_tb_frame due[$];
  lug_tb_frame releasing;
  longint swapped = 0;

  virtual function bit drop(int direction, lug_tb_frame frame);
    int qpn = int'(frame.dest_qp());
    if (direction != this.direction || !frame.is_data() || frame.rtx() || frame == releasing)
      return 0;
    if (!held.exists(qpn)) begin
      held[qpn] = frame.copy();
      return 1;
    end
    due.push_back(held[qpn]);
    held.delete(qpn);
    swapped++;
    return 0;
  endfunction

  function void expire(longint now);
    foreach (held[qpn])
      if (now - held[qpn].ingress_cycle > hold_cycles) begin
        due.push_back(held[qpn]);
        held.delete(qpn);
      end
  endfunction
endclass

task automatic run_swap(swap_pairs swap);
  forever begin
    u_top.wait_cycles(1);
    swap.expire(u_top.cycle);
    while (swap.due.size() != 0) begin
      swap.releasing = swap.due.pop_front();
      u_top.u_fabric.model.ingress(swap.direction, swap.releasing.plane, swap.releasing,
                                   u_top.cycle);
    end
  end
endtask

function automatic lug_ref_endpoint endpoint_of(int side);
  lug_ref_endpoint endpoint = new(Planes);
  for (int plane = 0; plane < Planes; plane++) begin
    endpoint.mac[plane] = local_mac(side, plane);
    endpoint.gid[plane] = local_gid(side);
  end
  return endpoint;
endfunction

// b's delivery row of one QP: cumulative ack and placed-through PSN
task automatic read_responder_psns(int qp, output bit [23:0] cum, output bit [23:0] placed);
  bit [511:0] row;
  sw[1].table_read(UnitDeliver, TableStats, qp, row);
  cum = row[119:96];
  placed = row[215:192];
endtask

task automatic show_wall_clock(string label);
  $display("%s at cycle %0d, wall clock:", label, u_top.cycle);
  void'($system("date +%T"));
endtask

// One-byte, zero-length or zero-length immediate Writes from a to several of
// b's QPs in turn, every packet new and in order (or, with +reversed=1, in
// reversed pairs), host memory answering every placement write OKAY. The run
// goes past 2^15 cumulative-ack moves summed over b's delivery unit, and
// every Write must complete with its requester CQE and, for Writes with
// immediate, its responder CQE. A run whose completions stop for
// progress_limit cycles is failed at once with both sides' view of every QP.
task automatic test_placed_mark_wrap();
  int qps = int'(plusarg_int("qps", 4));
  int messages = int'(plusarg_int("messages", 36_000));
  int length = int'(plusarg_int("length", 1));
  bit imm = plusarg_int("imm", 0) != 0;
  bit reversed = plusarg_int("reversed", 0) != 0;
  swap_pairs swap = new();
  int depth = int'(plusarg_int("depth", 128));
  longint progress_limit = plusarg_int("progress_limit", 40_000);
  int per_qp = (messages + qps - 1) / qps;
  int posted[int];
  longint last_done = 0;
  longint last_move;
  longint begun;
  bit stalled = 0;
  define_profile(0, 16, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  for (int qp = 0; qp < qps; qp++) begin
    setup_pair(qp, 2'd0, 0, .imm_log2(imm ? 6 : 3), .init_window_kb(4096));
    posted[qp] = 0;
  end
  if (reversed) begin
    swap.direction = DirAToB;
    u_top.u_fabric.model.filters.push_back(swap);
    fork
      run_swap(swap);
    join_none
  end
  show_wall_clock("traffic starts");
  begun = u_top.cycle;
  last_move = u_top.cycle;

  while (1) begin
    longint done = 0;
    bit all_posted = 1;
    for (int qp = 0; qp < qps; qp++) begin
      int earlier = posted[qp];
      while (posted[qp] < per_qp && open_messages(0, qp) < depth) begin
        void'(post(0, qp, length, imm));
        posted[qp]++;
      end
      if (posted[qp] != earlier) sw[0].ring_sq(qp);
      if (posted[qp] < per_qp) all_posted = 0;
      done += pairs[qp].flow[0].oldest_open - pairs[qp].flow[0].requester_cqes.size();
    end
    if (done != last_done) begin
      last_done = done;
      last_move = u_top.cycle;
    end
    if (all_posted && all_done()) break;
    if (u_top.cycle - last_move > progress_limit) begin
      stalled = 1;
      break;
    end
    u_top.wait_cycles(64);
  end

  $display("%0d of %0d Writes completed at the requester, %0d responder CQEs, after %0d cycles",
           last_done, qps * per_qp, sb.counts.responder_cqes[1], u_top.cycle - begun);
  if (reversed) $display("%0d pairs reversed", swap.swapped);
  for (int qp = 0; qp < qps; qp++) begin
    lug_ref_flow flow = pairs[qp].flow[0];
    bit [23:0] cum;
    bit [23:0] placed;
    read_responder_psns(qp, cum, placed);
    $display("qp %0d: posted %0d, completed %0d; b sent cum %06h placed %06h; b reads cum %06h placed %06h",
             qp, posted[qp], flow.oldest_open - flow.requester_cqes.size(),
             psn_at(flow, flow.rsp_cum), psn_at(flow, flow.placed), cum, placed);
  end
  if (stalled)
    fail($sformatf("no Write completed between cycles %0d and %0d with %0d of %0d done",
                   last_move, u_top.cycle, last_done, qps * per_qp));
  if (last_done != longint'(qps * per_qp))
    fail($sformatf("%0d of %0d Writes completed", last_done, qps * per_qp));
  if (imm && sb.counts.responder_cqes[1] != longint'(qps * per_qp))
    fail($sformatf("%0d responder CQEs for %0d Writes with immediate",
                   sb.counts.responder_cqes[1], qps * per_qp));
  show_wall_clock("traffic ends");
  finish(!stalled);
endtask

// a's tracker: packets acknowledged in QP row qp and in the unit row
task automatic read_acked_counts(int qp, output longint per_qp, output longint unit);
  bit [511:0] row;
  sw[0].table_read(UnitTracker, TableStats, qp, row);
  per_qp = longint'(row[31:0]);
  sw[0].table_read(UnitTracker, TableStats, 'h80000, row);
  unit = longint'(row[383:352]);
endtask

// b's SACKs to a's QP are held while a sends one-packet Writes, all sent and
// none acknowledged. The newest held SACK, whose cumulative ack and
// placed-through PSN cover every packet, is then let through alone, and every
// later one is held as well. The
// tracker's two acknowledged-packet counters must grow by exactly the number
// of packets.
task automatic test_sack_walk_count();
  int messages = int'(plusarg_int("messages", 800));
  int qp = 3;
  hold_sacks hold = new(sb);
  lug_ref_flow flow;
  longint per_qp_before;
  longint unit_before;
  longint per_qp_after;
  longint unit_after;
  longint waited;
  int posted = 0;
  bit [511:0] row;
  define_profile(0, 16, 0, Planes);
  quick_setup();
  start();
  setup_pair(qp, 2'd0, 0, .ack_timeout(60_000), .init_window_kb(8192));
  flow = pairs[qp].flow[0];
  hold.direction = DirBToA;
  hold.qpn = flow.cfg.requester_qpn;
  u_top.u_fabric.model.filters.push_back(hold);
  read_acked_counts(qp, per_qp_before, unit_before);

  // the SQ holds 256 WQEs, so no more than 192 wait unsent
  while (posted < messages) begin
    int earlier = posted;
    while (posted < messages && posted - flow.sent_end < 192) begin
      void'(post(0, qp, 64, 0));
      posted++;
    end
    if (posted != earlier) sw[0].ring_sq(qp);
    u_top.wait_cycles(64);
  end
  for (waited = 0; waited < 100_000 && flow.sent_end < messages; waited += 64) u_top.wait_cycles(64);
  u_top.wait_cycles(4000);
  $display("cycle %0d: %0d of %0d packets sent, %0d received by b, %0d SACKs held, a's cumulative ack %0d",
           u_top.cycle, flow.sent_end, messages, flow.rsp_cum, hold.dropped, flow.cum);
  if (flow.sent_end != messages || flow.rsp_cum != messages)
    fail("the packets were not all sent and received before the SACK");
  if (flow.cum != 0 || hold.passed != 0) fail("a SACK reached a before the one let through");
  if (sb.counts.retransmits != 0)
    fail($sformatf("%0d retransmits while the SACKs were held", sb.counts.retransmits));
  if (hold.newest == null) begin
    fail("b sent no SACK");
    finish(0);
    return;
  end
  $display("cycle %0d: SACK let through: %s", u_top.cycle, hold.newest_sack.text());
  if (hold.newest_sack.cum_ack != psn_at(flow, messages) ||
      hold.newest_sack.placed != psn_at(flow, messages))
    fail("the newest SACK does not cover every packet");

  hold.let_through = hold.newest.copy();
  u_top.u_fabric.model.ingress(DirBToA, hold.newest.plane, hold.let_through, u_top.cycle);
  wait_done(100_000);
  read_acked_counts(qp, per_qp_after, unit_after);
  sw[0].table_read(UnitTracker, TableStats, 'h80000, row);
  $display("packets acknowledged: QP row %0d to %0d, unit row %0d to %0d, %0d packets; entries in use %0d",
           per_qp_before, per_qp_after, unit_before, unit_after, messages, row[15:0]);
  if (hold.passed != 1)
    fail($sformatf("%0d SACKs reached a, expected the one let through", hold.passed));
  if (row[15:0] != 0) fail($sformatf("%0d in-flight entries still in use", row[15:0]));
  if (per_qp_after - per_qp_before != messages)
    fail($sformatf("QP row counted %0d packets acknowledged, expected %0d",
                   per_qp_after - per_qp_before, messages));
  if (unit_after - unit_before != messages)
    fail($sformatf("unit row counted %0d packets acknowledged, expected %0d",
                   unit_after - unit_before, messages));
  finish();
endtask

// b's resource NACKs for want of blocks, its unit row and one QP's row
task automatic read_refusals(int qp, output longint unit, output longint per_qp,
                             output longint above, output longint blocks);
  bit [511:0] row;
  sw[1].table_read(UnitDeliver, TableStats, 'h80000, row);
  unit = longint'(row[287:256]);
  blocks = longint'(row[31:0]);
  sw[1].table_read(UnitDeliver, TableStats, qp, row);
  per_qp = longint'(row[79:64]);
  above = longint'(row[167:144]);
endtask

// Frames built here reach b's receive planes as if from a: one data packet
// to each of four QPs at PSN offset above its block-aligned start, gap cycles
// apart, with MPR 16 and the idle shrink off. Every arrival needs offset / 64
// + 1 blocks, far fewer than the free pool holds, so none may be refused.
task automatic test_stash_refusal();
  int qps = int'(plusarg_int("qps", 4));
  int offset = int'(plusarg_int("offset", 1000));
  int gap = int'(plusarg_int("gap", 10));
  int payload = 64;
  int needed = offset / 64 + 1;
  swallow_replies replies = new(sb);
  lug_ref_endpoint source = endpoint_of(0);
  lug_ref_endpoint destination = endpoint_of(1);
  longint unit_before;
  longint unit_after;
  longint blocks_before;
  longint blocks_after;
  longint per_qp;
  longint above;
  longint sent_at[int];
  define_profile(0, Planes, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 0;
  quick_setup();
  start();
  sw[1].set_mpr(8'd16, 16'd0);
  for (int qp = 0; qp < qps; qp++) begin
    setup_pair(qp, 2'd0, 0, .start_psn_ab(64 * (qp + 1)));
    replies.qpns[int'(pairs[qp].flow[0].cfg.requester_qpn)] = 1;
  end
  replies.direction = DirBToA;
  u_top.u_fabric.model.filters.push_back(replies);
  sb.frames_checked = 0;
  polling = 0;
  u_top.wait_cycles(1000);
  read_refusals(0, unit_before, per_qp, above, blocks_before);

  for (int qp = 0; qp < qps; qp++) begin
    lug_ref_packet packet = new();
    lug_tb_frame frame;
    packet.dest_qpn = sw[1].qpn(qp);
    packet.psn = psn_t'(64 * (qp + 1) + offset);
    packet.last_psn = packet.psn;
    packet.first = 1;
    packet.last = 1;
    packet.plane = qp % Planes;
    packet.ev = profile_ev[0][packet.plane];
    packet.va = window_base(1, qp) + 64'(offset * 256);
    packet.rkey = window_rkey(1, qp);
    packet.dma_len = 32'(payload);
    packet.payload = new[payload];
    foreach (packet.payload[index]) packet.payload[index] = 8'(index + qp);
    frame = sb.codec.encode_data(packet, sw[0].dscp_data, source, destination);
    sent_at[qp] = u_top.cycle;
    u_top.u_fabric.model.ingress(DirAToB, packet.plane, frame, u_top.cycle);
    u_top.wait_cycles(gap);
  end
  u_top.wait_cycles(3000);

  for (int qp = 0; qp < qps; qp++) begin
    read_refusals(qp, unit_after, per_qp, above, blocks_after);
    $display("qp %0d: PSN %06h sent at cycle %0d; b counts %0d resource NACKs, one above the highest PSN received %06h",
             qp, 64 * (qp + 1) + offset, sent_at[qp], per_qp, above);
    if (per_qp != 0 || above != longint'(64 * (qp + 1) + offset + 1))
      fail($sformatf("qp %0d: the arrival %0d PSNs above its start was not taken", qp, offset));
  end
  foreach (replies.refusals[index]) $display("%s", replies.refusals[index]);
  $display("resource NACKs at b's ports %0d, for want of blocks %0d; blocks in use %0d, then %0d, of %0d",
           replies.nacks.exists(int'(ReasonResource)) ? replies.nacks[int'(ReasonResource)] : 0,
           unit_after - unit_before, blocks_before, blocks_after, lug_cfg_pkg::NumBlocks);
  if (replies.refusals.size() != 0)
    fail($sformatf("%0d resource NACKs with %0d of %0d blocks in use", replies.refusals.size(),
                   blocks_after, lug_cfg_pkg::NumBlocks));
  if (unit_after != unit_before)
    fail($sformatf("b counted %0d refusals for want of blocks", unit_after - unit_before));
  if (blocks_after - blocks_before != longint'(qps * needed))
    fail($sformatf("%0d blocks taken, expected %0d", blocks_after - blocks_before, qps * needed));
  sb.frames_checked = 1;
  finish();
endtask
