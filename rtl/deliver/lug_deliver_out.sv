`include "lug_assert.svh"

module lug_deliver_out
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_rx_pkg::*;
  import lug_deliver_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       valid_i,
    // the operation carries fields for every stage; this one reads a few
    /* verilator lint_off UNUSEDSIGNAL */
    input dl_stage_t  op_i,
    input dl_result_t res_i,
    input dl_state_t  row_i,
    input dl_placed_t placed_i,
    input dl_ctx_t    ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [7:0] bp_level_i,

    input  logic                   cfg_write_i,
    input  logic     [CfgRowW-1:0] cfg_wdata_i,
    input  logic     [CfgRowW-1:0] unit_row_i,
    output logic                   cfg_rsp_valid_o,
    output cfg_rsp_t               cfg_rsp_o,
    output logic                   unit_load_o,
    output logic     [CfgRowW-1:0] unit_wdata_o,

    output logic                 cmd_valid_o,
    output dl_cmd_t              cmd_o,
    output logic                 mark_valid_o,
    output dl_mark_t             mark_o,
    output logic                 arr_valid_o,
    output arrival_t             arr_o,
    output logic                 snap_valid_o,
    output snapshot_t            snap_o,

    output logic [UnitCounters-1:0] unit_inc_o
);

  logic [SeqW-1:0] write_seq_q;

  logic [RxLineCountW-1:0] lines;
  logic write;
  logic [1:0] bursts;
  logic data_drop;
  logic [MarkNumW-1:0] mark_number;

  // a data packet for a QP that is not ready gets no arrival, only its lines back
  assign data_drop = op_i.op == DlData && !(res_i.is_new || res_i.dup || res_i.nack);
  assign lines = (!op_i.pkt.trimmed && !op_i.pkt.no_buf) ?
      RxLineCountW'((32'(op_i.pkt.len) + PlaneBytes - 1) / PlaneBytes) : '0;
  assign write = res_i.is_new && op_i.pkt.len != '0;
  // the QP's mark count ahead of this operation's own mark
  assign mark_number = row_i.marks - MarkNumW'(res_i.moved);
  assign bursts = !write ? 2'd0 : (13'(op_i.pkt.va[11:0]) + 13'(op_i.pkt.len) > 13'd4096) ?
      2'd2 : 2'd1;

  assign cmd_valid_o = valid_i && op_i.op == DlData && (write || lines != '0);
  assign cmd_o = '{
          write: write,
          plane: op_i.pkt.plane,
          buf_line: op_i.pkt.buf_line,
          lines: lines,
          len: op_i.pkt.len,
          va: op_i.pkt.va,
          qp: op_i.qp,
          psn: op_i.pkt.psn,
          attempt: op_i.pkt.attempt,
          ev: op_i.pkt.ev,
          mark_number: mark_number
      };

  assign mark_valid_o = valid_i && res_i.moved;
  assign mark_o = '{
          qp: op_i.qp,
          cum_ack: row_i.cum_ack,
          seq: write_seq_q + SeqW'(bursts),
          number: mark_number
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seq_q <= '0;
    end else if (valid_i) begin
      write_seq_q <= write_seq_q + SeqW'(bursts);
    end
  end

  // arrivals: the packet's own, then an MPR change one cycle later
  arrival_t arr_pkt;
  arrival_t arr_mpr;
  logic arr_pkt_valid;
  logic arr_mpr_valid;
  logic mpr_next_q;
  arrival_t mpr_next_data_q;

  always_comb begin
    arr_pkt = '0;
    arr_pkt.qp = op_i.qp;
    arr_pkt.psn = op_i.pkt.psn;
    arr_pkt.hole = res_i.hole;
    arr_pkt.attempt = op_i.pkt.attempt;
    arr_pkt.len = op_i.pkt.len;
    arr_pkt.ecn_ce = op_i.pkt.ecn_ce;
    arr_pkt.ev = op_i.pkt.ev;
    arr_pkt.path = op_i.pkt.path;
    arr_pkt.plane = op_i.pkt.plane;
    arr_pkt.tx_ts = op_i.pkt.tx_ts;
    arr_pkt.arrival_ts = op_i.pkt.arrival_ts;
    arr_pkt.reason = res_i.nack ? res_i.reason : NackNone;
    arr_pkt.kind = res_i.is_new ? ArrNew : res_i.dup ? ArrDup : ArrNack;
    arr_mpr = '0;
    arr_mpr.kind = ArrMprChg;
    arr_mpr.qp = op_i.qp;
    arr_mpr.psn = row_i.cum_ack;
  end

  assign arr_pkt_valid = valid_i && (res_i.is_new || res_i.dup || res_i.nack);
  assign arr_mpr_valid = valid_i && (res_i.grant || res_i.shrink);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpr_next_q <= 1'b0;
    end else begin
      mpr_next_q <= arr_pkt_valid && arr_mpr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    mpr_next_data_q <= arr_mpr;
  end

  assign arr_valid_o = arr_pkt_valid || arr_mpr_valid || mpr_next_q;
  assign arr_o = mpr_next_q ? mpr_next_data_q : arr_pkt_valid ? arr_pkt : arr_mpr;

  // snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_o <= 1'b0;
    end else begin
      snap_valid_o <= valid_i && op_i.op == DlSnap;
    end
  end

  snapshot_t snap;

  always_comb begin
    snap = '0;
    snap.qp = op_i.qp;
    if (op_i.live) begin
      snap.cum_ack = row_i.cum_ack;
      snap.placed_psn = placed_i.placed;
      snap.bitmap_base = psn_block_start(row_i.cum_ack) + (PsnW'(res_i.snap_rel) << BlockPsnW);
      snap.bitmap = res_i.snap_bits;
      snap.more = res_i.snap_more;
      snap.mpr_blocks = 8'(row_i.mpr);
      snap.imm_limit = imm_limit(ctx_i.imm_ring_log2);
    end
    snap.bp_level = bp_level_i;
  end

  always_ff @(posedge clk_i) begin
    snap_o <= snap;
  end

  // configuration answers
  qpc_t rsp_qpc;
  logic [CfgRowW-1:0] stat_row;

  always_comb begin
    rsp_qpc = '0;
    rsp_qpc.rx_base = ctx_i.rx_base;
    rsp_qpc.rx_len = ctx_i.rx_len;
    rsp_qpc.rx_rkey = ctx_i.rx_rkey;
    rsp_qpc.imm_ring_base = ctx_i.imm_ring_base;
    rsp_qpc.imm_ring_log2 = ctx_i.imm_ring_log2;
    rsp_qpc.mpr_max_blocks = ctx_i.mpr_max_blocks;
    stat_row = '0;
    stat_row[95:0] = stats_row(row_i.stats);
    stat_row[119:96] = row_i.cum_ack;
    stat_row[143:120] = row_i.edge_psn;
    stat_row[167:144] = row_i.high;
    stat_row[168+:MprBlkW] = row_i.mpr;
    stat_row[176+:RunW] = row_i.run_len;
    stat_row[184] = row_i.error;
    stat_row[185] = op_i.live;
    stat_row[215:192] = placed_i.placed;
    stat_row[231:216] = placed_i.next_msn;
    stat_row[232] = placed_i.failed;
  end

  logic cfg_answer;

  assign cfg_answer = valid_i &&
      op_i.op inside {DlQpcWrite, DlQpcRead, DlStatRead, DlStatWrite, DlCfgAnswer};
  assign unit_load_o = cfg_answer && op_i.cfg_unit && cfg_write_i;
  assign unit_wdata_o = cfg_wdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rsp_valid_o <= 1'b0;
    end else begin
      cfg_rsp_valid_o <= cfg_answer;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_rsp_o.err   <= op_i.cfg_err;
    cfg_rsp_o.rdata <= '0;
    if (!cfg_write_i) begin
      case (op_i.op)
        DlQpcRead: cfg_rsp_o.rdata <= CfgRowW'(rsp_qpc);
        DlStatRead: cfg_rsp_o.rdata <= stat_row;
        DlCfgAnswer: cfg_rsp_o.rdata <= op_i.cfg_unit ? unit_row_i : '0;
        default: ;
      endcase
    end
  end

  // unit counters
  always_comb begin
    unit_inc_o = '0;
    if (valid_i) begin
      unit_inc_o[UstDropQp]   = data_drop;
      unit_inc_o[UstGrants]   = res_i.grant;
      unit_inc_o[UstShrinks]  = res_i.shrink;
      unit_inc_o[UstIdleFree] = op_i.op == DlSweep && res_i.release_all;
      unit_inc_o[UstNoBlock]  = res_i.no_block;
    end
  end

  `LUG_ASSERT(one_arrival_source, !(mpr_next_q && arr_pkt_valid))
  `LUG_ASSERT(snapshot_in_run, !(valid_i && op_i.op == DlSnap) || res_i.snap_rel == '0 ||
              res_i.snap_rel < row_i.run_len)

endmodule
