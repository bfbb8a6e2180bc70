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
    output logic      [2:0] job_count_o,
    output walk_job_t       job_o,
    input  logic            retire_i,

    // block walk operations
    output logic walk_valid_o,
    output op_t  walk_op_o,
    input  logic walk_take_i,

    // a block's frees, loaded by the engine when its walk operation ends
    input logic                 fg_load_i,
    input logic [      QpW-1:0] fg_qp_i,
    input logic [     BlkW-1:0] fg_blk_i,
    input logic [     PsnW-1:0] fg_start_i,
    input logic [BlockPsns-1:0] fg_frees_i,
    input logic                 fg_release_i,
    input logic                 fg_done_i,
    input logic                 fg_acked_i,

    output logic free_valid_o,
    output op_t  free_op_o,
    input  logic free_take_i
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned FgDepth = 4;
  localparam int unsigned PairsPerBlock = BlockPsns / 2;
  localparam int unsigned PairW = $clog2(PairsPerBlock);

  typedef struct packed {
    logic [QpW-1:0]       qp;
    logic [BlkW-1:0]      blk;
    logic [PsnW-1:0]      start;
    logic [BlockPsns-1:0] frees;
    logic                 release_blk;
    logic                 done;
    logic                 acked;
  } fg_rec_t;

  // walker job queue
  logic job_push_ready;
  logic wjob_valid;
  walk_job_t wjob;
  logic wjob_pop;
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
      .pop_valid_o (wjob_valid),
      .pop_ready_i (wjob_pop),
      .pop_data_o  (wjob),
      .count_o     (job_count)
  );

  assign job_count_o = 3'(job_count);

  // jobs walked and waiting for their last free
  logic retire_push_ready;
  logic retire_valid;
  logic [$clog2(RetireDepth+1)-1:0] retire_count;

  lug_fifo #(
      .Depth(RetireDepth),
      .Width($bits(walk_job_t))
  ) u_retire (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(wjob_pop),
      .push_ready_o(retire_push_ready),
      .push_data_i (wjob),
      .pop_valid_o (retire_valid),
      .pop_ready_i (retire_i),
      .pop_data_o  (job_o),
      .count_o     (retire_count)
  );

  // window positions a job must visit, found in the cycle after it reaches the head
  logic [PsnW-1:0] base_start;
  logic [WinSlotW-1:0] base_slot;
  logic [MaxMprBlocks-1:0] valid_rotated;
  logic [MaxMprBlocks-1:0] cum_positions;
  logic [MaxMprBlocks-1:0] sack_positions;
  logic [MaxMprBlocks-1:0] window_positions;
  logic [MaxMprBlocks-1:0] todo_d;
  logic loaded_q;

  assign base_start = psn_block_start(wjob.old_cum);
  assign base_slot  = wjob.old_cum[BlockPsnW+:WinSlotW];

  // rotations and block counts keep only their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*MaxMprBlocks-1:0] valid_twice;
  logic [PsnW-1:0] cum_last;
  logic [PsnW-1:0] win_last;
  logic [PsnW-1:0] sack_gap;
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid_twice = {wjob.blk_valid, wjob.blk_valid} >> base_slot;
  assign valid_rotated = valid_twice[MaxMprBlocks-1:0];
  assign cum_last = psn_block_start(wjob.new_cum - 1'b1) - base_start;
  assign win_last = psn_block_start(wjob.next_psn - 1'b1) - base_start;
  assign sack_gap = wjob.base - base_start;

  // positions 0 to the given block count
  function automatic logic [MaxMprBlocks-1:0] up_to(input logic [PsnW-BlockPsnW-1:0] blocks);
    if (blocks >= (PsnW - BlockPsnW)'(MaxMprBlocks)) return '1;
    return MaxMprBlocks'((2 * MaxMprBlocks)'(2) << blocks[WinSlotW-1:0]) - 1'b1;
  endfunction

  always_comb begin
    logic [PsnW-BlockPsnW-1:0] sack_block;
    cum_positions = '0;
    if (psn_lt(wjob.old_cum, wjob.new_cum)) begin
      cum_positions = up_to(cum_last[PsnW-1:BlockPsnW]);
    end
    window_positions = '0;
    if (psn_lt(wjob.old_cum, wjob.next_psn)) begin
      window_positions = up_to(win_last[PsnW-1:BlockPsnW]);
    end
    sack_positions = '0;
    sack_block = sack_gap[PsnW-1:BlockPsnW];
    if (sack_gap[PsnW-1]) begin
      sack_positions[0] = (-sack_gap) < PsnW'(BlockPsns);
    end else if (sack_block < (PsnW - BlockPsnW)'(MaxMprBlocks)) begin
      sack_positions[sack_block[WinSlotW-1:0]] = 1'b1;
      if (sack_gap[BlockPsnW-1:0] != '0 && sack_block < (PsnW - BlockPsnW)'(MaxMprBlocks - 1)) begin
        sack_positions[sack_block[WinSlotW-1:0]+1'b1] = 1'b1;
      end
    end
    if (wjob.kind == JobSack) begin
      todo_d = valid_rotated & window_positions & (cum_positions | sack_positions);
    end else begin
      todo_d = valid_rotated;
    end
  end

  // The current position sits in a register and the positions after it in a
  // mask, so no search lies on the path from the walk to the engine's issue.
  logic [MaxMprBlocks-1:0] rest_q;
  logic [MaxMprBlocks-1:0] first_rest;
  logic [MaxMprBlocks-1:0] next_rest;
  logic pos_found_q;
  logic [WinSlotW-1:0] pos_q;
  logic first_found;
  logic [WinSlotW-1:0] first_pos;
  logic next_found;
  logic [WinSlotW-1:0] next_pos;
  logic pos_found;
  logic [WinSlotW-1:0] pos;
  logic last;
  logic [WinSlotW-1:0] slot;
  logic [PsnW-1:0] start;
  logic [PsnW-1:0] shift;
  logic [PsnW-1:0] neg_shift;
  logic [BlkW-1:0] blk;
  logic [BlockPsns-1:0] cum_mask;
  logic [BlockPsns-1:0] sack_mask;
  logic [BlockPsns-1:0] shifted;
  logic release_blk;
  logic emit;
  logic skip;
  logic fg_room;
  logic [2:0] inflight_q;
  logic [$clog2(FgDepth+1)-1:0] fg_count;
  walk_data_t walk_data;

  lug_lowest_set #(
      .Width(MaxMprBlocks)
  ) u_first_position (
      .in_i   (todo_d),
      .found_o(first_found),
      .idx_o  (first_pos)
  );

  lug_lowest_set #(
      .Width(MaxMprBlocks)
  ) u_next_position (
      .in_i   (rest_q),
      .found_o(next_found),
      .idx_o  (next_pos)
  );

  assign first_rest = todo_d & ~(MaxMprBlocks'(1) << first_pos);
  assign next_rest = rest_q & ~(MaxMprBlocks'(1) << next_pos);
  assign pos_found = pos_found_q;
  assign pos = pos_q;
  assign last = !pos_found || rest_q == '0;
  assign slot = base_slot + pos;
  assign start = base_start + (PsnW'(pos) << BlockPsnW);
  assign blk = wjob.blk_map[slot];
  assign shift = wjob.base - start;
  assign neg_shift = start - wjob.base;

  always_comb begin
    shifted = '0;
    if (!shift[PsnW-1] && shift < PsnW'(BlockPsns)) begin
      shifted = wjob.mask << shift[BlockPsnW-1:0];
    end else if (shift[PsnW-1] && neg_shift < PsnW'(BlockPsns)) begin
      shifted = wjob.mask >> neg_shift[BlockPsnW-1:0];
    end
  end

  always_comb begin
    cum_mask = '0;
    sack_mask = '0;
    release_blk = 1'b0;
    unique case (wjob.kind)
      JobSack: begin
        cum_mask = range_mask(block_offset(wjob.old_cum, start), block_offset(wjob.new_cum, start));
        sack_mask = shifted &
            range_mask(block_offset(wjob.new_cum, start), block_offset(wjob.next_psn, start));
        release_blk = block_offset(wjob.new_cum, start) == (BlockPsnW + 1)'(BlockPsns);
      end
      JobErr, JobErrNoFlush: begin
        cum_mask =
            range_mask(block_offset(wjob.old_cum, start), block_offset(wjob.next_psn, start));
        release_blk = 1'b1;
      end
      default: begin
        release_blk = 1'b1;
      end
    endcase
  end

  assign emit = pos_found && (cum_mask != '0 || sack_mask != '0 || release_blk);
  assign skip = loaded_q && pos_found && !emit && !last;

  // the walk stays as many blocks ahead of the free generator as its queue holds
  assign fg_room = 32'(fg_count) + 32'(inflight_q) < FgDepth;

  always_comb begin
    walk_data.acked = wjob.kind == JobSack;
    walk_data.done = last;
    walk_data.release_blk = emit && release_blk;
    walk_data.start = start;
    walk_data.cum_mask = emit ? cum_mask : '0;
    walk_data.sack_mask = emit ? sack_mask : '0;
    walk_op_o = '0;
    walk_op_o.kind = ActWalkBlk;
    walk_op_o.qp = wjob.qp;
    walk_op_o.psn = start;
    walk_op_o.blk_valid = emit;
    walk_op_o.blk = blk;
    walk_op_o.data = OpDataW'(walk_data);
  end

  assign walk_valid_o = loaded_q && !skip && fg_room && (!last || retire_push_ready);
  assign wjob_pop = walk_take_i && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= 1'b0;
      rest_q      <= '0;
      pos_found_q <= 1'b0;
      pos_q       <= '0;
      inflight_q  <= '0;
    end else begin
      if (!loaded_q) begin
        loaded_q    <= wjob_valid;
        rest_q      <= first_rest;
        pos_found_q <= first_found;
        pos_q       <= first_pos;
      end else if (wjob_pop) begin
        loaded_q <= 1'b0;
      end else if (walk_take_i || skip) begin
        rest_q      <= next_rest;
        pos_found_q <= next_found;
        pos_q       <= next_pos;
      end
      inflight_q <= inflight_q + 3'(walk_take_i) - 3'(fg_load_i);
    end
  end

  // queue of blocks with frees
  logic fg_push;
  fg_rec_t fg_push_rec;
  logic fg_push_ready;
  logic fg_head_valid;
  fg_rec_t fg_head;
  logic fg_pop;

  assign fg_push = fg_load_i && (fg_frees_i != '0 || fg_release_i || fg_done_i);

  always_comb begin
    fg_push_rec.qp = fg_qp_i;
    fg_push_rec.blk = fg_blk_i;
    fg_push_rec.start = fg_start_i;
    fg_push_rec.frees = fg_frees_i;
    fg_push_rec.release_blk = fg_release_i;
    fg_push_rec.done = fg_done_i;
    fg_push_rec.acked = fg_acked_i;
  end

  lug_fifo #(
      .Depth(FgDepth),
      .Width($bits(fg_rec_t))
  ) u_blocks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(fg_push),
      .push_ready_o(fg_push_ready),
      .push_data_i (fg_push_rec),
      .pop_valid_o (fg_head_valid),
      .pop_ready_i (fg_pop),
      .pop_data_o  (fg_head),
      .count_o     (fg_count)
  );

  // free generator: one pair of PSNs (one per slot bank) per operation, lowest first
  logic cur_valid_q;
  fg_rec_t cur_q;
  logic [PairsPerBlock-1:0] pairs;
  logic pair_found;
  logic [PairW-1:0] pair;
  logic cur_last;
  free_data_t free_data;

  for (genvar p = 0; p < PairsPerBlock; p++) begin : g_pair
    assign pairs[p] = cur_q.frees[2*p] || cur_q.frees[2*p+1];
  end

  lug_lowest_set #(
      .Width(PairsPerBlock)
  ) u_lowest (
      .in_i   (pairs),
      .found_o(pair_found),
      .idx_o  (pair)
  );

  assign cur_last = (pairs & (pairs - 1'b1)) == '0;

  always_comb begin
    free_data.has_entry = pair_found ? cur_q.frees[2*pair+:2] : 2'b00;
    free_data.release_blk = cur_last && cur_q.release_blk;
    free_data.done = cur_last && cur_q.done;
    free_data.acked = cur_q.acked;
    free_op_o = '0;
    free_op_o.kind = ActFree;
    free_op_o.qp = cur_q.qp;
    free_op_o.psn = cur_q.start + (PsnW'(pair) << 1);
    free_op_o.blk_valid = 1'b1;
    free_op_o.blk = cur_q.blk;
    free_op_o.data = OpDataW'(free_data);
  end

  assign free_valid_o = cur_valid_q;
  assign fg_pop = fg_head_valid && (!cur_valid_q || (free_take_i && cur_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (!cur_valid_q || (free_take_i && cur_last)) begin
      cur_valid_q <= fg_head_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fg_pop) begin
      cur_q <= fg_head;
    end else if (free_take_i) begin
      cur_q.frees[2*pair+:2] <= 2'b00;
    end
  end

  `LUG_ASSERT(job_has_room, !job_valid_i || job_push_ready)
  `LUG_ASSERT(block_queue_has_room, !fg_push || fg_push_ready)
  `LUG_ASSERT(retire_queue_has_room, !wjob_pop || retire_push_ready)
  `LUG_ASSERT(retire_of_walked_job, !retire_i || retire_valid)
  `LUG_ASSERT(retire_bounded, 32'(retire_count) <= RetireDepth)
  `LUG_ASSERT(load_of_issued_walk, !fg_load_i || inflight_q != '0)
  `LUG_ASSERT(take_when_valid, !free_take_i || cur_valid_q)
  `LUG_ASSERT(walk_take_when_valid, !walk_take_i || walk_valid_o)
  `LUG_ASSERT(cum_range_allocated,
              !(loaded_q && pos_found) || wjob.blk_valid[slot] || cum_mask == '0)
  `LUG_ASSERT_HANDSHAKE(free_hold, free_valid_o, free_take_i, free_op_o)

endmodule
