`include "lug_formal.svh"

// Bound into the delivery layer's block pool. A block is held from the cycle
// it leaves the stash until its release has drained back into the free list.
module lug_deliver_pool_props #(
    parameter  int unsigned Blocks = 8,
    parameter  int unsigned Slots  = 4,
    localparam int unsigned BlkW   = (Blocks > 1) ? $clog2(Blocks) : 1,
    localparam int unsigned StashW = $clog2(Slots + 1),
    localparam int unsigned UsedW  = BlkW + 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [Slots-1:0][ BlkW-1:0] stash_o,
    input logic [  StashW-1:0]         stash_count_o,
    input logic [  StashW-1:0]         take_i,
    input logic                        release_valid_i,
    input logic [Slots-1:0][ BlkW-1:0] release_map_i,
    input logic [   Slots-1:0]         release_mask_i,
    input logic                        release_room_o,
    input logic                        list_push,
    input logic [  StashW-1:0]         list_pops,
    input logic [    BlkW-1:0]         drain_blk,
    input logic [   UsedW-1:0]         fresh_q,
    input logic [   UsedW-1:0]         used_o
);

  localparam int unsigned CountW = $clog2(Blocks + 1);

  logic [Blocks-1:0] held_q;
  logic [Blocks-1:0] released_q;
  logic [CountW-1:0] held_count;
  logic [CountW-1:0] listed_q;
  logic [Blocks-1:0] taken;
  logic [Blocks-1:0] posted;
  logic [2:0] starved_q;
  logic [StashW-1:0] count_seen_q;

  always_comb begin
    held_count = '0;
    for (int i = 0; i < Blocks; i++) begin
      held_count += CountW'(held_q[i]);
    end
  end

  always_comb begin
    taken  = '0;
    posted = '0;
    for (int i = 0; i < Slots; i++) begin
      if (32'(i) < 32'(take_i)) begin
        taken[stash_o[i]] = 1'b1;
      end
      if (release_valid_i && release_mask_i[i]) begin
        posted[release_map_i[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      released_q <= '0;
    end else begin
      for (int i = 0; i < Blocks; i++) begin
        if (taken[i]) begin
          held_q[i] <= 1'b1;
        end
        if (posted[i]) begin
          released_q[i] <= 1'b1;
        end
        if (list_push && drain_blk == BlkW'(i)) begin
          held_q[i]     <= 1'b0;
          released_q[i] <= 1'b0;
        end
      end
    end
  end

  // blocks in the free list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
    end else begin
      listed_q <= listed_q + CountW'(list_push) - CountW'(list_pops);
    end
  end

  // cycles in which the stash neither grew nor gave a block while a free one was missing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_seen_q <= '0;
    end else begin
      count_seen_q <= stash_count_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_q <= '0;
    end else if (take_i != '0 || stash_count_o != count_seen_q || 32'(stash_count_o) == Slots ||
                 32'(stash_count_o) + 32'(held_count) == Blocks) begin
      starved_q <= '0;
    end else if (starved_q != '1) begin
      starved_q <= starved_q + 1'b1;
    end
  end

  // the delivery layer takes only stashed blocks and releases only what it holds
  `LUG_PROP_ASSUME(pool_env_take_stashed, take_i <= stash_count_o)
  `LUG_PROP_ASSUME(pool_env_release_room, !release_valid_i || release_room_o)
  `LUG_PROP_ASSUME(pool_env_release_nonempty, !release_valid_i || release_mask_i != '0)
  for (genvar i = 0; i < Slots; i++) begin : g_release
    `LUG_PROP_ASSUME(pool_env_release_held,
                     !(release_valid_i && release_mask_i[i]) ||
                     (held_q[release_map_i[i]] && !released_q[release_map_i[i]]))
    for (genvar j = i + 1; j < Slots; j++) begin : g_other
      `LUG_PROP_ASSUME(pool_env_release_distinct,
                       !(release_valid_i && release_mask_i[i] && release_mask_i[j]) ||
                       release_map_i[i] != release_map_i[j])
    end
  end

  // stashed blocks are free and distinct
  for (genvar i = 0; i < Slots; i++) begin : g_stash
    `LUG_PROP_ASSERT(pool_stash_free,
                     32'(i) >= 32'(stash_count_o) || !held_q[stash_o[i]])
    for (genvar j = i + 1; j < Slots; j++) begin : g_other
      `LUG_PROP_ASSERT(pool_stash_distinct,
                       32'(j) >= 32'(stash_count_o) || stash_o[i] != stash_o[j])
    end
  end

  `LUG_PROP_ASSERT(pool_free_released, !list_push || released_q[drain_blk])
  `LUG_PROP_ASSERT(pool_used_counts, 32'(used_o) == 32'(held_count))
  `LUG_PROP_ASSERT(pool_conserved,
                   32'(held_count) + 32'(stash_count_o) + 32'(listed_q) +
                   (Blocks - 32'(fresh_q)) == Blocks)
  `LUG_PROP_ASSERT(pool_nothing_lost, starved_q < 3'd4)

endmodule
