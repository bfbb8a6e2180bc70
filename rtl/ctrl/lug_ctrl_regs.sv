`include "lug_assert.svh"

// doorbells and qp commands wait while a table command is busy, so that a
// context written through the table path reaches its unit first
module lug_ctrl_regs
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // decoded bus requests
    input  logic                 wr_valid_i,
    input  logic [AxilAddrW-1:0] wr_addr_i,
    input  logic [AxilDataW-1:0] wr_data_i,
    input  logic [          3:0] wr_strb_i,
    output logic                 wr_done_o,
    output logic [          1:0] wr_resp_o,
    input  logic                 rd_valid_i,
    input  logic [AxilAddrW-1:0] rd_addr_i,
    output logic                 rd_done_o,
    output logic [AxilDataW-1:0] rd_data_o,
    output logic [          1:0] rd_resp_o,

    input  logic        [NumPlanes-1:0] plane_up_i,
    output logic        [      TsW-1:0] now_o,
    output glb_cfg_t                    glb_o,
    output plane_addr_t [NumPlanes-1:0] local_addr_o,

    // table engine
    output logic                                       stage_we_o,
    output logic [$clog2(TblWords)-1:0]                stage_word_o,
    output logic                                       index_we_o,
    output logic                                       tbl_start_o,
    input  logic                                       tbl_busy_i,
    input  logic                                       tbl_error_i,
    input  logic [       AxilDataW-1:0]                tbl_cmd_i,
    input  logic [        TblWords-1:0][AxilDataW-1:0] tbl_stage_i,
    input  logic [       CfgIndexW-1:0]                tbl_index_i,

    // qp state machine
    output logic                qp_cmd_valid_o,
    output qp_cmd_t             qp_cmd_o,
    input  logic                qp_cmd_done_i,
    input  logic                qp_cmd_refused_i,
    output logic                state_rd_req_o,
    output logic      [QpW-1:0] state_rd_qp_o,
    input  logic                state_rd_gnt_i,
    input  logic                state_rd_valid_i,
    input  qp_state_e           state_rd_i,

    // event queue
    output logic                 evt_pop_o,
    input  logic                 evt_head_valid_i,
    input  evt_t                 evt_head_i,
    input  logic [EvtCountW-1:0] evt_count_i,
    output logic                 evt_overflow_clear_o,
    input  logic                 evt_overflow_i,
    output logic                 irq_enable_o,

    // doorbells
    output logic   sq_db_valid_o,
    input  logic   sq_db_ready_i,
    output sq_db_t sq_db_o,
    output logic   cq_db_valid_o,
    input  logic   cq_db_ready_i,
    output cq_db_t cq_db_o,

    output logic write_error_o,
    output logic read_error_o
);

  typedef enum logic [3:0] {
    KindDecerr,
    KindReadOnly,
    KindPlain,
    KindStage,
    KindIndex,
    KindTblCmd,
    KindQpCmd,
    KindEvtStatus,
    KindSqDb,
    KindCqDb
  } kind_e;

  typedef enum logic [1:0] {
    WrIdle,
    WrDoorbell,
    WrQp
  } wr_phase_e;

  typedef enum logic [1:0] {
    RdIdle,
    RdState
  } rd_phase_e;

  localparam logic [15:0] PlaneEnableReset = 16'((1 << NumPlanes) - 1);
  localparam int unsigned PlaneSelW = (NumPlanes > 1) ? $clog2(NumPlanes) : 1;

  wr_phase_e wr_phase_q;
  rd_phase_e rd_phase_q;
  logic [AxilDataW-1:0] scratch_q;
  glb_cfg_t glb_q;
  plane_addr_t [NumPlanes-1:0] local_addr_q;
  logic [QpW-1:0] state_index_q;
  logic irq_enable_q;
  logic [TsW-1:0] now_q;
  kind_e wr_kind;
  kind_e rd_kind;
  logic [AxilDataW-1:0] wr_merged;
  logic [PlaneSelW-1:0] wr_plane;
  logic [AxilDataW-1:0] rd_value;
  logic full_word;
  logic wr_refused;
  logic wr_launch;
  logic plain_we;
  logic sq_db_valid_q;
  sq_db_t sq_db_q;
  logic cq_db_valid_q;
  cq_db_t cq_db_q;
  logic qp_cmd_valid_q;
  qp_cmd_t qp_cmd_q;

  // address classes
  // the plane slots start on a 256-byte boundary
  function automatic logic is_plane_addr(input logic [AxilAddrW-1:2] word);
    return word[AxilAddrW-1:8] == RegPlaneAddrBase[AxilAddrW-1:8] &&
        32'(word[7:5]) < NumPlanes && 32'(word[4:2]) < PlaneAddrWords;
  endfunction

  function automatic logic is_stage_addr(input logic [AxilAddrW-1:0] addr);
    return addr >= RegTblData && 32'(addr) < 32'(RegTblData) + 4 * TblWords;
  endfunction

  // each arm assigns the result rather than returning, so that coverage counts it
  function automatic kind_e classify(input logic [AxilAddrW-1:0] addr);
    kind_e kind;
    case (addr)
      RegId, RegVersion, RegNow, RegPlaneStatus, RegConstPlanes, RegConstDpWidth, RegConstQps,
      RegConstBlocks, RegConstIftEntries, RegConstMsgEntries, RegConstCqs, RegConstPeers,
      RegTblStatus, RegQpState, RegEvtData, RegEvtCount:
      kind = KindReadOnly;
      RegScratch, RegGlbEnable, RegGlbDscp, RegGlbQpnBase, RegGlbTick, RegGlbSack,
      RegGlbSackTimeout, RegGlbAckTimeout, RegGlbMpr, RegGlbEgress, RegGlbHopLimit,
      RegQpStateIndex, RegEvtIrqEnable:
      kind = KindPlain;
      RegTblIndex: kind = KindIndex;
      RegTblCmd: kind = KindTblCmd;
      RegQpCmd: kind = KindQpCmd;
      RegEvtStatus: kind = KindEvtStatus;
      RegSqDb: kind = KindSqDb;
      RegCqDb: kind = KindCqDb;
      default: kind = KindDecerr;
    endcase
    if (is_stage_addr(addr)) begin
      kind = KindStage;
    end
    if (is_plane_addr(addr[AxilAddrW-1:2])) begin
      kind = KindPlain;
    end
    return kind;
  endfunction

  function automatic logic [AxilDataW-1:0] merge(
      input logic [AxilDataW-1:0] old, input logic [AxilDataW-1:0] data, input logic [3:0] strb);
    logic [AxilDataW-1:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // value of a plain register
  function automatic logic [AxilDataW-1:0] plain_value(
      input logic [AxilAddrW-1:0] addr, input logic [AxilDataW-1:0] scratch, input glb_cfg_t glb,
      input plane_addr_t [NumPlanes-1:0] local_addr, input logic [QpW-1:0] state_index,
      input logic irq_enable);
    plane_addr_t plane;
    logic [AxilDataW-1:0] value;
    case (addr)
      RegScratch: value = scratch;
      RegGlbEnable: value = AxilDataW'({glb.plane_enable, 6'd0, glb.rx_enable, glb.tx_enable});
      RegGlbDscp:
      value = {2'd0, glb.dscp_trim, 2'd0, glb.dscp_ctrl, 2'd0, glb.dscp_rtx, 2'd0, glb.dscp_data};
      RegGlbQpnBase: value = AxilDataW'(glb.qpn_base);
      RegGlbTick: value = AxilDataW'(glb.tick_cycles);
      RegGlbSack: value = {glb.sack_byte_thresh_kb, 8'd0, glb.sack_pkt_thresh};
      RegGlbSackTimeout: value = AxilDataW'(glb.sack_timeout);
      RegGlbAckTimeout: value = {glb.ack_timeout_cap, 8'd0, glb.ack_timeout_linear};
      RegGlbMpr: value = {glb.mpr_idle_ticks, 8'd0, glb.mpr_reserve_blocks};
      RegGlbEgress: value = AxilDataW'(glb.egress_high_mark);
      RegGlbHopLimit: value = AxilDataW'(glb.hop_limit);
      RegQpStateIndex: value = AxilDataW'(state_index);
      RegEvtIrqEnable: value = AxilDataW'(irq_enable);
      default: value = '0;
    endcase
    if (is_plane_addr(addr[AxilAddrW-1:2])) begin
      plane = local_addr[addr[5+:PlaneSelW]];
      case (addr[4:2])
        3'd0: value = plane.mac[31:0];
        3'd1: value = AxilDataW'(plane.mac[47:32]);
        3'd2: value = plane.gid[31:0];
        3'd3: value = plane.gid[63:32];
        3'd4: value = plane.gid[95:64];
        default: value = plane.gid[127:96];
      endcase
    end
    return value;
  endfunction

  // write decode
  assign wr_kind = classify(wr_addr_i);
  assign wr_merged = merge(
      plain_value(
          wr_addr_i, scratch_q, glb_q, local_addr_q, state_index_q, irq_enable_q
      ),
      wr_data_i,
      wr_strb_i
  );
  assign full_word = wr_strb_i == 4'hF;
  assign wr_plane = wr_addr_i[5+:PlaneSelW];

  always_comb begin
    wr_refused = 1'b0;
    case (wr_kind)
      KindReadOnly: wr_refused = 1'b1;
      KindStage, KindIndex: wr_refused = tbl_busy_i;
      KindTblCmd: wr_refused = !full_word || tbl_busy_i;
      KindQpCmd:
      wr_refused = !full_word || 32'(wr_data_i[15:0]) >= NumQp || wr_data_i[QpCmdOpLsb+:2] == 2'd3;
      KindSqDb: wr_refused = !full_word || 32'(wr_data_i[31:16]) >= NumQp;
      KindCqDb: wr_refused = !full_word || 32'(wr_data_i[31:16]) >= NumCq;
      default: wr_refused = 1'b0;
    endcase
  end

  // write execution
  always_comb begin
    wr_done_o = 1'b0;
    wr_resp_o = RespOkay;
    wr_launch = 1'b0;
    case (wr_phase_q)
      WrIdle: begin
        if (wr_valid_i) begin
          if (wr_kind == KindDecerr) begin
            wr_done_o = 1'b1;
            wr_resp_o = RespDecerr;
          end else if (wr_refused) begin
            wr_done_o = 1'b1;
            wr_resp_o = RespSlverr;
          end else if (wr_kind inside {KindQpCmd, KindSqDb, KindCqDb}) begin
            wr_launch = !tbl_busy_i;
          end else begin
            wr_done_o = 1'b1;
          end
        end
      end
      WrDoorbell: begin
        wr_done_o = (sq_db_valid_q && sq_db_ready_i) || (cq_db_valid_q && cq_db_ready_i);
      end
      default: begin
        wr_done_o = qp_cmd_done_i;
        wr_resp_o = qp_cmd_refused_i ? RespSlverr : RespOkay;
      end
    endcase
  end

  assign plain_we = wr_phase_q == WrIdle && wr_valid_i && wr_kind == KindPlain;
  assign stage_we_o = wr_phase_q == WrIdle && wr_valid_i && wr_kind == KindStage && !wr_refused;
  assign stage_word_o = wr_addr_i[2+:$clog2(TblWords)];
  assign index_we_o = wr_phase_q == WrIdle && wr_valid_i && wr_kind == KindIndex && !wr_refused;
  assign tbl_start_o = wr_phase_q == WrIdle && wr_valid_i && wr_kind == KindTblCmd &&
      !wr_refused && wr_data_i[TblCmdGoBit];
  assign evt_overflow_clear_o = wr_phase_q == WrIdle && wr_valid_i && wr_kind == KindEvtStatus &&
      wr_strb_i[0] && wr_data_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_phase_q     <= WrIdle;
      sq_db_valid_q  <= 1'b0;
      cq_db_valid_q  <= 1'b0;
      qp_cmd_valid_q <= 1'b0;
    end else begin
      case (wr_phase_q)
        WrIdle: begin
          if (wr_launch) begin
            wr_phase_q     <= (wr_kind == KindQpCmd) ? WrQp : WrDoorbell;
            sq_db_valid_q  <= wr_kind == KindSqDb;
            cq_db_valid_q  <= wr_kind == KindCqDb;
            qp_cmd_valid_q <= wr_kind == KindQpCmd;
          end
        end
        WrDoorbell: begin
          if (wr_done_o) begin
            wr_phase_q    <= WrIdle;
            sq_db_valid_q <= 1'b0;
            cq_db_valid_q <= 1'b0;
          end
        end
        default: begin
          if (qp_cmd_done_i) begin
            wr_phase_q     <= WrIdle;
            qp_cmd_valid_q <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_launch) begin
      sq_db_q  <= '{qp: QpW'(wr_data_i[31:16]), producer: wr_data_i[15:0]};
      cq_db_q  <= '{cq: CqW'(wr_data_i[31:16]), consumer: wr_data_i[15:0]};
      qp_cmd_q <= '{qp: QpW'(wr_data_i[15:0]), target: qp_state_e'(wr_data_i[QpCmdOpLsb+:2])};
    end
  end

  assign sq_db_valid_o = sq_db_valid_q;
  assign sq_db_o = sq_db_q;
  assign cq_db_valid_o = cq_db_valid_q;
  assign cq_db_o = cq_db_q;
  assign qp_cmd_valid_o = qp_cmd_valid_q;
  assign qp_cmd_o = qp_cmd_q;

  // plain registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q                 <= '0;
      glb_q.plane_enable        <= NumPlanes'(PlaneEnableReset);
      glb_q.tx_enable           <= 1'b0;
      glb_q.rx_enable           <= 1'b0;
      glb_q.dscp_data           <= DscpDataReset;
      glb_q.dscp_rtx            <= DscpRtxReset;
      glb_q.dscp_ctrl           <= DscpCtrlReset;
      glb_q.dscp_trim           <= DscpTrimReset;
      glb_q.qpn_base            <= QpnBaseReset;
      glb_q.tick_cycles         <= TickCyclesReset;
      glb_q.sack_pkt_thresh     <= SackPktThreshReset;
      glb_q.sack_byte_thresh_kb <= SackByteThreshKbReset;
      glb_q.sack_timeout        <= SackTimeoutReset;
      glb_q.ack_timeout_linear  <= AckTimeoutLinearReset;
      glb_q.ack_timeout_cap     <= AckTimeoutCapReset;
      glb_q.mpr_reserve_blocks  <= MprReserveBlocksReset;
      glb_q.mpr_idle_ticks      <= MprIdleTicksReset;
      glb_q.egress_high_mark    <= EgressHighMarkReset;
      glb_q.hop_limit           <= HopLimitReset;
      local_addr_q              <= '0;
      state_index_q             <= '0;
      irq_enable_q              <= 1'b0;
    end else if (plain_we) begin
      if (is_plane_addr(wr_addr_i[AxilAddrW-1:2])) begin
        case (wr_addr_i[4:2])
          3'd0: local_addr_q[wr_plane].mac[31:0] <= wr_merged;
          3'd1: local_addr_q[wr_plane].mac[47:32] <= wr_merged[15:0];
          3'd2: local_addr_q[wr_plane].gid[31:0] <= wr_merged;
          3'd3: local_addr_q[wr_plane].gid[63:32] <= wr_merged;
          3'd4: local_addr_q[wr_plane].gid[95:64] <= wr_merged;
          default: local_addr_q[wr_plane].gid[127:96] <= wr_merged;
        endcase
      end else begin
        case (wr_addr_i)
          RegScratch:        scratch_q <= wr_merged;
          RegGlbEnable: begin
            glb_q.tx_enable    <= wr_merged[0];
            glb_q.rx_enable    <= wr_merged[1];
            glb_q.plane_enable <= wr_merged[8+:NumPlanes];
          end
          RegGlbDscp: begin
            glb_q.dscp_data <= wr_merged[0+:DscpW];
            glb_q.dscp_rtx  <= wr_merged[8+:DscpW];
            glb_q.dscp_ctrl <= wr_merged[16+:DscpW];
            glb_q.dscp_trim <= wr_merged[24+:DscpW];
          end
          RegGlbQpnBase:     glb_q.qpn_base <= wr_merged[QpnW-1:0];
          RegGlbTick:        glb_q.tick_cycles <= wr_merged[15:0];
          RegGlbSack: begin
            glb_q.sack_pkt_thresh     <= wr_merged[7:0];
            glb_q.sack_byte_thresh_kb <= wr_merged[31:16];
          end
          RegGlbSackTimeout: glb_q.sack_timeout <= wr_merged[15:0];
          RegGlbAckTimeout: begin
            glb_q.ack_timeout_linear <= wr_merged[7:0];
            glb_q.ack_timeout_cap    <= wr_merged[31:16];
          end
          RegGlbMpr: begin
            glb_q.mpr_reserve_blocks <= wr_merged[7:0];
            glb_q.mpr_idle_ticks     <= wr_merged[31:16];
          end
          RegGlbEgress:      glb_q.egress_high_mark <= wr_merged[7:0];
          RegGlbHopLimit:    glb_q.hop_limit <= wr_merged[7:0];
          RegQpStateIndex:   state_index_q <= wr_merged[QpW-1:0];
          RegEvtIrqEnable:   irq_enable_q <= wr_merged[0];
          default:           ;
        endcase
      end
    end
  end

  assign glb_o = glb_q;
  assign local_addr_o = local_addr_q;
  assign irq_enable_o = irq_enable_q;

  // free-running timestamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign now_o   = now_q;

  // read decode
  assign rd_kind = classify(rd_addr_i);

  always_comb begin
    rd_value = plain_value(rd_addr_i, scratch_q, glb_q, local_addr_q, state_index_q, irq_enable_q);
    if (rd_kind == KindStage) begin
      rd_value = tbl_stage_i[rd_addr_i[2+:$clog2(TblWords)]];
    end else begin
      case (rd_addr_i)
        RegId: rd_value = IdValue;
        RegVersion: rd_value = VersionValue;
        RegNow: rd_value = now_q;
        RegPlaneStatus: rd_value = AxilDataW'(plane_up_i);
        RegConstPlanes: rd_value = NumPlanes;
        RegConstDpWidth: rd_value = DpW;
        RegConstQps: rd_value = NumQp;
        RegConstBlocks: rd_value = NumBlocks;
        RegConstIftEntries: rd_value = IftEntries;
        RegConstMsgEntries: rd_value = MsgEntries;
        RegConstCqs: rd_value = NumCq;
        RegConstPeers: rd_value = NumPeers;
        RegTblIndex: rd_value = AxilDataW'(tbl_index_i);
        RegTblCmd: rd_value = tbl_cmd_i;
        RegTblStatus: rd_value = AxilDataW'({tbl_error_i, tbl_busy_i});
        RegEvtData: rd_value = evt_head_valid_i ? evt_head_i : '0;
        RegEvtCount: rd_value = AxilDataW'(evt_count_i);
        RegEvtStatus: rd_value = AxilDataW'(evt_overflow_i);
        default: ;
      endcase
    end
  end

  assign state_rd_req_o = rd_phase_q == RdIdle && rd_valid_i && rd_addr_i == RegQpState;
  assign state_rd_qp_o  = state_index_q;

  always_comb begin
    rd_done_o = 1'b0;
    rd_data_o = rd_value;
    rd_resp_o = RespOkay;
    if (rd_phase_q == RdState) begin
      rd_done_o = state_rd_valid_i;
      rd_data_o = AxilDataW'(state_rd_i);
    end else if (rd_valid_i && !state_rd_req_o) begin
      rd_done_o = 1'b1;
      rd_resp_o = (rd_kind == KindDecerr) ? RespDecerr : RespOkay;
      rd_data_o = (rd_kind == KindDecerr) ? '0 : rd_value;
    end
  end

  assign evt_pop_o = rd_phase_q == RdIdle && rd_valid_i && rd_kind == KindReadOnly &&
      rd_addr_i == RegEvtData && evt_head_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_phase_q <= RdIdle;
    end else if (rd_phase_q == RdIdle && state_rd_gnt_i) begin
      rd_phase_q <= RdState;
    end else if (rd_phase_q == RdState && state_rd_valid_i) begin
      rd_phase_q <= RdIdle;
    end
  end

  assign write_error_o = wr_done_o && wr_resp_o != RespOkay;
  assign read_error_o  = rd_done_o && rd_resp_o != RespOkay;

  `LUG_ASSERT_HANDSHAKE(sq_db_hold, sq_db_valid_o, sq_db_ready_i, sq_db_o)
  `LUG_ASSERT_HANDSHAKE(cq_db_hold, cq_db_valid_o, cq_db_ready_i, cq_db_o)
  `LUG_ASSERT_HANDSHAKE(qp_cmd_hold, qp_cmd_valid_o, qp_cmd_done_i, qp_cmd_o)
  `LUG_ASSERT_ONEHOT0(one_action, {sq_db_valid_q, cq_db_valid_q, qp_cmd_valid_q})
  `LUG_ASSERT(state_data_expected, state_rd_valid_i |-> rd_phase_q == RdState)
  `LUG_ASSERT(write_held, wr_valid_i && !wr_done_o |=> wr_valid_i && $stable
                          ({wr_addr_i, wr_data_i, wr_strb_i}))
  `LUG_ASSERT(read_held, rd_valid_i && !rd_done_o |=> rd_valid_i && $stable(rd_addr_i))
  `LUG_COVER(
      doorbell_waits_table,
      wr_valid_i && wr_phase_q == WrIdle && tbl_busy_i && wr_kind inside {KindQpCmd, KindSqDb, KindCqDb})
  `LUG_COVER(doorbell_backpressure, sq_db_valid_o && !sq_db_ready_i)

endmodule
