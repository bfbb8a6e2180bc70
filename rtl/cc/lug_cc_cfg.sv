`include "lug_assert.svh"

module lug_cc_cfg
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_cc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic odd_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    output logic               op_pending_o,
    output logic               op_aged_o,
    output logic [    QpW-1:0] op_index_o,
    output logic               op_write_o,
    output logic               op_stats_o,
    output logic [        3:0] op_profile_o,
    output logic [       15:0] op_init_kb_o,
    input  logic               op_taken_i,
    input  logic               done_i,
    input  logic [CfgRowW-1:0] done_rdata_i,

    output cc_profile_t [NumCcProfiles-1:0] profiles_o,

    input logic count_ack_i,
    input logic count_cmd_i,
    input logic count_gate_i,
    input logic count_dec_i,
    input logic count_inc_i,
    input logic count_path_i
);

  localparam int unsigned AgeLimit = 8;

  logic live_q;
  logic busy_q;
  logic op_pending_q;
  logic direct_q;
  logic [3:0] age_q;
  logic write_q;
  logic [CfgTableW-1:0] table_q;
  logic [CfgIndexW-1:0] index_q;
  logic [CfgRowW-1:0] wdata_q;
  // the QP context carries fields of other units
  /* verilator lint_off UNUSEDSIGNAL */
  qpc_t qpc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept;
  logic row_table;
  logic rsp_valid_q;
  cfg_rsp_t rsp_q;
  logic [CfgRowW-1:0] direct_rdata;
  logic direct_err;
  cc_profile_t [NumCcProfiles-1:0] profile_q;

  assign qpc = wdata_q[$bits(qpc_t)-1:0];
  assign cfg_req_ready_o = live_q && !busy_q;
  assign accept = cfg_req_valid_i && cfg_req_ready_o;
  assign row_table = (cfg_req_i.table_id == TblQpc || cfg_req_i.table_id == TblStats) &&
      32'(cfg_req_i.index) < NumQp;

  // row operations go down the pipeline at low priority, with priority after a wait
  assign op_pending_o = op_pending_q;
  assign op_aged_o = 32'(age_q) >= AgeLimit;
  assign op_index_o = QpW'(index_q);
  assign op_write_o = write_q;
  assign op_stats_o = table_q == TblStats;
  assign op_profile_o = qpc.cc_profile;
  assign op_init_kb_o = qpc.init_window_kb;
  assign profiles_o = profile_q;

  // no request is taken in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // unit counters
  logic [31:0] stat_acks_q;
  logic [31:0] stat_cmds_q;
  logic [31:0] stat_gate_events_q;
  logic [31:0] stat_decreases_q;
  logic [31:0] stat_increases_q;
  logic [31:0] stat_path_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_acks_q <= '0;
      stat_cmds_q <= '0;
      stat_gate_events_q <= '0;
      stat_decreases_q <= '0;
      stat_increases_q <= '0;
      stat_path_events_q <= '0;
    end else begin
      stat_acks_q <= stat_acks_q + 32'(count_ack_i);
      stat_cmds_q <= stat_cmds_q + 32'(count_cmd_i);
      stat_gate_events_q <= stat_gate_events_q + 32'(count_gate_i);
      stat_decreases_q <= stat_decreases_q + 32'(count_dec_i);
      stat_increases_q <= stat_increases_q + 32'(count_inc_i);
      stat_path_events_q <= stat_path_events_q + 32'(count_path_i);
    end
  end

  // profile table and the unit row answer at once
  always_comb begin
    direct_rdata = '0;
    direct_err   = 1'b1;
    if (table_q == TblCcProfile && 32'(index_q) < NumCcProfiles) begin
      direct_err = 1'b0;
      if (!write_q) begin
        direct_rdata[$bits(cc_profile_t)-1:0] = profile_q[index_q[CcProfW-1:0]];
      end
    end else if (table_q == TblStats && index_q == CcStatsUnitRow) begin
      direct_err = write_q;
      if (!write_q) begin
        direct_rdata[31:0] = stat_acks_q;
        direct_rdata[63:32] = stat_cmds_q;
        direct_rdata[95:64] = stat_gate_events_q;
        direct_rdata[127:96] = stat_decreases_q;
        direct_rdata[159:128] = stat_increases_q;
        direct_rdata[191:160] = stat_path_events_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      op_pending_q <= 1'b0;
      direct_q <= 1'b0;
      age_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      profile_q <= {NumCcProfiles{CcProfileDefault}};
    end else begin
      rsp_valid_q <= 1'b0;
      if (accept) begin
        busy_q <= 1'b1;
        op_pending_q <= row_table;
        direct_q <= !row_table;
        age_q <= '0;
      end
      if (op_pending_q && !odd_i && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (op_taken_i) begin
        op_pending_q <= 1'b0;
      end
      if (direct_q) begin
        direct_q <= 1'b0;
        busy_q <= 1'b0;
        rsp_valid_q <= 1'b1;
        rsp_q.err <= direct_err;
        rsp_q.rdata <= direct_rdata;
        if (write_q && !direct_err && table_q == TblCcProfile) begin
          profile_q[index_q[CcProfW-1:0]] <= wdata_q[$bits(cc_profile_t)-1:0];
        end
      end else if (done_i) begin
        busy_q <= 1'b0;
        rsp_valid_q <= 1'b1;
        rsp_q.err <= 1'b0;
        rsp_q.rdata <= done_rdata_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      write_q <= cfg_req_i.write;
      table_q <= cfg_req_i.table_id;
      index_q <= cfg_req_i.index;
      wdata_q <= cfg_req_i.wdata;
    end
  end

  // the unit field only routes the request here
  logic unused_unit;
  assign unused_unit = ^cfg_req_i.unit;

  assign cfg_rsp_valid_o = rsp_valid_q;
  assign cfg_rsp_o = rsp_q;

  `LUG_ASSERT(taken_when_pending, !op_taken_i || op_pending_q)
  `LUG_ASSERT(done_expected, !done_i || (busy_q && !op_pending_q && !direct_q))
  `LUG_ASSERT(one_answer_source, !(direct_q && done_i))

endmodule
