`timescale 1ns / 1ps

module lug_deliver_tb;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
  import lug_tb_pkg::*;

  localparam int PortDl = 0;
  localparam int PortFb = 1;
  localparam int Window = BlockPsns * MaxMprBlocks;

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TsW-1:0] now = '0;
  longint cycle = 0;
  always #1 clk = !clk;
  always @(posedge clk) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk));

  glb_cfg_t glb;
  logic [1:0] cfg_req_valid;
  logic [1:0] cfg_req_ready;
  cfg_req_t cfg_req;
  logic [1:0] cfg_rsp_valid;
  cfg_rsp_t [1:0] cfg_rsp;
  logic qp_evt_valid = 1'b0;
  logic [1:0] qp_evt_ready;
  qp_state_evt_t qp_evt = '0;

  // data headers and probes
  logic dl_hdr_valid = 1'b0;
  logic dl_hdr_ready;
  rx_hdr_t dl_hdr = '0;
  logic fb_hdr_valid = 1'b0;
  logic fb_hdr_ready;
  rx_hdr_t fb_hdr = '0;

  // delivery layer to feedback engine
  logic arr_valid;
  logic arr_ready;
  arrival_t arr;
  logic snap_req_valid;
  logic snap_req_ready;
  logic [QpW-1:0] snap_req_qp;
  logic snap_req_probe;
  logic snap_valid;
  snapshot_t snap;

  logic resp_cpl_valid;
  logic resp_cpl_ready = 1'b1;
  resp_cpl_t resp_cpl;
  logic err_valid;
  err_req_t err;
  logic ctrl_valid;
  logic ctrl_ready = 1'b1;
  ctrl_req_t ctrl;

  // host memory: every write accepted, responses held while stalled
  logic [HostIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [HostDataW-1:0] wdata;
  logic [HostDataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bvalid = 1'b0;
  logic bready;
  logic rxb_rd_valid;
  logic [PlaneIdxW-1:0] rxb_rd_plane;
  logic [RxBufLineW-1:0] rxb_rd_line;
  logic [NumPlanes-1:0] rxb_free_valid;
  logic [NumPlanes-1:0][RxLineCountW-1:0] rxb_free_lines;
  bit b_stall = 0;
  int b_owed = 0;
  // with b_delay set, each response comes that many cycles after the write's last beat
  int b_delay = 0;
  longint b_due[$];
  logic [1:0] bresp = 2'b00;
  // the next write response carries SLVERR, for one QP that must then fail
  bit slverr_next = 0;
  int err_qp = -1;
  int errs_seen = 0;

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

  lug_deliver u_dl (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .now_i           (now),
      .glb_i           (glb),
      .cfg_req_valid_i (cfg_req_valid[PortDl]),
      .cfg_req_ready_o (cfg_req_ready[PortDl]),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_valid_o (cfg_rsp_valid[PortDl]),
      .cfg_rsp_o       (cfg_rsp[PortDl]),
      .qp_evt_valid_i  (qp_evt_valid),
      .qp_evt_ready_o  (qp_evt_ready[PortDl]),
      .qp_evt_i        (qp_evt),
      .hdr_valid_i     (dl_hdr_valid),
      .hdr_ready_o     (dl_hdr_ready),
      .hdr_i           (dl_hdr),
      .rxb_rd_valid_o  (rxb_rd_valid),
      .rxb_rd_plane_o  (rxb_rd_plane),
      .rxb_rd_line_o   (rxb_rd_line),
      .rxb_rd_data_i   ('0),
      .rxb_free_valid_o(rxb_free_valid),
      .rxb_free_lines_o(rxb_free_lines),
      .arrival_valid_o (arr_valid),
      .arrival_ready_i (arr_ready),
      .arrival_o       (arr),
      .snap_req_valid_i(snap_req_valid),
      .snap_req_ready_o(snap_req_ready),
      .snap_req_qp_i   (snap_req_qp),
      .snap_req_probe_i(snap_req_probe),
      .snap_valid_o    (snap_valid),
      .snap_o          (snap),
      .resp_cpl_valid_o(resp_cpl_valid),
      .resp_cpl_ready_i(resp_cpl_ready),
      .resp_cpl_o      (resp_cpl),
      .err_valid_o     (err_valid),
      .err_ready_i     (1'b1),
      .err_o           (err),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (1'b1),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready)
  );

  lug_feedback u_fb (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .now_i           (now),
      .glb_i           (glb),
      .cfg_req_valid_i (cfg_req_valid[PortFb]),
      .cfg_req_ready_o (cfg_req_ready[PortFb]),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_valid_o (cfg_rsp_valid[PortFb]),
      .cfg_rsp_o       (cfg_rsp[PortFb]),
      .qp_evt_valid_i  (qp_evt_valid),
      .qp_evt_ready_o  (qp_evt_ready[PortFb]),
      .qp_evt_i        (qp_evt),
      .plane_up_i      ('1),
      .egress_high_i   ('0),
      .hdr_valid_i     (fb_hdr_valid),
      .hdr_ready_o     (fb_hdr_ready),
      .hdr_i           (fb_hdr),
      .arrival_valid_i (arr_valid),
      .arrival_ready_o (arr_ready),
      .arrival_i       (arr),
      .snap_req_valid_o(snap_req_valid),
      .snap_req_ready_i(snap_req_ready),
      .snap_req_qp_o   (snap_req_qp),
      .snap_req_probe_o(snap_req_probe),
      .snap_valid_i    (snap_valid),
      .snap_i          (snap),
      .ctrl_valid_o    (ctrl_valid),
      .ctrl_ready_i    (ctrl_ready),
      .ctrl_o          (ctrl)
  );

  // write responses, one per burst
  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      b_owed = 0;
      b_due.delete();
    end else begin
      if (wvalid && wlast) begin
        b_owed++;
        if (b_delay > 0) b_due.push_back(cycle + b_delay);
      end
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        bresp <= 2'b00;
        b_owed--;
      end else if (b_delay > 0) begin
        if (!bvalid && b_due.size() > 0 && cycle + 1 >= b_due[0]) begin
          bvalid <= 1'b1;
          void'(b_due.pop_front());
        end
      end else if (!bvalid && b_owed > 0 && !b_stall) begin
        bvalid <= 1'b1;
        if (slverr_next) begin
          bresp <= 2'b10;
          slverr_next = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // monitors

  typedef struct {
    longint at;
    int qp;
    seth_t seth;
    cc_state_t cc;
  } sack_t;

  sack_t sacks[$];
  arrival_t arrivals[$];
  resp_cpl_t cpls[$];
  int nacks = 0;

  always @(posedge clk) begin
    if (rst_n && ctrl_valid && ctrl_ready && ctrl.kind == CtrlSack) begin
      sack_t s;
      s.at = cycle;
      s.qp = int'(ctrl.qp);
      s.seth = seth_t'(ctrl.ext[ExtHdrW-1-:SethBytes*8]);
      s.cc = cc_state_t'(ctrl.ext[ExtHdrW-SethBytes*8-1-:CcStateBytes*8]);
      // a QP's row reflects entropy value 0 and path 0 until its first packet
      if ((s.cc.ev != '0 || s.cc.path != '0) && s.cc.path != path_of(s.cc.ev))
        fail($sformatf("SACK QP %0d reflects path %0d with entropy value %h", s.qp, s.cc.path,
                       s.cc.ev));
      sacks.push_back(s);
    end
    if (rst_n && ctrl_valid && ctrl_ready && ctrl.kind == CtrlNack) nacks++;
    // a remote-error NACK comes from the write response and carries no path
    if (rst_n && arr_valid && arr_ready && arr.kind inside {ArrNew, ArrDup, ArrNack} &&
        arr.reason != NackRemoteErr && arr.path != path_of(EvW'(arr.psn)))
      fail($sformatf("arrival of PSN %h carries path %0d", arr.psn, arr.path));
    if (rst_n && arr_valid && arr_ready) arrivals.push_back(arr);
    if (rst_n && resp_cpl_valid && resp_cpl_ready) cpls.push_back(resp_cpl);
    if (rst_n && err_valid && int'(err.qp) == err_qp && err.code == ErrPlacement) errs_seen++;
    else if (rst_n && err_valid) fail($sformatf("placement error raised for QP %0d", err.qp));
  end

  // ---------------------------------------------------------------------
  // stimulus

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic qp_event(int q, qp_state_e state, bit [PsnW-1:0] rx_psn = '0);
    @(posedge clk);
    qp_evt_valid <= 1'b1;
    qp_evt.qp <= QpW'(q);
    qp_evt.state <= state;
    qp_evt.code <= (state == QpError) ? ErrRetryExc : ErrNone;
    qp_evt.rx_psn <= rx_psn;
    do @(posedge clk); while (qp_evt_ready !== 2'b11);
    qp_evt_valid <= 1'b0;
    wait_cycles(40);
  endtask

  task automatic open_qp(int q, bit [PsnW-1:0] rx_psn, int ring_log2 = 4, int mpr = 16);
    qpc_t ctx = '0;
    bit e;
    logic [CfgRowW-1:0] row;
    ctx.rx_base = 64'h1000_0000 * (q + 1);
    ctx.rx_len = 32'h0100_0000;
    ctx.rx_rkey = 32'hA000 + q;
    ctx.imm_ring_base = 16'(16 * q);
    ctx.imm_ring_log2 = 4'(ring_log2);
    ctx.mpr_max_blocks = 5'(mpr);
    u_cfg.access(PortDl, UnitDeliver, 1, TblQpc, q, CfgRowW'(ctx), e, row);
    if (e) fail("context write refused");
    qp_event(q, QpReady, rx_psn);
  endtask

  // the path index each test packet carries, tied to its entropy value
  function automatic bit [PathW-1:0] path_of(bit [EvW-1:0] ev);
    return PathW'(ev) ^ PathW'(6'h15);
  endfunction

  // one data packet; a WriteIMM message of one packet when msn is given
  task automatic send(int q, bit [PsnW-1:0] psn, int len = 0, int msn = -1, bit no_buf = 0);
    meth_t meth = '0;
    reth_t reth = '0;
    rx_hdr_t h = '0;
    meth.last_psn = psn;
    meth.first = 1;
    meth.last = 1;
    meth.imm_msn = (msn >= 0) ? ImmMsnW'(msn) : '0;
    meth.path = path_of(psn);
    reth.va = 64'h1000_0000 * (q + 1) + 64'(psn[11:0]) * 64;
    reth.rkey = 32'hA000 + q;
    reth.dma_len = 32'(len);
    h.plane = '0;
    h.dclass = ClassData;
    h.qp_valid = 1'b1;
    h.qp = QpW'(q);
    h.opcode = (msn >= 0) ? OpWriteImm : OpWrite;
    h.psn = psn;
    h.len = PktLenW'(len);
    h.no_buf = no_buf;
    h.ev = EvW'(psn);
    h.arrival_ts = now;
    h.ext = {meth, reth, 32'(msn + 32'h5100), {(ExtHdrW - 8 * (MethBytes + RethBytes) - 32) {1'b0}}};
    @(posedge clk);
    dl_hdr <= h;
    dl_hdr_valid <= 1'b1;
    do @(posedge clk); while (!dl_hdr_ready);
    dl_hdr_valid <= 1'b0;
  endtask

  task automatic probe(int q);
    rx_hdr_t h = '0;
    h.qp_valid = 1'b1;
    h.qp = QpW'(q);
    h.opcode = OpRprobe;
    h.dclass = ClassCtrl;
    @(posedge clk);
    fb_hdr <= h;
    fb_hdr_valid <= 1'b1;
    do @(posedge clk); while (!fb_hdr_ready);
    fb_hdr_valid <= 1'b0;
  endtask

  // the next SACK of a QP, or a failure after a bound
  task automatic next_sack(int q, int bound, output sack_t s, output bit got);
    longint stop_at = cycle + bound;
    got = 0;
    while (cycle < stop_at) begin
      foreach (sacks[i]) begin
        if (sacks[i].qp == q) begin
          s = sacks[i];
          sacks.delete(i);
          got = 1;
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  function automatic bit [63:0] bits_of(bit [PsnW-1:0] base, bit [PsnW-1:0] psns[$],
                                       bit [PsnW-1:0] cum);
    bit [63:0] bits = '0;
    foreach (psns[i]) begin
      bit [PsnW-1:0] off = psns[i] - base;
      if (off < 64) bits[off[5:0]] = 1'b1;
    end
    if (base == psn_block_start(cum)) bits |= (64'(1) << cum[5:0]) - 1;
    return bits;
  endfunction

  // a SACK reports the given block with exactly the given bits
  task automatic expect_block(string what, int q, int bound, bit [PsnW-1:0] cum,
                              bit [PsnW-1:0] base, bit [PsnW-1:0] psns[$]);
    sack_t s;
    bit got;
    bit [63:0] bits;
    next_sack(q, bound, s, got);
    bits = bits_of(base, psns, cum);
    if (!got) begin
      fail($sformatf("%s: no SACK for QP %0d within %0d cycles", what, q, bound));
    end else if (s.seth.cum_ack != cum || s.seth.bitmap_base != base || s.seth.bitmap != bits) begin
      fail($sformatf("%s: SACK cum %h base %h bits %h, expected cum %h base %h bits %h", what,
                     s.seth.cum_ack, s.seth.bitmap_base, s.seth.bitmap, cum, base, bits));
    end
  endtask

  task automatic expect_quiet(string what, int q, int cycles);
    sack_t s;
    bit got;
    next_sack(q, cycles, s, got);
    if (got) begin
      fail($sformatf("%s: SACK for QP %0d at cycle %0d reports base %h, none expected", what, q,
                     s.at, s.seth.bitmap_base));
    end
  endtask

  // The SACKs that answer a probe follow each other at once and report every
  // block that holds bits, each with exactly its bits. A gap longer than
  // half the coalescing timeout ends the answer.
  task automatic expect_probe_answer(string what, int q, bit [PsnW-1:0] cum,
                                     bit [PsnW-1:0] bases[$], bit [PsnW-1:0] psns[$]);
    sack_t s;
    bit got;
    bit [PsnW-1:0] seen[$];
    int count = 0;
    next_sack(q, 200, s, got);
    if (!got) fail($sformatf("%s: probe of QP %0d not answered", what, q));
    while (got) begin
      count++;
      seen.push_back(s.seth.bitmap_base);
      if (s.seth.cum_ack != cum || s.seth.bitmap != bits_of(s.seth.bitmap_base, psns, cum))
        fail($sformatf("%s: SACK cum %h base %h bits %h, expected cum %h bits %h", what,
                       s.seth.cum_ack, s.seth.bitmap_base, s.seth.bitmap, cum,
                       bits_of(s.seth.bitmap_base, psns, cum)));
      if (count > 2 * MaxMprBlocks) begin
        fail($sformatf("%s: %0d SACKs answer one probe", what, count));
        break;
      end
      next_sack(q, timeout / 2, s, got);
    end
    foreach (bases[i]) begin
      bit found = 0;
      foreach (seen[j]) if (seen[j] == bases[i]) found = 1;
      if (!found) fail($sformatf("%s: block %h not reported after the probe", what, bases[i]));
    end
    $display("%s: %0d SACKs answer the probe", what, count);
  endtask

  function automatic bit [PsnW-1:0] add(bit [PsnW-1:0] base, int n);
    return base + PsnW'(n);
  endfunction

  // ---------------------------------------------------------------------
  // tests

  int timeout;
  lug_tb_rng u_rng = new();

  // a hole in the cumulative ack's block; arrivals in it and in blocks 1 and 3
  task automatic test_blocks();
    bit [PsnW-1:0] b0[$];
    bit [PsnW-1:0] b1[$];
    bit [PsnW-1:0] b3[$];
    bit [PsnW-1:0] all[$];
    open_qp(0, '0);
    for (int p = 1; p <= 10; p++) b0.push_back(PsnW'(p));
    for (int p = 70; p <= 75; p++) b1.push_back(PsnW'(p));
    for (int p = 200; p <= 202; p++) b3.push_back(PsnW'(p));
    foreach (b3[i]) send(0, b3[i]);
    foreach (b1[i]) send(0, b1[i]);
    foreach (b0[i]) send(0, b0[i]);
    expect_quiet("new hole", 0, timeout - 40);
    expect_block("pending block 0", 0, 400, 0, 0, b0);
    expect_block("pending block 1", 0, 2 * timeout + 200, 0, 64, b1);
    expect_block("pending block 3", 0, 2 * timeout + 200, 0, 192, b3);
    expect_quiet("mask clear", 0, 4 * timeout);
    // every probe brings each block that holds bits again
    all = {b0, b1, b3};
    for (int n = 0; n < 3; n++) begin
      probe(0);
      expect_probe_answer($sformatf("probe %0d", n), 0, 0, '{0, 64, 192}, all);
    end
    expect_quiet("after probes", 0, 3 * timeout);
  endtask

  // a SACK that reported a block above the hole is lost; its bits come again
  task automatic test_dropped();
    bit [PsnW-1:0] b2[$];
    bit [PsnW-1:0] b0[$];
    sack_t s;
    bit got;
    open_qp(1, '0);
    for (int p = 130; p <= 135; p++) b2.push_back(PsnW'(p));
    foreach (b2[i]) send(1, b2[i]);
    next_sack(1, 2 * timeout + 200, s, got);
    if (!got || s.seth.bitmap_base != 128) fail("the first SACK did not report block 2");
    // the frame above counts as lost; the QP goes quiet and one probe
    // repeats the bits
    b0.push_back(3);
    send(1, 3);
    expect_block("arrival below", 1, 2 * timeout + 200, 0, 0, b0);
    expect_quiet("quiet", 1, 3 * timeout);
    probe(1);
    expect_probe_answer("probe after the lost SACK", 1, 0, '{0, 128}, {b0, b2});
    expect_quiet("after the probe", 1, 3 * timeout);
  endtask

  // A SACK that reported block 2 is lost while duplicates keep block 1
  // pending. Every fourth SACK takes the rotation block, so block 2 comes
  // again within four SACKs per block of the run.
  task automatic test_dropped_busy();
    bit [PsnW-1:0] b2[$];
    sack_t s;
    bit got;
    int count = 0;
    int run_blocks = 3;
    open_qp(4, '0);
    for (int p = 130; p <= 135; p++) b2.push_back(PsnW'(p));
    foreach (b2[i]) send(4, b2[i]);
    next_sack(4, 2 * timeout + 200, s, got);
    if (!got || s.seth.bitmap_base != 128) fail("the first SACK did not report block 2");
    send(4, 70);
    next_sack(4, 2 * timeout + 200, s, got);
    if (!got || s.seth.bitmap_base != 64) fail("the arrival in block 1 was not reported");
    count = 1;
    forever begin
      send(4, 70);
      next_sack(4, 400, s, got);
      if (!got) begin
        fail("no SACK for a duplicate");
        break;
      end
      count++;
      if (s.seth.bitmap_base == 128) begin
        if (s.seth.bitmap != bits_of(128, b2, 0)) fail("block 2 reported again with other bits");
        break;
      end
      if (count >= 4 * run_blocks) begin
        fail($sformatf("block 2 not reported again in %0d SACKs with block 1 pending", count));
        break;
      end
    end
    $display("block 2 reported again by SACK %0d after the lost one", count);
  endtask

  // a duplicate makes its own block the next one reported
  task automatic test_dup();
    bit [PsnW-1:0] b1[$];
    bit [PsnW-1:0] b0[$];
    open_qp(2, '0);
    b0.push_back(5);
    b1.push_back(70);
    send(2, 5);
    send(2, 70);
    expect_block("block 0", 2, 2 * timeout + 200, 0, 0, b0);
    expect_block("block 1", 2, 2 * timeout + 200, 0, 64, b1);
    expect_quiet("settled", 2, 3 * timeout);
    // the rotation points at block 0, the duplicate at block 1
    send(2, 70);
    expect_block("duplicate", 2, 200, 0, 64, b1);
    expect_quiet("after the duplicate", 2, 3 * timeout);
  endtask

  // the hole is repaired past several pending blocks; the QP goes quiet
  task automatic test_repaired();
    sack_t s;
    bit got;
    int count = 0;
    open_qp(3, '0);
    for (int p = 1; p < 150; p++) send(3, PsnW'(p));
    send(3, 0);
    forever begin
      next_sack(3, 3 * timeout, s, got);
      if (!got) break;
      count++;
      if (count > 4) begin
        fail($sformatf("QP 3 keeps sending SACKs after its hole was repaired (%0d)", count));
        break;
      end
      if (psn_lt(s.seth.bitmap_base, psn_block_start(s.seth.cum_ack)))
        fail($sformatf("SACK reports block %h below the cumulative ack %h", s.seth.bitmap_base,
                       s.seth.cum_ack));
      if (s.seth.cum_ack != 150 || s.seth.placed_psn != 150)
        fail($sformatf("SACK cum %h placed %h after the repair, expected 150", s.seth.cum_ack,
                       s.seth.placed_psn));
    end
    if (count == 0) fail("no SACK after the repair");
    expect_quiet("idle after the repair", 3, 10 * timeout);
  endtask

  // QP error and reset with blocks pending; a new connection starts clean
  task automatic test_error_reset();
    bit [PsnW-1:0] fresh[$];
    sack_t s;
    bit got;
    int count = 0;
    open_qp(4, '0);
    for (int p = 1; p < 40; p++) send(4, PsnW'(p));
    for (int p = 100; p < 140; p++) send(4, PsnW'(p));
    for (int p = 300; p < 310; p++) send(4, PsnW'(p));
    wait_cycles(50);
    qp_event(4, QpError);
    forever begin
      next_sack(4, 3 * timeout, s, got);
      if (!got) break;
      if (++count > 3) begin
        fail("SACKs continue after QP error");
        break;
      end
    end
    qp_event(4, QpReset);
    expect_quiet("after reset", 4, 3 * timeout);
    open_qp(4, 24'h000200);
    fresh.push_back(24'h000205);
    send(4, 24'h000205);
    expect_block("new connection", 4, 2 * timeout + 200, 24'h000200, 24'h000200, fresh);
    expect_quiet("new connection settled", 4, 3 * timeout);

    // the same with a reset straight after traffic
    for (int p = 24'h201; p < 24'h240; p++) send(4, PsnW'(p));
    for (int p = 24'h2C0; p < 24'h2C8; p++) send(4, PsnW'(p));
    qp_event(4, QpReset);
    open_qp(4, 24'h000010);
    fresh.delete();
    fresh.push_back(24'h000011);
    send(4, 24'h000011);
    count = 0;
    forever begin
      next_sack(4, 3 * timeout, s, got);
      if (!got) break;
      count++;
      if (s.seth.cum_ack == 24'h000010 && s.seth.bitmap_base != 24'h000000)
        fail($sformatf("new connection reports block %h", s.seth.bitmap_base));
      if (s.seth.cum_ack == 24'h000010 && s.seth.bitmap != bits_of(0, fresh, 24'h000010))
        fail($sformatf("new connection reports bits %h", s.seth.bitmap));
      if (count > 4) begin
        fail("SACKs continue after reset");
        break;
      end
    end
    if (count == 0) fail("no SACK for the new connection");
  endtask

  // coalescing: no SACK for a new hole, at once for a duplicate and a probe,
  // after the packet count, after the timeout
  task automatic test_coalesce();
    sack_t s;
    bit got;
    longint t;
    open_qp(5, '0);
    send(5, 7);
    t = cycle;
    next_sack(5, 2 * timeout + 200, s, got);
    if (!got || s.at < t + timeout) fail("a new hole did not wait for the timeout");
    send(5, 7);
    next_sack(5, 60, s, got);
    if (!got) fail("a duplicate did not bring a SACK at once");
    expect_quiet("after the duplicate", 5, 3 * timeout);
    probe(5);
    next_sack(5, 60, s, got);
    if (!got) fail("a probe was not answered at once");
    if (got && (s.seth.cum_ack != 0 || s.seth.placed_psn != 0)) fail("probe SACK state");
    expect_quiet("after the probe", 5, 3 * timeout);
    // packet count: the threshold is reached well inside the timeout
    for (int p = 0; p < int'(glb.sack_pkt_thresh); p++) send(5, PsnW'(8 + p));
    next_sack(5, 80, s, got);
    if (!got) fail("the packet count did not bring a SACK");
    expect_quiet("count settled", 5, timeout / 2);
    next_sack(5, 3 * timeout, s, got);
    if (got && s.seth.cum_ack != 0) fail("cumulative ack moved past the hole");
    send(5, 0);
    t = cycle;
    next_sack(5, 3 * timeout, s, got);
    if (!got || s.at < t + timeout - 20) fail("a move was not reported by the timeout");
    if (got && s.seth.cum_ack != 1) fail($sformatf("cum %h after the repair, expected 1", s.seth.cum_ack));
  endtask

  // backpressure level with pool fill and with writes outstanding
  task automatic expect_level(string what, int q, int level);
    sack_t s;
    bit got;
    wait_cycles(3 * timeout);
    sacks.delete();
    probe(q);
    next_sack(q, 100, s, got);
    if (!got) fail($sformatf("%s: probe not answered", what));
    else if (int'(s.cc.bp_level) != level)
      fail($sformatf("%s: backpressure level %0d, expected %0d", what, s.cc.bp_level, level));
    wait_cycles(3 * timeout);
    sacks.delete();
  endtask

  task automatic test_backpressure();
    int qps = (NumBlocks / MaxMprBlocks) - 1;
    glb.mpr_reserve_blocks = 8'(NumBlocks / 8);
    for (int q = 0; q < qps; q++) open_qp(q, '0);
    expect_level("empty pool", 0, 0);
    // a QP that holds PSN 1,023 without PSN 0 holds its whole window
    for (int q = 0; q < qps; q++) begin
      send(q, PsnW'(Window - 1));
      wait_cycles(20);
    end
    // free blocks: one window of the pool, at or below the reserve
    expect_level("pool nearly full", 0, 3);
    for (int q = 0; q < qps; q++) begin
      for (int p = 0; p < Window - 1; p++) send(q, PsnW'(p));
    end
    wait_cycles(200);
    expect_level("pool freed", 0, 0);
    // writes held without responses
    b_stall = 1;
    for (int p = 0; p < 250; p++) send(0, PsnW'(Window + p), 64);
    wait_cycles(400);
    expect_level("writes outstanding", 0, 3);
    b_stall = 0;
    wait_cycles(1000);
    expect_level("writes answered", 0, 0);
    // a header refused for want of buffer space
    send(1, PsnW'(Window), 64, -1, 1);
    expect_level("buffer full", 1, 3);
    wait_cycles(5000);
    expect_level("buffer recovered", 1, 0);
  endtask

  // a connection that starts just below the PSN wrap
  task automatic test_wrap();
    arrival_t a;
    sack_t s;
    bit got;
    bit [PsnW-1:0] start = 24'hFFFFF0;
    bit [PsnW-1:0] edge_psn = psn_block_start(PsnW'(start + 40)) + PsnW'(Window);
    open_qp(6, start);
    for (int n = 0; n < 40; n++) send(6, start + PsnW'(n));
    next_sack(6, 2 * timeout + 200, s, got);
    while (got) begin
      if (psn_lt(s.seth.bitmap_base, psn_block_start(s.seth.cum_ack))) fail("wrap: block below");
      if (s.seth.cum_ack == PsnW'(start + 40) && s.seth.placed_psn == PsnW'(start + 40)) break;
      next_sack(6, 2 * timeout + 200, s, got);
    end
    if (!got) fail("wrap: cumulative ack did not pass the wrap");
    arrivals.delete();
    send(6, edge_psn - 1);
    send(6, edge_psn);
    wait_cycles(40);
    if (arrivals.size() < 2) begin
      fail("wrap: arrivals missing");
    end else begin
      a = arrivals.pop_front();
      if (a.kind != ArrNew) fail($sformatf("wrap: PSN %h below the edge was not new", a.psn));
      a = arrivals.pop_front();
      if (a.kind != ArrNack || a.reason != NackResource)
        fail($sformatf("wrap: PSN %h at the edge was not refused", a.psn));
    end
  endtask

  // WriteIMM records with the completion port stalled longer than a round trip
  task automatic test_imm_record();
    sack_t s;
    bit got;
    int q = 7;
    bit [PsnW-1:0] placed;
    resp_cpl_ready <= 1'b0;
    open_qp(q, '0, 2);
    for (int m = 0; m < 4; m++) send(q, PsnW'(m), 64, m);
    // the requester sends WriteIMM 4 only once the placed-through PSN passes WriteIMM 0
    for (int n = 0; n < 6; n++) begin
      wait_cycles(1000);
      sacks.delete();
      probe(q);
      next_sack(q, 200, s, got);
      if (!got) fail("imm: probe not answered");
      placed = s.seth.placed_psn;
      if (got && placed != 0)
        fail($sformatf("imm: placed-through %h passed a WriteIMM whose record waits", placed));
    end
    if (cpls.size() != 0) fail("imm: completion taken while stalled");
    resp_cpl_ready <= 1'b1;
    wait_cycles(200);
    sacks.delete();
    probe(q);
    next_sack(q, 200, s, got);
    if (!got || s.seth.placed_psn != 4)
      fail($sformatf("imm: placed-through %h, not 4, after the stall (%0d completions)",
                     s.seth.placed_psn, cpls.size()));
    send(q, 4, 64, 4);
    wait_cycles(3 * timeout);
    if (cpls.size() != 5) begin
      fail($sformatf("imm: %0d completions, expected 5", cpls.size()));
    end else begin
      foreach (cpls[m]) begin
        if (int'(cpls[m].imm_msn) != m || cpls[m].imm_data != 32'(m + 32'h5100) ||
            cpls[m].status != CqeStatusOk)
          fail($sformatf("imm: completion %0d is %p", m, cpls[m]));
      end
    end
  endtask

  // SACK frames against data frames with the reset coalescing settings, 64
  // QPs at the full rate of every plane, each QP's PSNs shuffled within
  // groups of 16 as spraying over 64 paths reorders them
  localparam int WireQps = 64;
  localparam int SackWireBytes = 148;
  localparam int DataOverheadBytes = 134;
  localparam int PlaneMbps = 100_000;
  localparam int ClockMhz = 425;

  task automatic test_wire_share();
    int payload = int'(plusarg_int("payload", 256));
    int rounds = int'(plusarg_int("rounds", 0));
    int group = 16;
    real gap;
    real due;
    real share;
    longint data_frames = 0;
    longint sack_frames;
    longint start_cycle;
    int order[WireQps][$];
    int next[WireQps];
    glb.sack_pkt_thresh = lug_ctrl_pkg::SackPktThreshReset;
    glb.sack_byte_thresh_kb = lug_ctrl_pkg::SackByteThreshKbReset;
    glb.sack_timeout = lug_ctrl_pkg::SackTimeoutReset;
    // frames per cycle over all planes, and enough rounds for several timeouts
    gap = real'(8 * (payload + DataOverheadBytes) * ClockMhz) / real'(NumPlanes * PlaneMbps);
    if (rounds == 0) rounds = int'(6.0 * real'(glb.sack_timeout) / (gap * WireQps)) + 2 * group;
    for (int q = 0; q < WireQps; q++) begin
      open_qp(q, '0);
      next[q] = 0;
    end
    u_rng.set_seed(64'(plusarg_int("seed", 1)));
    sacks.delete();
    start_cycle = cycle;
    due = real'(cycle);
    for (int r = 0; r < rounds; r++) begin
      for (int q = 0; q < WireQps; q++) begin
        if (order[q].size() == 0) begin
          for (int i = 0; i < group; i++) order[q].push_back(next[q] + i);
          for (int i = group - 1; i > 0; i--) begin
            int j = int'(u_rng.below(i + 1));
            int t = order[q][i];
            order[q][i] = order[q][j];
            order[q][j] = t;
          end
          next[q] += group;
        end
        while (real'(cycle) < due) @(posedge clk);
        send(q, PsnW'(order[q].pop_front()), payload);
        data_frames++;
        due += gap;
      end
    end
    wait_cycles(2 * int'(glb.sack_timeout) + 500);
    sack_frames = sacks.size();
    share = real'(sack_frames * SackWireBytes) /
        real'(sack_frames * SackWireBytes + data_frames * (payload + DataOverheadBytes));
    $display("wire share at %0d bytes: %0d data frames, %0d SACKs over %0d cycles, control %.4f of the wire",
             payload, data_frames, sack_frames, cycle - start_cycle, share);
    if (share > 0.03) fail($sformatf("SACKs take %.4f of the wire, above 0.03", share));
    sacks.delete();
  endtask


  // placed-through PSNs of each QP as the arrivals report them
  bit [PsnW-1:0] placed_seen[int];
  longint placed_at[int];
  int cpls_of[int];
  bit [PsnW-1:0] remote_err_psn[int];

  always @(posedge clk) begin
    if (rst_n && arr_valid && arr_ready && arr.kind == ArrPlaced) begin
      placed_seen[int'(arr.qp)] = arr.psn;
      placed_at[int'(arr.qp)] = cycle;
    end
    if (rst_n && arr_valid && arr_ready && arr.kind == ArrNack && arr.reason == NackRemoteErr)
      remote_err_psn[int'(arr.qp)] = arr.psn;
    if (rst_n && resp_cpl_valid && resp_cpl_ready) cpls_of[int'(resp_cpl.qp)]++;
  end

  // Four QPs in turn, every packet new and in order, each moving the
  // cumulative ack (or every second one when pairs come reversed), for more
  // than 2^16 moves. Each QP's placed-through PSN must keep up with its
  // cumulative ack, and every WriteIMM must complete once, in order. With
  // fail_after, the write of the packet after that many gets SLVERR: its QP
  // must raise one placement error and one remote-error NACK for that PSN,
  // its placed-through PSN must stay at or below it, and the others go on.
  task automatic test_placed_long();
    int qps = int'(plusarg_int("qps", 4));
    int packets = int'(plusarg_int("packets", 70_000));
    int len = int'(plusarg_int("len", 1));
    bit imm = plusarg_int("imm", 0) != 0;
    bit pairs = plusarg_int("pairs", 0) != 0;
    int lag = 64;
    int fail_after = int'(plusarg_int("fail_after", -1));
    int failed_qp = -1;
    bit [PsnW-1:0] failed_psn = '0;
    int sent[int];
    int cpl_msn[int];
    bit [PsnW-1:0] start[int];
    sack_t s;
    bit got;
    for (int q = 0; q < qps; q++) begin
      start[q] = PsnW'(24'h000100 + 24'h1000 * q);
      open_qp(q, start[q]);
      sent[q] = 0;
      cpl_msn[q] = 0;
      placed_seen[q] = start[q];
      cpls_of[q] = 0;
    end
    for (int n = 0; n < packets; n += pairs ? 2 : 1) begin
      int q = (pairs ? n / 2 : n) % qps;
      int k = sent[q];
      longint stop_at = cycle + 4000;
      if (q == failed_qp) continue;
      if (n == fail_after) begin
        // every earlier write answered, so the next response is this packet's
        wait_cycles(200);
        while (b_owed > 0 || bvalid) @(posedge clk);
        slverr_next = 1;
        err_qp = q;
        failed_qp = q;
        failed_psn = start[q] + PsnW'(pairs ? k + 1 : k);
      end
      // the requester's window and WriteIMM limit, which a stopped placed-through PSN closes
      while (PsnW'(start[q] + PsnW'(k) - placed_seen[q]) > PsnW'(lag) ||
             (imm && k - cpls_of[q] > 8)) begin
        if (cycle > stop_at) begin
          fail($sformatf("placed: QP %0d placed-through %h, %0d completions, after %0d packets of its own and %0d in all",
                         q, placed_seen[q], cpls_of[q], k, n));
          return;
        end
        @(posedge clk);
      end
      if (pairs) begin
        send(q, start[q] + PsnW'(k + 1), len);
        send(q, start[q] + PsnW'(k), len);
        sent[q] += 2;
      end else begin
        send(q, start[q] + PsnW'(k), len, imm ? (k % 65536) : -1);
        sent[q]++;
      end
      while (cpls.size() > 0) begin
        resp_cpl_t c = cpls.pop_front();
        int cq = int'(c.qp);
        if (int'(c.imm_msn) != cpl_msn[cq] % 65536 || c.status != CqeStatusOk)
          fail($sformatf("placed: QP %0d completion %p, expected message %0d", cq, c, cpl_msn[cq]));
        cpl_msn[cq]++;
      end
      if (n % 4096 == 0) begin
        arrivals.delete();
        sacks.delete();
      end
    end
    wait_cycles(3 * timeout);
    sacks.delete();
    for (int q = 0; q < qps; q++) begin
      bit [PsnW-1:0] expected = start[q] + PsnW'(sent[q]);
      if (q == failed_qp) begin
        if (errs_seen != 1)
          fail($sformatf("placed: %0d placement errors for QP %0d, expected 1", errs_seen, q));
        if (!remote_err_psn.exists(q) || remote_err_psn[q] != failed_psn)
          fail($sformatf("placed: no remote-error NACK for PSN %h of QP %0d", failed_psn, q));
        if (!psn_le(placed_seen[q], failed_psn))
          fail($sformatf("placed: QP %0d placed-through %h passed the failed PSN %h", q,
                         placed_seen[q], failed_psn));
        continue;
      end
      if (placed_seen[q] != expected)
        fail($sformatf("placed: QP %0d placed-through %h at the end, expected %h", q,
                       placed_seen[q], expected));
      if (imm && cpls_of[q] != sent[q])
        fail($sformatf("placed: QP %0d has %0d completions for %0d WriteIMMs", q, cpls_of[q],
                       sent[q]));
      probe(q);
      next_sack(q, 200, s, got);
      if (!got) fail($sformatf("placed: probe of QP %0d not answered", q));
      else if (s.seth.cum_ack != expected || s.seth.placed_psn != expected)
        fail($sformatf("placed: QP %0d SACK cum %h placed %h, expected %h", q, s.seth.cum_ack,
                       s.seth.placed_psn, expected));
    end
    $display("placed: %0d packets on %0d QPs", packets, qps);
  endtask


  // A new single-packet Write, then after a delay a duplicate of the PSN
  // before it, which brings a SACK at once, then quiet. Write responses come
  // a fixed number of cycles after the last beat. The delay is swept one
  // cycle at a time for each response time, and every placed-through move
  // must be reported by a SACK within the coalescing timeout plus the
  // pipeline.
  task automatic test_placed_race();
    int q = 9;
    int first_response = int'(plusarg_int("first_response", 1));
    int last_response = int'(plusarg_int("last_response", 40));
    int responses[$];
    int last_delay = int'(plusarg_int("last_delay", 160));
    int slack = int'(plusarg_int("slack", 40));
    int len = int'(plusarg_int("len", 64));
    bit [PsnW-1:0] psn = 24'h000100;
    int late = 0;
    int worst = -1000000;
    for (int n = first_response; n <= last_response; n++) responses.push_back(n);
    open_qp(q, psn);
    send(q, psn, len);
    psn++;
    wait_cycles(3 * timeout);
    sacks.delete();
    foreach (responses[r]) begin
      b_delay = responses[r];
      for (int d = 0; d <= last_delay; d++) begin
        longint start_cycle;
        longint moved_at = -1;
        longint reported_at = -1;
        sack_t last;
        bit any = 0;
        start_cycle = cycle;
        send(q, psn, len);
        while (cycle < start_cycle + d) @(posedge clk);
        send(q, PsnW'(psn - 1), len);
        wait_cycles(d + responses[r] + timeout + 4 * slack);
        if (placed_seen[q] == PsnW'(psn + 1)) moved_at = placed_at[q];
        foreach (sacks[i]) begin
          if (sacks[i].qp != q) continue;
          last = sacks[i];
          any = 1;
          if (reported_at < 0 && sacks[i].seth.placed_psn == PsnW'(psn + 1)) reported_at = sacks[i].at;
        end
        sacks.delete();
        if (moved_at < 0) begin
          fail($sformatf("race: response %0d, delay %0d: PSN %h not placed", responses[r], d,
                         psn));
        end else if (reported_at < 0) begin
          late++;
          fail($sformatf("race: response %0d, delay %0d: move to %h at cycle %0d never reported, last SACK %s cum %h placed %h",
                         responses[r], d, psn + 1, moved_at, any ? $sformatf("at %0d", last.at) : "none",
                         last.seth.cum_ack, last.seth.placed_psn));
        end else begin
          if (reported_at - moved_at > worst) worst = int'(reported_at - moved_at);
          if (reported_at > moved_at + timeout + slack) begin
            late++;
            fail($sformatf("race: response %0d, delay %0d: move to %h at cycle %0d first reported at %0d",
                           responses[r], d, psn + 1, moved_at, reported_at));
          end
        end
        psn++;
      end
    end
    b_delay = 0;
    $display("race: %0d rounds, %0d moves reported late or never, latest report %0d cycles after its move",
             responses.size() * (last_delay + 1), late, worst);
  endtask

  // blocks in use and refusals for want of blocks, from the unit row
  task automatic unit_blocks(output int used, output int refused);
    bit e;
    logic [CfgRowW-1:0] row;
    u_cfg.access(PortDl, UnitDeliver, 0, TblStats, int'(lug_deliver_pkg::StatsUnitRow), '0, e,
                 row);
    if (e) fail("unit row read refused");
    used = int'(row[31:0]);
    refused = int'(row[287:256]);
  endtask

  // One packet 15 blocks above the cumulative ack on each of four QPs, a
  // set number of cycles apart, first from never-used blocks and then, after
  // the QPs are reset, from blocks that came back to the free list. Every
  // packet must be taken while the pool holds the blocks.
  task automatic test_pool_refill();
    int gap = int'(plusarg_int("gap", 10));
    int qps = 4;
    int offset = 1000;
    int used;
    int refused;
    for (int round = 0; round < 2; round++) begin
      for (int q = 0; q < qps; q++) begin
        if (round == 1) begin
          qp_event(q, QpError);
          qp_event(q, QpReset);
        end
        open_qp(q, PsnW'(24'h010000 * (q + 1) + 24'h001000 * round));
      end
      wait_cycles(100);
      arrivals.delete();
      for (int q = 0; q < qps; q++) begin
        send(q, PsnW'(24'h010000 * (q + 1) + 24'h001000 * round + offset), 64);
        if (gap > 0) wait_cycles(gap);
      end
      wait_cycles(100);
      foreach (arrivals[i]) begin
        if (arrivals[i].kind == ArrNack)
          fail($sformatf("pool: round %0d, QP %0d PSN %h refused with reason %0d", round,
                         arrivals[i].qp, arrivals[i].psn, arrivals[i].reason));
      end
      unit_blocks(used, refused);
      $display("pool: round %0d, %0d blocks in use, %0d refusals for want of blocks", round, used,
               refused);
      if (used != qps * MaxMprBlocks || refused != 0)
        fail($sformatf("pool: round %0d, %0d blocks in use and %0d refusals, expected %0d and 0",
                       round, used, refused, qps * MaxMprBlocks));
    end
  endtask

  initial begin
    string test_name;
    test_name = plusarg_string("test", "blocks");
    timeout = int'(plusarg_int("timeout", 300));
    glb = '0;
    glb.plane_enable = '1;
    glb.rx_enable = 1'b1;
    glb.tick_cycles = 16'd425;
    glb.sack_pkt_thresh = 8'(plusarg_int("pkt_thresh", 0));
    glb.sack_byte_thresh_kb = 16'd0;
    glb.sack_timeout = 16'(timeout);
    glb.mpr_reserve_blocks = 8'd4;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(20);
    case (test_name)
      "blocks": test_blocks();
      "dropped": test_dropped();
      "dup": test_dup();
      "dropped_busy": test_dropped_busy();
      "repaired": test_repaired();
      "error_reset": test_error_reset();
      "coalesce": test_coalesce();
      "backpressure": test_backpressure();
      "wrap": test_wrap();
      "imm_record": test_imm_record();
      "wire_share": test_wire_share();
      "placed_long": test_placed_long();
      "pool_refill": test_pool_refill();
      "placed_race": test_placed_race();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("deliver %s: %0d SACKs left unread, %0d NACKs", test_name, sacks.size(), nacks);
    finish_test();
  end

endmodule
