`include "lug_assert.svh"

module lug_path_cfg
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    // the unit field is decoded by the control interface
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // decode
    output logic                 rows_o,
    output logic [      QpW-1:0] qp_o,
    output logic [    PathW-1:0] path_o,
    output logic                 profile_read_o,
    output logic [PathProfW-1:0] profile_o,
    output logic                 hash_read_o,
    output logic                 peer_read_o,
    output logic [    PeerW-1:0] peer_o,
    output logic [ PeerSetW-1:0] gid_set_o,

    // stage 3
    input path_row_t                                 row_i,
    input logic          [      PathProfW-1:0]       meta_profile_i,
    input logic          [               15:0]       meta_peer_i,
    input plane_counts_t                             stats_i,
    input plane_masks_t                              masks_i,
    input logic          [PathsPerProfile-1:0]       valid_mask_i,
    input peer_set_t                                 set_rdata_i,
    input logic                                      free_found_i,
    input logic          [       PeerWayW-1:0]       free_way_i,
    input logic                                      peer_valid_i,
    input logic          [       PeerWayW-1:0]       peer_way_i,
    input logic          [      NumPlanes-1:0]       peer_mask_i,
    input logic                                      peer_seq_valid_i,
    input logic                                      peer_pending_i,
    input logic          [               15:0]       peer_seq_i,
    input logic          [      NumPlanes-1:0]       local_mask_i,
    input logic          [               15:0]       local_seq_i,
    input prof_set_t                                 prof_set_i,
    input logic          [          TickW-1:0]       probe_interval_i,
    input logic          [          TickW-1:0]       ps_interval_i,
    input logic          [      NumTotals-1:0][31:0] totals_i,

    output logic                          profile_we_o,
    output plane_masks_t                  profile_wdata_o,
    output logic                          ev_req_o,
    output logic                          ev_we_o,
    output logic         [ProfEntryW-1:0] ev_addr_o,
    output logic         [       EvW-1:0] ev_wdata_o,
    output logic                          ev_in_rsp_o,
    output logic                          hash_we_o,
    output peer_set_t                     hash_wdata_o,
    output logic                          insert_o,
    output logic                          remove_o,
    output logic                          prof_set_we_o,
    output prof_set_t                     prof_set_o,
    output logic                          unit_set_we_o,
    output logic                          totals_we_o,
    output logic                          walk_o,
    output logic                          rsp_err_o,
    output logic         [   CfgRowW-1:0] rsp_rdata_o
);

  localparam int unsigned IndexQpW = QpW + PathW;

  // row fields
  logic entry_valid;
  logic [PlaneIdxW-1:0] entry_plane;
  logic [EvW-1:0] entry_ev;
  logic gid_valid;
  logic [127:0] gid;
  prof_set_t set_written;

  assign entry_valid = req_i.wdata[0];
  assign entry_plane = req_i.wdata[9:8];
  assign entry_ev = req_i.wdata[31:16];
  assign gid_valid = req_i.wdata[0];
  assign gid = req_i.wdata[159:32];
  assign set_written = '{
          score_limit: req_i.wdata[3:0],
          skip_rotations: req_i.wdata[11:8],
          loss_limit: req_i.wdata[17:16],
          min_good: req_i.wdata[27:24],
          decay_sacks: req_i.wdata[31:28]
      };

  // request decode
  logic is_qpc;
  logic is_state;
  logic is_stats;
  logic is_entry;
  logic is_prof_set;
  logic is_unit_set;
  logic is_gid;
  logic is_mask;
  logic qp_stats;
  logic err;

  assign is_qpc = req_i.table_id == TblQpc && 32'(req_i.index) < NumQp;
  assign is_state = req_i.table_id == TblPathState && 32'(req_i.index) < NumQp * PathsPerProfile;
  assign qp_stats = 32'(req_i.index) < NumQp;
  assign is_stats = req_i.table_id == TblStats && 32'(req_i.index) <= NumQp;
  assign is_entry = req_i.table_id == TblPathProfile && 32'(req_i.index) < ProfileEntries;
  assign is_prof_set = req_i.table_id == TblPathProfile && 32'(req_i.index) >= ProfileSetBase &&
      32'(req_i.index) < UnitSetRow;
  assign is_unit_set = req_i.table_id == TblPathProfile && 32'(req_i.index) == UnitSetRow;
  assign is_gid = req_i.table_id == TblPeerGid && 32'(req_i.index) < NumPeers;
  assign is_mask = req_i.table_id == TblPeerMask && 32'(req_i.index) < NumPeers && !req_i.write;

  assign err = !(is_qpc || is_state || is_stats || is_entry || is_prof_set || is_unit_set ||
                   is_gid || is_mask);
  assign rows_o = is_qpc || is_state || (is_stats && qp_stats);
  assign qp_o = is_state ? req_i.index[IndexQpW-1:PathW] : req_i.index[QpW-1:0];
  assign path_o = req_i.index[PathW-1:0];
  assign profile_read_o = is_entry;
  assign profile_o = req_i.index[ProfEntryW-1:PathW];
  assign hash_read_o = is_gid;
  assign peer_read_o = is_gid || is_mask;
  assign peer_o = req_i.index[PeerW-1:0];
  assign gid_set_o = peer_hash(gid);

  // writes
  logic entry_ok;
  logic [NumPlanes-1:0][PathsPerProfile-1:0] entry_cleared;

  assign entry_ok = !entry_valid || 32'(entry_plane) < NumPlanes;

  always_comb begin
    for (int unsigned k = 0; k < NumPlanes; k++) begin
      entry_cleared[k] = masks_i[k] & ~(PathsPerProfile'(1) << path_o);
    end
  end

  always_comb begin
    profile_wdata_o = entry_cleared;
    if (entry_valid && entry_ok) begin
      profile_wdata_o[entry_plane[$clog2(NumPlanes)-1:0]][path_o] = 1'b1;
    end
  end

  always_comb begin
    hash_wdata_o = set_rdata_i;
    hash_wdata_o[free_way_i] = '{valid: 1'b1, peer: peer_o, gid: gid};
  end

  assign profile_we_o = req_i.write && is_entry && entry_ok;
  assign ev_req_o = is_entry && (!req_i.write || entry_ok);
  assign ev_we_o = req_i.write && is_entry && entry_ok;
  assign ev_addr_o = req_i.index[ProfEntryW-1:0];
  assign ev_wdata_o = entry_ev;
  assign ev_in_rsp_o = is_entry && !req_i.write;
  assign hash_we_o = req_i.write && is_gid && gid_valid && free_found_i;
  assign insert_o = hash_we_o;
  assign remove_o = req_i.write && is_gid && !gid_valid;
  assign prof_set_we_o = req_i.write && is_prof_set;
  assign prof_set_o = set_written;
  assign unit_set_we_o = req_i.write && is_unit_set;
  assign totals_we_o = req_i.write && is_stats && !qp_stats;
  assign walk_o = profile_we_o || insert_o || remove_o;

  // paths of the profile in each state
  logic [3:0][PathsPerProfile-1:0] state_mask;
  logic [3:0][PathW:0] state_count;

  always_comb begin
    for (int unsigned s = 0; s < 4; s++) begin
      for (int unsigned p = 0; p < PathsPerProfile; p++) begin
        state_mask[s][p] = valid_mask_i[p] && row_i[p].state == path_state_e'(s);
      end
      state_count[s] = (PathW + 1)'($countones(state_mask[s]));
    end
  end

  // response
  qpc_t qpc;
  path_entry_t entry_read;

  always_comb begin
    qpc = '0;
    qpc.path_profile = meta_profile_i;
    qpc.peer = meta_peer_i;
    entry_read = row_i[path_o];
  end

  always_comb begin
    rsp_err_o = err || (req_i.write && is_entry && !entry_ok) ||
        (req_i.write && is_gid && gid_valid && !free_found_i);
    rsp_rdata_o = '0;
    if (!req_i.write) begin
      if (is_qpc) begin
        rsp_rdata_o = CfgRowW'(qpc);
      end else if (is_state) begin
        rsp_rdata_o = CfgRowW'(entry_read);
      end else if (is_stats && qp_stats) begin
        for (int unsigned k = 0; k < NumPlanes; k++) begin
          rsp_rdata_o[32*k+:32] = stats_i[k];
        end
        for (int unsigned s = 0; s < 4; s++) begin
          rsp_rdata_o[32*(4+s)+:32] = 32'(state_count[s]);
        end
      end else if (is_stats) begin
        rsp_rdata_o = CfgRowW'(totals_i);
      end else if (is_entry) begin
        rsp_rdata_o[0] = valid_mask_i[path_o];
        for (int unsigned k = 0; k < NumPlanes; k++) begin
          if (masks_i[k][path_o]) begin
            rsp_rdata_o[9:8] = 2'(k);
          end
        end
      end else if (is_prof_set) begin
        rsp_rdata_o[3:0]   = prof_set_i.score_limit;
        rsp_rdata_o[11:8]  = prof_set_i.skip_rotations;
        rsp_rdata_o[17:16] = prof_set_i.loss_limit;
        rsp_rdata_o[27:24] = prof_set_i.min_good;
        rsp_rdata_o[31:28] = prof_set_i.decay_sacks;
      end else if (is_unit_set) begin
        rsp_rdata_o[15:0]  = probe_interval_i;
        rsp_rdata_o[31:16] = ps_interval_i;
      end else if (is_gid) begin
        rsp_rdata_o[0] = peer_valid_i;
        if (peer_valid_i) begin
          rsp_rdata_o[159:32] = set_rdata_i[peer_way_i].gid;
        end
      end else if (is_mask) begin
        rsp_rdata_o[7:0]   = peer_valid_i ? 8'(peer_mask_i) : '0;
        rsp_rdata_o[8]     = peer_seq_valid_i;
        rsp_rdata_o[9]     = peer_pending_i;
        rsp_rdata_o[10]    = peer_valid_i;
        rsp_rdata_o[31:16] = peer_seq_valid_i ? peer_seq_i : '0;
        rsp_rdata_o[39:32] = 8'(local_mask_i);
        rsp_rdata_o[63:48] = local_seq_i;
      end
    end
  end

endmodule
