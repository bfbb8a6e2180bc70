// top-level tests of top_tb, selected by +test=NAME

bit stop_busy = 0;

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
    default: begin
      fail($sformatf("no test named %s", name));
      finish_test();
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
  for (int side = 0; side < Sides; side++) bring_up(side);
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
  u_top.wait_cycles(20_000);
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

// 1% drop, 5% trim, reordering up to 256 over 64 paths; goodput against a
// lossless run of the same traffic
task automatic test_lossy();
  real lossless;
  real lossy;
  define_profile(0, 64, 0, Planes);
  start();
  u_top.u_fabric.model.default_cfg.jitter = 600;
  u_top.u_fabric.model.reorder_limit = 256;
  goodput_phase(8, 16, lossless);
  u_top.u_fabric.model.default_cfg.drop_ppm = 10_000;
  u_top.u_fabric.model.default_cfg.trim_ppm = 50_000;
  goodput_phase(8, 16, lossy);
  $display("goodput lossless %.1f bytes per cycle, lossy %.1f, ratio %.3f (target 0.90)", lossless,
           lossy, lossy / lossless);
  if (lossy < 0.9 * lossless) fail("lossy goodput below 90% of the lossless figure");
  finish();
endtask

function automatic longint completed_bytes();
  longint total = 0;
  foreach (sb.model.flows[id])
  for (int index = 0; index < sb.model.flows[id].oldest_open; index++)
  total += sb.model.flows[id].msgs[index].wqe.length;
  return total;
endfunction

task automatic sync_pairs(int qps);
  for (int qp = 0; qp < qps; qp++) if (!pairs.exists(qp)) setup_pair(qp, 2'd0, 0);
endtask

// posts 16 KB Writes on every QP of a and returns completed bytes per cycle
task automatic goodput_phase(int qps, int messages, output real rate);
  longint start_bytes = completed_bytes();
  longint start_cycle = u_top.cycle;
  sync_pairs(qps);
  for (int round = 0; round < messages; round++)
    for (int qp = 0; qp < qps; qp++) void'(post(0, qp, 16 * 1024, 0));
  for (int qp = 0; qp < qps; qp++) sw[0].ring_sq(qp);
  wait_done(3_000_000);
  rate = real'(completed_bytes() - start_bytes) / real'(u_top.cycle - start_cycle);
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
  start();
  sb.tracing = 1;
  for (int qp = 0; qp < 8; qp++) setup_pair(qp, 2'd1, 0);
  keep_busy(8, 0, 8192, 40_000);
  u_top.u_fabric.start_monitors();
  u_top.wait_cycles(8000);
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

// keeps every QP of a side with messages posted until stop_busy
task automatic keep_busy(int qps, int side, int length, longint warmup);
  stop_busy = 0;
  fork
    begin
      while (!stop_busy) begin
        for (int qp = 0; qp < qps; qp++) begin
          int posted = 0;
          while (open_messages(
              side, qp
          ) < 64) begin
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

// 64 QPs each way, no loss: every plane busy within 3% of its rate
task automatic test_throughput(int payload);
  int qps = int'(plusarg_int("qps", 64));
  bit [1:0] mtu = payload == 4096 ? 2'd2 : 2'd0;
  int length = payload == 256 ? 256 : 16 * payload;
  real worst = 1.0;
  define_profile(0, 16, 0, Planes);
  sb.model.keep_memory_map = 0;
  start();
  for (int qp = 0; qp < qps; qp++) setup_pair(qp, mtu, 0);
  fork
    keep_busy(qps, 0, length, 0);
    keep_busy(qps, 1, length, 0);
  join
  u_top.wait_cycles(20_000);
  u_top.u_fabric.start_monitors();
  u_top.wait_cycles(int'(plusarg_int("window", 20_000)));
  u_top.u_fabric.stop_monitors();
  for (int direction = 0; direction < 2; direction++) begin
    real busy = 0.0;
    real data = 0.0;
    for (int plane = 0; plane < Planes; plane++) begin
      lug_tb_busy_monitor monitor = u_top.u_fabric.model.sinks[direction][plane].monitor;
      $display("payload %0d %s plane %0d busy %.4f data share %.4f", payload,
               direction == DirAToB ? "a>b" : "b>a", plane, monitor.busy_fraction(u_top.cycle),
               monitor.data_share(u_top.cycle));
      busy += monitor.busy_fraction(u_top.cycle) / Planes;
      data += monitor.data_share(u_top.cycle) / Planes;
    end
    $display("payload %0d %s aggregate busy %.4f data share %.4f (target busy 0.97)", payload,
             direction == DirAToB ? "a>b" : "b>a", busy, data);
    if (busy < worst) worst = busy;
  end
  if (worst < 0.97) fail($sformatf("aggregate plane rate %.4f, below the 97%% target", worst));
  stop_busy = 1;
  wait_done(2_000_000);
  finish();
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
