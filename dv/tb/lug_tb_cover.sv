module lug_tb_cover
  import lug_cfg_pkg::*;
#(
    parameter int unsigned RetryLimit = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // control slave
    input logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input logic                 s_axil_awvalid_i,
    input logic                 s_axil_awready_o,
    input logic [AxilDataW-1:0] s_axil_wdata_i,
    input logic [          3:0] s_axil_wstrb_i,
    input logic                 s_axil_wvalid_i,
    input logic                 s_axil_wready_o,
    input logic [AxilAddrW-1:0] s_axil_araddr_i,
    input logic                 s_axil_arvalid_i,
    input logic                 s_axil_arready_o,
    input logic [AxilDataW-1:0] s_axil_rdata_o,
    input logic                 s_axil_rvalid_o,
    input logic                 s_axil_rready_i,

    // completion writes
    input logic [  DescDataW-1:0] m_axi_desc_wdata_o,
    input logic [DescDataW/8-1:0] m_axi_desc_wstrb_o,
    input logic                   m_axi_desc_wvalid_o,
    input logic                   m_axi_desc_wready_i,

    // fabric planes
    input logic [NumPlanes-1:0][PlaneW-1:0] tx_plane_tdata_o,
    input logic [NumPlanes-1:0]             tx_plane_tlast_o,
    input logic [NumPlanes-1:0]             tx_plane_tvalid_o,
    input logic [NumPlanes-1:0]             tx_plane_tready_i,
    input logic [NumPlanes-1:0][PlaneW-1:0] rx_plane_tdata_i,
    input logic [NumPlanes-1:0]             rx_plane_tlast_i,
    input logic [NumPlanes-1:0]             rx_plane_tvalid_i,
    input logic [NumPlanes-1:0]             rx_plane_tready_o,
    input logic [NumPlanes-1:0]             plane_up_i
);

  // opcodes and their slots
  localparam logic [7:0] OpWrite = 8'hC0;
  localparam logic [7:0] OpWriteImm = 8'hC1;
  localparam logic [7:0] OpSack = 8'hC8;
  localparam logic [7:0] OpNack = 8'hC9;
  localparam logic [7:0] OpProbe = 8'hCA;
  localparam logic [7:0] OpEndpointReq = 8'hD0;
  localparam logic [7:0] OpEndpointRep = 8'hD1;
  localparam int unsigned NumOpcodes = 7;

  // registers and host formats
  localparam logic [AxilAddrW-1:0] RegGlbDscp = 'h0104;
  localparam logic [AxilAddrW-1:0] RegGlbQpnBase = 'h0108;
  localparam logic [AxilAddrW-1:0] RegTblMprWord = 'h0418;
  localparam logic [AxilAddrW-1:0] RegTblIndex = 'h0440;
  localparam logic [AxilAddrW-1:0] RegTblCmd = 'h0444;
  localparam logic [AxilAddrW-1:0] RegQpCmd = 'h0500;
  localparam logic [AxilAddrW-1:0] RegEvtCount = 'h0604;
  localparam logic [AxilAddrW-1:0] RegEvtStatus = 'h0608;
  localparam int unsigned EvtDepth = 64;
  localparam int unsigned NumStatus = 10;
  localparam int unsigned WriteOverhead = 56;
  localparam int unsigned ImmOverhead = 60;

  function automatic logic [2:0] opcode_slot(input logic [7:0] opcode);
    case (opcode)
      OpWrite:       return 3'd0;
      OpWriteImm:    return 3'd1;
      OpSack:        return 3'd2;
      OpNack:        return 3'd3;
      OpProbe:       return 3'd4;
      OpEndpointReq: return 3'd5;
      OpEndpointRep: return 3'd6;
      default:       return 3'd7;
    endcase
  endfunction

  // frame decode per plane and direction
  logic [NumPlanes-1:0]            tx_done;
  logic [NumPlanes-1:0][      7:0] tx_opcode;
  logic [NumPlanes-1:0][DscpW-1:0] tx_dscp;
  logic [NumPlanes-1:0][     15:0] tx_ip_length;
  logic [NumPlanes-1:0]            tx_rtx;
  logic [NumPlanes-1:0][ PsnW-1:0] tx_psn;
  logic [NumPlanes-1:0][      7:0] tx_byte3;
  logic [NumPlanes-1:0][      7:0] tx_byte4;
  logic [NumPlanes-1:0]            rx_done;
  logic [NumPlanes-1:0][      7:0] rx_opcode;
  logic [NumPlanes-1:0][DscpW-1:0] rx_dscp;
  logic [NumPlanes-1:0][ QpnW-1:0] rx_qpn;
  logic [NumPlanes-1:0][      7:0] rx_byte3;
  logic [NumPlanes-1:0][     15:0] rx_sack_seq;

  for (genvar p = 0; p < NumPlanes; p++) begin : g_plane
    logic [QpnW-1:0] tx_qpn_unused;
    logic [15:0] tx_sack_seq_unused;
    logic [15:0] rx_ip_length_unused;
    logic rx_rtx_unused;
    logic [PsnW-1:0] rx_psn_unused;
    logic [7:0] rx_byte4_unused;

    lug_tb_cover_frame u_tx (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .tdata_i    (tx_plane_tdata_o[p]),
        .tlast_i    (tx_plane_tlast_o[p]),
        .beat_i     (tx_plane_tvalid_o[p] && tx_plane_tready_i[p]),
        .done_o     (tx_done[p]),
        .opcode_o   (tx_opcode[p]),
        .dscp_o     (tx_dscp[p]),
        .ip_length_o(tx_ip_length[p]),
        .qpn_o      (tx_qpn_unused),
        .rtx_o      (tx_rtx[p]),
        .psn_o      (tx_psn[p]),
        .ext_byte3_o(tx_byte3[p]),
        .ext_byte4_o(tx_byte4[p]),
        .sack_seq_o (tx_sack_seq_unused)
    );

    lug_tb_cover_frame u_rx (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .tdata_i    (rx_plane_tdata_i[p]),
        .tlast_i    (rx_plane_tlast_i[p]),
        .beat_i     (rx_plane_tvalid_i[p] && rx_plane_tready_o[p]),
        .done_o     (rx_done[p]),
        .opcode_o   (rx_opcode[p]),
        .dscp_o     (rx_dscp[p]),
        .ip_length_o(rx_ip_length_unused),
        .qpn_o      (rx_qpn[p]),
        .rtx_o      (rx_rtx_unused),
        .psn_o      (rx_psn_unused),
        .ext_byte3_o(rx_byte3[p]),
        .ext_byte4_o(rx_byte4_unused),
        .sack_seq_o (rx_sack_seq[p])
    );
  end

  // control writes
  logic                 aw_held_q;
  logic [AxilAddrW-1:0] aw_addr_q;
  logic                 w_held_q;
  logic [AxilDataW-1:0] w_data_q;
  logic [          3:0] w_strb_q;
  logic                 aw_take;
  logic                 w_take;
  logic                 write_now;
  logic [AxilAddrW-1:0] write_addr;
  logic [AxilDataW-1:0] write_data;
  logic [          3:0] write_strb;

  assign aw_take    = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take     = s_axil_wvalid_i && s_axil_wready_o;
  assign write_now  = (aw_take || aw_held_q) && (w_take || w_held_q);
  assign write_addr = aw_held_q ? aw_addr_q : s_axil_awaddr_i;
  assign write_data = w_held_q ? w_data_q : s_axil_wdata_i;
  assign write_strb = w_held_q ? w_strb_q : s_axil_wstrb_i;

  logic [DscpW-1:0] dscp_data_q;
  logic [DscpW-1:0] dscp_rtx_q;
  logic [DscpW-1:0] dscp_ctrl_q;
  logic [DscpW-1:0] dscp_trim_q;
  logic [ QpnW-1:0] qpn_base_q;
  logic [      4:0] stage_mpr_q;
  logic [  QpW-1:0] stage_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q   <= 1'b0;
      aw_addr_q   <= '0;
      w_held_q    <= 1'b0;
      w_data_q    <= '0;
      w_strb_q    <= '0;
      dscp_data_q <= DscpW'(10);
      dscp_rtx_q  <= DscpW'(12);
      dscp_ctrl_q <= DscpW'(46);
      dscp_trim_q <= DscpW'(8);
      qpn_base_q  <= QpnW'('h100);
      stage_mpr_q   <= '0;
      stage_index_q <= '0;
    end else begin
      if (write_now) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
      end else begin
        if (aw_take) begin
          aw_held_q <= 1'b1;
          aw_addr_q <= s_axil_awaddr_i;
        end
        if (w_take) begin
          w_held_q <= 1'b1;
          w_data_q <= s_axil_wdata_i;
          w_strb_q <= s_axil_wstrb_i;
        end
      end

      if (write_now && write_addr == RegGlbDscp) begin
        if (write_strb[0]) dscp_data_q <= write_data[5:0];
        if (write_strb[1]) dscp_rtx_q <= write_data[13:8];
        if (write_strb[2]) dscp_ctrl_q <= write_data[21:16];
        if (write_strb[3]) dscp_trim_q <= write_data[29:24];
      end
      if (write_now && write_addr == RegGlbQpnBase) begin
        if (write_strb[0]) qpn_base_q[7:0] <= write_data[7:0];
        if (write_strb[1]) qpn_base_q[15:8] <= write_data[15:8];
        if (write_strb[2]) qpn_base_q[23:16] <= write_data[23:16];
      end
      if (write_now && write_addr == RegTblMprWord && write_strb[0]) stage_mpr_q <= write_data[4:0];
      if (write_now && write_addr == RegTblIndex) stage_index_q <= write_data[QpW-1:0];
    end
  end

  // control reads
  logic [AxilAddrW-1:0] read_addr_q [$];
  logic                 evtq_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q.delete();
      evtq_full_q <= 1'b0;
    end else begin
      evtq_full_q <= 1'b0;
      if (s_axil_rvalid_o && s_axil_rready_i && read_addr_q.size() != 0) begin
        if (read_addr_q[0] == RegEvtCount && s_axil_rdata_o == AxilDataW'(EvtDepth))
          evtq_full_q <= 1'b1;
        if (read_addr_q[0] == RegEvtStatus && s_axil_rdata_o[0]) evtq_full_q <= 1'b1;
        void'(read_addr_q.pop_front());
      end
      if (s_axil_arvalid_i && s_axil_arready_o) read_addr_q.push_back(s_axil_araddr_i);
    end
  end

  // completions
  logic [NumStatus-1:0] status_q;
  logic [          7:0] cqe_kind;
  logic [          7:0] cqe_status;

  assign cqe_kind   = m_axi_desc_wdata_o[15:8];
  assign cqe_status = m_axi_desc_wdata_o[23:16];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= '0;
      if (m_axi_desc_wvalid_o && m_axi_desc_wready_i && &m_axi_desc_wstrb_o[2:0] &&
          (cqe_kind == 8'h01 || cqe_kind == 8'h02 || cqe_kind == 8'h81) &&
          32'(cqe_status) < NumStatus)
        status_q[cqe_status[3:0]] <= 1'b1;
    end
  end

  // sent and received frames
  logic [NumOpcodes:0] sent_d;
  logic [NumOpcodes:0] received_d;
  logic [         4:1] nack_reason_d;
  logic                dscp_data_d;
  logic                dscp_rtx_d;
  logic                dscp_ctrl_d;
  logic                dscp_trim_d;
  logic [         2:0] mtu_d;
  logic [RetryLimit:1] attempt_d;
  logic                psn_wrap_d;

  always_comb begin
    sent_d        = '0;
    received_d    = '0;
    nack_reason_d = '0;
    dscp_data_d   = 1'b0;
    dscp_rtx_d    = 1'b0;
    dscp_ctrl_d   = 1'b0;
    dscp_trim_d   = 1'b0;
    mtu_d         = '0;
    attempt_d     = '0;
    psn_wrap_d    = 1'b0;

    for (int p = 0; p < NumPlanes; p++) begin
      logic is_data;
      logic [15:0] payload;

      is_data = tx_opcode[p] == OpWrite || tx_opcode[p] == OpWriteImm;
      payload = tx_ip_length[p] - 16'(tx_opcode[p] == OpWriteImm ? ImmOverhead : WriteOverhead);

      if (tx_done[p]) begin
        sent_d[opcode_slot(tx_opcode[p])] = 1'b1;

        if (tx_opcode[p] == OpNack) begin
          for (int reason = 1; reason <= 4; reason++)
          if (32'(tx_byte4[p][7:4]) == reason) nack_reason_d[reason] = 1'b1;
        end

        if (is_data && !tx_rtx[p] && tx_dscp[p] == dscp_data_q) dscp_data_d = 1'b1;
        if (is_data && tx_rtx[p] && tx_dscp[p] == dscp_rtx_q) dscp_rtx_d = 1'b1;
        if (!is_data && tx_dscp[p] == dscp_ctrl_q) dscp_ctrl_d = 1'b1;

        if (is_data) begin
          for (int size = 0; size < 3; size++)
          if (payload == 16'(MinMtu << size)) mtu_d[size] = 1'b1;
          for (int attempt = 1; attempt <= RetryLimit; attempt++)
          if (tx_rtx[p] && 32'(tx_byte3[p][7:4]) == attempt) attempt_d[attempt] = 1'b1;
          if (tx_psn[p] == '1) psn_wrap_d = 1'b1;
        end
      end

      if (rx_done[p]) begin
        received_d[opcode_slot(rx_opcode[p])] = 1'b1;
        if (rx_dscp[p] == dscp_trim_q) dscp_trim_d = 1'b1;
      end
    end
  end

  logic [NumOpcodes:0] sent_q;
  logic [NumOpcodes:0] received_q;
  logic [         4:1] nack_reason_q;
  logic                dscp_data_q_hit;
  logic                dscp_rtx_q_hit;
  logic                dscp_ctrl_q_hit;
  logic                dscp_trim_q_hit;
  logic [         2:0] mtu_q;
  logic [RetryLimit:1] attempt_q;
  logic                psn_wrap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q          <= '0;
      received_q      <= '0;
      nack_reason_q   <= '0;
      dscp_data_q_hit <= 1'b0;
      dscp_rtx_q_hit  <= 1'b0;
      dscp_ctrl_q_hit <= 1'b0;
      dscp_trim_q_hit <= 1'b0;
      mtu_q           <= '0;
      attempt_q       <= '0;
      psn_wrap_q      <= 1'b0;
    end else begin
      sent_q          <= sent_d;
      received_q      <= received_d;
      nack_reason_q   <= nack_reason_d;
      dscp_data_q_hit <= dscp_data_d;
      dscp_rtx_q_hit  <= dscp_rtx_d;
      dscp_ctrl_q_hit <= dscp_ctrl_d;
      dscp_trim_q_hit <= dscp_trim_d;
      mtu_q           <= mtu_d;
      attempt_q       <= attempt_d;
      psn_wrap_q      <= psn_wrap_d;
    end
  end

  // received sacks per local qp
  // Planes are taken in turn with blocking updates because two SACKs of one
  // QP can arrive in the same cycle on different planes. A QP made ready
  // starts from the maximum MPR of the context row last written for it,
  // which the responder advertises first.
  logic             context_write;
  logic [NumQp-1:0] sack_seen;
  logic [     15:0] sack_seq      [NumQp];
  logic [      7:0] sack_mpr      [NumQp];
  logic [NumQp-1:0] mpr_known;
  logic [NumQp-1:0] context_known;
  logic [      7:0] context_mpr   [NumQp];

  // qp context row written, go and write with table 0
  assign context_write = write_now && write_addr == RegTblCmd && write_data[1:0] == 2'b11 &&
      write_data[15:8] == 8'h00;
  logic sack_applied_q;
  logic sack_stale_q;
  logic mpr_grant_q;
  logic mpr_shrink_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sack_seen     = '0;
      mpr_known     = '0;
      context_known = '0;
      sack_applied_q <= 1'b0;
      sack_stale_q   <= 1'b0;
      mpr_grant_q    <= 1'b0;
      mpr_shrink_q   <= 1'b0;
    end else begin
      logic applied;
      logic stale;
      logic grant;
      logic shrink;

      applied = 1'b0;
      stale   = 1'b0;
      grant   = 1'b0;
      shrink  = 1'b0;

      if (context_write) begin
        context_known[stage_index_q] = 1'b1;
        if (stage_mpr_q == '0) context_mpr[stage_index_q] = 8'd1;
        else if (stage_mpr_q > 5'd16) context_mpr[stage_index_q] = 8'd16;
        else context_mpr[stage_index_q] = 8'(stage_mpr_q);
      end

      if (write_now && write_addr == RegQpCmd && write_data[17:16] == 2'd1) begin
        sack_seen[write_data[QpW-1:0]] = 1'b0;
        mpr_known[write_data[QpW-1:0]] = context_known[write_data[QpW-1:0]];
        sack_mpr[write_data[QpW-1:0]]  = context_mpr[write_data[QpW-1:0]];
      end

      for (int p = 0; p < NumPlanes; p++) begin
        logic [QpW-1:0] qp;
        logic signed [15:0] ahead;

        qp = QpW'(rx_qpn[p] - qpn_base_q);
        ahead = $signed(rx_sack_seq[p] - sack_seq[qp]);
        if (rx_done[p] && rx_opcode[p] == OpSack) begin
          if (!sack_seen[qp] || ahead > 0) begin
            applied = 1'b1;
            if (mpr_known[qp] && rx_byte3[p] > sack_mpr[qp]) grant = 1'b1;
            if (mpr_known[qp] && rx_byte3[p] < sack_mpr[qp]) shrink = 1'b1;
            sack_seen[qp] = 1'b1;
            mpr_known[qp] = 1'b1;
            sack_seq[qp]  = rx_sack_seq[p];
            sack_mpr[qp]  = rx_byte3[p];
          end else if (ahead < 0) begin
            stale = 1'b1;
          end
        end
      end

      sack_applied_q <= applied;
      sack_stale_q   <= stale;
      mpr_grant_q    <= grant;
      mpr_shrink_q   <= shrink;
    end
  end

  // plane failures
  logic [NumPlanes-1:0] plane_up_q;
  logic [NumPlanes-1:0] plane_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_up_q   <= '0;
      plane_down_q <= '0;
    end else begin
      plane_up_q   <= plane_up_i;
      plane_down_q <= plane_up_q & ~plane_up_i;
    end
  end

  // opcodes sent
  sent_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sent_q[0]);
  sent_write_imm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sent_q[1]);
  sent_sack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sent_q[2]);
  sent_nack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sent_q[3]);
  sent_probe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sent_q[4]);
  sent_endpoint_req :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sent_q[5]);
  sent_endpoint_rep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sent_q[6]);

  // opcodes received
  received_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) received_q[0]);
  received_write_imm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) received_q[1]);
  received_sack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) received_q[2]);
  received_nack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) received_q[3]);
  received_probe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) received_q[4]);
  received_endpoint_req :
  cover property (@(posedge clk_i) disable iff (!rst_ni) received_q[5]);
  received_endpoint_rep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) received_q[6]);

  // nack reasons
  nack_trimmed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nack_reason_q[1]);
  nack_resource :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nack_reason_q[2]);
  nack_access :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nack_reason_q[3]);
  nack_remote_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nack_reason_q[4]);

  // dscp classes
  dscp_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dscp_data_q_hit);
  dscp_retransmit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dscp_rtx_q_hit);
  dscp_control :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dscp_ctrl_q_hit);
  dscp_trimmed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dscp_trim_q_hit);

  // full packets per mtu
  mtu_1024 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mtu_q[0]);
  mtu_2048 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mtu_q[1]);
  mtu_4096 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mtu_q[2]);

  // retransmit attempts
  attempt_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) attempt_q[1]);
  attempt_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) attempt_q[2]);
  attempt_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) attempt_q[3]);
  attempt_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) attempt_q[4]);
  attempt_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) attempt_q[5]);
  attempt_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) attempt_q[6]);
  attempt_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) attempt_q[7]);

  // sack processing
  sack_applied :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sack_applied_q);
  sack_stale :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sack_stale_q);
  mpr_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mpr_grant_q);
  mpr_shrink :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mpr_shrink_q);
  psn_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) psn_wrap_q);

  // planes and event queue
  plane_0_down :
  cover property (@(posedge clk_i) disable iff (!rst_ni) plane_down_q[0]);
  plane_1_down :
  cover property (@(posedge clk_i) disable iff (!rst_ni) plane_down_q[1]);
  if (NumPlanes > 2) begin : g_large
    plane_2_down :
    cover property (@(posedge clk_i) disable iff (!rst_ni) plane_down_q[2]);
    plane_3_down :
    cover property (@(posedge clk_i) disable iff (!rst_ni) plane_down_q[3]);
  end
  event_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evtq_full_q);

  // completion status
  status_success :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[0]);
  status_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[1]);
  status_resource_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[2]);
  status_remote_access :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[3]);
  status_remote_op :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[4]);
  status_malformed_wqe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[5]);
  status_local_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[6]);
  status_local_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[7]);
  status_flushed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[8]);
  status_cq_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_q[9]);

endmodule
