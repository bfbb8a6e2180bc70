package lug_work_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  // descriptor reads
  localparam int unsigned MaxWqesPerRead = 8;
  localparam int unsigned ChunkW = 4;
  localparam int unsigned NumRdIds = 1 << DescIdW;
  localparam int unsigned RdSlots = 4;
  localparam int unsigned RdSlotW = 2;
  localparam logic [2:0] DescSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] DescCache = 4'b0011;

  // widths of stored addresses and indexes
  localparam int unsigned SqBaseW = AxiAddrW - 6;
  localparam int unsigned CqBaseW = AxiAddrW - 5;
  localparam int unsigned SqIdxW = 16;
  localparam int unsigned CqIdxW = 16;
  localparam int unsigned MsgCountW = MsgW + 1;
  localparam int unsigned TableIndexW = (QpW > CqW) ? QpW : CqW;

  // statistics rows
  localparam logic [CfgIndexW-1:0] StatsTotalRow = 20'h10000;
  localparam int unsigned NumTotals = 12;

  typedef enum logic [3:0] {
    TotWqeFetched  = 4'd0,
    TotCqeReq      = 4'd1,
    TotCqeResp     = 4'd2,
    TotCqeError    = 4'd3,
    TotCqeDropped  = 4'd4,
    TotDbDropped   = 4'd5,
    TotErrRequests = 4'd6,
    TotCqErrors    = 4'd7,
    TotWriteErrors = 4'd8,
    TotQpFlushed   = 4'd9,
    TotMalformed   = 4'd10,
    TotReadErrors  = 4'd11
  } total_e;

  // send queue context, one row per QP
  typedef struct packed {
    logic [SqBaseW-1:0] base;
    logic [3:0]         log2;
    logic [SqIdxW-1:0]  producer;
    logic [SqIdxW-1:0]  fetch;
    logic               stop;
    err_code_e          code;
  } sq_row_t;

  // link side of a QP's message list
  typedef struct packed {
    logic [MsgW-1:0]      tail;
    logic [MsgW-1:0]      chain_head;
    logic [MsgCountW-1:0] open_count;
    logic [SqIdxW-1:0]    link_idx;
    logic                 gate;
    logic                 epoch;
    logic                 chain_done;
    logic                 halt;
    logic                 flushed;
  } link_row_t;

  // completion side of a QP's message list
  typedef struct packed {
    logic [MsgW-1:0]      head;
    logic [PsnW-1:0]      head_psn;
    logic [MsgW-1:0]      last;
    logic [MsgCountW-1:0] done;
    logic                 last_closed;
    logic [PsnW-1:0]      placed;
    logic [SqIdxW-1:0]    cpl_idx;
    logic                 held_valid;
    logic [MsgW-1:0]      held;
    logic                 flushed;
  } cpl_row_t;

  // next committed message and its last PSN
  typedef struct packed {
    logic [MsgW-1:0] msg;
    logic [PsnW-1:0] psn;
  } cpl_next_t;

  // from the link side to the completion side, in order
  typedef enum logic [1:0] {
    HandDone  = 2'd0,
    HandFlush = 2'd1,
    HandReset = 2'd2
  } hand_kind_e;

  typedef struct packed {
    hand_kind_e      kind;
    logic [QpW-1:0]  qp;
    logic [MsgW-1:0] msg;
    logic [PsnW-1:0] psn;
    logic            closed;
  } hand_t;

  // completion work that reads the message's completion fields or frees it
  typedef enum logic [1:0] {
    FillCqe   = 2'd0,
    FillFree  = 2'd1,
    FillFence = 2'd2
  } fill_kind_e;

  typedef enum logic [1:0] {
    KeepFree   = 2'd0,
    KeepHold   = 2'd1,
    KeepRetire = 2'd2
  } keep_e;

  // free_held frees the held message in the same item as a completion
  typedef struct packed {
    fill_kind_e        kind;
    keep_e             keep;
    logic [QpW-1:0]    qp;
    logic [MsgW-1:0]   msg;
    logic [SqIdxW-1:0] sq_idx;
    logic              free_held;
    logic [MsgW-1:0]   held_msg;
  } fill_t;

  // completion queue context, one row per CQ
  typedef struct packed {
    logic [CqBaseW-1:0] base;
    logic [3:0]         log2;
    logic               enable;
    logic               error;
    logic               phase;
    logic [CqIdxW-1:0]  producer;
    logic [CqIdxW-1:0]  consumer;
  } cq_row_t;

  typedef struct packed {
    logic           req_valid;
    logic [CqW-1:0] req_cq;
    logic           resp_valid;
    logic [CqW-1:0] resp_cq;
  } cq_map_t;

  // message fields the scheduler reads
  typedef struct packed {
    logic [AxiAddrW-1:0] local_addr;
    logic [63:0]         remote_va;
    logic [31:0]         rkey;
    logic [MsgLenW-1:0]  len;
    logic                imm;
    logic [31:0]         imm_data;
    logic                epoch;
  } msg_body_t;

  // message fields the requester completion reads
  typedef struct packed {
    logic [63:0]        wr_id;
    logic [MsgLenW-1:0] len;
    logic               imm;
  } msg_side_t;

  // requests into the list pipeline in SQ order
  typedef enum logic [1:0] {
    LinkWqe   = 2'd0,
    LinkHalt  = 2'd1,
    LinkFlush = 2'd2,
    LinkReset = 2'd3
  } link_kind_e;

  typedef struct packed {
    link_kind_e        kind;
    logic [QpW-1:0]    qp;
    logic [SqIdxW-1:0] sq_idx;
    msg_body_t         body;
    msg_side_t         side;
  } link_req_t;

  // descriptor read request, from the SQ pipeline
  typedef struct packed {
    logic [QpW-1:0]      qp;
    logic [AxiAddrW-1:0] addr;
    logic [ChunkW-1:0]   count;
    logic [SqIdxW-1:0]   sq_idx;
    logic                flush;
    logic                first;
    cqe_status_e         status;
  } rd_req_t;

  // completion jobs
  typedef enum logic [1:0] {
    JobCqe    = 2'd0,
    JobFence  = 2'd1,
    JobMarker = 2'd2
  } job_kind_e;

  typedef struct packed {
    job_kind_e         kind;
    logic              resp;
    logic [QpW-1:0]    qp;
    cqe_kind_e         cqe_kind;
    cqe_status_e       status;
    logic [SqIdxW-1:0] sq_idx;
    logic [63:0]       wr_id;
    logic [31:0]       byte_len;
    logic [31:0]       imm_data;
    err_code_e         code;
  } cq_job_t;

  // operations of the SQ pipeline issued by the QP control
  typedef enum logic [1:0] {
    SqCtlInit      = 2'd0,
    SqCtlStop      = 2'd1,
    SqCtlFlushInfo = 2'd2,
    SqCtlFlushRead = 2'd3
  } sq_ctl_e;

  typedef struct packed {
    sq_ctl_e           op;
    logic [QpW-1:0]    qp;
    logic [SqIdxW-1:0] idx;
    logic [SqIdxW-1:0] remain;
    logic              first;
    cqe_status_e       status;
    err_code_e         code;
  } sq_ctl_t;

  // Init goes to both sides, Next reads a scheduler link on the link side,
  // Free and Drop free a message on the completion side (Free also returns
  // the next committed message)
  typedef enum logic [1:0] {
    ListCtlInit = 2'd0,
    ListCtlFree = 2'd1,
    ListCtlDrop = 2'd2,
    ListCtlNext = 2'd3
  } list_ctl_e;

  typedef struct packed {
    list_ctl_e       op;
    logic [QpW-1:0]  qp;
    logic [MsgW-1:0] msg;
    logic [PsnW-1:0] psn;
  } list_ctl_t;

  // configuration operations of the completion queue engine
  typedef enum logic [1:0] {
    CqCfgWrite = 2'd0,
    CqCfgRead  = 2'd1,
    CqMapWrite = 2'd2,
    CqMapRead  = 2'd3
  } cq_cfg_e;

  // per-QP statistics event from the completion side
  typedef struct packed {
    logic [QpW-1:0] qp;
    logic           cqe;
    logic           err;
  } stat_cpl_t;

  // WQEs a read may take: at most eight, within the ring and the 4 KB page
  function automatic logic [ChunkW-1:0] wqe_chunk(
      input logic [5:0] page_base, input logic [3:0] log2, input logic [SqIdxW-1:0] idx,
      input logic [SqIdxW-1:0] avail);
    logic [SqIdxW:0] size;
    logic [SqIdxW-1:0] slot;
    logic [SqIdxW:0] ring_left;
    logic [5:0] page_slot;
    logic [6:0] page_left;
    logic [ChunkW-1:0] count;
    size = (SqIdxW + 1)'(1) << log2;
    slot = idx & SqIdxW'(size - 1'b1);
    ring_left = size - (SqIdxW + 1)'(slot);
    page_slot = page_base + slot[5:0];
    page_left = 7'd64 - 7'(page_slot);
    count = ChunkW'(MaxWqesPerRead);
    if (avail < SqIdxW'(count)) count = ChunkW'(avail);
    if (ring_left < (SqIdxW + 1)'(count)) count = ChunkW'(ring_left);
    if (page_left < 7'(count)) count = ChunkW'(page_left);
    return count;
  endfunction

  function automatic logic [SqIdxW-1:0] ring_mask(input logic [3:0] log2);
    return SqIdxW'(((SqIdxW + 1)'(1) << log2) - 1'b1);
  endfunction

  // status of the error CQE for the oldest WQE of a QP in error
  function automatic cqe_status_e err_status(input err_code_e code);
    case (code)
      ErrRetryExc: return CqeStatusRetryExc;
      ErrRnrExc: return CqeStatusRnrExc;
      ErrRemAccess: return CqeStatusRemAccess;
      ErrRemOp: return CqeStatusRemOp;
      ErrLocalWqe: return CqeStatusLocalWqe;
      ErrWqeRead, ErrPayloadRead: return CqeStatusLocalRead;
      ErrPlacement: return CqeStatusLocalWrite;
      ErrCqOverflow: return CqeStatusCqOverflow;
      default: return CqeStatusFlush;
    endcase
  endfunction

endpackage
