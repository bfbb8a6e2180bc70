`include "lug_assert.svh"

module lug_work_list
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [NumQp-1:0] live_i,

    // requests in SQ order and committed messages
    input  logic      link_valid_i,
    output logic      link_ready_o,
    input  link_req_t link_i,
    input  logic      done_valid_i,
    output logic      done_ready_o,
    input  msg_done_t done_i,

    // placed-through PSNs other than flushes
    input  logic        placed_valid_i,
    output logic        placed_ready_o,
    input  placed_evt_t placed_i,

    // qp control
    input  logic                      ctl_valid_i,
    output logic                      ctl_ready_o,
    input  list_ctl_t                 ctl_i,
    output logic                      ctl_done_o,
    output logic      [     MsgW-1:0] ctl_next_o,
    output logic                      start_done_o,
    output logic                      start_flushed_o,
    output logic      [     MsgW-1:0] start_chain_head_o,
    output logic                      start_chain_done_o,
    output logic      [MsgCountW-1:0] start_open_o,
    output logic                      cpl_start_done_o,
    output logic      [     MsgW-1:0] cpl_start_head_o,
    output logic      [MsgCountW-1:0] cpl_start_count_o,
    output logic      [     MsgW-1:0] cpl_start_last_o,
    output logic                      cpl_start_held_valid_o,
    output logic      [     MsgW-1:0] cpl_start_held_o,
    output logic      [   SqIdxW-1:0] cpl_start_cpl_idx_o,
    input  logic      [      QpW-1:0] walk_qp_i,
    output logic                      walk_busy_o,

    // configuration reads
    input  logic      [QpW-1:0] cfg_qp_i,
    input  logic                link_cfg_valid_i,
    output logic                link_cfg_ready_o,
    output logic                link_cfg_done_o,
    output link_row_t           link_cfg_row_o,
    input  logic                cpl_cfg_valid_i,
    output logic                cpl_cfg_ready_o,
    output logic                cpl_cfg_done_o,
    output cpl_row_t            cpl_cfg_row_o,

    // scheduler
    output logic                  work_evt_valid_o,
    input  logic                  work_evt_ready_i,
    output work_evt_t             work_evt_o,
    input  logic                  msg_req_valid_i,
    output logic                  msg_req_ready_o,
    input  msg_rd_req_t           msg_req_i,
    output logic                  msg_rsp_valid_o,
    output msg_t                  msg_rsp_o,
    output logic                  imm_cpl_valid_o,
    input  logic                  imm_cpl_ready_i,
    output logic        [QpW-1:0] imm_cpl_qp_o,

    // requester completion jobs and message credits
    output logic          job_valid_o,
    input  logic          job_ready_i,
    output cq_job_t       job_o,
    output logic    [1:0] credit_ret_o
);

  logic link_ctl_ready;
  logic link_ctl_done;
  logic [MsgW-1:0] link_ctl_next;
  logic link_ctl_go;
  logic cpl_ctl_ready;
  logic cpl_ctl_done;
  logic [MsgW-1:0] cpl_ctl_next;
  logic cpl_ctl_go;

  // link side to completion side
  logic hand_valid;
  logic hand_ready;
  hand_t hand;
  logic [QpW-1:0] retire_qp;
  logic retire_blocked;
  logic credit_drop;

  // completion side to the fill stage
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic free;
  logic [MsgW-1:0] free_msg;

  // message store
  logic sched_wait;
  logic body_we;
  logic [MsgW-1:0] body_addr;
  msg_body_t body_wdata;
  logic link_req;
  logic link_we;
  logic [MsgW-1:0] link_addr;
  logic [MsgW-1:0] link_wdata;
  logic [MsgW-1:0] link_rdata;
  logic tail_we;
  logic [QpW-1:0] tail_qp;
  logic tail_epoch;
  logic [MsgW-1:0] tail_wdata;
  logic side_we;
  logic [MsgW-1:0] side_addr;
  msg_side_t side_wdata;
  logic alloc;
  logic alloc_valid;
  logic [MsgW-1:0] alloc_msg;

  // Init goes to both sides at once, Next to the link side, Free and Drop to
  // the completion side
  always_comb begin
    link_ctl_go = 1'b0;
    cpl_ctl_go  = 1'b0;
    case (ctl_i.op)
      ListCtlInit: begin
        link_ctl_go = ctl_valid_i && link_ctl_ready && cpl_ctl_ready;
        cpl_ctl_go  = link_ctl_go;
      end
      ListCtlNext: link_ctl_go = ctl_valid_i && link_ctl_ready;
      default: cpl_ctl_go = ctl_valid_i && cpl_ctl_ready;
    endcase
  end

  assign ctl_ready_o = link_ctl_go || cpl_ctl_go;
  assign ctl_done_o  = link_ctl_done || cpl_ctl_done;
  assign ctl_next_o  = link_ctl_done ? link_ctl_next : cpl_ctl_next;

  lug_work_link u_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_i),
      .link_valid_i      (link_valid_i),
      .link_ready_o      (link_ready_o),
      .link_i            (link_i),
      .done_valid_i      (done_valid_i),
      .done_ready_o      (done_ready_o),
      .done_i            (done_i),
      .ctl_valid_i       (ctl_valid_i),
      .ctl_ready_o       (link_ctl_ready),
      .ctl_go_i          (link_ctl_go),
      .ctl_i             (ctl_i),
      .ctl_done_o        (link_ctl_done),
      .ctl_next_o        (link_ctl_next),
      .start_done_o      (start_done_o),
      .start_flushed_o   (start_flushed_o),
      .start_chain_head_o(start_chain_head_o),
      .start_chain_done_o(start_chain_done_o),
      .start_open_o      (start_open_o),
      .cfg_valid_i       (link_cfg_valid_i),
      .cfg_ready_o       (link_cfg_ready_o),
      .cfg_qp_i          (cfg_qp_i),
      .cfg_done_o        (link_cfg_done_o),
      .cfg_row_o         (link_cfg_row_o),
      .sched_wait_i      (sched_wait),
      .body_we_o         (body_we),
      .body_addr_o       (body_addr),
      .body_wdata_o      (body_wdata),
      .link_req_o        (link_req),
      .link_we_o         (link_we),
      .link_addr_o       (link_addr),
      .link_wdata_o      (link_wdata),
      .link_rdata_i      (link_rdata),
      .tail_we_o         (tail_we),
      .tail_qp_o         (tail_qp),
      .tail_epoch_o      (tail_epoch),
      .tail_wdata_o      (tail_wdata),
      .side_we_o         (side_we),
      .side_addr_o       (side_addr),
      .side_wdata_o      (side_wdata),
      .alloc_o           (alloc),
      .alloc_valid_i     (alloc_valid),
      .alloc_msg_i       (alloc_msg),
      .work_evt_valid_o  (work_evt_valid_o),
      .work_evt_ready_i  (work_evt_ready_i),
      .work_evt_o        (work_evt_o),
      .hand_valid_o      (hand_valid),
      .hand_ready_i      (hand_ready),
      .hand_o            (hand),
      .retire_qp_i       (retire_qp),
      .retire_blocked_o  (retire_blocked),
      .credit_drop_o     (credit_drop)
  );

  lug_work_cpl u_cpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_i),
      .hand_valid_i      (hand_valid),
      .hand_ready_o      (hand_ready),
      .hand_i            (hand),
      .placed_valid_i    (placed_valid_i),
      .placed_ready_o    (placed_ready_o),
      .placed_i          (placed_i),
      .ctl_valid_i       (ctl_valid_i),
      .ctl_ready_o       (cpl_ctl_ready),
      .ctl_go_i          (cpl_ctl_go),
      .ctl_i             (ctl_i),
      .ctl_done_o        (cpl_ctl_done),
      .ctl_next_o        (cpl_ctl_next),
      .start_done_o      (cpl_start_done_o),
      .start_head_o      (cpl_start_head_o),
      .start_count_o     (cpl_start_count_o),
      .start_last_o      (cpl_start_last_o),
      .start_held_valid_o(cpl_start_held_valid_o),
      .start_held_o      (cpl_start_held_o),
      .start_cpl_idx_o   (cpl_start_cpl_idx_o),
      .walk_qp_i         (walk_qp_i),
      .walk_busy_o       (walk_busy_o),
      .cfg_valid_i       (cpl_cfg_valid_i),
      .cfg_ready_o       (cpl_cfg_ready_o),
      .cfg_qp_i          (cfg_qp_i),
      .cfg_done_o        (cpl_cfg_done_o),
      .cfg_row_o         (cpl_cfg_row_o),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_ready),
      .fill_o            (fill)
  );

  lug_work_fill u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fill_valid_i    (fill_valid),
      .fill_ready_o    (fill_ready),
      .fill_i          (fill),
      .side_we_i       (side_we),
      .side_addr_i     (side_addr),
      .side_wdata_i    (side_wdata),
      .job_valid_o     (job_valid_o),
      .job_ready_i     (job_ready_i),
      .job_o           (job_o),
      .imm_cpl_valid_o (imm_cpl_valid_o),
      .imm_cpl_ready_i (imm_cpl_ready_i),
      .imm_cpl_qp_o    (imm_cpl_qp_o),
      .retire_qp_o     (retire_qp),
      .retire_blocked_i(retire_blocked),
      .free_o          (free),
      .free_msg_o      (free_msg)
  );

  assign credit_ret_o = 2'(credit_drop) + 2'(free);

  lug_work_msg u_msg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_wait_o   (sched_wait),
      .body_we_i      (body_we),
      .body_addr_i    (body_addr),
      .body_wdata_i   (body_wdata),
      .link_req_i     (link_req),
      .link_we_i      (link_we),
      .link_addr_i    (link_addr),
      .link_wdata_i   (link_wdata),
      .link_rdata_o   (link_rdata),
      .tail_we_i      (tail_we),
      .tail_qp_i      (tail_qp),
      .tail_epoch_i   (tail_epoch),
      .tail_wdata_i   (tail_wdata),
      .free_i         (free),
      .free_msg_i     (free_msg),
      .alloc_i        (alloc),
      .alloc_valid_o  (alloc_valid),
      .alloc_msg_o    (alloc_msg),
      .msg_req_valid_i(msg_req_valid_i),
      .msg_req_ready_o(msg_req_ready_o),
      .msg_req_i      (msg_req_i),
      .msg_rsp_valid_o(msg_rsp_valid_o),
      .msg_rsp_o      (msg_rsp_o)
  );

  `LUG_ASSERT_KNOWN(outputs_known, {ctl_done_o, job_valid_o, work_evt_valid_o, msg_rsp_valid_o,
                                    imm_cpl_valid_o, credit_ret_o})

endmodule
