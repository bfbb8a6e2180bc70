`include "lug_assert.svh"

module lug_path_cand
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input path_op_e                     kind_i,
    input logic         [    PathW-1:0] path_i,
    input logic         [          7:0] weight_i,
    input logic         [   ScoreW-1:0] score_limit_i,
    input logic         [          3:0] min_good_i,
    input logic                         avoid_valid_i,
    input logic         [    PathW-1:0] avoid_path_i,
    input path_row_t                    row_i,
    input plane_masks_t                 masks_i,
    input logic         [NumPlanes-1:0] usable_i,
    input logic         [NumPlanes-1:0] room_i,

    output logic [PathsPerProfile-1:0] valid_o,
    output logic [PathsPerProfile-1:0] usable_o,
    output logic [PathsPerProfile-1:0] selectable_o,
    output logic [PathsPerProfile-1:0] pick_mask_o,
    output logic                       recover_o,

    // the reported path's raised score and the two sides of its SKIP test
    output logic [ScoreW-1:0] raised_o,
    output logic [BoundW-1:0] skip_lhs_o,
    output logic [BoundW-1:0] skip_bound_o,
    output logic              plane_spare_o
);

  localparam int unsigned ScoreValues = 1 << ScoreW;

  // entries by plane
  logic [PathsPerProfile-1:0] on_room;

  always_comb begin
    valid_o  = '0;
    usable_o = '0;
    on_room  = '0;
    for (int unsigned k = 0; k < NumPlanes; k++) begin
      valid_o |= masks_i[k];
      if (usable_i[k]) begin
        usable_o |= masks_i[k];
      end
      if (room_i[k]) begin
        on_room |= masks_i[k];
      end
    end
  end

  // state decode
  logic [PathsPerProfile-1:0] good;
  logic [PathsPerProfile-1:0] skip;
  logic [PathsPerProfile-1:0] bad;

  always_comb begin
    for (int unsigned p = 0; p < PathsPerProfile; p++) begin
      good[p] = row_i[p].state == PathGood;
      skip[p] = row_i[p].state == PathSkip;
      bad[p]  = row_i[p].state == PathAssumedBad;
    end
  end

  assign selectable_o = (good | skip) & usable_o;

  // preference among good paths: room and not the original path first
  logic [PathsPerProfile-1:0] avoid;
  logic [PathsPerProfile-1:0] good_usable;
  logic [PathsPerProfile-1:0] pref_room;
  logic [PathsPerProfile-1:0] pref_other;
  logic [PathsPerProfile-1:0] skip_usable;

  assign avoid = avoid_valid_i ? (PathsPerProfile'(1) << avoid_path_i) : '0;
  assign good_usable = good & usable_o;
  assign pref_room = good_usable & on_room & ~avoid;
  assign pref_other = good_usable & ~avoid;
  assign skip_usable = skip & usable_o;

  // lowest score among usable skip paths
  // The lowest score is kept one-hot and never encoded, because an index
  // would only be decoded again to select its paths.
  logic [ScoreValues-1:0] score_hit;
  logic [ScoreValues-1:0] score_first;
  logic [ScoreValues-1:0][PathsPerProfile-1:0] score_mask;
  logic min_found;
  logic [PathsPerProfile-1:0] min_mask;

  always_comb begin
    for (int unsigned v = 0; v < ScoreValues; v++) begin
      for (int unsigned p = 0; p < PathsPerProfile; p++) begin
        score_mask[v][p] = skip_usable[p] && row_i[p].score == ScoreW'(v);
      end
      score_hit[v] = score_mask[v] != '0;
    end
  end

  always_comb begin
    min_mask = '0;
    for (int unsigned v = 0; v < ScoreValues; v++) begin
      score_first[v] = score_hit[v] && (score_hit & ScoreValues'((1 << v) - 1)) == '0;
      if (score_first[v]) begin
        min_mask |= score_mask[v];
      end
    end
  end

  assign min_found = score_hit != '0;

  always_comb begin
    pick_mask_o = '0;
    recover_o   = 1'b0;
    if (kind_i == PopProbe) begin
      pick_mask_o = bad & valid_o & usable_o;
    end else if (pref_room != '0) begin
      pick_mask_o = pref_room;
    end else if (pref_other != '0) begin
      pick_mask_o = pref_other;
    end else if (good_usable != '0) begin
      pick_mask_o = good_usable;
    end else if (min_found) begin
      pick_mask_o = min_mask;
      recover_o   = 1'b1;
    end
  end

  // mean of the good valid scores, and the good paths left on the reported path's plane
  logic [PathsPerProfile-1:0] good_valid;
  logic [PathsPerProfile-1:0] same_plane;
  logic [ScoreSumW-1:0] score_sum;
  logic [CountW-1:0] good_count;
  logic [CountW-1:0] plane_good;
  logic [ScoreW-1:0] score_old;
  logic [2:0] raise;
  logic [ScoreW:0] raise_sum;

  assign good_valid = good & valid_o;

  always_comb begin
    same_plane = '0;
    for (int unsigned k = 0; k < NumPlanes; k++) begin
      if (masks_i[k][path_i]) begin
        same_plane |= masks_i[k];
      end
    end
  end

  assign score_sum = score_total(row_i, good_valid);
  assign good_count = count_ones(good_valid);
  assign plane_good = count_ones(good_valid & same_plane);
  assign plane_spare_o = plane_good > CountW'(min_good_i);

  // the raise is the weight, at least 1 and at most RaiseMax
  assign score_old = row_i[path_i].score;
  assign raise = (weight_i == '0) ? 3'd1 : (weight_i > 8'(RaiseMax)) ? 3'(RaiseMax) : 3'(weight_i);
  assign raise_sum = {1'b0, score_old} + (ScoreW + 1)'(raise);
  assign raised_o = raise_sum[ScoreW] ? ScoreMax : raise_sum[ScoreW-1:0];

  // raised * N > sum after the raise + limit * N, rewritten for the sum before
  // it; the two sides are only meaningful for a good valid reported path
  assign skip_lhs_o = BoundW'(raised_o) * BoundW'(good_count - 1'b1) + BoundW'(score_old);
  assign skip_bound_o = BoundW'(score_sum) + BoundW'(score_limit_i) * BoundW'(good_count);

  `LUG_ASSERT_COMB(recover_only_without_good, $isunknown({row_i, masks_i, usable_i})
                   || !recover_o || good_usable == '0)
  `LUG_ASSERT_COMB(pick_is_usable, $isunknown({kind_i, row_i, masks_i, usable_i})
                   || (pick_mask_o & ~usable_o) == '0)

endmodule
