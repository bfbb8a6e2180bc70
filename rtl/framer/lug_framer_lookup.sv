`include "lug_assert.svh"

// A configuration access takes a lookup slot that traffic leaves free, or any
// slot after CfgPatience cycles of waiting.
module lug_framer_lookup
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_framer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    input  logic      ctrl_valid_i,
    output logic      ctrl_ready_o,
    input  ctrl_req_t ctrl_i,

    input  logic        cfg_valid_i,
    output logic        cfg_taken_o,
    input  cfg_access_t cfg_i,
    output logic        cfg_done_o,
    output hdr_ctx_t    cfg_ctx_o,
    output peer_addr_t  cfg_peer_o,

    input logic                 rd_desc_pop_i,
    input logic                 beat_desc_pop_i,
    input logic [NumPlanes-1:0] ctrl_pop_i,

    output logic    rd_valid_o,
    output tx_cmd_t rd_cmd_o,

    output logic       data_valid_o,
    output tx_cmd_t    data_cmd_o,
    output hdr_ctx_t   data_ctx_o,
    output peer_addr_t data_peer_o,

    output logic       ctrl_valid_o,
    output ctrl_req_t  ctrl_o,
    output hdr_ctx_t   ctrl_ctx_o,
    output peer_addr_t ctrl_peer_o
);

  localparam int unsigned CfgPatience = 4;
  localparam int unsigned WaitW = $clog2(CfgPatience + 1);

  // input queues
  logic cmd_head_valid;
  logic cmd_pop;
  tx_cmd_t cmd_head;
  logic ctrl_head_valid;
  logic ctrl_pop;
  ctrl_req_t ctrl_head;

  lug_fifo_ram #(
      .Depth(CmdQueueDepth),
      .Width($bits(tx_cmd_t))
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(cmd_valid_i),
      .push_ready_o(cmd_ready_o),
      .push_data_i (cmd_i),
      .pop_valid_o (cmd_head_valid),
      .pop_ready_i (cmd_pop),
      .pop_data_o  (cmd_head),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lug_fifo #(
      .Depth(2),
      .Width($bits(ctrl_req_t))
  ) u_ctrl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(ctrl_valid_i),
      .push_ready_o(ctrl_ready_o),
      .push_data_i (ctrl_i),
      .pop_valid_o (ctrl_head_valid),
      .pop_ready_i (ctrl_pop),
      .pop_data_o  (ctrl_head),
      /* verilator lint_off PINCONNECTEMPTY */  /* fill level not needed */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // room downstream, counted before the slot is issued
  logic [DescCountW-1:0] rd_credit_q;
  logic [DescCountW-1:0] beat_credit_q;
  logic [NumPlanes-1:0][CtrlCountW-1:0] ctrl_credit_q;

  // requests of this cycle
  logic cmd_marker;
  logic cmd_frame;
  logic data_req;
  logic ctrl_req;
  logic cfg_req;
  logic [WaitW-1:0] cfg_wait_q;
  logic ctrl_first_q;
  lookup_slot_e slot;

  assign cmd_marker = cmd_head_valid && (cmd_head.kind == CmdErr || cmd_head.kind == CmdRelease);
  assign cmd_frame = !cmd_head.no_path;
  assign data_req = cmd_head_valid && !cmd_marker && rd_credit_q != '0 &&
      (!cmd_frame || beat_credit_q != '0);
  assign ctrl_req = ctrl_head_valid && ctrl_credit_q[ctrl_head.plane[PlaneSelW-1:0]] != '0;
  assign cfg_req = cfg_valid_i;

  always_comb begin
    slot = SlotNone;
    if (cfg_req && 32'(cfg_wait_q) >= CfgPatience) begin
      slot = SlotCfg;
    end else if (data_req && ctrl_req) begin
      slot = ctrl_first_q ? SlotCtrl : SlotData;
    end else if (ctrl_req) begin
      slot = SlotCtrl;
    end else if (data_req) begin
      slot = SlotData;
    end else if (cfg_req) begin
      slot = SlotCfg;
    end
  end

  // markers never reach the framer's pipeline
  assign cmd_pop = (slot == SlotData) || cmd_marker;

  // The read descriptor leaves with the slot, two cycles ahead of the header, so the first
  // lines arrive about when the header is built.
  assign rd_valid_o = slot == SlotData;
  assign rd_cmd_o = cmd_head;
  assign ctrl_pop = slot == SlotCtrl;
  assign cfg_taken_o = slot == SlotCfg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_wait_q   <= '0;
      ctrl_first_q <= 1'b0;
    end else begin
      if (!cfg_req || slot == SlotCfg) begin
        cfg_wait_q <= '0;
      end else if (32'(cfg_wait_q) < CfgPatience) begin
        cfg_wait_q <= cfg_wait_q + 1'b1;
      end
      if (data_req && ctrl_req) begin
        ctrl_first_q <= !ctrl_first_q;
      end
    end
  end

  // credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_credit_q   <= DescCountW'(RdDescDepth);
      beat_credit_q <= DescCountW'(BeatDescDepth);
      ctrl_credit_q <= {NumPlanes{CtrlCountW'(CtrlQueueDepth)}};
    end else begin
      rd_credit_q <= rd_credit_q - DescCountW'(slot == SlotData) + DescCountW'(rd_desc_pop_i);
      beat_credit_q <= beat_credit_q - DescCountW'(slot == SlotData && cmd_frame) +
          DescCountW'(beat_desc_pop_i);
      for (int unsigned p = 0; p < NumPlanes; p++) begin
        ctrl_credit_q[p] <= ctrl_credit_q[p] -
            CtrlCountW'(slot == SlotCtrl && ctrl_head.plane == PlaneIdxW'(p)) +
            CtrlCountW'(ctrl_pop_i[p]);
      end
    end
  end

  // slot stage 1: QP context
  lookup_slot_e s1_slot_q;
  tx_cmd_t s1_cmd_q;
  ctrl_req_t s1_ctrl_q;
  cfg_access_t s1_cfg_q;
  hdr_ctx_t qpc_rdata;
  logic qpc_req;
  logic qpc_we;
  logic [QpW-1:0] qpc_addr;

  always_comb begin
    qpc_req  = 1'b0;
    qpc_we   = 1'b0;
    qpc_addr = cmd_head.qp;
    case (slot)
      SlotData: qpc_req = 1'b1;
      SlotCtrl: begin
        qpc_req  = 1'b1;
        qpc_addr = ctrl_head.qp;
      end
      SlotCfg: begin
        qpc_req  = !cfg_i.peer_table;
        qpc_we   = cfg_i.write;
        qpc_addr = QpW'(cfg_i.index);
      end
      default:  ;
    endcase
  end

  lug_ram_sp #(
      .Depth(NumQp),
      .Width($bits(hdr_ctx_t))
  ) u_qpc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (qpc_req),
      .we_i   (qpc_we),
      .addr_i (qpc_addr),
      .wdata_i(cfg_i.wdata[$bits(hdr_ctx_t)-1:0]),
      .rdata_o(qpc_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_slot_q <= SlotNone;
    end else begin
      s1_slot_q <= slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot == SlotData) begin
      s1_cmd_q <= cmd_head;
    end
    if (slot == SlotCtrl) begin
      s1_ctrl_q <= ctrl_head;
    end
    if (slot == SlotCfg) begin
      s1_cfg_q <= cfg_i;
    end
  end

  // slot stage 2: peer address, four rows per peer
  lookup_slot_e s2_slot_q;
  tx_cmd_t s2_cmd_q;
  ctrl_req_t s2_ctrl_q;
  hdr_ctx_t s2_ctx_q;
  peer_addr_t peer_rdata;
  logic peer_req;
  logic peer_we;
  logic [PeerRowW-1:0] peer_addr;
  logic [PeerW-1:0] ctrl_peer;

  assign ctrl_peer = s1_ctrl_q.to_peer ? s1_ctrl_q.peer : qpc_rdata.peer;

  always_comb begin
    peer_req  = 1'b0;
    peer_we   = 1'b0;
    peer_addr = {qpc_rdata.peer, 2'(s1_cmd_q.plane)};
    case (s1_slot_q)
      SlotData: peer_req = !s1_cmd_q.no_path;
      SlotCtrl: begin
        peer_req  = !s1_ctrl_q.swap;
        peer_addr = {ctrl_peer, 2'(s1_ctrl_q.plane)};
      end
      SlotCfg: begin
        peer_req  = s1_cfg_q.peer_table;
        peer_we   = s1_cfg_q.write;
        peer_addr = PeerRowW'(s1_cfg_q.index);
      end
      default:  ;
    endcase
  end

  lug_ram_sp #(
      .Depth(PeerRows),
      .Width($bits(peer_addr_t))
  ) u_peer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (peer_req),
      .we_i   (peer_we),
      .addr_i (peer_addr),
      .wdata_i(s1_cfg_q.wdata),
      .rdata_o(peer_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_slot_q <= SlotNone;
    end else begin
      s2_slot_q <= s1_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_slot_q == SlotData) begin
      s2_cmd_q <= s1_cmd_q;
    end
    if (s1_slot_q == SlotCtrl) begin
      s2_ctrl_q <= s1_ctrl_q;
    end
    if (s1_slot_q != SlotNone) begin
      s2_ctx_q <= qpc_rdata;
    end
  end

  assign data_valid_o = s2_slot_q == SlotData;
  assign data_cmd_o   = s2_cmd_q;
  assign data_ctx_o   = s2_ctx_q;
  assign data_peer_o  = peer_rdata;

  assign ctrl_valid_o = s2_slot_q == SlotCtrl;
  assign ctrl_o       = s2_ctrl_q;
  assign ctrl_ctx_o   = s2_ctx_q;
  assign ctrl_peer_o  = peer_rdata;

  assign cfg_done_o   = s2_slot_q == SlotCfg;
  assign cfg_ctx_o    = s2_ctx_q;
  assign cfg_peer_o   = peer_rdata;

  `LUG_ASSERT(rd_credit_range, 32'(rd_credit_q) <= RdDescDepth)
  `LUG_ASSERT(beat_credit_range, 32'(beat_credit_q) <= BeatDescDepth)
  `LUG_ASSERT(cfg_wait_bound, !cfg_req || 32'(cfg_wait_q) <= CfgPatience)
  `LUG_ASSERT(cfg_index_in_range,
              !cfg_taken_o || 32'(cfg_i.index) < (cfg_i.peer_table ? PeerRows : NumQp))
  `LUG_ASSERT(cmd_plane_in_range, !cmd_head_valid || cmd_marker || 32'(cmd_head.plane) < NumPlanes)
  `LUG_ASSERT(ctrl_plane_in_range, !ctrl_head_valid || 32'(ctrl_head.plane) < NumPlanes)
  `LUG_ASSERT(ctrl_kind_known, !ctrl_head_valid || 32'(ctrl_head.kind) <= 32'(CtrlEpReply))
  for (genvar p = 0; p < NumPlanes; p++) begin : g_credit_check
    `LUG_ASSERT(ctrl_credit_range, 32'(ctrl_credit_q[p]) <= CtrlQueueDepth)
  end
  `LUG_COVER(cfg_steals_slot, cfg_req && 32'(cfg_wait_q) >= CfgPatience && (data_req || ctrl_req))

  `LUG_ASSERT(marker_holds_no_lines, !cmd_marker || (cmd_head.lines == '0 && !cmd_head.resident))

endmodule
