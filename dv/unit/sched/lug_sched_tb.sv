`timescale 1ns / 1ps

module lug_sched_tb;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;

  localparam int NumTestQps = 16;
  localparam int CloseBound = 2;
  localparam int CfgTimeout = 64;
  localparam int RoundTrip = 150;

  // ---- clock, reset, time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TsW-1:0] now = '0;
  int cycle = 0;
  always #1 clk = !clk;
  always @(posedge clk) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  // ---- dut ports
  glb_cfg_t glb = '0;
  logic cfg_req_valid = 0;
  logic cfg_req_ready;
  cfg_req_t cfg_req = '0;
  logic cfg_rsp_valid;
  cfg_rsp_t cfg_rsp;
  logic qp_evt_valid = 0;
  logic qp_evt_ready;
  qp_state_evt_t qp_evt = '0;
  logic work_evt_valid = 0;
  logic work_evt_ready;
  work_evt_t work_evt = '0;
  logic msg_req_valid;
  logic msg_req_ready = 0;
  msg_rd_req_t msg_req;
  logic msg_rsp_valid = 0;
  msg_t msg_rsp = '0;
  logic msg_done_valid;
  logic msg_done_ready = 0;
  msg_done_t msg_done;
  logic imm_cpl_valid = 0;
  logic imm_cpl_ready;
  logic [QpW-1:0] imm_cpl_qp = '0;
  logic cc_gate_valid = 0;
  logic cc_gate_ready;
  gate_evt_t cc_gate = '0;
  logic path_gate_valid = 0;
  logic path_gate_ready;
  gate_evt_t path_gate = '0;
  logic retx_valid = 0;
  logic retx_ready;
  logic retx_decline;
  retx_t retx = '0;
  logic edge_evt_valid = 0;
  logic edge_evt_ready;
  edge_evt_t edge_evt = '0;
  logic release_valid = 0;
  logic release_ready;
  release_req_t release_req = '0;
  logic [1:0] ift_ret = '0;
  logic [1:0] blk_ret = '0;
  logic [1:0] line_ret = '0;
  logic pin_release = 0;
  logic tag_valid = 0;
  line_tag_t tag = '0;
  logic ift_rd_en;
  logic [IftW-1:0] ift_rd_idx;
  ift_state_t ift_rd = '0;
  logic [2:0] ctrl_in_valid = '0;
  logic [2:0] ctrl_in_ready;
  ctrl_req_t ctrl_in[3];
  logic ctrl_valid;
  logic ctrl_ready = 0;
  ctrl_req_t ctrl_out;
  logic cmd_valid;
  logic cmd_ready = 0;
  tx_cmd_t cmd;

  lug_sched dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .now_i            (now),
      .glb_i            (glb),
      .cfg_req_valid_i  (cfg_req_valid),
      .cfg_req_ready_o  (cfg_req_ready),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_valid_o  (cfg_rsp_valid),
      .cfg_rsp_o        (cfg_rsp),
      .qp_evt_valid_i   (qp_evt_valid),
      .qp_evt_ready_o   (qp_evt_ready),
      .qp_evt_i         (qp_evt),
      .work_evt_valid_i (work_evt_valid),
      .work_evt_ready_o (work_evt_ready),
      .work_evt_i       (work_evt),
      .msg_req_valid_o  (msg_req_valid),
      .msg_req_ready_i  (msg_req_ready),
      .msg_req_o        (msg_req),
      .msg_rsp_valid_i  (msg_rsp_valid),
      .msg_rsp_i        (msg_rsp),
      .msg_done_valid_o (msg_done_valid),
      .msg_done_ready_i (msg_done_ready),
      .msg_done_o       (msg_done),
      .imm_cpl_valid_i  (imm_cpl_valid),
      .imm_cpl_ready_o  (imm_cpl_ready),
      .imm_cpl_qp_i     (imm_cpl_qp),
      .cc_gate_valid_i  (cc_gate_valid),
      .cc_gate_ready_o  (cc_gate_ready),
      .cc_gate_i        (cc_gate),
      .path_gate_valid_i(path_gate_valid),
      .path_gate_ready_o(path_gate_ready),
      .path_gate_i      (path_gate),
      .retx_valid_i     (retx_valid),
      .retx_ready_o     (retx_ready),
      .retx_decline_o   (retx_decline),
      .retx_i           (retx),
      .edge_evt_valid_i (edge_evt_valid),
      .edge_evt_ready_o (edge_evt_ready),
      .edge_evt_i       (edge_evt),
      .release_valid_i  (release_valid),
      .release_ready_o  (release_ready),
      .release_i        (release_req),
      .ift_ret_i        (ift_ret),
      .blk_ret_i        (blk_ret),
      .line_ret_i       (line_ret),
      .pin_release_i    (pin_release),
      .tag_valid_i      (tag_valid),
      .tag_i            (tag),
      .ift_rd_en_o      (ift_rd_en),
      .ift_rd_idx_o     (ift_rd_idx),
      .ift_rd_i         (ift_rd),
      .fb_ctrl_valid_i  (ctrl_in_valid[0]),
      .fb_ctrl_ready_o  (ctrl_in_ready[0]),
      .fb_ctrl_i        (ctrl_in[0]),
      .trk_ctrl_valid_i (ctrl_in_valid[1]),
      .trk_ctrl_ready_o (ctrl_in_ready[1]),
      .trk_ctrl_i       (ctrl_in[1]),
      .path_ctrl_valid_i(ctrl_in_valid[2]),
      .path_ctrl_ready_o(ctrl_in_ready[2]),
      .path_ctrl_i      (ctrl_in[2]),
      .ctrl_valid_o     (ctrl_valid),
      .ctrl_ready_i     (ctrl_ready),
      .ctrl_o           (ctrl_out),
      .cmd_valid_o      (cmd_valid),
      .cmd_ready_i      (cmd_ready),
      .cmd_o            (cmd)
  );

  // ---- test settings
  string mode = "random";
  int trace_qp = -1;
  int errors = 0;
  int run_cycles = 6000;
  bit stimulus_on = 0;
  bit post_on = 0;
  bit rate_mode = 0;
  bit close_mode = 0;
  bit release_on = 1;
  int bp_pct = 25;
  int ack_pct = 8;
  int retx_pct = 4;
  int gate_pct = 1;
  int ctrl_pct = 3;

  task automatic fail(input string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  // ---- model state
  typedef struct {
    bit alloc;
    int qp;
    longint unsigned local_addr;
    longint unsigned remote_va;
    int unsigned rkey;
    int unsigned len;
    bit imm;
    int unsigned imm_data;
    bit next_valid;
    int next;
    bit done;
    int unsigned last_psn;
    bit reported;
    msg_done_t report;
    bit done_seen_link;
  } tb_msg_t;

  typedef struct {
    int unsigned psn;
    int msg;
    int unsigned offset;
    int unsigned len;
    int unsigned line;
    int unsigned lap;
    int attempt;
    bit first;
    bit last;
    int unsigned last_psn;
    int unsigned imm_msn;
    int out_cycle;
    int ift;
    int gen;
    longint unsigned abs_pos;
    int lines;
    bit reported_tag;
  } tb_pkt_t;

  // in-flight entries as the tracker holds them
  bit ift_live[IftEntries];
  int ift_gen[IftEntries];
  int unsigned ift_psn[IftEntries];
  int ift_pool[$];
  int stale_kind = 0;
  int stale_answers = 0;
  bit answered[longint];
  bit read_pending = 0;
  longint read_key;
  logic [IftGenW-1:0] read_gen;
  logic [PsnW-1:0] read_psn;
  int stale_ift = -1;

  // owner tag events from the framer model
  typedef struct {
    int time_due;
    int qi;
    int unsigned psn;
    longint unsigned abs_pos;
    line_tag_t tag;
  } tb_tag_t;
  tb_tag_t tag_q[$];
  // owner of the lines at an absolute position, as the framer reported it
  typedef struct {
    int ift;
    int gen;
    int unsigned psn;
  } tb_owner_t;
  tb_owner_t owner_at[longint unsigned];
  bit tags_on = 1;
  int tag_hold_qi = -1;
  int unsigned tag_hold_psn = 0;
  tb_tag_t tag_held[$];
  int nopath_qi = -1;
  bit fast_framer = 0;
  int tag_events = 0;

  tb_msg_t msgs[MsgEntries];
  int free_msgs[$];

  int qps[NumTestQps];
  mtu_e q_mtu[NumTestQps];
  int q_quantum[NumTestQps];
  int q_mpr[NumTestQps];
  int q_imm_log2[NumTestQps];
  // states: 0 reset, 1 ready, 2 error seen at the dut input, 3 marker seen
  int q_state[NumTestQps];
  int q_list[NumTestQps][$];
  bit q_gate_open[NumTestQps];
  int q_cur[NumTestQps];
  int unsigned q_offset[NumTestQps];
  int unsigned q_next_psn[NumTestQps];
  int unsigned q_first_psn[NumTestQps];
  int unsigned q_imm_msn[NumTestQps];
  int unsigned q_imm_started[NumTestQps];
  int unsigned q_imm_done[NumTestQps];
  int unsigned q_imm_limit[NumTestQps];
  bit q_need_block[NumTestQps];
  int unsigned q_edge[NumTestQps];
  int unsigned q_cum_ack[NumTestQps];
  tb_pkt_t q_sent[NumTestQps][$];
  int unsigned q_blocks[NumTestQps][$];
  int q_posts_left[NumTestQps];
  int q_close_time[NumTestQps];
  int q_ack_stall[NumTestQps];
  bit q_gate_closed[NumTestQps][3];
  bit q_gate_req[NumTestQps][3];
  int q_gate_timer[NumTestQps][3];
  int q_release_wait[NumTestQps];
  int unsigned q_release_psn[NumTestQps];
  bit q_release_asked[NumTestQps];
  longint unsigned q_bytes[NumTestQps];
  int unsigned q_pkts[NumTestQps];
  int unsigned q_retx[NumTestQps];
  int q_err_markers[NumTestQps];

  // reports a QP still owes at its marker, in commit order
  typedef struct {
    int msg;
    int unsigned last_psn;
    bit imm;
  } tb_owed_t;

  tb_owed_t q_owed[NumTestQps][$];
  int owed_after_marker = 0;

  int ift_out = 0;
  int line_out = 0;
  int blk_out = 0;
  longint unsigned alloc_pos = 0;
  longint unsigned pin_pos[$];
  int pin_lines[$];

  function automatic int qidx(input int qp);
    for (int i = 0; i < NumTestQps; i++) begin
      if (qps[i] == qp) return i;
    end
    return -1;
  endfunction

  function automatic int unsigned mtu_of(input int i);
    return int'(mtu_bytes(q_mtu[i]));
  endfunction

  function automatic logic psn_less(input int unsigned a, input int unsigned b);
    return psn_lt(PsnW'(a), PsnW'(b));
  endfunction

  // ---- request queues toward the dut
  qp_state_evt_t qp_evt_q[$];
  work_evt_t work_evt_q[$];
  gate_evt_t cc_gate_q[$];
  gate_evt_t path_gate_q[$];
  edge_evt_t edge_q[$];
  int imm_cpl_q[$];
  release_req_t release_q[$];
  retx_t retx_q[$];
  int ift_ret_q = 0;
  int blk_ret_q = 0;
  typedef struct {
    int time_due;
    int lines;
    bit pin;
    int qi;
    int unsigned psn;
    longint unsigned abs_pos;
    line_tag_t tag;
  } tb_fr_t;
  tb_fr_t framer_q[$];
  int line_ret_pending = 0;
  typedef struct {
    int   time_due;
    msg_t data;
  } tb_rsp_t;
  tb_rsp_t rsp_q[$];
  int last_rsp_time = 0;
  cfg_req_t cfg_q[$];
  bit cfg_expect_err[$];
  int cfg_expect_kind[$];
  logic [CfgRowW-1:0] cfg_expect_data[$];
  int cfg_sent_time = 0;
  bit cfg_waiting = 0;
  int cfg_outstanding = 0;
  int ctrl_seq[3];
  int ctrl_seen[3];
  int ctrl_wait[3];
  int ctrl_max_wait = 0;
  typedef struct {
    int qp;
    int unsigned psn;
    int accept_cycle;
    int data_after;
    tb_pkt_t pkt;
  } tb_retx_watch_t;
  tb_retx_watch_t retx_watch[$];
  typedef struct {
    int qp;
    int unsigned psn;
    bit resident;
  } tb_rtx_seen_t;
  tb_rtx_seen_t rtx_seen[$];

  int retx_max_data_after = 0;
  tb_pkt_t retx_offer[NumTestQps];
  int retx_max_latency = 0;
  // declined offers by QP, and those whose decision went to data
  int unsigned q_declined[NumTestQps];
  int unsigned declines_to_data = 0;
  int unsigned retx_offer_age = 0;
  int unsigned retx_offer_max_age = 0;
  int cmd_count = 0;
  int event_ops = 0;
  int data_count = 0;
  int rtx_count = 0;
  int rel_count = 0;
  int resident_count = 0;
  int hold_count = 0;
  int dr4_races = 0;
  int release_asks = 0;

  // closes during a turn
  int q_work_close_time[NumTestQps];
  int q_after_close[NumTestQps];
  int q_retired_msg[NumTestQps];
  int q_retired_time[NumTestQps];
  int q_closing_msg[NumTestQps];
  int decoy_msg = -1;
  int retired_reads = 0;
  int done_delay = 0;
  bit done_hold = 0;
  bit cmd_hold = 0;
  int done_waited = 0;
  bit framer_hold = 0;
  int cfg_max_wait = 0;

  // ---- message posting, work engine rules
  task automatic post_message(input int i);
    int unsigned len;
    int pick;
    int h;
    if (free_msgs.size() == 0) return;
    pick = $urandom_range(0, 99);
    if (rate_mode) len = $urandom_range(64, 200);
    else if (pick < 10) len = 0;
    else if (pick < 65) len = $urandom_range(1, 300);
    else if (pick < 93) len = $urandom_range(1, 2 * mtu_of(i));
    else len = $urandom_range(1, 12000);
    post_sized(i, len, !rate_mode && (i % 2 == 1), h);
  endtask

  // imm_draw gives the message a 40% chance of being a WriteIMM
  task automatic post_sized(input int i, input int unsigned len, input bit imm_draw, output int h);
    h = -1;
    if (free_msgs.size() == 0) return;
    h = free_msgs.pop_front();
    msgs[h].alloc = 1;
    msgs[h].qp = qps[i];
    msgs[h].local_addr = {$urandom(), $urandom()} & 64'h0000_ffff_ffff_ffff;
    msgs[h].remote_va = {$urandom(), $urandom()};
    msgs[h].rkey = $urandom();
    msgs[h].len = len;
    msgs[h].imm = imm_draw && ($urandom_range(0, 99) < 40);
    msgs[h].imm_data = $urandom();
    msgs[h].next_valid = 0;
    msgs[h].next = 0;
    msgs[h].done = 0;
    msgs[h].reported = 0;
    // a message posted while the gate is closed starts a new chain, so the old tail never links it
    if (q_list[i].size() != 0 && q_gate_open[i]) begin
      msgs[q_list[i][$]].next_valid = 1;
      msgs[q_list[i][$]].next = h;
    end
    q_list[i].push_back(h);
    if (q_cur[i] < 0) q_cur[i] = h;
    if (qps[i] == trace_qp)
      $display(
          "%0d: post msg %0d len %0d gate %0d cur %0d", cycle, h, len, q_gate_open[i], q_cur[i]
      );
    if (!q_gate_open[i]) begin
      q_gate_open[i] = 1;
      work_evt_q.push_back('{qp: QpW'(qps[i]), open: 1'b1, head: MsgW'(h)});
    end
  endtask

  task automatic free_message(input int h);
    msgs[h].alloc = 0;
    for (int i = 0; i < NumTestQps; i++) begin
      if (q_retired_msg[i] == h) q_retired_msg[i] = -1;
      if (q_closing_msg[i] == h) q_closing_msg[i] = -1;
    end
    free_msgs.push_back(h);
  endtask

  // complete messages whose last PSN the acknowledgments have passed
  task automatic complete_messages(input int i);
    while (q_list[i].size() != 0) begin
      int h;
      h = q_list[i][0];
      if (!msgs[h].done || !msgs[h].reported || !psn_less(msgs[h].last_psn, q_cum_ack[i])) break;
      void'(q_list[i].pop_front());
      if (msgs[h].imm) imm_cpl_q.push_back(qps[i]);
      if (qps[i] == trace_qp) $display("%0d: complete msg %0d", cycle, h);
      free_message(h);
    end
  endtask

  // ---- qp set up
  task automatic cfg_push(input bit write, input logic [CfgTableW-1:0] table_id, input int index,
                          input logic [CfgRowW-1:0] wdata, input bit err, input int kind,
                          input logic [CfgRowW-1:0] want);
    cfg_req_t r;
    r = '0;
    r.unit = UnitSched;
    r.write = write;
    r.table_id = table_id;
    r.index = CfgIndexW'(index);
    r.wdata = wdata;
    cfg_q.push_back(r);
    cfg_expect_err.push_back(err);
    cfg_expect_kind.push_back(kind);
    cfg_expect_data.push_back(want);
  endtask

  function automatic qpc_t make_qpc(input int i);
    qpc_t c;
    c = '0;
    c.mtu = q_mtu[i];
    c.quantum = 16'(q_quantum[i]);
    c.mpr_max_blocks = 5'(q_mpr[i]);
    c.imm_ring_log2 = 4'(q_imm_log2[i]);
    c.dest_qpn = 24'hABCDEF;
    c.peer = 16'h1234;
    return c;
  endfunction

  function automatic qpc_t own_qpc(input int i);
    qpc_t c;
    c = '0;
    c.mtu = q_mtu[i];
    c.quantum = 16'(q_quantum[i]);
    c.mpr_max_blocks = 5'(q_mpr[i]);
    c.imm_ring_log2 = 4'(q_imm_log2[i]);
    return c;
  endfunction

  task automatic model_qp_ready(input int i, input int unsigned start_psn);
    int unsigned blocks;
    q_state[i] = 1;
    q_cur[i] = (q_list[i].size() != 0) ? q_list[i][0] : -1;
    q_offset[i] = 0;
    q_next_psn[i] = start_psn;
    q_first_psn[i] = start_psn;
    q_imm_msn[i] = 0;
    q_imm_started[i] = 0;
    q_imm_done[i] = 0;
    q_imm_limit[i] = 1 << q_imm_log2[i];
    q_need_block[i] = 1;
    blocks = (q_mpr[i] == 0) ? 1 : (q_mpr[i] > 16 ? 16 : q_mpr[i]);
    q_edge[i] = ((start_psn & ~32'h3f) + blocks * 64) & 24'hFFFFFF;
    q_cum_ack[i] = start_psn;
    q_sent[i].delete();
    q_blocks[i].delete();
    q_release_wait[i] = 0;
    q_release_asked[i] = 0;
    q_bytes[i] = 0;
    q_pkts[i] = 0;
    q_retx[i] = 0;
    q_declined[i] = 0;
    q_err_markers[i] = 0;
  endtask

  task automatic setup_qp(input int i);
    q_mtu[i] = ($urandom_range(0, 3) == 0) ? mtu_e'($urandom_range(1, 2)) : Mtu1024;
    q_quantum[i] = rate_mode ? 16 : (($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 80));
    case ($urandom_range(
        0, 5
    ))
      0: q_mpr[i] = 0;
      1, 2: q_mpr[i] = 1;
      3: q_mpr[i] = 2;
      4: q_mpr[i] = 20;
      default: q_mpr[i] = $urandom_range(3, 16);
    endcase
    if (rate_mode) q_mpr[i] = 16;
    q_imm_log2[i] = $urandom_range(1, 2);
    if (rate_mode) q_mtu[i] = Mtu1024;
    // long turns: one quantum covers many packets
    if (close_mode) begin
      q_mtu[i] = Mtu1024;
      q_quantum[i] = 1000;
      q_mpr[i] = 16;
    end
    cfg_push(1, TblQpc, qps[i], CfgRowW'(make_qpc(i)), 0, 0, '0);
    cfg_push(0, TblQpc, qps[i], '0, 0, 1, CfgRowW'(own_qpc(i)));
    q_gate_open[i] = 0;
    for (int g = 0; g < 3; g++) begin
      q_gate_closed[i][g] = 0;
      q_gate_req[i][g] = 0;
      q_gate_timer[i][g] = 0;
    end
    q_close_time[i] = -1;
    q_work_close_time[i] = -1;
    q_after_close[i] = 0;
    q_retired_msg[i] = -1;
    q_closing_msg[i] = -1;
  endtask

  // ---- reset of every model structure
  task automatic model_reset();
    free_msgs.delete();
    for (int h = 0; h < MsgEntries; h++) begin
      msgs[h].alloc = 0;
      free_msgs.push_back(h);
    end
    for (int i = 0; i < NumTestQps; i++) begin
      q_list[i].delete();
      q_sent[i].delete();
      q_blocks[i].delete();
      q_state[i] = 0;
      q_gate_open[i] = 0;
      q_cur[i] = -1;
      q_posts_left[i] = 0;
      q_ack_stall[i] = 0;
      q_work_close_time[i] = -1;
      q_retired_msg[i] = -1;
      q_closing_msg[i] = -1;
      q_after_close[i] = 0;
      q_owed[i].delete();
    end
    qp_evt_q.delete();
    work_evt_q.delete();
    cc_gate_q.delete();
    path_gate_q.delete();
    edge_q.delete();
    imm_cpl_q.delete();
    release_q.delete();
    retx_q.delete();
    framer_q.delete();
    rsp_q.delete();
    cfg_q.delete();
    cfg_expect_err.delete();
    cfg_expect_kind.delete();
    cfg_expect_data.delete();
    retx_watch.delete();
    pin_pos.delete();
    pin_lines.delete();
    tag_q.delete();
    owner_at.delete();
    answered.delete();
    read_pending = 0;
    ift_pool.delete();
    for (int k = 0; k < IftEntries; k++) begin
      ift_live[k] = 0;
      ift_gen[k] = 0;
      ift_psn[k] = 0;
      ift_pool.push_back(k);
    end
    cfg_waiting = 0;
    ift_ret_q = 0;
    blk_ret_q = 0;
    line_ret_pending = 0;
    ift_out = 0;
    line_out = 0;
    blk_out = 0;
    alloc_pos = 0;
    last_rsp_time = 0;
    for (int s = 0; s < 3; s++) begin
      ctrl_seq[s]  = 0;
      ctrl_seen[s] = 0;
      ctrl_wait[s] = 0;
    end
  endtask

  // a retransmit taken just before its acknowledgment may read a freed message
  // the decision was made in the cycle before the decline, against the QPs in flight then
  logic [InFlightSlots-1:0] busy_valid_q;
  logic [InFlightSlots-1:0][QpW-1:0] busy_qp_q;

  logic closed_q;
  logic data_q;

  always @(posedge clk) begin
    busy_valid_q <= dut.busy_valid;
    busy_qp_q <= dut.busy_qp;
    closed_q <= dut.u_admit.path_closed_q[retx.qp];
    data_q <= dut.u_back.u_commit.emit && dut.u_back.u_commit.cmd.kind == CmdData;
  end

  function automatic bit declinable(input logic [QpW-1:0] qp);
    int i = qidx(int'(qp));
    for (int k = 0; k < InFlightSlots; k++) begin
      if (busy_valid_q[k] && busy_qp_q[k] == qp) return 1;
    end
    return i >= 0 && closed_q;
  endfunction

  function automatic int unsigned declines_total();
    int unsigned total = 0;
    foreach (q_declined[i]) total += q_declined[i];
    return total;
  endfunction

  function automatic bit retx_racing(input int qp, input int h);
    for (int w = 0; w < retx_watch.size(); w++) begin
      if (retx_watch[w].qp == qp && retx_watch[w].pkt.msg == h) return 1;
    end
    return 0;
  endfunction

  task automatic ift_take(input int unsigned psn, output int idx, output int gen);
    idx = ift_pool.pop_front();
    ift_gen[idx] = (ift_gen[idx] + 1) % (1 << IftGenW);
    ift_live[idx] = 1;
    ift_psn[idx] = psn;
    gen = ift_gen[idx];
  endtask

  task automatic ift_release(input int idx);
    ift_live[idx] = 0;
    ift_pool.push_back(idx);
  endtask

  function automatic line_tag_t make_tag(input int qp, input bit rtx, input tx_cmd_t c,
                                         input int ift, input int gen);
    line_tag_t t;
    t = '0;
    t.qp = QpW'(qp);
    t.rtx = rtx;
    t.line = c.line;
    t.lap = c.lap;
    t.psn = c.psn;
    t.ift = IftW'(ift);
    t.gen = IftGenW'(gen);
    return t;
  endfunction

  // ---- output checks: commands
  task automatic check_cmd(input tx_cmd_t c);
    int i;
    cmd_count++;
    i = qidx(int'(c.qp));
    if (i < 0) begin
      fail($sformatf("command for unknown qp %0d", c.qp));
      return;
    end
    case (c.kind)
      CmdData: check_data(i, c);
      CmdRtx: check_rtx(i, c);
      CmdRelease: check_release(i, c);
      default: check_err(i, c);
    endcase
  endtask

  task automatic check_alloc(input int lines, input string what);
    for (int p = 0; p < pin_pos.size(); p++) begin
      if (alloc_pos + longint'(lines) > pin_pos[p] + longint'(PbufLines)) begin
        fail($sformatf(
             "%s allocation at %0d+%0d overwrites pinned lines at %0d",
             what,
             alloc_pos,
             lines,
             pin_pos[p]
             ));
      end
    end
  endtask

  task automatic check_data(input int i, input tx_cmd_t c);
    int h;
    int unsigned len;
    int unsigned mtu;
    int unsigned exp_lines;
    int unsigned npk;
    int unsigned exp_last_psn;
    data_count++;
    if (q_state[i] != 1 && q_state[i] != 2) begin
      fail($sformatf("data for qp %0d in state %0d", c.qp, q_state[i]));
      return;
    end
    if (q_close_time[i] >= 0 && int'(c.ts) > q_close_time[i] + CloseBound) begin
      fail($sformatf(
           "data for qp %0d committed at %0d after its gate closed at %0d",
           c.qp,
           c.ts,
           q_close_time[i]
           ));
    end
    if (q_close_time[i] >= 0 && int'(c.ts) > q_close_time[i]) q_after_close[i]++;
    if (q_work_close_time[i] >= 0 && int'(c.ts) > q_work_close_time[i] + CloseBound)
      fail($sformatf(
           "data for qp %0d committed at %0d after its has-work gate closed at %0d",
           c.qp,
           c.ts,
           q_work_close_time[i]
           ));
    h = q_cur[i];
    if (h < 0 || !msgs[h].alloc) begin
      fail($sformatf("data for qp %0d with no message expected", c.qp));
      return;
    end
    mtu = mtu_of(i);
    len = (msgs[h].len - q_offset[i] > mtu) ? mtu : msgs[h].len - q_offset[i];
    npk = (msgs[h].len == 0) ? 1 : (msgs[h].len + mtu - 1) / mtu;
    if (q_offset[i] == 0) q_first_psn[i] = q_next_psn[i];
    exp_last_psn = (q_first_psn[i] + npk - 1) & 24'hFFFFFF;
    exp_lines = (len == 0) ? 0 :
        (((msgs[h].local_addr + q_offset[i]) % DpBytes) + len + DpBytes - 1) / DpBytes;
    if (c.psn != PsnW'(q_next_psn[i]))
      fail($sformatf("qp %0d psn %0d expected %0d", c.qp, c.psn, q_next_psn[i]));
    if (!psn_less(c.psn, q_edge[i]))
      fail($sformatf("qp %0d psn %0d not below edge %0d", c.qp, c.psn, q_edge[i]));
    if (c.msg != MsgW'(h)) fail($sformatf("qp %0d msg %0d expected %0d", c.qp, c.msg, h));
    if (c.offset != q_offset[i])
      fail($sformatf("qp %0d offset %0d expected %0d", c.qp, c.offset, q_offset[i]));
    if (c.len != PktLenW'(len)) fail($sformatf("qp %0d len %0d expected %0d", c.qp, c.len, len));
    if (c.first != (q_offset[i] == 0)) fail("first flag");
    if (c.last != (q_offset[i] + len == msgs[h].len)) fail("last flag");
    if (c.last_psn != PsnW'(exp_last_psn))
      fail($sformatf("qp %0d last_psn %0d expected %0d", c.qp, c.last_psn, exp_last_psn));
    if (c.local_addr != msgs[h].local_addr + q_offset[i]) fail("local address");
    if (c.remote_va != msgs[h].remote_va + q_offset[i]) fail("remote address");
    if (c.rkey != msgs[h].rkey || c.msg_len != msgs[h].len) fail("rkey or message length");
    if (c.imm != msgs[h].imm || (msgs[h].imm && c.imm_data != msgs[h].imm_data)) fail("immediate");
    if (c.attempt != 0 || c.resident) fail("attempt or resident on new data");
    if (c.lines != (LineW + 1)'(exp_lines))
      fail($sformatf("lines %0d expected %0d", c.lines, exp_lines));
    if ({c.lap, c.line} != PosW'(alloc_pos))
      fail($sformatf("line position %0d expected %0d", {c.lap, c.line}, PosW'(alloc_pos)));
    if (c.new_block != ((q_next_psn[i] % 64) == 0 || q_need_block[i]))
      fail($sformatf("qp %0d new_block %0d at psn %0d", c.qp, c.new_block, c.psn));
    // write-with-immediate numbering and limit
    if (msgs[h].imm && q_offset[i] == 0) begin
      if (q_imm_started[i] - q_imm_done[i] >= q_imm_limit[i])
        fail($sformatf("qp %0d writeimm limit %0d exceeded", c.qp, q_imm_limit[i]));
      q_imm_msn[i] = q_imm_started[i];
      q_imm_started[i]++;
    end
    if (msgs[h].imm && c.imm_msn != ImmMsnW'(q_imm_msn[i]))
      fail($sformatf("qp %0d imm_msn %0d expected %0d", c.qp, c.imm_msn, q_imm_msn[i]));
    // credits
    check_alloc(exp_lines, "data");
    alloc_pos += exp_lines;
    ift_out++;
    line_out += exp_lines;
    if (c.new_block) begin
      blk_out++;
      q_blocks[i].push_back(q_next_psn[i] & ~32'h3f);
    end
    if (ift_out > IftEntries) fail("in-flight credits overdrawn");
    if (line_out > PbufLines) fail("line credits overdrawn");
    if (blk_out > NumBlocks) fail("block credits overdrawn");
    begin
      int idx;
      int gen;
      ift_take(q_next_psn[i], idx, gen);
      framer_q.push_back('{time_due: cycle + $urandom_range(2, (rate_mode || fast_framer) ? 6 : 60),
                         lines: exp_lines, pin: 0, qi: i, psn: q_next_psn[i],
                         abs_pos: alloc_pos - exp_lines, tag: make_tag(qps[i], 0, c, idx, gen)});
      q_sent[i].push_back('{psn: q_next_psn[i], msg: h, offset: q_offset[i], len: len,
                          line: c.line, lap: c.lap, attempt: 0, first: c.first, last: c.last,
                          last_psn: exp_last_psn, imm_msn: c.imm_msn, out_cycle: cycle,
                          ift: idx, gen: gen, abs_pos: alloc_pos - exp_lines, lines: exp_lines,
                          reported_tag: 0});
    end
    q_need_block[i] = 0;
    if (((q_next_psn[i] + 1) & 24'hFFFFFF) == q_edge[i]) hold_count++;
    q_next_psn[i] = (q_next_psn[i] + 1) & 24'hFFFFFF;
    q_offset[i] += len;
    q_bytes[i] += len;
    q_pkts[i]++;
    foreach (retx_watch[w]) retx_watch[w].data_after++;
    if (c.last) begin
      msgs[h].done = 1;
      msgs[h].last_psn = exp_last_psn;
      msgs[h].done_seen_link = c.last && msgs[h].next_valid;
      if (msgs[h].reported) compare_done(h);
      q_offset[i] = 0;
      // the next message in send order, linked or the head of a new chain
      q_cur[i] = -1;
      for (int k = 0; k + 1 < q_list[i].size(); k++)
      if (q_list[i][k] == h) q_cur[i] = q_list[i][k+1];
    end
  endtask

  task automatic check_rtx(input int i, input tx_cmd_t c);
    int found;
    int w;
    tb_pkt_t p;
    rtx_count++;
    if (q_state[i] != 1 && q_state[i] != 2) begin
      fail($sformatf("retransmit for qp %0d in state %0d", c.qp, q_state[i]));
      return;
    end
    if (!psn_less(c.psn, q_edge[i])) fail("retransmit beyond the edge");
    w = -1;
    for (int k = 0; k < retx_watch.size(); k++) begin
      if (w < 0 && retx_watch[k].qp == int'(c.qp) && retx_watch[k].psn == c.psn) w = k;
    end
    if (w < 0) begin
      fail($sformatf("retransmit of qp %0d psn %0d that was not offered", c.qp, c.psn));
      return;
    end
    p = retx_watch[w].pkt;
    // the packet may have been acknowledged while the retransmit waited
    found = -1;
    for (int k = 0; k < q_sent[i].size(); k++) if (q_sent[i][k].psn == c.psn) found = k;
    if (c.msg != MsgW'(p.msg) || c.offset != p.offset || c.len != PktLenW'(p.len))
      fail("retransmit fields");
    if (found >= 0 && (c.local_addr != msgs[p.msg].local_addr + p.offset ||
        c.remote_va != msgs[p.msg].remote_va + p.offset))
      fail("retransmit addresses");
    if (!c.avoid_valid) fail("retransmit without avoid_valid");
    if (retx_watch[w].data_after > retx_max_data_after)
      retx_max_data_after = retx_watch[w].data_after;
    if (cycle - retx_watch[w].accept_cycle > retx_max_latency)
      retx_max_latency = cycle - retx_watch[w].accept_cycle;
    retx_watch.delete(w);
    if (c.resident) begin
      longint unsigned start;
      resident_count++;
      // the lines must hold this packet: reported by the framer, and not allocated again since
      start = alloc_pos - ((PosW'(alloc_pos) - {c.lap, c.line}) & ((1 << PosW) - 1));
      if (!owner_at.exists(start) || owner_at[start].ift != int'(c.ift) ||
          owner_at[start].gen != int'(c.gen) || owner_at[start].psn != c.psn)
        fail($sformatf("resident retransmit of qp %0d psn %0d from lines it does not own",
                       c.qp, c.psn));
      if (alloc_pos > start + PbufLines) fail("resident retransmit whose lines were reused");
      if (c.line != LineW'(p.line)) fail("resident retransmit line");
      pin_pos.push_back(start);
      pin_lines.push_back(c.lines);
      framer_q.push_back('{time_due: cycle + $urandom_range(2, fast_framer ? 6 : 40), lines: 0, pin: 1, qi: i,
                         psn: c.psn, abs_pos: start,
                         tag: make_tag(qps[i], 1, c, c.ift, c.gen)});
    end else begin
      if ({c.lap, c.line} != PosW'(alloc_pos)) fail("retransmit line position");
      check_alloc(c.lines, "retransmit");
      framer_q.push_back('{time_due: cycle + $urandom_range(2, fast_framer ? 6 : 60), lines: c.lines, pin: 0,
                         qi: i, psn: c.psn, abs_pos: alloc_pos,
                         tag: make_tag(qps[i], 1, c, c.ift, c.gen)});
      if (found >= 0) begin
        q_sent[i][found].line = c.line;
        q_sent[i][found].lap = c.lap;
        q_sent[i][found].abs_pos = alloc_pos;
        q_sent[i][found].lines = c.lines;
        q_sent[i][found].reported_tag = 0;
      end
      alloc_pos += c.lines;
      line_out += c.lines;
      if (line_out > PbufLines) fail("line credits overdrawn");
    end
    rtx_seen.push_back('{qp: int'(c.qp), psn: c.psn, resident: c.resident});
    if (found >= 0) q_sent[i][found].attempt = c.attempt;
    q_retx[i]++;
  endtask

  task automatic check_release(input int i, input tx_cmd_t c);
    rel_count++;
    if (!q_release_asked[i] || c.psn != PsnW'(q_release_psn[i]))
      fail($sformatf("release for qp %0d psn %0d not asked", c.qp, c.psn));
    if (c.psn != PsnW'(q_next_psn[i]))
      fail($sformatf("release for qp %0d at %0d after commits up to %0d", c.qp, c.psn, q_next_psn[i]
           ));
    if (q_need_block[i]) fail("release while no block is held");
    if (q_blocks[i].size() != 1)
      fail($sformatf("release with %0d blocks held", q_blocks[i].size()));
    else begin
      void'(q_blocks[i].pop_back());
      blk_ret_q++;
      blk_out--;
    end
    q_need_block[i] = 1;
    q_release_asked[i] = 0;
  endtask

  task automatic check_err(input int i, input tx_cmd_t c);
    if (c.kind != CmdErr) begin
      fail("unknown command kind");
      return;
    end
    q_err_markers[i]++;
    if (q_state[i] != 2) fail($sformatf("error marker for qp %0d in state %0d", c.qp, q_state[i]));
    if (q_err_markers[i] > 1) fail("second error marker");
    q_state[i] = 3;
    // Retransmits taken before the marker are dropped from here on, so their
    // watch entries go now, before a later connection reuses the PSNs.
    for (int w = retx_watch.size() - 1; w >= 0; w--)
      if (retx_watch[w].qp == int'(c.qp)) retx_watch.delete(w);
    // the other units release everything the qp holds
    ift_ret_q += q_sent[i].size();
    ift_out -= q_sent[i].size();
    for (int k = 0; k < q_sent[i].size(); k++) ift_release(q_sent[i][k].ift);
    blk_ret_q += q_blocks[i].size();
    blk_out -= q_blocks[i].size();
    q_sent[i].delete();
    q_blocks[i].delete();
    foreach (q_list[i][k]) begin
      int h;
      h = q_list[i][k];
      if (msgs[h].done && !msgs[h].reported)
        q_owed[i].push_back('{msg: h, last_psn: msgs[h].last_psn, imm: msgs[h].imm});
    end
    while (q_list[i].size() != 0) free_message(q_list[i].pop_front());
    q_cur[i] = -1;
    if (q_gate_open[i]) begin
      q_gate_open[i]   = 0;
      q_closing_msg[i] = -1;
      work_evt_q.push_back('{qp: QpW'(qps[i]), open: 1'b0, head: '0});
    end
  endtask

  task automatic check_done(input msg_done_t d);
    int i;
    int h;
    i = qidx(int'(d.qp));
    h = int'(d.msg);
    // A report may follow its QP's marker only for a message whose last packet went before the
    // marker, once and in commit order. The flush has freed the message, so it is then ignored.
    if (i >= 0 && q_owed[i].size() != 0) begin
      tb_owed_t owed;
      owed = q_owed[i].pop_front();
      owed_after_marker++;
      if (h != owed.msg || d.last_psn != PsnW'(owed.last_psn) || d.imm != owed.imm)
        fail($sformatf("qp %0d reported msg %0d after its marker, where msg %0d was owed",
                       d.qp, h, owed.msg));
      return;
    end
    if (i >= 0 && q_state[i] == 3) begin
      fail($sformatf("qp %0d reported msg %0d after its marker, with no report owed", d.qp, h));
      return;
    end
    if (i < 0 || !msgs[h].alloc || msgs[h].qp != int'(d.qp)) begin
      fail($sformatf("message done for msg %0d, which qp %0d does not own", h, d.qp));
      return;
    end
    if (msgs[h].reported) fail("message reported done twice");
    msgs[h].reported = 1;
    msgs[h].report   = d;
    if (msgs[h].done) compare_done(h);
    // close only if it is still the last message; a later post racing the last packet keeps it open
    if (msgs[h].next_valid && !msgs[h].done_seen_link) dr4_races++;
    if (q_gate_open[i] && q_list[i].size() != 0 && q_list[i][$] == h && q_state[i] == 1) begin
      q_gate_open[i]   = 0;
      q_closing_msg[i] = h;
      work_evt_q.push_back('{qp: QpW'(qps[i]), open: 1'b0, head: '0});
    end
  endtask

  // the done report and the command stream are not ordered against each other
  task automatic compare_done(input int h);
    msg_done_t d;
    d = msgs[h].report;
    if (d.last_psn != PsnW'(msgs[h].last_psn)) fail("message done last_psn");
    if (d.imm != msgs[h].imm) fail("message done imm");
  endtask

  // ---- the clocked test bench
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_req_valid <= 0;
      qp_evt_valid <= 0;
      work_evt_valid <= 0;
      msg_rsp_valid <= 0;
      imm_cpl_valid <= 0;
      cc_gate_valid <= 0;
      path_gate_valid <= 0;
      retx_valid <= 0;
      edge_evt_valid <= 0;
      release_valid <= 0;
      ift_ret <= 0;
      blk_ret <= 0;
      line_ret <= 0;
      pin_release <= 0;
      tag_valid <= 0;
      ctrl_in_valid <= 0;
    end else begin
      tick();
    end
  end

  task automatic tick();
    if (trace_qp >= 0) begin
      if (msg_req_valid && msg_req_ready && int'(msg_req.qp) == trace_qp)
        $display("%0d: read msg %0d", cycle, msg_req.msg);
      if (cmd_valid && cmd_ready && int'(cmd.qp) == trace_qp)
        $display(
            "%0d: cmd kind %0d psn %0d msg %0d off %0d len %0d last %0d ts %0d",
            cycle,
            cmd.kind,
            cmd.psn,
            cmd.msg,
            cmd.offset,
            cmd.len,
            cmd.last,
            cmd.ts
        );
      if (msg_done_valid && msg_done_ready && int'(msg_done.qp) == trace_qp)
        $display("%0d: done msg %0d", cycle, msg_done.msg);
      if (cc_gate_valid && cc_gate_ready && int'(cc_gate.qp) == trace_qp)
        $display("%0d: cc gate %0d open %0d", cycle, cc_gate.gate, cc_gate.open);
      if (work_evt_valid && work_evt_ready && int'(work_evt.qp) == trace_qp)
        $display("%0d: work open %0d head %0d", cycle, work_evt.open, work_evt.head);
      if (msg_rsp_valid)
        $display(
            "%0d: rsp next_valid %0d next %0d len %0d",
            cycle,
            msg_rsp.next_valid,
            msg_rsp.next,
            msg_rsp.len
        );
    end
    // a retransmit committed in this cycle decided on the answers registered before it
    if (dut.u_back.emit && dut.u_back.cmd.kind == CmdRtx) begin
      longint key;
      key = (longint'(dut.u_back.cmd.qp) << 24) | longint'(dut.u_back.cmd.psn);
      if (!answered.exists(key))
        fail($sformatf("retransmit of qp %0d psn %0d committed before its entry was read",
                       dut.u_back.cmd.qp, dut.u_back.cmd.psn));
      else if (answered[key])
        fail($sformatf("retransmit of qp %0d psn %0d committed with a stale in-flight entry",
                       dut.u_back.cmd.qp, dut.u_back.cmd.psn));
    end
    // the answer on ift_rd in this cycle belongs to the read of the cycle before
    if (read_pending) begin
      answered[read_key] = !(ift_rd.live && ift_rd.gen == read_gen && ift_rd.psn == read_psn);
      if (answered[read_key]) stale_answers++;
    end
    read_pending = 0;
    // in-flight entry read, answered one cycle after the enable
    if (ift_rd_en) begin
      int k;
      ift_state_t a;
      retx_t r;
      r = dut.u_read.check_read ? dut.u_read.r_op_q.retx : dut.u_back.u_commit.c_op_q.retx;
      if (r.ift != ift_rd_idx) fail("entry read of another index than the retransmit's");
      read_pending = 1;
      read_key = (longint'(r.qp) << 24) | longint'(r.psn);
      read_gen = r.gen;
      read_psn = r.psn;
      k = int'(ift_rd_idx);
      a.live = ift_live[k];
      a.gen = IftGenW'(ift_gen[k]);
      a.psn = PsnW'(ift_psn[k]);
      if (k == stale_ift) begin
        case (stale_kind)
          1: a.gen = a.gen + 1'b1;
          2: a.live = 1'b0;
          3: a.psn = a.psn + 1'b1;
          default: ;
        endcase
      end
      ift_rd <= a;
    end else begin
      ift_rd <= ift_state_t'($urandom());
    end
    // outputs taken this edge
    if (cmd_valid && cmd_ready) check_cmd(cmd);
    if (msg_done_valid && msg_done_ready) check_done(msg_done);
    if (msg_req_valid && msg_req_ready) begin
      int h;
      tb_rsp_t r;
      h = int'(msg_req.msg);
      if ((!msgs[h].alloc || msgs[h].qp != int'(msg_req.qp)) && !retx_racing(int'(msg_req.qp), h))
        fail($sformatf("message read of %0d not owned by qp %0d (cycle %0d)", h, msg_req.qp, cycle
             ));
      r.data = '{
          local_addr: msgs[h].local_addr,
          remote_va: msgs[h].remote_va,
          rkey: msgs[h].rkey,
          len: msgs[h].len,
          imm: msgs[h].imm,
          imm_data: msgs[h].imm_data,
          next_valid: msgs[h].next_valid,
          next: MsgW'(msgs[h].next)
      };
      // a tail read after the close has been taken may find the entry freed and reused
      if (qidx(
              int'(msg_req.qp)
          ) >= 0 && h == q_retired_msg[qidx(
              int'(msg_req.qp)
          )] && cycle > q_retired_time[qidx(
              int'(msg_req.qp)
          )] + 4) begin
        retired_reads++;
        if (decoy_msg >= 0) begin
          r.data.next_valid = 1'b1;
          r.data.next = MsgW'(decoy_msg);
          r.data.len = MsgLenW'(msgs[decoy_msg].len);
        end
      end
      r.time_due = cycle + $urandom_range(1, 5);
      if (r.time_due <= last_rsp_time) r.time_due = last_rsp_time + 1;
      last_rsp_time = r.time_due;
      rsp_q.push_back(r);
    end
    if (ctrl_valid && ctrl_ready) begin
      int s;
      int seq;
      s   = int'(ctrl_out.psn[23:22]);
      seq = int'(ctrl_out.psn[15:0]);
      if (s > 2 || seq != ctrl_seen[s]) fail($sformatf("control frame from %0d out of order", s));
      ctrl_seen[s]++;
    end
    if (cfg_rsp_valid) begin
      if (cfg_outstanding == 0) fail("configuration response with no request");
      else begin
        bit err;
        int kind;
        logic [CfgRowW-1:0] want_data;
        err = cfg_expect_err.pop_front();
        kind = cfg_expect_kind.pop_front();
        want_data = cfg_expect_data.pop_front();
        cfg_outstanding--;
        if (cycle - cfg_sent_time > cfg_max_wait) cfg_max_wait = cycle - cfg_sent_time;
        if (cfg_rsp.err != err) fail("configuration response error flag");
        if (kind == 1 && cfg_rsp.rdata != want_data)
          fail($sformatf("configuration read data %h expected %h", cfg_rsp.rdata, want_data));
        if (kind == 2 && cfg_rsp.rdata[127:0] != want_data[127:0])
          fail($sformatf("statistics %h expected %h", cfg_rsp.rdata[127:0], want_data[127:0]));
        if (kind == 4 && cfg_rsp.rdata[351:320] != want_data[351:320])
          fail($sformatf("stale drops %0d expected %0d", cfg_rsp.rdata[351:320],
                         want_data[351:320]));
        if (kind == 3 && cfg_rsp.rdata[47:0] != want_data[47:0])
          fail($sformatf("credits %h expected %h", cfg_rsp.rdata[47:0], want_data[47:0]));
        cfg_waiting = 0;
      end
    end
    if (cfg_waiting && cycle - cfg_sent_time > CfgTimeout) begin
      fail("configuration response later than 64 cycles");
      cfg_waiting = 0;
    end

    // inputs taken this edge
    if (qp_evt_valid && qp_evt_ready) begin
      qp_state_evt_t e;
      int i;
      e = qp_evt_q.pop_front();
      i = qidx(int'(e.qp));
      if (e.state == QpError && q_state[i] == 1) begin
        q_state[i] = 2;
        q_close_time[i] = cycle;
      end
    end
    if (work_evt_valid && work_evt_ready) begin
      int i;
      i = qidx(int'(work_evt.qp));
      void'(work_evt_q.pop_front());
      if (i >= 0 && !work_evt.open) begin
        q_work_close_time[i] = cycle;
        q_retired_msg[i] = q_closing_msg[i];
        q_retired_time[i] = cycle;
      end else if (i >= 0) begin
        q_work_close_time[i] = -1;
      end
    end
    if (msg_done_valid && !msg_done_ready) done_waited++;
    else done_waited = 0;
    if (cc_gate_valid && cc_gate_ready) gate_taken(cc_gate_q.pop_front());
    if (path_gate_valid && path_gate_ready) gate_taken(path_gate_q.pop_front());
    if (edge_evt_valid && edge_evt_ready) begin
      void'(edge_q.pop_front());
      event_ops++;
    end
    if (release_valid && release_ready) event_ops++;
    if (imm_cpl_valid && imm_cpl_ready) event_ops++;
    if (work_evt_valid && work_evt_ready && work_evt.open) event_ops++;
    if (imm_cpl_valid && imm_cpl_ready) begin
      int i;
      i = qidx(imm_cpl_q.pop_front());
      q_imm_done[i]++;
    end
    if (release_valid && release_ready) begin
      release_req_t r;
      r = release_q.pop_front();
    end
    // The tracker puts a declined offer at the tail of its queue. An offer is declined only while
    // its QP is in the pipeline or its path gate is closed, and never left waiting.
    if (retx_decline && !retx_valid) fail("retransmit declined without an offer");
    if (retx_decline && retx_ready) fail("retransmit taken and declined at once");
    if (retx_valid && retx_decline) begin
      retx_t r;
      int i;
      r = retx_q.pop_front();
      i = qidx(int'(r.qp));
      if (i >= 0) q_declined[i]++;
      if (!declinable(r.qp))
        fail($sformatf("retransmit of qp %0d declined with a path and no work in flight", r.qp));
      // the commit of the declining decision sent data, or the slot admitted a turn
      if (data_q || (dut.u_admit.admit_o && dut.u_admit.admit_turn_o)) declines_to_data++;
      retx_q.push_back(r);
    end
    if (retx_valid && !retx_ready && !retx_decline) retx_offer_age++;
    else retx_offer_age = 0;
    if (retx_offer_age > retx_offer_max_age) retx_offer_max_age = retx_offer_age;
    if (retx_offer_age == 64) fail("retransmit offer left waiting for 64 cycles");
    if (retx_valid && retx_ready) begin
      retx_t r;
      r = retx_q.pop_front();
      if (qidx(int'(r.qp)) >= 0 && q_state[qidx(int'(r.qp))] inside {1, 2}) begin
        retx_watch.push_back('{qp: int'(r.qp), psn: r.psn, accept_cycle: cycle, data_after: 0,
                             pkt: retx_offer[qidx(int'(r.qp))]});
      end
    end
    if (cfg_req_valid && cfg_req_ready) begin
      void'(cfg_q.pop_front());
      cfg_outstanding++;
      cfg_sent_time = cycle;
      cfg_waiting   = 1;
    end
    for (int s = 0; s < 3; s++) begin
      if (ctrl_in_valid[s] && ctrl_in_ready[s]) begin
        if (ctrl_wait[s] > ctrl_max_wait) ctrl_max_wait = ctrl_wait[s];
        ctrl_wait[s] = 0;
        ctrl_seq[s]++;
        ctrl_in_valid[s] <= 0;
      end else if (ctrl_in_valid[s]) begin
        ctrl_wait[s]++;
      end
    end

    if (stimulus_on) stimulus();
    returns();
    drive();
  endtask

  function automatic int gate_slot(input gate_e g);
    case (g)
      GatePacer: return 1;
      GatePath:  return 2;
      default:   return 0;
    endcase
  endfunction

  task automatic gate_taken(input gate_evt_t g);
    int i;
    i = qidx(int'(g.qp));
    q_gate_closed[i][gate_slot(g.gate)] = !g.open;
    if (!g.open && q_close_time[i] < 0) q_close_time[i] = cycle;
    if (!q_gate_closed[i][0] && !q_gate_closed[i][1] && !q_gate_closed[i][2] && q_state[i] == 1)
      q_close_time[i] = -1;
  endtask

  // ---- random traffic
  task automatic stimulus();
    for (int i = 0; i < NumTestQps; i++) begin
      // posting
      if (post_on && q_state[i] == 1 && q_posts_left[i] > 0 && q_list[i].size() < 80 &&
          $urandom_range(
              0, 99
          ) < (rate_mode ? 50 : 8)) begin
        post_message(i);
        q_posts_left[i]--;
      end
      // acknowledgments, with stalls that let a qp run into its edge
      if (q_ack_stall[i] > 0) q_ack_stall[i]--;

      if (q_state[i] == 1 && q_sent[i].size() != 0 && q_ack_stall[i] == 0 && $urandom_range(
              0, 99
          ) < ack_pct) begin
        int n;
        n = $urandom_range(1, 4);
        while (n > 0 && q_sent[i].size() != 0 && cycle - q_sent[i][0].out_cycle > RoundTrip) begin
          ift_release(q_sent[i].pop_front().ift);
          q_cum_ack[i] = (q_cum_ack[i] + 1) & 24'hFFFFFF;
          ift_ret_q++;
          ift_out--;
          n--;
        end
        // whole blocks behind the cumulative ack
        while (q_blocks[i].size() != 0 && !psn_less(
            q_cum_ack[i], (q_blocks[i][0] + 64) & 24'hFFFFFF
        )) begin
          void'(q_blocks[i].pop_front());
          blk_ret_q++;
          blk_out--;
        end
        complete_messages(i);
        begin
          int unsigned fresh;
          int unsigned blocks;
          int unsigned limit;
          logic [PsnW-1:0] e;
          if (!rate_mode && $urandom_range(0, 49) == 0) q_mpr[i] = $urandom_range(1, 4);
          blocks = (q_mpr[i] == 0) ? 1 : (q_mpr[i] > 16 ? 16 : q_mpr[i]);
          e = psn_edge(PsnW'(q_edge[i]), PsnW'(q_cum_ack[i]), MprBlkW'(blocks));
          limit = q_imm_limit[i];
          if (!rate_mode && $urandom_range(0, 49) == 0) limit = limit + 1;
          if (e != PsnW'(q_edge[i]) || limit != q_imm_limit[i]) begin
            q_edge[i] = e;
            q_imm_limit[i] = limit;
            edge_q.push_back('{qp: QpW'(qps[i]), edge_psn: e, imm_limit: 16'(limit)});
          end
        end
      end
      // retransmit offers
      if (q_state[i] == 1 && q_sent[i].size() != 0 && retx_q.size() == 0 && $urandom_range(
              0, 999
          ) < retx_pct) begin
        tb_pkt_t p;
        p = q_sent[i][$urandom_range(0, q_sent[i].size()-1)];
        retx_offer[i] = p;
        retx_q.push_back('{qp: QpW'(qps[i]), psn: PsnW'(p.psn), last_psn: PsnW'(p.last_psn),
                         first: p.first, last: p.last, ift: IftW'(p.ift),
                         gen: IftGenW'(p.gen), msg: MsgW'(p.msg), offset: p.offset,
                         len: PktLenW'(p.len), attempt: AttemptW'(p.attempt + 1),
                         orig_path: PathW'($urandom()), line: LineW'(p.line), lap: LapW'(p.lap),
                         imm_msn: ImmMsnW'(p.imm_msn)});
      end
      // the tracker offers a path-less QP's retransmit again as soon as it comes back
      if (i == nopath_qi && q_sent[i].size() != 0 && retx_q.size() == 0) begin
        tb_pkt_t p;
        p = q_sent[i][0];
        retx_offer[i] = p;
        retx_q.push_back('{qp: QpW'(qps[i]), psn: PsnW'(p.psn), last_psn: PsnW'(p.last_psn),
                         first: p.first, last: p.last, ift: IftW'(p.ift), gen: IftGenW'(p.gen),
                         msg: MsgW'(p.msg), offset: p.offset, len: PktLenW'(p.len),
                         attempt: AttemptW'(p.attempt + 1), orig_path: '0,
                         line: LineW'(p.line), lap: LapW'(p.lap), imm_msn: ImmMsnW'(p.imm_msn)});
      end
      // idle release
      if (release_on && q_state[i] == 1 && q_sent[i].size() == 0 && q_blocks[i].size() == 1 &&
          q_cum_ack[i] == q_next_psn[i] && !q_need_block[i] && q_release_wait[i] == 0 &&
          release_q.size() == 0) begin
        q_release_asked[i] = 1;
        q_release_psn[i]   = q_next_psn[i];
        q_release_wait[i]  = 40;
        release_q.push_back('{qp: QpW'(qps[i]), next_psn: PsnW'(q_next_psn[i])});
        release_asks++;
      end
      if (q_release_wait[i] > 0) q_release_wait[i]--;
      // window, pacer and path gates, driven by the directed cases in close mode
      for (int g = 0; g < 3 && !close_mode; g++) begin
        bit flip;
        if (q_gate_timer[i][g] > 0) q_gate_timer[i][g]--;
        // short closures now and then
        flip = q_gate_req[i][g] ?
            q_gate_timer[i][g] == 0 : (q_state[i] == 1 && $urandom_range(0, 9999) < gate_pct * 4);
        if (flip) begin
          if (g == 2)
            path_gate_q.push_back('{qp: QpW'(qps[i]), gate: GatePath, open: q_gate_req[i][g]});
          else
            cc_gate_q.push_back('{qp: QpW'(qps[i]), gate: (g == 0) ? GateWindow : GatePacer,
                                open: q_gate_req[i][g]});
          q_gate_req[i][g]   = !q_gate_req[i][g];
          q_gate_timer[i][g] = $urandom_range(20, 300);
        end
      end
    end
    // control frames from three sources
    for (int s = 0; s < 3; s++) begin
      if (!ctrl_in_valid[s] && $urandom_range(0, 99) < ctrl_pct) begin
        ctrl_req_t c;
        c = '0;
        c.kind = CtrlSack;
        c.psn = PsnW'((s << 22) | ctrl_seq[s]);
        c.ext = {$urandom(), $urandom(), $urandom()};
        ctrl_in[s] <= c;
        ctrl_in_valid[s] <= 1;
      end
    end
  endtask

  // ---- credit returns and the framer model
  task automatic returns();
    int n;
    n = (ift_ret_q > 3) ? 3 : ift_ret_q;
    ift_ret <= 2'(n);
    ift_ret_q -= n;
    n = (blk_ret_q > 3) ? 3 : blk_ret_q;
    blk_ret <= 2'(n);
    blk_ret_q -= n;
    pin_release <= 0;
    if (!framer_hold && framer_q.size() != 0 && framer_q[0].time_due <= cycle &&
        line_ret_pending == 0) begin
      tb_fr_t f;
      f = framer_q.pop_front();
      if (f.pin) begin
        pin_release <= 1;
        void'(pin_pos.pop_front());
        void'(pin_lines.pop_front());
      end else begin
        line_ret_pending = f.lines;
      end
      // the framer reports the owner once it has read the packet's last line
      if (tags_on && (f.pin || f.lines != 0)) begin
        tb_tag_t t;
        t = '{time_due: cycle + f.lines / 3 + $urandom_range(1, 3), qi: f.qi, psn: f.psn,
              abs_pos: f.abs_pos, tag: f.tag};
        if (f.qi == tag_hold_qi && f.psn == tag_hold_psn) tag_held.push_back(t);
        else tag_q.push_back(t);
      end
    end
    n = (line_ret_pending > 3) ? 3 : line_ret_pending;
    line_ret <= 2'(n);
    line_ret_pending -= n;
    line_out -= n;
  endtask

  // ---- drive request queues and backpressure
  task automatic drive();
    tag_valid <= 0;
    if (tag_q.size() != 0 && tag_q[0].time_due <= cycle) begin
      tb_tag_t t;
      t = tag_q.pop_front();
      tag_valid <= 1;
      tag <= t.tag;
      tag_events++;
      // a tag counts only for lines not allocated again since the packet's commit
      if (alloc_pos <= t.abs_pos + PbufLines) begin
        owner_at[t.abs_pos] = '{ift: int'(t.tag.ift), gen: int'(t.tag.gen), psn: t.psn};
        foreach (q_sent[t.qi][k]) begin
          if (q_sent[t.qi][k].psn == t.psn && q_sent[t.qi][k].abs_pos == t.abs_pos)
            q_sent[t.qi][k].reported_tag = 1;
        end
      end
    end
    qp_evt_valid <= qp_evt_q.size() != 0;
    if (qp_evt_q.size() != 0) qp_evt <= qp_evt_q[0];
    work_evt_valid <= work_evt_q.size() != 0;
    if (work_evt_q.size() != 0) work_evt <= work_evt_q[0];
    cc_gate_valid <= cc_gate_q.size() != 0;
    if (cc_gate_q.size() != 0) cc_gate <= cc_gate_q[0];
    path_gate_valid <= path_gate_q.size() != 0;
    if (path_gate_q.size() != 0) path_gate <= path_gate_q[0];
    edge_evt_valid <= edge_q.size() != 0;
    if (edge_q.size() != 0) edge_evt <= edge_q[0];
    imm_cpl_valid <= imm_cpl_q.size() != 0;
    if (imm_cpl_q.size() != 0) imm_cpl_qp <= QpW'(imm_cpl_q[0]);
    release_valid <= release_q.size() != 0;
    if (release_q.size() != 0) release_req <= release_q[0];
    retx_valid <= retx_q.size() != 0;
    if (retx_q.size() != 0) retx <= retx_q[0];
    cfg_req_valid <= cfg_q.size() != 0 && !cfg_waiting;
    if (cfg_q.size() != 0) cfg_req <= cfg_q[0];
    msg_rsp_valid <= 0;
    if (rsp_q.size() != 0 && rsp_q[0].time_due <= cycle) begin
      msg_rsp_valid <= 1;
      msg_rsp <= rsp_q.pop_front().data;
    end
    cmd_ready <= !cmd_hold && $urandom_range(0, 99) >= bp_pct;
    msg_req_ready <= $urandom_range(0, 99) >= bp_pct;
    msg_done_ready <= !done_hold && done_waited >= done_delay && $urandom_range(0, 99) >= bp_pct;
    ctrl_ready <= $urandom_range(0, 99) >= bp_pct;
  endtask

  // ---- phases
  task automatic cfg_wait();
    int spins;
    spins = 0;
    while ((cfg_q.size() != 0 || cfg_outstanding != 0) && spins < 5000) begin
      @(posedge clk);
      spins++;
    end
    if (spins >= 5000) begin
      fail("configuration requests not answered");
      $finish;
    end
  endtask

  task automatic make_ready(input int i, input int unsigned start_psn = 0);
    qp_evt_q.push_back('{qp: QpW'(qps[i]), state: QpReady, code: ErrNone,
                         tx_psn: PsnW'(start_psn), rx_psn: PsnW'(start_psn + 5)});
    model_qp_ready(i, start_psn);
  endtask

  task automatic bring_up();
    for (int i = 0; i < NumTestQps; i++) setup_qp(i);
    cfg_wait();
    for (int i = 0; i < NumTestQps; i++) make_ready(i);
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_quiet(input int limit);
    int spins;
    spins = 0;
    while (spins < limit) begin
      bit busy;
      busy = 0;
      for (int i = 0; i < NumTestQps; i++) begin
        if (q_state[i] == 1 && (q_list[i].size() != 0 || q_sent[i].size() != 0 ||
            q_blocks[i].size() != 0))
          busy = 1;
      end
      if (retx_q.size() != 0 || framer_q.size() != 0 || line_ret_pending != 0 || ift_ret_q != 0 ||
          blk_ret_q != 0 || edge_q.size() != 0 || imm_cpl_q.size() != 0 || work_evt_q.size() != 0)
        busy = 1;
      if (!busy) break;
      @(posedge clk);
      spins++;
    end
    if (spins >= limit) fail("traffic did not drain");
  endtask

  task automatic check_quiet();
    int blocks_held;
    // every message committed, every credit back
    for (int i = 0; i < NumTestQps; i++) begin
      if (q_state[i] == 1 && q_list[i].size() != 0)
        fail($sformatf("qp %0d still holds %0d messages", qps[i], q_list[i].size()));
    end
    if (ift_out != 0 || line_out != 0 || blk_out != 0)
      fail($sformatf("model credits out: ift %0d lines %0d blocks %0d", ift_out, line_out, blk_out
           ));
    blocks_held = 0;
    cfg_push(0, TblStats, int'(StatsCreditRow), '0, 0, 3, CfgRowW'({
             16'(NumBlocks - blocks_held), 16'(PbufLines), 16'(IftEntries)}));
    for (int i = 0; i < NumTestQps; i++) begin
      if (q_state[i] == 1) begin
        cfg_push(0, TblStats, qps[i], '0, 0, 2, CfgRowW'({
                 32'(q_retx[i]), 64'(q_bytes[i]), 32'(q_pkts[i])}));
      end
    end
    cfg_push(0, 8'h77, 0, '0, 1, 0, '0);
    cfg_push(0, TblQpc, NumQp + 5, '0, 1, 0, '0);
    repeat (400) @(posedge clk);
    if (cfg_q.size() != 0 || cfg_outstanding != 0) fail("configuration requests left unanswered");
    for (int i = 0; i < NumTestQps; i++) begin
      if (q_owed[i].size() != 0)
        fail($sformatf("qp %0d never sent %0d reports owed at its marker", qps[i],
                       q_owed[i].size()));
    end
  endtask

  task automatic run_traffic(input int cycles, input int posts);
    for (int i = 0; i < NumTestQps; i++) q_posts_left[i] = posts;
    post_on = 1;
    stimulus_on = 1;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    post_on  = 0;
    retx_pct = 0;
    gate_pct = 0;
    // reopen every gate the model closed
    for (int i = 0; i < NumTestQps; i++) begin
      if (q_gate_req[i][0])
        cc_gate_q.push_back('{qp: QpW'(qps[i]), gate: GateWindow, open: 1'b1});
      if (q_gate_req[i][1])
        cc_gate_q.push_back('{qp: QpW'(qps[i]), gate: GatePacer, open: 1'b1});
      if (q_gate_req[i][2])
        path_gate_q.push_back('{qp: QpW'(qps[i]), gate: GatePath, open: 1'b1});
      for (int g = 0; g < 3; g++) q_gate_req[i][g] = 0;
    end
    wait_quiet(40000);
    stimulus_on = 0;
    repeat (100) @(posedge clk);
  endtask

  task automatic error_case(input int i);
    // two error events, one marker
    qp_evt_q.push_back('{qp: QpW'(qps[i]), state: QpError, code: ErrNone, tx_psn: '0, rx_psn: '0});
    qp_evt_q.push_back('{qp: QpW'(qps[i]), state: QpError, code: ErrNone, tx_psn: '0, rx_psn: '0});
    repeat (300) @(posedge clk);
    if (q_err_markers[i] != 1)
      fail($sformatf("qp %0d gave %0d error markers", qps[i], q_err_markers[i]));
    // a retransmit for the errored qp is dropped
    retx_q.push_back('{qp: QpW'(qps[i]), psn: '0, last_psn: '0, first: 1'b1, last: 1'b1,
                     ift: '0, gen: '0, msg: '0, offset: '0, len: '0, attempt: 4'd1,
                     orig_path: '0, line: '0, lap: '0, imm_msn: '0});
    repeat (100) @(posedge clk);
    // back to reset and ready
    qp_evt_q.push_back('{qp: QpW'(qps[i]), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
    q_state[i] = 0;
    repeat (20) @(posedge clk);
    setup_qp(i);
    cfg_wait();
    make_ready(i);
    q_posts_left[i] = 20;
  endtask

  task automatic rate_phase();
    int start_cycle;
    int start_count;
    longint unsigned start_bytes[NumTestQps];
    longint unsigned spread;
    longint unsigned lo;
    longint unsigned hi;
    rate_mode = 1;
    bp_pct = 0;
    ack_pct = 100;
    retx_pct = 0;
    gate_pct = 0;
    ctrl_pct = 0;
    bring_up();
    run_traffic(600, 1000);
    // sustained rate with every gate open
    start_cycle = cycle;
    start_count = data_count + rtx_count + event_ops;
    for (int i = 0; i < NumTestQps; i++) start_bytes[i] = q_bytes[i];
    repeat (2000) @(posedge clk);
    begin
      int decisions;
      decisions = data_count + rtx_count + event_ops - start_count;
      $display("rate: %0d decisions in %0d cycles", decisions, cycle - start_cycle);
      if (decisions * 2 < (cycle - start_cycle) - 8)
        fail("fewer than one decision every two cycles");
      if (decisions * 2 > (cycle - start_cycle) + 4)
        fail("more than one decision every two cycles");
    end
    // deficit round robin with equal quanta
    lo = '1;
    hi = 0;
    for (int i = 0; i < NumTestQps; i++) begin
      longint unsigned b;
      b = q_bytes[i] - start_bytes[i];
      if (b < lo) lo = b;
      if (b > hi) hi = b;
    end
    spread = hi - lo;
    $display("fairness: bytes per qp from %0d to %0d", lo, hi);
    if (spread > 16 * 64 + 2 * 1024)
      fail($sformatf("deficit round robin spread %0d bytes", spread));
    // control, retransmits and configuration reads under full data load
    ctrl_pct = 5;
    retx_pct = 1;
    for (int n = 0; n < 20; n++) begin
      cfg_push(0, TblQpc, qps[n%NumTestQps], '0, 0, 1, CfgRowW'(own_qpc(n % NumTestQps)));
      cfg_push(0, TblStats, int'(StatsUnitRow), '0, 0, 0, '0);
      repeat (100) @(posedge clk);
    end
    $display("control wait max %0d cycles, retransmit latency max %0d cycles, data ahead max %0d",
             ctrl_max_wait, retx_max_latency, retx_max_data_after);
    if (ctrl_max_wait > 6) fail("control request waited behind data");
    if (retx_max_data_after > TurnQueueDepth + 3) fail("retransmit waited behind too much data");
    ctrl_pct = 0;
    drain();
    check_quiet();
  endtask

  // ---- closes that meet a turn in the commit stage
  task automatic wait_pkts(input int i, input int unsigned target, input string what);
    int spins;
    spins = 0;
    while (q_pkts[i] < target && spins < 3000) begin
      @(posedge clk);
      spins++;
    end
    if (q_pkts[i] < target)
      fail($sformatf("qp %0d sent %0d of %0d packets %s", qps[i], q_pkts[i], target, what));
  endtask

  // settle, release every line, drain and check the unit is quiet
  task automatic wind_down();
    settle();
    release_on = 1;
    ack_pct = 100;
    drain();
    check_quiet();
  endtask

  task automatic settle();
    int spins;
    bit busy;
    // acknowledge everything sent so far, then stop acknowledging so no edge event makes a turn
    // yield
    ack_pct = 100;
    spins = 0;
    busy = 1;
    while (busy && spins < 5000) begin
      busy = edge_q.size() != 0 || imm_cpl_q.size() != 0 || work_evt_q.size() != 0 ||
          qp_evt_q.size() != 0 || cc_gate_q.size() != 0 || path_gate_q.size() != 0;
      for (int i = 0; i < NumTestQps; i++) if (q_state[i] == 1 && q_sent[i].size() != 0) busy = 1;
      @(posedge clk);
      spins++;
    end
    if (busy) fail("acknowledgments did not settle");
    ack_pct = 0;
    repeat (20) @(posedge clk);
  endtask

  task automatic close_mid_turn(input int i, input int kind, input int after);
    int unsigned base;
    int unsigned total;
    int h;
    int spins;
    int g;
    total = 16;
    base = q_pkts[i];
    q_after_close[i] = 0;
    post_sized(i, total * 1024, 0, h);
    wait_pkts(i, base + after, "before the close");
    g = kind;
    if (kind == 3) begin
      qp_evt_q.push_back('{qp: QpW'(qps[i]), state: QpError, code: ErrNone, tx_psn: '0, rx_psn: '0});
    end else if (kind == 2) begin
      path_gate_q.push_back('{qp: QpW'(qps[i]), gate: GatePath, open: 1'b0});
    end else begin
      cc_gate_q.push_back('{qp: QpW'(qps[i]), gate: (kind == 0) ? GateWindow : GatePacer,
                          open: 1'b0});
    end
    if (kind != 3) q_gate_req[i][g] = 1;
    spins = 0;
    while (q_close_time[i] < 0 && spins < 200) begin
      @(posedge clk);
      spins++;
    end
    if (q_close_time[i] < 0) fail("close event not taken");
    repeat (80) @(posedge clk);
    // the turn must have been cut short, or the case tested nothing
    if (q_pkts[i] - base >= total)
      fail($sformatf("qp %0d sent its whole message across a close (kind %0d)", qps[i], kind));
    if (q_after_close[i] > 1)
      fail($sformatf(
           "qp %0d committed %0d packets after a close was taken (kind %0d)",
           qps[i],
           q_after_close[i],
           kind
           ));
    $display("close kind %0d on qp %0d after %0d packets: %0d sent before, %0d after the close",
             kind, qps[i], after, q_pkts[i] - base - q_after_close[i], q_after_close[i]);
    if (kind == 3) begin
      if (q_err_markers[i] != 1) fail("no error marker after a close");
      qp_evt_q.push_back('{qp: QpW'(qps[i]), state: QpReset, code: ErrNone, tx_psn: '0, rx_psn: '0});
      q_state[i] = 0;
      repeat (20) @(posedge clk);
      setup_qp(i);
      cfg_wait();
      make_ready(i);
      repeat (20) @(posedge clk);
    end else begin
      if (kind == 2) path_gate_q.push_back('{qp: QpW'(qps[i]), gate: GatePath, open: 1'b1});
      else
        cc_gate_q.push_back('{qp: QpW'(qps[i]), gate: (kind == 0) ? GateWindow : GatePacer,
                            open: 1'b1});
      q_gate_req[i][g] = 0;
      wait_pkts(i, base + total, "after the gate reopened");
    end
    settle();
  endtask

  // a has-work close taken while the qp's last message is read again for its link
  task automatic work_close_race(input int i, input int rounds);
    int h;
    int other;
    other = (i + 1) % NumTestQps;
    post_sized(other, 4096, 0, decoy_msg);
    // the decoy belongs to another qp and is never linked into any list
    for (int n = 0; n < rounds; n++) begin
      int unsigned base;
      int spins;
      base = q_pkts[i];
      done_delay = n % 12;
      post_sized(i, $urandom_range(0, 300), 0, h);
      wait_pkts(i, base + 1, "in a has-work round");
      spins = 0;
      while (q_gate_open[i] && spins < 400) begin
        @(posedge clk);
        spins++;
      end
      if (q_gate_open[i]) fail("has-work gate did not close");
      repeat ($urandom_range(0, 14)) @(posedge clk);
    end
    done_delay = 0;
    repeat (100) @(posedge clk);
    $display("has-work rounds %0d on qp %0d, reads of a retired tail %0d", rounds, qps[i],
             retired_reads);
    msgs[decoy_msg].alloc = 0;
    free_msgs.push_back(decoy_msg);
    decoy_msg = -1;
    settle();
  endtask

  // configuration requests while a retransmit waits in the commit stage for line credits
  task automatic cfg_wait_phase();
    int h;
    int a;
    int b;
    int spins;
    tb_pkt_t p;
    qpc_t want_a;
    qpc_t want_b;
    qpc_t want_c;
    int c;
    close_mode = 1;
    release_on = 0;
    bp_pct = 0;
    ack_pct = 0;
    retx_pct = 0;
    gate_pct = 0;
    ctrl_pct = 0;
    bring_up();
    post_on = 0;
    stimulus_on = 1;
    a = 2;
    b = 9;
    for (int round = 0; round < 3; round++) begin
      // the framer stops returning lines, so data runs the line credits out
      framer_hold = 1;
      post_sized(a, 64 * 1024, 0, h);
      spins = 0;
      while (line_out + 3 * mtu_of(
          a
      ) / DpBytes < PbufLines && spins < 4000) begin
        @(posedge clk);
        spins++;
      end
      repeat (40) @(posedge clk);
      if (line_out + 3 * mtu_of(a) / DpBytes < PbufLines) fail("line credits did not run out");
      // a retransmit of the first packet sent, with its lines given up as overwritten
      p = q_sent[a][0];
      retx_offer[a] = p;
      retx_q.push_back('{qp: QpW'(qps[a]), psn: PsnW'(p.psn), last_psn: PsnW'(p.last_psn),
                       first: p.first, last: p.last, ift: IftW'(p.ift),
                       gen: IftGenW'(p.gen), msg: MsgW'(p.msg), offset: p.offset,
                       len: PktLenW'(p.len), attempt: AttemptW'(p.attempt + 1),
                       orig_path: PathW'($urandom()), line: LineW'(p.line),
                       lap: LapW'(p.lap - 1), imm_msn: ImmMsnW'(p.imm_msn)});
      spins = 0;
      while (retx_q.size() != 0 && spins < 400) begin
        @(posedge clk);
        spins++;
      end
      if (retx_q.size() != 0) fail("retransmit not taken");
      // new heads of two more qps queue behind the waiting retransmit
      c = (b + 4) % NumTestQps;
      post_sized(b, 2048, 0, h);
      post_sized(c, 2048, 0, h);
      repeat (20) @(posedge clk);
      // context writes to the qp of the waiting retransmit and to another, reads and statistics
      q_quantum[a] = 100 + round;
      want_a = own_qpc(a);
      cfg_push(1, TblQpc, qps[a], CfgRowW'(make_qpc(a)), 0, 0, '0);
      cfg_push(0, TblQpc, qps[a], '0, 0, 1, CfgRowW'(want_a));
      q_quantum[b] = 200 + round;
      want_b = own_qpc(b);
      cfg_push(1, TblQpc, qps[b], CfgRowW'(make_qpc(b)), 0, 0, '0);
      cfg_push(0, TblQpc, qps[b], '0, 0, 1, CfgRowW'(want_b));
      q_quantum[c] = 300 + round;
      want_c = own_qpc(c);
      cfg_push(1, TblQpc, qps[c], CfgRowW'(make_qpc(c)), 0, 0, '0);
      cfg_push(0, TblQpc, qps[c], '0, 0, 1, CfgRowW'(want_c));
      cfg_push(0, TblStats, qps[b], '0, 0, 0, '0);
      cfg_push(0, TblStats, int'(StatsUnitRow), '0, 0, 0, '0);
      cfg_push(0, TblStats, qps[a], '0, 0, 0, '0);
      cfg_wait();
      if (retx_watch.size() == 0) fail("retransmit committed before the configuration requests");
      repeat (100) @(posedge clk);
      framer_hold = 0;
      wait_pkts(a, 64, "after the line credits came back");
      settle();
      // the values written while the qp was in flight must survive its write-back
      cfg_push(0, TblQpc, qps[a], '0, 0, 1, CfgRowW'(want_a));
      cfg_push(0, TblQpc, qps[b], '0, 0, 1, CfgRowW'(want_b));
      cfg_push(0, TblQpc, qps[c], '0, 0, 1, CfgRowW'(want_c));
      cfg_wait();
      a = (a + 5) % NumTestQps;
      b = (b + 3) % NumTestQps;
    end
    release_on = 1;
    ack_pct = 100;
    drain();
    check_quiet();
  endtask

  task automatic close_phase();
    close_mode = 1;
    release_on = 0;
    bp_pct = 0;
    ack_pct = 0;
    retx_pct = 0;
    gate_pct = 0;
    ctrl_pct = 0;
    bring_up();
    post_on = 0;
    stimulus_on = 1;
    for (int n = 0; n < 16; n++) close_mid_turn(n % NumTestQps, n % 4, 1 + (n * 3) % 7);
    work_close_race(5, 60);
    release_on = 1;
    ack_pct = 100;
    drain();
    check_quiet();
  endtask

  task automatic random_phase();
    bring_up();
    // acknowledgments stop for half the qps, which then run into their edges
    for (int i = 0; i < NumTestQps; i += 2) q_ack_stall[i] = $urandom_range(4000, 8000);
    run_traffic(run_cycles / 2, 150);
    error_case($urandom_range(0, NumTestQps - 1));
    repeat (run_cycles / 2) @(posedge clk);
    // reset in mid-traffic
    rst_n <= 0;
    repeat (5) @(posedge clk);
    model_reset();
    stimulus_on = 0;
    rst_n <= 1;
    @(posedge clk);
    bring_up();
    run_traffic(run_cycles, 150);
    drain();
    check_quiet();
    if (resident_count == 0 && rtx_count != 0) $display("note: no resident retransmit seen");
  endtask

  // ---- directed cases
  task automatic directed_setup();
    close_mode = 1;
    release_on = 0;
    bp_pct = 0;
    ack_pct = 0;
    retx_pct = 0;
    gate_pct = 0;
    ctrl_pct = 0;
    bring_up();
    post_on = 0;
    stimulus_on = 1;
  endtask

  task automatic offer_retx(input int i, input tb_pkt_t p);
    retx_offer[i] = p;
    retx_q.push_back('{qp: QpW'(qps[i]), psn: PsnW'(p.psn), last_psn: PsnW'(p.last_psn),
                     first: p.first, last: p.last, ift: IftW'(p.ift), gen: IftGenW'(p.gen),
                     msg: MsgW'(p.msg), offset: p.offset, len: PktLenW'(p.len),
                     attempt: AttemptW'(p.attempt + 1), orig_path: '0, line: LineW'(p.line),
                     lap: LapW'(p.lap), imm_msn: ImmMsnW'(p.imm_msn)});
  endtask

  // offer a retransmit and return whether it was committed, and from resident lines
  task automatic retx_outcome(input int i, input tb_pkt_t p, output bit sent, output bit resident);
    int spins;
    rtx_seen.delete();
    offer_retx(i, p);
    spins = 0;
    while (rtx_seen.size() == 0 && spins < 200) begin
      @(posedge clk);
      spins++;
    end
    sent = rtx_seen.size() != 0;
    resident = sent && rtx_seen[0].resident;
    if (sent && (rtx_seen[0].qp != qps[i] || rtx_seen[0].psn != p.psn))
      fail("retransmit of another packet");
  endtask

  task automatic wait_reported(input int i, input int k);
    int spins;
    spins = 0;
    while (!q_sent[i][k].reported_tag && spins < 400) begin
      @(posedge clk);
      spins++;
    end
    if (!q_sent[i][k].reported_tag) fail("framer model never reported the packet");
  endtask

  // allocation runs through the whole ring once, on another qp
  task automatic wrap_ring(input int other, input longint unsigned past);
    int h;
    int spins;
    post_sized(other, (PbufLines + 64) * DpBytes, 0, h);
    spins = 0;
    while (alloc_pos <= past + PbufLines && spins < 20000) begin
      @(posedge clk);
      spins++;
    end
    if (alloc_pos <= past + PbufLines) fail("allocation did not wrap the ring");
  endtask

  task automatic tags_phase();
    int a;
    int b;
    int h;
    bit sent;
    bit resident;
    tb_pkt_t p;
    directed_setup();
    a = 1;
    b = 6;

    // owner tag equal: framed from the lines, which stay pinned until the framer has read them
    post_sized(a, 1000, 0, h);
    wait_pkts(a, 1, "for the tagged packet");
    wait_reported(a, 0);
    framer_hold = 1;
    retx_outcome(a, q_sent[a][0], sent, resident);
    if (!sent || !resident) fail("retransmit of reported lines not framed from them");
    if (dut.u_back.pin_count != 1) fail("resident retransmit left no pin");
    repeat (20) @(posedge clk);
    if (dut.u_back.pin_count != 1) fail("pin released before the framer read the lines");
    framer_hold = 0;
    repeat (60) @(posedge clk);
    if (dut.u_back.pin_count != 0) fail("pin kept after the framer read the lines");
    $display("tags: matching owner framed from lines and pinned");

    // first line allocated again: the tag is cleared and the payload comes from the host
    p = q_sent[a][0];
    wrap_ring(b, p.abs_pos);
    retx_outcome(a, p, sent, resident);
    if (!sent || resident) fail("retransmit of reallocated lines not read from the host");
    $display("tags: reallocated first line read from the host");

    // lines never reported (a command sent back before the framer) are not resident
    tag_hold_qi = a;
    tag_hold_psn = q_next_psn[a];
    post_sized(a, 1000, 0, h);
    wait_pkts(a, 2, "for the unreported packet");
    while (tag_held.size() == 0) @(posedge clk);
    repeat (20) @(posedge clk);
    retx_outcome(a, q_sent[a][$], sent, resident);
    if (!sent || resident) fail("retransmit of lines never reported framed from them");
    tag_held.delete();
    tag_hold_qi = -1;
    $display("tags: unreported lines read from the host");

    // a late owner report, after the lines were allocated again, changes nothing
    tag_hold_qi = a;
    tag_hold_psn = q_next_psn[a];
    post_sized(a, 1000, 0, h);
    wait_pkts(a, 3, "for the late-reported packet");
    p = q_sent[a][$];
    while (tag_held.size() == 0) @(posedge clk);
    wrap_ring(b, p.abs_pos);
    if (alloc_pos > p.abs_pos + 2 * PbufLines - 64) fail("ring wrapped twice before the report");
    tag_held[0].time_due = cycle;
    tag_q.push_back(tag_held.pop_front());
    tag_hold_qi = -1;
    repeat (10) @(posedge clk);
    retx_outcome(a, p, sent, resident);
    if (!sent || resident) fail("late owner report made reallocated lines resident");
    $display("tags: late report after reallocation ignored");

    // and a report of lines not yet allocated again does count
    wait_reported(a, q_sent[a].size() - 1);
    retx_outcome(a, q_sent[a][$], sent, resident);
    if (!sent || !resident) fail("retransmit after its own report not framed from lines");

    wind_down();
  endtask

  task automatic wait_message(input int h, input int limit, input string what);
    int spins;
    spins = 0;
    while (!msgs[h].done && spins < limit) begin
      @(posedge clk);
      spins++;
    end
    if (!msgs[h].done) fail($sformatf("message %0d not sent within %0d cycles %s", h, limit, what));
  endtask

  // A retransmit whose lines were allocated nearly a lap ago, offered while the framer waits on
  // earlier packets, must read the host, and data committed after it must not wait for the framer.
  task automatic old_lines_phase();
    int a;
    int b;
    int c;
    int h;
    int spins;
    bit sent;
    bit resident;
    longint unsigned target;
    longint unsigned age;
    tb_pkt_t p;
    directed_setup();
    a = 1;
    b = 6;
    c = 3;

    post_sized(a, 1000, 0, h);
    wait_pkts(a, 1, "for the old packet");
    wait_reported(a, 0);
    p = q_sent[a][0];

    // allocation runs on another QP to a few lines short of the packet's first line one lap on
    target = p.abs_pos + PbufLines - 4;
    while (alloc_pos + 48 < target) begin
      post_sized(b, int'(target - alloc_pos - 40) / 2 * DpBytes, 0, h);
      wait_message(h, 20000, "while filling the ring");
    end
    while (alloc_pos < target) begin
      post_sized(b, 1, 0, h);
      wait_message(h, 400, "while filling the ring");
    end
    if (alloc_pos >= p.abs_pos + PbufLines) fail("the old packet's first line was allocated again");

    // the framer model reads everything, then stops as if it waited on a host read
    spins = 0;
    while ((framer_q.size() != 0 || line_ret_pending != 0) && spins < 2000) begin
      @(posedge clk);
      spins++;
    end
    repeat (20) @(posedge clk);
    framer_hold = 1;
    age = alloc_pos - p.abs_pos;
    retx_outcome(a, p, sent, resident);
    if (!sent) fail("retransmit of old lines not committed while the framer waits");
    if (resident) fail("retransmit of lines allocated nearly a lap ago framed from them");
    post_sized(c, 1000, 0, h);
    wait_message(h, 200, "behind the retransmit of old lines while the framer waits");
    framer_hold = 0;
    $display("old lines: retransmit offered %0d of %0d lines after its packet was allocated",
             age, PbufLines);

    wind_down();
  endtask

  task automatic stale_phase();
    int a;
    int h;
    bit sent;
    bit resident;
    int unsigned drops;
    directed_setup();
    a = 4;
    post_sized(a, 3000, 0, h);
    wait_pkts(a, 3, "for the stale cases");
    repeat (100) @(posedge clk);
    // generation changed, entry freed, entry holding another PSN
    for (int kind = 1; kind <= 3; kind++) begin
      stale_ift = q_sent[a][kind-1].ift;
      stale_kind = kind;
      retx_outcome(a, q_sent[a][kind-1], sent, resident);
      if (sent) fail($sformatf("stale retransmit (case %0d) was committed", kind));
      if (line_out != 0 || dut.u_back.pin_count != 0)
        fail($sformatf("stale retransmit (case %0d) took credits", kind));
    end
    stale_kind = 0;
    stale_ift = -1;
    retx_outcome(a, q_sent[a][1], sent, resident);
    if (!sent) fail("current retransmit dropped");
    drops = dut.u_back.u_commit.u_stats.stats_q.retx_stale;
    if (drops != 3) fail($sformatf("stale drops counted %0d, expected 3", drops));
    // the same count through the unit status row
    cfg_push(0, TblStats, int'(StatsUnitRow), '0, 0, 4, CfgRowW'(32'd3) << 320);
    cfg_wait();
    $display("stale: %0d stale retransmits dropped at commit", drops);
    // the dropped offers are never committed
    retx_watch.delete();
    wind_down();
  endtask

  task automatic wait_psn(input int i, input int unsigned psn, input string what);
    int spins;
    spins = 0;
    while (q_next_psn[i] != psn && spins < 20000) begin
      @(posedge clk);
      spins++;
    end
    repeat (200) @(posedge clk);
    if (q_next_psn[i] != psn)
      fail($sformatf("qp %0d stopped at psn %h, expected %h %s", qps[i], q_next_psn[i], psn, what));
  endtask

  task automatic start_phase();
    int a;
    int b;
    int h;
    int unsigned start;
    int unsigned edge_psn;
    directed_setup();
    a = 2;
    b = 11;

    // a start near the top of the PSN space, with the window wrapping through zero
    qp_evt_q.push_back('{qp: QpW'(qps[a]), state: QpError, code: ErrNone, tx_psn: '0,
                         rx_psn: '0});
    repeat (100) @(posedge clk);
    qp_evt_q.push_back('{qp: QpW'(qps[a]), state: QpReset, code: ErrNone, tx_psn: '0,
                         rx_psn: '0});
    q_state[a] = 0;
    repeat (20) @(posedge clk);
    setup_qp(a);
    q_mpr[a] = 4;
    cfg_push(1, TblQpc, qps[a], CfgRowW'(make_qpc(a)), 0, 0, '0);
    cfg_wait();
    start = 24'hFFFFBA;
    make_ready(a, start);
    edge_psn = 24'h000080;
    if (q_edge[a] != edge_psn) fail("model edge");
    repeat (20) @(posedge clk);
    for (int n = 0; n < 260; n++) post_sized(a, 200, 0, h);
    wait_psn(a, edge_psn, "at the edge past the wrap");
    if (q_pkts[a] != ((edge_psn - start) & 24'hFFFFFF))
      fail($sformatf("qp %0d sent %0d packets before its edge", qps[a], q_pkts[a]));
    $display("start: from psn %h to the edge %h, %0d packets", start, edge_psn, q_pkts[a]);
    settle();

    // a start below the old edge: the old edge is not kept
    ack_pct = 100;
    for (int n = 0; n < 300; n++) post_sized(b, 200, 0, h);
    wait_psn(b, 300, "in the first connection");
    ack_pct = 0;
    repeat (300) @(posedge clk);
    $display("start: qp %0d edge %0d after the first connection", qps[b], q_edge[b]);
    if (q_edge[b] <= 320) fail("first connection did not move its edge far enough");
    qp_evt_q.push_back('{qp: QpW'(qps[b]), state: QpError, code: ErrNone, tx_psn: '0,
                         rx_psn: '0});
    repeat (100) @(posedge clk);
    qp_evt_q.push_back('{qp: QpW'(qps[b]), state: QpReset, code: ErrNone, tx_psn: '0,
                         rx_psn: '0});
    q_state[b] = 0;
    repeat (20) @(posedge clk);
    setup_qp(b);
    q_mpr[b] = 4;
    cfg_push(1, TblQpc, qps[b], CfgRowW'(make_qpc(b)), 0, 0, '0);
    cfg_wait();
    make_ready(b, 10);
    repeat (20) @(posedge clk);
    for (int n = 0; n < 300; n++) post_sized(b, 200, 0, h);
    wait_psn(b, 256, "in the second connection");
    $display("start: second connection from psn 10 held at its own edge %0d", q_edge[b]);

    wind_down();
  endtask

  // A retransmit offered while its QP's turn sends data is declined, goes back to the tracker's
  // tail and is committed on a later offer. The declining decision goes to another QP's data.
  task automatic decline_phase();
    int a;
    int b;
    int h;
    int spins;
    int unsigned declined_base;
    int unsigned to_data_base;
    fast_framer = 1;
    directed_setup();
    a = 4;
    b = 9;
    post_sized(a, 64 * 1024, 0, h);
    for (int n = 0; n < 4; n++) post_sized(b + n, 64 * 1024, 0, h);
    wait_pkts(a, 4, "before the retransmit offers");
    q_ack_stall[a] = 1000000;
    declined_base = q_declined[a];
    to_data_base = declines_to_data;
    for (int n = 0; n < 20; n++) begin
      rtx_seen.delete();
      // offered as the QP's turn enters the commit stage
      spins = 0;
      while (!(dut.u_back.u_commit.c_valid_q && dut.u_back.u_commit.c_op_q.qp == QpW'(qps[a]) &&
               dut.u_back.u_commit.c_op_q.kind == OpTurn) && spins < 2000) begin
        @(posedge clk);
        spins++;
      end
      offer_retx(a, q_sent[a][0]);
      spins = 0;
      while (rtx_seen.size() == 0 && spins < 400) begin
        @(posedge clk);
        spins++;
      end
      if (rtx_seen.size() == 0) fail("declined retransmit never committed");
    end
    $display("decline: %0d declines of the busy qp's offers, %0d of them went to data",
             q_declined[a] - declined_base, declines_to_data - to_data_base);
    if (q_declined[a] == declined_base) fail("no offer of a qp in the commit stage was declined");
    if (declines_to_data == to_data_base) fail("no declining decision went to data");
    q_ack_stall[a] = 0;
    retx_watch.delete();
    for (int n = 0; n < 80000 && q_list[a].size() + q_list[b].size() + q_list[b+1].size() +
         q_list[b+2].size() + q_list[b+3].size() != 0; n++)
      @(posedge clk);
    wind_down();
  endtask

  task automatic nopath_phase();
    int a;
    int b;
    int h;
    int unsigned base;
    int unsigned alone;
    int unsigned shared;
    int unsigned retx_base;
    int unsigned declined_base;
    // the framer returns lines within a few cycles, so the rates below depend on the scheduler
    fast_framer = 1;
    directed_setup();
    a = 3;
    b = 8;
    post_sized(a, 1000, 0, h);
    wait_pkts(a, 1, "before its paths failed");
    path_gate_q.push_back('{qp: QpW'(qps[a]), gate: GatePath, open: 1'b0});
    q_gate_req[a][2] = 1;
    repeat (40) @(posedge clk);
    q_ack_stall[a] = 1000000;
    ack_pct = 100;
    post_sized(b, 3000 * 1024, 0, h);
    repeat (200) @(posedge clk);
    base = q_pkts[b];
    repeat (4000) @(posedge clk);
    alone = q_pkts[b] - base;
    // the path-less qp's retransmit comes back as soon as it is committed
    nopath_qi = a;
    retx_base = q_retx[a];
    declined_base = q_declined[a];
    base = q_pkts[b];
    repeat (4000) @(posedge clk);
    shared = q_pkts[b] - base;
    nopath_qi = -1;
    $display(
        "nopath: qp %0d sent %0d packets in 4000 cycles alone, %0d beside the path-less qp, whose retransmit was declined %0d times and committed %0d times",
        qps[b], alone, shared, q_declined[a] - declined_base, q_retx[a] - retx_base);
    if (shared * 4 < alone * 3) fail("a path-less qp's retransmits held up another qp");
    if (q_declined[a] == declined_base) fail("the path-less qp's retransmit was never declined");
    // only an offer in its first cycle goes without the path lookup
    if (q_retx[a] - retx_base > 1) fail("retransmits of the path-less qp were committed");
    if (declines_to_data == 0) fail("no declining decision went to data");
    path_gate_q.push_back('{qp: QpW'(qps[a]), gate: GatePath, open: 1'b1});
    q_gate_req[a][2] = 0;
    while (retx_q.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    q_ack_stall[a] = 0;
    retx_watch.delete();
    for (int spins = 0; spins < 40000 && q_list[b].size() != 0; spins++) @(posedge clk);
    wind_down();
  endtask

  // ---- watchdog
  int watchdog_limit = 400000;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $error("watchdog: test ran past %0d cycles", watchdog_limit);
      $finish;
    end
  end

  // Many QPs poll their finished message while the work engine holds back their reports, so
  // polls fill the feedback and gate operation queues, and then every one of them is put in
  // error. Each marker must still go out.
  task automatic pollstorm_phase();
    int h;
    int spins;
    int out;
    int asked;
    int count;
    count = 12;
    directed_setup();
    done_hold = 1;
    for (int i = 0; i < count; i++) post_sized(i, 100, 0, h);
    // the first four reports fill the done queue, so the other QPs wait with their packet
    repeat (400 + $urandom_range(0, 300)) @(posedge clk);
    asked = cycle;
    for (int i = 0; i < count; i++)
      qp_evt_q.push_back('{qp: QpW'(qps[i]), state: QpError, code: ErrNone, tx_psn: '0,
                           rx_psn: '0});
    spins = 0;
    out = 0;
    while (out < count && spins < 4000) begin
      @(posedge clk);
      spins++;
      out = 0;
      for (int i = 0; i < count; i++) out += q_err_markers[i];
    end
    if (out != count)
      fail($sformatf("%0d of %0d error markers out %0d cycles after the errors", out, count, spins));
    $display("pollstorm: %0d markers out within %0d cycles of the errors", out, cycle - asked);
    done_hold = 0;
    release_on = 1;
    ack_pct = 100;
    drain();
  endtask

  // A retransmit after a resource NACK is offered by the tracker once its backoff has run out.
  // Here the command port is held, as when the tracker's command input is busy, while the offer
  // arrives; the scheduler must take it, keep it until the port frees and send it then, with no
  // delay of its own.
  task automatic backoff_phase();
    int a;
    int h;
    int spins;
    int held_at;
    int freed_at;
    a = 2;
    directed_setup();
    post_sized(a, 3000, 0, h);
    wait_pkts(a, 3, "before the held command port");
    post_sized(a + 1, 20000, 0, h);
    wait_pkts(a + 1, 2, "before the held command port");
    cmd_hold = 1;
    held_at = cycle;
    repeat (100) @(posedge clk);
    rtx_seen.delete();
    offer_retx(a, q_sent[a][0]);
    spins = 0;
    while (retx_q.size() != 0 && spins < 100) begin
      @(posedge clk);
      spins++;
    end
    if (retx_q.size() != 0) fail("retransmit offer not taken while the command port was held");
    repeat (1000) @(posedge clk);
    if (rtx_seen.size() != 0) fail("retransmit sent while the command port was held");
    cmd_hold = 0;
    freed_at = cycle;
    spins = 0;
    while (rtx_seen.size() == 0 && spins < 200) begin
      @(posedge clk);
      spins++;
    end
    if (rtx_seen.size() == 0) fail("retransmit not sent once the command port was free");
    else if (spins > 12)
      fail($sformatf("retransmit sent %0d cycles after the command port was free", spins));
    $display("backoff: port held %0d cycles, offer taken, retransmit out %0d cycles after it freed",
             freed_at - held_at, spins);
    wind_down();
  endtask

  // Every block credit is held by QPs whose first packet is never acknowledged, as after a lost
  // PSN with the rest of the window SACKed. New QPs then wait for a block, and the holders are put
  // in error at once. Their markers must go out although a turn waits for a block in C, since
  // only the flush that follows a marker returns the blocks. With +done_full=1 the work engine
  // first stops taking message reports, so that a turn waits in C for room in the done queue,
  // and another QP's marker must still go out.
  task automatic flush_phase();
    int holders;
    int fresh;
    int reporter;
    int victim;
    bit done_full;
    int h;
    int spins;
    int asked;
    int out;
    done_full = 0;
    if ($value$plusargs("done_full=%d", done_full));
    directed_setup();
    holders = int'(NumBlocks) / 16;
    fresh = 3;
    reporter = holders + fresh;
    victim = reporter + 1;
    if (victim >= NumTestQps) begin
      fail("the flush case needs the small build's block count");
      return;
    end
    if (done_full) begin
      done_hold = 1;
      for (int k = 0; k < 12; k++) post_sized(reporter, 100, 0, h);
      spins = 0;
      out = -1;
      while (spins < 4000 && out != q_pkts[reporter]) begin
        out = q_pkts[reporter];
        repeat (200) @(posedge clk);
        spins += 200;
      end
      if (!dut.u_back.u_commit.c_valid_q || dut.u_back.u_commit.c_op_q.qp != qps[reporter])
        fail("no turn waits for room in the done queue");
      asked = cycle;
      qp_evt_q.push_back('{qp: QpW'(qps[victim]), state: QpError, code: ErrNone, tx_psn: '0,
                           rx_psn: '0});
      spins = 0;
      while (q_err_markers[victim] == 0 && spins < 400) begin
        @(posedge clk);
        spins++;
      end
      if (q_err_markers[victim] == 0)
        fail("an error marker waits behind a turn that waits for room in the done queue");
      $display("flush: marker out %0d cycles after the error, with the done queue full",
               cycle - asked);
      done_hold = 0;
      wait_pkts(reporter, 12, "once message reports are taken again");
    end
    // longer than the window, so no holder finishes its message
    for (int i = 0; i < holders; i++) post_sized(i, 2048 * 1024, 0, h);
    spins = 0;
    while (blk_out < int'(NumBlocks) && spins < 80000) begin
      @(posedge clk);
      spins++;
      // SACKs free every entry but the first, and the blocks stay held
      if (spins % 16 == 0) begin
        for (int i = 0; i < holders; i++) begin
          while (q_sent[i].size() > 1) begin
            ift_release(q_sent[i][$].ift);
            void'(q_sent[i].pop_back());
            ift_ret_q++;
            ift_out--;
          end
        end
      end
    end
    if (blk_out != int'(NumBlocks))
      fail($sformatf("holders took %0d of %0d blocks", blk_out, NumBlocks));
    for (int i = holders; i < holders + fresh; i++) post_sized(i, 3000, 0, h);
    repeat (200) @(posedge clk);
    for (int i = holders; i < holders + fresh; i++) begin
      if (q_pkts[i] != 0) fail($sformatf("qp %0d sent without a block credit", qps[i]));
    end
    if (!dut.u_back.u_commit.c_valid_q || dut.u_back.u_commit.c_op_q.kind != OpTurn)
      fail("no turn waits for a block in the commit stage");
    // every holder in error at once
    asked = cycle;
    for (int i = 0; i < holders; i++)
      qp_evt_q.push_back('{qp: QpW'(qps[i]), state: QpError, code: ErrNone, tx_psn: '0,
                           rx_psn: '0});
    spins = 0;
    out = 0;
    while (out < holders && spins < 100 * holders) begin
      @(posedge clk);
      spins++;
      out = 0;
      for (int i = 0; i < holders; i++) out += q_err_markers[i];
    end
    if (out != holders)
      fail($sformatf("%0d of %0d error markers out %0d cycles after the errors", out, holders,
                     spins));
    $display("flush: %0d markers out within %0d cycles of the errors, blocks held %0d", out,
             cycle - asked, blk_out);
    for (int i = holders; i < holders + fresh; i++) wait_pkts(i, 3, "after the holders' flush");
    release_on = 1;
    ack_pct = 100;
    drain();
    check_quiet();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("mode=%s", mode));
    if ($value$plusargs("cycles=%d", run_cycles));
    if ($value$plusargs("bp=%d", bp_pct));
    if ($value$plusargs("trace=%d", trace_qp));
    for (int i = 0; i < NumTestQps; i++) qps[i] = (i * 37 + 3) % NumQp;
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    if (mode == "rate") rate_phase();
    else if (mode == "close") close_phase();
    else if (mode == "cfgstall") cfg_wait_phase();
    else if (mode == "tags") tags_phase();
    else if (mode == "oldlines") old_lines_phase();
    else if (mode == "stale") stale_phase();
    else if (mode == "start") start_phase();
    else if (mode == "nopath") nopath_phase();
    else if (mode == "decline") decline_phase();
    else if (mode == "flush") flush_phase();
    else if (mode == "backoff") backoff_phase();
    else if (mode == "pollstorm") pollstorm_phase();
    else random_phase();
    $display(
        "commands %0d: data %0d, retransmits %0d (resident %0d), releases %0d of %0d asked, edge reached %0d, posts racing a last packet %0d",
        cmd_count, data_count, rtx_count, resident_count, rel_count, release_asks, hold_count,
        dr4_races);
    $display("configuration answers within %0d cycles", cfg_max_wait);
    $display("retransmit offers declined %0d times, longest wait of an offer %0d cycles",
             declines_total(), retx_offer_max_age);
    $display("message reports after their marker %0d", owed_after_marker);
    if (errors == 0 && cmd_count > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
