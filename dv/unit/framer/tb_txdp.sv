module tb_txdp;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tb_pkg::*;
  import lug_tb_axi_pkg::*;
  import tb_txdp_pkg::*;

  localparam longint unsigned HostBase = 64'h0000_0001_0000_0000;
  localparam int HostBytes = 65536;
  localparam longint unsigned ErrBase = 64'h0000_0002_0000_0000;
  localparam int NumTestQps = 8;
  localparam int NumTestPeers = 4;
  localparam int PeerRows = NumPeers * 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [TsW-1:0] now = '0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk));

  // settings
  string mode = plusarg_string("mode", "random");
  int packets = int'(plusarg_int("packets", 300));
  int reset_test = int'(plusarg_int("reset", 1));
  int mem_latency = int'(plusarg_int("mem_latency", 200));
  int mem_jitter = int'(plusarg_int("mem_jitter", 100));
  int tready_ppm = int'(plusarg_int("tready_ppm", 700_000));
  int cmd_ppm = int'(plusarg_int("cmd_ppm", 700_000));
  int err_every = int'(plusarg_int("err_every", 40));
  string dump_path = plusarg_string("dump", "");
  lug_tb_rng rng = new(64'd1);

  // DUT
  glb_cfg_t glb;
  plane_addr_t [NumPlanes-1:0] local_addr;
  logic [NumPlanes-1:0] plane_up;

  logic fetch_cfg_valid;
  logic fetch_cfg_ready;
  logic fetch_rsp_valid;
  cfg_rsp_t fetch_rsp;
  logic framer_cfg_valid;
  logic framer_cfg_ready;
  logic framer_rsp_valid;
  cfg_rsp_t framer_rsp;
  cfg_req_t cfg_req;

  logic qp_evt_valid;
  logic fetch_evt_ready;
  logic framer_evt_ready;
  qp_state_evt_t qp_evt;

  logic cmd_valid;
  logic cmd_ready;
  tx_cmd_t cmd;
  logic fr_cmd_valid;
  logic fr_cmd_ready;
  tx_cmd_t fr_cmd;
  logic ctrl_valid;
  logic ctrl_ready;
  ctrl_req_t ctrl;

  logic buf_rd_valid;
  logic [LineW-1:0] buf_rd_line;
  logic buf_rd_free;
  logic [DpW-1:0] buf_rd_data;
  logic [lug_fetch_pkg::PbufBanks-1:0] buf_fill_valid;
  logic [lug_fetch_pkg::PbufBanks-1:0][LineW-1:0] buf_fill_line;
  logic [1:0] line_ret;
  logic pin_release;
  logic tag_valid;
  line_tag_t tag;
  logic [NumPlanes-1:0] egress_high;

  logic err_valid;
  logic err_ready;
  err_req_t err;

  logic [HostIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [HostIdW-1:0] rid;
  logic [DpW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic [NumPlanes-1:0][PlaneW-1:0] tdata;
  logic [NumPlanes-1:0][PlaneKeepW-1:0] tkeep;
  logic [NumPlanes-1:0] tlast;
  logic [NumPlanes-1:0] tvalid;
  logic [NumPlanes-1:0] tready;

  lug_fetch u_fetch (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .now_i              (now),
      .glb_i              (glb),
      .cfg_req_valid_i    (fetch_cfg_valid),
      .cfg_req_ready_o    (fetch_cfg_ready),
      .cfg_req_i          (cfg_req),
      .cfg_rsp_valid_o    (fetch_rsp_valid),
      .cfg_rsp_o          (fetch_rsp),
      .qp_evt_valid_i     (qp_evt_valid),
      .qp_evt_ready_o     (fetch_evt_ready),
      .qp_evt_i           (qp_evt),
      .cmd_valid_i        (cmd_valid),
      .cmd_ready_o        (cmd_ready),
      .cmd_i              (cmd),
      .fr_cmd_valid_o     (fr_cmd_valid),
      .fr_cmd_ready_i     (fr_cmd_ready),
      .fr_cmd_o           (fr_cmd),
      .buf_rd_valid_i     (buf_rd_valid),
      .buf_rd_line_i      (buf_rd_line),
      .buf_rd_free_i      (buf_rd_free),
      .buf_rd_data_o      (buf_rd_data),
      .buf_fill_valid_o   (buf_fill_valid),
      .buf_fill_line_o    (buf_fill_line),
      .err_valid_o        (err_valid),
      .err_ready_i        (err_ready),
      .err_o              (err),
      .m_axi_arid_o       (arid),
      .m_axi_araddr_o     (araddr),
      .m_axi_arlen_o      (arlen),
      .m_axi_arsize_o     (arsize),
      .m_axi_arburst_o    (arburst),
      .m_axi_arcache_o    (arcache),
      .m_axi_arprot_o     (arprot),
      .m_axi_arvalid_o    (arvalid),
      .m_axi_arready_i    (arready),
      .m_axi_rid_i        (rid),
      .m_axi_rdata_i      (rdata),
      .m_axi_rresp_i      (rresp),
      .m_axi_rlast_i      (rlast),
      .m_axi_rvalid_i     (rvalid),
      .m_axi_rready_o     (rready)
  );

  lug_framer u_framer (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .now_i              (now),
      .glb_i              (glb),
      .local_addr_i       (local_addr),
      .cfg_req_valid_i    (framer_cfg_valid),
      .cfg_req_ready_o    (framer_cfg_ready),
      .cfg_req_i          (cfg_req),
      .cfg_rsp_valid_o    (framer_rsp_valid),
      .cfg_rsp_o          (framer_rsp),
      .qp_evt_valid_i     (qp_evt_valid),
      .qp_evt_ready_o     (framer_evt_ready),
      .qp_evt_i           (qp_evt),
      .plane_up_i         (plane_up),
      .cmd_valid_i        (fr_cmd_valid),
      .cmd_ready_o        (fr_cmd_ready),
      .cmd_i              (fr_cmd),
      .ctrl_valid_i       (ctrl_valid),
      .ctrl_ready_o       (ctrl_ready),
      .ctrl_i             (ctrl),
      .buf_rd_valid_o     (buf_rd_valid),
      .buf_rd_line_o      (buf_rd_line),
      .buf_rd_free_o      (buf_rd_free),
      .buf_rd_data_i      (buf_rd_data),
      .buf_fill_valid_i   (buf_fill_valid),
      .buf_fill_line_i    (buf_fill_line),
      .line_ret_o         (line_ret),
      .pin_release_o      (pin_release),
      .tag_valid_o        (tag_valid),
      .tag_o              (tag),
      .egress_high_o      (egress_high),
      .tx_tdata_o         (tdata),
      .tx_tkeep_o         (tkeep),
      .tx_tlast_o         (tlast),
      .tx_tvalid_o        (tvalid),
      .tx_tready_i        (tready)
  );

  lug_tb_axi_mem #(
      .DataW(DpW),
      .IdW  (HostIdW),
      .AddrW(AxiAddrW),
      .Name ("host mem")
  ) u_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awcache_i('0),
      .s_axi_awprot_i ('0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (),
      .s_axi_bid_o    (),
      .s_axi_bresp_o  (),
      .s_axi_bvalid_o (),
      .s_axi_bready_i (1'b1),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arcache_i(arcache),
      .s_axi_arprot_i (arprot),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready)
  );

  // ---------------------------------------------------------------------
  // model state
  // ---------------------------------------------------------------------

  bit [23:0] qp_dest[NumTestQps];
  bit [PeerW-1:0] qp_peer[NumTestQps];
  bit qp_ack_all[NumTestQps];
  bit [47:0] peer_mac[PeerRows];
  bit [127:0] peer_gid[PeerRows];

  txdp_expect exp_data[NumPlanes][$];
  txdp_expect exp_ctrl[NumPlanes][$];
  tx_cmd_t cmd_queue[$];
  ctrl_req_t ctrl_queue[$];
  txdp_expect ctrl_pending[$];

  typedef struct {
    tx_cmd_t cmd;
    longint  start;
  } sent_t;
  sent_t sent[$];

  // owner tags as the scheduler keeps them, by first line, with the lap of each line's latest
  // allocation
  logic [LapW-1:0] line_lap[PbufLines];
  int stale_tags = 0;
  typedef struct packed {
    logic               valid;
    logic [IftW-1:0]    ift;
    logic [IftGenW-1:0] gen;
  } owner_t;
  owner_t owner[PbufLines];

  // ring allocations in order, for the tag and free checks
  typedef struct {
    longint start;
    int     lines;
    bit     no_path;
    bit     tag_seen;
  } alloc_t;
  alloc_t alloc_q[$];
  alloc_t free_q[$];
  line_tag_t tag_expected[$];
  bit tag_resident[$];
  int free_index = 0;
  int tags_seen = 0;
  int read_lines_expected = 0;
  longint mem_beats_base = 0;
  int ift_serial = 0;

  // commands of the failed plane, sent again from the host once it is back
  tx_cmd_t lost[$];
  bit plane_failed = 0;
  bit flush_lost = 0;
  bit reset_seen = 0;
  int no_path_cmds = 0;
  int no_path_lines = 0;

  longint alloc_abs = 0;
  int free_lines = PbufLines;
  longint pin_limit[$];
  int pins_expected = 0;
  int pins_seen = 0;
  int lines_returned = 0;
  int err_expected[int];
  int err_seen[int];
  int epoch = 0;
  int generated = 0;
  int ctrl_generated = 0;
  int commands_sent = 0;
  int bursts_expected = 0;
  int errors_injected = 0;
  bit [23:0] next_psn = 24'h000100;
  int err_pages = 0;

  // received counts per plane since the last reset
  int rx_data[NumPlanes];
  int rx_ctrl[NumPlanes];
  longint rx_bytes[NumPlanes];
  int skipped[NumPlanes];
  int overtakes = 0;
  int frames_expected = 0;
  bit allow_skip[NumPlanes];
  int down_plane = 1;

  // link failures under a stalled MAC
  int link_episodes = int'(plusarg_int("episodes", 80));
  bit mac_hold = 0;
  bit mid_frame[NumPlanes];
  int late_offers = 0;
  int episodes_done = 0;

  // resident retransmits on an idle framer, from the command to the first beat
  int rtx_len = 0;
  bit rtx_next = 0;
  int rtx_made = 0;
  longint rtx_cmd_at = -1;
  longint rtx_latency = -1;
  int max_rtx_latency = int'(plusarg_int("max_rtx_latency", 21));

  // resident retransmits reached by the read sequencer behind commands without a path
  int rtx_back = 0;
  int force_plane = -1;
  bit force_no_path = 0;
  int skip_rounds = int'(plusarg_int("rounds", 24));
  int skip_cmds = int'(plusarg_int("skips", 4));

  // datapath activity
  longint emit_cycles[$];
  real min_load = real'(plusarg_int("min_load_permille", 0)) / 1000.0;
  longint emit_count = 0;
  longint first_emit = -1;
  longint last_emit = 0;
  longint waiting_cycles = 0;
  longint short_cycles = 0;
  longint ready_idle_cycles = 0;
  int b2b_len = int'(plusarg_int("b2b_len", 0));

  lug_tb_frame_pkg::lug_tb_frame_dump dump;

  function automatic wire_ctx_t data_ctx(tx_cmd_t c);
    wire_ctx_t ctx;
    int row = int'(qp_peer[c.qp]) * 4 + int'(c.plane);
    ctx.local_mac = local_addr[c.plane].mac;
    ctx.local_gid = local_addr[c.plane].gid;
    ctx.peer_mac = peer_mac[row];
    ctx.peer_gid = peer_gid[row];
    ctx.dest_qpn = qp_dest[c.qp];
    ctx.ack_req_all = qp_ack_all[c.qp];
    ctx.dscp = c.kind == CmdRtx ? glb.dscp_rtx : glb.dscp_data;
    ctx.hop_limit = glb.hop_limit;
    return ctx;
  endfunction

  function automatic wire_ctx_t ctrl_ctx(ctrl_req_t r);
    wire_ctx_t ctx;
    int peer = r.to_peer ? int'(r.peer) : int'(qp_peer[r.qp]);
    int row = peer * 4 + int'(r.plane);
    ctx.local_mac = local_addr[r.plane].mac;
    ctx.local_gid = local_addr[r.plane].gid;
    ctx.peer_mac = r.swap ? r.dst_mac : peer_mac[row];
    ctx.peer_gid = r.swap ? r.dst_gid : peer_gid[row];
    ctx.dest_qpn = qp_dest[r.qp];
    ctx.ack_req_all = 1'b0;
    ctx.dscp = glb.dscp_ctrl;
    ctx.hop_limit = glb.hop_limit;
    return ctx;
  endfunction

  // ---------------------------------------------------------------------
  // configuration bus
  // ---------------------------------------------------------------------

  task automatic cfg_access(input bit to_fetch, input bit to_framer, input bit write,
                            input logic [CfgTableW-1:0] table_id, input int index,
                            input logic [CfgRowW-1:0] wdata, output cfg_rsp_t rsp_fetch,
                            output cfg_rsp_t rsp_framer);
    bit wait_fetch = to_fetch;
    bit wait_framer = to_framer;
    bit got_fetch = !to_fetch;
    bit got_framer = !to_framer;
    int waited = 0;
    cfg_req.unit <= to_framer ? UnitFramer : UnitFetch;
    cfg_req.write <= write;
    cfg_req.table_id <= table_id;
    cfg_req.index <= CfgIndexW'(index);
    cfg_req.wdata <= wdata;
    fetch_cfg_valid <= to_fetch;
    framer_cfg_valid <= to_framer;
    while (!(got_fetch && got_framer)) begin
      @(posedge clk);
      if (fetch_cfg_valid && fetch_cfg_ready) begin
        fetch_cfg_valid <= 1'b0;
        wait_fetch = 0;
        waited = 0;
      end
      if (framer_cfg_valid && framer_cfg_ready) begin
        framer_cfg_valid <= 1'b0;
        wait_framer = 0;
        waited = 0;
      end
      if (fetch_rsp_valid) begin
        if (got_fetch || wait_fetch) fail("fetch answered a request it did not take");
        rsp_fetch = fetch_rsp;
        got_fetch = 1;
      end
      if (framer_rsp_valid) begin
        if (got_framer || wait_framer) fail("framer answered a request it did not take");
        rsp_framer = framer_rsp;
        got_framer = 1;
      end
      waited++;
      if (waited > 64 && !(wait_fetch || wait_framer)) begin
        fail($sformatf("configuration answer later than 64 cycles (table %0h)", table_id));
        break;
      end
    end
  endtask

  task automatic cfg_write(bit to_fetch, bit to_framer, logic [CfgTableW-1:0] table_id, int index,
                           logic [CfgRowW-1:0] wdata);
    cfg_rsp_t a;
    cfg_rsp_t b;
    cfg_access(to_fetch, to_framer, 1'b1, table_id, index, wdata, a, b);
    if (to_fetch && a.err) fail($sformatf("fetch refused a write to table %0h", table_id));
    if (to_framer && b.err) fail($sformatf("framer refused a write to table %0h", table_id));
  endtask

  task automatic configure();
    cfg_rsp_t a;
    cfg_rsp_t b;
    qpc_t qpc;
    glb = '0;
    glb.dscp_data = 6'd26;
    glb.dscp_rtx = 6'd10;
    glb.dscp_ctrl = 6'd46;
    glb.hop_limit = 8'(rng.between(1, 255));
    glb.egress_high_mark = 8'(rng.between(8, 100));
    for (int p = 0; p < NumPlanes; p++) begin
      local_addr[p].mac = {8'h02, 40'(rng.next())};
      local_addr[p].gid = {rng.next(), rng.next()};
    end
    for (int q = 0; q < NumTestQps; q++) begin
      qp_dest[q] = 24'(rng.next());
      qp_peer[q] = PeerW'(rng.below(NumTestPeers) * 3 + 1);
      qp_ack_all[q] = rng.chance(300_000);
      qpc = '0;
      qpc.dest_qpn = qp_dest[q];
      qpc.peer = 16'(qp_peer[q]);
      qpc.ack_req_all = qp_ack_all[q];
      qpc.mtu = Mtu4096;
      qpc.sq_base = rng.next();
      cfg_write(1, 1, TblQpc, q, CfgRowW'(qpc));
    end
    for (int peer = 0; peer < NumPeers; peer++) begin
      for (int p = 0; p < 4; p++) begin
        int row = peer * 4 + p;
        peer_mac[row] = {8'h04, 40'(rng.next())};
        peer_gid[row] = {rng.next(), rng.next()};
        if (peer < NumTestPeers * 3 + 2 && p < NumPlanes)
          cfg_write(0, 1, TblPeerAddr, row, CfgRowW'({peer_gid[row], peer_mac[row]}));
      end
    end

    // read back, bounds and unknown tables
    cfg_access(1, 0, 1'b0, TblQpc, 3, '0, a, b);
    if (a.err || a.rdata != '0) fail("fetch TblQpc read is not an empty row");
    cfg_access(0, 1, 1'b0, TblQpc, 3, '0, a, b);
    qpc = '0;
    qpc.dest_qpn = qp_dest[3];
    qpc.peer = 16'(qp_peer[3]);
    qpc.ack_req_all = qp_ack_all[3];
    if (b.err || b.rdata != CfgRowW'(qpc)) fail("framer TblQpc read-back differs");
    cfg_access(0, 1, 1'b0, TblPeerAddr, 4 * int'(qp_peer[1]) + 1, '0, a, b);
    if (b.err || b.rdata != CfgRowW'({peer_gid[4*qp_peer[1]+1], peer_mac[4*qp_peer[1]+1]}))
      fail("framer TblPeerAddr read-back differs");
    cfg_access(1, 1, 1'b0, TblQpc, NumQp, '0, a, b);
    if (!a.err || !b.err) fail("TblQpc index past the QPs not refused");
    cfg_access(0, 1, 1'b0, TblPeerAddr, PeerRows, '0, a, b);
    if (!b.err) fail("TblPeerAddr index past the table not refused");
    cfg_access(1, 1, 1'b0, TblCcProfile, 0, '0, a, b);
    if (!a.err || !b.err) fail("unknown table not refused");
    cfg_access(1, 1, 1'b0, TblStats, NumPlanes, '0, a, b);
    if (!a.err || !b.err) fail("statistics row past the planes not refused");
  endtask

  // ---------------------------------------------------------------------
  // command and control generators (the scheduler's side)
  // ---------------------------------------------------------------------

  function automatic bit can_alloc(int lines);
    longint limit = 64'h7fff_ffff_ffff_ffff;
    foreach (pin_limit[i]) if (pin_limit[i] < limit) limit = pin_limit[i];
    return free_lines >= lines && alloc_abs + lines <= limit;
  endfunction

  function automatic int pick_len(bit b2b);
    int mtu;
    if (b2b && b2b_len > 0) return b2b_len;
    if (mode == "rtx_latency" || mode == "rtx_skip") return rtx_len;
    if (b2b) begin
      case (rng.below(
          3
      ))
        0: return 256;
        1: return 4096;
        default: return rng.between(200, 1024);
      endcase
    end
    mtu = 1024 << rng.below(3);
    case (rng.below(
        6
    ))
      0: return 0;
      1: return mtu;
      2: return rng.between(1, 64);
      3: return rng.between(1, 300);
      default: return rng.between(0, mtu);
    endcase
  endfunction

  function automatic void payload_of(tx_cmd_t c, ref bytes_t payload);
    byte unsigned values[];
    payload.delete();
    if (c.len == 0) return;
    u_mem.backdoor_read(64'(c.local_addr), int'(c.len), values);
    foreach (values[i]) payload.push_back(values[i]);
  endfunction

  function automatic txdp_expect expect_data(tx_cmd_t c, bit check_payload);
    txdp_expect e = new();
    bytes_t payload;
    payload_of(c, payload);
    e.bytes = data_frame(c, data_ctx(c), payload);
    e.is_data = 1;
    e.check_payload = check_payload;
    e.plane = int'(c.plane);
    e.psn = c.psn;
    e.made = longint'(now);
    e.payload_from = c.imm ? 110 : 106;
    e.payload_to = e.payload_from + int'(c.len);
    return e;
  endfunction

  function automatic void expect_tag(tx_cmd_t c, bit resident);
    line_tag_t t;
    if (c.lines == '0) return;
    t.qp = c.qp;
    t.rtx = c.kind == CmdRtx;
    t.line = c.line;
    t.lap = c.lap;
    t.psn = c.psn;
    t.ift = c.ift;
    t.gen = c.gen;
    tag_expected.push_back(t);
    tag_resident.push_back(resident);
  endfunction

  task automatic gen_command(bit b2b, int index, int my_epoch);
    tx_cmd_t c = '0;
    int len;
    bit linkdrop = mode == "linkdrop";
    bit quiet = linkdrop || mode == "rtx_latency" || mode == "rtx_skip";
    int choice = b2b || quiet ? 0 : rng.below(100);
    longint unsigned addr;
    bit error_cmd = 0;
    int lines;

    // marker commands pass through without a frame
    if (choice >= 95) begin
      c.kind = choice >= 98 ? CmdErr : CmdRelease;
      c.qp   = QpW'(rng.below(NumTestQps));
      cmd_queue.push_back(c);
      generated++;
      return;
    end

    // resident retransmit of a packet whose lines are still in the ring
    if (rtx_next) choice = 90;
    if (choice >= 85 && sent.size() > 0) begin
      sent_t s = rtx_next ? sent[sent.size()-1-rtx_back] : sent[rng.below(sent.size())];
      owner_t o = owner[s.cmd.line];
      if (o.valid && o.ift == s.cmd.ift && o.gen == s.cmd.gen) begin
        c = s.cmd;
        c.kind = CmdRtx;
        c.resident = 1'b1;
        c.attempt = c.attempt + 1'b1;
        c.no_path = !rtx_next && rng.chance(100_000);
        c.ev = 16'(rng.next());
        c.plane = PlaneIdxW'(rng.below(NumPlanes));
        if (force_plane >= 0) c.plane = PlaneIdxW'(force_plane);
        c.ts = now;
        if (plane_failed && c.plane == PlaneIdxW'(down_plane)) c.no_path = 1'b1;
        pin_limit.push_back(s.start + PbufLines);
        pins_expected++;
        if (!c.no_path) begin
          exp_data[c.plane].push_back(expect_data(c, 1));
          frames_expected++;
          expect_tag(c, 1);
        end else begin
          no_path_cmds++;
        end
        cmd_queue.push_back(c);
        generated++;
        rtx_made++;
        return;
      end
    end

    len = pick_len(b2b);
    if (!b2b && !quiet && err_every > 0 && err_pages < 64 && rng.below(err_every) == 0 &&
        len > 0) begin
      error_cmd = 1;
      addr = ErrBase + 64'(err_pages) * 8192 + 64'(rng.below(4096));
      err_pages++;
    end else begin
      addr = HostBase + 64'(rng.below(HostBytes - len));
    end
    lines = len == 0 ? 0 : int'(((addr % DpBytes) + longint'(len) + DpBytes - 1) / DpBytes);

    while (!can_alloc(lines) && epoch == my_epoch) @(posedge clk);
    if (epoch != my_epoch) return;

    c.kind = (!b2b && choice >= 75) ? CmdRtx : CmdData;
    c.qp = QpW'(rng.below(NumTestQps));
    c.psn = next_psn;
    next_psn = next_psn + 24'd1;
    c.last_psn = c.psn + 24'(rng.below(50));
    c.first = rng.chance(500_000);
    c.last = rng.chance(300_000);
    c.imm = rng.chance(300_000);
    c.imm_data = 32'(rng.next());
    c.imm_msn = 16'(rng.next());
    c.msg = MsgW'(rng.next());
    c.offset = 32'(rng.next());
    c.local_addr = AxiAddrW'(addr);
    c.remote_va = rng.next();
    c.rkey = 32'(rng.next());
    c.msg_len = 32'(rng.next());
    c.len = PktLenW'(len);
    c.attempt = c.kind == CmdRtx ? AttemptW'(rng.between(1, 15)) : '0;
    c.ift = IftW'(ift_serial);
    c.gen = IftGenW'(rng.next());
    ift_serial++;
    c.resident = 1'b0;
    c.line = LineW'(alloc_abs % PbufLines);
    c.lap = LapW'(alloc_abs / PbufLines);
    c.lines = (LineW + 1)'(lines);
    c.ts = now;
    c.no_path = !b2b && !quiet && rng.chance(40_000);
    c.path = PathW'(rng.next());
    c.ev = 16'(rng.next());
    c.plane = b2b ? PlaneIdxW'(index % NumPlanes) : PlaneIdxW'(rng.below(NumPlanes));
    if (mode == "preempt") c.plane = '0;
    if (force_plane >= 0) c.plane = PlaneIdxW'(force_plane);
    if (force_no_path) c.no_path = 1'b1;
    if (linkdrop) c.qp = QpW'(rng.below(2));
    if (plane_failed && c.plane == PlaneIdxW'(down_plane)) c.no_path = 1'b1;

    // a lost packet goes again from the host once its plane is back
    if (mode == "nopath" && !plane_failed && lost.size() > 0 &&
        (flush_lost || rng.chance(500_000))) begin
      tx_cmd_t l = lost.pop_front();
      error_cmd = 0;
      c.kind = CmdRtx;
      c.qp = l.qp;
      c.psn = l.psn;
      c.local_addr = l.local_addr;
      c.len = l.len;
      c.lines = l.lines;
      c.attempt = l.attempt;
      c.ift = l.ift;
      c.gen = l.gen;
      c.no_path = 1'b0;
      lines = int'(l.lines);
      while (!can_alloc(lines) && epoch == my_epoch) @(posedge clk);
      if (epoch != my_epoch) return;
      c.line = LineW'(alloc_abs % PbufLines);
      c.lap = LapW'(alloc_abs / PbufLines);
    end

    free_lines -= lines;
    for (int k = 0; k < lines; k++) begin
      owner[(alloc_abs+k)%PbufLines] = '0;
      line_lap[(alloc_abs+k)%PbufLines] = LapW'((alloc_abs + k) / PbufLines);
    end
    begin
      alloc_t a;
      a.start = alloc_abs;
      a.lines = lines;
      a.no_path = c.no_path;
      a.tag_seen = 0;
      if (lines > 0) begin
        alloc_q.push_back(a);
        free_q.push_back(a);
      end
    end
    alloc_abs += lines;
    if (c.no_path) begin
      no_path_cmds++;
      no_path_lines += lines;
      if (mode == "nopath" && c.kind != CmdErr) lost.push_back(c);
    end else begin
      read_lines_expected += lines;
      expect_tag(c, 0);
    end

    if (!c.no_path) begin
      if (error_cmd) begin
        u_mem.add_error(1'b0, (addr / DpBytes) * DpBytes, (addr / DpBytes) * DpBytes, 1);
        errors_injected++;
        if (!err_expected.exists(int'(c.qp))) err_expected[int'(c.qp)] = 0;
        err_expected[int'(c.qp)]++;
      end
      exp_data[c.plane].push_back(expect_data(c, !error_cmd));
      frames_expected++;
      if (!error_cmd) begin
        sent_t s;
        s.cmd   = c;
        s.start = alloc_abs - lines;
        sent.push_back(s);
        if (sent.size() > 64) void'(sent.pop_front());
      end
    end
    cmd_queue.push_back(c);
    generated++;
  endtask

  task automatic gen_ctrl(int plane);
    ctrl_req_t  r = '0;
    txdp_expect e = new();
    r.kind = ctrl_kind_e'(rng.below(5));
    r.qp = QpW'(rng.below(NumTestQps));
    r.plane = PlaneIdxW'(plane);
    r.ev = 16'(rng.next());
    r.psn = next_psn;
    next_psn = next_psn + 24'd1;
    r.to_peer = rng.chance(300_000);
    r.peer = PeerW'(rng.below(NumTestPeers) * 3 + 2);
    r.swap = !r.to_peer && rng.chance(300_000);
    r.dst_mac = {8'h06, 40'(rng.next())};
    r.dst_gid = {rng.next(), rng.next()};
    r.dst_qpn = 24'(rng.next());
    for (int i = 0; i < ExtHdrW / 64; i++) r.ext[64*i+:64] = rng.next();
    e.bytes = ctrl_frame(r, ctrl_ctx(r));
    e.is_data = 0;
    e.plane = plane;
    e.psn = r.psn;
    e.made = longint'(now);
    exp_ctrl[plane].push_back(e);
    frames_expected++;
    ctrl_pending.push_back(e);
    ctrl_queue.push_back(r);
    ctrl_generated++;
  endtask

  task automatic run_traffic(int count);
    bit b2b = mode == "b2b";
    int my_epoch = epoch;
    longint failed_at = 0;
    for (int n = 0; n < count && epoch == my_epoch; n++) begin
      // a plane fails after commit: its commands find no path while the others go on
      if (mode == "nopath" && n == count / 4) begin
        plane_failed = 1;
        plane_up[down_plane] <= 1'b0;
        failed_at = alloc_abs;
      end
      if (mode == "nopath" && n == (3 * count) / 4) begin
        if (alloc_abs - failed_at < 3 * PbufLines)
          fail($sformatf("only %0d lines allocated while the plane was down", alloc_abs - failed_at));
        if (no_path_lines == 0) fail("no lines were allocated to commands without a path");
        plane_failed = 0;
        plane_up[down_plane] <= 1'b1;
      end
      gen_command(b2b, n, my_epoch);
      if (mode == "random" || mode == "planedown" || mode == "nopath" || mode == "linkdrop") begin
        if (rng.chance(150_000)) gen_ctrl(rng.below(NumPlanes));
      end else if (mode == "preempt" && n % 6 == 5) begin
        // the data frames ahead of it are queued whole on a slow plane
        repeat (300) @(posedge clk);
        if (epoch == my_epoch) gen_ctrl(0);
      end
      if (mode == "planedown") begin
        if (n == count / 3) plane_up[down_plane] <= 1'b0;
        if (n == (2 * count) / 3) plane_up[down_plane] <= 1'b1;
      end
      if (!b2b && rng.chance(20_000)) repeat (rng.between(1, 300)) @(posedge clk);
      if (mode == "linkdrop" && n == count - 1 && episodes_done < link_episodes) n -= 200;
    end
    // a frame dropped on the failed plane is seen as missing only once a later one arrives
    if (allow_skip[down_plane] && epoch == my_epoch) gen_ctrl(down_plane);
    flush_lost = 1;
    while (lost.size() > 0 && epoch == my_epoch) gen_command(b2b, count, my_epoch);
  endtask

  // ---------------------------------------------------------------------
  // drivers
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid  <= 1'b0;
      ctrl_valid <= 1'b0;
    end else begin
      if (fr_cmd_valid && fr_cmd_ready && fr_cmd.resident && !fr_cmd.no_path) rtx_cmd_at = cycle;
      if (cmd_valid && cmd_ready) begin
        commands_sent++;
        cmd_valid <= 1'b0;
      end
      if ((!cmd_valid || cmd_ready) && cmd_queue.size() > 0 && rng.chance(cmd_ppm)) begin
        cmd <= cmd_queue.pop_front();
        cmd_valid <= 1'b1;
      end
      if (ctrl_valid && ctrl_ready) begin
        ctrl_valid <= 1'b0;
        if (ctrl_pending.size() > 0) ctrl_pending[0].accepted = cycle;
        void'(ctrl_pending.pop_front());
      end
      if ((!ctrl_valid || ctrl_ready) && ctrl_queue.size() > 0 && rng.chance(800_000)) begin
        ctrl <= ctrl_queue.pop_front();
        ctrl_valid <= 1'b1;
      end
    end
  end

  function automatic void advance_tags();
    while (alloc_q.size() > 0 && (alloc_q[0].no_path || alloc_q[0].tag_seen))
      void'(alloc_q.pop_front());
  endfunction

  function automatic void check_tag();
    line_tag_t want;
    bit resident;
    tags_seen++;
    if (tag_expected.size() == 0) begin
      fail($sformatf("owner tag for line %0d with no packet framed", tag.line));
      return;
    end
    want = tag_expected.pop_front();
    resident = tag_resident.pop_front();
    if (tag !== want)
      fail($sformatf("owner tag %p, expected %p", tag, want));
    if (!resident) begin
      foreach (alloc_q[i]) begin
        if (!alloc_q[i].no_path && !alloc_q[i].tag_seen) begin
          if (alloc_q[i].start % PbufLines != longint'(tag.line))
            fail($sformatf("owner tag for line %0d ahead of the allocation at %0d", tag.line,
                           alloc_q[i].start % PbufLines));
          alloc_q[i].tag_seen = 1;
          break;
        end
      end
      // the line may have been returned and allocated again before its tag came
      if (line_lap[tag.line] == tag.lap) owner[tag.line] = {1'b1, tag.ift, tag.gen};
      else stale_tags++;
    end
  endfunction

  function automatic void check_free_read(logic [LineW-1:0] line);
    while (free_q.size() > 0 && free_q[0].no_path) void'(free_q.pop_front());
    if (free_q.size() == 0) begin
      fail($sformatf("line %0d freed with no allocation", line));
      return;
    end
    if ((free_q[0].start + free_index) % PbufLines != longint'(line))
      fail($sformatf("line %0d freed, line %0d is next in the ring", line,
                     (free_q[0].start + free_index) % PbufLines));
    free_index++;
    if (free_index == free_q[0].lines) begin
      void'(free_q.pop_front());
      free_index = 0;
    end
  endfunction

  // scheduler's credit and pin bookkeeping, error requests
  always @(posedge clk) begin
    if (rst_n) begin
      if (tag_valid) check_tag();
      if (buf_rd_valid && buf_rd_free) check_free_read(buf_rd_line);
      advance_tags();
      free_lines += int'(line_ret);
      lines_returned += int'(line_ret);
      if (pin_release) begin
        pins_seen++;
        if (pin_limit.size() == 0) fail("pin release with no resident retransmit pending");
        else void'(pin_limit.pop_front());
      end
      if (free_lines > PbufLines) fail("more lines returned than were taken");
      if (err_valid && err_ready) begin
        if (err.code != ErrPayloadRead) fail($sformatf("error code %0d", err.code));
        if (!err_seen.exists(int'(err.qp))) err_seen[int'(err.qp)] = 0;
        err_seen[int'(err.qp)]++;
      end
      err_ready <= rng.chance(500_000);
    end else begin
      err_ready <= 1'b0;
    end
  end

  // datapath activity, read from inside the framer for the b2b figure
  always @(posedge clk) begin
    if (rst_n && u_framer.u_beat.emit) begin
      emit_cycles.push_back(cycle);
      emit_count++;
      if (first_emit < 0) first_emit = cycle;
      last_emit = cycle;
    end
    if (rst_n && u_framer.u_beat.desc_valid_i && !u_framer.u_beat.emit) waiting_cycles++;
    if (rst_n && u_framer.u_beat.lines_short_o) short_cycles++;
    if (rst_n && u_framer.u_beat.desc_valid_i && u_framer.u_beat.lines_ok &&
        u_framer.u_beat.credit_ok && !u_framer.u_beat.emit)
      ready_idle_cycles++;
  end

  // ---------------------------------------------------------------------
  // plane sinks
  // ---------------------------------------------------------------------

  function automatic bit keep_ok(logic [PlaneKeepW-1:0] keep);
    logic [PlaneKeepW-1:0] next = keep + 1'b1;
    return keep != '0 && (keep & next) == '0;
  endfunction

  // A packet and its retransmits share a PSN, so a data frame on a plane that may have dropped
  // some is matched to the first queued frame with its PSN and the same header up to TSETH.
  // Without such a header it takes the first with its PSN, and the byte compare shows the fault.
  function automatic int data_match(int plane, const ref bytes_t got, input bit [23:0] psn);
    int first = -1;
    for (int k = 0; k < exp_data[plane].size(); k++) begin
      bit same = got.size() >= WireTseth;
      if (exp_data[plane][k].psn != psn) continue;
      if (first < 0) first = k;
      for (int i = 0; i < WireTseth && same; i++) same = exp_data[plane][k].bytes[i] == got[i];
      if (same) return k;
    end
    return first;
  endfunction

  function automatic int ctrl_match(int plane, input bit [23:0] psn);
    for (int k = 0; k < exp_ctrl[plane].size(); k++) if (exp_ctrl[plane][k].psn == psn) return k;
    return -1;
  endfunction

  function automatic void check_frame(int plane, const ref bytes_t got);
    txdp_expect e;
    bit is_data;
    bytes_t want;
    bit [31:0] ts;
    int first_bad = -1;
    bit [23:0] psn;
    int at = 0;

    if (got.size() < 78) begin
      fail($sformatf("plane %0d: frame of %0d bytes", plane, got.size()));
      return;
    end
    is_data = got[WireBth] == 8'hC0 || got[WireBth] == 8'hC1;
    psn = 24'(get(got, WireBth + 9, 3));
    if (is_data) rx_data[plane]++;
    else rx_ctrl[plane]++;
    rx_bytes[plane] += got.size();

    // a down plane may have dropped frames queued ahead of this one
    if (allow_skip[plane]) at = is_data ? data_match(plane, got, psn) : ctrl_match(plane, psn);
    if (at < 0 || (is_data ? exp_data[plane].size() == 0 : exp_ctrl[plane].size() == 0)) begin
      fail($sformatf(
           "plane %0d: unexpected %s frame psn %h", plane, is_data ? "data" : "control", psn));
      return;
    end
    skipped[plane] += at;
    repeat (at) begin
      if (is_data) void'(exp_data[plane].pop_front());
      else void'(exp_ctrl[plane].pop_front());
    end
    e = is_data ? exp_data[plane].pop_front() : exp_ctrl[plane].pop_front();

    if (!is_data && mode == "preempt" && exp_data[plane].size() > 0 &&
        exp_data[plane][0].made < e.made)
      overtakes++;

    want = e.bytes;
    if (is_data) begin
      ts = get(got, WireTseth, 4);
      if (longint'(ts) < e.made || longint'(ts) > longint'(now))
        fail($sformatf("plane %0d psn %h: TSETH %0d outside [%0d, %0d]", plane, psn, ts, e.made, now
             ));
      put(want, WireTseth, ts, 4);
      if (!e.check_payload && want.size() == got.size())
        for (int i = e.payload_from; i < e.payload_to; i++) want[i] = got[i];
      seal(want);
    end
    if (want.size() != got.size()) begin
      fail($sformatf(
           "plane %0d psn %h: %0d bytes, expected %0d", plane, psn, got.size(), want.size()));
      return;
    end
    foreach (got[i]) begin
      if (got[i] != want[i]) begin
        first_bad = i;
        break;
      end
    end
    if (first_bad >= 0)
      fail($sformatf(
           "plane %0d psn %h: byte %0d is %02h, expected %02h (frame of %0d)",
           plane,
           psn,
           first_bad,
           got[first_bad],
           want[first_bad],
           got.size()
           ));
    if (dump != null) begin
      lug_tb_frame_pkg::lug_tb_frame f = new(got.size());
      foreach (got[i]) f.data[i] = got[i];
      dump.record(cycle, "a", "tx", plane, f);
    end
  endfunction

  for (genvar p = 0; p < NumPlanes; p++) begin : g_sink
    bytes_t partial;
    logic held = 1'b0;
    logic [PlaneW-1:0] held_data;
    logic [PlaneKeepW-1:0] held_keep;
    logic held_last;
    longint frame_start = -1;
    logic offered = 1'b0;
    logic up_before = 1'b1;
    longint down_since = -1;

    always @(posedge clk) begin
      if (!rst_n) begin
        partial.delete();
        held = 1'b0;
        offered = 1'b0;
        mid_frame[p] = 1'b0;
        tready[p] <= 1'b0;
        if (tvalid[p] !== 1'b0) fail($sformatf("plane %0d tvalid not low in reset", p));
      end else begin
        if (held && (tvalid[p] !== 1'b1 || tdata[p] !== held_data || tkeep[p] !== held_keep ||
                     tlast[p] !== held_last))
          fail($sformatf("plane %0d beat changed before tready", p));
        // only a frame whose first beat reached the port while the link was up may be sent
        if (tvalid[p] && !offered && !up_before) begin
          late_offers++;
          fail($sformatf("plane %0d: frame offered %0d cycles after its link went down", p,
                         cycle - down_since));
        end
        if (!tvalid[p] && partial.size() != 0)
          fail($sformatf("plane %0d: tvalid low in mid-frame", p));
        if (tvalid[p] && !offered && rtx_cmd_at >= 0) begin
          rtx_latency = cycle - rtx_cmd_at;
          rtx_cmd_at = -1;
        end
        if (tvalid[p]) offered = 1'b1;
        if (tvalid[p] && tready[p] && tlast[p]) offered = 1'b0;
        if (up_before && !plane_up[p]) down_since = cycle;
        up_before = plane_up[p];
        if (tvalid[p] && tready[p]) begin
          if (partial.size() == 0) frame_start = cycle;
          if (!keep_ok(tkeep[p])) fail($sformatf("plane %0d tkeep %h", p, tkeep[p]));
          if (!tlast[p] && tkeep[p] != '1)
            fail($sformatf("plane %0d partial beat before tlast", p));
          for (int j = 0; j < PlaneKeepW; j++) if (tkeep[p][j]) partial.push_back(tdata[p][8*j+:8]);
          if (tlast[p]) begin
            check_frame(p, partial);
            if (mode == "preempt" && p == 0) check_preempt(frame_start, partial);
            partial.delete();
          end
        end
        mid_frame[p] = partial.size() != 0;
        held = tvalid[p] && !tready[p];
        held_data = tdata[p];
        held_keep = tkeep[p];
        held_last = tlast[p];
        if (mode == "preempt" && p == 0) tready[p] <= rng.chance(150_000);
        else if (mode == "b2b" || mode == "rtx_latency" || mode == "rtx_skip") tready[p] <= 1'b1;
        else if (mode == "linkdrop" && p == down_plane) tready[p] <= !mac_hold && rng.chance(300_000);
        else tready[p] <= rng.chance(tready_ppm);
      end
    end
  end

  // A data frame on plane 0 may not start while a control frame for it has
  // waited long enough to be queued at the egress: 40 cycles after it was
  // taken and after the control frame two ahead of it left the plane, since
  // the egress queues two.
  longint ctrl_done[2] = '{-1, -1};

  function automatic void check_preempt(longint start, const ref bytes_t got);
    bit is_data = got[WireBth] == 8'hC0 || got[WireBth] == 8'hC1;
    longint ready_at;
    if (!is_data) begin
      ctrl_done[1] = ctrl_done[0];
      ctrl_done[0] = cycle;
      return;
    end
    if (exp_ctrl[0].size() == 0 || exp_ctrl[0][0].accepted < 0) return;
    ready_at = exp_ctrl[0][0].accepted > ctrl_done[1] ? exp_ctrl[0][0].accepted : ctrl_done[1];
    if (ready_at + 40 < start)
      fail($sformatf(
           "data frame started at %0d ahead of a control frame queued by %0d", start, ready_at));
  endfunction

  // The MAC of the down plane stops in mid-frame, its link falls 1 to 30 cycles later, and the
  // MAC takes beats again 30 to 400 cycles after that with the link still down.
  task automatic run_link_episodes(int my_epoch);
    while (episodes_done < link_episodes && epoch == my_epoch) begin
      while (!mid_frame[down_plane] && epoch == my_epoch) @(posedge clk);
      mac_hold <= 1'b1;
      repeat (rng.between(1, 30)) @(posedge clk);
      plane_up[down_plane] <= 1'b0;
      repeat (rng.between(30, 400)) @(posedge clk);
      mac_hold <= 1'b0;
      repeat (rng.between(100, 600)) @(posedge clk);
      plane_up[down_plane] <= 1'b1;
      repeat (rng.between(50, 300)) @(posedge clk);
      episodes_done++;
    end
  endtask

  // Each packet is sent once and then again as a resident retransmit, alone in the framer, and
  // the retransmit's first beat must follow its command within the budget whatever its length.
  task automatic run_rtx_latency();
    int lengths[] = '{1, 100, 1024, 2048, 4096};
    for (int round = 0; round < 4; round++) begin
      foreach (lengths[i]) begin
        int made = rtx_made;
        rtx_len = lengths[i];
        gen_command(0, 0, epoch);
        while (!drained()) @(posedge clk);
        repeat (20) @(posedge clk);
        rtx_next = 1;
        rtx_latency = -1;
        gen_command(0, 0, epoch);
        rtx_next = 0;
        if (rtx_made == made) begin
          fail($sformatf("packet of %0d bytes could not be made resident", rtx_len));
          continue;
        end
        while (!drained()) @(posedge clk);
        repeat (20) @(posedge clk);
        $display("resident retransmit of %0d bytes: first beat %0d cycles after its command",
                 rtx_len, rtx_latency);
        if (rtx_latency < 0) fail("no first beat seen for the retransmit");
        else if (rtx_latency > max_rtx_latency)
          fail($sformatf("retransmit of %0d bytes: first beat after %0d cycles, budget %0d",
                         rtx_len, rtx_latency, max_rtx_latency));
      end
    end
  endtask

  // Each round sends packet A on plane 1 and, once the framer is idle, packet B on plane 0, a few
  // commands without a path and a resident retransmit of A on plane 1. B waits for the host, and
  // the commands without a path take the read sequencer a cycle each after B's last read, so it
  // reaches the retransmit no earlier than the beat stage does. The sinks fail on any idle beat
  // inside the retransmitted frame.
  task automatic run_rtx_skip();
    int header_only = 0;
    for (int round = 0; round < skip_rounds; round++) begin
      int made = rtx_made;
      tx_cmd_t first;
      rtx_len = rng.between(65, 2048);
      force_plane = 1;
      gen_command(0, 0, epoch);
      while (!drained()) @(posedge clk);
      force_plane = 0;
      gen_command(0, 0, epoch);
      force_no_path = 1;
      repeat (skip_cmds) gen_command(0, 0, epoch);
      force_no_path = 0;
      first = sent[sent.size()-2].cmd;
      if ((first.imm ? 110 : 106) - int'(first.local_addr % DpBytes) >= int'(DpBytes)) header_only++;
      force_plane = 1;
      rtx_next = 1;
      rtx_back = 1;
      gen_command(0, 0, epoch);
      rtx_next = 0;
      rtx_back = 0;
      force_plane = -1;
      if (rtx_made == made) fail($sformatf("round %0d: packet A could not be made resident", round));
      while (!drained()) @(posedge clk);
    end
    $display("%0d of %0d resident retransmits began with a beat that is all header", header_only,
             skip_rounds);
    if (DpBytes < 106 && header_only == 0) fail("no resident retransmit began with a header beat");
  endtask

  // ---------------------------------------------------------------------
  // test sequence
  // ---------------------------------------------------------------------

  task automatic clear_model();
    foreach (exp_data[p]) exp_data[p].delete();
    foreach (exp_ctrl[p]) exp_ctrl[p].delete();
    cmd_queue.delete();
    ctrl_queue.delete();
    ctrl_pending.delete();
    sent.delete();
    pin_limit.delete();
    err_expected.delete();
    err_seen.delete();
    u_mem.error_rules.delete();
    alloc_abs = 0;
    free_lines = PbufLines;
    alloc_q.delete();
    free_q.delete();
    tag_expected.delete();
    tag_resident.delete();
    lost.delete();
    foreach (owner[i]) owner[i] = '0;
    stale_tags = 0;
    free_index = 0;
    tags_seen = 0;
    read_lines_expected = 0;
    mem_beats_base = u_mem.read_beat_count;
    pins_expected = 0;
    pins_seen = 0;
    lines_returned = 0;
    frames_expected = 0;
    ctrl_done = '{-1, -1};
    commands_sent = 0;
    errors_injected = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      rx_data[p]  = 0;
      rx_ctrl[p]  = 0;
      rx_bytes[p] = 0;
      skipped[p]  = 0;
    end
  endtask

  task automatic apply_reset(int cycles);
    epoch++;
    reset_seen = 1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
  endtask

  function automatic bit drained();
    for (int p = 0; p < NumPlanes; p++) begin
      if (exp_data[p].size() != 0 || exp_ctrl[p].size() != 0) return 0;
    end
    return cmd_queue.size() == 0 && ctrl_queue.size() == 0 && !cmd_valid && !ctrl_valid &&
        free_lines == PbufLines && pin_limit.size() == 0;
  endfunction

  task automatic final_checks();
    cfg_rsp_t a;
    cfg_rsp_t b;
    int waited = 0;

    while (!drained() && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    for (int p = 0; p < NumPlanes; p++) begin
      if (exp_data[p].size() != 0)
        fail($sformatf(
             "plane %0d: %0d data frames never sent (first psn %h)",
             p,
             exp_data[p].size(),
             exp_data[p][0].psn
             ));
      if (exp_ctrl[p].size() != 0)
        fail($sformatf("plane %0d: %0d control frames never sent", p, exp_ctrl[p].size()));
    end
    if (free_lines != PbufLines)
      fail($sformatf("%0d of %0d payload lines not returned", PbufLines - free_lines, PbufLines));
    if (pins_seen != pins_expected)
      fail($sformatf("%0d pin releases for %0d resident retransmits", pins_seen, pins_expected));
    if (tag_expected.size() != 0)
      fail($sformatf("%0d owner tags never emitted", tag_expected.size()));
    while (free_q.size() > 0 && free_q[0].no_path) void'(free_q.pop_front());
    if (free_q.size() != 0)
      fail($sformatf("%0d allocations never freed by a read", free_q.size()));
    // a reset may leave reads of the old run in the memory model
    if (!reset_seen && u_mem.read_beat_count - mem_beats_base != longint'(read_lines_expected))
      fail($sformatf("%0d host read beats for %0d lines of commands with a path",
                     u_mem.read_beat_count - mem_beats_base, read_lines_expected));
    // an empty framer has no plane backlog left
    for (int p = 0; p < NumPlanes; p++) begin
      if (u_framer.u_backlog.backlog_q[p] !== '0)
        fail($sformatf("plane %0d: backlog of %0d lines left after the drain", p,
                       u_framer.u_backlog.backlog_q[p]));
    end
    if (egress_high !== '0) fail($sformatf("egress high %b after the drain", egress_high));
    foreach (err_expected[q]) begin
      if (!err_seen.exists(q) || err_seen[q] != err_expected[q])
        fail($sformatf(
             "QP %0d: %0d payload read errors reported, %0d injected",
             q,
             err_seen.exists(
                 q
             ) ? err_seen[q] : 0,
             err_expected[q]
             ));
    end
    foreach (err_seen[q])
      if (!err_expected.exists(q)) fail($sformatf("QP %0d: error not injected", q));

    begin
      int resolved = 0;
      for (int p = 0; p < NumPlanes; p++) resolved += rx_data[p] + rx_ctrl[p] + skipped[p];
      if (frames_expected == 0) fail("no frame was generated");
      if (resolved != frames_expected)
        fail($sformatf("%0d frames expected, %0d received or dropped", frames_expected, resolved));
    end

    // statistics rows
    for (int p = 0; p < NumPlanes; p++) begin
      cfg_access(0, 1, 1'b0, TblStats, p, '0, a, b);
      if (b.err) fail("statistics row refused");
      if (b.rdata[63:0] != 64'(rx_data[p]))
        fail($sformatf(
             "plane %0d: %0d data frames counted, %0d received", p, b.rdata[63:0], rx_data[p]));
      if (b.rdata[127:64] != 64'(rx_ctrl[p]))
        fail($sformatf(
             "plane %0d: %0d control frames counted, %0d received", p, b.rdata[127:64], rx_ctrl[p]
             ));
      if (b.rdata[191:128] != 64'(rx_bytes[p]))
        fail($sformatf(
             "plane %0d: %0d bytes counted, %0d received", p, b.rdata[191:128], rx_bytes[p]));
      if (b.rdata[255:192] != 64'(skipped[p]))
        fail($sformatf(
             "plane %0d: %0d drops counted, %0d frames missing", p, b.rdata[255:192], skipped[p]));
    end
    cfg_access(1, 0, 1'b0, TblStats, 0, '0, a, b);
    if (a.err || a.rdata[63:0] != 64'(commands_sent))
      fail($sformatf("fetch counted %0d commands, %0d sent", a.rdata[63:0], commands_sent));
    if (a.rdata[255:192] != 64'(errors_injected))
      fail($sformatf(
           "fetch counted %0d read errors, %0d injected", a.rdata[255:192], errors_injected));
  endtask

  initial begin
    longint seed;
    automatic bit reset_done = 0;
    int phase_packets;

    // a falling edge at time 0 starts the asynchronous reset
    rst_n = 1'b0;
    seed  = longint'($urandom());
    rng.set_seed(64'(seed));
    $display("mode %s, %0d packets, seed %0d, memory latency %0d", mode, packets, seed,
             mem_latency);
    if (dump_path != "") dump = new(dump_path);
    fetch_cfg_valid = 1'b0;
    framer_cfg_valid = 1'b0;
    cfg_req = '0;
    qp_evt_valid = 1'b0;
    qp_evt = '0;
    plane_up = '1;
    err_ready = 1'b0;
    for (int p = 0; p < NumPlanes; p++) allow_skip[p] = 0;
    if (mode == "planedown" || mode == "nopath" || mode == "linkdrop") allow_skip[down_plane] = 1;

    u_mem.cfg.read_latency = mem_latency;
    u_mem.cfg.read_jitter = mem_jitter;
    u_mem.cfg.interleave = mode != "b2b";
    u_mem.cfg.max_reads = int'(plusarg_int("mem_max_reads", 0));
    if (mode == "random") begin
      u_mem.cfg.ar_ready_ppm = 800_000;
      u_mem.cfg.r_valid_ppm  = 900_000;
    end
    for (longint unsigned a = 0; a < HostBytes; a += 8) begin
      automatic byte unsigned chunk[] = new[8];
      automatic bit [63:0] value = rng.next();
      for (int i = 0; i < 8; i++) chunk[i] = value[8*i+:8];
      u_mem.backdoor_write(HostBase + a, chunk);
    end
    for (longint unsigned a = 0; a < 64 * 8192; a += 8) begin
      automatic byte unsigned chunk[] = new[8];
      automatic bit [63:0] value = rng.next();
      for (int i = 0; i < 8; i++) chunk[i] = value[8*i+:8];
      u_mem.backdoor_write(ErrBase + a, chunk);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // QP events are taken at once by both units
    qp_evt.qp <= '0;
    qp_evt.state <= QpReady;
    qp_evt_valid <= 1'b1;
    do @(posedge clk); while (!(fetch_evt_ready && framer_evt_ready));
    qp_evt_valid <= 1'b0;

    configure();

    // traffic interrupted by a reset, then a whole run
    if (reset_test != 0 && mode == "random") begin
      fork
        run_traffic(packets);
        begin
          wait (generated >= packets / 3);
          repeat (rng.between(1, 400)) @(posedge clk);
          apply_reset(4);
          reset_done = 1;
        end
      join
      // a request in the first cycle after reset
      configure();
      if (!reset_done) fail("reset was not applied in mid-traffic");
    end

    phase_packets = packets;
    if (mode == "linkdrop") begin
      fork
        run_traffic(phase_packets);
        run_link_episodes(epoch);
      join
    end else if (mode == "rtx_latency") begin
      run_rtx_latency();
    end else if (mode == "rtx_skip") begin
      run_rtx_skip();
    end else begin
      run_traffic(phase_packets);
    end
    final_checks();

    if (mode == "b2b") begin
      automatic real busy = real'(emit_count) / real'(last_emit - first_emit + 1);
      // the steady load leaves out the first and last tenth of the beats, where the pipeline
      // fills from the memory latency and drains
      automatic int from = emit_cycles.size() / 10;
      automatic int to = emit_cycles.size() - 1 - emit_cycles.size() / 10;
      automatic real steady = real'(to - from) / real'(emit_cycles[to] - emit_cycles[from]);
      $display("datapath beats %0d over %0d cycles: load %.3f, cycles waiting %0d (%0d for lines)",
               emit_count, last_emit - first_emit + 1, busy, waiting_cycles, short_cycles);
      $display("steady datapath load %.3f (beats %0d to %0d), required %.2f", steady, from, to,
               min_load);
      if (steady < min_load) fail($sformatf("steady datapath load %.3f below %.2f", steady, min_load));
      if (ready_idle_cycles != 0)
        fail($sformatf("%0d cycles without a beat while a frame was ready", ready_idle_cycles));
    end
    $display("frames: data %p control %p skipped %p; lines returned %0d; pins %0d; errors %0d",
             rx_data, rx_ctrl, skipped, lines_returned, pins_seen, errors_injected);
    $display("owner tags %0d (%0d after their line was allocated again)", tags_seen, stale_tags);
    $display("commands without a path %0d holding %0d lines; host read beats %0d",
             no_path_cmds, no_path_lines, u_mem.read_beat_count - mem_beats_base);
    if (tags_seen == 0) fail("no owner tag was emitted");
    if (mode == "linkdrop") begin
      $display("link failures under a stalled MAC %0d, frames offered after the fall %0d",
               episodes_done, late_offers);
      if (skipped[down_plane] == 0) fail("no frame was dropped on the failed link");
    end
    if (mode == "preempt") begin
      $display("control frames ahead of older data frames: %0d", overtakes);
      if (overtakes == 0) fail("no control frame went ahead of a queued data frame");
    end
    $display("%s", u_mem.report());
    if (dump != null) dump.close();
    finish_test();
  end

endmodule
