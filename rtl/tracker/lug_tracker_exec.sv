`include "lug_assert.svh"

module lug_tracker_exec
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // operation in E2 and the state it read, of which each uses a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                    valid_i,
    input op_t                     op_i,
    input logic                    qp_valid_i,
    input qp_row_t                 row_i,
    input blk_bits_t               bits_i,
    input slot_t                   slot_i,
    input slot_t       [      1:0] pair_i,
    input ift_dyn_t                dyn_i,
    input ift_static_t             static_i,
    input logic        [      1:0] live_i,
    input logic        [TickW-1:0] tick_i,
    input logic        [  TsW-1:0] now_i,
    input glb_cfg_t                glb_i,
    input walk_job_t               job_i,
    input acc_t                    acc_i,
    input unit_stats_t             stats_i,
    input drop_stats_t             drops_i,
    input logic                    rtx_hold_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // state updates
    output logic                        row_we_o,
    output qp_row_t                     row_o,
    output logic                        bits_we_o,
    output blk_bits_t                   bits_o,
    output logic                        dyn_we_o,
    output ift_dyn_t                    dyn_o,
    output logic                        static_we_o,
    output ift_static_t                 static_o,
    output logic                        slot_we_o,
    output logic        [SlotAddrW-1:0] slot_addr_o,
    output slot_t                       slot_o,
    output logic                        live_set_o,
    output logic        [          1:0] ift_free_o,
    output logic                        blk_free_o,
    output logic                        qp_set_o,
    output logic                        qp_clear_o,
    output acc_t                        acc_o,

    // follow-up work
    output logic                      recirc_valid_o,
    output op_t                       recirc_o,
    output logic                      job_valid_o,
    output walk_job_t                 job_o,
    output logic                      fg_load_o,
    output logic      [BlockPsns-1:0] fg_frees_o,
    output logic                      fg_release_o,
    output logic                      fg_done_o,
    output logic                      retire_o,
    output logic                      join_o,
    output logic                      offer_done_o,
    output logic                      found_valid_o,
    output logic                      fast_valid_o,
    output retx_t                     retx_o,
    output logic                      pkt_arm_valid_o,
    output arm_req_t                  pkt_arm_o,
    output logic                      ack_arm_valid_o,
    output arm_req_t                  ack_arm_o,

    // unit outputs
    output logic         edge_valid_o,
    output edge_evt_t    edge_o,
    output logic         release_valid_o,
    output release_req_t release_o,
    output logic         ctrl_valid_o,
    output ctrl_req_t    ctrl_o,
    output logic         placed_valid_o,
    output placed_evt_t  placed_o,
    output logic         ack_valid_o,
    output ack_evt_t     ack_o,
    output logic         path_valid_o,
    output path_evt_t    path_o,
    output logic         err_valid_o,
    output err_req_t     err_o,
    output logic         cfg_rsp_valid_o,
    output cfg_rsp_t     cfg_rsp_o,

    // statistics
    output logic [1:0] inc_acked_o,
    output logic       inc_rtx_o,
    output logic       inc_timeout_o,
    output logic [3:0] inc_nack_o,
    output logic       inc_sack_o,
    output logic       inc_stale_sack_o,
    output logic       inc_error_o,
    output logic       inc_stale_wb_o,
    output logic [3:0] inc_drop_o
);

  // views of the operation data
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_data_t cmd;
  nack_data_t nack;
  walk_data_t walk;
  free_data_t free;
  cfg_data_t cfg;
  seth_t seth;
  cc_state_t cc;

  assign cmd  = cmd_data_t'(op_i.data[$bits(cmd_data_t)-1:0]);
  assign nack = nack_data_t'(op_i.data[$bits(nack_data_t)-1:0]);
  assign walk = walk_data_t'(op_i.data[$bits(walk_data_t)-1:0]);
  assign free = free_data_t'(op_i.data[$bits(free_data_t)-1:0]);
  assign cfg  = cfg_data_t'(op_i.data[$bits(cfg_data_t)-1:0]);
  assign seth = seth_t'(op_i.data[ExtHdrW-1-:$bits(seth_t)]);
  assign cc   = cc_state_t'(op_i.data[ExtHdrW-$bits(seth_t)-1-:$bits(cc_state_t)]);
  /* verilator lint_on UNUSEDSIGNAL */

  // terms shared by the operations
  logic [WinSlotW-1:0] slot;
  logic [BlockPsnW-1:0] offset;
  logic [PsnW-1:0] start;
  logic in_window;
  logic entry_ok;
  logic active;
  logic outstanding;
  logic [BlockPsns-1:0] live_range;
  logic [TickW-1:0] pkt_deadline;
  logic [TickW-1:0] ack_deadline;
  logic [TickW-1:0] backoff_deadline;
  logic [15:0] next_interval;
  logic [WinSlotW-1:0] cum_slot;
  logic sum_found;
  logic [WinSlotW-1:0] sum_index;
  logic [WinSlotW-1:0] pick_slot;
  logic cand_found;
  logic [BlockPsnW-1:0] cand_index;
  logic [PsnW-1:0] sack_cum;
  logic [MaxMprBlocks-1:0] pass_mask;

  lug_tracker_terms u_terms (
      .op_i              (op_i),
      .qp_valid_i        (qp_valid_i),
      .row_i             (row_i),
      .bits_i            (bits_i),
      .static_i          (static_i),
      .live_i            (live_i[0]),
      .tick_i            (tick_i),
      .glb_i             (glb_i),
      .sack_cum_ack_i    (seth.cum_ack),
      .slot_o            (slot),
      .offset_o          (offset),
      .start_o           (start),
      .in_window_o       (in_window),
      .entry_ok_o        (entry_ok),
      .active_o          (active),
      .outstanding_o     (outstanding),
      .live_range_o      (live_range),
      .pkt_deadline_o    (pkt_deadline),
      .ack_deadline_o    (ack_deadline),
      .backoff_deadline_o(backoff_deadline),
      .next_interval_o   (next_interval),
      .cum_slot_o        (cum_slot),
      .sum_found_o       (sum_found),
      .sum_index_o       (sum_index),
      .pick_slot_o       (pick_slot),
      .cand_found_o      (cand_found),
      .cand_index_o      (cand_index),
      .sack_cum_o        (sack_cum),
      .pass_mask_o       (pass_mask)
  );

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
    logic [BlkW-1:0] data_blk;
    logic [PsnW-1:0] new_edge;
    logic [MprBlkW-1:0] new_mpr;
    logic [15:0] new_imm;
    logic newest;
    logic placed_move;
    logic progress;
    logic [MaxMprBlocks-1:0] old_valid;
    logic [BlockPsns-1:0] remaining;
    logic [BlockPsns-1:0] frees;
    logic [1:0] freed;
    logic [31:0] freed_bytes;

    row = row_i;
    bits = bits_i;
    dyn = dyn_i;
    pend = 1'b0;
    probe = 1'b0;
    probe_plane = row_i.last_plane;
    probe_ev = row_i.last_ev;
    raise = 1'b0;
    raise_code = ErrNone;
    data_blk = row_i.blk_map[slot];
    new_edge = row_i.edge_psn;
    new_mpr = row_i.mpr;
    new_imm = row_i.imm_limit;
    newest = 1'b0;
    placed_move = 1'b0;
    progress = 1'b0;
    old_valid = row_i.blk_valid;
    remaining = '0;
    frees = '0;
    freed = '0;
    freed_bytes = '0;

    row_we_o = 1'b0;
    bits_we_o = 1'b0;
    dyn_we_o = 1'b0;
    static_we_o = 1'b0;
    static_o = '0;
    slot_we_o = 1'b0;
    slot_addr_o = {op_i.blk, offset};
    slot_o = '0;
    live_set_o = 1'b0;
    ift_free_o = '0;
    blk_free_o = 1'b0;
    qp_set_o = 1'b0;
    qp_clear_o = 1'b0;
    acc_o = acc_i;
    recirc_valid_o = 1'b0;
    recirc_o = '0;
    recirc_o.qp = op_i.qp;
    job_valid_o = 1'b0;
    job_o = '0;
    fg_load_o = 1'b0;
    fg_frees_o = '0;
    fg_release_o = 1'b0;
    fg_done_o = 1'b0;
    retire_o = 1'b0;
    join_o = 1'b0;
    offer_done_o = 1'b0;
    found_valid_o = 1'b0;
    fast_valid_o = 1'b0;
    retx_o = make_retx(static_i, dyn_i, op_i.ift);
    pkt_arm_valid_o = 1'b0;
    pkt_arm_o = '0;
    pkt_arm_o.node = NodeW'(op_i.ift);
    pkt_arm_o.deadline = pkt_deadline;
    pkt_arm_o.tag = {dyn_i.gen, dyn_i.attempt};
    ack_arm_valid_o = 1'b0;
    ack_arm_o = '0;
    ack_arm_o.node = NodeW'(IftEntries) + NodeW'(op_i.qp);
    ack_arm_o.deadline = ack_deadline;
    edge_valid_o = 1'b0;
    edge_o = '0;
    edge_o.qp = op_i.qp;
    release_valid_o = 1'b0;
    release_o.qp = op_i.qp;
    release_o.next_psn = row_i.next_psn;
    ctrl_valid_o = 1'b0;
    ctrl_o = '0;
    placed_valid_o = 1'b0;
    placed_o = '0;
    placed_o.qp = op_i.qp;
    placed_o.code = ErrNone;
    ack_valid_o = 1'b0;
    ack_o = '0;
    ack_o.qp = op_i.qp;
    path_valid_o = 1'b0;
    path_o = '0;
    path_o.qp = op_i.qp;
    path_o.path = dyn_i.path;
    path_o.weight = 8'd1;
    err_valid_o = 1'b0;
    err_o.qp = op_i.qp;
    err_o.code = ErrNone;
    cfg_rsp_valid_o = 1'b0;
    cfg_rsp_o = '0;
    inc_acked_o = '0;
    inc_drop_o = '0;
    inc_rtx_o = 1'b0;
    inc_timeout_o = 1'b0;
    inc_nack_o = '0;
    inc_sack_o = 1'b0;
    inc_stale_sack_o = 1'b0;
    inc_error_o = 1'b0;
    inc_stale_wb_o = 1'b0;

    if (valid_i) begin
      unique case (op_i.kind)
        ActCmdData: begin
          row_we_o = 1'b1;
          row.next_psn = op_i.psn + 1'b1;
          row.release_sent = 1'b0;
          if (cmd.new_block) begin
            row.blk_map[slot] = op_i.blk;
            row.blk_valid[slot] = 1'b1;
            data_blk = op_i.blk;
            bits_we_o = 1'b1;
            bits = '0;
          end
          if (!cmd.no_path) begin
            row.last_plane = cmd.plane;
            row.last_ev = cmd.ev;
          end

          dyn_we_o = 1'b1;
          // an entry never used since reset starts at generation 0
          dyn.gen = op_i.sub[0] ? '0 : dyn_i.gen + 1'b1;
          dyn.attempt = cmd.attempt;
          dyn.losses = '0;
          dyn.path = cmd.path;
          // a packet never sent takes the last sent one's plane for probes
          dyn.plane = cmd.no_path ? row_i.last_plane : cmd.plane;
          dyn.ev = cmd.no_path ? row_i.last_ev : cmd.ev;
          dyn.ts = cmd.ts;
          dyn.line = cmd.line;
          // a packet that found no path never filled its lines, so its
          // position is recorded one lap back to fail the residency check
          dyn.lap = cmd.no_path ? cmd.lap - 1'b1 : cmd.lap;
          live_set_o = 1'b1;
          static_we_o = 1'b1;
          static_o.qp = op_i.qp;
          static_o.blk = data_blk;
          static_o.psn = op_i.psn;
          static_o.last_psn = cmd.last_psn;
          static_o.first = cmd.first;
          static_o.last = cmd.last;
          static_o.msg = cmd.msg;
          static_o.offset = cmd.offset;
          static_o.len = cmd.len;
          static_o.imm_msn = cmd.imm_msn;
          slot_we_o = 1'b1;
          slot_addr_o = {data_blk, offset};
          slot_o.ift = op_i.ift;
          slot_o.len = cmd.len;

          // timers
          pkt_arm_o.tag = {dyn.gen, cmd.attempt};
          pkt_arm_valid_o = row_i.pkt_timer_en && !cmd.no_path;
          if (!row_i.ack_armed) begin
            row.ack_armed = 1'b1;
            row.ack_gen = row_i.ack_gen + 1'b1;
            ack_arm_valid_o = 1'b1;
            ack_arm_o.tag = row.ack_gen;
            ack_arm_o.deadline = deadline(tick_i, row_i.ack_interval);
          end

          // a command with no path goes back as pending
          if (cmd.no_path) begin
            recirc_valid_o = 1'b1;
            recirc_o.kind = ActPend;
            recirc_o.psn = op_i.psn;
            recirc_o.blk_valid = 1'b1;
            recirc_o.blk = data_blk;
          end
        end

        ActCmdRtx: begin
          if (rtx_hold_i && !cmd.no_path) begin
            row_we_o = 1'b1;
            row.rtx_busy = row_i.rtx_busy + 1'b1;
          end
          if (live_i[0] && dyn_i.gen == cmd.gen) begin
            if (cmd.no_path) begin
              // a retransmit that found no path gives its attempt back
              if (dyn_i.attempt == cmd.attempt) begin
                dyn_we_o = 1'b1;
                dyn.attempt = cmd.attempt - 1'b1;
              end
              if (row_i.blk_valid[slot]) begin
                recirc_valid_o = 1'b1;
                recirc_o.kind = ActPend;
                recirc_o.psn = op_i.psn;
                recirc_o.blk_valid = 1'b1;
                recirc_o.blk = row_i.blk_map[slot];
              end
            end else begin
              dyn_we_o = 1'b1;
              dyn.attempt = cmd.attempt;
              dyn.path = cmd.path;
              dyn.plane = cmd.plane;
              dyn.ev = cmd.ev;
              dyn.ts = cmd.ts;
              dyn.line = cmd.line;
              dyn.lap = cmd.lap;
              pkt_arm_o.tag = {dyn_i.gen, cmd.attempt};
              pkt_arm_valid_o = row_i.pkt_timer_en;
              row_we_o = 1'b1;
              row.last_plane = cmd.plane;
              row.last_ev = cmd.ev;
              row.st_rtx = row_i.st_rtx + 1'b1;
              inc_rtx_o = 1'b1;
            end
          end else begin
            inc_stale_wb_o = 1'b1;
          end
        end

        ActCmdRelease: begin
          row_we_o = 1'b1;
          row.release_sent = 1'b0;
          if (row_i.cum_ack == row_i.next_psn && row_i.blk_valid != '0) begin
            row.blk_valid = '0;
            row.pend_sum = '0;
            job_valid_o = 1'b1;
            job_o.kind = JobRelease;
          end
        end

        ActCmdErr: begin
          if (!row_i.closed) begin
            row_we_o = 1'b1;
            row.closed = 1'b1;
            row.blk_valid = '0;
            row.pend_sum = '0;
            row.ack_armed = 1'b0;
            job_valid_o = 1'b1;
            job_o.kind = JobErr;
            job_o.new_cum = row_i.next_psn;
            job_o.code = row_i.err_raised ? row_i.err_code :
                err_code_e'(cmd.imm_msn[$bits(err_code_e)-1:0]);
          end
        end

        ActSack: begin
          inc_sack_o = 1'b1;
          if (!active || psn_lt(row_i.next_psn, seth.cum_ack)) begin
            inc_stale_sack_o = 1'b1;
            inc_drop_o[0] = !active;
            inc_drop_o[1] = active;
          end else begin
            row_we_o = 1'b1;
            newest   = !row_i.seq_valid || seq_newer(row_i.sack_seq, seth.sack_seq);
            if (newest) begin
              row.seq_valid = 1'b1;
              row.sack_seq = seth.sack_seq;
              row.bp_level = cc.bp_level;
              new_mpr = clamp_mpr(seth.mpr_blocks);
              new_imm = seth.imm_limit;
            end else begin
              inc_stale_sack_o = 1'b1;
            end
            new_edge = psn_edge(row_i.edge_psn, sack_cum, new_mpr);
            row.cum_ack = sack_cum;
            row.mpr = new_mpr;
            row.imm_limit = new_imm;
            row.edge_psn = new_edge;
            row.blk_valid = row_i.blk_valid & ~pass_mask;
            row.pend_sum = row_i.pend_sum & ~pass_mask;
            placed_move = psn_lt(row_i.placed, seth.placed_psn) &&
                psn_le(seth.placed_psn, row_i.next_psn);
            if (placed_move) begin
              row.placed = seth.placed_psn;
            end
            edge_valid_o = new_edge != row_i.edge_psn || new_imm != row_i.imm_limit;
            edge_o.edge_psn = new_edge;
            edge_o.imm_limit = new_imm;
            // While a retransmit of the QP may still read host memory, its
            // placed-through moves wait, so no completion frees that buffer.
            placed_valid_o = placed_move && !rtx_holding(row_i.rtx_busy);
            placed_o.placed_psn = seth.placed_psn;
            if (placed_move) begin
              row.placed_held = rtx_holding(row_i.rtx_busy);
            end

            // Progress restarts the ACK timer and the retry counts. A QP left idle disarms it and
            // drops the old node by its generation, so its next commit arms a fresh deadline.
            progress = sack_cum != row_i.cum_ack || placed_move;
            if (progress) begin
              row.expiries = '0;
              row.rnr_count = '0;
              row.ack_interval = row_i.ack_timeout;
              row.ack_gen = row_i.ack_gen + 1'b1;
              row.ack_armed = row.cum_ack != row_i.next_psn || row.placed != row_i.next_psn;
              ack_arm_valid_o = row.ack_armed;
              ack_arm_o.tag = row.ack_gen;
            end

            job_valid_o = 1'b1;
            job_o.kind = JobSack;
            job_o.new_cum = sack_cum;
            job_o.base = seth.bitmap_base;
            job_o.mask = seth.bitmap;
            job_o.newest = newest;
            job_o.rtt = now_i - cc.ts - cc.service_time;
            job_o.ecn_count = cc.ecn_count;
            job_o.pkt_count = cc.pkt_count;
            job_o.bp_level = newest ? cc.bp_level : row_i.bp_level;
          end
        end

        ActNackLookup: begin
          row_we_o = 1'b1;
          unique case (nack.reason)
            NackTrimmed: row.st_nack[0] = row_i.st_nack[0] + 1'b1;
            NackResource: row.st_nack[1] = row_i.st_nack[1] + 1'b1;
            NackAccess: row.st_nack[2] = row_i.st_nack[2] + 1'b1;
            NackRemoteErr: row.st_nack[3] = row_i.st_nack[3] + 1'b1;
            default: ;
          endcase
          if (nack.reason >= NackTrimmed && nack.reason <= NackRemoteErr) begin
            inc_nack_o[nack.reason-1] = 1'b1;
          end
          if (active && psn_lt(op_i.psn, row_i.next_psn)) begin
            if (nack.reason == NackRemoteErr) begin
              raise = 1'b1;
              raise_code = ErrRemOp;
            end else if (psn_le(row_i.cum_ack, op_i.psn) && row_i.blk_valid[slot]) begin
              recirc_valid_o = 1'b1;
              recirc_o.kind = ActNackApply;
              recirc_o.psn = op_i.psn;
              recirc_o.blk_valid = 1'b1;
              recirc_o.blk = row_i.blk_map[slot];
              recirc_o.data = op_i.data;
            end else begin
              inc_drop_o[2] = 1'b1;
            end
          end else begin
            inc_drop_o[2] = 1'b1;
          end
        end

        ActNackApply: begin
          inc_drop_o[3] = !(active && !row_i.err_raised && entry_ok && in_window &&
                            !bits_i.sacked[offset] && dyn_i.attempt == nack.attempt);
          if (active && !row_i.err_raised && entry_ok && in_window &&
              !bits_i.sacked[offset] && dyn_i.attempt == nack.attempt) begin
            unique case (nack.reason)
              NackAccess: begin
                raise = 1'b1;
                raise_code = ErrRemAccess;
              end
              NackTrimmed: begin
                path_valid_o = 1'b1;
                path_o.kind  = PathEvtTrim;
                if (dyn_i.losses >= row_i.retry_limit) begin
                  raise = 1'b1;
                  raise_code = ErrRetryExc;
                end else begin
                  dyn_we_o = 1'b1;
                  dyn.losses = dyn_i.losses + 1'b1;
                  fast_valid_o = 1'b1;
                end
              end
              NackResource: begin
                row_we_o = 1'b1;
                if (row_i.rnr_count >= row_i.rnr_limit) begin
                  raise = 1'b1;
                  raise_code = ErrRnrExc;
                end else begin
                  row.rnr_count = row_i.rnr_count + 1'b1;
                  pkt_arm_valid_o = 1'b1;
                  pkt_arm_o.deadline = backoff_deadline;
                  pkt_arm_o.backoff = 1'b1;
                end
              end
              default: ;
            endcase
          end
        end

        ActTimerEntry: begin
          if (live_i[0] && op_i.tag == {dyn_i.gen, dyn_i.attempt}) begin
            recirc_valid_o = 1'b1;
            recirc_o.kind = ActLoss;
            recirc_o.qp = static_i.qp;
            recirc_o.psn = static_i.psn;
            recirc_o.blk_valid = 1'b1;
            recirc_o.blk = static_i.blk;
            recirc_o.ift_valid = 1'b1;
            recirc_o.ift = op_i.ift;
            recirc_o.tag = op_i.tag;
            recirc_o.sub = op_i.sub;
          end
        end

        ActAckTimer: begin
          if (active && !row_i.err_raised && row_i.ack_armed && op_i.tag == row_i.ack_gen) begin
            row_we_o = 1'b1;
            if (!outstanding) begin
              row.ack_armed = 1'b0;
            end else if (row_i.expiries >= 8'(row_i.retry_limit)) begin
              row.ack_armed = 1'b0;
              raise = 1'b1;
              raise_code = ErrRetryExc;
            end else begin
              row.expiries = row_i.expiries + 1'b1;
              row.ack_interval = next_interval;
              row.ack_gen = row_i.ack_gen + 1'b1;
              ack_arm_valid_o = 1'b1;
              ack_arm_o.tag = row.ack_gen;
              ack_arm_o.deadline = deadline(tick_i, next_interval);
              row.st_timeouts = row_i.st_timeouts + 1'b1;
              inc_timeout_o = 1'b1;
              if (row_i.cum_ack != row_i.next_psn && row_i.blk_valid[cum_slot]) begin
                recirc_valid_o = 1'b1;
                recirc_o.kind = ActLoss;
                recirc_o.psn = row_i.cum_ack;
                recirc_o.blk_valid = 1'b1;
                recirc_o.blk = row_i.blk_map[cum_slot];
                recirc_o.sub = LossProbe;
              end else begin
                probe = 1'b1;
              end
            end
          end
        end

        ActLoss: begin
          if (op_i.sub == LossProbe && active) begin
            probe = 1'b1;
            if (entry_ok) begin
              probe_plane = dyn_i.plane;
              probe_ev = dyn_i.ev;
            end
          end
          if (active && !row_i.err_raised && entry_ok && in_window && !bits_i.sacked[offset] &&
              (op_i.sub == LossProbe || op_i.tag == {dyn_i.gen, dyn_i.attempt})) begin
            if (op_i.sub == LossBackoff) begin
              pend = 1'b1;
            end else begin
              if (op_i.sub == LossTimeout) begin
                path_valid_o = 1'b1;
                path_o.kind = PathEvtTimeout;
                row_we_o = 1'b1;
                row.st_timeouts = row_i.st_timeouts + 1'b1;
                inc_timeout_o = 1'b1;
              end
              if (dyn_i.losses >= row_i.retry_limit) begin
                raise = 1'b1;
                raise_code = ErrRetryExc;
              end else begin
                dyn_we_o = 1'b1;
                dyn.losses = dyn_i.losses + 1'b1;
                pend = 1'b1;
              end
            end
          end
        end

        ActPend: begin
          if (active && in_window && row_i.blk_valid[slot] && row_i.blk_map[slot] == op_i.blk &&
              !bits_i.sacked[offset]) begin
            pend = 1'b1;
          end
        end

        ActOfferQp: begin
          row_we_o = 1'b1;
          if (!active || row_i.err_raised || !sum_found || row_i.parked) begin
            row.queued   = 1'b0;
            offer_done_o = 1'b1;
          end else if (!row_i.blk_valid[pick_slot]) begin
            row.pend_sum[pick_slot] = 1'b0;
            recirc_valid_o = 1'b1;
            recirc_o.kind = ActOfferQp;
          end else begin
            recirc_valid_o = 1'b1;
            recirc_o.kind = ActOfferBlk;
            recirc_o.psn = psn_block_start(row_i.cum_ack) + (PsnW'(sum_index) << BlockPsnW);
            recirc_o.blk_valid = 1'b1;
            recirc_o.blk = row_i.blk_map[pick_slot];
          end
        end

        ActOfferBlk: begin
          row_we_o = 1'b1;
          if (!active || row_i.err_raised) begin
            row.queued   = 1'b0;
            offer_done_o = 1'b1;
          end else if (!cand_found || !row_i.blk_valid[slot] ||
                       row_i.blk_map[slot] != op_i.blk) begin
            bits_we_o = 1'b1;
            bits.pending = '0;
            row.pend_sum[slot] = 1'b0;
            if (row.pend_sum != '0) begin
              recirc_valid_o = 1'b1;
              recirc_o.kind  = ActOfferQp;
            end else begin
              row.queued   = 1'b0;
              offer_done_o = 1'b1;
            end
          end else begin
            recirc_valid_o = 1'b1;
            recirc_o.kind = ActOfferPsn;
            recirc_o.psn = start + PsnW'(cand_index);
            recirc_o.blk_valid = 1'b1;
            recirc_o.blk = op_i.blk;
          end
        end

        ActOfferPsn: begin
          row_we_o = 1'b1;
          bits_we_o = 1'b1;
          bits.pending[offset] = 1'b0;
          remaining = bits.pending & ~bits_i.sacked & live_range;
          if (remaining == '0) begin
            row.pend_sum[slot] = 1'b0;
          end
          if (!active || row_i.err_raised) begin
            row.queued   = 1'b0;
            offer_done_o = 1'b1;
          end else if (entry_ok && in_window && bits_i.pending[offset] &&
                       !bits_i.sacked[offset]) begin
            found_valid_o = 1'b1;
            offer_done_o  = 1'b1;
            if (row.pend_sum != '0 && !row_i.parked) begin
              join_o = 1'b1;
            end else begin
              row.queued = 1'b0;
            end
          end else if (row.pend_sum != '0) begin
            recirc_valid_o = 1'b1;
            recirc_o.kind  = ActOfferQp;
          end else begin
            row.queued   = 1'b0;
            offer_done_o = 1'b1;
          end
        end

        ActWalkBlk: begin
          fg_load_o = 1'b1;
          fg_release_o = walk.release_blk;
          fg_done_o = walk.done;
          if (op_i.blk_valid) begin
            frees = (walk.cum_mask | walk.sack_mask) & ~bits_i.sacked;
            fg_frees_o = frees;
            if (walk.sack_mask != '0 && !walk.release_blk) begin
              bits_we_o   = 1'b1;
              bits.sacked = bits_i.sacked | walk.sack_mask;
            end
          end
        end

        ActFree: begin
          freed = free.has_entry & live_i;
          ift_free_o = freed;
          if (freed != '0) begin
            row_we_o = 1'b1;
            if (job_i.kind == JobSack) begin
              row.st_acked = row_i.st_acked + 32'(freed[0]) + 32'(freed[1]);
              inc_acked_o  = 2'(freed[0]) + 2'(freed[1]);
            end
          end
          freed_bytes = acc_i.bytes + (freed[0] ? 32'(pair_i[0].len) : '0) +
              (freed[1] ? 32'(pair_i[1].len) : '0);
          acc_o.bytes = freed_bytes;
          // the entry read is the higher PSN's of the pair
          if (free.has_entry[1] ? freed[1] : freed[0]) begin
            acc_o.path_valid = 1'b1;
            acc_o.path = dyn_i.path;
          end
          blk_free_o = free.release_blk;
          if (free.done) begin
            retire_o = 1'b1;
            unique case (job_i.kind)
              JobSack: begin
                ack_o.acked_bytes = freed_bytes;
                ack_o.rtt_valid = job_i.newest;
                ack_o.rtt = job_i.rtt;
                ack_o.ecn_count = job_i.newest ? job_i.ecn_count : '0;
                ack_o.pkt_count = job_i.newest ? job_i.pkt_count : '0;
                ack_o.bp_level = job_i.bp_level;
                ack_o.path_valid = acc_o.path_valid;
                ack_o.path = acc_o.path;
                ack_valid_o = job_i.newest || freed_bytes != '0;
                if (active && row_i.cum_ack == row_i.next_psn && row_i.blk_valid != '0 &&
                    !row_i.release_sent) begin
                  release_valid_o = 1'b1;
                  row_we_o = 1'b1;
                  row.release_sent = 1'b1;
                end
              end
              JobErr: begin
                placed_valid_o = 1'b1;
                placed_o.flush = 1'b1;
                placed_o.code = job_i.code;
                placed_o.placed_psn = row_i.placed;
              end
              default: ;
            endcase
            acc_o = '0;
          end
        end

        // A packet-done event can overtake its own commit copy, so the count
        // may go below zero and holds only while above it.
        ActRtxDone: begin
          row_we_o = 1'b1;
          row.rtx_busy = row_i.rtx_busy - 1'b1;
          if (!rtx_holding(row.rtx_busy) && row_i.placed_held) begin
            row.placed_held = 1'b0;
            placed_valid_o = active;
            placed_o.placed_psn = row_i.placed;
          end
        end

        ActQpInit: begin
          row_we_o = 1'b1;
          qp_set_o = 1'b1;
          row = '0;
          row.pkt_timer_en = row_i.pkt_timer_en;
          row.pkt_timeout = row_i.pkt_timeout;
          row.ack_timeout = row_i.ack_timeout;
          row.retry_limit = row_i.retry_limit;
          row.rnr_limit = row_i.rnr_limit;
          row.mpr_max = row_i.mpr_max;
          row.imm_ring_log2 = row_i.imm_ring_log2;
          row.mpr = clamp_mpr(8'(row_i.mpr_max));
          row.edge_psn = PsnW'(row.mpr) << BlockPsnW;
          row.imm_limit = 16'(1) << row_i.imm_ring_log2;
          row.ack_interval = row_i.ack_timeout;
          edge_valid_o = 1'b1;
          edge_o.edge_psn = row.edge_psn;
          edge_o.imm_limit = row.imm_limit;
        end

        ActQpReset: begin
          qp_clear_o = 1'b1;
        end

        ActCfg: begin
          cfg_rsp_valid_o = 1'b1;
          if (cfg.table_id == TblQpc && 32'(cfg.index) < NumQp) begin
            if (cfg.write) begin
              row_we_o = 1'b1;
              row.pkt_timer_en = cfg.pkt_timer_en;
              row.pkt_timeout = cfg.pkt_timeout;
              row.ack_timeout = cfg.ack_timeout;
              row.retry_limit = cfg.retry_limit;
              row.rnr_limit = cfg.rnr_limit;
              row.mpr_max = cfg.mpr_max;
              row.imm_ring_log2 = cfg.imm_ring_log2;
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
              cfg_rsp_o.rdata = CfgRowW'(qpc);
            end
          end else if (cfg.table_id == TblStats && !cfg.write && 32'(cfg.index) < NumQp) begin
            cfg_rsp_o.rdata = CfgRowW'({
              row_i.st_nack, row_i.st_timeouts, row_i.st_rtx, row_i.st_acked
            });
          end else if (cfg.table_id == TblStats && !cfg.write && cfg.index == StatsUnitRow) begin
            cfg_rsp_o.rdata = CfgRowW'(stats_i);
          end else if (cfg.table_id == TblStats && !cfg.write && cfg.index == StatsDropRow) begin
            cfg_rsp_o.rdata = CfgRowW'(drops_i);
          end else begin
            cfg_rsp_o.err = 1'b1;
          end
        end

        default: ;
      endcase

      // a lost PSN sets its pending bit and its block's summary bit, and the
      // QP joins the retransmit queue once
      // A PSN that found no path stays pending but parks the QP, which leaves the retransmit
      // queue until its next loss or ACK timeout. Queueing it again at once would offer it in a
      // loop while the path gate is closed.
      if (pend) begin
        row_we_o = 1'b1;
        bits_we_o = 1'b1;
        bits.pending[offset] = 1'b1;
        row.pend_sum[slot] = 1'b1;
        if (op_i.kind == ActPend) begin
          row.parked = 1'b1;
        end else begin
          row.parked = 1'b0;
          if (!row_i.queued) begin
            row.queued = 1'b1;
            join_o = 1'b1;
          end
        end
      end

      // probe on the plane of the oldest unacknowledged packet
      if (probe) begin
        row_we_o = 1'b1;
        row.probe_seq = row_i.probe_seq + 1'b1;
        peth = '0;
        peth.probe_seq = row_i.probe_seq;
        peth.ts = now_i;
        ctrl_valid_o = 1'b1;
        ctrl_o.kind = CtrlRprobe;
        ctrl_o.qp = op_i.qp;
        ctrl_o.plane = probe_plane;
        ctrl_o.ev = probe_ev;
        ctrl_o.psn = row_i.cum_ack;
        ctrl_o.ext = {peth, (ExtHdrW - $bits(peth_t))'(0)};
      end

      // a QP raises an error once
      if (raise && !row_i.err_raised) begin
        row_we_o = 1'b1;
        row.err_raised = 1'b1;
        row.err_code = raise_code;
        err_valid_o = 1'b1;
        err_o.code = raise_code;
        inc_error_o = 1'b1;
      end
    end

    // job snapshot of the window before this operation's changes
    job_o.qp = op_i.qp;
    job_o.old_cum = row_i.cum_ack;
    if (op_i.kind != ActSack && op_i.kind != ActCmdErr) begin
      job_o.new_cum = row_i.cum_ack;
    end
    job_o.next_psn = row_i.next_psn;
    job_o.blk_valid = old_valid;
    job_o.blk_map = row_i.blk_map;

    row_o = row;
    bits_o = bits;
    dyn_o = dyn;
    // The entry takes the offered attempt at once, so a NACK or timer of the attempt before,
    // arriving while the offer waits, no longer matches and cannot offer the PSN a second time.
    if (found_valid_o || fast_valid_o) begin
      retx_o = make_retx(static_i, dyn_i, op_i.ift);
      dyn_we_o = 1'b1;
      dyn_o.attempt = dyn_i.attempt + 1'b1;
    end
  end

  `LUG_ASSERT(commit_in_order,
              !(valid_i && op_i.kind == ActCmdData && qp_valid_i) || op_i.psn == row_i.next_psn)
  `LUG_ASSERT(commit_has_block,
              !(valid_i && op_i.kind == ActCmdData && !cmd.new_block) || row_i.blk_valid[slot])
  `LUG_ASSERT(
      release_when_idle,
      !(valid_i && op_i.kind == ActCmdRelease && qp_valid_i && !row_i.closed) || row_i.cum_ack == row_i.next_psn)
  `LUG_ASSERT(free_of_live_entry,
              !(valid_i && op_i.kind == ActFree) || (free.has_entry & ~live_i) == '0)
  `LUG_ASSERT(one_retransmit_source, !(found_valid_o && fast_valid_o))

endmodule
