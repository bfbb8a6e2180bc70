package lug_feedback_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  // per-QP coalescing state and counters, one RAM row; ev and path are those
  // of the latest marked arrival since the last SACK, else of the latest arrival
  typedef struct packed {
    logic                ready;
    logic [31:0]         nacks;
    logic [31:0]         sacks;
    logic                seen;
    logic [TsW-1:0]      arrival_ts;
    logic [TsW-1:0]      tx_ts;
    logic                marked;
    logic [PathW-1:0]    path;
    logic [EvW-1:0]      ev;
    logic [SackSeqW-1:0] sack_seq;
    logic [31:0]         rx_bytes;
    logic [31:0]         byte_count;
    logic [15:0]         ecn_count;
    logic [15:0]         pkt_count;
  } fb_row_t;

  // At most this many SACKs follow a probe's at once. A full run needs 22 at
  // worst, because every fourth snapshot may take a block that is not pending.
  localparam int unsigned ProbeFollows = 2 * MaxMprBlocks - 1;
  localparam int unsigned FollowW = $clog2(ProbeFollows + 1);

  // one SACK waiting for its snapshot
  typedef struct packed {
    logic [QpW-1:0]      qp;
    logic                probe;
    logic [FollowW-1:0]  follow;
    logic [SackSeqW-1:0] sack_seq;
  } fb_job_t;

  // counts and newest packet a SACK frame takes from the row
  typedef struct packed {
    logic [15:0]         ecn_count;
    logic [15:0]         pkt_count;
    logic [31:0]         rx_bytes;
    logic                seen;
    logic                marked;
    logic [PathW-1:0]    path;
    logic [EvW-1:0]      ev;
    logic [TsW-1:0]      tx_ts;
    logic [TsW-1:0]      arrival_ts;
  } fb_take_t;

  // arrivals taken modulo four, which marks a snapshot's place among them
  localparam int unsigned ArrMarkW = 2;

  typedef enum logic [3:0] {
    FopArr     = 4'd0,
    FopProbe   = 4'd1,
    FopEpReply = 4'd2,
    FopTimeout = 4'd3,
    FopQp      = 4'd4,
    FopCfg     = 4'd5,
    FopDrop    = 4'd6,
    FopMore    = 4'd7,
    FopFrame   = 4'd8
  } fb_op_e;

  typedef struct packed {
    fb_op_e             kind;
    logic [QpW-1:0]     qp;
    arrival_t           arr;
    qp_state_e          qp_state;
    logic               rows;
    logic [FollowW-1:0] follow;
  } fb_op_t;

  // unit totals in TblStats row NumQp
  localparam int unsigned NumFbTotals = 16;
  localparam int unsigned FbTotNew = 0;
  localparam int unsigned FbTotDup = 1;
  localparam int unsigned FbTotNackArr = 2;
  localparam int unsigned FbTotPlaced = 3;
  localparam int unsigned FbTotMpr = 4;
  localparam int unsigned FbTotSack = 5;
  localparam int unsigned FbTotNack = 6;
  localparam int unsigned FbTotEpReply = 7;
  localparam int unsigned FbTrigPkt = 8;
  localparam int unsigned FbTrigByte = 9;
  localparam int unsigned FbTrigTimeout = 10;
  localparam int unsigned FbTrigDup = 11;
  localparam int unsigned FbTrigProbe = 12;
  localparam int unsigned FbTrigHole = 13;
  localparam int unsigned FbTrigMpr = 14;
  localparam int unsigned FbTotDrop = 15;

endpackage
