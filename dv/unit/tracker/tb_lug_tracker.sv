module tb_lug_tracker;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
  import lug_tb_pkg::*;

  localparam int MaxQps = 32;
  localparam int PsnMask = 24'hFFFFFF;

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TsW-1:0] now;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  assign now = TsW'(cycle);

  // test knobs
  string test_name;
  int qps;
  int budget;
  int drop_ppm;
  int trim_ppm;
  int nopath_ppm;
  int dup_ppm;
  int stale_ppm;
  int bp_ppm;
  int delay_min;
  int delay_max;
  int pkt_timer;
  int pkt_timeout;
  int pkt_timeout_b;
  int ack_timeout;
  int tick_cycles;
  int retry_limit;
  int rnr_limit;
  int rnr_rounds;
  int mpr_max;
  int shrink_at;
  int reset_at;
  int dead_qp;
  int lose_final;
  int run_limit;
  int expect_race;
  int wrap_at;
  int drop_a;
  int drop_b;
  int reach_slack;
  int expect_parallel;
  int check_bound;
  int rd_check;
  int sack_step;
  int placed_stall_at;
  int placed_stall_len;
  int credit_full_cycles;
  // inputs taken and waits while the placed-through output is held
  int stall_cmds;
  int stall_hdrs;
  int stall_cmd_wait;
  int stall_hdr_wait;
  int stall_cmd_wait_max;
  int stall_hdr_wait_max;
  int dirty_max;
  bit hold_tags = 1'b0;
  bit hold_placed = 1'b0;
  bit hold_cmds = 1'b0;
  // QP state events in order, with the count of those taken
  qp_state_evt_t evt_q[$];
  int evts_pushed = 0;
  int evts_taken = 0;
  // edge events and flushes per QP since reset
  int edges_seen[MaxQps];
  int flushes_seen[MaxQps];
  bit stale_reply = 1'b0;
  // the scheduler model declines every offer of these QPs
  bit decline_on[MaxQps];
  int declines;
  int decline_run;
  int other_pending;
  longint other_last;
  longint other_gap_max;
  int gate_closed_qp;
  gate_evt_t gate_q[$];
  typedef struct {
    longint at;
    int qp;
    int psn;
    int attempt;
    bit taken;
  } offer_t;
  offer_t offer_log[$];
  int stale_seq = 0;
  int sacks_taken = 0;
  bit responder_off = 1'b0;
  lug_tb_rng rng;

  // DUT
  glb_cfg_t glb;
  logic cfg_req_valid;
  logic cfg_req_ready;
  cfg_req_t cfg_req;
  logic cfg_rsp_valid;
  cfg_rsp_t cfg_rsp;
  logic qp_evt_valid;
  logic qp_evt_ready;
  qp_state_evt_t qp_evt;
  logic cmd_valid;
  logic cmd_ready;
  tx_cmd_t cmd;
  logic hdr_valid;
  logic hdr_ready;
  rx_hdr_t hdr;
  logic retx_valid;
  logic retx_ready;
  logic retx_take_ready;
  logic retx_decline;
  logic gate_valid;
  logic gate_ready;
  gate_evt_t gate_evt;
  retx_t retx;
  logic edge_valid;
  logic edge_ready;
  edge_evt_t edge_evt;
  logic release_valid;
  logic release_ready;
  release_req_t release_req;
  logic [1:0] ift_ret;
  logic [1:0] blk_ret;
  logic ift_rd_en;
  logic [IftW-1:0] ift_rd_idx;
  ift_state_t ift_rd;
  logic tag_valid;
  line_tag_t tag;
  logic [IftW-1:0] ift_rd_idx_q;
  logic ctrl_valid;
  logic ctrl_ready;
  ctrl_req_t ctrl;
  logic placed_valid;
  logic placed_ready;
  placed_evt_t placed;
  logic ack_valid;
  logic ack_ready;
  ack_evt_t ack;
  logic path_valid;
  logic path_ready;
  path_evt_t path_evt;
  logic err_valid;
  logic err_ready;
  err_req_t err;

  lug_tracker #(
      .RtxHold(1'b1)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .now_i             (now),
      .glb_i             (glb),
      .cfg_req_valid_i   (cfg_req_valid),
      .cfg_req_ready_o   (cfg_req_ready),
      .cfg_req_i         (cfg_req),
      .cfg_rsp_valid_o   (cfg_rsp_valid),
      .cfg_rsp_o         (cfg_rsp),
      .qp_evt_valid_i    (qp_evt_valid),
      .qp_evt_ready_o    (qp_evt_ready),
      .qp_evt_i          (qp_evt),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .hdr_valid_i       (hdr_valid),
      .hdr_ready_o       (hdr_ready),
      .hdr_i             (hdr),
      .retx_valid_o      (retx_valid),
      .retx_ready_i      (retx_take_ready),
      .retx_decline_i    (retx_decline),
      .path_gate_valid_i (gate_valid),
      .path_gate_ready_o (gate_ready),
      .path_gate_i       (gate_evt),
      .retx_o            (retx),
      .ift_rd_en_i       (ift_rd_en),
      .ift_rd_idx_i      (ift_rd_idx),
      .ift_rd_o          (ift_rd),
      .tag_valid_i       (tag_valid),
      .tag_i             (tag),
      .edge_evt_valid_o  (edge_valid),
      .edge_evt_ready_i  (edge_ready),
      .edge_evt_o        (edge_evt),
      .release_valid_o   (release_valid),
      .release_ready_i   (release_ready),
      .release_o         (release_req),
      .ift_ret_o         (ift_ret),
      .blk_ret_o         (blk_ret),
      .ctrl_valid_o      (ctrl_valid),
      .ctrl_ready_i      (ctrl_ready),
      .ctrl_o            (ctrl),
      .placed_evt_valid_o(placed_valid),
      .placed_evt_ready_i(placed_ready),
      .placed_evt_o      (placed),
      .ack_evt_valid_o   (ack_valid),
      .ack_evt_ready_i   (ack_ready),
      .ack_evt_o         (ack),
      .path_evt_valid_o  (path_valid),
      .path_evt_ready_i  (path_ready),
      .path_evt_o        (path_evt),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .err_o             (err)
  );

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk));

  // serial PSN helpers on ints
  function automatic int step(int psn, int n);
    return (psn + n) & PsnMask;
  endfunction

  function automatic bit psn_before(int a, int b);
    return psn_lt(PsnW'(a), PsnW'(b));
  endfunction

  // requester side: the scheduler's view of each QP
  int s_next[MaxQps];
  int s_edge[MaxQps];
  int s_left[MaxQps];
  bit s_holds[MaxQps];
  bit s_closed[MaxQps];
  bit s_ready[MaxQps];
  err_code_e s_code[MaxQps];
  int s_flushes[MaxQps];
  int s_placed[MaxQps];
  longint s_bytes[MaxQps];
  longint s_acked[MaxQps];
  int s_commits[MaxQps];
  int s_path[MaxQps][int];
  int fixed_paths;
  ack_evt_t ack_log[$];
  int ift_credit;
  int blk_credit;
  tx_cmd_t cmd_q[$];
  retx_t rtx_q[$];
  longint rtx_due[$];
  int retx_log_qp[$];
  int retx_log_psn[$];

  // responder side
  bit r_rx[MaxQps][int];
  longint r_rx_at[MaxQps][int];
  bit r_trimmed[MaxQps][int];
  longint s_sent_at[MaxQps][int];
  int r_cum[MaxQps];
  int r_placed[MaxQps];
  int r_seq[MaxQps];
  int r_mpr[MaxQps];
  bit r_dirty[MaxQps];
  int r_unreported[MaxQps];
  longint r_first_change[MaxQps];
  longint r_last_sack[MaxQps];
  rx_hdr_t r_saved[MaxQps][$];
  bit r_unrep[MaxQps][int];
  int r_rot[MaxQps];
  int r_high[MaxQps];
  longint reported_at[MaxQps][int];
  int s_len[MaxQps][int];
  longint bound_from[MaxQps];
  int s_imm[MaxQps];
  bit offered_a;
  bit offered_b;
  int taken_cum[MaxQps];

  typedef struct {
    longint due;
    int qp;
    int psn;
    int attempt;
  } pkt_t;

  pkt_t data_q[$];
  rx_hdr_t ack_q[$];
  longint ack_due[$];
  rx_hdr_t inject_q[$];

  // framer model: a retransmit's packet is finished in commit order
  typedef struct {
    longint due;
    int qp;
  } tag_ev_t;

  tag_ev_t tag_q[$];
  int rtx_open[MaxQps];
  longint last_tag_due;
  int tags_sent;
  int placed_held_seen;

  // in-flight state read port model
  bit m_live[IftEntries];
  logic [IftGenW-1:0] m_gen[IftEntries];
  logic [PsnW-1:0] m_psn[IftEntries];
  bit rd_pending;
  ift_state_t rd_expect;
  int rd_checks;
  int rd_same_cycle;
  int rd_prev_cycle;
  int last_event_ift;

  // observations
  bit verbose;
  bit hold_retx = 1'b0;
  int probes;
  int timeouts_seen;
  int trims_seen;
  int errors_seen;
  longint nack_taken_cycle;
  longint nack_latency;
  bit measure_nack;

  // resource NACK backoff of QP 0, from the header port to the offer
  bit rnr_check = 1'b0;
  longint rnr_taken[int];
  longint rnr_offer_at[$];
  int rnr_offers;
  longint rnr_late_max;

  // first offers of QP 1 against the commits of their PSNs
  bit reuse_check = 1'b0;
  longint reuse_commit_at[int];
  int reuse_offers;

  // last SACK, data commit and probe of QP 0 taken by the ports
  longint sack_at = -1;
  longint data_at = -1;
  longint probe_at = -1;

  // ACK expiries that race a SACK of QP 0 making progress
  bit race_on = 1'b0;
  longint race_take[$];
  longint race_last_take;
  longint race_last_issue;
  longint race_issued_take;
  int race_late;
  int race_checked;
  longint race_worst;

  // offer searches that meet an error raised for their QP
  bit search_watch = 1'b0;
  bit err_seen[MaxQps];
  int search_err_qp;
  int search_err_blk;
  int search_err_psn;

  // NACKs taken by the unit, by reason (trimmed, resource, access, remote error)
  int nacks_qp[MaxQps][4];
  int nacks_unit[4];

  // the scheduler's and responder's view of one QP
  task automatic model_reset_qp(int q);
    s_next[q] = 0;
    s_edge[q] = 0;
    s_left[q] = 0;
    s_holds[q] = 0;
    s_closed[q] = 0;
    s_ready[q] = 0;
    s_code[q] = ErrNone;
    s_flushes[q] = 0;
    s_placed[q] = 0;
    s_bytes[q] = 0;
    s_acked[q] = 0;
    s_commits[q] = 0;
    r_rx[q].delete();
    r_rx_at[q].delete();
    r_trimmed[q].delete();
    s_sent_at[q].delete();
    r_cum[q] = 0;
    r_placed[q] = 0;
    r_seq[q] = 0;
    r_mpr[q] = mpr_max;
    r_dirty[q] = 0;
    r_unreported[q] = 0;
    r_first_change[q] = 0;
    r_last_sack[q] = 0;
    r_saved[q].delete();
    r_unrep[q].delete();
    r_rot[q] = 0;
    r_high[q] = 0;
    reported_at[q].delete();
    s_len[q].delete();
    s_path[q].delete();
    bound_from[q] = -1;
    s_imm[q] = 0;
    taken_cum[q] = 0;
  endtask

  // model resets with the DUT
  task automatic model_reset();
    for (int q = 0; q < MaxQps; q++) model_reset_qp(q);
    nacks_qp   = '{default: 0};
    nacks_unit = '{default: 0};
    offered_a = 1'b0;
    offered_b = 1'b0;
    ift_credit = IftEntries;
    blk_credit = NumBlocks;
    cmd_q.delete();
    rtx_q.delete();
    rtx_due.delete();
    data_q.delete();
    ack_q.delete();
    ack_due.delete();
    inject_q.delete();
    tag_q.delete();
    rtx_open = '{default: 0};
    last_tag_due = 0;
    m_live = '{default: 0};
    rd_pending = 1'b0;
    last_event_ift = 0;
  endtask

  // Back door into the QP table's register-file tiles, for starting a QP near
  // the end of the PSN space. The row is built from the values a QP holds
  // after it becomes ready.
  localparam int RowBits = $bits(qp_row_t);
  localparam int TileCols = (RowBits + 63) / 64;
  localparam int TileRows = (NumQp + 127) / 128;

  logic [TileCols*64-1:0] door_row;
  int door_qp;
  event door_write;

  for (genvar r = 0; r < TileRows; r++) begin : g_door_row
    for (genvar c = 0; c < TileCols; c++) begin : g_door_col
      always @(door_write) begin
        if (door_qp / 128 == r) begin
          dut.u_engine.u_rows.u_ram.g_macro.g_row[r].g_col[c].u_tile.g_128x64.u_macro.mem[door_qp % 128]
              = door_row[c*64+:64];
        end
      end
    end
  end

  task automatic start_near_wrap(int q, int psn);
    qp_row_t row;
    row = '0;
    row.pkt_timer_en = 1'(pkt_timer);
    row.pkt_timeout = 16'(pkt_timeout);
    row.ack_timeout = 16'(ack_timeout);
    row.retry_limit = 4'(retry_limit);
    row.rnr_limit = 8'(rnr_limit);
    row.mpr_max = 5'(mpr_max);
    row.imm_ring_log2 = 4'd6;
    row.mpr = clamp_mpr(8'(mpr_max));
    row.imm_limit = 16'd64;
    row.ack_interval = 16'(ack_timeout);
    row.next_psn = PsnW'(psn);
    row.cum_ack = PsnW'(psn);
    row.placed = PsnW'(psn);
    row.edge_psn = psn_edge(PsnW'(psn), PsnW'(psn), row.mpr);
    door_row = (TileCols * 64)'(row);
    door_qp = q;
    ->door_write;
    #1;
    s_next[q] = psn;
    s_placed[q] = psn;
    s_edge[q] = int'(row.edge_psn);
    r_cum[q] = psn;
    r_placed[q] = psn;
    r_rot[q] = psn & ~63;
    r_high[q] = psn;
    taken_cum[q] = psn;
  endtask

  // headers from the responder
  function automatic int block_of(int psn);
    return psn & (PsnMask & ~63);
  endfunction

  // The bitmask covers the lowest block holding unreported arrivals at or above
  // the cumulative ack's block, else the next block of the run in rotation.
  function automatic int sack_base(int q);
    int cum_block;
    int best;
    int best_dist;
    int last_block;
    bit blocks[int];
    cum_block = block_of(r_cum[q]);
    best = -1;
    best_dist = 1 << 24;
    blocks = r_unrep[q];
    foreach (blocks[b]) begin
      int gap = (b - cum_block) & PsnMask;
      if (gap < (1 << 23) && gap < best_dist) begin
        best = b;
        best_dist = gap;
      end
    end
    if (best >= 0) begin
      r_unrep[q].delete(best);
      r_rot[q] = best;
      return best;
    end
    last_block = psn_before(r_high[q], r_cum[q]) ? cum_block : block_of(r_high[q]);
    if (psn_before(r_rot[q], cum_block) || r_rot[q] == last_block) r_rot[q] = cum_block;
    else r_rot[q] = step(r_rot[q], 64);
    return r_rot[q];
  endfunction

  function automatic rx_hdr_t make_sack_at(int q, int cum, int placed, int base, logic [63:0] bitmap,
                                           int seq, int mpr, int imm);
    rx_hdr_t h;
    seth_t seth;
    cc_state_t cc;
    h = '0;
    h.qp_valid = 1'b1;
    h.qp = QpW'(q);
    h.opcode = OpSack;
    seth = '0;
    seth.cum_ack = PsnW'(cum);
    seth.mpr_blocks = 8'(mpr);
    seth.placed_psn = PsnW'(placed);
    seth.bitmap_base = PsnW'(base);
    seth.bitmap = bitmap;
    seth.imm_limit = 16'(imm);
    seth.sack_seq = 16'(seq);
    cc = '0;
    cc.pkt_count = 16'd1;
    cc.ts = now - 32'd40;
    cc.service_time = 32'd8;
    h.ext = {seth, cc};
    return h;
  endfunction

  function automatic rx_hdr_t make_sack(int q);
    int base;
    logic [63:0] bitmap;
    base = sack_base(q);
    for (int i = 0; i < 64; i++) begin
      int p = step(base, i);
      bitmap[i] = psn_before(p, r_cum[q]) || (r_rx[q].exists(p) && r_rx[q][p]);
    end
    r_seq[q]++;
    return make_sack_at(q, r_cum[q], r_placed[q], base, bitmap, r_seq[q] - 1, r_mpr[q], 64);
  endfunction

  function automatic rx_hdr_t make_nack(int q, int psn, nack_reason_e reason, int attempt);
    rx_hdr_t h;
    neth_t   neth;
    h = '0;
    h.qp_valid = 1'b1;
    h.qp = QpW'(q);
    h.opcode = OpNack;
    neth = '0;
    neth.psn = PsnW'(psn);
    neth.reason = reason;
    neth.attempt = AttemptW'(attempt);
    h.ext = {neth, (ExtHdrW - $bits(neth_t))'(0)};
    return h;
  endfunction

  function automatic rx_hdr_t with_ecn(rx_hdr_t h, int ecn, int pkts);
    cc_state_t cc;
    cc = cc_state_t'(h.ext[ExtHdrW-$bits(seth_t)-1-:$bits(cc_state_t)]);
    cc.ecn_count = 16'(ecn);
    cc.pkt_count = 16'(pkts);
    h.ext[ExtHdrW-$bits(seth_t)-1-:$bits(cc_state_t)] = cc;
    return h;
  endfunction

  function automatic rx_hdr_t with_refl(rx_hdr_t h, bit marked, int path);
    cc_state_t cc;
    cc = cc_state_t'(h.ext[ExtHdrW-$bits(seth_t)-1-:$bits(cc_state_t)]);
    cc.ev_marked = marked;
    cc.path = PathW'(path);
    h.ext[ExtHdrW-$bits(seth_t)-1-:$bits(cc_state_t)] = cc;
    return h;
  endfunction

  function automatic rx_hdr_t with_reflection(rx_hdr_t h, int pkts, logic [TsW-1:0] ts,
                                              logic [TsW-1:0] service_time);
    cc_state_t cc;
    cc = cc_state_t'(h.ext[ExtHdrW-$bits(seth_t)-1-:$bits(cc_state_t)]);
    cc.pkt_count = 16'(pkts);
    cc.ts = ts;
    cc.service_time = service_time;
    h.ext[ExtHdrW-$bits(seth_t)-1-:$bits(cc_state_t)] = cc;
    return h;
  endfunction

  // The one acknowledgment since the log was cleared must carry the bytes of the given PSNs,
  // and an RTT sample and reflected path exactly when sample is set, the RTT within bounds.
  task automatic check_ack_sample(int q, int psns[$], bit sample, int rtt_min, int rtt_max,
                                  string what);
    longint bytes;
    bytes = 0;
    foreach (psns[i]) bytes += longint'(s_len[q][psns[i]]);
    if (ack_log.size() != 1) begin
      fail($sformatf("%s: %0d acknowledgments for one SACK", what, ack_log.size()));
    end else begin
      $display("%s: %0d bytes, RTT valid %0d RTT %0d, reflected %0d", what,
               ack_log[0].acked_bytes, ack_log[0].rtt_valid, ack_log[0].rtt,
               ack_log[0].refl_valid);
      if (longint'(ack_log[0].acked_bytes) != bytes) begin
        fail($sformatf("%s: %0d bytes acknowledged, %0d expected", what, ack_log[0].acked_bytes,
                       bytes));
      end
      if (ack_log[0].rtt_valid != sample) fail($sformatf("%s: RTT valid %0d", what, ack_log[0].rtt_valid));
      if (ack_log[0].refl_valid != sample) begin
        fail($sformatf("%s: reflected path valid %0d", what, ack_log[0].refl_valid));
      end
      if (sample && (int'(ack_log[0].rtt) < rtt_min || int'(ack_log[0].rtt) > rtt_max)) begin
        fail($sformatf("%s: RTT %0d outside %0d to %0d", what, ack_log[0].rtt, rtt_min, rtt_max));
      end
    end
    ack_log.delete();
  endtask

  // counters of packets acknowledged by SACKs: one QP's row and the unit row
  task automatic read_acked(int q, output int qp_acked, output int unit_acked);
    cfg_rsp_t rsp;
    unit_stats_t unit;
    cfg_read(TblStats, q, rsp);
    if (rsp.err) fail($sformatf("statistics row of qp %0d answered with an error", q));
    qp_acked = int'(rsp.rdata[31:0]);
    cfg_read(TblStats, int'(StatsUnitRow), rsp);
    if (rsp.err) fail("unit statistics row answered with an error");
    unit = unit_stats_t'(rsp.rdata[$bits(unit_stats_t)-1:0]);
    unit_acked = int'(unit.acked);
  endtask

  // The one acknowledgment since the log was cleared must hold the bytes of the given
  // PSNs, the SACK's ECN count, and its reflected path when refl is set, and no path bitmask.
  task automatic check_ack_refl(int q, int psns[$], int ecn, bit refl, bit marked, int path);
    longint bytes;
    bytes = 0;
    foreach (psns[i]) bytes += longint'(s_len[q][psns[i]]);
    if (ack_log.size() != 1) fail($sformatf("%0d acknowledgments for one SACK", ack_log.size()));
    foreach (ack_log[i]) begin
      if (int'(ack_log[i].qp) != q) fail($sformatf("acknowledgment for qp %0d", ack_log[i].qp));
      bytes -= longint'(ack_log[i].acked_bytes);
      if (int'(ack_log[i].ecn_count) != ecn) fail("acknowledgment lost the SACK's ECN count");
      if (ack_log[i].refl_valid != refl) fail($sformatf("reflected path valid %0d", ack_log[i].refl_valid));
      if (refl && (ack_log[i].refl_marked != marked || int'(ack_log[i].refl_path) != path)) begin
        fail($sformatf("reflected path %0d marked %0d, expected %0d %0d", ack_log[i].refl_path,
                       ack_log[i].refl_marked, path, marked));
      end
      $display("acknowledgment: %0d bytes, ECN %0d, reflected %0d path %0d marked %0d",
               ack_log[i].acked_bytes, ack_log[i].ecn_count, ack_log[i].refl_valid,
               ack_log[i].refl_path, ack_log[i].refl_marked);
    end
    if (bytes != 0) fail($sformatf("acknowledged bytes differ by %0d", bytes));
    ack_log.delete();
  endtask

  task automatic send_ack(rx_hdr_t h, int extra);
    ack_q.push_back(h);
    ack_due.push_back(cycle + longint'(rng.between(delay_min, delay_max + extra)));
  endtask

  task automatic responder_sack(int q, bit forced);
    rx_hdr_t h;
    if (dead_qp == q) return;
    if (r_placed[q] != r_cum[q] && (forced || rng.chance(500_000))) begin
      r_placed[q] = r_cum[q];
    end
    h = make_sack(q);
    r_dirty[q] = r_placed[q] != r_cum[q] || r_unrep[q].size() != 0;
    r_unreported[q] = 0;
    r_first_change[q] = r_unrep[q].size() != 0 ? cycle - 90 : cycle;
    r_last_sack[q] = cycle;
    if (lose_final && !forced && r_placed[q] == budget) begin
      return;
    end
    send_ack(h, 0);
    if (rng.chance(dup_ppm)) send_ack(h, 20);
    if (r_saved[q].size() > 0 && rng.chance(stale_ppm)) begin
      send_ack(r_saved[q][rng.below(r_saved[q].size())], 100);
    end
    r_saved[q].push_back(h);
    if (r_saved[q].size() > 8) void'(r_saved[q].pop_front());
  endtask

  // configuration
  task automatic cfg_write_qp(int q);
    qpc_t qpc;
    cfg_req_t req;
    qpc = '0;
    qpc.pkt_timer_en = 1'(pkt_timer);
    qpc.pkt_timeout = 16'(q == 0 ? pkt_timeout : pkt_timeout_b);
    qpc.ack_timeout = 16'(ack_timeout);
    qpc.retry_limit = 4'(retry_limit);
    qpc.resource_retry_limit = 8'(rnr_limit);
    qpc.mpr_max_blocks = 5'(mpr_max);
    qpc.imm_ring_log2 = 4'd6;
    req.unit = UnitAll;
    req.write = 1'b1;
    req.table_id = TblQpc;
    req.index = CfgIndexW'(q);
    req.wdata = CfgRowW'(qpc);
    @(posedge clk);
    cfg_req <= req;
    cfg_req_valid <= 1'b1;
    do @(negedge clk); while (!cfg_req_ready);
    @(posedge clk);
    cfg_req_valid <= 1'b0;
    do @(negedge clk); while (!cfg_rsp_valid);
    if (cfg_rsp.err) fail($sformatf("qp %0d context write answered with an error", q));
  endtask

  task automatic cfg_read(logic [CfgTableW-1:0] table_id, int index, output cfg_rsp_t rsp);
    cfg_req_t req;
    req.unit = UnitTracker;
    req.write = 1'b0;
    req.table_id = table_id;
    req.index = CfgIndexW'(index);
    req.wdata = '0;
    @(posedge clk);
    cfg_req <= req;
    cfg_req_valid <= 1'b1;
    do @(negedge clk); while (!cfg_req_ready);
    @(posedge clk);
    cfg_req_valid <= 1'b0;
    do @(negedge clk); while (!cfg_rsp_valid);
    rsp = cfg_rsp;
  endtask

  function automatic void push_qp_state(int q, qp_state_e state, err_code_e code);
    qp_state_evt_t evt;
    evt = '0;
    evt.qp = QpW'(q);
    evt.state = state;
    evt.code = code;
    evt_q.push_back(evt);
    evts_pushed++;
  endfunction

  task automatic send_qp_state(int q, qp_state_e state);
    int target;
    push_qp_state(q, state, ErrNone);
    target = evts_pushed;
    while (evts_taken < target) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      qp_evt_valid <= 1'b0;
    end else begin
      if (qp_evt_valid && qp_evt_ready) begin
        qp_evt_valid <= 1'b0;
        evts_taken++;
      end
      if ((!qp_evt_valid || qp_evt_ready) && evt_q.size() > 0) begin
        qp_evt <= evt_q.pop_front();
        qp_evt_valid <= 1'b1;
      end
    end
  end

  // the controller's error event, then the scheduler's marker
  function automatic void close_qp(int q, err_code_e code, bit raised);
    tx_cmd_t c;
    s_closed[q] = 1'b1;
    s_code[q] = code;
    push_qp_state(q, QpError, code);
    c = '0;
    c.kind = CmdErr;
    c.qp = QpW'(q);
    c.imm_msn = raised ? '0 : ImmMsnW'(code);
    cmd_q.push_back(c);
  endfunction

  task automatic qp_ready(int q);
    send_qp_state(q, QpReady);
    s_ready[q]  = 1'b1;
    s_edge[q]   = 0;
    s_left[q]   = budget;
    nacks_qp[q] = '{default: 0};
  endtask

  task automatic qp_reset(int q);
    send_qp_state(q, QpReset);
    s_ready[q] = 1'b0;
  endtask

  // commands from the scheduler model
  function automatic tx_cmd_t new_data(int q);
    tx_cmd_t c;
    c = '0;
    c.kind = CmdData;
    c.qp = QpW'(q);
    c.psn = PsnW'(s_next[q]);
    c.last_psn = PsnW'(s_next[q]);
    c.first = 1'b1;
    c.last = 1'b1;
    c.msg = MsgW'(s_next[q]);
    c.len = PktLenW'(rng.between(64, 4096));
    c.attempt = '0;
    c.new_block = (s_next[q] % 64 == 0) || !s_holds[q];
    c.line = LineW'(rng.below(1 << LineW));
    c.ts = now;
    c.no_path = rng.chance(nopath_ppm);
    c.path = fixed_paths ? PathW'(s_next[q] * 3) : PathW'(rng.below(64));
    c.ev = EvW'(rng.below(65536));
    c.plane = PlaneIdxW'(rng.below(NumPlanes));
    return c;
  endfunction

  task automatic send_data(int q, int psn, int attempt);
    pkt_t p;
    p.due = cycle + longint'(rng.between(delay_min, delay_max));
    p.qp = q;
    p.psn = psn;
    p.attempt = attempt;
    data_q.push_back(p);
    s_sent_at[q][psn] = cycle;
  endtask

  // one scheduler decision per cycle
  task automatic scheduler_step();
    int q;
    if (cmd_q.size() >= 4) return;
    if (rtx_q.size() > 0 && rtx_due[0] <= cycle) begin
      retx_t   r;
      tx_cmd_t c;
      r = rtx_q.pop_front();
      void'(rtx_due.pop_front());
      q = int'(r.qp);
      if (s_closed[q] || !s_ready[q]) return;
      c = '0;
      c.kind = CmdRtx;
      c.qp = r.qp;
      c.psn = r.psn;
      c.ift = r.ift;
      c.gen = r.gen;
      c.attempt = r.attempt;
      c.len = r.len;
      c.ts = now;
      c.no_path = rng.chance(nopath_ppm);
      c.path = PathW'(r.orig_path + 1'b1);
      c.plane = PlaneIdxW'(rng.below(NumPlanes));
      c.line = r.line;
      c.lap = r.lap;
      cmd_q.push_back(c);
      if (!c.no_path) send_data(q, int'(r.psn), int'(r.attempt));
      return;
    end
    q = rng.below(qps);
    if (!s_ready[q] || s_closed[q] || s_left[q] == 0 || !psn_before(s_next[q], s_edge[q])) return;
    if (rng.chance(300_000)) return;
    begin
      tx_cmd_t c;
      c = new_data(q);
      if (ift_credit == 0 || (c.new_block && blk_credit == 0)) return;
      ift_credit--;
      if (c.new_block) blk_credit--;
      s_holds[q] = 1'b1;
      s_bytes[q] += longint'(c.len);
      s_commits[q]++;
      s_len[q][s_next[q]] = int'(c.len);
      if (bound_from[q] < 0) bound_from[q] = cycle;
      cmd_q.push_back(c);
      if (!c.no_path) send_data(q, s_next[q], 0);
      s_next[q] = step(s_next[q], 1);
      s_left[q]--;
    end
  endtask

  // the responder receives data and answers
  task automatic responder_step();
    for (int i = 0; i < data_q.size(); i++) begin
      if (data_q[i].due <= cycle) begin
        pkt_t p;
        p = data_q[i];
        data_q.delete(i);
        i--;
        if (dead_qp == p.qp || responder_off || rng.chance(drop_ppm)) continue;
        if (p.qp == 0 && p.attempt == 0 && (p.psn == drop_a || p.psn == drop_b)) continue;
        r_trimmed[p.qp][p.psn] = 1'b0;
        if (rng.chance(trim_ppm)) begin
          r_trimmed[p.qp][p.psn] = 1'b1;
          send_ack(make_nack(p.qp, p.psn, NackTrimmed, p.attempt), 0);
          continue;
        end
        if (!r_rx_at[p.qp].exists(p.psn)) r_rx_at[p.qp][p.psn] = cycle;
        r_rx[p.qp][p.psn] = 1'b1;
        if (!psn_before(p.psn, r_cum[p.qp])) r_unrep[p.qp][block_of(p.psn)] = 1'b1;
        if (psn_before(r_high[p.qp], p.psn)) r_high[p.qp] = p.psn;
        while (r_rx[p.qp].exists(
            r_cum[p.qp]
        ) && r_rx[p.qp][r_cum[p.qp]]) begin
          r_rx[p.qp].delete(r_cum[p.qp]);
          r_cum[p.qp] = step(r_cum[p.qp], 1);
        end
        begin
          bit blocks[int];
          blocks = r_unrep[p.qp];
          foreach (blocks[b]) begin
            if (psn_before(b, block_of(r_cum[p.qp]))) r_unrep[p.qp].delete(b);
          end
        end
        if (!r_dirty[p.qp]) r_first_change[p.qp] = cycle;
        r_dirty[p.qp] = 1'b1;
        r_unreported[p.qp]++;
      end
    end
    // coalescing: a SACK per 16 arrivals or 100 cycles after the first change
    for (int q = 0; q < qps; q++) begin
      if (responder_off) break;
      if (r_dirty[q] && (r_unreported[q] >= 16 || cycle - r_first_change[q] > 100)) begin
        responder_sack(q, 1'b0);
      end
    end
    if (shrink_at > 0 && cycle == shrink_at) begin
      for (int q = 0; q < qps; q++) begin
        r_mpr[q]   = 1;
        r_dirty[q] = 1'b1;
      end
    end
  endtask

  // A PSN that a SACK taken by the unit reported as received must not be
  // offered again once the unit has had time to apply that SACK.
  task automatic check_reported(int q, int psn);
    if (!reported_at[q].exists(psn)) return;
    if (cycle - reported_at[q][psn] > longint'(reach_slack)) begin
      fail($sformatf(
           "qp %0d retransmit of psn %0d, reported received %0d cycles before",
           q,
           psn,
           cycle - reported_at[q][psn]
           ));
    end
  endtask

  task automatic note_sack(rx_hdr_t h);
    seth_t seth;
    int q;
    q = int'(h.qp);
    seth = seth_t'(h.ext[ExtHdrW-1-:$bits(seth_t)]);
    // a SACK past the next PSN is dropped whole
    if (psn_before(s_next[q], int'(seth.cum_ack)) || psn_before(s_next[q], int'(seth.placed_psn)))
      return;
    while (psn_before(taken_cum[q], int'(seth.cum_ack))) begin
      if (!reported_at[q].exists(taken_cum[q])) reported_at[q][taken_cum[q]] = cycle;
      taken_cum[q] = step(taken_cum[q], 1);
    end
    for (int i = 0; i < 64; i++) begin
      int p = step(int'(seth.bitmap_base), i);
      if (seth.bitmap[i] && !reported_at[q].exists(p)) reported_at[q][p] = cycle;
    end
  endtask

  // ACK timer intervals up to the retry limit, with the wheel's lateness
  task automatic check_retry_bound(int q);
    longint interval;
    longint total;
    total = 0;
    interval = ack_timeout;
    for (int n = 0; n <= retry_limit; n++) begin
      total += interval;
      if (n < 2) interval += ack_timeout;
      else interval *= 2;
      if (interval > 8 * ack_timeout) interval = 8 * ack_timeout;
    end
    total = total * tick_cycles + longint'(retry_limit + 1) * (WheelSlots + 4) * 2 + 200;
    if (bound_from[q] < 0 || cycle - bound_from[q] > total) begin
      fail($sformatf("qp %0d error after %0d cycles, bound %0d", q, cycle - bound_from[q], total));
    end
    $display("qp %0d error %0d cycles after its last progress, bound %0d", q, cycle - bound_from[q],
             total);
  endtask

  // observation of every DUT output, with the checks that need no waiting
  // The offer follows its NACK after the backoff of Q ticks, where Q is a quarter of
  // the context's ACK timeout. The deadline tick is counted from the tick in which the
  // NACK is applied, so the offer comes after more than Q - 1 ticks and, on a quiet
  // unit, at most Q ticks and 48 cycles later, plus 16 cycles for each offer that left
  // the port since this NACK's earliest expiry.
  task automatic check_backoff(int psn);
    longint tick;
    longint quarter;
    longint delay;
    longint bound;
    int ahead;
    tick = longint'(tick_cycles == 0 ? 1 : tick_cycles);
    quarter = longint'((ack_timeout / 4 == 0) ? 1 : ack_timeout / 4);
    if (!rnr_taken.exists(psn)) begin
      fail($sformatf("psn %0d offered with no resource NACK waiting", psn));
      return;
    end
    delay = cycle - rnr_taken[psn];
    ahead = 0;
    foreach (rnr_offer_at[i]) if (rnr_offer_at[i] >= rnr_taken[psn] + (quarter - 1) * tick) ahead++;
    bound = quarter * tick + 48 + 16 * ahead;
    if (delay <= (quarter - 1) * tick) begin
      fail($sformatf("psn %0d offered %0d cycles after its resource NACK, backoff %0d ticks of %0d",
                     psn, delay, quarter, tick));
    end
    if (delay > bound) begin
      fail($sformatf("psn %0d offered %0d cycles after its resource NACK, bound %0d", psn, delay,
                     bound));
    end
    if (delay - quarter * tick - 16 * ahead > rnr_late_max) begin
      rnr_late_max = delay - quarter * tick - 16 * ahead;
    end
    if (verbose) $display("%0d resource NACK of psn %0d offered after %0d cycles, %0d offers ahead", cycle, psn, delay, ahead);
    rnr_taken.delete(psn);
    rnr_offer_at.push_back(cycle);
    rnr_offers++;
  endtask

  // A per-packet timer fires at the tick of its commit plus the packet timeout, so the
  // first offer of a PSN whose peer never answers comes more than P - 1 ticks after the
  // commit. The upper check allows 16 ticks for the walk and the offers ahead, far
  // below the turn of 128 ticks.
  task automatic check_reuse(int psn);
    longint delay;
    if (!reuse_commit_at.exists(psn)) begin
      fail($sformatf("qp 1 psn %0d offered with no commit seen", psn));
      return;
    end
    delay = cycle - reuse_commit_at[psn];
    if (delay <= longint'(pkt_timeout_b - 1) * tick_cycles ||
        delay > longint'(pkt_timeout_b + 16) * tick_cycles) begin
      fail($sformatf("qp 1 psn %0d first offered %0d cycles after its commit, timeout %0d ticks of %0d",
                     psn, delay, pkt_timeout_b, tick_cycles));
    end
    if (verbose) $display("%0d qp 1 psn %0d offered %0d cycles after its commit", cycle, psn, delay);
    reuse_offers++;
  endtask

  // next probe of QP 0, or -1 at the cycle limit
  task automatic next_probe(longint limit, output longint at);
    int seen;
    seen = probes;
    while (probes == seen && cycle < limit) @(posedge clk);
    at = (probes == seen) ? -1 : probe_at;
  endtask

  // An ACK timer armed by a SACK or a data commit expires at the tick of the arm plus
  // the context's timeout, so its probe leaves more than T - 1 ticks after the port
  // took the header or command. The upper check allows one tick for the tick of the
  // arm and the wheel's walk on a quiet unit.
  task automatic check_ack_restart(string what, longint from, longint at);
    longint low;
    longint high;
    low = longint'(ack_timeout - 1) * longint'(tick_cycles);
    high = longint'(ack_timeout + 1) * longint'(tick_cycles);
    if (at < 0) begin
      fail($sformatf("no probe after the %s", what));
    end else if (at - from <= low || at - from > high) begin
      fail($sformatf("probe %0d cycles after the %s, expected more than %0d and at most %0d",
                     at - from, what, low, high));
    end else begin
      $display("probe %0d cycles after the %s", at - from, what);
    end
  endtask

  // A probe of an ACK expiry that issued before a SACK making progress leaves at most
  // 16 cycles after the port took the SACK, plus the SACK's wait at the input beyond
  // 8 cycles, while the control output is ready.
  task automatic race_step();
    if (hdr_valid && hdr_ready) begin
      race_take.push_back(cycle);
      race_last_take = cycle;
    end
    if (dut.hdr_take && race_take.size() > 0) begin
      race_issued_take = race_take.pop_front();
      race_last_issue = cycle;
    end
    if (ctrl_valid && ctrl_ready && race_last_take >= 0 &&
        cycle - race_last_take < longint'(ack_timeout - 1) * longint'(tick_cycles)) begin
      race_late++;
      if (race_issued_take == race_last_take) begin
        longint wait_cycles;
        longint bound;
        wait_cycles = race_last_issue - race_last_take;
        bound = 16 + ((wait_cycles > 8) ? wait_cycles - 8 : 0);
        race_checked++;
        if (cycle - race_last_take > race_worst) race_worst = cycle - race_last_take;
        if (cycle - race_last_take > bound) begin
          fail($sformatf("probe %0d cycles after a SACK that made progress, which waited %0d",
                         cycle - race_last_take, wait_cycles));
        end
      end
    end
  endtask

  // An error stops the QP's search at whichever pass sees it, and no offer is built for
  // the QP after the error was raised.
  task automatic search_step();
    if (dut.u_engine.e2_valid_q && dut.u_engine.u_exec.row_i.err_raised) begin
      unique case (dut.u_engine.e2_q.kind)
        ActOfferQp: search_err_qp++;
        ActOfferBlk: search_err_blk++;
        ActOfferPsn: search_err_psn++;
        default: ;
      endcase
    end
    if (dut.u_engine.u_exec.found_valid_o && err_seen[int'(dut.u_engine.e2_q.qp)]) begin
      fail($sformatf("offer built for qp %0d after its error", dut.u_engine.e2_q.qp));
    end
    if (err_valid && err_ready) err_seen[int'(err.qp)] = 1'b1;
  endtask

  task automatic observe();
    if (cmd_valid && cmd_ready && cmd.kind == CmdRtx && !cmd.no_path) begin
      tag_ev_t t;
      t.due = cycle + longint'(rng.between(4, 80));
      if (t.due < last_tag_due + 2) t.due = last_tag_due + 2;
      last_tag_due = t.due;
      t.qp = int'(cmd.qp);
      tag_q.push_back(t);
    end
    // retransmits counted by the engine and not yet finished by the framer
    if (dut.u_engine.e2_valid_q && dut.u_engine.e2_q.kind == ActCmdRtx &&
        !dut.u_engine.u_exec.view.cmd.no_path) begin
      rtx_open[int'(dut.u_engine.e2_q.qp)]++;
    end
    if (tag_valid) begin
      rtx_open[int'(tag.qp)]--;
      tags_sent++;
    end
    if (dut.u_engine.e2_valid_q && dut.u_engine.u_exec.placed_valid_o &&
        !dut.u_engine.u_exec.placed_o.flush && rtx_open[int'(dut.u_engine.e2_q.qp)] > 0) begin
      fail($sformatf("qp %0d placed-through sent with %0d retransmits unfinished",
                     dut.u_engine.e2_q.qp, rtx_open[int'(dut.u_engine.e2_q.qp)]));
    end
    if (!dut.cmd_room) credit_full_cycles++;
    if (placed_stall_len > 0 && cycle >= placed_stall_at &&
        cycle < placed_stall_at + placed_stall_len) begin
      if (cmd_valid && cmd_ready) stall_cmds++;
      if (hdr_valid && hdr_ready) stall_hdrs++;
      stall_cmd_wait = (cmd_valid && !cmd_ready) ? stall_cmd_wait + 1 : 0;
      stall_hdr_wait = (hdr_valid && !hdr_ready) ? stall_hdr_wait + 1 : 0;
      if (stall_cmd_wait > stall_cmd_wait_max) stall_cmd_wait_max = stall_cmd_wait;
      if (stall_hdr_wait > stall_hdr_wait_max) stall_hdr_wait_max = stall_hdr_wait;
      if (int'(dut.u_engine.dirty_count) > dirty_max) dirty_max = int'(dut.u_engine.dirty_count);
    end
    ift_credit += int'(ift_ret);
    blk_credit += int'(blk_ret);
    if (ift_credit > IftEntries) fail("in-flight credits above the table size");
    if (blk_credit > NumBlocks) fail("block credits above the pool size");

    if (edge_valid && edge_ready) begin
      int q = int'(edge_evt.qp);
      if (s_edge[q] != 0 && psn_before(int'(edge_evt.edge_psn), s_edge[q])) begin
        fail($sformatf("qp %0d edge moved back from %0d to %0d", q, s_edge[q], edge_evt.edge_psn));
      end
      s_edge[q] = int'(edge_evt.edge_psn);
      s_imm[q]  = int'(edge_evt.imm_limit);
      edges_seen[q]++;
      if (verbose) $display("%0d edge qp %0d psn %0d", cycle, q, edge_evt.edge_psn);
    end

    if (retx_valid && (retx_take_ready || retx_decline)) begin
      offer_t o;
      o.at = cycle;
      o.qp = int'(retx.qp);
      o.psn = int'(retx.psn);
      o.attempt = int'(retx.attempt);
      o.taken = retx_take_ready;
      offer_log.push_back(o);
    end
    if (retx_valid && retx_decline) declines++;
    if (retx_valid && retx_take_ready && int'(retx.qp) == gate_closed_qp) begin
      fail($sformatf("qp %0d retransmit taken while its path gate is closed", gate_closed_qp));
    end

    if (retx_valid && retx_take_ready) begin
      int q = int'(retx.qp);
      if (!psn_before(int'(retx.psn), s_next[q])) begin
        fail($sformatf("qp %0d retransmit of psn %0d never sent", q, retx.psn));
      end
      if (!psn_before(int'(retx.psn), s_edge[q])) begin
        fail($sformatf("qp %0d retransmit of psn %0d at or beyond the edge", q, retx.psn));
      end
      check_reported(q, int'(retx.psn));
      if (q == 0 && int'(retx.psn) == drop_a) offered_a = 1'b1;
      if (q == 0 && int'(retx.psn) == drop_b && !offered_b) begin
        offered_b = 1'b1;
        if (expect_parallel && psn_before(drop_a, r_cum[0])) begin
          fail($sformatf("psn %0d offered only after the hole at %0d was repaired", drop_b, drop_a));
        end
        if (expect_parallel && !offered_a) fail("the older hole was not offered first");
        if (expect_parallel) begin
          $display("psn %0d offered at cycle %0d, responder's cumulative ack %0d", drop_b, cycle,
                   r_cum[0]);
        end
      end
      if (rnr_check && q == 0) check_backoff(int'(retx.psn));
      if (reuse_check && q == 1 && int'(retx.attempt) == 1) check_reuse(int'(retx.psn));
      retx_log_qp.push_back(q);
      retx_log_psn.push_back(int'(retx.psn));
      if (measure_nack) begin
        nack_latency = cycle - nack_taken_cycle;
        measure_nack = 1'b0;
      end
      rtx_q.push_back(retx);
      rtx_due.push_back(cycle + longint'(rng.between(2, 12)));
    end

    if (release_valid && release_ready) begin
      int q = int'(release_req.qp);
      if (int'(release_req.next_psn) == s_next[q] && !s_closed[q]) begin
        tx_cmd_t c;
        c = '0;
        c.kind = CmdRelease;
        c.qp = release_req.qp;
        c.psn = release_req.next_psn;
        cmd_q.push_back(c);
        s_holds[q] = 1'b0;
      end
    end

    if (ctrl_valid && ctrl_ready) begin
      int q = int'(ctrl.qp);
      if (ctrl.kind != CtrlRprobe) fail("control request other than a reliability probe");
      probes++;
      if (q == 0) probe_at = cycle;
      if (stale_reply && q == 0) begin
        inject_q.push_back(make_sack_at(0, 'h2C0, 'h2C0, 'h280, '1, stale_seq, 4, 64));
        stale_seq++;
      end
      if (dead_qp != q) begin
        r_placed[q] = r_cum[q];
        responder_sack(q, 1'b1);
      end
    end

    if (placed_valid && placed_ready) begin
      int q = int'(placed.qp);
      if (verbose) $display("%0d placed qp %0d psn %0d flush %0d", cycle, q, placed.placed_psn, placed.flush);
      if (s_flushes[q] > 0) fail($sformatf("qp %0d placed-through event after its flush", q));
      if (placed.flush) begin
        s_flushes[q]++;
        flushes_seen[q]++;
        if (!s_closed[q]) fail($sformatf("qp %0d flushed without an error marker", q));
        if (placed.code != s_code[q]) begin
          fail($sformatf("qp %0d flush code %0d, expected %0d", q, placed.code, s_code[q]));
        end
      end else begin
        if (psn_before(int'(placed.placed_psn), s_placed[q])) fail("placed-through moved back");
        if (psn_before(s_next[q], int'(placed.placed_psn))) fail("placed-through beyond next psn");
        s_placed[q] = int'(placed.placed_psn);
      end
    end

    if (ack_valid && ack_ready) begin
      s_acked[int'(ack.qp)] += longint'(ack.acked_bytes);
      ack_log.push_back(ack);
    end

    if (cmd_valid && cmd_ready && cmd.kind == CmdData && int'(cmd.qp) == 0) data_at = cycle;
    if (cmd_valid && cmd_ready && cmd.kind == CmdData && int'(cmd.qp) == 1) begin
      reuse_commit_at[int'(cmd.psn)] = cycle;
    end

    // path of each entry's latest transmission
    if (cmd_valid && cmd_ready && (cmd.kind == CmdData || cmd.kind == CmdRtx && !cmd.no_path)) begin
      s_path[int'(cmd.qp)][int'(cmd.psn)] = int'(cmd.path);
    end

    if (path_valid && path_ready) begin
      if (path_evt.kind == PathEvtTimeout) timeouts_seen++;
      if (path_evt.kind == PathEvtTrim) trims_seen++;
    end

    if (err_valid && err_ready) begin
      int q = int'(err.qp);
      errors_seen++;
      if (check_bound && q == dead_qp) check_retry_bound(q);
      if (s_closed[q]) fail($sformatf("qp %0d error raised twice", q));
      close_qp(q, err.code, 1'b1);
    end

    if (race_on) race_step();
    if (search_watch) search_step();
    if (verbose && qp_evt_valid && qp_evt_ready) $display("%0d qp_evt %0d", cycle, qp_evt.qp);
    if (verbose && cfg_req_valid && cfg_req_ready) $display("%0d cfg %0d", cycle, cfg_req.index);
    if (verbose && cfg_rsp_valid) $display("%0d cfg rsp", cycle);
    if (hdr_valid && hdr_ready && hdr.opcode == OpSack) begin
      note_sack(hdr);
      sacks_taken++;
      if (int'(hdr.qp) == 0) sack_at = cycle;
    end
    if (hdr_valid && hdr_ready && hdr.opcode == OpNack) begin
      neth_t neth;
      nack_taken_cycle = cycle;
      neth = neth_t'(hdr.ext[ExtHdrW-1-:$bits(neth_t)]);
      if (rnr_check && int'(hdr.qp) == 0 && neth.reason == NackResource) begin
        rnr_taken[int'(neth.psn)] = cycle;
      end
      if (neth.reason >= NackTrimmed && neth.reason <= NackRemoteErr) begin
        nacks_qp[int'(hdr.qp)][int'(neth.reason)-1]++;
        nacks_unit[int'(neth.reason)-1]++;
      end
    end
  endtask

  task automatic check_acked(int q, longint bytes, int credits, string what);
    if (s_acked[q] != bytes) begin
      fail($sformatf("%s: %0d bytes acknowledged, %0d expected", what, s_acked[q], bytes));
    end
    if (ift_credit != credits) begin
      fail($sformatf("%s: %0d in-flight credits, %0d expected", what, ift_credit, credits));
    end
  endtask

  // NACK counters of the per-QP rows and the unit row, at rest
  task automatic check_nack_stats();
    cfg_rsp_t rsp;
    string names[4];
    names = '{"trimmed", "resource", "access", "remote-error"};
    for (int q = 0; q < qps; q++) begin
      if (!s_ready[q]) continue;
      cfg_read(TblStats, q, rsp);
      if (rsp.err) fail($sformatf("statistics row of qp %0d answered with an error", q));
      for (int r = 0; r < 4; r++) begin
        if (rsp.rdata[64+16*r+:16] != 16'(nacks_qp[q][r])) begin
          fail($sformatf(
               "qp %0d counted %0d %s NACKs, %0d taken",
               q,
               rsp.rdata[64+16*r+:16],
               names[r],
               nacks_qp[q][r]
               ));
        end
      end
    end
    cfg_read(TblStats, int'(StatsUnitRow), rsp);
    for (int r = 0; r < 4; r++) begin
      if (rsp.rdata[160+32*r+:32] != 32'(nacks_unit[r])) begin
        fail(
            $sformatf(
            "unit counted %0d %s NACKs, %0d taken", rsp.rdata[160+32*r+:32], names[r], nacks_unit[r]
            ));
      end
    end
    $display("NACKs taken: trimmed %0d resource %0d access %0d remote error %0d", nacks_unit[0],
             nacks_unit[1], nacks_unit[2], nacks_unit[3]);
  endtask

  // The read port shows every allocation and free of the enable's cycle and
  // before. The model follows the engine's own events, checked one cycle late.
  task automatic read_port_step();
    if (rd_pending) begin
      rd_checks++;
      if (ift_rd.live != rd_expect.live ||
          (rd_expect.live && (ift_rd.gen != rd_expect.gen || ift_rd.psn != rd_expect.psn))) begin
        fail($sformatf("read port: entry %0d live %0d gen %0d psn %0d, expected %0d %0d %0d",
                       ift_rd_idx_q, ift_rd.live, ift_rd.gen, ift_rd.psn, rd_expect.live,
                       rd_expect.gen, rd_expect.psn));
      end
    end
    rd_pending = 1'b0;
    if (dut.u_ift.live_set_i) begin
      int e = int'(dut.u_ift.live_set_ift_i);
      m_live[e] = 1'b1;
      m_gen[e] = dut.u_ift.state_gen_i;
      m_psn[e] = dut.u_ift.state_psn_i;
      if (ift_rd_en && int'(ift_rd_idx) == e) rd_same_cycle++;
      last_event_ift = e;
    end
    for (int f = 0; f < 2; f++) begin
      if (dut.u_ift.free_i[f]) begin
        int e = int'(dut.u_ift.free_ift_i[f]);
        m_live[e] = 1'b0;
        if (ift_rd_en && int'(ift_rd_idx) == e) rd_same_cycle++;
        last_event_ift = e;
      end
    end
    if (ift_rd_en) begin
      rd_pending = 1'b1;
      rd_expect.live = m_live[int'(ift_rd_idx)];
      rd_expect.gen = m_gen[int'(ift_rd_idx)];
      rd_expect.psn = m_psn[int'(ift_rd_idx)];
      ift_rd_idx_q <= ift_rd_idx;
    end
    ift_rd_en <= rd_check != 0;
    unique case (rng.below(3))
      0: begin
        if (dut.u_engine.e1_valid_q && !$isunknown(dut.u_engine.e1_op.ift)) begin
          ift_rd_idx <= dut.u_engine.e1_op.ift;
        end else begin
          ift_rd_idx <= IftW'(rng.below(IftEntries));
        end
      end
      1: begin
        ift_rd_idx <= IftW'(last_event_ift);
        rd_prev_cycle++;
      end
      default: ift_rd_idx <= IftW'(rng.below(IftEntries));
    endcase
  endtask

  // drivers
  task automatic drive();
    tag_valid <= 1'b0;
    if (!hold_tags && tag_q.size() > 0 && tag_q[0].due <= cycle) begin
      tag_ev_t t;
      t = tag_q.pop_front();
      tag <= '0;
      tag.qp <= QpW'(t.qp);
      tag.rtx <= 1'b1;
      tag_valid <= 1'b1;
    end
    if (cmd_valid && cmd_ready) cmd_valid <= 1'b0;
    if ((!cmd_valid || cmd_ready) && cmd_q.size() > 0 && !hold_cmds && !rng.chance(bp_ppm)) begin
      cmd <= cmd_q.pop_front();
      cmd_valid <= 1'b1;
    end

    if (hdr_valid && hdr_ready) hdr_valid <= 1'b0;
    if (!hdr_valid || hdr_ready) begin
      if (inject_q.size() > 0) begin
        hdr <= inject_q.pop_front();
        hdr_valid <= 1'b1;
      end else begin
        for (int i = 0; i < ack_q.size(); i++) begin
          if (ack_due[i] <= cycle && !rng.chance(bp_ppm)) begin
            hdr <= ack_q[i];
            hdr_valid <= 1'b1;
            ack_q.delete(i);
            ack_due.delete(i);
            break;
          end
        end
      end
    end

    retx_ready <= !hold_retx && !rng.chance(bp_ppm);
    if (gate_valid && gate_ready) gate_valid <= 1'b0;
    if ((!gate_valid || gate_ready) && gate_q.size() > 0) begin
      gate_evt <= gate_q.pop_front();
      gate_valid <= 1'b1;
    end
    edge_ready <= !rng.chance(bp_ppm);
    release_ready <= !rng.chance(bp_ppm);
    ctrl_ready <= !rng.chance(bp_ppm);
    placed_ready <= !hold_placed && !rng.chance(bp_ppm) &&
        !(cycle >= placed_stall_at && cycle < placed_stall_at + placed_stall_len);
    ack_ready <= !rng.chance(bp_ppm);
    path_ready <= !rng.chance(bp_ppm);
    err_ready <= !rng.chance(bp_ppm);
  endtask

  bit traffic_on = 1'b0;

  always_comb begin
    retx_decline = retx_valid && decline_on[int'(retx.qp)];
    retx_take_ready = retx_ready && !retx_decline;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      hdr_valid <= 1'b0;
      gate_valid <= 1'b0;
    end else if (traffic_on) begin
      observe();
      read_port_step();
      scheduler_step();
      responder_step();
      drive();
    end else begin
      observe();
      read_port_step();
      tag_valid <= 1'b0;
    end
  end

  // quiescence: every budget sent and every QP either complete or flushed
  function automatic bit quiet();
    if (cmd_q.size() != 0 || rtx_q.size() != 0 || data_q.size() != 0) return 1'b0;
    if (tag_q.size() != 0) return 1'b0;
    for (int q = 0; q < qps; q++) begin
      if (!s_ready[q]) continue;
      if (s_closed[q]) begin
        if (s_flushes[q] == 0) return 1'b0;
      end else if (s_left[q] != 0 || s_placed[q] != s_next[q] || s_holds[q] &&
                   s_next[q] % 64 != 0) begin
        return 1'b0;
      end
    end
    return ift_credit == IftEntries && blk_credit == NumBlocks;
  endfunction

  task automatic final_checks();
    cfg_rsp_t rsp;
    for (int q = 0; q < qps; q++) begin
      if (!s_ready[q]) continue;
      if (s_closed[q]) begin
        if (s_flushes[q] != 1) fail($sformatf("qp %0d flushed %0d times", q, s_flushes[q]));
        continue;
      end
      if (s_acked[q] != s_bytes[q]) begin
        fail($sformatf("qp %0d acknowledged %0d bytes of %0d sent", q, s_acked[q], s_bytes[q]));
      end
      if (s_placed[q] != s_next[q]) begin
        fail($sformatf("qp %0d placed-through %0d, next psn %0d", q, s_placed[q], s_next[q]));
      end
      if (wrap_at > 0 && s_next[q] >= (1 << 23)) begin
        fail($sformatf("qp %0d ended at psn %0d without wrapping", q, s_next[q]));
      end
    end
    if (ift_credit != IftEntries) fail($sformatf("in-flight credits %0d at rest", ift_credit));
    if (blk_credit != NumBlocks) fail($sformatf("block credits %0d at rest", blk_credit));

    // read-back of the context fields and the statistics of QP 0
    cfg_read(TblQpc, 0, rsp);
    begin
      qpc_t qpc;
      qpc = qpc_t'(rsp.rdata[$bits(qpc_t)-1:0]);
      if (rsp.err || qpc.pkt_timeout != 16'(pkt_timeout) || qpc.ack_timeout != 16'(ack_timeout)
          || qpc.retry_limit != 4'(retry_limit) || qpc.dest_qpn != '0) begin
        fail("context read-back differs from the write");
      end
    end
    cfg_read(TblStats, 0, rsp);
    if (rsp.err) fail("statistics row of qp 0 answered with an error");
    if (!s_closed[0] && rsp.rdata[31:0] != 32'(s_commits[0])) begin
      fail($sformatf("qp 0 acknowledged %0d packets, %0d committed", rsp.rdata[31:0], s_commits[0]
           ));
    end
    cfg_read(TblStats, int'(StatsUnitRow), rsp);
    if (rsp.err) fail("unit statistics row answered with an error");
    begin
      unit_stats_t unit;
      unit = unit_stats_t'(rsp.rdata[$bits(unit_stats_t)-1:0]);
      $display("unit rows: acked %0d rtx %0d stale write-backs %0d sacks %0d stale %0d",
               unit.acked, unit.rtx, unit.stale_writebacks, unit.sacks, unit.stale_sacks);
      if (unit.entries_used != 0 || unit.blocks_used != 0) fail("occupancy not zero at rest");
      if (expect_race && unit.stale_writebacks == 0) begin
        fail("no retransmit write-back met a reallocated entry");
      end
    end
    check_nack_stats();
    cfg_read(8'h77, 0, rsp);
    if (!rsp.err) fail("unknown table answered without an error");
  endtask

  task automatic do_reset(int cycles);
    traffic_on = 1'b0;
    rst_n <= 1'b0;
    cfg_req_valid <= 1'b0;
    evt_q.delete();
    evts_pushed = 0;
    evts_taken = 0;
    edges_seen = '{default: 0};
    flushes_seen = '{default: 0};
    repeat (cycles) @(posedge clk);
    if (cmd_ready || hdr_ready || cfg_req_ready || qp_evt_ready) fail("ready high in reset");
    if (retx_valid || edge_valid || release_valid || ctrl_valid || placed_valid || ack_valid ||
        path_valid || err_valid || cfg_rsp_valid) begin
      fail("valid high in reset");
    end
    model_reset();
    rst_n <= 1'b1;
  endtask

  task automatic bring_up();
    // a request waits in the first cycle after reset
    for (int q = 0; q < qps; q++) cfg_write_qp(q);
    for (int q = 0; q < qps; q++) qp_ready(q);
  endtask

  // fault rates off, duplicate and stale SACK injection too when asked
  task automatic faults_off(bit no_injection);
    bp_ppm = 0;
    drop_ppm = 0;
    trim_ppm = 0;
    nopath_ppm = 0;
    if (no_injection) begin
      dup_ppm = 0;
      stale_ppm = 0;
    end
  endtask

  // QP 0 sends packets until its next PSN reaches target, and the unit drains
  task automatic send_qp0(int packets, int target);
    s_left[0] = packets;
    for (int q = 1; q < qps; q++) s_left[q] = 0;
    dead_qp = 0;
    traffic_on = 1'b1;
    while (s_next[0] != target || cmd_q.size() != 0 || cmd_valid) @(posedge clk);
    repeat (30) @(posedge clk);
  endtask

  // QP 0 sends its packets with every fault off and the unit drains; duplicate
  // and stale SACKs keep their rates unless no_injection is set
  task automatic send_quiet(int packets, bit no_injection);
    faults_off(no_injection);
    send_qp0(packets, packets);
  endtask

  // QP 0 sends this many more packets, with every fault and injection off
  task automatic send_more(int packets);
    faults_off(1'b1);
    send_qp0(packets, step(s_next[0], packets));
  endtask

  // every QP sends this many more packets with every fault off and no responder
  task automatic send_all(int packets);
    automatic int target[MaxQps];
    automatic bit sent;
    faults_off(1'b1);
    responder_off = 1'b1;
    for (int q = 0; q < qps; q++) begin
      target[q] = step(s_next[q], packets);
      s_left[q] = packets;
    end
    traffic_on = 1'b1;
    do begin
      @(posedge clk);
      sent = cmd_q.size() == 0 && !cmd_valid;
      for (int q = 0; q < qps; q++) if (s_next[q] != target[q]) sent = 1'b0;
    end while (!sent);
    repeat (30) @(posedge clk);
  endtask

  task automatic send_gate(int q, bit open);
    gate_evt_t g;
    g = '0;
    g.qp = QpW'(q);
    g.gate = GatePath;
    g.open = open;
    gate_q.push_back(g);
  endtask

  // every QP's packets acknowledged by one SACK each, and the responder back on
  task automatic ack_everything();
    for (int q = 0; q < qps; q++) begin
      if (s_closed[q]) continue;
      inject_q.push_back(make_sack_at(q, s_next[q], s_next[q], block_of(s_next[q]), '0, 100, mpr_max,
                                      64));
      r_cum[q] = s_next[q];
      r_placed[q] = s_next[q];
      r_rot[q] = block_of(s_next[q]);
      r_high[q] = s_next[q];
      r_rx[q].delete();
      r_unrep[q].delete();
    end
    repeat (300) @(posedge clk);
    responder_off = 1'b0;
    dead_qp = -1;
  endtask

  function automatic int offers_of(int q, bit taken_only, longint from);
    int n = 0;
    foreach (offer_log[i]) begin
      if (offer_log[i].qp == q && offer_log[i].at >= from && (offer_log[i].taken || !taken_only)) n++;
    end
    return n;
  endfunction

  task automatic read_drops(output drop_stats_t drops);
    cfg_rsp_t rsp;
    cfg_read(TblStats, int'(StatsDropRow), rsp);
    if (rsp.err) fail("drop statistics row answered with an error");
    drops = drop_stats_t'(rsp.rdata[$bits(drop_stats_t)-1:0]);
  endtask

  task automatic run_traffic(longint limit);
    longint stop;
    stop = cycle + limit;
    traffic_on = 1'b1;
    while (cycle < stop && !quiet()) @(posedge clk);
    repeat (20) @(posedge clk);
    traffic_on = 1'b0;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    test_name = plusarg_string("test", "random");
    verbose = plusarg_int("verbose", 0) != 0;
    rng = new(64'(plusarg_int("seed", longint'($urandom))));
    qps = plusarg_int("qps", 4);
    budget = plusarg_int("budget", 300);
    drop_ppm = plusarg_int("drop_ppm", 10_000);
    trim_ppm = plusarg_int("trim_ppm", 50_000);
    nopath_ppm = plusarg_int("nopath_ppm", 5_000);
    dup_ppm = plusarg_int("dup_ppm", 20_000);
    stale_ppm = plusarg_int("stale_ppm", 20_000);
    bp_ppm = plusarg_int("bp_ppm", 100_000);
    delay_min = plusarg_int("delay_min", 20);
    delay_max = plusarg_int("delay_max", 200);
    pkt_timer = plusarg_int("pkt_timer", 0);
    pkt_timeout = plusarg_int("pkt_timeout", 40);
    pkt_timeout_b = plusarg_int("pkt_timeout_b", pkt_timeout);
    ack_timeout = plusarg_int("ack_timeout", 60);
    tick_cycles = plusarg_int("tick_cycles", 16);
    retry_limit = plusarg_int("retry_limit", 7);
    rnr_limit = plusarg_int("rnr_limit", 8);
    rnr_rounds = plusarg_int("rnr_rounds", 2);
    mpr_max = plusarg_int("mpr_max", 4);
    shrink_at = plusarg_int("shrink_at", 0);
    reset_at = plusarg_int("reset_at", 0);
    fixed_paths = 0;
    placed_stall_at = plusarg_int("placed_stall_at", 0);
    placed_stall_len = plusarg_int("placed_stall_len", 0);
    dead_qp = plusarg_int("dead_qp", -1);
    lose_final = plusarg_int("lose_final", 0);
    run_limit = plusarg_int("run_limit", 150_000);
    expect_race = plusarg_int("expect_race", 0);
    wrap_at = plusarg_int("wrap_at", 0);
    drop_a = plusarg_int("drop_a", -1);
    drop_b = plusarg_int("drop_b", -1);
    reach_slack = plusarg_int("reach_slack", 1000);
    expect_parallel = plusarg_int("expect_parallel", 0);
    check_bound = plusarg_int("check_bound", 0);
    rd_check = plusarg_int("rd_check", 1);
    sack_step = plusarg_int("sack_step", 16);
    if (qps > MaxQps) qps = MaxQps;

    glb = '0;
    glb.tick_cycles = 16'(tick_cycles);
    glb.ack_timeout_linear = 8'd2;
    glb.ack_timeout_cap = 16'(ack_timeout * 8);
    cfg_req = '0;
    cfg_req_valid = 1'b0;
    qp_evt = '0;
    qp_evt_valid = 1'b0;
    cmd = '0;
    hdr = '0;
    ift_rd_en = 1'b0;
    ift_rd_idx = '0;
    tag_valid = 1'b0;
    tag = '0;
    {retx_ready, edge_ready, release_ready, ctrl_ready} = '1;
    decline_on = '{default: 0};
    gate_evt = '0;
    gate_closed_qp = plusarg_int("gate_closed_qp", -1);
    {placed_ready, ack_ready, path_ready, err_ready} = '1;
    measure_nack = 1'b0;
    nack_latency = -1;

    do_reset(5);
    bring_up();
    if (gate_closed_qp >= 0) begin
      send_gate(gate_closed_qp, 1'b0);
      decline_on[gate_closed_qp] = 1'b1;
    end
    if (wrap_at > 0) begin
      repeat (10) @(posedge clk);
      for (int q = 0; q < qps; q++) start_near_wrap(q, (1 << 24) - wrap_at - 7 * q);
    end

    if (test_name == "nack_latency") begin
      // one packet, then a trimmed NACK on an idle unit
      send_quiet(1, 1'b0);
      measure_nack = 1'b1;
      inject_q.push_back(make_nack(0, 0, NackTrimmed, 0));
      repeat (60) @(posedge clk);
      if (nack_latency < 0) fail("no retransmit after a trimmed NACK");
      else if (nack_latency > 12)
        fail($sformatf("NACK to retransmit took %0d cycles", nack_latency));
      $display("trimmed NACK to retransmit offer: %0d cycles", nack_latency);
      dead_qp = -1;
      run_traffic(run_limit);
    end else if (test_name == "oldest_first") begin
      // 3, 5 and 7 become pending newest first while 9 and 8 hold the offer path
      send_quiet(10, 1'b1);
      retx_log_psn.delete();
      hold_retx = 1'b1;
      inject_q.push_back(make_nack(0, 9, NackResource, 0));
      repeat (3 * tick_cycles) @(posedge clk);
      inject_q.push_back(make_nack(0, 8, NackResource, 0));
      repeat (ack_timeout * tick_cycles / 4 + 10 * tick_cycles) @(posedge clk);
      inject_q.push_back(make_nack(0, 7, NackResource, 0));
      repeat (3 * tick_cycles) @(posedge clk);
      inject_q.push_back(make_nack(0, 5, NackResource, 0));
      repeat (3 * tick_cycles) @(posedge clk);
      inject_q.push_back(make_nack(0, 3, NackResource, 0));
      repeat (ack_timeout * tick_cycles / 4 + 10 * tick_cycles) @(posedge clk);
      hold_retx = 1'b0;
      dead_qp   = -1;
      repeat (200) @(posedge clk);
      begin
        automatic int expected[5] = '{9, 8, 3, 5, 7};
        if (retx_log_psn.size() < 5) begin
          fail($sformatf("%0d retransmits seen, 5 expected", retx_log_psn.size()));
        end else begin
          for (int i = 0; i < 5; i++) begin
            if (retx_log_psn[i] != expected[i]) begin
              fail($sformatf(
                   "retransmit %0d was psn %0d, expected %0d", i, retx_log_psn[i], expected[i]));
            end
          end
        end
      end
      run_traffic(run_limit);
    end else if (test_name == "sack_any_base") begin
      // bitmasks above, at and below the cumulative ack's block, stale and reordered
      automatic longint expect_bytes;
      send_quiet(130, 1'b0);
      expect_bytes = 0;
      for (int p = 64; p < 128; p++) expect_bytes += s_len[0][p];
      inject_q.push_back(make_sack_at(0, 0, 0, 64, '1, 1, 4, 64));
      repeat (300) @(posedge clk);
      check_acked(0, expect_bytes, IftEntries - 66, "block above the cumulative ack's");
      for (int p = 0; p < 64; p++) if (p != 5) expect_bytes += s_len[0][p];
      inject_q.push_back(make_sack_at(0, 5, 5, 0, ~(64'd1 << 5), 2, 4, 64));
      repeat (300) @(posedge clk);
      check_acked(0, expect_bytes, IftEntries - 3, "cumulative ack's block");
      expect_bytes += s_len[0][128] + s_len[0][129];
      inject_q.push_back(make_sack_at(0, 0, 0, 128, 64'd3, 0, 1, 5));
      repeat (300) @(posedge clk);
      check_acked(0, expect_bytes, IftEntries - 1, "stale SACK above the block");
      if (s_imm[0] == 5) fail("stale SACK applied its WriteIMM limit");
      inject_q.push_back(make_sack_at(0, 3, 3, 64, '1, 1, 4, 64));
      repeat (300) @(posedge clk);
      check_acked(0, expect_bytes, IftEntries - 1, "reordered SACK");
      expect_bytes += s_len[0][5];
      inject_q.push_back(make_sack_at(0, 130, 130, 128, 64'd3, 3, 4, 64));
      repeat (300) @(posedge clk);
      check_acked(0, expect_bytes, IftEntries, "final SACK");
      if (s_placed[0] != 130) fail($sformatf("placed-through %0d after the final SACK", s_placed[0]));
      dead_qp = -1;
      r_cum[0] = 130;
      r_placed[0] = 130;
      run_traffic(run_limit);
    end else if (test_name == "sack_beyond") begin
      // SACKs whose cumulative ack or placed-through PSN lie past the next PSN are
      // dropped whole and counted, and bitmask bits past it are ignored
      automatic int b = s_next[0];
      automatic longint all_bytes = 0;
      drop_stats_t drops;
      int beyond_before;
      send_more(10);
      for (int i = 0; i < 10; i++) all_bytes += s_len[0][step(b, i)];
      read_drops(drops);
      beyond_before = int'(drops.sack_beyond);
      inject_q.push_back(make_sack_at(0, step(b, 'h2C0), step(b, 'h2C0), block_of(step(b, 'h2C0)),
                                      '1, 0, 1, 5));
      inject_q.push_back(make_sack_at(0, step(b, 5), step(b, 'h2C0), block_of(b), '1, 1, 1, 5));
      inject_q.push_back(make_sack_at(0, step(b, 11), step(b, 4), block_of(b), '1, 2, 1, 5));
      inject_q.push_back(make_sack_at(0, step(b, 4), step(b, 11), block_of(b), '1, 3, 1, 5));
      repeat (300) @(posedge clk);
      check_acked(0, 0, IftEntries - 10, "SACKs past the next PSN");
      read_drops(drops);
      if (int'(drops.sack_beyond) - beyond_before != 4) begin
        fail($sformatf("%0d SACKs counted past the next PSN, 4 expected",
                       int'(drops.sack_beyond) - beyond_before));
      end
      if (s_placed[0] != b) fail("a dropped SACK moved the placed-through PSN");
      if (s_imm[0] == 5) fail("a dropped SACK applied its WriteIMM limit");

      // every bitmask bit set, in the block of the next PSN and the block after it
      inject_q.push_back(make_sack_at(0, step(b, 4), step(b, 4), block_of(b), '1, 4, 4, 64));
      inject_q.push_back(make_sack_at(0, step(b, 4), step(b, 4), block_of(step(b, 64)), '1, 5, 4,
                                      64));
      repeat (300) @(posedge clk);
      check_acked(0, all_bytes, IftEntries, "bitmask past the next PSN");
      read_drops(drops);
      if (int'(drops.sack_beyond) - beyond_before != 4) fail("a SACK at the next PSN was dropped");
      if (s_placed[0] != step(b, 4)) fail("placed-through PSN not applied");

      // the PSNs sent next were never acknowledged by those bits
      send_more(6);
      repeat (100) @(posedge clk);
      check_acked(0, all_bytes, IftEntries - 6, "packets after the bitmask");
      retx_log_psn.delete();
      inject_q.push_back(make_nack(0, step(b, 12), NackTrimmed, 0));
      repeat (100) @(posedge clk);
      if (retx_log_psn.size() != 1 || retx_log_psn[0] != step(b, 12)) begin
        fail("a PSN sent after the bitmask was taken as acknowledged");
      end
      for (int i = 10; i < 16; i++) all_bytes += s_len[0][step(b, i)];
      inject_q.push_back(make_sack_at(0, step(b, 16), step(b, 16), block_of(step(b, 16)), '0, 6, 4,
                                      64));
      repeat (300) @(posedge clk);
      check_acked(0, all_bytes, IftEntries, "final SACK");
      $display("SACKs past the next PSN: %0d dropped and counted", int'(drops.sack_beyond) -
               beyond_before);
      dead_qp = -1;
      r_cum[0] = step(b, 16);
      r_placed[0] = step(b, 16);
      r_rot[0] = block_of(step(b, 16));
      r_high[0] = step(b, 16);
      s_left[0] = 40;
      run_traffic(run_limit);
    end else if (test_name == "old_connection") begin
      // the peer's responder kept cumulative ack 0x2C0 of the earlier connection and
      // answers every probe with it; the QP must end by its retry limit with nothing
      // acknowledged or placed
      drop_stats_t drops;
      send_more(16);
      sacks_taken = 0;
      stale_reply = 1'b1;
      inject_q.push_back(make_sack_at(0, 'h2C0, 'h2C0, 'h280, '1, stale_seq, 4, 64));
      stale_seq++;
      bound_from[0] = cycle;
      while (!s_closed[0] && cycle - bound_from[0] < 200_000) @(posedge clk);
      repeat (100) @(posedge clk);
      stale_reply = 1'b0;
      read_drops(drops);
      if (!s_closed[0] || s_code[0] != ErrRetryExc) fail("qp 0 did not reach its retry limit");
      if (s_acked[0] != 0 || s_placed[0] != 0) fail("a SACK of the earlier connection was applied");
      if (int'(drops.sack_beyond) != sacks_taken || sacks_taken < retry_limit) begin
        fail($sformatf("%0d SACKs counted past the next PSN, %0d taken", drops.sack_beyond,
                       sacks_taken));
      end
      $display("earlier connection: %0d SACKs dropped and counted, %0d probes", sacks_taken, probes);
      run_traffic(run_limit);
    end else if (test_name == "rnr_round") begin
      // with a resource retry limit of 1, 64 resource NACKs inside one backoff cost one
      // count, progress clears it, and a NACK of a later round without progress errors
      automatic int b = s_next[0];
      automatic int quarter = ack_timeout / 4;
      send_more(64);
      retx_log_psn.delete();
      for (int p = 0; p < 64; p++) inject_q.push_back(make_nack(0, step(b, p), NackResource, 0));
      while (inject_q.size() != 0 || hdr_valid) @(posedge clk);
      repeat ((quarter + 4) * tick_cycles) @(posedge clk);
      while (retx_log_psn.size() < 64 && !s_closed[0] && cycle < 100_000) @(posedge clk);
      repeat (100) @(posedge clk);
      if (s_closed[0]) fail("64 resource NACKs of one backoff round raised an error");
      if (retx_log_psn.size() != 64) begin
        fail($sformatf("%0d offers after 64 resource NACKs", retx_log_psn.size()));
      end
      inject_q.push_back(make_sack_at(0, step(b, 1), step(b, 1), block_of(b), 64'd1, 1, mpr_max, 64));
      repeat (100) @(posedge clk);
      for (int p = 1; p < 4; p++) inject_q.push_back(make_nack(0, step(b, p), NackResource, 1));
      while (inject_q.size() != 0 || hdr_valid) @(posedge clk);
      repeat ((quarter + 4) * tick_cycles + 200) @(posedge clk);
      if (s_closed[0]) fail("a resource NACK after progress raised an error");
      inject_q.push_back(make_nack(0, step(b, 1), NackResource, 2));
      repeat (200) @(posedge clk);
      if (!s_closed[0] || s_code[0] != ErrRnrExc) begin
        fail("a second backoff round without progress did not reach the resource retry limit");
      end
      $display("resource rounds: 64 NACKs in one round counted once, limit reached in the next");
      dead_qp = -1;
      run_traffic(run_limit);
    end else if (test_name == "backoff_join") begin
      // QP 0 is out of the retransmit queue while its resource backoff runs; a trimmed
      // NACK of QP 0 in that time waits for the backoff's end, one of QP 1 does not
      automatic int quarter = ack_timeout / 4;
      automatic longint t0;
      automatic longint t_end;
      send_all(10);
      offer_log.delete();
      inject_q.push_back(make_nack(0, 5, NackResource, 0));
      while (inject_q.size() != 0 || hdr_valid) @(posedge clk);
      t0 = cycle;
      repeat (2 * tick_cycles) @(posedge clk);
      inject_q.push_back(make_nack(0, 2, NackTrimmed, 0));
      inject_q.push_back(make_nack(1, 2, NackTrimmed, 0));
      repeat (100) @(posedge clk);
      if (offers_of(1, 1'b1, 0) != 1) fail("the trimmed NACK of qp 1 was not offered at once");
      while (cycle < t0 + longint'(quarter - 1) * tick_cycles) begin
        if (offers_of(0, 1'b0, 0) != 0) fail("qp 0 offered while its resource backoff ran");
        @(posedge clk);
      end
      t_end = t0 + longint'(quarter) * tick_cycles + 200;
      while (cycle < t_end && offers_of(0, 1'b1, 0) < 2) @(posedge clk);
      if (offers_of(0, 1'b1, 0) != 2) begin
        fail($sformatf("%0d offers of qp 0 after its backoff, 2 expected", offers_of(0, 1'b1, 0)));
      end
      foreach (offer_log[i]) begin
        if (offer_log[i].qp == 0) begin
          $display("qp 0 offered psn %0d %0d cycles after its resource NACK", offer_log[i].psn,
                   offer_log[i].at - t0);
        end
      end

      // a PSN whose own backoff ends inside a later round of its QP is offered then
      begin
        automatic longint t1;
        offer_log.delete();
        inject_q.push_back(make_nack(0, 6, NackResource, 0));
        repeat (quarter / 2 * tick_cycles) @(posedge clk);
        inject_q.push_back(make_nack(0, 7, NackResource, 0));
        while (inject_q.size() != 0 || hdr_valid) @(posedge clk);
        t1 = cycle;
        while (offers_of(0, 1'b1, 0) == 0 && cycle < t1 + longint'(quarter) * tick_cycles) @(posedge clk);
        repeat (4 * tick_cycles) @(posedge clk);
        inject_q.push_back(make_nack(0, 8, NackResource, 0));
        while (cycle < t1 + longint'(quarter) * tick_cycles + 100 && offers_of(0, 1'b1, 0) < 2)
          @(posedge clk);
        if (offers_of(0, 1'b1, 0) != 2 || offer_log[offer_log.size()-1].psn != 7) begin
          fail("psn 7 was held by the backoff round that began after its own NACK");
        end else begin
          $display("psn 7 offered %0d cycles after its resource NACK, inside a later round",
                   offer_log[offer_log.size()-1].at - t1);
        end
        repeat ((quarter + 4) * tick_cycles) @(posedge clk);
      end
      ack_everything();
      run_traffic(run_limit);
    end else if (test_name == "gate_hold") begin
      // QP 0's gate closes while it waits in the retransmit queue; it leaves the queue,
      // its declined offers come back, and every PSN is offered once after the gate opens
      automatic int quarter = ack_timeout / 4;
      automatic longint t_open;
      send_all(10);
      offer_log.delete();
      hold_retx = 1'b1;
      for (int p = 1; p < 4; p++) inject_q.push_back(make_nack(0, p, NackResource, 0));
      inject_q.push_back(make_nack(1, 1, NackResource, 0));
      inject_q.push_back(make_nack(1, 2, NackResource, 0));
      repeat ((quarter + 2) * tick_cycles + 200) @(posedge clk);
      send_gate(0, 1'b0);
      decline_on[0] = 1'b1;
      repeat (20) @(posedge clk);
      inject_q.push_back(make_nack(0, 6, NackTrimmed, 0));
      repeat (20) @(posedge clk);
      hold_retx = 1'b0;
      repeat (2000) @(posedge clk);
      if (offers_of(0, 1'b1, 0) != 0) fail("qp 0 offer taken while its gate was closed");
      if (offers_of(1, 1'b1, 0) != 2) fail($sformatf("%0d offers of qp 1, 2 expected", offers_of(1, 1'b1, 0)));
      $display("gate closed: %0d offers of qp 0 declined, built before the gate closed", declines);
      if (declines > 2) fail($sformatf("%0d offers of qp 0 built after its gate closed", declines));
      send_gate(0, 1'b1);
      decline_on[0] = 1'b0;
      t_open = cycle;
      repeat (300) @(posedge clk);
      if (offers_of(0, 1'b1, t_open) != 4) begin
        fail($sformatf("%0d offers of qp 0 after its gate opened, 4 expected", offers_of(0, 1'b1, t_open)));
      end
      foreach (offer_log[i]) begin
        if (offer_log[i].qp == 0 && offer_log[i].taken && offer_log[i].attempt != 1) begin
          fail($sformatf("psn %0d offered with attempt %0d after declines", offer_log[i].psn,
                         offer_log[i].attempt));
        end
      end
      ack_everything();
      run_traffic(run_limit);
    end else if (test_name == "decline_tail") begin
      // QP 0's offers are all declined while seven other QPs retransmit eight PSNs each;
      // QP 0 never takes two offers in a row while others wait, and its attempt is given back
      automatic int quarter = ack_timeout / 4;
      automatic int others_left = 0;
      automatic int back_to_back = 0;
      automatic longint gap_max = 0;
      automatic longint last_other = -1;
      automatic longint t_start;
      send_all(8);
      offer_log.delete();
      decline_on[0] = 1'b1;
      for (int p = 0; p < 4; p++) inject_q.push_back(make_nack(0, p, NackTrimmed, 0));
      for (int q = 1; q < qps; q++) begin
        for (int p = 0; p < 8; p++) inject_q.push_back(make_nack(q, p, NackResource, 0));
      end
      while (inject_q.size() != 0 || hdr_valid) @(posedge clk);
      t_start = cycle + longint'(quarter) * tick_cycles;
      while (cycle < t_start + 4000 && offers_of(1, 1'b1, 0) + offers_of(2, 1'b1, 0) +
             offers_of(3, 1'b1, 0) + offers_of(4, 1'b1, 0) + offers_of(5, 1'b1, 0) +
             offers_of(6, 1'b1, 0) + offers_of(7, 1'b1, 0) < 8 * (qps - 1))
        @(posedge clk);
      others_left = 8 * (qps - 1);
      for (int i = 0; i < offer_log.size(); i++) begin
        if (offer_log[i].qp != 0) begin
          others_left--;
          if (last_other >= 0 && offer_log[i].at - last_other > gap_max) gap_max = offer_log[i].at - last_other;
          last_other = offer_log[i].at;
        end else if (i > 0 && offer_log[i-1].qp == 0 && offer_log[i].at > t_start && others_left > 0) begin
          back_to_back++;
        end
      end
      $display("declined: %0d offers of qp 0 declined, other QPs' offers at most %0d cycles apart",
               declines, gap_max);
      if (others_left != 0) fail($sformatf("%0d offers of other QPs missing", others_left));
      if (back_to_back != 0) fail($sformatf("qp 0 offered twice in a row %0d times", back_to_back));
      if (declines < 4) fail("qp 0 was not declined");
      if (gap_max > 64) fail($sformatf("other QPs' offers %0d cycles apart", gap_max));
      decline_on[0] = 1'b0;
      t_start = cycle;
      repeat (300) @(posedge clk);
      if (offers_of(0, 1'b1, t_start) != 4) fail($sformatf("%0d offers of qp 0 taken after the declines", offers_of(0, 1'b1, t_start)));
      foreach (offer_log[i]) begin
        if (offer_log[i].qp == 0 && offer_log[i].attempt != 1) begin
          fail($sformatf("qp 0 psn %0d offered with attempt %0d", offer_log[i].psn, offer_log[i].attempt));
        end
      end
      ack_everything();
      run_traffic(run_limit);
    end else if (test_name == "placed_behind") begin
      // every packet acknowledged, placed-through behind, and no reply to any probe
      send_quiet(40, 1'b0);
      inject_q.push_back(make_sack_at(0, 40, 30, 0, '1, 1, 4, 64));
      while (inject_q.size() != 0 || hdr_valid) @(posedge clk);
      bound_from[0] = cycle;
      probes = 0;
      while (!s_closed[0] && cycle - bound_from[0] < 200_000) @(posedge clk);
      if (!s_closed[0]) fail("no error with placed-through behind and no reply");
      if (probes < retry_limit) fail($sformatf("%0d probes before the error", probes));
      $display("probes before the error: %0d", probes);
      run_traffic(run_limit);
    end else if (test_name == "no_reflection") begin
      // SACKs of an idle QP's MPR shrink reflect no packet: timestamp and service time 0
      automatic logic [TsW-1:0] ts;
      automatic int no_psns[$];
      faults_off(1'b1);
      s_left[0] = 0;
      traffic_on = 1'b1;
      ack_log.delete();
      for (int i = 0; i < 4; i++) begin
        inject_q.push_back(with_reflection(make_sack_at(0, 0, 0, 0, '0, i, 16 >> (i + 1), 64), 0,
                                           '0, '0));
        repeat (100) @(posedge clk);
        check_ack_sample(0, no_psns, 1'b0, 0, 0, $sformatf("idle shrink SACK %0d", i));
      end

      // a SACK that reports PSN 1 received but counts no packet and reflects none
      send_qp0(4, 4);
      ack_log.delete();
      inject_q.push_back(with_reflection(make_sack_at(0, 0, 0, 0, 64'h2, 4, mpr_max, 64), 0, '0,
                                         '0));
      repeat (100) @(posedge clk);
      check_ack_sample(0, '{1}, 1'b0, 0, 0, "SACK racing its first arrival");

      // a SACK that counts no packet but reflects one an earlier SACK counted
      ts = now - 32'd500;
      inject_q.push_back(with_reflection(make_sack_at(0, 0, 0, 0, 64'h3, 5, mpr_max, 64), 2, ts,
                                         32'd100));
      repeat (100) @(posedge clk);
      check_ack_sample(0, '{0}, 1'b1, 400, 500, "SACK counting two packets");
      inject_q.push_back(with_reflection(make_sack_at(0, 2, 2, 0, 64'h3, 6, mpr_max, 64), 0, ts,
                                         32'd300));
      repeat (100) @(posedge clk);
      check_ack_sample(0, no_psns, 1'b0, 0, 0, "SACK counting no packet after traffic");

      // the newest of the packets counted gives the sample
      ts = now - 32'd40;
      inject_q.push_back(with_reflection(make_sack_at(0, 4, 4, 0, 64'hF, 7, mpr_max, 64), 2, ts,
                                         32'd8));
      repeat (100) @(posedge clk);
      check_ack_sample(0, '{2, 3}, 1'b1, 32, 132, "SACK counting the last two packets");
      dead_qp = -1;
      r_cum[0] = 4;
      r_placed[0] = 4;
      r_seq[0] = 8;
      s_left[0] = 100;
      run_traffic(run_limit);
    end else if (test_name == "acked_count") begin
      // a full window of one-packet writes with the SACKs held and one SACK over all of them,
      // then ordinary traffic, then an error job over many blocks
      automatic int qp_before;
      automatic int unit_before;
      automatic int qp_after;
      automatic int unit_after;
      automatic int packets = 700;
      automatic longint bytes;
      automatic longint stop;
      read_acked(0, qp_before, unit_before);
      send_qp0(packets, step(s_next[0], packets));
      bytes = s_acked[0];
      for (int i = 0; i < packets; i++) bytes += longint'(s_len[0][step(s_next[0], i - packets)]);
      inject_q.push_back(make_sack_at(0, s_next[0], s_next[0], block_of(s_next[0]), '0, r_seq[0],
                                      r_mpr[0], 64));
      r_seq[0]++;
      r_cum[0] = s_next[0];
      r_placed[0] = s_next[0];
      r_rot[0] = block_of(s_next[0]);
      r_high[0] = s_next[0];
      r_rx[0].delete();
      r_unrep[0].delete();
      stop = cycle + 5000;
      while ((s_placed[0] != s_next[0] || ift_credit != IftEntries) && cycle < stop) @(posedge clk);
      repeat (50) @(posedge clk);
      check_acked(0, bytes, IftEntries, "SACK over the held window");
      read_acked(0, qp_after, unit_after);
      $display("one SACK over %0d packets: qp row counted %0d, unit row %0d", packets,
               qp_after - qp_before, unit_after - unit_before);
      if (qp_after - qp_before != packets || unit_after - unit_before != packets) begin
        fail($sformatf("%0d packets acknowledged, counted %0d in the qp row and %0d in the unit row",
                       packets, qp_after - qp_before, unit_after - unit_before));
      end

      // entries freed by an error job are not counted
      dead_qp = -1;
      s_left[0] = budget;
      s_left[1] = budget;
      run_traffic(run_limit);
      dead_qp = 1;
      s_left[1] = 500;
      traffic_on = 1'b1;
      while (s_left[1] != 0 || cmd_q.size() != 0 || cmd_valid) @(posedge clk);
      repeat (30) @(posedge clk);
      // SACK jobs that free nothing go ahead of the error job in the walk
      for (int i = 0; i < 4; i++) begin
        inject_q.push_back(make_sack_at(0, s_next[0], s_next[0], block_of(s_next[0]), '0, r_seq[0],
                                        r_mpr[0], 64));
        r_seq[0]++;
      end
      repeat (100) @(posedge clk);
      read_acked(1, qp_before, unit_before);
      close_qp(1, ErrRemAccess, 1'b0);
      stop = cycle + 5000;
      while ((s_flushes[1] == 0 || ift_credit != IftEntries) && cycle < stop) @(posedge clk);
      repeat (50) @(posedge clk);
      if (ift_credit != IftEntries) fail("entries not freed by the error job");
      read_acked(1, qp_after, unit_after);
      $display("error job over 500 packets: qp row counted %0d, unit row %0d",
               qp_after - qp_before, unit_after - unit_before);
      if (qp_after != qp_before || unit_after != unit_before) fail("an error job's frees were counted");
      dead_qp = -1;
      run_traffic(run_limit);
    end else if (test_name == "rate") begin
      // every QP's window in flight, then SACKs back to back that each move one
      // QP's cumulative ack by 16
      automatic longint t_first;
      automatic longint t_last_take;
      automatic longint t_done;
      automatic int sacks;
      automatic int taken;
      automatic real free_rate;
      cfg_rsp_t rsp;
      drop_stats_t drops;
      faults_off(1'b0);
      responder_off = 1'b1;
      traffic_on = 1'b1;
      begin
        automatic bit sent;
        do begin
          @(posedge clk);
          sent = cmd_q.size() == 0 && !cmd_valid;
          for (int q = 0; q < qps; q++) if (s_next[q] != budget) sent = 1'b0;
        end while (!sent);
      end
      repeat (50) @(posedge clk);
      for (int r = 0; r < budget / sack_step; r++) begin
        for (int q = 0; q < qps; q++) begin
          automatic int cum = sack_step * (r + 1);
          automatic int base = block_of(sack_step * r);
          automatic logic [63:0] bits = (cum - base >= 64) ? '1 : (64'd1 << (cum - base)) - 1;
          inject_q.push_back(make_sack_at(q, cum, cum, base, bits, r + 1, mpr_max, 64));
        end
      end
      sacks = inject_q.size();
      taken = 0;
      while (!(hdr_valid && hdr_ready)) @(posedge clk);
      t_first = cycle;
      t_last_take = cycle;
      while (dut.u_ift.used_o != 0 && cycle - t_first < 20_000) begin
        if (hdr_valid && hdr_ready) begin
          taken++;
          t_last_take = cycle;
        end
        @(posedge clk);
      end
      t_done = cycle;
      free_rate = real'(qps * budget) / real'(t_done - t_first);
      $display("rate: %0d SACKs taken in %0d cycles, %0d entries freed in %0d cycles (%0.2f a cycle)",
               sacks, t_last_take - t_first + 1, qps * budget, t_done - t_first, free_rate);
      if (dut.u_ift.used_o != 0) fail("entries not freed after the SACKs");
      while (ift_credit != IftEntries && cycle - t_first < 20_000) @(posedge clk);
      $display("rate: every credit returned %0d cycles after the first SACK", cycle - t_first);
      if (sack_step >= 16 && free_rate < 1.0) begin
        fail($sformatf("%0.2f entries freed per cycle, at least 1 required", free_rate));
      end
      $display("rate: %0.3f SACKs taken per cycle", real'(sacks) / real'(t_last_take - t_first + 1));
      cfg_read(TblStats, int'(StatsDropRow), rsp);
      drops = drop_stats_t'(rsp.rdata[$bits(drop_stats_t)-1:0]);
      $display("drops: SACK closed %0d beyond %0d NACK %0d %0d other %0d tags %0d, header wait %0d",
               drops.sack_closed, drops.sack_beyond, drops.nack_lookup, drops.nack_apply,
               drops.hdr_other, drops.tags, drops.hdr_wait);
      if (rsp.err || drops.sack_closed != 0 || drops.sack_beyond != 0 || drops.hdr_other != 0 ||
          drops.tags != 0) begin
        fail("SACKs dropped in the rate test");
      end
      responder_off = 1'b0;
      for (int q = 0; q < qps; q++) begin
        r_cum[q] = s_next[q];
        r_placed[q] = s_next[q];
      end
      run_traffic(run_limit);
    end else if (test_name == "rtx_hold") begin
      // a retransmit committed and not yet framed holds the placed-through move
      hold_tags = 1'b1;
      send_quiet(10, 1'b0);
      inject_q.push_back(make_nack(0, 3, NackTrimmed, 0));
      while (rtx_open[0] == 0) @(posedge clk);
      repeat (20) @(posedge clk);
      inject_q.push_back(make_sack_at(0, 10, 10, 0, 64'h3FF, 1, mpr_max, 64));
      repeat (300) @(posedge clk);
      if (s_placed[0] != 0) fail("placed-through moved while a retransmit was unfinished");
      if (ift_credit != IftEntries) fail("entries not freed by the held SACK");
      hold_tags = 1'b0;
      repeat (100) @(posedge clk);
      if (s_placed[0] != 10) fail("placed-through not sent after the retransmit finished");
      // a retransmit sent back by the path stage holds nothing
      s_left[0] = 10;
      while (s_next[0] != 20 || cmd_q.size() != 0 || cmd_valid) @(posedge clk);
      repeat (30) @(posedge clk);
      nopath_ppm = 1_000_000;
      inject_q.push_back(make_nack(0, 13, NackTrimmed, 0));
      repeat (100) @(posedge clk);
      nopath_ppm = 0;
      hold_tags = 1'b1;
      inject_q.push_back(make_sack_at(0, 20, 20, 0, 64'hFFFFF, 2, mpr_max, 64));
      repeat (100) @(posedge clk);
      if (s_placed[0] != 20) fail("placed-through held by a retransmit that found no path");
      hold_tags = 1'b0;
      dead_qp = -1;
      r_cum[0] = 20;
      r_placed[0] = 20;
      run_traffic(run_limit);
    end else if (test_name == "rtx_reuse") begin
      // a packet-done event of a QP's previous connection must not release the next one's hold
      hold_tags = 1'b1;
      send_quiet(10, 1'b0);
      inject_q.push_back(make_nack(0, 3, NackTrimmed, 0));
      while (rtx_open[0] == 0) @(posedge clk);
      repeat (20) @(posedge clk);

      // close and reuse the QP while that retransmit is unfinished
      close_qp(0, ErrRemAccess, 1'b0);
      while (s_flushes[0] == 0) @(posedge clk);
      repeat (20) @(posedge clk);
      qp_reset(0);
      model_reset_qp(0);
      cfg_write_qp(0);
      qp_ready(0);
      s_left[0] = 0;
      repeat (20) @(posedge clk);
      hold_tags = 1'b0;
      while (tag_q.size() != 0) @(posedge clk);
      repeat (20) @(posedge clk);
      if (rtx_open[0] != 0) fail("the previous connection's retransmit is still open");

      // the new connection's retransmit must hold its placed-through move
      hold_tags = 1'b1;
      s_left[0] = 10;
      while (s_next[0] != 10 || cmd_q.size() != 0 || cmd_valid) @(posedge clk);
      repeat (30) @(posedge clk);
      inject_q.push_back(make_nack(0, 3, NackTrimmed, 0));
      while (rtx_open[0] == 0) @(posedge clk);
      repeat (20) @(posedge clk);
      inject_q.push_back(make_sack_at(0, 10, 10, 0, 64'h3FF, 1, mpr_max, 64));
      repeat (300) @(posedge clk);
      if (s_placed[0] != 0) fail("placed-through moved while the new retransmit was unfinished");
      if (ift_credit != IftEntries) fail("entries not freed by the held SACK");
      hold_tags = 1'b0;
      repeat (100) @(posedge clk);
      if (s_placed[0] != 10) fail("placed-through not sent after the retransmit finished");
      dead_qp = -1;
      r_cum[0] = 10;
      r_placed[0] = 10;
      run_traffic(run_limit);
    end else if (test_name == "flush_before_ready") begin
      // a flush held at the placed-through output while its QP is reset and made ready again
      automatic int edges_before;
      automatic int edge_psn;
      automatic longint stop;
      responder_off = 1'b1;
      send_quiet(10, 1'b1);
      hold_placed = 1'b1;
      for (int p = 1; p <= 8; p++) begin
        inject_q.push_back(make_sack_at(0, p, p, 0, '0, p, mpr_max, 64));
      end
      repeat (100) @(posedge clk);
      close_qp(0, ErrRemAccess, 1'b0);
      repeat (200) @(posedge clk);
      // the flush must still be in the tracker, behind the QP's queued move
      if (dut.u_engine.err_jobs_q == '0) fail("the flush left before the QP was reset");
      edges_before = edges_seen[0];
      send_qp_state(0, QpReset);
      send_qp_state(0, QpReady);
      repeat (300) @(posedge clk);
      if (edges_seen[0] != edges_before) fail("qp ready applied while its flush was held");
      hold_placed = 1'b0;
      stop = cycle + 2000;
      while ((flushes_seen[0] == 0 || edges_seen[0] == edges_before) && cycle < stop) @(posedge clk);
      if (flushes_seen[0] != 1) fail($sformatf("%0d flushes of the old connection", flushes_seen[0]));
      if (edges_seen[0] == edges_before) fail("qp ready not applied after the flush left");

      // the new connection must complete without a flush
      edge_psn = s_edge[0];
      model_reset_qp(0);
      s_edge[0] = edge_psn;
      s_ready[0] = 1'b1;
      s_left[0] = budget;
      responder_off = 1'b0;
      dead_qp = -1;
      run_traffic(run_limit);
    end else if (test_name == "late_marker") begin
      // the error marker waits in the command path while its QP is reset and made ready again
      automatic int edges_before;
      automatic int edge_psn;
      automatic longint stop;
      automatic tx_cmd_t marker;
      send_quiet(10, 1'b1);
      ack_everything();
      edges_before = edges_seen[0];
      s_closed[0] = 1'b1;
      s_code[0] = ErrRemAccess;
      push_qp_state(0, QpError, ErrRemAccess);
      send_qp_state(0, QpReset);
      send_qp_state(0, QpReady);
      repeat (300) @(posedge clk);
      if (edges_seen[0] != edges_before) fail("qp ready applied before its error marker arrived");
      marker = '0;
      marker.kind = CmdErr;
      marker.qp = '0;
      marker.imm_msn = ImmMsnW'(ErrRemAccess);
      cmd_q.push_back(marker);
      stop = cycle + 2000;
      while ((cmd_q.size() != 0 || cmd_valid || edges_seen[0] == edges_before) && cycle < stop) begin
        @(posedge clk);
      end
      repeat (100) @(posedge clk);
      if (edges_seen[0] == edges_before) fail("qp ready not applied after its error marker");
      if (flushes_seen[0] != 0) fail("the previous connection's marker flushed the new connection");

      // the new connection must complete without a flush
      edge_psn = s_edge[0];
      model_reset_qp(0);
      s_edge[0] = edge_psn;
      s_ready[0] = 1'b1;
      s_left[0] = budget;
      dead_qp = -1;
      run_traffic(run_limit);
    end else if (test_name == "reset_before_marker") begin
      // QP 0 is closed with packets in flight, and in most rounds its reset reaches the
      // tracker ahead of the marker, which waits behind old commits at the command input
      automatic int rounds = 12;
      automatic int edges_before;
      automatic int edge_psn;
      automatic int acked_before;
      automatic int acked_after;
      automatic int qp_acked;
      automatic int packets;
      automatic bit marker_first;
      automatic longint stop;
      responder_off = 1'b1;
      faults_off(1'b1);
      for (int round = 0; round < rounds; round++) begin
        marker_first = round % 4 == 3;
        packets = 150 + 17 * round;
        send_qp0(packets - 4, packets - 4);

        // some PSNs acknowledged and SACKed, so the free walk must skip them
        inject_q.push_back(make_sack_at(0, 5, 5, 64, 64'hF0F0_00FF, 1, mpr_max, 64));
        repeat (200) @(posedge clk);
        read_acked(0, qp_acked, acked_before);

        // four commits still wait at the command input ahead of the marker
        hold_cmds = !marker_first;
        s_left[0] = 4;
        while (s_next[0] != packets) @(posedge clk);
        edges_before = edges_seen[0];
        close_qp(0, ErrRemAccess, 1'b0);
        if (marker_first) begin
          stop = cycle + 3000;
          while (flushes_seen[0] == 0 && cycle < stop) @(posedge clk);
          if (flushes_seen[0] != 1) fail($sformatf("round %0d: no flush for the marker", round));
          send_qp_state(0, QpReset);
          push_qp_state(0, QpReady, ErrNone);
        end else begin
          send_qp_state(0, QpReset);
          push_qp_state(0, QpReady, ErrNone);
          repeat (300) @(posedge clk);
          if (edges_seen[0] != edges_before) begin
            fail($sformatf("round %0d: qp ready applied before the error marker", round));
          end
          hold_cmds = 1'b0;
        end
        stop = cycle + 3000;
        while (edges_seen[0] == edges_before && cycle < stop) @(posedge clk);
        if (edges_seen[0] == edges_before) fail($sformatf("round %0d: qp ready not applied", round));
        if (dut.u_engine.entries_used_i != 0 || dut.u_engine.blocks_used_i != 0) begin
          fail($sformatf("round %0d: qp ready applied with %0d entries and %0d blocks held", round,
                         dut.u_engine.entries_used_i, dut.u_engine.blocks_used_i));
        end
        if (flushes_seen[0] != (marker_first ? 1 : 0)) begin
          fail($sformatf("round %0d: %0d flushes from the tracker", round, flushes_seen[0]));
        end

        // every entry and block of the old connection back in the pool
        stop = cycle + 3000;
        while ((ift_credit != IftEntries || blk_credit != NumBlocks) && cycle < stop) begin
          @(posedge clk);
        end
        $display("round %0d: %0d packets, reset %0s the marker, credits %0d/%0d blocks %0d/%0d",
                 round, packets, marker_first ? "after" : "before", ift_credit, IftEntries,
                 blk_credit, NumBlocks);
        if (ift_credit != IftEntries || blk_credit != NumBlocks) begin
          fail($sformatf("round %0d: entries or blocks of the old connection not freed", round));
          break;
        end
        read_acked(0, qp_acked, acked_after);
        if (acked_after != acked_before) begin
          fail($sformatf("round %0d: %0d frees counted as acknowledged", round,
                         acked_after - acked_before));
        end
        if (qp_acked != 0) fail($sformatf("round %0d: new connection counts %0d acknowledged", round,
                                          qp_acked));

        edge_psn = s_edge[0];
        model_reset_qp(0);
        s_edge[0] = edge_psn;
        s_ready[0] = 1'b1;
        flushes_seen[0] = 0;
      end

      // the last connection must complete normally
      s_left[0] = budget;
      responder_off = 1'b0;
      dead_qp = -1;
      run_traffic(run_limit);
    end else if (test_name == "ecn_paths") begin
      // every acknowledgment names the paths of exactly the entries its SACK freed
      fixed_paths = 1;
      send_quiet(16, 1'b0);
      ack_log.delete();

      // whole pairs below the cumulative ack, an odd PSN alone and an even PSN alone
      inject_q.push_back(with_refl(with_ecn(make_sack_at(0, 4, 0, 0, 64'h120F, 1, mpr_max, 64), 3, 6),
                                   1'b1, 9));
      repeat (100) @(posedge clk);
      check_ack_refl(0, '{0, 1, 2, 3, 9, 12}, 3, 1'b1, 1'b1, 9);

      // an older SACK frees PSN 15 and reflects nothing
      inject_q.push_back(with_refl(make_sack_at(0, 4, 0, 0, 64'h8000, 0, mpr_max, 64), 1'b1, 20));
      repeat (100) @(posedge clk);
      check_ack_refl(0, '{15}, 0, 1'b0, 1'b0, 0);

      // a retransmit, then a newer SACK with the flag clear
      inject_q.push_back(make_nack(0, 5, NackTrimmed, 0));
      while (s_path[0][5] == 15) @(posedge clk);
      repeat (30) @(posedge clk);
      inject_q.push_back(with_refl(with_ecn(make_sack_at(0, 16, 16, 0, 64'hFFFF, 2, mpr_max, 64), 1,
                                            10), 1'b0, 33));
      repeat (100) @(posedge clk);
      check_ack_refl(0, '{4, 5, 6, 7, 8, 10, 11, 13, 14}, 1, 1'b1, 1'b0, 33);
      if (s_path[0][5] != 16) fail("the retransmit of psn 5 did not move to path 16");
      fixed_paths = 0;
      dead_qp = -1;
      r_cum[0] = 16;
      r_placed[0] = 16;
      run_traffic(run_limit);
    end else if (test_name == "resource_backoff") begin
      // resource NACKs of eight PSNs, four in one cycle and four spread over two ticks,
      // then again for the retransmits, with a stale NACK first
      // One round (rnr_rounds=1) ends inside the first ACK timeout when it is four
      // backoffs long, because the expiry's retransmit of PSN 0 would come with no
      // NACK waiting.
      send_quiet(8, 1'b1);
      rnr_check = 1'b1;
      rnr_late_max = -1_000_000;
      for (int p = 0; p < 4; p++) inject_q.push_back(make_nack(0, p, NackResource, 0));
      for (int p = 4; p < 8; p++) begin
        repeat (5 + 7 * p) @(posedge clk);
        inject_q.push_back(make_nack(0, p, NackResource, 0));
      end
      while ((rnr_offers < 8 || rtx_q.size() != 0 || cmd_q.size() != 0 || cmd_valid) &&
             cycle < 100_000)
        @(posedge clk);
      if (rnr_rounds > 1) begin
        repeat (30) @(posedge clk);
        inject_q.push_back(make_nack(0, 0, NackResource, 0));
        repeat (5 * tick_cycles) @(posedge clk);
        for (int p = 7; p >= 0; p--) begin
          inject_q.push_back(make_nack(0, p, NackResource, 1));
          repeat (1 + 3 * p) @(posedge clk);
        end
        while (rnr_offers < 16 && cycle < 100_000) @(posedge clk);
      end
      repeat ((ack_timeout / 4 + 4) * tick_cycles) @(posedge clk);
      rnr_check = 1'b0;
      if (rnr_offers != 8 * rnr_rounds) begin
        fail($sformatf("%0d offers after %0d resource NACKs", rnr_offers, 8 * rnr_rounds));
      end
      if (rnr_taken.size() != 0) fail($sformatf("%0d resource NACKs never offered", rnr_taken.size()));
      if (s_closed[0]) fail("qp 0 closed during the resource NACKs");
      $display("resource NACK to offer: %0d offers, latest %0d cycles after Q ticks and 16 per offer ahead",
               rnr_offers, rnr_late_max);
      inject_q.push_back(make_sack_at(0, 8, 8, 0, 64'hFF, 1, mpr_max, 64));
      repeat (100) @(posedge clk);
      dead_qp = -1;
      r_cum[0] = 8;
      r_placed[0] = 8;
      run_traffic(run_limit);
    end else if (test_name == "pkt_reuse") begin
      // QP 0 uses every entry with a long packet timeout and its peer acknowledges them,
      // then QP 1, whose peer does not answer, reuses entries whose nodes may still wait
      // in the slots of QP 0's deadlines, with a short packet timeout
      faults_off(1'b1);
      dead_qp = -1;
      for (int q = 1; q < qps; q++) s_left[q] = 0;
      s_left[0] = IftEntries + 64;
      traffic_on = 1'b1;
      while (s_next[0] != IftEntries + 64 || cmd_q.size() != 0 || cmd_valid) @(posedge clk);
      while (ift_credit != IftEntries && cycle < 200_000) @(posedge clk);
      reuse_check = 1'b1;
      reuse_offers = 0;
      dead_qp = 1;
      s_left[1] = 16;
      while ((s_next[1] != 16 || cmd_q.size() != 0 || cmd_valid) && cycle < 200_000) @(posedge clk);
      while (reuse_offers < 16 && cycle < reuse_commit_at[15] + 2 * WheelSlots * tick_cycles)
        @(posedge clk);
      reuse_check = 1'b0;
      if (reuse_offers != 16) fail($sformatf("%0d of 16 qp 1 PSNs offered", reuse_offers));
      dead_qp = -1;
      run_traffic(run_limit);
    end else if (test_name == "ack_restart") begin
      // an ACK expiry, then progress four ticks later, whose restart must come a full
      // timeout after the SACK; then a second expiry, a SACK that leaves the QP idle and
      // a data commit four ticks after the expiry, which must arm a full timeout too
      longint at;
      send_quiet(8, 1'b1);
      next_probe(cycle + longint'(4 * ack_timeout) * tick_cycles, at);
      if (at < 0) fail("no ACK expiry after eight packets with no SACK");
      repeat (4 * tick_cycles) @(posedge clk);
      inject_q.push_back(make_sack_at(0, 1, 1, 0, 64'h1, 1, mpr_max, 64));
      while (inject_q.size() != 0 || hdr_valid) @(posedge clk);
      next_probe(cycle + longint'(4 * ack_timeout) * tick_cycles, at);
      check_ack_restart("SACK that made progress", sack_at, at);
      repeat (2 * tick_cycles) @(posedge clk);
      inject_q.push_back(make_sack_at(0, 8, 8, 0, 64'hFF, 2, mpr_max, 64));
      r_cum[0] = 8;
      r_placed[0] = 8;
      repeat (2 * tick_cycles) @(posedge clk);
      send_more(1);
      next_probe(cycle + longint'(4 * ack_timeout) * tick_cycles, at);
      check_ack_restart("data commit of an idle QP", data_at, at);
      if (s_closed[0]) fail("qp 0 closed during the ACK restarts");
      inject_q.push_back(make_sack_at(0, 9, 9, 0, 64'h1FF, 3, mpr_max, 64));
      repeat (100) @(posedge clk);
      dead_qp = -1;
      r_cum[0] = 9;
      r_placed[0] = 9;
      run_traffic(run_limit);
    end else if (test_name == "ack_race") begin
      // SACKs that each move the cumulative ack by one, timed around the ACK deadline
      // so that expiries and SACKs meet in the engine
      send_quiet(64, 1'b1);
      race_last_take = -1;
      race_issued_take = -2;
      race_worst = 0;
      race_on = 1'b1;
      for (int k = 1; k <= 60; k++) begin
        inject_q.push_back(make_sack_at(0, k, k, 0, (64'd1 << k) - 1, k, mpr_max, 64));
        while (inject_q.size() != 0) @(posedge clk);
        repeat (ack_timeout * tick_cycles + (k % 16) - 8) @(posedge clk);
      end
      repeat (20) @(posedge clk);
      race_on = 1'b0;
      $display("ACK race: %0d probes within one timeout of a SACK, %0d checked, latest %0d cycles",
               race_late, race_checked, race_worst);
      if (race_checked == 0) fail("no ACK expiry met a SACK that made progress");
      if (s_closed[0]) fail("qp 0 closed during the ACK race");
      inject_q.push_back(make_sack_at(0, 64, 64, 0, '1, 61, mpr_max, 64));
      repeat (100) @(posedge clk);
      dead_qp = -1;
      r_cum[0] = 64;
      r_placed[0] = 64;
      run_traffic(run_limit);
    end else if (test_name == "offers_ahead") begin
      // with the output held, the search builds two offers and trimmed NACKs four, and
      // a NACK of the attempt before a built offer is dropped
      automatic int trims_before;
      cfg_rsp_t rsp;
      drop_stats_t drops;
      send_quiet(10, 1'b1);
      hold_retx = 1'b1;
      retx_log_psn.delete();
      for (int p = 0; p < 10; p++) inject_q.push_back(make_nack(0, p, NackResource, 0));
      repeat ((ack_timeout / 4 + 1) * tick_cycles + 200) @(posedge clk);
      trims_before = trims_seen;
      for (int p = 0; p < 10; p++) inject_q.push_back(make_nack(0, p, NackTrimmed, 0));
      repeat (100) @(posedge clk);
      if (trims_seen - trims_before != 4) begin
        fail($sformatf("%0d trimmed NACKs applied with the output held, 4 expected",
                       trims_seen - trims_before));
      end
      cfg_read(TblStats, int'(StatsDropRow), rsp);
      drops = drop_stats_t'(rsp.rdata[$bits(drop_stats_t)-1:0]);
      if (drops.nack_apply != 2) begin
        fail($sformatf("%0d NACKs of an attempt before a built offer dropped, 2 expected",
                       drops.nack_apply));
      end
      if (retx_log_psn.size() != 0) fail("offer taken while the output was held");
      hold_retx = 1'b0;
      repeat (400) @(posedge clk);
      if (trims_seen - trims_before != 8) begin
        fail($sformatf("%0d trimmed NACKs applied after the output was released, 8 expected",
                       trims_seen - trims_before));
      end
      begin
        automatic int expected[10] = '{0, 2, 3, 4, 5, 6, 7, 8, 9, 1};
        if (retx_log_psn.size() != 10) begin
          fail($sformatf("%0d offers after the release, 10 expected", retx_log_psn.size()));
        end else begin
          for (int i = 0; i < 10; i++) begin
            if (retx_log_psn[i] != expected[i]) begin
              fail($sformatf("offer %0d was psn %0d, expected %0d", i, retx_log_psn[i],
                             expected[i]));
            end
          end
        end
      end
      $display("offers ahead: %0d offers after the release, %p", retx_log_psn.size(),
               retx_log_psn);
      inject_q.push_back(make_sack_at(0, 10, 10, 0, 64'h3FF, 1, mpr_max, 64));
      repeat (100) @(posedge clk);
      dead_qp = -1;
      r_cum[0] = 10;
      r_placed[0] = 10;
      run_traffic(run_limit);
    end else if (test_name == "nack_unknown") begin
      // NACKs whose reason is none of the four change nothing and count once each as
      // dropped at apply
      cfg_rsp_t rsp;
      drop_stats_t drops;
      automatic int reasons[$] = '{0, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
      automatic int trims_before;
      send_quiet(8, 1'b1);
      retx_log_psn.delete();
      trims_before = trims_seen;
      foreach (reasons[i]) begin
        inject_q.push_back(make_nack(0, 3, nack_reason_e'(reasons[i]), 0));
        repeat (40) @(posedge clk);
      end
      repeat (100) @(posedge clk);
      cfg_read(TblStats, int'(StatsDropRow), rsp);
      drops = drop_stats_t'(rsp.rdata[$bits(drop_stats_t)-1:0]);
      if (drops.nack_apply != 12 || drops.nack_lookup != 0) begin
        fail($sformatf("%0d NACKs dropped at apply and %0d at lookup, 12 and 0 expected",
                       drops.nack_apply, drops.nack_lookup));
      end
      if (retx_log_psn.size() != 0) fail("a NACK of no known reason was offered");
      if (s_closed[0] || errors_seen != 0) fail("a NACK of no known reason raised an error");
      if (trims_seen != trims_before) fail("a NACK of no known reason sent a path report");
      inject_q.push_back(make_nack(0, 3, NackTrimmed, 0));
      repeat (100) @(posedge clk);
      if (retx_log_psn.size() != 1 || retx_log_psn[0] != 3) fail("the trimmed NACK after them was not offered");
      inject_q.push_back(make_sack_at(0, 8, 8, 0, 64'hFF, 1, mpr_max, 64));
      repeat (100) @(posedge clk);
      dead_qp = -1;
      r_cum[0] = 8;
      r_placed[0] = 8;
      run_traffic(run_limit);
    end else if (test_name == "offer_error") begin
      // every QP holds pending PSNs behind a held output; each time one offer is let
      // go, the QP whose search starts next gets an access NACK from four cycles before
      // to three after
      automatic int trials = 0;
      faults_off(1'b1);
      responder_off = 1'b1;
      for (int q = 0; q < qps; q++) s_left[q] = 4;
      traffic_on = 1'b1;
      begin
        automatic bit sent;
        do begin
          @(posedge clk);
          sent = cmd_q.size() == 0 && !cmd_valid;
          for (int q = 0; q < qps; q++) if (s_next[q] != 4) sent = 1'b0;
        end while (!sent);
      end
      repeat (30) @(posedge clk);
      hold_retx = 1'b1;
      search_watch = 1'b1;
      for (int q = 0; q < qps; q++) begin
        inject_q.push_back(make_nack(q, 0, NackResource, 0));
        inject_q.push_back(make_nack(q, 1, NackResource, 0));
      end
      repeat ((ack_timeout / 4 + 1) * tick_cycles + 400) @(posedge clk);
      for (int t = 0; t < qps - 2; t++) begin
        automatic int head;
        @(posedge clk);
        head = int'(dut.u_retx.qp_head);
        if (!dut.u_retx.qp_valid || err_seen[head] || s_closed[head]) continue;
        if (t % 8 < 4) begin
          inject_q.push_back(make_nack(head, 1, NackAccess, 0));
          repeat (4 - t % 8) @(posedge clk);
          hold_retx = 1'b0;
          @(posedge clk);
          hold_retx = 1'b1;
        end else begin
          hold_retx = 1'b0;
          @(posedge clk);
          hold_retx = 1'b1;
          repeat (t % 8 - 4) @(posedge clk);
          inject_q.push_back(make_nack(head, 1, NackAccess, 0));
        end
        trials++;
        repeat (60) @(posedge clk);
      end
      hold_retx = 1'b0;
      repeat (500) @(posedge clk);
      search_watch = 1'b0;
      $display("offer error: %0d trials, searches stopped by the error at the QP pass %0d, block pass %0d, PSN pass %0d",
               trials, search_err_qp, search_err_blk, search_err_psn);
      if (search_err_blk == 0 || search_err_psn == 0) fail("no offer search met an error at its block or PSN pass");
      for (int q = 0; q < qps; q++) begin
        r_cum[q] = 4;
        r_placed[q] = 4;
        if (!s_closed[q]) inject_q.push_back(make_sack_at(q, 4, 4, 0, 64'hF, 1, mpr_max, 64));
      end
      repeat (200) @(posedge clk);
      responder_off = 1'b0;
      run_traffic(run_limit);
    end else if (test_name == "nack_reasons") begin
      // one NACK of each reason at rest, with a different count per reason
      run_traffic(run_limit);
      inject_q.push_back(make_nack(0, 0, NackTrimmed, 0));
      repeat (2) inject_q.push_back(make_nack(3, 1, NackResource, 0));
      repeat (3) inject_q.push_back(make_nack(1, 2, NackAccess, 0));
      inject_q.push_back(make_nack(2, 3, NackRemoteErr, 0));
      traffic_on = 1'b1;
      while (inject_q.size() != 0 || hdr_valid) @(posedge clk);
      repeat (200) @(posedge clk);
      run_traffic(run_limit);
      if (!s_closed[2] || s_code[2] != ErrRemOp) fail("remote-error NACK did not raise ErrRemOp");
      for (int q = 0; q < qps; q++) begin
        if (q != 2 && s_closed[q]) fail($sformatf("qp %0d closed by a NACK of an acked psn", q));
      end
    end else begin
      if (reset_at > 0) begin
        traffic_on = 1'b1;
        repeat (reset_at) @(posedge clk);
        do_reset(3);
        bring_up();
      end
      run_traffic(run_limit);
    end

    if (!quiet()) begin
      fail($sformatf(
           "not at rest after %0d cycles: credits %0d/%0d blocks %0d/%0d",
           run_limit,
           ift_credit,
           IftEntries,
           blk_credit,
           NumBlocks
           ));
      for (int q = 0; q < qps; q++) begin
        $display("qp %0d next %0d placed %0d left %0d closed %0d flushes %0d rcum %0d", q,
                 s_next[q], s_placed[q], s_left[q], s_closed[q], s_flushes[q], r_cum[q]);
      end
    end
    final_checks();
    if (dead_qp >= 0 && !(s_closed[dead_qp] && s_code[dead_qp] == ErrRetryExc)) begin
      fail($sformatf("dead peer on qp %0d did not reach the retry limit", dead_qp));
    end
    if (lose_final && probes == 0) fail("no reliability probe with the final SACK lost");
    if (placed_stall_len > 0) begin
      $display("placed-through output held %0d cycles: %0d commands and %0d headers taken, longest waits %0d and %0d cycles, up to %0d QPs with a move queued",
               placed_stall_len, stall_cmds, stall_hdrs, stall_cmd_wait_max, stall_hdr_wait_max,
               dirty_max);
      if (stall_cmds == 0 || stall_hdrs == 0) fail("an input stopped while the placed-through output was held");
      if (stall_cmd_wait_max > 200 || stall_hdr_wait_max > 200) begin
        fail("an input waited more than 200 cycles while the placed-through output was held");
      end
      if (dirty_max < 2) fail("no placed-through moves waited for the output");
    end
    if (rd_check) begin
      $display("read port: %0d reads checked, %0d met an event of their own cycle", rd_checks,
               rd_same_cycle);
      if (rd_same_cycle == 0) fail("no read of the in-flight state met an event of its own cycle");
    end
    $display("cycles %0d probes %0d timeouts %0d trims %0d errors %0d retransmits %0d", cycle,
             probes, timeouts_seen, trims_seen, errors_seen, retx_log_psn.size());
    finish_test();
  end

endmodule
