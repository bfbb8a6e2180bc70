module tb_lug_rxdl;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
  import lug_deliver_pkg::*;
  import lug_tb_pkg::*;
  import lug_tb_axi_pkg::*;
  import tb_lug_rxdl_pkg::*;

  localparam int MaxQps = 64;
  localparam bit [QpnW-1:0] QpnBase = 24'h000100;
  localparam int TbUnitRx = 0;
  localparam int TbUnitDl = 1;

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic rst_n_q = 1'b0;

  initial #1 rst_n = 1'b0;

  always @(posedge clk) rst_n_q <= rst_n;
  longint cycle = 0;
  logic [TsW-1:0] now;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign now = TsW'(cycle);

  // test knobs
  string test;
  longint seed;
  int qps;
  int packets;
  int max_len;
  int reorder;
  int drop_ppm;
  int trim_ppm;
  int dup_ppm;
  int access_ppm;
  int imm_ppm;
  int spray_ppm;
  int ctrl_ppm;
  int fault_ppm;
  int consumer_ppm;
  int arrival_ppm;
  int host_ppm;
  int mpr_max;
  int idle_ticks;
  int outstanding;
  bit imm_stall;
  bit slverr;
  bit mid_reset;
  bit wrap;
  bit dr1;
  lug_tb_rng rng;

  // ---------------------------------------------------------------------------
  // design under test
  // ---------------------------------------------------------------------------

  glb_cfg_t glb;
  plane_addr_t [NumPlanes-1:0] local_addr;
  logic [1:0] cfg_req_valid;
  logic [1:0] cfg_req_ready;
  cfg_req_t cfg_req;
  logic [1:0] cfg_rsp_valid;
  cfg_rsp_t [1:0] cfg_rsp;
  logic qp_evt_valid;
  logic [1:0] qp_evt_ready;
  qp_state_evt_t qp_evt;

  logic [NumPlanes-1:0][PlaneW-1:0] rx_tdata;
  logic [NumPlanes-1:0][PlaneKeepW-1:0] rx_tkeep;
  logic [NumPlanes-1:0] rx_tlast;
  logic [NumPlanes-1:0] rx_tuser;
  logic [NumPlanes-1:0] rx_tvalid;
  logic [NumPlanes-1:0] rx_tready;

  logic dl_hdr_valid;
  logic dl_hdr_ready;
  rx_hdr_t dl_hdr;
  logic [3:1] ctl_valid;
  logic [3:1] ctl_ready;
  rx_hdr_t [3:1] ctl_hdr;

  logic rxb_rd_valid;
  logic [PlaneIdxW-1:0] rxb_rd_plane;
  logic [RxBufLineW-1:0] rxb_rd_line;
  logic [DpW-1:0] rxb_rd_data;
  logic [NumPlanes-1:0] rxb_free_valid;
  logic [NumPlanes-1:0][RxLineCountW-1:0] rxb_free_lines;

  logic arrival_valid;
  logic arrival_ready;
  arrival_t arrival;
  logic snap_req_valid;
  logic snap_req_ready;
  logic [QpW-1:0] snap_req_qp;
  logic snap_valid;
  snapshot_t snap;
  logic resp_cpl_valid;
  logic resp_cpl_ready;
  resp_cpl_t resp_cpl;
  logic err_valid;
  logic err_ready;
  err_req_t err;

  logic [HostIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [DpW-1:0] wdata;
  logic [DpBytes-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [HostIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic arready;
  logic [HostIdW-1:0] rid;
  logic [DpW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;

  assign local_addr = '0;

  lug_rx u_rx (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .now_i           (now),
      .glb_i           (glb),
      .local_addr_i    (local_addr),
      .cfg_req_valid_i (cfg_req_valid[TbUnitRx]),
      .cfg_req_ready_o (cfg_req_ready[TbUnitRx]),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_valid_o (cfg_rsp_valid[TbUnitRx]),
      .cfg_rsp_o       (cfg_rsp[TbUnitRx]),
      .qp_evt_valid_i  (qp_evt_valid),
      .qp_evt_ready_o  (qp_evt_ready[TbUnitRx]),
      .qp_evt_i        (qp_evt),
      .rx_tdata_i      (rx_tdata),
      .rx_tkeep_i      (rx_tkeep),
      .rx_tlast_i      (rx_tlast),
      .rx_tuser_i      (rx_tuser),
      .rx_tvalid_i     (rx_tvalid),
      .rx_tready_o     (rx_tready),
      .dl_hdr_valid_o  (dl_hdr_valid),
      .dl_hdr_ready_i  (dl_hdr_ready),
      .dl_hdr_o        (dl_hdr),
      .trk_hdr_valid_o (ctl_valid[TbTrk-1]),
      .trk_hdr_ready_i (ctl_ready[TbTrk-1]),
      .trk_hdr_o       (ctl_hdr[TbTrk-1]),
      .fb_hdr_valid_o  (ctl_valid[TbFb-1]),
      .fb_hdr_ready_i  (ctl_ready[TbFb-1]),
      .fb_hdr_o        (ctl_hdr[TbFb-1]),
      .path_hdr_valid_o(ctl_valid[TbPath-1]),
      .path_hdr_ready_i(ctl_ready[TbPath-1]),
      .path_hdr_o      (ctl_hdr[TbPath-1]),
      .rxb_rd_valid_i  (rxb_rd_valid),
      .rxb_rd_plane_i  (rxb_rd_plane),
      .rxb_rd_line_i   (rxb_rd_line),
      .rxb_rd_data_o   (rxb_rd_data),
      .rxb_free_valid_i(rxb_free_valid),
      .rxb_free_lines_i(rxb_free_lines)
  );

  lug_deliver u_dl (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .now_i           (now),
      .glb_i           (glb),
      .cfg_req_valid_i (cfg_req_valid[TbUnitDl]),
      .cfg_req_ready_o (cfg_req_ready[TbUnitDl]),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_valid_o (cfg_rsp_valid[TbUnitDl]),
      .cfg_rsp_o       (cfg_rsp[TbUnitDl]),
      .qp_evt_valid_i  (qp_evt_valid),
      .qp_evt_ready_o  (qp_evt_ready[TbUnitDl]),
      .qp_evt_i        (qp_evt),
      .hdr_valid_i     (dl_hdr_valid),
      .hdr_ready_o     (dl_hdr_ready),
      .hdr_i           (dl_hdr),
      .rxb_rd_valid_o  (rxb_rd_valid),
      .rxb_rd_plane_o  (rxb_rd_plane),
      .rxb_rd_line_o   (rxb_rd_line),
      .rxb_rd_data_i   (rxb_rd_data),
      .rxb_free_valid_o(rxb_free_valid),
      .rxb_free_lines_o(rxb_free_lines),
      .arrival_valid_o (arrival_valid),
      .arrival_ready_i (arrival_ready),
      .arrival_o       (arrival),
      .snap_req_valid_i(snap_req_valid),
      .snap_req_ready_o(snap_req_ready),
      .snap_req_qp_i   (snap_req_qp),
      .snap_req_probe_i(1'b0),
      .snap_valid_o    (snap_valid),
      .snap_o          (snap),
      .resp_cpl_valid_o(resp_cpl_valid),
      .resp_cpl_ready_i(resp_cpl_ready),
      .resp_cpl_o      (resp_cpl),
      .err_valid_o     (err_valid),
      .err_ready_i     (err_ready),
      .err_o           (err),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready)
  );

  lug_tb_axi_mem #(
      .DataW(DpW),
      .IdW  (HostIdW),
      .Name ("host memory")
  ) u_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awcache_i(awcache),
      .s_axi_awprot_i (awprot),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i(2'b01),
      .s_axi_arcache_i('0),
      .s_axi_arprot_i ('0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (1'b1)
  );

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk));

  lug_tb_cfg_driver #(
      .Ports(2),
      .Name ("cfg")
  ) u_cfg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_req_valid_o(cfg_req_valid),
      .cfg_req_ready_i(cfg_req_ready),
      .cfg_req_o      (cfg_req),
      .cfg_rsp_valid_i(cfg_rsp_valid),
      .cfg_rsp_i      (cfg_rsp)
  );

  // ---------------------------------------------------------------------------
  // reference state
  // ---------------------------------------------------------------------------

  // QP context as configured
  bit q_live[MaxQps];
  bit q_error[MaxQps];
  longint unsigned q_base[MaxQps];
  bit [31:0] q_len[MaxQps];
  bit [31:0] q_rkey[MaxQps];
  bit [15:0] q_ring_base[MaxQps];
  bit [3:0] q_ring_log2[MaxQps];
  int q_mpr_max[MaxQps];
  bit [PsnW-1:0] q_start[MaxQps];

  // responder model
  bit [PsnW-1:0] m_cum[MaxQps];
  bit [PsnW-1:0] m_edge[MaxQps];
  bit [PsnW-1:0] m_high[MaxQps];
  int m_mpr[MaxQps];
  int m_run[MaxQps];
  bit m_recv[MaxQps][bit [PsnW-1:0]];
  int m_count[MaxQps][5];
  bit [PsnW-1:0] m_placed[MaxQps];
  bit m_failed[MaxQps];
  bit [PsnW-1:0] m_fail_psn[MaxQps];
  bit m_mpr_known[MaxQps];
  localparam int CntPlaced = 0;
  localparam int CntDup = 1;
  localparam int CntNackTrim = 2;
  localparam int CntNackRes = 3;
  localparam int CntNackAcc = 4;

  // WriteIMM messages per QP, in message order
  bit [PsnW-1:0] imm_last[MaxQps][$];
  bit [31:0] imm_data_q[MaxQps][$];
  bit [31:0] imm_len_q[MaxQps][$];
  int imm_done[MaxQps];

  // requester model
  tb_pkt pkts[MaxQps][$];
  int next_new[MaxQps];
  int acked[MaxQps];
  bit [15:0] next_msn[MaxQps];
  bit stopped[MaxQps];
  longint unsigned next_va[MaxQps];
  tb_pkt timers[$];
  longint timer_due[$];
  int timer_sent[$];

  // expected placed bytes
  byte unsigned expect_mem[longint unsigned];

  // rx expectations per destination and plane; drop counts per plane
  tb_frame exp_q[TbDests][NumPlanes][$];
  longint exp_cnt[NumPlanes][NumCnt];
  bit loose;
  rx_hdr_t dl_seen[$];
  int dl_dropped;

  // sequencing
  bit traffic_on;
  bit sender_on = 1;
  bit snaps_on;
  bit snap_busy;
  int frames_queued;
  int frames_sent;
  tb_frame fabric[$];
  longint fabric_due[$];
  longint last_activity;

  // ---------------------------------------------------------------------------
  // helpers
  // ---------------------------------------------------------------------------

  function automatic bit [PsnW-1:0] psn_add(bit [PsnW-1:0] psn, int delta);
    return PsnW'(psn + delta);
  endfunction

  function automatic int qp_of(bit [QpnW-1:0] qpn);
    return int'(qpn - QpnBase);
  endfunction

  function automatic bit is_data(bit [7:0] opcode);
    return opcode == OpWrite || opcode == OpWriteImm;
  endfunction

  function automatic int ext_bytes(bit [7:0] opcode, bit tsh);
    case (opcode)
      OpWrite: return MethBytes + RethBytes + (tsh ? TsethBytes : 0);
      OpWriteImm: return MethBytes + RethBytes + ImmBytes + (tsh ? TsethBytes : 0);
      OpSack: return SethBytes + CcStateBytes;
      OpNack: return NethBytes;
      OpRprobe: return PethBytes;
      OpEpReq: return ErthBytes;
      OpEpReply: return EethBytes;
      default: return 0;
    endcase
  endfunction

  // outcome of a frame at the receive parser and merge stage
  function automatic int rx_dest(tb_frame f, output int reason, output bit trimmed);
    int hdr_end;
    int frame_len;
    int plen_min;
    int q;
    bit qp_ok;
    trimmed = 0;
    reason = -1;
    frame_len = f.bytes.size();
    hdr_end = ExtOffset + ext_bytes(f.opcode, f.tsh);
    plen_min = UdpBytes + BthBytes + IcrcBytes + ext_bytes(f.opcode, f.tsh);
    if (f.mac_err) begin
      reason = CntMac;
      return TbDrop;
    end
    if (f.bad_ethertype || f.bad_port || frame_len < ExtOffset + IcrcBytes) begin
      reason = CntForm;
      return TbDrop;
    end
    if (ext_bytes(
            f.opcode, f.tsh
        ) == 0 ||
            (f.opcode == OpEpReq && f.ext[0] != EpPathProbe && f.ext[0] != EpPortStatus)) begin
      reason = CntOpcode;
      return TbDrop;
    end
    if (is_data(f.opcode) && f.payload.size() > MaxMtu) begin
      reason = CntForm;
      return TbDrop;
    end
    if (f.dscp == glb.dscp_trim || f.trim_len) begin
      if (is_data(f.opcode) && frame_len >= hdr_end) begin
        trimmed = 1;
      end else begin
        reason = is_data(f.opcode) ? CntForm : CntTrimCtrl;
        return TbDrop;
      end
    end
    if (!trimmed && f.bad_icrc) begin
      reason = CntIcrc;
      return TbDrop;
    end
    q = qp_of(f.dest_qpn);
    if (f.opcode == OpEpReq || f.opcode == OpEpReply) begin
      qp_ok = f.dest_qpn == EndpointQpn;
    end else begin
      qp_ok = f.dest_qpn != EndpointQpn && q >= 0 && q < NumQp && q < MaxQps && q_live[q];
    end
    if (!qp_ok) begin
      reason = CntQp;
      return TbDrop;
    end
    case (f.opcode)
      OpWrite, OpWriteImm: return TbDl;
      OpSack, OpNack: return TbTrk;
      OpRprobe: return TbFb;
      OpEpReq: return (f.ext[0] == EpPathProbe) ? TbFb : TbPath;
      default: return TbPath;
    endcase
  endfunction

  // header fields the parser must report
  function automatic rx_hdr_t expect_hdr(tb_frame f, bit trimmed);
    rx_hdr_t h = '0;
    int n = ext_bytes(f.opcode, f.tsh);
    h.plane = PlaneIdxW'(f.plane);
    if (f.dscp == glb.dscp_trim) h.dclass = ClassTrim;
    else if (f.dscp == glb.dscp_rtx) h.dclass = ClassRtx;
    else if (f.dscp == glb.dscp_ctrl) h.dclass = ClassCtrl;
    else h.dclass = ClassData;
    h.ecn = f.ecn;
    h.trimmed = trimmed;
    h.opcode = f.opcode;
    h.psn = f.psn;
    h.rtx = f.rtx;
    h.tsh = f.tsh;
    h.ack_req = f.ack_req;
    h.ev = f.ev;
    h.src_mac = f.src_mac;
    h.src_gid = f.src_gid;
    h.len = is_data(f.opcode) ? PktLenW'(f.payload.size()) : '0;
    if (f.opcode != OpEpReq && f.opcode != OpEpReply) begin
      h.qp_valid = 1'b1;
      h.qp = QpW'(qp_of(f.dest_qpn));
    end
    for (int i = 0; i < ExtHdrBytes; i++) begin
      h.ext[ExtHdrW-1-8*i-:8] = (i < n && ExtOffset + i < f.bytes.size()) ? f.bytes[ExtOffset+i] : 8'h00;
    end
    return h;
  endfunction

  function automatic void compare_hdr(string where, rx_hdr_t got, rx_hdr_t want);
    rx_hdr_t g = got;
    g.buf_line = '0;
    g.arrival_ts = '0;
    g.no_buf = '0;
    if (g !== want) begin
      fail($sformatf("%s: header mismatch\n  got  %p\n  want %p", where, g, want));
    end
    if (got.arrival_ts > now || now - got.arrival_ts > 5000) begin
      fail($sformatf("%s: arrival timestamp %0d at %0d", where, got.arrival_ts, now));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // plane drivers
  // ---------------------------------------------------------------------------

  tb_frame plane_q[NumPlanes][$];
  tb_frame cur[NumPlanes];
  int pos[NumPlanes];
  int gap_ppm;

  task automatic queue_frame(tb_frame f);
    int reason;
    bit trimmed;
    int dest;
    f.queued = cycle;
    dest = rx_dest(f, reason, trimmed);
    exp_cnt[f.plane][CntFrames]++;
    exp_cnt[f.plane][CntBytes] += f.bytes.size();
    if (trimmed) exp_cnt[f.plane][CntTrimmed]++;
    if (dest == TbDrop) begin
      exp_cnt[f.plane][reason]++;
    end else begin
      exp_cnt[f.plane][CntDispatched]++;
      exp_q[dest][f.plane].push_back(f);
    end
    plane_q[f.plane].push_back(f);
    frames_queued++;
  endtask

  always @(posedge clk) begin
    for (int p = 0; p < NumPlanes; p++) begin
      if (!rst_n) begin
        rx_tvalid[p] <= 1'b0;
        cur[p] = null;
      end else begin
        if (rx_tvalid[p] && rx_tready[p]) begin
          if (pos[p] == 0) cur[p].first_beat = cycle;
          pos[p] += PlaneBytes;
          if (pos[p] >= cur[p].bytes.size()) begin
            cur[p] = null;
            frames_sent++;
            last_activity = cycle;
          end
        end
        if (!(rx_tvalid[p] && !rx_tready[p])) begin
          if (cur[p] == null && plane_q[p].size() > 0 && rng.chance(1_000_000 - gap_ppm)) begin
            cur[p] = plane_q[p].pop_front();
            pos[p] = 0;
          end
          if (cur[p] != null && (pos[p] == 0 || rng.chance(1_000_000 - gap_ppm / 4))) begin
            automatic logic [PlaneW-1:0] data;
            automatic logic [PlaneKeepW-1:0] keep;
            data = '0;
            keep = '0;
            for (int i = 0; i < PlaneBytes; i++) begin
              if (pos[p] + i < cur[p].bytes.size()) begin
                data[8*i+:8] = cur[p].bytes[pos[p]+i];
                keep[i] = 1'b1;
              end else begin
                data[8*i+:8] = 8'(rng.next());
              end
            end
            rx_tvalid[p] <= 1'b1;
            rx_tdata[p]  <= data;
            rx_tkeep[p]  <= keep;
            rx_tlast[p]  <= pos[p] + PlaneBytes >= cur[p].bytes.size();
            rx_tuser[p]  <= cur[p].mac_err && pos[p] + PlaneBytes >= cur[p].bytes.size();
          end else begin
            rx_tvalid[p] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // frames
  // ---------------------------------------------------------------------------

  function automatic tb_frame new_frame(int plane, bit [7:0] opcode, bit [QpnW-1:0] qpn,
                                        bit [PsnW-1:0] psn);
    tb_frame f = new();
    f.plane = plane;
    f.opcode = opcode;
    f.dest_qpn = qpn;
    f.psn = psn;
    f.ev = 16'(rng.next());
    f.dscp = is_data(opcode) ? glb.dscp_data : glb.dscp_ctrl;
    f.ecn = rng.chance(100_000) ? 2'b11 : 2'b10;
    f.ack_req = rng.chance(300_000);
    f.tsh = is_data(opcode);
    f.src_mac = {32'h0200_0000, 16'(plane + 16'h100)};
    f.src_gid = {96'hFE80_0000_0000_0000_0000_0000, 32'(rng.next())};
    return f;
  endfunction

  function automatic void data_ext(tb_frame f, tb_pkt p);
    f.ext = {};
    put(f.ext, {p.last_psn, 4'(p.attempt), p.first, p.last, 2'b00, p.imm_msn, 16'h0000}, 8);
    if (f.tsh) put(f.ext, {32'(cycle), 32'h0}, 8);
    put(f.ext, p.va, 8);
    put(f.ext, p.rkey, 4);
    put(f.ext, p.dma_len, 4);
    if (p.imm) put(f.ext, p.imm_data, 4);
  endfunction

  // a control frame or a faulty one; data frames of the requester come below
  task automatic random_frame(int plane);
    tb_frame f;
    int kind = rng.below(9);
    int q = rng.below(qps);
    bit [QpnW-1:0] qpn = QpnBase + QpnW'(q);
    case (kind)
      0: begin
        f = new_frame(plane, OpSack, qpn, 24'(rng.next()));
        repeat (SethBytes + CcStateBytes) f.ext.push_back(8'(rng.next()));
      end
      1: begin
        f = new_frame(plane, OpNack, qpn, 24'(rng.next()));
        repeat (NethBytes) f.ext.push_back(8'(rng.next()));
      end
      2: begin
        f = new_frame(plane, OpRprobe, qpn, 24'(rng.next()));
        repeat (PethBytes) f.ext.push_back(8'(rng.next()));
      end
      3: begin
        f = new_frame(plane, OpEpReq, EndpointQpn, 24'(rng.next()));
        f.ext.push_back(rng.chance(500_000) ? EpPathProbe : EpPortStatus);
        repeat (ErthBytes - 1) f.ext.push_back(8'(rng.next()));
      end
      4: begin
        f = new_frame(plane, OpEpReply, EndpointQpn, 24'(rng.next()));
        repeat (EethBytes) f.ext.push_back(8'(rng.next()));
      end
      5: begin
        f = new_frame(plane, 8'hC5, qpn, 24'(rng.next()));
        repeat (8) f.ext.push_back(8'(rng.next()));
      end
      6: begin
        // a QP that was never made ready, or the endpoint QPN for a SACK
        f = new_frame(
            plane,
            OpSack,
            rng.chance(
                500_000
            ) ? QpnBase + QpnW'(MaxQps) : EndpointQpn,
            24'(rng.next())
        );
        repeat (SethBytes + CcStateBytes) f.ext.push_back(8'(rng.next()));
      end
      7: begin
        f = new_frame(plane, OpEpReq, EndpointQpn, 24'(rng.next()));
        f.ext.push_back(8'h07);
        repeat (ErthBytes - 1) f.ext.push_back(8'(rng.next()));
      end
      default: begin
        f = new_frame(plane, OpNack, qpn, 24'(rng.next()));
        repeat (NethBytes) f.ext.push_back(8'(rng.next()));
        f.dscp = glb.dscp_trim;
      end
    endcase
    case (rng.below(
        6
    ))
      0: f.mac_err = 1;
      1: f.bad_icrc = 1;
      2: f.bad_ethertype = 1;
      3: f.bad_port = 1;
      default: ;
    endcase
    if (!rng.chance(fault_ppm)) begin
      f.mac_err = 0;
      f.bad_icrc = 0;
      f.bad_ethertype = 0;
      f.bad_port = 0;
    end
    f.build();
    queue_frame(f);
  endtask

  // ---------------------------------------------------------------------------
  // requester model
  // ---------------------------------------------------------------------------

  task automatic make_messages(int q, int count);
    int made = 0;
    bit [PsnW-1:0] psn = psn_add(q_start[q], pkts[q].size());
    while (made < count) begin
      int pkts_in_msg = 1 + rng.below(4);
      bit imm = rng.chance(imm_ppm);
      int lens[$];
      int total = 0;
      longint unsigned va;
      if (pkts_in_msg > count - made) pkts_in_msg = count - made;
      for (int i = 0; i < pkts_in_msg; i++) begin
        int len = (i == pkts_in_msg - 1) ? rng.below(max_len + 1) : 1 + rng.below(max_len);
        if (rng.chance(100_000)) len = max_len;
        lens.push_back(len);
        total += len;
      end
      va = next_va[q] + rng.below(DpBytes);
      next_va[q] = va + total + 64;
      for (int i = 0; i < pkts_in_msg; i++) begin
        tb_pkt p = new();
        p.qp = q;
        p.psn = psn_add(psn, i);
        p.last_psn = psn_add(psn, pkts_in_msg - 1);
        p.first = i == 0;
        p.last = i == pkts_in_msg - 1;
        p.imm = imm;
        p.imm_msn = imm ? next_msn[q] : 16'h0;
        p.imm_data = 32'(rng.next());
        p.dma_len = 32'(total);
        p.va = va;
        p.rkey = q_rkey[q];
        p.payload = new[lens[i]];
        foreach (p.payload[b]) p.payload[b] = 8'(rng.next());
        va += lens[i];
        pkts[q].push_back(p);
      end
      if (imm) begin
        for (int i = 1; i < pkts_in_msg; i++) begin
          pkts[q][pkts[q].size()-1-i].imm_data = pkts[q][pkts[q].size()-1].imm_data;
        end
        imm_last[q].push_back(psn_add(psn, pkts_in_msg - 1));
        imm_data_q[q].push_back(pkts[q][pkts[q].size()-1].imm_data);
        imm_len_q[q].push_back(32'(total));
        next_msn[q]++;
      end
      psn = psn_add(psn, pkts_in_msg);
      made += pkts_in_msg;
    end
  endtask

  function automatic tb_pkt pkt_of(int q, bit [PsnW-1:0] psn);
    int index = int'(PsnW'(psn - q_start[q]));
    if (q < 0 || q >= qps || index >= pkts[q].size()) return null;
    return pkts[q][index];
  endfunction

  // one transmission: reordering, trims, duplicates and losses come from the fabric
  task automatic send_pkt(tb_pkt p, bit bad_access);
    tb_frame f;
    int plane = rng.below(NumPlanes);
    f = new_frame(plane, p.imm ? OpWriteImm : OpWrite, QpnBase + QpnW'(p.qp), p.psn);
    f.rtx = p.attempt > 0;
    f.dscp = f.rtx ? glb.dscp_rtx : glb.dscp_data;
    f.tsh = rng.chance(900_000);
    f.pkt = p;
    data_ext(f, p);
    if (bad_access) begin
      // a copy with a wrong rkey
      for (int i = 0; i < 4; i++) f.ext[ext_bytes(f.opcode, f.tsh)-(p.imm?12 : 8)+i] ^= 8'hA5;
    end
    foreach (p.payload[i]) f.payload.push_back(p.payload[i]);
    if (rng.chance(trim_ppm)) begin
      if (rng.chance(500_000)) f.dscp = glb.dscp_trim;
      else f.trim_len = 1;
    end
    f.build();
    if (f.trim_len) f.cut(ExtOffset + ext_bytes(f.opcode, f.tsh) + rng.below(p.payload.size() + 1));
    p.sent++;
    timers.push_back(p);
    timer_due.push_back(cycle + 3000 + 4 * reorder);
    timer_sent.push_back(p.sent);
    if (rng.chance(drop_ppm)) return;
    fabric.push_back(f);
    fabric_due.push_back(cycle + rng.below(reorder + 1));
    if (rng.chance(dup_ppm)) begin
      tb_frame g = new_frame(rng.below(NumPlanes), f.opcode, f.dest_qpn, f.psn);
      g.rtx = f.rtx;
      g.dscp = f.dscp == glb.dscp_trim ? glb.dscp_data : f.dscp;
      g.tsh = f.tsh;
      g.ext = f.ext;
      g.payload = f.payload;
      g.pkt = p;
      g.build();
      fabric.push_back(g);
      fabric_due.push_back(cycle + rng.below(reorder + 1));
    end
  endtask

  // the requester keeps to the edge and to the WriteIMM limit
  function automatic bit in_window(int q, tb_pkt p);
    if (p.imm && int'(p.imm_msn) - imm_done[q] >= (1 << q_ring_log2[q])) return 0;
    if (!m_mpr_known[q]) return 1;
    return psn_lt(p.psn, m_edge[q]);
  endfunction

  int pending_frames;

  always @(posedge clk) begin
    if (rst_n && traffic_on) begin
      // the fabric hands frames to the planes when their delay is over
      for (int i = 0; i < fabric.size(); i++) begin
        if (fabric_due[i] <= cycle) begin
          queue_frame(fabric[i]);
          fabric.delete(i);
          fabric_due.delete(i);
          break;
        end
      end

      // timeouts
      while (timers.size() > 0 && timer_due[0] <= cycle) begin
        automatic tb_pkt p = timers.pop_front();
        automatic int sent = timer_sent.pop_front();
        void'(timer_due.pop_front());
        if (!p.acked && p.sent == sent && !stopped[p.qp]) p.resend = 1;
      end

      // one transmission per cycle at most
      pending_frames = fabric.size();
      for (int p = 0; p < NumPlanes; p++) pending_frames += plane_q[p].size();
      if (pending_frames < outstanding && sender_on) begin
        automatic int q = rng.below(qps);
        automatic tb_pkt chosen = null;
        if (!stopped[q] && q_live[q]) begin
          for (int i = acked[q]; i < pkts[q].size() && i < acked[q] + 128; i++) begin
            automatic tb_pkt p = pkts[q][i];
            if (p.resend && p.due <= cycle && !p.acked) begin
              chosen = p;
              break;
            end
          end
          if (chosen != null) begin
            chosen.resend  = 0;
            chosen.attempt = (chosen.attempt + 1) % 16;
          end else if (next_new[q] < pkts[q].size() && rng.chance(spray_ppm)) begin
            // a packet further on in the window, as spraying over many paths delivers it
            automatic int span = int'(PsnW'(m_edge[q] - pkts[q][next_new[q]].psn));
            automatic int pick = next_new[q] + rng.below(span > 1024 ? 1 : span);
            if (span > 0 && span <= 1024 && pick < pkts[q].size() && !pkts[q][pick].sent_once &&
                !pkts[q][pick].imm) begin
              chosen = pkts[q][pick];
            end
          end else if (next_new[q] < pkts[q].size() && (in_window(
                  q, pkts[q][next_new[q]]
              ) || (rng.chance(
                  20_000
              ) && !pkts[q][next_new[q]].imm))) begin
            chosen = pkts[q][next_new[q]];
          end
          if (chosen != null) begin
            chosen.sent_once = 1;
            while (next_new[q] < pkts[q].size() && pkts[q][next_new[q]].sent_once) next_new[q]++;
          end
          if (chosen != null) send_pkt(chosen, rng.chance(access_ppm));
        end
      end

      // control and faulty frames beside the data
      for (int p = 0; p < NumPlanes; p++) begin
        if (rng.chance(ctrl_ppm) && plane_q[p].size() < outstanding / NumPlanes) random_frame(p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // receive outputs against the expectations
  // ---------------------------------------------------------------------------

  longint trk_latency = 1000;

  task automatic match_rx(int dest, rx_hdr_t got);
    int p = int'(got.plane);
    string where = $sformatf("rx dest %0d plane %0d", dest, p);
    while (1) begin
      tb_frame f;
      int reason;
      bit trimmed;
      if (exp_q[dest][p].size() == 0) begin
        fail($sformatf("%s: unexpected header %p", where, got));
        return;
      end
      f = exp_q[dest][p].pop_front();
      void'(rx_dest(f, reason, trimmed));
      if (loose && (f.psn != got.psn || f.opcode != got.opcode || f.ev != got.ev)) begin
        // dropped at a full queue; counted by the statistics check
        exp_cnt[p][CntDispatched]--;
        continue;
      end
      compare_hdr(where, got, expect_hdr(f, trimmed));
      // first beat at the port to the header at the tracker, on the fastest frame
      if (dest == TbTrk && cycle - f.first_beat < trk_latency) trk_latency = cycle - f.first_beat;
      return;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (dl_hdr_valid && dl_hdr_ready) begin
        match_rx(TbDl, dl_hdr);
        dl_seen.push_back(dl_hdr);
        if (dl_hdr.no_buf) exp_cnt[dl_hdr.plane][CntNoBuf]++;
      end
      for (int d = 1; d <= 3; d++) begin
        if (ctl_valid[d] && ctl_ready[d]) match_rx(d + 1, ctl_hdr[d]);
      end
      if (rst_n_q && rx_tready !== {NumPlanes{1'b1}}) fail("rx_tready low out of reset");
    end else if (cycle > 0 && rx_tready !== '0) begin
      fail("rx_tready high in reset");
    end
  end

  always @(posedge clk) begin
    for (int d = 1; d <= 3; d++) ctl_ready[d] <= rst_n && rng.chance(consumer_ppm);
    arrival_ready <= rst_n && rng.chance(arrival_ppm);
    err_ready <= rst_n && rng.chance(500_000);
  end

  // ---------------------------------------------------------------------------
  // delivery model
  // ---------------------------------------------------------------------------

  function automatic void model_init(int q, bit [PsnW-1:0] start);
    m_cum[q]  = start;
    m_high[q] = start;
    m_mpr[q]  = q_mpr_max[q];
    m_edge[q] = psn_block_start(start) + PsnW'(64 * m_mpr[q]);
    m_run[q]  = 0;
    m_recv[q].delete();
    for (int i = 0; i < 5; i++) m_count[q][i] = 0;
    m_placed[q] = start;
    m_failed[q] = 0;
    m_mpr_known[q] = 1;
  endfunction

  function automatic int pool_used();
    int used = 0;
    for (int q = 0; q < qps; q++) used += m_run[q];
    return used;
  endfunction

  function automatic bit access_ok(int q, rx_hdr_t h);
    reth_t reth;
    int at = h.tsh ? MethBytes + TsethBytes : MethBytes;
    reth = reth_t'(h.ext[ExtHdrW-8*at-1-:$bits(reth_t)]);
    return reth.rkey == q_rkey[q] && reth.va >= q_base[q] &&
        reth.va + h.len <= q_base[q] + q_len[q];
  endfunction

  // one descriptor against the arrival the delivery layer reported for it
  task automatic check_arrival(rx_hdr_t h, arrival_t a);
    int q = int'(h.qp);
    bit [PsnW-1:0] p = h.psn;
    meth_t meth = meth_t'(h.ext[ExtHdrW-1-:$bits(meth_t)]);
    arrival_kind_e kind;
    nack_reason_e reason = NackNone;
    int rel;
    int need;
    bit hole = 0;
    string where = $sformatf("qp %0d psn %h", q, p);
    tb_pkt pk;
    if (a.qp != h.qp || a.psn != h.psn || a.ev != h.ev || a.plane != h.plane ||
        a.attempt != meth.attempt || a.len != h.len || a.ecn_ce != (h.ecn == 2'b11) ||
        a.arrival_ts != h.arrival_ts) begin
      fail($sformatf("%s: arrival fields %p for header %p", where, a, h));
    end
    begin
      bit [PsnW-BlockPsnW-1:0] blocks = p[PsnW-1:BlockPsnW] - m_cum[q][PsnW-1:BlockPsnW];
      rel = int'(blocks);
    end
    need = (rel < 16 && rel >= m_run[q]) ? rel - m_run[q] + 1 : 0;
    if (h.trimmed) begin
      kind   = ArrNack;
      reason = NackTrimmed;
    end else if (h.no_buf) begin
      kind   = ArrNack;
      reason = NackResource;
    end else if (psn_lt(p, m_cum[q]) || m_recv[q].exists(p)) begin
      kind = ArrDup;
    end else if (!psn_lt(p, m_edge[q]) && m_mpr_known[q]) begin
      kind   = ArrNack;
      reason = NackResource;
    end else if (a.kind == ArrNack && a.reason == NackResource) begin
      // no block: only near an empty pool
      if (NumBlocks - pool_used() >= need + 40 && m_mpr_known[q]) begin
        fail($sformatf(
             "%s: resource NACK with %0d blocks free, %0d needed",
             where,
             NumBlocks - pool_used(),
             need
             ));
      end
      kind   = ArrNack;
      reason = NackResource;
    end else if (!access_ok(q, h)) begin
      kind   = ArrNack;
      reason = NackAccess;
    end else begin
      kind = ArrNew;
      hole = psn_lt(m_high[q], p);
      if (NumBlocks - pool_used() < need) begin
        fail($sformatf("%s: %0d blocks taken with %0d free", where, need, NumBlocks - pool_used()));
      end
    end
    if (a.kind != kind || a.reason != reason || (kind == ArrNew && a.hole != hole)) begin
      fail($sformatf(
           "%s: arrival %s reason %0d hole %0d, model %s reason %0d hole %0d",
           where,
           a.kind.name(),
           a.reason,
           a.hole,
           kind.name(),
           reason,
           hole
           ));
      return;
    end
    pk = pkt_of(q, p);
    case (kind)
      ArrNew: begin
        m_count[q][CntPlaced]++;
        m_recv[q][p] = 1;
        if (rel >= m_run[q]) m_run[q] = rel + 1;
        m_high[q] = psn_max(m_high[q], psn_add(p, 1));
        while (m_recv[q].exists(
            m_cum[q]
        )) begin
          m_recv[q].delete(m_cum[q]);
          m_cum[q] = psn_add(m_cum[q], 1);
          if (m_cum[q][BlockPsnW-1:0] == 0 && m_run[q] > 0) m_run[q]--;
        end
        if (m_mpr_known[q]) m_edge[q] = psn_edge(m_edge[q], m_cum[q], MprBlkW'(m_mpr[q]));
        if (pk != null) begin
          if (!pk.acked) acked_advance(pk);
          for (int i = 0; i < h.len; i++) expect_mem[pk.va+i] = pk.payload[i];
        end
      end
      ArrDup: begin
        m_count[q][CntDup]++;
        if (pk != null && !pk.acked) acked_advance(pk);
      end
      default: begin
        if (reason == NackTrimmed) m_count[q][CntNackTrim]++;
        if (reason == NackResource) m_count[q][CntNackRes]++;
        if (reason == NackAccess) m_count[q][CntNackAcc]++;
        if (pk != null && !pk.acked) begin
          pk.resend = 1;
          pk.due = cycle + ((reason == NackResource) ? 200 + rng.below(400) : 0);
        end
      end
    endcase
  endtask

  function automatic void acked_advance(tb_pkt p);
    p.acked = 1;
    while (acked[p.qp] < pkts[p.qp].size() && pkts[p.qp][acked[p.qp]].acked) acked[p.qp]++;
  endfunction

  arrival_t last_arrival;
  bit last_arrival_new;

  // the placed-through PSN never passes a WriteIMM whose completion was not taken
  task automatic check_placed(string where, int q, bit [PsnW-1:0] placed);
    if (imm_done[q] < imm_last[q].size() && psn_lt(imm_last[q][imm_done[q]], placed)) begin
      fail($sformatf(
           "%s: qp %0d placed %h passes WriteIMM %0d ending %h before its completion",
           where,
           q,
           placed,
           imm_done[q],
           imm_last[q][imm_done[q]]
           ));
    end
    if (m_failed[q] && psn_lt(m_fail_psn[q], placed)) begin
      fail($sformatf("%s: qp %0d placed %h passes failed psn %h", where, q, placed, m_fail_psn[q]));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && arrival_valid && arrival_ready) begin
      automatic int q = int'(arrival.qp);
      last_activity = cycle;
      case (arrival.kind)
        ArrPlaced: begin
          if (!psn_le(m_placed[q], arrival.psn)) begin
            fail($sformatf(
                 "qp %0d placed-through moved back from %h to %h", q, m_placed[q], arrival.psn));
          end
          if (!psn_le(arrival.psn, m_cum[q])) begin
            fail($sformatf(
                 "qp %0d placed-through %h beyond cumulative ack %h", q, arrival.psn, m_cum[q]));
          end
          check_placed("arrival", q, arrival.psn);
          m_placed[q] = arrival.psn;
        end
        ArrMprChg: begin
          // a grant follows the arrival that earned it; otherwise the QP went idle
          if (last_arrival_new && last_arrival.qp == arrival.qp && m_mpr[q] < q_mpr_max[q] &&
              idle_ticks != 0) begin
            m_mpr[q]++;
          end else if (idle_ticks != 0) begin
            m_mpr[q] = 1;
            if (m_high[q] == m_cum[q]) m_run[q] = 0;
          end else begin
            fail($sformatf("qp %0d MPR change without the idle sweep", q));
          end
          m_edge[q] = psn_edge(m_edge[q], m_cum[q], MprBlkW'(m_mpr[q]));
        end
        default: begin
          if (arrival.kind == ArrNack && arrival.reason == NackRemoteErr) begin
            if (!slverr) fail($sformatf("qp %0d remote-error NACK without an injected error", q));
            if (!m_failed[q] || psn_lt(arrival.psn, m_fail_psn[q])) m_fail_psn[q] = arrival.psn;
            m_failed[q] = 1;
            check_placed("remote NACK", q, m_placed[q]);
          end else begin
            automatic rx_hdr_t h;
            do begin
              if (dl_seen.size() == 0) begin
                fail($sformatf("arrival %p without a descriptor", arrival));
                break;
              end
              h = dl_seen.pop_front();
              if (!q_live[h.qp] || q_error[h.qp]) dl_dropped++;
            end while (!q_live[h.qp] || q_error[h.qp]);
            check_arrival(h, arrival);
          end
        end
      endcase
      last_arrival = arrival;
      last_arrival_new = arrival.kind == ArrNew;
    end
  end

  // responder completions, in message order per QP
  always @(posedge clk) begin
    if (!rst_n) begin
      resp_cpl_ready <= 1'b0;
    end else begin
      resp_cpl_ready <= imm_stall ? (cycle % 6000 > 4000 && rng.chance(
          300_000
      )) : rng.chance(
          700_000
      );
      if (resp_cpl_valid && resp_cpl_ready) begin
        automatic int q = int'(resp_cpl.qp);
        last_activity = cycle;
        if (imm_done[q] >= imm_last[q].size()) begin
          fail($sformatf("qp %0d completion %p with no WriteIMM left", q, resp_cpl));
        end else if (resp_cpl.imm_msn != 16'(imm_done[q]) ||
                     resp_cpl.imm_data != imm_data_q[q][imm_done[q]] ||
                     resp_cpl.byte_len != imm_len_q[q][imm_done[q]] ||
                     resp_cpl.status != CqeStatusOk) begin
          fail($sformatf(
               "qp %0d completion %p, expected msn %0d data %h length %0d",
               q,
               resp_cpl,
               imm_done[q],
               imm_data_q[q][imm_done[q]],
               imm_len_q[q][imm_done[q]]
               ));
        end else if (psn_le(m_cum[q], imm_last[q][imm_done[q]])) begin
          fail($sformatf(
               "qp %0d completion of msn %0d before its last psn %h was received",
               q,
               imm_done[q],
               imm_last[q][imm_done[q]]
               ));
        end
        imm_done[q]++;
      end
    end
  end

  // placement errors
  int err_seen;
  int err_qp = -1;

  always @(posedge clk) begin
    if (rst_n && err_valid && err_ready) begin
      automatic int q = int'(err.qp);
      err_seen++;
      // the NACK of the same failure may still be on its way
      if (!slverr || err.code != ErrPlacement) fail($sformatf("error request %p", err));
      err_qp = q;
      stopped[q] = 1;
    end
  end

  // snapshots: monotone during traffic, exact at the end
  bit [PsnW-1:0] snap_cum[MaxQps];
  bit [PsnW-1:0] snap_placed[MaxQps];
  bit snap_seen[MaxQps];
  snapshot_t snap_last;
  bit snap_got;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_req_valid <= 1'b0;
    end else begin
      if (snap_req_valid && snap_req_ready) snap_req_valid <= 1'b0;
      if (snaps_on && !snap_busy && !snap_req_valid && rng.chance(20_000)) begin
        snap_req_valid <= 1'b1;
        snap_req_qp <= QpW'(rng.below(qps));
      end
      if (snap_valid) begin
        automatic int q = int'(snap.qp);
        snap_last = snap;
        snap_got  = 1;
        if (q < qps && q_live[q] && !q_error[q]) begin
          automatic bit [PsnW-1:0] rel = snap.bitmap_base - psn_block_start(snap.cum_ack);
          automatic bit at_cum = snap.bitmap_base == psn_block_start(snap.cum_ack);
          if (snap_seen[q] && (!psn_le(
                  snap_cum[q], snap.cum_ack
              ) || !psn_le(
                  snap_placed[q], snap.placed_psn
              ))) begin
            fail($sformatf(
                 "qp %0d snapshot moved back: %h %h to %h %h",
                 q,
                 snap_cum[q],
                 snap_placed[q],
                 snap.cum_ack,
                 snap.placed_psn
                 ));
          end
          // the reported block lies in the window; in the cumulative ack's
          // block the bits below it are set and its own bit is clear
          if (!psn_le(
                  snap.placed_psn, snap.cum_ack
              ) || snap.bitmap_base[5:0] != '0 || rel >= PsnW'(64 * 16) || (at_cum && (
                  (snap.bitmap & below_mask(snap.cum_ack[5:0])) != below_mask(snap.cum_ack[5:0]) ||
                  snap.bitmap[snap.cum_ack[5:0]])) || snap.imm_limit != imm_limit(
                  q_ring_log2[q]
              )) begin
            fail($sformatf("qp %0d inconsistent snapshot %p", q, snap));
          end
          check_placed("snapshot", q, snap.placed_psn);
          snap_cum[q] = snap.cum_ack;
          snap_placed[q] = snap.placed_psn;
          snap_seen[q] = 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // control: configuration bus and QP events
  // ---------------------------------------------------------------------------

  task automatic cfg_access(int unit, bit write, bit [7:0] table_id, int index,
                            bit [CfgRowW-1:0] wdata, output bit [CfgRowW-1:0] rdata,
                            output bit error);
    logic [CfgRowW-1:0] row;
    u_cfg.access(unit, unit == TbUnitRx ? UnitRx : UnitDeliver, write, table_id, index, wdata,
                 error, row);
    rdata = row;
  endtask

  task automatic qp_event(int q, qp_state_e state);
    @(posedge clk);
    qp_evt.qp <= QpW'(q);
    qp_evt.state <= state;
    qp_evt.rx_psn <= (state == QpReady) ? q_start[q] : '0;
    do @(posedge clk); while (qp_evt_ready !== 2'b11);
    qp_evt_valid <= 1'b1;
    @(posedge clk);
    qp_evt_valid <= 1'b0;
  endtask

  task automatic setup_qp(int q);
    qpc_t ctx = '0;
    bit [CfgRowW-1:0] rdata;
    bit error;
    q_base[q] = 64'h0000_0010_0000_0000 + 64'(q) * 64'h100_0000 + 64'(rng.below(4096));
    q_len[q] = 32'h00F0_0000;
    q_rkey[q] = 32'(rng.next());
    q_ring_base[q] = 16'(q * 4);
    q_ring_log2[q] = 4'(rng.below(3));
    q_mpr_max[q] = mpr_max;
    next_va[q] = q_base[q] + 64'(rng.below(256));
    ctx.rx_base = q_base[q];
    ctx.rx_len = q_len[q];
    ctx.rx_rkey = q_rkey[q];
    ctx.imm_ring_base = q_ring_base[q];
    ctx.imm_ring_log2 = q_ring_log2[q];
    ctx.mpr_max_blocks = 5'(mpr_max);
    ctx.dest_qpn = 24'h123456;
    for (int unit = 0; unit < 2; unit++) begin
      cfg_access(unit, 1, TblQpc, q, CfgRowW'(ctx), rdata, error);
      if (error) fail($sformatf("unit %0d refused the context of qp %0d", unit, q));
    end
    cfg_access(TbUnitDl, 0, TblQpc, q, '0, rdata, error);
    begin
      qpc_t back = qpc_t'(rdata[$bits(qpc_t)-1:0]);
      qpc_t want = '0;
      want.rx_base = ctx.rx_base;
      want.rx_len = ctx.rx_len;
      want.rx_rkey = ctx.rx_rkey;
      want.imm_ring_base = ctx.imm_ring_base;
      want.imm_ring_log2 = ctx.imm_ring_log2;
      want.mpr_max_blocks = ctx.mpr_max_blocks;
      if (error || back !== want) fail($sformatf("qp %0d context read back %p", q, back));
    end
    cfg_access(TbUnitRx, 0, TblQpc, q, '0, rdata, error);
    if (error || rdata != '0) fail($sformatf("rx answered qp %0d context with %h", q, rdata));
    q_start[q] = wrap ? 24'hFFFF80 - 24'(rng.below(100)) : '0;
    qp_event(q, QpReady);
    q_live[q]  = 1;
    q_error[q] = 0;
    model_init(q, q_start[q]);
  endtask

  // ---------------------------------------------------------------------------
  // end checks
  // ---------------------------------------------------------------------------

  task automatic wait_quiet(int cycles);
    longint start = cycle;
    last_activity = cycle;
    while (cycle - last_activity < cycles) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        fail("no quiet period");
        break;
      end
    end
  endtask

  task automatic take_snapshot(int q, output snapshot_t s);
    wait (!snap_req_valid);
    snap_busy = 1;
    snap_got  = 0;
    @(posedge clk);
    snap_req_valid <= 1'b1;
    snap_req_qp <= QpW'(q);
    do @(posedge clk); while (!snap_got);
    s = snap_last;
    snap_busy = 0;
  endtask

  task automatic final_checks(bit exact_pool);
    bit [CfgRowW-1:0] row;
    bit error;
    snapshot_t s;
    int used = 0;
    snaps_on = 0;
    repeat (20) @(posedge clk);
    for (int q = 0; q < qps; q++) begin
      bit [63:0] bits;
      if (!q_live[q] || q_error[q]) continue;
      // every block still pending is reported in turn, each exact
      for (int n = 0; n <= 16; n++) begin
        take_snapshot(q, s);
        bits = (s.bitmap_base == psn_block_start(m_cum[q])) ? below_mask(m_cum[q][5:0]) : '0;
        for (int i = 0; i < 64; i++) begin
          if (m_recv[q].exists(s.bitmap_base + PsnW'(i))) bits[i] = 1'b1;
        end
        if (s.cum_ack != m_cum[q] || s.bitmap != bits || s.mpr_blocks != 8'(m_mpr[q]) ||
            (!m_failed[q] && s.placed_psn != m_cum[q])) begin
          fail($sformatf(
               "qp %0d final snapshot %p, model cum %h bits %h mpr %0d",
               q,
               s,
               m_cum[q],
               bits,
               m_mpr[q]
               ));
        end
        if (!s.more) break;
        if (n == 16) fail($sformatf("qp %0d still reports pending blocks", q));
      end
      if (imm_done[q] != imm_last[q].size() && !m_failed[q]) begin
        fail($sformatf("qp %0d: %0d of %0d WriteIMM completions", q, imm_done[q], imm_last[q].size()
             ));
      end
      cfg_access(TbUnitDl, 0, TblStats, q, '0, row, error);
      if (error || row[31:0] != 32'(m_count[q][CntPlaced]) ||
          row[47:32] != 16'(m_count[q][CntDup]) || row[63:48] != 16'(m_count[q][CntNackTrim]) ||
          row[79:64] != 16'(m_count[q][CntNackRes]) || row[95:80] != 16'(m_count[q][CntNackAcc])) begin
        fail($sformatf("qp %0d counters %h, model %p", q, row[95:0], m_count[q]));
      end
      if (exact_pool && int'(row[176+:RunW]) != m_run[q]) begin
        fail($sformatf("qp %0d holds %0d blocks, model %0d", q, row[176+:RunW], m_run[q]));
      end
      used += int'(row[176+:RunW]);
    end
    cfg_access(TbUnitDl, 0, TblStats, int'(StatsUnitRow), '0, row, error);
    if (error || int'(row[31:0]) != used) begin
      fail($sformatf("pool reports %0d blocks in use, QP rows hold %0d", row[31:0], used));
    end
    $display(
        "delivery unit row: blocks %0d, dropped %0d, bursts %0d, write errors %0d, completions %0d, grants %0d, shrinks %0d, idle releases %0d, no-block NACKs %0d",
        row[31:0], row[63:32], row[95:64], row[127:96], row[159:128], row[191:160], row[223:192],
        row[255:224], row[287:256]);
    cfg_access(TbUnitDl, 0, TblStats, NumQp + 1, '0, row, error);
    if (!error) fail("delivery layer answered a statistics row beyond the QPs");
    cfg_access(TbUnitRx, 0, 8'h55, 0, '0, row, error);
    if (!error) fail("receive parser answered an unknown table");

    // receive statistics per plane; with full queues, headers never seen were dropped
    for (int p = 0; p < NumPlanes; p++) begin
      if (loose) begin
        for (int d = 1; d < TbDests; d++) begin
          exp_cnt[p][CntDispatched] -= exp_q[d][p].size();
          exp_q[d][p].delete();
        end
      end
      cfg_access(TbUnitRx, 0, TblStats, p, '0, row, error);
      $display(
          "plane %0d: frames %0d dispatched %0d trimmed %0d no buffer %0d, drops: MAC %0d form %0d ICRC %0d opcode %0d trimmed control %0d QP %0d full %0d queue %0d",
          p, row[31:0], row[95:64], row[127:96], row[159:128], row[191:160], row[223:192],
          row[255:224], row[287:256], row[319:288], row[351:320], row[383:352], row[415:384]);
      for (int c = 0; c < NumCnt; c++) begin
        longint want = exp_cnt[p][c];
        if (loose && (c == CntFull || c == CntQueue || c == CntTrimmed || c == CntNoBuf)) continue;
        if (c == CntBytes) want = want % (64'd1 << 32);
        if (row[32*c+:32] != 32'(want)) begin
          fail($sformatf("plane %0d counter %0d is %0d, model %0d", p, c, row[32*c+:32], want));
        end
      end
      if (loose && row[32*CntFull+:32] + row[32*CntQueue+:32] !=
          32'(exp_cnt[p][CntFrames] - exp_cnt[p][CntDispatched] - exp_cnt[p][CntMac] -
              exp_cnt[p][CntForm] - exp_cnt[p][CntIcrc] - exp_cnt[p][CntOpcode] -
              exp_cnt[p][CntTrimCtrl] - exp_cnt[p][CntQp])) begin
        fail($sformatf(
             "plane %0d: %0d full drops do not account for the missing headers",
             p,
             row[32*CntFull+:32] + row[32*CntQueue+:32]
             ));
      end
      if (row[32*StatLinesUsed+:32] != 0) begin
        fail($sformatf("plane %0d still holds %0d buffer lines", p, row[32*StatLinesUsed+:32]));
      end
      for (int d = 1; d < TbDests; d++) begin
        if (exp_q[d][p].size() != 0 && !loose) begin
          fail($sformatf(
               "plane %0d: %0d headers for destination %0d never came", p, exp_q[d][p].size(), d));
        end
      end
    end

    // placed bytes; a QP whose placement failed is not checked
    foreach (expect_mem[address]) begin
      byte unsigned got[];
      int owner = int'((address - 64'h0000_0010_0000_0000) / 64'h100_0000);
      if (owner >= 0 && owner < qps && m_failed[owner]) continue;
      u_mem.backdoor_read(address, 1, got);
      if (got[0] != expect_mem[address]) begin
        fail($sformatf("host byte %h is %h, expected %h", address, got[0], expect_mem[address]));
        break;
      end
    end
    if (dl_seen.size() != 0) fail($sformatf("%0d descriptors without an arrival", dl_seen.size()));
    u_mem.check_idle();
  endtask

  // ---------------------------------------------------------------------------
  // test sequences
  // ---------------------------------------------------------------------------

  task automatic init_glb();
    glb = '0;
    glb.rx_enable = 1'b1;
    glb.dscp_data = 6'd10;
    glb.dscp_rtx = 6'd12;
    glb.dscp_ctrl = 6'd48;
    glb.dscp_trim = 6'd8;
    glb.qpn_base = QpnBase;
    glb.tick_cycles = 16'd16;
    glb.mpr_reserve_blocks = 8'd4;
    glb.mpr_idle_ticks = 16'(idle_ticks);
  endtask

  task automatic clear_models();
    for (int q = 0; q < MaxQps; q++) begin
      q_live[q]  = 0;
      q_error[q] = 0;
      pkts[q].delete();
      next_new[q] = 0;
      acked[q] = 0;
      next_msn[q] = 0;
      stopped[q] = 0;
      imm_last[q].delete();
      imm_data_q[q].delete();
      imm_len_q[q].delete();
      imm_done[q]  = 0;
      snap_seen[q] = 0;
      m_recv[q].delete();
      q_start[q] = 0;
    end
    timers.delete();
    timer_due.delete();
    timer_sent.delete();
    fabric.delete();
    fabric_due.delete();
    dl_seen.delete();
    expect_mem.delete();
    for (int p = 0; p < NumPlanes; p++) begin
      plane_q[p].delete();
      for (int d = 0; d < TbDests; d++) exp_q[d][p].delete();
      for (int c = 0; c < NumCnt; c++) exp_cnt[p][c] = 0;
    end
  endtask

  task automatic start_qps();
    for (int q = 0; q < qps; q++) begin
      setup_qp(q);
      make_messages(q, packets);
    end
  endtask

  function automatic bit all_acked();
    for (int q = 0; q < qps; q++) begin
      if (!stopped[q] && acked[q] < pkts[q].size()) return 0;
    end
    return 1;
  endfunction

  task automatic run_traffic(longint limit);
    longint start = cycle;
    traffic_on = 1;
    snaps_on   = 1;
    while (!all_acked() && cycle - start < limit) @(posedge clk);
    if (!all_acked()) begin
      for (int q = 0; q < qps; q++) begin
        if (acked[q] < pkts[q].size()) begin
          fail($sformatf(
               "qp %0d: %0d of %0d packets acknowledged, cum %h",
               q,
               acked[q],
               pkts[q].size(),
               m_cum[q]
               ));
        end
      end
    end
    // control frames still queued go out before the end
    while (fabric.size() != 0 && cycle - start < limit + 20000) @(posedge clk);
    traffic_on = 0;
  endtask

  // DR-1: a window of 1,024 PSNs from an unaligned cumulative ack
  task automatic run_dr1();
    tb_pkt hold;
    traffic_on = 0;
    sender_on  = 0;
    for (int i = 0; i < 1000; i++) send_pkt(pkts[0][i], 0);
    next_new[0] = 1000;
    wait_fabric();
    hold = pkts[0][1000];
    hold.acked = 0;
    for (int i = 1001; i < 1984 + 16; i++) send_pkt(pkts[0][i], 0);
    next_new[0] = 1984 + 16;
    wait_fabric();
    if (m_cum[0] != 24'd1000 || m_run[0] != 16) begin
      fail($sformatf(
           "DR-1: cumulative ack %0d with %0d blocks before the hole is filled", m_cum[0], m_run[0]
           ));
    end
    send_pkt(hold, 0);
    wait_fabric();
    if (m_cum[0] != 24'd1984) fail($sformatf("DR-1: cumulative ack %0d after the hole", m_cum[0]));
    sender_on = 1;
  endtask

  task automatic wait_fabric();
    longint start = cycle;
    traffic_on = 1;
    while ((fabric.size() != 0 || pending_frames != 0 || dl_seen.size() != 0) &&
           cycle - start < 100000) begin
      @(posedge clk);
      pending_frames = 0;
      for (int p = 0; p < NumPlanes; p++) pending_frames += plane_q[p].size();
    end
    traffic_on = 0;
    wait_quiet(300);
  endtask

  // MPR shrink after an idle spell, then grants as the window fills again
  task automatic run_mpr_dynamic();
    bit [CfgRowW-1:0] row;
    bit error;
    snapshot_t s;
    run_traffic(100_000);
    wait_quiet(idle_ticks * 16 + 8 * NumQp + 2000);
    for (int q = 0; q < qps; q++) begin
      take_snapshot(q, s);
      if (s.mpr_blocks != 8'd1 || m_mpr[q] != 1) begin
        fail($sformatf("qp %0d: MPR %0d after the idle spell, model %0d", q, s.mpr_blocks, m_mpr[q]
             ));
      end
      cfg_access(TbUnitDl, 0, TblStats, q, '0, row, error);
      if (row[176+:RunW] != '0)
        fail($sformatf("qp %0d kept %0d blocks while idle", q, row[176+:RunW]));
    end
    for (int q = 0; q < qps; q++) make_messages(q, 1200);
    run_traffic(150_000);
    cfg_access(TbUnitDl, 0, TblStats, int'(StatsUnitRow), '0, row, error);
    if (row[191:160] == 0 || row[223:192] < qps) begin
      fail($sformatf("%0d grants and %0d shrinks", row[191:160], row[223:192]));
    end
  endtask

  task automatic run_slverr();
    // the first burst that writes into the middle of QP 0's first messages fails
    u_mem.add_error(1, pkts[0][packets/4].va, pkts[0][packets/4].va + 4096, 1);
    fork
      run_traffic(150_000);
      begin
        wait (stopped[0]);
        // the control interface moves the QP to error once its traffic has settled
        repeat (3000) @(posedge clk);
        wait_quiet(500);
        qp_event(0, QpError);
        q_error[0] = 1;
      end
    join
  endtask

  initial begin
    bit [CfgRowW-1:0] row;
    bit error;
    test = plusarg_string("test", "rx_mixed");
    seed = plusarg_int("seed", longint'($urandom));
    rng = new(64'(seed) * 64'h9E37_79B9 + 64'd17);
    qps = plusarg_int("qps", 4);
    packets = plusarg_int("packets", 200);
    max_len = plusarg_int("max_len", 600);
    reorder = plusarg_int("reorder", 60);
    drop_ppm = plusarg_int("drop_ppm", 20_000);
    trim_ppm = plusarg_int("trim_ppm", 30_000);
    dup_ppm = plusarg_int("dup_ppm", 30_000);
    access_ppm = plusarg_int("access_ppm", 5_000);
    imm_ppm = plusarg_int("imm_ppm", 400_000);
    spray_ppm = plusarg_int("spray_ppm", 0);
    ctrl_ppm = plusarg_int("ctrl_ppm", 0);
    fault_ppm = plusarg_int("fault_ppm", 300_000);
    consumer_ppm = plusarg_int("consumer_ppm", 800_000);
    arrival_ppm = plusarg_int("arrival_ppm", 800_000);
    host_ppm = plusarg_int("host_ppm", 900_000);
    gap_ppm = plusarg_int("gap_ppm", 100_000);
    mpr_max = plusarg_int("mpr_max", 16);
    idle_ticks = plusarg_int("idle_ticks", 0);
    outstanding = plusarg_int("outstanding", 24);
    imm_stall = plusarg_int("imm_stall", 0) != 0;
    slverr = plusarg_int("slverr", 0) != 0;
    mid_reset = plusarg_int("mid_reset", 0) != 0;
    wrap = plusarg_int("wrap", 0) != 0;
    dr1 = plusarg_int("dr1", 0) != 0;
    loose = plusarg_int("loose", 0) != 0;
    if (qps > MaxQps) qps = MaxQps;
    if (qps > NumQp) qps = NumQp;
    $display("test %s seed %0d: %0d planes, %0d QPs, %0d blocks", test, seed, NumPlanes, qps,
             NumBlocks);

    init_glb();
    qp_evt_valid = 1'b0;
    qp_evt = '0;
    snap_req_valid = 1'b0;
    snap_req_qp = '0;
    rx_tvalid = '0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = '0;
    rx_tuser = '0;
    u_mem.cfg.backpressure(host_ppm);
    u_mem.cfg.write_latency = 40;
    u_mem.cfg.write_jitter  = 40;
    clear_models();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    start_qps();

    if (dr1) begin
      run_dr1();
      run_traffic(100_000);
    end else if (slverr) begin
      run_slverr();
    end else if (idle_ticks != 0) begin
      run_mpr_dynamic();
    end else if (mid_reset) begin
      // reset in mid-traffic, then a fresh start with a frame in the first cycle
      fork
        run_traffic(30_000);
        begin
          repeat (1500 + rng.below(1500)) @(posedge clk);
          rst_n <= 1'b0;
        end
      join_any
      disable fork;
      traffic_on = 0;
      snaps_on   = 0;
      repeat (4) @(posedge clk);
      clear_models();
      for (int p = 0; p < NumPlanes; p++) begin
        cur[p] = null;
      end
      u_mem.flush();
      @(posedge clk);
      rst_n <= 1'b1;
      for (int p = 0; p < NumPlanes; p++) random_frame(p);
      wait_quiet(200);
      start_qps();
      run_traffic(150_000);
    end else begin
      run_traffic(200_000);
    end

    wait_quiet(3000);
    final_checks(idle_ticks == 0 && !slverr);
    if (slverr && err_seen != 1) fail($sformatf("%0d error requests, expected one", err_seen));
    if (slverr && (!m_failed[0] || err_qp != 0))
      fail("no remote-error NACK for the failed placement");
    for (int q = 0; q < qps; q++) begin
      $display("qp %0d: start %h cumulative ack %h placed %h, %0d packets, %0d WriteIMM", q,
               q_start[q], m_cum[q], m_placed[q], pkts[q].size(), imm_done[q]);
    end
    $display("%s", u_mem.report());
    $display("frames %0d, descriptors dropped for QPs not ready %0d", frames_sent, dl_dropped);
    $display("shortest first beat to tracker header: %0d cycles", trk_latency);
    finish_test();
  end

endmodule
