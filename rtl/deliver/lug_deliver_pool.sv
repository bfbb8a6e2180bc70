`include "lug_assert.svh"

module lug_deliver_pool
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // front of the free pool; take_i blocks leave from index 0
    output logic [WinSlots-1:0][BlkW-1:0] stash_o,
    output logic [  StashW-1:0]           stash_count_o,
    input  logic [  StashW-1:0]           take_i,

    // released windows, drained one block per cycle
    input  logic        release_valid_i,
    input  dl_release_t release_i,
    output logic        release_room_o,

    output logic [PoolCountW-1:0] free_o,
    output logic [PoolCountW-1:0] used_o
);

  localparam int unsigned ReleaseDepth = 6;
  localparam int unsigned InFlight = 3;

  // never-used blocks come from a counter, so reset needs no pass over the list
  logic [PoolCountW-1:0] fresh_q;
  logic fresh_left;
  logic list_valid;
  logic [BlkW-1:0] list_blk;
  logic list_pop;
  logic list_push;
  logic list_push_ready;
  logic [BlkW-1:0] drain_blk;

  assign fresh_left = 32'(fresh_q) < NumBlocks;

  lug_fifo_ram #(
      .Depth(NumBlocks),
      .Width(BlkW)
  ) u_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(list_push),
      .push_ready_o(list_push_ready),
      .push_data_i (drain_blk),
      .pop_valid_o (list_valid),
      .pop_ready_i (list_pop),
      .pop_data_o  (list_blk),
      /* verilator lint_off PINCONNECTEMPTY */  /* the used count covers the list */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // stash: the blocks an arrival may take at once
  logic [WinSlots-1:0][BlkW-1:0] stash_q;
  logic [StashW-1:0] count_q;
  logic [StashW-1:0] kept;
  logic refill;
  logic [BlkW-1:0] refill_blk;

  assign kept = count_q - take_i;
  assign refill = (list_valid || fresh_left) && 32'(kept) < WinSlots;
  assign refill_blk = list_valid ? list_blk : BlkW'(fresh_q);
  assign list_pop = refill && list_valid;
  assign stash_o = stash_q;
  assign stash_count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      fresh_q <= '0;
    end else begin
      count_q <= kept + StashW'(refill);
      if (refill && !list_valid) begin
        fresh_q <= fresh_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < WinSlots; i++) begin
      if (32'(i) + 32'(take_i) < WinSlots) begin
        stash_q[i] <= stash_q[WinSlotW'(32'(i)+32'(take_i))];
      end
      if (refill && StashW'(i) == kept) begin
        stash_q[i] <= refill_blk;
      end
    end
  end

  // release queue and drain
  logic release_ready;
  logic head_valid;
  dl_release_t head;
  logic head_pop;
  logic drain_valid_q;
  dl_release_t drain_q;
  logic drain_found;
  logic [WinSlotW-1:0] drain_idx;
  logic [$clog2(ReleaseDepth+1)-1:0] release_count;
  logic [WinSlots-1:0] drain_rest;

  lug_fifo #(
      .Depth(ReleaseDepth),
      .Width($bits(dl_release_t))
  ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(release_valid_i && release_ready),
      .push_ready_o(release_ready),
      .push_data_i (release_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (release_count)
  );

  assign release_room_o = 32'(release_count) + InFlight <= ReleaseDepth;

  lug_lowest_set #(
      .Width(WinSlots)
  ) u_drain_pick (
      .in_i   (drain_q.mask),
      .found_o(drain_found),
      .idx_o  (drain_idx)
  );

  assign drain_blk  = drain_q.map[drain_idx];
  assign list_push  = drain_valid_q && drain_found;
  assign drain_rest = drain_q.mask & ~(WinSlots'(1) << drain_idx);
  assign head_pop   = head_valid && (!drain_valid_q || drain_rest == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
    end else if (head_pop) begin
      drain_valid_q <= 1'b1;
    end else if (drain_rest == '0) begin
      drain_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      drain_q <= head;
    end else if (drain_valid_q) begin
      drain_q.mask <= drain_rest;
    end
  end

  // occupancy: a released block counts as used until it is back in the list
  logic [PoolCountW-1:0] used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + PoolCountW'(take_i) - PoolCountW'(list_push);
    end
  end

  assign used_o = used_q;
  assign free_o = PoolCountW'(NumBlocks) - used_q;

  `LUG_ASSERT_KNOWN(control_known, {release_valid_i, take_i})
  `LUG_ASSERT(take_available, take_i <= count_q)
  `LUG_ASSERT(release_accepted, !release_valid_i || release_ready)
  `LUG_ASSERT(release_nonempty, !release_valid_i || release_i.mask != '0)
  `LUG_ASSERT(list_never_full, !list_push || list_push_ready)
  `LUG_ASSERT(used_in_range, 32'(used_q) <= NumBlocks)
  `LUG_ASSERT(stash_in_range, 32'(count_q) <= WinSlots)
  `LUG_COVER(pool_empty, 32'(used_q) == NumBlocks)

endmodule
