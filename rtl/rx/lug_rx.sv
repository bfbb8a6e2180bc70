`include "lug_assert.svh"

module lug_rx
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic        [      TsW-1:0] now_i,
    input glb_cfg_t                    glb_i,
    // planes are told apart by index only
    /* verilator lint_off UNUSEDSIGNAL */
    input plane_addr_t [NumPlanes-1:0] local_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    // the unit field was decoded upstream
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_req_t cfg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic [NumPlanes-1:0][    PlaneW-1:0] rx_tdata_i,
    input  logic [NumPlanes-1:0][PlaneKeepW-1:0] rx_tkeep_i,
    input  logic [NumPlanes-1:0]                 rx_tlast_i,
    input  logic [NumPlanes-1:0]                 rx_tuser_i,
    input  logic [NumPlanes-1:0]                 rx_tvalid_i,
    output logic [NumPlanes-1:0]                 rx_tready_o,

    output logic    dl_hdr_valid_o,
    input  logic    dl_hdr_ready_i,
    output rx_hdr_t dl_hdr_o,
    output logic    trk_hdr_valid_o,
    input  logic    trk_hdr_ready_i,
    output rx_hdr_t trk_hdr_o,
    output logic    fb_hdr_valid_o,
    input  logic    fb_hdr_ready_i,
    output rx_hdr_t fb_hdr_o,
    output logic    path_hdr_valid_o,
    input  logic    path_hdr_ready_i,
    output rx_hdr_t path_hdr_o,

    input  logic                  rxb_rd_valid_i,
    input  logic [ PlaneIdxW-1:0] rxb_rd_plane_i,
    input  logic [RxBufLineW-1:0] rxb_rd_line_i,
    output logic [       DpW-1:0] rxb_rd_data_o,

    input logic [NumPlanes-1:0]                   rxb_free_valid_i,
    input logic [NumPlanes-1:0][RxLineCountW-1:0] rxb_free_lines_i
);

  // planes are never back-pressured out of reset
  logic tready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= 1'b1;
    end
  end

  assign rx_tready_o = {NumPlanes{tready_q}};

  // per-plane parser and buffer
  logic [NumPlanes-1:0] parse_valid;
  logic [NumPlanes-1:0] parse_ready;
  rx_entry_t [NumPlanes-1:0] parse_out;
  rx_plane_evt_t [NumPlanes-1:0] parse_evt;
  logic [NumPlanes-1:0] fate_valid;
  logic [NumPlanes-1:0][LedgerW-1:0] fate_slot;
  logic [NumPlanes-1:0] fate_dl;
  logic [NumPlanes-1:0][DpW-1:0] buf_rdata;
  logic [NumPlanes-1:0][RxLineCountW-1:0] lines_used;

  for (genvar p = 0; p < NumPlanes; p++) begin : g_plane
    logic alloc;
    logic [RxLineCountW-1:0] alloc_lines;
    logic alloc_ok;
    logic [RxBufLineW-1:0] alloc_line;
    logic [LedgerW-1:0] alloc_slot;
    logic wr_valid;
    logic [RxBufLineW-1:0] wr_line;
    logic [PlaneW-1:0] wr_data;
    logic rel_a_valid;
    logic [LedgerW-1:0] rel_a_slot;
    logic rel_b_valid;
    logic [LedgerW-1:0] rel_b_slot;

    lug_rx_parse #(
        .Plane(p)
    ) u_parse (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .now_i        (now_i),
        .glb_i        (glb_i),
        .tdata_i      (rx_tdata_i[p]),
        .tkeep_i      (rx_tkeep_i[p]),
        .tlast_i      (rx_tlast_i[p]),
        .tuser_i      (rx_tuser_i[p]),
        .tvalid_i     (rx_tvalid_i[p] && tready_q),
        .alloc_o      (alloc),
        .alloc_lines_o(alloc_lines),
        .alloc_ok_i   (alloc_ok),
        .alloc_line_i (alloc_line),
        .alloc_slot_i (alloc_slot),
        .wr_valid_o   (wr_valid),
        .wr_line_o    (wr_line),
        .wr_data_o    (wr_data),
        .rel_a_valid_o(rel_a_valid),
        .rel_a_slot_o (rel_a_slot),
        .rel_b_valid_o(rel_b_valid),
        .rel_b_slot_o (rel_b_slot),
        .out_valid_o  (parse_valid[p]),
        .out_ready_i  (parse_ready[p]),
        .out_o        (parse_out[p]),
        .evt_o        (parse_evt[p])
    );

    lug_rx_buf u_buf (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_i      (alloc),
        .alloc_lines_i(alloc_lines),
        .alloc_ok_o   (alloc_ok),
        .alloc_line_o (alloc_line),
        .alloc_slot_o (alloc_slot),
        .wr_valid_i   (wr_valid),
        .wr_line_i    (wr_line),
        .wr_data_i    (wr_data),
        .rel_a_valid_i(rel_a_valid),
        .rel_a_slot_i (rel_a_slot),
        .rel_b_valid_i(rel_b_valid),
        .rel_b_slot_i (rel_b_slot),
        .fate_valid_i (fate_valid[p]),
        .fate_slot_i  (fate_slot[p]),
        .fate_dl_i    (fate_dl[p]),
        .free_valid_i (rxb_free_valid_i[p]),
        .free_lines_i (rxb_free_lines_i[p]),
        .rd_valid_i   (rxb_rd_valid_i && rxb_rd_plane_i == PlaneIdxW'(p)),
        .rd_line_i    (rxb_rd_line_i),
        .rd_data_o    (buf_rdata[p]),
        .used_o       (lines_used[p])
    );
  end

  // read data, registered after the plane select
  logic [PlaneSelW-1:0] rd_plane_q;
  logic [DpW-1:0] rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_plane_q <= '0;
    end else if (rxb_rd_valid_i) begin
      rd_plane_q <= PlaneSelW'(rxb_rd_plane_i);
    end
  end

  always_ff @(posedge clk_i) begin
    rd_data_q <= buf_rdata[rd_plane_q];
  end

  assign rxb_rd_data_o = rd_data_q;

  // merge, lookup and dispatch
  logic [NumPlanes-1:0] dispatched;
  logic [NumPlanes-1:0] drop_qp;
  logic [NumPlanes-1:0] drop_full;

  lug_rx_merge u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .glb_i         (glb_i),
      .qp_evt_valid_i(qp_evt_valid_i),
      .qp_evt_ready_o(qp_evt_ready_o),
      .qp_evt_i      (qp_evt_i),
      .in_valid_i    (parse_valid),
      .in_ready_o    (parse_ready),
      .in_i          (parse_out),
      .dl_valid_o    (dl_hdr_valid_o),
      .dl_ready_i    (dl_hdr_ready_i),
      .dl_o          (dl_hdr_o),
      .trk_valid_o   (trk_hdr_valid_o),
      .trk_ready_i   (trk_hdr_ready_i),
      .trk_o         (trk_hdr_o),
      .fb_valid_o    (fb_hdr_valid_o),
      .fb_ready_i    (fb_hdr_ready_i),
      .fb_o          (fb_hdr_o),
      .path_valid_o  (path_hdr_valid_o),
      .path_ready_i  (path_hdr_ready_i),
      .path_o        (path_hdr_o),
      .fate_valid_o  (fate_valid),
      .fate_slot_o   (fate_slot),
      .fate_dl_o     (fate_dl),
      .dispatched_o  (dispatched),
      .drop_qp_o     (drop_qp),
      .drop_full_o   (drop_full)
  );

  // statistics, saturating
  logic [NumPlanes-1:0][RxNumCounters-1:0][31:0] count_q;
  logic cfg_load;
  logic [PlaneSelW-1:0] cfg_plane;

  function automatic logic [31:0] sat_add(input logic [31:0] value, input logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPlanes; p++) begin
        logic [RxNumCounters-1:0] inc;
        inc = parse_evt[p].inc;
        inc[StatDispatched] = dispatched[p];
        inc[StatDropQp] = drop_qp[p];
        inc[StatDropFull] = drop_full[p];
        for (int unsigned c = 0; c < RxNumCounters; c++) begin
          if (cfg_load && cfg_plane == PlaneSelW'(p)) begin
            count_q[p][c] <= cfg_req_i.wdata[32*c+:32];
          end else if (c == 32'(StatBytes)) begin
            count_q[p][c] <= sat_add(count_q[p][c], inc[StatFrames] ? 32'(parse_evt[p].bytes) : '0);
          end else begin
            count_q[p][c] <= sat_add(count_q[p][c], 32'(inc[c]));
          end
        end
      end
    end
  end

  // configuration bus: statistics rows per plane; no QP context fields here
  logic cfg_take;
  logic rsp_valid_q;
  cfg_rsp_t rsp_q;
  logic stats_row;
  logic qpc_row;
  logic [CfgRowW-1:0] stats_data;

  assign cfg_req_ready_o = !rsp_valid_q && tready_q;
  assign cfg_take = cfg_req_valid_i && cfg_req_ready_o;
  assign cfg_plane = PlaneSelW'(cfg_req_i.index);
  assign stats_row = cfg_req_i.table_id == TblStats && 32'(cfg_req_i.index) < NumPlanes;
  assign qpc_row = cfg_req_i.table_id == TblQpc && 32'(cfg_req_i.index) < NumQp;
  assign cfg_load = cfg_take && stats_row && cfg_req_i.write;

  always_comb begin
    stats_data = '0;
    for (int unsigned c = 0; c < RxNumCounters; c++) begin
      stats_data[32*c+:32] = count_q[cfg_plane][c];
    end
    stats_data[32*StatLinesUsed+:32] = 32'(lines_used[cfg_plane]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= cfg_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_take) begin
      rsp_q.err   <= !(stats_row || qpc_row);
      rsp_q.rdata <= (stats_row && !cfg_req_i.write) ? stats_data : '0;
    end
  end

  assign cfg_rsp_valid_o = rsp_valid_q;
  assign cfg_rsp_o = rsp_q;

  `LUG_ASSERT_KNOWN(cfg_known, {cfg_req_valid_i, rxb_rd_valid_i, rxb_free_valid_i})
  `LUG_ASSERT(reads_in_range, !rxb_rd_valid_i || 32'(rxb_rd_plane_i) < NumPlanes)

endmodule
