`include "lug_assert.svh"

module lug_cc_emit
  import lug_cfg_pkg::*;
  import lug_pkg::*;
  import lug_cc_pkg::*;
#(
    parameter int unsigned GateDepth = 8,
    parameter int unsigned PathDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // the operation in S5 and the law's results for it
    input logic                     valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input cc_op_t                   op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input cc_row_t                  row_i,
    input logic    [          15:0] min_kb_i,
    input logic    [          15:0] max_kb_i,
    input logic    [          15:0] init_kb_i,
    input logic                     pace_enable_i,
    input logic    [   WindowW-1:0] in_flight_i,
    input logic    [      RttW-1:0] srtt_i,
    input logic    [      RttW-1:0] min_rtt_i,
    input logic    [   WindowW-1:0] window_i,
    input logic                     decreased_i,
    input logic    [       TsW-1:0] next_send_i,
    input logic    [WheelSlotW-1:0] wheel_slot_i,

    output logic                     row_we_o,
    output cc_row_t                  row_o,
    output logic                     wheel_insert_o,
    output logic    [       TsW-1:0] wheel_time_o,
    output logic                     wheel_pull_o,
    output logic    [WheelSlotW-1:0] wheel_pull_slot_o,
    output logic                     cfg_done_o,
    output logic    [   CfgRowW-1:0] cfg_done_rdata_o,
    output logic                     count_ack_o,
    output logic                     count_cmd_o,
    output logic                     count_gate_o,
    output logic                     count_path_o,

    output logic            gate_valid_o,
    input  logic            gate_ready_i,
    output gate_evt_t       gate_o,
    output logic      [3:0] gate_count_o,

    output logic            path_evt_valid_o,
    input  logic            path_evt_ready_i,
    output path_evt_t       path_evt_o,
    output logic      [2:0] path_count_o
);

  // clamp, gates and write-back
  logic [WindowW-1:0] window_min;
  logic [WindowW-1:0] window_max;
  logic [WindowW-1:0] window_clamped;
  logic [WindowW-1:0] init_window;
  logic ready;
  logic pace_closed;
  logic gate_push_window;
  logic gate_push_pacer;
  gate_evt_t gate_window;
  gate_evt_t gate_pacer;
  logic path_push;
  path_evt_t path_evt;
  qpc_t qpc_read;

  assign window_min = WindowW'(min_kb_i) << 10;
  assign window_max = WindowW'(max_kb_i) << 10;
  assign init_window = WindowW'((row_i.init_window_kb != '0) ? row_i.init_window_kb :
                                 init_kb_i) << 10;
  assign ready = row_i.state == QpReady;
  assign pace_closed = psn_like_later(next_send_i, op_i.now);

  function automatic logic [WindowW-1:0] clamp(input logic [WindowW-1:0] value,
                                               input logic [WindowW-1:0] low,
                                               input logic [WindowW-1:0] high);
    if (value > high) begin
      return high;
    end else if (value < low) begin
      return low;
    end
    return value;
  endfunction

  assign window_clamped = clamp(window_i, window_min, window_max);

  always_comb begin
    qpc_read = '0;
    qpc_read.cc_profile = row_i.profile;
    qpc_read.init_window_kb = row_i.init_window_kb;
  end

  always_comb begin
    row_o = row_i;
    row_we_o = 1'b0;
    gate_push_window = 1'b0;
    gate_push_pacer = 1'b0;
    gate_window = '{qp: op_i.qp, gate: GateWindow, open: 1'b1};
    gate_pacer = '{qp: op_i.qp, gate: GatePacer, open: 1'b1};
    wheel_insert_o = 1'b0;
    wheel_time_o = next_send_i;
    wheel_pull_o = 1'b0;
    wheel_pull_slot_o = row_i.slot;
    path_push = 1'b0;
    path_evt = '{
        qp: op_i.qp,
        path: op_i.ack.refl_path,
        kind: op_i.ack.refl_marked ? PathEvtEcn : PathEvtClean,
        weight: op_i.ack.refl_marked ? ecn_weight(op_i.ack.ecn_count) : 8'd0
    };
    cfg_done_o = 1'b0;
    cfg_done_rdata_o = '0;
    count_ack_o = 1'b0;
    count_cmd_o = 1'b0;

    if (valid_i) begin
      case (op_i.kind)
        CcOpAck: begin
          if (ready) begin
            row_we_o = 1'b1;
            count_ack_o = 1'b1;
            row_o.in_flight = in_flight_i;
            row_o.srtt = srtt_i;
            row_o.min_rtt = min_rtt_i;
            row_o.window = window_clamped;
            if (decreased_i) begin
              row_o.last_decrease = op_i.now;
            end
            path_push = op_i.ack.refl_valid;
          end
        end
        CcOpCmd: begin
          if (ready) begin
            row_we_o = 1'b1;
            count_cmd_o = 1'b1;
            row_o.in_flight = in_flight_i;
            if (pace_enable_i) begin
              row_o.next_send = next_send_i;
              if (pace_closed && row_i.pacer_open) begin
                row_o.pacer_open = 1'b0;
                gate_push_pacer  = 1'b1;
                gate_pacer.open  = 1'b0;
              end
              if (pace_closed && !row_i.linked) begin
                row_o.linked   = 1'b1;
                wheel_insert_o = 1'b1;
              end
            end
          end
        end
        CcOpErr: begin
          // the QP is released; no gate moves from here on
          row_we_o = 1'b1;
          row_o.in_flight = '0;
          row_o.state = QpError;
        end
        CcOpWheel: begin
          if (row_i.linked) begin
            row_we_o = 1'b1;
            if (ready && psn_like_later(row_i.next_send, op_i.now)) begin
              wheel_insert_o = 1'b1;
              wheel_time_o   = row_i.next_send;
            end else begin
              row_o.linked = 1'b0;
              if (ready && !row_i.pacer_open) begin
                row_o.pacer_open = 1'b1;
                gate_push_pacer  = 1'b1;
              end
            end
          end
        end
        CcOpReady: begin
          row_we_o = 1'b1;
          row_o.state = QpReady;
          row_o.window = clamp(init_window, window_min, window_max);
          row_o.in_flight = '0;
          row_o.srtt = '0;
          row_o.min_rtt = '0;
          row_o.last_decrease = op_i.now;
          row_o.next_send = op_i.now;
          row_o.window_open = 1'b1;
          row_o.pacer_open = 1'b1;
          // The node of the earlier connection keeps serving the QP. Its slot can lie well
          // after the new next send time, so its list is pulled forward.
          wheel_pull_o = row_i.linked;
        end
        CcOpReset: begin
          row_we_o = 1'b1;
          row_o.state = QpReset;
        end
        default: begin
          cfg_done_o = 1'b1;
          if (op_i.cfg_stats) begin
            cfg_done_rdata_o[31:0]   = row_i.window;
            cfg_done_rdata_o[63:32]  = row_i.in_flight;
            cfg_done_rdata_o[95:64]  = 32'(row_i.srtt);
            cfg_done_rdata_o[127:96] = 32'(row_i.min_rtt);
          end else if (op_i.cfg_write) begin
            row_we_o = 1'b1;
            row_o.profile = op_i.cfg_profile;
            row_o.init_window_kb = op_i.cfg_init_window_kb;
          end else begin
            cfg_done_rdata_o[$bits(qpc_t)-1:0] = qpc_read;
          end
        end
      endcase

      if (wheel_insert_o) begin
        row_o.slot = wheel_slot_i;
      end

      // window gate, reported on change only; the scheduler starts a ready QP with it open
      if (row_we_o && row_o.state == QpReady && op_i.kind != CcOpWheel) begin
        if ((row_o.in_flight < row_o.window) != (op_i.kind == CcOpReady || row_i.window_open)) begin
          row_o.window_open = row_o.in_flight < row_o.window;
          gate_push_window  = 1'b1;
          gate_window.open  = row_o.window_open;
        end
      end
    end
  end

  // gate and path events
  logic gate_push_ready;
  logic gate_second_q;
  gate_evt_t gate_second_data_q;
  logic [1:0] gate_pushes;
  logic gate_push;
  gate_evt_t gate_push_data;

  // an operation that moves both gates hands the pacer event over one cycle later
  assign gate_pushes = 2'(gate_push_window) + 2'(gate_push_pacer);
  assign gate_push = gate_second_q || gate_push_window || gate_push_pacer;
  assign gate_push_data = gate_second_q ? gate_second_data_q :
      (gate_push_window ? gate_window : gate_pacer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_second_q <= 1'b0;
    end else begin
      gate_second_q <= gate_pushes == 2'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    gate_second_data_q <= gate_pacer;
  end

  lug_fifo #(
      .Depth(GateDepth),
      .Width($bits(gate_evt_t))
  ) u_gate_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(gate_push),
      .push_ready_o(gate_push_ready),
      .push_data_i (gate_push_data),
      .pop_valid_o (gate_valid_o),
      .pop_ready_i (gate_ready_i),
      .pop_data_o  (gate_o),
      .count_o     (gate_count_o)
  );

  // one path event per SACK, for its reflected path
  logic path_push_ready;

  lug_fifo #(
      .Depth(PathDepth),
      .Width($bits(path_evt_t))
  ) u_path_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .push_valid_i(path_push),
      .push_ready_o(path_push_ready),
      .push_data_i (path_evt),
      .pop_valid_o (path_evt_valid_o),
      .pop_ready_i (path_evt_ready_i),
      .pop_data_o  (path_evt_o),
      .count_o     (path_count_o)
  );

  assign count_gate_o = gate_push;
  assign count_path_o = path_evt_valid_o && path_evt_ready_i;

  `LUG_ASSERT(gate_taken, !gate_push || gate_push_ready)
  `LUG_ASSERT(path_taken, !path_push || path_push_ready)
  `LUG_ASSERT(deadline_earlier_on_ready_only,
              !(valid_i && row_i.linked && op_i.kind != CcOpReady) || !psn_like_later(
              row_i.next_send, row_o.next_send))
  `LUG_ASSERT(visit_of_linked, !(valid_i && op_i.kind == CcOpWheel) || row_i.linked)
  `LUG_ASSERT(no_second_gate_clash, !(gate_second_q && (gate_push_window || gate_push_pacer)))
  `LUG_ASSERT(acked_within_flight,
              !(valid_i && op_i.kind == CcOpAck && ready) || in_flight_i <= row_i.in_flight)
  `LUG_ASSERT_HANDSHAKE(gate_hold, gate_valid_o, gate_ready_i, gate_o)
  `LUG_ASSERT_HANDSHAKE(path_hold, path_evt_valid_o, path_evt_ready_i, path_evt_o)
  `LUG_ASSERT_KNOWN(gate_valid_known, gate_valid_o)
  `LUG_COVER(window_decrease, count_ack_o && decreased_i)
  `LUG_COVER(pacer_closes, gate_push_pacer && !gate_pacer.open)
  `LUG_COVER(ready_while_linked, wheel_pull_o)
  `LUG_COVER(window_closes, gate_push_window && !gate_window.open)

endmodule
