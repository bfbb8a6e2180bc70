package lug_ctrl_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  typedef logic [AxilAddrW-1:0] axil_addr_t;
  typedef logic [AxilDataW-1:0] axil_data_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // identification and status
  localparam axil_addr_t RegId = 16'h0000;
  localparam axil_addr_t RegVersion = 16'h0004;
  localparam axil_addr_t RegScratch = 16'h0008;
  localparam axil_addr_t RegNow = 16'h000C;
  localparam axil_addr_t RegPlaneStatus = 16'h0010;

  // build constants
  localparam axil_addr_t RegConstPlanes = 16'h0020;
  localparam axil_addr_t RegConstDpWidth = 16'h0024;
  localparam axil_addr_t RegConstQps = 16'h0028;
  localparam axil_addr_t RegConstBlocks = 16'h002C;
  localparam axil_addr_t RegConstIftEntries = 16'h0030;
  localparam axil_addr_t RegConstMsgEntries = 16'h0034;
  localparam axil_addr_t RegConstCqs = 16'h0038;
  localparam axil_addr_t RegConstPeers = 16'h003C;

  // global settings
  localparam axil_addr_t RegGlbEnable = 16'h0100;
  localparam axil_addr_t RegGlbDscp = 16'h0104;
  localparam axil_addr_t RegGlbQpnBase = 16'h0108;
  localparam axil_addr_t RegGlbTick = 16'h010C;
  localparam axil_addr_t RegGlbSack = 16'h0110;
  localparam axil_addr_t RegGlbSackTimeout = 16'h0114;
  localparam axil_addr_t RegGlbAckTimeout = 16'h0118;
  localparam axil_addr_t RegGlbMpr = 16'h011C;
  localparam axil_addr_t RegGlbEgress = 16'h0120;
  localparam axil_addr_t RegGlbHopLimit = 16'h0124;

  // local plane addresses, one 32-byte slot per plane
  localparam axil_addr_t RegPlaneAddrBase = 16'h0200;
  localparam int unsigned PlaneAddrWords = 6;

  // table access
  localparam axil_addr_t RegTblData = 16'h0400;
  localparam axil_addr_t RegTblIndex = 16'h0440;
  localparam axil_addr_t RegTblCmd = 16'h0444;
  localparam axil_addr_t RegTblStatus = 16'h0448;
  localparam int unsigned TblWords = CfgRowW / AxilDataW;

  // qp state
  localparam axil_addr_t RegQpCmd = 16'h0500;
  localparam axil_addr_t RegQpStateIndex = 16'h0504;
  localparam axil_addr_t RegQpState = 16'h0508;

  // event queue
  localparam axil_addr_t RegEvtData = 16'h0600;
  localparam axil_addr_t RegEvtCount = 16'h0604;
  localparam axil_addr_t RegEvtStatus = 16'h0608;
  localparam axil_addr_t RegEvtIrqEnable = 16'h060C;

  // doorbells
  localparam axil_addr_t RegSqDb = 16'h0700;
  localparam axil_addr_t RegCqDb = 16'h0704;

  // fixed values
  localparam axil_data_t IdValue = 32'h4C55_4752;
  localparam axil_data_t VersionValue = 32'h0001_0000;

  // reset values of the global settings
  localparam logic [DscpW-1:0] DscpDataReset = 6'd10;
  localparam logic [DscpW-1:0] DscpRtxReset = 6'd12;
  localparam logic [DscpW-1:0] DscpCtrlReset = 6'd46;
  localparam logic [DscpW-1:0] DscpTrimReset = 6'd8;
  localparam logic [QpnW-1:0] QpnBaseReset = 24'h000100;
  localparam logic [15:0] TickCyclesReset = 16'd425;
  localparam logic [7:0] SackPktThreshReset = 8'd16;
  localparam logic [15:0] SackByteThreshKbReset = 16'd64;
  // 3,000 cycles with four planes and 6,000 with two, so that SACKs take the
  // same share of either build's wire
  localparam logic [15:0] SackTimeoutReset = 16'(12_000 / NumPlanes);
  localparam logic [7:0] AckTimeoutLinearReset = 8'd4;
  localparam logic [15:0] AckTimeoutCapReset = 16'd1024;
  localparam logic [7:0] MprReserveBlocksReset = 8'd16;
  localparam logic [15:0] MprIdleTicksReset = 16'd64;
  localparam logic [7:0] EgressHighMarkReset = 8'd16;
  localparam logic [7:0] HopLimitReset = 8'd64;

  // table command word
  localparam int unsigned TblCmdGoBit = 0;
  localparam int unsigned TblCmdWriteBit = 1;
  localparam int unsigned TblCmdUnitLsb = 4;
  localparam int unsigned TblCmdTableLsb = 8;

  // qp command word
  localparam int unsigned QpCmdOpLsb = 16;

  // controller statistics, row 0 of TblStats on UnitCtrl
  localparam int unsigned NumCtrlStats = 4;
  localparam int unsigned StatWriteErrors = 0;
  localparam int unsigned StatReadErrors = 1;
  localparam int unsigned StatErrDropped = 2;
  localparam int unsigned StatEvtDropped = 3;

  // event queue
  localparam int unsigned EvtDepth = 64;
  localparam int unsigned EvtCountW = $clog2(EvtDepth + 1);

  // qp state ram: sixteen 2-bit states per 32-bit row
  localparam int unsigned QpPerRow = 16;
  localparam int unsigned QpSlotW = $clog2(QpPerRow);
  localparam int unsigned QpRows = NumQp / QpPerRow;
  localparam int unsigned QpRowW = $clog2(QpRows);

  typedef struct packed {
    logic [QpW-1:0] qp;
    qp_state_e      target;
  } qp_cmd_t;

  // starting PSNs, words 13 and 14 of TblQpc
  localparam int unsigned QpcTxPsnWord = 13;
  localparam int unsigned QpcRxPsnWord = 14;

  typedef struct packed {
    logic [PsnW-1:0] rx;
    logic [PsnW-1:0] tx;
  } qp_psn_t;

endpackage
