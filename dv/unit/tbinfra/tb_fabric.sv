module tb;
  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_tb_mac_pkg::*;
  import lug_tb_fabric_pkg::*;

  localparam int NumPlanes = 4;
  localparam int NumPaths = 16;
  localparam int ReorderLimit = 8;
  localparam bit [5:0] TrimmedDscp = 6'd8;
  localparam bit [5:0] DataDscp = 6'd26;
  localparam int DropPpm = 20_000;
  localparam int TrimPpm = 50_000;
  localparam int EcnPpm = 100_000;
  localparam int CorruptPpm = 10_000;
  localparam int BadPpm = 10_000;

  string build_dir = plusarg_string("build_dir", "build/tbinfra");
  string script = plusarg_string("check_script", "dv/scripts/check_frames.py");
  int frames_per_plane = int'(plusarg_int("frames_per_plane", 400));

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic   rst_a_n = 1'b0;
  logic   rst_b_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk));

  logic [NumPlanes-1:0][255:0] a_tx_tdata, b_tx_tdata, a_rx_tdata, b_rx_tdata;
  logic [NumPlanes-1:0][31:0] a_tx_tkeep, b_tx_tkeep, a_rx_tkeep, b_rx_tkeep;
  logic [NumPlanes-1:0] a_tx_tlast, b_tx_tlast, a_rx_tlast, b_rx_tlast;
  logic [NumPlanes-1:0] a_tx_tvalid, b_tx_tvalid, a_rx_tvalid, b_rx_tvalid;
  logic [NumPlanes-1:0] a_tx_tready, b_tx_tready, a_rx_tready, b_rx_tready;
  logic [NumPlanes-1:0] a_rx_tuser, b_rx_tuser, a_plane_up, b_plane_up;

  lug_tb_fabric #(
      .NumPlanes(NumPlanes),
      .Seed(64'd5)
  ) u_fabric (
      .clk_i(clk),
      .rst_a_ni(rst_a_n),
      .rst_b_ni(rst_b_n),
      .a_tx_tdata_i(a_tx_tdata),
      .a_tx_tkeep_i(a_tx_tkeep),
      .a_tx_tlast_i(a_tx_tlast),
      .a_tx_tvalid_i(a_tx_tvalid),
      .a_tx_tready_o(a_tx_tready),
      .a_rx_tdata_o(a_rx_tdata),
      .a_rx_tkeep_o(a_rx_tkeep),
      .a_rx_tlast_o(a_rx_tlast),
      .a_rx_tuser_o(a_rx_tuser),
      .a_rx_tvalid_o(a_rx_tvalid),
      .a_rx_tready_i(a_rx_tready),
      .a_plane_up_o(a_plane_up),
      .b_tx_tdata_i(b_tx_tdata),
      .b_tx_tkeep_i(b_tx_tkeep),
      .b_tx_tlast_i(b_tx_tlast),
      .b_tx_tvalid_i(b_tx_tvalid),
      .b_tx_tready_o(b_tx_tready),
      .b_rx_tdata_o(b_rx_tdata),
      .b_rx_tkeep_o(b_rx_tkeep),
      .b_rx_tlast_o(b_rx_tlast),
      .b_rx_tuser_o(b_rx_tuser),
      .b_rx_tvalid_o(b_rx_tvalid),
      .b_rx_tready_i(b_rx_tready),
      .b_plane_up_o(b_plane_up)
  );

  // the twin has the same seed, settings and inputs, so its outputs must match
  // on every cycle
  logic [NumPlanes-1:0][255:0] twin_a_rx_tdata, twin_b_rx_tdata;
  logic [NumPlanes-1:0][31:0] twin_a_rx_tkeep, twin_b_rx_tkeep;
  logic [NumPlanes-1:0] twin_a_rx_tlast, twin_b_rx_tlast, twin_a_rx_tuser, twin_b_rx_tuser;
  logic [NumPlanes-1:0] twin_a_rx_tvalid, twin_b_rx_tvalid, twin_a_tx_tready, twin_b_tx_tready;
  logic [NumPlanes-1:0] twin_a_plane_up, twin_b_plane_up;

  lug_tb_fabric #(
      .NumPlanes(NumPlanes),
      .Seed(64'd5)
  ) u_twin (
      .clk_i(clk),
      .rst_a_ni(rst_a_n),
      .rst_b_ni(rst_b_n),
      .a_tx_tdata_i(a_tx_tdata),
      .a_tx_tkeep_i(a_tx_tkeep),
      .a_tx_tlast_i(a_tx_tlast),
      .a_tx_tvalid_i(a_tx_tvalid),
      .a_tx_tready_o(twin_a_tx_tready),
      .a_rx_tdata_o(twin_a_rx_tdata),
      .a_rx_tkeep_o(twin_a_rx_tkeep),
      .a_rx_tlast_o(twin_a_rx_tlast),
      .a_rx_tuser_o(twin_a_rx_tuser),
      .a_rx_tvalid_o(twin_a_rx_tvalid),
      .a_rx_tready_i(a_rx_tready),
      .a_plane_up_o(twin_a_plane_up),
      .b_tx_tdata_i(b_tx_tdata),
      .b_tx_tkeep_i(b_tx_tkeep),
      .b_tx_tlast_i(b_tx_tlast),
      .b_tx_tvalid_i(b_tx_tvalid),
      .b_tx_tready_o(twin_b_tx_tready),
      .b_rx_tdata_o(twin_b_rx_tdata),
      .b_rx_tkeep_o(twin_b_rx_tkeep),
      .b_rx_tlast_o(twin_b_rx_tlast),
      .b_rx_tuser_o(twin_b_rx_tuser),
      .b_rx_tvalid_o(twin_b_rx_tvalid),
      .b_rx_tready_i(b_rx_tready),
      .b_plane_up_o(twin_b_plane_up)
  );

  longint twin_mismatches = 0;
  always @(posedge clk) begin
    if ({twin_a_tx_tready, twin_b_tx_tready, twin_a_rx_tvalid, twin_b_rx_tvalid, twin_a_rx_tlast,
         twin_b_rx_tlast, twin_a_rx_tuser, twin_b_rx_tuser, twin_a_plane_up, twin_b_plane_up,
         twin_a_rx_tdata, twin_b_rx_tdata, twin_a_rx_tkeep, twin_b_rx_tkeep} !==
        {a_tx_tready, b_tx_tready, a_rx_tvalid, b_rx_tvalid, a_rx_tlast, b_rx_tlast, a_rx_tuser,
         b_rx_tuser, a_plane_up, b_plane_up, a_rx_tdata, b_rx_tdata, a_rx_tkeep, b_rx_tkeep}) begin
      if (twin_mismatches == 0) fail($sformatf("twin fabric differs at cycle %0d", cycle));
      twin_mismatches++;
    end
  end

  // frames to send and frames seen, per direction and plane
  lug_tb_frame outbox[2][NumPlanes][$];
  lug_tb_frame inbox[2][NumPlanes][$];
  longint sent_cycle[longint];
  lug_tb_frame originals[longint];
  bit [15:0] path_of[longint];

  // stand-ins for the instances, a generator per transmit plane and an
  // always-ready collector per receive plane
  for (genvar plane = 0; plane < NumPlanes; plane++) begin : gen_plane
    lug_tb_mac_rx #(
        .Name($sformatf("a tx %0d", plane))
    ) u_gen_a (
        .clk_i(clk),
        .rst_ni(rst_a_n),
        .tdata_o(a_tx_tdata[plane]),
        .tkeep_o(a_tx_tkeep[plane]),
        .tlast_o(a_tx_tlast[plane]),
        .tuser_o(),
        .tvalid_o(a_tx_tvalid[plane]),
        .tready_i(a_tx_tready[plane])
    );
    lug_tb_mac_rx #(
        .Name($sformatf("b tx %0d", plane))
    ) u_gen_b (
        .clk_i(clk),
        .rst_ni(rst_b_n),
        .tdata_o(b_tx_tdata[plane]),
        .tkeep_o(b_tx_tkeep[plane]),
        .tlast_o(b_tx_tlast[plane]),
        .tuser_o(),
        .tvalid_o(b_tx_tvalid[plane]),
        .tready_i(b_tx_tready[plane])
    );
    lug_tb_mac_tx #(
        .Name($sformatf("a rx %0d", plane))
    ) u_col_a (
        .clk_i(clk),
        .rst_ni(rst_a_n),
        .tdata_i(a_rx_tdata[plane]),
        .tkeep_i(a_rx_tkeep[plane]),
        .tlast_i(a_rx_tlast[plane]),
        .tvalid_i(a_rx_tvalid[plane]),
        .tready_o(a_rx_tready[plane])
    );
    lug_tb_mac_tx #(
        .Name($sformatf("b rx %0d", plane))
    ) u_col_b (
        .clk_i(clk),
        .rst_ni(rst_b_n),
        .tdata_i(b_rx_tdata[plane]),
        .tkeep_i(b_rx_tkeep[plane]),
        .tlast_i(b_rx_tlast[plane]),
        .tvalid_i(b_rx_tvalid[plane]),
        .tready_o(b_rx_tready[plane])
    );

    initial begin
      u_gen_a.source.pacer.enabled = 0;
      u_gen_b.source.pacer.enabled = 0;
      u_gen_a.source.expect_always_ready = 0;
      u_gen_b.source.expect_always_ready = 0;
      u_gen_a.source.check_reset_quiet = 0;
      u_gen_b.source.check_reset_quiet = 0;
      u_gen_a.source.keep_sent = 1;
      u_gen_b.source.keep_sent = 1;
      u_col_a.sink.pacer.enabled = 0;
      u_col_b.sink.pacer.enabled = 0;
      u_col_a.sink.check_reset_quiet = 0;
      u_col_b.sink.check_reset_quiet = 0;
      u_col_a.sink.check_no_gaps = 0;
      u_col_b.sink.check_no_gaps = 0;
    end

    // tuser comes with the last beat, so flags queue up in frame order
    bit bad_a[$];
    bit bad_b[$];
    always @(posedge clk) begin
      if (a_rx_tvalid[plane] && a_rx_tready[plane] && a_rx_tuser[plane] && !a_rx_tlast[plane])
        fail($sformatf("tuser before the last beat on a rx plane %0d", plane));
      if (b_rx_tvalid[plane] && b_rx_tready[plane] && b_rx_tuser[plane] && !b_rx_tlast[plane])
        fail($sformatf("tuser before the last beat on b rx plane %0d", plane));
      if (a_rx_tvalid[plane] && a_rx_tready[plane] && a_rx_tlast[plane])
        bad_a.push_back(a_rx_tuser[plane]);
      if (b_rx_tvalid[plane] && b_rx_tready[plane] && b_rx_tlast[plane])
        bad_b.push_back(b_rx_tuser[plane]);
    end

    always @(posedge clk) begin
      while (u_gen_a.source.backlog() < 2 && outbox[DirAToB][plane].size() > 0)
      u_gen_a.source.push(outbox[DirAToB][plane].pop_front());
      while (u_gen_b.source.backlog() < 2 && outbox[DirBToA][plane].size() > 0)
      u_gen_b.source.push(outbox[DirBToA][plane].pop_front());
      while (u_gen_a.source.sent.size() > 0)
      sent_cycle[u_gen_a.source.sent.pop_front().psn()] = cycle;
      while (u_gen_b.source.sent.size() > 0)
      sent_cycle[u_gen_b.source.sent.pop_front().psn()] = cycle;
      while (u_col_b.sink.completed.size() > 0) begin
        automatic lug_tb_frame frame = u_col_b.sink.completed.pop_front();
        frame.bad = bad_b.pop_front();
        frame.plane = plane;
        frame.release_cycle = cycle;
        inbox[DirAToB][plane].push_back(frame);
      end
      while (u_col_a.sink.completed.size() > 0) begin
        automatic lug_tb_frame frame = u_col_a.sink.completed.pop_front();
        frame.bad = bad_a.pop_front();
        frame.plane = plane;
        frame.release_cycle = cycle;
        inbox[DirBToA][plane].push_back(frame);
      end
    end
  end

  lug_tb_rng rng = new(64'd3);
  longint serial = 1;

  function automatic lug_tb_path_cfg path_settings(int direction, int plane, int path);
    lug_tb_path_cfg cfg = new();
    cfg.delay = 100 + 20 * path + 7 * plane + 3 * direction;
    cfg.jitter = 300;
    cfg.drop_ppm = DropPpm;
    cfg.trim_ppm = TrimPpm;
    cfg.ecn_ppm = EcnPpm;
    cfg.corrupt_ppm = CorruptPpm;
    cfg.bad_ppm = BadPpm;
    return cfg;
  endfunction

  function automatic void configure(lug_tb_fabric_model model, bit impaired);
    model.trimmed_dscp  = TrimmedDscp;
    model.reorder_limit = impaired ? ReorderLimit : NoReorderLimit;
    model.clear_paths();
    model.default_cfg = new();
    model.default_cfg.delay = 50;
    if (!impaired) return;
    for (int direction = 0; direction < 2; direction++)
    for (int plane = 0; plane < NumPlanes; plane++)
    for (int path = 0; path < NumPaths; path++)
    model.set_path(direction, plane, path, path_settings(direction, plane, path));
  endfunction

  function automatic void queue_frames(int count, int direction, int plane);
    for (int index = 0; index < count; index++) begin
      lug_tb_frame_spec spec = new();
      lug_tb_frame frame;
      int path = rng.below(NumPaths);
      spec.opcode = rng.below(5) == 0 ? OpSack : (rng.below(2) ? OpWrite : OpWriteImm);
      spec.payload_length = rng.between(0, 1024);
      spec.control_length = rng.between(8, 64);
      spec.dscp = DataDscp;
      spec.entropy = 16'(path);
      spec.dest_qp = 24'(direction * 16 + plane);
      spec.psn = 24'(serial);
      frame = build_frame(spec);
      originals[serial] = frame;
      path_of[serial] = 16'(path);
      serial++;
      outbox[direction][plane].push_back(frame);
    end
  endfunction

  task automatic drain(int quiet_cycles);
    int quiet = 0;
    while (quiet < quiet_cycles) begin
      @(posedge clk);
      quiet++;
      for (int direction = 0; direction < 2; direction++)
      for (int plane = 0; plane < NumPlanes; plane++)
      if (outbox[direction][plane].size() > 0) quiet = 0;
      if (u_fabric.model.waiting_frames() > 0) quiet = 0;
    end
  endtask

  // checks of each frame seen against the frame sent
  int seen_trimmed;
  int seen_ecn;
  int seen_corrupted;
  int seen_bad;
  int seen_total;
  int max_overtaken;
  int wrong;

  function automatic void check_inbox(int direction, bit impaired);
    for (int plane = 0; plane < NumPlanes; plane++) begin
      longint order[$];
      for (int index = 0; index < inbox[direction][plane].size(); index++) begin
        lug_tb_frame frame = inbox[direction][plane][index];
        lug_tb_frame original;
        longint key = longint'(frame.psn());
        bit trimmed;
        int overtaken = 0;
        if (!originals.exists(key)) begin
          fail($sformatf("frame with psn %0d was never sent or arrived twice", key));
          continue;
        end
        original = originals[key];
        originals.delete(key);
        seen_total++;
        if (original.dest_qp() != 24'(direction * 16 + plane)) begin
          fail($sformatf("frame %0d crossed to plane %0d", key, plane));
          wrong++;
        end
        if (impaired && frame.release_cycle - sent_cycle[key] < path_settings(
                direction, plane, path_of[key]
            ).delay)
          fail($sformatf(
               "frame %0d arrived after %0d cycles, path delay is %0d",
               key,
               frame.release_cycle - sent_cycle[key],
               path_settings(
                   direction, plane, path_of[key]
               ).delay
               ));
        trimmed = frame.length() < original.length();
        if (trimmed) begin
          seen_trimmed++;
          if (frame.length() != original.header_stack_length() || frame.dscp() != TrimmedDscp) begin
            fail($sformatf(
                 "frame %0d trimmed to %0d bytes with DSCP %0d", key, frame.length(), frame.dscp()
                 ));
            wrong++;
          end
        end else if (frame.dscp() != DataDscp) begin
          fail($sformatf("frame %0d changed DSCP to %0d", key, frame.dscp()));
          wrong++;
        end
        if (frame.ecn() == EcnCe && !original.is_data())
          fail($sformatf("control frame %0d marked CE", key));
        if (frame.ecn() == EcnCe) seen_ecn++;
        else if (frame.ecn() != original.ecn())
          fail($sformatf("frame %0d ECN %b", key, frame.ecn()));
        if (!trimmed && !frame.icrc_ok()) seen_corrupted++;
        if (!trimmed && frame.icrc_ok()) begin
          for (int index = 0; index < frame.length(); index++) begin
            if (index == Ipv6Offset + 1) continue;
            if (frame.data[index] != original.data[index]) begin
              fail($sformatf("frame %0d byte %0d changed", key, index));
              wrong++;
              break;
            end
          end
        end
        if (frame.bad) seen_bad++;
        foreach (order[earlier]) if (order[earlier] > key) overtaken++;
        if (overtaken > max_overtaken) max_overtaken = overtaken;
        order.push_back(key);
      end
      inbox[direction][plane].delete();
    end
  endfunction

  function automatic void check_bounds(string what, longint seen, real frames, int ppm);
    real mean = frames * ppm / 1.0e6;
    real sigma = $sqrt(mean * (1.0 - ppm / 1.0e6));
    $display("%s: %0d of %.0f frames, expected %.1f", what, seen, frames, mean);
    if (real'(seen) < mean - 5.0 * sigma - 1.0 || real'(seen) > mean + 5.0 * sigma + 1.0)
      fail($sformatf("%s: %0d is outside %.1f +- 5 sigma", what, seen, mean));
  endfunction

  function automatic void reset_tallies();
    seen_trimmed = 0;
    seen_ecn = 0;
    seen_corrupted = 0;
    seen_bad = 0;
    seen_total = 0;
    max_overtaken = 0;
    wrong = 0;
  endfunction

  function automatic lug_tb_fabric_counters both_directions();
    lug_tb_fabric_counters sum = u_fabric.model.total(DirAToB);
    sum.add(u_fabric.model.total(DirBToA));
    return sum;
  endfunction

  task automatic impaired_phase();
    lug_tb_fabric_counters count;
    reset_tallies();
    configure(u_fabric.model, 1);
    configure(u_twin.model, 1);
    for (int plane = 0; plane < NumPlanes; plane++) begin
      queue_frames(frames_per_plane, DirAToB, plane);
      queue_frames(frames_per_plane, DirBToA, plane);
    end
    drain(3000);
    check_inbox(DirAToB, 1);
    check_inbox(DirBToA, 1);
    count = both_directions();
    u_fabric.report();
    if (count.frames_in != 2 * NumPlanes * frames_per_plane)
      fail(
          $sformatf(
          "fabric took %0d frames, %0d were sent", count.frames_in, 2 * NumPlanes * frames_per_plane
          ));
    if (count.delivered != seen_total)
      fail($sformatf("fabric delivered %0d, collectors saw %0d", count.delivered, seen_total));
    if (count.frames_in - count.dropped != seen_total)
      fail($sformatf("%0d in, %0d dropped, %0d seen", count.frames_in, count.dropped, seen_total));
    if (count.trimmed != seen_trimmed)
      fail($sformatf("fabric trimmed %0d, collectors saw %0d", count.trimmed, seen_trimmed));
    if (count.ecn_marked != seen_ecn)
      fail($sformatf("fabric marked %0d, collectors saw %0d", count.ecn_marked, seen_ecn));
    if (count.bad_flagged != seen_bad)
      fail($sformatf("fabric flagged %0d bad, collectors saw %0d", count.bad_flagged, seen_bad));
    if (seen_corrupted > count.corrupted || seen_corrupted == 0)
      fail($sformatf(
           "fabric corrupted %0d, collectors saw %0d bad ICRCs", count.corrupted, seen_corrupted));
    check_bounds("dropped", count.dropped, real'(count.frames_in), DropPpm);
    check_bounds("trimmed", count.trimmed, count.data_in * (1.0 - DropPpm / 1.0e6), TrimPpm);
    check_bounds("marked", count.ecn_marked, count.data_in * (1.0 - DropPpm / 1.0e6), EcnPpm);
    check_bounds("bad", count.bad_flagged, real'(count.frames_in - count.dropped), BadPpm);
    $display("reordering: max overtaken %0d at the collectors, %0d in the fabric, limit %0d",
             max_overtaken, count.max_overtaken, ReorderLimit);
    if (max_overtaken > ReorderLimit) fail("reordering beyond the limit");
    if (max_overtaken == 0 || count.forced == 0) fail("jitter produced too little reordering");
    if (originals.num() != count.dropped)
      fail($sformatf("%0d frames missing, %0d dropped", originals.num(), count.dropped));
    originals.delete();
  endtask

  task automatic failure_phase();
    lug_tb_fabric_counters before_failure;
    lug_tb_fabric_counters count;
    reset_tallies();
    configure(u_fabric.model, 0);
    configure(u_twin.model, 0);
    before_failure = both_directions();
    u_fabric.fail_plane(2, 1'b1, 1'b0);
    u_twin.fail_plane(2, 1'b1, 1'b0);
    repeat (2) @(posedge clk);
    if (a_plane_up !== 4'b1011 || b_plane_up !== 4'b1111)
      fail($sformatf("plane up a %b b %b after failing plane 2 on side a", a_plane_up, b_plane_up));
    for (int plane = 0; plane < NumPlanes; plane++) begin
      queue_frames(50, DirAToB, plane);
      queue_frames(50, DirBToA, plane);
    end
    drain(500);
    check_inbox(DirAToB, 0);
    check_inbox(DirBToA, 0);
    count = both_directions();
    if (count.blackholed - before_failure.blackholed != 100)
      fail($sformatf(
           "%0d frames blackholed, expected 100", count.blackholed - before_failure.blackholed));
    if (seen_total != 300) fail($sformatf("%0d frames seen beside the failed plane", seen_total));
    if (originals.num() != 100) fail($sformatf("%0d frames missing", originals.num()));
    originals.delete();

    u_fabric.restore_plane(2);
    u_twin.restore_plane(2);
    repeat (2) @(posedge clk);
    if (a_plane_up !== 4'b1111) fail("plane 2 still down after restore");
    reset_tallies();
    for (int plane = 0; plane < NumPlanes; plane++) queue_frames(20, DirAToB, plane);
    drain(500);
    check_inbox(DirAToB, 0);
    if (seen_total != 80 || originals.num() != 0)
      fail($sformatf("after restore %0d seen, %0d missing", seen_total, originals.num()));
    originals.delete();
  endtask

  // instance b is reset with frames to it in flight, and those due during the
  // reset are lost and counted
  task automatic reset_phase();
    lug_tb_fabric_counters before_reset;
    lug_tb_fabric_counters count;
    reset_tallies();
    before_reset = u_fabric.model.total(DirAToB);
    for (int plane = 0; plane < NumPlanes; plane++) queue_frames(60, DirAToB, plane);
    repeat (400) @(posedge clk);
    rst_b_n <= 1'b0;
    repeat (300) @(posedge clk);
    rst_b_n <= 1'b1;
    drain(500);
    check_inbox(DirAToB, 0);
    count = u_fabric.model.total(DirAToB);
    $display("reset: %0d lost in reset, %0d seen", count.reset_lost - before_reset.reset_lost,
             seen_total);
    if (count.reset_lost == before_reset.reset_lost) fail("no frame was lost in the reset");
    if (seen_total + count.reset_lost - before_reset.reset_lost != 240 || originals.num() !=
        count.reset_lost - before_reset.reset_lost)
      fail($sformatf(
           "reset: %0d seen, %0d lost, %0d missing",
           seen_total,
           count.reset_lost - before_reset.reset_lost,
           originals.num()
           ));
    if (count.in_flight() != 0) fail($sformatf("%0d frames unaccounted", count.in_flight()));
    originals.delete();
  endtask

  initial begin
    int status;
    automatic bit [63:0] fabric_seed = {$urandom, $urandom};
    rng.set_seed({$urandom, $urandom});
    u_fabric.model.rng.set_seed(fabric_seed);
    u_twin.model.rng.set_seed(fabric_seed);
    void'($system({"mkdir -p ", build_dir}));
    u_fabric.open_dump({build_dir, "/fabric_frames.txt"});
    repeat (4) @(posedge clk);
    rst_a_n <= 1'b1;
    rst_b_n <= 1'b1;
    @(posedge clk);
    u_fabric.start_monitors();

    impaired_phase();
    failure_phase();
    reset_phase();

    // the receive side keeps to the line rate
    for (int direction = 0; direction < 2; direction++)
    for (int plane = 0; plane < NumPlanes; plane++) begin
      automatic real busy = u_fabric.model.sources[direction][plane].monitor.busy_fraction(cycle);
      if (busy > 1.005) fail($sformatf("receive plane %0d busy %.4f", plane, busy));
    end
    if (twin_mismatches != 0) fail($sformatf("twin differed on %0d cycles", twin_mismatches));

    u_fabric.close_dump();
    status = $system(
        $sformatf(
            "python3 %s %s/fabric_frames.txt --trimmed-dscp %0d", script, build_dir, TrimmedDscp
        )
    );
    if (status != 0) fail($sformatf("frame checker returned %0d on the fabric dump", status));
    finish_test();
  end

endmodule
