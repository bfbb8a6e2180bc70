package lug_tracker_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  // timer wheel
  localparam int unsigned TickW = 20;
  localparam int unsigned WheelSlots = 128;
  localparam int unsigned WheelSlotW = $clog2(WheelSlots);
  localparam int unsigned NumNodes = IftEntries + NumQp;
  localparam int unsigned NodeW = $clog2(NumNodes);
  localparam int unsigned TimerTagW = 8;

  // window slots and block positions
  localparam int unsigned SlotAddrW = BlkW + BlockPsnW;

  // unit statistics row of TblStats
  localparam logic [CfgIndexW-1:0] StatsUnitRow = 20'h80000;
  localparam logic [CfgIndexW-1:0] StatsDropRow = 20'h80001;

  typedef enum logic [4:0] {
    ActNone,
    ActCmdData,
    ActCmdRtx,
    ActCmdRelease,
    ActCmdErr,
    ActSack,
    ActNackLookup,
    ActNackApply,
    ActTimerEntry,
    ActAckTimer,
    ActLoss,
    ActPend,
    ActOfferQp,
    ActOfferBlk,
    ActOfferPsn,
    ActWalkBlk,
    ActFree,
    ActQpInit,
    ActQpReset,
    ActCfg,
    ActRtxDone,
    ActGate,
    ActDecline,
    ActPlacedEmit
  } op_kind_e;

  typedef enum logic [1:0] {
    LossTimeout = 2'd0,
    LossBackoff = 2'd1,
    LossProbe   = 2'd2
  } loss_kind_e;

  typedef enum logic [1:0] {
    JobSack       = 2'd0,
    JobErr        = 2'd1,
    JobRelease    = 2'd2,
    JobErrNoFlush = 2'd3
  } job_kind_e;

  // fields of one in-flight entry that change with every transmission
  typedef struct packed {
    logic [IftGenW-1:0]   gen;
    logic [AttemptW-1:0]  attempt;
    logic [AttemptW-1:0]  losses;
    logic [PathW-1:0]     path;
    logic [PlaneIdxW-1:0] plane;
    logic [EvW-1:0]       ev;
    logic [TsW-1:0]       ts;
    logic [LineW-1:0]     line;
    logic [LapW-1:0]      lap;
  } ift_dyn_t;

  // fields fixed at allocation
  typedef struct packed {
    logic [QpW-1:0]     qp;
    logic [BlkW-1:0]    blk;
    logic [PsnW-1:0]    psn;
    logic [PsnW-1:0]    last_psn;
    logic               first;
    logic               last;
    logic [MsgW-1:0]    msg;
    logic [MsgLenW-1:0] offset;
    logic [PktLenW-1:0] len;
    logic [ImmMsnW-1:0] imm_msn;
  } ift_static_t;

  typedef struct packed {
    logic [IftW-1:0]    ift;
    logic [PktLenW-1:0] len;
  } slot_t;

  typedef struct packed {
    logic [BlockPsns-1:0] pending;
    logic [BlockPsns-1:0] sacked;
  } blk_bits_t;

  // per-QP state, one row of the QP table
  typedef struct packed {
    // context fields
    logic                              pkt_timer_en;
    logic [15:0]                       pkt_timeout;
    logic [15:0]                       ack_timeout;
    logic [3:0]                        retry_limit;
    logic [7:0]                        rnr_limit;
    logic [4:0]                        mpr_max;
    logic [3:0]                        imm_ring_log2;
    // window
    logic [PsnW-1:0]                   next_psn;
    logic [PsnW-1:0]                   cum_ack;
    logic [PsnW-1:0]                   placed;
    logic [PsnW-1:0]                   edge_psn;
    logic [MprBlkW-1:0]                mpr;
    logic [15:0]                       imm_limit;
    logic [SackSeqW-1:0]               sack_seq;
    logic                              seq_valid;
    logic [7:0]                        bp_level;
    // blocks and retransmit state
    logic [MaxMprBlocks-1:0]           blk_valid;
    logic [MaxMprBlocks-1:0][BlkW-1:0] blk_map;
    logic [MaxMprBlocks-1:0]           pend_sum;
    logic                              queued;
    logic                              held;
    logic                              path_closed;
    logic                              release_sent;
    // retransmits committed less those framed, two's complement
    logic [IftW:0]                     rtx_busy;
    logic                              placed_held;
    // placed-through move and flush waiting for the output, and the QP in the dirty queue
    logic                              placed_pend;
    logic                              flush_pend;
    err_code_e                         flush_code;
    logic                              placed_dirty;
    // ack timer and retries
    logic                              ack_armed;
    logic [TimerTagW-1:0]              ack_gen;
    logic [7:0]                        expiries;
    logic [15:0]                       ack_interval;
    logic [7:0]                        rnr_count;
    logic                              rnr_run;
    logic [TickW-1:0]                  rnr_end;
    logic                              rnr_due;
    logic [15:0]                       probe_seq;
    logic [PlaneIdxW-1:0]              last_plane;
    logic [EvW-1:0]                    last_ev;
    // error
    logic                              err_raised;
    err_code_e                         err_code;
    logic                              closed;
    // statistics
    logic [31:0]                       st_acked;
    logic [15:0]                       st_rtx;
    logic [15:0]                       st_timeouts;
    logic [3:0][15:0]                  st_nack;
  } qp_row_t;

  // one engine operation, whose data is read through the kind's own struct
  localparam int unsigned OpDataW = ExtHdrW;

  typedef struct packed {
    op_kind_e             kind;
    logic [QpW-1:0]       qp;
    logic [PsnW-1:0]      psn;
    logic                 blk_valid;
    logic [BlkW-1:0]      blk;
    logic                 ift_valid;
    logic [IftW-1:0]      ift;
    logic [TimerTagW-1:0] tag;
    logic [1:0]           sub;
    logic [OpDataW-1:0]   data;
  } op_t;

  // data of a commit copy
  typedef struct packed {
    logic [PsnW-1:0]      last_psn;
    logic                 first;
    logic                 last;
    logic [ImmMsnW-1:0]   imm_msn;
    logic [MsgW-1:0]      msg;
    logic [MsgLenW-1:0]   offset;
    logic [PktLenW-1:0]   len;
    logic [AttemptW-1:0]  attempt;
    logic [IftGenW-1:0]   gen;
    logic                 new_block;
    logic [LineW-1:0]     line;
    logic [LapW-1:0]      lap;
    logic [TsW-1:0]       ts;
    logic                 no_path;
    logic [PathW-1:0]     path;
    logic [EvW-1:0]       ev;
    logic [PlaneIdxW-1:0] plane;
  } cmd_data_t;

  // data of a NACK
  typedef struct packed {
    nack_reason_e        reason;
    logic [AttemptW-1:0] attempt;
  } nack_data_t;

  // data of a block walk and of the frees it produces
  typedef struct packed {
    logic                 acked;
    logic                 done;
    logic                 release_blk;
    logic [PsnW-1:0]      start;
    logic [BlockPsns-1:0] cum_mask;
    logic [BlockPsns-1:0] sack_mask;
  } walk_data_t;

  // a free covers the even and odd PSN of one pair
  typedef struct packed {
    logic       acked;
    logic       done;
    logic       release_blk;
    logic [1:0] has_entry;
  } free_data_t;

  // data of a configuration request, with the context fields the tracker keeps
  typedef struct packed {
    logic                 write;
    logic [CfgTableW-1:0] table_id;
    logic [CfgIndexW-1:0] index;
    logic                 pkt_timer_en;
    logic [15:0]          pkt_timeout;
    logic [15:0]          ack_timeout;
    logic [3:0]           retry_limit;
    logic [7:0]           rnr_limit;
    logic [4:0]           mpr_max;
    logic [3:0]           imm_ring_log2;
  } cfg_data_t;

  // every typed view of an operation's data; each kind reads its own
  typedef struct packed {
    cmd_data_t  cmd;
    nack_data_t nack;
    walk_data_t walk;
    free_data_t free;
    cfg_data_t  cfg;
    seth_t      seth;
    cc_state_t  cc;
  } op_view_t;

  // a commit copy fills only the low bits of the data
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cmd_data_t op_cmd(input logic [OpDataW-1:0] data);
    return cmd_data_t'(data[$bits(cmd_data_t)-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic op_view_t op_view(input logic [OpDataW-1:0] data);
    op_view_t view;
    view.cmd  = op_cmd(data);
    view.nack = nack_data_t'(data[$bits(nack_data_t)-1:0]);
    view.walk = walk_data_t'(data[$bits(walk_data_t)-1:0]);
    view.free = free_data_t'(data[$bits(free_data_t)-1:0]);
    view.cfg  = cfg_data_t'(data[$bits(cfg_data_t)-1:0]);
    view.seth = seth_t'(data[OpDataW-1-:$bits(seth_t)]);
    view.cc   = cc_state_t'(data[OpDataW-$bits(seth_t)-1-:$bits(cc_state_t)]);
    return view;
  endfunction

  // SACK job handed to the block walk
  typedef struct packed {
    job_kind_e                         kind;
    logic [QpW-1:0]                    qp;
    logic [PsnW-1:0]                   old_cum;
    logic [PsnW-1:0]                   new_cum;
    logic [PsnW-1:0]                   next_psn;
    logic [PsnW-1:0]                   base;
    logic [63:0]                       mask;
    logic [MaxMprBlocks-1:0]           blk_valid;
    logic [MaxMprBlocks-1:0][BlkW-1:0] blk_map;
    logic                              newest;
    logic [TsW-1:0]                    rtt;
    logic [15:0]                       ecn_count;
    logic [15:0]                       pkt_count;
    logic [7:0]                        bp_level;
    logic                              refl_marked;
    logic [PathW-1:0]                  refl_path;
    err_code_e                         code;
  } walk_job_t;

  // timer wheel request
  typedef struct packed {
    logic [NodeW-1:0]     node;
    logic [TickW-1:0]     deadline;
    logic [TimerTagW-1:0] tag;
    logic                 backoff;
  } arm_req_t;

  typedef struct packed {
    logic [NodeW-1:0]     node;
    logic [TimerTagW-1:0] tag;
    logic                 backoff;
  } expiry_t;

  // bytes of the entries the SACK being walked has freed
  typedef struct packed {logic [31:0] bytes;} acc_t;

  // unit totals
  typedef struct packed {
    logic [31:0]      acked;
    logic [31:0]      rtx;
    logic [31:0]      timeouts;
    logic [3:0][31:0] nacks;
    logic [31:0]      sacks;
    logic [31:0]      stale_sacks;
    logic [31:0]      errors;
    logic [31:0]      stale_writebacks;
    logic [15:0]      blocks_used;
    logic [15:0]      entries_used;
  } unit_stats_t;

  // internal drops, by reason
  typedef struct packed {
    logic [31:0] releases;
    logic [31:0] hdr_wait;
    logic [31:0] tags;
    logic [31:0] hdr_other;
    logic [31:0] nack_apply;
    logic [31:0] nack_lookup;
    logic [31:0] sack_beyond;
    logic [31:0] sack_closed;
  } drop_stats_t;

  // Queues are written in E2. An operation issues only if every queue it may
  // write keeps room for the operations already in E1 and E2.
  typedef enum int unsigned {
    QRecirc,
    QJob,
    QEdge,
    QRelease,
    QCtrl,
    QPlaced,
    QAck,
    QPath,
    QErr,
    QFast,
    QPktArm,
    QAckArm,
    NumQueues
  } queue_e;

  localparam int unsigned RecircDepth = 8;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned QueueCountW = 4;

  function automatic logic [NumQueues-1:0] queues_of(input op_kind_e kind);
    logic [NumQueues-1:0] mask;
    mask = '0;
    unique case (kind)
      ActCmdData: begin
        mask[QRecirc] = 1'b1;
        mask[QPktArm] = 1'b1;
        mask[QAckArm] = 1'b1;
      end
      ActCmdRtx: begin
        mask[QRecirc] = 1'b1;
        mask[QPktArm] = 1'b1;
      end
      ActCmdRelease, ActCmdErr: mask[QJob] = 1'b1;
      ActSack: begin
        mask[QJob] = 1'b1;
        mask[QEdge] = 1'b1;
        mask[QAckArm] = 1'b1;
      end
      ActNackLookup: begin
        mask[QRecirc] = 1'b1;
        mask[QErr] = 1'b1;
      end
      ActNackApply: begin
        mask[QPath] = 1'b1;
        mask[QErr] = 1'b1;
        mask[QFast] = 1'b1;
        mask[QPktArm] = 1'b1;
      end
      ActTimerEntry, ActOfferQp, ActOfferBlk, ActOfferPsn, ActDecline: mask[QRecirc] = 1'b1;
      ActAckTimer: begin
        mask[QRecirc] = 1'b1;
        mask[QCtrl] = 1'b1;
        mask[QErr] = 1'b1;
        mask[QAckArm] = 1'b1;
      end
      ActLoss: begin
        mask[QCtrl] = 1'b1;
        mask[QPath] = 1'b1;
        mask[QErr] = 1'b1;
        mask[QPktArm] = 1'b1;
      end
      ActFree: mask[QAck] = 1'b1;
      ActQpInit: mask[QEdge] = 1'b1;
      ActPlacedEmit: mask[QPlaced] = 1'b1;
      default: ;
    endcase
    return mask;
  endfunction

  // the helpers look at a few fields of the operation
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reads_slot(input op_t op);
    free_data_t free;
    free = free_data_t'(op.data[$bits(free_data_t)-1:0]);
    unique case (op.kind)
      ActFree: return free.has_entry != '0;
      ActNackApply, ActOfferPsn: return 1'b1;
      ActLoss: return !op.ift_valid;
      default: return 1'b0;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic reads_pair(input op_kind_e kind);
    return kind == ActFree;
  endfunction

  function automatic logic reads_static(input op_kind_e kind);
    return kind inside {ActNackApply, ActOfferPsn, ActTimerEntry, ActLoss};
  endfunction

  function automatic logic reads_entry(input op_t op);
    return op.kind inside {ActCmdData, ActCmdRtx, ActTimerEntry, ActDecline} || reads_slot(op) ||
        op.kind == ActLoss;
  endfunction

  function automatic logic [TickW-1:0] deadline(input logic [TickW-1:0] tick,
                                                input logic [15:0] interval);
    return tick + TickW'((interval == '0) ? 16'd1 : interval);
  endfunction

  function automatic logic rtx_holding(input logic [IftW:0] count);
    return !count[IftW] && count != '0;
  endfunction


  /* verilator lint_off UNUSEDSIGNAL */
  function automatic retx_t make_retx(input ift_static_t entry, input ift_dyn_t dyn,
                                      input logic [IftW-1:0] ift);
    retx_t retx;
    retx.qp = entry.qp;
    retx.psn = entry.psn;
    retx.last_psn = entry.last_psn;
    retx.first = entry.first;
    retx.last = entry.last;
    retx.ift = ift;
    retx.gen = dyn.gen;
    retx.msg = entry.msg;
    retx.offset = entry.offset;
    retx.len = entry.len;
    retx.attempt = dyn.attempt + 1'b1;
    retx.orig_path = dyn.path;
    retx.line = dyn.line;
    retx.lap = dyn.lap;
    retx.imm_msn = entry.imm_msn;
    return retx;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  // terms of E2 shared by the operations
  typedef struct packed {
    logic [WinSlotW-1:0] slot;
    logic [BlockPsnW-1:0] offset;
    logic [PsnW-1:0] start;
    logic in_window;
    logic entry_ok;
    logic active;
    logic outstanding;
    logic [BlockPsns-1:0] live_range;
    logic [TickW-1:0] pkt_deadline;
    logic [TickW-1:0] ack_deadline;
    logic [TickW-1:0] backoff_deadline;
    logic backoff_running;
    logic [15:0] next_interval;
    logic [WinSlotW-1:0] cum_slot;
    logic sum_found;
    logic [WinSlotW-1:0] sum_index;
    logic [WinSlotW-1:0] pick_slot;
    logic cand_found;
    logic [BlockPsnW-1:0] cand_index;
    logic [PsnW-1:0] sack_cum;
    logic [MaxMprBlocks-1:0] pass_mask;
  } exec_terms_t;

  // everything E2 writes or sends, as one operation family leaves it
  typedef struct packed {
    logic row_we;
    qp_row_t row;
    logic bits_we;
    blk_bits_t bits;
    logic dyn_we;
    ift_dyn_t dyn;
    logic static_we;
    ift_static_t entry_static;
    logic slot_we;
    logic [SlotAddrW-1:0] slot_addr;
    slot_t slot;
    logic live_set;
    logic [1:0] ift_free;
    logic blk_free;
    logic qp_set;
    acc_t acc;
    logic recirc_valid;
    op_t recirc;
    logic job_valid;
    walk_job_t job;
    logic fg_load;
    logic [BlockPsns-1:0] fg_frees;
    logic fg_release;
    logic fg_done;
    logic retire;
    logic join_queue;
    logic offer_done;
    logic found_valid;
    logic fast_valid;
    retx_t retx;
    logic pkt_arm_valid;
    arm_req_t pkt_arm;
    logic ack_arm_valid;
    arm_req_t ack_arm;
    logic edge_valid;
    edge_evt_t edge_evt;
    logic release_valid;
    release_req_t release_req;
    logic ctrl_valid;
    ctrl_req_t ctrl;
    logic placed_valid;
    placed_evt_t placed;
    logic placed_dirty;
    logic ack_valid;
    ack_evt_t ack;
    logic path_valid;
    path_evt_t path;
    logic err_valid;
    err_req_t err;
    logic cfg_rsp_valid;
    cfg_rsp_t cfg_rsp;
    logic [1:0] inc_acked;
    logic inc_rtx;
    logic inc_timeout;
    logic [3:0] inc_nack;
    logic inc_sack;
    logic inc_stale_sack;
    logic inc_error;
    logic inc_stale_wb;
    logic [3:0] inc_drop;
    logic inc_release_drop;
  } exec_out_t;

  // every output of an execution stage at rest, with the fields its operations share
  function automatic exec_out_t exec_idle(
      input logic [QpW-1:0] qp, input logic [IftW-1:0] ift, input logic [BlkW-1:0] blk,
      input logic [BlockPsnW-1:0] offset, input logic [TickW-1:0] pkt_deadline,
      input logic [TickW-1:0] ack_deadline, input logic [PsnW-1:0] next_psn,
      input ift_static_t entry, input ift_dyn_t dyn, input acc_t acc);
    exec_out_t out;
    out.row_we = 1'b0;
    out.bits_we = 1'b0;
    out.dyn_we = 1'b0;
    out.static_we = 1'b0;
    out.entry_static = '0;
    out.slot_we = 1'b0;
    out.slot_addr = {blk, offset};
    out.slot = '0;
    out.live_set = 1'b0;
    out.ift_free = '0;
    out.blk_free = 1'b0;
    out.qp_set = 1'b0;
    out.acc = acc;
    out.recirc_valid = 1'b0;
    out.recirc = '0;
    out.recirc.qp = qp;
    out.job_valid = 1'b0;
    out.job = '0;
    out.fg_load = 1'b0;
    out.fg_frees = '0;
    out.fg_release = 1'b0;
    out.fg_done = 1'b0;
    out.retire = 1'b0;
    out.join_queue = 1'b0;
    out.offer_done = 1'b0;
    out.found_valid = 1'b0;
    out.fast_valid = 1'b0;
    out.retx = make_retx(entry, dyn, ift);
    out.pkt_arm_valid = 1'b0;
    out.pkt_arm = '0;
    out.pkt_arm.node = NodeW'(ift);
    out.pkt_arm.deadline = pkt_deadline;
    out.pkt_arm.tag = {dyn.gen, dyn.attempt};
    out.ack_arm_valid = 1'b0;
    out.ack_arm = '0;
    out.ack_arm.node = NodeW'(IftEntries) + NodeW'(qp);
    out.ack_arm.deadline = ack_deadline;
    out.edge_valid = 1'b0;
    out.edge_evt = '0;
    out.edge_evt.qp = qp;
    out.release_valid = 1'b0;
    out.release_req.qp = qp;
    out.release_req.next_psn = next_psn;
    out.ctrl_valid = 1'b0;
    out.ctrl = '0;
    out.placed_valid = 1'b0;
    out.placed_dirty = 1'b0;
    out.placed = '0;
    out.placed.qp = qp;
    out.placed.code = ErrNone;
    out.ack_valid = 1'b0;
    out.ack = '0;
    out.ack.qp = qp;
    out.path_valid = 1'b0;
    out.path = '0;
    out.path.qp = qp;
    out.path.path = dyn.path;
    out.path.weight = 8'd1;
    out.err_valid = 1'b0;
    out.err.qp = qp;
    out.err.code = ErrNone;
    out.cfg_rsp_valid = 1'b0;
    out.cfg_rsp = '0;
    out.inc_acked = '0;
    out.inc_drop = '0;
    out.inc_release_drop = 1'b0;
    out.inc_rtx = 1'b0;
    out.inc_timeout = 1'b0;
    out.inc_nack = '0;
    out.inc_sack = 1'b0;
    out.inc_stale_sack = 1'b0;
    out.inc_error = 1'b0;
    out.inc_stale_wb = 1'b0;
    return out;
  endfunction

  // 16-bit serial order of SACK sequence numbers
  function automatic logic seq_newer(input logic [SackSeqW-1:0] old_seq,
                                     input logic [SackSeqW-1:0] new_seq);
    logic [SackSeqW-1:0] diff;
    diff = new_seq - old_seq;
    return diff != '0 && !diff[SackSeqW-1];
  endfunction

  // bits [lo, hi) of one block, each bound already clipped to 0..64
  function automatic logic [BlockPsns-1:0] range_mask(input logic [BlockPsnW:0] lo,
                                                      input logic [BlockPsnW:0] hi);
    logic [BlockPsns:0] upper;
    logic [BlockPsns:0] lower;
    upper = (BlockPsns + 1)'(1) << hi;
    lower = (BlockPsns + 1)'(1) << lo;
    return BlockPsns'((upper - 1'b1) & ~(lower - 1'b1));
  endfunction

  // distance of a PSN from a block start, clipped to 0..64
  function automatic logic [BlockPsnW:0] block_offset(input logic [PsnW-1:0] psn,
                                                      input logic [PsnW-1:0] start);
    logic [PsnW-1:0] diff;
    diff = psn - start;
    if (diff[PsnW-1]) return '0;
    if (diff >= PsnW'(BlockPsns)) return (BlockPsnW + 1)'(BlockPsns);
    return (BlockPsnW + 1)'(diff);
  endfunction

  function automatic logic [MprBlkW-1:0] clamp_mpr(input logic [7:0] blocks);
    if (blocks == '0) return MprBlkW'(1);
    if (blocks > 8'(MaxMprBlocks)) return MprBlkW'(MaxMprBlocks);
    return MprBlkW'(blocks);
  endfunction

endpackage
