// path steering and lost SACK tests of top_tb, selected by +test=NAME

task automatic run_steer_test(string name, output bit found);
  found = 1;
  case (name)
    "ecn_even": test_ecn_even();
    "ecn_uniform_trim": test_ecn_uniform_trim();
    "sack_lost_rerun": test_sack_lost_rerun();
    "lost_block_report": test_lost_block_report();
    "all_skip": test_all_skip();
    default: found = 0;
  endcase
endtask

// SKIP paths of a QP from the path manager's statistics row (word 5)
task automatic read_skip_count(int side, int qp, output int skipped);
  bit [511:0] row;
  sw[side].table_read(UnitPath, TableStats, qp, row);
  skipped = int'(row[191:160]);
endtask

// Frames per path over a window, with the QPs' SKIP counts sampled every
// sample_cycles. Returns the acknowledged bytes per cycle.
task automatic steer_window(int qps, int window, int sample_cycles, ref longint base[int],
                            ref longint counts[int], output real rate, output int samples,
                            output int skip_samples, output int skip_most);
  longint start_bytes = acked_bytes();
  longint start_cycle = u_top.cycle;
  samples = 0;
  skip_samples = 0;
  skip_most = 0;
  path_counts(0, 0, base, counts);
  while (u_top.cycle - start_cycle < window) begin
    u_top.wait_cycles(sample_cycles);
    for (int qp = 0; qp < qps; qp++) begin
      int skipped;
      read_skip_count(0, qp, skipped);
      samples++;
      if (skipped != 0) skip_samples++;
      if (skipped > skip_most) skip_most = skipped;
    end
  end
  path_counts(0, 0, base, counts);
  rate = real'(acked_bytes() - start_bytes) / real'(u_top.cycle - start_cycle);
endtask

// the lowest and highest frame count of a window against the mean
function automatic void path_spread(int paths, ref longint counts[int], output real mean,
                                    output int low_path, output int high_path);
  mean = 0.0;
  low_path = 0;
  high_path = 0;
  for (int path = 0; path < paths; path++) begin
    mean += real'(counts[path]) / real'(paths);
    if (counts[path] < counts[low_path]) low_path = path;
    if (counts[path] > counts[high_path]) high_path = path;
  end
endfunction

function automatic string count_text(int paths, ref longint counts[int]);
  string text = "";
  for (int path = 0; path < paths; path++) text = {text, $sformatf(" %0d", counts[path])};
  return text;
endfunction

// Four QPs from a to b spray over eight paths on four planes, first without
// marks, then with every frame on every path marked CE at the same rate
// (20% by default, +ecn_ppm=N). Marks common to every path must not steer:
// every path keeps at least 0.7 of the mean share, the acknowledged rate
// stays within 0.9 of the unmarked window, and no sample finds more paths of
// a QP in SKIP than the profile's reset minimum of two GOOD paths per plane
// leaves to marks. The congestion profile holds the
// window at 64 KB, so the controller's own decrease does not move the rate
// and only the path choice can.
task automatic test_ecn_even();
  int qps = 4;
  int paths = 8;
  int window = int'(plusarg_int("window", 16_000));
  int ecn_ppm = int'(plusarg_int("ecn_ppm", 200_000));
  longint base[int];
  longint counts[int];
  real rate_clean;
  real rate_marked;
  real mean;
  int low_path;
  int high_path;
  int samples;
  int skip_samples;
  int skip_most;
  define_profile(0, paths, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  sw[0].write_cc_profile(0, .init_kb(16'd64), .min_kb(16'd64), .max_kb(16'd64));
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0);
  keep_busy(qps, 0, 16 * 1024, 5000, 4);

  steer_window(qps, window, 1000, base, counts, rate_clean, samples, skip_samples, skip_most);
  path_spread(paths, counts, mean, low_path, high_path);
  $display("unmarked: %.1f bytes per cycle, frames per path%s, SKIP in %0d of %0d samples",
           rate_clean, count_text(paths, counts), skip_samples, samples);
  if (mean == 0.0) fail("no frames in the unmarked window");

  u_top.u_fabric.model.default_cfg.ecn_ppm = ecn_ppm;
  u_top.wait_cycles(4000);
  steer_window(qps, window, 1000, base, counts, rate_marked, samples, skip_samples, skip_most);
  path_spread(paths, counts, mean, low_path, high_path);
  $display(
      "marked %0d ppm: %.1f bytes per cycle (%.3f of unmarked), frames per path%s, lowest %.3f and highest %.3f of the mean, SKIP in %0d of %0d samples, at most %0d paths of a QP",
      ecn_ppm, rate_marked, rate_clean == 0.0 ? 0.0 : rate_marked / rate_clean,
      count_text(paths, counts), mean == 0.0 ? 0.0 : real'(counts[low_path]) / mean,
      mean == 0.0 ? 0.0 : real'(counts[high_path]) / mean, skip_samples, samples, skip_most);
  if (mean == 0.0) fail("no frames in the marked window");
  else if (real'(counts[low_path]) < 0.7 * mean)
    fail($sformatf(
         "path %0d carries %0d frames against a mean of %.1f while every path is marked alike",
         low_path,
         counts[low_path],
         mean
         ));
  if (rate_marked < 0.9 * rate_clean)
    fail($sformatf(
         "rate %.1f bytes per cycle with even marks against %.1f unmarked", rate_marked, rate_clean
         ));
  if (skip_most > paths - 2 * Planes)
    fail($sformatf(
         "%0d of a QP's %0d paths in SKIP at once, while two per plane must stay GOOD",
         skip_most,
         paths
         ));

  u_top.u_fabric.model.default_cfg.ecn_ppm = 0;
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

// The lossy test's traffic and uniform loss (8 QPs over 64 paths, 1% drop,
// 5% trim on every path, jitter 600 cycles, reordering up to 256). Trims
// common to every path must not steer: every path keeps at least half of the
// mean share, measured over all QPs, and no sample finds more paths of a QP
// in SKIP than two GOOD paths per plane leave. Each path's share is printed.
task automatic test_ecn_uniform_trim();
  int qps = int'(plusarg_int("qps", 8));
  int paths = 64;
  int warmup = int'(plusarg_int("warmup", 5000));
  int window = int'(plusarg_int("window", 40_000));
  longint base[int];
  longint counts[int];
  real rate_clean;
  real rate_lossy;
  real mean;
  int low_path;
  int high_path;
  int samples;
  int skip_samples;
  int skip_most;
  int below = 0;
  define_profile(0, paths, 0, Planes);
  sb.model.keep_memory_map = 0;
  ready_sets_paths = 1;
  quick_setup();
  start();
  u_top.u_fabric.model.default_cfg.jitter = 600;
  u_top.u_fabric.model.reorder_limit = 256;
  for (int qp = 0; qp < qps; qp++)
    setup_pair(qp, 2'd0, 0, .packet_timeout(int'(plusarg_int("packet_timeout", 64))));
  keep_busy(qps, 0, 16 * 1024, warmup, int'(plusarg_int("depth", 16)));
  steer_window(qps, window, 4000, base, counts, rate_clean, samples, skip_samples, skip_most);
  $display("lossless: %.1f bytes per cycle, SKIP in %0d of %0d samples", rate_clean, skip_samples,
           samples);

  u_top.u_fabric.model.default_cfg.drop_ppm = 10_000;
  u_top.u_fabric.model.default_cfg.trim_ppm = 50_000;
  u_top.wait_cycles(warmup);
  steer_window(qps, window, 4000, base, counts, rate_lossy, samples, skip_samples, skip_most);
  path_spread(paths, counts, mean, low_path, high_path);
  $display("lossy: %.1f bytes per cycle (%.3f of lossless), SKIP in %0d of %0d samples, at most %0d paths of a QP",
           rate_lossy, rate_clean == 0.0 ? 0.0 : rate_lossy / rate_clean, skip_samples, samples,
           skip_most);
  $display("lossy: frames per path%s", count_text(paths, counts));
  $display("lossy: share of the mean, lowest %.3f (path %0d), highest %.3f (path %0d)",
           mean == 0.0 ? 0.0 : real'(counts[low_path]) / mean, low_path,
           mean == 0.0 ? 0.0 : real'(counts[high_path]) / mean, high_path);
  if (skip_most > paths - 2 * Planes)
    fail($sformatf(
         "%0d of a QP's %0d paths in SKIP at once, while two per plane must stay GOOD",
         skip_most,
         paths
         ));
  if (mean == 0.0) fail("no frames in the lossy window");
  else begin
    for (int path = 0; path < paths; path++) if (real'(counts[path]) < 0.5 * mean) below++;
    if (below != 0)
      fail($sformatf(
           "%0d paths below half the mean share of %.1f frames under uniform trims, path %0d carries %0d",
           below,
           mean,
           low_path,
           counts[low_path]
           ));
  end

  stop_busy = 1;
  u_top.wait_cycles(warmup);
  u_top.u_fabric.model.default_cfg.drop_ppm = 0;
  u_top.u_fabric.model.default_cfg.trim_ppm = 0;
  wait_done(1_000_000);
  finish();
endtask

// Loses one SACK of a flow once armed: the first whose bitmask reports at
// least min_bits PSNs above its cumulative ack, with above_block set in a
// bitmask that covers a block above the cumulative ack's block. Later SACKs
// of the flow are then counted until every PSN the lost one reported is
// reported again, by a bitmask bit or by the cumulative ack.
class lose_one_sack extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  lug_ref_flow flow;
  bit armed = 0;
  int min_bits = 1;
  bit above_block = 0;
  bit base_above = 0;
  bit done = 0;
  longint dropped_at = -1;
  string lost_text = "";
  bit unreported[longint];
  int reported = 0;
  int sacks_after = 0;
  int sacks_to_report = -1;

  function new(lug_ref_scoreboard sb, lug_ref_flow flow);
    this.sb = sb;
    this.flow = flow;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_sack sack;
    longint cum;
    longint base;
    if (!armed) return 0;
    if (direction != (flow.cfg.requester_instance == 0 ? DirBToA : DirAToB)) return 0;
    if (sb.codec.decode_header(frame, header) != FrameSack) return 0;
    if (header.dest_qpn != flow.cfg.requester_qpn) return 0;
    sack = sb.codec.decode_sack(frame, header);
    cum  = sb.model.sequence_of(flow, sack.cum_ack, flow.cum);
    base = sb.model.sequence_of(flow, sack.base, cum);
    if (!done) begin
      for (int bit_index = 0; bit_index < 64; bit_index++)
        if (sack.bitmap[bit_index] && base + bit_index >= cum) unreported[base+bit_index] = 1;
      if (unreported.num() < min_bits) begin
        unreported.delete();
        return 0;
      end
      if (above_block && sb.model.block_start(flow, base) <= sb.model.block_start(flow, cum)) begin
        unreported.delete();
        return 0;
      end
      reported = unreported.num();
      base_above = sb.model.block_start(flow, base) > sb.model.block_start(flow, cum);
      done = 1;
      dropped_at = frame.ingress_cycle;
      lost_text = sack.text();
      return 1;
    end
    if (unreported.num() == 0) return 0;
    sacks_after++;
    foreach (unreported[number])
      if (number < cum || (number >= base && number < base + 64 && sack.bitmap[number-base]))
        unreported.delete(number);
    if (unreported.num() == 0) sacks_to_report = sacks_after;
    return 0;
  endfunction
endclass

// Eight QPs from a to b keep sending 16 KB Writes over 64 paths with jitter
// of 600 cycles and reordering up to 256, so SACKs often report PSNs above
// the cumulative ack. After the warm-up the first SACK of QP 0 that reports
// such a PSN (at least +min_bits=N of them) is lost, with +above_block=1 one
// whose bitmask covers a block above the cumulative ack's block. The jitter
// stays within the interface's one-way fabric budget of 2 us, on which the
// timer defaults rest. The PSNs it reported must be reported again within 64 SACKs of the
// QP, the interface specification's bound while blocks stay pending, and no
// PSN that reached b may be sent again. The globals are at their reset values
// (tick 425 cycles, a SACK every 16 packets or 64 KB, coalescing timeout
// 3,000 cycles) and the QPs' timers at the context defaults (ACK timeout 16
// ticks, per-packet timeout 28 ticks).
task automatic test_sack_lost_rerun();
  int qps = int'(plusarg_int("qps", 8));
  int warmup = int'(plusarg_int("warmup", 8000));
  int sack_bound = int'(plusarg_int("sack_bound", 64));
  rtx_census census;
  lose_one_sack lose;
  longint armed_at;
  define_profile(0, 64, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  for (int side = 0; side < Sides; side++) sw[side].setup_globals(.sack_timeout(16'd3000));
  u_top.u_fabric.model.default_cfg.jitter = int'(plusarg_int("jitter", 600));
  u_top.u_fabric.model.reorder_limit = 256;
  for (int qp = 0; qp < qps; qp++)
    setup_pair(qp, 2'd0, 0, .ack_timeout(int'(plusarg_int("ack_timeout", 16))),
               .packet_timeout(int'(plusarg_int("packet_timeout", 28))));
  census = new(sb, DirAToB);
  lose = new(sb, pairs[0].flow[0]);
  lose.above_block = plusarg_int("above_block", 0) != 0;
  lose.min_bits = int'(plusarg_int("min_bits", 1));
  u_top.u_fabric.model.filters.push_back(census);
  u_top.u_fabric.model.filters.push_back(lose);
  keep_busy(qps, 0, 16 * 1024, warmup, 8);
  lose.armed = 1;
  armed_at = u_top.cycle;
  while (!lose.done && u_top.cycle - armed_at < 40_000) u_top.wait_cycles(64);
  u_top.wait_cycles(20_000);
  stop_busy = 1;
  wait_done(1_000_000);
  $display("lost %s at cycle %0d with %0d PSNs above its cumulative ack, bitmask %s the cumulative ack's block",
           lose.lost_text, lose.dropped_at, lose.reported, lose.base_above ? "above" : "in");
  $display("reported again after %0d SACKs of the QP (bound %0d), %0d PSNs never; %s",
           lose.sacks_to_report, sack_bound, lose.unreported.num(), census.summary());
  if (!lose.done) fail("no SACK of QP 0 to lose was seen");
  else if (lose.unreported.num() != 0) begin
    longint first;
    void'(lose.unreported.first(first));
    fail($sformatf(
         "%0d PSNs of the lost SACK never reported again, first %06h",
         lose.unreported.num(),
         psn_at(
             pairs[0].flow[0], first
         )
         ));
  end else if (lose.sacks_to_report > sack_bound)
    fail($sformatf(
         "the lost SACK's PSNs took %0d SACKs to be reported again, bound %0d",
         lose.sacks_to_report,
         sack_bound
         ));
  if (census.delivered != 0)
    fail($sformatf(
         "%0d retransmits of PSNs that had reached the responder, first %s",
         census.delivered,
         census.first_delivered
         ));
  finish();
endtask

// Loses the first SACK of a flow that reports every PSN of one block above
// its cumulative ack's block, where the block holds the flow's last posted
// PSN, so the lost SACK is the block's last report. Later SACKs are followed
// until every PSN that only the lost SACK reported is reported again, and
// the probes of the flow sent meanwhile are counted. The case is reached
// when a SACK leaves after such a probe and the PSNs are still unreported.
class lose_block_report extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  lug_ref_flow flow;
  longint block;
  bit done = 0;
  bit reached = 0;
  longint dropped_at = -1;
  longint first_probe = -1;
  longint reported_at = -1;
  string lost_text = "";
  bit unreported[longint];
  int lost_psns = 0;
  int probes = 0;
  int sacks_after = 0;
  int sacks_to_report = -1;

  function new(lug_ref_scoreboard sb, lug_ref_flow flow, longint block);
    this.sb = sb;
    this.flow = flow;
    this.block = block;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    lug_ref_header header = new();
    lug_ref_sack sack;
    longint cum;
    longint base;
    longint first = block * 64;
    longint last = first + 64 < flow.posted_end ? first + 64 : flow.posted_end;

    // probes of the flow while the lost PSNs are unreported
    if (direction == (flow.cfg.requester_instance == 0 ? DirAToB : DirBToA)) begin
      if (done && unreported.num() != 0 && frame.opcode() == OpProbe &&
          frame.dest_qp() == flow.cfg.responder_qpn) begin
        probes++;
        if (first_probe < 0) first_probe = frame.ingress_cycle;
      end
      return 0;
    end

    if (sb.codec.decode_header(frame, header) != FrameSack) return 0;
    if (header.dest_qpn != flow.cfg.requester_qpn) return 0;
    sack = sb.codec.decode_sack(frame, header);
    cum  = sb.model.sequence_of(flow, sack.cum_ack, flow.cum);
    base = sb.model.sequence_of(flow, sack.base, cum);

    // the block's complete report
    if (!done) begin
      if (flow.posted_end > first + 64 || flow.posted_end <= first) return 0;
      if (base != first || sb.model.block_start(flow, cum) >= first) return 0;
      for (longint number = first; number < last; number++)
        if (!sack.bitmap[number-base]) return 0;
      for (longint number = first; number < last; number++)
        if (!acked_at_requester(number)) unreported[number] = 1;
      if (unreported.num() == 0) return 0;
      lost_psns = unreported.num();
      done = 1;
      dropped_at = frame.ingress_cycle;
      lost_text = sack.text();
      return 1;
    end

    // later SACKs until the lost PSNs come again
    if (unreported.num() == 0) return 0;
    sacks_after++;
    foreach (unreported[number])
      if (number < cum || (number >= base && number < base + 64 && sack.bitmap[number-base]))
        unreported.delete(number);
    if (unreported.num() == 0) begin
      sacks_to_report = sacks_after;
      reported_at = frame.ingress_cycle;
    end else if (first_probe >= 0) reached = 1;
    return 0;
  endfunction

  function bit acked_at_requester(longint number);
    return number < flow.cum || flow.sacked.exists(number);
  endfunction
endclass

// Retransmits of a flow's PSNs that had already reached the responder, split
// into those of the requester's oldest unacknowledged PSN, which an ACK
// timeout sends again by the delivery protocol's rule, and all others.
class delivered_resends extends lug_tb_frame_filter;
  lug_ref_scoreboard sb;
  lug_ref_flow flow;
  longint oldest = 0;
  longint others = 0;
  longint first_other_cycle = -1;
  string first_other = "";

  function new(lug_ref_scoreboard sb, lug_ref_flow flow);
    this.sb = sb;
    this.flow = flow;
  endfunction

  virtual function bit drop(int direction, lug_tb_frame frame);
    longint number;
    if (direction != (flow.cfg.requester_instance == 0 ? DirAToB : DirBToA)) return 0;
    if (!frame.is_data() || !frame.rtx() || frame.dest_qp() != flow.cfg.responder_qpn) return 0;
    number = sb.model.sequence_of(flow, frame.psn(), flow.rsp_cum);
    if (number >= flow.rsp_cum && !flow.received.exists(number)) return 0;
    if (number == flow.cum) begin
      oldest++;
      return 0;
    end
    others++;
    if (first_other_cycle < 0) begin
      first_other_cycle = frame.ingress_cycle;
      first_other = $sformatf(
          "PSN %06h at cycle %0d, requester's cumulative ack %06h",
          frame.psn(),
          frame.ingress_cycle,
          sb.model.psn_of(
              flow, flow.cum
          )
      );
    end
    return 0;
  endfunction
endclass

// One Write of three blocks (192 packets of 1,024 bytes) from a to b over 64
// paths at the QP timer defaults, with PSN 16 lost on every transmission
// until +hold=N cycles (20,000) after its first loss, so the cumulative ack
// stays in block 0 while blocks 1 and 2 arrive. The last SACK that reports
// block 2 is lost, after which the QP is quiet: nothing is pending at b and
// only the ACK timer's probes bring SACKs, each reporting one block. The
// Write must complete with its data in place, the lost PSNs must be
// reported again within 64 SACKs of the QP (delivery protocol, SACKs), and a
// delivered PSN may be sent again only as the oldest unacknowledged PSN of
// an ACK timeout. Every other resend of a delivered PSN breaks the third
// timer rule of the interface chapter (Timer defaults), by which the probe's
// SACK arrives before any per-packet timer of a delivered packet expires.
// The SACK coalescing timeout is lowered to +sack_timeout=N cycles (1,000),
// which keeps the second and third rules. A timeout SACK may leave up to two
// timeouts after the change it reports, so at the reset 3,000 cycles the
// block's last report came after the first probe and no probe fell between
// it and the per-packet timers.
task automatic test_lost_block_report();
  int hold_cycles = int'(plusarg_int("hold", 20_000));
  int sack_timeout = int'(plusarg_int("sack_timeout", 1000));
  rtx_census census;
  delivered_resends resends;
  hold_psn hole = new();
  lose_block_report lose;
  lug_ref_flow flow;
  define_profile(0, 64, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 200;
  reset_timers = 1;
  start();
  for (int side = 0; side < Sides; side++) sw[side].write(RegGlbSackTimeout, 32'(sack_timeout));
  setup_pair(0, 2'd0, 0, .retry_limit(15), .init_window_kb(2048));
  flow = pairs[0].flow[0];
  census = new(sb, DirAToB);
  resends = new(sb, flow);
  lose = new(sb, flow, 2);
  hole.direction = DirAToB;
  hole.qpn = flow.cfg.responder_qpn;
  hole.psn = psn_at(flow, 16);
  u_top.u_fabric.model.filters.push_back(census);
  u_top.u_fabric.model.filters.push_back(resends);
  u_top.u_fabric.model.filters.push_back(hole);
  u_top.u_fabric.model.filters.push_back(lose);
  void'(post(0, 0, 192 * 1024, 0));
  sw[0].ring_sq(0);
  release_hole(hole, hold_cycles);
  wait_done(400_000);
  $display("hole at PSN %06h lost %0d times from cycle %0d to %0d", hole.psn, hole.dropped,
           hole.first_drop, hole.first_drop + hold_cycles);
  $display("lost %s at cycle %0d, %0d PSNs reported by it alone", lose.lost_text, lose.dropped_at,
           lose.lost_psns);
  $display("%0d probes sent before they were reported again, the first at cycle %0d",
           lose.probes, lose.first_probe);
  $display("reported again by SACK %0d after the loss at cycle %0d, %0d PSNs never", lose.sacks_to_report,
           lose.reported_at, lose.unreported.num());
  $display("delivered PSNs sent again: %0d as the oldest unacknowledged, %0d others%s%s; %s",
           resends.oldest, resends.others, resends.others != 0 ? ", first " : "",
           resends.first_other, census.summary());
  if (hole.dropped == 0) fail("the PSN to lose was never sent");
  if (!lose.done) fail("no complete report of block 2 above the cumulative ack's block was seen");
  else if (!lose.reached)
    fail("no SACK followed a probe while the lost PSNs were unreported, so the case was not reached");
  if (lose.done && lose.unreported.num() != 0) begin
    longint first;
    void'(lose.unreported.first(first));
    fail($sformatf(
         "%0d PSNs of the lost SACK never reported again, first %06h",
         lose.unreported.num(),
         psn_at(
             flow, first
         )
         ));
  end else if (lose.sacks_to_report > 64)
    fail($sformatf("the lost SACK's PSNs took %0d SACKs of the QP to be reported again, bound 64",
                   lose.sacks_to_report));
  if (resends.others != 0)
    fail($sformatf(
         "%0d delivered PSNs sent again other than by an ACK timeout, first %s",
         resends.others,
         resends.first_other
         ));
  if (flow.error) fail("the QP went to error");
  finish();
endtask

// Path manager totals of a side, words 5 (paths sent to SKIP by a report)
// and 6 (SKIP paths returned by the all-SKIP rule)
task automatic read_skip_totals(int side, output longint entered, output longint returned);
  bit [511:0] row;
  sw[side].table_read(UnitPath, TableStats, int'(lug_cfg_pkg::NumQp), row);
  entered  = longint'(row[191:160]);
  returned = longint'(row[223:192]);
endtask

task automatic write_path_row(int side, int qp, int path, bit [1:0] state, int score);
  bit [511:0] row = '0;
  row[3:0] = 4'(score);
  row[7:6] = state;
  sw[side].table_write(UnitPath, TablePathState, 64 * qp + path, row);
endtask

task automatic read_path_row(int side, int qp, int path, output bit [1:0] state, output int score);
  bit [511:0] row;
  sw[side].table_read(UnitPath, TablePathState, 64 * qp + path, row);
  state = row[7:6];
  score = int'(row[3:0]);
endtask

// One single-packet Write with paths 0 and 2 of QP 0 written SKIP at the
// scores given: the lower one must carry it and be GOOD with score 0 after,
// the other must stay SKIP, and the all-SKIP total must rise by one.
task automatic all_skip_pick(int score_0, int score_2);
  int expected = score_0 <= score_2 ? 0 : 2;
  int other = 2 - expected;
  longint base[int];
  longint counts[int];
  longint entered;
  longint returned_before;
  longint returned;
  bit [1:0] state;
  int score;
  write_path_row(0, 0, 0, PathSkip, score_0);
  write_path_row(0, 0, 2, PathSkip, score_2);
  read_skip_totals(0, entered, returned_before);
  path_counts(0, 0, base, counts);
  void'(post(0, 0, 1000, 0));
  sw[0].ring_sq(0);
  wait_done(100_000);
  path_counts(0, 0, base, counts);
  read_skip_totals(0, entered, returned);
  $display("SKIP scores %0d and %0d: frames on paths 0 to 2%s, all-SKIP returns %0d", score_0,
           score_2, count_text(3, counts), returned - returned_before);
  if (counts[expected] != 1 || counts[other] != 0)
    fail($sformatf(
         "with SKIP scores %0d and %0d the Write left on paths 0 to 2 as%s, expected path %0d",
         score_0,
         score_2,
         count_text(
             3, counts
         ),
         expected
         ));
  if (returned - returned_before != 1)
    fail($sformatf("all-SKIP total rose by %0d for one command", returned - returned_before));
  read_path_row(0, 0, expected, state, score);
  if (state != PathGood || score != 0)
    fail($sformatf("path %0d in state %0d with score %0d after it returned", expected, state, score));
  read_path_row(0, 0, other, state, score);
  if (state != PathSkip) fail($sformatf("path %0d in state %0d, expected SKIP", other, state));
endtask

// QP 0 from a to b over three paths, 0 and 2 on plane 0 and 1 on plane 1,
// with plane 1 down at both sides before any traffic. The path chapter
// scores only GOOD paths, and a path that is the only scored one never
// exceeds the mean, so marks alone never leave a QP without a GOOD path. Here
// path 1 stays GOOD and scored but unusable, so marks can send both usable
// paths to SKIP. The profile's settings make this take one mark: score limit
// 0, min_good 0, SKIP rotation count 15, the decay and the loss limit off.
// Every frame is marked CE for +window=N cycles (20,000), with up to 200
// cycles of jitter. The path manager's totals must show SKIP paths
// returned by the all-SKIP rule, and the QP must keep completing Writes
// throughout. Then, with marks off, paths 0 and 2 are written SKIP at two
// pairs of scores, and a single-packet Write must leave on the lower one.
task automatic test_all_skip();
  int window = int'(plusarg_int("window", 20_000));
  bit [511:0] settings = '0;
  longint entered_before;
  longint returned_before;
  longint entered;
  longint returned;
  longint acked_start;
  longint acked_half;
  longint acked_end;
  longint base[int];
  longint counts[int];
  longint wait_start;
  int samples = 0;
  int all_skip_samples = 0;
  define_profile(0, 3, 0, 2);
  u_top.u_fabric.model.default_cfg.jitter = 200;
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  settings[3:0] = 4'd0;
  settings[11:8] = 4'd15;
  settings[17:16] = 2'd0;
  settings[27:24] = 4'd0;
  settings[31:28] = 4'd0;
  for (int side = 0; side < Sides; side++)
    sw[side].table_write(UnitPath, TablePathProfile, 2048, settings);
  setup_pair(0, 2'd0, 0);

  // plane 1 down at both sides
  u_top.u_fabric.fail_plane(1, 1'b1, 1'b1);
  wait_start = u_top.cycle;
  while ((u_top.a_plane_up[1] || u_top.b_plane_up[1]) && u_top.cycle - wait_start < 1000)
    u_top.wait_cycles(1);
  if (u_top.a_plane_up[1] || u_top.b_plane_up[1]) fail("plane 1 still up 1,000 cycles after its link failed");
  u_top.wait_cycles(2000);

  // marked traffic
  read_skip_totals(0, entered_before, returned_before);
  path_counts(0, 0, base, counts);
  u_top.u_fabric.model.default_cfg.ecn_ppm = 1_000_000;
  acked_start = flow_acked(pairs[0].flow[0]);
  keep_busy(1, 0, 16 * 1024, 0, 4);
  for (int half = 0; half < 2; half++) begin
    for (int elapsed = 0; elapsed < window / 2; elapsed += 500) begin
      bit [511:0] row;
      u_top.wait_cycles(500);
      sw[0].table_read(UnitPath, TableStats, 0, row);
      samples++;
      if (row[159:128] == 32'd1 && row[191:160] == 32'd2) all_skip_samples++;
    end
    if (half == 0) acked_half = flow_acked(pairs[0].flow[0]);
  end
  acked_end = flow_acked(pairs[0].flow[0]);
  path_counts(0, 0, base, counts);
  read_skip_totals(0, entered, returned);
  $display("marked window: %0d paths sent to SKIP, %0d returned by the all-SKIP rule, frames on paths 0 to 2%s",
           entered - entered_before, returned - returned_before, count_text(3, counts));
  $display("marked window: bytes acknowledged %0d in the first half and %0d in the second, %0d of %0d samples with both usable paths in SKIP",
           acked_half - acked_start, acked_end - acked_half, all_skip_samples, samples);
  if (returned == returned_before)
    fail("no SKIP path was returned by the all-SKIP rule, so the state was not reached");
  if (entered - entered_before < 2) fail("marks sent fewer than two paths to SKIP");
  if (counts[1] != 0) fail($sformatf("%0d data frames on path 1 while plane 1 was down", counts[1]));
  if (acked_half == acked_start || acked_end == acked_half)
    fail("the QP stopped making progress while its paths were being marked");

  // marks off, every Write done, then the rule's choice by score
  u_top.u_fabric.model.default_cfg.ecn_ppm = 0;
  stop_busy = 1;
  wait_done(400_000);
  all_skip_pick(9, 5);
  all_skip_pick(3, 12);
  if (pairs[0].flow[0].error) fail("the QP went to error");
  finish();
endtask
