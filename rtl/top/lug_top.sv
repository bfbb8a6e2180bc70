`include "lug_assert.svh"

module lug_top
  import lug_cfg_pkg::*;
  import lug_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // control slave
  input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
  input  logic [2:0]           s_axil_awprot_i,
  input  logic                 s_axil_awvalid_i,
  output logic                 s_axil_awready_o,
  input  logic [AxilDataW-1:0] s_axil_wdata_i,
  input  logic [3:0]           s_axil_wstrb_i,
  input  logic                 s_axil_wvalid_i,
  output logic                 s_axil_wready_o,
  output logic [1:0]           s_axil_bresp_o,
  output logic                 s_axil_bvalid_o,
  input  logic                 s_axil_bready_i,
  input  logic [AxilAddrW-1:0] s_axil_araddr_i,
  input  logic [2:0]           s_axil_arprot_i,
  input  logic                 s_axil_arvalid_i,
  output logic                 s_axil_arready_o,
  output logic [AxilDataW-1:0] s_axil_rdata_o,
  output logic [1:0]           s_axil_rresp_o,
  output logic                 s_axil_rvalid_o,
  input  logic                 s_axil_rready_i,

  // descriptor master
  output logic [DescIdW-1:0]     m_axi_desc_awid_o,
  output logic [AxiAddrW-1:0]    m_axi_desc_awaddr_o,
  output logic [7:0]             m_axi_desc_awlen_o,
  output logic [2:0]             m_axi_desc_awsize_o,
  output logic [1:0]             m_axi_desc_awburst_o,
  output logic [3:0]             m_axi_desc_awcache_o,
  output logic [2:0]             m_axi_desc_awprot_o,
  output logic                   m_axi_desc_awvalid_o,
  input  logic                   m_axi_desc_awready_i,
  output logic [DescDataW-1:0]   m_axi_desc_wdata_o,
  output logic [DescDataW/8-1:0] m_axi_desc_wstrb_o,
  output logic                   m_axi_desc_wlast_o,
  output logic                   m_axi_desc_wvalid_o,
  input  logic                   m_axi_desc_wready_i,
  input  logic [DescIdW-1:0]     m_axi_desc_bid_i,
  input  logic [1:0]             m_axi_desc_bresp_i,
  input  logic                   m_axi_desc_bvalid_i,
  output logic                   m_axi_desc_bready_o,
  output logic [DescIdW-1:0]     m_axi_desc_arid_o,
  output logic [AxiAddrW-1:0]    m_axi_desc_araddr_o,
  output logic [7:0]             m_axi_desc_arlen_o,
  output logic [2:0]             m_axi_desc_arsize_o,
  output logic [1:0]             m_axi_desc_arburst_o,
  output logic [3:0]             m_axi_desc_arcache_o,
  output logic [2:0]             m_axi_desc_arprot_o,
  output logic                   m_axi_desc_arvalid_o,
  input  logic                   m_axi_desc_arready_i,
  input  logic [DescIdW-1:0]     m_axi_desc_rid_i,
  input  logic [DescDataW-1:0]   m_axi_desc_rdata_i,
  input  logic [1:0]             m_axi_desc_rresp_i,
  input  logic                   m_axi_desc_rlast_i,
  input  logic                   m_axi_desc_rvalid_i,
  output logic                   m_axi_desc_rready_o,

  // host payload master
  output logic [HostIdW-1:0]     m_axi_host_awid_o,
  output logic [AxiAddrW-1:0]    m_axi_host_awaddr_o,
  output logic [7:0]             m_axi_host_awlen_o,
  output logic [2:0]             m_axi_host_awsize_o,
  output logic [1:0]             m_axi_host_awburst_o,
  output logic [3:0]             m_axi_host_awcache_o,
  output logic [2:0]             m_axi_host_awprot_o,
  output logic                   m_axi_host_awvalid_o,
  input  logic                   m_axi_host_awready_i,
  output logic [HostDataW-1:0]   m_axi_host_wdata_o,
  output logic [HostDataW/8-1:0] m_axi_host_wstrb_o,
  output logic                   m_axi_host_wlast_o,
  output logic                   m_axi_host_wvalid_o,
  input  logic                   m_axi_host_wready_i,
  input  logic [HostIdW-1:0]     m_axi_host_bid_i,
  input  logic [1:0]             m_axi_host_bresp_i,
  input  logic                   m_axi_host_bvalid_i,
  output logic                   m_axi_host_bready_o,
  output logic [HostIdW-1:0]     m_axi_host_arid_o,
  output logic [AxiAddrW-1:0]    m_axi_host_araddr_o,
  output logic [7:0]             m_axi_host_arlen_o,
  output logic [2:0]             m_axi_host_arsize_o,
  output logic [1:0]             m_axi_host_arburst_o,
  output logic [3:0]             m_axi_host_arcache_o,
  output logic [2:0]             m_axi_host_arprot_o,
  output logic                   m_axi_host_arvalid_o,
  input  logic                   m_axi_host_arready_i,
  input  logic [HostIdW-1:0]     m_axi_host_rid_i,
  input  logic [HostDataW-1:0]   m_axi_host_rdata_i,
  input  logic [1:0]             m_axi_host_rresp_i,
  input  logic                   m_axi_host_rlast_i,
  input  logic                   m_axi_host_rvalid_i,
  output logic                   m_axi_host_rready_o,

  // fabric planes
  output logic [NumPlanes-1:0][PlaneW-1:0]     tx_plane_tdata_o,
  output logic [NumPlanes-1:0][PlaneKeepW-1:0] tx_plane_tkeep_o,
  output logic [NumPlanes-1:0]                 tx_plane_tlast_o,
  output logic [NumPlanes-1:0]                 tx_plane_tvalid_o,
  input  logic [NumPlanes-1:0]                 tx_plane_tready_i,
  input  logic [NumPlanes-1:0][PlaneW-1:0]     rx_plane_tdata_i,
  input  logic [NumPlanes-1:0][PlaneKeepW-1:0] rx_plane_tkeep_i,
  input  logic [NumPlanes-1:0]                 rx_plane_tlast_i,
  input  logic [NumPlanes-1:0]                 rx_plane_tuser_i,
  input  logic [NumPlanes-1:0]                 rx_plane_tvalid_i,
  output logic [NumPlanes-1:0]                 rx_plane_tready_o,
  input  logic [NumPlanes-1:0]                 plane_up_i,

  output logic irq_o
);

  // reset and link status
  logic rst_n;
  logic [NumPlanes-1:0] plane_up;

  lug_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  lug_sync #(
    .Width(NumPlanes)
  ) u_plane_up_sync (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .d_i   (plane_up_i),
    .q_o   (plane_up)
  );

  // shared settings
  logic [TsW-1:0] now;
  glb_cfg_t glb;
  plane_addr_t [NumPlanes-1:0] local_addr;

  // configuration bus
  logic [NumUnits-1:0] cfg_req_valid;
  logic [NumUnits-1:0] cfg_req_ready;
  cfg_req_t cfg_req;
  logic [NumUnits-1:0] cfg_rsp_valid;
  cfg_rsp_t [NumUnits-1:0] cfg_rsp;

  // qp state events, broadcast
  logic [NumUnits-1:0] qp_evt_valid;
  logic [NumUnits-1:0] qp_evt_ready;
  qp_state_evt_t qp_evt;

  // error requests and controller events
  logic [NumErrSrcs-1:0] err_valid;
  logic [NumErrSrcs-1:0] err_ready;
  err_req_t [NumErrSrcs-1:0] err;
  logic [NumEvtSrcs-1:0] evt_valid;
  logic [NumEvtSrcs-1:0] evt_ready;
  evt_t [NumEvtSrcs-1:0] evt;

  // doorbells
  logic sq_db_valid;
  logic sq_db_ready;
  sq_db_t sq_db;
  logic cq_db_valid;
  logic cq_db_ready;
  cq_db_t cq_db;

  // work engine and scheduler
  logic work_evt_valid;
  logic work_evt_ready;
  work_evt_t work_evt;
  logic msg_req_valid;
  logic msg_req_ready;
  msg_rd_req_t msg_req;
  logic msg_rsp_valid;
  msg_t msg_rsp;
  logic msg_done_valid;
  logic msg_done_ready;
  msg_done_t msg_done;
  logic imm_cpl_valid;
  logic imm_cpl_ready;
  logic [QpW-1:0] imm_cpl_qp;

  // gates into the scheduler
  logic cc_gate_valid;
  logic cc_gate_ready;
  gate_evt_t cc_gate;
  logic path_gate_valid;
  logic path_gate_ready;
  gate_evt_t path_gate;
  logic sched_path_gate_valid;
  logic sched_path_gate_ready;
  gate_evt_t sched_path_gate;
  logic trk_path_gate_valid;
  logic trk_path_gate_ready;
  gate_evt_t trk_path_gate;
  logic sched_gate_push_ready;
  logic trk_gate_push_ready;
  logic retx_decline;

  // tracker and scheduler
  logic retx_valid;
  logic retx_ready;
  retx_t retx;
  logic edge_evt_valid;
  logic edge_evt_ready;
  edge_evt_t edge_evt;
  logic release_valid;
  logic release_ready;
  release_req_t release_req;
  logic [1:0] ift_ret;
  logic [1:0] blk_ret;

  // control frame requests
  logic fb_ctrl_valid;
  logic fb_ctrl_ready;
  ctrl_req_t fb_ctrl;
  logic trk_ctrl_valid;
  logic trk_ctrl_ready;
  ctrl_req_t trk_ctrl;
  logic path_ctrl_valid;
  logic path_ctrl_ready;
  ctrl_req_t path_ctrl;
  logic fr_ctrl_valid;
  logic fr_ctrl_ready;
  ctrl_req_t fr_ctrl;

  // transmit commands
  logic sched_cmd_valid;
  logic sched_cmd_ready;
  tx_cmd_t sched_cmd;
  logic fetch_cmd_valid;
  logic fetch_cmd_ready;
  tx_cmd_t fetch_cmd;
  logic trk_cmd_valid;
  logic trk_cmd_ready;
  tx_cmd_t trk_cmd;
  logic cc_cmd_valid;
  logic cc_cmd_ready;
  tx_cmd_t cc_cmd;
  logic fr_cmd_valid;
  logic fr_cmd_ready;
  tx_cmd_t fr_cmd;

  // payload buffer between fetch and framer
  logic buf_rd_valid;
  logic [LineW-1:0] buf_rd_line;
  logic buf_rd_free;
  logic [DpW-1:0] buf_rd_data;
  logic [lug_fetch_pkg::PbufBanks-1:0] buf_fill_valid;
  logic [lug_fetch_pkg::PbufBanks-1:0][LineW-1:0] buf_fill_line;
  logic [1:0] line_ret;
  logic pin_release;
  // the owner tags go to the scheduler and the tracker once they take them
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_valid;
  line_tag_t tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPlanes-1:0] egress_high;

  // feedback into the requester
  logic placed_evt_valid;
  logic placed_evt_ready;
  placed_evt_t placed_evt;
  logic ack_evt_valid;
  logic ack_evt_ready;
  ack_evt_t ack_evt;
  logic trk_path_evt_valid;
  logic trk_path_evt_ready;
  path_evt_t trk_path_evt;
  logic cc_path_evt_valid;
  logic cc_path_evt_ready;
  path_evt_t cc_path_evt;

  // receive dispatch
  logic dl_hdr_valid;
  logic dl_hdr_ready;
  rx_hdr_t dl_hdr;
  logic trk_hdr_valid;
  logic trk_hdr_ready;
  rx_hdr_t trk_hdr;
  logic fb_hdr_valid;
  logic fb_hdr_ready;
  rx_hdr_t fb_hdr;
  logic path_hdr_valid;
  logic path_hdr_ready;
  rx_hdr_t path_hdr;

  // receive buffer reads by the delivery layer
  logic rxb_rd_valid;
  logic [PlaneIdxW-1:0] rxb_rd_plane;
  logic [RxBufLineW-1:0] rxb_rd_line;
  logic [DpW-1:0] rxb_rd_data;
  logic [NumPlanes-1:0] rxb_free_valid;
  logic [NumPlanes-1:0][RxBufLineW:0] rxb_free_lines;

  // responder side
  logic arrival_valid;
  logic arrival_ready;
  arrival_t arrival;
  logic snap_req_valid;
  logic snap_req_ready;
  logic [QpW-1:0] snap_req_qp;
  logic snap_req_probe;
  logic snap_valid;
  snapshot_t snap;
  logic resp_cpl_valid;
  logic resp_cpl_ready;
  resp_cpl_t resp_cpl;

  // the host master is split: fetch reads, the delivery layer writes
  lug_ctrl u_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .s_axil_awaddr_i  (s_axil_awaddr_i),
    .s_axil_awprot_i  (s_axil_awprot_i),
    .s_axil_awvalid_i (s_axil_awvalid_i),
    .s_axil_awready_o (s_axil_awready_o),
    .s_axil_wdata_i   (s_axil_wdata_i),
    .s_axil_wstrb_i   (s_axil_wstrb_i),
    .s_axil_wvalid_i  (s_axil_wvalid_i),
    .s_axil_wready_o  (s_axil_wready_o),
    .s_axil_bresp_o   (s_axil_bresp_o),
    .s_axil_bvalid_o  (s_axil_bvalid_o),
    .s_axil_bready_i  (s_axil_bready_i),
    .s_axil_araddr_i  (s_axil_araddr_i),
    .s_axil_arprot_i  (s_axil_arprot_i),
    .s_axil_arvalid_i (s_axil_arvalid_i),
    .s_axil_arready_o (s_axil_arready_o),
    .s_axil_rdata_o   (s_axil_rdata_o),
    .s_axil_rresp_o   (s_axil_rresp_o),
    .s_axil_rvalid_o  (s_axil_rvalid_o),
    .s_axil_rready_i  (s_axil_rready_i),
    .plane_up_i       (plane_up),
    .irq_o            (irq_o),
    .now_o            (now),
    .glb_o            (glb),
    .local_addr_o     (local_addr),
    .cfg_req_valid_o  (cfg_req_valid),
    .cfg_req_ready_i  (cfg_req_ready),
    .cfg_req_o        (cfg_req),
    .cfg_rsp_valid_i  (cfg_rsp_valid),
    .cfg_rsp_i        (cfg_rsp),
    .qp_evt_valid_o   (qp_evt_valid),
    .qp_evt_ready_i   (qp_evt_ready),
    .qp_evt_o         (qp_evt),
    .err_valid_i      (err_valid),
    .err_ready_o      (err_ready),
    .err_i            (err),
    .evt_valid_i      (evt_valid),
    .evt_ready_o      (evt_ready),
    .evt_i            (evt),
    .sq_db_valid_o    (sq_db_valid),
    .sq_db_ready_i    (sq_db_ready),
    .sq_db_o          (sq_db),
    .cq_db_valid_o    (cq_db_valid),
    .cq_db_ready_i    (cq_db_ready),
    .cq_db_o          (cq_db)
  );

  // the control interface answers nothing on its own bus slot
  assign cfg_req_ready[UnitCtrl] = 1'b0;
  assign cfg_rsp_valid[UnitCtrl] = 1'b0;
  assign cfg_rsp[UnitCtrl] = '0;
  assign qp_evt_ready[UnitCtrl] = 1'b1;

  // the control interface's own slots of the broadcast buses are never driven
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ctrl_slots;
  assign unused_ctrl_slots = cfg_req_valid[UnitCtrl] ^ qp_evt_valid[UnitCtrl];
  // verilator lint_on UNUSEDSIGNAL

  lug_work u_work (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .now_i               (now),
    .glb_i               (glb),
    .cfg_req_valid_i     (cfg_req_valid[UnitWork]),
    .cfg_req_ready_o     (cfg_req_ready[UnitWork]),
    .cfg_req_i           (cfg_req),
    .cfg_rsp_valid_o     (cfg_rsp_valid[UnitWork]),
    .cfg_rsp_o           (cfg_rsp[UnitWork]),
    .qp_evt_valid_i      (qp_evt_valid[UnitWork]),
    .qp_evt_ready_o      (qp_evt_ready[UnitWork]),
    .qp_evt_i            (qp_evt),
    .sq_db_valid_i       (sq_db_valid),
    .sq_db_ready_o       (sq_db_ready),
    .sq_db_i             (sq_db),
    .cq_db_valid_i       (cq_db_valid),
    .cq_db_ready_o       (cq_db_ready),
    .cq_db_i             (cq_db),
    .work_evt_valid_o    (work_evt_valid),
    .work_evt_ready_i    (work_evt_ready),
    .work_evt_o          (work_evt),
    .msg_req_valid_i     (msg_req_valid),
    .msg_req_ready_o     (msg_req_ready),
    .msg_req_i           (msg_req),
    .msg_rsp_valid_o     (msg_rsp_valid),
    .msg_rsp_o           (msg_rsp),
    .msg_done_valid_i    (msg_done_valid),
    .msg_done_ready_o    (msg_done_ready),
    .msg_done_i          (msg_done),
    .imm_cpl_valid_o     (imm_cpl_valid),
    .imm_cpl_ready_i     (imm_cpl_ready),
    .imm_cpl_qp_o        (imm_cpl_qp),
    .placed_evt_valid_i  (placed_evt_valid),
    .placed_evt_ready_o  (placed_evt_ready),
    .placed_evt_i        (placed_evt),
    .resp_cpl_valid_i    (resp_cpl_valid),
    .resp_cpl_ready_o    (resp_cpl_ready),
    .resp_cpl_i          (resp_cpl),
    .err_valid_o         (err_valid[ErrSrcWork]),
    .err_ready_i         (err_ready[ErrSrcWork]),
    .err_o               (err[ErrSrcWork]),
    .evt_valid_o         (evt_valid[EvtSrcWork]),
    .evt_ready_i         (evt_ready[EvtSrcWork]),
    .evt_o               (evt[EvtSrcWork]),
    .m_axi_awid_o        (m_axi_desc_awid_o),
    .m_axi_awaddr_o      (m_axi_desc_awaddr_o),
    .m_axi_awlen_o       (m_axi_desc_awlen_o),
    .m_axi_awsize_o      (m_axi_desc_awsize_o),
    .m_axi_awburst_o     (m_axi_desc_awburst_o),
    .m_axi_awcache_o     (m_axi_desc_awcache_o),
    .m_axi_awprot_o      (m_axi_desc_awprot_o),
    .m_axi_awvalid_o     (m_axi_desc_awvalid_o),
    .m_axi_awready_i     (m_axi_desc_awready_i),
    .m_axi_wdata_o       (m_axi_desc_wdata_o),
    .m_axi_wstrb_o       (m_axi_desc_wstrb_o),
    .m_axi_wlast_o       (m_axi_desc_wlast_o),
    .m_axi_wvalid_o      (m_axi_desc_wvalid_o),
    .m_axi_wready_i      (m_axi_desc_wready_i),
    .m_axi_bid_i         (m_axi_desc_bid_i),
    .m_axi_bresp_i       (m_axi_desc_bresp_i),
    .m_axi_bvalid_i      (m_axi_desc_bvalid_i),
    .m_axi_bready_o      (m_axi_desc_bready_o),
    .m_axi_arid_o        (m_axi_desc_arid_o),
    .m_axi_araddr_o      (m_axi_desc_araddr_o),
    .m_axi_arlen_o       (m_axi_desc_arlen_o),
    .m_axi_arsize_o      (m_axi_desc_arsize_o),
    .m_axi_arburst_o     (m_axi_desc_arburst_o),
    .m_axi_arcache_o     (m_axi_desc_arcache_o),
    .m_axi_arprot_o      (m_axi_desc_arprot_o),
    .m_axi_arvalid_o     (m_axi_desc_arvalid_o),
    .m_axi_arready_i     (m_axi_desc_arready_i),
    .m_axi_rid_i         (m_axi_desc_rid_i),
    .m_axi_rdata_i       (m_axi_desc_rdata_i),
    .m_axi_rresp_i       (m_axi_desc_rresp_i),
    .m_axi_rlast_i       (m_axi_desc_rlast_i),
    .m_axi_rvalid_i      (m_axi_desc_rvalid_i),
    .m_axi_rready_o      (m_axi_desc_rready_o)
  );

  // the scheduler reads the tracker's in-flight state for its stale check
  logic sched_ift_rd_en;
  logic [IftW-1:0] sched_ift_rd_idx;
  ift_state_t ift_rd;

  lug_sched #(
    .IftCheck(1'b1)
  ) u_sched (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .now_i              (now),
    .glb_i              (glb),
    .cfg_req_valid_i    (cfg_req_valid[UnitSched]),
    .cfg_req_ready_o    (cfg_req_ready[UnitSched]),
    .cfg_req_i          (cfg_req),
    .cfg_rsp_valid_o    (cfg_rsp_valid[UnitSched]),
    .cfg_rsp_o          (cfg_rsp[UnitSched]),
    .qp_evt_valid_i     (qp_evt_valid[UnitSched]),
    .qp_evt_ready_o     (qp_evt_ready[UnitSched]),
    .qp_evt_i           (qp_evt),
    .work_evt_valid_i   (work_evt_valid),
    .work_evt_ready_o   (work_evt_ready),
    .work_evt_i         (work_evt),
    .msg_req_valid_o    (msg_req_valid),
    .msg_req_ready_i    (msg_req_ready),
    .msg_req_o          (msg_req),
    .msg_rsp_valid_i    (msg_rsp_valid),
    .msg_rsp_i          (msg_rsp),
    .msg_done_valid_o   (msg_done_valid),
    .msg_done_ready_i   (msg_done_ready),
    .msg_done_o         (msg_done),
    .imm_cpl_valid_i    (imm_cpl_valid),
    .imm_cpl_ready_o    (imm_cpl_ready),
    .imm_cpl_qp_i       (imm_cpl_qp),
    .cc_gate_valid_i    (cc_gate_valid),
    .cc_gate_ready_o    (cc_gate_ready),
    .cc_gate_i          (cc_gate),
    .path_gate_valid_i  (sched_path_gate_valid),
    .path_gate_ready_o  (sched_path_gate_ready),
    .path_gate_i        (sched_path_gate),
    .retx_valid_i       (retx_valid),
    .retx_ready_o       (retx_ready),
    .retx_decline_o     (retx_decline),
    .retx_i             (retx),
    .edge_evt_valid_i   (edge_evt_valid),
    .edge_evt_ready_o   (edge_evt_ready),
    .edge_evt_i         (edge_evt),
    .release_valid_i    (release_valid),
    .release_ready_o    (release_ready),
    .release_i          (release_req),
    .ift_ret_i          (ift_ret),
    .blk_ret_i          (blk_ret),
    .line_ret_i         (line_ret),
    .pin_release_i      (pin_release),
    .tag_valid_i        (tag_valid),
    .tag_i              (tag),
    .ift_rd_en_o        (sched_ift_rd_en),
    .ift_rd_idx_o       (sched_ift_rd_idx),
    .ift_rd_i           (ift_rd),
    .fb_ctrl_valid_i    (fb_ctrl_valid),
    .fb_ctrl_ready_o    (fb_ctrl_ready),
    .fb_ctrl_i          (fb_ctrl),
    .trk_ctrl_valid_i   (trk_ctrl_valid),
    .trk_ctrl_ready_o   (trk_ctrl_ready),
    .trk_ctrl_i         (trk_ctrl),
    .path_ctrl_valid_i  (path_ctrl_valid),
    .path_ctrl_ready_o  (path_ctrl_ready),
    .path_ctrl_i        (path_ctrl),
    .ctrl_valid_o       (fr_ctrl_valid),
    .ctrl_ready_i       (fr_ctrl_ready),
    .ctrl_o             (fr_ctrl),
    .cmd_valid_o        (sched_cmd_valid),
    .cmd_ready_i        (sched_cmd_ready),
    .cmd_o              (sched_cmd)
  );

  // path gate events go to the scheduler and to the tracker's retransmit queue
  assign path_gate_ready = sched_gate_push_ready && trk_gate_push_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  lug_fifo #(
    .Depth(2),
    .Width($bits(gate_evt_t))
  ) u_sched_gate_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .clr_i       (1'b0),
    .push_valid_i(path_gate_valid && trk_gate_push_ready),
    .push_ready_o(sched_gate_push_ready),
    .push_data_i (path_gate),
    .pop_valid_o (sched_path_gate_valid),
    .pop_ready_i (sched_path_gate_ready),
    .pop_data_o  (sched_path_gate),
    .count_o     ()
  );

  lug_fifo #(
    .Depth(2),
    .Width($bits(gate_evt_t))
  ) u_trk_gate_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .clr_i       (1'b0),
    .push_valid_i(path_gate_valid && sched_gate_push_ready),
    .push_ready_o(trk_gate_push_ready),
    .push_data_i (path_gate),
    .pop_valid_o (trk_path_gate_valid),
    .pop_ready_i (trk_path_gate_ready),
    .pop_data_o  (trk_path_gate),
    .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  lug_path u_path (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .now_i              (now),
    .glb_i              (glb),
    .cfg_req_valid_i    (cfg_req_valid[UnitPath]),
    .cfg_req_ready_o    (cfg_req_ready[UnitPath]),
    .cfg_req_i          (cfg_req),
    .cfg_rsp_valid_o    (cfg_rsp_valid[UnitPath]),
    .cfg_rsp_o          (cfg_rsp[UnitPath]),
    .qp_evt_valid_i     (qp_evt_valid[UnitPath]),
    .qp_evt_ready_o     (qp_evt_ready[UnitPath]),
    .qp_evt_i           (qp_evt),
    .plane_up_i         (plane_up),
    .egress_high_i      (egress_high),
    .cmd_valid_i        (sched_cmd_valid),
    .cmd_ready_o        (sched_cmd_ready),
    .cmd_i              (sched_cmd),
    .fetch_cmd_valid_o  (fetch_cmd_valid),
    .fetch_cmd_ready_i  (fetch_cmd_ready),
    .fetch_cmd_o        (fetch_cmd),
    .trk_cmd_valid_o    (trk_cmd_valid),
    .trk_cmd_ready_i    (trk_cmd_ready),
    .trk_cmd_o          (trk_cmd),
    .cc_cmd_valid_o     (cc_cmd_valid),
    .cc_cmd_ready_i     (cc_cmd_ready),
    .cc_cmd_o           (cc_cmd),
    .gate_valid_o       (path_gate_valid),
    .gate_ready_i       (path_gate_ready),
    .gate_o             (path_gate),
    .ctrl_valid_o       (path_ctrl_valid),
    .ctrl_ready_i       (path_ctrl_ready),
    .ctrl_o             (path_ctrl),
    .trk_evt_valid_i    (trk_path_evt_valid),
    .trk_evt_ready_o    (trk_path_evt_ready),
    .trk_evt_i          (trk_path_evt),
    .cc_evt_valid_i     (cc_path_evt_valid),
    .cc_evt_ready_o     (cc_path_evt_ready),
    .cc_evt_i           (cc_path_evt),
    .hdr_valid_i        (path_hdr_valid),
    .hdr_ready_o        (path_hdr_ready),
    .hdr_i              (path_hdr),
    .evt_valid_o        (evt_valid[EvtSrcPath]),
    .evt_ready_i        (evt_ready[EvtSrcPath]),
    .evt_o              (evt[EvtSrcPath])
  );

  lug_fetch u_fetch (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .now_i               (now),
    .glb_i               (glb),
    .cfg_req_valid_i     (cfg_req_valid[UnitFetch]),
    .cfg_req_ready_o     (cfg_req_ready[UnitFetch]),
    .cfg_req_i           (cfg_req),
    .cfg_rsp_valid_o     (cfg_rsp_valid[UnitFetch]),
    .cfg_rsp_o           (cfg_rsp[UnitFetch]),
    .qp_evt_valid_i      (qp_evt_valid[UnitFetch]),
    .qp_evt_ready_o      (qp_evt_ready[UnitFetch]),
    .qp_evt_i            (qp_evt),
    .cmd_valid_i         (fetch_cmd_valid),
    .cmd_ready_o         (fetch_cmd_ready),
    .cmd_i               (fetch_cmd),
    .fr_cmd_valid_o      (fr_cmd_valid),
    .fr_cmd_ready_i      (fr_cmd_ready),
    .fr_cmd_o            (fr_cmd),
    .buf_rd_valid_i      (buf_rd_valid),
    .buf_rd_line_i       (buf_rd_line),
    .buf_rd_free_i       (buf_rd_free),
    .buf_rd_data_o       (buf_rd_data),
    .buf_fill_valid_o    (buf_fill_valid),
    .buf_fill_line_o     (buf_fill_line),
    .err_valid_o         (err_valid[ErrSrcFetch]),
    .err_ready_i         (err_ready[ErrSrcFetch]),
    .err_o               (err[ErrSrcFetch]),
    .m_axi_arid_o        (m_axi_host_arid_o),
    .m_axi_araddr_o      (m_axi_host_araddr_o),
    .m_axi_arlen_o       (m_axi_host_arlen_o),
    .m_axi_arsize_o      (m_axi_host_arsize_o),
    .m_axi_arburst_o     (m_axi_host_arburst_o),
    .m_axi_arcache_o     (m_axi_host_arcache_o),
    .m_axi_arprot_o      (m_axi_host_arprot_o),
    .m_axi_arvalid_o     (m_axi_host_arvalid_o),
    .m_axi_arready_i     (m_axi_host_arready_i),
    .m_axi_rid_i         (m_axi_host_rid_i),
    .m_axi_rdata_i       (m_axi_host_rdata_i),
    .m_axi_rresp_i       (m_axi_host_rresp_i),
    .m_axi_rlast_i       (m_axi_host_rlast_i),
    .m_axi_rvalid_i      (m_axi_host_rvalid_i),
    .m_axi_rready_o      (m_axi_host_rready_o)
  );

  lug_framer u_framer (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .now_i               (now),
    .glb_i               (glb),
    .local_addr_i        (local_addr),
    .cfg_req_valid_i     (cfg_req_valid[UnitFramer]),
    .cfg_req_ready_o     (cfg_req_ready[UnitFramer]),
    .cfg_req_i           (cfg_req),
    .cfg_rsp_valid_o     (cfg_rsp_valid[UnitFramer]),
    .cfg_rsp_o           (cfg_rsp[UnitFramer]),
    .qp_evt_valid_i      (qp_evt_valid[UnitFramer]),
    .qp_evt_ready_o      (qp_evt_ready[UnitFramer]),
    .qp_evt_i            (qp_evt),
    .plane_up_i          (plane_up),
    .cmd_valid_i         (fr_cmd_valid),
    .cmd_ready_o         (fr_cmd_ready),
    .cmd_i               (fr_cmd),
    .ctrl_valid_i        (fr_ctrl_valid),
    .ctrl_ready_o        (fr_ctrl_ready),
    .ctrl_i              (fr_ctrl),
    .buf_rd_valid_o      (buf_rd_valid),
    .buf_rd_line_o       (buf_rd_line),
    .buf_rd_free_o       (buf_rd_free),
    .buf_rd_data_i       (buf_rd_data),
    .buf_fill_valid_i    (buf_fill_valid),
    .buf_fill_line_i     (buf_fill_line),
    .line_ret_o          (line_ret),
    .pin_release_o       (pin_release),
    .tag_valid_o         (tag_valid),
    .tag_o               (tag),
    .egress_high_o       (egress_high),
    .tx_tdata_o          (tx_plane_tdata_o),
    .tx_tkeep_o          (tx_plane_tkeep_o),
    .tx_tlast_o          (tx_plane_tlast_o),
    .tx_tvalid_o         (tx_plane_tvalid_o),
    .tx_tready_i         (tx_plane_tready_i)
  );

  lug_tracker #(
    .RtxHold(1'b1)
  ) u_tracker (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .now_i              (now),
    .glb_i              (glb),
    .cfg_req_valid_i    (cfg_req_valid[UnitTracker]),
    .cfg_req_ready_o    (cfg_req_ready[UnitTracker]),
    .cfg_req_i          (cfg_req),
    .cfg_rsp_valid_o    (cfg_rsp_valid[UnitTracker]),
    .cfg_rsp_o          (cfg_rsp[UnitTracker]),
    .qp_evt_valid_i     (qp_evt_valid[UnitTracker]),
    .qp_evt_ready_o     (qp_evt_ready[UnitTracker]),
    .qp_evt_i           (qp_evt),
    .cmd_valid_i        (trk_cmd_valid),
    .cmd_ready_o        (trk_cmd_ready),
    .cmd_i              (trk_cmd),
    .hdr_valid_i        (trk_hdr_valid),
    .hdr_ready_o        (trk_hdr_ready),
    .hdr_i              (trk_hdr),
    .retx_valid_o       (retx_valid),
    .retx_ready_i       (retx_ready),
    .retx_decline_i     (retx_decline),
    .retx_o             (retx),
    .path_gate_valid_i  (trk_path_gate_valid),
    .path_gate_ready_o  (trk_path_gate_ready),
    .path_gate_i        (trk_path_gate),
    .ift_rd_en_i        (sched_ift_rd_en),
    .ift_rd_idx_i       (sched_ift_rd_idx),
    .ift_rd_o           (ift_rd),
    .tag_valid_i        (tag_valid),
    .tag_i              (tag),
    .edge_evt_valid_o   (edge_evt_valid),
    .edge_evt_ready_i   (edge_evt_ready),
    .edge_evt_o         (edge_evt),
    .release_valid_o    (release_valid),
    .release_ready_i    (release_ready),
    .release_o          (release_req),
    .ift_ret_o          (ift_ret),
    .blk_ret_o          (blk_ret),
    .ctrl_valid_o       (trk_ctrl_valid),
    .ctrl_ready_i       (trk_ctrl_ready),
    .ctrl_o             (trk_ctrl),
    .placed_evt_valid_o (placed_evt_valid),
    .placed_evt_ready_i (placed_evt_ready),
    .placed_evt_o       (placed_evt),
    .ack_evt_valid_o    (ack_evt_valid),
    .ack_evt_ready_i    (ack_evt_ready),
    .ack_evt_o          (ack_evt),
    .path_evt_valid_o   (trk_path_evt_valid),
    .path_evt_ready_i   (trk_path_evt_ready),
    .path_evt_o         (trk_path_evt),
    .err_valid_o        (err_valid[ErrSrcTracker]),
    .err_ready_i        (err_ready[ErrSrcTracker]),
    .err_o              (err[ErrSrcTracker])
  );

  lug_cc u_cc (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .now_i             (now),
    .glb_i             (glb),
    .cfg_req_valid_i   (cfg_req_valid[UnitCc]),
    .cfg_req_ready_o   (cfg_req_ready[UnitCc]),
    .cfg_req_i         (cfg_req),
    .cfg_rsp_valid_o   (cfg_rsp_valid[UnitCc]),
    .cfg_rsp_o         (cfg_rsp[UnitCc]),
    .qp_evt_valid_i    (qp_evt_valid[UnitCc]),
    .qp_evt_ready_o    (qp_evt_ready[UnitCc]),
    .qp_evt_i          (qp_evt),
    .cmd_valid_i       (cc_cmd_valid),
    .cmd_ready_o       (cc_cmd_ready),
    .cmd_i             (cc_cmd),
    .ack_evt_valid_i   (ack_evt_valid),
    .ack_evt_ready_o   (ack_evt_ready),
    .ack_evt_i         (ack_evt),
    .gate_valid_o      (cc_gate_valid),
    .gate_ready_i      (cc_gate_ready),
    .gate_o            (cc_gate),
    .path_evt_valid_o  (cc_path_evt_valid),
    .path_evt_ready_i  (cc_path_evt_ready),
    .path_evt_o        (cc_path_evt)
  );

  lug_rx u_rx (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .now_i             (now),
    .glb_i             (glb),
    .local_addr_i      (local_addr),
    .cfg_req_valid_i   (cfg_req_valid[UnitRx]),
    .cfg_req_ready_o   (cfg_req_ready[UnitRx]),
    .cfg_req_i         (cfg_req),
    .cfg_rsp_valid_o   (cfg_rsp_valid[UnitRx]),
    .cfg_rsp_o         (cfg_rsp[UnitRx]),
    .qp_evt_valid_i    (qp_evt_valid[UnitRx]),
    .qp_evt_ready_o    (qp_evt_ready[UnitRx]),
    .qp_evt_i          (qp_evt),
    .rx_tdata_i        (rx_plane_tdata_i),
    .rx_tkeep_i        (rx_plane_tkeep_i),
    .rx_tlast_i        (rx_plane_tlast_i),
    .rx_tuser_i        (rx_plane_tuser_i),
    .rx_tvalid_i       (rx_plane_tvalid_i),
    .rx_tready_o       (rx_plane_tready_o),
    .dl_hdr_valid_o    (dl_hdr_valid),
    .dl_hdr_ready_i    (dl_hdr_ready),
    .dl_hdr_o          (dl_hdr),
    .trk_hdr_valid_o   (trk_hdr_valid),
    .trk_hdr_ready_i   (trk_hdr_ready),
    .trk_hdr_o         (trk_hdr),
    .fb_hdr_valid_o    (fb_hdr_valid),
    .fb_hdr_ready_i    (fb_hdr_ready),
    .fb_hdr_o          (fb_hdr),
    .path_hdr_valid_o  (path_hdr_valid),
    .path_hdr_ready_i  (path_hdr_ready),
    .path_hdr_o        (path_hdr),
    .rxb_rd_valid_i    (rxb_rd_valid),
    .rxb_rd_plane_i    (rxb_rd_plane),
    .rxb_rd_line_i     (rxb_rd_line),
    .rxb_rd_data_o     (rxb_rd_data),
    .rxb_free_valid_i  (rxb_free_valid),
    .rxb_free_lines_i  (rxb_free_lines)
  );

  lug_deliver u_deliver (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .now_i             (now),
    .glb_i             (glb),
    .cfg_req_valid_i   (cfg_req_valid[UnitDeliver]),
    .cfg_req_ready_o   (cfg_req_ready[UnitDeliver]),
    .cfg_req_i         (cfg_req),
    .cfg_rsp_valid_o   (cfg_rsp_valid[UnitDeliver]),
    .cfg_rsp_o         (cfg_rsp[UnitDeliver]),
    .qp_evt_valid_i    (qp_evt_valid[UnitDeliver]),
    .qp_evt_ready_o    (qp_evt_ready[UnitDeliver]),
    .qp_evt_i          (qp_evt),
    .hdr_valid_i       (dl_hdr_valid),
    .hdr_ready_o       (dl_hdr_ready),
    .hdr_i             (dl_hdr),
    .rxb_rd_valid_o    (rxb_rd_valid),
    .rxb_rd_plane_o    (rxb_rd_plane),
    .rxb_rd_line_o     (rxb_rd_line),
    .rxb_rd_data_i     (rxb_rd_data),
    .rxb_free_valid_o  (rxb_free_valid),
    .rxb_free_lines_o  (rxb_free_lines),
    .arrival_valid_o   (arrival_valid),
    .arrival_ready_i   (arrival_ready),
    .arrival_o         (arrival),
    .snap_req_valid_i  (snap_req_valid),
    .snap_req_ready_o  (snap_req_ready),
    .snap_req_qp_i     (snap_req_qp),
    .snap_req_probe_i  (snap_req_probe),
    .snap_valid_o      (snap_valid),
    .snap_o            (snap),
    .resp_cpl_valid_o  (resp_cpl_valid),
    .resp_cpl_ready_i  (resp_cpl_ready),
    .resp_cpl_o        (resp_cpl),
    .err_valid_o       (err_valid[ErrSrcDeliver]),
    .err_ready_i       (err_ready[ErrSrcDeliver]),
    .err_o             (err[ErrSrcDeliver]),
    .m_axi_awid_o      (m_axi_host_awid_o),
    .m_axi_awaddr_o    (m_axi_host_awaddr_o),
    .m_axi_awlen_o     (m_axi_host_awlen_o),
    .m_axi_awsize_o    (m_axi_host_awsize_o),
    .m_axi_awburst_o   (m_axi_host_awburst_o),
    .m_axi_awcache_o   (m_axi_host_awcache_o),
    .m_axi_awprot_o    (m_axi_host_awprot_o),
    .m_axi_awvalid_o   (m_axi_host_awvalid_o),
    .m_axi_awready_i   (m_axi_host_awready_i),
    .m_axi_wdata_o     (m_axi_host_wdata_o),
    .m_axi_wstrb_o     (m_axi_host_wstrb_o),
    .m_axi_wlast_o     (m_axi_host_wlast_o),
    .m_axi_wvalid_o    (m_axi_host_wvalid_o),
    .m_axi_wready_i    (m_axi_host_wready_i),
    .m_axi_bid_i       (m_axi_host_bid_i),
    .m_axi_bresp_i     (m_axi_host_bresp_i),
    .m_axi_bvalid_i    (m_axi_host_bvalid_i),
    .m_axi_bready_o    (m_axi_host_bready_o)
  );

  lug_feedback u_feedback (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .now_i             (now),
    .glb_i             (glb),
    .cfg_req_valid_i   (cfg_req_valid[UnitFeedback]),
    .cfg_req_ready_o   (cfg_req_ready[UnitFeedback]),
    .cfg_req_i         (cfg_req),
    .cfg_rsp_valid_o   (cfg_rsp_valid[UnitFeedback]),
    .cfg_rsp_o         (cfg_rsp[UnitFeedback]),
    .qp_evt_valid_i    (qp_evt_valid[UnitFeedback]),
    .qp_evt_ready_o    (qp_evt_ready[UnitFeedback]),
    .qp_evt_i          (qp_evt),
    .plane_up_i        (plane_up),
    .egress_high_i     (egress_high),
    .hdr_valid_i       (fb_hdr_valid),
    .hdr_ready_o       (fb_hdr_ready),
    .hdr_i             (fb_hdr),
    .arrival_valid_i   (arrival_valid),
    .arrival_ready_o   (arrival_ready),
    .arrival_i         (arrival),
    .snap_req_valid_o  (snap_req_valid),
    .snap_req_ready_i  (snap_req_ready),
    .snap_req_qp_o     (snap_req_qp),
    .snap_req_probe_o  (snap_req_probe),
    .snap_valid_i      (snap_valid),
    .snap_i            (snap),
    .ctrl_valid_o      (fb_ctrl_valid),
    .ctrl_ready_i      (fb_ctrl_ready),
    .ctrl_o            (fb_ctrl)
  );

  // no port moves data while the block is in reset
  `LUG_ASSERT_CLK(rx_ready_in_reset, !rst_n |-> rx_plane_tready_o == '0, clk_i, 1'b1)
  `LUG_ASSERT_CLK(tx_valid_in_reset, !rst_n |-> tx_plane_tvalid_o == '0, clk_i, 1'b1)
  `LUG_ASSERT_CLK(axil_ready_in_reset,
                  !rst_n |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o),
                  clk_i, 1'b1)
  `LUG_ASSERT_CLK(host_valid_in_reset,
                  !rst_n |-> !(m_axi_host_arvalid_o || m_axi_host_awvalid_o || m_axi_host_wvalid_o),
                  clk_i, 1'b1)
  `LUG_ASSERT_CLK(desc_valid_in_reset,
                  !rst_n |-> !(m_axi_desc_arvalid_o || m_axi_desc_awvalid_o || m_axi_desc_wvalid_o),
                  clk_i, 1'b1)

endmodule
