`include "lug_assert.svh"

module lug_path
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic     [TsW-1:0] now_i,
    // tick length and plane enables only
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

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    output logic    fetch_cmd_valid_o,
    input  logic    fetch_cmd_ready_i,
    output tx_cmd_t fetch_cmd_o,
    output logic    trk_cmd_valid_o,
    input  logic    trk_cmd_ready_i,
    output tx_cmd_t trk_cmd_o,
    output logic    cc_cmd_valid_o,
    input  logic    cc_cmd_ready_i,
    output tx_cmd_t cc_cmd_o,

    output logic      gate_valid_o,
    input  logic      gate_ready_i,
    output gate_evt_t gate_o,

    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_req_t ctrl_o,

    input  logic      trk_evt_valid_i,
    output logic      trk_evt_ready_o,
    input  path_evt_t trk_evt_i,
    input  logic      cc_evt_valid_i,
    output logic      cc_evt_ready_o,
    input  path_evt_t cc_evt_i,

    input  logic    hdr_valid_i,
    output logic    hdr_ready_o,
    input  rx_hdr_t hdr_i,

    output logic evt_valid_o,
    input  logic evt_ready_i,
    output evt_t evt_o
);

  localparam int unsigned InFlight = 3;

  // stage 0
  logic [TsW-1:0] now_q;
  logic [TickW-1:0] tick;
  logic [NumPlanes-1:0] local_up;
  logic [NumPlanes-1:0] egress_high;
  cfg_req_t cfg_q;
  rx_hdr_t hdr_q;
  // port mask and sequence only
  /* verilator lint_off UNUSEDSIGNAL */
  erth_t hdr_erth;
  /* verilator lint_on UNUSEDSIGNAL */
  logic probe_pop;
  logic ps_take;
  logic walk_pop;
  logic hold_valid;
  logic hold_pop;
  tx_cmd_t hold_cmd;
  logic s1_valid;
  path_op_t s1_op;
  logic [PeerSetW-1:0] s1_set;
  path_meta_t meta_rdata;
  path_row_t row_rdata;
  plane_counts_t stats_rdata;
  peer_set_t hash_rdata;

  // stages 1 and 2
  logic s2_valid;
  logic [QpW-1:0] s2_qp;
  logic s3_valid;
  path_operands_t s3;
  logic [15:0] seq_rdata;
  logic [PeerWays-1:0][PeerW-1:0] check_peer;
  logic [PeerWays-1:0] check_live;

  // stage 3
  logic cfg_rows;
  logic [QpW-1:0] cfg_qp;
  logic [PathW-1:0] cfg_path;
  logic cfg_profile_read;
  logic [PathProfW-1:0] cfg_profile;
  logic cfg_hash_read;
  logic cfg_peer_read;
  logic [PeerW-1:0] cfg_peer;
  logic [PeerSetW-1:0] cfg_gid_set;
  logic known;
  logic set_init;
  logic [NumPathProfiles-1:0] profile_init;
  prof_set_t [NumPathProfiles-1:0] prof_set;
  logic [TickW-1:0] ps_interval;
  logic row_we;
  path_row_t row_wdata;
  logic meta_we;
  path_meta_t meta_wdata;
  logic stats_we;
  plane_counts_t stats_wdata;
  logic hash_we;
  peer_set_t hash_wdata;
  logic profile_we;
  plane_masks_t profile_wdata;
  logic seq_we;
  logic probe_valid;
  logic [QpW-1:0] probe_qp;
  logic walk_valid;
  logic [QpW-1:0] walk_qp;
  path_results_t results;
  logic [EvW-1:0] ev_rdata;

  // stage 4
  logic cmd_room;
  logic gate_room;
  logic ctrl_room;
  logic cfg_done;
  logic hdr_done;
  logic evt_drop;

  // peers and port status
  logic [NumPlanes-1:0] local_mask;
  logic [15:0] local_seq;
  logic local_rise;
  logic plane_evt_valid;
  logic plane_evt_ready;
  evt_t plane_evt;
  logic [NumPlanes-1:0] sel_peer_mask;
  logic [PeerSetW-1:0] loc_set;
  logic [PeerW-1:0] info_peer;
  logic info_valid;
  logic [PeerWayW-1:0] info_way;
  logic [NumPlanes-1:0] info_mask;
  logic info_seq_valid;
  logic info_pending;
  logic apply;
  logic reply;
  logic insert;
  logic remove;
  logic ps_valid;
  logic [PeerW-1:0] ps_peer;
  logic [PlaneIdxW-1:0] ps_plane;
  logic ps_send;

  assign hdr_erth = erth_t'(hdr_q.ext[ExtHdrW-1-:ErthBytes*8]);

  // the time is registered at the port, so frames carry it one cycle old and
  // the service time subtraction starts at a register of this unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_i;
    end
  end

  // stage 0: issue and row reads
  lug_path_front u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .glb_i          (glb_i),
      .plane_up_i     (plane_up_i),
      .egress_high_i  (egress_high_i),
      .cfg_req_valid_i(cfg_req_valid_i),
      .cfg_req_ready_o(cfg_req_ready_o),
      .cfg_req_i      (cfg_req_i),
      .qp_evt_valid_i (qp_evt_valid_i),
      .qp_evt_ready_o (qp_evt_ready_o),
      .qp_evt_i       (qp_evt_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .trk_evt_valid_i(trk_evt_valid_i),
      .trk_evt_ready_o(trk_evt_ready_o),
      .trk_evt_i      (trk_evt_i),
      .cc_evt_valid_i (cc_evt_valid_i),
      .cc_evt_ready_o (cc_evt_ready_o),
      .cc_evt_i       (cc_evt_i),
      .hdr_valid_i    (hdr_valid_i),
      .hdr_ready_o    (hdr_ready_o),
      .hdr_i          (hdr_i),
      .cmd_room_i     (cmd_room),
      .gate_room_i    (gate_room),
      .ctrl_room_i    (ctrl_room),
      .cfg_rows_i     (cfg_rows),
      .cfg_qp_i       (cfg_qp),
      .cfg_path_i     (cfg_path),
      .cfg_hash_read_i(cfg_hash_read),
      .cfg_gid_set_i  (cfg_gid_set),
      .loc_set_i      (loc_set),
      .probe_valid_i  (probe_valid),
      .probe_qp_i     (probe_qp),
      .ps_valid_i     (ps_valid),
      .ps_peer_i      (ps_peer),
      .ps_plane_i     (ps_plane),
      .ps_send_i      (ps_send),
      .walk_valid_i   (walk_valid),
      .walk_qp_i      (walk_qp),
      .probe_pop_o    (probe_pop),
      .ps_take_o      (ps_take),
      .walk_pop_o     (walk_pop),
      .cfg_done_i     (cfg_done),
      .hdr_done_i     (hdr_done),
      .cfg_o          (cfg_q),
      .hdr_o          (hdr_q),
      .tick_o         (tick),
      .local_up_o     (local_up),
      .egress_high_o  (egress_high),
      .hold_pop_i     (hold_pop),
      .hold_valid_o   (hold_valid),
      .hold_cmd_o     (hold_cmd),
      .wb_qp_i        (s3.op.qp),
      .wb_set_i       (s3.peer_set),
      .row_we_i       (row_we),
      .row_wdata_i    (row_wdata),
      .meta_we_i      (meta_we),
      .meta_wdata_i   (meta_wdata),
      .stats_we_i     (stats_we),
      .stats_wdata_i  (stats_wdata),
      .hash_we_i      (hash_we),
      .hash_wdata_i   (hash_wdata),
      .s1_valid_o     (s1_valid),
      .s1_o           (s1_op),
      .s1_set_o       (s1_set),
      .meta_rdata_o   (meta_rdata),
      .row_rdata_o    (row_rdata),
      .stats_rdata_o  (stats_rdata),
      .hash_rdata_o   (hash_rdata)
  );

  // stages 1 and 2: profile, GID lookups, forwarding and candidates
  lug_path_mid u_mid (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s1_valid_i        (s1_valid),
      .s1_i              (s1_op),
      .s1_set_i          (s1_set),
      .meta_rdata_i      (meta_rdata),
      .row_rdata_i       (row_rdata),
      .stats_rdata_i     (stats_rdata),
      .hash_rdata_i      (hash_rdata),
      .set_init_i        (set_init),
      .known_i           (known),
      .profile_init_i    (profile_init),
      .prof_set_i        (prof_set),
      .local_mask_i      (local_mask),
      .peer_mask_i       (sel_peer_mask),
      .egress_high_i     (egress_high),
      .src_gid_i         (hdr_q.src_gid),
      .check_live_i      (check_live),
      .check_peer_o      (check_peer),
      .cfg_table_i       (cfg_q.table_id),
      .cfg_profile_read_i(cfg_profile_read),
      .cfg_profile_i     (cfg_profile),
      .cfg_peer_read_i   (cfg_peer_read),
      .cfg_peer_i        (cfg_peer),
      .profile_we_i      (profile_we),
      .profile_wdata_i   (profile_wdata),
      .row_we_i          (row_we),
      .meta_we_i         (meta_we),
      .stats_we_i        (stats_we),
      .row_wdata_i       (row_wdata),
      .meta_wdata_i      (meta_wdata),
      .stats_wdata_i     (stats_wdata),
      .seq_we_i          (seq_we),
      .seq_wdata_i       (hdr_erth.seq),
      .seq_rdata_o       (seq_rdata),
      .s2_valid_o        (s2_valid),
      .s2_qp_o           (s2_qp),
      .s3_valid_o        (s3_valid),
      .s3_o              (s3)
  );

  // stage 3: decisions and writes
  lug_path_decide #(
      .InFlight(InFlight)
  ) u_decide (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tick_i            (tick),
      .s1_valid_i        (s1_valid),
      .s1_qp_i           (s1_op.qp),
      .s1_set_i          (s1_set),
      .s2_valid_i        (s2_valid),
      .s2_qp_i           (s2_qp),
      .s3_valid_i        (s3_valid),
      .s3_i              (s3),
      .cfg_i             (cfg_q),
      .hdr_i             (hdr_q),
      .local_mask_i      (local_mask),
      .local_seq_i       (local_seq),
      .local_rise_i      (local_rise),
      .info_valid_i      (info_valid),
      .info_way_i        (info_way),
      .info_mask_i       (info_mask),
      .info_seq_valid_i  (info_seq_valid),
      .info_pending_i    (info_pending),
      .seq_rdata_i       (seq_rdata),
      .info_peer_o       (info_peer),
      .apply_o           (apply),
      .reply_o           (reply),
      .insert_o          (insert),
      .remove_o          (remove),
      .cfg_rows_o        (cfg_rows),
      .cfg_qp_o          (cfg_qp),
      .cfg_path_o        (cfg_path),
      .cfg_profile_read_o(cfg_profile_read),
      .cfg_profile_o     (cfg_profile),
      .cfg_hash_read_o   (cfg_hash_read),
      .cfg_peer_read_o   (cfg_peer_read),
      .cfg_peer_o        (cfg_peer),
      .cfg_gid_set_o     (cfg_gid_set),
      .known_o           (known),
      .set_init_o        (set_init),
      .profile_init_o    (profile_init),
      .prof_set_o        (prof_set),
      .ps_interval_o     (ps_interval),
      .row_we_o          (row_we),
      .row_wdata_o       (row_wdata),
      .meta_we_o         (meta_we),
      .meta_wdata_o      (meta_wdata),
      .stats_we_o        (stats_we),
      .stats_wdata_o     (stats_wdata),
      .hash_we_o         (hash_we),
      .hash_wdata_o      (hash_wdata),
      .profile_we_o      (profile_we),
      .profile_wdata_o   (profile_wdata),
      .seq_we_o          (seq_we),
      .probe_pop_i       (probe_pop),
      .probe_valid_o     (probe_valid),
      .probe_qp_o        (probe_qp),
      .walk_pop_i        (walk_pop),
      .walk_valid_o      (walk_valid),
      .walk_qp_o         (walk_qp),
      .evt_drop_i        (evt_drop),
      .results_o         (results),
      .ev_rdata_o        (ev_rdata)
  );

  // peers
  lug_path_peer u_peer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .local_up_i       (local_up),
      .tick_count_i     (tick),
      .ps_interval_i    (ps_interval),
      .local_mask_o     (local_mask),
      .local_seq_o      (local_seq),
      .local_rise_o     (local_rise),
      .plane_evt_valid_o(plane_evt_valid),
      .plane_evt_ready_i(plane_evt_ready),
      .plane_evt_o      (plane_evt),
      .mask_peer_i      (meta_rdata.peer),
      .mask_o           (sel_peer_mask),
      .loc_peer_i       (cfg_peer),
      .loc_set_o        (loc_set),
      .info_peer_i      (info_peer),
      .info_valid_o     (info_valid),
      .info_way_o       (info_way),
      .info_mask_o      (info_mask),
      .info_seq_valid_o (info_seq_valid),
      .info_pending_o   (info_pending),
      .check_set_i      (s1_set),
      .check_peer_i     (check_peer),
      .check_live_o     (check_live),
      .apply_valid_i    (apply),
      .apply_peer_i     (s3.hit_peer),
      .apply_mask_i     (hdr_erth.port_mask[NumPlanes-1:0]),
      .reply_valid_i    (reply),
      .reply_peer_i     (s3.op.peer),
      .reply_seq_i      (hdr_erth.seq),
      .insert_valid_i   (insert),
      .insert_peer_i    (cfg_peer),
      .insert_set_i     (s3.peer_set),
      .insert_way_i     (s3.free_way),
      .remove_valid_i   (remove),
      .remove_peer_i    (cfg_peer),
      .ps_take_i        (ps_take),
      .ps_valid_o       (ps_valid),
      .ps_peer_o        (ps_peer),
      .ps_plane_o       (ps_plane),
      .ps_send_o        (ps_send)
  );

  // stage 4: outputs
  lug_path_tail #(
      .InFlight(InFlight)
  ) u_tail (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now_q),
      .s3_valid_i       (s3_valid),
      .results_i        (results),
      .ev_rdata_i       (ev_rdata),
      .hold_valid_i     (hold_valid),
      .hold_cmd_i       (hold_cmd),
      .hold_pop_o       (hold_pop),
      .hdr_i            (hdr_q),
      .local_mask_i     (local_mask),
      .local_seq_i      (local_seq),
      .cfg_done_o       (cfg_done),
      .hdr_done_o       (hdr_done),
      .cmd_room_o       (cmd_room),
      .gate_room_o      (gate_room),
      .ctrl_room_o      (ctrl_room),
      .plane_evt_valid_i(plane_evt_valid),
      .plane_evt_ready_o(plane_evt_ready),
      .plane_evt_i      (plane_evt),
      .evt_drop_o       (evt_drop),
      .fetch_cmd_valid_o(fetch_cmd_valid_o),
      .fetch_cmd_ready_i(fetch_cmd_ready_i),
      .fetch_cmd_o      (fetch_cmd_o),
      .trk_cmd_valid_o  (trk_cmd_valid_o),
      .trk_cmd_ready_i  (trk_cmd_ready_i),
      .trk_cmd_o        (trk_cmd_o),
      .cc_cmd_valid_o   (cc_cmd_valid_o),
      .cc_cmd_ready_i   (cc_cmd_ready_i),
      .cc_cmd_o         (cc_cmd_o),
      .gate_valid_o     (gate_valid_o),
      .gate_ready_i     (gate_ready_i),
      .gate_o           (gate_o),
      .ctrl_valid_o     (ctrl_valid_o),
      .ctrl_ready_i     (ctrl_ready_i),
      .ctrl_o           (ctrl_o),
      .evt_valid_o      (evt_valid_o),
      .evt_ready_i      (evt_ready_i),
      .evt_o            (evt_o),
      .cfg_rsp_valid_o  (cfg_rsp_valid_o),
      .cfg_rsp_o        (cfg_rsp_o)
  );

  `LUG_ASSERT_KNOWN(outputs_known, {fetch_cmd_valid_o, trk_cmd_valid_o, cc_cmd_valid_o,
                                    gate_valid_o, ctrl_valid_o, evt_valid_o, cfg_rsp_valid_o})
  `LUG_ASSERT(cfg_answered_once, !(cfg_rsp_valid_o && $past(cfg_rsp_valid_o)))

endmodule
