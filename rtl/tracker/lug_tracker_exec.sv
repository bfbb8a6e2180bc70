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
    output logic         placed_dirty_o,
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
    output logic [3:0] inc_drop_o,
    output logic       inc_release_drop_o,

    input logic release_room_i,
    input logic placed_room_i
);

  // views of the operation data
  /* verilator lint_off UNUSEDSIGNAL */
  op_view_t view;
  /* verilator lint_on UNUSEDSIGNAL */

  assign view = op_view(op_i.data);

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
  logic backoff_running;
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
      .sack_cum_ack_i    (view.seth.cum_ack),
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
      .backoff_running_o (backoff_running),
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

  exec_terms_t terms;

  always_comb begin
    terms.slot = slot;
    terms.offset = offset;
    terms.start = start;
    terms.in_window = in_window;
    terms.entry_ok = entry_ok;
    terms.active = active;
    terms.outstanding = outstanding;
    terms.live_range = live_range;
    terms.pkt_deadline = pkt_deadline;
    terms.ack_deadline = ack_deadline;
    terms.backoff_deadline = backoff_deadline;
    terms.backoff_running = backoff_running;
    terms.next_interval = next_interval;
    terms.cum_slot = cum_slot;
    terms.sum_found = sum_found;
    terms.sum_index = sum_index;
    terms.pick_slot = pick_slot;
    terms.cand_found = cand_found;
    terms.cand_index = cand_index;
    terms.sack_cum = sack_cum;
    terms.pass_mask = pass_mask;
  end

  // Commits, SACKs, walks, frees and QP and configuration work update the
  // window; NACKs, timers, pending marks and offers handle losses.
  exec_out_t window_out;
  exec_out_t loss_out;
  exec_out_t out;
  logic loss_op;

  lug_tracker_exec_window u_window (
      .valid_i       (valid_i),
      .op_i          (op_i),
      .qp_valid_i    (qp_valid_i),
      .row_i         (row_i),
      .bits_i        (bits_i),
      .slot_i        (slot_i),
      .pair_i        (pair_i),
      .dyn_i         (dyn_i),
      .static_i      (static_i),
      .live_i        (live_i),
      .tick_i        (tick_i),
      .now_i         (now_i),
      .glb_i         (glb_i),
      .job_i         (job_i),
      .acc_i         (acc_i),
      .stats_i       (stats_i),
      .drops_i       (drops_i),
      .rtx_hold_i    (rtx_hold_i),
      .release_room_i(release_room_i),
      .placed_room_i (placed_room_i),
      .terms_i       (terms),
      .out_o         (window_out)
  );

  lug_tracker_exec_loss u_loss (
      .valid_i   (valid_i),
      .op_i      (op_i),
      .qp_valid_i(qp_valid_i),
      .row_i     (row_i),
      .bits_i    (bits_i),
      .slot_i    (slot_i),
      .pair_i    (pair_i),
      .dyn_i     (dyn_i),
      .static_i  (static_i),
      .live_i    (live_i),
      .tick_i    (tick_i),
      .now_i     (now_i),
      .glb_i     (glb_i),
      .job_i     (job_i),
      .acc_i     (acc_i),
      .stats_i   (stats_i),
      .drops_i   (drops_i),
      .rtx_hold_i(rtx_hold_i),
      .terms_i   (terms),
      .out_o     (loss_out)
  );

  assign loss_op = op_i.kind inside {ActNackLookup, ActNackApply, ActTimerEntry, ActAckTimer,
                                     ActLoss, ActPend, ActOfferQp, ActOfferBlk, ActOfferPsn,
                                     ActDecline, ActGate};
  assign out = loss_op ? loss_out : window_out;

  always_comb begin
    row_we_o = out.row_we;
    row_o = out.row;
    bits_we_o = out.bits_we;
    bits_o = out.bits;
    dyn_we_o = out.dyn_we;
    dyn_o = out.dyn;
    static_we_o = out.static_we;
    static_o = out.entry_static;
    slot_we_o = out.slot_we;
    slot_addr_o = out.slot_addr;
    slot_o = out.slot;
    live_set_o = out.live_set;
    ift_free_o = out.ift_free;
    blk_free_o = out.blk_free;
    qp_set_o = out.qp_set;
    acc_o = out.acc;
    recirc_valid_o = out.recirc_valid;
    recirc_o = out.recirc;
    job_valid_o = out.job_valid;
    job_o = out.job;
    fg_load_o = out.fg_load;
    fg_frees_o = out.fg_frees;
    fg_release_o = out.fg_release;
    fg_done_o = out.fg_done;
    retire_o = out.retire;
    join_o = out.join_queue;
    offer_done_o = out.offer_done;
    found_valid_o = out.found_valid;
    fast_valid_o = out.fast_valid;
    retx_o = out.retx;
    pkt_arm_valid_o = out.pkt_arm_valid;
    pkt_arm_o = out.pkt_arm;
    ack_arm_valid_o = out.ack_arm_valid;
    ack_arm_o = out.ack_arm;
    edge_valid_o = out.edge_valid;
    edge_o = out.edge_evt;
    release_valid_o = out.release_valid;
    release_o = out.release_req;
    ctrl_valid_o = out.ctrl_valid;
    ctrl_o = out.ctrl;
    placed_valid_o = out.placed_valid;
    placed_dirty_o = out.placed_dirty;
    placed_o = out.placed;
    ack_valid_o = out.ack_valid;
    ack_o = out.ack;
    path_valid_o = out.path_valid;
    path_o = out.path;
    err_valid_o = out.err_valid;
    err_o = out.err;
    cfg_rsp_valid_o = out.cfg_rsp_valid;
    cfg_rsp_o = out.cfg_rsp;
    inc_acked_o = out.inc_acked;
    inc_rtx_o = out.inc_rtx;
    inc_timeout_o = out.inc_timeout;
    inc_nack_o = out.inc_nack;
    inc_sack_o = out.inc_sack;
    inc_stale_sack_o = out.inc_stale_sack;
    inc_error_o = out.inc_error;
    inc_stale_wb_o = out.inc_stale_wb;
    inc_drop_o = out.inc_drop;
    inc_release_drop_o = out.inc_release_drop;
  end

  `LUG_ASSERT(commit_in_order,
              !(valid_i && op_i.kind == ActCmdData && qp_valid_i) || op_i.psn == row_i.next_psn)
  `LUG_ASSERT(commit_has_block,
              !(valid_i && op_i.kind == ActCmdData && !view.cmd.new_block) || row_i.blk_valid[slot])
  `LUG_ASSERT(
      release_when_idle,
      !(valid_i && op_i.kind == ActCmdRelease && qp_valid_i && !row_i.closed) || row_i.cum_ack == row_i.next_psn)
  `LUG_ASSERT(free_of_live_entry,
              !(valid_i && op_i.kind == ActFree) || (view.free.has_entry & ~live_i) == '0)
  `LUG_ASSERT(one_retransmit_source, !(found_valid_o && fast_valid_o))

endmodule
