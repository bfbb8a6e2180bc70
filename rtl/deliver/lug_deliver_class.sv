`include "lug_assert.svh"

module lug_deliver_class
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dl_op_e                                 op_i,
    input logic                                   live_i,
    input logic                                   used_i,
    input logic                                   probe_i,
    // placement fields pass this stage unread
    /* verilator lint_off UNUSEDSIGNAL */
    input dl_pkt_t                                pkt_i,
    input dl_state_t                              row_i,
    input dl_ctx_t                                ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [BlockPsns-1:0]           bits_i,
    input logic                                   access_ok_i,
    input logic         [         15:0]           tick_i,
    input logic         [         15:0]           idle_ticks_i,
    input dl_qp_stats_t                           stats_wr_i,
    input logic         [ WinSlots-1:0][BlkW-1:0] stash_i,
    input logic         [   StashW-1:0]           stash_count_i,

    output logic                      new_o,
    output logic                      dup_o,
    output logic                      nack_o,
    output nack_reason_e              reason_o,
    output logic                      no_block_o,
    output logic                      hole_o,
    output logic                      at_cum_o,
    output logic         [StashW-1:0] take_o,
    output dl_state_t                 row_o,

    // new word of the arrival's block, and the cumulative-ack scan
    output logic                 bits_we_o,
    output logic [     BlkW-1:0] bits_addr_o,
    output logic [BlockPsns-1:0] bits_wdata_o,
    output logic [BlockPsns-1:0] scan_bits_o,
    output logic                 rd2_valid_o,
    output logic [     BlkW-1:0] rd2_addr_o,
    output logic [     RunW-1:0] next_rel_o,
    output logic                 next_alloc_o,
    output logic                 next_touched_o,

    // the block a snapshot reports
    output logic [RunW-1:0] snap_rel_o,
    output logic            snap_touched_o,
    output logic            snap_more_o,

    // window decisions
    output logic               top_block_o,
    output logic [MprBlkW-1:0] mpr_max_o,
    output logic               shrink_o,
    output logic               release_all_o,
    output logic               write_o
);

  localparam int unsigned BlockNumW = PsnW - BlockPsnW;

  logic [PsnW-1:0] psn;
  logic [PsnW-1:0] cum;
  logic [WinSlotW-1:0] cum_slot;
  logic [BlockPsnW-1:0] cum_off;
  logic [WinSlotW-1:0] psn_slot;
  logic [BlockPsnW-1:0] psn_off;
  logic [BlockNumW-1:0] rel_block;
  logic [RunW-1:0] rel;
  logic allocated;
  logic in_window;
  logic [BlockPsns-1:0] old_bits;
  logic [BlockPsns-1:0] below;
  logic [BlockPsns-1:0] new_bits;
  logic [RunW-1:0] need;
  logic [RunW-1:0] run_after;
  logic is_dup;
  logic beyond;
  logic data_live;
  logic idle;

  assign psn = pkt_i.psn;
  assign cum = row_i.cum_ack;
  assign cum_slot = cum[BlockPsnW+:WinSlotW];
  assign cum_off = cum[BlockPsnW-1:0];
  assign psn_slot = psn[BlockPsnW+:WinSlotW];
  assign psn_off = psn[BlockPsnW-1:0];

  // position of the arrival's block above the cumulative ack's block
  assign rel_block = psn[PsnW-1:BlockPsnW] - cum[PsnW-1:BlockPsnW];
  assign in_window = rel_block < BlockNumW'(WinSlots);
  assign rel = RunW'(rel_block);
  assign allocated = in_window && rel < row_i.run_len;
  assign old_bits = (allocated && row_i.touched[psn_slot]) ? bits_i : '0;
  assign below = (rel_block == '0) ? below_mask(cum_off) : '0;
  assign new_bits = old_bits | (BlockPsns'(1) << psn_off);
  assign need = allocated ? '0 : rel - row_i.run_len + 1'b1;
  assign run_after = allocated ? row_i.run_len : rel + 1'b1;

  assign data_live = op_i == DlData && live_i && !row_i.error;
  assign is_dup = psn_lt(psn, cum) || old_bits[psn_off];
  assign beyond = !psn_lt(psn, row_i.edge_psn) || !in_window;

  // classification, in the order of the delivery protocol
  always_comb begin
    new_o = 1'b0;
    dup_o = 1'b0;
    nack_o = 1'b0;
    no_block_o = 1'b0;
    reason_o = NackNone;
    if (data_live) begin
      if (pkt_i.trimmed) begin
        nack_o   = 1'b1;
        reason_o = NackTrimmed;
      end else if (pkt_i.no_buf) begin
        nack_o   = 1'b1;
        reason_o = NackResource;
      end else if (is_dup) begin
        dup_o = 1'b1;
      end else if (beyond || 32'(need) > 32'(stash_count_i)) begin
        nack_o = 1'b1;
        reason_o = NackResource;
        no_block_o = !beyond;
      end else if (!access_ok_i) begin
        nack_o   = 1'b1;
        reason_o = NackAccess;
      end else begin
        new_o = 1'b1;
      end
    end
  end

  assign hole_o = new_o && psn_lt(row_i.high, psn);
  assign at_cum_o = new_o && psn == cum;
  assign take_o = new_o ? StashW'(need) : '0;
  assign mpr_max_o = (ctx_i.mpr_max_blocks == '0) ? MprBlkW'(1) :
      (32'(ctx_i.mpr_max_blocks) > MaxMprBlocks) ? MprBlkW'(MaxMprBlocks) :
      MprBlkW'(ctx_i.mpr_max_blocks);

  // idle sweep
  assign idle = live_i && !row_i.error && idle_ticks_i != '0 &&
      (tick_i - row_i.last_tick) >= idle_ticks_i;
  assign shrink_o = op_i == DlSweep && idle && row_i.mpr > MprBlkW'(1);
  assign release_all_o = row_i.run_len != '0 && live_i &&
      ((op_i == DlSweep && idle && row_i.high == cum) || op_i == DlClose || op_i == DlReset);

  // Snapshot block: the lowest pending block of the run, else the next in
  // rotation. Every fourth snapshot takes the rotation block even while blocks
  // are pending, so the bits of a lost SACK are sent again within four
  // rotations of the run. A probe's snapshot first marks every touched block
  // of the run pending, so the SACKs that answer it report them all.
  logic [WinSlots-1:0] in_run;
  logic [WinSlots-1:0] pend;
  logic [WinSlots-1:0] cand;
  logic [WinSlots-1:0] cand_up;
  logic up_found;
  logic [WinSlotW-1:0] up_idx;
  logic snap_found;
  logic [WinSlotW-1:0] any_idx;
  logic [WinSlotW-1:0] snap_slot;
  logic [WinSlotW-1:0] snap_rel;
  logic snap_read;
  logic rotate;

  logic [WinSlots-1:0][WinSlotW-1:0] slot_rel;

  always_comb begin
    for (int unsigned s = 0; s < WinSlots; s++) begin
      slot_rel[s] = WinSlotW'(s) - cum_slot;
      in_run[s] = RunW'(slot_rel[s]) < row_i.run_len;
    end
    pend = row_i.pend;
    if (op_i == DlSnap && probe_i) begin
      pend = pend | (row_i.touched & in_run);
    end
    for (int unsigned s = 0; s < WinSlots; s++) begin
      cand_up[s] = pend[s] && in_run[s] && WinSlotW'(s) >= cum_slot;
    end
    cand = pend & in_run;
  end

  lug_lowest_set #(
      .Width(WinSlots)
  ) u_cand_up (
      .in_i   (cand_up),
      .found_o(up_found),
      .idx_o  (up_idx)
  );

  lug_lowest_set #(
      .Width(WinSlots)
  ) u_cand (
      .in_i   (cand),
      .found_o(snap_found),
      .idx_o  (any_idx)
  );

  assign rotate = !snap_found || row_i.turn == 2'd3;

  always_comb begin
    snap_slot = cum_slot;
    if (!rotate) begin
      snap_slot = up_found ? up_idx : any_idx;
    end else if (in_run[row_i.rot]) begin
      snap_slot = row_i.rot;
    end
  end

  assign snap_read = op_i == DlSnap && live_i && row_i.run_len != '0;
  assign snap_rel = snap_slot - cum_slot;
  assign snap_rel_o = snap_read ? RunW'(snap_rel) : '0;
  assign snap_touched_o = snap_read && row_i.touched[snap_slot];
  assign snap_more_o = snap_read && (cand & ~(WinSlots'(1) << snap_slot)) != '0;

  // counters stop at their top value
  function automatic logic [31:0] bump(input logic [31:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic [15:0] bump16(input logic [15:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // row after allocation and the new bit
  always_comb begin
    row_o = row_i;
    case (op_i)
      DlData: begin
        if (data_live) begin
          row_o.last_tick = tick_i;
        end
        if (new_o) begin
          for (int unsigned d = 0; d < WinSlots; d++) begin
            if (RunW'(d) >= row_i.run_len && RunW'(d) <= rel) begin
              row_o.map[cum_slot+WinSlotW'(d)] = stash_i[WinSlotW'(d-32'(row_i.run_len))];
              row_o.touched[cum_slot+WinSlotW'(d)] = 1'b0;
              row_o.full[cum_slot+WinSlotW'(d)] = 1'b0;
              row_o.pend[cum_slot+WinSlotW'(d)] = 1'b0;
            end
          end
          row_o.run_len = run_after;
          row_o.touched[psn_slot] = 1'b1;
          row_o.full[psn_slot] = &(new_bits | below);
          row_o.stats.placed = bump(row_i.stats.placed);
        end
        if (new_o || (dup_o && allocated)) begin
          row_o.pend[psn_slot] = 1'b1;
        end
        if (dup_o) begin
          row_o.stats.dup = bump16(row_i.stats.dup);
        end
        if (nack_o && reason_o == NackTrimmed) begin
          row_o.stats.nack_trim = bump16(row_i.stats.nack_trim);
        end
        if (nack_o && reason_o == NackResource) begin
          row_o.stats.nack_res = bump16(row_i.stats.nack_res);
        end
        if (nack_o && reason_o == NackAccess) begin
          row_o.stats.nack_acc = bump16(row_i.stats.nack_acc);
        end
      end
      // the starting PSN rides in the packet field; the edge is set, not merged
      DlReady: begin
        row_o = '0;
        row_o.cum_ack = psn;
        row_o.high = psn;
        row_o.mpr = mpr_max_o;
        row_o.edge_psn = psn_block_start(psn) + (PsnW'(mpr_max_o) << BlockPsnW);
        row_o.last_tick = tick_i;
        row_o.marks = ready_marks(used_i, row_i.marks);
      end
      DlSnap: begin
        if (snap_read) begin
          row_o.pend = pend;
          row_o.pend[snap_slot] = 1'b0;
          row_o.turn = row_i.turn + 1'b1;
          if (rotate) begin
            row_o.rot = snap_slot + 1'b1;
          end
        end
      end
      DlClose: begin
        row_o.error = 1'b1;
      end
      DlStatWrite: begin
        row_o.stats = stats_wr_i;
      end
      default: ;
    endcase
    if (release_all_o || op_i inside {DlClose, DlReset}) begin
      row_o.pend = '0;
    end
  end

  // new word of the arrival's block; an untouched block reads as empty
  assign bits_we_o = new_o;
  assign bits_addr_o = row_o.map[psn_slot];
  assign bits_wdata_o = new_bits;
  assign scan_bits_o = new_bits | below;

  // when the arrival completes the cumulative ack's block, the next block
  // that is not full holds the new cumulative ack
  logic [WinSlots-1:0] stop;
  logic stop_found;
  logic [WinSlotW-1:0] stop_idx;
  logic [RunW-1:0] next_rel;

  always_comb begin
    stop = '0;
    for (int unsigned r = 1; r < WinSlots; r++) begin
      stop[r] = RunW'(r) >= run_after || !row_i.full[cum_slot+WinSlotW'(r)];
    end
  end

  lug_lowest_set #(
      .Width(WinSlots)
  ) u_stop (
      .in_i   (stop),
      .found_o(stop_found),
      .idx_o  (stop_idx)
  );

  assign next_rel = stop_found ? RunW'(stop_idx) : RunW'(WinSlots);
  assign next_rel_o = next_rel;
  assign next_alloc_o = next_rel < run_after;
  assign next_touched_o = row_i.touched[cum_slot+WinSlotW'(next_rel)];

  // the second read: the block after a completed one, or a snapshot's block
  always_comb begin
    rd2_valid_o = 1'b0;
    rd2_addr_o  = row_i.map[cum_slot+WinSlotW'(next_rel)];
    if (op_i == DlSnap) begin
      rd2_valid_o = snap_read;
      rd2_addr_o  = row_i.map[snap_slot];
    end else if (at_cum_o && next_alloc_o) begin
      rd2_valid_o = 1'b1;
    end
  end

  // arrivals reaching the top block of the window may earn another block;
  // the edge is always block-aligned
  assign top_block_o = psn[PsnW-1:BlockPsnW] == row_i.edge_psn[PsnW-1:BlockPsnW] - 1'b1;

  assign write_o = data_live || snap_read || op_i inside {DlReady, DlClose, DlStatWrite} ||
      shrink_o || release_all_o;

  `LUG_ASSERT(take_from_stash, !new_o || 32'(need) <= 32'(stash_count_i))
  `LUG_ASSERT(new_in_window, !new_o || in_window)
  `LUG_ASSERT(run_in_range, !data_live || 32'(row_i.run_len) <= WinSlots)
  `LUG_ASSERT(pend_in_run, !(data_live || snap_read) || (row_i.pend & ~in_run) == '0)
  `LUG_ASSERT(edge_in_reach, !data_live || !psn_lt(
              psn_block_start(cum) + PsnW'(BlockPsns * WinSlots), row_i.edge_psn))

endmodule
