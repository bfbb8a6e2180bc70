`include "lug_assert.svh"

module lug_path_peer
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPlanes-1:0] local_up_i,
    input logic [    TickW-1:0] tick_count_i,
    input logic [    TickW-1:0] ps_interval_i,

    output logic [NumPlanes-1:0] local_mask_o,
    output logic [         15:0] local_seq_o,
    output logic                 local_rise_o,

    output logic plane_evt_valid_o,
    input  logic plane_evt_ready_i,
    output evt_t plane_evt_o,

    // port mask of a QP's peer for selection
    input  logic [         15:0] mask_peer_i,
    output logic [NumPlanes-1:0] mask_o,

    // set of a peer's GID
    input  logic [   PeerW-1:0] loc_peer_i,
    output logic [PeerSetW-1:0] loc_set_o,

    // one peer's record
    input  logic [    PeerW-1:0] info_peer_i,
    output logic                 info_valid_o,
    output logic [ PeerWayW-1:0] info_way_o,
    output logic [NumPlanes-1:0] info_mask_o,
    output logic                 info_seq_valid_o,
    output logic                 info_pending_o,

    // a way is live while its peer still points at it
    input  logic [PeerSetW-1:0]            check_set_i,
    input  logic [PeerWays-1:0][PeerW-1:0] check_peer_i,
    output logic [PeerWays-1:0]            check_live_o,

    input logic                 apply_valid_i,
    input logic [    PeerW-1:0] apply_peer_i,
    input logic [NumPlanes-1:0] apply_mask_i,

    input logic             reply_valid_i,
    input logic [PeerW-1:0] reply_peer_i,
    input logic [     15:0] reply_seq_i,

    input logic                insert_valid_i,
    input logic [   PeerW-1:0] insert_peer_i,
    input logic [PeerSetW-1:0] insert_set_i,
    input logic [PeerWayW-1:0] insert_way_i,

    input logic             remove_valid_i,
    input logic [PeerW-1:0] remove_peer_i,

    // port status round
    input  logic                 ps_take_i,
    output logic                 ps_valid_o,
    output logic [    PeerW-1:0] ps_peer_o,
    output logic [PlaneIdxW-1:0] ps_plane_o,
    output logic                 ps_send_o
);

  localparam logic [NumPlanes-1:0] AllPlanes = '1;

  // peer records
  logic [NumPeers-1:0] valid_q;
  logic [NumPeers-1:0][PeerSetW-1:0] set_q;
  logic [NumPeers-1:0][PeerWayW-1:0] way_q;
  logic [NumPeers-1:0][NumPlanes-1:0] mask_q;
  logic [NumPeers-1:0] seq_valid_q;
  logic [NumPeers-1:0] pending_q;

  // local mask and sequence
  logic [NumPlanes-1:0] local_q;
  logic [15:0] seq_q;
  logic change;

  assign change = local_up_i != local_q;
  assign local_mask_o = local_q;
  assign local_seq_o = seq_q;
  assign local_rise_o = (local_up_i & ~local_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_q <= '0;
      seq_q   <= '0;
    end else if (change) begin
      local_q <= local_up_i;
      seq_q   <= seq_q + 1'b1;
    end
  end

  // plane events, one per changed plane
  logic [NumPlanes-1:0] down_pend_q;
  logic [NumPlanes-1:0] up_pend_q;
  logic [NumPlanes-1:0] down_take;
  logic [NumPlanes-1:0] up_take;
  logic down_found;
  logic up_found;
  logic [PlaneIdxW-1:0] down_idx;
  logic [PlaneIdxW-1:0] up_idx;

  lug_lowest_set #(
      .Width(NumPlanes)
  ) u_down (
      .in_i   (down_pend_q),
      .found_o(down_found),
      .idx_o  (down_idx[$clog2(NumPlanes)-1:0])
  );

  lug_lowest_set #(
      .Width(NumPlanes)
  ) u_up (
      .in_i   (up_pend_q),
      .found_o(up_found),
      .idx_o  (up_idx[$clog2(NumPlanes)-1:0])
  );

  if (PlaneIdxW > $clog2(NumPlanes)) begin : g_idx_pad
    assign down_idx[PlaneIdxW-1:$clog2(NumPlanes)] = '0;
    assign up_idx[PlaneIdxW-1:$clog2(NumPlanes)]   = '0;
  end

  assign plane_evt_valid_o = down_found || up_found;

  always_comb begin
    plane_evt_o = '0;
    plane_evt_o.info = 12'(local_q);
    down_take = '0;
    up_take = '0;
    if (down_found) begin
      plane_evt_o.code  = EvtPlaneDown;
      plane_evt_o.index = 16'(down_idx);
      down_take         = plane_evt_ready_i ? (NumPlanes'(1) << down_idx) : '0;
    end else begin
      plane_evt_o.code  = EvtPlaneUp;
      plane_evt_o.index = 16'(up_idx);
      up_take           = (plane_evt_ready_i && up_found) ? (NumPlanes'(1) << up_idx) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_pend_q <= '0;
      up_pend_q   <= '0;
    end else begin
      down_pend_q <= (down_pend_q & ~down_take) | (change ? (local_q & ~local_up_i) : '0);
      up_pend_q   <= (up_pend_q & ~up_take) | (change ? (local_up_i & ~local_q) : '0);
    end
  end

  // lookups
  logic [PeerW-1:0] mask_peer;
  assign mask_peer = mask_peer_i[PeerW-1:0];
  assign mask_o = (32'(mask_peer_i) < NumPeers && valid_q[mask_peer]) ? mask_q[mask_peer] : AllPlanes;

  // set records are not reset, so a peer never inserted reads set 0
  assign loc_set_o = valid_q[loc_peer_i] ? set_q[loc_peer_i] : '0;
  assign info_valid_o = valid_q[info_peer_i];
  assign info_way_o = way_q[info_peer_i];
  assign info_mask_o = mask_q[info_peer_i];
  assign info_seq_valid_o = seq_valid_q[info_peer_i];
  assign info_pending_o = pending_q[info_peer_i];

  always_comb begin
    for (int unsigned w = 0; w < PeerWays; w++) begin
      check_live_o[w] = valid_q[check_peer_i[w]] && set_q[check_peer_i[w]] == check_set_i &&
          way_q[check_peer_i[w]] == PeerWayW'(w);
    end
  end

  // port status rounds: every pending peer once per round, a round per interval
  logic active_q;
  logic stale_q;
  logic catch_up_q;
  logic insert_seen_q;
  logic [NumPeers-1:0] unsent_q;
  logic [NumPeers-1:0] cand_pool;
  logic [PeerW:0] cursor_q;
  logic [TickW-1:0] next_round_q;
  logic cand_valid_q;
  logic [PeerW-1:0] cand_q;
  logic [NumPeers-1:0] above_cursor;
  logic cand_found;
  logic [PeerW-1:0] cand_idx;
  logic round_due;
  logic round_end;
  logic round_start;
  logic [TickW-1:0] round_wait;

  always_comb begin
    for (int unsigned p = 0; p < NumPeers; p++) begin
      above_cursor[p] = (PeerW + 1)'(p) >= cursor_q;
    end
  end

  // a peer added during a round that the cursor may have passed is sent in a
  // catch-up pass over the added peers only, so the others are not sent twice
  assign cand_pool = pending_q & above_cursor & (catch_up_q ? unsent_q : '1);

  lug_lowest_set #(
      .Width(NumPeers)
  ) u_cand (
      .in_i   (cand_pool),
      .found_o(cand_found),
      .idx_o  (cand_idx)
  );

  assign round_wait  = tick_count_i - next_round_q;
  assign round_due   = !round_wait[TickW-1];
  assign round_end   = active_q && !stale_q && !cand_valid_q;
  assign round_start = change || (!active_q && round_due && pending_q != '0);

  assign ps_valid_o  = active_q && !stale_q && cand_valid_q && !change;
  assign ps_peer_o   = cand_q;

  logic [NumPlanes-1:0] shared_planes;
  logic [NumPlanes-1:0] send_planes;
  logic plane_found;
  logic [$clog2(NumPlanes)-1:0] plane_idx;

  assign shared_planes = local_q & mask_q[cand_q];
  assign send_planes   = (shared_planes != '0) ? shared_planes : local_q;

  lug_lowest_set #(
      .Width(NumPlanes)
  ) u_plane (
      .in_i   (send_planes),
      .found_o(plane_found),
      .idx_o  (plane_idx)
  );

  assign ps_plane_o = PlaneIdxW'(plane_idx);
  assign ps_send_o  = plane_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      stale_q       <= 1'b1;
      catch_up_q    <= 1'b0;
      insert_seen_q <= 1'b0;
      cursor_q      <= '0;
      next_round_q  <= '0;
      cand_valid_q  <= 1'b0;
      cand_q        <= '0;
    end else begin
      cand_valid_q <= cand_found;
      cand_q       <= cand_idx;
      stale_q      <= 1'b0;
      if (insert_valid_i && active_q) begin
        insert_seen_q <= 1'b1;
      end

      if (round_start) begin
        active_q      <= 1'b1;
        catch_up_q    <= 1'b0;
        insert_seen_q <= 1'b0;
        cursor_q      <= '0;
        stale_q       <= 1'b1;
      end else if (ps_take_i) begin
        cursor_q <= {1'b0, cand_q} + 1'b1;
        stale_q  <= 1'b1;
      end else if (round_end && (insert_seen_q || insert_valid_i)) begin
        catch_up_q    <= 1'b1;
        insert_seen_q <= 1'b0;
        cursor_q      <= '0;
        stale_q       <= 1'b1;
      end else if (round_end) begin
        active_q     <= 1'b0;
        catch_up_q   <= 1'b0;
        next_round_q <= tick_count_i + tick_sat(ps_interval_i);
      end else if (insert_valid_i && !active_q) begin
        next_round_q <= tick_count_i;
      end
    end
  end

  // added peers not yet sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q <= '0;
    end else begin
      if (ps_take_i) begin
        unsent_q[cand_q] <= 1'b0;
      end
      if (remove_valid_i) begin
        unsent_q[remove_peer_i] <= 1'b0;
      end
      if (insert_valid_i) begin
        unsent_q[insert_peer_i] <= 1'b1;
      end
    end
  end

  // record updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      seq_valid_q <= '0;
      pending_q   <= '0;
    end else begin
      if (change) begin
        pending_q <= valid_q;
      end
      if (reply_valid_i && reply_seq_i == seq_q && !change) begin
        pending_q[reply_peer_i] <= 1'b0;
      end
      if (apply_valid_i) begin
        seq_valid_q[apply_peer_i] <= 1'b1;
      end
      if (remove_valid_i) begin
        valid_q[remove_peer_i]   <= 1'b0;
        pending_q[remove_peer_i] <= 1'b0;
      end
      if (insert_valid_i) begin
        valid_q[insert_peer_i]     <= 1'b1;
        seq_valid_q[insert_peer_i] <= 1'b0;
        pending_q[insert_peer_i]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (apply_valid_i) begin
      mask_q[apply_peer_i] <= apply_mask_i;
    end
    if (insert_valid_i) begin
      set_q[insert_peer_i]  <= insert_set_i;
      way_q[insert_peer_i]  <= insert_way_i;
      mask_q[insert_peer_i] <= AllPlanes;
    end
  end

  `LUG_ASSERT_KNOWN(update_known, {apply_valid_i, reply_valid_i, insert_valid_i, remove_valid_i,
                                   ps_take_i})
  `LUG_ASSERT(take_when_offered, !ps_take_i || ps_valid_o)
  `LUG_ASSERT(catch_up_in_round, !catch_up_q || active_q)
  `LUG_ASSERT(one_record_update, $onehot0({apply_valid_i, insert_valid_i, remove_valid_i}))

endmodule
