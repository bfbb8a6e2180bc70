`include "lug_formal.svh"

// Bound into the tracker's entry and block allocators. Owners are the PSNs
// or QPs that hold an index between its allocation and its free.
module lug_alloc_props #(
    parameter  int unsigned Entries = 8,
    parameter  int unsigned Frees   = 1,
    localparam int unsigned IdxW    = $clog2(Entries)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       alloc_valid_o,
    input logic [   IdxW-1:0]         alloc_idx_o,
    input logic                       alloc_i,
    input logic [  Frees-1:0]         free_i,
    input logic [  Frees-1:0][IdxW-1:0] free_idx_i,
    input logic [       15:0]         used_o
);

  localparam int unsigned CountW = $clog2(Entries + 1);

  logic [Entries-1:0] owned_q;
  logic [CountW-1:0] owned_count;
  logic [1:0] starved_q;

  always_comb begin
    owned_count = '0;
    for (int i = 0; i < Entries; i++) begin
      owned_count += CountW'(owned_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      for (int lane = 0; lane < Frees; lane++) begin
        if (free_i[lane]) begin
          owned_q[free_idx_i[lane]] <= 1'b0;
        end
      end
      if (alloc_i) begin
        owned_q[alloc_idx_o] <= 1'b1;
      end
    end
  end

  // cycles in which an index is free but none is offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_q <= '0;
    end else if (alloc_valid_o || 32'(owned_count) == Entries) begin
      starved_q <= '0;
    end else if (starved_q != '1) begin
      starved_q <= starved_q + 1'b1;
    end
  end

  // the engine allocates only what is offered and frees only what it holds
  `LUG_PROP_ASSUME(alloc_env_when_offered, !alloc_i || alloc_valid_o)
  `LUG_PROP_ASSUME(alloc_env_free_owned, !free_i[0] || owned_q[free_idx_i[0]])
  if (Frees > 1) begin : g_second_free
    `LUG_PROP_ASSUME(alloc_env_free_owned_1, !free_i[1] || owned_q[free_idx_i[1]])
    `LUG_PROP_ASSUME(alloc_env_frees_distinct,
                     !(free_i[0] && free_i[1]) || free_idx_i[0] != free_idx_i[1])
  end

  // a freed index comes back once the free list has read it out, two cycles
  `LUG_PROP_ASSERT(alloc_exclusive, !alloc_valid_o || !owned_q[alloc_idx_o])
  `LUG_PROP_ASSERT(alloc_used_counts, 32'(used_o) == 32'(owned_count))
  `LUG_PROP_ASSERT(alloc_nothing_lost, starved_q < 2'd3)

endmodule
