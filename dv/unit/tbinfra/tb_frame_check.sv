module tb;
  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;

  localparam bit [5:0] TrimmedDscp = 6'd8;

  string build_dir = plusarg_string("build_dir", "build/tbinfra");
  string script = plusarg_string("check_script", "dv/scripts/check_frames.py");
  lug_tb_rng rng = new(64'(plusarg_int("frame_seed", 7)));

  function automatic lug_tb_frame random_frame(int serial);
    lug_tb_frame_spec spec = new();
    bit [7:0] opcodes[7] = '{
        OpWrite,
        OpWriteImm,
        OpSack,
        OpNack,
        OpProbe,
        OpEndpointRequest,
        OpEndpointReply
    };
    int lengths[8] = '{0, 1, 31, 32, 33, 255, 1024, 4096};
    spec.opcode = opcodes[rng.below(7)];
    spec.rtx = rng.below(2);
    spec.ack_request = rng.below(2);
    spec.entropy = 16'(rng.next());
    spec.dscp = 6'(rng.between(10, 63));
    spec.hop_limit = 8'(rng.below(256));
    spec.dest_qp = spec.opcode inside {OpEndpointRequest, OpEndpointReply} ? 24'h2 : 24'(rng.next());
    spec.psn = 24'(serial * 977);
    spec.payload_length = rng.below(3) == 0 ? lengths[rng.below(8)] : rng.between(0, 4096);
    spec.control_length = rng.between(8, 96);
    spec.fill_seed = 8'(rng.next());
    return build_frame(spec);
  endfunction

  function automatic lug_tb_frame find(lug_tb_frame frames[$], bit data);
    foreach (frames[index]) if (frames[index].is_data() == data) return frames[index];
    return null;
  endfunction

  // checker run on a dump, with its exit status and printed reason
  function automatic void expect_checker(string name, lug_tb_frame frames[$], string options,
                                         int expected, string reason, string extra_line = "",
                                         string direction = "tx");
    string path = {build_dir, "/", name, ".txt"};
    string output_path = {build_dir, "/", name, ".out"};
    lug_tb_frame_dump dump = new(path);
    int status;
    foreach (frames[index]) dump.record(index * 10, "a", direction, index % 4, frames[index]);
    if (extra_line != "") $fdisplay(dump.file, "%s", extra_line);
    dump.close();
    status = $system($sformatf("python3 %s %s %s > %s 2>&1", script, path, options, output_path));
    if (status != expected)
      fail($sformatf("checker on %s returned %0d, expected %0d", name, status, expected));
    else if (!file_contains(output_path, reason))
      fail($sformatf("checker on %s did not report '%s'", name, reason));
    else $display("checker on %s returned %0d with '%s'", name, status, reason);
  endfunction

  function automatic bit file_contains(string path, string text);
    int file = $fopen(path, "r");
    string line;
    bit found = 0;
    if (file == 0) return 0;
    while (!found && $fgets(line, file) > 0) found = contains(line, text);
    $fclose(file);
    return found;
  endfunction

  function automatic bit contains(string line, string text);
    for (int start = 0; start + text.len() <= line.len(); start++)
    if (line.substr(start, start + text.len() - 1) == text) return 1;
    return 0;
  endfunction

  initial begin
    lug_tb_frame good[$];
    lug_tb_frame trimmed[$];
    lug_tb_frame single[$];
    lug_tb_frame none[$];
    lug_tb_frame frame;
    lug_tb_frame_spec spec;
    automatic int icrc_checked = 0;

    void'($system({"mkdir -p ", build_dir}));

    // frames built here carry an ICRC that the checker must accept
    for (int serial = 0; serial < 200; serial++) begin
      frame = random_frame(serial);
      if (!frame.icrc_ok()) fail("frame built with a bad ICRC");
      good.push_back(frame);
    end
    expect_checker("frames_good", good, "", 0, "all 200 frames passed");

    // known answer, from the same frame built by scapy's RoCE layer
    spec = new();
    spec.opcode = OpWrite;
    spec.tsh = 0;
    spec.payload_length = 16;
    spec.fill_seed = 8'h00;
    frame = build_frame(spec);
    if (frame.length() != 118 || frame.carried_icrc() != 32'h880e_29a3)
      fail($sformatf(
           "reference frame: %0d bytes, ICRC bytes %h, expected 118 and 880e29a3",
           frame.length(),
           frame.carried_icrc()
           ));

    // trimmed frames pass only as trimmed
    foreach (good[index]) begin
      if (!good[index].can_trim()) continue;
      frame = good[index].copy();
      frame.trim(TrimmedDscp);
      trimmed.push_back(frame);
    end
    if (trimmed.size() < 20) fail($sformatf("only %0d frames to trim", trimmed.size()));
    expect_checker("frames_trimmed", trimmed, $sformatf("--trimmed-dscp %0d", TrimmedDscp), 0,
                   "icrc checked 0");
    single.delete();
    frame = trimmed[0].copy();
    frame.data = new[frame.length() - 1] (frame.data);
    single.push_back(frame);
    expect_checker("frames_trimmed_short", single, $sformatf("--trimmed-dscp %0d", TrimmedDscp), 1,
                   "header stack is");

    // a wrong ICRC, one flipped bit
    single.delete();
    frame = good[3].copy();
    frame.data[frame.length()-1] ^= 8'h01;
    single.push_back(frame);
    expect_checker("frames_bad_icrc", single, "", 1, "scapy computes");

    // a payload byte changed after sealing
    single.delete();
    frame = good[5].copy();
    frame.data[RequestOffset] ^= 8'h80;
    single.push_back(frame);
    expect_checker("frames_bad_payload", single, "", 1, "scapy computes");

    // a corrupted frame must fail its ICRC when flagged
    single.delete();
    frame = good[5].copy();
    frame.data[RequestOffset] ^= 8'h80;
    frame.corrupted = 1;
    single.push_back(frame);
    expect_checker("frames_flagged_corrupt", single, "", 0, "all 1 frames passed");
    single.delete();
    frame = good[5].copy();
    frame.corrupted = 1;
    single.push_back(frame);
    expect_checker("frames_flagged_intact", single, "", 1, "still has a good ICRC");

    // header fields
    single.delete();
    frame = good[7].copy();
    {frame.data[UdpOffset+2], frame.data[UdpOffset+3]} = 16'd4792;
    single.push_back(frame);
    expect_checker("frames_bad_port", single, "", 1, "is not 4791");
    single.delete();
    frame = good[8].copy();
    frame.data[Ipv6Offset+5] += 8'd1;
    frame.seal();
    single.push_back(frame);
    expect_checker("frames_bad_length", single, "", 1, "trimmed frame with control opcode");
    single.delete();
    frame = good[8].copy();
    frame.data[Ipv6Offset+5] -= 8'd1;
    frame.data[UdpOffset+5] -= 8'd1;
    frame.seal();
    single.push_back(frame);
    expect_checker("frames_long", single, "", 1, "IPv6 payload length gives");
    single.delete();
    frame = good[9].copy();
    frame.data[UdpOffset+7] = 8'h5a;
    single.push_back(frame);
    expect_checker("frames_udp_checksum", single, "", 1, "UDP checksum");

    // fields the interface fixes
    single.delete();
    frame = find(good, 1'b0).copy();
    frame.data[Ipv6Offset+1][3:0] = 4'h3;
    frame.seal();
    single.push_back(frame);
    expect_checker("frames_flow_label", single, "", 1, "flow label");
    single.delete();
    frame = find(good, 1'b1).copy();
    frame.data[BthFlagsOffset][TshBit] = 1'b0;
    frame.seal();
    single.push_back(frame);
    expect_checker("frames_no_tsh", single, "", 1, "without the tsh bit");
    single.delete();
    frame = find(good, 1'b1).copy();
    frame.set_ecn(EcnCe);
    single.push_back(frame);
    expect_checker("frames_ce_on_tx", single, "", 1, "ECN 11 on a data packet");
    expect_checker("frames_ce_on_rx", single, "", 0, "all 1 frames passed", "", "rx");
    single.delete();
    frame = find(good, 1'b0).copy();
    frame.set_ecn(2'b10);
    single.push_back(frame);
    expect_checker("frames_ect_on_control", single, "", 1, "ECN 10 on a control packet");

    // header stack without TSETH, trimmed by the frame class
    spec = new();
    spec.tsh = 0;
    spec.payload_length = 100;
    frame = build_frame(spec);
    frame.trim(TrimmedDscp);
    if (frame.length() != 98)
      fail($sformatf("Write without TSETH trimmed to %0d bytes", frame.length()));
    spec.opcode = OpWriteImm;
    frame = build_frame(spec);
    frame.trim(TrimmedDscp);
    if (frame.length() != 102)
      fail($sformatf("Write with immediate without TSETH trimmed to %0d bytes", frame.length()));
    spec.tsh = 1;
    frame = build_frame(spec);
    frame.trim(TrimmedDscp);
    if (frame.length() != 110)
      fail($sformatf("Write with immediate trimmed to %0d bytes", frame.length()));

    // input problems
    expect_checker("frames_empty", none, "", 2, "holds no frames");
    single.delete();
    single.push_back(good[0]);
    expect_checker("frames_unparsable", single, "", 2, "does not parse", "12 a tx 0 - 0g11");
    status_of_missing_file();

    foreach (good[index]) if (good[index].icrc_ok()) icrc_checked++;
    if (icrc_checked != good.size()) fail("frames changed by the checks above");
    finish_test();
  end

  function automatic void status_of_missing_file();
    int status = $system($sformatf("python3 %s %s/no_such_dump.txt", script, build_dir));
    if (status != 2) fail($sformatf("checker on a missing dump returned %0d, expected 2", status));
  endfunction

endmodule
