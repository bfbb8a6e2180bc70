`include "lug_assert.svh"

module lug_tracker_stats
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // counts of the operation in E2
    input logic [ 1:0] inc_acked_i,
    input logic        inc_rtx_i,
    input logic        inc_timeout_i,
    input logic [ 3:0] inc_nack_i,
    input logic        inc_sack_i,
    input logic        inc_stale_sack_i,
    input logic        inc_error_i,
    input logic        inc_stale_wb_i,
    input logic [ 3:0] inc_drop_i,
    input logic        inc_release_drop_i,
    input logic        hdr_other_i,
    input logic        hdr_wait_i,
    input logic        tag_drop_i,
    input logic [15:0] blocks_used_i,
    input logic [15:0] entries_used_i,

    output unit_stats_t stats_o,
    output drop_stats_t drops_o,

    // credit returns
    input  logic [1:0] ift_free_i,
    input  logic       blk_free_i,
    output logic [1:0] ift_ret_o,
    output logic [1:0] blk_ret_o
);

  unit_stats_t stats_q;
  drop_stats_t drops_q;

  always_comb begin
    stats_o = stats_q;
    stats_o.blocks_used = blocks_used_i;
    stats_o.entries_used = entries_used_i;
  end

  assign drops_o = drops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_q <= '0;
      drops_q <= '0;
    end else begin
      stats_q.acked <= stats_q.acked + 32'(inc_acked_i);
      drops_q.sack_closed <= drops_q.sack_closed + 32'(inc_drop_i[0]);
      drops_q.sack_beyond <= drops_q.sack_beyond + 32'(inc_drop_i[1]);
      drops_q.nack_lookup <= drops_q.nack_lookup + 32'(inc_drop_i[2]);
      drops_q.nack_apply <= drops_q.nack_apply + 32'(inc_drop_i[3]);
      drops_q.hdr_other <= drops_q.hdr_other + 32'(hdr_other_i);
      drops_q.tags <= drops_q.tags + 32'(tag_drop_i);
      drops_q.hdr_wait <= drops_q.hdr_wait + 32'(hdr_wait_i);
      drops_q.releases <= drops_q.releases + 32'(inc_release_drop_i);
      stats_q.rtx <= stats_q.rtx + 32'(inc_rtx_i);
      stats_q.timeouts <= stats_q.timeouts + 32'(inc_timeout_i);
      for (int r = 0; r < 4; r++) begin
        stats_q.nacks[r] <= stats_q.nacks[r] + 32'(inc_nack_i[r]);
      end
      stats_q.sacks <= stats_q.sacks + 32'(inc_sack_i);
      stats_q.stale_sacks <= stats_q.stale_sacks + 32'(inc_stale_sack_i);
      stats_q.errors <= stats_q.errors + 32'(inc_error_i);
      stats_q.stale_writebacks <= stats_q.stale_writebacks + 32'(inc_stale_wb_i);
    end
  end

  // Entry credits go back one per cycle, and a second free of the same cycle
  // waits in a counter. Allocation never needs more than one per cycle.
  logic [IftW:0] ift_ret_pending_q;
  logic [IftW:0] ift_ret_pending_d;

  assign ift_ret_pending_d = ift_ret_pending_q + (IftW + 1)'(ift_free_i[0]) +
      (IftW + 1)'(ift_free_i[1]) - (IftW + 1)'(ift_ret_pending_q != '0 || ift_free_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ift_ret_o         <= '0;
      ift_ret_pending_q <= '0;
      blk_ret_o         <= '0;
    end else begin
      ift_ret_o         <= 2'(ift_ret_pending_q != '0 || ift_free_i != '0);
      ift_ret_pending_q <= ift_ret_pending_d;
      blk_ret_o         <= 2'(blk_free_i);
    end
  end

  `LUG_ASSERT(credit_backlog_bounded, 32'(ift_ret_pending_q) <= IftEntries)

endmodule
