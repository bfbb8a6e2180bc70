module tb;
  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_tb_mac_pkg::*;

  localparam real PlaneBytesPerCycle = 100.0e9 / 8.0 / 425.0e6;
  localparam real Tolerance = 0.005;
  localparam int Warmup = 500;
  localparam int Window = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  lug_tb_watchdog #(.DefaultCycles(300_000)) u_watchdog (.clk_i(clk));

  // generator into a paced sink
  logic [255:0] gen_tdata;
  logic [31:0] gen_tkeep;
  logic gen_tlast;
  logic gen_tuser;
  logic gen_tvalid;
  logic gen_tready;

  lug_tb_mac_rx #(
      .Name("generator")
  ) u_generator (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tdata_o(gen_tdata),
      .tkeep_o(gen_tkeep),
      .tlast_o(gen_tlast),
      .tuser_o(gen_tuser),
      .tvalid_o(gen_tvalid),
      .tready_i(gen_tready)
  );

  lug_tb_mac_tx #(
      .Name("paced sink")
  ) u_sink (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tdata_i(gen_tdata),
      .tkeep_i(gen_tkeep),
      .tlast_i(gen_tlast),
      .tvalid_i(gen_tvalid),
      .tready_o(gen_tready)
  );

  // paced source into an open port
  logic [255:0] src_tdata;
  logic [31:0] src_tkeep;
  logic src_tlast;
  logic src_tuser;
  logic src_tvalid;
  logic src_tready;

  lug_tb_mac_rx #(
      .Name("paced source")
  ) u_source (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tdata_o(src_tdata),
      .tkeep_o(src_tkeep),
      .tlast_o(src_tlast),
      .tuser_o(src_tuser),
      .tvalid_o(src_tvalid),
      .tready_i(src_tready)
  );

  // stream checks driven by hand
  logic [255:0] probe_tdata = '0;
  logic [31:0] probe_tkeep = '0;
  logic probe_tlast = 1'b0;
  logic probe_tvalid = 1'b0;
  logic probe_tready;
  logic probe_rst_n = 1'b0;

  lug_tb_mac_tx #(
      .Name("probe sink")
  ) u_probe_sink (
      .clk_i(clk),
      .rst_ni(probe_rst_n),
      .tdata_i(probe_tdata),
      .tkeep_i(probe_tkeep),
      .tlast_i(probe_tlast),
      .tvalid_i(probe_tvalid),
      .tready_o(probe_tready)
  );

  logic probe_src_tvalid;
  logic probe_src_tready = 1'b0;

  lug_tb_mac_rx #(
      .Name("probe source")
  ) u_probe_source (
      .clk_i(clk),
      .rst_ni(probe_rst_n),
      .tdata_o(),
      .tkeep_o(),
      .tlast_o(),
      .tuser_o(),
      .tvalid_o(probe_src_tvalid),
      .tready_i(probe_src_tready)
  );

  // wire bytes counted from the handshakes, per beat, so a window edge costs
  // at most one beat and one frame's overhead
  longint cycle = 0;
  bit measuring = 0;
  longint sink_wire = 0;
  longint source_wire = 0;
  longint source_data_wire = 0;
  int sink_frame_bytes = 0;
  int source_frame_bytes = 0;
  bit source_frame_data = 0;
  int source_beat = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (gen_tvalid && gen_tready) begin
      sink_frame_bytes += $countones(gen_tkeep);
      if (measuring) sink_wire += $countones(gen_tkeep);
      if (gen_tlast) begin
        if (measuring) sink_wire += wire_bytes(sink_frame_bytes) - sink_frame_bytes;
        sink_frame_bytes = 0;
      end
    end
    if (src_tvalid && src_tready) begin
      if (source_beat == 1)
        source_frame_data = src_tdata[8*(BthOffset-32)+:8] inside {OpWrite, OpWriteImm};
      source_beat++;
      source_frame_bytes += $countones(src_tkeep);
      if (measuring) source_wire += $countones(src_tkeep);
      if (src_tlast) begin
        if (measuring) begin
          source_wire += wire_bytes(source_frame_bytes) - source_frame_bytes;
          if (source_frame_data) source_data_wire += wire_bytes(source_frame_bytes);
        end
        source_frame_bytes = 0;
        source_beat = 0;
      end
    end
  end

  lug_tb_rng rng = new(64'd11);

  function automatic lug_tb_frame make_frame(bit data);
    lug_tb_frame_spec spec = new();
    spec.opcode = data ? OpWrite : OpSack;
    spec.payload_length = rng.between(0, 4096);
    spec.control_length = rng.between(8, 80);
    spec.entropy = 16'(rng.next());
    return build_frame(spec);
  endfunction

  function automatic void check_close(string what, real measured, real expected);
    real error = (measured - expected) / expected;
    $display("%s: measured %.4f expected %.4f (%.3f%%)", what, measured, expected, 100.0 * error);
    if (error > Tolerance || error < -Tolerance)
      fail($sformatf("%s off by %.3f%%, limit %.1f%%", what, 100.0 * error, 100.0 * Tolerance));
  endfunction

  task automatic keep_fed(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      while (u_generator.source.backlog() < 2) u_generator.send(make_frame(rng.below(4) != 0));
      while (u_source.source.backlog() < 2) u_source.send(make_frame(rng.below(4) != 0));
    end
  endtask

  initial begin
    real expected_share;
    rng.set_seed({$urandom, $urandom});

    u_generator.source.pacer.enabled = 0;
    u_generator.source.expect_always_ready = 0;
    u_sink.keep_frames = 0;
    src_tready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    src_tready <= 1'b1;

    // pacing at 100 Gb/s from both ends
    keep_fed(Warmup);
    measuring = 1;
    u_sink.sink.monitor.start(u_sink.cycle);
    u_source.source.monitor.start(u_source.cycle);
    keep_fed(Window);
    measuring = 0;
    u_sink.sink.monitor.stop(u_sink.cycle);
    u_source.source.monitor.stop(u_source.cycle);
    $display("%s", u_sink.sink.monitor.report(u_sink.cycle));
    $display("%s", u_source.source.monitor.report(u_source.cycle));

    check_close("sink wire bytes per cycle", real'(sink_wire) / Window, PlaneBytesPerCycle);
    check_close("source wire bytes per cycle", real'(source_wire) / Window, PlaneBytesPerCycle);
    check_close("sink busy fraction", u_sink.sink.monitor.busy_fraction(u_sink.cycle), 1.0);
    check_close("source busy fraction", u_source.source.monitor.busy_fraction(u_source.cycle), 1.0);
    expected_share = real'(source_data_wire) / (Window * PlaneBytesPerCycle);
    check_close("source data share", u_source.source.monitor.data_share(u_source.cycle),
                expected_share);
    if (u_source.source.monitor.data_frames == 0 || u_source.source.monitor.control_frames == 0)
      fail("the mix lacked data or control frames");

    stream_checks();
    finish_test();
  end

  // each rule broken with the probes' logs made non-fatal
  task automatic expect_count(string what, lug_tb_log log, int expected);
    if (log.count != expected)
      fail($sformatf(
           "%s: %0d violations counted, expected %0d (last: %s)",
           what,
           log.count,
           expected,
           log.last_message
           ));
    else $display("%s: counted as expected", what);
  endtask

  task automatic stream_checks();
    lug_tb_log sink_log = u_probe_sink.sink.log;
    lug_tb_log source_log = u_probe_source.source.log;
    sink_log.fatal = 0;
    source_log.fatal = 0;
    u_probe_sink.keep_frames = 1;

    // in reset
    @(posedge clk);
    probe_tvalid <= 1'b1;
    probe_src_tready <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    probe_tvalid <= 1'b0;
    probe_src_tready <= 1'b0;
    @(posedge clk);
    expect_count("tvalid in reset", sink_log, 2);
    expect_count("tready in reset", source_log, 2);
    sink_log.count   = 0;
    source_log.count = 0;
    probe_rst_n <= 1'b1;

    // tready never rising after reset
    repeat (70) @(posedge clk);
    expect_count("tready late after reset", source_log, 1);
    probe_src_tready <= 1'b1;
    repeat (3) @(posedge clk);
    probe_src_tready <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    probe_src_tready <= 1'b1;
    @(posedge clk);
    expect_count("tready low out of reset", source_log, 2);

    // a good frame of two beats, then broken beats
    send_beat('1, 1'b0);
    send_beat(32'h0000_ffff, 1'b1);
    probe_tvalid <= 1'b0;
    @(posedge clk);
    expect_count("good frame", sink_log, 0);
    if (u_probe_sink.sink.completed.size() != 1 || u_probe_sink.sink.completed[0].length() != 48)
      fail("probe sink did not assemble the 48-byte frame");
    send_beat(32'h0000_00f0, 1'b1);
    probe_tvalid <= 1'b0;
    @(posedge clk);
    expect_count("tkeep with a hole", sink_log, 1);
    send_beat(32'h0000_00ff, 1'b0);
    send_beat(32'h0000_00ff, 1'b1);
    probe_tvalid <= 1'b0;
    @(posedge clk);
    expect_count("partial beat before tlast", sink_log, 2);

    // one idle cycle inside a frame while tready is high
    send_beat('1, 1'b0);
    probe_tvalid <= 1'b0;
    @(posedge clk);
    if (!probe_tready) fail("probe sink not ready for the idle beat");
    send_beat(32'h0000_000f, 1'b1);
    probe_tvalid <= 1'b0;
    @(posedge clk);
    expect_count("idle beat inside a frame", sink_log, 3);
    sink_log.count = 2;
    u_probe_sink.sink.check_no_gaps = 0;

    // stall the sink by pacing, then drop tvalid and change tdata
    wait_for_stall();
    probe_tvalid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    expect_count("tvalid dropped while stalled", sink_log, 3);
    wait_for_stall();
    probe_tdata <= ~probe_tdata;
    @(posedge clk);
    probe_tvalid <= 1'b0;
    @(posedge clk);
    expect_count("tdata changed while stalled", sink_log, 4);
  endtask

  task automatic send_beat(logic [31:0] keep, logic last);
    probe_tdata  <= {8{32'(rng.next())}};
    probe_tkeep  <= keep;
    probe_tlast  <= last;
    probe_tvalid <= 1'b1;
    do @(posedge clk); while (!probe_tready);
  endtask

  // full beats outrun the 29.4 bytes a cycle, so the sink stalls within a
  // few beats and the beat offered then is left waiting
  task automatic wait_for_stall();
    int beats = 0;
    probe_tkeep  <= '1;
    probe_tlast  <= 1'b0;
    probe_tvalid <= 1'b1;
    do begin
      @(posedge clk);
      beats++;
    end while (probe_tready && beats < 100);
    if (probe_tready) fail("probe sink never stalled");
  endtask

endmodule
