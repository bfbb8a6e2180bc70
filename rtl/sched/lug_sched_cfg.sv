`include "lug_assert.svh"

module lug_sched_cfg
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic odd_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    input logic                      lane_read_i,
    input logic                      row_written_i,
    input logic           [RowW-1:0] row_rdata_i,
    input sched_stats_t              stats_i,
    input sched_credits_t            credits_i,
    input logic           [   QpW:0] ring_count_i,

    output logic                 op_pending_o,
    output logic                 aged_o,
    output logic                 write_o,
    output logic       [QpW-1:0] qp_o,
    output sched_qpc_t           qpc_o,
    output sched_row_t           row_new_o
);

  localparam int unsigned CfgAgeLimit = 8;

  logic cfg_busy_q;
  typedef struct packed {
    logic                 write;
    logic [CfgTableW-1:0] table_id;
    logic [CfgIndexW-1:0] index;
    sched_qpc_t           qpc;
  } cfg_hold_t;

  cfg_hold_t cfg_q;
  // the QP context carries fields of other units
  /* verilator lint_off UNUSEDSIGNAL */
  qpc_t cfg_req_qpc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cfg_op_pending_q;
  logic [3:0] cfg_age_q;
  logic cfg_accept;
  logic cfg_row_table;
  logic cfg_direct;
  logic cfg_direct_q;
  logic cfg_rsp_valid_q;
  cfg_rsp_t cfg_rsp_q;
  logic cfg_lane_q;
  logic cfg_lane_row_valid_q;
  sched_row_t cfg_row;
  qpc_t cfg_qpc_read;
  logic [CfgRowW-1:0] cfg_lane_rdata;
  logic [CfgRowW-1:0] unit_row;

  assign cfg_req_qpc = cfg_req_i.wdata[$bits(qpc_t)-1:0];
  assign cfg_req_ready_o = !cfg_busy_q;
  assign cfg_accept = cfg_req_valid_i && !cfg_busy_q;
  assign cfg_row_table = (cfg_req_i.table_id == TblQpc || cfg_req_i.table_id == TblStats) &&
      32'(cfg_req_i.index) < NumQp;

  logic cfg_read;
  logic cfg_write;
  logic [QpW-1:0] cfg_qp;
  sched_row_t cfg_row_new;
  sched_stats_t stats;
  sched_credits_t credits;

  assign cfg_read = lane_read_i;
  assign stats = stats_i;
  assign credits = credits_i;

  // unit rows
  always_comb begin
    unit_row = '0;
    if (cfg_q.index == StatsUnitRow) begin
      unit_row[31:0] = stats.data_pkts;
      unit_row[95:32] = 64'(stats.data_bytes);
      unit_row[127:96] = stats.retx_pkts;
      unit_row[159:128] = stats.ctrl_frames;
      unit_row[191:160] = stats.releases;
      unit_row[223:192] = stats.releases_dropped;
      unit_row[255:224] = stats.err_markers;
      unit_row[287:256] = stats.retx_dropped;
      unit_row[319:288] = stats.resident_retx;
      unit_row[351:320] = stats.retx_stale;
      unit_row[383:352] = stats.retx_no_path;
    end else begin
      unit_row[15:0]  = 16'(credits.ift_free);
      unit_row[31:16] = 16'(credits.line_free);
      unit_row[47:32] = 16'(credits.blk_free);
      unit_row[63:48] = 16'(credits.pins);
      unit_row[79:64] = 16'(ring_count_i);
    end
  end

  assign cfg_direct = cfg_direct_q;

  // configuration lane: the row read in the even cycle is answered, and for a context write
  // written back, in the odd cycle after it
  assign cfg_qp = QpW'(cfg_q.index);
  assign cfg_row = cfg_lane_row_valid_q ? sched_row_t'(row_rdata_i) : '0;
  assign cfg_write = cfg_lane_q && cfg_q.write && cfg_q.table_id == TblQpc;

  always_comb begin
    cfg_row_new = cfg_row;
    cfg_row_new.mtu = cfg_q.qpc.mtu;
    cfg_row_new.quantum = cfg_q.qpc.quantum;
    cfg_row_new.mpr_max_blocks = cfg_q.qpc.mpr_max_blocks;
    cfg_row_new.imm_ring_log2 = cfg_q.qpc.imm_ring_log2;
  end

  always_comb begin
    cfg_qpc_read = '0;
    cfg_qpc_read.mtu = cfg_row.mtu;
    cfg_qpc_read.quantum = cfg_row.quantum;
    cfg_qpc_read.mpr_max_blocks = cfg_row.mpr_max_blocks;
    cfg_qpc_read.imm_ring_log2 = cfg_row.imm_ring_log2;
    cfg_lane_rdata = '0;
    if (cfg_q.write) begin
      cfg_lane_rdata = '0;
    end else if (cfg_q.table_id == TblStats) begin
      cfg_lane_rdata[31:0]   = cfg_row.stat_pkts;
      cfg_lane_rdata[95:32]  = 64'(cfg_row.stat_bytes);
      cfg_lane_rdata[127:96] = cfg_row.stat_retx;
    end else begin
      cfg_lane_rdata[$bits(qpc_t)-1:0] = cfg_qpc_read;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_lane_q <= 1'b0;
    end else begin
      cfg_lane_q <= cfg_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_read) begin
      cfg_lane_row_valid_q <= row_written_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_busy_q <= 1'b0;
      cfg_op_pending_q <= 1'b0;
      cfg_age_q <= '0;
      cfg_rsp_valid_q <= 1'b0;
      cfg_rsp_q <= '0;
      cfg_direct_q <= 1'b0;
    end else begin
      cfg_rsp_valid_q <= 1'b0;
      if (cfg_accept) begin
        cfg_busy_q <= 1'b1;
        cfg_op_pending_q <= cfg_row_table;
        cfg_direct_q <= !cfg_row_table;
        cfg_age_q <= '0;
      end
      if (cfg_op_pending_q && !odd_i && cfg_age_q != '1) begin
        cfg_age_q <= cfg_age_q + 1'b1;
      end
      if (cfg_read) begin
        cfg_op_pending_q <= 1'b0;
      end
      if (cfg_direct) begin
        cfg_busy_q <= 1'b0;
        cfg_direct_q <= 1'b0;
        cfg_rsp_valid_q <= 1'b1;
        cfg_rsp_q.err <= !(cfg_q.table_id == TblStats && !cfg_q.write &&
                           (cfg_q.index == StatsUnitRow || cfg_q.index == StatsCreditRow));
        cfg_rsp_q.rdata <= cfg_q.write ? '0 : unit_row;
      end else if (cfg_lane_q) begin
        cfg_busy_q <= 1'b0;
        cfg_rsp_valid_q <= 1'b1;
        cfg_rsp_q.err <= 1'b0;
        cfg_rsp_q.rdata <= cfg_lane_rdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (cfg_accept) begin
      cfg_q <= '{
          write: cfg_req_i.write,
          table_id: cfg_req_i.table_id,
          index: cfg_req_i.index,
          qpc: '{
              mtu: cfg_req_qpc.mtu,
              quantum: cfg_req_qpc.quantum,
              mpr_max_blocks: cfg_req_qpc.mpr_max_blocks,
              imm_ring_log2: cfg_req_qpc.imm_ring_log2
          }
      };
    end
  end

  assign cfg_rsp_valid_o = cfg_rsp_valid_q;
  assign cfg_rsp_o = cfg_rsp_q;

  assign op_pending_o = cfg_op_pending_q;
  assign aged_o = cfg_op_pending_q && 32'(cfg_age_q) >= CfgAgeLimit;
  assign write_o = cfg_write;
  assign qp_o = cfg_qp;
  assign qpc_o = cfg_q.qpc;
  assign row_new_o = cfg_row_new;

  // the bus unit field is decoded before this unit
  logic unused_unit;
  assign unused_unit = ^cfg_req_i.unit;

  `LUG_ASSERT(lane_expected, !cfg_lane_q || (cfg_busy_q && !cfg_op_pending_q))
  `LUG_ASSERT(lane_read_pending, !cfg_read || cfg_op_pending_q)

endmodule

