// top-level tests of top_tb, selected by +test=NAME

bit stop_busy = 0;

typedef enum int {
  ErrorCaseRkey,
  ErrorCaseOpcode,
  ErrorCasePayloadRead
} error_case_e;

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "random_writes": test_random_writes(0);
    "backpressure": test_random_writes(1);
    "reset_midtraffic": test_reset_midtraffic();
    "lossy": test_lossy();
    "trimmed_retransmit": test_trimmed_retransmit();
    "placement_error": test_placement_error();
    "plane_failover": test_plane_failover();
    "throughput": test_throughput(int'(plusarg_int("payload", 4096)));
    "nack_latency": test_nack_latency(int'(plusarg_int("mtu", 1024)));
    "mpr_shrink": test_mpr_shrink();
    "lost_last_sack": test_lost_last_sack();
    "dead_peer": test_dead_peer();
    "imm_stall": test_imm_stall();
    "plane_denied": test_plane_denied();
    "mpr_1024": test_mpr_1024();
    "rtx_pin_race": test_rtx_pin_race();
    "retry_limit_7": test_retry_limit_7();
    "remote_access": test_error_wqe(ErrorCaseRkey);
    "malformed_wqe": test_error_wqe(ErrorCaseOpcode);
    "payload_read_error": test_error_wqe(ErrorCasePayloadRead);
    "local_write_error": test_local_write_error();
    "plane_down": test_plane_down(int'(plusarg_int("plane", 0)));
    "mpr_grant": test_mpr_grant();
    "cq_overflow": test_cq_overflow();
    "resource_retry": test_resource_retry();
    "dscp_classes": test_dscp_classes();
    "ecn_paths": test_ecn_paths();
    "ecn_window": test_ecn_window();
    "path_blackhole": test_path_blackhole();
    "port_status_race": test_port_status_race();
    "endpoint_ops": test_endpoint_ops();
    "mass_error": test_mass_error();
    "event_queue": test_event_queue();
    "dead_peer_four": test_dead_peer_four();
    "reset_alone": test_reset_alone(int'(plusarg_int("side", 1)));
    "stress": test_stress();
    "cc_delay": test_cc_delay();
    "cc_pacing": test_cc_pacing();
    default: begin
      bit found;
      run_loss_test(name, found);
      if (!found) run_sack_race_test(name, found);
      if (!found) run_snap_race_test(name, found);
      if (!found) run_review_test(name, found);
      if (!found) run_cover_test(name, found);
      if (!found) run_vcov_test(name, found);
      if (!found) run_mixed_test(name, found);
      if (!found) run_recovery_test(name, found);
      if (!found) run_steer_test(name, found);
      if (!found) run_sack_latency_test(name, found);
      if (!found) run_port_state_test(name, found);
      if (!found) run_port_flow_test(name, found);
      if (!found) run_port_reuse_test(name, found);
      if (!found) run_port_reset_loop_test(name, found);
      if (!found) begin
        fail($sformatf("no test named %s", name));
        finish_test();
      end
    end
  endcase
endtask

// one QP, one path, one plane, one Write
task automatic test_smoke();
  lug_ref_msg msg;
  define_profile(1, 1, 0, 1);
  start();
  setup_pair(0, 2'd0, 1);
  msg = post(0, 0, 1000, 0);
  sw[0].ring_sq(0);
  wait_done(50_000);
  if (sb.counts.sacks_received == 0) fail("smoke: no SACK reached the requester");
  if (sb.cqes_checked != 1) fail($sformatf("smoke: %0d CQEs checked, expected 1", sb.cqes_checked));
  finish();
endtask

// several QPs both ways, Write and WriteIMM, unaligned, every MTU, reordering;
// with backpressure on every AXI channel and the AXI4-Lite when asked.
// With +control_jitter=N, frames off the profile's paths (SACKs, NACKs,
// probes and endpoint frames, whose entropy values lie outside it) get N
// cycles of jitter instead of 400. With +stale_reach=1 the run fails unless
// some SACK reached its requester behind a newer one of the same QP.
task automatic test_random_writes(bit backpressure);
  int qps = int'(plusarg_int("qps", 6));
  int messages = int'(plusarg_int("messages", 24));
  int control_jitter = int'(plusarg_int("control_jitter", 0));
  bit stale_reach = plusarg_int("stale_reach", 0) != 0;
  longint stale = 0;
  define_profile(0, 8, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 400;
  u_top.u_fabric.model.reorder_limit = 64;
  if (control_jitter != 0) begin
    lug_tb_path_cfg data_cfg = u_top.u_fabric.model.default_cfg.copy();
    for (int plane = 0; plane < Planes; plane++)
      for (int path = 0; path < paths_per_profile[0]; path++)
        u_top.u_fabric.model.set_path(BothDirections, plane, int'(profile_ev[0][path]), data_cfg);
    u_top.u_fabric.model.default_cfg.jitter = control_jitter;
  end
  if (backpressure) begin
    u_top.u_desc_mem_a.cfg.backpressure(600_000);
    u_top.u_desc_mem_b.cfg.backpressure(600_000);
    u_top.u_host_mem_a.cfg.backpressure(600_000);
    u_top.u_host_mem_b.cfg.backpressure(600_000);
    u_top.u_host_mem_a.cfg.read_jitter = 200;
    u_top.u_host_mem_b.cfg.read_jitter = 200;
    u_top.u_host_mem_a.cfg.write_jitter = 100;
    u_top.u_host_mem_b.cfg.write_jitter = 100;
    u_top.u_axil_a.max_delay = 12;
    u_top.u_axil_b.max_delay = 12;
  end
  start();
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'(qp % 3), 0, 1 + int'(rng.below(16)));
  for (int round = 0; round < messages; round++)
    for (int qp = 0; qp < qps; qp++)
      for (int side = 0; side < Sides; side++) begin
        int mtu = pairs[qp].qpc[side].mtu_bytes();
        void'(post(side, qp, random_length(mtu), rng.below(10) < 3, int'(rng.below(100))));
        if (rng.below(4) == 0 || round == messages - 1) sw[side].ring_sq(qp);
      end
  wait_done(2_000_000);
  u_top.wait_cycles(2000);
  check_statistics();

  // stale SACKs at the requesters' receive ports
  foreach (sb.model.flows[id]) stale += sb.model.flows[id].sacks_stale;
  $display("SACKs received behind a newer one of their QP: %0d", stale);
  if (stale_reach && stale == 0)
    fail("no SACK arrived behind a newer one, so the stale SACK case was not reached");
  finish();
endtask

// reset of both in mid-traffic, then of each instance alone
task automatic test_reset_midtraffic();
  define_profile(0, 8, 0, Planes);
  start();
  traffic_phase(4, 12, 0);
  u_top.wait_cycles(3000);
  reset_and_access(1, 1);
  drain_fabric();
  fork
    bring_up(0);
    bring_up(1);
  join
  traffic_phase(4, 12, 1);

  for (int alone = 0; alone < Sides; alone++) begin
    traffic_phase(4, 12, 0);
    u_top.wait_cycles(3000);
    reset_and_access(alone == 0, alone == 1);
    recover_survivor(1 - alone, 4);
    drain_fabric();
    bring_up(alone);
    traffic_phase(4, 12, 1);
  end
  finish();
endtask

task automatic traffic_phase(int qps, int messages, bit complete);
  if (pairs.num() == 0) for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'(qp % 3), 0);
  for (int round = 0; round < messages; round++)
    for (int qp = 0; qp < qps; qp++)
      for (int side = 0; side < Sides; side++)
        void'(post(side, qp, random_length(pairs[qp].qpc[side].mtu_bytes()), rng.below(4) == 0));
  for (int qp = 0; qp < qps; qp++) for (int side = 0; side < Sides; side++) sw[side].ring_sq(qp);
  if (complete) wait_done(1_000_000);
endtask

// Raises rst_ni of the chosen instances and offers an AXI4-Lite write and a
// read in the first cycle after the block leaves reset, which is taken here
// as the third rising edge after rst_ni rises.
task automatic reset_and_access(bit reset_a, bit reset_b);
  bit [31:0] value[Sides];
  polling = 0;
  checking = 0;
  sb.frames_checked = 0;
  @(posedge u_top.clk);
  if (reset_a) u_top.rst_a_n <= 1'b0;
  if (reset_b) u_top.rst_b_n <= 1'b0;
  repeat (8) @(posedge u_top.clk);
  if (reset_a) u_top.rst_a_n <= 1'b1;
  if (reset_b) u_top.rst_b_n <= 1'b1;
  sb.drop_flows();
  pairs.delete();
  for (int side = 0; side < Sides; side++) if (side == 0 ? reset_a : reset_b) sw[side].forget();
  u_top.u_axil_a.max_delay = 0;
  u_top.u_axil_b.max_delay = 0;
  @(posedge u_top.clk);
  fork
    if (reset_a) u_top.u_axil_a.write32(RegScratch, 32'h5a5a_0001);
    if (reset_a) u_top.u_axil_a.read32(RegId, value[0]);
    if (reset_b) u_top.u_axil_b.write32(RegScratch, 32'h5a5a_0002);
    if (reset_b) u_top.u_axil_b.read32(RegId, value[1]);
  join
  u_top.u_axil_a.max_delay = 3;
  u_top.u_axil_b.max_delay = 3;
  for (int side = 0; side < Sides; side++) begin
    bit [31:0] scratch;
    if (!(side == 0 ? reset_a : reset_b)) continue;
    if (value[side] != IdValue)
      fail($sformatf("read in the first cycle after reset returned %h", value[side]));
    sw[side].read(RegScratch, scratch);
    if (scratch != (32'h5a5a_0001 + side))
      fail($sformatf("write in the first cycle after reset left SCRATCH at %h", scratch));
  end
endtask

// the instance that was not reset: its QPs to error, flushed, then reset
task automatic recover_survivor(int side, int qps);
  for (int qp = 0; qp < qps; qp++) sw[side].qp_state(qp, QpStateError);
  u_top.wait_cycles(6000);
  polling = 1;
  u_top.wait_cycles(2000);
  polling = 0;
  for (int qp = 0; qp < qps; qp++) sw[side].qp_state(qp, QpStateReset);
endtask

task automatic drain_fabric();
  longint start = u_top.cycle;
  while (u_top.u_fabric.model.waiting_frames() != 0) begin
    if (u_top.cycle - start > 100_000) begin
      fail("fabric did not drain");
      return;
    end
    u_top.wait_cycles(64);
  end
  u_top.wait_cycles(500);
  checking = 1;
  sb.frames_checked = 1;
endtask

// 1% drop, 5% trim, reordering up to 256 over 64 paths: goodput in a window
// of sustained traffic against the same window without loss
task automatic test_lossy();
  int qps = int'(plusarg_int("qps", 8));
  // Goodput counts the bytes below the cumulative acks, and a drop holds its
  // QP's cumulative ack for the per-packet timeout, a SACK interval and a
  // round trip (about 16,600 cycles at the timer defaults). Each window
  // therefore starts twice that long after its phase begins, so it opens
  // and closes with the steady number of bytes held behind holes. The bytes
  // held at the two ends still differ by up to a few tens of KB, so the
  // window is long enough to keep that within about 2% of the count.
  int warmup = int'(plusarg_int("warmup", 34_000));
  int window = int'(plusarg_int("window", 80_000));
  real lossless;
  real lossy;
  longint retransmits;
  define_profile(0, 64, 0, Planes);
  sb.model.keep_memory_map = 0;
  ready_sets_paths = 1;
  // Every timer keeps its reset value, as in the throughput tests. The
  // per-packet timeout exceeds the ACK timeout, the SACK coalescing timeout
  // and the round trip here together, so a retransmission without loss is
  // an error.
  reset_timers = 1;
  quick_setup();
  start();
  u_top.u_fabric.model.default_cfg.jitter = 600;
  u_top.u_fabric.model.reorder_limit = 256;
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0);
  keep_busy(qps, 0, 16 * 1024, warmup, int'(plusarg_int("depth", 16)));
  retransmits = sb.counts.retransmits;
  perf_snapshot();
  goodput_window(window, lossless);
  perf_report();
  if (sb.counts.retransmits != retransmits)
    fail($sformatf("%0d retransmissions without loss", sb.counts.retransmits - retransmits));

  u_top.u_fabric.model.default_cfg.drop_ppm = 10_000;
  u_top.u_fabric.model.default_cfg.trim_ppm = 50_000;
  u_top.wait_cycles(warmup);
  perf_snapshot();
  goodput_window(window, lossy);
  perf_report();
  $display("seed %0d: goodput lossless %.1f bytes per cycle, lossy %.1f, ratio %.3f (target 0.90)",
           $get_initial_random_seed(), lossless, lossy, lossy / lossless);
  if (lossy < 0.9 * lossless) fail("lossy goodput below 90% of the lossless figure");

  // recovery of the losses still open, then the drain without new loss
  stop_busy = 1;
  u_top.wait_cycles(warmup);
  u_top.u_fabric.model.default_cfg.drop_ppm = 0;
  u_top.u_fabric.model.default_cfg.trim_ppm = 0;
  wait_done(1_000_000);
  finish();
endtask

// Payload bytes below the cumulative acks the requesters have received. Every
// message of these tests is a whole number of MTUs, so every packet is full.
function automatic longint acked_bytes();
  longint total = 0;
  foreach (sb.model.flows[id]) total += sb.model.flows[id].cum * sb.model.flows[id].cfg.mtu;
  return total;
endfunction

task automatic goodput_window(int window, output real rate);
  longint start_bytes = acked_bytes();
  longint start_cycle = u_top.cycle;
  u_top.wait_cycles(window);
  rate = real'(acked_bytes() - start_bytes) / real'(u_top.cycle - start_cycle);
endtask

// a trimmed first transmission and a trimmed retransmission of it
task automatic test_trimmed_retransmit();
  lug_tb_path_cfg trim_all = new();
  define_profile(0, 8, 0, Planes);
  start();
  setup_pair(0, 2'd0, 0);
  trim_all.trim_ppm = 1_000_000;
  for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirAToB, plane, AnyEntropy, trim_all);
  void'(post(0, 0, 1024, 0));
  sw[0].ring_sq(0);
  while (total_trimmed() < 2) u_top.wait_cycles(1);
  u_top.u_fabric.model.clear_paths();
  wait_done(200_000);
  if (sb.counts.nacks_sent[ReasonTrimmed] < 2) fail("fewer than two trimmed NACKs");
  if (sb.counts.retransmits < 2) fail("fewer than two retransmissions");
  finish();
endtask

function automatic longint total_trimmed();
  return u_top.u_fabric.model.total(DirAToB).trimmed;
endfunction

// SLVERR on one placement write: no success CQE for that message
task automatic test_placement_error();
  lug_ref_msg target;
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusRemoteOp);
  sb.strict_trim_answers = 0;
  setup_pair(0, 2'd0, 0);
  for (int index = 0; index < 12; index++) begin
    lug_ref_msg msg = post(0, 0, 3000, 0);
    if (index == 6) target = msg;
  end
  u_top.u_host_mem_b.add_error(1'b1, target.wqe.remote_va,
                               target.wqe.remote_va + target.wqe.length - 1, 1);
  sw[0].ring_sq(0);
  wait_done(400_000);
  if (!pairs[0].flow[0].error) fail("the placement error did not put the requester QP in error");
  if (!target.completed || target.status == StatusSuccess)
    fail("the message whose placement failed has no error or flush completion");
  finish(0);
endtask

// one plane blackholed: no QP errors, survivors back to 90% within 2,000
// cycles of the port status update
task automatic test_plane_failover();
  longint failed_at;
  longint update_at = -1;
  real rate_before[];
  real rate_after[];
  int lost = Planes - 1;
  define_profile(0, 32, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  sb.tracing = 1;
  for (int qp = 0; qp < 8; qp++) setup_pair(qp, 2'd1, 0);
  keep_busy(8, 0, 8192, 8000, int'(plusarg_int("depth", 16)));
  u_top.u_fabric.start_monitors();
  u_top.wait_cycles(4000);
  u_top.u_fabric.stop_monitors();
  rate_before = new[Planes];
  foreach (rate_before[plane])
    rate_before[plane] =
        u_top.u_fabric.model.sinks[DirAToB][plane].monitor.busy_fraction(u_top.cycle);

  failed_at = u_top.cycle;
  u_top.u_fabric.fail_plane(lost, 1'b1, 1'b1);
  while (update_at < 0 && u_top.cycle - failed_at < 50_000) begin
    foreach (sb.trace[index])
    if (sb.trace[index].kind == FrameEndpointRequest && sb.trace[index].transmit &&
        sb.trace[index].first_beat >= failed_at) begin
      update_at = sb.trace[index].first_beat;
      break;
    end
    u_top.wait_cycles(8);
  end
  if (update_at < 0) fail("no port status update after the plane failed");
  else begin
    while (u_top.cycle < update_at + 2000) u_top.wait_cycles(1);
    u_top.u_fabric.start_monitors();
    u_top.wait_cycles(4000);
    u_top.u_fabric.stop_monitors();
    rate_after = new[Planes];
    foreach (rate_after[plane]) begin
      rate_after[plane] =
          u_top.u_fabric.model.sinks[DirAToB][plane].monitor.busy_fraction(u_top.cycle);
      $display("plane %0d busy before %.3f after %.3f", plane, rate_before[plane],
               rate_after[plane]);
      if (plane != lost && rate_after[plane] < 0.9 * rate_before[plane])
        fail($sformatf(
             "plane %0d at %.3f of its rate 2,000 cycles after the update (target 0.90)",
             plane,
             rate_after[plane] / rate_before[plane]
             ));
    end
  end
  stop_busy = 1;
  wait_done(1_000_000);
  finish();
endtask

// Tests with many QPs and paths give the control slave no idle cycles, so
// the setup through it stays short.
function automatic void quick_setup();
  u_top.u_axil_a.max_delay = 0;
  u_top.u_axil_b.max_delay = 0;
endfunction

// keeps depth messages open on every QP of a side until stop_busy
task automatic keep_busy(int qps, int side, int length, longint warmup, int depth);
  stop_busy = 0;
  fork
    begin
      while (!stop_busy) begin
        for (int qp = 0; qp < qps; qp++) begin
          int posted = 0;
          while (open_messages(
              side, qp
          ) < depth) begin
            void'(post(side, qp, length, 0));
            posted++;
          end
          if (posted != 0) sw[side].ring_sq(qp);
        end
        u_top.wait_cycles(64);
      end
    end
  join_none
  u_top.wait_cycles(int'(warmup));
endtask

// 64 QPs each way, each spraying over 64 entropy values on every plane, no
// loss, host memory at 1.2 us: every transmit MAC busy within 3% of its rate,
// control frames within 3% of the wire, no drop inside either instance
task automatic test_throughput(int payload);
  int qps = int'(plusarg_int("qps", 64));
  bit [1:0] mtu = payload == 4096 ? 2'd2 : 2'd0;
  int length = payload == 256 ? 256 : 4 * payload;
  // Keep 32 KB posted on every QP at 4,096 and 1,024 bytes. The 64 QPs then
  // hold about 17,000 cycles of the wire each way, well above the up to
  // 4,000 cycles from a message's last packet to its CQE (the 3,000-cycle
  // SACK timeout, the host write and the round trip).
  int depth = int'(plusarg_int("depth", payload == 256 ? 32 : 32 * 1024 / length));
  int fabric_delay = int'(plusarg_int("fabric_delay", 200));
  // fewest messages each way that must be sent but not yet placed through at
  // once, 0 for no such check
  int reach_messages = int'(plusarg_int("reach_messages", 0));
  int window = int'(plusarg_int("window", 40_000));
  int sample_cycles = 250;
  int peak_open[2] = '{0, 0};
  real worst = 1.0;
  real worst_control = 0.0;
  define_profile(0, 64, 0, Planes);
  sb.model.keep_memory_map = 0;
  ready_sets_paths = 1;
  // the reset SACK coalescing and the QP timer defaults, as in the lossy test
  reset_timers = 1;
  quick_setup();
  u_top.u_host_mem_a.cfg.read_latency = 510;
  u_top.u_host_mem_b.cfg.read_latency = 510;
  // write response latencies, after the last W beat
  u_top.u_desc_mem_a.cfg.write_latency = int'(plusarg_int("desc_write_latency", 20));
  u_top.u_desc_mem_b.cfg.write_latency = int'(plusarg_int("desc_write_latency", 20));
  u_top.u_host_mem_a.cfg.write_latency = int'(plusarg_int("host_write_latency", 20));
  u_top.u_host_mem_b.cfg.write_latency = int'(plusarg_int("host_write_latency", 20));
  u_top.u_fabric.model.default_cfg.delay = fabric_delay;
  start();
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, mtu, 0);
  fork
    keep_busy(qps, 0, length, 0, depth);
    keep_busy(qps, 1, length, 0, depth);
  join
  u_top.wait_cycles(int'(plusarg_int("warmup", 10_000)));
  u_top.u_fabric.start_monitors();
  perf_snapshot();
  for (int waited = 0; waited < window;) begin
    int step = window - waited < sample_cycles ? window - waited : sample_cycles;
    u_top.wait_cycles(step);
    waited += step;
    for (int side = 0; side < Sides; side++)
      if (messages_sent_unplaced(side) > peak_open[side])
        peak_open[side] = messages_sent_unplaced(side);
  end
  u_top.u_fabric.stop_monitors();
  perf_report();
  $display("fabric delay %0d cycles each way; most messages sent but not yet placed through: a>b %0d, b>a %0d",
           fabric_delay, peak_open[0], peak_open[1]);
  for (int side = 0; side < Sides; side++)
    if (peak_open[side] < reach_messages)
      fail($sformatf("at most %0d messages of side %0d in flight, fewer than the %0d to reach",
                     peak_open[side], side, reach_messages));
  for (int direction = 0; direction < 2; direction++) begin
    string name = direction == DirAToB ? "a>b" : "b>a";
    real busy = 0.0;
    real data = 0.0;
    for (int plane = 0; plane < Planes; plane++) begin
      lug_tb_busy_monitor monitor = u_top.u_fabric.model.sinks[direction][plane].monitor;
      real plane_busy = monitor.busy_fraction(u_top.cycle);
      real plane_data = monitor.data_share(u_top.cycle);
      $display("payload %0d %s plane %0d busy %.4f data share %.4f control share %.4f", payload,
               name, plane, plane_busy, plane_data, plane_busy - plane_data);
      busy += plane_busy / Planes;
      data += plane_data / Planes;
    end
    $display(
        "payload %0d %s aggregate busy %.4f data share %.4f control share %.4f (target busy 0.97, control 0.03)",
        payload, name, busy, data, busy - data);
    if (busy < worst) worst = busy;
    if (busy - data > worst_control) worst_control = busy - data;
  end
  if (worst < 0.97) fail($sformatf("aggregate plane rate %.4f, below the 97%% target", worst));
  if (worst_control > 0.03)
    fail($sformatf("control frames take %.4f of the wire, above the 3%% budget", worst_control));

  stop_busy = 1;
  u_top.wait_cycles(5000);
  // The messages still open complete under the coalescing timeout, so the
  // test waits for them and their CQEs before the final check.
  for (int waited = 0; waited < 100_000 && messages_open(); waited += 64) u_top.wait_cycles(64);
  for (int side = 0; side < Sides; side++) check_internal_drops(side);
  finish(0);
endtask

// Messages of one side whose first packet has left but whose placed-through
// PSN has not reached the requester. Each of them holds a message table entry.
function automatic int messages_sent_unplaced(int side);
  int count = 0;
  foreach (sb.model.flows[id]) begin
    lug_ref_flow flow = sb.model.flows[id];
    if (flow.cfg.requester_instance != side) continue;
    for (int index = flow.oldest_open; index < flow.msgs.size(); index++) begin
      if (flow.msgs[index].first >= flow.next_new) break;
      count++;
    end
  end
  return count;
endfunction

function automatic bit messages_open();
  foreach (sb.model.flows[id]) begin
    lug_ref_flow flow = sb.model.flows[id];
    if (flow.oldest_open != flow.msgs.size() || flow.requester_cqes.size() != 0 ||
        flow.responder_cqes.size() != 0)
      return 1;
  end
  return 0;
endfunction

// idle plane, one packet filling the MTU, memory at 1.2 us: NACK first beat
// at the receive port to the retransmit's first beat at the transmit port
task automatic test_nack_latency(int mtu_bytes);
  lug_tb_path_cfg trim_all = new();
  longint nack_at = -1;
  longint retransmit_at = -1;
  bit [1:0] mtu = mtu_bytes == 4096 ? 2'd2 : mtu_bytes == 2048 ? 2'd1 : 2'd0;
  if (mtu_bytes != 1024 << mtu) fail($sformatf("MTU of %0d bytes", mtu_bytes));
  define_profile(1, 1, 0, 1);
  start();
  sb.tracing = 1;
  setup_pair(0, mtu, 1);
  trim_all.trim_ppm = 1_000_000;
  u_top.u_fabric.model.set_path(DirAToB, 0, AnyEntropy, trim_all);
  void'(post(0, 0, mtu_bytes, 0));
  sw[0].ring_sq(0);
  while (total_trimmed() < 1) u_top.wait_cycles(1);
  u_top.u_fabric.model.clear_paths();
  wait_done(200_000);
  foreach (sb.trace[index]) begin
    lug_ref_trace_entry entry = sb.trace[index];
    if (nack_at < 0 && entry.kind == FrameNack && !entry.transmit && entry.side == 0)
      nack_at = entry.first_beat;
    if (nack_at >= 0 && retransmit_at < 0 && entry.kind == FrameData && entry.transmit &&
        entry.side == 0 && entry.rtx)
      retransmit_at = entry.first_beat;
  end
  if (nack_at < 0 || retransmit_at < 0) fail("no NACK and retransmit pair seen");
  else begin
    $display("NACK to retransmit, %0d planes, MTU %0d: %0d cycles (target 64)", Planes, mtu_bytes,
             retransmit_at - nack_at);
    if (retransmit_at - nack_at > 64) fail("NACK to retransmit latency above 64 cycles");
  end
  finish();
endtask

// The idle sweep lowers the MPR while a burst is still in the fabric, and two
// packets of the burst are lost, so their retransmissions go out between the
// new and the old edge.
task automatic test_mpr_shrink();
  lug_tb_path_cfg slow = new();
  drop_first_send lost[2];
  lug_ref_flow flow;
  define_profile(0, 8, 0, Planes);
  start();
  // the sweep finds the QP idle 48 ticks after it is ready, while more than
  // 64 PSNs are on their way and the first has not yet arrived
  for (int side = 0; side < Sides; side++) sw[side].set_mpr(8'd16, 16'd48);
  slow.delay  = 6000;
  slow.jitter = 200;
  for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirAToB, plane, AnyEntropy, slow);
  setup_pair(0, 2'd0, 0, .init_window_kb(2048));
  flow = pairs[0].flow[0];
  foreach (lost[index]) begin
    lost[index] = new();
    lost[index].direction = DirAToB;
    lost[index].qpn = flow.cfg.responder_qpn;
    lost[index].psn = 24'h100 + 24'(index);
    u_top.u_fabric.model.filters.push_back(lost[index]);
  end
  for (int index = 0; index < 2; index++) void'(post(0, 0, 256 * 1024, 0));
  sw[0].ring_sq(0);
  wait_done(400_000);
  $display(
      "MPR shrinks %0d (%0d with PSNs past the new edge in flight), grants %0d, retransmits %0d",
      flow.mpr_shrinks, flow.shrinks_past_edge, flow.mpr_grants, flow.retransmits_seen);
  if (flow.shrinks_past_edge == 0) fail("no MPR shrink with PSNs past the new edge in flight");
  if (!lost[0].done || !lost[1].done) fail("the packets to lose were never sent");
  if (flow.retransmits_seen == 0) fail("no retransmission after the shrink");
  finish();
endtask

// The SACK that carries the final move of the placed-through PSN is lost
// after the cumulative ack has covered every PSN, so only the ACK timer and
// its probe can complete the Write.
task automatic test_lost_last_sack();
  drop_direction blackout = new();
  lug_ref_flow flow;
  longint probes;
  define_profile(1, 1, 0, 1);
  start();
  blackout.direction = DirBToA;
  u_top.u_fabric.model.filters.push_back(blackout);
  u_top.u_host_mem_b.cfg.write_latency = 3000;
  setup_pair(0, 2'd0, 1);
  flow = pairs[0].flow[0];
  void'(post(0, 0, 4096, 0));
  sw[0].ring_sq(0);
  while (flow.cum < flow.posted_end && u_top.cycle < 100_000) u_top.wait_cycles(1);
  if (flow.placed >= flow.posted_end)
    fail("the placed-through PSN arrived with the cumulative ack, so no SACK can be lost");
  blackout.active = 1;
  probes = sb.counts.probes;
  u_top.wait_cycles(6000);
  blackout.active = 0;
  $display("b to a frames lost %0d, placed-through %06h of %06h when the loss ended",
           blackout.dropped, sb.model.psn_of(flow, flow.placed), sb.model.psn_of(flow,
                                                                                 flow.posted_end));
  if (blackout.dropped == 0) fail("no SACK was lost");
  wait_done(200_000);
  if (sb.counts.probes == probes) fail("the Write completed without a reliability probe");
  finish();
endtask

// Every frame between the two instances is lost: the requester QP must reach
// error by its retry limit even though no retransmit can reach the peer.
task automatic test_dead_peer();
  lug_ref_flow flow;
  bit [1:0] state;
  bit [31:0] count;
  int qp_errors = 0;
  int flushed = 0;
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusRetry);
  setup_pair(0, 2'd0, 0, .retry_limit(3), .ack_timeout(8));
  flow = pairs[0].flow[0];
  for (int index = 0; index < 4; index++) void'(post(0, 0, 8192, 0));
  sw[0].ring_sq(0);
  while (sb.counts.data_sent < 2) u_top.wait_cycles(1);
  u_top.u_fabric.model.default_cfg.drop_ppm = 1_000_000;
  wait_done(200_000);
  if (!flow.error) fail("the requester QP did not go to error");
  else if (flow.error_status != StatusRetry)
    fail($sformatf(
         "the QP went to error with status %02h, expected %02h", flow.error_status, StatusRetry));
  sw[0].read_qp_state(0, state);
  if (state != QpStateError) fail($sformatf("QP_STATE reads %0d, expected error", state));
  // the flushed event follows the last flushed CQE by a few hundred cycles at most
  for (int waited = 0; flushed == 0 && waited <= 2000; waited += 50) begin
    if (waited != 0) u_top.wait_cycles(50);
    sw[0].read(RegEvtCount, count);
    for (int index = 0; index < int'(count); index++) begin
      lug_ref_event entry;
      sw[0].read_event(entry);
      if (entry.index == 0 && entry.code == 4'h1) qp_errors++;
      if (entry.index == 0 && entry.code == 4'h2) flushed++;
    end
  end
  if (qp_errors != 1 || flushed != 1)
    fail($sformatf(
         "events for QP 0: %0d QP errors and %0d QP flushed, expected one each", qp_errors, flushed
         ));
  u_top.u_fabric.model.default_cfg.drop_ppm = 0;
  finish();
endtask

// Instance b answers its CQE writes only after 4,000 cycles, longer than a
// round trip, while a QP with two WriteIMM records sends WriteIMM after
// WriteIMM.
task automatic test_imm_stall();
  define_profile(0, 8, 0, Planes);
  start();
  u_top.u_desc_mem_b.cfg.write_latency = 4000;
  setup_pair(0, 2'd0, 0, .imm_log2(1));
  for (int index = 0; index < 16; index++) void'(post(0, 0, int'(rng.between(1, 3000)), 1));
  sw[0].ring_sq(0);
  wait_done(400_000);
  finish();
endtask

// Every path of plane 0 is denied in mid-message, then every path of the QP,
// then all return to GOOD. Frames already committed may still leave on a
// denied path for a grace period before the scoreboard forbids the path.
task automatic test_plane_denied();
  int grace = 3000;
  lug_ref_flow flow;
  longint sent;
  define_profile(0, 8, 0, Planes);
  start();
  setup_pair(0, 2'd0, 0);
  flow = pairs[0].flow[0];
  for (int index = 0; index < 8; index++) void'(post(0, 0, 32 * 1024, 0));
  sw[0].ring_sq(0);
  while (sb.counts.data_sent < 40) u_top.wait_cycles(1);

  set_paths(flow, 0, PathDenied, 1, grace);
  sent = sb.counts.data_sent;
  u_top.wait_cycles(2000);
  if (sb.counts.data_sent == sent) fail("no data on the other planes with plane 0 denied");

  set_paths(flow, 0, PathDenied, 0, grace);
  sent = sb.counts.data_sent;
  u_top.wait_cycles(3000);
  if (sb.counts.data_sent != sent) fail("data sent with every path denied");

  set_paths(flow, 0, PathGood, 0, 0);
  wait_done(400_000);
  finish();
endtask

// Writes the state of the QP's paths, of plane 0 only or of all, and tells
// the scoreboard after the grace period.
task automatic set_paths(lug_ref_flow flow, int qp, bit [1:0] state, bit plane_zero_only,
                         int grace);
  int profile = 0;
  for (int path = 0; path < paths_per_profile[profile]; path++)
    if (!plane_zero_only || profile_plane[profile][path] == 0)
      sw[flow.cfg.requester_instance].write_path_state(qp, path, state);
  u_top.wait_cycles(grace);
  for (int path = 0; path < paths_per_profile[profile]; path++)
    if (!plane_zero_only || profile_plane[profile][path] == 0)
      sb.add_path(flow, profile_plane[profile][path], profile_ev[profile][path], state);
endtask

// MPR 1,024 with the cumulative ack held at an unaligned PSN by one lost
// packet: the requester may fill its window up to the start of the ack's
// block plus 1,024, never up to the ack plus 1,024.
task automatic test_mpr_1024();
  drop_first_send lost = new();
  lug_ref_flow flow;
  bit reached = 0;
  define_profile(0, 8, 0, Planes);
  start();
  for (int side = 0; side < Sides; side++) sw[side].set_mpr(8'd16, 16'd0);
  setup_pair(0, 2'd0, 0, .ack_timeout(192), .init_window_kb(4096));
  flow = pairs[0].flow[0];
  lost.direction = DirAToB;
  lost.qpn = flow.cfg.responder_qpn;
  lost.psn = 24'h25;
  u_top.u_fabric.model.filters.push_back(lost);
  for (int index = 0; index < 17; index++) void'(post(0, 0, 64 * 1024, 0));
  sw[0].ring_sq(0);
  while (!all_done() && u_top.cycle < 400_000) begin
    if (flow.mpr == 16 && flow.cum % 64 != 0 && flow.next_new >= flow.edge_seq) reached = 1;
    u_top.wait_cycles(4);
  end
  wait_done(400_000);
  $display("window filled to the edge %0s with an unaligned cumulative ack",
           reached ? "once" : "never");
  if (!reached) fail("the requester never reached the edge while the cumulative ack was unaligned");
  finish();
endtask

// Retransmits found by the per-packet timer race the SACKs of their packets:
// the b to a delay is swept in steps across the timer deadline, so SACKs
// arrive shortly before and shortly after the timer fires, and some arrive
// after the retransmit was queued. Sustained traffic without the added delay
// must then wrap the payload ring many times at a goodput above the floor,
// and every slice of it must move payload.
task automatic test_rtx_pin_race();
  int qps = int'(plusarg_int("qps", 8));
  int step_cycles = int'(plusarg_int("step", 1000));
  int window = int'(plusarg_int("window", 20_000));
  int slices = 10;
  // Without loss, top_random_writes (seed 3, small build) carries 663,721
  // payload bytes both ways in the 8,078 cycles from its first data frame to
  // its last, 41 bytes per cycle per direction. The floor is half of that,
  // low enough for this traffic to pass with room to spare and high enough to
  // catch a ring that stops for most of the window.
  real goodput_floor = 20.5;
  longint retransmits;
  longint duplicates = 0;
  int qps_raced = 0;
  longint sent_bytes;
  real rate;
  real laps;
  lug_tb_path_cfg late = new();
  define_profile(0, 8, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();

  // The timer fires 48 ticks (3,072 cycles) after a send, above the round
  // trip of the sustained phase with 128 KB in flight, so only the added
  // delay makes it fire.
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0, .packet_timeout(48));
  keep_busy(qps, 0, 8 * 1024, 3000, 2);

  // race phase
  retransmits = sb.counts.retransmits;
  for (int delay = 400; delay <= 2400; delay += 50) begin
    late.delay  = delay;
    late.jitter = 200;
    for (int plane = 0; plane < Planes; plane++)
    u_top.u_fabric.model.set_path(DirBToA, plane, AnyEntropy, late);
    u_top.wait_cycles(step_cycles);
  end
  u_top.u_fabric.model.clear_paths();
  foreach (sb.model.flows[id]) begin
    duplicates += sb.model.flows[id].duplicates;
    if (sb.model.flows[id].duplicates != 0) qps_raced++;
  end
  $display("race phase: %0d retransmits, %0d duplicate arrivals at the responder on %0d QPs",
           sb.counts.retransmits - retransmits, duplicates, qps_raced);
  if (duplicates < 100 || qps_raced < qps / 2)
    fail($sformatf(
         "only %0d retransmits on %0d QPs arrived after their packet, too few races",
         duplicates,
         qps_raced
         ));

  // sustained phase
  u_top.wait_cycles(5000);
  sent_bytes = sb.counts.payload_bytes_sent;
  retransmits = sb.counts.retransmits;
  rate = 0.0;
  for (int slice = 0; slice < slices; slice++) begin
    real slice_rate;
    goodput_window(window / slices, slice_rate);
    if (slice_rate == 0.0) fail($sformatf("no payload acknowledged in slice %0d", slice));
    rate += slice_rate / slices;
  end
  laps = real'(sb.counts.payload_bytes_sent - sent_bytes) / real'(lug_cfg_pkg::PbufBytes);
  $display("sustained goodput %.1f bytes per cycle (floor %.1f), %0d retransmits, ring laps %.1f",
           rate, goodput_floor, sb.counts.retransmits - retransmits, laps);
  if (rate < goodput_floor) fail("sustained goodput below the floor");
  if (laps < 10.0) fail("the payload ring wrapped fewer than 10 times");

  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

// The dead peer with the largest retry limit: every attempt count up to 7 is
// sent before the QP goes to error.
task automatic test_retry_limit_7();
  lug_ref_flow flow;
  bit [1:0] state;
  bit [31:0] count;
  int qp_errors = 0;
  bit [15:0] attempts = '0;
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusRetry);
  setup_pair(0, 2'd0, 0, .retry_limit(7), .ack_timeout(8));
  flow = pairs[0].flow[0];
  for (int index = 0; index < 2; index++) void'(post(0, 0, 4096, 0));
  sw[0].ring_sq(0);
  while (sb.counts.data_sent < 2) u_top.wait_cycles(1);
  u_top.u_fabric.model.default_cfg.drop_ppm = 1_000_000;
  wait_done(300_000);
  foreach (flow.attempts_seen[number]) attempts |= flow.attempts_seen[number];
  $display("attempt counts sent %b", attempts);
  if (attempts[7:1] != 7'h7f) fail("not every attempt count from 1 to 7 was sent");
  if (attempts[15:8] != 0) fail("an attempt count above the retry limit was sent");
  if (!flow.error) fail("the requester QP did not go to error");
  else if (flow.error_status != StatusRetry)
    fail($sformatf(
         "the QP went to error with status %02h, expected %02h", flow.error_status, StatusRetry));
  sw[0].read_qp_state(0, state);
  if (state != QpStateError) fail($sformatf("QP_STATE reads %0d, expected error", state));
  sw[0].read(RegEvtCount, count);
  for (int index = 0; index < int'(count); index++) begin
    lug_ref_event entry;
    sw[0].read_event(entry);
    if (entry.index == 0 && entry.code == 4'h1) qp_errors++;
  end
  if (qp_errors != 1) fail($sformatf("%0d QP error events for QP 0, expected one", qp_errors));
  u_top.u_fabric.model.default_cfg.drop_ppm = 0;
  finish();
endtask

// a Write from a to b on QP 0 with one field spoiled as the case asks
function automatic lug_ref_msg post_spoiled(int length, error_case_e error_case);
  qp_pair pair = pairs[0];
  lug_ref_wqe wqe = new();
  bytes_t data = new[length];
  foreach (data[index]) data[index] = 8'(rng.next());
  wqe.opcode = error_case == ErrorCaseOpcode ? 8'h03 : WqeOpWrite;
  wqe.wr_id = rng.next();
  wqe.local_addr = pair.local_next[0];
  wqe.length = length;
  wqe.remote_va = pair.remote_next[0];
  wqe.rkey = window_rkey(1, 0) ^ (error_case == ErrorCaseRkey ? 32'h0000_8000 : 32'h0);
  pair.local_next[0] = wqe.local_addr + length;
  pair.remote_next[0] = wqe.remote_va + length;
  sw[0].host.write(wqe.local_addr, data);
  sw[0].post_wqe(0, wqe);
  if (error_case == ErrorCasePayloadRead)
    u_top.u_host_mem_a.add_error(1'b0, wqe.local_addr, wqe.local_addr + length - 1, 1);
  return sb.model.post(pair.flow[0], wqe, data);
endfunction

// Two Writes complete, then a spoiled WQE and two more are posted: the spoiled
// one must complete with the error status of its case, the two after it
// flushed, and the QP must be in error with one QP error event.
task automatic test_error_wqe(error_case_e error_case);
  bit [7:0] status;
  lug_ref_msg target;
  lug_ref_msg later[2];
  lug_ref_flow flow;
  bit [1:0] state;
  bit [31:0] count;
  int qp_errors = 0;
  case (error_case)
    ErrorCaseRkey: status = StatusRemoteAccess;
    ErrorCaseOpcode: status = StatusMalformed;
    default: status = StatusLocalRead;
  endcase
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(status);
  setup_pair(0, 2'd0, 0);
  flow = pairs[0].flow[0];
  for (int index = 0; index < 2; index++) void'(post(0, 0, 3000, 0));
  sw[0].ring_sq(0);
  wait_done(100_000);
  if (flow.error) fail("the QP went to error before the spoiled WQE was posted");

  target = post_spoiled(3000, error_case);
  foreach (later[index]) later[index] = post(0, 0, 3000, 0);
  sw[0].ring_sq(0);
  wait_done(200_000);
  if (!flow.error) fail("the spoiled WQE did not put the requester QP in error");
  else if (flow.error_status != status)
    fail($sformatf("the QP went to error with status %02h, expected %02h", flow.error_status, status
         ));
  if (!target.completed || target.status != status)
    fail($sformatf(
         "the spoiled WQE completed %0d with status %02h, expected %02h",
         target.completed,
         target.status,
         status
         ));
  foreach (later[index])
    if (!later[index].completed || later[index].status != StatusFlushed)
      fail($sformatf("WQE %0d after the spoiled one was not flushed", index));
  if (error_case == ErrorCaseRkey && sb.counts.nacks_sent[ReasonAccess] == 0)
    fail("no access NACK from the responder");
  sw[0].read_qp_state(0, state);
  if (state != QpStateError) fail($sformatf("QP_STATE reads %0d, expected error", state));
  sw[0].read(RegEvtCount, count);
  for (int index = 0; index < int'(count); index++) begin
    lug_ref_event entry;
    sw[0].read_event(entry);
    if (entry.index == 0 && entry.code == 4'h1) qp_errors++;
  end
  if (qp_errors != 1) fail($sformatf("%0d QP error events for QP 0, expected one", qp_errors));
  finish();
endtask

// SLVERR on the placement of the first a to b Write puts the responder QP at
// b in error, so the Writes that b itself has open on that QP must end with a
// local write error and flushes. The b to a Writes are paced by a slow
// payload read at b so that they are still open then.
task automatic test_local_write_error();
  lug_ref_msg target;
  lug_ref_msg own[$];
  lug_ref_flow flow_ab;
  lug_ref_flow flow_ba;
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusRemoteOp);
  sb.allowed_errors.push_back(StatusLocalWrite);
  sb.strict_trim_answers = 0;
  u_top.u_host_mem_b.cfg.read_latency = 3000;
  setup_pair(0, 2'd0, 0);
  flow_ab = pairs[0].flow[0];
  flow_ba = pairs[0].flow[1];
  for (int index = 0; index < 4; index++) own.push_back(post(1, 0, 16 * 1024, 0));
  sw[1].ring_sq(0);
  target = post(0, 0, 3000, 0);
  void'(post(0, 0, 3000, 0));
  u_top.u_host_mem_b.add_error(1'b1, target.wqe.remote_va,
                               target.wqe.remote_va + target.wqe.length - 1, 1);
  sw[0].ring_sq(0);
  wait_done(400_000);
  if (!flow_ab.error || flow_ab.error_status != StatusRemoteOp)
    fail("the placement error did not end the a to b Writes with a remote operation error");
  if (!flow_ba.error) fail("the responder QP's own Writes were not ended by the placement error");
  else if (flow_ba.error_status != StatusLocalWrite)
    fail($sformatf(
         "b's Writes ended with status %02h, expected %02h", flow_ba.error_status, StatusLocalWrite
         ));
  foreach (own[index])
    if (!own[index].completed) fail($sformatf("b's Write %0d has no completion", index));
  finish(0);
endtask

// Plane p fails with its link status low on both sides while four QPs send
// both ways: every Write must still complete, with no QP in error.
// Once both instances see the plane down, neither may send data on it again,
// and each must post one plane-down event for it.
task automatic test_plane_down(int plane);
  longint down_frames[Sides];
  longint wait_start;
  int found;
  define_profile(0, 8, 0, Planes);
  start();
  for (int qp = 0; qp < 4; qp++) setup_pair(qp, 2'd0, 0);
  for (int qp = 0; qp < 4; qp++)
    for (int side = 0; side < Sides; side++) begin
      for (int index = 0; index < 6; index++) void'(post(side, qp, 16 * 1024, 0));
      sw[side].ring_sq(qp);
    end
  while (sb.counts.data_sent < 100) u_top.wait_cycles(1);
  if (plane_frames(0, 0, plane) == 0 || plane_frames(1, 0, plane) == 0)
    fail($sformatf("no data on plane %0d before it failed", plane));
  u_top.u_fabric.fail_plane(plane, 1'b1, 1'b1);
  wait_start = u_top.cycle;
  while ((u_top.a_plane_up[plane] || u_top.b_plane_up[plane]) && u_top.cycle - wait_start < 1000)
    u_top.wait_cycles(1);
  if (u_top.a_plane_up[plane] || u_top.b_plane_up[plane])
    fail($sformatf("plane %0d still up 1,000 cycles after its link failed", plane));

  // frames already framed for the plane drain within the settle time
  u_top.wait_cycles(500);
  for (int side = 0; side < Sides; side++) down_frames[side] = plane_frames(side, 0, plane);
  wait_done(400_000);
  foreach (sb.model.flows[id])
    if (sb.model.flows[id].error) fail($sformatf("%s went to error", sb.model.flows[id].cfg.name));
  for (int side = 0; side < Sides; side++) begin
    int codes[$];
    int indexes[$];
    if (plane_frames(side, 0, plane) != down_frames[side])
      fail($sformatf("side %0d sent %0d data frames on plane %0d after it went down", side,
                     plane_frames(side, 0, plane) - down_frames[side], plane));
    drain_events(side, codes, indexes);
    found = 0;
    foreach (codes[index]) begin
      if (codes[index] == int'(lug_pkg::EvtPlaneDown) && indexes[index] == plane) found++;
      if (codes[index] == int'(lug_pkg::EvtCqError))
        fail($sformatf("side %0d: CQ error event for CQ %0d", side, indexes[index]));
    end
    if (found != 1)
      fail($sformatf("side %0d posted %0d plane-down events for plane %0d", side, found, plane));
  end
  finish();
endtask

// A QP with MPR 16 is left idle for twice the idle time, so the sweep lowers
// its MPR, then Writes must earn the MPR back while the pool has room. The
// edge never moves back, so the Writes run past the edge of the first MPR
// before the top block of the window is reached.
task automatic test_mpr_grant();
  lug_ref_flow flow;
  int shrinks;
  localparam int BlockPsns = int'(lug_cfg_pkg::BlockPsns);
  int lowest;
  bit filled = 0;
  define_profile(0, 8, 0, Planes);
  start();
  for (int side = 0; side < Sides; side++) sw[side].set_mpr(8'd16, 16'd48);
  setup_pair(0, 2'd0, 0, .mpr_max(16), .init_window_kb(2048));
  flow = pairs[0].flow[0];
  void'(post(0, 0, 4096, 0));
  sw[0].ring_sq(0);
  wait_done(100_000);
  u_top.wait_cycles(2 * 48 * TickCycles);

  shrinks = flow.mpr_shrinks;
  lowest  = flow.rsp_advertised;
  for (int index = 0; index < 3; index++) void'(post(0, 0, 1024 * 1024, 0));
  sw[0].ring_sq(0);
  while (!all_done() && u_top.cycle < 400_000) begin
    if (flow.next_new > flow.edge_seq - BlockPsns && flow.next_new < flow.posted_end) filled = 1;
    u_top.wait_cycles(4);
  end
  wait_done(400_000);
  $display("MPR shrinks %0d (%0d after the idle time), grants %0d, MPR %0d before the Write",
           flow.mpr_shrinks, flow.mpr_shrinks - shrinks, flow.mpr_grants, lowest);
  if (lowest >= 16) fail("the idle QP's MPR was never lowered");
  if (!filled) fail("the long Write never reached the top block of the window");
  if (flow.mpr_grants == 0) fail("no MPR grant while the long Write filled the window");
  finish();
endtask

// Instance b's responder CQ holds three CQEs and is never freed, so the
// fourth WriteIMM from a overflows it. The overflow puts b's QP in error, and
// the Writes that b has open on that QP (paced by a slow payload read) must
// end on b's requester CQ, the first with the CQ overflow status.
task automatic test_cq_overflow();
  lug_ref_flow flow_ab;
  lug_ref_flow flow_ba;
  lug_ref_msg own[$];
  bit [31:0] count;
  int cq_errors = 0;
  int qp_errors = 0;
  longint error_at;
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusCqOverflow);
  sw[1].write_cq(ResponderCq, cq_base(ResponderCq), 2);
  // software never frees this ring: the doorbell is held back for good
  sw[1].cqs[ResponderCq].rung = 64'sh4000_0000_0000_0000;
  u_top.u_host_mem_b.cfg.read_latency = 3000;
  setup_pair(0, 2'd0, 0);
  flow_ab = pairs[0].flow[0];
  flow_ba = pairs[0].flow[1];
  for (int index = 0; index < 4; index++) own.push_back(post(1, 0, 16 * 1024, 0));
  sw[1].ring_sq(0);
  for (int index = 0; index < 4; index++) void'(post(0, 0, 1000, 1));
  sw[0].ring_sq(0);
  while (!flow_ba.error && u_top.cycle < 200_000) u_top.wait_cycles(16);
  error_at = u_top.cycle;
  // b's QP in error sends no SACK, so a's WriteIMMs that no SACK reported
  // before the error are flushed by software at a, as the peer of a QP in
  // error does
  while (flow_ab.oldest_open != flow_ab.msgs.size() && u_top.cycle < 200_000 &&
         u_top.cycle < error_at + 4 * sack_timeout_cycles)
    u_top.wait_cycles(16);
  if (flow_ab.oldest_open != flow_ab.msgs.size()) begin
    sb.model.set_error(flow_ab, StatusFlushed, 0);
    sw[0].qp_state(0, QpStateError);
  end
  u_top.wait_cycles(2000);

  if (flow_ab.error && flow_ab.error_status != StatusFlushed)
    fail($sformatf("a's WriteIMMs ended with status %02h", flow_ab.error_status));
  if (flow_ab.responder_cqes.size() != 1)
    fail($sformatf(
         "%0d responder CQEs missing at b, expected the one dropped", flow_ab.responder_cqes.size()
         ));
  // the dropped CQE is not expected any more
  while (flow_ab.responder_cqes.size() != 0) begin
    void'(flow_ab.responder_cqes.pop_front());
    void'(flow_ab.responder_ranges.pop_front());
  end
  if (!flow_ba.error) fail("the overflow did not put b's QP in error");
  else if (flow_ba.error_status != StatusCqOverflow)
    fail($sformatf(
         "b's Writes ended with status %02h, expected %02h", flow_ba.error_status, StatusCqOverflow
         ));
  wait_done(20_000);
  foreach (own[index])
    if (!own[index].completed) fail($sformatf("b's Write %0d has no completion", index));

  sw[1].read(RegEvtCount, count);
  for (int index = 0; index < int'(count); index++) begin
    lug_ref_event entry;
    sw[1].read_event(entry);
    if (entry.code == 4'h3 && entry.index == ResponderCq && entry.info == 1) cq_errors++;
    if (entry.code == 4'h1 && entry.index == 0) qp_errors++;
  end
  if (cq_errors != 1) fail($sformatf("%0d CQ full events at b, expected one", cq_errors));
  if (qp_errors != 1) fail($sformatf("%0d QP error events at b, expected one", qp_errors));
  finish(0);
endtask

// Instance b's block pool is filled first: 64 QPs lose every copy of PSN 0,
// so each holds blocks 0 and 1 at both ends once PSN 64 has arrived. Their
// requesters at a are then put in error, which frees a's blocks but not b's.
// The Writes of eight more QPs find b's pool empty and are refused with
// resource NACKs. Each sends one single-packet Write, so every NACK is for
// PSN 0. Even ones allow one resource retry and must end with the resource
// retry status after two NACKs; odd ones allow sixty and must complete once
// b's holders are put in error and release their blocks.
task automatic test_resource_retry();
  int holders = int'(lug_cfg_pkg::NumBlocks) / 2;
  int refused = int'(plusarg_int("qps", 8));
  int error_group = int'(plusarg_int("error_group", 8));
  bit overlap = plusarg_int("overlap", 0) != 0;
  int refused_messages = int'(plusarg_int("refused_messages", 1));
  int refused_length = int'(plusarg_int("refused_length", 1000));
  bit single = refused_messages == 1 && refused_length <= 1024;
  int ack_timeout = 64;
  int backoff = ack_timeout / 4 * TickCycles;
  int tight_limit = 1;
  int loose_limit = 60;
  drop_psn_zero filter = new();
  int qp_of_qpn[int];
  longint nack_at[int][longint];
  longint first_send[int];
  longint probe_at[int];
  longint sent_at[int][longint];
  int nacks[int];
  int retries[int];
  longint shortest = -1;
  longint longest = 0;
  longint start_cycle;
  int tight_ended = 0;
  int loose_refused = 0;
  define_profile(0, Planes, 0, Planes);
  quick_setup();
  start();
  sb.allowed_errors.push_back(StatusResourceRetry);
  filter.direction = DirAToB;
  u_top.u_fabric.model.filters.push_back(filter);
  for (int qp = 0; qp < holders + refused; qp++) begin
    int limit = qp % 2 == 0 ? tight_limit : loose_limit;
    setup_pair(qp, 2'd0, 0, .ack_timeout(qp < holders ? 60_000 : ack_timeout),
               .resource_retry_limit(limit));
    qp_of_qpn[int'(sw[0].qpn(qp))] = qp;
    qp_of_qpn[int'(sw[1].qpn(qp))] = qp;
    nacks[qp] = 0;
    retries[qp] = 0;
    if (qp < holders) filter.qpns[int'(sw[1].qpn(qp))] = 1;
  end

  // holders: one Write of 65 packets reaches PSN 64, the first of block 1
  for (int qp = 0; qp < holders; qp++) begin
    void'(post(0, qp, 64 * 1024 + 1, 0));
    sw[0].ring_sq(qp);
  end
  start_cycle = u_top.cycle;
  begin
    int reached = 0;
    while (reached < holders && u_top.cycle - start_cycle < 200_000) begin
      reached = 0;
      for (int qp = 0; qp < holders; qp++) reached += pairs[qp].flow[0].arrivals.exists(64);
      u_top.wait_cycles(64);
    end
    $display("cycle %0d: PSN 64 of %0d of %0d holders arrived", u_top.cycle, reached, holders);
    if (reached < holders) fail("the holders did not all reach block 1");
  end
  // in groups, each flushed before the next is put in error
  for (int group = 0; group < holders; group += error_group) begin
    longint asked = u_top.cycle;
    bit flushed = 0;
    for (int qp = group; qp < group + error_group; qp++) begin
      sb.model.set_error(pairs[qp].flow[0], StatusFlushed, 0);
      sw[0].qp_state(qp, QpStateError);
    end
    while (!overlap && !flushed && u_top.cycle - asked < 60_000) begin
      flushed = 1;
      for (int qp = group; qp < group + error_group; qp++)
        if (pairs[qp].flow[0].requester_cqes.size() != 0) flushed = 0;
      u_top.wait_cycles(64);
    end
    if (!flushed && !overlap)
      fail($sformatf("holders %0d to %0d were not flushed", group, group + error_group - 1));
  end
  u_top.wait_cycles(2000);

  // refused QPs, b's pool held until every tight one has ended
  sb.tracing = 1;
  for (int qp = holders; qp < holders + refused; qp++) begin
    for (int index = 0; index < refused_messages; index++) void'(post(0, qp, refused_length, 0));
    sw[0].ring_sq(qp);
  end
  start_cycle = u_top.cycle;
  begin
    int ended = 0;
    while (ended < refused / 2 && u_top.cycle - start_cycle < 20 * backoff) begin
      ended = 0;
      for (int qp = holders; qp < holders + refused; qp += 2) ended += pairs[qp].flow[0].error;
      u_top.wait_cycles(64);
    end
  end
  u_top.wait_cycles(3 * backoff);
  for (int qp = 0; qp < holders; qp++) sw[1].qp_state(qp, QpStateError);
  wait_done(200_000);

  // resource NACKs at a and the retransmits that follow them
  foreach (sb.trace[index]) begin
    lug_ref_trace_entry entry = sb.trace[index];
    int qp;
    longint number;
    longint last_sent;
    if (entry.side != 0 || !qp_of_qpn.exists(int'(entry.dest_qpn))) continue;
    qp = qp_of_qpn[int'(entry.dest_qpn)];
    if (qp < holders) continue;
    number = longint'(entry.psn);
    last_sent = -1;
    if (entry.kind == FrameProbe && entry.transmit) probe_at[qp] = entry.first_beat;
    if (entry.kind == FrameData && entry.transmit) begin
      if (sent_at.exists(qp) && sent_at[qp].exists(number)) last_sent = sent_at[qp][number];
      sent_at[qp][number] = entry.first_beat;
    end
    if (entry.kind == FrameData && entry.transmit && !entry.rtx && !first_send.exists(qp))
      first_send[qp] = entry.first_beat;
    if (entry.kind == FrameNack && !entry.transmit && entry.reason == ReasonResource) begin
      nack_at[qp][number] = entry.last_beat;
      nacks[qp]++;
    end else if (entry.kind == FrameData && entry.transmit && entry.rtx &&
                 nack_at.exists(qp) && nack_at[qp].exists(number)) begin
      longint gap = entry.first_beat - nack_at[qp][number];
      bit timer_expired = 0;
      bit probe_seen;
      // A retransmit that starts before the NACK has arrived answers an
      // earlier event, so the NACK waits for the next one.
      if (gap < 0) continue;
      // The ACK timer also marks PSN 0 pending at its expiries, which fall
      // at T, 3T, 6T and so on after the first send, so a retransmit with an
      // expiry between it and its NACK says nothing about the backoff.
      if (first_send.exists(qp)) begin
        longint expiry = first_send[qp];
        for (int count = 1; count <= 8; count++) begin
          expiry += longint'(count) * ack_timeout * TickCycles;
          if (expiry >= nack_at[qp][number] - TickCycles && expiry <= entry.first_beat + TickCycles)
            timer_expired = 1;
        end
      end
      // An ACK expiry also sends a probe. A probe since PSN 0 was last sent
      // shows an expiry that may have sent it early even where the data
      // commit armed the timer well before the frame left, so it excuses
      // an early retransmit but not a late one.
      probe_seen = number == 0 && probe_at.exists(qp) && last_sent >= 0 && probe_at[qp] > last_sent;
      nack_at[qp].delete(number);
      retries[qp]++;
      if (timer_expired) continue;
      if (shortest < 0 || gap < shortest) shortest = gap;
      if (gap > longest) longest = gap;
      // the deadline tick may fall up to one tick before the NACK's quarter
      if (gap < backoff - TickCycles && !probe_seen)
        fail($sformatf(
             "QP %0d PSN %06h retransmitted %0d cycles after its resource NACK, backoff %0d",
             qp,
             number,
             gap,
             backoff
             ));
      if (gap > 2 * backoff)
        fail($sformatf(
             "QP %0d PSN %06h retransmitted %0d cycles after its resource NACK, backoff %0d",
             qp,
             number,
             gap,
             backoff
             ));
    end
  end

  for (int qp = holders; qp < holders + refused; qp++) begin
    lug_ref_flow flow = pairs[qp].flow[0];
    $display("%s: %0d resource NACKs, %0d retransmits after them, error %0d status %02h",
             flow.cfg.name, nacks[qp], retries[qp], flow.error, flow.error_status);
    if (qp % 2 == 0) begin
      if (!flow.error || flow.error_status != StatusResourceRetry)
        fail($sformatf("%s did not end with the resource retry status", flow.cfg.name));
      else tight_ended++;
      if (single ? nacks[qp] != tight_limit + 1 || retries[qp] != tight_limit :
                   nacks[qp] < tight_limit + 1)
        fail($sformatf(
             "%s ended after %0d resource NACKs and %0d retransmits, limit %0d",
             flow.cfg.name,
             nacks[qp],
             retries[qp],
             tight_limit
             ));
    end else begin
      if (flow.error)
        fail($sformatf("%s went to error with status %02h", flow.cfg.name, flow.error_status));
      if (nacks[qp] == 0) fail($sformatf("%s was never refused", flow.cfg.name));
      else if (nacks[qp] > loose_limit) fail($sformatf("%s refused past its limit", flow.cfg.name));
      else loose_refused++;
      if (nack_at.exists(qp) && nack_at[qp].num() != 0)
        fail($sformatf("%s: a resource NACKed PSN was never retransmitted", flow.cfg.name));
    end
  end
  $display("resource NACKs %0d, retransmits %0d to %0d cycles after them (backoff %0d)",
           sb.counts.nacks_sent[ReasonResource], shortest, longest, backoff);
  $display("%0d QPs ended by the resource retry limit, %0d refused and completed", tight_ended,
           loose_refused);
  if (sb.counts.nacks_sent[ReasonResource] == 0) fail("no resource NACK from the responder");
  finish(0);
endtask

// Traffic both ways with loss, trims and ECN marks under the codepoints given
// by plusargs. The scoreboard checks the codepoint of every frame at both
// ports; here every class must also have been seen.
task automatic test_dscp_classes();
  string names[4] = '{"data", "retransmit", "control", "trimmed"};
  define_profile(0, 8, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 200;
  u_top.u_fabric.model.reorder_limit = 32;
  start();
  for (int qp = 0; qp < 4; qp++) setup_pair(qp, 2'(qp % 3), 0);
  u_top.u_fabric.model.default_cfg.drop_ppm = 10_000;
  u_top.u_fabric.model.default_cfg.trim_ppm = 50_000;
  u_top.u_fabric.model.default_cfg.ecn_ppm = 100_000;
  for (int round = 0; round < 24; round++)
    for (int qp = 0; qp < 4; qp++)
      for (int side = 0; side < Sides; side++) begin
        void'(post(side, qp, random_length(pairs[qp].qpc[side].mtu_bytes()), rng.below(4) == 0));
        sw[side].ring_sq(qp);
      end
  while (!all_done() && u_top.cycle < 400_000) u_top.wait_cycles(64);
  u_top.u_fabric.model.default_cfg.drop_ppm = 0;
  u_top.u_fabric.model.default_cfg.trim_ppm = 0;
  u_top.u_fabric.model.default_cfg.ecn_ppm = 0;
  wait_done(400_000);
  $display("codepoints data %0d retransmit %0d control %0d trimmed %0d", sb.dscp_data, sb.dscp_rtx,
           sb.dscp_ctrl, sb.codec.trimmed_dscp);
  foreach (names[index]) begin
    $display("%s frames received %0d", names[index], sb.counts.class_frames[index]);
    if (sb.counts.class_frames[index] == 0) fail($sformatf("no %s frame received", names[index]));
  end
  u_top.wait_cycles(2000);
  check_statistics();
  finish();
endtask

// data frames that side sent on each path of a profile since the counts given
function automatic void path_counts(int side, int profile, ref longint base[int],
                                    ref longint counts[int]);
  for (int path = 0; path < paths_per_profile[profile]; path++) begin
    int key = (side << 20) | (profile_plane[profile][path] << 16) | int'(profile_ev[profile][path]);
    longint now_count = sb.counts.data_per_path.exists(key) ? sb.counts.data_per_path[key] : 0;
    counts[path] = now_count - (base.exists(path) ? base[path] : 0);
    base[path] = now_count;
  end
endfunction

// Four QPs from a to b spray over eight paths while every frame on paths 0
// and 1 is marked CE. The marked paths must carry less than 0.8 of the
// average share of the others, and after marking stops each must come back
// to at least half of it. With the default profile a marked path gains 4 per
// mark and loses 1 per rotation, so it turns SKIP after three or four
// rotations plus a round trip and sits out four, about 0.65 of the share.
// With +sack_every=N the responder sends a SACK every N data packets instead
// of every 16.
task automatic test_ecn_paths();
  int qps = 4;
  int window = int'(plusarg_int("window", 12_000));
  int sack_every = int'(plusarg_int("sack_every", 0));
  lug_tb_path_cfg mark = new();
  longint base[int];
  longint counts[int];
  real marked_share;
  real clean_share;
  define_profile(0, 8, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0);
  if (sack_every != 0) sw[1].write(RegGlbSack, {16'd64, 8'h0, 8'(sack_every)});
  keep_busy(qps, 0, 16 * 1024, 5000, 4);
  path_counts(0, 0, base, counts);

  mark.ecn_ppm = 1_000_000;
  for (int path = 0; path < 2; path++)
    u_top.u_fabric.model.set_path(DirAToB, profile_plane[0][path], int'(profile_ev[0][path]), mark);
  u_top.wait_cycles(4000);
  path_counts(0, 0, base, counts);
  u_top.wait_cycles(window);
  path_counts(0, 0, base, counts);
  marked_share = real'(counts[0] + counts[1]) / 2.0;
  clean_share = 0.0;
  for (int path = 2; path < 8; path++) clean_share += real'(counts[path]) / 6.0;
  $display("marking: frames per path %0d %0d | %0d %0d %0d %0d %0d %0d", counts[0], counts[1],
           counts[2], counts[3], counts[4], counts[5], counts[6], counts[7]);
  if (clean_share != 0.0)
    $display("marking: marked paths' share %.3f of the unmarked paths'", marked_share / clean_share);
  if (clean_share == 0.0) fail("no frames on the unmarked paths while marking");
  else if (marked_share >= 0.8 * clean_share)
    fail($sformatf(
         "marked paths carry %.1f frames each against %.1f on the others", marked_share, clean_share
         ));

  u_top.u_fabric.model.clear_paths();
  u_top.wait_cycles(8000);
  path_counts(0, 0, base, counts);
  u_top.wait_cycles(window);
  path_counts(0, 0, base, counts);
  clean_share = 0.0;
  for (int path = 2; path < 8; path++) clean_share += real'(counts[path]) / 6.0;
  $display("after: frames per path %0d %0d | %0d %0d %0d %0d %0d %0d", counts[0], counts[1],
           counts[2], counts[3], counts[4], counts[5], counts[6], counts[7]);
  for (int path = 0; path < 2; path++)
    if (real'(counts[path]) < 0.5 * clean_share)
      fail($sformatf(
           "path %0d carries %0d frames after marking stopped, others %.1f",
           path,
           counts[path],
           clean_share
           ));
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

// window, bytes in flight and smoothed RTT of a QP from the controller's row
task automatic read_cc_row(int side, int qp, output longint window, output longint srtt);
  bit [511:0] row;
  sw[side].table_read(UnitCc, TableStats, qp, row);
  window = longint'(row[31:0]);
  srtt = longint'(row[95:64]);
endtask

function automatic longint flow_acked(lug_ref_flow flow);
  return flow.cum * flow.cfg.mtu;
endfunction

// QP 0 sprays over eight paths, QP 1 has a profile of one path. While every
// frame is marked CE both windows must fall to at most half and never below
// the profile's minimum, QP 0's rate must fall below half, and both QPs must
// keep sending though their paths turn SKIP. After marking stops the windows
// and QP 0's rate must grow again.
task automatic test_ecn_window();
  int window = int'(plusarg_int("window", 10_000));
  longint win_before[2];
  longint win_marked[2];
  longint win_after[2];
  longint srtt;
  longint acked[2];
  longint progress[2];
  real rate_before;
  real rate_marked;
  real rate_after;
  define_profile(0, 8, 0, Planes);
  define_profile(1, 1, 0, 1);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  setup_pair(0, 2'd0, 0);
  setup_pair(1, 2'd0, 1);
  keep_busy(2, 0, 32 * 1024, 20_000, 8);
  for (int qp = 0; qp < 2; qp++) read_cc_row(0, qp, win_before[qp], srtt);
  $display("before: windows %0d %0d, srtt %0d", win_before[0], win_before[1], srtt);
  acked[0] = flow_acked(pairs[0].flow[0]);
  u_top.wait_cycles(window);
  rate_before = real'(flow_acked(pairs[0].flow[0]) - acked[0]) / window;

  u_top.u_fabric.model.default_cfg.ecn_ppm = 1_000_000;
  u_top.wait_cycles(window);
  for (int qp = 0; qp < 2; qp++) acked[qp] = flow_acked(pairs[qp].flow[0]);
  u_top.wait_cycles(window);
  for (int qp = 0; qp < 2; qp++) progress[qp] = flow_acked(pairs[qp].flow[0]) - acked[qp];
  rate_marked = real'(progress[0]) / window;
  for (int qp = 0; qp < 2; qp++) begin
    read_cc_row(0, qp, win_marked[qp], srtt);
    if (win_marked[qp] > win_before[qp] / 2)
      fail($sformatf(
           "QP %0d window %0d under marking, before %0d", qp, win_marked[qp], win_before[qp]));
    if (win_marked[qp] < 4 * 1024)
      fail($sformatf("QP %0d window %0d below the minimum", qp, win_marked[qp]));
    if (progress[qp] == 0) fail($sformatf("QP %0d stopped sending under marking", qp));
  end
  $display("marked: windows %0d %0d, srtt %0d, bytes acknowledged %0d %0d", win_marked[0],
           win_marked[1], srtt, progress[0], progress[1]);
  if (rate_marked >= 0.5 * rate_before)
    fail($sformatf("QP 0 at %.2f bytes per cycle under marking, %.2f before", rate_marked,
                   rate_before));

  u_top.u_fabric.model.default_cfg.ecn_ppm = 0;
  u_top.wait_cycles(3 * window);
  acked[0] = flow_acked(pairs[0].flow[0]);
  u_top.wait_cycles(window);
  rate_after = real'(flow_acked(pairs[0].flow[0]) - acked[0]) / window;
  for (int qp = 0; qp < 2; qp++) begin
    read_cc_row(0, qp, win_after[qp], srtt);
    if (win_after[qp] <= win_marked[qp])
      fail($sformatf(
           "QP %0d window %0d after marking stopped, %0d under it", qp, win_after[qp],
           win_marked[qp]));
  end
  $display("after: windows %0d %0d; QP 0 rate %.2f before, %.2f marked, %.2f after",
           win_after[0], win_after[1], rate_before, rate_marked, rate_after);
  if (rate_after <= rate_marked) fail("QP 0's rate did not grow after marking stopped");
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

task automatic read_path_state(int side, int qp, int path, output bit [1:0] state);
  bit [511:0] row;
  sw[side].table_read(UnitPath, TablePathState, qp * 64 + path, row);
  state = row[7:6];
endtask

// events of one code and index read from a side's queue
task automatic count_events(int side, bit [3:0] code, int index, output int found);
  bit [31:0] count;
  found = 0;
  sw[side].read(RegEvtCount, count);
  for (int entry_index = 0; entry_index < int'(count); entry_index++) begin
    lug_ref_event entry;
    sw[side].read_event(entry);
    if (entry.code == code && int'(entry.index) == index) found++;
  end
endtask

// Path 3 of QP 0 from a to b loses every frame. The per-packet timeouts must
// make it ASSUMED_BAD with a path event, after which no data uses it and EV
// probes go out on it. When the path heals, a probe reply must return it to
// GOOD with a second event, and data must use it again.
task automatic test_path_blackhole();
  int bad = 3;
  int plane;
  bit [15:0] ev;
  bit [1:0] state;
  longint base[int];
  longint counts[int];
  longint bad_at;
  longint good_at = -1;
  int probes = 0;
  int events;
  lug_tb_path_cfg black = new();
  define_profile(0, 8, 0, Planes);
  plane = profile_plane[0][bad];
  ev = profile_ev[0][bad];
  sb.model.keep_memory_map = 0;
  sb.allowed_errors.push_back(StatusRetry);
  start();
  setup_pair(0, 2'd0, 0, .packet_timeout(64));
  keep_busy(1, 0, 16 * 1024, 3000, 4);
  sb.tracing = 1;
  black.drop_ppm = 1_000_000;
  u_top.u_fabric.model.set_path(DirAToB, plane, int'(ev), black);
  bad_at = u_top.cycle;
  state = PathGood;
  while (state != PathAssumedBad && u_top.cycle - bad_at < 60_000) begin
    u_top.wait_cycles(200);
    read_path_state(0, 0, bad, state);
  end
  $display("path %0d ASSUMED_BAD %0d cycles after it failed", bad, u_top.cycle - bad_at);
  if (state != PathAssumedBad) fail("the blackholed path never became ASSUMED_BAD");
  bad_at = u_top.cycle;

  // no data on the path while it is bad
  u_top.wait_cycles(300);
  path_counts(0, 0, base, counts);
  u_top.wait_cycles(6000);
  path_counts(0, 0, base, counts);
  $display("frames per path while bad %0d %0d %0d %0d %0d %0d %0d %0d", counts[0], counts[1],
           counts[2], counts[3], counts[4], counts[5], counts[6], counts[7]);
  if (counts[bad] != 0) fail($sformatf("%0d data frames on the ASSUMED_BAD path", counts[bad]));
  foreach (sb.trace[index])
    if (sb.trace[index].kind == FrameEndpointRequest && sb.trace[index].transmit &&
        sb.trace[index].side == 0 && sb.trace[index].first_beat >= bad_at &&
        sb.trace[index].plane == plane && sb.trace[index].ev == ev &&
        sb.trace[index].frame.data[RequestOffset] == 8'd1)
      probes++;
  $display("EV probes on the bad path %0d", probes);
  if (probes == 0) fail("no EV probe on the ASSUMED_BAD path");

  u_top.u_fabric.model.clear_paths();
  while (good_at < 0 && u_top.cycle - bad_at < 40_000) begin
    u_top.wait_cycles(200);
    read_path_state(0, 0, bad, state);
    if (state == PathGood) good_at = u_top.cycle;
  end
  if (good_at < 0) fail("the healed path never returned to GOOD");
  u_top.wait_cycles(300);
  path_counts(0, 0, base, counts);
  u_top.wait_cycles(6000);
  path_counts(0, 0, base, counts);
  if (counts[bad] == 0) fail("no data on the path after it returned to GOOD");
  stop_busy = 1;
  wait_done(200_000);
  count_events(0, 4'd7, 0, events);
  if (events == 0) fail("no path bad event for QP 0");
  sb.tracing = 0;
  finish();
endtask

// data frames one side has sent on a plane over every path of a profile
function automatic longint plane_frames(int side, int profile, int plane);
  longint total = 0;
  for (int path = 0; path < paths_per_profile[profile]; path++) begin
    int key = (side << 20) | (plane << 16) | int'(profile_ev[profile][path]);
    if (profile_plane[profile][path] == plane && sb.counts.data_per_path.exists(key))
      total += sb.counts.data_per_path[key];
  end
  return total;
endfunction

// cycle at which side a's next port status update after a cycle left it
task automatic wait_port_status(longint after, output longint at);
  at = -1;
  while (at < 0 && u_top.cycle - after < 20_000) begin
    foreach (sb.trace[index])
      if (sb.trace[index].kind == FrameEndpointRequest && sb.trace[index].transmit &&
          sb.trace[index].side == 0 && sb.trace[index].first_beat > after &&
          sb.trace[index].frame.data[RequestOffset] == 8'd2) begin
        at = sb.trace[index].first_beat;
        break;
      end
    u_top.wait_cycles(16);
  end
endtask

// The last plane goes down at a alone and comes back. a's first update after
// the failure is lost and its second is held in the fabric until after the
// update that reports the plane up again, so b receives the older mask last.
// b must stop sending on the plane while a reports it down, and must use it
// again after the stale update arrives. The per-packet timer repairs the
// frames lost on the plane before b learns of it, which the ACK timer alone
// would take one timeout each to find.
task automatic test_port_status_race();
  int plane = Planes - 1;
  bit race = plusarg_int("race", 1) != 0;
  int hold = race ? 20_000 : 0;
  drop_port_status lose = new();
  lug_tb_path_cfg slow = new();
  longint failed_at;
  longint first;
  longint second;
  longint restored_at;
  longint start_count;
  longint down_count;
  longint up_count;
  define_profile(0, 8, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  for (int qp = 0; qp < 2; qp++) setup_pair(qp, 2'd0, 0, .packet_timeout(64));
  keep_busy(2, 1, 16 * 1024, 4000, 4);
  sb.tracing = 1;
  lose.direction = DirAToB;
  u_top.u_fabric.model.filters.push_back(lose);

  lose.armed = race;
  failed_at = u_top.cycle;
  u_top.u_fabric.fail_plane(plane, 1'b1, 1'b0);
  wait_port_status(failed_at, first);
  second = first;
  if (race) begin
    slow.delay = hold;
    u_top.u_fabric.model.set_path(DirAToB, 0, 0, slow);
    wait_port_status(first, second);
    u_top.wait_cycles(20);
    u_top.u_fabric.model.clear_paths();
  end
  $display("updates at %0d (dropped %0d) and %0d (held %0d cycles)", first, lose.dropped, second,
           hold);
  if (first < 0 || second < 0 || lose.dropped != int'(race))
    fail("a did not repeat its port status update");

  // b must leave the plane once a later repeat has reached it
  u_top.wait_cycles(3000);
  start_count = plane_frames(1, 0, plane);
  u_top.wait_cycles(3000);
  down_count = plane_frames(1, 0, plane) - start_count;
  $display("b's frames on plane %0d while it is down at a: %0d", plane, down_count);
  if (down_count != 0) fail("b kept sending on the plane that a reported down");

  restored_at = u_top.cycle;
  u_top.u_fabric.restore_plane(plane);
  u_top.wait_cycles(3000);
  start_count = plane_frames(1, 0, plane);
  u_top.wait_cycles(3000);
  $display("b's frames on plane %0d from 3,000 to 6,000 cycles after it came back: %0d", plane,
           plane_frames(1, 0, plane) - start_count);
  while (u_top.cycle < second + hold + 2000) u_top.wait_cycles(64);
  start_count = plane_frames(1, 0, plane);
  u_top.wait_cycles(6000);
  up_count = plane_frames(1, 0, plane) - start_count;
  $display("b's frames on plane %0d after the stale update: %0d", plane, up_count);
  if (up_count == 0) begin
    bit [31:0] status;
    fail("b does not use the plane again after the stale update");
    for (int path = 0; path < 8; path++) begin
      bit [1:0] state;
      read_path_state(1, 0, path, state);
      $display("b QP 0 path %0d on plane %0d: state %0d", path, profile_plane[0][path], state);
    end
    sw[1].read(RegPlaneStatus, status);
    $display("b PLANE_STATUS %h", status);
  end
  stop_busy = 1;
  wait_done(200_000);
  sb.tracing = 0;
  finish();
endtask

// an endpoint request from a's addresses on a plane, sealed with its ICRC
function automatic lug_tb_frame endpoint_request(int plane, bit [7:0] op, bit [23:0] id,
                                                 bit [15:0] seq, bit [15:0] ev, bit [31:0] stamp);
  lug_tb_frame_spec spec = new();
  lug_tb_frame frame;
  spec.dst_mac = local_mac(1, plane);
  spec.src_mac = local_mac(0, plane);
  spec.src_ip = local_gid(0);
  spec.dst_ip = local_gid(1);
  spec.dscp = sw[0].dscp_ctrl;
  spec.entropy = ev;
  spec.opcode = WireEndpointRequest;
  spec.dest_qp = EndpointQpn;
  spec.psn = id;
  spec.control_length = 16;
  frame = build_frame(spec);
  foreach (frame.data[index]) if (index >= RequestOffset && index < frame.length() - 4) frame.data[index] = 8'h00;
  frame.data[RequestOffset] = op;
  frame.data[RequestOffset+1] = 8'((1 << Planes) - 1);
  be_put(frame.data, RequestOffset + 2, 2, 128'(seq));
  be_put(frame.data, RequestOffset + 4, 2, 128'(ev));
  be_put(frame.data, RequestOffset + 8, 4, 128'(stamp));
  frame.seal();
  return frame;
endfunction

// b's receive counters of one plane: bad ICRC and unknown opcode drops
task automatic read_rx_drops(int plane, output longint bad_icrc, output longint unknown);
  bit [511:0] row;
  sw[1].table_read(UnitRx, TableStats, plane, row);
  bad_icrc = longint'(row[255:224]);
  unknown = longint'(row[287:256]);
endtask

// the reply b sent for request ID id, or null
function automatic lug_tb_frame find_reply(bit [23:0] id, longint after);
  foreach (sb.trace[index])
    if (sb.trace[index].kind == FrameEndpointReply && sb.trace[index].transmit &&
        sb.trace[index].side == 1 && sb.trace[index].first_beat > after &&
        sb.trace[index].psn == id)
      return sb.trace[index].frame;
  return null;
endfunction

// Path probes are injected at b's receive port of each plane. Each reply must
// swap the MAC and IPv6 addresses, reflect the entropy value, sequence and
// timestamp, report b's port mask, and carry a correct ICRC. A probe with a
// bad ICRC and one with an unknown operation must get no reply and must be
// counted in b's receive statistics.
task automatic test_endpoint_ops();
  longint bad_before[];
  longint unknown_before[];
  longint bad_after;
  longint unknown_after;
  define_profile(0, 8, 0, Planes);
  start();
  setup_pair(0, 2'd0, 0);
  sb.tracing = 1;
  bad_before = new[Planes];
  unknown_before = new[Planes];
  for (int plane = 0; plane < Planes; plane++)
    read_rx_drops(plane, bad_before[plane], unknown_before[plane]);

  for (int plane = 0; plane < Planes; plane++) begin
    bit [23:0] id = 24'hff0000 | 24'(plane << 8);
    bit [15:0] ev = 16'h9a50 + 16'(plane);
    bit [15:0] seq = 16'h1234 + 16'(plane);
    bit [31:0] stamp = 32'hcafe_0000 + 32'(plane);
    lug_tb_frame request = endpoint_request(plane, 8'd1, id, seq, ev, stamp);
    lug_tb_frame spoiled = endpoint_request(plane, 8'd1, id | 24'h1, seq, ev, stamp);
    lug_tb_frame unknown = endpoint_request(plane, 8'd3, id | 24'h2, seq, ev, stamp);
    lug_tb_frame reply;
    longint sent_at = u_top.cycle;
    spoiled.data[RequestOffset+3] ^= 8'h40;
    spoiled.corrupted = 1;
    u_top.u_fabric.model.ingress(DirAToB, plane, request, u_top.cycle);
    u_top.u_fabric.model.ingress(DirAToB, plane, spoiled, u_top.cycle);
    u_top.u_fabric.model.ingress(DirAToB, plane, unknown, u_top.cycle);
    u_top.wait_cycles(3000);

    reply = find_reply(id, sent_at);
    if (reply == null) begin
      fail($sformatf("plane %0d: no reply to the path probe", plane));
      continue;
    end
    check_field(plane, "destination MAC", be_value(reply.data, 0, 6), local_mac(0, plane));
    check_field(plane, "source MAC", be_value(reply.data, 6, 6), local_mac(1, plane));
    check_field(plane, "source GID high", be_value(reply.data, Ipv6Offset + 8, 8),
                local_gid(1) >> 64);
    check_field(plane, "source GID low", be_value(reply.data, Ipv6Offset + 16, 8), 64'(local_gid(1)));
    check_field(plane, "destination GID high", be_value(reply.data, Ipv6Offset + 24, 8),
                local_gid(0) >> 64);
    check_field(plane, "destination GID low", be_value(reply.data, Ipv6Offset + 32, 8),
                64'(local_gid(0)));
    check_field(plane, "flow label", reply.entropy(), ev);
    check_field(plane, "UDP source port", be_value(reply.data, UdpOffset, 2), ev);
    check_field(plane, "UDP destination port", be_value(reply.data, UdpOffset + 2, 2), 4791);
    check_field(plane, "opcode", reply.opcode(), WireEndpointReply);
    check_field(plane, "destination QP", reply.dest_qp(), EndpointQpn);
    check_field(plane, "EETH operation", reply.data[RequestOffset], 1);
    check_field(plane, "EETH status", reply.data[RequestOffset+1], 0);
    check_field(plane, "EETH sequence", be_value(reply.data, RequestOffset + 2, 2), seq);
    check_field(plane, "EETH entropy value", be_value(reply.data, RequestOffset + 4, 2), ev);
    check_field(plane, "EETH port mask", reply.data[RequestOffset+6], (1 << Planes) - 1);
    check_field(plane, "EETH timestamp", be_value(reply.data, RequestOffset + 8, 4), stamp);
    if (be_value(reply.data, RequestOffset + 12, 4) > 1000)
      fail($sformatf("plane %0d: service time %0d cycles", plane,
                     be_value(reply.data, RequestOffset + 12, 4)));
    check_field(plane, "ICRC", reply.carried_icrc(), reply.compute_icrc());
    check_field(plane, "DSCP", reply.dscp(), sw[1].dscp_ctrl);
    if (find_reply(id | 24'h1, sent_at) != null) fail("a probe with a bad ICRC was answered");
    if (find_reply(id | 24'h2, sent_at) != null) fail("a request with operation 3 was answered");
  end

  for (int plane = 0; plane < Planes; plane++) begin
    read_rx_drops(plane, bad_after, unknown_after);
    $display("plane %0d: bad ICRC drops %0d, unknown opcode drops %0d", plane,
             bad_after - bad_before[plane], unknown_after - unknown_before[plane]);
    if (bad_after - bad_before[plane] != 1)
      fail($sformatf("plane %0d counted %0d bad ICRC drops, expected 1", plane,
                     bad_after - bad_before[plane]));
    if (unknown_after - unknown_before[plane] != 1)
      fail($sformatf("plane %0d counted %0d unknown opcode drops, expected 1", plane,
                     unknown_after - unknown_before[plane]));
  end
  sb.tracing = 0;
  finish();
endtask

function automatic void check_field(int plane, string name, bit [127:0] seen, bit [127:0] expected);
  if (seen != expected)
    fail($sformatf("plane %0d reply: %s %0h, expected %0h", plane, name, seen, expected));
endfunction

// Many QPs with Writes in flight that the fabric loses are put in error by
// software one after another. Each must flush its Write, and a QP made ready
// afterwards must still send.
task automatic test_mass_error();
  int qps = int'(plusarg_int("qps", 40));
  drop_direction blackout = new();
  longint asked;
  define_profile(0, Planes, 0, Planes);
  quick_setup();
  start();
  for (int qp = 0; qp <= qps; qp++) setup_pair(qp, 2'd0, 0, .ack_timeout(60_000));
  blackout.direction = DirAToB;
  blackout.active = 1;
  u_top.u_fabric.model.filters.push_back(blackout);
  for (int qp = 0; qp < qps; qp++) begin
    void'(post(0, qp, 8192, 0));
    sw[0].ring_sq(qp);
  end
  while (sb.counts.data_sent < 8 * qps && u_top.cycle < 200_000) u_top.wait_cycles(64);
  asked = u_top.cycle;
  for (int qp = 0; qp < qps; qp++) begin
    sb.model.set_error(pairs[qp].flow[0], StatusFlushed, 0);
    sw[0].qp_state(qp, QpStateError);
  end
  $display("%0d QPs put in error in %0d cycles", qps, u_top.cycle - asked);
  blackout.active = 0;
  void'(post(0, qps, 8192, 0));
  sw[0].ring_sq(qps);
  wait_done(100_000);
  begin
    int missing = 0;
    for (int qp = 0; qp < qps; qp++) missing += pairs[qp].flow[0].requester_cqes.size() != 0;
    $display("%0d of %0d QPs without their flush CQE", missing, qps);
  end
  finish(0);
endtask

// codes of every event in a side's queue, popped in order
task automatic drain_events(int side, ref int codes[$], ref int indexes[$]);
  bit [31:0] count;
  sw[side].read(RegEvtCount, count);
  repeat (int'(count)) begin
    lug_ref_event entry;
    sw[side].read_event(entry);
    codes.push_back(int'(entry.code));
    indexes.push_back(int'(entry.index));
  end
endtask

// One event of each source that a test can raise at a (QP error, CQ error,
// plane down and up, a peer's port status, path bad and good, a peer miss),
// then flaps of the last plane past the queue's depth with irq_o followed
// throughout: high exactly while the queue holds an event and the enable is
// set. The overflow bit and the dropped count must match the events lost.
task automatic test_event_queue();
  int plane = Planes - 1;
  int flaps = 96;
  int codes[$];
  int indexes[$];
  int seen[int];
  bit [31:0] value;
  bit [511:0] row;
  longint dropped_before;
  lug_tb_path_cfg black = new();
  bit irq_checking = 0;
  int irq_errors = 0;
  define_profile(0, 8, 0, Planes);
  sb.allowed_errors.push_back(StatusCqOverflow);
  sb.allowed_errors.push_back(StatusRetry);
  start();
  fork
    forever begin
      @(posedge u_top.clk);
      if (irq_checking && u_top.irq_a !== 1'b0 && u_top.irq_a !== 1'b1) irq_errors++;
    end
  join_none
  setup_pair(0, 2'd0, 0, .packet_timeout(64));
  setup_pair(1, 2'd0, 0);

  // path bad and good on QP 0 at a
  keep_busy(1, 0, 16 * 1024, 2000, 4);
  black.drop_ppm = 1_000_000;
  u_top.u_fabric.model.set_path(DirAToB, profile_plane[0][3], int'(profile_ev[0][3]), black);
  u_top.wait_cycles(15_000);
  u_top.u_fabric.model.clear_paths();
  u_top.wait_cycles(10_000);
  stop_busy = 1;
  wait_done(100_000);

  // plane down and up at a; b's mask change reaches a as a port status event
  u_top.u_fabric.fail_plane(plane, 1'b1, 1'b0);
  u_top.wait_cycles(3000);
  u_top.u_fabric.restore_plane(plane);
  u_top.wait_cycles(3000);
  u_top.u_fabric.fail_plane(plane, 1'b0, 1'b1);
  u_top.wait_cycles(3000);
  u_top.u_fabric.restore_plane(plane);
  u_top.wait_cycles(3000);

  // a port status update from a GID that a does not know
  begin
    lug_tb_frame unknown = endpoint_request(0, 8'd2, 24'h0, 16'h0001, 16'h0, 32'h0);
    be_put(unknown.data, 6, 6, 128'(48'h02_00_00_0c_00_00));
    be_put(unknown.data, Ipv6Offset + 8, 16, 128'hfd00_0000_0000_0000_0000_0000_0c0c_0001);
    be_put(unknown.data, 0, 6, 128'(local_mac(0, 0)));
    be_put(unknown.data, Ipv6Offset + 24, 16, local_gid(0));
    unknown.seal();
    u_top.u_fabric.model.ingress(DirBToA, 0, unknown, u_top.cycle);
    u_top.wait_cycles(2000);
  end

  // QP 1 at a put in error by software
  sw[0].qp_state(1, QpStateError);
  sb.model.set_error(pairs[1].flow[0], StatusFlushed, 0);
  u_top.wait_cycles(2000);

  // a's responder CQ of two entries overflowed by three WriteIMMs from b
  sw[0].write_cq(ResponderCq, cq_base(ResponderCq), 1);
  sw[0].cqs[ResponderCq].rung = 64'sh4000_0000_0000_0000;
  for (int index = 0; index < 3; index++) void'(post(1, 0, 100, 1));
  sw[1].ring_sq(0);
  u_top.wait_cycles(20_000);
  polling = 0;
  while (pairs[0].flow[1].responder_cqes.size() != 0) begin
    void'(pairs[0].flow[1].responder_cqes.pop_front());
    void'(pairs[0].flow[1].responder_ranges.pop_front());
  end

  drain_events(0, codes, indexes);
  foreach (codes[index]) seen[codes[index]] = 1;
  $display("events at a: %p", codes);
  for (int code = 1; code <= 9; code++)
    if (!seen.exists(code)) fail($sformatf("no event with code %0d at a", code));

  // irq_o follows the count and the enable
  irq_checking = 1;
  sw[0].read(RegEvtCount, value);
  if (value != 0) fail($sformatf("EVT_COUNT %0d after the queue was drained", value));
  sw[0].write(RegEvtIrqEnable, 32'h1);
  u_top.wait_cycles(2);
  if (u_top.irq_a !== 1'b0) fail("irq_o high with the queue empty");
  sw[0].table_read(UnitCtrl, TableStats, 0, row);
  dropped_before = longint'(row[127:96]);
  for (int flap = 0; flap < flaps / 2; flap++) begin
    u_top.u_fabric.fail_plane(plane, 1'b1, 1'b0);
    u_top.wait_cycles(40);
    if (u_top.irq_a !== 1'b1) fail("irq_o low with events queued and the enable set");
    u_top.u_fabric.restore_plane(plane);
    u_top.wait_cycles(40);
  end
  u_top.wait_cycles(100);
  sw[0].read(RegEvtCount, value);
  begin
    bit [31:0] status;
    longint expected_dropped = 0;
    sw[0].read(RegEvtStatus, status);
    sw[0].table_read(UnitCtrl, TableStats, 0, row);
    $display("after %0d plane events: EVT_COUNT %0d, overflow %0d, dropped %0d", flaps, value,
             status[0], longint'(row[127:96]) - dropped_before);
    if (value != 64) fail($sformatf("EVT_COUNT %0d with more than 64 events raised", value));
    if (!status[0]) fail("overflow bit clear after events were dropped");
    if (longint'(row[127:96]) - dropped_before < flaps - 64)
      fail("fewer events counted as dropped than were lost");
  end
  sw[0].write(RegEvtIrqEnable, 32'h0);
  u_top.wait_cycles(2);
  if (u_top.irq_a !== 1'b0) fail("irq_o high with the enable clear");
  sw[0].write(RegEvtIrqEnable, 32'h1);
  u_top.wait_cycles(2);
  if (u_top.irq_a !== 1'b1) fail("irq_o low with a full queue and the enable set");
  codes.delete();
  indexes.delete();
  drain_events(0, codes, indexes);
  u_top.wait_cycles(2);
  if (u_top.irq_a !== 1'b0) fail("irq_o high after the queue was drained");
  sw[0].write(RegEvtStatus, 32'h1);
  sw[0].read(RegEvtStatus, value);
  if (value[0]) fail("overflow bit not cleared by writing one");
  if (irq_errors != 0) fail($sformatf("irq_o unknown in %0d cycles", irq_errors));
  polling = 1;
  finish(0);
endtask

// Four QPs from a to b with many packets in flight lose every frame toward
// their responders, so each must reach the retry limit and end in error
// within the retry bound, which the scoreboard checks. QP 4 from a to b and
// QP 5 from b to a are not touched and must keep completing Writes in every
// slice of the dead time.
task automatic test_dead_peer_four();
  int dead = 4;
  drop_to_qps blackout = new();
  int slices = 8;
  define_profile(0, 8, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  sb.allowed_errors.push_back(StatusRetry);
  for (int qp = 0; qp < dead + 2; qp++)
    if (qp < dead) setup_pair(qp, 2'd0, 0, .retry_limit(3), .ack_timeout(8));
    else setup_pair(qp, 2'd0, 0);
  for (int qp = 0; qp < dead; qp++) begin
    for (int index = 0; index < 8; index++) void'(post(0, qp, 16 * 1024, 0));
    sw[0].ring_sq(qp);
    blackout.qpns[int'(sw[1].qpn(qp))] = 1;
  end
  fork
    keep_busy_one(0, dead, 8192, 4);
    keep_busy_one(1, dead + 1, 8192, 4);
  join_none
  while (sb.counts.data_sent < 40) u_top.wait_cycles(1);
  blackout.direction = DirAToB;
  u_top.u_fabric.model.filters.push_back(blackout);
  for (int slice = 0; slice < slices; slice++) begin
    longint healthy[2];
    healthy[0] = pairs[dead].flow[0].cum;
    healthy[1] = pairs[dead + 1].flow[1].cum;
    u_top.wait_cycles(5000);
    if (pairs[dead].flow[0].cum == healthy[0])
      fail($sformatf("QP %0d from a made no progress in slice %0d", dead, slice));
    if (pairs[dead + 1].flow[1].cum == healthy[1])
      fail($sformatf("QP %0d from b made no progress in slice %0d", dead + 1, slice));
  end
  for (int qp = 0; qp < dead; qp++) begin
    lug_ref_flow flow = pairs[qp].flow[0];
    if (!flow.error) fail($sformatf("%s did not go to error", flow.cfg.name));
    else if (flow.error_status != StatusRetry)
      fail($sformatf("%s went to error with status %02h", flow.cfg.name, flow.error_status));
  end
  for (int qp = dead; qp < dead + 2; qp++)
    if (pairs[qp].flow[qp - dead].error) fail($sformatf("healthy QP %0d went to error", qp));
  stop_busy = 1;
  wait_done(200_000);
  finish(0);
endtask

// keeps depth messages open on one QP of a side until stop_busy
task automatic keep_busy_one(int side, int qp, int length, int depth);
  while (!stop_busy) begin
    int posted = 0;
    while (open_messages(side, qp) < depth) begin
      void'(post(side, qp, length, 0));
      posted++;
    end
    if (posted != 0) sw[side].ring_sq(qp);
    u_top.wait_cycles(64);
  end
endtask

// a hardware counter against the scoreboard's counts just before and just
// after it was read; a frame may be counted at its first beat by one side
// and at its last by the other
function automatic void check_counter(string name, longint seen, longint low, longint high,
                                      int width = 32);
  longint mask = width >= 63 ? -1 : (longint'(1) << width) - 1;
  bit ok = 0;
  for (longint expected = low; expected <= high + 1; expected++)
    if (seen == (expected & mask)) ok = 1;
  if (!ok) fail($sformatf("%s reads %0d, the scoreboard counted %0d to %0d", name, seen, low, high));
endfunction

// Every per-plane and per-QP counter that the scoreboard can count, read
// over AXI4-Lite once traffic has ended: frames and bytes per plane each
// way, trimmed frames taken, retransmits, NACKs by reason sent and received,
// packets acknowledged and placed, duplicates, and CQEs by status.
task automatic check_statistics();
  bit [511:0] row;
  for (int side = 0; side < Sides; side++) begin
    string who = side == 0 ? "a" : "b";
    for (int plane = 0; plane < Planes; plane++) begin
      longint data_before = sb.counts.tx_data[side][plane];
      longint control_before = sb.counts.tx_control[side][plane];
      longint bytes_before = sb.counts.tx_bytes[side][plane];
      longint rx_before = sb.counts.rx_frames[side][plane];
      longint rx_bytes_before = sb.counts.rx_bytes[side][plane];
      longint trimmed_before = sb.counts.rx_trimmed[side][plane];
      bit [511:0] rx_row;
      sw[side].table_read(UnitFramer, TableStats, plane, row);
      sw[side].table_read(UnitRx, TableStats, plane, rx_row);
      check_counter($sformatf("%s plane %0d data frames sent", who, plane), longint'(row[63:0]),
                    data_before, sb.counts.tx_data[side][plane], 64);
      check_counter($sformatf("%s plane %0d control frames sent", who, plane),
                    longint'(row[127:64]), control_before, sb.counts.tx_control[side][plane], 64);
      if (longint'(row[191:128]) < bytes_before ||
          longint'(row[191:128]) > sb.counts.tx_bytes[side][plane] + 9000)
        fail($sformatf("%s plane %0d bytes sent %0d, the scoreboard counted %0d to %0d", who,
                       plane, longint'(row[191:128]), bytes_before,
                       sb.counts.tx_bytes[side][plane]));
      check_counter($sformatf("%s plane %0d frames received", who, plane), longint'(rx_row[31:0]),
                    rx_before, sb.counts.rx_frames[side][plane]);
      if (longint'(rx_row[63:32]) < rx_bytes_before ||
          longint'(rx_row[63:32]) > sb.counts.rx_bytes[side][plane] + 9000)
        fail($sformatf("%s plane %0d bytes received %0d, the scoreboard counted %0d to %0d", who,
                       plane, longint'(rx_row[63:32]), rx_bytes_before,
                       sb.counts.rx_bytes[side][plane]));
      check_counter($sformatf("%s plane %0d trimmed frames taken", who, plane),
                    longint'(rx_row[127:96]), trimmed_before, sb.counts.rx_trimmed[side][plane]);
    end

    // requester and responder counters of every QP
    foreach (pairs[qp]) begin
      lug_ref_flow sent = pairs[qp].flow[side];
      lug_ref_flow received = pairs[qp].flow[1-side];
      string name = $sformatf("%s QP %0d", who, qp);
      longint retransmits = sb.counts.flow_retransmits.exists(sent.id) ?
          sb.counts.flow_retransmits[sent.id] : 0;
      longint nacks_in[5] = '{0, 0, 0, 0, 0};
      longint nacks_out[5] = '{0, 0, 0, 0, 0};
      if (sb.counts.flow_nacks_received.exists(sent.id)) nacks_in = sb.counts.flow_nacks_received[sent.id];
      if (sb.counts.flow_nacks_sent.exists(received.id)) nacks_out = sb.counts.flow_nacks_sent[received.id];
      sw[side].table_read(UnitTracker, TableStats, qp, row);
      check_counter({name, " packets acknowledged"}, longint'(row[31:0]), sent.sent_end,
                    sent.sent_end - 1);
      check_counter({name, " retransmits"}, longint'(row[47:32]), retransmits, retransmits - 1, 16);
      check_counter({name, " trimmed NACKs received"}, longint'(row[79:64]),
                    nacks_in[ReasonTrimmed], nacks_in[ReasonTrimmed] - 1, 16);
      check_counter({name, " resource NACKs received"}, longint'(row[95:80]),
                    nacks_in[ReasonResource], nacks_in[ReasonResource] - 1, 16);
      check_counter({name, " access NACKs received"}, longint'(row[111:96]),
                    nacks_in[ReasonAccess], nacks_in[ReasonAccess] - 1, 16);
      check_counter({name, " remote-error NACKs received"}, longint'(row[127:112]),
                    nacks_in[ReasonRemote], nacks_in[ReasonRemote] - 1, 16);
      sw[side].table_read(UnitDeliver, TableStats, qp, row);
      check_counter({name, " packets placed"}, longint'(row[31:0]), received.new_arrivals,
                    received.new_arrivals - 1);
      check_counter({name, " duplicates"}, longint'(row[47:32]), received.duplicates,
                    received.duplicates - 1, 16);
      check_counter({name, " trimmed NACKs sent"}, longint'(row[63:48]),
                    nacks_out[ReasonTrimmed], nacks_out[ReasonTrimmed] - 1, 16);
      check_counter({name, " resource NACKs sent"}, longint'(row[79:64]),
                    nacks_out[ReasonResource], nacks_out[ReasonResource] - 1, 16);
      check_counter({name, " access NACKs sent"}, longint'(row[95:80]),
                    nacks_out[ReasonAccess], nacks_out[ReasonAccess] - 1, 16);
    end

    // CQEs by status
    begin
      longint errors = 0;
      for (int status = 1; status < 16; status++) errors += sb.counts.cqes_by_status[side][status];
      sw[side].table_read(UnitWork, TableStats, 'h10000, row);
      check_counter({who, " requester CQEs with status OK"}, longint'(row[63:32]),
                    sb.counts.cqes_by_status[side][0], sb.counts.cqes_by_status[side][0] - 1);
      check_counter({who, " responder CQEs"}, longint'(row[95:64]), sb.counts.responder_cqes[side],
                    sb.counts.responder_cqes[side] - 1);
      check_counter({who, " requester CQEs with an error or flush status"}, longint'(row[127:96]),
                    errors, errors - 1);
    end
  end
  $display("statistics of both instances checked against the scoreboard");
endtask

// Four QPs send Writes from a to b, and one instance alone is reset in
// mid-traffic while the other runs on. In the first cycle after the reset a
// doorbell for a QP and a read of ID are offered; the doorbell must be
// answered and dropped, since no QP is ready, and counted. If b was reset,
// every QP at a must end with the retry status within the retry bound. If
// a was reset, b must raise no QP error, and after b's QPs are recycled
// through error and reset new Writes must complete.
task automatic test_reset_alone(int side);
  int qps = 4;
  bit [31:0] id;
  bit [511:0] row;
  define_profile(0, 8, 0, Planes);
  start();
  sb.allowed_errors.push_back(StatusRetry);
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0, .retry_limit(3), .ack_timeout(8));
  for (int qp = 0; qp < qps; qp++) begin
    for (int index = 0; index < 8; index++) void'(post(0, qp, 16 * 1024, 0));
    sw[0].ring_sq(qp);
  end
  while (sb.counts.data_sent < 100) u_top.wait_cycles(1);

  @(posedge u_top.clk);
  if (side == 0) u_top.rst_a_n <= 1'b0;
  else u_top.rst_b_n <= 1'b0;
  repeat (8) @(posedge u_top.clk);
  if (side == 0) u_top.rst_a_n <= 1'b1;
  else u_top.rst_b_n <= 1'b1;
  if (side == 0) begin
    polling = 0;
    checking = 0;
    sb.frames_checked = 0;
    sb.drop_flows();
    pairs.delete();
  end
  u_top.u_axil_a.max_delay = 0;
  u_top.u_axil_b.max_delay = 0;
  @(posedge u_top.clk);
  fork
    if (side == 0) u_top.u_axil_a.write32(RegSqDoorbell, 32'h0000_0001);
    else u_top.u_axil_b.write32(RegSqDoorbell, 32'h0000_0001);
    if (side == 0) u_top.u_axil_a.read32(RegId, id);
    else u_top.u_axil_b.read32(RegId, id);
  join
  if (id != IdValue) fail($sformatf("ID read in the first cycle after reset returned %h", id));
  sw[side].table_read(UnitWork, TableStats, 'h10000, row);
  if (row[191:160] != 1)
    fail($sformatf("%0d doorbells counted as dropped after the reset, expected 1", row[191:160]));

  if (side == 1) begin
    longint reset_at = u_top.cycle;
    bit ended = 0;
    while (!ended && u_top.cycle - reset_at < 200_000) begin
      ended = 1;
      for (int qp = 0; qp < qps; qp++) if (!pairs[qp].flow[0].error) ended = 0;
      u_top.wait_cycles(64);
    end
    for (int qp = 0; qp < qps; qp++)
      if (!pairs[qp].flow[0].error || pairs[qp].flow[0].error_status != StatusRetry)
        fail($sformatf("QP %0d at a did not end with the retry status after b's reset", qp));
    $display("a's QPs in error %0d cycles after b's reset", u_top.cycle - reset_at);
    wait_done(50_000);
    finish(0);
  end else begin
    int errors;
    u_top.wait_cycles(20_000);
    for (int qp = 0; qp < qps; qp++) begin
      count_events(1, 4'd1, qp, errors);
      if (errors != 0) fail($sformatf("b raised a QP error for QP %0d after a's reset", qp));
    end
    for (int qp = 0; qp < qps; qp++) sw[1].qp_state(qp, QpStateError);
    u_top.wait_cycles(2000);
    for (int qp = 0; qp < qps; qp++) sw[1].qp_state(qp, QpStateReset);
    drain_fabric();
    bring_up(0);
    for (int qp = 0; qp < qps; qp++) setup_pair(qp, 2'd0, 0);
    for (int qp = 0; qp < qps; qp++)
      for (int side_index = 0; side_index < Sides; side_index++) begin
        for (int index = 0; index < 4; index++) void'(post(side_index, qp, 8192, 0));
        sw[side_index].ring_sq(qp);
      end
    wait_done(200_000);
    finish();
  end
endtask

// Rounds of checked traffic under loss, trims, ECN marks, corruption,
// reordering and a plane flap, each followed by a disruption in
// mid-traffic: a reset of both instances or of one alone, after which the
// survivor's QPs are put in error and reset by software. Traffic cut by a
// disruption is not checked; every round after it must complete and pass
// every check of the scoreboard.
task automatic test_stress();
  int rounds = int'(plusarg_int("rounds", 5));
  int qps = int'(plusarg_int("qps", 8));
  int messages = int'(plusarg_int("messages", 10));
  int first_disruption;
  lug_tb_path_cfg noisy;
  define_profile(0, 16, 0, Planes);
  noisy = u_top.u_fabric.model.default_cfg;
  noisy.jitter = 300;
  noisy.drop_ppm = 5000;
  noisy.trim_ppm = 20_000;
  noisy.ecn_ppm = 50_000;
  noisy.corrupt_ppm = 2000;
  u_top.u_fabric.model.reorder_limit = 64;
  sb.strict_trim_answers = 0;
  start();
  first_disruption = int'(rng.below(3));
  for (int round = 0; round < rounds; round++) begin
    int disruption = (round + first_disruption) % 3;
    int plane = int'(rng.below(Planes));
    $display("cycle %0d: round %0d", u_top.cycle, round);
    if (pairs.num() == 0)
      for (int qp = 0; qp < qps; qp++)
        setup_pair(qp, 2'(rng.below(3)), 0, .mpr_max(1 + int'(rng.below(16))));
    for (int index = 0; index < messages; index++)
      for (int qp = 0; qp < qps; qp++)
        for (int side = 0; side < Sides; side++) begin
          int mtu = pairs[qp].qpc[side].mtu_bytes();
          void'(post(side, qp, random_length(mtu), rng.below(10) < 3, int'(rng.below(64))));
          if (rng.below(3) == 0 || index == messages - 1) sw[side].ring_sq(qp);
        end
    u_top.wait_cycles(int'(rng.between(1000, 6000)));
    u_top.u_fabric.fail_plane(plane, 1'b1, 1'b1);
    u_top.wait_cycles(int'(rng.between(2000, 5000)));
    u_top.u_fabric.restore_plane(plane);
    wait_done(1_000_000);
    if (round == rounds - 1) break;

    $display("cycle %0d: disruption %0d", u_top.cycle, disruption);
    traffic_phase(qps, 6, 0);
    u_top.wait_cycles(int'(rng.between(500, 4000)));
    reset_and_access(disruption != 2, disruption != 1);
    if (disruption != 0) recover_survivor(disruption == 1 ? 1 : 0, qps);
    drain_fabric();
    if (disruption == 0)
      fork
        bring_up(0);
        bring_up(1);
      join
    else bring_up(disruption == 1 ? 0 : 1);
  end
  finish();
endtask

// window decreases counted by a side's congestion controller
task automatic cc_decreases(int side, output longint count);
  bit [511:0] row;
  sw[side].table_read(UnitCc, TableStats, 'h10000, row);
  count = longint'(row[127:96]);
endtask

// One QP from a to b. Fabric delay added both ways raises the RTT by more
// than the target delay, so the window must fall; the delay removed, it
// must grow again. Then b holds its SACKs (256 packets, 1 MB or 6,000
// cycles), which the service time removes from the RTT, so the window must
// not be cut.
task automatic test_cc_delay();
  longint window[4];
  longint srtt[4];
  longint cuts[4];
  define_profile(0, 8, 0, Planes);
  sb.model.keep_memory_map = 0;
  quick_setup();
  start();
  setup_pair(0, 2'd0, 0, .ack_timeout(1024));
  keep_busy(1, 0, 32 * 1024, 20_000, 8);
  read_cc_row(0, 0, window[0], srtt[0]);
  cc_decreases(0, cuts[0]);

  u_top.u_fabric.model.default_cfg.delay = 3000;
  u_top.wait_cycles(40_000);
  read_cc_row(0, 0, window[1], srtt[1]);
  cc_decreases(0, cuts[1]);
  u_top.u_fabric.model.default_cfg.delay = 200;
  u_top.wait_cycles(40_000);
  read_cc_row(0, 0, window[2], srtt[2]);

  sw[1].write(RegGlbSack, {16'd1024, 8'h0, 8'd255});
  sw[1].write(RegGlbSackTimeout, 32'd6000);
  cc_decreases(0, cuts[2]);
  u_top.wait_cycles(40_000);
  read_cc_row(0, 0, window[3], srtt[3]);
  cc_decreases(0, cuts[3]);
  for (int step = 0; step < 4; step++)
    $display("step %0d: window %0d srtt %0d decreases %0d", step, window[step], srtt[step],
             cuts[step]);
  if (srtt[1] < srtt[0] + 4000) fail("the smoothed RTT did not follow the added delay");
  if (cuts[1] == cuts[0] || window[1] >= window[0]) fail("added delay did not cut the window");
  if (window[2] <= window[1]) fail("the window did not grow after the delay was removed");
  if (cuts[3] != cuts[2])
    fail($sformatf("%0d window cuts while b held its SACKs", cuts[3] - cuts[2]));
  if (srtt[3] > srtt[2] + 1000) fail("held SACKs raised the smoothed RTT");
  sw[1].write(RegGlbSack, {16'd64, 8'h0, 8'd16});
  sw[1].write(RegGlbSackTimeout, 32'd512);
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask

// One QP from a to b on a paced profile with its window held at 64 KB, over
// a fabric delay of 1,500 cycles each way, so the pacing interval (one MTU
// times the smoothed RTT over the window) is longer than a frame takes on
// the two planes together. Any span of 16 intervals must then hold at most
// 16 frames plus four for the scheduler's advisory gate (one committed in
// the slot of the close and three in flight after it), where the window
// alone would let all 64 packets of a window leave back to back.
task automatic test_cc_pacing();
  longint window;
  longint srtt;
  longint starts[$];
  int most = 0;
  real interval;
  longint span;
  define_profile(0, 8, 0, Planes);
  sb.model.keep_memory_map = 0;
  u_top.u_fabric.model.default_cfg.delay = 1500;
  start();
  for (int side = 0; side < Sides; side++)
    sw[side].write_cc_profile(1, .init_kb(16'd64), .max_kb(16'd64), .pace(1'b1));
  setup_pair(0, 2'd0, 0, .ack_timeout(512));
  pairs[0].qpc[0].cc_profile = 4'd1;
  sw[0].qp_state(0, QpStateError);
  u_top.wait_cycles(500);
  sw[0].qp_state(0, QpStateReset);
  program_qp(pairs[0], 0, 0);
  sw[0].qp_state(0, QpStateReady);
  keep_busy(1, 0, 64 * 1024, 30_000, 4);
  read_cc_row(0, 0, window, srtt);
  sb.tracing = 1;
  u_top.wait_cycles(20_000);
  sb.tracing = 0;
  foreach (sb.trace[index])
    if (sb.trace[index].kind == FrameData && sb.trace[index].transmit && sb.trace[index].side == 0)
      starts.push_back(sb.trace[index].first_beat);
  starts.sort();
  interval = 1024.0 * real'(srtt) / real'(window);
  span = longint'(16.0 * interval);
  foreach (starts[first]) begin
    int count = 0;
    for (int next = first; next < starts.size() && starts[next] < starts[first] + span; next++)
      count++;
    if (count > most) most = count;
  end
  $display("window %0d srtt %0d: interval %.0f cycles, at most %0d of %0d frames in %0d cycles",
           window, srtt, interval, most, starts.size(), span);
  if (interval < 40.0) fail("the pacing interval is too short for the test to tell");
  if (starts.size() < 20000.0 / interval / 2.0) fail("the paced QP sent too few frames");
  if (most > 20) fail("more than 20 frames in 16 pacing intervals");
  stop_busy = 1;
  wait_done(400_000);
  finish();
endtask
