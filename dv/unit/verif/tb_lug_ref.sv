module tb_lug_ref;

  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_ref_pkg::*;
  import lug_ref_model_pkg::*;
  import lug_ref_sw_pkg::*;
  import lug_ref_sb_pkg::*;

  localparam int Planes = 4;
  localparam int PathsPerFlow = 8;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk));

  // settings
  int flows_count = int'(plusarg_int("flows", 6));
  int messages = int'(plusarg_int("messages", 40));
  int drop_ppm = int'(plusarg_int("drop_ppm", 0));
  int ctrl_drop_ppm = int'(plusarg_int("ctrl_drop_ppm", 0));
  int trim_ppm = int'(plusarg_int("trim_ppm", 0));
  int dup_ppm = int'(plusarg_int("dup_ppm", 0));
  int delay_min = int'(plusarg_int("delay_min", 100));
  int delay_max = int'(plusarg_int("delay_max", 100));
  int place_latency = int'(plusarg_int("place_latency", 40));
  int ack_timeout = int'(plusarg_int("ack_timeout", 1500));
  int sack_packets = int'(plusarg_int("sack_packets", 4));
  int sack_timeout = int'(plusarg_int("sack_timeout", 50));
  bit wrap = plusarg_int("wrap", 0) != 0;
  bit access_error = plusarg_int("access_error", 0) != 0;
  bit planted = plusarg_int("planted", 0) != 0;
  longint mpr_shrink_at = plusarg_int("mpr_shrink_at", 0);
  string build_dir = plusarg_string("build_dir", "build/test/verif");

  // host memory of each side
  class host_memory extends lug_ref_mem;
    byte unsigned bytes[longint unsigned];

    virtual function void write(longint unsigned address, bytes_t data);
      foreach (data[index]) bytes[address+index] = data[index];
    endfunction

    virtual function void read(longint unsigned address, int length, ref bytes_t data);
      data = new[length];
      foreach (data[index])
      data[index] = bytes.exists(address + index) ? bytes[address+index] : 8'h00;
    endfunction
  endclass

  class flight;
    lug_tb_frame frame;
    int destination;
    longint due;
  endclass

  // per flow state of the stand-in that the model does not keep
  class stand_in_flow;
    lug_ref_flow active;
    lug_ref_flow passive;
    bit [15:0] evs[PathsPerFlow];
    int planes_of[PathsPerFlow];
    int unreported = 0;
    longint first_unreported = -1;
    bit sack_now = 0;
    longint place_due[$];
    longint place_cum[$];
    longint last_expiry = 0;
    int rsp_cqes_seen = 0;
    longint rsp_cqe_due[$];
    lug_ref_cqe rsp_cqe_queue[$];
    int cqes_delivered = 0;
    int errors_seen = 0;
  endclass

  lug_tb_rng rng = new(64'd1);
  lug_ref_model active;
  lug_ref_scoreboard sb;
  lug_ref_codec codec;
  lug_ref_endpoint endpoints[2];
  host_memory memories[2];
  stand_in_flow flows[$];
  stand_in_flow by_requester_qpn[int];
  stand_in_flow by_responder_qpn[int];
  flight in_fabric[$];
  lug_tb_frame_dump dump;
  longint cycle = 0;
  int rotation[2] = '{0, 0};

  function automatic bit [23:0] qpn_of(int side, int index);
    return side == 0 ? 24'h000100 + 24'(index) : 24'h000800 + 24'(index);
  endfunction

  // flows, half in each direction
  function automatic void build_flows();
    int mtus[3] = '{1024, 2048, 4096};
    for (int index = 0; index < flows_count; index++) begin
      lug_ref_qp_cfg cfg = new();
      stand_in_flow flow = new();
      int side = index % 2;
      cfg.name = $sformatf("flow %0d", index);
      cfg.requester_instance = side;
      cfg.responder_instance = 1 - side;
      cfg.requester_qpn = qpn_of(side, index);
      cfg.responder_qpn = qpn_of(1 - side, index);
      cfg.mtu = mtus[rng.below(3)];
      cfg.mpr_max = index == 0 ? 1 : int'(rng.between(1, 16));
      cfg.imm_ring_log2 = int'(rng.between(0, 3));
      cfg.ack_req_all = rng.below(2);
      cfg.retry_limit = 15;
      cfg.window_base = 64'h1_0000_0000 * (index + 1);
      cfg.window_len = 32'h0100_0000;
      cfg.window_rkey = 32'h0000_1000 + 32'(index);
      cfg.start_psn = wrap ? 24'hff_ff6a - 24'(17 * index) : 24'h0;
      flow.active = active.add_flow(cfg);
      flow.passive = sb.add_flow(cfg);
      for (int path = 0; path < PathsPerFlow; path++) begin
        flow.evs[path] = 16'hc000 | 16'(index << 4) | 16'(path);
        flow.planes_of[path] = path % Planes;
        sb.add_path(flow.passive, flow.planes_of[path], flow.evs[path], PathGood);
      end
      sb.set_retry_bound(flow.passive, ack_timeout, 1, 4, 8 * ack_timeout, 20_000);
      flows.push_back(flow);
      by_requester_qpn[(side<<24)|int'(cfg.requester_qpn)] = flow;
      by_responder_qpn[((1-side)<<24)|int'(cfg.responder_qpn)] = flow;
    end
  endfunction

  // messages with unaligned remote addresses; one bad rkey when asked
  function automatic void post_messages();
    foreach (flows[index]) begin
      lug_ref_qp_cfg   cfg = flows[index].active.cfg;
      longint unsigned remote = cfg.window_base + rng.below(64);
      longint unsigned local_address = 64'h8000_0000 + 64'h0100_0000 * index;
      for (int count = 0; count < messages; count++) begin
        lug_ref_wqe wqe = new();
        bytes_t data;
        int choice = rng.below(6);
        int length;
        case (choice)
          0: length = 0;
          1: length = int'(rng.between(1, 64));
          2: length = cfg.mtu - 1 + int'(rng.below(3));
          default: length = int'(rng.between(1, 3 * cfg.mtu + 100));
        endcase
        wqe.opcode = rng.below(10) < 3 ? WqeOpWriteImm : WqeOpWrite;
        wqe.wr_id = {32'(index), 32'(count)};
        wqe.local_addr = local_address;
        wqe.length = length;
        wqe.remote_va = remote;
        wqe.rkey = cfg.window_rkey;
        if (access_error && index == 1 && count == messages / 2) wqe.rkey = ~cfg.window_rkey;
        wqe.imm = 32'(rng.next());
        data = new[length];
        foreach (data[offset]) data[offset] = 8'(rng.next());
        memories[cfg.requester_instance].write(local_address, data);
        void'(active.post(flows[index].active, wqe, data));
        void'(sb.model.post(flows[index].passive, wqe, data));
        remote += length + rng.below(200);
        local_address += length + rng.below(64);
      end
    end
  endfunction

  // fabric: random delay, so frames reorder, with drops, trims and copies
  function automatic void send(int side, lug_tb_frame frame, bit is_data);
    if (dump != null) dump.record(cycle, side == 0 ? "a" : "b", "tx", frame.plane, frame);
    sb.on_frame(side, 1'b1, frame.plane, frame);
    if (rng.chance(is_data ? drop_ppm : ctrl_drop_ppm)) return;
    if (is_data && frame.can_trim() && rng.chance(trim_ppm)) begin
      frame = frame.copy();
      frame.trim(6'd8);
    end
    enter_fabric(frame, 1 - side);
    if (is_data && rng.chance(dup_ppm)) enter_fabric(frame.copy(), 1 - side);
  endfunction

  function automatic void enter_fabric(lug_tb_frame frame, int destination);
    flight item = new();
    item.frame = frame;
    item.destination = destination;
    item.due = cycle + rng.between(delay_min, delay_max);
    in_fabric.push_back(item);
  endfunction

  function automatic void deliver_due();
    for (int index = 0; index < in_fabric.size(); index++) begin
      if (in_fabric[index].due > cycle) continue;
      begin
        flight item = in_fabric[index];
        in_fabric.delete(index);
        index--;
        if (dump != null)
          dump.record(cycle, item.destination == 0 ? "a" : "b", "rx", item.frame.plane, item.frame);
        sb.on_frame(item.destination, 1'b0, item.frame.plane, item.frame);
        receive(item.destination, item.frame);
      end
    end
  endfunction

  // the stand-in's receive side
  function automatic void receive(int side, lug_tb_frame frame);
    lug_ref_header header = new();
    frame_kind_e   kind = codec.decode_header(frame, header);
    stand_in_flow  flow;
    case (kind)
      FrameData: begin
        lug_ref_packet packet = codec.decode_data(frame, header);
        arrival_e outcome;
        flow = by_responder_qpn[(side<<24)|int'(header.dest_qpn)];
        packet.plane = frame.plane;
        outcome = active.arrive(flow.active, packet, cycle);
        case (outcome)
          ArrivalTrimmed: send_nack(flow, packet, ReasonTrimmed);
          ArrivalBeyond: send_nack(flow, packet, ReasonResource);
          ArrivalAccess: send_nack(flow, packet, ReasonAccess);
          ArrivalDuplicate: flow.sack_now = 1;
          default: begin
            memories[side].write(packet.va, packet.payload);
            note_change(flow);
            flow.unreported++;
            flow.place_due.push_back(cycle + place_latency);
            flow.place_cum.push_back(flow.active.rsp_cum);
          end
        endcase
        while (flow.rsp_cqes_seen < flow.active.responder_cqes.size()) begin
          flow.rsp_cqe_due.push_back(flow.active.rsp_cum);
          flow.rsp_cqes_seen++;
        end
      end
      FrameSack: begin
        flow = by_requester_qpn[(side<<24)|int'(header.dest_qpn)];
        active.apply_sack(flow.active, codec.decode_sack(frame, header), cycle);
      end
      FrameNack: begin
        flow = by_requester_qpn[(side<<24)|int'(header.dest_qpn)];
        active.apply_nack(flow.active, codec.decode_nack(frame, header), cycle);
      end
      default: fail($sformatf("stand-in got a frame of kind %s", kind.name()));
    endcase
  endfunction

  function automatic void note_change(stand_in_flow flow);
    if (flow.first_unreported < 0) flow.first_unreported = cycle;
  endfunction

  function automatic void send_nack(stand_in_flow flow, lug_ref_packet packet, bit [3:0] reason);
    lug_ref_nack nack = active.make_nack(flow.active, packet, reason);
    int side = flow.active.cfg.responder_instance;
    nack.plane = packet.plane;
    nack.ev = packet.ev;
    send(side, codec.encode_nack(nack, 6'd46, endpoints[side], endpoints[1-side]), 1'b0);
  endfunction

  function automatic void send_sack(stand_in_flow flow);
    lug_ref_sack sack = active.make_sack(flow.active);
    int side = flow.active.cfg.responder_instance;
    sack.plane = int'(rng.below(Planes));
    sack.ev = 16'(rng.next());
    send(side, codec.encode_sack(sack, 6'd46, endpoints[side], endpoints[1-side]), 1'b0);
    flow.unreported = 0;
    flow.first_unreported = -1;
    flow.sack_now = 0;
  endfunction

  // responder timers: placement, coalescing, completions; a shrink of the
  // advertised MPR and its return when asked
  function automatic void responder_step(stand_in_flow flow);
    if (mpr_shrink_at > 0 && (cycle == mpr_shrink_at || cycle == 3 * mpr_shrink_at)) begin
      flow.active.rsp_mpr = cycle == mpr_shrink_at ? 1 : flow.active.cfg.mpr_max;
      flow.sack_now = 1;
    end
    while (flow.place_due.size() > 0 && flow.place_due[0] <= cycle) begin
      void'(flow.place_due.pop_front());
      active.place_through(flow.active, flow.place_cum.pop_front());
      note_change(flow);
    end
    while (flow.rsp_cqe_due.size() > 0 && flow.rsp_cqe_due[0] <= flow.active.rsp_placed) begin
      lug_ref_cqe cqe = flow.active.responder_cqes.pop_front();
      void'(flow.rsp_cqe_due.pop_front());
      flow.rsp_cqes_seen--;
      sb.on_cqe(flow.active.cfg.responder_instance, cqe);
    end
    if (flow.sack_now || flow.unreported >= sack_packets ||
        (flow.first_unreported >= 0 && cycle - flow.first_unreported >= sack_timeout))
      send_sack(flow);
  endfunction

  // requester timers and completions
  function automatic void requester_step(stand_in_flow flow);
    longint since = flow.active.last_progress > flow.last_expiry ? flow.active.last_progress :
        flow.last_expiry;
    if (!active.requester_idle(flow.active) && cycle - since > ack_timeout) begin
      active.timeout(flow.active);
      flow.last_expiry = cycle;
      flow.sack_now = 1;
    end
    while (flow.active.requester_cqes.size() > 0) begin
      lug_ref_cqe cqe = flow.active.requester_cqes.pop_front();
      flow.cqes_delivered++;
      if (cqe.status != StatusSuccess) flow.errors_seen++;
      sb.on_cqe(flow.active.cfg.requester_instance, cqe);
    end
  endfunction

  // one packet per side per cycle, round robin over the side's flows
  function automatic void transmit_step(int side);
    for (int turn = 0; turn < flows.size(); turn++) begin
      int index = (rotation[side] + turn) % flows.size();
      stand_in_flow flow = flows[index];
      lug_ref_packet packet;
      int path;
      if (flow.active.cfg.requester_instance != side) continue;
      packet = active.next_packet(flow.active, cycle);
      if (packet == null) continue;
      path = int'(rng.below(PathsPerFlow));
      packet.plane = flow.planes_of[path];
      packet.ev = flow.evs[path];
      packet.ts = 32'(cycle);
      send(side, codec.encode_data(
           packet, packet.rtx ? 6'd12 : 6'd10, endpoints[side], endpoints[1-side]), 1'b1);
      rotation[side] = index + 1;
      return;
    end
  endfunction

  function automatic bit finished();
    if (in_fabric.size() != 0) return 0;
    foreach (flows[index]) begin
      if (!active.requester_idle(flows[index].active)) return 0;
      if (flows[index].rsp_cqe_due.size() != 0 || flows[index].place_due.size() != 0) return 0;
    end
    return 1;
  endfunction

  // results that do not come from the model
  function automatic void independent_checks();
    foreach (flows[index]) begin
      stand_in_flow flow = flows[index];
      lug_ref_qp_cfg cfg = flow.active.cfg;
      int expected_errors = access_error && index == 1 ? 1 : 0;
      if (flow.cqes_delivered != messages)
        fail($sformatf(
             "%s: %0d requester CQEs for %0d messages", cfg.name, flow.cqes_delivered, messages));
      if (expected_errors == 0 && flow.errors_seen != 0)
        fail($sformatf("%s: %0d error CQEs", cfg.name, flow.errors_seen));
      if (expected_errors != 0 && !flow.active.error)
        fail($sformatf("%s: the bad rkey did not put the flow in error", cfg.name));
      foreach (flow.active.msgs[position]) begin
        lug_ref_msg msg = flow.active.msgs[position];
        bytes_t seen;
        if (msg.status != StatusSuccess) continue;
        memories[cfg.responder_instance].read(msg.wqe.remote_va, int'(msg.wqe.length), seen);
        foreach (seen[offset])
        if (seen[offset] != msg.data[offset]) begin
          fail($sformatf(
               "%s: message %0d byte %0d differs at the responder", cfg.name, position, offset));
          break;
        end
      end
    end
  endfunction

  // each planted fault must be reported by the scoreboard
  task automatic planted_faults();
    stand_in_flow flow = flows[0];
    lug_ref_flow passive = flow.passive;
    lug_ref_qp_cfg cfg = passive.cfg;
    int requester = cfg.requester_instance;
    int responder = cfg.responder_instance;
    lug_ref_packet packet;
    lug_ref_sack sack;
    lug_ref_nack nack;
    lug_ref_cqe cqe;
    bytes_t data;
    int length;

    sb.log.fatal = 0;

    // a packet at the edge, for a message posted only to the passive side
    length = int'(passive.edge_seq - passive.posted_end + 1) * cfg.mtu;
    begin
      lug_ref_wqe wqe = new();
      wqe.length = length;
      wqe.remote_va = cfg.window_base;
      wqe.rkey = cfg.window_rkey;
      data = new[length];
      void'(sb.model.post(passive, wqe, data));
    end
    packet = sb.model.expected_packet(passive, passive.edge_seq);
    passive.next_new = passive.edge_seq;
    packet.plane = flow.planes_of[0];
    packet.ev = flow.evs[0];
    expect_report("edge", requester, codec.encode_data(
                  packet, 6'd10, endpoints[requester], endpoints[responder]));

    // a retransmission with one payload byte changed
    packet = sb.model.expected_packet(passive, 0);
    if (packet.payload.size() == 0)
      packet = sb.model.expected_packet(passive, passive.posted_end - 2);
    packet.plane = flow.planes_of[0];
    packet.ev = flow.evs[0];
    packet.rtx = 1;
    packet.attempt = 4'd15;
    packet.payload[0] = ~packet.payload[0];
    expect_report("payload", requester, codec.encode_data(
                  packet, 6'd12, endpoints[requester], endpoints[responder]));

    // a path the flow does not have, and a denied one
    packet = sb.model.expected_packet(passive, 0);
    packet.rtx = 1;
    packet.attempt = 4'd15;
    packet.plane = 0;
    packet.ev = 16'h0bad;
    expect_report("not a path", requester, codec.encode_data(
                  packet, 6'd12, endpoints[requester], endpoints[responder]));
    sb.add_path(passive, 1, 16'h0bad, PathDenied);
    packet.plane = 1;
    packet.attempt = 4'd14;
    expect_report("state 2", requester, codec.encode_data(
                  packet, 6'd12, endpoints[requester], endpoints[responder]));

    // a SACK for a PSN that never arrived
    sack = new();
    sack.dest_qpn = cfg.requester_qpn;
    sack.cum_ack = sb.model.psn_of(passive, passive.rsp_cum);
    sack.placed = sack.cum_ack;
    sack.base = sack.cum_ack;
    sack.bitmap = 64'h2;
    sack.mpr = 8'(passive.rsp_mpr);
    sack.imm_limit = 16'(1 << cfg.imm_ring_log2);
    sack.seq = passive.rsp_last_seq + 16'd1;
    expect_report("did not arrive", responder, codec.encode_sack(
                  sack, 6'd46, endpoints[responder], endpoints[requester]));

    // a trimmed NACK without a trimmed arrival
    nack = new();
    nack.dest_qpn = cfg.requester_qpn;
    nack.psn = sb.model.psn_of(passive, 0);
    nack.reason = ReasonTrimmed;
    nack.attempt = 4'd9;
    expect_report("no trimmed arrival", responder, codec.encode_nack(
                  nack, 6'd46, endpoints[responder], endpoints[requester]));

    // completions nobody expects
    cqe = sb.model.requester_cqe(passive, passive.msgs[0], StatusSuccess);
    expect_cqe("placed-through", requester, cqe);
    cqe = new();
    cqe.kind = CqeKindResponder;
    cqe.qpn = cfg.responder_qpn;
    expect_cqe("arrived whole", responder, cqe);

    // the packet at the edge is never acknowledged
    sb.set_retry_bound(passive, 1, 1, 1, 1, 10);
    begin
      int count_before = sb.log.count;
      sb.tick(cycle + 1000);
      if (sb.log.count == count_before || !has(sb.log.last_message, "neither acknowledged"))
        fail("planted fault not reported: retry bound");
      else $display("planted fault reported: %s", sb.log.last_message);
    end

    sb.log.fatal = 1;
  endtask

  function automatic bit has(string text, string part);
    for (int index = 0; index + part.len() <= text.len(); index++)
    if (text.substr(index, index + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  function automatic void expect_report(string what, int side, lug_tb_frame frame);
    int count_before = sb.log.count;
    sb.on_frame(side, 1'b1, frame.plane, frame);
    if (sb.log.count == count_before || !has(sb.log.last_message, what))
      fail($sformatf("planted fault not reported: %s (last report: %s)", what, sb.log.last_message
           ));
    else $display("planted fault reported: %s", sb.log.last_message);
  endfunction

  function automatic void expect_cqe(string what, int side, lug_ref_cqe cqe);
    int count_before = sb.log.count;
    sb.on_cqe(side, cqe);
    if (sb.log.count == count_before || !has(sb.log.last_message, what))
      fail($sformatf("planted fault not reported: %s (last report: %s)", what, sb.log.last_message
           ));
    else $display("planted fault reported: %s", sb.log.last_message);
  endfunction

  initial begin
    int status;
    rng.set_seed({$urandom, $urandom});
    active = new("stand-in");
    sb = new("scoreboard", Planes);
    codec = new();
    sb.allowed_errors.push_back(StatusRemoteAccess);
    for (int side = 0; side < 2; side++) begin
      endpoints[side] = new(Planes);
      memories[side]  = new();
      sb.host[side]   = memories[side];
      for (int plane = 0; plane < Planes; plane++) begin
        endpoints[side].mac[plane] = {8'h02, 8'(side), 24'h0, 8'(plane)};
        endpoints[side].gid[plane] = {16'hfd00, 96'h0, 8'(side), 8'(plane)};
      end
    end
    // the stand-in does not skip PSNs, so the passive side can insist on order
    sb.model.strict_new_order = 1;
    void'($system($sformatf("mkdir -p %s", build_dir)));
    dump = new($sformatf("%s/frames.txt", build_dir));

    build_flows();
    post_messages();

    while (!finished()) begin
      @(posedge clk);
      cycle++;
      transmit_step(0);
      transmit_step(1);
      deliver_due();
      foreach (flows[index]) begin
        responder_step(flows[index]);
        requester_step(flows[index]);
      end
      sb.tick(cycle);
    end

    sb.final_check();
    independent_checks();
    $display("%s", sb.report());
    $display("finished after %0d cycles, %0d flows, %0d messages each", cycle, flows.size(),
             messages);
    if (planted) planted_faults();

    dump.close();
    status = $system(
        $sformatf("python3 dv/scripts/check_frames.py %s/frames.txt --trimmed-dscp 8", build_dir));
    if (status != 0) fail($sformatf("frame checker returned %0d", status));
    finish_test();
  end

endmodule
