module top_tb;

  import lug_tb_pkg::*;
  import lug_tb_frame_pkg::*;
  import lug_tb_fabric_pkg::*;
  import lug_tb_axi_pkg::*;
  import lug_ref_pkg::*;
  import lug_ref_model_pkg::*;
  import lug_ref_sw_pkg::*;
  import lug_ref_sb_pkg::*;

  localparam int Planes = int'(lug_cfg_pkg::NumPlanes);
  localparam int Sides = 2;
  localparam int RequesterCq = 0;
  localparam int ResponderCq = 1;
  localparam int CqLog2 = 12;
  localparam int SqLog2 = 8;
  localparam int TickCycles = 64;
  localparam int AckTimeoutTicks = 64;
  localparam int AckLinear = 4;
  localparam int AckCapTicks = 1024;
  localparam bit [31:0] WindowLength = 32'h0100_0000;

  tb_top #(.WatchdogCycles(400_000)) u_top ();

  // plane taps
  lug_ref_tap #(
      .Planes  (Planes),
      .Instance(0),
      .Transmit(1'b1)
  ) u_tap_a_tx (
      .clk_i   (u_top.clk),
      .rst_ni  (u_top.rst_a_n),
      .tdata_i (u_top.a_tx_tdata),
      .tkeep_i (u_top.a_tx_tkeep),
      .tlast_i (u_top.a_tx_tlast),
      .tuser_i ('0),
      .tvalid_i(u_top.a_tx_tvalid),
      .tready_i(u_top.a_tx_tready)
  );

  lug_ref_tap #(
      .Planes  (Planes),
      .Instance(0),
      .Transmit(1'b0)
  ) u_tap_a_rx (
      .clk_i   (u_top.clk),
      .rst_ni  (u_top.rst_a_n),
      .tdata_i (u_top.a_rx_tdata),
      .tkeep_i (u_top.a_rx_tkeep),
      .tlast_i (u_top.a_rx_tlast),
      .tuser_i (u_top.a_rx_tuser),
      .tvalid_i(u_top.a_rx_tvalid),
      .tready_i(u_top.a_rx_tready)
  );

  lug_ref_tap #(
      .Planes  (Planes),
      .Instance(1),
      .Transmit(1'b1)
  ) u_tap_b_tx (
      .clk_i   (u_top.clk),
      .rst_ni  (u_top.rst_b_n),
      .tdata_i (u_top.b_tx_tdata),
      .tkeep_i (u_top.b_tx_tkeep),
      .tlast_i (u_top.b_tx_tlast),
      .tuser_i ('0),
      .tvalid_i(u_top.b_tx_tvalid),
      .tready_i(u_top.b_tx_tready)
  );

  lug_ref_tap #(
      .Planes  (Planes),
      .Instance(1),
      .Transmit(1'b0)
  ) u_tap_b_rx (
      .clk_i   (u_top.clk),
      .rst_ni  (u_top.rst_b_n),
      .tdata_i (u_top.b_rx_tdata),
      .tkeep_i (u_top.b_rx_tkeep),
      .tlast_i (u_top.b_rx_tlast),
      .tuser_i (u_top.b_rx_tuser),
      .tvalid_i(u_top.b_rx_tvalid),
      .tready_i(u_top.b_rx_tready)
  );

  // the software's view of each instance
  class axil_bus extends lug_ref_bus;
    int side;

    function new(int side);
      this.side = side;
    endfunction

    virtual task write32(bit [15:0] address, bit [31:0] data, bit [1:0] expect_resp);
      if (side == 0) u_top.u_axil_a.write32(address, data, expect_resp);
      else u_top.u_axil_b.write32(address, data, expect_resp);
    endtask

    virtual task read32(bit [15:0] address, output bit [31:0] data, input bit [1:0] expect_resp);
      logic [31:0] value;
      if (side == 0) u_top.u_axil_a.read32(address, value, expect_resp);
      else u_top.u_axil_b.read32(address, value, expect_resp);
      data = value;
    endtask

    virtual task wait_cycles(int cycles);
      u_top.wait_cycles(cycles);
    endtask

    virtual function longint now();
      return u_top.cycle;
    endfunction
  endclass

  class backdoor extends lug_ref_mem;
    int side;
    bit host;

    function new(int side, bit host);
      this.side = side;
      this.host = host;
    endfunction

    virtual function void write(longint unsigned address, bytes_t data);
      case ({
        side[0], host
      })
        2'b00:   u_top.u_desc_mem_a.backdoor_write(address, data);
        2'b01:   u_top.u_host_mem_a.backdoor_write(address, data);
        2'b10:   u_top.u_desc_mem_b.backdoor_write(address, data);
        default: u_top.u_host_mem_b.backdoor_write(address, data);
      endcase
    endfunction

    virtual function void read(longint unsigned address, int length, ref bytes_t data);
      byte unsigned values[];
      case ({
        side[0], host
      })
        2'b00:   u_top.u_desc_mem_a.backdoor_read(address, length, values);
        2'b01:   u_top.u_host_mem_a.backdoor_read(address, length, values);
        2'b10:   u_top.u_desc_mem_b.backdoor_read(address, length, values);
        default: u_top.u_host_mem_b.backdoor_read(address, length, values);
      endcase
      data = values;
    endfunction
  endclass

  // one QP pair: QP index qp on both instances, a flow in each direction
  class qp_pair;
    int qp;
    lug_ref_qpc qpc[Sides];
    lug_ref_flow flow[Sides];
    longint unsigned local_next[Sides];
    longint unsigned remote_next[Sides];
  endclass

  // drops the first transmission of one data packet
  class drop_first_send extends lug_tb_frame_filter;
    int direction;
    bit [23:0] qpn;
    bit [23:0] psn;
    bit done = 0;

    virtual function bit drop(int direction, lug_tb_frame frame);
      if (done || direction != this.direction || !frame.is_data() || frame.rtx()) return 0;
      if (frame.dest_qp() != qpn || frame.psn() != psn) return 0;
      done = 1;
      return 1;
    endfunction
  endclass

  // drops every transmission of PSN 0 to the QPs named
  class drop_psn_zero extends lug_tb_frame_filter;
    int direction;
    bit qpns[int];

    virtual function bit drop(int direction, lug_tb_frame frame);
      return direction == this.direction && frame.is_data() && frame.psn() == 0 &&
          qpns.exists(int'(frame.dest_qp()));
    endfunction
  endclass

  // drops the next port status update of one direction once armed
  class drop_port_status extends lug_tb_frame_filter;
    int direction;
    bit armed = 0;
    longint dropped = 0;

    virtual function bit drop(int direction, lug_tb_frame frame);
      if (!armed || direction != this.direction || frame.opcode() != 8'hd0) return 0;
      if (frame.data[RequestOffset] != 8'd2) return 0;
      armed = 0;
      dropped++;
      return 1;
    endfunction
  endclass

  // drops every frame of one direction to the QPs named
  class drop_to_qps extends lug_tb_frame_filter;
    int direction;
    bit qpns[int];

    virtual function bit drop(int direction, lug_tb_frame frame);
      return direction == this.direction && frame.has_bth() && qpns.exists(int'(frame.dest_qp()));
    endfunction
  endclass

  // counts data frames of one direction at one PSN without dropping any
  class count_psn extends lug_tb_frame_filter;
    int direction;
    bit [23:0] psn;
    longint seen = 0;

    virtual function bit drop(int direction, lug_tb_frame frame);
      if (direction == this.direction && frame.is_data() && frame.psn() == psn) seen++;
      return 0;
    endfunction
  endclass

  // drops every frame of one direction while active
  class drop_direction extends lug_tb_frame_filter;
    int direction;
    bit active = 0;
    longint dropped = 0;

    virtual function bit drop(int direction, lug_tb_frame frame);
      if (!active || direction != this.direction) return 0;
      dropped++;
      return 1;
    endfunction
  endclass

  lug_ref_scoreboard sb;
  lug_ref_sw sw[Sides];
  axil_bus buses[Sides];
  qp_pair pairs[int];
  lug_tb_rng rng = new(64'd3);
  string test_name = plusarg_string("test", "smoke");
  string build_dir = plusarg_string("build_dir", "build/test/top");
  bit polling = 0;
  bit ack_every_packet = plusarg_int("ack_all", 0) != 0;
  bit checking = 1;
  longint cqes_discarded = 0;

  // Tests that match CQEs to their WQEs themselves set keep_cqes, and every
  // CQE found then goes to cqes_kept instead of the scoreboard.
  bit keep_cqes = 0;
  lug_ref_cqe cqes_kept[$];
  int cqe_sides[$];
  longint cqe_cycles[$];
  int paths_per_profile[int];
  bit [15:0] profile_ev[int][int];
  int profile_plane[int][int];

  // addresses
  function automatic bit [47:0] local_mac(int side, int plane);
    return {8'h02, 8'h00, 8'h00, 8'(side == 0 ? 8'h0a : 8'h0b), 8'h00, 8'(plane)};
  endfunction

  // one GID on every plane, so a port status update from any plane finds the
  // peer's single GID row
  function automatic bit [127:0] local_gid(int side);
    return {16'hfd00, 96'h0, 8'(side == 0 ? 8'h0a : 8'h0b), 8'h01};
  endfunction

  function automatic bit [63:0] sq_base(int qp);
    return 64'h1000_0000 + 64'h1_0000 * qp;
  endfunction

  function automatic bit [63:0] cq_base(int cq);
    return 64'h0800_0000 + 64'h10_0000 * cq;
  endfunction

  function automatic bit [63:0] window_base(int side, int qp);
    return 64'h40_0000_0000 + 64'h1_0000_0000 * side + 64'h0200_0000 * qp;
  endfunction

  function automatic bit [63:0] source_base(int side, int qp);
    return 64'h20_0000_0000 + 64'h1_0000_0000 * side + 64'h0200_0000 * qp;
  endfunction

  function automatic bit [31:0] window_rkey(int side, int qp);
    return 32'h5000_0000 | (32'(side) << 16) | 32'(qp);
  endfunction

  // control frames drained with a plane that went down
  // The drain monitors probe the framer's egress queues, which a flat netlist
  // does not have, so gate-level runs leave them out and the scoreboard hears
  // of no drained control frame there.
`ifndef LUG_TB_NETLIST
  for (genvar plane = 0; plane < Planes; plane++) begin : g_drain
    lug_ref_drain #(
        .Instance  (0),
        .Plane     (plane),
        .FrameBytes(int'(lug_cfg_pkg::CtrlFrameBytes)),
        .LenW      (lug_framer_pkg::CtrlLenW)
    ) u_drain_a (
        .clk_i      (u_top.clk),
        .rst_ni     (u_top.u_dut_a.u_framer.g_plane[plane].u_egress.rst_ni),
        .plane_up_i (u_top.u_dut_a.u_framer.g_plane[plane].u_egress.plane_up_i),
        .push_i     (u_top.u_dut_a.u_framer.g_plane[plane].u_egress.ctrl_valid_i),
        .pop_i      (u_top.u_dut_a.u_framer.g_plane[plane].u_egress.ctrl_pop),
        .drop_i     (u_top.u_dut_a.u_framer.g_plane[plane].u_egress.drop_ctrl),
        .head_data_i(u_top.u_dut_a.u_framer.g_plane[plane].u_egress.ctrl_head.data),
        .head_len_i (u_top.u_dut_a.u_framer.g_plane[plane].u_egress.ctrl_head.len),
        .head_icrc_i(u_top.u_dut_a.u_framer.g_plane[plane].u_egress.icrc_head)
    );

    lug_ref_drain #(
        .Instance  (1),
        .Plane     (plane),
        .FrameBytes(int'(lug_cfg_pkg::CtrlFrameBytes)),
        .LenW      (lug_framer_pkg::CtrlLenW)
    ) u_drain_b (
        .clk_i      (u_top.clk),
        .rst_ni     (u_top.u_dut_b.u_framer.g_plane[plane].u_egress.rst_ni),
        .plane_up_i (u_top.u_dut_b.u_framer.g_plane[plane].u_egress.plane_up_i),
        .push_i     (u_top.u_dut_b.u_framer.g_plane[plane].u_egress.ctrl_valid_i),
        .pop_i      (u_top.u_dut_b.u_framer.g_plane[plane].u_egress.ctrl_pop),
        .drop_i     (u_top.u_dut_b.u_framer.g_plane[plane].u_egress.drop_ctrl),
        .head_data_i(u_top.u_dut_b.u_framer.g_plane[plane].u_egress.ctrl_head.data),
        .head_len_i (u_top.u_dut_b.u_framer.g_plane[plane].u_egress.ctrl_head.len),
        .head_icrc_i(u_top.u_dut_b.u_framer.g_plane[plane].u_egress.icrc_head)
    );

    initial begin
      wait (sb != null);
      u_drain_a.sink = sb;
      u_drain_b.sink = sb;
    end
  end
`endif

  // background: invariant timer, plane status, CQ polling
  always @(posedge u_top.clk) begin
    if (sb != null) begin
      sb.tick(u_top.cycle);
      for (int plane = 0; plane < Planes; plane++) begin
        sb.set_plane_up(0, plane, u_top.a_plane_up[plane]);
        sb.set_plane_up(1, plane, u_top.b_plane_up[plane]);
      end
    end
  end

  always @(posedge u_top.clk) begin
    if (polling) begin
      for (int side = 0; side < Sides; side++) begin
        foreach (sw[side].cqs[cq]) begin
          automatic lug_ref_cqe found[$];
          sw[side].poll_cq(cq, found);
          foreach (found[index]) begin
            if (keep_cqes) begin
              cqes_kept.push_back(found[index]);
              cqe_sides.push_back(side);
              cqe_cycles.push_back(u_top.cycle);
            end else if (checking) sb.on_cqe(side, found[index]);
            else cqes_discarded++;
          end
        end
      end
    end
  end

  // consumer doorbells, from their own process so polling never waits
  initial begin
    forever begin
      u_top.wait_cycles(16);
      if (!polling) continue;
      for (int side = 0; side < Sides; side++)
      foreach (sw[side].cqs[cq]) if (sw[side].cq_doorbell_due(cq)) sw[side].ring_cq(cq);
    end
  end

  // SACK coalescing timeout written at bring-up
  int sack_timeout_cycles = 512;

  // Tests that set reset_timers keep the reset SACK coalescing and give every
  // QP the context's timer defaults. The tick stays at TickCycles, as for
  // the path and window settings of every test, so the defaults are
  // converted to the same time in those ticks.
  bit reset_timers = 0;

  // bring-up of both instances after a reset
  task automatic bring_up(int side);
    sw[side].check_id();
    sw[side].setup_globals(.tick_cycles(16'(TickCycles)), .ack_linear(8'(AckLinear)),
                           .ack_cap(16'(AckCapTicks)), .sack_timeout(16'(sack_timeout_cycles)),
                           .coalescing(!reset_timers));
    for (int plane = 0; plane < Planes; plane++)
      sw[side].set_plane_addr(plane, local_mac(side, plane), local_gid(side));
    for (int plane = 0; plane < Planes; plane++)
      sw[side].write_peer_addr(0, plane, local_mac(1 - side, plane), local_gid(1 - side));
    sw[side].write_peer_gid(0, local_gid(1 - side));
    sw[side].write_cc_profile(0);
    sw[side].write_cq(RequesterCq, cq_base(RequesterCq), CqLog2);
    sw[side].write_cq(ResponderCq, cq_base(ResponderCq), CqLog2);
    foreach (paths_per_profile[profile])
      for (int path = 0; path < 64; path++)
        if (path < paths_per_profile[profile])
          sw[side].write_path_entry(profile, path, profile_ev[profile][path],
                                    profile_plane[profile][path]);
        else sw[side].write_path_entry(profile, path, 16'h0, 0, 1'b0);
    sw[side].enable();
  endtask

  // a path profile: paths spread over the planes given
  function automatic void define_profile(int profile, int paths, int first_plane, int planes_used);
    paths_per_profile[profile] = paths;
    for (int path = 0; path < paths; path++) begin
      profile_ev[profile][path] = 16'hc000 | 16'(profile << 8) | 16'(path);
      profile_plane[profile][path] = first_plane + path % planes_used;
    end
  endfunction

  task automatic reset_all(int cycles = 8);
    polling = 0;
    u_top.reset_both(cycles);
    sb.drop_flows();
    pairs.delete();
    for (int side = 0; side < Sides; side++) sw[side].forget();
  endtask

  // QP contexts on both sides, path states, ready, and the two flows
  task automatic setup_pair(int qp, bit [1:0] mtu, int profile, int mpr_max = 16, int imm_log2 = 3,
                            int retry_limit = 7, int ack_timeout = AckTimeoutTicks,
                            int init_window_kb = 0, int packet_timeout = 0,
                            int start_psn_ab = 0, int start_psn_ba = 0,
                            int resource_retry_limit = 7, int requester_cq = RequesterCq);
    qp_pair pair = new();
    psn_t start_psn[Sides] = '{psn_t'(start_psn_ab), psn_t'(start_psn_ba)};
    pair.qp = qp;
    for (int side = 0; side < Sides; side++) begin
      lug_ref_qpc settings = new();
      settings.dest_qpn = sw[1-side].qpn(qp);
      settings.mtu = mtu;
      settings.peer = 16'h0;
      settings.path_profile = 5'(profile);
      settings.cc_profile = 4'h0;
      settings.retry_limit = 4'(retry_limit);
      settings.sq_base = sq_base(qp);
      settings.sq_log2 = 4'(SqLog2);
      settings.req_cq = 16'(side == 0 ? requester_cq : RequesterCq);
      settings.resp_cq = 16'(ResponderCq);
      settings.imm_ring_base = 16'(qp << imm_log2);
      settings.mpr_max = 5'(mpr_max);
      settings.imm_ring_log2 = 4'(imm_log2);
      settings.window_base = window_base(side, qp);
      settings.window_len = WindowLength;
      settings.window_rkey = window_rkey(side, qp);
      if (reset_timers) begin
        settings.ack_timeout = sw[side].default_ticks(QpcAckTimeoutDefault, TickCycles);
        settings.pkt_timeout = sw[side].default_ticks(QpcPktTimeoutDefault, TickCycles);
      end else begin
        settings.ack_timeout = 16'(ack_timeout);
        settings.pkt_timer = packet_timeout != 0;
        settings.pkt_timeout = 16'(packet_timeout);
      end
      settings.init_window_kb = 16'(init_window_kb);
      settings.tx_start_psn = start_psn[side];
      settings.rx_start_psn = start_psn[1-side];
      settings.resource_retry_limit = 8'(resource_retry_limit);
      settings.ack_req_all = ack_every_packet;
      pair.qpc[side] = settings;
      pair.local_next[side] = source_base(side, qp);
      pair.remote_next[side] = window_base(1 - side, qp);
    end
    fork
      program_qp(pair, 0, profile);
      program_qp(pair, 1, profile);
    join
    for (int side = 0; side < Sides; side++) begin
      lug_ref_qp_cfg cfg = new();
      cfg.name = $sformatf("qp %0d %s", qp, side == 0 ? "a>b" : "b>a");
      cfg.mtu = pair.qpc[side].mtu_bytes();
      cfg.mpr_max = mpr_max;
      cfg.imm_ring_log2 = imm_log2;
      cfg.ack_req_all = ack_every_packet;
      cfg.retry_limit = retry_limit;
      cfg.requester_instance = side;
      cfg.responder_instance = 1 - side;
      cfg.requester_qpn = sw[side].qpn(qp);
      cfg.responder_qpn = sw[1-side].qpn(qp);
      cfg.window_base = window_base(1 - side, qp);
      cfg.window_len = WindowLength;
      cfg.window_rkey = window_rkey(1 - side, qp);
      cfg.start_psn = start_psn[side];
      pair.flow[side] = sb.add_flow(cfg);
      for (int path = 0; path < paths_per_profile[profile]; path++)
      sb.add_path(pair.flow[side], profile_plane[profile][path], profile_ev[profile][path],
                  PathGood);
      sb.set_retry_bound(pair.flow[side], int'(pair.qpc[side].ack_timeout), TickCycles,
                         AckLinear, AckCapTicks, 20_000);
    end
    for (int side = 0; side < Sides; side++) sw[side].qp_state(qp, QpStateReady);
    pairs[qp] = pair;
    polling   = 1;
  endtask

  // QpReady returns every path of the QP to GOOD, so tests with many QPs
  // and paths may leave the path state writes out
  bit ready_sets_paths = 0;

  task automatic program_qp(qp_pair pair, int side, int profile);
    sw[side].write_qpc(pair.qp, pair.qpc[side]);
    if (!ready_sets_paths)
      for (int path = 0; path < paths_per_profile[profile]; path++)
        sw[side].write_path_state(pair.qp, path, PathGood);
  endtask

  // one Write or WriteIMM with random data; the doorbell is separate
  function automatic lug_ref_msg post(int side, int qp, int length, bit imm, int gap = 0);
    qp_pair pair = pairs[qp];
    lug_ref_wqe wqe = new();
    bytes_t data = new[length];
    bit [63:0] word;
    foreach (data[index]) begin
      if (index % 8 == 0) word = rng.next();
      data[index] = word[8*(index%8)+:8];
    end
    wqe.opcode = imm ? WqeOpWriteImm : WqeOpWrite;
    wqe.wr_id = rng.next();
    wqe.local_addr = pair.local_next[side] + rng.below(64);
    wqe.length = length;
    wqe.remote_va = pair.remote_next[side] + gap;
    wqe.rkey = window_rkey(1 - side, qp);
    wqe.imm = 32'(rng.next());
    if (wqe.remote_va + length > window_base(1 - side, qp) + WindowLength) begin
      wqe.remote_va = window_base(1 - side, qp) + gap;
      pair.local_next[side] = source_base(side, qp);
    end
    pair.local_next[side]  = wqe.local_addr + length;
    pair.remote_next[side] = wqe.remote_va + length;
    sw[side].host.write(wqe.local_addr, data);
    sw[side].post_wqe(qp, wqe);
    return sb.model.post(pair.flow[side], wqe, data);
  endfunction

  function automatic int random_length(int mtu);
    case (rng.below(
        6
    ))
      0: return 0;
      1: return int'(rng.between(1, 63));
      2: return mtu - 1 + int'(rng.below(3));
      default: return int'(rng.between(64, 3 * mtu + 200));
    endcase
  endfunction

  // messages not yet completed, as the model sees them
  function automatic int open_messages(int side, int qp);
    lug_ref_flow flow = pairs[qp].flow[side];
    return flow.msgs.size() - flow.oldest_open + flow.requester_cqes.size();
  endfunction

  function automatic bit all_done();
    foreach (sb.model.flows[id]) begin
      lug_ref_flow flow = sb.model.flows[id];
      if (flow.oldest_open != flow.msgs.size() || flow.requester_cqes.size() != 0 ||
          (flow.responder_cqes.size() != 0 && !flow.rsp_closed))
        return 0;
    end
    return 1;
  endfunction

  task automatic wait_done(longint limit);
    longint start = u_top.cycle;
    while (!all_done()) begin
      if (u_top.cycle - start > limit) begin
        fail($sformatf("traffic not complete after %0d cycles", limit));
        foreach (sb.model.flows[id]) begin
          lug_ref_flow flow = sb.model.flows[id];
          if (flow.oldest_open != flow.msgs.size() || flow.requester_cqes.size() != 0)
            $display(
                "%s: %0d of %0d messages open, cum %06h placed %06h next %06h",
                flow.cfg.name,
                flow.msgs.size() - flow.oldest_open,
                flow.msgs.size(),
                sb.model.psn_of(
                    flow, flow.cum
                ),
                sb.model.psn_of(
                    flow, flow.placed
                ),
                sb.model.psn_of(
                    flow, flow.next_new
                )
            );
        end
        return;
      end
      u_top.wait_cycles(16);
    end
  endtask

  // A CQ error means that a CQE was dropped, which the CQE checks alone may
  // miss when the dropped CQEs were error or flush CQEs.
  task automatic check_events(int side);
    bit [31:0] count;
    sw[side].read(RegEvtCount, count);
    for (int index = 0; index < int'(count); index++) begin
      lug_ref_event entry;
      sw[side].read_event(entry);
      if (entry.code == 4'h3)
        fail($sformatf(
             "side %0d: CQ error event for CQ %0d, info %0d", side, entry.index, entry.info));
    end
  endtask

  // the fabric and the memories settle, then every check runs
  task automatic finish(bit expect_all_complete = 1);
    u_top.wait_cycles(2000);
    for (int side = 0; side < Sides; side++) check_events(side);
    sb.final_check(expect_all_complete);
    u_top.report();
    $display("%s", sb.report());
    if (cqes_discarded != 0) $display("CQEs discarded across resets: %0d", cqes_discarded);
    u_top.check_dump(sw[0].dscp_trim);
    $display("simulated %0d cycles", u_top.cycle);
    finish_test();
  endtask

  task automatic start();
    void'($system($sformatf("mkdir -p %s", build_dir)));
    u_top.open_dump($sformatf("%s/frames.txt", build_dir));
    u_top.wait_cycles(4);
    u_top.reset_both(8);
    u_top.wait_cycles(4);
    fork
      bring_up(0);
      bring_up(1);
    join
  endtask

  `include "top_tests.svh"
  `include "top_loss_tests.svh"
  `include "top_sack_race_tests.svh"
  `include "top_snap_race_tests.svh"
  `include "top_review_tests.svh"
  `include "top_cover_tests.svh"
  `include "top_vcov_tests.svh"
  `include "top_mixed_tests.svh"
  `include "top_recovery_tests.svh"
  `include "top_steer_tests.svh"
  `include "top_perf_tests.svh"
  `include "top_sack_latency_tests.svh"
  `include "top_port_state_tests.svh"
  `include "top_port_flow_tests.svh"
  `include "top_port_reuse_tests.svh"
  `include "top_port_reset_loop_tests.svh"

  initial begin
    rng.set_seed({$urandom, $urandom});
    sb = new("scoreboard", Planes);
    sb.model.strict_new_order = 0;
    for (int side = 0; side < Sides; side++) begin
      automatic backdoor desc = new(side, 1'b0);
      automatic backdoor host = new(side, 1'b1);
      buses[side] = new(side);
      sw[side] =
          new($sformatf("software %s", side == 0 ? "a" : "b"), buses[side], desc, host, Planes);
      sw[side].qpn_base = side == 0 ? 24'h000100 : 24'h000800;
      sb.host[side] = host;
      sw[side].dscp_data = 6'(plusarg_int("dscp_data", 10));
      sw[side].dscp_rtx = 6'(plusarg_int("dscp_rtx", 12));
      sw[side].dscp_ctrl = 6'(plusarg_int("dscp_ctrl", 46));
      sw[side].dscp_trim = 6'(plusarg_int("dscp_trim", 8));
    end
    sb.dscp_data = sw[0].dscp_data;
    sb.dscp_rtx = sw[0].dscp_rtx;
    sb.dscp_ctrl = sw[0].dscp_ctrl;
    sb.codec.trimmed_dscp = sw[0].dscp_trim;
    u_top.u_fabric.model.trimmed_dscp = sw[0].dscp_trim;
    u_tap_a_tx.sink = sb;
    u_tap_a_rx.sink = sb;
    u_tap_b_tx.sink = sb;
    u_tap_b_rx.sink = sb;
    run_test(test_name);
  end

endmodule
