`include "lug_assert.svh"

module lug_framer
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_framer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [      TsW-1:0] now_i,
    input glb_cfg_t                    glb_i,
    input plane_addr_t [NumPlanes-1:0] local_addr_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    // the unit field only steers the valid, and rows are narrower than wdata
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_req_t cfg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    // the header context comes from TblQpc writes, so events change nothing
    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  qp_state_evt_t qp_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NumPlanes-1:0] plane_up_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    input  logic      ctrl_valid_i,
    output logic      ctrl_ready_o,
    input  ctrl_req_t ctrl_i,

    output logic                               buf_rd_valid_o,
    output logic [       LineW-1:0]            buf_rd_line_o,
    output logic                               buf_rd_free_o,
    input  logic [         DpW-1:0]            buf_rd_data_i,
    input  logic [BufFillPorts-1:0]            buf_fill_valid_i,
    input  logic [BufFillPorts-1:0][LineW-1:0] buf_fill_line_i,

    output logic      [          1:0] line_ret_o,
    output logic                      pin_release_o,
    output logic                      tag_valid_o,
    output line_tag_t                 tag_o,
    output logic      [NumPlanes-1:0] egress_high_o,

    output logic [NumPlanes-1:0][    PlaneW-1:0] tx_tdata_o,
    output logic [NumPlanes-1:0][PlaneKeepW-1:0] tx_tkeep_o,
    output logic [NumPlanes-1:0]                 tx_tlast_o,
    output logic [NumPlanes-1:0]                 tx_tvalid_o,
    input  logic [NumPlanes-1:0]                 tx_tready_i
);

  // configuration requests waiting for a lookup slot
  logic cfg_access_valid;
  logic cfg_taken;
  cfg_access_t cfg_access;
  logic cfg_done;
  hdr_ctx_t cfg_ctx;
  peer_addr_t cfg_peer;

  // lookup outputs and credit returns
  logic rd_desc_pop;
  logic beat_desc_pop;
  logic [NumPlanes-1:0] ctrl_pop;
  logic rd_valid;
  tx_cmd_t rd_cmd;
  logic data_valid;
  tx_cmd_t data_cmd;
  hdr_ctx_t data_ctx;
  peer_addr_t data_peer;
  logic lk_ctrl_valid;
  ctrl_req_t lk_ctrl;
  hdr_ctx_t lk_ctrl_ctx;
  peer_addr_t lk_ctrl_peer;

  lug_framer_lookup u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .ctrl_valid_i   (ctrl_valid_i),
      .ctrl_ready_o   (ctrl_ready_o),
      .ctrl_i         (ctrl_i),
      .cfg_valid_i    (cfg_access_valid),
      .cfg_taken_o    (cfg_taken),
      .cfg_i          (cfg_access),
      .cfg_done_o     (cfg_done),
      .cfg_ctx_o      (cfg_ctx),
      .cfg_peer_o     (cfg_peer),
      .rd_desc_pop_i  (rd_desc_pop),
      .beat_desc_pop_i(beat_desc_pop),
      .ctrl_pop_i     (ctrl_pop),
      .rd_valid_o     (rd_valid),
      .rd_cmd_o       (rd_cmd),
      .data_valid_o   (data_valid),
      .data_cmd_o     (data_cmd),
      .data_ctx_o     (data_ctx),
      .data_peer_o    (data_peer),
      .ctrl_valid_o   (lk_ctrl_valid),
      .ctrl_o         (lk_ctrl),
      .ctrl_ctx_o     (lk_ctrl_ctx),
      .ctrl_peer_o    (lk_ctrl_peer)
  );

  // data header stack and descriptors
  logic rd_desc_valid;
  rd_desc_t rd_desc;
  logic beat_desc_valid;
  beat_desc_t beat_desc;

  lug_framer_hdr u_hdr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now_i),
      .glb_i            (glb_i),
      .local_addr_i     (local_addr_i),
      .rd_valid_i       (rd_valid),
      .rd_cmd_i         (rd_cmd),
      .data_valid_i     (data_valid),
      .data_cmd_i       (data_cmd),
      .data_ctx_i       (data_ctx),
      .data_peer_i      (data_peer),
      .rd_desc_valid_o  (rd_desc_valid),
      .rd_desc_pop_i    (rd_desc_pop),
      .rd_desc_o        (rd_desc),
      .beat_desc_valid_o(beat_desc_valid),
      .beat_desc_pop_i  (beat_desc_pop),
      .beat_desc_o      (beat_desc)
  );

  // payload reads
  logic [LineCountW-1:0] line_count;
  logic [1:0][DpW-1:0] line_head;
  logic [1:0] line_pop;
  logic read_waiting;
  logic read_issuing;
  logic read_in_flight;
  logic read_skipping;

  lug_framer_read u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_desc_valid_i (rd_desc_valid),
      .rd_desc_pop_o   (rd_desc_pop),
      .rd_desc_i       (rd_desc),
      .buf_rd_valid_o  (buf_rd_valid_o),
      .buf_rd_line_o   (buf_rd_line_o),
      .buf_rd_free_o   (buf_rd_free_o),
      .buf_rd_data_i   (buf_rd_data_i),
      .buf_fill_valid_i(buf_fill_valid_i),
      .buf_fill_line_i (buf_fill_line_i),
      .line_ret_o      (line_ret_o),
      .pin_release_o   (pin_release_o),
      .tag_valid_o     (tag_valid_o),
      .tag_o           (tag_o),
      .line_count_o    (line_count),
      .line_head_o     (line_head),
      .line_pop_i      (line_pop),
      .waiting_o       (read_waiting),
      .issuing_o       (read_issuing),
      .in_flight_o     (read_in_flight),
      .skipping_o      (read_skipping)
  );

  // datapath beats
  logic [NumPlanes-1:0] egress_line_pop;
  logic beat_valid;
  logic [PlaneIdxW-1:0] beat_plane;
  egress_line_t beat_line;
  logic beat_emit;
  logic frame_ready;
  logic lines_short;

  lug_framer_beat u_beat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_valid_i (beat_desc_valid),
      .desc_pop_o   (beat_desc_pop),
      .desc_i       (beat_desc),
      .line_count_i (line_count),
      .line_head_i  (line_head),
      .line_pop_o   (line_pop),
      .egress_pop_i (egress_line_pop),
      .out_valid_o  (beat_valid),
      .out_plane_o  (beat_plane),
      .out_line_o   (beat_line),
      .emit_o       (beat_emit),
      .frame_ready_o(frame_ready),
      .lines_short_o(lines_short)
  );

  // control frames
  logic ctrl_frame_valid;
  logic [PlaneIdxW-1:0] ctrl_frame_plane;
  ctrl_frame_t ctrl_frame;
  logic ctrl_icrc_valid;
  logic [PlaneIdxW-1:0] ctrl_icrc_plane;
  logic [31:0] ctrl_icrc;

  lug_framer_ctrl u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .glb_i        (glb_i),
      .local_addr_i (local_addr_i),
      .req_valid_i  (lk_ctrl_valid),
      .req_i        (lk_ctrl),
      .ctx_i        (lk_ctrl_ctx),
      .peer_i       (lk_ctrl_peer),
      .frame_valid_o(ctrl_frame_valid),
      .frame_plane_o(ctrl_frame_plane),
      .frame_o      (ctrl_frame),
      .icrc_valid_o (ctrl_icrc_valid),
      .icrc_plane_o (ctrl_icrc_plane),
      .icrc_o       (ctrl_icrc)
  );

  // plane egress
  plane_stats_t [NumPlanes-1:0] stats;

  for (genvar p = 0; p < NumPlanes; p++) begin : g_plane
    lug_framer_egress u_egress (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .plane_up_i  (plane_up_i[p]),
        .line_valid_i(beat_valid && beat_plane == PlaneIdxW'(p)),
        .line_i      (beat_line),
        .ctrl_valid_i(ctrl_frame_valid && ctrl_frame_plane == PlaneIdxW'(p)),
        .ctrl_i      (ctrl_frame),
        .icrc_valid_i(ctrl_icrc_valid && ctrl_icrc_plane == PlaneIdxW'(p)),
        .icrc_i      (ctrl_icrc),
        .tx_tdata_o  (tx_tdata_o[p]),
        .tx_tkeep_o  (tx_tkeep_o[p]),
        .tx_tlast_o  (tx_tlast_o[p]),
        .tx_tvalid_o (tx_tvalid_o[p]),
        .tx_tready_i (tx_tready_i[p]),
        .line_pop_o  (egress_line_pop[p]),
        .ctrl_pop_o  (ctrl_pop[p]),
        .stats_o     (stats[p])
    );
  end

  // plane backlog for the path choice
  lug_framer_backlog u_backlog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_take_i   (cmd_valid_i && cmd_ready_o),
      .cmd_kind_i   (cmd_i.kind),
      .cmd_no_path_i(cmd_i.no_path),
      .cmd_imm_i    (cmd_i.imm),
      .cmd_len_i    (cmd_i.len),
      .cmd_plane_i  (cmd_i.plane),
      .egress_pop_i (egress_line_pop),
      .plane_up_i   (plane_up_i),
      .high_mark_i  (glb_i.egress_high_mark),
      .high_o       (egress_high_o)
  );

  // configuration bus: one request at a time
  framer_cfg_state_e cfg_state_q;
  cfg_rsp_t rsp_q;
  // the framer keeps dest_qpn, peer and ack_req_all of the QP context
  /* verilator lint_off UNUSEDSIGNAL */
  qpc_t req_qpc;
  /* verilator lint_on UNUSEDSIGNAL */
  qpc_t rsp_qpc;
  logic accept;
  logic is_qpc;
  logic is_peer;
  logic is_stats;

  assign req_qpc = cfg_req_i.wdata[$bits(qpc_t)-1:0];
  assign is_qpc = cfg_req_i.table_id == TblQpc && 32'(cfg_req_i.index) < NumQp;
  assign is_peer = cfg_req_i.table_id == TblPeerAddr && 32'(cfg_req_i.index) < PeerRows;
  assign is_stats = cfg_req_i.table_id == TblStats && 32'(cfg_req_i.index) < NumPlanes;
  assign accept = cfg_req_valid_i && cfg_req_ready_o;
  assign cfg_access_valid = cfg_state_q == CfgLookup;

  always_comb begin
    rsp_qpc             = '0;
    rsp_qpc.dest_qpn    = cfg_ctx.dest_qpn;
    rsp_qpc.peer        = 16'(cfg_ctx.peer);
    rsp_qpc.ack_req_all = cfg_ctx.ack_req_all;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_state_q    <= CfgAnswer;
      qp_evt_ready_o <= 1'b0;
    end else begin
      qp_evt_ready_o <= 1'b1;
      case (cfg_state_q)
        CfgIdle: begin
          if (accept) begin
            cfg_state_q <= (is_qpc || is_peer) ? CfgLookup : CfgAnswer;
          end
        end
        CfgLookup: begin
          if (cfg_taken) begin
            cfg_state_q <= CfgWait;
          end
        end
        CfgWait: begin
          if (cfg_done) begin
            cfg_state_q <= CfgAnswer;
          end
        end
        default: cfg_state_q <= CfgIdle;
      endcase
    end
  end

  // responses
  logic rsp_valid_q;
  logic outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q   <= 1'b0;
      outstanding_q <= 1'b0;
    end else begin
      rsp_valid_q <= (accept && !(is_qpc || is_peer)) || (cfg_state_q == CfgWait && cfg_done);
      if (accept) begin
        outstanding_q <= 1'b1;
      end else if (rsp_valid_q) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cfg_access.write <= cfg_req_i.write;
      cfg_access.peer_table <= is_peer;
      cfg_access.index <= CfgAddrW'(cfg_req_i.index);
      cfg_access.wdata <= is_peer ? cfg_req_i.wdata[$bits(
          peer_addr_t
      )-1:0] : peer_addr_t'({req_qpc.dest_qpn, req_qpc.peer[PeerW-1:0], req_qpc.ack_req_all});
      rsp_q <= '0;
      rsp_q.err <= !(is_qpc || is_peer || is_stats);
      if (is_stats) begin
        rsp_q.rdata <= CfgRowW'(stats[cfg_req_i.index[PlaneSelW-1:0]]);
      end
    end else if (cfg_state_q == CfgWait && cfg_done && !cfg_access.write) begin
      rsp_q.rdata <= cfg_access.peer_table ? CfgRowW'(cfg_peer) : CfgRowW'(rsp_qpc);
    end
  end

  assign cfg_req_ready_o = cfg_state_q == CfgIdle;
  assign cfg_rsp_valid_o = rsp_valid_q;
  assign cfg_rsp_o = rsp_q;

  `LUG_ASSERT(no_idle_beat, frame_ready |-> beat_emit)
  `LUG_ASSERT(reads_keep_up,
              lines_short |-> read_issuing || read_in_flight || read_waiting || read_skipping)
  `LUG_ASSERT(rsp_once, !rsp_valid_q || outstanding_q)
  `LUG_ASSERT(request_once, !accept || !outstanding_q)
  `LUG_ASSERT_KNOWN(cfg_valid_known, cfg_req_valid_i)
  `LUG_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `LUG_ASSERT_KNOWN(ctrl_valid_known, ctrl_valid_i)
  `LUG_ASSERT_KNOWN(qp_evt_valid_known, qp_evt_valid_i)
  `LUG_ASSERT_KNOWN(plane_up_known, plane_up_i)
  `LUG_COVER(back_to_back_frames, $past(beat_desc_pop) && beat_emit)

endmodule
