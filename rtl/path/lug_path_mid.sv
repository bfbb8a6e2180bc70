`include "lug_assert.svh"

module lug_path_mid
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // stage 1 operation and its stage-0 reads
    input logic                                s1_valid_i,
    input path_op_t                            s1_i,
    input logic          [       PeerSetW-1:0] s1_set_i,
    input path_meta_t                          meta_rdata_i,
    input path_row_t                           row_rdata_i,
    input plane_counts_t                       stats_rdata_i,
    input peer_set_t                           hash_rdata_i,
    input logic                                set_init_i,
    input logic                                known_i,
    input logic          [NumPathProfiles-1:0] profile_init_i,
    input prof_set_t     [NumPathProfiles-1:0] prof_set_i,

    // plane masks and the received source GID
    input  logic [NumPlanes-1:0]            local_mask_i,
    input  logic [NumPlanes-1:0]            peer_mask_i,
    input  logic [NumPlanes-1:0]            egress_high_i,
    input  logic [        127:0]            src_gid_i,
    input  logic [ PeerWays-1:0]            check_live_i,
    output logic [ PeerWays-1:0][PeerW-1:0] check_peer_o,

    // held configuration request
    input logic         [CfgTableW-1:0] cfg_table_i,
    input logic                         cfg_profile_read_i,
    input logic         [PathProfW-1:0] cfg_profile_i,
    input logic                         cfg_peer_read_i,
    input logic         [    PeerW-1:0] cfg_peer_i,
    input logic                         profile_we_i,
    input plane_masks_t                 profile_wdata_i,

    // stage 3 writes, forwarded to the next slot
    input  logic                 row_we_i,
    input  logic                 meta_we_i,
    input  logic                 stats_we_i,
    input  path_row_t            row_wdata_i,
    input  path_meta_t           meta_wdata_i,
    input  plane_counts_t        stats_wdata_i,
    input  logic                 seq_we_i,
    input  logic          [15:0] seq_wdata_i,
    output logic          [15:0] seq_rdata_o,

    // stage 3 operation
    output logic                     s2_valid_o,
    output logic           [QpW-1:0] s2_qp_o,
    output logic                     s3_valid_o,
    output path_operands_t           s3_o
);

  logic s2_valid_q;
  path_op_t s2_q;
  logic s3_valid_q;
  path_op_t s3_q;
  logic [PeerSetW-1:0] s2_set_q;
  logic [PeerSetW-1:0] s3_set_q;
  logic profile_read;
  logic [PathProfW-1:0] profile_addr;
  plane_masks_t profile_rdata;
  logic seq_read;
  logic [PeerW-1:0] seq_addr;

  // stage 1: profile, peer mask and GID lookups
  logic s1_cfg;
  logic [NumPlanes-1:0] s1_usable;
  peer_set_t hash_set;
  logic [PeerWays-1:0] way_hit;
  logic [PeerWays-1:0] way_free;
  logic hit_found;
  logic [PeerWayW-1:0] hit_way;
  logic free_found;
  logic [PeerWayW-1:0] free_way;

  assign s1_cfg = s1_valid_i && s1_i.kind == PopCfg;
  // a QP context write needs no profile
  assign profile_read = s1_valid_i && ((s1_i.rows && !(s1_cfg && cfg_table_i == TblQpc)) ||
                                       (s1_cfg && cfg_profile_read_i));
  // a QP whose context was never written reads profile 0, since its meta row is undefined
  assign profile_addr = (profile_we_i || (s1_cfg && !s1_i.rows)) ? cfg_profile_i :
      known_i ? meta_rdata_i.profile : '0;

  lug_ram_sp #(
      .Depth(NumPathProfiles),
      .Width($bits(plane_masks_t))
  ) u_profile (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (profile_read || profile_we_i),
      .we_i   (profile_we_i),
      .addr_i (profile_addr),
      .wdata_i(profile_wdata_i),
      .rdata_o(profile_rdata)
  );

  assign s1_usable = local_mask_i & peer_mask_i;
  assign hash_set  = set_init_i ? hash_rdata_i : '0;

  always_comb begin
    for (int unsigned w = 0; w < PeerWays; w++) begin
      check_peer_o[w] = hash_set[w].peer;
      way_hit[w] = hash_set[w].valid && check_live_i[w] && hash_set[w].gid == src_gid_i;
      way_free[w] = !hash_set[w].valid || !check_live_i[w] || hash_set[w].peer == cfg_peer_i;
    end
  end

  lug_lowest_set #(
      .Width(PeerWays)
  ) u_hit (
      .in_i   (way_hit),
      .found_o(hit_found),
      .idx_o  (hit_way)
  );

  lug_lowest_set #(
      .Width(PeerWays)
  ) u_free (
      .in_i   (way_free),
      .found_o(free_found),
      .idx_o  (free_way)
  );

  logic [NumPlanes-1:0] s2_usable_q;
  logic s2_profile_init_q;
  path_meta_t s2_meta_q;
  path_row_t s2_row_q;
  plane_counts_t s2_stats_q;
  peer_set_t s2_set_rdata_q;
  logic s2_hit_q;
  logic [PeerW-1:0] s2_hit_peer_q;
  logic s2_free_found_q;
  logic [PeerWayW-1:0] s2_free_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      s2_q              <= s1_i;
      s2_usable_q       <= s1_usable;
      s2_profile_init_q <= profile_init_i[profile_addr];
      s2_meta_q         <= meta_rdata_i;
      s2_row_q          <= row_rdata_i;
      s2_stats_q        <= stats_rdata_i;
      s2_set_rdata_q    <= hash_set;
      s2_set_q          <= s1_set_i;
      s2_hit_q          <= hit_found;
      s2_hit_peer_q     <= hash_set[hit_way].peer;
      s2_free_found_q   <= free_found;
      s2_free_way_q     <= free_way;
    end
  end

  // stage 2: forwarding and candidates

  logic wb_row_q;
  logic wb_meta_q;
  logic wb_stats_q;
  logic [QpW-1:0] wb_qp_q;
  path_row_t wb_row_data_q;
  path_meta_t wb_meta_data_q;
  plane_counts_t wb_stats_data_q;
  path_row_t s2_row;
  plane_masks_t s2_masks;
  path_meta_t s2_meta;
  plane_counts_t s2_stats;
  plane_counts_t s2_stats_inc;
  logic [NumPlanes-1:0] s2_room;
  logic [PathsPerProfile-1:0] s2_valid_mask;
  logic [PathsPerProfile-1:0] s2_usable_mask;
  logic [PathsPerProfile-1:0] s2_selectable;
  logic [PathsPerProfile-1:0] s2_pick_mask;
  logic s2_recover;
  prof_set_t s2_prof_set;
  logic [ScoreW-1:0] s2_raised;
  logic [BoundW-1:0] s2_skip_lhs;
  logic [BoundW-1:0] s2_skip_bound;
  logic s2_plane_spare;
  logic [PeerW-1:0] s3_hit_peer_q;

  // the operation one slot ahead wrote its rows after this one read them
  assign s2_row   = (wb_row_q && wb_qp_q == s2_q.qp) ? wb_row_data_q : s2_row_q;
  assign s2_meta  = (wb_meta_q && wb_qp_q == s2_q.qp) ? wb_meta_data_q : s2_meta_q;
  assign s2_stats = (wb_stats_q && wb_qp_q == s2_q.qp) ? wb_stats_data_q : s2_stats_q;
  assign s2_room  = s2_usable_q & ~egress_high_i;
  assign s2_masks = s2_profile_init_q ? profile_rdata : '0;

  always_comb begin
    for (int unsigned k = 0; k < NumPlanes; k++) begin
      s2_stats_inc[k] = s2_stats[k] + 32'd1;
    end
  end

  assign s2_prof_set = prof_set_i[s2_meta.profile];

  lug_path_cand u_cand (
      .kind_i       (s2_q.kind),
      .path_i       (s2_q.path),
      .weight_i     (s2_q.weight),
      .score_limit_i(s2_prof_set.score_limit),
      .min_good_i   (s2_prof_set.min_good),
      .avoid_valid_i(s2_q.avoid_valid),
      .avoid_path_i (s2_q.avoid_path),
      .row_i        (s2_row),
      .masks_i      (s2_masks),
      .usable_i     (s2_usable_q),
      .room_i       (s2_room),
      .valid_o      (s2_valid_mask),
      .usable_o     (s2_usable_mask),
      .selectable_o (s2_selectable),
      .pick_mask_o  (s2_pick_mask),
      .recover_o    (s2_recover),
      .raised_o     (s2_raised),
      .skip_lhs_o   (s2_skip_lhs),
      .skip_bound_o (s2_skip_bound),
      .plane_spare_o(s2_plane_spare)
  );

  assign seq_read = s2_valid_q && (s2_q.kind == PopPsRx || (s2_q.kind == PopCfg && cfg_peer_read_i));
  // the address follows the early read request, because the write decision
  // comes late in stage 3 and the two never meet
  assign seq_addr = !seq_read ? s3_hit_peer_q : ((s2_q.kind == PopPsRx) ? s2_hit_peer_q : cfg_peer_i);

  lug_ram_sp #(
      .Depth(NumPeers),
      .Width(16)
  ) u_seq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (seq_read || seq_we_i),
      .we_i   (seq_we_i),
      .addr_i (seq_addr),
      .wdata_i(seq_wdata_i),
      .rdata_o(seq_rdata_o)
  );

  path_row_t s3_row_q;
  path_meta_t s3_meta_q;
  plane_counts_t s3_stats_q;
  plane_counts_t s3_stats_inc_q;
  plane_masks_t s3_masks_q;
  logic [PathsPerProfile-1:0] s3_valid_mask_q;
  logic [PathsPerProfile-1:0] s3_usable_mask_q;
  logic [PathsPerProfile-1:0] s3_selectable_q;
  logic [PathsPerProfile-1:0] s3_pick_mask_q;
  logic s3_recover_q;
  logic [ScoreW-1:0] s3_raised_q;
  logic [BoundW-1:0] s3_skip_lhs_q;
  logic [BoundW-1:0] s3_skip_bound_q;
  logic s3_plane_spare_q;
  prof_set_t s3_prof_set_q;
  peer_set_t s3_set_rdata_q;
  logic s3_hit_q;
  logic s3_free_found_q;
  logic [PeerWayW-1:0] s3_free_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q             <= s2_q;
      s3_row_q         <= s2_row;
      s3_meta_q        <= s2_meta;
      s3_stats_q       <= s2_stats;
      s3_stats_inc_q   <= s2_stats_inc;
      s3_masks_q       <= s2_masks;
      s3_valid_mask_q  <= s2_valid_mask;
      s3_usable_mask_q <= s2_usable_mask;
      s3_selectable_q  <= s2_selectable;
      s3_pick_mask_q   <= s2_pick_mask;
      s3_recover_q     <= s2_recover;
      s3_raised_q      <= s2_raised;
      s3_skip_lhs_q    <= s2_skip_lhs;
      s3_skip_bound_q  <= s2_skip_bound;
      s3_plane_spare_q <= s2_plane_spare;
      s3_prof_set_q    <= s2_prof_set;
      s3_set_rdata_q   <= s2_set_rdata_q;
      s3_set_q         <= s2_set_q;
      s3_hit_q         <= s2_hit_q;
      s3_hit_peer_q    <= s2_hit_peer_q;
      s3_free_found_q  <= s2_free_found_q;
      s3_free_way_q    <= s2_free_way_q;
    end
  end


  // forwarding to the next slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_row_q   <= 1'b0;
      wb_meta_q  <= 1'b0;
      wb_stats_q <= 1'b0;
    end else begin
      wb_row_q   <= row_we_i;
      wb_meta_q  <= meta_we_i;
      wb_stats_q <= stats_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_we_i || meta_we_i || stats_we_i) begin
      wb_qp_q <= s3_q.qp;
    end
    if (row_we_i) begin
      wb_row_data_q <= row_wdata_i;
    end
    if (meta_we_i) begin
      wb_meta_data_q <= meta_wdata_i;
    end
    if (stats_we_i) begin
      wb_stats_data_q <= stats_wdata_i;
    end
  end

  assign s2_valid_o       = s2_valid_q;
  assign s2_qp_o          = s2_q.qp;
  assign s3_valid_o       = s3_valid_q;
  assign s3_o.op          = s3_q;
  assign s3_o.row         = s3_row_q;
  assign s3_o.meta        = s3_meta_q;
  assign s3_o.stats       = s3_stats_q;
  assign s3_o.stats_inc   = s3_stats_inc_q;
  assign s3_o.masks       = s3_masks_q;
  assign s3_o.valid_mask  = s3_valid_mask_q;
  assign s3_o.usable_mask = s3_usable_mask_q;
  assign s3_o.selectable  = s3_selectable_q;
  assign s3_o.pick_mask   = s3_pick_mask_q;
  assign s3_o.recover     = s3_recover_q;
  assign s3_o.raised      = s3_raised_q;
  assign s3_o.skip_lhs    = s3_skip_lhs_q;
  assign s3_o.skip_bound  = s3_skip_bound_q;
  assign s3_o.plane_spare = s3_plane_spare_q;
  assign s3_o.prof_set    = s3_prof_set_q;
  assign s3_o.set_rdata   = s3_set_rdata_q;
  assign s3_o.peer_set    = s3_set_q;
  assign s3_o.hit         = s3_hit_q;
  assign s3_o.hit_peer    = s3_hit_peer_q;
  assign s3_o.free_found  = s3_free_found_q;
  assign s3_o.free_way    = s3_free_way_q;

  `LUG_ASSERT(profile_no_collision, !(profile_read && profile_we_i))
  `LUG_ASSERT(seq_no_collision, !(seq_read && seq_we_i))
  `LUG_ASSERT(forward_one_qp, !(row_we_i || meta_we_i || stats_we_i) || s3_valid_q)

endmodule
