package lug_rx_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  // plane select, as wide as the plane count needs
  localparam int unsigned PlaneSelW = (NumPlanes > 1) ? $clog2(NumPlanes) : 1;

  // receive buffer: lines of one plane beat, banked so that one read returns
  // a datapath word of consecutive lines
  localparam int unsigned RxBanks = DpW / PlaneW;
  localparam int unsigned RxBankW = $clog2(RxBanks);
  localparam int unsigned RxRows = RxBufLines / RxBanks;
  localparam int unsigned RxRowW = $clog2(RxRows);
  localparam int unsigned RxLineCountW = RxBufLineW + 1;

  // read request to data, in cycles
  localparam int unsigned RxbRdLatency = 2;

  // frames holding lines, per plane
  localparam int unsigned LedgerDepth = 64;
  localparam int unsigned LedgerW = $clog2(LedgerDepth);

  // headers waiting for their ICRC result, per plane
  localparam int unsigned HdrQueueDepth = 4;
  localparam int unsigned HdrQueueW = $clog2(HdrQueueDepth);

  // frame limits
  localparam int unsigned RoceMinBytes = ExtOffset + IcrcBytes;
  localparam int unsigned FrameLenW = 16;
  localparam int unsigned BeatW = 8;

  typedef enum logic [2:0] {
    DestNone = 3'd0,
    DestDl   = 3'd1,
    DestTrk  = 3'd2,
    DestFb   = 3'd3,
    DestPath = 3'd4
  } rx_dest_e;

  // ledger fates
  typedef enum logic [1:0] {
    FatePending  = 2'd0,
    FateReleased = 2'd1,
    FateDelivery = 2'd2
  } rx_fate_e;

  // one parsed frame on its way to the merge stage
  typedef struct packed {
    rx_hdr_t            hdr;
    rx_dest_e           dest;
    logic               needs_qp;
    logic [QpnW-1:0]    dest_qp;
    logic               has_lines;
    logic [LedgerW-1:0] slot;
    logic               check_icrc;
    logic [31:0]        icrc;
  } rx_entry_t;

  // statistics row of one plane, one 32-bit counter per index
  typedef enum logic [3:0] {
    StatFrames     = 4'd0,
    StatBytes      = 4'd1,
    StatDispatched = 4'd2,
    StatTrimmed    = 4'd3,
    StatNoBuf      = 4'd4,
    StatDropMac    = 4'd5,
    StatDropForm   = 4'd6,
    StatDropIcrc   = 4'd7,
    StatDropOpcode = 4'd8,
    StatDropTrim   = 4'd9,
    StatDropQp     = 4'd10,
    StatDropFull   = 4'd11,
    StatDropQueue  = 4'd12,
    StatLinesUsed  = 4'd13
  } rx_stat_e;

  localparam int unsigned RxNumCounters = 13;
  localparam int unsigned RxStatWords = 14;

  // counter increments of one plane in one cycle
  typedef struct packed {
    logic [RxNumCounters-1:0] inc;
    logic [FrameLenW-1:0]     bytes;
  } rx_plane_evt_t;

  // extension header bytes after BTH, by opcode; zero for an unknown opcode
  function automatic logic [5:0] rx_ext_bytes(input logic [7:0] opcode, input logic tsh);
    logic [5:0] ts;
    ts = tsh ? 6'(TsethBytes) : 6'd0;
    case (opcode)
      OpWrite: return 6'(MethBytes + RethBytes) + ts;
      OpWriteImm: return 6'(MethBytes + RethBytes + ImmBytes) + ts;
      OpSack: return 6'(SethBytes + CcStateBytes);
      OpNack: return 6'(NethBytes);
      OpRprobe: return 6'(PethBytes);
      OpEpReq: return 6'(ErthBytes);
      OpEpReply: return 6'(EethBytes);
      default: return 6'd0;
    endcase
  endfunction

  function automatic logic rx_is_data(input logic [7:0] opcode);
    return opcode == OpWrite || opcode == OpWriteImm;
  endfunction

endpackage
