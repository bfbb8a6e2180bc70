package lug_pkg;

  import lug_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // wire format
  // ---------------------------------------------------------------------------

  // Every header struct is in wire order: the most significant byte of the
  // struct is the first byte on the wire. Plane beats carry the first byte in
  // tdata[7:0], so a header is byte-reversed when it is placed on a beat.

  localparam logic [15:0] EthTypeIpv6 = 16'h86DD;
  localparam logic [7:0] IpNextUdp = 8'd17;
  localparam logic [15:0] UdpPortRoce = 16'd4791;
  localparam logic [15:0] DefaultPkey = 16'hFFFF;
  localparam logic [QpnW-1:0] EndpointQpn = 24'h000002;

  localparam int unsigned EthBytes = 14;
  localparam int unsigned Ipv6Bytes = 40;
  localparam int unsigned UdpBytes = 8;
  localparam int unsigned BthBytes = 12;
  localparam int unsigned MethBytes = 8;
  localparam int unsigned TsethBytes = 8;
  localparam int unsigned RethBytes = 16;
  localparam int unsigned ImmBytes = 4;
  localparam int unsigned SethBytes = 24;
  localparam int unsigned CcStateBytes = 20;
  localparam int unsigned NethBytes = 8;
  localparam int unsigned PethBytes = 8;
  localparam int unsigned ErthBytes = 16;
  localparam int unsigned EethBytes = 16;
  localparam int unsigned IcrcBytes = 4;

  // offsets of the fixed headers from the frame start
  localparam int unsigned Ipv6Offset = EthBytes;
  localparam int unsigned UdpOffset = Ipv6Offset + Ipv6Bytes;
  localparam int unsigned BthOffset = UdpOffset + UdpBytes;
  localparam int unsigned ExtOffset = BthOffset + BthBytes;

  // data header stack without and with TSETH, before any ImmDt
  localparam int unsigned DataHdrBytes = ExtOffset + MethBytes + RethBytes;
  localparam int unsigned DataHdrTsBytes = DataHdrBytes + TsethBytes;

  // extension header space carried in descriptors and control requests
  localparam int unsigned ExtHdrBytes = SethBytes + CcStateBytes;
  localparam int unsigned ExtHdrW = ExtHdrBytes * 8;

  typedef enum logic [7:0] {
    OpWrite    = 8'hC0,
    OpWriteImm = 8'hC1,
    OpSack     = 8'hC8,
    OpNack     = 8'hC9,
    OpRprobe   = 8'hCA,
    OpEpReq    = 8'hD0,
    OpEpReply  = 8'hD1
  } opcode_e;

  typedef enum logic [3:0] {
    NackNone      = 4'd0,
    NackTrimmed   = 4'd1,
    NackResource  = 4'd2,
    NackAccess    = 4'd3,
    NackRemoteErr = 4'd4
  } nack_reason_e;

  typedef enum logic [7:0] {
    EpPathProbe  = 8'd1,
    EpPortStatus = 8'd2
  } ep_op_e;

  typedef enum logic [1:0] {
    ClassData = 2'd0,
    ClassRtx  = 2'd1,
    ClassCtrl = 2'd2,
    ClassTrim = 2'd3
  } dscp_class_e;

  typedef struct packed {
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [15:0] ethertype;
  } eth_hdr_t;

  typedef struct packed {
    logic [3:0]   version;
    logic [5:0]   dscp;
    logic [1:0]   ecn;
    logic [19:0]  flow_label;
    logic [15:0]  payload_len;
    logic [7:0]   next_hdr;
    logic [7:0]   hop_limit;
    logic [127:0] src_gid;
    logic [127:0] dst_gid;
  } ipv6_hdr_t;

  typedef struct packed {
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [15:0] length;
    logic [15:0] checksum;
  } udp_hdr_t;

  // rtx and tsh sit in the reserved bits after AckReq, which the ICRC covers
  typedef struct packed {
    logic [7:0]      opcode;
    logic            se;
    logic            mig;
    logic [1:0]      pad;
    logic [3:0]      tver;
    logic [15:0]     pkey;
    logic            fecn;
    logic            becn;
    logic [5:0]      resv6;
    logic [QpnW-1:0] dest_qp;
    logic            ack_req;
    logic            rtx;
    logic            tsh;
    logic [4:0]      resv5;
    logic [PsnW-1:0] psn;
  } bth_t;

  typedef struct packed {
    logic [PsnW-1:0]     last_psn;
    logic [AttemptW-1:0] attempt;
    logic                first;
    logic                last;
    logic [1:0]          resv2;
    logic [ImmMsnW-1:0]  imm_msn;
    logic [1:0]          resv2b;
    logic [PathW-1:0]    path;
    logic [7:0]          resv8;
  } meth_t;

  typedef struct packed {
    logic [TsW-1:0] ts;
    logic [31:0]    resv32;
  } tseth_t;

  typedef struct packed {
    logic [63:0] va;
    logic [31:0] rkey;
    logic [31:0] dma_len;
  } reth_t;

  typedef struct packed {
    logic [PsnW-1:0]     cum_ack;
    logic [7:0]          mpr_blocks;
    logic [PsnW-1:0]     placed_psn;
    logic [7:0]          resv8a;
    logic [PsnW-1:0]     bitmap_base;
    logic [7:0]          resv8b;
    logic [63:0]         bitmap;
    logic [15:0]         imm_limit;
    logic [SackSeqW-1:0] sack_seq;
  } seth_t;

  typedef struct packed {
    logic [15:0]    ecn_count;
    logic [15:0]    pkt_count;
    logic [31:0]    rx_bytes;
    logic [EvW-1:0]   ev;
    logic [7:0]       bp_level;
    logic             ev_marked;
    logic             resv1;
    logic [PathW-1:0] path;
    logic [TsW-1:0]   ts;
    logic [TsW-1:0]   service_time;
  } cc_state_t;

  typedef struct packed {
    logic [PsnW-1:0]     psn;
    logic [7:0]          resv8a;
    nack_reason_e        reason;
    logic [AttemptW-1:0] attempt;
    logic [EvW-1:0]      ev;
    logic [7:0]          resv8b;
  } neth_t;

  typedef struct packed {
    logic [15:0]    probe_seq;
    logic [15:0]    resv16;
    logic [TsW-1:0] ts;
  } peth_t;

  typedef struct packed {
    ep_op_e         op;
    logic [7:0]     port_mask;
    logic [15:0]    seq;
    logic [EvW-1:0] ev;
    logic [15:0]    resv16;
    logic [TsW-1:0] ts;
    logic [31:0]    resv32;
  } erth_t;

  typedef struct packed {
    ep_op_e         op;
    logic [7:0]     status;
    logic [15:0]    seq;
    logic [EvW-1:0] ev;
    logic [7:0]     port_mask;
    logic [7:0]     resv8;
    logic [TsW-1:0] ts;
    logic [TsW-1:0] service_time;
  } eeth_t;

  // ---------------------------------------------------------------------------
  // host memory formats
  // ---------------------------------------------------------------------------

  localparam int unsigned WqeBytes = 64;
  localparam int unsigned CqeBytes = 32;

  typedef enum logic [7:0] {
    WqeWrite    = 8'h01,
    WqeWriteImm = 8'h02
  } wqe_op_e;

  // one 64-byte send queue entry, least significant byte first in memory
  typedef struct packed {
    logic [159:0] resv160;
    logic [31:0]  imm_data;
    logic [31:0]  rkey;
    logic [63:0]  remote_va;
    logic [31:0]  length;
    logic [31:0]  resv32;
    logic [63:0]  local_addr;
    logic [63:0]  wr_id;
    logic [7:0]   flags;
    logic [15:0]  resv16;
    wqe_op_e      opcode;
  } wqe_t;

  typedef enum logic [7:0] {
    CqeStatusOk         = 8'h00,
    CqeStatusRetryExc   = 8'h01,
    CqeStatusRnrExc     = 8'h02,
    CqeStatusRemAccess  = 8'h03,
    CqeStatusRemOp      = 8'h04,
    CqeStatusLocalWqe   = 8'h05,
    CqeStatusLocalRead  = 8'h06,
    CqeStatusLocalWrite = 8'h07,
    CqeStatusFlush      = 8'h08,
    CqeStatusCqOverflow = 8'h09
  } cqe_status_e;

  typedef enum logic [7:0] {
    CqeReqWrite    = 8'h01,
    CqeReqWriteImm = 8'h02,
    CqeRespImm     = 8'h81
  } cqe_kind_e;

  // one 32-byte completion entry, least significant byte first in memory;
  // phase flips on every pass over the ring
  typedef struct packed {
    logic [63:0]     resv64;
    logic [31:0]     imm_data;
    logic [31:0]     byte_len;
    logic [63:0]     wr_id;
    logic [15:0]     sq_index;
    logic [QpnW-1:0] qpn;
    cqe_status_e     status;
    cqe_kind_e       kind;
    logic [6:0]      resv7;
    logic            phase;
  } cqe_t;

  // ---------------------------------------------------------------------------
  // QP and path state
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    QpReset = 2'd0,
    QpReady = 2'd1,
    QpError = 2'd2
  } qp_state_e;

  typedef enum logic [1:0] {
    PathGood       = 2'd0,
    PathSkip       = 2'd1,
    PathDenied     = 2'd2,
    PathAssumedBad = 2'd3
  } path_state_e;

  typedef enum logic [1:0] {
    Mtu1024 = 2'd0,
    Mtu2048 = 2'd1,
    Mtu4096 = 2'd2
  } mtu_e;

  typedef enum logic [4:0] {
    ErrNone        = 5'd0,
    ErrRetryExc    = 5'd1,
    ErrRnrExc      = 5'd2,
    ErrRemAccess   = 5'd3,
    ErrRemOp       = 5'd4,
    ErrLocalWqe    = 5'd5,
    ErrWqeRead     = 5'd6,
    ErrPayloadRead = 5'd7,
    ErrPlacement   = 5'd8,
    ErrCqOverflow  = 5'd9,
    ErrHost        = 5'd10
  } err_code_e;

  // QP context as software writes it: sixteen 32-bit words, word 0 in the
  // least significant bits; every unit keeps the fields it uses
  typedef struct packed {
    logic [31:0] resv_w15;
    logic [7:0]  resv_w14;
    logic [23:0] rx_start_psn;
    logic [7:0]  resv_w13;
    logic [23:0] tx_start_psn;
    logic [15:0] init_window_kb;
    logic [7:0]  resv_w12;
    logic [7:0]  resource_retry_limit;
    logic [15:0] ack_timeout;
    logic [15:0] pkt_timeout;
    logic [31:0] rx_rkey;
    logic [31:0] rx_len;
    logic [63:0] rx_base;
    logic [15:0] quantum;
    logic [3:0]  resv_w6b;
    logic [3:0]  imm_ring_log2;
    logic [2:0]  resv_w6a;
    logic [4:0]  mpr_max_blocks;
    logic [15:0] imm_ring_base;
    logic [15:0] resp_cq;
    logic [15:0] req_cq;
    logic [11:0] resv_w4;
    logic [3:0]  sq_log2;
    logic [63:0] sq_base;
    logic [3:0]  retry_limit;
    logic [3:0]  cc_profile;
    logic [2:0]  resv_w1;
    logic [4:0]  path_profile;
    logic [15:0] peer;
    logic [1:0]  resv_w0b;
    logic        ack_req_all;
    logic        pkt_timer_en;
    logic [1:0]  resv_w0a;
    mtu_e        mtu;
    logic [23:0] dest_qpn;
  } qpc_t;

  // ---------------------------------------------------------------------------
  // configuration bus
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    UnitCtrl     = 4'd0,
    UnitWork     = 4'd1,
    UnitSched    = 4'd2,
    UnitFetch    = 4'd3,
    UnitFramer   = 4'd4,
    UnitPath     = 4'd5,
    UnitTracker  = 4'd6,
    UnitCc       = 4'd7,
    UnitRx       = 4'd8,
    UnitDeliver  = 4'd9,
    UnitFeedback = 4'd10,
    UnitAll      = 4'd15
  } unit_e;

  localparam int unsigned NumUnits = 11;

  // table identifiers; TblQpc is written to every unit at once
  localparam logic [CfgTableW-1:0] TblQpc = 8'h00;
  localparam logic [CfgTableW-1:0] TblStats = 8'h01;
  localparam logic [CfgTableW-1:0] TblPathProfile = 8'h10;
  localparam logic [CfgTableW-1:0] TblPathState = 8'h11;
  localparam logic [CfgTableW-1:0] TblPeerGid = 8'h12;
  localparam logic [CfgTableW-1:0] TblPeerMask = 8'h13;
  localparam logic [CfgTableW-1:0] TblCcProfile = 8'h20;
  localparam logic [CfgTableW-1:0] TblPeerAddr = 8'h30;
  localparam logic [CfgTableW-1:0] TblCqCtx = 8'h40;
  localparam logic [CfgTableW-1:0] TblSqCtx = 8'h41;

  // one row per request; a write carries the whole row
  typedef struct packed {
    unit_e                unit;
    logic                 write;
    logic [CfgTableW-1:0] table_id;
    logic [CfgIndexW-1:0] index;
    logic [CfgRowW-1:0]   wdata;
  } cfg_req_t;

  typedef struct packed {
    logic               err;
    logic [CfgRowW-1:0] rdata;
  } cfg_rsp_t;

  // global settings, held in control registers and wired to every unit
  typedef struct packed {
    logic [NumPlanes-1:0] plane_enable;
    logic                 tx_enable;
    logic                 rx_enable;
    logic [DscpW-1:0]     dscp_data;
    logic [DscpW-1:0]     dscp_rtx;
    logic [DscpW-1:0]     dscp_ctrl;
    logic [DscpW-1:0]     dscp_trim;
    logic [QpnW-1:0]      qpn_base;
    logic [15:0]          tick_cycles;
    logic [7:0]           sack_pkt_thresh;
    logic [15:0]          sack_byte_thresh_kb;
    logic [15:0]          sack_timeout;
    logic [7:0]           ack_timeout_linear;
    logic [15:0]          ack_timeout_cap;
    logic [7:0]           mpr_reserve_blocks;
    logic [15:0]          mpr_idle_ticks;
    logic [7:0]           egress_high_mark;
    logic [7:0]           hop_limit;
  } glb_cfg_t;

  // doorbells, from the control interface to the work engine
  typedef struct packed {
    logic [QpW-1:0] qp;
    logic [15:0]    producer;
  } sq_db_t;

  typedef struct packed {
    logic [CqW-1:0] cq;
    logic [15:0]    consumer;
  } cq_db_t;

  // local address of one plane
  typedef struct packed {
    logic [47:0]  mac;
    logic [127:0] gid;
  } plane_addr_t;

  // ---------------------------------------------------------------------------
  // QP state, errors and events
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [QpW-1:0] qp;
    qp_state_e      state;
    err_code_e      code;
    logic [PsnW-1:0] tx_psn;
    logic [PsnW-1:0] rx_psn;
  } qp_state_evt_t;

  typedef struct packed {
    logic [QpW-1:0] qp;
    err_code_e      code;
  } err_req_t;

  // sources of error requests and controller events
  localparam int unsigned ErrSrcWork = 0;
  localparam int unsigned ErrSrcFetch = 1;
  localparam int unsigned ErrSrcTracker = 2;
  localparam int unsigned ErrSrcDeliver = 3;
  localparam int unsigned NumErrSrcs = 4;

  localparam int unsigned EvtSrcWork = 0;
  localparam int unsigned EvtSrcPath = 1;
  localparam int unsigned NumEvtSrcs = 2;

  // payload buffer read latency seen by the framer
  localparam int unsigned BufRdLatency = 2;

  typedef enum logic [3:0] {
    EvtQpError    = 4'd1,
    EvtQpFlushed  = 4'd2,
    EvtCqError    = 4'd3,
    EvtPlaneDown  = 4'd4,
    EvtPlaneUp    = 4'd5,
    EvtPortStatus = 4'd6,
    EvtPathBad    = 4'd7,
    EvtPathGood   = 4'd8,
    EvtPeerMiss   = 4'd9
  } evt_code_e;

  typedef struct packed {
    evt_code_e   code;
    logic [11:0] info;
    logic [15:0] index;
  } evt_t;

  // ---------------------------------------------------------------------------
  // transmit side
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    GateWork   = 2'd0,
    GateWindow = 2'd1,
    GatePacer  = 2'd2,
    GatePath   = 2'd3
  } gate_e;

  typedef struct packed {
    logic [QpW-1:0] qp;
    gate_e          gate;
    logic           open;
  } gate_evt_t;

  // has-work gate from the work engine; head names the first message not yet
  // committed when the gate opens
  typedef struct packed {
    logic [QpW-1:0]  qp;
    logic            open;
    logic [MsgW-1:0] head;
  } work_evt_t;

  // message table entry, owned by the work engine
  typedef struct packed {
    logic [AxiAddrW-1:0] local_addr;
    logic [63:0]         remote_va;
    logic [31:0]         rkey;
    logic [MsgLenW-1:0]  len;
    logic                imm;
    logic [31:0]         imm_data;
    logic                next_valid;
    logic [MsgW-1:0]     next;
  } msg_t;

  typedef struct packed {
    logic [QpW-1:0]  qp;
    logic [MsgW-1:0] msg;
  } msg_rd_req_t;

  // scheduler to work engine: every packet of the message is committed
  typedef struct packed {
    logic [QpW-1:0]     qp;
    logic [MsgW-1:0]    msg;
    logic [PsnW-1:0]    first_psn;
    logic [PsnW-1:0]    last_psn;
    logic               imm;
    logic [ImmMsnW-1:0] imm_msn;
  } msg_done_t;

  typedef enum logic [1:0] {
    CmdData    = 2'd0,
    CmdRtx     = 2'd1,
    CmdErr     = 2'd2,
    CmdRelease = 2'd3
  } cmd_kind_e;

  // one packet decision, from the scheduler's commit onwards; the path
  // manager fills the path fields, everything else is fixed at commit
  typedef struct packed {
    cmd_kind_e            kind;
    logic [QpW-1:0]       qp;
    logic [PsnW-1:0]      psn;
    logic [PsnW-1:0]      last_psn;
    logic                 first;
    logic                 last;
    logic                 imm;
    logic [31:0]          imm_data;
    logic [ImmMsnW-1:0]   imm_msn;
    logic [MsgW-1:0]      msg;
    logic [MsgLenW-1:0]   offset;
    logic [AxiAddrW-1:0]  local_addr;
    logic [63:0]          remote_va;
    logic [31:0]          rkey;
    logic [MsgLenW-1:0]   msg_len;
    logic [PktLenW-1:0]   len;
    logic [AttemptW-1:0]  attempt;
    logic [IftW-1:0]      ift;
    logic [IftGenW-1:0]   gen;
    logic                 new_block;
    logic                 resident;
    logic [LineW-1:0]     line;
    logic [LapW-1:0]      lap;
    logic [LineW:0]       lines;
    logic [TsW-1:0]       ts;
    logic                 avoid_valid;
    logic [PathW-1:0]     avoid_path;
    logic                 no_path;
    logic [PathW-1:0]     path;
    logic [EvW-1:0]       ev;
    logic [PlaneIdxW-1:0] plane;
  } tx_cmd_t;

  // framer to scheduler and tracker: a packet's last payload line was read,
  // so its first line now holds this owner
  typedef struct packed {
    logic [QpW-1:0]     qp;
    logic               rtx;
    logic [LineW-1:0]   line;
    logic [LapW-1:0]    lap;
    logic [PsnW-1:0]    psn;
    logic [IftW-1:0]    ift;
    logic [IftGenW-1:0] gen;
  } line_tag_t;

  // tracker to scheduler: an in-flight entry as it is now
  typedef struct packed {
    logic               live;
    logic [IftGenW-1:0] gen;
    logic [PsnW-1:0]    psn;
  } ift_state_t;

  // retransmit offered by the tracker to the scheduler
  typedef struct packed {
    logic [QpW-1:0]      qp;
    logic [PsnW-1:0]     psn;
    logic [PsnW-1:0]     last_psn;
    logic                first;
    logic                last;
    logic [IftW-1:0]     ift;
    logic [IftGenW-1:0]  gen;
    logic [MsgW-1:0]     msg;
    logic [MsgLenW-1:0]  offset;
    logic [PktLenW-1:0]  len;
    logic [AttemptW-1:0] attempt;
    logic [PathW-1:0]    orig_path;
    logic [LineW-1:0]    line;
    logic [LapW-1:0]     lap;
    logic [ImmMsnW-1:0]  imm_msn;
  } retx_t;

  // tracker to scheduler: the QP's edge and WriteIMM limit as last applied
  typedef struct packed {
    logic [QpW-1:0]  qp;
    logic [PsnW-1:0] edge_psn;
    logic [15:0]     imm_limit;
  } edge_evt_t;

  // tracker to scheduler: the QP's last block may go once the scheduler
  // confirms it has committed nothing new
  typedef struct packed {
    logic [QpW-1:0]  qp;
    logic [PsnW-1:0] next_psn;
  } release_req_t;

  // control frame request; ext holds the extension headers of the kind, most
  // significant bytes first
  typedef enum logic [2:0] {
    CtrlSack    = 3'd0,
    CtrlNack    = 3'd1,
    CtrlRprobe  = 3'd2,
    CtrlEpReq   = 3'd3,
    CtrlEpReply = 3'd4
  } ctrl_kind_e;

  typedef struct packed {
    ctrl_kind_e           kind;
    logic [QpW-1:0]       qp;
    logic [PlaneIdxW-1:0] plane;
    logic [EvW-1:0]       ev;
    logic [PsnW-1:0]      psn;
    logic                 to_peer;
    logic [PeerW-1:0]     peer;
    logic                 swap;
    logic [47:0]          dst_mac;
    logic [127:0]         dst_gid;
    logic [QpnW-1:0]      dst_qpn;
    logic [ExtHdrW-1:0]   ext;
  } ctrl_req_t;

  // ---------------------------------------------------------------------------
  // receive side
  // ---------------------------------------------------------------------------

  localparam int unsigned RxBufLines = 512;
  localparam int unsigned RxBufLineW = $clog2(RxBufLines);

  // one parsed header; ext holds the bytes that follow BTH, most significant
  // byte first, zero-filled past the header stack
  typedef struct packed {
    logic [PlaneIdxW-1:0]  plane;
    dscp_class_e           dclass;
    logic [1:0]            ecn;
    logic                  trimmed;
    logic                  no_buf;
    logic                  qp_valid;
    logic [QpW-1:0]        qp;
    logic [7:0]            opcode;
    logic [PsnW-1:0]       psn;
    logic                  rtx;
    logic                  tsh;
    logic                  ack_req;
    logic [EvW-1:0]        ev;
    logic [47:0]           src_mac;
    logic [127:0]          src_gid;
    logic [QpnW-1:0]       src_qpn;
    logic [PktLenW-1:0]    len;
    logic [RxBufLineW-1:0] buf_line;
    logic [TsW-1:0]        arrival_ts;
    logic [ExtHdrW-1:0]    ext;
  } rx_hdr_t;

  typedef enum logic [2:0] {
    ArrNew    = 3'd0,
    ArrDup    = 3'd1,
    ArrNack   = 3'd2,
    ArrPlaced = 3'd3,
    ArrMprChg = 3'd4
  } arrival_kind_e;

  // delivery layer to feedback engine
  typedef struct packed {
    arrival_kind_e        kind;
    logic [QpW-1:0]       qp;
    logic [PsnW-1:0]      psn;
    logic                 hole;
    nack_reason_e         reason;
    logic [AttemptW-1:0]  attempt;
    logic [PktLenW-1:0]   len;
    logic                 ecn_ce;
    logic [EvW-1:0]       ev;
    logic [PathW-1:0]     path;
    logic [PlaneIdxW-1:0] plane;
    logic [TsW-1:0]       tx_ts;
    logic [TsW-1:0]       arrival_ts;
  } arrival_t;

  // delivery layer's SACK snapshot for one QP
  typedef struct packed {
    logic [QpW-1:0]  qp;
    logic [PsnW-1:0] cum_ack;
    logic [PsnW-1:0] placed_psn;
    logic [PsnW-1:0] bitmap_base;
    logic [63:0]     bitmap;
    logic [7:0]      mpr_blocks;
    logic [15:0]     imm_limit;
    logic            more;
    logic [7:0]      bp_level;
  } snapshot_t;

  // responder WriteIMM completion, delivery layer to work engine
  typedef struct packed {
    logic [QpW-1:0]     qp;
    logic [ImmMsnW-1:0] imm_msn;
    logic [31:0]        imm_data;
    logic [31:0]        byte_len;
    cqe_status_e        status;
  } resp_cpl_t;

  // ---------------------------------------------------------------------------
  // requester feedback side
  // ---------------------------------------------------------------------------

  // tracker to work engine
  typedef struct packed {
    logic [QpW-1:0]  qp;
    logic            flush;
    err_code_e       code;
    logic [PsnW-1:0] placed_psn;
  } placed_evt_t;

  // tracker to congestion controller, once per SACK or freed entry batch
  typedef struct packed {
    logic [QpW-1:0]             qp;
    logic [31:0]                acked_bytes;
    logic                       rtt_valid;
    logic [TsW-1:0]             rtt;
    logic [15:0]                ecn_count;
    logic [15:0]                pkt_count;
    logic [7:0]                 bp_level;
    // reflected path of a SACK newer than the last applied one
    logic                       refl_valid;
    logic                       refl_marked;
    logic [PathW-1:0]           refl_path;
  } ack_evt_t;

  typedef enum logic [2:0] {
    PathEvtEcn     = 3'd0,
    PathEvtTrim    = 3'd1,
    PathEvtTimeout = 3'd2,
    PathEvtAcked   = 3'd3,
    PathEvtClean   = 3'd4
  } path_evt_kind_e;

  // tracker or congestion controller to path manager
  typedef struct packed {
    logic [QpW-1:0]   qp;
    logic [PathW-1:0] path;
    path_evt_kind_e   kind;
    logic [7:0]       weight;
  } path_evt_t;

  // ---------------------------------------------------------------------------
  // helpers
  // ---------------------------------------------------------------------------

  // serial comparison on 24-bit PSNs
  function automatic logic psn_lt(input logic [PsnW-1:0] a, input logic [PsnW-1:0] b);
    logic [PsnW-1:0] diff;
    diff = a - b;
    return diff[PsnW-1];
  endfunction

  function automatic logic psn_le(input logic [PsnW-1:0] a, input logic [PsnW-1:0] b);
    return (a == b) || psn_lt(a, b);
  endfunction

  function automatic logic [PsnW-1:0] psn_max(input logic [PsnW-1:0] a, input logic [PsnW-1:0] b);
    return psn_lt(a, b) ? b : a;
  endfunction

  // start of a PSN's bitmap block
  function automatic logic [PsnW-1:0] psn_block_start(input logic [PsnW-1:0] psn);
    return psn & ~PsnW'(BlockPsns - 1);
  endfunction

  // edge rule shared by requester and responder
  function automatic logic [PsnW-1:0] psn_edge(input logic [PsnW-1:0] prev_edge,
                                               input logic [PsnW-1:0] cum_ack,
                                               input logic [MprBlkW-1:0] mpr_blocks);
    logic [PsnW-1:0] fresh;
    fresh = psn_block_start(cum_ack) + (PsnW'(mpr_blocks) << BlockPsnW);
    return psn_max(prev_edge, fresh);
  endfunction

  function automatic logic [12:0] mtu_bytes(input mtu_e mtu);
    case (mtu)
      Mtu2048: return 13'd2048;
      Mtu4096: return 13'd4096;
      default: return 13'd1024;
    endcase
  endfunction

endpackage
