`include "lug_assert.svh"

module lug_tracker_walk
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // jobs from the engine, retired by the engine's last free
    input  logic            job_valid_i,
    input  walk_job_t       job_i,
    output logic      [1:0] job_count_o,
    output walk_job_t       job_o,
    input  logic            retire_i,

    // one block walk operation at a time
    output logic walk_valid_o,
    output op_t  walk_op_o,
    input  logic walk_take_i,

    // the block's frees, loaded by the engine when the walk operation ends
    input logic                 fg_load_i,
    input logic [      QpW-1:0] fg_qp_i,
    input logic [     BlkW-1:0] fg_blk_i,
    input logic [     PsnW-1:0] fg_start_i,
    input logic [BlockPsns-1:0] fg_frees_i,
    input logic                 fg_release_i,
    input logic                 fg_done_i,

    output logic free_valid_o,
    output op_t  free_op_o,
    input  logic free_take_i
);

  localparam int unsigned JobDepth = 2;

  // job queue, whose head is the active job
  logic job_push_ready;
  logic active;
  logic [$clog2(JobDepth+1)-1:0] job_count;

  lug_fifo #(
      .Depth(JobDepth),
      .Width($bits(walk_job_t))
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(job_valid_i),
      .push_ready_o(job_push_ready),
      .push_data_i (job_i),
      .pop_valid_o (active),
      .pop_ready_i (retire_i),
      .pop_data_o  (job_o),
      .count_o     (job_count)
  );

  assign job_count_o = 2'(job_count);

  // block sequencer over window positions
  logic [MprBlkW-1:0] pos_q;
  logic done_sent_q;
  logic busy_q;
  logic [WinSlotW-1:0] slot;
  logic [PsnW-1:0] start;
  logic [PsnW-1:0] shift;
  logic [PsnW-1:0] neg_shift;
  logic at_end;
  logic blk_valid;
  logic [BlkW-1:0] blk;
  logic [BlockPsns-1:0] cum_mask;
  logic [BlockPsns-1:0] sack_mask;
  logic [BlockPsns-1:0] shifted;
  logic release_blk;
  logic emit;
  logic step;
  logic fg_last;
  walk_data_t walk_data;

  assign slot = job_o.old_cum[BlockPsnW+:WinSlotW] + WinSlotW'(pos_q);
  assign start = psn_block_start(job_o.old_cum) + (PsnW'(pos_q) << BlockPsnW);
  assign at_end = pos_q == MprBlkW'(MaxMprBlocks) || !psn_lt(start, job_o.next_psn);
  assign blk_valid = job_o.blk_valid[slot];
  assign blk = job_o.blk_map[slot];
  assign shift = job_o.base - start;
  assign neg_shift = start - job_o.base;

  always_comb begin
    shifted = '0;
    if (!shift[PsnW-1] && shift < PsnW'(BlockPsns)) begin
      shifted = job_o.mask << shift[BlockPsnW-1:0];
    end else if (shift[PsnW-1] && neg_shift < PsnW'(BlockPsns)) begin
      shifted = job_o.mask >> neg_shift[BlockPsnW-1:0];
    end
  end

  always_comb begin
    cum_mask = '0;
    sack_mask = '0;
    release_blk = 1'b0;
    unique case (job_o.kind)
      JobSack: begin
        cum_mask =
            range_mask(block_offset(job_o.old_cum, start), block_offset(job_o.new_cum, start));
        sack_mask = shifted &
            range_mask(block_offset(job_o.new_cum, start), block_offset(job_o.next_psn, start));
        release_blk = block_offset(job_o.new_cum, start) == (BlockPsnW + 1)'(BlockPsns);
      end
      JobErr: begin
        cum_mask =
            range_mask(block_offset(job_o.old_cum, start), block_offset(job_o.next_psn, start));
        release_blk = 1'b1;
      end
      default: begin
        release_blk = 1'b1;
      end
    endcase
  end

  assign emit = blk_valid && (cum_mask != '0 || sack_mask != '0 || release_blk);
  assign step = active && !done_sent_q && !busy_q;

  always_comb begin
    walk_data.done = at_end;
    walk_data.release_blk = !at_end && release_blk;
    walk_data.start = start;
    walk_data.cum_mask = at_end ? '0 : cum_mask;
    walk_data.sack_mask = at_end ? '0 : sack_mask;
    walk_op_o = '0;
    walk_op_o.kind = ActWalkBlk;
    walk_op_o.qp = job_o.qp;
    walk_op_o.psn = start;
    walk_op_o.blk_valid = !at_end;
    walk_op_o.blk = blk;
    walk_op_o.data = OpDataW'(walk_data);
  end

  assign walk_valid_o = step && (at_end || emit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q       <= '0;
      done_sent_q <= 1'b0;
      busy_q      <= 1'b0;
    end else begin
      if (retire_i) begin
        pos_q       <= '0;
        done_sent_q <= 1'b0;
      end else if (walk_take_i) begin
        pos_q <= pos_q + 1'b1;
        done_sent_q <= at_end;
      end else if (step && !at_end && !emit) begin
        pos_q <= pos_q + 1'b1;
      end
      if (walk_take_i) begin
        busy_q <= 1'b1;
      end else if (fg_load_i && fg_frees_i == '0 && !fg_release_i && !fg_done_i) begin
        busy_q <= 1'b0;
      end else if (free_take_i && fg_last) begin
        busy_q <= 1'b0;
      end
    end
  end

  // free generator: one free per cycle, lowest PSN first
  logic fg_valid_q;
  logic [QpW-1:0] fg_qp_q;
  logic [BlkW-1:0] fg_blk_q;
  logic [PsnW-1:0] fg_start_q;
  logic [BlockPsns-1:0] fg_frees_q;
  logic fg_release_q;
  logic fg_done_q;
  logic fg_found;
  logic [BlockPsnW-1:0] fg_index;
  free_data_t free_data;

  lug_lowest_set #(
      .Width(BlockPsns)
  ) u_lowest (
      .in_i   (fg_frees_q),
      .found_o(fg_found),
      .idx_o  (fg_index)
  );

  assign fg_last = (fg_frees_q & (fg_frees_q - 1'b1)) == '0;

  always_comb begin
    free_data.has_entry = fg_found;
    free_data.release_blk = fg_last && fg_release_q;
    free_data.done = fg_last && fg_done_q;
    free_op_o = '0;
    free_op_o.kind = ActFree;
    free_op_o.qp = fg_qp_q;
    free_op_o.psn = fg_start_q + PsnW'(fg_index);
    free_op_o.blk_valid = 1'b1;
    free_op_o.blk = fg_blk_q;
    free_op_o.data = OpDataW'(free_data);
  end

  assign free_valid_o = fg_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fg_valid_q <= 1'b0;
    end else if (fg_load_i) begin
      fg_valid_q <= fg_frees_i != '0 || fg_release_i || fg_done_i;
    end else if (free_take_i && fg_last) begin
      fg_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fg_load_i) begin
      fg_qp_q      <= fg_qp_i;
      fg_blk_q     <= fg_blk_i;
      fg_start_q   <= fg_start_i;
      fg_frees_q   <= fg_frees_i;
      fg_release_q <= fg_release_i;
      fg_done_q    <= fg_done_i;
    end else if (free_take_i) begin
      fg_frees_q <= fg_frees_q & ~(BlockPsns'(1) << fg_index);
    end
  end

  `LUG_ASSERT(job_has_room, !job_valid_i || job_push_ready)
  `LUG_ASSERT(load_when_idle, !fg_load_i || !fg_valid_q)
  `LUG_ASSERT(load_while_busy, !fg_load_i || busy_q)
  `LUG_ASSERT(take_when_valid, !free_take_i || fg_valid_q)
  `LUG_ASSERT(walk_take_when_valid, !walk_take_i || walk_valid_o)
  `LUG_ASSERT(cum_range_allocated, !step || at_end || blk_valid || cum_mask == '0)
  `LUG_ASSERT_HANDSHAKE(free_hold, free_valid_o, free_take_i, free_op_o)

endmodule
