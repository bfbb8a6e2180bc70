package lug_sched_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  // sizes
  localparam int unsigned DeficitW = 24;
  localparam int unsigned PosW = LineW + LapW;
  localparam int unsigned PinSlots = 4;
  localparam int unsigned TurnQueueDepth = 6;
  localparam int unsigned InFlightSlots = TurnQueueDepth + 3;
  localparam int unsigned MtuLog2W = 4;

  // gate store: eight QPs of eight bits per row
  localparam int unsigned GateBits = 8;
  localparam int unsigned GateQpsPerRow = 8;
  localparam int unsigned GateRows = NumQp / GateQpsPerRow;
  localparam int unsigned GateRowW = GateBits * GateQpsPerRow;
  localparam int unsigned GateSlotW = $clog2(GateQpsPerRow);

  localparam int unsigned GbReady = 0;
  localparam int unsigned GbWork = 1;
  localparam int unsigned GbWindow = 2;
  localparam int unsigned GbPacer = 3;
  localparam int unsigned GbPath = 4;
  localparam int unsigned GbHold = 5;
  localparam int unsigned GbInRing = 6;

  // window, pacer and path gates start open, the others closed
  localparam logic [GateBits-1:0] GateDefault = GateBits'((1 << GbWindow) | (1 << GbPacer) |
                                                          (1 << GbPath));

  // statistics rows above the per-QP rows
  localparam logic [CfgIndexW-1:0] StatsUnitRow = CfgIndexW'(20'h10000);
  localparam logic [CfgIndexW-1:0] StatsCreditRow = CfgIndexW'(20'h10001);

  typedef enum logic [3:0] {
    OpTurn    = 4'd0,
    OpRetx    = 4'd1,
    OpRelease = 4'd2,
    OpEdge    = 4'd3,
    OpImmCpl  = 4'd4,
    OpHead    = 4'd5,
    OpInit    = 4'd6,
    OpError   = 4'd7,
    OpReset   = 4'd8,
    OpPoll    = 4'd9
  } sched_op_e;

  // per-QP row of the cursor table
  typedef struct packed {
    qp_state_e                  state;
    mtu_e                       mtu;
    logic [15:0]                quantum;
    logic [4:0]                 mpr_max_blocks;
    logic [3:0]                 imm_ring_log2;
    logic                       msg_valid;
    logic                       msg_done;
    logic [MsgW-1:0]            msg;
    logic [MsgLenW-1:0]         offset;
    logic [PsnW-1:0]            next_psn;
    logic [PsnW-1:0]            msg_first_psn;
    logic [ImmMsnW-1:0]         imm_msn;
    logic [ImmMsnW-1:0]         imm_done;
    logic [15:0]                imm_limit;
    logic [PsnW-1:0]            edge_psn;
    logic signed [DeficitW-1:0] deficit;
    logic                       need_block;
    logic                       edge_wait;
    logic                       imm_wait;
    logic                       link_wait;
    logic [31:0]                stat_pkts;
    logic [47:0]                stat_bytes;
    logic [31:0]                stat_retx;
  } sched_row_t;

  localparam int unsigned RowW = $bits(sched_row_t);

  // fields of the QP context this unit keeps
  typedef struct packed {
    mtu_e        mtu;
    logic [15:0] quantum;
    logic [4:0]  mpr_max_blocks;
    logic [3:0]  imm_ring_log2;
  } sched_qpc_t;

  // operation on one QP, from admission to commit
  typedef struct packed {
    sched_op_e       kind;
    logic [QpW-1:0]  qp;
    retx_t           retx;
    logic            no_path;
    logic [PsnW-1:0] psn;
    logic [15:0]     imm_limit;
    logic [MsgW-1:0] head;
  } sched_op_t;

  // operation raised by the gate stage
  typedef struct packed {
    sched_op_e       kind;
    logic [QpW-1:0]  qp;
    logic [MsgW-1:0] head;
    logic [PsnW-1:0] psn;
  } sched_gate_op_t;

  typedef enum logic [1:0] {
    FbTurnEnd = 2'd0,
    FbUnhold  = 2'd1,
    FbPoll    = 2'd2
  } sched_fb_e;

  // commit stage back to the gate stage
  typedef struct packed {
    sched_fb_e      kind;
    logic [QpW-1:0] qp;
    logic           hold;
    logic           turn_end;
  } sched_fb_t;

  // turn queue entry
  typedef struct packed {
    sched_op_t  op;
    sched_row_t row;
    logic       need_msg;
    logic       stop;
    logic       stale;
  } sched_entry_t;

  // message fields the commit stage keeps for the whole operation
  typedef struct packed {
    logic [31:0]        rkey;
    logic [MsgLenW-1:0] len;
    logic               imm;
    logic [31:0]        imm_data;
    logic               next_valid;
    logic [MsgW-1:0]    next;
  } sched_msg_t;

  // operation in the prepare stage
  typedef struct packed {
    sched_entry_t               entry;
    sched_msg_t                 msg;
    logic [AxiAddrW-1:0]        local_addr;
    logic [63:0]                remote_va;
    logic [MsgLenW-1:0]         len;
    logic [MsgLenW-1:0]         offset;
    logic [PsnW-1:0]            span;
    logic [PktLenW-1:0]         mtu;
    logic signed [DeficitW-1:0] deficit;
  } sched_prep_t;

  // first half of a commit slot, registered for the second
  typedef struct packed {
    logic                valid;
    logic [PktLenW-1:0]  len;
    logic [LineW:0]      lines;
    logic                first;
    logic                last;
    logic [MsgLenW-1:0]  rest;
    logic                spent;
    logic [AxiAddrW-1:0] local_addr;
    logic [63:0]         remote_va;
    logic                new_block;
    logic                edge_ok;
    logic                imm_ok;
    logic                room_ok;
    logic                resident;
    logic [LapW-1:0]     line_lap;
    logic [PsnW-1:0]     init_edge;
    logic [PsnW-1:0]     last_psn;
  } sched_half_t;

  // unit counters
  typedef struct packed {
    logic [31:0] data_pkts;
    logic [47:0] data_bytes;
    logic [31:0] retx_pkts;
    logic [31:0] ctrl_frames;
    logic [31:0] releases;
    logic [31:0] releases_dropped;
    logic [31:0] err_markers;
    logic [31:0] retx_dropped;
    logic [31:0] resident_retx;
    logic [31:0] retx_stale;
    logic [31:0] retx_no_path;
  } sched_stats_t;

  typedef struct packed {
    logic [IftW:0]  ift_free;
    logic [LineW:0] line_free;
    logic [BlkW:0]  blk_free;
    logic [3:0]     pins;
  } sched_credits_t;

  function automatic logic [MtuLog2W-1:0] mtu_log2(input mtu_e mtu);
    case (mtu)
      Mtu2048: return MtuLog2W'(11);
      Mtu4096: return MtuLog2W'(12);
      default: return MtuLog2W'(10);
    endcase
  endfunction

  // payload lines touched by len bytes from a host address
  function automatic logic [LineW:0] host_lines(input logic [DpByteW-1:0] addr_low,
                                                input logic [PktLenW-1:0] len);
    logic [PktLenW:0] span;
    span = (PktLenW + 1)'(addr_low) + (PktLenW + 1)'(len) - 1'b1;
    if (len == '0) begin
      return '0;
    end
    return (LineW + 1)'(span >> DpByteW) + 1'b1;
  endfunction

endpackage
