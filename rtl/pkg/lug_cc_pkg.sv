package lug_cc_pkg;

  import lug_cfg_pkg::*;
  import lug_pkg::*;

  localparam int unsigned WindowW = 32;
  localparam int unsigned RttW = 24;
  localparam int unsigned FracW = 9;
  localparam int unsigned RecipW = 11;
  localparam int unsigned RecipIndexW = 6;
  localparam int unsigned ExpW = 5;

  // pacer wheel
  localparam int unsigned WheelSlots = 64;
  localparam int unsigned WheelSlotW = $clog2(WheelSlots);
  localparam int unsigned WheelTickLog2 = 6;

  // statistics row above the per-QP rows
  localparam logic [CfgIndexW-1:0] CcStatsUnitRow = CfgIndexW'(20'h10000);

  typedef enum logic [2:0] {
    CcOpAck   = 3'd0,
    CcOpCmd   = 3'd1,
    CcOpErr   = 3'd2,
    CcOpWheel = 3'd3,
    CcOpReady = 3'd4,
    CcOpReset = 3'd5,
    CcOpCfg   = 3'd6
  } cc_op_e;

  // congestion profile, one row of TblCcProfile
  typedef struct packed {
    logic        pace_enable;
    logic [7:0]  bp_penalty;
    logic [15:0] target_delay;
    logic [7:0]  md_factor;
    logic [15:0] ai_step;
    logic [15:0] max_window_kb;
    logic [15:0] min_window_kb;
    logic [15:0] init_window_kb;
  } cc_profile_t;

  localparam cc_profile_t CcProfileDefault = '{
      pace_enable: 1'b0,
      bp_penalty: 8'd32,
      target_delay: 16'd2000,
      md_factor: 8'd128,
      ai_step: 16'd1024,
      max_window_kb: 16'd16384,
      min_window_kb: 16'd4,
      init_window_kb: 16'd64
  };

  // per-QP row
  typedef struct packed {
    qp_state_e             state;
    logic [3:0]            profile;
    logic [15:0]           init_window_kb;
    logic [WindowW-1:0]    window;
    logic [WindowW-1:0]    in_flight;
    logic [RttW-1:0]       srtt;
    logic [RttW-1:0]       min_rtt;
    logic [TsW-1:0]        last_decrease;
    logic [TsW-1:0]        next_send;
    logic                  window_open;
    logic                  pacer_open;
    logic                  linked;
    logic [WheelSlotW-1:0] slot;
  } cc_row_t;

  localparam int unsigned CcRowW = $bits(cc_row_t);

  typedef struct packed {
    cc_op_e             kind;
    logic [QpW-1:0]     qp;
    logic [TsW-1:0]     now;
    ack_evt_t           ack;
    logic [WindowW-1:0] bytes;
    logic               cfg_write;
    logic               cfg_stats;
    logic [3:0]         cfg_profile;
    logic [15:0]        cfg_init_window_kb;
  } cc_op_t;

  // weight of a marked SACK's path event, its marked count up to 255
  function automatic logic [7:0] ecn_weight(input logic [15:0] ecn_count);
    return (ecn_count > 16'd255) ? 8'd255 : 8'(ecn_count);
  endfunction

  // operand normalized to a seven-bit mantissa for the reciprocal table
  typedef struct packed {
    logic [ExpW-1:0]        exponent;
    logic [RecipIndexW-1:0] index;
  } cc_norm_t;

  function automatic cc_norm_t cc_normalize(input logic [31:0] value);
    cc_norm_t n;
    n = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) begin
        n.exponent = ExpW'(b);
      end
    end
    if (n.exponent >= ExpW'(6)) begin
      n.index = RecipIndexW'(value >> (n.exponent - ExpW'(6)));
    end else begin
      n.index = RecipIndexW'(value << (ExpW'(6) - n.exponent));
    end
    return n;
  endfunction

  // a is later than b in wrapping time
  function automatic logic psn_like_later(input logic [TsW-1:0] a, input logic [TsW-1:0] b);
    logic [TsW-1:0] diff;
    diff = a - b;
    return !diff[TsW-1] && diff != '0;
  endfunction

endpackage
