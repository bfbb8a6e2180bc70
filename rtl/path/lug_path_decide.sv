`include "lug_assert.svh"

module lug_path_decide
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
#(
    parameter int unsigned InFlight = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [TickW-1:0] tick_i,

    // operations in stages 1 to 3
    input logic                          s1_valid_i,
    input logic           [     QpW-1:0] s1_qp_i,
    input logic           [PeerSetW-1:0] s1_set_i,
    input logic                          s2_valid_i,
    input logic           [     QpW-1:0] s2_qp_i,
    input logic                          s3_valid_i,
    input path_operands_t                s3_i,

    // held request and header; the header's GID tag and ERTH only
    input cfg_req_t cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_hdr_t  hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // local planes and peers
    input  logic [NumPlanes-1:0] local_mask_i,
    input  logic [         15:0] local_seq_i,
    input  logic                 local_rise_i,
    input  logic                 info_valid_i,
    input  logic [ PeerWayW-1:0] info_way_i,
    input  logic [NumPlanes-1:0] info_mask_i,
    input  logic                 info_seq_valid_i,
    input  logic                 info_pending_i,
    input  logic [         15:0] seq_rdata_i,
    output logic [    PeerW-1:0] info_peer_o,
    output logic                 apply_o,
    output logic                 reply_o,
    output logic                 insert_o,
    output logic                 remove_o,

    // held configuration request, decoded
    output logic                 cfg_rows_o,
    output logic [      QpW-1:0] cfg_qp_o,
    output logic [    PathW-1:0] cfg_path_o,
    output logic                 cfg_profile_read_o,
    output logic [PathProfW-1:0] cfg_profile_o,
    output logic                 cfg_hash_read_o,
    output logic                 cfg_peer_read_o,
    output logic [    PeerW-1:0] cfg_peer_o,
    output logic [ PeerSetW-1:0] cfg_gid_set_o,

    // settings and flags read by the earlier stages
    output logic                            known_o,
    output logic                            set_init_o,
    output logic      [NumPathProfiles-1:0] profile_init_o,
    output prof_set_t [NumPathProfiles-1:0] prof_set_o,
    output logic      [          TickW-1:0] ps_interval_o,

    // writes
    output logic          row_we_o,
    output path_row_t     row_wdata_o,
    output logic          meta_we_o,
    output path_meta_t    meta_wdata_o,
    output logic          stats_we_o,
    output plane_counts_t stats_wdata_o,
    output logic          hash_we_o,
    output peer_set_t     hash_wdata_o,
    output logic          profile_we_o,
    output plane_masks_t  profile_wdata_o,
    output logic          seq_we_o,

    // lists
    input  logic           probe_pop_i,
    output logic           probe_valid_o,
    output logic [QpW-1:0] probe_qp_o,
    input  logic           walk_pop_i,
    output logic           walk_valid_o,
    output logic [QpW-1:0] walk_qp_o,

    // stage 4
    input  logic                    evt_drop_i,
    output path_results_t           results_o,
    output logic          [EvW-1:0] ev_rdata_o
);

  // port mask and sequence only
  /* verilator lint_off UNUSEDSIGNAL */
  erth_t hdr_erth;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  s3_cfg;

  assign hdr_erth = erth_t'(hdr_i.ext[ExtHdrW-1-:ErthBytes*8]);
  assign s3_cfg   = s3_valid_i && s3_i.op.kind == PopCfg;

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
  logic [NumTotals-1:0][31:0] totals_q;

  assign known_o        = known_q[s1_qp_i];
  assign set_init_o     = set_init_q[s1_set_i];
  assign profile_init_o = profile_init_q;
  assign prof_set_o     = prof_set_q;
  assign ps_interval_o  = ps_interval_q;

  // The per-QP flags are read in stage 2, which no stage 3 write falls
  // between, to keep the wide flag selection out of stage 3.
  logic s3_live_q;
  logic s3_known_q;
  logic s3_gate_listed_q;
  logic s3_probe_listed_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      s3_live_q         <= live_q[s2_qp_i];
      s3_known_q        <= known_q[s2_qp_i];
      s3_gate_listed_q  <= gate_listed_q[s2_qp_i];
      s3_probe_listed_q <= probe_listed_q[s2_qp_i];
    end
  end

  // path decisions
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
  logic x_walk;
  logic [NumTotals-1:0] x_count;

  lug_path_exec u_exec (
      .valid_i           (s3_valid_i),
      .op_i              (s3_i.op),
      .live_i            (s3_live_q),
      .known_i           (s3_known_q),
      .gate_listed_i     (s3_gate_listed_q),
      .probe_listed_i    (s3_probe_listed_q),
      .row_i             (s3_i.row),
      .meta_i            (s3_i.meta),
      .stats_i           (s3_i.stats),
      .stats_inc_i       (s3_i.stats_inc),
      .masks_i           (s3_i.masks),
      .valid_mask_i      (s3_i.valid_mask),
      .usable_i          (s3_i.usable_mask),
      .selectable_i      (s3_i.selectable),
      .pick_mask_i       (s3_i.pick_mask),
      .recover_i         (s3_i.recover),
      .raised_i          (s3_i.raised),
      .skip_lhs_i        (s3_i.skip_lhs),
      .skip_bound_i      (s3_i.skip_bound),
      .plane_spare_i     (s3_i.plane_spare),
      .set_i             (s3_i.prof_set),
      .rx_mask_i         (hdr_erth.port_mask[NumPlanes-1:0]),
      .rx_seq_i          (hdr_erth.seq),
      .local_seq_i       (local_seq_i),
      .hit_i             (s3_i.hit),
      .hit_peer_i        (s3_i.hit_peer),
      .hit_mask_i        (info_mask_i),
      .hit_seq_valid_i   (info_seq_valid_i),
      .hit_seq_i         (seq_rdata_i),
      .miss_tag_i        (hdr_i.src_gid[15:0]),
      .cfg_write_i       (cfg_i.write),
      .cfg_table_i       (cfg_i.table_id),
      .cfg_wdata_i       (cfg_i.wdata),
      .row_we_o          (row_we_o),
      .row_o             (row_wdata_o),
      .meta_we_o         (meta_we_o),
      .meta_o            (meta_wdata_o),
      .stats_we_o        (stats_we_o),
      .stats_o           (stats_wdata_o),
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
      .seq_we_o          (seq_we_o),
      .walk_o            (x_walk),
      .count_o           (x_count)
  );

  assign apply_o = s3_valid_i && x_apply;
  assign reply_o = s3_valid_i && x_reply;

  // configuration tables
  logic c_profile_we;
  logic c_ev_req;
  logic c_ev_we;
  logic [ProfEntryW-1:0] c_ev_addr;
  logic [EvW-1:0] c_ev_wdata;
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

  assign info_peer_o = (s3_i.op.kind == PopPsRx) ? s3_i.hit_peer : cfg_peer_o;

  lug_path_cfg u_cfg (
      .req_i           (cfg_i),
      .rows_o          (cfg_rows_o),
      .qp_o            (cfg_qp_o),
      .path_o          (cfg_path_o),
      .profile_read_o  (cfg_profile_read_o),
      .profile_o       (cfg_profile_o),
      .hash_read_o     (cfg_hash_read_o),
      .peer_read_o     (cfg_peer_read_o),
      .peer_o          (cfg_peer_o),
      .gid_set_o       (cfg_gid_set_o),
      .row_i           (s3_i.row),
      .meta_profile_i  (s3_i.meta.profile),
      .meta_peer_i     (s3_i.meta.peer),
      .stats_i         (s3_i.stats),
      .masks_i         (s3_i.masks),
      .valid_mask_i    (s3_i.valid_mask),
      .set_rdata_i     (s3_i.set_rdata),
      .free_found_i    (s3_i.free_found),
      .free_way_i      (s3_i.free_way),
      .peer_valid_i    (info_valid_i),
      .peer_way_i      (info_way_i),
      .peer_mask_i     (info_mask_i),
      .peer_seq_valid_i(info_seq_valid_i),
      .peer_pending_i  (info_pending_i),
      .peer_seq_i      (seq_rdata_i),
      .local_mask_i    (local_mask_i),
      .local_seq_i     (local_seq_i),
      .prof_set_i      (prof_set_q[cfg_i.index[PathProfW-1:0]]),
      .probe_interval_i(probe_interval_q),
      .ps_interval_i   (ps_interval_q),
      .totals_i        (totals_q),
      .profile_we_o    (c_profile_we),
      .profile_wdata_o (profile_wdata_o),
      .ev_req_o        (c_ev_req),
      .ev_we_o         (c_ev_we),
      .ev_addr_o       (c_ev_addr),
      .ev_wdata_o      (c_ev_wdata),
      .ev_in_rsp_o     (c_ev_in_rsp),
      .hash_we_o       (c_hash_we),
      .hash_wdata_o    (hash_wdata_o),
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

  assign profile_we_o = s3_cfg && c_profile_we;
  assign hash_we_o    = s3_cfg && c_hash_we;
  assign insert_o     = s3_cfg && c_insert;
  assign remove_o     = s3_cfg && c_remove;

  // entropy values
  lug_ram_sp #(
      .Depth(ProfileEntries),
      .Width(EvW)
  ) u_ev (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  ((s3_valid_i && x_ev_read) || (s3_cfg && c_ev_req)),
      .we_i   (s3_cfg && c_ev_we),
      .addr_i (s3_cfg ? c_ev_addr : {s3_i.meta.profile, x_pick}),
      .wdata_i(c_ev_wdata),
      .rdata_o(ev_rdata_o)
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
      if (profile_we_o) begin
        profile_init_q[cfg_profile_o] <= 1'b1;
      end
      if (hash_we_o) begin
        set_init_q[s3_i.peer_set] <= 1'b1;
      end
      if (x_known_set) begin
        known_q[s3_i.op.qp] <= 1'b1;
      end
      if (x_live_set) begin
        live_q[s3_i.op.qp] <= 1'b1;
      end else if (x_live_clr) begin
        live_q[s3_i.op.qp] <= 1'b0;
      end
      if (x_closed_push) begin
        gate_listed_q[s3_i.op.qp] <= 1'b1;
      end else if (x_gate_listed_clr) begin
        gate_listed_q[s3_i.op.qp] <= 1'b0;
      end
      if (x_probe_push) begin
        probe_listed_q[s3_i.op.qp] <= 1'b1;
      end else if (x_probe_listed_clr) begin
        probe_listed_q[s3_i.op.qp] <= 1'b0;
      end
      if (s3_cfg && c_prof_set_we) begin
        prof_set_q[cfg_i.index[PathProfW-1:0]] <= c_prof_set;
      end
      if (s3_cfg && c_unit_set_we) begin
        probe_interval_q <= cfg_i.wdata[15:0];
        ps_interval_q    <= cfg_i.wdata[31:16];
      end
    end
  end

  // closed gates and QPs with paths to probe; the listed flags are set at once
  lug_path_lists #(
      .InFlight(InFlight)
  ) u_lists (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tick_i          (tick_i),
      .probe_interval_i(probe_interval_q),
      .closed_push_i   (x_closed_push),
      .probe_push_i    (x_probe_push),
      .qp_i            (s3_i.op.qp),
      .walk_trigger_i  (local_rise_i || (s3_valid_i && x_walk) || (s3_cfg && c_walk)),
      .idle_i          (!s1_valid_i && !s2_valid_i && !s3_valid_i),
      .probe_pop_i     (probe_pop_i),
      .probe_valid_o   (probe_valid_o),
      .probe_qp_o      (probe_qp_o),
      .walk_pop_i      (walk_pop_i),
      .walk_valid_o    (walk_valid_o),
      .walk_qp_o       (walk_qp_o)
  );

  // unit totals, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      totals_q <= '0;
    end else if (s3_cfg && c_totals_we) begin
      totals_q <= cfg_i.wdata[NumTotals*32-1:0];
    end else begin
      for (int unsigned i = 0; i < NumTotals; i++) begin
        if ((x_count[i] || (i == TotEvtDrop && evt_drop_i)) && totals_q[i] != '1) begin
          totals_q[i] <= totals_q[i] + 32'd1;
        end
      end
    end
  end

  // to the output stage
  assign results_o.op        = s3_i.op;
  assign results_o.pick      = x_pick;
  assign results_o.plane     = x_plane;
  assign results_o.no_path   = x_no_path;
  assign results_o.peer      = s3_i.meta.peer[PeerW-1:0];
  assign results_o.gate_push = x_gate_push;
  assign results_o.gate_open = x_gate_open;
  assign results_o.ctrl_push = x_ctrl_push;
  assign results_o.evt_push  = x_evt_push;
  assign results_o.evt       = x_evt;
  assign results_o.rsp_err   = c_rsp_err;
  assign results_o.rsp_rdata = c_rsp_rdata;
  assign results_o.rsp_ev    = c_ev_in_rsp;

`ifndef SYNTHESIS
  // Commands committed before a QP's error can still be queued ahead of the
  // unit when it takes the QP's reset, because state events issue first. Such
  // a command is legal until the QP's error marker has passed, and these flags
  // track that for the checks only.
  logic [NumQp-1:0] marker_passed_q;
  logic [NumQp-1:0] draining_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_passed_q <= '0;
      draining_q      <= '0;
    end else if (s3_valid_i) begin
      if (x_live_set) begin
        marker_passed_q[s3_i.op.qp] <= 1'b0;
        draining_q[s3_i.op.qp]      <= 1'b0;
      end else if (x_live_clr) begin
        draining_q[s3_i.op.qp] <= live_q[s3_i.op.qp] && !marker_passed_q[s3_i.op.qp];
      end else if (s3_i.op.kind == PopCmd && s3_i.op.cmd_kind == CmdErr) begin
        marker_passed_q[s3_i.op.qp] <= 1'b1;
        draining_q[s3_i.op.qp]      <= 1'b0;
      end
    end
  end
`endif

  `LUG_ASSERT(
      flags_read_early,
      !s3_valid_i || (s3_live_q == live_q[s3_i.op.qp] && s3_gate_listed_q == gate_listed_q[s3_i.op.qp] && s3_probe_listed_q == probe_listed_q[s3_i.op.qp]))
  `LUG_ASSERT(closed_listed_once,
              !x_closed_push || s3_i.op.kind == PopWalk || !gate_listed_q[s3_i.op.qp])
  `LUG_ASSERT(cmd_for_live_qp,
              !(s3_valid_i && s3_i.op.kind == PopCmd && s3_i.op.rows) || live_q[s3_i.op.qp] ||
              draining_q[s3_i.op.qp])
  `LUG_ASSERT(
      stale_cmd_inert,
      !(s3_valid_i && s3_i.op.kind == PopCmd && s3_i.op.rows && !live_q[s3_i.op.qp]) ||
      (x_no_path && !row_we_o && !meta_we_o && !stats_we_o && !x_ev_read && !x_gate_push &&
       !x_closed_push && !x_probe_push && !x_evt_push && !x_ctrl_push))
  `LUG_ASSERT(
      no_path_keeps_gate_closed,
      !(s3_valid_i && x_no_path && live_q[s3_i.op.qp]) || meta_wdata_o.closed || s3_i.meta.closed)
  `LUG_COVER(path_good_picked, x_count[TotCmd] && s3_i.row[x_pick].state == PathGood)
  `LUG_COVER(path_skip_picked, x_count[TotCmd] && s3_i.row[x_pick].state == PathSkip)
  `LUG_COVER(path_denied_written,
             row_we_o && s3_cfg && row_wdata_o[s3_i.op.path].state == PathDenied)
  `LUG_COVER(path_assumed_bad_written, x_count[TotAssumedBad])

endmodule
