`include "lug_assert.svh"

module lug_lowest_set #(
    parameter  int unsigned Width = 8,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [Width-1:0] in_i,
    output logic             found_o,
    output logic [ IdxW-1:0] idx_o
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 0;
  localparam int unsigned Leaves = 1 << Levels;

  // pairwise tree, node n of level l covers leaves n*2^l to (n+1)*2^l-1
  logic [Levels:0][Leaves-1:0] node_found;
  logic [Levels:0][Leaves-1:0][IdxW-1:0] node_idx;

  for (genvar n = 0; n < Leaves; n++) begin : g_leaf
    if (n < Width) begin : g_input
      assign node_found[0][n] = in_i[n];
    end else begin : g_pad
      assign node_found[0][n] = 1'b0;
    end
    assign node_idx[0][n] = '0;
  end

  for (genvar l = 1; l <= Levels; l++) begin : g_level
    for (genvar n = 0; n < Leaves; n++) begin : g_node
      if (n < (Leaves >> l)) begin : g_pick
        logic left_found;
        logic [IdxW-1:0] left_idx;
        logic [IdxW-1:0] right_idx;

        assign left_found = node_found[l-1][2*n];
        assign left_idx = node_idx[l-1][2*n];
        assign right_idx = node_idx[l-1][2*n+1];
        assign node_found[l][n] = left_found || node_found[l-1][2*n+1];
        // the upper index bits above this level stay zero
        assign node_idx[l][n] = left_found ? left_idx : (right_idx | IdxW'(1 << (l - 1)));
      end else begin : g_unused
        assign node_found[l][n] = 1'b0;
        assign node_idx[l][n]   = '0;
      end
    end
  end

  assign found_o = node_found[Levels][0];
  assign idx_o   = node_idx[Levels][0];

  `LUG_ASSERT_COMB(found_any, $isunknown(in_i) || found_o == (in_i != '0))
  `LUG_ASSERT_COMB(idx_lowest, $isunknown(in_i)
                   || !found_o || (in_i[idx_o] && (in_i & ((Width'(1) << idx_o) - 1'b1)) == '0))

endmodule
