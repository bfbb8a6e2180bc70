// QP error and reset loop tests of top_tb, selected by +test=NAME

task automatic run_port_reset_loop_test(string name, output bit found);
  found = 1;
  case (name)
    "error_reset_loop": test_error_reset_loop();
    default: found = 0;
  endcase
endtask

// Drops a's data frames inside the PSN windows given per QPN and counts the
// distinct PSNs of each QPN's latest window that left a.
class loop_silence extends lug_tb_frame_filter;
  bit [23:0] window_start[int][$];
  int window_count[int][$];
  bit seen[int][int];

  function void silence(bit [23:0] qpn, bit [23:0] start, int count);
    window_start[int'(qpn)].push_back(start);
    window_count[int'(qpn)].push_back(count);
    seen[int'(qpn)].delete();
  endfunction

  function int sent(bit [23:0] qpn);
    return seen.exists(int'(qpn)) ? seen[int'(qpn)].size() : 0;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    int qpn;
    int last;
    bit [23:0] offset;
    if (direction != DirAToB || !frame.is_data()) return 0;
    qpn = int'(frame.dest_qp());
    if (!window_start.exists(qpn)) return 0;
    last = window_start[qpn].size() - 1;
    for (int index = last; index >= 0; index--) begin
      offset = frame.psn() - window_start[qpn][index];
      if (int'(offset) < window_count[qpn][index]) begin
        if (index == last) seen[qpn][int'(offset)] = 1;
        return 1;
      end
    end
    return 0;
  endfunction
endclass

task automatic read_tracker_use(output int entries, output int blocks);
  bit [511:0] row;
  sw[0].table_read(UnitTracker, TableStats, 'h80000, row);
  entries = int'(row[15:0]);
  blocks = int'(row[31:16]);
endtask

// QPs 0 to 3 of a take turns. In each round one of them has many one-packet
// Writes in flight that b never sees, is put in error, and is reset 0 to 20
// cycles after the error command was answered. Once every old Write has its
// flush CQE and the QP its EvtQpFlushed, the tracker's entries and blocks in
// use must be back at their idle value, and the QP is made ready from a
// starting PSN 2^23 past the old next PSN. The rounds together hold several
// times the in-flight table. Afterwards new Writes on all eight QPs must each
// complete once with their bytes at b, and the tracker must return to idle.
task automatic test_error_reset_loop();
  int rounds = int'(plusarg_int("rounds", 40));
  int packets = int'(plusarg_int("packets", 200));
  int final_writes = int'(plusarg_int("final_writes", 24));
  int victims = 4;
  int qps = 8;
  int idle_entries;
  int idle_blocks;
  int held_entries;
  int held_blocks;
  int leaky_rounds = 0;
  int first_leak = -1;
  string leak_gaps = "";
  int rounds_run = 0;
  longint total_sent = 0;
  loop_silence silence = new();
  reuse_write fresh[$];
  longint waited;
  int entries;
  int blocks;
  int missing;

  define_profile(0, 8, 0, Planes);
  ready_sets_paths = 1;
  quick_setup();
  start();
  u_top.u_fabric.model.filters.push_back(silence);

  // CQEs matched here, the peer never answering the rounds
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0, .ack_timeout(60_000));
  sb.drop_flows();
  sb.frames_checked = 0;
  checking = 0;
  keep_cqes = 1;
  foreach (pairs[qp]) begin
    reuse_flushed[qp] = 0;
    reuse_errors[qp] = 0;
    reuse_error_info[qp] = 0;
    reuse_next_psn[qp] = 0;
    reuse_start_ba[qp] = 0;
    reuse_posted[qp] = 0;
    reuse_completed[qp] = 0;
  end
  u_top.wait_cycles(1000);
  read_tracker_use(idle_entries, idle_blocks);
  $display("idle: %0d entries and %0d blocks in use at cycle %0d", idle_entries, idle_blocks,
           u_top.cycle);
  held_entries = idle_entries;
  held_blocks = idle_blocks;

  for (int round = 0; round < rounds; round++) begin
    int qp = round % victims;
    int gap = (round * 8) % 21;
    bit [23:0] qpn_b = sw[1].qpn(qp);
    bit [23:0] old_first = reuse_next_psn[qp];
    bit [23:0] start_ab;
    bit [23:0] start_ba;
    reuse_write old[$];
    int flushed_before;
    int sent;
    int loaded_entries;
    int loaded_blocks;
    longint rung_at;
    longint moved_at;
    int seen = 0;
    longint error_at;
    longint reset_at;
    longint done_at;

    reuse_read_events(0);
    reuse_read_events(1);
    flushed_before = reuse_flushed[qp];

    // b takes the next connection first
    for (int write = 0; write < packets; write++)
      old.push_back(reuse_post(round, qp, int'(rng.between(1, 128)), 1));
    start_ab = reuse_next_psn[qp] + 24'h800000;
    start_ba = reuse_start_ba[qp] + 24'h800000;
    silence.silence(qpn_b, old_first, packets);
    sw[1].qp_state(qp, QpStateError);
    sw[1].qp_state(qp, QpStateReset);
    reuse_open(qp, 1, start_ab, start_ba);
    reuse_start_ba[qp] = start_ba;

    // every old packet in flight
    sw[0].ring_sq(qp);
    rung_at = u_top.cycle;
    moved_at = rung_at;
    while (silence.sent(qpn_b) < packets && u_top.cycle - moved_at < 5000) begin
      u_top.wait_cycles(16);
      if (silence.sent(qpn_b) != seen) begin
        seen = silence.sent(qpn_b);
        moved_at = u_top.cycle;
      end
    end
    u_top.wait_cycles(200);
    sent = silence.sent(qpn_b);
    total_sent += sent;
    read_tracker_use(loaded_entries, loaded_blocks);
    if (sent < packets) begin
      fail($sformatf("round %0d: %0d of %0d packets of QP %0d left a by cycle %0d, doorbell at cycle %0d, tracker at %0d entries and %0d blocks in use",
                     round, sent, packets, qp, u_top.cycle, rung_at, loaded_entries,
                     loaded_blocks));
    end
    if (loaded_entries < idle_entries + sent)
      fail($sformatf("round %0d: %0d entries in use at cycle %0d with %0d packets of QP %0d in flight",
                     round, loaded_entries, u_top.cycle, sent, qp));

    // error, reset after the gap
    sw[0].qp_state(qp, QpStateError);
    error_at = u_top.cycle;
    if (gap != 0) u_top.wait_cycles(gap);
    sw[0].qp_state(qp, QpStateReset);
    reset_at = u_top.cycle;
    forever begin
      reuse_take_cqes();
      reuse_read_events(0);
      missing = 0;
      foreach (old[write]) missing += old[write].cqes == 0;
      if ((missing == 0 && reuse_flushed[qp] != flushed_before) || u_top.cycle - reset_at > 40_000)
        break;
      u_top.wait_cycles(32);
    end
    done_at = u_top.cycle;
    u_top.wait_cycles(500);
    reuse_take_cqes();
    read_tracker_use(entries, blocks);
    $display("round %0d: QP %0d, %0d packets sent (tracker %0d entries, %0d blocks), error at cycle %0d, reset %0d cycles later, flushed by %0d, then %0d entries and %0d blocks in use, %0d and %0d more than before the round",
             round, qp, sent, loaded_entries, loaded_blocks, error_at, gap, done_at, entries,
             blocks, entries - held_entries, blocks - held_blocks);

    // flush outcome
    if (missing != 0)
      fail($sformatf("round %0d: %0d of %0d old Writes of QP %0d have no CQE 40,000 cycles after the reset at cycle %0d",
                     round, missing, packets, qp, reset_at));
    foreach (old[write])
      if (old[write].cqes != 0 && old[write].status != StatusFlushed)
        fail($sformatf("round %0d: old Write %0d of QP %0d ended with status %02h at cycle %0d, expected flushed",
                       round, write, qp, old[write].status, old[write].cqe_cycle));
    if (reuse_flushed[qp] - flushed_before != 1)
      fail($sformatf("round %0d: %0d EvtQpFlushed for QP %0d by cycle %0d, expected 1", round,
                     reuse_flushed[qp] - flushed_before, qp, u_top.cycle));
    if (entries > held_entries || blocks > held_blocks) begin
      leaky_rounds++;
      leak_gaps = {leak_gaps, $sformatf(" %0d", gap)};
    end
    held_entries = entries;
    held_blocks = blocks;
    if (entries != idle_entries || blocks != idle_blocks) begin
      if (first_leak < 0) begin
        first_leak = round;
        fail($sformatf("round %0d: QP %0d reset %0d cycles after its error at cycle %0d left %0d entries and %0d blocks in use at cycle %0d, idle %0d and %0d",
                       round, qp, gap, error_at, entries, blocks, u_top.cycle, idle_entries,
                       idle_blocks));
      end
    end

    reuse_next_psn[qp] = start_ab;
    reuse_open(qp, 0, start_ab, start_ba);
    rounds_run++;

    // stop once no packet can leave
    if (sent == 0) break;
  end
  $display("rounds %0d of %0d, packets in flight at the errors %0d, rounds that added entries or blocks in use %0d (reset gaps%s), first round off idle %0d",
           rounds_run, rounds, total_sent, leaky_rounds, leak_gaps, first_leak);

  // ordinary traffic on every QP
  for (int qp = 0; qp < qps; qp++) begin
    for (int write = 0; write < final_writes; write++)
      fresh.push_back(reuse_post(rounds, qp, int'(rng.between(1, 4000)), 0));
    sw[0].ring_sq(qp);
  end
  waited = u_top.cycle;
  forever begin
    reuse_take_cqes();
    missing = 0;
    foreach (fresh[write]) missing += fresh[write].cqes == 0;
    if (missing == 0 || u_top.cycle - waited > 100_000) break;
    u_top.wait_cycles(64);
  end
  $display("new Writes: %0d posted from cycle %0d, %0d without a CQE at cycle %0d", fresh.size(),
           waited, missing, u_top.cycle);
  if (missing != 0) begin
    int open[int];
    foreach (fresh[write]) if (fresh[write].cqes == 0) open[fresh[write].qp]++;
    foreach (open[qp])
      fail($sformatf("%0d of %0d new Writes of QP %0d have no CQE 100,000 cycles after the doorbells at cycle %0d",
                     open[qp], final_writes, qp, waited));
  end
  foreach (fresh[write])
    if (fresh[write].cqes != 0 && fresh[write].status != StatusSuccess)
      fail($sformatf("new Write %0d of QP %0d ended with status %02h at cycle %0d", write,
                     fresh[write].qp, fresh[write].status, fresh[write].cqe_cycle));
    else if (fresh[write].cqes != 0 && !reuse_placed(fresh[write]))
      fail($sformatf("new Write %0d of QP %0d completed at cycle %0d without its bytes at b", write,
                     fresh[write].qp, fresh[write].cqe_cycle));

  // idle again, one CQE per WQE
  u_top.wait_cycles(5000);
  reuse_take_cqes();
  read_tracker_use(entries, blocks);
  $display("after the new Writes: %0d entries and %0d blocks in use at cycle %0d", entries, blocks,
           u_top.cycle);
  if (entries != idle_entries || blocks != idle_blocks)
    fail($sformatf("%0d entries and %0d blocks in use at cycle %0d after the new Writes, idle %0d and %0d",
                   entries, blocks, u_top.cycle, idle_entries, idle_blocks));
  missing = 0;
  foreach (reuse_writes[wr_id]) missing += reuse_writes[wr_id].cqes != 1;
  if (missing != 0)
    fail($sformatf("%0d of %0d Writes without exactly one CQE", missing, reuse_writes.size()));
  finish();
endtask
