package lug_framer_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  // frame geometry
  localparam int unsigned HdrMaxBytes = DataHdrTsBytes + ImmBytes;
  localparam int unsigned HdrLenW = $clog2(HdrMaxBytes + 1);
  localparam int unsigned HdrBeats = (HdrMaxBytes + DpBytes - 1) / DpBytes;
  localparam int unsigned HdrLaneW = HdrBeats * DpW;
  localparam int unsigned HdrBits = HdrMaxBytes * 8;
  localparam int unsigned MaxFrameBytes = HdrMaxBytes + MaxMtu + IcrcBytes;
  localparam int unsigned FrameLenW = $clog2(MaxFrameBytes + 1);
  localparam int unsigned MaxBeats = (MaxFrameBytes + DpBytes - 1) / DpBytes;
  localparam int unsigned BeatIdxW = $clog2(MaxBeats);
  localparam int unsigned LineBytesW = DpByteW + 1;

  // control frames and the plane side
  localparam int unsigned CtrlFrameW = CtrlFrameBytes * 8;
  localparam int unsigned CtrlLenW = $clog2(CtrlFrameBytes + 1);
  localparam int unsigned CtrlHdrBytes = ExtOffset;
  localparam int unsigned SubBeats = DpW / PlaneW;
  localparam int unsigned SubIdxW = (SubBeats > 1) ? $clog2(SubBeats) : 1;
  localparam int unsigned CtrlSubBeats = CtrlFrameW / PlaneW;
  localparam int unsigned CtrlSubIdxW = $clog2(CtrlSubBeats);
  localparam int unsigned PlaneByteW = $clog2(PlaneBytes);
  localparam int unsigned PlaneSelW = (NumPlanes > 1) ? $clog2(NumPlanes) : 1;

  // queue sizes; the command queue holds as many packets as there are
  // payload reads outstanding
  localparam int unsigned CmdQueueDepth = ReadTags;
  localparam int unsigned EgressBytes = 8192;
  localparam int unsigned EgressLines = EgressBytes / DpBytes;
  localparam int unsigned EgressCountW = $clog2(EgressLines + 1);
  localparam int unsigned HighMarkUnit = 64;
  localparam int unsigned BacklogW = $clog2((CmdQueueDepth + 16) * MaxBeats + EgressLines + 1);
  localparam int unsigned CtrlQueueDepth = 2;
  localparam int unsigned CtrlCountW = $clog2(CtrlQueueDepth + 1);
  localparam int unsigned RdDescDepth = 4;
  localparam int unsigned BeatDescDepth = 4;
  localparam int unsigned DescCountW = $clog2(BeatDescDepth + 1);
  localparam int unsigned LineFifoDepth = 4;
  localparam int unsigned LineCountW = $clog2(LineFifoDepth + 1);

  // peer address table, four rows per peer in both builds
  localparam int unsigned PeerRows = NumPeers * 4;
  localparam int unsigned PeerRowW = $clog2(PeerRows);
  localparam int unsigned CfgAddrW = (QpW > PeerRowW) ? QpW : PeerRowW;

  typedef struct packed {
    logic [QpnW-1:0]  dest_qpn;
    logic [PeerW-1:0] peer;
    logic             ack_req_all;
  } hdr_ctx_t;

  typedef struct packed {
    logic [127:0] gid;
    logic [47:0]  mac;
  } peer_addr_t;

  typedef struct packed {
    logic                write;
    logic                peer_table;
    logic [CfgAddrW-1:0] index;
    peer_addr_t          wdata;
  } cfg_access_t;

  // lines written into the payload buffer per cycle, one per bank
  localparam int unsigned BufFillPorts = 2;

  // read sequencer work, one per data command, with the owner of its lines
  typedef struct packed {
    logic [LineW-1:0]   line;
    logic [LineW:0]     lines;
    logic               resident;
    logic               no_path;
    logic [DpByteW-1:0] rot;
    logic [QpW-1:0]     qp;
    logic               rtx;
    logic [LapW-1:0]    lap;
    logic [PsnW-1:0]    psn;
    logic [IftW-1:0]    ift;
    logic [IftGenW-1:0] gen;
  } rd_desc_t;

  // beat sequencer work, one per frame; lead is one minus the beat offset of
  // the payload's first line, so beat b meets line b + lead - 1
  typedef struct packed {
    logic [HdrBits-1:0]    hdr;
    logic [HdrLenW-1:0]    hdr_len;
    logic [DpByteW-1:0]    rot;
    logic [1:0]            lead;
    logic [LineW:0]        lines;
    logic [FrameLenW-1:0]  data_end;
    logic [BeatIdxW-1:0]   last_beat;
    logic [BeatIdxW-1:0]   crc_last_beat;
    logic [LineBytesW-1:0] crc_last_bytes;
    logic [LineBytesW-1:0] last_bytes;
    logic [PlaneIdxW-1:0]  plane;
    logic                  resident;
  } beat_desc_t;

  typedef struct packed {
    logic [DpW-1:0]        data;
    logic                  last;
    logic [LineBytesW-1:0] bytes;
    logic                  resident;
  } egress_line_t;

  typedef struct packed {
    logic [CtrlFrameW-1:0] data;
    logic [CtrlLenW-1:0]   len;
  } ctrl_frame_t;

  typedef struct packed {
    logic [PlaneW-1:0]     data;
    logic [PlaneKeepW-1:0] keep;
    logic                  last;
  } plane_beat_t;

  // pipeline states
  typedef enum logic [1:0] {
    SlotNone = 2'd0,
    SlotData = 2'd1,
    SlotCtrl = 2'd2,
    SlotCfg  = 2'd3
  } lookup_slot_e;

  typedef enum logic [1:0] {
    ModeIdle = 2'd0,
    ModeData = 2'd1,
    ModeCtrl = 2'd2,
    ModeDrop = 2'd3
  } egress_mode_e;

  typedef enum logic [1:0] {
    CfgIdle   = 2'd0,
    CfgLookup = 2'd1,
    CfgWait   = 2'd2,
    CfgAnswer = 2'd3
  } framer_cfg_state_e;

  typedef struct packed {
    logic [PlaneIdxW-1:0]  plane;
    logic [1:0]            index;
    logic                  last;
    logic [LineBytesW-1:0] bytes;
    logic                  crc_valid;
    logic                  crc_eop;
    logic                  icrc_here;
    logic                  icrc_next;
    logic [LineBytesW-1:0] icrc_offset;
    logic                  resident;
  } beat_meta_t;

  typedef struct packed {
    logic [DpW-1:0] data;
    beat_meta_t     meta;
  } delay_entry_t;

  // statistics row of one plane, 64-bit fields from bit 0 up
  typedef struct packed {
    logic [63:0] drops;
    logic [63:0] bytes;
    logic [63:0] ctrl_frames;
    logic [63:0] data_frames;
  } plane_stats_t;

  // ICRC masking over the first bytes of a frame
  localparam int unsigned IcrcMaskBytes = 128;
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;

  function automatic logic [31:0] crc_step(logic [31:0] state);
    return state[0] ? (state >> 1) ^ CrcPoly : state >> 1;
  endfunction

  function automatic logic [31:0] crc_unstep(logic [31:0] state);
    return state[31] ? ((state ^ CrcPoly) << 1) | 32'd1 : state << 1;
  endfunction

  // The CRC engine starts at the destination MAC, six bytes ahead of the
  // eight ones that open the ICRC. These six bytes are chosen to bring the
  // CRC state back to its initial value: two zeros, then four bytes that
  // undo the 32 steps that follow them.
  function automatic logic [47:0] icrc_lead();
    logic [31:0] state;
    logic [31:0] target;
    state  = '1;
    target = '1;
    for (int unsigned k = 0; k < 16; k++) begin
      state = crc_step(state);
    end
    for (int unsigned k = 0; k < 32; k++) begin
      target = crc_unstep(target);
    end
    return {state ^ target, 16'h0000};
  endfunction

  function automatic logic [IcrcMaskBytes*8-1:0] icrc_keep();
    logic [IcrcMaskBytes*8-1:0] keep;
    keep = '1;
    keep[0+:8*EthBytes] = '0;
    keep[8*Ipv6Offset+:8] = 8'hF0;
    keep[8*(Ipv6Offset+1)+:24] = '0;
    keep[8*(Ipv6Offset+7)+:8] = '0;
    keep[8*(UdpOffset+6)+:16] = '0;
    keep[8*(BthOffset+4)+:8] = '0;
    return keep;
  endfunction

  function automatic logic [IcrcMaskBytes*8-1:0] icrc_set();
    logic [IcrcMaskBytes*8-1:0] set;
    set = '0;
    set[0+:48] = icrc_lead();
    set[48+:64] = '1;
    set[8*Ipv6Offset+:8] = 8'h0F;
    set[8*(Ipv6Offset+1)+:24] = '1;
    set[8*(Ipv6Offset+7)+:8] = '1;
    set[8*(UdpOffset+6)+:16] = '1;
    set[8*(BthOffset+4)+:8] = '1;
    return set;
  endfunction

  localparam logic [IcrcMaskBytes*8-1:0] IcrcKeep = icrc_keep();
  localparam logic [IcrcMaskBytes*8-1:0] IcrcSet = icrc_set();

endpackage
