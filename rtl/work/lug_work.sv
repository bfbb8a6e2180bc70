`include "lug_assert.svh"

module lug_work
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_work_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // the unit keeps no timestamps and reads only the QPN base of the settings
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TsW-1:0] now_i,
    input glb_cfg_t glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // configuration bus
    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    // the control interface has already chosen the unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_req_t cfg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned DoneW = $bits(msg_done_t);
  localparam int unsigned PlacedW = $bits(placed_evt_t);

  logic [NumQp-1:0] live;

  // SQ pipeline
  logic sq_ctl_valid;
  logic sq_ctl_ready;
  sq_ctl_t sq_ctl;
  logic sq_ctl_done;
  logic [SqIdxW-1:0] sq_ctl_remain;
  logic [ChunkW-1:0] sq_ctl_count;
  logic sq_cfg_valid;
  logic sq_cfg_ready;
  logic sq_cfg_done;
  sq_row_t sq_cfg_row;
  logic sq_cfg_queued;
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
  logic flush_busy;
  logic walk_busy;

  // list pipelines and message store
  logic done_valid;
  logic done_ready;
  logic [DoneW-1:0] done_data;
  logic placed_valid;
  logic placed_pop;
  logic [PlacedW-1:0] placed_data;
  placed_evt_t placed;
  logic list_placed_ready;
  logic list_ctl_valid;
  logic list_ctl_ready;
  list_ctl_t list_ctl;
  logic list_ctl_done;
  logic [MsgW-1:0] list_ctl_next;
  logic link_ctl_ready;
  logic link_ctl_done;
  logic [MsgW-1:0] link_ctl_next;
  logic cpl_ctl_ready;
  logic cpl_ctl_done;
  logic [MsgW-1:0] cpl_ctl_next;
  logic link_ctl_go;
  logic cpl_ctl_go;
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
  logic link_cfg_valid;
  logic link_cfg_ready;
  logic link_cfg_done;
  // a table read returns a subset of each row
  /* verilator lint_off UNUSEDSIGNAL */
  link_row_t link_cfg_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cpl_cfg_valid;
  logic cpl_cfg_ready;
  logic cpl_cfg_done;
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_row_t cpl_cfg_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hand_valid;
  logic hand_ready;
  hand_t hand;
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic [QpW-1:0] retire_qp;
  logic retire_blocked;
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
  logic free;
  logic [MsgW-1:0] free_msg;
  logic alloc;
  logic alloc_valid;
  logic [MsgW-1:0] alloc_msg;
  logic credit_drop;
  logic req_job_valid;
  logic req_job_ready;
  cq_job_t req_job;

  // completion engine
  logic fence_done;
  logic cq_cfg_valid;
  logic cq_cfg_ready;
  cq_cfg_e cq_cfg_op;
  cq_row_t cq_cfg_wrow;
  cq_map_t cq_cfg_wmap;
  logic cq_cfg_done;
  cq_row_t cq_cfg_row;
  logic cq_cfg_present;
  cq_map_t cq_cfg_map;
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
  logic stats_cfg_valid;
  logic stats_cfg_ready;
  logic stats_cfg_done;
  logic [31:0] stats_fetched;
  logic [31:0] stats_cqes;
  logic [15:0] stats_errors;
  logic [NumTotals-1:0] total_inc;
  logic [NumTotals-1:0][31:0] totals;
  logic flushed;

  // input registers
  lug_skid #(
      .Width(DoneW)
  ) u_done_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (msg_done_valid_i),
      .in_ready_o (msg_done_ready_o),
      .in_data_i  (msg_done_i),
      .out_valid_o(done_valid),
      .out_ready_i(done_ready),
      .out_data_o (done_data)
  );

  lug_skid #(
      .Width(PlacedW)
  ) u_placed_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (placed_evt_valid_i),
      .in_ready_o (placed_evt_ready_o),
      .in_data_i  (placed_evt_i),
      .out_valid_o(placed_valid),
      .out_ready_i(placed_pop),
      .out_data_o (placed_data)
  );

  assign placed = placed_evt_t'(placed_data);

  // a flush goes to the QP control, every other placed-through PSN to the list
  logic flush_req_ready;

  assign placed_pop = placed_valid && (placed.flush ? flush_req_ready : list_placed_ready);

  // A flush must not start before the msg_done reports taken ahead of it are
  // applied, so their messages complete with status OK. The count of reports
  // in the input skid is taken when a flush is taken, and counted down.
  logic [1:0] done_held_q;
  logic [1:0] dones_ahead_q;
  logic done_in;
  logic done_out;
  logic flush_take;

  assign done_in = msg_done_valid_i && msg_done_ready_o;
  assign done_out = done_valid && done_ready;
  assign flush_take = placed_pop && placed.flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_held_q   <= '0;
      dones_ahead_q <= '0;
    end else begin
      done_held_q <= done_held_q + 2'(done_in) - 2'(done_out);
      if (flush_take) begin
        dones_ahead_q <= done_held_q + 2'(done_in) - 2'(done_out);
      end else if (done_out && dones_ahead_q != '0) begin
        dones_ahead_q <= dones_ahead_q - 1'b1;
      end
    end
  end

  lug_work_qpctl u_qpctl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .qp_evt_valid_i        (qp_evt_valid_i),
      .qp_evt_ready_o        (qp_evt_ready_o),
      .qp_evt_i              (qp_evt_i),
      .flush_valid_i         (placed_valid && placed.flush),
      .flush_ready_o         (flush_req_ready),
      .flush_i               (placed),
      .live_o                (live),
      .sq_valid_o            (sq_ctl_valid),
      .sq_ready_i            (sq_ctl_ready),
      .sq_o                  (sq_ctl),
      .sq_done_i             (sq_ctl_done),
      .sq_remain_i           (sq_ctl_remain),
      .sq_count_i            (sq_ctl_count),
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
      .flush_busy_i          (flush_busy),
      .walk_busy_i           (walk_busy || dones_ahead_q != '0),
      .marker_valid_o        (marker_valid),
      .marker_ready_i        (marker_ready),
      .marker_o              (marker),
      .fence_done_i          (fence_done),
      .flushed_o             (flushed)
  );

  // configuration router
  logic cfg_sq_write;
  logic [QpW-1:0] cfg_qp;
  logic [SqBaseW-1:0] cfg_base;
  logic [3:0] cfg_log2;
  logic [TableIndexW-1:0] cfg_cq_index;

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

  lug_work_rd u_rd (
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
      .flush_busy_o   (flush_busy)
  );

  // Init goes to both sides at once, Next to the link side, Free and Drop to
  // the completion side
  always_comb begin
    link_ctl_go = 1'b0;
    cpl_ctl_go  = 1'b0;
    case (list_ctl.op)
      ListCtlInit: begin
        link_ctl_go = list_ctl_valid && link_ctl_ready && cpl_ctl_ready;
        cpl_ctl_go  = link_ctl_go;
      end
      ListCtlNext: link_ctl_go = list_ctl_valid && link_ctl_ready;
      default: cpl_ctl_go = list_ctl_valid && cpl_ctl_ready;
    endcase
  end

  assign list_ctl_ready = link_ctl_go || cpl_ctl_go;
  assign list_ctl_done  = link_ctl_done || cpl_ctl_done;
  assign list_ctl_next  = link_ctl_done ? link_ctl_next : cpl_ctl_next;

  lug_work_link u_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live),
      .link_valid_i      (link_valid),
      .link_ready_o      (link_ready),
      .link_i            (link),
      .done_valid_i      (done_valid),
      .done_ready_o      (done_ready),
      .done_i            (msg_done_t'(done_data)),
      .ctl_valid_i       (list_ctl_valid),
      .ctl_ready_o       (link_ctl_ready),
      .ctl_go_i          (link_ctl_go),
      .ctl_i             (list_ctl),
      .ctl_done_o        (link_ctl_done),
      .ctl_next_o        (link_ctl_next),
      .start_done_o      (start_done),
      .start_flushed_o   (start_flushed),
      .start_chain_head_o(start_chain_head),
      .start_chain_done_o(start_chain_done),
      .start_open_o      (start_open),
      .cfg_valid_i       (link_cfg_valid),
      .cfg_ready_o       (link_cfg_ready),
      .cfg_qp_i          (cfg_qp),
      .cfg_done_o        (link_cfg_done),
      .cfg_row_o         (link_cfg_row),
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
      .live_i            (live),
      .hand_valid_i      (hand_valid),
      .hand_ready_o      (hand_ready),
      .hand_i            (hand),
      .placed_valid_i    (placed_valid && !placed.flush),
      .placed_ready_o    (list_placed_ready),
      .placed_i          (placed),
      .ctl_valid_i       (list_ctl_valid),
      .ctl_ready_o       (cpl_ctl_ready),
      .ctl_go_i          (cpl_ctl_go),
      .ctl_i             (list_ctl),
      .ctl_done_o        (cpl_ctl_done),
      .ctl_next_o        (cpl_ctl_next),
      .start_done_o      (cpl_start_done),
      .start_head_o      (cpl_start_head),
      .start_count_o     (cpl_start_count),
      .start_last_o      (cpl_start_last),
      .start_held_valid_o(cpl_start_held_valid),
      .start_held_o      (cpl_start_held),
      .start_cpl_idx_o   (cpl_start_cpl_idx),
      .walk_qp_i         (busy_qp),
      .walk_busy_o       (walk_busy),
      .cfg_valid_i       (cpl_cfg_valid),
      .cfg_ready_o       (cpl_cfg_ready),
      .cfg_qp_i          (cfg_qp),
      .cfg_done_o        (cpl_cfg_done),
      .cfg_row_o         (cpl_cfg_row),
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
      .job_valid_o     (req_job_valid),
      .job_ready_i     (req_job_ready),
      .job_o           (req_job),
      .imm_cpl_valid_o (imm_cpl_valid_o),
      .imm_cpl_ready_i (imm_cpl_ready_i),
      .imm_cpl_qp_o    (imm_cpl_qp_o),
      .retire_qp_o     (retire_qp),
      .retire_blocked_i(retire_blocked),
      .free_o          (free),
      .free_msg_o      (free_msg)
  );

  assign credit_ret = 2'(credit_drop) + 2'(free);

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

  lug_work_stats u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_valid_i(fetch_stat_valid),
      .fetch_ready_o(fetch_stat_ready),
      .fetch_qp_i   (fetch_stat_qp),
      .cpl_valid_i  (cpl_stat_valid),
      .cpl_i        (cpl_stat),
      .cpl_room_o   (stat_room),
      .init_valid_i (stats_init_valid),
      .init_ready_o (stats_init_ready),
      .init_qp_i    (stats_init_qp),
      .cfg_valid_i  (stats_cfg_valid),
      .cfg_ready_o  (stats_cfg_ready),
      .cfg_qp_i     (cfg_qp),
      .cfg_done_o   (stats_cfg_done),
      .cfg_fetched_o(stats_fetched),
      .cfg_cqes_o   (stats_cqes),
      .cfg_errors_o (stats_errors),
      .total_inc_i  (total_inc),
      .totals_o     (totals)
  );

  // error requests from the read engine and the completion engine; the
  // choice holds until the request is taken
  logic err_hold_q;
  logic err_owner_q;
  logic err_prefer_q;
  logic err_pick;
  logic err_owner;

  assign err_pick = rd_err_valid && (!cq_err_valid || !err_prefer_q) ? 1'b0 : 1'b1;
  assign err_owner = err_hold_q ? err_owner_q : err_pick;
  assign err_valid_o = err_owner ? cq_err_valid : rd_err_valid;
  assign err_o = err_owner ? cq_err : rd_err;
  assign rd_err_ready = err_ready_i && !err_owner;
  assign cq_err_ready = err_ready_i && err_owner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_hold_q   <= 1'b0;
      err_owner_q  <= 1'b0;
      err_prefer_q <= 1'b0;
    end else begin
      err_hold_q  <= err_valid_o && !err_ready_i;
      err_owner_q <= err_owner;
      if (err_valid_o && err_ready_i) begin
        err_prefer_q <= !err_owner;
      end
    end
  end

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

  // configuration requests, one at a time
  typedef enum logic [2:0] {
    CfgNone   = 3'd0,
    CfgQpc    = 3'd1,
    CfgSqCtx  = 3'd2,
    CfgCqCtx  = 3'd3,
    CfgStats  = 3'd4,
    CfgTotals = 3'd5
  } cfg_kind_e;

  logic cfg_busy_q;
  logic cfg_write_q;
  logic [TableIndexW-1:0] cfg_index_q;
  logic [CfgRowW-1:0] cfg_wdata_q;
  cfg_kind_e cfg_kind_q;
  logic cfg_err_q;
  logic [4:0] cfg_issue_q;
  logic [4:0] cfg_wait_q;
  logic cfg_accept;
  cfg_kind_e cfg_kind;
  logic cfg_bad;
  // the unit keeps the SQ and CQ fields of a QP context
  /* verilator lint_off UNUSEDSIGNAL */
  qpc_t cfg_qpc;
  /* verilator lint_on UNUSEDSIGNAL */
  qpc_t cfg_qpc_q;
  logic [CfgRowW-1:0] cfg_rdata_q;

  localparam int unsigned CfgSq = 0;
  localparam int unsigned CfgList = 1;
  localparam int unsigned CfgCq = 2;
  localparam int unsigned CfgStat = 3;
  localparam int unsigned CfgCpl = 4;

  logic cfg_ready_q;

  // ready is a register so that it is low in reset
  assign cfg_req_ready_o = cfg_ready_q;
  assign cfg_accept = cfg_req_valid_i && cfg_req_ready_o;
  assign cfg_qpc = qpc_t'(cfg_wdata_q[$bits(qpc_t)-1:0]);
  assign cfg_qp = QpW'(cfg_index_q);
  assign cfg_sq_write = cfg_write_q;
  assign cfg_base = cfg_qpc.sq_base[AxiAddrW-1:6];
  assign cfg_log2 = cfg_qpc.sq_log2;
  assign cfg_cq_index = cfg_index_q;

  always_comb begin
    cfg_kind = CfgNone;
    cfg_bad  = 1'b0;
    case (cfg_req_i.table_id)
      TblQpc: begin
        cfg_kind = CfgQpc;
        cfg_bad  = 32'(cfg_req_i.index) >= NumQp;
      end
      TblSqCtx: begin
        cfg_kind = CfgSqCtx;
        cfg_bad  = cfg_req_i.write || 32'(cfg_req_i.index) >= NumQp;
      end
      TblCqCtx: begin
        cfg_kind = CfgCqCtx;
        cfg_bad  = 32'(cfg_req_i.index) >= NumCq;
      end
      TblStats: begin
        cfg_kind = cfg_req_i.index == StatsTotalRow ? CfgTotals : CfgStats;
        cfg_bad  = cfg_req_i.write || (cfg_kind == CfgStats && 32'(cfg_req_i.index) >= NumQp);
      end
      default: cfg_bad = 1'b1;
    endcase
  end

  assign sq_cfg_valid = cfg_issue_q[CfgSq];
  assign link_cfg_valid = cfg_issue_q[CfgList];
  assign cpl_cfg_valid = cfg_issue_q[CfgCpl];
  assign cq_cfg_valid = cfg_issue_q[CfgCq];
  assign stats_cfg_valid = cfg_issue_q[CfgStat];

  always_comb begin
    cq_cfg_op = cfg_write_q ? CqCfgWrite : CqCfgRead;
    if (cfg_kind_q == CfgQpc) begin
      cq_cfg_op = cfg_write_q ? CqMapWrite : CqMapRead;
    end
    cq_cfg_wrow = '0;
    cq_cfg_wrow.base = cfg_wdata_q[AxiAddrW-1:5];
    cq_cfg_wrow.log2 = cfg_wdata_q[67:64];
    cq_cfg_wrow.enable = cfg_wdata_q[72];
    cq_cfg_wmap = '{
        req_valid: 32'(cfg_qpc.req_cq) < NumCq,
        req_cq: CqW'(cfg_qpc.req_cq),
        resp_valid: 32'(cfg_qpc.resp_cq) < NumCq,
        resp_cq: CqW'(cfg_qpc.resp_cq)
    };
  end

  logic [4:0] cfg_done;

  assign cfg_done = {cpl_cfg_done, stats_cfg_done, cq_cfg_done, link_cfg_done, sq_cfg_done};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_busy_q <= 1'b0;
      cfg_ready_q <= 1'b0;
      cfg_kind_q <= CfgNone;
      cfg_err_q <= 1'b0;
      cfg_issue_q <= '0;
      cfg_wait_q <= '0;
      cfg_rsp_valid_o <= 1'b0;
    end else begin
      cfg_rsp_valid_o <= 1'b0;
      cfg_ready_q <= !cfg_busy_q && !cfg_accept;
      cfg_issue_q <= cfg_issue_q &
          ~{cpl_cfg_ready, stats_cfg_ready, cq_cfg_ready, link_cfg_ready, sq_cfg_ready};
      cfg_wait_q <= cfg_wait_q & ~cfg_done;
      if (cfg_accept) begin
        logic [4:0] targets;
        targets = '0;
        if (!cfg_bad) begin
          case (cfg_kind)
            CfgQpc:   targets = (1 << CfgSq) | (1 << CfgCq);
            CfgSqCtx: targets = (1 << CfgSq) | (1 << CfgList) | (1 << CfgCpl);
            CfgCqCtx: targets = 1 << CfgCq;
            CfgStats: targets = 1 << CfgStat;
            default:  targets = '0;
          endcase
        end
        cfg_busy_q  <= 1'b1;
        cfg_kind_q  <= cfg_kind;
        cfg_err_q   <= cfg_bad;
        cfg_issue_q <= targets;
        cfg_wait_q  <= targets;
      end else if (cfg_busy_q && cfg_wait_q == '0 && cfg_issue_q == '0) begin
        cfg_busy_q <= 1'b0;
        cfg_rsp_valid_o <= 1'b1;
        if (cfg_kind_q == CfgQpc && cfg_write_q &&
            !(cq_cfg_wmap.req_valid && cq_cfg_wmap.resp_valid)) begin
          cfg_err_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_accept) begin
      cfg_write_q <= cfg_req_i.write;
      cfg_index_q <= TableIndexW'(cfg_req_i.index);
      cfg_wdata_q <= cfg_req_i.wdata;
      cfg_rdata_q <= '0;
      cfg_qpc_q   <= '0;
    end else begin
      if (sq_cfg_done) begin
        if (cfg_kind_q == CfgSqCtx) begin
          cfg_rdata_q[15:0] <= sq_cfg_row.producer;
          cfg_rdata_q[31:16] <= sq_cfg_row.fetch;
          cfg_rdata_q[48] <= sq_cfg_row.stop;
          cfg_rdata_q[49] <= sq_cfg_queued;
          cfg_rdata_q[53] <= live[cfg_qp];
        end else begin
          cfg_qpc_q.sq_base <= {sq_cfg_row.base, 6'b0};
          cfg_qpc_q.sq_log2 <= sq_cfg_row.log2;
        end
      end
      if (link_cfg_done) begin
        cfg_rdata_q[50] <= link_cfg_row.gate;
        cfg_rdata_q[51] <= link_cfg_row.halt;
        cfg_rdata_q[52] <= link_cfg_row.flushed;
        cfg_rdata_q[54] <= link_cfg_row.epoch;
        cfg_rdata_q[160+:MsgW] <= link_cfg_row.tail;
      end
      if (cpl_cfg_done) begin
        cfg_rdata_q[47:32] <= cpl_cfg_row.cpl_idx;
        cfg_rdata_q[55] <= cpl_cfg_row.held_valid;
        cfg_rdata_q[224+:MsgW] <= cpl_cfg_row.held;
        cfg_rdata_q[96+:MsgCountW] <= cpl_cfg_row.done;
        cfg_rdata_q[128+:MsgW] <= cpl_cfg_row.head;
        cfg_rdata_q[192+:PsnW] <= cpl_cfg_row.placed;
      end
      // messages in the list: those not yet committed plus those committed
      // and not completed, answered by the two sides in either order
      if (link_cfg_done || cpl_cfg_done) begin
        cfg_rdata_q[64+:MsgCountW] <= cfg_rdata_q[64+:MsgCountW] +
            (link_cfg_done ? link_cfg_row.open_count : '0) +
            (cpl_cfg_done ? cpl_cfg_row.done : '0);
      end
      if (cq_cfg_done) begin
        if (cfg_kind_q == CfgQpc) begin
          cfg_qpc_q.req_cq  <= cq_cfg_map.req_valid ? 16'(cq_cfg_map.req_cq) : 16'hFFFF;
          cfg_qpc_q.resp_cq <= cq_cfg_map.resp_valid ? 16'(cq_cfg_map.resp_cq) : 16'hFFFF;
        end else begin
          cfg_rdata_q[63:0] <= {cq_cfg_row.base, 5'b0};
          cfg_rdata_q[67:64] <= cq_cfg_row.log2;
          cfg_rdata_q[72] <= cq_cfg_row.enable;
          cfg_rdata_q[111:96] <= cq_cfg_row.producer;
          cfg_rdata_q[127:112] <= cq_cfg_row.consumer;
          cfg_rdata_q[128] <= cq_cfg_row.phase;
          cfg_rdata_q[129] <= cq_cfg_row.error;
          cfg_rdata_q[130] <= cq_cfg_present;
        end
      end
      if (stats_cfg_done) begin
        cfg_rdata_q[31:0]  <= stats_fetched;
        cfg_rdata_q[63:32] <= stats_cqes;
        cfg_rdata_q[79:64] <= stats_errors;
      end
      if (cfg_busy_q && cfg_kind_q == CfgTotals) begin
        for (int index = 0; index < NumTotals; index++) begin
          cfg_rdata_q[32*index+:32] <= totals[index];
        end
        cfg_rdata_q[32*NumTotals+:32] <= 32'(credit);
      end
    end
  end

  always_comb begin
    cfg_rsp_o.err   = cfg_err_q;
    cfg_rsp_o.rdata = cfg_rdata_q;
    if (cfg_kind_q == CfgQpc) begin
      cfg_rsp_o.rdata = CfgRowW'(cfg_qpc_q);
    end
    if (cfg_write_q) begin
      cfg_rsp_o.rdata = '0;
    end
  end

  `LUG_ASSERT(cfg_done_expected, (cfg_done & ~cfg_wait_q) == '0)
  `LUG_ASSERT_HANDSHAKE(err_hold, err_valid_o, err_ready_i, err_o)
  `LUG_ASSERT(done_skid_count, 32'(done_held_q) <= 2 && dones_ahead_q <= done_held_q)
  `LUG_ASSERT_KNOWN(outputs_known, {cfg_req_ready_o, cfg_rsp_valid_o, err_valid_o, evt_valid_o,
                                    work_evt_valid_o, imm_cpl_valid_o, msg_rsp_valid_o})

endmodule
