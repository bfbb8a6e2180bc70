`include "lug_assert.svh"

module lug_ctrl
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // control slave
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    // protection attributes are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [          2:0] s_axil_awprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [          2:0] s_axil_arprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    input  logic [NumPlanes-1:0] plane_up_i,
    output logic                 irq_o,

    output logic        [      TsW-1:0] now_o,
    output glb_cfg_t                    glb_o,
    output plane_addr_t [NumPlanes-1:0] local_addr_o,

    // configuration bus
    output logic     [NumUnits-1:0] cfg_req_valid_o,
    input  logic     [NumUnits-1:0] cfg_req_ready_i,
    output cfg_req_t                cfg_req_o,
    input  logic     [NumUnits-1:0] cfg_rsp_valid_i,
    input  cfg_rsp_t [NumUnits-1:0] cfg_rsp_i,

    // qp state events
    output logic [NumUnits-1:0]          qp_evt_valid_o,
    input  logic          [NumUnits-1:0] qp_evt_ready_i,
    output qp_state_evt_t                qp_evt_o,

    // error requests and controller events
    input  logic     [NumErrSrcs-1:0] err_valid_i,
    output logic     [NumErrSrcs-1:0] err_ready_o,
    input  err_req_t [NumErrSrcs-1:0] err_i,
    input  logic     [NumEvtSrcs-1:0] evt_valid_i,
    output logic     [NumEvtSrcs-1:0] evt_ready_o,
    input  evt_t     [NumEvtSrcs-1:0] evt_i,

    // doorbells
    output logic   sq_db_valid_o,
    input  logic   sq_db_ready_i,
    output sq_db_t sq_db_o,
    output logic   cq_db_valid_o,
    input  logic   cq_db_ready_i,
    output cq_db_t cq_db_o
);

  logic wr_valid;
  logic [AxilAddrW-1:0] wr_addr;
  logic [AxilDataW-1:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_done;
  logic [1:0] wr_resp;
  logic rd_valid;
  logic [AxilAddrW-1:0] rd_addr;
  logic rd_done;
  logic [AxilDataW-1:0] rd_data;
  logic [1:0] rd_resp;
  logic stage_we;
  logic [$clog2(TblWords)-1:0] stage_word;
  logic index_we;
  logic tbl_start;
  logic tbl_busy;
  logic tbl_error;
  logic [AxilDataW-1:0] tbl_cmd;
  logic [TblWords-1:0][AxilDataW-1:0] tbl_stage;
  logic [CfgIndexW-1:0] tbl_index;
  logic qp_cmd_valid;
  qp_cmd_t qp_cmd;
  logic qp_cmd_done;
  logic qp_cmd_refused;
  logic state_rd_req;
  logic [QpW-1:0] state_rd_qp;
  logic state_rd_gnt;
  logic state_rd_valid;
  qp_state_e state_rd;
  logic chk_req;
  logic [QpW-1:0] chk_qp;
  logic chk_gnt;
  logic chk_valid;
  qp_state_e chk_state;
  logic own_evt_valid;
  logic own_evt_ready;
  evt_t own_evt;
  logic evt_pop;
  logic evt_head_valid;
  evt_t evt_head;
  logic [EvtCountW-1:0] evt_count;
  logic evt_overflow_clear;
  logic evt_overflow;
  logic irq_enable;
  logic [NumCtrlStats-1:0] stat_inc;
  logic psn_we;
  logic [QpW-1:0] psn_wqp;
  qp_psn_t psn_wdata;
  logic psn_rd_req;
  logic [QpW-1:0] psn_rd_qp;
  logic psn_rd_gnt;
  logic psn_rd_valid;
  qp_psn_t psn_rd;

  lug_ctrl_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_done_i       (wr_done),
      .wr_resp_i       (wr_resp),
      .rd_valid_o      (rd_valid),
      .rd_addr_o       (rd_addr),
      .rd_done_i       (rd_done),
      .rd_data_i       (rd_data),
      .rd_resp_i       (rd_resp)
  );

  lug_ctrl_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .wr_valid_i          (wr_valid),
      .wr_addr_i           (wr_addr),
      .wr_data_i           (wr_data),
      .wr_strb_i           (wr_strb),
      .wr_done_o           (wr_done),
      .wr_resp_o           (wr_resp),
      .rd_valid_i          (rd_valid),
      .rd_addr_i           (rd_addr),
      .rd_done_o           (rd_done),
      .rd_data_o           (rd_data),
      .rd_resp_o           (rd_resp),
      .plane_up_i          (plane_up_i),
      .now_o               (now_o),
      .glb_o               (glb_o),
      .local_addr_o        (local_addr_o),
      .stage_we_o          (stage_we),
      .stage_word_o        (stage_word),
      .index_we_o          (index_we),
      .tbl_start_o         (tbl_start),
      .tbl_busy_i          (tbl_busy),
      .tbl_error_i         (tbl_error),
      .tbl_cmd_i           (tbl_cmd),
      .tbl_stage_i         (tbl_stage),
      .tbl_index_i         (tbl_index),
      .qp_cmd_valid_o      (qp_cmd_valid),
      .qp_cmd_o            (qp_cmd),
      .qp_cmd_done_i       (qp_cmd_done),
      .qp_cmd_refused_i    (qp_cmd_refused),
      .state_rd_req_o      (state_rd_req),
      .state_rd_qp_o       (state_rd_qp),
      .state_rd_gnt_i      (state_rd_gnt),
      .state_rd_valid_i    (state_rd_valid),
      .state_rd_i          (state_rd),
      .evt_pop_o           (evt_pop),
      .evt_head_valid_i    (evt_head_valid),
      .evt_head_i          (evt_head),
      .evt_count_i         (evt_count),
      .evt_overflow_clear_o(evt_overflow_clear),
      .evt_overflow_i      (evt_overflow),
      .irq_enable_o        (irq_enable),
      .sq_db_valid_o       (sq_db_valid_o),
      .sq_db_ready_i       (sq_db_ready_i),
      .sq_db_o             (sq_db_o),
      .cq_db_valid_o       (cq_db_valid_o),
      .cq_db_ready_i       (cq_db_ready_i),
      .cq_db_o             (cq_db_o),
      .write_error_o       (stat_inc[StatWriteErrors]),
      .read_error_o        (stat_inc[StatReadErrors])
  );

  lug_ctrl_tbl u_tbl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_we_i     (stage_we),
      .stage_word_i   (stage_word),
      .wdata_i        (wr_data),
      .strb_i         (wr_strb),
      .index_we_i     (index_we),
      .start_i        (tbl_start),
      .cmd_i          (wr_data),
      .busy_o         (tbl_busy),
      .error_o        (tbl_error),
      .cmd_o          (tbl_cmd),
      .stage_o        (tbl_stage),
      .index_o        (tbl_index),
      .stat_inc_i     (stat_inc),
      .psn_we_o       (psn_we),
      .psn_wqp_o      (psn_wqp),
      .psn_wdata_o    (psn_wdata),
      .psn_rd_req_o   (psn_rd_req),
      .psn_rd_qp_o    (psn_rd_qp),
      .psn_rd_gnt_i   (psn_rd_gnt),
      .psn_rd_valid_i (psn_rd_valid),
      .psn_rd_i       (psn_rd),
      .chk_req_o      (chk_req),
      .chk_qp_o       (chk_qp),
      .chk_gnt_i      (chk_gnt),
      .chk_valid_i    (chk_valid),
      .chk_state_i    (chk_state),
      .cfg_req_valid_o(cfg_req_valid_o),
      .cfg_req_ready_i(cfg_req_ready_i),
      .cfg_req_o      (cfg_req_o),
      .cfg_rsp_valid_i(cfg_rsp_valid_i),
      .cfg_rsp_i      (cfg_rsp_i)
  );

  lug_ctrl_qp u_qp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .err_valid_i     (err_valid_i),
      .err_ready_o     (err_ready_o),
      .err_i           (err_i),
      .cmd_valid_i     (qp_cmd_valid),
      .cmd_i           (qp_cmd),
      .cmd_done_o      (qp_cmd_done),
      .cmd_refused_o   (qp_cmd_refused),
      .state_rd_req_i  (state_rd_req),
      .state_rd_qp_i   (state_rd_qp),
      .state_rd_gnt_o  (state_rd_gnt),
      .state_rd_valid_o(state_rd_valid),
      .state_rd_o      (state_rd),
      .chk_req_i       (chk_req),
      .chk_qp_i        (chk_qp),
      .chk_gnt_o       (chk_gnt),
      .chk_valid_o     (chk_valid),
      .chk_state_o     (chk_state),
      .psn_we_i        (psn_we),
      .psn_wqp_i       (psn_wqp),
      .psn_wdata_i     (psn_wdata),
      .psn_rd_req_i    (psn_rd_req),
      .psn_rd_qp_i     (psn_rd_qp),
      .psn_rd_gnt_o    (psn_rd_gnt),
      .psn_rd_valid_o  (psn_rd_valid),
      .psn_rd_o        (psn_rd),
      .qp_evt_valid_o  (qp_evt_valid_o),
      .qp_evt_ready_i  (qp_evt_ready_i),
      .qp_evt_o        (qp_evt_o),
      .own_evt_valid_o (own_evt_valid),
      .own_evt_ready_i (own_evt_ready),
      .own_evt_o       (own_evt),
      .err_dropped_o   (stat_inc[StatErrDropped])
  );

  lug_ctrl_evtq u_evtq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .own_valid_i     (own_evt_valid),
      .own_ready_o     (own_evt_ready),
      .own_i           (own_evt),
      .evt_valid_i     (evt_valid_i),
      .evt_ready_o     (evt_ready_o),
      .evt_i           (evt_i),
      .pop_i           (evt_pop),
      .head_valid_o    (evt_head_valid),
      .head_o          (evt_head),
      .count_o         (evt_count),
      .overflow_clear_i(evt_overflow_clear),
      .overflow_o      (evt_overflow),
      .dropped_o       (stat_inc[StatEvtDropped]),
      .irq_enable_i    (irq_enable),
      .irq_o           (irq_o)
  );

  // every ready and valid output is low in reset
  `LUG_ASSERT_CLK(
      quiet_in_reset,
      !rst_ni |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o || s_axil_bvalid_o || s_axil_rvalid_o || cfg_req_valid_o != '0 || qp_evt_valid_o != '0 || err_ready_o != '0 || evt_ready_o != '0 || sq_db_valid_o || cq_db_valid_o || irq_o),
      clk_i, 1'b1)
  `LUG_ASSERT_HANDSHAKE(sq_db_hold, sq_db_valid_o, sq_db_ready_i, sq_db_o)
  `LUG_ASSERT_HANDSHAKE(cq_db_hold, cq_db_valid_o, cq_db_ready_i, cq_db_o)
  `LUG_ASSERT_KNOWN(outputs_known, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o,
                                    s_axil_bvalid_o, s_axil_rvalid_o, cfg_req_valid_o,
                                    qp_evt_valid_o, err_ready_o, evt_ready_o, sq_db_valid_o,
                                    cq_db_valid_o, irq_o})

endmodule
