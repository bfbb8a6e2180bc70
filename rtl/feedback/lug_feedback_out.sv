`include "lug_assert.svh"

module lug_feedback_out
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_feedback_pkg::*;
#(
    parameter  int unsigned JobDepth   = 8,
    parameter  int unsigned CtrlDepth  = 8,
    localparam int unsigned JobCountW  = $clog2(JobDepth + 1),
    localparam int unsigned CtrlCountW = $clog2(CtrlDepth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [      TsW-1:0] now_i,
    input logic [NumPlanes-1:0] up_i,
    input logic [NumPlanes-1:0] egress_high_i,

    // requests from the pipeline; NACKs take the return plane here
    input logic      pipe_push_i,
    input logic      pipe_choose_i,
    input ctrl_req_t pipe_ctrl_i,

    input  logic                    job_push_i,
    input  fb_job_t                 job_i,
    output logic    [JobCountW-1:0] job_count_o,

    // the oldest snapshot and its place among the arrivals; the pipeline
    // builds its frame from the row
    input  logic [ArrMarkW-1:0] snap_mark_i,
    output logic                frame_valid_o,
    output logic [ArrMarkW-1:0] frame_mark_o,
    output logic [     QpW-1:0] frame_qp_o,
    output logic                frame_more_o,
    input  logic                frame_push_i,
    input  fb_take_t            frame_take_i,

    output logic                snap_req_valid_o,
    input  logic                snap_req_ready_i,
    output logic      [QpW-1:0] snap_req_qp_o,
    output logic                snap_req_probe_o,
    input  logic                snap_valid_i,
    input  snapshot_t           snap_i,

    // QPs whose snapshot left blocks pending
    output logic               more_valid_o,
    input  logic               more_pop_i,
    output logic [    QpW-1:0] more_qp_o,
    output logic [FollowW-1:0] more_follow_o,
    output logic               more_full_o,

    output logic      [CtrlCountW-1:0] ctrl_count_o,
    output logic                       ctrl_valid_o,
    input  logic                       ctrl_ready_i,
    output ctrl_req_t                  ctrl_o
);

  // SACK jobs and snapshots, matched in order
  logic job_valid;
  logic job_pop;
  // the probe bit travels with the snapshot request
  /* verilator lint_off UNUSEDSIGNAL */
  fb_job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_push_ready;
  logic req_push_ready;
  logic snap_head_valid;
  logic snap_push_ready;
  snapshot_t snap;
  logic [ArrMarkW-1:0] snap_mark;

  lug_fifo #(
      .Depth(JobDepth),
      .Width($bits(fb_job_t))
  ) u_job (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(job_push_i),
      .push_ready_o(job_push_ready),
      .push_data_i (job_i),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job),
      .count_o     (job_count_o)
  );

  lug_fifo #(
      .Depth(JobDepth),
      .Width(QpW + 1)
  ) u_snap_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(job_push_i),
      .push_ready_o(req_push_ready),
      .push_data_i ({job_i.qp, job_i.probe}),
      .pop_valid_o (snap_req_valid_o),
      .pop_ready_i (snap_req_ready_i),
      .pop_data_o  ({snap_req_qp_o, snap_req_probe_o}),
      /* verilator lint_off PINCONNECTEMPTY */  /* bounded by the job queue */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // a snapshot has no ready: one slot per job already waits for it
  lug_fifo #(
      .Depth(JobDepth),
      .Width(ArrMarkW + $bits(snapshot_t))
  ) u_snap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(snap_valid_i),
      .push_ready_o(snap_push_ready),
      .push_data_i ({snap_mark_i, snap_i}),
      .pop_valid_o (snap_head_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  ({snap_mark, snap}),
      /* verilator lint_off PINCONNECTEMPTY */  /* bounded by the job queue */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // return plane: planes with room first, then any plane that is up
  logic [PlaneIdxW-1:0] plane_ptr_q;
  logic [NumPlanes-1:0] plane_cand;
  logic [NumPlanes-1:0] plane_above;
  logic above_found;
  logic [$clog2(NumPlanes)-1:0] above_idx;
  logic [$clog2(NumPlanes)-1:0] any_idx;
  logic [PlaneIdxW-1:0] plane;
  logic [EvW-1:0] ev_q;

  always_comb begin
    plane_cand = up_i & ~egress_high_i;
    if (plane_cand == '0) begin
      plane_cand = up_i;
    end
    if (plane_cand == '0) begin
      plane_cand = '1;
    end
    for (int unsigned k = 0; k < NumPlanes; k++) begin
      plane_above[k] = plane_cand[k] && PlaneIdxW'(k) >= plane_ptr_q;
    end
  end

  lug_lowest_set #(
      .Width(NumPlanes)
  ) u_above (
      .in_i   (plane_above),
      .found_o(above_found),
      .idx_o  (above_idx)
  );

  lug_lowest_set #(
      .Width(NumPlanes)
  ) u_any (
      .in_i   (plane_cand),
      /* verilator lint_off PINCONNECTEMPTY */  /* the candidates are never empty */
      .found_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .idx_o  (any_idx)
  );

  assign plane = PlaneIdxW'(above_found ? above_idx : any_idx);

  // SACK frame from a job and its snapshot
  logic sack_push;
  ctrl_req_t sack;
  seth_t seth;
  cc_state_t cc;

  logic more_push_ready;

  assign frame_valid_o = snap_head_valid;
  assign frame_mark_o = snap_mark;
  assign frame_qp_o = snap.qp;
  assign frame_more_o = snap.more;
  assign sack_push = frame_push_i;
  assign job_pop = sack_push;

  lug_fifo #(
      .Depth(JobDepth),
      .Width(QpW + FollowW)
  ) u_more (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(sack_push && snap.more),
      .push_ready_o(more_push_ready),
      .push_data_i ({job.qp, job.follow}),
      .pop_valid_o (more_valid_o),
      .pop_ready_i (more_pop_i),
      .pop_data_o  ({more_qp_o, more_follow_o}),
      /* verilator lint_off PINCONNECTEMPTY */  /* the push waits for room */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign more_full_o = !more_push_ready;

  always_comb begin
    seth = '0;
    seth.cum_ack = snap.cum_ack;
    seth.mpr_blocks = snap.mpr_blocks;
    seth.placed_psn = snap.placed_psn;
    seth.bitmap_base = snap.bitmap_base;
    seth.bitmap = snap.bitmap;
    seth.imm_limit = snap.imm_limit;
    seth.sack_seq = job.sack_seq;
    cc = '0;
    cc.ecn_count = frame_take_i.ecn_count;
    cc.pkt_count = frame_take_i.pkt_count;
    cc.rx_bytes = frame_take_i.rx_bytes;
    cc.ev = frame_take_i.ev;
    cc.ev_marked = frame_take_i.marked;
    cc.path = frame_take_i.path;
    cc.bp_level = snap.bp_level;
    cc.ts = frame_take_i.tx_ts;
    cc.service_time = frame_take_i.seen ? now_i - frame_take_i.arrival_ts : '0;
    sack = '0;
    sack.kind = CtrlSack;
    sack.qp = job.qp;
    sack.psn = snap.cum_ack;
    sack.ext = {seth, cc};
  end

  // control requests
  logic ctrl_push;
  logic ctrl_push_ready;
  logic choose;
  ctrl_req_t ctrl_push_data;

  assign ctrl_push = pipe_push_i || sack_push;
  assign choose = sack_push || pipe_choose_i;

  always_comb begin
    ctrl_push_data = pipe_push_i ? pipe_ctrl_i : sack;
    if (choose) begin
      ctrl_push_data.plane = plane;
      ctrl_push_data.ev = ev_q;
    end
  end

  // wide entries go to the RAM wrapper to keep flop arrays under 4,096 bits
  lug_fifo_ram #(
      .Depth(CtrlDepth),
      .Width($bits(ctrl_req_t))
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(ctrl_push),
      .push_ready_o(ctrl_push_ready),
      .push_data_i (ctrl_push_data),
      .pop_valid_o (ctrl_valid_o),
      .pop_ready_i (ctrl_ready_i),
      .pop_data_o  (ctrl_o),
      .count_o     (ctrl_count_o)
  );

  // every SACK and NACK takes the next entropy value and the next plane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_ptr_q <= '0;
      ev_q        <= '0;
    end else if (ctrl_push && choose) begin
      plane_ptr_q <= (32'(plane) + 1 >= NumPlanes) ? '0 : plane + 1'b1;
      ev_q        <= ev_q + 1'b1;
    end
  end

  `LUG_ASSERT(job_room, !job_push_i || (job_push_ready && req_push_ready))
  `LUG_ASSERT(snap_room, !snap_valid_i || snap_push_ready)
  `LUG_ASSERT(ctrl_room, !ctrl_push || ctrl_push_ready)
  `LUG_ASSERT(snap_matches_job, !job_pop || snap.qp == job.qp)
  `LUG_ASSERT(frame_has_snapshot, !frame_push_i || (job_valid && snap_head_valid))
  `LUG_ASSERT(one_push, !(frame_push_i && pipe_push_i))
  `LUG_ASSERT(snap_only_when_asked, !snap_head_valid || job_valid)
  `LUG_ASSERT_HANDSHAKE(snap_req_hold, snap_req_valid_o, snap_req_ready_i,
                        {snap_req_qp_o, snap_req_probe_o})
  `LUG_ASSERT_HANDSHAKE(ctrl_hold, ctrl_valid_o, ctrl_ready_i, ctrl_o)
  `LUG_ASSERT(more_room, !(sack_push && snap.more) || more_push_ready)

endmodule
