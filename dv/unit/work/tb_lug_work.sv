module tb_lug_work;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tb_pkg::*;
  import lug_tb_axi_pkg::*;
  import lug_tb_cfg_pkg::*;

  localparam int MaxSlots = 64;
  localparam int NumTbCqs = 4;
  localparam int MtuBytes = 1024;
  localparam int StatsTotals = 20'h10000;

  // scenario knobs
  int slots = int'(plusarg_int("qps", 8));
  longint traffic_cycles = plusarg_int("cycles", 20000);
  int malformed_ppm = int'(plusarg_int("malformed_ppm", 0));
  int read_errors = int'(plusarg_int("read_errors", 0));
  int flushes = int'(plusarg_int("flushes", 0));
  int write_errors = int'(plusarg_int("write_errors", 0));
  int perf_target_ppm = int'(plusarg_int("perf_target_ppm", 0));
  bit overflow_test = plusarg_int("overflow", 0) != 0;
  bit race_test = plusarg_int("race", 0) != 0;
  bit mid_reset = plusarg_int("mid_reset", 0) != 0;
  bit perf_test = plusarg_int("perf", 0) != 0;
  // back-to-back operations on few QPs and one CQ, every hazard counted
  bit hazard_test = plusarg_int("hazard", 0) != 0;
  int hazard_min = int'(plusarg_int("hazard_min", 0));
  // placed-through PSNs in the hazard tests, per QP and cycle, and the runs of
  // three completions in three cycles that a test requires
  int placed_ppm = int'(plusarg_int("placed_ppm", 1_000_000));
  int run_min = int'(plusarg_int("run_min", 0));
  // few QPs, quick reuse of freed messages and a scheduler that comes back late
  bit hold_test = plusarg_int("hold", 0) != 0;
  // the flush request follows the QP's last msg_done at once
  bit tight_flush = plusarg_int("tight_flush", 0) != 0;
  // QPs put in error in one cycle, a quarter into the traffic
  int flush_burst = int'(plusarg_int("flush_burst", 0));
  // chance per flush that the tracker sends one more placed-through PSN behind
  // the flush request, timed to reach the completion side with the flush
  // start, and the starts the test must see held behind a walk of their QP
  int late_placed_ppm = int'(plusarg_int("late_placed_ppm", 0));
  int late_min = int'(plusarg_int("late_min", 0));
  // chance per flush that the reset follows the error within 20 cycles, before
  // the tracker has seen the error marker, so no flush request comes (or, one
  // time in two, it comes beside the reset); the resets of this kind the test
  // must see
  int early_reset_ppm = int'(plusarg_int("early_reset_ppm", 0));
  int early_min = int'(plusarg_int("early_min", 0));
  int early_resets = 0;
  int early_flushed = 0;
  // chance per early reset that software writes the QP's next context (new
  // SQ base and requester CQ) as soon as the reset is taken, while the
  // reset's flush of the old WQEs still runs; the writes the test must see
  int reuse_ppm = int'(plusarg_int("reuse_ppm", 0));
  int reuse_min = int'(plusarg_int("reuse_min", 0));
  int reuse_writes = 0;
  int reuse_answered = 0;
  int qpc_wait = 0;
  int qpc_wait_longest = 0;
  // the last CQ is configured only after the QPs are ready, and a responder
  // record aimed at it follows the context write at the ports by one cycle,
  // so that its job reads the CQ right behind the write
  bit late_cq = plusarg_int("late_cq", 0) != 0;
  // CQE writes held from cycle 2,000 for this many cycles, then released
  longint cqe_hold = plusarg_int("cqe_hold", 0);
  longint cqe_hold_writes = 0;
  longint cqe_hold_waiting = 0;
  // longest a placed-through PSN or flush request may wait for ready, 0 for no limit
  int placed_wait_max = int'(plusarg_int("placed_wait_max", 0));
  int ready_ppm = int'(plusarg_int("ready_ppm", 700_000));
  int evt_ready_ppm = int'(plusarg_int("evt_ready_ppm", race_test ? 250_000 : 700_000));
  int eager_ppm = int'(plusarg_int("eager_ppm", 300_000));
  int resp_ppm = int'(plusarg_int("resp_ppm", (race_test || perf_test) ? 0 : 60_000));
  int mem_ready_ppm = int'(plusarg_int("mem_ready_ppm", 800_000));
  lug_tb_rng rng = new(64'(plusarg_int("seed", longint'($urandom))) * 64'd7919 + 64'd17);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // a falling edge starts the asynchronous reset
  initial #1 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // ---- DUT ports ----
  glb_cfg_t glb;
  logic cfg_req_valid;
  logic cfg_req_ready;
  cfg_req_t cfg_req;
  logic cfg_rsp_valid;
  cfg_rsp_t cfg_rsp;
  logic qp_evt_valid;
  logic qp_evt_ready;
  qp_state_evt_t qp_evt;
  logic sq_db_valid;
  logic sq_db_ready;
  sq_db_t sq_db;
  logic cq_db_valid;
  logic cq_db_ready;
  cq_db_t cq_db;
  logic work_evt_valid;
  logic work_evt_ready;
  work_evt_t work_evt;
  logic msg_req_valid;
  logic msg_req_ready;
  msg_rd_req_t msg_req;
  logic msg_rsp_valid;
  msg_t msg_rsp;
  logic msg_done_valid;
  logic msg_done_ready;
  msg_done_t msg_done;
  logic imm_cpl_valid;
  logic imm_cpl_ready;
  logic [QpW-1:0] imm_cpl_qp;
  logic placed_valid;
  logic placed_ready;
  placed_evt_t placed;
  logic resp_valid;
  logic resp_ready;
  resp_cpl_t resp;
  logic err_valid;
  logic err_ready;
  err_req_t err;
  logic evt_valid;
  logic evt_ready;
  evt_t evt;

  logic [DescIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [DescDataW-1:0] wdata;
  logic [DescDataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [DescIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [DescIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [DescIdW-1:0] rid;
  logic [DescDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  lug_work u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .now_i             (32'(cycle)),
      .glb_i             (glb),
      .cfg_req_valid_i   (cfg_req_valid),
      .cfg_req_ready_o   (cfg_req_ready),
      .cfg_req_i         (cfg_req),
      .cfg_rsp_valid_o   (cfg_rsp_valid),
      .cfg_rsp_o         (cfg_rsp),
      .qp_evt_valid_i    (qp_evt_valid),
      .qp_evt_ready_o    (qp_evt_ready),
      .qp_evt_i          (qp_evt),
      .sq_db_valid_i     (sq_db_valid),
      .sq_db_ready_o     (sq_db_ready),
      .sq_db_i           (sq_db),
      .cq_db_valid_i     (cq_db_valid),
      .cq_db_ready_o     (cq_db_ready),
      .cq_db_i           (cq_db),
      .work_evt_valid_o  (work_evt_valid),
      .work_evt_ready_i  (work_evt_ready),
      .work_evt_o        (work_evt),
      .msg_req_valid_i   (msg_req_valid),
      .msg_req_ready_o   (msg_req_ready),
      .msg_req_i         (msg_req),
      .msg_rsp_valid_o   (msg_rsp_valid),
      .msg_rsp_o         (msg_rsp),
      .msg_done_valid_i  (msg_done_valid),
      .msg_done_ready_o  (msg_done_ready),
      .msg_done_i        (msg_done),
      .imm_cpl_valid_o   (imm_cpl_valid),
      .imm_cpl_ready_i   (imm_cpl_ready),
      .imm_cpl_qp_o      (imm_cpl_qp),
      .placed_evt_valid_i(placed_valid),
      .placed_evt_ready_o(placed_ready),
      .placed_evt_i      (placed),
      .resp_cpl_valid_i  (resp_valid),
      .resp_cpl_ready_o  (resp_ready),
      .resp_cpl_i        (resp),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .err_o             (err),
      .evt_valid_o       (evt_valid),
      .evt_ready_i       (evt_ready),
      .evt_o             (evt),
      .m_axi_awid_o      (awid),
      .m_axi_awaddr_o    (awaddr),
      .m_axi_awlen_o     (awlen),
      .m_axi_awsize_o    (awsize),
      .m_axi_awburst_o   (awburst),
      .m_axi_awcache_o   (awcache),
      .m_axi_awprot_o    (awprot),
      .m_axi_awvalid_o   (awvalid),
      .m_axi_awready_i   (awready),
      .m_axi_wdata_o     (wdata),
      .m_axi_wstrb_o     (wstrb),
      .m_axi_wlast_o     (wlast),
      .m_axi_wvalid_o    (wvalid),
      .m_axi_wready_i    (wready),
      .m_axi_bid_i       (bid),
      .m_axi_bresp_i     (bresp),
      .m_axi_bvalid_i    (bvalid),
      .m_axi_bready_o    (bready),
      .m_axi_arid_o      (arid),
      .m_axi_araddr_o    (araddr),
      .m_axi_arlen_o     (arlen),
      .m_axi_arsize_o    (arsize),
      .m_axi_arburst_o   (arburst),
      .m_axi_arcache_o   (arcache),
      .m_axi_arprot_o    (arprot),
      .m_axi_arvalid_o   (arvalid),
      .m_axi_arready_i   (arready),
      .m_axi_rid_i       (rid),
      .m_axi_rdata_i     (rdata),
      .m_axi_rresp_i     (rresp),
      .m_axi_rlast_i     (rlast),
      .m_axi_rvalid_i    (rvalid),
      .m_axi_rready_o    (rready)
  );

  lug_tb_axi_mem #(
      .DataW(DescDataW),
      .IdW  (DescIdW),
      .Name ("descriptor memory")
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

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk));

  lug_tb_cfg_driver #(
      .Name("cfg")
  ) u_cfg (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_req_valid_o(cfg_req_valid),
      .cfg_req_ready_i(cfg_req_ready),
      .cfg_req_o      (cfg_req),
      .cfg_rsp_valid_i(cfg_rsp_valid),
      .cfg_rsp_i      (cfg_rsp)
  );

  // no port takes or offers a transfer in reset
  lug_tb_reset_quiet #(
      .Width       (19),
      .Name        ("reset"),
      .UnknownFails(1'b1)
  ) u_reset_quiet (
      .clk_i(clk),
      .rst_ni(rst_n),
      .quiet_i({
        cfg_req_ready,
        qp_evt_ready,
        sq_db_ready,
        cq_db_ready,
        msg_req_ready,
        msg_done_ready,
        placed_ready,
        resp_ready,
        cfg_rsp_valid,
        work_evt_valid,
        msg_rsp_valid,
        imm_cpl_valid,
        err_valid,
        evt_valid,
        awvalid,
        wvalid,
        bready,
        arvalid,
        rready
      })
  );

  // ---- reference state ----
  typedef struct {
    logic [7:0]  opcode;
    logic [63:0] wr_id;
    logic [63:0] local_addr;
    logic [31:0] length;
    logic [63:0] remote_va;
    logic [31:0] rkey;
    logic [31:0] imm;
    bit          malformed;
  } wqe_m;

  typedef enum int {
    QpIdle,
    QpReadyState,
    QpErrPending,
    QpErrAccepted,
    QpFlushing,
    QpFlushed,
    QpResetting,
    QpConfiguring,
    QpMakeReady
  } qp_state_m;

  typedef struct {
    int slot;
    int msg;
    bit next_read;
    int incarnation;
  } read_m;

  typedef struct {
    longint    due;
    int        slot;
    int        incarnation;
    msg_done_t done;
  } done_m;

  typedef struct {
    logic [31:0] imm;
    logic [31:0] len;
    cqe_status_e status;
  } resp_m;

  // per QP slot
  int qp_id[MaxSlots];
  longint sq_base[MaxSlots];
  int sq_log2[MaxSlots];
  int req_cq[MaxSlots];
  int resp_cq[MaxSlots];
  qp_state_m state[MaxSlots];
  longint state_time[MaxSlots];
  int incarnation[MaxSlots];
  wqe_m posted[MaxSlots][$];
  int rung[MaxSlots];
  int db_in_queue[MaxSlots];
  int malformed_at[MaxSlots];
  bit read_error_armed[MaxSlots];
  bit gate[MaxSlots];
  bit cursor_valid[MaxSlots];
  int cursor[MaxSlots];
  bit content_pending[MaxSlots];
  bit wait_next[MaxSlots];
  int wait_msg[MaxSlots];
  longint poll_at[MaxSlots];
  bit next_pending[MaxSlots];
  int commit_idx[MaxSlots];
  int next_psn[MaxSlots];
  int last_psn[MaxSlots][$];
  int placed_psn[MaxSlots];
  int placed_taken[MaxSlots];
  int cpl_idx[MaxSlots];
  bit flush_expected[MaxSlots];
  int ok_until[MaxSlots];
  // WQEs below this may still complete with status OK after a late placed-through PSN
  int ok_late[MaxSlots];
  bit late_armed[MaxSlots];
  bit lagging[MaxSlots];
  int flush_until[MaxSlots];
  err_code_e flush_code[MaxSlots];
  resp_m resp_exp[MaxSlots][$];
  int imm_msn[MaxSlots];
  int cqes_written[MaxSlots];
  bit tb_live[MaxSlots];
  bit eager[MaxSlots];
  bit reborn[MaxSlots];
  bit early[MaxSlots];
  bit early_sent[MaxSlots];
  bit early_taken[MaxSlots];
  longint early_at[MaxSlots];
  bit reuse[MaxSlots];
  bit reuse_done[MaxSlots];
  longint next_base[MaxSlots];
  int next_log2[MaxSlots];
  int next_req_cq[MaxSlots];
  bit force_offer;
  bit resp_force;
  bit db_offer;
  bit placed_offer;

  // per CQ
  int cq_id[NumTbCqs];
  longint cq_base[NumTbCqs];
  int cq_log2[NumTbCqs];
  int cq_prod[NumTbCqs];
  int cq_cons[NumTbCqs];
  bit cq_phase[NumTbCqs];
  bit cq_consume[NumTbCqs];
  bit cq_failed[NumTbCqs];
  bit cq_closed[NumTbCqs];

  // channel queues
  sq_db_t db_q[$];
  cq_db_t cq_db_q[$];
  read_m mreq_q[$];
  read_m mout_q[$];
  done_m done_q[$];
  placed_evt_t placed_q[$];
  resp_cpl_t resp_q[$];
  qp_state_evt_t qp_evt_q[$];
  longint aw_q[$];
  logic [DescDataW-1:0] w_q[$];

  // counters since the last reset
  int cfg_done_count;
  bit cfg_read_done;
  cfg_rsp_t cfg_read_rsp;
  int cfg_reads_in_traffic;
  cfg_rsp_t cfg_last_rsp;
  int tot_cqe_req;
  int tot_cqe_resp;
  int tot_cqe_error;
  int tot_db_dropped;
  int tot_err_requests;
  int tot_cq_errors;
  int tot_flushed;
  int tot_malformed;
  int imm_expected;
  int imm_seen;
  int cq_error_events;
  int write_error_events;
  int write_errors_armed;
  bit traffic_on;
  bit draining;
  int errors_injected;

  function automatic bit offer(int unsigned ppm);
    return perf_test || hazard_test || rng.chance(ppm);
  endfunction

  function automatic int find_slot(int qp);
    for (int s = 0; s < slots; s++) if (qp_id[s] == qp) return s;
    return -1;
  endfunction

  function automatic int find_cq(int cq);
    for (int c = 0; c < NumTbCqs; c++) if (cq_id[c] == cq) return c;
    return -1;
  endfunction

  function automatic int ring_size(int s);
    return 1 << sq_log2[s];
  endfunction

  function automatic int packets(logic [31:0] len);
    return len == 0 ? 1 : int'((len + MtuBytes - 1) / MtuBytes);
  endfunction

  function automatic void reset_model();
    db_q.delete();
    cq_db_q.delete();
    mreq_q.delete();
    mout_q.delete();
    done_q.delete();
    placed_q.delete();
    resp_q.delete();
    qp_evt_q.delete();
    u_cfg.flush();
    aw_q.delete();
    w_q.delete();
    for (int s = 0; s < MaxSlots; s++) begin
      state[s] = QpIdle;
      posted[s].delete();
      last_psn[s].delete();
      resp_exp[s].delete();
      rung[s] = 0;
      db_in_queue[s] = 0;
      malformed_at[s] = -1;
      read_error_armed[s] = 0;
      cqes_written[s] = 0;
      tb_live[s] = 0;
      reborn[s] = 0;
      early[s] = 0;
      early_sent[s] = 0;
      early_taken[s] = 0;
      reuse[s] = 0;
      reuse_done[s] = 0;
    end
    for (int c = 0; c < NumTbCqs; c++) begin
      cq_prod[c] = 0;
      cq_cons[c] = 0;
      cq_phase[c] = 1;
      cq_consume[c] = 1;
      cq_failed[c] = 0;
      cq_closed[c] = 0;
    end
    cfg_done_count = 0;
    tot_cqe_req = 0;
    tot_cqe_resp = 0;
    tot_cqe_error = 0;
    tot_db_dropped = 0;
    tot_err_requests = 0;
    tot_cq_errors = 0;
    tot_flushed = 0;
    tot_malformed = 0;
    imm_expected = 0;
    imm_seen = 0;
    cq_error_events = 0;
    write_error_events = 0;
    write_errors_armed = 0;
    u_mem.error_rules.delete();
  endfunction

  // a new incarnation of a QP starts at SQ index 0 and PSN 0
  function automatic void fresh_qp(int s);
    incarnation[s]++;
    posted[s].delete();
    last_psn[s].delete();
    rung[s] = 0;
    malformed_at[s] = -1;
    gate[s] = 0;
    cursor_valid[s] = 0;
    content_pending[s] = 0;
    wait_next[s] = 0;
    next_pending[s] = 0;
    commit_idx[s] = 0;
    next_psn[s] = 0;
    placed_psn[s] = 0;
    placed_taken[s] = 0;
    cpl_idx[s] = 0;
    flush_expected[s] = 0;
    ok_late[s] = 0;
    late_armed[s] = 0;
    lagging[s] = late_placed_ppm > 0 && rng.chance(500_000);
    cqes_written[s] = 0;
    // an eager tracker places messages right after they commit
    eager[s] = race_test || perf_test || hold_test || hazard_test || rng.chance(eager_ppm);
    sq_log2[s] = race_test ? 5 : int'(rng.between(3, 6));
    sq_base[s] = 64'h1000_0000 + 64'(s) * 64'h10_0000 + 64'(incarnation[s] % 4) * 64'h1_0000 +
        64'(rng.below(64)) * 64;
  endfunction

  function automatic cfg_req_t qpc_write(int s);
    return qpc_row(s, sq_base[s], sq_log2[s], req_cq[s]);
  endfunction

  function automatic cfg_req_t qpc_row(int s, longint base, int log2, int cq);
    qpc_t q = '0;
    cfg_req_t r = '0;
    q.sq_base = base;
    q.sq_log2 = 4'(log2);
    q.req_cq = 16'(cq_id[cq]);
    q.resp_cq = 16'(cq_id[resp_cq[s]]);
    q.mtu = Mtu1024;
    q.dest_qpn = 24'h123;
    r.unit = UnitWork;
    r.write = 1'b1;
    r.table_id = TblQpc;
    r.index = CfgIndexW'(qp_id[s]);
    r.wdata = CfgRowW'(q);
    return r;
  endfunction

  function automatic cfg_req_t cq_write(int c);
    cfg_req_t r = '0;
    r.unit = UnitWork;
    r.write = 1'b1;
    r.table_id = TblCqCtx;
    r.index = CfgIndexW'(cq_id[c]);
    r.wdata[63:0] = cq_base[c];
    r.wdata[67:64] = 4'(cq_log2[c]);
    r.wdata[72] = 1'b1;
    return r;
  endfunction

  function automatic cfg_req_t table_read(logic [7:0] table_id, int index);
    cfg_req_t r = '0;
    r.unit = UnitWork;
    r.table_id = table_id;
    r.index = CfgIndexW'(index);
    return r;
  endfunction

  function automatic void cfg_push(cfg_req_t r, int tag);
    u_cfg.post(0, r, tag);
  endfunction

  class cfg_answers extends lug_tb_cfg_listener;
    virtual function void answer(int port, int tag, cfg_rsp_t rsp);
      cfg_last_rsp = rsp;
      cfg_done_count++;
      cfg_response(tag, rsp);
    endfunction
  endclass

  cfg_answers cfg_listener = new();
  initial u_cfg.listener = cfg_listener;

  // the driver offers a queued request half of the time unless forced
  always @(force_offer) u_cfg.offer_ppm = force_offer ? 1_000_000 : 500_000;

  // ---- input drivers, each offers the head of its queue ----
  always @(posedge clk) begin
    if (!rst_n) begin
      sq_db_valid <= 1'b0;
      db_offer = 0;
    end else if (!(sq_db_valid && !sq_db_ready)) begin
      if (sq_db_valid) begin
        automatic int s = find_slot(int'(sq_db.qp));
        void'(db_q.pop_front());
        if (s >= 0 && tb_live[s]) begin
          db_in_queue[s]--;
          rung[s] = int'(sq_db.producer);
        end else begin
          if (s >= 0) db_in_queue[s]--;
          tot_db_dropped++;
        end
      end
      db_offer = db_q.size() > 0 && (force_offer || offer(700_000));
      if (db_offer) begin
        sq_db_valid <= 1'b1;
        sq_db <= db_q[0];
      end else begin
        sq_db_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cq_db_valid <= 1'b0;
    end else if (!(cq_db_valid && !cq_db_ready)) begin
      if (cq_db_valid) begin
        automatic int c = find_cq(int'(cq_db.cq));
        void'(cq_db_q.pop_front());
        if (c >= 0) cq_cons[c] = int'(cq_db.consumer);
      end
      if (cq_db_q.size() > 0 && offer(600_000)) begin
        cq_db_valid <= 1'b1;
        cq_db <= cq_db_q[0];
      end else begin
        cq_db_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      msg_req_valid <= 1'b0;
    end else if (!(msg_req_valid && !msg_req_ready)) begin
      if (msg_req_valid) mout_q.push_back(mreq_q.pop_front());
      if (mreq_q.size() > 0 && offer(800_000)) begin
        msg_req_valid <= 1'b1;
        msg_req <= '{qp: QpW'(qp_id[mreq_q[0].slot]), msg: MsgW'(mreq_q[0].msg)};
      end else begin
        msg_req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      msg_done_valid <= 1'b0;
    end else if (!(msg_done_valid && !msg_done_ready)) begin
      if (msg_done_valid) void'(done_q.pop_front());
      if (done_q.size() > 0 && done_q[0].due <= cycle) begin
        msg_done_valid <= 1'b1;
        msg_done <= done_q[0].done;
      end else begin
        msg_done_valid <= 1'b0;
      end
    end
  end

  int placed_wait;
  int placed_wait_longest;
  int burst_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      placed_wait = 0;
    end else if (placed_valid && !placed_ready) begin
      placed_wait++;
      if (placed_wait > placed_wait_longest) placed_wait_longest = placed_wait;
      if (placed_wait_max > 0 && placed_wait == placed_wait_max)
        fail($sformatf("placed_evt waited %0d cycles for ready", placed_wait));
    end else begin
      placed_wait = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      placed_valid <= 1'b0;
      placed_offer = 0;
    end else if (!(placed_valid && !placed_ready)) begin
      if (placed_valid) begin
        automatic int s = find_slot(int'(placed.qp));
        void'(placed_q.pop_front());
        if (s >= 0 && !placed.flush) placed_taken[s] = int'(placed.placed_psn);
      end
      placed_offer = placed_q.size() > 0 && offer(700_000);
      if (placed_offer) begin
        placed_valid <= 1'b1;
        placed <= placed_q[0];
      end else begin
        placed_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
    end else if (!(resp_valid && !resp_ready)) begin
      if (resp_valid) void'(resp_q.pop_front());
      if (resp_q.size() > 0 && (resp_force || offer(700_000))) begin
        resp_force = 0;
        resp_valid <= 1'b1;
        resp <= resp_q[0];
      end else begin
        resp_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      qp_evt_valid <= 1'b0;
    end else if (!(qp_evt_valid && !qp_evt_ready)) begin
      if (qp_evt_valid) qp_evt_accepted(qp_evt_q.pop_front());
      if (qp_evt_q.size() > 0 && qp_evt_allowed(qp_evt_q[0])) begin
        qp_evt_valid <= 1'b1;
        qp_evt <= qp_evt_q[0];
      end else begin
        qp_evt_valid <= 1'b0;
      end
    end
  end

  // output readies
  always @(posedge clk) begin
    work_evt_ready <= rst_n && rng.chance(evt_ready_ppm);
    imm_cpl_ready <= rst_n && rng.chance(ready_ppm);
    err_ready <= rst_n && rng.chance(ready_ppm);
    evt_ready <= rst_n && rng.chance(ready_ppm);
  end

  // longest wait of a context write for ready, reported only
  always @(posedge clk) begin
    if (rst_n && cfg_req_valid && !cfg_req_ready && cfg_req.write && cfg_req.table_id == TblQpc)
    begin
      qpc_wait++;
      if (qpc_wait > qpc_wait_longest) qpc_wait_longest = qpc_wait;
    end else begin
      qpc_wait = 0;
    end
  end

  // ---- software: posting WQEs ----
  function automatic void write_wqe(int s, int index, wqe_m w);
    wqe_t raw = '0;
    byte unsigned bytes[];
    raw.opcode = wqe_op_e'(w.opcode);
    raw.wr_id = w.wr_id;
    raw.local_addr = w.local_addr;
    raw.length = w.length;
    raw.remote_va = w.remote_va;
    raw.rkey = w.rkey;
    raw.imm_data = w.imm;
    raw.flags = 8'h00;
    bytes = new[WqeBytes];
    foreach (bytes[b]) bytes[b] = raw[8*b+:8];
    u_mem.backdoor_write(sq_base[s] + 64'(index % ring_size(s)) * 64, bytes);
  endfunction

  function automatic void post(int s, int count);
    if (plusarg_int("trace", 0) != 0)
      $display(
          "%0d: qp %0d post %0d from %0d inc %0d",
          cycle,
          qp_id[s],
          count,
          posted[s].size(),
          incarnation[s]
      );
    for (int k = 0; k < count; k++) begin
      wqe_m w;
      int   index = posted[s].size();
      int   pick = int'(rng.below(100));
      w.opcode = rng.chance(400_000) ? 8'h02 : 8'h01;
      w.length = pick < 30 ? 32'(rng.between(0, 64)) :
          pick < 90 ? 32'(rng.between(65, 1024)) : 32'(rng.between(1025, 8192));
      if (perf_test) w.length = 32'(rng.between(1, 1024));
      w.wr_id = {8'hA5, 8'(s), 16'(incarnation[s]), 32'(index)};
      w.local_addr = {16'h4000, 8'(s), 8'(incarnation[s]), 32'(index * 16)};
      w.remote_va = {rng.next()};
      w.rkey = 32'(rng.next());
      w.imm = 32'(rng.next());
      w.malformed = 0;
      if (malformed_ppm != 0 && malformed_at[s] < 0 && rng.chance(malformed_ppm)) begin
        w.malformed = 1;
        if (rng.chance(500_000)) w.opcode = rng.chance(500_000) ? 8'h00 : 8'h7E;
        else w.length = 32'h8000_0000 | 32'(rng.below(1000));
        malformed_at[s] = index;
      end
      posted[s].push_back(w);
      write_wqe(s, index, w);
    end
    db_q.push_back('{qp: QpW'(qp_id[s]), producer: 16'(posted[s].size())});
    db_in_queue[s]++;
  endfunction

  function automatic int space(int s);
    return ring_size(s) - (posted[s].size() - cpl_idx[s]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && traffic_on && !draining) begin
      for (int s = 0; s < slots; s++) begin
        if (state[s] != QpReadyState || malformed_at[s] >= 0) continue;
        if (race_test) begin
          // refill right when the scheduler model has taken the last message
          if (commit_idx[s] == posted[s].size() && db_in_queue[s] == 0 && space(
                  s
              ) >= 2 && rng.chance(
                  300_000
              ))
            post(s, int'(rng.between(1, 3)));
        end else if (hazard_test) begin
          if (rng.chance(500_000) && space(s) >= 1)
            post(s, int'(rng.between(1, space(s) < 4 ? space(s) : 4)));
        end else if (rng.chance(
                perf_test ? 1_000_000 : hold_test ? 100_000 : 40_000
            ) && space(
                s
            ) >= 1) begin
          post(s, int'(rng.between(1, space(s) < 8 ? space(s) : 8)));
        end
      end
    end
  end

  // ---- scheduler model ----
  function automatic void sched_read(int s, int msg, bit next_read);
    mreq_q.push_back('{slot: s, msg: msg, next_read: next_read, incarnation: incarnation[s]});
    if (next_read) next_pending[s] = 1;
    else content_pending[s] = 1;
  endfunction

  function automatic void sched_content(read_m r, msg_t m);
    int s = r.slot;
    int index = commit_idx[s];
    wqe_m w;
    msg_done_t d;
    done_m entry;
    int count;
    content_pending[s] = 0;
    if (!cursor_valid[s] || cursor[s] != r.msg) begin
      fail($sformatf("qp %0d: message %0d read after its chain closed", qp_id[s], r.msg));
      return;
    end
    if (index >= rung[s]) begin
      fail($sformatf(
           "qp %0d: message for SQ index %0d beyond the doorbell %0d", qp_id[s], index, rung[s]));
      return;
    end
    w = posted[s][index];
    if (plusarg_int("trace", 0) != 0)
      $display(
          "%0d: qp %0d content msg %0d idx %0d local %h next %0d/%0d",
          cycle,
          qp_id[s],
          r.msg,
          index,
          m.local_addr,
          m.next_valid,
          m.next
      );
    if (w.malformed)
      fail($sformatf("qp %0d: malformed WQE %0d reached the scheduler", qp_id[s], index));
    if (m.local_addr !== w.local_addr || m.remote_va !== w.remote_va || m.rkey !== w.rkey ||
        m.len !== w.length || m.imm !== (w.opcode == 8'h02) || m.imm_data !== w.imm)
      fail($sformatf(
           "qp %0d: message %0d does not match WQE %0d (local %h expected %h)",
           qp_id[s],
           r.msg,
           index,
           m.local_addr,
           w.local_addr
           ));
    count = packets(w.length);
    d = '0;
    d.qp = QpW'(qp_id[s]);
    d.msg = MsgW'(r.msg);
    d.first_psn = PsnW'(next_psn[s]);
    d.last_psn = PsnW'(next_psn[s] + count - 1);
    d.imm = w.opcode == 8'h02;
    last_psn[s].push_back(next_psn[s] + count - 1);
    next_psn[s] += count;
    commit_idx[s]++;
    entry.due = cycle + longint'(rng.below(hazard_test ? 3 :
                                          (race_test || hold_test) ? (rng.chance(500_000) ? 4 : 40) :
                                          25));
    if (done_q.size() > 0 && done_q[$].due > entry.due) entry.due = done_q[$].due;
    entry.slot = s;
    entry.incarnation = incarnation[s];
    entry.done = d;
    done_q.push_back(entry);
    if (tight_flush && flushes > 0 && traffic_on && !draining && rng.chance(20_000)) begin
      // the QP fails while its last msg_done is still on its way
      flushes--;
      errors_injected++;
      raise_error(s, ErrRetryExc);
    end
    if (m.next_valid) begin
      cursor[s] = int'(m.next);
      sched_read(s, cursor[s], 0);
    end else begin
      cursor_valid[s] = 0;
      wait_next[s] = 1;
      wait_msg[s] = r.msg;
      // a busy scheduler comes back to a skipped QP much later
      poll_at[s] = cycle + longint'(rng.chance(hold_test ? 600_000 : 200_000) ?
                                    rng.between(20, 80) : rng.between(1, race_test ? 3 : 12));
    end
  endfunction

  function automatic void sched_next(read_m r, msg_t m);
    int s = r.slot;
    next_pending[s] = 0;
    // a read issued before the close event was taken is stale
    if (!gate[s]) return;
    if (!wait_next[s] || wait_msg[s] != r.msg) return;
    if (m.next_valid) begin
      wait_next[s] = 0;
      cursor_valid[s] = 1;
      cursor[s] = int'(m.next);
      sched_read(s, cursor[s], 0);
    end else begin
      poll_at[s] = cycle + longint
          '(rng.chance(hold_test ? 600_000 : 200_000) ? rng.between(20, 80) : rng.between(1, 12));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // gate events
      if (work_evt_valid && work_evt_ready) begin
        automatic int s = find_slot(int'(work_evt.qp));
        if (plusarg_int("trace", 0) != 0)
          $display(
              "%0d: qp %0d gate %0d head %0d", cycle, work_evt.qp, work_evt.open, work_evt.head
          );
        if (s < 0) fail($sformatf("gate event for unknown qp %0d", work_evt.qp));
        else if (state[s] == QpReadyState) begin
          if (work_evt.open) begin
            if (gate[s]) fail($sformatf("qp %0d: open while open", qp_id[s]));
            if (cursor_valid[s] || content_pending[s])
              fail($sformatf("qp %0d: open while the scheduler holds a message", qp_id[s]));
            gate[s] = 1;
            wait_next[s] = 0;
            cursor_valid[s] = 1;
            cursor[s] = int'(work_evt.head);
            sched_read(s, cursor[s], 0);
          end else begin
            if (!gate[s]) fail($sformatf("qp %0d: close while closed", qp_id[s]));
            if (cursor_valid[s] || content_pending[s])
              fail($sformatf("qp %0d: close with a message not yet committed", qp_id[s]));
            gate[s] = 0;
            wait_next[s] = 0;
          end
        end
      end

      // read responses, in order
      if (msg_rsp_valid) begin
        if (mout_q.size() == 0) fail("message response without a request");
        else begin
          automatic read_m r = mout_q.pop_front();
          if (r.incarnation == incarnation[r.slot] && state[r.slot] == QpReadyState) begin
            if (r.next_read) sched_next(r, msg_rsp);
            else sched_content(r, msg_rsp);
          end else if (r.next_read) begin
            next_pending[r.slot] = 0;
          end else begin
            content_pending[r.slot] = 0;
          end
        end
      end

      // polls of an empty next link
      for (int s = 0; s < slots; s++) begin
        if (state[s] == QpReadyState && gate[s] && wait_next[s] && !next_pending[s] &&
            poll_at[s] <= cycle)
          sched_read(s, wait_msg[s], 1);
      end
    end
  end

  // ---- tracker model: placed-through PSNs ----
  always @(posedge clk) begin
    if (rst_n && traffic_on) begin
      for (int s = 0; s < slots; s++) begin
        automatic int target;
        if (!(state[s] inside {QpReadyState, QpErrPending, QpErrAccepted})) continue;
        // in the late tests a failed QP's placement lags until the flush, and
        // so does that of some QPs all along, for long walks
        if (late_placed_ppm > 0 && (state[s] != QpReadyState || (lagging[s] && !draining)))
          continue;
        if (placed_psn[s] >= next_psn[s]) continue;
        if (!draining && !rng.chance(hazard_test ? placed_ppm : eager[s] ? 500_000 : 30_000))
          continue;
        if (draining && !rng.chance(200_000)) continue;
        target = next_psn[s];
        if (!draining && !eager[s] && rng.chance(500_000))
          target = placed_psn[s] + 1 + int'(rng.below(next_psn[s] - placed_psn[s]));
        placed_psn[s] = target;
        placed_q.push_back('{qp: QpW'(qp_id[s]), flush: 1'b0, code: ErrNone,
                           placed_psn: PsnW'(target)});
      end
    end
  end

  // A placed-through PSN behind the flush request may reach the completion
  // side before or after the flush start, so the WQEs it covers may complete
  // or be flushed. It goes ahead of other QPs' PSNs once the QP control,
  // having found no walk of the QP due, offers the flush start.
  int late_sent;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < slots; s++) begin
        if (state[s] != QpFlushing) begin
          late_armed[s] = 0;
        end else if (late_armed[s] && u_dut.u_qpctl.start_valid_o &&
                     u_dut.u_qpctl.start_o.kind == lug_work_pkg::LinkFlush &&
                     int'(u_dut.u_qpctl.start_o.qp) == qp_id[s]) begin
          late_armed[s] = 0;
          late_sent++;
          placed_psn[s] = next_psn[s];
          ok_late[s] = last_psn[s].size();
          placed_q.insert(placed_offer ? 1 : 0, '{qp: QpW'(qp_id[s]), flush: 1'b0, code: ErrNone,
                                                 placed_psn: PsnW'(next_psn[s])});
          // a row read that waits eight cycles takes a slot from the walk
          cfg_push(table_read(TblSqCtx, qp_id[s]), 1);
        end
      end
    end
  end

  // ---- delivery layer model: responder completions ----
  always @(posedge clk) begin
    if (rst_n && traffic_on && !draining && rng.chance(resp_ppm)) begin
      automatic int s = int'(rng.below(slots));
      if (state[s] == QpReadyState && !cq_failed[resp_cq[s]] && !cq_closed[resp_cq[s]]) begin
        automatic resp_m e;
        e.imm = 32'(rng.next());
        e.len = 32'(rng.below(20000));
        e.status = rng.chance(900_000) ? CqeStatusOk : CqeStatusRemAccess;
        resp_exp[s].push_back(e);
        resp_q.push_back('{qp: QpW'(qp_id[s]), imm_msn: 16'(imm_msn[s]++), imm_data: e.imm,
                         byte_len: e.len, status: e.status});
      end
    end
  end

  // ---- table reads while traffic runs ----
  always @(posedge clk) begin
    if (rst_n && traffic_on && u_cfg.queued() == 0 && rng.chance(2_000)) begin
      automatic int pick = int'(rng.below(4));
      automatic int s = int'(rng.below(slots));
      cfg_reads_in_traffic++;
      case (pick)
        0: cfg_push(table_read(TblSqCtx, qp_id[s]), 1);
        1: cfg_push(table_read(TblStats, qp_id[s]), 1);
        2: cfg_push(table_read(TblCqCtx, cq_id[rng.below(NumTbCqs)]), 1);
        default: cfg_push(table_read(TblQpc, qp_id[s]), 1);
      endcase
    end
  end

  // ---- completion queue consumers ----
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumTbCqs; c++) begin
        // the small CQ of the overflow test is drained at once until it is
        // left to fill, so that no doorbell in flight makes it overflow early
        if (cq_consume[c] && cq_prod[c] != cq_cons[c] &&
            ((overflow_test && c == 0) ? cq_db_q.size() == 0 :
             rng.chance((draining || perf_test) ? 300_000 : 50_000))) begin
          cq_cons[c] = cq_prod[c];
          cq_db_q.push_back('{cq: CqW'(cq_id[c]), consumer: 16'(cq_prod[c])});
        end
      end
    end
  end

  // ---- CQE writes, checked in order on the write channels ----
  function automatic void check_cqe(longint addr, logic [DescDataW-1:0] data);
    cqe_t e = cqe_t'(data);
    int   c = -1;
    int   slot;
    int   s;
    int   qp;
    for (int k = 0; k < NumTbCqs; k++)
    if (addr >= cq_base[k] && addr < cq_base[k] + (64'd32 << cq_log2[k])) c = k;
    if (c < 0) begin
      fail($sformatf("CQE write at %h outside every CQ", addr));
      return;
    end
    slot = int'((addr - cq_base[c]) / 32);
    if (plusarg_int("trace", 0) != 0)
      $display(
          "%0d: cqe cq %0d slot %0d qpn %h kind %h idx %0d status %h",
          cycle,
          cq_id[c],
          slot,
          e.qpn,
          e.kind,
          e.sq_index,
          e.status
      );
    if (slot != cq_prod[c])
      fail($sformatf("cq %0d: CQE at slot %0d, expected %0d", cq_id[c], slot, cq_prod[c]));
    if (((cq_prod[c] - cq_cons[c]) & ((1 << cq_log2[c]) - 1)) == (1 << cq_log2[c]) - 1)
      fail($sformatf("cq %0d: CQE written into a full ring", cq_id[c]));
    if (e.phase !== cq_phase[c])
      fail($sformatf("cq %0d: phase %0d at slot %0d", cq_id[c], e.phase, slot));
    cq_prod[c] = (cq_prod[c] + 1) & ((1 << cq_log2[c]) - 1);
    if (cq_prod[c] == 0) cq_phase[c] = !cq_phase[c];
    if (e.resv64 !== '0 || e.resv7 !== '0) fail("CQE reserved bits set");
    qp = int'(e.qpn - glb.qpn_base);
    s  = find_slot(qp);
    if (s < 0) begin
      fail($sformatf("CQE for unknown qpn %h", e.qpn));
      return;
    end
    cqes_written[s]++;
    if (e.kind == CqeRespImm) begin
      resp_m x;
      if (c != resp_cq[s]) fail($sformatf("qp %0d: responder CQE in cq %0d", qp, cq_id[c]));
      if (resp_exp[s].size() == 0) begin
        fail($sformatf("qp %0d: unexpected responder CQE", qp));
        return;
      end
      x = resp_exp[s].pop_front();
      if (e.imm_data !== x.imm || e.byte_len !== x.len || e.status !== x.status ||
          e.wr_id !== '0 || e.sq_index !== '0)
        fail($sformatf(
             "qp %0d: responder CQE mismatch imm %h/%h len %0d/%0d status %h/%h",
             qp,
             e.imm_data,
             x.imm,
             e.byte_len,
             x.len,
             e.status,
             x.status
             ));
      tot_cqe_resp++;
    end else begin
      int index = cpl_idx[s];
      wqe_m w;
      cqe_status_e status;
      if (c != req_cq[s]) fail($sformatf("qp %0d: requester CQE in cq %0d", qp, cq_id[c]));
      if (index >= posted[s].size()) begin
        fail($sformatf("qp %0d: requester CQE beyond the posted WQEs", qp));
        return;
      end
      w = posted[s][index];
      status = CqeStatusOk;
      if (flush_expected[s] && index >= ok_until[s] && index < ok_late[s] &&
          e.status === CqeStatusOk) begin
        // completed by the late placed-through PSN before the flush started
        ok_until[s] = index + 1;
        if (!psn_lt(PsnW'(last_psn[s][index]), PsnW'(placed_taken[s])))
          fail($sformatf("qp %0d: CQE for WQE %0d before it was placed", qp, index));
      end else if (flush_expected[s] && index >= ok_until[s]) begin
        ok_late[s] = 0;
        status = index == ok_until[s] ? lug_work_pkg::err_status(flush_code[s]) : CqeStatusFlush;
        if (index >= flush_until[s]) fail($sformatf("qp %0d: flush CQE past the producer", qp));
      end else if (index >= last_psn[s].size() || !psn_lt(
              PsnW'(last_psn[s][index]), PsnW'(placed_taken[s])
          )) begin
        fail($sformatf("qp %0d: CQE for WQE %0d before it was placed", qp, index));
      end
      if (e.sq_index !== 16'(index) || e.wr_id !== w.wr_id || e.byte_len !== w.length ||
          e.status !== status ||
          e.kind !== (w.opcode == 8'h02 ? CqeReqWriteImm : CqeReqWrite) || e.imm_data !== '0)
        fail($sformatf(
             "qp %0d: requester CQE %0d mismatch: idx %0d wr_id %h/%h status %h/%h",
             qp,
             index,
             e.sq_index,
             e.wr_id,
             w.wr_id,
             e.status,
             status
             ));
      cpl_idx[s]++;
      if (status == CqeStatusOk) begin
        tot_cqe_req++;
        if (w.opcode == 8'h02) imm_expected++;
      end else begin
        tot_cqe_error++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) begin
        aw_q.push_back(longint'(awaddr));
        if (awlen != 0 || awsize != 3'd5 || awid != 0) fail("CQE write is not one 32-byte beat");
      end
      if (wvalid && wready) begin
        w_q.push_back(wdata);
        if (wstrb !== '1 || wlast !== 1'b1) fail("CQE write strobes or last wrong");
      end
      while (aw_q.size() > 0 && w_q.size() > 0) check_cqe(aw_q.pop_front(), w_q.pop_front());
      if (arvalid && arready) begin
        automatic longint a = longint'(araddr);
        if (a[5:0] != 0 || arsize != 3'd5 || arlen[0] != 1'b1 || arlen > 15)
          fail($sformatf("WQE read at %h len %0d is not whole WQEs", a, arlen));
        for (int s = 0; s < slots; s++) begin
          if (a >= sq_base[s] && a < sq_base[s] + (64'd64 << sq_log2[s]) &&
              state[s] == QpErrAccepted && cycle > state_time[s] + 10)
            fail($sformatf("qp %0d: WQE read after the QP was stopped", qp_id[s]));
        end
      end
      if (imm_cpl_valid && imm_cpl_ready) imm_seen++;
    end
  end

  // ---- control interface model ----
  function automatic bit qp_evt_allowed(qp_state_evt_t e);
    // a QP is made ready only after the gate events of its last life are consumed
    return e.state != QpReady || !work_evt_valid;
  endfunction

  function automatic void qp_evt_accepted(qp_state_evt_t e);
    int s = find_slot(int'(e.qp));
    if (plusarg_int("trace", 0) != 0) $display("%0d: qp %0d state %0d", cycle, e.qp, e.state);
    if (s < 0) return;
    case (e.state)
      QpReady: begin
        state[s] = QpReadyState;
        state_time[s] = cycle;
        tb_live[s] = 1;
        cqes_written[s] = 0;
      end
      QpError: begin
        state[s] = QpErrAccepted;
        state_time[s] = cycle;
        gate[s] = 0;
        cursor_valid[s] = 0;
        wait_next[s] = 0;
      end
      default: begin
        if (early[s]) begin
          // the QP is remade once its flush has ended
          tb_live[s] = 0;
          early_taken[s] = 1;
          if (reuse_ppm > 0 && rng.chance(reuse_ppm)) begin
            // the next context, in another SQ region and another requester CQ
            next_log2[s] = int'(rng.between(3, 6));
            next_base[s] = 64'h1000_0000 + 64'(s) * 64'h10_0000 +
                64'((incarnation[s] + 1) % 4) * 64'h1_0000 + 64'(rng.below(64)) * 64;
            next_req_cq[s] = (req_cq[s] + 1 + int'(rng.below(NumTbCqs - 1))) % NumTbCqs;
            reuse[s] = 1;
            reuse_done[s] = 0;
            reuse_writes++;
            cfg_push(qpc_row(s, next_base[s], next_log2[s], next_req_cq[s]), 2000 + s);
          end
          return;
        end
        state[s] = QpResetting;
        state_time[s] = cycle;
        tb_live[s] = 0;
        reborn[s] = 1;
        cfg_push(qpc_write(s), 1000 + s);
        state[s] = QpConfiguring;
      end
    endcase
  endfunction

  function automatic void raise_error(int s, err_code_e code);
    if (state[s] != QpReadyState) return;
    state[s] = QpErrPending;
    state_time[s] = cycle;
    flush_code[s] = code;
    // software stops ringing for a QP in error; a doorbell on offer stays
    for (int k = db_q.size() - 1; k >= (db_offer ? 1 : 0); k--) begin
      if (int'(db_q[k].qp) == qp_id[s]) begin
        db_q.delete(k);
        db_in_queue[s]--;
      end
    end
    for (int k = u_mem.error_rules.size() - 1; k >= 0; k--) begin
      if (!u_mem.error_rules[k].fired && u_mem.error_rules[k].low == sq_base[s])
        u_mem.error_rules.delete(k);
    end
    qp_evt_q.push_back('{qp: QpW'(qp_id[s]), state: QpError, code: code, tx_psn: '0, rx_psn: '0});
  endfunction

  function automatic bit placed_pending(int s);
    foreach (placed_q[k]) if (int'(placed_q[k].qp) == qp_id[s]) return 1;
    return 0;
  endfunction

  function automatic bit done_pending(int s);
    foreach (done_q[k]) if (done_q[k].slot == s) return 1;
    return 0;
  endfunction

  function automatic void cfg_response(int tag, cfg_rsp_t r);
    if (tag == 5) begin
      cfg_read_rsp  = r;
      cfg_read_done = 1;
    end
    if (tag >= 1000 && tag < 1000 + MaxSlots) begin
      automatic int s = tag - 1000;
      if (r.err) fail($sformatf("qp %0d: context write refused", qp_id[s]));
      state[s] = QpMakeReady;
      qp_evt_q.push_back('{qp: QpW'(qp_id[s]), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
    end
    if (tag >= 2000 && tag < 2000 + MaxSlots) begin
      automatic int s = tag - 2000;
      if (r.err) fail($sformatf("qp %0d: context write in reset refused", qp_id[s]));
      reuse_done[s] = 1;
      reuse_answered++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // error requests
      if (err_valid && err_ready) begin
        automatic int s = find_slot(int'(err.qp));
        tot_err_requests++;
        if (s < 0) fail($sformatf("error request for unknown qp %0d", err.qp));
        else begin
          case (err.code)
            ErrLocalWqe: begin
              if (malformed_at[s] < 0 && state[s] == QpReadyState)
                fail($sformatf("qp %0d: malformed WQE reported without one", qp_id[s]));
            end
            ErrWqeRead: begin
              if (!read_error_armed[s])
                fail($sformatf("qp %0d: WQE read error without one injected", qp_id[s]));
            end
            ErrCqOverflow: begin
              if (!overflow_test || req_cq[s] != 0)
                fail($sformatf("qp %0d: CQ overflow reported on a healthy CQ", qp_id[s]));
            end
            default: fail($sformatf("qp %0d: unexpected error code %0d", qp_id[s], err.code));
          endcase
          raise_error(s, err.code);
        end
      end

      // controller events
      if (evt_valid && evt_ready) begin
        case (evt.code)
          EvtQpFlushed: begin
            automatic int s = find_slot(int'(evt.index));
            tot_flushed++;
            if (s < 0 || state[s] != QpFlushing)
              fail($sformatf("flushed event for qp %0d not flushing", evt.index));
            else begin
              if (evt.info !== 12'(flush_code[s]))
                fail($sformatf("qp %0d: flushed event carries code %0d", qp_id[s], evt.info));
              if (!cq_failed[req_cq[s]] && cpl_idx[s] != flush_until[s])
                fail($sformatf(
                     "qp %0d: flushed after %0d CQEs, expected %0d",
                     qp_id[s],
                     cpl_idx[s],
                     flush_until[s]
                     ));
              state[s] = QpFlushed;
              state_time[s] = cycle;
            end
          end
          EvtCqError: begin
            automatic int c = find_cq(int'(evt.index));
            if (evt.info == 12'd2) begin
              // a CQE write answered with an error
              write_error_events++;
              if (c < 0 || write_errors_armed == 0)
                fail($sformatf("CQE write error event for cq %0d", evt.index));
            end else if (c < 0 || !overflow_test) begin
              fail($sformatf("CQ error event for cq %0d", evt.index));
            end else begin
              tot_cq_errors++;
              cq_error_events++;
              if (evt.info != 12'd1) fail("CQ error is not an overflow");
              if (c != 0) fail($sformatf("cq %0d overflowed, not the small one", cq_id[c]));
              cq_failed[c] = 1;
            end
          end
          default: fail($sformatf("unexpected event code %0d", evt.code));
        endcase
      end

      // error flow of each QP
      for (int s = 0; s < slots; s++) begin
        case (state[s])
          QpErrAccepted: begin
            // the tracker sends the flush behind every placed-through PSN it reported
            if (!done_pending(
                    s
                ) && db_in_queue[s] == 0 && (tight_flush || cycle > state_time[s] + 20)) begin
              automatic int k = 0;
              while (k < last_psn[s].size() && psn_lt(
                  PsnW'(last_psn[s][k]), PsnW'(placed_psn[s])
              ))
              k++;
              for (int m = 0; m < db_q.size(); m++)
              if (int'(db_q[m].qp) == qp_id[s]) fail("doorbell left for a QP in error");
              flush_expected[s] = 1;
              ok_until[s] = k;
              flush_until[s] = rung[s];
              while (posted[s].size() > rung[s]) void'(posted[s].pop_back());
              early[s] = early_reset_ppm > 0 && rng.chance(early_reset_ppm);
              if (early[s]) begin
                early_at[s] = cycle + longint'(rng.below(21));
              end else if (tight_flush) begin
                // right behind the QP's own placed-through PSNs, ahead of other QPs
                automatic int at = placed_offer ? 1 : 0;
                for (int m = 0; m < placed_q.size(); m++)
                if (int'(placed_q[m].qp) == qp_id[s]) at = m + 1;
                if (at > placed_q.size()) at = placed_q.size();
                placed_q.insert(
                    at,
                    '{qp: QpW'(qp_id[s]), flush: 1'b1, code: flush_code[s], placed_psn: '0});
              end else begin
                placed_q.push_back('{qp: QpW'(qp_id[s]), flush: 1'b1, code: flush_code[s],
                                   placed_psn: '0});
              end
              state[s] = QpFlushing;
              state_time[s] = cycle;
              late_armed[s] = !early[s] && late_placed_ppm > 0 && placed_psn[s] < next_psn[s] &&
                  rng.chance(late_placed_ppm);
            end
          end
          QpFlushing: begin
            if (early[s] && !early_sent[s] && cycle >= early_at[s]) begin
              qp_evt_q.push_back('{qp: QpW'(qp_id[s]), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
              early_sent[s] = 1;
              early_resets++;
              if (rng.chance(500_000))
                placed_q.insert(placed_offer ? 1 : 0, '{qp: QpW'(qp_id[s]), flush: 1'b1,
                                                        code: flush_code[s], placed_psn: '0});
            end
          end
          QpFlushed: begin
            if (early[s]) begin
              if (early_taken[s] && !placed_pending(s) && (!reuse[s] || reuse_done[s])) begin
                early[s] = 0;
                early_sent[s] = 0;
                early_taken[s] = 0;
                early_flushed++;
                fresh_qp(s);
                reborn[s] = 1;
                state_time[s] = cycle;
                if (reuse[s]) begin
                  // the context was written during the flush
                  reuse[s] = 0;
                  sq_base[s] = next_base[s];
                  sq_log2[s] = next_log2[s];
                  req_cq[s] = next_req_cq[s];
                  state[s] = QpMakeReady;
                  qp_evt_q.push_back('{qp: QpW'(qp_id[s]), state: QpReady, code: ErrNone,
                                     tx_psn: '0, rx_psn: '0});
                end else begin
                  cfg_push(qpc_write(s), 1000 + s);
                  state[s] = QpConfiguring;
                end
              end
            end else if (cycle > state_time[s] + 30 && !late_armed[s] && !placed_pending(s)) begin
              qp_evt_q.push_back('{qp: QpW'(qp_id[s]), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
              state[s] = QpResetting;
              fresh_qp(s);
            end
          end
          QpReadyState: begin
            if (burst_left > 0 && traffic_on && !draining) begin
              burst_left--;
              errors_injected++;
              raise_error(s, ErrRetryExc);
            end
            if (s == 0 && traffic_on && !draining && write_errors > 0 && rng.chance(300)) begin
              automatic int c = int'(rng.below(NumTbCqs));
              write_errors--;
              write_errors_armed++;
              u_mem.add_error(1'b1, cq_base[c], cq_base[c] + (64'd32 << cq_log2[c]) - 1,
                              1 + int'(rng.below(4)));
            end
            if (traffic_on && !draining && flushes > 0 && rng.chance(200)) begin
              automatic
              err_code_e
              codes[6] = '{ErrRetryExc, ErrRnrExc, ErrRemAccess, ErrRemOp, ErrPayloadRead, ErrHost};
              flushes--;
              errors_injected++;
              raise_error(s, codes[rng.below(6)]);
            end else if (traffic_on && !draining && read_errors > 0 && !read_error_armed[s] &&
                         rng.chance(
                    500
                )) begin
              read_errors--;
              read_error_armed[s] = 1;
              u_mem.add_error(1'b0, sq_base[s], sq_base[s] + (64'd64 << sq_log2[s]) - 1, 1);
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ---- scenario ----
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic cfg_wait_all();
    while (u_cfg.outstanding() != 0 || cfg_req_valid) @(posedge clk);
  endtask

  task automatic cfg_read(cfg_req_t r, output cfg_rsp_t rsp);
    cfg_wait_all();
    cfg_read_done = 0;
    cfg_push(r, 5);
    while (!cfg_read_done) @(posedge clk);
    rsp = cfg_read_rsp;
  endtask

  task automatic configure();
    cfg_rsp_t rsp;
    for (int c = 0; c < NumTbCqs; c++) begin
      // Rings hold every WQE of their QPs, as software sizes them. The small
      // ring of the overflow test has 32 entries, because the unit decides
      // CQEs up to a dozen ahead of the write channels, where the model counts
      // them, and a ring of 8 could fill early behind a doorbell in flight.
      cq_log2[c] = (overflow_test && c == 0) ? 5 : int'(rng.between(9, 10));
      cq_base[c] = 64'h2000_0000 + 64'(c) * 64'h1_0000 + 64'(rng.below(128)) * 32;
      cq_closed[c] = late_cq && c == NumTbCqs - 1;
      if (!cq_closed[c]) cfg_push(cq_write(c), 2);
    end
    for (int s = 0; s < slots; s++) begin
      fresh_qp(s);
      req_cq[s]  = hazard_test ? 0 : overflow_test ? (s < 2 ? 0 : 1 + s % 3) :
          int'(rng.below(NumTbCqs));
      resp_cq[s] = hazard_test ? 0 : overflow_test ? 1 + (s % 3) : int'(rng.below(NumTbCqs));
      if (late_cq) begin
        req_cq[s]  = int'(rng.below(NumTbCqs - 1));
        resp_cq[s] = s == 0 ? NumTbCqs - 1 : int'(rng.below(NumTbCqs - 1));
      end
      cfg_push(qpc_write(s), 3);
    end
    cfg_wait_all();

    // read back one QP context and one CQ context
    cfg_read(table_read(TblQpc, qp_id[0]), rsp);
    begin
      qpc_t q = qpc_t'(rsp.rdata[$bits(qpc_t)-1:0]);
      if (rsp.err || q.sq_base !== sq_base[0] || q.sq_log2 !== 4'(sq_log2[0]) ||
          q.req_cq !== 16'(cq_id[req_cq[0]]) || q.resp_cq !== 16'(cq_id[resp_cq[0]]) ||
          q.dest_qpn !== '0)
        fail("QP context read back wrong");
    end
    cfg_read(table_read(TblCqCtx, cq_id[1]), rsp);
    if (rsp.err || rsp.rdata[63:0] !== cq_base[1] || rsp.rdata[67:64] !== 4'(cq_log2[1]) ||
        rsp.rdata[72] !== 1'b1 || rsp.rdata[128] !== 1'b1 || rsp.rdata[130] !== 1'b1)
      fail("CQ context read back wrong");
    cfg_read(table_read(8'h55, 0), rsp);
    if (!rsp.err) fail("unknown table answered without error");
    cfg_read(table_read(TblQpc, NumQp), rsp);
    if (!rsp.err) fail("QP index out of range answered without error");

    for (int s = 0; s < slots; s++) qp_evt_q.push_back('{qp: QpW'(qp_id[s]), state: QpReady, code: ErrNone, tx_psn: '0, rx_psn: '0});
    while (qp_evt_q.size() != 0 || qp_evt_valid) @(posedge clk);
    if (late_cq) open_late_cq();
  endtask

  // The context write of the last CQ is the first since reset. QP 0's
  // responder record is offered in the cycle after the write is taken at the
  // port, and its CQE must be written.
  task automatic open_late_cq();
    int c = NumTbCqs - 1;
    cfg_push(cq_write(c), 2);
    do @(negedge clk); while (!(cfg_req_valid && cfg_req_ready));
    begin
      automatic resp_m e;
      e.imm = 32'(rng.next());
      e.len = 32'(rng.below(20000));
      e.status = CqeStatusOk;
      resp_exp[0].push_back(e);
      resp_q.push_front('{qp: QpW'(qp_id[0]), imm_msn: 16'(imm_msn[0]++), imm_data: e.imm,
                          byte_len: e.len, status: e.status});
      resp_force = 1;
    end
    cq_closed[c] = 0;
    cfg_wait_all();
    repeat (50) @(posedge clk);
    if (resp_exp[0].size() != 0) fail("the responder CQE behind the first CQ context write is missing");
  endtask

  function automatic bit quiet();
    if (db_q.size() || cq_db_q.size() || mreq_q.size() || mout_q.size() || done_q.size() ||
        placed_q.size() || resp_q.size() || qp_evt_q.size() || u_cfg.outstanding() != 0)
      return 0;
    for (int s = 0; s < slots; s++) begin
      if (state[s] != QpReadyState) return 0;
      if (commit_idx[s] != rung[s] || rung[s] != posted[s].size()) return 0;
      if (placed_psn[s] != next_psn[s] || cpl_idx[s] != rung[s]) return 0;
      if (resp_exp[s].size() != 0) return 0;
    end
    for (int c = 0; c < NumTbCqs; c++) if (cq_consume[c] && cq_prod[c] != cq_cons[c]) return 0;
    return 1;
  endfunction

  function automatic bit quiet_overflow();
    if (db_q.size() || mreq_q.size() || mout_q.size() || done_q.size() || placed_q.size() ||
        resp_q.size() || qp_evt_q.size() || u_cfg.outstanding() != 0)
      return 0;
    for (int s = 0; s < slots; s++) begin
      if (cq_failed[req_cq[s]] || cq_failed[resp_cq[s]]) begin
        if (state[s] inside {QpReadyState, QpIdle}) continue;
        return 0;
      end
      if (state[s] != QpReadyState) return 0;
      if (commit_idx[s] != rung[s] || placed_psn[s] != next_psn[s] || cpl_idx[s] != rung[s])
        return 0;
    end
    return 1;
  endfunction

  task automatic final_checks();
    cfg_rsp_t rsp;
    cfg_read(table_read(TblStats, StatsTotals), rsp);
    begin
      logic [31:0] word[16];
      for (int k = 0; k < 16; k++) word[k] = rsp.rdata[32*k+:32];
      if (rsp.err) fail("totals row refused");
      if (word[1] != 32'(tot_cqe_req))
        fail($sformatf("total requester CQEs %0d, expected %0d", word[1], tot_cqe_req));
      if (word[2] != 32'(tot_cqe_resp))
        fail($sformatf("total responder CQEs %0d, expected %0d", word[2], tot_cqe_resp));
      if (word[3] != 32'(tot_cqe_error))
        fail($sformatf("total error CQEs %0d, expected %0d", word[3], tot_cqe_error));
      if (word[5] != 32'(tot_db_dropped))
        fail($sformatf("total doorbells dropped %0d, expected %0d", word[5], tot_db_dropped));
      if (word[6] != 32'(tot_err_requests))
        fail($sformatf("total error requests %0d, expected %0d", word[6], tot_err_requests));
      if (word[7] != 32'(tot_cq_errors))
        fail($sformatf("total CQ errors %0d, expected %0d", word[7], tot_cq_errors));
      if (word[8] != 32'(write_error_events))
        fail($sformatf("total CQE write errors %0d, expected %0d", word[8], write_error_events));
      if (tot_flushed == 0 && !overflow_test && word[0] != 32'(tot_cqe_req))
        fail($sformatf("total WQEs fetched %0d, expected %0d", word[0], tot_cqe_req));
      if (word[9] != 32'(tot_flushed))
        fail($sformatf("total QPs flushed %0d, expected %0d", word[9], tot_flushed));
      if (!overflow_test && word[12] != 32'(MsgEntries))
        fail($sformatf("%0d message credits free at the end, expected %0d", word[12], MsgEntries));
      $display(
          "totals: fetched %0d req %0d resp %0d error %0d dropped %0d db dropped %0d errors %0d",
          word[0], word[1], word[2], word[3], word[4], word[5], word[6]);
    end
    begin
      automatic int fired = 0;
      foreach (u_mem.error_rules[k]) begin
        if (u_mem.error_rules[k].is_write && u_mem.error_rules[k].fired) fired++;
      end
      if (fired != write_error_events)
        fail($sformatf("%0d CQE write errors injected, %0d events", fired, write_error_events));
      if (write_errors_armed != 0 && fired == 0) fail("no CQE write error was injected");
    end
    if (!overflow_test && imm_seen != imm_expected)
      fail($sformatf(
           "%0d WriteIMM completions to the scheduler, expected %0d", imm_seen, imm_expected));
    for (int s = 0; s < slots; s++) begin
      if (state[s] != QpReadyState) continue;
      cfg_read(table_read(TblSqCtx, qp_id[s]), rsp);
      if (rsp.err || rsp.rdata[15:0] !== 16'(rung[s]) || rsp.rdata[31:16] !== 16'(rung[s]) ||
          rsp.rdata[47:32] !== 16'(cpl_idx[s]) || rsp.rdata[50] !== 1'b0 ||
          rsp.rdata[53] !== 1'b1 || rsp.rdata[64+:16] !== '0 || rsp.rdata[96+:16] !== '0)
        fail($sformatf("qp %0d: SQ context at the end %h", qp_id[s], rsp.rdata[255:0]));
      if (reborn[s]) continue;
      cfg_read(table_read(TblStats, qp_id[s]), rsp);
      if (rsp.err || rsp.rdata[63:32] != 32'(cqes_written[s]))
        fail($sformatf(
             "qp %0d: %0d CQEs counted, expected %0d", qp_id[s], rsp.rdata[63:32], cqes_written[s]
             ));
    end
  endtask

  // pipeline occupancy, measured in the second half of a performance run
  int link_ops[8];
  int cpl_ops[8];
  int sq_ops;
  int cq_jobs;
  bit measure;

  always @(posedge clk) begin
    if (measure) begin
      if (u_dut.u_list.u_link.start) link_ops[u_dut.u_list.u_link.start_op]++;
      if (u_dut.u_list.u_cpl.start) cpl_ops[u_dut.u_list.u_cpl.start_op]++;
      if (u_dut.u_sq.start) sq_ops++;
      if (u_dut.u_cq.start) cq_jobs++;
    end
  end

  // back-to-back operations on one QP or one CQ, seen inside the DUT
  int hz_link_step;
  int hz_placed_open;
  int hz_cq_pair;
  int hz_done_link;
  int hz_step_run;
  int hz_step_run3;
  int hz_start_walk;
  int hz_first_cq;
  int step_run;
  bit prev_link;
  bit prev_link_open;
  bit prev_done;
  bit prev_closed;
  bit prev_step;
  bit prev_placed;
  bit prev_cqe;
  int prev_link_qp;
  int prev_old_tail;
  int prev_done_qp;
  int prev_step_qp;
  int prev_placed_qp;
  int prev_cq;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_link = 0;
      step_run = 0;
      prev_done = 0;
      prev_step = 0;
      prev_placed = 0;
      prev_cqe = 0;
    end else begin
      automatic bit link = u_dut.u_list.u_link.fresh_link;
      automatic bit link_open = link && !u_dut.u_list.u_link.row.gate;
      automatic int link_qp = int'(u_dut.u_list.u_link.p1_qp_q);
      automatic bit done = u_dut.u_list.u_link.p1_valid_q && u_dut.u_list.u_link.p1_op_q == 2 &&
          u_dut.u_list.u_link.active;
      automatic int done_msg = int'(u_dut.u_list.u_link.p1_msg_q);
      automatic bit step = u_dut.u_list.u_cpl.step_ok;
      automatic int cpl_qp = int'(u_dut.u_list.u_cpl.p1_qp_q);
      automatic bit placed_move = u_dut.u_list.u_cpl.p1_valid_q && u_dut.u_list.u_cpl.p1_op_q == 3 &&
          u_dut.u_list.u_cpl.row_write;
      automatic bit cqe = u_dut.u_cq.c_written;
      automatic int cq = int'(u_dut.u_cq.c_cq_q);
      // a CQE job in stage B right behind the first context write of its CQ in stage C
      if (u_dut.u_cq.b_valid_q && u_dut.u_cq.b_read && u_dut.u_cq.c_valid_q &&
          u_dut.u_cq.c_op_q == 2 /* OpCfgWrite */ && u_dut.u_cq.c_cq_q == u_dut.u_cq.b_cq &&
          !u_dut.u_cq.cq_valid_q[u_dut.u_cq.b_cq])
        hz_first_cq++;
      // a flush or reset start offered to the completion side while a walk of its QP is due
      if (u_dut.u_list.u_cpl.hand_valid_i && u_dut.u_list.u_cpl.hand_i.kind != lug_work_pkg::HandDone &&
          u_dut.u_list.u_cpl.walk_due(u_dut.u_list.u_cpl.hand_i.qp))
        hz_start_walk++;
      // a link and a completion of one QP in the same or the next cycle
      if ((link && step && link_qp == cpl_qp) || (link && prev_step && link_qp == prev_step_qp) ||
          (step && prev_link && cpl_qp == prev_link_qp))
        hz_link_step++;
      // a placed-through move and a link into an empty list within a cycle
      if ((link_open && placed_move && link_qp == cpl_qp) ||
          (link_open && prev_placed && link_qp == prev_placed_qp) ||
          (placed_move && prev_link_open && cpl_qp == prev_link_qp))
        hz_placed_open++;
      // CQEs of one CQ in consecutive cycles
      if (cqe && prev_cqe && cq == prev_cq) hz_cq_pair++;
      // msg_done of the last message right before or after a link of its QP
      if ((link && prev_done && prev_closed && link_qp == prev_done_qp) ||
          (done && prev_link && link_qp == prev_link_qp && done_msg == prev_old_tail))
        hz_done_link++;
      // completions of one QP in consecutive cycles
      if (step && prev_step && cpl_qp == prev_step_qp) hz_step_run++;
      // three completions of one QP in three consecutive cycles
      step_run = !step ? 0 : (prev_step && cpl_qp == prev_step_qp) ? step_run + 1 : 1;
      if (step_run == 3) hz_step_run3++;
      prev_link = link;
      prev_link_open = link_open;
      prev_link_qp = link_qp;
      prev_old_tail = int'(u_dut.u_list.u_link.row.tail);
      prev_done = done;
      prev_closed = u_dut.u_list.u_link.closed;
      prev_done_qp = link_qp;
      prev_step = step;
      prev_step_qp = cpl_qp;
      prev_placed = placed_move;
      prev_placed_qp = cpl_qp;
      prev_cqe = cqe;
      prev_cq = cq;
    end
  end

  task automatic check_hazards();
    $display(
        "hazards: link/step %0d, placed/link into empty %0d, CQE pairs %0d, done/link %0d, step runs %0d, runs of three %0d",
        hz_link_step, hz_placed_open, hz_cq_pair, hz_done_link, hz_step_run, hz_step_run3);
    if (hazard_test && (hz_link_step < hazard_min || hz_placed_open < hazard_min ||
                        hz_cq_pair < hazard_min || hz_done_link < hazard_min ||
                        hz_step_run < hazard_min))
      fail($sformatf("a hazard was seen fewer than %0d times", hazard_min));
    $display("late placed-through PSNs %0d, starts held behind a walk %0d", late_sent,
             hz_start_walk);
    if (late_cq) begin
      $display("jobs right behind the first context write of their CQ %0d", hz_first_cq);
      if (hz_first_cq == 0) fail("no job read its CQ right behind the first context write");
    end
    if (hz_start_walk < late_min)
      fail($sformatf("%0d starts held behind a walk, fewer than %0d", hz_start_walk, late_min));
    if (hz_step_run3 < run_min)
      fail($sformatf("%0d runs of three completions, fewer than %0d", hz_step_run3, run_min));
  endtask

  task automatic run_traffic(longint cycles);
    longint stop;
    int start_count;
    traffic_on = 1;
    draining   = 0;
    if (flush_burst > 0) begin
      wait_cycles(int'(cycles / 4));
      burst_left = flush_burst;
      wait_cycles(int'(cycles / 2 - cycles / 4));
      if (burst_left != 0) fail($sformatf("%0d QPs of the flush burst were not ready", burst_left));
    end else begin
      wait_cycles(int'(cycles / 2));
    end
    start_count = tot_cqe_req;
    measure = perf_test;
    wait_cycles(int'(cycles - cycles / 2));
    measure = 0;
    if (perf_test) begin
      $display("perf: link side ops: link %0d done %0d", link_ops[1], link_ops[2]);
      $display("perf: completion side ops: done %0d placed %0d step %0d", cpl_ops[1], cpl_ops[3],
               cpl_ops[4]);
      $display("perf: SQ ops %0d, cq jobs %0d", sq_ops, cq_jobs);
    end
    if (perf_test && real'(tot_cqe_req - start_count) / real'(cycles - cycles / 2) <
        real'(perf_target_ppm) / 1.0e6)
      fail($sformatf("completion rate below the target of %0d per million cycles", perf_target_ppm
           ));
    if (perf_test)
      $display(
          "perf: %0d requester completions in %0d cycles, %.4f per cycle",
          tot_cqe_req - start_count,
          cycles - cycles / 2,
          real'(tot_cqe_req - start_count) / real'(cycles - cycles / 2)
      );
    draining = 1;
    stop = cycle + 200_000;
    while (!(overflow_test ? quiet_overflow() : quiet()) && cycle < stop) @(posedge clk);
    if (cycle >= stop) begin
      fail("traffic did not drain");
      $display(
          "queues: db %0d cqdb %0d mreq %0d mout %0d done %0d placed %0d resp %0d qpevt %0d cfg %0d/%0d",
          db_q.size(), cq_db_q.size(), mreq_q.size(), mout_q.size(), done_q.size(), placed_q.size(),
          resp_q.size(), qp_evt_q.size(), u_cfg.queued(), u_cfg.outstanding() - u_cfg.queued());
      for (int s = 0; s < slots; s++)
      $display(
          "qp %0d state %0d dbq %0d donep %0d posted %0d rung %0d commit %0d psn %0d placed %0d cpl %0d resp %0d gate %0d wait %0d",
          qp_id[s],
          state[s],
          db_in_queue[s],
          done_pending(
              s
          ),
          posted[s].size(),
          rung[s],
          commit_idx[s],
          next_psn[s],
          placed_psn[s],
          cpl_idx[s],
          resp_exp[s].size(),
          gate[s],
          wait_next[s]
      );
    end
    wait_cycles(200);
    traffic_on = 0;
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    traffic_on = 0;
    reset_model();
    wait_cycles(cycles);
  endtask

  initial begin
    cfg_rsp_t rsp;
    glb = '0;
    glb.qpn_base = 24'h000100;
    force_offer = 0;
    u_cfg.offer_ppm = 500_000;
    for (int s = 0; s < MaxSlots; s++) incarnation[s] = 0;
    if (slots > MaxSlots) slots = MaxSlots;
    if (race_test) slots = 1;
    if (overflow_test && slots < 4) slots = 4;
    if (hold_test) slots = 2;
    if (perf_test || hazard_test) begin
      ready_ppm = 1_000_000;
      evt_ready_ppm = 1_000_000;
      mem_ready_ppm = 1_000_000;
    end
    u_mem.cfg.read_latency = int'(plusarg_int("mem_latency",
                                              (race_test || hold_test || hazard_test) ? 2 : 30));
    u_mem.cfg.read_jitter = int'(plusarg_int("mem_jitter",
                                             (race_test || hold_test || hazard_test) ? 8 : 60));
    u_mem.cfg.write_latency = int'(plusarg_int("mem_write_latency", 10));
    u_mem.cfg.write_jitter = int'(plusarg_int("mem_write_jitter", 20));
    u_mem.cfg.interleave = 1;
    u_mem.cfg.backpressure(mem_ready_ppm);
    u_mem.rng.set_seed(rng.next());
    u_cfg.rng.set_seed(rng.next());

    // distinct QPs, the first and last index among them
    for (int s = 0; s < MaxSlots; s++) begin
      automatic int pick;
      if (s == 0) pick = NumQp - 1;
      else if (s == 1) pick = 0;
      else begin
        do pick = int'(rng.below(NumQp)); while (find_slot(pick) >= 0 || pick == 2);
      end
      qp_id[s]   = pick;
      imm_msn[s] = 0;
    end
    cq_id[0] = NumCq - 1;
    cq_id[1] = 0;
    cq_id[2] = 1;
    do cq_id[3] = int'(rng.below(NumCq)); while (cq_id[3] < 2 || cq_id[3] == NumCq - 1);

    reset_model();
    wait_cycles(5);
    @(negedge clk);
    rst_n <= 1'b1;
    configure();
    run_traffic(mid_reset ? traffic_cycles / 2 : traffic_cycles);

    if (mid_reset) begin
      // reset with traffic in flight, then a doorbell and a table read in the first cycle
      traffic_on = 1;
      draining   = 0;
      for (int s = 0; s < slots; s++) post(s, 2);
      wait_cycles(int'(rng.between(50, 400)));
      $display("reset in traffic at cycle %0d", cycle);
      reset_dut(4);
      force_offer = 1;
      db_q.push_back('{qp: QpW'(qp_id[1]), producer: 16'd3});
      cfg_push(table_read(TblStats, StatsTotals), 1);
      @(negedge clk);
      rst_n <= 1'b1;
      wait_cycles(3);
      force_offer = 0;
      wait_cycles(20);
      for (int s = 0; s < MaxSlots; s++) incarnation[s]++;
      configure();
      run_traffic(traffic_cycles / 2);
    end

    if (overflow_test) begin
      if (cq_error_events != 1) fail($sformatf("%0d CQ error events", cq_error_events));
      if (((cq_prod[0] - cq_cons[0]) & ((1 << cq_log2[0]) - 1)) != (1 << cq_log2[0]) - 1)
        fail("the overflowed CQ is not full");
    end
    if (errors_injected != 0) $display("%0d QP errors injected", errors_injected);
    if (early_reset_ppm > 0) begin
      $display("%0d resets right behind their error, %0d of them flushed", early_resets,
               early_flushed);
      if (early_flushed != early_resets)
        fail($sformatf("%0d QPs reset right behind their error were never flushed",
                       early_resets - early_flushed));
      if (early_resets < early_min)
        fail($sformatf("%0d resets right behind their error, fewer than %0d", early_resets,
                       early_min));
    end
    if (reuse_ppm > 0) begin
      $display("%0d context writes during the reset's flush, %0d answered, longest wait for ready %0d cycles",
               reuse_writes, reuse_answered, qpc_wait_longest);
      if (reuse_answered < reuse_min)
        fail($sformatf("%0d context writes during the reset's flush answered, fewer than %0d",
                       reuse_answered, reuse_min));
    end
    $display("longest wait of placed_evt for ready: %0d cycles", placed_wait_longest);
    if (cqe_hold != 0) begin
      $display("CQE hold: %0d cycles with a write waiting, %0d transfers taken inside", cqe_hold_waiting,
               cqe_hold_writes);
      if (cqe_hold_writes != 0) fail("a CQE write transfer was taken inside the hold");
      if (cqe_hold_waiting < cqe_hold / 2) fail("CQE writes did not wait through the hold");
    end
    check_hazards();
    final_checks();
    $display("%s", u_mem.report());
    finish_test();
  end

  // CQE write hold: no write may be taken inside it, and the run must drain after it
  always @(posedge clk) begin
    if (cqe_hold != 0) begin
      if (cycle == 2000) begin
        u_mem.cfg.aw_ready_ppm = 0;
        u_mem.cfg.w_ready_ppm = 0;
      end else if (cycle == 2000 + cqe_hold) begin
        u_mem.cfg.aw_ready_ppm = mem_ready_ppm;
        u_mem.cfg.w_ready_ppm = mem_ready_ppm;
        $display("cycle %0d: CQE writes released", cycle);
      end
      // an address taken just before the hold leaves its data waiting instead
      if (cycle > 2002 && cycle < 2000 + cqe_hold) begin
        if ((awvalid && awready) || (wvalid && wready)) cqe_hold_writes++;
        if (awvalid || wvalid) cqe_hold_waiting++;
      end
    end
  end

  // overflow: stop consuming the small CQ once traffic runs
  always @(posedge clk) begin
    if (overflow_test && traffic_on && cycle > 3000) cq_consume[0] = 1'b0;
  end

endmodule
