`include "lug_assert.svh"

module lug_tracker_exec_loss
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
    peth_t peth;
    logic pend;
    logic probe;
    logic [PlaneIdxW-1:0] probe_plane;
    logic [EvW-1:0] probe_ev;
    err_code_e raise_code;
    logic raise;
    logic [BlockPsns-1:0] remaining;
    logic rnr_hold;

    row = row_i;
    bits = bits_i;
    dyn = dyn_i;
    pend = 1'b0;
    probe = 1'b0;
    probe_plane = row_i.last_plane;
    probe_ev = row_i.last_ev;
    raise = 1'b0;
    raise_code = ErrNone;
    remaining = '0;
    // a QP already due for a PSN whose own backoff has ended is not held by a later round
    rnr_hold = terms_i.backoff_running && !row_i.rnr_due;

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
        ActNackLookup: begin
          out.row_we = 1'b1;
          unique case (view.nack.reason)
            NackTrimmed: row.st_nack[0] = row_i.st_nack[0] + 1'b1;
            NackResource: row.st_nack[1] = row_i.st_nack[1] + 1'b1;
            NackAccess: row.st_nack[2] = row_i.st_nack[2] + 1'b1;
            NackRemoteErr: row.st_nack[3] = row_i.st_nack[3] + 1'b1;
            default: ;
          endcase
          if (view.nack.reason >= NackTrimmed && view.nack.reason <= NackRemoteErr) begin
            out.inc_nack[view.nack.reason-1] = 1'b1;
          end
          if (terms_i.active && psn_lt(op_i.psn, row_i.next_psn)) begin
            if (view.nack.reason == NackRemoteErr) begin
              raise = 1'b1;
              raise_code = ErrRemOp;
            end else if (psn_le(row_i.cum_ack, op_i.psn) && row_i.blk_valid[terms_i.slot]) begin
              out.recirc_valid = 1'b1;
              out.recirc.kind = ActNackApply;
              out.recirc.psn = op_i.psn;
              out.recirc.blk_valid = 1'b1;
              out.recirc.blk = row_i.blk_map[terms_i.slot];
              out.recirc.data = op_i.data;
            end else begin
              out.inc_drop[2] = 1'b1;
            end
          end else begin
            out.inc_drop[2] = 1'b1;
          end
        end

        ActNackApply: begin
          // a reason the tracker does not act on is dropped here and counted once
          out.inc_drop[3] = !(terms_i.active && !row_i.err_raised && terms_i.entry_ok && terms_i.in_window &&
                            !bits_i.sacked[terms_i.offset] && dyn_i.attempt == view.nack.attempt) ||
              !(view.nack.reason inside {NackTrimmed, NackResource, NackAccess});
          if (terms_i.active && !row_i.err_raised && terms_i.entry_ok && terms_i.in_window &&
              !bits_i.sacked[terms_i.offset] && dyn_i.attempt == view.nack.attempt) begin
            unique case (view.nack.reason)
              NackAccess: begin
                raise = 1'b1;
                raise_code = ErrRemAccess;
              end
              NackTrimmed: begin
                out.path_valid = 1'b1;
                out.path.kind  = PathEvtTrim;
                if (dyn_i.losses >= row_i.retry_limit) begin
                  raise = 1'b1;
                  raise_code = ErrRetryExc;
                end else begin
                  out.dyn_we = 1'b1;
                  dyn.losses = dyn_i.losses + 1'b1;
                  // a QP that may not retransmit now keeps the PSN pending instead
                  if (row_i.path_closed || rnr_hold) begin
                    pend = 1'b1;
                  end else begin
                    out.fast_valid = 1'b1;
                    // a PSN already pending would otherwise be offered again by the search
                    out.bits_we = 1'b1;
                    bits.pending[terms_i.offset] = 1'b0;
                  end
                end
              end
              // one count per backoff round, however many NACKs the round meets
              NackResource: begin
                out.row_we = 1'b1;
                if (!terms_i.backoff_running && row_i.rnr_count >= row_i.rnr_limit) begin
                  raise = 1'b1;
                  raise_code = ErrRnrExc;
                end else begin
                  if (!terms_i.backoff_running) begin
                    row.rnr_count = row_i.rnr_count + 1'b1;
                    row.rnr_run   = 1'b1;
                    row.rnr_end   = terms_i.backoff_deadline;
                  end
                  out.pkt_arm_valid = 1'b1;
                  out.pkt_arm.deadline = terms_i.backoff_deadline;
                  out.pkt_arm.backoff = 1'b1;
                end
              end
              default: ;
            endcase
          end
        end

        ActTimerEntry: begin
          if (live_i[0] && op_i.tag == {dyn_i.gen, dyn_i.attempt}) begin
            out.recirc_valid = 1'b1;
            out.recirc.kind = ActLoss;
            out.recirc.qp = static_i.qp;
            out.recirc.psn = static_i.psn;
            out.recirc.blk_valid = 1'b1;
            out.recirc.blk = static_i.blk;
            out.recirc.ift_valid = 1'b1;
            out.recirc.ift = op_i.ift;
            out.recirc.tag = op_i.tag;
            out.recirc.sub = op_i.sub;
          end
        end

        ActAckTimer: begin
          if (terms_i.active && !row_i.err_raised && row_i.ack_armed && op_i.tag == row_i.ack_gen) begin
            out.row_we  = 1'b1;
            row.rnr_run = terms_i.backoff_running;
            if (!terms_i.outstanding) begin
              row.ack_armed = 1'b0;
            end else if (row_i.expiries >= 8'(row_i.retry_limit)) begin
              row.ack_armed = 1'b0;
              raise = 1'b1;
              raise_code = ErrRetryExc;
            end else begin
              row.expiries = row_i.expiries + 1'b1;
              row.ack_interval = terms_i.next_interval;
              row.ack_gen = row_i.ack_gen + 1'b1;
              out.ack_arm_valid = 1'b1;
              out.ack_arm.tag = row.ack_gen;
              out.ack_arm.deadline = deadline(tick_i, terms_i.next_interval);
              row.st_timeouts = row_i.st_timeouts + 1'b1;
              out.inc_timeout = 1'b1;
              if (row_i.cum_ack != row_i.next_psn && row_i.blk_valid[terms_i.cum_slot]) begin
                out.recirc_valid = 1'b1;
                out.recirc.kind = ActLoss;
                out.recirc.psn = row_i.cum_ack;
                out.recirc.blk_valid = 1'b1;
                out.recirc.blk = row_i.blk_map[terms_i.cum_slot];
                out.recirc.sub = LossProbe;
              end else begin
                probe = 1'b1;
              end
            end
          end
        end

        ActLoss: begin
          if (op_i.sub == LossProbe && terms_i.active) begin
            probe = 1'b1;
            if (terms_i.entry_ok) begin
              probe_plane = dyn_i.plane;
              probe_ev = dyn_i.ev;
            end
          end
          if (terms_i.active && !row_i.err_raised && terms_i.entry_ok && terms_i.in_window && !bits_i.sacked[terms_i.offset] &&
              (op_i.sub == LossProbe || op_i.tag == {dyn_i.gen, dyn_i.attempt})) begin
            if (op_i.sub == LossBackoff) begin
              pend = 1'b1;
            end else begin
              if (op_i.sub == LossTimeout) begin
                out.path_valid = 1'b1;
                out.path.kind = PathEvtTimeout;
                out.row_we = 1'b1;
                row.st_timeouts = row_i.st_timeouts + 1'b1;
                out.inc_timeout = 1'b1;
              end
              if (dyn_i.losses >= row_i.retry_limit) begin
                raise = 1'b1;
                raise_code = ErrRetryExc;
              end else begin
                out.dyn_we = 1'b1;
                dyn.losses = dyn_i.losses + 1'b1;
                pend = 1'b1;
              end
            end
          end
        end

        ActPend: begin
          if (terms_i.active && terms_i.in_window && row_i.blk_valid[terms_i.slot] && row_i.blk_map[terms_i.slot] == op_i.blk &&
              !bits_i.sacked[terms_i.offset]) begin
            pend = 1'b1;
          end
        end

        ActOfferQp: begin
          out.row_we = 1'b1;
          if (!terms_i.active || row_i.err_raised || !terms_i.sum_found) begin
            row.queued = 1'b0;
            out.offer_done = 1'b1;
          end else if (row_i.held || row_i.path_closed || rnr_hold) begin
            row.queued = 1'b0;
            row.held = 1'b1;
            out.offer_done = 1'b1;
          end else if (!row_i.blk_valid[terms_i.pick_slot]) begin
            row.pend_sum[terms_i.pick_slot] = 1'b0;
            out.recirc_valid = 1'b1;
            out.recirc.kind = ActOfferQp;
          end else begin
            out.recirc_valid = 1'b1;
            out.recirc.kind = ActOfferBlk;
            out.recirc.psn = psn_block_start(row_i.cum_ack) +
                (PsnW'(terms_i.sum_index) << BlockPsnW);
            out.recirc.blk_valid = 1'b1;
            out.recirc.blk = row_i.blk_map[terms_i.pick_slot];
          end
        end

        ActOfferBlk: begin
          out.row_we = 1'b1;
          if (!terms_i.active || row_i.err_raised) begin
            row.queued = 1'b0;
            out.offer_done = 1'b1;
          end else if (!terms_i.cand_found || !row_i.blk_valid[terms_i.slot] ||
                       row_i.blk_map[terms_i.slot] != op_i.blk) begin
            out.bits_we = 1'b1;
            bits.pending = '0;
            row.pend_sum[terms_i.slot] = 1'b0;
            if (row.pend_sum != '0) begin
              out.recirc_valid = 1'b1;
              out.recirc.kind  = ActOfferQp;
            end else begin
              row.queued = 1'b0;
              out.offer_done = 1'b1;
            end
          end else begin
            out.recirc_valid = 1'b1;
            out.recirc.kind = ActOfferPsn;
            out.recirc.psn = terms_i.start + PsnW'(terms_i.cand_index);
            out.recirc.blk_valid = 1'b1;
            out.recirc.blk = op_i.blk;
          end
        end

        ActOfferPsn: begin
          out.row_we = 1'b1;
          out.bits_we = 1'b1;
          bits.pending[terms_i.offset] = 1'b0;
          remaining = bits.pending & ~bits_i.sacked & terms_i.live_range;
          if (remaining == '0) begin
            row.pend_sum[terms_i.slot] = 1'b0;
          end
          if (!terms_i.active || row_i.err_raised) begin
            row.queued = 1'b0;
            out.offer_done = 1'b1;
          end else if (terms_i.entry_ok && terms_i.in_window && bits_i.pending[terms_i.offset] &&
                       !bits_i.sacked[terms_i.offset]) begin
            out.found_valid = 1'b1;
            out.offer_done  = 1'b1;
            if (row.pend_sum != '0 && !row_i.held && !row_i.path_closed && !rnr_hold) begin
              out.join_queue = 1'b1;
            end else begin
              row.queued = 1'b0;
              row.held   = row.pend_sum != '0;
            end
          end else if (row.pend_sum != '0) begin
            out.recirc_valid = 1'b1;
            out.recirc.kind  = ActOfferQp;
          end else begin
            row.queued = 1'b0;
            out.offer_done = 1'b1;
          end
        end

        // an offer the scheduler declined gives its attempt back and goes to the queue tail
        ActDecline: begin
          if (live_i[0] && dyn_i.gen == view.cmd.gen) begin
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
              out.recirc.sub = 2'd1;
            end
          end
        end

        // path gate of the QP, whose held PSNs join again when it opens
        ActGate: begin
          out.row_we = 1'b1;
          row.path_closed = !op_i.sub[0];
          if (op_i.sub[0] && row_i.held && terms_i.active && !row_i.err_raised && !rnr_hold) begin
            row.held = 1'b0;
            if (!row_i.queued && row_i.pend_sum != '0) begin
              row.queued = 1'b1;
              out.join_queue = 1'b1;
            end
          end
        end

        default: ;
      endcase

      // A lost PSN sets its pending bit and its block's summary bit, and the QP joins the
      // retransmit queue once. A QP whose path gate is closed or whose resource backoff runs
      // is held out of the queue instead, and so is one whose command found no path. The
      // gate opening, the backoff's expiry or the next loss brings it back.
      if (pend) begin
        out.row_we = 1'b1;
        out.bits_we = 1'b1;
        bits.pending[terms_i.offset] = 1'b1;
        row.pend_sum[terms_i.slot] = 1'b1;
        if (op_i.kind == ActLoss && op_i.sub == LossBackoff) begin
          row.rnr_due = 1'b1;
        end
        if ((op_i.kind == ActPend && op_i.sub == 2'd0) || row_i.path_closed ||
            (rnr_hold && !row.rnr_due)) begin
          row.held = 1'b1;
        end else begin
          row.held = 1'b0;
          if (!row_i.queued) begin
            row.queued = 1'b1;
            out.join_queue = 1'b1;
          end
        end
      end

      // a QP out of the queue is due again only through a new backoff expiry
      if (!row.queued) begin
        row.rnr_due = 1'b0;
      end

      // probe on the plane of the oldest unacknowledged packet
      if (probe) begin
        out.row_we = 1'b1;
        row.probe_seq = row_i.probe_seq + 1'b1;
        peth = '0;
        peth.probe_seq = row_i.probe_seq;
        peth.ts = now_i;
        out.ctrl_valid = 1'b1;
        out.ctrl.kind = CtrlRprobe;
        out.ctrl.qp = op_i.qp;
        out.ctrl.plane = probe_plane;
        out.ctrl.ev = probe_ev;
        out.ctrl.psn = row_i.cum_ack;
        out.ctrl.ext = {peth, (ExtHdrW - $bits(peth_t))'(0)};
      end

      // a QP raises an error once
      if (raise && !row_i.err_raised) begin
        out.row_we = 1'b1;
        row.err_raised = 1'b1;
        row.err_code = raise_code;
        out.err_valid = 1'b1;
        out.err.code = raise_code;
        out.inc_error = 1'b1;
      end
    end

    out.row  = row;
    out.bits = bits;
    out.dyn  = dyn;
    // The entry takes the offered attempt at once, so a NACK or timer of the attempt before,
    // arriving while the offer waits, no longer matches and cannot offer the PSN a second time.
    if (out.found_valid || out.fast_valid) begin
      out.retx = make_retx(static_i, dyn_i, op_i.ift);
      out.dyn_we = 1'b1;
      out.dyn.attempt = dyn_i.attempt + 1'b1;
    end
  end


  assign out_o = out;

endmodule
