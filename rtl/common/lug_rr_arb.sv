`include "lug_assert.svh"

module lug_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o
);

  logic [N-1:0] above_q;
  logic [N-1:0] above_d;
  logic [N-1:0] masked_req;
  logic masked_found;
  logic [IdxW-1:0] masked_idx;
  logic any_found;
  logic [IdxW-1:0] any_idx;

  // requesters above the last winner go first
  assign masked_req = req_i & above_q;

  lug_lowest_set #(
      .Width(N)
  ) u_masked (
      .in_i   (masked_req),
      .found_o(masked_found),
      .idx_o  (masked_idx)
  );

  lug_lowest_set #(
      .Width(N)
  ) u_any (
      .in_i   (req_i),
      .found_o(any_found),
      .idx_o  (any_idx)
  );

  assign gnt_valid_o = any_found;
  assign gnt_idx_o = masked_found ? masked_idx : any_idx;
  assign gnt_o = any_found ? N'(1) << gnt_idx_o : '0;

  assign above_d = ~(gnt_o | (gnt_o - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (advance_i && gnt_valid_o) begin
      above_q <= above_d;
    end
  end

  `LUG_ASSERT_KNOWN(control_known, {req_i, advance_i})
  `LUG_ASSERT_ONEHOT0(gnt_onehot, gnt_o)
  `LUG_ASSERT(gnt_requested, (gnt_o & ~req_i) == '0)
  `LUG_ASSERT(gnt_when_requested, gnt_valid_o == (req_i != '0))
  `LUG_ASSERT(advance_on_grant, !advance_i || gnt_valid_o)
  `LUG_ASSERT(gnt_idx_matches, !gnt_valid_o || gnt_o[gnt_idx_o])

endmodule
