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

  localparam int unsigned CmdDepth = 6;
  localparam int unsigned SideDepth = 6;
  localparam int unsigned InFlight = 3;
  localparam int unsigned HoldDepth = 4;
  localparam int unsigned ListCountW = $clog2(NumQp + 1);
  localparam int unsigned WalkW = $clog2(NumQp + InFlight + 1);

  // ---------------------------------------------------------------------
  // declarations shared by the stages

  // settings and per-QP flags; a profile row or GID set reads as empty until
  // its first write, because RAM contents are not reset
  prof_set_t [NumPathProfiles-1:0] prof_set_q;
  logic [NumPathProfiles-1:0] profile_init_q;
  logic [PeerSets-1:0] set_init_q;
  logic [TickW-1:0] probe_interval_q;
  logic [TickW-1:0] ps_interval_q;
  logic [NumQp-1:0] live_q;
  logic [NumQp-1:0] known_q;
  logic [NumQp-1:0] gate_listed_q;
  logic [NumQp-1:0] probe_listed_q;
  logic [15:0] tick_div_q;
  logic [TickW-1:0] tick_q;

  // issue
  logic even;
  logic issue;
  path_op_t op;
  tx_cmd_t cmd;
  cfg_req_t cfg_q;
  rx_hdr_t hdr_q;
  // port mask and sequence only
  /* verilator lint_off UNUSEDSIGNAL */
  erth_t hdr_erth;
  /* verilator lint_on UNUSEDSIGNAL */
  logic probe_pop;
  logic ps_take;
  logic walk_pop;
  logic cfg_done;
  logic hdr_done;

  // configuration decode
  logic cfg_rows;
  logic [QpW-1:0] cfg_qp;
  logic [PathW-1:0] cfg_path;
  logic cfg_profile_read;
  logic [PathProfW-1:0] cfg_profile;
  logic cfg_hash_read;
  logic cfg_peer_read;
  logic [PeerW-1:0] cfg_peer;
  logic [PeerSetW-1:0] cfg_gid_set;

  // stages
  logic s1_valid_q;
  path_op_t s1_q;
  logic s2_valid;
  logic [QpW-1:0] s2_qp;
  logic s3_valid;
  path_op_t s3_op;
  path_row_t s3_row;
  path_meta_t s3_meta;
  plane_counts_t s3_stats;
  plane_counts_t s3_stats_inc;
  plane_masks_t s3_masks;
  logic [PathsPerProfile-1:0] s3_valid_mask;
  logic [PathsPerProfile-1:0] s3_usable_mask;
  logic [PathsPerProfile-1:0] s3_selectable;
  logic [PathsPerProfile-1:0] s3_pick_mask;
  logic s3_recover;
  prof_set_t s3_prof_set;
  peer_set_t s3_set_rdata;
  logic [PeerSetW-1:0] s3_set;
  logic s3_hit;
  logic [PeerW-1:0] s3_hit_peer;
  logic s3_free_found;
  logic [PeerWayW-1:0] s3_free_way;
  logic s4_valid_q;
  path_op_t s4_q;

  // lists
  logic closed_push;
  logic closed_head_valid;
  logic [QpW-1:0] closed_head;
  logic [ListCountW-1:0] closed_count;
  logic closed_push_ready;
  logic probe_push;
  logic probe_head_valid;
  logic [QpW+TickW-1:0] probe_head;
  logic probe_push_ready;
  logic [TickW-1:0] probe_wait;
  logic probe_due;
  logic [WalkW-1:0] walk_left_q;
  logic walk_trigger;

  // output queues
  logic [$clog2(CmdDepth+1)-1:0] out_cmd_count;
  logic [$clog2(SideDepth+1)-1:0] out_gate_count;
  logic [$clog2(SideDepth+1)-1:0] out_ctrl_count;
  logic cmd_room;
  logic gate_room;
  logic ctrl_room;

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
  logic [PeerWays-1:0][PeerW-1:0] check_peer;
  logic [PeerWays-1:0] check_live;
  logic ps_valid;
  logic [PeerW-1:0] ps_peer;
  logic [PlaneIdxW-1:0] ps_plane;
  logic ps_send;

  // RAM ports
  logic rows_read;
  logic meta_we;
  logic row_we;
  logic stats_we;
  path_meta_t meta_wdata;
  path_row_t row_wdata;
  plane_counts_t stats_wdata;
  path_meta_t meta_rdata;
  path_row_t row_rdata;
  plane_counts_t stats_rdata;
  logic hash_read;
  logic hash_we;
  logic [PeerSetW-1:0] hash_addr;
  logic [PeerSetW-1:0] cfg_set_q;
  peer_set_t hash_wdata;
  peer_set_t hash_rdata;
  logic profile_we;
  plane_masks_t profile_wdata;
  logic seq_we;
  logic [15:0] seq_rdata;
  logic ev_req;
  logic ev_we;
  logic [ProfEntryW-1:0] ev_addr;
  logic [EvW-1:0] ev_wdata;
  logic [EvW-1:0] ev_rdata;

  assign cmd_room  = 32'(out_cmd_count) + InFlight <= CmdDepth;
  assign gate_room = 32'(out_gate_count) + InFlight <= SideDepth;
  assign ctrl_room = 32'(out_ctrl_count) + InFlight <= SideDepth;
  assign hdr_erth  = erth_t'(hdr_q.ext[ExtHdrW-1-:ErthBytes*8]);

  // inputs from other units' registers are registered again, so that they
  // reach the selection and the tick logic early in the cycle
  logic [15:0] tick_cycles_q;
  logic [NumPlanes-1:0] local_up_q;
  logic [NumPlanes-1:0] egress_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cycles_q <= '0;
      local_up_q    <= '0;
      egress_high_q <= '0;
    end else begin
      tick_cycles_q <= glb_i.tick_cycles;
      local_up_q    <= plane_up_i & glb_i.plane_enable;
      egress_high_q <= egress_high_i;
    end
  end

  // ticks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_div_q <= '0;
      tick_q     <= '0;
    end else if (tick_div_q + 16'd1 >= tick_cycles_q) begin
      tick_div_q <= '0;
      tick_q     <= tick_q + 1'b1;
    end else begin
      tick_div_q <= tick_div_q + 16'd1;
    end
  end

  // ---------------------------------------------------------------------
  // stage 0: issue and row reads

  assign probe_wait = tick_q - probe_head[TickW-1:0];
  assign probe_due  = !probe_wait[TickW-1];

  lug_path_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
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
      .probe_valid_i  (probe_head_valid && probe_due),
      .probe_qp_i     (probe_head[QpW+TickW-1:TickW]),
      .ps_valid_i     (ps_valid),
      .ps_peer_i      (ps_peer),
      .ps_plane_i     (ps_plane),
      .ps_send_i      (ps_send),
      .walk_valid_i   (walk_left_q != '0 && closed_head_valid),
      .walk_qp_i      (closed_head),
      .cfg_done_i     (cfg_done),
      .hdr_done_i     (hdr_done),
      .even_o         (even),
      .issue_o        (issue),
      .op_o           (op),
      .cmd_o          (cmd),
      .probe_pop_o    (probe_pop),
      .ps_take_o      (ps_take),
      .walk_pop_o     (walk_pop),
      .cfg_o          (cfg_q),
      .hdr_o          (hdr_q)
  );

  // commands wait beside the pipeline
  logic hold_push_ready;
  logic hold_pop;
  logic hold_valid;
  tx_cmd_t hold_cmd;

  lug_fifo #(
      .Depth(HoldDepth),
      .Width($bits(tx_cmd_t))
  ) u_hold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(issue && op.kind == PopCmd),
      .push_ready_o(hold_push_ready),
      .push_data_i (cmd),
      .pop_valid_o (hold_valid),
      .pop_ready_i (hold_pop),
      .pop_data_o  (hold_cmd),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Rows are read in the even cycle an operation issues and written in the odd
  // cycle of its stage 3, so a single port serves one slot every two cycles.
  // The cycle, not the late write decision, selects the address.
  assign rows_read = issue && op.rows;
  assign hash_read = issue && (op.kind == PopPsRx || (op.kind == PopCfg && cfg_hash_read));

  // The held request's GID set is registered, and the request issues no
  // earlier than the cycle after it was taken. Only the request itself can
  // move a peer between sets.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_set_q <= '0;
    end else begin
      cfg_set_q <= (cfg_q.write && cfg_q.wdata[0]) ? cfg_gid_set : loc_set;
    end
  end

  always_comb begin
    hash_addr = peer_hash(hdr_q.src_gid);
    if (op.kind == PopCfg) begin
      hash_addr = cfg_set_q;
    end
  end

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(path_meta_t))
  ) u_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rows_read || meta_we),
      .we_i   (meta_we),
      .addr_i (even ? op.qp : s3_op.qp),
      .wdata_i(meta_wdata),
      .rdata_o(meta_rdata)
  );

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(path_row_t))
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rows_read || row_we),
      .we_i   (row_we),
      .addr_i (even ? op.qp : s3_op.qp),
      .wdata_i(row_wdata),
      .rdata_o(row_rdata)
  );

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(plane_counts_t))
  ) u_stats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rows_read || stats_we),
      .we_i   (stats_we),
      .addr_i (even ? op.qp : s3_op.qp),
      .wdata_i(stats_wdata),
      .rdata_o(stats_rdata)
  );

  logic [PeerSetW-1:0] s1_set_q;

  lug_ram_sp #(
      .Depth(PeerSets),
      .Width($bits(peer_set_t))
  ) u_hash (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (hash_read || hash_we),
      .we_i   (hash_we),
      .addr_i (even ? hash_addr : s3_set),
      .wdata_i(hash_wdata),
      .rdata_o(hash_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q     <= op;
      s1_set_q <= hash_addr;
    end
  end

  // ---------------------------------------------------------------------
  // stages 1 and 2: profile, GID lookups, forwarding and candidates

  lug_path_mid u_mid (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s1_valid_i        (s1_valid_q),
      .s1_i              (s1_q),
      .s1_set_i          (s1_set_q),
      .meta_rdata_i      (meta_rdata),
      .row_rdata_i       (row_rdata),
      .stats_rdata_i     (stats_rdata),
      .hash_rdata_i      (hash_rdata),
      .set_init_i        (set_init_q[s1_set_q]),
      .known_i           (known_q[s1_q.qp]),
      .profile_init_i    (profile_init_q),
      .prof_set_i        (prof_set_q),
      .local_mask_i      (local_mask),
      .peer_mask_i       (sel_peer_mask),
      .egress_high_i     (egress_high_q),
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
      .s3_op_o           (s3_op),
      .s3_row_o          (s3_row),
      .s3_meta_o         (s3_meta),
      .s3_stats_o        (s3_stats),
      .s3_stats_inc_o    (s3_stats_inc),
      .s3_masks_o        (s3_masks),
      .s3_valid_mask_o   (s3_valid_mask),
      .s3_usable_mask_o  (s3_usable_mask),
      .s3_selectable_o   (s3_selectable),
      .s3_pick_mask_o    (s3_pick_mask),
      .s3_recover_o      (s3_recover),
      .s3_prof_set_o     (s3_prof_set),
      .s3_set_rdata_o    (s3_set_rdata),
      .s3_set_o          (s3_set),
      .s3_hit_o          (s3_hit),
      .s3_hit_peer_o     (s3_hit_peer),
      .s3_free_found_o   (s3_free_found),
      .s3_free_way_o     (s3_free_way)
  );

  // ---------------------------------------------------------------------
  // stage 3: decisions and writes

  logic s3_cfg;
  logic x_row_we;
  logic x_meta_we;
  logic x_stats_we;
  logic [PathW-1:0] x_pick;
  logic [PlaneIdxW-1:0] x_plane;
  logic x_no_path;
  logic x_ev_read;
  logic x_gate_push;
  logic x_gate_open;
  logic x_closed_push;
  logic x_gate_listed_clr;
  logic x_probe_push;
  logic x_probe_listed_clr;
  logic x_live_set;
  logic x_live_clr;
  logic x_known_set;
  logic x_evt_push;
  evt_t x_evt;
  logic x_ctrl_push;
  logic x_apply;
  logic x_reply;
  logic x_seq_we;
  logic x_walk;
  logic [NumTotals-1:0] x_count;

  assign s3_cfg = s3_valid && s3_op.kind == PopCfg;

  // The per-QP flags are read in stage 2, which no stage 3 write falls
  // between, to keep the wide flag selection out of stage 3.
  logic s3_live_q;
  logic s3_known_q;
  logic s3_gate_listed_q;
  logic s3_probe_listed_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid) begin
      s3_live_q         <= live_q[s2_qp];
      s3_known_q        <= known_q[s2_qp];
      s3_gate_listed_q  <= gate_listed_q[s2_qp];
      s3_probe_listed_q <= probe_listed_q[s2_qp];
    end
  end

  lug_path_exec u_exec (
      .valid_i           (s3_valid),
      .op_i              (s3_op),
      .live_i            (s3_live_q),
      .known_i           (s3_known_q),
      .gate_listed_i     (s3_gate_listed_q),
      .probe_listed_i    (s3_probe_listed_q),
      .row_i             (s3_row),
      .meta_i            (s3_meta),
      .stats_i           (s3_stats),
      .stats_inc_i       (s3_stats_inc),
      .masks_i           (s3_masks),
      .valid_mask_i      (s3_valid_mask),
      .usable_i          (s3_usable_mask),
      .selectable_i      (s3_selectable),
      .pick_mask_i       (s3_pick_mask),
      .recover_i         (s3_recover),
      .set_i             (s3_prof_set),
      .rx_mask_i         (hdr_erth.port_mask[NumPlanes-1:0]),
      .rx_seq_i          (hdr_erth.seq),
      .local_seq_i       (local_seq),
      .hit_i             (s3_hit),
      .hit_peer_i        (s3_hit_peer),
      .hit_mask_i        (info_mask),
      .hit_seq_valid_i   (info_seq_valid),
      .hit_seq_i         (seq_rdata),
      .miss_tag_i        (hdr_q.src_gid[15:0]),
      .cfg_write_i       (cfg_q.write),
      .cfg_table_i       (cfg_q.table_id),
      .cfg_wdata_i       (cfg_q.wdata),
      .row_we_o          (x_row_we),
      .row_o             (row_wdata),
      .meta_we_o         (x_meta_we),
      .meta_o            (meta_wdata),
      .stats_we_o        (x_stats_we),
      .stats_o           (stats_wdata),
      .pick_o            (x_pick),
      .plane_o           (x_plane),
      .no_path_o         (x_no_path),
      .ev_read_o         (x_ev_read),
      .gate_push_o       (x_gate_push),
      .gate_open_o       (x_gate_open),
      .closed_push_o     (x_closed_push),
      .gate_listed_clr_o (x_gate_listed_clr),
      .probe_push_o      (x_probe_push),
      .probe_listed_clr_o(x_probe_listed_clr),
      .live_set_o        (x_live_set),
      .live_clr_o        (x_live_clr),
      .known_set_o       (x_known_set),
      .evt_push_o        (x_evt_push),
      .evt_o             (x_evt),
      .ctrl_push_o       (x_ctrl_push),
      .apply_o           (x_apply),
      .reply_o           (x_reply),
      .seq_we_o          (x_seq_we),
      .walk_o            (x_walk),
      .count_o           (x_count)
  );

  assign row_we   = x_row_we;
  assign meta_we  = x_meta_we;
  assign stats_we = x_stats_we;
  assign seq_we   = x_seq_we;

  // configuration tables
  logic c_profile_we;
  logic c_ev_req;
  logic c_ev_we;
  logic [ProfEntryW-1:0] c_ev_addr;
  logic c_ev_in_rsp;
  logic c_hash_we;
  logic c_insert;
  logic c_remove;
  logic c_prof_set_we;
  prof_set_t c_prof_set;
  logic c_unit_set_we;
  logic c_totals_we;
  logic c_walk;
  logic c_rsp_err;
  logic [CfgRowW-1:0] c_rsp_rdata;
  logic [NumTotals-1:0][31:0] totals_q;

  assign info_peer = (s3_op.kind == PopPsRx) ? s3_hit_peer : cfg_peer;

  lug_path_cfg u_cfg (
      .req_i           (cfg_q),
      .rows_o          (cfg_rows),
      .qp_o            (cfg_qp),
      .path_o          (cfg_path),
      .profile_read_o  (cfg_profile_read),
      .profile_o       (cfg_profile),
      .hash_read_o     (cfg_hash_read),
      .peer_read_o     (cfg_peer_read),
      .peer_o          (cfg_peer),
      .gid_set_o       (cfg_gid_set),
      .row_i           (s3_row),
      .meta_profile_i  (s3_meta.profile),
      .meta_peer_i     (s3_meta.peer),
      .stats_i         (s3_stats),
      .masks_i         (s3_masks),
      .valid_mask_i    (s3_valid_mask),
      .set_rdata_i     (s3_set_rdata),
      .free_found_i    (s3_free_found),
      .free_way_i      (s3_free_way),
      .peer_valid_i    (info_valid),
      .peer_way_i      (info_way),
      .peer_mask_i     (info_mask),
      .peer_seq_valid_i(info_seq_valid),
      .peer_pending_i  (info_pending),
      .peer_seq_i      (seq_rdata),
      .local_mask_i    (local_mask),
      .local_seq_i     (local_seq),
      .prof_set_i      (prof_set_q[cfg_q.index[PathProfW-1:0]]),
      .probe_interval_i(probe_interval_q),
      .ps_interval_i   (ps_interval_q),
      .totals_i        (totals_q),
      .profile_we_o    (c_profile_we),
      .profile_wdata_o (profile_wdata),
      .ev_req_o        (c_ev_req),
      .ev_we_o         (c_ev_we),
      .ev_addr_o       (c_ev_addr),
      .ev_wdata_o      (ev_wdata),
      .ev_in_rsp_o     (c_ev_in_rsp),
      .hash_we_o       (c_hash_we),
      .hash_wdata_o    (hash_wdata),
      .insert_o        (c_insert),
      .remove_o        (c_remove),
      .prof_set_we_o   (c_prof_set_we),
      .prof_set_o      (c_prof_set),
      .unit_set_we_o   (c_unit_set_we),
      .totals_we_o     (c_totals_we),
      .walk_o          (c_walk),
      .rsp_err_o       (c_rsp_err),
      .rsp_rdata_o     (c_rsp_rdata)
  );

  assign profile_we = s3_cfg && c_profile_we;
  assign hash_we = s3_cfg && c_hash_we;
  assign ev_req = (s3_valid && x_ev_read) || (s3_cfg && c_ev_req);
  assign ev_we = s3_cfg && c_ev_we;
  assign ev_addr = s3_cfg ? c_ev_addr : {s3_meta.profile, x_pick};

  lug_ram_sp #(
      .Depth(ProfileEntries),
      .Width(EvW)
  ) u_ev (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ev_req),
      .we_i   (ev_we),
      .addr_i (ev_addr),
      .wdata_i(ev_wdata),
      .rdata_o(ev_rdata)
  );

  // per-QP flags and settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q           <= '0;
      known_q          <= '0;
      profile_init_q   <= '0;
      set_init_q       <= '0;
      gate_listed_q    <= '0;
      probe_listed_q   <= '0;
      prof_set_q       <= {NumPathProfiles{ProfSetReset}};
      probe_interval_q <= ProbeIntervalReset;
      ps_interval_q    <= PsIntervalReset;
    end else begin
      if (profile_we) begin
        profile_init_q[cfg_profile] <= 1'b1;
      end
      if (hash_we) begin
        set_init_q[s3_set] <= 1'b1;
      end
      if (x_known_set) begin
        known_q[s3_op.qp] <= 1'b1;
      end
      if (x_live_set) begin
        live_q[s3_op.qp] <= 1'b1;
      end else if (x_live_clr) begin
        live_q[s3_op.qp] <= 1'b0;
      end
      if (closed_push) begin
        gate_listed_q[s3_op.qp] <= 1'b1;
      end else if (x_gate_listed_clr) begin
        gate_listed_q[s3_op.qp] <= 1'b0;
      end
      if (probe_push) begin
        probe_listed_q[s3_op.qp] <= 1'b1;
      end else if (x_probe_listed_clr) begin
        probe_listed_q[s3_op.qp] <= 1'b0;
      end
      if (s3_cfg && c_prof_set_we) begin
        prof_set_q[cfg_q.index[PathProfW-1:0]] <= c_prof_set;
      end
      if (s3_cfg && c_unit_set_we) begin
        probe_interval_q <= cfg_q.wdata[15:0];
        ps_interval_q    <= cfg_q.wdata[31:16];
      end
    end
  end

  // lists of closed gates and of QPs with paths to probe
  // A push waits one cycle in a register, because the stage 3 decision comes
  // too late for the list's counter. The listed flags are set at once.
  logic closed_push_q;
  logic [QpW-1:0] closed_qp_q;
  logic probe_push_q;
  logic [QpW+TickW-1:0] probe_entry_q;

  assign closed_push = x_closed_push;
  assign probe_push  = x_probe_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_push_q <= 1'b0;
      probe_push_q  <= 1'b0;
    end else begin
      closed_push_q <= closed_push;
      probe_push_q  <= probe_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (closed_push) begin
      closed_qp_q <= s3_op.qp;
    end
    if (probe_push) begin
      probe_entry_q <= {s3_op.qp, tick_q + tick_sat(probe_interval_q)};
    end
  end

  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(QpW)
  ) u_closed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(closed_push_q),
      .push_ready_o(closed_push_ready),
      .push_data_i (closed_qp_q),
      .pop_valid_o (closed_head_valid),
      .pop_ready_i (walk_pop),
      .pop_data_o  (closed_head),
      .count_o     (closed_count)
  );

  lug_fifo_ram #(
      .Depth(NumQp),
      .Width(QpW + TickW)
  ) u_probe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(probe_push_q),
      .push_ready_o(probe_push_ready),
      .push_data_i (probe_entry_q),
      .pop_valid_o (probe_head_valid),
      .pop_ready_i (probe_pop),
      .pop_data_o  (probe_head),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // a walk visits every closed QP once after anything that can reopen one;
  // the slots already in flight and a waiting push may add up to InFlight more
  assign walk_trigger = local_rise || (s3_valid && x_walk) || (s3_cfg && c_walk);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_left_q <= '0;
    end else if (walk_trigger) begin
      walk_left_q <= WalkW'(closed_count) + WalkW'(InFlight);
    end else if (walk_pop) begin
      walk_left_q <= walk_left_q - 1'b1;
    end else if (closed_count == '0 && !closed_push_q && !s1_valid_q && !s2_valid && !s3_valid) begin
      walk_left_q <= '0;
    end
  end

  // ---------------------------------------------------------------------
  // peers

  lug_path_peer u_peer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .local_up_i       (local_up_q),
      .tick_count_i     (tick_q),
      .ps_interval_i    (ps_interval_q),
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
      .check_set_i      (s1_set_q),
      .check_peer_i     (check_peer),
      .check_live_o     (check_live),
      .apply_valid_i    (s3_valid && x_apply),
      .apply_peer_i     (s3_hit_peer),
      .apply_mask_i     (hdr_erth.port_mask[NumPlanes-1:0]),
      .reply_valid_i    (s3_valid && x_reply),
      .reply_peer_i     (s3_op.peer),
      .reply_seq_i      (hdr_erth.seq),
      .insert_valid_i   (s3_cfg && c_insert),
      .insert_peer_i    (cfg_peer),
      .insert_set_i     (s3_set),
      .insert_way_i     (s3_free_way),
      .remove_valid_i   (s3_cfg && c_remove),
      .remove_peer_i    (cfg_peer),
      .ps_take_i        (ps_take),
      .ps_valid_o       (ps_valid),
      .ps_peer_o        (ps_peer),
      .ps_plane_o       (ps_plane),
      .ps_send_o        (ps_send)
  );

  // ---------------------------------------------------------------------
  // stage 4: outputs

  logic [PathW-1:0] s4_pick_q;
  logic [PlaneIdxW-1:0] s4_plane_q;
  logic s4_no_path_q;
  logic [PeerW-1:0] s4_peer_q;
  logic s4_gate_push_q;
  logic s4_gate_open_q;
  logic s4_ctrl_push_q;
  logic s4_evt_push_q;
  evt_t s4_evt_q;
  logic s4_rsp_err_q;
  logic [CfgRowW-1:0] s4_rsp_rdata_q;
  logic s4_rsp_ev_q;
  logic out_cmd_push;
  tx_cmd_t out_cmd;
  logic out_gate_push;
  gate_evt_t out_gate;
  logic out_ctrl_push;
  ctrl_req_t out_ctrl;
  logic out_evt_push;
  evt_t out_evt;
  logic evt_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid) begin
      s4_q           <= s3_op;
      s4_pick_q      <= x_pick;
      s4_plane_q     <= x_plane;
      s4_no_path_q   <= x_no_path;
      s4_peer_q      <= s3_meta.peer[PeerW-1:0];
      s4_gate_push_q <= x_gate_push;
      s4_gate_open_q <= x_gate_open;
      s4_ctrl_push_q <= x_ctrl_push;
      s4_evt_push_q  <= x_evt_push;
      s4_evt_q       <= x_evt;
      s4_rsp_err_q   <= c_rsp_err;
      s4_rsp_rdata_q <= c_rsp_rdata;
      s4_rsp_ev_q    <= c_ev_in_rsp;
    end
  end

  lug_path_emit u_emit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .valid_i        (s4_valid_q),
      .op_i           (s4_q),
      .pick_i         (s4_pick_q),
      .plane_i        (s4_plane_q),
      .no_path_i      (s4_no_path_q),
      .peer_i         (s4_peer_q),
      .ev_i           (ev_rdata),
      .gate_push_i    (s4_gate_push_q),
      .gate_open_i    (s4_gate_open_q),
      .ctrl_push_i    (s4_ctrl_push_q),
      .evt_push_i     (s4_evt_push_q),
      .evt_i          (s4_evt_q),
      .rsp_err_i      (s4_rsp_err_q),
      .rsp_rdata_i    (s4_rsp_rdata_q),
      .rsp_ev_i       (s4_rsp_ev_q),
      .hold_cmd_i     (hold_cmd),
      .hdr_i          (hdr_q),
      .local_mask_i   (local_mask),
      .local_seq_i    (local_seq),
      .hold_pop_o     (hold_pop),
      .cfg_done_o     (cfg_done),
      .hdr_done_o     (hdr_done),
      .cmd_push_o     (out_cmd_push),
      .cmd_o          (out_cmd),
      .gate_push_o    (out_gate_push),
      .gate_o         (out_gate),
      .ctrl_push_o    (out_ctrl_push),
      .ctrl_o         (out_ctrl),
      .evt_push_o     (out_evt_push),
      .evt_o          (out_evt),
      .cfg_rsp_valid_o(cfg_rsp_valid_o),
      .cfg_rsp_o      (cfg_rsp_o)
  );

  lug_path_out #(
      .CmdDepth (CmdDepth),
      .SideDepth(SideDepth)
  ) u_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_push_i       (out_cmd_push),
      .cmd_i            (out_cmd),
      .cmd_count_o      (out_cmd_count),
      .fetch_cmd_valid_o(fetch_cmd_valid_o),
      .fetch_cmd_ready_i(fetch_cmd_ready_i),
      .fetch_cmd_o      (fetch_cmd_o),
      .trk_cmd_valid_o  (trk_cmd_valid_o),
      .trk_cmd_ready_i  (trk_cmd_ready_i),
      .trk_cmd_o        (trk_cmd_o),
      .cc_cmd_valid_o   (cc_cmd_valid_o),
      .cc_cmd_ready_i   (cc_cmd_ready_i),
      .cc_cmd_o         (cc_cmd_o),
      .gate_push_i      (out_gate_push),
      .gate_i           (out_gate),
      .gate_count_o     (out_gate_count),
      .gate_valid_o     (gate_valid_o),
      .gate_ready_i     (gate_ready_i),
      .gate_o           (gate_o),
      .ctrl_push_i      (out_ctrl_push),
      .ctrl_i           (out_ctrl),
      .ctrl_count_o     (out_ctrl_count),
      .ctrl_valid_o     (ctrl_valid_o),
      .ctrl_ready_i     (ctrl_ready_i),
      .ctrl_o           (ctrl_o),
      .evt_push_i       (out_evt_push),
      .evt_i            (out_evt),
      .plane_evt_valid_i(plane_evt_valid),
      .plane_evt_ready_o(plane_evt_ready),
      .plane_evt_i      (plane_evt),
      .evt_drop_o       (evt_drop),
      .evt_valid_o      (evt_valid_o),
      .evt_ready_i      (evt_ready_i),
      .evt_o            (evt_o)
  );

  // unit totals, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      totals_q <= '0;
    end else if (s3_cfg && c_totals_we) begin
      totals_q <= cfg_q.wdata[NumTotals*32-1:0];
    end else begin
      for (int unsigned i = 0; i < NumTotals; i++) begin
        if ((x_count[i] || (i == TotEvtDrop && evt_drop)) && totals_q[i] != '1) begin
          totals_q[i] <= totals_q[i] + 32'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // checks

  `LUG_ASSERT(rows_read_in_even_cycle, !rows_read || even)
  `LUG_ASSERT(rows_written_in_odd_cycle, !(row_we || meta_we || stats_we) || !even)
  `LUG_ASSERT(hash_no_collision, !(hash_read && hash_we))
  `LUG_ASSERT(hash_written_in_odd_cycle, !hash_we || !even)
  `LUG_ASSERT(hold_room, !(issue && op.kind == PopCmd) || hold_push_ready)
  `LUG_ASSERT(hold_matches, !hold_pop || (hold_valid && hold_cmd.qp == s4_q.qp))
  `LUG_ASSERT(closed_list_room, !closed_push_q || closed_push_ready)
  `LUG_ASSERT(probe_list_room, !probe_push_q || probe_push_ready)
  `LUG_ASSERT(
      flags_read_early,
      !s3_valid || (s3_live_q == live_q[s3_op.qp] && s3_gate_listed_q == gate_listed_q[s3_op.qp] && s3_probe_listed_q == probe_listed_q[s3_op.qp]))
  `LUG_ASSERT(closed_listed_once, !closed_push || s3_op.kind == PopWalk || !gate_listed_q[s3_op.qp])
  `LUG_ASSERT(cmd_for_live_qp,
              !(s3_valid && s3_op.kind == PopCmd && s3_op.rows) || live_q[s3_op.qp])
  `LUG_ASSERT(no_path_keeps_gate_closed,
              !(s3_valid && x_no_path && live_q[s3_op.qp]) || meta_wdata.closed || s3_meta.closed)
  `LUG_ASSERT_KNOWN(issue_known, issue)
  `LUG_ASSERT_KNOWN(outputs_known, {fetch_cmd_valid_o, trk_cmd_valid_o, cc_cmd_valid_o,
                                    gate_valid_o, ctrl_valid_o, evt_valid_o, cfg_rsp_valid_o})
  `LUG_ASSERT(cfg_answered_once, !(cfg_rsp_valid_o && $past(cfg_rsp_valid_o)))
  `LUG_COVER(path_good_picked, x_count[TotCmd] && s3_row[x_pick].state == PathGood)
  `LUG_COVER(path_skip_picked, x_count[TotCmd] && s3_row[x_pick].state == PathSkip)
  `LUG_COVER(path_denied_written, row_we && s3_cfg && row_wdata[s3_op.path].state == PathDenied)
  `LUG_COVER(path_assumed_bad_written, x_count[TotAssumedBad])

endmodule
