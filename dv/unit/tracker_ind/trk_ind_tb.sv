`include "lug_assert.svh"

module trk_ind_tb;
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tb_pkg::*;

  localparam int MaxQps = 16;
  localparam logic [CfgIndexW-1:0] UnitRow = 20'h80000;

  localparam longint TrimAnswerCycles = 2000;
  localparam longint RtxRaceCycles = 32;
  localparam longint RnrEndCycles = 100;
  localparam longint GateGraceCycles = 200;

  // port timing of the tracker chapter
  localparam longint ProbeAfterSack = 16;
  localparam longint SackWaitFree = 8;
  localparam int OffersBuilt = 6;
  localparam int AckRefs = 32;

  typedef enum int {
    RefArm,
    RefProgress,
    RefProbe
  } ack_ref_e;

  typedef enum int {
    FateDeliver,
    FateDrop,
    FateTrim,
    FateResource,
    FateAccess,
    FateTrimOnce
  } fate_e;

  typedef enum int {
    EvArrive,
    EvHeader
  } fab_kind_e;

  typedef struct {
    fab_kind_e           kind;
    int                  slot;
    int                  life;
    logic [PsnW-1:0]     psn;
    logic [AttemptW-1:0] attempt;
    logic [TsW-1:0]      ts;
    logic [EvW-1:0]      ev;
    rx_hdr_t             hdr;
  } fab_ev_t;

  typedef struct {
    int                   len;
    logic [PsnW-1:0]      last_psn;
    bit                   first;
    bit                   last;
    logic [MsgW-1:0]      msg;
    logic [MsgLenW-1:0]   offset;
    logic [ImmMsnW-1:0]   imm_msn;
    bit                   live;
    bit                   by_sack;
    longint               freed_at;
    int                   attempt;
    int                   losses;
    logic [63:0]          paths;
    logic [LineW-1:0]     line;
    logic [LapW-1:0]      lap;
    logic [PlaneIdxW-1:0] plane;
    logic [EvW-1:0]       ev;
    logic [LineW-1:0]     prev_line;
    logic [LapW-1:0]      prev_lap;
    logic [PlaneIdxW-1:0] prev_plane;
    logic [EvW-1:0]       prev_ev;
    bit                   ift_known;
    logic [IftW-1:0]      ift;
    logic [IftGenW-1:0]   gen;
    int                   want_attempt;
    bit                   unsent;
    longint               ret_mark;
    longint               blk_mark;
    longint               free_mark;
    longint               sack_id;
    bit                   by_cum;
    longint               tx_at;
    longint               prev_tx_at;
    longint               rtx_at;
    logic [PathW-1:0]     tx_path;
  } pkt_t;

  typedef struct {
    int                 kind;
    int                 slot;
    logic [CfgRowW-1:0] data;
    bit                 err;
    longint             issued;
  } cfg_exp_t;

  typedef struct {
    logic [PsnW-1:0] edge_psn;
    logic [15:0]     imm;
  } edge_exp_t;

  typedef struct {
    longint         now;
    logic [TsW-1:0] base;
    logic [15:0]    ecn;
    logic [15:0]    pkts;
    logic [7:0]     bp;
  } rtt_exp_t;

  typedef struct {
    bit               marked;
    logic [PathW-1:0] path;
  } refl_exp_t;

  typedef struct {
    longint due;
    retx_t  offer;
    int     slot;
    int     life;
  } rtx_job_t;

  // clock, reset and time
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [TsW-1:0] now_q = '0;
  longint cycle = 0;

  always #5 clk_i = ~clk_i;

  // dut ports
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
  logic retx_decline;
  logic retx_decline_want;
  retx_t retx;
  logic path_gate_valid;
  logic path_gate_ready;
  gate_evt_t path_gate;
  logic edge_valid;
  logic edge_ready;
  edge_evt_t edge_evt;
  logic release_valid;
  logic release_ready;
  release_req_t release_req;
  logic [1:0] ift_ret;
  logic [1:0] blk_ret;
  logic ctrl_valid;
  logic ctrl_ready;
  ctrl_req_t ctrl;
  logic placed_valid;
  logic placed_ready;
  placed_evt_t placed_evt;
  logic ack_valid;
  logic ack_ready;
  ack_evt_t ack_evt;
  logic path_valid;
  logic path_ready;
  path_evt_t path_evt;
  logic err_valid;
  logic err_ready;
  err_req_t err;

  // the scheduler declines only an offer it is shown
  assign retx_decline = retx_valid && retx_decline_want;

  lug_tracker u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now_q),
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
      .retx_ready_i      (retx_ready),
      .retx_decline_i    (retx_decline),
      .retx_o            (retx),
      .path_gate_valid_i (path_gate_valid),
      .path_gate_ready_o (path_gate_ready),
      .path_gate_i       (path_gate),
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
      .placed_evt_o      (placed_evt),
      .ack_evt_valid_o   (ack_valid),
      .ack_evt_ready_i   (ack_ready),
      .ack_evt_o         (ack_evt),
      .path_evt_valid_o  (path_valid),
      .path_evt_ready_i  (path_ready),
      .path_evt_o        (path_evt),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .err_o             (err)
  );

  lug_tb_watchdog #(.DefaultCycles(400_000)) u_watchdog (.clk_i(clk_i));

  // output handshakes
  `LUG_ASSERT(retx_stable, retx_valid && !retx_ready && !retx_decline |=> retx_valid && $stable
                           (retx))
  `LUG_ASSERT(edge_stable, edge_valid && !edge_ready |=> edge_valid && $stable(edge_evt))
  `LUG_ASSERT(release_stable, release_valid && !release_ready |=> release_valid && $stable
                              (release_req))
  `LUG_ASSERT(ctrl_stable, ctrl_valid && !ctrl_ready |=> ctrl_valid && $stable(ctrl))
  `LUG_ASSERT(placed_stable, placed_valid && !placed_ready |=> placed_valid && $stable(placed_evt))
  `LUG_ASSERT(ack_stable, ack_valid && !ack_ready |=> ack_valid && $stable(ack_evt))
  `LUG_ASSERT(path_stable, path_valid && !path_ready |=> path_valid && $stable(path_evt))
  `LUG_ASSERT(err_stable, err_valid && !err_ready |=> err_valid && $stable(err))

  // test settings
  string test_name;
  lug_tb_rng rng;
  int num_qps;
  int packets_target;
  int drop_ppm;
  int trim_ppm;
  int nopath_ppm;
  int bp_ppm;
  int in_gap_ppm;
  int sack_drop_ppm;
  int sack_dup_ppm;
  int data_delay_max;
  int sack_delay_max;
  int commit_ppm;
  int mpr_change_ppm;
  int sack_every;
  int sack_timeout;
  int hdr_backlog;
  longint hdr_busy_cycles;
  longint hdr_busy_taken;
  longint reset_at;
  int pkt_timer_on;
  int ack_timeout_ticks;
  int pkt_timeout_ticks;
  int retry_limit;
  int rnr_limit;
  int mpr_max_blocks;
  bit check_no_offer;
  bit responder_hold;
  bit retx_hold;
  bit retx_hold_used;
  logic [PsnW-1:0] offer_order[$];
  int trace_qp;
  int forge_ppm;
  bit check_refl;
  int decline_ppm;
  int gate_ppm;
  bit gate_hold;
  bit hold_decline;

  // directed races
  int placed_cap[MaxQps];
  bit sack_mute[MaxQps];
  int ack_override[MaxQps];
  int pkt_override[MaxQps];
  bit race_on;
  int race_plan;
  int race_slot;
  longint race_release_at;
  int race_hold_max;
  longint race_commit_at[MaxQps];
  int race_hist[4];
  bit stale_on;
  bit burst_hold;
  bit burst_sack_outputs;
  longint hdr_cur_at;
  longint stale_candidates;
  longint stale_reused;
  longint stale_offers;
  longint in_use_max;
  int filler_psns;
  bit stale_fill;

  // per-QP state: scheduler, tracker reference and responder
  logic [QpW-1:0] qp_of[MaxQps];
  int slot_of[int];
  int life[MaxQps];
  bit ready[MaxQps];
  bit tracker_closed[MaxQps];
  bit sched_closed[MaxQps];
  bit flush_seen[MaxQps];
  longint flush_at[MaxQps];
  bit err_seen[MaxQps];
  err_code_e err_code_seen[MaxQps];
  int allowed_err[MaxQps];
  int needed_err[MaxQps];

  logic [PsnW-1:0] s_next[MaxQps];
  logic [PsnW-1:0] s_edge[MaxQps];
  bit s_edge_seen[MaxQps];
  bit s_need_block[MaxQps];
  int s_msg_left[MaxQps];
  logic [PsnW-1:0] s_msg_last[MaxQps];
  logic [MsgW-1:0] s_msg_id[MaxQps];
  int s_msg_len[MaxQps];
  int s_msg_index[MaxQps];
  bit s_msg_imm[MaxQps];
  logic [ImmMsnW-1:0] s_imm_msn[MaxQps];
  int s_mtu[MaxQps];

  logic [PsnW-1:0] m_next[MaxQps];
  logic [PsnW-1:0] m_cum[MaxQps];
  logic [PsnW-1:0] m_placed[MaxQps];
  logic [PsnW-1:0] m_edge[MaxQps];
  logic [MprBlkW-1:0] m_mpr[MaxQps];
  logic [15:0] m_imm[MaxQps];
  logic [SackSeqW-1:0] m_seq[MaxQps];
  bit m_seq_valid[MaxQps];
  int m_rnr[MaxQps];
  edge_exp_t exp_edge[MaxQps][$];
  logic [PsnW-1:0] exp_placed[MaxQps][$];
  rtt_exp_t exp_rtt[MaxQps][$];
  refl_exp_t exp_refl[MaxQps][$];
  longint refl_seen[MaxQps];
  longint refl_newest[MaxQps];
  logic [PsnW-1:0] blocks[MaxQps][$];
  longint acked_bytes_model[MaxQps];
  longint acked_bytes_seen[MaxQps];
  longint acked_pkts_model[MaxQps];
  longint flushed_pkts_model[MaxQps];
  int rtx_committed[MaxQps];
  int rtx_matched[MaxQps];
  int rtx_racy[MaxQps];
  int rtx_sent_total[MaxQps];
  int rtx_cum_offers[MaxQps];
  int rtx_nopath_offers[MaxQps];
  int rtx_other_offers[MaxQps];
  int nopath_owed[longint];
  int nacks_sent[MaxQps][5];
  int nacks_applied[MaxQps][5];
  int probes_seen[MaxQps];
  longint probe_times[MaxQps][$];
  int trims_expected[MaxQps];
  int trims_seen[MaxQps];
  int trims_racy[MaxQps];
  int trims_maybe[MaxQps];
  int rnr_racy[MaxQps];
  longint rnr_round_at[MaxQps];
  bit gate_closed[MaxQps];
  longint gate_changed_at[MaxQps];
  longint gate_open_due[MaxQps];
  int declines[MaxQps];
  longint declined_at;
  retx_t declined;
  int gate_closes;
  int offers_closed;
  gate_evt_t gate_q[$];
  int rnr_band[MaxQps];
  longint last_progress[MaxQps];
  bit ack_armed[MaxQps];
  longint ack_ref[MaxQps][$];
  ack_ref_e ack_ref_kind[MaxQps][$];
  longint ack_ref_id[MaxQps][$];
  longint ack_ref_held[MaxQps][$];
  logic [PlaneIdxW-1:0] last_plane[MaxQps];
  logic [EvW-1:0] last_ev[MaxQps];
  // older candidates for the last transmission, behind retransmit commits that
  // raced the free of their entry
  logic [PlaneIdxW+EvW-1:0] last_alts[MaxQps][$];
  logic [PlaneIdxW+EvW-1:0] alt_cur[longint][$];
  logic [PlaneIdxW+EvW-1:0] alt_prev[longint][$];
  longint rtx_stale = 0;
  longint rtx_racing = 0;
  longint rtx_racing_max = -1;
  longint rtx_stale_min = -1;
  longint probes_on_alt = 0;
  longint sack_open[MaxQps][$];

  logic [PsnW-1:0] r_cum[MaxQps];
  logic [PsnW-1:0] r_placed[MaxQps];
  logic [SackSeqW-1:0] r_seq[MaxQps];
  logic [7:0] r_mpr[MaxQps];
  logic [15:0] r_imm[MaxQps];
  int r_since[MaxQps];
  int r_thresh[MaxQps];
  bit r_unreported[MaxQps];
  longint r_change_at[MaxQps];
  logic [TsW-1:0] r_newest_ts[MaxQps];
  logic [EvW-1:0] r_newest_ev[MaxQps];
  bit r_silent[MaxQps];

  pkt_t pkts[longint];
  bit recv[longint];
  fate_e fate_of[longint];
  longint nack_at[longint];
  longint trim_wait[longint];
  longint rnr_at[longint];
  int trim_wait_attempt[longint];

  // shared counters
  longint ift_alloc;
  longint ift_freeable;
  longint ift_returned;
  longint blk_alloc;
  longint blk_freeable;
  longint blk_returned;
  int ift_credit;
  int blk_credit;
  longint data_commits;
  longint sacks_accepted;
  int errors_seen;
  longint line_pos;
  longint last_activity;
  bit traffic_on;
  bit draining;
  longint rnr_min_delay;
  longint nack_latency_max;
  longint latency_start;
  bit latency_armed;
  int retx_drops;
  longint forged_sent;
  longint placed_merged;
  longint beyond_model;
  longint beyond_maybe;

  // channel queues
  tx_cmd_t cmd_q[$];
  rx_hdr_t hdr_q[$];
  int hdr_slot_q[$];
  longint hdr_at_q[$];
  cfg_req_t cfg_q[$];
  cfg_exp_t cfg_pending[$];
  cfg_exp_t cfg_exp_q[$];
  qp_state_evt_t qp_evt_q[$];
  rtx_job_t rtx_jobs[$];
  fab_ev_t fab[longint][$];

  localparam int CfgWrite = 0;
  localparam int CfgQpcRead = 1;
  localparam int CfgStatsQp = 2;
  localparam int CfgStatsUnit = 3;
  localparam int CfgExpectErr = 4;
  localparam int CfgStatsDrops = 5;

  // helpers
  function automatic longint key(int slot, logic [PsnW-1:0] psn);
    return (longint'(slot) << 32) | longint'(psn);
  endfunction

  function automatic bit committed(int slot, logic [PsnW-1:0] psn);
    return pkts.exists(key(slot, psn));
  endfunction

  function automatic int pick(int low, int high);
    return int'(rng.between(low, high));
  endfunction

  function automatic bit chance(int ppm);
    return rng.chance(ppm);
  endfunction

  function automatic qpc_t make_qpc(int slot);
    qpc_t qpc;
    qpc = '0;
    qpc.dest_qpn = 24'(pick(16, 4000));
    qpc.mtu = mtu_e'(pick(0, 2));
    qpc.pkt_timer_en = pkt_timer_on == 2 ? logic'(pick(0, 1)) : logic'(pkt_timer_on);
    if (pkt_override[slot] >= 0) qpc.pkt_timer_en = logic'(pkt_override[slot]);
    qpc.peer = 16'(pick(0, 31));
    qpc.retry_limit = 4'(retry_limit);
    qpc.mpr_max_blocks = 5'(mpr_max_blocks);
    qpc.imm_ring_log2 = 4'(pick(1, 8));
    qpc.quantum = 16'(pick(0, 100));
    qpc.rx_base = {$urandom, $urandom};
    qpc.pkt_timeout = 16'(pkt_timeout_ticks);
    qpc.ack_timeout = 16'(ack_override[slot] > 0 ? ack_override[slot] : ack_timeout_ticks);
    qpc.resource_retry_limit = 8'(rnr_limit);
    qpc.init_window_kb = 16'(pick(0, 64));
    return qpc;
  endfunction

  function automatic logic [CfgRowW-1:0] qpc_kept(qpc_t qpc);
    qpc_t kept;
    kept = '0;
    kept.pkt_timer_en = qpc.pkt_timer_en;
    kept.retry_limit = qpc.retry_limit;
    kept.mpr_max_blocks = qpc.mpr_max_blocks;
    kept.imm_ring_log2 = qpc.imm_ring_log2;
    kept.pkt_timeout = qpc.pkt_timeout;
    kept.ack_timeout = qpc.ack_timeout;
    kept.resource_retry_limit = qpc.resource_retry_limit;
    return CfgRowW'(kept);
  endfunction

  qpc_t ctx[MaxQps];

  function automatic void cfg_push(cfg_req_t req, cfg_exp_t expect_rsp);
    cfg_q.push_back(req);
    cfg_pending.push_back(expect_rsp);
  endfunction

  function automatic void cfg_write_qpc(int slot);
    cfg_req_t req;
    cfg_exp_t e;
    ctx[slot] = make_qpc(slot);
    req = '0;
    req.unit = UnitTracker;
    req.write = 1'b1;
    req.table_id = TblQpc;
    req.index = CfgIndexW'(qp_of[slot]);
    req.wdata = CfgRowW'(ctx[slot]);
    e = '{kind: CfgWrite, slot: slot, data: '0, err: 1'b0, issued: 0};
    cfg_push(req, e);
  endfunction

  function automatic void cfg_read(logic [CfgTableW-1:0] table_id, logic [CfgIndexW-1:0] index,
                                   bit write, int kind, int slot, logic [CfgRowW-1:0] data,
                                   bit expect_err);
    cfg_req_t req;
    cfg_exp_t e;
    req = '0;
    req.unit = UnitTracker;
    req.write = write;
    req.table_id = table_id;
    req.index = index;
    req.wdata = {16{$urandom}};
    e = '{kind: kind, slot: slot, data: data, err: expect_err, issued: 0};
    cfg_push(req, e);
  endfunction

  // reference model: initial state of a QP made ready
  function automatic void model_ready(int slot);
    logic [MprBlkW-1:0] mpr;
    mpr = clamp_tb(8'(ctx[slot].mpr_max_blocks));
    ready[slot] = 1;
    tracker_closed[slot] = 0;
    sched_closed[slot] = 0;
    flush_seen[slot] = 0;
    err_seen[slot] = 0;
    m_next[slot] = '0;
    m_cum[slot] = '0;
    m_placed[slot] = '0;
    m_mpr[slot] = mpr;
    m_edge[slot] = PsnW'(mpr) << BlockPsnW;
    m_imm[slot] = 16'(1) << ctx[slot].imm_ring_log2;
    m_seq_valid[slot] = 0;
    m_seq[slot] = '0;
    m_rnr[slot] = 0;
    exp_edge[slot].delete();
    exp_edge[slot].push_back('{edge_psn: m_edge[slot], imm: m_imm[slot]});
    exp_placed[slot].delete();
    exp_rtt[slot].delete();
    exp_refl[slot].delete();
    sack_open[slot].delete();
    refl_seen[slot] = 0;
    refl_newest[slot] = 0;
    blocks[slot].delete();
    acked_bytes_model[slot] = 0;
    acked_bytes_seen[slot] = 0;
    acked_pkts_model[slot] = 0;
    flushed_pkts_model[slot] = 0;
    rtx_committed[slot] = 0;
    rtx_matched[slot] = 0;
    rtx_racy[slot] = 0;
    rtx_sent_total[slot] = 0;
    rtx_cum_offers[slot] = 0;
    rtx_nopath_offers[slot] = 0;
    rtx_other_offers[slot] = 0;
    for (int r = 0; r < 5; r++) begin
      nacks_sent[slot][r] = 0;
      nacks_applied[slot][r] = 0;
    end
    probes_seen[slot] = 0;
    probe_times[slot].delete();
    trims_expected[slot] = 0;
    trims_seen[slot] = 0;
    trims_racy[slot] = 0;
    trims_maybe[slot] = 0;
    rnr_racy[slot] = 0;
    rnr_band[slot] = 0;
    rnr_round_at[slot] = -1;
    gate_closed[slot] = 0;
    gate_changed_at[slot] = cycle;
    gate_open_due[slot] = -1;
    declines[slot] = 0;
    last_progress[slot] = cycle;
    ack_armed[slot] = 0;
    last_plane[slot] = '0;
    last_ev[slot] = '0;
    last_alts[slot].delete();
    ack_ref[slot].delete();
    ack_ref_kind[slot].delete();
    ack_ref_id[slot].delete();
    ack_ref_held[slot].delete();
    ack_restart(slot, RefArm, cycle, -1);
    s_next[slot] = '0;
    s_edge[slot] = '0;
    s_edge_seen[slot] = 0;
    s_need_block[slot] = 1;
    s_msg_left[slot] = 0;
    s_imm_msn[slot] = '0;
    s_mtu[slot] = int'(mtu_bytes(ctx[slot].mtu));
    r_cum[slot] = '0;
    r_placed[slot] = '0;
    r_seq[slot] = 16'(pick(0, 65535));
    r_mpr[slot] = 8'(mpr);
    r_imm[slot] = m_imm[slot];
    r_since[slot] = 0;
    r_thresh[slot] = pick(sack_every / 2, sack_every);
    r_unreported[slot] = 0;
    r_newest_ts[slot] = '0;
    r_newest_ev[slot] = '0;
  endfunction

  longint freed_now[$];
  longint race_max;
  longint ret_reached[longint];
  longint ctrl_held = 0;
  longint probes_unjudged = 0;
  longint probes_excused = 0;
  longint probe_sack_nearest = -1;

  // SACKs taken, numbered in port order
  longint sack_count = 0;
  longint sack_first = 0;
  longint sack_free_mark[longint];
  longint sack_seen[longint];
  longint sack_done[longint];
  longint sack_bytes_before[longint];
  longint sack_bytes_after[longint];
  bit sack_placed_valid[longint];
  logic [PsnW-1:0] sack_placed[longint];

  // offers that left the port, and trimmed NACKs that may have built an offer
  longint offer_left[$];
  int trim_att[longint];
  longint decl_at[longint];
  int decl_att[longint];
  longint acked_offers;
  longint acked_offers_late;
  longint acked_declines_late;
  int acked_ahead_max;
  longint retx_since;
  bit retx_new;
  longint ctrl_since;
  bit ctrl_new;

  function automatic longint tick_len();
    return longint'(glb.tick_cycles == 0 ? 1 : glb.tick_cycles);
  endfunction

  // an offer of a live packet needs a loss of its own transmission: a NACK, an ACK
  // timeout on the cumulative ack, or a per-packet timeout of at least its timeout
  function automatic void check_stale_offer(int slot, retx_t o);
    longint k;
    longint age;
    longint limit;
    k = key(slot, o.psn);
    stale_offers++;
    if (nack_at.exists(k) || trim_wait.exists(k)) return;
    if (o.psn == m_cum[slot] && probe_times[slot].size() > 0 && cycle - probe_times[slot][$] < 200)
      return;
    age   = retx_since - pkts[k].tx_at;
    limit = longint'(ctx[slot].pkt_timeout) * tick_len() - tick_len() - 8;
    if (!ctx[slot].pkt_timer_en || age < limit)
      fail($sformatf(
           "stale: qp %0d psn %0d offered %0d cycles after its transmission, timeout %0d",
           o.qp,
           o.psn,
           age,
           longint'(ctx[slot].pkt_timeout) * tick_len()
           ));
  endfunction

  function automatic void free_entry(int slot, logic [PsnW-1:0] psn, bit by_sack);
    longint k;
    k = key(slot, psn);
    if (!pkts.exists(k) || !pkts[k].live) return;
    freed_now.push_back(k);
    // a write-back that follows the free in the engine finds no live entry
    if (cycle - pkts[k].rtx_at < RtxRaceCycles) rtx_racy[slot]++;
    if (ift_alloc - ift_freeable > in_use_max) in_use_max = ift_alloc - ift_freeable;
    // the SACK reached the port before the deadline and was taken after it
    if (stale_on && ctx[slot].pkt_timer_en && by_sack &&
        cycle - pkts[k].tx_at >= longint'(ctx[slot].pkt_timeout) * tick_len() &&
        hdr_cur_at - pkts[k].tx_at < longint'(ctx[slot].pkt_timeout) * tick_len()) begin
      stale_candidates++;
      if (ift_alloc - ift_freeable >= longint'(IftEntries) - 16) stale_reused++;
    end
    pkts[k].live = 0;
    pkts[k].by_sack = by_sack;
    pkts[k].freed_at = cycle;
    ift_freeable++;
    if (by_sack) begin
      acked_bytes_model[slot] += pkts[k].len;
      acked_pkts_model[slot]++;
    end
  endfunction

  // start of the ACK timer's current interval, as far as the ports show it
  function automatic void ack_restart(int slot, ack_ref_e kind, longint at, longint id);
    ack_ref[slot].push_back(at);
    ack_ref_kind[slot].push_back(kind);
    ack_ref_id[slot].push_back(id);
    ack_ref_held[slot].push_back(ctrl_held);
    if (ack_ref[slot].size() > AckRefs) begin
      void'(ack_ref[slot].pop_front());
      void'(ack_ref_kind[slot].pop_front());
      void'(ack_ref_id[slot].pop_front());
      void'(ack_ref_held[slot].pop_front());
    end
  endfunction

  // first cycle in which a port showed the SACK's row operation issued, or -1
  function automatic longint sack_issued(longint id);
    longint at;
    if (!sack_seen.exists(id)) return -1;
    at = sack_seen[id];
    if (ret_reached.exists(sack_free_mark[id]) &&
        (at < 0 || ret_reached[sack_free_mark[id]] < at))
      at = ret_reached[sack_free_mark[id]];
    return at;
  endfunction

  function automatic void sack_prune(int slot);
    while (sack_open[slot].size() > 0) begin
      longint id;
      id = sack_open[slot][0];
      if (sack_seen[id] < 0 || sack_done[id] < 0 && sack_bytes_after[id] > sack_bytes_before[id])
        break;
      void'(sack_open[slot].pop_front());
    end
  endfunction

  // headers issue in the order the port takes them
  function automatic void sack_shown(longint id);
    for (longint i = id; i >= sack_first && sack_seen[i] < 0; i--) sack_seen[i] = cycle;
  endfunction

  // cycle by which a freed PSN is received for the tracker, or -1: the walk's
  // block operation for a bitmask bit, the SACK's row operation for the
  // cumulative ack
  function automatic longint block_done(longint k);
    longint at;
    longint id;
    longint row;
    at = -1;
    id = pkts[k].sack_id;
    if (ret_reached.exists(pkts[k].blk_mark)) at = ret_reached[pkts[k].blk_mark];
    if (id >= sack_first && sack_done[id] >= 0 && (at < 0 || sack_done[id] < at))
      at = sack_done[id];
    if (pkts[k].by_cum && id >= sack_first) begin
      row = sack_issued(id);
      if (row >= 0 && (at < 0 || row < at)) at = row;
    end
    return at;
  endfunction

  function automatic longint rnr_backoff(int slot);
    return longint'(ctx[slot].ack_timeout / 4 == 0 ? 1 : ctx[slot].ack_timeout / 4) * tick_len();
  endfunction

  // progress clears the resource count but not a running round
  function automatic void progress(int slot);
    m_rnr[slot] = 0;
    rnr_band[slot] = 0;
    last_progress[slot] = cycle;
    ack_restart(slot, RefProgress, cycle, sack_count - 1);
    if (m_placed[slot] == m_next[slot]) ack_armed[slot] = 0;
  endfunction

  // SACK rules
  function automatic void model_sack(int slot, seth_t seth, cc_state_t cc, longint id);
    logic [PsnW-1:0] old_cum;
    logic [PsnW-1:0] old_placed;
    logic [PsnW-1:0] new_edge;
    logic [15:0] old_imm;
    logic [PsnW-1:0] p;
    bit newest;
    // a SACK past the next PSN acknowledges packets never sent on this connection
    if (psn_lt(m_next[slot], seth.cum_ack) || psn_lt(m_next[slot], seth.placed_psn)) begin
      beyond_model++;
      return;
    end
    old_cum = m_cum[slot];
    old_placed = m_placed[slot];
    old_imm = m_imm[slot];
    if (psn_lt(m_cum[slot], seth.cum_ack)) m_cum[slot] = seth.cum_ack;
    if (psn_lt(m_placed[slot], seth.placed_psn)) m_placed[slot] = seth.placed_psn;
    newest = !m_seq_valid[slot] || seq_newer_tb(m_seq[slot], seth.sack_seq);
    if (newest) begin
      m_seq_valid[slot] = 1;
      m_seq[slot] = seth.sack_seq;
      m_mpr[slot] = clamp_tb(seth.mpr_blocks);
      m_imm[slot] = seth.imm_limit;
    end
    // a SACK that counts no data packet reflects none it has not already reported
    if (newest && cc.pkt_count != 0) begin
      exp_rtt[slot].push_back('{now: cycle, base: cc.ts + cc.service_time, ecn: cc.ecn_count,
                              pkts: cc.pkt_count, bp: cc.bp_level});
      if (exp_rtt[slot].size() > 64) void'(exp_rtt[slot].pop_front());
      exp_refl[slot].push_back('{marked: cc.ev_marked, path: cc.path});
      if (exp_refl[slot].size() > 64) void'(exp_refl[slot].pop_front());
      refl_newest[slot]++;
    end
    new_edge = edge_tb(m_edge[slot], m_cum[slot], m_mpr[slot]);
    if (new_edge != m_edge[slot] || m_imm[slot] != old_imm)
      exp_edge[slot].push_back('{edge_psn: new_edge, imm: m_imm[slot]});
    m_edge[slot] = new_edge;
    if (m_placed[slot] != old_placed) exp_placed[slot].push_back(m_placed[slot]);
    if (m_cum[slot] != old_cum || m_placed[slot] != old_placed) progress(slot);

    freed_now.delete();
    p = old_cum;
    while (psn_lt(
        p, m_cum[slot]
    )) begin
      free_entry(slot, p, 1);
      p = p + 1'b1;
    end
    foreach (freed_now[i]) pkts[freed_now[i]].by_cum = 1;
    for (int i = 0; i < 64; i++) begin
      p = seth.bitmap_base + PsnW'(i);
      if (seth.bitmap[i] && !psn_lt(p, m_cum[slot]) && psn_lt(p, m_next[slot]))
        free_entry(slot, p, 1);
    end
    foreach (freed_now[i]) pkts[freed_now[i]].ret_mark = ift_freeable;
    // credit count of each block's first free, lowest block first
    begin
      longint base;
      longint first;
      longint last;
      base  = ift_freeable - longint'(freed_now.size());
      first = 0;
      foreach (freed_now[i]) begin
        if (i > 0 && (freed_now[i] >> BlockPsnW) != (freed_now[i-1] >> BlockPsnW)) first = i;
        pkts[freed_now[i]].blk_mark = base + first + 1;
        pkts[freed_now[i]].sack_id = id;
      end
      // credit count of each block's last free, by which its entries are freed
      last = longint'(freed_now.size());
      for (int i = freed_now.size() - 1; i >= 0; i--) begin
        if (i < freed_now.size() - 1 &&
            (freed_now[i] >> BlockPsnW) != (freed_now[i+1] >> BlockPsnW))
          last = longint'(i) + 1;
        pkts[freed_now[i]].free_mark = base + last;
      end
    end
    sack_bytes_after[id] = acked_bytes_model[slot];
    if (m_placed[slot] != old_placed) begin
      sack_placed_valid[id] = 1;
      sack_placed[id] = m_placed[slot];
    end
    if (m_cum[slot] != old_cum || m_placed[slot] != old_placed || freed_now.size() > 0)
      sack_open[slot].push_back(id);
    while (blocks[slot].size() > 0 && psn_le(
        blocks[slot][0] + PsnW'(BlockPsns), m_cum[slot]
    )) begin
      void'(blocks[slot].pop_front());
      blk_freeable++;
    end
  endfunction

  function automatic logic [MprBlkW-1:0] clamp_tb(logic [7:0] count);
    if (count == 0) return MprBlkW'(1);
    if (count > 8'(MaxMprBlocks)) return MprBlkW'(MaxMprBlocks);
    return MprBlkW'(count);
  endfunction

  // larger of the previous edge and the cumulative ack's block plus MPR blocks
  function automatic logic [PsnW-1:0] edge_tb(logic [PsnW-1:0] prev, logic [PsnW-1:0] cum,
                                              logic [MprBlkW-1:0] mpr);
    logic [PsnW-1:0] fresh;
    logic [PsnW-1:0] diff;
    fresh = {cum[PsnW-1:6], 6'd0} + PsnW'(int'(mpr) * 64);
    diff  = prev - fresh;
    return diff[PsnW-1] ? fresh : prev;
  endfunction

  function automatic bit seq_newer_tb(logic [SackSeqW-1:0] old_seq, logic [SackSeqW-1:0] new_seq);
    logic [SackSeqW-1:0] diff;
    diff = new_seq - old_seq;
    return diff != '0 && !diff[SackSeqW-1];
  endfunction

  function automatic void expect_error(int slot, err_code_e code);
    if (err_seen[slot] || tracker_closed[slot]) return;
    if (needed_err[slot] < 0) needed_err[slot] = int'(code);
    allowed_err[slot] |= 1 << int'(code);
  endfunction

  // NACK rules
  function automatic void model_nack(int slot, neth_t neth);
    longint k;
    bit match;
    k = key(slot, neth.psn);
    nacks_sent[slot][int'(neth.reason)%5]++;
    if (neth.reason == NackTrimmed &&
        (!trim_att.exists(k) || trim_att[k] < int'(neth.attempt) + 1))
      trim_att[k] = int'(neth.attempt) + 1;
    if (tracker_closed[slot] || !ready[slot]) return;
    if (neth.reason == NackRemoteErr) begin
      if (psn_lt(neth.psn, m_next[slot])) begin
        nacks_applied[slot][4]++;
        expect_error(slot, ErrRemOp);
      end
      return;
    end
    match = pkts.exists(k) && pkts[k].live && pkts[k].attempt == int'(neth.attempt);
    // a trimmed NACK of a PSN that a SACK acknowledged can still apply until the
    // PSN is received for the tracker
    if (!match && neth.reason == NackTrimmed && pkts.exists(
            k
        ) && !pkts[k].live && pkts[k].by_sack && block_done(k) < 0 &&
            pkts[k].attempt == int'(neth.attempt))
      trims_maybe[slot]++;
    if (!match) return;
    nacks_applied[slot][int'(neth.reason)%5]++;
    case (neth.reason)
      NackTrimmed: begin
        // a timer may have marked the PSN and an offer built since has taken the
        // next attempt unseen, so the tracker can find this NACK stale. Exact
        // counts hold only for QPs without per-packet timers and recent expiries.
        if (ctx[slot].pkt_timer_en || retx_valid && retx.qp == qp_of[slot] ||
            probe_times[slot].size() > 0 && cycle - probe_times[slot][$] < 4000)
          trims_racy[slot]++;
        trims_expected[slot]++;
        if (pkts[k].losses >= int'(ctx[slot].retry_limit)) begin
          expect_error(slot, ErrRetryExc);
        end else begin
          pkts[k].losses++;
          if (pkts[k].want_attempt <= int'(neth.attempt))
            pkts[k].want_attempt = int'(neth.attempt) + 1;
          nack_at[k] = cycle;
          trim_wait[k] = cycle;
          trim_wait_attempt[k] = int'(neth.attempt) + 1;
        end
      end
      NackResource: begin
        longint backoff;
        backoff = rnr_backoff(slot);
        rnr_at[k] = cycle;
        // one count per backoff round; a NACK near the round's end may open the next
        if (rnr_round_at[slot] < 0 || cycle - rnr_round_at[slot] > backoff + RnrEndCycles) begin
          m_rnr[slot]++;
          rnr_round_at[slot] = cycle;
        end else if (cycle - rnr_round_at[slot] >= backoff - tick_len() - RnrEndCycles) begin
          rnr_band[slot]++;
        end
        if (m_rnr[slot] > int'(ctx[slot].resource_retry_limit)) expect_error(slot, ErrRnrExc);
        else begin
          if (m_rnr[slot] + rnr_band[slot] > int'(ctx[slot].resource_retry_limit))
            allowed_err[slot] |= 1 << int'(ErrRnrExc);
          nack_at[k] = cycle;
        end
      end
      NackAccess: expect_error(slot, ErrRemAccess);
      default: ;
    endcase
  endfunction

  // scheduler copies of commits
  function automatic void model_cmd(tx_cmd_t c);
    int slot;
    longint k;
    pkt_t pkt;
    slot = slot_of[int'(c.qp)];
    k = key(slot, c.psn);
    case (c.kind)
      CmdData: begin
        if (c.psn != m_next[slot]) fail($sformatf("tb: commit out of order qp %0d", c.qp));
        m_next[slot] = c.psn + 1'b1;
        if (!ack_armed[slot]) begin
          ack_armed[slot] = 1;
          ack_restart(slot, RefArm, cycle, -1);
        end
        pkt = '{
            len: int'(c.len),
            last_psn: c.last_psn,
            first: c.first,
            last: c.last,
            msg: c.msg,
            offset: c.offset,
            imm_msn: c.imm_msn,
            live: 1,
            by_sack: 0,
            freed_at: 0,
            attempt: 0,
            losses: 0,
            paths: 64'(1) << c.path,
            line: c.line,
            lap: c.no_path ? c.lap - 1'b1 : c.lap,
            plane: c.no_path ? last_plane[slot] : c.plane,
            ev: c.no_path ? last_ev[slot] : c.ev,
            prev_line: c.line,
            prev_lap: c.no_path ? c.lap - 1'b1 : c.lap,
            prev_plane: c.no_path ? last_plane[slot] : c.plane,
            prev_ev: c.no_path ? last_ev[slot] : c.ev,
            ift_known: 0,
            ift: '0,
            gen: '0,
            want_attempt: c.no_path ? 1 : 0,
            unsent: c.no_path,
            ret_mark: 0,
            blk_mark: 0,
            free_mark: 0,
            sack_id: -1,
            by_cum: 0,
            tx_at: cycle,
            prev_tx_at: cycle,
            tx_path: c.path,
            rtx_at: -1000
        };
        pkts[k] = pkt;
        alt_cur.delete(k);
        alt_prev.delete(k);
        if (c.no_path && last_alts[slot].size() > 0) alt_cur[k] = last_alts[slot];
        if (c.new_block) blocks[slot].push_back(psn_block_start(c.psn));
        nopath_owed.delete(k);
        if (c.no_path) nopath_owed[k] = 1;
        if (!c.no_path) begin
          last_plane[slot] = c.plane;
          last_ev[slot] = c.ev;
          last_alts[slot].delete();
        end
      end
      CmdRtx: begin
        bit entry_match;
        rtx_committed[slot]++;
        entry_match = pkts.exists(k) && pkts[k].ift_known && pkts[k].ift == c.ift &&
            pkts[k].gen == c.gen;
        if (entry_match && (pkts[k].live || ift_returned < pkts[k].ret_mark)) begin
          if (!c.no_path && pkts[k].live) rtx_matched[slot]++;
          pkts[k].rtx_at = cycle;
          if (!c.no_path) pkts[k].unsent = 0;
          if (c.no_path) begin
            if (pkts[k].live) nopath_owed[k] = nopath_owed.exists(k) ? nopath_owed[k] + 1 : 1;
            if (pkts[k].attempt == int'(c.attempt)) pkts[k].attempt = int'(c.attempt) - 1;
            if (pkts[k].want_attempt <= int'(c.attempt) - 1) pkts[k].want_attempt = int'(c.attempt);
          end else begin
            pkts[k].paths |= 64'(1) << c.path;
            pkts[k].prev_tx_at = pkts[k].tx_at;
            pkts[k].tx_at = cycle;
            pkts[k].tx_path = c.path;
            pkts[k].prev_line = pkts[k].line;
            pkts[k].prev_lap = pkts[k].lap;
            pkts[k].line = c.line;
            pkts[k].lap = c.lap;
            // a write-back that comes after the free is dropped and leaves the
            // probe's path as it was
            if (pkts[k].live || pkts[k].by_sack && ift_returned < pkts[k].free_mark) begin
              if (alt_cur.exists(k)) alt_prev[k] = alt_cur[k];
              else alt_prev.delete(k);
              alt_cur.delete(k);
              pkts[k].prev_plane = pkts[k].plane;
              pkts[k].prev_ev = pkts[k].ev;
              pkts[k].plane = c.plane;
              pkts[k].ev = c.ev;
            end
          end
        end
        // the engine drops the write-back of an entry already freed, so such a
        // commit is no transmission; between the SACK's take and the credit of
        // the last free of the entry's block the model cannot tell, and keeps both
        // candidates
        if (!c.no_path) begin
          if (entry_match && pkts[k].live) begin
            last_plane[slot] = c.plane;
            last_ev[slot] = c.ev;
            last_alts[slot].delete();
          end else if (entry_match && pkts[k].by_sack && ift_returned < pkts[k].free_mark) begin
            rtx_racing++;
            if (cycle - pkts[k].freed_at > rtx_racing_max) rtx_racing_max = cycle - pkts[k].freed_at;
            last_alts[slot].push_back({last_plane[slot], last_ev[slot]});
            last_plane[slot] = c.plane;
            last_ev[slot] = c.ev;
          end else begin
            rtx_stale++;
            if (pkts.exists(k) && pkts[k].by_sack &&
                (rtx_stale_min < 0 || cycle - pkts[k].freed_at < rtx_stale_min))
              rtx_stale_min = cycle - pkts[k].freed_at;
          end
          if (int'(c.qp) == trace_qp)
            $display("%0d rtx psn %0d last %0d/%0d, %0d older candidates", cycle, c.psn,
                     last_plane[slot], last_ev[slot], last_alts[slot].size());
        end
      end
      CmdRelease: begin
        if (blocks[slot].size() != 1)
          fail($sformatf("tb: release of qp %0d holding %0d blocks", c.qp, blocks[slot].size()));
        blk_freeable += blocks[slot].size();
        blocks[slot].delete();
      end
      CmdErr: begin
        longint flushed;
        tracker_closed[slot] = 1;
        flushed = ift_freeable;
        foreach (pkts[kk]) begin
          if ((kk >> 32) == longint'(slot) && pkts[kk].live) begin
            free_entry(slot, PsnW'(kk), 0);
            flushed_pkts_model[slot]++;
          end
        end
        // the error job may run ahead of SACKs taken before the marker, so credit
        // marks not yet reached move past its frees
        flushed = ift_freeable - flushed;
        for (longint i = sack_count - 1; i >= sack_first && sack_free_mark[i] > ift_returned; i--)
          sack_free_mark[i] += flushed;
        foreach (pkts[kk])
          if (!pkts[kk].live && pkts[kk].by_sack) begin
            if (pkts[kk].blk_mark > ift_returned) pkts[kk].blk_mark += flushed;
            if (pkts[kk].free_mark > ift_returned) pkts[kk].free_mark += flushed;
          end
        sack_open[slot].delete();
        blk_freeable += blocks[slot].size();
        blocks[slot].delete();
        exp_edge[slot].delete();
      end
      default: ;
    endcase
  endfunction

  // fabric
  function automatic void fab_at(longint when, fab_ev_t e);
    fab[when].push_back(e);
  endfunction

  function automatic void send_wire(int slot, tx_cmd_t c);
    fab_ev_t e;
    e = '{
        kind: EvArrive,
        slot: slot,
        life: life[slot],
        psn: c.psn,
        attempt: c.attempt,
        ts: c.ts,
        ev: c.ev,
        hdr: '0
    };
    fab_at(cycle + pick(20, data_delay_max), e);
  endfunction

  function automatic void to_tracker(int slot, rx_hdr_t h, int delay_max);
    fab_ev_t e;
    e = '{
        kind: EvHeader,
        slot: slot,
        life: life[slot],
        psn: '0,
        attempt: '0,
        ts: '0,
        ev: '0,
        hdr: h
    };
    fab_at(cycle + pick(8, delay_max), e);
  endfunction

  function automatic rx_hdr_t base_hdr(int slot, logic [7:0] opcode);
    rx_hdr_t h;
    h = '0;
    h.plane = PlaneIdxW'(pick(0, NumPlanes - 1));
    h.dclass = ClassCtrl;
    h.qp_valid = 1'b1;
    h.qp = qp_of[slot];
    h.opcode = opcode;
    h.ev = EvW'(pick(0, 65535));
    h.src_qpn = ctx[slot].dest_qpn;
    h.arrival_ts = now_q;
    return h;
  endfunction

  function automatic void send_nack(int slot, logic [PsnW-1:0] psn, nack_reason_e reason,
                                    logic [AttemptW-1:0] attempt, int delay_max);
    rx_hdr_t h;
    neth_t   neth;
    h = base_hdr(slot, OpNack);
    h.psn = psn;
    neth = '0;
    neth.psn = psn;
    neth.reason = reason;
    neth.attempt = attempt;
    neth.ev = EvW'(pick(0, 65535));
    h.ext[ExtHdrW-1-:$bits(neth_t)] = neth;
    to_tracker(slot, h, delay_max);
  endfunction

  function automatic void send_sack(int slot);
    rx_hdr_t h;
    seth_t seth;
    cc_state_t cc;
    int shift;
    if (sack_mute[slot]) return;
    h = base_hdr(slot, OpSack);
    seth = '0;
    seth.cum_ack = r_cum[slot];
    seth.placed_psn = r_placed[slot];
    seth.mpr_blocks = r_mpr[slot];
    shift = pick(0, 24);
    seth.bitmap_base = r_cum[slot] + PsnW'(shift) - PsnW'(8);
    for (int i = 0; i < 64; i++)
    seth.bitmap[i] = recv.exists(key(slot, seth.bitmap_base + PsnW'(i))) ||
        psn_lt(seth.bitmap_base + PsnW'(i), r_cum[slot]);
    seth.imm_limit = r_imm[slot];
    seth.sack_seq = r_seq[slot];
    r_seq[slot] = r_seq[slot] + 1'b1;
    cc = '0;
    cc.pkt_count = 16'(pick(0, 40));
    cc.ecn_count = 16'(pick(0, int'(cc.pkt_count)));
    cc.rx_bytes = 32'($urandom);
    cc.ev = r_newest_ev[slot];
    cc.ev_marked = cc.ecn_count != 0;
    cc.path = PathW'(pick(0, PathsPerProfile - 1));
    cc.bp_level = 8'(pick(0, 3));
    cc.ts = r_newest_ts[slot];
    cc.service_time = 32'(pick(0, 40));
    h.psn = r_cum[slot];
    h.ext = {seth, cc};
    r_since[slot] = 0;
    r_thresh[slot] = pick(sack_every / 2, sack_every);
    r_unreported[slot] = 0;
    if (chance(forge_ppm) && !draining) send_forged(slot, h);
    if (chance(sack_drop_ppm) && !draining) return;
    to_tracker(slot, h, sack_delay_max);
    if (chance(sack_dup_ppm)) to_tracker(slot, h, sack_delay_max * 3);
  endfunction

  // A copy of a SACK whose cumulative ack or placed-through PSN lies far past the
  // next PSN, as from an earlier connection, with a newer sequence and other MPR
  // and WriteIMM limit. The distance exceeds anything the QP can send meanwhile.
  function automatic void send_forged(int slot, rx_hdr_t h);
    seth_t seth;
    logic [PsnW-1:0] far;
    seth = h.ext[ExtHdrW-1-:$bits(seth_t)];
    far = s_next[slot] + PsnW'(pick(4096, (1 << (PsnW - 1)) - 4096));
    if (chance(500000)) begin
      seth.cum_ack = far;
      seth.placed_psn = chance(500000) ? far : seth.placed_psn;
    end else begin
      seth.placed_psn = far;
    end
    seth.bitmap_base = far - PsnW'(pick(0, 63));
    seth.bitmap = {$urandom, $urandom};
    seth.sack_seq = seth.sack_seq + SackSeqW'(pick(1, 1000));
    seth.mpr_blocks = 8'(pick(1, 16));
    seth.imm_limit = 16'(pick(1, 256));
    h.ext[ExtHdrW-1-:$bits(seth_t)] = seth;
    h.psn = seth.cum_ack;
    forged_sent++;
    to_tracker(slot, h, sack_delay_max);
  endfunction

  function automatic fate_e fate(int slot, logic [PsnW-1:0] psn, logic [AttemptW-1:0] attempt);
    longint k;
    k = key(slot, psn);
    if (fate_of.exists(k) && fate_of[k] == FateTrimOnce) begin
      fate_of.delete(k);
      return FateTrim;
    end
    if (fate_of.exists(k)) return fate_of[k];
    if (r_silent[slot]) return FateDrop;
    if (sack_mute[slot]) return FateDeliver;
    if (draining) return FateDeliver;
    if (chance(drop_ppm)) return FateDrop;
    if (chance(trim_ppm)) return FateTrim;
    return FateDeliver;
  endfunction

  function automatic void responder_arrive(fab_ev_t e);
    int slot;
    longint k;
    fate_e f;
    slot = e.slot;
    k = key(slot, e.psn);
    f = fate(slot, e.psn, e.attempt);
    if (int'(qp_of[slot]) == trace_qp)
      $display(
          "%0d arrive psn %0d att %0d %s r_cum %0d", cycle, e.psn, e.attempt, f.name(), r_cum[slot]
      );
    case (f)
      FateDrop: ;
      FateTrim: send_nack(slot, e.psn, NackTrimmed, e.attempt, 60);
      FateResource: send_nack(slot, e.psn, NackResource, e.attempt, 60);
      FateAccess: send_nack(slot, e.psn, NackAccess, e.attempt, 60);
      default: begin
        r_newest_ts[slot] = e.ts;
        r_newest_ev[slot] = e.ev;
        if (recv.exists(k) || psn_lt(e.psn, r_cum[slot])) begin
          send_sack(slot);
        end else begin
          recv[k] = 1;
          while (recv.exists(key(slot, r_cum[slot]))) r_cum[slot] = r_cum[slot] + 1'b1;
          if (!r_unreported[slot]) r_change_at[slot] = cycle;
          r_unreported[slot] = 1;
          r_since[slot]++;
          if (r_since[slot] >= r_thresh[slot]) send_sack(slot);
        end
      end
    endcase
  endfunction

  function automatic void responder_tick();
    logic [PsnW-1:0] placed_to;
    for (int s = 0; s < num_qps; s++) begin
      if (!ready[s] || r_silent[s]) continue;
      placed_to = r_cum[s];
      if (placed_cap[s] >= 0 && psn_lt(PsnW'(placed_cap[s]), placed_to))
        placed_to = PsnW'(placed_cap[s]);
      if (r_placed[s] != placed_to && chance(60000)) begin
        r_placed[s] = placed_to;
        if (!r_unreported[s]) r_change_at[s] = cycle;
        r_unreported[s] = 1;
      end
      if (!responder_hold && chance(mpr_change_ppm)) begin
        r_mpr[s] = 8'(pick(1, int'(ctx[s].mpr_max_blocks == 0 ? 1 : ctx[s].mpr_max_blocks)));
        if (chance(200000)) r_imm[s] = 16'(pick(1, 256));
        send_sack(s);
      end
      if (r_unreported[s] && cycle - r_change_at[s] > sack_timeout) send_sack(s);
    end
  endfunction

  // scheduler: data commits
  function automatic void sched_data();
    int slot;
    tx_cmd_t c;
    int lines;
    if (!traffic_on || data_commits >= packets_target || cmd_q.size() >= 2) return;
    if (!chance(commit_ppm)) return;
    slot = pick(0, num_qps - 1);
    if (stale_on) slot = stale_fill ? pick(1, num_qps - 1) : 0;
    if (!ready[slot] || sched_closed[slot] || !s_edge_seen[slot] || r_silent[slot] && s_next[slot] >= 24'd8)
      return;
    if (!psn_lt(s_next[slot], s_edge[slot]) || ift_credit == 0) return;
    if (sack_mute[slot] && int'(s_next[slot]) >= filler_psns) return;
    if ((s_need_block[slot] || s_next[slot][5:0] == 0) && blk_credit == 0) return;
    if (s_msg_left[slot] == 0) begin
      s_msg_left[slot] = pick(1, 6);
      s_msg_last[slot] = s_next[slot] + PsnW'(s_msg_left[slot] - 1);
      s_msg_id[slot] = MsgW'(pick(0, MsgEntries - 1));
      s_msg_len[slot] = (s_msg_left[slot] - 1) * s_mtu[slot] + pick(0, s_mtu[slot]);
      s_msg_index[slot] = 0;
      s_msg_imm[slot] = chance(250000);
    end
    c = '0;
    c.kind = CmdData;
    c.qp = qp_of[slot];
    c.psn = s_next[slot];
    c.last_psn = s_msg_last[slot];
    c.first = s_msg_index[slot] == 0;
    c.last = s_msg_left[slot] == 1;
    c.imm = s_msg_imm[slot];
    c.imm_data = $urandom;
    c.imm_msn = s_msg_imm[slot] ? s_imm_msn[slot] : '0;
    c.msg = s_msg_id[slot];
    c.offset = MsgLenW'(s_msg_index[slot] * s_mtu[slot]);
    c.local_addr = {$urandom, $urandom};
    c.remote_va = {$urandom, $urandom};
    c.rkey = $urandom;
    c.msg_len = MsgLenW'(s_msg_len[slot]);
    c.len = c.last ? PktLenW'(s_msg_len[slot] - s_msg_index[slot] * s_mtu[slot]) :
        PktLenW'(s_mtu[slot]);
    c.attempt = '0;
    c.new_block = s_need_block[slot] || s_next[slot][5:0] == 0;
    lines = (int'(c.len) + DpBytes - 1) / DpBytes;
    c.line = LineW'(line_pos);
    c.lap = LapW'(line_pos >> LineW);
    c.lines = (LineW + 1)'(lines);
    line_pos += lines;
    c.ts = now_q;
    c.no_path = chance(nopath_ppm);
    if (!c.no_path) begin
      c.path = PathW'(pick(0, PathsPerProfile - 1));
      c.ev = EvW'(pick(0, 65535));
      c.plane = PlaneIdxW'(pick(0, NumPlanes - 1));
    end
    if (c.new_block) begin
      blk_credit--;
      blk_alloc++;
    end
    s_need_block[slot] = 0;
    ift_credit--;
    ift_alloc++;
    data_commits++;
    s_next[slot] = s_next[slot] + 1'b1;
    s_msg_index[slot]++;
    s_msg_left[slot]--;
    if (c.last && s_msg_imm[slot]) s_imm_msn[slot] = s_imm_msn[slot] + 1'b1;
    cmd_q.push_back(c);
  endfunction

  // scheduler: retransmit commits of taken offers
  function automatic void sched_rtx();
    rtx_job_t job;
    tx_cmd_t c;
    int slot;
    int lines;
    if (rtx_jobs.size() == 0 || cmd_q.size() >= 3) return;
    if (rtx_jobs[0].due > cycle) return;
    job  = rtx_jobs.pop_front();
    slot = job.slot;
    if (job.life != life[slot] || !ready[slot] || sched_closed[slot] || !psn_lt(
            job.offer.psn, s_edge[slot]
        )) begin
      retx_drops++;
      return;
    end
    c = '0;
    c.kind = CmdRtx;
    c.qp = job.offer.qp;
    c.psn = job.offer.psn;
    c.last_psn = job.offer.last_psn;
    c.first = job.offer.first;
    c.last = job.offer.last;
    c.imm_msn = job.offer.imm_msn;
    c.msg = job.offer.msg;
    c.offset = job.offer.offset;
    c.len = job.offer.len;
    c.attempt = job.offer.attempt;
    c.ift = job.offer.ift;
    c.gen = job.offer.gen;
    c.local_addr = {$urandom, $urandom};
    c.remote_va = {$urandom, $urandom};
    c.rkey = $urandom;
    c.resident = chance(500000);
    lines = (int'(c.len) + DpBytes - 1) / DpBytes;
    if (c.resident) begin
      c.line = job.offer.line;
      c.lap  = job.offer.lap;
    end else begin
      c.line = LineW'(line_pos);
      c.lap  = LapW'(line_pos >> LineW);
      line_pos += lines;
    end
    c.lines = (LineW + 1)'(lines);
    c.ts = now_q;
    c.avoid_valid = 1'b1;
    c.avoid_path = job.offer.orig_path;
    c.no_path = !draining && chance(nopath_ppm);
    if (!c.no_path) begin
      c.path = PathW'(pick(0, PathsPerProfile - 1));
      c.ev = EvW'(pick(0, 65535));
      c.plane = PlaneIdxW'(pick(0, NumPlanes - 1));
    end
    cmd_q.push_back(c);
  endfunction

  // error handling of the neighbours: controller event, then the marker
  function automatic void close_qp(int slot);
    qp_state_evt_t e;
    tx_cmd_t c;
    e = '0;
    if (sched_closed[slot]) return;
    sched_closed[slot] = 1;
    e.qp = qp_of[slot];
    e.state = QpError;
    e.code = ErrNone;
    qp_evt_q.push_back(e);
    c = '0;
    c.kind = CmdErr;
    c.qp = qp_of[slot];
    c.psn = s_next[slot];
    cmd_q.push_back(c);
  endfunction

  // resource NACK backoff, from the NACK to the next offer of its PSN
  function automatic void check_backoff(longint delay);
    longint quarter;
    longint tick;
    tick = longint'(glb.tick_cycles == 0 ? 1 : glb.tick_cycles);
    quarter = longint'(ack_timeout_ticks / 4) * tick;
    $display("trk_ind: resource NACK to offer %0d cycles, quarter timeout %0d", delay, quarter);
    // the chapter bounds the lateness only by the wheel's slot walk
    if (delay < quarter - tick || delay > quarter + 3 * tick + 200)
      fail($sformatf(
           "rnr: offer %0d cycles after the resource NACK, expected about %0d", delay, quarter));
    if (rnr_min_delay < 0 || delay < rnr_min_delay) rnr_min_delay = delay;
  endfunction

  // monitors
  // a declined offer keeps its PSN pending with the attempt given back, so the
  // next offer of the PSN carries the same attempt (checked in on_retx)
  function automatic void on_decline(retx_t o);
    int slot;
    slot = slot_of[int'(o.qp)];
    declines[slot]++;
    declined_at = cycle;
    declined = o;
    check_acked_offer(slot, o);
    note_offer_left(slot, o);
    decl_at[key(slot, o.psn)]  = cycle;
    decl_att[key(slot, o.psn)] = int'(o.attempt);
    if (int'(o.qp) == trace_qp) $display("%0d decline psn %0d att %0d", cycle, o.psn, o.attempt);
  endfunction

  // an offer of a PSN reported received was built before its block operation, so
  // it waited with at most five others; trimmed-NACK offers may pass it
  function automatic void check_acked_offer(int slot, retx_t o);
    longint k;
    longint done;
    int ahead;
    k = key(slot, o.psn);
    if (!pkts.exists(k) || pkts[k].live || !pkts[k].by_sack || tracker_closed[slot]) return;
    acked_offers++;
    done = block_done(k);
    if (done < 0) return;
    ahead = 0;
    for (int i = offer_left.size() - 1; i >= 0 && offer_left[i] >= done; i--) ahead++;
    acked_offers_late++;
    if (retx_decline && !retx_ready) acked_declines_late++;
    if (ahead > acked_ahead_max) acked_ahead_max = ahead;
    if (ahead >= OffersBuilt)
      fail($sformatf(
           "retx: qp %0d psn %0d reported received left the port behind %0d other offers since its block operation (by %0d)",
           o.qp,
           o.psn,
           ahead,
           done
           ));
    if (decl_at.exists(k) && decl_at[k] >= done && decl_att[k] == int'(o.attempt))
      fail($sformatf(
           "retx: qp %0d psn %0d reported received built again after its decline at %0d (block operation by %0d)",
           o.qp,
           o.psn,
           decl_at[k],
           done
           ));
  endfunction

  function automatic void note_offer_left(int slot, retx_t o);
    if (trim_att.exists(key(slot, o.psn))) return;
    offer_left.push_back(cycle);
    if (offer_left.size() > 64) void'(offer_left.pop_front());
  endfunction

  function automatic void on_retx(retx_t o);
    int slot;
    longint k;
    rtx_job_t job;
    if (!slot_of.exists(int'(o.qp))) begin
      fail($sformatf("retx: unknown qp %0d", o.qp));
      return;
    end
    slot = slot_of[int'(o.qp)];
    k = key(slot, o.psn);
    if (int'(o.qp) == trace_qp)
      $display(
          "%0d offer psn %0d att %0d ift %0d.%0d line %0d lap %0d orig %0d",
          cycle,
          o.psn,
          o.attempt,
          o.ift,
          o.gen,
          o.line,
          o.lap,
          o.orig_path
      );
    if (latency_armed) begin
      latency_armed = 0;
      if (cycle - latency_start > nack_latency_max)
        fail($sformatf(
             "retx: offer %0d cycles after the trimmed NACK, limit %0d",
             cycle - latency_start,
             nack_latency_max
             ));
      $display("trk_ind: trimmed NACK to offer %0d cycles", cycle - latency_start);
    end
    if (check_no_offer) fail($sformatf("retx: offer of qp %0d psn %0d with no loss", o.qp, o.psn));
    if (flush_seen[slot] && cycle - flush_at[slot] > 200)
      fail($sformatf("retx: offer for qp %0d after its flush", o.qp));
    if (!pkts.exists(k)) begin
      fail($sformatf("retx: qp %0d psn %0d was never committed", o.qp, o.psn));
      return;
    end
    if (!psn_lt(o.psn, m_edge[slot]) && !tracker_closed[slot])
      fail($sformatf("retx: psn %0d at or past edge %0d", o.psn, m_edge[slot]));
    if (!pkts[k].live && !tracker_closed[slot]) begin
      if (cycle - pkts[k].freed_at > race_max) race_max = cycle - pkts[k].freed_at;
      check_acked_offer(slot, o);
    end
    note_offer_left(slot, o);
    if (trim_att.exists(k) && int'(o.attempt) >= trim_att[k]) trim_att.delete(k);
    if (o.last_psn != pkts[k].last_psn || o.first != pkts[k].first || o.last != pkts[k].last ||
        o.msg != pkts[k].msg || o.offset != pkts[k].offset || o.len != PktLenW'(pkts[k].len) ||
        o.imm_msn != pkts[k].imm_msn)
      fail($sformatf("retx: qp %0d psn %0d static fields differ from the commit", o.qp, o.psn));
    if (stale_on && pkts[k].live) check_stale_offer(slot, o);
    if (int'(o.attempt) != pkts[k].attempt + 1)
      fail($sformatf(
           "retx: qp %0d psn %0d attempt %0d, expected %0d",
           o.qp,
           o.psn,
           o.attempt,
           pkts[k].attempt + 1
           ));
    if (!pkts[k].paths[o.orig_path])
      fail($sformatf("retx: qp %0d psn %0d orig_path %0d never used", o.qp, o.psn, o.orig_path));
    // lines of a packet that was never sent are freed, so its offer must not look resident
    if (pkts[k].live && pkts[k].unsent) begin
      logic [LineW+LapW-1:0] distance;
      distance = (LineW + LapW)'(line_pos) - {o.lap, o.line};
      if (distance <= (LineW + LapW)'(PbufLines))
        fail($sformatf(
             "retx: qp %0d psn %0d was never sent but its line/lap %0d/%0d is resident",
             o.qp,
             o.psn,
             o.line,
             o.lap
             ));
    end else if (pkts[k].live && (o.line != pkts[k].line || o.lap != pkts[k].lap) &&
                 (o.line != pkts[k].prev_line || o.lap != pkts[k].prev_lap))
      fail($sformatf(
           "retx: qp %0d psn %0d line/lap %0d/%0d, last commit %0d/%0d",
           o.qp,
           o.psn,
           o.line,
           o.lap,
           pkts[k].line,
           pkts[k].lap
           ));
    if (pkts[k].live) begin
      if (pkts[k].ift_known && (pkts[k].ift != o.ift || pkts[k].gen != o.gen))
        fail($sformatf(
             "retx: qp %0d psn %0d entry changed from %0d.%0d to %0d.%0d",
             o.qp,
             o.psn,
             pkts[k].ift,
             pkts[k].gen,
             o.ift,
             o.gen
             ));
      foreach (pkts[kk]) begin
        if (kk != k && pkts[kk].live && pkts[kk].ift_known && pkts[kk].ift == o.ift)
          fail($sformatf(
               "retx: entry %0d held by two live PSNs (%0d and %0d)", o.ift, PsnW'(kk), o.psn));
      end
      pkts[k].ift_known = 1;
      pkts[k].ift = o.ift;
      pkts[k].gen = o.gen;
      pkts[k].attempt = int'(o.attempt);
    end else if (ift_returned < pkts[k].ret_mark) begin
      // freed by a SACK taken at the port that the tracker has not yet applied,
      // so the entry still holds the PSN and its retransmit goes on
      pkts[k].ift_known = 1;
      pkts[k].ift = o.ift;
      pkts[k].gen = o.gen;
      pkts[k].attempt = int'(o.attempt);
    end
    rtx_sent_total[slot]++;
    // a commit with no path marks its PSN pending again, which owes that PSN one more offer
    if (o.psn == m_cum[slot]) begin
      rtx_cum_offers[slot]++;
    end else if (nopath_owed.exists(k) && nopath_owed[k] > 0) begin
      nopath_owed[k]--;
      rtx_nopath_offers[slot]++;
    end else begin
      rtx_other_offers[slot]++;
    end
    offer_order.push_back(o.psn);
    // a QP is held out of the retransmit queue while its path gate is closed or a
    // resource backoff round runs; an offer built before may still wait at the port
    if (rnr_round_at[slot] >= 0 && retx_since - rnr_round_at[slot] > GateGraceCycles &&
        retx_since - rnr_round_at[slot] < rnr_backoff(slot) - tick_len() - RnrEndCycles)
      fail($sformatf(
           "retx: qp %0d psn %0d offered %0d cycles into a resource backoff round of %0d",
           o.qp,
           o.psn,
           retx_since - rnr_round_at[slot],
           rnr_backoff(slot)
           ));
    if (gate_closed[slot] && retx_since - gate_changed_at[slot] > GateGraceCycles) begin
      offers_closed++;
      fail($sformatf(
           "retx: qp %0d psn %0d offered %0d cycles after its path gate closed",
           o.qp,
           o.psn,
           retx_since - gate_changed_at[slot]
           ));
    end
    // a QP in backoff is offered nothing, so an offer this late ends the round
    if (rnr_round_at[slot] >= 0 && cycle - rnr_round_at[slot] >= rnr_backoff(slot) - tick_len())
      rnr_round_at[slot] = -1;
    // an offer this soon after a resource NACK was built before the tracker saw the NACK,
    // which it then finds stale
    if (rnr_at.exists(k) && cycle - rnr_at[k] < 24) rnr_racy[slot]++;
    if (trim_wait.exists(k) && int'(o.attempt) >= trim_wait_attempt[k]) trim_wait.delete(k);
    if (nack_at.exists(k)) begin
      if (fate_of.exists(
              k
          ) && fate_of[k] == FateResource &&
              !(probe_times[slot].size() > 0 && probe_times[slot][$] > nack_at[k]))
        if (!retx_hold_used) check_backoff(cycle - nack_at[k]);
      nack_at.delete(k);
    end
    job.due   = cycle + pick(2, 12);
    job.offer = o;
    job.slot  = slot;
    job.life  = life[slot];
    rtx_jobs.push_back(job);
  endfunction

  function automatic void on_edge(edge_evt_t e);
    int slot;
    if (!slot_of.exists(int'(e.qp))) begin
      fail($sformatf("edge: unknown qp %0d", e.qp));
      return;
    end
    slot = slot_of[int'(e.qp)];
    if (flush_seen[slot]) fail($sformatf("edge: event for qp %0d after its flush", e.qp));
    if (tracker_closed[slot]) begin
      if (exp_edge[slot].size() != 0) void'(exp_edge[slot].pop_front());
    end else if (exp_edge[slot].size() == 0) begin
      fail($sformatf(
           "edge: qp %0d unexpected event edge %0d limit %0d", e.qp, e.edge_psn, e.imm_limit));
    end else begin
      edge_exp_t x;
      x = exp_edge[slot].pop_front();
      if (x.edge_psn != e.edge_psn || x.imm != e.imm_limit)
        fail($sformatf(
             "edge: qp %0d got edge %0d limit %0d, expected %0d limit %0d",
             e.qp,
             e.edge_psn,
             e.imm_limit,
             x.edge_psn,
             x.imm
             ));
    end
    if (s_edge_seen[slot] && psn_lt(e.edge_psn, s_edge[slot]))
      fail($sformatf("edge: qp %0d moved back from %0d to %0d", e.qp, s_edge[slot], e.edge_psn));
    s_edge[slot] = e.edge_psn;
    s_edge_seen[slot] = 1;
  endfunction

  function automatic void on_release(release_req_t r);
    int slot;
    tx_cmd_t c;
    slot = slot_of[int'(r.qp)];
    if (!psn_le(r.next_psn, m_cum[slot]) || psn_lt(s_next[slot], r.next_psn))
      fail($sformatf(
           "release: qp %0d at psn %0d is not idle (cum %0d, next %0d)",
           r.qp,
           r.next_psn,
           m_cum[slot],
           s_next[slot]
           ));
    if (ready[slot] && !sched_closed[slot] && !s_need_block[slot] && s_next[slot] == r.next_psn &&
        s_next[slot][5:0] != 0) begin
      c = '0;
      c.kind = CmdRelease;
      c.qp = r.qp;
      c.psn = r.next_psn;
      cmd_q.push_back(c);
      s_need_block[slot] = 1;
    end
  endfunction

  // whether a probe taken now may come from an expiry that issued before SACK
  // reference i
  function automatic bit probe_early(int slot, int i);
    longint taken;
    longint issued;
    longint bound;
    taken  = ack_ref[slot][i];
    issued = sack_issued(ack_ref_id[slot][i]);
    if (issued < 0) return 1;
    bound = ProbeAfterSack + ctrl_held - ack_ref_held[slot][i];
    if (issued - taken > SackWaitFree) bound += issued - taken - SackWaitFree;
    return cycle - taken <= bound;
  endfunction

  function automatic void on_ctrl(ctrl_req_t c);
    int slot;
    peth_t peth;
    bit found;
    bit alt_found;
    if (c.kind != CtrlRprobe) begin
      fail($sformatf("ctrl: kind %0d is not a reliability probe", c.kind));
      return;
    end
    slot = slot_of[int'(c.qp)];
    peth = c.ext[ExtHdrW-1-:$bits(peth_t)];
    if (psn_lt(now_q, peth.ts) || now_q - peth.ts > 200)
      fail($sformatf("ctrl: probe timestamp %0d, now %0d", peth.ts, now_q));
    // no ACK expiry before one timeout from the arm, the last progress or the last expiry
    begin
      longint ref_cycle;
      longint tick;
      longint least;
      bit judged;
      tick  = longint'(glb.tick_cycles == 0 ? 1 : glb.tick_cycles);
      least = longint'(ctx[slot].ack_timeout) * tick - tick - 8;
      // an arm after a SACK that cannot judge the probe may have found the timer
      // still armed, so it cannot judge it either
      judged = 0;
      ref_cycle = 0;
      for (int i = 0; i < ack_ref[slot].size(); i++) begin
        bit valid;
        valid = 1;
        if (ack_ref_kind[slot][i] == RefProgress) begin
          valid = !probe_early(slot, i);
          if (!valid && cycle - ack_ref[slot][i] < longint'(ctx[slot].ack_timeout) * tick)
            probes_excused++;
          if (valid && (probe_sack_nearest < 0 || cycle - ack_ref[slot][i] < probe_sack_nearest))
            probe_sack_nearest = cycle - ack_ref[slot][i];
        end
        if (ack_ref_kind[slot][i] == RefArm)
          for (int j = i - 1; j >= 0; j--)
            if (ack_ref_kind[slot][j] == RefProgress) begin
              valid = !probe_early(slot, j);
              break;
            end
        if (valid && (!judged || ack_ref[slot][i] > ref_cycle)) begin
          judged = 1;
          ref_cycle = ack_ref[slot][i];
        end
      end
      // a probe the model cannot place against a timer start is not passed unseen
      if (!judged) begin
        probes_unjudged++;
        fail($sformatf("ctrl: probe of qp %0d with no start of the ACK timer to judge it from", c.qp));
      end else begin
        if (ctrl_since - ref_cycle < least)
          fail($sformatf(
               "ctrl: probe of qp %0d %0d cycles after the ACK timer started, timeout %0d",
               c.qp,
               ctrl_since - ref_cycle,
               longint'(ctx[slot].ack_timeout) * tick
               ));
        ack_restart(slot, RefProbe, ref_cycle + least, -1);
      end
    end
    probes_seen[slot]++;
    if (int'(c.qp) == trace_qp) $display("%0d probe", cycle);
    probe_times[slot].push_back(cycle);
    if (flush_seen[slot] && cycle - flush_at[slot] > 200)
      fail($sformatf("ctrl: probe for qp %0d after its flush", c.qp));
    if (ready[slot] && !tracker_closed[slot] && m_placed[slot] == m_next[slot] &&
        cycle - last_progress[slot] > 20 * int'(glb.tick_cycles) * ack_timeout_ticks)
      fail($sformatf("ctrl: probe for idle qp %0d long after its last progress", c.qp));
    found = (c.plane == last_plane[slot] && c.ev == last_ev[slot]);
    foreach (pkts[kk]) begin
      if ((kk >> 32) == longint'(slot) &&
          (pkts[kk].live || cycle - pkts[kk].freed_at < 200) &&
          (pkts[kk].plane == c.plane && pkts[kk].ev == c.ev ||
           pkts[kk].prev_plane == c.plane && pkts[kk].prev_ev == c.ev))
        found = 1;
    end
    if (!found) begin
      alt_found = ({c.plane, c.ev} inside {last_alts[slot]});
      foreach (pkts[kk]) begin
        if ((kk >> 32) == longint'(slot) &&
            (pkts[kk].live || cycle - pkts[kk].freed_at < 200) &&
            (alt_cur.exists(kk) && {c.plane, c.ev} inside {alt_cur[kk]} ||
             alt_prev.exists(kk) && {c.plane, c.ev} inside {alt_prev[kk]}))
          alt_found = 1;
      end
      if (alt_found) probes_on_alt++;
      found = alt_found;
    end
    if (!found)
      fail($sformatf(
           "ctrl: probe plane %0d ev %0d matches no transmission of qp %0d", c.plane, c.ev, c.qp));
    if (!r_silent[slot]) send_sack(slot);
  endfunction

  function automatic void on_placed(placed_evt_t p);
    int slot;
    slot = slot_of[int'(p.qp)];
    if (p.flush) begin
      if (!tracker_closed[slot]) fail($sformatf("placed: flush of qp %0d before its marker", p.qp));
      if (flush_seen[slot]) fail($sformatf("placed: second flush of qp %0d", p.qp));
      if (p.code != (err_seen[slot] ? err_code_seen[slot] : ErrNone))
        fail($sformatf(
             "placed: flush of qp %0d with code %0d, raised %0d",
             p.qp,
             p.code,
             err_seen[slot] ? err_code_seen[slot] : ErrNone
             ));
      if (exp_placed[slot].size() != 0)
        fail($sformatf(
             "placed: flush of qp %0d before %0d placed moves", p.qp, exp_placed[slot].size()));
      flush_seen[slot] = 1;
      flush_at[slot]   = cycle;
      return;
    end
    if (flush_seen[slot]) fail($sformatf("placed: event for qp %0d after its flush", p.qp));
    for (int i = 0; i < sack_open[slot].size(); i++) begin
      longint id;
      id = sack_open[slot][i];
      if (sack_seen[id] < 0 && sack_placed_valid[id] && psn_le(sack_placed[id], p.placed_psn))
        sack_shown(id);
    end
    sack_prune(slot);
    // moves of a held output may be merged, so an event may skip expected moves
    // but never goes back or names a PSN the rules did not reach
    if (exp_placed[slot].size() == 0) begin
      fail($sformatf("placed: qp %0d unexpected move to %0d", p.qp, p.placed_psn));
    end else begin
      int at;
      at = -1;
      foreach (exp_placed[slot][i]) if (at < 0 && exp_placed[slot][i] == p.placed_psn) at = i;
      if (at < 0)
        fail($sformatf(
             "placed: qp %0d moved to %0d, expected %0d or a later move",
             p.qp,
             p.placed_psn,
             exp_placed[slot][0]
             ));
      else begin
        placed_merged += at;
        repeat (at + 1) void'(exp_placed[slot].pop_front());
      end
    end
  endfunction

  function automatic void on_ack(ack_evt_t a);
    int slot;
    bit found;
    slot = slot_of[int'(a.qp)];
    if (int'(a.qp) == trace_qp)
      $display("%0d ack bytes %0d pkts %0d rtt %0d refl %0d path %0d", cycle, a.acked_bytes,
               a.pkt_count, a.rtt_valid, a.refl_valid, a.refl_path);
    acked_bytes_seen[slot] += a.acked_bytes;
    // bytes past a SACK's show its row operation issued, bytes that cover its own
    // show its job's block operations done
    for (int i = 0; i < sack_open[slot].size(); i++) begin
      longint id;
      id = sack_open[slot][i];
      if (sack_seen[id] < 0 && acked_bytes_seen[slot] > sack_bytes_before[id]) sack_shown(id);
      if (sack_done[id] < 0 && sack_bytes_after[id] > sack_bytes_before[id] &&
          acked_bytes_seen[slot] >= sack_bytes_after[id])
        sack_done[id] = cycle;
    end
    sack_prune(slot);
    if (!tracker_closed[slot] && acked_bytes_seen[slot] > acked_bytes_model[slot])
      fail($sformatf(
           "ack: qp %0d acknowledged %0d bytes, model %0d",
           a.qp,
           acked_bytes_seen[slot],
           acked_bytes_model[slot]
           ));
    if ((a.rtt_valid || a.refl_valid) && a.pkt_count == 0)
      fail($sformatf("ack: qp %0d RTT or reflected path from a SACK that counts no packet", a.qp));
    if (check_refl && a.rtt_valid && !a.refl_valid)
      fail($sformatf("ack: qp %0d RTT report of a newest SACK without its reflected path", a.qp));
    if (check_refl && a.refl_valid) begin
      found = 0;
      refl_seen[slot]++;
      while (exp_refl[slot].size() > 0 && !found) begin
        refl_exp_t x;
        x = exp_refl[slot].pop_front();
        found = x.marked == a.refl_marked && x.path == a.refl_path;
      end
      if (!found)
        fail($sformatf(
             "ack: qp %0d reflected path %0d marked %0d matches no newest SACK",
             a.qp,
             a.refl_path,
             a.refl_marked
             ));
    end
    if (a.rtt_valid) begin
      found = 0;
      while (exp_rtt[slot].size() > 0 && !found) begin
        rtt_exp_t x;
        longint   at;
        x  = exp_rtt[slot].pop_front();
        at = longint'(32'(a.rtt + x.base)) - longint'(32'(now_q - TsW'(cycle - x.now)));
        if (x.ecn == a.ecn_count && x.pkts == a.pkt_count && x.bp == a.bp_level &&
            at >= 0 && at <= 3000)
          found = 1;
      end
      if (!found)
        fail($sformatf(
             "ack: qp %0d rtt %0d ecn %0d pkts %0d matches no newest SACK",
             a.qp,
             a.rtt,
             a.ecn_count,
             a.pkt_count
             ));
    end
  endfunction

  function automatic void on_path(path_evt_t p);
    int slot;
    slot = slot_of[int'(p.qp)];
    if (int'(p.qp) == trace_qp) $display("%0d path %s", cycle, p.kind.name());
    if (p.kind == PathEvtTrim) trims_seen[slot]++;
    else if (p.kind != PathEvtTimeout)
      fail($sformatf("path: qp %0d unexpected kind %0d", p.qp, p.kind));
    // a per-packet timeout needs the timer enabled and a packet on that path sent long enough ago
    if (p.kind == PathEvtTimeout) begin
      bit found;
      longint tick;
      tick = longint'(glb.tick_cycles == 0 ? 1 : glb.tick_cycles);
      if (!ctx[slot].pkt_timer_en)
        fail($sformatf("path: timeout report for qp %0d with the per-packet timer off", p.qp));
      found = 0;
      foreach (pkts[kk]) begin
        if ((kk >> 32) == longint'(slot) && (pkts[kk].live || cycle - pkts[kk].freed_at < 400 ||
                                              ift_returned < pkts[kk].ret_mark) &&
            pkts[kk].paths[p.path] &&
            cycle - pkts[kk].prev_tx_at >= longint'(ctx[slot].pkt_timeout) * tick - tick - 8)
          found = 1;
      end
      if (!found && !tracker_closed[slot])
        fail($sformatf(
             "path: timeout report for qp %0d path %0d before any packet on it timed out",
             p.qp,
             p.path
             ));
    end
    if (check_no_offer) fail($sformatf("path: report for qp %0d with no loss", p.qp));
    if (trims_seen[slot] > trims_expected[slot] + trims_maybe[slot])
      fail($sformatf(
           "path: qp %0d %0d trim reports for %0d applied trimmed NACKs",
           p.qp,
           trims_seen[slot],
           trims_expected[slot]
           ));
  endfunction

  function automatic void on_err(err_req_t e);
    int slot;
    slot = slot_of[int'(e.qp)];
    errors_seen++;
    if (err_seen[slot] || tracker_closed[slot])
      fail($sformatf("err: second error for qp %0d (code %0d)", e.qp, e.code));
    if (((allowed_err[slot] >> int'(e.code)) & 1) == 0)
      fail($sformatf("err: qp %0d unexpected code %0d", e.qp, e.code));
    if (needed_err[slot] == int'(e.code)) needed_err[slot] = -1;
    if (e.code == ErrRnrExc && (m_rnr[slot] + rnr_band[slot] < int'(ctx[slot].resource_retry_limit) + 1 ||
                                m_rnr[slot] > int'(ctx[slot].resource_retry_limit) + 1 +
                                    rnr_racy[slot]))
      fail($sformatf(
           "err: ErrRnrExc after %0d resource NACKs, limit %0d",
           m_rnr[slot],
           ctx[slot].resource_retry_limit
           ));
    err_seen[slot] = 1;
    err_code_seen[slot] = e.code;
    close_qp(slot);
  endfunction

  function automatic void on_cfg_rsp(cfg_rsp_t r);
    cfg_exp_t x;
    if (cfg_exp_q.size() == 0) begin
      fail("cfg: answer with no request");
      return;
    end
    x = cfg_exp_q.pop_front();
    if (r.err != x.err) fail($sformatf("cfg: kind %0d answered err %0d", x.kind, r.err));
    case (x.kind)
      CfgQpcRead:
      if (r.rdata != x.data) fail($sformatf("cfg: qpc readback of slot %0d differs", x.slot));
      CfgStatsQp: check_qp_stats(x.slot, r.rdata);
      CfgStatsUnit: check_unit_stats(r.rdata);
      CfgStatsDrops: check_drop_stats(r.rdata);
      default: ;
    endcase
  endfunction

  function automatic void check_qp_stats(int slot, logic [CfgRowW-1:0] row);
    int low;
    int high;
    if (row[CfgRowW-1:128] != '0) fail("stats: qp row has bits set above 127");
    if (longint'(row[31:0]) != acked_pkts_model[slot])
      fail($sformatf(
           "stats: qp %0d acknowledged %0d, model %0d (%0d more flushed)",
           qp_of[slot],
           row[31:0],
           acked_pkts_model[slot],
           flushed_pkts_model[slot]
           ));
    low = rtx_matched[slot] - rtx_racy[slot];
    if (int'(row[47:32]) > rtx_committed[slot] || int'(row[47:32]) < low)
      fail($sformatf(
           "stats: qp %0d retransmits %0d, committed %0d",
           qp_of[slot],
           row[47:32],
           rtx_committed[slot]
           ));
    for (int r = 1; r <= 4; r++) begin
      low  = nacks_applied[slot][r];
      high = nacks_sent[slot][r];
      if (int'(row[64+16*(r-1)+:16]) < low || int'(row[64+16*(r-1)+:16]) > high)
        fail($sformatf(
             "stats: qp %0d NACK reason %0d count %0d, sent %0d applied %0d",
             qp_of[slot],
             r,
             row[64+16*(r-1)+:16],
             high,
             low
             ));
    end
    $display("trk_ind: qp %0d stats acked %0d rtx %0d timeouts %0d nacks %0d/%0d/%0d/%0d",
             qp_of[slot], row[31:0], row[47:32], row[63:48], row[79:64], row[95:80], row[111:96],
             row[127:112]);
  endfunction

  function automatic void check_unit_stats(logic [CfgRowW-1:0] row);
    longint acked;
    acked = 0;
    for (int s = 0; s < num_qps; s++) acked += acked_pkts_model[s];
    if (row[15:0] != '0) fail($sformatf("stats: %0d entries in use at rest", row[15:0]));
    if (row[31:16] != '0) fail($sformatf("stats: %0d blocks in use at rest", row[31:16]));
    if (int'(row[95:64]) != errors_seen)
      fail($sformatf("stats: %0d errors raised, seen %0d", row[95:64], errors_seen));
    if (longint'(row[159:128]) != sacks_accepted)
      fail($sformatf("stats: %0d SACKs received, sent %0d", row[159:128], sacks_accepted));
    if (reset_at < 0 && longint'(row[383:352]) < acked)
      fail($sformatf("stats: unit acknowledged %0d, model at least %0d", row[383:352], acked));
    if (row[CfgRowW-1:384] != '0) fail("stats: unit row has bits set above 383");
    $display("trk_ind: unit stats stale %0d errors %0d stale SACKs %0d SACKs %0d acked %0d",
             row[63:32], row[95:64], row[127:96], row[159:128], row[383:352]);
  endfunction

  // SACKs past the next PSN, dropped whole and counted in bits 63:32
  function automatic void check_drop_stats(logic [CfgRowW-1:0] row);
    $display("trk_ind: drops: %0d SACKs for QPs not ready, %0d past the next PSN (model %0d to %0d, %0d forged)",
             row[31:0], row[63:32], beyond_model, beyond_model + beyond_maybe, forged_sent);
    if (longint'(row[63:32]) < beyond_model || longint'(row[63:32]) > beyond_model + beyond_maybe)
      fail($sformatf(
           "stats: %0d SACKs dropped past the next PSN, model %0d (%0d uncertain)",
           row[63:32],
           beyond_model,
           beyond_maybe
           ));
  endfunction

  // drive and sample, once per cycle
  bit release_with_cfg;

  function automatic bit busy();
    if (cmd_q.size() || hdr_q.size() || cfg_q.size() || qp_evt_q.size() || rtx_jobs.size() ||
        fab.size() || cfg_exp_q.size() || cmd_valid || hdr_valid || cfg_req_valid || qp_evt_valid)
      return 1;
    return 0;
  endfunction

  function automatic void clear_model();
    cmd_q.delete();
    hdr_q.delete();
    hdr_slot_q.delete();
    hdr_at_q.delete();
    cfg_q.delete();
    cfg_pending.delete();
    cfg_exp_q.delete();
    qp_evt_q.delete();
    gate_q.delete();
    rtx_jobs.delete();
    fab.delete();
    pkts.delete();
    alt_cur.delete();
    alt_prev.delete();
    recv.delete();
    nack_at.delete();
    rnr_at.delete();
    trim_wait.delete();
    trim_wait_attempt.delete();
    ret_reached.delete();
    sack_free_mark.delete();
    sack_seen.delete();
    sack_done.delete();
    sack_bytes_before.delete();
    sack_bytes_after.delete();
    sack_placed_valid.delete();
    sack_placed.delete();
    sack_first = sack_count;
    offer_left.delete();
    trim_att.delete();
    decl_at.delete();
    decl_att.delete();
    retx_new = 1;
    ctrl_new = 1;
    ift_alloc = 0;
    ift_freeable = 0;
    ift_returned = 0;
    blk_alloc = 0;
    blk_freeable = 0;
    blk_returned = 0;
    ift_credit = IftEntries;
    blk_credit = NumBlocks;
    data_commits = 0;
    sacks_accepted = 0;
    forged_sent = 0;
    placed_merged = 0;
    beyond_model = 0;
    beyond_maybe = 0;
    errors_seen = 0;
    latency_armed = 0;
    for (int s = 0; s < MaxQps; s++) begin
      ready[s] = 0;
      tracker_closed[s] = 0;
      sched_closed[s] = 0;
      flush_seen[s] = 0;
      err_seen[s] = 0;
      life[s]++;
      exp_edge[s].delete();
      exp_placed[s].delete();
      blocks[s].delete();
      sack_open[s].delete();
    end
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    now_q <= now_q + 1'b1;
    if (!rst_ni) begin
      if (cfg_req_ready || qp_evt_ready || cmd_ready || hdr_ready || cfg_rsp_valid || retx_valid ||
          edge_valid || release_valid || ctrl_valid || placed_valid || ack_valid || path_valid ||
          err_valid || ift_ret != '0 || blk_ret != '0)
        fail("reset: a valid or ready output is high in reset");
      cmd_valid <= 1'b0;
      hdr_valid <= 1'b0;
      qp_evt_valid <= 1'b0;
      if (release_with_cfg && cfg_q.size() > 0) begin
        // offered across the release, so it is valid in the first cycle out of reset
        cfg_req <= cfg_q[0];
        cfg_req_valid <= 1'b1;
      end else begin
        cfg_req_valid <= 1'b0;
      end
    end else begin
      step();
    end
  end

  function automatic void drive_hdr(int pos);
    hdr <= hdr_q[pos];
    hdr_cur_at = hdr_at_q[pos];
    hdr_q.delete(pos);
    hdr_slot_q.delete(pos);
    hdr_at_q.delete(pos);
    hdr_valid <= 1'b1;
  endfunction

  function automatic int held_sack(int slot);
    foreach (hdr_q[i]) if (hdr_q[i].opcode == OpSack && hdr_slot_q[i] == slot) return i;
    return -1;
  endfunction

  // SACKs wait for a data commit of their QP and are then driven in the same cycle,
  // one cycle or two cycles after it is taken; one held too long goes out alone
  task automatic drive_race();
    bit hdr_free;
    bit port_idle;
    int pos;
    hdr_free = !hdr_valid || hdr_ready;
    pos = -1;
    if (!cmd_valid || cmd_ready) begin
      if (cmd_q.size() > 0 && race_plan < 0 && race_release_at < 0) begin
        tx_cmd_t c;
        int slot;
        c = cmd_q.pop_front();
        slot = slot_of[int'(c.qp)];
        cmd <= c;
        cmd_valid <= 1'b1;
        port_idle = !hdr_valid && hdr_ready;
        if (c.kind == CmdData && port_idle && held_sack(slot) >= 0 && chance(700000)) begin
          race_plan = pick(0, 2);
          race_slot = slot;
          if (race_plan == 0) begin
            race_plan = -1;
            if (hdr_free) pos = held_sack(slot);
          end
        end
      end else begin
        cmd_valid <= 1'b0;
      end
    end
    if (!hdr_free) return;
    if (pos < 0 && race_release_at >= 0 && cycle >= race_release_at) begin
      pos = held_sack(race_slot);
      race_release_at = -1;
    end
    if (pos < 0) begin
      foreach (hdr_q[i]) begin
        if (pos < 0 && (hdr_q[i].opcode != OpSack || cycle - hdr_at_q[i] > race_hold_max ||
                        !traffic_on))
          pos = i;
      end
    end
    if (pos >= 0) drive_hdr(pos);
    else hdr_valid <= 1'b0;
  endtask

  task automatic step();
    bit any;
    any = 0;
    if (retx_valid && retx_new) retx_since = cycle;
    retx_new = !retx_valid || retx_ready || retx_decline;
    if (ctrl_valid && ctrl_new) ctrl_since = cycle;
    ctrl_new = !ctrl_valid || ctrl_ready;
    if (ctrl_valid && !ctrl_ready) ctrl_held++;

    // outputs
    if (retx_valid && retx_ready) begin
      on_retx(retx);
      any = 1;
    end
    // a declined offer leaves the port and its QP goes to the queue tail
    if (retx_valid && cycle - declined_at <= 2 && cycle > declined_at && retx.qp == declined.qp &&
        retx.psn == declined.psn)
      fail($sformatf(
           "retx: qp %0d psn %0d shown again %0d cycles after it was declined",
           retx.qp,
           retx.psn,
           cycle - declined_at
           ));
    if (retx_valid && retx_decline && !retx_ready) begin
      on_decline(retx);
      any = 1;
    end
    if (edge_valid && edge_ready) begin
      on_edge(edge_evt);
      any = 1;
    end
    if (release_valid && release_ready) begin
      on_release(release_req);
      any = 1;
    end
    if (ctrl_valid && ctrl_ready) begin
      on_ctrl(ctrl);
      any = 1;
    end
    if (placed_valid && placed_ready) begin
      on_placed(placed_evt);
      any = 1;
    end
    if (ack_valid && ack_ready) begin
      on_ack(ack_evt);
      any = 1;
    end
    if (path_valid && path_ready) begin
      on_path(path_evt);
      any = 1;
    end
    if (err_valid && err_ready) begin
      on_err(err);
      any = 1;
    end
    if (cfg_rsp_valid && trace_qp >= 0) $display("%0d cfg answer err %0d", cycle, cfg_rsp.err);
    if (cfg_rsp_valid) on_cfg_rsp(cfg_rsp);
    if (ift_ret != '0 || blk_ret != '0) any = 1;
    if (ift_ret > 2'd1 || blk_ret > 2'd1)
      fail($sformatf("credits: %0d entries and %0d blocks returned in one cycle", ift_ret, blk_ret
           ));
    for (int n = 1; n <= int'(ift_ret); n++) ret_reached[ift_returned+n] = cycle;
    ift_returned += ift_ret;
    blk_returned += blk_ret;
    ift_credit += ift_ret;
    blk_credit += blk_ret;
    if (ift_returned > ift_freeable)
      fail($sformatf(
           "credits: %0d entries returned, only %0d freed by the rules", ift_returned, ift_freeable
           ));
    if (blk_returned > blk_freeable)
      fail($sformatf(
           "credits: %0d blocks returned, only %0d freed by the rules", blk_returned, blk_freeable
           ));
    if (any) last_activity = cycle;

    // inputs taken
    if (cmd_valid && cmd_ready) begin
      if (int'(cmd.qp) == trace_qp)
        $display(
            "%0d cmd %s psn %0d att %0d ift %0d.%0d nopath %0d line %0d lap %0d path %0d %0d/%0d",
            cycle,
            cmd.kind.name(),
            cmd.psn,
            cmd.attempt,
            cmd.ift,
            cmd.gen,
            cmd.no_path,
            cmd.line,
            cmd.lap,
            cmd.path,
            cmd.plane,
            cmd.ev
        );
      model_cmd(cmd);
      if (cmd.kind inside {CmdData, CmdRtx} && !cmd.no_path) send_wire(slot_of[int'(cmd.qp)], cmd);
      if (cmd.kind == CmdData) begin
        race_commit_at[slot_of[int'(cmd.qp)]] = cycle;
        if (race_plan > 0 && slot_of[int'(cmd.qp)] == race_slot) begin
          race_release_at = cycle + race_plan - 1;
          race_plan = -1;
        end
      end
    end
    if (hdr_valid && hdr_ready) begin
      int slot;
      slot = slot_of[int'(hdr.qp)];
      if (int'(hdr.qp) == trace_qp) begin
        seth_t t_seth;
        neth_t t_neth;
        cc_state_t t_cc;
        t_seth = hdr.ext[ExtHdrW-1-:$bits(seth_t)];
        t_neth = hdr.ext[ExtHdrW-1-:$bits(neth_t)];
        t_cc = hdr.ext[$bits(cc_state_t)-1:0];
        if (hdr.opcode == OpSack)
          $display(
              "%0d sack cum %0d placed %0d base %0d mask %h mpr %0d seq %0d pkts %0d path %0d",
              cycle,
              t_seth.cum_ack,
              t_seth.placed_psn,
              t_seth.bitmap_base,
              t_seth.bitmap,
              t_seth.mpr_blocks,
              t_seth.sack_seq,
              t_cc.pkt_count,
              t_cc.path
          );
        else
          $display(
              "%0d nack psn %0d %s att %0d", cycle, t_neth.psn, t_neth.reason.name(), t_neth.attempt
          );
      end
      if (hdr.opcode == OpSack) begin
        longint distance;
        int bin;
        distance = cycle - race_commit_at[slot];
        bin = 3;
        if (distance >= 0 && distance <= 2) bin = int'(distance);
        if (race_on) race_hist[bin]++;
        sacks_accepted++;
        sack_free_mark[sack_count] = ift_freeable + 1;
        sack_seen[sack_count] = -1;
        sack_done[sack_count] = -1;
        sack_bytes_before[sack_count] = acked_bytes_model[slot];
        sack_bytes_after[sack_count] = acked_bytes_model[slot];
        sack_placed_valid[sack_count] = 0;
        sack_count++;
        if (ready[slot] && !tracker_closed[slot])
          model_sack(slot, hdr.ext[ExtHdrW-1-:$bits(seth_t)], hdr.ext[$bits(cc_state_t)-1:0],
                     sack_count - 1);
        else begin
          seth_t t_seth;
          t_seth = hdr.ext[ExtHdrW-1-:$bits(seth_t)];
          if (psn_lt(m_next[slot], t_seth.cum_ack) || psn_lt(m_next[slot], t_seth.placed_psn))
            beyond_maybe++;
        end
      end else begin
        neth_t neth;
        neth = hdr.ext[ExtHdrW-1-:$bits(neth_t)];
        model_nack(slot, neth);
        if (neth.reason == NackTrimmed && nack_latency_max > 0 && !latency_armed) begin
          latency_armed = 1;
          latency_start = cycle;
        end
      end
    end
    if (cfg_req_valid && cfg_req_ready) begin
      cfg_exp_t x;
      if (trace_qp >= 0)
        $display(
            "%0d cfg taken write %0d table %0d index %0d",
            cycle,
            cfg_req.write,
            cfg_req.table_id,
            cfg_req.index
        );
      x = cfg_pending.pop_front();
      x.issued = cycle;
      cfg_exp_q.push_back(x);
    end
    if (qp_evt_valid && qp_evt_ready && qp_evt.state == QpReady)
      model_ready(slot_of[int'(qp_evt.qp)]);

    // fabric due now
    if (fab.exists(cycle)) begin
      for (int i = 0; i < fab[cycle].size(); i++) begin
        fab_ev_t e;
        e = fab[cycle][i];
        if (e.life != life[e.slot]) continue;
        if (e.kind == EvArrive) begin
          responder_arrive(e);
        end else begin
          hdr_q.push_back(e.hdr);
          hdr_slot_q.push_back(e.slot);
          hdr_at_q.push_back(cycle);
        end
      end
      fab.delete(cycle);
    end
    if (hdr_q.size() > hdr_backlog) hdr_backlog = hdr_q.size();
    if (hdr_valid && hdr_q.size() > 0) begin
      hdr_busy_cycles++;
      if (hdr_ready) hdr_busy_taken++;
    end
    responder_tick();
    sched_rtx();
    sched_data();
    // an applied trimmed NACK is answered by an offer unless the PSN is freed first
    if (cycle % 64 == 0) begin
      longint done[$];
      foreach (trim_wait[k]) begin
        int s;
        s = int'(k >> 32);
        if (!pkts.exists(k) || !pkts[k].live || tracker_closed[s] || sched_closed[s]) begin
          done.push_back(k);
        end else if (!gate_closed[s] && cycle - trim_wait[k] > TrimAnswerCycles) begin
          fail($sformatf(
               "retx: qp %0d psn %0d trimmed at attempt %0d, no offer in %0d cycles",
               qp_of[s],
               PsnW'(k),
               trim_wait_attempt[k] - 1,
               TrimAnswerCycles
               ));
          done.push_back(k);
        end
      end
      foreach (done[i]) trim_wait.delete(done[i]);
    end
    if (cfg_exp_q.size() > 0 && cycle - cfg_exp_q[0].issued > 2000)
      fail("cfg: no answer within 2000 cycles");

    // drive inputs
    if (race_on) begin
      drive_race();
    end else begin
      if (!cmd_valid || cmd_ready) begin
        if (cmd_q.size() > 0 && !chance(in_gap_ppm)) begin
          cmd <= cmd_q.pop_front();
          cmd_valid <= 1'b1;
        end else begin
          cmd_valid <= 1'b0;
        end
      end
      if (!hdr_valid || hdr_ready) begin
        int pos;
        pos = -1;
        foreach (hdr_q[i]) begin
          if (pos < 0 && !(hdr_q[i].opcode == OpSack && sched_closed[hdr_slot_q[i]] &&
                           !flush_seen[hdr_slot_q[i]]))
            pos = i;
        end
        if (pos >= 0 && !chance(in_gap_ppm)) drive_hdr(pos);
        else hdr_valid <= 1'b0;
      end
    end
    release_with_cfg = 0;
    if (cfg_req_valid && cfg_req_ready) void'(cfg_q.pop_front());
    if (cfg_q.size() > 0) begin
      cfg_req <= cfg_q[0];
      cfg_req_valid <= 1'b1;
    end else begin
      cfg_req_valid <= 1'b0;
    end
    if (!qp_evt_valid || qp_evt_ready) begin
      if (qp_evt_q.size() > 0) begin
        qp_evt <= qp_evt_q.pop_front();
        qp_evt_valid <= 1'b1;
      end else begin
        qp_evt_valid <= 1'b0;
      end
    end
    gate_step();
  endtask

  // path gate events of the path manager: a QP closed now and then, reopened later
  task automatic gate_step();
    if (path_gate_valid && path_gate_ready) begin
      int slot;
      slot = slot_of[int'(path_gate.qp)];
      gate_closed[slot] = !path_gate.open;
      gate_changed_at[slot] = cycle;
      if (path_gate.open) begin
        // pending PSNs get a fresh allowance for their offer from the reopening
        foreach (trim_wait[k]) if (int'(k >> 32) == slot) trim_wait[k] = cycle;
      end else begin
        gate_closes++;
      end
    end
    if (gate_ppm > 0 && traffic_on) begin
      int slot;
      slot = pick(0, num_qps - 1);
      if (ready[slot] && !sched_closed[slot] && gate_open_due[slot] < 0 && chance(gate_ppm)) begin
        gate_evt_t e;
        e.qp = qp_of[slot];
        e.gate = GatePath;
        e.open = 1'b0;
        gate_q.push_back(e);
        gate_open_due[slot] = cycle + pick(200, 3000);
      end
    end
    for (int s = 0; s < num_qps; s++) begin
      if (gate_open_due[s] >= 0 && (cycle >= gate_open_due[s] && !gate_hold || draining)) begin
        gate_evt_t e;
        e.qp = qp_of[s];
        e.gate = GatePath;
        e.open = 1'b1;
        gate_q.push_back(e);
        gate_open_due[s] = -1;
      end
    end
    if (!path_gate_valid || path_gate_ready) begin
      if (gate_q.size() > 0 && !chance(in_gap_ppm)) begin
        path_gate <= gate_q.pop_front();
        path_gate_valid <= 1'b1;
      end else begin
        path_gate_valid <= 1'b0;
      end
    end
  endtask

  // random backpressure on every output
  always @(posedge clk_i) begin
    if (!retx_hold && !rng.chance(bp_ppm)) begin
      retx_ready <= 1'b1;
      retx_decline_want <= 1'b0;
    end else begin
      retx_ready <= 1'b0;
      retx_decline_want <= decline_ppm > 0 && (!retx_hold || hold_decline) &&
          rng.chance(decline_ppm);
    end
    edge_ready <= !(burst_hold && burst_sack_outputs) && !rng.chance(bp_ppm);
    release_ready <= !rng.chance(bp_ppm);
    ctrl_ready <= !rng.chance(bp_ppm);
    placed_ready <= !(burst_hold && burst_sack_outputs) && !rng.chance(bp_ppm);
    ack_ready <= !(burst_hold && burst_sack_outputs) && !rng.chance(bp_ppm);
    path_ready <= !burst_hold && !rng.chance(bp_ppm);
    err_ready <= !rng.chance(bp_ppm);
  end

  // phases
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  // hold is raised for a random time after a random gap until the traffic is sent
  task automatic hold_while_traffic(ref bit hold, input int gap_min, input int gap_max,
                                    input int hold_min, input int hold_max);
    while (data_commits < packets_target) begin
      wait_cycles(pick(gap_min, gap_max));
      hold = 1;
      wait_cycles(pick(hold_min, hold_max));
      hold = 0;
    end
  endtask

  task automatic wait_cfg_idle();
    while (cfg_q.size() > 0 || cfg_exp_q.size() > 0 || cfg_req_valid) @(posedge clk_i);
  endtask

  task automatic bring_up(int first_slot, int count, bit written);
    qp_state_evt_t e;
    e = '0;
    for (int s = first_slot; s < first_slot + count; s++) begin
      if (!written) cfg_write_qpc(s);
    end
    wait_cfg_idle();
    for (int s = first_slot; s < first_slot + count; s++) begin
      cfg_read(TblQpc, CfgIndexW'(qp_of[s]), 1'b0, CfgQpcRead, s, qpc_kept(ctx[s]), 1'b0);
    end
    wait_cfg_idle();
    for (int s = first_slot; s < first_slot + count; s++) begin
      e.qp = qp_of[s];
      e.state = QpReady;
      e.code = ErrNone;
      qp_evt_q.push_back(e);
    end
    while (qp_evt_q.size() > 0 || qp_evt_valid) @(posedge clk_i);
  endtask

  task automatic do_reset(int cycles);
    rst_ni <= 1'b0;
    wait_cycles(cycles);
    clear_model();
    for (int s = 0; s < num_qps; s++) cfg_write_qpc(s);
    release_with_cfg = 1;
    @(posedge clk_i);
    rst_ni <= 1'b1;
  endtask

  function automatic bit slot_quiet(int s);
    if (!ready[s]) return 1;
    if (tracker_closed[s]) return flush_seen[s];
    if (sched_closed[s]) return 0;
    return m_cum[s] == s_next[s] && m_placed[s] == s_next[s] && m_next[s] == s_next[s] &&
        blocks[s].size() == 0 && exp_edge[s].size() == 0 && exp_placed[s].size() == 0;
  endfunction

  task automatic drain(longint limit);
    longint start;
    bit quiet;
    draining = 1;
    start = cycle;
    forever begin
      @(posedge clk_i);
      quiet = !busy() && ift_returned == ift_freeable && blk_returned == blk_freeable &&
          cycle - last_activity > 100;
      for (int s = 0; s < num_qps; s++) quiet &= slot_quiet(s);
      if (quiet) break;
      if (cycle - start > limit) begin
        for (int s = 0; s < num_qps; s++)
        if (!slot_quiet(s))
          $display(
              "trk_ind: qp %0d not quiet: cum %0d placed %0d next %0d blocks %0d edges %0d",
              qp_of[s],
              m_cum[s],
              m_placed[s],
              s_next[s],
              blocks[s].size(),
              exp_edge[s].size()
          );
        $display("trk_ind: ift %0d/%0d/%0d blk %0d/%0d/%0d busy %0d", ift_alloc, ift_freeable,
                 ift_returned, blk_alloc, blk_freeable, blk_returned, busy());
        fail($sformatf("drain: not quiet %0d cycles after traffic stopped", limit));
        return;
      end
    end
  endtask

  task automatic final_checks();
    int ack_timeout_cycles;
    ack_timeout_cycles = ack_timeout_ticks * int'(glb.tick_cycles == 0 ? 1 : glb.tick_cycles);
    if (ift_returned != ift_alloc)
      fail($sformatf("credits: %0d entries allocated, %0d returned", ift_alloc, ift_returned));
    if (blk_returned != blk_alloc)
      fail($sformatf("credits: %0d blocks allocated, %0d returned", blk_alloc, blk_returned));
    for (int s = 0; s < num_qps; s++) begin
      if (!ready[s]) continue;
      if (needed_err[s] >= 0)
        fail($sformatf("err: qp %0d never raised code %0d", qp_of[s], needed_err[s]));
      if (!tracker_closed[s] && acked_bytes_seen[s] != acked_bytes_model[s])
        fail($sformatf(
             "ack: qp %0d acknowledged %0d bytes, model %0d",
             qp_of[s],
             acked_bytes_seen[s],
             acked_bytes_model[s]
             ));
      if (check_refl && refl_newest[s] > 0 && refl_seen[s] == 0)
        fail($sformatf("ack: qp %0d applied %0d newest SACKs that count packets and reported no reflected path",
                       qp_of[s], refl_newest[s]));
      if (!tracker_closed[s] && (trims_seen[s] > trims_expected[s] + trims_maybe[s] ||
                                 trims_seen[s] < trims_expected[s] - trims_racy[s]))
        fail($sformatf(
             "path: qp %0d %0d trim reports, %0d trimmed NACKs applied (%0d racy)",
             qp_of[s],
             trims_seen[s],
             trims_expected[s],
             trims_racy[s]
             ));
    end
    // no probe once everything is placed
    begin
      int probes_before[MaxQps];
      for (int s = 0; s < num_qps; s++) probes_before[s] = probes_seen[s];
      wait_cycles(3 * ack_timeout_cycles + 200);
      for (int s = 0; s < num_qps; s++)
      if (probes_seen[s] != probes_before[s])
        fail($sformatf("ctrl: qp %0d probed after everything was placed", qp_of[s]));
    end
    responder_hold = 1;
    while (busy()) @(posedge clk_i);
    wait_cycles(200);
    for (int s = 0; s < num_qps; s++)
      if (ready[s]) cfg_read(TblStats, CfgIndexW'(qp_of[s]), 1'b0, CfgStatsQp, s, '0, 1'b0);
    cfg_read(TblStats, UnitRow, 1'b0, CfgStatsUnit, 0, '0, 1'b0);
    cfg_read(TblStats, UnitRow + 1'b1, 1'b0, CfgStatsDrops, 0, '0, 1'b0);
    wait_cfg_idle();
    responder_hold = 0;
  endtask

  // scenarios
  task automatic run_traffic();
    traffic_on = 1;
    while (data_commits < packets_target) begin
      @(posedge clk_i);
      if (reset_at > 0 && cycle == reset_at) begin
        $display("trk_ind: reset at cycle %0d with %0d commits", cycle, data_commits);
        traffic_on = 0;
        do_reset(pick(1, 6));
        reset_at = -1;
        bring_up(0, num_qps, 1);
        traffic_on = 1;
      end
    end
    traffic_on = 0;
  endtask

  task automatic test_random();
    bring_up(0, num_qps, 0);
    run_traffic();
    drain(200_000);
    final_checks();
  endtask

  task automatic test_cfg();
    bring_up(0, num_qps, 0);
    // writes to statistics and unknown tables or rows are refused
    cfg_read(TblStats, CfgIndexW'(qp_of[0]), 1'b1, CfgExpectErr, 0, '0, 1'b1);
    cfg_read(TblPathProfile, '0, 1'b0, CfgExpectErr, 0, '0, 1'b1);
    cfg_read(TblQpc, CfgIndexW'(NumQp), 1'b0, CfgExpectErr, 0, '0, 1'b1);
    cfg_read(TblStats, 20'h40000, 1'b0, CfgExpectErr, 0, '0, 1'b1);
    wait_cfg_idle();
    // answered within 64 cycles with the outputs drained
    begin
      longint t0;
      cfg_read(TblQpc, CfgIndexW'(qp_of[1]), 1'b0, CfgQpcRead, 1, qpc_kept(ctx[1]), 1'b0);
      t0 = cycle;
      wait_cfg_idle();
      if (cycle - t0 > 64) fail($sformatf("cfg: answer took %0d cycles", cycle - t0));
    end
    run_traffic();
    drain(200_000);
    final_checks();
  endtask

  // one QP: PSN 5 trimmed on every transmission until the retry limit
  task automatic test_retry();
    qp_state_evt_t e;
    e = '0;
    fate_of[key(0, 5)] = FateTrim;
    allowed_err[0] |= 1 << int'(ErrRetryExc);
    bring_up(0, num_qps, 0);
    run_traffic();
    while (!flush_seen[0]) @(posedge clk_i);
    if (rtx_sent_total[0] != retry_limit)
      fail($sformatf(
           "retry: %0d offers of psn 5 before the error, retry limit %0d",
           rtx_sent_total[0],
           retry_limit
           ));
    if (nacks_applied[0][1] != retry_limit + 1)
      fail($sformatf(
           "retry: %0d trimmed NACKs applied, expected %0d", nacks_applied[0][1], retry_limit + 1));
    drain(100_000);
    cfg_read(TblStats, CfgIndexW'(qp_of[0]), 1'b0, CfgStatsQp, 0, '0, 1'b0);
    wait_cfg_idle();
    // the QP is reset, made ready again and carries clean traffic
    fate_of.delete();
    draining = 0;
    e.qp = qp_of[0];
    e.state = QpReset;
    e.code = ErrNone;
    qp_evt_q.push_back(e);
    life[0]++;
    ready[0] = 0;
    allowed_err[0] = 0;
    pkts.delete();
    alt_cur.delete();
    alt_prev.delete();
    recv.delete();
    bring_up(0, 1, 0);
    packets_target += 150;
    run_traffic();
    drain(100_000);
    final_checks();
  endtask

  // one error case on each of QPs 0 to 4
  task automatic test_errors();
    fate_of[key(0, 2)] = FateAccess;
    fate_of[key(0, 4)] = FateAccess;
    allowed_err[0] = 1 << int'(ErrRemAccess);
    needed_err[0] = int'(ErrRemAccess);
    fate_of[key(2, 3)] = FateResource;
    allowed_err[2] = 1 << int'(ErrRnrExc);
    needed_err[2] = int'(ErrRnrExc);
    allowed_err[1] = 1 << int'(ErrRemOp);
    bring_up(0, num_qps, 0);
    run_traffic();
    wait_cycles(3000);
    // remote error for a PSN freed long ago, and one past the next PSN
    send_nack(1, 24'd1, NackRemoteErr, 4'd0, 20);
    needed_err[1] = int'(ErrRemOp);
    send_nack(4, s_next[4] + 24'd5, NackRemoteErr, 4'd0, 20);
    // stale attempts do nothing
    send_nack(4, 24'd1, NackTrimmed, 4'd3, 20);
    send_nack(4, 24'd2, NackAccess, 4'd7, 20);
    // another unit raises an error for QP 3
    close_qp(3);
    drain(200_000);
    // resource NACKs back off a quarter of the ACK timeout
    if (rnr_min_delay < 0) fail("rnr: no retransmit after a resource NACK");
    final_checks();
  endtask

  // the peer answers nothing: probes with backoff until the retry limit
  task automatic test_dead_peer();
    int interval;
    int tick;
    r_silent[0] = 1;
    allowed_err[0] = 1 << int'(ErrRetryExc);
    needed_err[0] = int'(ErrRetryExc);
    bring_up(0, num_qps, 0);
    if (gate_hold) begin
      gate_evt_t e;
      e.qp = qp_of[0];
      e.gate = GatePath;
      e.open = 1'b0;
      gate_q.push_back(e);
      gate_open_due[0] = 64'h7fff_ffff_ffff;
      while (!gate_closed[0]) @(posedge clk_i);
    end
    run_traffic();
    while (!flush_seen[0]) begin
      @(posedge clk_i);
      if (cycle > 300_000) break;
    end
    tick = int'(glb.tick_cycles == 0 ? 1 : glb.tick_cycles);
    interval = ack_timeout_ticks;
    $display("trk_ind: %0d probes, %0d offers before the error, %0d of the cumulative ack PSN, %0d after commits with no path",
             probes_seen[0], rtx_sent_total[0], rtx_cum_offers[0], rtx_nopath_offers[0]);
    for (int i = 0; i < probe_times[0].size(); i++) begin
      if (i > 0) begin
        longint gap;
        gap = probe_times[0][i] - probe_times[0][i-1];
        $display("trk_ind: probe %0d gap %0d cycles, expected about %0d", i, gap, interval * tick);
        if (gap < longint'(interval - 1) * tick || gap > longint'(interval + 2) * tick + 40)
          fail($sformatf(
               "dead peer: probe %0d after %0d cycles, expected %0d ticks of %0d",
               i,
               gap,
               interval,
               tick
               ));
      end
      if (i + 1 <= int'(glb.ack_timeout_linear)) interval += ack_timeout_ticks;
      else interval = interval * 2;
      if (interval > (glb.ack_timeout_cap == 0 ? 65535 : int'(glb.ack_timeout_cap)))
        interval = glb.ack_timeout_cap == 0 ? 65535 : int'(glb.ack_timeout_cap);
    end
    if (probes_seen[0] < retry_limit || probes_seen[0] > retry_limit + 1)
      fail($sformatf(
           "dead peer: %0d probes before ErrRetryExc, retry limit %0d", probes_seen[0], retry_limit
           ));
    if (gate_hold ? rtx_sent_total[0] != 0 : rtx_cum_offers[0] != retry_limit)
      fail($sformatf(
           "dead peer: %0d offers of the cumulative ack PSN (%0d in all) before ErrRetryExc, retry limit %0d, path gate %s",
           rtx_cum_offers[0],
           rtx_sent_total[0],
           retry_limit,
           gate_hold ? "closed" : "open"
           ));
    if (rtx_other_offers[0] != 0)
      fail($sformatf(
           "dead peer: %0d offers of PSNs past the cumulative ack not owed to a commit with no path",
           rtx_other_offers[0]
           ));
    r_silent[0] = 0;
    drain(100_000);
    final_checks();
  endtask

  // a second burst starts right after the QP went idle
  task automatic test_ack_rearm();
    bring_up(0, num_qps, 0);
    run_traffic();
    drain(50_000);
    draining = 0;
    traffic_on = 1;
    packets_target = int'(data_commits) + 8;
    while (data_commits < packets_target) @(posedge clk_i);
    traffic_on = 0;
    drain(50_000);
    final_checks();
  endtask

  // a SACK of the responder for slot 0 with the fields given, taking its next sequence
  task automatic sack_as_given(logic [PsnW-1:0] cum, logic [PsnW-1:0] placed,
                               logic [PsnW-1:0] base, logic [63:0] bitmap, bit newer_seq);
    rx_hdr_t h;
    seth_t seth;
    cc_state_t cc;
    h = base_hdr(0, OpSack);
    seth = '0;
    seth.cum_ack = cum;
    seth.placed_psn = placed;
    seth.bitmap_base = base;
    seth.bitmap = bitmap;
    seth.mpr_blocks = newer_seq ? 8'(pick(1, 16)) : r_mpr[0];
    seth.imm_limit = newer_seq ? 16'(pick(1, 256)) : r_imm[0];
    seth.sack_seq = newer_seq ? r_seq[0] + SackSeqW'(300) : r_seq[0];
    if (!newer_seq) r_seq[0] = r_seq[0] + 1'b1;
    cc = '0;
    cc.pkt_count = 16'd8;
    cc.ts = r_newest_ts[0];
    h.psn = cum;
    h.ext = {seth, cc};
    to_tracker(0, h, 20);
    wait_cycles(400);
  endtask

  // PSNs 0 to 3 of one QP get a resource NACK on every transmission, so each
  // backoff round refuses a burst of up to four NACKs that must count once
  task automatic test_rnr_round();
    for (int p = 0; p < 4; p++) fate_of[key(0, PsnW'(p))] = FateResource;
    allowed_err[0] = 1 << int'(ErrRnrExc);
    needed_err[0] = int'(ErrRnrExc);
    bring_up(0, num_qps, 0);
    run_traffic();
    drain(100_000);
    $display("trk_ind: rnr: %0d rounds counted, %0d NACKs near a round's end, %0d NACKs sent",
             m_rnr[0], rnr_band[0], nacks_sent[0][int'(NackResource)]);
    fate_of.delete();
    final_checks();
  endtask

  // SACKs whose cumulative ack or placed-through PSN lies past the next PSN are
  // dropped whole; bitmask bits past the next PSN are ignored and those below apply
  task automatic test_beyond_next();
    logic [PsnW-1:0] next;
    logic [63:0] bitmap;
    bring_up(0, num_qps, 0);
    run_traffic();
    drain(50_000);
    next = s_next[0];
    if (next[5:0] > 6'd40) fail("beyond: the first phase ended too close to a block end");
    draining = 0;

    // an earlier connection's SACK, then one with only the placed-through PSN past
    sack_as_given(next + 24'h2c0, next + 24'h2c0, {next[PsnW-1:6] + 1'b1, 6'd0} + 24'h280, '1, 1);
    sack_as_given(next, next + 24'h2c0, {next[PsnW-1:6], 6'd0}, '1, 1);
    if (beyond_model != 2) fail($sformatf("beyond: model dropped %0d SACKs, expected 2", beyond_model));

    // eight packets arrive unreported, then a SACK reports them with every later bit of
    // the block set; the next packets must still be lost and freed on their own
    sack_mute[0] = 1;
    filler_psns = int'(next) + 8;
    traffic_on = 1;
    packets_target = int'(data_commits) + 8;
    while (data_commits < packets_target) @(posedge clk_i);
    traffic_on = 0;
    wait_cycles(data_delay_max + 100);
    bitmap = '0;
    for (int i = int'(next[5:0]); i < 64; i++) bitmap[i] = 1'b1;
    sack_as_given(next, next, {next[PsnW-1:6], 6'd0}, bitmap, 0);
    sack_mute[0] = 0;
    fate_of[key(0, next + 24'd10)] = FateTrimOnce;
    fate_of[key(0, next + 24'd13)] = FateTrimOnce;
    traffic_on = 1;
    packets_target = int'(data_commits) + 12;
    while (data_commits < packets_target) @(posedge clk_i);
    traffic_on = 0;
    drain(50_000);
    if (trims_expected[0] < 2)
      fail($sformatf("beyond: %0d trimmed NACKs applied past the old next PSN, expected 2",
                     trims_expected[0]));
    final_checks();
  endtask

  // two offers fill the held output first, as in the chapter's oldest-first case,
  // then PSNs 12, 7 and 3 become pending in that order and must leave oldest first
  task automatic test_oldest();
    logic [PsnW-1:0] order[5];
    logic [PsnW-1:0] expected[5];
    order = '{24'd30, 24'd31, 24'd12, 24'd7, 24'd3};
    expected = '{24'd30, 24'd31, 24'd3, 24'd7, 24'd12};
    foreach (order[i]) fate_of[key(0, order[i])] = FateDrop;
    bring_up(0, num_qps, 0);
    run_traffic();
    wait_cycles(400);
    retx_hold_used = 1;
    retx_hold = 1;
    offer_order.delete();
    foreach (order[i]) begin
      send_nack(0, order[i], NackResource, 4'd0, 8);
      wait_cycles(20);
    end
    wait_cycles(ack_timeout_ticks * int'(glb.tick_cycles) / 4 + 200);
    retx_hold = 0;
    while (offer_order.size() < 5) @(posedge clk_i);
    foreach (expected[i]) begin
      $display("trk_ind: offer %0d for psn %0d", i, offer_order[i]);
      if (offer_order[i] != expected[i])
        fail($sformatf("oldest: offer %0d for psn %0d, expected %0d", i, offer_order[i], expected[i]
             ));
    end
    fate_of.delete();
    drain(50_000);
    final_checks();
  endtask

  // every PSN is acknowledged, the placed-through PSN stops short and the peer goes
  // silent: every probe counts, so ErrRetryExc comes after the retry limit's timeouts
  task automatic test_probe_count();
    longint start;
    longint due;
    longint slack;
    longint interval;
    longint limit_cycles;
    longint err_at;
    int probes_before;
    allowed_err[0] = 1 << int'(ErrRetryExc);
    needed_err[0]  = int'(ErrRetryExc);
    placed_cap[0]  = packets_target - 3;
    bring_up(0, num_qps, 0);
    run_traffic();
    while (!(m_cum[0] == s_next[0] && m_next[0] == s_next[0] && fab.size() == 0 &&
             hdr_q.size() == 0 && !hdr_valid))
      @(posedge clk_i);
    r_silent[0]   = 1;
    probes_before = probes_seen[0];
    if (probes_before != 0 || m_placed[0] == m_next[0])
      fail($sformatf(
           "probe count: setup has %0d probes and placed %0d of next %0d before the silence",
           probes_before,
           m_placed[0],
           m_next[0]
           ));

    // first interval T, then (n + 1) T up to the linear count, then doubling, capped
    start = last_progress[0];
    interval = longint'(ack_timeout_ticks);
    due = 0;
    for (int n = 1; n <= retry_limit + 1; n++) begin
      due += interval;
      if (n <= int'(glb.ack_timeout_linear)) interval = longint'(n + 1) * ack_timeout_ticks;
      else interval = interval * 2;
      if (interval > (glb.ack_timeout_cap == 0 ? 65535 : longint'(glb.ack_timeout_cap)))
        interval = glb.ack_timeout_cap == 0 ? 65535 : longint'(glb.ack_timeout_cap);
    end
    due = start + due * tick_len();
    slack = longint'(retry_limit + 1) * (2 * tick_len() + 40) + 64;
    limit_cycles = due + slack;
    while (!err_seen[0] && cycle < limit_cycles) @(posedge clk_i);
    err_at = cycle;
    $display("trk_ind: last progress %0d, ErrRetryExc due at %0d, seen at %0d, %0d probes", start,
             due, err_seen[0] ? err_at : -1, probes_seen[0]);
    if (!err_seen[0])
      fail($sformatf(
           "probe count: no ErrRetryExc by cycle %0d, due at %0d after %0d probes",
           cycle,
           due,
           probes_seen[0]
           ));
    else if (err_at < due - longint'(retry_limit + 1) * tick_len() - 8)
      fail($sformatf("probe count: ErrRetryExc at %0d, not before %0d", err_at, due));
    if (probes_seen[0] < retry_limit || probes_seen[0] > retry_limit + 1)
      fail(
          $sformatf(
          "probe count: %0d probes before ErrRetryExc, retry limit %0d", probes_seen[0], retry_limit
          ));
    if (rtx_sent_total[0] != 0)
      fail($sformatf("probe count: %0d offers with every PSN acknowledged", rtx_sent_total[0]));
    r_silent[0] = 0;
    drain(100_000);
    final_checks();
  endtask

  // SACKs of a QP taken in the cycle of a commit of that QP, or one or two cycles after it
  task automatic test_forward();
    int race_min;
    race_min = int'(plusarg_int("race_min", 50));
    race_hold_max = int'(plusarg_int("race_hold", 300));
    race_on = 1;
    bring_up(0, num_qps, 0);
    run_traffic();
    race_on = 0;
    drain(200_000);
    final_checks();
    $display("trk_ind: SACKs 0, 1, 2 and more cycles after a commit of their QP: %0d %0d %0d %0d",
             race_hist[0], race_hist[1], race_hist[2], race_hist[3]);
    for (int d = 0; d <= 2; d++)
      if (race_hist[d] < race_min)
        fail($sformatf(
             "forward: %0d SACKs %0d cycles after a commit, at least %0d wanted",
             race_hist[d],
             d,
             race_min
             ));
  endtask

  // slot 0 runs with per-packet timers near the round trip while the other QPs hold
  // nearly every entry, so a freed entry is allocated again within a few commits
  task automatic test_stale_expiry();
    int stale_min;
    int hold_min;
    int hold_max;
    stale_min = int'(plusarg_int("stale_min", 20));
    burst_sack_outputs = plusarg_int("hold_sack_outputs", 0) != 0;
    hold_min = int'(plusarg_int("hold_min", 20));
    hold_max = int'(plusarg_int("hold_max", 150));
    filler_psns = int'(plusarg_int("filler_psns", 64));
    pkt_override[0] = 1;
    for (int s = 1; s < num_qps; s++) begin
      sack_mute[s] = 1;
      pkt_override[s] = 0;
      ack_override[s] = 30000;
    end
    stale_on   = 1;
    stale_fill = 1;
    bring_up(0, num_qps, 0);
    traffic_on = 1;
    for (int s = 1; s < num_qps; s++) while (int'(s_next[s]) < filler_psns) @(posedge clk_i);
    stale_fill = 0;
    fork
      begin
        while (data_commits < packets_target) @(posedge clk_i);
      end
      begin
        hold_while_traffic(burst_hold, 100, 400, hold_min, hold_max);
      end
    join
    traffic_on = 0;
    burst_hold = 0;
    for (int s = 1; s < num_qps; s++) sack_mute[s] = 0;
    drain(200_000);
    final_checks();
    $display(
        "trk_ind: %0d frees by a SACK queued across the timer deadline, %0d of them with the table full, %0d offers checked",
        stale_candidates, stale_reused, stale_offers);
    $display("trk_ind: at most %0d entries in use", in_use_max);
    if (stale_reused < stale_min)
      fail($sformatf(
           "stale: only %0d frees by a SACK queued across the deadline with the table full, %0d wanted",
           stale_reused,
           stale_min
           ));
  endtask

  // data arrives after its per-packet timeout, so offers of lost PSNs wait at the
  // held output while SACKs report those PSNs received
  task automatic test_acked_offer();
    int late_min;
    int hold_min;
    int hold_max;
    late_min = int'(plusarg_int("late_min", 10));
    hold_min = int'(plusarg_int("hold_min", 200));
    hold_max = int'(plusarg_int("hold_max", 1500));
    bring_up(0, num_qps, 0);
    retx_hold_used = 1;
    fork
      run_traffic();
      begin
        hold_while_traffic(retx_hold, 50, 300, hold_min, hold_max);
      end
    join
    retx_hold = 0;
    drain(200_000);
    final_checks();
    if (acked_offers_late < longint'(late_min))
      fail($sformatf(
           "acked offer: %0d offers left after their block operation showed, %0d wanted",
           acked_offers_late,
           late_min
           ));
  endtask

  // trimmed NACK on an idle unit
  task automatic test_latency();
    int offers;
    bring_up(0, num_qps, 0);
    run_traffic();
    drain(50_000);
    // a full ACK timeout of rest, so that only the NACK is in flight
    wait_cycles(ack_timeout_ticks * int'(glb.tick_cycles) + 100);
    draining = 0;
    fate_of[key(0, s_next[0])] = FateTrim;
    offers = rtx_sent_total[0];
    traffic_on = 1;
    packets_target = int'(data_commits) + 1;
    while (data_commits < packets_target) @(posedge clk_i);
    traffic_on = 0;
    while (rtx_sent_total[0] == offers && cycle < 200_000) @(posedge clk_i);
    fate_of.delete();
    if (rtx_sent_total[0] == offers) fail("latency: no offer after the trimmed NACK");
    drain(50_000);
    final_checks();
  endtask

  initial begin
    test_name = plusarg_string("test", "random");
    rng = new({$urandom, $urandom});
    num_qps = int'(plusarg_int("qps", 6));
    packets_target = int'(plusarg_int("packets", 2000));
    drop_ppm = int'(plusarg_int("drop_ppm", 20000));
    trim_ppm = int'(plusarg_int("trim_ppm", 30000));
    nopath_ppm = int'(plusarg_int("nopath_ppm", 5000));
    bp_ppm = int'(plusarg_int("bp_ppm", 200000));
    in_gap_ppm = int'(plusarg_int("gap_ppm", 200000));
    sack_drop_ppm = int'(plusarg_int("sack_drop_ppm", 50000));
    sack_dup_ppm = int'(plusarg_int("sack_dup_ppm", 50000));
    data_delay_max = int'(plusarg_int("data_delay", 200));
    sack_delay_max = int'(plusarg_int("sack_delay", 150));
    commit_ppm = int'(plusarg_int("commit_ppm", 500000));
    mpr_change_ppm = int'(plusarg_int("mpr_ppm", 300));
    sack_every = int'(plusarg_int("sack_every", 24));
    sack_timeout = int'(plusarg_int("sack_timeout", 200));
    hdr_backlog = 0;
    reset_at = plusarg_int("reset_at", -1);
    pkt_timer_on = int'(plusarg_int("pkt_timer", 2));
    ack_timeout_ticks = int'(plusarg_int("ack_timeout", 250));
    pkt_timeout_ticks = int'(plusarg_int("pkt_timeout", 200));
    retry_limit = int'(plusarg_int("retry_limit", 15));
    rnr_limit = int'(plusarg_int("rnr_limit", 8));
    mpr_max_blocks = int'(plusarg_int("mpr_max", 4));
    nack_latency_max = plusarg_int("latency_max", 0);
    check_no_offer = plusarg_int("no_loss", 0) != 0;
    trace_qp = int'(plusarg_int("trace_qp", -1));
    forge_ppm = int'(plusarg_int("forge_ppm", 0));
    check_refl = plusarg_int("refl", 1) != 0;
    decline_ppm = int'(plusarg_int("decline_ppm", 0));
    gate_ppm = int'(plusarg_int("gate_ppm", 0));
    gate_hold = plusarg_int("gate_hold", 0) != 0;
    hold_decline = plusarg_int("hold_decline", 0) != 0;

    rnr_min_delay = -1;
    if (num_qps > MaxQps) num_qps = MaxQps;

    glb = '0;
    glb.tick_cycles = 16'(plusarg_int("tick", 4));
    glb.ack_timeout_linear = 8'(plusarg_int("linear", 2));
    glb.ack_timeout_cap = 16'(plusarg_int("cap", 2000));
    glb.tx_enable = 1'b1;
    glb.rx_enable = 1'b1;

    // distinct QPs spread over the table
    for (int s = 0; s < num_qps; s++) begin
      logic [QpW-1:0] q;
      do q = QpW'(pick(0, NumQp - 1)); while (slot_of.exists(int'(q)));
      qp_of[s] = q;
      slot_of[int'(q)] = s;
      life[s] = 0;
      allowed_err[s] = 0;
      needed_err[s] = -1;
      r_silent[s] = 0;
      placed_cap[s] = -1;
      sack_mute[s] = 0;
      ack_override[s] = -1;
      pkt_override[s] = -1;
      race_commit_at[s] = -1000;
    end
    race_on = 0;
    race_plan = -1;
    race_slot = 0;
    race_release_at = -1;
    race_hold_max = 40;
    race_hist = '{default: 0};
    stale_on = 0;
    burst_hold = 0;
    burst_sack_outputs = 0;
    hdr_cur_at = 0;
    stale_candidates = 0;
    stale_reused = 0;
    stale_offers = 0;
    in_use_max = 0;

    cmd_valid = 1'b0;
    path_gate_valid = 1'b0;
    path_gate = '0;
    retx_decline_want = 1'b0;
    gate_closes = 0;
    offers_closed = 0;
    declined_at = -100;
    declined = '0;
    hdr_valid = 1'b0;
    cfg_req_valid = 1'b0;
    qp_evt_valid = 1'b0;
    cmd = '0;
    hdr = '0;
    cfg_req = '0;
    qp_evt = '0;
    draining = 0;
    traffic_on = 0;
    release_with_cfg = 0;
    responder_hold = 0;
    retx_hold = 0;
    retx_hold_used = 0;
    hdr_busy_cycles = 0;
    hdr_busy_taken = 0;
    last_activity = 0;
    retx_drops = 0;
    race_max = 0;
    acked_offers = 0;
    acked_offers_late = 0;
    acked_declines_late = 0;
    acked_ahead_max = 0;
    clear_model();
    // a falling edge, so that flops from a random start reset before the first clock
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    wait_cycles(5);
    rst_ni <= 1'b1;
    wait_cycles(2);

    case (test_name)
      "random", "clean": test_random();
      "cfg": test_cfg();
      "retry": test_retry();
      "errors": test_errors();
      "dead_peer": test_dead_peer();
      "latency": test_latency();
      "ack_rearm": test_ack_rearm();
      "oldest": test_oldest();
      "probe_count": test_probe_count();
      "forward": test_forward();
      "stale_expiry": test_stale_expiry();
      "beyond_next": test_beyond_next();
      "rnr_round": test_rnr_round();
      "acked_offer": test_acked_offer();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (probes_excused < plusarg_int("excused_min", 0))
      fail($sformatf("probe race: %0d SACKs excused a probe by their port timing, %0d wanted",
                     probes_excused, plusarg_int("excused_min", 0)));
    $display("trk_ind: %0d commits, %0d entries and %0d blocks returned, %0d retransmits dropped",
             data_commits, ift_returned, blk_returned, retx_drops);
    $display("trk_ind: %0d cycles, header backlog at most %0d", cycle, hdr_backlog);
    if (hdr_busy_cycles > 0)
      $display(
          "trk_ind: %0d headers taken in %0d cycles with more waiting",
          hdr_busy_taken,
          hdr_busy_cycles
      );
    $display("trk_ind: offers of acknowledged PSNs up to %0d cycles after their SACK", race_max);
    $display("trk_ind: %0d offers of PSNs reported received, %0d left after their block operation showed (%0d declined), at most %0d offers ahead",
             acked_offers, acked_offers_late, acked_declines_late, acked_ahead_max);
    $display("trk_ind: %0d probes with no start of the ACK timer to judge them from", probes_unjudged);
    $display("trk_ind: %0d SACKs within a timeout before a probe excused it, nearest SACK that judged one %0d cycles before it",
             probes_excused, probe_sack_nearest);
    $display("trk_ind: %0d placed-through moves merged into later ones", placed_merged);
    $display("trk_ind: %0d retransmit commits of freed entries, %0d of them racing the free (up to %0d cycles after the SACK), others from %0d cycles, %0d probes on an older candidate",
             rtx_stale + rtx_racing, rtx_racing, rtx_racing_max, rtx_stale_min, probes_on_alt);
    if (gate_ppm > 0 || decline_ppm > 0 || gate_hold) begin
      int total_declines;
      total_declines = 0;
      for (int s = 0; s < num_qps; s++) total_declines += declines[s];
      $display("trk_ind: %0d path gate closes, %0d offers declined", gate_closes, total_declines);
      if (gate_ppm > 0 && gate_closes < 10) fail("gate: fewer than 10 path gate closes");
      if (decline_ppm > 0 && total_declines < 10) fail("retx: fewer than 10 offers declined");
    end
    finish_test();
  end

endmodule
