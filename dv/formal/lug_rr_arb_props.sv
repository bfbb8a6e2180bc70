`include "lug_formal.svh"

// Bound into lug_rr_arb. A requester that keeps its request is granted
// before more than N-1 advances go to others.
module lug_rr_arb_props #(
    parameter  int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic            advance_i,
    input logic [   N-1:0] gnt_o,
    input logic [IdxW-1:0] gnt_idx_o,
    input logic            gnt_valid_o
);

  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0][WaitW-1:0] passed_q;

  // advances won by others while each request stays up
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[i] <= '0;
      end else if (!req_i[i] || (advance_i && gnt_o[i])) begin
        passed_q[i] <= '0;
      end else if (advance_i && passed_q[i] != WaitW'(N)) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end

    `LUG_PROP_ASSERT(arb_bounded_wait, 32'(passed_q[i]) < N)
  end

  `LUG_PROP_ASSUME(arb_advance_on_grant, !advance_i || gnt_valid_o)

  `LUG_PROP_ASSERT(arb_one_grant, (gnt_o & (gnt_o - 1'b1)) == '0)
  `LUG_PROP_ASSERT(arb_grant_requested, (gnt_o & ~req_i) == '0)
  `LUG_PROP_ASSERT(arb_grant_when_requested, gnt_valid_o == (req_i != '0))
  `LUG_PROP_ASSERT(arb_index_matches, !gnt_valid_o || gnt_o == N'(1) << gnt_idx_o)

endmodule

bind lug_rr_arb lug_rr_arb_props #(
    .N(N)
) u_rr_arb_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .advance_i  (advance_i),
    .gnt_o      (gnt_o),
    .gnt_idx_o  (gnt_idx_o),
    .gnt_valid_o(gnt_valid_o)
);
