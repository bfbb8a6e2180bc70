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
  // An operation every two cycles may take a whole window, so the stash
  // refills half a window per cycle from as many banks of the free list.
  localparam int unsigned HalfWindow = (WinSlots > 1) ? WinSlots / 2 : 1;
  localparam int unsigned Lanes = (HalfWindow < NumBlocks) ? HalfWindow : NumBlocks;
  localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);
  localparam int unsigned BankDepth = NumBlocks / Lanes;
  localparam int unsigned ExtSlots = 2 * WinSlots;

  if (BankDepth * Lanes != NumBlocks || (Lanes & (Lanes - 1)) != 0) begin : g_bank_check
    $error("lug_deliver_pool: %0d blocks do not divide over %0d banks", NumBlocks, Lanes);
  end

  function automatic logic [LaneW-1:0] lane_after(input logic [LaneW-1:0] lane,
                                                  input int unsigned steps);
    return LaneW'((32'(lane) + steps) % Lanes);
  endfunction

  // free list, striped over the banks in push order
  logic list_push;
  logic [BlkW-1:0] drain_blk;
  logic [LaneW-1:0] push_lane_q;
  logic [LaneW-1:0] pop_lane_q;
  logic [PoolCountW-1:0] list_count_q;
  logic [Lanes-1:0] bank_push;
  logic [Lanes-1:0] bank_push_ready;
  logic [Lanes-1:0] bank_valid;
  logic [Lanes-1:0] bank_pop;
  logic [Lanes-1:0][BlkW-1:0] bank_blk;

  for (genvar b = 0; b < Lanes; b++) begin : g_bank
    assign bank_push[b] = list_push && push_lane_q == LaneW'(b);

    lug_fifo #(
        .Depth(BankDepth),
        .Width(BlkW)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (1'b0),
        .push_valid_i(bank_push[b]),
        .push_ready_o(bank_push_ready[b]),
        .push_data_i (drain_blk),
        .pop_valid_o (bank_valid[b]),
        .pop_ready_i (bank_pop[b]),
        .pop_data_o  (bank_blk[b]),
        /* verilator lint_off PINCONNECTEMPTY */  /* the list count covers the banks */
        .count_o     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // refill sources: listed blocks oldest first, then never-used ones from a
  // counter, so reset needs no pass over the list
  logic [PoolCountW-1:0] fresh_q;
  logic [LaneCountW-1:0] listed;
  logic [LaneCountW-1:0] sources;
  logic [Lanes-1:0][BlkW-1:0] source_blk;
  logic [PoolCountW-1:0] fresh_left;

  assign listed = (32'(list_count_q) < Lanes) ? LaneCountW'(list_count_q) : LaneCountW'(Lanes);
  assign fresh_left = PoolCountW'(NumBlocks) - fresh_q;
  assign sources = (32'(listed) + 32'(fresh_left) < Lanes) ?
      LaneCountW'(32'(listed) + 32'(fresh_left)) : LaneCountW'(Lanes);

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (32'(i) < 32'(listed)) begin
        source_blk[i] = bank_blk[lane_after(pop_lane_q, i)];
      end else begin
        source_blk[i] = BlkW'(32'(fresh_q) + i - 32'(listed));
      end
    end
  end

  // stash: the blocks an arrival may take at once. The stash and the sources
  // form one line that the take shifts, so the late take drives only the
  // last mux.
  logic [WinSlots-1:0][BlkW-1:0] stash_q;
  logic [StashW-1:0] count_q;
  logic [StashW-1:0] kept;
  logic [LaneCountW-1:0] refill;
  logic [LaneCountW-1:0] refill_listed;
  logic [ExtSlots-1:0][BlkW-1:0] line;

  always_comb begin
    for (int unsigned j = 0; j < ExtSlots; j++) begin
      line[j] = '0;
      if (32'(j) < 32'(count_q)) begin
        line[j] = stash_q[j];
      end else if (j - 32'(count_q) < Lanes) begin
        line[j] = source_blk[LaneW'(j-32'(count_q))];
      end
    end
  end

  assign kept = count_q - take_i;
  assign refill = (32'(sources) + 32'(kept) < WinSlots) ? sources : LaneCountW'(WinSlots - 32'(kept));
  assign refill_listed = (refill < listed) ? refill : listed;
  assign stash_o = stash_q;
  assign stash_count_o = count_q;

  always_comb begin
    bank_pop = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      bank_pop[lane_after(pop_lane_q, i)] = 32'(i) < 32'(refill_listed);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      fresh_q <= '0;
      push_lane_q <= '0;
      pop_lane_q <= '0;
      list_count_q <= '0;
    end else begin
      count_q <= kept + StashW'(refill);
      fresh_q <= fresh_q + PoolCountW'(refill - refill_listed);
      push_lane_q <= lane_after(push_lane_q, 32'(list_push));
      pop_lane_q <= lane_after(pop_lane_q, 32'(refill_listed));
      list_count_q <= list_count_q + PoolCountW'(list_push) - PoolCountW'(refill_listed);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < WinSlots; i++) begin
      stash_q[i] <= line[WinSlotW'(i) + take_i];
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
  `LUG_ASSERT(list_never_full, !list_push || bank_push_ready[push_lane_q])
  `LUG_ASSERT(list_in_range, 32'(list_count_q) <= NumBlocks)
  for (genvar b = 0; b < Lanes; b++) begin : g_bank_check_valid
    `LUG_ASSERT(bank_in_order, bank_valid[lane_after(pop_lane_q, b)] == (32'(list_count_q) > b))
  end
  `LUG_ASSERT(used_in_range, 32'(used_q) <= NumBlocks)
  `LUG_ASSERT(stash_in_range, 32'(count_q) <= WinSlots)
  `LUG_COVER(pool_empty, 32'(used_q) == NumBlocks)

endmodule
