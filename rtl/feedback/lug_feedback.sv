`include "lug_assert.svh"

module lug_feedback
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_feedback_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic     [TsW-1:0] now_i,
    // coalescing settings and plane enables only
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t           glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input logic [NumPlanes-1:0] plane_up_i,
    input logic [NumPlanes-1:0] egress_high_i,

    input  logic    hdr_valid_i,
    output logic    hdr_ready_o,
    input  rx_hdr_t hdr_i,

    input  logic     arrival_valid_i,
    output logic     arrival_ready_o,
    input  arrival_t arrival_i,

    output logic                snap_req_valid_o,
    input  logic                snap_req_ready_i,
    output logic      [QpW-1:0] snap_req_qp_o,
    output logic                snap_req_probe_o,
    input  logic                snap_valid_i,
    input  snapshot_t           snap_i,

    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_req_t ctrl_o
);

  localparam int unsigned JobDepth = 8;
  localparam int unsigned CtrlDepth = 8;
  localparam int unsigned NumSrc = 5;
  localparam int unsigned SrcCfg = 0;
  localparam int unsigned SrcHdr = 1;
  localparam int unsigned SrcArr = 2;
  localparam int unsigned SrcTimeout = 3;
  localparam int unsigned SrcMore = 4;

  // local time
  // Frames take their service time from a registered copy of the time, one cycle behind the
  // port, which keeps the time counter's fan-out off the control queue's write data.
  logic [TsW-1:0] time_q;

  always_ff @(posedge clk_i) begin
    time_q <= now_i;
  end

  // input registers
  logic cfg_valid;
  logic cfg_take;
  cfg_req_t cfg_in;
  logic qp_valid;
  logic qp_take;
  // only the scheduler uses the error code
  /* verilator lint_off UNUSEDSIGNAL */
  qp_state_evt_t qp_evt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hdr_valid;
  logic hdr_take;
  rx_hdr_t hdr_in;
  logic arr_valid;
  logic arr_take;
  arrival_t arr;
  logic arr_open;
  logic arr_offered_q;
  logic arr_skid_ready;

  lug_skid #(
      .Width($bits(cfg_req_t))
  ) u_cfg_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cfg_req_valid_i),
      .in_ready_o (cfg_req_ready_o),
      .in_data_i  (cfg_req_i),
      .out_valid_o(cfg_valid),
      .out_ready_i(cfg_take),
      .out_data_o (cfg_in)
  );

  lug_skid #(
      .Width($bits(qp_state_evt_t))
  ) u_qp_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (qp_evt_valid_i),
      .in_ready_o (qp_evt_ready_o),
      .in_data_i  (qp_evt_i),
      .out_valid_o(qp_valid),
      .out_ready_i(qp_take),
      .out_data_o (qp_evt)
  );

  lug_skid #(
      .Width($bits(rx_hdr_t))
  ) u_hdr_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hdr_valid_i),
      .in_ready_o (hdr_ready_o),
      .in_data_i  (hdr_i),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_take),
      .out_data_o (hdr_in)
  );

  lug_skid #(
      .Width($bits(arrival_t))
  ) u_arr_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (arrival_valid_i && arr_open),
      .in_ready_o (arr_skid_ready),
      .in_data_i  (arrival_i),
      .out_valid_o(arr_valid),
      .out_ready_i(arr_take),
      .out_data_o (arr)
  );

  // one configuration request and one received header at a time
  logic cfg_full_q;
  logic cfg_issued_q;
  logic hdr_full_q;
  logic hdr_issued_q;
  // the unit field, and the header fields a reply does not reflect
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_req_t cfg_q;
  rx_hdr_t hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cfg_done;
  logic hdr_done;
  // operation, sequence, entropy value and timestamp
  /* verilator lint_off UNUSEDSIGNAL */
  erth_t hdr_erth;
  /* verilator lint_on UNUSEDSIGNAL */

  assign arrival_ready_o = arr_skid_ready && arr_open;
  assign cfg_take = cfg_valid && !cfg_full_q;
  assign hdr_take = hdr_valid && !hdr_full_q;
  assign hdr_erth = erth_t'(hdr_q.ext[ExtHdrW-1-:ErthBytes*8]);

  // QPs with a change not yet reported
  logic [NumQp-1:0] dirty_q;

  // output queues
  logic [$clog2(JobDepth+1)-1:0] job_count;
  logic [$clog2(CtrlDepth+1)-1:0] ctrl_count;
  logic job_room;
  logic ctrl_room;

  assign ctrl_room = 32'(ctrl_count) + 2 <= CtrlDepth;

  // timer list, the dirty QPs in due order
  // Each QP's word in the next RAM names the QP after it and that QP's due
  // time, so that unlinking the head yields the next head and its due time.
  typedef struct packed {
    logic [QpW-1:0] qp;
    logic [TsW-1:0] due;
  } timer_next_t;

  logic timer_busy_q;
  logic [QpW-1:0] timer_head_q;
  logic [TsW-1:0] timer_head_due_q;
  logic [QpW-1:0] timer_tail_q;
  logic [TsW-1:0] timer_wait;
  logic head_leaving;
  logic timer_expired_q;

  // QPs with blocks left pending
  logic more_valid;
  logic more_pop;
  logic [QpW-1:0] more_qp;
  logic [FollowW-1:0] more_follow;
  logic more_full;
  logic more_at_once;

  // oldest snapshot waiting for its frame
  logic frame_valid;
  logic [ArrMarkW-1:0] frame_mark;
  logic [QpW-1:0] frame_qp;
  logic frame_more;

  // A snapshot reports the arrivals the engine took up to its own cycle.
  // Its frame issues right after them, ahead of any later arrival, so the
  // counts and newest packet cover every packet the snapshot reports.
  logic [ArrMarkW-1:0] arr_in_q;
  logic [ArrMarkW-1:0] arr_out_q;
  logic [ArrMarkW-1:0] arr_in_next;
  logic arr_hold;
  logic frame_due;
  logic s2_valid_q;
  fb_op_t s2_q;

  // ---------------------------------------------------------------------
  // stage 0: issue

  logic even_q;
  logic [NumSrc-1:0] src_req;
  logic [NumSrc-1:0] src_gnt;
  logic src_any;
  logic issue_qp;
  logic issue_frame;
  logic issue_src;
  logic issue;
  logic fast_placed;
  fb_op_t op;
  logic cfg_stats;
  logic cfg_totals;
  logic cfg_ok;

  assign cfg_stats = cfg_q.table_id == TblStats && 32'(cfg_q.index) < NumQp;
  assign cfg_totals = cfg_q.table_id == TblStats && 32'(cfg_q.index) == NumQp;
  assign cfg_ok = cfg_stats || cfg_totals || (cfg_q.table_id == TblQpc && 32'(cfg_q.index) < NumQp);

  assign src_req[SrcCfg] = cfg_full_q && !cfg_issued_q;
  assign src_req[SrcHdr] = hdr_full_q && !hdr_issued_q && ctrl_room && job_room;
  assign src_req[SrcArr] = arr_valid && !arr_hold && ctrl_room;
  // A timeout in stage 2 has not yet moved the head, so no second one issues
  // behind it.
  assign src_req[SrcTimeout] = timer_expired_q && job_room &&
      !(s2_valid_q && s2_q.kind == FopTimeout);
  // A QP answering a probe sends its next SACK at once when the job queue has
  // room. When the pending queue is full it only marks a change, because a
  // SACK frame may be waiting for that queue to drain the job queue.
  assign more_at_once = more_follow != '0 && job_room;
  assign src_req[SrcMore] = more_valid && (more_follow == '0 || job_room || more_full);

  lug_rr_arb #(
      .N(NumSrc)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_req),
      .advance_i  (issue_src),
      .gnt_o      (src_gnt),
      /* verilator lint_off PINCONNECTEMPTY */  /* the grant vector is used */
      .gnt_idx_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .gnt_valid_o(src_any)
  );

  // one frame in the pipeline at a time, because it pops the queue heads in stage 3
  assign arr_in_next = arr_in_q + ArrMarkW'(arrival_valid_i && arrival_ready_o);
  assign arr_hold = frame_valid && frame_mark == arr_out_q;
  assign frame_due = arr_hold && ctrl_room && !(s2_valid_q && s2_q.kind == FopFrame) &&
      !(frame_more && more_full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_in_q  <= '0;
      arr_out_q <= '0;
    end else begin
      arr_in_q  <= arr_in_next;
      arr_out_q <= arr_out_q + ArrMarkW'(arr_take);
    end
  end

  assign issue_qp = even_q && qp_valid;
  assign issue_frame = even_q && !qp_valid && frame_due;
  assign issue_src = even_q && !qp_valid && !frame_due && src_any;
  assign issue = issue_qp || issue_frame || issue_src;
  assign qp_take = issue_qp;
  assign more_pop = issue_src && src_gnt[SrcMore];

  // A placed-through move of a QP that already waits to report changes nothing,
  // so it is consumed here without a slot. A SACK decided for the QP in the
  // pipeline still covers it, because its snapshot is requested later.
  assign fast_placed = arr_valid && !arr_hold && arr.kind == ArrPlaced && dirty_q[arr.qp] &&
      !(issue_src && src_gnt[SrcArr]);
  assign arr_take = (issue_src && src_gnt[SrcArr]) || fast_placed;

  always_comb begin
    op = '0;
    op.kind = FopDrop;
    op.arr = arr;
    if (issue_qp) begin
      op.kind = FopQp;
      op.qp = qp_evt.qp;
      op.qp_state = qp_evt.state;
      op.rows = 1'b1;
    end else if (frame_due) begin
      op.kind = FopFrame;
      op.qp   = frame_qp;
      op.rows = 1'b1;
    end else if (src_gnt[SrcCfg]) begin
      op.kind = FopCfg;
      op.qp   = cfg_q.index[QpW-1:0];
      op.rows = cfg_stats;
    end else if (src_gnt[SrcHdr]) begin
      if (hdr_q.opcode == OpRprobe && hdr_q.qp_valid) begin
        op.kind = FopProbe;
        op.qp   = hdr_q.qp;
        op.rows = 1'b1;
      end else if (hdr_q.opcode == OpEpReq && hdr_erth.op == EpPathProbe) begin
        op.kind = FopEpReply;
      end
    end else if (src_gnt[SrcArr]) begin
      op.kind = FopArr;
      op.qp   = arr.qp;
      op.rows = 1'b1;
    end else if (src_gnt[SrcMore]) begin
      op.kind   = FopMore;
      op.qp     = more_qp;
      op.rows   = more_at_once;
      op.follow = more_at_once ? more_follow : '0;
    end else begin
      op.kind = FopTimeout;
      op.qp   = timer_head_q;
      op.rows = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_q       <= 1'b1;
      cfg_full_q   <= 1'b0;
      cfg_issued_q <= 1'b0;
      hdr_full_q   <= 1'b0;
      hdr_issued_q <= 1'b0;
    end else begin
      even_q <= !even_q;
      if (cfg_take) begin
        cfg_full_q <= 1'b1;
      end else if (cfg_done) begin
        cfg_full_q   <= 1'b0;
        cfg_issued_q <= 1'b0;
      end else if (issue_src && src_gnt[SrcCfg]) begin
        cfg_issued_q <= 1'b1;
      end
      if (hdr_take) begin
        hdr_full_q <= 1'b1;
      end else if (hdr_done) begin
        hdr_full_q   <= 1'b0;
        hdr_issued_q <= 1'b0;
      end else if (issue_src && src_gnt[SrcHdr]) begin
        hdr_issued_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_take) begin
      cfg_q <= cfg_in;
    end
    if (hdr_take) begin
      hdr_q <= hdr_in;
    end
  end

  // ---------------------------------------------------------------------
  // per-QP rows

  logic row_we;
  logic [QpW-1:0] row_waddr;
  fb_row_t row_wdata;
  fb_row_t row_rdata;
  logic s1_valid_q;
  fb_op_t s1_q;
  fb_row_t s2_row_q;
  logic s3_valid_q;
  // the state of a QP event is used in stage 2 only
  /* verilator lint_off UNUSEDSIGNAL */
  fb_op_t s3_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // read in the even cycle of issue, written in the odd cycle of stage 3
  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(fb_row_t))
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  ((issue && op.rows) || row_we),
      .we_i   (row_we),
      .addr_i (row_we ? row_waddr : op.qp),
      .wdata_i(row_wdata),
      .rdata_o(row_rdata)
  );

  // timer links, read and written like the row
  // The slot ahead writes them in this operation's stage 1, where its data is
  // taken when the address matches.
  logic links_we;
  logic [QpW-1:0] next_waddr;
  timer_next_t next_wdata;
  timer_next_t next_rdata;
  timer_next_t s2_next_q;
  logic [QpW-1:0] prev_waddr;
  logic [QpW-1:0] prev_wdata;
  logic [QpW-1:0] prev_rdata;
  logic [QpW-1:0] s2_prev_q;

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(timer_next_t))
  ) u_timer_next (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  ((issue && op.rows) || links_we),
      .we_i   (links_we),
      .addr_i (links_we ? next_waddr : op.qp),
      .wdata_i(next_wdata),
      .rdata_o(next_rdata)
  );

  lug_ram_sp #(
      .Depth(NumQp),
      .Width(QpW)
  ) u_timer_prev (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  ((issue && op.rows) || links_we),
      .we_i   (links_we),
      .addr_i (links_we ? prev_waddr : op.qp),
      .wdata_i(prev_wdata),
      .rdata_o(prev_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q <= op;
    end
    if (s1_valid_q) begin
      s2_q      <= s1_q;
      s2_row_q  <= row_rdata;
      s2_next_q <= (links_we && next_waddr == s1_q.qp) ? next_wdata : next_rdata;
      s2_prev_q <= (links_we && prev_waddr == s1_q.qp) ? prev_wdata : prev_rdata;
    end
  end

  // ---------------------------------------------------------------------
  // stage 2: update

  logic wb_valid_q;
  logic [QpW-1:0] wb_qp_q;
  fb_row_t wb_row_q;
  fb_row_t s2_row;
  logic upd_row_we;
  fb_row_t upd_row;
  logic upd_sack;
  fb_job_t upd_job;
  fb_take_t upd_take;
  logic upd_nack;
  logic upd_flags_we;
  logic upd_dirty;
  logic [NumFbTotals-1:0] upd_count;

  // The timer deadline is summed a cycle ahead from the free-running time,
  // which keeps the input ports off the adder. After a write of the SACK
  // timeout the first deadline still uses the old value.
  logic [TsW-1:0] deadline_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_q <= '0;
    end else begin
      deadline_q <= now_i + TsW'(glb_i.sack_timeout) + TsW'(1);
    end
  end

  // the slot ahead wrote the row after this one read it
  assign s2_row = (wb_valid_q && wb_qp_q == s2_q.qp) ? wb_row_q : s2_row_q;

  lug_feedback_update u_update (
      .valid_i         (s2_valid_q),
      .op_i            (s2_q),
      .row_i           (s2_row),
      .dirty_i         (dirty_q[s2_q.qp]),
      .pkt_thresh_i    (glb_i.sack_pkt_thresh),
      .byte_thresh_kb_i(glb_i.sack_byte_thresh_kb),
      .timeout_i       (glb_i.sack_timeout),
      .stats_write_i   (cfg_q.write && cfg_stats),
      .stats_wdata_i   (cfg_q.wdata[63:0]),
      .row_we_o        (upd_row_we),
      .row_o           (upd_row),
      .sack_o          (upd_sack),
      .job_o           (upd_job),
      .take_o          (upd_take),
      .nack_o          (upd_nack),
      .flags_we_o      (upd_flags_we),
      .dirty_o         (upd_dirty),
      .count_o         (upd_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '0;
    end else if (upd_flags_we) begin
      dirty_q[s2_q.qp] <= upd_dirty;
    end
  end

  // a QP joins the timer list when it turns dirty and leaves when it turns clean
  logic timer_link;
  logic timer_unlink;

  assign timer_link   = s2_valid_q && upd_flags_we && upd_dirty && !dirty_q[s2_q.qp];
  assign timer_unlink = s2_valid_q && upd_flags_we && !upd_dirty && dirty_q[s2_q.qp];

  logic s3_row_we_q;
  fb_row_t s3_row_q;
  logic s3_sack_q;
  fb_job_t s3_job_q;
  fb_take_t s3_take_q;
  logic s3_nack_q;
  logic s3_link_q;
  logic s3_unlink_q;
  timer_next_t s3_next_q;
  logic [QpW-1:0] s3_prev_q;
  logic [TsW-1:0] s3_deadline_q;
  logic [NumFbTotals-1:0] s3_count_q;
  logic [CfgRowW-1:0] s3_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q          <= s2_q;
      s3_row_we_q   <= upd_row_we;
      s3_row_q      <= upd_row;
      s3_sack_q     <= upd_sack;
      s3_job_q      <= upd_job;
      s3_take_q     <= upd_take;
      s3_nack_q     <= upd_nack;
      s3_link_q     <= timer_link;
      s3_unlink_q   <= timer_unlink;
      s3_next_q     <= s2_next_q;
      s3_prev_q     <= s2_prev_q;
      s3_deadline_q <= deadline_q;
      s3_count_q    <= upd_count;
      s3_rdata_q    <= CfgRowW'({s2_row.nacks, s2_row.sacks});
    end
  end

  // Jobs the queue may yet have to take: its own, those of operations in flight
  // and one per arrival taken but not issued. An arrival ahead of a snapshot
  // must issue before that snapshot's frame frees a job, so every other
  // decision and every newly taken arrival leaves room for those already taken.
  // A pending-block operation without a follow count issues without room and
  // only marks a change, and holds no job.
  logic [3:0] flight_jobs;
  logic [ArrMarkW-1:0] skid_count;
  logic s1_job;
  logic s2_job;

  assign skid_count = arr_in_q - arr_out_q;
  assign s1_job = s1_q.kind inside {FopArr, FopProbe, FopTimeout} ||
      (s1_q.kind == FopMore && s1_q.follow != '0);
  assign s2_job = s2_q.kind inside {FopArr, FopProbe, FopTimeout} ||
      (s2_q.kind == FopMore && s2_q.follow != '0);

  always_comb begin
    flight_jobs = 4'(s3_valid_q && s3_sack_q);
    if (s1_valid_q && s1_job) begin
      flight_jobs = flight_jobs + 4'd1;
    end
    if (s2_valid_q && s2_job) begin
      flight_jobs = flight_jobs + 4'd1;
    end
  end

  assign job_room = 32'(job_count) + 32'(flight_jobs) + 32'(skid_count) + 2 <= JobDepth;

  // an arrival once offered to the skid stays offered until taken
  assign arr_open = job_room || arr_offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_offered_q <= 1'b0;
    end else begin
      arr_offered_q <= arrival_valid_i && arr_open && !arr_skid_ready;
    end
  end

  // ---------------------------------------------------------------------
  // stage 3: writes and requests

  assign row_we = s3_valid_q && s3_row_we_q;
  assign row_waddr = s3_q.qp;
  assign row_wdata = s3_row_q;

  // timer list updates
  // A link behind a tail writes the tail's next word and the QP's previous
  // word, and an unlink from the middle points the QP's neighbours at each
  // other. At either end the head or tail registers move instead and no link
  // is written, since the outer link of an end is never read.
  logic at_head;
  logic at_tail;

  assign at_head = s3_q.qp == timer_head_q;
  assign at_tail = s3_q.qp == timer_tail_q;
  assign links_we = s3_valid_q && ((s3_link_q && timer_busy_q) ||
                                   (s3_unlink_q && !at_head && !at_tail));
  assign next_waddr = s3_link_q ? timer_tail_q : s3_prev_q;
  assign next_wdata = s3_link_q ? timer_next_t'{qp: s3_q.qp, due: s3_deadline_q} : s3_next_q;
  assign prev_waddr = s3_link_q ? s3_q.qp : s3_next_q.qp;
  assign prev_wdata = s3_link_q ? timer_tail_q : s3_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_busy_q <= 1'b0;
      timer_head_q <= '0;
      timer_head_due_q <= '0;
      timer_tail_q <= '0;
    end else if (s3_valid_q && s3_link_q) begin
      if (!timer_busy_q) begin
        timer_busy_q <= 1'b1;
        timer_head_q <= s3_q.qp;
        timer_head_due_q <= s3_deadline_q;
      end
      timer_tail_q <= s3_q.qp;
    end else if (s3_valid_q && s3_unlink_q) begin
      if (at_head && at_tail) begin
        timer_busy_q <= 1'b0;
      end else if (at_head) begin
        timer_head_q <= s3_next_q.qp;
        timer_head_due_q <= s3_next_q.due;
      end else if (at_tail) begin
        timer_tail_q <= s3_prev_q;
      end
    end
  end

  // The head is found due a cycle ahead from the registered time, which keeps
  // the time and the subtraction off the issue path. A cycle that unlinks the
  // head finds nothing due, because the head it examined is leaving. A
  // timeout therefore issues two cycles after its due time at the earliest.
  assign timer_wait   = time_q - timer_head_due_q;
  assign head_leaving = s3_valid_q && s3_unlink_q && at_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_expired_q <= 1'b0;
    end else begin
      timer_expired_q <= timer_busy_q && !timer_wait[TsW-1] && !head_leaving;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= row_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_we) begin
      wb_qp_q  <= row_waddr;
      wb_row_q <= row_wdata;
    end
  end

  // NACK and endpoint reply
  logic pipe_push;
  ctrl_req_t pipe_ctrl;
  neth_t neth;
  eeth_t eeth;

  always_comb begin
    neth = '0;
    neth.psn = s3_q.arr.psn;
    neth.reason = s3_q.arr.reason;
    neth.attempt = s3_q.arr.attempt;
    neth.ev = s3_q.arr.ev;
    eeth = '0;
    eeth.op = hdr_erth.op;
    eeth.seq = hdr_erth.seq;
    eeth.ev = hdr_erth.ev;
    eeth.port_mask = 8'(plane_up_i & glb_i.plane_enable);
    eeth.ts = hdr_erth.ts;
    eeth.service_time = time_q - hdr_q.arrival_ts;
    pipe_ctrl = '0;
    if (s3_q.kind == FopEpReply) begin
      pipe_ctrl.kind = CtrlEpReply;
      pipe_ctrl.plane = hdr_q.plane;
      pipe_ctrl.ev = hdr_q.ev;
      pipe_ctrl.psn = hdr_q.psn;
      pipe_ctrl.swap = 1'b1;
      pipe_ctrl.dst_mac = hdr_q.src_mac;
      pipe_ctrl.dst_gid = hdr_q.src_gid;
      pipe_ctrl.dst_qpn = EndpointQpn;
      pipe_ctrl.ext = {eeth, {(ExtHdrW - EethBytes * 8) {1'b0}}};
    end else begin
      pipe_ctrl.kind = CtrlNack;
      pipe_ctrl.qp   = s3_q.qp;
      pipe_ctrl.psn  = s3_q.arr.psn;
      pipe_ctrl.ext  = {neth, {(ExtHdrW - NethBytes * 8) {1'b0}}};
    end
  end

  assign pipe_push = s3_valid_q && (s3_nack_q || s3_q.kind == FopEpReply);
  assign cfg_done = s3_valid_q && s3_q.kind == FopCfg;
  assign hdr_done = s3_valid_q && (s3_q.kind == FopProbe || s3_q.kind == FopEpReply ||
                                   s3_q.kind == FopDrop);

  lug_feedback_out #(
      .JobDepth (JobDepth),
      .CtrlDepth(CtrlDepth)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .now_i           (time_q),
      .up_i            (plane_up_i & glb_i.plane_enable),
      .egress_high_i   (egress_high_i),
      .pipe_push_i     (pipe_push),
      .pipe_choose_i   (s3_q.kind != FopEpReply),
      .pipe_ctrl_i     (pipe_ctrl),
      .job_push_i      (s3_valid_q && s3_sack_q),
      .job_i           (s3_job_q),
      .job_count_o     (job_count),
      .snap_mark_i     (arr_in_next),
      .frame_valid_o   (frame_valid),
      .frame_mark_o    (frame_mark),
      .frame_qp_o      (frame_qp),
      .frame_more_o    (frame_more),
      .frame_push_i    (s3_valid_q && s3_q.kind == FopFrame),
      .frame_take_i    (s3_take_q),
      .snap_req_valid_o(snap_req_valid_o),
      .snap_req_ready_i(snap_req_ready_i),
      .snap_req_qp_o   (snap_req_qp_o),
      .snap_req_probe_o(snap_req_probe_o),
      .snap_valid_i    (snap_valid_i),
      .snap_i          (snap_i),
      .more_valid_o    (more_valid),
      .more_pop_i      (more_pop),
      .more_qp_o       (more_qp),
      .more_follow_o   (more_follow),
      .more_full_o     (more_full),
      .ctrl_count_o    (ctrl_count),
      .ctrl_valid_o    (ctrl_valid_o),
      .ctrl_ready_i    (ctrl_ready_i),
      .ctrl_o          (ctrl_o)
  );

  // configuration answers and unit totals
  logic [NumFbTotals-1:0][31:0] totals_q;
  logic [NumFbTotals-1:0] count;

  always_comb begin
    count = s3_valid_q ? s3_count_q : '0;
    count[FbTotPlaced] = count[FbTotPlaced] || fast_placed;
    count[FbTotEpReply] = s3_valid_q && s3_q.kind == FopEpReply;
    count[FbTotDrop] = s3_valid_q && s3_q.kind == FopDrop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      totals_q <= '0;
      cfg_rsp_valid_o <= 1'b0;
    end else begin
      cfg_rsp_valid_o <= cfg_done;
      if (cfg_done && cfg_totals && cfg_q.write) begin
        totals_q <= cfg_q.wdata[NumFbTotals*32-1:0];
      end else begin
        for (int unsigned i = 0; i < NumFbTotals; i++) begin
          if (count[i] && totals_q[i] != '1) begin
            totals_q[i] <= totals_q[i] + 32'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_done) begin
      cfg_rsp_o.err   <= !cfg_ok;
      cfg_rsp_o.rdata <= '0;
      if (!cfg_q.write && cfg_stats) begin
        cfg_rsp_o.rdata <= s3_rdata_q;
      end else if (!cfg_q.write && cfg_totals) begin
        cfg_rsp_o.rdata <= CfgRowW'(totals_q);
      end
    end
  end

  `LUG_ASSERT(time_one_behind, time_q == $past(now_i))
  `LUG_ASSERT(issue_in_even_cycle, !issue || even_q)
  `LUG_ASSERT(write_in_odd_cycle, !row_we || !even_q)
  `LUG_ASSERT(timer_write_in_odd_cycle, !links_we || !even_q)
  `LUG_ASSERT(timer_unlink_read, !timer_unlink || s2_q.rows)
  `LUG_ASSERT(timeout_finds_head, !(s2_valid_q && s2_q.kind == FopTimeout && dirty_q[s2_q.qp]) ||
                                  (timer_busy_q && timer_head_q == s2_q.qp && !timer_wait[TsW-1]))
  `LUG_ASSERT(job_bound,
              32'(job_count) + 32'(flight_jobs) + 32'(skid_count) <= JobDepth)
  `LUG_ASSERT(more_change_no_job,
              !(s3_valid_q && s3_sack_q && s3_q.kind == FopMore && s3_q.follow == '0))
  `LUG_ASSERT(cfg_done_when_issued, !cfg_done || (cfg_full_q && cfg_issued_q))
  `LUG_ASSERT(hdr_done_when_issued, !hdr_done || (hdr_full_q && hdr_issued_q))
  `LUG_ASSERT_KNOWN(outputs_known, {ctrl_valid_o, snap_req_valid_o, cfg_rsp_valid_o})
  `LUG_ASSERT_HANDSHAKE(ctrl_hold, ctrl_valid_o, ctrl_ready_i, ctrl_o)

  // A count of dirty QPs and a copy of the links are kept for the checks only.
`ifndef SYNTHESIS
  int unsigned dirty_count_q;
  logic [QpW-1:0] check_next[NumQp];
  logic [QpW-1:0] check_prev[NumQp];
  logic [NumQp-1:0] listed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_count_q <= 0;
      listed_q <= '0;
    end else begin
      dirty_count_q <= dirty_count_q + 32'(timer_link) - 32'(timer_unlink);
      if (s3_valid_q && (s3_link_q || s3_unlink_q)) begin
        listed_q[s3_q.qp] <= s3_link_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (links_we) begin
      check_next[next_waddr] <= next_wdata.qp;
      check_prev[prev_waddr] <= prev_wdata;
    end
  end

  `LUG_ASSERT(timer_busy_when_dirty,
              (s3_valid_q && (s3_link_q || s3_unlink_q)) || timer_busy_q == (dirty_count_q != 0))
  `LUG_ASSERT(dirty_count_in_range, 32'(dirty_count_q) <= NumQp)
  `LUG_ASSERT(link_of_unlisted, !(s3_valid_q && s3_link_q) || !listed_q[s3_q.qp])
  `LUG_ASSERT(unlink_of_listed, !(s3_valid_q && s3_unlink_q) || listed_q[s3_q.qp])
  `LUG_ASSERT(unlink_next_read,
              !(s3_valid_q && s3_unlink_q && !at_tail) || s3_next_q.qp == check_next[s3_q.qp])
  `LUG_ASSERT(unlink_prev_read,
              !(s3_valid_q && s3_unlink_q && !at_head) || s3_prev_q == check_prev[s3_q.qp])
  `LUG_ASSERT(unlink_neighbours,
              !(s3_valid_q && s3_unlink_q) ||
              ((at_head || check_next[s3_prev_q] == s3_q.qp) &&
               (at_tail || check_prev[s3_next_q.qp] == s3_q.qp)))
`endif

endmodule
