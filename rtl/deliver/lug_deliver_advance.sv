`include "lug_assert.svh"

module lug_deliver_advance
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dl_state_t                  row_i,
    input logic                       new_i,
    input logic                       at_cum_i,
    input logic      [      PsnW-1:0] psn_i,
    input logic      [ BlockPsns-1:0] scan_bits_i,
    input logic      [      RunW-1:0] next_rel_i,
    input logic                       next_alloc_i,
    input logic                       next_touched_i,
    input logic      [ BlockPsns-1:0] next_bits_i,
    input logic                       top_block_i,
    input logic      [   MprBlkW-1:0] mpr_max_i,
    input logic      [PoolCountW-1:0] pool_free_i,
    input logic      [           7:0] reserve_i,
    input logic                       shrink_i,
    input logic                       release_all_i,

    output dl_state_t   row_o,
    output logic        moved_o,
    output logic        grant_o,
    output logic        release_valid_o,
    output dl_release_t release_o
);

  localparam int unsigned BlockNumW = PsnW - BlockPsnW;

  logic [PsnW-1:0] cum;
  logic [PsnW-1:0] cum_new;
  logic [WinSlotW-1:0] cum_slot;
  logic [BlockPsnW:0] zero_in;
  logic [BlockPsnW:0] zero_next;
  logic [BlockNumW-1:0] moved_blocks;
  logic [RunW-1:0] freed;
  logic [MprBlkW-1:0] mpr_new;

  assign cum = row_i.cum_ack;
  assign cum_slot = cum[BlockPsnW+:WinSlotW];
  assign zero_in = first_zero(scan_bits_i);
  assign zero_next = (next_alloc_i && next_touched_i) ? first_zero(next_bits_i) : '0;

  // new cumulative ack: inside the arrival's block, or in the next block that is not full
  always_comb begin
    cum_new = cum;
    if (new_i && at_cum_i) begin
      if (!zero_in[BlockPsnW]) begin
        cum_new = {cum[PsnW-1:BlockPsnW], zero_in[BlockPsnW-1:0]};
      end else begin
        cum_new = {cum[PsnW-1:BlockPsnW] + BlockNumW'(next_rel_i), BlockPsnW'(0)} +
            PsnW'(zero_next);
      end
    end
  end

  assign moved_blocks = cum_new[PsnW-1:BlockPsnW] - cum[PsnW-1:BlockPsnW];
  assign freed = !(new_i && at_cum_i) ? '0 :
      (32'(moved_blocks) < 32'(row_i.run_len)) ? RunW'(moved_blocks) : row_i.run_len;
  assign moved_o = new_i && at_cum_i && cum_new != cum;

  // blocks the cumulative ack has passed, or the whole run
  always_comb begin
    release_o.map  = row_i.map;
    release_o.mask = '0;
    for (int unsigned d = 0; d < WinSlots; d++) begin
      if (release_all_i ? RunW'(d) < row_i.run_len : RunW'(d) < freed) begin
        release_o.mask[cum_slot+WinSlotW'(d)] = 1'b1;
      end
    end
  end

  assign release_valid_o = release_o.mask != '0;

  // one more block at the top of the window while the pool has more than the reserve
  assign grant_o = new_i && top_block_i && row_i.mpr < mpr_max_i &&
      32'(pool_free_i) > 32'(reserve_i);

  always_comb begin
    mpr_new = row_i.mpr;
    if (grant_o) begin
      mpr_new = row_i.mpr + 1'b1;
    end else if (shrink_i) begin
      mpr_new = MprBlkW'(1);
    end
  end

  always_comb begin
    row_o = row_i;
    row_o.cum_ack = cum_new;
    row_o.mpr = mpr_new;
    row_o.edge_psn = psn_edge(row_i.edge_psn, cum_new, mpr_new);
    row_o.run_len = release_all_i ? '0 : row_i.run_len - freed;
    row_o.pend = row_i.pend & ~release_o.mask;
    row_o.marks = row_i.marks + MarkNumW'(moved_o);
    if (new_i) begin
      row_o.high = psn_max(row_i.high, psn_i + 1'b1);
    end
  end

  `LUG_ASSERT(next_not_full, !(new_i && at_cum_i && zero_in[BlockPsnW]) || !zero_next[BlockPsnW])
  `LUG_ASSERT(cum_within_high, !new_i || psn_le(cum_new, psn_max(row_i.high, psn_i + 1'b1)))
  `LUG_ASSERT(moved_in_window, !(new_i && at_cum_i) || 32'(moved_blocks) <= WinSlots)

endmodule
