`include "lug_assert.svh"

module lug_cc
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_cc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic     [TsW-1:0] now_i,
    input glb_cfg_t           glb_i,

    input  logic     cfg_req_valid_i,
    output logic     cfg_req_ready_o,
    input  cfg_req_t cfg_req_i,
    output logic     cfg_rsp_valid_o,
    output cfg_rsp_t cfg_rsp_o,

    input  logic          qp_evt_valid_i,
    output logic          qp_evt_ready_o,
    input  qp_state_evt_t qp_evt_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    // only the kind, QP and length of a commit copy matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     ack_evt_valid_i,
    output logic     ack_evt_ready_o,
    input  ack_evt_t ack_evt_i,

    output logic      gate_valid_o,
    input  logic      gate_ready_i,
    output gate_evt_t gate_o,

    output logic      path_evt_valid_o,
    input  logic      path_evt_ready_i,
    output path_evt_t path_evt_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned GateDepth = 8;
  localparam int unsigned PathDepth = 4;

  // slot phase: even cycles admit and read, odd cycles write
  logic odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q <= 1'b0;
    end else begin
      odd_q <= !odd_q;
    end
  end

  // pipeline registers; every stage keeps the whole operation and synthesis drops the fields
  // a stage does not read
  logic [Stages:1] s_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cc_op_t [Stages:1] s_op_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // congestion profiles
  cc_profile_t [NumCcProfiles-1:0] profiles;

  // configuration operations
  logic cfg_op_pending;
  logic cfg_op_aged;
  logic [QpW-1:0] cfg_op_index;
  logic cfg_op_write;
  logic cfg_op_stats;
  logic [3:0] cfg_op_profile;
  logic [15:0] cfg_op_init_kb;
  logic cfg_op_taken;
  logic cfg_done;
  logic [CfgRowW-1:0] cfg_done_rdata;

  // admission
  logic [3:0] gate_count;
  logic [2:0] path_count;
  logic wheel_valid;
  logic wheel_ready;
  logic [QpW-1:0] wheel_qp;
  logic wheel_valid_next;
  logic [QpW-1:0] wheel_qp_next;
  logic admit;
  cc_op_t admit_op;

  lug_cc_admit #(
      .Stages   (Stages),
      .GateDepth(GateDepth),
      .PathDepth(PathDepth)
  ) u_admit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now_i),
      .odd_i             (odd_q),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (cmd_ready_o),
      .cmd_i             (cmd_i),
      .qp_evt_valid_i    (qp_evt_valid_i),
      .qp_evt_ready_o    (qp_evt_ready_o),
      .qp_evt_i          (qp_evt_i),
      .ack_evt_valid_i   (ack_evt_valid_i),
      .ack_evt_ready_o   (ack_evt_ready_o),
      .ack_evt_i         (ack_evt_i),
      .wheel_valid_i     (wheel_valid),
      .wheel_qp_i        (wheel_qp),
      .wheel_valid_next_i(wheel_valid_next),
      .wheel_qp_next_i   (wheel_qp_next),
      .wheel_ready_o     (wheel_ready),
      .cfg_pending_i     (cfg_op_pending),
      .cfg_aged_i        (cfg_op_aged),
      .cfg_index_i       (cfg_op_index),
      .cfg_write_i       (cfg_op_write),
      .cfg_stats_i       (cfg_op_stats),
      .cfg_profile_i     (cfg_op_profile),
      .cfg_init_kb_i     (cfg_op_init_kb),
      .cfg_taken_o       (cfg_op_taken),
      .stage_valid_i     (s_valid_q),
      .stage_ops_i       (s_op_q),
      .gate_count_i      (gate_count),
      .path_count_i      (path_count),
      .admit_o           (admit),
      .admit_op_o        (admit_op)
  );

  // per-QP rows, single port: reads on even cycles, write-backs on odd cycles
  logic row_we;
  cc_row_t row_write;
  logic [CcRowW-1:0] row_rdata;
  logic [NumQp-1:0] row_valid_q;
  logic s1_row_valid_q;

  lug_ram_sp #(
      .Depth(NumQp),
      .Width(CcRowW)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (admit || row_we),
      .we_i   (row_we),
      .addr_i (row_we ? s_op_q[Stages].qp : admit_op.qp),
      .wdata_i(row_write),
      .rdata_o(row_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      s1_row_valid_q <= 1'b0;
    end else begin
      if (row_we) begin
        row_valid_q[s_op_q[Stages].qp] <= 1'b1;
      end
      if (admit) begin
        s1_row_valid_q <= row_valid_q[admit_op.qp];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= '0;
    end else begin
      s_valid_q <= {s_valid_q[Stages-1:1], admit};
    end
  end

  always_ff @(posedge clk_i) begin
    s_op_q <= {s_op_q[Stages-1:1], admit_op};
  end

  // stages 1 to 4: the window law
  cc_row_t row1;
  cc_profile_t prof1;
  cc_row_t s5_row_q;
  logic [15:0] s5_min_kb_q;
  logic [15:0] s5_max_kb_q;
  logic [15:0] s5_init_kb_q;
  logic s5_pace_enable_q;
  logic [WindowW-1:0] s5_in_flight_q;
  logic [RttW-1:0] s5_srtt_q;
  logic [RttW-1:0] s5_min_rtt_q;
  logic [WindowW-1:0] s5_window_q;
  logic s5_decreased_q;
  logic s5_increased_q;
  logic [TsW-1:0] s5_next_send_q;

  assign row1  = s1_row_valid_q ? cc_row_t'(row_rdata) : '0;
  assign prof1 = profiles[row1.profile];

  lug_cc_law u_law (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ops_i           (s_op_q[4:1]),
      .row_i           (row1),
      .prof_i          (prof1),
      .s5_row_o        (s5_row_q),
      .s5_min_kb_o     (s5_min_kb_q),
      .s5_max_kb_o     (s5_max_kb_q),
      .s5_init_kb_o    (s5_init_kb_q),
      .s5_pace_enable_o(s5_pace_enable_q),
      .s5_in_flight_o  (s5_in_flight_q),
      .s5_srtt_o       (s5_srtt_q),
      .s5_min_rtt_o    (s5_min_rtt_q),
      .s5_window_o     (s5_window_q),
      .s5_decreased_o  (s5_decreased_q),
      .s5_increased_o  (s5_increased_q),
      .s5_next_send_o  (s5_next_send_q)
  );

  // stage 5: clamp, gates, write-back and events
  logic wheel_insert;
  logic [TsW-1:0] wheel_time;
  logic [WheelSlotW-1:0] wheel_slot;
  logic wheel_pull;
  logic [WheelSlotW-1:0] wheel_pull_slot;
  logic count_ack;
  logic count_cmd;
  logic count_gate;
  logic count_path;

  lug_cc_emit #(
      .GateDepth(GateDepth),
      .PathDepth(PathDepth)
  ) u_emit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (s_valid_q[Stages]),
      .op_i             (s_op_q[Stages]),
      .row_i            (s5_row_q),
      .min_kb_i         (s5_min_kb_q),
      .max_kb_i         (s5_max_kb_q),
      .init_kb_i        (s5_init_kb_q),
      .pace_enable_i    (s5_pace_enable_q),
      .in_flight_i      (s5_in_flight_q),
      .srtt_i           (s5_srtt_q),
      .min_rtt_i        (s5_min_rtt_q),
      .window_i         (s5_window_q),
      .decreased_i      (s5_decreased_q),
      .next_send_i      (s5_next_send_q),
      .wheel_slot_i     (wheel_slot),
      .row_we_o         (row_we),
      .row_o            (row_write),
      .wheel_insert_o   (wheel_insert),
      .wheel_time_o     (wheel_time),
      .wheel_pull_o     (wheel_pull),
      .wheel_pull_slot_o(wheel_pull_slot),
      .cfg_done_o       (cfg_done),
      .cfg_done_rdata_o (cfg_done_rdata),
      .count_ack_o      (count_ack),
      .count_cmd_o      (count_cmd),
      .count_gate_o     (count_gate),
      .count_path_o     (count_path),
      .gate_valid_o     (gate_valid_o),
      .gate_ready_i     (gate_ready_i),
      .gate_o           (gate_o),
      .gate_count_o     (gate_count),
      .path_evt_valid_o (path_evt_valid_o),
      .path_evt_ready_i (path_evt_ready_i),
      .path_evt_o       (path_evt_o),
      .path_count_o     (path_count)
  );

  // pacer wheel
  lug_cc_wheel u_wheel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (now_i),
      .odd_i        (odd_q),
      .insert_i     (wheel_insert),
      .insert_qp_i  (s_op_q[Stages].qp),
      .insert_time_i(wheel_time),
      .insert_slot_o(wheel_slot),
      .pull_i       (wheel_pull),
      .pull_slot_i  (wheel_pull_slot),
      .op_valid_o   (wheel_valid),
      .op_ready_i   (wheel_ready),
      .op_qp_o      (wheel_qp),
      .op_valid_d_o (wheel_valid_next),
      .op_qp_d_o    (wheel_qp_next)
  );

  // configuration bus, profiles and unit counters
  lug_cc_cfg u_cfg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .odd_i          (odd_q),
      .cfg_req_valid_i(cfg_req_valid_i),
      .cfg_req_ready_o(cfg_req_ready_o),
      .cfg_req_i      (cfg_req_i),
      .cfg_rsp_valid_o(cfg_rsp_valid_o),
      .cfg_rsp_o      (cfg_rsp_o),
      .op_pending_o   (cfg_op_pending),
      .op_aged_o      (cfg_op_aged),
      .op_index_o     (cfg_op_index),
      .op_write_o     (cfg_op_write),
      .op_stats_o     (cfg_op_stats),
      .op_profile_o   (cfg_op_profile),
      .op_init_kb_o   (cfg_op_init_kb),
      .op_taken_i     (cfg_op_taken),
      .done_i         (cfg_done),
      .done_rdata_i   (cfg_done_rdata),
      .profiles_o     (profiles),
      .count_ack_i    (count_ack),
      .count_cmd_i    (count_cmd),
      .count_gate_i   (count_gate),
      .count_dec_i    (count_ack && s5_decreased_q),
      .count_inc_i    (count_ack && s5_increased_q),
      .count_path_i   (count_path)
  );

  // the global settings carry nothing for this unit
  logic unused_glb;
  assign unused_glb = ^glb_i;

  `LUG_ASSERT(write_on_odd, !row_we || odd_q)

endmodule
