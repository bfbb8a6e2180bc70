`include "lug_assert.svh"

module lug_path_exec
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input logic     valid_i,
    input path_op_t op_i,
    input logic     live_i,
    input logic     known_i,
    input logic     gate_listed_i,
    input logic     probe_listed_i,

    input path_row_t                           row_i,
    input path_meta_t                          meta_i,
    input plane_counts_t                       stats_i,
    input plane_counts_t                       stats_inc_i,
    input plane_masks_t                        masks_i,
    input logic          [PathsPerProfile-1:0] valid_mask_i,
    input logic          [PathsPerProfile-1:0] usable_i,
    input logic          [PathsPerProfile-1:0] selectable_i,
    input logic          [PathsPerProfile-1:0] pick_mask_i,
    input logic                                recover_i,
    input logic          [         ScoreW-1:0] raised_i,
    input logic          [         BoundW-1:0] skip_lhs_i,
    input logic          [         BoundW-1:0] skip_bound_i,
    input logic                                plane_spare_i,
    // the threshold and the plane minimum act in stage 2
    /* verilator lint_off UNUSEDSIGNAL */
    input prof_set_t                           set_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // port status update received, and its sender's record
    input logic [NumPlanes-1:0] rx_mask_i,
    input logic [         15:0] rx_seq_i,
    input logic [         15:0] local_seq_i,
    input logic                 hit_i,
    input logic [    PeerW-1:0] hit_peer_i,
    input logic [NumPlanes-1:0] hit_mask_i,
    input logic                 hit_seq_valid_i,
    input logic [         15:0] hit_seq_i,
    input logic [         15:0] miss_tag_i,

    // configuration writes to per-QP rows
    input logic                 cfg_write_i,
    input logic [CfgTableW-1:0] cfg_table_i,
    input logic [  CfgRowW-1:0] cfg_wdata_i,

    output logic          row_we_o,
    output path_row_t     row_o,
    output logic          meta_we_o,
    output path_meta_t    meta_o,
    output logic          stats_we_o,
    output plane_counts_t stats_o,

    output logic [    PathW-1:0] pick_o,
    output logic [PlaneIdxW-1:0] plane_o,
    output logic                 no_path_o,
    output logic                 ev_read_o,

    output logic gate_push_o,
    output logic gate_open_o,
    output logic closed_push_o,
    output logic gate_listed_clr_o,
    output logic probe_push_o,
    output logic probe_listed_clr_o,
    output logic live_set_o,
    output logic live_clr_o,
    output logic known_set_o,

    output logic evt_push_o,
    output evt_t evt_o,
    output logic ctrl_push_o,

    output logic apply_o,
    output logic reply_o,
    output logic seq_we_o,
    output logic walk_o,

    output logic [NumTotals-1:0] count_o
);

  localparam int unsigned PlaneSelW = (NumPlanes > 1) ? $clog2(NumPlanes) : 1;

  // rotating pick from the QP's pointer
  logic [PathW-1:0] ptr;
  logic [PathsPerProfile-1:0] upper_mask;
  logic upper_found;
  logic [PathW-1:0] upper_idx;
  logic any_found;
  logic [PathW-1:0] any_idx;
  logic [PathW-1:0] pick;
  logic [PathsPerProfile-1:0] upper_first;
  logic [PathsPerProfile-1:0] any_first;
  logic [PathsPerProfile-1:0] pick_bit;
  logic wrap;

  assign ptr = (op_i.kind == PopProbe) ? meta_i.probe_ptr : meta_i.ptr;
  assign upper_mask = pick_mask_i & ~((PathsPerProfile'(1) << ptr) - 1'b1);

  lug_lowest_set #(
      .Width(PathsPerProfile)
  ) u_upper (
      .in_i   (upper_mask),
      .found_o(upper_found),
      .idx_o  (upper_idx)
  );

  lug_lowest_set #(
      .Width(PathsPerProfile)
  ) u_any (
      .in_i   (pick_mask_i),
      .found_o(any_found),
      .idx_o  (any_idx)
  );

  assign pick = upper_found ? upper_idx : any_idx;
  assign pick_o = pick;

  // The row update, the plane and the rotation end use the pick one-hot, so
  // they need not wait for its index to be encoded and decoded again.
  assign upper_first = upper_mask & (~upper_mask + 1'b1);
  assign any_first = pick_mask_i & (~pick_mask_i + 1'b1);
  assign pick_bit = upper_found ? upper_first : any_first;
  assign wrap = !upper_found || pick_bit[PathsPerProfile-1];

  always_comb begin
    plane_o = '0;
    for (int unsigned k = 0; k < NumPlanes; k++) begin
      if ((masks_i[k] & pick_bit) != '0) begin
        plane_o = PlaneIdxW'(k);
      end
    end
  end

  // Rotations of a new QP start at its index modulo the profile's span, so
  // QPs served in turn spread over the planes from their first packet. A QP
  // whose context was never written starts at 0, because its meta row and
  // so its profile are not yet defined.
  logic [PathW-1:0] start_span;

  always_comb begin
    for (int unsigned b = 0; b < PathW; b++) begin
      start_span[b] = |(valid_mask_i >> (1 << b));
    end
  end

  // one rotation ends: skips count down and expired ones return to good
  path_row_t rotated;

  always_comb begin
    for (int unsigned p = 0; p < PathsPerProfile; p++) begin
      rotated[p] = row_i[p];
      if (row_i[p].state == PathSkip) begin
        if (row_i[p].score <= ScoreW'(1)) begin
          rotated[p].state = PathGood;
          rotated[p].score = '0;
        end else begin
          rotated[p].score = row_i[p].score - 1'b1;
        end
      end
    end
  end

  // per-path updates
  path_entry_t entry;
  path_entry_t scored;
  path_entry_t lost;
  path_entry_t written;
  // path profile and peer only
  /* verilator lint_off UNUSEDSIGNAL */
  qpc_t qpc_written;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ScoreW-1:0] score_lower;
  logic scored_path;
  logic sack;
  logic [DecayW-1:0] sacks_next;
  logic decay_step;
  path_row_t event_row;
  path_row_t decayed;
  logic [LossW:0] loss_sum;
  logic [LossW-1:0] loss_new;
  logic score_skip;
  logic loss_bad;
  logic [PathsPerProfile-1:0] bad_valid;
  logic [PathsPerProfile-1:0] path_bit;
  logic [PathsPerProfile-1:0] selectable_after;
  logic peer_newer;

  assign entry = row_i[op_i.path];
  assign path_bit = PathsPerProfile'(1) << op_i.path;
  // reports move only good paths that are valid entries of the profile
  assign scored_path = entry.state == PathGood && valid_mask_i[op_i.path];
  assign score_lower = (entry.score == '0) ? '0 : entry.score - 1'b1;

  // raised score above the QP's mean by the threshold, summed in stage 2
  assign score_skip = skip_lhs_i > skip_bound_i && plane_spare_i;
  assign loss_sum = {1'b0, entry.loss} + 1'b1;
  assign loss_new = loss_sum[LossW] ? '1 : loss_sum[LossW-1:0];
  assign loss_bad = set_i.loss_limit != '0 && loss_new >= set_i.loss_limit;
  assign written = path_entry_t'(cfg_wdata_i[$bits(path_entry_t)-1:0]);
  assign qpc_written = qpc_t'(cfg_wdata_i[$bits(qpc_t)-1:0]);
  assign peer_newer = !hit_seq_valid_i || seq_newer(rx_seq_i, hit_seq_i);

  always_comb begin
    scored = entry;
    if (scored_path) begin
      if (score_skip) begin
        scored.state = PathSkip;
        scored.score = (set_i.skip_rotations == '0) ? ScoreW'(1) : set_i.skip_rotations;
      end else begin
        scored.score = raised_i;
      end
    end
  end

  always_comb begin
    lost = entry;
    if (entry.state == PathGood || entry.state == PathSkip) begin
      if (loss_bad) begin
        lost = '{state: PathAssumedBad, loss: '0, score: '0};
      end else begin
        lost.loss = loss_new;
      end
    end
  end

  // every SACK counts toward the QP's next decay step
  assign sack = op_i.evt_kind == PathEvtEcn || op_i.evt_kind == PathEvtClean;
  assign sacks_next = meta_i.sacks + 1'b1;
  assign decay_step = set_i.decay_sacks != '0 && sacks_next >= set_i.decay_sacks;

  always_comb begin
    event_row = row_i;
    case (op_i.evt_kind)
      PathEvtEcn, PathEvtTrim: begin
        event_row[op_i.path] = scored;
      end
      PathEvtClean: begin
        if (scored_path) begin
          event_row[op_i.path].score = score_lower;
        end
      end
      PathEvtTimeout: begin
        event_row[op_i.path] = lost;
      end
      default: begin
        event_row[op_i.path].loss = '0;
      end
    endcase
  end

  always_comb begin
    for (int unsigned p = 0; p < PathsPerProfile; p++) begin
      decayed[p] = event_row[p];
      if (event_row[p].state == PathGood && event_row[p].score != '0) begin
        decayed[p].score = event_row[p].score - 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < PathsPerProfile; p++) begin
      bad_valid[p] = row_i[p].state == PathAssumedBad && valid_mask_i[p];
    end
  end

  // decisions
  always_comb begin
    row_we_o = 1'b0;
    row_o = row_i;
    meta_we_o = 1'b0;
    meta_o = meta_i;
    stats_we_o = 1'b0;
    stats_o = stats_i;
    no_path_o = 1'b0;
    ev_read_o = 1'b0;
    gate_push_o = 1'b0;
    gate_open_o = 1'b0;
    closed_push_o = 1'b0;
    gate_listed_clr_o = 1'b0;
    probe_push_o = 1'b0;
    probe_listed_clr_o = 1'b0;
    live_set_o = 1'b0;
    live_clr_o = 1'b0;
    known_set_o = 1'b0;
    evt_push_o = 1'b0;
    evt_o = '{code: EvtPathBad, info: 12'(op_i.path), index: 16'(op_i.qp)};
    ctrl_push_o = 1'b0;
    apply_o = 1'b0;
    reply_o = 1'b0;
    seq_we_o = 1'b0;
    walk_o = 1'b0;
    count_o = '0;
    selectable_after = selectable_i;

    if (valid_i) begin
      case (op_i.kind)
        PopCmd: begin
          if (op_i.cmd_kind == CmdErr || op_i.cmd_kind == CmdRelease) begin
            count_o[TotMarker] = 1'b1;
          end else if (!live_i) begin
            no_path_o = 1'b1;
            count_o[TotNoPath] = 1'b1;
          end else if (any_found) begin
            row_we_o = 1'b1;
            meta_we_o = 1'b1;
            stats_we_o = 1'b1;
            ev_read_o = 1'b1;
            count_o[TotCmd] = 1'b1;
            if (wrap) begin
              row_o = rotated;
            end
            if (recover_i) begin
              for (int unsigned p = 0; p < PathsPerProfile; p++) begin
                if (pick_bit[p]) begin
                  row_o[p].state = PathGood;
                  row_o[p].score = '0;
                end
              end
              count_o[TotSkipRecover] = 1'b1;
            end
            meta_o.ptr = pick + 1'b1;
            stats_o[plane_o[PlaneSelW-1:0]] = stats_inc_i[plane_o[PlaneSelW-1:0]];
            // a path again after the gate closed: commands in flight reopen it
            if (meta_i.closed) begin
              meta_o.closed = 1'b0;
              gate_push_o = 1'b1;
              gate_open_o = 1'b1;
              count_o[TotGateOpen] = 1'b1;
            end
          end else begin
            no_path_o = 1'b1;
            count_o[TotNoPath] = 1'b1;
            if (!meta_i.closed) begin
              meta_we_o = 1'b1;
              meta_o.closed = 1'b1;
              gate_push_o = 1'b1;
              count_o[TotGateClose] = 1'b1;
              closed_push_o = !gate_listed_i;
            end
          end
        end

        PopEvt: begin
          if (live_i) begin
            row_we_o = 1'b1;
            row_o = (sack && decay_step) ? decayed : event_row;
            if (sack) begin
              meta_we_o = 1'b1;
              meta_o.sacks = decay_step ? '0 : sacks_next;
            end
            case (op_i.evt_kind)
              PathEvtEcn, PathEvtTrim: begin
                count_o[TotSkip] = scored_path && score_skip;
              end
              PathEvtTimeout: begin
                if (lost.state == PathAssumedBad && entry.state != PathAssumedBad) begin
                  count_o[TotAssumedBad] = 1'b1;
                  evt_push_o = 1'b1;
                  probe_push_o = !probe_listed_i;
                end
              end
              default: begin
              end
            endcase
          end
        end

        PopProbe: begin
          if (!live_i || bad_valid == '0) begin
            probe_listed_clr_o = 1'b1;
          end else begin
            probe_push_o = 1'b1;
            if (any_found) begin
              meta_we_o = 1'b1;
              meta_o.probe_ptr = pick + 1'b1;
              ev_read_o = 1'b1;
              ctrl_push_o = 1'b1;
              count_o[TotProbeSent] = 1'b1;
            end
          end
        end

        PopProbeReply: begin
          // a QP out of ready keeps its gate, which QpReady reopens
          if (entry.state == PathAssumedBad) begin
            row_we_o = 1'b1;
            row_o[op_i.path] = PathReset;
            evt_push_o = 1'b1;
            evt_o.code = EvtPathGood;
            count_o[TotProbeReply] = 1'b1;
            selectable_after = selectable_i | (path_bit & usable_i);
            if (live_i && meta_i.closed && selectable_after != '0) begin
              meta_we_o = 1'b1;
              meta_o.closed = 1'b0;
              gate_push_o = 1'b1;
              gate_open_o = 1'b1;
              count_o[TotGateOpen] = 1'b1;
            end
          end
        end

        PopWalk: begin
          if (!live_i || !meta_i.closed) begin
            gate_listed_clr_o = 1'b1;
          end else if (selectable_i != '0) begin
            meta_we_o = 1'b1;
            meta_o.closed = 1'b0;
            gate_push_o = 1'b1;
            gate_open_o = 1'b1;
            gate_listed_clr_o = 1'b1;
            count_o[TotGateOpen] = 1'b1;
          end else begin
            closed_push_o = 1'b1;
          end
        end

        PopQp: begin
          case (op_i.qp_state)
            QpReady: begin
              live_set_o = 1'b1;
              row_we_o = 1'b1;
              row_o = {PathsPerProfile{PathReset}};
              meta_we_o = 1'b1;
              meta_o.ptr = known_i ? op_i.qp[PathW-1:0] & start_span : '0;
              meta_o.probe_ptr = '0;
              meta_o.closed = 1'b0;
              meta_o.sacks = '0;
              stats_we_o = 1'b1;
              stats_o = '0;
            end
            QpReset: begin
              live_clr_o = 1'b1;
            end
            default: begin
            end
          endcase
        end

        PopPsRx: begin
          ctrl_push_o = 1'b1;
          evt_push_o  = 1'b1;
          if (!hit_i) begin
            evt_o = '{code: EvtPeerMiss, info: 12'(op_i.plane), index: miss_tag_i};
            count_o[TotPsUnknown] = 1'b1;
          end else if (peer_newer) begin
            apply_o = 1'b1;
            seq_we_o = 1'b1;
            walk_o = (rx_mask_i & ~hit_mask_i) != '0;
            evt_push_o = rx_mask_i != hit_mask_i;
            evt_o = '{code: EvtPortStatus, info: 12'(rx_mask_i), index: 16'(hit_peer_i)};
            count_o[TotPsApplied] = 1'b1;
          end else begin
            evt_push_o = 1'b0;
            count_o[TotPsStale] = 1'b1;
          end
        end

        PopPsReply: begin
          reply_o = 1'b1;
          count_o[TotPsAcked] = rx_seq_i == local_seq_i;
        end

        PopPsSend: begin
          ctrl_push_o = op_i.send;
          count_o[TotPsSent] = op_i.send;
        end

        PopCfg: begin
          if (cfg_write_i && op_i.rows) begin
            if (cfg_table_i == TblQpc) begin
              known_set_o = 1'b1;
              meta_we_o = 1'b1;
              meta_o.profile = qpc_written.path_profile;
              meta_o.peer = qpc_written.peer;
            end else if (cfg_table_i == TblPathState) begin
              row_we_o = 1'b1;
              row_o[op_i.path] = written;
              if (live_i && written.state == PathAssumedBad && !probe_listed_i) begin
                probe_push_o = 1'b1;
              end
              selectable_after = (selectable_i & ~path_bit) |
                  ((written.state == PathGood || written.state == PathSkip) ? (path_bit & usable_i) :
                   '0);
              if (live_i && meta_i.closed && selectable_after != '0) begin
                meta_we_o = 1'b1;
                meta_o.closed = 1'b0;
                gate_push_o = 1'b1;
                gate_open_o = 1'b1;
                count_o[TotGateOpen] = 1'b1;
              end
            end else begin
              stats_we_o = 1'b1;
              stats_o = plane_counts_t'(cfg_wdata_i[$bits(plane_counts_t)-1:0]);
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // A marker reads no rows, so its stage registers hold whatever the last
  // read left, which can be undefined. The check therefore covers only the
  // commands of a ready QP that read its rows.
  `LUG_ASSERT_COMB(
      pick_selectable, $isunknown({valid_i, op_i, row_i, pick_mask_i})
      || !valid_i || op_i.kind != PopCmd || !op_i.rows || !live_i || !any_found || pick_mask_i[pick])
  `LUG_ASSERT_COMB(
      only_good_selected, $isunknown({valid_i, op_i, row_i, pick_mask_i, recover_i})
      || !valid_i || op_i.kind != PopCmd || !any_found || !live_i || op_i.cmd_kind == CmdErr || op_i.cmd_kind == CmdRelease || row_o[pick].state == PathGood)

endmodule
