package lug_deliver_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;

  localparam int unsigned WinSlots = MaxMprBlocks;
  localparam int unsigned RunW = WinSlotW + 1;
  localparam int unsigned StashW = $clog2(WinSlots + 1);
  localparam int unsigned PoolCountW = BlkW + 1;

  // write sequence numbers, compared in 16-bit serial arithmetic
  localparam int unsigned SeqW = 16;

  // Mark numbers count a QP's own marks and QpReady events. The numbers of a
  // QP's outstanding marks and bursts stay within WriteSeqDepth + 4 of its
  // floor, so 10 bits compare exactly however long the QP runs.
  localparam int unsigned MarkNumW = 10;

  // placement writes and cumulative-ack marks outstanding
  localparam int unsigned WriteSeqDepth = 256;
  localparam int unsigned BurstDepth = 256;
  localparam int unsigned CmdDepth = 32;

  localparam int unsigned ImmWords = (ImmRecords + 63) / 64;
  localparam int unsigned ImmWordW = (ImmWords > 1) ? $clog2(ImmWords) : 1;

  // per-QP statistics row and the unit row of TblStats
  localparam logic [CfgIndexW-1:0] StatsUnitRow = 20'h80000;

  typedef enum logic [3:0] {
    DlNone,
    DlData,
    DlSnap,
    DlSweep,
    DlReady,
    DlClose,
    DlReset,
    DlQpcWrite,
    DlQpcRead,
    DlStatRead,
    DlStatWrite,
    DlCfgAnswer
  } dl_op_e;

  // the fields of a data header that the pipeline carries
  typedef struct packed {
    logic [PlaneIdxW-1:0]  plane;
    logic                  trimmed;
    logic                  no_buf;
    logic                  imm;
    logic [PsnW-1:0]       psn;
    logic [EvW-1:0]        ev;
    logic [PathW-1:0]      path;
    logic                  ecn_ce;
    logic [PktLenW-1:0]    len;
    logic [RxBufLineW-1:0] buf_line;
    logic [TsW-1:0]        arrival_ts;
    logic [TsW-1:0]        tx_ts;
    logic [AttemptW-1:0]   attempt;
    logic [PsnW-1:0]       last_psn;
    logic [ImmMsnW-1:0]    imm_msn;
    logic [63:0]           va;
    logic [31:0]           rkey;
    logic [31:0]           dma_len;
    logic [31:0]           imm_data;
  } dl_pkt_t;

  // QP context fields this unit keeps
  typedef struct packed {
    logic [63:0] rx_base;
    logic [31:0] rx_len;
    logic [31:0] rx_rkey;
    logic [15:0] imm_ring_base;
    logic [3:0]  imm_ring_log2;
    logic [4:0]  mpr_max_blocks;
  } dl_ctx_t;

  // WriteIMM ring of a QP, kept beside the placed-through state
  typedef struct packed {
    logic [15:0] base;
    logic [3:0]  log2;
  } dl_ring_t;

  typedef struct packed {
    logic [31:0] placed;
    logic [15:0] dup;
    logic [15:0] nack_trim;
    logic [15:0] nack_res;
    logic [15:0] nack_acc;
  } dl_qp_stats_t;

  // one operation as it moves down the pipeline
  typedef struct packed {
    dl_op_e         op;
    logic [QpW-1:0] qp;
    logic           live;
    logic           used;
    logic           probe;
    dl_pkt_t        pkt;
    dl_qp_stats_t   wr_stats;
    logic           cfg_err;
    logic           cfg_unit;
  } dl_stage_t;

  // responder state of a QP, read and written once per operation
  typedef struct packed {
    logic [PsnW-1:0]               cum_ack;
    logic [PsnW-1:0]               edge_psn;
    logic [PsnW-1:0]               high;
    logic [MprBlkW-1:0]            mpr;
    logic [RunW-1:0]               run_len;
    logic [WinSlots-1:0][BlkW-1:0] map;
    logic [WinSlots-1:0]           full;
    logic [WinSlots-1:0]           touched;
    logic [WinSlots-1:0]           pend;
    logic [WinSlotW-1:0]           rot;
    logic [1:0]                    turn;
    logic [15:0]                   last_tick;
    logic                          error;
    logic [MarkNumW-1:0]           marks;
    dl_qp_stats_t                  stats;
  } dl_state_t;

  // stage 4 decisions that stage 5 turns into outputs
  typedef struct packed {
    logic                 is_new;
    logic                 dup;
    logic                 nack;
    nack_reason_e         reason;
    logic                 no_block;
    logic                 hole;
    logic                 moved;
    logic                 grant;
    logic                 shrink;
    logic                 release_all;
    logic                 write;
    logic [BlockPsns-1:0] snap_bits;
    logic [RunW-1:0]      snap_rel;
    logic                 snap_more;
  } dl_result_t;

  // placed-through state of a QP
  typedef struct packed {
    logic [PsnW-1:0]    placed;
    logic [ImmMsnW-1:0] next_msn;
    logic               failed;
    logic [MarkNumW-1:0] mark_floor;
  } dl_placed_t;

  // WriteIMM record, written when the last packet of the message is new
  typedef struct packed {
    logic [QpW-1:0]     qp;
    logic [ImmMsnW-1:0] msn;
    logic [PsnW-1:0]    last_psn;
    logic [31:0]        imm_data;
    logic [31:0]        byte_len;
  } dl_rec_t;

  // one command to the write engine, for every descriptor that holds lines
  typedef struct packed {
    logic                    write;
    logic [PlaneIdxW-1:0]    plane;
    logic [RxBufLineW-1:0]   buf_line;
    logic [RxLineCountW-1:0] lines;
    logic [PktLenW-1:0]      len;
    logic [63:0]             va;
    logic [QpW-1:0]          qp;
    logic [PsnW-1:0]         psn;
    logic [AttemptW-1:0]     attempt;
    logic [EvW-1:0]          ev;
    logic [MarkNumW-1:0]     mark_number;
  } dl_cmd_t;

  // cumulative-ack move waiting for its writes to complete
  typedef struct packed {
    logic [QpW-1:0]  qp;
    logic [PsnW-1:0] cum_ack;
    logic [SeqW-1:0] seq;
    logic [MarkNumW-1:0] number;
  } dl_mark_t;

  // a placement burst in flight
  typedef struct packed {
    logic [QpW-1:0]       qp;
    logic [PsnW-1:0]      psn;
    logic [AttemptW-1:0]  attempt;
    logic [EvW-1:0]       ev;
    logic [PlaneIdxW-1:0] plane;
    logic [MarkNumW-1:0]  mark_number;
  } dl_burst_t;

  // release of up to one window of blocks
  typedef struct packed {
    logic [WinSlots-1:0][BlkW-1:0] map;
    logic [WinSlots-1:0]           mask;
  } dl_release_t;

  // unit row of TblStats
  typedef enum logic [3:0] {
    UstBlocksUsed  = 4'd0,
    UstDropQp      = 4'd1,
    UstBursts      = 4'd2,
    UstWriteErr    = 4'd3,
    UstCompletions = 4'd4,
    UstGrants      = 4'd5,
    UstShrinks     = 4'd6,
    UstIdleFree    = 4'd7,
    UstNoBlock     = 4'd8
  } dl_unit_stat_e;

  localparam int unsigned UnitCounters = 9;

  // counters as they sit in a TblStats row, placed packets in bits 31:0
  function automatic logic [95:0] stats_row(input dl_qp_stats_t stats);
    return {stats.nack_acc, stats.nack_res, stats.nack_trim, stats.dup, stats.placed};
  endfunction

  function automatic dl_qp_stats_t stats_of_row(input logic [95:0] row);
    return
    '{
        placed: row[31:0],
        dup: row[47:32],
        nack_trim: row[63:48],
        nack_res: row[79:64],
        nack_acc: row[95:80]
    }
    ;
  endfunction

  // WriteIMM limit advertised for a ring of 2^log2 records
  function automatic logic [15:0] imm_limit(input logic [3:0] log2);
    return 16'(1) << log2;
  endfunction

  // first zero bit at or above the bottom of a block, 64 when the block is full
  function automatic logic [BlockPsnW:0] first_zero(input logic [BlockPsns-1:0] bits);
    for (int unsigned i = 0; i < BlockPsns; i++) begin
      if (!bits[i]) return (BlockPsnW + 1)'(i);
    end
    return (BlockPsnW + 1)'(BlockPsns);
  endfunction

  // bits below a PSN's position in its block
  function automatic logic [BlockPsns-1:0] below_mask(input logic [BlockPsnW-1:0] offset);
    return (BlockPsns'(1) << offset) - 1'b1;
  endfunction

  function automatic logic seq_reached(input logic [SeqW-1:0] count, input logic [SeqW-1:0] seq);
    logic [SeqW-1:0] diff;
    diff = count - seq;
    return !diff[SeqW-1];
  endfunction

  // A QpReady counts as a mark, so the floor it sets lies above the number of
  // every mark and burst of the QP's earlier life.
  function automatic logic [MarkNumW-1:0] ready_marks(input logic used,
                                                      input logic [MarkNumW-1:0] marks);
    return used ? marks + 1'b1 : '0;
  endfunction

  function automatic logic mark_reached(input logic [MarkNumW-1:0] number,
                                        input logic [MarkNumW-1:0] floor);
    logic [MarkNumW-1:0] diff;
    diff = number - floor;
    return !diff[MarkNumW-1];
  endfunction

endpackage
