`include "lug_assert.svh"

module lug_path_cand
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_path_pkg::*;
(
    input path_op_e                     kind_i,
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
    output logic                       recover_o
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

  `LUG_ASSERT_COMB(recover_only_without_good, $isunknown({row_i, masks_i, usable_i})
                   || !recover_o || good_usable == '0)
  `LUG_ASSERT_COMB(pick_is_usable, $isunknown({kind_i, row_i, masks_i, usable_i})
                   || (pick_mask_o & ~usable_o) == '0)

endmodule
