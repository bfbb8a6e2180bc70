`include "lug_assert.svh"

module lug_fetch
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the fetch unit keeps no timestamps and no global settings
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [TsW-1:0] now_i,
    input glb_cfg_t           glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    // no table takes write data here, and the unit field only steers the valid
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_req_t cfg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    // no per-QP state, so every event is taken at once
    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_state_evt_t qp_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    output logic    fr_cmd_valid_o,
    input  logic    fr_cmd_ready_i,
    output tx_cmd_t fr_cmd_o,

    input  logic                            buf_rd_valid_i,
    input  logic [    LineW-1:0]            buf_rd_line_i,
    input  logic                            buf_rd_free_i,
    output logic [      DpW-1:0]            buf_rd_data_o,
    output logic [PbufBanks-1:0]            buf_fill_valid_o,
    output logic [PbufBanks-1:0][LineW-1:0] buf_fill_line_o,

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_req_t err_o,

    output logic [ HostIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [ HostIdW-1:0] m_axi_rid_i,
    input  logic [     DpW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  // read issue
  logic alloc_valid;
  tag_alloc_t alloc;
  logic release_valid;
  logic [TagW-1:0] release_tag;
  logic command_done;
  logic burst_done;

  lug_fetch_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .fr_cmd_valid_o (fr_cmd_valid_o),
      .fr_cmd_ready_i (fr_cmd_ready_i),
      .fr_cmd_o       (fr_cmd_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .alloc_valid_o  (alloc_valid),
      .alloc_o        (alloc),
      .release_valid_i(release_valid),
      .release_tag_i  (release_tag),
      .command_done_o (command_done),
      .burst_done_o   (burst_done)
  );

  // read data
  logic wr_valid;
  logic wr_ready;
  logic [LineW-1:0] wr_line;
  logic [DpW-1:0] wr_data;
  logic beat_done;
  logic error_done;

  lug_fetch_rdata u_rdata (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid),
      .alloc_i        (alloc),
      .release_valid_o(release_valid),
      .release_tag_o  (release_tag),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready),
      .wr_line_o      (wr_line),
      .wr_data_o      (wr_data),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_o          (err_o),
      .beat_done_o    (beat_done),
      .error_done_o   (error_done)
  );

  // payload buffer
  lug_fetch_pbuf u_pbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (wr_valid),
      .wr_ready_o  (wr_ready),
      .wr_line_i   (wr_line),
      .wr_data_i   (wr_data),
      .rd_valid_i  (buf_rd_valid_i),
      .rd_line_i   (buf_rd_line_i),
      .rd_free_i   (buf_rd_free_i),
      .rd_data_o   (buf_rd_data_o),
      .fill_valid_o(buf_fill_valid_o),
      .fill_line_o (buf_fill_line_o)
  );

  // statistics, counted a cycle after the events
  fetch_stats_t stats_q;
  logic [3:0] counted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
      stats_q   <= '0;
    end else begin
      counted_q           <= {error_done, beat_done, burst_done, command_done};
      stats_q.commands    <= stats_q.commands + 64'(counted_q[0]);
      stats_q.bursts      <= stats_q.bursts + 64'(counted_q[1]);
      stats_q.beats       <= stats_q.beats + 64'(counted_q[2]);
      stats_q.read_errors <= stats_q.read_errors + 64'(counted_q[3]);
    end
  end

  // configuration bus: one request at a time, answered the next cycle
  logic busy_q;
  logic rsp_valid_q;
  cfg_rsp_t rsp_q;
  cfg_rsp_t rsp_d;
  logic accept;

  assign accept = cfg_req_valid_i && cfg_req_ready_o;

  always_comb begin
    rsp_d = '0;
    if (cfg_req_i.table_id == TblQpc) begin
      rsp_d.err = 32'(cfg_req_i.index) >= NumQp;
    end else if (cfg_req_i.table_id == TblStats && cfg_req_i.index == '0) begin
      rsp_d.rdata = CfgRowW'(stats_q);
    end else begin
      rsp_d.err = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b1;
      rsp_valid_q    <= 1'b0;
      qp_evt_ready_o <= 1'b0;
    end else begin
      busy_q         <= accept;
      rsp_valid_q    <= accept;
      qp_evt_ready_o <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rsp_q <= rsp_d;
    end
  end

  assign cfg_req_ready_o = !busy_q;
  assign cfg_rsp_valid_o = rsp_valid_q;
  assign cfg_rsp_o = rsp_q;

  `LUG_ASSERT_KNOWN(cfg_valid_known, cfg_req_valid_i)
  `LUG_ASSERT_KNOWN(qp_evt_valid_known, qp_evt_valid_i)
  `LUG_ASSERT(rsp_after_accept, cfg_rsp_valid_o == $past(accept))
  `LUG_ASSERT(
      cmd_lines_match,
      !(cmd_valid_i && cmd_ready_o && (cmd_i.kind == CmdData || cmd_i.kind == CmdRtx)) || 32'(cmd_i.lines) == (cmd_i.len == '0 ? 0 : (32'(cmd_i.local_addr[DpByteW-1:0]) + 32'(cmd_i.len) + DpBytes - 1) >> DpByteW))

endmodule
