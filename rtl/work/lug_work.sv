`include "lug_assert.svh"

module lug_work
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    // the unit keeps no timestamps and reads only the QPN base of the settings
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [TsW-1:0] now_i,
    input glb_cfg_t           glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // configuration bus
    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    // QP state events
    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    // doorbells
    input  logic   sq_db_valid_i,
    output logic   sq_db_ready_o,
    input  sq_db_t sq_db_i,
    input  logic   cq_db_valid_i,
    output logic   cq_db_ready_o,
    input  cq_db_t cq_db_i,

    // scheduler
    output logic                  work_evt_valid_o,
    input  logic                  work_evt_ready_i,
    output work_evt_t             work_evt_o,
    input  logic                  msg_req_valid_i,
    output logic                  msg_req_ready_o,
    input  msg_rd_req_t           msg_req_i,
    output logic                  msg_rsp_valid_o,
    output msg_t                  msg_rsp_o,
    input  logic                  msg_done_valid_i,
    output logic                  msg_done_ready_o,
    input  msg_done_t             msg_done_i,
    output logic                  imm_cpl_valid_o,
    input  logic                  imm_cpl_ready_i,
    output logic        [QpW-1:0] imm_cpl_qp_o,

    // tracker and delivery layer
    input  logic        placed_evt_valid_i,
    output logic        placed_evt_ready_o,
    input  placed_evt_t placed_evt_i,
    input  logic        resp_cpl_valid_i,
    output logic        resp_cpl_ready_o,
    input  resp_cpl_t   resp_cpl_i,

    // error requests and controller events
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o,
    output logic     evt_valid_o,
    input  logic     evt_ready_i,
    output evt_t     evt_o,

    // descriptor master
    output logic [    DescIdW-1:0] m_axi_awid_o,
    output logic [   AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [            7:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [  DescDataW-1:0] m_axi_wdata_o,
    output logic [DescDataW/8-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    input  logic [    DescIdW-1:0] m_axi_bid_i,
    input  logic [            1:0] m_axi_bresp_i,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    output logic [    DescIdW-1:0] m_axi_arid_o,
    output logic [   AxiAddrW-1:0] m_axi_araddr_o,
    output logic [            7:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic [            3:0] m_axi_arcache_o,
    output logic [            2:0] m_axi_arprot_o,
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    input  logic [    DescIdW-1:0] m_axi_rid_i,
    input  logic [  DescDataW-1:0] m_axi_rdata_i,
    input  logic [            1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o
);

  // flushes with re-reads in flight at once
  localparam int unsigned FlushTags = 8;
  localparam int unsigned FlushTagW = $clog2(FlushTags);

  logic [NumQp-1:0] live;

  // SQ pipeline
  logic sq_ctl_valid;
  logic sq_ctl_ready;
  sq_ctl_t sq_ctl;
  logic sq_ctl_done;
  logic [SqIdxW-1:0] sq_ctl_remain;
  logic [ChunkW-1:0] sq_ctl_count;
  err_code_e sq_ctl_code;
  logic [1:0] credit_ret;
  logic [MsgCountW-1:0] credit;
  logic [NumRdIds-1:0] rd_free;
  logic rd_req_valid;
  rd_req_t rd_req;
  logic db_drop;

  // read engine
  logic start_valid;
  logic start_ready;
  link_req_t start;
  logic link_valid;
  logic link_ready;
  link_req_t link;
  logic marker_valid;
  logic marker_ready;
  cq_job_t marker;
  logic flush_job_valid;
  logic flush_job_ready;
  cq_job_t flush_job;
  logic rd_err_valid;
  logic rd_err_ready;
  err_req_t rd_err;
  logic fetch_stat_valid;
  logic fetch_stat_ready;
  logic [QpW-1:0] fetch_stat_qp;
  logic malformed;
  logic read_error;
  logic [QpW-1:0] busy_qp;
  logic qp_busy;
  logic [FlushTagW-1:0] flush_tag;
  logic [FlushTags-1:0] flush_busy;
  logic walk_busy;

  // inputs and list pipelines
  logic done_valid;
  logic done_ready;
  msg_done_t done;
  placed_evt_t placed;
  logic flush_req_valid;
  logic flush_req_ready;
  placed_evt_t flush_req;
  logic flush_queued;
  logic [QpW-1:0] cfg_req_qp;
  logic cfg_req_qp_busy;
  logic list_placed_valid;
  logic list_placed_ready;
  logic dones_ahead;
  logic list_ctl_valid;
  logic list_ctl_ready;
  list_ctl_t list_ctl;
  logic list_ctl_done;
  logic [MsgW-1:0] list_ctl_next;
  logic start_done;
  logic start_flushed;
  logic [MsgW-1:0] start_chain_head;
  logic start_chain_done;
  logic [MsgCountW-1:0] start_open;
  logic cpl_start_done;
  logic [MsgW-1:0] cpl_start_head;
  logic [MsgCountW-1:0] cpl_start_count;
  logic [MsgW-1:0] cpl_start_last;
  logic cpl_start_held_valid;
  logic [MsgW-1:0] cpl_start_held;
  logic [SqIdxW-1:0] cpl_start_cpl_idx;
  logic req_job_valid;
  logic req_job_ready;
  cq_job_t req_job;

  // completion engine
  logic fence_done;
  logic cq_err_valid;
  logic cq_err_ready;
  err_req_t cq_err;
  logic stat_room;
  logic cpl_stat_valid;
  stat_cpl_t cpl_stat;
  logic cqe_req;
  logic cqe_resp;
  logic cqe_error;
  logic cqe_dropped;
  logic cq_error;
  logic write_error;

  // statistics
  logic stats_init_valid;
  logic stats_init_ready;
  logic [QpW-1:0] stats_init_qp;
  logic [NumTotals-1:0] total_inc;
  logic flushed;

  // configuration router
  logic [QpW-1:0] cfg_qp;
  logic [TableIndexW-1:0] cfg_cq_index;
  logic sq_cfg_valid;
  logic sq_cfg_ready;
  logic cfg_sq_write;
  logic [SqBaseW-1:0] cfg_base;
  logic [3:0] cfg_log2;
  logic sq_cfg_done;
  sq_row_t sq_cfg_row;
  logic sq_cfg_queued;
  logic link_cfg_valid;
  logic link_cfg_ready;
  logic link_cfg_done;
  link_row_t link_cfg_row;
  logic cpl_cfg_valid;
  logic cpl_cfg_ready;
  logic cpl_cfg_done;
  cpl_row_t cpl_cfg_row;
  logic cq_cfg_valid;
  logic cq_cfg_ready;
  cq_cfg_e cq_cfg_op;
  cq_row_t cq_cfg_wrow;
  cq_map_t cq_cfg_wmap;
  logic cq_cfg_done;
  cq_row_t cq_cfg_row;
  logic cq_cfg_present;
  cq_map_t cq_cfg_map;

  lug_work_in u_in (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .msg_done_valid_i(msg_done_valid_i),
      .msg_done_ready_o(msg_done_ready_o),
      .msg_done_i(msg_done_i),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o(done),
      .placed_evt_valid_i(placed_evt_valid_i),
      .placed_evt_ready_o(placed_evt_ready_o),
      .placed_evt_i(placed_evt_i),
      .placed_o(placed),
      .list_valid_o(list_placed_valid),
      .list_ready_i(list_placed_ready),
      .flush_valid_o(flush_req_valid),
      .flush_ready_i(flush_req_ready),
      .flush_o(flush_req),
      .flush_queued_o(flush_queued),
      .dones_ahead_o(dones_ahead)
  );

  lug_work_qpctl #(
      .FlushTags(FlushTags)
  ) u_qpctl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .qp_evt_valid_i        (qp_evt_valid_i),
      .qp_evt_ready_o        (qp_evt_ready_o),
      .qp_evt_i              (qp_evt_i),
      .flush_valid_i         (flush_req_valid),
      .flush_ready_o         (flush_req_ready),
      .flush_i               (flush_req),
      .flush_queued_i        (flush_queued),
      .live_o                (live),
      .cfg_qp_i              (cfg_req_qp),
      .cfg_qp_busy_o         (cfg_req_qp_busy),
      .sq_valid_o            (sq_ctl_valid),
      .sq_ready_i            (sq_ctl_ready),
      .sq_o                  (sq_ctl),
      .sq_done_i             (sq_ctl_done),
      .sq_remain_i           (sq_ctl_remain),
      .sq_count_i            (sq_ctl_count),
      .sq_code_i             (sq_ctl_code),
      .list_valid_o          (list_ctl_valid),
      .list_ready_i          (list_ctl_ready),
      .list_o                (list_ctl),
      .list_done_i           (list_ctl_done),
      .list_next_i           (list_ctl_next),
      .start_valid_o         (start_valid),
      .start_ready_i         (start_ready),
      .start_o               (start),
      .start_done_i          (start_done),
      .start_flushed_i       (start_flushed),
      .start_chain_head_i    (start_chain_head),
      .start_chain_done_i    (start_chain_done),
      .start_open_i          (start_open),
      .cpl_start_done_i      (cpl_start_done),
      .cpl_start_head_i      (cpl_start_head),
      .cpl_start_count_i     (cpl_start_count),
      .cpl_start_last_i      (cpl_start_last),
      .cpl_start_held_valid_i(cpl_start_held_valid),
      .cpl_start_held_i      (cpl_start_held),
      .cpl_start_cpl_idx_i   (cpl_start_cpl_idx),
      .stats_valid_o         (stats_init_valid),
      .stats_ready_i         (stats_init_ready),
      .stats_qp_o            (stats_init_qp),
      .busy_qp_o             (busy_qp),
      .qp_busy_i             (qp_busy),
      .flush_tag_o           (flush_tag),
      .flush_busy_i          (flush_busy),
      .walk_busy_i           (walk_busy || dones_ahead),
      .marker_valid_o        (marker_valid),
      .marker_ready_i        (marker_ready),
      .marker_o              (marker),
      .fence_done_i          (fence_done),
      .flush_idle_i          (!flush_job_valid),
      .flushed_o             (flushed)
  );

  lug_work_cfg u_cfg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_req_valid_i(cfg_req_valid_i),
      .cfg_req_ready_o(cfg_req_ready_o),
      .cfg_req_i(cfg_req_i),
      .cfg_rsp_valid_o(cfg_rsp_valid_o),
      .cfg_rsp_o(cfg_rsp_o),
      .req_qp_o(cfg_req_qp),
      .req_qp_busy_i(cfg_req_qp_busy),
      .qp_o(cfg_qp),
      .cq_index_o(cfg_cq_index),
      .live_i(live),
      .sq_valid_o(sq_cfg_valid),
      .sq_ready_i(sq_cfg_ready),
      .sq_write_o(cfg_sq_write),
      .sq_base_o(cfg_base),
      .sq_log2_o(cfg_log2),
      .sq_done_i(sq_cfg_done),
      .sq_row_i(sq_cfg_row),
      .sq_queued_i(sq_cfg_queued),
      .link_valid_o(link_cfg_valid),
      .link_ready_i(link_cfg_ready),
      .link_done_i(link_cfg_done),
      .link_row_i(link_cfg_row),
      .cpl_valid_o(cpl_cfg_valid),
      .cpl_ready_i(cpl_cfg_ready),
      .cpl_done_i(cpl_cfg_done),
      .cpl_row_i(cpl_cfg_row),
      .cq_valid_o(cq_cfg_valid),
      .cq_ready_i(cq_cfg_ready),
      .cq_op_o(cq_cfg_op),
      .cq_write_row_o(cq_cfg_wrow),
      .cq_write_map_o(cq_cfg_wmap),
      .cq_done_i(cq_cfg_done),
      .cq_row_i(cq_cfg_row),
      .cq_present_i(cq_cfg_present),
      .cq_map_i(cq_cfg_map),
      .fetch_valid_i(fetch_stat_valid),
      .fetch_ready_o(fetch_stat_ready),
      .fetch_qp_i(fetch_stat_qp),
      .cpl_stat_valid_i(cpl_stat_valid),
      .cpl_stat_i(cpl_stat),
      .cpl_room_o(stat_room),
      .init_valid_i(stats_init_valid),
      .init_ready_o(stats_init_ready),
      .init_qp_i(stats_init_qp),
      .total_inc_i(total_inc),
      .credit_i(credit)
  );

  lug_work_sq u_sq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .live_i        (live),
      .db_valid_i    (sq_db_valid_i),
      .db_ready_o    (sq_db_ready_o),
      .db_i          (sq_db_i),
      .ctl_valid_i   (sq_ctl_valid),
      .ctl_ready_o   (sq_ctl_ready),
      .ctl_i         (sq_ctl),
      .ctl_done_o    (sq_ctl_done),
      .ctl_remain_o  (sq_ctl_remain),
      .ctl_count_o   (sq_ctl_count),
      .ctl_code_o    (sq_ctl_code),
      .cfg_valid_i   (sq_cfg_valid),
      .cfg_ready_o   (sq_cfg_ready),
      .cfg_write_i   (cfg_sq_write),
      .cfg_qp_i      (cfg_qp),
      .cfg_base_i    (cfg_base),
      .cfg_log2_i    (cfg_log2),
      .cfg_done_o    (sq_cfg_done),
      .cfg_row_o     (sq_cfg_row),
      .cfg_queued_o  (sq_cfg_queued),
      .credit_ret_i  (credit_ret),
      .credit_o      (credit),
      .rd_free_i     (rd_free),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o      (rd_req),
      .db_drop_o     (db_drop)
  );

  lug_work_rd #(
      .FlushTags(FlushTags)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_free_o      (rd_free),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .start_valid_i  (start_valid),
      .start_ready_o  (start_ready),
      .start_i        (start),
      .link_valid_o   (link_valid),
      .link_ready_i   (link_ready),
      .link_o         (link),
      .marker_valid_i (marker_valid),
      .marker_ready_o (marker_ready),
      .marker_i       (marker),
      .flush_valid_o  (flush_job_valid),
      .flush_ready_i  (flush_job_ready),
      .flush_o        (flush_job),
      .err_valid_o    (rd_err_valid),
      .err_ready_i    (rd_err_ready),
      .err_o          (rd_err),
      .stat_valid_o   (fetch_stat_valid),
      .stat_ready_i   (fetch_stat_ready),
      .stat_qp_o      (fetch_stat_qp),
      .malformed_o    (malformed),
      .read_error_o   (read_error),
      .busy_qp_i      (busy_qp),
      .qp_busy_o      (qp_busy),
      .flush_tag_i    (flush_tag),
      .flush_busy_o   (flush_busy)
  );

  lug_work_list u_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .live_i(live),
      .link_valid_i(link_valid),
      .link_ready_o(link_ready),
      .link_i(link),
      .done_valid_i(done_valid),
      .done_ready_o(done_ready),
      .done_i(done),
      .placed_valid_i(list_placed_valid),
      .placed_ready_o(list_placed_ready),
      .placed_i(placed),
      .ctl_valid_i(list_ctl_valid),
      .ctl_ready_o(list_ctl_ready),
      .ctl_i(list_ctl),
      .ctl_done_o(list_ctl_done),
      .ctl_next_o(list_ctl_next),
      .start_done_o(start_done),
      .start_flushed_o(start_flushed),
      .start_chain_head_o(start_chain_head),
      .start_chain_done_o(start_chain_done),
      .start_open_o(start_open),
      .cpl_start_done_o(cpl_start_done),
      .cpl_start_head_o(cpl_start_head),
      .cpl_start_count_o(cpl_start_count),
      .cpl_start_last_o(cpl_start_last),
      .cpl_start_held_valid_o(cpl_start_held_valid),
      .cpl_start_held_o(cpl_start_held),
      .cpl_start_cpl_idx_o(cpl_start_cpl_idx),
      .walk_qp_i(busy_qp),
      .walk_busy_o(walk_busy),
      .cfg_qp_i(cfg_qp),
      .link_cfg_valid_i(link_cfg_valid),
      .link_cfg_ready_o(link_cfg_ready),
      .link_cfg_done_o(link_cfg_done),
      .link_cfg_row_o(link_cfg_row),
      .cpl_cfg_valid_i(cpl_cfg_valid),
      .cpl_cfg_ready_o(cpl_cfg_ready),
      .cpl_cfg_done_o(cpl_cfg_done),
      .cpl_cfg_row_o(cpl_cfg_row),
      .work_evt_valid_o(work_evt_valid_o),
      .work_evt_ready_i(work_evt_ready_i),
      .work_evt_o(work_evt_o),
      .msg_req_valid_i(msg_req_valid_i),
      .msg_req_ready_o(msg_req_ready_o),
      .msg_req_i(msg_req_i),
      .msg_rsp_valid_o(msg_rsp_valid_o),
      .msg_rsp_o(msg_rsp_o),
      .imm_cpl_valid_o(imm_cpl_valid_o),
      .imm_cpl_ready_i(imm_cpl_ready_i),
      .imm_cpl_qp_o(imm_cpl_qp_o),
      .job_valid_o(req_job_valid),
      .job_ready_i(req_job_ready),
      .job_o(req_job),
      .credit_ret_o(credit_ret)
  );

  lug_work_cq u_cq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .qpn_base_i     (glb_i.qpn_base),
      .req_valid_i    (req_job_valid),
      .req_ready_o    (req_job_ready),
      .req_i          (req_job),
      .flush_valid_i  (flush_job_valid),
      .flush_ready_o  (flush_job_ready),
      .flush_i        (flush_job),
      .resp_valid_i   (resp_cpl_valid_i),
      .resp_ready_o   (resp_cpl_ready_o),
      .resp_i         (resp_cpl_i),
      .fence_done_o   (fence_done),
      .db_valid_i     (cq_db_valid_i),
      .db_ready_o     (cq_db_ready_o),
      .db_i           (cq_db_i),
      .cfg_valid_i    (cq_cfg_valid),
      .cfg_ready_o    (cq_cfg_ready),
      .cfg_op_i       (cq_cfg_op),
      .cfg_index_i    (cfg_cq_index),
      .cfg_row_i      (cq_cfg_wrow),
      .cfg_map_i      (cq_cfg_wmap),
      .cfg_done_o     (cq_cfg_done),
      .cfg_row_o      (cq_cfg_row),
      .cfg_present_o  (cq_cfg_present),
      .cfg_map_o      (cq_cfg_map),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .evt_valid_o    (evt_valid_o),
      .evt_ready_i    (evt_ready_i),
      .evt_o          (evt_o),
      .err_valid_o    (cq_err_valid),
      .err_ready_i    (cq_err_ready),
      .err_o          (cq_err),
      .stat_room_i    (stat_room),
      .stat_valid_o   (cpl_stat_valid),
      .stat_o         (cpl_stat),
      .cqe_req_o      (cqe_req),
      .cqe_resp_o     (cqe_resp),
      .cqe_error_o    (cqe_error),
      .cqe_dropped_o  (cqe_dropped),
      .cq_error_o     (cq_error),
      .write_error_o  (write_error)
  );

  lug_work_err u_err (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_valid_i(rd_err_valid),
      .rd_ready_o(rd_err_ready),
      .rd_i(rd_err),
      .cq_valid_i(cq_err_valid),
      .cq_ready_o(cq_err_ready),
      .cq_i(cq_err),
      .err_valid_o(err_valid_o),
      .err_ready_i(err_ready_i),
      .err_o(err_o)
  );

  // unit totals
  always_comb begin
    total_inc = '0;
    total_inc[TotWqeFetched] = fetch_stat_valid;
    total_inc[TotCqeReq] = cqe_req;
    total_inc[TotCqeResp] = cqe_resp;
    total_inc[TotCqeError] = cqe_error;
    total_inc[TotCqeDropped] = cqe_dropped;
    total_inc[TotDbDropped] = db_drop;
    total_inc[TotErrRequests] = err_valid_o && err_ready_i;
    total_inc[TotCqErrors] = cq_error;
    total_inc[TotWriteErrors] = write_error;
    total_inc[TotQpFlushed] = flushed;
    total_inc[TotMalformed] = malformed;
    total_inc[TotReadErrors] = read_error;
  end

  `LUG_ASSERT_KNOWN(outputs_known, {cfg_req_ready_o, cfg_rsp_valid_o, err_valid_o, evt_valid_o,
                                    work_evt_valid_o, imm_cpl_valid_o, msg_rsp_valid_o})

endmodule
