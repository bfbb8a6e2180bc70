// QP reuse tests of top_tb, where a QP in error is reset and made ready
// again at once, selected by +test=NAME

task automatic run_port_reuse_test(string name, output bit found);
  found = 1;
  case (name)
    "reuse_after_error": test_reuse_after_error(1'b0);
    "reuse_congested": test_reuse_after_error(1'b1);
    default: found = 0;
  endcase
endtask

// one Write posted by a and what came back for it
class reuse_write;
  int case_index;
  int qp;
  bit old;
  bit [63:0] wr_id;
  int length;
  bit [63:0] remote_va;
  bytes_t data;
  int cqes = 0;
  bit [7:0] status;
  longint cqe_cycle;
endclass

// Drops a's data frames inside the PSN windows given per QPN, which are the
// connections that the peer never answers, and logs when they leave a.
class reuse_silence extends lug_tb_frame_filter;
  bit [23:0] window_start[int][$];
  int window_count[int][$];
  longint data_frames = 0;
  longint mark[int];
  longint frames_at_mark[int];
  longint old_after_mark[int];
  longint last_old[int];
  longint frames_at_last_old[int];

  function void silence(bit [23:0] qpn, bit [23:0] start, int count);
    window_start[int'(qpn)].push_back(start);
    window_count[int'(qpn)].push_back(count);
  endfunction

  function void set_mark(bit [23:0] qpn, longint cycle);
    mark[int'(qpn)] = cycle;
    frames_at_mark[int'(qpn)] = data_frames;
    old_after_mark[int'(qpn)] = 0;
    last_old[int'(qpn)] = -1;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    int qpn;
    bit [23:0] offset;
    if (direction != DirAToB || !frame.is_data()) return 0;
    data_frames++;
    qpn = int'(frame.dest_qp());
    if (!window_start.exists(qpn)) return 0;
    for (int index = 0; index < window_start[qpn].size(); index++) begin
      offset = frame.psn() - window_start[qpn][index];
      if (int'(offset) < window_count[qpn][index]) begin
        last_old[qpn] = frame.ingress_cycle;
        frames_at_last_old[qpn] = data_frames;
        if (mark.exists(qpn) && frame.ingress_cycle >= mark[qpn]) old_after_mark[qpn]++;
        return 1;
      end
    end
    return 0;
  endfunction
endclass

reuse_silence reuse_filter;
reuse_write reuse_writes[bit [63:0]];
int reuse_cqes_taken = 0;
int reuse_posted[int];
int reuse_completed[int];
int reuse_flushed[int];
int reuse_errors[int];
bit [11:0] reuse_error_info[int];
bit [23:0] reuse_next_psn[int];
bit [23:0] reuse_start_ba[int];
bit reuse_stop = 0;

// CQEs found since the last call, matched to their Writes by work request ID
function automatic void reuse_take_cqes();
  while (reuse_cqes_taken < cqes_kept.size()) begin
    lug_ref_cqe cqe = cqes_kept[reuse_cqes_taken];
    int side = cqe_sides[reuse_cqes_taken];
    longint cycle = cqe_cycles[reuse_cqes_taken];
    reuse_write write;
    reuse_cqes_taken++;
    if (side != 0 || cqe.kind == CqeKindResponder) begin
      fail($sformatf("side %0d: CQE that no posted Write explains at cycle %0d: %s", side, cycle,
                     cqe.text()));
      continue;
    end
    if (!reuse_writes.exists(cqe.wr_id)) begin
      fail($sformatf("CQE for no posted Write at cycle %0d: %s", cycle, cqe.text()));
      continue;
    end
    write = reuse_writes[cqe.wr_id];
    write.cqes++;
    if (write.cqes > 1) begin
      fail($sformatf("case %0d: second CQE for a Write of QP %0d at cycle %0d: %s",
                     write.case_index, write.qp, cycle, cqe.text()));
      continue;
    end
    write.status = cqe.status;
    write.cqe_cycle = cycle;
    reuse_completed[write.qp]++;
    if (cqe.qpn != sw[0].qpn(write.qp) || cqe.byte_len != 32'(write.length))
      fail($sformatf("case %0d: CQE fields differ from the Write of QP %0d, %0d bytes: %s",
                     write.case_index, write.qp, write.length, cqe.text()));
  end
endfunction

task automatic reuse_read_events(int side);
  bit [31:0] count;
  sw[side].read(RegEvtCount, count);
  for (int index = 0; index < int'(count); index++) begin
    lug_ref_event entry;
    sw[side].read_event(entry);
    if (side != 0) continue;
    if (entry.code == 4'(lug_pkg::EvtQpFlushed)) reuse_flushed[int'(entry.index)]++;
    else if (entry.code == 4'(lug_pkg::EvtQpError)) begin
      reuse_errors[int'(entry.index)]++;
      reuse_error_info[int'(entry.index)] = entry.info;
    end else if (entry.code == 4'(lug_pkg::EvtCqError))
      fail($sformatf("CQ error event for CQ %0d, info %0d", entry.index, entry.info));
  end
endtask

function automatic reuse_write reuse_post(int case_index, int qp, int length, bit old);
  qp_pair pair = pairs[qp];
  lug_ref_wqe wqe = new();
  reuse_write write = new();
  int mtu = pair.qpc[0].mtu_bytes();
  bit [63:0] word;
  write.data = new[length];
  foreach (write.data[index]) begin
    if (index % 8 == 0) word = rng.next();
    write.data[index] = word[8*(index%8)+:8];
  end
  wqe.opcode = WqeOpWrite;
  do wqe.wr_id = rng.next(); while (wqe.wr_id == 0 || reuse_writes.exists(wqe.wr_id));
  wqe.local_addr = pair.local_next[0] + rng.below(64);
  wqe.length = length;
  wqe.remote_va = pair.remote_next[0];
  wqe.rkey = window_rkey(1, qp);
  if (wqe.remote_va + length > window_base(1, qp) + WindowLength) begin
    wqe.remote_va = window_base(1, qp);
    wqe.local_addr = source_base(0, qp) + rng.below(64);
  end
  pair.local_next[0] = wqe.local_addr + length;
  pair.remote_next[0] = wqe.remote_va + length;
  sw[0].host.write(wqe.local_addr, write.data);
  sw[0].post_wqe(qp, wqe);
  write.case_index = case_index;
  write.qp = qp;
  write.old = old;
  write.wr_id = wqe.wr_id;
  write.length = length;
  write.remote_va = wqe.remote_va;
  reuse_writes[wqe.wr_id] = write;
  reuse_posted[qp]++;
  reuse_next_psn[qp] += 24'(length == 0 ? 1 : (length + mtu - 1) / mtu);
  return write;
endfunction

// With +move_sq=1 a's SQ moves to the other half of its slot at every new
// connection, so a flush that still reads the ring after the context write
// finds no WQE of its own there.
bit reuse_move_sq = plusarg_int("move_sq", 0) != 0;

// one side of a QP pair written and made ready from new starting PSNs
task automatic reuse_open(int qp, int side, bit [23:0] start_ab, bit [23:0] start_ba);
  qp_pair pair = pairs[qp];
  pair.qpc[side].tx_start_psn = side == 0 ? start_ab : start_ba;
  pair.qpc[side].rx_start_psn = side == 0 ? start_ba : start_ab;
  if (side == 0 && reuse_move_sq) pair.qpc[0].sq_base = pair.qpc[0].sq_base ^ 64'h8000;
  sw[side].write_qpc(qp, pair.qpc[side]);
  sw[side].qp_state(qp, QpStateReady);
endtask

function automatic int reuse_gap();
  return rng.below(3) == 0 ? 0 : int'(rng.between(1, 300));
endfunction

// the Write's bytes at b
function automatic bit reuse_placed(reuse_write write);
  bytes_t seen;
  sw[1].host.read(write.remote_va, write.length, seen);
  foreach (write.data[index]) if (seen[index] != write.data[index]) return 0;
  return 1;
endfunction

// keeps depth Writes open on each load QP until reuse_stop
task automatic reuse_load(int first_qp, int qps, int large_every, int large_length,
                          int depth_large, int depth_small);
  reuse_stop = 0;
  fork
    while (!reuse_stop) begin
      for (int qp = first_qp; qp < first_qp + qps; qp++) begin
        bit long_writes = large_every != 0 && (qp - first_qp) % large_every == 0;
        int depth = long_writes ? depth_large : depth_small;
        int posted = 0;
        reuse_take_cqes();
        while (reuse_posted[qp] - reuse_completed[qp] < depth) begin
          void'(reuse_post(-1, qp, long_writes ? large_length : int'(rng.below(65)), 0));
          posted++;
        end
        if (posted != 0) sw[0].ring_sq(qp);
      end
      u_top.wait_cycles(64);
    end
  join_none
endtask

// One case on QP qp of a: Writes the peer never answers, then error, reset,
// a context with new starting PSNs and ready, each after a gap of 0 to 300
// cycles (or, every other case, the reset's ready after EvtQpFlushed), then
// new Writes. The old Writes must each end with exactly one flush CQE and
// the new ones with exactly one success CQE and their bytes at b.
task automatic reuse_case(int index, int qp, bit congested, ref int close_cases);
  qp_pair pair = pairs[qp];
  bit [23:0] qpn_b = sw[1].qpn(qp);
  bit wait_flush = index % 2 == 1;
  int old_writes = congested ? int'(rng.between(2, 6)) : int'(rng.between(1, 4));
  int new_writes = int'(rng.between(1, 4));
  int gap_error = congested ? int'(rng.between(200, 4000)) :
      index % 3 == 0 ? int'(rng.below(300)) : index % 3 == 1 ? int'(rng.between(500, 1500)) : 3000;
  int gap_reset = reuse_gap();
  int gap_ready = reuse_gap();
  int gap_post = reuse_gap();
  int flushed_before;
  int errors_before;
  int missing = 0;
  int frames_between = 0;
  bit [23:0] old_first;
  bit [23:0] start_ab;
  bit [23:0] start_ba;
  bit [1:0] state;
  reuse_write old[$];
  reuse_write fresh[$];
  longint error_at;
  longint reset_at;
  longint flushed_at = -1;
  longint ready_from;
  longint ready_at;
  longint limit = congested ? 200_000 : 40_000;
  longint waited;

  reuse_read_events(0);
  reuse_read_events(1);
  flushed_before = reuse_flushed.exists(qp) ? reuse_flushed[qp] : 0;
  errors_before = reuse_errors.exists(qp) ? reuse_errors[qp] : 0;

  // b's side takes the next connection first
  start_ba = reuse_start_ba[qp] + 24'h800000;
  old_first = reuse_next_psn[qp];
  for (int write = 0; write < old_writes; write++)
    old.push_back(reuse_post(index, qp, int'(rng.between(1, congested ? 6000 : 4000)), 1));
  start_ab = reuse_next_psn[qp] + 24'h800000;
  reuse_filter.silence(qpn_b, old_first, int'(24'(reuse_next_psn[qp] - old_first)));
  sw[1].qp_state(qp, QpStateError);
  sw[1].qp_state(qp, QpStateReset);
  reuse_open(qp, 1, start_ab, start_ba);
  reuse_start_ba[qp] = start_ba;

  // old Writes, then error, reset and ready
  sw[0].ring_sq(qp);
  u_top.wait_cycles(gap_error);
  sw[0].qp_state(qp, QpStateError);
  error_at = u_top.cycle;
  if (gap_reset != 0) u_top.wait_cycles(gap_reset);
  sw[0].qp_state(qp, QpStateReset);
  reset_at = u_top.cycle;
  if (wait_flush) begin
    while ((reuse_flushed.exists(qp) ? reuse_flushed[qp] : 0) == flushed_before &&
           u_top.cycle - reset_at < limit)
      reuse_read_events(0);
    flushed_at = u_top.cycle;
    if (reuse_flushed[qp] == flushed_before)
      fail($sformatf("case %0d: no EvtQpFlushed for QP %0d within %0d cycles of its reset at cycle %0d",
                     index, qp, limit, reset_at));
  end
  if (gap_ready != 0) u_top.wait_cycles(gap_ready);
  ready_from = u_top.cycle;
  reuse_filter.set_mark(qpn_b, ready_from);
  reuse_next_psn[qp] = start_ab;
  reuse_open(qp, 0, start_ab, start_ba);
  ready_at = u_top.cycle;

  // the new connection's Writes
  if (gap_post != 0) u_top.wait_cycles(gap_post);
  for (int write = 0; write < new_writes; write++)
    fresh.push_back(reuse_post(index, qp, int'(rng.between(1, 4000)), 0));
  sw[0].ring_sq(qp);
  waited = u_top.cycle;
  forever begin
    reuse_take_cqes();
    missing = 0;
    foreach (old[write]) missing += old[write].cqes == 0;
    foreach (fresh[write]) missing += fresh[write].cqes == 0;
    if (missing == 0 || u_top.cycle - waited > limit) break;
    u_top.wait_cycles(32);
  end
  u_top.wait_cycles(1000);
  reuse_take_cqes();
  reuse_read_events(0);

  // what reached the ports
  if (reuse_filter.last_old[int'(qpn_b)] >= 0)
    frames_between = int'(reuse_filter.frames_at_last_old[int'(qpn_b)] -
                          reuse_filter.frames_at_mark[int'(qpn_b)]);
  if (reuse_filter.old_after_mark[int'(qpn_b)] != 0) close_cases++;
  $display("%s", $sformatf({"case %0d: QP %0d, %0d old and %0d new Writes, error at cycle %0d (%0d after the doorbell), ",
            "reset %0d later, %s, ready issued at %0d and answered at %0d, new Writes %0d later; ",
            "%0d old frames left a after the ready was issued, the last at cycle %0d with %0d data frames of a between"},
           index, qp, old_writes, new_writes, error_at, gap_error, reset_at - error_at,
           wait_flush ? $sformatf("EvtQpFlushed read at %0d, %0d after the error", flushed_at, flushed_at - error_at) :
                        $sformatf("no wait for EvtQpFlushed, %0d cycles gap", gap_ready),
           ready_from, ready_at, gap_post, reuse_filter.old_after_mark[int'(qpn_b)],
           reuse_filter.last_old[int'(qpn_b)], frames_between));

  foreach (old[write]) begin
    if (old[write].cqes == 0)
      fail($sformatf("case %0d: old Write %0d of QP %0d (%0d bytes) has no CQE %0d cycles after the new doorbell",
                     index, write, qp, old[write].length, u_top.cycle - waited));
    else if (old[write].status != StatusFlushed)
      fail($sformatf("case %0d: old Write %0d of QP %0d ended with status %02h at cycle %0d, expected flushed",
                     index, write, qp, old[write].status, old[write].cqe_cycle));
  end
  foreach (fresh[write]) begin
    if (fresh[write].cqes == 0)
      fail($sformatf("case %0d: new Write %0d of QP %0d (%0d bytes) has no CQE %0d cycles after its doorbell",
                     index, write, qp, fresh[write].length, u_top.cycle - waited));
    else if (fresh[write].status != StatusSuccess)
      fail($sformatf("case %0d: new Write %0d of QP %0d ended with status %02h at cycle %0d, ready answered at %0d",
                     index, write, qp, fresh[write].status, fresh[write].cqe_cycle, ready_at));
    else if (!reuse_placed(fresh[write]))
      fail($sformatf("case %0d: new Write %0d of QP %0d completed at cycle %0d without its bytes at b",
                     index, write, qp, fresh[write].cqe_cycle));
  end
  if (reuse_flushed[qp] - flushed_before != 1)
    fail($sformatf("case %0d: %0d EvtQpFlushed for QP %0d by cycle %0d, expected 1", index,
                   reuse_flushed[qp] - flushed_before, qp, u_top.cycle));
  if (reuse_errors[qp] - errors_before != 1 || reuse_error_info[qp][4:0] != 5'd0)
    fail($sformatf("case %0d: %0d EvtQpError for QP %0d by cycle %0d, last info %0d, expected one with info 0",
                   index, reuse_errors[qp] - errors_before, qp, u_top.cycle,
                   reuse_error_info[qp][4:0]));
  sw[0].read_qp_state(qp, state);
  if (state != QpStateReady)
    fail($sformatf("case %0d: a's QP %0d reads state %0d at cycle %0d, expected ready", index, qp,
                   state, u_top.cycle));
endtask

// Case A (congested 0): four QPs of a in turn, each case one connection
// ended and the next started, on an idle block.
// Case B (congested 1): the same while 32 load QPs keep Writes of 0 to 64
// bytes open, host reads of a take 2,500 cycles and a's MACs take a beat with
// probability 0.1 (+take_ppm). The short Writes need few buffer lines, so
// their commands fill the fetch and framer queues. With +large_every=N every
// Nth load QP sends 16 KB Writes instead, which hold most of the buffer
// lines. Every load Write must complete once too.
task automatic test_reuse_after_error(bit congested);
  int cases = int'(plusarg_int("cases", congested ? 12 : 32));
  int victims = 4;
  int load_first = 8;
  int load_qps = congested ? int'(plusarg_int("load_qps", 32)) : 0;
  int take_ppm = int'(plusarg_int("take_ppm", 100_000));
  int large_every = int'(plusarg_int("large_every", 0));
  int close_cases = 0;
  int load_wrong = 0;
  int default_latency = int'(u_top.u_host_mem_a.cfg.read_latency);
  define_profile(0, 8, 0, Planes);
  ready_sets_paths = 1;
  quick_setup();
  start();
  reuse_filter = new();
  u_top.u_fabric.model.filters.push_back(reuse_filter);

  // The peer never answers the connections that end, so the scoreboard,
  // which keys flows by QPN, is left out and CQEs are matched here. The load
  // QPs keep the default ACK timeout, because a burst of short packets can
  // fill b's receive queue and the dropped packets are left to their timers.
  for (int qp = 0; qp < victims; qp++) setup_pair(qp, 2'd0, 0, .ack_timeout(60_000));
  for (int qp = load_first; qp < load_first + load_qps; qp++) setup_pair(qp, 2'd0, 0);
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

  if (congested) begin
    u_top.u_host_mem_a.cfg.read_latency = 2500;
    for (int plane = 0; plane < Planes; plane++)
      u_top.u_fabric.model.sinks[DirAToB][plane].take_ppm = take_ppm;
    reuse_load(load_first, load_qps, large_every, 16 * 1024, 4, 32);
    u_top.wait_cycles(20_000);
  end

  for (int index = 0; index < cases; index++) reuse_case(index, index % victims, congested, close_cases);
  $display("cases with old frames leaving a after the ready was issued: %0d of %0d", close_cases,
           cases);

  // load drains at full speed
  if (congested) begin
    longint drain_from;
    reuse_stop = 1;
    u_top.wait_cycles(200);
    u_top.u_host_mem_a.cfg.read_latency = default_latency;
    for (int plane = 0; plane < Planes; plane++)
      u_top.u_fabric.model.sinks[DirAToB][plane].take_ppm = 1_000_000;
    drain_from = u_top.cycle;
    forever begin
      int open = 0;
      reuse_take_cqes();
      for (int qp = load_first; qp < load_first + load_qps; qp++)
        open += reuse_posted[qp] - reuse_completed[qp];
      if (open == 0) break;
      if (u_top.cycle - drain_from > 200_000) begin
        fail($sformatf("%0d load Writes without a CQE 200,000 cycles after the load stopped", open));
        break;
      end
      u_top.wait_cycles(64);
    end
    foreach (reuse_writes[wr_id]) begin
      reuse_write write = reuse_writes[wr_id];
      if (write.case_index >= 0 || write.cqes == 0) continue;
      if (write.status != StatusSuccess || !reuse_placed(write)) begin
        if (load_wrong++ == 0)
          fail($sformatf("load Write of QP %0d (%0d bytes) ended with status %02h at cycle %0d%s",
                         write.qp, write.length, write.status, write.cqe_cycle,
                         write.status == StatusSuccess ? " without its bytes at b" : ""));
      end
    end
    $display("load Writes posted %0d, wrong %0d", reuse_writes.size(), load_wrong);
  end
  u_top.wait_cycles(2000);
  reuse_take_cqes();
  reuse_read_events(0);
  finish();
endtask
