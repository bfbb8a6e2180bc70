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
    "nack_latency": test_nack_latency();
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
    default: begin
      bit found;
      run_loss_test(name, found);
      if (!found) run_review_test(name, found);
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
// with backpressure on every AXI channel and the AXI4-Lite when asked
task automatic test_random_writes(bit backpressure);
  int qps = int'(plusarg_int("qps", 6));
  int messages = int'(plusarg_int("messages", 24));
  define_profile(0, 8, 0, Planes);
  u_top.u_fabric.model.default_cfg.jitter = 400;
  u_top.u_fabric.model.reorder_limit = 64;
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
  int warmup = int'(plusarg_int("warmup", 5000));
  int window = int'(plusarg_int("window", 40_000));
  real lossless;
  real lossy;
  longint retransmits;
  define_profile(0, 64, 0, Planes);
  sb.model.keep_memory_map = 0;
  ready_sets_paths = 1;
  quick_setup();
  start();
  u_top.u_fabric.model.default_cfg.jitter = 600;
  u_top.u_fabric.model.reorder_limit = 256;
  // A loss more than 64 PSNs below the newest leaves the bytes above the
  // SACK bitmask in flight, so the per-packet timer must find it long before
  // the ACK timer would. Its 64 ticks exceed the longest round trip here
  // (fabric delay and jitter both ways and the SACK coalescing timeout), so
  // a retransmission without loss is an error.
  for (int qp = 0; qp < qps; qp++)
    setup_pair(qp, 2'd0, 0, .packet_timeout(int'(plusarg_int("packet_timeout", 64))));
  keep_busy(qps, 0, 16 * 1024, warmup, int'(plusarg_int("depth", 16)));
  retransmits = sb.counts.retransmits;
  goodput_window(window, lossless);
  if (sb.counts.retransmits != retransmits)
    fail($sformatf("%0d retransmissions without loss", sb.counts.retransmits - retransmits));

  u_top.u_fabric.model.default_cfg.drop_ppm = 10_000;
  u_top.u_fabric.model.default_cfg.trim_ppm = 50_000;
  u_top.wait_cycles(warmup);
  goodput_window(window, lossy);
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
  int depth = int'(plusarg_int("depth", payload == 256 ? 8 : 2));
  real worst = 1.0;
  real worst_control = 0.0;
  define_profile(0, 64, 0, Planes);
  sb.model.keep_memory_map = 0;
  ready_sets_paths = 1;
  quick_setup();
  u_top.u_host_mem_a.cfg.read_latency = 510;
  u_top.u_host_mem_b.cfg.read_latency = 510;
  start();
  // With 64 QPs sharing the planes a QP's packets may wait thousands of
  // cycles behind the others, so the ACK timeout is 512 ticks here.
  for (int qp = 0; qp < qps; qp++)
    setup_pair(qp, mtu, 0, .ack_timeout(int'(plusarg_int("ack_timeout", 512))));
  fork
    keep_busy(qps, 0, length, 0, depth);
    keep_busy(qps, 1, length, 0, depth);
  join
  u_top.wait_cycles(int'(plusarg_int("warmup", 10_000)));
  u_top.u_fabric.start_monitors();
  u_top.wait_cycles(int'(plusarg_int("window", 8000)));
  u_top.u_fabric.stop_monitors();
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

  // Only the messages completed by now are checked to the end. A full drain
  // would take longer than the measurement, and every frame and CQE seen so
  // far has been checked already.
  stop_busy = 1;
  u_top.wait_cycles(5000);
  for (int side = 0; side < Sides; side++) check_internal_drops(side);
  finish(0);
endtask

// idle plane, 1,024 bytes, memory at 1.2 us: NACK first beat at the
// receive port to the retransmit's first beat at the transmit port
task automatic test_nack_latency();
  lug_tb_path_cfg trim_all = new();
  longint nack_at = -1;
  longint retransmit_at = -1;
  define_profile(1, 1, 0, 1);
  start();
  sb.tracing = 1;
  setup_pair(0, 2'd0, 1);
  trim_all.trim_ppm = 1_000_000;
  u_top.u_fabric.model.set_path(DirAToB, 0, AnyEntropy, trim_all);
  void'(post(0, 0, 1024, 0));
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
    $display("NACK to retransmit: %0d cycles (target 64)", retransmit_at - nack_at);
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
  sw[0].read(RegEvtCount, count);
  for (int index = 0; index < int'(count); index++) begin
    lug_ref_event entry;
    sw[0].read_event(entry);
    if (entry.index == 0 && entry.code == 4'h1) qp_errors++;
    if (entry.index == 0 && entry.code == 4'h2) flushed++;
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
task automatic test_plane_down(int plane);
  define_profile(0, 8, 0, Planes);
  start();
  for (int qp = 0; qp < 4; qp++) setup_pair(qp, 2'd0, 0);
  for (int qp = 0; qp < 4; qp++)
    for (int side = 0; side < Sides; side++) begin
      for (int index = 0; index < 6; index++) void'(post(side, qp, 16 * 1024, 0));
      sw[side].ring_sq(qp);
    end
  while (sb.counts.data_sent < 100) u_top.wait_cycles(1);
  u_top.u_fabric.fail_plane(plane, 1'b1, 1'b1);
  wait_done(400_000);
  foreach (sb.model.flows[id])
    if (sb.model.flows[id].error) fail($sformatf("%s went to error", sb.model.flows[id].cfg.name));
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
  while ((flow_ab.oldest_open != flow_ab.msgs.size() || !flow_ba.error) && u_top.cycle < 200_000)
    u_top.wait_cycles(16);
  u_top.wait_cycles(2000);

  if (flow_ab.error) fail("the a to b WriteIMMs did not complete");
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

// Instance b answers its placement writes only after 4,000 cycles, so the
// receive buffer fills and later frames are refused with resource NACKs. The
// requester QPs allow one resource retry, so a packet refused twice ends its
// QP with the resource retry status. The writes then speed up and every
// other Write must complete.
task automatic test_resource_retry();
  int qps = int'(plusarg_int("qps", 4));
  int refused = 0;
  define_profile(0, 8, 0, Planes);
  quick_setup();
  start();
  sb.allowed_errors.push_back(StatusResourceRetry);
  sb.strict_trim_answers = 0;
  for (int qp = 0; qp < qps; qp++) begin
    setup_pair(qp, 2'd0, 0);
    // The context is written again with one resource retry before any
    // traffic. A ready QP can only be reset by way of error.
    pairs[qp].qpc[0].resource_retry_limit = 8'd1;
    sw[0].qp_state(qp, QpStateError);
    u_top.wait_cycles(200);
    sw[0].qp_state(qp, QpStateReset);
    program_qp(pairs[qp], 0, 0);
    sw[0].qp_state(qp, QpStateReady);
  end
  u_top.u_host_mem_b.cfg.write_latency = 4000;
  for (int qp = 0; qp < qps; qp++) begin
    for (int index = 0; index < 4; index++) void'(post(0, qp, 64 * 1024, 0));
    sw[0].ring_sq(qp);
  end
  while (sb.counts.nacks_sent[ReasonResource] == 0 && u_top.cycle < 150_000) u_top.wait_cycles(16);
  u_top.wait_cycles(4000);
  u_top.u_host_mem_b.cfg.write_latency = 20;
  wait_done(300_000);

  $display("resource NACKs %0d", sb.counts.nacks_sent[ReasonResource]);
  if (sb.counts.nacks_sent[ReasonResource] == 0) fail("no resource NACK from the responder");
  foreach (pairs[qp]) begin
    lug_ref_flow flow = pairs[qp].flow[0];
    if (!flow.error) continue;
    if (flow.error_status == StatusResourceRetry) refused++;
    else fail($sformatf("%s went to error with status %02h", flow.cfg.name, flow.error_status));
  end
  $display("%0d of %0d QPs ended by the resource retry limit", refused, qps);
  if (refused == 0) fail("no QP reached the resource retry limit");
  finish();
endtask
