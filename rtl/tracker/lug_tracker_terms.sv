`include "lug_assert.svh"

module lug_tracker_terms
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    // the operation in E2 and the state it read, of which a few fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                     op_i,
    input logic                    qp_valid_i,
    input qp_row_t                 row_i,
    input blk_bits_t               bits_i,
    input ift_static_t             static_i,
    input logic                    live_i,
    input logic        [TickW-1:0] tick_i,
    input glb_cfg_t                glb_i,
    input logic        [ PsnW-1:0] sack_cum_ack_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [    WinSlotW-1:0] slot_o,
    output logic [   BlockPsnW-1:0] offset_o,
    output logic [        PsnW-1:0] start_o,
    output logic                    in_window_o,
    output logic                    entry_ok_o,
    output logic                    active_o,
    output logic                    outstanding_o,
    output logic [   BlockPsns-1:0] live_range_o,
    output logic [       TickW-1:0] pkt_deadline_o,
    output logic [       TickW-1:0] ack_deadline_o,
    output logic [       TickW-1:0] backoff_deadline_o,
    output logic                    backoff_running_o,
    output logic [            15:0] next_interval_o,
    output logic [    WinSlotW-1:0] cum_slot_o,
    output logic                    sum_found_o,
    output logic [    WinSlotW-1:0] sum_index_o,
    output logic [    WinSlotW-1:0] pick_slot_o,
    output logic                    cand_found_o,
    output logic [   BlockPsnW-1:0] cand_index_o,
    output logic [        PsnW-1:0] sack_cum_o,
    output logic [MaxMprBlocks-1:0] pass_mask_o
);

  // position of the PSN and state of its QP
  logic [BlockPsns-1:0] candidates;

  assign slot_o = op_i.psn[BlockPsnW+:WinSlotW];
  assign offset_o = op_i.psn[BlockPsnW-1:0];
  assign start_o = psn_block_start(op_i.psn);
  assign in_window_o = psn_le(row_i.cum_ack, op_i.psn) && psn_lt(op_i.psn, row_i.next_psn);
  assign entry_ok_o = live_i && static_i.qp == op_i.qp && static_i.psn == op_i.psn;
  assign active_o = qp_valid_i && !row_i.closed;
  assign outstanding_o = row_i.cum_ack != row_i.next_psn || row_i.placed != row_i.next_psn;
  assign live_range_o = range_mask(
      block_offset(row_i.cum_ack, start_o), block_offset(row_i.next_psn, start_o)
  );
  assign candidates = bits_i.pending & ~bits_i.sacked & live_range_o;

  assign pkt_deadline_o = deadline(tick_i, row_i.pkt_timeout);
  assign ack_deadline_o = deadline(tick_i, row_i.ack_timeout);
  // a resource NACK waits a quarter of the ACK timeout
  assign backoff_deadline_o = deadline(tick_i, {2'b00, row_i.ack_timeout[15:2]});

  // The round runs while its end lies at most one backoff ahead of the tick, so a
  // round left behind by a long idle time does not come back when the tick wraps.
  logic [TickW-1:0] round_left;

  assign round_left = row_i.rnr_end - tick_i;
  assign backoff_running_o = row_i.rnr_run && round_left != '0 &&
      round_left <= TickW'((row_i.ack_timeout[15:2] == '0) ? 14'd1 : row_i.ack_timeout[15:2]);

  // ACK timeout growth: linear for the set number of expiries, then doubling
  logic [16:0] grown;
  logic [15:0] cap;

  assign cap = (glb_i.ack_timeout_cap == '0) ? 16'hFFFF : glb_i.ack_timeout_cap;
  assign grown = (row_i.expiries < glb_i.ack_timeout_linear) ?
      17'(row_i.ack_interval) + 17'(row_i.ack_timeout) : {row_i.ack_interval, 1'b0};
  assign next_interval_o = (grown > 17'(cap)) ? cap : grown[15:0];

  // oldest pending block: rotate the summary so the cumulative ack's slot_o is first
  // rotations keep one half of a doubled vector
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*MaxMprBlocks-1:0] sum_twice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  MaxMprBlocks-1:0] sum_rotated;

  assign cum_slot_o  = row_i.cum_ack[BlockPsnW+:WinSlotW];
  assign sum_twice   = {row_i.pend_sum, row_i.pend_sum} >> cum_slot_o;
  assign sum_rotated = sum_twice[MaxMprBlocks-1:0];
  assign pick_slot_o = cum_slot_o + sum_index_o;

  lug_lowest_set #(
      .Width(MaxMprBlocks)
  ) u_oldest_block (
      .in_i   (sum_rotated),
      .found_o(sum_found_o),
      .idx_o  (sum_index_o)
  );


  lug_lowest_set #(
      .Width(BlockPsns)
  ) u_oldest_psn (
      .in_i   (candidates),
      .found_o(cand_found_o),
      .idx_o  (cand_index_o)
  );

  // blocks passed by a SACK
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PsnW-1:0] blocks_moved;
  logic [2*MaxMprBlocks-1:0] pass_twice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MprBlkW-1:0] passed;
  logic [MaxMprBlocks:0] thermo;

  assign sack_cum_o = psn_max(row_i.cum_ack, sack_cum_ack_i);
  assign blocks_moved = psn_block_start(sack_cum_o) - psn_block_start(row_i.cum_ack);
  assign passed = (blocks_moved[PsnW-1:BlockPsnW] > (PsnW - BlockPsnW)'(MaxMprBlocks)) ?
      MprBlkW'(MaxMprBlocks) : MprBlkW'(blocks_moved[PsnW-1:BlockPsnW]);
  assign thermo = ((MaxMprBlocks + 1)'(1) << passed) - 1'b1;
  assign pass_twice = {thermo[MaxMprBlocks-1:0], thermo[MaxMprBlocks-1:0]} << cum_slot_o;
  assign pass_mask_o = pass_twice[2*MaxMprBlocks-1:MaxMprBlocks] | (thermo[MaxMprBlocks] ? '1 : '0);


endmodule
