`include "lug_assert.svh"

module lug_tracker_exec_window
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    // the operation in E2 and the state it read, of which each uses a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic valid_i,
    input op_t op_i,
    input logic qp_valid_i,
    input qp_row_t row_i,
    input blk_bits_t bits_i,
    input slot_t slot_i,
    input slot_t [1:0] pair_i,
    input ift_dyn_t dyn_i,
    input ift_static_t static_i,
    input logic [1:0] live_i,
    input logic [TickW-1:0] tick_i,
    input logic [TsW-1:0] now_i,
    input glb_cfg_t glb_i,
    input walk_job_t job_i,
    input acc_t acc_i,
    input unit_stats_t stats_i,
    input drop_stats_t drops_i,
    input logic rtx_hold_i,
    input exec_terms_t terms_i,
    input logic release_room_i,
    input logic placed_room_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output exec_out_t out_o
);

  // views of the operation data
  /* verilator lint_off UNUSEDSIGNAL */
  op_view_t view;
  /* verilator lint_on UNUSEDSIGNAL */

  assign view = op_view(op_i.data);

  exec_out_t out;

  always_comb begin
    qp_row_t row;
    blk_bits_t bits;
    ift_dyn_t dyn;
    logic [BlkW-1:0] data_blk;
    logic [PsnW-1:0] new_edge;
    logic [MprBlkW-1:0] new_mpr;
    logic [15:0] new_imm;
    logic newest;
    logic placed_move;
    logic progress;
    logic [MaxMprBlocks-1:0] old_valid;
    logic [BlockPsns-1:0] frees;
    logic [1:0] freed;
    logic [31:0] freed_bytes;
    logic reflected;

    row = row_i;
    bits = bits_i;
    dyn = dyn_i;
    data_blk = row_i.blk_map[terms_i.slot];
    new_edge = row_i.edge_psn;
    new_mpr = row_i.mpr;
    new_imm = row_i.imm_limit;
    newest = 1'b0;
    placed_move = 1'b0;
    progress = 1'b0;
    old_valid = row_i.blk_valid;
    frees = '0;
    freed = '0;
    freed_bytes = '0;
    reflected = 1'b0;

    out = exec_idle(
      op_i.qp,
      op_i.ift,
      op_i.blk,
      terms_i.offset,
      terms_i.pkt_deadline,
      terms_i.ack_deadline,
      row_i.next_psn,
      static_i,
      dyn_i,
      acc_i
    );

    if (valid_i) begin
      unique case (op_i.kind)
        ActCmdData: begin
          out.row_we = 1'b1;
          row.next_psn = op_i.psn + 1'b1;
          row.release_sent = 1'b0;
          if (view.cmd.new_block) begin
            row.blk_map[terms_i.slot] = op_i.blk;
            row.blk_valid[terms_i.slot] = 1'b1;
            data_blk = op_i.blk;
            out.bits_we = 1'b1;
            bits = '0;
          end
          if (!view.cmd.no_path) begin
            row.last_plane = view.cmd.plane;
            row.last_ev = view.cmd.ev;
          end

          out.dyn_we = 1'b1;
          // an entry never used since reset starts at generation 0
          dyn.gen = op_i.sub[0] ? '0 : dyn_i.gen + 1'b1;
          dyn.attempt = view.cmd.attempt;
          dyn.losses = '0;
          dyn.path = view.cmd.path;
          // a packet never sent takes the last sent one's plane for probes
          dyn.plane = view.cmd.no_path ? row_i.last_plane : view.cmd.plane;
          dyn.ev = view.cmd.no_path ? row_i.last_ev : view.cmd.ev;
          dyn.ts = view.cmd.ts;
          dyn.line = view.cmd.line;
          // a packet that found no path never filled its lines, so its
          // position is recorded one lap back to fail the residency check
          dyn.lap = view.cmd.no_path ? view.cmd.lap - 1'b1 : view.cmd.lap;
          out.live_set = 1'b1;
          out.static_we = 1'b1;
          out.entry_static.qp = op_i.qp;
          out.entry_static.blk = data_blk;
          out.entry_static.psn = op_i.psn;
          out.entry_static.last_psn = view.cmd.last_psn;
          out.entry_static.first = view.cmd.first;
          out.entry_static.last = view.cmd.last;
          out.entry_static.msg = view.cmd.msg;
          out.entry_static.offset = view.cmd.offset;
          out.entry_static.len = view.cmd.len;
          out.entry_static.imm_msn = view.cmd.imm_msn;
          out.slot_we = 1'b1;
          out.slot_addr = {data_blk, terms_i.offset};
          out.slot.ift = op_i.ift;
          out.slot.len = view.cmd.len;

          // timers
          out.pkt_arm.tag = {dyn.gen, view.cmd.attempt};
          out.pkt_arm_valid = row_i.pkt_timer_en && !view.cmd.no_path;
          if (!row_i.ack_armed) begin
            row.ack_armed = 1'b1;
            row.ack_gen = row_i.ack_gen + 1'b1;
            out.ack_arm_valid = 1'b1;
            out.ack_arm.tag = row.ack_gen;
            out.ack_arm.deadline = deadline(tick_i, row_i.ack_interval);
          end

          // a command with no path goes back as pending
          if (view.cmd.no_path) begin
            out.recirc_valid = 1'b1;
            out.recirc.kind = ActPend;
            out.recirc.psn = op_i.psn;
            out.recirc.blk_valid = 1'b1;
            out.recirc.blk = data_blk;
          end
        end

        ActCmdRtx: begin
          // a retransmit without payload reads no host memory and the framer reports no
          // lines for it, so it is not counted
          if (rtx_hold_i && !view.cmd.no_path && view.cmd.len != '0) begin
            out.row_we   = 1'b1;
            row.rtx_busy = row_i.rtx_busy + 1'b1;
          end
          if (live_i[0] && dyn_i.gen == view.cmd.gen) begin
            if (view.cmd.no_path) begin
              // a retransmit that found no path gives its attempt back
              if (dyn_i.attempt == view.cmd.attempt) begin
                out.dyn_we  = 1'b1;
                dyn.attempt = view.cmd.attempt - 1'b1;
              end
              if (row_i.blk_valid[terms_i.slot]) begin
                out.recirc_valid = 1'b1;
                out.recirc.kind = ActPend;
                out.recirc.psn = op_i.psn;
                out.recirc.blk_valid = 1'b1;
                out.recirc.blk = row_i.blk_map[terms_i.slot];
              end
            end else begin
              out.dyn_we = 1'b1;
              dyn.attempt = view.cmd.attempt;
              dyn.path = view.cmd.path;
              dyn.plane = view.cmd.plane;
              dyn.ev = view.cmd.ev;
              dyn.ts = view.cmd.ts;
              dyn.line = view.cmd.line;
              dyn.lap = view.cmd.lap;
              out.pkt_arm.tag = {dyn_i.gen, view.cmd.attempt};
              out.pkt_arm_valid = row_i.pkt_timer_en;
              out.row_we = 1'b1;
              row.last_plane = view.cmd.plane;
              row.last_ev = view.cmd.ev;
              row.st_rtx = row_i.st_rtx + 1'b1;
              out.inc_rtx = 1'b1;
            end
          end else begin
            out.inc_stale_wb = 1'b1;
          end
        end

        ActCmdRelease: begin
          out.row_we = 1'b1;
          row.release_sent = 1'b0;
          if (row_i.cum_ack == row_i.next_psn && row_i.blk_valid != '0) begin
            row.blk_valid = '0;
            row.pend_sum  = '0;
            out.job_valid = 1'b1;
            out.job.kind  = JobRelease;
          end
        end

        // An error job takes every block of its row, so a closed row that still holds blocks
        // was closed by a QP reset ahead of this marker. The work engine flushed that QP at
        // its reset, so the job frees the entries and blocks and sends no flush.
        ActCmdErr: begin
          if (!row_i.closed || (qp_valid_i && row_i.blk_valid != '0)) begin
            out.row_we = 1'b1;
            row.closed = 1'b1;
            row.blk_valid = '0;
            row.pend_sum = '0;
            row.ack_armed = 1'b0;
            out.job_valid = 1'b1;
            out.job.kind = row_i.closed ? JobErrNoFlush : JobErr;
            out.job.new_cum = row_i.next_psn;
            out.job.code = row_i.err_raised ? row_i.err_code :
                err_code_e'(view.cmd.imm_msn[$bits(err_code_e)-1:0]);
          end
        end

        ActSack: begin
          out.inc_sack = 1'b1;
          // a SACK of an earlier connection acknowledges PSNs never sent on this one
          if (!terms_i.active || psn_lt(
                  row_i.next_psn, view.seth.cum_ack
              ) || psn_lt(
                  row_i.next_psn, view.seth.placed_psn
              )) begin
            out.inc_stale_sack = 1'b1;
            out.inc_drop[0] = !terms_i.active;
            out.inc_drop[1] = terms_i.active;
          end else begin
            out.row_we = 1'b1;
            newest = !row_i.seq_valid || seq_newer(row_i.sack_seq, view.seth.sack_seq);
            if (newest) begin
              row.seq_valid = 1'b1;
              row.sack_seq = view.seth.sack_seq;
              row.bp_level = view.cc.bp_level;
              new_mpr = clamp_mpr(view.seth.mpr_blocks);
              new_imm = view.seth.imm_limit;
            end else begin
              out.inc_stale_sack = 1'b1;
            end
            new_edge = psn_edge(row_i.edge_psn, terms_i.sack_cum, new_mpr);
            row.cum_ack = terms_i.sack_cum;
            row.mpr = new_mpr;
            row.imm_limit = new_imm;
            row.edge_psn = new_edge;
            row.blk_valid = row_i.blk_valid & ~terms_i.pass_mask;
            row.pend_sum = row_i.pend_sum & ~terms_i.pass_mask;
            placed_move = psn_lt(row_i.placed, view.seth.placed_psn);
            if (placed_move) begin
              row.placed = view.seth.placed_psn;
            end
            out.edge_valid = new_edge != row_i.edge_psn || new_imm != row_i.imm_limit;
            out.edge_evt.edge_psn = new_edge;
            out.edge_evt.imm_limit = new_imm;
            // While a retransmit of the QP may still read host memory, its
            // placed-through moves wait, so no completion frees that buffer.
            out.placed.placed_psn = view.seth.placed_psn;
            if (placed_move) begin
              row.placed_held = rtx_holding(row_i.rtx_busy);
              if (!rtx_holding(row_i.rtx_busy)) begin
                if (!row_i.placed_dirty && placed_room_i) begin
                  out.placed_valid = 1'b1;
                end else begin
                  row.placed_pend  = 1'b1;
                  row.placed_dirty = 1'b1;
                  out.placed_dirty = !row_i.placed_dirty;
                end
              end
            end

            // Progress restarts the ACK timer and the retry counts. A QP left idle disarms it and
            // drops the old node by its generation, so its next commit arms a fresh deadline.
            progress = terms_i.sack_cum != row_i.cum_ack || placed_move;
            if (progress) begin
              row.expiries = '0;
              row.rnr_count = '0;
              row.ack_interval = row_i.ack_timeout;
              row.ack_gen = row_i.ack_gen + 1'b1;
              row.ack_armed = row.cum_ack != row_i.next_psn || row.placed != row_i.next_psn;
              out.ack_arm_valid = row.ack_armed;
              out.ack_arm.tag = row.ack_gen;
            end

            out.job_valid = 1'b1;
            out.job.kind = JobSack;
            out.job.new_cum = terms_i.sack_cum;
            out.job.base = view.seth.bitmap_base;
            out.job.mask = view.seth.bitmap;
            out.job.newest = newest;
            out.job.rtt = now_i - view.cc.ts - view.cc.service_time;
            out.job.ecn_count = view.cc.ecn_count;
            out.job.pkt_count = view.cc.pkt_count;
            out.job.bp_level = newest ? view.cc.bp_level : row_i.bp_level;
            out.job.refl_marked = view.cc.ev_marked;
            out.job.refl_path = view.cc.path;
          end
        end

        ActWalkBlk: begin
          out.fg_load = 1'b1;
          out.fg_release = view.walk.release_blk;
          out.fg_done = view.walk.done;
          if (op_i.blk_valid) begin
            frees = (view.walk.cum_mask | view.walk.sack_mask) & ~bits_i.sacked;
            out.fg_frees = frees;
            if (view.walk.sack_mask != '0 && !view.walk.release_blk) begin
              out.bits_we = 1'b1;
              bits.sacked = bits_i.sacked | view.walk.sack_mask;
            end
          end
        end

        ActFree: begin
          freed = view.free.has_entry & live_i;
          out.ift_free = freed;
          if (freed != '0) begin
            out.row_we = 1'b1;
            if (view.free.acked) begin
              row.st_acked  = row_i.st_acked + 32'(freed[0]) + 32'(freed[1]);
              out.inc_acked = 2'(freed[0]) + 2'(freed[1]);
            end
          end
          freed_bytes = acc_i.bytes + (freed[0] ? 32'(pair_i[0].len) : '0) +
              (freed[1] ? 32'(pair_i[1].len) : '0);
          out.acc.bytes = freed_bytes;
          out.blk_free = view.free.release_blk;
          if (view.free.done) begin
            out.retire = 1'b1;
            unique case (job_i.kind)
              JobSack: begin
                // A SACK that counts no data packet reflects none, or one that an earlier SACK
                // already reflected, so it gives no RTT sample and no path.
                reflected = job_i.newest && job_i.pkt_count != '0;
                out.ack.acked_bytes = freed_bytes;
                out.ack.rtt_valid = reflected;
                out.ack.rtt = job_i.rtt;
                out.ack.ecn_count = job_i.newest ? job_i.ecn_count : '0;
                out.ack.pkt_count = job_i.newest ? job_i.pkt_count : '0;
                out.ack.bp_level = job_i.bp_level;
                out.ack.refl_valid = reflected;
                out.ack.refl_marked = reflected && job_i.refl_marked;
                out.ack.refl_path = reflected ? job_i.refl_path : '0;
                out.ack_valid = job_i.newest || freed_bytes != '0;
                if (terms_i.active && row_i.cum_ack == row_i.next_psn && row_i.blk_valid != '0 &&
                    !row_i.release_sent) begin
                  out.release_valid = release_room_i;
                  out.inc_release_drop = !release_room_i;
                  out.row_we = release_room_i;
                  row.release_sent = release_room_i;
                end
              end
              JobErr: begin
                out.placed.flush = 1'b1;
                out.placed.code = job_i.code;
                out.placed.placed_psn = row_i.placed;
                if (!row_i.placed_dirty && placed_room_i) begin
                  out.placed_valid = 1'b1;
                end else begin
                  out.row_we = 1'b1;
                  row.flush_pend = 1'b1;
                  row.flush_code = job_i.code;
                  row.placed_dirty = 1'b1;
                  out.placed_dirty = !row_i.placed_dirty;
                end
              end
              default: ;
            endcase
            out.acc = '0;
          end
        end

        // A packet-done event can overtake its own commit copy, so the count
        // may go below zero and holds only while above it.
        ActRtxDone: begin
          out.row_we   = 1'b1;
          row.rtx_busy = row_i.rtx_busy - 1'b1;
          if (!rtx_holding(row.rtx_busy) && row_i.placed_held) begin
            row.placed_held = 1'b0;
            out.placed.placed_psn = row_i.placed;
            if (terms_i.active && !row_i.placed_dirty && placed_room_i) begin
              out.placed_valid = 1'b1;
            end else if (terms_i.active) begin
              row.placed_pend  = 1'b1;
              row.placed_dirty = 1'b1;
              out.placed_dirty = !row_i.placed_dirty;
            end
          end
        end

        // The QP's newest placed-through PSN leaves, then its flush. A retransmit committed
        // since the move was queued holds the move again, and a flush drops a held move.
        ActPlacedEmit: begin
          out.row_we = 1'b1;
          out.placed.placed_psn = row_i.placed;
          if (row_i.placed_pend && !rtx_holding(row_i.rtx_busy)) begin
            out.placed_valid = 1'b1;
            row.placed_pend  = 1'b0;
            row.placed_dirty = row_i.flush_pend;
            out.placed_dirty = row_i.flush_pend;
          end else if (row_i.flush_pend) begin
            out.placed_valid = 1'b1;
            out.placed.flush = 1'b1;
            out.placed.code  = row_i.flush_code;
            row.placed_pend  = 1'b0;
            row.flush_pend   = 1'b0;
            row.placed_dirty = 1'b0;
          end else begin
            row.placed_held  = row_i.placed_held || row_i.placed_pend;
            row.placed_pend  = 1'b0;
            row.placed_dirty = 1'b0;
          end
        end

        ActQpInit: begin
          out.row_we = 1'b1;
          out.qp_set = 1'b1;
          row = '0;
          row.pkt_timer_en = row_i.pkt_timer_en;
          row.pkt_timeout = row_i.pkt_timeout;
          row.ack_timeout = row_i.ack_timeout;
          row.retry_limit = row_i.retry_limit;
          row.rnr_limit = row_i.rnr_limit;
          row.mpr_max = row_i.mpr_max;
          row.imm_ring_log2 = row_i.imm_ring_log2;
          // retransmits of the previous connection still finish against the count
          row.rtx_busy = qp_valid_i ? row_i.rtx_busy : '0;
          // the QP may still wait in the retransmit and dirty queues, and its path gate
          // stays as it was
          row.queued = qp_valid_i && row_i.queued;
          row.path_closed = qp_valid_i && row_i.path_closed;
          row.placed_dirty = qp_valid_i && row_i.placed_dirty;
          row.flush_pend = qp_valid_i && row_i.flush_pend;
          row.flush_code = qp_valid_i ? row_i.flush_code : ErrNone;
          row.mpr = clamp_mpr(8'(row_i.mpr_max));
          // a new connection starts at its own PSN, with the edge set directly
          row.next_psn = op_i.psn;
          row.cum_ack = op_i.psn;
          row.placed = op_i.psn;
          row.edge_psn = {op_i.psn[PsnW-1:BlockPsnW], BlockPsnW'(0)} + (PsnW'(row.mpr) << BlockPsnW);
          row.imm_limit = 16'(1) << row_i.imm_ring_log2;
          row.ack_interval = row_i.ack_timeout;
          out.edge_valid = 1'b1;
          out.edge_evt.edge_psn = row.edge_psn;
          out.edge_evt.imm_limit = row.imm_limit;
        end

        // The row is closed rather than forgotten, so its next QP ready still
        // finds the count of the previous connection's unfinished retransmits.
        ActQpReset: begin
          out.row_we = 1'b1;
          row.closed = 1'b1;
        end

        ActCfg: begin
          out.cfg_rsp_valid = 1'b1;
          if (view.cfg.table_id == TblQpc && 32'(view.cfg.index) < NumQp) begin
            if (view.cfg.write) begin
              out.row_we = 1'b1;
              row.pkt_timer_en = view.cfg.pkt_timer_en;
              row.pkt_timeout = view.cfg.pkt_timeout;
              row.ack_timeout = view.cfg.ack_timeout;
              row.retry_limit = view.cfg.retry_limit;
              row.rnr_limit = view.cfg.rnr_limit;
              row.mpr_max = view.cfg.mpr_max;
              row.imm_ring_log2 = view.cfg.imm_ring_log2;
            end else begin
              qpc_t qpc;
              qpc = '0;
              qpc.pkt_timer_en = row_i.pkt_timer_en;
              qpc.pkt_timeout = row_i.pkt_timeout;
              qpc.ack_timeout = row_i.ack_timeout;
              qpc.retry_limit = row_i.retry_limit;
              qpc.resource_retry_limit = row_i.rnr_limit;
              qpc.mpr_max_blocks = row_i.mpr_max;
              qpc.imm_ring_log2 = row_i.imm_ring_log2;
              out.cfg_rsp.rdata = CfgRowW'(qpc);
            end
          end else if (view.cfg.table_id == TblStats && !view.cfg.write && 32'(view.cfg.index) < NumQp) begin
            out.cfg_rsp.rdata = CfgRowW'({
              row_i.st_nack, row_i.st_timeouts, row_i.st_rtx, row_i.st_acked
            });
          end else if (view.cfg.table_id == TblStats && !view.cfg.write && view.cfg.index == StatsUnitRow) begin
            out.cfg_rsp.rdata = CfgRowW'(stats_i);
          end else if (view.cfg.table_id == TblStats && !view.cfg.write && view.cfg.index == StatsDropRow) begin
            out.cfg_rsp.rdata = CfgRowW'(drops_i);
          end else begin
            out.cfg_rsp.err = 1'b1;
          end
        end

        default: ;
      endcase
    end

    // job snapshot of the window before this operation's changes
    out.job.qp = op_i.qp;
    out.job.old_cum = row_i.cum_ack;
    if (op_i.kind != ActSack && op_i.kind != ActCmdErr) begin
      out.job.new_cum = row_i.cum_ack;
    end
    out.job.next_psn = row_i.next_psn;
    out.job.blk_valid = old_valid;
    out.job.blk_map = row_i.blk_map;

    out.row = row;
    out.bits = bits;
    out.dyn = dyn;
  end

  assign out_o = out;

endmodule
